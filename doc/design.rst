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
  ``make synth``'s settings and script with SYNTH_TOP set to pd_codec), the
  codec has 5,326 flip-flops and 44,782 cells and infers no memory. Its worst
  path by ideal clocks, before repair, misses by 120 ps, and the synthesis
  estimate of the layout meets the period with 19 ps to spare. That path runs
  from the records at the input through the row table's forwarding compare
  into the first-stage register, and carries the constraint file's input
  delay of 30 percent of the period. The worst internal path (71 ps short)
  runs from the state registers through the delta test, the form choice and
  the byte placement into the head register.

pd_side_queue
  Formats violation, trigger and time-load records and queues them. Losses are
  counted and reported by a gap record.

pd_merger
  A binary tree of merge nodes over the sources (per subchannel the commands,
  the skid gaps and the violations, then the trigger and time-load sources).
  Each node passes on the next ten records of its two inputs in order, two
  clocks per level. Keys are 18 bits, 12 bits of time relative to a merge base
  counted in 1024-CK blocks, then class and subchannel. A record enters the
  tree only when its time lies in the base block or the next, and the base
  moves only as records leave, so the reduced keys never alias. Up to ten
  records per clock go to the packer, in every build, and each subchannel's
  violations drain at two per clock.

pd_packer
  Packs records into 512-bit lines, closes up to two lines per clock, starts
  every 4 KiB block with a sync record and reports record counts and trigger
  records to the buffer.

pd_trace_buffer
  Sixteen banks of ``pd_sram_1p``, ring pointers, block table, capture modes,
  trigger and pre-trigger handling, and the APB line readout.

pd_regs
  The APB4 subordinate, registers, counters and interrupts.

pd_fifo and pd_sram_1p
  The one FIFO of the design and the single-port RAM wrapper.

Planned units
-------------

The trigger sequencer, statistics and AXI drain are not built in this
revision. One rule for them is fixed already.

* The sequencer advances once per record, in time and then subchannel order.
  Earlier pipeline stages compute, for every state and lane, the state and
  occurrence count that the rest of the clock would leave if the sequencer
  entered that state at that lane. The loop that closes each clock then
  resolves only the current state's first exit and selects the precomputed
  result, so it holds no chain of dependent state decisions.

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
