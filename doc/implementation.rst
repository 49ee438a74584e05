Synthesis and layout
====================

The block is synthesized and laid out with the stock OpenROAD flow on the ASAP7 PDK. One flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve the whole block and every unit. The
flow reads the RTL through ``read_slang``. RAM wrappers map to the platform's ``fakeram`` and ``fakeregfile``
macros (see :doc:`clocks_resets`), and the macros are placed with a halo of 2 um on each side.

Synthesis and timing of the whole block
---------------------------------------

``make synth`` synthesizes ``lud_top`` of one build with the hierarchy of the units kept, and ``make sta``
times the netlist at the slow (WC) corner before placement. ``SYNTH_BUILD=x1`` selects the x1 build, and the
x2 build is the default. Before placement the reset inputs reach their flops through unbuffered nets, so
``syn/sta.tcl`` removes paths from the four reset ports from this check only. They are timed in every layout.
``make sta`` fails on negative slack on any clock, on ``core_clk``, ``pipe_clk`` or ``utmi_clk`` without a
timed path, on a missing section of its report, and on a crossing that is cut or outside its bound (below).

Constraints
-----------

Every clock is asynchronous to the others, and every path from one clock to another begins or ends in a
synchronizer or async FIFO wrapper (see :doc:`clocks_resets`). These crossings are bounded, not cut, because a
clock group or a false path outranks ``set_max_delay`` in timing analysis and would leave a stretched crossing
unchecked. Each path from a flop or port of one clock to a flop or port of another has a ``set_max_delay`` of
the shorter of the two periods, with clock latency ignored (the datapath-only bound). A Gray-coded pointer
then changes at most one bit inside a sampling window, and a FIFO word or the held data of a handshake has
settled before the pointer or toggle that announces it has passed two synchronizer flops. Hold is not checked
between clocks. An input port that a synchronizer on another clock also samples (``aon_rst``,
``remote_wake``, ``utmi_line_state``, ``pipe_phy_status``, ``pipe_rx_status``, ``pipe_rx_elec_idle``), and
an output port whose isolation cell ``pmu`` controls from ``core_clk`` (the PIPE and UTMI+ outputs), is
bounded on that path by its external delay plus the shorter period, which leaves the part inside the block the
same budget. The constraint file has no other timing exception.

.. list-table::
   :header-rows: 1

   * - Clock
     - Period
     - Port
   * - ``core_clk``
     - 3,125 ps (320 MHz)
     - ``core_clk``, or ``clk`` in a unit with one clock
   * - ``pipe_clk``
     - 3,200 ps (312.5 MHz, Gen 2)
     - ``pipe_clk``
   * - ``utmi_clk``
     - 16,667 ps (60 MHz)
     - ``utmi_clk``
   * - ``aon_clk``
     - 30,517,578 ps (32.768 kHz)
     - ``aon_clk``

A clock whose port the design under test does not have is created as a virtual clock, so that ports of that
domain are still constrained when a unit is laid out alone. Every other port is given to a clock by its
name, as below, and has separate minimum and maximum delays.

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
   * - ``pipe_rst`` and the PIPE data path (``pipe_rx_data``, ``pipe_rx_datak``, ``pipe_rx_data_valid``,
       ``pipe_rx_start_block``, ``pipe_rx_sync_header``, ``pipe_rx_valid``, ``pipe_rx_status``,
       ``pipe_phy_status``, ``pipe_tx_data``, ``pipe_tx_datak``, ``pipe_tx_data_valid``,
       ``pipe_tx_start_block``, ``pipe_tx_sync_header``, ``pipe_rx_polarity``)
     - ``pipe_clk``
   * - ``utmi_*`` other than those below
     - ``utmi_clk``
   * - ``aon_rst``, ``remote_wake``
     - ``aon_clk``
   * - ``utmi_suspend_m`` and, in ``pmu`` laid out alone, ``utmi_iso`` and ``utmi_iso_sleep``, which come
       from ``core_clk`` flops of ``pmu``
     - ``core_clk``
   * - every other port, the PIPE controls that the PHY reads in P2 and P3 among them
     - ``core_clk``

The maximum delays leave 40% of the clock period to the logic on each side of a port. The minimum delays are
fixed figures in picoseconds, the same for every clock, because hold does not scale with the period. They are
taken from ``DFFHQx4_ASAP7_75t_R``, the flop that synthesis maps to, at the fast (BC) corner.

.. list-table::
   :header-rows: 1

   * - Delay
     - Maximum
     - Minimum
     - Reason for the minimum
   * - Input
     - 40% of the period
     - 46 ps
     - the fastest clock-to-Q of the flop that drives the port in the neighbouring unit
   * - Output
     - 40% of the period
     - -67 ps
     - the 17 ps hold time of the receiving flop plus 50 ps of clock skew between two units

Layout
------

``make pnr`` lays out the x2 build one unit at a time. ``PNR_UNIT`` names the units to lay out, without the
``lud_`` prefix, and the default is every unit of ``PNR_UNITS`` in the ``Makefile``. Each unit is its own top,
and ``read_slang`` turns its interface ports into flat ports named after the modport member (``link.u0``, for
example), so no wrapper is needed. Every layout runs the flow to its final stage, and ``scripts/pnr_check.sh``
then reads the report that ``syn/pnr_report.tcl`` writes on the routed design. The check fails on a missing
report or section, a signal net without wire, a violation in the router's DRC report, negative setup or
hold slack at either corner, or a crossing that is cut or outside its bound. For the crossing check
``syn/crossings.tcl`` writes back the constraints in force and counts clock groups and setup false paths
between clocks, which must be none, and for each ordered pair of clocks it counts the endpoints reached from
the other clock, those of them not timed by the bound, which must be none, and the worst slack against it. Repair aims 20 ps of setup slack and 40 ps of hold slack past zero, because the
parasitics extracted after detailed routing differ from the estimates that repair uses.

Every flop that takes an input port directly needs hold buffers, because the 46 ps minimum input delay
carries none of the clock-tree delay that the flop sees. The resizer stops inserting buffers at 20% of the
instances by default, which small units with many registered inputs reach, so ``syn/pnr_repair.tcl`` raises
that cap for the repair after clock-tree synthesis and after global routing.

A unit of more than 40,000 cells is laid out at a smaller size or as its submodules, each named in
``PNR_UNIT`` by its module name without the prefix.

.. list-table::
   :header-rows: 1

   * - Layout
     - Contents
   * - ``lane``
     - ``lud_lane`` with ``LANES`` = 1, as in the x1 build
   * - ``dma_*``
     - the submodules of ``lud_dma`` (``axi_rd``, ``axi_wr``, ``done``, ``error``, ``in``, ``out``,
       ``report``, ``ring``, ``sctx``) and ``iso_end`` of its transfer engine
   * - ``pbuf_*``
     - the submodules of ``lud_pbuf`` (``alloc``, ``banks`` with the 16 SRAM macros, ``wport`` and ``rport``
       once each for their two instances, ``inq``, ``outq``, ``poison``)
   * - ``arb_rr``, ``epsch_*``
     - the submodules of ``lud_epsch``: its round-robin arbiter (``lud_arb_rr`` with ``WIDTH`` = 32, as in
       ``epsch``), and ``stream_position``, ``stream_seq`` and ``stream_table`` of its stream-context cache
   * - every other unit
     - the whole unit

A unit laid out alone sees the ports of its neighbours only as the delays above, so a path that crosses units
is timed as a whole only by ``make sta``, before placement. The logic that ``lud_dma``, ``lud_pbuf`` and
``lud_epsch`` hold outside their submodules (the endpoint contexts and the stream-context RAM of ``epsch``
among it) is not in any layout yet. It would be laid out with each of these units as the top and its
submodules as hard blocks (the flow's ``BLOCKS``), which needs the layout of every block first. That flow is
not set up in the ``Makefile``.

Layout results
--------------

Each row below was measured by ``make pnr PNR_UNIT=<layout>`` with ``PNR_CORES`` of 1 to 3, on a machine
shared with other jobs (up to 20 runnable on 8 cores), under the constraints above and on the RTL of its unit
in this tree. Slack is in picoseconds, and the run time is the sum of the flow's stages, which the shared
machine stretched. The rows of ``hs``, ``dma_sctx``, ``pbuf_outq``, ``lfc``, ``csr``, ``pmu`` and
``dma_axi_rd`` were measured on an earlier tree with the same RTL of these units and the same constraints. The
kernel's out-of-memory handler killed the detailed routing of ``pbuf_rport`` while two larger layouts held the
memory, and the flow then ran it again from the same global route.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Macros
     - Area (um2)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Run time
     - Peak memory
     - Result
   * - ``ltssm``
     - 3,593
     - 0
     - 446
     - 247.8
     - 52.4
     - 451.6
     - 40.1
     - 0
     - 19 min
     - 1.8 GB
     - pass
   * - ``prot``
     - 30,961
     - 0
     - 3,460
     - -392.9
     - 86.2
     - 114.3
     - 40.8
     - 0
     - 138 min
     - 8.4 GB
     - fail
   * - ``dma_iso_end``
     - 7,767
     - 0
     - 970
     - 743.2
     - 86.2
     - 1356.4
     - 51.7
     - 0
     - 75 min
     - 2.9 GB
     - pass
   * - ``dma_ring``
     - 28,267
     - 21
     - 5,148
     - 40.7
     - 98.5
     - 341.9
     - 39.8
     - 0
     - 126 min
     - 8.7 GB
     - pass
   * - ``dma_report``
     - 4,406
     - 0
     - 456
     - 31.9
     - 55.7
     - 350.9
     - 41.1
     - 0
     - 28 min
     - 2.8 GB
     - pass
   * - ``dma_error``
     - 9,106
     - 0
     - 1,155
     - 442.9
     - 80.4
     - 560.2
     - 40.1
     - 0
     - 73 min
     - 3.2 GB
     - pass
   * - ``dma_done``
     - 8,492
     - 0
     - 1,255
     - 310.5
     - 95.2
     - 1085.5
     - 47.6
     - 0
     - 70 min
     - 3.4 GB
     - pass
   * - ``pbuf_poison``
     - 1,877
     - 0
     - 245
     - 101.1
     - 48.2
     - 345.0
     - 41.0
     - 0
     - 17 min
     - 2.9 GB
     - pass
   * - ``pbuf_alloc``
     - 7,429
     - 6
     - 2,453
     - 44.4
     - 104.5
     - 356.1
     - 39.3
     - 0
     - 49 min
     - 3.7 GB
     - pass
   * - ``pbuf_rport``
     - 13,427
     - 0
     - 1,784
     - 20.3
     - 104.3
     - 348.6
     - 51.6
     - 0
     - 46 min
     - 4.3 GB
     - pass
   * - ``pbuf_wport``
     - 14,003
     - 0
     - 1,966
     - 6.0
     - 84.3
     - 281.0
     - 41.0
     - 0
     - 43 min
     - 4.8 GB
     - pass
   * - ``arb_rr``
     - 335
     - 0
     - 33
     - 190.1
     - 45.1
     - 422.9
     - 44.1
     - 0
     - 3 min
     - 0.9 GB
     - pass
   * - ``epsch_stream_position``
     - 3,112
     - 2
     - 909
     - 74.3
     - 78.0
     - 351.7
     - 39.6
     - 0
     - 19 min
     - 2.3 GB
     - pass
   * - ``hs``
     - 20,940
     - 0
     - 2,649
     - 20.4
     - 91.7
     - 333.6
     - 36.9
     - 0
     - 60 min
     - 6.2 GB
     - pass
   * - ``dma_sctx``
     - 8,028
     - 0
     - 1,034
     - 363.7
     - 94.2
     - 507.8
     - 41.6
     - 0
     - 22 min
     - 2.7 GB
     - pass
   * - ``pbuf_outq``
     - 11,643
     - 2
     - 1,944
     - 42.1
     - 98.3
     - 358.1
     - 45.0
     - 0
     - 52 min
     - 5.3 GB
     - pass
   * - ``lfc``
     - 1,952
     - 0
     - 258
     - 22.4
     - 51.4
     - 351.9
     - 38.9
     - 0
     - 8 min
     - 1.4 GB
     - pass
   * - ``csr``
     - 23,572
     - 0
     - 2,963
     - 244.2
     - 102.6
     - 438.7
     - 48.6
     - 0
     - 98 min
     - 7.0 GB
     - pass
   * - ``pmu``
     - 1,389
     - 0
     - 191
     - 215.3
     - 44.5
     - 441.7
     - 41.6
     - 0
     - 4 min
     - 1.3 GB
     - pass
   * - ``dma_axi_rd``
     - 3,337
     - 0
     - 385
     - 228.6
     - 54.7
     - 449.6
     - 42.2
     - 0
     - 7 min
     - 1.6 GB
     - pass

The layouts below have no result on the RTL of this tree, for lack of time on the shared machine. ``lane`` was
stopped in detailed routing at 11 GB and ``pbuf_banks`` (second run) at 9.8 GB, on an earlier tree. The cell
counts are those of synthesis in the same flow, before any buffering.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells after synthesis
   * - ``ltx``
     - 21,848
   * - ``lrx``
     - 28,341
   * - ``lane``
     - 34,432
   * - ``dma_axi_wr``
     - 24,277
   * - ``dma_in``
     - 25,308
   * - ``dma_out``
     - 27,266
   * - ``pbuf_inq``
     - 25,760
   * - ``epsch_stream_seq``
     - 29,944
   * - ``epsch_stream_table``
     - 43,635
   * - ``pbuf_banks``
     - 16 ``fakeram_256x128`` macros, cells not recorded

A layout that misses is laid out again after a fix in the RTL of its unit, and is listed in
:doc:`known_issues` after two attempts. The first runs that missed are below.

.. list-table::
   :header-rows: 1

   * - Layout
     - First run
     - Cause
     - Fix
   * - ``hs``
     - -19.6 ps of setup slack at WC after global routing (stopped there)
     - a path from the ``out_space`` input of the ``pbuf_status`` port through the OUT decision to the
       ``out_commit`` output, with 20% of the ``core_clk`` period between the two port delays
     - ``lud_hs_out`` takes the decision in the close step and registers it, and the second run passes
   * - ``dma_report``
     - -314.5 ps of setup slack at WC, 4,017 cells, otherwise clean
     - a path from the event inputs of ``prot`` and ``epsch`` through the event round robin to the
       ``event_data`` output
     - ``lud_dma_evt`` holds the chosen event in a register until its write is granted. The second run
       stopped in clock-tree synthesis at the buffer cap of hold repair, and the third, with the cap raised,
       passes
   * - ``epsch_stream_position``
     - stopped in clock-tree synthesis, because hold repair reached the resizer's buffer limit
     - -91.7 ps of hold slack at BC on the write data of the ``fakeregfile_128x64`` macros, which comes from
       input ports with a 46 ps minimum delay, against the macro's 50 ps hold time and the clock-tree delay
     - the buffer cap of hold repair raised (``syn/pnr_repair.tcl``), with no change to the RTL
   * - ``pbuf_outq``
     - -155.5 ps of setup slack at WC, 10,653 cells, otherwise clean
     - a path from the ``quota_out`` input through to the ``out_space`` output
     - ``lud_pbuf_outq`` registers the quotas ahead of the space compare. Two more paths between ports then
       failed before placement, from ``dr_ep`` to ``dr_lookup_page`` and from ``free_count`` and
       ``dw_open_pages`` to ``reserve_ok``. The lookup endpoint is now picked by the discard flop, and the
       admission is compared for every packet size, which ``dw_open_pages`` only selects. In the second run
       ``reserve_ok`` from ``free_count`` still missed setup at WC by 20.2 ps, the only failing endpoint.
       The admission now compares against a registered floor of the free count, and the third run passes
   * - ``pbuf_banks``
     - stopped in clock-tree synthesis, because detailed placement failed (DPL-0036) around the 16
       ``fakeram_256x128`` macros
     - With the 2 um halo the macros were placed 4 um apart with their pin edges facing the gaps, and no
       row crosses a gap that narrow. Buffers inserted at the pins were then further from a row than the
       legalizer moves a cell.
     - a 10 um halo and 20% utilization for this unit in ``syn/config.mk``. The second run passed
       clock-tree synthesis with 15,743 hold buffers on the macro inputs, which come from input ports and
       meet a clock tree with 636 um of average sink wire on the larger die. After global routing its worst
       setup slack at WC was 16.1 ps with no hold violation. Detailed routing was stopped after 9 minutes at
       9.8 GB, with the shared machine out of memory
   * - ``csr``
     - -362.8 ps of setup slack at WC after repair at global routing, one endpoint (stopped in detailed
       routing)
     - a path from the APB inputs through the EP_CFG decode to the ``csr_work_pending`` output, with 20% of
       the ``core_clk`` period between the two port delays
     - ``lud_csr_ep`` counts an EP_CFG write as work from a flop in the cycle after it, when the new value
       reaches ``epsch``. The second run passes
   * - ``lfc``
     - -11.4 ps of setup slack at WC, 2,035 cells, otherwise clean
     - a path from the ``link.speed`` input through the LCRD layout by rate to the ``ltx.credit_add``
       output
     - ``lud_lfc`` takes the rate decode of a received LCRD (credit series bit, index width and limit) from
       flops loaded every cycle, because lrx passes link commands only after the first cycle of U0 and the
       rate does not change in U0. The second run passes
   * - ``epsch_stream_table``
     - stopped at pin placement (PPL-0024): 5,955 ports for 4,848 places on the die edge at 40% utilization
     - the port count of the unit
     - 25% utilization for this unit in ``syn/config.mk``, not run again
   * - ``prot``
     - -392.9 ps of setup slack at WC, 30,961 cells, otherwise clean
     - a path from the ``csr.ep_cfg`` input (the ``streams`` bit of an IN endpoint) through the send
       scheduler of ``lud_prot_in`` to the ``pbuf.in_next`` output, with 20% of the ``core_clk`` period
       between the two port delays. ``make sta`` of the whole design, where ``ep_cfg`` leaves ``csr`` from
       flops, meets it.
     - not fixed yet. ``lud_prot_in`` reads the endpoint configuration in the same cycle as its send decision
       in several places (type, burst size, maximum packet and streams), so the fix is a registered copy of the
       configuration for the scheduler, which makes an EP_CFG write reach it one cycle later
   * - ``dma_ring``
     - -137.0 ps of setup slack at WC, 29,010 cells, otherwise clean
     - a path from the ``head_update`` input through the resume ring of ``lud_dma_fetch`` to the
       ``upd_ring`` output, with 20% of the ``core_clk`` period between the two port delays
     - the resume ring is built from the head entry and the fetch registers only, because no engine moves
       its head while the write-back or an IN position is taken (asserted in ``lud_dma_chk``). The unit
       is smaller then, and at 40% utilization the power grid stopped in floorplan with an M2 channel at
       the top of the core that it could not repair (PDN-0179), so ``syn/config.mk`` sets 38% for it.
       The second run passes
