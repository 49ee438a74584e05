module lud_pbuf
  import lud_pkg::*;
#(
    parameter int unsigned RESERVE_PAGES = RX_RESERVE_PAGES
) (
    input logic clk,
    input logic rst,
    lud_pbuf_lw_if.pbuf lw,
    lud_pbuf_lr_if.pbuf lr,
    lud_pbuf_prot_if.pbuf prot,
    lud_pbuf_status_if.pbuf status,
    lud_pbuf_dw_if.pbuf dw,
    lud_pbuf_dr_if.pbuf dr,
    lud_csr_if.pbuf csr,
    lud_pmu_if.pbuf pmu
);

  localparam int unsigned Ports = 4;
  localparam int unsigned PortDmaWrite = 0;
  localparam int unsigned PortDmaRead = 1;
  localparam int unsigned PortLinkWrite = 2;
  localparam int unsigned PortLinkRead = 3;
  localparam int unsigned SlotWidth = 9;
  localparam int unsigned WordWidth = WORD_BYTES * 8;
  localparam int unsigned MaxPages = 5;
  localparam int unsigned PageIndexWidth = $clog2(MaxPages + 1);
  localparam int unsigned CountWidth = PAGE_WIDTH + 1;

  // bank rotation
  logic [Ports-1:0][3:0] port_bank;
  logic [Ports-1:0] port_access;
  logic [Ports-1:0][PAGE_WIDTH-1:0] port_page;
  logic [WordWidth-1:0] dma_write_data;
  logic [WordWidth-1:0] link_write_data;
  logic [WordWidth-1:0] dma_read_data;
  logic [WordWidth-1:0] link_read_data;

  // allocator
  logic pop_link_req;
  logic pop_dma_req;
  logic pop_link_grant;
  logic pop_dma_grant;
  logic free_head_valid;
  logic [PAGE_WIDTH-1:0] free_head;
  logic [CountWidth-1:0] free_count;
  logic free_queue_empty;
  logic splice_idle;
  logic [3:0] free_valid;
  logic [3:0][PAGE_WIDTH-1:0] free_page;
  logic [3:0] free_in;
  logic [3:0][3:0] free_ep;
  logic in_returned;
  logic [3:0] in_returned_ep;
  logic [PageIndexWidth-1:0] in_returned_count;
  logic in_queues_empty;
  logic head_free;
  logic [PAGE_WIDTH-1:0] head_free_page;
  logic [3:0] head_free_ep;
  logic release_free;
  logic [PAGE_WIDTH-1:0] release_free_page;
  logic [3:0] release_free_ep;
  logic out_empty;
  logic flush;
  logic flush_q;
  logic [CountWidth-1:0] rx_held;

  // link write port
  logic lw_active;
  logic lw_drained;
  logic [3:0] lw_start_bank;
  logic [PageIndexWidth-1:0] lw_page_total;
  logic [MaxPages-1:0][PAGE_WIDTH-1:0] lw_pages;
  logic lw_page_req;
  logic [PAGE_WIDTH-1:0] lw_first;
  logic lw_close_q;
  logic [PKT_LEN_WIDTH-1:0] lw_close_length_q;

  // dma write port
  logic dw_active;
  logic dw_drained;
  logic [PageIndexWidth-1:0] dw_page_total;
  logic [MaxPages-1:0][PAGE_WIDTH-1:0] dw_pages;
  logic [7:0] dw_word_count;
  logic [7:0] dw_committed;
  logic dw_page_req;
  logic dw_open_fire;
  logic dw_open_allowed;
  logic dw_reserve_ok;
  logic dw_quota_ok;
  logic [7:0] dw_open_words;
  logic [PageIndexWidth-1:0] dw_open_pages;
  logic [7:0] dw_words;
  logic [3:0] dw_ep;
  logic [PAGE_WIDTH-1:0] dw_first;
  logic dw_close;
  logic dw_tracking;
  logic dw_valid_gated;

  // read ports
  logic dr_lookup;
  logic [PAGE_WIDTH-1:0] dr_lookup_page;
  logic dr_start;
  logic dr_start_discard;
  logic dr_start_read;
  logic dr_read_done;
  logic dr_discard_done;
  logic [PAGE_WIDTH-1:0] dr_start_page;
  logic [3:0] dr_start_ep;
  logic dr_start_setup;
  logic dr_start_empty;
  logic [PKT_LEN_WIDTH-1:0] dr_read_length;
  logic [MaxPages-1:1][PAGE_WIDTH-1:0] dr_pages;
  logic [PageIndexWidth-1:0] dr_count;
  logic [3:0] dr_bank;
  logic [PKT_LEN_WIDTH-1:0] dr_length;
  logic dr_active;
  logic dr_done;
  logic [PAGE_WIDTH-1:0] dr_page;
  logic [3:0] dr_ep;
  logic [PageIndexWidth-1:0] dr_page_total;
  logic dr_read;
  logic [PAGE_WIDTH-1:0] dr_read_page;
  logic lr_active;
  logic [PAGE_WIDTH-1:0] lr_page;
  logic [SlotWidth-1:0] lr_limit;
  logic lr_read;
  logic [PAGE_WIDTH-1:0] lr_read_page;
  logic [MaxPages-1:1][PAGE_WIDTH-1:0] lr_record_pages;
  logic lr_start_q;
  logic lr_live_q;
  logic lr_follow;
  logic lr_poisoned;
  logic [EP_NUM-1:0] in_queue_ready;
  logic [EP_NUM-1:0] in_blocked;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_queue_overflow;
  logic chain_valid;
  logic [MaxPages-1:0][PAGE_WIDTH-1:0] chain_pages;
  logic [PageIndexWidth-1:0] chain_count;
  logic [CountWidth-1:0] dw_owed;
  logic [7:0] lw_word_count;
  logic [7:0] lw_committed;
  logic lw_ready;
  logic [3:0] dw_start_bank;
  logic lr_done;
  logic dr_dry;
  logic rx_slot_overflow;
  logic rx_slot_missing;
  logic thb_overflow;
  logic thb_missing;
  /* verilator lint_on UNUSEDSIGNAL */

  // quotas by direction
  logic [EP_NUM-1:0][PAGE_WIDTH:0] quota_in;
  logic [EP_NUM-1:0][PAGE_WIDTH:0] quota_out;

  for (genvar e = 0; e < EP_NUM; e++) begin : g_quota
    assign quota_in[e]  = csr.ep_cfg[EP_NUM+e].quota_pages;
    assign quota_out[e] = csr.ep_cfg[e].quota_pages;
  end

  // banks
  lud_pbuf_banks u_banks (
      .clk(clk),
      .rst(rst),
      .port_access(port_access),
      .port_page(port_page),
      .port_bank(port_bank),
      .dma_write_data(dma_write_data),
      .link_write_data(link_write_data),
      .dma_read_data(dma_read_data),
      .link_read_data(link_read_data)
  );

  // Flush after a bus reset, once no DPP is open on the link write port and
  // every received DPP has been committed or dropped. A handle from before the
  // flush can then never reach the queues.
  logic lw_quiet;

  assign lw_quiet = !lw_active && !lw.open && !lw_close_q && (rx_held == '0);
  assign flush = dw.flush && !flush_q && lw_quiet;

  always_ff @(posedge clk) begin
    if (rst) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= dw.flush && (flush_q || flush);
    end
  end

  assign dw.flush_done = flush_q;

  // page allocation
  assign pop_link_req = lw.open || lw_page_req;
  assign pop_dma_req = dw_open_fire || dw_page_req;

  assign free_valid = {prot.out_drop, release_free, head_free, dr_done};
  assign free_page = {prot.out_drop_page, release_free_page, head_free_page, dr_page};
  assign free_in = 4'b0110;
  assign free_ep = {4'd0, release_free_ep, head_free_ep, 4'd0};

  lud_pbuf_alloc #(
      .MAX_PAGES(MaxPages)
  ) u_alloc (
      .clk(clk),
      .rst(rst),
      .flush(flush),
      .pop_link_req(pop_link_req),
      .pop_dma_req(pop_dma_req),
      .pop_link_grant(pop_link_grant),
      .pop_dma_grant(pop_dma_grant),
      .free_head_valid(free_head_valid),
      .free_head(free_head),
      .free_count(free_count),
      .link_close(lw_close_q),
      .link_close_first(lw_first),
      .link_close_tail(lw_pages[MaxPages-1:1]),
      .link_close_count(lw_page_total),
      .link_close_bank(lw_start_bank),
      .link_close_length(lw_close_length_q),
      .dma_close(dw_close),
      .dma_close_first(dw_first),
      .dma_close_tail(dw_pages[MaxPages-1:1]),
      .dma_close_count(dw_page_total),
      .out_lookup(dr_lookup),
      .out_lookup_page(dr_lookup_page),
      .out_pages(dr_pages),
      .out_count(dr_count),
      .out_bank(dr_bank),
      .out_length(dr_length),
      .in_lookup(lr.rd_req),
      .in_lookup_page(lr.rd_handle.page),
      .in_pages(lr_record_pages),
      .free_valid(free_valid),
      .free_page(free_page),
      .free_in(free_in),
      .free_ep(free_ep),
      .in_returned(in_returned),
      .in_returned_ep(in_returned_ep),
      .in_returned_count(in_returned_count),
      .chain_valid(chain_valid),
      .chain_pages(chain_pages),
      .chain_count(chain_count),
      .free_queue_empty(free_queue_empty),
      .free_queue_overflow(free_queue_overflow),
      .splice_idle(splice_idle)
  );

  // link write port
  assign lw.avail = (free_count >= CountWidth'(MaxPages));
  assign lw.next_page = free_head;

  lud_pbuf_wport #(
      .MAX_PAGES(MaxPages)
  ) u_lw_port (
      .clk(clk),
      .rst(rst),
      .flush(flush),
      .open(lw.open),
      .open_page(free_head),
      .open_aligned(1'b0),
      .close(lw.close),
      .active(lw_active),
      .drained(lw_drained),
      .start_bank(lw_start_bank),
      .page_total(lw_page_total),
      .pages(lw_pages),
      .word_count(lw_word_count),
      .committed(lw_committed),
      .wr_valid(lw.wr_valid),
      .wr_data(lw.wr_data),
      .wr_ready(lw_ready),
      .page_req(lw_page_req),
      .page_grant(pop_link_grant),
      .page_new(free_head),
      .slot_bank(port_bank[PortLinkWrite]),
      .ram_write(port_access[PortLinkWrite]),
      .ram_page(port_page[PortLinkWrite]),
      .ram_wdata(link_write_data)
  );

  // close records are taken a cycle late, when the last page is registered
  assign lw_first = lw_pages[0];

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      lw_close_q <= 1'b0;
      lw_close_length_q <= '0;
    end else begin
      lw_close_q <= lw.close;
      if (lw.close) begin
        lw_close_length_q <= lw.close_length;
      end
    end
  end

  // dma write port
  assign dw_open_words = 8'((dw.open_length + PKT_LEN_WIDTH'(WORD_BYTES - 1)) >> 4);
  assign dw_open_pages = (dw_open_words == '0) ? PageIndexWidth'(1) :
      PageIndexWidth'((dw_open_words + 8'd15) >> 4);
  assign dw_open_allowed = dw_reserve_ok && dw_quota_ok;
  assign dw.open_ready = !dw_active && dw_drained && !flush && !pop_link_req && free_head_valid &&
      dw_open_allowed;
  assign dw_open_fire = dw.open && dw.open_ready;
  assign dw_valid_gated = dw.wr_valid && dw_active && (dw_word_count != dw_words);
  assign dw_close = dw_active && (dw_word_count == dw_words);
  assign dw_tracking = dw_active || !dw_drained;

  assign dw_first = dw_pages[0];

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      dw_words <= '0;
      dw_ep <= '0;
    end else if (dw_open_fire) begin
      dw_words <= dw_open_words;
      dw_ep <= dw.open_ep;
    end
  end

  lud_pbuf_wport #(
      .MAX_PAGES(MaxPages)
  ) u_dw_port (
      .clk(clk),
      .rst(rst),
      .flush(flush),
      .open(dw_open_fire),
      .open_page(free_head),
      .open_aligned(1'b1),
      .close(dw_close),
      .active(dw_active),
      .drained(dw_drained),
      .start_bank(dw_start_bank),
      .page_total(dw_page_total),
      .pages(dw_pages),
      .word_count(dw_word_count),
      .committed(dw_committed),
      .wr_valid(dw_valid_gated),
      .wr_data(dw.wr_data),
      .wr_ready(dw.wr_ready),
      .page_req(dw_page_req),
      .page_grant(pop_dma_grant),
      .page_new(free_head),
      .slot_bank(port_bank[PortDmaWrite]),
      .ram_write(port_access[PortDmaWrite]),
      .ram_page(port_page[PortDmaWrite]),
      .ram_wdata(dma_write_data)
  );

  // IN queues

  lud_pbuf_inq #(
      .MAX_PAGES(MaxPages)
  ) u_inq (
      .clk(clk),
      .rst(rst),
      .flush(flush),
      .quota_in(quota_in),
      .cut_through_words(csr.cut_through_words),
      .dw_open(dw_open_fire),
      .dw_open_ep(dw.open_ep),
      .dw_open_page(free_head),
      .dw_open_length(dw.open_length),
      .dw_open_stream(dw.open_stream),
      .dw_open_tag(dw.open_tag),
      .dw_open_pages(dw_open_pages),
      .quota_ok(dw_quota_ok),
      .dw_tracking(dw_tracking),
      .dw_ep(dw_ep),
      .dw_first(dw_first),
      .dw_words(dw_words),
      .dw_committed(dw_committed),
      .in_next(prot.in_next),
      .in_next_ep(prot.in_next_ep),
      .in_next_valid(prot.in_next_valid),
      .in_next_handle(prot.in_next_handle),
      .in_next_stream(prot.in_next_stream),
      .in_next_last(prot.in_next_last),
      .in_ack(prot.in_ack),
      .in_ack_ep(prot.in_ack_ep),
      .in_rewind(prot.in_rewind),
      .in_rewind_ep(prot.in_rewind_ep),
      .in_flush(prot.in_flush),
      .in_flush_ep(prot.in_flush_ep),
      .thb_take(lr.thb_take),
      .thb_take_page(lr.thb_take_page),
      .thb_release(lr.thb_release),
      .thb_release_page(lr.thb_release_page),
      .acked(dw.acked),
      .acked_flush(dw.acked_flush),
      .acked_ep(dw.acked_ep),
      .acked_tag(dw.acked_tag),
      .head_free(head_free),
      .head_free_page(head_free_page),
      .head_free_ep(head_free_ep),
      .release_free(release_free),
      .release_free_page(release_free_page),
      .release_free_ep(release_free_ep),
      .in_returned(in_returned),
      .in_returned_ep(in_returned_ep),
      .in_returned_count(in_returned_count),
      .in_ready(in_queue_ready),
      .in_space(status.in_space),
      .in_empty(status.in_empty),
      .in_queues_empty(in_queues_empty),
      .thb_overflow(thb_overflow),
      .thb_missing(thb_missing)
  );

  // IN packets with read errors
  lud_pbuf_poison u_poison (
      .clk(clk),
      .rst(rst),
      .flush(flush),
      .dw_open(dw_open_fire),
      .dw_open_page(free_head),
      .dw_accept(dw_valid_gated && dw.wr_ready),
      .dw_error(dw.wr_error),
      .dw_first(dw_first),
      .dw_ep(dw_ep),
      .in_flush(prot.in_flush),
      .in_flush_ep(prot.in_flush_ep),
      .lr_page(lr_page),
      .lr_poisoned(lr_poisoned),
      .ep_blocked(in_blocked)
  );

  assign status.in_ready = in_queue_ready & ~in_blocked;

  // OUT queues
  lud_pbuf_outq #(
      .RESERVE_PAGES(RESERVE_PAGES),
      .MAX_PAGES(MaxPages)
  ) u_outq (
      .clk(clk),
      .rst(rst),
      .flush(flush),
      .quota_out(quota_out),
      .free_count(free_count),
      .lw_pop(pop_link_grant),
      .dw_pop(pop_dma_grant),
      .lw_close(lw_close_q),
      .lw_close_page(lw_first),
      .lw_close_count(lw_page_total),
      .dw_open(dw_open_fire),
      .dw_open_pages(dw_open_pages),
      .reserve_ok(dw_reserve_ok),
      .out_commit(prot.out_commit),
      .out_commit_ep(prot.out_commit_ep),
      .out_commit_page(prot.out_commit_handle.page),
      .out_commit_setup(prot.out_commit_setup),
      .out_commit_empty(prot.out_commit_handle.length == '0),
      .out_drop(prot.out_drop),
      .out_drop_page(prot.out_drop_page),
      .out_discard(prot.out_discard),
      .out_discard_ep(prot.out_discard_ep),
      .dr_req(dr.rd_req && !flush),
      .dr_ep(dr.rd_ep),
      .dr_busy(dr_active),
      .dr_lookup(dr_lookup),
      .dr_lookup_page(dr_lookup_page),
      .dr_start(dr_start),
      .dr_start_discard(dr_start_discard),
      .dr_start_page(dr_start_page),
      .dr_start_ep(dr_start_ep),
      .dr_start_setup(dr_start_setup),
      .dr_start_empty(dr_start_empty),
      .dr_done(dr_done),
      .dr_done_ep(dr_ep),
      .dr_done_count(dr_page_total),
      .out_avail(status.out_avail),
      .out_space(status.out_space),
      .ep0_setup(status.ep0_setup),
      .rx_held(rx_held),
      .dw_owed(dw_owed),
      .out_empty(out_empty),
      .rx_slot_overflow(rx_slot_overflow),
      .rx_slot_missing(rx_slot_missing),
      .discard_busy(status.out_discarding)
  );

  // OUT drain to dma, one cycle after the head lookup. A discarded packet is
  // freed in the next cycle without a read.
  assign dr_start_read = dr_start && !dr_start_discard;
  assign dr_done = dr_read_done || dr_discard_done;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      dr_discard_done <= 1'b0;
    end else begin
      dr_discard_done <= dr_start && dr_start_discard;
    end
  end

  // A packet committed with length 0 reads no word of its pages, which prot uses
  // to queue a lost isochronous last packet as an end mark. The pages are freed
  // with the done as for any packet.
  assign dr_read_length = dr_start_empty ? '0 : dr_length;

  assign dr.rd_start = dr_start_read;
  assign dr.rd_page = dr_start_page;
  assign dr.rd_length = dr_read_length;
  assign dr.rd_setup = dr_start_setup;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      dr_page <= '0;
      dr_ep <= '0;
      dr_page_total <= '0;
    end else if (dr_start) begin
      dr_page <= dr_start_page;
      dr_ep <= dr_start_ep;
      dr_page_total <= dr_count;
    end
  end

  lud_pbuf_rport #(
      .SLOT_WIDTH(SlotWidth),
      .MAX_PAGES (MaxPages)
  ) u_dr_port (
      .clk(clk),
      .rst(rst),
      .flush(flush),
      .start(dr_start_read),
      .start_page(dr_start_page),
      .start_bank(dr_bank),
      .word_total(SlotWidth'((dr_read_length + PKT_LEN_WIDTH'(WORD_BYTES - 1)) >> 4)),
      .word_limit('1),
      .active(dr_active),
      .done(dr_read_done),
      .pages_load(dr_start_read),
      .pages_in(dr_pages),
      .rd_valid(dr.rd_valid),
      .rd_data(dr.rd_data),
      .rd_last(dr.rd_last),
      .rd_dry(dr_dry),
      .rd_ready(dr.rd_ready),
      .slot_bank(port_bank[PortDmaRead]),
      .ram_read(dr_read),
      .ram_page(dr_read_page),
      .ram_rdata(dma_read_data)
  );

  assign port_access[PortDmaRead] = dr_read;
  assign port_page[PortDmaRead]   = dr_read_page;

  // link read port, limited by the words committed while dma still writes the
  // packet, and stopped at once on a packet with a read error, whose next word
  // is then reported dry. IN packets always start at bank 0. The page list comes from the
  // record one cycle after the request, or from the dma write port while that
  // port still owns the packet.
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      lr_page <= '0;
      lr_start_q <= 1'b0;
      lr_live_q <= 1'b0;
    end else begin
      lr_start_q <= lr.rd_req;
      lr_live_q  <= lr.rd_req && dw_tracking && (lr.rd_handle.page == dw_first);
      if (lr.rd_req) begin
        lr_page <= lr.rd_handle.page;
      end
    end
  end

  assign lr_follow = lr_active && dw_tracking && (lr_page == dw_first);
  assign lr_limit = lr_poisoned ? '0 :
      (dw_tracking && (lr_page == dw_first)) ? SlotWidth'(dw_committed) : '1;

  lud_pbuf_rport #(
      .SLOT_WIDTH(SlotWidth),
      .MAX_PAGES (MaxPages)
  ) u_lr_port (
      .clk(clk),
      .rst(rst),
      .flush(flush),
      .start(lr.rd_req),
      .start_page(lr.rd_handle.page),
      .start_bank(4'd0),
      .word_total(SlotWidth'((lr.rd_handle.length + PKT_LEN_WIDTH'(WORD_BYTES - 1)) >> 4)),
      .word_limit(lr_limit),
      .active(lr_active),
      .done(lr_done),
      .pages_load((lr_start_q || lr_follow) && !lr.rd_req),
      .pages_in((lr_live_q || lr_follow) ? dw_pages[MaxPages-1:1] : lr_record_pages),
      .rd_valid(lr.rd_valid),
      .rd_data(lr.rd_data),
      .rd_last(lr.rd_last),
      .rd_dry(lr.rd_dry),
      .rd_ready(lr.rd_ready),
      .slot_bank(port_bank[PortLinkRead]),
      .ram_read(lr_read),
      .ram_page(lr_read_page),
      .ram_rdata(link_read_data)
  );

  assign port_access[PortLinkRead] = lr_read;
  assign port_page[PortLinkRead] = lr_read_page;

  // idle and busy
  assign status.idle = (free_count == CountWidth'(PAGE_COUNT)) && free_queue_empty && splice_idle &&
      in_queues_empty && out_empty && !lw_active && !dw_active && !dr_active && !lr_active &&
      lw_drained && dw_drained;
  assign pmu.pbuf_busy = !status.idle;

endmodule
