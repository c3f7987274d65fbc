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
     - ready and valid outputs low from the first edge that samples reset low
       until the units leave reset at E2, and an APB access whose setup phase
       follows E1 completes without a wait state

The pixel model is checked on its own by the ``model_pixel`` test of
``dv/model``, which dumps coordinates and samples for
``dv/scripts/check_resample.py``. That script compares bilinear samples with
``scipy.ndimage.map_coordinates`` at order 1 at the model's 1/64-pixel sampling
positions, and bicubic samples with a Catmull-Rom filter written in Python from
the specification, and exits non-zero beyond 1 LSB.

Running
-------

The frames must exist before a test runs. For every recipe ``R`` in
``dv/tests/cases`` we run ``python3 dv/scripts/gen_frames.py
dv/tests/cases/R.txt build/frames/R``. The testbench reads them from
``build/frames`` (``+frames=DIR`` moves it). ``dv/top/tests.list`` holds the
top-level tests and ``dv/model/tests.list`` the model self-tests. After
``model_pixel`` and ``model_orient`` we run ``dv/scripts/check_resample.py
build/pixel_dump.txt`` and ``dv/scripts/check_orient.py
build/orient_dump.txt``, which need SciPy.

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
       quiet in reset, an APB access in the first cycle after reset ends, then
       a full frame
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
     - one stream from a random two-state start of ``kv_eis`` (the test list
       asks the runner for it with ``@random_init=kv_eis``)
   * - ``two_bulk_slverr``
     - preview on source 0 and bulk on source 1 (the same frames and timing,
       a load the engine can sustain),
       SLVERR on reads of the bulk source; the test runs once without and once
       with the fault, restarting the block and the timebase in between, and
       every preview frame of the same source frame must be bit-identical
   * - ``two_bulk_stall``
     - the same with producer stalls on the bulk source only
   * - ``two_bulk_illegal``
     - the same with an illegal bulk bank (``ERR_CONFIG``)
   * - ``trigger_120hz_a``, ``_b``, ``_c``
     - external trigger at twice the source rate at three phases, the source
       frame each trigger takes, skipped frames counted, no frame overlap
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
   * - ``imu_stop``
     - the gyro stops for longer than the give-up limit; ``give_up`` only when
       the history had not reached the horizon, ``GIVEUP_COUNT`` and
       ``EARLY_COUNT`` against the queries seen, both interrupt status bits
   * - ``read_firewall``, ``write_firewall``, ``write_error``,
       ``read_decerr``, ``read_timeout``, ``producer_timeout``, ``overrun``
     - one fault each on a single stream; the frame drops with the code of the
       specification, no read or write leaves its window
   * - ``bulk_backlog``
     - a bulk stream slower than its source next to the preview: events replace
       each other, overwritten buffers are never read, preview frames exact
   * - ``bulk_two_ways``
     - the same with the smallest legal way mask for the bulk stream (two ways
       at scale 1.08 in P010) over 16 preview frames
   * - ``way_handover``
     - one commit swaps the way masks of the running preview and bulk streams;
       both must go on and finish two more frames each without a drop
   * - ``drop_storm``
     - both streams locked to the horizon under a 3 degree roll while every
       frame drops by overrun; the smoother state must follow accepted results
   * - ``throughput``
     - two bicubic P010 streams, 3 degrees of roll; prints output pixels per
       cycle over a frame and fails below 3.4
   * - ``preview_latency``
     - preview band latency after the release of the band's last needed row
       with the bulk stream backlogged; prints the worst band and fails above
       11,000 cycles

Random regression
-----------------

The random tests run all four streams at once, two on each source, with every
run-time mode drawn at random. The settings come from ``kv_rand_pkg``:

* ``kv_rand_stream`` draws a stream bank (format from its source, filter,
  stabilization, rolling-shutter correction, horizon lock, class, trigger mode,
  output size that is or is not a multiple of 128x16, scales from 0.25 to 2.0,
  crop and margins, weight, token bucket, way count, MSHR quota and reserve,
  ``trig_rows``, lead, destination layout, windows and timeouts). Its
  constraints are the rules of the configuration check, so every bank it draws
  is legal. Each bank is also passed through ``config_error``, a separate
  coding of the same rules, and a bank that fails is reported.
* ``break_rule`` takes a legal bank and breaks one named rule of the check.
* ``kv_rand_env`` draws the environment: AXI read latency and its spread,
  ready or valid probability on each of the five channels, write response
  delay, IMU jitter, IMU gaps and bursts (samples held back and sent back to
  back), and producer stalls.

The line times keep the shared mesh generator, which takes about 29,000 cycles
for a frame with rolling-shutter correction, ahead of four streams. With
shorter ones an externally triggered stream that takes the last complete frame
can be overrun in every frame, which the model allows but which leaves nothing
to check.

With four streams running together each stream gets two of the eight ways,
drawn at random, so the constraints keep ``F = 1``. This limits the scales to
``16 sy + 8 sx <= 26`` and, in P010, ``sx`` to about 1.1. Reserves stay at or
below 24 so that no handover ever waits for a reserve. Output sizes are 256 to
320 by 256 to 288 pixels to keep each test within a few minutes. Zero margins
are drawn about one time in forty on each axis, because the solver would
otherwise favour them.

The scoreboard takes the bank and the source settings of every frame from a
bank model (``kv_bank_model``), which applies the frame begin rules of the
specification to the commits the test made: a source bank reaches a frame whose
SOF is no earlier than the cycle before the commit, a stream bank is used if it
was committed three or more cycles before ``o_frame_start`` and the frame's
record is not older than it, and otherwise the active bank runs on. The model
checks every bank it applies against the configuration check.

On top of the observation points above, the random tests check:

* per ARID, reads outstanding at the AXI port (address accepted, last beat not
  yet accepted) never above the stream's ``mshr_quota``, and never more than
  128 in all;
* every read of an ARID inside the buffer of the source frame that its stream
  runs, on top of the read window and released-row checks of the read observer;
* at the end, once the producers have stopped at a frame end and every stream
  is idle, ``STM_FRAMES_DONE`` equal to the frames the scoreboard checked,
  ``STM_FRAMES_DROPPED`` and ``last_error`` equal to the model's count (one
  ``ERR_CONFIG`` per illegal bank, and ``ERR_OVERRUN`` only for a frame whose
  buffer its producer restarted while the frame was still running), every frame
  begun either checked or dropped that way, ``STM_FRAMES_SKIPPED`` equal to the
  start-of-frame events less the frames begun, ``STM_CLAMP_COUNT`` equal to the
  clamped results seen, and no read outstanding.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - what it runs
   * - ``rand_mix_0`` to ``_5``
     - a random environment, random formats per source (one in three runs
       both sources in one format), line times of 256 to 320 cycles, four
       random banks with at least one PREVIEW and one BULK stream; once all
       four run, new random banks for a random one to three streams, which
       trade their way pairs, committed while the others run; the test ends
       after two frames of each new bank and one more frame of the other
       streams (at least three frames per stream, about 400,000 to 600,000
       cycles)
   * - ``rand_illegal_0``, ``_1``
     - the same, with an illegal bank (one rule of the check broken at random)
       committed to one stream before the reconfiguration; the stream must drop
       one frame with ``ERR_CONFIG``, stay idle, and run again after a legal
       commit while the other streams go on
   * - ``rand_zero_margin``
     - the same, with stabilization on and a zero horizontal margin on stream 0
       and a zero vertical margin on stream 3 in every bank
   * - ``rand_zero_margin_tiny``
     - the same, with a zero horizontal margin and stabilization on for every
       stream, every coefficient of the low-pass table at ``0xFFFF`` and the
       hand shake in yaw and roll cut a thousandfold, so the horizontal margin
       use of the correction lies below 2^-16 pixel, where the specification
       lets the clamp decision go either way and the model accepts both
   * - ``rand_switch_a`` to ``_d``
     - source 0 starts in NV12; its two streams start on its SOF, so they
       follow the producer through the frame, and a vertical blank of 100 to
       400 cycles keeps their last bands in execute across the next SOF; one
       commit of both source 0 streams switches it to P010 (frames at another
       base) and a later one back to NV12, at the phases middle and vertical blank (``_a``), SOF
       cycle and early (``_b``), late and the cycle after the SOF (``_c``), and
       two cycles after the SOF, which must wait for the next frame, and
       middle (``_d``); two frames of each source 0 stream follow each switch
   * - ``rand_reset_traffic``
     - four random streams; reset once all four run with eight or more reads
       outstanding and write data queued, the ports quiet until E2, an APB
       access whose setup phase follows E1, status and ``COMMIT`` cleared, then
       the same banks committed again and one clean frame on every stream; the
       gyro stays off from the reset until its registers are written again,
       because the model follows the programmed IMU settings
   * - ``rand_init_four``
     - four random streams, one frame each, from a random two-state start of
       ``kv_eis`` (``@random_init=kv_eis``)

The random tests do not reach these cases:

* scales that need more than two ways (``F > 1``), so P010 above a horizontal
  scale of about 1.1, together with four streams;
* outputs larger than 320x288, and sources other than the 512x384 frame sets;
* a commit that moves a running stream to the other source or changes its
  trigger mode or ``trig_rows`` (the reconfiguration keeps all three);
* a source switch at vertical blank with both streams still in a frame, which
  the random phases did not produce in ``rand_switch_a``;
* frame rates above the source rate on the external trigger.

Product load
------------

These tests program the sizes and line time of the product.

Isolation and frame control
---------------------------

These tests drive one fault or frame-control corner each, next to a running
stream whose output must not change.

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
* four streams, two per source, in every pairing of format, filter and class
  (``kv_cg_rand_frame``: format, filter and class crossed, trigger mode,
  stabilization, rolling-shutter correction, horizon lock, block-aligned and
  unaligned output sizes, six scale bins on x and five on y, zero margin,
  destination buffer count)
* commit of new banks while all four streams run, a stream at its MSHR quota,
  an overrun drop allowed by the model, a configuration drop, a skipped event,
  a frame that keeps the old bank because its record predates a pending one
  (``kv_cg_rand_event``)
* source format switch with both of its streams in a frame, at the early,
  middle, late and vertical-blank phases and in the SOF cycle
* reset with four streams running, random initial state with four streams

What is not covered
-------------------

* Beat interleaving across IDs on the read data channel is not generated.
* The orientation accuracy over 64,000 samples is measured by the orientation
  unit's own testbench, not at the top level, because 64,000 samples take over
  8 million cycles.
* No test reaches a query before the oldest history entry, so that cover point
  stays empty at the top level.
* Way ownership, MSHR quotas and pins are internal to the cache and are not
  observed by this testbench. Its read observer covers what reaches the port.
* There is no top-level test yet of a format change on a source shared by two
  running streams, of a missing SOF, or of a reserve handover between streams.
* The latency and throughput tests use 512x384 sources, so a mesh cell spans one
  to two bands instead of the six of the product's preview. Their figures are
  for these set-ups only.
