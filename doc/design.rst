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
of its pair, so the command's path through the merger sets the latency. In
``top_viol_latency`` the steps fall on these edges, counted from the edge that
samples the later command:

==== ==================================================================
Edge Step
==== ==================================================================
5    violation event in the checker's output register
6    violation record in its side queue
7    violation record in its leaf node's buffer
8    command record in its leaf node's buffer
9    selection of the leaf nodes
10   command and violation records in the buffers of the second level
11   selection of the second level
12   both records in the root's buffers
13   root selection, the merger's output
14   packer input register
15   packer bundle register
16   packer placement register
17   closed and open lines at the packer's outputs
18   line written into the trace buffer
==== ==================================================================

``make latency`` measures 18 clocks in the simulator, above the 16-clock
target. The steps were read from a trace of this test. The command record
reaches its leaf at edge 7, so only shorter paths in the merger or the
packer can close the remaining two clocks.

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
  Counts DFI clocks, holds the time offset and applies loads. It supplies the
  ingress with the internal time and the trace timestamp of phase 0 of the
  clock it stamps, with any load already applied, so the ingress adds only the
  phase. It supplies the
  tracker with the internal time of the most recent load (for the straddle
  flag). It emits a time-load record per load to its side queue.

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
  the tracker saw them. Both bounds rise at the single
  deadline per rank that the lane preparation compares, which is why the low
  bound skips a rise instead of restarting its phase. The tracker takes at most
  one rise per rank in a clock, and after a skid backlog ``released`` can jump
  by several clocks, so ``pd_checker`` raises a nonzero tREFI below 128 CK to
  128 before the tracker sees it.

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
  compared with every entry. A skid drop is always later than the lanes of
  its own clock, so the queue holds only starts that are newer than every
  lane that has reached the FIFO. Under sustained overload a start can follow
  every clock while the lanes trail the drops by the skid buffer's delay. The
  depth is not proven; top_overload filled six entries, and the assertion
  ap_skid_marks_room checks it.

pd_raw_format
  Turns a bundle of lanes into raw command records. The qualifier uses it to
  see the record that each lane would become.

pd_qualifier
  One per subchannel, ahead of the trace FIFO and after the tap of the event
  pipeline. It evaluates the four filters on all five lanes in parallel,
  closes the holes that filtered lanes leave, and counts them. It is
  combinational between the tracker's lanes and the trace FIFO's input
  register, so it adds no clock, and ``released`` needs no delay.

pd_codec and pd_codec_format
  One codec per subchannel, between the trace FIFO's head and the merger,
  built when HasCodec is set. It takes the whole head bundle (a gap record and
  up to five commands) in one clock and codes it in the next, so it adds two
  clocks and no stall at five records per clock. The first stage parses the
  raw records, computes the deltas between neighbouring records and reads the
  row table. The second stage (pd_codec_format) resolves the chain through the
  bundle: every command's previous timestamp, delta register, ACT row, column
  command and spacing come from the last earlier command of the bundle that
  writes them, or from the state registers, so the loop from one bundle to the
  next is only the state registers. Refresh runs are formed only inside one
  bundle and never wait for the next. The coded bundle sits in a head register
  that the merger reads from its first untaken record. The codec's watermark
  is the first record of its first stage, then the trace FIFO's.

  The row table holds one valid bit and an 18-bit row per bank (NumRanks x 32
  entries, 1,216 bits in the default build and 9,728 in the maximum). It is a
  packed vector of flip-flops written from the first stage, five reads and up
  to five writes per clock, so no memory is inferred. Writes are taken from
  every ACT and every RD or WR with a known row at the moment the bundle enters
  the codec. Later records of the same bundle see earlier writes through a
  forwarding compare. The table is cleared at capture start and at every
  block start from the packer.

  Each coded record carries its subchannel's codec state after it in bytes 16
  to 31 of the merger's record, beyond its length. The packer keeps the last
  such context of each subchannel in packed order and writes the set into
  every sync record, so the context of a block is exact even for records
  coded before the block began.

  With the codec off the trace FIFO feeds the merger directly, so raw mode
  has the same bytes and the same latency as without the codec.

  Synthesized alone in the default build at 1818 ps (the ASAP7 slow corner,
  ``make synth-unit UNIT_TOP=pd_codec``), the codec has 5,332 flip-flops and
  45,026 cells and infers no memory. Its worst path by ideal clocks, before
  repair, misses by 152 ps, and the synthesis estimate of the layout meets the
  period with 28 ps to spare. That path runs from the first-stage register
  through the delta test, the form choice and the byte placement into the
  head register. The path from the records at the input through the row
  table's forwarding compare, which carries the constraint file's input delay
  of 30 percent of the period, meets the period by 87 ps in the estimate.

pd_side_queue
  Formats violation, trigger and time-load records and queues them. Losses are
  counted and reported by a gap record. It also queues the sequencer's trigger
  records and holds the statistics units' records in a two-entry FIFO whose
  ready goes back to the units. Two ``pd_merge_pair`` stages merge the
  software and sequencer triggers into the trigger source, and the time loads
  and statistics into the time-load source, one record per clock each, so the
  merger keeps its leaves.

pd_merger
  A binary tree of merge nodes over the sources (per subchannel the commands,
  the skid gaps and the violations, then the trigger and time-load sources).
  Each node passes on the next twelve records of its two inputs in order,
  two clocks per level (its input buffer, then its selection). A leaf writes
  the records it takes into its node's buffer in the clock of the take, and
  the root's selection is the merger's output, held with its records in the
  root's buffers until the packer takes it. Keys are 18 bits, 12 bits of time relative to a merge base
  counted in 1024-CK blocks, then class and subchannel. A record enters the
  tree only when its time lies in the base block or the next, and the base
  moves only as records leave, so the reduced keys never alias. Up to twelve
  records per clock go to the packer (eleven with one subchannel, whose
  sources give no more), and each subchannel's
  violations drain at two per clock. Two subchannels at five commands per
  clock give ten records per clock, and the two spare places let the tree
  catch up after a block end and carry the gap, violation and sync traffic
  that the trace path adds.

pd_packer
  Packs records into 512-bit lines, closes up to three lines per clock, starts
  every 4 KiB block with a sync record and reports record counts and trigger
  records to the buffer. A block holds its 24-byte sync record, 339 raw
  records and 4 bytes of padding, so ten raw records per clock need 121 bytes
  per clock on average. Two lines (128 bytes) cannot carry a bundle and the
  sync record in one clock, and every block start would cost a clock. Three
  lines (192 bytes) take a full bundle of twelve raw records with the sync
  record. A bundle that crosses a block end still takes two clocks, which the
  merger's spare places make up. The sync record is formed in one place in
  the packer, where the codec context will be appended. The packer has four
  register stages: the input, the bundle, the placement, and the closed and
  open lines. Each record is shifted straight into the window behind the
  open line, by the open line's fill plus its place in the clock's bytes.

pd_trace_buffer
  Sixteen banks of ``pd_sram_1p``, ring pointers, block table, capture modes,
  trigger and pre-trigger handling, and the APB line readout. The three closed
  lines and the open line of a clock are consecutive lines of one block, so
  they fall in four different banks. In AXI mode the same banks stage closed
  lines for the drain, which reads one line per clock in any bank that no
  write or APB copy uses in that clock. The ring control then takes the ring
  length from the memory ring, while the block table, which covers only the
  on-chip blocks, bounds the pre-trigger reach.

pd_axi_drain
  Writes the staged lines to the memory ring. Every clock the issue stage
  chooses one burst from the staged lines that are not yet issued: the rest
  of the current 16-beat slot when that many are staged, or fewer while it
  flushes. The burst's line count enters a 32-entry table that the line reads
  and the B channel follow with pointers of their own, and its AW enters a
  two-entry FIFO, so issue never waits for a response and up to 32 bursts
  overlap. Line reads follow the issued bursts in order into a four-line
  buffer run on credits, and the W stage cuts each line into beats. The free
  space of the fifo mode is registered, and the lines issued in the clock
  before are taken off it, which keeps the issue decision to one compare. The
  hold starts 64 lines short of a full SRAM, which covers the packer's
  pipeline at three lines per clock and the register on the hold itself.
  ``pd_axi_drain_regs`` holds the drain's window.

  Synthesis of the drain alone at the default build (``make synth-unit
  UNIT_TOP=pd_axi_drain_default``, whose wrapper registers the inputs) gives
  10,415 cells, 3,629 of them registers, and a worst slack of 29 ps at
  1,818 ps with ideal clocks before repair (19 ps by the layout estimate). The
  worst path runs from the issued-line index through the burst choice back
  to the same index. An earlier version that added the burst length to a
  48-bit address register after the burst choice was 55 ps short.

  The timeout's pad is placed by the packer's loop, between bundles, as a pad
  of the bytes left to the line end (the block limit modulo 64), so the
  loop's line and block accounting stays exact, and a pad that reaches the
  block end ends the block like any other.

pd_regs
  The APB4 subordinate, registers, counters and interrupts.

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
^^^^^^^^^^^^

A clock's lanes change a bank's RAA counter to the larger of a floor and the
counter plus a step, where each decrement or barrier offers a floor.
``pd_raa_track`` sums the step and every floor candidate in the lanes' clock
and registers the sums. In the next clock it picks the largest floor while the
counter is added to the step, applies the result and compares it with
``RAAMMT``, so the RAA result meets the rule evaluation of the same lanes and
the violation event still leaves five clocks after the sampling edge.

Statistics
----------

``pd_stats`` is built when HasStats is set. It holds one ``pd_hotrow`` per
subchannel, the two ``pd_topk`` instances, the window counter, the dump
sequencer, the single record slot that feeds the trace path and the registers
of the 0x3000 window. Its ports are the ingress lanes, the checker's margin
sample, ``CTRL.stats``, the clock count and time offset for stamping, the unit
register request and response, the record, its bound and ready, and the
window-closed event.

pd_hotrow
  An eight-entry ACT queue in front of the counting table. The queue takes up
  to five ACTs a clock in lane order and gives the table its two oldest
  entries, both read from registers. The table applies both ACTs in one clock.
  Key matches for both are compared against the registered table, and the
  second ACT's match is corrected for an entry that the first has just
  replaced. The minimum entry is the lowest set bit of the minimum mask. When
  the mask empties, the new minimum is one above the old and the new mask
  comes from equality compares of every count with the old minimum plus one
  and plus two, made in parallel from the registers. Every new count is one of
  four values computed from registers (count plus one or two, minimum plus one
  or two). The second table is a copy taken at a dumped close, so only the
  counting table has the update logic. The dump reads it through a 64-way
  read port.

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

Record slot
  One register holds the record offered to the trace path. A record is stamped
  with the clock in which it is loaded, and the bound is the held record's
  time, or the current time when the slot is empty, so the stamps never fall.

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
  The trigger sequencer, in four files. ``pd_trig_regs`` holds the register
  window. Its arm bit is registered once more before it joins the lanes,
  because the lanes seen in the clock after an arming write belong to the
  step of the write's own clock. ``pd_trig_compare`` takes the ingress lanes
  of all subchannels and works in three stages: comparator hits (clock 2),
  the order of the step's records by internal time and subchannel together
  with the cross terms (clock 3), and the records placed in that order
  (clock 4). The lanes' internal times are also passed on in lane order.

  ``pd_trig_seq`` meets the checker's violation events at clock 5. An event
  belongs to the lane of its own subchannel whose internal time equals the
  event's later-command time. Only the low 16 bits are compared, which is
  exact because an event and the lanes it meets lie far less than 2^16 CK
  apart, and an assertion compares the full times. An event that the checker
  passed to a later clock meets no lane of its command's step and is not
  used. The stage then forms, for every position of the step (the records
  and the clock slot), every state and both branches, the condition and the
  running count of positions on which it has held.

  At clock 6 the loop walks the positions in order. A node is either the
  state carried in from the previous step or a state entered after a given
  position. A state entered within the step has its threshold fixed by the
  position where it was entered, so the first exit of every such node (its
  position, branch and target) is found before the walk, from the conditions
  and running counts alone. Each exit is also composed with the exit that
  the entered node takes at the very next position. A node entered after
  position ``p`` is then reached from the nodes entered two or more positions
  earlier and from the carried state, and the walk over eleven positions is
  six levels deep. Only the carried state's exits, which need the state and
  remaining counts of the previous step, are formed inside the loop. The
  taken branches, the state after the step and its remaining occurrence
  counts are read from the nodes that were reached. A state entered during
  the step loads its timeout length at the start of the next step, which
  keeps that table off the end of the chain. ``trig_o`` is the registered OR
  of the fire actions and is high in clock 7. At clock 7 the step's trigger
  record is chosen and the counters are updated, and the record reaches the
  trace path at clock 8 with a bound equal to the lower of the next step's
  clock slot and the ingress release time.

  The loop still misses the clock period. ``make synth-unit
  UNIT_TOP=pd_trigger`` gives a worst slack of -1091 ps (ideal clocks, before
  repair) with 22,638 flip-flops and 286,271 cells. The worst paths run from
  the step's arming flag, which gates every condition, through the walk to
  ``trig_o`` and the actions of the taken branches. The worst path into the
  state and counts carried to the next step has -1018 ps. The walk that
  passed a token through the positions one after another gave -1653 ps with
  198,931 cells, and its worst path ran through the carried state into the
  remaining counts. With the timeout length loaded at the end of that chain
  the slack was -1952 ps, and a walk with one state selection per position
  gave -6727 ps. Small changes move a run by about 130 ps. The following variants
  of the one-after-another walk stayed within that spread and were not kept:
  finding the first exit of every node before the chain (-1575 ps), loading
  state 0 and the first counts in the clock before the first armed step with
  the carried counts held saturated to a few bits (-1578 ps), and holding the
  carried state and its counts one-hot (-1659 ps).

  The end-of-step result of entering each state at each position is not
  computed in stages ahead of the loop, because it depends on the violation
  and counter factors at every position. Violation events leave the checker
  at clock 5. The factor of step ``n`` uses the counters after step
  ``n - 3``, and the loop of step ``n - 3``, the counter update and the
  condition stage of step ``n`` already fill those three clocks. Nothing that
  depends on these factors can therefore be placed earlier than the clock
  before the loop, and a table built there would need a clock of its own,
  which the trigger-out latency of seven clocks leaves no room for.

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
