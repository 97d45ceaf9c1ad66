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

pd_trace_fifo
  One per subchannel. Queues bundles of up to five lanes and accounts for
  losses. While it is backed up, arriving lanes are packed into full bundles,
  so a backlog drains faster than it arrives. A trace-FIFO gap record rides in
  a slot at the front of a bundle. Skid-buffer gaps form a merger source of
  their own, because where a drop falls among the lanes is known only once
  ``released`` passes it. Its watermark is the oldest internal time anywhere in
  its path.

pd_raw_format
  Turns a bundle of lanes into raw command records (the codec replaces it when
  built and enabled).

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
  two clocks per level. Keys are 18 bits, 12 bits of time relative to a merge base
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
  the packer, where the codec context will be appended.

pd_trace_buffer
  Sixteen banks of ``pd_sram_1p``, ring pointers, block table, capture modes,
  trigger and pre-trigger handling, and the APB line readout. The three closed
  lines and the open line of a clock are consecutive lines of one block, so
  they fall in four different banks.

pd_regs
  The APB4 subordinate, registers, counters and interrupts.

pd_fifo and pd_sram_1p
  The one FIFO of the design and the single-port RAM wrapper.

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

=============== ======= =========================================================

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
=======
pd_trigger
  The trigger sequencer, in four files. ``pd_trig_regs`` holds the register
  window. ``pd_trig_compare`` takes the ingress lanes of all subchannels and
  works in three stages: comparator hits (clock 2), the order of the step's
  records by internal time and subchannel together with the cross terms
  (clock 3), and the records placed in that order (clock 4). ``pd_trig_seq``
  then meets the checker's violation events at clock 5 and forms, for every
  position of the step (the records and the clock slot), every state and both
  branches, the condition and the running count of positions on which it has
  held. At clock 6 the loop walks the positions in order. A one-hot token
  marks the live node, which is either the state carried in from the previous
  step or a state entered after a given position. A state entered within the
  step has its threshold fixed by the position where it was entered, so the
  hits of every such node at every later position are formed in parallel,
  before the token reaches them. The carried state's hits, which need the
  state and remaining counts of the previous step, are also formed for all
  positions at once. Each position then costs one OR over the live nodes'
  exits, which places the token on the target state. The state after the
  step and its remaining occurrence counts are read from the final node in
  the same way. ``trig_o`` is the registered OR of the fire actions
  and is high in clock 7. At clock 7 the step's trigger record is chosen and
  the counters are updated, and the record reaches the trace path at clock 8
  with a bound equal to the lower of the next step's clock slot and the
  ingress release time.

  The token still passes the positions one after another, and the loop misses
  the clock period. ``make synth-unit UNIT_TOP=pd_trigger`` gives a worst
  slack of -1952 ps (ideal clocks, before repair) with 22,466 flip-flops and
  198,692 cells. The worst path runs from the carried state's thresholds
  through the token chain to the timer. A walk with one state selection per
  position gave -6727 ps with the same flip-flops. The
  end-of-step result of entering each state at each position is not computed
  in stages ahead of the loop, because it depends on the counter factor at
  every position. The factor of step ``n`` uses the counters after step
  ``n - 3``, and the loop of step ``n - 3``, the counter update and the
  condition stage of step ``n`` already fill those three clocks. Nothing that
  depends on the factor can therefore be placed earlier than the clock before
  the loop.

Planned units
-------------

The codec, qualifier, trigger sequencer and AXI drain are not built in this
revision. Two rules for them are fixed already.

The codec, qualifier, statistics and AXI drain are not built in this
revision. One rule for them is fixed already.

* The sync record's codec context includes each subchannel's previous
  timestamp delta and column spacing, so the short forms for a repeated delta
  and a repeated spacing decode from any block.
