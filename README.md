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
- A lens offset table per source (a 33x17 grid of offsets in three banks),
  written over APB and interpolated into every estimate of every vertex. A
  source frame takes the table current at its SOF, and a bank that a queued or
  running frame reads cannot be rewritten. The configuration check reads the
  table, rejects one that moves the crop at rest outside the source, and gives
  the frame its extents and its footprint bound with the table's stretch; the
  smoother's margin clamp takes both.
- A 192 KB tile cache in eight banks with 2D-hashed sets, per-stream way masks,
  128 MSHRs with quotas and reserves, line pins with a holder mask per way, and
  hit-under-miss. Younger blocks of a stream may pin every way of its mask,
  and the stream's oldest walk takes over a way that no block at or before it
  needs, so a mask of `F` ways, the footprint bound, is enough.
- Separable 4-tap Catmull-Rom or bilinear filters with 6-bit phases for luma and
  chroma, edge replication, round to nearest and clamping.
- PREVIEW streams at strict priority under a token bucket, deficit round robin
  for the rest, with the rest held back while a viewfinder block waits for
  its fills or has work queued ahead of it, producer-row waits with timeouts, and per-stream drop, drain and
  abort on errors. Read and write address windows per stream.

## Using it

The RTL file list is `rtl/kv_eis.f` and the top module is `kv_eis`. Software
sees the block through `sw/kv_eis_regs.h`. The specification is
`doc/interface.rst`; the test plan is `doc/testplan.rst` and the design review
table `doc/design_review.rst`.

CI runs `.ci/run`, which installs what the checks need and runs:

```
make lint elab test mutants formal
```

`JOBS` defaults to the number of cores the run may use, so a two-core machine
runs two jobs. `make coverage` repeats every test under Verilator, and `make
regress` runs the longer random seeds and cover cases; neither fits the CI
time on two cores, so both run outside CI, as steps of the release checklist
in `doc/testplan.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build and on the macro build |
| `make test` | every unit and top-level test of the CI lists on its fixed seed, and the register header compile test |
| `make regress` | the longer seeds and cases of `dv/top/regress.list` (four more `rand_mix` seeds, three more `rand_switch` seeds, `rand_illegal_0`, the `cover_*` tests), outside CI |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net, and no read that can pass the end of an array |
| `make mutants` | the one-line RTL faults of `dv/mutants.tsv` against their unit tests |
| `make product` | the worked firmware example and the latency run at the product sizes, and the top-level orientation run over 64,000 gyro samples, 20 to 40 minutes |
| `make coverage` | line and branch coverage of the RTL in Verilator over the same tests, and the test plan's cover points |
| `make formal` | the SymbiYosys proofs in `formal/`, each decided or failed within its time limit |
| `make synth` | synthesis of the engine or of one unit (`DESIGN=kv_mesh`), with a report of the worst paths and of area and flops per unit |
| `make pnr` | place and route under OpenROAD-flow-scripts, unit by unit (`DESIGN=` one unit), with a summary of slack, nets and DRC |
| `make equiv` | equivalence of each routed unit with its RTL |
| `make gate` | the tests of `dv/gate/tests.list` on the synthesized engine netlist from unknown state: `reg_access`, and one frame checked at the engine's ports (`one_frame`, and `one_frame_random` with the flops started at random values) |

The top-level tests include a four-stream random regression (the `rand_*`
tests): two streams per source with random banks, a commit under running
streams, illegal banks, source format switches, a reset in traffic and a random
initial state, checked bit for bit, with the status counters, the interrupt
line and the reads of every ID against its quota and its source frame. The
`rel_*` tests add mounting rotations and QoS, the round-robin and token-bucket
shares, every configuration rule, aborts at a frame begin, the smallest way
mask at scale 2.0, the 120 Hz viewfinder beside a backlogged recording stream,
and the largest source and output sizes. The `cover_*` tests reach exact
scales, an overrun drop and a source switch in vertical blanking on purpose.

The commands of the tools the team uses are kept in `tools/`;
`tools/README.rst` lists the tool and version for each step.

## Release 1.0 and this tree

Release 1.0 had every feature of the requirements built and running in the
top-level tests, with no data corruption or hang known. It missed these
targets, each listed with its figures and cause in `doc/known_issues.rst`: the
preview band latency at the product sizes (13,942 cycles worst against
11,000), sustained output at the product sizes with the worked example's
settings (2.23 pixels per cycle against 3.4), and 10% of slack on every path
in unit synthesis, where port paths of `kv_planner` and `kv_sched` keep 137 ps
and 160 ps at worst.

This tree adds to it:

- No read in the RTL can pass the end of an array, and `make elab` fails on
  one. Every unit is laid out and proved equal to its RTL with unknowns free,
  and `kv_mesh` meets hold at the fast corner.
- After a lost SOF pulse the read master holds reads of rows above the
  released count until they are released again, and the first of two SOFs in
  consecutive cycles is a complete frame.
- The scoreboard checks every output plane for a rounding bias, and the
  random regression models the bank pipeline to the cycle.
- The first item of later work, lens distortion correction, is built: a
  table per source in three banks, interpolated into every vertex estimate,
  held while a frame reads it, checked at commit for the crop at rest, its
  stretch and the footprint bound, and taken into the smoother's margin use.
- Younger blocks may pin every way of their stream, and the stream's oldest
  walk takes over a way that no block at or before it needs (review table R49
  to R57), so a way mask of `F` ways is legal. Two designs of this were made
  for the preview latency and output targets at the product sizes; both
  targets are still missed, with the figures below.

## Measured results

Each figure comes from the make target named beside it. Most simulated frames
are small (sources of 512x384, outputs of 256 to 448 pixels); the product
sizes run only in `make product`.

| target | requirement | measured | make target |
|---|---|---|---|
| sustained aggregate output, two bicubic streams, 3 degrees of roll, read latency 200 +/- 50 | at least 3.4 pixels per cycle over a frame | 3.58 over whole frames in the small set-up (test `throughput`); missed at the product sizes with the worked example's settings after two designs of the takeover: 2.797 over the bulk frame rolling anticlockwise on the final RTL, 2.979 clockwise and 3.006 with no roll on the RTL before the planner's last change (tests `product_latency`, `product_latency_roll_neg`, `product_latency_level`; 2.232 before the takeover) | `make test`, `make product` |
| preview band written after its last needed row is released, bulk backlogged | at most 11,000 cycles | missed at the product sizes rolling anticlockwise after two designs of the takeover: 10,595 cycles worst over the first 18 bands and 11,724 over the whole frame on the final RTL, 21 of 96 bands above the bound (test `product_latency`; 14,464 before the takeover); met clockwise (1,545, `product_latency_roll_neg`) and with no roll (9,105, `product_latency_level`) on the RTL before the planner's last change; 35,528 and 17,690 in the small set-ups (tests `preview_latency`, `preview_latency_tall`); programmed by the viewfinder rules and timed as the interface defines the latency, 3,902 (`preview_latency_spec`, met, but only 4 of its 64 bands fall under the definition) and 11,763 (`preview_latency_tall_spec`, missed on 1 of 42 timed bands) | `make product`, `make test` |
| worked firmware example at the product sizes | runs as programmed | two whole frames, 0 samples off, `kv_status(2)` = {1, 0, 0} (test `product_example`, release 1.0); with the main sensor's barrel table, one whole frame of each stream, 0 samples off, vertices within 0.0039 pixel, no drop (test `product_lens_example`, this tree) | `make product` |
| mesh vertex against a double-precision solve | within 1/16 pixel | 0.0021 pixel worst (test `mesh_accuracy`), 0.0039 pixel in the top-level tests, 0.0078 pixel in `rel_orient_64k` against the model's own orientation; 0.0113 pixel with radial and random lens tables in the mesh testbench (test `mesh_lens_accuracy`) | `make test`, `make product` |
| output samples against the model | within 1 LSB | 0 samples off in every checked frame, and no sample off by one away from a rounding boundary of the model's exact filter sum (the bias check, which fails the deliberate quarter-LSB bias of mutant M33) | `make test`, `make mutants` |
| orientation after 64,000 gyro samples | within 0.01 degree | 0.000346 degree (test `orient_accuracy`, and SciPy on its trace); 0.000563 degree at the top level after 64,511 samples (test `rel_orient_64k`) | `make test`, `make product` |
| clock at the slow corner | 360 MHz with 10% slack | missed in the whole-engine estimate: with this tree's split adds of the smoother, the accumulators, the nlerp and the mesh dot step (`e66d928`) the synthesis layout estimate meets the clock with 217 ps to spare, against 178 ps at `256b0a1`, short of the 278 ps margin (282 ps on release 1.0); its path report before buffering has four negative endpoints on the planner's walk choice (worst -46.2 ps, +79.3 ps at `256b0a1` with the same planner RTL); 1.55 M cells, 345 k registers, 381,008 um2 at `fceca64`. Layout, unit by unit, of this tree's RTL (`kv_reset_sync` and `kv_coord` from `87125c4`, whose netlists have not changed since; `kv_smoother`, `kv_orient`, `kv_imu_ingress`, `kv_mesh`, `kv_axi_rd`, `kv_sched` and `kv_cache` on this tree's RTL; the other four on the lens and takeover RTL of `51cc02e` to `c9d8d15`): all 13 units routed with every net and no DRC violation, and none with negative setup or hold slack at the slow or fast corner; at the slow corner `kv_coord` (+7.2 ps), `kv_cache` (+68.0 ps), `kv_axi_rd` (+172.0 ps), `kv_mesh` (+176.9 ps), `kv_smoother` (+188.7 ps) and `kv_imu_ingress` (+254.2 ps) keep less than the 278 ps margin (`syn/README.rst`) | `make synth`, `make pnr` |
| equivalence of routed netlists | proved | all 13 routed units proved equal to their RTL, registers matched freely and every unknown value of the RTL taken as a free input, nine of them on the lens and takeover RTL (`syn/README.rst`) | `make equiv` |
| gate-level netlist | passes a top-level test and leaves reset with known control outputs from unknown state | on the engine netlist of this tree's RTL (`fceca64`) from an all-unknown start: `reg_access` passes, and `one_frame` runs a whole 256x256 P010 frame checked at the ports, 0 samples off, every byte written once, `o_irq` matching on 28,307 cycles and every control output known on every edge after reset; `one_frame_random` passes from random flop values with the same output; 30 minutes in all | `make gate` |
| line and branch coverage | 90% and the test plan's cover points | `make coverage` passes on `0994459`: 99.4% of lines (7,175 of 7,218), 98.3% of branches (1,917 of 1,950), 115 of 115 cover points, 88.5 minutes with three jobs; the cache unit tests now build and pass under Verilator, `planner_ways_full` passes there and `rand_switch_a` reaches the SOF switch point. Not run again after the shared table-check engine, the one-hot set register of the holder masks and the split adds (the scheduler's lens list alone gives `kv_sched_lens` 99.7% and 98.6%, `kv_sched_lens_setup` 97.6% and 80.0%) | `make coverage` |
| one-line RTL faults | every fault caught or proved equivalent, at most two waived | met: 53 rows; of the 30 drawn faults 29 caught (M08, the planner's stale-answer test, by the planner unit list since `planner_stale_answer`) and 1 waived as equivalent (`dv/mutants_waived.list`); the 15 faults of the lens logic (table, mesh generator, registers, table check, held banks, smoother) and the 7 of the shared table-check engine's stream choice and write-back (M49 to M55) caught; the deliberate test bug of the bias check (M33) caught by `one_nv12_bilinear` | `make mutants` |
| proofs | pass | 19 tasks, every proof unbounded: the service bound of each of the four streams; the scheduler producer gate (both sources, with the lens check left out of that harness, whose source has no table); the planner producer gate; the MSHR file; the read-master ID tracker at four MSHRs (six MSHRs covered, proof open); the takeover's classification of one set; the holder masks of the first and last set of a bank over time, and the oldest walk refused only while a way of its stream is pending, each failed on planted faults in scratch copies | `make formal JOBS=2` |

`make lint`, `make elab`, `make test`, `make mutants` and `make formal` run in
CI. `make coverage`, `make regress`, `make product`, `make synth`, `make pnr`,
`make equiv` and `make gate` run outside it, in the release checklist.
`.ci/run` on two cores, under `taskset -c 0,1` on a clean clone with an empty
HOME, passed in 75.4 minutes (4,522 s) on `256b0a1`; `a45b038`, with the
tests added since, passed `.ci/run` with three jobs and was not timed on two
cores (`doc/known_issues.rst`). Layout runs unit by unit because the engine is far
past the size the flow takes in one run; `syn/README.rst` describes the
set-up.

## Known issues

See `doc/known_issues.rst`.
