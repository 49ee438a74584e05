module lud_dma_xfer
  import lud_pkg::*;
#(
    parameter int unsigned FETCH_DEPTH = 5,
    parameter int unsigned IN_FETCH_DEPTH = 4,
    parameter int unsigned SERVICE_PACKETS = 64
) (
    input logic clk,
    input logic rst,
    input logic enable,
    input logic resetting,
    lud_ep_dma_if.dma ep,
    lud_pbuf_dw_if.dma dw,
    lud_pbuf_dr_if.dma dr,
    lud_pbuf_status_if.user pbuf_status,
    lud_iso_end_if.dma iso_end,

    // register state
    input logic                       run,
    input ep_cfg_t [    2*EP_NUM-1:0] ep_cfg,
    input logic                       ep_cmd,
    input logic    [EP_IDX_WIDTH-1:0] ep_cmd_ep,

    // The halt of the error unit and the flush of the reset sequence reach the interfaces through
    // this module, so that hierarchical synthesis sees one driver for each.
    input logic                    halt_req,
    input logic [EP_IDX_WIDTH-1:0] halt_ep,
    input logic                    flush,

    // descriptor reads
    output logic                      desc_req,
    output logic [AXI_ADDR_WIDTH-1:0] desc_addr,
    input  logic                      desc_grant,
    input  logic                      desc_rvalid,
    input  logic [AXI_DATA_WIDTH-1:0] desc_rdata,
    input  logic                      desc_rerror,

    // IN payload reads
    output logic                      rd_data_req,
    output logic [AXI_ADDR_WIDTH-1:0] rd_data_addr,
    output logic [               7:0] rd_data_len,
    input  logic                      rd_data_grant,
    input  logic                      rd_data_rvalid,
    input  logic [AXI_DATA_WIDTH-1:0] rd_data_rdata,
    input  logic                      rd_data_rerror,
    output logic                      rd_data_rready,

    // OUT payload writes
    output logic                        wr_data_req,
    output logic [  AXI_ADDR_WIDTH-1:0] wr_data_addr,
    output logic [                 7:0] wr_data_len,
    input  logic                        wr_data_grant,
    output logic                        wr_data_wvalid,
    output logic [  AXI_DATA_WIDTH-1:0] wr_data_wdata,
    output logic [AXI_DATA_WIDTH/8-1:0] wr_data_wstrb,
    output logic                        wr_data_wlast,
    input  logic                        wr_data_wready,
    input  logic                        wr_data_bvalid,
    input  logic                        wr_data_berror,

    // services started, and the faults of descriptors and payload
    output logic [               1:0]                     fetch_start,
    output logic [               1:0][  EP_IDX_WIDTH-1:0] service_ep,
    output logic [               1:0]                     fetch_fault,
    output logic [               1:0]                     fetch_fault_axi,
    output logic [               1:0][AXI_ADDR_WIDTH-1:4] fetch_fault_desc,
    output logic                                          in_fault,
    output logic [               3:0]                     in_fault_ep,
    output logic [AXI_ADDR_WIDTH-1:4]                     in_fault_desc,
    output logic                                          out_fault,
    output logic [               3:0]                     out_fault_ep,
    output logic [AXI_ADDR_WIDTH-1:4]                     out_fault_desc,

    // completion and setup events
    output logic   in_event_valid,
    output event_t in_event_data,
    input  logic   in_event_ready,
    output logic   out_event_valid,
    output event_t out_event_data,
    input  logic   out_event_ready,
    output logic   setup_event_valid,
    output event_t setup_event_data,
    input  logic   setup_event_ready,

    output logic drained,
    output logic busy
);

  assign ep.halt_req = halt_req;
  assign ep.halt_ep = halt_ep;
  assign dw.flush = flush;

  localparam int unsigned DirOut = 0;
  localparam int unsigned DirIn = 1;
  localparam int unsigned InPacketDescs = 4;

  // one service per direction, indexed by the direction bit of the endpoint
  logic [1:0][STREAM_ID_WIDTH-1:0] service_stream;
  logic [1:0][PKT_LEN_WIDTH-1:0] service_max_packet;
  logic [1:0] service_fault;
  logic [1:0] service_done;
  logic [1:0] service_idle;
  logic [1:0] service_active;
  logic [1:0] fetch_stop;
  logic [1:0] ring_fault;

  // descriptors
  logic [1:0][FETCH_DEPTH-1:0] entry_valid;
  // OUT sizes packets from every entry and IN from the first four, and both
  // address only the head
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][FETCH_DEPTH-1:0][DESC_LEN_WIDTH-1:0] entry_remain;
  logic [1:0][FETCH_DEPTH-1:0] entry_chain;
  logic [1:0][FETCH_DEPTH-1:0][AXI_ADDR_WIDTH-1:0] entry_addr;
  logic [1:0][FETCH_DEPTH-1:0] entry_ioc;
  logic [1:0][FETCH_DEPTH-1:0][AXI_ADDR_WIDTH-1:4] entry_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] head_update;
  logic [1:0][AXI_ADDR_WIDTH-1:0] head_addr;
  logic [1:0][DESC_LEN_WIDTH-1:0] head_remain;
  logic [1:0] head_pop;

  // engines
  logic in_active;
  logic out_active;
  logic in_planning;
  logic in_starved;
  logic in_drained;
  logic completion_push;
  logic [3:0] completion_ep;
  logic [7:0] completion_tag;
  logic [AXI_ADDR_WIDTH-1:4] completion_desc;
  logic completion_full;
  logic completion_empty;
  logic out_mapping;
  logic out_zero_head;
  logic out_starved;
  logic out_drained;
  logic in_packet_start;
  logic [4:0] in_space;
  ep_ring_t [1:0] ring_position;
  logic out_packet_start;
  logic [2*EP_NUM-1:0] ep_enable;
  logic out_end_take;
  logic [EP_NUM-1:0] out_end_waiting;
  logic [EP_NUM-1:0] out_end_hold;
  logic [EP_NUM-1:0] out_end_due;
  logic [EP_NUM-1:0] out_work;

  // one IN and one OUT service at a time
  assign in_active = service_active[DirIn];
  assign out_active = service_active[DirOut];
  assign out_packet_start = dr.rd_start && !dr.rd_setup;

  always_comb begin
    for (int unsigned e = 0; e < 2 * EP_NUM; e++) begin
      ep_enable[e] = ep_cfg[e].enable;
    end
  end

  lud_dma_ring #(
      .FETCH_DEPTH(FETCH_DEPTH),
      .IN_FETCH_DEPTH(IN_FETCH_DEPTH),
      .SERVICE_PACKETS(SERVICE_PACKETS)
  ) u_ring (
      .clk(clk),
      .rst(rst),
      .enable(enable),
      .resetting(resetting),
      .cache_drop_all(resetting || !run),
      .cache_drop(ep_cmd),
      .cache_drop_ep(ep_cmd_ep),
      .cache_halt(halt_req),
      .cache_halt_ep(halt_ep),
      .ep_enable(ep_enable),
      .svc_valid(ep.svc_valid),
      .svc_ep(ep.svc_ep),
      .svc_stream(ep.svc_stream),
      .svc_max_packet(ep.svc_cfg.max_packet),
      .svc_ring(ep.svc_ring),
      .svc_ready(ep.svc_ready),
      .svc_ready_dir(ep.svc_ready_dir),
      .upd_valid(ep.upd_valid),
      .upd_ep(ep.upd_ep),
      .upd_ring(ep.upd_ring),
      .upd_no_work(ep.upd_no_work),
      .desc_req(desc_req),
      .desc_addr(desc_addr),
      .desc_grant(desc_grant),
      .desc_rvalid(desc_rvalid),
      .desc_rdata(desc_rdata),
      .desc_rerror(desc_rerror),
      .service_ep(service_ep),
      .service_stream(service_stream),
      .service_max_packet(service_max_packet),
      .service_fault(service_fault),
      .service_done(service_done),
      .service_idle(service_idle),
      .service_active(service_active),
      .fetch_start(fetch_start),
      .fetch_stop(fetch_stop),
      .entry_valid(entry_valid),
      .entry_addr(entry_addr),
      .entry_remain(entry_remain),
      .entry_chain(entry_chain),
      .entry_ioc(entry_ioc),
      .entry_desc(entry_desc),
      .head_update(head_update),
      .head_addr(head_addr),
      .head_remain(head_remain),
      .head_pop(head_pop),
      .fetch_fault(ring_fault),
      .fetch_fault_axi(fetch_fault_axi),
      .fetch_fault_desc(fetch_fault_desc),
      .engine_busy({in_planning, out_mapping}),
      .engine_zero_head({1'b0, out_zero_head}),
      .engine_starved({in_starved, out_starved}),
      .engine_drained({in_drained, out_drained}),
      .packet_start({in_packet_start, out_packet_start}),
      .engine_fault({in_fault, out_fault}),
      .engine_fault_ep({in_fault_ep, out_fault_ep}),
      .no_room({in_space == '0, !out_work[service_ep[DirOut][3:0]]}),
      .position(ring_position)
  );

  // a descriptor fault counts once, while its service runs
  assign fetch_fault = ring_fault & service_active & ~service_fault;

  // epsch holds the IN endpoint of a stream switch, and one whose position queue is full
  assign in_space = ep.in_hold[service_ep[DirIn][3:0]] ? '0 :
      pbuf_status.in_space[service_ep[DirIn][3:0]];
  assign ep.pos_valid = in_packet_start;
  assign ep.pos_ep = service_ep[DirIn][3:0];
  always_comb begin
    ep.pos_context = '0;
    ep.pos_context.deq = ring_position[DirIn].deq_ptr;
    ep.pos_context.cycle = ring_position[DirIn].cycle;
    ep.pos_context.kind = SCTX_KIND_RING;
    ep.pos_context.done = ring_position[DirIn].done;
  end

  // IN prefetch
  lud_dma_in #(
      .PACKET_DESCS(InPacketDescs)
  ) u_in (
      .clk(clk),
      .rst(rst),
      .active(in_active),
      .ep(service_ep[DirIn][3:0]),
      .max_packet(service_max_packet[DirIn]),
      .stream(service_stream[DirIn]),
      .iso(ep_cfg[{1'b1, service_ep[DirIn][3:0]}].ep_type == EP_ISOCH),
      .stop(fetch_stop[DirIn] || service_done[DirIn] || resetting),
      .discard(resetting),
      .space(in_space),
      .planning(in_planning),
      .packet_started(in_packet_start),
      .starved(in_starved),
      .drained(in_drained),
      .entry_valid(in_active ? entry_valid[DirIn][InPacketDescs-1:0] : '0),
      .entry_addr(entry_addr[DirIn][0]),
      .entry_remain(entry_remain[DirIn][InPacketDescs-1:0]),
      .entry_chain(entry_chain[DirIn][InPacketDescs-1:0]),
      .entry_ioc(entry_ioc[DirIn][0]),
      .entry_desc(entry_desc[DirIn][0]),
      .head_update(head_update[DirIn]),
      .head_addr(head_addr[DirIn]),
      .head_remain(head_remain[DirIn]),
      .head_pop(head_pop[DirIn]),
      .data_req(rd_data_req),
      .data_addr(rd_data_addr),
      .data_len(rd_data_len),
      .data_grant(rd_data_grant),
      .data_rvalid(rd_data_rvalid),
      .data_rdata(rd_data_rdata),
      .data_rerror(rd_data_rerror),
      .data_rready(rd_data_rready),
      .data_fault(in_fault),
      .data_fault_ep(in_fault_ep),
      .data_fault_desc(in_fault_desc),
      .dw_open(dw.open),
      .dw_open_ready(dw.open_ready),
      .dw_open_ep(dw.open_ep),
      .dw_open_length(dw.open_length),
      .dw_open_stream(dw.open_stream),
      .dw_open_tag(dw.open_tag),
      .dw_wr_valid(dw.wr_valid),
      .dw_wr_data(dw.wr_data),
      .dw_wr_error(dw.wr_error),
      .dw_wr_ready(dw.wr_ready),
      .completion_push(completion_push),
      .completion_ep(completion_ep),
      .completion_tag(completion_tag),
      .completion_desc(completion_desc),
      .completion_full(completion_full),
      .in_flight(ep.in_flight)
  );

  lud_dma_done u_done (
      .clk(clk),
      .rst(rst),
      .clear(flush),
      .cancel(in_fault),
      .cancel_ep(in_fault_ep),
      .push(completion_push && !resetting),
      .push_ep(completion_ep),
      .push_tag(completion_tag),
      .push_stream(service_stream[DirIn]),
      .push_desc(completion_desc),
      .full(completion_full),
      .empty(completion_empty),
      .acked(dw.acked),
      .acked_flush(dw.acked_flush),
      .acked_ep(dw.acked_ep),
      .acked_tag(dw.acked_tag),
      .event_valid(in_event_valid),
      .event_data(in_event_data),
      .event_ready(in_event_ready)
  );

  // ends of isochronous OUT transfers whose last packet came without its DPP
  lud_dma_iso_end u_iso_end (
      .clk(clk),
      .rst(rst),
      .resetting(resetting),
      .flush(flush),
      .commit(iso_end.commit),
      .commit_ep(iso_end.commit_ep),
      .commit_page(iso_end.commit_page),
      .discard(iso_end.discard),
      .discard_ep(iso_end.discard_ep),
      .lost_last(iso_end.lost_last),
      .lost_last_ep(iso_end.lost_last_ep),
      .boundary(iso_end.boundary),
      .start(dr.rd_start),
      .start_ep(dr.rd_ep),
      .start_page(dr.rd_page),
      .take(out_end_take),
      .take_ep(service_ep[DirOut][3:0]),
      .ep_cmd(ep_cmd),
      .ep_cmd_ep(ep_cmd_ep),
      .halt_req(halt_req),
      .halt_ep(halt_ep),
      .ep_enable(ep_enable[EP_NUM-1:0]),
      .waiting(out_end_waiting),
      .hold(out_end_hold),
      .due(out_end_due)
  );

  // an endpoint held at an end has no work until its boundary, and one whose end is due has
  assign out_work = (pbuf_status.out_avail & ~out_end_hold) | out_end_due;
  assign iso_end.waiting = out_end_waiting;
  assign iso_end.out_work = out_work;

  // OUT drain
  lud_dma_out #(
      .FETCH_DEPTH(FETCH_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .active(out_active),
      .ep(service_ep[DirOut][3:0]),
      .stream(service_stream[DirOut]),
      .max_packet(service_max_packet[DirOut]),
      .iso(ep_cfg[{1'b0, service_ep[DirOut][3:0]}].ep_type == EP_ISOCH),
      .stop(fetch_stop[DirOut] || service_done[DirOut]),
      .abort(resetting),
      .end_hold(out_end_hold[service_ep[DirOut][3:0]]),
      .end_pending(out_end_due[service_ep[DirOut][3:0]]),
      .end_take(out_end_take),
      .mapping(out_mapping),
      .zero_head(out_zero_head),
      .starved(out_starved),
      .drained(out_drained),
      .out_avail(pbuf_status.out_avail),
      .ep0_setup(pbuf_status.ep0_setup && !resetting && run),
      .entry_valid(out_active ? entry_valid[DirOut] : '0),
      .entry_addr(entry_addr[DirOut][0]),
      .entry_remain(entry_remain[DirOut]),
      .entry_chain(entry_chain[DirOut]),
      .entry_ioc(entry_ioc[DirOut][0]),
      .entry_desc(entry_desc[DirOut][0]),
      .head_update(head_update[DirOut]),
      .head_addr(head_addr[DirOut]),
      .head_remain(head_remain[DirOut]),
      .head_pop(head_pop[DirOut]),
      .dr_req(dr.rd_req),
      .dr_ep(dr.rd_ep),
      .dr_start(dr.rd_start),
      .dr_length(dr.rd_length),
      .dr_setup(dr.rd_setup),
      .dr_valid(dr.rd_valid),
      .dr_data(dr.rd_data),
      .dr_ready(dr.rd_ready),
      .data_req(wr_data_req),
      .data_addr(wr_data_addr),
      .data_len(wr_data_len),
      .data_grant(wr_data_grant),
      .data_wvalid(wr_data_wvalid),
      .data_wdata(wr_data_wdata),
      .data_wstrb(wr_data_wstrb),
      .data_wlast(wr_data_wlast),
      .data_wready(wr_data_wready),
      .data_bvalid(wr_data_bvalid),
      .data_berror(wr_data_berror),
      .data_fault(out_fault),
      .data_fault_ep(out_fault_ep),
      .data_fault_desc(out_fault_desc),
      .completion_valid(out_event_valid),
      .completion_event(out_event_data),
      .completion_ready(out_event_ready),
      .setup_valid(setup_event_valid),
      .setup_event(setup_event_data),
      .setup_ready(setup_event_ready),
      .out_flight(ep.out_flight)
  );

  assign drained = (&service_idle) && in_drained && out_drained;
  assign busy = !drained || !completion_empty;

endmodule
