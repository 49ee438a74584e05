// link loss and failed training

localparam real WARM_RESET_LENGTH_NS = 100.0e6;
localparam real CABLE_OUT_NS = 60.0e6;
localparam int unsigned LOSS_LENGTH = 8 * KiB;
localparam logic [11:0] HS_STATUS_ADDRESS = 12'h05C;

// The always-on wake detector (two aon_clk samples), the power-up and the 100 us U3 exit burst are not
// shortened by the timer shift, so a Warm Reset in U3 lasts this much longer than the scaled tReset.
localparam real U3_WAKE_ALLOWANCE_NS = 300.0e3;

task automatic use_timer_shift(input int unsigned shift);
  /*verilator no_inline_task*/
  timer_shift = shift;
  u_host.u_link.set_timer_shift(int'(shift));
endtask

// A Warm Reset from the host while the link rests in the state. Software must see a reset event of
// kind Warm Reset, a link change to Rx.Detect and then to U0, every endpoint stopped and DEV_ADDR
// back at 0, and the host must train the link again from Polling.
task automatic warm_reset_in_state(input int unsigned target);
  /*verilator no_inline_task*/
  bit entered;
  bit ok;
  int unsigned events_before;
  int unsigned resets_before;
  int retrains_before;
  real burst_ns;
  wait_core(2000);
  u_sw.write_reg(REG_DEV_ADDR, 32'(target + 4));
  u_host.dev_addr = 7'(target + 4);
  u_sw.request_service();
  events_before = u_sw.events_seen;
  resets_before = u_sw.reset_events;
  enter_low_power_state(target, entered);
  check(entered, $sformatf("U%0d not entered before the Warm Reset", target));
  if (!entered) begin
    return;
  end
  if (target == 3) begin
    check(pwr_retain === 1'b1 && pwr_req === 1'b0,
          "switchable domain not in retention before the Warm Reset");
  end

  burst_ns = WARM_RESET_LENGTH_NS / (1 << timer_shift);
  if (target == 3) burst_ns += U3_WAKE_ALLOWANCE_NS;
  $display("%s: Warm Reset of %0.0f ns in U%0d at %0t", test_name, burst_ns, target, $realtime);
  u_host.warm_reset(burst_ns);
  retrains_before = u_host.u_link.retrains;
  u_host.dev_addr = 7'd0;
  u_hdr_scoreboard.resync();
  u_host.train(ok);
  check(ok, $sformatf("host did not reach U0 after the Warm Reset in U%0d", target));
  if (!ok) begin
    return;
  end
  u_sw.interrupt_enable = 1'b1;
  wait_link_state(LINK_U0, ok);
  check(ok, $sformatf("STATUS.LINK_STATE never read U0 after the Warm Reset in U%0d", target));
  if (ok) expect_gen2_lanes();
  check(u_host.u_link.retrains == retrains_before, $sformatf(
        "the device restarted Polling %0d times after the Warm Reset in U%0d",
        u_host.u_link.retrains - retrains_before,
        target
        ));

  // what software sees
  expect_reset_event(RESET_KIND_WARM, resets_before);
  wait_core(2000);
  u_sw.request_service();
  check(link_changes_to(events_before, LINK_RX_DETECT) != 0, $sformatf(
        "no link change to Rx.Detect after the Warm Reset in U%0d", target));
  check(last_link_change(events_before) == LINK_U0, $sformatf(
        "last link change %0d after the Warm Reset in U%0d", last_link_change(events_before), target
        ));
  u_sw.expect_reg(REG_DEV_ADDR, 32'h7f, 32'h0);
  check(pwr_req === 1'b1 && pwr_ack === 1'b1 && pwr_retain === 1'b0,
        "switchable domain not powered after the Warm Reset");
  expect_endpoints_stopped();
  transfer_after_link_loss(BULK_EP, LOSS_LENGTH, target);
endtask

task automatic test_warm_reset_low_power();
  /*verilator no_inline_task*/
  bit ok;
  test_control = 32'h0;
  use_timer_shift(MAX_TIMER_SHIFT);
  watchdog_cycles = 8_000_000;
  bring_up(ok);
  if (!ok) begin
    return;
  end
  setup_bulk(BULK_EP);
  for (int unsigned target = 1; target <= 3; target++) begin
    warm_reset_in_state(target);
  end
endtask

// cable pulled in U0

localparam int unsigned CABLE_IN_EP = 1;
localparam int unsigned CABLE_OUT_EP = 2;
localparam int unsigned CABLE_LENGTH = 64 * KiB;
localparam int unsigned CABLE_OUT_HOST = 256 * KiB;
localparam int unsigned PAYLOAD_AXI_ID = 0;
localparam int unsigned DATA_AXI_IDS = 3;

int unsigned cable_reads;
int unsigned cable_writes;
bit cable_pulled;

// The host removes its terminations once both transfers have moved data and payload reads and
// writes are both outstanding, and attaches again after the disconnect time.
task automatic pull_cable_when_busy();
  /*verilator no_inline_task*/
  int unsigned waited;
  cable_pulled = 1'b0;
  waited = 0;
  while (!(u_host.payload_bytes >= 8 * BULK_PACKET && u_mem.reads_outstanding_id[PAYLOAD_AXI_ID] != 0 &&
           u_mem.writes_outstanding_id[PAYLOAD_AXI_ID] != 0) && waited < TRANSFER_TIMEOUT_CYCLES) begin
    wait_core(1);
    waited++;
  end
  cable_reads  = u_mem.reads_outstanding_id[PAYLOAD_AXI_ID];
  cable_writes = u_mem.writes_outstanding_id[PAYLOAD_AXI_ID];
  $display("%s: cable pulled at %0t after %0d payload bytes, %0d reads and %0d writes outstanding",
           test_name, $realtime, u_host.payload_bytes, cable_reads, cable_writes);
  check(cable_reads != 0 && cable_writes != 0,
        "payload reads and writes were not both outstanding at the cable pull");
  u_host.disconnect(CABLE_OUT_NS / (1 << timer_shift));
  cable_pulled = 1'b1;
endtask

function automatic int unsigned data_transactions_outstanding();
  int unsigned count;
  count = 0;
  for (int id = 0; id < DATA_AXI_IDS; id++) begin
    count += u_mem.reads_outstanding_id[id] + u_mem.writes_outstanding_id[id];
  end
  return count;
endfunction

function automatic int unsigned last_data_cycle(input bit request);
  int unsigned latest;
  latest = 0;
  for (int id = 0; id < DATA_AXI_IDS; id++) begin
    if (request && u_mem.last_request_cycle_id[id] > latest) begin
      latest = u_mem.last_request_cycle_id[id];
    end
    if (!request && u_mem.last_response_cycle_id[id] > latest) begin
      latest = u_mem.last_response_cycle_id[id];
    end
  end
  return latest;
endfunction

// Bytes written into the aborted OUT buffer form a prefix, each written once with the host's data.
task automatic cable_out_prefix(output int unsigned prefix, output bit good);
  /*verilator no_inline_task*/
  int unsigned count;
  good   = 1'b1;
  prefix = 0;
  for (int unsigned offset = 0; offset < CABLE_LENGTH; offset++) begin
    count = u_mem.write_count(OUT_AREA + offset);
    if (count > 1 || count == 1 && (prefix != offset || u_mem.read_byte(
            OUT_AREA + offset
        ) != payload_byte(
            seed, out_index(CABLE_OUT_EP), 0, offset
        ))) begin
      good = 1'b0;
    end
    if (count == 1 && prefix == offset) prefix++;
  end
endtask

// Bytes the host took before the pull are the start of the IN buffer, and nothing follows them. The
// host's buffer is filled with the complement of the data first.
task automatic cable_in_prefix(output int unsigned prefix, output bit good);
  /*verilator no_inline_task*/
  logic [7:0] expected;
  good   = 1'b1;
  prefix = 0;
  for (int unsigned offset = 0; offset < CABLE_LENGTH; offset++) begin
    expected = payload_byte(seed, in_index(CABLE_IN_EP), 0, offset);
    if (u_host.host_mem[offset] === expected && prefix == offset) prefix++;
    else if (u_host.host_mem[offset] !== ~expected) good = 1'b0;
  end
endtask

task automatic test_cable_pull_u0();
  /*verilator no_inline_task*/
  bit ok;
  bit good;
  int in_status;
  int out_status;
  int unsigned events_before;
  int unsigned resets_before;
  int unsigned in_events_before;
  int unsigned out_events_before;
  int unsigned apb_errors_before;
  int unsigned event_issue;
  int unsigned in_prefix;
  int unsigned out_prefix;
  int unsigned out_prefix_after;
  test_control = 32'h0;
  use_timer_shift(MAX_TIMER_SHIFT);
  watchdog_cycles = 6_000_000;
  bring_up(ok);
  if (!ok) begin
    return;
  end
  setup_bulk(CABLE_IN_EP);
  setup_bulk(CABLE_OUT_EP);
  u_sw.write_reg(REG_DEV_ADDR, 32'h0000_0009);
  u_host.dev_addr = 7'd9;
  u_mem.set_latency(AXI_LATENCY_1US, AXI_LATENCY_1US);
  u_mem.set_backpressure(80, 80);
  u_host.response_timeout_ns = RESET_HOST_TIMEOUT_NS;
  u_sw.request_service();
  events_before = u_sw.events_seen;
  resets_before = u_sw.reset_events;
  in_events_before = u_sw.transfer_events[in_index(CABLE_IN_EP)];
  out_events_before = u_sw.transfer_events[out_index(CABLE_OUT_EP)];
  apb_errors_before = u_sw.error_count;

  // one descriptor each way, so none may complete
  for (int unsigned offset = 0; offset < CABLE_LENGTH; offset++) begin
    u_host.host_mem[offset] = ~payload_byte(seed, in_index(CABLE_IN_EP), 0, offset);
  end
  fill_host(out_index(CABLE_OUT_EP), CABLE_OUT_HOST, CABLE_LENGTH);
  u_sw.fill_payload(in_index(CABLE_IN_EP), IN_AREA, 0, CABLE_LENGTH);
  u_sw.post_transfer(in_index(CABLE_IN_EP), IN_AREA, CABLE_LENGTH, CABLE_LENGTH);
  u_sw.post_transfer(out_index(CABLE_OUT_EP), OUT_AREA, CABLE_LENGTH, CABLE_LENGTH);
  fork
    u_host.bulk_in(CABLE_IN_EP, CABLE_LENGTH, 0, BULK_BURST, in_status);
    u_host.bulk_out(CABLE_OUT_EP, CABLE_LENGTH, CABLE_OUT_HOST, BULK_BURST, out_status);
    pull_cable_when_busy();
  join
  check(cable_pulled, "the cable was not pulled");
  check(in_status != HOST_OK && out_status != HOST_OK,
        "a transfer ended normally across the cable pull");

  // new attach, at the Default address
  u_host.dev_addr = 7'd0;
  u_hdr_scoreboard.resync();
  u_host.drop_queued_headers();
  u_host.train(ok);
  check(ok, "host did not reach U0 after the new attach");
  if (!ok) begin
    return;
  end
  wait_link_state(LINK_U0, ok);
  check(ok, "STATUS.LINK_STATE never read U0 after the new attach");

  // what software sees
  expect_reset_event(RESET_KIND_DISCONNECT, resets_before);
  event_issue = u_mem.issue_cycle(u_sw.reset_event_addr);
  check(data_transactions_outstanding() == 0, $sformatf(
        "%0d data transactions outstanding after the reset event", data_transactions_outstanding()
        ));
  check(last_data_cycle(1'b0) < event_issue, $sformatf(
        "reset event issued at cycle %0d before the data response at %0d",
        event_issue,
        last_data_cycle(
            1'b0
        )
        ));
  u_sw.expect_reg(REG_DEV_ADDR, 32'h7f, 32'h0);
  expect_endpoints_stopped();
  wait_core(2000);
  u_sw.request_service();
  check(link_changes_to(events_before, LINK_RX_DETECT) != 0,
        "no link change to Rx.Detect after the cable pull");
  check(last_link_change(events_before) == LINK_U0, $sformatf(
        "last link change %0d after the new attach", last_link_change(events_before)));
  check(u_sw.transfer_events[in_index(CABLE_IN_EP)] == in_events_before,
        "transfer event for the IN descriptor in progress at the cable pull");
  check(u_sw.transfer_events[out_index(CABLE_OUT_EP)] == out_events_before,
        "transfer event for the OUT descriptor in progress at the cable pull");
  check(last_data_cycle(1'b1) < event_issue, $sformatf(
        "data request at cycle %0d after the reset event at %0d", last_data_cycle(1'b1), event_issue
        ));
  check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0, $sformatf(
        "%0d reads and %0d writes outstanding after the new attach",
        u_mem.reads_outstanding,
        u_mem.writes_outstanding
        ));
  check(u_sw.error_count == apb_errors_before, "register accesses failed across the cable pull");
  cable_out_prefix(out_prefix, good);
  check(good, "aborted OUT buffer written twice, with wrong data or out of order");
  cable_in_prefix(in_prefix, good);
  check(good, "IN bytes at the host are not a prefix of the buffer");
  $display("%s: %0d OUT bytes reached memory and %0d IN bytes reached the host before the pull",
           test_name, out_prefix, in_prefix);

  transfer_after_link_loss(CABLE_IN_EP, LOSS_LENGTH, 3);
  cable_out_prefix(out_prefix_after, good);
  check(good && out_prefix_after == out_prefix, "aborted OUT buffer written after the new attach");
endtask

// three failed trainings

localparam int unsigned TRAINING_FAILURE_LIMIT = 3;

// At the largest shift Polling.Idle times out in under 4 us, and the host can finish its own training
// before the device gives up, so these trainings run at a smaller shift.
localparam int unsigned FAILED_TRAINING_SHIFT = 6;

localparam real POLLING_ACTIVE_TIMEOUT_NS = 12.0e6;
localparam real USB2_ATTACH_WAIT_NS = 1.0e6;

// SS.Disabled as software reads it right after the USB 2.0 attach. The engine's suspend time (3 ms) is
// scaled too, after which the domain powers down and the registers answer PSLVERR.
logic [31:0] disabled_status;
logic [31:0] disabled_hs_status;
bit disabled_attached;

task automatic read_attach_and_stop();
  /*verilator no_inline_task*/
  realtime deadline;
  deadline = $realtime + USB2_ATTACH_WAIT_NS;
  while (usb2_device_pullup !== 1'b1 && $realtime < deadline) wait_core(4);
  disabled_attached = usb2_device_pullup === 1'b1;
  u_sw.read_reg(REG_STATUS, disabled_status);
  u_sw.read_reg(HS_STATUS_ADDRESS, disabled_hs_status);
  u_sw.write_reg(REG_CTRL, control_word());
endtask

// The device fails Polling.Active and returns to Rx.Detect (P3). The line is then broken until the
// host's attempt times out, so the host's TS1 cannot pass for a Warm Reset in the device's next
// Polling.LFPS. After the last failure software reads the state and clears CTRL.RUN at once.
task automatic fail_one_training(input bit last, output bit device_failed);
  /*verilator no_inline_task*/
  bit ok;
  realtime deadline;
  device_failed = 1'b0;
  deadline = $realtime + u_host.u_link.train_timeout_ns;
  fork
    begin
      u_host.train(ok);
      check(!ok, "training succeeded with every symbol to the device corrupted");
    end
    begin
      while (pipe_power_down[0] != lud_host_pkg::POWER_P0 && $realtime < deadline) wait_core(8);
      while (pipe_power_down[0] == lud_host_pkg::POWER_P0 && $realtime < deadline) wait_core(8);
      device_failed = pipe_power_down[0] == lud_host_pkg::POWER_P3;
      g_phy[0].u_phy.line_broken = device_failed;
      g_phy[LANES-1].u_phy.line_broken = device_failed;
      if (last && device_failed) read_attach_and_stop();
    end
  join
  g_phy[0].u_phy.line_broken = 1'b0;
  g_phy[LANES-1].u_phy.line_broken = 1'b0;
endtask

task automatic test_failed_training_short();
  /*verilator no_inline_task*/
  bit ok;
  bit failed;
  int unsigned resets_before;
  int unsigned events_before;
  logic [31:0] status;
  test_control = 32'h0;
  use_timer_shift(FAILED_TRAINING_SHIFT);
  u_usb2.set_timer_shift(int'(FAILED_TRAINING_SHIFT));
  watchdog_cycles = 8_000_000;
  g_phy[0].u_phy.rx_symbol_error_ppm = 1_000_000;
  g_phy[LANES-1].u_phy.rx_symbol_error_ppm = 1_000_000;
  // an attempt outlasts Polling.LFPS and the device's Polling.Active timeout
  u_host.u_link.train_timeout_ns = POLLING_ACTIVE_TIMEOUT_NS / (1 << timer_shift) + 450.0e3;
  disabled_attached = 1'b0;
  disabled_status = 32'h0;
  disabled_hs_status = 32'h0;
  power_on();
  u_sw.start(EVENT_RING, EVENT_ENTRIES, control_word());

  for (int unsigned attempt = 1; attempt <= TRAINING_FAILURE_LIMIT; attempt++) begin
    fail_one_training(attempt == TRAINING_FAILURE_LIMIT, failed);
    check(failed, $sformatf("training %0d did not end with the device in Rx.Detect", attempt));
    if (!failed) begin
      return;
    end
    if (attempt < TRAINING_FAILURE_LIMIT) begin
      u_sw.read_reg(REG_STATUS, status);
      $display("%s: training %0d failed, LINK_STATE %0d at %0t", test_name, attempt, status[4:0],
               $realtime);
      check(status[4:0] != LINK_DISABLED, $sformatf(
            "SS.Disabled after %0d failed trainings", attempt));
    end
  end

  // SS.Disabled and the USB 2.0 attach, read before CTRL.RUN was cleared
  $display("%s: after %0d failed trainings LINK_STATE %0d, HS_STATUS %h, pull-up %0d", test_name,
           TRAINING_FAILURE_LIMIT, disabled_status[4:0], disabled_hs_status, disabled_attached);
  check(disabled_status[4:0] == LINK_DISABLED, $sformatf(
        "LINK_STATE %0d after %0d failed trainings", disabled_status[4:0], TRAINING_FAILURE_LIMIT));
  check(disabled_attached && disabled_hs_status[0], $sformatf(
        "no USB 2.0 attach in SS.Disabled, HS_STATUS %h", disabled_hs_status));
  check(usb2_device_pullup === 1'b0, "pull-up still on with CTRL.RUN clear");
  u_sw.request_service();
  check(link_changes_to(0, LINK_DISABLED) != 0, "no link change to SS.Disabled");
  check(last_link_change(0) == LINK_DISABLED, $sformatf(
        "last link change %0d in SS.Disabled", last_link_change(0)));
  check(link_changes_to(0, LINK_U0) == 0, "link change to U0 with every training failed");
  check(u_sw.reset_events == 0, "reset event for trainings that never reached U0");

  // with RUN set again the link trains at SuperSpeed
  g_phy[0].u_phy.rx_symbol_error_ppm = 0;
  g_phy[LANES-1].u_phy.rx_symbol_error_ppm = 0;
  u_host.u_link.train_timeout_ns = 2.0e6;
  resets_before = u_sw.reset_events;
  events_before = u_sw.events_seen;
  u_sw.start(EVENT_RING + 64 * KiB, EVENT_ENTRIES, control_word());
  u_host.train(ok);
  check(ok, "host did not reach U0 after CTRL.RUN was set again");
  if (!ok) begin
    return;
  end
  wait_link_state(LINK_U0, ok);
  check(ok, "STATUS.LINK_STATE never read U0 after the restart");
  expect_reset_event(RESET_KIND_DISCONNECT, resets_before);
  wait_core(2000);
  u_sw.request_service();
  check(last_link_change(events_before) == LINK_U0, $sformatf(
        "last link change %0d after the restart", last_link_change(events_before)));
  setup_bulk(BULK_EP);
  short_traffic(BULK_EP);
  settle();
endtask

// lane 1 lost in U0 on the x2 build, with what software sees afterwards: no USB reset, the link
// back in U0 on one lane
task automatic test_x2_lane_loss_short();
  /*verilator no_inline_task*/
  check(LANES == 2, "needs the x2 build");
  test_x2_lane_loss_u0();
  u_sw.request_service();
  check(u_sw.reset_events == 0, "reset event for a lane lost in U0");
  check(link_changes_to(0, LINK_U0) >= 2, $sformatf(
        "%0d link changes to U0 for the training and the return on one lane",
        link_changes_to(
            0, LINK_U0
        )
        ));
  check(last_link_change(0) == LINK_U0, $sformatf(
        "last link change %0d after the lane loss", last_link_change(0)));
  settle();
endtask

task automatic run_link_loss_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  if (name == "test_warm_reset_low_power") test_warm_reset_low_power();
  else if (name == "test_cable_pull_u0") test_cable_pull_u0();
  else if (name == "test_failed_training_short") test_failed_training_short();
  else if (name == "test_x2_lane_loss_short") test_x2_lane_loss_short();
  else found = 1'b0;
endtask
