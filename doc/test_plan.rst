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
assertions on. ``make test``, which CI runs, takes each test through the
simulator and Verilator, except the tests of the minimum, maximum and 64-bit
top builds (``tb_top_min``, ``tb_top_max`` and ``tb_top_ts64``), which run in
the simulator alone because each of their Verilator models is another full
compile of the top-level testbench. Long runs are listed in
``dv/tests/long/`` and run outside CI.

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
     - top_bursts, ingress_default_1 to 3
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
     - top_ring_wrap, top_stop_full, top_trigger, buffer_trigger_1, buffer_settle_1
     - CI
   * - Software trigger on the last phase slot of a clock while the ring wraps
     - top_trigger
     - CI
   * - APB readout of a frozen buffer decoded from its oldest block
     - top_trigger, top_ring_wrap
     - CI
   * - Reset in mid-traffic, then an APB access and a command in the first clock
     - top_reset_mid, regs_default_1
     - CI
   * - Random initial state of the design
     - top_random_init, checker_random_init
     - CI
   * - Minimum and maximum builds
     - top_min_*, top_max_*, ingress_min_*, ingress_max_*, regs_min_*, regs_max_*, checker_min_*, checker_max_*
     - CI
   * - The default build with the codec, the checker, the statistics or the AXI drain left out alone (registers read zero, the feature register, a random trace decoded)
     - top_no_codec_*, top_no_checker_*, top_no_stats_*, top_no_axi_*
     - CI, simulator only
   * - Every rule met at its limit and missed by one
     - checker_rules_exact, checker_rules_miss
     - CI
   * - Lanes of one clock on the same bank, multi-bank commands
     - checker_same_bank, checker_multibank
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
   * - Refresh debt bounds and the 2^24 - 1 CK reference horizon in the timing model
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
   * - A skid-buffer drop with no false report
     - checker_skid_drop
     - CI
   * - A skid drop of rank 0 and a younger ACT of rank 0 leaving in one clock: the ACT is not
       checked against the bank that an ACT before the drop opened
     - checker_drop_lane
     - CI
   * - Nine clocks of skid drops held in the skid buffer, more than the tracker queues: the
       dropped rank is unknown afterwards, with only ILL_ACT_OPEN and RC enabled
     - checker_drop_overflow_late
     - CI
   * - The same with the first ACT two clocks after the last drop, and with every rule
       enabled
     - checker_drop_overflow, checker_drop_overflow_all
     - CI, listed as known issues (the tracker clears every rank after an overflow)
   * - Violation records read back from the trace
     - checker_top_rules, checker_top_legal, top_checker_parse
     - CI
   * - 1,000,000 commands at minimum spacing, no loss
     - top_stress_legal, top_stress_peak
     - dv/tests/long, not run in CI
   * - 1,000,000 commands at minimum spacing through the checker, no report
     - checker_soak_long
     - dv/tests/long, not run in CI
   * - Sustained AXI backpressure forcing a gap and a resync
     - top_axi_backpressure
     - CI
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
   * - Occurrence counts on several lanes of one clock, both branches true, exact timeouts, counter thresholds, trig_i
     - top_trig_directed
     - CI
   * - First armed step with commands in every clock, and the counter factor of the first three armed steps
     - top_trig_directed
     - CI
   * - Four and five violations of one subchannel in one clock, with and without a command ahead of them, on a violation condition and lost trigger records
     - top_trig_directed, top_trig_latency, trig_bringup
     - CI for the top-level tests; trig_bringup's burst behind a PREpb is a known issue
   * - Trigger-out latency of a comparator, a violation condition and trig_i, target 10 clocks
     - top_trig_latency, make trig-latency (trig_bringup)
     - CI for top_trig_latency; make trig-latency measures 7 clocks for each
   * - Random sequencer programs on random traffic against the model, with violation conditions on the timing model's events
     - top_trig_random_1, top_trig_random_2
     - CI; top_trig_random_2 is a known issue (one fire fewer than the model in the simulator)
   * - Sequencer fire on the last phase slot of a clock while the ring wraps in trigger mode, with the pre-trigger depth
     - top_trig_ring_wrap
     - CI
   * - Reset in mid-sequence
     - top_trig_reset
     - CI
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
   * - Every coded record form decoded by a decoder written from the specification, with the context that rides with each record (refresh runs, time loads, long deltas, gaps, block starts, partial takes), and an absolute time on every command marked as following a skid gap
     - codec_random_1 to 3
     - CI
   * - The first command after every skid-buffer gap record with an absolute time, under overload with the codec on
     - top_codec_overload
     - CI
   * - Store-qualify filters of every kind against the include and exclude rule, the FILTERED counter
     - qualifier_random_1, qualifier_random_2
     - CI
   * - Coded records and their encoder against the decoder, random streams with refresh runs, gaps, time loads and 48-bit wraps, decoded from the first and from later blocks
     - test_codec_model (make cmodel-test)
     - CI
   * - Every top-level case above with the codec on, the sync record's codec context against the decoded state, CODEC_CMDS and CODEC_BYTES against the decoded records
     - top_codec_* (random, same phase, bursts, overload, 48-bit and 64-bit wrap, time loads, ring wrap, stop when full, trigger, reset in mid-traffic, legal)
     - CI
   * - Refresh runs of every kind and step inside one clock, and near misses, against the count of RUN records
     - top_codec_runs
     - CI
   * - CTRL.codec reads zero in a build without the codec
     - top_codec_min_random
     - CI
   * - Decoding from every block of a wrapped buffer with the codec on, every row the decoder gives equal to the full decode
     - top_codec_blocks
     - CI
   * - Compression, sequential reads with page hits (3:1) and uniform random addresses (1.8:1), over every byte written
     - top_codec_compression_seq, top_codec_compression_random (make compression)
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
     - top_codec_stress_legal, top_codec_stress_peak
     - dv/tests/long, not run in CI

Whether a test passes at a given revision is what ``make test`` prints. Tests
that fail and are kept in the suite are listed in ``dv/tests/known_issues.list``.

The top_stats tests place each ACT in a window by modelling the ACT queue from
the tap. The delay from the tap to the queue is not part of the
specification, so a test accepts the one delay from 2 to 10 clocks that gives
the fewest differences over all its dumps and prints it. Which ACTs the queue
refuses does not depend on that delay. The margin samples come from the timing
model run on the tap, one per clock, which holds while the skid buffers stay
empty, as they do in these tests.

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
only the builds of ``SIM_ONLY_TOPS`` elaborate (the minimum, maximum, 64-bit
and one-unit-left-out tops) are neither counted nor missed, because the
simulator counts no coverage.
