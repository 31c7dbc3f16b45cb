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
records. The ``epoch`` test forces the apply inputs of ``msf_config``
instead of sending the command, and it deposits bytes only into the shadow
bank, well away from an epoch boundary or a copy. The model cannot place the end of a copy exactly, so an apply
received less than 520 cycles after a drain ends fails the check.

The ``watchdog_close`` test makes a crossing without a close. It forces
``u_merge.close_now`` low once crossing 149 has closed and releases it in
phase 0 of the resync crossing, so crossing 150 and every later one stay
open. With ``WATCHDOG`` at 2 the watchdog finds 150 open in phase 0 of
crossing 162, the resync acts at the start of 163, and the receiver model
expects alignment frames in slots 163 to 176. No hits are sent for crossings
151 to 162, which wait behind the held close and are discarded, so that no
port queue fills. The run is started with ``+merge_deadline_off``, which turns
off the merge checker's deadline assertion and nothing else. The testbench
requires exactly one watchdog resync, no command resync, no forced close and
no queue drop.

The model reads an ``O`` record of crossing k as k and every later crossing
before the next resync never closing, so none of them counts a candidate
overflow. With ``WATCHDOG`` = M above zero the close check finds k open in
crossing k + 10 + M, and the slot check finds its frame without a fit result in
crossing k + 15. The first of the two at which k is still live places the
resync in the crossing after it, so a margin of 5 or more gives k + 16. A frame
of a held crossing sent before that resync has no segments. The checker
compares it without the CANDIDATES flag, because the interface specification
does not say whether a crossing that never closes has its ghosts removed, and
it only bounds the status of every held crossing after k, because their
clusters may still wait in the port queues. ``watchdog_close`` runs with M at
2, so such frames are checked only by the model self-test (``make
test-model``).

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
Every fast command clean, with one and two bit  ``fcmd``, both builds
errors, unassigned codes, two or three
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
A close marker dropped for bad parity, alone,   merge unit test, both builds
on one port for two crossings four apart
under traffic, and with its port idle past
the deadline (DR-24)
A sweep dropped in one lane's read stage        voter unit test, both builds
under a backlog, repeated within 800 cycles,
crossing k + 128 voting from an empty cell
(DR-26)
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
Two partial updates over I2C, each applied,     ``epoch_partial``, both builds
the second epoch holding both (DR-7)
Shadow rewrites over I2C at full traffic, a     ``epoch_rewrite``, both builds
write held through the drain and committed
after the copy
Three flops per voted bit after synthesis       ``make synth``
2,000 upsets in voted and protected state       ``upsets``, both builds
Accumulator upsets confined to one crossing     ``accumulator_upsets``, both builds
Upsets in parity-checked queue and pipeline     ``dr5_upsets``, both builds
fields (DR-5)
Two voted registers of one unit, two port       ``upsets`` and ``dr5_upsets``, both builds
heads and two lane stage fields in one cycle
(DR-21)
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
6 crossings. Each port of the front-end model sends its released strips in
deadline order. When a new cluster would make its port miss a deadline, even
in that order, its release is moved earlier, down to the start of its
crossing, so the jitter is bounded by the time the port's queue leaves it and
the model keeps its own lateness contract. When no earlier release meets
every deadline, the model also tries later releases inside the window. A
cluster that no release can deliver in time is counted, and the model checks
it against a bound that no sending order can beat: more strips due by its
deadline than the port has cycles since their crossings began. Such a strip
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

The Poisson mean comes from ``+loss_mean`` (6 unless given). ``make
loss-occupancy`` runs the small build over 100,000 crossings at each mean in
``LOSS_MEANS`` (5 and 5.25 unless given).

Efficiency. A track that hits at least 6 of 8 layers (3 of 4 in the small
build) counts as found when one segment of its crossing was fitted to at least
``MIN_LAYERS`` hits that lie within 1.5 strips of the track. The measure judges
the finding. How close the fitted line lies to the track depends on the
chamber's strip resolution and is not part of it.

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
copies a, b and c on its successive passes. The table upsets take the strip
masks, offsets and coefficient sets of bank 0 and bank 1 in turn. The checker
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
entries of ports 0 and 1 in one cycle. The head register has no backdoor name,
so the flip goes onto the port's ``head_entry`` output, as a deposit when that
output is the register itself and as a force held to the next falling edge
otherwise. Both entries must leave their ports with bad parity, and the merge
must report two parity drops in one cycle.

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
overlap passes with the bank of either crossing.

Planted faults
--------------

A planted fault is a one-line change of the RTL that a test must catch. The
rows are kept in ``dv/mutants/table.tsv`` with the file, line, class (control
or data), catching test, old text, new text and status of each. ``make
mutants`` applies every active row to its own copy of the RTL under
``mutants`` of the build folder (``BUILD``), builds the catching test at ``SIM_OPT=-O0`` and fails when
the test still passes. A build error or a wall-clock time-out is never a kill.
You can run chosen rows with ``scripts/mutants.py run --only``, naming their
units with ``--units``. ``make mutants-check`` checks that the old text of
every row is at its line and counts the rows by status and class.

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
loop into one that counts down from zero.

The table holds 54 rows: 48 active (25 control and 23 data), five proved
equivalent and one waived. ``make mutants-prove`` runs the five proofs, and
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

M10 in the collector stays waived with the argument in its row.

Coverage
--------

``make coverage`` builds every unit testbench and both top-level testbenches a
second time with Verilator line, branch and user coverage
(``--coverage-line --coverage-user``) under ``build/coverage`` and repeats the
runs of ``make test``: both unit seeds in both builds and every top-level run
of ``TOP_CI_TESTS``. Each run writes its own data file.
``scripts/coverage.py`` merges them with ``verilator_coverage``, adds up every
point over its instances, both builds and all runs, and scores the files under
``rtl/`` only. The testbench, the checkers and the reference model are not
counted. The target fails when a run fails, a data file is missing, a cover
point is never hit, or the total of lines or of branches is below 90%.

Verilator places line points on procedural statements and branch points on
every arm of an ``if``, a ``case`` and a conditional operator, including those
in continuous assignments. A source line counts as hit when every line point
that spans it was reached. Code in a generate branch that neither build
elaborates carries no point and is not counted. You can find every missed
point in ``build/coverage/missed.txt`` and the annotated sources, with a
``%`` before each missed line, in ``build/coverage/annotated``.

Exclusions are kept in ``dv/coverage/exclusions.tsv``, one line or range of
lines per row with the text of its first line and a written reason. A row
whose text has moved or that holds no point fails the target. Only constant
functions, which run at elaboration and never in a simulated cycle, are
excluded today.

The test plan above names no cover points. Its cases are directed tests that
pass or fail, and none of them counts whether its corner was reached. The
checkers contain three ``cover property`` statements, whose hit counts the
target reports, and the testbench has no covergroup.

The last measurement did not run in full. It ran every unit seed of both builds
except seed 1 of the large merge unit test, which failed in its coverage build
(see the README's known issues), and all 30 top-level runs of the small build.
The large-build top-level testbench was not built with coverage, so none of
its 29 runs took part. The figures below are from those runs (``make
coverage``, run target by target).

=========================  ===================  ===================  =====================================
File                       Lines                Branches             Missed logic
=========================  ===================  ===================  =====================================
``msf_config.v``           153 of 153           53 of 54             offset address past the build's
                                                                     layers or slopes
``msf_counters.v``         5 of 5               3 of 4               counter saturation
``msf_framer.v``           51 of 51             47 of 48             cluster arriving as its status slot
                                                                     starts
``msf_i2c_target.v``       48 of 48             31 of 32             sample edge after the acknowledge
                                                                     bit count
``msf_intake_port.v``      47 of 47             31 of 32             more closed clusters in a cycle than
                                                                     queue writes
``msf_voter.v``            39 of 39             22 of 24             sweep credit at its limit, unused
                                                                     lane of a count group
``msf_watchdog.v``         16 of 18             7 of 8               lag clamped at zero and at its
                                                                     maximum
Other 23 files             484 of 484           328 of 328
Total                      843 of 845 (99.8%)   522 of 530 (98.5%)
=========================  ===================  ===================  =====================================

Ten points were excluded in that measurement, all in constant functions of
``msf_crc16.v``, ``msf_secded.vh`` and ``msf_rank_engine.v``. The function of
``msf_secded.vh`` has since been removed as unused, and so has its row. The three cover properties were
all hit: ``vote_stall`` 5,847 times and an offer with its close 14,111 times
in ``msf_voter_checker``, and a stalled hit port 248 times in
``msf_top_checker``.

Formal
------

``make formal`` proves three of the block's invariants with SymbiYosys at
small sizes. Each proof is a wrapper in ``dv/formal`` that instantiates RTL
units unchanged, drives their inputs freely inside the contract of the unit
that feeds them, and checks immediate assertions. Yosys reads the sources with
its built-in slang front end. ``scripts/formal.py`` runs every task of every
``.sby`` file, ``JOBS`` tasks at a time, and prints the result, the depth and
the run time of each. A proof that fails, errors or stays undecided fails
the target, and ``.ci/run`` runs it.

==============  ================================  ==========================  ===========
Proof           Units and parameters              Result                      Time
==============  ================================  ==========================  ===========
``tmr``         ``msf_tmr_reg``, widths 1, 8      unbounded, 2-induction      1 to 2 s
                and 13
``framer``      ``msf_timer`` and ``msf_framer``  bounded, 28 cycles          55 s
                of the small build
``voter``       ``msf_voter`` with 4 slopes,      bounded, 16 cycles from     21 to 27 s,
                8 bins, 2 layers, 32 strips       reset, one task per lane,
                                                  and 5 cycles from a free
                                                  state after initialization
                                                  (lane 0)                    24 s
==============  ================================  ==========================  ===========

Times are wall-clock seconds per task as printed by ``make formal`` with
``JOBS=2`` on a shared machine. The whole target took 98 s, and 196 s in an
earlier run beside a Verilator build.

Voting. From any state in which two of the three copies agree, and with any
input, every copy holds the next value one cycle later: the reset value in
reset, ``d`` when loading, otherwise the vote of the copies. In every state
``q`` is the bitwise vote and ``mismatch`` is high exactly when the copies
differ. The start state is free, so the proof covers one step from every such
state, and 2-induction extends it to every later cycle.

One frame per crossing. The timer and the framer start from a free state in
which only the timer's phase is in range and its copies agree. The fast
commands act only in phase 8, fit results arrive inside the fitter's
budget, and the fit buffer starts empty, as after a reset or a resync. The proof checks, for every trace of 28 cycles:

* the phase counts 0 to 8, ``xing_start`` is high exactly in phase 0 and the
  sequence number steps once per crossing;
* the frame register holds in phase 8 the frame assembled in phase 7;
* every slot whose frame was built inside the trace carries nine alignment
  words, or the words 0 to 7 of that frame, with the header in phase 0, and
  in phase 8 the CRC of that frame;
* the slots that follow a reset or a resync are alignment slots, as far as the
  bound reaches;
* the frame built for a crossing carries the segment count of the last fit
  result of that crossing, and zero when none arrived.

The CRC in phase 8 is compared with a second copy of ``msf_crc16`` on the
frame register, because a solver cannot show two CRC networks of different
structure equal in reasonable time. The CRC value itself is checked by the
receiver model and by ``a_frame_crc`` in every top-level test. The full
alignment sequence after reset (78 slots) and the first live slot after a
resync lie beyond the bound.

Hough cell. The voter runs through a reset and an initialization of 8 cycles
(instead of 64 crossings, which clears the same 8 words), then takes
clusters under the merge contract: closes in order, clusters of the 8
crossings after the last close, none in a stalled cycle and none with its own
close. One cell of each lane, chosen by the solver as a 7-bit crossing and a
bin, is followed. A vote counts as accepted when it leaves the read stage
for the modify stage. The reference holds the layer mask and the count,
saturating at 7, of the accepted votes of that crossing on that cell. The
proof checks that every vote of the cell reaches the modify stage and no
other vote does, that the cell it reads equals the reference before the vote,
and that the cell it writes equals the reference after it. Each lane is its
own task, because checking one lane leaves the RAM of the others outside the
proof.

The bound of 16 cycles leaves 5 cluster cycles after initialization whose
reads fall inside it, enough for votes on one cell at distances one to three
and votes of two crossings on one word, but not for a count to saturate or
for a sweep before a vote, because the sweep credit starts at zero after
initialization. A fifth task (``start0``) therefore starts lane 0 after
initialization from a free state: every RAM word, the sweep credit and
address and the voted registers are free, the lane pipeline is empty and no
cell holds a live vote of the watched crossing. Its bound of 5 cycles covers
a sweep followed by votes on its word at distances one and two. The solver
time grows about threefold per cycle past these depths. The proof fixes the
offsets (-48 to 80 eighth-strips by item) and the first live crossing (64),
runs without resync, and leaves the intercept arithmetic, the offset decoding
and saturation to simulation.

The no-mixing invariant for configuration epochs has no formal proof. It is
checked by the epoch checker in every top-level test.

The properties also run as concurrent assertions in Verilator, listed
below. Three have no concurrent form: the framer's checks that the frame
register holds the frame assembled in phase 7 and that the slots after a
resync are alignment slots, and the cell proof's check of the written cell,
which follows from the read and the vote.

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
``voter``       ``msf_voter_cell_checker``:           voter unit test, both builds
                ``a_vote_reaches_cell``,
                ``a_no_other_vote``, ``a_cell_read``
==============  ====================================  ==================================

The cell checker computes each vote's bin from the lane's decoded offset
with its own arithmetic and keeps every cell of its lane. It treats a cell
not voted for 64 crossings as belonging to a new crossing. After a resync or
a parity failure it stops checking the cells of the crossings in progress,
because the votes dropped then are not in the cells, and checks later
crossings from empty cells. It is listed only in the voter unit testbench's
file list, so the top-level tests do not run it.

The framer assertions above were run in every top-level test of ``make
test`` in both builds, all passing. The known failing large-build
``dr5_upsets`` was not run with them. The cell checker was run in the voter
unit test of both builds, seeds 1 and 2.

Each proof and the cell checker were also run once against a planted fault
in a copy of the RTL, and each failed as it should: the voted register
writing back copy a instead of the vote (``tmr``), the framer taking the
segment count from the wrong fit entry (``framer``), and the voter lane
without forwarding from the held word (``voter`` and the cell checker in the
small-build voter unit test).
