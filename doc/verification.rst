Medway-SF verification
======================

The block is checked by self-checking simulations in Verilator. Top-level
tests drive the hit ports from a chamber front-end model, capture every link
word and compare each frame bit for bit with a transaction-level reference
model written from the interface specification. A back-end receiver model
checks alignment, CRC and latency while the simulation runs. The hardest units
(the voter's read-modify-write path, the collector's suppression and ranking
and the fitter's arithmetic) also have testbenches of their own.

Flow
----

A top-level test runs in three steps:

#. ``dv/tb/msf_config_gen.py`` writes the configuration of the test
   (geometry, offsets, coefficients, cuts) as a configuration file.
#. The testbench (``dv/tb``) loads the configuration by backdoor deposit after
   initialization, runs the stimulus of the test and writes a run log.
#. ``dv/model/msf_check.py`` feeds the run log to the reference model
   (``dv/model/msf_model.py``), compares every frame and counter, and
   measures the targets.

A test passes only when all three steps pass. Every simulation starts from a
random initial state (``--x-initial unique`` and a seeded
``+verilator+rand+reset+2``) with assertions on.

The generator and the checker take the sizes of each build from one table in
the reference model. The generator places the layers 32 z units apart,
centred on z = 0. A chamber of fewer than 256 strips gets a pitch of one eighth
of its strips instead (8 in the reduced build), so that a track at 45 degrees
still crosses every layer inside the chamber.

Configuration file
------------------

One record per line, fields separated by spaces, numbers in hexadecimal:

=====================================  ===================================================
Record                                 Meaning
=====================================  ===================================================
``B <bank> <offset> <byte>``           byte at bank offset of physical bank 0 or 1, in the
                                       layout of the interface specification
``G <address> <byte>``                 global register byte
=====================================  ===================================================

Bank bytes not listed are zero, and global registers not listed keep their
reset values. The testbench deposits global bytes into the global registers in
phase 1 of crossing 0, so they act on every crossing from crossing 1. It
deposits bank bytes into the backdoor arrays of ``msf_config`` (see the design
document) in crossing 64, after initialization and before the first hit.

Run log
-------

One record per line, fields separated by spaces. Crossing numbers are decimal
and count from crossing 0 after the most recent reset. Data values are
hexadecimal.

=========================================================  ===================================================
Record                                                     Written when
=========================================================  ===================================================
``R``                                                      reset ends; crossing numbering restarts
``H <xing> <port> <layer> <strip> <bcid> <bcr> <pair>``    a strip or a pair is transferred in crossing xing
                                                           (layer is the chamber layer, strip the first
                                                           strip, pair 1 for a pair and 0 for a single
                                                           strip, decimal; a record without the pair field
                                                           is a single strip)
``F <xing> <w0> ... <w8>``                                 the nine words sent in crossing xing
``T <xing> <intercept> <slope> <mask>``                    truth of a track of crossing xing (decimal floats, 1/8
                                                           strips and 1/8 strips per z unit; mask of layers
                                                           hit, hexadecimal)
``A <xing>``                                               an apply is received in crossing xing
``K <xing> <phase> <codeword>``                            a fast command is transferred in crossing xing
                                                           (phase decimal, codeword hexadecimal)
``P <xing> <phase>``                                       ``cal_pulse`` is high in crossing xing
``W <xing>``                                               the testbench clears the fit result of crossing
                                                           xing in the framer before its frame is built
``O <xing>``                                               the testbench holds back every close of the merge
                                                           from crossing xing on, until the next resync
``U <xing> <bank> <offset> <byte>``                        a bank byte is deposited in crossing xing
``S <xing> <phase> <address> <byte>``                      a register byte written over I2C is acknowledged;
                                                           xing and phase (decimal) are those of the ninth
                                                           SCL rising edge of the byte
``Q <xing> <phase> <address> <byte> <khz>``                a register byte is read over I2C, with the value
                                                           seen, at the ninth SCL rising edge of the byte,
                                                           and the SCL frequency (decimal)
``N <index> <value>``                                      a counter value at the end of the run (index in
                                                           hexadecimal)
``C <option>``                                             a check option of the test: ``noframes``
                                                           (overflow tests), ``efficiency``, ``fit``
``E <xing>``                                               an upset hit state owned by crossing xing, whose
                                                           frame may then differ from the model
``Y <index>``                                              an upset must advance counter index (decimal) by
                                                           one
``V <cycle> <index> <register>``                           one copy of a voted register is flipped in the
                                                           cycle (decimal, from reset). Index is the unit's
                                                           ``VOTES_`` counter and register a number of the
                                                           register within the run (both decimal)
``X <index>``                                              counter index (decimal) is not predicted in this
                                                           run
=========================================================  ===================================================

The model decodes the ``K`` records as the decoder must. It takes from them the
crossing resets (BCID and BCR count of every crossing), orbit marks,
calibration pulses, resyncs and applies, and adds to the applies the crossings
of the ``A`` records. A fit result cleared in the framer makes a frame without segments
and, with ``WATCHDOG`` above zero, a watchdog resync 16 crossings later. The model
takes the bank and epoch of every crossing from the applies and the ``U``
records. The ``epoch`` test sends its applies as fast commands, as the other
epoch tests do, and it deposits bytes only into the shadow bank, well away
from an epoch boundary or a copy. The model cannot place the end of a copy exactly, so an apply
received less than 520 cycles after a drain ends fails the check.

The ``watchdog_close`` tests make a crossing without a close. They force
``u_merge.close_now`` low once crossing 149 has closed and release it in
phase 0 of the resync crossing, so crossing 150 and every later one stay
open. No hits are sent for the crossings between 150 and the resync, which
wait behind the held close and are discarded, so that no port queue fills.
The runs are started with ``+merge_deadline_held=150``, which waives the
merge checker's deadline assertion while crossing 150 is the oldest open
crossing, and only in the first such stretch of the run. The deadline of every
other crossing is still checked, and the testbench fails a run whose plusarg
does not name its held crossing. The testbench requires exactly
one watchdog resync, no command resync, no forced close and no queue drop,
and the receiver model expects alignment frames in the 14 slots from the
resync on.

==========================  ==========  ===========================================
Test                        WATCHDOG    Stall and resync
==========================  ==========  ===========================================
``watchdog_close``          2           close check in 162, resync at 163, before
                                        the frame of 150 is due
``watchdog_close_late``     4           close check in 164, the crossing in which
                                        the frame of 150 leaves, resync at 165
``watchdog_close_slot``     8           slot check in 165 finds the frame of 150
                                        without a fit result, resync at 166, so the
                                        frames of 150 and 151 leave
==========================  ==========  ===========================================

In ``watchdog_close_late`` and ``watchdog_close_slot`` crossing 150 carries
K + 2 tracks through cells far apart in slope, so that it would overflow its
candidates if it closed. Its frame must still carry the CANDIDATES flag clear.

The model reads an ``O`` record of crossing k as k and every later crossing
before the next resync never closing, so none of them counts a candidate
overflow. With ``WATCHDOG`` = M above zero the close check finds k open in
crossing k + 10 + M, and the slot check finds its frame without a fit result in
crossing k + 15. The first of the two at which k is still live places the
resync in the crossing after it, so a margin of 5 or more gives k + 16. A frame
of a held crossing sent before that resync has no segments, and the checker
compares its flags, the CANDIDATES flag included, and its epoch and BCID. It
only bounds the status of every held crossing after k, because their clusters
may still wait in the port queues. The check log reports how many held frames
belong to crossings that would have overflowed their candidates had they
closed.

The model commits every ``S`` record into the shadow bank that is current at
its crossing, and holds one received from the first crossing of an epoch to the
end of its drain until after the copy. A ``COEF`` entry commits at its byte 14,
and the multi-byte global registers at their highest byte. The interface
specification commits a write within a few cycles of the ninth SCL rising edge,
and the model takes that as at most 64 cycles. A write whose window holds the
first crossing of an epoch fails the check, so tests keep writes away from it.
The model does not follow an accepted change of ``ORBIT_LENGTH`` and fails the
check on one.

The model also predicts every ``Q`` record from its own register file: both
banks, the global registers with their staging and refusals, the ``STATUS``
flags and their clearing by a read, ``EPOCH``, unused addresses and the capture
of multi-byte registers. A byte is fetched between 11 and 8 SCL periods before
its record, so a read of a bank, ``STATUS`` or ``EPOCH`` whose fetch window
holds an epoch switch, a copy or a refused apply is reported and not compared.
A counter byte is compared with the counter's ``N`` record, so tests read
counters only after their traffic has ended. Reads that the model cannot
predict (a byte of a multi-byte register read without its capture, the vote
counters and ``I2C_TIMEOUTS``) are counted in the check log. The testbench
compares every byte it reads with its own image as well, and checks the vote
counters and ``I2C_TIMEOUTS`` itself.

The model takes each ``H`` record as one transfer. It finds the lateness once
for both hits of a pair, so a pair is accepted or dropped whole and a dropped
pair counts two hits. A pair at the last strip of its layer counts in
``PAIRS_AT_LAST_STRIP`` whatever its lateness and is then a single hit. The
model masks each hit of an accepted pair on its own and takes the two hits in
strip order through the cluster rule, with the mask and the cluster width of
the bank of the crossing that the pair belongs to. ``PAIRS_AT_LAST_STRIP`` is
checked exactly, also for a pair transferred in the crossing before a resync,
because the interface specification counts the transfer.

The ``pairs`` test starts with a cluster width of 3 in both banks and strips
41 and 52 masked on every layer. It deposits a width of 1 and a mask of strip
102 of layer 0 into the shadow in crossing 100, applies them from crossing
112, deposits a width of 2 in crossing 190 and applies it from crossing 202. A
resync acts in crossing 232. The front-end model sends a pair at the last
strip of a layer for a cluster that runs one strip past the layer. In
crossings 130 and 160 one port (port 0, then the last port) gets a pair in
every cycle from cycle 65 to 77 of the crossing, while the other port holds
its close marker of the crossing behind twelve pairs sent in cycles 51 to 62.
In cycle 68 a pair of the next crossing on the second layer of the filled
port leaves a cluster open into that crossing's close in cycle 72. No crossing
gets more than four pairs on a layer there, so no hit buffer overflows. The
burst is kept that short because a marker written behind a nearly full queue
of single-strip clusters reaches the merge about 30 cycles later, past its
vote deadline. The testbench requires
that the filled port saw ready low at least once, and the checker requires
every frame and counter to match the model.

The test is run in two parts. The ``pairs_width_one`` run sends the width-1
cases of crossings 118 to 124 (shapes, masks, last strips and a close) and
the tracks of crossings 113 to 125. The ``pairs`` run sends everything else,
including both ready-margin bursts. Each run keeps every deposit, apply and
resync and makes every random draw of the whole test, so each case has the
same crossing, traffic and configuration in its run as in the whole test.

The model compares the frame of a crossing whose hit buffer overflows only
when the overflow cannot change it. The fitter reads centroid values alone,
so the kept clusters of a layer show it the same centroids, whichever
clusters overflow, when each distinct centroid of the layer has more copies
than the layer drops. The fields of any other overflowing crossing are
checked without its segments. The ``hitbuf_overflow`` test keeps to that
rule. In one crossing of every six it sends a track through one cell and
overflows in one of three ways, taken in turn. In the first the track's
cluster on one layer has ``HB_SLOTS`` + 1 to ``HB_SLOTS`` + 3 copies. In the
second two layers of two ports overflow, one of them with three of its
copies moved three strips away. In the third one layer gets ``HB_SLOTS`` + 1
copies late, in the next crossing, interleaved on the port with copies of the
same cluster for that next crossing, which fill its own buffer exactly and
must not overflow it. The copies take a vote cycle each, so overflowing
crossings are kept apart to stay inside the vote bandwidth.

The ``epoch_in_flight`` test switches the epoch twice while tracks of all six
older crossings are still arriving. Twelve crossings before each apply it
picks six cells and loads the shadow. For the first switch it sets a cluster
width of 1, masks the first strip of every odd-layer cluster of those cells
and moves the offsets of layer 0 up by one bin, and for the second it restores
all three. Each of the six crossings before the first crossing S of the new
epoch gets a track through one of the cells. Its even layers arrive in its own
crossing and its odd layers from phase 2 of S on, each at the lateness of its
crossing, so they are clustered, masked and voted with the old bank after S
has started. Crossings S and S + 1 repeat the cells in the new bank. In S a
hit of S - 6 arrives in the last cycle and one of S - 7 in phase 3. A second
apply is sent in S + 1 after the first switch and in S + 12 after the second,
and both must be refused. After the second copy the test reads ``STATUS`` and
``EPOCH`` through the pins and expects the refusal flag and epoch 2. In the
small build random traffic runs in every fourth crossing throughout.

In the large build the test keeps its load within the loss target's
occupancy, a Poisson mean of 6 clusters per crossing. Each crossing draws a
Poisson count of single-strip clusters, and a track that the test sends in
the crossing takes its share of that count. The tracks of the six old
crossings are sent as single strips, and the six cells are repeated one at a
time in every other crossing from S on, with single strips on even layers.
The wider traffic that the small build keeps gave the large build 128 and
157 clusters at width 1 in crossings S - 6 to S + 1 of its two switches, more
than one vote a cycle can take by the vote deadlines, so no design could pass
it.

The ``queue_budget`` and ``queue_limit`` tests each send three cases, 24
crossings apart. The ``queue_limit`` run sends its first two cases, and the
``queue_limit_every_port`` run sends its third alone, in the same crossing.
In a case crossing n carries a track through one cell. The first-layer cluster of the track on a late port arrives at lateness 6, in
crossing n + 6, behind a run of single-strip clusters of crossings n + 1 to
n + 6 on the same port. The late cluster stays open until the window of n
closes, so every cluster and close marker that its port writes before then
is ahead of it in the queue. Every other layer of the track is sent at the
start of n.

=====================  ====================================================  ===========================
Case                   Late ports and their runs                             Other ports
=====================  ====================================================  ===========================
``queue_budget`` 1     every port, 5 (small build 20) clusters in the        none
                       cycles before cycle 54, late cluster in cycle 61
``queue_budget`` 2, 3  port 0, then the last port, 20 (36) clusters in the   a cluster in every third
                       cycles before cycle 54, late cluster in cycle 61      cycle (every cycle) from
                                                                             the start of the run to
                                                                             cycle 62
``queue_limit`` 1, 2   port 0, then the last port, a cluster in every cycle  as above
                       from cycle 18 (9) to 53 and in every other cycle to
                       62 on its second layer, late cluster offered from
                       cycle 54
``queue_limit`` 3      every port, 9 (30) clusters in the cycles before      none
                       cycle 54, late cluster in cycle 61
=====================  ====================================================  ===========================

The runs of ``queue_budget`` are sized from the merge's share of one grant a
cycle, counting the clusters and markers written ahead of each late cluster,
to stay inside the close budget of the design document. The runs of
``queue_limit`` go past it. Its first two cases hold the late port at its
ready limit, and the late cluster is taken at the first cycle with ready high
from cycle 54 on. The interface specification counts such a burst as overload but gives no
exact bound, so ``queue_limit`` expects what the reference model predicts,
which is no drop. Both tests fail
unless every late cluster is transferred at lateness 6, and require no late
hit, queue drop, forced close or hit-buffer overflow and every frame equal to
the model. ``queue_limit`` also requires ready to fall on the late port of its
first two cases. Each case reports its own queue drops and forced closes.

The ``table_errors`` test turns the scrub off and flips one bit in every word
of the live strip masks, offsets and coefficient sets before its traffic
starts, so every datapath read of the run meets a single error. It sends the
mixed tracks and noise of ``random`` and a track in every third crossing,
a mean of about 7 clusters per crossing in the large build and 3.5 in the
small one. Every frame must equal the model, which knows nothing of the
errors. No voted register may be corrected, and ``ECC_CORRECTED`` and
``ECC_UNCORRECTABLE`` must stay at zero, because the scrub is off and
datapath reads correct a single error without counting it. At the end of the
run every live word must still differ in exactly one bit from the code of its
configured value, which fails a run whose flips missed the live tables or
were written over. A run without any segment fails the fit check.

The large build does not take the load of ``table_errors``. Its run
(``large:table_errors:1``) force-closes crossings and drops clusters, with
the tables clean as well, and is listed as failing. ``table_errors_occupancy``
takes the same configuration, flips and checks and keeps the track of every
third crossing, but replaces the mixed traffic with a Poisson count of noise
clusters of mean 3.5. With about 7 clusters in each track it offers 5.85
clusters per crossing, within the loss target's occupancy. It runs in the
large build only, because the small build passes ``table_errors`` at the full
load.

Hits transferred in the crossing before a resync may be flushed before they are
counted, so the checker accepts ``LATE_HITS`` and ``OUT_OF_WINDOW_HITS`` in a
range for them. It also fails two cases that the interface specification does
not settle, so tests avoid them: a resync that acts before the epoch switch of
an accepted apply, and a calibration command that acts in the crossing of the
pending pulse.

Test plan
---------

==============================================  =====================================================
Case                                            Test
==============================================  =====================================================
Tracks, noise and jitter on fixed seeds         ``random``, every build
Back-to-back hits on one cell                   ``same_cell``
A hit at lateness 6 and one at lateness 7       ``lateness``
A pair whenever two strips of one cluster are   every top-level test, both builds
adjacent, a single strip otherwise
A pair extending the open cluster, pairs split  ``pairs`` (widths 3 and 2) and
by a cluster width of 3, 2 and 1                ``pairs_width_one`` (width 1), both builds
                                                (width 0 in the model self-test)
A pair with its first or its second strip       ``pairs`` and ``pairs_width_one``, both
masked                                          builds
A pair at the last strip of every layer, alone  ``pairs`` and ``pairs_width_one``, both
and after an open cluster, its segment along    builds
the chamber edge and ``PAIRS_AT_LAST_STRIP``
(DR-28)
A pair at lateness 6, a pair and a pair at the  ``pairs``, both builds
last strip at lateness 7
A pair in the last cycle of a window extending  ``pairs`` and ``pairs_width_one``, both
an open cluster, a pair in the close cycle      builds
Pairs of the last crossing of an epoch sent     ``pairs``, both builds
after the switch and of the first crossing of
the new epoch on the same strips, a strip
masked only in the new bank
Pairs around a resync: accepted and discarded,  ``pairs``, both builds
late, out of window and at the last strip
Back-to-back pairs at cluster width 1 on one    ``pairs``, both builds, twice on different
port while its head marker waits for the other  ports
port, a close in the same cycles; ready must
fall and no cluster is lost or reordered
(DR-27)
Hits of crossings before the first live one     ``lateness``
Saturation with duplicate clusters              ``saturation``
Crossing-counter wrap at the orbit length       ``orbit_wrap``
Reset in mid-traffic, hit in the first cycle    ``reset_mid``
after reset
Burst at the end of the window (no frame lost)  ``burst``
Flood of one port past the deadline, recovery   ``flood``
Hits at both edges of an intercept bin          ``bin_edge``
Late clusters at lateness 6 behind later        ``queue_budget``, both builds
clusters on their ports, within the close
budget, every port late or one port late with
the others busy
A cluster at lateness 6 behind a port held at   ``queue_limit``, both builds
its ready limit, the other ports busy (DR-27)
Every port late past the close budget           ``queue_limit_every_port``, both builds
Loss at Poisson mean 6 over 100,000 crossings   ``loss``, both builds, seeds 1 and 2
Highest Poisson mean without loss in steps of   ``loss-occupancy``, small build, seed 1
0.5 from 6
Efficiency at 5% noise                          ``efficiency``
Fit accuracy against NumPy                      every test with segments
Epoch switch, drain, copy, refusal, posting     configuration unit test
Epoch switch under traffic, refused apply,      ``epoch``, both builds
partial updates carried by the copy
Every fast command clean, with one and two bit  ``fcmd``, both builds
errors (every two-bit error of every
command), unassigned codes, two or three
commands in one crossing, commands in
initialization and in its first cycle after
Crossing resets moving the BCID back while      ``bcr_move``, both builds
late hits arrive, BCR count wrap (DR-6, DR-18)
Orbit marks at and off the orbit start, wrap    ``orbit``, both builds
at a configured orbit length, BCR_VALUE at
and past the orbit end
Resyncs in mid-traffic, one inside the          ``resync``, both builds
alignment frames of another, late hits of
discarded crossings, a calibration pulse
pending across the resync
End-of-window bursts with the watchdog on and   ``watchdog_burst``, both builds
no resync (DR-1)
A fit result lost in the framer and exactly     ``watchdog_stall``, both builds
one watchdog resync, recovery after it (DR-1)
A crossing without a close by its deadline      ``watchdog_close``, both builds
plus the margin, exactly one watchdog
resync, recovery after it (DR-1)
The frame of a crossing without a close sent    ``watchdog_close_late`` and
before the resync, placed by the close check    ``watchdog_close_slot``, both builds
and by the slot check, CANDIDATES clear on a
crossing that would overflow
Closes stopped from one crossing until a        fitter unit test, both builds
resync, no fit result for any crossing still
open at its candidate read
A close marker dropped for bad parity, alone,   merge unit test, both builds
on one port for two crossings four apart
under traffic, and with its port idle past
the deadline (DR-24)
A sweep dropped in one lane's read stage        voter unit test, both builds
under a backlog, repeated within 800 cycles,
crossing k + 128 voting from an empty cell
(DR-26)
Two sweeps issued in consecutive cycles and     voter unit test, both builds
dropped in consecutive cycles in the modify
stage, in one lane and in two lanes, both
words swept again within the bound
Calibration pulses after a delay, answered by   ``calibration``, both builds (delay 5 large, 0
the front end, a second one while pending       small)
Apply, resync in its drain, accepted apply      ``epoch_resync``, both builds
(DR-8)
Every register class through the pins, mostly   ``regs``, both builds
at 1 MHz: refused and staged orbit lengths,
staged ``BCR_VALUE``, read-only and unused
addresses, a sample of every table in the
shadow, after an apply in the live range and
in the copied shadow, read capture, increment
across range boundaries, wrap,
current-address reads, a wrong target
address, a write at 400 kHz, reads at
100 kHz and 400 kHz, glitches, a stalled
read returned to idle by the timeout,
counters through the pins
Reset alone, reset values through the pins      ``reset_alone``, both builds
Reset with hits in flight, in a held I2C        ``reset_ports``, both builds
write, with a calibration pending and while
the target drives SDA; a waiting hit and a
fast command in the first cycle after every
reset, an I2C start in that cycle after one,
an address acknowledge due in initialization,
commands in initialization; normal operation
after
Apply with six crossings in flight, second      ``epoch_double``, both builds
apply in its drain refused and flagged in
``STATUS``, apply after the copy
Apply with tracks of all six older crossings    ``epoch_in_flight``, both builds
arriving after the switch, width, masks and
offsets changed, a second apply refused early
and late in the drain, hits at lateness 6 and
7 in the first crossing of the epoch
Clusters beyond the hit-buffer slots of one     ``hitbuf_overflow``, both builds
layer, of two layers, and late into a crossing
whose own buffer is filled exactly
A single-bit error in every word of the live    ``table_errors``, small build (the large
strip masks, offsets and coefficient sets with  build's run is listed as failing), and
the scrub off, read by tracks and noise, with   ``table_errors_occupancy``, large build
``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE``
left at zero
Two partial updates over I2C, each applied,     ``epoch_partial``, both builds
the second epoch holding both (DR-7)
Shadow rewrites over I2C at full traffic, a     ``epoch_rewrite``, both builds
write held through the drain and committed
after the copy
Three flops per voted bit after synthesis       ``make synth``
2,000 upsets in voted and protected state       ``upsets``, every build
Accumulator upsets confined to one crossing     ``accumulator_upsets``, both builds
Upsets in parity-checked queue and pipeline     ``dr5_upsets``, both builds
fields (DR-5)
Two voted registers of one unit, two port       ``upsets`` and ``dr5_upsets``, both builds
heads and two lane stage fields in one cycle
(DR-21)
Two sweeps dropped in consecutive cycles, in    ``sweep_upsets``, both builds
one lane and in two lanes, no frame changed
Upsets in every voted register of the I2C       ``i2c_upsets``, both builds
target during register writes and reads at
1 MHz
A close marker dropped for bad parity, alone    ``marker_upsets``, both builds
and two of one port four crossings apart
A copy of the collector's close bank flipped    collector unit test, both builds
in the central and a lane group's register in
the cycle after a close, upsets in every
voted register of the collector under traffic
==============================================  =====================================================

Measures
--------

Loss. The loss run draws a Poisson cluster count of mean 6 for every
crossing, takes one cluster per layer from a track in half of the crossings
with at least that many, and sends each cluster with an arrival jitter of 0 to
6 crossings. Each port of the front-end model sends its released clusters in
deadline order, two adjacent strips of a cluster as one pair and a last odd
strip alone. When a new cluster would make its port miss a deadline, even
in that order, its release is moved earlier, down to the start of its
crossing, so the jitter is bounded by the time the port's queue leaves it and
the model keeps its own lateness contract. When no earlier release meets
every deadline, the model also tries later releases inside the window. A
cluster that no release can deliver in time is counted, and the model checks
it against a bound that no sending order can beat: more transfers due by its
deadline than the port has cycles since their crossings began. The run counts
strips, not transfers, in every figure it reports. Such a strip
is a bandwidth limit of the build, not a fault of the front-end model. Shadow
writes of offsets, mask bytes
and coefficient entries run over I2C at 1 MHz for the whole run, with the
scrub enabled.

The run fails on any of these:

* a late or out-of-window hit, or a strip that the front-end model delivered
  after its window;
* a queue drop, forced close or hit-buffer overflow;
* a queue, pipeline or cell parity error;
* a cycle in which the block held back a waiting hit;
* a cycle in which the voter raised ``vote_stall`` (DR-3).

The run reports how many clusters the front-end model released earlier and
by how many cycles in total.

The Poisson mean comes from ``+loss_mean`` (6 unless given). ``make loss``
runs both builds with seeds 1 and 2. ``make loss-occupancy`` runs the small
build with seed 1 over 100,000 crossings at each mean in ``LOSS_MEANS`` (6 to
9 in steps of 0.5 unless given), in that order, stops at the first mean at
which the run fails and reports the last mean at which it passed. Each mean
draws its own traffic, so the figure holds for that seed only.

Efficiency. A track that hits at least 6 of 8 layers (3 of 4 in the small
build) counts as found when one segment of its crossing was fitted to at least
``MIN_LAYERS`` hits that lie within 1.5 strips of the track. The measure judges
the finding. How close the fitted line lies to the track depends on the
chamber's strip resolution and is not part of it.

``make efficiency`` runs 20,000 crossings of each build with seed 1 and sends a
track in every even crossing. The bank holds the settings below. Each offset
is ``z`` times the centre slope of its bin, rounded, where bin s of NS spans
16 / NS eighths of a strip per z unit from -8. The coefficients are computed
from ``Z_POS`` as in the interface specification (Fit arithmetic).

=========================  ========================  ========================
Setting                    Large build               Small build
=========================  ========================  ========================
``Z_POS`` of layers 0 up   -112 to 112, step 32      -48 to 48, step 32
``THRESHOLD``              3                         2
``CLUSTER_WIDTH``          3                         3
``ROAD_WIDTH``             48                        64
``MIN_LAYERS``             4                         3
Layers a track misses      0 to 2, at random         0 or 1, at random
=========================  ========================  ========================

A track has a slope drawn uniformly from -8 to 8 eighths of a strip per z unit,
which is plus or minus 45 degrees with z in strip pitches, and an intercept at
z = 0 drawn uniformly over the chamber, at least ``8 * max|z| + 24`` eighths of
a strip from either edge. Every cluster, of a track or of noise, is 1 to 3
strips wide at random and arrives with a lateness drawn uniformly from 0 to 6,
inside its window. Noise occupancy of 5% per layer means that each layer
carries a noise cluster at a random strip in 5% of the crossings, drawn
independently for every layer and crossing.

Fit accuracy. For every segment the checker repeats the least-squares fit of
the segment's own hits in double precision with NumPy and compares slope and
intercept in units of their least significant bits. The accuracy rule holds
only for coefficients computed from the ``Z_POS`` registers of the same bank
(Fit arithmetic in the interface specification). A test that writes other
coefficients, such as ``epoch_rewrite``, gets its segments of that mask and
epoch judged against the stored coefficients evaluated in double precision
instead, with the same 1 LSB limit, and the checker reports them apart.

Upsets. The ``upsets`` test injects 2,000 single-bit upsets during random
traffic, alternating between one copy of a voted register and one bit of an
ECC-protected table word. The voted registers are visited in a shuffled
order, so that each pass hits every register once, and a register takes
copies a, b and c on its successive passes. The table upsets take the
even-strip and odd-strip mask tables, offsets and coefficient sets of bank 0
and bank 1 in turn, and every table of each bank must take at least one. The checker
bound to every ``msf_tmr_reg`` enters its register in the injector's list, and
the test compares that list, with widths, against the voted-register tables
of the design document, so a register missing from either side fails the run.
A table word is hit again only after the scrub has written it back. Every
frame must match the model bit for bit.

Every 50th upset is preceded by a pair: one copy each of two different voted
registers of one unit counter, flipped at the same clock edge. The pairs take
the eleven ``VOTES_`` counters in turn, so each unit takes three or four, and a
pair may join two sub-units that share a counter (the decoder and the
watchdog, the voter and the hit buffer, two intake ports). Eight cycles later
the testbench requires the unit's counter and ``VOTE_MISMATCHES`` to have
grown by exactly two, and it names the pair's cycle and registers when they
have not.

A voted upset writes a ``V`` record, and the reference model applies the
counting rule of the interface specification to them: every register
corrected in a cycle counts once in its unit's ``VOTES_`` counter and once in
``VOTE_MISMATCHES``, so two registers of one unit in one cycle count two and a
register flipped twice in one cycle counts one. Every other upset writes a
``Y`` record for each counter it must advance: ``ECC_CORRECTED`` for a table
word, ``QUEUE_PARITY_DROPS`` for a queue entry that reaches the merge flipped
and ``PIPE_PARITY_DROPS`` for a voter lane stage field. In a run with upset
records the checker requires ``QUEUE_PARITY_DROPS`` to ``ECC_UNCORRECTABLE``
and every ``VOTES_`` counter to equal the model's count exactly, except a
counter named by an ``X`` record. The testbench checks the same counts at the
end of the run.

The ``accumulator_upsets`` test flips 300 bits of accumulator words. The cell
belongs to the latest crossing with its bank and tag, and the run log names
that crossing when it can still be open. Its frame may differ from the model,
and every other frame must match bit for bit. ``CELL_PARITY_ERRORS`` is not
predicted exactly, because a write already in flight can overwrite a flipped
cell before it is counted, and a bad cell may wait one sweep pass, which
outlasts the end of the run. It must not exceed the cells hit.

The ``dr5_upsets`` test alternates between two kinds of upset, 150 each. One
flips a bank, sequence, marker or parity bit of a queued port entry, in the
head register if the entry is at the head and in the array otherwise. The
injector notes which pop of the port will carry the entry, and a monitor
bound to each intake port requires that this pop carries it flipped, that no
head with bad parity stays at its port for a cycle, and that both the head
register and the array are hit in the run. A monitor bound to the merge
records its parity drops. Every entry that leaves its port with bad parity
must be dropped and counted in ``QUEUE_PARITY_DROPS``. The other flips one bit of a parity-checked stage register of a voter
lane (the read, modify and write stage fields and their parity bits), taking
the fields in turn. Each must count exactly once in ``PIPE_PARITY_DROPS``. In
both cases the run log names the crossing of the entry or of the operation in
the stage, and only that crossing may differ from the model.

Every tenth upset also flips two lane stage fields in one cycle, either in two
lanes or in two stages of one lane (two fields under one stage parity would
cancel), and both must count. Another tenth flips the parity of the head
entries of ports 0 and 1 in one cycle, in their head registers in the merge.
Both entries must leave their ports with bad parity, and the merge must
report two parity drops in one cycle.

The ``sweep_upsets`` test drops two voter sweeps issued in consecutive
cycles, 40 times, alternating between one lane and two lanes, while the
``burst`` traffic runs. The bursts keep the voter busy long enough to build
sweep credit, so sweeps follow each other in the idle cycles after them. The
injector waits for the two low bits of ``u_voter.u_sweep_repeat`` (sweeps
issued one and two cycles before) to be set, flips one modify-stage field of
the chosen lane under the older sweep, and in the next cycle one under the
younger sweep. The hook must report both modify stages valid, and each flip
must count once in ``PIPE_PARITY_DROPS``. A dropped sweep changes no
crossing, so the run log names none and every frame is compared bit for bit.
The voter unit test makes the same two drops and also checks that both words
are swept again in the lanes that dropped them, within the visit bound.

The ``i2c_upsets`` test flips one copy of a voted register of the I2C target
every 100 to 300 cycles while it writes two shadow offsets and ``CAL_DELAY`` at
1 MHz and reads them back, with ``WATCHDOG`` from the current address, under
hit traffic in every fourth crossing. A byte costs 3,240 cycles at 1 MHz, so
the test keeps to these five transactions, about 84,000 cycles. The registers
are taken in turn and each takes copies a, b and c on its successive upsets.
Every byte read is compared with the testbench's own image and with the
model, and every upset writes a ``V`` record, so ``VOTES_I2C`` and
``VOTE_MISMATCHES`` must match the model exactly. The testbench also requires
every register hit in all three copies and no I2C timeout.

The ``marker_upsets`` test runs random traffic for 300 crossings and flips the
parity bit of a close marker in a port queue while it waits behind the head.
To hold the marker there, the test sends a cluster on each layer of the port
late in the window, so the marker is written behind them at the close. It drops
one marker alone and then the markers of crossings k and k + 4 of one port,
and it moves to a later crossing when a marker is not caught. A dropped marker
changes no frame, because a port writes its clusters of k ahead of its marker
of k and the crossing closes no later than its deadline, so every cluster of k
is voted by then. The run log therefore names none of these crossings and
every frame is compared bit for bit. The testbench follows each dropped marker
to the merge, finds the next marker of its port and the close of its crossing
(``m_close_valid`` of the merge), and requires a normal close at most three
cycles after both that marker and the markers of the crossing on the other
ports have reached the merge. If they reach it too close to the deadline, the
crossing may be force-closed, and the run log names it. ``FORCED_CLOSES`` must
count only those, and ``QUEUE_DROPS`` must stay at zero.

Invariants. Two checkers run in every top-level test. The voting checker,
bound to ``msf_tmr_reg``, requires that the output is the bitwise vote of the
three copies, that ``mismatch`` is high exactly when the copies differ and
that every difference is gone one cycle later. The port checker, bound in
``msf_top``, requires that every unit's copy of ``init_busy`` and
``resync_load`` equals the timer's register and the OR of both resync
sources in every cycle, and the voter and collector checkers require the
same of the copies of each lane group. The epoch checker, bound in
``msf_top``, records the bank, epoch and epoch-start flag of every crossing
from ``xing_bank``, ``xing_epoch`` and ``xing_epoch_first`` in its phase 1.
It requires that these entries never change while the crossing is in flight,
that a new epoch increments the epoch number and swaps the bank, and that the
mask reads of the intake ports, the queue entries, the clusters entering the
voter and the coefficient reads of the fitter use the bank of their own
crossing. The frame header of each crossing must carry its epoch and an EPOCH
flag exactly when its epoch differs from the previous crossing's. Fits of
consecutive crossings overlap by ten cycles, so a coefficient read in the
overlap passes with the bank of either crossing. The concurrent assertions of
the epoch proof run in the same checker (see Formal): no table, coefficient or
banked register write enable targets a bank that a live crossing uses, the
live bank is bit 0 of the epoch number, and a frame is sent only for a live
crossing, with the epoch and flag of its start.

Every checker in ``dv/checkers`` binds itself into its RTL module and names
signals from that module or, upward, from the instances of ``msf_top``, so it
compiles under any testbench that holds ``msf_top``. ``make lint`` elaborates
``msf_top`` of both shipped builds as the top level with every checker in
Verilator and slang, the cover checker with the testbench's ECC package. The
voting checker is left out, because it needs the upset package of the
top-level testbench. The same step fails if a checker names ``tb_top``,
``dut`` or ``$root``. Verilator's width warnings are off in this step,
because the checkers compare in 32-bit integers.

Gate-level test
---------------

``make gl-test`` runs one top-level test on the synthesized netlist of the
reduced build (``syn/msf_reduced.f``) that ``make pnr-synth`` writes. Its
testbench, ``dv/tb/tb_gl.sv``, reaches the block through its ports only. It
deposits, forces and binds nothing, so the same testbench runs on the RTL of
the reduced build with ``make gl-test-rtl``. It uses the front-end, I2C
controller, fast-command source and receiver models of the other top-level
tests, writes the run log described above and leaves the tables at their
reset contents, so its configuration file is empty. ``msf_check.py --build
reduced`` compares the log with the model.

Yosys reads the netlist with every ASAP7 cell taken as logic from the function
in its RVT Liberty file, flattens it and writes it for Verilator
(``syn/gl/gates.tcl``). The clock-gate cells have no function in the Liberty
files, so the script fails if the netlist uses one. Verilator has two states,
so the test compares function only, from a random initial state. Unknown
values are the job of ``make gl-reset``, which runs the netlist in Icarus with
the cell models of the PDK.

The test runs these steps:

#. Reset from a random state. Alignment frames leave until crossing 78.
#. Tracks and noise are sent in every crossing from crossing 65, one cluster
   in a hundred 7 or 8 crossings late. A crossing has no track (60%), one
   (30%) or two, each cluster is one or two strips wide, and every layer has a
   noise cluster in 5% of the crossings.
#. A calibration command is sent in crossing 68, and an orbit mark with one
   flipped codeword bit in crossing 70.
#. Under this traffic the shadow bank is written over I2C at 1 MHz: a mask byte
   (strips 20 and 21 of layer 1), the ``Z_POS`` registers, the six cuts
   (``THRESHOLD`` 2, ``CLUSTER_WIDTH`` 3, ``ROAD_WIDTH`` 64, ``MIN_LAYERS`` 2,
   ``QUAL_LAYERS`` 4 and ``QUAL_CHI2`` 40) and the coefficients of the mask
   with every layer, computed from the new z positions.
#. An apply is sent, and traffic goes on for 1,000 crossings in the new epoch,
   with a cluster over the masked strips in every 16th crossing.
#. Once the last frame has left, the live cuts, ``STATUS``, ``EPOCH``, the
   counters from 0x8100 to 0x8127 and ``PAIRS_AT_LAST_STRIP`` are read over
   I2C.

Before the apply every strip is its own cluster, every voted cell is a
candidate and every layer has z = 0, so segments have no fit to judge. After
it the fit of every four-layer segment is judged against NumPy. Every frame
is compared bit for bit, and so are the counters, the register reads and the
calibration pulse. The testbench fails on a receiver error, a missing
acknowledge or a parity, vote or ECC counter above zero. Each I2C byte takes
360 crossings, so the bus sets the length of the run.

=============================  =========  =======  ========  =========  ==================================
Run                            Crossings  Traffic  Frames    Wall time  Result
                                                   compared
=============================  =========  =======  ========  =========  ==================================
``make gl-test-rtl``, seed 1   39,453     15,045   39,375    10 s       fails, the ``PAIRS_AT_LAST_STRIP``
                                                                        read returns ``LATE_HITS``
``make gl-test``, seed 1       39,453     15,045   39,375    122 s      fails on the same read, run log
                                                                        identical to the RTL's
``make gl-test-rtl``, seed 1,  39,453     15,045   39,375    5 s        passes, 50 register reads and 15
after the counter-index fix                                             counters equal to the model
=============================  =========  =======  ========  =========  ==================================

The read failed because the configuration unit decoded five bits of the
counter index, so counter 32 read as counter 0. The netlist has not been
synthesized again since that fix, so ``make gl-test`` has not been run on it.

Crossings counts every frame slot from reset, and traffic the crossings with
hits. The wall time is that of the simulation alone. Converting the netlist
(about 218,000 cells, 495,000 gates and 32,272 flops when flat) takes about
4 minutes and 4 GB, and building the testbench on it takes about 40 minutes
with two jobs.

Planted faults
--------------

A planted fault is a one-line change of the RTL that a test must catch. The
rows are kept in ``dv/mutants/table.tsv`` with the file, line, class (control
or data), catching test, old text, new text and status of each. ``make
mutants`` applies every active row to its own copy of the RTL under
``mutants`` of the build folder (``BUILD``), builds the catching test in that
copy and fails when the test still passes. A build error or a wall-clock
time-out is never a kill. For each row it prints the result and the times of
the copy, the Verilator conversion, the C++ compile and the test, with the
compile-cache hits and misses, and for a kill the first failure line of the
make output. You can run chosen rows with ``scripts/mutants.py run --only``,
naming their units with ``--units``, and keep the copies of killed rows with
``--keep``. ``make mutants-check`` checks that the old text of every row is at
its line and counts the rows by status and class.

Rows are drawn by ``scripts/mutants.py draw --add``, which lists every line
of the named files that holds one of its fixed operators, sorts the lines into
control and data, shuffles each class with ``shuf`` and takes half of the count
from each. Lines already in the table are skipped, so a draw depends on the
table as it stood. A units list names the unit, file and catching test of each
file, and may limit a file to line spans. Rows M45 to M66 came from five draws,
made one after the other on the table that ended at M44. Each units list under
``dv/mutants`` is also its own random source, so you can repeat a draw with
``python3 scripts/mutants.py draw --add --units LIST --source LIST --count N``
at the commit that added the rows:

=======  ==========================  =====  ==========================================
Rows     Units list                  Count  Files
=======  ==========================  =====  ==========================================
M45-48   ``units_epoch.txt``         4      epoch control
M49-52   ``units_scrub.txt``         4      scrub lines of the tables and coefficient
                                            set
M53-58   ``units_config.txt``        6      rest of the configuration unit, SECDED
                                            encoder and decoder
M59-64   ``units_top.txt``           6      hit buffer, counters, CRC, voted register
M65-66   ``units_voted.txt``         2      counters, voted register
=======  ==========================  =====  ==========================================

The scrub list keeps to the scrub lines of ``msf_config_tables.v`` and
``msf_config_coef.v``. The fourth draw took no line of the counters or the
voted register, so the fifth draw covers those two files.

The rows of the configuration unit and the SECDED codec name
``unit-config-small`` as their test. The hit buffer and the voted register
name ``unit-fitter-small``, whose testbench holds the hit buffer and flips
copies of the fitter's voted registers, because a top-level build costs
several times more CI time. The counters and the CRC name
``top-small-random-1``. A random run without upsets fails on any vote
correction (``VOTE_MISMATCH`` and the per-unit vote counters), which catches
a wrong reset value of a unit's correction count. The fitter testbench adds
the hit buffer's corrections to the fitter's, so they must match the flipped
fitter bits there as well.

M58 and M62 left the table because they do not build. Each turns a generate
loop into one that counts down from zero. M55 survived the configuration
unit test until it wrote and read back strip-mask addresses whose layer or
byte field alone is out of range (small build). M56 turns the reset loop of
the strip-mask tables into one that counts down from zero. It builds, but
the simulator never leaves the first reset cycle, so neither the test nor
its cycle watchdog can run, and the row is waived with that reason.

The table holds 54 rows: 47 active (25 control and 22 data), five proved
equivalent and two waived. ``make mutants-prove`` runs the five proofs, and
a row is marked proved only when its proof passes:

=====  ==========================  =================================================
Row    Proof                       What is proved
=====  ==========================  =================================================
M22    ``dv/mutants/M22.eqy``      eqy, SAT strategy with induction up to depth 5,
                                   on ``msf_fit_arith`` at the large-build parameters
M40    ``dv/mutants/M40.sby``      SymbiYosys miter of ``msf_i2c_target`` at the
                                   parameters ``msf_top`` uses in both builds
                                   (timeout 360,000 cycles), k-induction at depth 2
M44    ``dv/mutants/M44.sby``      SymbiYosys miter of ``msf_watchdog`` with
                                   ``msf_timer`` driving it, k-induction at depth 2
M49    ``dv/mutants/M49.sby``      SymbiYosys miter of ``msf_config_coef`` at one
                                   layer (four coefficient words, RAM mapped to
                                   flops), k-induction at depth 2
M64    ``dv/mutants/M64.eqy``      eqy, SAT strategy, on ``msf_crc16`` at the frame
                                   widths of both builds (272 and 128 bits)
=====  ==========================  =================================================

Each miter holds the original module and the mutated copy, whose module is
renamed with a ``_mutant`` suffix, on the same free inputs. Reset is asserted
in the first cycle and is free afterwards, so it also covers a reset in
mid-operation. From the second cycle on, every output of the two copies must
match. Helper assertions relate the register states for the induction. Every
voted register, filter, synchronizer and mismatch flop matches, except the
mutated register, which may differ only where the row's reason says it is
never read: the I2C timer while the state is ``IDLE``, and the watchdog lag
while ``init_busy`` is high. The copies of a voted register can disagree in
the first step of an induction, so depth 1 does not prove either row.

The strap synchronizer and compare stage of the I2C target have no reset, so
the M40 miter assumes that they start alike in both copies. Its
``init_busy`` input is free. M44 holds only with the timer in the miter,
because the lag's reset value is read when ``init_busy`` is low in the first
cycle after reset, and the timer sets ``init_busy`` on every reset. The timer
drives the watchdog in ``msf_top`` and in the fast-command testbench as well.
Its resync input is free, which covers the resync that the watchdog feeds
back to it. Neither miter injects upsets.

M49 sets the reset value of the coefficient scrub's held double-error flag.
The flag is read only while a write-back is pending, and a write-back is
pending only in the cycle after a scrub read, which loads the flag. The RAM
has no reset and is written in the reset cycle from the state before it, so
the M49 miter assumes that both copies start alike, and asserts that the RAM
words, the voted copies and the held words match. The flag's logic does not
depend on the number of layers. At the small build's four layers the
induction did not finish in 15 minutes on this machine.

M64 sets the starting value of the CRC tap function to all ones. The loop that
follows writes every tap bit, so the taps, which are constants of elaboration,
come out the same.

M10 in the collector and M56 in the strip-mask tables stay waived with the
arguments in their rows.

A copy whose catching run passes its wall-clock time-out is ended with its
whole process group, so no hung simulator is left running.

Build of the copies
~~~~~~~~~~~~~~~~~~~

Every copy is built at ``SIM_OPT=-O0`` with two Verilator build jobs, and
``make mutants`` builds ``JOBS / 2`` copies at a time. The first row of each
test is built before the other rows of that test, the tests with more rows
first, and the other rows follow in the order of their first row's build
time, longest first. The script adds these Verilator options through
``SIM_FLAGS``, which ``make test`` leaves empty:

* ``--unroll-count 1`` leaves procedural loops rolled. Verilator spends most
  of its conversion time unrolling the loops of the testbenches, 201 s of
  229 s for the configuration unit testbench and 89 s of 130 s for the small
  top level. With the loops rolled, the configuration unit converts in 40 s.
  A rolled loop behaves the same but can simulate more slowly. The collector
  unit test ran 106 s per seed instead of 27 to 30 s, and the voter test ran
  as fast as before.
* ``--output-groups 0`` keeps one C++ file per generated file, so that a copy
  can take the objects of the files its fault leaves unchanged from the
  compile cache. The configuration unit and the top-level tests keep
  Verilator's grouped files (below).

The compile cache is ccache, which Verilator's generated makefile calls
through its ``OBJCACHE`` variable, with its folder at ``ccache`` of the build
folder. ``.ci/run`` installs the Debian package, and ``make mutants`` fails
when ``ccache`` is missing. ccache hashes the preprocessed source of a file,
or in its direct mode the source and every header it reads, so an object is
reused only when the file and all of its headers are unchanged. This was
checked on M46 built after M45, both in the configuration unit with ungrouped
files. Of its 80 compiles 75 missed, among them every file whose text differed
from that of the M45 copy, and the 5 hits were files of equal text.

The same check showed a limit of the cache. A fault in a unit that Verilator
flattens into the root class can rename members in the header of that class,
which every file includes through the precompiled header, and then nearly
every file misses, as it did for M46. Grouped files compile the configuration
unit testbench in 141 CPU seconds instead of 196, so the configuration unit
and the top-level tests keep them. Their later rows still take from the cache
the groups that their fault leaves unchanged.

With these options the unfaulted RTL passed every catching test: both seeds
of the small-build unit tests of the voter, collector, fitter, configuration
unit, fast commands and I2C, and ``top-small-random-1`` and
``top-small-flood-1``, each run once with ``make SIM_OPT=-O0
SIM_FLAGS='--output-groups 0 --unroll-count 1'`` and the test's target.
``make mutants`` does not repeat these runs, so a testbench change that fails
only with these options would count as a kill of every row of its test. The
failure line printed with each kill lets you check for that. Note that the
unit test recipes end under ``pipefail`` when no line of the run log starts
with ``PASS`` or ``FAIL``, so a kill by a bound assertion or ``$fatal`` prints
no failure line. The test still fails.

The time of each part of a row was measured on one row of each test with
``scripts/mutants.py run --jobs 2 --only``, two rows at a time at a load
average of about 15, once with the options and cache of ``make test`` and
then in the ``make mutants JOBS=4`` run below:

Each cell gives the conversion, C++ and test times in seconds.

========================  ====  ==============  ==============  ==============
Test                      Rows  Before          First row       A later row
========================  ====  ==============  ==============  ==============
``unit-config-small``     13    158, 207, 0     21, 153, 1      17, 50, 1
                                (M45)           (M45)           (M55)
``top-small-random-1``    9     98, 145, 1      42, 184, 1      40, 54, 1
                                (M04)           (M04)           (M27)
``top-small-flood-1``     2     109, 205, 3     38, 199, 5      42, 147, 4
                                (M16)           (M16)           (M30)
``unit-collector-small``  5     17, 149, 10     5, 85, 22       4, 8, 19
                                (M07)           (M07)           (M21)
``unit-voter-small``      1     18, 78, 29      10, 108, 53
                                (M15)           (M15)
``unit-fitter-small``     12    1, 33, 1        1, 47, 2        1, 4, 1
                                (M01)           (M01)           (M09)
``unit-fcmd-small``       8     1, 35, 0        0, 26, 0        0, 5, 1
                                (M33)           (M33)           (M43)
``unit-i2c-small``        4     0, 19, 65       0, 8, 73        0, 7, 29
                                (M37)           (M37)           (M38)
========================  ====  ==============  ==============  ==============

The copy took at most 0.1 s per row, so every copy still holds the whole
repository's ``rtl``, ``dv``, ``syn`` and ``scripts``. The whole ``make mutants
JOBS=4`` took 1,931 s and passed, with 47 rows killed, five equivalent and
two waived. Six kills (M01, M09, M60 and M63 of the fitter test, M33 and M39)
printed no failure line, for the reason above.

The simulations are not stopped at their first failure line. No killed row
spent more than 73 s in its test, and the simulator writes its log through a
buffered file.

Coverage
--------

Coverage is measured on the runs of ``make test`` themselves. ``make test
COVERAGE=1`` builds every unit testbench and every top-level testbench with
Verilator line, branch and user coverage (``--coverage-line
--coverage-user``, no toggle coverage) under ``build/coverage``, and runs
them as ``make test`` does: both unit seeds in both shipped builds and every
top-level run of ``TOP_CI_TESTS``, which includes the ``random`` and
``upsets`` runs of the reduced build unless they are listed as failing. Each
run writes its own data file and still has to pass. ``make coverage`` then
only scores the data files, so you run the two in that order. ``.ci/run`` does so in place of a
plain ``make test``, so every test of a landing runs once, from the coverage
build. ``make test`` without ``COVERAGE=1`` still builds and runs the plain
testbenches under ``build``. The loss, efficiency and planted-fault runs are
not measured.

``scripts/coverage.py`` reads every data file, adds up each point over its
instances and runs, and scores the files under ``rtl/`` for the large build
(its unit runs and top-level runs), the small build, the reduced build and all
of them together. The testbench, the checkers and the reference model are not
counted. The target fails when a data file is missing or older than its
testbench, when lines or branches are below 90% in either shipped build or in
total, or when a cover point of the table below is not hit in a build that
must reach it. The reduced build has no unit runs and only two top-level
runs, so its own score is reported without a limit and its cover points are
listed in parentheses. Its runs still count in the total. It writes
``build/coverage/report.txt``, every missed point of each build to
``build/coverage/missed.txt`` and the annotated sources, with a ``%`` before
each missed line, to ``build/coverage/annotated``.

Verilator places line points on procedural statements and branch points on
every arm of an ``if``, a ``case`` and a conditional operator, including those
in continuous assignments. A source line counts as hit when every line point
that spans it was reached. Code in a generate branch that a build does not
elaborate carries no point in that build.

Exclusions are kept in ``dv/coverage/exclusions.tsv``, one line or range of
lines per row with the text of its first line and a written reason. A row
whose text has moved or that holds no point fails the target. Only constant
functions, which run at elaboration and never in a simulated cycle, are
excluded.

Cover points
~~~~~~~~~~~~

The corner cases of the test plan are counted by ``cover property``
statements in ``dv/checkers/msf_cover_checker.sv``, bound into the units
named below, and ``scripts/coverage.py`` takes the list from this table. A
point is keyed by its label, and its hits are summed over every instance
(every lane or port). The voter, configuration and fast-command unit
testbenches bind the same file, so their runs count as well.

A point of this table that no test reaches yet is listed, by build, in
``dv/coverage/known_missed.tsv`` with its reason and in the README's known
issues. ``make coverage`` reports it and does not fail on it, in the same way
that a known failing test runs without failing ``make test``. A listed point
that is hit is reported, so that its row can leave. Every other point must be
hit in each build its row names.

====================================  ======  =================================================
Cover point                           Builds  Case
====================================  ======  =================================================
``c_forward_one``                     both    a vote on a cell voted by the operation just
                                              ahead in its lane, taking the word forwarded from
                                              the write stage
``c_forward_two``                     both    the same at distance two, from the held word
``c_sweep_vote_word``                 both    a sweep and a vote on one word at distance one or
                                              two, in either order
``c_lateness_6_accepted``             both    a hit accepted at lateness 6
``c_lateness_7_dropped``              both    a hit dropped as late at lateness 7
``c_lateness_6_and_7_one_crossing``   both    both of the above on one port in one crossing
``c_out_of_window``                   both    a hit dropped as out of window
``c_apply_six_in_flight``             both    an epoch switch after which clusters of each of the
                                              six crossings before it are still voted in the old
                                              bank
``c_apply_refused_drain``             both    an apply refused while ``STATUS`` shows the drain
                                              and ``APPLY_REFUSED`` is clear, followed by
                                              ``APPLY_REFUSED`` set within three cycles
``c_apply_refused_copy``              both    the same while ``STATUS`` shows the bank copy
``c_apply_six_then_refused``          both    a switch that reaches ``c_apply_six_in_flight``
                                              and, in its drain, a second apply refused and
                                              flagged as in ``c_apply_refused_drain``,
                                              before or after the last vote of the older
                                              crossings
``c_count_saturates``                 both    a duplicate cluster on one layer taking a cell
                                              count to 7
``c_saturated_mask_kept``             both    a duplicate cluster voting into a full count,
                                              leaving count and layer mask unchanged
``c_orbit_wrap``                      both    the BCID wrapping at the configured orbit length
``c_orbit_wrap_shortest``             both    the same at the shortest length, 16
``c_orbit_wrap_longest``              both    the same at the longest length, 4095
``c_fcmd_bcr``                        both    a crossing reset accepted
``c_fcmd_orbit``                      both    an orbit mark accepted
``c_fcmd_apply``                      both    an apply accepted by the decoder
``c_fcmd_cal``                        both    a calibration pulse accepted
``c_fcmd_resync``                     both    a resync accepted
``c_fcmd_corrected_bcr``              both    a crossing reset accepted with a corrected single
                                              error
``c_fcmd_corrected_orbit``            both    the same for an orbit mark
``c_fcmd_corrected_apply``            both    the same for an apply
``c_fcmd_corrected_cal``              both    the same for a calibration pulse
``c_fcmd_corrected_resync``           both    the same for a resync
``c_fcmd_double_dropped_bcr``         both    a first command of its crossing dropped for a
                                              double error, two bits from the crossing-reset
                                              codeword and from no other command's codeword
``c_fcmd_double_dropped_orbit``       both    the same for an orbit mark
``c_fcmd_double_dropped_apply``       both    the same for an apply
``c_fcmd_double_dropped_cal``         both    the same for a calibration pulse
``c_fcmd_double_dropped_resync``      both    the same for a resync
``c_fcmd_second_dropped``             both    a second command in one crossing dropped
``c_resync_drain``                    both    a resync in the drain of an epoch switch
``c_resync_mid_traffic``              both    a command resync while a port queue holds entries
``c_watchdog_close_check``            both    a watchdog resync from the close check
``c_watchdog_slot_check``             both    a watchdog resync from the frame-slot check alone
``c_scrub_mask_single``               both    the scrub correcting a strip-mask word
``c_scrub_mask_double``               both    the scrub finding a double error in a strip-mask
                                              word
``c_scrub_offset_single``             both    the same for an offset
``c_scrub_offset_double``             both
``c_scrub_coef_single``               both    the same for a coefficient set
``c_scrub_coef_double``               both
``c_mask_read_corrected``             both    an accepted hit whose strip-mask read corrects a
                                              single error in a word that the hit uses
``c_offset_read_corrected``           both    a vote reading an offset with a single error
``c_coef_read_corrected``             both    a fitter read of a coefficient set with a single
                                              error
``c_forced_close``                    both    a forced close
``c_queue_drop``                      both    a cluster dropped at a forced close
``c_hitbuf_overflow``                 both    a hit-buffer overflow
``c_votes_timer``                     both    a corrected voted register counted in each unit
                                              counter, ``VOTES_TIMER`` to ``VOTES_COUNTERS``
``c_votes_intake``                    both
``c_votes_merge``                     both
``c_votes_voter``                     both
``c_votes_collector``                 both
``c_votes_fitter``                    both
``c_votes_framer``                    both
``c_votes_config``                    both
``c_votes_fcmd``                      both
``c_votes_i2c``                       both
``c_votes_counters``                  both
====================================  ======  =================================================

The ``upsets`` test checks that every voted register is corrected, so one
point per unit counter stands for all of its registers. The points in the
voter lanes, intake ports, configuration unit, watchdog and timer name
internal signals of those modules and must follow them when the modules
change. The top-level points read the counter increments, the merge output,
the configuration's crossing tables and ``STATUS``, and
``c_mask_read_corrected`` reads each intake port's request stage and the
strip-mask decoders of that port by hierarchical name, because they sit in
generate blocks.

A double error is at distance two from four codewords, so the decoder
cannot tell which command was sent. A ``c_fcmd_double_dropped_`` point
therefore counts only a received word that is two bits from the codeword of
its own command and from no other assigned code. Of the 28 double errors of
each command, 10 qualify, and the ``fcmd`` test sends all 28 of every
command. The datapath reads the offsets in the voter lanes and in the
fitter's road. Only the voter's read has a cover point.

Results
~~~~~~~

``make test COVERAGE=1`` and ``make coverage`` in a fresh clone, in the
``.ci/run`` timed below, gave over 115 runs:

==========  ====================  ====================
Build       Lines                 Branches
==========  ====================  ====================
Large       848 of 850 (99.76%)   561 of 570 (98.42%)
Small       848 of 850 (99.76%)   564 of 570 (98.95%)
Reduced     720 of 850 (84.71%)   463 of 570 (81.23%)
All         848 of 850 (99.76%)   565 of 570 (99.12%)
==========  ====================  ====================

The reduced build runs only ``random`` and ``upsets`` and has no limit.
Every cover point of the test plan was hit in both shipped builds.

``epoch_in_flight`` passes in both builds and hits ``c_apply_six_in_flight``
and ``c_apply_six_then_refused`` in the coverage testbench of each build, in
a run of that test alone made after its large build's load was limited.
``hitbuf_overflow`` passes in both builds with every frame compared and
``HITBUF_OVERFLOWS`` as the model predicts, and reaches
``c_hitbuf_overflow``. ``c_apply_refused_drain``, ``c_apply_refused_copy``
and ``c_resync_drain`` are bound to ``msf_config_epoch``, which holds the
drain and copy registers since the configuration unit was split. Before that
they were implicit nets that no run could hit.

Build time
~~~~~~~~~~

The top-level testbenches once spent over an hour compiling one C++
function. Verilator inlines every task and function that a test calls, and
the front end's ``push_cluster`` with its replay checks expanded to about
5,000 lines at each of the 63 places that the ``pairs`` test sends a cluster.
The replay and bandwidth checks are now functions of their arguments alone,
marked ``no_inline_task``, the testbench files are left out of coverage, and
the cold C++ files build at ``-O0`` (``SIM_OPT_SLOW``) while the hot ones
keep ``-O1`` (``SIM_OPT``).

Most of the remaining conversion time went into unrolling loops in the
testbenches. Each call of a task is expanded in place, and a loop with a
constant bound is unrolled again in every expansion, so the SECDED encoder of
the table deposits and the bank copy of the configuration unit's model grew
to millions of unrolled iterations. The functions of ``msf_ecc_pkg`` are now
kept out of line, and the loops of the table deposits, of the configuration
read and of the unit model's bank copy, reset and table check are marked
``unroll_disable``. The largest generated function is now the ``pairs`` test
at about 58,000 lines. The large top-level testbench, built with ``make
JOBS=2 build/top_large/Vtb_top`` without coverage on a loaded machine
(load average about 12 before and 19 after), gave:

==================================  ===========  ===========
Figure                              Before       After
==================================  ===========  ===========
Conversion, wall time               245 s        63 s
C++ compile, wall time              860 s        885 s
Whole build, CPU time (user, sys)   1,072 s      707 s
Peak memory of one process          1.97 GB      1.53 GB
Generated C++                       92.1 MB      76.4 MB
==================================  ===========  ===========

The C++ compile runs two jobs on a shared machine, so its wall time follows
the load more than the size of the code, and the CPU time is the better
comparison.

A profile of the large build's ``regs`` run (``perf record`` on the build
above) puts 62% of the cycles in Verilator's active region and 29% in its
NBA region. The testbench writes into the design from its test tasks (the
table and register deposits and the upsets), so Verilator evaluates the
combinational logic that reads those registers again in every time step of
the active region, about five times per clock cycle in ``random``. The 64
voter lanes take about a third of the cycles, of which their bound checkers
take about half. The fast-command source model therefore skips its sampling step 1 ps after the
falling edge in a cycle in which no command is due or driven, which removes
one of the three time steps of an idle cycle and a fifth of those
evaluations. Run by the recipe of ``top-large-regs-1`` and
``top-large-i2c_upsets-1`` on the build above, with every run log unchanged:

==========================  ===============  ===============
Run, large build            CPU before       CPU after
==========================  ===============  ===============
``regs``                    530 s            491 s
``i2c_upsets``              47.7 s           42.3 s
==========================  ===============  ===============

The wall time of ``regs`` rose from 1,064 s to 1,193 s because the load of
the machine rose between the two runs.

``make test`` starts the top-level builds ahead of the unit tests, and
``test-top`` starts the runs in ``TOP_LONG_TESTS`` of ``dv/tb/top.mk``
first, longest first, so the long register and reset runs no longer start
last.

A whole ``.ci/run`` of this revision's RTL in a fresh clone with an empty
home folder passed in 3,117 s on the 8-core machine, with two unit layouts
of ``make pnr`` (7 cores) running beside it. The previous revision passed
in 893 s with nothing else running. The proofs run beside the tests at low
priority:

=============================================  ==========  ========
Step                                           Jobs        Time
=============================================  ==========  ========
``make lint``                                  8           37 s
``make elab``                                  8           19 s
``make test COVERAGE=1``                       8           2,367 s
``make formal``, beside the tests              ``JOBS=2``  192 s
``make mutants-prove``, beside the tests       1           167 s
``make coverage``                              1           7 s
``make mutants``                               ``JOBS=8``  687 s
=============================================  ==========  ========

``make mutants`` killed 47 rows and listed 5 as equivalent and 2 as waived.

Formal
------

``make formal`` proves four of the block's invariants with SymbiYosys at
small sizes. Each proof is a wrapper in ``dv/formal`` that instantiates RTL
units unchanged, drives their inputs freely inside the contract of the unit
that feeds them, and checks immediate assertions. Yosys reads the sources with
its built-in slang front end. ``scripts/formal.py`` runs every task of every
``.sby`` file, ``JOBS`` tasks at a time, and prints the result, the depth and
the run time of each. A proof that fails, errors or stays undecided fails
the target, and so does a task still running after 600 s, which is ended
together with its solvers. ``.ci/run`` runs the target.

==========  ==========================  =====================  ===========  =============================
Proof       Units and parameters        Result                 Time         Left out
==========  ==========================  =====================  ===========  =============================
``tmr``     ``msf_tmr_reg``, widths     unbounded,             1 s          two upset copies
            1, 8 and 13                 2-induction
``framer``  ``msf_timer`` and           unbounded,             14 s         the CRC value, fit results
            ``msf_framer`` of the       4-induction                         outside the fitter budget
            small build
``epoch``   ``msf_timer``,              unbounded,             35 s         datapath table reads, scrub
            ``msf_fcmd``,               4-induction                         write-backs, the I2C target,
            ``msf_config`` (4 layers,                                       upsets
            128 strips, 2 ports,
            4 slopes) and
            ``msf_framer``
``voter``   ``msf_voter`` with 4        unbounded,             133 to       offset decoding, intercept
            slopes, 8 bins, 2 layers,   5-induction (tasks     156 s,       arithmetic, a merge that
            32 strips                   ``lane0`` to           176 s        stops closing, upsets
                                        ``lane3``), every
                                        cover within 75
                                        cycles (``cover``)
==========  ==========================  =====================  ===========  =============================

Times are wall-clock seconds per task as printed by ``make formal JOBS=2``
on a shared machine. The whole target took 485 s at a load average of about
27 on its 8 cores, and 555 s of user CPU time. With ``JOBS=8`` every task
runs at once, so the target should take about as long as its longest task
(``voter`` task ``cover``), but that was not measured.

Voting. From any state in which two of the three copies agree, and with any
input, every copy holds the next value one cycle later: the reset value in
reset, ``d`` when loading, otherwise the vote of the copies. In every state
``q`` is the bitwise vote and ``mismatch`` is high exactly when the copies
differ. The start state is free, so the proof covers one step from every such
state, and 2-induction extends it to every later cycle.

One frame per crossing. The timer and the framer start from a free state in
which only the timer's phase is in range and its copies agree, and the
framer's copies of the initialization state and the resync equal their
sources. The fast commands act only in phase 8, the resync announced in
phase 7 as the decoder does, fit results arrive inside the fitter's
budget, and the fit buffer starts empty, as after a reset or a resync. In
every state reached from such a start the proof checks that:

* the phase counts 0 to 8, ``xing_start`` is high exactly in phase 0 and the
  sequence number steps once per crossing;
* the frame register holds in phase 8 the frame assembled in phase 7;
* every slot whose frame was built after the start carries nine alignment
  words, or the words 0 to 7 of that frame, with the header in phase 0, and
  in phase 8 the CRC of that frame;
* the 78 slots after a reset and the 14 slots after a resync are alignment
  slots;
* the frame built for a crossing carries the segment count of the last fit
  result of that crossing, and zero when none arrived.

The crossing whose segment count is followed is chosen by the solver and
followed again each time it starts. Seventeen helper invariants are proved
with these checks, so that 4-induction closes: the frame register equals the
frame last built, the words of a data slot equal the frame register and the
CRC register, the framer's alignment count and flag equal the slots predicted
by the wrapper, and every stored fit result belongs to a crossing 11 to 13
crossings old whose frame is still to be built. The CRC in phase 8 is
compared with a second copy of ``msf_crc16`` on the frame register, because
a solver cannot show two CRC networks of different structure equal in
reasonable time. The CRC value itself is checked by the receiver model and
by ``a_frame_crc`` in every top-level test.

Configuration epochs. The timer, the fast-command decoder, the configuration
unit and the framer are connected as in ``msf_top``. Reset is asserted in the
first cycle and is free afterwards. Any codeword can arrive at the decoder in
any cycle, so applies, applies refused during a drain or a copy, resyncs and
crossing resets arrive as the decoder passes them on. A watchdog resync can
act in any phase 8. The register port of the configuration unit takes a free
read or write request in every cycle, which includes every sequence the I2C
target can send, and the datapath's table reads and the framer's event and
fit inputs are free. A crossing n is live from its phase 0 until its frame
has left at the end of crossing n + 14, unless a reset or a resync discarded
it.
The proof checks in every reachable state that:

* every crossing is recorded at its phase 0 with the live bank, the epoch
  number and the epoch-start flag, and its crossing table entry keeps them
  until the entry is reused 16 crossings later;
* the live bank is bit 0 of the epoch number, so the bank of every crossing is
  the bank of its epoch;
* a crossing either keeps the epoch of the crossing before, without the EPOCH
  flag, or opens the next epoch with it;
* no write reaches a bank that a live crossing uses: strip mask and offset
  writes, coefficient commits, the bank copy of every table and register, and
  the coefficient initialization. The banked registers of such a bank are
  also checked unchanged by value;
* every frame header sent belongs to a live crossing and carries the epoch
  number and EPOCH flag recorded at its start.

The bank copy writes the freed bank, so the fourth check means that no
crossing of the old epoch reads a bank while it is copied into, and that the
copy starts only after the frame of the last old-bank crossing has left, or
after a resync has discarded it. The check allows a shadow write committed
in phase 8 of crossing S - 1, which belongs to the new epoch (Epoch switch in
the interface specification), because crossing S starts with the new bank
one cycle later. Twenty-one helper invariants are proved with these checks.
The main one states that a live crossing recorded in the other bank than the
live one exists only during a drain, and only while ``9 age + phase +
drain_left`` is at least 134, where age counts the crossings since its start,
so it leaves before the drain ends. Others tie the decoder's actions and the epoch-start flag to their
phases, keep a posted write on a shadow address, and tie the framer's
alignment count and its frame register to the crossing records.

The proof leaves out the datapath units that read the tables. That each of
them reads the bank of its crossing's entry is checked in simulation by the
epoch checker: the strip mask read of every accepted hit, the bank of every
cluster entering the voter and every coefficient read of the fitter. The
scrub write-backs are left out because they rewrite a word with its own
corrected value, and no upsets are injected.

Hough cell. The voter runs from reset through an initialization of 8 cycles
(instead of 64 crossings, which clears the same 8 words) and then without
end. The wrapper counts crossings and phases, with crossing 64 the first live
one as after a reset, and drives the voter as the merge and the timer do:

* crossings close in order, each no earlier than phase 0 of n + 7, when its
  window has closed, and no later than phase 0 of n + 10, its vote deadline;
* a cluster belongs to a crossing that has started and is one to eight past
  the last close, and it never comes in the cycle after a stall or with the
  close of its own crossing;
* a resync can be announced in any phase 7, during initialization as well,
  and acts in phase 8.

One cell of the lane under test is followed, chosen by the solver as a 7-bit
crossing number and a bin. A vote counts as accepted when it leaves the read
stage for the modify stage. The reference holds the layer mask and the count,
saturating at 7, of the accepted votes of the latest crossing with that
number. It is emptied at a resync and whenever that crossing is more than
eight past the last close, which always happens before the crossing can vote
again. The proof checks that every vote of the cell reaches the modify stage
and no other vote does, that the cell it reads equals the reference before
the vote, and that the cell it writes equals the reference after it. Each
lane is its own task (``lane0`` to ``lane3``), because checking one lane
leaves the RAM of the others outside the proof.

Each task closes by 5-induction with these helper invariants:

* the word that the modify stage updates is the word being written in the
  same cycle (distance one), the held copy of the word written in the cycle
  before (distance two), or else the RAM word;
* the watched cell, as it will stand once the modify and write stages are
  done, equals the reference while its crossing is one to eight past the last
  close (outside the resync cycle), and it is empty while the crossing has not
  started or is 9 to 16 past the last close;
* while the crossing is closed and the cell still holds votes, the sweep
  clears the cell before the crossing number can open again;
* initialization visits the words in address order and empties the watched
  cell, the wrapper's crossing, close and resync registers equal the voter's,
  every voted register agrees with its copies, and no stage check fails.

The third invariant compares two counts of cycles. Even with a vote in every
cycle that the stall allows, the sweep issues the n-th word from its visit
address within 4 (64 - credit + n) - tick - 2 cycles, and the induction
checks that this bound falls by at least one in every cycle until then. A
crossing number opens again at the earliest by a resync in phase 8 of the
crossing 16 before it, and the cycles until then fall by exactly one in every
cycle, whatever the closes do. At 8 bins the sweep clears a cell within 287
cycles, and a crossing that has just closed cannot open again for 909 cycles,
so the proof needs neither the tag width nor the sweep period as a parameter.

The task ``cover`` shows that these assumptions leave the voter room to work.
From reset it reaches, within 75 cycles, a close, a watched vote dropped by a
resync, watched votes forwarded at distances one and two, a vote into a
saturated cell, and a sweep about to clear a closed cell that holds votes.

The proof fixes the offsets (-48 to 80 eighth-strips by item) and leaves the
intercept arithmetic and the offset decoding to simulation. It assumes that
every crossing closes by its vote deadline, which the merge guarantees unless
its close decision is forced low, as in the watchdog tests, and it injects no
upsets.

The properties also run as concurrent assertions in Verilator, listed
below. These have no concurrent form: the framer's check that the frame
register holds the frame assembled in phase 7 and that the slots after a
resync are alignment slots, the cell proof's check of the written cell, which
follows from the read and the vote, its check that a word read without
forwarding equals the RAM word, because the upset tests flip RAM bits, the
epoch proof's check of the banked
registers by value, because the testbench deposits configuration bytes
directly, and the helper invariants of the induction.

==============  ====================================  ==================================
Proof           Checker and assertions                Run in
==============  ====================================  ==================================
``tmr``         ``msf_tmr_checker``: ``a_vote``,      every top-level test
                ``a_mismatch``, ``a_corrected``
``framer``      ``msf_timer_checker``:                every top-level test
                ``a_phase_step``, ``a_phase_wrap``,
                ``a_xing_start``, ``a_seq_step``.
                ``msf_framer_checker``:
                ``a_init_align``, ``a_align_slot``,
                ``a_frame_crc``, ``a_frame_fit``,
                ``a_missing_empty``
``epoch``       ``msf_epoch_checker``:                every top-level test, run so
                ``a_entry_kept``, ``a_bank_epoch``,   far in the runs below
                ``a_epoch_step``,
                ``a_live_bank_written``,
                ``a_header_live``,
                ``a_header_epoch``
``voter``       ``msf_voter_cell_checker``:           voter unit test, both builds,
                ``a_vote_reaches_cell``,              and every top-level test, run
                ``a_no_other_vote``,                  so far in the runs below
                ``a_cell_read``, ``a_forward_one``,
                ``a_forward_two``
==============  ====================================  ==================================

``a_live_bank_written`` checks the write enables of the tables, the
coefficient RAM port and the banked registers, so a testbench deposit is not
a write. The cell checker computes each vote's bin from the lane's decoded
offset with its own arithmetic and keeps every cell of its lane. It treats a
cell not voted for 64 crossings as belonging to a new crossing. After a
resync or a parity failure it stops checking the cells of the crossings in
progress, because the votes dropped then are not in the cells, and checks
later crossings from empty cells.

The cell checker and the new epoch assertions are listed in the top-level
testbench's file list (``dv/tb/tb_files.f``), so every top-level test runs
them. These runs passed with them, frames and all, built with
``SIM_OPT=-O0``: ``top-small-random-1``, ``top-small-resync-1``,
``top-small-upsets-1``, ``top-small-epoch-1``, ``top-small-epoch_resync-1``,
``top-large-random-1``, ``top-large-accumulator_upsets-1`` and
``top-large-epoch-1``. They have not run in the rest of ``make test``.

``a_forward_one`` and ``a_forward_two`` came later. They passed in the voter
unit test (both builds, both seeds) and in these top-level runs, built with
``SIM_OPT=-O0``: every small-build run of ``TOP_CI_TESTS``, and the
large-build runs ``random``, ``accumulator_upsets``,
``sweep_upsets``, ``saturation``, ``resync``, ``dr5_upsets``, ``burst`` and
``bin_edge`` (seed 1 each).

The cell checker costs some simulation time. Each small-build run below was
made twice with and twice without it, from the same configuration and seed,
on a loaded machine. The times are the wall-clock times that Verilator
reports, so the checker adds roughly 5 to 30 percent.

========================  ===============  ==================
Run                       With checker     Without checker
========================  ===============  ==================
``small-random-1``        4.8 s, 5.3 s     4.5 s, 4.9 s
``small-resync-1``        4.4 s, 4.3 s     3.3 s, 3.8 s
``small-upsets-1``        15.2 s, 15.7 s   14.3 s, 13.1 s
========================  ===============  ==================

Each proof and the cell checker were also run once against a planted fault
in a copy of the RTL, and each failed as it should: the voted register
writing back copy a instead of the vote (``tmr``), the framer taking the
segment count from the wrong fit entry (``framer``), and the voter lane
without forwarding from the held word (``voter`` and the cell checker in the
small-build voter unit test). The proofs changed or added since were run
once against a planted fault in the same way:

* ``voter`` (task ``lane0``) failed its induction against each of these
  faults in ``msf_voter_lane.v`` and ``msf_voter.v``: no forwarding from the
  held word (``forward_hold_next`` tied low) on the distance-two lemma, a
  sweep that keeps the cells of closed crossings (``bank_cell_open`` ignored)
  and a sweep that never runs (``sweep_ready_next`` tied low) on the sweep
  invariant, and open tags one bank off (``<=`` for ``<`` in
  ``open_tag_first_next``) on the invariant that the cell equals the
  reference. Its base case runs only through initialization, so these were
  not searched to a counterexample. A fifth fault, the count wrapping from 7
  to 0 instead of saturating (``new_count``), also failed the induction, and
  a bounded run of the same wrapper found its counterexample at step 19;
* ``framer``, with the segment count taken from the wrong fit entry
  (``fit_count_mem[build_fit ^ 2'd1]``), failed its induction on the
  segment-count check, and a bounded run of the same wrapper found the
  counterexample at step 27;
* ``epoch``, with the bank select of register accesses inverted, so that
  shadow writes reach the live bank (``addr_bank`` in ``msf_config.v``),
  failed its induction on the banked registers of the bank in use;
* ``epoch``, with the drain one crossing short (``DRAIN_CYCLES`` of 13
  crossings), failed its induction on the helper invariant that ties the
  old-bank crossings to the drain count.

Every epoch event waits for the 64 crossings of initialization, which is
beyond a bounded search of this design in reasonable time. The
counterexamples of the epoch proof were therefore searched on copies with
``MSF_INIT_XINGS`` set to 4, on which the unchanged RTL passes the proof. With
the inverted bank select a shadow write reached bank 0 while live crossings
used it, at step 38. With the short drain the drain count fell below the
bound of the helper invariant in the first cycle of the drain, at step 55.
