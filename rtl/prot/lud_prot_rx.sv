module lud_prot_rx
  import lud_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic discard,

    // headers from lrx
    input  logic        hdr_valid,
    input  hdr_t        hdr_header,
    input  logic        hdr_has_dpp,
    input  logic        hdr_dpp_stored,
    input  pkt_handle_t hdr_handle,
    input  logic        hdr_crc32_ok,
    input  dpp_end_e    hdr_dpp_end,
    output logic        hdr_ready,
    input  logic        hold,

    // OUT commit and drop, same cycle as the pop
    output logic                         out_commit,
    output logic        [           3:0] out_commit_ep,
    output pkt_handle_t                  out_commit_handle,
    output logic                         out_commit_setup,
    output logic                         out_drop,
    output logic        [PAGE_WIDTH-1:0] out_drop_page,

    // commits, discards and lost isochronous ends to dma, registered
    input  logic                  out_discard,
    input  logic [           3:0] out_discard_ep,
    output logic                  end_commit,
    output logic [           3:0] end_commit_ep,
    output logic [PAGE_WIDTH-1:0] end_commit_page,
    output logic                  end_discard,
    output logic [           3:0] end_discard_ep,
    output logic                  lost_last,
    output logic [           3:0] lost_last_ep,

    // endpoint state
    input logic [DEV_ADDR_WIDTH-1:0] dev_addr,
    input ep_cfg_t [2*EP_NUM-1:0] ep_cfg,
    input logic [2*EP_NUM-1:0] ep_enabled,
    input logic [2*EP_NUM-1:0] ep_halted,
    input logic [EP_NUM-1:0][4:0] out_space,

    // stream of each OUT endpoint with streams, and the host's selection of another
    input  logic   [         EP_NUM-1:0][STREAM_ID_WIDTH-1:0] stream_current,
    input  logic   [         EP_NUM-1:0]                      stream_ready,
    output logic                                              stream_switch,
    output logic   [                3:0]                      stream_switch_ep,
    output logic   [STREAM_ID_WIDTH-1:0]                      stream_switch_id,
    input  speed_e                                            speed,
    input  logic                                              seq_reset,
    input  logic   [   EP_IDX_WIDTH-1:0]                      seq_reset_ep,

    // ERDY taken for an OUT endpoint, which ends its flow control
    input logic       out_erdy,
    input logic [3:0] out_erdy_ep,

    // OUT responses, registered
    output logic                            out_resp,
    output logic       [               3:0] out_resp_ep,
    output prot_resp_e                      out_resp_kind,
    output logic                            out_resp_retry,
    output logic       [DATA_SEQ_WIDTH-1:0] out_resp_seq,

    // host ACK TP for an IN endpoint, registered
    output logic                       in_ack_tp,
    output logic [                3:0] in_ack_tp_ep,
    output logic [ DATA_SEQ_WIDTH-1:0] in_ack_tp_seq,
    output logic [     NUMP_WIDTH-1:0] in_ack_tp_nump,
    output logic                       in_ack_tp_retry,
    output logic [STREAM_ID_WIDTH-1:0] in_ack_tp_stream,

    // control and link events, registered
    output logic setup_seen,
    output logic status_tp,
    output logic ping_tp,
    output logic [EP_IDX_WIDTH-1:0] ping_tp_ep,
    output logic port_config,
    output logic port_config_accept,

    // link LMPs, registered
    output logic link_function,
    output logic link_function_force,
    output logic u2_timeout_valid,
    output logic [LMP_U2_TIMEOUT_WIDTH-1:0] u2_timeout,

    // isochronous OUT DPs and ITPs, registered
    output logic                          iso_out_dp,
    output logic [                   3:0] iso_out_dp_ep,
    output logic                          iso_out_dp_good,
    output logic                          iso_out_dp_bad,
    output logic                          iso_out_dp_no_space,
    output logic                          iso_out_dp_lpf,
    output logic                          itp,
    output logic [ISO_INTERVAL_WIDTH-1:0] itp_interval,
    output logic [   ISO_DELTA_WIDTH-1:0] itp_delta,
    output logic [  ISO_ADJUST_WIDTH-1:0] itp_adjust
);

  // field extraction
  logic [4:0] packet_type;
  logic [DEV_ADDR_WIDTH-1:0] address;
  logic [3:0] ep_number;
  logic direction_in;
  logic [DATA_SEQ_WIDTH-1:0] dp_seq;
  logic [PKT_LEN_WIDTH-1:0] dp_length;
  logic dp_setup;
  logic [3:0] tp_subtype;
  logic [3:0] lmp_subtype;
  logic [HF_LMP_FIELD_WIDTH-1:0] lmp_field;

  assign packet_type = hdr_packet_type(hdr_header);
  assign address = hdr_header[HF_ADDR_LSB+:DEV_ADDR_WIDTH];
  assign ep_number = hdr_header[HF_EP_LSB+:4];
  assign direction_in = hdr_header[HF_DIR_BIT];
  assign dp_seq = hdr_header[HF_DP_SEQ_LSB+:DATA_SEQ_WIDTH];
  assign dp_setup = hdr_header[HF_DP_SETUP_BIT];
  assign tp_subtype = hdr_header[HF_TP_SUBTYPE_LSB+:4];
  assign lmp_subtype = hdr_header[HF_LMP_SUBTYPE_LSB+:4];
  assign lmp_field = hdr_header[HF_LMP_FIELD_LSB+:HF_LMP_FIELD_WIDTH];

  // a length above the largest packet can never be legal, so clamp it
  always_comb begin
    if (hdr_header[HF_DP_LENGTH_LSB+:16] > 16'(MAX_PACKET_BYTES)) begin
      dp_length = '1;
    end else begin
      dp_length = hdr_header[HF_DP_LENGTH_LSB+:PKT_LEN_WIDTH];
    end
  end

  // every header is popped in the cycle it is offered, unless the PING_RESPONSE queue is full
  logic pop;

  assign hdr_ready = !rst && !hold;
  assign pop = hdr_valid && hdr_ready;

  // OUT endpoint state
  logic [EP_NUM-1:0][DATA_SEQ_WIDTH-1:0] out_seq;
  logic [EP_NUM-1:0] out_flow;
  logic [DATA_SEQ_WIDTH-1:0] expected_seq;
  logic dp_flow;
  logic for_device;
  logic dp_enabled;
  logic dp_halted;
  logic dp_has_space;
  logic dp_fits;
  logic dp_clean;
  logic dp_is_setup;
  logic dp_iso;
  logic dp_good;

  // while a USB reset is being reported every header is popped and dropped unanswered
  assign for_device = (address == dev_addr) && !discard;
  assign expected_seq = out_seq[ep_number];
  assign dp_enabled = ep_enabled[{1'b0, ep_number}];
  assign dp_halted = ep_halted[{1'b0, ep_number}];
  // A DP of a stream other than the one epsch serves is refused like a full
  // endpoint, with NRDY, and the ERDY names the stream once it is ready.
  logic [STREAM_ID_WIDTH-1:0] dp_stream;
  logic dp_stream_ok;

  assign dp_stream = hdr_header[HF_STREAM_LSB+:STREAM_ID_WIDTH];
  assign dp_stream_ok = !ep_cfg[{1'b0, ep_number}].streams ||
      ((dp_stream == stream_current[ep_number]) && stream_ready[ep_number]);
  assign dp_has_space = (out_space[ep_number] != '0) && dp_stream_ok;
  assign dp_fits = (dp_length <= ep_cfg[{1'b0, ep_number}].max_packet);
  assign dp_clean = hdr_crc32_ok && (hdr_dpp_end == DPP_END);
  assign dp_iso = (ep_cfg[{1'b0, ep_number}].ep_type == EP_ISOCH);
  assign dp_is_setup = dp_setup && (ep_number == '0) && !dp_iso;
  assign dp_flow = out_flow[ep_number];

  always_comb begin
    dp_good = for_device && dp_enabled && !direction_in && dp_has_space && dp_fits && dp_clean;
    // an isochronous DP is taken whatever its sequence number
    if (dp_iso) begin
      dp_good = dp_good && !dp_halted;
    end else if (dp_is_setup) begin
      dp_good = dp_good && (dp_seq == '0) && (dp_length == PKT_LEN_WIDTH'(8));
    end else begin
      dp_good = dp_good && !dp_halted && !dp_flow && !dp_setup && (dp_seq == expected_seq);
    end
  end

  // Isochronous OUT transfer open in dma: the last commit was a full packet
  // without LPF. A lost DP with LPF then ends it, so that the transfer still ends
  // with its interval.
  logic [EP_NUM-1:0] out_open;
  logic dp_lpf;
  logic dp_end_mark;

  assign dp_lpf = hdr_header[HF_DP_LPF_BIT];
  assign dp_end_mark = dp_iso && dp_lpf && out_open[ep_number] && !dp_good && for_device &&
      dp_enabled && !direction_in && !dp_halted;

  // Commit or drop with the pop. A DPH taken alone has no DPP in pbuf, so it
  // is answered but neither commits nor drops.
  logic dp_pop;
  logic dp_stored;
  logic dp_alone_end;

  assign dp_pop = pop && hdr_has_dpp;
  assign dp_stored = dp_pop && hdr_dpp_stored;

  // A lost DP with LPF whose DPH came alone has no page for the end mark. Its end
  // goes to dma instead, which ends the transfer after the packets committed before it.
  assign dp_alone_end = dp_pop && !hdr_dpp_stored && dp_end_mark;

  assign out_commit = dp_stored && (dp_good || dp_end_mark);
  assign out_commit_ep = ep_number;
  assign out_commit_handle = '{
          page: hdr_handle.page,
          length: dp_end_mark ? '0 : hdr_handle.length
      };
  // on an isochronous endpoint the mark carries the DP's Last Packet Flag
  assign out_commit_setup = dp_iso ? dp_lpf : dp_is_setup;
  assign out_drop = dp_stored && !dp_good && !dp_end_mark;
  assign out_drop_page = hdr_handle.page;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_open <= '0;
    end else begin
      if (out_commit) begin
        out_open[ep_number] <= dp_iso && !dp_lpf && !dp_end_mark &&
            (dp_length == ep_cfg[{1'b0, ep_number}].max_packet);
      end
      if (dp_alone_end) begin
        out_open[ep_number] <= 1'b0;
      end
      for (int unsigned ep = 0; ep < EP_NUM; ep++) begin
        if (!ep_enabled[ep] || ep_halted[ep]) begin
          out_open[ep] <= 1'b0;
        end
      end
    end
  end

  // to dma
  always_ff @(posedge clk) begin
    if (rst) begin
      end_commit  <= 1'b0;
      end_discard <= 1'b0;
      lost_last   <= 1'b0;
    end else begin
      end_commit  <= out_commit;
      end_discard <= out_discard;
      lost_last   <= dp_alone_end;
    end
  end

  always_ff @(posedge clk) begin
    end_commit_ep   <= ep_number;
    end_commit_page <= hdr_handle.page;
    end_discard_ep  <= out_discard_ep;
    lost_last_ep    <= ep_number;
  end

  // OUT response for this DP
  prot_resp_e dp_kind;
  logic dp_retry;
  logic [DATA_SEQ_WIDTH-1:0] dp_resp_seq;
  logic dp_respond;

  always_comb begin
    dp_respond = for_device && dp_enabled && !direction_in && (packet_type == PKT_DP) && !dp_iso;
    dp_kind = RESP_ACK;
    dp_retry = 1'b0;
    dp_resp_seq = expected_seq;
    if (dp_halted && !dp_is_setup) begin
      dp_kind = RESP_STALL;
    end else if (dp_flow && !dp_is_setup) begin
      dp_kind = RESP_NRDY;
    end else if (!dp_clean || !dp_fits) begin
      dp_retry = 1'b1;
      if (dp_is_setup) dp_resp_seq = '0;
    end else if (!dp_has_space) begin
      dp_kind = RESP_NRDY;
    end else if (dp_is_setup) begin
      dp_resp_seq = DATA_SEQ_WIDTH'(1);
      dp_respond  = dp_respond && dp_good;
    end else if (dp_seq == expected_seq) begin
      dp_resp_seq = expected_seq + 1'b1;
    end
  end

  // Flow control: after an NRDY every DP of the endpoint, including those the host
  // sent before it saw the NRDY, is dropped and answered NRDY until the ERDY is
  // taken. An ACK in between would cancel the ERDY that the host waits for.
  always_ff @(posedge clk) begin
    if (rst) begin
      out_flow <= '0;
    end else begin
      for (int unsigned ep = 0; ep < EP_NUM; ep++) begin
        logic nrdy_now;
        nrdy_now = dp_pop && dp_respond && (dp_kind == RESP_NRDY) && (ep_number == 4'(ep));
        if (nrdy_now) begin
          out_flow[ep] <= 1'b1;
        end else if ((out_erdy && (out_erdy_ep == 4'(ep))) || !ep_enabled[ep]) begin
          out_flow[ep] <= 1'b0;
        end
      end
      if (out_commit && dp_is_setup) begin
        out_flow[0] <= 1'b0;
      end
    end
  end

  // sequence numbers
  always_ff @(posedge clk) begin
    if (rst) begin
      out_seq <= '0;
    end else begin
      if (out_commit) begin
        out_seq[ep_number] <= dp_is_setup ? '0 : expected_seq + 1'b1;
      end
      // EP0 keeps the numbering that its SETUP started
      if (seq_reset && !seq_reset_ep[EP_IDX_WIDTH-1] && (seq_reset_ep[3:0] != '0)) begin
        out_seq[seq_reset_ep[3:0]] <= '0;
      end
      for (int unsigned ep = 0; ep < EP_NUM; ep++) begin
        if (!ep_enabled[ep]) out_seq[ep] <= '0;
      end
    end
  end

  // transaction packets and LMPs
  logic tp_for_device;
  logic lmp_valid;
  logic ack_for_in;

  assign tp_for_device = pop && (packet_type == PKT_TP) && for_device;
  assign lmp_valid = pop && (packet_type == PKT_LMP) && !discard;
  assign ack_for_in = tp_for_device && (tp_subtype == TP_ACK) &&
      ((ep_number == '0) || direction_in);

  always_ff @(posedge clk) begin
    if (rst) begin
      out_resp <= 1'b0;
      stream_switch <= 1'b0;
      in_ack_tp <= 1'b0;
      setup_seen <= 1'b0;
      status_tp <= 1'b0;
      ping_tp <= 1'b0;
      iso_out_dp <= 1'b0;
      itp <= 1'b0;
      port_config <= 1'b0;
      link_function <= 1'b0;
      u2_timeout_valid <= 1'b0;
    end else begin
      out_resp <= dp_pop && dp_respond;
      stream_switch <= dp_pop && dp_respond && !dp_stream_ok && !dp_halted && !dp_is_setup &&
          (dp_stream != STREAM_NO_STREAM) && (dp_stream <= STREAM_LAST);
      in_ack_tp <= ack_for_in;
      setup_seen <= out_commit && dp_is_setup;
      status_tp <= tp_for_device && (tp_subtype == TP_STATUS) && (ep_number == '0);
      ping_tp <= tp_for_device && (tp_subtype == TP_PING);
      iso_out_dp <= dp_pop && for_device && dp_enabled && !direction_in && !dp_halted && dp_iso;
      itp <= pop && (packet_type == PKT_ITP) && !discard;
      port_config <= lmp_valid && (lmp_subtype == LMP_PORT_CONFIGURATION);
      link_function <= lmp_valid && (lmp_subtype == LMP_SET_LINK_FUNCTION);
      u2_timeout_valid <= lmp_valid && (lmp_subtype == LMP_U2_INACTIVITY_TIMEOUT);
    end
  end

  always_ff @(posedge clk) begin
    out_resp_ep <= ep_number;
    stream_switch_ep <= ep_number;
    stream_switch_id <= dp_stream;
    out_resp_kind <= dp_kind;
    out_resp_retry <= dp_retry;
    out_resp_seq <= dp_resp_seq;
    in_ack_tp_ep <= ep_number;
    ping_tp_ep <= {direction_in && (ep_number != '0), ep_number};
    iso_out_dp_ep <= ep_number;
    iso_out_dp_good <= dp_good;
    iso_out_dp_bad <= !dp_clean || !dp_fits;
    iso_out_dp_no_space <= dp_clean && dp_fits && !dp_has_space;
    iso_out_dp_lpf <= dp_lpf;
    itp_interval <= hdr_header[HF_ITP_INTERVAL_LSB+:ISO_INTERVAL_WIDTH];
    itp_delta <= hdr_header[HF_ITP_DELTA_LSB+:ISO_DELTA_WIDTH];
    itp_adjust <= hdr_header[HF_ITP_ADJUST_LSB+:ISO_ADJUST_WIDTH];
    in_ack_tp_seq <= hdr_header[HF_TP_SEQ_LSB+:DATA_SEQ_WIDTH];
    in_ack_tp_nump <= hdr_header[HF_TP_NUMP_LSB+:NUMP_WIDTH];
    in_ack_tp_retry <= hdr_header[HF_TP_RETRY_BIT];
    in_ack_tp_stream <= hdr_header[HF_STREAM_LSB+:STREAM_ID_WIDTH];
    link_function_force <= lmp_field[LMP_FORCE_LINK_PM_ACCEPT_BIT];
    u2_timeout <= hdr_header[HF_LMP_FIELD_LSB+:LMP_U2_TIMEOUT_WIDTH];
  end

  // the Link Speed field is only defined at Gen 1
  always_ff @(posedge clk) begin
    port_config_accept <= (speed != SPEED_GEN1) || (lmp_field == LMP_LINK_SPEED_GEN1);
  end

endmodule
