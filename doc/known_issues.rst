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
       set-ups (35,843 and 21,661 cycles worst). Their sources are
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
       preview band of each mesh cell is written 11,754 to 13,473 cycles after
       its last needed row is released (13,473 worst, over the first 18 bands
       and over the whole frame), against 11,000. Output over the whole bulk frame is 2.23 pixels
       per cycle against 3.4. The design was changed twice for this target
       (review table R26, R27 and R30 to R32) and the miss stands at its best
       figure. What paces a band now:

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

       The figures by step, all from ``product_latency``: 20,158 (first 18
       bands) and 22,417 (whole frame) before the changes; 15,256 and 18,356
       with the planner's chroma corners (R30) and the step-2 rules (R31);
       13,487 over the first 18 bands with the younger-miss rule (R32); 13,751
       and 14,474 once the test programmed the bucket depth of 16 that the
       worked example gives (it had programmed 8); 13,473 and 13,473 with the
       viewfinder's MSHR quota raised from 96 to 112.

Missed or unmeasured targets
----------------------------

- Preview latency within 11,000 cycles: missed at the product sizes
  (``product_latency``, 13,473 cycles worst) and in the small set-ups above,
  after two design changes; see the entry above.
- Sustained output of 3.4 pixels per cycle over a frame: met in the small
  set-up (``throughput``), missed at the product sizes with the worked
  example's settings (``product_latency``, 2.23 over the bulk frame). The bulk
  stream owns two ways, so its blocks are walked little ahead of execution.
- Layout (``make pnr``), the equivalence check of a routed netlist and the
  gate-level simulation from unknown state were not run.
- Timing margin: the synthesis path report (before buffering, wire loads by
  fan-out) has 2,637 endpoints with less than 10% of the period as slack, worst
  -399.5 ps, nine of the ten worst in the partial-product stage of ``kv_mul``
  in the orientation, mesh and smoother units; the layout estimate meets the
  clock by 12 ps. This was measured before the last cache and writer fixes.
  Synthesis of ``kv_mul`` alone has 807 ps to spare, so the slow stages are
  adders that the whole-engine run builds for area.
- Coverage: ``make coverage`` fails. Under Verilator the tests
  ``axi_overrun``, ``cache_reserve_abort``, ``cache_reserve_handover``,
  ``coord_random_init``, ``planner_random_init`` and ``planner_fp_err`` fail,
  and ``two_bulk_slverr``, ``two_bulk_stall`` and ``two_bulk_illegal`` fire
  ``a_stream_hold`` of ``kv_imu_ingress`` (the held IMU sample changes), which
  points at a race in the testbench's IMU driver or in the unit; not yet
  root-caused. The cover points ``c_over_footprint`` and
  ``c_footprint_answer`` of the cache and the configuration-error bin of
  ``cg_drop`` are not hit. The figures in the README come from an earlier build
  and 30 of today's 62 top-level tests, and the run takes over two hours, so
  coverage runs outside CI.
- Proofs: the scheduler's service-bound proof for stream 1 is undecided after
  45 minutes, so ``make formal`` fails; it passed unbounded before the frame
  control changes. The read-master proof at four MSHRs never finds a second
  read of a stream queued at a grant, so the issue-pointer advance is checked
  in simulation only. ``make formal`` runs outside CI.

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
- After a lost SOF pulse, up to three lookups that had already left the
  planner's walk are still sent to the cache although their rows are above
  the fallen count, and the read master, which discards reads on an SOF, does
  not see one.
- A read error fill that lands while a prefetch of the same line is being
  classified leaves the emptied way pinned until the block retires. The stream
  is dropped for the read error anyway.
- The mesh generator runs one vertex-row job at a time. It is under 2% busy at
  the product load (``mesh_product_pace``), but small outputs with cells of one
  band saturate it.
- The producer sync gate proof treats each stream's frame as one frame; the
  restart of the released-row count at a new frame is covered by simulation
  only. The scheduler's gate proof is bounded (depth 40).
- Three blocks with fewer than about 28 beats in all, sent back to back ahead
  of a full block, can leave the coordinate unit idle for up to about 22
  cycles. This was reasoned, not measured.
- The writer's word-ring used counts are checked by assertion only against
  the ring size, so a wrong count that lands exactly on a full ring is not
  flagged; the unit tests' closing check that samples are taken after a drain
  is what catches it.
- At a cache latency of 8 cycles, which the product does not use, the
  resampler sustains 3.86 pixels per clock instead of 4.
- The APB read path from the address port has less than 10% slack in unit
  synthesis (-39 ps before buffering); closing it needs a read wait state.

Later work
----------

The requirements list later work that is not built: lens distortion correction
through a per-source mesh offset table, late-latch reprojection with gyro
extrapolation, look-ahead smoothing for bulk streams, fusion of
optical-stabilization lens position and a third source.
