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
    msf_counter_events -> msf_counters (event counts, saturating upset and loss counters)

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
Close marker of n written into every port queue                 <= 68
Merge issues the close of n (normal), output register           any
Merge issues the forced close of n, output register             90
Voter presents the last offer of n and the close of n           <= 94
Collector results of n readable                                 <= 103
Fitter reads candidates and hits of n (address in phase 4)      103
Fitter result of n presented                                    <= 122
Framer sends word w of n                                        126 + w
==============================================================  ======

Close budget
~~~~~~~~~~~~

The last cluster of n on a port is written into the queue with the marker of
n at the latest, and both are in the queue from cycle 68. The normal close of
n must be decided by cycle 89, or the deadline forces it in that cycle. A pop
in cycle t shows in the port's drained report in t + 1, and the merge
registers the report and decides the close in t + 2, so the last cluster of
n must leave its queue by cycle 87. That leaves 20 pop cycles (68 to 87).

Only the entries ahead of the last cluster of n count against these 20
cycles. Clusters of later crossings that stand between it and the marker, or
ahead of the marker after it, do not hold the close back, because the port
reports n drained without waiting for its marker to reach the head.

==========================================================  ===========  ===========
Term                                                        Large        Small
==========================================================  ===========  ===========
Pop cycles from cycle 68 to 87                              20           20
Pops up to a cluster written at the ready limit             23           23
Pops per cycle for one port, every port busy                1/4          1/2
Pops of one port by cycle 87, every port busy               5            10
Pops of one port by cycle 87, served alone                  20           20
==========================================================  ===========  ===========

The merge issues at most one cluster a cycle over all ports, because the voter
takes at most one vote a cycle, and only three in four cycles once its sweep
credit is full (msf_voter). It serves first the ports that have not reached
the oldest open crossing. With every port at the ready limit the budget does
not close in either build, and with one port at the limit and served alone it
is three pops short. These are overload cases: the crossing is force-closed at
cycle 90 and any of its clusters still queued are dropped and counted, as the
interface specification allows. At the loss target's occupancy (Poisson mean 6
clusters per crossing) the entries ahead of the last cluster of a crossing
stay well below these bounds, and the loss runs (``make loss``) require that
no crossing is force-closed in 100,000 crossings of each build.

Units
-----

msf_timer
~~~~~~~~~

The timer owns the phase, the sequence number, the BCID, the BCR count, the
BCID history and the initialization state. All outputs are registers.

With ``resync_load`` high in phase 8 of R - 1 the timer sets ``first_live`` to
R, clears the live bit of every history entry it keeps and pushes crossing R
as live. A ``resync_load`` during initialization is ignored, because it would
move the first live crossing before crossing 64.

=======================  ===  ====  ====================================================
Signal                   Dir  W     Meaning
=======================  ===  ====  ====================================================
``orbit_length``         in   12    from ``msf_config``
``bcr_value``            in   12    from ``msf_config``
``bcr_load``             in   1     high in phase 8: next crossing loads ``bcr_value``
                                    and increments the BCR count
``resync_load``          in   1     high in phase 8: a resync acts next crossing
``phase``                out  4     0 to 8
``xing_start``           out  1     high in phase 0
``seq``                  out  8     current crossing
``bcid``                 out  12    BCID of the current crossing
``bcr_count``            out  3     BCR count of the current crossing
``init_busy``            out  1     high in crossings 0 to 63 after reset
``init_busy_early``      out  1     the value ``init_busy`` takes in the next cycle,
                                    for the units' own copies
``first_live``           out  8     first crossing whose hits count (64 after reset)
``history``              out  128   entry i (``[16*i +: 16]``) is crossing seq - i:
                                    ``{live, bcr_count[2:0], bcid[11:0]}``, live
                                    set for crossings from ``first_live`` on
``vote_mismatch_count``  out  4     register, voted registers corrected, to
                                    ``VOTES_TIMER``
=======================  ===  ====  ====================================================

Every register of the timer is voted, except the registered
``vote_mismatch_count`` report.

=============================  =====  ==============================================
Instance (under ``msf_top``)   Width  Fields
=============================  =====  ==============================================
``u_timer.u_phase``            4      phase
``u_timer.u_xing_start``       1      phase 0 flag, reset to 1
``u_timer.u_seq``              8      sequence number
``u_timer.u_bcid``             12     BCID
``u_timer.u_bcr_count``        3      BCR count
``u_timer.u_init_busy``        1      initialization, reset to 1
``u_timer.u_first_live``       8      first live crossing, reset to 64
``u_timer.u_history``          128    BCID history, entries 7 to 0, each live,
                                      BCR count 3, BCID 12
=============================  =====  ==============================================

msf_config
~~~~~~~~~~

The configuration unit stores both banks of every banked register and table,
the global registers, the epoch state and the per-crossing bank table. It is
written and read over a byte bus with the addresses of the register map. Reset
clears the flop tables. During initialization the unit writes every
coefficient word of both banks to zero, which is a valid codeword. Table
readers are never stalled.

The unit has six modules, each in its own file.

=========================  ===================  ===============================================
Module                     Instance             Content
=========================  ===================  ===============================================
``msf_config``             ``u_config``         bus request, address decode, posted write,
                                                register values for reads, counter reports
``msf_config_registers``   ``u_registers``      banked and global registers, ``COEF`` staging
``msf_config_epoch``       ``u_epoch_control``  apply judgement, arming, live bank, epoch
                                                number, drain, copy, crossing table
``msf_config_read``        ``u_register_read``  register read pipeline and its share of the
                                                coefficient read port
``msf_config_tables``      ``u_tables``         strip masks and offsets in flops, their scrub
``msf_config_coef``        ``u_coef``           coefficient RAM, its copy, initialization and
                                                scrub
=========================  ===================  ===============================================

An accepted apply switches the bank of crossings from S on, counts the drain
as 126 cycles from phase 0 of S and then copies the live bank into the freed
one. The flop tables are copied in the first cycle of the copy on their own
path, and the coefficient RAM one word per cycle in which the fitter and the
register bus leave its read port free (at most 465 cycles in the large build
with the fitter reading four cycles in nine). The copy moves whole codewords,
so a word with a double error stays detectable in both banks. Only one
register access is in progress at a time: a read finishes with
``reg_rd_done`` before the next access starts.

An accepted apply is armed until its ``apply_load`` in phase 8 of the next
crossing. Note that ``apply_receive`` comes one cycle after the command's
transfer, so one seen in phase 0 was received in phase 8 of the crossing
before. It is armed at once, because its load follows in the same crossing.

The strip mask of each layer and bank is held as two tables, one of the even
strips and one of the odd strips. Word w of a layer holds strips 64w to 64w + 63,
the even ones in the even-strip table and the odd ones in the odd-strip table,
and strip 2i + t is bit i % 32 of word i / 32 of table t. Strips s and s + 1 of
a pair therefore sit in different tables, and each port reads one word of each
table per cycle. The even-strip word of a pair is at half-strip (s + 1) / 2 and
the odd-strip word at s / 2. A register byte of 8 strips lands as 4 bits in an
even-strip word and 4 bits in the odd-strip word of the same index, so a mask
byte write or read touches both tables, and a register read interleaves the two
nibbles.

A byte write to a mask word or an offset takes two cycles. In its commit cycle
the stored words are decoded and the byte is merged into them, and the merged
words, their index and a valid bit are held in a voted pending register
(``u_mask_pending``, ``u_offset_pending``). In the next cycle they are encoded
and written. The bank is chosen in the commit cycle, so the epoch rules of the
register map are unchanged. The hazards of the cycle between the two halves
are handled as follows.

* A register read or a second byte write of the same word in that cycle takes
  the pending word instead of the stored one, so back-to-back writes of one
  word keep both bytes.
* The scrub does not read in the cycle of the second half, and a scrub
  write-back that meets it is dropped and the word is read again.
* The bank copy cannot meet the second half, because a shadow write is held
  while the drain runs and the copy starts only when the drain ends.
* No datapath read sees the old word. The second half lands in the shadow
  bank, or, for a write committed in phase 8 of crossing S - 1, in the new
  live bank in phase 0 of S. The intake reads the mask of crossing S from
  phase 2 on and the voter reads offsets later still.

The checkers assert the first three, and that the second half lands in the
shadow bank or in the first cycle of a drain. The read timing of the intake and
the voter is not asserted here. A register read decodes the words it reads.

=========================  ===  =====================  ==============================================
Signal                     Dir  W                      Meaning
=========================  ===  =====================  ==============================================
``init_busy``              in   1                      from the timer
``xing_start``             in   1                      from the timer
``seq``                    in   8                      from the timer
``reg_wr_valid``           in   1                      byte write
``reg_rd_valid``           in   1                      byte read request
``reg_addr``               in   16                     register address
``reg_wr_data``            in   8                      write data
``reg_rd_data``            out  8                      read data
``reg_rd_done``            out  1                      read data valid, within 8 cycles of the
                                                       request
``apply_receive``          in   1                      an apply was received in the cycle before
                                                       (refusal is judged here)
``apply_load``             in   1                      high in phase 8: next crossing is S
``resync_load``            in   1                      high in phase 8: a resync acts next crossing
``apply_accepted_valid``   out  1                      counts ``APPLIES``
``apply_refused_valid``    out  1                      counts ``APPLIES_REFUSED``
``counters``               in   33 x 16                counter values for reads
``xing_bank``              out  16                     bank of crossing ``seq[3:0] == j`` at bit j
``xing_epoch``             out  16 x 4                 epoch of crossing j
``xing_epoch_first``       out  16                     crossing j is the first of its epoch
``mask_rd_bank``           in   P                      per port
``mask_rd_layer``          in   P x LAYER_W            per port
``mask_rd_strip``          in   P x STRIP_W            first strip s, per port
``mask_rd_pair``           in   P                      strip s + 1 is read as well, per port (low
                                                       at the last strip of a layer)
``mask_rd_bit``            out  2P                     corrected mask of s at bit 2p and of s + 1
                                                       at bit 2p + 1 (0 for a single strip),
                                                       registered, next cycle
``mask_rd_err``            out  P                      a word the read needed had a double error,
                                                       with ``mask_rd_bit``
``offsets``                out  2 x L x NS x (OW+6)    offset codewords, both banks
``z_pos``                  out  2 x L x 8              both banks
``threshold``              out  2 x 4
``cluster_width``          out  2 x 4
``road_width``             out  2 x 8
``min_layers``             out  2 x 4
``qual_layers``            out  2 x 4
``qual_chi2``              out  2 x 8
``coef_rd_valid``          in   1                      coefficient read request
``coef_rd_bank``           in   1
``coef_rd_mask``           in   L
``coef_rd_data``           out  120                    corrected ``{CC, CB, CA}``, next cycle
``coef_rd_err``            out  1                      the word read had a double error, with
                                                       ``coef_rd_data``
``orbit_length``           out  12
``bcr_value``              out  12
``cal_delay``              out  8
``watchdog_margin``        out  8
``scrub_enable``           out  1
``ecc_corrected``          out  3                      words the scrub wrote back corrected, to
                                                       ``ECC_CORRECTED``
``ecc_uncorrectable``      out  3                      scrub reads that found a double error
``vote_mismatch_count``    out  5                      register, voted registers corrected, to
                                                       ``VOTES_CONFIG``
=========================  ===  =====================  ==============================================

Backdoor names. Tests that load tables without the register bus deposit into
these arrays after initialization has ended, always as valid codewords:

* ``u_tables.mask_even_mem`` and ``u_tables.mask_odd_mem``: 39-bit codewords
  of 32-bit words. Strip s is in the even-strip table when s is even and in the
  odd-strip table otherwise, at word ``(b*NUM_LAYERS + l)*(NUM_STRIPS/64) +
  s/64``, bit ``(s/2)%32``;
* ``u_tables.offset_mem``: ``OFFSET_W`` + 6-bit codewords, word
  ``(b*NUM_LAYERS + l)*NUM_SLOPES + s``;
* ``u_coef.u_coef_ram.mem``: 128-bit codewords of ``{CC, CB, CA}``, word
  ``b*2^L + m``;
* the voted registers listed under Protection, through all three copies.

msf_i2c_target
~~~~~~~~~~~~~~

The I2C target turns bus transactions into byte accesses on the register bus
of ``msf_config``. SCL and SDA enter through ``msf_sync``, the two-flop
synchronizer wrapper, and then through one ``msf_i2c_filter`` each. A filter
takes a new level after a number of consecutive samples that differ from its
current level. SCL needs 19 samples, so a pulse shorter than 18 cycles never
passes, whatever its phase against the clock. SDA needs 22, which keeps the
filtered SDA three cycles behind the filtered SCL. A controller may change SDA
right at the SCL falling edge (data hold time 0), and the extra delay keeps
such a change from being taken for a start or stop condition. The filtered
SCL edges follow the pin edges by 21 cycles.

A start is a filtered SDA falling edge while the filtered SCL is high, and a
stop is a rising edge. Bits are sampled at the filtered SCL rising edge, and a
byte with its acknowledge takes nine rising edges. The transaction state moves
on at the ninth falling edge, except that a wrong device address returns to
idle at the eighth and a read byte that the controller does not acknowledge
returns to idle at the ninth rising edge.

==============  ================================================================
State           Byte in progress
==============  ================================================================
``IDLE``        none, waits for a start
``ADDRESS``     device address and direction
``ACK_READ``    acknowledge of the device address of a read
``ACK_WRITE``   acknowledge of the device address of a write
``ADDR_HIGH``   high register address byte
``ADDR_LOW``    low register address byte, which loads the register address
``WRITE``       data byte to write
``READ``        data byte to send
==============  ================================================================

The target changes SDA at one point of the SCL low period only, 90 cycles after
the filtered falling edge, which is 112 cycles (about 310 ns) after the pin
edge. This covers the 300 ns internal hold time that the I2C standard asks
of a transmitter, and it keeps the data valid within the 450 ns that
fast-plus allows. The value to drive is decided at the falling edge and held
until then. If SCL rises before that point, the change is dropped, which can
only happen when the controller cuts the low period below the standard
minimum. At 1 MHz the low period is at least 180 cycles, so SDA is settled at
least 68 cycles before SCL rises.

A data byte is written one cycle after the filtered ninth rising edge, so
``reg_wr_valid`` is high 22 cycles after the pin edge and the data is
the received byte. The first byte of a read is fetched at the filtered eighth
falling edge of the device address, and every later byte at the ninth rising
edge of the previous byte when the controller acknowledges it. The byte is
needed 90 cycles after the next filtered falling edge, and the SCL high time
alone is 94 cycles at 1 MHz, so ``reg_rd_done`` within 8 cycles always comes
in time. The target never reads ahead, and at most one access is in flight.
The register address steps in the cycle after each access.

The strap pins ``i2c_addr`` pass through their own ``msf_sync``, which is not
reset, and one further compare stage. The target loads the synchronized value
into the voted register ``u_strap`` in the cycles after reset until the first
load, and in every cycle of initialization, whenever the last two samples agree.
The address then holds until the next reset, and the target acknowledges no
address before the first load. Requiring two equal samples keeps an upset in a
synchronizer stage during the last load of initialization from changing the
address until the next reset.

The timeout counter restarts at every filtered SCL edge, start and stop, and
counts while the state is not ``IDLE``. At 360,000 it returns the target to
``IDLE``, releases SDA in the same cycle, whatever SCL does, and raises
``timeout_valid`` for one cycle. While ``init_busy`` is high every register
of the target except ``u_strap`` is held at its reset value.

=======================  ===  ==  ===================================================
Signal                   Dir  W   Meaning
=======================  ===  ==  ===================================================
``init_busy``            in   1   from the timer, holds the target idle
``i2c_scl``              in   1   pin
``i2c_sda``              in   1   pin
``i2c_sda_oe``           out  1   pin, voted register
``i2c_addr``             in   7   strap pins, synchronized and captured into
                                  ``u_strap``
``reg_wr_valid``         out  1   byte write to ``msf_config``
``reg_rd_valid``         out  1   byte read request
``reg_addr``             out  16  register address
``reg_wr_data``          out  8   write data
``reg_rd_data``          in   8   read data
``reg_rd_done``          in   1   read data valid
``timeout_valid``        out  1   counts ``I2C_TIMEOUTS``
``vote_mismatch_count``  out  4   register, voted registers corrected, to
                                  ``VOTES_I2C``
=======================  ===  ==  ===================================================

Every register of the target is voted except the synchronizer stages of SCL,
SDA and the straps, the strap compare stage and the ``vote_mismatch_count``
report.
An upset in an SCL or SDA stage is a one-cycle pulse, which the filter removes,
and one in a strap stage is never loaded. The voted registers are these.

===============================================  =====  ================================================
Instance (under ``msf_top``)                     Width  Fields
===============================================  =====  ================================================
``u_i2c_target.u_strap``                         8      address captured, strap address 7
``u_i2c_target.u_scl_filter.u_state``            8      sample count 5, level, rising edge, falling edge
``u_i2c_target.u_sda_filter.u_state``            8      sample count 5, level, rising edge, falling edge
``u_i2c_target.u_control``                       7      state 3, bit count 4
``u_i2c_target.u_shift``                         8      received byte, write data or byte to send
``u_i2c_target.u_address``                       24     staged high address byte 8, register address 16
``u_i2c_target.u_drive``                         9      cycles to the SDA change 7, level to drive,
                                                        ``i2c_sda_oe``
``u_i2c_target.u_timer``                         19     cycles since the last bus event
``u_i2c_target.u_request``                       3      ``reg_wr_valid``, ``reg_rd_valid``,
                                                        ``timeout_valid``
===============================================  =====  ================================================

msf_intake_port
~~~~~~~~~~~~~~~

One instance per port (parameter ``PORT_INDEX``). A transfer carries one
strip, or a pair of strips s and s + 1 of one layer, and moves through four
stages before its entries reach the queue.

==========  ======================  ==============================================
Stage       Cycle after transfer    Work
==========  ======================  ==============================================
capture     1                       hit fields, pair bit, one match bit per
                                    history entry, crossing of the transfer cycle
request     2                       lateness, crossing and bank, late and
                                    out-of-window reports, pair at the last
                                    strip, mask request
cluster     3                       mask bits, open clusters, up to four entries
                                    compacted in order
write       4                       entries written into the queue
==========  ======================  ==============================================

The port matches the transfer against the history of its transfer cycle as it
registers it, so lateness is judged once per transfer and both strips of a
pair share it. The request stage takes a pair whose first strip is the last
strip of its layer as a single strip, reports it on ``pair_last_valid`` and
drives ``mask_rd_pair`` low, so no strip number past the layer is formed. It
then asks for the mask bits of the crossing's bank, for strip s and, with
``mask_rd_pair`` high, for s + 1. A late or out-of-window pair raises
``late_pair`` or ``oow_pair`` with ``late_valid`` or ``oow_valid``, and
``msf_counter_events`` counts both bits, so a dropped pair adds two hits.

The cluster stage masks each strip on its own and takes the unmasked strips
in strip order, s before s + 1, each by the cluster rule of the
specification. Each open cluster keeps two precomputed bits, room for one
more strip and room for two, so that the width checks of both strips come
from flops. In one cycle a port can write these entries, in this order:

#. the open cluster of layer 0, replaced by a transfer or closed;
#. the open cluster of layer 1, likewise;
#. the cluster that a pair splits off when its first strip fills the width
   (every pair at a maximum width of 1);
#. the close marker.

A layer with a transfer never closes in that cycle, because a transfer in the
cluster stage during a close belongs to a later crossing. At most four entries
are therefore written, and the marker is always the last. The stage packs the
valid ones into slots 0 to 3 and registers them with their count in the write
stage, which writes them into the 32-entry queue at the write pointer in one
cycle. The queue takes four entries a cycle and never spills into the next
cycle. The write stage keeps the array write and the pointer and level
updates off the cluster logic. The head register of the queue is placed in
the merge. The queue offers the entry that follows the head
(``follow_entry``), which is the second entry or, with at most one entry
queued, slot 0 of the write stage. The merge loads it when it pops the head
or when the queue is empty. The parity check and the crossing compare of the
pop decision therefore start at flops in the merge, and they are off the
paths from its input ports to ``head_pop``.

Ready is a register. It is high in the next cycle when the port is live and
the entries the port may still write without a new transfer, its owed
entries, are 20 or fewer::

    level + write count + open clusters + marker in the cluster stage
      + (1 + narrow pair) for the transfer of this cycle and for each
        transfer in the capture, request and cluster stages
      <= 20

A narrow pair is a pair while either configuration bank has a maximum
cluster width of 1 (or 0). At a width of 1 a pair emits the cluster of s and
leaves the open cluster of s + 1, two entries beyond the open cluster it
replaces, which is already counted. At any wider width a transfer, single
strip or pair, leaves one open cluster and emits at most the cluster it
replaced or filled, so it counts one entry. Every transfer in flight belongs
to a live crossing, whose bank is never written, so the two widths hold for
it. A close adds its marker, and its closed clusters are open clusters
already counted. The terms above the level add up to at most 15 (four in the
write stage, two open clusters, two for each of four transfers and one
marker), so ready stays high while the level is 5 or less. The queue holds at
most 20 + 2 entries when ready falls, plus two markers written while it is
low, so it never reaches its 32 entries.

The limit of 20 comes from the close budget (Schedule) rather than from the
queue depth. In the case of DR-27 (port 0 with its marker of k pending while
port 1 sends 24 clusters of k, then pairs at cluster width 1 in every cycle)
the owed entries reach 21 about ten cycles into the burst and ready falls, so
the last clusters of k + 1 and k + 2 stand behind at most about 20 entries
and leave the queue before their vote deadlines.

The port's drain tracker (``msf_drain_track``) keeps, for each of 16 crossing slots (``seq[3:0]``), whether the
crossing's marker has been written, whether its last cluster is still queued
and that cluster's queue slot. The write stage records the slot of every
cluster it writes under the cluster's crossing and marks the crossing of the
marker it writes. A crossing's last cluster has left when the distance from
the read pointer to its slot is no longer below the level. The port reports a
crossing as drained (``marker_drained``) once its marker is written and its
last cluster has left, whatever later crossings still stand in the queue. A
marker of crossing m frees the slot of m + 8, which has closed long before,
and crossing m + 16, which reuses that slot, writes its first cluster in cycle
4 of its own crossing, eight cycles after that marker. A resync frees every
slot.

A mask read whose word has a double error returns ``mask_rd_err`` with the
mask bits. The port uses the bits as read and, one cycle later, raises
``table_err_valid`` with the crossing of the transfer, once for both strips of
a pair.

With ``resync_load`` high in phase 8 of R - 1 the port clears its open
clusters, its write stage, its queue and the accepted transfers in its
pipeline, so the queue is empty and ready is high in phase 0 of R. A transfer
made up to that phase 8 is still matched against the history of its transfer
cycle, so a late or out-of-window transfer is reported as usual and an
accepted one is dropped. No marker of a crossing before R is written
afterwards, because the timer clears the live bits of the history.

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

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``s_hit_*``              —    —               the port's slice of the top-level bus,
                                              with ``s_hit_pair``
``phase``                in   4               timer
``xing_start``           in   1               timer
``seq``                  in   8               timer
``init_busy``            in   1               timer
``first_live``           in   8               timer
``history``              in   128             timer
``xing_bank``            in   16              config
``cluster_width``        in   2 x 4           config
``mask_rd_bank``         out  1               mask read request
``mask_rd_layer``        out  LAYER_W         global layer
``mask_rd_strip``        out  STRIP_W         first strip s
``mask_rd_pair``         out  1               strip s + 1 is read as well, low for a
                                              single strip and at the last strip
``mask_rd_bit``          in   2               masks of s (bit 0) and s + 1 (bit 1), one
                                              cycle after the request
``mask_rd_err``          in   1               with ``mask_rd_bit``
``head_valid``           out  1               queue not empty
``follow_entry``         out  ENTRY_W         entry that becomes the head after a
                                              pop or in an empty queue
``head_pop``             in   1               removes the head
``marker_drained``       out  16              bit c: the marker of the crossing in slot
                                              c is written and its last cluster has left
                                              the queue
``late_valid``           out  1               a transfer dropped at lateness 7
``late_pair``            out  1               with ``late_valid``, the transfer was a
                                              pair below the last strip
``late_seq``             out  8               its crossing
``oow_valid``            out  1               a transfer dropped as out of window
``oow_pair``             out  1               with ``oow_valid``, likewise
``pair_last_valid``      out  1               a pair at the last strip, counts
                                              ``PAIRS_AT_LAST_STRIP``
``resync_load``          in   1               phase 8 of R - 1
``table_err_valid``      out  1               register
``table_err_seq``        out  8               crossing of the transfer
``vote_mismatch_count``  out  4               register, voted registers corrected, added
                                              over the ports into ``VOTES_INTAKE``
=======================  ===  ==============  ==========================================

The queue's marker, sequence and bank fields carry the entry parity above,
in the write stage (``g_port[p].u_intake_port.write_entry_reg``), in the array
(``g_port[p].u_intake_port.u_queue.mem``) and in the head register in the
merge (``u_merge.head_entry_reg``, entry p from bit ``p x ENTRY_W``), at bits
``[CENT_W+11:CENT_W+1]`` of an entry under ``msf_top``. An upset in any copy
of an entry is found by the merge when the entry is at the head, and the
entry is dropped there and counted in ``QUEUE_PARITY_DROPS``. The array slot
at the read pointer is a copy of the head register that is never read again.

The close of a crossing is voted in the capture, request and cluster stages,
from the timer outputs up to the marker write, and the count of entries in
the write stage is voted, because an upset there would write a marker of
another crossing whose entry parity is valid, or lose one. The marker of the
write stage and the drain slots are voted, because an upset there would
report a crossing drained while its last cluster is still queued. The hit's
crossing, bank and history match in these stages are voted as well, because
an upset there would move an accepted transfer into another crossing of its
window. The transfer's valid bit, layer, strip and pair bit are not voted, so
an upset there can change, add or remove one or two hits. The voted registers
are these. Each copy x (a, b or c) is reached by backdoor at
``g_port[p].u_intake_port.<instance>.u_copy_<x>.value_reg`` under ``msf_top``.

=========================  ==============================  ======================================
Instance                   Width                           Content
=========================  ==============================  ======================================
``u_close_capture``        11                              resync in the previous cycle, close,
                                                           live bit and sequence number of the
                                                           closing crossing (seven before the
                                                           current one)
``u_close_request``        10                              close, marker to be written, sequence
                                                           number of the closing crossing
``u_close_build``          10                              close, marker to be written, sequence
                                                           number of the closing crossing
``u_hit_capture``          16                              crossing of the transfer cycle, match
                                                           of the hit with history entries 7
                                                           down to 0 (entry i is i crossings
                                                           old)
``u_hit_request``          9                               crossing and bank of the accepted hit
``u_hit_build``            9                               crossing and bank of the accepted hit
``gen_layer[i].u_open``    ``16 + 2*STRIP_W``              open cluster of layer i: valid,
                                                           crossing, bank, first and last strip,
                                                           width, room for one more strip, room
                                                           for two more
``u_write_count``          3                               entries in the write stage
``u_write_marker``         5                               marker in the write stage, low four bits
                                                           of its crossing
``u_drain.u_track``        112                             drain slots, 16 each: marker written,
                                                           last cluster queued, then the queue
                                                           slot of that cluster (16 x 5)
``u_ready``                1                               ready
``u_queue.u_wr_ptr``       5                               queue write pointer
``u_queue.u_rd_ptr``       5                               queue read pointer
``u_queue.u_level``        6                               queue level
=========================  ==============================  ======================================

Fields are listed from the most significant end.

msf_merge
~~~~~~~~~

The merge takes one cluster a cycle round-robin from ports whose head is a
cluster of an open crossing. A close marker at a port head moves into that
port's pending-marker register when it is free. A port has reached crossing
k when its pending marker holds k or a later crossing, or when it reports k
drained. When every port has reached k, the markers of k are cleared and the
close of k is issued on the same cycle as any cluster, so a close costs no
vote cycle. The drained report lets k close while clusters of later
crossings still stand ahead of its marker, which they do whenever the front
end sends them early. The marker of k then reaches the head of its queue
after the close and is popped as a stale entry. The merge looks up the
drained bit of each port for the crossing that is next after the current
cycle, from the ports' report of the current cycle, and registers it in
``u_drained``. A crossing stays drained until eight crossings after its
marker, so the lookup one cycle behind the queues never reports a crossing
that is not drained. A marker that reaches a head in the cycle that closes
its crossing is popped without entering the pending register. A port whose marker of k was dropped for bad parity therefore
closes k with its marker of k + 1. Because a pending marker always belongs to
an open crossing, the close needs only the pending valid bits. The markers
that a close retires are found in parallel with the decision, by comparing
each pending crossing with k and with the deadline crossing. Every close,
step of the closed-through number and forced-close report follows one
decision signal, ``u_merge.close_now``. Forcing it low holds every close back
and leaves the merge as a merge that stops closing would be, which is how the
testbench makes a crossing without a close for the watchdog. A port with a
pending marker may go on issuing the clusters behind it, but a cluster is
issued only while its crossing is at most eight past the closed-through
number, so it never reaches the accumulator or collector bank of a crossing
that is still open, and never in the cycle that closes that bank. Ports that
have not yet reached the next crossing are served first, because their
clusters hold back the oldest close. In phase 8 of crossing k + 9 the merge force-closes k unless it
has closed, so the forced close is in its output register in cycle 90. The
forced-close decision and the deadline crossing k are registered in phase 7
(``u_deadline``) from ``seq`` and the closed-through number that phase 8 will
hold, so neither ``seq`` nor ``phase`` reaches ``head_pop`` in the same
cycle. This relies on the timer holding ``seq`` from phase 7 to phase 8. It keeps the closed-through number, starting at ``first_live -
1``. An entry of a closed crossing at a port head is popped at once and a
cluster so popped is reported as a queue drop. Every head entry that fails
its parity check is popped in the cycle it is found, and
``parity_drop_count`` gives their number. ``vote_stall`` high in cycle t leaves the output
register of cycle t + 1 without a cluster. All outputs are registers.

With ``resync_load`` high in phase 8 of R - 1 the merge takes ``seq`` (R - 1)
as its closed-through number, clears the pending markers and leaves its output
register empty in phase 0 of R. Whatever it pops in that cycle is discarded
unreported, so neither a queue drop nor a forced close of a discarded crossing
is counted.

Every register of the merge except the head registers is voted. The output
register is voted as a whole, because its cluster, close and drop each carry
a valid bit and a crossing that would otherwise move an operation into
another crossing. Widths are for the large build, with the small build in
parentheses, and fields are listed from the most significant end.

=====================================  ========  ==============================================
Instance (under ``msf_top``)           Width     Fields
=====================================  ========  ==============================================
``u_merge.u_closed_through``           8         closed-through number, reset to 63
``u_merge.u_pend``                     36 (18)   pending-marker valid bits (P), then the
                                                 crossing of each port (P x 8)
``u_merge.u_robin``                    4 (2)     cluster and drop round-robin pointers
``u_merge.u_output``                   47 (45)   cluster valid, crossing, bank, layer
                                                 (``LAYER_W``), centroid (``CENT_W``), close
                                                 valid, close crossing, queue drop valid,
                                                 queue drop crossing, forced close, parity
                                                 drop count (3)
``u_merge.u_init_busy``                1         copy of ``init_busy``, reset to 1
``u_merge.u_resync_load``              1         copy of ``resync_load``
``u_merge.u_drained``                  4 (2)     drained bit of each port for the next
                                                 crossing
``u_merge.u_deadline``                 9         forced close due in the next cycle, then
                                                 its crossing (8)
=====================================  ========  ==============================================

The merge holds the head register of every port queue (``head_entry_reg``,
P x ``ENTRY_W``), which is neither reset nor voted. The entry parity of each
head is checked here and belongs to the port queue
(``g_port[p].u_intake_port.u_queue.mem``, bits ``[CENT_W+11:CENT_W+1]`` of an
entry).

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``head_valid``           in   P
``follow_entry``         in   P x ENTRY_W     loaded into the head register
``head_pop``             out  P
``marker_drained``       in   P x 16          from the ports
``phase``                in   4
``seq``                  in   8
``first_live``           in   8
``init_busy_early``      in   1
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
``parity_drop_count``    out  3               entries dropped on a parity error
``resync_load_early``    in   1               phase 7 of R - 1
``vote_mismatch_count``  out  4               register, voted registers corrected, to
                                              ``VOTES_MERGE``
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
operation on the same word at distances one and two.

Each lane has four stages, and an offer leaves four cycles after the merge
output register that carried its cluster.

=========  ======================================================================
Stage      Work
=========  ======================================================================
Select     takes the merge output, selects the offset codeword of the cluster's
           bank and layer and corrects it
Read       subtracts the offset from the centroid, forms the bin and the range
           check and reads the RAM word, or the visit address for a sweep
Modify     takes the newest copy of the word and updates the voted cell or
           clears the cells of a sweep
Write      writes the word and compares the layers of the voted cell with the
           threshold
=========  ======================================================================

The offset is registered between its decode and the subtract, so the SECDED
correction and the 14-bit subtract never share a cycle. The read address is a
wire of the read stage, and the modify stage takes its address from the same
wire, so the RAM read and the write that follows always name one word.

A sweep clears, in every cell of a visited word, the cells of crossings that
are not open (the open crossings are those after the voter's closed-through
number, up to 16 ahead). It runs in cycles without a cluster. A credit counter
gains one every four cycles, up to 64, and each sweep operation spends one.
At a credit of 64 the voter raises ``vote_stall`` and sweeps in the freed
cycle. So every word is visited at least once every 768 cycles, inside the
limit of 1,024. The sweep does not run in the cycle that raises the stall, so
the freed cycle still finds the credit at 64 and a vote cycle is given up only
at the limit (DR-3). During initialization every word of every lane is written
to zero.

A sweep that fails a stage check in one lane is dropped there like any other
operation, and it is then repeated in every lane (DR-26). Each lane reports
the stages whose check failed in the cycle (``stage_drop``), and the voter
ORs the reports of all lanes into ``u_sweep_repeat`` beside a history of the
sweeps it issued in the last four cycles. When a failed stage held a sweep,
the visit address steps back over that sweep and every sweep issued after it,
and the sweep runs on from there. The voter decides from its own history
whether the operation was a sweep, because the failed field can be the
lane's kind or visit address. A dropped vote or initialization write is not
repeated. The repeated sweep comes at most five sweeps after the dropped one,
so a word waits at most 133 sweeps between two visits and the gap stays under
800 cycles after any single upset, inside the limit of 1,024. Repeated sweeps
spend credit like any other sweep, so votes keep their priority and the stall
rule is unchanged.

With ``resync_load`` high in phase 8 of R - 1 the voter drops the vote arriving
in that cycle and the votes in its read and modify stages, and it takes ``seq``
(R - 1) as its closed-through number. The write stage completes but offers
nothing, and the close pipeline is emptied, so no offer or close leaves from
phase 0 of R until the first cluster of R. Sweeps in flight complete, and the
later sweeps clear the cells of the discarded crossings.

The control registers, the crossing and close pipelines beside the lanes, the
open tags, the table-error report, the sweep repeat report and each lane's
offer valid bit are voted.
The threshold carried beside the lanes (``u_voter.read_threshold_reg`` to
``write_threshold_reg``) is not, because it only decides the offers of its own
cluster. The group and total registers that carry the lane events and the
voter's own corrections to the counters are voted, because an upset there
would change a counter. Each group register holds group g of eight lanes at
``[7*g +: 7]``. Widths are for the large build, with the small build in
parentheses.

=============================================  ========  ==========================================
Instance (under ``msf_top``)                   Width     Fields, from the most significant end
=============================================  ========  ==========================================
``u_voter.u_visit_addr``                       7 (6)     sweep and initialization address
``u_voter.u_tick``                             2         credit tick
``u_voter.u_credit``                           7         sweep credit
``u_voter.u_vote_stall``                       1         ``vote_stall``
``u_voter.u_closed_through``                   8         closed-through number, reset to 63
``u_voter.u_open_tags``                        64        second open tag of banks 7 to 0, then the
                                                         first open tag of banks 7 to 0
``u_voter.u_seq_pipe``                         32        crossing of the read, modify, write and
                                                         offer stages
``u_voter.u_close_pipe``                       36        close valid of the write, modify and read
                                                         stages, ``m_close_valid``, close crossing
                                                         of the read, modify and write stages,
                                                         ``m_close_seq``
``u_voter.u_table_err``                        9         ``table_err_valid``, ``table_err_seq``
``u_voter.u_group_cell``                       56 (28)   bad cells removed, per group
``u_voter.u_group_pipe``                       56 (28)   failed stage checks, per group
``u_voter.u_group_table``                      56 (28)   lanes whose offset had a double error,
                                                         per group
``u_voter.u_group_vote``                       56 (28)   offer valid registers corrected, per group
``u_voter.u_own_votes``                        5         voted registers of ``msf_voter`` itself
                                                         corrected
``u_voter.u_cell_total``                       10        ``cell_parity_count``
``u_voter.u_pipe_total``                       10        ``pipe_parity_count``
``u_voter.u_table_total``                      10        ``table_err_count``
``u_voter.u_vote_total``                       10        ``vote_mismatch_count``
``u_voter.u_sweep_repeat``                     7         failed checks of the write, modify and read
                                                         stages in any lane, sweeps issued four to
                                                         one cycles before
``u_voter.gen_lane[s].u_lane.u_offer_valid``   1         offer valid of lane s
``u_voter.u_control``                          3         ``init_busy``, ``resync_load``, sweep
                                                         allowed in this cycle, reset to 100
``u_voter.gen_group[g].u_lane_control``        10 (9)    the three bits of ``u_control`` and the
                                                         visit address for lanes 8g to 8g + 7,
                                                         reset to 100 and address 0
=============================================  ========  ==========================================

In each lane every pipeline stage has one parity bit over its crossing, bank,
address and write-enable fields, which is checked in that stage. An operation
that fails a check is dropped there and counted in ``PIPE_PARITY_DROPS``, and
the parity of the next stage is generated again from the fields that remain,
so a dropped operation is counted once. The check is made whether or not the
stage holds an operation, so an upset that raises a valid bit is dropped and
counted like any other. The lane counts are summed over groups of eight lanes
in one register and over the groups in the next. The registers below are under
``u_voter.gen_lane[s].u_lane``.

======================  ==============================================================
Stage parity register   Fields it covers
======================  ==============================================================
``read_parity_reg``     ``read_valid_reg``, ``read_kind_reg``, ``read_bank_reg``,
                        ``read_tag_reg``, ``read_visit_reg``
``modify_parity_reg``   ``modify_valid_reg``, ``modify_kind_reg``, ``modify_addr_reg``,
                        ``modify_bank_reg``, ``modify_tag_reg``,
                        ``modify_forward_write_reg``, ``modify_forward_hold_reg``
``write_parity_reg``    ``write_valid_reg``, ``write_kind_reg``, ``write_addr_reg``,
                        ``write_bank_reg``
======================  ==============================================================

The read address and the RAM write enable are wires. The read address is fed
by ``read_visit_reg`` for a sweep or initialization and by
``read_centroid_reg`` and ``read_offset_reg`` for a vote, and the write
enable by ``write_valid_reg``. The centroid, offset and layer of a vote are not
checked. They only choose the word and the layer bit of the vote's own cell,
and the modify and write stages take the address the RAM read used, so an
upset there moves one vote within its own crossing. The cells in
``gen_lane[s].u_lane.u_ram.mem`` are covered by their tag and parity, and a
write carries the word data (``write_data_reg``, ``hold_data_reg``) unchecked,
because the cell parity covers it. A resync drops a vote in the read or
modify stage by clearing the valid bit of the next stage, whose parity is
generated with it.

A vote that leaves its cell with at least ``threshold`` distinct layers is
offered. All offers of one cycle belong to the cluster of that cycle, so they
share one sequence number. The close leaves the voter in the same cycle as the
offers of the cluster it came with.

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``init_busy_early``      in   1
``first_live``           in   8
``s_clu_*``              in   —               merge output
``s_close_valid``        in   1
``s_close_seq``          in   8
``vote_stall``           out  1               register
``offsets``              in   —               codewords, as from ``msf_config``
``threshold``            in   2 x 4
``m_offer_valid``        out  NS
``m_offer_seq``          out  8
``m_offer_bin``          out  NS x BIN_W
``m_offer_mask``         out  NS x L
``m_offer_count``        out  NS x 3
``m_close_valid``        out  1
``m_close_seq``          out  8
``pipe_parity_count``    out  10              register, operations dropped on a failed
                                              stage check, two cycles after the check
``cell_parity_count``    out  10              register, bad cells removed by the writes
                                              of the cycle two cycles before
``table_err_valid``      out  1               register: a selected offset of the
                                              cluster had a double error, two cycles
                                              after the cluster
``table_err_seq``        out  8               crossing of that cluster
``table_err_count``      out  10              register, lanes whose offset had a double
                                              error, to ``ECC_UNCORRECTABLE``
``resync_load_early``    in   1               phase 7 of R - 1
``seq``                  in   8               timer
``vote_mismatch_count``  out  10              register, voted registers corrected, to
                                              ``VOTES_VOTER``
=======================  ===  ==============  ==========================================

msf_hitbuf
~~~~~~~~~~

Sixteen crossing banks (``seq[3:0]``) of ``HB_SLOTS`` slots per layer hold
the centroids of the merged clusters in arrival order. The fill counts of a
bank are cleared in phase 0 of its crossing. A read returns every slot of
every layer of one crossing, registered, one cycle after ``rd_seq``.

With ``resync_load`` high in phase 8 of R - 1 the cluster in the merge output
belongs to a discarded crossing, so it is neither stored nor reported as an
overflow. The bank of every crossing from R on is cleared in its own phase 0.
The fill
counts are not voted, because each belongs to one crossing and is cleared at
its start, so an upset there corrupts only that crossing. The overflow report
is voted, because its crossing chooses the frame that is flagged.

============================  =====  ==========================================
Instance (under ``msf_top``)  Width  Fields, from the most significant end
============================  =====  ==========================================
``u_hitbuf.u_overflow``       9      ``ovf_valid``, ``ovf_seq``
``u_hitbuf.u_resync_load``    1      copy of ``resync_load``
============================  =====  ==========================================

The fill counts (``u_hitbuf.g_layer[l].fill_reg``) and the centroids
(``u_hitbuf.g_layer[l].g_slot[j].centroid_mem``) are not checked.

=======================  ===  ======================  ==================================
Signal                   Dir  W                       Meaning
=======================  ===  ======================  ==================================
``resync_load_early``    in   1                       phase 7 of R - 1
``xing_start``, ``seq``  in   1, 8
``s_clu_*``              in   —                       merge output (valid, seq, layer,
                                                      centroid)
``rd_seq``               in   8
``rd_valid``             out  L x HB_SLOTS            item ``l*HB_SLOTS + j``
``rd_centroid``          out  L x HB_SLOTS x CENT_W
``ovf_valid``            out  1
``ovf_seq``              out  8
``vote_mismatch_count``  out  1                       register, voted registers
                                                      corrected, added into
                                                      ``VOTES_VOTER``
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

With ``resync_load`` high in phase 8 of R - 1 the collector drops the offers
and the close arriving in that cycle, frees every slot of every lane, clears
the valid bit of every engine stage and forgets every result buffer entry.
Results of crossings before R are therefore never returned, and no overflow
of a discarded crossing is reported.

The close and its crossing are registered once in the collector and voted
for the snapshot. The resync, the close, the bank of the close and the bank
of the offers are registered again, voted, in one copy per group of eight
lanes, and every lane of the group uses that copy. No lane holds a bank
number of its own, because a wrong bank in one lane would free or fill the
slots of another crossing. The crossing and valid bit beside the snapshot and beside
every registered level of the engine are voted, because they choose the result
entry and its tag. The overflow report is voted, because its crossing picks the
frame that is flagged. Widths are the same in both builds, and the engine has
log2(NS) - 1 registered levels (5 in the large build, 4 in the small build).

========================================================================  =====  =========================================
Instance (under ``msf_top``)                                              Width  Fields, from the most significant end
========================================================================  =====  =========================================
``u_collector.u_close``                                                   9      close valid, close crossing
``u_collector.u_snap``                                                    9      snapshot valid, crossing
``u_collector.u_rank_engine.u_list_crossing``                             9      lane-list valid, crossing
``u_collector.u_rank_engine.gen_level[l].gen_register.u_level_crossing``  9      valid, crossing of merge level l
``u_collector.u_tag_valid``                                               8      one valid bit per result entry
``u_collector.u_tag_seq``                                                 64     crossing held by each entry (8 x 8)
``u_collector.u_overflow``                                                9      ``cand_ovf_valid``, ``cand_ovf_seq``
``u_collector.u_resync_load``                                             1      copy of ``resync_load``
``u_collector.gen_lane_group[g].u_lane_control``                          8      ``resync_load``, close valid, close
                                                                                 bank, bank of the offers
                                                                                 (``s_offer_seq[2:0]``), for lanes 8g to
                                                                                 8g + 7
========================================================================  =====  =========================================

The slot valid bits and contents, the registered offers of each lane, the
snapshot keys and the keys in the engine are not voted. Each slot belongs to
the crossing of its bank and is freed by that crossing's close, which always
comes, normally or forced, so an upset there corrupts at most that crossing.
The engine holds no queue, because it accepts a snapshot in every cycle.

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``resync_load_early``    in   1               phase 7 of R - 1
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
``vote_mismatch_count``  out  2               register, voted registers corrected, to
                                              ``VOTES_COLLECTOR``
=======================  ===  ==============  ==========================================

msf_fitter
~~~~~~~~~~

In phase 4 of crossing n + 11 (cycle 103) the fitter addresses the collector
and the hit buffer with n. From cycle 104 it takes one candidate a cycle. For
each it selects the offsets of all layers for the candidate's slope and bank,
chooses the nearest hit per layer within the road with comparators over all
slots, forms the sums, reads the coefficients of the chosen mask and applies
the fit arithmetic of the interface specification in a multiplier pipeline.
Segments are appended to the result in candidate order, and the result of n
is presented in phase 5 of crossing n + 13 (cycle 122), with ``m_fit_seq``
taken from the timer as ``seq`` - 13. The last segment of the large build
reaches the result in phase 3, so the pipeline has one cycle to spare.
Presenting the result at a fixed phase keeps an upset in the pipeline valid or
sideband bits from suppressing a result or moving it to another crossing.

In phase 5 of n + 11 the fitter also notes whether n has closed, which holds
when the merge's ``closed_through`` is 0 to 11 crossings past n. A crossing
that is still open then has missed its forced close at cycle 90. It gets no
result at all, so the framer reports its frame slot to the watchdog. The flags
of n and n + 1 are kept in the voted read state, because the result of n
leaves after the read of n + 1. A merge that stops closing for more than 244
crossings wraps that distance, and empty results for the open crossings
resume. The watchdog, if enabled, has resynced long before.

The datapath is split over four modules below ``msf_fitter``, which keeps the
read and issue control, the sums, the rounding, the chi-square sum, the grading
and the result.

======================  =====================================================
Module                  Stages
======================  =====================================================
``msf_fit_road``        offsets of the candidate's slope, road centres, one
                        ``msf_fit_select`` per layer, hit values and weighted
                        values (``u_road``)
``msf_fit_select``      nearest hit of one layer in its road
                        (``u_road.g_layer[l].u_select``)
``msf_fit_arith``       one coefficient product pair (``u_arith_slope``,
                        ``u_arith_inter``)
``msf_fit_residual``    residual of every layer, clamp and square
                        (``u_residual``)
======================  =====================================================

Every pipeline stage holds at most two wide carry propagate adds in series.
The per-layer sums of values, weighted values and squared residuals (up to
eight terms) and the five-term digit sums of ``msf_fit_arith`` go through
carry-save compressors and a single carry propagate add. The two remaining
product stages add one shifted digit each, which leaves 51 and 37 bits of
carry propagation.

A warm-up count restarts at reset and at a resync. The fitter reads live
candidates once it has counted 11 crossings and presents results once it has
counted 13, so no result leaves for a crossing before the first live one.
With ``resync_load`` the fitter also empties its candidate queue and the valid
bits of its pipeline and clears the result being gathered.

The voted registers are ``u_read`` (16 bits: warm-up count 4, live read 1,
read crossing 8, read bank 1, closed flags 2), ``u_queue_left`` (3,
candidates left to issue) and ``u_resync_load`` (1, copy of
``resync_load``). The candidate queue contents, the pipeline and the result being
gathered belong to one crossing and are not voted.

=======================  ===  ================  ==========================================
Signal                   Dir  W                 Meaning
=======================  ===  ================  ==========================================
``phase``, ``seq``       in   4, 8              timer
``xing_bank``            in   16                config
``closed_through``       in   8                 merge
``cand_rd_seq``          out  8
``cand_*``               in   —                 collector
``hb_rd_seq``            out  8
``hb_rd_*``              in   —                 hit buffer
``coef_rd_valid``        out  1
``coef_rd_bank``         out  1
``coef_rd_mask``         out  L
``coef_rd_data``         in   120
``coef_rd_err``          in   1                 with ``coef_rd_data``
``offsets``              in   —                 codewords, as from ``msf_config``
``z_pos``                in   2 x L x 8
``road_width``           in   2 x 8
``min_layers``           in   2 x 4
``qual_layers``          in   2 x 4
``qual_chi2``            in   2 x 8
``m_fit_valid``          out  1
``m_fit_seq``            out  8
``m_fit_count``          out  3
``m_fit_segments``       out  K x SEG_W      s  egment i at ``[i*SEG_W +: SEG_W]``
``resync_load_early``    in   1                 phase 7 of R - 1
``table_err_valid``      out  1                 register: an offset or the coefficient
                                                set of a candidate had a double error,
                                                four cycles after the candidate is taken
``table_err_seq``        out  8                 crossing of that candidate
``vote_mismatch_count``  out  2                 register, voted registers corrected, to
                                                ``VOTES_FITTER``
=======================  ===  ================  ==========================================

msf_framer
~~~~~~~~~~

The framer keeps, per crossing (``seq[3:0]``), the BCID, the flags and the
cluster count, cleared in phase 0 of the crossing, and the fit result in a
4-entry buffer. In phase 0 of crossing m it starts the frame of m - 14. The
frame is an alignment frame while initialization runs and for the 14
crossings after it ends. The CRC is computed over the assembled frame before
the first word leaves. The table-error reports of all P + 2 sources and the
calibration report each set their flag in the crossing they name, when that
crossing's frame is still to be built.

In phase 0 the framer raises ``slot_missing_valid`` for one cycle when the
frame starting then is not an alignment frame and no fit result of its
crossing had reached the buffer when the frame was built in phase 7. That
frame is sent with a segment count of zero and the flags and status of its
crossing.

With ``resync_load`` high in phase 8 of R - 1 the framer reloads its alignment
count with 14 and empties the fit buffer. The next frame was already built in
phase 7, so the word sent in phase 0 of R is taken from the alignment pattern
directly, and the frames sent in crossings R to R + 13 are alignment frames. The
crossing table needs no action, because each entry is cleared when its
crossing starts.

The voted registers are ``u_align`` (5 bits: alignment frame 1, alignment
count 4), ``u_fit_valid`` (4), ``u_fit_seq`` (4 x 8, the crossing held by
each fit entry), ``u_init_busy`` (1, copy of ``init_busy``, reset to 1) and
``u_resync_load`` (1, copy of ``resync_load``). The crossing table, the fit entries' segments and the frame
and link registers are not voted, because each belongs to one crossing.

=======================  ===  ==============  ==========================================
Signal                   Dir  W               Meaning
=======================  ===  ==============  ==========================================
``phase``, ``seq``       in   4, 8            timer
``xing_start``           in   1               timer
``bcid``                 in   12              timer
``init_busy_early``      in   1               timer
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
``table_err_valid``      in   P + 2           ports 0 to P - 1, voter, fitter
``table_err_seq``        in   (P + 2) x 8
``cal_valid``            in   1               sets the CAL flag of ``cal_seq``
``cal_seq``              in   8
``resync_load_early``    in   1               phase 7 of R - 1
``slot_missing_valid``   out  1               register, phase 0
``vote_mismatch_count``  out  2               register, voted registers corrected, to
                                              ``VOTES_FRAMER``
``m_link_data``          out  LINK_W          register
=======================  ===  ==============  ==========================================

msf_counters
~~~~~~~~~~~~

Thirty-three saturating 16-bit counters, index as in ``rtl/msf_defs.vh``. Input
``inc`` gives each counter an increment of ``MSF_CNT_STEP_W`` (10) bits per
cycle, enough for a bad cell in every bank of every lane of the large build
(512). Units report events as counts, and ``msf_counter_events``
(``u_counter_events``, beside ``u_counters`` in ``msf_top``) widens them and
drives ``inc``. Each
counter is its own voted register (``u_counters.gen_counter[i].u_count``, 16
bits), and ``vote_mismatch_count`` (10 bits, registered) gives the number
corrected in a cycle, to ``VOTES_COUNTERS``. ``msf_counter_events`` sums the
unit counts of the ``VOTES_`` counters into a register
(``u_counter_events.vote_total_reg``, not voted) that increments
``VOTE_MISMATCHES`` one cycle later. The sum of the double errors reported
by the scrub, the intake ports, the voter and the fitter is registered the
same way (``u_counter_events.uncorrectable_total_reg``), so
``ECC_UNCORRECTABLE`` also counts one cycle after the report. Without that
register the three adds would fill the whole through-path budget of the
unit's layout. The flat output
``counters`` (index i at ``[16*i +: 16]``) also appears as the wire
``counters`` in ``msf_top``, which tests read directly until the register bus
is reachable from the pins.

msf_fcmd
~~~~~~~~

The decoder registers the port in the voted input register ``u_input``, which
also drops transfers made during initialization. In the cycle after the
transfer it forms the syndrome and parity of the registered codeword, corrects
a single error in a data bit and judges the command. The transfers of crossing
k are therefore judged in phases 1 to 8 of k and in phase 0 of k + 1. A
transfer is the first of its crossing when it was made in phase 0 (judged in
phase 1) or when no earlier one of its crossing was taken. The first command
with no double error and an assigned code is accepted into the pending slot.
In phase 0 of k + 1, once the last transfer of k is judged, the pending slot
moves to the scheduled slot, so the scheduled slot holds the command of
crossing k from phase 1 of k + 1 to phase 0 of k + 2. The actions of the
scheduled command are raised in phase 8 of k + 1, and an orbit mark is checked
against ``bcid`` in phase 0 of k + 2.

The calibration delay is read in phase 8 of k + 1. A delay of zero pulses in
phase 0 of k + 2. Otherwise the pulse waits with a count of the remaining
crossing starts, and a pulse that falls due in the same phase 0 as a new
command with a delay of zero is sent once. ``apply_receive`` is not
registered. It leaves in the cycle the apply is judged, one cycle after the
transfer, because ``msf_config`` books an apply to the crossing in which it
arrives. The counter events leave as registered pulses, ``corrected_valid``
and a decode drop two cycles after the transfer and the others one cycle after
their cause. ``dropped_count`` is 2 in a cycle in which a decode drop and a
calibration drop meet.

=======================  ===  ====  =============================================
Signal                   Dir  W     Meaning
=======================  ===  ====  =============================================
``s_fcmd_valid``         in   1     top-level port
``s_fcmd_data``          in   8     top-level port
``phase``                in   4     timer
``xing_start``           in   1     timer
``seq``                  in   8     timer
``bcid``                 in   12    timer
``init_busy_early``      in   1     timer
``cal_delay``            in   8     from ``msf_config``
``bcr_load``             out  1     register, phase 8
``apply_receive``        out  1     decode stage, cycle after the transfer
``apply_load``           out  1     register, phase 8
``fcmd_resync_load``     out  1     register, phase 8, counts ``RESYNCS``
``fcmd_resync_early``    out  1     phase 7, ``fcmd_resync_load`` of the next cycle
``cal_pulse``            out  1     register, the top-level pin
``cal_valid``            out  1     register, equal to ``cal_pulse``
``cal_seq``              out  8     register, crossing of the pulse
``corrected_valid``      out  1     counts ``FCMD_CORRECTED``
``dropped_count``        out  2     counts ``FCMD_DROPPED``
``orbit_valid``          out  1     counts ``ORBITS``, phase 1
``orbit_error_valid``    out  1     counts ``ORBIT_ERRORS``, phase 1
``vote_mismatch_count``  out  4     register, voted registers corrected, to
                                    ``VOTES_FCMD``
=======================  ===  ====  =============================================

Every register of the decoder is voted, including the input, event and output
registers, because a spurious action would discard or move many crossings. Only
the registered ``vote_mismatch_count`` report is not.

=============================  =====  ==================================================
Instance (under ``msf_top``)   Width  Fields
=============================  =====  ==================================================
``u_fcmd.u_input``             9      transfer valid outside initialization, codeword 8
``u_fcmd.u_taken``             1      a transfer of this crossing was judged
``u_fcmd.u_slots``             10     scheduled valid, scheduled code 4, pending
                                      valid, pending code 4
``u_fcmd.u_action``            5      orbit check, calibration, resync, apply,
                                      crossing reset
``u_fcmd.u_event``             5      orbit error, orbit, calibration drop, decode
                                      drop, corrected
``u_fcmd.u_cal_wait``          9      pulse pending, crossings left 8
``u_fcmd.u_cal_pulse``         1      ``cal_pulse``
``u_fcmd.u_cal_seq``           8      crossing of the pulse
``u_fcmd.u_init_busy``         1      copy of ``init_busy``, reset to 1
=============================  =====  ==================================================

msf_watchdog
~~~~~~~~~~~~

The watchdog follows the lag, the number of crossings from the closed-through
number to the current crossing. Because a margin of up to 255 crossings lets
the lag pass 127, the lag is not taken from the 8-bit difference of ``seq``
and ``closed_through``. It is a 9-bit count that gains one at every crossing
start and loses the advance of ``closed_through`` in each cycle, saturating at
511. During initialization and in the two cycles after a ``resync_load`` it is
loaded from the 8-bit difference instead, because the merge moves
``closed_through`` to R - 1 then, which can be a step of more than 255 after a
long stall. A crossing c - 10 - M is open exactly when the lag in phase 0 of c
exceeds 10 + M, and no separate live check is needed, because the merge never
holds a closed-through number before ``first_live - 1``.

The framer reports a frame without its fit result in phase 0 of the crossing
the frame starts in. The watchdog keeps that report for the check in the next
phase 0, and a ``resync_load`` in between clears it, because the frame's
crossing is then no longer live. A stall found in phase 0 of c raises
``watchdog_resync_load`` in phase 8 of c.

Note that the lag is exact only while ``closed_through`` moves by less than
256 in one cycle outside a resync. A merge that holds its closed-through number
for more than 511 crossings while the watchdog is disabled leaves a saturated
lag, which still reports a stall once the watchdog is enabled.

=========================  ===  ====  =============================================
Signal                     Dir  W     Meaning
=========================  ===  ====  =============================================
``phase``                  in   4     timer
``xing_start``             in   1     timer
``seq``                    in   8     timer
``init_busy_early``        in   1     timer
``closed_through``         in   8     from the merge
``slot_missing_valid``     in   1     from the framer, phase 0
``resync_load_early``      in   1     phase 7, resync of either source
``watchdog_margin``        in   8     from ``msf_config``, 0 disables
``watchdog_resync_load``   out  1     register, phase 8, counts
                                      ``WATCHDOG_RESYNCS``
``watchdog_resync_early``  out  1     phase 7, ``watchdog_resync_load`` of the
                                      next cycle
``vote_mismatch_count``    out  3     register, voted registers corrected, added to
                                      the decoder's count in ``VOTES_FCMD``
=========================  ===  ====  =============================================

Every register of the watchdog is voted, except the registered
``vote_mismatch_count`` report.

=============================  =====  ==================================================
Instance (under ``msf_top``)   Width  Fields
=============================  =====  ==================================================
``u_watchdog.u_lag``           9      lag in crossings, reset to 1
``u_watchdog.u_closed_prev``   8      ``closed_through`` of the last cycle
``u_watchdog.u_rebase``        2      resync two cycles ago, resync in the last cycle
``u_watchdog.u_stall``         2      stall found, frame report kept
``u_watchdog.u_resync``        1      ``watchdog_resync_load``
``u_watchdog.u_init_busy``     1      copy of ``init_busy``, reset to 1
``u_watchdog.u_resync_load``   1      copy of ``resync_load``
=============================  =====  ==================================================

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

==========================  ===  ====  =============================================
Signal                      Dir  W     Meaning
==========================  ===  ====  =============================================
``bcr_load``                out  1     ``msf_fcmd`` to the timer, phase 8
``apply_receive``           out  1     ``msf_fcmd`` to ``msf_config``, one cycle after
                                       the transfer of a correct or corrected apply
``apply_load``              out  1     ``msf_fcmd`` to ``msf_config``, phase 8
``fcmd_resync_load``        out  1     ``msf_fcmd``, phase 8
``fcmd_resync_early``       out  1     ``msf_fcmd``, phase 7, ``fcmd_resync_load``
                                       of the next cycle
``watchdog_resync_load``    out  1     ``msf_watchdog``, phase 8
``watchdog_resync_early``   out  1     ``msf_watchdog``, phase 7,
                                       ``watchdog_resync_load`` of the next cycle
``resync_load``             —    1     OR of the two registers in ``msf_top``, to
                                       the timer, intake ports and configuration
``resync_load_early``       —    1     OR of the two early signals in ``msf_top``,
                                       to the merge, voter, hit buffer, collector,
                                       fitter, framer and watchdog
``cal_valid``               out  1     ``msf_fcmd`` to the framer, phase 0 of the
                                       pulsed crossing
``cal_seq``                 out  8     its crossing
``slot_missing_valid``      out  1     framer to watchdog, phase 0: the frame
                                       started now is for a live crossing with no
                                       fit result
==========================  ===  ====  =============================================

A unit that sees ``resync_load`` removes, by the start of the next crossing
R, everything it holds of crossings before R that could still reach a later
unit or a frame. The timer sets ``first_live`` to R and clears the live bit of
every history entry. The intake ports empty their pipelines, open clusters and
queues. The merge sets its closed-through number to R - 1 and clears its
pending markers. The voter drops the operations in its pipeline and takes the
closed-through number R - 1, so its sweep clears the cells of the discarded
crossings. The hit buffer drops the cluster in the merge output. The
collector frees every slot and drops the snapshots in its engine. The framer sends alignment frames in crossings R to R + 13.
``msf_config`` ends a running drain. None of these removals is counted.

Fan-out copies
~~~~~~~~~~~~~~

A single flop that drives ``init_busy`` or ``resync_load`` to every unit would
be the worst path of the block once wires are placed, so the units after the
intake keep their own voted copies instead. The timer knows one cycle ahead
that initialization ends, and the decoder and the watchdog decide a resync in
phase 7, so each source also sends the value that its register takes in the
next cycle. A copy is an ``msf_tmr_reg`` loaded with that early value in
every cycle and placed beside its loads, so it holds exactly the value of
the central signal in the same cycle, and every timing seen at the ports and
registers is unchanged. The timer, the intake ports, the configuration unit
and the I2C target still read the central signals.

The voter and the collector go one step further and keep one copy per group
of eight lanes, because one flop per unit would still drive every lane. The
voter's group copy holds ``init_busy``, ``resync_load``, the sweep decision
and the visit address, and the collector's holds ``resync_load``, the
registered close and the bank of the offers. The voter decides in the cycle
before whether the sweep may run in the next one (credit left, no stall, no
initialization), so that a lane's operation kind depends only on its group
copy and ``s_clu_valid``.

=================  ====================================  ==========================================
Unit               Copies of ``init_busy``               Copies of ``resync_load``
=================  ====================================  ==========================================
``msf_fcmd``       ``u_init_busy``                       none
``msf_watchdog``   ``u_init_busy``                       ``u_resync_load``
``msf_merge``      ``u_init_busy``                       ``u_resync_load``
``msf_voter``      ``u_control``,                        ``u_control``,
                   ``gen_group[g].u_lane_control``       ``gen_group[g].u_lane_control``
``msf_hitbuf``     none                                  ``u_resync_load``
``msf_collector``  none                                  ``u_resync_load``,
                                                         ``gen_lane_group[g].u_lane_control``
``msf_fitter``     none                                  ``u_resync_load``
``msf_framer``     ``u_init_busy``                       ``u_resync_load``
=================  ====================================  ==========================================

In the unit sections below, ``init_busy`` and ``resync_load`` name the unit's
own copy.

Protection
----------

Persistent control state is held in ``msf_tmr_reg``: three copies, each its
own ``msf_tmr_copy`` instance, a bitwise majority and a writeback in every
cycle in which the register is not loaded, so a single upset is gone one cycle
after it happened. ``syn/keep_units.tcl`` keeps ``msf_tmr_copy`` in hierarchy
because the three copies share clock, reset and next value and would otherwise
be merged into one flop. Each unit counts the ``mismatch`` outputs of its
voted registers that are set in a cycle with ``msf_count_ones`` and registers
the sum as ``vote_mismatch_count``, which ``msf_counter_events`` routes to
the unit's ``VOTES_`` counter. Two registers corrected in one cycle therefore
count two. ``msf_counter_events`` adds the counts of the intake ports, adds the
hit buffer's count to the voter's and the watchdog's to the decoder's.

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
even. A syndrome with odd parity is a single error when it names a position of
the codeword or has one bit set, because a check bit can sit past the last data
position. That happens for the 10-bit offsets of the reduced build, whose
fifth check bit covers no data. Backdoor deposits into the table arrays must
write valid codewords.

Every datapath read decodes the codeword it reads. Mask words are decoded in
``msf_config_tables`` before the bits are selected, and coefficient sets before
``coef_rd_data``. The ``offsets`` bus carries codewords, and each voter lane
and the fitter decode an offset after selecting it. A double error sets
``table_err_valid`` with the crossing of the read. The framer takes the
table-error reports of the P intake ports, the voter and the fitter on
``table_err_valid[P+1:0]`` and ``table_err_seq[(P+2)*8-1:0]``, in that order.

The scrub reads one word of each table per cycle in which the table's reader
leaves the port free, decodes it and writes back a corrected word. It never
takes a cycle from a datapath read, a register access or the bank copy.
``SCRUB`` bit 0 enables it. The flop tables have a read path of their own for
the scrub, which reads in every cycle without a write to its table and writes
back in the next cycle. The coefficient scrub reads in cycles without a
fitter read, a register read, a table write or a running copy, and writes back
two cycles later. Its own write-back does not hold off a read, because the
read is always of the next word. A write to the table between the read and the write-back
drops the write-back, and the scrub reads that word again. Only a word with a
single error is written back and counted in ``ECC_CORRECTED``. A word with a
double error is left as it is and counted in ``ECC_UNCORRECTABLE`` on every
pass. One mask scrub pointer walks both strip tables, the even-strip and the
odd-strip word of each index in turn. The pass times below assume no register writes. The copy pauses the
coefficient scrub for up to 520 cycles.

=================  ==============  =====================  =====================
Table              Words           Large build            Small build
=================  ==============  =====================  =====================
Strip masks        2 x L x S/32    256 cycles             64 cycles
Offsets            2 x L x NS      1,024 cycles           256 cycles
Coefficients       2 x 2^L         922 cycles (5 in 9     42 cycles (7 in 9
                                   cycles free)           cycles free)
=================  ==============  =====================  =====================

The ECC-protected arrays are the following.

=======================================  ========================  =======================
Array (backdoor path under ``msf_top``)  Codeword                  Words (large, small)
=======================================  ========================  =======================
``u_config.u_tables.mask_even_mem``      39 bits (32 + 7)          128, 32
``u_config.u_tables.mask_odd_mem``       39 bits (32 + 7)          128, 32
``u_config.u_tables.offset_mem``         ``OFFSET_W`` + 6 bits     1,024, 256
``u_config.u_coef.u_coef_ram.mem``       128 bits (120 + 8)        512, 32
=======================================  ========================  =======================

The voted registers of ``msf_config`` and ``msf_counters`` are the following,
each an ``msf_tmr_reg`` instance. Widths are for the large build, with the
small build in parentheses where it differs. Fields are listed from the most
significant end.

============================================  ========  ==================================================
Instance (under ``msf_top``)                  Width     Fields
============================================  ========  ==================================================
``u_config.u_request``                        26        write, read, address, data of the bus request
``u_config.u_post``                           25        posted write valid, address, data
``u_config.u_registers.u_z_pos``              128 (64)  ``z_pos`` of both banks
``u_config.u_registers.u_threshold``          8         ``threshold``
``u_config.u_registers.u_cluster_width``      8         ``cluster_width``
``u_config.u_registers.u_road_width``         16        ``road_width``
``u_config.u_registers.u_min_layers``         8         ``min_layers``
``u_config.u_registers.u_qual_layers``        8         ``qual_layers``
``u_config.u_registers.u_qual_chi2``          16        ``qual_chi2``
``u_config.u_registers.u_orbit_length``       12        ``ORBIT_LENGTH``
``u_config.u_registers.u_bcr_value``          12        ``BCR_VALUE``
``u_config.u_registers.u_cal_delay``          8         ``CAL_DELAY``
``u_config.u_registers.u_watchdog``           8         ``WATCHDOG``
``u_config.u_registers.u_scrub``              1         ``SCRUB``
``u_config.u_registers.u_refused``            2         ``ORBIT_REFUSED``, ``APPLY_REFUSED``
``u_config.u_registers.u_stages``             16        staged low bytes of ``ORBIT_LENGTH``,
                                                        ``BCR_VALUE``
``u_config.u_registers.u_coef_stage``         112       ``COEF`` bytes 0 to 13
``u_config.u_register_read.u_read``           43 (39)   read state, reply kind, byte, coefficient
                                                        address, held value, read data, done
``u_config.u_register_read.u_capture``        120       read capture
``u_config.u_epoch_control.u_epoch``          22        live bank, epoch, apply received, apply
                                                        armed, first of epoch, drain, drain cycles
                                                        left, copy, copy start
``u_config.u_epoch_control.u_xing_table``     96        ``xing_bank``, ``xing_epoch``,
                                                        ``xing_epoch_first``
``u_config.u_report``                         8         apply accepted, apply refused,
                                                        ``ecc_corrected``, ``ecc_uncorrectable``
``u_config.u_tables.u_mask_scrub_ptr``        8 (6)     mask scrub word, odd-strip table
``u_config.u_tables.u_mask_scrub_stage``      9 (7)     mask scrub valid, word, odd-strip table
``u_config.u_tables.u_offset_scrub_ptr``      10 (8)    offset scrub pointer
``u_config.u_tables.u_offset_scrub_stage``    11 (9)    offset scrub valid, word
``u_config.u_tables.u_mask_pending``          72 (70)   pending mask write valid, word, even-strip
                                                        data, odd-strip data
``u_config.u_tables.u_offset_pending``        24 (21)   pending offset write valid, item, data
``u_config.u_coef.u_init``                    10 (6)    initialization done, address
``u_config.u_coef.u_copy``                    27 (15)   copy index, read valid, write valid, read
                                                        mask, write mask
``u_config.u_coef.u_scrub``                   29 (17)   scrub pointer, read valid, read word,
                                                        write-back valid, write-back word
``u_counters.gen_counter[i].u_count``         16        counter i
============================================  ========  ==================================================

The codewords held between a table read and its write (the scrub words and
the copied coefficient word) and the mask read outputs are not voted, because
an upset there is caught by the code or touches one crossing.

Formal proofs use a third parameter set: 4 layers of 32 strips, 2 ports, 4
slopes, 8 intercepts, 2 segments and a 16-bit link word.

Size and timing
---------------

The table below is the large build as synthesized by ``make synth`` (Yosys
and OpenROAD on ASAP7, 360 MHz with the clock uncertainty of Port
constraints, slow corner before placement), on the RTL before the merge
change of this revision. The plan's column is the flop arrays that the
architecture counts in its estimate of about 52,000 flops.

=================  ==========  ========  ======  =========================================
Unit               Cells       Flops     Macros  Flop arrays in the plan
=================  ==========  ========  ======  =========================================
``msf_collector``  289,226     31,682    0       candidate slots, 19,456
``msf_config``     354,774     32,476    8       offsets and masks, 21,504 without check
                                                 bits (29,440 with them)
``msf_voter``      213,685     25,651    128     none
``msf_hitbuf``     80,577      13,664    0       hit buffer, 13,312
``msf_fitter``     76,069      4,464     0       none
``msf_intake``     54,336      7,112     0       none (4 ports)
``msf_framer``     12,306      1,901     0       none
``msf_counters``   7,901       1,590     0       none
other units        8,925       1,380     0       none
total              1,097,799   119,920   136     54,272
=================  ==========  ========  ======  =========================================

The voter is the one unit far above its share. Each of its 64 lanes holds
its 128-bit accumulator word twice (the write register and the hold register
for forwarding at distance two), 16,384 flops in all, which the plan did not
count. The collector holds the snapshot keys and the rank engine beside its
slots. Voting and the SECDED check bits of the offsets and masks add the
rest. Each voter lane carries its own copy of the operation's kind, bank,
tag, layer, centroid and sweep address through its stages, about 48 bits a
lane and 3,072 flops in all, because the stage parity of each lane covers
its own copy and a failed check drops the operation in that lane only.

The worst setup slack is +525 ps over 130,170 endpoints, with none failing.
The worst paths run from the epoch register to the configuration unit's
register read (46 logic levels). Every other unit has more than 800 ps of
slack. The small build, as synthesized by ``make synth-small``, has 444,754
cells and 55,854 flops. Its worst setup slack is +663 ps over 59,533
endpoints, and its worst paths also end in the configuration unit's register
read (43 logic levels). Placement, clock tree and routing have not been run on a whole
build, so wire delay and the buffering of fan-outs are not in the figures.

Port constraints
~~~~~~~~~~~~~~~~

``syn/constraints.sdc`` serves ``make synth`` and ``make pnr``, for
``msf_top`` and for each unit laid out on its own. The clock port is found
as the input whose net reaches the flop clock pins, and the clock is named
``clk`` in every design. Every other port has a minimum and a maximum delay
against ``clk``, given as a share of the 2,778 ps period.

The clock carries a setup uncertainty of 50 ps and a hold uncertainty of
20 ps. The core clock is made from the 40 MHz bunch clock by a PLL, whose
period jitter is taken as 30 ps, and both values add a 20 ps sign-off
margin. Jitter is left out of hold, because launch and capture use the same
edge. Until the clock tree is built, the ideal clock has a 20 ps transition.

=================  =======  ========  ===============================================
Ports              Share    Delay     Reason
=================  =======  ========  ===============================================
inputs, maximum    40%      1,111 ps  flop, logic and wire of the driving side
inputs, minimum    2%       56 ps     fastest change of the driving side after the edge
outputs, maximum   40%      1,111 ps  logic and setup of the capturing side
outputs, minimum   -2%      -56 ps    the same 56 ps, which the output must provide
=================  =======  ========  ===============================================

Every port of ``msf_top`` and of a unit meets logic in the same clock, on
the front-end board, in the serializer or in a neighboring unit. The
maximum delays leave each side of a port 60% of the period, so a path from
an input through a unit to an output gets the remaining 20%. Two units that
meet at a port overlap by 20% of the period, which is why the whole top is
still timed at synthesis (``make synth``). The minimum delays split hold
the same way, so a unit never relies on its neighbor for more than 56 ps.
Inputs are driven by a ``BUFx2`` and outputs carry 3.898 fF, the
platform's default output load.

The false path from ``i2c_scl`` and ``i2c_sda`` is the only timing
exception of the layouts, because those pins are asynchronous to ``clk`` and
enter only through ``msf_sync``. It applies only where the pins exist, in
``msf_top`` and ``msf_i2c_target``. The synthesis timing report
(``syn/report.tcl``) also leaves out the paths from ``rst``, because before
placement its net has one unbuffered driver for every flop. The layouts
time them.

Layout
~~~~~~

The whole ``msf_top`` is far above the 40,000 cells that the OpenROAD flow
handles on this PDK, even at the smallest sizes that the RTL elaborates, so
it is synthesized and timed (``make synth``) but not laid out. ``make pnr`` lays out each unit as its own top instead, at the
reduced sizes of ``syn/msf_reduced.f`` (4 layers of 64 strips, 2 ports, 4
slopes by 16 intercept bins, 2 segments, a 16-bit link word and 8 hit-buffer
slots per layer). Fewer strips do not elaborate, because the strip-mask word
is selected by the strip bits above bit 4. No array passes 4,096 bits at
these sizes, so the RAM wrapper keeps each one in flops and no macro is
placed.

Each unit gets the parameters that ``msf_top`` passes it, taken from the
reduced file list, and the sources of ``rtl/msf_large.f``. The intake port
is laid out once, as the last port (``PORT_INDEX`` 1), whose mask reads add
the port's layer base. The two OR gates in ``msf_top`` that combine the
command and watchdog resyncs belong to no unit and are not laid out. ``make
synth`` times them with the whole top.

==================  ====================================================
``PNR_UNIT``        Module
==================  ====================================================
``config``          ``msf_config``
``voter``           ``msf_voter``
``fitter``          ``msf_fitter``
``hitbuf``          ``msf_hitbuf``
``intake_port``     ``msf_intake_port``
``collector``       ``msf_collector``
``counters``        ``msf_counters``
``framer``          ``msf_framer``
``timer``           ``msf_timer``
``merge``           ``msf_merge``
``i2c_target``      ``msf_i2c_target``
``counter_events``  ``msf_counter_events``
``fcmd``            ``msf_fcmd``
``watchdog``        ``msf_watchdog``
==================  ====================================================

You can lay out one unit with ``make pnr PNR_UNIT=voter``. Without
``PNR_UNIT``, ``make pnr`` lays out every unit in the order above, largest
first, and fails at the end if any unit failed. Each unit runs in its own
folder (``build/pnr/voter``) with 4 cores (``PNR_CORES``). Detailed
routing of the voter, the fitter or the configuration unit takes 12 to
15 GB of memory, so on a 24 GB machine run one of them at a time and little
beside it.

Each unit is synthesized first and stops when its netlist has more than
40,000 cells. The configuration unit and the voter stay above that size at
the reduced parameters, because the coefficient table and the accumulator
words are held in flops, so their size check warns and they are laid out
at that size. After routing, ``syn/pnr_report.tcl`` times the routed
parasitics at WC and BC and reads the port delays of the final SDC, and
``scripts/pnr_check.py`` fails on any of these:

* a missing report or report section
* an unrouted net or a router DRC violation
* a clock period other than 2,778 ps, or less than 50 ps of setup or 20 ps
  of hold uncertainty
* a port other than the clock without both its minimum and its maximum
  delay against ``clk``, or with a delay other than the budget above
* an unclocked flop, an unconstrained endpoint or a loop
* negative setup or hold slack at either corner, or a check that timed no
  path

It writes one row per unit to ``build/pnr/summary.txt``, which ``make pnr``
starts empty. ``make pnr-check`` runs the check again on the last layouts.

The flow settings are shared by every unit (``syn/config.mk``): 40% core
utilization, the platform's placement density of 0.60, a 20 ps hold margin,
a 100 ps setup margin and timing repair of every failing endpoint.

The setup margin is there because of how the port delays meet the clock
tree. The delays are set against the ideal clock, while the flops of a
unit see the tree's insertion delay of about 300 ps. Every path from an
input to a flop therefore needs a few hundred ps of hold buffers, and the
hold repair places them on shared segments of the long input paths too.
Without the margin it spends the setup slack of those paths down to a few
ps after the clock tree, which the routed parasitics can turn negative.
With the margin, the repairs after the clock tree and after global routing
stop 100 ps short of that. In the whole design the neighboring units see
the same tree, so these buffers are an artifact of laying out one unit at a
time.

Layout results
~~~~~~~~~~~~~~

The table gives each unit's row of ``build/pnr/summary.txt`` after ``make
pnr PNR_UNIT=<unit>`` with the settings of this revision (slacks in ps at
360 MHz with the clock uncertainty of Port constraints, after routing, with
the routed parasitics). The cell count excludes tap and filler cells. The
framer's row comes from an earlier revision with the same RTL, before the
setup margin. The voter, the hit buffer, the intake port, the collector
and the counters have no finished layout with the settings of this
revision. The known issues of the README say how far each got.

==================  ======  ==========  =========  ========  =========  ========  ====  ======
Unit                Cells   Area (um2)  WC setup   WC hold   BC setup   BC hold   DRC   Result
==================  ======  ==========  =========  ========  =========  ========  ====  ======
``config``          51,524  7,345.8     88         83        891        28        0     pass
``fitter``          45,653  5,589.6     39         53        900        17        0     pass
``framer``          7,250   979.9       835        54        1,217      28        0     pass
``timer``           2,461   404.1       910        28        1,288      28        0     pass
``merge``           2,213   313.4       126        24        332        25        0     pass
``i2c_target``      1,594   250.7       1,261      29        1,449      19        0     pass
``counter_events``  994     94.0        142        25        338        17        0     pass
``fcmd``            946     138.5       185        25        358        25        0     pass
``watchdog``        717     94.8        327        27        422        31        0     pass
==================  ======  ==========  =========  ========  =========  ========  ====  ======

The worst setup paths of the large units start at an input. The
configuration unit's runs from ``mask_rd_layer`` to the strip-mask read
register (38 cells deep, +88 ps at WC). The fitter's runs from ``phase``
through the candidate issue and the offset correction to the road centre
(49 cells deep, +39 ps). On both paths a large share of the cells are
hold buffers of the input paths (see the setup margin
above).

The worst setup paths of the fast-command decoder (``phase`` to
``apply_receive``) and the watchdog (``phase`` to
``watchdog_resync_early``) go from an input straight to an output, inside
the 20% of the period that the port budgets leave for such a path. So does
the merge's, from ``head_valid`` through the grant to ``head_pop`` (+126 ps
at WC), and the counter events', from ``voter_mismatch`` to ``counter_inc``
(+142 ps). The framer's worst path runs from the ``seq`` input to the frame
register (11 levels, +835 ps).
