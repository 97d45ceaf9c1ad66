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
``axi_rsp_t``). Their defaults are the ``pd_pkg`` types named below. The
default AXI structs carry 256 data bits. ``pd_axi_req128_t`` and
``pd_axi_rsp128_t``, and ``pd_axi_req512_t`` and ``pd_axi_rsp512_t``, are the
same structs at 128 and 512 bits, which the minimum and maximum builds use. The
W data of ``axi_req_t`` must be ``AxiDataWidth`` bits wide.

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
addr      18     row for ACT, column in bits 10:0 and bits 17:11 zero for RD and WR,
                 MR address in bits 7:0 and operand in bits 15:8 for MRW, MR address
                 for MRR, bank index in ``bank`` for the same-bank commands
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
One that finds the time-load queue full is lost, counted in ``SIDE_DROPS`` and
reported by a gap record of source 3.

A software trigger written in the APB access phase of clock ``c`` has the
internal time ``8c`` (section Order) and the trace timestamp ``8c`` plus the
offset that stamps clock ``c``. A trigger written in the load clock or any later clock is therefore in the new base,
and one written in the clock before the load clock in the old base.

Ingress
-------

``pd_ingress`` registers the eight slots of each subchannel, stamps each
occupied slot and writes the occupied slots of a clock, in phase order, into a
skid buffer of 32 entries. The skid buffer releases up to five records per
clock into five record lanes, oldest first. The records that arrive in a
clock can leave in that clock, after the older ones. Legal DDR5 traffic with
two ranks can hold five commands in eight CK for as long as the scheduler
likes (ACT and PREpb to each rank and one column command), so four lanes would
lose legal traffic and the design uses five.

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

Store-qualify filters
---------------------

Each subchannel has four filters that decide which commands are written to
the trace. A filter compares the 96-bit raw record that the command would
have (section Trace format, with the timestamp field) with its ``MATCH``
value in the bits set in its ``MASK`` value, and matches when
``((raw ^ MATCH) & MASK) == 0``. The record it compares is never escaped, so
a code outside the command table stands in ``cmd`` as it is, with ``col``
zero. A filter that is not enabled takes no part.
An include filter passes the commands it matches and an exclude filter removes
them.

A command is written when it matches no enabled exclude filter and, if the
subchannel has any enabled include filter, matches at least one of them. With
no filter enabled every command is written. A command that is not written is
filtered: it takes no room in the trace FIFO, is never part of a gap and is
counted in the subchannel's ``FILTERED`` counter while capture is on. The
timing checker, the tracker and every other unit of the event pipeline see
every command, filtered or not.

A filter write that completes in clock ``w`` acts on the commands that leave
the skid buffer at the edge that ends clock ``w - 3`` and later (clock ``w``
with HasChecker = 0). Filters may be changed at any time, during capture too.
A filtered command never enters the codec's state, so the trace decodes
correctly whatever the filters are.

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
0x1F       raw command      12      as above, for a command code outside the table
0x20-0xFF  coded command    1-13    every subchannel with the codec on
0x11       sync             24 + C  packer, first record of every block (C is
                                    16 times NumSubch with the codec on, else 0)
0x12       gap              16      trace FIFO, violation and side queues
0x13       time-load        24      time base
0x14       violation        32      timing checker
0x15       trigger          16      software trigger, sequencer
0x16       hot-row          16      statistics, one per dumped hot-row entry
0x17       top-k            24      statistics, one per top-k report entry
========== ================ ======= ==============================================

A raw command record is 96 bits. Its first five bits are the command code if
the code is in the command table. A code outside the table (0 and 17 to 31) is
written as the escape value 31 in ``cmd``, and the code itself is placed in
``col`` bits 4:0, which such a command does not otherwise use. A raw record's
first byte therefore has its low five bits in 1 to 16 or equal to 31.

========== ======== ==================================================================
Bits       Field    Meaning
========== ======== ==================================================================
4:0        cmd      command code, or 31 for a code outside the command table
5          ap       auto-precharge
8:6        subch    subchannel
12:9       rank     rank
15:13      bg       bank group
17:16      bank     bank
35:18      row      ACT: the row. RD and WR: the open row if ``rowvalid``, else zero.
                    MRW and MRR: ``addr`` bits 17:0. Other commands: ``addr`` bits 17:0
46:36      col      RD and WR: ``addr`` bits 10:0. A code outside the command table:
                    the code in bits 4:0, the rest zero. Other commands: zero
94:47      ts       trace timestamp, low 48 bits
95         rowvalid RD and WR: the tracker knew the open row
========== ======== ==================================================================

The tracker runs whatever ``CTRL.checker`` is. With HasChecker = 0 there is
none and ``rowvalid`` is 0.

The tap's ``addr`` of a RD or WR is its column. A decoder recovers every tap
field of an ACT, MRW, MRR, PRE, REF, RFM and power command from ``row``, and
of a RD or WR from ``col``. A command of a code outside the table has its
``addr`` in ``row`` as well.

A sync record starts every block.

====== ====== =====================================================================
Bytes  Field  Meaning
====== ====== =====================================================================
0      kind   0x11
1      flags  bit 0 codec on, bits 3:1 NumSubch minus 1, bit 4 TsWidth is above 48
3:2    ctxlen bytes of codec context that follow byte 23, zero with the codec off
7:4    seq    block sequence number since capture was enabled, the first block is 0
15:8   ts     full trace timestamp of the last timestamped record packed before
              this block (of the last member for a RUN, a violation's
              ``second_ts``, a gap's ``first``, a time load's ``new``), zero if
              none
23:16  count  records packed before this block since capture was enabled (sync and
              padding not counted)
====== ====== =====================================================================

With the codec on, bytes 24 onwards hold the codec context of every
subchannel, 16 bytes each in subchannel order (subchannel ``s`` at byte 24 +
16s). It is the state that a decoder holds after the last coded record of that
subchannel packed before the block (section Codec state), so a decoder can
start at any block. A subchannel with no coded record since capture was
enabled has a context of zeros.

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
same ``first`` field, the last one carrying the remainder. Each piece's
``last`` field is the latest loss of the run when the piece is written.
Pending losses are discarded when capture ends.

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
first_ts`` equals the measured spacing of a timing rule. A time-driven report
has no later command, and both its timestamps are in the time base that stamps
the clock of its rise. A rise at CK ``t`` reads the timestamp that a command
sampled at phase ``t mod 8`` of clock ``floor(t / 8)`` would carry, so a load
in that clock or an earlier one applies to it and a later load does not.

A trigger record marks a trigger.

====== ====== =====================================================================
Bytes  Field  Meaning
====== ====== =====================================================================
0      kind   0x15
1      source 0 software, 1 sequencer trigger, 2 sequencer record only (the
              branch wrote a record and did not fire)
2      state  sequencer state the branch was taken from, zero for software
3      branch 0 or 1 for a branch, 2 for a timeout, zero for software
9:4    ts     trace timestamp, low 48 bits
10     target state the branch entered, zero for software
11     where  bits 2:0 subchannel of the record at which the branch was taken,
              bit 7 taken at the clock slot (no record), zero for software
15:12  zero
====== ====== =====================================================================

Coded command records
^^^^^^^^^^^^^^^^^^^^^

With the codec on (``CTRL.codec`` set when capture started), every command is
written as a coded command record instead of a raw one. The codec of each
subchannel keeps a state that a decoder rebuilds from the records of that
subchannel, and each record is coded against it. A decoder that reads the
records of a subchannel in trace order recovers every field of the raw record
that the command would have had with the codec off. ``CTRL.codec`` can be
changed only while capture is off (a write while capturing leaves it as it
was), and in a build without the codec it reads zero.

The first byte of a coded record is its prefix.

====== ====== ==================================================================
Bits   Field  Meaning
====== ====== ==================================================================
2:0    subch  subchannel
4:3    time   time form (table below)
7:5    kind   1 NEXT, 2 COL, 3 ACTN, 4 ACTF, 5 CMDS, 6 CMDF, 7 RUN
====== ====== ==================================================================

A first byte with ``kind`` zero is padding or one of the records 0x11 to
0x17, so the two sets never meet. A record is the prefix, then the body of
its kind, then, for a COL record with row form 1, a 3-byte row (bits 17:0, the
rest zero), and last the time field.

==== ====================== ====== ===============================================
time Form                   Bytes  Timestamp ``t`` of the (first) command
==== ====================== ====== ===============================================
0    repeat                 0      ``T + D``
1    short delta            1      ``T + d``, d in 0 to 255
2    long delta             2      ``T + d``, d in 0 to 65535
3    absolute               6      low 48 bits of ``t``, extended as in Full
                                   timestamps
==== ====================== ====== ===============================================

``T`` is the subchannel's last timestamp and ``D`` its delta register (Codec
state). Sums are modulo 2 to the power TsWidth.

==== ===== ========== =============================================================
Kind Name  Body bytes Command and body fields (bit 0 is bit 0 of byte 1)
==== ===== ========== =============================================================
1    NEXT  0          column command with the command, auto-precharge and bank of
                      ``P``, column ``P.column + S`` modulo 2048, row omitted
2    COL   3          RD or WR: 10:0 column, 19:11 location, 20 ap, 21 write (0 RD,
                      1 WR), 23:22 row form (0 omitted, 1 present, 2 not known)
3    ACTN  2          ACT: 8:0 location, 9 ap, 15:10 row delta, signed, -32 to 31
4    ACTF  4          ACT: 8:0 location, 9 ap, 27:10 row delta modulo 2^18, 31:28 zero
5    CMDS  2          any other command with ``addr`` zero: 4:0 command code, 5 ap,
                      9:6 rank, 12:10 bank group, 14:13 bank, 15 zero
6    CMDF  5          any other command: 14:0 as CMDS, 32:15 ``addr``, 39:33 zero
7    RUN   5          refresh run: 1:0 command (0 REFab, 1 REFsb, 2 RFMab, 3 RFMsb),
                      3:2 step (0 rank, 1 bank, 2 none), 4 ap, 8:5 rank, 11:9 bank
                      group, 13:12 bank, 17:14 members minus 2, 33:18 spacing,
                      39:34 zero
==== ===== ========== =============================================================

A location is 3:0 rank, 6:4 bank group, 8:7 bank. An ACT's row is the
subchannel's previous ACT row ``R`` plus the row delta, modulo 2^18. Any
other command code, including a code outside the command table, is a CMDS or
CMDF record. The raw fields that a coded record does not carry are zero, as
in the raw record (``col`` of every command but RD, WR and a code outside the
command table, ``rowvalid`` of every command but RD and WR).

A RUN record stands for ``n`` commands (``n`` is members plus two, 2 to 17) of
one command code, all with the record's ap and bank group and ``addr`` zero.
Member ``k`` (0 to ``n`` - 1) has timestamp ``t + k * spacing``, where
``t`` is the record's timestamp, and its location follows the step: rank
``rank + k`` and the record's bank (step 0), bank ``bank + k`` and the
record's rank (step 1), or the record's rank and bank (step 2). Step 3 is
invalid, as are a spacing of zero and a rank or bank that steps past 15 or 3.

Refresh runs
^^^^^^^^^^^^

A run is a sequence of refreshes (REFab, REFsb, RFMab or RFMsb with ``addr``
zero) of one subchannel with no other command of that subchannel between
them. Its members share the command code, ap and bank group, lie at a
constant spacing of 1 to 65,535 CK and step their location as a RUN record
describes. No time load lies between two members, and no member but the
first needs an absolute time (section Choice of forms). The spacing and the
step are set by the second member.

The codec keeps at most one open run per subchannel. A refresh joins the
open run when the rules above allow it; otherwise the open run is closed and
the refresh opens a new one. A run is closed by the first of these events:

* a command of its subchannel that does not join it, or a trace FIFO gap
  record of its subchannel (a skid-buffer gap closes no run by itself, but the
  first command after its first lost command has an absolute time and never
  joins)
* its seventeenth member
* its due time, which is the internal time of its last member plus its
  spacing (plus 65,535 CK while it has one member), once no record of the
  subchannel can arrive by then
* a time load, for which the run is due one CK before the load's internal
  time, so that it is written ahead of the time-load record
* an idle timeout of the AXI drain
* the approaching end of capture (below)

A closed run of two or more members is written as one RUN record, and a run
of one member as a CMDS record. The record is written when the run closes,
after its last member and before the next record of its subchannel, and it
is coded against the codec state at that point, which its members have not
changed. In the order of records (section Order) it takes an internal time
between its last member's and the earlier of its due time and the internal
time of the next coded record or trace FIFO gap record of its subchannel. An
open run therefore holds back no record of another source, and its record can
follow a skid-buffer gap record of its subchannel whose lost commands come
after its members. A run can span
any number of clocks and a block boundary. No run is closed at a block start,
because the RUN record is coded against the state that the sync record's
context gives, so a decoder that starts at the block decodes every member.

Every run is closed before capture ends. The end of capture approaches from
the moment it can be foreseen, with a reserve of ``E`` blocks, ``E =
ceil((NumSubch * 2,072 + 4,992) / 4,096)``, which is 3 in the default build, 2
in the minimum and 6 in the maximum:

* in the stop mode, from the start of the ``E``-th last block that the ring
  fills
* in the trigger mode, from the start of a block when the freeze can come at
  the end of that block or of one of the ``E - 1`` blocks after it. After the
  trigger these are the last ``E`` blocks before the kept block. Before the
  trigger the kept block is taken as the one that a trigger in that clock
  would give, so with a ``PRETRIG_DEPTH`` that reaches past the oldest block,
  runs stop spanning clocks ``E`` blocks before the ring first wraps.
* from the software stop until capture ends (section Trace buffer)

The blocks are those of the memory ring in the AXI drain's stop and trigger
modes. While the end approaches, the codec closes its open run and keeps no
run open past the bundle of commands it is coding, so a run then only forms
among the refreshes of one clock. A decoder that reads the trace to its end
therefore finds exactly once every command stamped before the trace's last
record, unless a gap record reports it lost. This holds in AXI mode too,
because the drain after a software stop outlasts every hold of the packer,
with the exception of a drain stopped by an error (section AXI drain,
Flushing and the end of capture).

Row of a column command
^^^^^^^^^^^^^^^^^^^^^^^

Per bank, a decoder holds a row ``H`` or nothing. It holds nothing for every
bank when it starts, at the first block of a capture or at any later block. A
record sets ``H`` of its bank to the row it carries: the row of an ACT, and the
row of a COL record with row form 1. Nothing else changes ``H``. A filtered
or lost ACT is not in the trace and leaves ``H`` as it was, and a sync record,
a gap or a precharge clears nothing.

The row of a column command decodes as follows.

============================ ======================================================
Row form                     Raw ``row`` and ``rowvalid``
============================ ======================================================
0 omitted (COL, every NEXT)  ``H`` of the bank and 1. If the decoder holds
                             nothing for the bank, the row is not available.
1 present                    the row carried and 1
2 not known                  0 and 0
============================ ======================================================

The codec omits a row only when the tracker knows the command's open row and
a decoder that has read every record of the capture holds exactly that row
for the bank. Because the codec judges this only from records it has written,
a filtered or lost ACT, whose new row the decoder never saw, makes the next
column command to that bank carry its row. A decoder that started at a later
block can meet an omitted row for a bank it holds nothing for. Then the row
is not available until the bank's next ACT or COL record with a row, and no
tap field is lost, because the tap carries only the column of a RD or WR. To
keep that window short the codec forgets what it has sent once it learns of a
block start, and then sends each bank's row again with its next column
command. It learns of the start a few clocks late, so a column record among
the subchannel's first 175 records in a block can still omit a row that a
decoder starting at the block does not hold.

Codec state
^^^^^^^^^^^

Each subchannel's state is the following. At capture start every field is
zero, and a decoder that starts at a block takes them from the block's sync
record. Only coded command records of the subchannel change them.

====== ========= ====== ===========================================================
Field  Name      Bits   After a coded record
====== ========= ====== ===========================================================
T      last ts   64     timestamp of its (last) command
D      delta     8      set to ``d`` by a record with time form 1, else unchanged
R      ACT row   18     the row of an ACT
P      column    22     column, location, write and ap of a RD or WR
S      spacing   11     its column minus ``P.column`` before it, modulo 2048,
                        written by a RD or WR together with ``P``
====== ========= ====== ===========================================================

The 16-byte context in the sync record holds the state in this layout.

====== =================================================================
Bytes  Field
====== =================================================================
7:0    T, zero above TsWidth
8      D
15:9   bits 17:0 R, 28:18 P.column, 37:29 P.location, 38 P.write,
       39 P.ap, 50:40 S, 55:51 zero
====== =================================================================

Choice of forms
^^^^^^^^^^^^^^^

A decoder accepts every form wherever it is valid. The codec writes the
shortest valid form, with these rules.

* The first command of a subchannel after capture starts and the first after
  a time load have an absolute time. So has the first command of a subchannel
  written after the first lost command of a gap record of the subchannel from
  the skid buffer or the trace FIFO (source 0 or 1), that is the first one
  stamped after the gap's ``first`` field that is not filtered or lost. The
  deltas are between the records of the trace, so filtered and lost commands
  never enter them.
* A delta form is used only for a delta below 65,536 that no time load lies
  inside. Repeat is used when the delta equals ``D``.
* NEXT is used for a RD or WR with the command, ap and bank of ``P``, the
  column ``P.column + S`` and an omitted row. Any other RD or WR is a COL.
* ACTN is used when the row delta lies in -32 to 31.
* Refreshes are written as runs as section Refresh runs describes. A RUN
  record, or the CMDS record of a run of one member, takes its time form
  from its first member, wherever the record is placed: the absolute form if
  the first member is one of the commands of the first rule or its delta is
  65,536 or more, and otherwise the delta form that the first member's
  timestamp takes against the subchannel's state when the record is written.

A run whose members all precede a skid-buffer gap's first lost command keeps
the time form of its first member also when its record follows that gap
record in the trace, and the absolute time goes to the first command after
the lost one. For example, if REFab commands at 1,000, 1,064 and 1,128 CK
form a run after a RD at 990 CK, and the skid buffer then drops the command
at 1,130 CK and takes the one at 1,136 CK, the RUN record carries its first
member's delta of 10 CK (short, or repeat if ``D`` is 10) whether it is
written before or after the gap record, and the record of the command at
1,136 CK carries an absolute time. If that command is a refresh, it opens a
run whose record carries the absolute time.

Full timestamps
^^^^^^^^^^^^^^^

Records carry the low 48 bits of their timestamps. With TsWidth = 48 that is
the whole timestamp. With a wider timestamp a decoder extends each one to the
value nearest the reference that has the same low 48 bits, where the reference
is the full timestamp of the previous timestamped record (the last member
of a RUN), the ``new`` field of a time-load record, or the ``ts`` field of a
sync record, whichever came last.
The extension is exact while consecutive records are less than 2^47 CK apart.

Order
^^^^^

Every record has an internal time: a command's own, the later command's for a
violation, the first lost record's for a gap, the load clock's phase 0 for a
time-load, the moment of a software trigger, and for a sequencer trigger
record the time given in section Trigger sequencer, Actions. Records are
written in order of internal time, then class (time-load, command, violation,
trigger, gap, statistics), then subchannel. Two subchannels issuing in the
same phase are therefore written in subchannel order. The order of two records
that agree in all three (for example gaps of the trace FIFO and of the
violation queue for the same lost command) is free. Sync and padding records
are placed by the packer and carry no internal time. A coded refresh run has
the internal time of its close (section Refresh runs), so its members can
follow records of other sources whose internal time is later than theirs,
skid-buffer gap records of their own subchannel included.

A software trigger written in the APB access phase of clock ``c`` has internal
time ``8c``, so it follows every command of clock ``c`` phase 0 and precedes
those of phases 1 to 7.

The trigger sequencer and the statistics units hand their records to the
trace path ready-made, and both sort as subchannel 0.

* A sequencer trigger record has class trigger. It reaches the trace path
  later than a software trigger of the same moment would, by the sequencer's
  latency, and is still written in order. A sequencer trigger record that
  finds its queue full is lost, counted in ``SIDE_DROPS`` and reported by a
  gap record of source 3, which takes the lost record's internal time and
  timestamp.
* A statistics record has class statistics and the internal time that its
  unit gives it. Statistics records are never lost, because their units wait
  until the trace path accepts them.

Trace buffer
------------

The buffer holds ``BufferKiB * 16`` lines in 16 banks of single-port SRAM
(line ``L`` in bank ``L mod 16``). Block ``b`` holds lines ``64b`` to ``64b +
63``. The line being filled is written through on every change, so a record
can be read over APB as soon as it is packed. This section describes the
on-chip mode. With ``CTRL.axi_mode`` set the SRAM stages lines for the AXI
drain instead (section AXI drain).

The trace path passes up to twelve records per clock to the packer, which
closes up to three lines per clock. Five raw command records per clock on each
of two subchannels therefore fit with the sync record of a new block in the
same clock. A block end costs no clock of its own: the packer writes the
padding and the next block's sync record in the clock of the records around
them as far as its lines allow, and the two spare records per clock make up
their bytes. Only a block start that follows the capture's trigger can wait,
until the buffer has settled which block it keeps. A build with one subchannel
passes up to eight records and closes up to two lines per clock. Three or more subchannels at minimum spacing can
offer more records per clock than that, and the excess is lost at the trace
FIFOs and reported by gap records, as under AXI backpressure.

Capture starts when ``CTRL.capture`` goes from 0 to 1. The write pointer, the
block sequence number and the record count restart at zero and the first block
is written at line 0. The start is defined by stamp: the trace of a capture
holds the commands stamped from the access clock of the write that sets
``CTRL.capture`` (internal time ``8c`` for access clock ``c``), and every
record with an earlier internal time is kept out of it. Records of an earlier
capture that are still in the trace path when a new one starts (commands,
their violation records, gap records, time loads, trigger and statistics
records) are therefore dropped without a gap and are not counted. They never
change the codec context of the new capture, whose first sync record starts
from an empty context, and an earlier trigger record does not count as the
new capture's trigger. Capture can thus be started again at once after a
freeze, with the trace path still backed up.

Capture ends when the buffer stops or freezes, or after software clears
``CTRL.capture``. After the clear the trace path takes the commands and skid
losses stamped up to the access clock of the clearing write, including those
still in a skid buffer, and none stamped later. Capture then ends once every
record with an internal time before the end of that clock has been packed, and
no earlier than 64 clocks after the clear. In AXI mode these 64 clocks start
again after every clock in which the AXI drain holds the packer (section AXI
drain, Flushing and the end of capture). The drain after a clear has no upper
limit, so a backlog of any size reaches the buffer, and a trace path that
cannot move keeps capture on. Violation, trigger, time-load and statistics
records stamped after the clear that reach the buffer before capture ends
are written too. ``STATUS.capturing`` stays set until capture ends. At the
end of capture the partly filled line is padded and written. Records that
reach the buffer after the end of capture are discarded without a gap, and
``STATUS.done`` is set.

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

A trigger is the packing of a trigger record of source 0 or 1. Only the first trigger of a
capture counts. ``TRIG_COUNT`` gives the number of records packed before the
trigger record and ``TRIG_LINE`` its line. ``CTRL.mode`` and ``PRETRIG_DEPTH``
are sampled when capture starts. In trigger mode the last block before the
kept one is filled until the next record would start a new block, and then
capture ends. Records still inside the trace path when capture ends are
dropped and not counted. ``OLDEST_LINE`` gives the first line of the oldest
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
``irq_o``, ``apb_rsp_o.pready`` and BREADY are low, no AXI valid is asserted
and tap slots and loads are ignored. In the first clock after ``rst_ni`` rises,
tap slots are sampled and an APB access is accepted. BREADY rises at the end
of that clock and stays high. No burst can be outstanding before then, so no
response is refused. The configuration resets to
capture disabled and every timing register to zero, and every tracker field to
unknown. The block has one reset domain, so a reset with AXI bursts
outstanding must be applied together with the interconnect (section AXI
drain).

Registers
---------

APB addresses are byte addresses of 32-bit registers. An access to an address
that holds no register completes with PSLVERR high, returns zero and writes
nothing. Reserved bits read as zero. PSTRB and PPROT are ignored, every write
is a whole word, and an address that is not a multiple of four holds no
register. A write completes in its first access clock and takes effect at the
end of it. A read holds PREADY low for one clock and returns the value the
register held in its first access clock. A read of ``LINE_DATA0`` waits further
until the line has been copied, at least two clocks in all.
``TIME_OFFSET_LO`` and ``TIME_OFFSET_HI`` take a loaded offset at the end of
the load clock. A read whose first access clock is the load clock or earlier
therefore returns the old offset, and a read whose first access clock is the
clock after the load clock or later returns the new one. A setup phase
driven while ``rst_ni`` is low is taken in the first clock after reset, with
one more wait state. Registers of subchannels above NumSubch read zero without
an error.

Register map
^^^^^^^^^^^^

The counters are 32 bits, saturate at their maximum and are cleared by writing
any value to them, except where noted. A counter adds an event one clock after
the event, except ``TRACE_DROPS`` and ``SIDE_DROPS``, which add a lost record
two clocks after the clock in which it is lost. A clearing write in the clock
an increment is added leaves the counter at that increment.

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
                                (0 stop, 1 trigger), 5 AXI mode (0 on-chip, 1 system memory),
                                bits of a unit that is left out read zero
0x0014   STATUS           RO   0 capturing, 1 triggered, 2 done, 3 wrapped, 4 frozen by
                                trigger
0x0018   IRQ_STATUS       W1C  0 trigger, 1 capture done, 2 gap, 3 violation, 4 window
                                closed, 5 drain error, 6 ring threshold
0x001C   IRQ_ENABLE       RW   same bits as IRQ_STATUS
0x0020   SW_TRIGGER       WO   writing 1 to bit 0 triggers if the write's access clock follows
                                that of the write that sets CTRL.capture and precedes both the
                                clearing write's and the end of capture, reads zero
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
0x0050   TIME_OFFSET_LO   RO   time offset modulo 2^TsWidth, bits 31:0
0x0054   TIME_OFFSET_HI   RO   time offset modulo 2^TsWidth, bits 63:32, higher bits zero
0x0080   LINE_DATA0..15   RO   holding register words 0 to 15 (0x0080 to 0x00BC)
0x0100   SKID_DROPS0..7   RC   commands dropped at the skid buffer, per subchannel
0x0120   TRACE_DROPS0..7  RC   records dropped at the trace FIFO, per subchannel
0x0140   SIDE_DROPS       RC   records dropped at the violation, trigger and time-load queues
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

The trigger sequencer, the trace path's qualifier and codec, the statistics
and the AXI drain each decode a 4 KiB window of their own, given below with
their units. An access to an aligned address in a window holds PREADY low for
one clock, a write as well as a read, and a write takes effect at the end of
the completing clock and a read returns the value held in its first access
clock. The window of a unit that is left out of the build reads zero without
an error.

======== ================ =====================================================
Window   Unit             Contents
======== ================ =====================================================
0x1000   trigger          comparators, sequencer states, counters
0x2000   trace path       store-qualify filters and codec settings
0x3000   statistics       hot-row tables and top-k readout
0x4000   AXI drain        ring in system memory and drain status
======== ================ =====================================================

Trace path registers
^^^^^^^^^^^^^^^^^^^^

The trace path window holds the filters of every subchannel and the
qualifier's and codec's counters. Filter ``f`` (0 to 3) of subchannel ``s``
starts at ``0x2000 + 0x80s + 0x20f``. The counters follow the rules of the
register map above. The codec's counters read zero in a build without the
codec, and every register of a subchannel above NumSubch reads zero.

============== ================ ==== =============================================================
Address        Name             Acc  Fields
============== ================ ==== =============================================================
+0x00          FILTER_CTRL      RW   0 enable, 1 exclude (0 include, 1 exclude)
+0x04          FILTER_MASK0..2  RW   mask bits 31:0, 63:32, 95:64 of the raw record
+0x10          FILTER_MATCH0..2 RW   match bits 31:0, 63:32, 95:64 of the raw record
0x2400         FILTERED0..7     RC   commands filtered, per subchannel
0x2420         CODEC_CMDS0..7   RC   commands coded, per subchannel (a RUN counts its members)
0x2440         CODEC_BYTES0..7  RC   bytes of coded command records, per subchannel
============== ================ ==== =============================================================

Every filter register resets to zero, which leaves the filter disabled. Word
``0x2000 + 0x80s + 0x20f + 0x1C`` holds no register.

Interrupts
^^^^^^^^^^

``irq_o`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A status
bit is set by its event and cleared by writing one to it. When an event and a
clearing write meet in one clock, the event wins and the bit stays set. The
gap bit is set at the end of the clock after the one in which any gap record
is queued, the violation bit when any violation is counted, and the
capture-done bit when capture ends for any reason other than software clearing
``CTRL.capture``.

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
Software trigger in the load clock                   the trigger's timestamp is in the new base
Read of ``TIME_OFFSET_LO`` or ``TIME_OFFSET_HI``     the old offset, and the new one from a first
whose first access clock is the load clock           access clock one clock later
Two loads in consecutive clocks                      two time-load records, each in its own clock
Writing ``CTRL.capture`` 1 while capture is on       no effect
Writing ``CTRL.capture`` 1 after a clear, before     no effect, software writes 0 and then 1 once
``STATUS.done`` is set                               ``STATUS.done`` is set
Capture start with records of the last capture in    they are dropped without a gap and not counted,
the trace path                                       and a trigger record among them does not count
Clear of ``CTRL.capture`` with the trace FIFOs       capture ends once every record stamped up to
backed up                                            the clearing write's access clock is packed,
                                                     later than 64 clocks after the clear if needed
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

The timing registers may be written during capture. A write that completes in
clock ``w`` applies to the commands that leave the skid buffer at the edge that
ends clock ``w + 1`` and later.
Every rule of a command is judged against the registers of one clock, and its
violation record's programmed value and its margin are taken from the same
clock, so a write in the clocks around a command never splits its check from
its record.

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
                                                the debt's low bound exceeds the limit
8    REF_PULLIN       REFab, last REFsb of a    previous refresh of the rank; the refreshes      REF_PULLIN
                      set                       ahead of the high bound exceed the limit
9    RAA_MMT          ACT                       previous ACT of the bank; RAA after this ACT     RAAMMT
                                                exceeds the register
10   RFC              any                       REFab, same rank                                 tRFC
11   RFCSB            ACT                       REFsb that covered the bank                      tRFCSB
12   REFSBRD          REFsb, ACT of a bank the  REFsb, same rank. For an ACT the latest REFsb    tREFSBRD
                      REFsb did not cover       of the rank that did not cover the bank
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
the next ACT against the sum of registers in the table. The reference of RTP
(WRPRE) is the last RD (WR) to the bank since its ACT, and with none the rule
is not checked. A precharge of a bank that is already closed is legal, changes
nothing and is checked only by PPD.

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
A field becomes known, and an unknown one skips checks, as follows.

* Open state and row: PREpb, PREsb and PREab close the covered banks, ACT opens
  its bank with its row, RDA and WRA close their bank.
* Reference times: the next command of the kind that the field records.
* Power state: SRE, PDE, SRX, PDX, and any other command (which means active).
* Refresh debt: never unknown as a whole, but bounded loosely from the point
  on (see below). The first REFab or completed REFsb set starts the rise times.
* Refresh set: REFab empties it.
* RAA: starts at zero, so it can only underestimate.
* A precharge of a bank whose state is unknown closes it and leaves its closer
  unknown.
* An RDA or WRA to a bank known closed leaves its closer as it was.
* An ACT whose bank's closer is unknown skips one check, counted as RP's.
* A rule of a command that covers several banks is skipped when the state or
  reference of any covered bank is unknown.
* A REFsb while the refresh set is unknown skips REF_PULLIN.
* A bank-group or rank reference is the latest known command of its scope, and
  is unknown only while none is known.

The checker holds the drops of up to eight clocks of a subchannel that its
skid buffer has not yet released past. A drop that arrives while eight are
held is merged for each rank that it hits with the rank's earlier merged
drops since the skid buffer last released past them. The rank is then
unknown from the first merged drop through the last one, so a command of the
rank that leaves the skid buffer between them finds the rank's fields unknown
and leaves them unknown. When no command of the rank leaves between them, the
result is that of separate drops.

Refresh debt
^^^^^^^^^^^^

A rank's refresh debt counts the refreshes it owes. It rises by one every
``tREFI`` CK and falls by one at each REFab and at each completed REFsb set
(every bank index refreshed once). Legal traffic keeps the debt at most
``REF_POSTPONE`` after every rise and at least minus ``REF_PULLIN`` after every
refresh. Refreshes with a time up to and including a CK are applied before the
rise at that CK, so a refresh issued exactly at the deadline is legal. The time
that drives the rises is the time up to which the subchannel's skid buffer has
released every command, not the running clock, so a refresh that waits in the
skid buffer is applied before its deadline is judged. A ``tREFI`` from 1 to 127
is taken as 128.

The debt that traffic before a reset, an enable or a drop left behind is not
seen, so the checker keeps a low and a high bound on it and reports only what
breaks a limit for every debt and rise phase that legal earlier traffic could
have left. Per rank it holds:

============ ==================================================================
Field        Meaning
============ ==================================================================
started      a refresh was seen since the point, so rise times exist
rise time    the next rise, ``tREFI`` after the previous one
low          low bound, a signed count
skip         the low bound skips its next rise
high         high bound, a signed count
held         the high bound is held at ``REF_POSTPONE``
last         the rank's last refresh since the point, if any
============ ==================================================================

At the point (reset, enable, or a drop of one of the rank's commands) the rank
is not started, low is minus ``REF_PULLIN`` without skip, high is
``REF_POSTPONE`` and held, and there is no last refresh. A drop is placed at
the dropped command's CK, ahead of a rise at the same CK. Low and high are
counts of refreshes and keep their values when ``REF_POSTPONE`` or
``REF_PULLIN`` is written. Every step below reads the registers as they are at
the time of the step.

A refresh at CK ``t`` is applied in this order.

1. A rank that is not started starts: its next rise is ``t + tREFI``, low is
   minus ``REF_PULLIN`` without skip, and high is ``REF_POSTPONE`` and not held.
   Its REF_PULLIN check is skipped, because there is no previous refresh.
2. Otherwise a held high bound is released and keeps its value, and a high
   bound that is not held falls by one. The low bound falls by one, and if it
   is then below minus ``REF_PULLIN`` it is set to minus ``REF_PULLIN`` and
   skip is set. REF_PULLIN is then checked with ``-high`` as the measured value
   (refreshes ahead), paired with the last refresh, and is broken when
   ``-high`` exceeds ``REF_PULLIN``.
3. The refresh becomes the last refresh.

At each rise time of a started rank, after that CK's refreshes, the next rise
moves on by ``tREFI`` and both bounds rise.

* High: a high bound of ``REF_POSTPONE`` or more becomes held and keeps its
  value. A held high bound stays. Otherwise it rises by one.
* Low: with skip set, skip is cleared and the low bound keeps its value. This
  is not a rise of the debt. Otherwise the low bound rises by one, which is a
  rise of the debt and a checked REF_POSTPONE pair with ``REF_POSTPONE - low``
  as its margin. REF_POSTPONE is broken when the rise takes the low bound from
  ``REF_POSTPONE`` to ``REF_POSTPONE + 1``. It is reported at the rise time,
  paired with the last refresh, with the low bound as measured value and the
  register as programmed value. A low bound above ``REF_POSTPONE`` is
  therefore reported again only after it has come back to the limit and
  risen past it once more.

A rank's debt is known when both bounds are equal, the low bound has no skip
and the high bound is not held. While the traffic stays legal the bounds then
move together and the rules reduce to a single debt counted from the first
refresh after the point. A report does not join them: after a REF_POSTPONE
report the high bound stays held at ``REF_POSTPONE``, and after a REF_PULLIN
report the low bound stays at minus ``REF_PULLIN``.

Note that the bounds share the rise phase of the first refresh after the point.
A true phase that differs is covered by the skip and the held state, which only
ever widen the bounds, so legal traffic is never reported whatever preceded the
point. Legal traffic alone seldom makes the debt known again. It does so when a
run of refreshes brings the high bound down to the low one, or when refreshes
are withheld until the low bound reaches ``REF_POSTPONE``.

A ``tREFI`` of zero stops the rises. While it is zero no rise is taken, every
stored rise time is void, and a rank that starts gets none. The first command
of a subchannel that leaves the skid buffer and reads a nonzero ``tREFI`` again
sets the next rise of every started rank of the subchannel ``tREFI`` after that
command's CK. The bounds keep their values over the
pause, and refreshes in it are applied and checked as usual.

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

The violation events of one subchannel leave the checker in internal-time
order, a postponement report among the command events of its clock by its rise
time (after a command at the same CK). At most six events of a subchannel leave
in one clock. The rest leave in the following clocks, ahead of those clocks'
own events, so a clock with more than six events delays its latest ones.

Statistics
----------

With HasStats = 1 the block holds a pair of hot-row tables per subchannel and
two top-k units. The margin top-k ranks the checker's margin samples. The
hot-row top-k ranks the entries of each dumped hot-row window, hottest first.
Both top-k units keep the ``TopK`` smallest distinct pairs that they have
taken, with victim banks of ``VictimDepth`` entries. The design follows the
ordered buffer of "Acceleration of Computer Vision Algorithms Using Soft-Core
CPUs With Custom Hardware" (section 3.4.2), but never stalls its input.

``CTRL.stats`` enables the statistics. While it is 0 no window runs, the ACT
queues and counting tables are empty, and margin samples are ignored (they are
not counted as missed). The top-k units keep their contents and a dump in
progress completes.

Top-k units
^^^^^^^^^^^

A top-k unit takes at most one pair per clock. A pair is a value and a tag.
Pairs are ordered by value and then by tag, both compared as numbers, and two
pairs are equal when both fields are. The store holds ``fill`` entries (0 to
``TopK``) in ascending order, entry 0 the smallest. Two victim banks of
``VictimDepth`` entries take the pairs that the store's ends cannot place. At
any time one bank is filling and the other is draining. After a clear both are
empty.

A pair offered in a clock in which the unit is neither frozen nor cleared is
judged against the store as it stood at the start of the clock, with ``s`` the
smallest entry and ``l`` the largest. The first row that holds decides.

======================================= ============================================
Condition                               Outcome
======================================= ============================================
``fill`` is 0                           placed as entry 0
pair equals ``s`` or ``l``              dropped
``fill`` is ``TopK`` and pair > ``l``   discarded
pair < ``s``                            placed at the front
pair > ``l`` (``fill`` below ``TopK``)  placed at the back
otherwise                               victim, written to the filling bank
======================================= ============================================

A victim is written after the last entry of the filling bank. If the filling
bank already holds ``VictimDepth`` entries at the start of the clock, the pair
is busy. It is counted, dropped and sets the unit's inexact flag.

In every clock in which the draining bank holds entries, its oldest entry is
inserted into the store. At the end of the clock the store holds, in order,
the ``TopK`` smallest of its entries at the start of the clock, the inserted
entry unless it equals one of them, and the pair placed at the front or the
back in that clock. The insertion and the placement of one clock are therefore
both performed.

At the end of a clock the banks swap roles when the draining bank holds no
entry and the filling bank holds ``VictimDepth`` entries, or, while the unit is
frozen, any entry. The swap costs no clock. With one pair and one insertion per
clock a draining bank always empties by the clock in which its partner fills,
so a busy pair cannot occur at the unit's full input rate. The count and flag
guard the rule.

A freeze request in clock ``c`` leaves the pair of clock ``c`` to be judged
normally. From clock ``c + 1`` the unit is frozen. A pair offered while it is
frozen is missed, which counts it and sets the inexact flag. The banks go on
draining, the filling bank swapping in once the draining bank is empty, and the
report is ready from the clock after both banks are empty. The report is the
store's ``fill`` entries in order together with the inexact flag. It holds
until the unit is cleared.

A clear request in clock ``c`` empties the store and both banks at the end of
the clock, ends the frozen state and clears the inexact flag. The pair offered
in clock ``c`` is discarded without being counted. A clear in the clock of a
freeze request wins and the freeze is ignored. A freeze request while the unit
is frozen has no effect. The inexact flag is set only by busy and missed pairs,
so while it is clear the report is the exact ``fill`` smallest distinct pairs
taken before the freeze.

Margin top-k
^^^^^^^^^^^^

While ``CTRL.stats`` is 1 the margin top-k is offered the checker's margin
sample of every clock that has one (timing checker, violation records and
margins). Its value is the signed margin. Its tag is 18 bits: rule in bits
17:12, subchannel in bits 11:9, rank in bits 8:5, bank group in bits 4:2 and
bank in bits 1:0. With HasChecker = 0 no sample is offered.

Software freezes the unit by writing bit 0 of ``STATS_CMD`` and clears it by
writing bit 1. The request reaches the unit in the clock after the write
completes. When a frozen report becomes ready its records are written to the
trace, one top-k record per entry, entry 0 first, and no record for an empty
report. A clear while these records are being written ends the report after
the record that is being offered.

Hot-row tables
^^^^^^^^^^^^^^

Each table holds 64 entries of a key (rank, bank group, bank and row) and a
count of 24 bits, which cannot overflow within the longest window. An entry
with count 0 is free.
Every entry is free when a window starts.

Every ACT on a subchannel's record lanes (as they leave the skid buffer, before
the checker and any filter) enters that subchannel's ACT queue of eight
entries, in lane order, while ``CTRL.stats`` is 1. An ACT is refused when the
queue already holds eight entries, counting the ACTs taken into it earlier in
the same clock but not the entries leaving it in that clock. A refused ACT is
counted in ``ACT_DROPS`` of its subchannel and marks the subchannel's current
window inexact. In every clock the table takes the two oldest entries that the
queue held at the start of the clock, or fewer if it held fewer, and applies
them one after the other, the older first. The second sees the table as the
first left it.

An ACT with key ``x`` is applied as follows, with ``m`` the smallest count in
the table and ``M`` the entries whose count is ``m``.

* If an entry with a count above 0 has key ``x``, its count increases by one.
* Otherwise the entry of ``M`` with the lowest index takes key ``x`` and the
  count ``m + 1``.

While free entries remain, a new key therefore takes the lowest free entry
with count 1. The hardware finds ``M`` without a search, from a register of
``m`` and a mask of the entries that hold it.

Windows
^^^^^^^

A window is ``WINDOW`` DFI clocks long. The first starts in the first clock in
which ``CTRL.stats`` reads 1, and each following window starts in the clock
after the previous one closed. ``WINDOW`` is read at the start of each window.
An ACT counts in the window in which its table takes it. Each subchannel has
two tables, one counting the open window and one holding the closed window for
its dump.

A window closes at the end of its last clock if ``CTRL.stats`` is still 1.
Each close increments ``WINDOW_COUNT`` and sets ``IRQ_STATUS.window``. If no
dump is in progress the tables of every subchannel swap, the closed ones are
dumped and the emptied ones count the next window. If a dump is still in
progress it continues, the close is counted in ``DUMP_SKIPS``, and the closed
window is discarded without a dump, its tables emptied to count the next
window.

A dump first clears the hot-row top-k. It then visits the closed tables one
entry per clock, subchannel 0 entry 0 first and subchannel ``NumSubch - 1``
entry 63 last. Each entry with a count above 0 is written to the trace as a
hot-row record and offered to the hot-row top-k as a pair. Its value is 2^24 -
1 minus the count, so the hottest rows come first. Its tag is 30 bits:
subchannel in bits 29:27, rank in bits 26:23, bank group in bits 22:20, bank
in bits 19:18 and row in bits 17:0. After the last entry the hot-row top-k is
frozen, and its report is written as top-k records once ready, entry 0 first.
The dump ends when the last of these records has been taken. Unless the trace
path holds the statistics records back, a dump takes at most ``64 * NumSubch +
2 * VictimDepth + TopK + 8`` clocks, fewer than 1,024 in every build, and
``WINDOW`` has a minimum of 1,024 to cover it. A visit waits while the trace
path holds the records back, so a dump that is held up can still be in
progress at the next close.

Statistics records
^^^^^^^^^^^^^^^^^^

A statistics record is stamped in the clock in which the statistics unit
forms it, with the internal time of phase 0 of the clock before and the trace
timestamp of that time. Its class is statistics, and its subchannel is its own
for a hot-row record and 0 for a top-k record.
Statistics records are never lost. The source waits while the trace path holds
them back.

A hot-row record reports one entry of a dumped table.

====== ====== =====================================================================
Bytes  Field  Meaning
====== ====== =====================================================================
0      kind   0x16
1      where  bits 2:0 subchannel, bit 3 inexact (an ACT of the subchannel was
              refused during the window), bits 7:4 rank
2      bank   bits 2:0 bank group, bits 4:3 bank
3      index  bits 5:0 the entry's index in the table
6:4    row    bits 17:0 the row
9:7    count  ACTs counted
15:10  ts     trace timestamp of the record, low 48 bits
====== ====== =====================================================================

A top-k record reports one entry of a report.

====== ======== ===================================================================
Bytes  Field    Meaning
====== ======== ===================================================================
0      kind     0x17
1      flags    bit 0 unit (0 margin, 1 hot-row), bit 1 inexact, the flag in the
                clock in which the record is formed
2      position position of the entry in the report, 0 first
3      entries  entries in the report (``fill``)
7:4    value    margin top-k: the margin, sign-extended. Hot-row top-k: the count
11:8   tag      the pair's tag
17:12  ts       trace timestamp of the record, low 48 bits
23:18  zero
====== ======== ===================================================================

Statistics registers
^^^^^^^^^^^^^^^^^^^^

The statistics window starts at 0x3000. ``ACT_DROPS`` of subchannels above
NumSubch read zero without an error. Report entries at a position at or above
``fill`` or ``TopK`` read zero without an error. Other addresses in the window
hold no register. With HasStats = 0 every address of the window reads zero
without an error and writes are ignored. Report entries read the store as it
stands, which is the report once ``STATS_STATUS`` shows it ready.

======== ================ ==== ==============================================================
Address  Name             Acc  Fields
======== ================ ==== ==============================================================
0x3000   STATS_CMD        WO   writing 1 to bit 0 freezes the margin top-k, to bit 1 clears
                                it, reads zero
0x3004   STATS_STATUS     RO   0 margin frozen, 1 margin report ready, 2 margin inexact,
                                3 hot-row report ready, 4 hot-row inexact, 5 dump in progress
0x3008   WINDOW           RW   21:0 window length in DFI clocks, resets to 65,536, a write
                                below 1,024 sets 1,024
0x300C   WINDOW_COUNT     RO   windows closed (dumped or skipped) since ``CTRL.stats`` last
                                went to 1
0x3010   DUMP_SKIPS       RC   window closes that found a dump in progress
0x3014   MARGIN_BUSY      RC   busy pairs of the margin top-k
0x3018   MARGIN_MISSED    RC   missed pairs of the margin top-k
0x301C   HOTROW_BUSY      RC   busy pairs of the hot-row top-k
0x3020   MARGIN_FILL      RO   6:0 entries in the margin store
0x3024   HOTROW_FILL      RO   6:0 entries in the hot-row store
0x3040   ACT_DROPS0..7    RC   refused ACTs per subchannel (0x3040 + 4s)
0x3400   MARGIN_TOPK      RO   two words per entry (0x3400 + 8n): word 0 the margin,
                                sign-extended, word 1 the tag
0x3600   HOTROW_TOPK      RO   two words per entry (0x3600 + 8n): word 0 the count, word 1
                                the tag
======== ================ ==== ==============================================================

Meeting statistics events
^^^^^^^^^^^^^^^^^^^^^^^^^

================================================ ================================================
Case                                             Outcome
================================================ ================================================
Pair and freeze request in one clock             the pair is judged, the unit is frozen from the
                                                 next clock
Pair and clear request in one clock              the pair is discarded and not counted
Freeze and clear request in one clock            the clear wins, the freeze is ignored
Freeze request while frozen                      no effect
Window close while a dump is in progress         the dump continues, the close is counted in
                                                 ``DUMP_SKIPS`` and its window is not dumped
``CTRL.stats`` cleared by a write that completes the window is discarded without a close. A
before a window's last clock                     clear in the last clock lets it close
Two ACTs of one clock with the same new key      the first takes an entry with ``m + 1``, the
                                                 second raises it to ``m + 2``
================================================ ================================================

Trigger sequencer
-----------------

The trigger sequencer watches every command that leaves the skid buffers,
before the trace path qualifies it, together with the checker's violation
events. Comparators flag the commands of interest, and a state machine of
``TrigStates`` states advances once per command. A branch that it takes can
drive ``trig_o``, write a trigger record into the trace, and start, stop or
clear four counters.

Steps and order
^^^^^^^^^^^^^^^

The sequencer works in steps, one per DFI clock. Step ``n`` holds the records
that leave the skid buffers of all subchannels at the edge that ends clock
``n`` (up to five per subchannel), followed by one clock slot. Within a step the records are taken
in order of internal time, then subchannel, and the clock slot comes last.
The sequencer takes every record and every clock slot of every step while it
is armed.

Because the skid buffers release in step, this is the order of internal time
and then subchannel, so a sequence whose steps fall in one DFI clock behaves
exactly as if they fell in different clocks. The one exception arises when a
subchannel's commands of one tap clock leave over two or more clocks (more
than five commands in the tap clock, or a backlog). Then the records that
leave later are taken in a later step, after every record of the earlier step,
even if their internal time is lower.

With the skid buffers empty, step ``n`` holds the commands sampled at the edge
that ends clock ``n - 2``, which is the step's tap clock. The clock
slot of step ``n`` has the internal time ``8(n - 2) + 7``, the last CK of the
step's tap clock, and the trace timestamp of that CK in the time base of that
tap clock.

Comparators
^^^^^^^^^^^

There are ``TrigComparators`` comparators. Each compares a record with a
96-bit mask and match laid out as the raw command record, and it hits when
every masked bit equals the match and the record's subchannel passes the
comparator's subchannel select (one subchannel, or any). A comparator sees the
command as it leaves the skid buffer, before the tracker, so the record it
compares is the raw command record with these differences: for RD and WR the
``row`` field is zero and ``rowvalid`` is zero, and a code outside the command
table stands in ``cmd`` as it is, with ``col`` zero. The ``subch`` field is the
record's subchannel and ``ts`` the low 48 bits of its trace timestamp. With a
mask of zero a comparator hits every record of the selected subchannels. A
comparator never hits the clock slot.

Condition terms
^^^^^^^^^^^^^^^

A condition is the AND of the factors that its ``COND`` register enables. A
condition with no factor enabled never holds.

============ ===================================================================
Factor       Holds on a record when
============ ===================================================================
comparators  any comparator named in the branch's ``SELECT`` register hits it
violation    the record's violation event breaks a rule (its ``rule`` or any of
             its ``others``) that is set in the chosen ``VIOL_SEL`` mask
cross        the record hits comparator A of the chosen ``CROSS`` term, and a
             record of another subchannel with the same tap clock (internal
             time divided by 8) in the same step hits comparator B, whether
             it comes before or after the record
counter      the chosen counter is at or above its threshold (see Counters)
external     ``trig_i`` paired with the step is high
============ ===================================================================

The violation event of a record is the one the checker reports with that
command as the later command, matched to the record by subchannel and internal
time. A time-driven report (REF_POSTPONE) has no later command and is not seen
by the sequencer. An event is seen when it leaves the checker three clocks
after its command leaves the skid buffer (five clocks after the edge that
sampled the command when the skid buffer is empty). Every event does so unless
the checker passes it to a later clock because more than six events of its
subchannel fall in one clock (section Timing checker, Latency). Such a delayed
event is not seen, and the violation factor does not hold on its record. With
the checker left out or disabled there are no violation events.

A condition that enables the comparator, violation or cross factor is a
record condition. It is evaluated on every record of a step and never on the
clock slot. A condition made only of the counter and external factors is a
clock condition. It is evaluated once per step, on the clock slot, and never
on a record.

``trig_i`` is synchronous to ``clk_i`` and sampled at every rising edge. The
value sampled at the edge that ends clock ``c`` is paired with step ``c + 2``,
the step that holds the commands sampled at the same edge when the skid
buffers are empty.

Branches, occurrence counts and timeouts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each state has two branches (0 and 1) and a timeout. A branch has a
condition, an occurrence count and an action word that names its target state
and its actions. The timeout has a length in steps and an action word of its
own.

Each branch counts the records (or, for a clock condition, the clock slots) on
which its condition holds while the sequencer is in the state. The branch is
taken at the record or clock slot whose count reaches the occurrence count. An
occurrence count of 0 or 1 takes the branch at the first one. Several records
of one step count separately, so a count of three can be reached within one
clock. Both counts restart at zero whenever a state is entered, including a
branch back to the same state, and when the sequencer is armed.

When both branches reach their counts on the same record or clock slot, branch
0 is taken. A taken branch's actions take effect after that record, so the
next record is taken in the target state with both counts at zero.

The timeout counts steps that the sequencer spends wholly in the state. The
step in which a state is entered does not count, and arming enters state 0
before the first armed step, so that step does count. On the clock slot of the
step that brings the count to the state's ``TIMEOUT`` value, the timeout is
taken, unless a branch was taken during that step or is taken on that clock
slot. A ``TIMEOUT`` of zero never times out. A timeout enters its target and
performs its actions like a branch, reported as branch 2.

A target of ``TrigStates`` or more is stored as written, and the branch or
timeout then enters state 0. Its actions are performed as written.

Actions
^^^^^^^

============ ===================================================================
Action       Effect
============ ===================================================================
fire         ``trig_o`` is high for one clock and a trigger record of source 1
             is written
record       a trigger record of source 2 is written (source 1 if the branch
             also fires)
start        the named counters run from the next record
stop         the named counters stop from the next record
clear        the named counters are set to zero after this record
============ ===================================================================

A counter named in both start and stop stops. Clear applies in addition to
start or stop.

``trig_o`` is high for one clock for every step in which at least one fire
action is taken, so fires in consecutive steps hold it high for consecutive
clocks. With the skid buffers empty, when the command at which a branch fires
is sampled at the edge that ends clock ``c``, ``trig_o`` rises at the edge
that ends clock ``c + 10`` and falls one clock later. The same holds for a
condition on a violation event (the event belongs to that command), and for a
clock condition on ``trig_i`` sampled at the edge that ends clock ``c``. The
requirement is at most 10 clocks.

At most one trigger record is written per step: the first branch or timeout
of the step that fires, or if none fires, the first that has the record
action. Every other record-writing branch of the step is counted in
``SEQ_RECORDS_LOST`` and writes nothing. The record carries the state that
the branch was taken from, the branch, the target (as entered, after the rule
above) and the trace timestamp of the record at which it was taken, or of the
clock slot. Its internal time is the later of the internal time of that
record or clock slot and the internal time of the sequencer's previous
trigger record, whether or not that one reached the trace. The trace orders
it by that time (section Order). The two differ only when a step holds a
record that left its skid buffer late (section Steps and order) and an
earlier step wrote a trigger record at a later time. The record is then written after commands whose timestamps are
later than its own, and its timestamp stays that of the record at which the
branch was taken. A record of source 1 counts as a trigger for the capture
modes. A record of source 2 does not.

Counters
^^^^^^^^

There are four counters of 32 bits that saturate at their maximum. A counter
either counts records that hit its comparator while it runs, or counts steps
(DFI clocks) while it runs, by its ``COUNTER_CFG`` mode. A record is counted
when the counter runs as that record is taken, so a start at a record counts
the records after it. A step is counted when the counter runs at the end of
the step, after its clock slot.

The counter factor of a condition holds when the counter's value is at or
above its ``COUNTER_THRESHOLD``. On the records and clock slot of step ``n``
it uses the counter's value after step ``n - 7``, that is, the counts and
actions of the seven steps before it are not yet seen. Arming sets every
counter to zero and stops it before the first armed step, and the counter
factor of the first seven armed steps sees the value zero, not the values
from before arming.

Arming and programming
^^^^^^^^^^^^^^^^^^^^^^

Reset clears every register of the sequencer and leaves it disarmed in state
0. Writing 1 to ``SEQ_CTRL.arm`` while it is 0 arms the sequencer: the step of
the clock after the write is the first armed step, taken from state 0 with
every occurrence count and timeout count at zero and the counters cleared.
Writing 1 while armed changes nothing. Writing 0 disarms it: steps from the
clock after the write are not taken, the state is kept, and records already
formed are still written. Every step is taken with the settings that held in
its own clock, so a write after a disarm changes only the steps of a later
arming, even while the steps taken before the disarm are still in the
sequencer.

Writes to every other read-write register of the window are ignored while
the sequencer is armed. Such a write completes without an error, changes
nothing and sets ``SEQ_STATUS.ignored`` until the next arming. The clearing
counters ``SEQ_FIRES`` and ``SEQ_RECORDS_LOST`` can be cleared at any time.

Trigger registers
^^^^^^^^^^^^^^^^^

The window starts at 0x1000, and the offsets below are from that base. Every
register resets to zero. Registers of comparators at or above
``TrigComparators`` and of states at or above ``TrigStates`` do not exist, so
an access to them completes with PSLVERR. ``SELECT`` bits of comparators that
are not built read zero and are ignored.

========== ================== ==== ===========================================================
Offset     Name               Acc  Fields
========== ================== ==== ===========================================================
0x000      SEQ_CTRL           RW   0 arm
0x004      SEQ_STATUS         RO   3:0 state after the most recent step, 4 armed, 5 ignored
                                   (a write was ignored since the last arming)
0x008      SEQ_FIRES          RC   fire actions taken, several per step if several fire
0x00C      SEQ_RECORDS_LOST   RC   record-writing branches of a step but the one written
0x010      VIOL_SEL0..3       RW   two words per mask (0x010 + 8v): word 0 rules 31:0, word 1
                                   rules 42:32
0x030      CROSS0..3          RW   4:0 comparator A (on the record), 12:8 comparator B (on a
                                   record of another subchannel)
0x040      COUNTER_CFG0..3    RW   4:0 comparator, 8 mode (0 records, 1 DFI clocks)
0x050      COUNTER_THRESHOLD  RW   threshold of counter ``k`` (0x050 + 4k)
0x060      COUNTER0..3        RO   counter value
0x100      comparator ``c``   RW   eight words at 0x100 + 32c: 0x0 MASK0 (record bits 31:0),
                                   0x4 MASK1 (63:32), 0x8 MASK2 (95:64), 0xC MATCH0, 0x10
                                   MATCH1, 0x14 MATCH2, 0x18 CMP_SUBCH (2:0 subchannel,
                                   3 any subchannel), 0x1C reserved
0x800      state ``s``        RW   sixteen words at 0x800 + 64s: 0x00 B0_SELECT, 0x04
                                   B0_COND, 0x08 B0_COUNT, 0x0C B0_ACTION, 0x10 to 0x1C the
                                   same for branch 1, 0x20 TIMEOUT, 0x24 TIMEOUT_ACTION,
                                   0x28 to 0x3C reserved
========== ================== ==== ===========================================================

The reserved words of a comparator or state read zero without an error.

========== ============================================================================
Register   Fields
========== ============================================================================
SELECT     bit ``c`` names comparator ``c`` for the comparator factor
COND       0 comparator factor, 1 violation factor, 3:2 ``VIOL_SEL`` mask, 4 cross
           factor, 6:5 ``CROSS`` term, 7 counter factor, 9:8 counter, 10 external factor
COUNT      15:0 occurrence count
TIMEOUT    23:0 steps before the timeout, zero for none
ACTION     3:0 target state, 4 fire, 5 record, 11:8 start counters, 15:12 stop
           counters, 19:16 clear counters (bit ``k`` names counter ``k``)
========== ============================================================================

The results of a step reach the registers with the sequencer's latency. For
step ``n``, ``SEQ_STATUS`` holds the state after the step from clock
``n + 9``, ``COUNTER0..3`` hold its counts from clock ``n + 12``, and
``SEQ_FIRES`` and ``SEQ_RECORDS_LOST`` include it from clock ``n + 13``. A
read while armed can therefore miss the last steps. A read whose first access
clock is thirteen or more clocks after the clock of a disarming write shows
every step that was taken.

Meeting cases
^^^^^^^^^^^^^

=========================================================== =====================================================
Case                                                        Outcome
=========================================================== =====================================================
A fire after an earlier fire                                ``trig_o`` is high again and a record of source 1 is
                                                            written. Only the first trigger of a capture counts
                                                            in the buffer, so the later one moves nothing.
A branch and the timeout in the same step                   the branch is taken and the timeout is not
Both branches reach their counts on one record              branch 0 is taken
Software trigger and sequencer fire in the same clock       both records are written in order of internal time.
                                                            At equal internal time the software record comes
                                                            first. The first one packed counts. Only the
                                                            sequencer drives ``trig_o``.
``trig_i`` high during reset or in the first clock after it no effect, because reset disarms the sequencer and
                                                            arming takes an APB write
Target of ``TrigStates`` or more                            state 0 is entered and the actions are performed
Programming while armed                                     the write is ignored and ``SEQ_STATUS.ignored`` set
Fire while the ring is frozen, stopped or capture is off    ``trig_o`` is high and ``SEQ_FIRES`` counts, and the
                                                            record is discarded by the trace path like any
                                                            record after the end of capture
Record of a step before a capture start that reaches the    the record is dropped and does not count, because
trace path after the start                                  its internal time lies before the start
Several record-writing branches in one step                 one record (the first firing branch, or else the
                                                            first recording one) and ``SEQ_RECORDS_LOST`` counts
                                                            the rest
Disarm while records are in flight                          records of steps taken before the disarm are written
Disarm, then writes and an arming within the latency        the steps taken before the disarm keep their settings
=========================================================== =====================================================

AXI drain
---------

With ``CTRL.axi_mode`` set when capture starts, the trace goes to a ring in
system memory instead of the on-chip ring. The on-chip SRAM then holds the
lines that the packer has closed until the drain has read them, and
``pd_axi_drain`` writes them in order to the memory ring through an AXI4 write
manager of ``AxiDataWidth`` bits. ``CTRL.axi_mode``, ``CTRL.mode``,
``PRETRIG_DEPTH``, ``DRAIN_CTRL``, ``RING_BASE_LO``, ``RING_BASE_HI`` and
``RING_SIZE`` are sampled when capture starts. The other drain registers take
effect at any time.

Line ``n`` of a capture (line 0 is the first line of block 0) is written at
``RING_BASE + 64 * (n mod (RING_SIZE / 64))``, so block ``b`` lies at
``RING_BASE + 4096 * (b mod (RING_SIZE / 4096))``. Byte ``k`` of a line is at
the line's address plus ``k``, and a beat carries the bytes of its address in
the usual AXI little-endian lanes. ``RING_BASE`` is a multiple of 4 KiB and
``RING_SIZE`` a multiple of 4 KiB from 4 KiB to 1 GiB - 4 KiB, both enforced by
the register fields.

Bursts
^^^^^^

================ =============================================================
Signal           Value
================ =============================================================
AWID             0
AWSIZE           log2(AxiDataWidth / 8), a full-width beat
AWBURST          INCR
AWLEN            beats - 1, at most 15
AWLOCK           0
AWCACHE          0011 (normal, non-cacheable, bufferable)
AWPROT           000
AWQOS, AWREGION  0
WSTRB            all ones
AR channel       unused, ARVALID and RREADY low
BREADY           high, from the second clock after reset (section Reset)
================ =============================================================

A line of 64 bytes is 4, 2 or 1 beats at 128, 256 and 512 bits, and every
burst carries whole lines. The memory ring is cut into burst slots of 16 beats
(256, 512 or 1,024 bytes), aligned to their size, and a burst never leaves its
slot, so no burst crosses a 4 KiB boundary or the end of the ring. A burst
fills its slot from its start address to the slot's end, which is a full burst
of 16 beats unless an earlier short burst left the write position inside the
slot. A burst that ends before its slot's end (a short burst) is issued only
while the drain flushes (below). Bursts are issued in address order, at most
one per clock, and their W beats follow in the same order. W beats may reach
the bus before their burst's AW handshake. At most 32 bursts are outstanding,
counted from the clock in which AWVALID rises for a burst to the handshake of
its B response.

Pointers
^^^^^^^^

``WRITE_PTR`` holds a byte offset from ``RING_BASE`` and a lap bit. It moves
only when a B response is OKAY (or EXOKAY), by the lines of that burst, and the
offset wraps to zero at ``RING_SIZE`` and flips the lap bit. Every byte of the
ring between the start of the capture's oldest kept data and ``WRITE_PTR`` has
been written and acknowledged. ``LINES_SENT`` counts the same lines without
wrapping. A record can straddle lines, so while capture runs, or after the
drain stopped on an error, the data below ``WRITE_PTR`` can end inside a record
that continues in the next line.

``READ_PTR`` has the same form and is written by software. The unread amount is
``WRITE_PTR - READ_PTR`` when the lap bits are equal and ``RING_SIZE -
READ_PTR + WRITE_PTR`` when they differ. A capture start sets ``WRITE_PTR``,
``READ_PTR`` and ``LINES_SENT`` to zero.

Memory ring modes
^^^^^^^^^^^^^^^^^

============= ==================================================================
Mode          Behaviour
============= ==================================================================
stop          ``DRAIN_CTRL.fifo`` 0, ``CTRL.mode`` 0. The memory ring fills once.
              Capture ends when the last line of block ``RING_SIZE / 4096 - 1``
              is closed.
trigger       ``DRAIN_CTRL.fifo`` 0, ``CTRL.mode`` 1. The memory ring wraps,
              overwriting its oldest block, until a trigger. Capture then ends
              just before a write would overwrite the block that holds the
              record ``PRETRIG_DEPTH`` records before the trigger record. Only
              the last ``R = min(BufferKiB / 4, RING_SIZE / 4096)`` blocks are
              within reach. If that record lies in an older block that the ring
              has already dropped, the oldest block within reach when the
              trigger arrived is kept instead and ``DRAIN_STATUS.clamped`` is
              set.
fifo          ``DRAIN_CTRL.fifo`` 1, ``CTRL.mode`` ignored. The memory ring
              wraps, but a burst is issued only when its lines fit in
              ``RING_SIZE`` minus the distance from ``READ_PTR`` to the end of
              the last line issued, so no unread line is overwritten. Capture
              ends only by a software stop. A trigger is
              recorded in ``TRIG_COUNT`` as usual and ends nothing.
============= ==================================================================

In the trigger mode a wrapped ring is read from the first block boundary at or
after ``WRITE_PTR`` (modulo ``RING_SIZE``) up to ``WRITE_PTR``.
``DRAIN_STATUS.wrapped`` tells whether the ring has wrapped. In every mode
``TRIG_COUNT``, ``RECORDS`` and the bits of ``STATUS`` but ``wrapped`` keep
their meaning, while ``STATUS.wrapped``, ``WRITE_LINE``, ``OLDEST_LINE``,
``TRIG_LINE`` and the ``LINE_DATA`` words describe the on-chip staging SRAM
and say nothing about the memory ring.

Flushing and the end of capture
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Full bursts wait until their lines have been closed. Three events make the
drain flush, that is, close the open line and send every line up to it, in
short bursts where needed:

* the end of capture for any reason (software stop, the stop mode's full ring,
  the trigger mode's freeze), where the packer pads and writes the open line
  as part of ending capture
* the idle timeout, when ``TIMEOUT`` is not zero and ``TIMEOUT`` clocks have
  passed during capture without a burst being issued while the drain held
  records that were not yet in an issued burst. The packer then pads the open
  line with zero bytes as soon as it is between two bundles, and the next
  record starts a new line.

A timeout flush covers the lines up to the line that was open when the timeout
expired, after which the drain returns to full bursts. After the end of capture
every record that was packed is sent, and ``DRAIN_STATUS.busy`` falls once
every burst is answered. With the AXI channels ready, the last W beat of a
flush is sent at most 64 clocks plus one clock per beat to be sent after the
event that started it (the timeout's expiry or the end of capture), provided
that the packer is between bundles and no burst limit or hold intervenes.

A software stop in AXI mode ends capture only once the packer has taken every
record stamped before the stop. The packer takes nothing while the drain holds
it (section Backpressure), so the 64 clocks that capture lasts at least
after the clear of ``CTRL.capture`` (section Trace buffer) start again in
every clock in which the packer is held. Capture ends 64 clocks after the
last such clock at the earliest, and not before the records stamped before
the stop are packed.
Gap records of losses during the hold are written after it, like the records
that waited behind it. ``STATUS.capturing`` stays set meanwhile, and
``DRAIN_STATUS`` bit 8 (packer held) shows the hold.

A hold ends when the staged lines leave the SRAM, which needs the bus to take
the bursts and answer them. In the stop and trigger modes no software action
is needed. In the fifo mode the bursts also need room in the memory ring, so
after clearing ``CTRL.capture`` software must keep reading the ring and
advancing ``READ_PTR`` until ``STATUS.done`` is set. Software that waits for
``STATUS.done`` before reading a full ring waits forever. A drain stopped by
an error response or a size error (section Errors and restart) holds the
packer until the next capture start, and this hold does not extend the drain,
so capture ends 64 clocks after the later of the stop and the error, without
waiting for the records behind the hold. Nothing
beyond ``ERROR_PTR`` reaches the memory ring in that case. A bus that never
accepts a burst or never returns a response keeps capture on until a reset.

Backpressure
^^^^^^^^^^^^

The drain reads lines from the on-chip SRAM in order, one line per clock at
most, in clocks in which the packer does not write the line's bank. When the
lines held on chip (closed and not yet read) reach ``BufferKiB * 16 - 64``, the
drain holds the packer, which then takes no records, and the trace path backs
up as far as the counted queues (trace FIFOs, violation, trigger and statistics
queues, skid buffers). Records lost there appear as gap records, followed by
absolute timestamps where the codec needs them, so the trace stays decodable.
The packer takes nothing while it is held, gap records included, so the gap
records of a hold reach the trace only after the hold ends.
``HOLD_CLOCKS`` counts the clocks in which the packer is held. A full memory
ring in the fifo mode, outstanding bursts, bus stalls and a drain stopped by an
error all end in this hold.

The drain moves at most one beat per clock, so the record rate that it
sustains is set by the AXI width. The figures below are derived from the bus
width at 550 MHz with AWREADY and WREADY high and B responses returned within
500 clocks (32 bursts of 16 beats in flight), not measured. They are upper
bounds, less the sync record and end-of-block padding of each 4 KiB block (at
most 1 % with raw records and up to 4 % with the codec context of eight
subchannels).

========= =============== ========================= ===========================
AXI width Bytes per clock Raw records per clock     Raw records per second
========= =============== ========================= ===========================
128       16              1.33                      733 M
256       32              2.67                      1,467 M
512       64              5.33                      2,933 M
========= =============== ========================= ===========================

A raw record is 12 bytes. Coded records are 3 to 16 bytes, so their rate is
the bytes per clock divided by their mean size.

Legal traffic can issue five commands per clock on every subchannel, 60 bytes
of raw records per clock per subchannel, so no width sustains raw records at
minimum spacing on two or more subchannels. The on-chip mode has no such
limit.

Errors and restart
^^^^^^^^^^^^^^^^^^

A SLVERR or DECERR response stops the drain. ``DRAIN_STATUS.error`` is set
with the response in ``DRAIN_STATUS.resp``, ``ERROR_PTR`` takes the offset and
lap of the failed burst's first line (which equals ``WRITE_PTR``), and
``IRQ_STATUS.drain_error`` is set. No further burst is issued. The W beats of
bursts already issued are still sent and their responses taken, but no later
response moves ``WRITE_PTR``. Capture goes on, so the drain holds the packer
once the staging SRAM fills. A capture start in AXI mode with ``RING_SIZE``
zero stops the drain in the same way, with ``DRAIN_STATUS.size_error`` set and
no burst issued.

To restart, software clears ``CTRL.capture``, waits until ``STATUS.done`` is
set and ``DRAIN_STATUS.busy`` is 0 (no burst outstanding), reads the ring up to
``WRITE_PTR`` if it wants the data, removes the cause and sets
``CTRL.capture`` again. A capture start clears the error, ``ERROR_PTR`` and
``wrapped`` from the third clock after the access clock of the write that sets
``CTRL.capture``, and ``clamped`` from the second, and restarts the ring at
``RING_BASE``. Lines that were staged but not sent when the drain stopped are
discarded. A capture must
not be started while ``DRAIN_STATUS.busy`` is 1, because the responses of the
earlier capture's bursts would then move the new capture's pointer.

The block has one reset. ``rst_ni`` drops every outstanding burst and can cut
a W burst short, so the interconnect and the memory behind it must be reset
with the block, or the manager port isolated during the reset, and no B
response for a burst issued before the reset may reach the block afterwards.

Interrupts
^^^^^^^^^^

``IRQ_STATUS.drain_error`` (bit 5) is set by an error response and by a size
error. ``IRQ_STATUS.ring_threshold`` (bit 6) is set in every clock in which
``THRESHOLD`` is not zero and the unread amount is at or above it, so a clearing
write while the ring is still that full leaves the bit set.

Drain registers
^^^^^^^^^^^^^^^

The drain window starts at 0x4000. Other addresses in the window hold no
register. Every register resets to zero. With HasAxiDrain = 0 every address of
the window reads zero without an error, writes are ignored, ``FEATURE0`` bit 31
and ``CTRL.axi_mode`` read zero, no AXI valid is ever raised and neither drain
interrupt is set.

======== ================ ==== ==============================================================
Address  Name             Acc  Fields
======== ================ ==== ==============================================================
0x4000   DRAIN_CTRL       RW   0 fifo mode
0x4004   RING_BASE_LO     RW   31:12 ring base address bits 31:12
0x4008   RING_BASE_HI     RW   15:0 ring base address bits 47:32
0x400C   RING_SIZE        RW   29:12 ring size in bytes, bits 29:12
0x4010   WRITE_PTR        RO   29:0 byte offset (a multiple of 64), 31 lap
0x4014   READ_PTR         RW   29:6 byte offset of the next line software reads, 31 lap
0x4018   TIMEOUT          RW   23:0 idle timeout in DFI clocks, 0 never times out
0x401C   THRESHOLD        RW   29:6 unread bytes that set the ring threshold interrupt,
                                0 never sets it
0x4020   DRAIN_STATUS     RO   0 busy, 1 error, 3:2 resp (2 SLVERR, 3 DECERR), 4 size_error,
                                5 clamped, 6 waiting on ``READ_PTR``, 7 wrapped, 8 packer held
0x4024   OUTSTANDING      RO   5:0 bursts outstanding
0x4028   ERROR_PTR        RO   29:0 byte offset, 31 lap, of the first burst answered with
                                an error
0x402C   LINES_SENT       RO   lines acknowledged with OKAY since capture started, low 32 bits
0x4030   HOLD_CLOCKS      RC   clocks in which the drain held the packer
======== ================ ==== ==============================================================

``DRAIN_STATUS.busy`` is 1 while capture runs in AXI mode, and after it ends
while a staged line is not yet sent (unless the drain is stopped), a W beat is
not yet sent or a burst is outstanding.

Meeting drain events
^^^^^^^^^^^^^^^^^^^^

================================================ ================================================
Case                                             Outcome
================================================ ================================================
Error response while later bursts are            their W beats are sent and their responses
outstanding                                      taken, ``WRITE_PTR`` stays at the failed burst
Error and OKAY responses to one capture          only the OKAY responses before the first error
                                                 move ``WRITE_PTR``
Timeout while the packer is inside a bundle      the open line is padded once the bundle is
                                                 packed
Timeout and end of capture in one clock          one flush, to the end of capture
End of capture with bursts outstanding           the tail is sent, ``busy`` stays 1 until every
                                                 response is in
Software stop while the packer is held           capture ends 64 clocks after the last clock of
                                                 the hold at the earliest, once the records
                                                 stamped before the stop are packed. A drain
                                                 stopped on an error counts as not holding and
                                                 ends capture without them
``READ_PTR`` written during capture              the fifo mode sees the new value from the second
                                                 clock after the write
``TIMEOUT`` or ``THRESHOLD`` written during      the new value applies from the next clock
capture
``CTRL.axi_mode`` written during capture         no effect until the next capture start
B response with no burst outstanding             ignored; it breaks the AXI protocol
================================================ ================================================
