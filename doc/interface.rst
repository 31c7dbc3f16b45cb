Medway-SF interface specification
=================================

Medway-SF finds straight segments in a strip chamber and sends up to four of
them per bunch crossing on a CRC-guarded uplink. Strip hits enter on the hit
ports, tagged with the crossing they belong to. The block clusters them,
votes every cluster into a slope by intercept Hough accumulator, keeps the
best cells of each crossing, fits a straight line to the hits near each of
them and sends the result in one frame per crossing, exactly 14 crossings
after the crossing the hits belong to.

This document specifies everything that can be seen at the ports and in the
registers, fully enough to write a reference model from it. Cycle numbers are
clock cycles of the single core clock. A bunch crossing lasts nine cycles.

Builds
------

Two parameter sets ship. Every size below follows from these parameters.

============================  =======  =======  ===================
Parameter                     Large    Small    Symbol in this text
============================  =======  =======  ===================
``NUM_LAYERS``                8        4        L
``NUM_STRIPS`` per layer      512      256      —
``NUM_PORTS``                 4        2        P
``NUM_SLOPES``                64       32       NS
``NUM_BINS`` (intercepts)     128      64       NI
``NUM_SEGMENTS`` per frame    4        2        K
``LINK_W``                    32       16       —
``HB_SLOTS`` per layer        8        12       —
============================  =======  =======  ===================

Derived widths used below: strip numbers are ``STRIP_W`` = 9 (small 8) bits,
centroids ``CENT_W`` = 12 (11) bits, slope bins 6 (5) bits, intercept bins
7 (6) bits, offsets ``OFFSET_W`` = 13 (12) bits signed.

A third parameter set, the reduced build of ``syn/msf_reduced.f``, is laid out
and simulated at gate level but does not ship. It has 4 layers of 64 strips,
2 ports, 4 slopes by 16 intercept bins, 2 segments per frame, a 16-bit link
and 8 hit-buffer slots per layer, so strip numbers are 6 bits, centroids 9,
slope bins 2, intercept bins 4 and offsets 10. Everything below that is given
for the small build holds for it as well, except where a width is stated.

Ports
-----

The block has one clock and one synchronous, active-high reset.

====================  ====  ====================  ==========================================
Port                  Dir   Width                 Description
====================  ====  ====================  ==========================================
``clk``               in    1                     Core clock, 360 MHz
``rst``               in    1                     Synchronous reset, active high
``s_hit_valid``       in    P                     Hit valid, one bit per port
``s_hit_ready``       out   P                     Hit ready, one bit per port
``s_hit_layer``       in    P                     Layer within the port
``s_hit_strip``       in    P x STRIP_W           First strip of the transfer
``s_hit_pair``        in    P                     Strip ``s_hit_strip + 1`` is hit as well
``s_hit_bcid``        in    P x 12                Crossing ID the hit belongs to
``s_hit_bcr``         in    P x 3                 Crossing-reset count the hit belongs to
``m_link_data``       out   LINK_W                Uplink word, one per cycle
``s_fcmd_valid``      in    1                     Fast command valid
``s_fcmd_data``       in    8                     Fast command codeword
``i2c_scl``           in    1                     I2C clock (asynchronous)
``i2c_sda``           in    1                     I2C data input (asynchronous)
``i2c_sda_oe``        out   1                     Pulls SDA low when high
``i2c_addr``          in    7                     I2C target address, strap pins
                                                  (asynchronous, captured after reset)
``cal_pulse``         out   1                     Front-end calibration pulse
====================  ====  ====================  ==========================================

Bus fields of port p occupy bits ``[(p+1)*W-1 : p*W]`` of the bus. Layer
``2p + s_hit_layer[p]`` is served by port p, so port 0 carries layers 0 and
1, port 1 layers 2 and 3, and so on.

Reset and start-up
------------------

Reset clears every control state, counter and register to the values given in
this document. The first cycle in which ``rst`` is low is phase 0 of crossing
0. The phase counts 0 to 8 and is never moved afterwards.

Crossings 0 to 63 are the initialization. During initialization the block
clears its accumulator and writes every table word of both configuration banks
to zero. From the first cycle after ``rst`` is sampled high until
initialization ends, ``s_hit_ready`` stays low, the I2C target does not
acknowledge and fast commands are ignored.
Crossing 64 is the first live crossing: hits can be accepted from its phase 0
(cycle 576 after reset).

The link sends alignment frames from reset onwards. The frame slots of
crossings 0 to 77 carry alignment frames, and the slot sent during crossing
78 carries the frame of crossing 64. From the first cycle after ``rst`` is
sampled high until reset ends, the link word is alignment word 0.

Every reset is a reset of the whole block, because the block has one clock
domain. A reset in mid-traffic discards every crossing in flight and restarts
the sequence above.

Crossing timing
---------------

The block keeps three crossing counters:

* the phase, 0 to 8;
* the crossing sequence number, free running, 8 bits, 0 for crossing 0 after
  reset;
* the crossing ID (BCID), 12 bits. It is 0 in crossing 0 and then counts
  crossings. The crossing after one whose BCID is ``ORBIT_LENGTH - 1`` or
  higher gets BCID 0, so a shorter orbit length written in mid-orbit takes
  effect at once.

The crossing-reset count (BCR count) is a 3-bit counter, 0 after reset, that
increments in every crossing in which a crossing-reset command acts. A crossing
is identified on the hit ports by the pair (BCID, BCR count) that it carries.
The block keeps the pairs of the last eight crossings in its BCID history.
Because the orbit length is at least 16 and eight crossings see at most eight
crossing resets, the eight pairs are always distinct.

The schedule below counts cycles from phase 0 of crossing n (cycle 9n after
reset). All units keep to it at every occupancy.

==========================================================  ==============
Step for crossing n                                         Cycle
==========================================================  ==============
Hits of n are accepted on the ports (lateness 0 to 6)       0 to 62
Window of n closes                                          63
Vote deadline: n is force-closed if it has not closed        90
Top candidates of n ready                                   104
Fits of n ready                                             122
Frame of n on the link, word w at cycle 126 + w             126 to 134
==========================================================  ==============

Hit ports
---------

Each port transfers one strip hit, or two hits on adjacent strips of one
layer, per cycle with a valid/ready handshake. A transfer takes place in a
cycle in which ``s_hit_valid[p]`` and ``s_hit_ready[p]`` are both high. It
carries the layer within the port, the first strip s, the pair bit and the
(BCID, BCR count) pair that both strips belong to. With the pair bit low the
transfer is the single hit on strip s. With the pair bit high it is the two
hits on strips s and s + 1, called a pair. The front end must hold valid and
the fields stable until the transfer.

Ready is low in reset, during initialization and while the port's cluster
queue is nearly full. It does not depend on valid, and it never drops for any
other reason. The block never discards a hit that it has accepted for lack of
space, whether the transfers are single strips or pairs.

A pair whose first strip is the last strip of its layer (s =
``NUM_STRIPS - 1``) has no second strip. It is taken as the single hit on
strip s, and ``PAIRS_AT_LAST_STRIP`` counts the transfer. The strip number
never wraps into strip 0 of the layer.

The front end sends a pair whenever two strips of one cluster are adjacent,
and a single strip otherwise, but any mix of single strips and pairs that
keeps the order rules of Clusters is allowed.

Lateness
~~~~~~~~

A hit transferred during crossing c is matched against the BCID history. Its
lateness is the smallest i in 0 to 7 for which crossing c - i carried the
hit's (BCID, BCR count) pair. Crossings before crossing 0 of the current
reset carry no pair.

* Lateness 0 to 6: the hit belongs to crossing c - i.
* Lateness 7: the hit is one crossing past its window. It is dropped,
  ``LATE_HITS`` counts it and the LATE flag of crossing c - 7 is set.
* No match (a pair that none of the last eight crossings carried, including a
  future one): the hit is dropped and ``OUT_OF_WINDOW_HITS`` counts it.
* A hit whose matched crossing precedes the first live crossing (crossing 64
  after reset) is dropped and counted as out of window, whatever its lateness.
  It sets no flag.

Both hits of a pair have the lateness of their transfer, so a pair is
accepted or dropped as one. The counters count hits, so a dropped pair adds
two to ``LATE_HITS`` or ``OUT_OF_WINDOW_HITS``, and a pair at the last strip
adds one.

Strip mask
~~~~~~~~~~

An accepted hit is removed if its strip is set in the strip mask of its own
crossing's configuration bank. Masked strips are not counted. Each hit of a
pair is masked on its own: a pair with strip s masked continues as the single
hit on s + 1, and a pair with strip s + 1 masked as the single hit on s.

Clusters
~~~~~~~~

Clusters are built per layer, in the order in which the layer's unmasked,
accepted hits were transferred. Each layer has at most one open cluster,
holding its crossing, its first strip and its last strip. A new hit of
crossing c on strip s:

* extends the open cluster if the open cluster belongs to crossing c, s is
  the open cluster's last strip plus one, and the open cluster is narrower
  than the maximum width of its crossing's bank (``CLUSTER_WIDTH``; a value
  of 0 acts as 1);
* otherwise emits the open cluster, if any, and opens a new cluster with
  first and last strip s.

The hits of a pair are taken in strip order, s before s + 1, each by the
rule above. A pair therefore extends the open cluster by both strips, extends
it by s and opens a new cluster at s + 1 when the width is reached, or emits
the open cluster and opens one at s. With a maximum width of 1 a pair emits
the open cluster, if any, emits the cluster of s and opens one at s + 1.

When the window of crossing n closes (cycle 63), every open cluster of
crossing n is emitted. Idle cycles and backpressure never close a cluster.
The front end must send the strips of one cluster on one port, in ascending
order. Hits of other layers may be interleaved between them. Hits of another
crossing on the same layer split the cluster.

The centroid of a cluster is ``(first + last) * 4`` in 1/8-strip units.

Every emitted cluster of a crossing is a vote of that crossing. Cluster
emission order does not change any frame.

Queue overflow
~~~~~~~~~~~~~~

Clusters wait in a queue per port. A crossing that has not finished voting by
its vote deadline (cycle 90) is force-closed. Clusters of a force-closed
crossing that are still queued are dropped, ``QUEUE_DROPS`` counts them and the
QUEUE flag of their crossing is set. ``FORCED_CLOSES`` counts forced closes. A
cluster that is dropped after the frame of its crossing has left is counted but
sets no flag. At the occupancy of the loss target (Poisson mean 6 clusters per
crossing) no cluster is dropped. The promise holds for clusters whose numbers
per crossing are Poisson and independent, with any lateness and layer. A
sustained load above 6.75 clusters per crossing is overload, because the
accumulator then gives one cycle in four to the background sweep. So is a burst
that puts more entries ahead of a late cluster on its port than the block takes
from its queues by the vote deadline, such as the clusters of several tracks of
different crossings reaching the ports in one crossing. Tests that provoke
queue overflow compare counters and invariants, not frames.

Segment finding
---------------

Hough vote
~~~~~~~~~~

Each cluster of crossing n with centroid x on layer l votes once in every
slope bin s. Its intercept difference is ``d = x - OFFSET[bank][l][s]``,
where the offset is a signed value in 1/8 strips and bank is the crossing's
configuration bank. If ``0 <= d < 32 * NI`` the cluster votes in intercept
bin ``b = floor(d / 32)``. Otherwise it does not vote in slope bin s.

The cell (s, b) of crossing n holds the set of layers that voted in it (the
layer mask) and a vote count that saturates at 7. Every cell is empty at the
start of its crossing.

Candidates
~~~~~~~~~~

A cell is a candidate of its slope bin when its number of distinct layers is
at least ``THRESHOLD`` of the crossing's bank. The rank of a candidate orders
candidates by, in turn:

#. more distinct layers;
#. higher vote count;
#. lower slope bin;
#. lower intercept bin.

Only a cell that received at least one vote can be a candidate, whatever
the threshold. This is a strict order. For each slope bin, the two highest-ranked candidates
of the crossing (after all votes of the crossing) are kept. A kept candidate is
a ghost when another kept candidate whose slope bin and intercept bin each
differ from its own by at most one ranks above it. Ghosts are removed. The
best K of the remaining candidates, in rank order, go to the fitter. If more
than K remain, the CANDIDATES flag of the crossing is set and
``CANDIDATE_OVERFLOWS`` counts the crossing.

Hit buffer
~~~~~~~~~~

The fitter sees the first ``HB_SLOTS`` clusters of each layer of a crossing.
A further cluster on that layer still votes but is not seen by the fitter,
``HITBUF_OVERFLOWS`` counts it and the HITBUF flag of its crossing is set.
Because which cluster is kept depends on arrival order, tests that provoke
hit-buffer overflow compare counters, not frames.

Road and hit choice
~~~~~~~~~~~~~~~~~~~

For a candidate in slope bin s and intercept bin b, the road of layer l is
centred on ``r[l] = 32 * b + 16 + OFFSET[bank][l][s]``. The fitter chooses,
for each layer, the cluster of the crossing on that layer with the smallest
``|x - r[l]|`` among those with ``|x - r[l]| <= ROAD_WIDTH``, the lower
centroid on a tie. A layer with no such cluster has no hit. The chosen mask m
has bit l set for every layer with a hit, and n is the number of chosen
layers. A candidate with ``n < MIN_LAYERS`` gives no segment.

Fit arithmetic
~~~~~~~~~~~~~~

All values are exact integers unless a rounding is stated. For every chosen
layer l let ``v[l] = x[l] - (32 * b + 16)`` and let ``z[l]`` be the signed
8-bit ``Z_POS`` register of layer l. Then

* ``Sv = sum v[l]`` and ``Szv = sum z[l] * v[l]`` over the chosen layers;
* ``CA``, ``CB``, ``CC`` are the signed 40-bit coefficients of mask m in the
  crossing's bank, each the value times 2^28;
* ``Ps = CA * Szv + CB * Sv`` and ``Pi = CB * Szv + CC * Sv``;
* ``slope = sat11(floor((Ps + 2^21) / 2^22))``, a signed 11-bit value in units
  of 1/64 of a 1/8 strip per z unit;
* ``a = floor((Pi + 2^27) / 2^28)``, in 1/8 strips;
* ``intercept = satI(a + 32 * b + 16)``, signed, ``CENT_W + 2`` bits
  (14 large, 13 small), in 1/8 strips at z = 0;
* ``e[l] = 64 * v[l] - (64 * a + slope * z[l])`` for every chosen layer,
  using the saturated slope;
* ``chi2 = min(CHI2_MAX, floor(sum e[l]^2 / 2^14))``, with ``CHI2_MAX`` 255
  in the large build and 127 in the small build;
* ``quality[1] = (n >= QUAL_LAYERS)`` and ``quality[0] = (chi2 <= QUAL_CHI2)``.

``satN`` clamps to the range of a signed N-bit value. With coefficients
computed as below, slope and intercept lie within 1 LSB of a double-precision
least-squares fit of ``x[l]`` against ``z[l]`` over the chosen hits, except
where a value saturates, a coefficient of the mask does not fit its signed 40
bits, or the mask has fewer than two distinct z positions.

Software computes the coefficients of each mask from the ``Z_POS`` registers of
the same bank. With ``N`` the number of layers in the mask, ``Sz`` and ``Szz``
the sums of z and z^2 over them and ``D = N * Szz - Sz^2``, the coefficients
are ``round(2^28 * N / D)``, ``round(2^28 * -Sz / D)`` and
``round(2^28 * Szz / D)``. A mask with ``D = 0`` gets zero coefficients.
The coefficients fit their signed 40 bits when ``N``, ``|Sz|`` and ``Szz`` are
all below ``2^11 * D``. Layers close together far from z = 0 break this (a
two-layer mask at z = 100 and z = 101 has ``Szz / D`` = 20,201), so choose the
unit and origin of ``Z_POS`` so that every mask you use fits.

Segments
~~~~~~~~

Candidates are fitted in rank order. Each candidate that gives a segment adds
one segment to the frame, in that order, so the frame holds at most K
segments. Segment fields, most significant first:

============================  =====  =====  ==========================================
Field                         Large  Small  Meaning
============================  =====  =====  ==========================================
Slope bin                     6      5      s of the candidate
Intercept bin                 7      6      b of the candidate
Layer mask                    8      4      chosen mask m
Quality                       2      2      quality
Chi-square                    8      7      chi2
Slope                         11     11     slope, signed
Intercept                     14     13     intercept, signed
Total                         56     48
============================  =====  =====  ==========================================

Uplink
------

One frame of nine link words leaves per crossing. Word w of the frame of
crossing n is on ``m_link_data`` in cycle 126 + w, that is phase w of crossing
n + 14. The link has no backpressure.

``LINK_W`` selects the frame. A 32-bit link sends the large frame and a 16-bit
link the small frame, with the field widths of the tables below whatever the
other parameters. A segment field that is narrower in the build than in the
frame (in the reduced build the slope bin, the intercept bin and the 11-bit
intercept) is placed in the low bits of its frame field. Unsigned fields are
zero-extended and the intercept is sign-extended, so that every field reads as
the same value. A parameter set whose ``LINK_W`` is neither 16 nor 32, whose
segment fields or status are wider than the frame's, or whose segments
outnumber the frame's slots is refused at elaboration.

Large frame (32-bit words)
~~~~~~~~~~~~~~~~~~~~~~~~~~

====  ==========  ==============================================
Word  Bits        Content
====  ==========  ==============================================
0     31          1 (header)
0     30          idle
0     29:18       BCID of crossing n
0     17:14       epoch of crossing n, low 4 bits
0     13:11       segment count
0     10:3        flags
0     2:0         0
1-7   all         segments 0 to 3, 224 bits
8     31:16       status
8     15:0        CRC-16
====  ==========  ==============================================

The segment block is the 224-bit concatenation of segment 0 to segment 3,
segment 0 in the most significant bits. Word 1 holds bits 223:192 of it and
word 7 bits 31:0. Unused segment slots are zero.

Small frame (16-bit words)
~~~~~~~~~~~~~~~~~~~~~~~~~~

====  ==========  ==============================================
Word  Bits        Content
====  ==========  ==============================================
0     15          1 (header)
0     14          idle
0     13:2        BCID of crossing n
0     1:0         segment count
1     15:12       epoch of crossing n, low 4 bits
1     11:4        flags
1     3:0         status
2-7   all         segments 0 and 1, 96 bits
8     15:0        CRC-16
====  ==========  ==============================================

Flags, status and idle
~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ================================================================
Bit    Name        Set when
=====  ==========  ================================================================
0      LATE        a hit of the crossing was dropped at lateness 7
1      QUEUE       a cluster of the crossing was dropped at its forced close
2      HITBUF      a cluster of the crossing was not stored in the hit buffer
3      CANDIDATES  more than K candidates survived ghost removal
4      TABLE       a table read for the crossing had an uncorrectable error
5      CAL         a calibration pulse was sent for the crossing
6      EPOCH       the crossing is the first of a new configuration epoch
7      —           always 0
=====  ==========  ================================================================

The status is the number of clusters of the crossing that reached the voter,
including clusters that fall in no intercept bin of any slope, saturating at
the field's maximum (65,535 large, 15 small). The EPOCH flag is never set for
crossing 64 after reset, which starts epoch 0. A frame is idle when it has no
segment and no flag set. An idle frame keeps the same layout, with the idle bit
set, a segment count of zero and zero segment words.

CRC
~~~

The CRC is CRC-16 with polynomial x^16 + x^12 + x^5 + 1 (0x1021), initial
value 0xFFFF, no reflection and no final XOR. It runs over every frame bit
before the CRC field, starting with bit 31 (bit 15) of word 0. In the large
build that is words 0 to 7 and the status, 272 bits, and in the small build
words 0 to 7, 128 bits. The check value of the ASCII string ``123456789``
with these settings is 0x29B1.

Alignment frames
~~~~~~~~~~~~~~~~

An alignment frame is nine fixed words. Word w is ``{8'h3C, 8'hA5, 4'(w),
12'h5C3}`` in the large build and ``{4'h3, 4'(w), 8'hA5}`` in the small
build. Bit 31 (bit 15) of every alignment word is zero, so no alignment word
can be read as a header. Alignment frames carry no CRC.

Configuration
-------------

Every datapath setting exists in two banks. One bank is live and is read by the
crossings that use it. The other is the shadow, which software writes. After
reset bank 0 is live, bank 1 is the shadow and the epoch is 0. Each crossing is
assigned a bank and an epoch when it starts, and keeps them until its frame has
left. The apply command switches the epoch (see Fast commands).

Register access
~~~~~~~~~~~~~~~

Registers are addressed bytewise with 16-bit addresses. Fields wider than a
byte are little-endian and unused bits read as zero. Reading the lowest byte of
a multi-byte register or ``COEF`` entry captures the whole register or entry,
and reading its other bytes returns the captured value until the next capture.
These are ``OFFSET``, ``COEF``, ``ID``, ``ORBIT_LENGTH``, ``BCR_VALUE`` and the
counters. One capture serves them all, so a byte other than the lowest returns
that byte of the register or entry captured last.
Writing the lower bytes of a multi-byte global register stages them, and the
write of its highest byte commits the whole register, so a refusal judges the
complete value. Only one register access is in progress at a time.

====================  ==========================================================
Address range         Content
====================  ==========================================================
0x0000 to 0x3FFF      shadow bank, read and write
0x4000 to 0x7FFF      live bank, read only, same layout at offset 0x4000
0x8000 to 0x80FF      global registers
0x8100 to 0x81FF      counters, read only
====================  ==========================================================

Writes to read-only or unused addresses are acknowledged and discarded, and
reads of unused addresses return 0x00. A ``COEF`` entry is written as a
whole: bytes 0 to 13 of an entry are collected, and the write of byte 14
commits all 15 bytes. Write the bytes of an entry in ascending order.

Bank layout
~~~~~~~~~~~

Offsets below are within a bank. The small build uses the same strides and
leaves the addresses of missing layers, strips and slopes unused.

=============================  ================  =====  =====  ==================================
Register or table              Offset            Bytes  Reset  Content
=============================  ================  =====  =====  ==================================
``STRIP_MASK``                 0x0000 + 64l      64     0      strip s of layer l at byte s/8,
                                                               bit s%8; 1 masks the strip
``OFFSET``                     0x0200 +          2      0      signed ``OFFSET_W`` bits, 1/8 strips
                               2(64l + s)
``Z_POS``                      0x0600 + l        1      0      signed z of layer l
``THRESHOLD``                  0x0610            1      0      distinct layers for a candidate, 4 bits
``CLUSTER_WIDTH``              0x0611            1      0      maximum cluster width, 4 bits
``ROAD_WIDTH``                 0x0612            1      0      road half-width, 1/8 strips
``MIN_LAYERS``                 0x0613            1      0      chosen layers for a segment, 4 bits
``QUAL_LAYERS``                0x0614            1      0      layers for quality bit 1, 4 bits
``QUAL_CHI2``                  0x0615            1      0      chi-square cut for quality bit 0
``COEF``                       0x1000 + 16m      16     0      CA bytes 0-4, CB 5-9, CC 10-14,
                                                               signed 40 bits each, byte 15 unused
=============================  ================  =====  =====  ==================================

Global registers
~~~~~~~~~~~~~~~~

=====================  =======  =====  ======  ===============================================
Register               Address  Bytes  Reset   Content
=====================  =======  =====  ======  ===============================================
``ID``                 0x8000   2      0x5346  read only
``BUILD``              0x8002   1      0/1     read only, 0 large, 1 small or reduced
``ORBIT_LENGTH``       0x8004   2      3564    12 bits, bits 15:12 of a write are ignored.
                                               A write below 16 is refused and sets
                                               ``STATUS.ORBIT_REFUSED``
``BCR_VALUE``          0x8006   2      0       12 bits, BCID loaded by crossing reset,
                                               bits 15:12 of a write are ignored
``CAL_DELAY``          0x8008   1      0       crossings from the command to the pulse
``WATCHDOG``           0x8009   1      0       watchdog margin in crossings, 0 disables
``SCRUB``              0x800A   1      1       bit 0 enables the table scrub
``STATUS``             0x8010   1      0       read only: bit 0 live bank, bit 1 drain,
                                               bit 2 copy, bit 3 initialization,
                                               bit 4 ``ORBIT_REFUSED``, bit 5
                                               ``APPLY_REFUSED`` (both cleared by
                                               reading)
``EPOCH``              0x8011   1      0       read only, epoch number (8 bits,
                                               wrapping)
=====================  =======  =====  ======  ===============================================

Counters
~~~~~~~~

Counters are 16 bits, saturate at 0xFFFF and are cleared by reset only. A
counter adds every event of a cycle, up to 1,023 in one cycle, so events that
meet in one cycle are all counted.

The table below gives the cycle from which a count includes its event. Cycles
of crossing n count from its phase 0, as in Crossing timing. A read of the
lowest byte captures the counter as it stands 24 cycles after the SCL edge at
which the target fetches that byte (I2C target), or one cycle earlier,
depending on where the pin edge falls against the clock.

===============================  ================================================  ==================================
Event                            Counters                                          Counted from
===============================  ================================================  ==================================
Hit transferred in cycle t       ``LATE_HITS``, ``OUT_OF_WINDOW_HITS``,            cycle t + 3
                                 ``PAIRS_AT_LAST_STRIP``
Command transferred in cycle t   ``FCMD_CORRECTED``, ``FCMD_DROPPED``,             cycle t + 3
                                 ``APPLIES``, ``APPLIES_REFUSED``
Calibration command dropped      ``FCMD_DROPPED``                                  phase 1 of the crossing in which
                                                                                   the command acts
Orbit mark                       ``ORBITS``, ``ORBIT_ERRORS``                      phase 2 of the crossing in which
                                                                                   the command acts
Resync                           ``RESYNCS``, ``WATCHDOG_RESYNCS``                 phase 0 of the crossing in which
                                                                                   the resync acts
Forced close of crossing n       ``FORCED_CLOSES``                                 cycle 91 of n
Hit-buffer overflow of n         ``HITBUF_OVERFLOWS``                              cycle 91 of n or earlier
Candidate overflow of n          ``CANDIDATE_OVERFLOWS``                           cycle 104 of n or earlier
Queue drop of n                  ``QUEUE_DROPS``                                   a cycle from 91 to 272 of n
                                                                                   (91 to 208 in the small build)
===============================  ================================================  ==================================

A queued cluster of a force-closed crossing is dropped only when it reaches the
head of its queue, so its count can come well after the forced close.

=======  ===========================  ==========================================
Address  Counter                      Counts
=======  ===========================  ==========================================
0x8100   ``LATE_HITS``                hits dropped at lateness 7
0x8102   ``OUT_OF_WINDOW_HITS``       hits with no history match or before the
                                      first live crossing
0x8104   ``QUEUE_DROPS``              clusters dropped at a forced close
0x8106   ``HITBUF_OVERFLOWS``         clusters not stored in the hit buffer
0x8108   ``FORCED_CLOSES``            crossings closed at the vote deadline
0x810A   ``CANDIDATE_OVERFLOWS``      crossings with more than K survivors
0x810C   ``QUEUE_PARITY_DROPS``       queue entries dropped on a parity error
0x810E   ``PIPE_PARITY_DROPS``        failed parity checks of the accumulator
                                      pipeline
0x8110   ``CELL_PARITY_ERRORS``       accumulator cells with bad parity removed
0x8112   ``VOTE_MISMATCHES``          voted registers corrected
0x8114   ``ECC_CORRECTED``            table words corrected
0x8116   ``ECC_UNCORRECTABLE``        table words with double errors
0x8118   ``APPLIES``                  applies accepted
0x811A   ``APPLIES_REFUSED``          applies refused
0x811C   ``RESYNCS``                  resyncs by command
0x811E   ``WATCHDOG_RESYNCS``         resyncs by the watchdog
0x8120   ``FCMD_CORRECTED``           fast commands with a corrected bit error
0x8122   ``FCMD_DROPPED``             fast commands dropped
0x8124   ``ORBITS``                   orbit marks
0x8126   ``ORBIT_ERRORS``             orbit marks at a BCID other than 0
0x8128   ``VOTES_TIMER``              voted registers of the timer corrected
0x812A   ``VOTES_INTAKE``             the same for the intake ports
0x812C   ``VOTES_MERGE``              the same for the merge
0x812E   ``VOTES_VOTER``              the same for the voter
0x8130   ``VOTES_COLLECTOR``          the same for the collector
0x8132   ``VOTES_FITTER``             the same for the fitter
0x8134   ``VOTES_FRAMER``             the same for the framer
0x8136   ``VOTES_CONFIG``             the same for the configuration unit
0x8138   ``VOTES_FCMD``               the same for the fast-command decoder,
                                      calibration and watchdog
0x813A   ``VOTES_I2C``                the same for the I2C target
0x813C   ``VOTES_COUNTERS``           the same for the counters
0x813E   ``I2C_TIMEOUTS``             I2C transactions returned to idle by the
                                      timeout
0x8140   ``PAIRS_AT_LAST_STRIP``      pairs transferred at the last strip of
                                      their layer, taken as single hits
=======  ===========================  ==========================================

Each ``VOTES_`` counter counts every voted register of its unit that was
corrected, so two registers corrected in one cycle count two. ``VOTES_VOTER``
includes the hit buffer. ``VOTE_MISMATCHES`` adds the increments of all ``VOTES_`` counters,
one cycle after them. A single upset in a voted register is corrected in the
cycle after it and counts once in ``VOTE_MISMATCHES`` and once in its unit's
counter.

The parity counters count as follows.

* ``QUEUE_PARITY_DROPS`` counts every port whose head entry fails its parity
  check. All such entries are dropped in the cycle they reach the head. A
  dropped close marker delays no close, because the port also reports when
  the last cluster of each crossing whose marker it has written has left its
  queue, and that report alone lets the crossing close. The port's next
  marker implies the dropped one as well, because a port writes its markers
  in crossing order.
* ``PIPE_PARITY_DROPS`` counts every failed check of every stage of every
  voter lane. Each of the read, modify and write stages checks its crossing,
  bank, address and write-enable fields in every cycle, and an operation that
  fails is dropped there and not checked again. An upset in a checked field
  therefore counts exactly once, whether or not its stage held an operation.
  A dropped vote is lost to its own crossing only. A dropped sweep is
  repeated and changes no crossing.
* ``CELL_PARITY_ERRORS`` counts a cell with bad parity when the RAM write that
  removes it is made. A vote counts its own cell if it is bad and leaves the
  bad cells of other banks to the sweep, which counts every bad cell of the
  word it clears. A write that is itself dropped counts nothing, and the cell
  is counted when a later write removes it. A single upset in a cell therefore
  counts once, at the latest one sweep pass (768 cycles) after it.

``ECC_CORRECTED`` counts table words with a single-bit error that the scrub
wrote back corrected. Datapath reads correct a single-bit error without
counting it, and a register write or bank copy that rewrites a word replaces
it without counting. ``ECC_UNCORRECTABLE`` counts the reads that found a word
with a double-bit error: each scrub read, each port's mask read (one for both hits of a pair), each voter
lane's offset read and each fitter candidate whose offsets or coefficient set
had one. A datapath read that
finds one also sets the TABLE flag of the crossing it reads for. The scrub
leaves such a word as it is. A register read of a table word returns the
corrected value and counts nothing. A byte write to a strip mask word or an
offset that holds a double error makes the word valid again, with its other
bytes as they were decoded, so you must rewrite every byte of such a word. A
strip mask word holds the even or the odd strips of 64 strips of one layer,
which are register bytes 8w to 8w + 7 of the layer.

Fast commands
-------------

A fast command is transferred in a cycle with ``s_fcmd_valid`` high. The
first command transferred in a crossing is decoded, and every later one in the
same crossing is dropped and counted, whatever the first one decoded to. A
command transferred in crossing k acts at the start of crossing k + 2, also
when it is decoded in phase 0 of k + 1. Commands
transferred in reset or during initialization are ignored and not counted. The
port is registered at the pin, and a command is decoded in the cycle after its
transfer. The refusal rules of Epoch switch judge an apply in that cycle.

The 4-bit code d[3:0] is sent as an extended Hamming (8,4) codeword c[7:0].
Bits 1 to 7 follow the Hamming positions: c[1] = d0 ^ d1 ^ d3, c[2] = d0 ^ d2
^ d3, c[3] = d0, c[4] = d1 ^ d2 ^ d3, c[5] = d1, c[6] = d2, c[7] = d3, and
c[0] makes the parity of all eight bits even. A single-bit error is corrected
and counted in ``FCMD_CORRECTED``. A double-bit error, an unassigned code and
a second command in one crossing are dropped and counted in ``FCMD_DROPPED``.
A later command in a crossing is not decoded, so it never counts in
``FCMD_CORRECTED``. A first command with a single-bit error whose corrected
code is unassigned counts in both counters.
A corrected codeword whose code is unassigned counts in both counters. A
second command counts only as dropped, whatever its own bit errors.

====  ==================  ===================================================
Code  Command             Action at the start of crossing k + 2
====  ==================  ===================================================
0x1   Crossing reset      loads the BCID with ``BCR_VALUE`` and increments the
                          BCR count
0x2   Orbit mark          counts in ``ORBITS``; counts in ``ORBIT_ERRORS`` if
                          the BCID is not 0
0x3   Apply               switches the epoch (below)
0x4   Calibration pulse   pulses ``cal_pulse`` for one cycle at phase 0 of
                          crossing k + 2 + ``CAL_DELAY`` and sets the CAL
                          flag of that crossing (one pulse pending at a
                          time, below)
0x5   Resync              discards every crossing in flight (below)
====  ==================  ===================================================

Only one calibration pulse can be pending. A calibration command that acts
while an earlier pulse has not yet been sent is dropped when it acts and
counted in ``FCMD_DROPPED``. A pulse leaves at the start of its
crossing, before a command acting in that crossing is judged, so a command that
acts in the crossing of the pending pulse is taken. If its own pulse falls in
the same crossing (``CAL_DELAY`` lowered to 0 in between), one pulse is sent.
The delay is the value of ``CAL_DELAY`` in phase 8 of crossing k + 1. A resync
does not cancel a pending pulse. The orbit mark compares the BCID of crossing
k + 2, after any crossing reset acting in that crossing.

Epoch switch
~~~~~~~~~~~~

An apply transferred in crossing k makes S = k + 2 the first crossing of the
new epoch. Crossings before S keep the old bank, and crossings from S on use the
former shadow as their live bank with the epoch number incremented. The old
bank stays in use until the end of crossing S + 13, when the frame of crossing
S - 1 has left. That is the drain. When the drain ends, the live bank is copied
into the freed bank, so the new shadow starts equal to the live configuration.
The drain bit of ``STATUS`` is set from phase 0 of S until the copy starts, and
the copy bit from then until the copy ends. Between the transfer of the apply
and S both read 0, and the live bit still names the old bank.
The copy takes at most 520 cycles, whatever the hit and I2C traffic, and at
least 2^L cycles (256 in the large build, 16 in the small build), because the
coefficient sets move one per cycle.

An apply is refused, flagged in ``STATUS`` and counted in ``APPLIES_REFUSED``
when it is received in any cycle from the cycle in which an earlier apply was
received up to the end of the copy that follows it. Refusal is judged at
receipt. A resync ends a drain at once, and the copy follows.

A shadow write received during the drain or the copy is held in a one-entry
buffer and committed when the copy ends. A register write commits one cycle
after it reaches the configuration unit. A shadow write committed before
phase 0 of crossing S belongs to the new epoch. One committed later goes to
the next shadow. Shadow reads return the bank as it stands, so a held write
is not visible until it commits. Applies received during initialization are
ignored and not counted.

Resync
~~~~~~

A resync acting at the start of crossing R discards every crossing before R
whose frame has not left. It keeps the configuration and every counter. The
frames sent in crossings R to R + 13, which are the slots of the 14 discarded
crossings, are alignment frames, and crossing R is the first live crossing.
Hits, clusters and close markers of discarded crossings that are still inside
the block are removed without being counted. A hit transferred before phase 0
of R is classified by the lateness rules of its own transfer crossing, so a
late or out-of-window hit is counted as usual and an accepted one is removed. A
hit transferred from phase 0 of R on that carries the pair of a crossing before
R is dropped and counted as out of window. Crossings from R on start with empty accumulator cells, slots
and hit buffers, and their frames follow the normal rules. ``RESYNCS`` counts
resyncs by command.

Watchdog
~~~~~~~~

With ``WATCHDOG`` = M above zero the watchdog checks the schedule in phase 0
of every crossing c. It detects a stall when either of these holds:

* crossing c - 10 - M is live and has not closed, normally or by force;
* the frame sent from phase 0 of c - 1 was for a live crossing whose fit
  result had not reached the framer. Such a frame is sent with a segment count
  of zero and the flags and status of its crossing.

A crossing n has a fit result only if it had closed when its candidates were
read at cycle 104. The frame of a crossing that is still open then is sent
in crossing n + 14 without a fit result, so the check in phase 0 of n + 15
finds a stall unless a resync has acted since n.

Ghost removal and ranking run at the close, so a crossing that has not closed
when its frame is sent has no surviving candidates. Its frame carries the
CANDIDATES flag clear, whatever its cells hold, and the crossing is not
counted in ``CANDIDATE_OVERFLOWS``. A crossing that closed and lost only its
fit result keeps the CANDIDATES flag of its close.

A crossing is live when it is at or after the first live crossing of the most
recent reset or resync. A stall detected in crossing c makes a resync act at
the start of crossing c + 1 and counts in ``WATCHDOG_RESYNCS`` instead of
``RESYNCS``. A resync by command acting in the same crossing is counted in
both. The margin must be at least 1 for the watchdog to run, because a forced
close is issued at cycle 90, only one crossing after the crossing's deadline
of c - 10. Closes of successive crossings may legally be up to 36 cycles
apart, so a crossing without a close is never a stall.

Ordering where requests meet
----------------------------

==============================================  ============================================
Requests                                        Outcome
==============================================  ============================================
Two hits on one accumulator cell in             both votes count; the order is free
consecutive cycles
A pair and the close of its crossing            the pair belongs to the window if its
                                                transfer does (Lateness); both hits are
                                                emitted before the close marker
A vote and the background sweep on one word     the vote's cell keeps its vote; the sweep
                                                only clears cells of closed crossings
An offer and the close of its crossing          cannot meet: every offer of crossing n is
                                                applied before the close of n
A hit-buffer write and a fitter read            cannot meet: writes to crossing n end before
                                                cycle 94 and reads start at cycle 103
A shadow write and the epoch boundary           decided by the commit cycle (Epoch switch)
Two fast commands in one crossing               the first is taken, the second dropped
An apply during the drain or the copy           refused (Epoch switch)
==============================================  ============================================

I2C target
----------

The I2C target answers at the 7-bit address on ``i2c_addr`` at standard, fast
and fast-plus speeds (SCL up to 1 MHz). SCL and SDA are synchronized to the
core clock and filtered, and a pulse shorter than 18 cycles (50 ns) on either
line is ignored. The target never stretches SCL.

The address is captured from the strap pins after reset. The pins are
synchronized to the core clock and sampled in every cycle of initialization,
and a sample is taken only when it equals the one before it. The address taken
last, which is the value at the pins in cycles 572 and 573 after reset, is kept
until the next reset, so a change of the pins after that has no effect. Keep
the pins stable from reset until the end of cycle 573.

A write transfers the two register address bytes, most significant first, then
data bytes, each acknowledged. A read either follows a write of the two
address bytes with a repeated start, or starts at the address that the last
transaction left. The target sends data bytes until the controller does not
acknowledge one. The register address increments after every data byte, and
wraps from 0xFFFF to 0x0000. Writes to read-only or unused addresses are
acknowledged and discarded, and reads of unused addresses return 0x00, as in
Register access. A write of only one address byte leaves the address as it
was.

The target does not acknowledge its address in reset or during
initialization, and ``i2c_sda_oe`` stays low there. A transaction that started
before initialization ended, including one cut by a reset, is ignored up to the
next start or stop condition, so none of its bytes is acknowledged or written.
A transaction in which SCL has not changed and no start or stop has been seen
for more than 1 ms (360,000 cycles) is ended: the target releases SDA, returns
to idle and counts in ``I2C_TIMEOUTS``. The timeout detects a stalled bus, so
a long transfer that keeps SCL running (more than about 11 bytes at 100 kHz)
is not ended. Only the target's own part of a transaction is timed, from a
start condition to the next stop or start. Timing ends after an address byte
that is not its own and after a read byte that the controller does not
acknowledge, and a transaction that started during initialization is not timed.

The target changes SDA only while SCL is low, 112 cycles (about 310 ns) after
the SCL falling edge at the pin, except that a timeout releases SDA at once.
Each byte write reaches the configuration unit after the acknowledge of that
byte has been sent, 22 cycles after the ninth SCL rising edge of the byte at
the pin, and commits by the rules of Epoch switch. Both delays can be one cycle
shorter, depending on where the pin edge falls against the clock. The target
reads a data byte from the registers only when it is about to send it. It
fetches the first byte at the SCL falling edge after the last bit of the device
address, and each later one at the SCL rising edge at which the controller
acknowledges the byte before it. A read that clears flags (``STATUS``)
therefore clears only what is sent, and the address steps past the last byte
sent even when the controller does not acknowledge it.
