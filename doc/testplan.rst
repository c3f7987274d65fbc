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

The random tests run all four streams at once, two on each source.

Product load
------------

These tests program the sizes and line time of the product: source 0 at
4608x2592 P010 with a line time of 2,304 cycles (one SOF every 6,000,000
cycles), stream 1 as a 2048x1536 PREVIEW viewfinder on the 120 Hz trigger and
stream 2 as 3840x2160 BULK recording, both bicubic with stabilization and
rolling-shutter correction on. The timebase counts the clock, the gyro runs at
8 kHz with hand shake from a million cycles before the first SOF, and the AXI
memory answers reads in 200 +/- 50 cycles with random backpressure on every
channel. Stream 1 has the horizon lead of the mesh rule for a viewfinder. The frames come from the recipe
``product_p010_4608`` (three buffers of 36 MB), which ``make product``
renders. Output buffers are not prefilled; every byte of a checked band must
be written exactly once instead.

At these sizes the scoreboard checks each output band as soon as
``o_written_rows`` covers it: every luma and chroma sample against the pixel
model fed with the design's vertices, and every byte written exactly once. A
band of the preview is timed as the interface specification defines the
preview latency: from the release of its last needed source row when that row
is released after the frame began and after every earlier band was written,
and otherwise from the frame start, with no bound. The ``preview_latency``
tests of ``make test`` keep their own rule, which bounds every band released
after the frame began.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - test
     - where
     - what it runs
   * - ``product_example``
     - ``make product``
     - The worked example of the register specification, written register by
       register through the register layer and compared word for word with
       the specification's tables, ``kv_commit(0b0110)``, ``IRQ_ENABLE``
       ``0x66``, and ``kv_status`` of both streams at the end. Stream 2 takes
       the first SOF and stream 1 the first trigger, placed after row 1,300 of
       that frame so it takes the frame being written. Both frames are run
       whole (about 7 million cycles) and checked band by band;
       ``+product_bands=N`` stops after N bands of each. It reports the
       preview band times of the first frame (worst of each mesh cell) and the
       output of both streams during each frame, without a bound.
   * - ``product_latency``
     - ``make product``
     - Source 0 first writes one frame with no stream running. Stream 2 then
       reads that complete frame (external trigger with ``trig_rows`` above
       the height, so it always takes the last complete frame), which keeps it
       backlogged: all of its rows are released and all of its horizons have
       passed. Stream 1 takes the next frame at its trigger two rows after the
       SOF (``trig_rows`` 0), with the horizon lead of the mesh rule, so every
       band is timed from a row release. The camera rolls 3 degrees over each
       of the two frames. The test checks the first 18 preview bands (three
       mesh cells) against 11,000 cycles and reports the aggregate output
       from the preview frame start to its 18th band, while both streams run.
       With ``+whole_frames``, as ``make product`` runs it, both frames go
       to the end, every band is checked against 11,000 cycles, and the
       output of both streams over the whole bulk frame (its start to its
       last write response) is checked against 3.4 pixels per cycle. The
       preview follows the producer, so the bulk frame sets that window.
   * - ``irq_clear_race``
     - ``make test``
     - IMU gaps with ``IRQ_ENABLE`` set for them. The first gap gives the
       latency from the acceptance of the sample after a gap to the gap
       event. The W1C writes of ``imu_gap`` at the next five gaps are placed
       so that their access phase is the cycle of the event, and the bit must
       stay set with ``o_irq`` high. A plain clear follows each.

``make product`` runs the two product tests one after the other, about an hour
in all on a loaded machine. ``+preview_depth=N`` deepens the preview's token
bucket in ``product_latency`` for diagnosis only.

A bulk stream on the SOF of the source it reads, as in the worked example,
cannot be backlogged: its blocks wait for the producer, and with its negative
lead its vertex rows wait for gyro data 1 ms past each row. Over a frame it
asks for about 1.38 pixels per cycle. ``product_latency`` therefore lets the
bulk stream read a complete frame, which is the heaviest load it can put on
the execute path next to the preview.

The ``throughput`` test of ``make test`` counts output over whole frames. The
window runs from the start of frame 1 of the earlier stream to the last write
response of the last counted frame (frames 1 to 3 of both streams), and every
byte written by either stream inside it counts. Both streams stay busy, because
together they ask for about 4 pixels per cycle and their next SOF event is
always waiting.

Register and interrupt checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In every top-level test the scoreboard follows the register block's event
inputs (``frame_done``, ``frame_dropped`` with its code, ``frame_skipped``,
the clamp, gap, early and late query events), the W1C writes of
``IRQ_STATUS`` and the writes of ``IRQ_ENABLE`` with their byte strobes. It
predicts ``IRQ_STATUS`` and the counters cycle by cycle, with an event and a
clear of the same bit in one cycle leaving the bit set, and compares ``o_irq``
with the OR of the enabled status bits of the previous cycle in every cycle.
Every read of ``IRQ_STATUS``, ``IRQ_ENABLE``, the global counters and the
stream status registers is compared with the prediction for its setup-phase
cycle (the ``state`` field is not predicted). Every test ends by reading the
status of all four streams and the global registers, and by matching the
``frame_done`` events of each stream with the frames whose written rows
reached their height at the port.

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
* W1C of an interrupt status bit in the cycle its event sets it, ``o_irq``
  with and without the matching enable
* product-size frames: preview bands timed from a row release and from the
  frame start, bulk stream reading a complete frame and the frame being
  written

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
