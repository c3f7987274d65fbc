# Kingsville-EIS

Kingsville-EIS is a four-stream electronic image stabilization and viewfinder
reprojection engine. It warps up to four output streams from two image sensors
along gyro-driven meshes with rolling-shutter correction, resamples NV12 or
P010 frames with a bicubic or bilinear filter at 4 output pixels per clock, and
writes the result back to memory. One 360 MHz clock runs the datapath and the
AXI, APB and IMU ports. The target library is ASAP7.

```
 IMU stream ──► kv_imu_ingress ──► kv_orient ◄─── queries ───┐
                                    │ history                 │
 APB ──► kv_regs ──► kv_sched ──► kv_smoother ──► kv_mesh ────┘
          banks       │  frame       virtual        vertex rows
                      │  control     orientation        │
 ISP producers ───────┤                                 ▼
 (SOF, rows)          ├──► kv_planner ──► kv_cache ◄── kv_resampler ◄── kv_coord
 triggers ────────────┘      prefetch     192 KB        filters          4 px/clk
                                          │   ▲              │
                                          ▼   │              ▼
                                       kv_axi_rd          kv_writer
                                          │   ▲              │
 AXI4 256-bit ◄───────────────────────────┴───┴──────────────┘
```

## Features

- Four output streams from two sources, every mode chosen at run time:
  format, interpolation, stabilization, rolling-shutter correction, horizon
  lock, sizes, class and weight.
- Shadow, pending and active register banks; a commit takes effect at the
  stream's next start of frame, and a source switches layout only at its own.
- Gyro path: 128-bit AXI4-Stream ingress with group delay, bias and a 3x3
  mounting rotation per source, Q2.30 quaternion integration with a 512-entry
  history per source, and orientation-at-time queries answered by nlerp.
- A per-stream path smoother with an adaptive low-pass, a margin clamp and
  horizon lock.
- A 33x17 vertex mesh per frame with a two-iteration rolling-shutter solve and
  a Newton reciprocal for the projective divide.
- A 192 KB tile cache in eight banks with 2D-hashed sets, per-stream way masks,
  128 MSHRs with quotas and reserves, line pins and hit-under-miss.
- Separable 4-tap Catmull-Rom or bilinear filters with 6-bit phases for luma and
  chroma, edge replication, round to nearest and clamping.
- PREVIEW streams at strict priority under a token bucket, deficit round robin
  for the rest, producer-row waits with timeouts, and per-stream drop, drain and
  abort on errors. Read and write address windows per stream.

## Using it

The RTL file list is `rtl/kv_eis.f` and the top module is `kv_eis`. Software
sees the block through `sw/kv_eis_regs.h`. The specification is
`doc/interface.rst`; the test plan is `doc/testplan.rst` and the design review
table `doc/design_review.rst`.

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build and on the macro build |
| `make test` | every unit and top-level test on its fixed seed, and the register header compile test |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of the RTL in Verilator over the same tests |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make mutants` | the one-line RTL faults of `dv/mutants.tsv` against their unit tests |
| `make synth` | synthesis of the engine or of one unit (`DESIGN=kv_mesh`) |
| `make pnr` | place and route under OpenROAD-flow-scripts |

The commercial tools and their commands are kept in `tools/`; `tools/README.rst`
lists which tool runs each step.

## Measured results

Each figure comes from the make target named beside it, run on the RTL as
committed. Simulated frames are small (sources of 512x384, outputs of 256 to
448 pixels), so the figures hold for those set-ups.

| target | requirement | measured | make target |
|---|---|---|---|
| sustained aggregate output, two bicubic P010 streams, 3 degrees of roll, read latency 200 +/- 50 | at least 3.4 pixels per cycle | 3.62 pixels per cycle (test `throughput`) | `make test` |
| preview band written after its last needed row is released, bulk backlogged | at most 11,000 cycles | missed: 35,153 and 22,705 cycles worst (tests `preview_latency`, `preview_latency_tall`) | `make test` |
| mesh vertex against a double-precision solve | within 1/16 pixel | 0.0023 pixel worst (test `mesh_accuracy`), 0.0039 pixel in the top-level tests | `make test` |
| output samples against the model | within 1 LSB | 0 samples off in every checked frame | `make test` |
| orientation after 64,000 gyro samples | within 0.01 degree | 0.000324 degree (test `orient_accuracy`, and SciPy on its trace) | `make test` |
| clock at the slow corner | 360 MHz | met by the synthesis layout estimate with 68 ps to spare; 1.21 M cells, 274 k registers, 301,099 um2; layout not run | `make synth` |
| line and branch coverage | 90% | unit lists 98.5% of lines and 97.4% of branches; the top-level list was measured on an earlier build only | `make coverage` |
| one-line RTL faults | every fault caught or proved equivalent, at most two waived | 29 of 30 caught, 1 waived as equivalent (`dv/mutants_waived.list`); two rows whose lines changed left the table and two more were drawn | `make mutants` |
| proofs | pass | all six jobs pass: MSHR file (unbounded, four MSHRs), read-master ID tracker (bounded at depth 12, two MSHRs), planner producer gate (unbounded, one frame per stream) and its cover, scheduler service bound (unbounded) and scheduler gate (bounded at depth 40) | `make formal` |

`make test`, `make mutants`, `make lint` and `make elab` run in CI. `make
formal`, `make coverage` and `make synth` take longer and run outside it.

## Known issues

See `doc/known_issues.rst`.
