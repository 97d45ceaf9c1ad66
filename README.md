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
| Compressor (per-subchannel codec, refresh runs across clocks) and store-qualify filters, four per subchannel | built |
| Trigger sequencer, 32 comparators, 16 states, counters, trigger in and out | built |
| Hot-row tables and top-k units, window dumps, report records and registers | built |
| AXI4 drain, 128 to 512 bits, memory ring in stop, trigger and FIFO modes | built |

Release 1.0 has every feature wired into `pd_top` and tested at the top
level, and the known-issues list holds no known data corruption or hang.
The boundary revision that followed it registered the interfaces between the
units: every output that another unit reads comes from a flip-flop of its
sender, record streams into the merger move by credits, and the packer forms
the SRAM banks and addresses (`doc/design.rst`, Interfaces between units). A
capture starts and ends by stamp, so a restart with the trace path backed up
and a software stop with every trace FIFO full lose no record without a gap.

This revision mends faults of the trace path seen at the ports of `pd_top`. A
command whose code is outside the command table is written behind an escape
in its raw record, the side queues keep exactly the records stamped from the
start's access clock on, a software trigger just after the start is taken,
and a hot-row dump streams a record a clock. Time loads are handled where the
commands arrive in time order: the trace FIFO marks the first command after
every load, so the codec compares no record with its queued loads, and the
codec's queue of pending loads, which only places a held refresh run ahead of
the next load, widens its last entry instead of overflowing while the trace
path is held. The side queue joins the time-load records to the triggers
ahead of time and moves them into its output register in the clock that the
skid gaps' bound passes them, so a load near a violating command no longer
delays its record. The checker keeps the time loads by clock in a window that spans the skid
buffer's longest wait, so the straddle flag is right however many loads
arrive while a command waits. A block end costs a record no clock of its
own: the packer places the padding, the next sync record and the records
behind it in the same clock, unless the ring ends or freezes capture at that
block start. The clock of `syn/pd_top.sdc` carries a setup and a hold
uncertainty and a transition, and thirteen units are laid out under it, all
passing, the trigger unit with its end-of-step table composed in groups. Both latency targets are met in every case that `make latency`
and `make trig-latency` measure, in the default and the maximum build, with
the codec on and off, also at block ends in the maximum build with the codec
on, where the packer may fill its whole window to place the 152-byte sync
record behind a block end.
Several timing targets stand in the
known-issues list with their best figures: the whole top misses 550 MHz,
several units alone miss it by ideal clocks and the whole checker also by the estimate, and the maximum build's sequencer
misses the clock by about 4.2 ns (Results and Known issues).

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
lint, elaboration and the proofs one after another beside the test stage,
and prints the time and status of each. The tools that run each step, and
their versions, are listed in `tools/README.rst`.

Each test runs once in `make test`: in Verilator, whose runs give the
coverage, or in the event simulator for the builds of `SIM_ONLY_TOPS` in
`dv/tests.mk`, whose Verilator models would compile the whole top-level
testbench again. `make test-both` runs every test in both simulators.
`make test` starts the Verilator builds first, and its summary gives the wall
and CPU seconds of each build and of each test. On a shared machine the CPU
seconds are the figure to compare. Long runs are listed in `dv/tests/long/`
and are not run in CI. `make test TEST_LISTS=dv/tests/long/NAME.list` runs
them, and `make test` holds a shorter form of most.

`make synth` synthesizes the default build, `make synth SYNTH_BUILD=NAME`
another build of `BUILDS` in the Makefile, and `make synth-unit UNIT_TOP=...`
one unit, through a wrapper in `syn/` where one fixes its parameters.
`make synth-boundaries` synthesizes the reduced build with every unit kept as
a module and lists the paths that cross from one unit into another in one
clock, with their slack, start and end points and the ports they pass.

`make pnr` runs outside CI. The default top has about 3 million cells, so
it is laid out unit by unit: each unit named in `UNITS` (`tools/pnr.mk`) is
synthesized alone, placed and routed by the stock OpenROAD-flow-scripts from
`syn/pnr/config.mk` and `syn/pd_top.sdc` (the same for every unit, slow
corner WC and fast corner BC), and its routed netlist is proved equal to its
RTL by the equivalence checker. A unit fails on an unrouted net, a DRC
violation of the router, negative setup or hold slack at either corner, a
missing figure (a clock margin of the SDC that was dropped is one), or any
answer of the equivalence checker but a proof. The
proof starts from one clock of reset with registers not paired one to one, so
it holds for runs that begin with a reset. `make pnr-equiv-change` proves a
copy of a routed netlist with one cell changed, to show that a difference is
found. `make pnr-xcheck` runs `top_random` with the codec on, on the
synthesized netlist of the reduced build (`make synth SYNTH_BUILD=reduced`)
with the kit's cell models, every register starting unknown.

## Builds

Every parameter of the specification is run at its minimum, default and
maximum in the top-level builds below. Each shipped build passes `make lint`
and `make elab`.

| Build | Parameters | Top-level tests (`dv/tests/top.list`) |
| --- | --- | --- |
| default (`pd_top`) | 2 subchannels, 2 ranks, 8 bank groups of 4, 48-bit time, 16 states, 32 comparators, k = 32, 256 KiB, AXI 256 bits, every unit | every `tb_top` and `tb_top_checker` test, in Verilator |
| minimum (`pd_top_min`) | 1 subchannel, 1 rank, 2 bank groups of 2, 48-bit time, 4 states, 4 comparators, k = 4, 64 KiB, AXI 128 bits, no codec, checker, statistics or AXI drain | `top_min_*`, `top_codec_min_random` |
| maximum (`pd_top_max`) | 8 subchannels, 16 ranks, 8 bank groups of 4, 64-bit time, 16 states, 32 comparators, k = 64, 1 MiB, AXI 512 bits, every unit | `top_max_*` |
| reduced (`pd_top_reduced`) | as the minimum, with the codec, checker, statistics and a 128-bit AXI drain | `top_reduced_*`, and the netlist test of `make pnr-xcheck` |
| default with 64-bit time (testbench only) | as the default, 64-bit time | `top_ts64_*`, `top_codec_ts64_*` |
| default with a 64 KiB buffer (testbench only) | as the default, 64 KiB | `top_buf64_*`, short runs that fill or wrap the ring |
| minimum with the AXI drain (`pd_top_min_axi`) | as the minimum, with a 128-bit AXI drain | `top_axi128_*` |
| default without one unit (`pd_top_no_codec`, `_no_checker`, `_no_stats`, `_no_axi`) | as the default, with the codec, the checker, the statistics or the AXI drain left out | `top_no_*`: the register map with the unit's registers reading zero, and a random test decoded |

The tests of every build but the default run in the event simulator. The
unit testbenches add their own extremes: `tb_checker_min`/`_max`,
`tb_merger_max`, `tb_topk_min`/`_max` (k = 4 and 64) and the buffers of
`tb_buffer` (64 KiB), `tb_buffer_256` and `tb_buffer_1024` (1 MiB).

## Results

Each row names the revision it was measured on: this revision, the boundary
revision before it, the release revision or an earlier one. The known-issues list gives the reason for every
miss.

### Function and latency

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lost records, 1,000,000 commands at minimum spacing, default build, on-chip, raw | none | 0 lost on this revision's RTL: five commands in every clock on both subchannels (top_stress_peak) lost 0 of 1,010,000 in 101,323 clocks, and legal traffic (top_stress_legal) 0 of 1,001,084 in 896,323 clocks, 46 laps of the buffer each (simulator) | `make test TEST_LISTS=dv/tests/long/top_stress.list TEST_TIMEOUT=7200 TEST_TOOLS=sim` |
| Lost records with the codec on, the same streams | none | 0 lost on the same revision: top_codec_stress_peak 0 of 1,010,000 in 109,554 clocks at 2.58:1, and top_codec_stress_legal 0 of 1,001,084 in 904,554 clocks at 2.20:1 (simulator). An earlier revision lost 1,270 of 110,000 in Verilator, which did not come back, and its cause was not found | `make test TEST_LISTS=dv/tests/long/top_stress.list TEST_TIMEOUT=7200 TEST_TOOLS=sim` |
| Compression against the 96-bit raw record over every byte written, default build: sequential reads with page hits, uniform random addresses | 3:1 and 1.8:1 | 6.86:1 and 2.38:1 (top_codec_compression_seq and _random). An idle stream of REFab at tREFI 17,160 CK: 22.67:1 on the coded bytes and 12.75:1 on the bytes written for one rank, 2.96:1 and 2.55:1 for two ranks issued in turn (top_codec_compression_refresh1 and _refresh2). Simulator, the same revision as the stress runs | `make compression TEST_TOOLS=sim` |
| Violation record in the trace after the slot that samples the later command | 16 clocks | Default build: 15 clocks with the codec off and 16 with it on: alone (top_viol_latency), with a command of the other subchannel in the tap clock (_other), with the sequencer armed to fire and record (_armed), on a branch of action word zero (_armed_zero) and on a branch that only records (_armed_record), with a system-time load swept from six clocks before to three or four after the later command (_load), with two such loads (_two_loads) and with one while rank 1 of both subchannels is busy (_load_traffic), and 16 for a refresh-run member's violation with the codec on, alone and with a load after it (top_codec_run_viol, top_codec_run_load). Maximum build: 16 with the codec off and on, alone and with a load swept the same way (top_max_viol_latency, top_max_codec_viol_latency, top_max_viol_latency_load, top_max_codec_viol_latency_load). With the violation records ending and opening trace blocks, 384 pairs with no other traffic and 1,280 pairs three times with rank 1 of both subchannels busy: 16 clocks with the codec on and 15 with it off (top_codec_viol_latency_block_end, _block_traffic to _3, top_viol_latency_block_end, _block_traffic), where the revision before gave 17 for 2 of 384 and 14 to 29 of 1,280 pairs, and in top_codec_viol_latency_load_traffic, 16 (17 before). Maximum build with the codec on and the records at block ends: 16 clocks for 384 pairs alone and 1,280 pairs with rank 1 of both subchannels busy (top_max_codec_viol_latency_block_end, top_max_codec_viol_latency_block_traffic), where the packer of the revision before gave 17 for 2 of the 384 pairs, each the first record of its block, and for 14 of the 1,280. Simulator, this revision | `make latency` |
| Trigger out after the matching command, after the command of a violation-event condition, and after trig_i (skid buffers empty) | 10 clocks | 10, 10 and 10 clocks, and 10 for the third of four violations in one clock (simulator, this revision), and 10 clocks with the sequencer armed in the latency tests | `make trig-latency` |
| Inexact events, worst-case stream, k = 32, victim banks of 8, one pair per clock | 0 | 0 of 100,000 pairs in the simulator (topk_worst, checked in every clock against the C model of the ordered buffer). The top-k RTL is the same in this revision | `make topk-inexact` |
| Long checker runs: references at the 2^24 - 1 CK horizon, a postponement report 16.8 million CK after its REFab, 1,000,000 legal commands against the reference model | pass | checker_horizon, checker_ref_horizon and checker_soak_long pass in the simulator on the boundary revision, whose checker is this revision's | `make test TEST_LISTS="dv/tests/long/checker_horizon.list dv/tests/long/checker_soak.list" TEST_TOOLS=sim` |

The long runs of the 256 KiB buffer (`dv/tests/long/top_buffer.list`: ring
wrap, stop mode filling the ring, and a trigger, each raw and coded) pass in
the simulator on the boundary revision, every command of the kept
blocks decoded once with no gap. CI runs the same tests on a 64 KiB buffer.

### Timing of the units alone

Each row is one run of `make synth-unit UNIT_TOP=<unit>` at 550 MHz (1818 ps)
at the ASAP7 slow corner, the unit's ports under the 30 percent port delay of
`syn/pd_top.sdc`. Slack is given by ideal clocks before repair and by the
synthesis estimate of the layout. Units that were laid out are in the layout
table below. The rows of pd_codec, pd_trace_fifo_qual, pd_side_queue_default,
pd_side_queue_max, pd_packer_default, pd_checker_reduced and pd_trigger are of this revision's RTL and were run under the clock
margins of `syn/pd_top.sdc`. The row of pd_regs_default is of the revision
before, whose register block this revision keeps, and the others are of the
boundary revision, whose RTL of those units did not change since. Those rows
were run before the SDC gained its clock margins, so each of their slacks by
ideal clocks would be about 60 ps lower under the setup uncertainty. Every
unit but the whole checker and the maximum build's trigger unit meets by the
estimate, and most miss by ideal clocks (known issues, target:*-timing).

| Unit | Flip-flops | Cells | Worst slack, ideal / estimate | Worst path |
| --- | --- | --- | --- | --- |
| pd_trigger (end-of-step table in three groups) | 59,676 | 467,169 | -351.4 ps / +64 ps | the sequencer's loop state (`u_seq.u_loop.state_q`) into its trigger bound (`u_seq.bound_q`) by ideal clocks, all 20 worst endpoints there, and the path walk (`u_path.exit_late_q` into `take_code_o`) by the estimate. The serial table of the revision before gave 392,219 cells, -237.2 ps and +6.6 ps |
| pd_trigger_max (41 positions a step, end-of-step table in blocks of six) | 195,179 | 3,916,519 | -4,181 ps / -3,565 ps | the path walk (`u_path.on_late_q` into `take_code_o`). The table itself is at -3,337 ps at clock 7 |
| pd_checker (both subchannels) | 105,905 | 926,218 | -762.1 ps / -463 ps | a lane's time at the input port through the drop queue's place compare and the barrier into the bank reference of a precharge or all-bank lane by ideal clocks, `released_i` into the same register by the estimate. Run on a form of the RAA tracker that read its decrement table by index, where the RTL selects the entry by an AND-OR |
| pd_checker_reduced (one subchannel, one rank) | 53,641 | 336,087 | -255.6 ps / +55.2 ps | the margin lanes (`u_margin_lanes.pair_q` into `rule_best_q`) by ideal clocks, the RAA tracker's refresh count through its adder chain into `raa_q` by the estimate. Runs that changed nothing on the tracker's input lanes have moved the ideal figure between -214.6 and -641.0 ps (doc/design.rst, pd_bank_tracker and pd_timing_checker) |
| pd_stats | 20,102 | 124,859 | -82 ps / +1 ps | the margin top-k unit's draining flags into its store by ideal clocks, the hot-row table of subchannel 0 (its occupancy into the head-hit register) by the estimate |
| pd_merger_default | not kept | 1,272,709 | -388.7 ps / +16.6 ps | a buffer's valid bit in the commands' node into the node's bound by ideal clocks, the root's selection base into the output register by the estimate |
| pd_codec | 9,394 | 69,848 | -147.6 ps / +59.6 ps | a first-stage record (`a_recs_q`) through the column adder chain into the head register (`head_recs_q`) by ideal clocks and by the estimate |
| pd_trace_fifo_qual (qualifier and trace FIFO of one subchannel) | 24,989 | 114,665 | -213.1 ps / +64.7 ps | the skid-gap send flag into the gap tracker's count (`skid_valid_q` into `u_skid_gap.count_q`) by ideal clocks, the lanes into the output register's marks (`head_marks_q`) by the estimate |
| pd_side_queue_default | 41,123 | 190,812 | -381.1 ps / +23.7 ps | the capture flag through a net of 42 loads left unbuffered into a violation queue's FIFO by ideal clocks, a violation input (`viol_i`) into the same FIFO by the estimate |
| pd_side_queue_max | 95,607 | 530,429 | -737.5 ps / +77.0 ps | a violation input (`viol_i`) through a net of 42 loads left unbuffered into a violation queue's FIFO by ideal clocks, the software trigger queue's read bank into the side bound register (`side_bound_q`) by the estimate |
| pd_packer_default | 12,365 | 120,257 | -303.4 ps / +51.5 ps | a record's valid bit through the end-offset sums and the block fit into the sync record's codec context by ideal clocks, into the place of a record past the block end by the estimate |
| pd_timebase | 327 | 1,404 | +245.0 ps / +291 ps | the clock counter's carry into its high half |
| pd_ingress | 13,075 | 64,435 | -149 ps / +11 ps | `stamp_ts_i`, under its port delay, into the phase timestamps (`phase_ts_q`) by ideal clocks, a skid buffer's write pointer into its ring by the estimate |
| pd_axi_drain_default (inputs no longer registered by the wrapper) | 4,124 | 15,602 | -189.9 ps / +16.7 ps | the B response at the bus port through the burst record into the sent-line count |
| pd_topk_k64 | 4,513 | 29,493 | +26 ps / +8 ps | the draining flags into the store |
| pd_regs_default (the unit-window requests registered once more by the wrapper) | 3,200 | 16,750 | +44.3 ps / +106.4 ps | the stamp's internal time through the time-offset subtraction into the read data by ideal clocks |

### Whole top

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Timing of the default build at 550 MHz, ASAP7 slow corner | no negative slack | 3,360,174 cells and 435,913 flip-flops, 1,443 CPU seconds and 11.9 GB at the peak with two threads, on the boundary revision's RTL but for an assertion and a comment, and not run on this revision. The clock is missed by 423 ps by the synthesis estimate of the layout, from the ingress's skid lanes into the checker's refresh tracker high bound, and by 748.3 ps by ideal clocks before repair, from the checker's drop queue into its lanes. Worst path into each unit by ideal clocks: checker -748.3 ps, trigger -645.9 ps (the path walk), merger -582.6 ps (the join node's bound), packer -439.8 ps (the chunk limit), statistics -420.4 ps (the hot-row top-k store), trace buffer -283.0 ps (the ring's ending flag), AXI drain -155.1 ps, ingress -141.3 ps, registers +147.8 ps, time base +153.6 ps, and no codec endpoint among them. The synthesis reported the clock out of reach, so other paths were not pushed below the worst. The release RTL missed by 982 ps by the estimate and 1,464 ps by ideal clocks, worst in the codec | `make synth` |
| Timing of the reduced build | no negative slack | Not run on this revision. On a revision of this work before the capture start by stamp and the merger leaves' new bounds: 1,244,684 cells and 212,163 flip-flops, 431 CPU seconds and 3.8 GB at the peak with two threads, -384.8 ps by ideal clocks before repair (a merger leaf's queue count into its queue) and -233.0 ps by the estimate (the sequencer's arm flags into its bound), with no codec endpoint among the 20 worst. The revision before gave -745.1 and -355.3 ps, both in the codec | `make synth SYNTH_BUILD=reduced` |
| Paths from one unit into another in one clock, reduced build with every unit kept in place | no path across units | On the boundary revision, not run on this one: 65 pairs of driving unit and end unit carry such paths, 4 of them with failing endpoints (6,071, counted once per pair): pd_ingress into pd_checker -253.2 ps (the skid lanes into the RAA tracker's sums), pd_regs into pd_merger -245.5 ps (CTRL through the trace path's choice of raw or coded records), pd_regs into pd_checker -171.5 ps and pd_trace_buffer into pd_side_queue -73.3 ps. Every failing path starts at a flip-flop of its sender. One pair still runs through a third unit, the trace path's stop gate through the qualifier into the trace FIFO (905 endpoints, all passing). 1,287,069 cells, 2,384 CPU seconds and 5.0 GB at the peak. On the release RTL, 74 pairs with 33 failing, the worst -1,134 ps | `make synth-boundaries` |
| Synthesized netlist of the reduced build from unknown values | every control output known after reset, one test passing | top_random with the codec on passed in the simulator on the reduced build's netlist of an earlier revision (not run on this revision's netlist), every register starting unknown: 4,605 of 4,605 commands decoded from the monitor and from the buffer, and trig_o, irq_o, the APB response and the AXI valid and ready lines known at every clock edge from the first one in reset (4 clocks of reset) | `make pnr-xcheck` after `make synth SYNTH_BUILD=reduced` |

### Layouts

Each unit is laid out alone at 550 MHz at the WC and BC corners by `make pnr
UNITS=<unit>`. The targets are every net routed, no DRC violation of the
router, no negative setup or hold slack at either corner and the routed
netlist proved equal to its RTL.

The clock of `syn/pd_top.sdc` carries a setup uncertainty of 60 ps, a hold
uncertainty of 25 ps and, for the steps before the clock tree is built, a
transition of 40 ps. Every slack in the table is what remains after the
uncertainty.

| Unit | RTL and SDC | Cells | Nets, all routed | DRC | Setup slack WC / BC | Hold slack WC / BC | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- |
| pd_timebase | this revision, SDC with margins | 1,876 | 1,927 | 0 | +378.5 / +1,057.6 ps | +19.4 / +9.9 ps | proved |
| pd_axi_drain_default (inputs not registered by the wrapper) | this revision, SDC with margins | 19,447 | 20,143 | 0 | +202.0 / +751.4 ps | +40.3 / +10.7 ps | proved |
| pd_topk_k64 | this revision, SDC with margins | 36,380 | 36,440 | 0 | +188.1 / +857.5 ps | +50.4 / +10.6 ps | proved |
| pd_ingress (both subchannels) | this revision, SDC with margins | 79,652 | 80,336 | 0 | +176.9 / +717.6 ps | +59.0 / +12.8 ps | proved |
| pd_regs_default (the register block, its unit-window requests registered once more by the wrapper, on a 200 um die) | this revision, SDC with margins | 28,418 | 34,511 | 0 | +241.5 / +448.0 ps | +44.0 / +8.3 ps | proved |
| pd_packer_default (inputs not registered by the wrapper, the setup repair aimed 30 ps past zero) | this revision, SDC with margins | 190,535 | 196,992 | 0 | +54.3 / +670.0 ps | +50.0 / +6.6 ps | proved |
| pd_merge_viol_default (the merger's node that joins the violations of both subchannels, with the buffer that it writes in the node above, the leaves' batches and that buffer's pops, frees and read offsets registered by the wrapper) | this revision, SDC with margins | 167,892 | 169,651 | 0 | +56.6 / +587.6 ps | +15.4 / +13.1 ps | proved |
| pd_codec (one subchannel, the setup repair aimed 30 ps past zero) | this revision, SDC with margins | 93,838 | 95,686 | 0 | +86.3 / +688.9 ps | +46.0 / +9.6 ps | proved |
| pd_checker_reduced (one subchannel, one rank, the default eight bank groups of four, inputs registered by the wrapper, the setup repair aimed 30 ps and the hold repair 10 ps past zero) | this revision, SDC with margins | 453,729 | 467,135 | 0 | +55.6 / +656.3 ps | +44.6 / +6.8 ps | proved |
| pd_checker_reduced, the setup repair aimed 30 ps past zero, fails hold at BC | this revision, SDC with margins | 439,883 | 453,285 | 0 | +84.8 / +680.2 ps | +23.8 / -5.1 ps | not run |
| pd_checker_reduced, the setup repair aimed 30 ps past zero | the revision before the postponement reports' stamp line, SDC with margins | 435,504 | 449,457 | 0 | +39.8 / +693.5 ps | +26.4 / +2.3 ps | proved |
| pd_checker_reduced, on the stock repair settings, fails setup at WC on the reset's recovery check | the revision before the postponement reports' stamp line, SDC with margins | 452,172 | 465,586 | 0 | -19.9 / +640.0 ps (+15.8 ps at WC between clocked registers) | +34.2 / +4.3 ps | not run |
| pd_side_queue_default (ports not registered by the wrapper, the setup repair aimed 60 ps past zero) | this revision, SDC with margins | 287,925 | 294,261 | 0 | +35.6 / +679.1 ps | +29.3 / +1.1 ps | proved |
| pd_stats (hot-row tables and both top-k units) | this revision, SDC with margins | 141,685 | 142,237 | 0 | +103.8 / +517.0 ps | +46.3 / +7.5 ps | proved |
| pd_trace_fifo_qual (the qualifier and trace FIFO of subchannel 0) | this revision, SDC with margins | 140,470 | 141,818 | 0 | +90.9 / +676.0 ps | +48.1 / +8.2 ps | proved |
| pd_trigger (end-of-step table in three groups, the setup repair aimed 20 ps and the hold repair 10 ps past zero) | this revision, SDC with margins | 639,724 | 644,663 | 0 | +11.0 / +701.9 ps | +42.5 / +6.7 ps | proved |
| pd_trigger (serial end-of-step table, the same settings), fails setup at WC | the revision before the grouped table, SDC with margins | 549,279 | 554,245 | 0 | -391.7 / +567.1 ps | +31.2 / +7.1 ps | proved |

On the revision before, the packer's first layout under the margins, on the
stock repair settings,
missed setup at WC by 23.7 ps (-129.0 ps in total) from a record input, on a
path that hold repair had padded with twelve buffers for the early side of
the same inputs. It routed with no DRC and was proved equal. Its second layout aimed the setup repair 30 ps past zero (`syn/pnr/config.mk`) and
passed. The packer of this revision, in the table, passed on its first
layout with that setting. The side queue's inputs are padded for hold the same
way. Its layout with the repair aimed 30 ps past zero missed setup at WC by
7.5 ps (-28.2 ps in total), from `viol_i` into a violation queue's bank FIFO
through 15 hold buffers, and its second, in the table, aims 60 ps past zero.

The trigger unit's first layout with the serial end-of-step table, on the stock settings, missed setup at WC
by 537.4 ps (-620,073.3 ps in total) from the sequencer's next-state flags
(`u_seq.next_hot_q`) into the end-of-step table's result register
(`u_seq.u_table.result_o`), hold at BC by 0.1 ps and the reset's recovery
check into `u_seq.u_loop.used_q` by 46.3 ps. Its second, in the table, meets
hold and recovery but misses setup at WC by 391.7 ps (-376,267.4 ps in
total) inside the serial end-of-step table (`u_seq.u_table.g_serial.late_q`
into `u_seq.u_table.result_o`). The table of this revision composes the
positions in three groups with one selection between them at clock 8, and
an intermediate form that chained those selections missed setup at WC by
8.9 ps. In the passing layout the path walk into `take_code_o` is the worst
path at WC (+11.0 ps).

The trace buffer with its 32 fakeram7_256x256 macros (`pd_trace_buffer_default`) failed twice on the release RTL: on a 378
by 394 um die its clock tree latency of 410 to 588 ps, which the port delays
of `syn/pd_top.sdc` do not include, left its port paths at -334 ps setup and
-446 ps hold, and global routing stopped over capacity. The merger's fused
join node with the root's buffer (`pd_merge_join_default`, 295,933 cells,
release RTL) missed after placement by 699 ps on its read port and 340 ps on
the fused selection, whose path runs between registers of the RTL. The whole
merger (1,096,432 cells) and the reduced top (983,457 cells) are too large to
lay out whole on this flow in reasonable time. Each is a line of
`pnr:units-not-laid-out` in the known issues.

### Checks

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Formal proofs at small sizes (`doc/test_plan.rst`, Formal proofs) | every proof complete or to its stated depth | 17 checks pass: pd_fifo, the merge pair and the AXI drain's limits proved complete, the merge node, with nodes and with leaves below it, to 9 clocks, the AXI W beats to 20 clocks and the ingress to 5 clocks, with their cover checks and a random run of each harness in the simulator (33 s in the clean-clone run of this revision) | `make formal` |
| Lines and branch points of `rtl/` hit by the Verilator tests of `make test`, and hits on every cover point | 90%, 90%, every point hit | 7,742 of 7,931 lines (97.6%) and 2,437 of 2,538 branch points (96.0%) over 284 Verilator runs of the clean-clone run of this revision, no exclusion, and all 49 cover points hit. The four listed tests that fail in Verilator (top_codec_loads_held_b_1 to _3 and top_loads_held_b_1) leave no data | `make coverage` |
| Deliberate test bugs (mutants) of `dv/mutants/mutants.tsv` killed by their tests | every row killed, or proved equivalent, at most two waived with their reasons | 59 of 61 pass in the clean-clone run of this revision (369 s): 57 killed, m065 and m083 proved equivalent by `dv/mutants/equiv.sh` in the same run (m065 on the trigger table's serial form), and m069 and m070 survive and are waived with their reasons (known issue mutants:new-units) | `make mutants` |
| CI time, clean clone | half an hour with coverage and formal | About 33 minutes for the clean-clone run of this revision, the package install included: test 1,605 s (375 of 379 tests passing, the other four failing in Verilator and listed known issues), coverage 7 s and mutants 369 s in turn, and lint 911 s, elab 119 s and formal 33 s beside the test stage. The half-hour aim is missed (known issue ci:time) | `bash .ci/run` |

The unit and top-level tests, their state and the review findings they cover
are listed in `doc/test_plan.rst` and `doc/design_review.rst`.

## Known issues

Every known issue, a failing test, a missed or unmeasured target or a feature
not yet built, is a line of `dv/tests/known_issues.list` with its reason.
