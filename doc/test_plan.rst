Test plan
=========

The testbench is SystemVerilog with a C reference model over DPI. The model
holds the bank states and timing rules (``dv/model/pd_timing_model.c``), the
trace decoder (``dv/model/pd_trace_model.c``), the trigger sequencer
(``dv/model/pd_trigger_model.c``), the top-k unit with its exact top-k
(``dv/model/pd_topk_model.c``) and the space-saving hot-row table
(``dv/model/pd_hotrow_model.c``). The coded command records have an encoder
and decoder of their own (``dv/model/pd_codec_model.c``) that the trace
decoder calls. Traffic comes from a host
scheduler model (``dv/tb/pd_host_sched.sv``) that issues legal commands at the
programmed minimum spacings and injects violations. A monitor on the packer's
closed lines feeds the decoder, so runs longer than the ring are checked whole.
Every test is listed in ``dv/tests/*.list`` and runs on a fixed seed with
assertions on. ``make test``, which CI runs, takes each test through one
simulator. Tests of the tops in ``SIM_ONLY_TOPS`` (``dv/tests.mk``) run in the
event simulator: the top builds other than ``tb_top`` and ``tb_top_checker``,
because each of their Verilator models is another full compile of the
top-level testbench, and the maximum checker build, whose model takes longer
to build than the rest of the test stage. Every other test runs in Verilator,
whose runs give the coverage, on one model for each top and file list.
``make test-both`` runs every test in both simulators, those tops included,
and is not part of CI. Long runs are listed in ``dv/tests/long/`` and run
outside CI, each with a shorter form in CI (section Long runs).

Invariants
----------

The scoreboards check three invariants on every top-level test.

* The decoder recovers every tap command exactly once, in order and with its
  exact timestamp, or a gap record counts it.
* Checker reports equal the model's, with none on legal traffic.
* The top-k report equals the model's exact top-k whenever it is not flagged
  inexact (``pd_topk`` alone, in ``dv/tb/tb_topk.sv``, and both units at the
  top level in the top_stats tests).

Cases
-----

The test names are those of the list files.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Case
     - Test
     - State
   * - Random legal traffic on both subchannels
     - top_legal, top_random_1, top_random_2
     - CI
   * - Both subchannels issuing in the same phase
     - top_same_phase
     - CI
   * - Bursts of five to eight one-CK commands in one clock
     - top_bursts, top_same_phase
     - CI
   * - Commands of a code outside the command table (0 and 17 to 31), one in sixteen, written behind the escape in raw records and seen with their own code by the filters
     - merger_random, qualifier_random_1, qualifier_random_2, test_trace_model (make cmodel-test)
     - CI
   * - Sustained overload producing counted gaps
     - top_overload, top_max_overload, merger_overflow
     - CI
   * - Timestamp wrap between resync points (48-bit, and low 48 bits of a 64-bit build)
     - top_ts_wrap, top_ts64_wrap
     - CI
   * - System-time loads, one in the clock of a command
     - top_time_load
     - CI
   * - Ring wrap, stop when full, trigger with pre-trigger depth
     - top_min_ring_wrap, top_min_stop_full, top_min_trigger, top_buf64_codec_*, buffer_trigger_1, buffer_settle_1;
       top_ring_wrap, top_stop_full, top_trigger on the 256 KiB buffer
     - CI, simulator for the top-level tests; the 256 KiB forms in dv/tests/long
   * - Block ends inside a bundle: sparse bundles of mixed lengths end a block every few hundred clocks with the codec context in every sync record, triggers fall near block ends and on the pre-trigger edge, and every capture ends at its last block or freezes. Every bundle must leave the packer within the clocks that three lines a clock give its bytes, padding and sync records included, except while the freeze point is open after the trigger record
     - buffer_cross_1, buffer_cross_2; the same clock check in every tb_buffer test
     - CI, simulator
   * - Software trigger on the last phase slot of a clock while the ring wraps
     - top_min_trigger, top_buf64_codec_trigger; top_trigger
     - CI, simulator; top_trigger in dv/tests/long
   * - APB readout of a frozen buffer decoded from its oldest block
     - top_min_trigger, top_min_ring_wrap; top_trigger, top_ring_wrap
     - CI, simulator; the 256 KiB forms in dv/tests/long
   * - Block ends in the stop mode on chip. Dense traffic of every record kind fills the 64 KiB ring while records keep coming, raw and coded, with one block end aimed at each of a skid gap, a time load, a violation and a sequencer record. Raw traffic planned before the capture puts the software trigger record at the last block's end, filling it exactly, followed by a time load that does not fit, or opening the block after the last, where it is discarded and TRIG_COUNT and TRIG_LINE keep their values. RECORDS, BLOCK_SEQ, WRITE_LINE and OLDEST_LINE are checked, and the whole buffer against the packer's lines. Every test of these block-end rows logs each block end with the clock of the end and the clocks of the ending block's last record and of the next block's sync and first record
     - top_blocks_stop, top_blocks_stop_codec
     - CI, simulator
   * - Block ends in the trigger mode, with raw traffic planned before each capture. The trigger record fills a block exactly, opens one, or is followed by a time load that does not fit, with PRETRIG_DEPTH zero or beyond the ring, and the pre-trigger record is a block's last record or the next block's first, in reach or just out of it. The record places, TRIG_COUNT, TRIG_LINE, OLDEST_LINE, WRITE_LINE, RECORDS, BLOCK_SEQ and the whole buffer are checked against the plan
     - top_blocks_trigger_edge, top_blocks_trigger_depth
     - CI, simulator
   * - Block ends in the memory ring: the stop mode in rings of one to five blocks with dense traffic of every kind, the planned trigger cases in a ring of three blocks (clamped when the pre-trigger record is out of reach), and the fifo mode in a ring of two blocks with the packer held, raw and coded. Every line in memory is decoded
     - top_blocks_axi_stop, top_blocks_axi_stop_codec, top_blocks_axi_trigger, top_blocks_axi_fifo, top_blocks_axi_fifo_codec
     - CI, simulator
   * - The idle flush near a block end, against the planned layout: the open line padded as a block's last line with 4 and 52 bytes left, before it, as a block's first line and after a block filled exactly, and flushes falling due from 24 clocks before to 4 clocks after the next bundle leaves the tap, whose first record opens the next block
     - top_blocks_flush
     - CI, simulator
   * - Codec on, each coded record size from 1 to 13 bytes and each record kind aimed at a block end, a context for every subchannel in every sync record, and every block decoded from its own sync record alone against the full decode
     - top_blocks_codec_sync
     - CI, simulator
   * - Reset in mid-traffic, then an APB access and a command in the first clock
     - top_reset_mid, regs_default_1
     - CI
   * - Random initial state of the design
     - top_random_init, checker_random_init
     - CI
   * - Minimum and maximum builds
     - top_min_*, top_max_*, regs_min_*, regs_max_*, checker_min_*, checker_max_*
     - CI
   * - The default build with the codec, the checker, the statistics or the AXI drain left out alone (registers read zero, the feature register, a random trace decoded)
     - top_no_codec_*, top_no_checker_*, top_no_stats_*, top_no_axi_*
     - CI, simulator only
   * - Every rule met at its limit and missed by one
     - checker_rules_exact, checker_rules_miss
     - CI
   * - Lanes of one clock on the same bank
     - checker_same_bank
     - CI
   * - Every multi-bank command (PREab, PREsb, REFab, REFsb, RFMab, RFMsb) against the latest
       reference over its covered banks
     - checker_multibank
     - CI
   * - Refresh postponed exactly to the limit and one beyond, tREFI = 17,160
     - checker_refresh_limit
     - CI
   * - A refresh at the deadline waiting in the skid buffer
     - checker_refresh_skid
     - CI
   * - Legal refresh traffic across a reset, with refreshes pulled in before it
     - checker_reset_refresh
     - CI
   * - Two postponement reports among command events of one clock, in time order
     - checker_post_order
     - CI
   * - Reset and checker enable in mid-traffic, no report on legal traffic
     - checker_reset_mid, checker_enable_mid
     - CI
   * - Refresh debt bounds after a reset: legal refreshes across it unreported, withheld
       refreshes reported at the ninth rise, pulled-in ones at the ninth REFab
     - checker_reset_refresh, checker_refresh_bounds
     - CI
   * - Both refresh limits written after the debt bounds have met, pulled-in and withheld
       refreshes reported at the fifth
     - checker_limit_write
     - CI
   * - tRCD and tRP written in the clock before, of, and one or two clocks after a checked
       RD and ACT, and in clocks running around them, and RAAMMT around a third ACT to a bank:
       each record, its programmed value and the rule's minimum margin take the limits of the
       command's own clock
     - checker_limit_split
     - CI
   * - Refresh debt bounds, a drop of two ranks around a rise and the 2^24 - 1 CK reference
       horizon in the timing model
     - test_timing_model (``make cmodel-test``)
     - not run in CI
   * - References 2^24 - 1 CK and more old: ILL_ACT_OPEN against the time that replaces the
       reference, with a load before it, and REF_PULLIN against the true earlier REFab
     - checker_horizon
     - dv/tests/long, not run in CI
   * - Banks left open for 65,636 and 75,000 CK, then ILL_ACT_OPEN and ILL_REF_OPEN against
       their opening ACTs
     - checker_stale_open, checker_top_stale_open
     - CI
   * - A violation straddling a system-time load
     - checker_straddle
     - CI
   * - A load in every clock while an RCD pair, a REFab that breaks REF_PULLIN and a
       postponement rise wait in the skid buffer, 8 to 11 clocks (40 to 43 in the maximum
       build), then a pair whose load has left the load window and a pair with no load
       between: the model's straddle flags as hand-worked and the checker's equal to them
     - checker_load_backlog, checker_max_load_backlog
     - CI
   * - A skid-buffer drop with no false report
     - checker_skid_drop
     - CI
   * - A skid drop of a rank one CK after that rank's debt rise past REF_POSTPONE, with a
       younger lane leaving behind both: reported at the rise, later checks of the rank skipped
     - checker_drop_rise
     - CI
   * - The same with a drop of the other rank earlier in the clock, ahead of the rise
     - checker_drop_rise_ranks
     - CI
   * - The same drop at the rise's own CK, placed ahead of the rise: no report
     - checker_drop_at_rise
     - CI
   * - A skid drop of rank 0 and a younger ACT of rank 0 leaving in one clock: the ACT is not
       checked against the bank that an ACT before the drop opened
     - checker_drop_lane
     - CI
   * - Nine clocks of skid drops held in the skid buffer, more than the tracker queues: the
       dropped rank is unknown afterwards, with only ILL_ACT_OPEN and RC enabled
     - checker_drop_overflow_late
     - CI
   * - Eleven clocks of drops of one rank behind a held skid buffer: the ninth starts a
       span, a PREab and an ACT of the rank take two places that one clock frees, and the
       next two drops extend the span over them. Both commands find the rank unknown and
       leave it so, and the rank stays unknown until its next PREab. The case runs in the
       checker's testbench because it can stop the skid buffer's release. At the top level the
       buffer releases five records every clock, so a full buffer of 32 records is released
       past a drop within seven clocks and the eight held drop clocks do not fill.
     - checker_drop_span
     - CI
   * - The same with the first ACT two clocks after the last drop, and with every rule
       enabled
     - checker_drop_overflow, checker_drop_overflow_all
     - CI, listed as known issues (the tracker clears every rank after an overflow)
   * - Violation records read back from the trace
     - checker_top_rules, checker_top_legal, top_checker_parse
     - CI
   * - The refresh tracker's review cases (``doc/design_review.rst``, Review of the refresh
       tracker): five refreshes of a rank a clock across its rise, REFab and REFsb mixed in one
       clock, refreshes at and after a rise at the postponement limit, a REFsb set completed at
       the rise, a held high bound, limits written in the clock of a refresh or a rise and
       lowered below the stored bounds, refreshes inside a drop span, drops before, between
       and after a rise and at a 2^16 CK boundary, reset with a refresh in flight, tREFI
       changed and written to zero, and the low bound taken to its floor
     - checker_ref_* (dv/tests/checker.list), checker_ref_horizon (dv/tests/long)
     - CI, simulator and Verilator; checker_ref_horizon not run in CI
   * - Violation-record latency, from the edge that samples the later command to the write of the line that holds the last byte of its record, target 16 clocks, with the codec off and on. An ACT and a RD 16 CK later break tRCD on every subchannel in turn, each pair alone in the pipeline. The lines that reach the buffer are decoded again in every clock that changes them, so a coded trace is read as a raw one, and a pair whose record is not found fails
     - top_viol_latency, top_codec_viol_latency, top_max_viol_latency, top_max_codec_viol_latency, make latency
     - CI, in the simulator. make latency measures 15 clocks in the default build with the codec off, 16 with it on, and 16 in the maximum build with the codec off and on
   * - The same pairs with the sequencer armed on a program whose state 0 fires, writes a trigger record and stays in state 0 on every tRCD violation event (branch 0, violation condition), codec off and on. trig_o is compared in every clock with the sequencer's model, which takes its events from the timing model, and the rise after each later command is measured against 10 clocks. Each pair's trigger record of source 1 must reach the trace, and its write clock is printed
     - top_viol_latency_armed, top_codec_viol_latency_armed, make latency
     - CI. make latency, in the simulator, measures 15 clocks for the violation record with the codec off and 16 with it on, and 10 clocks for trig_o
   * - The same pairs with the sequencer armed on every tRCD violation event by a branch whose action word is zero, and by a branch that only records (a trigger record of source 2), codec off and on. trig_o must stay low, no trigger record may be written for the action word of zero, and each pair's record of source 2 must reach the trace at the later command's timestamp
     - top_viol_latency_armed_zero, top_codec_viol_latency_armed_zero, top_viol_latency_armed_record, top_codec_viol_latency_armed_record, make latency
     - CI. make latency, in the simulator, measures 15 clocks with the codec off and 16 with it on for both branches
   * - The same pairs with every RD on subchannel 0 and a PREpb of subchannel 1 in its tap clock, 3 CK earlier in four pairs and at the same phase in four, codec off and on. The PREpb breaks no rule and must be sampled in the RD's tap clock at its spacing
     - top_viol_latency_other, top_codec_viol_latency_other, make latency
     - CI. make latency, in the simulator, measures 15 clocks with the codec off and 16 with it on
   * - Refresh-run members as the later commands of tRFC violations with the codec on: a run of four REFab 2,400 CK apart held open while another subchannel's ACTs flow, and a run of five 64 CK apart closed at its due time. Each violation record is found with its fields and its latency, every record but the last member's comes ahead of its run's record, and every member decodes from the run's record at its timestamp
     - top_codec_run_viol, make latency
     - CI. make latency, in the simulator, measures 16 clocks, the largest over the seven members
   * - Every source of the trace in the same clocks, codec off and on, on the 64 KiB build: random traffic with overload phases that drop at the skid buffers, violations on both subchannels, sequencer records on ACTs, violation events and timeouts, statistics window dumps, and time loads in the clock of a window close with commands in their slots. In AXI mode the bus is held until DRAIN_STATUS shows the packer held and the trace FIFOs drop, three times, and the memory ring is decoded. In on-chip mode the stop mode fills the ring, with only the ACT rules checked, and the buffer is read back. The decoder checks every command once or in a gap and the order of internal time over all records, and each source must appear in the trace
     - top_boundary_axi, top_boundary_axi_codec, top_boundary_stop, top_boundary_stop_codec
     - CI, in the simulator. A run's record that follows a skid gap record of its subchannel keeps its first member's time form, which make cmodel-test also exercises
   * - A system-time load in clock L, with every phase of both subchannels busy from L - 3 to L + 4, and a software trigger or a read of TIME_OFFSET_LO and _HI placed with its access clock at L - 1, L, L + 1 and L + 2, codec off and on. Each trigger record's timestamp must be 8c plus the offset that stamps its clock c, checked against the commands of that clock, and each read must return the old offset up to L and the new one from L + 1
     - top_time_offset_load, top_codec_time_offset_load
     - CI
   * - Capture started again in the first clock allowed after the stop mode fills the ring under backlog (eight and seven commands a clock, the sequencer recording on SREs), codec off and on. No record stamped before the start may reach the new capture, the coded trace must decode from the new block's empty context, every command stamped from the start on is in the trace once or in a gap, and TRIG_COUNT and TRIG_LINE name the new capture's first trigger. The control pauses the traffic 200 clocks before the start
     - top_restart_backlog, top_codec_restart_backlog, top_codec_restart_quiet
     - CI, in the simulator
   * - Software stop in the maximum build with all eight subchannels at seven or eight commands a clock and every trace FIFO dropping. Capture must end no earlier than 64 clocks after the clear, and every command stamped up to the clear's access clock must be in the buffer or counted by a gap, none stamped later
     - top_max_stop_drain_overload
     - CI, in the simulator. Capture ends 122 clocks after the clear
   * - Refresh runs of one to three members open on subchannel 0 when its skid buffer overflows, codec on. Every command decodes with its timestamp or in a gap, the first command stamped after a gap's first lost command has an absolute time, and no run has members on both sides of that command
     - top_codec_gap_run
     - CI. 126 of 233 gaps have a run open at their first lost command
   * - Command codes outside the table (0 and 17 to 31) on every subchannel: code 0 and, four clocks later, code 17 at phase 0 of subchannel 0 with addr 0x1234 among ACT, RD and PREpb, then random traffic in which some one-CK commands carry such a code with a random ap and addr. Every command must decode once with its fields at its timestamp from the packer's lines and the APB readout, and each code as often as it was issued, codec off and on and in the minimum build
     - top_outside_codes, top_codec_outside_codes, top_min_outside_codes
     - CI
   * - The same with two exclude filters of subchannel 0 on ``cmd`` 17 and ``cmd`` 31, which must remove exactly those codes, compared as they are, and count them in ``FILTERED0``
     - top_outside_codes_filter, top_codec_outside_codes_filter, top_min_outside_codes_filter
     - CI
   * - Capture started by a write with access clock ``c`` and a system-time load in one clock from ``c`` - 3 to ``c`` + 8, a capture for each, with every subchannel busy at phases 0, 3 and 6 from ``c`` - 4 to ``c`` + 10, codec off and on and in the minimum build. The trace must hold exactly the commands of clock ``c`` on, at the stamps of their clocks, and the load's time-load record when the load is in clock ``c`` or later, first in the trace when it is in clock ``c``
     - top_start_load, top_codec_start_load, top_min_start_load
     - CI
   * - The same captures with software triggers instead of the load, one in clock ``c`` - 2 and one in clock ``c`` + 2, ``c`` + 3, ``c`` + 4 or ``c`` + 6 (the APB allows none in clocks ``c`` - 1 to ``c`` + 1). Only the later trigger's record may be in the trace, at its timestamp
     - top_start_trigger, top_min_start_trigger
     - CI
   * - Refresh runs of one to three REFab of rank 0, 24 CK apart, closed by system-time loads, codec on: the first load 1 to 8 clocks after the last member and the second 1 to 16 clocks after the first (384 cases a test), on subchannel 0, on subchannel 1, on both, and on both with a third load. Each run's record must come ahead of the first time-load record, each load must give its own time-load record, and every command must decode once at its timestamp in order of internal time
     - top_codec_load_runs, top_codec_load_runs_subch1, top_codec_load_runs_both, top_codec_load_runs_three
     - CI
   * - The codec alone with bursts of one to three loads 1 to 8 clocks apart, often just after a run of one to three REFab, against the C model's encoder, loads of which a quarter or a half keep the time offset, and loads that the bound passes before the next command
     - codec_loads_1, codec_loads_2, codec_loads_same, codec_loads_quiet
     - CI
   * - System-time loads while AWREADY and WREADY are held low and ``DRAIN_STATUS`` bit 8 shows the packer held, in the stop mode with a 4 MiB memory ring. Three in ten free slots of both subchannels take an ACT, RD, WR, PREpb, REFab or REFsb of random rank, bank group and bank. From 5 to 50 clocks into the hold come loads in 20 to 60 consecutive clocks, or 20 to 30 loads 20 to 40 clocks apart, each of a random value, and three to six loads 1 to 30 clocks apart follow the release. Codec on and, as a control, off. Every command must decode once at its timestamp from the packer's lines and from memory or be counted by a gap record, every load must give its own time-load record, and no assertion may fire
     - top_codec_loads_held_a_1 to _3, top_codec_loads_held_b_1 to _3, top_loads_held_a_1 and _2, top_loads_held_b_1 and _2
     - CI. top_codec_loads_held_b_1 to _3 and top_loads_held_b_1 are known issues: a load after the release can be lost into a counted side gap, and the test wants every load's record
   * - A load in every clock for 200 clocks while the same traffic flows into the on-chip ring, codec on and in the minimum build. Every load must give its own time-load record and every command must decode once at its timestamp, from the packer's lines and from the APB readout
     - top_codec_loads_every_clock_1 and _2, top_min_loads_every_clock
     - CI
   * - Shortest forms and refresh runs among many loads pending at a held packer, in the stop mode with a 4 MiB memory ring. While AWREADY and WREADY are low and ``DRAIN_STATUS`` bit 8 reads 1, subchannel 0 takes 18 to 30 pairs of a command of any kind and a load 1 to 3 clocks later, the loads 2 to 6 clocks apart, then two or three REFab of one rank at one spacing (1, 64 or 1,000 CK, or random up to 2,000 CK) with no load between them, then a closing load before the bus is released. Subchannel 1 takes at most eight reads, writes, activates or precharges during the hold. A quarter of the loads land near the running time. Codec on and, as a control, off. Every command must decode once at its timestamp from the packer's lines and from memory with no gap record, every load must give its own time-load record, no form or run error may be reported, and the codec must write exactly one refresh-run record
     - top_codec_forms_held_1 to _5, top_forms_held_1 and _2
     - CI
   * - The same with the loads of the pairs in consecutive clocks, each command in its load's clock, and the run's two or three REFab in the one clock between the last two loads, 1, 3 or up to 7 CK apart
     - top_codec_forms_tight_1 to _3, top_forms_tight_1
     - CI
   * - Five commands in every clock on subchannel 0 for 300 clocks, placed as the peak stress places them, with a load in every second or every third clock, into the on-chip ring, and the same with a one-CK command in every phase as the overload test drives it, which makes the skid buffer drop. Codec on and, as a control, off. Every command must decode once at its timestamp or be counted by a gap record, from the packer's lines and from the APB readout, every load must give its own time-load record, and no form error may be reported
     - top_codec_forms_overload_2 and _3, top_forms_overload_2 and _3, top_codec_forms_overload8_2 and _3, top_forms_overload8_2
     - CI
   * - Duration of each statistics dump with the trace path idle, from the window's close to the clock in which ``STATS_STATUS`` bit 5 falls, with tables of 0, 5, 40 and 64 keys a subchannel, against 64 * NumSubch + 2 * VictimDepth + TopK + 8 clocks (184 in the default build, 600 in the maximum). ``DUMP_SKIPS`` must stay zero and every dump must match the hot-row and top-k models
     - top_stats_dump_time, top_max_stats_dump_time
     - CI. 168 clocks with full tables in the default build and 579 in the maximum
   * - The side queue alone with a statistics record offered in every clock while the released time lags as the checker's does, in the default and the maximum build, at 0.98 records a clock at least, and time loads and software triggers stamped in the clocks around a capture start, each kept exactly when its stamp is at or after the start
     - merger_stats_rate, merger_max_stats_rate, merger_capture_side
     - CI
   * - The violation-latency pairs with one system-time load each, swept from six clocks before to three clocks after the later command's tap clock, keeping and moving the offset, codec off and on. Each load must land in its clock and each record must carry the right straddle flag and time base, and the worst latency must be at most 16 clocks
     - top_viol_latency_load, top_codec_viol_latency_load, make latency
     - CI. make latency measures 15 clocks with the codec off and 16 with it on
   * - The same sweep in the maximum build, 20 pairs over the eight subchannels, codec off and on
     - top_max_viol_latency_load, top_max_codec_viol_latency_load, make latency
     - CI, in the simulator. make latency measures 16 clocks, codec off and on
   * - Two loads near the later command of each pair, 1, 2, 3 or 4 clocks apart, each spacing swept so that both loads lie from six clocks before to four clocks after the RD's tap clock (34 pairs), every load keeping or moving the offset, codec off and on. Both loads must land in their clocks and leave the planned offset, the straddle flag must be set when either lies after the ACT's clock and no later than the RD's, and the worst latency must be at most 16 clocks
     - top_viol_latency_two_loads, top_codec_viol_latency_two_loads, make latency
     - CI. make latency measures 15 clocks with the codec off and 16 with it on
   * - One load swept from six clocks before to four clocks after the RD's tap clock, keeping and moving the offset, while rank 1 of both subchannels reads and writes in every clock of the pair's window, the pair's own clocks and subchannel included, codec off and on. The filler's banks are opened long before its first access and every timing register but tRCD is zero, so the filler breaks no rule and every violation record must be the pair's. Two pairs without a load come first and give the traffic's own figure
     - top_viol_latency_load_traffic, top_codec_viol_latency_load_traffic, make latency
     - CI. make latency measures 15 clocks with the codec off and 16 with it on, also in the pair whose bundle ahead ends a trace block in the packer
   * - Refresh runs of three REFab 64 CK apart on subchannel 0, each member after the first breaking tRFC against the one before, while subchannel 1 issues ACTs, codec on. Each run is followed by a load in its last member's tap clock or 1 to 6 clocks after it, keeping and moving the offset. Every violation record must reach the buffer within 16 clocks with the right straddle flag, and the runs must be split at the loads
     - top_codec_run_load, make latency
     - CI. make latency measures 16 clocks
   * - The straddle flag behind skid backlogs of up to 13 clocks of seven PREpbs a clock on the pair's subchannel or the other, with loads of random values in every clock, in random clocks, in every clock outside the pair, in none, or in one clock of the pair and every clock after it, for ACT and RD pairs breaking tRCD (1,000 nCK), codec off and on and in the maximum build, and for REF_POSTPONE reports of one rank; the expected flag is computed from the loads driven, and both values must be due behind a backlog. For the REF_POSTPONE reports every kind of loads but the random one decides the flag alone, and every fourth case, the first of each kind among them, places the rise in one of the last three clocks of a backlog on its own subchannel, so that the skid buffer holds a rise of either flag in every seed. Both timestamps of every record must be in the base that stamps the clock of the later command or the rise, also where the subchannel was idle from the reference to the rise
     - top_straddle_backlog, top_codec_straddle_backlog, top_max_straddle_backlog, top_straddle_postpone, top_codec_straddle_postpone, top_postpone_idle_base; checker_straddle_backlog, checker_straddle_postpone
     - CI (top_max_straddle_backlog in the simulator alone)
   * - Block ends on violation records: ACT and RD pairs that break tRCD (60 nCK) every 6 to 8 clocks on subchannels 0 and 1 in turn, each on a bank of its own, with a PREab of rank 0 on both after every 64 pairs, 384 pairs over four to six blocks, codec off and on, and in the maximum build with the codec on. Each record's fields are checked, its line must be written within 16 clocks of the RD's sampling edge, and RECORDS read with its first access clock 17 clocks after the RD must count it. The log gives each record's place in its block and its distance in clocks from the block's sync record, and a run in which no violation record opens a block fails
     - top_viol_latency_block_end, top_codec_viol_latency_block_end, top_max_codec_viol_latency_block_end, make latency
     - CI. make latency, in the simulator, measures 15 clocks with the codec off and 16 with it on in the default build, and 16 in the maximum build with the codec on
   * - The same pairs while rank 1 of both subchannels reads, writes and writes mode registers in most even phases, at most four commands a clock, 1,280 pairs with the codec on in three seeds and 320 with it off, whose raw trace fills the buffer after about 470 pairs, and 1,280 pairs in the maximum build with the codec on
     - top_viol_latency_block_traffic, top_codec_viol_latency_block_traffic, top_codec_viol_latency_block_traffic_2, top_codec_viol_latency_block_traffic_3, top_max_codec_viol_latency_block_traffic, make latency
     - CI. make latency, in the simulator, measures 15 clocks with the codec off and 16 with it on in all three seeds and in the maximum build
   * - 1,000,000 commands at minimum spacing, no loss
     - top_stress_legal, top_stress_peak; top_stress_legal_short, top_stress_peak_short
     - dv/tests/long; the short forms (20,000 and 100,000 commands) in CI
   * - 1,000,000 commands at minimum spacing through the checker, no report
     - checker_soak_long
     - dv/tests/long, not run in CI. ``make test TEST_LISTS=dv/tests/long/checker_soak.list
       TEST_TOOLS=sim`` passed with 1,001,067 commands in 896,029 clocks and no report from
       the checker or the model. It has not been run in Verilator since the model gained the
       debt bounds.
   * - Sustained AXI backpressure forcing a gap and a resync
     - top_axi_backpressure
     - CI
   * - Software stop while the AXI drain holds the packer, with a refresh run open and another subchannel's records in the trace, the hold ended by the bus (stop mode) or by software reading the full fifo ring after the stop. Capture stays on for 1,000 clocks of hold, and every command is decoded from memory once or reported by a gap record
     - top_axi_stop_wait, top_axi_stop_wait_fifo
     - CI, in the simulator (64 KiB build)
   * - BREADY in every clock: low during reset and in the first clock after it, high from the second clock on, around the power-on reset, a reset with bursts outstanding and a reset while idle
     - top_axi_bready
     - CI
   * - Trigger mode in AXI mode with PRETRIG_DEPTH beyond the ring's reach (``clamped`` set, the oldest block within reach kept) and within it (``clamped`` clear, the block of the record PRETRIG_DEPTH before the trigger kept), the ring filled up to the kept block
     - top_axi_clamped
     - CI
   * - IRQ_STATUS.ring_threshold with THRESHOLD one line below, at and one line above the unread amount, READ_PTR on the write pointer's lap and on the lap before, a clearing write while the level holds
     - top_axi_threshold
     - CI
   * - The last W beat of four idle-timeout flushes within 64 clocks and one a beat of the timeout's expiry (TIMEOUT clocks after the last burst before the flush), and of the flush at the end of capture
     - top_axi_flush_time
     - CI
   * - A software stop with the codec on while the drain holds the packer (64 KiB buffer, staging SRAM full), refresh runs of banks or of ranks open on one subchannel and four ACTs a clock on the other. The bus is held by AWREADY and WREADY, by BVALID, or by a fifo ring whose READ_PTR software leaves unread, and released 16, 40, 100 or 200 clocks after the clear or, in the fifo mode, after STATUS.done. The clear falls in the first to fourth member spacing of a run. The memory ring is decoded with no command lost ahead of its last record unless a gap record counts it, RECORDS is compared with the records in memory and WRITE_PTR and LINES_SENT with the responses.
     - top_axi_stop_held_*
     - CI, in the simulator. The tests that fail are known issues.
   * - The nine-pair top-k example, best-case and worst-case streams
     - topk_min_nine, topk_min_best, topk_best, topk_min_worst, topk_worst, topk_max_worst
     - CI
   * - Zero inexact events on the worst-case stream at k = 32, victim banks of 8, one pair per clock
     - topk_worst (prints the count and fails unless it is zero)
     - CI
   * - Top-k store, fill, frozen, ready, inexact, busy and missed against the model in every clock
     - topk_*_random, topk_*_equal, topk_*_freeze_clear, topk_reset
     - CI
   * - Freeze and clear in mid-stream, meeting a pair, and pairs while frozen
     - topk_min_freeze_clear, topk_freeze_clear
     - CI
   * - Two-step trigger sequences inside one clock, on one subchannel and across subchannels
     - top_trig_directed
     - CI
   * - Occurrence counts reached on several lanes of one clock, both branches reaching their counts on one record
     - top_trig_directed
     - CI
   * - Timeouts at their exact count, from arming and from a state entered by a record
     - top_trig_directed, top_trig_meeting
     - CI
   * - Counter thresholds, and the counter factor of the first seven armed steps, which sees zero and not the count from before arming
     - top_trig_directed
     - CI
   * - COUNTER0..3, SEQ_FIRES, SEQ_RECORDS_LOST and the state against the model, read after the disarm that ends each program
     - top_trig_directed, top_trig_latency, top_trig_random_*, top_trig_ring_wrap, top_trig_meeting, top_trig_reset
     - CI
   * - First armed step with commands in every clock
     - top_trig_directed
     - CI
   * - Violation events as conditions, four and five violations of one subchannel in one clock with and without a command ahead of them, and lost trigger records
     - top_trig_directed, top_trig_latency, top_trig_random_1, top_trig_random_2, trig_bringup
     - CI, trig_bringup in the simulator
   * - trig_i as a condition and trig_o against the model in every clock
     - every top_trig test
     - CI
   * - Trigger-out latency of a comparator, a violation condition and trig_i, target 10 clocks
     - top_trig_latency, make trig-latency (trig_bringup)
     - CI for top_trig_latency, make trig-latency measures 10 clocks for each
   * - Random sequencer programs on random traffic against the model, with violation conditions on the timing model's events
     - top_trig_random_1, top_trig_random_2
     - CI
   * - Random programs on the minimum build (4 states, 4 comparators, no checker, targets 0 to 15) and the maximum build (16 states, three programs)
     - top_min_trig_random, top_max_trig_random
     - CI, in the simulator alone. The maximum build's random run has no clock of two violations of one subchannel, which top_max_trig_viol_late makes
   * - Sequencer fire on the last phase slot of a clock while the ring wraps in trigger mode, with the pre-trigger depth
     - top_trig_ring_wrap
     - CI
   * - The same armed 900 lines into the second lap with a pre-trigger depth of 1,500, the test's earlier form
     - top_trig_ring_wrap_late
     - CI
   * - Reset in mid-sequence, with trig_i high during reset and in the clocks after it
     - top_trig_reset
     - CI
   * - A fire after an earlier fire: trig_o again, a second record, TRIG_COUNT and TRIG_LINE kept at the first trigger
     - top_trig_meeting
     - CI
   * - A branch and the timeout in one step, for a record condition and a clock condition, with counts one below, at and one above the timeout
     - top_trig_meeting
     - CI
   * - A branch one step before, in and one step after the step in which the timeout of a state entered by a branch expires, on an ACT at phase 5, on an ACT at phase 7 and on trig_i (taken on the clock slot), each record checked against the step that the specification gives
     - top_trig_timeout_branch
     - CI
   * - Software trigger and sequencer fire at the same internal time: software record first, TRIG_COUNT at it
     - top_trig_meeting
     - CI
   * - Software triggers while the sequencer fires in every step, so that a sequencer record reaches the side queue in the clock of each software record
     - top_trig_soft_seq
     - CI
   * - Target of TrigStates or more, from a branch and a timeout
     - top_min_trig_meeting, top_min_trig_random
     - CI, in the simulator alone (the other builds have 16 states)
   * - Programming while armed: writes ignored, SEQ_STATUS.ignored until the next arming, a second arming write, SEQ_FIRES cleared while armed
     - top_trig_meeting, top_min_trig_meeting
     - CI
   * - Fires with capture off and on a frozen ring: trig_o and SEQ_FIRES count, no record reaches the buffer
     - top_trig_meeting, top_trig_ring_wrap
     - CI
   * - A disarm at every clock from before the first step of an ACT stream to past trig_o of its last step, with fires, records and both counter modes in every step
     - top_trig_in_flight
     - CI
   * - The same disarm followed at once by configuration writes, or by two writes and a new arming, while the steps from before the disarm are in flight
     - top_trig_reprogram
     - CI
   * - Arming at random points of dense traffic, most arming writes with a command at phase 7 in their own step
     - top_trig_in_flight
     - CI
   * - Seven violation events of one subchannel in one clock, five tRAS violations behind two postponement reports: the seventh leaves a clock late and neither its command nor the next command of the subchannel sees it
     - top_trig_viol_late, top_max_trig_viol_late
     - CI, the maximum build in the simulator alone
   * - Four tRCD violations of one subchannel in one clock on subchannel 0 and the last subchannel, the third firing and the fourth recording
     - top_trig_viol_late, top_max_trig_viol_late
     - CI, the maximum build in the simulator alone
   * - Six to eight PREpbs of subchannel 0 in one clock and a PREpb of the last subchannel at phase 5, 6 or 7: a trigger record at the last subchannel's PREpb, then a fire at a PREpb of subchannel 0 that leaves the skid buffer a clock late with a lower internal time. The sequencer's model is fed the skid buffers' release, and the trace is checked for the order of commands and trigger records by the model's times and for the records' content
     - top_trig_step_order
     - CI
   * - Random comparators on one to three bits of one field of the raw record
     - top_min_trig_fields_2, top_min_trig_fields_3, top_max_trig_random
     - CI, in the simulator alone (trigger:compare-fields). Programs that seldom fire are followed by more, up to four times the usual count, until more than ten steps have fired
   * - Hot-row windows closing during traffic, each dump against the space-saving model, the hot-row report against the exact top-k, HOTROW_TOPK, WINDOW_COUNT and the window-closed interrupt
     - top_stats_windows
     - CI
   * - A row hammered on each subchannel leads the hot-row report
     - top_stats_hammer
     - CI
   * - An ACT burst of four a clock that overflows the ACT queue: ACT_DROPS against the queue model and the window's inexact flag
     - top_stats_overflow
     - CI
   * - A window close during an unfinished dump: the AXI bus stalled from the capture start fills the staging buffer in window 0 and is released after close 1. Close 1 alone is counted in DUMP_SKIPS and WINDOW_COUNT, window 1 has no dump, windows 0 and 2 match the hot-row model, HOTROW_TOPK matches window 2, and no ACT is refused or lost in a skid buffer
     - top_stats_dump_skip
     - CI
   * - Margin report after legal traffic with injected violations, with every rule and with MARGIN_MASK at one rule, against the exact top-k of the timing model's per-clock samples, MARGIN_MISSED while frozen, clear
     - top_stats_margin
     - CI
   * - HasStats = 0 reads the statistics window as zero without error, ignores writes and writes no statistics record
     - top_min_stats_absent
     - passes
   * - The sequencer's per-clock loop closing at 550 MHz in the default build
     - make synth-unit UNIT_TOP=pd_trigger
     - misses by 1653 ps (known issue target:trigger-timing)
   * - Every coded record form decoded by a decoder written from the specification, with the context that rides with each record (refresh runs held across bundles and closed by another command, a gap, the member limit, the due time and a flush, time loads, long deltas, gaps, block starts, partial takes), each record's internal time not below its last command's, and an absolute time on every command marked as following a skid gap. Every byte of each coded record equals the C model's encoder for the same commands (the coded bytes, zeros from its length to byte 15 and the context), with the time form's absolute choice and the row form taken from the record, because the model is not told of the row table's clears
     - codec_random_1 to 3
     - CI
   * - Capture ending and starting again with the codec on, every 500 clocks or so once every command has been decoded: each capture decoded from a zero state with no row held, and the first command of every capture, the first after reset included, with an absolute time
     - codec_restart
     - CI
   * - The first command stamped after the first lost command of every skid-buffer gap record with an absolute time, under overload with the codec on
     - top_codec_overload
     - CI
   * - Store-qualify filters of every kind against the include and exclude rule, the FILTERED counter
     - qualifier_random_1, qualifier_random_2
     - CI
   * - Coded records and their encoder against the decoder, random streams with refresh runs, gaps, time loads and 48-bit wraps, decoded from the first and from later blocks. Half of the runs open at a skid loss are written after its gap record, and the decoder must flag a delta on the first command after a gap and an absolute time on such a run whose first member has a delta
     - test_codec_model (make cmodel-test)
     - CI
   * - Every top-level case above with the codec on, the sync record's codec context against the decoded state, CODEC_CMDS and CODEC_BYTES against the decoded records
     - top_codec_* (random, same phase, bursts, overload, 48-bit and 64-bit wrap, time loads, reset in mid-traffic, legal), top_buf64_codec_* (ring wrap, stop when full, trigger)
     - CI, top_buf64_codec_* in the simulator; the 256 KiB forms of the last three in dv/tests/long
   * - Refresh runs across clocks against the count of RUN records that the run rule gives: 40 refreshes 320 CK apart while another subchannel's commands are decoded with the run open; closed by another command, the member limit, the due time, a change of spacing or step and a time load, and a lone refresh written at its due time; open runs on two subchannels at once; a software stop with a run open far from its due time and a later command of another subchannel in the trace, where every command is written; the stop mode's full ring, and the trigger mode's freeze a buffer after the trigger and, with the deepest pre-trigger depth, at the end of the trigger's block, each with a run always open on one subchannel while the other fills the trace, decoded from the packer with no command lost ahead of the last record and from the buffer. Each RUN's place between its last member and its due time is checked by the decoder. A trace FIFO gap and the idle timeout close runs only in codec_random_1 to 3.
     - top_codec_runs, top_codec_runs_causes, top_codec_runs_two, top_codec_runs_end, top_codec_runs_end_full, top_codec_runs_end_freeze, top_codec_runs_end_freeze_deep
     - CI
   * - CTRL.codec reads zero in a build without the codec
     - top_codec_min_random
     - CI
   * - Decoding from every block of a wrapped buffer with the codec on, every row the decoder gives equal to the full decode, also with refresh runs open across block boundaries (at least one member written in a later block than a record stamped after it)
     - top_codec_blocks, top_codec_blocks_runs
     - CI
   * - Compression, sequential reads with page hits (3:1) and uniform random addresses (1.8:1), over every byte written, and an idle channel of REFab at the programmed tREFI of 17,160 CK for one rank and two staggered ranks (figure only, no target)
     - top_codec_compression_seq, top_codec_compression_random, top_codec_compression_refresh1, top_codec_compression_refresh2 (make compression)
     - CI
   * - Include and exclude filters, mask and match on every raw field, filters rewritten during capture, FILTERED counters, filter registers
     - top_qual_fields, top_qual_fields_codec
     - CI
   * - Filtered ACTs followed by column commands to their banks, rows of every decoded column command against a tracker model
     - top_qual_act, top_qual_act_codec
     - CI
   * - Every command of one subchannel filtered
     - top_qual_subch, top_qual_subch_codec
     - CI
   * - 1,000,000 commands at minimum spacing and the sustained five-command peak with the codec on, no lost record
     - top_codec_stress_legal, top_codec_stress_peak; top_codec_stress_legal_short, top_codec_stress_peak_short
     - dv/tests/long; the short forms (20,000 and 100,000 commands) in CI
   * - Reduced build (minimum sizes with the codec, checker, statistics and AXI drain) in RTL, random traffic with the codec on decoded from the monitor and from the buffer, and the register map
     - top_reduced_random, top_reduced_registers
     - CI, simulator alone
   * - The same random test on the synthesized netlist of the reduced build, every register starting at x, with the control outputs checked at every clock edge from the first one in reset on
     - top_random +codec on tb_top_reduced, ``make pnr-xcheck`` after ``make synth SYNTH_BUILD=reduced``
     - passes, not run in CI

Unit testbenches
----------------

The ingress and time base have no testbench of their own. The top-level tests
reach both of their cover points (cp_tap_five in top_bursts, top_same_phase
and top_overload, cp_skid_drop in top_overload), the minimum and maximum
builds run them in top_min_* and top_max_*, and the random run of the ingress
proof harness (``tb_fv_ingress``) checks the in-step release of the skid
buffers across two subchannels under overload.

The trace buffer (``tb_buffer``) and register block (``tb_regs``) testbenches
take their expected values from models in the testbenches that were written
from the specification (Trace format, Trace buffer, Reset and Registers)
without the RTL of those units. The buffer model builds the expected trace
from the records that the packer accepts and decides the end of capture in
one place. It gives the kept block, the line registers, ``RECORDS``,
``BLOCK_SEQ``, the status bits, the trigger and done events, every line of the
buffer and the data and latency of every line copy. The register model gives
the map with its reset values, writable bits and access types, the error on
reserved addresses, the wait states, the counters and the interrupts. The
values that the specification does not give at a unit's ports, and the
questions it leaves open, are listed under ``check:model-independence`` in
``dv/tests/known_issues.list``. ``buffer_records_end_1`` also compares
``RECORDS`` with the records kept in the clocks between the end of capture
and the fall of ``capturing``. In ``buffer_old_1`` the first bundles of every
capture lead with records stamped before its start, trigger records among
them, as the merger still holds them from an earlier capture, and the model
drops them uncounted. In ``buffer_stage_1`` the testbench reads staged lines
as the AXI drain does, beside the packer's writes and the line copies, and
each request must return the line written, once and in request order. The
other tests leave the staging port idle. In ``buffer_edge_1`` full bundles
with the codec on fill every block with exactly 28 bundles, and the
pre-trigger depths are whole bundles, so the trigger record aimed at the
pre-trigger edge is the last of its bundle. Every capture aimed at that edge
checks that the record ``PRETRIG_DEPTH`` before the trigger record is the last
of its block. ``buffer_full_1`` offers a bundle in every clock. Up to the end
of capture and outside the clocks in which the freeze point may be open, no
bundle may stall with the codec off, and no more than one clock in a block
with the codec on, because the 56-byte sync record then leaves 136 bytes of
the chunk to the 144-byte bundle that opens the block. Every test also checks
that a bundle leaves the packer's loop within the clocks that its bytes need
at three lines a clock, cut at record, padding and sync record ends, a clock
more for a bundle with records from before the start, and not while the freeze
point may be open after the trigger record. This clocking is the design's
(``doc/design.rst``, pd_packer), not the specification's. On the revision
before, whose packer held the rest of a bundle to the next clock at a block
end, it failed ``buffer_stop_1``, ``buffer_full_1``, ``buffer_trigger_1``,
``buffer_cross_1`` and ``buffer_cross_2``, each only on bundles with a block
end.

Both testbenches stay, because each catches what no top-level test has been
shown to catch. The buffer tests are the only runs with the SRAM macro models.
``make mutants MUTANT_UNITS='buffer regs'`` kills all sixteen mutants that
name these tests (m002, m003, m014 and m027 of the register block, m004, m010
and m015 of the trace ring, m016 and m075 to m080 of the packer, m081 and m082
of the trace buffer's staging port). m010, m015, m016, m078 and m079 are caught
by the units' own assertions, and m004 by the testbench's check of the
packer's clocks. m075
to m077 pass every other buffer test and m081 and m082 every other test of
``tb_buffer``. The top-level tests reach the buffer's cover points too
(cp_freeze_clamped in top_axi_clamped, counted in the simulator), but those
mutants have not been run against them. ``tb_regs`` alone kills mutant m027
(the drop counters' word index), which top_overload and top_max_overload let
pass, and it compares ``sw/pd_regs.h`` with the register map.

A mutant that survives its test can instead be proved equivalent to the
design. ``dv/mutants/equivalent.tsv`` names the proof configurations of such
a row, and ``make mutants`` runs them on the row's copy against the plain
tree in the same run. ``dv/mutants/equiv.sh`` writes the unit from both trees
as an AIG with Yosys and proves the two sequentially equivalent with ABC's
``dsec``. The row passes only when every one of its proofs passes, and a
proof that errors or runs past ``MUTANT_PROOF_TIMEOUT`` or
``MUTANT_PROOF_MEMORY`` fails it as a survivor would. m065 is proved on
pd_trig_table with the default build's parameters set to its serial form,
because the mutated function feeds the first exits and stays that every form
reads alike and the grouped form, which the default build uses, did not fit
the proof's 6 GB, and m083 on pd_merge_leaf with the parameters of each of the
three leaf kinds that pd_merger places in the default build. eqy's SAT
proofs of the same units ran out of 6 GB and were dropped. The same proof
of the command leaf with ``>`` turned into ``<`` ends "NOT EQUIVALENT", run
by hand. m069 and m070 hold the two waivers.

Long runs
---------

The lists of ``dv/tests/long/`` hold the runs that take too long for CI. Each
runs with ``make test TEST_LISTS=dv/tests/long/NAME.list``, and the stress and
soak runs need ``TEST_TIMEOUT=7200``. CI runs a shorter form of the same test
task where one exists.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - List
     - Long runs
     - Short form in CI
   * - top_buffer.list
     - top_ring_wrap, top_stop_full, top_trigger and their codec forms, on the
       256 KiB buffer
     - top_min_ring_wrap, top_min_stop_full and top_min_trigger on the minimum
       build, top_buf64_codec_* on the default build with a 64 KiB buffer
       (``tb_top_buf64``), all in the simulator
   * - top_stress.list
     - top_stress_legal, top_stress_peak and their codec forms, 1,000,000
       commands each
     - top_stress_*_short and top_codec_stress_*_short, 20,000 commands of legal
       traffic and 100,000 at the peak load, in Verilator
   * - checker_soak.list
     - checker_soak_long, 1,000,000 commands
     - checker_soak and checker_soak_slack, 20,000 commands each
   * - checker_horizon.list
     - checker_horizon, about 2,098,200 clocks to the 2^24 - 1 CK reference
       horizon
     - none, since no shorter run reaches the horizon

Whether a test passes at a given revision is what ``make test`` prints. Tests
that fail and are kept in the suite are listed in ``dv/tests/known_issues.list``.

The top_stats tests place each ACT in a window by modelling the ACT queue from
the tap. The delay from the tap to the queue is not part of the
specification, so a test accepts the one delay from 2 to 10 clocks that gives
the fewest differences over all its dumps and prints it. Which ACTs the queue
refuses does not depend on that delay. The margin samples come from the timing
model run on the tap, one per clock, which holds while the skid buffers stay
empty, as they do in these tests.

Formal proofs
-------------

``make formal`` runs the proofs of ``dv/formal/*.sby`` with SymbiYosys and a
random run of each proof's harness in the simulator. A harness instantiates
its unit at a small configuration, constrains the inputs to legal behaviour
with assumptions and asserts the properties on the unit's ports. The proofs
read the harness with ``FORMAL`` defined, where each property is an immediate
assertion, because the proof tool's SystemVerilog reader takes no sequence
operators. Without that define the same properties are concurrent assertions
and the assumptions concurrent assumptions, which the simulation checks
against its own stimulus. The units' own assertions are left out of the
proofs (the reader defines ``SYNTHESIS``) and run in the simulation. The
target prints a line for each check and fails on every result but a pass,
which includes a failed or undecided proof, a time-out (``FORMAL_TIMEOUT``,
600 s), a missing status, and a simulation that logs an error or does not
print its closing line.

Where induction alone does not close, the harness adds lemmas on the unit's
internal queue (its count, pointers and entries, read by hierarchical names).
They are asserted like the properties, in the proof and in the simulation.
Each bounded proof has a cover check beside it, which passes only when the
events that the proof is meant to see are reached within its bound.

.. list-table::
   :header-rows: 1
   :widths: 14 22 44 20

   * - Check
     - Unit and size
     - Properties
     - Engine, depth
   * - fifo_depth3, fifo_depth4
     - ``pd_fifo``, 4-bit entries, depths 3 and 4
     - Each pop returns the oldest push (pushes carry sequence numbers, so a
       lost, repeated or reordered entry fails). The count equals pushes less
       pops and stays within the depth. Ready and valid follow the count, and
       an unread head holds.
     - abc pdr, complete
   * - merge_pair
     - ``pd_merge_pair``, depth 2, record times held to 4 bits
     - Records leave in key order (time, class, subchannel). Each source's
       records leave in their own order, none lost or repeated, and no more
       are held than the depth. No record leaves below an earlier output
       bound, the output holds until taken, and after a clock in which the
       reader took what was shown the lower side is taken at once.
     - smtbmc yices, k-induction, complete
   * - merge_node, merge_node_direct
     - ``pd_merge_node``, two records a clock from two inputs of one record
       a clock, keys of 6 bits, no base step; inputs written by nodes, whose
       batch the selection sees in its own clock, and inputs written
       directly as by leaves
     - Records leave in key order within and across clocks. Each input's
       records leave in their own order, none lost or repeated. No record
       leaves above the other input's bound of the clock it was chosen in,
       so no record still to come can precede it. The node's bound never
       falls, lies at or above every record it sends, and at or below every
       record it sends in later clocks.
     - smtbmc bitwuzla, bounded to 9 clocks
   * - merge_node_reach, merge_node_direct_reach
     - as merge_node
     - A clock whose two records come from both inputs, and three records of
       each input through the node, are reached within 12 clocks.
     - smtbmc yices, cover to 12 clocks
   * - axi_limits
     - ``pd_axi_drain``, minimum build with the drain (128-bit bus)
     - No burst crosses 4 KiB and AWLEN is at most 15. At most 32 bursts are
       counted from AWVALID to their B handshake. ``WRITE_PTR`` changes only
       after an OKAY response or a capture start.
     - smtbmc yices, k-induction, complete
   * - axi_beats
     - as axi_limits
     - A burst chosen freely among the first 64 gets exactly AWLEN + 1 W
       beats with WLAST on the last, whether its beats lead or follow its
       address.
     - smtbmc bitwuzla, bounded to 20 clocks
   * - axi_reach
     - as axi_limits
     - The last beats of a 4-beat and of an 8-beat burst, and of beats sent
       ahead of their address, are reached within 16 clocks.
     - smtbmc bitwuzla, cover to 16 clocks
   * - ingress
     - ``pd_ingress``, one subchannel, skid buffer of 16
     - A command chosen freely among the first 256 clocks leaves on one lane
       at most once with its own fields, or is covered by one drop, never
       both. No lane of a later tap clock leaves while it is held. Lanes
       leave in time order and not past the released bound.
     - smtbmc yices, bounded to 5 clocks
   * - ingress_reach
     - as ingress
     - The chosen command reaches its lane, intact, within 5 clocks.
     - smtbmc yices, cover to 5 clocks

The environment of each proof is what the specification allows. A merge pair
source holds a shown record until it is taken and never shows a key below one
it has shown or promised by its bound, and the reader takes only a shown
record. A merge node's input sends a batch only in the clock after its
buffer's ready, with keys rising, none below the input's bound of that clock,
and a bound that never falls and covers every key sent before. The parent's
ready is free. The AXI subordinate answers only a burst whose address and last W
beat it has taken, and capture starts only while ``DRAIN_STATUS.busy`` is 0
(AXI drain, Errors and restart). Register writes, capture, the buffer's line
count, staging grants and AWREADY and WREADY are free. The ingress time base
advances one tap clock a clock, the chosen command has a command code that
the specification defines, and the proof gives every command but the chosen
one an empty payload, since the skid buffer moves commands without reading
them.

The simulation runs are ``tb_fv_fifo`` (20,000 clocks), ``tb_fv_merge_pair``
(20,000 clocks, with stretches of a reader that takes every record),
``tb_fv_merge_node`` (20,000 clocks of a node with inputs written by nodes and
one with inputs written directly, side by side, inputs of two records a clock
and 24-bit keys),
``tb_fv_axi_drain`` (12 captures with errors, fifo mode and held responses
that reach 32 bursts) and ``tb_fv_ingress`` (4,000 clocks of two subchannels
with overload, 32 chosen commands), each with a reset in mid-run. The
simulation checks every burst's W beats, not only the chosen one. The seconds
of each check are what ``make formal`` prints.

Cover points
------------

Each cover point is an SVA ``cover property`` labelled ``cp_<name>``. The
points sit in bind files of the testbench, ``dv/tb/pd_cover_<unit>.sv`` for
the RTL module that they are bound into, and every testbench that
instantiates that module compiles the file, so a point counts in the unit's
own testbench as well as in the top-level ones. ``cp_viol_late`` is the one
point written in the RTL itself. A point's count is the sum over every
instance and every test of Verilator's user coverage (``--coverage-user``).
A point that no test reaches is listed in ``dv/tests/known_issues.list`` as
``coverage:<name>`` with the reason.

The violation groups are ranges of rule numbers (section Timing checker,
Rules, of the specification): legality 0 to 6, refresh 7 to 14, bank 15 to
21, spacing 22 to 36, and mode and power 37 to 42.

.. list-table::
   :header-rows: 1
   :widths: 22 14 40 24

   * - Label
     - Module
     - Reached when
     - Test
   * - cp_load_with_command
     - pd_top
     - a system-time load in a clock that also samples a command
     - top_time_load
   * - cp_tap_five
     - pd_ingress_skid
     - five or more commands of one subchannel in one clock
     - top_bursts, top_same_phase, top_overload
   * - cp_skid_drop
     - pd_ingress_skid
     - a command dropped at a full skid buffer
     - top_overload
   * - cp_same_bank_lanes
     - pd_checker
     - two lanes of one clock carry ACT, RD, WR or PREpb to the same bank, checker enabled
     - checker_same_bank, top_trig_latency
   * - cp_preab, cp_presb, cp_refab, cp_refsb, cp_rfmab, cp_rfmsb
     - pd_checker
     - the multi-bank command on a lane, checker enabled
     - checker_multibank
   * - cp_viol_legality, cp_viol_refresh, cp_viol_bank, cp_viol_spacing, cp_viol_mode_power
     - pd_checker
     - a violation event whose rule lies in the group
     - checker_rules_miss, checker_same_bank
   * - cp_viol_straddle
     - pd_checker
     - a violation event with the straddle flag
     - checker_straddle
   * - cp_viol_five
     - pd_checker
     - five or more violation events of one subchannel leave in one clock
     - top_trig_latency
   * - cp_drop_queue_full
     - pd_drop_queue
     - the tracker's queue of skid drops holds its eight entries
     - checker_drop_overflow_late
   * - cp_trace_fifo_full
     - pd_trace_fifo
     - the trace FIFO refuses a bundle during capture
     - merger_overflow, top_axi_backpressure
   * - cp_gap_skid
     - pd_trace_fifo
     - a gap record of source 0 (skid buffer) taken by the merger
     - merger_random, top_overload
   * - cp_codec_next, cp_codec_col, cp_codec_actn, cp_codec_actf, cp_codec_cmds, cp_codec_cmdf, cp_codec_run
     - pd_codec
     - a coded command record of the kind leaves the codec
     - codec_random_1, top_codec_runs
   * - cp_sync_context
     - pd_packer
     - the sync record of a block after the first, with the codec on
     - buffer_settle_1, top_codec_runs
   * - cp_crossing_finish
     - pd_packer
     - a clock ends a block and takes the rest of its bundle behind the next sync record, with the codec on
     - buffer_cross_1, buffer_trigger_1 (counted in the simulator)
   * - cp_crossing_sync_only
     - pd_packer
     - a clock ends a block and places the next sync record with no record behind it
     - buffer_cross_1, buffer_trigger_1 (counted in the simulator)
   * - cp_limit_pad
     - pd_packer
     - a block end held to the next clock because the next block is the ring's limit block
     - buffer_cross_1, buffer_stop_1, buffer_full_1 (counted in the simulator)
   * - cp_ring_wrap
     - pd_trace_ring
     - the on-chip ring wraps for the first time in a capture
     - buffer_trigger_1, top_trig_ring_wrap
   * - cp_freeze_clamped
     - pd_trace_ring
     - trigger mode freezes with the pre-trigger depth clamped to the oldest block
     - buffer_trigger_1, top_axi_clamped
   * - cp_trig_last_slot
     - pd_trigger
     - a sequencer trigger record at phase 7 (a command of the last CK or the clock slot)
     - top_trig_directed, top_trig_ring_wrap
   * - cp_trig_both_branches
     - pd_trig_loop
     - the carried state leaves by branch 0 at a position on which the condition of branch 1 also holds
     - top_trig_directed
   * - cp_trig_timeout_branch
     - pd_trig_loop
     - a branch taken in the step in which the timeout would expire
     - top_trig_random_1, top_trig_timeout_branch
   * - cp_viol_late
     - pd_trig_seq
     - a violation event that the checker passed to a later clock
     - top_trig_viol_late
   * - cp_soft_seq_trigger
     - pd_side_queue
     - a software trigger and a sequencer trigger record reach the side queue in one clock
     - merger_sources, top_trig_soft_seq
   * - cp_topk_replace_min
     - pd_topk
     - a full store takes a new smallest pair at its front
     - topk_random_1, top_stats_windows
   * - cp_hotrow_evict
     - pd_hotrow
     - a new key takes over an entry while no entry is free
     - hotrow_1, top_stats_windows
   * - cp_axi_outstanding
     - pd_axi_drain
     - 32 bursts outstanding, counted from the clock in which AWVALID rises
     - top_axi_outstanding
   * - cp_axi_awready_stall
     - pd_axi_drain
     - AWVALID held high with AWREADY low for 16 clocks
     - top_axi_backpressure
   * - cp_axi_slverr
     - pd_axi_drain
     - a B response of SLVERR
     - top_axi_error
   * - cp_axi_flush
     - pd_axi_drain
     - the drain starts a flush
     - top_axi_tail

Coverage
--------

The Verilator models of ``make test`` are built with line and cover-point
coverage, and each Verilator run writes its counts beside its log.
``make coverage`` merges the counts of every Verilator run of the last
``make test`` in the same build folder with ``verilator_coverage`` and prints
the lines and branch points hit in each file of ``rtl/`` and in total. The
testbench and the build wrappers of ``syn/`` are not counted
(``dv/coverage/coverage.vlt``). Annotated sources, with the missed lines
marked, are written to ``coverage/annotated`` in the build folder.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Measure
     - Definition
   * - Line
     - A source line of a statement block, hit when some instance in some run
       executes the block.
   * - Branch point
     - One arm of an ``if``, ``else if``, ``else``, ``case`` item or ``?:``,
       as Verilator places them, with its hits summed over instances and
       runs.
   * - Cover point
     - A ``cover property`` labelled ``cp_*`` in ``rtl/`` or in the bind files
       ``dv/tb/pd_cover*.sv``, with its hits summed over instances and runs.
       A label that no Verilator build elaborates is listed with no hit.

The target is 90% of the lines and 90% of the branch points, after the
exclusions of ``dv/coverage/exclusions.txt``, and a hit on every cover point.
Every exclusion gives its reason, and an exclusion that matches no point
fails the target. A miss that is listed in ``dv/tests/known_issues.list`` under
``coverage:lines``, ``coverage:branches`` or ``coverage:<point>`` is printed
and does not fail it. The target also fails when a Verilator run of the last
``make test`` left no counts, unless that test is itself a listed known issue,
because a run that ends in a fatal error writes none.

Only code that a Verilator build elaborates has points. Generate branches that
only the builds of ``SIM_ONLY_TOPS`` elaborate (the minimum, maximum, 64-bit,
64 KiB buffer and one-unit-left-out tops) are neither counted nor missed,
because the simulator counts no coverage. The runs of those tops, the short
forms of the full-buffer runs among them, add no counts.
