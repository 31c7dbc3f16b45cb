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
| `make mutants` | planted faults of the units whose tests pass, each against its test |

Longer runs are `make loss` and `make efficiency`.

## Features

## Results

## Known issues
