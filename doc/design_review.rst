Design review
=============

The plan was reviewed twice before design work, by reviewers who had only the
requirements and the plan. Each row below is a case that broke the plan, the
change made, and the test or run that covers it. Tests are named as in
``dv/tests/*.list`` and run by ``make test`` unless the row says otherwise.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Two ranks, PREpb alternating ranks in phases 0 to 5 of one clock is six one-CK commands. Four lanes dropped two, the tracker kept two banks open and a later legal ACT was reported.
     - High
     - A skid buffer between the eight slots and the record lanes. A drop is a counted gap and makes the rank unknown.
     - top_bursts, top_same_phase, checker_skid_drop
   * - 2
     - AXI stalled, the codec queue of subchannel 0 was full and its trace FIFO held older records. The merger emitted a newer violation of subchannel 1 first.
     - High
     - Every source exports a watermark over its whole path and the merger releases a time only when every watermark passed it.
     - merger_lagging_wm, merger_backpressure, merger_overflow (packer backpressure), top_axi_backpressure (AXI backpressure holds the packer, the loss appears as gap records and the trace decodes across it)
   * - 3
     - A RD encoded against block 37 was packed into block 38, so a decoder starting at block 38 had no delta base.
     - High
     - The sync context is taken by the packer in packed order. Every coded record carries its subchannel's context after it, and the packer keeps the last one per subchannel.
     - codec_random_1 to 3 (context after every record against the decoder's state); top_codec_ring_wrap (ring wrap with the codec on, decoded from the oldest block), top_codec_blocks (a decoder started at every block)
   * - 4
     - Reset or checker enable in mid-traffic started with every bank closed. A legal RD was reported as RD to a closed bank.
     - High
     - Every tracker field has an unknown state. Checks against it are skipped and counted, and the model uses the same rule.
     - checker_reset_mid, checker_enable_mid, top_reset_mid
   * - 5
     - With tREFI = 17,160 and a limit of 4, the postponement report fell after a 16-bit sweep had marked the last REF stale.
     - High
     - Each rank's last refresh time is kept at full width and record spacings are 24 bits, saturating.
     - checker_refresh_limit, checker_postpone_margin
   * - 6
     - A time load between a reference and a violating command gave a reference timestamp where the trace has no command.
     - Medium
     - Both timestamps are in the later command's base and a flag marks a pair that straddles a load.
     - checker_straddle
   * - 7
     - An AXI capture ended with three lines staged at 256 bits, so no full burst formed and the tail stayed on chip.
     - High
     - Idle timeout, freeze and stop pad the open line and send the tail in shorter bursts.
     - top_axi_tail, top_axi_page, top_axi_stop_full (every closed line sent, the memory ring decoded to its last record), top_axi_freeze (every line of the kept blocks sent and decoded)
   * - 8
     - A one-transition-per-clock sequencer missed a two-step sequence within one clock.
     - High
     - The sequencer advances once per record in time and subchannel order.
     - trig_bringup in dv/tests/long (two steps in one clock, both orders, and across subchannels at one phase); top_trig_directed, top_trig_random_1 and 2 (see the test plan)
   * - 9
     - The margin top-k takes one pair per clock, so a pair sharing a clock with a smaller margin is never ranked.
     - Medium
     - The stream is defined as the per-clock minimum and the model ranks the same stream. Per-rule minima see every pair.
     - top_stats_margin (margin report against the model's exact top-k of the per-clock minima), topk.list
   * - 10
     - A RD with every field and a delta needs four bytes, which gives exactly 3:1 before overhead.
     - High
     - Column commands coded against the previous one, with a one-byte form for the next column at the same spacing.
     - Arithmetic in the design document (Compression budget); codec_random_1 to 3 decode every form; top_codec_compress_seq and top_codec_compress_random (the measured ratios) are to be written from the specification
   * - 11
     - Tables over 4,096 bits on single-port SRAM could not serve four lookups and four updates per clock.
     - Medium
     - Only the trace buffer uses SRAM. Other tables are flip-flops coded so that no memory is inferred. The codec's row table is a packed vector (9,728 bits in the maximum build).
     - ``make elab`` (memory report of each build); synthesis of pd_codec alone reports no memory

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 12
     - Sequential RDs in the one-byte form say "same spacing", which a decoder starting at a later block does not know.
     - High
     - The sync context holds each subchannel's previous timestamp delta and column spacing. Tests start a decoder at every block of a wrapped buffer.
     - codec_random_1 to 3 (delta register and spacing in every record's context); top_codec_block_start (a decoder started at every block of a wrapped buffer) is to be written from the specification
   * - 13
     - ACT and PREpb on each of two ranks plus one column command fill 8 CK, five commands per clock, indefinitely. Four lanes drop legal traffic.
     - High
     - Five record lanes per subchannel, and the merger releases ten records per clock.
     - top_bursts, merger_sustain (ten records per clock), top_stress_peak_short in CI and top_stress_peak in dv/tests/long
   * - 14
     - A burst in subchannel 0's skid buffer delays its ACT past a later RD of subchannel 1, and the sequencer sees them in the wrong order.
     - High
     - The skid buffers release in step, and "same clock" means the tap clock.
     - tb_fv_ingress (``make formal``, two subchannels under overload), trig_bringup (subchannel order at one phase), top_trig_random_1 and 2 (see the test plan)
   * - 15
     - A legal REF issued at the postponement deadline waited in the skid buffer while the deadline passed, and was reported.
     - High
     - Refresh expiry is judged against the skid buffer's released time, and a REF at the deadline is applied first.
     - checker_refresh_skid
   * - 16
     - Eight dependent sequencer steps in one 1818 ps clock leave 227 ps per step.
     - High
     - Earlier stages compute the end-of-clock result for entering each state at each lane. The loop resolves only the current state's first exit.
     - Built as stated: clocks 6 to 8 form every entry's end-of-step result, the loop at clock 9 resolves the carried state's first exit and reads the entry it lands on, and the branches, actions, counters and record follow the loop, with trig_o at 10 clocks. ``make synth-unit UNIT_TOP=pd_trigger`` gives -214 ps in the sequencer (known issue target:trigger-timing); top_trig_* and trig_bringup against the model
   * - 17
     - An ACT to a bank opened 75,000 CK earlier, after the sweep marked the opening ACT stale, had no first timestamp.
     - High
     - Reference times are exact up to 2^24 - 1 CK, the spacing's saturation, and the specification defines the reference time past it. Stored stamps carry that horizon, and a sweep marks older ones stale.
     - checker_stale_refs (ACT, RD, RAA and REFab against references 69,844 to 90,020 CK old), checker_stale_open, checker_top_stale_open

Review of the boundary rule
---------------------------

The rule that every output read by another unit comes from a flip-flop of
its sender, the interface table and the latency budgets (design document,
Interfaces between units) were reviewed from the requirements, the plan and
the design and interface documents alone, without the RTL, before the RTL
was changed. Rows 60 and 61 are the plan's own review of the rule, rows 62
to 73 the findings of the design review. Nothing in this review was run.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 60
     - Registering every merger node and the packer-to-SRAM path pushes the default violation record from 16 to 18 clocks (join selection into the root's buffer, packer line into the SRAM address), and with the codec on the command record spends about three more clocks.
     - High
     - The rule holds at the ports of units timed alone, with the merger one unit. The packer's line stage forms the SRAM bank, line address and write enables. The budget covers the codec on and off, and the clocks of the codec are found in the merger and the packer.
     - make latency: 15 clocks in the default build with the codec off and 16 with it on, 16 in the maximum build with the codec off and on
   * - 61
     - The maximum build cannot meet 16 clocks for the violation record (19 in the release, three levels of two-clock command nodes) nor 10 for trigger out with 41 positions a step.
     - High
     - Per-build budgets in the design document. The maximum build's command merge and its sequencer composition are redesigned for them, and a miss is listed with its best figure.
     - make latency: 16 clocks in the maximum build with the codec off and on. make synth-unit UNIT_TOP=pd_trigger_max: -5,618 ps by ideal clocks, -5,106 ps by the estimate (listed, target:max-trigger-timing). The maximum build's trigger-out latency was not measured
   * - 62
     - An armed sequencer fires on a violation event and its step writes a trigger record. The record is chosen at clock 12 and reaches the side queue at 13, so until then the trigger bound stays at the step's first position, at or below the later command's time. The side leaf passes three clocks after edge 10 and the violation record reaches the SRAM at edge 18.
     - High
     - Each end-of-step result carries the first position whose branch writes a record, the loop publishes the trigger bound at clock 9, and bounds are compared as keys with their class.
     - top_viol_latency_armed and top_codec_viol_latency_armed (make latency): 16 clocks with the codec off and on, trig_o at 10. The side leaf floors its bound at what it has already sent, because the side stream's bound falls when a sequencer record reaches it (top_boundary_stop released a violation ahead of a command until then)
   * - 63
     - The codec's bound left out its head register, which holds records waiting for credits. With the packer held by the drain, subchannel 0's last commands wait in the codec's head while its bound follows the trace FIFO's, so the node releases later records of subchannel 1 first.
     - High
     - A sender's bound is at or below every record it has not yet sent, including those in its output register. The same holds for the trace FIFO's output register in raw mode.
     - top_axi_backpressure and the stress tests decoded by the trace model, the assertion at every credit receiver that an arriving record is at or above the sender's bound
   * - 64
     - With the codec on, a command of the other subchannel three CK earlier in the same tap clock holds the commands' node for a clock, because its leaf registers the sender's bound first, so the record reaches the SRAM at edge 17.
     - High
     - Command leaves use the sender's bound in the clock it arrives, as the side leaf does.
     - top_viol_latency_other and top_codec_viol_latency_other (make latency): 16 clocks with the codec off, 17 with it on, one more than the later command alone, because the commands' node's selection still compares against the registered leaf bounds (listed)
   * - 65
     - The maximum build's 41-position step composes about 20 results in each of clocks 7 and 8, against six in the default build, which already takes the whole period.
     - High
     - The maximum build composes within blocks of a few positions in parallel and chains the blocks, or its trigger-out latency is listed as a miss with its best figure.
     - Not built. make synth-unit UNIT_TOP=pd_trigger_max misses by 5,106 ps by the estimate on the serial composition (listed, target:max-trigger-timing)
   * - 66
     - The maximum build's eight command leaves meet in three levels of two clocks below the root, so the violation record reaches the SRAM at 18 raw and 20 with the codec.
     - High
     - A command merge over more leaves in fewer levels, with its timing from the merger's own run, or the misses are listed with their best figures.
     - Built as one commands' node of eight inputs, whose records reach the root on the default build's edges, and a late-stream bound formed two levels a clock. make latency: 16 clocks in the maximum build with the codec off and on
   * - 67
     - The credit return counted only the queue entries freed, so records passed straight on from an empty queue never returned their credits, and the sender stopped after ``D`` records.
     - Medium
     - The returned count is every record that left the receiver in the clock before, from the queue or passed straight on.
     - merger_sustain, top_stress_peak_short and top_codec_stress_peak_short pass, and the credit counter's assertions hold in every test
   * - 68
     - Merger to packer with a registered ready. A bundle that needs two packing clocks enters as the drain's hold lands, ready is already high for the next bundle, and the packer has no register to keep it.
     - Medium
     - Fixed differently. The packer's ready, a register, is high only while its loop holds no records, so a bundle that moves always finds the loop empty and goes into it in its arrival clock, and what does not fit stays in the loop's registers.
     - The packer's ready is high only while its loop holds no records, and a bundle that moves goes into the loop in its arrival clock, so no second register is needed. top_axi_backpressure and the top_axi_stop_held tests pass
   * - 69
     - The merger's output was its registered selection read through the root's buffers, not a flip-flop, and a register there costs a clock on the codec's path.
     - Medium
     - The selected records are read out in the root's selection clock into output flip-flops, with the merger's own run showing the slack, or the clock is found elsewhere on the path.
     - The root's selection is registered into the merger's output register, and the clock is found in the packer's two stages. make latency: 16 clocks in the default build. make synth-unit UNIT_TOP=pd_merger_default: +7.0 ps by the estimate
   * - 70
     - A software stop in the maximum build with all eight subchannels overloaded. The trace FIFOs alone hold about 640 commands stamped before the stop, which need more than 54 clocks at twelve records a clock, so some are still in the path when the 64-clock stop drain ends.
     - Medium
     - Fixed after the boundary work. The merger sends a registered bound from behind its output register, and the packer reports the stop passed once its loop is empty and that bound has passed the end of the clearing write's access clock. Capture ends on that report, 64 clocks after the clear at the least, with no upper limit (listed, capture:stop-drain-unbounded).
     - top_max_stop_drain_overload: eight subchannels at seven or eight commands a clock, capture ends 122 clocks after the clear, and every command stamped up to the clear's clock is in the trace or in a gap. On the revision before, capture ended 67 clocks after the clear and 3,071 of 9,120 such commands were in neither
   * - 71
     - A freeze under backlog followed at once by a new capture. Records of the old capture still in the path are packed into the new block 0 after a sync record with an empty context, so their coded deltas have no base.
     - High
     - Fixed after the boundary work. The start is defined by stamp (interface specification, Trace buffer). Records stamped before the access clock of the starting write are dropped at the trace path's input, at the trace FIFO's output register, in the codec's input stages while capture is off and at the packer's input, so none of them changes a codec context or counts as a trigger.
     - top_restart_backlog and top_codec_restart_backlog, with top_codec_restart_quiet as a control. On the revision before, the new capture held 225 (raw) and 227 (coded) records stamped before its start, the coded ones did not decode, and TRIG_COUNT gave an old trigger record
   * - 72
     - The drain's hold of the trace buffer was the AND of two drain registers, so it crossed into the trace buffer through a gate.
     - Low
     - The drain registers the hold itself, beside the packer's hold.
     - The drain hold is a register of the drain. make synth-boundaries was not run on the final revision (known issue target:boundaries). top_axi_stop_held tests pass
   * - 73
     - The plan did not size the credit queues. A credit returns two edges after its record is sent, so a sender of ``W`` records a clock needs ``D`` of at least ``2W``.
     - Low
     - ``D`` is at least twice the sender's width, and the queues are counted in the capture-ending reserve.
     - merger_sustain, top_stress_peak_short

Faults of the boundary revision
-------------------------------

The registered-boundary revision was read unit by unit after it landed, and
each fault found there, or by the tests written for it from the
specification, is listed here with its covering test. Rows 70 and 71 above
are fixed by the same work. The tests were run with ``make test
TEST_TOOLS=sim`` and ``make latency``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 74
     - A system-time load in clock ``c``. The stamps take the new offset from clock ``c``, but the offset register was written a clock later, so a software trigger written in clock ``c`` or ``c + 1`` carried a timestamp in the old base and a TIME_OFFSET read in clock ``c + 1`` returned the old offset.
     - High
     - The time base keeps no offset register. A software trigger takes the trace timestamp of its own clock from the stamp registers, and a TIME_OFFSET read subtracts the stamp's internal time from the stamp in its first access clock. The specification (Time, Registers) names the clock from which the read returns the new offset.
     - top_time_offset_load and top_codec_time_offset_load, which failed on the revision before on the triggers of clocks ``c`` and ``c + 1`` and the reads of clock ``c + 1``
   * - 75
     - A refresh run whose first member lies just before a skid gap's first lost command. The specification said both that the run's record takes its first member's time form and that the first command record after a gap carries an absolute time.
     - Medium
     - The specification (Trace format, Choice of forms) gives the absolute time to the first command stamped after the gap's first lost command, and a run whose members precede it keeps its first member's form wherever its record lies. The codec cannot know, when it writes a held run at its due time, whether a skid gap record has gone ahead of it, so the rule by record order could not be met. The C encoder and decoder follow the rule.
     - top_codec_gap_run (126 of 233 gaps with a run open at the first lost command), make cmodel-test (121 runs written after a skid gap record, and two fault cases of the decoder)
   * - 76
     - With the codec on, a PREpb of the other subchannel in the tap clock of the violation's later command held the violation record to 17 clocks, because the commands' node selected against a leaf bound that still covered the records being sent in that clock.
     - High
     - A sender's bound leaves out what it sends in the clock the bound is shown (the trace FIFO's moving head, the codec's head that its credits cover), and a merger leaf forms its registered bound after the clock's take. The node still selects against registered bounds.
     - make latency: top_codec_viol_latency_other 16 clocks, top_viol_latency_other 15
   * - 77
     - A refresh-run member that is the later command of a tRFC violation. In the clock after the held run changes its due time is not yet registered, and the codec's bound was capped at the new member, which held the record a clock (17 clocks).
     - Medium
     - The CK after the last member stands in for the due time, or the member itself when a load falls on that CK.
     - make latency: top_codec_run_viol 16 clocks
   * - 78
     - A probe armed the sequencer on the violation with a branch whose action word is zero and measured 18 clocks with the codec on.
     - Medium
     - None needed. The figure did not come back on the revision before or on this one. The case and a branch that only records are now listed tests.
     - make latency: top_viol_latency_armed_zero and _record 15 clocks, top_codec_viol_latency_armed_zero and _record 16
   * - 79
     - The drop counts and gap events of the trace FIFO and of the side queue were formed by gates from the clock's drops, so they crossed into the register block through logic, and the side queue had no synthesis run of its own.
     - Low
     - Both are registers of their senders. TRACE_DROPS and SIDE_DROPS add a loss two clocks after it, and the specification says so. The side queue has wrappers for the default and maximum builds.
     - regs.list, fifo.list, trace_path.list. make synth-unit UNIT_TOP=pd_side_queue_default: -321.1 ps by ideal clocks, +32.9 ps by the estimate
   * - 80
     - The codec's first stage now keeps registered valid, command and refresh bits beside its valid flag. With the capture start that empties the first stage while capture is off, those bits were cleared only when the codec was disabled, so an emptied stage kept stale bits.
     - Medium
     - The bits are cleared with the valid flag whenever capture is off.
     - top_codec_runs_end_full, top_codec_runs_end_freeze, top_codec_runs_end_freeze_deep and top_boundary_stop_codec, which failed on ``ap_first_stage_bits`` before the fix

Code review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Command leaves take 14 credits for up to seven records a clock, violation leaves 4 for two, the side leaf 2 for one, and the leaf queues are counted in the capture-ending reserve. merger_sustain and top_stress_peak_short pass
   * - 18
     - Five REFab in 5,200 CK before a reset left the debt at minus four. After the reset the first REFab restarted the debt at zero, and six tREFI later the legal traffic was reported as a postponement.
     - High
     - The debt after a reset, enable or drop is a low and a high bound, and postponement is judged on the low bound and pull-in on the high bound, so a report needs every debt between the bounds to break the limit. The specification's Refresh debt section gives the rule.
     - checker_reset_refresh, checker_refresh_bounds
   * - 19
     - With tREFI of 10 CK, debt rises of one rank come faster than one a clock and two ranks share the one report slot, so a postponement event leaves after later lane events and below the watermark. The side queue's order assertion fires.
     - High
     - The checker builds one postponement event per rank and merges them with the command events by time, with a carry for a clock that has more than six. A tREFI below 128 CK is taken as 128, so a rank rises at most once in the clocks that the deadline compare needs.
     - top_checker_parse, checker_post_order
   * - 20
     - The bank table kept four 64-bit times per bank and three bank-by-bank age matrices per rank in flip-flops, about 48,000 flip-flops for the default build's bank tables and over a million in the maximum build, and synthesis of the whole default top ran out of memory.
     - High
     - Reference times are 26-bit stamps with a known bit and a stale bit, kept by a sweep of 2^24-CK epochs, and each bank holds its place in the order of last ACT, RD and WR instead of age bits. The bank tables fell to 19,456 flip-flops. Each rank's last refresh stays full width.
     - checker.list (every rule against the reference model), checker_stale_refs, checker_stale_open; synthesis of pd_checker alone and make synth of the whole default top (README results)
   * - 21
     - Five commands in every clock on both subchannels lost 4.1% of the records, because the packer took at most ten records per clock and a sync record took one of them.
     - High
     - The merger passes twelve records per clock and the packer closes up to three lines per clock, so a bundle of twelve raw records and a sync record fit in one clock.
     - merger_sustain; top_stress_peak and top_codec_stress_peak (dv/tests/long), 1,010,000 commands each with the codec off and on, lost none in the simulator
   * - 22
     - A violation record reached the trace buffer 21 clocks after its later command's slot, against a target of 16.
     - Medium
     - Violation events enter their queues without a register, leaves write taken records into the node buffers in the clock of the take, the root's selection is the merger output, and the packer lost a register stage. The figure is now 18 clocks, still above the target.
     - top_viol_latency (make latency), listed as a known issue
   * - 23
     - A skid drop of a rank and a debt rise of that rank that fell between the same two lanes were taken drop first, also when the drop was later, so the postponement report at the rise was lost.
     - Medium
     - The drop queue compares each drop's time with the rank's refresh deadline and marks a later drop apart in the barrier, so a rise whose deadline is earlier than the drop is taken first. A drop of several ranks in one clock carries the phase of each rank's first dropped command, and each rank's part is compared at that command.
     - checker_drop_rise, checker_drop_rise_ranks, checker_drop_at_rise
   * - 24
     - With both refresh limits written from 0 to 4 after the debt bounds had met, every REF_PULLIN and REF_POSTPONE margin came out 4 high and the reports at measured 5 never came. The checker kept the bounds relative to the limits, so a write moved them.
     - High
     - The specification states that the bounds are counts that keep their values when a limit is written. The tracker moves its stored offsets by the change of the limit.
     - checker_limit_write, checker_rules_exact, checker_rules_miss, checker_same_bank, checker_refresh_limit, checker_postpone_margin
   * - 25
     - The sequencer took the checker's violation events as one per record lane after the checker began to pack a subchannel's events in time order, so a violation condition fired at the wrong record (an ACT at phase 1 where the RD at phase 5 broke tRCD).
     - High
     - Each event is matched to the record of its later command by subchannel and internal time. An event that the checker passes to a later clock is not seen, as the specification states.
     - top_checker_parse, top_trig_latency, top_trig_random_1; trig_bringup still fails (known issue)
   * - 26
     - The sequencer evaluated the clock slot of the arming write's own step as armed, so timeouts and counter conditions counted from arming came one step early.
     - Medium
     - The arm bit has one more register, so the step after the write's clock is the first armed one.
     - top_trig_directed, top_trig_random_1
   * - 27
     - A skid-buffer gap did not force an absolute timestamp on the next coded command, although the decoder cannot know how much time the dropped commands covered.
     - Medium
     - The trace FIFO queues the start of each skid gap and marks the first later command, which the codec writes with an absolute time.
     - codec_random_1 to 3, top_codec_overload
   * - 28
     - Nine skid drops of one rank while the skid buffer releases nothing overflow the drop queue, and the checker then treats every rank as unknown until the watermark passes the last drop, where the specification makes only the dropped command's rank unknown from the drop on.
     - Medium
     - Every queued drop that the released time has reached is applied in the same clock, where two were before, and a drop that finds the queue full is merged per rank into a span from the rank's first to its last such drop. The specification states the span (Timing checker, Bank state).
     - checker_drop_overflow, checker_drop_overflow_all, checker_drop_overflow_late

Review of the closure changes
-----------------------------

The rebuilt sequencer, the merger and packer of the 16-clock latency, and the
codec's refresh runs across clocks were each reviewed by a reviewer who had
only the requirements, the specification and the design description.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 29
     - The maximum build's sequencer has 41 positions and 16 states, so the composition chain at clock 8 grows about four times and each link from a 22-way to an 82-way selection, where the default build already misses by 214 ps.
     - High
     - None yet. More clocks before the loop would break the 10-clock trig_o target. Listed.
     - Known issue target:max-trigger-timing (``make synth-unit UNIT_TOP=pd_trigger_max`` not finished)
   * - 30
     - A disarm lets a configuration write through while the steps taken before it are still in the pipeline, so a fire of such a step is lost or the table and the action stage see different programs.
     - Medium
     - The stages from clock 5 on read a copy of the settings that is loaded only for an armed step, so the steps from before the disarm keep the armed program and the next arming's steps take the new one.
     - top_trig_reprogram, top_trig_in_flight (a disarm alone)
   * - 31
     - The trigger register block's write path into the comparator settings misses by 306 ps and the comparators by 64 ps in the unit's synthesis.
     - Low
     - None. Listed with the sequencer's timing.
     - ``make synth-unit UNIT_TOP=pd_trigger`` (known issue target:trigger-timing)
   * - 32
     - Six one-CK commands of one subchannel in one clock put the sixth record into the next step, so trig_o for it rises at 11 clocks.
     - Low
     - None. The 10-clock target holds with the skid buffers empty, as the specification states.
     - top_trig_latency, ``make trig-latency`` (empty skid buffers)
   * - 33
     - Eight subchannels' skid gaps and a sequencer record reach the merger's side leaf in one clock, and the side leaf carries one record a clock.
     - Medium
     - None in the merger. Gaps merge their counts in their queue, statistics wait, and a trigger record that finds its queue full is counted in a gap record. Sustained overload of two subchannels is listed (merger:gap-rate).
     - merger_max_overflow, merger_sources_overflow
   * - 34
     - A trigger record of a subchannel's later record, released a step after a record of another subchannel with a later time, can follow records with later times.
     - Medium
     - Each trigger record takes the later of its own internal time and that of the previous trigger record, so the queue stays sorted, and keeps its own timestamp. The specification states the rule (Trigger sequencer, Actions).
     - top_trig_step_order
   * - 35
     - Commands, then no traffic for 300 clocks, then a command: a merge base that moves only as records leave would never admit the new record.
     - High as described
     - The merger moves its base to the lowest bound when the tree and the leaves are empty (the jump of ``pd_merger``), which the description now states.
     - No directed test of a pause longer than a block. The merger's assertions on the base and on the records' window run in every test
   * - 36
     - A root bundle of five raw violation records and seven commands needs four lines with a full open line, and the packer closes three.
     - High as described
     - The packer takes only the records that fit its chunk of three lines (two with one subchannel) and keeps the rest for the next clock, which the description now states.
     - top_stress_peak_short, top_checker_parse, merger_sustain
   * - 37
     - The violation-record latency with the codec on was not measured.
     - Medium
     - None. Listed (codec:run-latency).
     - top_viol_latency, codec off only
   * - 38
     - Three or more subchannels at minimum spacing give more records per clock than the merger's twelve, where the specification said the on-chip mode has no such limit.
     - Medium
     - The specification gives the twelve records per clock (eight with one subchannel) as the limit of the trace path, with the excess lost at the trace FIFOs and reported by gap records.
     - top_max_overload (losses counted in gap records)
   * - 39
     - A gap of the trace FIFO and a gap of the violation queue with one time, one class and one subchannel have equal keys.
     - Low
     - The specification states that the order of records with equal keys is free.
     - none
   * - 40
     - A refresh run held when capture ends is lost with no gap record, and the full ring and the freeze end capture in hardware, where software cannot wait.
     - High
     - Fixed. The trace buffer raises ``ending`` when the block being filled is one of the last ``E`` blocks that the stop mode fills or that a freeze can leave (3 in the default build), and a software stop drains the trace path for 64 clocks with its input closed and ``ending`` high. While ``ending`` is high the codecs close every run and hold none past a bundle. In AXI mode the 64 clocks start again after every clock in which the drain holds the packer, unless the drain has stopped on an error, and in the fifo mode software must keep reading the ring until ``STATUS.done``. The reserve is an estimate from the queue depths and the latency. Listed (codec:run-capture-end).
     - top_codec_runs_end (software stop), top_codec_runs_end_full (full ring), top_codec_runs_end_freeze and top_codec_runs_end_freeze_deep (freeze a buffer after the trigger, and at the end of the trigger's block), each decoded with every command exactly once; each fails with ``ending`` tied low in a copy of the RTL. top_axi_stop_wait and top_axi_stop_wait_fifo (software stop while the packer is held by a stalled bus or a full fifo ring) decode every command once or as a gap and fail with the restart removed in a copy of the RTL
   * - 41
     - A run closed by the first command of the next bundle took the trace FIFO's watermark of the clock before, below its own last member, and left ahead of a record of another subchannel between the two.
     - Medium
     - The record takes the later of that watermark and its last member, and an assertion (ap_held_after_members) checks it.
     - top_codec_runs_*, codec_random_1 to 3 (assertion on in every run)
   * - 42
     - A run closed by an idle timeout reaches the packer after the flush's padding and waits for the next timeout.
     - Low
     - None. Latency only. Listed (codec:run-gap-flush).
     - tb_codec

Review of the refresh tracker
-----------------------------

The refresh tracker of ``pd_bank_tracker``, rebuilt with prefix counts over the
lanes, clamp tests a clock ahead and per-lane pull-in outputs off the carried
path, was reviewed from the requirements, the specification (Timing checker)
and the design description alone, without its RTL. Every case has a
``tb_checker`` test that compares each event, count, margin sample and
minimum with the reference model in every clock, and also checks the
hand-worked records of the case (rule, location, measured and programmed
values, and the reference's time). The tests were run with ``make test
TEST_TOOLS=sim``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 43
     - Five REFab of one rank in one clock on each subchannel, held in the skid buffer over the rank's rise, which falls behind lane 3 on one subchannel and behind lane 2 on the other. The refreshes ahead of the rise and behind it, the pull-in measured at each lane and each report's previous refresh (the lane just ahead) all come from the prefix counts.
     - High as described
     - None needed. Holds.
     - checker_ref_lanes
   * - 44
     - A REFab among REFsb in one clock empties the part set, so the REFsb behind it begins a new set. A later clock completes a set and then takes a REFab.
     - Medium as described
     - None needed. Holds.
     - checker_ref_mix
   * - 45
     - Two ranks at the postponement limit with their rises in one clock. One refreshes at its rise's own CK, the other a CK after its rise and is reported.
     - High as described
     - None needed. Holds.
     - checker_ref_limit_lanes
   * - 46
     - A REFsb set that completes at the rise's CK counts before the rise, and one that completes a CK later counts after it, with all four REFsb in the clock that passes the rise. The record of a set's last REFsb carries the REFsb's own bank group and bank.
     - Medium as described
     - None needed. Holds.
     - checker_ref_set_rise, checker_ref_set_location
   * - 47
     - A held high bound meets three REFab in the clock that also takes the rise. The first REFab only releases the bound, and the low bound ends at its floor with skip.
     - Medium as described
     - None needed. Holds.
     - checker_ref_held
   * - 48
     - A limit written in the clock of a refresh or of a rise, and limits lowered below a held high bound or below the low bound, where the stored offsets turn negative.
     - Medium as described
     - None needed. Holds.
     - checker_ref_write, checker_ref_write_bounds
   * - 49
     - REF_PULLIN written in clocks running, each with a REFab. The check uses the limit of the REFab's own clock, but the margin and the record's programmed value use the next clock's limit. A record therefore reads measured 2 and programmed 2, and the minimum margin is wrong.
     - Medium
     - Fixed. The stage that forms margins and records takes a copy of the limits delayed once more, so the margin and the programmed value of both refresh rules read the limit that the rule evaluation judged against. Row 58 extends the copy to every rule. Holds.
     - checker_ref_write_burst
   * - 50
     - Two REFab inside a drop span of their rank, then two after it. The REFab inside the span leave the rank unknown, so the first one after the span starts the rank.
     - Medium as described
     - None needed. Holds.
     - checker_ref_span
   * - 51
     - A drop of the rank between its refreshes in one clock. The REFab behind the drop starts the rank, and the next one is paired with it.
     - Medium as described
     - None needed. Holds.
     - checker_ref_drop_restart
   * - 52
     - A drop of the rank one to nine CK before its rise, in an earlier tap clock, with both behind a skid backlog. The checker takes the rise first and reports REF_POSTPONE, but the drop leaves the rank unstarted, so nothing is due.
     - High
     - Fixed. The backlog left empty lanes at the end of the clock, and the lane preparation counted an empty lane as later than the deadline, so the rise sat ahead of them while the drop queue placed the drop at the end of the clock. Only a valid lane now counts as later. Holds, also with drops 2, 5 and 9 CK before the rise.
     - checker_ref_drop_before, checker_ref_drop_wrap_first
   * - 53
     - A drop and a rise on either side of a multiple of 2^16 CK, because queued drops keep only the low 16 bits of their times. The drop after the rise holds. The drop before the rise failed only by row 52.
     - Medium as described
     - None needed for the boundary. Holds.
     - checker_ref_drop_wrap, checker_ref_drop_wrap_first
   * - 54
     - A REFab inside the checker's pipeline when reset is asserted. The checker leaves no event and no state from it, and the first REFab after the reset starts the rank.
     - Medium as described
     - None needed. Holds.
     - checker_ref_reset
   * - 55
     - A postponement report 16.8 million CK after the rank's only REFab, well past the 2^24 CK stamp horizon. The record keeps the REFab's full time.
     - Medium as described
     - None needed. Holds.
     - checker_ref_horizon (dv/tests/long, 86 CPU seconds in the simulator)
   * - 56
     - tREFI written between two rises. The stored next rise is kept, and the rise after it moves on by the new interval.
     - Low
     - None needed. Holds.
     - checker_ref_interval
   * - 57
     - The specification states that a tREFI of zero stops the rises. It does not say whether a rise stored before the write is still taken, or when the next rise falls once tREFI is nonzero again. The checker takes no rise while tREFI is zero and then takes every missed rise, one a clock, so a record leaves out of time order (assertion ap_viol_order). The model takes the stored rise at zero and no rise after it.
     - Medium
     - Fixed. The specification (Timing checker, Refresh debt) now voids every stored rise while tREFI is zero and sets the next rise of each started rank tREFI after the first command that reads a nonzero value, which the tracker does with a pause bit per subchannel and lane 0's restart sum. The model follows the same rule and no longer rises at 272. The test expects the report at 728, 128 CK after the MRR at 600, and in a second part a rank started while tREFI is zero. Holds.
     - checker_ref_interval_zero
   * - 58
     - The specification has each refresh step read the registers as they are at the step's time. A command's CK comes before the clock in which the checker takes it from the skid buffer, while a register write takes effect at the end of its access clock. Which value a command sees when the two meet is therefore not defined at the ports of the block.
     - Low
     - The specification (Timing checker, Rules) now gives the clock for every rule: a write that completes in clock ``w`` applies to the commands on the record lanes from clock ``w + 2`` on, and to their records and margins. In the unit tests the model applies a write from a chosen clock's lanes on, and the checker's ``timing_i`` changes a clock before those lanes arrive. The refresh rules followed that clock (rows 48 and 49), but every other rule judged against the next clock's limits and formed its record and margin from the clock after that. ``pd_checker`` now delays the whole set of limits for the rule evaluation and the RAA compare, as it did the two refresh limits, and once more for the records and margins. No top-level test writes a limit in the clock of a checked command.
     - checker_ref_write, checker_ref_write_burst, checker_limit_split
   * - 59
     - A clock whose refreshes take the low bound exactly to its floor, which must leave skip clear, beside one that takes it one below, which sets skip (the closed form's L at least n). A tREFI of 5 is taken as 128.
     - Medium as described
     - None needed. Holds.
     - checker_ref_clamp_edge

Faults of the trace path at the ports
-------------------------------------

These faults were seen at the ports of ``pd_top`` on legal input, after the
capture start and end by stamp. The top-level tests below were written from
the specification alone and the unit tests with the fixes. Each but the
controls failed on the revision before its fix and passes in the simulator with ``make test
TEST_TOOLS=sim``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 81
     - Codec off. A command of code 0 and one of code 17 on subchannel 0 among ACT, RD and PREpb. The first became a raw record whose first byte is 0x00, which a decoder skips as padding, and the second one whose first byte is 0x11, a sync record, so the rest of the block was lost to a decoder.
     - High
     - Fixed. A raw record of a code outside the command table carries 31 in ``cmd`` and the code in ``col`` bits 4:0 (Trace format). The filters and the trigger's comparators still see the code as it is, and the C decoder reads the escape.
     - top_outside_codes, top_min_outside_codes, top_outside_codes_filter, top_min_outside_codes_filter, merger_random, and the controls top_codec_outside_codes and qualifier_random_1, in which the codec and the filters see the code as it is
   * - 82
     - Codec on. A refresh run held open, then two system-time loads 1 to 7 clocks apart. The second load took the place of the first in the codec's single pending load, so the run was written after the first time-load record with a delta time, or ``ap_one_load_per_run`` fired.
     - High
     - Fixed. The codec keeps pending loads in a queue of 16, and a held run is due one CK before the first queued load after its last member. A full queue widens its last entry (row 88).
     - top_codec_load_runs, top_codec_load_runs_subch1, top_codec_load_runs_both, top_codec_load_runs_three, codec_loads_1, codec_loads_2
   * - 83
     - Codec on. A system-time load of the value that the old time base would read. The offset does not change, so the codec, which took a load from the timestamps, wrote the next command with a delta time, and a refresh could join a run across the load.
     - Medium
     - Fixed. The trace FIFO marks the first command after every load at its input, where the lanes arrive in time order, and the codec gives a marked command an absolute time and joins it to no run.
     - codec_loads_same, codec_loads_quiet
   * - 84
     - A system-time load in the access clock of the write that sets ``CTRL.capture``. The commands of that clock were in the trace, stamped in the new base, and the load's time-load record was not, because the side queue judged it by the capture flag of a clock later.
     - High
     - Fixed. Each side queue keeps a record by the capture flag of the second clock after its stamp, which first reads 1 for the start's access clock.
     - top_start_load, top_codec_start_load, top_min_start_load, merger_capture_side
   * - 85
     - A software trigger in the first access clock that the APB allows after the write that starts capture (clock ``c`` + 2). The register block judged it by the capturing flag, which rises a clock later, and dropped it.
     - Medium
     - Fixed. The register block refuses a trigger only while ``CTRL.capture`` is 0, and the side queue's gate of row 84 decides whether its record belongs to the capture.
     - top_start_trigger, top_min_start_trigger, regs_default_1, regs_min_1
   * - 86
     - A hot-row dump of full tables with the trace path idle took about 249 clocks in the default build against its limit of 184, and 786 against 600 in the maximum build. Its records waited in the side queue's late pairs for the violation queues' bound, with room for about six.
     - Medium
     - Fixed. The statistics records wait in an eight-entry FIFO ahead of the side queue's pair. A dump of full tables takes 168 clocks in the default build and 579 in the maximum.
     - top_stats_dump_time, top_max_stats_dump_time, merger_stats_rate, merger_max_stats_rate
   * - 87
     - The constraints that synthesis, the layout and its report read had no clock uncertainty and no clock transition, so the layouts kept no setup margin for jitter and no hold margin for skew.
     - Medium
     - Fixed. ``syn/pd_top.sdc`` sets 60 ps of setup and 25 ps of hold uncertainty and a 40 ps clock transition, and a layout whose flow or report drops one of them fails.
     - make pnr (README, Layouts)

Time loads in the trace path
----------------------------

These faults were seen at the ports of ``pd_top`` on legal input after the
mends above. The top-level tests were written from the specification alone,
without the RTL, and each failed on the revision before its fix. They pass in
the simulator with ``make test TEST_TOOLS=sim`` but for the listed known
issues named in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 88
     - Codec on, memory ring in AXI stop mode. While the bus held the packer, loads in 20 to 60 consecutive clocks, or 20 to 30 loads 20 to 40 clocks apart, filled the codec's queue of 16 pending loads, because a load left it only once the codec's watermark, which stood still, had passed it. ``ap_load_room`` fired in every run, and with assertions off a command after a load was once written with a one-byte delta.
     - High
     - Fixed. The codec compares no record with its queued loads (row 83), and the queue only places a held run. When it is full its last entry widens over the newer loads, and a held run whose last member lies inside the wide entry stays open with its record time and the codec's bound held at that member. The trace FIFO's load queue is sized from the longest wait of a lane in the skid buffers, so it never widens.
     - top_codec_loads_held_a_1 to _3, top_codec_loads_held_b_1 to _3 (known issues: a load lost in a side gap after the release), top_codec_loads_every_clock_1 and _2, top_min_loads_every_clock, top_codec_forms_held_1 to _5, top_codec_forms_tight_1 to _3, and the controls top_loads_held_* (top_loads_held_b_1 a known issue in Verilator), top_forms_held_*, top_forms_tight_1
   * - 89
     - Codec off. A load in the two clocks before a violating RD or in its tap clock delayed the violation record to 17, 18 and 19 clocks (16 allowed), 21 in the maximum build and 19 with two loads or with busy ranks. The load's record waited in the side queue's late pairs for the skid gaps' bound, then passed two pair FIFOs and the side register, and the side bound kept the sent record's time a clock more.
     - High
     - Fixed. The loads and statistics join the triggers in an early pair, where they wait ahead of time, and a final pick moves the early head or the skid gaps' root straight into the side register against the skid gaps' live bound. The side bound is that of the clock, because the merger's side leaf keeps its own bound at the last record it has passed on.
     - top_viol_latency_load, top_viol_latency_two_loads, top_viol_latency_load_traffic, top_max_viol_latency_load (``make latency``)
   * - 90
     - Codec on. A load 1 to 3 clocks after a violating RD delayed its record to 17 clocks, and a load after a refresh run's member to 17 to 19, because every bundle passed the codec's input buffer while a load was queued, a clock more than a bundle that skips it. The cases of row 89 were late by the same clocks with the codec on.
     - High
     - Fixed with rows 83 and 89. A bundle skips the buffer whatever loads are queued.
     - top_codec_viol_latency_load, top_codec_viol_latency_two_loads, top_codec_run_load, top_max_codec_viol_latency_load (``make latency``)
   * - 91
     - Codec on, five to eight commands in every clock on one subchannel with a load in every second clock. A form of the trace FIFO's load marks that widened a full queue of four spans gave commands with no load before them an absolute time, which the shortest form forbids. Found by the tests while the marks were made.
     - Medium
     - Fixed. The trace FIFO's load queue holds nine spans in the default build and 28 in the maximum, enough for every load that the released time has not yet passed, and ``ap_load_room`` checks it.
     - top_codec_forms_overload_2 and _3, top_codec_forms_overload8_2 and _3, and the controls top_forms_overload_*
   * - 92
     - Codec on, rank 1 of both subchannels busy, a load that keeps the offset in the RD's tap clock. The violation record took 17 clocks because the bundle ahead of it ended a trace block in the packer, which then took nothing new for a clock.
     - Medium
     - Fixed. A clock's chunk may reach past a block end: the packer places the records that fit, the padding, the next block's sync record and the records behind it in the same clock, unless the ring ends capture at that block start or a trigger's freeze point is open, so the loop is free for the next bundle in the next clock. ``make latency`` measures 16 clocks.
     - top_codec_viol_latency_load_traffic (``make latency``), buffer_cross_1 and _2 and the clock check of every tb_buffer test

Block ends and loads behind a backlog
-------------------------------------

These faults were seen at the ports of ``pd_top`` on legal input. The
top-level tests were written from the specification alone, without the RTL,
and the tests of rows 93 and 94 failed on the revision before their fixes.
They pass in the simulator with ``make test TEST_TOOLS=sim`` but for the
listed known issues named in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - No
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 93
     - Codec on, tRCD pairs every 6 to 8 clocks on both subchannels, with and without traffic of rank 1. A violation record that opened a trace block, or followed a block end closely, took 17 clocks (2 of 384 pairs alone, 14 to 29 of 1,280 with traffic), because the packer wrote the next sync record and the records left over a clock after the padding and took no new bundle in that clock.
     - Medium
     - Fixed in the default build with row 92's change: the padding, the sync record and the records behind it go in one clock. In the maximum build, whose 152-byte sync record rarely fits behind a block end in a chunk, a clock that places a sync record may fill the packer's whole window of four lines, and every pair takes 16 clocks.
     - top_codec_viol_latency_block_end, top_codec_viol_latency_block_traffic to _3, the controls top_viol_latency_block_end and _block_traffic (``make latency``), top_max_codec_viol_latency_block_end and top_max_codec_viol_latency_block_traffic, and top_blocks_* for every capture mode at block ends
   * - 94
     - Codec on or off, a skid backlog of a few clocks and a time load in every clock. The straddle flag of a violation record, and of a REF_POSTPONE report, read 0 where a load took effect after the reference and at or before the later command, because the checker kept only its four newest loads, which newer loads had pushed out by the time the waiting command reached the rules.
     - Medium
     - Fixed. The checker keeps a bit a clock for a window that spans the skid buffer's longest wait and the stages after it (15 clocks in the default build, 54 in the maximum), and the newest load that left the window. The window rests on the skid wait bound, which assertions check in every run (check:load-window-bound).
     - top_straddle_backlog, top_codec_straddle_backlog, top_max_straddle_backlog, top_straddle_postpone, top_codec_straddle_postpone, checker_straddle_backlog, checker_straddle_postpone, checker_load_backlog, checker_max_load_backlog
   * - 95
     - A REF_POSTPONE report whose subchannel issued nothing between its last command and the rise, with a load moving the base in between, reads the rise's timestamp in the base of the last command, and the trace decoder finds the record out of internal-time order.
     - Low
     - Fixed. The specification places both timestamps of a time-driven report in the base that stamps the rise's clock. The checker keeps the time base's stamp of each clock of the load window and stamps a rise from its own clock's entry. The timing model stamps it the same way and had used the base of the first command after the rise, which also differed from the checker behind a backlog with loads (checker_straddle_postpone in Verilator).
     - top_postpone_idle_base, top_straddle_postpone, checker_straddle_postpone (timestamps checked against the base of the rise's clock)
