# Lochnagar-UDC

Lochnagar-UDC is a USB 3.2 device controller IP in SystemVerilog for the bridge chip of a bus-powered NVMe
SSD. It connects one or two PIPE lanes to an AXI4 memory port through a SuperSpeed link layer, a protocol
layer, a 64 KiB shared packet buffer and a descriptor DMA, with APB4 registers and one interrupt. A USB 2.0
engine on a UTMI+ port shares the endpoints, the buffer and the DMA when SuperSpeed is not available.

The reference manual is in `doc/` (start at `doc/index.rst`). The contract for ports, registers and memory
formats is `doc/interface.rst`, and the C register header is `sw/lud_regs.h`. What each test shows is listed
in `doc/features.rst`, and every known issue, miss and weakness in `doc/known_issues.rst`.

```
   PIPE lane 0/1                                                              AXI4 (128 b data, 40 b addr)
        |                                                                                ^
  +-----+------+   +-------+   +-----+   +-----+   +------+   +--------+   +-------------+-----+
  |    lane    |<->| ltssm |   | lfc |<->| ltx |<--| prot |<->| epsch  |<->|        dma        |
  | pipe_clk / |   +-------+   +-----+   +-----+   +------+   +--------+   +-------------------+
  |  core_clk  |-----> lrx ------------------------> headers with page handles         |
  +------------+         \                                                             |
                          +-----> pbuf: 16 x 256 x 128 SRAM, four banked ports <-------+
   UTMI+ --> hs (utmi_clk / core_clk) --> speed mux onto the epsch and pbuf ports of prot and lrx
                                                            csr (APB4, irq)    pmu (clock gating, U3)
```

## Features

- SuperSpeed at Gen 2x2 (x2 build), Gen 2x1 and Gen 1x1, with two 32-bit PIPE lanes, lane orientation,
  lane-to-lane deskew, lane-count and rate fallback, Loopback and Compliance.
- Header flow control and error recovery as the two link-layer reference documents state them: both
  advertisements, LGOOD_n and LCRD_x in cyclic order, LBAD and LRTY replay with the DL bit, the three-error
  rule, PENDING_HP_TIMER and CREDIT_HP_TIMER, credit limits of 4 and 7.
- Control, bulk (bursts of 16, streams with an 8-entry cache per endpoint backed by 1,024 streams in memory),
  interrupt and isochronous transfers with ITP at Gen 1 and Gen 2, within the MaxBurst and Mult limits,
  on 16 IN and 16 OUT endpoints.
- Device notifications (Function Wake, Latency Tolerance Message, Bus Interval Adjustment) under the
  enables and link-state rules of USB 3.2, and the LMP exchange.
- U1, U2 and U3 from either side with the device's own timeout policy, clock gating of idle units, the
  switchable domain in retention in U3, remote wake and exit-latency registers.
- USB 2.0 high speed and full speed over UTMI+: chirp, control, bulk with PING and NYET, interrupt and
  isochronous transfers, LPM L1, suspend, resume, remote wake and the test modes.
- A 64 KiB packet buffer in ASAP7 SRAM macros with cut-through for IN, and a descriptor DMA with cycle-bit
  rings, unaligned scatter-gather, 16 reads and 16 writes outstanding and one event ring.

## Builds

| Build | File list | Lanes | Header buffers per Type |
|---|---|---|---|
| x2 | `rtl/lud_x2.f` | 2 | 7 |
| x1 | `rtl/lud_x1.f` | 1 | 4 |

Both builds come from `rtl/lud_top.sv` through its `LANES` parameter. Bound checker modules with the
concurrent assertions are listed in `rtl/checkers.f`.

## Running

The test command is `make ci`, which `.ci/run` calls on a clean clone after installing what it needs. It
runs the jobs of the table below marked "yes" in parallel and prints one status line per job, a count of
known failures and waived or equivalent mutant rows, and a final `N passed, N failed` line in which only
the failures that fail the run are counted. Runs listed by model and test in `dv/tests/known_failing.txt` and cover points
listed in `dv/coverage/known_unhit.txt` still run and print, but do not fail it. The tools are Verilator 5.052,
Icarus Verilog 13, Yosys with `read_slang`, slang, Verible, SymbiYosys and the OpenROAD flow for ASAP7.

| Target | What it does | In CI |
|---|---|---|
| `make ci` | every CI job below, in parallel | yes |
| `make lint` | Verilator `-Wall` and slang on both builds with the checkers, the Verible format check, and `sw/lud_regs.h` compared with the register table of the tests | yes |
| `make elab` | Yosys reads both builds, and a latch, loop, undriven or multiply driven net fails | yes |
| `make test` | every unit testbench in Verilator and all but `tb_hs` in Icarus, then the CI lists of top-level tests | yes |
| `make coverage` | the runs of `make test` with line, branch and cover-point coverage, merged and reported per unit, failing below 90% of lines or branches or on a cover point never hit and not listed | yes |
| `make formal` | the SymbiYosys proofs and covers of `dv/formal/link.sby`, one job per task | yes |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test | yes |
| `make test-full`, `make dv-test-full` | every unit and top-level test, or every top-level test, including the 1 MiB transfers; `SEEDS="1 2 3 4"` runs each on several seeds | no |
| `make model` | both Murphi models in rumur | no |
| `make mutant-equiv ID=M15` | the miter that proves a surviving mutant equivalent (M10, M13, M15, M31, M45) | no |
| `make synth`, `make sta` | synthesis in the stock OpenROAD flow for ASAP7 and timing at the slow corner before placement, x2 by default, x1 with `SYNTH_BUILD=x1` | no |
| `make netlist-test` | the `make synth` netlist of the x2 build from X in Icarus with the platform's cell models and the project's macro models | no |
| `make unit-netlist-test` | top-level tests of the x1 build in Verilator with one unit's synthesized netlist in place of its RTL (`NETLIST_UNIT` names the units) | no |
| `make unit-netlist-equiv` | sequential equivalence of each `NETLIST_UNIT`'s RTL and its netlist from `make unit-netlist-test` (yosys-abc `dsec`) | no |
| `make pnr` | layout unit by unit in the stock OpenROAD flow (`PNR_UNIT` names the unit or submodule), checked for routing, router DRC and setup and hold slack at the WC and BC corners | no |

## Measured results

Figures are from seed 1, measured on this tree unless a row names another. The U1, U2 and U3 figures marked
(a) come from an earlier tree (e86f4fb) and were not measured again.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Bulk IN payload, x2 build at Gen 2x2, 1 MiB, 1,024-byte packets, bursts of 16, 1 us AXI latency with random backpressure | 92.3% of PIPE data-valid capacity | 90% of PIPE data-valid capacity | `make dv-test-full` (`test_x2_bulk_in_1m`) |
| Bulk OUT payload, x2 build at Gen 2x2, 1 MiB, same conditions | 92.8% | 90% | `make dv-test-full` (`test_x2_bulk_out_1m`) |
| Payload with one header in 1,000 corrupted each way and five forced Recoveries, x2 build at Gen 2x2, 1 MiB | IN 90.7%, OUT 91.6%, no header lost or duplicated | 80%, no header lost or duplicated | `make dv-test-full` (`test_x2_error_target_in_1m`, `test_x2_error_target_out_1m`) |
| Bulk IN and OUT at the same time, x2 build at Gen 2x2, 1 MiB each | IN 89.3%, OUT 89.7% | (reported) | `make dv-test-full` (`test_x2_bulk_concurrent`) |
| Bulk IN and OUT payload, x1 build at Gen 2x1, 1 MiB | IN 92.6%, OUT 92.9% | (reported) | `make dv-test-full` (`test_bulk_in_1m`, `test_bulk_out_1m`) |
| Error-target runs on the x1 build at Gen 2x1, 1 MiB (e86f4fb, not measured again) | IN 91.5%, OUT 91.1%, no header lost or duplicated | (reported) | `make dv-test-full` (`test_link_error_target_in_1m`, `test_link_error_target_out_1m`) |
| USB 2.0 bulk at high speed, 64 KiB, against 13 x 512 B per microframe | OUT 49.2 MB/s (92.5%), IN 51.1 MB/s (96.0%) | (reported) | `make test` (`test_hs_bulk_short`) |
| High-speed turnaround on the wire, at the fast and the slow end of the hs chapter's PHY delay budget | OUT data after a token taken up to 800 bit times at both ends, ACK after IN data up to 784 and 744; 816 with the squelch skewed | taken below 736, missed above 816 (USB 2.0 section 7.1.19.2) | `make dv-test-full` (`test_hs_turnaround_fast_phy`, `test_hs_turnaround_slow_phy`, `test_hs_turnaround_squelch_skew`) |
| U3 entry to `pwr_retain` with 16 AXI reads outstanding, x1 and x2 builds (a) | 544 and 541 core cycles | 2,000 | `make test` (`test_u3_entry_time`), `make dv-test-full` for x2 |
| Gated-clock edges in U1 and U2, x1 and x2 builds (a) | only the two halves of `lane`, `ltssm` and `lfc` | only `lane`, `ltssm`, `lfc` and `pmu` | `make dv-test-full` (`test_u1_toggle`, `test_u2_toggle`) |
| Isochronous long runs, processor time | `test_iso_in` 185 s and `test_iso_out` 159 s on x1, 289 s and 253 s on x2 | a few minutes | `make dv-test-full` |
| Line and branch coverage of the RTL over the CI runs of both builds and the unit testbenches | lines 98.9% (7,691 of 7,777), branches 98.4% (5,358 of 5,447); lowest units `hs` 96.4% and 95.4%, `ltssm` 97.7% and 96.9% | 90% each | `make coverage` |
| Cover points of the test plan | 152 of 154 hit; the USB 2.0 discard state and U3 straight to Rx.Detect listed with their reasons in `dv/coverage/known_unhit.txt` | every point hit | `make coverage` |
| SymbiYosys proofs of `lfc` and `ltx`, x1 and x2 sizes | 10 tasks pass: credit bound, timer, replay order and content unbounded, full-window covers reached at cycle 21 (x1) and 30 (x2) | every task passes | `make formal` |
| Mutants | 61 rows, each run by `make ci` on this tree: 56 killed (M60 to M62, drawn in the new end marks of `lud_dma_iso_end`, among them, M62 by a testbench case added for it), M15, M31 and M45 proved equivalent on an earlier tree whose RTL of their files is unchanged, M10 and M13 waived with a proof of their unit (`doc/verification.rst`) | every fault killed, proved equivalent or waived (at most two) | `make mutants`, `make mutant-equiv` |
| Synthesis of both builds of this tree's RTL | x2 513,898 cells, 97,178 um2, with 16 `fakeram_256x128`, 28 `fakeregfile_128x64` and 24 `fakeregfile_32x46`; x1 477,279 cells, 92,200 um2 | none set | `make synth`, `make synth SYNTH_BUILD=x1` |
| Setup slack at the slow corner before placement, same netlists | x2: `core_clk` +152.2 ps, `pipe_clk` +1,060.0 ps, `utmi_clk` +9,130.0 ps; x1: +184.0, +1,112.7 and +9,257.1 ps; every crossing within its bound | no negative slack | `make sta` |
| Layouts under the constraints that bound every clock crossing, on this tree's RTL of each unit | `ltssm`, `dma_iso_end`, `dma_ring`, `dma_report`, `dma_error`, `dma_done`, `pbuf_poison`, `pbuf_alloc`, `pbuf_rport`, `pbuf_wport`, `arb_rr`, `epsch_stream_position`, `hs`, `dma_sctx`, `pbuf_outq`, `lfc`, `csr`, `pmu` and `dma_axi_rd` pass; `prot` misses WC setup by 392.9 ps; 10 units have no result on this tree (`doc/implementation.rst`, `doc/known_issues.rst`) | every unit passes | `make pnr` |
| Synthesized x2 netlist of this tree's RTL from X in Icarus | reset bench: every control output known and at its reset value after reset; `test_power_on` passes in 3,099 s | every control output known; the synthesized netlist passes one top-level test | `make netlist-test NETLIST_TESTS=test_power_on` |
| Top-level tests with one unit's synthesized netlist in place of its RTL, x1 build, Verilator from random flop values | `lrx` (this tree, the project's sequential cell models, seeds 1 and 2) passes `test_bulk_in_short`, `test_bulk_out_short` and `test_lbad_then_recovery`; on the earlier tree with the platform's flop models, seed 1, `ltssm`, `lfc`, `ltx`, `pmu`, `csr`, `prot`, `hs` and `lane` pass `test_bulk_in_short` and `test_bulk_out_short` (and `test_lbad_then_recovery` for the link units); `epsch`, `pbuf` and `dma` not synthesized alone; `make unit-netlist-equiv` undecided for `lrx` | the synthesized netlist passes one top-level test | `make unit-netlist-test` |
| `make ci` (`.ci/run`, no HOME) on this tree | 251 jobs passed, none failed, 5 waived or equivalent mutant rows; 26 minutes on eight cores shared with four layouts, 10,600 s of processor time, so a two-core run would take at least 88 minutes (estimated, not run) | under 75 minutes on two cores (missed) | `make ci` |
| Murphi models (not run again) | 4 runs pass, largest 1,838,800 states in 127 s | pass within five minutes | `make model` |

## Known issues

No test of the CI lists fails, and no run of the full lists made on this tree is known to fail, so
`dv/tests/known_failing.txt` is empty. The open sign-off items are the layouts: `prot` missed setup at WC by
392.9 ps on a path between two of its ports, not fixed yet; `ltx`, `lrx`, `lane`, `dma_axi_wr`, `dma_in`,
`dma_out`, `pbuf_inq`, `epsch_stream_seq`, `epsch_stream_table` and `pbuf_banks` have no layout result on this
tree's RTL. Also open are the `BLOCKS` layouts of `dma`, `pbuf` and `epsch`, a top-level test past the first
LFPS burst on the whole synthesized netlist, unit netlists but `lrx` run on an earlier tree, an equivalence
proof of any unit netlist, two cover points not hit, the CI time on two cores, and the seed sweep of the full
list.
The full list, with the reason for each line, is `doc/known_issues.rst`.
