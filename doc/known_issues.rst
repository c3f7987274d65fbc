Known issues
============

This is the one list of failing tests, missed targets, missing features and
weaknesses found by probes or by reasoning. Tests named here run in
``make test`` and are listed in ``dv/known_failures.list``, so they do not stop
the run; they stay in the suite until they pass.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what fails and why
   * - ``drop_storm``, ``bulk_two_ways``
     - After an overrun drop, the stream still presents reads of the
       overwritten buffer for up to 10 cycles after the producer's SOF. The
       reads were queued in the read master before the drop, and it has no
       input that would let it discard them. The data is thrown away with the
       dropped frame, but the invariant that no read names an unreleased row is
       broken. ``drop_storm`` also fires the mesh's row-order assertion in that
       storm of drops, which has not been looked into.
   * - ``preview_latency``, ``preview_latency_tall``
     - The preview band latency target of 11,000 cycles is missed in these small
       set-ups (35,153 and 22,705 cycles worst). Their mesh cells span one or two
       output bands, so the shared mesh row engine, which runs one row job at a
       time, paces the preview. The tests also give the preview a horizon lead
       of ten line times, less than its vertical margin plus one cell, so each
       vertex row waits for rows past the band that needs it; a larger lead, as
       a viewfinder would program, was not tried.
       The product sizes, with about six bands per cell, were not simulated.

Missed or unmeasured targets
----------------------------

- Preview latency within 11,000 cycles: missed in the set-ups above, not
  measured at product sizes.
- Layout (``make pnr``), the equivalence check of a routed netlist and the
  gate-level simulation from unknown state were not run. Synthesis of the
  whole engine meets 360 MHz only by the synthesis tool's layout estimate, with
  tens of picoseconds to spare.
- Top-level line and branch coverage was measured on an earlier build only;
  the unit lists alone give 98.5% of lines and 97.4% of branches.

Weaknesses
----------

- The mesh generator runs one vertex-row job at a time. A frame cannot start
  planning until the first two vertex rows exist (about 3,400 cycles with
  rolling-shutter correction on), and small outputs with short cells are
  paced by the row engine.
- The producer sync gate proof treats each stream's frame as one frame; the
  restart of the released-row count at a new frame is covered by simulation
  only. The read-master proof is bounded (depth 12, two MSHRs) and the
  scheduler's gate proof is bounded (depth 40).
- The footprint bound F assumes roll up to 3.6 degrees; a larger real
  footprint can leave the planner without a way to take. Only a simulation
  assertion checks it.
- A commit that lands in the activation cycle sits unchecked in the active
  bank while the stream is idle. The cache keeps apart the MSHR reserve of
  every active bank, while the scheduler counts only the reserves a stream
  holds, so an aborted stream with a large reserve, or a reserve swap between
  two streams, can starve the other stream. Reserve sums that can never fit
  make a stream wait (``STATE_WAITING``) instead of reporting a configuration
  error.
- The resampler tests ``rs_reset_in_traffic`` and ``rs_drop_credit_wall`` pass
  in the simulator but fail when the same testbench runs in Verilator, so
  ``make coverage`` fails; the cause is not known.
- The scheduler's 4-bit source frame count wraps after 16 source frames; a
  stream that reads one frame that long sees it as still being written.
- The coordinate unit can stall between two very narrow edge blocks and a full
  block.
- At a cache latency of 8 cycles, which the product does not use, the
  resampler sustains 3.86 pixels per clock instead of 4.
- ``kv_orient`` answers ``o_q_ready`` from the other port's valid in the same
  cycle, and its 64-bit stamp subtract sits in one stage; one whole-engine
  synthesis missed the clock by 265 ps on that subtract while two others met.
- Files past about 600 lines of logic are not split: ``kv_rs_loader``,
  ``kv_writer``, ``kv_mesh_engine``, ``kv_planner``, ``kv_plan_fp``,
  ``kv_coord``, ``kv_sched_frame`` and ``kv_cache``.
- Tests not written yet: a format change on a source shared by two running
  streams, a missing SOF, and a reserve handover between two running streams.
  The cover point of a query before the oldest history entry is never hit at
  the top level.

Later work
----------

The requirements list later work that is not built: lens distortion correction
through a per-source mesh offset table, late-latch reprojection with gyro
extrapolation, look-ahead smoothing for bulk streams, fusion of
optical-stabilization lens position and a third source.
