module lud_dma_chk
  import lud_pkg::*;
#(
    parameter int unsigned DESC_READS  = 9,
    parameter int unsigned OUT_RECORDS = 32
) (
    input logic clk,
    input logic rst,

    // AXI
    input logic [AXI_ID_WIDTH-1:0] axi_awid,
    input logic [AXI_ADDR_WIDTH-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic axi_awvalid,
    input logic axi_awready,
    input logic [AXI_DATA_WIDTH-1:0] axi_wdata,
    input logic [AXI_DATA_WIDTH/8-1:0] axi_wstrb,
    input logic axi_wlast,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic axi_bvalid,
    input logic axi_bready,
    input logic [AXI_ID_WIDTH-1:0] axi_arid,
    input logic [AXI_ADDR_WIDTH-1:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic axi_rlast,

    // descriptors taken and events written
    input logic [1:0] head_pop,
    input logic [1:0] head_update,
    input logic [1:0] upd_request,
    input logic position_taken,
    input logic [1:0][EP_IDX_WIDTH-1:0] service_ep,
    input logic [1:0][AXI_ADDR_WIDTH-1:4] head_desc,
    input logic error_lost,
    input logic desc_grant,
    input logic desc_rvalid,
    input logic dr_valid,
    input logic dr_ready,
    input logic dr_last,
    input logic [PKT_LEN_WIDTH-1:0] source_left,
    input logic event_grant,
    input logic [1:0] service_start,
    input logic [1:0] kept_load,
    // only the type, endpoint and parameter take part in the order check
    /* verilator lint_off UNUSEDSIGNAL */
    input event_t event_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // ring offers and write-backs per direction
    input ep_ring_t       offer_ring,
    input logic     [1:0] fetch_moved,
    input logic     [1:0] upd_grant,
    input ep_ring_t [1:0] upd_ring,

    // IN realigner and OUT source buffer
    input logic                      in_discard,
    input logic [               5:0] in_segments,
    input logic                      in_open,
    input logic [               5:0] in_fill,
    input logic [2*WORD_BYTES*8-1:0] in_window,
    input logic                      in_poisoned,
    input logic [2*WORD_BYTES*8-1:0] out_buffer,
    input logic [               5:0] out_buffer_bytes,

    // OUT write responses waiting for their burst records
    input logic                         out_bvalid,
    input logic                         out_burst_leaves,
    input logic [$clog2(OUT_RECORDS):0] out_responses,

    // isochronous OUT ends of lost last packets
    input logic                            iso_start,
    input logic [       3:0]               iso_start_ep,
    input logic                            iso_lost,
    input logic [       3:0]               iso_lost_ep,
    input logic                            iso_take,
    input logic [       3:0]               iso_take_ep,
    input logic [EP_NUM-1:0]               iso_owed,
    input logic [EP_NUM-1:0][PAGE_WIDTH:0] iso_stale,
    input logic [EP_NUM-1:0][PAGE_WIDTH:0] iso_queued
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned OrderDepth = 64;

  logic [5:0] reads;
  logic [5:0] desc_reads;
  logic [5:0] writes;
  logic [AXI_ADDR_WIDTH-1:4] order[2*EP_NUM][OrderDepth];
  int order_head[2*EP_NUM];
  int order_tail[2*EP_NUM];
  logic order_fault;

  // outstanding transactions, counted from the handshakes
  always_ff @(posedge clk) begin
    if (rst) begin
      reads  <= '0;
      writes <= '0;
    end else begin
      reads  <= reads + 6'(axi_arvalid && axi_arready) - 6'(axi_rvalid && axi_rready && axi_rlast);
      writes <= writes + 6'(axi_awvalid && axi_awready) - 6'(axi_bvalid && axi_bready);
    end
  end

  // completions follow the order in which descriptors were taken
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int e = 0; e < 2 * EP_NUM; e++) begin
        order_head[e] <= 0;
        order_tail[e] <= 0;
      end
      order_fault <= 1'b0;
    end else begin
      order_fault <= 1'b0;
      for (int dir = 0; dir < 2; dir++) begin
        if (head_pop[dir]) begin
          order[service_ep[dir]][order_tail[service_ep[dir]]%OrderDepth] <= head_desc[dir];
          order_tail[service_ep[dir]] <= order_tail[service_ep[dir]] + 1;
        end
      end
      if (event_grant && (event_data.evt_type == EVT_XFER_COMPLETE)) begin
        logic [EP_IDX_WIDTH-1:0] e;
        int h;
        logic found;
        e = event_data.ep;
        h = order_head[e];
        found = 1'b0;
        while (!found && (h < order_tail[e]) && (h < order_head[e] + OrderDepth)) begin
          if (order[e][h%OrderDepth] == event_data.param[AXI_ADDR_WIDTH-1:4]) begin
            found = 1'b1;
          end
          h = h + 1;
        end
        if (!found) begin
          order_fault <= 1'b1;
        end else begin
          order_head[e] <= h;
        end
      end
    end
  end

  // handshakes hold
  assert property (@(posedge clk) disable iff (rst) axi_arvalid && !axi_arready |=>
      axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ) && $stable(
      axi_arid
  ))
  else $error("dma: AR changed before ready");
  assert property (@(posedge clk) disable iff (rst) axi_awvalid && !axi_awready |=>
      axi_awvalid && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ) && $stable(
      axi_awid
  ))
  else $error("dma: AW changed before ready");
  assert property (@(posedge clk) disable iff (rst) axi_wvalid && !axi_wready |=>
      axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ))
  else $error("dma: W changed before ready");

  // burst shape
  assert property (@(posedge clk) disable iff (rst) axi_arvalid |->
      (axi_arlen < 8'd16) && (axi_araddr[3:0] == '0) &&
      ({1'b0, axi_araddr[11:0]} + (13'(axi_arlen) + 13'd1) * 13'd16 <= 13'(PageBytes)))
  else $error("dma: read burst too long or across 4 KiB");
  assert property (@(posedge clk) disable iff (rst) axi_awvalid |->
      (axi_awlen < 8'd16) && (axi_awaddr[3:0] == '0) &&
      ({1'b0, axi_awaddr[11:0]} + (13'(axi_awlen) + 13'd1) * 13'd16 <= 13'(PageBytes)))
  else $error("dma: write burst too long or across 4 KiB");

  // outstanding limits
  assert property (@(posedge clk) disable iff (rst) reads <= 6'(AXI_OUTSTANDING))
  else $error("dma: %0d reads outstanding", reads);
  assert property (@(posedge clk) disable iff (rst) writes <= 6'(AXI_OUTSTANDING))
  else $error("dma: %0d writes outstanding", writes);

  // the last word from pbuf is the last word of the packet being drained
  assert property (@(posedge clk) disable iff (rst) dr_valid && dr_ready |->
      (dr_last == (source_left <= PKT_LEN_WIDTH'(WORD_BYTES))))
  else $error("dma: pbuf packet end differs from its length");

  // descriptor reads of both fetch units, whose owners wait in an eight-entry queue
  always_ff @(posedge clk) begin
    if (rst) begin
      desc_reads <= '0;
    end else begin
      desc_reads <= desc_reads + 6'(desc_grant) - 6'(desc_rvalid);
    end
  end

  assert property (@(posedge clk) disable iff (rst) (desc_reads <= 6'(DESC_READS)) &&
      !(desc_rvalid && (desc_reads == '0)))
  else $error("dma: %0d descriptor reads outstanding", desc_reads);

  // every endpoint error is queued
  assert property (@(posedge clk) disable iff (rst) !error_lost)
  else $error("dma: endpoint error lost on a full queue");

  // descriptor completion order
  assert property (@(posedge clk) disable iff (rst) !order_fault)
  else $error("dma: completion out of descriptor order");

  // kept descriptors are placed only in the cycle after a service start
  for (genvar d = 0; d < 2; d++) begin : g_kept
    assert property (@(posedge clk) disable iff (rst) kept_load[d] |-> $past(service_start[d]))
    else $error("dma: kept descriptors placed outside a service start");
  end

  // A service that took no descriptor and followed no link writes back the
  // position it was offered, bytes to skip included.
  ep_ring_t [1:0] offered;
  logic [1:0] moved;

  always_ff @(posedge clk) begin
    if (rst) begin
      offered <= '0;
      moved   <= '0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (service_start[d]) begin
          offered[d] <= offer_ring;
          moved[d]   <= 1'b0;
        end else if (fetch_moved[d]) begin
          moved[d] <= 1'b1;
        end
      end
    end
  end

  for (genvar d = 0; d < 2; d++) begin : g_resume
    assert property (@(posedge clk) disable iff (rst)
        upd_grant[d] && !offered[d].desc_valid && !moved[d] && !fetch_moved[d] |->
        (upd_ring[d].deq_ptr == offered[d].deq_ptr) && (upd_ring[d].cycle == offered[d].cycle) &&
        (upd_ring[d].done == offered[d].done))
    else $error("dma: write-back lost the offered position or its bytes to skip");
  end

  // the write-back and the IN position see no head move in their cycle
  for (genvar d = 0; d < 2; d++) begin : g_settled
    assert property (@(posedge clk) disable iff (rst) upd_request[d] |-> !head_update[d] &&
        !head_pop[d])
    else $error("dma: head entry moved while its write-back was requested");
  end
  assert property (@(posedge clk) disable iff (rst) position_taken |-> !head_update[1])
  else $error("dma: IN head entry moved while its position was taken");

  // Both engines append bytes with an OR above their count, so nothing may sit
  // above it, and an IN packet opens on an empty realigner.
  assert property (@(posedge clk) disable iff (rst) (in_window >> (8 * in_fill)) == '0)
  else $error("dma: IN realigner holds bytes above its count");
  assert property (@(posedge clk) disable iff (rst) (out_buffer >> (8 * out_buffer_bytes)) == '0)
  else $error("dma: OUT buffer holds bytes above its count");
  assert property (@(posedge clk) disable iff (rst) in_open |->
      (in_fill == '0) && (in_window == '0) && !in_poisoned)
  else $error("dma: IN packet opened with %0d bytes left in the realigner", in_fill);
  assert property (@(posedge clk) disable iff (rst) $fell(in_discard) |-> (in_segments == '0))
  else $error("dma: discard ended with IN segments in flight");

  // every write response waits for its burst record, up to the record queue
  logic [$clog2(OUT_RECORDS):0] responses;

  always_ff @(posedge clk) begin
    if (rst) begin
      responses <= '0;
    end else begin
      responses <= responses + ($clog2(OUT_RECORDS) + 1)'(out_bvalid) -
          ($clog2(OUT_RECORDS) + 1)'(out_burst_leaves);
    end
  end

  assert property (@(posedge clk) disable iff (rst) (out_responses == responses) &&
      (responses <= ($clog2(
      OUT_RECORDS
  ) + 1)'(OUT_RECORDS)))
  else $error("dma: %0d OUT write responses waiting, %0d counted", responses, out_responses);
  assert property (@(posedge clk) disable iff (rst) out_burst_leaves |-> (responses != '0))
  else $error("dma: OUT burst record left before its write response");

  // no packet starts past an owed end, and a second end follows a packet
  for (genvar e = 0; e < EP_NUM; e++) begin : g_iso_end
    assert property (@(posedge clk) disable iff (rst) iso_stale[e] <= iso_queued[e])
    else
      $error("dma: EP %0d %0d OUT packets voided with %0d queued", e, iso_stale[e], iso_queued[e]);
    assert property (@(posedge clk) disable iff (rst)
        iso_start && (iso_start_ep == 4'(e)) |-> !iso_owed[e])
    else $error("dma: EP %0d OUT packet started past its transfer's end", e);
    assert property (@(posedge clk) disable iff (rst)
        iso_lost && (iso_lost_ep == 4'(e)) && iso_owed[e] && !(iso_take && (iso_take_ep == 4'(e))) |->
        (iso_queued[e] != '0))
    else $error("dma: EP %0d second OUT end with no packet after the first", e);
  end

  // service starts, those on kept descriptors and descriptor reads, printed with +DMA_STATS
  longint unsigned stat_starts;
  longint unsigned stat_kept;
  longint unsigned stat_desc_reads;

  always_ff @(posedge clk) begin
    if (rst) begin
      stat_starts <= '0;
      stat_kept <= '0;
      stat_desc_reads <= '0;
    end else begin
      stat_starts <= stat_starts + 64'(service_start[0]) + 64'(service_start[1]);
      stat_kept <= stat_kept + 64'(kept_load[0]) + 64'(kept_load[1]);
      stat_desc_reads <= stat_desc_reads + 64'(desc_grant);
    end
  end

  final begin
    if ($test$plusargs("DMA_STATS")) begin
      $display("dma: %0d service starts, %0d on kept descriptors, %0d descriptor reads",
               stat_starts, stat_kept, stat_desc_reads);
    end
  end

endmodule
