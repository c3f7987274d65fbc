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
| `make mutants` | the one-line RTL faults of `dv/mutants.tsv` against their unit tests |
| `make product` | the worked firmware example and the latency run at the product sizes, about an hour |
| `make coverage` | line and branch coverage of the RTL in Verilator over the same tests |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make synth` | synthesis of the engine or of one unit (`DESIGN=kv_mesh`), with a report of the worst paths and of area and flops per unit |
| `make pnr` | place and route under OpenROAD-flow-scripts |

The top-level tests include a four-stream random regression (the `rand_*`
tests): two streams per source with random banks, a commit under running
streams, illegal banks, source format switches, a reset in traffic and a random
initial state, checked bit for bit, with the status counters, the interrupt
line and the reads of every ID against its quota and its source frame.

The commands of the tools the team uses are kept in `tools/`;
`tools/README.rst` lists the tool and version for each step.

## Measured results

Each figure comes from the make target named beside it. Most simulated frames
are small (sources of 512x384, outputs of 256 to 448 pixels); the product
sizes run only in `make product`.

| target | requirement | measured | make target |
|---|---|---|---|
| sustained aggregate output, two bicubic streams, 3 degrees of roll, read latency 200 +/- 50 | at least 3.4 pixels per cycle over a frame | 3.61 over whole frames in the small set-up (test `throughput`); missed at the product sizes with the worked example's MSHR quotas: 2.0 over the bulk frame (test `product_latency`) | `make test`, `make product` |
| preview band written after its last needed row is released, bulk backlogged | at most 11,000 cycles | missed: 19,111 cycles worst over the first three mesh cells at the product sizes, 22,516 over the whole frame (test `product_latency`); 35,843 and 21,661 in the small set-ups (tests `preview_latency`, `preview_latency_tall`) | `make product`, `make test` |
| worked firmware example at the product sizes | runs as programmed | two whole frames, 0 samples off, `kv_status(2)` = {1, 0, 0} (test `product_example`) | `make product` |
| mesh vertex against a double-precision solve | within 1/16 pixel | 0.0021 pixel worst (test `mesh_accuracy`), 0.0039 pixel in the top-level tests | `make test` |
| output samples against the model | within 1 LSB | 0 samples off in every checked frame | `make test` |
| orientation after 64,000 gyro samples | within 0.01 degree | 0.000346 degree (test `orient_accuracy`, and SciPy on its trace) | `make test` |
| clock at the slow corner | 360 MHz with 10% slack | met by the synthesis layout estimate with 12 ps to spare; the path report before buffering has 2,637 endpoints under 278 ps, worst -399.5 ps in multiplier partial products; 1.26 M cells, 283 k registers, 308,376 um2; layout not run | `make synth` |
| line and branch coverage | 90% and the test plan's cover points | 99.3% of lines and 98.1% of branches over the unit lists and 30 top-level tests of an earlier build; 40 of 43 cover points; `make coverage` fails (see the known-issues list) | `make coverage` |
| one-line RTL faults | every fault caught or proved equivalent, at most two waived | 29 of 30 caught after the rows of moved lines were renumbered, 1 waived as equivalent (`dv/mutants_waived.list`) | `make mutants` |
| proofs | pass | MSHR file, read-master ID tracker (four MSHRs) and planner producer gate pass unbounded, the scheduler gate bounded at depth 40; the scheduler service bound is undecided for stream 1, so `make formal` fails | `make formal` |

`make lint`, `make test`, `make elab` and `make mutants` run in CI. `make
coverage` (over two hours) and `make formal` do not pass yet and run outside
it, as do `make product`, `make synth` and `make pnr`.

## Known issues

See `doc/known_issues.rst`.
