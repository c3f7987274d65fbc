Known issues
============

This is the one list of failing tests, missed targets, missing features and
weaknesses found by probes or by reasoning. Tests named here run in
``make test`` and are listed in ``dv/known_failures.list``, so they do not stop
the run; they stay in the suite until they pass. The product-size tests run in
``make product``, outside CI.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what fails and why
   * - ``preview_latency``, ``preview_latency_tall``
     - The preview band latency of 11,000 cycles is missed in these small
       set-ups (35,947 and 17,691 cycles worst). Their sources are
       512x384 with line times of 128 and 192 cycles, so rows arrive about
       twenty times faster than at the product's line time, and their preview
       lead is ten line times, far below the 71 that the viewfinder rule of the
       mesh specification gives there. Their mesh cells span one or two bands
       on both streams, so nearly every band needs a new vertex row, and the
       single row engine, which serves the bulk stream's older horizons first,
       is saturated. With a lead of 80 line times in a local copy of the test,
       ``preview_latency_tall`` measured 8,247 to 11,322 cycles and
       ``preview_latency`` about 27,800. These tests also bound every band
       released after the frame start, which is stricter than the interface
       specification's definition.
   * - ``product_latency`` (``make product``)
     - At the product sizes, with the bulk stream backlogged, the worst
       preview band of each mesh cell is written 11,840 to 13,942 cycles after
       its last needed row is released (13,832 worst over the first 18 bands
       and 13,942 over the whole frame), against 11,000. Output over the whole bulk
       frame is 2.23 pixels per cycle against 3.4. The design was changed
       twice for this target (review table R26, R27 and R30 to R32), and the
       miss is kept here with its figures. What paces a band now:

       - After the release a walk of misses runs at the viewfinder's MSHR
         quota over the read latency, 112 / 250, about 0.45 lines per cycle,
         while a band reads about 4,500 lines. The prefetch port is not the
         limit (``cache_rate``: 0.80 lookups per cycle with busy execute lanes,
         0.98 idle).
       - Only about a quarter of a band is placed before its last row is
         released (``cache_band``), because blocks younger than the oldest walk
         may together pin at most ``K - F`` ways of a set and each walk stops
         at its first refusal; six ways could hold about 59%. Placing more
         needs pins of younger blocks that the oldest walk can take over, a
         change of the planner, the cache and the scheduler together.
       - The hold and cap of Frames (Closing step 2) moved the worst band by
         less than 1,000 cycles either way at this load.

       The test now prints, over the whole bulk frame, the cycles in which
       execute writes no beat, by cause, and the walk engine's cycles by
       stream. On the release 1.0 RTL with these probes it measured 12,962
       and 14,464 cycles for the worst band (first 18 bands, whole frame) and
       2.232 pixels per cycle. Execute was idle waiting for the fills of
       walked blocks in 18.8% of the cycles, for a bulk head block not yet
       walked in 18.7%, behind issued work in 4.7% and on the MSHR quota in
       1.7%; the write channel, the scheduler, footprint and row waits were
       each under 0.2%. The walk engine was busy with the preview for 56.6% of
       the cycles and with the bulk stream for 28.0%, and the preview's
       lookups were refused a way 223,377 times. A design in which the oldest
       walk takes over ways that younger blocks pin was built, but it did not
       yet pass every top-level test or unit synthesis, so it is not in this
       tree.

       The figures by step, all from ``product_latency``: 20,158 (first 18
       bands) and 22,417 (whole frame) before the changes; 15,256 and 18,356
       with the planner's chroma corners (R30) and the step-2 rules (R31);
       13,487 over the first 18 bands with the younger-miss rule (R32); 13,751
       and 14,474 once the test programmed the bucket depth of 16 that the
       worked example gives (it had programmed 8); 13,473 and 13,473 with the
       viewfinder's MSHR quota raised from 96 to 112, the best figure seen; and
       13,939 and 13,939 after the timing changes that register a block in
       the coordinate unit one cycle earlier and give the smoother's
       normalization a step of its own; and 13,832 and 13,942 on the current
       tree, whose line fills take one more filter cycle.
   * - ``lens_barrel``, ``lens_pincushion``, ``lens_switch_every_frame``,
       ``lens_corner_masks``, ``lens_fast_pan``, ``lens_shadow_write``,
       ``rand_lens_0``
     - The lens table is built in the register block and the mesh generator,
       and these tests show it: their vertices are within 0.0039 pixel of the
       model and their output frames match it bit for bit. They fail on the
       smoother's check, because the smoother's margin use does not take the
       table yet (Orientation, Path smoother), so ``q_virtual`` differs from
       the model by 9e-5 to 4e-3 (7.8e-5 in ``rand_lens_0``, on one frame of
       16). ``lens_shadow_write`` passes in the
       simulator on its seed and fails the same check under Verilator in
       ``make coverage``, whose random draws differ. In ``lens_fast_pan`` the clamp without the
       table also lets three output pixels of a frame sample outside the
       source.
   * - ``lens_illegal``
     - The configuration check has no lens rule yet, so an incomplete table,
       a crop at rest moved outside the source (also by a peak between the
       crop's corners), a mask too small for the lensed ``F``, ``B`` over 704 and
       a stretch over 1,024 pixels are applied instead of dropped with
       ``ERR_CONFIG`` in cycle ``t + 7 + LENS_CHECK_CYCLES``. The field rule
       broken with the table on is dropped in cycle ``t + 7`` and blocks the
       stream, as the test expects.

Missed or unmeasured targets
----------------------------

- Preview latency within 11,000 cycles: missed at the product sizes
  (``product_latency``, 13,832 cycles worst over the first 18 bands and
  13,942 over the whole frame, 13,473 at best before the timing changes) and
  in the small set-ups above, after two design changes; see the entry above.
- Sustained output of 3.4 pixels per cycle over a frame: met in the small
  set-up (``throughput``), missed at the product sizes with the worked
  example's settings (``product_latency``, 2.23 over the bulk frame). The bulk
  stream owns two ways, so its blocks are walked little ahead of execution.
- Layout runs unit by unit (``make pnr``), and every unit was laid out on the
  RTL of ``87125c4`` or on RTL that synthesizes to the same netlist. Every
  unit routes with every net and no router DRC violation, meets setup and
  hold at the slow and fast corners, and is proved equal to its RTL with
  unknown values of the RTL free (``make equiv``). ``kv_mesh``, which missed
  fast-corner hold by 27.2 ps on ``i_frame_start[0]`` to
  ``o_mesh_wr_valid`` before the RTL took that withdraw from a register, now
  keeps +13.8 ps. Paths between units are timed only by whole-engine
  synthesis, against port budgets of 40% of the period on each side.
- Main has since taken the lens offset table (``1295662``). At that commit
  synthesis writes a different netlist for ``kv_mesh``, ``kv_regs``,
  ``kv_sched``, ``kv_smoother``, ``kv_planner``, ``kv_axi_rd``, ``kv_writer``,
  ``kv_cache`` and ``kv_resampler``, so the layout results above do not hold
  for it. Two of those units were laid out there, and neither finished.
  ``kv_regs`` stopped in the hold repair after the clock tree when it reached
  its buffer limit, with 7,803 endpoints short of hold before the repair
  (worst -86.5 ps, on ``o_stream_pend_src``) and -80.9 ps left after 57,272
  buffers. ``kv_mesh`` ended detailed routing with 9 DRC violations, and a
  short between two nets stopped the extraction of the final report. The
  other units were not laid out at that commit.
- The gate-level frame test (``one_frame`` in ``make gate``) sees the ports
  only. Its vertices come from the mesh model, which is exact only with
  stabilization and rolling-shutter correction off, so the gyro path, the
  smoother and the mesh arithmetic, NV12, bilinear filtering, several streams,
  errors and resets in traffic do not run at gate level.
- Timing margin: synthesis of the engine (``make synth``), aimed at 90% of
  the period, meets the clock in its layout estimate with 282 ps to spare,
  inside the 278 ps margin. The path report before buffering has 519
  endpoints under 278 ps and none negative, worst +77.6 ps (the smoother's
  normalization sums), then multiplier partial products whose fan-out
  synthesis leaves to layout. Unit synthesis, with a 60% input delay on every
  port, leaves ``kv_planner`` with 142 endpoints under the margin (worst
  +137 ps, its walk-done search) and ``kv_sched`` with 59 (worst +160 ps; the
  pending generation still reaches ``held_ways_r`` through the handover
  restart at +222 ps), while ``kv_regs`` and ``kv_resampler`` have none. Two
  rounds of RTL changes were made for this margin. In the layouts of
  ``87125c4`` nine of the 13 units keep less than 278 ps of setup slack at
  the slow corner: ``kv_coord`` +7.2 ps, ``kv_resampler`` +15.9 ps,
  ``kv_smoother`` +44.0 ps, ``kv_cache`` +71.7 ps, ``kv_mesh`` +111.1 ps,
  ``kv_axi_rd`` +121.4 ps, ``kv_sched`` +203.6 ps, ``kv_orient`` +233.6 ps
  and ``kv_imu_ingress`` +243.7 ps (``make pnr``).
- CI must finish within 90 minutes on two cores with two jobs, and aims at 75
  to leave room for new tests. ``.ci/run`` on a clean clone of ``30e1ab0``
  with an empty HOME, under ``taskset -c 0,1`` with the machine's other work
  kept off those two cores, took 73 minutes (4,378 s), of which ``make test``
  used 130 CPU-minutes and ``make formal`` 249 s of wall time. That run failed
  only on ``lens_shadow_write``, which is listed above since. The later
  commits change no more than that list, one test (``rand_commit_edge``, 4
  CPU-minutes before and after) and one mutant row. The eight-core time of
  ``.ci/run`` was not measured on this tree. ``make coverage`` left CI
  for the release checklist, because it runs every test again under
  Verilator (29 minutes with six jobs on this tree).
- ``rand_commit_edge`` takes 4.2 CPU-minutes, above the two minutes aimed at
  for one test, because each of its three rounds needs two source frames at
  the random tests' line times.
- Proofs: the read-master proof runs at four MSHRs, where no grant finds a
  second read of its stream queued, so the issue pointer is never proved to
  step along a list and that step is checked in simulation only. The
  ``cover_six`` task reaches such a grant at six MSHRs. There the induction
  first failed on queue entries naming MSHRs 6 and 7, which do not exist, so
  the harness now bounds every listed index. With the bounds, the induction of
  depth 2 was left undecided by bitwuzla after 3 minutes of CPU time, and
  after 6.8 minutes once the ownership lemmas were rewritten as distinct slots
  instead of counts. Boolector and yices left it undecided after 14 minutes
  of wall time. ``abc pdr`` had proved 2 of its outputs and timed out on 84
  when it was stopped after a minute, and at eight MSHRs induction gave no
  answer within 5 minutes of wall time. The service bound is proved in blocks
  for settings held during the wait. Its bound in cycles also needs execute
  to retire work, which the proof does not model.

- Lens distortion correction is built in the register block and the mesh
  generator only. The scheduler does not yet name table banks on
  ``o_lens_held``, so the top level ties those bits to zero, and it does not
  run the table check, so the check port of the mesh generator is tied off.
  Until it does, a table bank that a running frame reads can become the
  shadow bank and be rewritten under that frame (review table R36). The
  smoother's margin use does not take the table, and the footprint bound at
  commit and in the cache does not include the table's stretch.
- The new lens logic of ``kv_mesh`` and ``kv_regs`` has been laid out only in
  the two attempts of the layout entry above, neither of which finished. Under
  ``KV_MACROS`` the table banks take 30 RAM macros in
  ``kv_mesh`` (24 of 256x32 for the parity RAMs and 6 of 2048x39 for the
  check copies). Its coverage was measured on the mesh and register unit
  lists alone, without the two product pacing tests (``make coverage`` with
  those lists and ``COVERAGE_SELECT``): ``kv_mesh_lens`` has 119 of 120 lines,
  the positive saturation of the distorted x being the line not reached, and
  every branch, and ``kv_mesh_lens_table`` and ``kv_regs`` have every line and
  branch. The mutants of the new logic (M34 to M40) are killed by the new
  tests (``make mutants``).

Weaknesses
----------

- With the viewfinder lead rule, vertex rows past the horizon hold an
  orientation up to the lead old (2.6 ms for the product viewfinder), about
  6 pixels of rolling-shutter error in a pan of 1 rad/s.
- The viewfinder's lead and token bucket rules are firmware rules that the
  engine does not check.
- Two reserves that cannot fit together: the stream that begins later is
  refused with ``ERR_CONFIG``, so commits made in separate writes depend on
  their order.
- After a lost SOF pulse, reads that the read master granted before the fall
  of the released-row count reached it are still presented on AR. With ARREADY
  high that is a read granted in the cycle of the fall, presented up to three
  cycles after it. Under AR backpressure up to three such reads can wait in
  front of AR and be presented later. Cancelling them at the head of the issue
  queue would lose lines whose lookups were already answered, and the frame
  would then be dropped with ``ERR_EXEC_MISS``.
- No top-level test loses an SOF while reads wait for their rows. A count of
  held cycles bound into a run of ``missing_sof`` found none, so the read
  master's hold is checked only by the unit test ``axi_rows`` and the
  read-master proof.
- A read error fill that lands while a prefetch of the same line is being
  classified leaves the emptied way pinned until the block retires. The stream
  is dropped for the read error anyway.
- ``rand_lens_0`` draws scales of at most 0.9 and halves each table until the
  two ways of every stream of its source accept it, so strong tables are drawn
  only beside small scales. It commits tables at random times and aims none at
  an SOF cycle.
- ``lens_illegal`` checks the drop cycles of one stream's table check at a
  time, with the stream idle. Checks of several streams at once, and a commit
  or a newer event during a check, are not run at the top level.
- The mesh generator runs one vertex-row job at a time. It is under 2% busy at
  the product load (``mesh_product_pace``), but small outputs with cells of one
  band saturate it.
- The producer sync gate proof treats each stream's frame as one frame; the
  restart of the released-row count at a new frame is covered by simulation
  only.
- Three blocks with fewer than about 28 beats in all, sent back to back ahead
  of a full block, can leave the coordinate unit idle for up to about 22
  cycles. This was reasoned, not measured.
- The writer's word-ring used counts are checked by assertion only against
  the ring size, so a wrong count that lands exactly on a full ring is not
  flagged; the unit tests' closing check that samples are taken after a drain
  is what catches it.
- At a cache latency of 8 cycles, which the product does not use, the
  resampler sustains 3.86 pixels per clock instead of 4.
- Every APB read takes one wait state, so that the read word leaves a register.
- Port paths are laid out against a virtual clock with one latency for both
  corners, which adds about 130 ps of hold pessimism at the fast corner and
  costs hold buffers on port paths.
- The 1 LSB sample tolerance alone let a rounding bias of a quarter LSB in
  the filter pass ``one_frame`` at gate level with 24,254 samples off by one.
  The scoreboard's rounding-bias check now fails such a bias at top level
  (deliberate test bug M33 failed ``one_nv12_bilinear``, see the test plan),
  but the gate-level run with the bias has not been repeated with the check
  in place. ``make mutants`` skips M33 until the mutant runner takes
  top-level tests.
- The random regression's bank model follows the commits of each stream in
  order and takes the checked bank as the specification gives it, and
  ``rand_commit_edge`` places commits one, two and three cycles before a frame
  begin. The model does not cover banks with ``enable`` clear, which the
  random tests never commit, and the directed tests other than the random
  ones still set the scoreboard's expected bank by hand.

Later work
----------

The requirements list later work that is not built: late-latch reprojection
with gyro extrapolation, look-ahead smoothing for bulk streams, fusion of
optical-stabilization lens position and a third source. Lens distortion
correction through a per-source mesh offset table is partly built, as listed
above.
