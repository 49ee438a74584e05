module lud_prot
  import lud_pkg::*;
(
    input logic clk,
    input logic rst,
    lud_link_ctl_if.prot link,
    lud_hdr_rx_if.prot hdr_rx,
    lud_hdr_tx_if.prot hdr_tx,
    lud_pbuf_prot_if.prot pbuf,
    lud_pbuf_status_if.user pbuf_status,
    lud_iso_end_if.prot iso_end,
    lud_prot_ep_if.prot ep,
    lud_event_if.source event_out,
    lud_csr_if.prot csr,
    lud_pmu_if.prot pmu
);

  // A USB reset (Hot Reset, Warm Reset or a disconnect) returns the protocol
  // state to its power-on values. Polling does not, so a rate change keeps
  // sequence numbers and owed responses. A disconnect or a Warm Reset counts only
  // once the link has reached U0, so a failed training attempt, or the repeated
  // Rx.Detect entries of one long Warm Reset, raise no further reset.
  logic proto_rst;
  logic usb_reset_q;
  logic reset_event_valid;
  logic [1:0] reset_kind;
  logic connected;
  logic hot_start;
  logic disconnect_start;
  logic warm_start;
  logic usb_reset_start;

  assign hot_start = link.hot_reset && !usb_reset_q;
  assign disconnect_start = link.disconnect && connected;
  assign warm_start = link.warm_reset && connected;
  assign usb_reset_start = hot_start || warm_start || disconnect_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      proto_rst <= 1'b1;
      connected <= 1'b0;
    end else begin
      proto_rst <= link.hot_reset || link.warm_reset || disconnect_start;
      if (link.warm_reset || link.disconnect) begin
        connected <= 1'b0;
      end else if (link.u0) begin
        connected <= 1'b1;
      end
    end
  end

  // reset and link-change events to dma. The reset event is raised as the reset
  // starts and held until dma has drained the bus, flushed pbuf and written it.
  // A link change waiting behind it is coalesced, so it reports the latest state.
  logic reset_pending;
  logic link_pending;
  ltssm_state_e link_pending_state;
  speed_e link_pending_speed;
  logic event_valid;
  logic event_is_reset;
  event_t event_data;
  logic event_load;
  logic iso_event_valid;
  event_t iso_event_data;
  logic iso_event_take;

  assign event_load = !event_valid || event_out.ready;
  assign iso_event_take = event_load && !reset_pending && !link_pending && iso_event_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      usb_reset_q <= 1'b0;
      reset_pending <= 1'b0;
      reset_kind <= RESET_HOT;
      link_pending <= 1'b0;
      link_pending_state <= LTSSM_SS_DISABLED;
      link_pending_speed <= SPEED_NONE;
      event_valid <= 1'b0;
      event_is_reset <= 1'b0;
    end else begin
      usb_reset_q <= link.hot_reset;

      if (usb_reset_start) begin
        reset_pending <= 1'b1;
        if (warm_start) begin
          reset_kind <= RESET_WARM;
        end else if (disconnect_start) begin
          reset_kind <= RESET_DISCONNECT;
        end else begin
          reset_kind <= RESET_HOT;
        end
      end else if (event_load && reset_pending) begin
        reset_pending <= 1'b0;
      end

      if (csr.link_change) begin
        link_pending <= 1'b1;
        link_pending_state <= csr.link_state;
        link_pending_speed <= csr.link_speed;
      end else if (event_load && !reset_pending && link_pending) begin
        link_pending <= 1'b0;
      end

      if (event_load) begin
        event_valid <= reset_pending || link_pending || iso_event_valid;
        event_is_reset <= reset_pending;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_load) begin
      event_data <= '0;
      if (reset_pending) begin
        event_data.evt_type <= EVT_RESET;
        event_data.code <= CC_RESET;
        event_data.param[1:0] <= reset_kind;
      end else if (!link_pending) begin
        event_data <= iso_event_data;
      end else begin
        event_data.evt_type <= EVT_LINK_CHANGE;
        event_data.code <= CC_SUCCESS;
        event_data.param[4:0] <= link_pending_state;
        event_data.param[9:8] <= link_pending_speed;
      end
    end
  end

  assign reset_event_valid = reset_pending || (event_valid && event_is_reset);
  assign event_out.valid = event_valid;
  assign event_out.event_data = event_data;
  assign ep.usb_reset = usb_reset_start;
  assign csr.usb_reset = usb_reset_start;

  // The IN side, the responses and the Tx registers stay in reset until the
  // event is taken, so that no queue from before the pbuf flush is sent.
  logic hold_rst;

  assign hold_rst = proto_rst || reset_event_valid;

  // Port Capability after every U0 entry that follows Polling
  logic capability_armed;
  logic port_capability;

  always_ff @(posedge clk) begin
    if (rst) begin
      capability_armed <= 1'b0;
    end else if (link.polling_entry) begin
      capability_armed <= 1'b1;
    end else if (link.u0) begin
      capability_armed <= 1'b0;
    end
  end

  assign port_capability = capability_armed && link.u0 && !link.polling_entry;

  // receive
  logic out_resp;
  logic [3:0] out_resp_ep;
  prot_resp_e out_resp_kind;
  logic out_resp_retry;
  logic [DATA_SEQ_WIDTH-1:0] out_resp_seq;
  logic ack_tp;
  logic [3:0] ack_tp_ep;
  logic [DATA_SEQ_WIDTH-1:0] ack_tp_seq;
  logic [NUMP_WIDTH-1:0] ack_tp_nump;
  logic ack_tp_retry;
  logic [STREAM_ID_WIDTH-1:0] ack_tp_stream;
  logic setup_seen;
  logic status_tp;
  logic ping_tp;
  logic ping_full;
  logic [EP_IDX_WIDTH-1:0] ping_tp_ep;
  logic port_config;
  logic port_config_accept;
  logic link_function;
  logic link_function_force;
  logic u2_timeout_valid;
  logic [LMP_U2_TIMEOUT_WIDTH-1:0] u2_timeout;
  logic out_erdy;
  logic [3:0] out_erdy_ep;
  logic iso_out_dp;
  logic [3:0] iso_out_dp_ep;
  logic iso_out_dp_good;
  logic iso_out_dp_bad;
  logic iso_out_dp_no_space;
  logic iso_out_dp_lpf;
  logic itp;
  logic [ISO_INTERVAL_WIDTH-1:0] itp_interval;
  logic [ISO_DELTA_WIDTH-1:0] itp_delta;
  logic [ISO_ADJUST_WIDTH-1:0] itp_adjust;

  lud_prot_rx u_rx (
      .clk(clk),
      .rst(proto_rst),
      .discard(reset_event_valid),
      .hdr_valid(hdr_rx.valid),
      .hdr_header(hdr_rx.header),
      .hdr_has_dpp(hdr_rx.has_dpp),
      .hdr_dpp_stored(hdr_rx.dpp_stored),
      .hdr_handle(hdr_rx.handle),
      .hdr_crc32_ok(hdr_rx.crc32_ok),
      .hdr_dpp_end(hdr_rx.dpp_end),
      .hdr_ready(hdr_rx.ready),
      .hold(ping_full),
      .out_commit(pbuf.out_commit),
      .out_commit_ep(pbuf.out_commit_ep),
      .out_commit_handle(pbuf.out_commit_handle),
      .out_commit_setup(pbuf.out_commit_setup),
      .out_drop(pbuf.out_drop),
      .out_drop_page(pbuf.out_drop_page),
      .out_discard(pbuf.out_discard),
      .out_discard_ep(pbuf.out_discard_ep),
      .end_commit(iso_end.commit),
      .end_commit_ep(iso_end.commit_ep),
      .end_commit_page(iso_end.commit_page),
      .end_discard(iso_end.discard),
      .end_discard_ep(iso_end.discard_ep),
      .lost_last(iso_end.lost_last),
      .lost_last_ep(iso_end.lost_last_ep),
      .dev_addr(csr.dev_addr),
      .ep_cfg(csr.ep_cfg),
      .ep_enabled(ep.enabled),
      .ep_halted(ep.halted),
      .out_space(pbuf_status.out_space),
      .stream_current(ep.stream_current[EP_NUM-1:0]),
      .stream_ready(ep.stream_ready[EP_NUM-1:0]),
      .stream_switch(ep.out_stream_switch),
      .stream_switch_ep(ep.out_stream_switch_ep),
      .stream_switch_id(ep.out_stream_switch_id),
      .speed(link.speed),
      .seq_reset(ep.seq_reset),
      .seq_reset_ep(ep.seq_reset_ep),
      .out_erdy(out_erdy),
      .out_erdy_ep(out_erdy_ep),
      .out_resp(out_resp),
      .out_resp_ep(out_resp_ep),
      .out_resp_kind(out_resp_kind),
      .out_resp_retry(out_resp_retry),
      .out_resp_seq(out_resp_seq),
      .in_ack_tp(ack_tp),
      .in_ack_tp_ep(ack_tp_ep),
      .in_ack_tp_seq(ack_tp_seq),
      .in_ack_tp_nump(ack_tp_nump),
      .in_ack_tp_retry(ack_tp_retry),
      .in_ack_tp_stream(ack_tp_stream),
      .setup_seen(setup_seen),
      .status_tp(status_tp),
      .ping_tp(ping_tp),
      .ping_tp_ep(ping_tp_ep),
      .port_config(port_config),
      .port_config_accept(port_config_accept),
      .link_function(link_function),
      .link_function_force(link_function_force),
      .u2_timeout_valid(u2_timeout_valid),
      .u2_timeout(u2_timeout),
      .iso_out_dp(iso_out_dp),
      .iso_out_dp_ep(iso_out_dp_ep),
      .iso_out_dp_good(iso_out_dp_good),
      .iso_out_dp_bad(iso_out_dp_bad),
      .iso_out_dp_no_space(iso_out_dp_no_space),
      .iso_out_dp_lpf(iso_out_dp_lpf),
      .itp(itp),
      .itp_interval(itp_interval),
      .itp_delta(itp_delta),
      .itp_adjust(itp_adjust)
  );

  assign ep.setup_seen = setup_seen;
  assign ep.in_sending = '0;

  // CLEAR_HALT of an OUT endpoint other than EP0 discards the packets it queued
  // before the halt, because their descriptor was neither completed nor advanced
  assign pbuf.out_discard = ep.seq_reset && ep.seq_reset_flush &&
      !ep.seq_reset_ep[EP_IDX_WIDTH-1] && (ep.seq_reset_ep[3:0] != '0);
  assign pbuf.out_discard_ep = ep.seq_reset_ep[3:0];

  // link LMPs to lfc and ltssm
  logic force_link_pm_accept;

  always_ff @(posedge clk) begin
    if (proto_rst) begin
      force_link_pm_accept <= 1'b0;
    end else if (link_function) begin
      force_link_pm_accept <= link_function_force;
    end
  end

  assign link.force_link_pm_accept = force_link_pm_accept;
  assign link.u2_timeout_valid = u2_timeout_valid;
  assign link.u2_timeout = u2_timeout;

  // IN bursts
  logic [EP_NUM-1:0] tx_dph_ep;
  logic in_resp;
  logic [3:0] in_resp_ep;
  prot_resp_e in_resp_kind;
  logic dph_valid;
  hdr_t dph_header;
  pkt_handle_t dph_handle;
  hdr_type_e dph_type;
  logic dph_taken;
  logic in_busy;
  logic in_eob;
  logic [3:0] in_eob_ep;
  logic in_idle;
  logic [3:0] in_idle_ep;
  logic in_request;
  logic [3:0] in_request_ep;
  logic [EP_NUM-1:0] dph_waiting;
  logic [EP_NUM-1:0] in_unacked;
  logic dph_no_payload;
  logic iso_sent;
  logic [3:0] iso_sent_ep;
  logic iso_missed;
  logic [3:0] iso_missed_ep;
  logic [EP_NUM-1:0][1:0] iso_in_mult;
  logic [EP_NUM-1:0] iso_in_boundary;

  always_comb begin
    for (int unsigned index = 0; index < EP_NUM; index++) begin
      iso_in_mult[index] = csr.iso_cfg[EP_NUM+index].mult;
    end
  end

  lud_prot_in u_in (
      .clk(clk),
      .rst(hold_rst),
      .ack_tp(ack_tp),
      .ack_tp_ep(ack_tp_ep),
      .ack_tp_seq(ack_tp_seq),
      .ack_tp_nump(ack_tp_nump),
      .ack_tp_retry(ack_tp_retry),
      .ack_tp_stream(ack_tp_stream),
      .dev_addr(csr.dev_addr),
      .ep_cfg(csr.ep_cfg[2*EP_NUM-1:EP_NUM]),
      .ep_enabled(ep.enabled[2*EP_NUM-1:EP_NUM]),
      .ep_halted(ep.halted[2*EP_NUM-1:EP_NUM]),
      .in_ready(pbuf_status.in_ready),
      .speed(link.speed),
      .seq_reset(ep.seq_reset && ep.seq_reset_ep[EP_IDX_WIDTH-1]),
      .seq_reset_ep(ep.seq_reset_ep[3:0]),
      .seq_reset_flush(ep.seq_reset_flush),
      .setup_seen(setup_seen),
      .in_next(pbuf.in_next),
      .in_next_ep(pbuf.in_next_ep),
      .in_next_valid(pbuf.in_next_valid),
      .in_next_handle(pbuf.in_next_handle),
      .in_next_stream(pbuf.in_next_stream),
      .in_next_last(pbuf.in_next_last),
      .in_ack(pbuf.in_ack),
      .in_ack_ep(pbuf.in_ack_ep),
      .in_rewind(pbuf.in_rewind),
      .in_rewind_ep(pbuf.in_rewind_ep),
      .in_flush(pbuf.in_flush),
      .in_flush_ep(pbuf.in_flush_ep),
      .in_resp(in_resp),
      .in_resp_ep(in_resp_ep),
      .in_resp_kind(in_resp_kind),
      .in_eob(in_eob),
      .in_eob_ep(in_eob_ep),
      .in_idle(in_idle),
      .in_idle_ep(in_idle_ep),
      .in_request(in_request),
      .in_request_ep(in_request_ep),
      .stream_current(ep.stream_current[2*EP_NUM-1:EP_NUM]),
      .stream_ready(ep.stream_ready[2*EP_NUM-1:EP_NUM]),
      .stream_flush(ep.stream_flush),
      .stream_flush_ep(ep.stream_flush_ep),
      .flushing(ep.in_flushing),
      .stream_switch(ep.stream_switch),
      .stream_switch_ep(ep.stream_switch_ep),
      .stream_switch_id(ep.stream_switch_id),
      .iso_sent(iso_sent),
      .iso_sent_ep(iso_sent_ep),
      .iso_mult(iso_in_mult),
      .iso_boundary(iso_in_boundary),
      .iso_missed(iso_missed),
      .iso_missed_ep(iso_missed_ep),
      .dph_valid(dph_valid),
      .dph_header(dph_header),
      .dph_handle(dph_handle),
      .dph_no_payload(dph_no_payload),
      .dph_type(dph_type),
      .dph_taken(dph_taken),
      .tx_dph_ep(tx_dph_ep),
      .dph_waiting(dph_waiting),
      .unacked(in_unacked),
      .busy(in_busy)
  );

  // transaction packets and LMPs
  logic tp_valid;
  hdr_t tp_header;
  logic tp_notify;
  logic tp_taken;
  logic resp_notify_busy;
  logic resp_busy;

  lud_prot_resp u_resp (
      .clk(clk),
      .rst(hold_rst),
      .out_resp(out_resp),
      .out_resp_ep(out_resp_ep),
      .out_resp_kind(out_resp_kind),
      .out_resp_retry(out_resp_retry),
      .out_resp_seq(out_resp_seq),
      .in_resp(in_resp),
      .in_resp_ep(in_resp_ep),
      .in_resp_kind(in_resp_kind),
      .in_eob(in_eob),
      .in_eob_ep(in_eob_ep),
      .in_idle(in_idle),
      .in_idle_ep(in_idle_ep),
      .in_request(in_request),
      .in_request_ep(in_request_ep),
      .in_dph_waiting(dph_waiting),
      .in_unacked(in_unacked),
      .status_tp(status_tp),
      .ctrl_status_go(ep.ctrl_status_go),
      .setup_seen(setup_seen),
      .ping_tp(ping_tp),
      .ping_tp_ep(ping_tp_ep),
      .port_config(port_config),
      .port_config_accept(port_config_accept),
      .port_capability(port_capability),
      .notify(csr.notify),
      .notify_type(csr.notify_type),
      .notify_data(csr.notify_data),
      .notify_busy(resp_notify_busy),
      .dev_addr(csr.dev_addr),
      .ep_cfg(csr.ep_cfg),
      .ep_enabled(ep.enabled),
      .ep_halted(ep.halted),
      .out_space(pbuf_status.out_space),
      .in_ready(pbuf_status.in_ready),
      .stream_current(ep.stream_current),
      .stream_ready(ep.stream_ready),
      .speed(link.speed),
      .tp_valid(tp_valid),
      .tp_header(tp_header),
      .tp_notify(tp_notify),
      .tp_taken(tp_taken),
      .out_erdy(out_erdy),
      .out_erdy_ep(out_erdy_ep),
      .ping_full(ping_full),
      .busy(resp_busy)
  );

  // one Tx register per Type, with a TP loaded ahead of a periodic DPH
  logic [1:0] queue_valid;
  hdr_t [1:0] queue_header;
  pkt_handle_t [1:0] queue_handle;
  logic [1:0] queue_no_payload;
  logic queue_notify;
  logic [1:0] queue_free;
  logic take_tp;
  logic take_dph_type1;
  logic take_dph_type2;

  assign queue_free = ~queue_valid | hdr_tx.ready;
  assign take_tp = tp_valid && queue_free[0];
  assign take_dph_type1 = dph_valid && (dph_type == HDR_TYPE1) && queue_free[0] && !tp_valid;
  assign take_dph_type2 = dph_valid && (dph_type == HDR_TYPE2) && queue_free[1];
  assign tp_taken = take_tp;
  assign dph_taken = take_dph_type1 || take_dph_type2;

  always_ff @(posedge clk) begin
    if (hold_rst) begin
      queue_valid <= '0;
    end else begin
      if (take_tp || take_dph_type1) begin
        queue_valid[0] <= 1'b1;
      end else if (hdr_tx.ready[0]) begin
        queue_valid[0] <= 1'b0;
      end
      if (take_dph_type2) begin
        queue_valid[1] <= 1'b1;
      end else if (hdr_tx.ready[1]) begin
        queue_valid[1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_tp) begin
      queue_header[0] <= tp_header;
      queue_handle[0] <= '0;
      queue_no_payload[0] <= 1'b0;
      queue_notify <= tp_notify;
    end else if (take_dph_type1) begin
      queue_header[0] <= dph_header;
      queue_handle[0] <= dph_handle;
      queue_no_payload[0] <= dph_no_payload;
      queue_notify <= 1'b0;
    end
    if (take_dph_type2) begin
      queue_header[1] <= dph_header;
      queue_handle[1] <= dph_handle;
      queue_no_payload[1] <= dph_no_payload;
    end
  end

  // A notification is owed to csr until ltx takes it, which is only in U0.
  logic notify_sent;

  always_ff @(posedge clk) begin
    if (hold_rst) begin
      notify_sent <= 1'b0;
    end else begin
      notify_sent <= queue_valid[0] && hdr_tx.ready[0] && queue_notify;
    end
  end

  assign csr.notify_busy = resp_notify_busy || (queue_valid[0] && queue_notify);
  assign csr.notify_sent = notify_sent;

  assign hdr_tx.valid = queue_valid;
  assign hdr_tx.header = queue_header;
  assign hdr_tx.handle = queue_handle;
  assign hdr_tx.no_payload = queue_no_payload;

  // An isochronous packet is passed to pbuf as acknowledged only once ltx has
  // taken its DPH, because ltx holds its pages from then on. Its DPs are Type 1,
  // so they always leave through queue 0.
  logic [3:0] queue_ep;

  assign queue_ep = queue_header[0][HF_EP_LSB+:4];
  assign iso_sent = queue_valid[0] && hdr_tx.ready[0] && !queue_no_payload[0] && (hdr_packet_type(
      queue_header[0]
  ) == PKT_DP) && (csr.ep_cfg[{1'b1, queue_ep}].ep_type == EP_ISOCH);
  assign iso_sent_ep = queue_ep;

  // isochronous timing, interval events and the PING hold
  logic ping_hold;

  lud_prot_iso u_iso (
      .clk(clk),
      .rst(hold_rst),
      .u0(link.u0),
      .itp(itp),
      .itp_interval(itp_interval),
      .itp_delta(itp_delta),
      .itp_adjust(itp_adjust),
      .iso_cfg(csr.iso_cfg),
      .ep_status(csr.ep_status),
      .ep_enabled(ep.enabled),
      .in_missed(iso_missed),
      .in_missed_ep(iso_missed_ep),
      .out_dp(iso_out_dp),
      .out_dp_ep(iso_out_dp_ep),
      .out_dp_good(iso_out_dp_good),
      .out_dp_bad(iso_out_dp_bad),
      .out_dp_no_space(iso_out_dp_no_space),
      .out_dp_lpf(iso_out_dp_lpf),
      .ping(ping_tp),
      .ping_ep(ping_tp_ep),
      .ping_hold(ping_hold),
      .in_boundary(iso_in_boundary),
      .out_boundary(iso_end.boundary),
      .interval(csr.iso_interval),
      .valid(csr.iso_valid),
      .itp_timestamp(csr.iso_itp_timestamp),
      .itp_adjust_last(csr.iso_itp_adjust),
      .itp_count(csr.iso_itp_count),
      .event_valid(iso_event_valid),
      .event_data(iso_event_data),
      .event_ready(iso_event_take)
  );

  // IN endpoints with a DPH waiting in a Tx register
  always_comb begin
    tx_dph_ep = '0;
    for (int q = 0; q < 2; q++) begin
      if (queue_valid[q] && (hdr_packet_type(queue_header[q]) == PKT_DP)) begin
        tx_dph_ep[queue_header[q][HF_EP_LSB+:4]] = 1'b1;
      end
    end
  end

  // The usb_reset pulse counts as activity, so that a gated epsch is clocked in the
  // cycle it arrives and stops its endpoints. The iso_end pulses do too, and a boundary
  // of an endpoint whose end waits for it, so that a gated dma counts them.
  assign pmu.prot_busy = in_busy || resp_busy || (|queue_valid) || reset_event_valid ||
      link_pending || event_valid || usb_reset_start || iso_event_valid || ping_hold ||
      iso_end.commit || iso_end.discard || iso_end.lost_last ||
      ((iso_end.boundary & iso_end.waiting) != '0);

endmodule
