Kingsville-EIS test plan
========================

The top-level testbench ``tb_eis`` drives the engine only through its ports and
checks it against one transaction-level reference model written from the
interface specification. Every expected value comes from that model or from an
independent implementation (SciPy, or a filter written separately in Python),
never from the design. The model and the tests were written without reading the
RTL. Where the specification and the design disagree, the specification
decides what gets fixed.

Testbench
---------

The testbench is class based and runs in the simulator and in Verilator 5.052,
which measures line and branch coverage. It has no UVM. Its parts are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - part
     - job
   * - APB driver and register layer
     - setup and access phases with random ``PPROT``; a table of every
       register of the register map with its writable bits; bank programming
       from source, stream and IMU settings objects
   * - AXI memory
     - one 256-bit port with read latency 200 +/- 50 cycles, in order within an
       ID and out of order across IDs, whole bursts (no beat interleaving),
       random ready and valid on every channel, SLVERR or DECERR injected by
       address range on reads and writes, and a check that every valid holds its
       payload until accepted
   * - read observer
     - every read must name a row that its source's producer has released (a
       chroma row counts once luma row ``2l + 1`` is released) and must lie in
       the read window of its stream
   * - write observer
     - every byte written with its strobe set must belong to the current output
       frame of its stream (plane, row and column inside the output size, buffer
       ``o_written_buf``) and lie in the write window; the output buffers start
       filled with a known pattern, and a completed frame must have every byte
       written exactly once
   * - ISP producer (one per source)
     - SOF pulses with a ring buffer index and a 64-bit stamp, released rows at
       the line time, stalls on demand; the frame contents of every buffer are
       preloaded
   * - display triggers
     - pulses at a programmed period and phase per stream
   * - IMU stream
     - hand shake of a few hertz and sub-degree amplitude on every axis, pans as
       constant-rate segments, gyro bias, up to 8 kHz, missing samples on demand
   * - reference model
     - orientation integrated in double precision, nlerp queries over the same
       history rules, the smoother in real arithmetic, the mesh solved in double
       precision with the same two iterations, and the bit-exact pixel model
   * - scoreboard
     - compares the observation points below against the model

The timebase is the cycle count plus an offset. In most tests one tick stands
for 1 us (``IMU_TICK_SCALE`` 281474977), so an 8 kHz gyro gives a sample every
125 cycles and short simulations still see seconds-scale motion.

Observation points
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - point
     - check
   * - orientation queries (``orient_q_*``, ``orient_r_*``, both ports)
     - each answer within 0.01 degree of the model's history at the clamped
       query time, flags ``before_oldest`` and ``after_newest`` as the query
       rules give them, tag returned, answer 32 cycles after acceptance
   * - smoother output (``fo_valid``, ``fo_ready``, ``fo``)
     - ``q_frame`` against the model at the row-0 exposure midpoint,
       ``q_virtual`` within 2^-24 of the real-arithmetic smoother started from
       the design's previous accepted ``q_virtual``, ``clamped`` flag
   * - mesh write (``mesh_wr_valid``, ``mesh_wr``)
     - horizon exactly ``H(j)``; every vertex within 1/16 pixel on each axis of
       the double-precision solve with the same ``fo`` and horizons, once with
       the model's own orientation and once with the design's query answers
   * - frame records (``frame[n]``, ``frame_start[n]``)
     - frame id, destination buffer, source settings, buffer index and SOF stamp
       of the source frame that the start-of-frame rules choose
   * - output memory
     - every sample within 1 LSB of the pixel model fed with the design's
       vertices, every byte written exactly once, nothing outside
   * - ports in reset
     - ready and valid outputs low while reset is asserted and for two cycles
       after, ``o_pready`` high in the third

The pixel model is checked on its own by the ``model_pixel`` test of
``dv/model``, which dumps coordinates and samples for
``dv/scripts/check_resample.py``. That script compares bilinear samples with
``scipy.ndimage.map_coordinates`` at order 1 at the model's 1/64-pixel sampling
positions, and bicubic samples with a Catmull-Rom filter written in Python from
the specification, and exits non-zero beyond 1 LSB.

Test frames
-----------

``dv/scripts/gen_frames.py`` renders a recipe from ``dv/tests/cases`` with
ffmpeg (``testsrc2``, ``mandelbrot`` or ``gradients``, with seeded noise) into
64-byte memory lines and a ``meta.txt`` in the build folder. Generated frames
are never committed. Sources are 512x384 in NV12 or P010, outputs 256 to 512
pixels wide.

Features and tests
------------------

Every test runs on a fixed seed, has a cycle watchdog that ends it with
``$fatal``, counts its checks and prints ``<test>: N passed, M failed``. It
fails when ``M > 0`` or ``N == 0``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - what it covers
   * - ``reg_access``
     - reset values, every writable bit of the shadow banks and IMU registers,
       ``PSTRB`` lanes, ``PSLVERR`` on read-only and unmapped addresses, the
       active views read only
   * - ``reset_first_access``
     - reset asserted in mid-traffic (reads in flight, frame running), ports
       quiet in reset and for two cycles after, an APB access in the third
       cycle after reset rises, then a full frame
   * - ``one_p010_bicubic``
     - one stream end to end, P010, bicubic, stabilization and rolling-shutter
       correction on, AXI backpressure
   * - ``one_nv12_bilinear``
     - one stream, NV12, bilinear
   * - ``one_eis_off``
     - stabilization and rolling-shutter correction off
   * - ``one_horizon_lock``
     - horizon lock with a roll pan
   * - ``crop_scales``
     - scales 0.75, 1.0, 1.5 and 2.0 in successive frames
   * - ``random_start``
     - the same as ``one_p010_bicubic`` from a random two-state start of the
       design
   * - ``two_bulk_slverr``
     - preview and bulk streams, SLVERR on the bulk source; the preview output
       must be bit-identical to a run without the fault
   * - ``two_bulk_stall``
     - the same with producer stalls on the bulk source only
   * - ``two_bulk_illegal``
     - the same with an illegal bulk bank (``ERR_CONFIG``)
   * - ``trigger_120hz``
     - external trigger at twice the source rate at several phases, skipped
       frames counted, no frame overlap
   * - ``commit_on_sof``
     - a commit written so that its access phase ends on the SOF cycle
   * - ``outside_sensor``
     - a crop whose vertices fall outside the source, edge replication
   * - ``abort_in_flight``
     - an abort with reads outstanding, drain, ``ERR_ABORT``, recovery
   * - ``margin_pan``
     - a fast pan that exhausts the margin, clamp counted
   * - ``imu_gap``
     - several missing IMU samples, gap counted, orientation still matched
   * - ``throughput``
     - two bicubic P010 streams, 3 degrees of roll; prints output pixels per
       cycle over a frame and fails below 3.4
   * - ``preview_latency``
     - preview band latency after the release of the band's last needed row
       with the bulk stream backlogged; prints the worst band and fails above
       11,000 cycles

Cover points
------------

* formats NV12 and P010, each with bilinear and bicubic
* stabilization on and off, rolling-shutter correction on and off, horizon lock
* scale below 1, at 1, above 1 and at 2.0
* vertices outside the source on each side
* read error, write error, read firewall, producer timeout, abort, configuration
  error
* trigger in the SOF cycle, trigger taking the frame being written and the last
  complete frame, skipped frame
* IMU gap, query before the oldest entry, query that gave up
* clamp engaged, horizon lock reference captured
* reset with reads and writes in flight

What is not covered
-------------------

* Beat interleaving across IDs on the read data channel is not generated.
* The orientation accuracy over 64,000 samples is measured by the orientation
  unit's own testbench, not at the top level, because 64,000 samples take over
  8 million cycles.
