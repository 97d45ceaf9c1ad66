Test plan
=========

The testbench is SystemVerilog with a C reference model over DPI. The model
holds the bank states and timing rules (``dv/model/pd_timing_model.c``) and the
trace decoder (``dv/model/pd_trace_model.c``). Traffic comes from a host
scheduler model (``dv/tb/pd_host_sched.sv``) that issues legal commands at the
programmed minimum spacings and injects violations. A monitor on the packer's
closed lines feeds the decoder, so runs longer than the ring are checked whole.
Every test runs in the simulator and under Verilator on a fixed seed with
assertions on, and is listed in ``dv/tests/*.list``.

Invariants
----------

The scoreboards check three invariants on every top-level test.

* The decoder recovers every tap command exactly once, in order and with its
  exact timestamp, or a gap record counts it.
* Checker reports equal the model's, with none on legal traffic.
* The top-k report equals the model's exact top-k whenever it is not flagged
  inexact (not built yet).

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
   * - Reset and checker enable in mid-traffic, no report on legal traffic
     - checker_reset_mid, checker_enable_mid
     - CI
   * - A violation straddling a system-time load
     - checker_straddle
     - CI
   * - A skid-buffer drop with no false report
     - checker_skid_drop
     - CI
   * - Violation records read back from the trace
     - checker_top_rules, checker_top_legal, top_checker_parse
     - CI
   * - 1,000,000 commands at minimum spacing, no loss
     - top_stress_legal, top_stress_peak
     - dv/tests/long, not run in CI
   * - Sustained AXI backpressure forcing a gap and a resync
     - none
     - not built (AXI drain)
   * - The nine-pair top-k example, best-case and worst-case streams
     - none
     - not built (top-k)
   * - Two-step trigger sequences inside one clock
     - none
     - not built (sequencer)
   * - The sequencer's per-clock loop closing at 550 MHz in the default build
     - make synth
     - not built (sequencer)
   * - Every coded record form decoded by a decoder written from the specification, with the context that rides with each record (refresh runs, time loads, long deltas, gaps, block starts, partial takes)
     - codec_random_1 to 3
     - CI
   * - Store-qualify filters of every kind against the include and exclude rule, the FILTERED counter
     - qualifier_random_1, qualifier_random_2
     - CI
   * - Decoding from every block of a wrapped buffer with the codec on, a filtered ACT before a page hit, compression of sequential and random traffic
     - top_codec_* (to be written from the specification)
     - not written yet

Whether a test passes at a given revision is what ``make test`` prints. Tests
that fail and are kept in the suite are listed in ``dv/tests/known_issues.list``.
