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
- Late-latch reprojection per stream: the virtual camera is taken at the
  display's scan-out time of each vertex row, with orientations extrapolated
  past the newest gyro sample from the rate of the history interval at the
  horizon, a span limit, a per-row angle budget that the margin clamp keeps
  room for, and row horizons that let a re-reading stream follow the display.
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
- A band tilted by roll is taken from the end that the source releases first,
  and the written-row count covers a band once all its blocks are answered.
  The mesh generator builds a following viewfinder's vertex rows first.
- A 120 Hz viewfinder over a 60 Hz source runs as two streams of the same
  source: one follows the producer from each SOF, the other re-reads the last
  complete frame at the display's in-between trigger.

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
- Tilted bands are dispatched from the end that is released first, and the
  writer counts a band's answered blocks. With it the preview band latency at
  the product sizes is met in the settings runs and the 120 Hz runs that were
  measured, but one band of `product_example` ends 6 cycles over the bound.
- The mesh generator builds a following PREVIEW stream's rows ahead of other
  ready rows. In the small top-level set-ups, whose sources release rows ten
  to eighteen times faster than the product's, the single row engine is
  over-subscribed and the preview now always wins it, so seven tests that
  passed before fail (`doc/known_issues.rst`).
- The worked example is the 120 Hz configuration of three streams: the
  viewfinder following every SOF, a BULK stream that re-reads the last
  complete frame at the in-between trigger, and 4K recording. The latency
  definition no longer leaves out bands released while a viewfinder catches
  up.
- The second item of later work, late-latch reprojection, is built in the
  orientation unit, the smoother, the mesh generator, the registers and the
  scheduler, with its reference model, a SciPy check of the extrapolated
  orientations, unit and top-level tests, and mutant rows. Its specification
  was reviewed before its RTL (review table R61 to R74).
- A block that loses a line after its walk walks again from its first line,
  which mends a hang at the bottom rows of a source that the band order
  exposed.
- The planner's walk and job choices search one-hot, and seven long RTL files
  are split along their natural boundaries.
- The margin clamp tests the crop's corners, and with the lens table its edge
  midpoints, as each candidate correction moves them, and searches the clamp
  factor by bisection, so a clamped crop stays inside the source at any field
  of view. The small-angle margin use now only picks the smoothing
  coefficient.
- The mesh limits each rolling-shutter row to the room that its estimates at
  the row-0 exposure leave to the source edges, so the camera's turn during
  the readout never carries a vertex out of the source. Under late latch the
  rooms bound the real shift of the rows' own turn, the smoother lowers a
  budget that the margins cannot hold, and the row camera floors the turn's
  scalar part. The configuration check no longer has a budget rule (review
  table R84 to R94).
- An IMU sample accepted while the timebase is below the group delay is
  discarded as a gap, so stamps never wrap, and a horizon whose lead is larger
  than the rest of its sum is zero. A timebase that starts with the engine
  therefore works from the first sample that can be placed.
- Each stream has a way claim beside its reserve claim, holds only that claim
  between frames, and a bank whose way mask meets the claim of another stream
  is refused with `ERR_CONFIG`, so no accepted configuration waits for ways
  without end. Ways that move between streams are committed in one write, or
  for the giving stream first.
- The projection holds `s.x / s.z` and `s.y / s.z` up to the marker threshold
  (Q8.24), so directions up to 86 degrees off the source axis no longer
  saturate. `STM_STATUS.state` shows the state of the setup-phase cycle.
- Each known failure of `make test` is listed with the failure message it is
  known for, and any other failure of that test fails the run.

## Measured results

Each figure comes from the make target named beside it. Most simulated frames
are small (sources of 512x384, outputs of 256 to 448 pixels); the product
sizes run only in `make product`.

| target | requirement | measured | make target |
|---|---|---|---|
| sustained aggregate output, two bicubic streams, 3 degrees of roll, read latency 200 +/- 50 | at least 3.4 pixels per cycle over a frame | missed. At the product sizes with the band order (tests `product_latency` and settings runs on `80ca6f9`, rolling anticlockwise): 3.219 over the bulk frame with the bulk stream on three ways and the preview on five, the best set measured; 3.002 with the old worked example's ways; 1.951 with the 120 Hz example's masks (one bulk way). 2.797 before the band order. In the small set-up 3.180 (test `throughput`, failing since the mesh row order; 3.58 before, when the preview lost row jobs to the bulk stream) | `make product`, `make test` |
| preview band written after its last needed row is released, bulk backlogged | at most 11,000 cycles | met in the settings runs and the 120 Hz runs at the product sizes on `80ca6f9`: 1,902 cycles worst over the whole frame with the old example's ways, 1,626 with the bulk stream on three ways, 1,867 with the 120 Hz masks (test `product_latency`); every band of three following viewfinder frames in the 120 Hz configuration beside the re-reading and the backlogged bulk stream, 9,892 / 1,517 / 1,860 rolling anticlockwise and 9,892 / 1,661 / 1,972 clockwise (`product_120hz`, `product_120hz_roll_neg`, which fail on the bulk stream's frame rate); missed by 6 cycles on one band (11,006) of `product_example`, whose frame 0 has level top bands beside the bulk stream. On `9c3e21b`, before the row limit: `product_latency` 1,728 and `_roll_neg` 1,920 worst, the three 120 Hz runs 9,892, `product_example` 10,822 (passes; 10,851 on `66fab52`, 10,705 with the row limit at the line of output pixels, RTL of `96f7e03`); `product_latency_level`, first run there, misses on two bands (11,233 and 11,698). Small set-ups, with the row limit at the line of output pixels: `preview_latency_tall_spec` 1,940 (96 of 96 bands timed; 2,080 before), `preview_latency_tall` 9,077 over 352 bands (8,241 before; the test now fails on its bulk stream, listed), `preview_latency_spec` 2,186 (64 of 64 timed; 1,872 before; the test fails on its bulk stream) | `make product`, `make test` |
| worked firmware example at the product sizes | runs as programmed | the 120 Hz example: one whole frame of the viewfinder and of 4K recording, 0 samples off, `kv_status` = {1, 0, 0} for both (test `product_example`, `80ca6f9`); with the main sensor's barrel table, 0 samples off, no drop, worst band 8,596 (test `product_lens_example`, `80ca6f9`). Both pass again with the row limit at the line of output pixels (RTL of `96f7e03`): worst bands 10,705 and 8,596 cycles, 0 samples off. The bulk stream on one way cannot keep 60 Hz beside the other two streams (`product_120hz`, listed) | `make product` |
| mesh vertex against a double-precision solve | within 1/16 pixel | 0.0027 pixel worst in `mesh_accuracy` with the wider projection quotient, 0.0112 pixel in `mesh_steep` (turns up to the marker threshold, focal lengths up to 32,767 pixels), 0.0039 pixel in the top-level tests, 0.0078 pixel in `rel_orient_64k` against the model's own orientation; 0.0113 pixel with radial and random lens tables in the mesh testbench (test `mesh_lens_accuracy`) | `make test`, `make product` |
| output samples against the model | within 1 LSB | 0 samples off in every checked frame, and no sample off by one away from a rounding boundary of the model's exact filter sum (the bias check, which fails the deliberate quarter-LSB bias of mutant M33) | `make test`, `make mutants` |
| orientation after 64,000 gyro samples | within 0.01 degree | 0.000346 degree (test `orient_accuracy`, and SciPy on its trace); 0.000401 degree at the top level after 64,524 samples (test `rel_orient_64k`, on `9c3e21b`, whose orientation unit this tree keeps). Extrapolated answers within their specified bound against SciPy's rotation-vector step (`check_extrap.py` on `model_ll` and on the design's answers of `top_ll_pan` and `top_ll_shake`: 414 answers, worst 0.016 of the tolerance). With no target: the prediction against the later integrated orientation, worst over the model's hand-shake and pan traces, is 0.0017 and 0.144 degree at 2 ms, 0.0068 and 0.340 at 4 ms, 0.0267 and 0.368 at 8 ms | `make test`, `make product` |
| clock at the slow corner | 360 MHz with 10% slack | missed in the whole-engine estimate at `96f7e03` (with the row limit at the line of output pixels): the layout estimate meets the clock with 33 ps to spare, short of the 278 ps margin (99 ps at `66fab52`, 192 ps at `f492ccc`); its latest path is inside the smoother's row budget (`far_r` to the partial product `part_v_r` of its multiplier, RTL unchanged since `66fab52`). Before buffering no endpoint is negative (worst +18.0 ps); 1.70 M cells, 375 k registers, 403,068 um2. Layout, unit by unit: `kv_mesh`, the one unit whose RTL the line-based row limit changes, was laid out again on its final RTL and routes with every net, no DRC violation and no negative setup or hold slack at either corner (+177.3 ps at the slow corner); `kv_sched` and `kv_smoother` keep their layouts of the row budget (+293.9 and +219.4 ps), and the other ten units their earlier layouts, as `syn/README.rst` lists them with their commits | `make synth`, `make pnr` |
| equivalence of routed netlists | proved | `kv_mesh`, laid out on this tree, proved equal to its RTL with registers matched freely and unknowns free, as every earlier layout in `syn/README.rst` was | `make equiv` |
| gate-level netlist | passes a top-level test and leaves reset with known control outputs from unknown state | met on the engine netlist of `96f7e03` (with the row limit at the line of output pixels): `reg_access` passes; `one_frame` runs a whole 256x256 P010 frame from an all-unknown start checked at the ports, 0 samples off, the bias check clean, `o_irq` matching on 28,343 cycles and every control output known on every one of 28,341 edges after reset; `one_frame_random` passes from random flop values with the same output and checks; about 13 minutes beside other work. The gate frame carries no lens table and no rolling-shutter motion | `make gate` |
| line and branch coverage | 90% and the test plan's cover points | the whole run last passed on `0994459` (99.4% of lines, 98.3% of branches, 115 of 115 cover points) and was not run on this tree. The orient, smoother, mesh, writer and sched unit lists alone give the new and changed files of late latch and the band order 91.5% to 100% of lines and 95.3% to 100% of branches, 98.4% and 97.3% in all (`make coverage` with those lists) | `make coverage` |
| one-line RTL faults | every fault caught or proved equivalent, at most two waived | met: 86 rows. M81, M82 and M85 to M90 (the row limit at the line of output pixels: the offset's rounding, the fit test, the rounding bound, the column-I weight, the row-16 selection, the saturation check, the clamp bound and the engine's wait) were chosen by hand on the new logic and are caught by `mesh_extreme`, `mesh_limit_saturate`, `mesh_steep` and `mesh_lens_zero`; M83 and M84 (the row budget's stretch operand and its bit compare) by the smoother list; M69 and M71 were deleted with the budget rule of the check that they changed. Rows M72 to M80 cover the earlier defect mends; all are caught but M78, which `scripts/mutant_equiv.py` proved equivalent. The rows drawn over the late-latch and band-order lines are caught but M59, also proved equivalent. M15 is the one waiver. The earlier rows as before, and the deliberate test bug of the bias check (M33) caught by `one_nv12_bilinear` | `make mutants` |
| proofs | pass | 19 tasks, every proof unbounded: the service bound of each of the four streams; the scheduler producer gate (both sources, with the lens check left out of that harness, whose source has no table); the planner producer gate; the MSHR file; the read-master ID tracker at four MSHRs (six MSHRs covered, proof open); the takeover's classification of one set; the holder masks of the first and last set of a bank over time, and the oldest walk refused only while a way of its stream is pending, each failed on planted faults in scratch copies | `make formal JOBS=2` |

`make lint`, `make elab`, `make test`, `make mutants` and `make formal` run in
CI. `make coverage`, `make regress`, `make product`, `make synth`, `make pnr`,
`make equiv` and `make gate` run outside it, in the release checklist.
`.ci/run` on a clean clone of `b27dc27` with an empty HOME and four jobs, on
the eight-core machine, took 25.7 minutes: `make test` 385 tests, 375 passing
and the 10 listed failures each failing only as listed, in 136.0 CPU-minutes;
mutants 83 killed, M59 and M78 proved equivalent and M15 waived; formal 19 of
19. The commits after it change documents only. It was not timed on two
cores. The last two-core run, on `8a18af6`, took 68 minutes in all with 129
CPU-minutes of tests. Scaled by this run's 136.0 CPU-minutes that is about 72
minutes. The 33 mutant rows added since then are a small part of the mutant
step, which took about a minute of this run with four jobs, so the whole run
comes to about 75 minutes on two cores, inside the 90 minutes CI allows, by
that estimate only. Layout runs unit by unit because the engine is far past the
size the flow takes in one run; `syn/README.rst` describes the set-up.

## Known issues

See `doc/known_issues.rst`.
