// isochronous OUT EP9 of 512-byte packets and bursts of 4, three 2,048-byte descriptors
localparam int unsigned OWED_EP = 9;
localparam int unsigned OWED_PACKET = 512;
localparam int unsigned OWED_MAX_BURST = 3;
localparam int unsigned OWED_DESCRIPTOR = 2048;
localparam int unsigned OWED_DESCRIPTORS = 3;
localparam int unsigned OWED_NEW_DESCRIPTOR = 1024;
localparam int unsigned OWED_QUOTA = 32;
localparam int unsigned OWED_SPAN = 64 * KiB;
localparam logic [39:0] OWED_BUFFERS = OUT_AREA + 40'h0200_0000;
localparam logic [39:0] OWED_RING = 40'h00_2d00_0000;
localparam int unsigned OWED_IDLE_CYCLES = 20_000;
localparam int unsigned OWED_AXI_READY_PERCENT = 80;
localparam int unsigned OWED_SETTLE_CYCLES = 2000;

// what follows the interval whose last DPH came alone
localparam int unsigned OWED_NOTHING = 0;
localparam int unsigned OWED_SET_DEQ_LATE = 1;
localparam int unsigned OWED_AW_HELD = 2;
localparam int unsigned OWED_SET_DEQ_EARLY = 3;
localparam int unsigned OWED_CLEAR_HALT_EARLY = 4;
localparam int unsigned OWED_AW_W_HELD = 5;
localparam int unsigned OWED_TWO_AR_HELD = 6;
localparam int unsigned OWED_TWO_AW_HELD = 7;

task automatic owed_wait_idle(input string what);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while (!u_host.u_link.headers_idle() && waited < OWED_IDLE_CYCLES) begin
    wait_core(16);
    waited += 16;
  end
  check(u_host.u_link.headers_idle(), $sformatf("host still sending %s", what));
endtask

// DPs with sequence numbers 0 to packets - 1 of OWED_PACKET bytes, LPF on the last, carrying the
// endpoint's payload from payload_offset. With lose_last the link sends the last DPH with no framing
// set after it, so the device takes that DPH alone.
task automatic owed_send(input int unsigned endpoint, input int unsigned payload_offset,
                         input int unsigned packets, input bit lose_last);
  /*verilator no_inline_task*/
  logic [95:0] header;
  owed_wait_idle("before the interval");
  if (lose_last) begin
    u_host.u_link.tx_dpp_start_fault = lud_host_pkg::DPP_START_NONE;
    u_host.u_link.tx_dpp_start_fault_countdown = int'(packets);
  end
  for (int unsigned packet = 0; packet < packets; packet++) begin
    for (int unsigned index = 0; index < OWED_PACKET; index++) begin
      u_host.dp_scratch[index] =
          payload_byte(seed, endpoint, 0, payload_offset + packet * OWED_PACKET + index);
    end
    header = u_host.dp_header(OWED_EP, 1'b0, int'(packet), OWED_PACKET, 1'b0, 1'b0);
    header[lud_host_pkg::DPH_LPF_BIT] = packet == packets - 1;
    u_host.queue_dp(header, OWED_PACKET);
  end
  owed_wait_idle("after the interval");
endtask

// EVT_ISO events of the endpoint that name a bus interval, and the last of them
task automatic owed_iso_events(input int unsigned endpoint, input longint interval,
                               output int unsigned found, output int unsigned entry);
  /*verilator no_inline_task*/
  found = 0;
  entry = 0;
  for (int unsigned index = 0; index < u_dma_scoreboard.iso_event_count; index++) begin
    if (u_dma_scoreboard.iso_event_endpoint[index] == endpoint &&
        u_dma_scoreboard.iso_event_interval[index] == iso_wrap(
            interval
        )) begin
      found++;
      entry = index;
    end
  end
endtask

// the one EVT_ISO event of the endpoint that names a bus interval
task automatic owed_check_iso_event(input int unsigned endpoint, input longint interval,
                                    input logic [7:0] code, input logic [2:0] flags);
  /*verilator no_inline_task*/
  int unsigned found;
  int unsigned entry;
  owed_iso_events(endpoint, interval, found, entry);
  check(found == 1, $sformatf(
        "EP %0d: %0d EVT_ISO events for bus interval %h, expected one",
        endpoint,
        found,
        iso_wrap(
            interval
        )
        ));
  if (found == 0) begin
    return;
  end
  check(
      u_dma_scoreboard.iso_event_code[entry] == code &&
        u_dma_scoreboard.iso_event_flags[entry] == flags,
      $sformatf(
      "EP %0d bus interval %h: EVT_ISO code %0d flags %b, expected code %0d flags %b",
      endpoint,
      iso_wrap(
          interval
      ),
      u_dma_scoreboard.iso_event_code[entry],
      u_dma_scoreboard.iso_event_flags[entry],
      code,
      flags
      ));
endtask

// A descriptor's transfer event with its code and residue. The scoreboard has already checked its
// bytes against the payload, each written once, and nothing written past the residue.
task automatic owed_check_record(input int unsigned record, input string name,
                                 input logic [7:0] code, input int unsigned residue);
  /*verilator no_inline_task*/
  if (!u_dma_scoreboard.record_event_seen[record]) begin
    fail($sformatf("%s has no transfer event", name));
    return;
  end
  check(u_dma_scoreboard.record_event_code[record] == code, $sformatf(
        "%s completed with code %0d, expected %0d",
        name,
        u_dma_scoreboard.record_event_code[record],
        code
        ));
  check(u_dma_scoreboard.record_residue[record] == residue, $sformatf(
        "%s left %0d bytes, expected %0d", name, u_dma_scoreboard.record_residue[record], residue));
  check(u_dma_scoreboard.record_event_valid[record], $sformatf(
        "%s transfer event without VALID", name));
endtask

// cycles of core_clk from now to the start of a bus interval of the host
function automatic int unsigned owed_cycles_to(input longint interval);
  realtime left;
  left = u_host.interval_start(interval) - $realtime;
  if (left <= 0.0) begin
    return 1;
  end
  return int'(left / lud_host_pkg::BUS_INTERVAL_NS * real'(ISO_CORE_CYCLES_PER_INTERVAL)) + 1;
endfunction

// STOP or HALT and CLEAR_HALT, then SET_DEQ to a new ring with one 1,024-byte descriptor and a
// doorbell. Descriptors of the old ring that completed before the command are checked by the
// scoreboard; the rest are dropped by SET_DEQ.
task automatic owed_new_ring(input int unsigned endpoint, input bit halt,
                             output int unsigned record);
  /*verilator no_inline_task*/
  if (halt) begin
    u_sw.endpoint_command(endpoint, EP_CMD_HALT, 40'h0);
    u_sw.endpoint_command(endpoint, EP_CMD_CLEAR_HALT, 40'h0);
  end else begin
    u_sw.endpoint_command(endpoint, EP_CMD_STOP, 40'h0);
  end

  // a completion already in flight at the command still lands before the old records are dropped
  wait_core(OWED_SETTLE_CYCLES);
  u_sw.request_service();
  u_dma_scoreboard.abandon(endpoint);
  u_sw.ring_init(endpoint, OWED_RING, RING_ENTRIES);
  record = u_dma_scoreboard.records;
  u_sw.post_iso_descriptor(endpoint, OWED_BUFFERS + OWED_DESCRIPTORS * OWED_SPAN,
                           OWED_NEW_DESCRIPTOR, OWED_DESCRIPTORS * OWED_SPAN);
  u_sw.doorbell(endpoint);
endtask

// EP9 enabled with ISO_CFG.INTERVAL 1, a ring of three 2,048-byte descriptors with ioc, and a doorbell.
// Descriptor k takes the payload from k * OWED_SPAN. With hold_reads, arready is low from before the
// doorbell, so no descriptor can be read until the test raises it again.
task automatic owed_ring_start(input int unsigned endpoint, input bit hold_reads,
                               output int unsigned first);
  /*verilator no_inline_task*/
  u_sw.endpoint_enable(endpoint, EP_TYPE_ISOCHRONOUS, OWED_PACKET, OWED_MAX_BURST, OWED_QUOTA);
  u_sw.write_reg(ep_reg(endpoint, EP_ISO_CFG), 32'(1) << ISO_CFG_INTERVAL_LSB);
  u_sw.ring_init(endpoint, ring_address(endpoint), RING_ENTRIES);
  u_dma_scoreboard.iso_reset(endpoint, 1'b1);
  u_host.iso_out_pipe[OWED_EP] = 1'b1;
  first = u_dma_scoreboard.records;
  for (int unsigned index = 0; index < OWED_DESCRIPTORS; index++) begin
    u_sw.post_iso_descriptor(endpoint, OWED_BUFFERS + index * OWED_SPAN, OWED_DESCRIPTOR,
                             index * OWED_SPAN);
  end
  if (hold_reads) begin
    u_mem.arready_percent = 0;
    wait_core(4);
  end
  u_sw.doorbell(endpoint);
endtask

// Interval A in bus interval N: DP 0 and DP 1 of 512 bytes, then DP 2 with LPF whose DPH the device
// takes alone. A's transfer must end with its interval: descriptor 0 completes with CC_SHORT and a
// residue of 1,024 bytes, holding A's two packets, and the interval raises CC_ISO_ERROR with BAD_DPP.
// What follows A is given by mode.
task automatic iso_owed_end_run(input int unsigned mode);
  /*verilator no_inline_task*/
  int unsigned endpoint;
  int unsigned first;
  int unsigned record;
  int unsigned events;
  int unsigned faults;
  int unsigned writes;
  longint interval;
  bit ok;
  endpoint = out_index(OWED_EP);
  watchdog_cycles = core_cycles + 8 * ISO_CORE_CYCLES_PER_INTERVAL + 4 * ISO_EVENT_WAIT_CYCLES;
  owed_ring_start(endpoint, 1'b0, first);
  faults = u_host.u_link.tx_dpp_start_faults;
  events = u_sw.transfer_events[endpoint];

  // write addresses, and in one case write data too, held from before A until the host has sent B
  if (mode == OWED_AW_HELD || mode == OWED_AW_W_HELD) begin
    u_mem.awready_percent = 0;
    if (mode == OWED_AW_W_HELD) begin
      u_mem.wready_percent = 0;
    end
    wait_core(4);
  end
  writes   = u_mem.write_bursts;

  // interval A
  interval = u_host.bus_interval() + ISO_LEAD_INTERVALS;
  iso_wait_request(interval);
  owed_send(endpoint, 0, 3, 1'b1);
  check(u_host.u_link.tx_dpp_start_faults == faults + 1, $sformatf(
        "%0d DPHs sent alone, expected 1", u_host.u_link.tx_dpp_start_faults - faults));
  check(u_host.bus_interval() == interval, $sformatf(
        "interval A sent in bus interval %0d, planned %0d", u_host.bus_interval(), interval));
  $display("%s: LPF DPH alone in bus interval %h", test_name, iso_wrap(interval));

  case (mode)
    OWED_NOTHING: begin
      u_sw.wait_transfer_events(endpoint, events + 1, owed_cycles_to(interval + 3), ok);
      check(ok, $sformatf(
            "descriptor 0 not completed by bus interval %h, two bus intervals after A ended",
            iso_wrap(
                interval + 3
            )
            ));
      owed_check_record(first, "descriptor 0", CC_SHORT, OWED_DESCRIPTOR - 2 * OWED_PACKET);
      if (u_dma_scoreboard.record_event_seen[first]) begin
        check(u_dma_scoreboard.record_event_interval[first] == iso_wrap(interval
              ) || u_dma_scoreboard.record_event_interval[first] == iso_wrap(interval + 1
              ) || u_dma_scoreboard.record_event_interval[first] == iso_wrap(interval + 2),
              $sformatf(
              "descriptor 0 stamped with bus interval %h, A was %h",
              u_dma_scoreboard.record_event_interval[first],
              iso_wrap(
                  interval
              )
              ));
      end
      u_host.wait_interval(interval + 3);
      u_sw.request_service();
      check(u_sw.transfer_events[endpoint] == events + 1, $sformatf(
            "%0d transfer events with no data after A, expected 1",
            u_sw.transfer_events[endpoint] - events
            ));
      owed_check_iso_event(endpoint, interval, CC_ISO_ERROR, ISO_FLAG_BAD_DPP);
      u_sw.endpoint_command(endpoint, EP_CMD_STOP, 40'h0);
      u_dma_scoreboard.abandon(endpoint);
    end

    OWED_SET_DEQ_LATE, OWED_SET_DEQ_EARLY, OWED_CLEAR_HALT_EARLY: begin
      // the late case stops after the host's boundary, the early ones inside A's bus interval
      if (mode == OWED_SET_DEQ_LATE) begin
        iso_wait_request(interval + 1);
      end
      owed_new_ring(endpoint, mode == OWED_CLEAR_HALT_EARLY, record);
      if (mode == OWED_SET_DEQ_LATE) begin
        if (u_dma_scoreboard.record_event_seen[first]) begin
          owed_check_record(first, "descriptor 0", CC_SHORT, OWED_DESCRIPTOR - 2 * OWED_PACKET);
        end
        owed_check_iso_event(endpoint, interval, CC_ISO_ERROR, ISO_FLAG_BAD_DPP);
      end
      check(u_host.bus_interval() <= interval + 1, $sformatf(
            "new ring ready in bus interval %h, after interval B was due",
            iso_wrap(
                u_host.bus_interval()
            )
            ));

      // interval B, one bus interval after the commands
      interval = u_host.bus_interval() + 1;
      events   = u_sw.transfer_events[endpoint];
      iso_wait_request(interval);
      owed_send(endpoint, OWED_DESCRIPTORS * OWED_SPAN, 2, 1'b0);
      u_sw.wait_transfer_events(endpoint, events + 1, ISO_EVENT_WAIT_CYCLES, ok);
      check(ok, "the new ring's descriptor not completed");
      owed_check_record(record, "the new ring's descriptor", CC_SUCCESS, 0);
      u_host.wait_interval(interval + 2);
      u_sw.request_service();
      check(u_sw.transfer_events[endpoint] == events + 1, $sformatf(
            "%0d transfer events after SET_DEQ, expected 1", u_sw.transfer_events[endpoint] - events
            ));
      u_sw.endpoint_command(endpoint, EP_CMD_STOP, 40'h0);
    end

    OWED_AW_HELD, OWED_AW_W_HELD: begin
      // interval B in the next bus interval, DP 0 and DP 1 with LPF, both good
      iso_wait_request(interval + 1);
      owed_send(endpoint, OWED_SPAN, 2, 1'b0);
      check(u_host.bus_interval() == interval + 1, $sformatf(
            "interval B sent in bus interval %0d, planned %0d", u_host.bus_interval(), interval + 1
            ));
      check(u_mem.write_bursts == writes, $sformatf(
            "%0d write bursts accepted while write addresses were held", u_mem.write_bursts - writes
            ));
      u_mem.awready_percent = OWED_AXI_READY_PERCENT;
      u_mem.wready_percent  = OWED_AXI_READY_PERCENT;
      u_sw.wait_transfer_events(endpoint, events + 2, ISO_EVENT_WAIT_CYCLES, ok);
      check(ok, $sformatf(
            "%0d transfer events for A and B, expected 2", u_sw.transfer_events[endpoint] - events
            ));
      owed_check_record(first, "descriptor 0 (interval A)", CC_SHORT,
                        OWED_DESCRIPTOR - 2 * OWED_PACKET);
      owed_check_record(first + 1, "descriptor 1 (interval B)", CC_SHORT,
                        OWED_DESCRIPTOR - 2 * OWED_PACKET);
      owed_check_iso_event(endpoint, interval, CC_ISO_ERROR, ISO_FLAG_BAD_DPP);
      u_sw.endpoint_command(endpoint, EP_CMD_STOP, 40'h0);
      u_dma_scoreboard.abandon(endpoint);
    end

    default: fail($sformatf("no owed-end mode %0d", mode));
  endcase
  check(u_host.u_link.recoveries == 0, "Recovery while a DPH was taken alone");
  u_host.check_iso_out_quiet(OWED_EP);
endtask

// no EVT_ISO event of the endpoint names the bus interval
task automatic owed_check_no_iso_event(input int unsigned endpoint, input longint interval);
  /*verilator no_inline_task*/
  int unsigned found;
  int unsigned entry;
  owed_iso_events(endpoint, interval, found, entry);
  check(found == 0, $sformatf(
        "EP %0d: %0d EVT_ISO events for bus interval %h, whose data came whole",
        endpoint,
        found,
        iso_wrap(
            interval
        )
        ));
endtask

// Two intervals in a row whose LPF DPH came alone, both still owed when dma reaches them. Interval A
// in bus interval N sends DPs 0 and 1 and DP 2 alone, B in N+1 sends DPs 0 to 2 and DP 3 alone, and C
// in N+2 sends DPs 0 and 1, LPF on the second, all good. With arready held from before the doorbell no
// descriptor is read until C has been sent. With aw_held, write addresses are held from before A
// instead. Each interval must end its own descriptor with CC_SHORT: 1,024 bytes of residue for A and C
// and 512 for B.
task automatic iso_owed_end_two_run(input bit aw_held);
  /*verilator no_inline_task*/
  int unsigned endpoint;
  int unsigned first;
  int unsigned events;
  int unsigned faults;
  int unsigned reads;
  int unsigned writes;
  longint interval;
  bit ok;
  endpoint = out_index(OWED_EP);
  watchdog_cycles = core_cycles + 10 * ISO_CORE_CYCLES_PER_INTERVAL + 4 * ISO_EVENT_WAIT_CYCLES;
  owed_ring_start(endpoint, !aw_held, first);
  reads  = u_mem.read_bursts;
  faults = u_host.u_link.tx_dpp_start_faults;
  events = u_sw.transfer_events[endpoint];
  if (aw_held) begin
    u_mem.awready_percent = 0;
    wait_core(4);
  end
  writes   = u_mem.write_bursts;

  // intervals A, B and C in consecutive bus intervals
  interval = u_host.bus_interval() + ISO_LEAD_INTERVALS;
  iso_wait_request(interval);
  owed_send(endpoint, 0, 3, 1'b1);
  check(u_host.bus_interval() == interval, $sformatf(
        "interval A sent in bus interval %0d, planned %0d", u_host.bus_interval(), interval));
  iso_wait_request(interval + 1);
  owed_send(endpoint, OWED_SPAN, 4, 1'b1);
  check(u_host.bus_interval() == interval + 1, $sformatf(
        "interval B sent in bus interval %0d, planned %0d", u_host.bus_interval(), interval + 1));
  iso_wait_request(interval + 2);
  owed_send(endpoint, 2 * OWED_SPAN, 2, 1'b0);
  check(u_host.bus_interval() == interval + 2, $sformatf(
        "interval C sent in bus interval %0d, planned %0d", u_host.bus_interval(), interval + 2));
  check(u_host.u_link.tx_dpp_start_faults == faults + 2, $sformatf(
        "%0d DPHs sent alone, expected 2", u_host.u_link.tx_dpp_start_faults - faults));
  $display("%s: LPF DPHs alone in bus intervals %h and %h", test_name, iso_wrap(interval),
           iso_wrap(interval + 1));

  // nothing can have completed while the channel was held
  if (aw_held) begin
    check(u_mem.write_bursts == writes, $sformatf(
          "%0d write bursts accepted while write addresses were held", u_mem.write_bursts - writes
          ));
  end else begin
    check(u_mem.read_bursts == reads, $sformatf(
          "%0d read bursts accepted while read addresses were held", u_mem.read_bursts - reads));
  end
  u_sw.request_service();
  check(
      u_sw.transfer_events[endpoint] == events, $sformatf(
      "%0d transfer events while the AXI channel was held", u_sw.transfer_events[endpoint] - events
      ));

  // release inside C's bus interval
  u_mem.arready_percent = OWED_AXI_READY_PERCENT;
  u_mem.awready_percent = OWED_AXI_READY_PERCENT;
  u_sw.wait_transfer_events(endpoint, events + 3, ISO_EVENT_WAIT_CYCLES, ok);
  check(ok, $sformatf(
        "%0d transfer events for A, B and C, expected 3", u_sw.transfer_events[endpoint] - events));
  owed_check_record(first, "descriptor 0 (interval A)", CC_SHORT,
                    OWED_DESCRIPTOR - 2 * OWED_PACKET);
  owed_check_record(first + 1, "descriptor 1 (interval B)", CC_SHORT,
                    OWED_DESCRIPTOR - 3 * OWED_PACKET);
  owed_check_record(first + 2, "descriptor 2 (interval C)", CC_SHORT,
                    OWED_DESCRIPTOR - 2 * OWED_PACKET);

  // C's boundary has been judged a whole bus interval before this
  u_host.wait_interval(interval + 4);
  u_sw.request_service();
  check(u_sw.transfer_events[endpoint] == events + 3, $sformatf(
        "%0d transfer events after C, expected 3", u_sw.transfer_events[endpoint] - events));
  owed_check_iso_event(endpoint, interval, CC_ISO_ERROR, ISO_FLAG_BAD_DPP);
  owed_check_iso_event(endpoint, interval + 1, CC_ISO_ERROR, ISO_FLAG_BAD_DPP);
  owed_check_no_iso_event(endpoint, interval + 2);
  u_sw.endpoint_command(endpoint, EP_CMD_STOP, 40'h0);
  u_dma_scoreboard.abandon(endpoint);
  check(u_host.u_link.recoveries == 0, "Recovery while a DPH was taken alone");
  u_host.check_iso_out_quiet(OWED_EP);
endtask

task automatic owed_end_test(input int unsigned mode);
  /*verilator no_inline_task*/
  bit ok;
  iso_bring_up_gen1(ok);
  if (!ok) begin
    return;
  end
  if (mode == OWED_TWO_AR_HELD || mode == OWED_TWO_AW_HELD) begin
    iso_owed_end_two_run(mode == OWED_TWO_AW_HELD);
  end else begin
    iso_owed_end_run(mode);
  end
  settle();
endtask

task automatic run_iso_owed_end_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  if (name == "test_iso_owed_end_idle") owed_end_test(OWED_NOTHING);
  else if (name == "test_iso_owed_end_set_deq") owed_end_test(OWED_SET_DEQ_LATE);
  else if (name == "test_iso_owed_end_aw_held") owed_end_test(OWED_AW_HELD);
  else if (name == "test_iso_owed_end_axi_held") owed_end_test(OWED_AW_W_HELD);
  else if (name == "test_iso_owed_end_stop_early") owed_end_test(OWED_SET_DEQ_EARLY);
  else if (name == "test_iso_owed_end_clear_halt") owed_end_test(OWED_CLEAR_HALT_EARLY);
  else if (name == "test_iso_owed_end_two") owed_end_test(OWED_TWO_AR_HELD);
  else if (name == "test_iso_owed_end_two_aw_held") owed_end_test(OWED_TWO_AW_HELD);
  else found = 1'b0;
endtask
