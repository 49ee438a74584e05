`timescale 1ns / 1ps

module tb_dma;

  localparam int MEM_BYTES = 1 << 20;
  localparam int MEM_MASK = MEM_BYTES - 1;
  localparam int ERROR_BASE = 32'hF0000;
  localparam int EVENT_BASE = 32'h00400;
  localparam int EVENT_SIZE = 64;
  localparam int RING_IN = 32'h01000;
  localparam int RING_IN_LINKED = 32'h03000;
  localparam int RING_OUT = 32'h02000;
  localparam int RING_ERROR = 32'h05000;
  localparam int RING_RESET = 32'h06000;
  localparam int RING_ZERO = 32'h08000;
  localparam int RING_ZERO_ONLY = 32'h08400;
  localparam int RING_OUT_FULL = 32'h09000;
  localparam int RING_IN_AFTER = 32'h0A000;
  localparam int RING_OUT_RESET = 32'h0B000;
  localparam int RING_OUT_AFTER = 32'h0C000;
  localparam int RING_IN_SKIP = 32'h0D000;
  localparam int OUT_FULL_BUFFER = 32'h60000;
  localparam int OUT_FULL_DESCS = 104;
  localparam int IN_SKIP_BYTES = 300;
  localparam int EP_ZERO = 4;
  localparam int EP_ZERO_ONLY = 5;
  localparam int ZERO_BUFFER = 32'h47A00;
  localparam int EP_RESET = 20;
  localparam int QUEUE = 4096;
  localparam int EP_IN = 17;
  localparam int EP_OUT = 2;
  localparam int EP_BAD = 19;
  localparam int MAX_PACKET_IN = 1024;
  localparam int MAX_PACKET_OUT = 512;
  parameter int READ_LATENCY = 150;
  parameter int FULL_RATE = 0;
  localparam int TIMEOUT = 200000;
  localparam int RING_BITS = 128;
  localparam int STREAM_IN = 5;
  localparam int STREAM_OUT = 3;
  localparam int SCTX_BASE = 32'h07000;
  localparam int SCTX_BAD_READ = ERROR_BASE + 32'h800;
  localparam int SCTX_BAD_WRITE = ERROR_BASE + 32'h900;

  // +iso runs EP_IN and EP_OUT as isochronous endpoints with a fixed bus interval counter
  localparam logic [13:0] ISO_STAMP = 14'h2A5C;
  bit iso_mode = 1'b0;
  logic [31:0] iso_ep = '0;
  localparam int EP_SCTX = 18;
  localparam int EP_SCTX_BAD_READ = 22;
  localparam int EP_SCTX_BAD_WRITE = 23;
  localparam int EP_SCTX_FATAL = 24;
  localparam int ISO_OWED_BUFFER = 32'h4B000;
  localparam int ISO_CANCEL_BUFFER = 32'h4D000;
  localparam int RING_ISO_CANCEL = 32'h0E000;
  integer iso_owed_at;
  integer iso_tail_at;
  integer out_lost_tail = 0;
  integer out_lost_tail_ep = 0;
  localparam int SCTX_STREAMS = 12;
  localparam int SCTX_RANDOM = 60;

  logic clk;
  logic rst;

  logic svc_valid;
  logic [4:0] svc_ep;
  logic [15:0] svc_stream;
  logic [10:0] svc_max_packet;
  logic [RING_BITS-1:0] svc_ring;
  logic svc_ready;
  logic [1:0] svc_ready_dir;
  logic upd_valid;
  logic [4:0] upd_ep;
  logic [RING_BITS-1:0] upd_ring;
  logic upd_no_work;
  logic halt_req;
  logic [4:0] halt_ep;
  logic [15:0] out_flight;
  logic ep_cmd;
  logic [4:0] ep_cmd_ep;
  logic sctx_req_valid;
  logic sctx_req_ready;
  logic sctx_req_write;
  logic [4:0] sctx_req_ep;
  logic [15:0] sctx_req_stream;
  logic [2:0] sctx_req_slot;
  logic [39:4] sctx_req_addr;
  logic [63:0] sctx_req_context;
  logic sctx_rsp_valid;
  logic sctx_rsp_write;
  logic [2:0] sctx_rsp_slot;
  logic sctx_rsp_error;
  logic [63:0] sctx_rsp_context;
  logic dw_open;
  logic dw_open_ready;
  logic [3:0] dw_open_ep;
  logic [15:0] dw_open_stream;
  logic [10:0] dw_open_length;
  logic [7:0] dw_open_tag;
  logic dw_wr_valid;
  logic [127:0] dw_wr_data;
  logic dw_wr_error;
  logic dw_wr_ready;
  logic dw_acked;
  logic dw_acked_flush;
  logic [3:0] dw_acked_ep;
  logic [7:0] dw_acked_tag;
  logic dw_flush;
  logic dw_flush_done;
  logic dr_rd_req;
  logic [3:0] dr_rd_ep;
  logic dr_rd_start;
  logic [7:0] dr_rd_page;
  logic [10:0] dr_rd_length;
  logic dr_rd_setup;
  logic dr_rd_valid;
  logic [127:0] dr_rd_data;
  logic dr_rd_last;
  logic dr_rd_ready;
  logic [79:0] in_space;
  logic [15:0] out_avail;
  logic iso_commit;
  logic [3:0] iso_commit_ep;
  logic [7:0] iso_commit_page;
  logic iso_lost;
  logic [3:0] iso_lost_ep;
  logic [15:0] iso_boundary;
  logic ep0_setup;
  logic prot_valid;
  logic [122:0] prot_data;
  logic prot_ready;
  logic run;
  logic [39:0] evt_base;
  logic [15:0] evt_size;
  logic [15:0] evt_deq;
  logic [15:0] evt_enq;
  logic evt_written;
  logic dma_fatal;
  logic quiesce;
  logic busy;
  logic axi_idle;
  logic [3:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [127:0] axi_wdata;
  logic [15:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [3:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [3:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [3:0] axi_rid;
  logic [127:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  lud_dma_flat dut (
      .clk(clk),
      .rst(rst),
      .svc_valid(svc_valid),
      .svc_ep(svc_ep),
      .svc_stream(svc_stream),
      .svc_max_packet(svc_max_packet),
      .svc_ring(svc_ring),
      .svc_ready(svc_ready),
      .svc_ready_dir(svc_ready_dir),
      .upd_valid(upd_valid),
      .upd_ep(upd_ep),
      .upd_ring(upd_ring),
      .upd_no_work(upd_no_work),
      .halt_req(halt_req),
      .halt_ep(halt_ep),
      .out_flight(out_flight),
      .ep_cmd(ep_cmd),
      .ep_cmd_ep(ep_cmd_ep),
      .sctx_req_valid(sctx_req_valid),
      .sctx_req_ready(sctx_req_ready),
      .sctx_req_write(sctx_req_write),
      .sctx_req_ep(sctx_req_ep),
      .sctx_req_stream(sctx_req_stream),
      .sctx_req_slot(sctx_req_slot),
      .sctx_req_addr(sctx_req_addr),
      .sctx_req_context(sctx_req_context),
      .sctx_rsp_valid(sctx_rsp_valid),
      .sctx_rsp_write(sctx_rsp_write),
      .sctx_rsp_slot(sctx_rsp_slot),
      .sctx_rsp_error(sctx_rsp_error),
      .sctx_rsp_context(sctx_rsp_context),
      .dw_open(dw_open),
      .dw_open_ready(dw_open_ready),
      .dw_open_ep(dw_open_ep),
      .dw_open_stream(dw_open_stream),
      .dw_open_length(dw_open_length),
      .dw_open_tag(dw_open_tag),
      .dw_wr_valid(dw_wr_valid),
      .dw_wr_data(dw_wr_data),
      .dw_wr_error(dw_wr_error),
      .dw_wr_ready(dw_wr_ready),
      .dw_acked(dw_acked),
      .dw_acked_flush(dw_acked_flush),
      .dw_acked_ep(dw_acked_ep),
      .dw_acked_tag(dw_acked_tag),
      .dw_flush(dw_flush),
      .dw_flush_done(dw_flush_done),
      .dr_rd_req(dr_rd_req),
      .dr_rd_ep(dr_rd_ep),
      .dr_rd_start(dr_rd_start),
      .dr_rd_page(dr_rd_page),
      .dr_rd_length(dr_rd_length),
      .dr_rd_setup(dr_rd_setup),
      .dr_rd_valid(dr_rd_valid),
      .dr_rd_data(dr_rd_data),
      .dr_rd_last(dr_rd_last),
      .dr_rd_ready(dr_rd_ready),
      .in_space(in_space),
      .out_avail(out_avail),
      .iso_commit(iso_commit),
      .iso_commit_ep(iso_commit_ep),
      .iso_commit_page(iso_commit_page),
      .iso_lost(iso_lost),
      .iso_lost_ep(iso_lost_ep),
      .iso_boundary(iso_boundary),
      .ep0_setup(ep0_setup),
      .iso_ep(iso_ep),
      .iso_interval(ISO_STAMP),
      .iso_valid(1'b1),
      .prot_valid(prot_valid),
      .prot_data(prot_data),
      .prot_ready(prot_ready),
      .run(run),
      .evt_base(evt_base),
      .evt_size(evt_size),
      .evt_deq(evt_deq),
      .evt_enq(evt_enq),
      .evt_written(evt_written),
      .dma_fatal(dma_fatal),
      .quiesce(quiesce),
      .busy(busy),
      .axi_idle(axi_idle),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Endpoint commands at random, each of which drops the descriptors kept for its endpoint.
  // A command asked for on command_ep comes in the next cycle, and commands_quiet stops the
  // random ones.
  integer commands;
  integer command_ep = -1;
  bit commands_quiet = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      ep_cmd <= 1'b0;
      ep_cmd_ep <= '0;
      commands = 0;
    end else begin
      ep_cmd <= (($urandom % 512) == 0) && !commands_quiet;
      ep_cmd_ep <= 5'($urandom % 32);
      if (command_ep >= 0) begin
        ep_cmd <= 1'b1;
        ep_cmd_ep <= 5'(command_ep);
        command_ep = -1;
      end
      if (ep_cmd) begin
        commands = commands + 1;
      end
    end
  end

  // services that started with kept descriptors, read through the hierarchy in Verilator only
  integer kept_starts;

`ifdef VERILATOR
  always @(posedge clk) begin
    if (rst) begin
      kept_starts = 0;
    end else begin
      kept_starts = kept_starts + 32'(dut.u_dma.u_xfer.u_ring.g_dir[0].u_fetch.load) +
          32'(dut.u_dma.u_xfer.u_ring.g_dir[1].u_fetch.load);
    end
  end
`else
  initial kept_starts = -1;
`endif

  // memory and its expected image
  logic [7:0] mem[MEM_BYTES];
  logic [7:0] expect_mem[MEM_BYTES];

  integer cycle;
  integer errors;
  integer seed;
  integer i;
  integer j;
  integer k;
  integer waited;
  integer scan;

  // a deliberate test bug is killed at its first error
  always @(errors)
    if (errors != 0 && $test$plusargs("stop_on_error"))
      $fatal(1, "stopped at the first error");

  task automatic fail(input [8*64-1:0] what, input integer a, input integer b);
    errors = errors + 1;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %0s (%0h, %0h)", cycle, what, a, b);
    end
  endtask

  function automatic bit in_zero_buffer(input logic [39:0] address);
    return (address >= 40'(ZERO_BUFFER)) && (address < 40'(ZERO_BUFFER + MAX_PACKET_OUT));
  endfunction

  // descriptors, with the cycle bit the ring expects at that point
  integer desc_cycle;
  task automatic put_desc(input integer at, input integer address, input integer length,
                          input integer chain, input integer ioc, input integer kind,
                          input integer toggle);
    logic [127:0] d;
    d = '0;
    d[39:0] = address;
    d[87:64] = length;
    d[96] = desc_cycle[0];
    d[97] = toggle[0];
    d[98] = chain[0];
    d[99] = ioc[0];
    d[107:104] = kind[3:0];
    for (k = 0; k < 16; k++) begin
      mem[at+k] = d[8*k+:8];
      expect_mem[at+k] = d[8*k+:8];
    end
  endtask

  // expected IN packets as byte offsets into a stream
  logic [7:0] in_bytes[65536];
  integer in_packet_offset[QUEUE];
  integer in_packet_last[QUEUE];
  integer in_packet_length[QUEUE];
  integer in_packet_count;
  integer in_stream_length;
  integer in_packets_seen;

  // expected events
  integer expect_event_ep[QUEUE];
  integer expect_event_code[QUEUE];
  integer expect_event_type[QUEUE];
  integer expect_event_length[QUEUE];
  logic [63:0] expect_event_param[QUEUE];
  integer expect_event_done[QUEUE];
  integer expect_event_stream[QUEUE];
  integer ep_stream[32];
  integer expect_events;
  integer events_seen;

  task automatic expect_event(input integer event_type, input integer endpoint, input integer code,
                              input integer length, input logic [63:0] param);
    expect_event_type[expect_events] = event_type;
    expect_event_ep[expect_events] = endpoint;
    expect_event_code[expect_events] = code;
    expect_event_length[expect_events] = length;
    expect_event_param[expect_events] = param;
    // an isochronous transfer event carries the bus interval counter and VALID
    if ((event_type == 1) && iso_ep[endpoint]) begin
      expect_event_param[expect_events][53:40] = ISO_STAMP;
      expect_event_param[expect_events][63] = 1'b1;
    end
    expect_event_done[expect_events] = 0;
    expect_event_stream[expect_events] = (event_type == 1) ? ep_stream[endpoint] : 0;
    expect_events = expect_events + 1;
  endtask

  // IN transfer: the descriptor buffers concatenated, cut into packets
  integer in_slot;
  integer in_ring_at;
  task automatic in_transfer(input integer count, input integer address0, input integer length0,
                             input integer address1, input integer length1, input integer address2,
                             input integer length2);
    integer total;
    integer start;
    integer address;
    integer length;
    integer n;
    start = in_stream_length;
    total = 0;
    for (n = 0; n < count; n++) begin
      address = (n == 0) ? address0 : (n == 1) ? address1 : address2;
      length  = (n == 0) ? length0 : (n == 1) ? length1 : length2;
      put_desc(in_ring_at, address, length, (n < count - 1) ? 1 : 0, 1, 1, 0);
      expect_event(1, EP_IN, 1, 0, 64'(in_ring_at));
      for (k = 0; k < length; k++) begin
        in_bytes[in_stream_length] = mem[address+k];
        in_stream_length = in_stream_length + 1;
      end
      total = total + length;
      in_slot = in_slot + 1;
      in_ring_at = in_ring_at + 16;
      if (in_slot == 8) begin
        // the link toggles the cycle bit, so what follows it is written with cycle 0
        put_desc(in_ring_at, RING_IN_LINKED, 0, 0, 0, 2, 1);
        in_ring_at = RING_IN_LINKED;
        desc_cycle = 0;
      end
    end
    if (total == 0) begin
      in_packet_offset[in_packet_count] = start;
      in_packet_length[in_packet_count] = 0;
      in_packet_last[in_packet_count] = 1;
      in_packet_count = in_packet_count + 1;
    end
    for (n = 0; n < total; n = n + MAX_PACKET_IN) begin
      in_packet_offset[in_packet_count] = start + n;
      in_packet_length[in_packet_count] = (total - n > MAX_PACKET_IN) ? MAX_PACKET_IN : total - n;
      in_packet_last[in_packet_count] = (total - n <= MAX_PACKET_IN) ? 1 : 0;
      in_packet_count = in_packet_count + 1;
    end
  endtask

  // OUT packets and the memory they must produce
  logic [7:0] out_bytes[65536];
  integer out_packet_offset[QUEUE];
  integer out_packet_length[QUEUE];
  integer out_packet_setup[QUEUE];
  integer out_packet_ep[QUEUE];
  integer out_packet_fresh[QUEUE];
  integer out_packet_lost_after[QUEUE];
  integer out_packet_count;
  integer out_stream_length;
  integer out_ring_at;

  task automatic out_packet(input integer endpoint, input integer length, input integer setup);
    out_packet_offset[out_packet_count] = out_stream_length;
    out_packet_length[out_packet_count] = length;
    out_packet_setup[out_packet_count] = setup;
    out_packet_ep[out_packet_count] = endpoint;
    out_packet_fresh[out_packet_count] = 0;
    out_packet_lost_after[out_packet_count] = 0;
    out_packet_count = out_packet_count + 1;
    for (k = 0; k < length; k++) begin
      out_bytes[out_stream_length] = $urandom % 256;
      out_stream_length = out_stream_length + 1;
    end
  endtask

  // place a packet's bytes into descriptor buffers as the specification says
  integer out_desc_address[128];
  integer out_desc_length[128];
  integer out_desc_at[128];
  integer out_desc_ioc[128];
  integer out_desc_count;

  task automatic out_desc(input integer address, input integer length, input integer chain,
                          input integer ioc);
    put_desc(out_ring_at, address, length, chain, ioc, 1, 0);
    out_desc_address[out_desc_count] = address;
    out_desc_length[out_desc_count] = length;
    out_desc_at[out_desc_count] = out_ring_at;
    out_desc_ioc[out_desc_count] = ioc;
    out_desc_count = out_desc_count + 1;
    out_ring_at = out_ring_at + 16;
  endtask

  // a short packet ends an OUT transfer, and so does an isochronous packet with LPF or one
  // followed by a lost end that counts
  function automatic integer out_ends(input integer p);
    return ((out_packet_length[p] < MAX_PACKET_OUT) ||
            ((out_packet_setup[p] != 0) && (out_packet_ep[p] != 0)) ||
            (out_packet_lost_after[p] != 0)) ? 1 : 0;
  endfunction

  task automatic out_transfer(input integer first_packet, input integer packets);
    integer d;
    integer used;
    integer p;
    integer b;
    integer ended;
    d = 0;
    used = 0;
    ended = 0;
    for (p = first_packet; p < first_packet + packets; p++) begin
      for (b = 0; b < out_packet_length[p]; b++) begin
        if ((ended == 0) && (d < out_desc_count)) begin
          expect_mem[out_desc_address[d]+used] = out_bytes[out_packet_offset[p]+b];
          used = used + 1;
          if (used == out_desc_length[d]) begin
            if ((d == out_desc_count - 1) && (b < out_packet_length[p] - 1)) begin
              expect_event(1, EP_OUT, 7, 0, 64'(out_desc_at[d]));
              ended = 1;
            end else begin
              if ((out_desc_ioc[d] != 0) && !((p == first_packet + packets - 1) &&
                  (b == out_packet_length[p] - 1) && out_ends(
                      p
                  ) && (d < out_desc_count - 1))) begin
                expect_event(1, EP_OUT, 1, 0, 64'(out_desc_at[d]));
              end
              if ((p == first_packet + packets - 1) && (b == out_packet_length[p] - 1) && out_ends(
                      p
                  ) && (d < out_desc_count - 1)) begin
                expect_event(1, EP_OUT, 2, 0, 64'(out_desc_at[d]));
                ended = 1;
              end
              d = d + 1;
              used = 0;
            end
          end
        end
      end
      if ((ended == 0) && out_ends(p) && (used != 0 || out_packet_length[p] == 0)) begin
        expect_event(1, EP_OUT, 2, out_desc_length[d] - used, 64'(out_desc_at[d]));
        ended = 1;
      end
    end
    out_desc_count = 0;
  endtask

  // stream contexts: the epsch side, with its own model of each context
  integer sctx_count;
  integer sctx_write[256];
  integer sctx_ep[256];
  integer sctx_stream[256];
  integer sctx_addr[256];
  integer sctx_error[256];
  integer sctx_barrier[256];
  logic [63:0] sctx_data[256];
  logic [63:0] sctx_model[SCTX_STREAMS+1];
  integer sctx_next;
  integer sctx_responses;
  integer sctx_held_reads;
  integer slot_busy[8];
  integer slot_request[8];
  logic [63:0] slot_expect[8];
  integer sctx_slot;
  integer sctx_free;
  integer sctx_accepted;
  integer sctx_conflict;
  integer sctx_pending_write;

  // fields as the port carries them
  function automatic logic [63:0] sctx_fields(input integer cycle_bit, input integer kind,
                                              input logic [35:0] dequeue, input integer done);
    sctx_fields = {done[23:0], dequeue, kind[2:0], cycle_bit[0]};
  endfunction

  // the context as the memory format places it in a 16-byte entry
  task automatic put_sctx(input integer address, input logic [63:0] value);
    logic [127:0] b;
    b = '0;
    b[0] = value[0];
    b[3:1] = value[3:1];
    b[39:4] = value[39:4];
    b[87:64] = value[63:40];
    for (k = 0; k < 16; k++) begin
      expect_mem[address+k] = b[8*k+:8];
    end
  endtask

  task automatic sctx_add(input integer write, input integer endpoint, input integer stream,
                          input integer base, input logic [63:0] value, input integer barrier);
    sctx_write[sctx_count] = write;
    sctx_ep[sctx_count] = endpoint;
    sctx_stream[sctx_count] = stream;
    sctx_addr[sctx_count] = base + 16 * stream;
    sctx_error[sctx_count] = ((base + 16 * stream) >= ERROR_BASE) ? 1 : 0;
    sctx_barrier[sctx_count] = barrier;
    sctx_data[sctx_count] = value;
    sctx_count = sctx_count + 1;
  endtask

  function automatic logic [63:0] sctx_random();
    sctx_random =
        sctx_fields($urandom % 2, $urandom % 2, {4'($urandom), 32'($urandom)}, $urandom % 20000);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      sctx_next = 0;
      sctx_responses = 0;
      sctx_held_reads = 0;
      for (j = 0; j < 8; j++) begin
        slot_busy[j] = 0;
      end
      sctx_req_valid <= 1'b0;
    end else begin
      if (sctx_rsp_valid) begin
        j = sctx_rsp_slot;
        if (slot_busy[j] == 0) begin
          fail("context response without a request", j, 0);
        end else begin
          i = slot_request[j];
          if ((sctx_rsp_write != sctx_write[i][0]) || (sctx_rsp_error != sctx_error[i][0])) begin
            fail("context response kind", i, {sctx_rsp_write, sctx_rsp_error});
          end else if ((sctx_write[i] == 0) && (sctx_error[i] == 0) &&
                       (sctx_rsp_context != slot_expect[j])) begin
            fail("context read value", i, sctx_stream[i]);
          end
          slot_busy[j]   = 0;
          sctx_responses = sctx_responses + 1;
        end
      end

      sctx_accepted = sctx_req_valid && sctx_req_ready;
      if (sctx_accepted) begin
        sctx_req_valid <= 1'b0;
      end
      if ((!sctx_req_valid || sctx_accepted) && (sctx_next < sctx_count) && run &&
          ($urandom % 100 < 60)) begin
        sctx_slot = sctx_next % 8;
        sctx_free = 0;
        sctx_conflict = 0;
        sctx_pending_write = 0;
        for (j = 0; j < 8; j++) begin
          if (slot_busy[j] != 0) begin
            sctx_free = sctx_free + 1;
            // a write-back follows the read of its context, as the cache does
            if ((sctx_write[slot_request[j]] == 0) &&
                (sctx_addr[slot_request[j]] == sctx_addr[sctx_next])) begin
              sctx_conflict = 1;
            end
            if ((sctx_write[slot_request[j]] != 0) &&
                (sctx_addr[slot_request[j]] == sctx_addr[sctx_next])) begin
              sctx_pending_write = 1;
            end
          end
        end
        if ((slot_busy[sctx_slot] == 0) && !((sctx_write[sctx_next] != 0) && (sctx_conflict != 0))
            && !((sctx_barrier[sctx_next] != 0) && (sctx_free != 0))) begin
          i = sctx_next;
          sctx_req_valid <= 1'b1;
          sctx_req_write <= sctx_write[i][0];
          sctx_req_ep <= 5'(sctx_ep[i]);
          sctx_req_stream <= 16'(sctx_stream[i]);
          sctx_req_slot <= 3'(sctx_slot);
          sctx_req_addr <= 36'(sctx_addr[i] >> 4);
          sctx_req_context <= sctx_data[i];
          slot_busy[sctx_slot] = 1;
          slot_request[sctx_slot] = i;
          if (sctx_ep[i] == EP_SCTX) begin
            if (sctx_write[i] != 0) begin
              sctx_model[sctx_stream[i]] = sctx_data[i];
              put_sctx(sctx_addr[i], sctx_data[i]);
            end else begin
              slot_expect[sctx_slot] = sctx_model[sctx_stream[i]];
              if (sctx_pending_write != 0) begin
                sctx_held_reads = sctx_held_reads + 1;
              end
            end
          end
          sctx_next = sctx_next + 1;
        end
      end
    end
  end

  // the context array must only be reached on its own ID, and a read must not
  // pass the write-back of the same context
  integer ctx_writes_out[256];
  integer b_address[QUEUE];

  function automatic integer ctx_region(input integer address);
    ctx_region = ((address >= SCTX_BASE) && (address < SCTX_BASE + 32'h1000)) ||
        ((address >= SCTX_BAD_READ) && (address < SCTX_BAD_WRITE + 32'h100));
  endfunction

  // context read data held back, and write addresses of one watched context counted
  logic ctx_read_hold;
  integer watch_address;
  integer watch_writes;

  // AXI subordinate: reads in order after a latency, random backpressure
  integer read_address[QUEUE];
  integer read_length[QUEUE];
  integer read_id[QUEUE];
  integer read_time[QUEUE];
  integer read_head;
  integer read_tail;
  integer read_beat;
  integer reads_out;
  integer reads_max;
  integer reset_bursts;
  integer write_address[QUEUE];
  integer write_length[QUEUE];
  integer write_id[QUEUE];
  integer write_error[QUEUE];
  integer write_head;
  integer write_tail;
  integer write_beat;
  integer b_id[QUEUE];
  integer b_error[QUEUE];
  integer b_time[QUEUE];
  integer b_head;
  integer b_tail;
  integer writes_out;
  integer data_writes_out;
  integer zero_writes_out;
  integer zero_writes_cycle;
  integer writes_max;

  function automatic logic [127:0] read_word(input integer address);
    logic [127:0] w;
    for (k = 0; k < 16; k++) begin
      w[8*k+:8] = mem[((address&~15)+k)&MEM_MASK];
    end
    read_word = w;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      read_head = 0;
      read_tail = 0;
      read_beat = 0;
      reads_out = 0;
      reads_max = 0;
      reset_bursts = 0;
      write_head = 0;
      write_tail = 0;
      write_beat = 0;
      b_head = 0;
      b_tail = 0;
      writes_out = 0;
      writes_max = 0;
      data_writes_out = 0;
      zero_writes_out = 0;
      zero_writes_cycle = 0;
      for (j = 0; j < 256; j++) begin
        ctx_writes_out[j] = 0;
      end
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
    end else begin
      cycle = cycle + 1;

      // address read
      if (axi_arvalid && axi_arready) begin
        if (ctx_region(axi_araddr) != (axi_arid == 2)) begin
          fail("context read on the wrong ID", axi_araddr, axi_arid);
        end
        if ((axi_arid == 2) && ((axi_arlen != 0) || (axi_araddr[3:0] != 0))) begin
          fail("context read is not one aligned beat", axi_araddr, axi_arlen);
        end
        if ((axi_arid == 2) && (ctx_writes_out[(axi_araddr>>4)&255] != 0)) begin
          fail("context read passes its write-back", axi_araddr, 0);
        end
        if (((axi_araddr & 40'hFFF) + 16 * (axi_arlen + 1)) > 4096) begin
          fail("read crosses 4 KiB", axi_araddr, axi_arlen);
        end
        if (axi_arlen > 15) begin
          fail("read longer than 256 bytes", axi_araddr, axi_arlen);
        end
        if ((axi_arid == 0) && (axi_araddr >= 32'h30000) && (axi_araddr < 32'h40000)) begin
          reset_bursts = reset_bursts + 1;
        end
        read_address[read_tail%QUEUE] = axi_araddr;
        read_length[read_tail%QUEUE] = axi_arlen + 1;
        read_id[read_tail%QUEUE] = axi_arid;
        read_time[read_tail%QUEUE] = cycle + READ_LATENCY + ((FULL_RATE != 0) ? 0 : $urandom % 40);
        read_tail = read_tail + 1;
        reads_out = reads_out + 1;
        if (reads_out > reads_max) begin
          reads_max = reads_out;
        end
        if (reads_out > 16) begin
          fail("more than 16 reads outstanding", reads_out, 0);
        end
      end
      axi_arready <= (FULL_RATE != 0) || ($urandom % 100 < 80);

      // read data
      if (axi_rvalid && axi_rready) begin
        read_beat = read_beat + 1;
        if (read_beat == read_length[read_head%QUEUE]) begin
          read_beat = 0;
          read_head = read_head + 1;
          reads_out = reads_out - 1;
        end
      end
      axi_rvalid <= 1'b0;
      if ((read_head != read_tail) && (read_time[read_head%QUEUE] <= cycle) &&
          !(ctx_read_hold && (read_id[read_head%QUEUE] == 2)) &&
          ((FULL_RATE != 0) || ($urandom % 100 < 75))) begin
        i = read_address[read_head%QUEUE] + 16 * read_beat;
        axi_rvalid <= 1'b1;
        axi_rid <= read_id[read_head%QUEUE][3:0];
        axi_rdata <= read_word(i);
        axi_rresp <= ((i & MEM_MASK) >= ERROR_BASE) ? 2'b10 : 2'b00;
        axi_rlast <= (read_beat == read_length[read_head%QUEUE] - 1);
      end

      // address write
      if (axi_awvalid && axi_awready) begin
        if ((axi_awid == 2) && (axi_awaddr == 40'(watch_address))) begin
          watch_writes = watch_writes + 1;
        end
        if (ctx_region(axi_awaddr) != (axi_awid == 2)) begin
          fail("context write on the wrong ID", axi_awaddr, axi_awid);
        end
        if ((axi_awid == 2) && ((axi_awlen != 0) || (axi_awaddr[3:0] != 0))) begin
          fail("context write is not one aligned beat", axi_awaddr, axi_awlen);
        end
        if (axi_awid == 2) begin
          ctx_writes_out[(axi_awaddr>>4)&255] = ctx_writes_out[(axi_awaddr>>4)&255] + 1;
        end
        if (((axi_awaddr & 40'hFFF) + 16 * (axi_awlen + 1)) > 4096) begin
          fail("write crosses 4 KiB", axi_awaddr, axi_awlen);
        end
        write_address[write_tail%QUEUE] = axi_awaddr;
        write_length[write_tail%QUEUE] = axi_awlen + 1;
        write_id[write_tail%QUEUE] = axi_awid;
        if ((axi_awid == 0) && in_zero_buffer(axi_awaddr)) begin
          zero_writes_out = zero_writes_out + 1;
        end else if (axi_awid == 0) begin
          data_writes_out = data_writes_out + 1;
        end
        write_error[write_tail%QUEUE] = 0;
        write_tail = write_tail + 1;
        writes_out = writes_out + 1;
        if (writes_out > writes_max) begin
          writes_max = writes_out;
        end
        if (writes_out > 16) begin
          fail("more than 16 writes outstanding", writes_out, 0);
        end
      end
      axi_awready <= ($urandom % 100 < 70);

      // write data, taken once its address is known
      if (axi_wvalid && axi_wready) begin
        i = (write_address[write_head%QUEUE] & ~15) + 16 * write_beat;
        if ((write_id[write_head%QUEUE] == 2) && (axi_wstrb != 16'hFFFF)) begin
          fail("context write without every strobe", i, axi_wstrb);
        end
        for (k = 0; k < 16; k++) begin
          if (axi_wstrb[k]) begin
            mem[(i+k)&MEM_MASK] = axi_wdata[8*k+:8];
          end
        end
        if ((i & MEM_MASK) >= ERROR_BASE) begin
          write_error[write_head%QUEUE] = 1;
        end
        write_beat = write_beat + 1;
        if (axi_wlast != (write_beat == write_length[write_head%QUEUE])) begin
          fail("wlast", write_beat, write_length[write_head%QUEUE]);
        end
        if (write_beat == write_length[write_head%QUEUE]) begin
          b_id[b_tail%QUEUE] = write_id[write_head%QUEUE];
          b_error[b_tail%QUEUE] = write_error[write_head%QUEUE];
          b_address[b_tail%QUEUE] = write_address[write_head%QUEUE];
          b_time[b_tail%QUEUE] = cycle + 20 + $urandom % 30;
          b_tail = b_tail + 1;
          write_beat = 0;
          write_head = write_head + 1;
        end
      end
      axi_wready <= (write_head != write_tail) && ($urandom % 100 < 75);

      // write responses in order
      if (axi_bvalid && axi_bready) begin
        if ((b_id[b_head%QUEUE] == 0) && in_zero_buffer(b_address[b_head%QUEUE])) begin
          zero_writes_out = zero_writes_out - 1;
        end else if (b_id[b_head%QUEUE] == 0) begin
          data_writes_out = data_writes_out - 1;
        end
        if (b_id[b_head%QUEUE] == 2) begin
          ctx_writes_out[(b_address[b_head%QUEUE]>>4)&255] =
              ctx_writes_out[(b_address[b_head%QUEUE]>>4)&255] - 1;
        end
        b_head = b_head + 1;
        writes_out = writes_out - 1;
      end

      // Payload writes belong to EP_OUT, or to EP_ZERO by their address, and each endpoint must
      // show them in flight until the response is taken. EP_ZERO's bit may lead its first write
      // address and trail its last response by a few cycles, counted from its packet's start.
      if ((data_writes_out != 0) && !out_flight[EP_OUT]) begin
        fail("payload write outstanding without out_flight", data_writes_out, 0);
      end
      if ((zero_writes_out != 0) && !out_flight[EP_ZERO]) begin
        fail("payload write outstanding without out_flight", zero_writes_out, EP_ZERO);
      end
      if (zero_writes_out != 0) begin
        zero_writes_cycle = cycle;
      end
      if (((out_flight & ~(16'd1 << EP_OUT) & ~(16'd1 << EP_ZERO)) != 0) ||
          (out_flight[EP_ZERO] && (cycle - zero_writes_cycle > 64))) begin
        fail("out_flight of an endpoint without writes", out_flight, 0);
      end
      axi_bvalid <= 1'b0;
      if ((b_head != b_tail) && (b_time[b_head%QUEUE] <= cycle) && !(axi_bvalid && !axi_bready)
          && ($urandom % 100 < 80)) begin
        axi_bvalid <= 1'b1;
        axi_bid <= b_id[b_head%QUEUE][3:0];
        axi_bresp <= (b_error[b_head%QUEUE] != 0) ? 2'b10 : 2'b00;
      end
    end
  end

  // pbuf IN side: packets checked against the descriptor stream
  integer in_word;
  integer in_open;
  integer in_open_ep;
  integer in_open_length;
  integer in_open_tag;
  integer ack_ep[QUEUE];
  integer ack_tag[QUEUE];
  integer ack_flush[QUEUE];
  integer flush_packet;
  integer ack_time[QUEUE];
  integer ack_head;
  integer ack_tail;
  integer bad_packets;
  integer error_words;
  integer rate_first;
  integer rate_last;
  integer flushes;

  // an engine with a packet or a word at its pbuf port is pending, so dma is busy
  always @(posedge clk) begin
    if (!rst && !busy && (dw_open || dw_wr_valid || dr_rd_req)) begin
      fail("pbuf port in use while dma is not busy", {dw_open, dw_wr_valid}, dr_rd_req);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_open = 0;
      in_packets_seen = 0;
      ack_head = 0;
      ack_tail = 0;
      bad_packets = 0;
      error_words = 0;
      flushes = 0;
      rate_first = -1;
      rate_last = 0;
      dw_open_ready <= 1'b0;
      dw_wr_ready <= 1'b0;
      dw_acked <= 1'b0;
      dw_acked_flush <= 1'b0;
      dw_flush_done <= 1'b0;
    end else begin
      dw_flush_done <= dw_flush;
      if (dw_flush) begin
        in_open  = 0;
        ack_head = ack_tail;
        if ((reads_out != 0) || (writes_out != 0)) begin
          fail("flush with AXI transactions outstanding", reads_out, writes_out);
        end
        flushes = flushes + 1;
      end
      if (dw_open && dw_open_ready) begin
        in_open = 1;
        in_word = 0;
        in_open_ep = dw_open_ep;
        in_open_length = dw_open_length;
        in_open_tag = dw_open_tag;
        if (iso_ep[16+dw_open_ep]) begin
          // bit 0 of an isochronous packet's stream marks the last packet of its transfer
          if ((in_packets_seen < in_packet_count) &&
              (dw_open_stream != 16'(in_packet_last[in_packets_seen]))) begin
            fail("IN packet last-of-transfer mark", dw_open_stream,
                 in_packet_last[in_packets_seen]);
          end
        end else if (dw_open_stream != 16'(ep_stream[16+dw_open_ep])) begin
          fail("IN packet stream", dw_open_stream, ep_stream[16+dw_open_ep]);
        end
        if (dw_open_ep == EP_IN - 16) begin
          if (in_packets_seen >= in_packet_count) begin
            fail("unexpected IN packet", dw_open_length, 0);
          end else if (dw_open_length != in_packet_length[in_packets_seen]) begin
            fail("IN packet length", dw_open_length, in_packet_length[in_packets_seen]);
          end
        end
      end
      if (dw_wr_valid && dw_wr_ready) begin
        if ((in_open_ep == EP_IN - 16) && (in_packets_seen >= 7) && (in_packets_seen <= 22)) begin
          if (rate_first < 0) begin
            rate_first = cycle;
          end
          rate_last = cycle;
        end
        if (in_open == 0) begin
          fail("IN word outside a packet", 0, 0);
        end
        if (dw_wr_error) begin
          error_words = error_words + 1;
          if (in_open_ep == EP_IN - 16) begin
            fail("IN word of a good read marked", in_packets_seen, in_word);
          end
        end
        if (in_open_ep == EP_IN - 16) begin
          for (k = 0; k < 16; k++) begin
            if ((16 * in_word + k < in_open_length) &&
                (dw_wr_data[8*k+:8] !== in_bytes[in_packet_offset[in_packets_seen]+16*in_word+k]))
                begin
              fail("IN byte", in_packets_seen, 16 * in_word + k);
            end
          end
        end
        in_word = in_word + 1;
      end
      if ((in_open != 0) && (in_word == (in_open_length + 15) / 16)) begin
        in_open = 0;
        if (in_open_ep == EP_IN - 16) begin
          in_packets_seen = in_packets_seen + 1;
        end else begin
          bad_packets = bad_packets + 1;
        end
        ack_ep[ack_tail%QUEUE] = in_open_ep;
        ack_tag[ack_tail%QUEUE] = in_open_tag;
        ack_flush[ack_tail%QUEUE] = (in_open_ep == EP_IN - 16) &&
            (in_packets_seen - 1 == flush_packet);
        ack_time[ack_tail%QUEUE] = cycle + 10 + $urandom % 50;
        ack_tail = ack_tail + 1;
      end
      dw_open_ready <= (in_open == 0) && ((FULL_RATE != 0) || ($urandom % 100 < 60));
      dw_wr_ready <= (FULL_RATE != 0) || ($urandom % 100 < 85);
      dw_acked <= 1'b0;
      if ((ack_head != ack_tail) && (ack_time[ack_head%QUEUE] <= cycle)) begin
        dw_acked <= 1'b1;
        dw_acked_ep <= ack_ep[ack_head%QUEUE][3:0];
        dw_acked_tag <= ack_tag[ack_head%QUEUE][7:0];
        dw_acked_flush <= (ack_flush[ack_head%QUEUE] != 0);
        ack_head = ack_head + 1;
      end
    end
  end

  // pbuf OUT side: packets handed out in order per endpoint
  integer out_next;
  integer out_reading;
  integer out_word;
  integer out_words;
  integer out_current;
  integer out_committed;
  integer out_offered;
  bit out_lost_sent;
  bit out_lost_now = 1'b0;
  bit out_next_ready;

  // Packets are committed one a cycle, as prot reports them, and offered a cycle later. A
  // packet marked as following a lost last packet gets the lost end one cycle before its
  // commit, whatever the packets ahead of it are doing, and out_lost_tail gives one once
  // every packet has been started. out_lost_now gives one for EP_OUT once every packet is
  // committed, whether or not they have started. The service interval boundary comes 300
  // cycles after a lost end, so the packets committed behind it must wait for it.
  integer boundary_countdown;
  always_comb begin
    out_next_ready = (out_next < out_offered);
  end

  always_comb begin
    out_avail = '0;
    ep0_setup = 1'b0;
    if (out_next_ready) begin
      out_avail[out_packet_ep[out_next]] = 1'b1;
      ep0_setup = (out_packet_setup[out_next] != 0) && (out_packet_ep[out_next] == 0);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_next = 0;
      out_reading = 0;
      out_committed = 0;
      out_offered = 0;
      out_lost_sent = 1'b0;
      iso_commit <= 1'b0;
      iso_commit_ep <= '0;
      iso_commit_page <= '0;
      dr_rd_page <= '0;
      iso_lost <= 1'b0;
      iso_lost_ep <= '0;
      iso_boundary <= '0;
      boundary_countdown = 0;
      dr_rd_start <= 1'b0;
      dr_rd_valid <= 1'b0;
    end else begin
      dr_rd_start <= 1'b0;
      iso_commit <= 1'b0;
      iso_lost <= 1'b0;
      iso_boundary <= '0;
      out_offered = out_committed;
      if (boundary_countdown != 0) begin
        boundary_countdown = boundary_countdown - 1;
        if (boundary_countdown == 0) begin
          iso_boundary <= '1;
        end
      end
      if (out_committed < out_packet_count) begin
        if ((out_packet_fresh[out_committed] != 0) && !out_lost_sent) begin
          iso_lost <= 1'b1;
          iso_lost_ep <= 4'(out_packet_ep[out_committed]);
          out_lost_sent = 1'b1;
          boundary_countdown = 300;
        end else begin
          iso_commit <= 1'b1;
          iso_commit_ep <= 4'(out_packet_ep[out_committed]);
          iso_commit_page <= 8'(out_committed);
          out_committed = out_committed + 1;
          out_lost_sent = 1'b0;
        end
      end else if ((out_lost_tail != 0) && (out_next == out_packet_count)) begin
        iso_lost <= 1'b1;
        iso_lost_ep <= 4'(out_lost_tail_ep);
        out_lost_tail = 0;
        boundary_countdown = 300;
      end else if (out_lost_now) begin
        iso_lost <= 1'b1;
        iso_lost_ep <= 4'(EP_OUT);
        out_lost_now = 1'b0;
        boundary_countdown = 300;
      end
      if (dr_rd_valid && dr_rd_ready) begin
        out_word = out_word + 1;
        if (out_word == out_words) begin
          out_reading = 0;
        end
      end
      if (!dr_rd_start && (out_reading == 0) && dr_rd_req && out_next_ready &&
          (dr_rd_ep == out_packet_ep[out_next])) begin
        out_current = out_next;
        out_next = out_next + 1;
        if (out_packet_ep[out_current] == EP_ZERO) begin
          zero_writes_cycle = cycle;
        end
        dr_rd_start  <= 1'b1;
        dr_rd_page   <= 8'(out_current);
        dr_rd_length <= out_packet_length[out_current][10:0];
        dr_rd_setup  <= out_packet_setup[out_current][0];
        out_words = (out_packet_length[out_current] + 15) / 16;
        out_word = 0;
        out_reading = (out_words != 0) ? 1 : 0;
      end
      if ((out_reading != 0) && (!dr_rd_valid || dr_rd_ready) && !dr_rd_start) begin
        if ($urandom % 100 < 80) begin
          dr_rd_valid <= 1'b1;
          for (k = 0; k < 16; k++) begin
            dr_rd_data[8*k+:8] <= (16 * out_word + k < out_packet_length[out_current]) ?
                out_bytes[out_packet_offset[out_current]+16*out_word+k] : 8'hEE;
          end
          dr_rd_last <= (out_word == out_words - 1);
        end else begin
          dr_rd_valid <= 1'b0;
        end
      end else if (dr_rd_valid && dr_rd_ready) begin
        dr_rd_valid <= 1'b0;
      end

      // a flush drops every packet queued and the one being read
      if (dw_flush) begin
        out_next = out_packet_count;
        out_committed = out_packet_count;
        out_offered = out_packet_count;
        out_reading = 0;
        dr_rd_start <= 1'b0;
        dr_rd_valid <= 1'b0;
      end
    end
  end

  // endpoint scheduler: offer each endpoint with work in turn, to the service of
  // its direction when that one is free
  integer work[32];
  // Outside the packets whose rate is measured, the IN endpoint's space drops to
  // 0 at random, so its services end with descriptors at hand.
  integer space_gap;
  integer space_gaps;
  bit space_hold = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      space_gap  = 0;
      space_gaps = 0;
      in_space[(EP_IN-16)*5+:5] <= 5'd16;
    end else if (space_hold) begin
      in_space[(EP_IN-16)*5+:5] <= 5'd0;
    end else if (space_gap != 0) begin
      space_gap = space_gap - 1;
      in_space[(EP_IN-16)*5+:5] <= (space_gap == 0) ? 5'd16 : 5'd0;
    end else if (((in_packets_seen < 7) || (in_packets_seen > 22)) && (($urandom % 200) == 0)) begin
      space_gap  = 300 + $urandom % 300;
      space_gaps = space_gaps + 1;
      in_space[(EP_IN-16)*5+:5] <= 5'd0;
    end
  end

  logic [RING_BITS-1:0] ring[32];
  integer turn;
  integer found;
  integer halted;
  integer served[32];
  integer in_served;
  integer out_served;
  integer overlap;

  function automatic logic [RING_BITS-1:0] ring_at(input integer address);
    logic [RING_BITS-1:0] r;
    r = '0;
    r[RING_BITS-1-:36] = 36'(address >> 4);
    r[RING_BITS-37] = 1'b1;
    ring_at = r;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      svc_valid <= 1'b0;
      turn = 0;
      halted = 0;
      overlap = 0;
      for (j = 0; j < 32; j++) begin
        served[j] = 0;
      end
    end else begin
      if (halt_req) begin
        if ((halt_ep != EP_BAD) && (halt_ep != EP_SCTX_BAD_READ) &&
            (halt_ep != EP_SCTX_BAD_WRITE)) begin
          fail("halt of an endpoint without an error", halt_ep, 0);
        end
        halted = halted + 1;
        work[halt_ep] = 0;
      end
      if (upd_valid) begin
        if (served[upd_ep] == 0) begin
          fail("write-back of an endpoint not in service", upd_ep, 0);
        end
        ring[upd_ep] = upd_ring;
        if (upd_no_work) begin
          work[upd_ep] = 0;
        end
        served[upd_ep] = 0;
      end
      if (svc_valid && svc_ready) begin
        svc_valid <= 1'b0;
        served[svc_ep] = 1;
      end else if (!svc_valid) begin
        found = 0;
        for (j = 0; j < 32; j++) begin
          if ((found == 0) && (work[(turn+j)%32] != 0) && (served[(turn+j)%32] == 0) &&
              svc_ready_dir[((turn+j)%32)/16]) begin
            svc_valid <= 1'b1;
            svc_ep <= 5'((turn + j) % 32);
            svc_stream <= 16'(ep_stream[(turn+j)%32]);
            svc_max_packet <= ((turn + j) % 32 >= 16) ? 11'(MAX_PACKET_IN) : 11'(MAX_PACKET_OUT);
            svc_ring <= ring[(turn+j)%32];
            turn  = (turn + j + 1) % 32;
            found = 1;
          end
        end
      end

      // cycles in which an IN and an OUT service run together
      in_served  = 0;
      out_served = 0;
      for (j = 0; j < 32; j++) begin
        if (served[j] != 0) begin
          if (j >= 16) begin
            in_served = in_served + 1;
          end else begin
            out_served = out_served + 1;
          end
        end
      end
      if ((in_served > 1) || (out_served > 1)) begin
        fail("two services of one direction", in_served, out_served);
      end
      if ((in_served != 0) && (out_served != 0)) begin
        overlap = overlap + 1;
      end
    end
  end

  // event ring consumer
  integer consumer;
  integer consumer_cycle;
  logic [127:0] event_word;
  integer matched;
  bit consumer_hold = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      consumer = 0;
      consumer_cycle = 1;
      events_seen = 0;
      evt_deq <= '0;
    end else begin
      for (k = 0; k < 16; k++) begin
        event_word[8*k+:8] = mem[EVENT_BASE+16*consumer+k];
      end
      if ((event_word[96] == consumer_cycle[0]) && !consumer_hold) begin
        matched = 0;
        for (j = 0; j < expect_events; j++) begin
          if ((matched == 0) && (expect_event_done[j] == 0) &&
              (expect_event_ep[j] == event_word[108:104])) begin
            matched = 1;
            expect_event_done[j] = 1;
            if ((event_word[102:97] != expect_event_type[j]) ||
                (event_word[95:88] != expect_event_code[j]) ||
                (event_word[87:64] != expect_event_length[j]) ||
                (event_word[127:112] != expect_event_stream[j]) ||
                (event_word[63:0] != expect_event_param[j])) begin
              fail("event fields", event_word[63:0], expect_event_param[j]);
              $display("  got type %0d code %0d length %0d stream %0d, expected %0d %0d %0d %0d",
                       event_word[102:97], event_word[95:88], event_word[87:64],
                       event_word[127:112], expect_event_type[j], expect_event_code[j],
                       expect_event_length[j], expect_event_stream[j]);
            end
          end
        end
        if (matched == 0) begin
          fail("unexpected event", event_word[108:104], event_word[102:97]);
        end
        events_seen = events_seen + 1;
        consumer = (consumer + 1) % EVENT_SIZE;
        if (consumer == 0) begin
          consumer_cycle = 1 - consumer_cycle;
        end
        evt_deq <= 16'(consumer);
      end
    end
  end

  initial begin
    iso_mode = $test$plusargs("iso");
    iso_ep = iso_mode ? ((32'd1 << EP_IN) | (32'd1 << EP_OUT)) : '0;
    errors = 0;
    cycle = 0;
    seed = 11;
    void'($urandom(seed));
    for (i = 0; i < MEM_BYTES; i++) begin
      mem[i] = (i < 32'h10000) ? 8'h00 : 8'((i * 7) ^ (i >> 8));
      expect_mem[i] = mem[i];
    end
    for (i = 0; i < 32; i++) begin
      work[i] = 0;
      ring[i] = '0;
      ep_stream[i] = 0;
    end
    ep_stream[EP_IN] = STREAM_IN;
    ep_stream[EP_OUT] = STREAM_OUT;
    in_packet_count = 0;
    in_stream_length = 0;
    out_packet_count = 0;
    out_stream_length = 0;
    expect_events = 0;
    flush_packet = -1;
    out_desc_count = 0;
    in_slot = 0;
    in_ring_at = RING_IN;
    out_ring_at = RING_OUT;
    desc_cycle = 1;

    // IN: unaligned scatter-gather, 4 KiB crossings, a link and a zero-length packet
    in_transfer(1, 32'h10003, 3000, 0, 0, 0, 0);
    in_transfer(3, 32'h11FF7, 700, 32'h12405, 450, 32'h13F01, 1500);
    in_transfer(1, 32'h15000, 0, 0, 0, 0, 0);

    // that packet comes back flushed, so its descriptor never completes and the
    // later completions of the endpoint must not wait for it
    flush_packet  = in_packet_count - 1;
    expect_events = expect_events - 1;
    in_transfer(2, 32'h16FFF, 1023, 32'h1800B, 17, 0, 0);
    in_transfer(1, 32'h19001, 16384, 0, 0, 0, 0);
    in_transfer(2, 32'h1E00E, 5000, 32'h2100D, 1, 0, 0);
    ring[EP_IN] = ring_at(RING_IN);
    work[EP_IN] = 1;
    // the slot after the last descriptor holds the old cycle bit, so it reads as empty
    mem[in_ring_at+12] = 8'(1 - desc_cycle);
    expect_mem[in_ring_at+12] = mem[in_ring_at+12];
    desc_cycle = 1;

    // OUT: short packet, babble, a zero-length packet and a setup packet
    out_packet(0, 8, 1);
    expect_event(2, 0, 1, 0, {
                 out_bytes[7],
                 out_bytes[6],
                 out_bytes[5],
                 out_bytes[4],
                 out_bytes[3],
                 out_bytes[2],
                 out_bytes[1],
                 out_bytes[0]
                 });
    out_desc(32'h40003, 700, 1, 0);
    out_desc(32'h40FF1, 900, 0, 1);
    out_packet(EP_OUT, 512, 0);
    out_packet(EP_OUT, 512, 0);
    out_packet(EP_OUT, 512, 0);
    out_packet(EP_OUT, 64, 0);
    out_transfer(1, 4);
    out_desc(32'h42005, 1000, 1, 1);
    out_desc(32'h43007, 1000, 1, 0);
    out_desc(32'h44009, 500, 0, 0);
    out_packet(EP_OUT, 512, 0);
    out_packet(EP_OUT, 300, 0);
    out_transfer(5, 2);
    out_desc(32'h45003, 600, 0, 1);
    out_packet(EP_OUT, 512, 0);
    out_packet(EP_OUT, 512, 0);
    out_transfer(7, 2);
    out_desc(32'h46001, 300, 0, 1);
    out_packet(EP_OUT, 0, 0);
    out_transfer(9, 1);
    // an isochronous interval's last packet ends the transfer before it is full
    if (iso_mode) begin
      out_desc(32'h47003, 2000, 0, 1);
      out_packet(EP_OUT, 512, 0);
      out_packet(EP_OUT, 512, 1);
      out_transfer(10, 2);

      // the empty end mark that stands for a lost last packet ends the transfer the same way
      out_desc(32'h48005, 3000, 0, 0);
      out_packet(EP_OUT, 1024, 0);
      out_packet(EP_OUT, 0, 1);
      out_transfer(12, 2);

      // The end of a lost last packet whose DPH came alone comes between the packets of
      // two transfers and closes the open descriptor before the second transfer's packet.
      iso_owed_at = out_ring_at;
      out_desc(ISO_OWED_BUFFER + 5, 3000, 0, 0);
      out_packet(EP_OUT, 1024, 0);
      out_transfer(out_packet_count - 1, 1);
      expect_event(1, EP_OUT, 2, 1976, 64'(iso_owed_at));
      out_desc(ISO_OWED_BUFFER + 32'h1003, 2000, 0, 1);
      out_packet(EP_OUT, 700, 1);
      out_packet_fresh[out_packet_count-1] = 1;
      out_transfer(out_packet_count - 1, 1);

      // with no packet after it, the lost end alone closes the open descriptor
      iso_tail_at = out_ring_at;
      out_desc(ISO_OWED_BUFFER + 32'h1807, 3000, 0, 0);
      out_packet(EP_OUT, 1024, 0);
      out_transfer(out_packet_count - 1, 1);
      expect_event(1, EP_OUT, 2, 1976, 64'(iso_tail_at));
      out_lost_tail_ep = EP_OUT;
      out_lost_tail = 1;
    end
    ring[EP_OUT] = ring_at(RING_OUT);
    work[EP_OUT] = 1;

    // OUT descriptors of length 0 complete without a packet, in ring order with the others
    put_desc(RING_ZERO, 32'h47900, 0, 0, 1, 1, 0);
    put_desc(RING_ZERO + 16, ZERO_BUFFER, MAX_PACKET_OUT, 0, 1, 1, 0);
    put_desc(RING_ZERO + 32, 32'h47C00, 0, 0, 1, 1, 0);
    put_desc(RING_ZERO + 48, 32'h47C80, 200, 0, 1, 1, 0);
    expect_event(1, EP_ZERO, 1, 0, 64'(RING_ZERO));
    expect_event(1, EP_ZERO, 1, 0, 64'(RING_ZERO + 16));
    expect_event(1, EP_ZERO, 1, 0, 64'(RING_ZERO + 32));
    out_packet(EP_ZERO, MAX_PACKET_OUT, 0);
    for (k = 0; k < MAX_PACKET_OUT; k++) begin
      expect_mem[ZERO_BUFFER+k] = out_bytes[out_packet_offset[out_packet_count-1]+k];
    end
    ring[EP_ZERO] = ring_at(RING_ZERO);
    work[EP_ZERO] = 1;
    put_desc(RING_ZERO_ONLY, 32'h47D00, 0, 0, 1, 1, 0);
    put_desc(RING_ZERO_ONLY + 16, 32'h47D00, 0, 1, 0, 1, 0);
    put_desc(RING_ZERO_ONLY + 32, 32'h47D00, 0, 0, 1, 1, 0);
    expect_event(1, EP_ZERO_ONLY, 1, 0, 64'(RING_ZERO_ONLY));
    expect_event(1, EP_ZERO_ONLY, 1, 0, 64'(RING_ZERO_ONLY + 32));
    ring[EP_ZERO_ONLY] = ring_at(RING_ZERO_ONLY);
    work[EP_ZERO_ONLY] = 1;

    // an endpoint whose buffer answers SLVERR
    put_desc(RING_ERROR, ERROR_BASE + 32'h105, 200, 0, 1, 1, 0);
    expect_event(3, EP_BAD, 3, 0, 64'(RING_ERROR));
    ring[EP_BAD] = ring_at(RING_ERROR);
    work[EP_BAD] = 1;

    // stream contexts of one endpoint: write-backs read again at once, reads of
    // contexts software placed, a random mix, then an error on a read and on a write
    sctx_count   = 0;
    for (i = 1; i <= SCTX_STREAMS; i++) begin
      sctx_model[i] = sctx_random();
      put_sctx(SCTX_BASE + 16 * i, sctx_model[i]);
      for (k = 0; k < 16; k++) begin
        mem[SCTX_BASE+16*i+k] = expect_mem[SCTX_BASE+16*i+k];
      end
    end
    for (i = 1; i <= 6; i++) begin
      sctx_add(1, EP_SCTX, i, SCTX_BASE, sctx_random(), 0);
      sctx_add(0, EP_SCTX, i, SCTX_BASE, '0, 0);
    end
    for (i = 1; i <= SCTX_STREAMS; i++) begin
      sctx_add(0, EP_SCTX, i, SCTX_BASE, '0, 0);
    end
    for (i = 0; i < SCTX_RANDOM; i++) begin
      sctx_add($urandom % 2, EP_SCTX, 1 + $urandom % SCTX_STREAMS, SCTX_BASE, sctx_random(), 0);
    end
    sctx_add(0, EP_SCTX_BAD_READ, 3, SCTX_BAD_READ, '0, 1);
    expect_event(3, EP_SCTX_BAD_READ, 3, 0, 64'(SCTX_BAD_READ + 16 * 3));
    expect_event_stream[expect_events-1] = 3;
    // the endpoint has already reported, so this error raises no second event
    sctx_add(1, EP_SCTX_BAD_READ, 4, SCTX_BAD_READ, sctx_random(), 1);
    sctx_add(1, EP_SCTX_BAD_WRITE, 5, SCTX_BAD_WRITE, sctx_random(), 1);
    expect_event(3, EP_SCTX_BAD_WRITE, 3, 0, 64'(SCTX_BAD_WRITE + 16 * 5));
    expect_event_stream[expect_events-1] = 5;

    in_space = {16{5'd16}};
    ctx_read_hold = 1'b0;
    watch_address = -1;
    watch_writes = 0;
    prot_valid = 1'b0;
    prot_data = '0;
    quiesce = 1'b0;
    evt_base = 40'(EVENT_BASE);
    evt_size = 16'(EVENT_SIZE);
    run = 1'b0;
    rst = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);
    run <= 1'b1;

    waited = 0;
    while (((events_seen < expect_events) || (in_packets_seen < in_packet_count) ||
            (out_next < out_packet_count) || (sctx_responses < sctx_count) || busy) &&
           (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    repeat (200) @(posedge clk);
    if (waited == TIMEOUT) begin
      fail("timeout", events_seen, in_packets_seen);
      $display("  events %0d/%0d IN packets %0d/%0d OUT packets %0d/%0d busy %0d", events_seen,
               expect_events, in_packets_seen, in_packet_count, out_next, out_packet_count, busy);
    end

    // memory: the OUT buffers and every byte around them
    for (scan = 32'h40000; scan < 32'h48000; scan++) begin
      if (mem[scan] !== expect_mem[scan]) begin
        fail("memory byte", scan, mem[scan]);
      end
    end
    for (scan = ISO_OWED_BUFFER; scan < ISO_OWED_BUFFER + 32'h2000; scan++) begin
      if (mem[scan] !== expect_mem[scan]) begin
        fail("memory byte", scan, mem[scan]);
      end
    end
    for (scan = SCTX_BASE; scan < SCTX_BASE + 16 * (SCTX_STREAMS + 1); scan++) begin
      if (mem[scan] !== expect_mem[scan]) begin
        fail("context byte", scan, mem[scan]);
      end
    end
    if (sctx_responses != sctx_count) begin
      fail("context responses", sctx_responses, sctx_count);
    end
    if (sctx_held_reads == 0) begin
      fail("no context read followed its own write-back", 0, 0);
    end
    if (overlap == 0) begin
      fail("IN and OUT services never overlapped", 0, 0);
    end
    if (reads_max != 16) begin
      fail("reads outstanding never reached 16", reads_max, 0);
    end
    // the dequeue pointer of each ring, and the last descriptor of EP_ZERO still waits
    if (ring[EP_ZERO_ONLY][RING_BITS-1-:36] != 36'((RING_ZERO_ONLY + 48) >> 4)) begin
      fail("ring of length-0 descriptors not advanced", EP_ZERO_ONLY, 0);
    end
    if (work[EP_ZERO_ONLY] != 0) begin
      fail("ring of length-0 descriptors left with work", EP_ZERO_ONLY, 0);
    end
    if (ring[EP_ZERO][RING_BITS-1-:36] != 36'((RING_ZERO + 48) >> 4)) begin
      fail("ring stopped before the descriptor without a packet", EP_ZERO, 0);
    end
    work[EP_ZERO] = 0;
    if (halted != 3) begin
      fail("halt count", halted, 3);
    end
    if (dma_fatal) begin
      fail("fatal", 0, 0);
    end

    // Bus reset with payload reads outstanding and an OUT packet part written: nothing
    // completes, the ring is not advanced. The IN buffer is unaligned, so the packet cut
    // by the reset leaves bytes in the realigner, and the OUT packet leaves bytes read
    // ahead of its writes.
    put_desc(RING_RESET, 32'h30005, 60000, 0, 1, 1, 0);
    ring[EP_RESET] = ring_at(RING_RESET);
    work[EP_RESET] = 1;
    put_desc(RING_OUT_RESET, 32'h50003, 60000, 0, 0, 1, 0);
    for (i = 0; i < 40; i++) begin
      out_packet(EP_OUT, MAX_PACKET_OUT, 0);
    end
    ring[EP_OUT] = ring_at(RING_OUT_RESET);
    work[EP_OUT] = 1;
    waited = 0;
    // every packet of this buffer takes five bursts, so one burst in the IN packet is cut
    while (((reads_out < 8) || (reset_bursts % 5 != 1) || (out_reading == 0) ||
            (data_writes_out == 0)) && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    work[EP_RESET] = 0;
    work[EP_OUT]   = 0;
    expect_event(4, 0, 6, 0, 64'd1);
    prot_data  <= {6'd4, 5'd0, 16'd0, 8'd6, 24'd0, 64'd1};
    prot_valid <= 1'b1;
    @(posedge clk);
    while (!prot_ready) @(posedge clk);
    prot_valid <= 1'b0;
    waited = 0;
    while (((events_seen < expect_events) || busy) && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    repeat (100) @(posedge clk);
    if (waited == TIMEOUT) begin
      fail("reset did not finish", events_seen, expect_events);
    end
    if (flushes == 0) begin
      fail("no pbuf flush on reset", 0, 0);
    end
    if (ring[EP_RESET] != ring_at(RING_RESET)) begin
      fail("ring advanced across reset", 0, 0);
    end
    if (out_flight != 0) begin
      fail("out_flight with no payload write outstanding", out_flight, 0);
    end
    if (error_words == 0) begin
      fail("no IN word marked after the read error", 0, 0);
    end

    // after the reset, new rings on both data endpoints must carry their own bytes only
    ring[EP_IN] = ring_at(RING_IN_AFTER);
    in_ring_at  = RING_IN_AFTER;
    desc_cycle  = 1;
    in_transfer(1, 32'h26007, 2500, 0, 0, 0, 0);
    work[EP_IN]  = 1;
    ring[EP_OUT] = ring_at(RING_OUT_AFTER);
    out_ring_at  = RING_OUT_AFTER;
    out_desc(32'h4A003, 1500, 0, 1);
    out_packet(EP_OUT, MAX_PACKET_OUT, 0);
    out_packet(EP_OUT, MAX_PACKET_OUT, 0);
    out_packet(EP_OUT, 100, 0);
    out_transfer(out_packet_count - 3, 3);

    // Any four of these descriptors hold a packet or end the transfer, but after the
    // first packet the rest of the first and the next three hold 265 bytes, so the
    // second packet reaches into the fifth.
    out_desc(32'h49003, 700, 1, 1);
    out_desc(32'h49401, 2, 1, 0);
    out_desc(32'h49507, 52, 1, 0);
    out_desc(32'h49605, 23, 1, 0);
    out_desc(32'h49702, 3, 0, 0);
    out_packet(EP_OUT, MAX_PACKET_OUT, 0);
    out_packet(EP_OUT, 267, 0);
    out_transfer(out_packet_count - 2, 2);
    work[EP_OUT] = 1;
    waited = 0;
    while (((events_seen < expect_events) || (in_packets_seen < in_packet_count) ||
            (out_next < out_packet_count) || busy) && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (waited == TIMEOUT) begin
      fail("transfers after the reset did not finish", events_seen, in_packets_seen);
    end

    // A stream context names bytes already moved in its first descriptor. A service that
    // ends for lack of space before reading it must write back the same bytes to skip.
    space_hold = 1'b1;
    repeat (4) @(posedge clk);
    ring[EP_IN] = ring_at(RING_IN_SKIP);
    ring[EP_IN][25:2] = 24'(IN_SKIP_BYTES);
    in_ring_at = RING_IN_SKIP;
    in_transfer(1, 32'h27005 + IN_SKIP_BYTES, 2000 - IN_SKIP_BYTES, 0, 0, 0, 0);
    put_desc(RING_IN_SKIP, 32'h27005, 2000, 0, 1, 1, 0);
    work[EP_IN] = 1;
    waited = 0;
    while (!(upd_valid && (upd_ep == 5'(EP_IN))) && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    @(posedge clk);
    if ((ring[EP_IN][RING_BITS-1-:36] != 36'(RING_IN_SKIP >> 4)) ||
        (ring[EP_IN][25:2] != 24'(IN_SKIP_BYTES))) begin
      fail("write-back without a descriptor lost the bytes to skip", ring[EP_IN][25:2],
           IN_SKIP_BYTES);
    end
    space_hold = 1'b0;
    waited = 0;
    while (((events_seen < expect_events) || (in_packets_seen < in_packet_count) || busy) &&
           (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (waited == TIMEOUT) begin
      fail("transfer with bytes to skip did not finish", events_seen, in_packets_seen);
    end

    // OUT completions behind a full event ring: the record queue fills with bursts whose
    // responses have all returned, and everything moves again once software reads
    consumer_hold = 1'b1;
    ring[EP_OUT]  = ring_at(RING_OUT_FULL);
    out_ring_at   = RING_OUT_FULL;
    for (i = 0; i < OUT_FULL_DESCS; i++) begin
      out_desc(OUT_FULL_BUFFER + 256 * i, 256, (i < OUT_FULL_DESCS - 1) ? 1 : 0, 1);
    end
    for (i = 0; i < OUT_FULL_DESCS / 2; i++) begin
      out_packet(EP_OUT, MAX_PACKET_OUT, 0);
    end
    out_transfer(out_packet_count - OUT_FULL_DESCS / 2, OUT_FULL_DESCS / 2);
    work[EP_OUT] = 1;
    repeat (20000) @(posedge clk);
    if (32'(evt_enq) != (consumer + EVENT_SIZE - 1) % EVENT_SIZE) begin
      fail("event ring not full while software reads nothing", evt_enq, consumer);
    end
    consumer_hold = 1'b0;
    waited = 0;
    while (((events_seen < expect_events) || (out_next < out_packet_count) || busy) &&
           (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (waited == TIMEOUT) begin
      fail("OUT behind a full event ring did not finish", events_seen, expect_events);
    end
    repeat (100) @(posedge clk);

    // memory written after the reset and behind the full event ring
    for (scan = 32'h48000; scan < 32'h4B000; scan++) begin
      if (mem[scan] !== expect_mem[scan]) begin
        fail("memory byte", scan, mem[scan]);
      end
    end
    for (
        scan = OUT_FULL_BUFFER - 16; scan < OUT_FULL_BUFFER + 256 * OUT_FULL_DESCS + 16; scan++
    ) begin
      if (mem[scan] !== expect_mem[scan]) begin
        fail("memory byte", scan, mem[scan]);
      end
    end

    // An endpoint command voids the end marks of the packets queued at it, so they are
    // written as ordinary packets. A lost end that follows the command with no packet behind
    // it must still end the transfer after the last of them.
    if (iso_mode) begin
      work[EP_OUT]   = 0;
      commands_quiet = 1'b1;
      repeat (2) @(posedge clk);
      while ((served[EP_OUT] != 0) || (svc_valid && (svc_ep == 5'(EP_OUT)))) @(posedge clk);
      ring[EP_OUT] = ring_at(RING_ISO_CANCEL);
      out_ring_at  = RING_ISO_CANCEL;
      desc_cycle   = 1;
      out_desc(ISO_CANCEL_BUFFER + 9, 700, 1, 1);
      out_desc(ISO_CANCEL_BUFFER + 32'h7F3, 2000, 0, 0);

      // the end lost before the second packet marks the first one, until the command
      out_packet(EP_OUT, MAX_PACKET_OUT, 0);
      out_packet(EP_OUT, MAX_PACKET_OUT, 0);
      out_packet_fresh[out_packet_count-1] = 1;
      out_packet(EP_OUT, MAX_PACKET_OUT, 0);
      out_packet_lost_after[out_packet_count-1] = 1;
      out_transfer(out_packet_count - 3, 3);
      waited = 0;
      while ((out_committed < out_packet_count) && (waited < TIMEOUT)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (waited == TIMEOUT) begin
        fail("packets ahead of the endpoint command not committed", out_committed,
             out_packet_count);
      end
      repeat (2) @(posedge clk);
      if (out_next != out_packet_count - 3) begin
        fail("packet started before the endpoint command", out_next, out_packet_count);
      end

      // command, then the lost end with every packet still queued
      command_ep = EP_OUT;
      while (command_ep >= 0) @(posedge clk);
      repeat (2) @(posedge clk);
      out_lost_now = 1'b1;
      while (out_lost_now) @(posedge clk);
      repeat (8) @(posedge clk);
      if (out_next != out_packet_count - 3) begin
        fail("packet started before its service", out_next, out_packet_count);
      end
      work[EP_OUT] = 1;
      waited = 0;
      while (((events_seen < expect_events) || (out_next < out_packet_count) || busy) &&
             (waited < TIMEOUT)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (waited == TIMEOUT) begin
        fail("lost end after an endpoint command did not end its transfer", events_seen,
             expect_events);
      end
      repeat (100) @(posedge clk);
      commands_quiet = 1'b0;
      for (scan = ISO_CANCEL_BUFFER; scan < ISO_CANCEL_BUFFER + 32'h1000; scan++) begin
        if (mem[scan] !== expect_mem[scan]) begin
          fail("memory byte", scan, mem[scan]);
        end
      end
    end

    // DMA_FATAL: an event write answered SLVERR stops dma. A context write-back and a read
    // offered then are answered with an error at once, and neither reaches memory, also
    // after RUN is cleared and set again.
    run <= 1'b0;
    repeat (4) @(posedge clk);
    evt_base = 40'(ERROR_BASE + 32'h400);
    run <= 1'b1;
    repeat (4) @(posedge clk);
    prot_data  <= {6'd8, 5'd1, 16'd0, 8'd9, 24'd0, 64'd0};
    prot_valid <= 1'b1;
    @(posedge clk);
    while (!prot_ready) @(posedge clk);
    prot_valid <= 1'b0;
    waited = 0;
    while (!dma_fatal && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (!dma_fatal) begin
      fail("event write error did not set the fatal state", 0, 0);
    end
    sctx_add(1, EP_SCTX_FATAL, 2, SCTX_BASE, sctx_random(), 0);
    sctx_error[sctx_count-1] = 1;
    sctx_add(0, EP_SCTX_FATAL, 3, SCTX_BASE, '0, 0);
    sctx_error[sctx_count-1] = 1;
    waited = 0;
    while ((sctx_responses < sctx_count) && (waited < 2000)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (sctx_responses != sctx_count) begin
      fail("context requests while fatal not answered", sctx_responses, sctx_count);
    end
    run <= 1'b0;
    repeat (10) @(posedge clk);
    evt_base = 40'(EVENT_BASE);
    run <= 1'b1;
    repeat (2000) @(posedge clk);
    if (dma_fatal) begin
      fail("fatal state kept after RUN 0", 0, 0);
    end
    if (sctx_responses != sctx_count) begin
      fail("context responses after RUN 0", sctx_responses, sctx_count);
    end
    for (scan = SCTX_BASE; scan < SCTX_BASE + 16 * (SCTX_STREAMS + 1); scan++) begin
      if (mem[scan] !== expect_mem[scan]) begin
        fail("context byte written after the fatal state", scan, mem[scan]);
      end
    end

    // A write-back waits for room behind four context reads whose data is held when the
    // fatal state begins, and RUN is cleared before the reads are answered. It must be
    // answered with an error once they leave, and never reach the bus, also after RUN 1.
    run <= 1'b0;
    repeat (4) @(posedge clk);
    evt_base = 40'(ERROR_BASE + 32'h400);
    run <= 1'b1;
    ctx_read_hold = 1'b1;
    for (i = 7; i <= 10; i++) begin
      sctx_add(0, EP_SCTX, i, SCTX_BASE, '0, 0);
    end
    sctx_add(1, EP_SCTX_FATAL, 11, SCTX_BASE, ~sctx_model[11], 0);
    sctx_error[sctx_count-1] = 1;
    watch_address = SCTX_BASE + 16 * 11;
    waited = 0;
    while (((sctx_next < sctx_count) || sctx_req_valid || (reads_out < 4)) && (waited < 2000)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    repeat (20) @(posedge clk);
    if ((reads_out != 4) || (sctx_responses != sctx_count - 5)) begin
      fail("four context reads not held open", reads_out, sctx_responses);
    end
    prot_data  <= {6'd8, 5'd1, 16'd0, 8'd9, 24'd0, 64'd0};
    prot_valid <= 1'b1;
    @(posedge clk);
    while (!prot_ready) @(posedge clk);
    prot_valid <= 1'b0;
    waited = 0;
    while (!dma_fatal && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (!dma_fatal) begin
      fail("event write error did not set the fatal state", 1, 0);
    end
    repeat (4) @(posedge clk);
    run <= 1'b0;
    repeat (10) @(posedge clk);
    if (sctx_responses != sctx_count - 5) begin
      fail("context response while its reads are held", sctx_responses, sctx_count);
    end
    ctx_read_hold = 1'b0;
    waited = 0;
    while ((sctx_responses < sctx_count) && (waited < 2000)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (sctx_responses != sctx_count) begin
      fail("write-back held across RUN 0 not answered", sctx_responses, sctx_count);
    end
    evt_base = 40'(EVENT_BASE);
    run <= 1'b1;
    repeat (2000) @(posedge clk);
    if (sctx_responses != sctx_count) begin
      fail("context responses after RUN 1", sctx_responses, sctx_count);
    end
    if (watch_writes != 0) begin
      fail("write-back held across RUN 0 reached the bus", watch_writes, watch_address);
    end
    for (scan = SCTX_BASE; scan < SCTX_BASE + 16 * (SCTX_STREAMS + 1); scan++) begin
      if (mem[scan] !== expect_mem[scan]) begin
        fail("context byte written after RUN 0", scan, mem[scan]);
      end
    end

`ifdef VERILATOR
    if (kept_starts == 0) begin
      fail("no service started on kept descriptors", 0, 0);
    end
`endif

    $display("16 KiB IN transfer: %0d cycles from first to last word, latency %0d, full rate %0d",
             rate_last - rate_first + 1, READ_LATENCY, FULL_RATE);
    $display("IN packets %0d, OUT packets %0d, events %0d, max reads %0d, max writes %0d",
             in_packets_seen, out_next, events_seen, reads_max, writes_max);
    $display("context accesses %0d, reads issued behind their own write-back %0d", sctx_responses,
             sctx_held_reads);
    $display("cycles with an IN and an OUT service at once %0d", overlap);
    $display("IN words marked with a read error %0d", error_words);
    $display("endpoint commands dropping kept descriptors %0d", commands);
    $display("IN space gaps %0d, services started with kept descriptors %0d (-1: not counted)",
             space_gaps, kept_starts);
    if (errors == 0) begin
      $display("PASS tb_dma");
    end else begin
      $display("FAIL tb_dma: %0d errors", errors);
    end
    $finish;
  end

endmodule
