Known issues
============

This list holds every feature not built, every failing test, every check not run or not met and every weakness found by reasoning or review, each with its reason. A run named in ``dv/tests/known_failing.txt`` by its model and test still runs and prints, but does not fail ``make test``. The same test on another model fails it.

Features not built yet
----------------------

- Gen 1x2 (two lanes at Gen 1), which the requirements do not ask for. An x2 build that trains at Gen 1 uses
  one lane.

Sign-off checks not met
-----------------------

- Layout (``make pnr``): the constraints bound every clock crossing, and the layout check fails on a crossing
  that is cut, unbounded or over its bound. Under them, on the RTL of their unit in this tree, ``ltssm``,
  ``dma_iso_end``, ``dma_ring``, ``dma_report``, ``dma_error``, ``dma_done``, ``pbuf_poison``, ``pbuf_alloc``,
  ``pbuf_rport``, ``pbuf_wport``, ``arb_rr``, ``epsch_stream_position``, ``hs``, ``dma_sctx``, ``pbuf_outq``,
  ``lfc``, ``csr``, ``pmu`` and ``dma_axi_rd`` pass. ``prot`` missed setup at WC by 392.9 ps in its first run,
  on a path from the ``csr.ep_cfg`` input through the send scheduler of ``lud_prot_in`` to the
  ``pbuf.in_next`` output, and is not fixed yet. ``ltx``, ``lrx``, ``lane``, ``dma_axi_wr``, ``dma_in``,
  ``dma_out``, ``pbuf_inq``, ``epsch_stream_seq``, ``epsch_stream_table`` and ``pbuf_banks`` have no result on
  this tree's RTL (:doc:`implementation`, Layout results).
- The logic that ``dma``, ``pbuf`` and ``epsch`` hold outside their submodules is in no layout, because the
  hierarchical layout of these units with their submodules as the flow's ``BLOCKS`` is not set up.
- The synthesized netlist of the whole design has run one top-level test, ``test_power_on``, which passes in
  Icarus from X in 52 minutes (``make netlist-test NETLIST_TESTS=test_power_on``). That test ends at the first
  LFPS burst. No test that trains the link or moves data has run on the whole netlist, because one would
  take many hours in Icarus, and the Verilator model of the whole netlist (``make netlist-test-verilator``)
  does not build within 6 GB of memory.
- ``make unit-netlist-test`` runs top-level tests of the x1 build with one unit's netlist at a time in place
  of its RTL, in Verilator from random flop values, not from X in Icarus, where one run would take over 20
  minutes. On this tree only ``lrx`` was synthesized and run, and its netlist passes ``test_bulk_in_short``,
  ``test_bulk_out_short`` and ``test_lbad_then_recovery`` on seeds 1 and 2. The other units were run on the
  tree before this one, whose RTL changed in every unit but ``pbuf`` and ``pmu``, with the platform's flop
  models and on seed 1 only. There the netlists of ``ltssm``, ``lfc``, ``ltx``, ``pmu``, ``csr``, ``prot``,
  ``hs`` and ``lane`` passed every test they were given. Those runs were not repeated with the project's
  sequential cell models. ``epsch``, ``pbuf`` and ``dma`` have no netlist of their own, because the synthesis
  of ``epsch`` alone was stopped in technology mapping after about 40 minutes and the other two were not
  started (:doc:`verification`, Netlist simulation).
- No unit netlist is proved equal to its RTL. ``make unit-netlist-equiv NETLIST_UNIT=lrx`` ends undecided
  after about 8.5 minutes, when yosys-abc's ``dsec`` reaches its global conflict limit, and ``dprove`` on the
  same miter stopped in bounded model checking. The check is not a weak one, because that netlist with the D
  input of one ``dpp_data`` flop moved to the next ``window`` bit was found not equivalent, but it took 8 minutes.
- Cover points: ``make coverage`` over the CI runs of this tree hits 152 of the 154 cover points of the
  test plan. The other two are named in ``dv/coverage/known_unhit.txt`` with their reasons. The discard state of
  the USB 2.0 transaction machine is entered only by an IN data response that comes too late or finds the
  host already sending its next packet, and no test provokes that yet. U3 straight to Rx.Detect is reached
  only by a ``pipe_clk`` reset while the link is in U3 with the domain still powered, and
  ``test_reset_pipe_u3`` resets only once a remote wake has restarted ``pipe_clk``. A Warm Reset in U1, U2 or
  U3 is answered as an exit and recognized in SS.Inactive (ltssm chapter), so U1 and U2 straight to
  Rx.Detect are hit by the ``pipe_clk`` resets of ``test_reset_pipe_u1`` and ``test_reset_pipe_u2`` in CI.
- CI time: ``.ci/run`` on this tree took 26 minutes on eight cores shared with four layouts and used about
  10,600 s of processor time, from which a two-core run of at least 88 minutes is estimated, over the 75
  minutes asked for. A two-core run was not made.

Failing tests
-------------

No run of the full lists that was made on this tree is known to fail, so ``dv/tests/known_failing.txt`` is
empty. The full lists were not run whole on this tree (below).

Not run or not measured
-----------------------

- The top-level tests of the full list have not all been run on seeds 1 to 4 (``make dv-test-full
  SEEDS="1 2 3 4"`` runs them). Seed 3 of every test but the long ones (165 runs in four models) was run on an
  earlier tree, and 158 passed. The two host-model faults found there are fixed, and the failure of
  ``test_hs_attach_after_failed_training`` on seed 3 was a device fault: training sets damaged on the line were
  counted towards Polling.Active and Polling.Configuration, and one of them sent the link into Loopback. It is
  fixed (Polling and Recovery count only consecutive and identical sets). 44 runs of seed 2 passed. Seed 4 of
  the full list without the long runs (the 1 MiB transfers, ``test_iso_in``, ``test_iso_out``,
  ``test_prot_busy_out``, ``test_link_compliance``, ``test_link_pending_timer_dpp``, ``test_u2_device_timeout``,
  ``test_u2_inactivity_lmp`` and ``test_random_mix_long``), 218 runs in five models, was started at ``nice -n
  19`` with ``JOBS=2`` on the tree before this round's fixes (21e72b8), on a machine loaded to about three
  times its cores. When it was stopped, 45 runs of the base model had ended: 42 passed, and
  ``test_hs_fs_attach``, ``test_hs_fallback`` and ``test_iso_in_short`` were killed by the run time-out of
  1,800 s of wall-clock time after only 289, 217 and 110 s of processor time, so they are not settled. The
  other runs of seed 4 (the rest of the base model, the Icarus, link, lane and power, and x2 models) and the
  long runs on any seed but 1 were not run.
- ``make dv-test-full`` was not run as a whole on this tree. Its runs on this tree's RTL are the x2 1 MiB bulk
  and error-target runs of the README, ``test_random_mix`` on seeds 1 to 4 and ``test_random_mix_long`` on
  seed 1 on both builds, ``test_iso_ping_burst`` on x2, and the runs named in ``doc/verification.rst`` for each
  change. The other 1 MiB figures of the README come from an earlier tree.
- The x2 build, the power states, isochronous and USB 2.0 have been run only against the testbench's own host
  models. The lane skew of 6.4 ns that the tests use is the limit the lane chapter takes, not one checked in
  the USB 3.2 text. No isochronous test runs in Icarus.
- The USB 2.0 tests force ``CTRL.TIMER_SHIFT`` to 4 at high speed and 1 at full speed, because a larger shift
  brings the engine's revert and suspend timers under one frame. The USB 2.0 host model does not model NRZI,
  bit stuffing or disconnect detection, and injects faults on OUT data only. Test_J and Test_K are not
  tested. The turnaround figures are in whole ``utmi_clk`` cycles (8 bit times).
- The random mix (``test_random_mix``) mixes no streams, no interrupt OUT, no zero-length OUT packet from the
  host, no PHY symbol errors and no resets of one domain or USB resets. The x1 and x2 runs of one seed draw
  the same phases.
- The notification tests were not run against a design that breaks their rules, and the second half of rule
  N12 (a write accepted while ``prot`` still holds a USB reset) has no test. ``test_notify_pending`` holds the
  packet back by withholding credits, so its LXU has two causes.
- The ``tb_dma`` case of a lost isochronous end after an endpoint command runs in the Verilator ``+iso`` run
  with seed 2 only. A halt or a disable as the cancel, a lost end in the cycle of the cancel and commits
  after the cancel are not tested, and the bench's scheduler model does not check the ``hold`` and ``due``
  outputs of ``lud_dma_iso_end``. The earlier ``+iso`` cases still run beside random endpoint commands, which
  on another seed could void their lost ends.
- ``test_iso_owed_end_two`` checks the VALID flag but not the BUS_INTERVAL stamp of its transfer events, and
  its check that bus interval N+2 raised no ``EVT_ISO`` event assumes that the device's boundary lags the
  host's by well under one interval. ``test_iso_owed_end_two_aw_held`` does not force both ends to be owed
  at once, because the descriptors can be read while the writes are held.
- The host model's ``train`` called while a retrain is running or due returns that retrain's result instead
  of starting a new training, and a failed Recovery sets the link state to Recovery even when a Warm Reset
  was asked for during it. The Polling.LFPS timeout (360 ms) is not modelled, the training deadline stands in
  for it, and no test checks that the host's Recovery substate timeouts fire at their scaled values.

Timing and size
---------------

- ``make synth`` and ``make sta`` on both builds of this tree's RTL meet every clock at the slow corner
  before placement. ``core_clk`` meets with +152.2 ps (x2, from the state of the USB 2.0 transaction machine
  through the send scheduler of ``lud_prot_in`` and the IN queue of ``pbuf`` and back, into that queue's
  unsent count) and +184.0 ps (x1, from the APB
  address input into ``lud_csr_ep``). ``pipe_clk`` (+1,060.0 and +1,112.7 ps) and ``utmi_clk`` (+9,130.0
  and +9,257.1 ps) meet, and every crossing is bounded and met. These are figures before placement, and the
  paths between units are timed nowhere else. The
  stream-context cache of ``epsch`` maps to six ``fakeregfile_128x64`` macros, not the one ``fakeram_256x128``
  the architecture budgeted.
- RAM wrappers of 2,048 bits or more map to the ASAP7 ``fakeram`` and ``fakeregfile`` macros, which puts the
  endpoint-context array of ``epsch``, the five 256-entry tables of ``pbuf``, the stream-context cache and the
  kept-descriptor tables of ``dma`` in macros.
- ``syn/config.mk`` runs FSM extraction in the first Yosys pass only (``-nofsm``), because Yosys 0.69 crashes in
  ``opt_clean`` on the shift in ``lud_csr.sv`` after a second extraction.
- A unit laid out alone is timed only against the port budgets of the SDC (40% of the period for the outside
  on each side), so the paths between units are checked only by ``make sta`` before placement.

Mutants
-------

- M31 (``hs``) is proved equivalent by ``make mutant-equiv ID=M31``, k-induction at depth 2
  (bitwuzla) on a miter of ``lud_hs_xact`` that compares every output and the state of both copies, and
  ``toggle_ok`` only where it can be read, run on the merged tree. M15 (``pmu``) is proved
  equivalent by ``make mutant-equiv ID=M15`` on this tree, by ``abc pdr`` on the whole of ``pmu`` in 305 s (an
  earlier attempt on a machine loaded to four times its cores had not finished in 30 minutes). M10 and M13
  (``dma``) change the reset value of ``fault_axi`` and ``ring_empty`` in ``lud_dma_fetch`` and survive ``tb_dma``. They are the
  two waived rows. ``make mutant-equiv ID=M10`` and ``ID=M13`` prove the fetch unit equivalent by k-induction
  (bitwuzla) with those outputs compared only where ``lud_dma`` reads them (``fault_axi`` while ``fault`` is
  set, ``ring_empty`` after the first service start), and with the kept-descriptor table and the stream skip
  register compared. That ``lud_dma`` and ``epsch`` read them only then is taken from their code, not proved.
  M34 to M53 were drawn in ``lane``, ``lrx`` and the code added since the first draw. Of these, M45
  (``prot``) is proved equivalent by ``make mutant-equiv ID=M45`` (``abc pdr`` on a miter of
  ``lud_iso_events``), and the other 19 are killed. Every row ran in ``make ci`` on this tree with the same
  outcome, M46 and M47 after their lines were moved to follow the RTL.

Weaknesses found by reasoning or by review
------------------------------------------

- The LFPS timings of Polling.LFPS are not scaled by ``CTRL.TIMER_SHIFT``, but the Warm Reset detection time
  and the partner's Polling.Active timeout are. A device that recognizes the partner's SCD2 late leaves its
  LBPM step up to about 55 us after the partner has begun its TSEQ (four SCD2 bursts, one period). At timer
  shift 9 that is longer than the scaled detection time (39 us) and the partner's Polling.Active timeout
  (23 us), so such a training ends in a Warm Reset or a retraining. No run has shown it since a PHY
  capability LBPM received in the SCD2 step counts in the LBPM step. Unscaled, the margin is above 20 ms.
- Some encodings were not found in the stored USB 3.2 text and are taken as stated in ``doc/units/ltx.rst``,
  ``doc/units/ltssm.rst``, ``doc/units/lane.rst`` and ``lud_pkg`` (Gen 2 EPF and idle symbols, link-command class
  codes, the length field replica, LBPM layout, TS1/TS2 layout and the x2 bits of symbol 5, several LTSSM and
  LFPS timings among them tNoLFPSResponseTimeout, Ux_EXIT_TIMER and the exit burst lengths, the 6.4 ns
  lane-to-lane skew limit, the Transfer Type code points, the BRST, BERC and BCNT symbols and the compliance
  pattern contents). The route from Recovery.Configuration to Polling.LFPS after a lost lane is a design
  choice. The stream rules that the stored text did not give (NRDY for a prime and for an unconfigured
  stream, Stream ID 0 in NRDY and STALL, the device's own move to a stream with work) are stated as taken in
  ``doc/units/prot.rst``; the host model was written without that section too. The host's retry of an
  out-of-order IN DP (USB 3.2 section 8.12.1.2) and its acceptance of an ERDY after End of Burst (section
  8.10.1) come from second-hand copies of those sections.
- The loopback slave returns data in the master's scrambler phase only after a COM or SYNC has passed through
  the loop, drops a looped block (and a BERC in it) that finds the transmit FIFO full, and leaves
  Loopback.Active only when the PHY drops RxValid during LFPS. A Gen 2 data block with a bad header whose
  first symbol is 4Bh or 78h is taken as BRST or BERC.
- A host stream selection can evict a cached stream with work, which then goes back to the pending bitmap.
  Pending streams of an endpoint are taken lowest first, so a high stream can wait behind sustained doorbells
  on lower ones. An IN endpoint with streams holds at most 16 packets in ``pbuf``. The rewind relies on ``pbuf``
  reporting flushed packets in queue order, which no assertion checks.
- ``dma`` prefetches nothing in the background, so the first service of an endpoint, or one whose ring was
  empty, still waits one memory latency. With kept descriptors a service no longer waits for its descriptor,
  so OUT packets are drained as they are committed and 4 to 8 writes are in flight at Gen 2x1 (measured on
  ``test_bulk_out_1m``); the full window of 16 writes is covered by ``test_out_write_window`` and the x2 OUT run. ``tb_pbuf`` ties the read-error mark low, so marked packets are
  covered only at the top level.
- EXIT_LAT_U3 counts from the sequencer's wake, so it leaves out the time the always-on side takes to detect
  the host's LFPS (100 us in the register, 197 us at the host). The pipe-domain "reset in U3" runs after a
  remote wake has restarted ``pipe_clk``, and the access after each reset is over APB only. A ``core_rst`` and
  ``aon_rst`` together are always taken as a power-on.
- The transmit account charges an idle slot to the state of the last core cycle in which ``ltx`` offered
  nothing, parses Gen 2 only, and names three ``ltx`` state encodings.
- The USB 2.0 engine keeps ``epsch`` and ``dma`` clocked whenever it is attached. Cut-through is off while USB
  2.0 is attached, and an IN whose first word is not ready is answered NAK.
- USB 2.0 power: a remote wake from Suspend waits about 2.2 ms (scaled) after power-up, because the 5 ms
  idle rule counts only while ``utmi_clk`` runs. A 60 us L1 resume K is caught only by the filter on the
  ungated ``core_clk``, so ``core_clk`` must run in Suspend. A K of 2.67 us or more on a suspended bus wakes the
  device. A ``utmi_rst`` while ``utmi_clk`` is stopped takes effect only when the clock restarts. The figure of
  three failed trainings before SS.Disabled is a design choice, and a USB 2.0 bus reset keeps the count. The
  always-on side needs 30 to 92 us to see a K with the domain off, so an L1 resume shorter than about 125 us
  (BESL 0) may be missed. TL1Residency, TL1DevDrvResume, TDDIS and the BESL table were taken from second-hand
  sources, not the stored specification.
- The high-speed turnaround relies on ``utmi_line_state`` showing squelch at high speed, with the delay of the
  hs chapter's squelch row (1 to 3 cycles), a budget the design states rather than a figure from a UTMI+
  document. The USB 2.0 turnaround and SYNC rules cited in the hs chapter (sections 7.1.10, 7.1.19.2, 8.2 and
  8.7.2) were not found in the stored text. The DR-34 fix needs software to STOP and SET_DEQ EP0 IN when a new SETUP arrives with an old
  data-stage descriptor open.
- Isochronous: sections 8.7 and 8.12.6 were not in the stored USB 3.2 text, so the ITP layout, the
  last-packet flag sharing bit 38 with End of Burst, the zero-length answer to an empty request and the
  PING_RESPONSE fields follow the published specification as the prot chapter states them; the host model
  was written from the same reading. The ITP's link delay and DL bit are not used, so the device's interval
  boundaries lag the host's by the link delay. Each endpoint holds one waiting EVT_ISO event, so a second one
  while the event ring stays full is dropped. A transfer event names the interval in which it is issued, which
  can be the next one near a boundary. At USB 2.0 the timestamp reads VALID 0.
- The device's own U1 or U2 entry waits a fixed 400 ns after its LPMA (``PM_LPMA_DRAIN_CYCLES``), sized from the
  transmit FIFO depth rather than measured at the PIPE. An EP_CFG write in U1 or U2 wakes the link. The LMP
  field positions of Set Link Function and U2 Inactivity Timeout were not found in the stored text, so the
  model and the design may share an error.
- A disconnect reset event is held while CTRL.RUN is 0. An OUT endpoint needs a QUOTA of at least 5 pages to
  take a 1,024-byte DP, and answers NRDY with no ERDY below that, as the register chapter states.
- The host model repeats its IN acknowledgement steps between plain and
  stream transfers, and ``dv/tests/test_regs.svh`` is one file of 1,299 lines.
- Some Gen 1 values were not found in the stored USB 3.2 text and are taken as the lane chapter states them:
  the Gen 1 TS1/TS2 layout, whether the Gen 1 TSEQ is scrambled, and how Gen 1 SKP ordered sets may be held
  back and sent together. ``lrx`` ends a Gen 1 DPP at the length of its DPH, so a DPP that runs past it ends
  there as aborted rather than at the Gen 1 babble limit.
- The Hot Reset exit rule (two consecutive TS2 with the Reset bit clear after 16 sent with it) follows the
  ltssm chapter; the USB 3.2 text of Hot Reset.Active was not found in the stored text. A Warm Reset starts a
  USB reset only once the link has reached U0 since the last one.
- ``epsch`` counts an OUT endpoint as pending work for the power logic only when a packet for it is waiting,
  so an armed OUT ring alone neither refuses an LGO_Ux nor wakes the link. This is intended, because the
  host starts every OUT and wakes the link itself (epsch chapter).
- ``pbuf`` relies on at most 16 packets held by Tx Header Buffers and 8 received DPPs waiting, with a commit or
  drop no later than the close of the next DPP. Its checker asserts both. The lrx checker asserts that two DPP
  ends never fall in consecutive cycles (``tb_lrx`` sends zero-length DPs back to back at the x2 width).
- Device notifications: the stored USB 3.2 text did not give section 8.5.6, the BELT encoding and its 125 us
  minimum, whether a Function Wake needs its function in function suspend, any rule for the Bus Interval
  Adjustment Message beyond its field, or a resend of an unanswered Function Wake. The prot chapter states
  the choices, and the host model follows the same chapter, so both may share an error. The ``remote_wake``
  input is not gated by FUNC_REMOTE_WAKE, because the always-on logic cannot read the register while the
  domain is off. A DEV_NOTIFY write accepted while ``prot`` still holds a USB reset is reported as dropped
  (RESULT 3), not refused. EXIT_LAT_U3 does not record a U3 exit started by a Function Wake while the domain
  is still powered.
- Isochronous limits: the answer to a host request past (MAX_BURST + 1) x (MULT + 1) DPs (an empty DP with
  LPF) and to an OUT DP past it (taken until the transfer overruns, then CC_BABBLE) was not found in the stored
  text and is the prot chapter's choice. A host that sends sequence number 0 again after LPF in the same
  service interval gets a new allowance. An end mark for a lost last packet that found no room holds that
  packet's pages past the endpoint's quota until ``dma`` frees them (one packet at most), and an end mark
  that finds no transfer open completes the next descriptor with CC_SHORT and no data.
- ``prot`` holds header intake while its queue of 8 owed PING_RESPONSEs is full, which happens only when the
  host sends PINGs faster than it returns the credits for their answers. The held header keeps its local
  credit meanwhile.
- An OUT descriptor of length 0 on an endpoint with streams waits for the next packet of its stream, because
  ``epsch`` offers a stream endpoint only with a committed packet. Each doorbell on an OUT endpoint without a
  packet queued costs one short ``dma`` service.
- A USB 2.0 connection ended by a withdrawn attach permission (RUN cleared, or a SuperSpeed host answering)
  raises a reset event of kind disconnect, as the hs and memory-interface chapters state. USB 2.0
  isochronous events follow the shared module: waiting events are offered in round robin, and a newer event
  of an endpoint whose event still waits is dropped.
- The replay proofs restart the ACK Tx Header Sequence Number at a USB reset, where ``lfc`` keeps it until the
  next fresh entry to U0, and take the rate to change only at Polling entry. That the value in between does not
  reach the buffers is read from the code of ``lud_ltx_thb``, not proved, and the lemmas of ``lud_ltx_chk`` on the
  ACK number wait for that entry. The cover tasks give the Tx Header Buffers all-zero headers, so they show the
  walkers only, and the full-window re-send of the x2 cover runs while the partner acknowledges the first
  header.
- ``make netlist-test`` runs ``test_bulk_out_short``, not an IN test, because the transmit account reads signals
  that synthesis does not keep. For the same reason ``make unit-netlist-test`` runs ``test_bulk_in_short`` with
  the account off (``LUD_TB_NO_TX_ACCOUNT``) when ``lane``, ``ltx``, ``prot`` or ``dma`` is the netlist, so
  those runs check data, order and descriptors only. The reset bench of ``make netlist-test`` runs ``aon_clk``
  at 1 MHz to keep the always-on reset short.
  Icarus 13 prints "sorry: ifnone with an edge-sensitive path is not supported" for three cells of the ASAP7
  sequential models, whose specify paths a zero-delay run does not use.
- At USB 2.0 ``epsch`` holds CLEAR_HALT, SET_DEQ and RESET_SEQ of an IN endpoint while the engine has a
  packet of it between the IN token and the host's answer (``in_sending``), so no packet of the old transfer
  starts after CMD_PENDING reads 0. ``prot`` drives ``in_sending`` low, and whether a DP let go in the cycle of
  the command can leave after CMD_PENDING reads 0 at SuperSpeed was not tested. The end of the engine's
  toggle hold rests on the two synchronizer cycles of its response FIFO, a margin worked out by hand. An
  isochronous IN that arrives while a flush is owed is answered with a zero-length packet, which counts in
  HS_ISO_STATUS.IN_EMPTY. ``in_sending`` runs from ``lud_hs_mux`` into the command logic of ``epsch`` in one
  cycle, a path that synthesis and layout have not timed.
- At SuperSpeed a CLEAR_HALT of EP0 IN keeps the data stage's numbering but drops the DPs already sent, so
  a host retry of one of them is ignored, and software cannot read how far the host has acknowledged inside
  the descriptor in progress. EP0's window survives CLEAR_HALT, so a DP can leave under it if software posts
  EP0 IN data before the next SETUP.
- STOP keeps the IN packets already prefetched, so a doorbell after it carries on from them, and only SET_DEQ,
  CLEAR_HALT and a USB reset discard them. On an endpoint with streams the context written back at STOP holds
  the position reached by prefetch, not the first byte the host has not acknowledged as the memory chapter
  says for a move between streams. An ACK TP for a DP dropped by SET_DEQ, other than the last one sent, is
  ignored as outside the window.
- ``dma`` answers a stream-context request taken while DMA_FATAL with an error and never issues it, but a
  request taken while RUN is 0 without the fatal state, while quiesced or during a reset sequence is still
  held and issued later. A read dropped that way leaves its stream unusable until the array is loaded again.
  A setup event captured just before a reset may be written after the reset event. These are read from the
  code and not tested.
- A ``core_rst`` alone in the middle of a USB 2.0 IN packet empties the response FIFO under the transmitter,
  which is expected to trip ``a_no_underrun``. Not tested.
- An OUT descriptor set that breaks the four-descriptor rule of the memory chapter keeps its OUT service
  open for good, which blocks the other OUT endpoints.
- The OUT space test of ``lud_dma_out`` is one cycle of a 24-bit compare, three 13-bit adds in a tree and a
  13-bit compare, deeper than the one 32-bit add per stage that the architecture budgets.
- The pad of a dry cut-through DP at Gen 2x2 starts when ``pbuf`` reports the read dry or lane's transmit
  FIFO falls under 5 entries. The margin is estimated at about one cycle for a DP that runs dry right after
  it starts, and a cut-through DP whose data is late now ends with DPPABORT more readily at every rate.
- ``lud_lane_tx_core`` does not clear a pending SDS when the mode leaves DATA, so a ``core_clk`` reset with
  ``tx_mode`` held at DATA and ``pipe_clk`` stopped may send two SDS blocks back to back. Not tested.
- A crossed receive pair at Gen 2 is recognized from the complemented block header and symbol 0 of a TS1
  (E1h). A scrambled data block that starts with E1h looks the same, so the check is safe only because
  ``ltssm`` listens for it in Polling.RxEQ and Polling.Active alone. The Gen 2 TS1 and TS2 are told apart by
  symbol 0, so blocks decoded out of step after a polarity change can reach the x2 lane-1 count until the
  next SYNC.
- Every PhyStatus completion is taken 8 core cycles later than before, because rises on the ``pipe_clk`` and
  ``core_clk`` paths within 8 cycles are merged. The Polling.LFPS timeout takes effect up to one repeat period
  (about 13 us) late, because a step changes only at the end of a period. A change from USB 2.0 to
  SuperSpeed waits for a USB 2.0 packet in progress, up to about 17 us at high speed and 0.7 ms for a
  1,023-byte full-speed isochronous packet.
- A port put on the wrong clock in the SDC is now timed against the crossing bound rather than cut, which
  catches a stretched path but not the wrong assignment. The crossing bound is the shorter of the two
  periods, tighter than one destination period when the destination is the slower clock.
- The host model's LUP spacing check allows 200 ns below tU0LTimeout, a figure of the testbench, not of USB
  3.2. Its check of symbols outside any packet also runs in Polling.Idle and Recovery.Idle, where the host
  model's state is already U0.
- Tests of the port cases each try one timing: one Hot Reset time per round of the two realignment tests
  (the stream variant caught 2 of 12 rounds on the unmended tree), one cut of each kind in the DPP-cut tests,
  one read latency in the dry cut-through test. ``test_fatal_run_restart`` watches reads of the old payload
  buffer, not descriptor reads of the old ring. ``test_in_clear_halt_burst`` covers the host that
  acknowledges and gets STALL, not the silent host. ``test_in_halt_granted_slverr`` never lands the ACK TP in
  the few cycles in which packet 3 is ready and not yet marked, so no test halts by SLVERR after the grant.
  The owed STALL of ``prot`` does not depend on the source of the halt, and ``test_in_halt_granted_command``
  and the prot unit testbench reach it by a halt alone. ``test_port_link_out_retry_queued`` checks the Retry
  ACK, not the answers to the DPs after it. Whether the fifth-descriptor and event-ring tests fail depends on
  buffer alignment and read latency, which the tests set. ``test_stream_resume_after_brief`` and
  ``test_in_clear_halt_burst`` drive the host model's internal tasks step by step.
- Coverage exclusions name line numbers, so they must be revised when an excluded file changes. One that
  matches nothing fails the job, one that moves onto other code does not. Branches are Verilator's
  line-coverage arms, and arms of one kind on one line count once.
- In ``lud_epsch_stream_table`` a stream switch arms its rewind when its flush is chosen, without waiting
  for an older flush walk of the same endpoint (a SET_DEQ queue flush, for example). A discard of that older
  walk could then capture the ring position for the old stream. Not tested.
- The end of an isochronous OUT transfer that ``dma`` owes counts only the commits of ``prot``. A packet
  that ``hs`` commits is not counted. ``lud_top`` gives ``epsch`` the OUT work vector of ``dma`` (pbuf's
  ``out_avail`` without the endpoints held at an end, with those whose end is due) in place of pbuf's own.
- The admission of ``pbuf_outq`` compares against a registered floor of the free page count. No assertion
  states that the floor never exceeds the allocator's count, and a packet that fits exactly is admitted one
  cycle after the page is freed.
- ``resetting`` still reaches the ``upd_ring`` output of ``lud_dma_ring`` through two multiplexers, not
  measured in a layout.
- The ``lfc`` decode of a received LCRD is taken from flops and relies on link commands arriving only after
  the first cycle of U0 at a settled rate. ``a_lc_rate_settled`` checks that in simulation, and the formal
  harness assumes it.
- ``a_control_hold`` of ``lud_lane_chk`` treats the reset value of a core control as held for 8 cycles, so a
  change within 8 cycles of the end of a ``core_clk`` reset is not flagged.
- The dma unit testbench drives one pattern of a stream-context request held across DMA_FATAL and RUN 0 (four
  reads open with a write-back behind them). A waiting read, and a request that arrives in the cycle the
  fatal state begins, are not tested.
