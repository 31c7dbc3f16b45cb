# Medway-SF

Medway-SF is a muon-chamber segment finder for a strip chamber. Strip hits
arrive on valid/ready ports tagged with their bunch crossing. The block
clusters them, votes each cluster into a slope by intercept Hough accumulator,
keeps the best cells of each crossing, fits a straight line to the nearest hits
and sends up to four segments per crossing in a CRC-guarded frame, exactly 14
crossings after the crossing the hits belong to. Everything runs in one
360 MHz clock, nine cycles per 40 MHz crossing.

```
 hit ports --> intake --> merge --> Hough voter --> collector --> fitter --> framer --> link word
 (P ports)    lateness,   barrier,   NS lanes of     2 slots per   road,       one frame
              mask,       closes     read-modify-    lane, ghosts, sums,       per crossing,
              clusters               write SRAM      top K         coefficients CRC-16
                                        |                             ^
                                        +------> hit buffer ----------+
 timer (phase, crossing, BCID, history)     configuration (two banks, tables, register map)
```

## Builds

| Parameter | Large | Small | Reduced (layout and gate level) |
| --- | --- | --- | --- |
| Layers x strips | 8 x 512 | 4 x 256 | 4 x 64 |
| Hit ports | 4 | 2 | 2 |
| Hough cells (slope x intercept) | 64 x 128 | 32 x 64 | 4 x 16 |
| Segments per frame | 4 | 2 | 2 |
| Link word | 32 bits | 16 bits | 16 bits |
| Hit-buffer slots per layer | 8 | 12 | 8 |

`rtl/msf_large.f` and `rtl/msf_small.f` list the sources of each build and
`syn/msf_reduced.f` the reduced build, which `make lint`, `make elab` and the
`random` and `upsets` runs of `make test` also cover. The top level is
`msf_top`. The specification is in `doc/interface.rst`, the design in
`doc/design.rst`, the verification plan in `doc/verification.rst` and the
design review findings in `doc/design_review.rst`.

The whole `msf_top` of both shipped builds is synthesized and timed (`make
synth`, `make synth-small`) but not laid out, because the large build is
about a million cells and the OpenROAD flow is practical only below about
40,000. `make pnr` lays out each of the 14 units of `msf_top` as its own
top at the reduced sizes, from one `syn/config.mk` and one
`syn/constraints.sdc`. The configuration unit and the voter stay above
40,000 cells after synthesis at those sizes and are laid out at that size.
The fitter passes the size check with 37,903 cells and ends above 40,000
with the buffers of its layout. The intake port is laid out once, as the last port. The two
OR gates that combine the resync sources in `msf_top` belong to no unit and
are timed only by `make synth`. The reduced build needs at least 64 strips, and
an intercept bin is four strips wide, so 64 strips give 16 bins. At these
sizes no array passes the 4,096 bits at which the RAM wrapper maps to the
register-file macros, so every array stays in flops.

## Use

The test command is `.ci/run`. It runs these targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both shipped builds and the reduced build, Verilator and slang elaboration of `msf_top` of both shipped builds with the bound checkers of `dv/checkers`, and a C syntax check of `sw/msf_regs.h` |
| `make test COVERAGE=1` | model self-test, unit tests, top-level tests of both builds and the `random` and `upsets` runs of the reduced build, each testbench built with line, branch and user coverage |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points over those runs, at least 90% per shipped build and in total, the reduced build reported without a limit |
| `make elab` | Yosys elaboration of both shipped builds and the reduced build, no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the voted register, the framer, the configuration epochs and the Hough cells at small sizes (below) |
| `make mutants` | planted faults of the units whose tests pass, each applied to its own copy and run against its test, the copies built through a shared compile cache (54 rows, 47 active, 5 proved equivalent, 2 waived) |
| `make mutants-prove` | eqy and SymbiYosys proofs of the planted faults marked equivalent |

Longer runs are `make loss`, `make efficiency` and `make loss-occupancy`
(the small build's loss run below the target occupancy). The SymbiYosys
miters of `make mutants-prove` and the proofs of `make formal` read the RTL
with the yosys-slang plugin, and `make mutants-check` checks that every
planted-fault row is at its line. `make test` without `COVERAGE=1` builds
and runs the plain testbenches, and `make coverage` scores only the data that
`make test COVERAGE=1` left under `build/coverage`, as described in
`doc/verification.rst`. `.ci/run` prints the time of every step, and runs
`make formal` and `make mutants-prove` beside the tests at low priority. `make synth` synthesizes the large
build on ASAP7 through the OpenROAD flow (`FLOW_HOME` must point at it) and writes per-unit cells, flops, macros and
the worst setup paths to `build/synth/report.txt`, and `make synth-small` does
the same for the small build.

Layout and gate-level runs are outside `.ci/run` too.

| Target | What it does |
| --- | --- |
| `make pnr-synth` | synthesizes the whole reduced `msf_top` through the flow (`build/pnr/flow`), or one unit with `PNR_UNIT` |
| `make pnr-synth-report` | per-unit cells, flops and macros and the worst setup paths of the last `make pnr-synth` at WC before placement, in `build/pnr/synth_report.txt` |
| `make pnr PNR_UNIT=merge` | synthesizes one unit at the reduced sizes, checks its size, places, routes and times it at the WC and BC corners and runs the sign-off check, in `build/pnr/merge` |
| `make pnr` | the same for all 14 units in turn, largest first, failing at the end if any unit failed, with one row per unit in `build/pnr/summary.txt` |
| `make pnr-check` | the sign-off check alone on the last layout of one unit or of all: every report and section present, no unrouted net, no router DRC violation, a 2,778 ps clock with at least 50 ps setup and 20 ps hold uncertainty, the budget's minimum and maximum delay against `clk` on every port but the clock, clean constraint checks (no unclocked flop, unconstrained endpoint or loop), and a timed path with no negative slack for setup and hold at both corners |
| `make gl-reset` | Icarus simulation of the synthesized netlist of the reduced build with the ASAP7 cell models, from unknown state through reset, checking that `s_hit_ready`, `m_link_data`, `i2c_sda_oe` and `cal_pulse` are known in each of the 2,000 cycles after reset |
| `make gl-test` | port-only top-level test (`dv/tb/tb_gl.sv`) of the reduced build's synthesized netlist, flattened by Yosys from the ASAP7 Liberty functions and run in Verilator, checked by the reference model |
| `make gl-test-rtl` | the same test on the reduced build's RTL |

`syn/config.mk` and `syn/constraints.sdc` serve `make synth` and `make
pnr`. The SDC gives every port of a unit a maximum delay of 40% and a
minimum of 2% of the period and states its reasons. It sets a setup clock
uncertainty of 50 ps (30 ps of period jitter of the PLL that makes the core
clock from the bunch clock, and a 20 ps sign-off margin), a hold uncertainty
of 20 ps (the margin alone, because jitter cancels on one edge) and a 20 ps
transition on the ideal clock. The one timing exception of the layouts is
the false path from the asynchronous I2C pins, which enter through the
synchronizer wrapper. The synthesis timing report of `make synth` also
leaves out the paths from `rst`, whose net has no buffers before
placement.

## Features

- Four (two) valid/ready hit ports, each taking one strip or a pair of
  adjacent strips of one layer per cycle, lateness 0 to 6 by a history of
  (BCID, crossing-reset count) pairs, late and out-of-window hits dropped and
  counted, and a pair at the last strip of a layer taken as one strip and
  counted.
- Strip mask of each crossing's own configuration bank, clusters per layer
  with a maximum width, centroids in 1/8 strips, close markers at cycle 63 and
  an ordered merge that closes a crossing without costing a vote cycle once
  every port holds its marker or has written it with every cluster of the
  crossing gone, with a forced close at the vote deadline and recovery after
  a flood.
- Hough voter with one lane per slope bin, a three-stage read-modify-write
  per lane into dual-port RAM with forwarding at distances one and two, tags,
  cell parity and a paced background sweep that keeps every word within the
  tag lifetime. Every lane stage checks the parity of its crossing, bank,
  address and write-enable fields and drops and counts a failing operation,
  a dropped sweep is repeated, and the merge output and the crossing
  pipelines beside the lanes are voted.
- Candidate collector with two slots per lane and crossing, 3x3 ghost
  removal and top-K ranking, one crossing per cycle.
- Fitter with roads centred on the bin, the nearest hit per layer chosen in
  one cycle, per-mask coefficients and a pipelined multiplier datapath, slope,
  intercept, chi-square and quality, and no result for a crossing still open
  at its candidate read (cycle 104).
- One frame per crossing at a fixed phase, 14 crossings after its hits, with
  CRC-16, idle frames and alignment frames after reset.
- Two configuration banks of every table and setting, read by each crossing's
  own bank, with the epoch switch, drain, bank copy, refusal and posted
  shadow writes, while segments are found.
- Fast-command decoder for extended Hamming (8,4) codewords with single-error
  correction and counted drops, acting two crossings after receipt: crossing
  reset, orbit mark, apply, calibration pulse with a configured delay, and
  resync with 14 alignment frames.
- Watchdog that resyncs only when a live crossing has no close by its
  deadline plus a margin, or a frame slot has no fit result.
- I2C target (strap address, up to 1 MHz, spike filter, 16-bit register
  address with auto-increment, timeout) on the register map, and a C register
  header in `sw/msf_regs.h`.
- Triple-voted control state with writeback every cycle in every unit, each
  copy kept as its own instance through synthesis, and per-unit counters of
  every register corrected.
- SECDED strip masks, offsets and coefficient sets of both banks, corrected
  on every datapath read, with a background scrub and corrected and
  uncorrectable counters.

## Results

Figures come from the make targets named in each row, on the builds named.
Unless a row names an earlier revision, it was measured on this revision.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency | segment of crossing n in the frame of n + 14 | every frame of every top-level test, checked by the receiver model and the reference model | `make test`, `make loss` |
| Loss, small build, with strip pairs | no hit lost at Poisson mean 6 over 100,000 crossings, with I2C shadow writes | seed 1: 1,197,800 strips in 798,840 transfers (398,960 pairs), none late by port bandwidth or sent late, 0 late and 0 out-of-window hits, 0 queue drops, forced closes and hit-buffer overflows, all 101,802 frames equal to the model, worst fit 0.429 LSB; seed 2: 1,201,795 strips, the same zeros and frames. No hit is lost, but each run holds one port's ready low for one cycle (port 1 in seed 1, port 0 in seed 2), which the run's own check fails (fails, see known issues) | `make loss`, model figures from `dv/model/msf_check.py` on the run logs |
| Loss, large build, with strip pairs | as above | seed 1 passes: 1,200,725 strips in 800,823 transfers (399,902 pairs), none late by port bandwidth or sent late, 0 late and 0 out-of-window hits, 0 queue drops and forced closes, no port held back, all 101,802 frames equal to the model, worst fit 0.524 LSB slope and 0.500 LSB intercept; seed 2 passes: 1,198,579 strips in 798,797 transfers (399,782 pairs), the same zeros, no port held back, all 101,802 frames equal to the model, worst fit 0.524 LSB slope and 0.500 LSB intercept (RTL before the queue-entry field macros and the merge's four-bit vote count) | `make loss` (`top-large-loss-1-full`, `top-large-loss-2-full`) |
| Loss margin, small build | highest Poisson mean in steps of 0.5 at which seed 1 loses nothing | `make loss-occupancy` reports none, because its first step (mean 6) fails the run's own check on the one-cycle ready hold above. At mean 6.5 (run by hand) 8 strips are sent late, 25 clusters are dropped and 22 crossings force-closed, with 1,448 vote-stall cycles. Counting lost hits alone, the margin is below 0.5 (RTL before the queue-entry field macros) | `make loss-occupancy` |
| Efficiency, large build (before the strip-pair intake) | at least 98% | 100.00% (10,000 of 10,000 tracks) | `make efficiency` |
| Efficiency, small build (before the strip-pair intake) | at least 98% | 99.36% (9,936 of 10,000 tracks) | `make efficiency` |
| Fit accuracy (before the strip-pair intake) | within 1 LSB of NumPy | worst 0.525 LSB slope, 0.500 LSB intercept over 88,072 segments of both builds | `make efficiency`, `make loss` |
| Frames against the reference model | bit for bit | every frame of every top-level run in `make test` matches (the runs in `TOP_KNOWN_FAILING` fail) | `make test` |
| Coverage | 90% of RTL lines and branches per build and in total, every cover point of the test plan | large build 848 of 850 lines (99.76%) and 561 of 570 branches (98.42%), small build 99.76% and 564 of 570 (98.95%), all builds 99.76% and 565 of 570 (99.12%), reduced build 84.71% and 81.23% (no limit); every cover point of the test plan hit in both shipped builds, over the 115 runs of `make test COVERAGE=1` | `make test COVERAGE=1`, `make coverage` |
| Formal proofs | the four invariants at 4 slopes by 8 intercepts | voted register corrects one upset copy in a cycle, unbounded (widths 1, 8, 13); one whole frame per crossing slot with its crossing's segment count and the alignment slots after reset and resync, unbounded by 4-induction (small build); no bank that a live crossing uses is written or copied into, and every crossing and frame header keeps the bank and epoch of its start, with applies, refused applies, resyncs and resets arriving freely, unbounded by 4-induction (4 layers, 4 slopes); every Hough cell read and written equals the accepted votes of its crossing, from reset with resyncs arriving freely and closes paced by the crossing schedule, unbounded by 5-induction for each of 4 lanes (8 bins), including saturation, forwarding at distances one and two and the sweep before a tag returns, every cover reached within 75 cycles; 109 s with `JOBS=2` beside the tests in `.ci/run` | `make formal` |
| Synthesis, large build (RTL before the merge change and the counter-event register, see known issues) | 360 MHz on ASAP7, with 50 ps setup and 20 ps hold clock uncertainty | 1,097,799 cells, 119,920 flops, 136 macros, worst setup slack +525 ps at WC before placement, 0 of 130,170 endpoints failing; the worst endpoints are in the configuration unit's register read (46 logic levels); 1,806 s of Yosys | `make synth` |
| Synthesis, small build (RTL before the counter-event register) | 360 MHz on ASAP7, with 50 ps setup and 20 ps hold clock uncertainty | 444,754 cells, 55,854 flops, 64 macros, worst setup slack +663 ps at WC before placement, 0 of 59,533 endpoints failing; the worst endpoints are in the configuration unit's register read (43 logic levels); 749 s of Yosys with 4 cores | `make synth-small` |
| Synthesis, reduced build (RTL before the queue-entry field macros and the merge's four-bit vote count) | flow input for the gate-level test | 221,879 cells, 506,408 gates and 33,013 flops after flattening, 1,829 s with one core; not timed | `make pnr-synth` |
| Layout, unit by unit at the reduced sizes | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC at 360 MHz, with minimum and maximum delays on every port | see the table below: 8 of 14 units pass on this revision and the framer on an earlier one; the voter's detailed routing was ended by the machine running out of memory, and the hit buffer, intake port, collector and counters were not laid out to the end on this revision, so `make pnr` has not been seen to pass as a whole | `make pnr`, `make pnr PNR_UNIT=<unit>` |
| Gate-level reset, reduced build (netlist of the row above) | synthesized netlist, started from X in Icarus, leaves reset with every control output known | `s_hit_ready`, `m_link_data`, `i2c_sda_oe` and `cal_pulse` known in all 2,000 cycles after 8 cycles of reset, strip-pair inputs tied low | `make gl-reset` |
| Gate-level top-level test, reduced build (netlist of the row above) | synthesized netlist passes one top-level test against the reference model | seed 1 passes: 39,453 crossings (15,045 with traffic), all 39,375 data frames, 50 register reads and 15 counters equal to the model, run log identical to the RTL run, 168 s of simulation after a 1,241 s testbench build with `JOBS=2`; seed 2 passes too (39,371 frames) and matches the RTL | `make gl-test`, `make gl-test GL_TEST_SEED=2` |
| Same test on the RTL | as above | the same figures, 4 to 11 s of simulation | `make gl-test-rtl` |

Layout of each unit at the reduced sizes (`make pnr PNR_UNIT=<unit>` with
the settings of this revision, slacks in ps after routing with 50 ps setup
and 20 ps hold clock uncertainty, no unrouted net in any finished row).
Each finished row of this revision passed `make pnr-check` with its checks.
The fitter was
laid out from the previous revision's files with the 100 ps setup margin
given on the command line, so its RTL and flow settings are those of this
revision. The framer's row
is from an earlier revision with the same framer RTL, laid out before the
setup margin and before the port delay and constraint checks.

| Unit | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| configuration unit | 51,524 | 7,345.8 | 88 | 83 | 891 | 28 | 0 | pass |
| voter | 46,160 after synthesis | | +98 after global routing | | | | | detailed routing ended by the machine running out of memory |
| fitter | 45,653 | 5,589.6 | 39 | 53 | 900 | 17 | 0 | pass |
| hit buffer | | | | | | | | not laid out on this revision |
| intake port | | | | | | | | not laid out to the end on this revision |
| collector | | | | | | | | not laid out on this revision |
| counters | | | | | | | | not laid out on this revision |
| framer (earlier revision) | 7,250 | 979.9 | 835 | 54 | 1,217 | 28 | 0 | pass |
| timer | 2,461 | 404.1 | 910 | 28 | 1,288 | 28 | 0 | pass |
| merge | 2,213 | 313.4 | 126 | 24 | 332 | 25 | 0 | pass |
| I2C target | 1,594 | 250.7 | 1,261 | 29 | 1,449 | 19 | 0 | pass |
| counter events | 994 | 94.0 | 142 | 25 | 338 | 17 | 0 | pass |
| fast-command decoder | 946 | 138.5 | 185 | 25 | 358 | 25 | 0 | pass |
| watchdog | 717 | 94.8 | 327 | 27 | 422 | 31 | 0 | pass |

The loss and efficiency measures are defined in `doc/verification.rst`.

## Known issues

Each line is a feature not yet built, a check not yet run, a test that fails
or a weakness found so far. Tests that fail are listed in
`TOP_KNOWN_FAILING` in `dv/tb/top.mk` and run by `make test-known`, which
reports them without failing. Nothing here fails CI.

- `large:pairs_width_one:1` fails (`TOP_KNOWN_FAILING`): cluster-width-1
  pairs in crossings 118 to 124 after the apply of crossing 110, with tracks
  in crossings 113 to 125, give 3 forced closes (crossings 117, 121 and 122)
  and 3 queue drops, and the frames of crossings 117 and 121 differ from the
  reference model. The part was split out of `pairs`, which failed as a whole
  in the large build and has never passed there with these cases. A trace of
  the whole run found every cycle from crossing 117 to 133 granted, about 156
  clusters in 168 vote cycles, and the last cluster of crossing 117 (sent six
  crossings late) written behind 17 entries of later crossings, so it is
  still queued at its vote deadline. A grant that serves first the ports
  still holding a cluster of the oldest open crossing made the whole run
  worse, 5 forced closes and 5 drops (DR-30 in `doc/design_review.rst`), and
  was not taken. `pairs` (every other case, both ready-margin bursts among
  them) passes in both builds, and so does `small:pairs_width_one:1`.
- `epoch_in_flight` in the large build failed until its traffic was changed:
  its narrow bank (cluster width 1) got whole tracks in the first crossings
  of the new epoch, so crossings 101 to 108 carried 128 clusters and 197 to
  204 carried 157, which an offline earliest-deadline schedule at one vote a
  cycle could not serve either. The large build now sends those tracks as
  single strips, spreads their repeats over every other crossing and draws
  its background at the loss target's occupancy (62 and 71 clusters in the
  same crossings). The small run is unchanged. The run passes, with seeds 2
  and 3 run by hand too.
- `large:table_errors:1` fails (`TOP_KNOWN_FAILING`, never passed): it
  offers 7.16 clusters per crossing (its random traffic plus a track every
  third crossing), more than the 6.75 that the voter takes once its sweep
  credit reaches its limit (the voter item below), so 35 clusters are
  dropped and 12 crossings force-closed from crossing 315 and 12 frames
  differ from the reference model. The same traffic with the tables left
  clean fails identically, and with the credit held below its limit it
  passes. `large:table_errors_occupancy:1` in `make test` covers the large
  build instead, with the same table errors, scrub setting and checks at
  5.88 clusters per crossing, and passes. The sweep reserves one cycle in
  four, twice what it needs.
- `large:queue_limit_every_port:1` and `small:queue_limit_every_port:1`
  fail (`TOP_KNOWN_FAILING`, never passed): every port holds 9 (large) or 30
  (small) single-strip clusters of crossings 118 to 122 and then sends one
  cluster of a track in crossing 117 at lateness 6, and 2 clusters are
  dropped and one crossing force-closed where the model expects none. That
  case lies past the close budget of `doc/design.rst` and is overload by
  `doc/interface.rst` (Queue overflow). `queue_limit` (the two one-port cases
  at the ready limit) and `queue_budget` pass in both builds.
- In the large build a cluster sent late on a port, queued behind more than
  about five entries while every port is busy, is dropped at its vote
  deadline even when the total load is below one cluster per cycle, because
  each port's queue is a FIFO that the merge serves round robin.
  `doc/design.rst` (Close budget) and `doc/interface.rst` (Queue overflow)
  count such a burst as overload.
- `c_fcmd_double_dropped_*` count a double error only when it lies two bits
  from exactly one command's codeword (10 of the 28 two-bit errors of each
  command), because the decoder cannot tell which command the others came
  from. The fitter's offset read has no cover point of its own, and
  `c_mask_read_corrected` reads the intake and mask-decoder signals by
  hierarchical name.
- `make loss` fails in the small build on the run's own check that no
  port's ready is ever held low: each seed holds one port for one cycle in
  100,000 crossings. No hit is lost, nothing is dropped or force-closed and
  every frame matches the model. The ready limit is 20 owed entries since
  the drain close (below). `make loss-occupancy` stops at the first run that
  fails any check, so it reports no mean. The large build passes both seeds.
- The ready limit of a port is 20 owed entries since the merge closes a
  crossing on the ports' drain reports (DR-29 in `doc/design_review.rst`).
  `doc/design.rst` gives the close budget: 20 pop cycles from cycle 68 to
  87, which at the ready limit does not cover every port busy at once and
  is three pops short for one port served alone. The flood test therefore
  floods every port, because one flooded port no longer forces a close.
- The merge holds the head register of each port queue, which is neither
  reset nor voted, so that `head_pop` starts at flops. An upset there is
  caught by the entry parity like one in the queue. The upset test's flip
  of that register now lands in the merge, so the `dr5_upsets` logs differ
  from the earlier ones in the order of a few records, while the other
  top-level logs of the runs compared are byte-identical.
- The unit port budgets overlap by 20% of the period, so only whole-top
  synthesis (`make synth`) times the paths between units, without wires.
  The two resync OR gates of `msf_top` are in no unit layout, and the
  intake port is laid out once, as its last port.
- The unit port delays are set against the ideal clock, while the flops of
  a unit layout see about 300 ps of clock-tree insertion delay. Every input
  path of a unit layout therefore carries a few hundred ps of hold buffers
  that the whole design would not need, and the flow keeps a 100 ps setup
  margin in its repairs so that the routed paths stay positive. The
  fitter's worst path (`phase` to the road centre, 49 cells deep with its
  hold buffers) keeps +39 ps at WC.
- The layouts are of the reduced sizes: the large build's four-port merge
  grant and the small build's 12-slot hit-buffer read have not been laid
  out. `make pnr-check` does not read the flow's antenna check, which the
  requirements do not name.
- `make synth` ran on the RTL before the merge change and the
  counter-event register, with the clock uncertainty, and passes (+525 ps).
  Neither change is in it.
- `make pnr` has not been run as a whole on this revision, so it is not
  shown to pass. The voter with the 100 ps setup margin reached +98 ps of
  WC setup slack after global routing twice, and both detailed routes were
  ended by the machine running out of memory (about 15 GB each, with other
  jobs beside them). Run it alone. The hit buffer, intake port, collector
  and counters have not been laid out to the end since the setup margin
  was added, and the framer only before it (see the layout table). Their
  RTL is unchanged since, but the flow's repairs are not.
- The netlist of `make gl-test` and `make gl-reset` was synthesized from
  the RTL before the queue-entry field macros, the merge's four-bit vote
  count and the head registers in the merge. Neither check injects upsets, so the offset decoder's check-bit
  path is not exercised at gate level, and the run has no pair at the last
  strip, so the `PAIRS_AT_LAST_STRIP` read compares zero with zero (it still
  tells the index apart from `LATE_HITS`, which reads 199).
- A read of `PAIRS_AT_LAST_STRIP` (0x8140) returned `LATE_HITS` in every
  build, because the configuration unit decoded five bits of the counter
  index. The port-only gate-level test found it, the index is six bits now,
  and the configuration unit test reads every counter.
- With every strip its own cluster and bursts of up to 32 clusters in one
  crossing, the large build force-closes crossings and drops clusters (505
  forced closes and 895 drops in 15,045 crossings of a port-only probe of
  `make gl-test-rtl` with large-build sizes). That traffic is far burstier
  than the Poisson traffic of the loss target.
- `make gl-test` runs the netlist in Verilator from the Liberty functions
  of the cells, with two-state logic, so it checks function only, and
  `make gl-reset` covers unknown values.
- `dv/tb/msf_config_gen.py` has no reduced-build values for the `orbit`
  and `calibration` tests, and the reduced build's `random` and `upsets`
  runs find 87.9% and 89.8% of their tracks (not a target of that build).
- `VOTE_MISMATCHES` is incremented from an unvoted register
  (`u_counter_events.vote_total_reg`), so an upset there gives one wrong
  increment.
- The fitter counts a crossing as closed when `closed_through` is 0 to 11
  crossings past it, so a merge stalled for more than 244 crossings with the
  watchdog off would bring back empty fit results (frames are unchanged).
- The Hough cell proof assumes that every crossing closes by its vote
  deadline, fixes the offsets and injects no upsets. A merge that stops
  closing for more than about 110 crossings, followed by a resync, is
  outside it and could expose a stale cell (found by reasoning, not run). Of
  its planted faults only a count wrap was searched to a counterexample
  (step 19), and the others fail the induction only. The framer proof
  compares the CRC word with a second copy of the design's CRC unit. The
  epoch proof leaves out the units that read the tables, which the epoch
  checker covers in simulation, and the scrub write-backs.
- The init_busy and resync copies of the merge, watchdog and framer (two
  voted copies each) and of the fast-command decoder, hit buffer, collector
  and fitter (one) are written out in each unit rather than in one shared
  module. The timer, intake ports, configuration unit and I2C target read
  the central registers, which are not among the worst paths of `make
  synth`.
- A fresh-clone `.ci/run` of this revision's RTL passed in 3,117 s on the
  8-core machine with two unit layouts beside it (step times in
  `doc/verification.rst`), of which `make test COVERAGE=1` took 2,367 s.
  The previous revision passed in 893 s with nothing beside it, so a loaded
  machine can still approach the 60-minute limit. The testbench writes
  design tables and voted registers from its test tasks, so Verilator
  evaluates the logic behind them again in every time step, about five
  times per clock, and the coverage build simulates about four times slower
  than the plain one. Neither was changed.
- Planted-fault copies are built through a compile cache with loops left
  rolled (`--unroll-count 1`) and ungrouped C++ for the small unit tests,
  which `make test` does not use. The unfaulted RTL passed every catching
  test with these options once, and `make mutants` does not check that
  again. A unit run that ends on a bound assertion has neither a PASS nor a
  FAIL line, so its recipe stops under `pipefail` without printing FAIL
  (the test still fails, and six kills print no failure line).
- The fitter unit test's `$urandom` stream depends on the build: its
  coverage and plain builds reset in cycles 4,506 and 4,507 for seed 1.
- `make gl-reset` holds reset for 8 cycles and checks the outputs for 2,000
  cycles, which covers the table initialization and the first frames after
  it. It drives the hit, command and I2C inputs to fixed idle values, so it
  shows the outputs known after reset with idle inputs, not under traffic.
  The cell models run as zero-delay logic.
- Each voter lane carries its own copy of the operation's kind, bank, tag,
  layer, centroid and sweep address (about 3,072 flops in the large build),
  because each lane's stage parity covers its own copy. Sharing them was not
  tried.
- The collector lanes' offer valid and slot valid bits are not voted. An
  upset there adds or removes one candidate of the crossing that next uses
  that slot bank.
- The intake's capture, request and cluster stages do not vote the
  transfer's valid bit, layer, strip or pair bit, so an upset there can
  change, add or remove one or two hits.
- `CELL_PARITY_ERRORS` is checked in `accumulator_upsets` only as at most the
  cells hit, because a flipped cell can be overwritten by a write already in
  flight, or wait for a sweep pass beyond the end of the run.
- Six planted-fault rows (M02, M03, M06, M11, M12, M13) left the table because
  voting rewrote their lines. No replacement rows have been drawn. Planted-fault
  runs build with `SIM_OPT=-O0`, because each builds a full testbench.
- The fast-command decoder, I2C target and watchdog have four planted-fault
  rows each (M33 to M44, two control and two data, because the draw splits
  every count evenly between the classes). M40 and M44 survive their unit
  tests and are proved equivalent by k-induction at depth 2 on SymbiYosys
  miters of the original and mutated module (`make mutants-prove`), not by
  eqy or mcy as the requirements name, because each rests on a register
  state that an eqy partition cuts at a matched register. M44 is equivalent
  only with `msf_timer` driving `init_busy_early`, as in `msf_top`. At the
  watchdog's own ports, with `init_busy_early` low after reset, the lag's
  reset value is read. Neither miter injects upsets.
- Rows M45 to M66 were drawn over the configuration unit, SECDED codec, hit
  buffer, counters, CRC and voted register. M45 to M48, M50 to M54, M57,
  M60, M61, M63 and M66 are killed by their tests. M59 and M65 survived until
  the fitter testbench counted the hit buffer's corrections and the random
  top-level run failed on any vote correction, and M55 until the
  configuration unit test wrote strip-mask addresses with only the layer or
  the byte field out of range, and all three are killed since. M49 and
  M64 are proved equivalent. M58 and M62 left the table because they do not
  build.
- M56 is waived. It makes the reset loop of the strip-mask tables count
  down from zero, so the simulator hangs in the first reset cycle and the
  run ends only on the wall-clock time-out. M10 is the other waiver, so the
  table has used both waivers that the plan allows.
- `regs` samples each table instead of reading it whole, because one byte at
  1 MHz costs 3,240 cycles, about a second of simulation in the large build.
  It is still the longest top-level test, at 346 s of CPU in the large build
  and 106 s in the small build (`make test`).
  For the same reason it reaches the I2C timeout by depositing the target's
  timer 3,600 cycles short of 360,000 while a read is stalled, so the full
  1 ms of the timeout runs only in the I2C unit test. The model leaves
  uncompared a read whose fetch window holds an epoch switch, a copy or a
  refused apply, and the `I2C_TIMEOUTS` and vote counters, which the
  testbench checks.
- The model ends a hold of the closes at the next resync, whereas the
  testbench releases its force only in the crossing of the expected watchdog
  resync, so a command resync inside a hold would fail the model check. No
  test sends one.
- The voter takes one vote cycle in four once its sweep credit reaches its
  limit, so sustained traffic above three clusters in four cycles for more
  than about 250 cycles loses vote capacity. Poisson mean 6 never reaches that
  limit, and the loss run fails on any such cycle.
- A cluster dropped after its crossing's frame has left (possible only under
  sustained overload) is counted but flags no frame.
- The flood case of the merge unit test (seed 1, large build) failed in its
  coverage build because the testbench expected clusters of the force-closed
  crossing to be dropped on the flooded port alone. The interface
  specification drops every queued cluster of a force-closed crossing,
  whatever its port. In that run's random stream port 2 held clusters of
  later crossings ahead of its three clusters of the flooded crossing, and
  the round-robin merge, which issued a cluster in every cycle from the window
  close to the deadline, did not reach them. The testbench now accepts such
  drops and requires a cluster in every one of those cycles instead. The
  merge was not changed.
- Verilator counts lines on procedural statements only, so a continuous
  assignment is measured by the branches of its conditional operators alone.
- The framer's word select reads past the nine frame words for phase values 9
  to 15, which the timer never produces. The formal runs replace the X that
  this gives with a free value.
- The large build holds 119,920 flops (`make synth`, table in `doc/design.rst`),
  against the architecture's estimate of 52,000 for the flop arrays, which
  make up about 54,000 of them.
- `watchdog_stall` makes its stall by clearing one fit result in the framer's
  voted entry-valid register (all three copies) after the result arrives and
  before its frame is built. The three `watchdog_close` tests make a crossing
  without a close by forcing the merge's close decision low, and run with
  `+merge_deadline_held=150`, which waives the merge checker's deadline
  assertion only while crossing 150 is the oldest open crossing.
- The voting checker (`dv/checkers/msf_tmr_checker.sv`) needs
  `msf_upset_pkg`, which lies in `dv/tb/msf_upset.sv` beside upset hooks
  that name `tb_top.dut`. It therefore compiles only with the top-level
  testbench, and `make lint` leaves it out of the checker elaboration.
- The epoch port checker, bound in `msf_intake_port`, names the merge's head
  register upward (`u_merge.head_entry_reg`), so it compiles only where the
  intake port sits in `msf_top`.
