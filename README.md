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

| Parameter | Large | Small |
| --- | --- | --- |
| Layers x strips | 8 x 512 | 4 x 256 |
| Hit ports | 4 | 2 |
| Hough cells (slope x intercept) | 64 x 128 | 32 x 64 |
| Segments per frame | 4 | 2 |
| Link word | 32 bits | 16 bits |

`rtl/msf_large.f` and `rtl/msf_small.f` list the sources of each build. The
top level is `msf_top`. The specification is in `doc/interface.rst`, the
design in `doc/design.rst`, the verification plan in `doc/verification.rst`
and the design review findings in `doc/design_review.rst`.

## Use

The test command is `.ci/run`. It runs these targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, and a C syntax check of `sw/msf_regs.h` |
| `make test` | model self-test, unit tests, top-level tests of both builds |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the voted register, the framer and the Hough cells at small sizes (below) |
| `make mutants` | planted faults of the units whose tests pass, each applied to a copy and run against its test (54 rows, 48 active, 5 proved equivalent, 1 waived) |
| `make mutants-prove` | eqy and SymbiYosys proofs of the planted faults marked equivalent |

Longer runs are `make loss`, `make efficiency` and `make loss-occupancy`
(the small build's loss run below the target occupancy). The SymbiYosys
miters of `make mutants-prove` and the proofs of `make formal` read the RTL
with the yosys-slang plugin, and `make mutants-check` checks that every
planted-fault row is at its line. `make coverage`
rebuilds the unit and top-level testbenches with line, branch and user
coverage, repeats the runs of `make test` and reports the RTL's line and
branch coverage per file, as described in `doc/verification.rst`. It is not
part of `.ci/run`. `make synth` synthesizes the large
build on ASAP7 through the OpenROAD flow (`FLOW_HOME` must point at it) and writes per-unit cells, flops, macros and
the worst setup paths to `build/synth/report.txt`, and `make synth-small` does
the same for the small build.

## Features

- Four (two) valid/ready hit ports at one strip hit per port per cycle,
  lateness 0 to 6 by a history of (BCID, crossing-reset count) pairs, late and
  out-of-window hits dropped and counted.
- Strip mask of each crossing's own configuration bank, clusters per layer
  with a maximum width, centroids in 1/8 strips, close markers at cycle 63 and
  an ordered merge that closes crossings without costing a vote cycle, with a
  forced close at the vote deadline and recovery after a flooded port.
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
  intercept, chi-square and quality.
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

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency | segment of crossing n in the frame of n + 14 | every frame of every top-level test, checked by the receiver model and the reference model | `make test`, `make loss` |
| Loss, large build | no hit lost at Poisson mean 6 over 100,000 crossings, with I2C shadow writes | 1,200,725 strips sent, none late by port bandwidth or sent late, 0 late and 0 out-of-window hits, 0 queue drops, forced closes, hit-buffer overflows and parity drops, no port held back, no vote cycle lost to the sweep | `make loss` |
| Loss, small build | as above | 1,197,800 strips sent, 8 (6 clusters) that its two ports cannot carry within the window, all 8 dropped as late hits as the reference model predicts, no other drop, no port held back, no vote cycle lost (fails, see known issues) | `make loss` |
| Loss, small build, lower occupancy | none (measures the bandwidth limit) | Poisson mean 5: 1,000,094 strips, no hit lost. Mean 5.25: 1,049,281 strips, no hit lost | `make loss-occupancy` |
| Loss, small build, mean 5.5 | none (measures the bandwidth limit) | 1,099,746 strips, 13 (7 clusters) late by port bandwidth and dropped as late hits | `make loss-occupancy LOSS_MEANS=5.5` |
| Efficiency, large build | at least 98% | 100.00% (10,000 of 10,000 tracks) | `make efficiency` |
| Efficiency, small build | at least 98% | 99.36% (9,936 of 10,000 tracks) | `make efficiency` |
| Fit accuracy | within 1 LSB of NumPy | worst 0.525 LSB slope, 0.500 LSB intercept over 88,072 segments of both builds | `make efficiency`, `make loss` |
| Frames against the reference model | bit for bit | every frame of every top-level run in `make test` matches | `make test` |
| Formal proofs | the four invariants at 4 slopes by 8 intercepts | voted register corrects one upset copy in a cycle, unbounded (widths 1, 8, 13); one whole frame per crossing slot with its crossing's segment count, bounded to 28 cycles (small build); every Hough cell read equals the accepted votes of its crossing, bounded to 16 cycles from reset for each of 4 lanes (8 bins) and to 5 cycles from a free state for lane 0; no proof of the epoch invariant; 98 s with `JOBS=2` | `make formal` |
| Synthesis, large build (RTL with the intake hit fields voted and the merge's close rule, before the per-register vote counts and the collector and voter changes) | 360 MHz on ASAP7 | 1,081,229 cells, 116,782 flops, 136 macros, worst setup slack +552 ps at the slow corner before placement, 0 of 127,308 endpoints failing, three flops for each of 2,702 voted bits in 224 voted registers | `make synth` |
The loss and efficiency measures are defined in `doc/verification.rst`.
Because `make loss` stops at the failed simulation of the small build, the
reference model's figures for that run (late hits, frames and fit) were
taken by running `dv/model/msf_check.py` on its run log.

## Known issues

Each line is a feature not yet built, a check not yet run, a test that fails
or a weakness found so far. Tests that fail are listed in
`TOP_KNOWN_FAILING` in `dv/tb/top.mk` and run by `make test-known`, which
reports them without failing. Nothing here fails CI.

- Bandwidth limit of the small build: its two ports carry four layers and
  cannot carry every strip within its window at Poisson mean 6, so `make
  loss` fails for the small build. Over 100,000 crossings the front-end
  model, sending in deadline order and free to move a cluster's release
  anywhere inside its window, could not deliver 8 of 1,197,800 strips (6
  clusters) in time. Each of those clusters fails a bound that no sending
  order meets, because more strips were due by its deadline than the port
  had cycles after the start of their crossings. The block dropped exactly
  those 8 as late hits, as the reference model predicts, and lost nothing
  else. With seed 1 the small build loses no hit over 100,000 crossings at
  means 5 and 5.25 (`make loss-occupancy`), and it loses 13 strips at mean
  5.5 (`make loss-occupancy LOSS_MEANS=5.5`), in 7 clusters that each fail
  the same bound.
  Each mean draws its own traffic, so the limit was found for that seed
  only.
- Synthesis (`make synth`, 1 hour 21 minutes of Yosys) last finished on
  the RTL before every unit counted its corrected registers, the collector
  voted its close, bank, crossing and overflow registers, the voter began to
  repeat a dropped sweep and `ECC_UNCORRECTABLE` counted every scrub read.
  Those changes are not timed. Placement and routing (`make pnr`) have not
  been run, so wire delay is not in the figures.
- The voted copies that carry `init_busy` and the resync to each unit and to
  each group of eight voter and collector lanes have not been synthesized,
  so their effect on the worst paths (`init_busy` to the voter's visit
  address, the resync to every unit) was judged by reading the RTL only. The
  timer, the intake ports, the configuration unit and the I2C target still
  read the central `init_busy` and `resync_load`. The merge's cluster valid
  bit, the offsets and the voter's open tags still reach every voter lane
  from one register each.
- Each voter lane carries its own copy of the operation's kind, bank, tag,
  layer, centroid and sweep address (about 3,072 flops in the large build),
  because each lane's stage parity covers its own copy. Sharing them was not
  tried.
- The collector lanes' offer valid and slot valid bits are not voted. An
  upset there adds or removes one candidate of the crossing that next uses
  that slot bank.
- The voter's repeat of a dropped sweep was tested for one upset. Two sweeps
  dropped in consecutive cycles step the visit address back from an address
  that has already stepped back, which should only repeat extra sweeps, but
  no test does that.
- The intake's capture, request and cluster stages do not vote the hit's
  valid bit, layer or strip, so an upset there can change, add or remove one
  hit.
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
  reset value is read. Neither miter injects upsets. M10 is the one waiver left.
- Rows M45 to M66 were drawn over the configuration unit, SECDED codec, hit
  buffer, counters, CRC and voted register. M45 to M48, M50 to M54, M57,
  M60, M61, M63 and M66 are killed by their tests. M59 and M65 survived until
  the fitter testbench counted the hit buffer's corrections and the random
  top-level run failed on any vote correction, and are killed since. M49 and
  M64 are proved equivalent. M58 and M62 left the table because they do not
  build.
- M55 survives `unit-config-small`. It decodes a strip-mask register address
  whose layer or byte field alone is in range, and no test accesses a mask
  address with only one field out of range.
- M56 has not been run to its result. It makes the reset
  loop of the strip-mask table count down from zero, so its run may end on
  the wall-clock time-out rather than on a test.
- On this loaded machine, with two copies building at once, one planted-fault
  copy of the configuration testbench took 22 minutes to build and run, a
  top-level copy 7 to 15 minutes and a fitter copy under three minutes. The
  12 active configuration rows can then add more than an hour to `make mutants`,
  which puts the 60-minute limit of `.ci/run` at risk.
- The I2C target has no upset-injection test of its own.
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
- `watchdog_stall` makes its stall by clearing one fit result in the framer's
  voted entry-valid register (all three copies) after the result arrives and
  before its frame is built. `watchdog_close` makes a crossing without a close
  by forcing the merge's close decision low, and runs with the merge
  checker's deadline assertion turned off (`+merge_deadline_off`), so that
  run does not check the deadline of any crossing.
- `watchdog_close` runs only with `WATCHDOG` at 2, so its resync comes from
  the close check before the frame of the held crossing is due. The model's
  rules for a margin of 4 or more, where that frame is sent without segments
  and the slot check can place the resync, run only in `make test-model`. The
  interface specification does not say whether such a frame carries the
  CANDIDATES flag, so the checker leaves that flag uncompared. The model ends
  a hold at the next resync, whereas the testbench releases its force only
  in the crossing of the expected watchdog resync, so a command resync
  inside a hold would fail the model check.
- The voter takes one vote cycle in four once its sweep credit reaches its
  limit, so sustained traffic above three clusters in four cycles for more
  than about 250 cycles loses vote capacity. Poisson mean 6 never reaches that
  limit, and the loss run fails on any such cycle.
- In the merge a close marker at a port head costs that port one pop cycle, so
  a single busy port loses about one cluster cycle per crossing.
- A cluster dropped after its crossing's frame has left (possible only under
  sustained overload) is counted but flags no frame.
- `make coverage` has not been run in full. Over the unit runs and the 30
  small-build top-level runs it measured 99.8% of RTL lines (843 of 845) and
  98.5% of branches (522 of 530), with all three cover properties hit. The
  large-build top-level testbench was not built with coverage, so its 29 runs
  are missing, and seed 1 of the large merge unit test failed in its coverage
  build and gave no data.
  Building the small top-level testbench with coverage took 49 minutes on a
  shared machine and its runs 22 minutes, and the unit builds and runs about
  80 minutes.
- The large merge unit test, seed 1, fails when built with coverage
  (`make coverage`) and passes in the plain build. Its random stream differs
  between the two builds (216 clusters in the flood part of the plain run, 201
  in the coverage run), and in the coverage run's flood part a cluster of the
  flooded crossing 72 was dropped on port 2, which is not the flooded port,
  and the testbench counted it as an error. Whether the merge or the
  testbench's expectation is at fault was not settled.
- The test plan names no cover points, so none of its corner cases is counted
  as reached. Only the checkers' three `cover property` statements are.
- Verilator counts lines on procedural statements only, so a continuous
  assignment is measured by the branches of its conditional operators alone.
- `make coverage` is not run by `.ci/run`, because it takes over three hours,
  and `make pnr` has not been run.
- The formal proofs of the framer (28 cycles) and of the Hough cells (16
  cycles from reset, one lane a task, and 5 cycles from a free state) are
  bounded. The cell proof runs without resync,
  with fixed offsets, and its bound ends before a count can saturate. The
  framer proof compares the CRC word with a second copy of the design's CRC
  unit. The epoch invariant has no formal proof. The concurrent cell checker
  (`msf_voter_cell_checker`) runs only in the voter unit test.
- The framer's word select reads past the nine frame words for phase values 9
  to 15, which the timer never produces. The formal runs replace the X that
  this gives with a free value.
- The large build holds 117,050 flops (`make synth`, table in `doc/design.rst`),
  against the architecture's estimate of 52,000 for the flop arrays, which
  make up about 54,000 of them.
- A CI run takes well over its ten-minute aim, mostly in building the
  top-level testbenches.
