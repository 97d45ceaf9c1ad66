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

Planned units
-------------

The codec, qualifier, trigger sequencer, statistics and AXI drain are not
built in this revision. Two rules for them are fixed already.

* The sequencer advances once per record, in time and then subchannel order.
  Earlier pipeline stages compute, for every state and lane, the state and
  occurrence count that the rest of the clock would leave if the sequencer
  entered that state at that lane. The loop that closes each clock then
  resolves only the current state's first exit and selects the precomputed
  result, so it holds no chain of dependent state decisions.
* The sync record's codec context includes each subchannel's previous
  timestamp delta and column spacing, so the short forms for a repeated delta
  and a repeated spacing decode from any block.
