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
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model self-test, unit tests, top-level tests of both builds |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make mutants` | planted faults of the units whose tests pass, each against its test (26 of 30 killed, 2 proved equivalent, 2 waived) |

Longer runs are `make loss` and `make efficiency`. `make synth` synthesizes
the large build on ASAP7 through the OpenROAD flow (`FLOW_HOME` must point at
it) and writes per-unit cells, flops, macros and the worst setup paths to
`build/synth/report.txt`, and `make synth-small` does the same for the small
build.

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
  tag lifetime. Address, bank and write enable carry parity.
- Candidate collector with two slots per lane and crossing, 3x3 ghost
  removal and top-K ranking, one crossing per cycle.
- Fitter with roads centred on the bin, the nearest hit per layer chosen in
  one cycle, per-mask coefficients and a pipelined multiplier datapath, slope,
  intercept, chi-square and quality.
- One frame per crossing at a fixed phase, 14 crossings after its hits, with
  CRC-16, idle frames and alignment frames after reset.
- Two configuration banks of every table and setting, read by each crossing's
  own bank, with the epoch switch, drain, bank copy, refusal and posted
  shadow writes, while segments are found (see Known issues for how the apply
  is driven).

## Results

Figures come from the make targets named in each row, on the builds named.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency | segment of crossing n in the frame of n + 14 | every frame of every top-level test, checked by the receiver model and the reference model | `make test`, `make loss` |
| Loss, large build | no hit lost at Poisson mean 6 over 100,000 crossings | 0 queue drops, 0 forced closes, 0 hit-buffer overflows, no cycle with a port held back; 252 of about 1.2 million strips were delivered after the window by the front-end model itself | `make loss` |
| Hit-buffer overflow, small build | none over 100,000 crossings | 0 | `make loss` |
| Efficiency, large build | at least 98% | 100.00% (10,000 of 10,000 tracks) | `make efficiency` |
| Efficiency, small build | at least 98% | 99.39% (9,939 of 10,000 tracks) | `make efficiency` |
| Fit accuracy | within 1 LSB of NumPy | worst 0.53 LSB slope, 0.50 LSB intercept over 88,000 segments | `make efficiency`, `make loss` |
| Frames against the reference model | bit for bit | every frame of the 26 top-level runs matches, including four epoch switches and a refused apply | `make test` |

The loss and efficiency measures are defined in `doc/verification.rst`.

## Known issues

Each line is a feature not yet built, a check not yet run, or a weakness
found so far. Nothing here fails CI.

- The fast-command decoder is not built. The crossing-reset, orbit-mark,
  apply, calibration and resync commands cannot be given at the pins, so
  `s_fcmd_valid` and `s_fcmd_data` are unused and `cal_pulse` is held low.
  The epoch switch is built and tested by the configuration unit testbench
  and by the top-level `epoch` test, both of which drive the configuration
  unit's apply inputs directly.
- The I2C target is not built. `i2c_sda_oe` is held low and the register map
  is reachable only through the configuration unit's internal byte bus. Tests
  load tables by backdoor deposit.
- Resync is not built in the datapath: the voter, collector and fitter have no
  resync input, and the first live crossing is set only by reset.
- The watchdog is not built, so the forced-stall test of DR-1 does not exist.
- Triple voting, SECDED tables, scrub and the upset counters are not built.
  `VOTE_MISMATCHES`, `ECC_CORRECTED` and `ECC_UNCORRECTABLE` stay zero and the
  TABLE flag is never set. No upset-injection test exists at the top level,
  so the parity on queue entries and on the voter's write fields is exercised
  only by the merge and voter unit tests.
- No test yet shows DR-18 (a crossing reset that moves the BCID back), because
  it needs the crossing-reset command.
- Coverage and formal targets are not yet part of the flow, and `make pnr` has
  not been run.
- Synthesis of the large build (`make synth`, Yosys and OpenSTA at the slow
  corner before placement, without wire load) was run once on an earlier
  snapshot of the RTL: 840,000 cells, 96,800 flops and 136 macros, worst setup
  slack +1,145 ps at 2,778 ps. It was not repeated on the final RTL, and it
  takes about 50 minutes.
- The loss run's front-end model shares one port between two layers and
  delivers some strips after their window when a layer's backlog builds up
  (252 of about 1.2 million strips in the large build, about 1% in the small
  build). The block never holds a port back in that run, and the model
  predicts those late drops exactly, but the run does not show the front end
  meeting its own lateness contract.
- The voter takes one vote cycle in four once its sweep credit reaches its
  limit, so sustained traffic above three clusters in four cycles for more than
  about 250 cycles loses vote capacity. Poisson mean 6 never reaches that
  limit.
- In the merge a close marker at a port head costs that port one pop cycle, so
  a single busy port loses about one cluster cycle per crossing.
- `CELL_PARITY_ERRORS` and `PIPE_PARITY_DROPS` count at most one event per
  cycle although several lanes can fail in the same cycle.
- A cluster dropped after its crossing's frame has left (possible only under
  sustained overload) is counted but flags no frame.
- The planted-fault table has no rows in the configuration unit yet. Two rows
  are waived (M03, M10) and two are proved equivalent by eqy (M22, M23,
  `make mutants-prove`, which CI does not run), with reasons in the table.
  With planted faults a CI run takes about 13 minutes on 8 cores, more than
  its ten-minute aim.
