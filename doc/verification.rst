Verification
============

Host model
----------

The host model is the transaction-level reference model of the link and protocol layers. It plays a USB 3.2
host port at Gen 2, or at Gen 1x1 when it sends no SCD, and talks to the device through one PIPE PHY model per lane. It is written from the USB
3.2 specification and the two link-layer reference documents, without reference to the RTL, and it keeps
its own encodings in ``lud_host_pkg`` so that a wrong value in ``lud_pkg`` shows up as a failure instead of
being shared by both sides.

The host model is made of four files. ``dv/tb/host.f`` lists them after the PHY model, with names relative
to that folder.

.. list-table::
   :header-rows: 1

   * - Module or package
     - Contents
   * - ``lud_host_pkg``
     - Encodings, field positions, CRC-5, CRC-16, CRC-32, the Gen 2 and Gen 1 scramblers, the Gen 1 K
       symbols and TSEQ, and a xorshift generator.
   * - ``lud_host_line``
     - Line clock, 128b/132b blocks with the one-in-33 data-valid gap, scrambling, byte striping over the
       lanes, SKP, TS1, TS2, TSEQ and SDS ordered sets, lane alignment and LFPS bursts. At Gen 1, symbols
       with K flags on lane 0, the Gen 1 ordered sets, logical idle and SKP words.
   * - ``lud_host_link``
     - Framing and deframing, sequence numbers, credits, both advertisements, LBAD and LRTY, replay,
       PENDING_HP_TIMER and CREDIT_HP_TIMER, Polling, Recovery and Hot Reset, error injection.
   * - ``lud_host_bfm``
     - Ports, ``host_mem``, the LMP exchange and the host tasks (control, bulk OUT, bulk IN).

Every file sets ``timescale 1ns / 1fs``. Random draws use ``next_random`` from ``lud_host_pkg`` on a seed
variable per model (``random_state``), so a run repeats exactly in Verilator and in Icarus.

PHY model
~~~~~~~~~

``lud_pipe_phy_model`` is instantiated once per lane. Its device side is the PIPE port set of
:doc:`interface` for one lane, and its line side faces the host model. The instance with ``CLOCK_MASTER`` set
generates ``pipe_clk_out`` (312.5 MHz at Gen 2, 125 MHz at Gen 1) and stops it in P3. Every instance runs
its data paths on its ``pipe_clk`` input, which the testbench connects to the master's output.

.. list-table::
   :header-rows: 1

   * - Line-side port
     - Dir
     - Width
     - Description
   * - ``line_clk``
     - in
     - 1
     - Host transmit clock. Line words are sampled on it.
   * - ``line_tx_data``, ``line_tx_datak``
     - in
     - 32, 4
     - Host words, first symbol in bits [7:0].
   * - ``line_tx_data_valid``, ``line_tx_start_block``, ``line_tx_sync_header``
     - in
     - 1, 1, 4
     - Block structure, with the same meaning as the PIPE transmit ports.
   * - ``line_tx_idle``, ``line_tx_lfps``
     - in
     - 1, 1
     - Host transmitter in electrical idle, host LFPS burst in progress.
   * - ``far_end_present``
     - in
     - 1
     - Host receiver terminations, reported to receiver detection.
   * - ``line_rx_data``, ``line_rx_datak``, ``line_rx_data_valid``, ``line_rx_start_block``,
       ``line_rx_sync_header``
     - out
     - 32, 4, 1, 1, 4
     - Device words on ``pipe_clk``.
   * - ``line_rx_idle``, ``line_rx_lfps``
     - out
     - 1, 1
     - Device transmitter in electrical idle, device LFPS burst in progress.

The receive path writes host words into an elastic buffer on ``line_clk`` and reads them on ``pipe_clk``.
Reads start on a block boundary once 24 words are held, and ``pipe_rx_valid`` is then asserted. In each
SKP ordered set one word of four SKP symbols is removed while more than 36 words are held or added while
fewer than 12 are held, and ``pipe_rx_status`` shows 3'b010 or 3'b001 with the first word after the change.
At Gen 2 ``pipe_rx_data_valid`` is low for one cycle after every 32 words and whenever the buffer is empty.
LFPS from the host flushes the buffer and drops ``pipe_rx_valid``. When the host goes to electrical idle in
P0, the words already in the buffer are delivered first, and ``pipe_rx_elec_idle`` rises only once the buffer
is empty, as it would behind a receiver's squelch detector. The host goes to electrical idle one block after
its LPMA, which would otherwise be lost.

At Gen 1 the buffer works on whole words, so a COM stays in byte 0. Each word of four K28.1 (two SKP
ordered sets) is dropped or doubled by the same fill rules, with the same ``pipe_rx_status`` codes.
``pipe_rx_datak`` carries the K flags and ``pipe_rx_data_valid`` is always high. A symbol error at Gen 1
also sets ``pipe_rx_status`` to 3'b100 (decode error) on its word, and ``rx_os_corrupt_once`` damages the
COM of the next Gen 1 ordered set the same way.

The transmit path passes device words to the line unchanged. A transmitter out of electrical idle in P1,
P2 or P3 is a violation. At Gen 2 it checks that ``pipe_tx_start_block``
falls every four data words, that ``pipe_tx_sync_header`` is a data or control header, and that
``pipe_tx_data_valid`` is low for exactly one cycle after every 32 data words. The first gap after
electrical idle may fall on any block boundary. A break of any of these is a violation.

``pipe_rx_elec_idle`` is low while the host sends LFPS or data, and while the buffer drains. The device sends LFPS while
``pipe_tx_ones_zeros`` and ``pipe_tx_elec_idle`` are both high, in any power state. Both mappings are
combinational, so they work with the clock stopped.

The controls that the device drives from ``core_clk`` (``pipe_tx_elec_idle``, ``pipe_tx_ones_zeros``,
``pipe_tx_detect_rx``, ``pipe_power_down`` and ``pipe_rate``) are sampled on ``core_clk``, and a bit that
changes again within 8 cycles of its last change is a violation. A ``pipe_tx_detect_rx`` that falls before the
PhyStatus of its detection is a violation, and so is a device LFPS burst shorter than 0.6 µs, the lower
limit of a Polling.LFPS burst and below the shortest burst that the ltssm chapter sends (LBPM bit 0, 0.7 µs).
These checks are off while ``core_rst`` is asserted, and a burst during which it was asserted is not timed.

PowerDown, Rate and receiver detection are sampled without ``pipe_clk``. Each change is answered by one
``pipe_phy_status`` pulse of 16 ns, with ``pipe_rx_status`` set 8 ns before the pulse and held until it
ends. Requests are served one at a time, a PowerDown or Rate change before a detection. A PowerDown and a
Rate change that are pending together are served as one request, with one pulse after the longer of the
two delays. With ``phy_status_cycles`` set, the pulse lasts that many ``pipe_clk`` cycles, starting 0.1 ns
after a clock edge, and ``pipe_rx_status`` carries the result only while the pulse is high. While the clock
is stopped the pulse is the shortest that the interface chapter allows there: 6.25 ns, with
``pipe_rx_status`` set 3.125 ns before it and changed again as it falls. While ``phy_reset`` is high the model takes PowerDown and Rate as they are, with no pulse, and
keeps ``pipe_clk`` running whatever the power state, so that ``pipe_rst`` can be applied at power-on. The
testbench drives ``phy_reset`` until every domain has left its power-on reset.

.. list-table::
   :header-rows: 1

   * - Request
     - Delay to ``pipe_phy_status``
     - ``pipe_rx_status`` with the pulse
   * - ``pipe_power_down`` change
     - 40 ns
     - 3'b000. The clock stops on entry to P3 and restarts on exit, before the pulse.
   * - ``pipe_rate`` change
     - 80 ns
     - 3'b000. A change is a violation unless the power state before or after it is P0 or P1.
   * - Rising ``pipe_tx_detect_rx`` in P3
     - 200 ns
     - 3'b011 when ``far_end_present`` is high, otherwise 3'b000. A request outside P3 is a violation.

.. list-table::
   :header-rows: 1

   * - PHY knob or result
     - Default
     - Meaning
   * - ``rx_symbol_error_ppm``, ``tx_symbol_error_ppm``
     - 0
     - Chance per data word of flipping one bit, toward the device or toward the host.
   * - ``rx_symbol_error_once``, ``tx_symbol_error_once``
     - 0
     - Number of next words to corrupt.
   * - ``rx_skew_words``, ``tx_skew_words``
     - 0, 0
     - Extra delay of this lane's receive path, and of its transmit path toward the host, in ``pipe_clk``
       cycles (up to 63).
   * - ``line_broken``
     - 0
     - The lane's line is cut after receiver detection: ``pipe_rx_elec_idle`` stays high, nothing is
       received, and nothing the device sends reaches the host.
   * - ``line_inverted``
     - 0
     - The receive pair is crossed, unless the device sets ``pipe_rx_polarity``. At Gen 2 every data bit and
       the block header are inverted. At Gen 1 each data symbol arrives as the symbol whose 10-bit code is
       the complement of its own (D10.2 as D21.5), and K symbols are unchanged.
   * - ``phy_status_cycles``
     - 0
     - PhyStatus width in ``pipe_clk`` cycles, with RxStatus valid only in them, and the 6.25 ns pulse while
       the clock is stopped. 0 gives the 16 ns pulse.
   * - ``stop_clock_in_p3``, ``stop_clock_in_p2``, ``check_tx_pattern``
     - 1, 0, 1
     - Clock stop in P3 and in P2, transmit block checks.
   * - ``clock_running``, ``clock_stops``, ``clock_stopped_at``, ``clock_started_at``
     -
     - State of ``pipe_clk``, the number of stops, and the time of the last stop and start.
   * - ``power_change_ns``, ``rate_change_ns``, ``detect_ns``
     - 40, 80, 200
     - Response delays.
   * - ``violations``
     - 
     - Requests and transmit patterns that break the rules above. Each is printed as a ``PHY`` *n*
       ``violation`` line, and the count is added to the test's errors.
   * - ``skp_added``, ``skp_removed``, ``eb_overflows``, ``eb_underflows``
     - 
     - Elastic buffer activity.
   * - ``lfps_bursts``, ``shortest_lfps_ns``, ``rx_polarity_changes``
     -
     - Device LFPS bursts timed, the shortest of them, and changes of ``pipe_rx_polarity``.
   * - ``detect_count``, ``detect_absent_count``
     -
     - Receiver detections answered, and those of them answered with no far end.
   * - ``tseq_sent``
     - 
     - TSEQ ordered sets that the device sent, counted on its PIPE transmit port whatever the host's state.
       At Gen 2 a TSEQ is a control block starting with 87h. At Gen 1 it is the 32 symbols of the set, COM
       (the only K symbol) first.

Host model ports
~~~~~~~~~~~~~~~~

The host model always has two lanes. ``lud_tb_top`` connects host lane *l* to PHY lane *l*, or to PHY lane
1 - *l* when ``orientation`` is high in the x2 build, so that the host's lane 0 meets the device's logical
lane 0. In the x1 build the host's lane 1 meets no PHY and receives electrical idle.

``lud_host_bfm #(LANES)`` connects to the line side of every PHY model. Its ports are packed arrays indexed by
lane. ``rx_clk`` is ``pipe_clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width per lane
     - PHY model port
   * - ``line_clk``
     - out
     - 1 (shared)
     - ``line_clk``
   * - ``tx_data``, ``tx_datak``, ``tx_data_valid``, ``tx_start_block``, ``tx_sync_header``
     - out
     - 32, 4, 1, 1, 4
     - ``line_tx_*`` of the same name
   * - ``tx_idle``, ``tx_lfps``, ``far_end_present``
     - out
     - 1, 1, 1
     - ``line_tx_idle``, ``line_tx_lfps``, ``far_end_present``
   * - ``rx_clk``
     - in
     - 1 (shared)
     - ``pipe_clk``
   * - ``rx_data``, ``rx_data_valid``, ``rx_start_block``, ``rx_sync_header``, ``rx_idle``, ``rx_lfps``
     - in
     - 32, 1, 1, 4, 1, 1
     - ``line_rx_*`` of the same name

The line clock runs 300 ppm fast (``u_link.u_line.ppm``), so the device's elastic buffer removes SKP
symbols in a default run.

Tasks
~~~~~

Tests drive the model through these tasks of ``lud_host_bfm``. Data moves through ``host_mem``, a byte
array of 2 MiB addressed by offset (``buf_off``). A status of 0 is success, 1 a STALL, 2 no answer within
``response_timeout_ns`` and 3 an answer that breaks the protocol.

.. list-table::
   :header-rows: 1

   * - Task
     - Action
   * - ``train(output bit ok)``
     - Trains the link to U0 at Gen 2, exchanges both advertisements, sends Port Capability and Port
       Configuration LMPs and waits for the device's Port Capability LMP and Port Configuration Response.
       Called during a Recovery, it starts once the Recovery has ended. Called while the link trains by
       itself, it takes the result of that training.
   * - ``control_read(input [63:0] setup, input int len, input int buf_off, output int status)``
     - Setup DP on EP0, data stage of up to ``len`` bytes into ``host_mem``, STATUS TP.
   * - ``control_write(input [63:0] setup, input int len, input int buf_off, output int status)``
     - Setup DP, ``len`` bytes from ``host_mem`` in packets of 512, STATUS TP.
   * - ``bulk_out(input int ep, input int len, input int buf_off, input int max_burst, output int status)``
     - Sends ``len`` bytes in 1,024-byte DPs, at most ``max_burst`` ahead of the last ACK and never past the
       ACK's NumP. An ACK with NumP 0 leaves the endpoint in flow control until its ERDY, whose NumP then
       bounds the packets sent (an ERDY outside flow control is ignored and counted in ``ignored_erdys``).
       An ACK with Retry rewinds to its sequence number. NRDY waits for ERDY, taking the NRDY of
       every later packet in flight on the way, and then sends again from the first packet not acknowledged.
   * - ``bulk_in(input int ep, input int len, input int buf_off, input int max_burst, output int status)``
     - Asks for up to ``len`` bytes with ACK TPs whose NumP is the smaller of ``max_burst`` and the packets
       still wanted. A DPP with a bad CRC-32 is answered with an ACK with Retry. A DP whose sequence number
       is not the expected one is discarded and answered with an ACK with Retry for the expected sequence
       (USB 3.2 section 8.12.1.2), and later DPs are dropped until that one arrives. Each such retry is
       counted in ``sequence_retries``. The transfer ends on a short packet or ``len`` bytes. A DP with End
       of Burst is acknowledged with NumP 0, and the host asks for more only after the endpoint's ERDY (USB
       3.2 section 8.10.1). The endpoint is in flow control from a DP with End of Burst until its next DP or
       ERDY, so an ERDY that crosses the host's ACK with Retry for that DP is ignored and counted in
       ``ignored_erdys``. An ERDY at any other time during the transfer is flagged.
   * - ``u_link.request_low_power(input int target, output int answer)``
     - Sends LGO_U1, LGO_U2 or LGO_U3 with headers held back, and returns the answer (1 LAU, 2 LXU, 0 none
       before PM_LC_TIMER, after which the host enters Recovery). On LAU it sends LPMA and enters the state
       with its transmitters in electrical idle.
   * - ``u_link.exit_low_power(output bit ok)``
     - Sends exit or wake LFPS until the device answers with its own and for at least the least burst of
       the state, then Recovery. ``ok`` is U0 reached within ``train_timeout_ns``.
   * - ``rejoin(input int retrains_before, output bit ok)``
     - Waits for a training that the link started by itself after ``retrains_before`` (``u_link.retrains``)
       to reach U0, as it does when the device restarts Polling with LFPS, then runs the LMP exchange of
       ``train``. It never starts a training of its own.
   * - ``force_recovery(output bit ok)``
     - Takes the link through Recovery and back to U0.
   * - ``hot_reset(output bit ok)``
     - Recovery with the Hot Reset bit in TS2. Flow control and data sequence numbers restart from 0. Host
       packets still queued are dropped, and device headers received before the reset are discarded.
   * - ``u_link.recovery_loopback(output bit ok)``
     - Recovery from U0 with the Loopback bit in the host's TS2 of Recovery.Configuration. The host then is
       the loopback master and sends idle data blocks at the rate and lane count in force. The test ends
       Loopback with LFPS.
   * - ``warm_reset(input real burst_ns)``
     - Leaves U0 and sends LFPS on every lane for ``burst_ns``. The test then calls ``train``.
   * - ``disconnect(input real idle_ns)``
     - Leaves U0 and removes the host terminations (``far_end_present``) for ``idle_ns`` with the
       transmitter idle. The test then calls ``train``.
   * - ``stream_prime_in(input int ep, output int status)``
     - Sends an ACK TP with the Prime Stream ID (FFFEh). A device with no stream selected must answer NRDY.
   * - ``stream_in_work(input int ep, input int stream, input int len, input int buf_off)``
     - Gives the host an IN transfer of ``len`` bytes on one stream (1 to 7), into ``host_mem`` at
       ``buf_off``.
   * - ``stream_bulk_in(input int ep, input int max_burst, input bit host_first, output int status)``
     - Moves every stream the host has work for. With ``host_first`` the host selects the lowest such
       stream with an ACK TP carrying its Stream ID, otherwise it waits for an ERDY naming a stream. An ERDY
       for a stream without work is rejected with an ACK TP for NoStream (0000h), which puts the pipe back
       to Idle, so the host then selects a stream it holds work for itself. An NRDY ends the
       selection, and the host then waits for the device's ERDY. Every DP must carry the selected stream.
       With ``stream_switch_packets`` set, the host moves once to another stream after that many packets,
       and DPs of the old stream that were already on the wire are dropped and counted
       (``stream_stale_dps``).
   * - ``stream_bulk_out(input int ep, input int stream, input int len, input int buf_off, input int max_burst, output int status)``
     - ``bulk_out`` with the Stream ID in every DP. ACK TPs and ERDYs must name the same stream.
   * - ``stream_select_in(input int ep, input int stream, input int nump, output int answer)``
     - Sends one ACK TP selecting ``stream`` and returns the device's first answer on the pipe: its TP
       subtype, ``STREAM_ANSWER_DP`` for a DP (left unacknowledged) or ``STREAM_ANSWER_NONE``.
   * - ``stream_next_erdy(input int ep, input real timeout_ns, output int stream)``
     - The Stream ID of the next ERDY on the IN pipe within ``timeout_ns``, or -1.

Device Notification TPs (USB 3.2 section 8.5.6) are counted by notification type in
``notification_count[]``, and the last header of each type is kept in ``notification_header[]``.

Device headers are sorted into one queue per pipe: EP0, then each other endpoint and direction. Each task
reads only its own pipe, so tasks on different pipes can run at once (for example a ``bulk_out`` on one
endpoint forked with a ``bulk_in`` on another). A header for a pipe with no task running is flagged, except
ERDY.

The data sequence number of an endpoint with streams runs across stream selections, as for any other
endpoint. The host logs when it acknowledged each IN packet of a stream and how many bytes of the stream
that covered (``stream_ack_cycle``), so the DMA scoreboard checks that no stream descriptor completes before
its last byte was acknowledged. The count runs from the stream's first byte across transfers, as the
descriptor offsets do, and starts again at ``train`` and ``hot_reset``. The bytes of a transfer that failed
are not carried into the next one. Setting ``+HOST_TRACE`` prints every header the host sends and every device
header a task takes.

Data sequence numbers are kept per endpoint across calls and cleared by ``train`` and ``hot_reset``. EP0
packets are sent with Transfer Type control and Direction 0, bulk packets with Transfer Type bulk. The host
answers every LGO_U1 and LGO_U2 from the device with LXU. Setting ``u_link.accept_low_power`` makes it
answer LAU when it has nothing to send, wait for LPMA (or PM_ENTRY_TIMER) and enter the state. The time and
target of the device's last LGO_Ux are kept in ``u_link.device_lgo_at`` and ``u_link.device_lgo_target``.

``send_link_function`` and ``send_u2_inactivity`` send the Set Link Function and U2 Inactivity Timeout LMPs
(USB 3.2 sections 8.4.2 and 8.4.3, with Force_LinkPM_Accept in bit 10 and the timeout in bits 16:9) and
return once the header has left. ``send_u2_inactivity`` also gives the host's own port the timeout, in units
of 256 µs divided by 2 to the power TIMER_SHIFT, with 00h and FFh leaving it off. The host then moves from U1
to U2 with no handshake when the time has passed since its U1 entry and no exit has started.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``dev_addr``
     - 0
     - Device address placed in every TP and DP and expected in the device's.
   * - ``response_timeout_ns``
     - 200,000
     - Longest wait for each answer from the device.
   * - ``lmp_exchange``
     - 1
     - LMP exchange at the end of ``train``.
   * - ``check_end_of_burst``
     - 0
     - Flag an IN burst that the device ends with NRDY after a DP without End of Burst. Off by default
       because the protocol chapter sets End of Burst on no DP.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - ``violations``
     - Device violations flagged by the link and protocol layers. Each is printed as a ``device violation``
       line, and the count is added to the test's errors, so the run always reaches its result line.
   * - ``payload_bytes``, ``payload_cycles``
     - Payload moved by ``bulk_out`` and ``bulk_in`` (first sends only) and the ``line_clk`` cycles those
       calls took. Throughput is ``payload_bytes`` / (``payload_cycles`` x 3.2 ns).
   * - ``u_link.sent_hdr[]``, ``u_link.sent_hdr_count``
     - Every header the host sent for the first time, in order (96 bits, DWORD 0 in bits 31:0). Replays
       are not listed again. The array holds the last 65,536.
   * - ``u_link.rcvd_hdr[]``, ``u_link.rcvd_hdr_count``
     - Every header accepted from the device, in order.
   * - ``u_link.recoveries``, ``lbad_sent``, ``lbad_received``, ``replays``, ``rx_crc_errors``,
       ``dpp_crc_errors``
     - Link events.
   * - ``u_link.unacked_drops``
     - Host headers dropped unacknowledged from the Tx Header Buffers on entry to U0 from Polling or Hot
       Reset. The header scoreboard cannot expect these, so a test that changes rate with traffic running
       checks that delivered and dropped headers add up to those sent and then calls
       ``u_hdr_scoreboard.resync()``.

Link layer
~~~~~~~~~~

Header packets, link commands and DPPs are framed as USB 3.2 section 7.2 gives them. A frame of four symbols
is recognized when its first symbol and at least two of the other three are right. Headers carry a CRC-16
over their 12 bytes and a link control word with a 4-bit sequence number and CRC-5. A link command is its
word twice. The first copy with a good CRC-5 is used, and two good copies that differ are dropped. A DPP is
checked against its CRC-32 and must end in DPPEND or DPPABORT right after it.

Flow control follows the two reference documents. Entry to U0 from Polling or Hot Reset clears both sides,
and entry from Recovery keeps the sequence numbers, the unacknowledged headers and the credits held. The
advertisement is LGOOD_n with n one below the Rx Header Sequence Number, then LCRD1 and LCRD2 from A for the
free buffers of each Type. The advertised LGOOD_n from the device releases every held header up to n. The
rest are then sent again as first sends, each taking a credit. LBAD from the device is answered with LRTY and
a replay from the ACK Tx Header Sequence Number of the headers sent since entry to U0, with DL set except on
a DPH, and without credits. A header in error from the device is answered with LBAD, and later headers are
dropped until LRTY. The third error in a row starts Recovery with no LBAD. LCRD indices cycle through the
credit limit in force (7 at Gen 2x2, 4 at Gen 2x1). The LCRD sub-type follows USB 3.2 Table 7-4: at Gen 2x2
bit 3 is the Type and bits 2:0 the letter, and at Gen 2x1 bit 3 is reserved, bit 2 is the Type and bits 1:0
the letter (LCRD2_A is 084h). An LCRD with bit 3 set at Gen 2x1 is an order error.

In U0 the host sends LDN once 10 us (tU0LTimeout) have passed since it last sent a packet or link command,
and enters Recovery once 1 ms (tU0RecoveryTimeout) has passed since it last received a link command from
the device (USB 3.2 section 7.5.6.1). Neither time is scaled by the timer shift. The device, an upstream
port, must send LUP under the same rule, so the host flags an LUP that starts less than 10 us after the
start of the device's previous packet or link command, and a device that sends nothing for more than 10 us
while its transmitter is out of electrical idle. Both checks allow ``idle_tolerance_ns`` (200 ns), and the
second is off while ``expect_clean_rx`` is 0.

Following USB 3.2 sections 7.2.2.2 and 7.2.4.1.4, control and bulk DPs are Type 2 and every other header
is Type 1, a DP with the Deferred bit set included.
The host advertises ``u_link.advertised_credits[0]`` Type 1 and ``[1]`` Type 2 credits (7 for ``LANES`` of 2,
otherwise 4) and returns a credit ``credit_return_delay`` line cycles after it accepts a header, unless
``hold_credits`` is set. A credit that falls due in Recovery waits until the host's advertisement has been
queued, so that it follows the advertisement as the next letter.

At Gen 1 the same rules run with a 3-bit sequence number (bits 2:0 of the link control word), one pool of
4 credits for every header with LCRD_A to LCRD_D (subtypes 0 to 3), and no Types. A Gen 1 LCRD with subtype
bit 2 or 3 set is an order error. Framing uses the K symbols of the encodings table, a DPH is framed by
HPSTART with no length field replicas and followed at once by its DPP, and frames are matched only on
symbols with the K flag. A K symbol inside a Gen 1 DPP ends it there, and the model then expects DPPABORT
(``gen1_early_aborts`` counts those).

.. list-table::
   :header-rows: 1

   * - The model flags the device when it
     - Then
   * - sends a header of a Type for which it holds no credit
     - Recovery
   * - sends a header whose sequence number is not the Rx Header Sequence Number, or a header before the host
       has advertised
     - Recovery
   * - sends LCRD_x before its LGOOD_n advertisement
     - Recovery
   * - sends a DPH with DL set, or a replayed TP or LMP (between LRTY and the last header it had sent before
       the LBAD) with DL clear
     - continues
   * - sends more LCRD of a Type than the credit limit
     - continues
   * - sends LGOOD_n or LCRD_x out of order, with no injected loss on its path
     - Recovery
   * - advertises an LGOOD_n beyond the headers the host holds
     - continues
   * - sends LRTY with no LBAD outstanding
     - continues
   * - sends LDN, sends LUP early, or sends nothing for more than tU0LTimeout in U0
     - continues
   * - sends a symbol in U0 that is neither logical idle nor part of a packet (at Gen 1, a D symbol other
       than D0.0 between packets), counted in ``symbols_outside_packets``
     - continues
   * - sends LGO_Ux before both advertisements, or LGO_U3 at all
     - LXU
   * - sends a DPH that is not followed by DPPSTART or DPPABORT, or a DPP not ended by DPPEND or DPPABORT at
       the length field plus 4
     - continues
   * - frames a DPH without DPHP, frames another header with DPHP, or sends length field replicas that differ
       from the Data Length
     - continues
   * - sends a DP of more than 1,024 bytes, sends past the host's NumP, or answers with an unexpected TP
     - status 3 or continues
   * - sends an IN DP out of sequence with no Polling since the last DP in sequence, so that no header can
       have been dropped from its Tx Header Buffers
     - ACK with Retry
   * - misses the Port Capability LMP or rejects the Port Configuration LMP
     - continues

PENDING_HP_TIMER (10 us) and CREDIT_HP_TIMER (5 ms) run in U0 and start Recovery on expiry, as the second
reference document sets out in section 2.0, with the timeouts of USB 3.2 section 7.2.4.1.13. Set
``u_link.check_delayed`` to 0 to turn the DL checks off.

Training
~~~~~~~~

``train`` walks Polling as USB 3.2 section 7.5.4 describes. The host sends SCD1 until it has decoded SCD1
or SCD2, sent 16 bursts and received one, and then sends four more bursts. It sends SCD2 until it has decoded
SCD2, and then four more bursts. It sends the PHY capability LBPM until it has decoded the device's word and
sent four words, and stops if the device does not offer Gen 2. TSEQ is sent ``tseq_count`` times. TS1 is
sent until eight TS1 or TS2 in a row have been received, and TS2 until eight TS2 in a row have been received,
each with 16 more sent after the first one received. The host then sends SDS and idle symbols, enters U0
after eight idle symbols in a row and advertises. Recovery repeats the TS1, TS2 and idle steps, with the Hot
Reset bit in TS2 for ``hot_reset``. A TS1 from the device while the host is in U0 starts Recovery.

The host times its Polling and Recovery substates as USB 3.2 sections 7.5.4 and 7.5.10 do, scaled by the same
timer shift as the device: Polling.Active and Polling.Configuration 12 ms, Polling.Idle 2 ms,
Recovery.Active 12 ms, Recovery.Configuration 6 ms and Recovery.Idle 2 ms. A Polling timeout takes the host
to Rx.Detect, where it is in electrical idle for 1 us and then starts again from Polling.LFPS until the
training deadline. A Recovery timeout leaves the host in electrical idle (SS.Inactive). A step that the test
withholds waits for the training deadline instead. Polling.RxEQ has no timeout. At each Polling.RxEQ the
host prints when the device's last LFPS burst ended, and at each timeout the ordered sets it was receiving.
Clearing ``u_link.state_timeouts_on`` (set by default) leaves every substate to the training deadline alone.

For a Hot Reset (USB 3.2 section 7.5.12) the host goes on sending TS2 with the Reset bit set until the device
answers with a TS2 with the bit set. It then sends TS2 with the bit clear until it has received two TS2 with
the bit clear in a row and sent 16 after the first of them, or until the device's first SDS or idle block.
It then sends SDS and idle and enters U0 with the flow-control state of a Hot Reset.

With ``offer_gen2`` cleared the host sends plain Polling.LFPS (1 us bursts every 10 us) instead of SCD1.
It leaves Polling.LFPS once it has sent 16 bursts, received 2, and sent 4 after the first one received, and
trains at Gen 1x1. A host that offers Gen 2 falls back the same way when 8 bursts arrive with no SCD among
them. At Gen 1 the line clock is 125 MHz and only lane 0 is used. TSEQ, TS1 and TS2 are 32, 16 and 16
symbols and always start a word, the idle step needs eight D0.0 symbols in a row, and a word of four
K28.1 follows every 172 words where no ordered set or packet is under way. Owed SKP words are sent at the
next such place, so the average spacing holds across a long DPP.

.. list-table::
   :header-rows: 1

   * - Training knob (``u_link``)
     - Default
     - Meaning
   * - ``lfps_scale``
     - 1.0
     - Factor on every LFPS time below. The device never scales its LFPS timing, so tests keep 1.0.
   * - ``tseq_count``
     - 65,536
     - TSEQ ordered sets sent in Polling.RxEQ.
   * - ``timer_shift``
     - 0
     - Set with ``set_timer_shift``, which also sets ``tseq_count`` to 65,536 shifted right by the same
       amount, as the device does for ``CTRL.TIMER_SHIFT``.
   * - ``train_timeout_ns``
     - 2 ms
     - Limit for ``train`` and for each Recovery.
   * - ``withhold``
     - ``WITHHOLD_NONE``
     - One step that the next training, Recovery or device exit leaves out: TS1 (``WITHHOLD_TS1``), TS2
       (``WITHHOLD_TS2``), SDS and idle (``WITHHOLD_IDLE``), the TS2 with the Reset bit clear that end Hot
       Reset (``WITHHOLD_HOT_RESET_END``) or the answer to the device's exit LFPS (``WITHHOLD_EXIT_LFPS``).
       The host goes on sending what it sent before, or stays in electrical idle, until the test sets the
       knob back to ``WITHHOLD_NONE`` or the limit of the step passes, and the step then fails.
       ``withheld_steps`` counts the steps withheld.

.. list-table::
   :header-rows: 1

   * - LFPS signal
     - Sent
     - Decoded
   * - Polling burst
     - 1.0 us
     - 0.6 us to 1.4 us
   * - SCD bit 0 and bit 1
     - bursts 7 us and 13 us apart, start to start
     - a spacing of 6 us to 14 us before a Polling burst, 0 below 10 us. Four bits in a row, oldest as bit
       0, are SCD1 when they read 0010b and SCD2 when they read 1101b.
   * - LBPM bit 0 and bit 1
     - bursts of 0.7 us and 1.4 us in a 2.2 us period, eight bits with bit 0 first, then 8.8 us of idle
     - a burst of 1.05 us or more is 1, and a gap of two periods restarts the word. Bits 3:0 of 0010b mark
       a PHY capability word, and bit 5 offers Gen 2. The host sends 00100010b.

Encodings
~~~~~~~~~

These are the values the model uses. The device must match every one of them.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Sync header, data block and control block
     - 4'b0011 and 4'b1100 (``pipe_tx_sync_header``)
   * - Ordered sets
     - TS1 is 1Eh in symbols 0 to 3, link functionality (bit 0 Hot Reset) in symbol 4, 00h, then 4Ah. TS2 is
       the same with 2Dh and 45h. TSEQ is 87h then 00h, SDS E1h then 55h, and SYNC starts with 00h. Received
       ordered sets are told apart by symbol 0.
   * - SKP ordered set
     - 12 SKP (CCh), SKPEND (33h), then three 00h, after every 40 blocks in every mode but electrical idle
   * - Gen 2 framing symbols
     - SHP 9Ah, DPHP 95h, SDP 96h, SLC 5Ah, END 65h, EDB 69h, EPF A5h, idle 00h
   * - Scrambler
     - x^23 + x^21 + x^16 + x^8 + x^5 + x^2 + 1 in Galois form (mask 210125h), output bit 22, seed 1DBFBCh on
       every lane. Data blocks are scrambled in full, and TS1, TS2 and TSEQ in symbols 1 to 15. The LFSR
       runs over all 16 symbols of those blocks and of SDS, stands still over SKP, and is reseeded after
       SYNC.
   * - SYNC
     - 00h and FFh alternating, sent first in every TSEQ, TS1 and TS2 sequence and after every 32 TS1 or
       TS2 and every 16,384 TSEQ. It is not counted in ``os_sent``.
   * - Striping at x2
     - Symbol i of the data stream goes to lane i mod 2
   * - Link command word
     - Bits 10:9 class, 8:7 type, 3:0 subtype, 15:11 CRC-5. The Type of an LCRD (1 for Type 2) is
       subtype bit 3 at Gen 2x2 and bit 2 at Gen 2x1
   * - Link control word
     - Bits 3:0 sequence number, 8:6 hub depth, 9 DL, 10 DF, 15:11 CRC-5
   * - Gen 2 DPH
     - Starts with DPHP DPHP DPHP EPF and carries the Data Length twice (four symbols) after the link control
       word. With ``u_link.length_replica`` cleared the host sends SHP framing and no replicas.
   * - Gen 1 symbols
     - COM K28.5 (BCh), SKP K28.1 (3Ch), SHP K27.7 (FBh), SDP K28.2 (5Ch), END K29.7 (FDh), EDB K28.3 (7Ch),
       SLC K30.7 (FEh), EPF K23.7 (F7h), logical idle D0.0
   * - Gen 1 ordered sets
     - TS1 is four COM, link functionality, 00h, then ten D10.2 (4Ah). TS2 ends in ten D5.2 (45h). TSEQ is
       COM, FFh, 17h, C0h, 14h, B2h, E7h, 02h, 82h, 72h, 6Eh, 28h, A6h, BEh, 6Dh, BFh, then sixteen D10.2.
   * - Gen 1 scrambler
     - x^16 + x^5 + x^4 + x^3 + 1 in Galois form (mask 0039h), output bit 15, seed FFFFh. COM reseeds it,
       SKP leaves it alone and every other symbol advances it. Only D symbols outside ordered sets are
       scrambled. Symbols 1 to 15 of TSEQ are the scrambler's output for D0.0 from the seed.
   * - CRC-16, CRC-5 and CRC-32 fields
     - Inverted remainder, first bit on the wire in bit 0 of the field, bytes little-endian

Error injection
~~~~~~~~~~~~~~~

Content-aware faults are injected inside the host model, where the packets are known. The PHY models add
raw bit errors. Each ``_ppm`` knob is a chance per packet (per word for the PHY), and each ``_once`` knob is
a count of next packets.

.. list-table::
   :header-rows: 1

   * - Knob (``u_link``)
     - Fault
   * - ``tx_hdr_corrupt_ppm``, ``tx_hdr_corrupt_once``
     - Host header sent with a bad CRC-16, so the device must answer LBAD
   * - ``tx_dpp_corrupt_ppm``, ``tx_dpp_corrupt_once``
     - Host DPP sent with a bad CRC-32
   * - ``tx_dpp_corrupt_countdown``
     - The DPP of the DP that is this many first sends ahead (1 for the next) gets a bad CRC-32
   * - ``tx_dpp_start_fault_countdown``, ``tx_dpp_start_fault``
     - The DPH of the DP that is this many first sends ahead is followed by DPPABORT (``DPP_START_ABORT``),
       by nothing (``DPP_START_NONE``) or by four 4Ah data symbols (``DPP_START_DATA``) and no DPP.
       ``tx_dpp_start_faults`` counts them.
   * - ``tx_dpp_babble_bytes``
     - The first send of the next host DP claims and carries this many bytes more than its payload, with
       every byte changed and a good CRC-32 (``tx_dpp_babbles`` counts them). Replays send the good packet.
   * - ``tx_lc_drop_ppm``, ``tx_lc_drop_once``
     - Host link command not sent
   * - ``rx_hdr_corrupt_ppm``, ``rx_hdr_corrupt_once``
     - Device header treated as received with a bad CRC, so the host sends LBAD
   * - ``rx_lc_drop_ppm``, ``rx_lc_drop_once``
     - Device link command discarded on receipt
   * - ``tx_hdr_corrupt_repeat``
     - The next host header sent and its replays get a bad CRC-16, this many sends in all
   * - ``rx_hdr_lose_once``
     - Device header that passed its CRCs dropped as if lost on the line, with no LBAD
   * - ``hold_lgood``
     - No LGOOD_n is sent for accepted device headers while set (the advertisement still is)
   * - ``tx_lgood_drop_once``, ``tx_lcrd_drop_once``
     - Next LGOOD_n, or next returned LCRD_x, lost. A lost LCRD_x still uses its letter.
   * - ``tx_lgood_delay_once``, ``lgood_delay_ns``
     - Next LGOOD_n sent ``lgood_delay_ns`` late, so later link commands overtake them
   * - ``tx_lgood_swap_once``, ``tx_lcrd_swap_once``
     - Next LGOOD_n, or next returned LCRD_x, sent after the one that follows it
   * - ``tx_seq_skip_once``
     - The first send of the next host header carries the sequence number after its own, so the device must
       go to Recovery. The host keeps its own count, and the header is sent again after Recovery.
   * - ``tx_replica_flip_once``
     - The first send of the next host DPH has its second length field replica differ from the first in bit 0
   * - ``tx_dpp_end_drop_once``
     - The first send of the next host DPP ends with four idle symbols in place of DPPEND
   * - ``device_lgo_unanswered_once``
     - The device's next LGO_U1 or LGO_U2 gets neither LAU nor LXU, so its PM_LC_TIMER expires
   * - ``cross_lgo_target``, ``cross_answer_delay_ns``
     - The host answers the device's next LGO_Ux with an LGO_U\ *n* of its own (*n* the target) and sends its
       LXU to the device's request ``cross_answer_delay_ns`` later (``cross_answer_at``). ``pm_answer_at`` is
       the time of the device's LAU or LXU.
   * - ``send_idle_command``
     - Cleared, the host sends no LDN in U0, so an idle link reaches the device's tU0RecoveryTimeout
   * - ``check_idle_commands``
     - Cleared, the LUP spacing of the device is not checked

The host counts the good device headers it receives by its own link state: ``u0_hdr_count`` in U0, and
``outside_u0_hdr_count`` and, of those, ``outside_u0_hdr_no_dl`` without DL elsewhere. A replay that the
device starts before it sees the host's TS1 arrives in Recovery and is dropped.

Set ``expect_clean_rx`` to 0 when the PHY models corrupt words toward the host, so that lost link commands
lead to Recovery without being flagged.

Three tasks of ``u_link`` set the time between a link command and the host's Recovery exactly. Each waits
until nothing is queued, puts one link command on the wire, then the given number of idle symbols, and
requests Recovery, so the TS1 sequence starts at the next block boundary after the idle symbols.
``u_line.tx_mark_at`` and ``u_line.tx_os_start_at`` record when the link command left and when the ordered
sets began.

.. list-table::
   :header-rows: 1

   * - Task (``u_link``)
     - Link command
   * - ``credit_then_recovery(type, idle_symbols)``
     - An LCRD_x of the Type beyond the advertised credits. ``advertised_credits`` grows by one.
   * - ``lbad_then_recovery(idle_symbols)``
     - LBAD, after which the host waits for LRTY until Recovery
   * - ``link_command_then_recovery(info, idle_symbols)``
     - Any 11-bit link command

``lud_pipe_phy_model`` corrupts symbol 0 of the next ``rx_os_corrupt_once`` ordered-set blocks toward the
device at Gen 2 (``rx_os_corruptions`` counts them), so that a SKP, TS1 or TS2 arrives damaged.

Wire checks
~~~~~~~~~~~

The host parses every symbol the device sends, whatever its own link state, and applies three checks while
``check_wire`` and ``expect_clean_rx`` are set.

* A header packet or DP that is cut by an ordered set (TS1, TS2, SYNC and the like) is a violation, because
  Recovery waits for DPPEND or DPPABORT. A SKP ordered set is not a cut, because at Gen 2 it follows every
  40th block and falls inside packets by design (:doc:`units/lane`). Electrical idle is not a cut either.
* A device header with a bad CRC-5 or CRC-16, or a DPP with a bad CRC-32, is a violation when no fault was
  injected toward the host. An idle symbol or a gap inside a packet shows up this way, because the Gen 2
  idle symbol is a data byte.
* A header that was sent before a Recovery and not accepted by the host (lost, corrupted, ignored after
  LBAD or arriving while the host was in Recovery) must come back with DL set, unless it is a DPH.

``wire_hdr_count`` and ``wire_dph_count`` count the device headers with good CRCs on the wire, and
``wire_hdr_at_ts1`` and ``wire_dph_at_ts1`` hold both counts at the first TS1 after entry to U0.
``device_recoveries`` and ``device_recovery_at`` count and time the Recoveries that the device started (a TS1
from the device while the host is in U0). ``last_hdr_at``, ``last_dph_at``, ``last_dpp_start_at`` and
``last_dpp_end_at`` are the times at which the host received them.

Lanes
~~~~~

During Polling.LFPS and the TSEQ, TS1 and TS2 steps the host transmits on every lane it offers and decodes
ordered sets from lane 0 alone. Every lane also has a descrambler of its own that reads symbol 5 of each TS1
and TS2. The host fills symbol 5 as :doc:`units/ltssm` gives it (bit 0 the logical lane, bit 1 set once its
lane 1 has received eight sets marked as lane 1, counted from Polling.LFPS or Recovery). After the TS2 step
it uses two lanes when it offers two (``u_link.host_lanes``), its lane 1 has received those eight sets, and
the last TS2 on lane 0 has bit 1 set, and one lane otherwise. ``u_line.link_config_auto`` cleared sends
``u_line.tx_link_config`` instead. With one lane it puts lane 1 in electrical idle. Its credit limit, and the credits it
advertises, follow the lane count (7 at Gen 2x2, 4 at Gen 2x1), and ``u_link.negotiated_lanes`` holds the
result. Received data over two lanes starts at the SDS that both lanes hold at their heads, which absorbs
any skew the PHY models add. Recovery keeps the lane count and decodes its ordered sets from lane 0. The
receiver goes down to lane 0 only at the device's first ordered set other than SKP after the host enters
Recovery, because the device finishes on both lanes the packet it is sending when the host's TS1 arrive.

If lane 1 falls into electrical idle while two-lane data is received, the host drops the data, decodes lane
0's ordered sets again and enters Recovery (``u_line.lane_losses``). An LFPS burst from the device while the
host is in U0 or Recovery means that the device has gone back to Polling. The host then trains again from
Polling.LFPS and counts it in ``u_link.retrains``. The link runs exactly one training or Recovery at a time.
A Recovery that is due waits for a training under way to end, and a retrain waits for both.

Power states
~~~~~~~~~~~~

The host follows the LGO_Ux, LAU, LXU and LPMA exchange of USB 3.2 section 7.2.4.2 with PM_LC_TIMER (3 us)
and PM_ENTRY_TIMER (6 us). No header leaves it between its LGO_Ux and the answer, or between its LAU and
the entry. In U1, U2 and U3 its transmitters are in electrical idle. An LFPS burst from the device in U1, U2
or U3 is answered with host LFPS after ``lfps_response_ns`` (500 ns), held while the device's lasts and for
at least the least burst of the state, and both then go through Recovery.

.. list-table::
   :header-rows: 1

   * - Knob or result (``u_link``)
     - Meaning
   * - ``no_lfps_response_ns[3]``, ``exit_burst_min_ns[3]``
     - tNoLFPSResponseTimeout (2 ms, 2 ms, 10 ms) and the least exit burst (600 ns, 80 us, 80 us) for U1, U2
       and U3.
   * - ``lgo_before_advertisement``, ``lgo_on_header_start``, ``lgo_on_header_accept``
     - Target of one LGO_Ux sent ahead of the host's advertisement, as soon as a header from the device
       starts, or when a header from the device is accepted and before its LGOOD_n.
   * - ``lgo_sent``, ``lgo_received``, ``lau_received``, ``lxu_received``, ``lpma_received``, ``lau_sent``,
       ``lxu_sent``, ``ux_entries[3]``
     - Power-management link commands and entries.
   * - ``exits_by_host``, ``exits_by_device``, ``exit_started_at``, ``exit_done_at``,
       ``device_lfps_width``
     - Exits, the time from the first exit LFPS of either side to U0 with both advertisements sent, and
       the length of the device's last exit burst. ``exit_done_at`` is zero until that U0 is reached.

The LFPS times come from USB 3.2 section 6.9. The device's answer to a host exit is flagged only when it is
missing after tNoLFPSResponseTimeout.

Isochronous transfers
~~~~~~~~~~~~~~~~~~~~~

Once a test calls ``start_itps``, the host sends one ITP per bus interval of 125 us while its link is in U0,
and none in U1, U2 or U3 or in Recovery. Its bus intervals count from the time of that call. The ITP is queued
at the boundary, or up to ``itp_jitter_ns`` after it, and is stamped as it goes on the wire, so its Delta is
the time from the boundary to its first symbol. A replayed ITP keeps its stamp and carries DL. A first send
carries DL when a Type 1 header is still unacknowledged, as part 1 section 1.2 item 3 of the first reference
document sets it. The values below come from the published USB 3.2 specification, because the stored copy
of its text that was searched gave only the ITP layout of section 8.7 (from a secondary source) and none of
section 8.12.6.

.. list-table::
   :header-rows: 1

   * - Item
     - Value in the host model
   * - ITP (USB 3.2 section 8.7)
     - Type 01100b. Bus Interval Counter in bits 18:5 (125 us intervals, wrapping after 3FFFh), Delta in bits
       31:19 in units of tIsochTimestampGranularity (8 high-speed bit times, 16.67 ns), Bus Interval
       Adjustment Control in bits 45:32 (always 0). No device address and no answer.
   * - PING and PING_RESPONSE (USB 3.2 sections 8.5.7 and 8.5.8)
     - TP subtypes 7 and 8. PING carries the endpoint number and direction of an isochronous endpoint.
   * - Isochronous DP (USB 3.2 sections 8.6 and 8.12.6)
     - Transfer Type 101b, Type 1 at Gen 2. The Last Packet Flag is bit 38, where other DPs carry End of
       Burst. Sequence numbers start at 0 in every service interval and wrap modulo 32.
   * - Packets per service interval
     - At most (MAX_BURST + 1) x (MULT + 1), 16 x 3 = 48 packets of 1,024 bytes in the tests.

.. list-table::
   :header-rows: 1

   * - Task
     - Action
   * - ``start_itps(input int first_interval)``
     - Starts the ITPs, with ``first_interval`` as the Bus Interval Counter of the current bus interval. The
       tests start at 3FF0h, so every run crosses the wrap. ``bus_interval()`` and
       ``wait_interval(interval)`` read and wait for the host's bus interval (a count that does not wrap).
   * - ``iso_in_interval(input int ep, input int packets, input int max_burst, input int buf_off, output
       int bytes, output int status)``
     - Sends an ACK TP with sequence number 0 and NumP up to ``max_burst``, and one more ACK TP from the next
       sequence number each time all DPs asked for have arrived, up to ``packets``. It takes DPs until one
       carries the Last Packet Flag. It flags a DP with the wrong sequence number, Transfer Type or length,
       a DP past NumP, a short DP without the flag, the flag missing on packet ``packets``, and any TP in
       answer. A DPP with a bad CRC-32 is counted in ``iso_bad_dpps`` and not retried. Nothing is
       acknowledged.
   * - ``iso_out_interval(input int ep, input int len, input int buf_off, input int corrupt_packet, output
       int status)``
     - Sends ``len`` bytes (one zero-length DP for 0) numbered from 0, with the Last Packet Flag on the last
       DP, and expects no answer. With ``corrupt_packet`` of 0 or more, that DP leaves with a bad CRC-32.
   * - ``iso_skip_interval(input int pipe)``
     - Logs an interval that the host leaves out on the pipe.
   * - ``check_iso_out_quiet(input int ep)``
     - Flags every device header that has arrived for the isochronous OUT pipe. Any device header for a
       pipe with no transfer running is flagged as well, so an answer to an OUT DP or a DP sent outside the
       host's request is always caught.
   * - ``ping(input int ep, input bit dir_in, input real timeout_ns, output realtime latency)``
     - Sends PING and returns the time to the PING_RESPONSE, or a negative value without one. A second
       PING_RESPONSE to one PING is flagged. The last answer is kept in ``ping_response_header``.

Every interval served is logged (``iso_log_*``: pipe, bus interval, bytes, packets and whether it was done,
skipped or carried a bad DPP), and every ITP sent (``u_link.itp_log_*``: bus interval, Delta, DL and time,
and ``itp_last_interval`` and ``itp_last_delta``).

Not modeled
~~~~~~~~~~~

The host runs Gen 1 on one lane only (no Gen 1x2). As loopback master it sends scrambled D0.0 but no
BRST, BERC or BCNT ordered sets, and it checks compliance patterns only at Gen 1. It does not send
Ping.LFPS in U1 or compliance patterns, send ITPs through a hub (DL from a hub's delay), move isochronous
data at Gen 1, or check the DL bit of a first send from the device. On OUT pipes with streams it selects the stream itself and does not prime, and it holds work for one OUT stream at a
time, so an ERDY naming another OUT stream is flagged.
Its Warm Reset is a single LFPS burst of the given length, with no timing check on the device's answer.
At Gen 1 the host places ordered sets and SKP words on word boundaries, and the PHY model adds or drops SKP
only in words of four, so SKP at other byte positions is not exercised toward the device.

USB 2.0 models
--------------

The USB 2.0 side of the reference model is a host port with its root-hub signalling (``lud_usb2_host``) and a
UTMI+ level 0 PHY (``lud_utmi_phy_model``) between the host and the device's UTMI+ port. Both are written from
the Universal Serial Bus Specification, Revision 2.0 (USB 2.0 below) and the UTMI+ Specification, Revision
1.0, without reference to the RTL, and they keep their own PIDs, CRCs and timings, each with its section.
``dv/tb/host.f`` lists them after the SuperSpeed host model. Packets pass between the two models through the
PHY model's byte arrays, and the line states through ports.

UTMI+ PHY model
~~~~~~~~~~~~~~~

The model takes the device's mode from ``utmi_xcvr_select`` and ``utmi_term_select``: full speed (01 and 1),
chirp (00 and 1) and high speed (00 and 0). The D+ pull-up is on while ``utmi_term_select`` is 1. The bus is
SE0, J or K, resolved from the host's drive, the device's chirp K or packet and the pull-up, and the device's
chirp current pulls the host's reset SE0 to K. At full speed ``utmi_line_state`` is the bus. At high speed it
is squelch: J while a host packet or a host chirp is on the bus and SE0 otherwise.

.. list-table::
   :header-rows: 1

   * - Direction
     - High speed
     - Full speed
   * - Host to device
     - ``utmi_rx_active`` rises 4 cycles after the SYNC starts, then one byte per cycle with
       ``utmi_rx_valid``, low for one cycle before about one byte in 16 (bit stuffing), and
       ``utmi_rx_active`` falls one cycle after the last byte.
     - One byte every 40 cycles, ``utmi_rx_active`` one byte time after the SYNC starts and an EOP of 15
       cycles.
   * - Device to host
     - ``utmi_tx_ready`` rises 4 cycles after ``utmi_tx_valid`` and is then low in about one cycle in 16.
     - ``utmi_tx_ready`` is high for one cycle in 40.

A device packet runs from the rise of ``utmi_tx_valid`` in op mode 00 to its fall, and it is queued for the
host with its speed, the start of its SYNC and the end of its EOP on the wire. Op mode 10 with
``utmi_tx_valid`` high drives the line directly and is taken every cycle: in the chirp mode data 8'h00 is the
chirp K, and outside it data 8'h00 is K and 8'hFF is J (the resume K of remote wake at full speed, Test_K and
Test_J at high speed). The model counts a violation when ``utmi_data_out`` changes while a byte waits for
``utmi_tx_ready``, when ``utmi_tx_valid`` rises while ``utmi_rx_active`` is high, when chirp data is not 8'h00
or op mode 10 data is neither 8'h00 nor 8'hFF, when a packet is sent in the chirp mode or while
``utmi_suspend_m`` is low, when ``utmi_tx_valid`` falls before the first byte is taken, when the host and the
device drive different states on the bus (the chirp K over the reset SE0 aside) and when its packet queue
overflows. A host packet sent at a speed other than the device's mode, or while ``utmi_suspend_m`` is low,
does not reach the device.

Every device packet must start on the wire within 192 bit times (400 ns) of the end of the host's EOP at high
speed (USB 2.0 section 7.1.18.2) and within 6.5 bit times (542 ns) at full speed (section 7.1.18.1), or it
is a violation. Test modes send packets with no host packet before them, so a test turns the check off with
``unsolicited_allowed``. The worst response is kept in ``worst_response_ns``. Four delays, 0 unless a test
sets them, place the PHY's own pipeline between the wire and the UTMI+ port:

.. list-table::
   :header-rows: 1

   * - Setting
     - Effect, in ``utmi_clk`` cycles
   * - ``rx_end_delay``
     - ``utmi_rx_active`` falls this long after the end of the host's EOP on the wire
   * - ``rx_start_extra``
     - ``utmi_rx_active`` rises this much later than the 4 cycles of the high-speed SYNC
   * - ``tx_start_delay``
     - the device's SYNC starts on the wire this long after the PHY samples ``utmi_tx_valid`` high
   * - ``tx_end_extra``
     - the device's EOP ends on the wire this much later than one cycle after ``utmi_tx_valid`` falls
   * - ``squelch_start_extra``, ``squelch_end_extra``
     - at high speed ``utmi_line_state`` leaves squelch this much later than one cycle after a packet starts
       on the wire, and returns to it this much later than one cycle after the packet ends

The model hands ``utmi_clk`` to the device from its own reference clock. Five cycles after
``utmi_suspend_m`` falls it stops the clock, and it starts it again ``clock_start_ns`` (10 µs) after
``utmi_suspend_m`` rises, as a UTMI+ PHY may (UTMI Specification, section 5, SuspendM). ``utmi_line_state``
stays valid with the clock stopped. The testbench's own USB 2.0 logic, the host model included, runs on the
reference clock. ``clock_stops`` counts the stops.

Three settings act on the next host packet: ``stuff_error_at`` raises ``utmi_rx_error`` for one cycle at
that byte and ends the packet there, ``corrupt_crc`` flips bit 0 of its last byte, and
``first_cycle_packet`` raises ``utmi_rx_active`` in the first cycle and delivers the packet whatever the
device's mode, for an access in the first cycle after a reset.

USB 2.0 host
~~~~~~~~~~~~

``lud_usb2_host`` runs on ``utmi_clk`` as a time base. It checks the PID check field of every device packet
and the CRC-16 residual of every data packet (USB 2.0 sections 8.3.1 and 8.3.5), builds its tokens and SOFs
with CRC-5 and its data packets with CRC-16, and keeps the data toggles of every endpoint (section 8.6). An
IN data packet with the wrong toggle is acknowledged and dropped. After a NAK or NYET on an OUT at high
speed the next transaction starts with PING (section 8.5.1). A NAK is retried after 2 µs, and three
transaction errors in a row (no answer within the turnaround time, or a bad CRC-16) end a transfer with
status 2. The turnaround time runs from the end of the host's packet to the start of the device's SYNC: 816
bit times at high speed and 18 at full speed (section 7.1.19), plus 100 ns and 700 ns for the PHY model's
own delays.

The device's own turnaround at high speed is measured on the wire. A device that waits for the host's
handshake after its data packet, or for the host's data packet after a token, must not give up before 736
bit times and must have given up by 816 (section 7.1.19.2), counted from the end of the EOP to the start of
the SYNC, which the PHY model records for every packet (``host_packet_start``, ``host_packet_end``,
``device_end``). With ``turnaround_count`` set, the host starts each handshake to an IN data packet and each
OUT data packet after the next delay of ``turnaround_bits``, and judges whether the device took the packet:
an OUT data packet was taken if the device answered it, and a handshake was taken if the next data packet of
the endpoint carries the next toggle and missed if it repeats the old one. After the last packet of a
transfer the host sends INs until the old packet comes again or eight NAKs have passed. A packet taken after
more than 816 bit times, or missed after less than 736, is a violation, judged to half a bit time
because the model's clock period of 16.667 ns makes 102 cycles 816.02 bit times. The longest delay taken and the
shortest missed are kept for each kind (``data_taken_bits``, ``data_missed_bits``,
``handshake_taken_bits``, ``handshake_missed_bits``). A packet that follows a miss is sent at once, so
the sweep never reaches the error limit. The delays are whole ``utmi_clk`` cycles (8 bit times) after the
end of the EOP, because both models run on the PHY's reference clock. SOFs are sent every 125 µs at high speed and every 1 ms at full speed with the frame number
counting milliseconds (section 8.4.3), and a transaction holds the bus so that an SOF waits for its end.
Every IN data packet that the host accepts is noted in the header scoreboard (``note_usb2_ack``), so the
DMA scoreboard checks at USB 2.0 too that no IN descriptor completes before the ACK of its last packet.

Every packet that the device ends on the bus is also checked as the PHY model records it, whether or not a
transaction takes it: the PID check field, one byte for a handshake, and the CRC-16 residual for every other
packet, test packets included. A packet that is cut short or damaged is a violation (``device_packets_broken``).
A packet during which ``utmi_rst`` or ``core_rst`` was asserted is not judged, and ``check_device_packets``
turns the check off. With ``ack_withhold_period`` set to *N*, every *N*-th IN data packet with the expected
toggle is left without a handshake, so the device must send it again (``acks_withheld`` counts them).

.. list-table::
   :header-rows: 1

   * - Task
     - Action
   * - ``wait_attach(timeout_ns, ok)``
     - Waits for the pull-up to hold the idle bus at J for 100 µs.
   * - ``bus_reset(hs_capable, from_high_speed, may_leave, ok)``
     - The reset and high-speed detection handshake below. ``high_speed`` gives the outcome.
   * - ``control_read``, ``control_write``
     - SETUP, data stage of up to 64-byte packets, and status stage (section 8.5.3).
   * - ``bulk_out``, ``bulk_in``
     - 512-byte packets at high speed and 64-byte packets at full speed, from and to ``host_mem``.
   * - ``stop_traffic``
     - No transaction and no SOF starts until the next reset.

The reset follows USB 2.0 section 7.1.7.5. The host drives SE0 and waits for the device's chirp K, which it
takes once it has lasted 2.5 µs (TFILT), within 7 ms of the start of the reset (TUCHEND), or 11 ms from the
high-speed state, where the device sees the reset only after its revert time. The chirp must last TUCH
(1 ms) shortened by the timer shift. A high-speed host starts K-J pairs of 50 µs each (TDCHBIT) 20 µs after
the chirp ends and sends them until the device has switched to its high-speed terminations, at least five
pairs, and until the reset is 100 µs (TDCHSE0) from its end, then holds SE0 for those 100 µs. The device
must switch within 500 µs (TWTHS) of the third pair and not before it. A full-speed host ignores the chirp
and holds SE0 until 2.51 ms after it ends (the longest TWTFS). A reset lasts at least TDRST (10 ms) shortened
by the timer shift. With ``may_leave`` set, a device that drops both its pull-up and its terminations ends the
reset without error, as it does when SuperSpeed takes over.

The scaled timers of the hs chapter must stay longer than the SOF interval, or the device reverts or
suspends between SOFs. The USB 2.0 tests therefore set ``CTRL.TIMER_SHIFT`` to 4 for high speed (3.05 ms
becomes 190 µs against the 125 µs microframe) and to 1 for full speed (1.5 ms against the 1 ms frame),
whatever ``+TIMER_SHIFT`` gives, and hand the same shift to both host models.

Suspend, resume and remote wake follow USB 2.0 sections 7.1.7.6 and 7.1.7.7. ``suspend_bus`` stops the SOFs
and notes when the bus went idle. ``resume_bus(k_ns, was_high_speed, ok)`` drives K for ``k_ns``, then the SE0
of a low-speed EOP (two low-speed bit times), lets go of the bus, and one low-speed bit time later requires a
device that was at high speed to be at high speed again, after which SOFs start at once.
``answer_remote_wake(timeout_ns, from_l1, was_high_speed, ok)`` waits for the device's K (``device_k`` from
the PHY model with the bus at K), joins in with the host's own K once the device's has lasted TFILT, holds it
for TDRSMDN (20 ms), or TL1HubDrvResume (60 µs) in L1, and ends it with the same EOP. The host's own resume
from L1 lasts the BESL time of the LPM token (``besl_ns``: 125, 150, 200, 300, 400 and 500 µs for BESL 0 to
5, then 1 ms to 10 ms in steps of 1 ms), as the errata of the LPM addendum defines BESL. It reports a violation
when the device's K starts less than TWTRSM (5 ms) after the bus went idle, or TL1Residency (50 µs) after
the LPM ACK, and when it lasts less than TDRSMUP's 1 ms or more than its 15 ms, or in L1 outside the 50 µs
to 3 ms of TL1DevDrvResume. Lower bounds of the millisecond timers are divided by 2 to the power of the timer
shift, as the device divides its own timers, and the 15 ms bound is not. ``expect_no_remote_wake`` requires
no K and no chirp from the device for a given time.

``lpm_transaction(besl, remote_wake, result)`` sends the EXT token (PID byte F0) to endpoint 0, then the LPM
extended token of the USB 2.0 Link Power Management Addendum: the SubPID byte C3 (0011b) and 11 bits of
attributes with their CRC-5, bLinkState 0001b (L1) in bits [3:0], BESL in [7:4] and bRemoteWake in [8]. The
result is the device's handshake or a timeout, and an ACK stops the SOFs. The values of TL1Residency,
TL1HubDrvResume, TL1DevDrvResume and TL1HubReflect were not found in the stored text of the addendum and are
taken as stated here.

``iso_in_frame`` sends up to the given number of IN tokens in one (micro)frame and takes no handshake. The
PIDs must count down to DATA0 (DATA2, DATA1, DATA0 for three packets, DATA1, DATA0 for two, DATA0 for one, and
DATA0 at full speed, USB 2.0 sections 5.9.2 and 8.5.5), and the host stops after DATA0. A handshake or a
timeout in place of data is counted (``iso_handshakes``, ``iso_no_response``), and so is a zero-length packet
(``iso_zero_length``). ``iso_out_frame`` sends MDATA before the last packet of a high-bandwidth microframe and
DATA0, DATA1 or DATA2 on the last for one, two or three packets, and any answer from the device is a
violation. ``wait_next_sof`` returns after the next SOF, and ``ping_transaction`` and ``in_token_answer`` send
one PING or IN token and return what came back. With ``handshake_delay_ns`` set, the host's ACK to an IN data
packet starts that long after the end of the device's EOP on the wire.

Two monitors run all the time: a device chirp K while the host is not resetting the bus is a violation, and
with ``watch_detach`` set, a drop of both the pull-up and the high-speed terminations that the host cannot
see as a disconnect is a violation, while one that it can see counts in ``detaches``. A full-speed host sees
a drop of at least TDDIS (2.5 µs), and a high-speed host only a drop that spans the EOP of one of its SOFs,
where its envelope detector looks for the terminations (section 7.1.7.3).

Not modeled at USB 2.0: split transactions, the high-speed disconnect detector (the host reads the pull-up
and terminations directly) and the PHY's own bit stuffing (gaps are drawn at random). The attach debounce
TATTDB (100 ms, section 7.1.7.3) is cut to 100 µs, because no device timer depends on it.

Testbench
---------

The top-level testbench ``lud_tb_top`` instantiates ``lud_top`` with the models around it and runs one test,
named by ``+TEST``, from power-on. Every model and scoreboard counts its own errors, and ``finish_test`` adds
them up and prints one result line, ``PASS`` *test* ``seed`` *n* or ``FAIL`` *test* ``seed`` *n*``:`` *count*
``errors``. Nothing in the testbench stops the simulator before that line. A test that overruns the core-cycle
watchdog (2,000,000 cycles unless the test sets more, or ``+WATCHDOG``) is failed and finished the same way.
So is a run in which ``pipe_clk`` has had no edge for 10 us while ``reset_pipe`` holds ``pipe_rst``, because
the reset is released on a ``pipe_clk`` edge and could never end.

Structure
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Role
   * - ``u_dut``
     - ``lud_top``
     - The x1 build (``LANES`` = 1) by default.
   * - ``g_phy[l].u_phy``
     - ``lud_pipe_phy_model``
     - One per lane. Lane 0 generates ``pipe_clk``.
   * - ``u_host``
     - ``lud_host_bfm``
     - The host reference model described above.
   * - ``u_mem``
     - ``lud_axi_mem_bfm``
     - AXI4 memory with per-direction latency, random ready and valid backpressure, error ranges and read
       stalls. ``set_read_spread`` adds up to the given number of cycles to each read burst's latency, drawn
       per burst, with data still returned in order per ID. ``watch_reads_of`` counts the read bursts that
       touch an address range (``watch_reads``, and the cycle of the first in ``watch_first_cycle``). It checks the AXI rules of :doc:`interface` (burst size, 4 KiB boundary, outstanding limits,
       IDs) and counts outstanding peaks and partial-strobe beats. Per ID it counts requests and
       outstanding transactions and keeps the cycles of the last request and the last response.
   * - ``u_sw``
     - ``lud_apb_sw``
     - The software: APB accesses, endpoint set-up and commands, descriptor rings and the event ring, which
       it drains on the interrupt. It checks ``apb_pready`` and ``apb_pslverr`` against the register rules.
   * - ``u_pwr``
     - ``lud_pwr_ctrl_model``
     - Answers ``pwr_req`` with ``pwr_ack`` after a random delay and checks that the clamped outputs are idle
       while ``pwr_retain`` is asserted. Retention dropped before the supply returns is an error, except
       during ``core_rst``, which resets the domain.
   * - ``u_toggle``
     - ``lud_toggle_counter``
     - Counts the edges of every gated clock of ``lud_top``.
   * - ``u_hdr_scoreboard``
     - ``lud_hdr_scoreboard``
     - Compares every header that ``prot`` pops with the headers the host sent for the first time, in
       order, and records when each IN packet was acknowledged.
   * - ``u_dma_scoreboard``
     - ``lud_dma_scoreboard``
     - Checks that every payload byte reaches memory once, in descriptor order per endpoint, that nothing is
       written outside the posted buffers, that events arrive in descriptor order, and that no IN descriptor
       completes before the ACK of its last packet. On an isochronous endpoint, which the host never
       acknowledges, it keeps the bus interval, VALID bit, code and residue of each transfer event and every
       ``EVT_ISO`` event instead, and the tests judge them against the host's log.
   * - ``u_account``
     - ``lud_tx_account``
     - Classifies every symbol that the device transmits on its PIPE lanes during an IN transfer (see
       `Transmit account`_).

Payload bytes are a function of the seed, the endpoint and the byte offset (``payload_byte`` in
``lud_tb_pkg``), so the scoreboards and the host check data without storing an expected copy. Each test
starts with ``power_on``, which holds every domain in reset for a random number of its own cycles and then
releases the models. ``bring_up`` then starts the software with ``CTRL.RUN`` and trains the link with the
host.

Training is shortened with ``CTRL.TIMER_SHIFT``. The testbench writes the shift given by ``+TIMER_SHIFT``
(default 8) into CTRL and calls ``u_host.u_link.set_timer_shift`` with the same value, so both sides send
256 TSEQ instead of 65,536. The LFPS part of Polling is not scaled and takes about 400 µs, so the largest
shift accepted is 9 (Polling.LFPS then times out after 703 µs). ``+TIMER_SHIFT=0`` runs training at full
length.

Transmit account
~~~~~~~~~~~~~~~~

``lud_tx_account`` explains an IN throughput figure. It watches the transmit half of ``lane`` on
``pipe_clk``, before the scrambler, and puts every symbol slot of every lane in use into exactly one class.
A slot is one symbol of one lane in one PIPE cycle, so a PIPE cycle of the x2 build at Gen 2x2 has eight.
``host_bulk_in`` starts the account when it starts the host's transfer and stops it when the host has
received the last byte, so the account covers the same interval as the figure. The x2 and x1 IN bulk runs
(``bulk_throughput`` and ``test_x2_bulk_concurrent``) print the table after the figure, one line per class.

Packet symbols are found by following the Gen 2 framing from each start symbol. A header packet takes 20
symbols and a link command 8. A DPH takes 28 symbols up to its DPP, whose length is read from the length
field, and the DPP is followed by 8 symbols of CRC-32 and end framing. Any other symbol outside a packet
that is not the idle symbol is counted as not parsed.

.. list-table::
   :header-rows: 1

   * - Class
     - Symbols counted
   * - payload
     - DPP data bytes.
   * - packet framing and headers
     - Framing, header, CRC-16, link control word and length fields of header packets and DPHs, and the
       CRC-32 and end framing of DPPs.
   * - link commands
     - Link commands with their framing.
   * - SKP ordered sets
     - Blocks that carry a SKP ordered set.
   * - other ordered sets
     - Blocks of any other ordered set (SYNC, SDS, training sets).
   * - TxDataValid low
     - Cycles in which ``pipe_tx_data_valid`` is low, one in 33 at Gen 2.
   * - idle, lane's second queued entry
     - An idle block sent because the next entry starts a packet and no second entry is queued behind it.
   * - idle, ltx waits for the DP from pbuf
     - ltx has committed a DP and waits for its first words from the ``pbuf`` link read port, or its DPP
       data has run dry.
   * - idle, remote credit
     - A header waits in ltx because its Type has no remote credit.
   * - idle, no DP queued, dma descriptor
     - The host has asked for DPs on an endpoint that has none queued in ``pbuf``, and ``dma`` has no
       IN service running or is waiting for a descriptor.
   * - idle, no DP queued, dma data
     - As above, while ``dma`` is reading the payload.
   * - idle, link layer pipeline
     - A header is on its way from ``prot`` through ltx.
   * - idle, no request from the host
     - None of the above. No endpoint has a DP requested by the host.
   * - not parsed
     - Symbols the framing does not explain, and any slot while the link is not at Gen 2.

An idle symbol reaches the wire some cycles after ltx stopped feeding ``lane``, so it is charged to the
state of ltx and the units behind it in the last core cycle in which ltx offered ``lane`` no symbol while
``lane`` could take one. The lane's own wait for a second entry is decided on ``pipe_clk`` and goes first.
The report fails the test if the classes do not add up to four slots per lane and cycle, if any symbol is
not parsed, or if the payload counted on the wire differs from the bytes the transfer moved.

Running
~~~~~~~

The targets are in ``dv/Makefile.dv``, included by the top ``Makefile``. ``BUILD`` sets the output folder
and ``DV_JOBS`` the parallel jobs of the Verilator build (``nproc`` by default).

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``make dv-build-verilator``
     - Verilator 5.052 build of the x1 RTL with every bound checker, ``--timing --assert --x-initial unique``.
   * - ``make dv-build-verilator-x2``
     - The same build of the x2 RTL (``lud_x2.f``, ``LANES`` of 2) in ``build/dv_x2``.
   * - ``make dv-build-icarus``
     - Yosys netlist of ``lud_top`` (``read_slang``, ``proc``) and the Icarus 13 build against it.
   * - ``make dv-run DV_SIM=verilator TEST=test_train``
     - One test in one model (``verilator``, ``verilator_link``, ``verilator_phy``, ``verilator_x2`` or ``icarus``). ``DV_SEED`` sets the seed.
   * - ``make test``
     - Every unit testbench at its CI length and the CI list below, with one ``PASS`` or ``FAIL`` line per
       run and a final *n* ``passed,`` *n* ``failed`` line. It fails on any failure not in the known-failing
       list.
   * - ``make dv-test``, ``make dv-test-full``
     - The top-level CI list, or every top-level test in Verilator and the Icarus list, in the same form.
       ``dv-test-full`` runs each test once per seed of ``SEEDS`` (``SEEDS="1 2 3 4"``, 1 by default),
       and the CI list always runs on ``DV_SEED`` (1).
   * - ``make test-full``
     - Every unit testbench at full length and every top-level test.
   * - ``make netlist-test``
     - The ASAP7 netlist of ``make synth`` (x2 build) in Icarus 13, outside CI. It runs ``make synth`` first
       if the netlist is missing. See Netlist simulation below.
   * - ``make netlist-test-verilator``
     - The same netlist, cell models and tests in Verilator, outside CI. It needs the netlist of
       ``make synth`` and does not start synthesis. See Netlist simulation below.
   * - ``make unit-netlist-test``
     - Top-level tests of the x1 build in Verilator with one unit synthesized alone in place of its RTL,
       outside CI. ``NETLIST_UNIT`` names the units. See Netlist simulation below.
   * - ``make unit-netlist-equiv``
     - Sequential equivalence of each ``NETLIST_UNIT``'s RTL and its netlist from ``make unit-netlist-test``,
       outside CI. See Netlist simulation below.

The top-level tests are compiled into one Verilator model per area, because the front end of Verilator
takes time that grows faster than the number of tests in one model (about 27 processor minutes with every
test in one model, against about one minute with the base tests alone). The base and data-path tests run
on ``verilator`` (``build/dv``), the link-layer error tests on ``verilator_link`` (``build/dv_link``), the
lane and power tests of the x1 build on ``verilator_phy`` (``build/dv_phy``) and the lane and link tests
of the x2 build on ``verilator_x2`` (``build/dv_x2``). Each area has its own lists in ``dv/tests/lists.mk``, each model
is built once and only when a list being run names one of its tests, and every test runs from it with
plusargs. The Icarus model holds every test. Verilator runs are started with
``+verilator+rand+reset+2`` and the seed, so every flop starts from a random value that the seed fixes. Runs
are made in parallel, one per job, and each is killed after ``DV_RUN_TIMEOUT`` seconds (1,800). A run is
named by its model, test and seed, and its log (``logs/verilator.``\ *test*\ ``.seed``\ *n*\ ``.log``) and status
line (``PASS verilator`` *test* ``seed`` *n*) carry the seed. A run passes only if the simulator exits with
status 0 and the log has the test's ``PASS`` line for that seed, so a crash, a time-out or a failed assertion
of a bound checker is counted as failed. ``DV_PLUSARGS`` passes extra plusargs to
every run, for example ``+TIMER_SHIFT=0``.

Test plan
~~~~~~~~~

Every test runs on the x1 build at Gen 2x1 with seed 1 unless the list says otherwise. On the x1 build the
host offers two lanes and trains one. The rows of
:doc:`design_review` that a test covers are named by their identifier.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``test_power_on``
     - Power-on from X (Icarus) or random flop values (Verilator). Every control output is known and at its
       reset value, the registers read their reset values, and CTRL.RUN leads to receiver detection and the
       first LFPS burst in Polling.LFPS.
     - reset values of the interface chapter, the netlist check of a release
   * - ``test_train``
     - Training to U0 at Gen 2 with the LMP exchange, STATUS speed and lane count, and one link-change event.
       No Recovery.
     - link training, first LMPs
   * - ``test_enumerate``
     - GET_DESCRIPTOR, SET_ADDRESS, SET_CONFIGURATION and GET_DESCRIPTOR at the new address, with the setup
       events checked byte for byte and the status stage released by ``CTRL_STATUS``.
     - control transfers, EP_CMD code 6
   * - ``test_bulk_out_short``, ``test_bulk_in_short``
     - 64 KiB each way with 1 µs AXI latency and 80% ready and valid. Data and order only.
     - first invariant, payload invariant
   * - ``test_bulk_out_1m``, ``test_bulk_in_1m``
     - 1 MiB one way in 32 KiB descriptors, 1 µs latency, random backpressure. Payload must reach 90% of
       data-valid capacity. Cover points: event ring wrap, 16 reads outstanding (IN), and 16 writes
       outstanding (OUT) on the x2 build only. At Gen 2x1 ``dma`` drains each packet as it is committed and
       the writes in flight stay below 16 (see :doc:`units/dma`).
     - bulk throughput target, DR-13
   * - ``test_out_write_window``
     - 8 KiB OUT received into ``pbuf`` before its descriptor is posted, 1 µs latency, random backpressure.
       Cover point: 16 writes outstanding.
     - AXI write window
   * - ``test_credit_one``
     - The host advertises one credit of each Type. IN, OUT and a 3,000-byte IN run through it.
     - DR-9, credit invariant
   * - ``test_prot_busy_out``
     - 256 KiB OUT on EP1 and, at the same time, 64 KiB IN on EP2, while the host withholds its credits
       for 3 µs of every 5 µs.
     - DR-7
   * - ``test_axi_gaps``
     - Read data in one cycle of four, writes accepted in one of two, buffers at odd addresses, IN packets
       that span two descriptors. Cover point: a payload beat with partial strobes.
     - DR-12, scatter-gather
   * - ``test_cut_through_underrun``
     - CTRL.CUT_THROUGH 2, reads stalled for 3,000 cycles after three beats of an IN packet. The DPP must end
       in DPPABORT with no Recovery, and the packet is sent again.
     - DR-8 (Gen 2)
   * - ``test_axi_error_in``
     - SLVERR on IN payload reads. STALL to the host, one endpoint-error event naming the descriptor, EP
       halted, then CLEAR_HALT and a good transfer.
     - AXI error handling
   * - ``test_reset_pipe``, ``test_reset_core``, ``test_reset_utmi``, ``test_reset_aon``
     - Each domain reset alone for 2 to 40 of its cycles during a 256 KiB OUT. Core reset: outputs clamped
       from its second cycle, first APB access after it with one wait state and reset values, then a full
       restart. Pipe reset: Rx.Detect with registers kept, then the host's own retraining after the
       device's Polling LFPS (``rejoin``), with no training started by the test. UTMI and always-on resets:
       the transfer and the power handshake are undisturbed.
     - DR-2, reset requirement
   * - ``test_random_1`` to ``test_random_3``
     - 8, 12 and 16 transfers with random direction, length, descriptor count and sizes, alignment, latency
       and backpressure. Both rings have 6 to 12 entries and every transfer takes at least a quarter of a
       ring, so the direction that gets four transfers passes its link descriptor. Descriptors are longer
       than a third of a packet, so no IN packet needs five. The last transfer is a short OUT if none came
       up. Cover points: a short OUT packet, a descriptor ring wrap, every descriptor completed.
     - payload invariant, random traffic
   * - ``test_random_mix``, ``test_random_mix_long`` (x1 lane and power model, x2 build)
     - 16 or 80 phases drawn from the seed. A phase runs up to three transfers at once on distinct pipes
       (EP0 control read or write, bulk IN and OUT on EP1 and EP2, interrupt IN on EP3 with bursts of 3) of
       0 bytes, 1 byte, a short packet, whole packets or up to 48 KiB, in 1 to 12 descriptors of at least a
       third of a packet at a random byte offset, with AXI latency of 8 to 400 cycles or 1 µs and random
       backpressure. Each phase adds one of: nothing; link faults (corrupted headers both ways, corrupted
       host DPPs, a dropped LGOOD_n or LCRD_x toward the device, a dropped device link command, or one to
       three forced Recoveries); the host's LGO_U1 or LGO_U2 (LAU when idle, LXU with a descriptor read
       held, either during traffic); U1 or U2 inside an IN answered NRDY, by the host's request or the
       device's timeout, left by the device on the post; the device's own U1 or U2 after its timeout, once
       refused at random and then accepted; U3 with or without an IN posted before it, left by host LFPS
       or ``remote_wake``. The first six phases take every kind once. During traffic the host leaves U1 or
       U2 itself after 2 to 20 µs. Each phase has a watchdog of 1,000,000 core cycles. Plusargs:
       ``+MIX_PHASES``, ``+MIX_PHASE_CYCLES``, and ``+MIX_NO_ZERO_OUT``, which draws zero-length OUT
       transfers as one byte. Checks: the header and DMA scoreboards, host data, every descriptor completed,
       LAU or LXU as stated, retention in U3, U0 at the end of every phase. The bulk OUT pipes are held open
       for the whole run, because ``bulk_out`` returns at the ACK of its last packet while duplicates sent
       after a DPP error may still be unanswered, and each late answer must be an ACK at the pipe's
       sequence number.
     - first and fifth invariants, link power, random traffic
   * - ``test_x2_train``, ``test_x2_train_flip`` (x2 build)
     - Training with ``orientation`` low and high, 2 words (6.4 ns) of receive and of transmit skew on one
       lane, the limit that :doc:`units/lane` takes as the specification's. Two lanes on both sides, STATUS.TWO_LANES, 7 credits advertised per Type, no Recovery, then
       16 KiB each way.
     - lane assignment, deskew, lane-count negotiation
   * - ``test_x2_host_x1`` (x2 build), ``test_x1_host_x2``
     - A one-lane host with no termination on its lane 1 against the x2 build, and the two-lane host against
       the x1 build. One lane, 4 credits per Type, then 16 KiB each way.
     - lane-count negotiation
   * - ``test_x2_lane_fail_polling`` (x2 build)
     - Lane 1 is cut when Polling.LFPS starts. Gen 2x1 with 4 credits, then 16 KiB each way.
     - fallback to one lane
   * - ``test_x2_lane_loss_u0`` (x2 build)
     - An 8 KiB OUT. Lane 1 is cut as soon as the host receives LGOOD_n for the last DP while its DPP is
       still leaving the host, so the device holds an acknowledged DPH that waits for its DPP and every
       other host header is acknowledged. The link returns through Polling on one lane, every header the
       host sent is delivered once and in order, and a 16 KiB IN on another endpoint completes.
     - DR-4, first invariant
   * - ``test_x2_restart_skew`` (x2 build)
     - 24 transfers of 1 to 2,048 bytes, IN and OUT in turn, each after an idle gap of 0 to 2,999 core
       cycles, so traffic restarts from an empty transmit FIFO at many phases of ``pipe_clk``. The lane
       delays (0 to 6 words, receive on one lane and transmit on the other) and the host's clock offset
       (-300 to 300 ppm) are drawn from the seed. Every byte, every header, two lanes throughout and no
       Recovery. The synchronizers inside the design cannot be varied from the testbench.
     - DR-15
   * - ``test_x2_bulk_in_1m``, ``test_x2_bulk_out_1m``, ``test_x2_bulk_short`` (x2 build)
     - As ``test_bulk_in_1m`` and ``test_bulk_out_1m`` at Gen 2x2, each at least 90% of the capacity of two
       lanes. The short run moves 64 KiB IN with skew on lane 1 and has no figure.
     - bulk throughput target at Gen 2x2
   * - ``test_x2_bulk_concurrent`` (x2 build)
     - 1 MiB IN and 1 MiB OUT on EP1 at once at Gen 2x2, in 32 KiB descriptors, with 1 µs latency and
       random backpressure. Data, order and every descriptor are checked, and no Recovery may occur. Each
       direction also carries the other's ACK TPs, so both figures are reported and held to no target.
     - DR-13
   * - ``test_x2_storage_1m`` (x2 build)
     - Storage-like traffic at Gen 2x2 with 1 µs latency and random backpressure: a bulk OUT command
       endpoint (EP1), a bulk IN status endpoint (EP2), and bulk IN (EP3) and OUT (EP4) data endpoints. Each
       of 8 rounds sends two 32-byte commands, moves 64 KiB of read data and 64 KiB of write data at once,
       and returns two 16-byte statuses, so 1 MiB of data moves in all. The buffers of consecutive rounds
       are a page apart. Streams are not used, because the block does not serve them yet. The 512 KiB that
       moves each way is printed against the capacity of one direction and held to no target.
     - DR-13, streams (later)
   * - ``test_x2_error_target_short``, ``test_x2_error_target_in_1m``, ``test_x2_error_target_out_1m``
       (x2 build)
     - As the three error-target runs below, at Gen 2x2 with 7 credits per Type. The 1 MiB runs must reach
       80% of the data-valid capacity of two lanes.
     - error target at Gen 2x2, first invariant
   * - ``test_host_lgo_u1_accept``
     - The host sends LGO_U1 with U1_ENABLE clear and nothing pending. LAU, PowerDown P1, STATUS.LINK_STATE
       U1, exit by host LFPS, EXIT_LAT_U1 not zero, then 16 KiB each way.
     - DR-19
   * - ``test_lgo_during_advertisement``
     - The host sends LGO_U1 ahead of its own advertisement. No LAU and no U1, the link ends in U0 (after
       LXU or a Recovery), then 16 KiB each way.
     - low-power invariant
   * - ``test_u1_doorbell``, ``test_u2_doorbell``
     - Bulk IN with no descriptor gets NRDY, the host's LGO_U1 or LGO_U2 is accepted, and the state holds
       for 20 us. The descriptor and doorbell then make the device exit with LFPS and send ERDY, and the
       transfer completes. AXI latency 1 us.
     - DR-1
   * - ``test_u1_entry_doorbell``
     - As ``test_u1_doorbell``, with the doorbell 20 cycles after the host's LGO_U1, so the descriptor read
       is in flight during the handshake. Either the request is refused, or U1 is left within 10 us of entry.
       ERDY and the transfer follow.
     - DR-1, DR-17
   * - ``test_u1_credit_type1_zero``
     - The host withholds credits while the device sends 4 ACKs, so its Type 1 count is zero and Type 2
       credits remain. LGO_U1 gets LXU. With the credits back, LGO_U1 gets LAU, then exit and traffic.
     - corner case of the requirements
   * - ``test_lgo_header_in_flight``, ``test_lgo_unacked_header``
     - LGO_U1 as a header from the device starts, and as one is accepted before its LGOOD_n. No LAU, and
       traffic continues.
     - low-power rules of ``lfc``
   * - ``test_u3_entry_time``
     - LGO_U3 with IN prefetch reads (1 us latency) still outstanding when the host enters U3, and STATUS
       reads back to back from the LAU until the always-on responder has answered four, so a read is open
       whenever the sequencer looks for a gap. The reads answered by ``csr`` come first. ``pwr_retain``
       within 2,000 core cycles of the host's entry, no AXI read outstanding, then no gated clock has an
       edge for 20 us, ``pipe_clk`` stopped. Also in the x2 list.
     - DR-11, U3 toggle target
   * - ``test_u3_exit``
     - U3 as above, exit by host LFPS with ``pipe_clk`` stopped, then U3 again and exit by ``remote_wake``,
       again with ``pipe_clk`` stopped. EXIT_LAT_U3 and the host's time from the first LFPS to U0 after each,
       then the IN transfer completes. Also in the x2 list.
     - DR-6
   * - ``test_apb_in_u3``
     - APB read and write in U3: PSLVERR, read data zero, the access length of U0, the write lost, and
       ``irq`` held.
     - DR-18
   * - ``test_u1_toggle``, ``test_u2_toggle``
     - The device's PowerDown must show P1 or P2 within 3 us of the host's entry (half of PM_ENTRY_TIMER,
       so an entry that waited for the timer has lost the LPMA). The count starts 200 cycles later. A 20 us
       residency with no APB traffic, in which no gated clock other than those of ``lane``, ``ltssm`` and
       ``lfc`` has an edge. Exit by host LFPS and EXIT_LAT_U1 or EXIT_LAT_U2 not zero. Also run on the x2
       build at Gen 2x2.
     - U1 and U2 toggle target
   * - ``test_reset_pipe_u1``, ``test_reset_pipe_u2``, ``test_reset_pipe_u3``
     - ``pipe_rst`` for 2 to 40 cycles in U1 or U2 (``pipe_clk`` runs in P1 and P2). ``pipe_rst`` is
       synchronized to ``pipe_clk``, which is stopped in P3, so the U3 case applies it on the first edges
       after a ``remote_wake`` exit has restarted the clock (the testbench answers the wake LFPS in place of
       the host). A CTRL read in the first cycle after the reset is answered by ``csr`` with CTRL.RUN still
       set, STATUS.LINK_STATE goes below U0 (Rx.Detect or Polling), then the host trains again and 32 KiB
       move each way.
     - DR-2, reset requirement
   * - ``test_reset_core_u1``, ``test_reset_core_u2``, ``test_reset_core_u3``
     - ``core_rst`` for 2 to 40 cycles in U1, U2 or U3, held until ``pwr_req`` and ``pwr_ack`` have both
       been high for two cycles (integration rule). Outputs clamped from the second cycle of the reset.
       ``pwr_req`` never falls in the reset, is high from the cycle after the supply is seen off, and
       ``pwr_retain`` is low from the cycle after the supply is seen on. The power-controller model checks the
       four-phase order and that the reset ends only after two powered cycles. An APB access in the first
       cycle after the reset with one wait state and reset values, then a full restart and 32 KiB each way.
     - DR-2, reset requirement
   * - ``test_reset_utmi_aon_u1``, ``test_reset_utmi_aon_u2``, ``test_reset_utmi_aon_u3``
     - In U1, U2 or U3 with an 8 KiB IN descriptor written and its doorbell held back. ``utmi_rst``, then
       ``aon_rst``, neither of which may change the host's state, the PowerDown or the power handshake. A
       STATUS read in the first cycle after the UTMI reset, while the UTMI outputs are still watched (``csr`` answers U1 or U2, the always-on
       responder answers PSLVERR with one wait state in U3), and the doorbell in the first cycle after the
       always-on reset. In U1 and U2 the doorbell makes the device exit, and the transfer completes. In U3
       the doorbell gets PSLVERR, the host's wake LFPS starts during the always-on reset and must still
       wake the link, and the doorbell rung again in U0 completes the transfer.
     - DR-2, reset requirement
   * - ``test_hot_reset_in``, ``test_hot_reset_out``
     - Hot Reset from the host in a burst of 16 on a 64 KiB descriptor, once 3 (IN) or 4 (OUT) packets have
       moved and payload reads (IN) or writes (OUT) are outstanding, with 1 µs latency. APB is read while
       the reset runs and as soon as the host is back in U0, without error. One reset event (Hot Reset, ``CC_RESET``), written after the last data response, no
       data transaction left outstanding, every enabled endpoint stopped, no transfer event for the
       descriptor in progress, no data request after the reset event. OUT: the bytes written form a prefix
       of the buffer, each written once with the host's data, no payload write issued after the host is back
       in U0 and none into the buffer after the reset. IN: the bytes the host took before the reset are the
       start of the buffer. Once quiet, no AXI channel holds VALID for 256 cycles, the memory model has
       nothing outstanding, and no APB access failed. Then SET_DEQ and 32 KiB each way.
     - Hot Reset corner case of the requirements
   * - ``test_warm_reset_in``, ``test_disconnect_in``
     - As ``test_hot_reset_in``, with a Warm Reset (host LFPS for 100 ms) or a disconnect (host terminations
       removed and transmitter idle for 60 ms) instead, both times divided by 2 to the power of the timer
       shift, and training from Polling afterwards. A Warm Reset event must give kind 2. The memory formats
       give no kind for a disconnect, so its kind is not checked.
     - USB resets of the overview
   * - ``test_warm_reset_low_power`` (x1 lane and power model, x2 build)
     - At the largest timer shift, a Warm Reset from the host in U1, then in U2, then in U3 with the
       switchable domain in retention, each followed by training from Polling. The host's LFPS lasts 100 ms
       divided by 2 to the power of the shift, and 300 µs more in U3 for the always-on wake detector, the
       power-up and the U3 exit burst, none of which is scaled. After each: one reset event of kind 2, a
       link change to Rx.Detect and the last one to U0, DEV_ADDR back at 0, the domain powered, every
       enabled endpoint stopped, then SET_DEQ and 8 KiB each way.
     - Warm Reset in U1, U2 and U3
   * - ``test_cable_pull_u0`` (x1 lane and power model, x2 build)
     - A 64 KiB IN on EP1 and a 64 KiB OUT on EP2 at once, one descriptor each, with 1 µs AXI latency and
       random backpressure. The host removes its terminations for 60 ms (scaled) once payload reads and
       writes are both outstanding, then attaches and trains. One reset event of kind 0 after the last data
       response, no data transaction outstanding, a link change to Rx.Detect and the last one to U0,
       DEV_ADDR at 0, every enabled endpoint stopped, no transfer event for either descriptor, the OUT
       bytes in memory a prefix written once with the host's data and not written again, the IN bytes at
       the host a prefix of the buffer. Then SET_DEQ and 8 KiB each way.
     - far-end termination lost in U0
   * - ``test_failed_training_short`` (x1 lane and power model, x2 build)
     - Every symbol to the device is corrupted, so training fails after Polling.LFPS. Once the device is
       back in Rx.Detect the line carries nothing until the host's attempt ends, so that the host's TS1
       cannot pass for a Warm Reset. LINK_STATE is not SS.Disabled after the first and second failures and
       is SS.Disabled after the third, with the device attached on USB 2.0 (pull-up and HS_STATUS.ATTACHED),
       link changes ending in SS.Disabled, none to U0 and no reset event. CTRL.RUN cleared drops the
       pull-up, and with RUN set again the link trains at SuperSpeed. One reset event of kind 0 (the USB
       2.0 connection ended), then 16 KiB each way. The timer shift is 6, because at the largest shift
       Polling.Idle times out in under 4 µs and the host finishes its own training first. The USB 2.0
       suspend time is scaled too, so STATUS and HS_STATUS are read and RUN is cleared as soon as the
       pull-up is seen.
     - DR-36, three failed trainings
   * - ``test_link_compliance_short`` (x1 link model, x2 build)
     - ``test_link_compliance`` at the largest timer shift, then a link change to Rx.Detect, exactly one to
       U0, no reset event (the link never reached U0 before the Warm Reset), and 8 KiB each way.
     - Compliance
   * - ``test_compliance_exit_x2`` (x2 build)
     - No LFPS from the host until Compliance, then Ping.LFPS through CP1 to CP16 and back to CP0, with
       ``pipe_rate`` at Gen 2 for CP9 to CP16 and at Gen 1 again for CP0, LINK_STATE Compliance throughout,
       and a Warm Reset. Lane 1's ``pipe_tx_elec_idle`` must not change from Compliance entry until 2,000
       core cycles after the Warm Reset has ended, and the link trains to U0.
     - Compliance, PIPE control timing
   * - ``test_x2_lane_loss_short`` (x2 build)
     - ``test_x2_lane_loss_u0``, then no reset event and at least two link changes to U0, the last one
       after the return on one lane.
     - DR-4
   * - ``test_reset_core_in``
     - Core reset of 2 to 40 cycles that starts in the access phase of an APB read, during a 256 KiB IN with
       payload reads outstanding. The read gets no answer, outputs are clamped, the first access after the
       reset has one wait state and reset values, the PIPE outputs stay in P3 and electrical idle for 200
       cycles, and no AXI request is made. Then a full restart.
     - DR-2, reset requirement
   * - ``test_axi_error_desc``
     - DECERR on the descriptor read of EP1 IN. STALL to the host, one endpoint-error event with
       ``CC_AXI_ERROR`` naming the descriptor, EP halted and not running, no transfer event, then
       CLEAR_HALT, SET_DEQ and a good transfer.
     - AXI error handling
   * - ``test_axi_error_out``
     - SLVERR on OUT payload writes from 8 KiB into a 64 KiB descriptor, 1 µs latency. Checks as above.
     - AXI error handling
   * - ``test_axi_error_desc_short`` (x1 and x2 builds)
     - DECERR on the descriptor read of EP1 IN, then SLVERR on EP1 OUT, SLVERR on EP2 IN and DECERR on EP2
       OUT. Each gives STALL to the host (on OUT also to every DP of the burst sent after the first STALL),
       one endpoint-error event with ``CC_AXI_ERROR`` naming the descriptor in progress, EP halted and not
       running, and no transfer event. While the endpoint is halted, 4 KiB move each way on the other
       endpoint number and in the other direction. EP_STATUS reads STOPPED after CLEAR_HALT and after
       SET_DEQ, and 4 KiB then move on the endpoint. The OUT data sent before the halt differs from the data
       sent after it, so a packet kept across CLEAR_HALT fails the DMA scoreboard.
     - AXI error handling
   * - ``test_axi_error_event``
     - DECERR on every event write, raised by an endpoint command. STATUS.DMA_FATAL, IRQ_STATUS.FATAL and
       ``irq`` set, EVT_ENQ stays at the failed entry, nothing outstanding, no AXI request for 5,000 cycles
       after a doorbell with work posted, and CTRL.RUN written to 0 clears DMA_FATAL.
     - AXI error handling
   * - ``test_control_data``
     - A control write with a 600-byte OUT data stage, a control read asking 2,048 bytes that gets two full
       packets and a zero-length packet, and a request with no data stage. Setup events, data and status
       stages checked.
     - control transfers
   * - ``test_in_end_of_burst``
     - The host asks for 11 packets while 5 are posted, and the rest follows the first transfer's event.
       The fifth DP must carry End of Burst (``check_end_of_burst``), and the transfer resumes after ERDY.
     - End of Burst
   * - ``test_all_endpoints``
     - Every endpoint configured and read back. A control write and read on EP0, then on each of endpoints
       1 to 15 an OUT and an IN of 3,272 to 3,790 bytes at once, with bursts of 4 and quotas of 5 pages
       (OUT, a 1,024-byte DPP may take five) and 4 pages (IN). Every endpoint writes a transfer event.
     - 32 endpoints, concurrent host transfers
   * - ``test_bulk_concurrent_short``, ``test_bulk_concurrent_1m``
     - 64 KiB or 1 MiB OUT on EP1 and IN on EP2 at once, 1 µs latency with random backpressure. Data,
       order and every descriptor checked, and each direction's payload reported against the data-valid
       capacity of one lane. The 90% target is not enforced, because it applies to one direction at a time.
     - DR-13 on the x1 build
   * - ``test_out_quota_limit``
     - OUT quotas filled to 212 pages on EP1 to EP4 (counting the quotas found after reset), IN quota 256
       on EP1. A write of one more page, on a new endpoint and by raising one, is refused with PSLVERR and
       leaves EP_CFG unchanged. A page given back is taken by another endpoint. Then 16,484 bytes IN and OUT
       on EP1 with the OUT quotas at the limit.
     - DR-22
   * - ``test_stream_basic``
     - EP2 IN and OUT with 3 streams each. A prime answered with NRDY, an ERDY naming stream 2 after its
       doorbell, stream 1 selected by the host with work posted, stream 3 selected before it has work
       (NRDY, then ERDY after the doorbell), and OUT on streams 1 and 2. Data per stream, Stream IDs in
       every DP and TP, transfer events per stream in descriptor order.
     - streams
   * - ``test_stream_switch_prefetched``
     - EP2 IN with 16 KiB posted on each of streams 1 and 2. After two packets of stream 1 the host selects
       stream 2, and returns to stream 1 when stream 2 is done. Every byte of both streams arrives once in
       its own buffer, and every descriptor completes with an event of its own stream.
     - DR-16
   * - ``test_stream_unconfigured``
     - EP2 IN with 3 streams, running after a transfer on stream 1. ACK TPs selecting stream 5 (context
       kind 0) and stream 1,024 (above the last context) must each be answered with NRDY. No ERDY names
       either within 20 µs, no event is written, the endpoint is not halted, and stream 2 then moves its
       data.
     - streams, errors
   * - ``test_stream_context_error``
     - SLVERR on the context read of stream 2, after a good transfer on stream 1. The host's selection of
       stream 2 gets NRDY or STALL and no DP. One endpoint-error event with ``CC_AXI_ERROR`` naming the
       context address, the endpoint halted, no transfer event, and STALL to the next selection.
     - streams, AXI error handling
   * - ``test_stream_empty_ring``
     - A doorbell for stream 3, whose ring holds no descriptor. No ERDY within 20 µs and no event, NRDY to
       the host's selection of stream 3, then an ERDY naming it once a transfer is posted, and the data.
     - streams, errors
   * - ``test_stream_hot_reset``
     - Hot Reset once 3 packets of a 64 KiB transfer on stream 1 have moved, so its context is dirty. The
       checks of ``test_hot_reset_in``, then no data or context request after the reset event, and no
       context written for 5,000 cycles after software sets the contexts up again. Then transfers on
       streams 2 and 1 start at the fresh rings.
     - streams, Hot Reset corner case of the requirements
   * - ``test_out_fifth_descriptor``
     - Bulk OUT on EP2 into one transfer of five descriptors of 1,417, 2, 52, 23 and 3 bytes, and DPs of
       1,024 and 473 bytes from the host. Every byte is written once with the host's data, and all five
       descriptors complete within 100,000 cycles.
     - OUT transfers over more than four descriptors
   * - ``test_out_event_ring_full``
     - An event ring of 4 entries. Twelve 1,024-byte OUT descriptors with ``ioc`` on EP1, placed 40 bytes
       off a 256-byte boundary so that each packet takes five write bursts. Software reads no event for
       20,000 cycles, checks that the ring is full, and then drains it. All twelve events arrive in order
       and every byte is written once.
     - full event ring
   * - ``test_hot_reset_in_realign``
     - Twelve rounds at a read latency of 200 to 400 cycles: a 5,000-byte descriptor on EP2 IN (quota 32)
       is rung, the host sends Hot Reset 0 to 700 cycles later, and after the reset event both rings are
       set again and the host reads a 2 to 4 KiB transfer of EP1 IN (quota 16). Every round must deliver
       EP1's bytes, and the number of failed rounds is printed.
     - read data discarded at a reset
   * - ``test_stream_hot_reset_realign``
     - As ``test_hot_reset_in_realign`` between two streams of EP2 IN: each round stream 1 gets a 5,000-byte
       descriptor that the device starts reading on its own, the Hot Reset cuts it, and after a new context
       array, a 2 to 4 KiB transfer on stream 2 and the host's prime the host must get stream 2's bytes.
     - read data discarded at a reset, streams
   * - ``test_in_set_deq_prefetched``
     - A 4 KiB descriptor on EP4 IN is read into the packet buffer, then STOP, SET_DEQ to a new ring and a
       3,000-byte descriptor there. The host asks for three packets and gets the new bytes, and its next
       request is answered NRDY. No event names the dropped descriptor.
     - SET_DEQ dropping prefetched packets
   * - ``test_stream_set_deq_prefetched``
     - As ``test_in_set_deq_prefetched`` on stream 1 of an endpoint with streams, with SET_DEQ loading a
       new context array. After the doorbell for stream 1 of the new array and the host's prime, the ERDY
       names stream 1 and the host gets its new bytes.
     - streams, SET_DEQ dropping prefetched packets
   * - ``test_in_clear_halt_burst``
     - Bulk IN with a burst of 8 and a 16 KiB descriptor in the packet buffer. The host asks for 8 packets
       and takes 2, HALT follows, the DPs already on their way are taken, and the next ACK TP gets STALL.
       After CLEAR_HALT and SET_DEQ to a new ring the host reads 5,000 bytes from sequence number 0.
     - CLEAR_HALT with burst credits left
   * - ``test_in_halt_granted_command``, ``test_in_halt_granted_slverr`` (x2 build)
     - Bulk IN EP5 at Gen 2x2 with CUT_THROUGH 1, MaxPacket 1,024, a burst of 8 and one 8,192-byte descriptor
       with IOC per round, at a read latency of 100 cycles. The host takes DPs 0 to 2 with ACK TP seq 0 NumP
       3, then sends ACK TP seq 3 NumP 5 with Retry clear. In the command test packet 3 is in the packet
       buffer and HALT is written 32 to 50 core cycles after that ACK TP, one round per cycle, in two passes.
       In the SLVERR test read data stops for 4,000 cycles after the first 256-byte burst of packet 3, the
       first beat of its second burst returns SLVERR, and the ACK TP is sent 50 to 60 cycles before read data
       resumes, in three passes. The line clock drifts against ``core_clk``, so each pass meets the ACK TP at
       other phases. Every round the ACK TP must be answered within 10 us with a DP, NRDY or STALL, and DPs
       already sent must be followed by STALL for the next ACK TP. The sweep stops at the first round without
       an answer.
     - halt with credits granted
   * - ``test_fatal_run_restart``
     - After one good IN transfer on EP4, an event write is answered SLVERR. A 2,000-byte descriptor is
       posted and rung while the DMA is fatal, STOP is written to EP0 OUT, EP0 IN and EP4, CTRL.RUN is
       cleared, the event ring is programmed again and RUN is set. After training, the reset event and the
       STOP completions, SET_DEQ, a 4,500-byte descriptor and its doorbell. No read of the old buffer may
       be issued, and the host gets the new bytes.
     - DMA_FATAL, RUN 0 as a disconnect
   * - ``test_stream_resume_after_brief``
     - Streams 1 to 3 on EP4 IN with a burst of 8 and 1 µs of AXI latency, each with one 6 to 7 KiB
       transfer. The host primes, takes 2 packets of stream 1 and answers with NumP 0, then selects stream
       2 and reads it and at once selects stream 3 and reads it, and primes again. The rest of stream 1
       must start at its third packet.
     - stream rewind
   * - ``test_stream_erdy_after_end``
     - Streams on EP1 IN with a burst of 4. After the prime and stream A's 2,000 bytes, ended by a short DP
       and an ACK TP with NumP 0, a doorbell for stream B must bring an ERDY naming B within 30,000 cycles.
       The host then reads B.
     - ERDY from Idle
   * - ``test_ep0_clear_halt_data_stage``
     - A control read of 3,000 bytes at a MaxPacket of 512. Software posts the first 1,024 bytes in a
       chained descriptor, the host takes DPs 0 and 1 and its request for DP 2 is answered NRDY. Software
       halts EP0 IN, clears the halt and posts the other 1,976 bytes before the host asks again. The host's
       request with sequence number 2 must bring DP 2 with the next bytes, the stage ends with DP 5, both
       descriptors complete and the status stage is acknowledged. Only a setup DP sets the numbering of a
       control transfer (USB 3.2 section 8.12.2).
     - CLEAR_HALT of EP0 inside a control data stage
   * - ``test_stream_fatal_eviction``
     - Eight OUT streams of EP2 each carry 2 KiB, so every cache slot holds a changed context. An event
       write is answered SLVERR, and while DMA_FATAL is set streams 9 to 12 are rung. Software writes STOP
       to EP0 and EP2, clears RUN and overwrites the old context array, programs the event ring, sets RUN
       and, after the reset event, loads a new array with SET_DEQ and moves two streams of it. No context
       write may be issued while fatal, and no AXI write may reach the old array from RUN 0 on.
     - DMA_FATAL, RUN 0 as a disconnect, streams
   * - ``test_device_notifications``
     - FUNC_REMOTE_WAKE bit 3 and DEV_FEATURE.LTM_ENABLE set, as the host's SetFeature requests would, then
       DEV_NOTIFY written with Function Wake (interface 3), a Latency Tolerance Message (BELT of 300 with
       scale 2) and a Bus Interval Adjustment Message (-999). Each write must send exactly one
       DEV_NOTIFICATION TP whose header equals the one built by the test from USB 3.2 section 8.5.6, and the
       host reads the interface, BELT or adjustment from that section's field positions. A write of type 4
       is refused with PSLVERR and sends nothing, and PENDING then reads 0.
     - device notifications
   * - ``test_notify_fields`` (rule N7, x1 and x2 builds, as every ``test_notify`` test)
     - With the interface and LTM enabled, each type is written with the DATA bits outside its own field
       set. Exactly one packet each must arrive, equal to the header the host model builds from USB 3.2
       section 8.5.6 with only that field, and DEV_NOTIFY then reads PENDING 0 and RESULT 0. From here on
       the host model flags any notification with other bits set, of a type a device does not send, of a
       type or interface the host has not enabled, or an LTM with a BELT below 125 µs.
     - notification layout
   * - ``test_notify_pending`` (N1)
     - The host holds its credits while the device answers one PING per Type 1 credit, so an LTM then
       written waits in U0: DEV_NOTIFY reads PENDING 1 and RESULT 1. Two further writes are refused with
       PSLVERR and change nothing. Once the credits return, exactly the LTM arrives.
     - a write while one is pending
   * - ``test_notify_type`` (N2)
     - Every TYPE other than 1 to 3 is refused with RESULT 4, TYPE and DATA keep the last accepted write,
       and nothing is sent.
     - types a device does not send
   * - ``test_notify_link_down`` (N3)
     - Writes of all three types before training (Rx.Detect) and one during Polling are refused with
       RESULT 5. After training the Function Wake goes through.
     - link states that refuse
   * - ``test_notify_enables`` (N5, N6)
     - Function Wake for an interface whose FUNC_REMOTE_WAKE bit is clear, for interface 41 and 255, and an
       LTM with LTM_ENABLE clear are refused with RESULT 6. With the enables set, an LTM is sent or refused
       with RESULT 7 at each side of 125 µs for every scale (scale 0 always refused). With the enables
       cleared again both are refused. The expected RESULT of every write comes from a model of rules N2 to
       N6 in the test.
     - host enables, BELT minimum
   * - ``test_notify_u1``, ``test_notify_u2`` (N8)
     - A Bus Interval Adjustment Message written in U1 (U2) reads RESULT 2, the device starts the exit
       itself, and the packet arrives once after the host sees U0. DEV_NOTIFY then reads 0.
     - notifications in U1 and U2
   * - ``test_notify_recovery`` (N9)
     - An LTM written while STATUS shows Recovery after the host started it reads RESULT 2 and arrives once
       the link is in U0.
     - notifications in Recovery
   * - ``test_notify_u3_wake`` (N4, N10)
     - In U3 after ``remote_wake`` has powered the domain, with STATUS still U3, an LTM and a Bus Interval
       Adjustment Message are refused with RESULT 5, and a Function Wake is accepted and arrives after the
       link is back in U0.
     - notifications in U3
   * - ``test_notify_u3_entry_wake`` (N10)
     - A Function Wake written during U3 entry, once STATUS reads U3 and before the domain powers down. The
       device must wake the link by itself without ``remote_wake``, and the packet arrives after U0.
     - remote wake from a notification
   * - ``test_notify_pending_u3`` (N11)
     - An LTM pending for lack of credits when the host sends LGO_U3. The device accepts, the domain powers
       down, and the device does not wake the link. After the host's wake the LTM arrives once.
     - a pending notification across U3
   * - ``test_notify_reset_drop`` (N12)
     - A Bus Interval Adjustment Message pending for lack of credits, then Hot Reset. Nothing is sent,
       DEV_NOTIFY reads PENDING 0 and RESULT 3, FUNC_REMOTE_WAKE and DEV_FEATURE read 0, and a Function Wake
       is refused until the host enables it again.
     - USB reset with a notification pending
   * - ``test_u1_device_timeout``, ``test_u2_device_timeout`` (x1 build, and x2 build at Gen 2x2)
     - CTRL.U1_ENABLE (U2_ENABLE) set and U1_TIMEOUT 10 (U2_TIMEOUT 25), the host accepting. An IN with no
       descriptor is answered NRDY, and the device's LGO_U1 (LGO_U2) must reach the host from the timeout to
       2 µs after it, counted from the NRDY (the tolerance of the lfc chapter plus 1 µs for credit return and
       the wire). The host's LAU must be
       answered with LPMA, and PowerDown must show the state. A doorbell must end it with the device's LFPS
       and the IN completes. A second request must come no earlier after the transfer, and the host ends it.
       With the timeout at 0, and then with the enable clear, no LGO_Ux may come for three timeouts after a
       header from the host. 16 KiB each way last.
     - power states, device-initiated entry
   * - ``test_set_link_function`` (x1 and x2 builds)
     - For U1 and then U2, an IN is posted with 40 µs of AXI latency, so a descriptor read is outstanding.
       The host's LGO_Ux must be refused with LXU, accepted with LAU (and PowerDown showing the state) after
       a Set Link Function LMP with Force_LinkPM_Accept set, and refused again after one with it clear. Every
       IN completes with its data.
     - power states, Force_LinkPM_Accept
   * - ``test_u2_inactivity_lmp`` (x1 and x2 builds)
     - A U2 Inactivity Timeout LMP of 12, then the host's LGO_U1. PowerDown must go from P1 to P2 from 200 ns
       before the timeout (12 µs at TIMER_SHIFT 8) to 2 µs after it, counted from P1, whose PIPE handshake
       may follow the U1 entry, STATUS.LINK_STATE must read U2, and the host leaves U2 with EXIT_LAT_U2 not zero. With the
       timeout at 00h and then FFh, U1 must last three timeouts with no P2. 16 KiB each way last.
     - power states, U1 to U2
   * - ``test_function_wake_u3`` (x1 and x2 builds)
     - FUNC_REMOTE_WAKE bit 5 set before U3, then U3 with the domain in retention and ``remote_wake``.
       Software writes DEV_NOTIFY with Function Wake for interface 5 until PSLVERR stops. The device's wake LFPS must take the link to U0, and exactly one
       DEV_NOTIFICATION TP must reach the host after U0, equal to the header the test builds from USB 3.2
       section 8.5.6. PENDING then reads 0, and 16 KiB move each way.
     - remote wake, device notifications
   * - ``test_stream_out_switch`` (x1 and x2 builds)
     - EP2 OUT with 12 KiB posted on each of 4 streams in 4 KiB descriptors. The host sends 10 pieces of
       1 to 7 KiB, moving between streams each time, so most moves leave a stream inside a descriptor, and
       returns to finish every stream. The DMA scoreboard checks each stream's bytes once and in order, and
       every descriptor completes with its event.
     - streams, OUT stream moves
   * - ``test_stream_in_switch`` (x1 and x2 builds)
     - EP2 IN with 4 streams, all posted and prefetched. Three rounds take the streams in pairs, the host
       moving to the second stream of a pair after 2, 3 or 1 packets and coming back. Every stream arrives
       once and in order across its transfers, and no descriptor completes before its last byte was
       acknowledged.
     - streams, DR-16
   * - ``test_stream_core_reset`` (x1 and x2 builds)
     - A ``core_clk`` reset alone once the host has moved EP2 IN from stream 1 to stream 2 and 8 KiB have
       moved, so both cached contexts are dirty. The outputs are clamped during the reset, the first APB
       access after it is answered with reset values, no AXI request is made before software starts again,
       and no context is written back. After the restart and training, fresh contexts move 6 KiB on each
       stream.
     - streams, resets of one domain
   * - ``test_stream_cache_evict`` (x1 and x2 builds)
     - EP2 OUT with 6 KiB in 2 KiB descriptors posted on each of 12 streams, so 8 streams with work fill the
       cache and 4 wait in the pending bitmap. The host sends pieces that end inside descriptors and selects
       streams that are not cached, so each selection evicts the lowest slot with work, a dirty context
       that is written back and whose stream goes back to the pending bitmap, and then finishes every
       stream. The DMA scoreboard checks each stream's bytes once and in descriptor order. At least one
       context must be written back before STOP, and after STOP every context in memory must point past its
       last descriptor with ``done`` 0. A doorbell then restarts the endpoint for 2 KiB more on stream 5, and
       4 KiB move each way on EP1.
     - streams, stream-context cache
   * - ``test_x2_storage_streams_short``, ``test_x2_storage_streams_1m`` (x2 build)
     - As ``test_x2_storage_1m`` with 4 streams on each data endpoint. Each round moves its read data on two
       IN streams, the host moving to the second after 8 packets and back, and its write data on two OUT
       streams, the host leaving the first half way. Every buffer is followed by a gap of 4 KiB, so the DMA
       scoreboard's guard bytes stay unwritten. The 1 MiB run moves 512 KiB each way in 8 rounds and
       the short run 64 KiB each way in 2. The payload of each direction is printed against the capacity
       of one direction, over the whole run and over its own data phases, and held to no target.
     - streams, DR-13
   * - ``test_regs``
     - Every field of every register, global and for each of the 32 endpoints, against the register table
       ``dv/tests/cases/registers.txt``, which is written from :doc:`interface_registers`. The test reads
       every register after power-on, answers every other word address and every unaligned one with
       PSLVERR and a read of 0, and refuses writes with a partial strobe. PREADY must come in the second
       access-phase cycle of every access. RW fields read back their largest legal value, random legal
       values and 0, reserved bits read as 0, RO and W1C bits ignore writes, and the OUT quota sum is
       filled to 212 pages. With the link in U0 it checks STATUS (TWO_LANES from the build), the W1C rules
       of IRQ_STATUS against ``irq``, EVT_BASE written while running, and on every endpoint SET_DEQ, a
       doorbell on an empty ring (RUNNING falls in either direction, and an OUT endpoint is then stopped), a
       doorbell with a descriptor that the host never moves, HALT,
       CLEAR_HALT, STOP, RESET_SEQ and disable, each with the EP_STATUS that follows, codes 0 and 7, and
       EP_CFG refused while the endpoint runs. EP_RING and EP_CMD are written with 32 commands queued. A
       refused write must change nothing, and at least one must be refused. Then moderation by COUNT and
       by TIME, DEV_NOTIFY, a Hot Reset (endpoints stopped, DEV_ADDR 0), SS_DISABLE set in U0 with the
       USB 2.0 attach and a bus reset to high speed (DEV_ADDR and REMOTE_WAKE_ENABLE cleared), an event
       write error with DMA_FATAL cleared by RUN, and a ``core_rst`` alone across an access, after which
       every register must read its reset value. The table names the check of each field's side effect,
       and a field whose check did not run fails the test.
     - registers, on the x1 and x2 builds
   * - ``test_link_forced_recovery``
     - The host starts Recovery with the link idle, then a 4 KiB IN, then Recovery again during a 16 KiB
       OUT. STATUS must read U0 after each Recovery, and both transfers complete.
     - Recovery from the host
   * - ``test_lost_lgood_credit_returned``
     - The first counterexample of :doc:`models`. The host loses LGOOD_0 of the first of 6 IN DPs and sends
       the next three LGOOD_n 2 µs late, while every LCRD2_x returns at once. At most 4 headers may reach the
       wire before the device's TS1, the device enters Recovery after the late LGOOD_1 and not before, and
       the 6 DPs appear on the wire exactly once each.
     - first model rule
   * - ``test_recovery_request_with_credit_arrival``
     - The second counterexample. The host advertises no Type 2 credit, asks for one IN DP, then sends
       LCRD2_x and TS1 with 0 to 32 idle symbols between them, after waiting 0 to 8 line cycles, in nine
       runs. A DPH cut by the TS1 is a wire-check violation, and exactly one DPH follows the TS1.
     - second model rule
   * - ``test_lbad_at_recovery_entry``
     - The third counterexample. The host holds LGOOD_n for an OUT transfer of two DPs, loses the device's
       second ACK TP, and sends LBAD and TS1 with 0 to 16 idle symbols between them, in five runs. The
       device may answer the LBAD with LRTY and replays that reach the host after its TS1, and the host
       drops them. Exactly 3 device headers reach the host in U0 (both TPs and the second again after
       Recovery), at most 2 arrive outside U0 and each of those has DL set, and no LRTY follows Recovery.
     - third model rule, DR-3
   * - ``test_lbad_then_recovery``
     - The host rejects the third of 8 IN DPHs, and its LBAD reaches the device inside that DP's DPP. Recovery
       is requested before the host has seen DPPEND. No LRTY afterwards, and the rejected DP and the rest
       arrive once, in order.
     - DR-3, Recovery with an LBAD in flight
   * - ``test_link_three_errors``
     - The first host DP of an OUT transfer and both its replays fail CRC-16. Exactly two LBAD, then Recovery
       started by the device, and the DP delivered once.
     - three-error rule
   * - ``test_link_pending_timer``
     - The host sends no LGOOD_n for one IN DP. The device starts Recovery 10 µs after the DPH (from 100 ns
       early to 1 µs late, as the host sees both ends).
     - PENDING_HP_TIMER
   * - ``test_link_pending_timer_dpp``
     - The host holds LGOOD_n and times its ACK TP so that PENDING_HP_TIMER of the first DP expires 200, 450
       and 700 ns into the DPP of the next, in three runs. Recovery must follow DPPEND, and the expiry must
       fall inside a DPP at least once.
     - PENDING_HP_TIMER during a DPP
   * - ``test_link_credit_timer``
     - The host keeps every credit after one IN DP. The device starts Recovery 5 ms after the DPH (1 µs early
       to 2 µs late), and 4 KiB OUT and IN follow. No scale-down applies to the link-layer timers, so the run
       simulates the full 5 ms. It is in CI on the x1 link model only.
     - CREDIT_HP_TIMER
   * - ``test_link_lc_faults``
     - Four IN transfers of 8 DPs, with a lost LGOOD_n, a lost LCRD2_x, two LGOOD_n swapped and two LCRD2_x
       swapped. Each sends the link to Recovery exactly once, started by the device, with no data lost.
     - order checks of LGOOD_n and LCRD_x
   * - ``test_link_symbol_errors``
     - PHY bit errors of 2,000 per million words both ways through training, 100 in U0 for a 16 KiB OUT and
       IN, then three ordered sets toward the device with symbol 0 corrupted during a 16 KiB OUT.
     - symbol errors, corrupted ordered sets
   * - ``test_link_dpp_babble``
     - Two 8 KiB OUT transfers whose first DP claims and carries 1,500 and then 4,097 bytes, with a good
       CRC-32, DPPEND at the length plus 4 and every byte changed from the good packet (host knob
       ``tx_dpp_babble_bytes``). The link stays in U0 with no LBAD and no Recovery, the long DP is not
       written to memory (a write of it fails the data or write-once check), the host resends it after the
       device's retry, and a 16 KiB IN follows.
     - DR-23
   * - ``test_link_rx_recovery_causes`` (both builds)
     - Three 4 KiB OUT transfers. In the first the first send of one host header carries the sequence number
       after its own (``tx_seq_skip_once``), in the second one DPH has length field replicas that differ
       (``tx_replica_flip_once``), and in the third one DPP ends with idle symbols at the length plus 4
       (``tx_dpp_end_drop_once``). Each sends the link to Recovery exactly once, started by the device. The
       refused header is sent again after Recovery, the DP of the third is answered with a retry, every
       header reaches ``prot`` once and in order, and an 8 KiB IN follows.
     - Recovery on a sequence error, on a failed header check other than the three-error rule and on an
       errored DPP
   * - ``test_link_rx_credits_zero`` (both builds)
     - ``prot`` pops every header in the cycle it is offered, so a held Rx header buffer or an LCRD_x not yet
       sent is what keeps a local credit. A Type 2 header (a bulk OUT DPH) is held from its acceptance until
       its DPP has ended, and the LCRD_x of every header popped waits while the device's own DPP is on the
       wire. During a 128 KiB IN, right after the host sees a device DPH, it sends as many headers of one Type
       as the limit back to back: PINGs for Type 1, and for Type 2 16-byte bulk OUT DPs, each a transfer of one
       descriptor. Two windows per Type. The host's remote count of each Type must reach 0, with no
       Recovery and every LCRD_x in order. Every PING gets one PING_RESPONSE, the ACK TPs acknowledge every
       DP in order (a later ACK may replace one not yet sent), every descriptor holds its data, every credit
       is back at the end, and an 8 KiB OUT follows.
     - local credit count 0 of each Type at limits 4 (x1) and 7 (x2 at Gen 2x2)
   * - ``test_link_lgo_refused`` (both builds)
     - U1_ENABLE and U2_ENABLE are set, U1_TIMEOUT is 5 µs and the host answers the device's LGO_Ux with LXU.
       The device asks for U1 twice, the second time 5 to 8 µs after the first, then, with U1_TIMEOUT 0 and
       U2_TIMEOUT 5 µs, asks for U2. STATUS reads U0, there is no Recovery and no low-power entry, and after
       4 KiB OUT and IN every host credit is back and every host header acknowledged. The host then leaves an
       LGO_U2 unanswered (``device_lgo_unanswered_once``). The device starts Recovery 3 µs after it (100 ns
       early to 1 µs late, as the host sees both ends), returns to U0 without entering U2, and 8 KiB OUT and
       IN follow with the counts checked again.
     - LXU from the host, PM_LC_TIMER
   * - ``test_gen1_train`` (both builds)
     - The host sends no SCD, so the link trains at Gen 1x1. The host line runs 3,000 ppm fast and the
       link idles 62.5 µs in U0. STATUS.SPEED reads Gen 1 with one lane, the device advertises 4 credits in
       one pool and none of Type 2, every device ordered set is recognized, the device sends SKP, the PHY
       elastic buffer drops SKP words without overflow or underflow, and no Recovery occurs. The PHY model
       counts exactly ``65,536 >> CTRL.TIMER_SHIFT`` TSEQ from the device, the count of the ltssm chapter.
     - Gen 1 training, SKP
   * - ``test_gen1_bulk_short`` (both builds)
     - 64 KiB IN then 64 KiB OUT at Gen 1x1 in 16 KiB descriptors. Data, order and every descriptor, and
       no Recovery.
     - Gen 1 data path
   * - ``test_gen1_credit_wrap``
     - 32 KiB IN and 32 KiB OUT at once at Gen 1x1, the host returning each credit 6.4 µs after it accepts
       a header. The device holds exactly 4 headers outstanding at the peak, never more, takes no Type 2
       credit, and sends at least 32 headers, so the 3-bit sequence wraps four times or more.
     - DR-5
   * - ``test_gen1_cut_through_underrun``
     - As ``test_cut_through_underrun`` at Gen 1x1. The DPP must end in DPPABORT with no Recovery, and the
       packet is sent again on the host's retry.
     - DR-8 (Gen 1)
   * - ``test_gen1_rate_change``
     - x2 build. 64 KiB IN at Gen 2x2 with the device's DPs held without LGOOD_n, then lane 1 falls silent
       and the host offers Gen 1 only. The link must retrain through Polling to Gen 1x1 with one pool of 4
       credits. The DP lost from the device's Tx Header Buffers must be sent again on the host's ACK with
       Retry, with the IN data intact, and 16 KiB OUT and IN must follow at Gen 1.
     - rate change with headers outstanding
   * - ``test_link_train_os_errors``
     - Symbol 0 of two TS1 and then two TS2 toward the device is damaged in Polling. Training completes,
       exactly four sets were damaged, and 16 KiB IN and OUT follow.
     - corrupted ordered sets in training
   * - ``test_link_loopback``
     - Gen 1 training with the Loopback bit in the host's TS2 of Polling.Configuration. STATUS.LINK_STATE
       reads Loopback, and the host sends scrambled D0.0. The looped stream must follow the Gen 1
       scrambler's bit sequence (b[n+16] = b[n] ^ b[n+3] ^ b[n+4] ^ b[n+5], K symbols skipped), then three
       symbol errors are injected toward the device, must come back, and LOOPBACK_ERRORS (054h) must read
       3. The host ends Loopback with LFPS, waits for the device's LFPS to end, trains again to U0, and
       reads the count once more.
     - Loopback
   * - ``test_link_compliance``
     - The host terminates its lanes but sends no LFPS until the device reads Compliance (the first
       Polling.LFPS timeout). CP0 must follow the Gen 1 scrambler's bit sequence for 16,000 bits with no K
       symbol, a 100 ns Ping.LFPS must give CP1 (D10.2 only), and a 100 ms Warm Reset (scaled by the timer
       shift) followed by training must reach U0. Full list only, because it waits out the Polling.LFPS
       timeout. The Gen 2 patterns are not checked.
     - Compliance
   * - ``test_link_timeouts``, ``test_link_timeouts_short``
     - x1 and x2 builds, at TIMER_SHIFT 8 (the short run at 9). The host withholds one step at a time, and STATUS.LINK_STATE, read
       every few cycles, must leave the state after its timeout of the ltssm chapter (within 1.5 µs and 2%)
       for the state that chapter gives, with a link-change event for that state and the link interrupt.
       A U1 exit with no TS1 from the host must time out in Recovery.Active, Recovery with no TS2 in
       Recovery.Configuration and Recovery with no idle in Recovery.Idle, each to SS.Inactive. The host then
       removes its terminations until the device reads Rx.Detect (after Recovery.Configuration it sends a
       Warm Reset of 80 ms, scaled, instead). Each is paired with a training in which the host sends no TS1,
       no TS2 or no idle, which must time out from Polling.Active, Polling.Configuration or Polling.Idle to
       Rx.Detect. The next training must reach U0 with the lane count and credit limit of the build, with
       exactly one reset event of the kind the memory chapter gives (disconnect or Warm Reset), and 8 KiB IN
       and OUT on rings programmed again. ``test_link_timeouts`` adds the Polling.LFPS timeout (host silent
       after Rx.Detect) and a U1 and a U2 exit that the device starts on a doorbell and that get no LFPS
       answer, which must reach SS.Inactive 2 ms after the device's LFPS began. It is in CI on the x1 build.
       The short run leaves out those three. At shift 9 the host's traffic before SS.Inactive can exceed the
       Warm Reset detection time, and the short run then fails on the known fault below.
     - LTSSM timeouts, SS.Inactive
   * - ``test_link_hot_reset_timeout``, ``test_link_idle_then_hot_reset``
     - x1 and x2 builds, at TIMER_SHIFT 8 and 9. After training and an 8 KiB IN the host starts Hot Reset and
       never sends TS2 with the Reset bit clear. Hot Reset must time out to SS.Inactive with a link-change
       event, the host then detaches until Rx.Detect, and the next training must reach U0 with a Hot Reset
       event followed by a disconnect event, and 8 KiB IN and OUT. The second test does the same after the
       Recovery.Idle and Polling.Idle steps of ``test_link_timeouts``.
     - Hot Reset timeout
   * - ``test_link_recovery_loopback``
     - x1 and x2 builds. After training and an 8 KiB IN, the host sets the Loopback bit in its TS2 of
       Recovery.Configuration. STATUS.LINK_STATE must read Loopback, the host must receive more than 100
       looped data blocks and no ordered set in 6.25 µs, LOOPBACK_ERRORS must read 0, and then 2 after two
       symbol errors injected toward the device. The host ends Loopback with LFPS, the device's LFPS must
       last at least 99 µs, and a link-change event for Rx.Detect must follow. The next training must reach
       U0 with one disconnect reset event, 8 KiB IN and OUT must follow, and LOOPBACK_ERRORS must still
       read 2.
     - Loopback from Recovery
   * - ``test_link_error_target_short``, ``test_link_error_target_in_1m``, ``test_link_error_target_out_1m``
     - One header in 1,000 corrupted each way and five Recoveries forced by the host, spread over the
       transfer. The host model makes the corruptions, because it knows where headers are and the PHY
       model sees only scrambled words. Every run also forces one corruption each way, because at one in
       1,000 a 1 MiB run draws none in one direction about a third of the time. The short run moves 64 KiB
       IN. The 1 MiB runs must reach 80% of data-valid capacity.
     - error target, first invariant
   * - ``test_hs_enumerate``
     - With CTRL.SS_DISABLE set, the device attaches on USB 2.0, chirps and is reset to high speed.
       STATUS.SPEED and HS_STATUS after the reset, GET_DESCRIPTOR, SET_ADDRESS, a control write with a data
       stage of 150 bytes at the new address, SET_CONFIGURATION and GET_DESCRIPTOR again, with the setup
       events checked byte for byte. HS_STATUS.FRAME follows the host's SOFs. One reset event of kind 3.
       Also on the x2 build.
     - hs line states, chirp, control transfers at high speed
   * - ``test_hs_bulk_short``, ``test_hs_bulk_1m``
     - 64 KiB or 1 MiB OUT and then IN on EP1 at high speed, 1 µs AXI latency with random backpressure. The
       OUT endpoint has a quota of 8 pages and its descriptors are posted 20,000 cycles after the host
       starts, so the device must answer NYET and the host must PING. One OUT data packet with a bad
       CRC-16 and one with a bit-stuff error must go unanswered and be sent again. The payload is printed
       against 13
       bulk transactions of 512 bytes per 125 µs microframe (USB 2.0 section 5.8.4), 53.248 MB/s. The 1 MiB
       run is in the full list only.
     - NYET, PING, data toggles, payload invariant at high speed
   * - ``test_hs_fs_attach``
     - A full-speed host gives no K-J answer, so the device stays at full speed (STATUS.SPEED 0 with
       HS_STATUS.ATTACHED set). GET_DESCRIPTOR and 4 KiB each way in 64-byte packets. No PING.
     - full-speed fallback of the handshake
   * - ``test_hs_bus_reset``
     - A bus reset from high speed in a 64 KiB IN with payload reads outstanding. The reset event (kind 3)
       is issued after every data response, every enabled endpoint is stopped, the IN descriptor does not
       complete, and 16 KiB each way then run clean after the rings are programmed again.
     - USB 2.0 bus reset
   * - ``test_hs_reset_utmi``
     - ``utmi_rst`` alone, 24 cycles into an OUT data packet of a 64 KiB transfer, so the packet is still on
       the UTMI in the first cycle after the reset. The UTMI outputs are known and ``utmi_tx_valid`` low for
       8 cycles. The device detaches and attaches again, the host resets it to high speed, one reset event
       follows, the aborted OUT buffer holds a clean prefix, and 16 KiB each way then run clean.
     - reset of the ``utmi_clk`` domain alone
   * - ``test_hs_fallback``
     - No SuperSpeed termination: after eight failed receiver detections the link is in SS.Disabled and the
       device attaches on USB 2.0 and runs 8 KiB each way at high speed. With the termination back, a USB 2.0
       bus reset sends the link to Rx.Detect, the SuperSpeed host trains it to U0 at Gen 2, the USB 2.0
       pull-up and terminations are off and HS_STATUS.ATTACHED is clear, and 16 KiB each way run at
       SuperSpeed.
     - speed selection of the hs chapter
   * - ``test_port_hs_in_set_deq``
     - High speed, bulk EP4 IN with MaxPacket 512. After a 500-byte transfer (toggle now DATA1) an 8 KiB
       descriptor is read into the packet buffer with no IN token, then STOP, SET_DEQ to a new ring and a
       2,660-byte descriptor there. The host checks each packet as it arrives: DATA1 first, because SET_DEQ
       keeps the toggle, then alternate PIDs with the new bytes in order. Three more IN tokens after the
       transfer must get NAK.
     - SET_DEQ dropping prefetched packets at USB 2.0
   * - ``test_port_hs_in_clear_halt``
     - As ``test_port_hs_in_set_deq`` on EP3 with HALT in place of STOP. An IN to the halted endpoint gets
       STALL. After CLEAR_HALT three IN tokens must get NAK, and after SET_DEQ and a new descriptor the host
       must read DATA0 first with the new bytes.
     - CLEAR_HALT dropping prefetched packets at USB 2.0
   * - ``test_port_fs_in_flush``
     - Both cases above at full speed with 64-byte packets.
     - the same at full speed
   * - ``test_port_hs_in_clear_halt_race``
     - High speed, EP2 IN. Each round puts a 6-packet descriptor in the packet buffer and writes CLEAR_HALT
       at a delay after a STALL of the halted endpoint, which the host polls with IN tokens back to back,
       or after a data packet of the descriptor while the host reads it. No data packet may start after
       EP_STATUS.CMD_PENDING reads 0, every IN after that until the next doorbell gets NAK, and after
       SET_DEQ a 100-byte transfer must come as DATA0. Coarse steps find the shortest delay at which the
       command comes too late for the first IN after the trigger. On the halted endpoint every cycle of the
       20 before it is then tried, on the reading endpoint every second cycle of the 36 before it and every
       eighth of the 124 before those, which takes in the host's ACK of the packet before. The fine sweep
       starts at an offset drawn from the seed.
     - sequence reset meeting an IN decision at USB 2.0
   * - ``test_port_hs_in_set_deq_race``
     - As the reading rounds of ``test_port_hs_in_clear_halt_race`` with STOP before the host starts and
       SET_DEQ in place of CLEAR_HALT. The packets queued before STOP are still sent until SET_DEQ takes
       effect, and the new transfer must start with the toggle that follows the host's last ACK.
     - IN queue flush meeting an IN decision at USB 2.0
   * - ``test_iso_itp``
     - ITPs every bus interval from 3FF0h across the wrap, each up to 2 µs after its boundary. Every ITP
       reaches ``prot`` once and in order (header scoreboard). In the middle of a bus interval ISO_ITP holds
       the last ITP's Bus Interval Counter and Delta exactly, ISO_ITP_INFO.COUNT equals the ITPs sent, and
       ISO_TIME reads the host's bus interval with VALID set.
     - ITP decode, isochronous timing registers
   * - ``test_iso_in``, ``test_iso_in_short``
     - Isochronous IN on EP 3 with MAX_BURST 15 and MULT 2 (48 packets of 1,024 bytes at most per service
       interval), AXI latency 1 µs with random backpressure, ITPs running. 16 service intervals of one bus
       interval, then STOP, INTERVAL 3 and 8 service intervals of four, on a ring of 16 entries, so that the
       ring and the 8 buffer slots are reused and the bus interval counter wraps (the short run: 6 and 2 at
       INTERVAL 4, on a ring of 64). Software
       posts one descriptor per interval with the payload of that interval only, every third one short. The
       host asks for 48 packets a burst of 16 at a time, and checks every DP (sequence from 0, Transfer
       Type, NumP, LPF on the last and on no other, no answer to anything), the bytes of each interval
       against its own payload, and that each interval's data arrives within its bus interval. Each
       transfer event completes one descriptor in order with ``CC_SUCCESS``, VALID and the bus interval of
       the host's interval or the next one. No ``EVT_ISO`` event. The timing registers are checked as in
       ``test_iso_itp``.
     - isochronous IN, LPF, transfer-event timestamps
   * - ``test_iso_out``, ``test_iso_out_short``
     - Isochronous OUT on EP 3 with the same sizes and intervals. Every descriptor holds 48 KiB and each
       interval's payload is its own. The device must not answer a DP. The DMA scoreboard checks each
       interval's bytes in place once and nothing written past them, and each transfer event carries
       ``CC_SUCCESS`` for a full interval or ``CC_SHORT`` with the residue, VALID and the bus interval of
       the host's interval or the next one. After the last interval software stops the endpoint, and the
       only ``EVT_ISO`` events allowed are ``CC_ISO_MISSED`` with NO_DATA for intervals after the last.
     - isochronous OUT, LPF ending a transfer
   * - ``test_iso_missed``
     - IN on EP 3 for six intervals with nothing posted for the fourth: the host gets one zero-length DP
       with LPF and the device raises ``CC_ISO_MISSED`` with NO_DATA naming that bus interval, and the next
       two intervals move the next two descriptors. OUT on EP 3 for eight intervals: the host skips the
       third (``CC_ISO_MISSED`` with NO_DATA for it) and corrupts DP 5 of the fifth (``CC_ISO_ERROR`` with
       BAD_DPP for it, and that interval's descriptor holds the other DPs without a gap). Every other
       interval is clean, and the events are exactly these, in order.
     - missed intervals, bad DPP
   * - ``test_iso_out_lpf_lost``
     - Isochronous OUT on EP 3 for six intervals with the last DP of the third, which carries LPF,
       corrupted. That interval raises ``CC_ISO_ERROR`` with BAD_DPP, its descriptor completes with
       ``CC_SHORT`` and the DPs before the lost one, and each later interval's data is in a descriptor of
       its own. The dma chapter instead lets the next interval continue the open transfer, so this test
       fails by design until a lost LPF ends the transfer.
     - bad DPP carrying LPF
   * - ``test_iso_ping``
     - Isochronous IN and OUT on EP 3 with INTERVAL 4. PING to each is answered with one PING_RESPONSE
       naming its endpoint and direction. With no PING for two service intervals the host's LGO_U1 gets
       LAU. From U1 the host returns to U0 and sends PING: PING_RESPONSE, then LGO_U1 5 µs later gets LXU.
       The IN interval that follows moves its data, and after the second service interval boundary past the
       PING an LGO_U1 gets LAU again.
     - PING, PING_RESPONSE, the U1 hold after PING
   * - ``test_iso_bulk_mix``
     - A 512 KiB bulk OUT transfer on EP 1 and ten intervals of isochronous IN on EP 3 at the same time. Every
       interval's data arrives within its own bus interval, with the checks of ``test_iso_in``, and the
       bulk data is checked by the DMA scoreboard. The bulk figure is printed.
     - isochronous schedule beside bulk traffic
   * - ``test_iso_mult_in`` (x1 and x2 builds at Gen 2), ``test_iso_gen1_mult_in`` (x1 and x2 builds at
       Gen 1x1)
     - Isochronous IN on EP 3 in three configurations: MULT 0 with MAX_BURST 15, MULT 2 with MAX_BURST 3
       and MULT 1 with MAX_BURST 7. Software posts one transfer of two and a half intervals' worth of the
       limit. The host asks for 16 packets on every ACK TP. It flags a DP past (MAX_BURST + 1) for one ACK TP
       (no DP may come within 3 µs after the last one allowed), past (MAX_BURST + 1) x (MULT + 1) in an
       interval, and a DP that reaches the interval's limit without LPF. After each LPF it asks once more
       from the next sequence number, which must be answered with one zero-length DP with LPF and that
       sequence number. Each interval must carry the limit or what is left of the transfer, the bytes arrive
       in order, and the transfer completes once with ``CC_SUCCESS`` and no ``EVT_ISO`` event.
     - ISO_CFG.MULT, requests past the limit
   * - ``test_iso_ping_burst`` (x1 and x2 builds)
     - With the host keeping its credits, one PING to EP 3 IN for each Type 1 credit the host advertised, sent
       back to back. Each must get its own PING_RESPONSE within a bus interval, as the PING section of the
       prot chapter states for every PING.
     - PING
   * - ``test_iso_gen1_in``, ``test_iso_gen1_out`` (x1 and x2 builds at Gen 1x1)
     - The IN and OUT checks of ``test_iso_in`` and ``test_iso_missed`` at Gen 1 with MULT 1 (32 packets at
       most per interval). IN: six intervals of one bus interval with nothing posted for the fourth (one
       zero-length DP and ``CC_ISO_MISSED``), then two of four. OUT: eight intervals with the third skipped
       and DP 5 of the fifth corrupted. The DPs carry no Transfer Type at Gen 1, which the host checks, and
       the link must see no Recovery.
     - isochronous at Gen 1
   * - ``test_iso_gen1_lpf_dph_alone`` (x1 and x2 builds at Gen 1x1), ``test_iso_lpf_dph_alone`` (x1 build at
       Gen 2x1)
     - Isochronous OUT on EP 3 for six intervals (up to 32 DPs at Gen 1 with MULT 1, 48 at Gen 2), the third
       and the sixth ending on a short DP. In the second the host sends the DPH of the DP with LPF followed by
       DPPABORT, and in the fourth and the sixth followed by no framing set at Gen 1 and by DPPABORT at Gen 2,
       so the device takes the DPH alone. No DP follows the sixth. Each of those intervals raises
       ``CC_ISO_ERROR`` with BAD_DPP and its descriptor completes with ``CC_SHORT`` and the bytes not written
       as residue, and every other interval completes its own descriptor. After STOP and SET_DEQ to a new ring
       one more clean interval must fill the new ring's first descriptor. No Recovery, and no answer on the
       pipe.
     - lost LPF with no page
   * - ``test_iso_owed_end_idle``, ``test_iso_owed_end_set_deq``, ``test_iso_owed_end_aw_held``,
       ``test_iso_owed_end_axi_held``, ``test_iso_owed_end_stop_early``, ``test_iso_owed_end_clear_halt``,
       ``test_iso_owed_end_two``, ``test_iso_owed_end_two_aw_held`` (x1 and x2 builds at Gen 1x1)
     - Isochronous OUT on EP 9 with MAX_PACKET 512, MAX_BURST 3, ISO_CFG.INTERVAL 1 and three descriptors of
       2,048 bytes with ``ioc``. In bus interval N the host sends DPs 0 and 1 of 512 bytes and then DP 2 with
       LPF followed by no framing set, so the device takes its DPH alone. With nothing sent after it,
       descriptor 0 must complete by the start of bus interval N+3 with ``CC_SHORT`` and 1,024 bytes of
       residue, holding A's two packets, and no other descriptor may complete. Interval N must raise
       ``CC_ISO_ERROR`` with BAD_DPP. In the other cases the host's next interval sends DPs 0 and 1, LPF on
       the second. After STOP and SET_DEQ to a new ring with one 1,024-byte descriptor (given in bus interval
       N+1, or inside bus interval N, or after HALT and CLEAR_HALT inside N), that descriptor must complete
       with ``CC_SUCCESS``, no residue and both packets. With ``awready`` low (and, in the second case,
       ``wready`` low too) from before interval N until the host has sent interval N+1, descriptor 0 must
       complete as above and descriptor 1 with ``CC_SHORT``, 1,024 bytes of residue and the whole of the
       second interval's data. In the two-end cases ``arready`` is low from before the doorbell (or
       ``awready`` from before N) until the host has sent three intervals: DPs 0 and 1 with DP 2 alone in N,
       DPs 0 to 2 with DP 3 alone in N+1, and DPs 0 and 1 with LPF, both good, in N+2. The three descriptors
       must complete with ``CC_SHORT`` and residues of 1,024, 512 and 1,024 bytes, each holding its own
       interval's packets. N and N+1 must each raise ``CC_ISO_ERROR`` with BAD_DPP and N+2 no ``EVT_ISO``
       event. The scoreboard checks every byte against the payload and each write once.
     - owed end of an interval whose LPF DPH came alone
   * - ``test_hs_suspend_resume``
     - After 8 KiB each way at high speed the host stops its SOFs. ``utmi_suspend_m`` must fall between 3 ms
       and 10 ms of idle (both divided by 2 to the power 4), then over 100 µs with no APB traffic no gated
       clock has an edge, ``pwr_req`` is low with ``pwr_retain`` high, ``utmi_clk`` is stopped and the device
       holds the full-speed pull-up. The host resumes with K for 20 ms (divided by 16), the device is at high
       speed after the EOP, HS_STATUS.SUSPENDED is clear, and 8 KiB each way run clean with no reset event.
       Also on the x2 build.
     - USB 2.0 suspend and resume, toggle target in suspend
   * - ``test_hs_remote_wake``
     - SET_FEATURE(DEVICE_REMOTE_WAKEUP) and HS_POWER.REMOTE_WAKE_ENABLE, suspend with the toggle check, then
       ``remote_wake`` raised: the device's K must come within 2 ms, at least TWTRSM after the bus went idle,
       last TDRSMUP, and be followed by the host's K and clean traffic. After CLEAR_FEATURE and
       REMOTE_WAKE_ENABLE cleared, ``remote_wake`` held for 2 ms gives no K, the domain stays down with no
       gated clock running, and the host's resume brings the device back. Also on the x2 build.
     - remote wake from Suspend, allowed and not allowed
   * - ``test_hs_lpm``
     - LPM with HS_POWER.LPM_ENABLE clear is answered STALL. With it set, an LPM with an IN packet queued is
       answered NYET, and one with nothing to do ACK. In L1 the toggle check of Suspend holds, the host's K for
       the BESL time (400 µs for BESL 4) brings the device back to high speed, HS_LPM holds the BESL, and
       traffic runs clean. An LPM
       with bRemoteWake set is ACKed, and ``remote_wake`` raised 100 µs later gives the device's K within
       TL1DevDrvResume, which the host reflects. Also on the x2 build.
     - LPM L1 entry, refusals and exit both ways
   * - ``test_hs_discard_wake`` (x1 and x2 builds)
     - With an OUT descriptor and IN packets waiting on EP1, the host sends one transaction for each packet
       rule of the hs chapter that ends in a discard: an OUT token with a bad CRC-5, one to another address
       and one to an endpoint not enabled (each followed by a data packet), a data packet with a bad CRC-16,
       with a bad PID check field, with a receive error, with DATA2, with one byte over the packet size and
       with 1,025 bytes (babble), an OUT token with no data packet, and an IN token with a bad CRC-5. The
       data differs from the real transfer. None may be answered or change a toggle, EP_STATUS or the event
       ring, and the waiting 4 KiB then move whole each way. L1 is then entered by LPM and left by the
       host's K for BESL 0, and entered again with bRemoteWake and left by ``remote_wake`` and the device's
       K, with HS_LPM read after each exit, and 4 KiB move each way.
     - USB 2.0 packet checks, LPM L1 exits
   * - ``test_hs_iso_in``
     - An isochronous IN endpoint of 1,024-byte packets with 1, 2 and 3 transactions per microframe. With
       nothing posted, three microframes are each answered by one zero-length DATA0, counted in
       HS_ISO_STATUS.IN_EMPTY. Then 8 microframes of full packets with the PIDs counting down to DATA0,
       the payload checked at the host, and every descriptor completed. Also on the x2 build.
     - high-bandwidth isochronous IN
   * - ``test_hs_iso_out``
     - An isochronous OUT endpoint with 1, 2 and 3 packets of 1,024 bytes per microframe, with MDATA, DATA1
       and DATA2 as USB 2.0 section 5.9.2 gives them, 8 microframes each, then a packet with a bad CRC-16
       that must be dropped and counted once in HS_ISO_STATUS.OUT_DROPPED, followed by the good packet for the
       same descriptor. No handshake may answer any of them. Also on the x2 build.
     - high-bandwidth isochronous OUT, a corrupt OUT packet
   * - ``test_hs_iso_fs``
     - At full speed, two isochronous OUT and two IN frames of 1,023 bytes, with the payload checked. Full
       list only.
     - full-speed isochronous
   * - ``test_hs_test_mode``
     - SET_FEATURE(TEST_MODE) with selector 4 and HS_TEST_MODE written after its status stage. The first 8
       device packets must be the 53-byte test packet of USB 2.0 section 7.1.20 as DATA0 with a good CRC-16
       at high speed, the first within 3 ms of the status stage (section 9.4.9), and HS_TEST_MODE.ACTIVE must
       read 1. ``utmi_rst`` ends the mode, the device attaches again and is reset to high speed. Then
       Test_SE0_NAK: IN tokens to a bulk endpoint with a packet queued, to EP0, to an unused endpoint and to
       another address are all answered NAK, also after twice the revert time with no SOF, and no USB reset
       is raised. Also on the x2 build.
     - Test_Packet and Test_SE0_NAK
   * - ``test_hs_late_phy``
     - Design review DR-29 and the high-speed half of DR-33. The PHY model's delays are set to the limits of
       the budget in the hs chapter (receive end 8, transmit start 2, transmit end 4, receive start 11,
       squelch 3 cycles), and the host's ACK to every IN data packet starts 728 bit times after the device's EOP, 8 bit
       times inside the shortest wait of section 7.1.19.2. Enumeration and 16 KiB each way must run with every
       response within 192 bit times on the wire and no IN packet sent twice.
     - response and turnaround time with PHY delays
   * - ``test_hs_late_handshake_fs``
     - Design review DR-33 at full speed: every ACK to a 2 KiB IN starts 15.5 bit times after the SE0 of the
       device's EOP ends, inside the 16 bit times a device must wait (section 7.1.19.1). No IN packet may be
       sent twice. Full list only.
     - full-speed turnaround
   * - ``test_hs_utmi_rst_out_packet``
     - Design review DR-30: ``utmi_rst`` alone for 2 to 40 cycles, from 24 cycles into a 512-byte OUT data
       packet of a 64 KiB transfer at high speed (at most 510 cycles with the reset), so that the core half
       has the packet open. In the first
       cycle after the reset the rest of the packet is still on the UTMI and an APB read of HS_STATUS
       starts. The read must complete with one wait state and no PSLVERR, the UTMI outputs must be known with
       ``utmi_tx_valid`` low for 100 cycles, and HS_STATUS.ATTACHED must then read 0. After the host's reset
       to high speed and one reset event, the aborted buffer must hold a clean prefix and no byte at or past
       the cut packet's offset, which is the host's count of acknowledged bytes. GET_DESCRIPTOR, then OUT and
       then IN of 16 KiB in new descriptors must complete with exact data (DMA scoreboard and host) and with
       every transaction answered in time, and the aborted buffer must stay untouched.
     - reset of the ``utmi_clk`` domain alone, the open OUT write of the core half
   * - ``test_hs_turnaround_fast_phy``, ``test_hs_turnaround_slow_phy``, ``test_hs_turnaround_squelch_skew``
     - The PHY model's delays at the fast end of the budget in the hs chapter (receive end 0, transmit start
       0, transmit end 1, receive start 4, squelch 1 cycles) or at the slow end (8, 2, 4, 11 and 3 cycles),
       or at the fast end with the squelch at 3 cycles after a packet ends and 1 cycle after one starts. 24 KiB OUT and
       then IN on a bulk endpoint with the host's OUT data packets and handshakes started after 704 to 880 bit
       times in steps of 8 (see the USB 2.0 host). Every packet taken must have come within 816 bit times and
       every packet missed after at least 736, at least one of each kind must be taken and one missed, the
       data must arrive exactly and every descriptor must complete. The PHY model checks every response
       against 192 bit times.
     - high-speed turnaround on the wire (USB 2.0 section 7.1.19.2)
   * - ``test_hs_short_utmi_rst``
     - Design review DR-30: ``utmi_rst`` of two cycles at high speed. The host must see exactly one disconnect
       (the pull-up and terminations off through the EOP of an SOF, which is when a high-speed host looks for
       them) and no shorter drop, the device must raise no USB reset and never chirp until the host resets it,
       and after the host's reset 16 KiB each way run clean.
     - shortest detach
   * - ``test_hs_stale_ep0_in``
     - Design review DR-34: a control read of 128 bytes is abandoned after its first packet and a new SETUP
       follows. The firmware stops EP0 IN, loads its ring again and posts the new 18 bytes, as the hs chapter
       asks. The new read must carry only its own bytes.
     - SETUP ends the control transfer in progress (USB 2.0 section 8.5.3)
   * - ``test_hs_reset_clears_address``
     - Design review DR-37: after enumeration at address 5 with HS_POWER.REMOTE_WAKE_ENABLE set, a bus reset.
       DEV_ADDR reads 0 and REMOTE_WAKE_ENABLE 0 without a write, and GET_DESCRIPTOR to address 0 completes.
     - Default state after a reset (USB 2.0 section 9.1.1.3)
   * - ``test_hs_k_glitch``
     - Design review DR-38: in Suspend after high speed, four K glitches of one ``utmi_clk`` cycle. The device
       must keep its full-speed pull-up and stay asleep for 3,000 cycles after each and 200 µs after the
       last, and a real resume then brings it back to high speed with clean traffic.
     - K filter in Suspend
   * - ``test_hs_speed_switch_out``
     - Design review DR-35: the device runs on USB 2.0 with no SuperSpeed termination, a USB 2.0 bus reset
       sends the link back to Rx.Detect, and a 256 KiB bulk OUT starts. The termination is switched on when a
       receiver detection request comes 24 to 300 cycles into an OUT data packet, so the SuperSpeed host
       answers while the packet is being written. The OUT must end without success at the USB 2.0 host, the
       link must train to U0 with the USB 2.0 pull-up and terminations off, the aborted buffer must hold a
       clean prefix, and 64 KiB each way must then run clean at SuperSpeed.
     - change of speed in the middle of a packet
   * - ``test_hs_ping_status_stage``
     - Design review DR-39: in the status stage of a control read, PING before software releases the stage is
       answered NAK and after it ACK, and the zero-length OUT then completes the transfer.
     - PING in a status stage

The header scoreboard, the DMA scoreboard, the AXI and APB checks, the PHY model and the host model are
active in every test, and Verilator runs every bound checker of the RTL.

The x2 model also holds the link error tests, and its lists run ``test_link_forced_recovery``,
``test_link_three_errors`` and ``test_link_lc_faults`` on the x2 build at Gen 2x2. Every isochronous test
runs on both builds, the x2 build at Gen 2x2. The isochronous tests are in every model, so that both the x1
and the x2 model hold them.

Simulators and CI
~~~~~~~~~~~~~~~~~

The Verilator models of the testbench are compiled at -O1 (``DV_CXX_OPT``) and their initial code at -O0
(``DV_CXX_OPT_SLOW``). Verilator inlines a task into every place that calls it, so the test library, the
host model and the link model, whose tasks call one another, once grew into a single coroutine of 30 to
45 MB of C++, and a model took up to an hour in Verilator's front end. Every task of ``lud_tb_top``, the
tests, the host model, the APB software model and the AXI memory model now opens with the
``no_inline_task`` metacomment, so each is emitted once as a routine of its own, and a new task there must
carry it too. The PHY model, the power-controller model, the scoreboards and the toggle counter keep their
tasks inline. Verilator's IMPURE warning, that such a routine reads and writes variables outside itself, is
off for the testbench build. Out of line, the CI lists of all four models gave the pass and fail results
recorded for the inlined build, and its short-run throughput figures, with ``test_axi_gaps`` OUT 0.1 point
lower (92.5% against 92.6%). The inlined build was not run again for this comparison.

Verilator's ``--stats`` report of the front end of the base model (x1 build, data-path tests), run once each
way on the same tree:

.. list-table::
   :header-rows: 1

   * - Tasks
     - Front end, processor time
     - Largest stages
     - C++ written
   * - inlined
     - 1,592 s
     - gate optimisation 1,732 s, loop unrolling 134 s, task inlining 81 s (wall clock, on a loaded machine)
     - 101 MB, one file of 63 MB
   * - out of line
     - 14 s
     - none over 10 s
     - 15 MB, no file over 1.5 MB
Icarus on the netlist simulates about 0.4 µs per second. Every test
spends about 120 µs in the always-on reset (two to four periods of ``aon_clk``) and about 400 µs in the LFPS
part of Polling, so a test that trains takes at least 20 minutes in Icarus. ``make test`` therefore runs the
Verilator tests that take under two minutes each and only ``test_power_on`` in Icarus, which needs no
training.

.. list-table::
   :header-rows: 1

   * - List
     - Verilator
     - Icarus
   * - ``make test`` (CI)
     - the ``DV_CI_*`` lists of ``dv/tests/lists.mk``, one per model (62 of the 154 runs of the full lists): the base,
     - the ``DV_CI_*`` lists of ``dv/tests/lists.mk``, one per model (62 of the 149 runs of the full lists): the base,
       data-path, stream and USB 2.0 tests that run in under two minutes, the link error tests, a few power
       tests, the x1 link power policy and stream moves, and the x2 training, bulk, error-target, short
       storage with streams and USB 2.0 enumeration runs
     - ``test_power_on``
   * - ``make dv-test-full``
     - every test in the plan
     - ``test_power_on``, ``test_train``, ``test_enumerate``, ``test_bulk_out_short``,
       ``test_bulk_in_short``, ``test_reset_core``, ``test_axi_error_in``, ``test_random_1``

The CI list was chosen from the measured Verilator run times below.

``make ci`` runs its jobs in parallel, one per core: lint and elab per build, the Verilator and the Icarus
half of each unit testbench, the top-level runs from their models, and one job per mutant. Every job leaves
its log and a ``PASS`` or ``FAIL`` line with its wall-clock and processor time in ``build/ci``, and the
summary prints those lines in a fixed order followed by the totals. A job that crashed, timed out
(``CI_TIMEOUT``, 3,600 s) or never started because something it needs failed counts as failed.

``make lint`` also runs ``lint-regs``, which compiles ``dv/regs/lud_regs_dump.c`` against ``sw/lud_regs.h``
and compares every offset, field mask and shift it prints (endpoint registers at endpoints 0 and 31) with
the register table of ``test_regs``. A missing compiler or a difference fails it.

In CI the Icarus half of three unit testbenches runs a shorter stimulus with the same checks, and the Icarus
half of ``tb_hs`` (about 680 s of processor time) does not run. ``make test-full`` (``UNIT_LENGTH=full``) runs
every Icarus half at the testbench defaults, which the Verilator half always uses.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Knob
     - CI (Icarus)
     - Full
   * - ``tb_pbuf``
     - ``TRAFFIC_CYCLES``
     - 4,000
     - 60,000
   * - ``tb_lane``
     - ``+bytes``
     - 8,000
     - 40,000
   * - ``tb_link_pair`` (ltx)
     - ``HEADERS_PER_SIDE``
     - 16
     - 48

``.ci/run`` was timed on a clean clone with an empty ``HOME``, limited to two cores with ``taskset`` (so
``nproc``, and with it ``make ci``, runs two jobs), on a shared machine whose other six cores were fully
loaded. In the table, the columns after the wall-clock time give processor time summed from the jobs' status
lines. The two runs passed the same jobs and failed the same seven, all known failures or the waived mutant.

.. list-table::
   :header-rows: 1

   * - Settings
     - Wall-clock time
     - Models
     - Top-level runs
     - Mutants
     - Other jobs
   * - Top-level models at -O0, no compiler cache
     - 2,954 s
     - 1,042 s
     - 2,966 s
     - not recorded
     - 642 s
   * - Models at -O1 with the coroutine at -O0, ``ccache``
     - 2,462 s
     - 2,524 s
     - 1,078 s
     - 453 s
     - 709 s
   * - The same settings on the merged tree, with the link and power tests added to the x2 model
     - 3,753 s
     - 4,474 s
     - 1,812 s
     - 560 s
     - 583 s

In the second run the front end of the ``verilator_phy`` and ``verilator_x2`` models took 768 s and 748 s of
processor time against 201 s and 177 s in the first, with the same Verilator options, while jobs whose code
did not change (the Icarus run of ``test_power_on``, the Icarus half of ``tb_lane``) also took 20 to 45%
longer. In the same period the front end of the ``verilator`` model, built on the six loaded cores from a tree
that also has later ``dma`` and RAM wrapper changes, took 649 s against 181 s and 183 s in the two runs, so
the machine load is taken to be the cause. Of the top-level runs, the known failure ``test_all_endpoints``
took 995 s and 352 s, both ending at its watchdog.

In the third run the other six cores carried a synthesis run and top-level test runs for its first half. Its length is set by the ``verilator_x2``
model, which took 2,212 s to build (``verilator_phy`` took 1,358 s), because the link and power tests now
compiled into it make Verilator's front end slower out of proportion to the number of tests. It passed 93
jobs and failed 6, all known failures or the three mutant rows of ``dv/mutants/waived.txt``.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make netlist-test`` runs the testbench against the netlist that ``make synth`` writes for the x2 build
(``1_2_yosys.v``), with ``LANES`` of 2. The cells are simulated with the platform's own models
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the ``*RVT*`` files and ``empty.v``), read where the flow
installs them. The macros are simulated with the project's models in ``dv/netlist``, which have the ports of
the platform's macros and the behaviour that the RAM wrappers expect.

``make netlist-test-verilator`` builds the same testbench, netlist, cell models and macro models in
Verilator (``--binary --timing --x-initial unique --x-assign unique``) and runs ``NETLIST_TESTS`` with
``+verilator+rand+reset+2``, so every flop, latch and macro word starts at a random value. It reads the
platform's combinational cell models and ignores their specify blocks. The sequential cells (``DFFHQx4_ASAP7_75t_R``
and the clock gate ``ICGx2_ASAP7_75t_R`` are the only ones in the netlists) are taken from the project's own
models in ``dv/netlist/lud_netlist_seq_cells.v``, written from the ``ff`` and ``statetable`` groups of the
platform's Liberty files with non-blocking assignments. Verilator 5.052 updates the primitive table of the
platform's flop model in the active region, so a flop whose D is another flop's Q takes that flop's new
value whenever it is evaluated after it. A chain of 64 of the platform's ``DFFHQx4`` instantiated last stage
first passes its input through every stage in one edge in Verilator, and is correct in Icarus 13 and when
instantiated first stage first. The Icarus target keeps the platform's models.

The inlining pass of Verilator counts the instances of a cell module once for every instance it decides on,
so its time grows with the square of the count of the commonest cells (75,635 ``AO21x1``, 65,296 ``AND2x2``
and 61,926 ``DFFHQx4`` in the netlist of main). A build with the default options was still in that pass after
25 minutes of processor time, at a resident size of 5.0 GB, and was stopped. The target therefore builds
with ``--flatten`` and marks the cells ``no_inline`` in ``dv/netlist/lud_netlist_cells.vlt``. Every cell is
still inlined, but the count is skipped. On 30,000 instances of one inverter the lint run took 40 s this way
against 225 s with the default options, and both inlined every instance.

The model of the netlist of main does not build within 6 GB, and no test has run on it in Verilator. The
front end holds 5.0 GB once it has read and elaborated the netlist, before any cell is inlined. With
``--flatten`` it reached 11.5 GB after 3.6 minutes, still growing, and was stopped there. The default options
inline every cell as well, so the same growth is expected once their slow pass ends.

A netlist without cell instances was also tried, with commands outside the Makefile. Yosys read the platform's Liberty files
(``read_liberty -ignore_miss_func``), the project's macro models as black boxes and the netlist, flattened
the cells into their Liberty functions and wrote a netlist of 170 MB in 3.3 minutes and 5.1 GB. The units
keep their hierarchy, so the probes of ``LUD_TB_NETLIST`` still find their names, and the clock gates, which
have no Liberty function, stay instances of the platform's model. Verilator passed 9.4 GB within 1.5 minutes
of reading that netlist and was stopped, so this route does not fit within 6 GB either.

Because no test past the first LFPS burst fits in the time of a run on the whole netlist, ``make unit-netlist-test`` runs top-level tests of the x1 build with
the synthesized netlist of one unit in place of its RTL, and the rest of the design in RTL. ``NETLIST_UNIT``
names the units (every unit by default) and ``UNIT_NETLIST_SEEDS`` the seeds (1 and 2). A unit is
synthesized alone by the Yosys step of the stock flow, from the same ``syn/config.mk`` as ``make pnr`` but
with ``LUD_BUILD=x1`` and ``LANES`` of 1, into ``build/unit_netlist/synth``, whenever its netlist is missing
or older than its RTL. ``read_slang`` turns the interface ports of a unit synthesized alone into flat ports
named after the modport member (``\link.u0``), so ``scripts/unit_wrapper.sh`` writes two files into the
build folder: the netlist with its module renamed ``lud_``\ *unit*\ ``_netlist``, and a wrapper with the
unit's own name, parameters and interface ports, copied from the unit's RTL header, that connects each flat
port to its interface member. Both are generated at build time and are not committed.

The model is the Verilator model of the top-level testbench (``--timing --assert --x-initial unique``) built
from the x1 RTL less the unit's top module, the wrapper, the netlist, the platform's cell models and the
project's macro models. The unit's checker binding (``lud_``\ *unit*\ ``_bind.sv``) is left out, because its
checkers read signals inside the unit, and every other checker is bound as in the RTL models. The cover
points are not compiled. Every run is started with ``+verilator+rand+reset+2`` and its seed, so the flops of
the netlist and of the RTL start at random values. Each unit runs ``test_bulk_in_short`` and
``test_bulk_out_short``. ``ltssm``, ``lfc``, ``ltx`` and ``lrx`` also run ``test_lbad_then_recovery``, in which
the host's LBAD reaches the device inside a DPP and Recovery is requested before DPPEND, so the device takes
the LBAD, replays with DL set and retrains. A run passes on exit status 0 and the test's ``PASS`` line for
its seed. The target prints one ``PASS`` or ``FAIL`` line per unit, test and seed with its wall time, and
fails on any failed run and on a synthesis, wrapper or model build that fails, which fails every run of
that unit.

With the platform's flop models, which Verilator updates in the active region, an RTL flop on the same edge
would take a netlist flop's new value in the same cycle. The wrapper therefore passes every port but the clocks through a continuous assignment with a
1 ps delay, so both sides of the unit boundary read the values from before the edge. Without the delay and with the platform's models the
``ltssm`` netlist failed all three of its tests at 76.6 µs, on the assertion of ``lud_lane_chk`` that
``phy_ack`` follows ``phy_req``. Its ``lane.tx_detect_rx`` rose at clock edge 24,455 (76.42 µs) against 24,456 in the
RTL, and every later output moved one cycle early. With the delay every output of ``ltssm`` changes in the
same cycle and to the same value in both (183 changes over ``test_bulk_out_short`` on seed 1, compared as
below).

``UNIT_NETLIST_COMPARE="``\ *test* *seed*\ ``"`` builds two more models of each named unit, the RTL and the
netlist, with a trace module bound into the unit (``scripts/unit_trace.sh``, generated from the netlist's
port list). Once the unit's core reset is low it writes every change of an output at a rising edge of the
unit's core clock, with the cycle count, so the first output where the netlist parts from the RTL is
printed with its cycle and both values. The netlist's flops start from other random values than the RTL's,
so an output that no valid qualifies can also part there.

The transmit account of the IN tests reads signals inside ``lane``, ``ltx``, ``prot`` and ``dma``. With one of
those units as a netlist the model is built with ``LUD_TB_NO_TX_ACCOUNT``, which ties the account's probes
to 0 and turns off its check in ``test_bulk_in_short``. The data, order and descriptor checks stay on.

Icarus was not used. On the Yosys netlist of the RTL it simulates about 0.4 µs per second, and
``test_bulk_in_short`` covers 544 µs of simulated time, so a run would take over 20 minutes before any cell
is added.

The ``lrx`` row below is from ``make unit-netlist-test NETLIST_UNIT=lrx`` on this tree, with the project's
sequential models, on seeds 1 and 2 (a load average of about 17 on eight cores). The other rows are from
``make unit-netlist-test UNIT_NETLIST_SEEDS=1`` on the tree before this one, with the platform's flop models,
with two units running at a time on the shared machine beside other work (a load average of about 30).
Every time is a wall-clock time on that loaded machine. The model build is the Verilator build of the
unit's model, and the run times exclude it. Cells are the standard cells of the unit's netlist, and none of
these netlists has a macro. Seed 2 was not run, because a run with a unit of about 20,000 cells took 3 to
10 minutes. A row marked not run was not reached in the time. ``epsch``, ``pbuf`` and ``dma`` have no
netlist. The synthesis of ``epsch`` alone was stopped in technology mapping (ABC) after about 40 minutes,
and ``pbuf`` and ``dma`` were not started.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Model build
     - Test
     - Seed 1
   * - ``lane``
     - 34,432
     - 188 s
     - ``test_bulk_in_short``
     - pass, 306 s
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 290 s
   * - ``ltssm``
     - 2,945
     - 245 s
     - ``test_bulk_in_short``
     - pass, 102 s
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 115 s
   * -
     -
     -
     - ``test_lbad_then_recovery``
     - pass, 77 s
   * - ``lfc``
     - 1,543
     - 210 s
     - ``test_bulk_in_short``
     - pass, 42 s
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 44 s
   * -
     -
     -
     - ``test_lbad_then_recovery``
     - pass, 40 s
   * - ``ltx``
     - 21,909
     - 477 s
     - ``test_bulk_in_short``
     - pass, 565 s
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 394 s
   * -
     -
     -
     - ``test_lbad_then_recovery``
     - pass, 420 s
   * - ``lrx``
     - 24,155
     - 1,884 s
     - ``test_bulk_in_short``
     - pass, 29 s (seed 2 pass, 32 s)
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 29 s (seed 2 pass, 48 s)
   * -
     -
     -
     - ``test_lbad_then_recovery``
     - pass, 90 s (seed 2 pass, 206 s)
   * - ``prot``
     - 23,484
     - 128 s
     - ``test_bulk_in_short``
     - pass, 171 s
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 208 s
   * - ``hs``
     - 18,164
     - 135 s
     - ``test_bulk_in_short``
     - pass, 194 s
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 208 s
   * - ``epsch``
     - no netlist
     - not built
     - ``test_bulk_in_short``
     - not run
   * -
     -
     -
     - ``test_bulk_out_short``
     - not run
   * - ``pbuf``
     - no netlist
     - not built
     - ``test_bulk_in_short``
     - not run
   * -
     -
     -
     - ``test_bulk_out_short``
     - not run
   * - ``dma``
     - no netlist
     - not built
     - ``test_bulk_in_short``
     - not run
   * -
     -
     -
     - ``test_bulk_out_short``
     - not run
   * - ``pmu``
     - 1,218
     - 151 s
     - ``test_bulk_in_short``
     - pass, 35 s
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 34 s
   * - ``csr``
     - 22,258
     - 360 s
     - ``test_bulk_in_short``
     - pass, 443 s
   * -
     -
     -
     - ``test_bulk_out_short``
     - pass, 310 s

With the platform's flop models the ``lrx`` netlist fails ``test_bulk_out_short`` on seed 1. ``lrx`` reports
the CRC-32 of every DPP as bad from the first DPH of the transfer, and from 551.0 µs the host model flags
more than 64 headers waiting on the OUT pipe. In that netlist the 128 ``dpp_data`` flops of
``lud_lrx_deframe`` take D straight from the Q of the ``window`` flops, which is the chain that the
platform's model gets wrong in Verilator. The same model build ran ``test_bulk_in_short`` in 623 s, against
29 s with the project's models.

``make unit-netlist-equiv`` writes the RTL of each named unit (``read_slang`` of the x1 file list, as the
flow reads it) and its netlist from ``make unit-netlist-test`` (the cells read from the platform's Liberty
functions, tap and fill cells deleted) as two AIGER files, and runs yosys-abc's ``dsec`` on them. Both
start from the state that two cycles of ``rst`` leave, computed by Yosys's ``sim``, and the flops without a
reset start at zero on both sides. The target prints one ``PASS`` or ``FAIL`` line per unit and passes only
on a proof of equivalence, so an undecided check fails. For ``lrx`` it ends undecided after about 8.5 minutes
at the global conflict limit of ``dsec``. The same netlist with the D input of one ``dpp_data`` flop
moved to the next ``window`` bit was found not equivalent in 8 minutes. No other unit was checked.

Coverage
~~~~~~~~

Every Verilator model of the tests is built with line and cover-property coverage (``--coverage-line
--coverage-user``, ``COVERAGE=1`` by default), so one run gives both the verdict and the coverage of that
run. Each top-level run writes ``build/coverage/dat/<model>.<test>.dat`` and each run of a unit testbench
its own file beside them. The unit testbenches get the options only from the command line of their CI jobs,
so the mutant copies, which call the same rules, are built without coverage. ``make coverage`` runs the CI
lists of the unit and top-level tests and then ``coverage-report``, and ``make ci`` runs ``coverage-report``
as one of its jobs once the unit and top-level runs have ended. ``COVERAGE=0`` builds the models without
coverage.

``coverage-report`` (``scripts/coverage.sh``) merges the data files with ``verilator_coverage --write``,
writes an lcov info file with ``--write-info`` and reads it per file with ``dv/coverage/lines.awk``. Verilator
counts the arms of a branch as lines of their own, so every line with a coverage point is a line (``DA``
record), and the arms of a line with more than one point are its branches (``BRDA`` records). A line of a
module instantiated more than once, or compiled into both builds and a unit testbench, counts once and is
covered when any instance ran it. Only files under ``rtl/`` count. The report prints the figures of each
unit (``rtl/<unit>/``, and ``top`` for the files in ``rtl/``) and of the whole RTL, and writes the figures of
every file to ``build/coverage/report/files.txt``. The job fails when:

* lines or branches of the whole RTL are below 90%,
* a cover point of the test plan was never hit and ``dv/coverage/known_unhit.txt`` does not name it with
  its reason (such a point is reported as ``LISTED``, and a listed point that is hit as ``NOW-HIT``),
* an RTL file has no coverage data and is not excluded,
* an exclusion has no reason or matches nothing,
* no data file was written, or a tool fails.

Exclusions
^^^^^^^^^^

Every exclusion is a line of ``dv/coverage/exclusions.txt``: a path or glob, optionally with a line range
(``rtl/lane/lud_lane.sv:120-124``), and the reason. The checker and bind files of every unit are excluded
whole, and so are the files that hold no statement on which Verilator places a point (the interfaces, the
package and ``lud_top``). A line range is excluded only where its logic cannot be reached in either build,
such as a tie-off of the x1 build or a defensive default. Logic that a test could reach is never excluded.

Cover points
^^^^^^^^^^^^

The cover points of the test plan are cover properties in bound modules under ``dv/cover``, one per unit,
bound by ``dv/cover/lud_cover_bind.sv`` into the coverage models only. They are read from the merged data
file by ``dv/coverage/points.awk`` (``get_coverage()`` returns 0 in Verilator), named by their hierarchy
below ``lud_top``, and summed over both builds. ``build/coverage/report/points.txt`` lists each with its
count.

.. list-table::
   :header-rows: 1

   * - Macro
     - Used as
     - Model
   * - ``fakeram_256x128``
     - one port, ``lud_ram_1p``
     - a write stores the word, a read loads ``rd_out`` on the next edge, which then holds until the next read
   * - ``fakeregfile_128x64``, ``fakeregfile_32x46``
     - one read and one write port, ``lud_ram_1r1w``
     - a write stores the bits that ``wmask_in`` selects, and a read of the word being written returns the old
       word

An access with an unknown enable, write enable or address makes the whole array unknown, and an unknown read
address makes the read data unknown. Every flop and macro word starts at X.

The target first runs a short bench of its own (``dv/netlist/lud_netlist_reset_tb.sv``). It holds each reset
for 40 cycles of its clock, or three of ``aon_clk``, with every input idle and the power controller answering
``pwr_req`` four core cycles later, waits 64 core cycles and checks that every control output at the top is
known and at the reset value that ``test_power_on`` expects. It runs ``aon_clk`` at 1 MHz, because at
32.768 kHz the always-on reset alone is about 20,000 core cycles of gate-level simulation.

The top-level testbench then runs ``NETLIST_TESTS``. The netlist has no internal
names of the RTL except the ports of the units whose hierarchy synthesis keeps and the clock-gate outputs,
so the testbench is compiled with ``LUD_TB_NETLIST``, which reads the header scoreboard at the ports of
``prot`` and the gated clocks at the gate outputs. The transmit account reads signals inside ``lane``,
``ltx``, ``prot`` and ``dma`` that the netlist does not have, so its probes read 0 there and an IN test fails
its account check on the netlist. ``NETLIST_TESTS`` names the tests (``test_power_on`` and
``test_bulk_out_short`` by default), and each is killed after ``NETLIST_TIMEOUT`` seconds (14,400).

On the x2 netlist of this tree's RTL the reset bench passes in 143 s with its build, and ``test_power_on``
passes in 3,099 s (138 us of simulated time, about 0.045 us per second, most of it in the always-on reset
before the checks), on a machine shared with layouts. A test that trains and moves data would take many
hours at that rate, and ``test_bulk_out_short`` was not run on the netlist.

   * - Group
     - Points
     - Module
   * - LTSSM states
     - each of the 18 states of ``ltssm_state_e``
     - ``lud_ltssm_cover``
   * - LTSSM transitions
     - each transition the ltssm chapter states: SS.Disabled to Rx.Detect, Rx.Detect to Polling.LFPS and to
       SS.Disabled, Polling.LFPS to Polling.RxEQ, Rx.Detect and Compliance, each Polling substate to the next
       and to Rx.Detect on timeout, Polling.Idle to U0 and to Loopback, U0 to Recovery, U1, U2, U3,
       Rx.Detect and SS.Disabled, U1 to U2, U1, U2 and U3 to Recovery.Active and to Rx.Detect (a ``pipe_clk`` reset),
       U1 and U2 to SS.Inactive, each Recovery substate to the next and to SS.Inactive,
       Recovery.Configuration to Hot Reset and to Polling.LFPS, Recovery.Idle to U0 and to Loopback, Hot
       Reset to U0 and to SS.Inactive, SS.Inactive to Rx.Detect, Loopback to Rx.Detect and Compliance to
       Rx.Detect (43 points)
     - ``lud_ltssm_cover``
   * - Link commands sent
     - LGOOD_n, LCRD_x, LBAD, LRTY, LAU, LXU, LPMA, LGO_U1, LGO_U2
     - ``lud_lfc_cover``, ``lud_ltx_cover``
   * - Link commands received
     - LGOOD_n, LCRD_x, LRTY, LBAD, LAU, LXU, LPMA, LGO_U1, LGO_U2, LGO_U3
     - ``lud_lfc_cover``
   * - Credit counts
     - remote and local count at 0 and at the limit, for Type 1 and Type 2, at a limit of 4 and of 7, in
       U0 at Gen 2 once both advertisements are done (16 points). The local count is the limit less the
       headers held in the Rx header buffers and the LCRD_x still owed.
     - ``lud_lfc_cover``
   * - Receive errors
     - a header error answered with LBAD, and the third error in a row, which sends no LBAD
     - ``lud_lrx_cover``
   * - Recovery causes
     - the host's TS1 in U0, an LGOOD_n or LCRD_x out of order, PENDING_HP_TIMER, CREDIT_HP_TIMER,
       PM_LC_TIMER, the third receive error, another failed header check, a sequence error, an errored DPP,
       and the exit from U1, U2 and U3 (the transitions above)
     - ``lud_lfc_cover``, ``lud_lrx_cover``, ``lud_ltssm_cover``
   * - Power states
     - U1 and U2 entered on the host's LGO_Ux and on the device's own, U3 entered on the host's LGO_U3, each
       left by an exit that either side started, U3 left on the host's LFPS seen while the domain was off,
       the host's LGO_U1 and LGO_U2 refused with LXU, the device's LGO_U1 and LGO_U2 refused by the host,
       and a doorbell written in U1, U2 and U3
     - ``lud_lfc_cover``, ``lud_power_cover``, ``lud_csr_cover``
   * - AXI errors
     - an error response on an OUT and an IN descriptor read, an IN payload read, an OUT payload write, a
       stream-context read or write-back, and an event write
     - ``lud_dma_cover``
   * - Stream-context cache
     - a doorbell that hits the cache, one that misses it and goes to the pending bitmap, an eviction of a
       dirty context, a stream taken from the pending bitmap and one put back there
     - ``lud_epsch_cover``
   * - Isochronous
     - a missed interval (an IN request with no data ready)
     - ``lud_prot_cover``
   * - USB 2.0 engine
     - each state of the line state machine (9) and of the transaction state machine (7)
     - ``lud_hs_cover``

Coverage results
^^^^^^^^^^^^^^^^

The figures below come from the ``coverage-report`` job of ``.ci/run`` on a clean clone of the tree of this
chapter (the Verilator runs of the four top-level CI lists and the Verilator half of the unit testbench
jobs).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 189 of 189 (100%)
     - 223 of 223 (100%)
   * - csr
     - 413 of 413 (100%)
     - 96 of 97 (99.0%)
   * - dma
     - 1,112 of 1,125 (98.8%)
     - 679 of 691 (98.3%)
   * - epsch
     - 496 of 501 (99.0%)
     - 257 of 262 (98.1%)
   * - hs
     - 982 of 1,031 (95.3%)
     - 438 of 463 (94.6%)
   * - lane
     - 841 of 852 (98.7%)
     - 1,027 of 1,045 (98.3%)
   * - lfc
     - 310 of 312 (99.4%)
     - 310 of 316 (98.1%)
   * - lrx
     - 325 of 332 (97.9%)
     - 395 of 405 (97.5%)
   * - ltssm
     - 699 of 737 (94.8%)
     - 504 of 551 (91.5%)
   * - ltx
     - 321 of 323 (99.4%)
     - 396 of 398 (99.5%)
   * - pbuf
     - 643 of 643 (100%)
     - 318 of 319 (99.7%)
   * - pmu
     - 248 of 250 (99.2%)
     - 95 of 97 (97.9%)
   * - prot
     - 654 of 656 (99.7%)
     - 288 of 292 (98.6%)
   * - whole RTL
     - 7,233 of 7,364 (98.2%)
     - 5,026 of 5,159 (97.4%)

Both targets are met. Of the 154 cover points, 114 were hit and 40 were not. Each of the 40 is named in
``dv/coverage/known_unhit.txt`` with its reason, and the known-issues chapter groups them. The list of
uncovered lines per file is in ``build/coverage/report/files.txt``.

CI time
^^^^^^^

Coverage is compiled into the CI models, because a coverage build costs nothing measurable to build and a
second, separate run of the CI lists would cost more than the slowdown of one run. A top-level run is about
1.7 times slower with coverage (1.27 to 1.94 over five runs measured both ways). ``make ci`` took 1,048 s on eight cores
with 7,632 s of job processor time in ``.ci/run`` on the tree of this chapter. In an earlier run of 7,563 s the
parts were 3,248 s for the top-level runs, 1,679 s for the unit testbench jobs, 1,621 s for the mutant runs,
149 s for the proofs and the rest for the model builds, lint and elaboration. A two-core run was not made, and
is estimated from those figures at about 64 minutes. The mutant rows M34 to M53 added 1,098 s of processor
time in their own runs, which brings the estimate to about 73 minutes. It was not measured again.
To keep it there, the x2 ``test_regs`` run, the Gen 1 isochronous OUT and MULT runs and four USB 2.0 runs
(``test_hs_bus_reset``, ``test_hs_lpm``, ``test_hs_stale_ep0_in``, ``test_hs_ping_status_stage``) were moved
from the CI lists to the full list.

The short runs for the descriptor-read errors, the stream-context cache and the USB 2.0 discards and L1
wakes add six runs to the CI lists. ``test_axi_error_desc_short`` and ``test_hs_discard_wake`` pass on both
builds, and so does ``test_stream_cache_evict`` after the fix of the stream-context cache described in the epsch chapter. Their processor times on the
coverage build, from the status lines of ``build/ci`` with other jobs on the machine, are below (273 s
together).

.. list-table::
   :header-rows: 1

   * - Run
     - x1
     - x2
   * - ``test_axi_error_desc_short``
     - 21 s (``verilator``)
     - 27 s
   * - ``test_stream_cache_evict`` (measured while it failed, ending at its watchdog)
     - 34 s (``verilator_phy``)
     - 47 s
   * - ``test_hs_discard_wake``
     - 63 s (``verilator``)
     - 81 s

Mutants
~~~~~~~

``dv/mutants/mutants.tsv`` holds the deliberate test bugs. Each row is a one-line fault of the RTL that is
applied to a copy of the tree, never to the product, and names the make target that must fail with it in
place. The columns are the row's id, the unit it is charged to, the file and line, the class (control or
data), the old and the new text of the line, and the target.

``scripts/mutants_draw.sh COUNT SEED SOURCE...`` draws rows into the table. A source is a unit (every file of
``rtl/<unit>``), ``UNIT:FILE`` for one file, or ``UNIT:FILE:FIRST-LAST`` for a line range of that file, and
its rows are charged to the unit named. The eligible lines are the assignments of the sources, leaving out
comments, parameters, loop headers and the checker and bind files. ``shuf`` orders them with a random source
derived from SEED, and each line in turn takes the first operator of the fixed list below that changes it.
A first pass allows control faults up to half of COUNT (rounded down) and data faults up to the rest. Where
the lines of the sources cannot give that split, a second pass fills the count from either class. A line
that already has a row is skipped, and a draw only appends rows.

.. list-table::
   :header-rows: 1

   * - Class
     - Operators (old to new)
   * - control
     - ``==`` to ``!=``, ``!=`` to ``==``, ``&&`` to ``||``, ``||`` to ``&&``, ``1'b1`` to ``1'b0``,
       ``1'b0`` to ``1'b1``, ``<`` to ``<=``, ``>`` to ``>=``
   * - data
     - ``+`` to ``-``, ``-`` to ``+``, ``^`` to ``|``, ``&`` to ``|``, ``[0]`` to ``[1]``

The table is committed before any of its new rows runs. A row leaves it only when its fault no longer builds
or its line is gone, and when other work moves a line only the row's line number changes. ``make mutants``
runs every row whose unit is listed in ``dv/mutants/enabled.txt``, and ``make ci`` runs each as a job of its
own. ``make mutant-run-M35`` runs one row. The copy is built with Verilator's linter first, and the row is
killed when its target fails. The target runs the unit testbenches with ``+stop_on_error``, which ends a
run with ``$fatal`` at its first error, so a killed row stops there. A fault that does not build, a line that no longer holds the old text, and a
target that outlasts ``MUTANT_TIMEOUT`` (1,800 s of wall-clock time) fail the job and are no kill, while a
testbench's own cycle watchdog is a kill. A survivor fails its job unless ``dv/mutants/waived.txt`` names
it with its reason. Such a row is either proved equivalent to the design by ``make mutant-equiv ID=<id>``,
which runs the SymbiYosys miter of ``dv/mutants/equiv`` for its file or unit, or waived, and at most two rows
are waived.

.. list-table::
   :header-rows: 1

   * - Rows
     - Draw
   * - M01 to M30
     - the first draw, 30 rows across the units
   * - M31 to M33
     - ``mutants_draw.sh 3 lochnagar-hs hs``
   * - M34 to M37
     - ``mutants_draw.sh 4 lochnagar-lane lane``
   * - M38 to M41
     - ``mutants_draw.sh 4 lochnagar-lrx lrx``
   * - M42, M43
     - ``mutants_draw.sh 2 lochnagar-csr-notify csr:rtl/csr/lud_csr_notify.sv``
   * - M44, M45
     - ``mutants_draw.sh 2 lochnagar-iso-events prot:rtl/common/lud_iso_events.sv``
   * - M46, M47
     - ``mutants_draw.sh 2 lochnagar-dma-xfer dma:rtl/dma/lud_dma_xfer.sv``
   * - M48, M49
     - ``mutants_draw.sh 2 lochnagar-hs-out hs:rtl/hs/lud_hs_out.sv``
   * - M50, M51
     - ``mutants_draw.sh 2 lochnagar-prot-iso prot:rtl/prot/lud_prot_iso.sv``
   * - M52, M53
     - ``mutants_draw.sh 2 lochnagar-iso-mult prot:rtl/prot/lud_prot_in.sv:145-190
       prot:rtl/prot/lud_prot_in.sv:436-466``

The two ranges of ``lud_prot_in.sv`` are the lines that enforce ISO_CFG.MULT and MAX_BURST: the limit of an
interval and the grant of each ACK TP, and the count of DPs left and the finished flag of each interval.

Mutant results
^^^^^^^^^^^^^^

The 20 rows M34 to M53 were run with ``make mutant-run-<id>``, two at a time, on the tree of this chapter and
on a shared machine with a load of about 30 on its eight cores. The processor time is that of each job's
status line, 1,098 s in all. M10 and M13 were run again against the extended ``tb_dma`` and still survive
(36 s and 37 s). The other rows of M01 to M33 were not run again.

.. list-table::
   :header-rows: 1

   * - Row
     - File and line
     - Class
     - Target
     - Result
     - Processor time
   * - M34
     - ``lud_lane_tx_core.sv`` 162
     - control
     - ``mutant-test-lane``
     - killed
     - 42 s
   * - M35
     - ``lud_lane_deskew.sv`` 250
     - data
     - ``mutant-test-lane``
     - killed
     - 70 s
   * - M36
     - ``lud_lane_rx_pipe.sv`` 327
     - control
     - ``mutant-test-lane``
     - killed
     - 40 s
   * - M37
     - ``lud_lane_ctl.sv`` 144
     - data
     - ``mutant-test-lane``
     - row removed, its line is gone (the PhyStatus wait moved to ``lud_lane_status``)
     - 42 s before its removal
   * - M38
     - ``lud_lrx.sv`` 26
     - control
     - ``mutant-test-lrx``
     - killed
     - 44 s
   * - M39
     - ``lud_lrx_deframe.sv`` 299
     - control
     - ``mutant-test-lrx``
     - killed
     - 46 s
   * - M40
     - ``lud_lrx_deframe.sv`` 180
     - data
     - ``mutant-test-lrx``
     - killed
     - 41 s
   * - M41
     - ``lud_lrx_deframe.sv`` 284
     - data
     - ``mutant-test-lrx``
     - killed
     - 36 s
   * - M42
     - ``lud_csr_notify.sv`` 133
     - control
     - ``mutant-test-csr``
     - killed
     - 90 s
   * - M43
     - ``lud_csr_notify.sv`` 180
     - data
     - ``mutant-test-csr``
     - killed
     - 90 s
   * - M44
     - ``lud_iso_events.sv`` 70
     - control
     - ``mutant-test-prot``
     - killed
     - 56 s
   * - M45
     - ``lud_iso_events.sv`` 97
     - data
     - ``mutant-test-prot``
     - survives, proved equivalent
     - 57 s
   * - M46
     - ``lud_dma_xfer.sv`` 356
     - control
     - ``mutant-test-dma``
     - killed
     - 37 s
   * - M47
     - ``lud_dma_xfer.sv`` 202
     - data
     - ``mutant-test-dma``
     - killed
     - 43 s
   * - M48
     - ``lud_hs_out.sv`` 132
     - control
     - ``mutant-test-hs``
     - killed
     - 83 s
   * - M49
     - ``lud_hs_out.sv`` 133
     - data
     - ``mutant-test-hs``
     - killed
     - 74 s
   * - M50
     - ``lud_prot_iso.sv`` 180
     - control
     - ``mutant-test-prot``
     - killed
     - 50 s
   * - M51
     - ``lud_prot_iso.sv`` 94
     - data
     - ``mutant-test-prot``
     - killed
     - 55 s
   * - M52
     - ``lud_prot_in.sv`` 462
     - control
     - ``mutant-test-prot``
     - killed
     - 52 s
   * - M53
     - ``lud_prot_in.sv`` 185
     - data
     - ``mutant-test-prot``
     - killed
     - 50 s

Four rows survived their unit testbench at the first run. Three are now killed by checks written from the
unit chapters, and one is proved equivalent:

* M35 takes the K flags of a block read from logical lane 0 alone from lane 1, which the x2 build does only
  on one lane. ``tb_lane`` ran the x2 build on both lanes only, and now also runs it with ``+one_lane`` at Gen
  2 and at Gen 1. At Gen 1 the K27.7 that opens each packet reaches ``lrx`` without its K flag. At Gen 2 every
  K flag is 0, and the Gen 2 run passes with the fault in place.
* M46 sets ``drained`` of ``lud_dma_xfer`` once every service is idle, with an engine still at work, so
  ``dma_busy`` falls while the OUT engine waits for its packet. ``tb_dma`` now checks that ``busy`` is high
  while an engine holds a packet or a word at a ``pbuf`` port, as the dma chapter requires.
* M51 moves the wrap of the bus interval phase to 40,002 cycles. Every ITP of ``tb_prot`` reloaded the phase
  before the wrap, and the testbench now times one bus interval between ITPs at 40,000 cycles.
* M45 changes ``4'(ep - EP_NUM)`` to ``4'(ep + EP_NUM)`` in a loop where ``ep`` runs from 16 to 31, and both give
  the same constant for every ``ep``. ``make mutant-equiv ID=M45`` proves it with ``abc pdr`` on a miter of
  ``lud_iso_events`` and its faulted copy that compares every output (10 s of processor time). The same miter
  fails on M44 with a counterexample at step 4. M45 is listed in ``dv/mutants/waived.txt`` as equivalent, and
  the waived rows are still M10 and M13.

Results
~~~~~~~

Every top-level test of the full list was run once on the tree of commit b15f8e0 with ``make dv-test-full``
(Verilator with seed 1, and the Icarus runs on the netlist), on six cores beside a two-core ``.ci/run``. Every
run passed except those in ``dv/tests/known_failing.txt``, and every listed test failed. Among the runs that
passed for the first time on that tree are ``test_hot_reset_in``, ``test_hot_reset_out``,
``test_warm_reset_in``, ``test_disconnect_in``, ``test_reset_pipe``, ``test_reset_pipe_u2``,
``test_reset_core_u2``, ``test_u3_entry_time``, ``test_u1_credit_type1_zero``, ``test_x2_lane_loss_u0``,
``test_link_pending_timer_dpp``, ``test_link_dpp_babble`` and ``test_gen1_train``. After the U3
power-down sequence was made to wait for the PIPE handshake into P3, ``test_u3_exit``, ``test_apb_in_u3``,
``test_reset_pipe_u3``, ``test_reset_utmi_aon_u3`` and ``test_u3_entry_time`` were run again on the x1 model
of the landed tree and passed, and ``test_reset_core_u3`` failed as listed. The sections below give the
earlier runs of each area on its own branch of the tree.

Data-path runs
^^^^^^^^^^^^^^

The runs below were made in Verilator with seed 1 on the x1 build, after the host model's bulk OUT was fixed
(it turned an ACK TP's sequence number into a packet index with a signed remainder that went negative after
about 96 packets, which was the bulk OUT stop of the earlier known failures). Each row names the commit whose
testbench was run. The machine had a load average of about 15 on 8 cores.

.. list-table::
   :header-rows: 1

   * - Test
     - Testbench
     - Result
     - Time
   * - ``test_bulk_out_1m``
     - 055b8a5, 8a24670
     - pass, 92.9% of the data-valid capacity of one lane (both runs)
     - 6 min, 5 min
   * - ``test_prot_busy_out``
     - 055b8a5
     - pass, OUT 92.0% and IN 86.9% (not enforced in this test)
     - 4 min
   * - ``test_reset_utmi``, ``test_reset_aon``
     - 055b8a5
     - pass
     - 4.5 min, 3.5 min
   * - ``test_reset_core_in``
     - 055b8a5
     - pass
     - 4 min
   * - ``test_warm_reset_in``, ``test_disconnect_in``
     - 055b8a5
     - fail, ``lud_ltx_chk`` assertion ``a_hdr_hold`` after the reset, as in ``test_hot_reset_in``
     - under 4 min each
   * - ``test_in_end_of_burst``
     - 055b8a5
     - fail, no End of Burst on the fifth DP, the burst ends on NRDY, data correct
     - 2.5 min
   * - ``test_out_quota_limit``
     - a4b3cf4
     - fail, writes past 212 OUT pages accepted; the traffic that follows is correct
     - 3.5 min
   * - ``test_bulk_out_short``, ``test_bulk_in_short``
     - a4b3cf4
     - pass, 92.6% and 87.7% (not enforced in the short runs)
     - 2.5 min, 2 min
   * - ``test_bulk_concurrent_short``
     - a4b3cf4
     - pass, OUT 88.8% and IN 85.0%, both at once
     - 2.5 min
   * - ``test_bulk_concurrent_1m``
     - 055b8a5
     - pass, OUT 89.7% and IN 88.7% of the data-valid capacity of one lane, both at once
     - 10 min
   * - ``test_stream_basic``
     - 144021b
     - fail, the prime is answered with NRDY, then an ERDY naming no stream and STALL to the stream's ACK TP
     - 2.5 min
   * - ``test_all_endpoints``
     - 8a24670
     - pass (with OUT quotas of 5 pages, and the host taking an OUT ACK with NumP 0 as flow control)
     - 1.7 min
   * - ``test_bulk_out_short``
     - 8a24670
     - pass, 92.6%
     - 1.5 min
   * - ``test_axi_error_out``
     - 8a24670
     - pass (the host drops the STALLs left in the halted pipe on recovery)
     - 1.6 min
   * - ``test_stream_switch_prefetched``
     - a4b3cf4
     - fail, STALL to the ACK TP that selects stream 1
     - stopped after the failure
   * - ``test_reset_pipe``
     - 2f72f7c
     - pass, the host retrains by itself after the device's Polling LFPS (986 µs simulated)
     - 2.7 min
   * - ``test_reset_core``
     - 2f72f7c
     - pass
     - 2.9 min
   * - ``test_hot_reset_in``
     - 2f72f7c
     - fail, the host's Recovery with the Hot Reset bit does not complete, so no check after the reset ran
     - 14 min (watchdog)
   * - ``test_stream_unconfigured``, ``test_stream_context_error``, ``test_stream_empty_ring``
     - 2f72f7c
     - fail, STALL to the host's selection of stream 1 before the checks of each test (streams are not
       built)
     - under 2 min each
   * - ``test_device_notifications``
     - 01a384e
     - pass, one TP per write with the fields of each type, type 4 refused
     - 2.1 min
   * - ``test_stream_hot_reset``
     - 01a384e
     - fail, STALL to the selection of stream 1, so the Hot Reset never ran (streams are not built)
     - 1.9 min
   * - ``test_reset_pipe``, ``test_train``, ``test_bulk_in_short``, ``test_bulk_out_short``
     - 01a384e
     - pass (87.7% IN and 92.6% OUT in the short runs)
     - 2 to 3.6 min
   * - ``test_hot_reset_in``
     - 01a384e
     - fail as at 2f72f7c. The host's ``force_recovery`` keeps waiting after its Recovery gives up, so
       ``hot_reset`` never returns and the early end of the test on that failure is not reached
     - 10.6 min (watchdog)
   * - ``test_reset_core``
     - 01a384e
     - pass
     - 1.7 min

The rows for 01a384e ran on the RTL of the ``outpath`` and ``dma`` branches merged at that commit.
``test_x2_storage_1m`` has not been run, because its model (``verilator_x2``) was not built with it. It was
only compiled with slang, as were the other new tests before their first Verilator build.


These runs were made on the x1 build with seed 1 and ``+TIMER_SHIFT`` 8. The time is the wall-clock time of
one run on a shared machine. The Verilator rows of ``test_power_on`` and ``test_train`` were run on the
testbench compiled at -O0 after the last design fixes, and the other rows on earlier builds at -Os. Tests
that are not listed were not run with the present testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Simulator
     - Result
     - Time
   * - ``test_power_on``
     - Verilator
     - pass
     - 10 s
   * - ``test_power_on``
     - Icarus
     - fail (IRQ_STATUS.LINK set after reset, since fixed and not re-run in Icarus); every control
       output known and at its reset value
     - 4 min 11 s
   * - ``test_train``
     - Verilator
     - pass
     - 68 s
   * - ``test_train``
     - Icarus
     - fail (no link-change event, since fixed and not re-run in Icarus); U0 at Gen 2 reached
     - 19 min 20 s
   * - ``test_enumerate``
     - Verilator
     - fail (IN descriptor completes before the ACK of its last packet)
     - 21 s
   * - ``test_bulk_out_short``
     - Verilator
     - pass, 92.6% of capacity
     - 25 s
   * - ``test_bulk_in_short``
     - Verilator
     - pass, 87.7% of capacity
     - 23 s
   * - ``test_credit_one``
     - Verilator
     - pass
     - 23 s
   * - ``test_reset_core``
     - Verilator
     - pass
     - 50 s
   * - ``test_reset_utmi``
     - Verilator
     - fail (bulk OUT stops after 96 packets)
     - 35 s
   * - ``test_axi_gaps``
     - Verilator
     - pass
     - 25 s
   * - ``test_random_1``, ``test_random_2``
     - Verilator
     - fail (ring-wrap cover point missed), no data error
     - 30 s, 37 s
   * - ``test_random_3``
     - Verilator
     - pass
     - 41 s
   * - ``test_bulk_in_1m``
     - Verilator (-O0, after the last design fixes)
     - pass, 91.5% of the data-valid capacity of one lane
     - about 4 min

The runs below were made on builds of the testbench taken while the host pipes and the tests of the data
path, resets and endpoints were added, on a machine whose load average was 20 to 30 on 8 cores, so their
times are several times those of an idle machine.

.. list-table::
   :header-rows: 1

   * - Test
     - Simulator
     - Result
     - Time
   * - ``test_train``, ``test_enumerate``
     - Verilator
     - pass
     - 13 min each
   * - ``test_bulk_in_short``, ``test_bulk_out_short``
     - Verilator
     - pass
     - 15 min each
   * - ``test_bulk_in_short``
     - Icarus
     - pass, 87.7% of capacity, 606 µs simulated
     - 77 min
   * - ``test_bulk_out_short``
     - Icarus
     - pass, 92.6% of capacity, 604 µs simulated
     - 78 min
   * - ``test_random_1``, ``test_random_2``
     - Verilator
     - pass, a ring wrapped in each
     - 2.5 min, 19 min
   * - ``test_control_data``, ``test_reset_core_in``, ``test_axi_error_event``
     - Verilator
     - pass
     - 4.5 min, 7.5 min, 14 min
   * - ``test_axi_error_desc``
     - Verilator
     - fail (EP_STATUS reads RUNNING and HALTED together)
     - 4.5 min
   * - ``test_axi_error_out``
     - Verilator
     - fail (RUNNING and HALTED together, and STALL after CLEAR_HALT and SET_DEQ)
     - 14.5 min
   * - ``test_hot_reset_in``, ``test_hot_reset_out``
     - Verilator
     - fail (ltx checker ``a_hdr_hold`` at the Hot Reset)
     - under 5 min
   * - ``test_credit_one``, ``test_axi_gaps``, ``test_reset_core``
     - Verilator
     - pass
     - 10.5 min, 12.5 min, 17.5 min
   * - ``test_in_end_of_burst``
     - Verilator
     - fail (no End of Burst, the burst ends on NRDY), data correct
     - 10 min
   * - ``test_bulk_out_short``, after the host resends OUT packets answered with NRDY
     - Verilator
     - pass
     - 4 min
   * - ``test_reset_aon``, same build
     - Verilator
     - fail (the background OUT still stops with no device answer)
     - 6 min
   * - ``test_all_endpoints``, ``test_prot_busy_out``, same build
     - Verilator
     - fail (the EP1 OUT gets no device answer, then the watchdog), no host violation
     - 25 min each

With the testbench as it was before the fixes to the memory model's write-response times and to the
header scoreboard, the following runs were also made in Verilator. ``test_bulk_out_1m`` (658 s), ``test_prot_busy_out`` (380 s, watchdog)
and ``test_reset_aon`` (32 s) failed because bulk OUT stops after 96 packets. ``test_axi_error_in`` (453 s,
watchdog) failed with no STALL. ``test_cut_through_underrun`` (20 s) stopped on the ``lud_pbuf_chk``
assertion "link read word dropped". ``test_reset_pipe`` (302 s, watchdog) failed with no Port Capability LMP
after retraining, and its PHY model flagged the transmit pattern cut by ``pipe_rst``, a testbench fault
since fixed. These runs have not been repeated.

The lane and power tests were run in Verilator with seed 1 on a machine shared by many builds, at about 1.6
us of simulated time per second, on the design with U1, U2 and U3 and the lane-count negotiation of
``ltssm``. Tests that are not listed were not run.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
   * - ``test_train``, ``test_bulk_in_short``
     - x1
     - pass (87.7% for the short IN, as before the two-lane host)
   * - ``test_x2_train``, ``test_x2_train_flip``, ``test_x2_host_x1``, ``test_x2_lane_fail_polling``
     - x2
     - pass
   * - ``test_x2_bulk_short``
     - x2
     - pass, 82.5% of the capacity of two lanes for 64 KiB IN (no target for the short run)
   * - ``test_u3_entry_time``
     - x1
     - pass, ``pwr_retain`` 1,910 core cycles after the host entered U3, with 1 us reads outstanding (run
       before the lane-count negotiation was merged)
   * - ``test_host_lgo_u1_accept``
     - x1
     - fail. LAU and U1 entry pass. On the host's exit the PHY model flags the transmitter out of electrical
       idle in P1, and the link does not return to U0 before the watchdog (run before the lane-count
       negotiation was merged).
   * - ``test_u1_doorbell``
     - x1
     - fail. The device leaves U1 for the doorbell, ERDY and the transfer follow, EXIT_LAT_U1 reads 16
       (1.6 us), but the PHY model flags the transmitter out of electrical idle in P1.
   * - ``test_u3_exit``, ``test_apb_in_u3``
     - x1
     - fail. The PHY model flags the transmitter out of electrical idle in P3 on the host's U3 wake. U0 is
       reached 193 us after the host's wake LFPS began, and EXIT_LAT_U3 reads 100 (100 us). The exit by
       ``remote_wake`` also reaches U0 (device wake LFPS 100 us, EXIT_LAT_U3 100), and the IN transfer
       posted before U3 completes. The host's own exit figure is printed only for its own exits, and reads
       negative for an exit started by the device.
   * - ``test_u1_toggle``
     - x1
     - fail. ``lane``, ``ltssm`` and ``lfc`` clocks run through the 20 us count as allowed, but ``ltx``,
       ``lrx``, ``prot``, ``pbuf`` and ``csr`` also run for its first 5.3 us. The host goes to electrical
       idle one block after its LPMA, and the PHY model's elastic buffer is flushed on electrical idle, so
       the LPMA may not reach the device, which would then wait for PM_ENTRY_TIMER in U0.

``test_x2_lane_loss_u0``, ``test_x2_bulk_in_1m``, ``test_x2_bulk_out_1m``, ``test_x1_host_x2``,
``test_lgo_during_advertisement``, ``test_u2_doorbell``, ``test_u1_entry_doorbell``,
``test_u1_credit_type1_zero``, ``test_lgo_header_in_flight``, ``test_lgo_unacked_header`` and
``test_u2_toggle`` were built but not run. With the final testbench, ``test_power_on`` passes in Icarus on the
netlist of the x1 build. The x2 testbench was compiled in Icarus only against a port stub of ``lud_top``.

The power tests of the full list that had not been run were then run in Verilator on the x1 build with seed 1,
on commit 25a5a92 (the merged tree) with its testbench unchanged.

.. list-table::
   :header-rows: 1

   * - Test
     - Result on 25a5a92
   * - ``test_lgo_during_advertisement``
     - pass. The early LGO_U1 gets neither LAU nor LXU, and the link returns to U0 through one Recovery.
   * - ``test_u2_doorbell``
     - pass. The device starts the exit, and EXIT_LAT_U2 reads 1,008 (100.8 us).
   * - ``test_u1_entry_doorbell``
     - pass. The LGO_U1 that meets the descriptor read is refused with LXU.
   * - ``test_u1_credit_type1_zero``
     - fail. The LGO_U1 at zero Type 1 credits is refused with LXU as expected, but the LGO_U1 sent 6.25 us
       after the host stopped withholding its credits is also refused with LXU.
   * - ``test_lgo_header_in_flight``, ``test_lgo_unacked_header``
     - pass
   * - ``test_u2_toggle``
     - fail, as ``test_u1_toggle``. The ``ltx``, ``lrx``, ``prot``, ``pbuf`` and ``csr`` clocks run for the
       first 1,705 cycles (5.3 us) of the count.
   * - ``test_apb_in_u3``
     - pass

With the PHY model delivering the words buffered before the host's electrical idle (commit cfcaca6), the
power tests below were run in Verilator on the x1 build with seed 1, on a model of commit eeed750. That model
was built before the credit-state print of ``test_u1_credit_type1_zero`` was added, and its U1 and U2 entry
check read the device's entry time from an event control that never fired, so it printed a negative delay
and could not fail. Commit e62f584 takes the time from the PowerDown poll instead, and has not been built or
run. The toggle counts, which start only once PowerDown shows the state, are not affected.

.. list-table::
   :header-rows: 1

   * - Test
     - Result on eeed750
   * - ``test_u1_toggle``
     - pass. Only clocks 0 to 3 (``lane``, ``ltssm``, ``lfc``) have edges in the 20 us count. EXIT_LAT_U1
       reads 17 (1.7 us) for the host's exit.
   * - ``test_u2_toggle``
     - pass. Only clocks 0 to 3 have edges. EXIT_LAT_U2 reads 1,008 (100.8 us) for the host's exit.
   * - ``test_host_lgo_u1_accept``
     - pass. EXIT_LAT_U1 reads 17 (1.7 us).
   * - ``test_reset_utmi_aon_u1``, ``test_reset_core_u1``, ``test_reset_utmi_aon_u2``
     - pass
   * - ``test_reset_pipe_u1``
     - pass. STATUS.LINK_STATE reads Rx.Detect after the reset, and the link trains again.
   * - ``test_reset_core_u2``
     - fail. The reset clamps ``pipe_rate`` to Gen 1 together with PowerDown P3 while the PHY is in P2, which
       the PHY model reports as a Rate change outside P0 and P1. The reset checks themselves pass.
   * - ``test_u3_entry_time``
     - fail. The device now enters U3 on the host's LPMA, and ``pwr_retain`` rises 543 core cycles after the
       host's entry, inside the target. In the cycle the domain is isolated, the clamp takes ``pipe_rate`` to
       Gen 1 while the PHY is in P3, which the PHY model reports as a Rate change outside P0 and P1.
   * - ``test_u3_exit``
     - fail, for the same reason. The PHY model reports a Rate change in P3 at each isolation and at each
       release of it. Otherwise both exits pass: the host's wake reaches U0 and EXIT_LAT_U3 reads 100
       (100 us), ``remote_wake`` gives a device LFPS of 100 us and EXIT_LAT_U3 100, and the IN transfer posted
       before U3 completes.
   * - ``test_apb_in_u3``
     - fail, for the same reason (it passed on 25a5a92, where the device entered U3 only at PM_ENTRY_TIMER).
       Its own APB and ``irq`` checks pass.

``test_reset_pipe_u2``, ``test_reset_pipe_u3``, ``test_reset_core_u3``, ``test_reset_utmi_aon_u3`` and
``test_u1_credit_type1_zero`` were built on eeed750 but not run. The x2 lists name ``test_u1_toggle``, ``test_u2_toggle``,
``test_u3_entry_time`` and ``test_u3_exit``. A model of the x2 build was started on eeed750 and stopped
unfinished after 36 minutes of a Verilator front end under a load average near 20, so no power test has run
on the x2 build and no exit latency has been measured at Gen 2x2.

The power tests below were run in Verilator on the x2 build at Gen 2x2 with seed 1, on a model of commit
d10f995, whose RTL is that of the merged tree. Each took 127 s to 214 s of CPU time and 11 to 17 minutes of
wall-clock time on a machine with a load average near 20. EXIT_LAT_U1 and EXIT_LAT_U2 count units of 32
core cycles and EXIT_LAT_U3 microseconds. The host's time runs from the first LFPS of either side to U0.

.. list-table::
   :header-rows: 1

   * - Test
     - Result on d10f995, x2 build
   * - ``test_u1_toggle``
     - pass. PowerDown P1 131 ns after the host's entry. In the 20 us count only clocks 0 to 3 have edges
       (6,250 to 6,400 each). EXIT_LAT_U1 reads 17 (1.7 us), and the host's exit took 2,050 ns.
   * - ``test_u2_toggle``
     - pass. PowerDown P2 131 ns after the host's entry, and only clocks 0 to 3 have edges. EXIT_LAT_U2
       reads 1,008 (100.8 us), and the host's exit took 101,160 ns.
   * - ``test_u1_doorbell``
     - pass. The device starts the exit. EXIT_LAT_U1 reads 17 (1.7 us), and the exit took 1,748 ns at the
       host.
   * - ``test_u2_doorbell``
     - pass. The device starts the exit. EXIT_LAT_U2 reads 1,008 (100.8 us), and the exit took 100,839 ns
       at the host.
   * - ``test_lgo_header_in_flight``
     - pass
   * - ``test_u3_exit``
     - fail, with only the 8 PHY violations of a Rate change in P3 (both lanes, at each isolation and each
       release of it). 137 STATUS reads were answered by ``csr`` and then 4 by the always-on responder
       during the first entry. The host's wake gives EXIT_LAT_U3 100 (100 us), and 197,396 ns from its
       LFPS to U0. ``remote_wake`` gives a device LFPS of 100,003 ns, EXIT_LAT_U3 100, and 100,830 ns at the
       host. The IN transfer posted before U3 completes.
   * - ``test_u3_entry_time``
     - fail, with only the 2 PHY violations of a Rate change in P3 at isolation. 137 STATUS reads were
       answered by ``csr`` and then 4 by the always-on responder. ``pwr_retain`` rose 551 core cycles after
       the host entered U3 (target 2,000), no AXI read was left outstanding, and no gated clock had an edge
       in the 20 us count.
   * - ``test_apb_in_u3``
     - pass. 11 STATUS reads were answered by ``csr`` and then 4 by the always-on responder during entry.
       No Rate violation was reported. The test leaves no AXI read to drain, so isolation follows the P3
       request closely, but why the clamp went unreported here was not traced.

The x2 lists also name ``test_reset_core_u2``, ``test_reset_pipe_u2``, ``test_reset_core_u3`` and
``test_reset_utmi_aon_u3``. They were not run on the x2 build, because the Rate
change in P3 that fails them on the x1 build is fixed only on a later commit of ``ltssm`` and ``pmu``. The
check that AXI reads are still outstanding at the host's U3 entry (commit 2cd8ef3) came after that model and
has only been compiled, in Icarus, with ``test_power_on`` passing there on the netlist of the x1 build.

Two tests were then run on the x1 build with seed 1, on a model of commit b8e9a6f (RTL of the merged tree).

.. list-table::
   :header-rows: 1

   * - Test
     - Result on b8e9a6f, x1 build
   * - ``test_reset_pipe_u2``
     - fail. The device goes from P2 to P3 during the ``pipe_rst``, so ``pipe_clk`` stops at 482.096 us
       with the reset held, and the run ends 10 us later on that check instead of at the watchdog. The PHY
       model also reports a Rate change in P3 at 482.127 us.
   * - ``test_u3_exit``
     - fail, with only the 4 PHY violations of a Rate change in P3. The host's wake gives EXIT_LAT_U3 100
       and 197,403 ns at the host. ``remote_wake`` gives EXIT_LAT_U3 100 and 100,849 ns at the host, where
       the figure was negative before commit 0f50b49. 134 STATUS reads were answered by ``csr`` and then 4
       by the always-on responder during the first entry.

The link error tests were run in Verilator on the x1 build with seed 1, on a machine shared with other
builds, so their wall-clock times (5 to 14 minutes) say little about CI. Every run trains first, which takes
about 475 µs of simulated time.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``test_link_three_errors``
     - pass (two LBAD, then Recovery started by the device)
   * - ``test_link_pending_timer``
     - pass, Recovery 9,952 ns after the DPH as the host sees both
   * - ``test_link_symbol_errors``
     - pass, with 2 bit errors toward the device and 16 toward the host in this run, and one Recovery
   * - ``test_link_lc_faults``
     - fail. Each of the four faults sends the link to Recovery once, and no data is lost, but in every
       phase the device's TS1 cuts the DPP in progress after byte 1,012 of 1,024.
   * - ``test_lost_lgood_credit_returned``
     - fail. No fifth DPH leaves while four are unacknowledged (the first model rule holds), but the TS1
       cuts the fourth DPP after byte 1,012, and the host's protocol retry of that DP puts 9 DPHs on the wire.
   * - ``test_link_forced_recovery``
     - fail. After a Recovery started by the host, STATUS reads Recovery.Idle (14) and the device never
       advertises.
   * - ``test_link_pending_timer_dpp``
     - fail. The ACK TP timing works (the DPH came 244 ns after the ACK TP, and the expiry fell 192 ns after
       the next DPH), but the device's TS1 cuts that DPP and the device then stays in Recovery.Idle.
   * - ``test_link_error_target_short``
     - fail. The first forced Recovery cuts a DPP, and the device then stays in Recovery.Idle, so no
       figure is printed.
   * - ``test_recovery_request_with_credit_arrival``, ``test_lbad_at_recovery_entry``,
       ``test_lbad_then_recovery``
     - fail in their first run, for the two reasons above, so the later runs and the checks after
       Recovery are not reached.

The same tests were run once more on a scratch merge of the branch ``link`` at 346d956, which
carries the fix for the cut DPP and the ``ltssm`` branch, with the same seed. That merge is not part of this
branch.

.. list-table::
   :header-rows: 1

   * - Test
     - Result on the merge
   * - ``test_link_forced_recovery``, ``test_lost_lgood_credit_returned``, ``test_lbad_then_recovery``,
       ``test_link_lc_faults``
     - pass
   * - ``test_recovery_request_with_credit_arrival``
     - pass, with the TS1 starting 4.1 to 12.3 core cycles after the LCRD2_x left the host in the nine runs
   * - ``test_link_error_target_short``
     - pass, five Recoveries and one corrupt header each way, 76.0% of data-valid capacity for 64 KiB IN
       (a short run, with no target)
   * - ``test_lbad_at_recovery_entry``
     - fail. Every run completes, but each puts 5 device headers on the wire where the test expects 3. Not
       yet analysed, so the fault may lie in the test.
   * - ``test_link_pending_timer_dpp``
     - fail. The DPP now ends before the TS1, but the device stays in Recovery.Idle afterwards.

The link and x2 tests below were run once each in Verilator with seed 1 on the RTL of the merged tree
(25a5a92), with the testbench at f56ff3e (x2 model) and at 1f5583e (link and lane models), on a machine
whose load average was 13 to 27 on its 8 cores. That testbench still had the host model's OUT fault, which
stopped a bulk OUT after about 96 packets, so no OUT run longer than that is reported from it. The x2 model
that holds the link tests took 18 minutes of wall-clock time to build at f56ff3e and 43 minutes at 6c8688f,
which adds the host model's stream transfers. How much of the difference comes from that change and how much
from the load was not measured.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
   * - ``test_x2_train_flip``, ``test_x2_host_x1``, ``test_x2_lane_fail_polling``
     - x2
     - pass
   * - ``test_x1_host_x2``
     - x1
     - pass
   * - ``test_x2_lane_loss_u0``
     - x2
     - fail. The precondition is not met (21 host headers sent and 21 delivered when lane 1 is cut, so no
       acknowledged header waits in ``lrx``), and the ``ltx`` checker ``a_credit_type2_bound`` fires
       0.94 µs after the cut, before Polling could end.
   * - ``test_x2_error_target_short``
     - x2
     - pass, five Recoveries and one corrupt header each way, 67.8% of the capacity of two lanes for
       64 KiB IN (a short run, with no target)
   * - ``test_x2_error_target_in_1m``
     - x2
     - fail. The device cuts one IN DPP at byte 516 of 1,024 with a SYNC ordered set at about the third
       forced Recovery. Every byte arrived once and in order, and the payload reached 87.8% of the capacity
       of two lanes with the errors, above the 80% target.
   * - ``test_link_forced_recovery``, ``test_link_three_errors``, ``test_link_lc_faults``
     - x2
     - pass
   * - ``test_lbad_at_recovery_entry``
     - x1
     - pass, all five runs, with the count of device headers in U0 (the replays that cross the host's TS1
       arrive in Recovery and are dropped)
   * - ``test_link_symbol_errors``
     - x1
     - pass, 2 bit errors toward the device and 16 toward the host, one Recovery
   * - ``test_link_credit_timer``
     - x1
     - pass, Recovery 5,000,979 ns after the DPH (25.6 minutes of wall-clock time)
   * - ``test_link_error_target_in_1m``
     - x1
     - fail. 90.4% of the capacity of one lane with five Recoveries, every byte once and in order, but the
       random draw corrupted no device header, so the check that each direction had one failed. Every
       error-target run now forces one corruption each way as well. At 91433a8 (link model) it passes:
       3 host and 1 device headers corrupted, 5 Recoveries, 90.4% of the capacity of one lane (target 80%),
       and ``test_link_error_target_short`` still passes at 76.0%.
   * - ``test_link_dpp_babble``
     - x1
     - fail. The ``pbuf`` checker reports a commit or drop of a DPP that is not waiting right after the
       first DP longer than 1,024 bytes, the weakness of design review DR-23 that the ``link`` branch is
       fixing.
   * - ``test_x2_bulk_out_1m``
     - x2
     - fail, from the host model's OUT fault (the host's bulk OUT timed out at 724 µs). Run again below.

The OUT runs of the x2 build were made again on the same RTL with the testbench at 6c8688f, which carries
the fix of the host model's OUT fault. The error-target run there does not yet force one corruption each
way.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``test_x2_bulk_out_1m``
     - pass, 1 MiB in 465,934 ns, 92.8% of the data-valid capacity of two lanes (target 90%)
   * - ``test_x2_error_target_out_1m``
     - fail. 90.3% of the capacity of two lanes with the errors (target 80%), every byte once and in
       order, but the random draw corrupted no device header, the fault that the forced corruption now
       removes. The host counted 10 Recoveries, 5 of them reported as started by the device at the times
       of its own 5 forced ones. This was not analysed further.
   * - ``test_x2_bulk_concurrent``
     - fail. 64 µs into the transfers the host flags an unexpected TP on the EP1 OUT pipe, and the host's
       bulk OUT then times out at 738 µs, so no figure was printed. The run was stopped by hand after that.
       Not analysed. The merged RTL lacks a later ``prot`` fix on the NRDY and ERDY path of OUT, and the
       host model's handling of both directions on one endpoint number is not ruled out.

``test_link_error_target_out_1m``, ``test_x2_bulk_in_1m`` and ``test_random_3`` were not run on the merged
RTL, and no Gen 1, Loopback or Compliance test exists yet.

The runs below were made once each in Verilator with seed 1 on the RTL of main (289ee99), with the host
model that trains at Gen 1 (f0cc394), on a machine whose load average was 12 to 21 on its 8 cores.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
   * - ``test_link_pending_timer_dpp``
     - x1
     - pass. The test now claims the EP1 IN pipe for the DPs it requests with raw ACK TPs.
   * - ``test_link_dpp_babble``
     - x1
     - pass. The host now logs the babbled DPH with the length that went on the wire.
   * - ``test_hot_reset_in``, ``test_hot_reset_out``
     - x1
     - pass. The device went to SDS and idle straight after the host's first TS2 with the Reset bit clear.
       The model had the first form of the host's Hot Reset end (f0cc394), which stops at that point
       without counting 16 TS2 sent.
   * - ``test_train``, ``test_bulk_in_short``, ``test_bulk_out_short``
     - x1
     - pass
   * - ``test_gen1_train``
     - x1
     - fail. Training reaches U0 at Gen 1 (host at Gen 1 from 236.4 µs, U0 at 254.6 µs), the device's
       advertisement (LGOOD_7, LCRD_A to LCRD_D) decodes on the host, and the PHY dropped 92 SKP words
       with the host 3,000 ppm fast. The device then answers nothing the host sends in U0 and enters
       Recovery 10 µs after every U0 entry.
   * - ``test_gen1_bulk_short``, ``test_gen1_credit_wrap``, ``test_gen1_cut_through_underrun``
     - x1
     - fail, as ``test_gen1_train``. The last two were stopped by hand once that was clear.

On a scratch merge of this testbench (eecae50) with the branch ``lane`` at 0a5d8d8, which is not
part of this branch, ``test_link_train_os_errors`` passes (four ordered sets damaged, training and 16 KiB
each way complete), and ``test_gen1_train`` and ``test_gen1_bulk_short`` fail exactly as above. ``test_link_loopback`` fails:
the device enters Loopback and loops clean data back (16,112 bits on the scrambler sequence), but the three
injected symbol errors do not come back, LOOPBACK_ERRORS is not mapped in that merge, and the device sends
no LFPS on the host's exit. ``test_link_compliance`` fails: CP0 follows the scrambler sequence for 16,176
bits but carries 8 K symbols, and a Ping.LFPS does not give CP1 within 1,000 core cycles. The Warm Reset and
the training after it reach U0. The x2 tests were not run in this round, because no x2 model could be built
in the time left.

Link power policy and stream runs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The runs below were made once each in Verilator with seed 1 on the merged RTL of df2a58a (which carries the
LPMA drain of ``lfc``), on the x1 build at Gen 2x1 and the x2 build at Gen 2x2, on a machine with a load
average near 23. Each took 31 s to 116 s of wall-clock time. Before that drain the device's own LGO_U1 and
LGO_U2 were followed by no LPMA, and the host entered on its PM_ENTRY_TIMER.

.. list-table::
   :header-rows: 1

   * - Test
     - Result, x1 and x2 builds
   * - ``test_u1_device_timeout``
     - pass on both. LGO_U1 10,230 ns after the NRDY with U1_TIMEOUT 10, and 11,142 ns (x1) and 10,691 ns
       (x2) after the last device header for the second request.
   * - ``test_u2_device_timeout``
     - pass on both. LGO_U2 25,226 ns after the NRDY with U2_TIMEOUT 25, and 26,125 ns (x1) and 25,699 ns
       (x2) for the second request.
   * - ``test_u2_inactivity_lmp``
     - pass on both. P1 to P2 after 12,072 ns for a timeout of 12,000 ns, EXIT_LAT_U2 1,008 (100.8 us), and
       101.2 us at the host.
   * - ``test_set_link_function``, ``test_function_wake_u3``
     - pass on both. The Function Wake write was accepted after 331 refused tries, before U0, and the
       notification reached the host 274 ns (x1) and 253 ns (x2) after U0.
   * - ``test_stream_out_switch``, ``test_stream_in_switch``, ``test_stream_core_reset``
     - pass on both. The IN run made 5 moves, and the host dropped 15 DPs of the stream it had left.
   * - ``test_x2_storage_streams_short``
     - pass. 64 KiB each way, 31.4% of one direction's capacity over the run, IN 52.2% and OUT 46.3% over
       their own data phases.
   * - ``test_x2_storage_streams_1m``
     - pass. 512 KiB each way in 495.9 us, 43.6% of one direction's capacity over the run, IN 66.3% and OUT
       56.4% over their own data phases.

Link flow-control runs
^^^^^^^^^^^^^^^^^^^^^^

The runs below were made once each with seed 1 on the coverage models (``COVERAGE=1``) of 2345969, the x1
link model at Gen 2x1 and the x2 build at Gen 2x2, on a machine with a load average near 27. The processor
time is the one in each run's status line. The merged coverage data of the seven CI runs hits all twelve cover
points the tests are written for: ``received_lxu``, ``u1_refused_by_host``, ``u2_refused_by_host``,
``recovery_cause_pm_lc_timer``, ``recovery_cause_credit_timer`` and the four ``local_type*_zero_limit*``
points of ``lud_lfc_cover``, and ``recovery_cause_sequence``, ``recovery_cause_header_check`` and
``recovery_cause_dpp_error`` of ``lud_lrx_cover``.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Processor time, x1 and x2
   * - ``test_link_lgo_refused``
     - pass on both. The second LGO_U1 5,174 ns after the first with U1_TIMEOUT 5, and Recovery 3,024 ns
       after the unanswered LGO_U2.
     - 18 s, 24 s
   * - ``test_link_rx_recovery_causes``
     - pass on both, one Recovery per fault.
     - 17 s, 23 s
   * - ``test_link_rx_credits_zero``
     - pass on both. The host's remote count reached 0 in all four windows.
     - 21 s, 25 s
   * - ``test_link_credit_timer``
     - pass on both, one Recovery each, 4,999,936 ns (x1) and 4,999,962 ns (x2) after the DPH as the host
       sees both. The x2 run is in the full list only. Before the host model held back credits that fall due
       in Recovery.Idle, the host sent LCRD2_A ahead of its advertisement, and the device correctly answered
       it with a second Recovery 1.1 µs after the first.
     - 181 s, 242 s

USB 2.0 runs
^^^^^^^^^^^^

The USB 2.0 tests were run once each in Verilator with seed 1, ``+verilator+rand+reset+2`` and the
bound checkers, as ``make dv-test`` runs them, on the merge of this testbench with the hs branch at f8f9391
(26ffa0b). On the RTL before the hs landing, this testbench also passes the 19 existing tests of the base and
data CI list.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
   * - ``test_hs_enumerate``
     - x1, x2
     - pass. The device chirp K starts 2.7 µs after the reset's SE0 and lasts 68.8 µs (TUCH shortened by
       2 to the power 4), five K-J pairs, a reset of 691.5 µs.
   * - ``test_hs_bulk_short``
     - x1
     - pass. OUT 49.2 MB/s (92.5% of 53.248 MB/s) with 1 NYET, 20 PING and 19 NAK while the descriptors
       were missing, and both damaged packets sent again. IN 51.1 MB/s (96.0%). The slowest device response
       was 150 ns after the end of the host's packet.
   * - ``test_hs_bulk_1m``
     - x1
     - pass (at bc5234f). OUT 51.3 MB/s (96.4%) and IN 51.2 MB/s (96.1%) for 1 MiB each, 821 s of
       processor time.
   * - ``test_hs_bus_reset``, ``test_hs_reset_utmi``
     - x1
     - pass. 8,192 bytes of the OUT aborted by ``utmi_rst`` reached memory, as a clean prefix.
   * - ``test_hs_fs_attach``
     - x1
     - pass, with a reset of 5 ms and the device chirp of 550 µs ignored by the host.
   * - ``test_hs_fallback``
     - x1
     - pass. The device leaves USB 2.0 during the host's bus reset (LINK_STATE 3, HS_STATUS 0) and the
       SuperSpeed host trains it to U0 at Gen 2 on one lane.

On the hs landing alone (42bc7b4) the device gave no handshake to SETUP or OUT data at full speed, the bus
reset after ``utmi_rst`` raised no reset event, the device attached on USB 2.0 while LINK_STATE read 2, and
every test stopped at 225 ns on ``a_wr_gray_step`` of ``u_hs.u_req_fifo`` under ``+verilator+rand+reset+2``.
The merged tree fixes all four. The runs took 18 s (``test_hs_enumerate``, 22 s on x2), 65 s
(``test_hs_bulk_short``), 51 s (``test_hs_bus_reset``), 49 s (``test_hs_reset_utmi``), 119 s
(``test_hs_fallback``) and 195 s (``test_hs_fs_attach``, full list only) of processor time.

Isochronous runs
^^^^^^^^^^^^^^^^

The isochronous tests were run once each in Verilator with seed 1, ``+verilator+rand+reset+2`` and the bound
checkers, on merges of this testbench with the isochronous design. The last merge (15d3a8e, iso at 60c10bb)
ran the CI lists of both builds and ``test_iso_out_lpf_lost`` on x2. The other rows name the earlier iso
commit they ran on. The
machine ran about 20 other simulations at the same time, so wall times were three to five times the
processor times given here.
USB 2.0 power, isochronous and test-mode runs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These tests were run once each in Verilator with seed 1 and ``+verilator+rand+reset+2``, on a machine shared
with other runs, so the processor times are rough. The engine's power RTL and its isochronous and test-mode
RTL were first run apart, each with this testbench (42f48d7 and b6adb05), and the results below come from
those runs. On the merged tree (b9d544c) ``test_hs_suspend_resume``, ``test_hs_lpm``, ``test_hs_test_mode``,
``test_hs_late_phy``, ``test_hs_stale_ep0_in``, ``test_hs_ping_status_stage`` and ``test_hs_enumerate`` were
run again on the x1 build through ``make``, and passed. ``test_hs_bulk_1m`` on the x2 build ran at 0eca3d7.
The full-speed SYNC and EOP of the PHY model were corrected after these runs (fc9d31d), which changes only
full-speed runs.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
   * - ``test_iso_itp``
     - x1 (efb802b), x2 (0eedd00)
     - pass, 59 s and 118 s of processor time
   * - ``test_iso_in_short``
     - x1 (60c10bb), x2 (60c10bb)
     - pass. 8 intervals, 389,537 bytes. 96 s and 173 s of processor time.
   * - ``test_iso_out_short``
     - x1 (60c10bb), x2 (0eedd00)
     - pass. 8 intervals, 389,537 bytes. 87 s and 132 s of processor time.
   * - ``test_iso_missed``
     - x1 (60c10bb), x2 (60c10bb)
     - pass, 73 s and 120 s of processor time. Before 4153574 the device raised no event for the missed IN interval
       or the skipped OUT interval, because EP_STATUS had dropped RUNNING with the ring empty. The event
       now needs a started endpoint, and the test checks EP_STATUS for neither STOPPED nor HALTED.
   * - ``test_iso_ping``
     - x1 (efb802b)
     - pass. PING_RESPONSE 246 to 266 ns after the PING, LXU for the LGO_U1 after the PING and LAU before
       and after. 185 s of processor time.
   * - ``test_iso_bulk_mix``
     - x1 (efb802b), x2 (0eedd00)
     - pass. Ten IN intervals (485,565 bytes) each within its bus interval. The 512 KiB OUT beside them ran
       at 72.8% (x1) and 47.0% (x2) of capacity over the whole run, which includes two lead-in bus
       intervals. 56 s and 93 s of processor time.
   * - ``test_iso_out_lpf_lost``
     - x1 (efb802b), x2 (60c10bb)
     - fail (known). The 4th interval's first 2 KiB complete the 3rd descriptor, as the dma chapter states
       since 0eedd00.

``test_iso_in`` and ``test_iso_out`` were shortened later to 16 and 8 service intervals, and their runs are
given under Notification and isochronous limit runs below. ``test_iso_ping`` was not run on the x2 build. The isochronous tests were not run in Icarus, which only compiles them
(``dv-build-icarus`` passes at 15d3a8e).
   * - ``test_hs_suspend_resume``
     - x1, x2
     - pass. ``utmi_suspend_m`` falls 390.7 µs after the last SOF (revert after 190.6 µs, then 200 µs to the
       line check), no gated clock has an edge over 100 µs, and the resume and traffic after it are clean.
       68 s of processor time.
   * - ``test_hs_remote_wake``
     - x1, x2
     - pass. The device's K starts 78.8 µs after ``remote_wake`` and 729.5 µs after the last SOF, lasts
       156.3 µs, and nothing follows ``remote_wake`` with remote wake disabled. 149 s.
   * - ``test_hs_lpm``
     - x1, x2
     - pass. STALL, NYET and ACK as expected, the domain is down in L1, and the L1 remote-wake K lasts
       50.0 µs. 57 s. A first version whose host drove only 60 µs of K found the device still asleep at the
       end of the resume, because the always-on detector needs 30 µs to 92 µs to see the K, so the host now
       drives the BESL time.
   * - ``test_hs_short_utmi_rst``
     - x1
     - pass, with a detach of 1,000.1 µs that an SOF falls into. 105 s. Before the fix the drop lasted
       2.75 µs with no SOF inside it and the test failed.
   * - ``test_hs_reset_clears_address``
     - x1
     - pass, 39 s. Before the fix DEV_ADDR read 5 after the reset and the SETUP to address 0 went unanswered.
   * - ``test_hs_k_glitch``
     - x1
     - pass, 93 s.
   * - ``test_hs_attach_after_failed_training``
     - x1
     - pass. After 3 failed trainings the device attaches at full speed with LINK_STATE 0 (SS.Disabled).
       After the host's bus reset it reaches high speed. Whether it later leaves USB 2.0 when the link finds
       the receivers again is not checked.
   * - ``test_hs_iso_in``
     - x1, x2
     - pass, 123 s, on the isochronous RTL alone. On the merged tree it fails: with 2 and 3 transactions per
       microframe only one packet, as DATA0, is sent in each microframe. Before the scoreboard took the start of an isochronous packet as its acknowledgement,
       every descriptor was reported complete about 328 core cycles before the end of its last packet.
   * - ``test_hs_iso_out``
     - x1, x2
     - pass, 117 s.
   * - ``test_hs_test_mode``
     - x1, x2
     - pass. The first test packet follows the write of HS_TEST_MODE at once (0.1 µs after the end of the
       control transfer's handshakes in the test's timing), and 2,350 packets are sent in 3 ms. 106 s.
   * - ``test_hs_late_phy``
     - x1
     - pass. The worst response is 316.7 ns on the wire against 400 ns, with no IN packet sent twice. 47 s.
   * - ``test_hs_stale_ep0_in``, ``test_hs_ping_status_stage``
     - x1
     - pass, 26 s and 19 s. Before the fixes the new control read got the stale 64-byte packet, and the
       PING before the release was answered ACK.
   * - ``test_hs_bulk_1m``
     - x2
     - pass. OUT 51.3 MB/s (96.4%) and IN 51.2 MB/s (96.1%) of 53.248 MB/s, 1,411 s of processor time.
   * - ``test_hs_iso_fs``
     - x1
     - fail. The descriptor of each 1,023-byte IN packet completes 28 core cycles before the packet starts on
       the wire, which the DMA scoreboard reports. The OUT half and the payload pass.
   * - ``test_hs_late_handshake_fs``
     - x1
     - fail, 189 IN packets sent again. The first run had the PHY model's full-speed SYNC showing as J on
       ``utmi_line_state``. After that was corrected the run on the merged tree failed the same way, while
       ``test_hs_fs_attach``, whose host acknowledges after 2 bit times, passed on it.
   * - ``test_hs_speed_switch_out``
     - x1
     - not finished: the run did not end within 25 minutes, and its buffered output was lost.

USB 2.0 reset and turnaround runs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These tests were run in Verilator on the x1 build with ``+verilator+rand+reset+2``, first on main's RTL (b91ed85)
and then with the ``hs`` changes that count the turnaround on squelch (d1c3932) merged.

.. list-table::
   :header-rows: 1

   * - Test
     - RTL
     - Result
   * - ``test_hs_utmi_rst_out_packet``
     - main, seeds 1 to 4
     - pass. The reset came 50 to 369 cycles into the packet at byte 8,192, and exactly the 8,192 bytes
       acknowledged before it reached memory.
   * - ``test_hs_utmi_rst_out_packet``
     - with ``hs``, seeds 1 and 2
     - pass, with GET_DESCRIPTOR after the host's reset and no transaction left unanswered
   * - ``test_hs_turnaround_fast_phy``
     - main, seed 1
     - fail. OUT data after the token taken up to 840 bit times (missed from 848), the ACK after IN data up to
       824 (missed from 832).
   * - ``test_hs_turnaround_slow_phy``
     - main, seed 1
     - fail. OUT data taken up to 848 bit times (missed from 856), the ACK up to 744 (missed from 752).
   * - ``test_hs_turnaround_fast_phy``
     - with ``hs``, seeds 1 and 2
     - pass. OUT data taken up to 800 bit times (missed from 808), the ACK up to 784 (missed from 792).
   * - ``test_hs_turnaround_slow_phy``
     - with ``hs``, seeds 1 and 2
     - pass. OUT data taken up to 800 bit times (missed from 808), the ACK up to 744 (missed from 752).
   * - ``test_hs_turnaround_squelch_skew``
     - with ``hs``, seed 1
     - pass. OUT data taken up to 816 bit times (missed from 824), the ACK up to 784 (missed from 792).
   * - ``test_hs_late_phy``
     - with ``hs``, seed 1, squelch of 3 cycles
     - pass, worst response 300 ns on the wire

The turnaround runs on main took 49 s and 57 s of processor time.

Seed runs
^^^^^^^^^

The full list without its long runs (the 1 MiB transfers, ``test_iso_in``, ``test_iso_out``,
``test_prot_busy_out``, ``test_link_compliance``, ``test_link_pending_timer_dpp``, ``test_hs_speed_switch_out``,
``test_hs_iso_fs``, ``test_hs_late_handshake_fs``, ``test_u2_device_timeout`` and ``test_u2_inactivity_lmp``)
was run on seed 3 in all four Verilator models with ``make dv-test-full SEEDS=3``, on main's RTL and testbench
(b91ed85) with each run capped at 1,200 s. Of its 165 runs, 158 passed. The failures:

.. list-table::
   :header-rows: 1

   * - Test
     - Model
     - Cause
   * - ``test_reset_core``, ``test_reset_pipe``
     - x1
     - The SuperSpeed host model keeps the DPs of the OUT transfer cut by the reset in its protocol queue and
       sends them after the retraining. Their data sequence numbers 0 to 4 are the ones that the device expects
       after the reset, so the new transfer's first descriptor holds the old bytes from offset 32,768.
   * - ``test_hs_attach_after_failed_training``
     - x1
     - A device fault. Every symbol to the device is damaged, but Polling.Active and Polling.Configuration
       counted any 8 training sets, one damaged TS2 carried the Loopback bit, and the device went from
       Polling.Idle to Loopback and looped the host's data back as headers with bad CRCs. Polling and
       Recovery now count only consecutive and identical sets (ltssm chapter).
   * - ``test_hs_iso_out``
     - x1, x2
     - The test posted each run's microframes as one chained transfer, so the first packet, which is the
       interval's last, ended the transfer and skipped its other descriptors, as the dma chapter's isochronous
       rings table gives. It now posts one transfer per interval, and with that it passes on seed 1 (x1, with
       the ``hs`` changes of d1c3932 merged), as does ``test_hs_iso_in``. The x2 run was stopped by hand.
   * - ``test_iso_out_lpf_lost``
     - x1, x2
     - Listed in ``dv/tests/known_failing.txt``.

Seeds 1 and 2 of the same list were not completed in the time. Seed 4 of the full list without the long runs
(the list above without ``test_hs_speed_switch_out``, ``test_hs_iso_fs`` and ``test_hs_late_handshake_fs``,
and with ``test_random_mix_long`` left out) was started with ``make dv-test-full SEEDS=4`` at ``nice -n 19``
and ``JOBS=2`` on the RTL and testbench of 21e72b8, 218 runs in five models including Icarus, on a machine
loaded to about three times its cores. Only the first 45 runs of the base Verilator model ended in the time:

.. list-table::
   :header-rows: 1

   * - Result
     - Tests (seed 4, x1)
   * - pass (42)
     - ``test_power_on``, ``test_train``, ``test_enumerate``, ``test_bulk_out_short``, ``test_bulk_in_short``,
       ``test_reset_pipe``, ``test_reset_core``, ``test_reset_utmi``, ``test_reset_aon``, ``test_credit_one``,
       ``test_cut_through_underrun``, ``test_axi_gaps``, ``test_axi_error_in``, ``test_random_1`` to
       ``test_random_3``, ``test_hot_reset_in``, ``test_hot_reset_out``, ``test_warm_reset_in``,
       ``test_disconnect_in``, ``test_axi_error_desc``, ``test_reset_core_in``, ``test_axi_error_out``,
       ``test_axi_error_event``, ``test_control_data``, ``test_in_end_of_burst``, ``test_all_endpoints``,
       ``test_bulk_concurrent_short``, ``test_out_quota_limit``, the six stream tests of the base model,
       ``test_device_notifications``, ``test_axi_error_in_beats``, ``test_hs_enumerate``,
       ``test_hs_bulk_short``, ``test_hs_bus_reset``, ``test_hs_reset_utmi`` and ``test_iso_itp``
   * - killed by the 1,800 s run time-out, not settled
     - ``test_hs_fs_attach`` (289 s of processor time), ``test_hs_fallback`` (217 s) and
       ``test_iso_in_short`` (110 s)

The long runs and the rest of seed 4 were not run. ``test_hs_attach_after_failed_training`` was run on seeds 1
to 4 on the RTL with the training-set fix, as listed with the fixes of this round below.

Transmit account runs
^^^^^^^^^^^^^^^^^^^^^

The IN runs below were made in Verilator with seed 1, before and after the transmit FIFO of ``lane`` went
from four entries to eight. Each figure is the share of every symbol slot of the lanes in use over the
host's transfer, so payload and every class together make 100%. The IN figure against data-valid capacity
is payload divided by the share not taken by TxDataValid low.

.. list-table::
   :header-rows: 1

   * - Class
     - ``test_x2_bulk_in_1m``, 4 entries
     - ``test_x2_bulk_in_1m``, 8 entries
     - ``test_x2_bulk_concurrent``, 4 entries
     - ``test_x2_bulk_concurrent``, 8 entries
   * - payload
     - 86.34%
     - 89.54%
     - 82.08%
     - 86.60%
   * - packet framing and headers
     - 3.04%
     - 3.15%
     - 4.40%
     - 4.74%
   * - link commands
     - 1.35%
     - 1.40%
     - 2.57%
     - 2.71%
   * - SKP ordered sets
     - 2.36%
     - 2.36%
     - 2.36%
     - 2.37%
   * - TxDataValid low
     - 3.03%
     - 3.03%
     - 3.03%
     - 3.03%
   * - idle, lane's second queued entry
     - 0.46%
     - 0.00%
     - 1.52%
     - 0.00%
   * - idle, ltx waits for the DP from pbuf
     - 2.93%
     - 0.01%
     - 3.51%
     - 0.02%
   * - idle, no DP queued (descriptor and data)
     - 0.00%
     - 0.00%
     - 0.01%
     - 0.00%
   * - idle, link layer pipeline
     - 0.00%
     - 0.00%
     - 0.01%
     - 0.01%
   * - idle, no request from the host
     - 0.48%
     - 0.50%
     - 0.50%
     - 0.53%
   * - IN payload, share of data-valid capacity
     - 89.0%
     - 92.3%
     - 84.6%
     - 89.3%

Remote credit, other ordered sets and symbols not parsed were zero in all four runs. With four entries the
largest idle cause was the wait of ``ltx`` for the first words of each DP from ``pbuf``. ``ltx`` commits the
next DP only after the previous DPP has left it and then waits about 19 core cycles for two words from the
link read port, while ``lane`` held about 16 cycles of symbols, so most DPs were preceded by one or two idle
blocks. With eight entries ``lane`` holds about 32 PIPE cycles and the wait no longer reaches the wire. The
concurrent run's OUT figure was 89.9% before and 89.7% after.

With eight entries the other bulk figures were measured once more. ``test_bulk_in_1m`` on the x1 build went
from 91.5% to 92.6% (the wait for ``pbuf`` from 0.93% of the slots to none), ``test_x2_bulk_out_1m`` stayed
at 92.8%, ``test_x2_error_target_in_1m`` went from 87.5% to 90.7%, and ``test_x2_storage_1m`` passed with
56.1% of the capacity of each direction, after the AXI memory model's page directory was fixed. With eight
entries ``test_x2_error_target_short`` first failed, because the host model read the end of a DPP that the
device was finishing during the host's Recovery on lane 0 alone. It passes since the host model's fix.

Register runs
^^^^^^^^^^^^^

``test_regs`` was run in Verilator with seed 1 on the tree that holds every register block of the chapter
(80 fields in 34 registers, 251 register instances) and the EP_STATUS and DEV_ADDR rules. The machine had a
load average of about 24 on 8 cores, so the wall-clock times are long for the 2 ms of simulated time.

.. list-table::
   :header-rows: 1

   * - Build
     - Result
     - Time
   * - x1 (``verilator``)
     - pass. 3 of 32 EP_RING_LO writes and 3 of 32 second commands were refused while a command was
       pending, and the held event was released 636 cycles after IRQ_HELD read 1.
     - 50 s
   * - x2 (``verilator_x2``), two lanes trained
     - pass, with the same counts, and STATUS.TWO_LANES reads 1
     - 64 s

Earlier runs of the test found an enabled endpoint reading neither RUNNING, STOPPED nor HALTED after a Hot
Reset, an idle OUT endpoint keeping STOPPED after it was disabled, and DEV_ADDR kept through a Hot Reset. The
first two were design faults and the third a gap in the register chapter. HS_TEST_MODE also refused a write
of 0 below high speed, where the chapter was ambiguous. All four are fixed.
``lint-regs`` passes on the same tree.

Notification and isochronous limit runs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The tests of the notification rules N1 to N12, of the isochronous limits, of Gen 1 isochronous transfers and
the shortened long isochronous runs were run once each in Verilator with seed 1, ``+verilator+rand+reset+2``
and the bound checkers, by hand on the built models. Unless a row says otherwise they ran on the tree that
merges the notification RTL (d18a13a) and the isochronous RTL (9b46f32). The machine ran 20 to 35 other
jobs, so only processor times are given.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
   * - the 13 ``test_notify`` tests, ``test_function_wake_u3``
     - x1 (``verilator_phy``)
     - pass, 9 s to 21 s each
   * - ``test_notify_pending``, ``test_notify_pending_u3``, ``test_notify_pending_u3_wake``,
       ``test_notify_reset_drop``
     - x2
     - pass. The first version sent its PINGs back to back and got 4 PING_RESPONSEs for 7 on the x2 build, so
       the credits were not spent. The PINGs now wait for their answers, and the loss is tested by
       ``test_iso_ping_burst``.
   * - the other 9 ``test_notify`` tests
     - x2
     - pass, 16 s to 33 s each
   * - ``test_iso_mult_in``
     - x1 (``verilator``), x2
     - pass, 56 s on x1 and 100 s on x2. Before the isochronous RTL read MULT (6ba1a54) it failed as it should: 17 DPs in an
       interval that allows 16, no LPF on the 16th, and data for a request after the limit.
   * - ``test_iso_mult_out``
     - x1, x2
     - pass, 25 s on x1 and 45 s on x2. The transfer overrun by the 17th DP completes with ``CC_BABBLE``.
   * - ``test_iso_gen1_in``, ``test_iso_gen1_out``, ``test_iso_gen1_mult_in``, ``test_iso_gen1_mult_out``
     - x1 (``verilator_link``), x2
     - pass, 54 s, 43 s, 50 s and 25 s on x1, and 75 s, 56 s, 70 s and 31 s on x2. ``test_gen1_bulk_short`` passes with the host's
       Transfer Type bits at 0.
   * - ``test_iso_in``, ``test_iso_out``
     - x1, and x2 at 75f49b5
     - pass. 185 s and 159 s on x1, 289 s and 253 s on x2 (7 ms of bus time each, 16 and 8 service
       intervals). With 32 and 32 intervals they had needed about 20 minutes each.
   * - ``test_iso_in_short``, ``test_iso_out_short``, ``test_iso_missed``, ``test_iso_out_lpf_lost``
     - x1
     - pass, 95 s, 78 s, 37 s and 36 s (``test_iso_out_short`` with the notification RTL only, the last two
       at 75f49b5). ``test_iso_out_lpf_lost`` passes since the
       isochronous RTL ends a transfer whose LPF is lost (3e97e8b).
   * - ``test_iso_ping_burst``
     - x1, x2
     - pass on x1 (4 PINGs, 13 s). Fails on x2 (known): 5 PING_RESPONSEs for 7 PINGs.
   * - ``test_reset_core``, ``test_reset_pipe``
     - x1, notification RTL only
     - pass with seeds 1 and 3. Seed 3 failed before the reset tests dropped the DPs that the host had queued
       for the cut transfer, which then left after the retraining with their old sequence numbers.

The notification tests were not run on a design that breaks the rules, because they write registers that
only the new design has, so no run shows them failing on a rule.

Link-loss runs
^^^^^^^^^^^^^^

The link-loss tests were run once each with seed 1 on the coverage build (``COVERAGE=1``), by hand on the built
models with the arguments of the run rule, on the RTL of main at 21e72b8. The machine ran 25 to 60 other jobs
on its 8 cores, so the processor times below (user time of the run) are higher than on an idle machine. The
cover points named were read from each run's own coverage data file with ``dv/coverage/points.awk``.
``make coverage`` was not run as a whole.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
   * - ``test_warm_reset_low_power``
     - x1 (``verilator_phy``), x2
     - pass, 96 s on x1 and 125 s on x2, in CI on both. Each Warm Reset goes from U1, U2 or U3 to
       Recovery.Active, times out to SS.Inactive, is recognized there and reaches Rx.Detect (Recovery.Active
       to SS.Inactive and SS.Inactive to Rx.Detect hit three times each), as the ltssm chapter gives. The
       transitions from U1, U2 and U3 straight to Rx.Detect are not hit.
   * - ``test_cable_pull_u0``
     - x1 (``verilator_phy``), x2
     - pass, 35 s on x1 and 45 s on x2, in CI on both. The pull came with 8 (x1) and 6 (x2) payload reads and
       one write outstanding, after 16 OUT packets had been sent. 1,024 (x1) and 2,048 (x2) OUT bytes were
       in memory, each once. The link goes from U0 through Recovery and SS.Inactive to Rx.Detect, so U0 to
       Rx.Detect is not hit. The first version failed its link-change check because the link change to U0 is
       written after the reset event, which waits for the last data response. The check now waits 2,000
       cycles for it.
   * - ``test_failed_training_short``
     - x1 (``verilator_phy``), x2
     - pass, 75 s on x1 and 104 s on x2, in CI on x1. Rx.Detect to SS.Disabled is hit once on each build. At
       the largest timer shift the host finished its own training before the device gave up (Polling.Idle
       times out in under 4 µs), and a first version, which waited for the host's attempt to end before
       reading the registers, found the domain already powered down by the USB 2.0 suspend.
   * - ``test_link_compliance_short``
     - x1 (``verilator_link``), x2
     - pass, 46 s on x1 and 56 s on x2, in CI on x1. Polling.LFPS to Compliance, Compliance and Compliance to
       Rx.Detect are hit on each build.
   * - ``test_x2_lane_loss_short``
     - x2
     - pass, 40 s, in CI. Recovery.Configuration to Polling.LFPS is hit once.
   * - ``test_reset_pipe``
     - x1 (``verilator``)
     - pass, 31 s, now in CI. U0 to Rx.Detect is hit once.

The runs added to CI take 493 s of processor time on this machine: 96, 35, 75, 46 and 31 s on x1 and
125, 45 and 40 s on x2. The x2 runs of the failed trainings and of Compliance (160 s together) stay in the full
list.

LTSSM timeout and Recovery loopback runs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These runs were made on the coverage models (``COVERAGE=1``) of the tree that adds the tests, with seed 1,
on a machine loaded with about 30 jobs on 8 cores. Processor time is that of the run alone.

.. list-table::
   :header-rows: 1

   * - Test
     - Model
     - Result and processor time
   * - ``test_link_timeouts``
     - x1 (``verilator_phy``), x2
     - pass, 268 s on x1 and 357 s on x2 (10 ms of bus time each). Every timeout was measured within 175 ns
       of its value, and both exits reached SS.Inactive 2,000,003 ns after the device's LFPS began.
   * - ``test_link_timeouts_short``
     - x1, x2
     - fails on x1 (known), 48 s: the device reads Rx.Detect right after the Recovery.Configuration
       timeout. Passes on x2, 135 s.
   * - ``test_link_hot_reset_timeout``
     - x1, x2
     - pass, 35 s on x1 and 42 s on x2
   * - ``test_link_idle_then_hot_reset``
     - x1, x2
     - fails (known), 63 s on x1 and 70 s on x2. Hot Reset times out after 23,456 ns to SS.Inactive, and
       the device enters Rx.Detect 6 ns later with a Warm Reset event (see :doc:`known_issues`).
   * - ``test_link_recovery_loopback``
     - x1, x2
     - pass, 31 s on x1 and 44 s on x2, with about 460 looped data blocks in 6.25 µs on each

The runs proposed for CI (``test_link_timeouts``, ``test_link_hot_reset_timeout`` and
``test_link_recovery_loopback`` on x1, the last two on x2) add 420 s of processor time (268, 35 and 31 s on x1, 42 and 44 s on x2). Their
coverage data, merged with ``verilator_coverage`` and read with ``dv/coverage/points.awk``, hits each of
the 13 points of LTSSM timeouts, SS.Inactive and Recovery to Loopback. ``make coverage`` was not run on
this tree.

Link training, Warm Reset and USB 2.0 OUT fix runs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These runs were made once each with ``+verilator+rand+reset+2`` on models built from the RTL of each fix, by
hand with the arguments of the run rule, on a machine loaded to about three times its cores.

.. list-table::
   :header-rows: 1

   * - Test
     - Model and seed
     - Result
   * - ``tb_hs`` (``make test-hs-verilator``)
     - seeds 1 to 3
     - pass. Its new case (a good, a damaged and a good OUT with no receive reserve) failed on the registered
       OUT decision before its fix, with a NAK to the damaged packet and no handshake to the good one.
   * - ``tb_lane``, ``tb_link_pair`` (``make test-lane-verilator``, ``make test-link-pair-verilator``)
     - their seeds
     - pass with the training-set fix
   * - ``test_hs_attach_after_failed_training``
     - x1, seeds 1 to 4
     - not finished when this was written, after more than 11 minutes of processor time on seeds 2 and 3, against 5.5 minutes for the failing run of seed 3 before the fix
   * - ``test_link_idle_then_hot_reset``
     - x1 (``verilator_phy``) and x2, seed 1
     - pass with the Warm Reset fix (it had failed on both builds)
   * - ``test_link_timeouts_short``
     - x1 (``verilator_phy``), seed 1
     - pass with the Warm Reset fix (it had failed on the x1 build)
   * - ``test_warm_reset_low_power``, ``test_link_hot_reset_timeout``, ``test_stream_out_switch``
     - x1 (``verilator_phy``), seed 1
     - pass with the Warm Reset fix
   * - ``test_bulk_in_short``, ``test_bulk_out_short``, ``test_stream_basic``, ``test_hs_enumerate``
     - x1 (``verilator``), seed 1
     - pass on the RTL of the last fix
   * - ``test_x2_bulk_short``, ``test_x2_train``
     - x2, seed 1
     - pass on the RTL of the last fix
   * - ``test_train``
     - x1, seed 1
     - pass with the training-set fix
   * - ``test_stream_cache_evict``
     - x1 (``verilator_phy``) and x2, seed 1
     - pass once every context read into the stream-context cache starts with its work flag set and the
       host's pieces are whole packets. Before the fix it failed at step 5, where the new assertion
       ``a_selection_loaded_once`` of ``lud_epsch_stream_chk`` also fires.

Host training runs
^^^^^^^^^^^^^^^^^^

These runs were made once each with ``+verilator+rand+reset+2`` and ``COVERAGE=0``, one at a time, on the
tree where the host model runs one training or Recovery at a time and times its Polling and Recovery
substates in every test. Before that change, ``test_reset_core`` and ``test_stream_core_reset`` failed on
the x1 lane and power model with the timeouts on, because the test's training ran beside the model's own
Recovery and then beside its retrain after the ``core_clk`` reset. Every run below passes.

.. list-table::
   :header-rows: 1

   * - Model
     - Runs
   * - ``verilator_phy``
     - all 37 tests of the CI list on seed 1, ``test_reset_core`` on seeds 1 and 2, ``test_stream_core_reset``
       on seed 2, ``test_train`` and ``test_link_timeouts_short`` (42 runs)
   * - ``verilator_x2``
     - 22 of the 32 tests of the CI list on seed 1, ``test_reset_core`` and ``test_stream_core_reset`` on
       seeds 1 and 2, and ``test_train``, ``test_link_timeouts_short``, ``test_lbad_then_recovery``,
       ``test_failed_training_short`` and ``test_reset_pipe_u1`` on seed 1 (31 runs)
   * - ``verilator_link``
     - 26 of the 28 tests of the CI list on seed 1 (26 runs)
   * - ``verilator``
     - 21 of the 51 tests of the CI list on seed 1, among them ``test_train``, ``test_reset_core``,
       ``test_reset_pipe``, ``test_hot_reset_in`` and ``test_stream_hot_reset``, and ``test_reset_core`` on
       seed 2 (22 runs)

The other CI tests, Icarus and the full lists were not run on this tree. Only
``test_failed_training_short`` reaches a host substate timeout among these runs (Polling.Configuration).

Known failures
~~~~~~~~~~~~~~

``dv/tests/known_failing.txt`` lists each failing run as its model (``verilator``, ``verilator_link``,
``verilator_phy``, ``verilator_x2`` or ``icarus``), its test and a one-line reason, and the summary marks the
runs that match both the model and the test as known. The same test failing on another model fails the
target. A test stays in the suite while it fails.
