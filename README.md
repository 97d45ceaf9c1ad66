# Perdido-DTC

Perdido-DTC is a DDR5 command-trace instrument that sits inside a memory
controller beside one channel's DFI interface. It captures every command that
the scheduler issues on one to eight subchannels with a CK-phase timestamp,
checks each against per-bank DDR5 timing rules, ranks timing margins and hot
rows, triggers on programmable sequences, compresses the trace and writes it
into a 256 KiB on-chip ring that software reads over APB4, or through that
buffer into a ring in system memory over AXI4. It never stalls the
scheduler. The RTL is SystemVerilog for a single 550 MHz clock domain on
ASAP7.

```
 tap slots, 8 per subchannel per clock
   |
 pd_ingress (stamp, skid buffer, 5 lanes) --+--> pd_bank_tracker --> pd_timing_checker
   |                                        |                           |
 pd_timebase (time offset, loads)           +--> pd_trigger <-----------+ violations
                                            |      | trig_o, trigger    |
                                            +--> pd_stats (hot rows, top-k) <--+ margins
                                            v      |                  |
       pd_qualifier --> pd_trace_fifo --> pd_codec --> pd_merger <----+
                                                          |
                              pd_packer (512-bit lines, 4 KiB blocks with sync)
                                                          |
                         APB4 <--> pd_regs <--> pd_trace_buffer (16 SRAM banks)
                                                          |
                                                    pd_axi_drain --> AXI4 memory ring
```

## Features

| Feature | State |
| --- | --- |
| Capture of every issued command, 1 to 8 subchannels, CK-phase timestamps, system-time loads | built |
| Five record lanes per subchannel behind a 32-entry skid buffer, counted gap records | built |
| Bank state tracker and timing checker, 43 rules, one record per violating pair | built |
| Per-rule violation counters and minimum margins | built |
| Raw 96-bit trace records, sync record every 4 KiB, time-ordered merge | built |
| On-chip ring, stop and trigger modes, pre-trigger depth, APB line readout | built |
| Compressor (per-subchannel codec) and store-qualify filters, four per subchannel | built |
| Trigger sequencer, 32 comparators, 16 states, counters, trigger in and out | built; the sequencer loop misses the clock period (see known issues) |
| Hot-row tables and top-k units, window dumps, report records and registers | built |
| AXI4 drain, 128 to 512 bits, memory ring in stop, trigger and FIFO modes | built |

The specification is in `doc/interface.rst`, the microarchitecture in
`doc/design.rst` and the review findings in `doc/design_review.rst`. Software
uses `sw/pd_regs.h`.

## Build and test

The test command is `make test`. `make coverage` then gives the line and
branch coverage of `rtl/` and the hits of every cover point over that run's
Verilator tests (`doc/test_plan.rst`, Coverage). `make lint`, `make elab`,
`make formal` and `make mutants` (the rows of `dv/mutants/mutants.tsv` whose
units pass their own tests, run against those tests) complete the
per-landing checks. `bash .ci/run` installs what it needs and runs all six,
with lint, elaboration and the proofs beside the test stage at a lower
priority, and prints the time and status of each. `make synth` synthesizes the default
build and `make synth-unit UNIT_TOP=...` one unit. Long runs are listed in
`dv/tests/long/` and are not run in CI. The Builds section and `doc/test_plan.rst`
say which simulator runs each test. The tools that run
each step, and their versions, are listed in `tools/README.rst`.

`make pnr` runs outside CI. The default top has about 3.3 million cells, so
it is laid out unit by unit: each unit named in `UNITS` is synthesized alone,
placed and routed by the stock OpenROAD-flow-scripts from `syn/pnr/config.mk`
and `syn/pd_top.sdc` (the same for every unit, slow corner WC and fast corner
BC), and its routed netlist is proved equal to its RTL by the equivalence
checker. The default `UNITS` are `pd_timebase`, `pd_axi_drain_default`,
`pd_codec` (one subchannel's codec), `pd_topk_k64` (one top-k unit at k = 64),
`pd_packer_default` and `pd_ingress`, each taken whole at the default build.
The codec, the packer and the ingress are over 40,000 cells and pass at that
size. The packer's size
follows the twelve-record merger output of `pd_pkg`, which no configuration
reduces. A unit fails on an unrouted net, a DRC violation of the router,
negative setup or hold slack at either corner, a missing figure, or any
answer of the equivalence checker but a proof. `make pnr-xcheck` runs
`top_random` with the codec on, on the synthesized netlist of the reduced
build (`make synth SYNTH_BUILD=reduced`) with the kit's cell models, every
register starting unknown.

`make test` starts the Verilator builds first, the one with the most tests
first, and its summary gives the wall and CPU seconds of each build and of
each test in each simulator. On a shared machine the CPU seconds are the
figure to compare.

## Builds

Every parameter of the specification is run at its minimum, default and
maximum in the top-level builds below. Each shipped build passes `make lint`
and `make elab`. The tests of every build but the default run in the
simulator alone (`SIM_ONLY_TOPS` in `dv/tests.mk`).

| Build | Parameters | Top-level tests (`dv/tests/top.list`) |
| --- | --- | --- |
| default (`pd_top`) | 2 subchannels, 2 ranks, 8 bank groups of 4, 48-bit time, 16 states, 32 comparators, k = 32, 256 KiB, AXI 256 bits, every unit | every `tb_top` and `tb_top_checker` test, in both simulators |
| minimum (`pd_top_min`) | 1 subchannel, 1 rank, 2 bank groups of 2, 48-bit time, 4 states, 4 comparators, k = 4, 64 KiB, AXI 128 bits, no codec, checker, statistics or AXI drain | `top_min_*`, `top_codec_min_random` |
| maximum (`pd_top_max`) | 8 subchannels, 16 ranks, 8 bank groups of 4, 64-bit time, 16 states, 32 comparators, k = 64, 1 MiB, AXI 512 bits, every unit | `top_max_*`, `top_max_axi_drain` |
| default with 64-bit time (testbench only) | as the default, 64-bit time | `top_ts64_*`, `top_codec_ts64_*` |
| minimum with the AXI drain (`pd_top_min_axi`) | as the minimum, with a 128-bit AXI drain | `top_axi128_*` |
| default without one unit (`pd_top_no_codec`, `_no_checker`, `_no_stats`, `_no_axi`) | as the default, with the codec, the checker, the statistics or the AXI drain left out | `top_no_*`: the register map with the unit's registers reading zero, and a random test decoded |

The unit testbenches add their own extremes: `tb_checker_min`/`_max`,
`tb_ingress_min`/`_max`, `tb_merger_max`, `tb_topk_min`/`_max` (k = 4 and
64) and the buffers of `tb_buffer` (64 KiB), `tb_buffer_256` and
`tb_buffer_1024` (1 MiB).

## Results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lost records, 1,000,000 commands at minimum spacing, default build, on-chip, raw | none | five commands in every clock on both subchannels (top_stress_peak): 0 of 1,010,000 in the simulator; legal traffic: 0 of 1,000,292 in the simulator and 0 of 1,000,171 in Verilator on an earlier revision | `make test TEST_LISTS=dv/tests/long/top_stress.list TEST_TIMEOUT=7200` |
| Lost records with the codec on, default build, on-chip | none | five commands in every clock on both subchannels (top_codec_stress_peak): 0 of 1,010,000 in the simulator; an earlier revision lost 1,270 of 110,000 in Verilator, which was not run again (known issue target:codec-peak-load) | `make test TEST_LISTS=dv/tests/long/top_stress.list TEST_TIMEOUT=7200` |
| Compression against the 96-bit raw record over every byte written, sequential reads with page hits and uniform random addresses, default build | 3:1 and 1.8:1 | 6.86:1 and 2.38:1 in the simulator (tests top_codec_compression_seq and top_codec_compression_random) | `make compression` |
| Trigger out after the matching command, and after the command of a violation-event condition (skid buffers empty) | 10 clocks | 7 and 7 clocks (trig_i: 7, the third of four violations in one clock: 7) in the simulator | `make trig-latency` |
| Timing of pd_trigger alone, default build, 550 MHz (1818 ps), ASAP7 slow corner | no negative slack | worst slack -1091 ps (ideal clocks, before repair), from the step's arming flag to trig_o and the taken branches' actions, 22,638 flip-flops, 286,271 cells, with the first exits of each position found ahead of the walk; earlier loops gave -1653, -1952, -5623 and -6727 ps | `make synth-unit UNIT_TOP=pd_trigger` |
| Violation record in the trace after the slot | 16 clocks | 18 clocks in the simulator (top_viol_latency) | `make latency` |
| Inexact events, worst-case stream, k = 32, victim banks of 8, one pair per clock | 0 | 0 of 100,000 pairs in the simulator and in Verilator (topk_worst, checked in every clock against the C model of the ordered buffer) | `make topk-inexact` |
| Timing of pd_topk alone, k = 64, hot-row pair, 550 MHz, ASAP7 slow corner | no negative slack | +26 ps worst slack after synthesis, 4,513 flip-flops (layout below) | `make synth-unit UNIT_TOP=pd_topk_k64` |
| Timing of pd_codec alone, default build, 550 MHz, ASAP7 slow corner | no negative slack | worst slack -152 ps (ideal clocks, before repair; +28 ps by the synthesis estimate of the layout), from -120 ps before the skid-gap marks | `make synth-unit UNIT_TOP=pd_codec` |
| Timing of pd_packer alone, default build, 550 MHz, ASAP7 slow corner | no negative slack | +19 ps worst slack (inputs registered by the wrapper) | `make synth-unit UNIT_TOP=pd_packer_default` |
| Timing of pd_axi_drain alone, default build, 550 MHz, ASAP7 slow corner | no negative slack | +29 ps worst slack (ideal clocks, before repair), 10,415 cells | `make synth-unit UNIT_TOP=pd_axi_drain_default` |
| Flip-flops and timing of pd_checker alone (both subchannels), default build, ASAP7 slow corner | no negative slack | 105,739 flip-flops and 1,004,316 cells, against 141,911 and 1,139,622 before the tracker kept reduced-width stamps (bank tables 48,384 to 19,456 flip-flops, rank tables 14,286 to 6,286); worst slack -988 ps from drop_i through the tracker (ports under a 30% input delay). After the tracker passed stamps to the rule evaluation and the drop queue became a shift register: 102,283 flip-flops, 871,283 cells, worst slack -949 ps in the refresh tracker's walk over the lanes. With the drop queue applying every due drop in its clock: 101,001 flip-flops, worst slack -1090 ps by ideal clocks and -426 ps by the synthesis estimate of the layout, from released_i and lanes_i through the refresh tracker's walk | `make synth-unit UNIT_TOP=pd_checker` |
| Layout of pd_timebase alone, default build, 550 MHz, ASAP7 WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | 2,070 cells, 2,155 nets all routed, 0 DRC; worst setup slack +128.9 ps (WC) and +710.2 ps (BC), worst hold slack +44.2 ps and +34.6 ps | `make pnr UNITS=pd_timebase` |
| Layout of pd_axi_drain alone, default build (inputs registered by the wrapper), 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 13,951 cells, 14,642 nets all routed, 0 DRC; worst setup slack +107.3 ps (WC) and +689.4 ps (BC), worst hold slack +41.1 ps and +33.7 ps | `make pnr UNITS=pd_axi_drain_default` |
| Layout of pd_packer alone, default build (inputs registered by the wrapper), 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 178,046 cells, 182,206 nets all routed, 0 DRC; worst setup slack +311.3 ps (WC) and +772.0 ps (BC), worst hold slack +60.1 ps and +22.4 ps | `make pnr UNITS=pd_packer_default` |
| Layout of pd_codec alone, default build, 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 57,123 cells (45,026 after synthesis, worst slack -152 ps by ideal clocks before repair), 58,970 nets all routed, 0 DRC; worst setup slack +73.8 ps (WC) and +477.1 ps (BC), worst hold slack +37.5 ps and +29.6 ps | `make pnr UNITS=pd_codec` |
| Layout of pd_topk alone, k = 64, 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 35,450 cells (29,493 after synthesis), 35,510 nets all routed, 0 DRC; worst setup slack +231.8 ps (WC) and +1,004.6 ps (BC), worst hold slack +70.5 ps and +30.0 ps | `make pnr UNITS=pd_topk_k64` |
| Layout of pd_ingress alone (both subchannels), default build, 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 75,171 cells (62,839 after synthesis, worst slack -141 ps by ideal clocks before repair), 75,853 nets all routed, 0 DRC; worst setup slack +339.6 ps (WC) and +819.5 ps (BC), worst hold slack +56.1 ps and +37.4 ps | `make pnr UNITS=pd_ingress` |
| Layout of pd_stats alone, default build, 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack, routed netlist proved equal to its RTL | 141,701 cells (124,614 after synthesis, worst slack -89 ps by ideal clocks before repair), 142,252 nets all routed, 0 DRC; worst setup slack +99.8 ps (WC) and +414.7 ps (BC), worst hold slack +70.7 ps and +27.0 ps; proved equal (from one clock of reset, registers not paired one to one) | `make pnr UNITS=pd_stats` |
| Layout of pd_checker alone, cut to one subchannel of one rank with the default eight bank groups of four banks (wrapper pd_checker_reduced, inputs registered by the wrapper), 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack, routed netlist proved equal to its RTL | 428,411 cells (316,441 and 51,618 flip-flops after synthesis, worst slack -384 ps by ideal clocks before repair, from the tracker's lane stage into the RAA counters), 436,634 nets all routed, 0 DRC; worst setup slack +32.6 ps (WC, reset recovery at a bank-table register, +61.6 ps on the worst data path into the tracker's lane stage) and +703.1 ps (BC), worst hold slack +38.8 ps and +17.6 ps; equivalence not proved, the checker gave no answer within its 1,800 s budget (exit 2), so the unit fails | `make pnr UNITS=pd_checker_reduced` |
| Layout of the merger's fused node that joins the violations to the side leaf, with the root's buffer that it writes (`syn/pd_merge_join_default.sv`), default build, 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | Not met. 295,933 cells and 32,953 flip-flops after synthesis, worst slack -485 ps by ideal clocks before repair and -112 ps by the synthesis estimate of the layout. After placement (placement parasitics, ideal clocks, before timing repair) the read port missed by 699 ps from read_offset_i through the buffer's indexed read to read_recs_o, with 60 percent of the period taken by the port delays, and the fused selection missed by 340 ps from the node's buffer keys into the root buffer's store. Timing repair after the clock tree brought the worst slack from -781 ps to -522 ps in 30 passes with over 20,000 endpoints failing, and the run was stopped there, so there are no routing, corner or equivalence figures | `make pnr UNITS=pd_merge_join_default` |
| Layout of pd_trace_buffer alone with its 32 fakeram7_256x256 macros, default build (inputs registered by the wrapper), 550 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | Not met. 39,932 cells and 5,417 flip-flops after synthesis, worst slack -134 ps by ideal clocks before repair, from the pre-trigger pointer to the freeze block. The macros are placed by `syn/pnr/pd_trace_buffer_default_macros.tcl` on a 378 by 394 um die (66 percent of the core taken). The clock tree has 5,449 sinks in 12 levels and a latency of 410 to 588 ps at WC, which the port delays of `syn/pd_top.sdc` do not include. After timing repair behind the clock tree the worst setup slack is -334 ps at WC, from the staged-line bank register through the 16-way read selection to stage_data_o (-270 ps from u_ring.armed_q to stage_grant_o), and +191 ps at BC. The worst hold slack is -446 ps at WC and -252 ps at BC, from the input ports to the wrapper's registers, after hold repair stopped at its limit of 17,684 buffers with 2,388 endpoints failing. Paths between registers and macros meet both (setup +53 ps at WC, hold +25 ps at BC). These slacks are by placement parasitics on the flow's clock-tree result. Global routing stopped over capacity after 18 minutes, with about 1.05 million tracks of overflow and 60 percent of the die over what detailed routing can fill (up to 287 percent). The write data of the packer's four lines and of the waiting write (2,560 bits) reach every one of the 16 banks. There are no routing, DRC or equivalence figures | `make pnr UNITS=pd_trace_buffer_default` |
| Routed netlist against its RTL, each unit laid out | proved equal | pd_timebase, pd_axi_drain_default, pd_codec, pd_topk_k64, pd_packer_default and pd_ingress proved equal (from one clock of reset, registers not paired one to one) | `make pnr` |
| Timing of the reduced build at 550 MHz, ASAP7 slow corner | no negative slack | 982,583 cells and 177,689 flip-flops on the RTL of the netlist test, against 1,596,410 cells on the earlier revision. Worst slack -1,191 ps by ideal clocks before repair, in the codec from the held-run register to the head records, and -1,138 ps in the refresh tracker from the skid buffer's lanes to its deadlines. The clock is missed by 839 ps by the synthesis estimate of the layout, on the same codec path. 560 CPU seconds and 3.2 GB at the peak with two threads | `make synth SYNTH_BUILD=reduced` |
| Synthesized netlist of the reduced build from unknown values | every control output known after reset, one test passing | top_random with the codec on passes on the netlist of the reduced build in the simulator, every register starting unknown: 4,605 of 4,605 commands decoded from the monitor and from the buffer, and trig_o, irq_o, the APB response and the AXI valid and ready lines known at every clock edge from the first one in reset. The RTL was that of the merged sequencer, tracker, merger, hot-row and codec changes (refresh runs across clocks), before any later codec or trigger change. An earlier revision passed the same test | `make pnr-xcheck` after `make synth SYNTH_BUILD=reduced` |
| Timing of the default build at 550 MHz, ASAP7 slow corner | no negative slack | 3,330,194 cells and 417,774 flip-flops (the AXI drain and the faster tracker included); the clock is missed by 1,165 ps by the synthesis estimate of the layout, on the sequencer loop. Worst path into each unit by ideal clocks before repair: sequencer -2,196 ps, tracker -1,187 ps (refresh bounds), codec -1,086 ps, hot-row table -1,071 ps, trace buffer -823 ps and AXI drain -802 ps (both from the packer's line position), packer -611 ps, ingress -282 ps, registers -263 ps, time base +52 ps. The first run, without the drain, missed by 1,143 ps (tracker -1,398 ps) | `make synth` |
| Formal proofs at small sizes (`doc/test_plan.rst`, Formal proofs) | every proof complete or to its stated depth | 12 checks pass: pd_fifo, the merge pair and the AXI drain's limits proved complete, the AXI W beats to 20 clocks and the ingress to 5 clocks, with random runs of each harness in the simulator | `make formal` |
| Lines and branch points of `rtl/` hit by the Verilator tests of `make test`, and hits on every cover point | 90%, 90%, every point hit | 5,660 of 5,775 lines (98.0%) and 1,764 of 1,839 branch points (95.9%) over 172 Verilator runs, no exclusion; 40 of 41 cover points hit, cp_viol_late not (known issue), in a clean-clone CI run of an earlier revision in which the maximum checker build still ran in Verilator | `make coverage` |
| CI time, clean clone | half an hour with coverage and formal | about 69 minutes, every stage passing (test 3,972 s, coverage 7 s, mutants 161 s; lint 1,698 s, elab 610 s and formal 66 s beside the test stage), on an earlier revision whose test stage waited on the maximum checker build; the later changes to the Verilator builds were not measured in a full run (known issue ci:time) | `bash .ci/run` |

The unit and top-level tests, their state and the review findings they cover
are listed in `doc/test_plan.rst` and `doc/design_review.rst`.

## Known issues

Every known issue, a failing test, a missed or unmeasured target or a feature
not yet built, is a line of `dv/tests/known_issues.list` with its reason.
