Medway-SF design
================

This document describes how the block is built: the units, the signals
between them and the cycle budget each unit must meet. What is visible at the
ports is specified in the interface specification (``doc/interface.rst``),
and this document does not repeat it.

.. code-block:: text

    hit ports -> msf_intake_port (x P) -> msf_merge -> msf_voter -> msf_collector -> msf_fitter -> msf_framer -> link
                   lateness, mask,         barrier,     NS lanes,     slots, ghosts,   road, sums,    flags, CRC
                   clusters, queue         closes       RMW, sweep    top K            coefficients
                                               |                                          ^
                                               +------------> msf_hitbuf ----------------+
    msf_timer (phase, sequence, BCID, history)     msf_config (banks, tables, register bus)
    msf_counters (saturating upset and loss counters)

Parameters
----------

Every unit takes the build parameters it needs by name (``NUM_LAYERS``,
``NUM_STRIPS``, ``NUM_PORTS``, ``NUM_SLOPES``, ``NUM_BINS``,
``NUM_SEGMENTS``, ``LINK_W``, ``HB_SLOTS``). Derived widths are declared as
parameters with these defaults, and ``msf_top`` never overrides them.

=============  ===========================================================
Name           Default
=============  ===========================================================
``LAYER_W``    ``$clog2(NUM_LAYERS)``
``PORT_W``     ``$clog2(NUM_PORTS)``
``STRIP_W``    ``$clog2(NUM_STRIPS)``
``CENT_W``     ``STRIP_W + 3``
``SLOPE_W``    ``$clog2(NUM_SLOPES)``
``BIN_W``      ``$clog2(NUM_BINS)``
``OFFSET_W``   ``CENT_W + 1``
``FIT_INT_W``  ``CENT_W + 2``
``CHI2_W``     ``(LINK_W == 32) ? 8 : 7``
``SEG_W``      ``SLOPE_W + BIN_W + NUM_LAYERS + 2 + CHI2_W + 11 + FIT_INT_W``
``ENTRY_W``    ``CENT_W + 12``
``STATUS_W``   ``(LINK_W == 32) ? 16 : 4``
=============  ===========================================================

Build-independent widths, field positions, schedule cycles, counter indices,
register addresses and command codes are macros in ``rtl/msf_defs.vh``.

Bus conventions
~~~~~~~~~~~~~~~

A flat bus of items indexes item i at ``[i*W +: W]``. Tables of both banks
place bank b at the upper index, so ``offsets`` holds the offset of bank b,
layer l and slope s at item ``(b*NUM_LAYERS + l)*NUM_SLOPES + s``, and
``z_pos`` holds layer l of bank b at item ``b*NUM_LAYERS + l``. A one-field
banked register such as ``threshold`` holds bank b at ``[b*4 +: 4]``.

Sequence numbers are 8 bits and wrap. Wherever two sequence numbers are
compared, the comparison is by the sign of their 8-bit difference, which is
exact because no two crossings in flight are more than 127 apart. Note that
``first_live`` is not in flight and must never be compared this way: a unit
that needs to know whether a recent crossing is live reads the live bit of its
history entry.

Each crossing's configuration bank, epoch and epoch-start flag are kept by
``msf_config`` in a 16-entry table indexed by ``seq[3:0]``, written in phase 0
of the crossing. Units read the entry of the crossing they work on.

Schedule
--------

Cycle numbers count from phase 0 of crossing n. The budgets below are upper
bounds, and a unit may finish earlier. Every budget is met at every occupancy.

==============================================================  ======
Step                                                            Cycle
==============================================================  ======
Last hit of n transferred on a port                             62
Close marker of n written into every port queue                 <= 67
Merge issues the close of n (normal), output register           any
Merge issues the forced close of n, output register             90
Voter presents the last offer of n and the close of n           <= 94
Collector results of n readable                                 <= 103
Fitter reads candidates and hits of n (address in phase 4)      103
Fitter result of n presented                                    <= 122
Framer sends word w of n                                        126 + w
==============================================================  ======

Units
-----

msf_timer
~~~~~~~~~

The timer owns the phase, the sequence number, the BCID, the BCR count, the
BCID history and the initialization state. All outputs are registers.

=================  ===  ====  ====================================================
Signal             Dir  W     Meaning
=================  ===  ====  ====================================================
``orbit_length``   in   12    from ``msf_config``
``bcr_value``      in   12    from ``msf_config``
``bcr_load``       in   1     high in phase 8: next crossing loads ``bcr_value``
                              and increments the BCR count
``phase``          out  4     0 to 8
``xing_start``     out  1     high in phase 0
``seq``            out  8     current crossing
``bcid``           out  12    BCID of the current crossing
``bcr_count``      out  3     BCR count of the current crossing
``init_busy``      out  1     high in crossings 0 to 63 after reset
``first_live``     out  8     first crossing whose hits count (64 after reset)
``history``        out  128   entry i (``[16*i +: 16]``) is crossing seq - i:
                              ``{live, bcr_count[2:0], bcid[11:0]}``, live
                              set for crossings from ``first_live`` on
=================  ===  ====  ====================================================

msf_config
~~~~~~~~~~

The configuration unit stores both banks of every banked register and table,
the global registers, the epoch state and the per-crossing bank table. It is
written and read over a byte bus with the addresses of the register map. Reset
clears the flop tables. During initialization the unit writes every
coefficient word of both banks to zero. Table readers are never stalled.

An accepted apply switches the bank of crossings from S on, counts the drain
as 126 cycles from phase 0 of S and then copies the live bank into the freed
one. The flop tables are copied in the first cycle of the copy on their own
path, and the coefficient RAM one word per cycle in which the fitter and the
register bus leave its read port free (at most 465 cycles in the large build
with the fitter reading four cycles in nine). Only one register access is in
progress at a time: a read finishes with ``reg_rd_done`` before the next
access starts.

=====================  ===  =================  ==========================================
Signal                 Dir  W                  Meaning
=====================  ===  =================  ==========================================
``init_busy``          in   1                  from the timer
``xing_start``         in   1                  from the timer
``seq``                in   8                  from the timer
``reg_wr_valid``       in   1                  byte write
``reg_rd_valid``       in   1                  byte read request
``reg_addr``           in   16                 register address
``reg_wr_data``        in   8                  write data
``reg_rd_data``        out  8                  read data
``reg_rd_done``        out  1                  read data valid, within 8 cycles of the request
``apply_receive``      in   1                  an apply is received (refusal is judged here)
``apply_load``         in   1                  high in phase 8: next crossing is S
``resync_load``        in   1                  high in phase 8: a resync acts next crossing
``apply_accepted_valid`` out 1                 counts ``APPLIES``
``apply_refused_valid``  out 1                 counts ``APPLIES_REFUSED``
``counters``           in   20 x 16            counter values for reads
``xing_bank``          out  16                 bank of crossing ``seq[3:0] == j`` at bit j
``xing_epoch``         out  16 x 4             epoch of crossing j
``xing_epoch_first``   out  16                 crossing j is the first of its epoch
``mask_rd_bank``       in   P                  per port
``mask_rd_layer``      in   P x LAYER_W        per port
``mask_rd_strip``      in   P x STRIP_W        per port
``mask_rd_bit``        out  P                  mask bit, registered, next cycle
``offsets``            out  2 x L x NS x OW    offset table, both banks
``z_pos``              out  2 x L x 8          both banks
``threshold``          out  2 x 4
``cluster_width``      out  2 x 4
``road_width``         out  2 x 8
``min_layers``         out  2 x 4
``qual_layers``        out  2 x 4
``qual_chi2``          out  2 x 8
``coef_rd_valid``      in   1                  coefficient read request
``coef_rd_bank``       in   1
``coef_rd_mask``       in   L
``coef_rd_data``       out  120                ``{CC, CB, CA}``, registered, next cycle
``orbit_length``       out  12
``bcr_value``          out  12
``cal_delay``          out  8
``watchdog_margin``    out  8
``scrub_enable``       out  1
=====================  ===  =================  ==========================================

Backdoor names. Tests that load tables without the register bus deposit into
these arrays after initialization has ended:

* ``mask_mem``: 32-bit words, word ``(b*NUM_LAYERS + l)*(NUM_STRIPS/32) +
  s/32``, bit ``s%32``;
* ``offset_mem``: ``OFFSET_W``-bit words, word ``(b*NUM_LAYERS +
  l)*NUM_SLOPES + s``;
* ``z_pos_reg``, ``threshold_reg``, ``cluster_width_reg``,
  ``road_width_reg``, ``min_layers_reg``, ``qual_layers_reg``,
  ``qual_chi2_reg``: the flat buses above;
* ``u_coef_ram.mem``: 120-bit words ``{CC, CB, CA}``, word ``b*2^L + m``;
* ``orbit_length_reg``, ``bcr_value_reg``: the global registers.

msf_intake_port
~~~~~~~~~~~~~~~

One instance per port (parameter ``PORT_INDEX``). It registers the hit,
matches it against the history with the crossing of its transfer cycle, reads
the mask bit of its crossing's bank, builds clusters per layer and writes
clusters and close markers into a 32-entry queue that takes up to three
entries per cycle (two open clusters and the marker). Ready is a register,
high when the queue has room for every hit that can still be in the pipeline
plus one marker cycle.

Queue entry (``ENTRY_W`` bits):

===================================  ============================================
Bits                                 Field
===================================  ============================================
``[CENT_W-1:0]``                     centroid
``[CENT_W]``                         layer within the port
``[CENT_W+1]``                       configuration bank
``[CENT_W+9:CENT_W+2]``              sequence number
``[CENT_W+10]``                      1 for a close marker, 0 for a cluster
``[CENT_W+11]``                      parity: XOR of marker, sequence and bank
===================================  ============================================

=====================  ===  ==============  ==========================================
Signal                 Dir  W               Meaning
=====================  ===  ==============  ==========================================
``s_hit_*``            —    —               the port's slice of the top-level bus
``phase``              in   4               timer
``xing_start``         in   1               timer
``seq``                in   8               timer
``init_busy``          in   1               timer
``first_live``         in   8               timer
``history``            in   128             timer
``xing_bank``          in   16              config
``cluster_width``      in   2 x 4           config
``mask_rd_bank``       out  1               mask read request
``mask_rd_layer``      out  LAYER_W         global layer
``mask_rd_strip``      out  STRIP_W
``mask_rd_bit``        in   1               one cycle after the request
``head_valid``         out  1               queue not empty
``head_entry``         out  ENTRY_W         entry at the head
``head_pop``           in   1               removes the head
``late_valid``         out  1               a hit dropped at lateness 7
``late_seq``           out  8               its crossing
``oow_valid``          out  1               a hit dropped as out of window
=====================  ===  ==============  ==========================================

msf_merge
~~~~~~~~~

The merge takes one cluster a cycle round-robin from ports whose head is a
cluster of an open crossing. A close marker at a port head moves into that
port's pending-marker register when it is free. When every port's pending
marker holds crossing k, all are cleared and the close of k is issued on the
same cycle as any cluster, so a close costs no vote cycle. A port with a
pending marker may go on issuing the clusters behind it, but a cluster is
issued only while its crossing is at most eight past the closed-through
number, so it never reaches the accumulator or collector bank of a crossing
that is still open, and never in the cycle that closes that bank. Ports that
have not yet reached their pending marker are served first, because their
clusters hold back the oldest close. In phase 8 of crossing k + 9 the merge force-closes k unless it
has closed, so the forced close is in its output register in cycle 90. It keeps the closed-through number, starting at ``first_live -
1``. An entry of a closed crossing at a port head is popped at once and a
cluster so popped is reported as a queue drop. An entry that fails its parity
check is popped and reported. ``vote_stall`` high in cycle t leaves the output
register of cycle t + 1 without a cluster. All outputs are registers.

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``head_valid``           in   P
``head_entry``           in   P x ENTRY_W
``head_pop``             out  P
``phase``                in   4
``seq``                  in   8
``first_live``           in   8
``init_busy``            in   1
``vote_stall``           in   1               from the voter
``m_clu_valid``          out  1               cluster
``m_clu_seq``            out  8
``m_clu_bank``           out  1
``m_clu_layer``          out  LAYER_W         global layer
``m_clu_centroid``       out  CENT_W
``m_close_valid``        out  1               close, may come with a cluster
``m_close_seq``          out  8
``closed_through``       out  8
``queue_drop_valid``     out  1
``queue_drop_seq``       out  8
``forced_close_valid``   out  1
``parity_drop_valid``    out  1
=======================  ===  ==============  ==========================================

msf_voter
~~~~~~~~~

NS lanes take the merged cluster in the same cycle. Lane s selects the offset
of the cluster's bank, layer and slope from the ``offsets`` bus, computes the
intercept bin and, when it is in range, runs a read-modify-write of word b of
its own ``msf_ram_1r1w`` (NI words of eight cells, one per accumulator bank
``seq[2:0]``). A cell is ``{parity, tag[3:0], count[2:0], mask[L-1:0]}``,
with the tag ``seq[6:3]`` and even parity over the cell. A cell reads as
empty when its tag differs from the crossing's or its parity fails (counted
as a cell parity error). The pipeline forwards the written word to a following
operation on the same word at distances one and two. The address, bank and
write-enable fields carry parity through the pipeline, and a write whose
check fails is suppressed and reported.

A sweep clears, in every cell of a visited word, the cells of crossings that
are not open (the open crossings are those after the voter's closed-through
number, up to 16 ahead). It runs in cycles without a cluster. A credit counter
gains one every four cycles, up to 64, and each sweep operation spends one.
At a credit of 64 the voter raises ``vote_stall`` and sweeps in the freed
cycle. So every word is visited at least once every 768 cycles, inside the
limit of 1,024. During initialization every word of every lane is written to
zero.

A vote that leaves its cell with at least ``threshold`` distinct layers is
offered. All offers of one cycle belong to the cluster of that cycle, so they
share one sequence number. The close leaves the voter in the same cycle as the
offers of the cluster it came with.

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``init_busy``            in   1
``first_live``           in   8
``s_clu_*``              in   —               merge output
``s_close_valid``        in   1
``s_close_seq``          in   8
``vote_stall``           out  1               register
``offsets``              in   2 x L x NS x OW
``threshold``            in   2 x 4
``m_offer_valid``        out  NS
``m_offer_seq``          out  8
``m_offer_bin``          out  NS x BIN_W
``m_offer_mask``         out  NS x L
``m_offer_count``        out  NS x 3
``m_close_valid``        out  1
``m_close_seq``          out  8
``pipe_parity_valid``    out  1               write suppressed
``cell_parity_valid``    out  1               cell read with bad parity
=======================  ===  ==============  ==========================================

msf_hitbuf
~~~~~~~~~~

Sixteen crossing banks (``seq[3:0]``) of ``HB_SLOTS`` slots per layer hold
the centroids of the merged clusters in arrival order. The fill counts of a
bank are cleared in phase 0 of its crossing. A read returns every slot of
every layer of one crossing, registered, one cycle after ``rd_seq``.

=======================  ===  ======================  ==================================
Signal                   Dir  W                       Meaning
=======================  ===  ======================  ==================================
``xing_start``, ``seq``  in   1, 8
``s_clu_*``              in   —                       merge output (valid, seq, layer,
                                                      centroid)
``rd_seq``               in   8
``rd_valid``             out  L x HB_SLOTS            item ``l*HB_SLOTS + j``
``rd_centroid``          out  L x HB_SLOTS x CENT_W
``ovf_valid``            out  1
``ovf_seq``              out  8
=======================  ===  ======================  ==================================

msf_collector
~~~~~~~~~~~~~

Each lane keeps two slots per accumulator bank and applies the offer rule of
the interface specification. The close of k snapshots the slots of bank
``k[2:0]`` in every lane and frees them in the same cycle. A pipelined engine
removes ghosts and ranks the survivors, accepting one snapshot a cycle, and
writes the best K with their crossing into an 8-entry result buffer indexed by
``seq[2:0]``. A read of a crossing whose entry holds another crossing returns
no candidates.

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``s_offer_*``            in   —               voter output
``s_close_valid``        in   1
``s_close_seq``          in   8
``cand_rd_seq``          in   8
``cand_valid``           out  K               registered, next cycle; candidates in
                                              rank order, valid bits contiguous from 0
``cand_slope``           out  K x SLOPE_W
``cand_bin``             out  K x BIN_W
``cand_ovf_valid``       out  1               more than K survivors
``cand_ovf_seq``         out  8
=======================  ===  ==============  ==========================================

msf_fitter
~~~~~~~~~~

In phase 4 of crossing n + 11 (cycle 103) the fitter addresses the collector
and the hit buffer with n. From cycle 104 it takes one candidate a cycle. For
each it selects the offsets of all layers for the candidate's slope and bank,
chooses the nearest hit per layer within the road with comparators over all
slots, forms the sums, reads the coefficients of the chosen mask and applies
the fit arithmetic of the interface specification in a multiplier pipeline.
The result of n is presented in one cycle, at cycle 122 at the latest.

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``phase``, ``seq``       in   4, 8            timer
``xing_bank``            in   16              config
``cand_rd_seq``          out  8
``cand_*``               in   —               collector
``hb_rd_seq``            out  8
``hb_rd_*``              in   —               hit buffer
``coef_rd_valid``        out  1
``coef_rd_bank``         out  1
``coef_rd_mask``         out  L
``coef_rd_data``         in   120
``offsets``              in   2 x L x NS x OW
``z_pos``                in   2 x L x 8
``road_width``           in   2 x 8
``min_layers``           in   2 x 4
``qual_layers``          in   2 x 4
``qual_chi2``            in   2 x 8
``m_fit_valid``          out  1
``m_fit_seq``            out  8
``m_fit_count``          out  3
``m_fit_segments``       out  K x SEG_W      segment i at ``[i*SEG_W +: SEG_W]``
=======================  ===  ==============  ==========================================

msf_framer
~~~~~~~~~~

The framer keeps, per crossing (``seq[3:0]``), the BCID, the flags and the
cluster count, cleared in phase 0 of the crossing, and the fit result in a
4-entry buffer. In phase 0 of crossing m it starts the frame of m - 14. The
frame is an alignment frame while initialization runs and for the 14
crossings after it ends. The CRC is computed over the assembled frame before
the first word leaves.

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``phase``, ``xing_start``, ``seq``, ``bcid``, ``init_busy``  in  timer
``xing_epoch``           in   16 x 4          config
``xing_epoch_first``     in   16              config
``s_fit_*``              in   —               fitter
``late_valid``           in   P               intake ports
``late_seq``             in   P x 8
``queue_drop_valid``     in   1               merge
``queue_drop_seq``       in   8
``hb_ovf_valid``         in   1               hit buffer
``hb_ovf_seq``           in   8
``cand_ovf_valid``       in   1               collector
``cand_ovf_seq``         in   8
``clu_valid``            in   1               merge output, counts the status
``clu_seq``              in   8
``table_err_valid``      in   1
``table_err_seq``        in   8
``cal_valid``            in   1
``cal_seq``              in   8
``m_link_data``          out  LINK_W          register
=======================  ===  ==============  ==========================================

msf_counters
~~~~~~~~~~~~

Thirty-two saturating 16-bit counters, index as in ``rtl/msf_defs.vh``. Input
``inc`` gives each counter a 3-bit increment per cycle. The flat output
``counters`` (index i at ``[16*i +: 16]``) also appears as the wire
``counters`` in ``msf_top``, which tests read directly until the register bus
is reachable from the pins.

Memories
--------

``msf_ram_1r1w`` is the wrapper for every RAM: one write port and one read
port with a registered read, no write mask and old data on a read of the word
written in the same cycle. Its simulation model is a plain array ``mem``.
Arrays read wider than one macro word per cycle stay in flops (hit buffer,
candidate slots, offsets, strip masks).

Commands and resync
-------------------

``msf_fcmd`` decodes the fast commands and schedules their actions, and it
also generates the calibration pulse. ``msf_watchdog`` checks the schedule.
Every action on the crossing counters, the epoch or the datapath is signalled
in phase 8 of the crossing before the one it acts in, so that every unit
switches on the same crossing boundary.

=======================  ===  ====  =============================================
Signal                   Dir  W     Meaning
=======================  ===  ====  =============================================
``bcr_load``             out  1     ``msf_fcmd`` to the timer, phase 8
``apply_receive``        out  1     ``msf_fcmd`` to ``msf_config``, one cycle after
                                    the transfer of a correct or corrected apply
``apply_load``           out  1     ``msf_fcmd`` to ``msf_config``, phase 8
``fcmd_resync_load``     out  1     ``msf_fcmd``, phase 8
``watchdog_resync_load`` out  1     ``msf_watchdog``, phase 8
``resync_load``          —    1     OR of the two above in ``msf_top``, to the
                                    timer, intake ports, merge, voter,
                                    collector, fitter, framer and configuration
``cal_valid``            out  1     ``msf_fcmd`` to the framer, phase 0 of the
                                    pulsed crossing
``cal_seq``              out  8     its crossing
``slot_missing_valid``   out  1     framer to watchdog, phase 0: the frame
                                    started now is for a live crossing with no
                                    fit result
=======================  ===  ====  =============================================

A unit that sees ``resync_load`` removes, by the start of the next crossing
R, everything it holds of crossings before R that could still reach a later
unit or a frame. The timer sets ``first_live`` to R and clears the live bit of
every history entry. The intake ports empty their pipelines, open clusters and
queues. The merge sets its closed-through number to R - 1 and clears its
pending markers. The voter drops the operations in its pipeline and takes the
closed-through number R - 1, so its sweep clears the cells of the discarded
crossings. The collector frees every slot and drops the snapshots in its
engine. The framer sends alignment frames in crossings R to R + 13.
``msf_config`` ends a running drain. None of these removals is counted.

Protection
----------

Persistent control state is held in ``msf_tmr_reg``: three copies, each its
own ``msf_tmr_copy`` instance, a bitwise majority and a writeback in every
cycle in which the register is not loaded, so a single upset is gone one cycle
after it happened. ``syn/keep_units.tcl`` keeps ``msf_tmr_copy`` in hierarchy
because the three copies share clock, reset and next value and would otherwise
be merged into one flop. Each unit ORs the ``mismatch`` outputs of its voted
registers into a registered ``vote_mismatch`` output, which ``msf_top``
routes to the unit's ``VOTES_`` counter.

=================  ===  =====  ============================================
Signal             Dir  W      Meaning
=================  ===  =====  ============================================
``WIDTH``          par  —      register width
``RESET_VALUE``    par  WIDTH  value after reset
``en``             in   1      load ``d``; otherwise write back the vote
``d``              in   WIDTH  next value
``q``              out  WIDTH  voted value
``mismatch``       out  1      the copies differ in this cycle
=================  ===  =====  ============================================

Transient pipeline data that a crossing overwrites is not voted. Fields that
select a crossing, bank or address and would spread an upset beyond one
crossing carry parity or a vote, and an operation whose check fails is
dropped. Each unit section lists its voted registers and its checked fields.
The backdoor path of copy x of a voted register is
``<instance>.u_copy_<x>.value_reg`` with x one of a, b, c.

Tables are stored as SECDED codewords. ``msf_secded_enc`` and
``msf_secded_dec`` take the data width and the check width (``MSF_ECC_MASK_W``
7 for 32-bit mask words, ``MSF_ECC_OFFSET_W`` 6 for offsets,
``MSF_ECC_COEF_W`` 8 for 120-bit coefficient sets). A codeword is ``{parity,
hamming, data}``. The Hamming part numbers the code positions from 1, places
check bit i at position 2^i and the data bits in ascending order at the other
positions, so data bit 0 is at position 3. Check bit i is the XOR of the data
bits whose position has bit i set, and the parity bit makes the whole codeword
even. Backdoor deposits into the table arrays must write valid codewords.

Every datapath read decodes the codeword it reads. Mask words are decoded in
``msf_config`` before the bit is selected, and coefficient sets before
``coef_rd_data``. The ``offsets`` bus carries codewords, and each voter lane
and the fitter decode an offset after selecting it. A double error sets
``table_err_valid`` with the crossing of the read. The framer takes the
table-error reports of the P intake ports, the voter and the fitter on
``table_err_valid[P+1:0]`` and ``table_err_seq[(P+2)*8-1:0]``, in that order.

The scrub reads one word of each table per cycle in which the table's reader
leaves the port free, decodes it and writes back a corrected word. It never
takes a cycle from a datapath read, a register access or the bank copy.

Formal proofs use a third parameter set: 4 layers of 32 strips, 2 ports, 4
slopes, 8 intercepts, 2 segments and a 16-bit link word.
