`timescale 1ns / 1fs

module lud_host_link
  import lud_host_pkg::*;
#(
    parameter int LANES = 2
) (
    output logic line_clk,
    output logic [LANES-1:0][31:0] tx_data,
    output logic [LANES-1:0][3:0] tx_datak,
    output logic [LANES-1:0] tx_data_valid,
    output logic [LANES-1:0] tx_start_block,
    output logic [LANES-1:0][3:0] tx_sync_header,
    output logic [LANES-1:0] tx_idle,
    output logic [LANES-1:0] tx_lfps,
    input logic rx_clk,
    input logic [LANES-1:0][31:0] rx_data,
    input logic [LANES-1:0][3:0] rx_datak,
    input logic [LANES-1:0] rx_data_valid,
    input logic [LANES-1:0] rx_start_block,
    input logic [LANES-1:0][3:0] rx_sync_header,
    input logic [LANES-1:0] rx_idle,
    input logic [LANES-1:0] rx_lfps
);

  typedef enum int {
    LINK_DISABLED,
    LINK_POLLING,
    LINK_U0,
    LINK_RECOVERY,
    LINK_U1,
    LINK_U2,
    LINK_U3,
    LINK_LOOPBACK
  } link_state_e;

  typedef enum int {
    PARSE_SCAN,
    PARSE_HEADER,
    PARSE_DPP_START,
    PARSE_DPP,
    PARSE_DPP_END,
    PARSE_LINK_COMMAND
  } parse_state_e;

  typedef enum int {
    ENTRY_POLLING,
    ENTRY_RECOVERY,
    ENTRY_HOT_RESET
  } u0_entry_e;

  localparam int SLOTS = 16;
  localparam int QUEUE_DEPTH = 64;
  localparam int LOG_DEPTH = 65536;
  localparam int RX_QUEUE = 256;

  lud_host_line #(
      .LANES(LANES)
  ) u_line (
      .line_clk(line_clk),
      .tx_data(tx_data),
      .tx_datak(tx_datak),
      .tx_data_valid(tx_data_valid),
      .tx_start_block(tx_start_block),
      .tx_sync_header(tx_sync_header),
      .tx_idle(tx_idle),
      .tx_lfps(tx_lfps),
      .rx_clk(rx_clk),
      .rx_data(rx_data),
      .rx_datak(rx_datak),
      .rx_data_valid(rx_data_valid),
      .rx_start_block(rx_start_block),
      .rx_sync_header(rx_sync_header),
      .rx_idle(rx_idle),
      .rx_lfps(rx_lfps)
  );

  // knobs
  int advertised_credits[2] = '{
      (LANES == 2) ? CREDITS_X2 : CREDITS_X1,
      (LANES == 2) ? CREDITS_X2 : CREDITS_X1
  };
  bit hold_credits = 1'b0;
  int credit_return_delay = 20;
  int credit_limit = (LANES == 2) ? CREDITS_X2 : CREDITS_X1;
  int seq_modulus = SEQ_MOD_GEN2;
  int tx_hdr_corrupt_ppm = 0;
  int tx_lc_drop_ppm = 0;
  int rx_hdr_corrupt_ppm = 0;
  int rx_lc_drop_ppm = 0;
  int tx_hdr_corrupt_once = 0;
  int tx_dpp_corrupt_ppm = 0;
  int tx_dpp_corrupt_once = 0;
  // the next DP's length field and DPP grow by this many bytes, with every byte changed
  int tx_dpp_babble_bytes = 0;
  bit sending_new = 1'b0;

  // the DP sent when the countdown reaches zero is watched: its sequence number, the ring position
  // after its DPP, and whether the device has acknowledged it
  int watch_dp_countdown = 0;
  int watch_dp_seq = -1;
  int watch_dpp_end = 0;
  bit watch_dp_acked = 1'b0;
  int tx_lc_drop_once = 0;
  int rx_hdr_corrupt_once = 0;
  int rx_lc_drop_once = 0;
  bit accept_low_power = 1'b0;
  int host_lanes = LANES;
  real pm_lc_timeout_ns = 3000.0;
  real pm_entry_timeout_ns = 6000.0;
  real lfps_response_ns = 500.0;
  real no_lfps_response_ns[3] = '{2.0e6, 2.0e6, 10.0e6};
  real exit_burst_min_ns[3] = '{600.0, 80000.0, 80000.0};
  int lgo_before_advertisement = 0;
  int lgo_on_header_start = 0;
  int lgo_on_header_accept = 0;
  bit length_replica = 1'b1;
  bit check_remote_limit = 1'b1;
  bit expect_clean_rx = 1'b1;
  real pending_hp_timeout_ns = 10000.0;
  real credit_hp_timeout_ns = 5.0e6;
  bit check_delayed = 1'b1;
  bit check_wire = 1'b1;
  bit trace = 1'b0;
  int unsigned random_state = 32'd7;

  // logical idle: the host's LDN and tU0RecoveryTimeout, and the spacing of the device's LUP
  bit send_idle_command = 1'b1;
  bit check_idle_commands = 1'b1;
  real idle_tolerance_ns = 200.0;
  realtime host_tx_at = 0;
  realtime host_lc_at = 0;
  realtime device_lc_at = 0;
  realtime device_tx_start_at = 0;
  // start of the device's packet or link command before the newest, for the LUP spacing check
  realtime device_prev_start_at = 0;
  realtime device_tx_end_at = 0;
  realtime last_lup_at = 0;
  int ldn_sent = 0;
  int lup_received = 0;
  int ldn_received = 0;
  int lup_early = 0;
  int lup_late = 0;
  bit lup_late_flagged = 1'b0;
  int u0_recovery_timeouts = 0;

  // link-command faults toward the device
  bit hold_lgood = 1'b0;
  bit lgood_faults_dp_only = 1'b0;
  int tx_lgood_drop_once = 0;
  int tx_lcrd_drop_once = 0;
  int tx_lgood_delay_once = 0;
  real lgood_delay_ns = 0.0;
  int tx_lgood_swap_once = 0;
  int tx_lcrd_swap_once = 0;
  int tx_hdr_corrupt_repeat = 0;
  int rx_hdr_lose_once = 0;

  // receive-side Recovery faults and an unanswered LGO_Ux, with their counts
  int tx_seq_skip_once = 0;
  int tx_seq_skips = 0;
  int tx_replica_flip_once = 0;
  int tx_replica_flips = 0;
  int tx_dpp_end_drop_once = 0;
  int tx_dpp_end_drops = 0;
  int device_lgo_unanswered_once = 0;
  int device_lgo_unanswered = 0;

  // damaged DPPs of later DPs: the countdown names the DP, 1 for the next one sent for the first time
  int tx_dpp_corrupt_countdown = 0;
  int tx_dpp_start_fault_countdown = 0;
  dpp_start_fault_e tx_dpp_start_fault = DPP_START_ABORT;
  int tx_dpp_start_faults = 0;

  // an LGO_Ux from the device crossed by the host's own, with the host's LXU to it held back
  int cross_lgo_target = 0;
  real cross_answer_delay_ns = 0.0;
  bit cross_answer_pending = 1'b0;
  realtime cross_answer_due = 0;
  realtime cross_answer_at = 0;
  realtime pm_answer_at = 0;

  // device symbols in U0 that belong to no packet
  int symbols_outside_packets = 0;
  bit outside_flagged = 1'b0;

  // results
  int violations = 0;
  int recoveries = 0;
  int lbad_sent = 0;
  int lbad_received = 0;
  int lrty_sent = 0;
  int replays = 0;
  int rx_crc_errors = 0;
  int tx_hdr_corruptions = 0;
  int tx_dpp_corruptions = 0;
  int tx_dpp_babbles = 0;
  int tx_lc_drops = 0;
  int rx_hdr_corruptions = 0;
  int rx_lc_drops = 0;
  int dpp_crc_errors = 0;
  int dpp_aborts = 0;
  int lgood_drops = 0;
  int lcrd_drops = 0;
  int unacked_drops = 0;
  int lrty_received = 0;
  int rx_hdr_losses = 0;
  int device_recoveries = 0;
  int hot_resets = 0;
  int gen1_early_aborts = 0;
  int local_held_peak = 0;
  realtime device_recovery_at = 0;

  // every device header with good CRCs seen on the wire, whatever the link state
  int wire_hdr_count = 0;
  int wire_dph_count = 0;
  int wire_hdr_at_ts1 = 0;
  int wire_dph_at_ts1 = 0;

  // the same headers split by the host's link state, and those outside U0 without DL set
  int u0_hdr_count = 0;
  int outside_u0_hdr_count = 0;
  int outside_u0_hdr_no_dl = 0;
  realtime late_first_at = 0;
  realtime last_hdr_at = 0;
  realtime last_dph_at = 0;
  realtime last_dpp_start_at = 0;
  realtime last_dpp_end_at = 0;
  int packets_cut = 0;

  // power management results
  localparam int PM_NONE = 0;
  localparam int PM_LAU = 1;
  localparam int PM_LXU = 2;
  int lgo_sent = 0;
  int lgo_received = 0;
  int lau_received = 0;
  int lxu_received = 0;
  int lpma_received = 0;
  int lau_sent = 0;
  int lxu_sent = 0;
  int pm_answer = PM_NONE;
  int ux_target = 0;
  int ux_entries[3] = '{0, 0, 0};
  int exits_by_host = 0;
  int exits_by_device = 0;
  realtime ux_entered_at = 0;
  realtime exit_started_at = 0;
  realtime exit_done_at = 0;
  realtime device_lfps_width = 0;
  realtime lfps_response_time = 0;
  bit pm_waiting_answer = 1'b0;
  bit pm_waiting_lpma = 1'b0;
  bit pm_enter_pending = 1'b0;
  bit host_exit_active = 1'b0;
  bit device_exit_pending = 1'b0;
  realtime pm_lgo_at = 0;
  realtime pm_lau_at = 0;
  realtime device_lgo_at = 0;
  int device_lgo_target = 0;

  // link state
  link_state_e link_state = LINK_DISABLED;
  int negotiated_lanes = 1;
  int retrains = 0;
  bit polling_restart = 1'b0;
  bit recovery_running = 1'b0;
  bit adv_seq_received;
  bit adv_credit_received;
  bit adv_sent;
  int recovery_requests = 0;

  // headers sent for the first time, in order
  logic [95:0] sent_hdr[LOG_DEPTH];
  int sent_hdr_count = 0;

  // headers accepted from the device, in order
  logic [95:0] rcvd_hdr[LOG_DEPTH];
  int rcvd_hdr_count = 0;

  // transmit flow control
  int tx_hdr_seq;
  int ack_seq;
  int remote_credits[2];
  int remote_peak[2];
  int remote_credit_index[2];
  int local_credit_index[2];
  int local_held[2];
  bit replay_active;
  int replay_seq;
  bit resend_after_recovery;
  int resend_seq;
  bit tx_buffer_valid[SLOTS];
  logic [95:0] tx_buffer_hdr[SLOTS];
  int tx_buffer_type[SLOTS];
  logic [7:0] tx_buffer_dpp[SLOTS*MAX_DPP_BYTES];
  bit tx_buffer_dpp_nullify[SLOTS];
  realtime pending_hp_since;
  bit pending_hp_running;
  realtime credit_hp_since[2];
  bit credit_hp_running[2];

  // header queues from the protocol layer, one per Type
  logic [95:0] queue_hdr[2*QUEUE_DEPTH];
  logic [7:0] queue_dpp[2*QUEUE_DEPTH*MAX_DPP_BYTES];
  int queue_dpp_length[2*QUEUE_DEPTH];
  int queue_wr[2];
  int queue_rd[2];
  int next_type = HDR_TYPE1;

  // link commands waiting to be sent
  logic [10:0] lc_queue[QUEUE_DEPTH];
  int lc_wr;
  int lc_rd;

  // delayed LGOOD_n, and a link command held back to swap with the next of its kind
  logic [10:0] late_lc[QUEUE_DEPTH];
  realtime late_due[QUEUE_DEPTH];
  int late_wr;
  int late_rd;
  logic [10:0] swap_lgood;
  bit swap_lgood_held;
  logic [10:0] swap_lcrd;
  bit swap_lcrd_held;
  int corrupt_seq = -1;

  // receive flow control
  int rx_hdr_seq;
  int rx_error_run;
  bit rx_discard;
  bit rx_replaying = 1'b0;
  int replay_until = 0;
  int rx_seq_seen_end = 0;
  bit held_check = 1'b0;
  int held_until = 0;
  bit ts1_marked = 1'b0;
  int break_rd = 0;
  int dl_errors = 0;
  realtime credit_due[2*QUEUE_DEPTH];
  int credit_due_type[2*QUEUE_DEPTH];
  int credit_due_wr;
  int credit_due_rd;

  // headers handed to the protocol layer
  logic [95:0] prx_hdr[RX_QUEUE];
  logic [7:0] prx_dpp[RX_QUEUE*MAX_DPP_BYTES];
  int prx_dpp_length[RX_QUEUE];
  bit prx_dpp_good[RX_QUEUE];
  int prx_wr = 0;
  int prx_rd = 0;

  // Bus intervals count from itp_epoch, and an ITP is stamped with the time at which it goes on the
  // wire. Every ITP sent is logged with its interval, delta and DL bit.
  localparam int ITP_LOG = 8192;
  realtime itp_epoch = 0;
  int itp_first_interval = 0;
  int itp_count = 0;
  longint itp_last_interval = -1;
  int itp_last_delta = 0;
  longint itp_log_interval[ITP_LOG];
  int itp_log_delta[ITP_LOG];
  bit itp_log_delayed[ITP_LOG];
  realtime itp_log_at[ITP_LOG];

  initial begin
    queue_wr = '{0, 0};
    queue_rd = '{0, 0};
    reset_flow_control();
  end

  function automatic int unsigned draw();
    random_state = next_random(random_state);
    return random_state;
  endfunction

  function automatic bit draw_ppm(input int ppm);
    if (ppm <= 0) return 1'b0;
    return (draw() % 1000000) < ppm;
  endfunction

  function automatic int seq_add(input int seq, input int step);
    return (seq + step) % seq_modulus;
  endfunction

  // how far sequence number a is ahead of b
  function automatic int seq_ahead(input int a, input int b);
    return (a - b + 2 * seq_modulus) % seq_modulus;
  endfunction

  task automatic flag(input string message);
    /*verilator no_inline_task*/
    $display("%m: device violation at %0t: %s", $realtime, message);
    violations++;
  endtask

  task automatic clear_late_link_commands();
    /*verilator no_inline_task*/
    late_wr = 0;
    late_rd = 0;
    swap_lgood_held = 1'b0;
    swap_lcrd_held = 1'b0;
  endtask

  // flow-control state on entry to U0 from Polling or Hot Reset
  task automatic reset_flow_control();
    /*verilator no_inline_task*/
    tx_hdr_seq = 0;
    ack_seq = 0;
    rx_hdr_seq = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (tx_buffer_valid[i]) unacked_drops++;
      tx_buffer_valid[i] = 1'b0;
    end
    for (int t = 0; t < 2; t++) begin
      remote_credits[t] = 0;
      remote_peak[t] = 0;
      remote_credit_index[t] = 0;
      local_credit_index[t] = 0;
      local_held[t] = 0;
      credit_hp_running[t] = 1'b0;
    end
    replay_active = 1'b0;
    resend_after_recovery = 1'b0;
    rx_error_run = 0;
    rx_discard = 1'b0;
    rx_replaying = 1'b0;
    pending_hp_running = 1'b0;
    lc_wr = 0;
    lc_rd = 0;
    clear_late_link_commands();
    rx_seq_seen_end = 0;
    held_check = 1'b0;
    credit_due_wr = 0;
    credit_due_rd = 0;
    adv_seq_received = 1'b0;
    adv_credit_received = 1'b0;
    adv_sent = 1'b0;
  endtask

  function automatic int tx_buffer_count(input int type_class);
    int count;
    count = 0;
    for (int i = 0; i < SLOTS; i++)
    if (tx_buffer_valid[i] && tx_buffer_type[i] == type_class) count++;
    return count;
  endfunction

  // no return inside: Icarus refuses it in a function called from a fork
  function automatic bit tx_buffer_empty();
    tx_buffer_empty = 1'b1;
    for (int i = 0; i < SLOTS; i++) if (tx_buffer_valid[i]) tx_buffer_empty = 1'b0;
  endfunction

  // protocol-layer entry points
  function automatic bit header_queue_full(input int type_class);
    return queue_wr[type_class] - queue_rd[type_class] >= QUEUE_DEPTH;
  endfunction

  task automatic queue_header(input logic [95:0] header, input int dpp_length);
    /*verilator no_inline_task*/
    int type_class;
    int slot;
    type_class = type_of(header, 1'b0);
    while (header_queue_full(type_class)) @(posedge line_clk);
    slot = type_class * QUEUE_DEPTH + queue_wr[type_class] % QUEUE_DEPTH;
    queue_hdr[slot] = header;
    queue_dpp_length[slot] = dpp_length;
    queue_wr[type_class]++;
  endtask

  function automatic int next_queue_slot(input int type_class);
    return type_class * QUEUE_DEPTH + queue_wr[type_class] % QUEUE_DEPTH;
  endfunction

  function automatic bit headers_idle();
    return queue_wr[0] == queue_rd[0] && queue_wr[1] == queue_rd[1] && tx_buffer_empty();
  endfunction

  // Gen 1 has no DPHP and no length field replicas (USB 3.2 specification, section 7.2.1)
  function automatic bit replicas();
    return length_replica && !u_line.gen1;
  endfunction

  function automatic int type_of(input logic [95:0] header, input logic deferred);
    return u_line.gen1 ? HDR_TYPE1 : header_type_class(header, deferred);
  endfunction

  // the Gen 2 framing symbol, or its K symbol at Gen 1
  function automatic logic [7:0] frame_symbol(input logic [7:0] symbol);
    if (!u_line.gen1) return symbol;
    case (symbol)
      SYM_SHP, SYM_DPHP: return K_SHP;
      SYM_SDP: return K_SDP;
      SYM_END: return K_END;
      SYM_EDB: return K_EDB;
      SYM_SLC: return K_SLC;
      default: return K_EPF;
    endcase
  endfunction

  // framing
  task automatic put_frame(input logic [7:0] symbol);
    /*verilator no_inline_task*/
    bit packet_start;
    if (u_line.gen1) begin
      packet_start = symbol == SYM_SHP || symbol == SYM_DPHP || symbol == SYM_SLC;
      for (int i = 0; i < FRAME_BYTES - 1; i++)
      u_line.put_k_symbol(frame_symbol(symbol), packet_start && i == 0);
      u_line.put_k_symbol(K_EPF, 1'b0);
      return;
    end
    for (int i = 0; i < FRAME_BYTES - 1; i++) u_line.put_symbol(symbol);
    u_line.put_symbol(SYM_EPF);
  endtask

  task automatic send_link_command(input logic [10:0] info);
    /*verilator no_inline_task*/
    logic [15:0] word;
    host_tx_at = $realtime;
    host_lc_at = $realtime;
    if (tx_lc_drop_once > 0 || draw_ppm(tx_lc_drop_ppm)) begin
      if (tx_lc_drop_once > 0) tx_lc_drop_once--;
      tx_lc_drops++;
      return;
    end
    word = lc_word(info);
    if (trace)
      $display(
          "%m: %0t host link command class %0d type %0d subtype %h",
          $realtime,
          info[10:9],
          info[8:7],
          info[3:0]
      );
    put_frame(SYM_SLC);
    for (int copy = 0; copy < 2; copy++) begin
      u_line.put_symbol(word[7:0]);
      u_line.put_symbol(word[15:8]);
    end
  endtask

  task automatic send_header_packet(input int seq, input logic [95:0] header, input bit delayed,
                                    input int slot);
    /*verilator no_inline_task*/
    logic [15:0] crc;
    logic [15:0] lcw;
    logic [31:0] dpp_crc;
    logic [7:0] dpp_byte;
    bit is_dp;
    int length;
    int babble;
    logic [15:0] second_replica;
    bit corrupt_now;
    bit start_fault;

    host_tx_at = $realtime;

    // babble: the first send of the next DP claims and carries more than the maximum
    babble = 0;
    if (header[HDR_TYPE_LSB+:5] == PKT_DP && tx_dpp_babble_bytes > 0 && sending_new) begin
      babble = tx_dpp_babble_bytes;
      tx_dpp_babble_bytes = 0;
      tx_dpp_babbles++;
      header[DPH_LENGTH_LSB+:16] = 16'(int'(header[DPH_LENGTH_LSB+:16]) + babble);

      // the scoreboard expects the DPH as it went on the wire
      sent_hdr[(sent_hdr_count-1)%LOG_DEPTH] = header;
    end

    crc = 16'hFFFF;
    for (int i = 0; i < HEADER_BYTES; i++) crc = crc16_step(crc, header[8*i+:8]);
    crc = crc16_final(crc);
    if (tx_hdr_corrupt_repeat > 0 && (corrupt_seq < 0 || corrupt_seq == seq)) begin
      tx_hdr_corrupt_repeat--;
      corrupt_seq = (tx_hdr_corrupt_repeat > 0) ? seq : -1;
      crc = crc ^ 16'h0001;
      tx_hdr_corruptions++;
    end else if (tx_hdr_corrupt_once > 0 || draw_ppm(tx_hdr_corrupt_ppm)) begin
      if (tx_hdr_corrupt_once > 0) tx_hdr_corrupt_once--;
      crc = crc ^ 16'h0001;
      tx_hdr_corruptions++;
    end
    lcw = lcw_pack(4'(seq), delayed, 1'b0, 3'd0);
    if (sending_new && tx_seq_skip_once > 0) begin
      tx_seq_skip_once--;
      tx_seq_skips++;
      lcw = lcw_pack(4'(seq_add(seq, 1)), delayed, 1'b0, 3'd0);
    end
    if (trace)
      $display(
          "%m: %0t host header type %0d seq %0d DL %0b",
          $realtime,
          header[HDR_TYPE_LSB+:5],
          seq,
          delayed
      );
    is_dp = header[HDR_TYPE_LSB+:5] == PKT_DP;
    length = int'(header[DPH_LENGTH_LSB+:16]);

    second_replica = header[DPH_LENGTH_LSB+:16];
    if (is_dp && replicas() && sending_new && tx_replica_flip_once > 0) begin
      tx_replica_flip_once--;
      tx_replica_flips++;
      second_replica[0] = !second_replica[0];
    end

    put_frame((is_dp && replicas()) ? SYM_DPHP : SYM_SHP);
    for (int i = 0; i < HEADER_BYTES; i++) u_line.put_symbol(header[8*i+:8]);
    u_line.put_symbol(crc[7:0]);
    u_line.put_symbol(crc[15:8]);
    u_line.put_symbol(lcw[7:0]);
    u_line.put_symbol(lcw[15:8]);
    if (is_dp && replicas()) begin
      u_line.put_symbol(header[DPH_LENGTH_LSB+:8]);
      u_line.put_symbol(header[DPH_LENGTH_LSB+8+:8]);
      u_line.put_symbol(second_replica[7:0]);
      u_line.put_symbol(second_replica[15:8]);
    end
    if (!is_dp) return;

    corrupt_now = 1'b0;
    if (sending_new && tx_dpp_corrupt_countdown > 0) begin
      tx_dpp_corrupt_countdown--;
      corrupt_now = tx_dpp_corrupt_countdown == 0;
    end
    start_fault = 1'b0;
    if (sending_new && tx_dpp_start_fault_countdown > 0) begin
      tx_dpp_start_fault_countdown--;
      start_fault = tx_dpp_start_fault_countdown == 0;
    end
    if (start_fault) begin
      tx_dpp_start_faults++;
      case (tx_dpp_start_fault)
        DPP_START_ABORT: put_frame(SYM_EDB);
        DPP_START_DATA: for (int i = 0; i < FRAME_BYTES; i++) u_line.put_symbol(8'h4A);
        default: ;
      endcase
      return;
    end

    put_frame(SYM_SDP);
    dpp_crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      if (babble == 0) dpp_byte = tx_buffer_dpp[slot*MAX_DPP_BYTES+i];
      else if (i < length - babble) dpp_byte = ~tx_buffer_dpp[slot*MAX_DPP_BYTES+i];
      else dpp_byte = 8'(i) ^ 8'h5a;
      u_line.put_symbol(dpp_byte);
      dpp_crc = crc32_step(dpp_crc, dpp_byte);
    end
    dpp_crc = crc32_final(dpp_crc);
    if (corrupt_now || tx_dpp_corrupt_once > 0 || draw_ppm(tx_dpp_corrupt_ppm)) begin
      if (!corrupt_now && tx_dpp_corrupt_once > 0) tx_dpp_corrupt_once--;
      dpp_crc = dpp_crc ^ 32'h0000_0100;
      tx_dpp_corruptions++;
    end
    for (int i = 0; i < DPP_CRC_BYTES; i++) u_line.put_symbol(dpp_crc[8*i+:8]);
    if (sending_new && tx_dpp_end_drop_once > 0) begin
      tx_dpp_end_drop_once--;
      tx_dpp_end_drops++;
      for (int i = 0; i < FRAME_BYTES; i++) u_line.put_symbol(SYM_IDL);
      return;
    end
    put_frame(tx_buffer_dpp_nullify[slot] ? SYM_EDB : SYM_END);
  endtask

  task automatic queue_link_command(input logic [1:0] lc_class, input logic [1:0] lc_type,
                                    input logic [3:0] subtype);
    /*verilator no_inline_task*/
    lc_queue[lc_wr%QUEUE_DEPTH] = lc_info(lc_class, lc_type, subtype);
    lc_wr++;
  endtask

  // the bit of the LCRD sub-type that carries the Type, by the link in force
  function automatic int credit_type_bit();
    return (!u_line.gen1 && negotiated_lanes == 2) ? LC_CREDIT_TYPE_BIT_X2 : LC_CREDIT_TYPE_BIT_X1;
  endfunction

  function automatic logic [3:0] credit_subtype(input int type_class, input int index);
    logic [3:0] subtype;
    subtype = 4'(index);
    subtype[credit_type_bit()] = type_class == HDR_TYPE2;
    return subtype;
  endfunction

  task automatic queue_credit(input int type_class);
    /*verilator no_inline_task*/
    queue_link_command(LC_CLASS_FLOW, LC_TYPE_LCRD, credit_subtype(
                       type_class, local_credit_index[type_class]));
    local_credit_index[type_class] = (local_credit_index[type_class] + 1) % credit_limit;
  endtask

  // LGOOD_n for an accepted header, through the LGOOD faults
  task automatic send_lgood(input int seq, input bit is_dp);
    /*verilator no_inline_task*/
    logic [10:0] info;
    bit faults;
    info   = lc_info(LC_CLASS_FLOW, LC_TYPE_LGOOD, 4'(seq));
    faults = is_dp || !lgood_faults_dp_only;
    if (hold_lgood || (faults && tx_lgood_drop_once > 0)) begin
      if (!hold_lgood) tx_lgood_drop_once--;
      lgood_drops++;
      return;
    end
    if (faults && tx_lgood_delay_once > 0) begin
      tx_lgood_delay_once--;
      late_lc[late_wr%QUEUE_DEPTH]  = info;
      late_due[late_wr%QUEUE_DEPTH] = $realtime + lgood_delay_ns;
      late_wr++;
      return;
    end
    if (faults && tx_lgood_swap_once > 0 && !swap_lgood_held) begin
      tx_lgood_swap_once--;
      swap_lgood = info;
      swap_lgood_held = 1'b1;
      return;
    end
    lc_queue[lc_wr%QUEUE_DEPTH] = info;
    lc_wr++;
    if (swap_lgood_held) begin
      lc_queue[lc_wr%QUEUE_DEPTH] = swap_lgood;
      lc_wr++;
      swap_lgood_held = 1'b0;
    end
  endtask

  // LCRD_x for a consumed header, through the LCRD faults; a dropped one still uses its letter
  task automatic return_credit(input int type_class);
    /*verilator no_inline_task*/
    int mark;
    logic [10:0] info;
    mark = lc_wr;
    queue_credit(type_class);
    if (tx_lcrd_drop_once > 0) begin
      tx_lcrd_drop_once--;
      lcrd_drops++;
      lc_wr = mark;
      return;
    end
    if (tx_lcrd_swap_once > 0 && !swap_lcrd_held) begin
      tx_lcrd_swap_once--;
      swap_lcrd = lc_queue[mark%QUEUE_DEPTH];
      swap_lcrd_held = 1'b1;
      lc_wr = mark;
      return;
    end
    if (swap_lcrd_held) begin
      lc_queue[lc_wr%QUEUE_DEPTH] = swap_lcrd;
      lc_wr++;
      swap_lcrd_held = 1'b0;
    end
  endtask

  // a credit beyond the advertised ones, for a host that frees a buffer
  task automatic give_credit(input int type_class);
    /*verilator no_inline_task*/
    advertised_credits[type_class]++;
    queue_credit(type_class);
  endtask

  // One link command goes straight onto the wire, then idle symbols, and then
  // Recovery starts, so the gap between them is set by the symbol count alone.
  task automatic link_command_then_recovery(input logic [10:0] info, input int idle_symbols);
    /*verilator no_inline_task*/
    while (u_line.tx_ring_used() > 0 || lc_wr != lc_rd) @(posedge line_clk);
    send_link_command(info);
    u_line.tx_mark = u_line.tx_ring_wr - 1;
    for (int i = 0; i < idle_symbols; i++) u_line.put_symbol(SYM_IDL);
    request_recovery();
  endtask

  function automatic logic [10:0] next_credit_info(input int type_class);
    return lc_info(LC_CLASS_FLOW, LC_TYPE_LCRD,
                   credit_subtype(type_class, local_credit_index[type_class]));
  endfunction

  task automatic credit_then_recovery(input int type_class, input int idle_symbols);
    /*verilator no_inline_task*/
    logic [10:0] info;
    while (u_line.tx_ring_used() > 0 || lc_wr != lc_rd) @(posedge line_clk);
    info = next_credit_info(type_class);
    advertised_credits[type_class]++;
    local_credit_index[type_class] = (local_credit_index[type_class] + 1) % credit_limit;
    link_command_then_recovery(info, idle_symbols);
  endtask

  task automatic lbad_then_recovery(input int idle_symbols);
    /*verilator no_inline_task*/
    while (u_line.tx_ring_used() > 0 || lc_wr != lc_rd) @(posedge line_clk);
    rx_discard   = 1'b1;
    rx_replaying = 1'b0;
    replay_until = seq_add(rx_hdr_seq, 1);
    lbad_sent++;
    link_command_then_recovery(lc_info(LC_CLASS_FLOW, LC_TYPE_LBAD, 4'd0), idle_symbols);
  endtask

  // advertisement on entry to U0
  task automatic advertise(input u0_entry_e entry);
    /*verilator no_inline_task*/
    if (lgo_before_advertisement != 0) begin
      send_lgo(lgo_before_advertisement);
      lgo_before_advertisement = 0;
    end
    queue_link_command(LC_CLASS_FLOW, LC_TYPE_LGOOD, 4'(seq_add(rx_hdr_seq, seq_modulus - 1)));
    for (int t = 0; t < (u_line.gen1 ? 1 : 2); t++) begin
      int count;
      count = advertised_credits[t] - local_held[t];
      if (count < 0) count = 0;
      if (entry != ENTRY_RECOVERY) local_held[t] = 0;
      for (int i = 0; i < count; i++) queue_credit(t);
    end
    adv_sent = 1'b1;
    pending_hp_since = $realtime;
    pending_hp_running = 1'b1;
    for (int t = 0; t < 2; t++) begin
      credit_hp_running[t] = 1'b1;
      credit_hp_since[t]   = $realtime;
    end
  endtask

  // one transmit decision per line clock
  task automatic schedule_transmit();
    /*verilator no_inline_task*/
    int slot;
    int replay_end;
    if (u_line.tx_ring_used() > 64) return;

    if (late_wr != late_rd && late_due[late_rd%QUEUE_DEPTH] <= $realtime) begin
      if (late_rd == 0) late_first_at = $realtime;
      send_link_command(late_lc[late_rd%QUEUE_DEPTH]);
      late_rd++;
      return;
    end
    if (lc_wr != lc_rd) begin
      send_link_command(lc_queue[lc_rd%QUEUE_DEPTH]);
      lc_rd++;
      return;
    end
    if (!adv_seq_received || !adv_credit_received) return;
    if (pm_waiting_answer || pm_waiting_lpma || pm_enter_pending) return;

    // a header held over Recovery and not yet sent again is not replayed
    replay_end = resend_after_recovery ? resend_seq : tx_hdr_seq;
    if (replay_active) begin
      while (replay_seq != replay_end && !tx_buffer_valid[replay_seq])
      replay_seq = seq_add(replay_seq, 1);
      if (replay_seq == replay_end) begin
        replay_active = 1'b0;
      end else begin
        slot = replay_seq;
        send_header_packet(replay_seq, tx_buffer_hdr[slot],
                           tx_buffer_hdr[slot][HDR_TYPE_LSB+:5] != PKT_DP, slot);
        replays++;
        replay_seq = seq_add(replay_seq, 1);
        return;
      end
    end

    if (resend_after_recovery) begin
      while (resend_seq != tx_hdr_seq && !tx_buffer_valid[resend_seq])
      resend_seq = seq_add(resend_seq, 1);
      if (resend_seq == tx_hdr_seq) begin
        resend_after_recovery = 1'b0;
      end else begin
        slot = resend_seq;
        if (remote_credits[tx_buffer_type[slot]] == 0) return;
        remote_credits[tx_buffer_type[slot]]--;
        start_credit_timer(tx_buffer_type[slot]);
        send_header_packet(resend_seq, tx_buffer_hdr[slot],
                           tx_buffer_hdr[slot][HDR_TYPE_LSB+:5] != PKT_DP, slot);
        resend_seq = seq_add(resend_seq, 1);
        return;
      end
    end

    for (int pick = 0; pick < 2; pick++) begin
      int t;
      t = (next_type + pick) % 2;
      if (queue_wr[t] != queue_rd[t] && remote_credits[t] > 0 && !tx_buffer_valid[tx_hdr_seq]) begin
        send_new_header(t);
        next_type = 1 - t;
        return;
      end
    end
  endtask

  task automatic start_credit_timer(input int type_class);
    /*verilator no_inline_task*/
    if (!credit_hp_running[type_class]) begin
      credit_hp_running[type_class] = 1'b1;
      credit_hp_since[type_class]   = $realtime;
    end
  endtask

  // bus intervals since the epoch, counted from itp_first_interval
  function automatic longint bus_interval_at(input realtime at);
    return longint'($floor((at - itp_epoch) / BUS_INTERVAL_NS)) + longint'(itp_first_interval);
  endfunction

  function automatic logic [95:0] stamp_itp(input logic [95:0] header, input realtime at);
    longint interval;
    real offset;
    interval = bus_interval_at(at);
    offset = at - itp_epoch - real'(interval - longint'(itp_first_interval)) * BUS_INTERVAL_NS;
    header[ITP_INTERVAL_LSB+:ITP_INTERVAL_BITS] = ITP_INTERVAL_BITS'(interval % ITP_INTERVAL_MODULUS);
    header[ITP_DELTA_LSB+:ITP_DELTA_BITS] =
        ITP_DELTA_BITS'(longint'($floor(offset / ITP_GRANULARITY_NS)));
    return header;
  endfunction

  task automatic log_itp(input logic [95:0] header, input bit delayed);
    /*verilator no_inline_task*/
    int entry;
    entry = itp_count % ITP_LOG;
    itp_log_interval[entry] = bus_interval_at($realtime);
    itp_log_delta[entry] = int'(header[ITP_DELTA_LSB+:ITP_DELTA_BITS]);
    itp_log_delayed[entry] = delayed;
    itp_log_at[entry] = $realtime;
    itp_last_interval = itp_log_interval[entry];
    itp_last_delta = itp_log_delta[entry];
    itp_count++;
    if (trace)
      $display(
          "%m: %0t host ITP interval %0d delta %0d DL %0b",
          $realtime,
          header[ITP_INTERVAL_LSB+:ITP_INTERVAL_BITS],
          header[ITP_DELTA_LSB+:ITP_DELTA_BITS],
          delayed
      );
  endtask

  task automatic send_new_header(input int type_class);
    /*verilator no_inline_task*/
    int queue_slot;
    int slot;
    bit delayed;
    queue_slot = type_class * QUEUE_DEPTH + queue_rd[type_class] % QUEUE_DEPTH;
    slot = tx_hdr_seq;
    delayed = queue_hdr[queue_slot][HDR_TYPE_LSB+:5] != PKT_DP && tx_buffer_count(type_class) != 0;
    if (queue_hdr[queue_slot][HDR_TYPE_LSB+:5] == PKT_ITP) begin
      queue_hdr[queue_slot] = stamp_itp(queue_hdr[queue_slot], $realtime);
      log_itp(queue_hdr[queue_slot], delayed);
    end
    tx_buffer_valid[slot] = 1'b1;
    tx_buffer_hdr[slot] = queue_hdr[queue_slot];
    tx_buffer_type[slot] = type_class;
    tx_buffer_dpp_nullify[slot] = 1'b0;
    for (int i = 0; i < queue_dpp_length[queue_slot]; i++)
      tx_buffer_dpp[slot*MAX_DPP_BYTES+i] = queue_dpp[queue_slot*MAX_DPP_BYTES+i];
    queue_rd[type_class]++;

    sent_hdr[sent_hdr_count%LOG_DEPTH] = tx_buffer_hdr[slot];
    sent_hdr_count++;
    remote_credits[type_class]--;
    start_credit_timer(type_class);
    if (!pending_hp_running) begin
      pending_hp_running = 1'b1;
      pending_hp_since   = $realtime;
    end
    if (tx_buffer_hdr[slot][HDR_TYPE_LSB+:5] == PKT_DP && watch_dp_countdown > 0) begin
      watch_dp_countdown--;
      if (watch_dp_countdown == 0) begin
        watch_dp_seq   = tx_hdr_seq;
        watch_dp_acked = 1'b0;
      end
    end
    sending_new = 1'b1;
    send_header_packet(tx_hdr_seq, tx_buffer_hdr[slot], delayed, slot);
    sending_new = 1'b0;
    if (watch_dp_seq == tx_hdr_seq) watch_dpp_end = u_line.tx_ring_wr;
    tx_hdr_seq = seq_add(tx_hdr_seq, 1);
  endtask

  // local credits go back after the protocol layer has taken the header
  task automatic return_credits();
    /*verilator no_inline_task*/
    // The link state is already U0 in Recovery.Idle and Polling.Idle, and a credit returned there would go
    // ahead of the advertisement.
    if (!adv_sent) return;
    while (credit_due_rd != credit_due_wr && !hold_credits &&
           credit_due[credit_due_rd%(2*QUEUE_DEPTH)] <= $realtime) begin
      int t;
      t = credit_due_type[credit_due_rd%(2*QUEUE_DEPTH)];
      credit_due_rd++;
      local_held[t]--;
      return_credit(t);
    end
  endtask

  task automatic check_timers();
    /*verilator no_inline_task*/
    if (link_state != LINK_U0) return;
    if (pm_waiting_answer && $realtime - pm_lgo_at > pm_lc_timeout_ns) begin
      $display("%m: PM_LC_TIMER expired at %0t", $realtime);
      pm_waiting_answer = 1'b0;
      request_recovery();
    end
    if (pm_waiting_lpma && $realtime - pm_lau_at > pm_entry_timeout_ns) begin
      $display("%m: PM_ENTRY_TIMER expired at %0t", $realtime);
      pm_waiting_lpma  = 1'b0;
      pm_enter_pending = 1'b1;
    end
    if (pm_enter_pending && lc_wr == lc_rd && u_line.tx_ring_used() == 0) enter_low_power();
    if (pending_hp_running && $realtime - pending_hp_since > pending_hp_timeout_ns) begin
      $display("%m: PENDING_HP_TIMER expired at %0t", $realtime);
      request_recovery();
    end
    for (int t = 0; t < 2; t++) begin
      if (credit_hp_running[t] && $realtime - credit_hp_since[t] > credit_hp_timeout_ns) begin
        $display("%m: CREDIT_HP_TIMER of Type %0d expired at %0t", t + 1, $realtime);
        request_recovery();
      end
    end
  endtask

  always @(posedge line_clk) begin
    if (link_state == LINK_U0) begin
      return_credits();
      schedule_transmit();
      check_timers();
    end
    if (link_state == LINK_U0) check_idle();
    if (link_state == LINK_U0 && cross_answer_pending && $realtime >= cross_answer_due) begin
      queue_link_command(LC_CLASS_PM, LC_TYPE_LXU, 4'd0);
      lxu_sent++;
      cross_answer_pending = 1'b0;
      cross_answer_at = $realtime;
    end
  end

  // receive parser
  parse_state_e parse_state = PARSE_SCAN;
  int parse_rd = 0;
  logic [7:0] window[FRAME_BYTES];
  bit window_k[FRAME_BYTES];
  bit parse_k;
  logic [7:0] collect[24];
  int collect_count;
  int collect_need;
  logic [95:0] rx_header;
  logic [15:0] rx_lcw;
  bit rx_header_good;
  int dpp_length;
  int dpp_count;
  int dpp_slot;
  logic [31:0] dpp_crc;
  bit dpp_keep;
  bit rx_dph_frame;
  int dpp_cut_count = -1;

  initial begin
    for (int i = 0; i < FRAME_BYTES; i++) begin
      window[i]   = SYM_IDL;
      window_k[i] = 1'b0;
    end
  end

  // three of four framing symbols, the first among them; at Gen 1 only K symbols count
  function automatic bit frame_match(input logic [7:0] symbol);
    int hits;
    bit k_ok;
    hits = 0;
    for (int i = 0; i < FRAME_BYTES; i++) begin
      k_ok = !u_line.gen1 || window_k[i];
      if (i < FRAME_BYTES - 1 && window[i] == frame_symbol(symbol) && k_ok) hits++;
      if (i == FRAME_BYTES - 1 && window[i] == frame_symbol(SYM_EPF) && k_ok) hits++;
    end
    k_ok = !u_line.gen1 || window_k[0];
    return hits >= FRAME_BYTES - 1 && window[0] == frame_symbol(symbol) && k_ok;
  endfunction

  function automatic bit in_dpp();
    return parse_state == PARSE_DPP;
  endfunction

  // logical idle or a framing symbol, the only symbols allowed between packets
  function automatic bit packet_symbol(input logic [7:0] symbol, input bit k);
    if (u_line.gen1) return k || symbol == SYM_IDL;
    return symbol == SYM_IDL || symbol == SYM_SHP || symbol == SYM_DPHP || symbol == SYM_SDP ||
        symbol == SYM_SLC || symbol == SYM_END || symbol == SYM_EDB || symbol == SYM_EPF;
  endfunction

  task automatic parse_symbol(input logic [7:0] symbol);
    /*verilator no_inline_task*/
    for (int i = 0; i < FRAME_BYTES - 1; i++) begin
      window[i]   = window[i+1];
      window_k[i] = window_k[i+1];
    end
    window[FRAME_BYTES-1]   = symbol;
    window_k[FRAME_BYTES-1] = parse_k;
    if (parse_state != PARSE_SCAN) begin
      device_tx_end_at = $realtime;
      lup_late_flagged = 1'b0;
    end
    if (parse_state == PARSE_SCAN && (frame_match(
            SYM_SHP
        ) || frame_match(
            SYM_DPHP
        ) || frame_match(
            SYM_SLC
        ))) begin
      device_prev_start_at = device_tx_start_at;
      device_tx_start_at = $realtime;
      device_tx_end_at = $realtime;
      lup_late_flagged = 1'b0;
    end
    if (parse_state == PARSE_SCAN && link_state == LINK_U0 && !packet_symbol(symbol, parse_k)) begin
      symbols_outside_packets++;
      if (!outside_flagged && check_wire && expect_clean_rx) begin
        outside_flagged = 1'b1;
        flag($sformatf("symbol %h outside any packet in U0", symbol));
      end
    end
    case (parse_state)
      PARSE_SCAN: begin
        if (frame_match(SYM_SHP) || frame_match(SYM_DPHP)) begin
          if (lgo_on_header_start != 0 && link_up()) begin
            send_lgo(lgo_on_header_start);
            lgo_on_header_start = 0;
          end
          parse_state   = PARSE_HEADER;
          collect_count = 0;
          rx_dph_frame  = replicas() && window[0] == SYM_DPHP;
          collect_need  = HP_BYTES - FRAME_BYTES + (rx_dph_frame ? LFR_BYTES : 0);
        end else if (frame_match(SYM_SLC)) begin
          parse_state   = PARSE_LINK_COMMAND;
          collect_count = 0;
          collect_need  = LC_BYTES - FRAME_BYTES;
        end
      end
      PARSE_HEADER, PARSE_LINK_COMMAND: begin
        collect[collect_count] = symbol;
        collect_count++;
        if (collect_count == collect_need) begin
          for (int i = 0; i < FRAME_BYTES; i++) window[i] = SYM_IDL;
          if (parse_state == PARSE_HEADER) header_received();
          else link_command_received();
        end
      end
      PARSE_DPP_START: begin
        collect_count++;
        if (collect_count == FRAME_BYTES) begin
          if (frame_match(SYM_SDP)) begin
            parse_state = PARSE_DPP;
            last_dpp_start_at = $realtime;
            dpp_count = 0;
            dpp_crc = 32'hFFFF_FFFF;
          end else if (frame_match(SYM_EDB)) begin
            dpp_length = 0;
            dpp_received(1'b0, 1'b1);
            parse_state = PARSE_SCAN;
          end else begin
            if (dpp_keep) flag("DPH not followed by DPPSTART");
            parse_state = PARSE_SCAN;
          end
        end
      end
      PARSE_DPP: begin
        // a K symbol ends a Gen 1 DPP early, as DPPABORT does after an underrun
        if (u_line.gen1 && parse_k) begin
          parse_state   = PARSE_DPP_END;
          collect_count = 1;
          dpp_cut_count = dpp_count;
        end else if (dpp_count < dpp_length) begin
          if (dpp_keep) prx_dpp[dpp_slot*MAX_DPP_BYTES+dpp_count] = symbol;
          dpp_crc = crc32_step(dpp_crc, symbol);
        end else begin
          collect[dpp_count-dpp_length] = symbol;
        end
        dpp_count++;
        if (parse_state == PARSE_DPP && dpp_count == dpp_length + DPP_CRC_BYTES) begin
          parse_state   = PARSE_DPP_END;
          collect_count = 0;
          dpp_cut_count = -1;
        end
      end
      PARSE_DPP_END: begin
        collect_count++;
        if (collect_count == FRAME_BYTES) begin
          if (dpp_cut_count >= 0 && frame_match(SYM_EDB)) gen1_early_aborts++;
          dpp_received(frame_match(SYM_END) && dpp_cut_count < 0, frame_match(SYM_EDB));
          parse_state = PARSE_SCAN;
        end
      end
      default: parse_state = PARSE_SCAN;
    endcase
  endtask

  // An ordered set or electrical idle ends any packet in progress. Only idle may
  // do so legally, because Recovery waits for the end of a packet.
  task automatic stream_break(input logic [7:0] os_id, input bit idle, input realtime at);
    /*verilator no_inline_task*/
    if (parse_state != PARSE_SCAN) begin
      if (!idle && check_wire && expect_clean_rx) begin
        packets_cut++;
        flag($sformatf(
             "packet cut by ordered set %h (parser state %s, DPP byte %0d of %0d)",
             os_id,
             parse_state.name(),
             dpp_count,
             dpp_length
             ));
      end

      // the protocol layer sees a cut DPP as a bad one
      if (dpp_keep && parse_state != PARSE_HEADER && parse_state != PARSE_LINK_COMMAND) begin
        prx_dpp_length[dpp_slot] = 0;
        prx_dpp_good[dpp_slot]   = 1'b0;
        prx_wr++;
        dpp_keep = 1'b0;
      end
      parse_state = PARSE_SCAN;
    end
    for (int i = 0; i < FRAME_BYTES; i++) window[i] = SYM_IDL;
    if (!idle && os_id == OS_TS1 && !ts1_marked) begin
      ts1_marked = 1'b1;
      wire_hdr_at_ts1 = wire_hdr_count;
      wire_dph_at_ts1 = wire_dph_count;
    end
  endtask

  always @(posedge rx_clk) begin
    forever begin
      if (break_rd != u_line.rx_break_wr &&
          u_line.rx_break_pos[break_rd%u_line.BREAK_LOG] <= parse_rd) begin
        stream_break(u_line.rx_break_id[break_rd%u_line.BREAK_LOG],
                     u_line.rx_break_idle[break_rd%u_line.BREAK_LOG],
                     u_line.rx_break_at[break_rd%u_line.BREAK_LOG]);
        break_rd++;
      end else if (parse_rd != u_line.rx_ring_wr) begin
        parse_k = u_line.rx_ring_k[parse_rd%u_line.RING_SIZE];
        parse_symbol(u_line.rx_ring[parse_rd%u_line.RING_SIZE]);
        parse_rd++;
      end else begin
        break;
      end
    end
  end

  // header checks, as a receiver
  task automatic rx_error();
    /*verilator no_inline_task*/
    rx_crc_errors++;
    rx_error_run++;
    if (rx_error_run >= 3) begin
      request_recovery();
    end else begin
      queue_link_command(LC_CLASS_FLOW, LC_TYPE_LBAD, 4'd0);
      lbad_sent++;
      rx_discard   = 1'b1;
      rx_replaying = 1'b0;
      replay_until = seq_add(rx_hdr_seq, 1);
    end
  endtask

  // headers after LRTY up to replay_until are replays
  task automatic check_delayed_bit(input int seq);
    /*verilator no_inline_task*/
    bit delayed;
    bit is_dp;
    delayed = rx_lcw[LCW_DELAYED_BIT];
    is_dp   = rx_header[HDR_TYPE_LSB+:5] == PKT_DP;
    if (rx_replaying && seq == replay_until) rx_replaying = 1'b0;
    if (held_check && seq == held_until) held_check = 1'b0;
    if (!check_delayed) return;
    if (held_check && !rx_replaying && !is_dp && !delayed) begin
      flag($sformatf("header %0d held over Recovery sent again with DL clear", seq));
      dl_errors++;
    end
    if (is_dp && delayed) begin
      flag($sformatf("DPH %0d sent with DL set", seq));
      dl_errors++;
    end else if (rx_replaying && !is_dp && !delayed) begin
      flag($sformatf("replayed header %0d sent with DL clear", seq));
      dl_errors++;
    end
  endtask

  task automatic header_received();
    /*verilator no_inline_task*/
    logic [15:0] crc;
    logic [15:0] replica_first;
    logic [15:0] replica_second;
    int seq;
    int type_class;
    bit corrupt;
    int ahead;
    int seen_ahead;
    realtime due;
    for (int i = 0; i < HEADER_BYTES; i++) rx_header[8*i+:8] = collect[i];
    crc = 16'hFFFF;
    for (int i = 0; i < HEADER_BYTES; i++) crc = crc16_step(crc, collect[i]);
    crc = crc16_final(crc);
    rx_lcw = {collect[HEADER_BYTES+3], collect[HEADER_BYTES+2]};
    corrupt = rx_hdr_corrupt_once > 0 || draw_ppm(rx_hdr_corrupt_ppm);
    if (corrupt) begin
      if (rx_hdr_corrupt_once > 0) rx_hdr_corrupt_once--;
      rx_hdr_corruptions++;
    end
    rx_header_good = !corrupt && crc == {collect[HEADER_BYTES+1], collect[HEADER_BYTES]} &&
        crc5_bits11(rx_lcw[10:0]) == rx_lcw[15:11];
    seq = u_line.gen1 ? int'(rx_lcw[LCW_SEQ_LSB+:3]) : int'(rx_lcw[LCW_SEQ_LSB+:4]);
    type_class = type_of(rx_header, rx_lcw[LCW_DEFERRED_BIT]);
    dpp_keep = 1'b0;
    dpp_length = int'(rx_header[DPH_LENGTH_LSB+:16]);
    parse_state = PARSE_SCAN;
    if (rx_header[HDR_TYPE_LSB+:5] == PKT_DP) begin
      parse_state   = PARSE_DPP_START;
      collect_count = 0;
      if (dpp_length > MAX_DPP_BYTES) dpp_length = MAX_DPP_BYTES;
    end

    if (trace)
      $display(
          "%m: %0t device header type %0d seq %0d DL %0b good %0b link %s",
          $realtime,
          rx_header[HDR_TYPE_LSB+:5],
          seq,
          rx_lcw[LCW_DELAYED_BIT],
          rx_header_good,
          link_state.name()
      );
    if (rx_header_good) begin
      wire_hdr_count++;
      if (link_state == LINK_U0) begin
        u0_hdr_count++;
      end else begin
        outside_u0_hdr_count++;
        if (!rx_lcw[LCW_DELAYED_BIT]) outside_u0_hdr_no_dl++;
      end
      last_hdr_at = $realtime;
      if (rx_header[HDR_TYPE_LSB+:5] == PKT_DP) begin
        wire_dph_count++;
        last_dph_at = $realtime;
      end
    end
    ahead = seq_ahead(seq, rx_hdr_seq);
    seen_ahead = seq_ahead(rx_seq_seen_end, rx_hdr_seq);
    if (crc5_bits11(rx_lcw[10:0]) == rx_lcw[15:11] && ahead < seq_modulus / 2) begin
      if (seen_ahead >= seq_modulus / 2 || ahead + 1 > seen_ahead)
        rx_seq_seen_end = seq_add(seq, 1);
    end

    if (link_state != LINK_U0) return;
    if (!corrupt && !rx_header_good && check_wire && expect_clean_rx)
      flag($sformatf("header %0d with a bad CRC on a clean line", seq));
    if (rx_header_good && rx_hdr_lose_once > 0) begin
      rx_hdr_lose_once--;
      rx_hdr_losses++;
      return;
    end
    if (rx_discard) begin
      if (crc5_bits11(
              rx_lcw[10:0]
          ) == rx_lcw[15:11] && seq_add(
              seq - rx_hdr_seq + seq_modulus, 0
          ) < seq_modulus / 2 && seq_add(
              seq - replay_until + seq_modulus, 0
          ) < seq_modulus / 2)
        replay_until = seq_add(seq, 1);
      return;
    end
    if (!rx_header_good) begin
      rx_error();
      return;
    end
    if (!adv_sent) begin
      flag("header before the host's advertisement");
      request_recovery();
      return;
    end
    if (rx_header[HDR_TYPE_LSB+:5] == PKT_DP && int'(rx_header[DPH_LENGTH_LSB+:16]) > MAX_DPP_BYTES)
      flag($sformatf("DPH length %0d", rx_header[DPH_LENGTH_LSB+:16]));
    if (replicas() && (rx_header[HDR_TYPE_LSB+:5] == PKT_DP) != rx_dph_frame)
      flag(rx_dph_frame ? "DPHP framing on a header that is not a DP" : "DPH without DPHP framing");
    replica_first  = {collect[HEADER_BYTES+5], collect[HEADER_BYTES+4]};
    replica_second = {collect[HEADER_BYTES+7], collect[HEADER_BYTES+6]};
    if (rx_dph_frame && (replica_first != rx_header[DPH_LENGTH_LSB+:16] ||
                         replica_second != rx_header[DPH_LENGTH_LSB+:16]))
      flag("length field replicas differ from the Data Length");
    check_delayed_bit(seq);
    if (seq != rx_hdr_seq) begin
      flag($sformatf("header sequence %0d, expected %0d", seq, rx_hdr_seq));
      request_recovery();
      return;
    end
    if (local_held[type_class] >= advertised_credits[type_class]) begin
      flag($sformatf("Type %0d header sent without a credit", type_class + 1));
      request_recovery();
      return;
    end
    rx_error_run = 0;
    if (lgo_on_header_accept != 0) begin
      send_lgo(lgo_on_header_accept);
      lgo_on_header_accept = 0;
    end
    send_lgood(rx_hdr_seq, rx_header[HDR_TYPE_LSB+:5] == PKT_DP);
    rx_hdr_seq = seq_add(rx_hdr_seq, 1);
    local_held[type_class]++;
    if (local_held[type_class] > local_held_peak) local_held_peak = local_held[type_class];
    due = $realtime + credit_return_delay * PIPE_PERIOD_GEN2_NS;
    credit_due[credit_due_wr%(2*QUEUE_DEPTH)] = due;
    credit_due_type[credit_due_wr%(2*QUEUE_DEPTH)] = type_class;
    credit_due_wr++;
    rcvd_hdr[rcvd_hdr_count%LOG_DEPTH] = rx_header;
    rcvd_hdr_count++;

    dpp_slot = prx_wr % RX_QUEUE;
    prx_hdr[dpp_slot] = rx_header;
    prx_dpp_length[dpp_slot] = 0;
    prx_dpp_good[dpp_slot] = 1'b1;
    if (rx_header[HDR_TYPE_LSB+:5] == PKT_DP) dpp_keep = 1'b1;
    else prx_wr++;
  endtask

  task automatic dpp_received(input bit end_good, input bit aborted);
    /*verilator no_inline_task*/
    logic [31:0] crc;
    last_dpp_end_at = $realtime;
    if (!dpp_keep) return;
    crc = crc32_final(dpp_crc);
    prx_dpp_length[dpp_slot] = dpp_length;
    prx_dpp_good[dpp_slot] = end_good && crc == {collect[3], collect[2], collect[1], collect[0]};
    if (aborted) dpp_aborts++;
    else if (!end_good) flag("DPP not ended by DPPEND or DPPABORT");
    else if (!prx_dpp_good[dpp_slot]) begin
      dpp_crc_errors++;
      if (check_wire && expect_clean_rx) flag("DPP with a bad CRC-32 on a clean line");
    end
    prx_wr++;
  endtask

  // link commands, as a receiver
  task automatic link_command_received();
    /*verilator no_inline_task*/
    logic [15:0] first;
    logic [15:0] second;
    logic [15:0] word;
    logic [1:0] lc_class;
    logic [1:0] lc_type;
    logic [3:0] subtype;
    int type_class;
    int index;
    parse_state = PARSE_SCAN;
    first = {collect[1], collect[0]};
    second = {collect[3], collect[2]};
    if (rx_lc_drop_once > 0 || draw_ppm(rx_lc_drop_ppm)) begin
      if (rx_lc_drop_once > 0) rx_lc_drop_once--;
      rx_lc_drops++;
      return;
    end
    if (lc_word_ok(first)) word = first;
    else if (lc_word_ok(second)) word = second;
    else return;
    if (lc_word_ok(first) && lc_word_ok(second) && first != second) return;
    device_lc_at = $realtime;

    lc_class = word[10:9];
    lc_type = word[8:7];
    subtype = word[3:0];
    if (trace)
      $display(
          "%m: %0t device link command class %0d type %0d subtype %h link %s",
          $realtime,
          lc_class,
          lc_type,
          subtype,
          link_state.name()
      );
    if (link_state != LINK_U0) return;

    if (lc_class == LC_CLASS_FLOW) begin
      case (lc_type)
        LC_TYPE_LGOOD: lgood_received(int'(subtype));
        LC_TYPE_LCRD: begin
          type_class = subtype[credit_type_bit()] ? HDR_TYPE2 : HDR_TYPE1;
          index = int'(subtype) & ((1 << credit_type_bit()) - 1);

          // LCRD_A to LCRD_D, subtype 0 to 3 (USB 3.2 specification, section 7.2.2.1)
          if (u_line.gen1 && subtype[3:2] != 2'b00) begin
            order_error($sformatf("Gen 1 LCRD with subtype %h", subtype));
          end else if (!u_line.gen1 && negotiated_lanes == 1 && subtype[3]) begin
            order_error($sformatf("Gen 2x1 LCRD with reserved bit 3 set (subtype %h)", subtype));
          end else if (!adv_seq_received) begin
            order_error($sformatf("LCRD%0d_%0d before the advertisement", type_class + 1, index));
          end else if (index != remote_credit_index[type_class]) begin
            order_error($sformatf("LCRD%0d_%0d out of order", type_class + 1, index));
          end else begin
            remote_credit_index[type_class] = (index + 1) % credit_limit;
            remote_credits[type_class]++;
            if (check_remote_limit && remote_credits[type_class] > credit_limit)
              flag($sformatf("Type %0d credit count %0d", type_class + 1, remote_credits[type_class]
                   ));
            adv_credit_received = 1'b1;
            if (remote_credits[type_class] > remote_peak[type_class])
              remote_peak[type_class] = remote_credits[type_class];
            if (remote_credits[type_class] == remote_peak[type_class])
              credit_hp_running[type_class] = 1'b0;
            else credit_hp_since[type_class] = $realtime;
          end
        end
        LC_TYPE_LRTY: begin
          lrty_received++;
          if (!rx_discard) flag("LRTY without LBAD");
          rx_replaying = rx_discard;
          rx_discard   = 1'b0;
        end
        default: begin
          lbad_received++;
          queue_link_command(LC_CLASS_FLOW, LC_TYPE_LRTY, 4'd0);
          lrty_sent++;
          replay_active = 1'b1;
          replay_seq = ack_seq;
          pending_hp_running = 1'b1;
          pending_hp_since = $realtime;
        end
      endcase
    end else if (lc_class == LC_CLASS_PM) begin
      pm_command_received(lc_type, subtype);
    end else if (lc_class == LC_CLASS_CONDITION) begin
      idle_command_received(lc_type);
    end
  endtask

  // An upstream port sends LUP, never LDN, and only once tU0LTimeout has passed since it last sent
  // a packet or link command.

  task automatic idle_command_received(input logic [1:0] lc_type);
    /*verilator no_inline_task*/
    if (lc_type == LC_TYPE_LDN) begin
      ldn_received++;
      flag("LDN from an upstream port");
      return;
    end
    if (lc_type != LC_TYPE_LUP) begin
      flag($sformatf("link command of class 2 and type %0d", lc_type));
      return;
    end
    lup_received++;
    if (check_idle_commands && $realtime - device_prev_start_at < T_U0L_TIMEOUT_NS - idle_tolerance_ns)
    begin
      lup_early++;
      flag(
          $sformatf(
          "LUP %0.0f ns after the previous packet or link command", $realtime - device_prev_start_at
          ));
    end
    last_lup_at = $realtime;
  endtask

  // logical idle of both ports in U0
  task automatic check_idle();
    /*verilator no_inline_task*/
    if (!adv_sent) return;
    if (send_idle_command && lc_wr == lc_rd && $realtime - host_tx_at >= T_U0L_TIMEOUT_NS) begin
      queue_link_command(LC_CLASS_CONDITION, LC_TYPE_LDN, 4'd0);
      ldn_sent++;
      host_tx_at = $realtime;
    end
    if ($realtime - device_lc_at > T_U0_RECOVERY_TIMEOUT_NS) begin
      $display("%m: tU0RecoveryTimeout expired at %0t", $realtime);
      u0_recovery_timeouts++;
      request_recovery();
      return;
    end
    if (u_line.rx_line_idle) begin
      device_tx_end_at = $realtime;
      lup_late_flagged = 1'b0;
    end
    if (check_idle_commands && expect_clean_rx && !lup_late_flagged &&
        $realtime - device_tx_end_at > T_U0L_TIMEOUT_NS + idle_tolerance_ns) begin
      lup_late++;
      lup_late_flagged = 1'b1;
      flag($sformatf(
           "no LUP, packet or link command from the device for %0.0f ns in U0",
           $realtime - device_tx_end_at
           ));
    end
  endtask

  // LGO_Ux, LAU, LXU and LPMA (USB 3.2 specification, section 7.2.4.2)
  task automatic pm_command_received(input logic [1:0] lc_type, input logic [3:0] subtype);
    /*verilator no_inline_task*/
    case (lc_type)
      LC_TYPE_LGO: begin
        lgo_received++;
        device_lgo_at = $realtime;
        device_lgo_target = int'(subtype);
        if (!adv_seq_received || !adv_credit_received || !adv_sent)
          flag("low-power request before both advertisements");
        if (subtype == 4'd3) flag("LGO_U3 from a device");
        if (subtype == 4'd0 || subtype > 4'd3) flag($sformatf("LGO_U%0d", subtype));
        if (device_lgo_unanswered_once > 0) begin
          device_lgo_unanswered_once--;
          device_lgo_unanswered++;
        end else if (cross_lgo_target != 0 && !pm_waiting_answer) begin
          send_lgo(cross_lgo_target);
          cross_lgo_target = 0;
          cross_answer_pending = 1'b1;
          cross_answer_due = $realtime + cross_answer_delay_ns;
        end else if (accept_low_power && subtype != 4'd3 && headers_idle() && !pm_waiting_answer) begin
          queue_link_command(LC_CLASS_PM, LC_TYPE_LAU, 4'd0);
          lau_sent++;
          ux_target = int'(subtype);
          pm_waiting_lpma = 1'b1;
          pm_lau_at = $realtime;
        end else begin
          queue_link_command(LC_CLASS_PM, LC_TYPE_LXU, 4'd0);
          lxu_sent++;
        end
      end
      LC_TYPE_LAU: begin
        lau_received++;
        pm_answer_at = $realtime;
        if (!pm_waiting_answer) begin
          flag("LAU with no LGO_Ux outstanding");
        end else begin
          pm_waiting_answer = 1'b0;
          pm_answer = PM_LAU;
          queue_link_command(LC_CLASS_PM, LC_TYPE_LPMA, 4'd0);
          pm_enter_pending = 1'b1;
        end
      end
      LC_TYPE_LXU: begin
        lxu_received++;
        pm_answer_at = $realtime;
        if (!pm_waiting_answer) begin
          flag("LXU with no LGO_Ux outstanding");
        end else begin
          pm_waiting_answer = 1'b0;
          pm_answer = PM_LXU;
        end
      end
      default: begin
        lpma_received++;
        if (!pm_waiting_lpma) begin
          flag("LPMA with no LAU outstanding");
        end else begin
          pm_waiting_lpma  = 1'b0;
          pm_enter_pending = 1'b1;
        end
      end
    endcase
  endtask

  task automatic send_lgo(input int target);
    /*verilator no_inline_task*/
    queue_link_command(LC_CLASS_PM, LC_TYPE_LGO, 4'(target));
    lgo_sent++;
    ux_target = target;
    pm_answer = PM_NONE;
    pm_waiting_answer = 1'b1;
    pm_lgo_at = $realtime;
  endtask

  // both transmitters go to electrical idle once the last link command has left
  task automatic enter_low_power();
    /*verilator no_inline_task*/
    pm_enter_pending = 1'b0;
    case (ux_target)
      1: link_state = LINK_U1;
      2: link_state = LINK_U2;
      default: link_state = LINK_U3;
    endcase
    ux_entries[ux_target-1]++;
    ux_entered_at = $realtime;
    u_line.go_idle_after_block();
    u_line.set_receive_lanes(1);
    $display("%m: U%0d at %0t", ux_target, $realtime);
  endtask

  function automatic bit in_low_power();
    in_low_power = link_state == LINK_U1 || link_state == LINK_U2 || link_state == LINK_U3;
  endfunction

  // host request: LGO_Ux, then the answer or PM_LC_TIMER
  task automatic request_low_power(input int target, output int answer);
    /*verilator no_inline_task*/
    answer = PM_NONE;
    if (link_up()) begin
      send_lgo(target);
      while (pm_waiting_answer && link_state == LINK_U0) @(posedge line_clk);
      answer = pm_answer;
      while (pm_enter_pending && link_state == LINK_U0) @(posedge line_clk);
    end
  endtask


  // device exit or remote wake: answer its LFPS, then Recovery
  realtime device_lfps_started;
  realtime device_lfps_ended;

  always @(negedge rx_lfps[0]) device_lfps_ended = $realtime;

  always @(posedge rx_lfps[0]) begin
    if (in_low_power() && !host_exit_active) begin
      device_lfps_started = $realtime;
      device_exit_pending = 1'b1;
    end
  end

  bit exit_held;

  initial begin
    forever begin
      wait (device_exit_pending);
      start_exit_timing(device_lfps_started);
      withheld(WITHHOLD_EXIT_LFPS, device_lfps_started + WITHHOLD_EXIT_LIMIT_NS, exit_held);
      if (exit_held) begin
        device_exit_pending = 1'b0;
        continue;
      end
      #(lfps_response_ns);
      u_line.tx_lfps = u_line.tx_lane_enable;
      while (rx_lfps[0] || $realtime < device_lfps_started + exit_burst_min_ns[ux_target-1])
      @(posedge line_clk);
      u_line.tx_lfps = '0;
      device_lfps_width = device_lfps_ended - device_lfps_started;
      device_exit_pending = 1'b0;
      exits_by_device++;
      link_state = LINK_RECOVERY;
    end
  end

  // an order error is the device's fault unless errors are injected on its path
  task automatic order_error(input string message);
    /*verilator no_inline_task*/
    if (expect_clean_rx && rx_lc_drop_ppm == 0 && rx_lc_drop_once == 0) flag(message);
    else $display("%m: %s", message);
    request_recovery();
  endtask

  task automatic lgood_received(input int seq);
    /*verilator no_inline_task*/
    int flush;
    int outstanding;
    if (!adv_seq_received) begin
      flush = (seq + 1 - ack_seq + seq_modulus) % seq_modulus;
      outstanding = (tx_hdr_seq - ack_seq + seq_modulus) % seq_modulus;
      if (flush > outstanding) begin
        flag($sformatf("advertised LGOOD_%0d outside the %0d headers held", seq, outstanding));
        flush = 0;
      end
      for (int i = 0; i < flush; i++) tx_buffer_valid[seq_add(ack_seq, i)] = 1'b0;
      ack_seq = seq_add(ack_seq, flush);
      adv_seq_received = 1'b1;
      pending_hp_running = 1'b0;
      if (!tx_buffer_empty()) begin
        resend_after_recovery = 1'b1;
        resend_seq = ack_seq;
      end
      return;
    end
    if (seq != ack_seq || !tx_buffer_valid[seq]) begin
      order_error($sformatf("LGOOD_%0d out of order, expected LGOOD_%0d", seq, ack_seq));
      return;
    end
    tx_buffer_valid[seq] = 1'b0;
    ack_seq = seq_add(ack_seq, 1);
    if (seq == watch_dp_seq) watch_dp_acked = 1'b1;
    if (tx_buffer_empty()) pending_hp_running = 1'b0;
    else pending_hp_since = $realtime;
  endtask

  function automatic bit link_up();
    link_up = link_state == LINK_U0 && adv_sent;
  endfunction

  function automatic bit recovery_pending();
    return link_state == LINK_RECOVERY || (link_state == LINK_U0 && !adv_sent);
  endfunction

  // recovery requests
  task automatic request_recovery();
    /*verilator no_inline_task*/
    if (link_state == LINK_U0) begin
      link_state = LINK_RECOVERY;
      recovery_requests++;
    end
  endtask

  // leave U0 without Recovery, for a Warm Reset or a disconnect
  task automatic leave_u0();
    /*verilator no_inline_task*/
    link_state = LINK_DISABLED;
    u_line.go_idle();
  endtask

  // flow-control state for the coming U0, set before the far end can advertise
  task automatic prepare_u0(input u0_entry_e entry);
    /*verilator no_inline_task*/
    if (entry != ENTRY_RECOVERY) begin
      reset_flow_control();
    end else begin
      lc_wr = 0;
      lc_rd = 0;
      clear_late_link_commands();
      held_until = rx_seq_seen_end;
      held_check = seq_ahead(rx_seq_seen_end, rx_hdr_seq) > 0 &&
          seq_ahead(rx_seq_seen_end, rx_hdr_seq) < seq_modulus / 2;
      replay_active = 1'b0;
      resend_after_recovery = 1'b0;
      rx_discard = 1'b0;
      rx_replaying = 1'b0;
      rx_error_run = 0;
      adv_seq_received = 1'b0;
      adv_credit_received = 1'b0;
      adv_sent = 1'b0;
      pending_hp_running = 1'b0;
      for (int t = 0; t < 2; t++) begin
        remote_credits[t] = 0;
        remote_peak[t] = 0;
        remote_credit_index[t] = 0;
        local_credit_index[t] = 0;
        credit_hp_running[t] = 1'b0;
      end
    end
    pm_waiting_answer = 1'b0;
    pm_waiting_lpma = 1'b0;
    pm_enter_pending = 1'b0;
    parse_state = PARSE_SCAN;
    ts1_marked = 1'b0;
    host_tx_at = $realtime;
    device_lc_at = $realtime;
    device_tx_start_at = $realtime;
    device_prev_start_at = $realtime;
    device_tx_end_at = $realtime;
    lup_late_flagged = 1'b0;
    outside_flagged = 1'b0;
    link_state = LINK_U0;
  endtask

  // training knobs
  typedef enum int {
    LFPS_NONE,
    LFPS_SCD1,
    LFPS_SCD2,
    LFPS_LBPM,
    LFPS_POLLING
  } lfps_mode_e;

  // a host that sends no SCD trains the device at Gen 1
  bit offer_gen2 = 1'b1;

  // link functionality of the TS2 sent in Polling.Configuration; bit 2 makes the host the loopback
  // master, which sends data instead of idle and never enters U0
  logic [7:0] polling_ts2_function = 8'h00;
  int gen1_trainings = 0;

  real lfps_scale = 1.0;
  int tseq_count = TSEQ_COUNT_GEN2;
  int timer_shift = 0;
  real train_timeout_ns = 2.0e6;
  int idle_sent_blocks = 2;
  bit hot_reset_requested = 1'b0;
  lfps_mode_e lfps_mode = LFPS_NONE;
  int bursts_sent = 0;
  int lbpm_words_sent = 0;
  int lfps_read = 0;
  int training_rounds = 0;
  int u0_os_mark = 0;
  logic [7:0] device_lbpm = 8'h00;

  // Timeouts of the Polling substates (USB 3.2 section 7.5.4) and of the Recovery substates (section
  // 7.5.10). Polling.RxEQ has none.
  localparam real T_POLLING_ACTIVE_NS = 12.0e6;
  localparam real T_POLLING_CONFIGURATION_NS = 12.0e6;
  localparam real T_POLLING_IDLE_NS = 2.0e6;
  localparam real T_RECOVERY_ACTIVE_NS = 12.0e6;
  localparam real T_RECOVERY_CONFIGURATION_NS = 6.0e6;
  localparam real T_RECOVERY_IDLE_NS = 2.0e6;
  localparam real RX_DETECT_NS = 1000.0;

  real polling_active_timeout_ns = T_POLLING_ACTIVE_NS;
  real polling_configuration_timeout_ns = T_POLLING_CONFIGURATION_NS;
  real polling_idle_timeout_ns = T_POLLING_IDLE_NS;
  real recovery_active_timeout_ns = T_RECOVERY_ACTIVE_NS;
  real recovery_configuration_timeout_ns = T_RECOVERY_CONFIGURATION_NS;
  real recovery_idle_timeout_ns = T_RECOVERY_IDLE_NS;
  bit  state_timed_out = 1'b0;
  bit  step_withheld = 1'b0;
  int  state_timeouts = 0;

  // cleared, every substate waits for the training deadline alone
  bit  state_timeouts_on = 1'b1;

  function automatic realtime step_deadline(input realtime deadline, input real timeout_ns);
    if (!state_timeouts_on) return deadline;
    return ($realtime + timeout_ns < deadline) ? $realtime + timeout_ns : deadline;
  endfunction

  // a step that ended before the training deadline and with no restart from the device timed out
  task automatic note_timeout(input string state, input realtime deadline);
    /*verilator no_inline_task*/
    if (!state_timeouts_on || state_timed_out || step_withheld || polling_restart || $realtime >= deadline)
      return;
    state_timed_out = 1'b1;
    state_timeouts++;
    $display("%m: %s timeout at %0t, receiving %0d ordered sets %h since %0t", state, $realtime,
             u_line.rx_os_run, u_line.rx_os_id, u_line.rx_os_run_started_at);
  endtask

  // matches the TSEQ count and the state timeouts of a device run with the same CTRL.TIMER_SHIFT
  task automatic set_timer_shift(input int shift);
    /*verilator no_inline_task*/
    timer_shift = shift;
    tseq_count = TSEQ_COUNT_GEN2 >> shift;
    polling_active_timeout_ns = T_POLLING_ACTIVE_NS / (1 << shift);
    polling_configuration_timeout_ns = T_POLLING_CONFIGURATION_NS / (1 << shift);
    polling_idle_timeout_ns = T_POLLING_IDLE_NS / (1 << shift);
    recovery_active_timeout_ns = T_RECOVERY_ACTIVE_NS / (1 << shift);
    recovery_configuration_timeout_ns = T_RECOVERY_CONFIGURATION_NS / (1 << shift);
    recovery_idle_timeout_ns = T_RECOVERY_IDLE_NS / (1 << shift);
  endtask

  // lfps transmitter
  task automatic send_scd(input logic [3:0] pattern);
    /*verilator no_inline_task*/
    real repeat_ns;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      u_line.lfps_burst(POLLING_BURST_NS * lfps_scale);
      bursts_sent++;
      repeat_ns = pattern[bit_index] ? SCD_REPEAT_ONE_NS : SCD_REPEAT_ZERO_NS;
      #((repeat_ns - POLLING_BURST_NS) * lfps_scale);
    end
  endtask

  task automatic send_lbpm(input logic [7:0] word);
    /*verilator no_inline_task*/
    real width;
    for (int bit_index = 0; bit_index < LBPM_BITS; bit_index++) begin
      width = (word[bit_index] ? LBPM_ONE_NS : LBPM_ZERO_NS) * lfps_scale;
      u_line.lfps_burst(width);
      #(LBPM_PERIOD_NS * lfps_scale - width);
    end
    #(LBPM_GAP_NS * lfps_scale);
    lbpm_words_sent++;
  endtask

  bit lfps_busy = 1'b0;

  initial begin
    forever begin
      lfps_busy = lfps_mode != LFPS_NONE;
      case (lfps_mode)
        LFPS_SCD1: send_scd(SCD1_PATTERN);
        LFPS_SCD2: send_scd(SCD2_PATTERN);
        LFPS_LBPM: send_lbpm(LBPM_PHY_CAPABILITY_GEN2);
        LFPS_POLLING: begin
          u_line.lfps_burst(POLLING_BURST_NS * lfps_scale);
          bursts_sent++;
          #((POLLING_REPEAT_NS - POLLING_BURST_NS) * lfps_scale);
        end
        default:   @(lfps_mode);
      endcase
    end
  end

  // lfps receiver, SCD from burst spacing and LBPM from burst widths
  logic [3:0] scd_bits;
  int scd_bit_count;
  logic [7:0] lbpm_bits;
  int lbpm_bit_count;
  int bursts_received;
  bit scd1_seen;
  bit scd2_seen;
  bit lbpm_capability_seen;
  int sent_at_first_received;

  task automatic clear_lfps_decode();
    /*verilator no_inline_task*/
    scd_bit_count = 0;
    lbpm_bit_count = 0;
    bursts_received = 0;
    scd1_seen = 1'b0;
    scd2_seen = 1'b0;
    lbpm_capability_seen = 1'b0;
    sent_at_first_received = -1;
    lfps_read = u_line.lfps_count;
  endtask

  function automatic int ones4(input logic [3:0] value);
    return int'(value[0]) + int'(value[1]) + int'(value[2]) + int'(value[3]);
  endfunction

  task automatic decode_lfps();
    /*verilator no_inline_task*/
    real interval;
    real width;
    bit  polling_burst;
    while (lfps_read < u_line.lfps_count) begin
      width = u_line.lfps_width[lfps_read];
      polling_burst = width >= 600.0 * lfps_scale && width <= 1400.0 * lfps_scale;
      if (polling_burst) bursts_received++;
      if (lfps_read > 0) begin
        interval = u_line.lfps_start[lfps_read] - u_line.lfps_start[lfps_read-1];
        if (polling_burst && interval >= 6000.0 * lfps_scale && interval <= 14000.0 * lfps_scale) begin
          scd_bits = {interval >= 10000.0 * lfps_scale, scd_bits[3:1]};
          scd_bit_count++;
          if (scd_bit_count >= 4 && scd_bits == SCD1_PATTERN) scd1_seen = 1'b1;
          if (scd_bit_count >= 4 && scd_bits == SCD2_PATTERN) scd2_seen = 1'b1;
        end else begin
          scd_bit_count = 0;
        end
        if (interval > 2.0 * LBPM_PERIOD_NS * lfps_scale) lbpm_bit_count = 0;
      end
      lbpm_bits = {width >= LBPM_THRESHOLD_NS * lfps_scale, lbpm_bits[7:1]};
      lbpm_bit_count++;
      if (lbpm_bit_count == LBPM_BITS) begin
        if (lbpm_bits[3:0] == LBPM_TYPE_PHY_CAPABILITY) begin
          lbpm_capability_seen = 1'b1;
          device_lbpm = lbpm_bits;
        end
        lbpm_bit_count = 0;
      end
      lfps_read++;
    end
  endtask

  task automatic lfps_step();
    /*verilator no_inline_task*/
    @(posedge line_clk);
    decode_lfps();
    if (bursts_received > 0 && sent_at_first_received < 0) sent_at_first_received = bursts_sent;
  endtask

  // Polling.LFPS without SCD ends on 16 bursts sent, 2 received and 4 sent after the first
  // received. A host that sent SCD1 waits for 8 bursts with no SCD among them before it does so.
  function automatic bit gen1_polling_done();
    if (bursts_sent < POLLING_BURSTS_MIN || bursts_received < POLLING_RECEIVED_MIN) return 1'b0;
    if (sent_at_first_received < 0 || bursts_sent < sent_at_first_received + POLLING_SENT_AFTER)
      return 1'b0;
    return !offer_gen2 || (bursts_received >= 2 * SCD_BURSTS_AFTER && !scd1_seen && !scd2_seen);
  endfunction

  task automatic select_gen1(input bit on);
    /*verilator no_inline_task*/
    u_line.gen1 = on;
    seq_modulus = on ? SEQ_MOD_GEN1 : SEQ_MOD_GEN2;
  endtask

  // TS1 counts end on TS1 or TS2, TS2 counts on TS2 alone
  function automatic bit os_run_reached(input logic [7:0] os_id, input int count);
    if (os_id == OS_TS1) return u_line.rx_ts_run >= count;
    return u_line.rx_os_id == os_id && u_line.rx_os_run >= count;
  endfunction

  // ordered-set exchange
  // A step withheld by the test waits until the training deadline. Otherwise the step ends at the
  // state's timeout.
  task automatic exchange_ordered_sets(input logic [7:0] os_id, input logic [7:0] function_bits,
                                       input realtime training_deadline, input real timeout_ns,
                                       output bit ok);
    /*verilator no_inline_task*/
    int mark;
    bit held;
    realtime deadline;
    if (os_id == OS_TS1) withheld(WITHHOLD_TS1, training_deadline, held);
    else withheld(WITHHOLD_TS2, training_deadline, held);
    step_withheld = held;
    if (held) begin
      ok = 1'b0;
      return;
    end
    deadline = step_deadline(training_deadline, timeout_ns);
    u_line.set_ordered_sets(os_id, function_bits);
    while (!os_run_reached(
        os_id, 1
    ) && $realtime < deadline && !polling_restart)
      @(posedge line_clk);
    mark = u_line.os_sent;
    while (!os_run_reached(
        os_id, TS_RECEIVED_MIN
    ) && $realtime < deadline && !polling_restart)
      @(posedge line_clk);
    while (u_line.os_sent < mark + TS_SENT_AFTER && $realtime < deadline && !polling_restart)
      @(posedge line_clk);
    ok = $realtime < deadline && !polling_restart;
  endtask

  task automatic enter_idle(input u0_entry_e entry, input realtime training_deadline,
                            input real timeout_ns, output bit ok);
    /*verilator no_inline_task*/
    bit held;
    realtime deadline;
    withheld(WITHHOLD_IDLE, training_deadline, held);
    step_withheld = held;
    if (held) begin
      ok = 1'b0;
      return;
    end
    deadline = step_deadline(training_deadline, timeout_ns);
    prepare_u0(entry);
    u_line.set_receive_lanes(negotiated_lanes);
    u_line.start_data_stream();
    while (u_line.rx_idle_run < IDLE_RECEIVED_MIN && $realtime < deadline && !polling_restart)
      @(posedge line_clk);
    for (int i = 0; i < idle_sent_blocks * BLOCK_WORDS; i++) @(posedge line_clk);
    ok = $realtime < deadline && !polling_restart;
    if (ok) begin
      u0_os_mark = u_line.rx_ts1_total;
      advertise(entry);
    end
  endtask

  function automatic logic [LANES-1:0] lane_mask(input int lanes);
    logic [LANES-1:0] mask;
    for (int lane = 0; lane < LANES; lane++) mask[lane] = lane < lanes;
    return mask;
  endfunction

  // Two lanes when this port offers them, its lane 1 has received 8 sets marked as lane 1, and the
  // partner's TS2 on lane 0 says the same of the partner's lane 1. The credit limit follows.
  task automatic choose_lanes();
    /*verilator no_inline_task*/
    negotiated_lanes = (!u_line.gen1 && host_lanes >= 2 && LANES >= 2 &&
                        u_line.rx_lane_marked[LANES-1] >= TS_RECEIVED_MIN &&
                        u_line.rx_lane_config[0][1]) ? 2 : 1;
    credit_limit = u_line.gen1 ? CREDITS_GEN1 : (negotiated_lanes == 2) ? CREDITS_X2 : CREDITS_X1;
    for (int t = 0; t < 2; t++)
      if (advertised_credits[t] > credit_limit) advertised_credits[t] = credit_limit;
    u_line.active_lanes   = negotiated_lanes;
    u_line.tx_lane_enable = lane_mask(negotiated_lanes);
    $display("%m: %0d lane%s at %0t", negotiated_lanes, negotiated_lanes == 2 ? "s" : "",
             $realtime);
  endtask

  bit training_running = 1'b0;
  bit training_ok = 1'b0;

  // The port runs one training or Recovery at a time, because two at once would share the line and
  // the one left behind would time out and take the link out of U0. A training asked for during a
  // Recovery starts once the Recovery ends. One asked for while a training is under way, or while the
  // retrain that the device's LFPS started is due, waits for that training and takes its result.
  task automatic train_link(output bit ok);
    /*verilator no_inline_task*/
    while (recovery_running) @(posedge line_clk);
    if (!training_running && !polling_restart) run_training(ok);
    while (training_running || polling_restart) @(posedge line_clk);
    ok = training_ok;
  endtask

  // A Polling substate that times out sends the host to Rx.Detect, and training starts again from
  // Polling.LFPS until the training deadline.
  task automatic run_training(output bit ok);
    /*verilator no_inline_task*/
    realtime deadline;
    ok = 1'b0;
    training_running = 1'b1;
    training_rounds++;
    deadline = $realtime + train_timeout_ns;
    state_timed_out = 1'b0;
    train_polling(deadline, ok);
    while (!ok && state_timed_out && $realtime < deadline) begin
      u_line.go_idle();
      #(RX_DETECT_NS);
      state_timed_out = 1'b0;
      train_polling(deadline, ok);
    end
    training_ok = ok;
    training_running = 1'b0;
  endtask

  task automatic train_polling(input realtime deadline, output bit ok);
    /*verilator no_inline_task*/
    int mark;
    ok = 1'b0;
    link_state = LINK_POLLING;
    u_line.go_idle();
    u_line.set_receive_lanes(1);
    u_line.tx_lane_enable = lane_mask(host_lanes);
    u_line.active_lanes   = 1;
    u_line.clear_lane_counts();
    u_line.forget_ordered_sets();
    polling_restart = 1'b0;

    // Polling.LFPS with SCD1 and SCD2, or plain for Gen 1
    select_gen1(1'b0);
    clear_lfps_decode();
    bursts_sent = 0;
    lfps_mode   = offer_gen2 ? LFPS_SCD1 : LFPS_POLLING;
    while (!(offer_gen2 && (scd1_seen || scd2_seen) && bursts_sent >= POLLING_BURSTS_MIN &&
             bursts_received > 0) && !gen1_polling_done() && $realtime < deadline)
      lfps_step();
    if (gen1_polling_done() && $realtime < deadline) begin
      lfps_mode = LFPS_NONE;
      while (lfps_busy) @(posedge line_clk);
      select_gen1(1'b1);
      gen1_trainings++;
      $display("%m: Gen 1 chosen at %0t (%0d bursts sent, %0d received, SCD %0b)", $realtime,
               bursts_sent, bursts_received, scd1_seen || scd2_seen);
      train_rest(deadline, ok);
      return;
    end
    mark = bursts_sent;
    while (bursts_sent < mark + SCD_BURSTS_AFTER && $realtime < deadline) lfps_step();
    lfps_mode = LFPS_SCD2;
    while (!scd2_seen && $realtime < deadline) lfps_step();
    mark = bursts_sent;
    while (bursts_sent < mark + SCD_BURSTS_AFTER && $realtime < deadline) lfps_step();

    // Polling.PortMatch, with the PHY capability LBPM
    lbpm_words_sent = 0;
    lfps_mode = LFPS_LBPM;
    while (!(lbpm_capability_seen && lbpm_words_sent >= LBPM_WORDS_SENT) && $realtime < deadline)
      lfps_step();
    lfps_mode = LFPS_NONE;
    while (lfps_busy) @(posedge line_clk);
    if ($realtime >= deadline) begin
      $display("%m: training stopped in Polling.LFPS at %0t", $realtime);
      return;
    end
    if (!device_lbpm[LBPM_GEN2_BIT]) begin
      $display("%m: the device did not offer Gen 2 in its LBPM (%b)", device_lbpm);
      return;
    end
    train_rest(deadline, ok);
  endtask

  // Polling.RxEQ, Polling.Active, Polling.Configuration, Polling.Idle
  task automatic train_rest(input realtime deadline, output bit ok);
    /*verilator no_inline_task*/
    $display("%m: Polling.RxEQ at %0t, %0d TSEQ, the device's last LFPS ended at %0t", $realtime,
             tseq_count, u_line.lfps_last_end);
    u_line.set_ordered_sets(OS_TSEQ, 8'h00);
    while (u_line.os_sent < tseq_count && $realtime < deadline) @(posedge line_clk);
    exchange_ordered_sets(OS_TS1, 8'h00, deadline, polling_active_timeout_ns, ok);
    if (!ok) note_timeout("Polling.Active", deadline);
    if (ok)
      exchange_ordered_sets(OS_TS2, polling_ts2_function, deadline,
                            polling_configuration_timeout_ns, ok);
    if (!ok) note_timeout("Polling.Configuration", deadline);
    if (ok) choose_lanes();
    if (ok && polling_ts2_function[TS_LOOPBACK_BIT]) begin
      u_line.start_data_stream();
      link_state = LINK_LOOPBACK;
      $display("%m: loopback master at %0t", $realtime);
      return;
    end
    if (ok) begin
      enter_idle(ENTRY_POLLING, deadline, polling_idle_timeout_ns, ok);
      if (!ok) note_timeout("Polling.Idle", deadline);
    end
    if (ok) $display("%m: U0 at %0t", $realtime);
    if (!ok) begin
      $display("%m: training stopped after Polling.RxEQ at %0t (last ordered set %h)", $realtime,
               u_line.rx_os_id);
      link_state = LINK_POLLING;
    end
  endtask

  // Hot Reset.Active (USB 3.2 section 7.5.12): once the device sends TS2 with the Reset bit, the host
  // sends TS2 with the bit clear until it has two such TS2 from the device in a row and has sent 16
  // after the first. A device that goes on to its SDS or idle first ends the step as well.
  task automatic end_hot_reset(input int reset_mark, input realtime deadline, output bit ok);
    /*verilator no_inline_task*/
    int data_mark;
    int sds_mark;
    int sent_mark;
    bit idle_seen;
    bit held;
    withheld(WITHHOLD_HOT_RESET_END, deadline, held);
    if (held) begin
      ok = 1'b0;
      return;
    end
    while (u_line.rx_ts2_reset_total == reset_mark && $realtime < deadline && !polling_restart)
      @(posedge line_clk);
    u_line.tx_os_function = 8'h00;
    data_mark = u_line.rx_data_blocks;
    sds_mark = u_line.rx_lane_sds[0];
    idle_seen = 1'b0;
    while (u_line.rx_ts2_clear_run < 1 && !idle_seen && $realtime < deadline && !polling_restart) begin
      @(posedge line_clk);
      idle_seen = u_line.rx_data_blocks != data_mark || u_line.rx_lane_sds[0] != sds_mark;
    end
    sent_mark = u_line.os_sent;
    while (!(u_line.rx_ts2_clear_run >= 2 && u_line.os_sent >= sent_mark + TS_SENT_AFTER) &&
           !idle_seen && $realtime < deadline && !polling_restart) begin
      @(posedge line_clk);
      idle_seen = u_line.rx_data_blocks != data_mark || u_line.rx_lane_sds[0] != sds_mark;
    end
    ok = $realtime < deadline && !polling_restart;
    if (ok) hot_resets++;
    $display("%m: Hot Reset.Active %s at %0t (%0d device TS2 with Reset clear in a row, idle %0b)",
             ok ? "ended" : "did not end", $realtime, u_line.rx_ts2_clear_run, idle_seen);
  endtask

  task automatic run_recovery(output bit ok);
    /*verilator no_inline_task*/
    realtime   deadline;
    u0_entry_e entry;
    int        reset_mark;
    recoveries++;
    deadline = $realtime + train_timeout_ns;
    while (u_line.tx_ring_used() != 0) @(posedge line_clk);
    entry = hot_reset_requested ? ENTRY_HOT_RESET : ENTRY_RECOVERY;
    u_line.narrow_at_ordered_set(1);
    u_line.clear_lane_counts();
    state_timed_out = 1'b0;
    exchange_ordered_sets(OS_TS1, 8'h00, deadline, recovery_active_timeout_ns, ok);
    if (!ok) note_timeout("Recovery.Active", deadline);
    reset_mark = u_line.rx_ts2_reset_total;
    if (ok)
      exchange_ordered_sets(OS_TS2, {7'd0, hot_reset_requested}, deadline,
                            recovery_configuration_timeout_ns, ok);
    if (!ok) note_timeout("Recovery.Configuration", deadline);
    if (ok && hot_reset_requested) end_hot_reset(reset_mark, deadline, ok);
    hot_reset_requested = 1'b0;
    if (ok) begin
      enter_idle(entry, deadline, recovery_idle_timeout_ns, ok);
      if (!ok) note_timeout("Recovery.Idle", deadline);
    end
    if (!ok) begin
      $display("%m: Recovery did not complete at %0t", $realtime);
      link_state = LINK_RECOVERY;
    end

    // a Recovery timeout leads to SS.Inactive, where the host is silent
    if (!ok && state_timed_out) u_line.go_idle();
  endtask

  // recovery on a local request or on TS1 from the device
  bit recovery_ok;

  always @(posedge rx_clk) begin
    if (link_state == LINK_U0 && adv_sent && u_line.rx_ts1_total != u0_os_mark) begin
      $display("%m: device entered Recovery at %0t", $realtime);
      device_recoveries++;
      device_recovery_at = $realtime;
      request_recovery();
    end
  end

  initial begin
    forever begin
      wait (link_state == LINK_RECOVERY && !training_running);
      recovery_running = 1'b1;
      run_recovery(recovery_ok);
      recovery_running = 1'b0;
      if (!recovery_ok) wait (link_state != LINK_RECOVERY);
    end
  end

  // a lane that falls silent in U0 takes the host to Recovery
  always @(u_line.lane_losses) begin
    if (link_state == LINK_U0) begin
      $display("%m: lane %0d silent in U0 at %0t", LANES - 1, $realtime);
      request_recovery();
    end
  end

  // a device that gives up on Recovery goes back to Polling, and so does the host
  always @(posedge rx_lfps[0]) begin
    if (link_state == LINK_U0 || link_state == LINK_RECOVERY) begin
      $display("%m: LFPS from the device in state %0d at %0t, back to Polling", link_state,
               $realtime);
      polling_restart = 1'b1;
    end
  end

  bit retrain_ok;

  initial begin
    forever begin
      wait (polling_restart);
      wait (!recovery_running && !training_running);
      if (!polling_restart) continue;
      retrains++;
      run_training(retrain_ok);
    end
  end

  // host exit: LFPS until the device answers with its own, then Recovery
  task automatic exit_low_power(output bit ok);
    /*verilator no_inline_task*/
    realtime started;
    realtime deadline;
    int index;
    ok = 1'b0;
    if (!in_low_power()) return;
    index = ux_target - 1;
    host_exit_active = 1'b1;
    started = $realtime;
    start_exit_timing(started);
    deadline = started + no_lfps_response_ns[index];
    u_line.tx_lfps = u_line.tx_lane_enable;
    while (!rx_lfps[0] && $realtime < deadline) @(posedge line_clk);
    lfps_response_time = $realtime - started;
    while ($realtime < started + exit_burst_min_ns[index]) @(posedge line_clk);
    u_line.tx_lfps = '0;
    if (!rx_lfps[0] && lfps_response_time >= no_lfps_response_ns[index]) begin
      flag($sformatf(
           "no LFPS answer to the U%0d exit within %0.0f ns", ux_target, no_lfps_response_ns[index]
           ));
      host_exit_active = 1'b0;
      return;
    end
    while (rx_lfps[0] && $realtime < deadline) @(posedge line_clk);
    host_exit_active = 1'b0;
    exits_by_host++;
    link_state = LINK_RECOVERY;
    wait_link_up(ok);
  endtask

  task automatic wait_link_up(output bit ok);
    /*verilator no_inline_task*/
    realtime deadline;
    deadline = $realtime + train_timeout_ns;
    while (!link_up() && $realtime < deadline) @(posedge line_clk);
    ok = link_up();
  endtask

  // exit time, from the first LFPS of either side to U0 with both advertisements sent
  bit exit_timing = 1'b0;

  task automatic start_exit_timing(input realtime started);
    /*verilator no_inline_task*/
    exit_started_at = started;
    exit_done_at = 0;
    exit_timing = 1'b1;
  endtask

  always @(posedge line_clk) begin
    if (exit_timing && link_up()) begin
      exit_done_at = $realtime;
      exit_timing  = 1'b0;
    end
  end

  // the U2 inactivity timer of the host's port, which takes U1 to U2 with no handshake once the
  // timeout sent in the U2 Inactivity Timeout LMP has passed (USB 3.2 specification, sections
  // 7.2.4.2 and 8.4.3); 0 leaves the timer off
  real u2_inactivity_ns = 0.0;
  int u1_to_u2 = 0;
  realtime u1_to_u2_at = 0;

  function automatic bit u1_resident();
    u1_resident = link_state == LINK_U1 && !host_exit_active && !device_exit_pending;
  endfunction

  initial begin
    forever begin
      wait (link_state == LINK_U1);
      while (u1_resident() &&
             (u2_inactivity_ns == 0.0 || $realtime < ux_entered_at + u2_inactivity_ns))
      @(posedge line_clk);
      if (u1_resident()) begin
        link_state = LINK_U2;
        ux_target  = 2;
        u1_to_u2++;
        u1_to_u2_at = $realtime;
        $display("%m: U1 to U2 on the inactivity timer at %0t", $realtime);
      end
      wait (link_state != LINK_U1);
    end
  end

  // One training step, chosen by the test, is withheld. The host goes on sending what it sent before
  // (TSEQ, TS1, TS2, TS2 with Hot Reset set, idle data or electrical idle) until the test clears
  // withhold or the deadline passes, and the step then fails. It is taken once.
  withhold_e withhold = WITHHOLD_NONE;
  int withheld_steps = 0;
  realtime withheld_at = 0;

  task automatic withheld(input withhold_e step, input realtime deadline, output bit held);
    /*verilator no_inline_task*/
    held = withhold == step;
    if (!held) return;
    withheld_steps++;
    withheld_at = $realtime;
    $display("%m: %s withheld at %0t", step.name(), $realtime);
    while (withhold == step && $realtime < deadline) @(posedge line_clk);
    withhold = WITHHOLD_NONE;
    $display("%m: %s released at %0t", step.name(), $realtime);
  endtask

  // Recovery with the Loopback bit in the host's TS2, after which the host is the loopback master
  // and sends idle data blocks. The state is left before the first TS1 so that neither the
  // device's TS1 nor the Recovery loop restarts a Recovery of the host's own.
  task automatic recovery_loopback(output bit ok);
    /*verilator no_inline_task*/
    realtime deadline;
    ok = 1'b0;
    if (!link_up()) return;
    link_state = LINK_LOOPBACK;
    recoveries++;
    deadline = $realtime + train_timeout_ns;
    while (u_line.tx_ring_used() != 0) @(posedge line_clk);
    u_line.narrow_at_ordered_set(1);
    u_line.clear_lane_counts();
    exchange_ordered_sets(OS_TS1, 8'h00, deadline, train_timeout_ns, ok);
    if (ok) exchange_ordered_sets(OS_TS2, 8'h1 << TS_LOOPBACK_BIT, deadline, train_timeout_ns, ok);
    if (!ok) begin
      $display("%m: Recovery to Loopback did not complete at %0t", $realtime);
      return;
    end
    u_line.set_receive_lanes(negotiated_lanes);
    u_line.start_data_stream();
    $display("%m: loopback master from Recovery at %0t", $realtime);
  endtask

endmodule
