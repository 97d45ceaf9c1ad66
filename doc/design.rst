Perdido-DTC microarchitecture
=============================

This document describes the units inside ``pd_top`` and what passes between
them. What is visible at the ports and registers is specified in
``interface.rst``. Clock numbers count from the edge that samples a slot at
``tap_i`` (clock 0).

Pipeline
--------

::

  tap_i --> pd_ingress --lanes--> pd_bank_tracker --> pd_timing_checker --> violations
                |                       |                                      |
            pd_timebase            annotated lanes                       pd_side_queue
                |                       |                                      |
           time-load records      pd_trace_fifo --> raw format / codec --> pd_merger --> pd_packer
                                                                                          |
                                  APB <--> pd_regs <----------------------------> pd_trace_buffer

The event half (ingress, tracker, checker) never stalls. The trace half may
back up behind the packer and loses records only at the trace FIFO and the side
queues, where every loss is counted and reported by a gap record.

Violation-record latency
------------------------

The record of a violation is written after the record of the later command
of its pair, and the merger releases either only when every source's bound
has passed it. The command's path through the tree and the bound of the
slowest source therefore set the latency. In ``top_viol_latency`` the steps
fall on these edges, counted from the edge that samples the later command:

==== ==================================================================
Edge Step
==== ==================================================================
5    violation event in the checker's output register
6    violation record in its side queue
7    violation record in the buffer of the violations' node
8    command record in the buffer of the commands' node, the violations'
     node's selection, which the join node sees
9    the commands' node's selection, which the root sees
10   the side leaf's bound past both records
11   the join node's selection of the violation record, with its bound
     past the command
12   root selection of both records
13   the merger's output register
14   packer placement register, the bundle taken by the loop in its
     arrival clock, also where it or the bundle ahead ends a block
15   closed and open lines at the packer's outputs, with their banks,
     line addresses and write enables
16   line written into the trace buffer
==== ==================================================================

With the codec on, the command record takes two more clocks through the
codec, and the root still selects it with its violation record at edge 12.
The edges below were read from a trace of ``top_codec_viol_latency_other``
in the simulator, in which a PREpb of subchannel 1 shares the RD's tap
clock:

==== ==================================================================
Edge Step, codec on
==== ==================================================================
7    command bundle in the trace FIFO's output register
8    bundle in the codec's first stage, the trace FIFO's bound past it
9    coded record in the codec's head register, sent to the command
     leaf, the codec's bound past it
10   command record in the buffer of the commands' node, the leaf's
     registered bound past it
11   the commands' node's selection of both subchannels' commands, with
     its bound past the violation record, the join node's selection of
     the violation record
12   root selection of both records
13   the merger's output register
==== ==================================================================

The violation's steps and the side leaf's bound fall on the raw edges. A
sender's bound leaves out the records that it sends in the clock in which
that bound is shown, because the leaf sees those records on its input port
in the same clock. The trace FIFO's bound therefore passes a bundle at the
edge at which the bundle moves on, and the codec's bound passes a new head
at the edge at which it loads it, when its credits already cover that head
and neither a held run nor a refresh in its first stage could write a
record below the next bundle. The leaf's registered bound is the first
record it keeps after the clock's take, or the sender's bound once every
record is passed on, so it passes the command at edge 10, and the
commands' node selects a command of the other subchannel of the same tap
clock together with it at edge 11. Before this, each bound passed the
command a clock later, and the commands' node took the RD only at edge 12
whenever the other subchannel's leaf had passed on a record of the same
tap clock, which cost a clock (17 clocks in
``top_codec_viol_latency_other``). The commands' node also forms its own
bound from each command leaf's bound of the clock (the lower of the leaf's
first queued or arriving record and the sender's bound of that clock), and
not from the leaf's registered bound. Its selection compares against the
registered bounds, so that no input port reaches the selection.

A refresh that joins or opens a held run is not written with its bundle.
The held run takes the member at edge 9, and in the clock after that the
codec's bound is capped by the CK after the new last member rather than by
the member itself (pd_codec and pd_codec_format), so the bound register
passes the member at edge 10, as it passes a command that is written. With
the member as the cap it passed at edge 11, and ``top_codec_run_viol``
measured 17 clocks. These edges were worked out from the RTL and not read
from a trace.

``make latency`` measures 15 clocks in the simulator in the default build
with the codec off and 16 with it on, also with a command of the other
subchannel in the tap clock and for the members of a refresh run
(``top_codec_run_viol``), and 16 in the maximum build with the codec on and
off. The packer's steps were read from a trace of the
two-stage packer and were not traced on this revision.

A block end costs the violation record none of these clocks. The packer
places the padding, the next block's sync record and the records behind it
in the clock of the bundle that meets the block end, so its loop takes the
next bundle in the next clock (pd_packer). In one pair of
``top_codec_viol_latency_load_traffic`` the bundle ahead of the violation
record ends a block with a time-load record that does not fit the bytes left,
and ``make latency`` measures 16 clocks there, and 15 with the codec off
(``top_viol_latency_load_traffic``). When the packer placed the sync record and the rest of such a
bundle in a clock of its own, that pair took 17 clocks. These edges were
worked out from the RTL and the measured figures, not read from a trace.
In the maximum build with the codec on, the 152-byte sync record and the
violation record behind it fit the clock because the packer may then fill
its whole window, and ``make latency`` measures 16 clocks for all 384 pairs
of ``top_max_codec_viol_latency_block_end`` and all 1,280 of
``top_max_codec_viol_latency_block_traffic``. With the chunk alone, 2 of the
384 and 14 of the 1,280 took 17.

The sequencer publishes its trigger-record bound from its loop at clock 9
(Trigger unit), and the side leaf takes that bound straight from the
trigger unit's register, so an armed sequencer holds the merger back no
longer than a disarmed one. The side leaf's bound is then the skid
gaps'. The pairs that merge the skid gaps register their bounds, which
would cost a clock a level, so the side queue forms the late stream's
bound in a tree of its own, two levels a clock (pd_side_queue). Between
the skid queues and the side stream's bound register it passes no
register in the default build and one in the maximum build, whose eight
skid queues pass three levels. The maximum build's commands reach the
root on the default build's edges, so both builds now meet the 16-clock
target. With the codec off the default build's side leaf's bound runs a
clock ahead of the first table, which a probe of the side leaf in a copy
of the RTL showed (not a make target), and its records are written at
edge 15. The later edges of that path were not traced again.

A system-time load near the later command costs the violation no clock in
that build. The load's record is stamped at phase 0 of its clock, below a
violation of the same clock, and it waits in the side queue's early FIFO
until the skid gaps' bound passes it. The final pick sends it in the clock
in which that happens, and the side stream's bound passes it one clock
later, which the side leaf's clock ahead absorbs. These edges were worked
out from the RTL. ``top_viol_latency_load`` moves the load from 6 clocks
before the RD's tap clock to 3 clocks after it, and ``make latency``
measures 15 clocks at every distance in the simulator with the codec off.
Before, the record passed the late root pair's FIFO and the FIFO of the
pair that joined the triggers after the skid gaps' bound had passed it, and
the side bound kept its time a clock longer, which gave up to 19 clocks.

This bound runs above the sequencer's whenever the sequencer lags. A
sequencer record that then reaches the side queue pulls the side stream's
bound back to its own time, and that bound has no class, so it falls below
the trigger-class key that the side leaf may already have sent. The side
leaf therefore holds its bound at or above the one it has sent. That key
still lies below every record to come, because the sequencer's records are
at or above their own key and the rest of the side stream is at or above
the side stream's bound. With the hold taken out of a copy of the RTL,
``merger_sources`` fails on ``ap_bound_never_falls``, and before the hold
was added the same tree made it write a command record twice. The armed
tests measure the same figures as the unarmed ones, so the side stream's
bound was left without a class.


Interfaces between units
------------------------

The whole top closes at 550 MHz only if every path is timed in some run that
sees it whole. Each unit below is synthesized and laid out alone with its
ports under the 30 percent delays of ``syn/pd_top.sdc``, so a path that runs
from one such unit through another in one clock is seen by neither run.
Every output that another unit reads therefore comes straight from a
flip-flop of the unit that drives it, and no unit forms an output from
another unit's output in the same clock. A receiver may place logic between
its input port and its first register. ``pd_merger`` is one unit, its nodes
timed by its own run. The side queue and the pairs that merge the late
streams ahead of the side leaf belong to the merger's side.

Three kinds of flow control are used between units, and none of them carries
a take or a ready that one side forms from the other side's data in the
clock.

Credit push
  The sender drives up to ``W`` records, packed from index 0 and in time
  order, and a bound, all from its own flip-flops. Records are valid for the
  one clock in which they are sent. The receiver keeps a queue of ``D``
  entries and returns, from a flip-flop, the number of records that left it
  in the clock before, whether they were taken from the queue or passed
  straight on. The sender starts from ``D`` credits after reset, sends ``n``
  records only with at least ``n`` credits, and adds the returned count. The
  receiver accepts every record that arrives, and may pass records from its
  input port straight on in the clock they arrive when its queue is empty, so
  a credit push costs no clock on an idle path. A credit comes back two edges
  after its record is sent, so ``D`` is at least ``2W`` for a sender that
  sends ``W`` records in every clock. The sender's bound is at or below the
  internal time of every record it has not yet sent, including those that
  wait in its output register for credits. It may leave out the records
  that it sends in the clock in which the bound is shown, because the
  receiver sees them on its input port. The receiver uses that bound in
  the clock it arrives, and its own bound is the lower of its first queued
  record and the sender's bound.

Registered ready
  The sender offers a bundle with ``valid``, and the bundle moves in a clock
  in which the receiver's ``ready``, a flip-flop, is high. A high ``ready``
  promises room for one bundle whatever else happens in that clock, so the
  receiver sets it from its occupancy with the clock's own move counted, and
  holds what arrives while a low ``ready`` travels.

Registered event
  A level or one-clock event that the receiver samples, such as a capture
  flag, a flush request or a counter increment. The receiver must not need
  it in the clock it is formed.

Bounds and watermarks are registered by their senders. A bound may lag,
which only holds the merger back. It may run ahead of its records only while
it stays at or below every record in flight, including the entries that a
receiver holds while its ready or its credits travel. Configuration reaches
the units from registers of ``pd_regs``, and a unit that must see a write in
the next clock keeps its own copy.

The merger's output is its root's selected records in flip-flops. The
packer's ready is a register that is high only while its loop holds no
records, and a bundle that arrives in the clock in which the drain's hold
lands is kept in the loop's registers. The drain
forms its hold of the trace buffer in a register of its own, beside the
packer's hold.

A unit's register window answers a request of ``pd_regs`` from a flip-flop
one clock after the request. ``pd_regs`` forms ``PRDATA`` from that response
in the same clock, so the wait states of the specification stay as they are.

======================== ====================== ============================================== ================ ======
From                     To                     Signals                                        Kind             Clocks
======================== ====================== ============================================== ================ ======
pd_timebase              ingress, trigger,      stamp time and timestamp, current time,        registered event 1
                         stats, trace path,     load seen and its time, time-load record
                         checker, packer, regs
pd_ingress               checker, trigger,      lanes, drops, ``released``                     registered event 1
                         stats, trace path
pd_checker               trace path             delayed lanes, drops and ``released``          registered event 1
pd_checker               trigger, side queue    violation events, violation watermark          registered event 1
pd_checker               stats, regs            margin sample, per-rule minimum and counts     registered event 1
pd_trigger               side queue, merger     trigger record and its bound                   registered event 1
pd_trigger               top                    ``trig_o``                                     registered event 1
pd_stats                 side queue             statistics record and bound, ``ready`` back    registered ready 1
pd_qualifier, trace FIFO codec                  command bundle, marks and bound                registered ready 1
trace FIFO               merger (codec off)     command records and bound, credits back        credit push      0
trace FIFO               side queue             skid-gap records and bound, credits back       credit push      1
trace FIFO               regs                   drop count, gap event                          registered event 1
side queue               regs                   drop count, gap event                          registered event 1
pd_codec                 merger                 coded records and bound, credits back          credit push      0
side queue, late pairs   merger                 violation and side records, credits back       credit push      0
pd_merger                pd_packer              merged bundle, ``ready`` back                  registered ready 1
pd_merger                pd_packer              bound behind the output register               registered event 1
pd_packer                trace buffer           lines with bank, line address and write        registered event 1
                                                enables, open line, counts, block and trigger
                                                events, ``stop_passed``
trace buffer             packer, trace path,    capturing, intake, ending, discard, trigger    registered event 1
                         drain, regs            settled, limit block, status and pointers
pd_axi_drain             packer, trace buffer   hold, drain hold, flush                        registered event 1
pd_axi_drain             trace buffer           staged-line read, ``ready`` back               registered ready 1
trace buffer             pd_axi_drain           staged line                                    registered event 1
pd_regs                  every unit             settings, unit-window requests                 registered event 1
every unit               pd_regs                unit-window responses                          registered event 1
======================== ====================== ============================================== ================ ======

A registered event costs the clock in which it is formed, which the budgets
below count inside the sending unit. A credit push costs no clock while the
receiver's queue is empty, because the records pass from the input port to
the node's buffer in the clock they arrive.

The boundaries are checked by a synthesis of the reduced build in which every
unit above is kept as a module in its place (``make synth-boundaries``). It
lists each path that leaves a unit by an output port and ends in another unit
in the same clock, with its slack, its start and end points and the ports that
it passes. An endpoint whose path starts outside the unit that it leaves is
reached through that unit, which the rule above forbids whatever the slack. A
registered output that the receiver reads through logic is listed too, and
must meet the clock like any other path.

Latency budgets
~~~~~~~~~~~~~~~

Both targets are counted from the edge that samples the slot at ``tap_i``
and hold with the queues empty, in the default and the maximum build, with
the codec on and off. The violation record follows its later command, so its
latency is the later of the command's path and the violation's path, and the
merger also waits for the side leaf's bound, which passes the later
command's time in the clock before edge 10.

The budget gives each unit its clocks on the command's path. The release
column is what the release revision spends in the default build with the
codec off, read from a trace of ``top_viol_latency`` (see Violation-record
latency above). The release revision's codec adds two clocks ahead of the
merger, and its latency was never measured.

======================================== ============ ==================
Command's path, edge at which it ends    Release raw  Budget, both builds
======================================== ============ ==================
command bundle at the trace FIFO's       7            7
output register
bundle in the codec's first stage        --           8
codec's pushed records                   --           9
command record in a node buffer          8            8 raw, 10 codec
merger output                            12           13
packer lines, bank and line address      15           15
line written into the SRAM               16           16
======================================== ============ ==================

The codec's two clocks are found in the merger, which takes three clocks
from a command node's buffer to its output instead of four, and in the
packer, which forms its lines, their banks, line addresses and write enables
in two clocks after the merger's output instead of three, so that the trace
buffer only steers them onto the macros. With the codec off the records
wait for the side leaf's bound, so the raw path keeps the same edges from
the merger on. The trace FIFO hands a bundle straight to its output
register, or to the codec's input register, when it is empty. The codec
reads the trace FIFO's output register as its input register, because a
bundle that finds the codec's buffer empty goes straight into its first
stage. The commands' node takes its leaves' bounds of the clock for its own
bound (Violation-record latency), and with that ``make latency`` measures
16 clocks in the default build with the codec on, and 15 with it off.

On the edges of the table the side leaf's bound passes the later command's
time at edge 10 only if the sequencer's bound has passed it at edge 9. An armed sequencer whose step
writes a record used to hold the bound at the step's first position until
the record left at clock 13. The sequencer's bound now reaches the side leaf
from its own register, as a key with the trigger class, and an armed step
counts from clock 7 at the first position where a record-writing branch
holds. A trigger record written at the later command therefore holds its
violation record back by no clock. ``make latency`` measures 15 clocks for
``top_viol_latency_armed`` and 16 for ``top_codec_viol_latency_armed``, as
without the sequencer, with ``trig_o`` at 10 clocks in both. A step whose
violation branch writes no record (action word zero) or only writes one
gives the same figures (``top_viol_latency_armed_zero``,
``top_viol_latency_armed_record`` and their codec forms).

The maximum build's eight command leaves spend three levels of two clocks
below the root in the release (19 clocks raw), so its commands' side must
reach the root within the default build's clocks, with a node over more
leaves or fewer levels. The commands' node of all subchannels does this,
and with the late stream's bound formed in a tree of its own the maximum
build meets 16 clocks (``make latency``, Violation-record latency). The violation's path (event at edge
5, record in the violations' node at edge 7) has room in every mode.

========================================= ======= =======
Trigger path, clock                       Default Maximum
========================================= ======= =======
comparator hits                           2       2
records ordered, cross terms              3       3
records placed in order                   4       4
violation events met, conditions          5       5
first exits and end-of-step results       6 to 8  6 to 8
the loop, fire registered                 9       9
``trig_o``                                10      10
========================================= ======= =======

The default build composes the end-of-step table in groups of four
positions at clock 7 and joins the groups by selection at clock 8. The
maximum build's step holds 41 positions against 11, so it composes blocks
of six positions apart at clock 6 and chains the seven blocks over clocks 7
and 8. Neither adds a clock before ``trig_o`` (pd_trigger).

Shared types
------------

``pd_pkg`` holds the configuration struct, the command, record-kind, class,
timing-register and rule enums, and the structs that pass between units.

============== ===================================================================
Type           Use
============== ===================================================================
pd_slot_t      one tap slot (default of the ``slot_t`` type parameter)
pd_lane_t      one command on a record lane: tap fields, internal time ``itime``,
               full trace timestamp ``ts``, and the open row added by the tracker
pd_lanes_t     the five lanes of one subchannel in one clock, oldest in lane 0,
               valid lanes packed from lane 0
pd_drop_t      skid-buffer losses of one subchannel in one clock, with the ranks hit
               and the phase of each rank's first dropped command
pd_crec_t      a record of a subchannel's command stream, up to 16 bytes
pd_rec_t       a record of any kind, up to 32 bytes
pd_line_t      one 512-bit trace line
pd_viol_t      a violation event before formatting
pd_margin_t    a checked pair's margin with its tag
pd_ctrl_t      the CTRL register fields
============== ===================================================================

A record struct carries its bytes (byte 0 in bits 7:0), its length in bytes,
its class, subchannel, internal time and full trace timestamp. The merger uses
``itime``, ``cls`` and ``subch`` to order; the packer uses ``ts`` for the sync
record.

Units
-----

pd_timebase
  Counts DFI clocks and applies loads. It supplies the ingress with the
  internal time and the trace timestamp of phase 0 of the clock it stamps,
  with any load already applied, so the ingress adds only the phase. It
  supplies the checker with the internal time of the most recent load (for
  the straddle flag). It emits a time-load record per load to its side
  queue.

  A load writes ``systime_i`` into the stamp register through a multiplexer
  only, so the slots sampled in the load clock are stamped in the new base.
  The time offset has no register. In every clock it equals the stamp
  register less the stamp's internal time, and the units that need it form
  it from the two: the side queue takes a software trigger's timestamp
  straight from the stamp register (pd_side_queue), and ``pd_regs``
  subtracts the two for a read of ``TIME_OFFSET_LO`` or ``TIME_OFFSET_HI``.
  Both therefore see a load from the clock after the load clock, as the
  stamps do. An offset register written from the stamp registers would hold
  the new offset only from the second clock after the load clock, and one
  written from ``systime_i`` in the load clock would put a 64-bit
  subtraction behind a late input. Every output of the unit, ``now_o`` and
  the time-load record included, comes from a register, and ``systime_i``
  reaches only the stamp register's multiplexer.

  ``make synth-unit UNIT_TOP=pd_timebase`` gives 1,404 cells and 327
  flip-flops. Its worst path runs through the clock counter's carry into its
  high half, with 245.0 ps to spare by ideal clocks before repair and 291 ps
  by the synthesis estimate of the layout. With the offset register (1,682
  cells, 375 flip-flops) the worst path was the register's subtraction, at
  -21 ps by ideal clocks and +3 ps by the estimate.

pd_ingress
  One instance for all subchannels. Per subchannel it registers the slots,
  stamps them and writes the occupied ones into a 32-entry skid buffer that
  releases up to five per clock. A small release stage across subchannels keeps
  the skid buffers in step. Per subchannel it outputs the lanes, the drops of
  the clock and ``released``, the internal time before which every command has
  left (on a lane or dropped).

pd_bank_tracker and pd_timing_checker
  One pair per subchannel. The tracker holds the state table, resolves
  references within a clock and annotates the lanes with the open row. Lanes,
  drops and ``released`` leave the tracker delayed by the same fixed number of
  clocks, so ``released`` stays a valid bound for the lanes it accompanies. The
  checker computes spacings and margins, applies priority and emits violation
  events, per-rule counts and margin samples.

  Skid drops reach the tables as a barrier that gives, per rank, the lane
  positions (0 to 5, where 5 is the end of the clock) before which a drop of
  the rank falls. A drop that is later than the rank's refresh deadline is
  marked apart, so a debt rise between the same two lanes is taken first.
  The drops of one clock all come from one tap clock, and the skid buffer
  reports the phase of each rank's first dropped command with them. A drop
  that hits several ranks is therefore compared with each rank's deadline at
  that rank's own command, while its lane position is taken from the first
  dropped command, because no kept command lies between the two.
  ``pd_drop_queue`` holds the drops of eight clocks in a shift register and
  applies in one clock every drop that ``released`` has reached, so a backlog
  that the skid buffer releases at once is placed exactly. A drop that finds
  the queue full goes to a span per rank, its first and last drop time, and
  the span marks every lane position from the first to the last. A span
  starts at the rank's own first dropped command. Queued drops and spans keep
  the low 16 bits of their times.

  The refresh tracker keeps each rank's two debt bounds in offset form: the
  low bound as its height above minus ``REF_PULLIN`` and the high bound as its
  depth below ``REF_POSTPONE``. Both clamps are then compares with zero, and
  the limits enter only in the rule evaluation, which turns the two offsets
  back into the debt and the refreshes ahead. The bounds are counts, so when
  either limit is written the offsets are moved by the change as they are
  written back, and the rule evaluation takes the limits one clock late, as
  the tracker saw them. ``pd_checker`` delays the whole set of limits, not
  only these two, so the other rules take the same clock's limits, and the
  RAA tracker, whose compare with ``RAAMMT`` falls in the rule evaluation's
  clock, reads the same copy. The margins and records are formed a clock
  after the rule evaluation, from a second delayed copy, so a check, its
  margin and its programmed value read the same limit. Both bounds rise at
  the single
  deadline per rank that the lane preparation compares, which is why the low
  bound skips a rise instead of restarting its phase. The tracker takes at most
  one rise per rank in a clock, and after a skid backlog ``released`` can jump
  by several clocks, so ``pd_checker`` raises a nonzero tREFI below 128 CK to
  128 before the tracker sees it. The rise sits before the first valid lane
  that is later than the deadline. Empty lanes do not count as later, because
  the drop queue places a drop that no lane follows at the end of the clock,
  and an earlier drop there must still come ahead of the rise.

  A pause bit per subchannel is set in every clock in which tREFI is zero and
  held until a lane arrives. While it is set the deadline compare sees no
  started rank. In the first clock with a nonzero tREFI and a lane, every
  rank's deadline is loaded with lane 0's time plus tREFI, the sum that a
  restart at lane 0 would take, unless the rank restarts in that clock.
  Neither the pause nor the load touches the sums and clamps of the bounds.

  The tracker does not walk the lanes with the bounds. A run of refreshes
  with at most one rise among them has a closed form, because ``n``
  refreshes take a low bound ``L`` to ``L - n`` when ``L`` is at least ``n``
  and to zero with skip otherwise, and raise the high bound by ``n`` less
  one for a held bound. The stored bounds are compared with every count that
  a clock can bring, straight from the registers. Every stored bound plus
  every delta that a clock can bring (-5 to +1 for the low bound, -1 to +5
  for the high bound) is also summed from the registers, with the limits of
  the next clock taken in the last add. Per rank the clock then reduces to
  three results that are formed side by side:

  * Bounds from the stored ones. The rank's refreshes of the clock are
    counted ahead of and behind the rise position, and the counts pick the
    clamp tests and then one of the sums. This applies only when no drop of
    the rank falls in the clock, so the rise here is the due deadline alone
    and no drop position enters.
  * Bounds from a restart. Both count up from zero, and the low bound is at
    its floor with skip once a refresh follows the restart.
  * No bounds, for a rank that ends the clock unstarted.

  Prefix terms over the lane positions give whether the rank is started
  ahead of each lane, the lanes at which a refresh restarts it and the last
  of these, and only this choice depends on the drops. The deadline of a
  restart is chosen by the last restart lane directly. The same counts taken
  up to each lane give the high bound that the lane's REF_PULLIN check
  measures, and the rise's debt is the stored low bound plus one less the
  refreshes ahead of the rise, again a choice among sums. The previous
  refresh of a lane is the newest earlier lane of its rank with a refresh,
  or the stored last refresh. None of the per-lane outputs feeds the stored
  state.

  The rank table builds each rank's REFsb set from the lanes whether or not
  the set is known, so a drop reaches a refresh completion only through the
  known bit. A set is read only while it is known, and the REFab that makes
  it known clears it, so the set that is read is the same. The drop queue
  takes a queued drop when ``released`` has reached it and every older
  entry, and places it at the first lane that is not older, each as one
  flat term per entry.

  The checker builds a postponement event for every rank whose rise breaks the
  limit, with the rank's last refresh (kept by the checker from the lanes) as
  reference, and merges these events with the lanes' events by internal time
  into the six outputs of the subchannel. Events that do not fit wait in a
  carry of ``NumRanks`` entries and leave first in the next clock, and the
  violation watermark is held below the oldest of them. An assertion checks
  that the carry never overflows. The tracker's single report slot is no longer
  used.

  ``pd_checker`` keeps the time loads by clock, because at most one load
  takes effect in a clock, at phase 0. A shift register of ``LoadWindow``
  bits has a bit for each clock back from the anchor, the clock of the load
  now at the inputs. The first load after reset sets the anchor (in low
  bits) and the clock of the window's oldest bit (the tail, at full width),
  and both count clocks from then on. A flag marks a tail that still lies
  before clock 0. A load that leaves the window is kept at full width as
  the newest load before it, with its distance to the tail in clocks. The
  newest load at or before a lane or a rise is the lowest set bit at or past
  that time's index (the anchor less its clock, in low bits), or else the
  kept load, so the number of loads is not limited.

  The rule evaluation forms a lane's gap to a load in the window from the
  two indices and the lane's phase, and to the kept load from the kept
  distance and the lane's distance to the tail, so it has no wide
  subtraction. The previous refresh of a REF_PULLIN record, which is kept
  at full width, is placed by its index when it is not older than the tail
  and compared with the kept load on the whole clock. For a postponement
  report the loads after each candidate reference are formed before the
  last refresh is chosen: a lane's by its index, since the lanes lie in the
  window, and the stored refresh's also by the compares with the tail and
  the kept load.

  Beside each bit the window keeps the time base's stamp of that clock,
  the timestamp of its phase 0. The stamp reaches the checker in step with
  a load of the same clock, so it shifts into the window with the load's bit
  and needs no arithmetic. A postponement report is stamped from the entry
  at its rise's index, plus the rise's phase, which puts the rise in the
  base of its own clock even when the subchannel issued nothing since a
  load moved the base. Until the first load the window does not count
  clocks and the offset is still zero, so a rise then reads its internal
  time. The stamps take ``LoadWindow * TsWidth`` registers (720 in the
  default build, 3,456 in the maximum) and a choice among ``LoadWindow``
  entries for each rank of each subchannel, in the rule evaluation's clock.
  The tracker keeps no offset of its own.

  The window spans the longest time from a load's arrival at the checker to
  the rule evaluation of a lane or rise of the load's clock or earlier. A
  load arrives in the clock after its own. A lane reaches the checker three
  clocks after its own clock plus its wait in the skid buffer, at most
  ``W = (SkidDepth * NumSubch - 1) / 5`` clocks (Trigger unit), and its rule
  evaluation follows one clock later, or two with InputStage. A rank takes
  at most one rise a clock, tREFI is at least 128 CK, and a deadline is
  passed only by the released time, which never lies below the oldest
  record still held, so a rise is no older than a lane of the same clock
  can be. The largest index is then ``W + 2`` (``W + 3`` with InputStage),
  and ``LoadWindow`` is ``W + 3`` (``W + 4``): 15 in the default build, 54
  in the maximum and 9 with one subchannel. The bound rests on the skid
  buffer's wait, which is an argument and not a proof. In every simulation
  ``ap_lane_in_window`` (pd_rule_eval) and ``ap_rise_in_window``
  (pd_timing_checker) check that each lane and each rise taken lies in the
  window once a load has arrived, and ``ap_load_in_step`` (pd_checker) that
  each later load arrives in the clock that the anchor has counted to. The
  anchor counts the same clocks as the time base, so a load out of step
  would be a fault of the time base.

  Every output of ``pd_checker`` that another unit reads is a register of
  the checker, with no logic after it:

  ======================================== ==================================
  Output                                   Register
  ======================================== ==================================
  delayed lanes, drops, ``released``       output stage of ``pd_timing_checker``
  violation events, violation watermark    output stage of ``pd_timing_checker``,
                                           clock 5
  per-rule counts, skipped checks          ``pd_checker``, a clock after the
                                           output stage's counts
  minimum margins                          the minimum registers of
                                           ``pd_margin_min``, fields selected
  margin sample                            ``pd_margin_min``
  ======================================== ==================================

  The minimum-clear pulses of ``pd_regs`` reach only the minimum registers.

  Synthesized cut to one subchannel and one rank (``make synth-unit
  UNIT_TOP=pd_checker_reduced``, inputs registered by the wrapper), the
  checker with the load window and the line of stamps has 336,087 cells,
  53,641 of them registers. With ideal clocks before repair the worst slack
  is -255.6 ps, inside the margin lanes, and by the layout estimate the
  clock is met with 55.2 ps to spare, on the RAA tracker's refresh count
  into its sums. With the load window alone the same run gave -641.0 ps,
  from the input lanes through the drop queue and the barrier into the
  stamps of the references in slots 2 and 3 of the tracker's lanes, with the
  20 worst endpoints (-604 to -641 ps) all in the tracker's lane stage, and
  +12 ps by the estimate, inside the margin lanes. Timing reports added to a
  copy of the synthesis script gave the same netlist and, for the load
  window's own endpoints, +71.5 ps (the full-width straddle), +87.2 ps (the
  postponement straddle), +292.6 ps (the gap) and -83.3 ps (the tail's load
  at the first time load, from the load input through its subtraction) with
  ideal clocks. The unit meets the clock after layout (README, Layouts).

  The figures of the same run moved with these changes:

  ============================================== ============ ==========
  Revision                                       Ideal clocks Estimate
  ============================================== ============ ==========
  release                                        -416.9 ps    -237.8 ps
  split spacing and carry-save compare           -441.6 ps    +24.9 ps
  bank and bank group of the one-hot choice ORed -364.8 ps    +1.5 ps
  REF_PULLIN timestamp summed in halves          -329.9 ps    +9.8 ps
  four recent loads (the revision before)        -347.4 ps    +43 ps
  load window                                    -641.0 ps    +12 ps
  line of stamps for postponement reports        -255.6 ps    +55.2 ps
  ============================================== ============ ==========

  The second row includes the auto-precharge limits summed for both
  closers. The release's worst path by ideal clocks ran from the input
  lanes through the decode and the bank table into the tracker's lanes (the
  RD reference of a PRE), and by the estimate through the spacing adder
  into the rule evaluation. The second row's ran from a drop-queue entry through the
  barrier into the bank of a PRE's WR reference, the third's from a rank's
  refresh deadline through the drop queue's late compare into the stamp of
  an ACT reference, and by the estimate from the rule evaluation through
  the REF_PULLIN timestamp sum into the violation events. The fifth row's
  ran into the RAA counters, and by the estimate from the input lanes into
  the tracker's lanes.

  The worst path by ideal clocks moves far between runs whose changes do
  not touch it. On copies of the RTL, the revision before with five or
  three loads kept instead of four gave -337.4 and -214.6 ps (+11 ps by the
  estimate both), and the load window with a different reset value of the
  anchor, which no function reads, gave -360.1 ps (+7 ps), each in the
  tracker. A first form of the window, which placed the full-width
  references with a 61-bit subtraction from the tail, put the rule
  evaluation on the estimate's latest path at -12.1 ps.

  The whole checker of the default build (``make synth-unit
  UNIT_TOP=pd_checker``, two subchannels, ports under the 30 percent delays)
  has 926,218 cells, 105,905 of them registers, with the RAA steps read from
  the decrement table (RAA counters). It misses by 762.1 ps with ideal
  clocks, from a lane's time at the input port through the drop queue's
  place compare and the barrier into the bank reference that a precharge
  or all-bank lane takes from the newest open bank, and by 463 ps by the layout
  estimate, on a path from ``released_i`` to the same register. The
  estimate's report of the module's own latest path gives -57.6 ps, from the
  lanes at the input port into a lane's REF_PULLIN count. None of the 20
  worst endpoints lies in the RAA tracker, whose stage from the registered
  sums into the ``RAAMMT`` compare has +19.1 ps by the estimate. That run
  read the decrement of a bank without an ACT lane by index, before the read
  became a select of the table's entries.

  The run before the table gave 921,605 cells and 103,903 registers, -856.9
  ps with ideal clocks into the RAA tracker's decrement sums and -69.9 ps by
  the estimate into the refresh tracker's high debt bound, and the run
  before that -706.4 ps and -91.0 ps, so the port paths move by more than
  100 ps from run to run. A run that also applied the drops last to the
  lanes' view of the bank state and chose each lane's REF_PULLIN count among
  sums of the stored depth gave -866.5 ps with ideal clocks (a lane's time
  through the barrier into a closer register of the bank table) and -527 ps
  by the estimate (``released_i`` into a lane's REF_PULLIN count), so those
  two changes were left out. Every one of these paths starts at a port,
  whose delay of 30 percent of the period the reduced run does not have,
  because its wrapper registers the inputs.

pd_trace_fifo
  One per subchannel. Queues bundles of up to five lanes and accounts for
  losses. While it is backed up, arriving lanes are packed into full bundles,
  so a backlog drains faster than it arrives. A trace-FIFO gap record rides in
  a slot at the front of a bundle. Skid-buffer gaps form a merger source of
  their own, because where a drop falls among the lanes is known only once
  ``released`` passes it. Its watermark is the oldest internal time anywhere in
  its path.

  The first command after the start of each skid-buffer gap record is marked,
  and the codec gives it an absolute time. The start's internal time waits in
  a 16-entry queue until a later lane arrives, and every arriving lane is
  compared with every entry. The starts are kept in time order, so those
  that a lane has passed are the first few, and the queue shifts by a
  one-hot choice of where they end rather than by a count. A skid drop is
  always later than the lanes of its own clock, so the queue holds only
  starts that are newer than every lane that has reached the FIFO. Under
  sustained overload a start can follow every clock while the lanes trail
  the drops by the skid buffer's delay. The depth is not proven;
  top_overload filled six entries, and the assertion ap_skid_marks_room
  checks it.

  A command is also marked when a time load lies after the lane before it and
  at or before its own internal time, because a command stamped at phase 0
  of the load clock is stamped in the new base. The time-load record's
  valid bit and internal time are registered beside the lanes, and the
  loads wait in a queue of their own, apart from the skid starts, which can
  fall on either side of a load. The lanes arrive in time
  order a few clocks after their stamp, so a load enters the queue before
  any lane stamped at or after it. ``ap_load_ahead_of_lanes`` checks that
  order while the codec is on, the only mode in which the marks are read.

  Each entry holds loads in consecutive clocks, from its lower to its upper
  end, so a load in every clock takes a single entry. Loads fall on phase 0,
  so a load of an entry lies between two lanes of its span exactly when
  the two lie in different clocks. A lane is therefore marked when it lies
  at or above an entry's lower end, in a later clock than the lane before
  it (a register keeps the clock of the last lane of the clock before), and
  that lane lies below the entry's upper end. An entry leaves once a lane at
  or above its upper end arrives. An entry at or below the released time,
  which every later lane lies above, leaves as well and sets a flag that
  marks the next lane to arrive.

  The queue is deep enough that a load always finds room, so every mark
  is exact. A record waits in its skid buffer at most
  ``(SkidDepth * NumSubch - 1) / 5`` clocks (Trigger unit), and with empty
  skid buffers the released time at the trace FIFO trails a load's clock by
  four clocks more than the load's own arrival, as read from a trace of
  ``top_codec_viol_latency_load_traffic``. Every queued entry therefore lies
  within that wait plus five clocks above the released time (one clock of
  margin). Entries are separated by a clock without a load, and a load in
  the clock after the last entry extends it, so the queue holds
  ``(wait + 4) / 2 + 1`` entries, 9 in the default build and 28 in the
  maximum. ``ap_load_room`` checks that a load that opens an entry finds a
  free one, and ``ap_load_kept`` that every load is the upper end of the
  last entry in the clock after it is registered. The skid starts, the
  loads and the flag are cleared while capture is off.

  The FIFO's output register holds the records of one bundle, formatted by
  ``pd_raw_format`` on the way in, with their marks. A bundle that finds the
  register free and the FIFO empty goes straight into it from the tail, so
  an idle path gains no clock. With the codec off the register is loaded
  only when the FIFO holds credits for a whole bundle, and its records are
  sent to the command leaf for the one clock after. With the codec on the
  bundle is offered until a clock in which the codec's ready is high. The
  command bound is registered and covers the register, the FIFO, the tail,
  a pending gap and the arriving lanes, so it trails by a clock. Skid-gap
  records are sent to the side queue one a clock from a register of their
  own, with their bound registered in the same way. The credits returned in
  a clock count only from the next, which keeps the gap tracker's count off
  the side queue's register, so three credits keep one record a clock. The
  clock's drop count and gap event are registered before they leave for the
  register block.

  While capture is off the tail is cleared and the output register takes no
  bundle. After a capture start the trace path passes on no lane or skid
  loss stamped before it, so a bundle holds records of one capture only, and
  a bundle whose first record lies before the start (the trace path's
  registered start time, compared on all 64 bits) is dropped as it leaves
  the FIFO. The FIFO itself is not cleared, because ``pd_fifo`` has no clear.
  A codec therefore never receives a command of an earlier capture once its
  context has restarted (``ap_codec_after_start`` in pd_trace_path).

pd_raw_format
  Turns a bundle of lanes into raw command records. In the trace FIFO with
  the codec off it writes a code outside the command table as the escape
  value 31 with the code in ``col``, and with the codec on it leaves the code
  as it is for the codec to parse. The qualifier uses it without the escape
  to see the record that each lane would become, so a filter matches the real
  code.

pd_qualifier
  One per subchannel, ahead of the trace FIFO and after the tap of the event
  pipeline. It evaluates the four filters on all five lanes in parallel,
  closes the holes that filtered lanes leave, and counts them. It is
  combinational between the tracker's lanes and the trace FIFO's input
  register, so it adds no clock, and ``released`` needs no delay.

pd_codec and pd_codec_format
  One codec per subchannel, between the trace FIFO's head and the merger,
  built when HasCodec is set. The trace FIFO's output register offers a whole
  bundle (a gap record and up to five commands), which moves in a clock in
  which the codec's ready is high. A bundle that arrives while the codec's
  two-bundle input buffer is empty and its first stage is free goes straight
  into the first stage's register, and otherwise waits in the buffer. The
  ready is a register, set while the spare place will be free after the
  clock, so a high ready promises room for a bundle whatever the clock
  brings, and the merger's credits never reach the trace FIFO's head in the
  same clock. The first stage lies between the input port and its register.
  It parses the raw records, reads the row table and forms each command's
  delta to the command before it. For the bundle's first command that is the
  last command of the bundle in the first stage, which is coded in the same
  clock, or else the last command coded, which is kept in a register. The
  second record's delta is formed against both the first record and that
  last command, and the first record's gap bit chooses after the subtract.
  Beside the records, the first stage registers each record's valid,
  command and refresh bits, which are cleared while the stage is empty, so
  the second stage starts from these bits rather than from the stage's
  valid bit and the record fields. The
  second stage (pd_codec_format) codes the bundle into the head register, so
  on an idle path the codec adds two clocks after the trace FIFO's output
  register, and it does not stall at five records per clock.

  The input buffer and the first stage are emptied while capture is off,
  like the context, so a bundle that waited there across a capture start is
  never coded against the new context.

  The second stage resolves the chain through the bundle: every
  command's previous timestamp, delta register, ACT row, column command and
  spacing come from the last earlier command of the bundle that writes them,
  or from the state registers, so the loop from one bundle to the next is
  only the state registers. Only the held run can reach its limit of members
  within a bundle, so the chain of joins carries one bit per position, and
  the held run's room is compared against its count before the chain. Each
  refresh is compared with the held run and with the record before it in
  parallel, and the first-command bit picks the result. The coding state is
  stepped by every command of the bundle, because a command that stays in
  the held run is followed only by others that stay with it, and the state
  that is kept is chosen after the chain from the last command written.
  Whether a command repeats the delta register, and whether a column
  command steps on by the column spacing, is decided from compares of every
  pair of deltas and columns that do not wait for the chain. The last member
  of each run, whose time, count and state the run record takes, is picked
  by a one-hot select. A
  record's slot in the head is the number of records emitted ahead of it,
  counted for every position at once. The coded bundle sits in a head register of up
  to seven records, which is sent whole to the command leaf for one clock
  when the codec holds credits for seven. Whether the head is sent in the
  next clock is settled from the credit count in registers of their own, so
  the credits returned by the merger reach only those and the counter. The
  head is free again in the clock it is sent. The codec's watermark is the
  lowest of the first record of its first stage or input buffer, the trace
  FIFO's, and the due time of its held run. The bound that the merger sees
  is registered from the head while it waits, and otherwise from that
  watermark, lowered to the held run's time in a clock that may write the
  run, because the run can take the watermark of the clock before. Each
  place that may hold the oldest record (the first stage, the input buffer,
  the input port and the trace FIFO's bound) is compared with each time that
  the held run's cap and record time are chosen from, and the results are
  chosen after, so that no compare follows another on the way to the bound
  register. These compares, and the decrement of a time load's internal
  time, are written as trees over halves of the word rather than as carry
  chains.

  Refresh runs span clocks. A refresh that may still be joined by the next
  one is not written but held, together with the run that it extends, in a
  register of the first member's coding inputs (its delta, time form flags
  and fields) and the last member's time and location. The second stage
  treats the held run as a position ahead of the bundle: the bundle's first
  command either joins it or closes it, and the chain of joins runs through
  the bundle's positions as a compare of each refresh with the one before
  it, because the second member fixes the spacing and the step. A run that
  ends inside the bundle is written at its first member's position with the
  internal time of its last member. A held run that ends before the bundle
  takes the codec's watermark of the clock before instead, or its due time
  where that is lower, because the merger may already have passed records
  of other sources beyond its last member. With nothing in the first stage,
  the held run is written alone once the trace FIFO's bound passes its due
  time, or at an idle-timeout flush. Its due time is the last member's
  internal time plus the spacing (65,535 CK for one member), formed with a
  16-bit add and a carry into the upper bits, and kept in a register that
  follows the held run a clock later. The watermark and the held run's
  placement are compared against that register and against the watermark of
  the clock before, so neither the add nor the trace FIFO's bound reaches the
  head register or the codec's watermark output in one clock. In the clock
  after the held run changes, the CK after its last member stands in for the
  due time, because the spacing is at least one CK, so the bound passes the
  new member in the same clock as a command that is written at once, and the
  violation record of a run member is not held back. Where a load falls on
  that CK the last member itself stands in, because the run's record may then
  take the last member's time. A time load brings the due time forward to one
  CK before the load. The load's record passes the codec before the
  commands stamped ahead of it, and more loads can pass in that time, so
  every load waits in a queue of 16 entries as the CK before it. A held run
  is due before the first queued load after its last member. Every entry is
  compared with the last member and, in its low 16 bits, with the due
  time's add, whose carry then picks the compare of the upper bits, so no
  carry ripples into the due time register. The oldest load leaves the
  queue once the watermark of the clock before lies above it and no held
  run lies below it, one load a clock.

  A load that finds the queue full widens the last entry into an interval.
  Its upper end, the CK before the newest load, is kept in a register of
  its own, and every later load widens the entry while it remains the last.
  The wide entry counts as a load after the held run once its upper end
  lies at or above the run's last member. A run whose last member lies
  inside the interval stays open and can still take unmarked members, but
  it is placed at its last member and the codec's bound is capped there
  while it is held, because a load that the queue no longer tells apart may
  follow that member by one CK. Such a run closes on the ordinary events
  and also once the watermark has passed the interval's upper end, after
  which every record still to come lies behind a load after the last
  member. The wide entry leaves once the watermark has passed its upper end
  and no held run lies below it. These compares start from registers (the
  last member, the upper end, the run's due add and the watermark of the
  clock before), so they stay off the input port and the join chain.
  ``ap_load_ahead`` checks that no command stamped after a load reaches the
  codec within the three clocks that it takes the load to reach the due
  time, ``ap_load_before_queue`` that no record at or after a load is taken
  before the load has entered the queue, and ``ap_load_kept`` that every
  load is the newest time of the queue in the clock after it is taken.

  The first command after a time load must have an absolute time. The trace
  FIFO marks it, and the codec treats that mark as it treats a skid-gap
  mark, so it does not compare its records with the queued loads. The
  timestamps alone would not do, because a load of the value that the old
  base would read leaves their offset as it was.

  A held run keeps the time form of its first member when the first command
  after a skid gap (a marked one) closes it, even where its record follows
  the gap record in the trace (interface specification, Choice of forms), so
  the codec needs no knowledge of skid gaps beyond the marks.
  Apart from those single clocks, the watermark is at most the held run's due
  time, and the run is written within three clocks of the trace FIFO's bound
  passing that time, so an open run does not hold back the records of other
  sources.

  While the trace buffer's ``ending`` signal is high, the codec closes runs
  as at an idle-timeout flush. The held run is written with the next bundle
  or alone, and no run is held past a bundle, so the refreshes that follow go
  out as CMDS records unless they share a bundle. The signal is registered at
  the codec's boundary and ORed with the flush register, both registers, so
  the close enters the join chain as early as before. A held run is written
  two clocks after the signal rises, or later in the first clock in which
  the head register is free. The head is always free when the merger has
  passed a record stamped after the run's first member, because the head
  then holds nothing later than that member.

  The row table holds one valid bit and an 18-bit row per bank (NumRanks x 32
  entries, 1,216 bits in the default build and 9,728 in the maximum). It is a
  packed vector of flip-flops written from the first stage, five reads and up
  to five writes per clock, so no memory is inferred. Writes are taken from
  every ACT and every RD or WR with a known row at the moment the bundle enters
  the codec. Later records of the same bundle see earlier writes through a
  forwarding compare. The table is cleared at capture start, and at the end of
  the third clock after the packer places a block's sync record, because the
  packer's block-start broadcast is registered twice on its way into the
  codec. Records coded in those clocks, and those already waiting between the
  codec and the packer, can still omit a row, 175 records a subchannel at
  most (interface specification, Codec).

  Each coded record carries its subchannel's codec state after it in bytes 16
  to 31 of the merger's record, beyond its length, and its bytes from its
  length up to byte 15 are zero. The packer keeps the last
  such context of each subchannel in packed order and writes the set into
  every sync record, so the context of a block is exact even for records
  coded before the block began.

  With the codec off the trace FIFO feeds the merger directly, so raw mode
  has the same bytes and the same latency as without the codec.

  Synthesized alone in the default build at 1818 ps (the ASAP7 slow corner,
  ``make synth-unit UNIT_TOP=pd_codec``), the codec has 9,328 flip-flops and
  67,558 cells and infers no memory. By the synthesis estimate of the layout
  it meets the clock with a worst slack of +46 ps, from the coding state into
  the head register. By ideal clocks before repair it misses by 65.1 ps, from the
  held run's register through the chain of joins into the head's sent-valid
  register. In the top the codec's inputs come from registers of the trace
  FIFO rather than 30 percent of the clock after the edge.

  Inside the reduced top (``make synth SYNTH_BUILD=reduced``) the codec is
  no longer the worst unit, and the 20 worst endpoints lie in the merger's
  leaf of subchannel 0 and the hot-row table. A timing report of that
  netlist as written (not a make target) gives -250.0 ps by ideal clocks
  into the codec's head register of subchannel 0, from a first-stage
  command field through the choice of the last column command and the
  column subtract. The same report gives -505.3 ps for the top's worst path,
  which the synthesis run itself puts at -384.8 ps, so the two figures are
  not directly comparable. Alone, the worst such path starts at a column
  itself, which suggests that the top's synthesis shares one subtract
  behind the choice.

pd_side_queue
  Formats violation, trigger and time-load records and queues them. Losses are
  counted and reported by a gap record. It also queues the sequencer's trigger
  records and holds the statistics unit's records. The ready that goes back
  to the statistics unit is a register, high when the side queue will have
  room for a record after the clock's own push and pop.

  A dump offers a statistics record every clock, and each record waits in
  the early pair and the FIFOs behind it until the skid gaps' bounds pass
  its time. Those bounds come from the trace FIFOs and trail the clock by
  seven clocks, and a record reaches the side queue two clocks after its
  stamp, so about five records wait at once. They are held in an eight-entry wait FIFO, which
  covers that backlog and the round trip of the ready. The wait FIFO feeds
  a two-entry FIFO whose head the pair reads, so the pair's compare stays
  behind a two-way multiplexer. A record moves on while the head FIFO's
  registered count shows room, so no take reaches the wait FIFO.

  Every queue keeps what enters it while ``capture_i`` is high in that
  clock. The flag first reads high two clocks after the access clock of the
  write that starts capture, so a record stamped in clock ``p`` belongs to
  the capture exactly when the flag is high in clock ``p + 2``. A time-load
  record enters its queue in that clock, and the software trigger takes the
  flag of that clock, two clocks after its pulse. Violation events leave the
  checker later than that, sequencer records leave the trigger unit later
  still, and a statistics record reaches the side queue at the earliest two
  clocks after the clock whose stamp it carries. Records stamped before the
  start that still enter are dropped by the packer. A statistics record that
  moves while capture is off is dropped too, and one that moves as capture
  starts has room, because the ready does not depend on capture.

  A software trigger's timestamp is the time base's stamp register in the
  clock after the pulse, which then holds phase 0 of the pulse's clock with
  a load in that clock already applied, so no sum is needed. The losses of
  all queues in a clock are summed and registered together with their gap
  events before they leave for the register block.

  Each subchannel's violation queue sends up to two records a clock to its
  merger leaf from an output register, against credits. The register takes
  the queued records first and then those arriving in the clock, so a
  violation that finds the queue empty is sent in the clock after the
  checker's event, as before. The queue's bound is registered with the
  records.

  The side stream is merged here in ``pd_merge_pair`` stages, one record per
  clock each. Two pairs merge the software and sequencer triggers, and the
  time loads and statistics. The bounds of both streams run near the
  present, so an early pair joins them at once, and their records wait in
  its FIFO for the skid gaps. The early pair reads the loads' bound from a
  register, a clock that costs nothing because that bound runs well ahead
  of the skid gaps'. The skid-gap records of each subchannel arrive from the
  trace FIFO by credits into a three-entry queue, and a tree of pairs merges
  them into one late stream. With one subchannel the late stream is that
  subchannel's queue. The tree's pairs pick by registered bounds, except at
  the skid queues, whose sender registers them.

  A final pick takes the early FIFO's head or the late root's head straight
  into the side register against the side credits, ties to the early head,
  so a record is sent in the clock in which every other side source's bound
  has passed it. The pick does not form either side's bound first. Each
  head is compared with every part that the other side's bound is made of
  (the parts of the late stream's own bound below, or the trigger,
  sequencer and loads parts of the early pair's bound), and the compares
  run side by side. The pick is therefore one compare from the registers
  and from the skid bounds' input ports, shallower than a pair whose inputs
  are pairs, and the credit return reaches the takes through the credit
  count's narrow compare and one gate. Simulation assertions check that
  the pick equals the pair's pick formed from the whole bounds.

  The side stream's bound is registered beside the record. It is the
  lowest of the same heads and parts, with the sequencer's arriving record
  in place of the sequencer's bound, and all its compares run side by side.
  The bound is formed from the heads of the clock in which the record is
  taken, so it never passes the record sent with it, and it does not keep
  that record's time for another clock, because the side leaf holds its own
  bound at the last record it has passed on. That bound covers only the
  records that the side queue holds or takes in the clock, because the side
  leaf takes the sequencer's bound straight from the sequencer's register.
  The sequencer's records reach their queue without a register, and the
  pair that orders the triggers and the final pick use the sequencer's
  bound. While the sequencer queue is empty, both of its bounds come from
  the arriving record whatever the capture flag, so ``capture_i`` reaches
  neither the picks nor the side stream's bound. A record dropped outside
  capture holds them back for its own clock only, and an empty queue has no
  gap pending, because a gap waits only behind a full queue.

  The late stream's part of that bound is not taken from the pairs, whose
  registers would add a clock per level. A pair's shown record is the
  lowest of everything below it, so the lowest time in a subtree is that
  record, or else the lower of the two subtrees' lowest times. A separate
  tree forms this value two levels at a time: the eleven compares of the
  two levels (the pair below each side against the other side's
  candidates, and the two pairs of grandchildren) run side by side and a
  one-hot selection picks the result, so a step costs one compare and a
  few gates. Only every second level is registered, counted from the
  root, whose value goes unregistered into the final pick and the bound
  register. The value of a registered level is a clock older than the
  shown records above it, but a record that moved up in that clock was
  below it then, so the value never runs above a record still in flight. Between the skid queues and the bound register the
  late stream's bound therefore passes no register in the default build's
  one level and one in the maximum build's three, where the pairs' own
  bounds pass none and two. The root's level is not formed as one value in
  the last clock, because the final pick and the bound register compare
  with its two parts directly.

  The late stream's bound is not held under the sequencer's, so a
  sequencer record that arrives below it pulls the side stream's bound
  back to the record's time. The side leaf keeps its own bound from falling
  (Violation-record latency).

  ``make synth-unit UNIT_TOP=pd_side_queue_default`` (the default build,
  ports unregistered under the port delays of ``syn/pd_top.sdc``) gives
  190,812 cells and 41,123 flip-flops. The synthesis estimate of the layout
  meets the clock with 23.7 ps, from a violation event at the input port
  into a violation queue's bank FIFO, and next with 26.9 ps, from the load
  queue's count into the FIFO of the loads' pair. With ideal clocks before
  repair the worst slack is -381.1 ps, from ``capture_i`` through an
  unbuffered net of 42 loads into a violation queue's bank FIFO.

  The maximum build's side queue (``make synth-unit
  UNIT_TOP=pd_side_queue_max``) gives 530,429 cells and 95,607 flip-flops.
  The estimate meets the clock with 77.0 ps, from the software trigger
  queue's read bank into the side stream's bound register, and by ideal
  clocks the worst slack is -737.5 ps, from a violation event at the input
  port through an unbuffered net of 42 loads into a violation queue's bank
  FIFO. Its late tree has eight streams over eight leaves. With a subchannel
  count that is not a power of two, the pairs with no stream below them are
  left out, because synthesis stops on their FIFOs, which are never written.

pd_merger
  Merge nodes over three kinds of leaf: the commands of each subchannel, the
  violations of each subchannel, and one side leaf. The trace path merges the
  skid gaps of every subchannel in a tree of ``pd_merge_pair`` stages into
  one late stream, registering each stage's bound, and a final pick joins
  that stream to the triggers, time loads and statistics. The side leaf
  carries one record per clock. One node merges the command leaves of
  every subchannel and another the violation leaves. A join node merges the
  violations with the side leaf, and the root takes the commands and the
  join, so the command records and the violation records are two merges from
  the output.

  Every leaf receives a credit push. It keeps a queue of twice the records
  that its source sends in a clock, so that the source can send its full
  width every clock across the round trip of the credits (a record sent, the
  count returned from a register in the next clock, and the source's next
  decision in that clock). The node's buffer takes the leaf's records from
  the front of the queue followed by the records arriving at the input
  port, so with the queue empty an arriving record enters the buffer in the
  clock it is sent. What the buffer does not take waits in the queue. The
  credit return is the count that the leaf passed on in the clock before,
  which also counts the records entering the tree. Every source registers
  its bound, so each leaf takes the bound as it arrives. The leaf's
  registered bound is the first record that it keeps after the clock's take,
  else the source's bound of the clock, and never below the last record
  passed on. The bound for each possible take is formed beside the take,
  which only picks one. The side leaf takes the lower of the side
  stream's bound and the sequencer's, as keys (pd_trigger), and never lets
  its bound fall, because the side stream's bound has no class and would
  otherwise drop below a trigger key that the join node has already passed
  violations against.

  ================ ============= ========= ============== ================
  Leaf             Source        Sent      Queue, credits Credit return
  ================ ============= ========= ============== ================
  commands         codec         7         14             3 bits, up to 6
  commands         trace FIFO    6         14             3 bits, up to 6
  violations       side queue    2         4              2 bits, up to 2
  side             side queue    1         2              1 bit
  ================ ============= ========= ============== ================

  The codec's head holds a gap, five commands and a written refresh run, so
  the command leaves take seven records (``CmdSendMax`` in ``pd_pkg``) and
  pass at most six a clock to their node.

  Every node registers its selection: which records leave, from which input
  and place, with their keys and lengths. The parent reads those records
  from the node's buffers in the next clock. In that same clock the parent's
  selection already sees their keys, because a buffer written by a node
  shows the incoming batch in its window as if it had landed. A node thus
  costs one clock per level, while no selection feeds another in the same
  clock. A leaf's batch lands in its node's buffer in the clock it is
  passed on, so the node selects from it in the next clock.

  A node's bound covers the selection it has just registered. It is the
  lowest record left in any input after the clock's pops, where an input
  with no record left gives its own bound.

  A node of two inputs sees as many keys of each input as it has outputs.
  Whether a record leaves is one compare, against the other input's record
  at the place that would push it past the last output, and its place in
  the output is the edge of the other input's records ahead of it, so no
  sum is formed. A node of more
  inputs (the command and violation nodes of the maximum build, eight
  inputs) sees one leaf batch of each input and ranks each key by the count
  of the other inputs' keys ahead of it. A record may leave only at or below
  the limit of every other input, which is that input's bound, or the last
  key of its window when the window is full. A backlog of one subchannel
  therefore drains at its leaf's width in the maximum build. The buffers
  take their pops as thermometers, whose edges pick the next read pointer
  and counts from values prepared from registers, so no adder follows the
  selection.

  The root's selection is held, with its records in the root's buffers,
  until the output register takes it. That register loads when it is empty
  or the packer's ready is high, so ``out_recs_o`` and ``out_valid_o`` come
  from flip-flops. The merger has no other output register. The base jumps
  only when nothing was passed on in the clock before, whatever the leaves'
  queues hold, because a queued record's time is in its leaf's watermark.

  ``out_bound_o`` is a register at or below every record behind the output
  register, so the output register's first record, or the bound while the
  register is empty, bounds everything that the packer has still to take,
  sources included.
  It is formed from registers only: the key of the root's first selected
  record while the root holds a selection, and otherwise the root's bound,
  turned into an internal time with the merge base. A step of the base
  clamps the keys of the block that it leaves to zero, so a zero key keeps
  the bound of the clock before. The packer uses the bound to end capture
  after a software stop (pd_trace_buffer).

  Keys are 18 bits, 12 bits of time relative to a merge base counted in
  1024-CK blocks, then class and subchannel. A record enters the tree only
  when its time lies in the base block or the next, and the base moves only
  as records leave, so the reduced keys never alias. The base steps when the
  root's selection holds a key of the next block. When the tree, the leaves
  and the output register are empty and the lowest bound has passed the base
  block, the base jumps to that bound's block, so a pause of the tap longer
  than a block never leaves a record outside the window. The root passes up
  to twelve records per clock with two subchannels or more and eight with
  one (``merge_out`` in ``pd_pkg``). Two subchannels at five commands per
  clock give ten records per clock, and the two spare places let the tree
  catch up after a block end and carry the gap, violation and sync traffic
  that the trace path adds.

pd_packer
  Packs records into 512-bit lines, closes up to three lines per clock (two
  with one subchannel, ``lines_per_clock`` in ``pd_pkg``), starts every
  4 KiB block with a sync record and reports record counts and trigger
  records to the buffer. A block holds its 24-byte sync record, 339 raw
  records and 4 bytes of padding, so ten raw records per clock need 121 bytes
  per clock on average. Two lines (128 bytes) cannot carry a bundle of
  twelve and the sync record in one clock, and every block start would cost
  a clock. Three lines (192 bytes) take a full bundle of twelve raw records
  with the sync record. Two lines take a bundle of eight with the sync
  record. The sync record is formed in one place in the packer, where the
  codec context is appended.

  The packer takes from a bundle only the records whose ends fit the clock's
  chunk (three lines, two with one subchannel, less the sync record at a
  block start) and keeps the rest for the next clock, so a bundle of long
  records, such as raw violation records, takes more than one clock.

  The packer has two register stages after the merger's output: the
  placement, and the closed and open lines. Its ``ready`` is a register that
  is high only while the loop holds no records, so a bundle that moves goes
  into the loop in the clock it arrives. The loop compares the bundle's end
  offsets, summed from the root's registered lengths, with the room of the
  chunk and the block, and keeps whatever does not fit in its own registers,
  where the loop takes it up in the following clocks while ``ready`` stays
  low. The fits of a new bundle and of the records left over are compared
  apart and chosen after the compares, and the limits of the next clock are
  summed for every record that can end the clock, so the take only picks
  among them. The loop's data registers load in every clock of a high
  ``ready``, whether or not a bundle is offered, so that the merger's valid
  drives no enable of theirs. The packed codec context and the last
  timestamp leave out the bundle last taken into the loop, which is folded
  into them in the next clock of a high ``ready``, so their enables are
  registers rather than the bundle's finish. Each record is shifted straight
  into the window behind the open line, by the open line's fill plus its
  place in the clock's bytes.

  A block end costs no clock of its own. When the block ends within the
  clock's chunk and records of the bundle do not fit in the bytes left in
  it, the loop places the records that fit, pads the block to its end, which
  is a line start, places the next block's sync record at that line and
  behind it as many of the remaining records as fit in the chunk, all in
  the same clock. A clock therefore ends one block at most. The sync record
  takes its count, time and codec context at the first record past the
  block end, and it is placed alone when no record fits behind it.

  A run of records from the first one past the block end fits when its
  bytes fit the room of the chunk behind the sync record. The loop sums the
  bytes of every run of the bundle from the registered lengths (from the
  kept start and end offsets for the records left over) and compares each
  with that room, which it forms a clock ahead (``cross_room_q``) as the
  chunk limit less the block limit and the sync record. The room is exact
  whenever the block ends within the chunk, which never happens in the clock
  after a block end, and ``ap_cross_room`` checks it. A record past the
  block end is placed at the pad's bytes plus the sync record plus the run
  from the first such record up to it, taken from the same sums, so no
  adder waits for the choice of the first record.

  A long sync record is given the rest of the window. Where the sync record
  and a 32-byte record do not fit behind a block end at the open line's end
  in a chunk, as in the maximum build with the codec on (152 bytes), a clock
  that places a sync record may fill the window of the open line and the
  chunk's lines up to its last byte, which closes no more lines than a
  chunk does. The room behind a sync record at a block end then grows by
  the window's bytes past the chunk, the open line's free bytes less one.
  The loop takes them from the low bits of its block limit and base,
  because the block ends at a line start, and adds them to ``cross_room_q``
  beside the run sums. A block end at the open line's end thus leaves 39
  bytes behind the 152-byte sync record, enough for a violation record, and
  a sync record at the start of a clock leaves 103. A block end further
  into the window leaves the sync record no room, and the loop pads first.
  The parameters choose the window at elaboration (``WindowSync``), so the
  builds whose sync record fits, the default build among them, keep the
  chunk's logic. ``ap_window_slack`` and ``ap_window_cross_room`` check the
  added room, and ``ap_chunk_size`` the window's end.

  The loop pads the block and places the sync record at the start of the
  next clock instead, as it does for a block that ends at the chunk's end,
  when

  * the sync record does not fit the chunk (or the window) behind the block
    end,
  * the next block is the ring's limit block, described below,
  * a trigger record has been packed and the freeze point is not yet
    settled (the hold of a block start below), or
  * the clock takes the capture's first trigger record ahead of the block
    end, because the ring takes ``TRIG_LINE`` in the block of the clock.

  The ring ends capture at the end of the buffer's last block in the stop
  mode and at the start of the freeze block in the trigger mode, with one
  write enable per clock, so a clock that ends one block and starts the
  next must not start the block after the last nor the freeze block. The
  ring publishes that block from a register (``limit_block``): the block
  after the buffer's last in the on-chip and memory stop modes, set when
  capture starts, the freeze block from the clock in which the freeze point
  is settled in the trigger mode, and zero while there is none (the fifo
  mode, and the trigger mode before the freeze point is settled). Block 0
  opens capture, so zero holds back no clock until the 32-bit sequence
  number wraps, and then only one block end. The packer compares
  the published block with the next block's sequence number a clock ahead
  (``limit_next_q``).

  The published block is valid in every clock in which the packer reads
  it. The ring can be armed only after it has taken the capture's first
  trigger record, and from the clock in which the packer takes that record
  until the clock after the freeze point is settled, no block starts behind
  a block end. The ring sets the freeze block in the clock in which it
  raises its settled flag and arms the freeze, and the packer reads the
  flag through a register of its own, so when the packer sees the freeze
  point settled the published block and the compare of the clock before
  already hold the freeze block. A first trigger record placed behind the
  block end reaches the ring in the output of that same clock, clocks
  before the freeze point can settle. In the stop modes the block is fixed
  for the whole capture. ``ap_cross_allowed`` in the packer and
  ``ap_block_end_and_start`` in the ring check that no such clock starts
  the limit block or is dropped.

  The flush's pad of the open line is placed between bundles, and a bundle
  with records from before the start takes nothing in its arrival clock, so
  neither ends a block in a clock with records behind it.

  The line stage also forms, for each of the 16 banks, its write enable, its
  line address within the bank and the one of the clock's lines that it
  takes, all in registers beside the lines. The closed lines and the open
  line of a clock are consecutive lines of the SRAM, which run into the next
  block in a clock that ends a block, so no two share a bank. The line
  stage keeps the SRAM line index of the open line in a register, so a line
  past a block end takes the next block's index. The line after the closed
  ones is registered too, as the ring's write pointer. A sync record goes
  in at the first byte of a line of the window: byte 0 at the start of a
  chunk, or the line that the block end opens, which the loop registers as
  the pad's bytes rounded up to whole lines.

  ``block_start`` and ``block_end`` are both high in a clock that ends one
  block and starts the next. ``block_seq`` and ``block_count`` then give the
  new block, ``line_pos`` gives the first line's place in the old block,
  and a trigger record in such a clock lies in the new block, whose number
  and line positions ``TRIG_LINE`` takes.

  ``make synth-unit UNIT_TOP=pd_packer_default``, whose wrapper leaves the
  ports under the port delays and clock margins of ``syn/pd_top.sdc``,
  gives 120,257 cells and 12,365 registers. It misses 1,818 ps by 303.4 ps
  with ideal clocks before repair, from a record's valid bit at the input
  port through the end-offset sums and the block fit into the sync record's
  codec context in the placement register, and the synthesis estimate of the
  layout meets with 51.5 ps, from a record's valid bit into the place of a
  record past the block end. The revision before, whose packer held a block
  start to the next clock, gave -328.3 ps and +49.6 ps in the same run. The loop therefore does not
  fit the clock under the full port delay by ideal clocks. The three-stage
  packer, whose bundle register took the merger's output, met with 14.1 ps
  behind a wrapper that registered its inputs.

  The packer registers the capture's start time (the current time while
  capture is off, two clocks before it rises) and the stop time (the current
  time in the last clock of ``intake``). Records stamped before the start can
  still leave the merger after it, and because the merger writes in time
  order they lead their bundle. A bundle that holds any is not packed in its
  arrival clock: the loop takes nothing, no sync record is placed and no
  pad is made, and the loop keeps the bundle's other records as if the old
  ones had already been taken. Its base, chunk limit and block limit move to
  the old records' end offset, their record count is taken off the running
  count, their timestamps are replaced by the last one packed (for the sync
  record), and they neither set the codec context nor mark a trigger. A
  bundle of old records only is dropped and ``ready`` stays high. This costs
  a clock per such bundle, which only follows a capture start. The 64-bit
  compares with the start time run beside the end-offset sums and meet the
  loop only at the take, the pad and the sync record's placement, so the
  path from a record length into the chunk limit is not lengthened.

  ``stop_passed_o`` is a register, high when in the clock before the loop was
  empty and the lowest record still to come (the merger's output register's
  first record, or else ``out_bound_o``) lay at or after the stop time. The
  records taken up to then have left the line stage when the ring reads the
  flag, so the ring can end capture in that clock.

  The count of records packed and the block sequence number leave the packer
  with every output. A freeze or the end of capture can drop an output that
  the packer has already made, so the counts that ``RECORDS`` and
  ``BLOCK_SEQ`` show are kept by the ring (see ``pd_trace_buffer``).

pd_trace_buffer
  Sixteen banks of ``pd_sram_1p``, ring pointers, block table, capture modes,
  trigger and pre-trigger handling, and the APB line readout. The closed
  lines and the open line of a clock are consecutive lines, so they fall in
  different banks. The packer gives each bank its write
  enable, line address and line from registers, so the buffer only gates the
  enables with the ring's write enable and steers the lines onto the macros.
  In AXI mode the same banks stage closed lines for the drain. The ring
  control then takes the ring length from the memory ring, while the block
  table, which covers only the on-chip blocks, bounds the pre-trigger reach.

  The drain's line reads arrive from its request register and move in a
  clock in which the buffer's ``ready``, a register, is high. A read is sent
  to its bank in that clock when no write or APB copy uses the bank, and
  otherwise waits in a register of the buffer, with ``ready`` low, until the
  bank is free. The line is registered after the macro's output, so it
  reaches the drain two clocks after its read, with a valid flag, and the
  reads come back in order.

  Every flag and pointer that another unit reads is a register of the ring.
  ``start`` is registered after the compare that sees the rise of
  ``CTRL.capture``, so the drain restarts a clock after the ring, in the
  clock in which ``capturing`` rises. ``intake`` rises with ``capturing`` and
  falls one clock after the clear of ``CTRL.capture``, because the clear is
  seen only in its own clock. The trace path therefore registers the clock
  number once more and keeps the one of the clock before the last clock of
  ``intake``, which is the last clock before the clear as it was. The write
  line is registered from the next state of the pointer and of
  ``capturing``, so ``WRITE_LINE`` keeps its clock.

  An output of the packer that a freeze or the end of capture drops has
  already moved the packer's own record count and block number. The ring
  therefore keeps the count and the block number of the last output that it
  wrote and gives these to ``RECORDS`` and ``BLOCK_SEQ``, a clock after the
  packer's. Both restart in the clock after ``capturing`` rises, as the
  packer's count does.

  The ring control raises ``ending`` one clock after the start of the
  ``E``-th last block that capture can fill (``ending_blocks`` in
  ``pd_pkg``). In the trigger mode the freeze block is compared with the
  newest block, and until the freeze block is settled the pre-trigger
  pointer plus the ring length stands in for it. The pointer only moves
  forward, so this is never later than the freeze block that a trigger would
  set. The sum is registered before the compare and lags by one clock, which
  only makes the signal rise earlier.

  A refresh run's record is lost at the end of capture only if it is still
  held when a record stamped after its first member is packed, and once
  written it must reach the buffer before capture ends. The records that
  can come ahead of it are bounded by what the trace path holds and what it
  moves while the signal takes effect. With the codec on, a trace FIFO of 16
  bundles and the codec's four bundle registers hold 120 coded records of at
  most 13 bytes per subchannel, and the violation queue 16 records of 32
  bytes, 2,072 bytes in all. The trigger and time-load queues add 512 bytes.
  The signal takes three clocks to reach the codecs, the codec writes the
  run within three more, and the record crosses the merger and packer in at
  most the 16 clocks of the violation-record latency. These 22 clocks at three lines
  a clock give 4,224 bytes, and 256 bytes cover the sync record and the
  clock of the raise. The reserve ``E`` is the number of 4 KiB blocks that
  hold the sum, 3 in the default build. The sum is an estimate from the
  queue depths and the measured latency rather than a proof, and a record
  stamped before the run that is still in a skid buffer is not counted.

  A software stop starts a drain of at least ``StopDrainClocks`` (64)
  clocks. The ring holds ``intake`` low from the second clock after the
  clear's access clock and keeps ``ending`` high, so the codecs write their
  runs and the records inside the path reach the buffer. While ``intake`` is low, the trace
  path's input takes only the commands and skid losses stamped up to the
  access clock of the clear, compared on 16 bits of the clock number, which
  is enough because they leave the skid buffers and the checker within the
  drain. Gating by arrival instead would drop a command held in one
  subchannel's skid buffer while a later command of another subchannel was
  written. Capture ends once the count has run out and the packer's
  ``stop_passed`` is high, that is, once every source's bound, the merger's
  output and the packer's loop have passed the stop's time. The drain then
  lasts as long as the backlog needs (about 640 commands stamped before the
  stop can wait in the trace FIFOs of the maximum build under overload,
  more than 64 clocks at twelve records a clock), and it has no upper limit,
  so nothing stamped before the stop is dropped at its end.

  The same input takes no command or skid loss stamped before the capture
  start. The trace path keeps the clock number and internal time of the
  clock before the last clock with capture off, which is the access clock
  of the write that set ``CTRL.capture``, and compares the lanes on 16 bits
  in the first 4,096 clocks of a capture, long after the last command
  stamped before the start has left the event path. The trace FIFOs, the
  codecs and the packer drop what is still in the path from before the
  start (pd_trace_fifo, pd_codec and pd_codec_format, pd_packer).

  The count reloads in every clock in which ``pd_axi_drain`` reports a hold
  (``drain_hold``), and capture cannot end in such a clock, so the drain
  ends ``StopDrainClocks`` clocks after the last held clock at the
  earliest. The packer then
  has as many free clocks as after a stop without a hold, and the records
  and gap records that waited behind the hold reach the buffer. The drain
  raises ``drain_hold`` only while it can still end the hold itself, which
  excludes the permanent hold of a drain stopped on an error. In the fifo
  mode the hold ends only when software frees room in the memory ring, so the
  specification requires software to keep reading until ``STATUS.done``.
  ``drain_hold`` is a register of the drain and reaches only the drain
  counter and the end-of-capture term of the ring control, not the codecs,
  whose ``ending`` input stays as it was. A drain stopped on an error holds
  the packer for good, so the ring ends capture without ``stop_passed`` when
  the packer's hold (``hold``) is high and ``drain_hold`` is low.

pd_axi_drain
  Writes the staged lines to the memory ring. Every clock the issue stage
  chooses one burst from the staged lines that are not yet issued: the rest
  of the current 16-beat slot when that many are staged, or fewer while it
  flushes. The burst's line count enters a 32-entry table that the line reads
  and the B channel follow with pointers of their own, and its AW enters a
  two-entry FIFO, so issue never waits for a response and up to 32 bursts
  overlap. Line reads follow the issued bursts in order. Each read waits in
  a request register until the buffer's ``ready`` takes it, and its line
  comes back two or more clocks later into a six-line buffer. The reads in
  the request register, in flight and in the line buffer never outnumber its
  entries, which keeps one line per clock with the two clocks that the
  registered request and line add. The last-line marks of the reads in
  flight wait in a small FIFO of their own. The W stage cuts each line into
  beats. The free space of the fifo mode is registered, and the lines issued
  in the clock before are taken off it, which keeps the issue decision to one
  compare. The buffer's write line, ``open_dirty`` and ``capturing`` are
  registered on entry, because the burst choice behind them fills the clock.
  The hold starts 64 lines short of a full SRAM, which covers the packer's
  pipeline at three lines per clock, the input register of the write line
  and the register on the hold itself. ``drain_hold`` is a register of its
  own, set from the next state of the hold and of the error flag.
  ``pd_axi_drain_regs`` holds the drain's window.

  Synthesis of the drain alone at the default build, with the earlier
  staging handshake and a wrapper that registered the inputs, gave 10,415
  cells, 3,629 of them registers, and a worst slack of 29 ps at 1,818 ps
  with ideal clocks before repair (19 ps by the layout estimate). The worst
  path ran from the issued-line index through the burst choice back to the
  same index. The wrapper now leaves the ports unregistered under the port
  delays of ``syn/pd_top.sdc``. With the registered staging handshake,
  ``make synth-unit UNIT_TOP=pd_axi_drain_default`` gives 15,602 cells and
  4,124 registers, and misses by 189.9 ps with ideal clocks before repair,
  from the B response at its port through the burst record into the sent-line
  count. The synthesis estimate of the layout meets with 16.7 ps. The drain
  takes the staging inputs only when its start arrives with the buffer's
  reset write line and rising ``capturing``, as the ring's registered start
  gives them, because the write line is registered on entry.

  The timeout's pad is placed by the packer's loop, between bundles, as a pad
  of the bytes left to the line end (the block limit modulo 64), so the
  loop's line and block accounting stays exact, and a pad that reaches the
  block end ends the block like any other.

pd_regs
  The APB4 subordinate, registers, counters and interrupts. Every unit window
  has its own request registers: the address, write data, read and write
  strobes and a unit select that is decoded at setup. No register of the
  block then drives the decode of more than one unit. The copies carry the
  ``keep`` attribute, because synthesis would otherwise join them as equal
  registers.

  A read of the block's own registers is multiplexed into the read-data
  register in the first access clock. A unit loads its response register
  (``hit`` and read data) from the address in that same clock, and in the
  completing clock ``PRDATA`` is the read-data register ORed with the
  responses, each gated by a select register of the block and by its
  ``hit``. ``PSLVERR`` of a window access is the select without ``hit``.
  Only this AND-OR lies between a unit's register and the APB port, so the
  wait states of the specification are unchanged: one for a read, one for
  every window access and at least two for ``LINE_DATA0``.

  The write strobe of a window is raised in the completing clock of every
  write to an aligned word of the window, because the unit's ``hit`` is not
  known earlier. Each unit decodes its own words and writes nothing at a
  word that holds no register. ``pd_trig_regs`` qualifies its settings
  writes with its registered ``hit``, which belongs to the same address
  because the address holds through the access.

  The unit responses are registered as follows.

  ================= =========================================================
  Window            Response register
  ================= =========================================================
  trigger           ``rsp_o`` of ``pd_trig_regs``
  trace path        ``rdata_o`` of every ``pd_qualifier`` and ``pd_codec``,
                    ORed in ``pd_trace_path``, with ``hit`` registered there
  statistics        ``ureg_rsp_o`` of ``pd_stats``
  AXI drain         ``ureg_rsp_o`` of ``pd_axi_drain_regs``
  left-out unit     constant in ``pd_top``: ``hit`` set, read data zero
  ================= =========================================================

  Every output of the block toward another unit is a register. Its inputs
  from the units (status and pointers of the trace buffer, counter
  increments, minimum margins, the time base's stamp registers, the line
  copy acknowledge) reach only the read-data register, the counters, the
  interrupt status and the transfer state. The line copy request, which
  depends on the acknowledge, is a register formed from those inputs. The
  software trigger is gated by ``CTRL.capture`` alone, because the capturing
  flag lags the start, and the side queue keeps its record by that flag two
  clocks after the pulse.

  The time offset is read as the stamp register less the stamp's internal
  time, subtracted in the first access clock, so a read sees a load from the
  clock after the load clock (pd_timebase).

  Synthesized alone (``make synth-unit UNIT_TOP=pd_regs_default``, whose
  wrapper registers the unit requests once more) the block has 16,750 cells,
  3,200 of them registers, and a worst slack of 44.3 ps with ideal clocks
  before repair, from the stamp through the offset subtraction into the
  read-data register. By the layout estimate that path has 106.4 ps, the
  registered word index through the read multiplexer into the read-data
  register 119.9 ps and a unit response through the AND-OR to the APB port
  392.5 ps, under the port delays of ``syn/pd_top.sdc``. The revision before,
  whose software trigger also read the capturing flag, gave 16,732 cells,
  111.4 ps with ideal clocks and 43.8 ps by the estimate, so these figures
  move by tens of picoseconds between runs with small changes away from
  their paths. With the offset taken from a register of
  ``pd_timebase`` the same run gave 16,708 cells, 172.7 ps in the
  skipped-checks counter with ideal clocks and 143 ps by the estimate.

  Earlier figures, for the revision in which the read data of a unit was
  multiplexed in the unit and registered here: in the reduced build
  (``make synth SYNTH_BUILD=reduced``) a read of a unit window from the one
  shared address register missed the period by 245 ps with ideal clocks
  before repair, and with the copies the worst such read met with 346 ps
  and later 439 ps to spare.

  A read of ``TIME_OFFSET_LO`` or ``TIME_OFFSET_HI`` missed the period by
  723 ps in the reduced build while the offset was a subtraction in the read
  clock. With the offset register the read meets with 1,001 ps to spare from
  the word select and 1,347 ps from the register. The subtraction then lay
  between ``systime_i`` and that register, where it missed by 1,173 ps in the
  reduced build, built as a ripple chain, and met with 213 ps to spare when
  the unit was synthesized alone (``make synth-unit UNIT_TOP=pd_timebase``).
  The subtraction is now in the read clock again, from the stamp registers
  instead of the offset register's inputs, and the reduced build has not
  been run on it.
  The reduced run misses the clock by 1,240 ps in the codec, so synthesis
  does not hold such paths to the period.

pd_fifo and pd_sram_1p
  The one FIFO of the design and the single-port RAM wrapper.

Tracker storage
---------------

The tracker keeps every reference time as a 26-bit stamp with a known bit and
a stale bit. The top two bits of a stamp count epochs of 2^24 CK. When the
released time enters a new epoch, every stamp two epochs old is marked stale
in that clock, so a live stamp is less than 2^25 CK old and never aliases.
References leave the tracker as stamps with their stale bit. The rule
evaluation forms each spacing from the low 26 bits of the lane's time and the
stamp, and a stale stamp or a difference of 2^24 CK or more reads as
2^24 - 1, so a reference older than that stands for the time 2^24 - 1 CK
before the later command, as the specification states. The checker rebuilds
the reference time of a violation record from the later command's time and
the spacing. Each rank's last refresh stays at full width in
``pd_refresh_track`` and reaches the checker beside the lane, for the
REF_PULLIN record.

The rule evaluation subtracts a stamp in two halves of 13 bits, the upper
half formed for both borrows, and decides whether a spacing breaks its limit
without waiting for the spacing. A limit has 17 bits, so the stamps must
agree above them once the borrow of the lower bits is taken in. Below them
the lane's bits, the inverted reference and the inverted limit are summed in
carry-save form, and a single 19-bit carry chain gives the sign of the
difference, with the threshold moved down by 2^17 when the lower bits
borrow. The auto-precharge limit (tRTP or tWRPRE, plus tRP) is summed for
both closers from the settings, and the closer only selects one.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Table
     - Contents
     - Stamps
   * - pd_bank_table
     - Per bank the open state, row, closer command and the held ACT, RD, WR
       and closer times. Per rank each bank's place in the order of last ACT,
       of last RD and of last WR.
     - 4 per bank
   * - pd_rank_table
     - Per rank the last PRE, REFab, RFMab, MRW, MRR, PDX, PDE, SRX, SRE, exit
       (SRX or PDX) and REFsb, per bank group the last ACT, RD and WR, per
       bank index the last REFsb and RFMsb, the last and second ACT, RD, WR
       and REFsb of another group or index, the four newest ACTs, the power
       state and the refresh set.
     - 55 per rank at the default build
   * - pd_cross_table
     - Per subchannel the last RD and WR and the last of another rank, with
       the drop hiding state.
     - 4
   * - pd_raa_track
     - Per bank the RAA counter, 16 bits.
     - none

Precharge, refresh and RFM commands that cover several banks need the newest
ACT, RD or WR over the covered banks that are open (RAS, RTP, WRPRE and
ILL_REF_OPEN). The covered set and the open banks change from lane to lane,
so the table keeps an order instead of comparing stamps. Each bank of a rank
holds its place (5 bits at 32 banks) in the order of last ACT, and likewise
of last RD and last WR. The banks written in a clock take places 0 up, the
newest first, and every other bank moves down by the number of written banks
that were behind it. The lane compares places to find the newest bank of its
set. The state grows with the bank count times the place width, where pairwise
age bits grew with its square.

RAA counters
~~~~~~~~~~~~

A clock's lanes change a bank's RAA counter to the larger of a floor and the
counter plus a step, where each decrement or barrier offers a floor.
``pd_raa_track`` sums the step and every floor candidate in the lanes' clock
and registers the sums. In the next clock it picks the largest floor while the
counter is added to the step, applies the result and compares it with
``RAAMMT``, so the RAA result meets the rule evaluation of the same lanes and
the violation event still leaves five clocks after the sampling edge.

Every floor candidate is the sum of the steps from one lane position to the
end, so a sum is formed for each position and the last barrier only selects
one of them. The drop queue's compares therefore reach no add. A step is read
from a table that ``pd_checker`` registers from the settings, which holds the
negated decrement of every count of refreshes and RFMs (0 to 5 each times
``RAA_REF_DEC`` and ``RAAIMT``), and only the count of ACTs is added to it. A
bank that no ACT lane names sees decrements alone. Its counts of refreshes and
RFMs are registered, and in the next clock its decrement is read from a copy
of the table one clock older, which is the table of the lanes' clock. Each
lane's bank is registered one-hot, and that select reads the counter for the
``RAAMMT`` compare and picks the counter that the lane's sums update.

Statistics
----------

``pd_stats`` is built when HasStats is set. It holds one ``pd_hotrow`` per
subchannel, the two ``pd_topk`` instances, the window counter, the dump
sequencer, the single record slot that feeds the trace path and the registers
of the 0x3000 window. Its ports are the ingress lanes, the checker's margin
sample, ``CTRL.stats``, the time base's stamp of the previous clock (internal
time and trace timestamp), the unit register request and response, the record,
its bound and ready, and the window-closed event.

The lanes are registered on entry, because they come from the ingress across
the top level, and the hot-row tables see them a clock later. The record slot
takes the time base's registered stamp as it is, so a record carries the time
of the clock before the one in which it is formed and no adder lies on the way
to the slot. The slot's bound is registered, the held record's time or else
the stamp, and so trails by a clock. The side queue's ready is a register,
and the record moves in a clock in which it is high. The last clock of a window is loaded into a register in the
window's first clock, so a close is an equality compare of two registers.

pd_hotrow
  An eight-entry ACT queue in front of the counting table. The queue takes up
  to five ACTs a clock in lane order and gives the table its two oldest
  entries, both read from registers. The table applies both ACTs in one clock.
  Refused ACTs reach ``ACT_DROPS`` a clock later.

  Key matching runs a clock ahead of the update. In each clock the two keys
  that will head the queue in the next clock are picked (from the queue, or
  the first two ACTs of the lanes by priority) and compared with every entry
  of the table. The result is corrected for the entries that the current
  update gives a new key, so the registered match vectors equal a compare
  against the table that the next clock sees. A register also holds whether
  the two next keys are equal. The second ACT's match is corrected for an
  entry that the first replaces.

  The minimum entry is the lowest set bit of the minimum mask. A parallel
  prefix count over the mask gives its lowest and second-lowest entries and
  whether it holds one or two entries. A new second key takes one of two
  candidates, both found from registers: the lowest or second-lowest entry of
  the mask, depending on whether the first ACT took the lowest, or, when the
  first ACT empties the mask, the lowest of the entries at the minimum plus
  one together with the first ACT's entry. Whether the second ACT empties the
  mask is decided from the same counts, without waiting for its entry. Each
  entry's next key and count are formed for both outcomes of the second ACT
  and chosen by its entry last. The mask update ends in its own registers and
  is never on the way to the counts or keys.

  When the mask empties, the new minimum is one above the old and the new mask
  comes from equality compares of every count with the old minimum plus one
  and plus two, both held in registers. Every new count is one of four values
  (count plus one or two, minimum plus one or two). The second table is a copy
  of the counting registers taken in the clock after a dumped close, with the
  entries in use at the close, so only the counting table has the update
  logic. The dump reads it through a 64-way read port from the second clock
  after the close.

pd_topk
  The store is a register array with a thermometer of used entries. The
  drained victim is compared with every entry in parallel, and the resulting
  thermometer gives its position, so no search or priority chain is needed.
  Each store slot then selects one of five sources (its own entry, the entry
  one or two below, the drained victim and the new pair). The largest entry is
  kept in a register of its own, because it changes only by a back placement
  or, once the store is full, takes the value of the last slot. Victim banks
  are held by role. The draining bank shifts toward entry 0, so its head is a
  register, and a swap copies the filling bank, with the clock's write, into
  the draining bank. Because one pair and one insertion happen per clock, the
  draining bank is empty by the time its partner fills, and an assertion
  checks that no pair is ever busy.

Dump sequence
  At a close with no dump in progress the sequencer clears the hot-row top-k,
  then walks the closed tables one entry per clock while the record slot is
  free, loading a hot-row record for every entry with a count and registering
  the same entry as a top-k pair. One clock after the walk it freezes the
  hot-row top-k, waits for it to be ready and writes its report. The margin
  report shares the slot and waits while the dump uses it.

  With the trace path idle the side queue takes a record every clock
  (pd_side_queue), so the slot is always free. In ``make test``,
  ``top_stats_dump_time`` reads the dump in progress up to 168 clocks after
  the close with full tables against its limit of 184 (132 with empty
  tables), and ``top_max_stats_dump_time`` up to 579 clocks in the maximum
  build against 600.

Record slot
  One register holds the record offered to the trace path. A record is stamped
  with the time base's stamp of the clock before the one in which it is loaded,
  and the bound is the held record's time, or that stamp when the slot is
  empty, so the stamps never fall.

Top-k unit
----------

``pd_topk`` is the ordered buffer of the statistics, used twice in
``pd_stats``. Its behaviour at these ports is the top-k unit of
``interface.rst`` (section Statistics), with one clock per judged pair.

=============== ======= ================================================================
Parameter       Default Meaning
=============== ======= ================================================================
pair_t          --      packed struct with the fields ``value`` and ``tag``, ordered by
                        value and then tag
SignedValue     0       ``value`` is two's complement (the margin) rather than unsigned
K               32      store entries, 4 to 64
VictimDepth     8       entries of each victim bank, 2 to 8
=============== ======= ================================================================

=========== ==== ======================== ==========================================================
Port        Dir  Type                     Description
=========== ==== ======================== ==========================================================
clk_i       in   logic                    clock
rst_ni      in   logic                    asynchronous reset, active low, empties the unit
in_valid_i  in   logic                    a pair is offered in this clock
in_pair_i   in   pair_t                   the pair
freeze_i    in   logic                    freeze request, acts as described for clock ``c``
clear_i     in   logic                    clear request, empties the unit at the end of the clock
store_o     out  pair_t [K-1:0]           the store, entry 0 the smallest, entries at and above
                                          ``fill_o`` hold no meaning
fill_o      out  logic [$clog2(K+1)-1:0]  entries in the store
frozen_o    out  logic                    the unit is frozen (from the clock after the request)
ready_o     out  logic                    frozen and both banks empty, ``store_o`` is the report
inexact_o   out  logic                    a busy or missed pair since the last clear
busy_o      out  logic                    high for one clock, the clock after a busy pair was offered
missed_o    out  logic                    high for one clock, the clock after a missed pair was
                                          offered
=========== ==== ======================== ==========================================================

All outputs are registered. ``store_o``, ``fill_o``, ``frozen_o`` and
``inexact_o`` show the state at the start of the clock, so a pair offered in
clock ``c`` is reflected in them from clock ``c + 1``, and a victim from the
clock after its insertion.

pd_trigger
  The trigger sequencer, in seven files. ``pd_trig_regs`` holds the register
  window. Its arm bit is registered once more before it joins the lanes,
  because the lanes seen in the clock after an arming write belong to the
  step of the write's own clock. ``pd_trig_compare`` takes the ingress lanes
  of all subchannels and works in three stages: comparator hits (clock 2),
  the order of the step's records by internal time and subchannel together
  with the cross terms (clock 3), and the records placed in that order
  (clock 4). The lanes' internal times are also passed on in lane order.
  ``pd_trig_seq`` holds the stages from clock 5 on, with ``pd_trig_table``
  ahead of the loop, the loop itself in ``pd_trig_loop`` and ``pd_trig_path``
  after it.

  The order of clock 3 compares only the low bits of the internal times. A
  record waits in its skid buffer only while records of its own or an
  earlier tap clock leave ahead of it, and at least five of them leave in
  every clock across the subchannels, because the subchannel whose first
  record kept back is the earliest of all releases the five ahead of it. A
  record
  therefore leaves within ``(SkidDepth * NumSubch - 1) / 5`` clocks of its
  arrival (12 in the default build, 51 in the maximum), and the records of
  one step lie less than that many tap clocks plus one apart. The order of a
  pair is the sign of the difference of the low ``OrderBits`` bits, the
  number of bits that span this distance in CK plus one (8 in the default
  build, 10 in the maximum), and the cross terms compare the same bits above
  the phase. Every pair of records is ordered, and its tap clocks compared,
  in clock 2 as the lanes arrive, so clock 3 only counts the earlier records
  of each. The released times of the subchannels lie between the oldest
  record still held and the next tap clock, so the lowest of them, which
  bounds the step's trigger records, is found from the same low bits in a
  tree of differences. Assertions check both spans on the full times, and
  the check of the placed records compares full times as well.

  The comparators read the register block's settings directly, in clocks 2
  and 3. The stages from clock 5 on read a copy of the state and shared
  settings that is loaded at the end of clock 4 whenever the step about to
  enter clock 5 is armed, and the tables inside ``pd_trig_seq`` are
  registered from that copy. Settings cannot change while the sequencer is
  armed, and a window write takes three clocks, so a write after a disarm
  takes effect no earlier than the end of clock 4 of the last armed step and
  the copy still holds the armed settings for it. The first step of the next
  arming comes at least seven steps after the last armed step, so it reaches
  clock 5 no earlier than the last armed step reaches clock 12. Clock 12
  reads only registered tables, which lag the copy by a clock and so still
  hold the earlier settings. The counter mode is registered for clock 12 for
  that reason. An assertion in ``pd_trigger`` checks that no setting changes
  while an armed step is in clocks 2 to 4.

  ========= ===================================================================
  Clock     Stage
  ========= ===================================================================
  5         violation events met with the records, condition of every state
            and branch on every position
  6         running counts of those conditions, counter factor, first exit
            of every entry with its target and actions (``pd_trig_table``),
            and in the maximum build the composition inside each block of
            positions
  7         end-of-step results inside each group of four positions (the
            later four blocks in the maximum build)
  8         end-of-step results of the groups joined (the earlier three
            blocks)
  9         the loop (``pd_trig_loop``), fire actions registered into
            ``trig_o``
  10, 11    the branches taken at every position (``pd_trig_path``), the
            earlier half of the positions in clock 10
  12        actions of the taken branches, the step's trigger record and the
            counters
  ========= ===================================================================

  ``trig_o`` is high in clock 10 and the trigger record reaches the trace
  path in clock 13. A position is one of the step's records or its clock
  slot, ``NumPos`` in all (11 in the default build, 41 in the maximum).

  At clock 5 an event belongs to the lane of its own subchannel whose internal
  time equals the event's later-command time. Only the low 16 bits are
  compared, which is exact because an event and the lanes it meets lie far
  less than 2^16 CK apart, and an assertion compares the full times. An event
  that the checker passed to a later clock meets no lane of its command's step
  and is not used. The running counts are a prefix sum of ``log2(NumPos)``
  levels, formed at clock 6 so that the violation events, which reach the
  unit late in clock 5, only pass the condition terms in their own clock.
  The counter factor is left out of the conditions and applied at clock 6,
  where it gates the exits and the running counts of the branch as a whole,
  so its lag is seven steps (``n - 7``). From the first armed step's clock 6
  until its counter update, the counter factor compares zero with the
  thresholds, so that the first armed steps never see counts from before
  arming.

  An entry is a state entered after a given position of the step. It counts
  from zero at the next position, both of its occurrence counts start at
  zero, and its timeout cannot expire in that step, because the step in
  which a state is entered does not count. The first exit of an entry and
  everything after it therefore depend on the step's conditions alone, so the
  table holds exactly ``NumPos * TrigStates`` entries (176 in the default
  build). The carried counts and the timer matter only to the state carried
  in from the previous step, and only until its first exit, which the loop
  resolves itself. At clock 6 each entry finds its first exit. A branch
  reaches its count at one position at most, the one whose running count
  equals the count at the entry plus the occurrence count, so each branch
  needs one compare per position and no search. Branch 0 wins a tie.

  The end-of-step result of an entry is the result of the entry it exits to.
  That entry lies at a later position and is entered in one of the two
  targets of the exiting state, which the registered settings name (held
  one-hot, so that each selection is an AND-OR), so the results are composed
  from the last position back, reading for each entry the result of its
  target after its exit position. A result holds the state at
  the end of the step, the remaining count of each branch saturated at
  ``NumPos`` (no step holds that many conditions of one branch), the count
  the state has reached since its entry, whether a fire or a
  record-writing branch lies on the way, and the first position whose
  branch writes a record. Pointer doubling over the positions
  was not used, because each of its rounds reads the result of any entry from
  every entry, which is ``(NumPos * TrigStates)^2`` selections a round
  against ``2 * NumPos`` candidates an entry here.

  A chain of compositions through every position does not fit two clocks
  after layout, so the default build composes its positions in groups of
  four, counted from the last (positions 0 to 2, 3 to 6 and 7 to 10). Clock
  6 registers, beside each entry's first exit, the one-hot target and the
  actions of the branch that it exits by, which keeps the fan-out of the
  settings off clock 7. At clock 7 each group composes its own entries from
  its last position back: each entry selects the entry it lands on in one
  AND-OR over the later positions of its group and their states, and adds
  its own exit's actions behind the selection. An entry whose path stays
  inside the group gets its full result there. An entry whose path leaves
  the group keeps instead the position and state that the path enters
  outside it, with the fire, write and first writing position of the path up
  to that exit. The last group's results are thus complete at clock 7. At
  clock 8 an entry whose path leaves its group follows it through the
  registered values of the groups in between (for the first group, one
  selection among the 64 entries of the middle group) and then selects the
  result of the entry of the last group that the path enters (one of 64),
  with the actions of the path up to there in front. No group waits for the
  selections of another, so the longest chain is three compositions at clock
  7 and two selections at clock 8, where the serial form took five
  compositions in each clock. The first group's selection in the middle
  group is registered decoded at clock 7, where the first group's chain is
  one composition shorter than the others. The selections share no terms
  between entries as the serial compositions did, and the unit takes about
  75,000 cells and 7,900 flip-flops more than with the serial chain.

  For the maximum build's 41 positions a path would pass up to nine groups
  in between at clock 8, so ``pd_trig_table`` composes its steps in blocks
  of six positions there (parameter ``Form``, blocked for steps of more than
  12 positions and grouped otherwise). At clock 6, beside the first exits,
  each block finds the first exit of every entry inside the block from
  counts of the block's own conditions, and composes its entries from the
  block's last position back. An entry thereby reaches the last entry on its
  path whose first exit leaves the block or never comes, and keeps that
  entry's place in the block with the fire, write and first writing position
  of the path up to it. Clocks 7 and 8 then chain the blocks from the last.
  An entry whose first exit leaves its block composes from the results after
  the block as in the serial form, and every entry of the block then selects
  the result of the entry that its path leaves from (one of 96) and puts its
  own actions in front. A block thus costs one composition and one
  selection, clock 7 takes the later four blocks and clock 8 the earlier
  three. The serial form, which no build takes, is the reference:
  ``tb_trig_table`` compares the grouped form with it on random steps of the
  minimum and the default build, and the blocked form on the default and the
  maximum build, with paths of up to 40 exits in the maximum build. A
  composition of logarithmic depth over the blocks would select, at each
  level, among every entry of the merged blocks, several times the gates of
  this form, and was not built.

  The loop at clock 9 carries the state, each branch's remaining count in
  full and saturated, and the timer. It compares the saturated counts with
  the carried state's running counts to find its first exit, and reads the
  result of the entry it lands on, which gives the next state, its counts and
  ``trig_o``. When the state stays, its remaining counts are lowered by the
  step's occurrences. A state entered in the last step has its full count
  formed here from the occurrence count and the count it reached, and loads
  its timeout length at the start of the step, which keeps both tables off
  the exit search. The step before the first armed step loads state 0 and
  its counts, so arming is not on the loop's path either.

  The stages after the loop carry no state from step to step. Clocks 10
  and 11 walk the step forwards from the entry that the carried state landed
  on and mark, at each position, the state that left there and its branch.
  The loop registers both targets of the state it started the step in, so
  the walk decodes that entry rather than selecting it from the settings,
  and clock 11 takes it decoded from clock 10.
  Clock 12 selects the actions, counts the fires and lost records, chooses
  the trigger record and updates the counters, as the specification orders
  them within the step.

  The record's bound to the merger is a register loaded with the bound of
  the steps as they stand after the clock's shift. Each record takes at
  least the time of the one before, so the oldest step past the loop that
  writes bounds every record to come, at the time of its first writing
  position. Each end-of-step result carries that position, and the loop
  publishes its time for its own step at clock 9. When no step past the
  loop writes, the bound is the lowest of what the armed steps up to the
  loop may write and of the steps still to come. A step at clock 7 or later
  may write no earlier than the first position where a record-writing
  branch of any state holds, which is found at clock 6 from the conditions
  alone, and a step that has no such position holds nothing back, as a
  disarmed step does. A younger step counts at the lower of its slot time
  and released time, taken in clock 2. The bound covers the record in the
  output register and never falls, so no record leaves below a bound
  already published, which assertions in ``pd_trig_seq`` check.

  Every record from the sequencer is a trigger record of subchannel 0, so
  the side leaf compares its bound as a key with the trigger class, which
  passes commands and violations of the same time. The bound goes to the
  side leaf from the sequencer's register, beside the side stream's bound,
  which covers only the records already in the side queue. The violation
  record then waits for the sequencer only when the sequencer may write a
  record below it.

  The trigger queue is merged as a sorted source, but a step can hold a
  record that left its skid buffer a clock late, with an internal time below
  that of a record of the step before. Clock 12 therefore gives each trigger
  record the later of its own internal time and that of the previous trigger
  record, held in a register, and leaves the timestamp field as it is. The
  comparison for every position is formed from registers beside the action
  selection, so only the final selection lies on the record's path. The bound
  is unchanged, because the time only rises. An assertion in
  ``pd_side_queue`` checks that the queue's input is sorted.

  ``make synth-unit UNIT_TOP=pd_trigger`` gives 467,169 cells and 59,676
  flip-flops (104 CPU seconds and 1.5 GB at the peak with two threads). By
  ideal clocks before repair the worst path runs from the loop's state
  register through its exit search and landing into the trigger record's
  bound (``bound_q``) and misses the period by 351.4 ps, and the twenty
  worst paths all end in that register. The comparators' hit path from the
  ports misses by 39.1 ps and the register block meets with 63.1 ps. The
  synthesis estimate of the layout meets the clock with 64 ps to spare, on
  the path walk into the taken branches. A run with the report extended to
  the sequencer's stages (a copy of the synthesis script, not a make target)
  gave the same cells and slacks, with the table's compositions of clock 7
  at +137.4 ps and its selections of clock 8 at +200.8 ps by ideal clocks,
  the first exits of clock 6 at -67.0 ps from the arming flags through the
  counter factor, the path walk at -89.8 ps into the taken branches, the
  loop at -131.3 ps into its remaining counts, and clock 12 at -265.9 ps
  into the trigger record and -90.5 ps into the counters. The slacks of one
  stage move by up to 300 ps between runs on nearly the same RTL, because
  synthesis gives up spare time for area against its estimate.

  Laid out alone under the clock margins (``make pnr UNITS=pd_trigger``,
  639,724 cells), the unit routes every net with no DRC violation, meets
  setup with 11.0 ps to spare at WC and 701.9 ps at BC and hold with 42.5
  ps at WC and 6.7 ps at BC, and its routed netlist is proved equal. The
  worst path at WC is the path walk of clock 11 into the taken branches. Read from the same layout with a timing script
  of its own (not a make target), the table meets with 85.1 ps at clock 8,
  99.0 ps at clock 7 and 121.6 ps into the stay results of clock 6, the loop
  with 103.3 ps, the trigger record's bound with 24.9 ps and the comparators
  with 35.4 ps from the ports.

  Two earlier forms of the grouped table were synthesized, and one of them
  laid out. With each composition of clock 7 selecting through the one-hot
  targets of the settings and the walk selecting its first entry from them,
  the extended run gave 471,621 cells, clock 7 at -12.5 ps, about 300 ps of
  it in the fan-out of the targets, and the walk at -198.9 ps. With one
  AND-OR a composition, the walk's start decoded, and the first group
  selecting among the middle group's results at clock 8, ``make synth-unit``
  gave 465,590 cells and 74.2 ps to spare by the estimate. Its layout
  (646,237 cells) routed every net with no DRC violation, met hold and setup
  at BC and was proved equal, but missed setup at WC by 8.9 ps (-19.6 ps in
  total) on that chained selection, where the fan-out of the last group's
  and then the middle group's results took about 1.1 ns of buffers. Clock 7
  met there with 20.4 ps, from the targets. The registered exit targets of
  clock 6 and the selection through the middle group's registered values
  came from that layout.

  Before the grouped table, the same run gave 392,219 cells and 51,779
  flip-flops (85 CPU seconds and 1.3 GB at the peak with two threads). By
  ideal clocks before repair the worst path ran from the loop's state
  register through its exit search and landing into the trigger record's
  bound (``bound_q``) and missed the period by 237.2 ps. The comparators'
  hit path from the ports missed by 90.7 ps and the register block by 68.2
  ps. The synthesis estimate of the layout met the clock with 6.6 ps to
  spare, on the composition into the results, and the layout of that
  revision missed setup in the serial table by 391.7 ps (README, Layouts).
  Selecting the time and the compare of the first writing position for each
  exit beside the loop's exit search was synthesized and dropped. It gave
  +19.4 ps by the estimate but -295.5 ps by ideal clocks, on a path from the
  arming flags through the lowest of the younger bounds.

  Before the trigger-record bound was published from the loop, the same
  run gave 366,583 cells and 51,310 flip-flops (77 CPU seconds and 1.3 GB
  at the peak with three threads). By ideal clocks before repair the worst
  path was the chain of compositions at clock 8, from the one-hot targets
  into the results, which missed the period by 206 ps, and the path walk of
  clock 11 missed by up to 179 ps. The register block's write path into the
  comparator settings missed by 99 ps, and the comparators by 37 ps on the
  hit path from the lanes' ports. The synthesis estimate of the layout
  missed the clock by 2 ps. Two runs on earlier forms of this revision gave 367,490 and 369,835
  cells, -208 and -194 ps in the composition, +16 and -10 ps in the
  comparators, and 15 and 17 ps to spare by the estimate. The run of
  367,490 cells also showed the first exits of clock 6 at up to -205 ps,
  from the arming flags through the counter factor, and the run of 369,835
  cells the lowest released time at -174 ps from the ports, before it was
  taken from the low bits.

  Synthesized alone (``make synth-unit UNIT_TOP=pd_trig_compare``, the
  default build with its ports under the port delays), the comparators gave
  68,513 cells and a worst slack of -41 ps in the rank count with full
  times. With the pairs ordered in clock 2 they give 64,655 cells and a
  worst slack of +28 ps, on the hit path from the ports, and no rank or
  cross-term path is among the twenty worst (all at or above +66 ps). In the
  maximum build (``make synth-unit UNIT_TOP=pd_trig_compare_max``) they gave
  503,669 cells with the rank count among the twenty worst paths (-102 to
  -185 ps), and give 365,297 cells, with the twenty worst paths all on the
  hits from the ports (-113 to -165 ps). The synthesis estimate of the
  layout meets the clock in all four runs. Synthesis gives up spare time for
  area in these runs, so their slacks tell mainly which paths are the
  longest.

  Before the low-bit order and the registered bound, the run gave 380,694
  cells and 51,261 flip-flops, of which about 3,500 hold the copy of the
  settings. By ideal clocks before repair the sequencer's worst path missed
  the period by 214 ps. It runs from the one-hot targets through a chain of
  compositions at clock 8 into the results. The report names the worst path
  of each unit and the twenty worst paths of the run, so the slack of the
  loop and of the path walk, which is no worse than this, was not read
  separately. Outside the sequencer the register block's write path from the
  APB request into the comparator settings missed by 306 ps and the
  comparators by 64 ps, both under the 30 percent input delay of the unit's
  ports. The synthesis estimate of the layout met the clock with 9 ps to
  spare, on the register read path. Before the copy of the settings the same
  run gave 362,161 cells, -239 ps in the sequencer, -298 ps and -31 ps
  outside it and 32 ps to spare by the estimate. The first form of this table,
  which decoded the target index in every composition and formed the running
  counts at clock 5, gave -426 ps in the composition and -400 ps from the
  violation events through the running counts. The earlier loop, which
  walked the positions in its own clock, gave -1091 ps.

  The maximum build (``make synth-unit UNIT_TOP=pd_trigger_max``) gives
  3,916,519 cells and 195,179 flip-flops, 1,208 CPU seconds and 11.4 GB at
  the peak with two threads. It misses the period by 4,181 ps by ideal
  clocks before repair and by 3,565 ps by the synthesis estimate of the
  layout. The worst path and the twenty worst by ideal clocks now lie in
  the path walk of clock 11 (``pd_trig_path``), from the walk's registered
  marks of clock 10 (``on_late_q``) or the loop's start state into the
  taken branches (``take_code_o``, ``take_from_o``). The walk passes the
  positions one after another, half of them in each clock, like the serial
  table before it. A second run of the same target, with the report
  extended to the table's registers (a copy of the synthesis script, not a
  make target),
  gave 3,800,695 cells, -4,324 ps by ideal clocks and -3,671 ps by the
  estimate on the same walk. In that run the table missed by 3,337 ps into
  the results of clock 7, whose four blocks take about 1.2 ns each, by
  2,933 ps into the results of clock 8, by 2,771 ps into the blocks' own
  compositions of clock 6 (from the arming flags through the counter
  factor) and by 1,678 ps into the first exits. The loop missed by
  1,000 ps. The blocked table shortens the chain but does not close, and
  neither the walk nor the first exits have a form for 41 positions yet.

  Before the blocked form, the same run gave 2,802,691 cells and 181,428
  flip-flops, 808 CPU seconds and 7.7 GB at the peak with three threads,
  and missed the period by 5,618 ps by ideal clocks and by 5,106 ps by the
  estimate, in the composition of clock 8 from the exits of the earlier half
  (``exit_late_q``) into the results, where all twenty worst paths ran. The
  run before the low-bit order and the registered bound gave 2,921,567
  cells, -5,558 ps and -5,135 ps on the same path. About 69 percent of the
  gates of that run were in ``pd_trig_table``. Each composition costs about
  320 ps at the slow corner and a clock holds about five, so no split of
  the serial chain over clocks 6 to 8 can close.

Compression budget
------------------

The ratio is raw bytes (12 per command) over every byte written to the
buffer. The fixed cost per 4 KiB block is the sync record (24 bytes and 16 per
subchannel, 56 in the default build) and at most 12 bytes of padding at the
block end, because no coded record is longer than 13 bytes. That is at most
68 bytes, or 1.7 percent.

Sequential reads with page hits, one stream per subchannel, a row of ``n``
reads at a constant spacing, then a precharge and the next row:

============================= ======= =====================================
Command                       Bytes   Form
============================= ======= =====================================
PREpb                         4 or 5  CMDS with a 1- or 2-byte delta
ACT of the next row           4 or 5  ACTN (row delta +1)
first RD (tRCD after the ACT) 2 or 5  NEXT or COL, row omitted, 1-byte delta
second RD (new spacing)       2       NEXT, 1-byte delta
every further RD              1       NEXT, repeat
============================= ======= =====================================

With ``n`` = 16 that is at most 5 + 5 + 5 + 2 + 14 = 31 bytes against 18 raw
records (216 bytes), 7.0:1, or 6.8:1 with the block overhead. Even if every
read needed a delta byte (2 bytes each) the ratio stays above 5:1, so the 3:1
target holds with margin for any row length of 4 reads or more.

Uniform random addresses hit a page almost never, so each access is a PREpb,
an ACT with a random row and a RD or WR whose row is omitted (the ACT gave
it). With deltas below 256 CK this is 4 + 6 + 5 = 15 bytes against 36 (2.40:1),
and with every delta in 256 to 65,535 CK it is 5 + 7 + 6 = 18 bytes (2.00:1).
Closed-page traffic without the PREpb (ACT and RDA) gives 11 to 13 bytes
against 24, 2.18:1 to 1.85:1. With the block overhead the worst of these is
1.82:1, which meets the 1.8:1 target only narrowly; it needs every command more
than 255 CK from the previous one of its subchannel, and any refresh, a
repeated delta or a near row raises it.
