Design review findings
======================

The architecture was reviewed before design work by reviewers who had no part
in it. Each finding below was shown with a concrete failing case, and the plan
was changed to remove it. Cycle numbers count from phase 0 of crossing k. The
last column names the test or run that shows the fix holds, or says that none
exists yet.

DR-1 to DR-12 came from the first review of the plan. DR-13 to DR-18 came from
a second reading of the plan against the requirements, and were settled in the
interface specification and the design before the units were written.
DR-19 to DR-22 were found in the merge and the voter after they were written,
and were fixed there. DR-23 was found by a failing top-level test. DR-24 was
found in a top-level upset run and changed the close rule of the merge.
DR-25 was found by reading the collector and the hit buffer against the
protection rule of the design after they were written.
DR-26 was found by reading the voter RTL after the stage checks were added.
DR-27 and DR-28 came from the review of strip pairs on the hit ports, which
were added because the small build's two ports could not meet the loss target
at one strip a cycle. DR-29 was found by two top-level tests that failed
after the pairs were added, and changed the close rule of the merge. DR-30
was found by tracing one of the two top-level runs that still failed, and
has no fix yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Eighteen clusters of k arrive in its last nine cycles, so k closes near
       cycle 72. A watchdog that wants one close per crossing sees none in
       k + 7 and resyncs, losing 14 good crossings.
     - serious
     - A stall is a crossing with no close by its deadline plus a margin, or a
       frame slot without a frame. The watchdog is held off after reset,
       initialization and resync.
     - ``watchdog_burst`` (the burst with the watchdog on, no resync),
       ``watchdog_stall`` (a fit result lost in the framer, exactly one
       watchdog resync), ``watchdog_close`` (every close held back from one
       crossing, exactly one watchdog resync) and the fast-command unit test
       (detection and hold-off).
   * - DR-2
     - With a 4-bit tag a bank meets the same tag after 1,152 cycles. A sweep
       that visits a word only every 1,152 cycles lets crossing k + 128 add
       the stale votes of k.
     - serious
     - Every word is visited at least once every 1,024 cycles. The sweep runs
       in idle cycles from a credit that grows by one every four cycles, and
       takes a vote cycle only at the credit limit, which bounds the gap at 768
       cycles.
     - Voter unit test (cell untouched for more than 128 crossings, then voted
       from k + 128) and the visit-gap assertion of the voter lane checker.
   * - DR-3
     - Sweep, table writes and scrub taking vote cycles during a backlog drop
       clusters in about 4 x 10^-3 of crossings.
     - serious
     - Votes have strict priority. Table readers are never stalled, and tables
       read by every lane stay in flops.
     - ``loss`` with shadow writes through I2C and the scrub active, failing
       on any cycle the sweep takes from votes, and the voter checker's
       assertion that votes are held back only at the credit limit.
   * - DR-4
     - Port 0 holds 25 clusters ahead of its marker k at cycle 63. After the
       forced close at cycle 90 its marker waits for the other ports forever.
     - serious
     - The merge keeps a closed-through number and pops every entry of a
       closed crossing at a port head, counting clusters as queue drops.
       Entries carry 8 sequence bits.
     - ``flood`` (one port flooded past the deadline, then recovery) and the
       merge unit test (25 clusters ahead of one marker at cycle 63).
   * - DR-5
     - An upset turns a queued cluster into a marker and stalls the merge, or
       changes a write address and corrupts eight crossings.
     - serious
     - Queue entry type, sequence and bank carry parity, and a failing entry is
       dropped and counted. The voter's address, bank and write enable carry
       parity, and a failing write is suppressed.
     - Merge unit test (a cluster turned into a marker and a marker with a
       corrupt sequence, each dropped and counted with no other crossing
       touched) and the voter unit test (an address upset in the write stage
       suppressed). The top-level test ``dr5_upsets`` flips queue entry
       fields and voter lane stage fields in random traffic, and only the
       crossing hit may differ from the model.
   * - DR-6
     - A crossing reset loads an earlier BCID, and a late hit of k - 1 maps
       into k + 2.
     - serious
     - The intake matches the hit against a history of the last eight
       crossings, the most recent match winning (extended by DR-18).
     - ``lateness`` and ``orbit_wrap`` cover the history, and ``bcr_move``
       moves the BCID back in mid-traffic with late hits, in both builds.
   * - DR-7
     - After a swap the shadow is the stale bank, so the next partial update
       and apply revert earlier settings.
     - serious
     - The live bank is copied into the freed bank after the drain.
     - Configuration unit test and the top-level ``epoch`` test (two partial
       updates, each applied, the second epoch holding both). The top-level
       test drives the configuration unit's apply inputs, because the apply
       command is not yet reachable from the pins.
   * - DR-8
     - A resync during a drain discards crossing S - 1, so a drain waiting for
       its frame never ends and every later apply is refused.
     - minor
     - The drain is counted in crossings and a resync ends it.
     - Configuration unit test (apply, resync, then an accepted apply) and
       ``epoch_resync`` through the command port.
   * - DR-9
     - An orbit length of 5 lets a hit seven crossings late alias to lateness
       2.
     - minor
     - ``ORBIT_LENGTH`` refuses values below 16.
     - ``orbit_wrap`` runs at the minimum, and ``regs`` writes values below
       16 through I2C and checks the refusal.
   * - DR-10
     - With offset 0 a road centred on 32b misses the nearest hit of bin 31
       and picks one from bin 30.
     - minor
     - The road is centred on 32b + 16 + offset.
     - Fitter unit test and ``bin_edge``.
   * - DR-11
     - The hit buffer, candidate slots and offsets are read wider than any
       macro word, so the rule that maps large arrays to macros cannot hold.
     - minor
     - Arrays read wider than one macro word per cycle stay in flops.
     - ``make synth`` reports flops and macros per unit (one run, on an
       earlier snapshot of the RTL: 96,800 flops and 136 macros).
   * - DR-12
     - Four cycles between the vote deadline and the candidates are too few
       for 3x3 suppression and top four of 128.
     - minor
     - Candidates are due at cycle 104 and fits at 122, with the deadline
       kept at 90.
     - Collector unit test (results within nine cycles of the close), the
       fixed-latency check of every top-level test, and ``make synth`` (the
       collector's worst path has +1,367 ps of slack before placement).
   * - DR-13
     - Synthesis merges the three copies of a voted register, which share
       clock, reset and next value, so the netlist keeps one flop per bit.
     - serious
     - Each copy is a separate instance of the voting primitive, kept in
       hierarchy, and the netlist is checked for three flops per voted bit.
     - ``make synth`` counts the flops of every copy and fails unless each
       voted register keeps three equal copies. It has not yet run on the
       voted RTL.
   * - DR-14
     - A hit of a crossing discarded by a resync arrives at a legal lateness,
       raises a cell and leaves a candidate in a slot bank that no close
       frees.
     - serious
     - A first live crossing, set at the end of initialization and at a
       resync. Hits of earlier crossings are dropped as out of window, and the
       merge's closed-through starts just before it.
     - ``lateness`` covers hits of crossings before the end of
       initialization, the voter, merge and collector unit tests resync in
       mid-traffic, and ``resync`` sends late hits of discarded crossings
       after a resync at the top level.
   * - DR-15
     - A masked strip on a busy port reads the mask every cycle, so a copy
       that waits for an idle reader never runs and configuration locks.
     - serious
     - Flop tables are copied on their own path, independent of readers, and
       the coefficient copy uses the cycles the fitter leaves free. The copy
       is bounded at 520 cycles.
     - Configuration unit test (copy within 520 cycles while every mask port
       reads every cycle and the fitter reads four cycles in nine).
   * - DR-16
     - Eight hit-buffer slots in the small build lose about 11 clusters over
       the loss run.
     - serious
     - The small build has 12 slots per layer, and the loss run fails on any
       hit-buffer overflow.
     - ``loss`` in both builds.
   * - DR-17
     - A second apply received in k + 1 is neither during the drain nor the
       copy, so it switches again at S + 1.
     - serious
     - Refusal starts in the cycle an apply is received and lasts to the end
       of the copy, judged at receipt.
     - Configuration unit test (applies in consecutive crossings, the second
       refused).
   * - DR-18
     - A crossing reset that moves the BCID back leaves two history entries
       with one BCID, and a late hit maps into the wrong crossing.
     - serious
     - Hits carry the 3-bit count of crossing resets and the history matches
       BCID and count together, which is unique over eight crossings.
     - ``bcr_move``, in both builds.
   * - DR-19
     - An upset in the crossing or bank field of the merge's output register
       moves a cluster of k into k + 4, whose cells and hit-buffer slots it
       then corrupts.
     - serious
     - The output register of the merge (cluster, close, queue drop and their
       crossings) is voted as a whole.
     - Merge unit test (upsets in each copy of the output register under
       traffic, outputs unchanged and each correction counted).
   * - DR-20
     - In a voter lane the cell tag and the forwarding selects were not
       checked. An upset in the modify stage's forwarding select makes a vote
       on word W start from the word last written to W', so the write copies
       the cells of eight crossings of W' into W. An upset in the crossing
       carried beside the lanes, an open tag, an offer valid bit or the
       overflow report moves or clears the data of another crossing.
     - serious
     - Every stage of a lane has its own parity over its crossing, bank,
       address, tag, forwarding and write-enable fields, checked in that
       stage, with the operation dropped and counted. The crossing and close
       pipelines, the open tags, the offer valid bits and the table-error and
       hit-buffer overflow reports are voted.
     - Voter unit test (read-stage tag, modify-stage forwarding select, two
       stages of one lane and a second lane in one cycle, a write enable raised
       in a lane without a vote, and upsets in every new voted register).
   * - DR-21
     - Two lanes fail their parity check in the same cycle, or two port heads
       fail theirs, and the counter adds one, so the counters no longer match
       the upsets injected.
     - minor
     - Units report counts, and each counter adds up to 1,023 a cycle. The
       merge drops every failing head in the cycle it is found.
     - Voter unit test (three stage checks failing in one cycle, bad cells in
       several banks and lanes removed by one sweep, offset double errors in
       three lanes for one cluster) and merge unit test (a corrupt entry on
       every port at once). At the top level, ``dr5_upsets`` flips two port
       heads and two lane stage fields in one cycle, and ``upsets`` flips two
       voted registers of one unit in one cycle for every ``VOTES_`` counter.
   * - DR-22
     - The voter lane corrects the selected offset codeword and subtracts it
       from the centroid in one cycle, which exceeds the 2.78 ns period on
       ASAP7.
     - serious
     - The corrected offset is registered, and the subtract moves into the
       read stage, whose address is a wire. The voter latency stays at four
       cycles and votes never lose a cycle.
     - Voter unit test (offers and writes at the fixed latency). Timing has not
       been measured, because ``make synth`` has not run on this RTL.
   * - DR-23
     - An apply transferred in phase 8 of k reaches the configuration unit in
       phase 0 of k + 1. Taken as received in k + 1, it is armed only after
       its load in phase 8 of k + 1 has passed, so the epoch never switches
       and every later apply is refused.
     - serious
     - An apply seen in phase 0 belongs to the crossing before and is armed
       at once. An armed apply stays armed until its load.
     - ``epoch_double`` (an apply sent in phase 8, then one inside its copy),
       in both builds.
   * - DR-24
     - The close marker of k on one port fails its parity check and is
       dropped. The merge waits for a marker of k on every port, so k stays
       open until its forced close at cycle 90 and the markers of k + 1 to
       k + 3 wait behind it. With the marker of k + 4 dropped as well, the
       backlog reaches k + 7, which ``dr5_upsets`` (large build, seed 1)
       once sent with the QUEUE flag and one cluster fewer than the model.
     - serious
     - A port's next marker implies a dropped one. Crossing k closes when
       every port's pending marker holds k or a later crossing. The markers
       of k are retired and later ones stay pending, and a crossing whose
       implying marker has not arrived is still force-closed at cycle 90.
     - Merge unit test (a marker dropped on one port, markers of one port
       dropped for two crossings four apart under traffic, and a dropped
       marker with its port idle past the deadline, against the test's own
       reference of the close rule) in both builds, and ``dr5_upsets``.
   * - DR-25
     - The close of k reaches the lanes in cycle t, and an upset flips a bit
       of one lane's close bank register before the end of t + 1. That lane
       frees and snapshots another bank, so k gets that bank's slots, the
       crossing owning it loses them, and bank ``k[2:0]`` stays valid into
       k + 8. A flipped offer bank puts an offer into another crossing. A
       flipped bit of the snapshot or engine crossing writes the result of k
       into the entry of k - 1, so both are lost. A flipped overflow report
       flags another crossing.
     - serious
     - The close, its crossing and the offer bank are registered in the
       collector and voted, once for the snapshot and once for each group of
       eight lanes, and every lane uses its group's copy. The crossing of the snapshot
       and of every registered engine level and the overflow report are
       voted.
     - Collector unit test (one copy of the close bank flipped in the central
       register and in the first lane group's register in the cycle after a
       close, upsets in every voted register of the collector under
       traffic) in both builds, and ``upsets``, which enrolls the new
       registers.
   * - DR-26
     - Lane s sweeps word w at cycle A, and crossing k closes just after with
       cells in w. Under a backlog the next visit of w comes up to 768 cycles
       later, fails the read-stage check on an upset in ``read_visit_reg``
       and is dropped, while the shared visit address moves on. The following
       visit comes one pass (512 cycles) later, about 1,280 cycles after A.
       Crossing k + 128 has the bank and tag of k, votes w from about cycle
       1,160 and reads the cell of k as live.
     - serious
     - Each lane reports the stage of every dropped operation. The voter keeps
       a voted history of the sweeps it issued, and when a dropped operation
       was a sweep it steps the visit address back to repeat it, at most five
       sweeps later. The gap stays under 800 cycles. The visit-gap assertion
       moved from the voter's sweep request to the lane's RAM write.
     - Voter unit test (read-stage visit address of one lane flipped on the
       first sweep of a word after its crossing closed, under a backlog, the
       word swept again within 800 cycles and crossing k + 128 voting from an
       empty cell, against the test's own reference) in both builds, and the
       voter lane checker in every run. A copy of the RTL without the repeat
       fails the case in the large build, with a gap of 848 cycles and the
       cell of k read by k + 128.
   * - DR-27
     - The maximum cluster width is 1, its reset value. Port 0 holds 25 of
       32 entries behind the marker of k, which waits for port 1, so nothing
       is popped. Four pairs in a row each emit two clusters, and in the
       fourth cycle a close adds the other layer's open cluster and a marker.
       A ready margin of one entry per transfer lets the level reach 35, and
       a queue that takes two entries a cycle and spills falls two entries
       behind at every close.
     - serious
     - Ready counts the entries still owed: the level, the write stage, the
       open clusters, the marker of a close and every transfer in the
       pipeline, a pair as two entries while a bank has a maximum width of 1.
       Ready falls above 20 owed entries, so the queue never overflows and the
       last cluster of a crossing written behind a burst leaves the queue by
       its vote deadline (close budget in the design). The queue takes the
       four entries of a cycle in order, with the marker last, from a
       registered write stage.
     - ``pairs`` (``+test=pairs``) in both builds: ready falls during the
       burst and the crossings after the held one close by their markers.
       ``loss`` in both builds, and the intake checker's assertions in every
       top-level run: no queue overflow, ready low above the limit and no
       cluster written behind its own marker.
   * - DR-28
     - Small build, layer 0, cluster [254] open, a pair at strip 255. Strip
       256 wraps to 0, the mask of the second strip is read past the layer,
       and the cluster grows to last strip 0, so its centroid lands 128
       strips away.
     - minor
     - A pair at the last strip of its layer is taken as the single hit on
       that strip and counted in ``PAIRS_AT_LAST_STRIP``. The mask of a
       second strip is not requested.
     - ``pairs`` (``+test=pairs``) in both builds, and the intake checker's
       assertions that a pair in the cluster stage never reaches past the
       last strip, an open cluster never ends below its first strip and every
       pair at the last strip is counted once.
   * - DR-29
     - Large build, every port busy, every cluster of k already issued. The
       markers of k are written in cycle 67 behind five to seven clusters per
       port of crossings k + 2 to k + 6, which the front end sent early as
       pairs. The merge pops one entry a cycle, so the last marker of k
       reaches its head after cycle 88 and k is force-closed with nothing to
       drop (crossing 846 of ``same_cell``, crossing 511 of
       ``epoch_rewrite``).
     - serious
     - Each port records the queue slot of the last cluster of every crossing
       and reports the crossing drained once its marker is written and that
       cluster has left. The merge closes k when every port holds a marker of
       k or later or reports k drained, and serves first the ports that have
       not. The drain state is voted.
     - ``same_cell`` and ``epoch_rewrite`` in the large build, ``loss`` in
       both builds, and the merge checker's assertion that a normal close
       follows a cycle in which every port held or drained a marker. The
       merge unit test drives no drained report.
   * - DR-30
     - Large build, every port busy. The last cluster of crossing 117 is
       sent six crossings late and written behind 17 entries of later
       crossings on its port, while the merge grants a cluster in every
       cycle from crossing 117 to 133 and serves the ports round robin
       until the markers of 117 are written. The cluster is still queued
       at the vote deadline (``pairs``, seed 1).
     - serious
     - Not fixed. A grant that serves first the ports holding a cluster of
       the next open crossing, then the ports that have not reached it,
       then any port, from a registered mask, was built and run. It made
       the run worse (5 forced closes and 5 drops instead of 3 and 4),
       because a crossing gains the preference only when the one before it
       closes, so one crossing that runs to its deadline leaves the next a
       few cycles, and it cost 10 ps on the merge's worst path. The close
       budget is three pops short for one port at the ready limit, so the
       limit stays at 20.
     - ``pairs_width_one`` in the large build, listed as failing.
