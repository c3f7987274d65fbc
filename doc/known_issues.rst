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
     - At the product sizes, with the bulk stream backlogged, every preview
       band is written 12,400 to 22,500 cycles after its last needed row is
       released (19,111 worst over the first 18 bands, 22,516 over the whole
       frame), against 11,000. Output over the whole bulk frame is 2.0 pixels
       per cycle against 3.4. A trace of four bands found three causes, none
       of them in execution (a preview block executes in 512 to 565 cycles)
       or in the token bucket:

       - In 16 of 18 bands the planner's box of block 0 ends one chroma row
         past the band's last needed row, so its walk waits two more line
         times (4,634 cycles).
       - Almost nothing of a band is prefetched before its last row: the cache
         refuses younger blocks a way once the set keeps only F free, and each
         walk stops at its first refusal. After the release the 16 blocks are
         walked one at a time, about 744 cycles apart instead of 512, with the
         cache's prefetch port busy a third of the time because successive
         lookups of a row walk fall in the same two banks.
       - While the preview's next block waits for fills, a bulk block is
         issued and the preview block then waits behind it in execute (1,300
         to 1,900 cycles per band).

       A higher MSHR quota for the preview (112 in place of 96) gained 60 to
       1,400 cycles. The three changes above are estimated to bring a band to
       about 9,600 cycles; none has been made.

Missed or unmeasured targets
----------------------------

- Preview latency within 11,000 cycles: missed at the product sizes
  (``product_latency``, 19,111 cycles worst over the first three mesh cells)
  and in the small set-ups above.
- Sustained output of 3.4 pixels per cycle over a frame: met in the small
  set-up (``throughput``, 3.61 over whole frames), missed at the product sizes
  with the worked example's MSHR quotas (``product_latency``, 2.0 over the
  bulk frame).
- The ``make product`` figures come from runs with an IMU give-up limit of
  ``0x0016_0000``, before the worked example settled on ``0x000F_4240``; the
  tests now program the example's value and were not run again.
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
