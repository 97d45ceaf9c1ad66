Perdido-DTC interface specification
====================================

Perdido-DTC watches the commands that a DDR5 scheduler issues on one to eight
subchannels of one channel, stamps each with its CK cycle, checks it against
per-bank timing rules and writes a trace of every command into an on-chip ring
or, through an AXI4 write manager, into system memory. The block has one clock
(``clk_i``, the DFI clock) and one active-low asynchronous reset (``rst_ni``).
It never stalls its source.

Build parameters
----------------

Every build parameter is a field of the configuration struct ``pd_cfg_t`` in
``pd_pkg``. The top level takes it as the parameter ``Cfg``.

================== ========= ========= ========= =====================================
Field              Minimum   Default   Maximum   Meaning
================== ========= ========= ========= =====================================
NumSubch           1         2         8         subchannels watched
NumRanks           1         2         16        chip selects or logical ranks
NumBankGroups      2         8         8         bank groups per rank
NumBanksPerGroup   2         4         4         banks per bank group (2 or 4)
TsWidth            48        48        64        trace timestamp bits
TrigStates         4         16        16        sequencer states
TrigComparators    4         32        32        comparators
TopK               4         32        64        entries of each top-k report
VictimDepth        2         8         8         entries of each top-k victim bank
BufferKiB          64        256       1024      on-chip trace buffer (power of two)
AxiDataWidth       128       256       512       AXI data bits
HasCodec           0         1         1         compressor built
HasChecker         0         1         1         timing checker built
HasStats           0         1         1         hot-row tables and top-k units built
HasAxiDrain        0         1         1         AXI drain built
================== ========= ========= ========= =====================================

Rows are 18 bits and columns 11 bits in every build. A unit that is left out
is not instantiated, its registers read as zero and its records never appear.

Ports
-----

The tap slot struct, the APB structs and the AXI structs are type parameters
of ``pd_top`` (``slot_t``, ``apb_req_t``, ``apb_rsp_t``, ``axi_req_t``,
``axi_rsp_t``). Their defaults are the ``pd_pkg`` types named below.

================ ====== ========================================= =====================================================
Port             Dir    Type                                      Description
================ ====== ========================================= =====================================================
clk_i            in     logic                                     DFI clock
rst_ni           in     logic                                     asynchronous reset, active low, released synchronously
tap_i            in     slot_t [NumSubch-1:0][7:0]                issued commands, slot p is CK phase p
systime_i        in     logic [63:0]                              system time in CK, low TsWidth bits used
systime_load_i   in     logic                                     load the trace time from ``systime_i``
trig_i           in     logic                                     external trigger, a sequencer condition
trig_o           out    logic                                     trigger out, registered
apb_req_i        in     apb_req_t (``pd_apb_req_t``)              APB4 request, 16-bit address, 32-bit data
apb_rsp_o        out    apb_rsp_t (``pd_apb_rsp_t``)              APB4 response
axi_req_o        out    axi_req_t (``pd_axi_req_t``)              AXI4 manager request channels (AW, W, B ready, AR, R ready)
axi_rsp_i        in     axi_rsp_t (``pd_axi_rsp_t``)              AXI4 manager response channels
irq_o            out    logic                                     interrupt, level, active high
================ ====== ========================================= =====================================================

A tap slot (``pd_slot_t``) has these fields.

========= ====== ===================================================================
Field     Bits   Meaning
========= ====== ===================================================================
valid     1      a command was issued in this CK
cmd       5      command code (table below)
ap        1      auto-precharge, for RD and WR
rank      4      chip select or logical rank
bg        3      bank group
bank      2      bank
addr      18     row for ACT, column in bits 10:0 for RD and WR, MR address in bits
                 7:0 and operand in bits 15:8 for MRW, MR address for MRR, bank
                 index in ``bank`` for the same-bank commands
========= ====== ===================================================================

Fields above the build's rank, bank group and bank counts must be zero. A
slot whose command code is not in the table is captured as it is and checked
by no rule. A two-CK command (ACT, RD, WR, MRW, MRR) occupies the slot of its
first CK, and the slot after it must be empty.

==== ======= ==== ======= ==== ======= ==== =======
Code Command Code Command Code Command Code Command
==== ======= ==== ======= ==== ======= ==== =======
1    ACT     5    PREsb   9    RFMab   13   SRE
2    RD      6    PREpb   10   RFMsb   14   SRX
3    WR      7    REFab   11   MRW     15   PDE
4    PREab   8    REFsb   12   MRR     16   PDX
==== ======= ==== ======= ==== ======= ==== =======

PREsb, REFsb and RFMsb act on bank ``bank`` of every bank group of the rank.
PREab, REFab and RFMab act on every bank of the rank.

Time
----

``pd_timebase`` counts DFI clocks from reset. Slots are sampled at the rising
edge of ``clk_i``, and the slots sampled at the edge that ends clock ``c``
have the internal time ``8c + p`` for phase ``p``, which is their CK cycle
since reset. Internal time is 64 bits wide and never wraps in practice. The
trace timestamp of a command is its internal time plus the time offset,
modulo 2 to the power TsWidth. The offset resets to zero.

A load (``systime_load_i`` high in clock ``c``) sets the offset so that phase
0 of clock ``c`` reads ``systime_i``. The slots sampled in that same clock are
stamped in the new base, so phase ``p`` of clock ``c`` reads ``systime_i +
p``. A load never moves internal time. Each load writes a time-load record.

Ingress
-------

``pd_ingress`` registers the eight slots of each subchannel, stamps each
occupied slot and writes the occupied slots of a clock, in phase order, into a
skid buffer of 32 entries. The skid buffer releases up to five records per
clock into five record lanes, oldest first. Legal DDR5 traffic with two ranks
can hold five commands in eight CK for as long as the scheduler likes (ACT and
PREpb to each rank and one column command), so four lanes would lose legal
traffic and the design uses five.

The skid buffers of all subchannels release in step. A record of tap clock
``t`` is released only when no subchannel still holds a record of a tap clock
earlier than ``t`` after its own release in that clock. Records of one tap
clock may therefore leave over several clocks, but no record overtakes an
earlier tap clock of another subchannel. Terms that refer to "the same clock"
(cross-subchannel trigger terms) mean the same tap clock.

A command that finds the skid buffer full is dropped. Room is judged against
the occupancy at the start of the clock, so the records released in the same
clock make no room for that clock's arrivals, and the arrivals of one clock
are taken in phase order until the buffer is full. Drops are counted per
subchannel (``SKID_DROPS``), reported in the trace by a gap record of source
0, and make the dropped command's rank unknown to the tracker. With the skid
buffer empty, a command leaves on its record lane two clocks after the edge
that sampled it.

Trace format
------------

The trace is a byte stream cut into 4 KiB blocks of 64 lines of 512 bits.
Byte 0 of a line is bits 7:0. Multi-byte fields are little-endian. Records
are a whole number of bytes, may straddle lines but never blocks, and begin
with a byte that gives their kind. A zero byte is padding and is skipped.
Every block begins with a sync record. Bytes after the last record of a block
are padding.

========== ================ ======= ==============================================
First byte Record           Bytes   Written by
========== ================ ======= ==============================================
0x00       padding          1       packer
0x01-0x10  raw command      12      every subchannel with the codec off or left out
0x11       sync             24 + C  packer, first record of every block
0x12       gap              16      trace FIFO, violation and side queues
0x13       time-load        24      time base
0x14       violation        32      timing checker
0x15       trigger          16      software trigger, sequencer
0x16       hot-row          --      reserved for the statistics
0x17       top-k            --      reserved for the statistics
========== ================ ======= ==============================================

A raw command record is 96 bits. Its first five bits are the command code, so
its first byte's low five bits lie in 1 to 16.

========== ======== ==================================================================
Bits       Field    Meaning
========== ======== ==================================================================
4:0        cmd      command code
5          ap       auto-precharge
8:6        subch    subchannel
12:9       rank     rank
15:13      bg       bank group
17:16      bank     bank
35:18      row      ACT: the row. RD and WR: the open row if ``rowvalid``, else zero.
                    MRW and MRR: ``addr`` bits 17:0. Other commands: ``addr`` bits 17:0
46:36      col      RD and WR: ``addr`` bits 10:0. Other commands: zero
94:47      ts       trace timestamp, low 48 bits
95         rowvalid RD and WR: the tracker knew the open row
========== ======== ==================================================================

The tap's ``addr`` of a RD or WR is its column. A decoder recovers every tap
field of an ACT, MRW, MRR, PRE, REF, RFM and power command from ``row``, and
of a RD or WR from ``col``.

A sync record starts every block.

====== ====== =====================================================================
Bytes  Field  Meaning
====== ====== =====================================================================
0      kind   0x11
1      flags  bit 0 codec on, bits 3:1 NumSubch minus 1, bit 4 TsWidth is above 48
3:2    ctxlen bytes of codec context that follow byte 23, zero with the codec off
7:4    seq    block sequence number since capture was enabled, the first block is 0
15:8   ts     full trace timestamp of the last timestamped record packed before
              this block, zero if none
23:16  count  records packed before this block since capture was enabled (sync and
              padding not counted)
====== ====== =====================================================================

With the codec on, the context holds, for every subchannel and in packed
order, the last timestamp, the previous timestamp delta, the last ACT row, the
last column command and its column spacing, so a decoder can start at any
block. Its layout is defined with the codec.

A gap record reports commands or records that were lost.

====== ====== =====================================================================
Bytes  Field  Meaning
====== ====== =====================================================================
0      kind   0x12
1      where  bits 2:0 subchannel, bits 5:3 source (0 skid buffer, 1 trace FIFO,
              2 violation queue, 3 trigger and time-load queues, 4 statistics
              queue)
3:2    count  records lost, 1 to 65535
9:4    first  trace timestamp of the first lost record, low 48 bits
15:10  last   trace timestamp of the last lost record, low 48 bits
====== ====== =====================================================================

A loss run longer than 65,535 records leaves as several gap records with the
same ``first`` field, the last one carrying the remainder. Pending losses are
discarded when capture ends.

A time-load record marks a load of the system time.

====== ====== =====================================================================
Bytes  Field  Meaning
====== ====== =====================================================================
0      kind   0x13
7:1    zero
15:8   new    trace timestamp of phase 0 of the load clock in the new base (the
              loaded value)
23:16  old    trace timestamp of the same CK in the old base
====== ====== =====================================================================

A violation record reports one violating pair.

====== ========== ==================================================================
Bytes  Field      Meaning
====== ========== ==================================================================
0      kind       0x14
1      rule       rule number (rule table)
2      where      bits 2:0 subchannel, bit 3 the pair straddles a time load,
                  bits 7:4 rank
3      bank       bits 2:0 bank group, bits 4:3 bank
11:4   others     mask of the other rules the same pair breaks (bit n is rule n)
17:12  first_ts   trace timestamp of the earlier command, low 48 bits
23:18  second_ts  trace timestamp of the later command, low 48 bits
26:24  measured   spacing in nCK, or the count of a count rule, saturated at 2^24-1
29:27  programmed the register value the pair was checked against
30     first_cmd  command code of the earlier command
31     second_cmd command code of the later command, zero for a time-driven report
====== ========== ==================================================================

Both timestamps are in the time base of the later command, so ``second_ts -
first_ts`` equals the measured spacing of a timing rule.

A trigger record marks a trigger.

====== ====== =====================================================================
Bytes  Field  Meaning
====== ====== =====================================================================
0      kind   0x15
1      source 0 software, 1 sequencer
2      state  sequencer state, zero for software
3      branch sequencer branch, zero for software
9:4    ts     trace timestamp, low 48 bits
15:10  zero
====== ====== =====================================================================

Full timestamps
^^^^^^^^^^^^^^^

Records carry the low 48 bits of their timestamps. With TsWidth = 48 that is
the whole timestamp. With a wider timestamp a decoder extends each one to the
value nearest the reference that has the same low 48 bits, where the reference
is the full timestamp of the previous timestamped record, the ``new`` field of
a time-load record, or the ``ts`` field of a sync record, whichever came last.
The extension is exact while consecutive records are less than 2^47 CK apart.

Order
^^^^^

Every record has an internal time: a command's own, the later command's for a
violation, the first lost record's for a gap, the load clock's phase 0 for a
time-load, and the moment of the trigger for a trigger record. Records are
written in order of internal time, then class (time-load, command, violation,
trigger, gap, statistics), then subchannel. Two subchannels issuing in the
same phase are therefore written in subchannel order. Sync and padding records
are placed by the packer and carry no internal time.

A software trigger written in the APB access phase of clock ``c`` has internal
time ``8c``, so it follows every command of clock ``c`` phase 0 and precedes
those of phases 1 to 7.

Trace buffer
------------

The buffer holds ``BufferKiB * 16`` lines in 16 banks of single-port SRAM
(line ``L`` in bank ``L mod 16``). Block ``b`` holds lines ``64b`` to ``64b +
63``. The line being filled is written through on every change, so a record
can be read over APB as soon as it is packed.

Capture starts when ``CTRL.capture`` goes from 0 to 1. The write pointer, the
block sequence number and the record count restart at zero and the first block
is written at line 0. Capture ends when ``CTRL.capture`` is cleared, when the
buffer stops or when it freezes. At the end of capture the partly filled line
is padded and written. Records that reach the buffer after the end of capture
are discarded without a gap, and ``STATUS.done`` is set.

========= =====================================================================
Mode      Behaviour
========= =====================================================================
0 stop    The ring fills once. Capture ends when the last line of the buffer is
          closed.
1 trigger The ring wraps, overwriting its oldest block, until a trigger. Capture
          then continues and ends just before a write would overwrite the block
          that holds the record ``PRETRIG_DEPTH`` records before the trigger
          record, or the oldest block in the buffer when the trigger arrived if
          that record is already gone.
========= =====================================================================

A trigger is the packing of a trigger record. Only the first trigger of a
capture counts. ``TRIG_COUNT`` gives the number of records packed before the
trigger record and ``TRIG_LINE`` its line. ``CTRL.mode`` and ``PRETRIG_DEPTH``
are sampled when capture starts. In trigger mode the last block before the
kept one is filled until the next record would start a new block, and then
capture ends. Records still inside the packer when software clears
``CTRL.capture`` are dropped and not counted. ``OLDEST_LINE`` gives the first line of the oldest
block still in the buffer, where a decoder should start. A trigger record that
reaches the buffer after the end of capture is discarded.

Software reads a line by writing its index to ``READ_LINE`` and then reading
``LINE_DATA0`` to ``LINE_DATA15`` (word ``n`` is bytes ``4n+3`` to ``4n``). A
read of ``LINE_DATA0`` copies the line into a holding register, and the other
words come from that register. When the line's bank is being written in that
clock the write goes first and PREADY stays low for the clock. A read of
``LINE_DATA15`` advances ``READ_LINE`` by one, modulo the buffer's line count.
A line read during capture returns the line as it stood when it was copied.

Reset
-----

``rst_ni`` resets every register of the block. While it is low, ``trig_o``,
``irq_o`` and ``apb_rsp_o.pready`` are low, no AXI valid is asserted and tap
slots and loads are ignored. In the first clock after ``rst_ni`` rises, tap
slots are sampled and an APB access is accepted. The configuration resets to
capture disabled and every timing register to zero, and every tracker field to
unknown. The block has one reset domain, so a reset with AXI bursts
outstanding must be applied together with the interconnect.

Registers
---------

APB addresses are byte addresses of 32-bit registers. An access to an address
that holds no register completes with PSLVERR high, returns zero and writes
nothing. Reserved bits read as zero. PSTRB and PPROT are ignored, every write
is a whole word, and an address that is not a multiple of four holds no
register. A write completes in its first access clock and takes effect at the
end of it. A read holds PREADY low for one clock and returns the value the
register held in its first access clock. A read of ``LINE_DATA0`` waits further
until the line has been copied, at least two clocks in all. A setup phase
driven while ``rst_ni`` is low is taken in the first clock after reset, with
one more wait state. Registers of subchannels above NumSubch read zero without
an error.

Register map
^^^^^^^^^^^^

The counters are 32 bits, saturate at their maximum and are cleared by writing
any value to them, except where noted. A counter adds an event one clock after
the event. A clearing write in the clock an increment is added leaves the
counter at that increment.

======== ================ ==== ==============================================================
Address  Name             Acc  Fields
======== ================ ==== ==============================================================
0x0000   ID               RO   0x50440001
0x0004   FEATURE0         RO   3:0 NumSubch-1, 7:4 NumRanks-1, 10:8 NumBankGroups-1,
                                11 four banks per group, 18:12 TsWidth, 22:19 TrigStates-1,
                                27:23 TrigComparators-1, 28 codec, 29 checker, 30 statistics,
                                31 AXI drain
0x0008   FEATURE1         RO   6:0 TopK, 10:7 VictimDepth, 21:11 BufferKiB,
                                23:22 AXI width (0 128, 1 256, 2 512), 27:24 record lanes
0x0010   CTRL             RW   0 capture, 1 codec, 2 checker, 3 statistics, 4 mode
                                (0 stop, 1 trigger), 5 AXI mode (0 on-chip, 1 system memory)
0x0014   STATUS           RO   0 capturing, 1 triggered, 2 done, 3 wrapped, 4 frozen by
                                trigger
0x0018   IRQ_STATUS       W1C  0 trigger, 1 capture done, 2 gap, 3 violation, 4 window
                                closed, 5 drain error, 6 ring threshold
0x001C   IRQ_ENABLE       RW   same bits as IRQ_STATUS
0x0020   SW_TRIGGER       WO   writing 1 to bit 0 triggers while capturing, reads zero
0x0024   PRETRIG_DEPTH    RW   23:0 records kept before the trigger
0x0030   WRITE_LINE       RO   line being filled, or the line after the last one written
                                (modulo the line count) once done
0x0034   OLDEST_LINE      RO   first line of the oldest block in the buffer
0x0038   TRIG_LINE        RO   line holding the first byte of the trigger record
0x003C   TRIG_COUNT       RO   record count of the trigger record
0x0040   READ_LINE        RW   line index for the next LINE_DATA0 read
0x0044   RECORDS          RO   records packed since capture was enabled, low 32 bits
                                (restarts one clock after capture starts)
0x0048   BLOCK_SEQ        RO   sequence number of the block being filled
0x0050   TIME_OFFSET_LO   RO   time offset, bits 31:0
0x0054   TIME_OFFSET_HI   RO   time offset, bits 63:32
0x0080   LINE_DATA0..15   RO   holding register words 0 to 15 (0x0080 to 0x00BC)
0x0100   SKID_DROPS0..7   RC   commands dropped at the skid buffer, per subchannel
0x0120   TRACE_DROPS0..7  RC   records dropped at the trace FIFO, per subchannel
0x0140   SIDE_DROPS       RC   records dropped at the violation and trigger queues
0x0200   TIMING0..37      RW   15:0 timing register ``n`` (timing register table)
0x0300   RULE_ENABLE_LO   RW   rules 31:0 checked and reported, resets to all ones
0x0304   RULE_ENABLE_HI   RW   rules 42:32, resets to all ones
0x0308   MARGIN_MASK_LO   RW   rules 31:0 sampled for the margin top-k, resets to all ones
0x030C   MARGIN_MASK_HI   RW   rules 42:32, resets to all ones
0x0310   SKIPPED_CHECKS   RC   checks skipped because the reference was unknown
0x0400   VIOL_COUNT0..42  RC   violating pairs per rule, counted even when the record is lost
0x0600   MIN_MARGIN0..42  RO   four words per rule (0x0600 + 16n): word 0 margin (signed,
                                0x7FFFFFFF until a pair is checked), word 1 location
                                (2:0 subchannel, 6:3 rank, 9:7 bank group, 11:10 bank),
                                word 2 trace timestamp bits 31:0, word 3 bits 63:32; writing
                                word 0 resets the rule's minimum
======== ================ ==== ==============================================================

Registers of later units (trigger, qualifier, statistics, AXI drain) lie at
0x1000     and above.

Interrupts
^^^^^^^^^^

``irq_o`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A status
bit is set by its event and cleared by writing one to it. When an event and a
clearing write meet in one clock, the event wins and the bit stays set. The
gap bit is set when any gap record is queued, the violation bit when any
violation is counted, and the capture-done bit when capture ends for any reason
other than software clearing ``CTRL.capture``.

Meeting requests
^^^^^^^^^^^^^^^^

==================================================== ================================================
Case                                                 Outcome
==================================================== ================================================
APB line copy of a bank that the packer writes       the write goes first, PREADY is low one clock,
in the same clock                                    the copy holds the new data
Software trigger in the clock the ring freezes or    the trigger counts only if its record is packed
stops                                                before capture ends, otherwise it is discarded
                                                     and ``TRIG_*`` do not change
Software trigger while capture is off                ignored, no record
System-time load in the clock a command is stamped   the command is stamped in the new base
Two loads in consecutive clocks                      two time-load records, each in its own clock
Writing ``CTRL.capture`` 1 while capture is on       no effect
Write to ``CTRL`` bit 1 (codec) while capturing      ignored, the codec mode changes only while
                                                     capture is off
Clearing write of a counter in the clock it counts   the counter keeps that clock's increment
==================================================== ================================================

Timing checker
--------------

Timing registers
^^^^^^^^^^^^^^^^

Every timing register is 16 bits in nCK (CK cycles), except the four counts at
the end of the table. A register of zero disables its rule in effect, because
no spacing is below zero. No speed-bin values are built in.

=== ============== =============================================================
No  Register       Meaning
=== ============== =============================================================
0   tRCD           ACT to RD or WR, same bank
1   tRP            explicit precharge to ACT, same bank
2   tRAS           ACT to precharge, same bank
3   tRC            ACT to ACT, same bank
4   tRTP           RD to precharge, same bank, also the implied precharge of RDA
5   tWRPRE         WR to precharge, same bank (write latency, burst and tWR), also WRA
6   tCCD_L         RD to RD, same bank group
7   tCCD_S         RD to RD, different bank group
8   tCCD_L_WR      WR to WR, same bank group
9   tCCD_S_WR      WR to WR, different bank group
10  tRRD_L         ACT to ACT, same bank group
11  tRRD_S         ACT to ACT, different bank group
12  tFAW           window of four ACTs
13  tWTR_L         WR to RD, same bank group
14  tWTR_S         WR to RD, different bank group
15  tRTW           RD to WR, same rank
16  tRR_RANK       RD to RD, different rank
17  tWW_RANK       WR to WR, different rank
18  tRW_RANK       RD to WR, different rank
19  tWR_RANK       WR to RD, different rank
20  tPPD           precharge to precharge, same rank
21  tRFC           REFab to any command, same rank
22  tRFCSB         REFsb to ACT of a refreshed bank
23  tREFSBRD       REFsb to REFsb, or to ACT of a bank it did not refresh, same rank
24  tREFI          refresh interval
25  REF_POSTPONE   refreshes that may be postponed (count)
26  REF_PULLIN     refreshes that may be pulled in (count)
27  tRFM           RFMab to any command, same rank
28  tRFMSB         RFMsb to ACT of a covered bank
29  RAAIMT         RAA decrement per RFM (count)
30  RAAMMT         largest RAA an ACT may reach (count)
31  RAA_REF_DEC    RAA decrement per refresh of the bank (count)
32  tMRD           MRW to any command, same rank
33  tMRR           MRR to any command, same rank
34  tXP            PDX to any command, same rank
35  tPD            PDE to PDX, same rank
36  tXS            SRX to any command, same rank
37  tCSL           SRE to SRX, same rank
=== ============== =============================================================

Rules
^^^^^

A command is checked against each rule that constrains it. For each rule the
reference is the single most recent earlier command that the rule constrains it
against, within the rule's scope. The spacing is the later command's internal
time minus the reference's, and a timing rule is broken when the spacing is
below the register. A count rule is broken when the measured count exceeds the
register. A legality rule is broken whenever its condition holds, and reports
the spacing to its reference with a programmed value of zero.

"Same rank" means the same subchannel and rank. A bank is covered by a
precharge, refresh or RFM command when the command acts on it (PREpb its own
bank, PREsb, REFsb and RFMsb bank ``bank`` of every group, the ``ab`` forms
every bank). For a command that covers several banks, the reference is the most
recent qualifying command over all the covered banks, so each rule yields at
most one pair.

When one pair of commands breaks several rules, or one command breaks rules
against different references, the command yields one violation record for the
rule with the lowest number, and its ``others`` field holds every other rule the
command breaks. Every broken rule is counted in its ``VIOL_COUNT``. A rule that
is disabled in ``RULE_ENABLE`` is not checked, counted or reported.

Lanes of one clock are checked in time order, as if each command arrived alone.

==== ================ ========================= ================================================ ==========
No   Rule             Later command             Reference, and condition                         Register
==== ================ ========================= ================================================ ==========
0    ILL_SR           any but SRX               SRE of a rank in self-refresh                    legality
1    ILL_PD           any but PDX               PDE of a rank in power-down                      legality
2    ILL_EXIT         SRX, PDX                  last SRX or PDX of the rank, when the rank is     legality
                                                not in self-refresh (SRX) or power-down (PDX)
3    ILL_ACT_OPEN     ACT                       ACT that opened the bank, when it is open        legality
4    ILL_CAS_CLOSED   RD, WR                    command that closed the bank, when it is closed  legality
5    ILL_REF_OPEN     REFab, RFMab, SRE;        ACT of the covered open bank opened last, when   legality
                      REFsb, RFMsb              any covered bank is open
6    ILL_REFSB_SET    REFsb                     earlier REFsb of the same bank index in the      legality
                                                current refresh set
7    REF_POSTPONE     (time-driven)             last REFab or completed REFsb set of the rank;   REF_POSTPONE
                                                the debt exceeds the limit
8    REF_PULLIN       REFab, last REFsb of a    previous refresh of the rank; the refreshes      REF_PULLIN
                      set                       ahead exceed the limit
9    RAA_MMT          ACT                       previous ACT of the bank; RAA after this ACT     RAAMMT
                                                exceeds the register
10   RFC              any                       REFab, same rank                                 tRFC
11   RFCSB            ACT                       REFsb that covered the bank                      tRFCSB
12   REFSBRD          REFsb, ACT of a bank the  REFsb, same rank                                 tREFSBRD
                      REFsb did not cover
13   RFM              any                       RFMab, same rank                                 tRFM
14   RFMSB            ACT                       RFMsb that covered the bank                      tRFMSB
15   RC               ACT                       ACT, same bank                                   tRC
16   RAS              PREab, PREsb, PREpb       ACT of a covered open bank                       tRAS
17   RP               ACT                       explicit precharge that closed the bank          tRP
18   RP_AP            ACT                       RDA or WRA that closed the bank                  tRTP + tRP,
                                                                                                 tWRPRE + tRP
19   RCD              RD, WR                    ACT, same bank                                   tRCD
20   RTP              PREab, PREsb, PREpb       RD to a covered open bank                        tRTP
21   WRPRE            PREab, PREsb, PREpb       WR to a covered open bank                        tWRPRE
22   CCD_L            RD                        RD, same bank group                              tCCD_L
23   CCD_L_WR         WR                        WR, same bank group                              tCCD_L_WR
24   RRD_L            ACT                       ACT, same bank group                             tRRD_L
25   WTR_L            RD                        WR, same bank group                              tWTR_L
26   CCD_S            RD                        RD, same rank, other bank group                  tCCD_S
27   CCD_S_WR         WR                        WR, same rank, other bank group                  tCCD_S_WR
28   RRD_S            ACT                       ACT, same rank, other bank group                 tRRD_S
29   WTR_S            RD                        WR, same rank, other bank group                  tWTR_S
30   RTW              WR                        RD, same rank                                    tRTW
31   FAW              ACT                       fourth most recent ACT, same rank                tFAW
32   PPD              PREab, PREsb, PREpb       explicit precharge, same rank                    tPPD
33   RR_RANK          RD                        RD, other rank of the subchannel                 tRR_RANK
34   WW_RANK          WR                        WR, other rank                                   tWW_RANK
35   RW_RANK          WR                        RD, other rank                                   tRW_RANK
36   WR_RANK          RD                        WR, other rank                                   tWR_RANK
37   MRD              any                       MRW, same rank                                   tMRD
38   MRR              any                       MRR, same rank                                   tMRR
39   XP               any                       PDX, same rank                                   tXP
40   PD               PDX                       PDE, same rank                                   tPD
41   XS               any                       SRX, same rank                                   tXS
42   CSL              SRX                       SRE, same rank                                   tCSL
==== ================ ========================= ================================================ ==========

"Any" means any command to the rank, including another of the reference's
kind. RD and WR include their auto-precharge forms. RDA closes its bank at its
own time for the purposes of ILL_CAS_CLOSED and ILL_ACT_OPEN, and RP_AP checks
the next ACT against the sum of registers in the table. A precharge of a bank
that is already closed is legal, changes nothing and is checked only by PPD.

Bank state
^^^^^^^^^^

Per bank the tracker keeps whether it is open and its open row, the last ACT,
RD and WR, the command that closed it and the RAA counter. Per rank it keeps
the power state (active, power-down, self-refresh), refresh debt and the
refresh set.

Every field is unknown after reset, after the checker is enabled
(``CTRL.checker`` from 0 to 1) and, for the rank of a command dropped at the
skid buffer, after the drop. A check whose reference or state is unknown is
skipped and counted in ``SKIPPED_CHECKS`` (one count per skipped rule check).
A field becomes known as follows.

* Open state and row: PREpb, PREsb and PREab close the covered banks, ACT opens
  its bank with its row, RDA and WRA close their bank.
* Reference times: the next command of the kind that the field records.
* Power state: SRE, PDE, SRX, PDX, and any other command (which means active).
* Refresh debt: the first REFab, or the first completed REFsb set, starts the
  debt at zero with the refresh interval counted from that command.
* Refresh set: REFab empties it.
* RAA: starts at zero, so it can only underestimate.

Refresh debt
^^^^^^^^^^^^

A rank's debt rises by one every ``tREFI`` CK counted from the refresh that
made it known, and falls by one at each REFab and at each completed REFsb set
(every bank index refreshed once). Refreshes with a time up to and including a
CK are applied before the debt rises at that CK, so a refresh issued exactly at
the deadline is legal. REF_POSTPONE is reported once when the debt rises past
``REF_POSTPONE``, at that CK, paired with the rank's last refresh, with the debt
as measured value and the register as programmed value. It is reported again
only after the debt has come back to the limit and risen past it once more. The
time that drives the debt is the time up to which the subchannel's skid buffer
has released every command, not the running clock, so a refresh that waits in
the skid buffer is applied before its deadline is judged. REF_PULLIN is
reported at the refresh that leaves more than ``REF_PULLIN`` refreshes ahead
(debt below minus the register), with that number as measured value.

RAA counts ACTs per bank. A REFab or a REFsb covering the bank lowers it by
``RAA_REF_DEC``, an RFMab or RFMsb covering it by ``RAAIMT``, never below zero.

Violation records and margins
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each violating command yields one violation record (above). Its location is the
later command's rank, bank group and bank (the covered bank that gave the
reference, for a command covering several banks). The straddle flag is set when
a time load took effect after the reference and at or before the later command.
Timestamps and spacings use the full internal time of both commands, and
spacings saturate at 2^24 - 1. A reference time is kept only that far back.
When the reference lies 2^24 - 1 CK or more before the later command, the time
exactly 2^24 - 1 CK before the later command is used in its place. The spacing
then reads 2^24 - 1, ``first_ts`` reads ``second_ts`` minus 2^24 - 1, and the
straddle flag is judged against that time. The rule, the reference's command
code and its location stay those of the true reference. The references of
REF_POSTPONE and REF_PULLIN (earlier refreshes of the rank) are kept at full
width and never replaced.

Each checked pair of a timing or count rule also gives a margin: programmed
minus measured for a count rule, measured minus programmed for a timing rule,
as a signed value saturated to 25 bits. ``MIN_MARGIN`` keeps the smallest
margin per rule with its location and timestamp (the later command's; the
first pair to reach a new minimum is kept). Once per clock the checker also
offers the margin top-k the smallest (margin, tag) pair of the clock over all
subchannels and lanes whose rule is set in ``MARGIN_MASK``, where tag is
{rule, subchannel, rank, bank group, bank} read as an unsigned number.

Latency
^^^^^^^

With the skid buffer empty, a violation event leaves the checker five clocks
after the edge that sampled the later command, and the violation record is in
the trace buffer within 16 clocks.
