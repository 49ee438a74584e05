module lud_dma_flat
  import lud_pkg::*;
(
    input logic clk,
    input logic rst,

    // endpoint service
    input logic svc_valid,
    input logic [EP_IDX_WIDTH-1:0] svc_ep,
    input logic [STREAM_ID_WIDTH-1:0] svc_stream,
    input logic [PKT_LEN_WIDTH-1:0] svc_max_packet,
    input logic [$bits(ep_ring_t)-1:0] svc_ring,
    output logic svc_ready,
    output logic [1:0] svc_ready_dir,
    output logic upd_valid,
    output logic [EP_IDX_WIDTH-1:0] upd_ep,
    output logic [$bits(ep_ring_t)-1:0] upd_ring,
    output logic upd_no_work,
    output logic halt_req,
    output logic [EP_IDX_WIDTH-1:0] halt_ep,
    output logic [EP_NUM-1:0] out_flight,
    input logic ep_cmd,
    input logic [EP_IDX_WIDTH-1:0] ep_cmd_ep,

    // stream contexts
    input logic sctx_req_valid,
    output logic sctx_req_ready,
    input logic sctx_req_write,
    input logic [EP_IDX_WIDTH-1:0] sctx_req_ep,
    input logic [STREAM_ID_WIDTH-1:0] sctx_req_stream,
    input logic [SCTX_SLOT_WIDTH-1:0] sctx_req_slot,
    input logic [AXI_ADDR_WIDTH-1:4] sctx_req_addr,
    input logic [$bits(sctx_t)-1:0] sctx_req_context,
    output logic sctx_rsp_valid,
    output logic sctx_rsp_write,
    output logic [SCTX_SLOT_WIDTH-1:0] sctx_rsp_slot,
    output logic sctx_rsp_error,
    output logic [$bits(sctx_t)-1:0] sctx_rsp_context,

    // pbuf write port
    output logic dw_open,
    input logic dw_open_ready,
    output logic [3:0] dw_open_ep,
    output logic [STREAM_ID_WIDTH-1:0] dw_open_stream,
    output logic [PKT_LEN_WIDTH-1:0] dw_open_length,
    output logic [7:0] dw_open_tag,
    output logic dw_wr_valid,
    output logic [WORD_BYTES*8-1:0] dw_wr_data,
    output logic dw_wr_error,
    input logic dw_wr_ready,
    input logic dw_acked,
    input logic dw_acked_flush,
    input logic [3:0] dw_acked_ep,
    input logic [7:0] dw_acked_tag,
    output logic dw_flush,
    input logic dw_flush_done,

    // pbuf read port
    output logic dr_rd_req,
    output logic [3:0] dr_rd_ep,
    input logic dr_rd_start,
    input logic [7:0] dr_rd_page,
    input logic [PKT_LEN_WIDTH-1:0] dr_rd_length,
    input logic dr_rd_setup,
    input logic dr_rd_valid,
    input logic [WORD_BYTES*8-1:0] dr_rd_data,
    input logic dr_rd_last,
    output logic dr_rd_ready,

    // pbuf status
    input logic [EP_NUM*5-1:0] in_space,
    input logic [EP_NUM-1:0] out_avail,
    input logic ep0_setup,
    input logic iso_commit,
    input logic [3:0] iso_commit_ep,
    input logic [7:0] iso_commit_page,
    input logic iso_lost,
    input logic [3:0] iso_lost_ep,
    input logic [EP_NUM-1:0] iso_boundary,
    input logic [2*EP_NUM-1:0] iso_ep,
    input logic [ISO_INTERVAL_WIDTH-1:0] iso_interval,
    input logic iso_valid,

    // event sources
    input logic prot_valid,
    input logic [$bits(event_t)-1:0] prot_data,
    output logic prot_ready,

    // registers and power
    input logic run,
    input logic [AXI_ADDR_WIDTH-1:0] evt_base,
    input logic [15:0] evt_size,
    input logic [15:0] evt_deq,
    output logic [15:0] evt_enq,
    output logic evt_written,
    output logic dma_fatal,
    input logic quiesce,
    output logic busy,
    output logic axi_idle,

    // AXI4 manager
    output logic [AXI_ID_WIDTH-1:0] axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] axi_awaddr,
    output logic [7:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [AXI_DATA_WIDTH-1:0] axi_wdata,
    output logic [AXI_DATA_WIDTH/8-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [AXI_ID_WIDTH-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready,
    output logic [AXI_ID_WIDTH-1:0] axi_arid,
    output logic [AXI_ADDR_WIDTH-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arvalid,
    input logic axi_arready,
    input logic [AXI_ID_WIDTH-1:0] axi_rid,
    input logic [AXI_DATA_WIDTH-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready
);

  lud_ep_dma_if ep ();
  lud_pbuf_dw_if dw ();
  lud_pbuf_dr_if dr ();
  lud_pbuf_status_if status ();
  lud_event_if prot_event ();
  lud_event_if epsch_event ();
  lud_csr_if csr ();
  lud_pmu_if pmu ();
  lud_sctx_if sctx ();

  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] arcache;
  logic [2:0] arprot;

  always_comb begin
    ep.svc_cfg = '0;
    ep.svc_cfg.max_packet = svc_max_packet;
  end
  assign ep.svc_valid = svc_valid;
  assign ep.svc_ep = svc_ep;
  assign ep.svc_stream = svc_stream;
  assign ep.svc_ring = svc_ring;
  assign svc_ready = ep.svc_ready;
  assign svc_ready_dir = ep.svc_ready_dir;
  assign upd_valid = ep.upd_valid;
  assign upd_ep = ep.upd_ep;
  assign upd_ring = ep.upd_ring;
  assign upd_no_work = ep.upd_no_work;
  assign halt_req = ep.halt_req;
  assign halt_ep = ep.halt_ep;
  assign out_flight = ep.out_flight;
  assign ep.in_hold = '0;

  assign dw_open = dw.open;
  assign dw.open_ready = dw_open_ready;
  assign dw_open_ep = dw.open_ep;
  assign dw_open_stream = dw.open_stream;
  assign dw_open_length = dw.open_length;
  assign dw_open_tag = dw.open_tag;
  assign dw_wr_valid = dw.wr_valid;
  assign dw_wr_data = dw.wr_data;
  assign dw_wr_error = dw.wr_error;
  assign dw.wr_ready = dw_wr_ready;
  assign dw.acked = dw_acked;
  assign dw.acked_flush = dw_acked_flush;
  assign dw.acked_ep = dw_acked_ep;
  assign dw.acked_tag = dw_acked_tag;
  assign dw_flush = dw.flush;
  assign dw.flush_done = dw_flush_done;

  assign sctx.req_valid = sctx_req_valid;
  assign sctx_req_ready = sctx.req_ready;
  assign sctx.req_write = sctx_req_write;
  assign sctx.req_ep = sctx_req_ep;
  assign sctx.req_stream = sctx_req_stream;
  assign sctx.req_slot = sctx_req_slot;
  assign sctx.req_addr = sctx_req_addr;
  assign sctx.req_context = sctx_req_context;
  assign sctx_rsp_valid = sctx.rsp_valid;
  assign sctx_rsp_write = sctx.rsp_write;
  assign sctx_rsp_slot = sctx.rsp_slot;
  assign sctx_rsp_error = sctx.rsp_error;
  assign sctx_rsp_context = sctx.rsp_context;

  assign dr_rd_req = dr.rd_req;
  assign dr_rd_ep = dr.rd_ep;
  assign dr.rd_start = dr_rd_start;
  assign dr.rd_page = dr_rd_page;
  assign dr.rd_length = dr_rd_length;
  assign dr.rd_setup = dr_rd_setup;
  assign dr.rd_valid = dr_rd_valid;
  assign dr.rd_data = dr_rd_data;
  assign dr.rd_last = dr_rd_last;
  assign dr_rd_ready = dr.rd_ready;

  assign status.in_space = in_space;
  assign status.out_avail = out_avail;
  assign status.ep0_setup = ep0_setup;
  assign status.out_discarding = 1'b0;
  assign status.in_ready = '0;
  assign status.in_empty = '1;
  assign status.out_space = '0;
  assign status.idle = 1'b1;

  assign prot_event.valid = prot_valid;
  assign prot_event.event_data = prot_data;
  assign prot_ready = prot_event.ready;
  assign epsch_event.valid = 1'b0;
  assign epsch_event.event_data = '0;

  assign csr.run = run;
  assign csr.ep_cmd = ep_cmd;
  assign csr.ep_cmd_ep = ep_cmd_ep;

  always_comb begin
    csr.ep_cfg = '0;
    for (int unsigned e = 0; e < 2 * EP_NUM; e++) begin
      csr.ep_cfg[e].enable  = 1'b1;
      csr.ep_cfg[e].ep_type = iso_ep[e] ? EP_ISOCH : EP_CONTROL;
    end
  end
  assign csr.iso_interval = iso_interval;
  assign csr.iso_valid = iso_valid;
  assign csr.evt_base = evt_base;
  assign csr.evt_size = evt_size;
  assign csr.evt_deq = evt_deq;
  assign evt_enq = csr.evt_enq;
  assign evt_written = csr.evt_written;
  assign dma_fatal = csr.dma_fatal;
  assign pmu.dma_quiesce = quiesce;
  assign busy = pmu.dma_busy;
  assign axi_idle = pmu.dma_axi_idle;

  lud_iso_end_if iso_end ();

  assign iso_end.commit = iso_commit;
  assign iso_end.commit_ep = iso_commit_ep;
  assign iso_end.commit_page = iso_commit_page;
  assign iso_end.discard = 1'b0;
  assign iso_end.discard_ep = '0;
  assign iso_end.lost_last = iso_lost;
  assign iso_end.lost_last_ep = iso_lost_ep;
  assign iso_end.boundary = iso_boundary;

  lud_dma u_dma (
      .clk(clk),
      .rst(rst),
      .ep(ep.dma),
      .dw(dw.dma),
      .dr(dr.dma),
      .pbuf_status(status.user),
      .iso_end(iso_end.dma),
      .prot_event(prot_event.sink),
      .epsch_event(epsch_event.sink),
      .csr(csr.dma),
      .pmu(pmu.dma),
      .sctx(sctx.dma),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(awcache),
      .axi_awprot(awprot),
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
      .axi_arcache(arcache),
      .axi_arprot(arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready)
  );

endmodule
