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
``H <xing> <port> <layer> <strip> <bcid> <bcr>``           a hit is transferred in crossing xing (layer is
                                                           the chamber layer)
``F <xing> <w0> ... <w8>``                                 the nine words sent in crossing xing
``T <xing> <intercept> <slope> <mask>``                    truth of a track of crossing xing (decimal floats, 1/8
                                                           strips and 1/8 strips per z unit; mask of layers
                                                           hit, hexadecimal)
``A <xing>``                                               an apply is received in crossing xing
``U <xing> <bank> <offset> <byte>``                        a bank byte is deposited in crossing xing
``N <index> <value>``                                      a counter value at the end of the run (index in
                                                           hexadecimal)
``C <option>``                                             a check option of the test: ``noframes``
                                                           (overflow tests), ``efficiency``, ``fit``
=========================================================  ===================================================

The model takes the bank and epoch of every crossing from the ``A`` and ``U``
records. Because the fast-command decoder is not built yet, the testbench
forces the apply inputs of ``msf_config`` instead of sending the command, and
it deposits bytes only into the shadow bank, well away from an epoch boundary
or a copy. The model cannot place the end of a copy exactly, so an apply
received less than 520 cycles after a drain ends fails the check.

Test plan
---------

==============================================  =====================================================
Case                                            Test
==============================================  =====================================================
Tracks, noise and jitter on fixed seeds         ``random``, both builds
Back-to-back hits on one cell                   ``same_cell``
A hit at lateness 6 and one at lateness 7       ``lateness``
Hits of crossings before the first live one     ``lateness``
Saturation with duplicate clusters              ``saturation``
Crossing-counter wrap at the orbit length       ``orbit_wrap``
Reset in mid-traffic, hit in the first cycle    ``reset_mid``
after reset
Burst at the end of the window (no frame lost)  ``burst``
Flood of one port past the deadline, recovery   ``flood``
Hits at both edges of an intercept bin          ``bin_edge``
Loss at Poisson mean 6 over 100,000 crossings   ``loss``, both builds
Efficiency at 5% noise                          ``efficiency``
Fit accuracy against NumPy                      every test with segments
Epoch switch, drain, copy, refusal, posting     configuration unit test
Epoch switch under traffic, refused apply,      ``epoch``, both builds
partial updates carried by the copy
Crossing reset moving the BCID back (DR-18)     not yet possible, needs the fast-command decoder
Resync with late hits of discarded crossings    not yet possible, needs the fast-command decoder
Three flops per voted bit after synthesis       not yet possible, voting is not built
Upset injection in voted and protected state    not yet possible, voting and SECDED are not built
==============================================  =====================================================

Measures
--------

Loss. The loss run draws a Poisson cluster count of mean 6 for every
crossing, takes eight of them from a track in half of the crossings with at
least eight, and sends them with arrival jitter of 0 to 6 crossings. It fails
on any queue drop, forced close, hit-buffer overflow or parity drop, and on any
cycle in which the block held back a waiting hit. Hits that the front-end model
itself delivers after the window (its two layers share one port) are counted
as late by the block and predicted by the model, and the run reports their
number.

Efficiency. A track that hits at least 6 of 8 layers (3 of 4 in the small
build) counts as found when one segment of its crossing was fitted to at least
``MIN_LAYERS`` hits that lie within 1.5 strips of the track. The measure judges
the finding. How close the fitted line lies to the track depends on the
chamber's strip resolution and is not part of it.

Fit accuracy. For every segment the checker repeats the least-squares fit of
the segment's own hits in double precision with NumPy and compares slope and
intercept in units of their least significant bits.
