Mesh generator
--------------

The mesh generator computes, for every stream frame, the 33x17 vertices of the
mesh grid (see `Mesh grid`_) and keeps the most recent four vertex rows of each
stream in a ring that the coordinate unit and the planner read. Vertex rows are
generated one at a time, in order, as row jobs. A row job runs all 33 vertices
of the row through a short program on a column-serial vector engine: each
program step is applied to columns 0 to 32 in consecutive cycles, so 33
vertices are in flight in every step and the latency of the multipliers, the
reciprocal and the orientation queries is spread over the row. The engine has
three shared pipelined multipliers and one reciprocal unit, and keeps the
values of each vertex in small per-column RAMs between steps. The query times
and the row horizons have small multipliers of their own.

The row scheduler and the horizons are in ``kv_mesh_sched`` and the ring in
``kv_mesh_ring``. The engine (``kv_mesh_engine``) sequences the program and
holds the column registers, and passes dot steps to the shared multipliers
and the round stages (``kv_mesh_dot``) and query steps to the query time and
queue (``kv_mesh_query``). The per-row virtual camera of Late latch is built
in ``kv_mesh_camera``, and the row limit in ``kv_mesh_limit``.

Viewfinder lead
~~~~~~~~~~~~~~~

A PREVIEW stream must finish each band of 16 output rows soon after the
producer releases the last source row that the band needs. The band also needs
the vertex row at the bottom of its mesh cell, and with ``rs_en`` set, or
with ``ll_en`` set and ``eis_en`` clear (Late latch), that row is not started
before the gyro history reaches its horizon ``H(j)`` (see `Horizons`_). Firmware sets the stream's ``lead`` so that this wait is over
before the band's rows are released. The rule below covers the mesh only. How
fast the band then executes depends on the scheduler settings of the stream.

Band ``k`` covers output rows ``16k`` to ``16k + 15`` and needs vertex rows up
to ``j = floor((16k + 15) / cell_h) + 1``. The nominal row of that vertex row
lies at most ``D`` source rows below the last source row the band needs:

.. code-block:: text

   D = ceil(scale_y * dv) + 2 * margin_y + 1

``dv`` is the largest distance in output rows from the last row of a band down
to the vertex row below it, ``cell_h - 15`` when ``cell_h`` is a multiple of 16
and ``cell_h`` otherwise. One ``margin_y`` is part of the nominal row itself.
The other covers a correction that moves the crop up by the whole margin, which
moves the band's source rows up but leaves the horizon where it is. Roll and
the filter taps only move the band's last row down, so they are left out.

The lead must then be at least

.. code-block:: text

   lead >= D * line_time + group_delay + sample_period + A

in timebase ticks, where ``A`` is 4,000 cycles converted to ticks. The terms
are:

* ``D * line_time`` puts ``H(j)`` at or before the exposure midpoint of the
  band's last needed row, so no vertex row a band needs waits for gyro data of
  rows below that row.
* A sample stamped at or after ``H(j)`` is accepted at most
  ``group_delay + sample_period`` ticks after ``H(j)``, because the stamp is the
  acceptance time minus the group delay.
* ``A`` covers the ingress and the history commit (under 200 cycles), a row job
  of another stream already running and the row job itself, each at most
  about 1,775 cycles with ``rs_en`` set, also with a late-latch virtual camera
  of its own, and about 1,860 when the query port takes a request only every
  other cycle (see `Scheduling of row jobs`_ and Late latch).

With the rule met, the vertex row is stored before the band's last row reaches
its exposure midpoint, which is half an exposure before the producer can
release that row. The bound on ``A`` holds because a ready row of a following
PREVIEW stream is started ahead of every row of a bulk stream or of a frame
that re-reads its source, whatever their horizons (see `Scheduling of row
jobs`_), so it waits only for the row job in progress. Two following PREVIEW
streams are ordered by horizon between themselves, and the rule assumes one
per engine. The ring holds four vertex rows, so the bottom row of the next
cell is written while the current cell is still being read. The mesh testbench checks
the rule at the product load below, with the crop moved up by nearly the whole
margin and the give-up limit given below, so that no row may give up (test
``mesh_product_pace``).

The rule does not help when a cell spans only one or two bands and another
stream needs vertex rows as often. One row job per band of each stream then
keeps the single row engine busy. The preview's rows still go first, so the
engine paces the other stream instead, which can then fall behind its own
producer. The product's cells span six bands, and its bulk stream needs one
vertex row for about eight of its bands, so the engine is busy for under 2% of
the time.

Two other settings bound the wait for a vertex row:

* ``giveup_limit`` ends the wait when gyro data stops, and a band can then be
  late by up to the limit. It is shared by all streams and the smoother, so it
  must be longer than any wait while samples arrive, or rows give up and lose
  their rolling-shutter correction. The wait is counted in cycles, and with
  ``W`` the time from a sample to the next in the history (``sample_period``
  plus 200 cycles), the longest waits of a stream are:

  .. code-block:: text

     frame query   exposure / 2 - lead + group_delay + W
     vertex row 0  nominal(0) * line_time + W
     later rows    ceil(scale_y * cell_h) * line_time + W

  The frame query counts from the frame start, which is never before the SOF
  stamp. Row 0 counts from the acceptance of the frame orientation, which
  follows the frame query's horizon, and a later row from the storing of the
  row before it, which follows that row's horizon. So the lead drops out of the
  row waits. For the product the bulk stream sets the bound: its frame query
  waits up to 360,000 + 360,000 + 3,600 + 45,200 = 768,800 cycles, and rows 0
  and later of either stream up to 639,632 and 381,584. A limit of 1,000,000
  cycles (``0x0F_4240``) covers them.
* At the start of a frame, rows 0 and 1 are stored two row jobs (at most
  about 3,500 cycles) after the frame orientation is accepted. The lead puts the
  smoother's horizon (``time - lead``) in the past as well, so the smoother does
  not wait for gyro data either. A frame that starts at the source SOF releases
  the last row of its first band at least ``16 scale_y`` line times later
  (56,000 cycles for the product), so only bands whose rows were released
  before their frame began, which have no latency bound, can wait for rows 0
  and 1.

For the product's viewfinder (stream 1 of the firmware example in the register
map), the numbers are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - quantity
     - value
   * - ``cell_h``, ``dv``
     - 96, 81
   * - ``scale_y``, ``margin_y``
     - 1.51875, 129
   * - ``D``
     - 124 + 258 + 1 = 383 rows
   * - ``D * line_time``
     - 882,432 ticks
   * - ``group_delay``, ``sample_period``, ``A``
     - 3,600, 45,000 and 4,000 ticks
   * - least lead
     - 935,032 ticks
   * - programmed lead
     - 406 line times, 935,424 ticks (``0x000E_4600``), 2.60 ms

The price is rolling-shutter accuracy. Every query time is clamped to the
horizon, so a vertex whose source row ``y`` is exposed after ``H(j)`` takes the
orientation at ``H(j)``, which is ``lead - (nominal(j) - y) * line_time`` ticks
older than its own exposure. The frame query of the smoother is held the same
way. With the crop centered the lag is ``lead - margin_y * line_time`` (1.77 ms
for the product), and it never exceeds ``lead`` (2.60 ms). Every vertex row lags
by about the same time, so the skew between rows is still corrected, at the
rate seen one lag earlier. What the viewfinder gives up is the rotation during
the lag, ``fy * w * lag`` pixels for an angular rate ``w``. At ``fy`` = 3600
pixels and a lag of 1.77 ms this is 0.6 pixel at 0.1 rad/s of hand shake and
6.4 pixels in a 1 rad/s pan. A bulk stream with a negative lead gives up
nothing.

Vertex geometry
~~~~~~~~~~~~~~~

For vertex ``(i, j)`` of a stream, with ``u = i * cell_w`` and ``v = j * cell_h``,
the crop point and the virtual-camera direction are

.. code-block:: text

   xc = crop_x + scale_x * (u + 0.5) - 0.5
   yc = crop_y + scale_y * (v + 0.5) - 0.5
   d  = ((xc - cx) / fx, (yc - cy) / fy, 1)

The direction is rotated into the world by ``q_v`` and back into the source
camera by the measured orientation ``q_m``, and projected:

.. code-block:: text

   w  = R(q_v) d
   s  = R(q_m)^T w
   xs = fx * s.x / s.z + cx
   ys = fy * s.y / s.z + cy

``q_v`` is ``fo.q_virtual`` of the frame. How ``q_m`` is chosen is given under
`Rolling-shutter solve`_. The stored vertex is ``(xs, ys)`` rounded to the
nearest 1/256 pixel (ties toward plus infinity) in the 24-bit coordinate
format.

Every intrinsic comes from the frame record ``i_frame[n].src`` and every crop,
scale and size from the active stream bank ``i_stream_cfg[n]``. Both are read
while the frame's row jobs run, and the frame control keeps them constant for
the frame.

Rolling-shutter solve
~~~~~~~~~~~~~~~~~~~~~

With ``rs_en`` clear, ``q_m = fo.q_frame`` for every vertex of the frame and no
orientation query is made.

With ``rs_en`` set, every vertex is solved on its own:

1. Estimate 0 is ``(xs, ys)`` computed with ``q_m = fo.q_frame``.
2. Iterations ``k = 1`` and ``k = 2`` each take the previous estimate's
   ``ys`` as stored (8 fraction bits, after saturation), clamp it to the
   source, form the exposure-midpoint time of that row, query the orientation
   at that time and compute a new ``(xs, ys)`` with the answer as ``q_m``.
3. The vertex is estimate 2, so both of its coordinates come from the second
   query, and then goes through the row limit of `Row limit`_.

The row and time of an iteration are exact integer arithmetic on the raw
values:

.. code-block:: text

   row_q8 = clamp(ys_raw, 0, (height - 1) * 256)       8 fraction bits
   time   = sof_stamp + ((row_q8 * line_time) >> 8) + (exposure >> 1)

The query of vertex ``(i, j)`` carries ``time_stamp = time``, the source of the
frame, the horizon ``H(j)`` of its row (below), the row's ``give_up`` flag and
``tag = i``. The orientation unit clamps the time to the horizon. The
computation of ``w`` does not depend on ``q_m`` and is done once per vertex.

Row limit
~~~~~~~~~

The clamp of the path smoother and its rooms keep the source point of every
output pixel inside the source at estimate 0 (Orientation, Margin clamp and
Late latch). The rolling-shutter solve then adds the camera's turn during the
readout, which nothing before the row knows. A row with ``rs_en`` set is
therefore checked where it is built, and moved back only where the output
pixels it places would leave the source.

Each vertex row has a line of output pixels. For row ``j`` below 16 it is
output row ``j cell_h``, which the row places on its own. The configuration
check keeps ``out_h`` even and at least 256, so row 16 is the only vertex row
past the last output row. Its line is output row ``out_h - 1``, which lies
between row 15 as stored and row 16. Along a line the pixels lie between
vertex columns 0 and ``I = floor((out_w - 1) / cell_w) + 1``, and column
``I`` lies past the last output column. The line points are formed on each
axis from estimate 2 ``e(i)`` of the row (raw, 8 fraction bits, after the
lens step when the table is on), with the weights of Coordinate interpolation
for the last output column and row:

.. code-block:: text

   ax = out_w - 1 - (I - 1) cell_w        wx = (ax RX + 2^7) >> 8
   ay = out_h - 1 - 15 cell_h             wy = (ay RY + 2^7) >> 8

   row j < 16:   b(i) = 0                 w = 4096
   row 16:       b(i) = row 15 as stored  w = wy

   q(i) = 4096 b(i) + w (e(i) - b(i))                 i = 0 to I
   p(i) = 4096 q(i)                                   i = 0 to I - 1
   p(I) = (4096 - wx) q(I - 1) + wx q(I)

The points are exact integers in units of 2^-32 pixel, 49 bits signed. With
``ay`` at least 2, ``wy`` is at least 482. Every output pixel of the frame is,
before its final rounding, a mean with non-negative weights of points of one
line or of two neighbouring lines, because the weights ``wx`` and ``wy`` of a
cell grow with the position and end at the values above, and every chroma
position lies among the luma positions of its cell. The rounding
``(X + 2^23) >>> 24`` of Coordinate interpolation then gives a pixel inside the
source exactly when its value lies in ``[lo, hi]`` below, so a frame whose line
points all lie in that range places every output pixel inside the source.

On each axis, with ``lo = -128 * 2^24 - 2^23`` and ``hi = (256 size - 128) *
2^24 + 2^23 - 1`` for the source ``width`` or ``height`` as ``size``, ``m`` and
``M`` the least and the greatest line point, and ``K = 4096 w``, the row's
offset is

.. code-block:: text

   c = 0                          m >= lo and M <= hi
   c = ceil((lo - m) / K)         m < lo
   c = -ceil((M - hi) / K)        m >= lo and M > hi

A change of ``c`` in every ``e(i)`` moves every line point by ``c K``. The
offset is taken if ``m + c K >= lo``, ``M + c K <= hi`` and ``e(i) + c`` fits
the 24-bit format for every column ``i`` from 0 to ``I``. Then every vertex of
the row, all 33 columns, is stored as ``e(i) + c``, saturated to the format in
the columns past ``I``. Otherwise no offset brings the line inside, and every
vertex is stored with that coordinate clamped to ``[-128, 256 size - 128]``.
Row 15 as stored lies inside along its line, so either way the line points of
every row lie inside. ``c`` is below 2^23 in size, because the rows are checked
in order and row 15's line is inside when row 16 is checked.

A row whose line points lie inside is stored as the solve gives it. A still
camera without the lens table therefore gives the scaled crop with ``rs_en``
set as with it clear, because the crop rule keeps the outer pixel centers
``scale / 2`` inside the source. With the table a still row can be moved where
the curvature of the warp over one cell puts its line past an edge, and the
frame with ``rs_en`` clear is cut there by the resampler's edge instead. A row
whose readout turn does not fit is moved back as a whole, by the least offset
that brings its line inside, so its shape, the rolling-shutter skew included,
is kept. For row 16 the offset is ``1 / w`` of the pixels' shift, so a small
``wy`` gives a large offset of the vertices and a small one of the pixels. The
clamp does not keep the row's shape. It is reached only where the line is
wider than the source, for example with a marker (-32768, -32768) in a column
that pixels read, which is stored as (-0.5, -0.5). A marker is otherwise an
estimate like any other. With ``rs_en`` clear the vertex is estimate 0 and
nothing is checked.

Implementation
^^^^^^^^^^^^^^

The row limit is placed in ``kv_mesh_limit`` inside the engine. It forms
``RX``, ``RY``, ``wx`` and ``wy`` of the job's stream with a shift-and-subtract
sequence while the first steps run, and gathers the line's extremes from
estimate 2 as the last dot steps (or the lens step) of iteration 2 write it,
on small pipelined multipliers of its own for ``w (e(i) - b(i))`` and the
point at column ``I``. Row 15 of every stream is kept as stored in a RAM of
its own (4 x 33 words of 48 bits) for row 16. The offset of a row below 16
follows the extremes in a few cycles. That of row 16 is
``ceil(ceil((lo - m) / 4096) / wy)`` (or the same for ``M - hi``), from a
shift-and-subtract division with 24 quotient bits, one bit per cycle on each
axis. The engine waits for the offset and then runs the limit step, which
reads estimate 2 of each column, adds the offset or clamps the coordinate,
and stores the vertex in place of the last dot or lens step. A row below 16
waits for the last write of estimate 2 and a few cycles more, and row 16
takes about 25 cycles longer for the division (Cost and timing).

Horizons
~~~~~~~~

Each vertex row has a horizon that depends on the configuration and the frame
record alone. The nominal source row of vertex row ``j`` is the row of its crop
point plus the vertical margin, clamped to the source, and all of it is exact
integer arithmetic:

.. code-block:: text

   yc_q17 = crop_y * 2^9 + scale_y * (2 * j * cell_h + 1) - 2^16
   nominal(j) = clamp((yc_q17 >>> 17) + margin_y, 0, height - 1)
   H(j) = sof_stamp + nominal(j) * line_time + (exposure >> 1) - lead

``yc_q17`` is the crop-point row of the vertex row with 17 fraction bits, so
``>>> 17`` is its floor. ``lead`` is sign-extended and ``H(j)`` is taken modulo
2^64, except that a horizon whose subtraction borrows (the lead is larger than
the rest of the sum) is taken as zero. Such a horizon occurs with a timebase
that counts from zero with the engine, in a frame that starts within ``lead``
ticks of reset. A horizon of zero passes the test of `Scheduling of row jobs`_
at once, and the orientation unit clamps the row's query times to zero, so its
answers are the oldest quaternion with ``before_oldest`` set, or the identity
with ``after_newest`` set while the history is still empty. The horizon is
reported with every vertex of the row on the write interface, also when
``rs_en`` is clear.

Scheduling of row jobs
~~~~~~~~~~~~~~~~~~~~~~

Generation of a stream frame starts when the mesh generator accepts ``i_fo``
for that stream (``o_fo_ready`` is high whenever the block is out of reset).
Rows are generated in order 0 to 16. Row ``j`` of stream ``n`` is ready when all
of the following hold:

* the frame's ``fo`` has been accepted and rows ``0`` to ``j - 1`` are stored;
* ``j < i_mesh_free[n] + 4``, so its ring slot ``j mod 4`` is free;
* ``rs_en`` is clear, or ``i_newest_stamp[source] >= H(j)`` (unsigned) two
  cycles before (the stamp and the test are registered), or the row has been
  otherwise ready for ``giveup_limit`` cycles.

The row's queries carry ``give_up = 1`` exactly when the third condition was met
by the wait limit alone. The wait is counted per stream from the first cycle in
which the first two conditions hold.

When the engine is free it starts one ready row, chosen by these rules in
order:

1. Rows of streams whose class is ``CLASS_PREVIEW`` and whose frame follows
   its producer go ahead of all other rows.
2. Within each of these two groups, the lower horizon goes first (unsigned
   compare).
3. Among equal horizons, the lower stream number goes first.

A frame follows its producer unless its frame record has ``reread`` set,
that is unless its event took the last complete frame of its source (Frames,
Start-of-frame events). So a frame that starts at the source SOF, or a
triggered frame that took the frame being written, follows for its whole
length, also once the producer has released its last row. A frame that
re-reads the last complete frame never follows, even when its class is
PREVIEW, because all its rows are released from its start. Its horizons
without late latch have all passed and are the lowest, but by rule 1 its rows
wait for those of a following viewfinder. The rule is the one that Late latch
uses to choose the horizon, and it is fixed for the frame, so neither the
order nor a horizon changes in mid-frame. The class and ``reread`` are taken
from the cycle before the choice. The mesh testbench checks the order of stored rows
against these rules with a bulk stream, a re-reading PREVIEW stream and two
following PREVIEW streams (test ``mesh_row_order``).

A row job of one stream never waits for another stream's horizon, because
only ready rows are started. A following viewfinder needs 17 row jobs a
frame, which at the product load is a small share of the engine (see
`Viewfinder lead`_).

A row job takes at most about 1,660 cycles plus the query latency twice when
``rs_en`` is set, and about 800 cycles otherwise.

Write interface and ring
~~~~~~~~~~~~~~~~~~~~~~~~

Each vertex is written into ring slot ``j mod 4`` of its stream and, in the
same cycle, shown on ``o_mesh_wr_valid`` with ``o_mesh_wr``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - value
   * - ``stream``
     - stream number
   * - ``frame_id``
     - ``i_frame[n].frame_id`` when the frame's ``fo`` was accepted
   * - ``vrow``, ``vcol``
     - ``j`` and ``i``
   * - ``vtx``
     - the stored coordinates
   * - ``horizon``
     - ``H(j)``, or ``H_ll(j)`` of Late latch below when the stream's
       ``ll_en`` is set

The 33 vertices of a row are written in column order. ``o_mesh_rows[n]`` counts
the vertex rows of the current frame that are stored. It is zeroed in the cycle
after ``i_frame_start[n]`` and increases by one in the cycle after column 32 of
a row is written, so a row is never counted before all its vertices can be read.

Read ports A and B are identical. A request ``i_rd?_valid`` with
``i_rd?_stream`` and ``i_rd?_col`` in cycle ``c`` gives, in cycle
``c + MESH_RD_LAT``, the vertex of that column in each of the four ring slots
of the stream on ``o_rd?_data[slot]``. Both ports accept a request every cycle.
A slot that holds no stored row of the current frame returns an older value,
and the output in a cycle without a request is not specified. A read in the
same cycle as the write of that vertex returns the old value.

``i_stream_drop[n]`` stops stream ``n``. A row job of that stream in progress
writes nothing from the cycle after the drop on, no further rows are started,
and ``o_mesh_rows[n]`` keeps its value until the next ``i_frame_start[n]``. A
drop that lands while a row is being written therefore cuts the row after the
columns written up to and including the drop cycle, and that row is never
counted, even when its last column is written in the drop cycle. A frame
orientation of stream ``n`` accepted in the cycle of ``i_stream_drop[n]`` is
discarded and starts no rows. ``i_frame_start[n]`` also cancels any row job of
the previous frame still running, from the next cycle on. The withdraw is taken
from a register so that no path runs from ``i_frame_start`` or
``i_stream_drop`` to ``o_mesh_wr_valid``. The scheduler begins a frame only
once the previous frame of the stream is complete, or 64 cycles or more after
its drop, so no vertex of an earlier frame is written in the cycle of
``i_frame_start[n]``. Reset clears every count and stops all generation, and
the ring contents are not reset.

Late latch
~~~~~~~~~~

With ``ll_en`` set in the stream's active bank, each vertex row is built for
the time at which the display scans it out. Firmware gives that time by the
scan-out of vertex row 0, ``ll_offset`` ticks after the frame's event stamp,
and ``ll_step`` ticks per vertex row:

.. code-block:: text

   t_scan(j) = event_stamp + ll_offset + j * ll_step
   H_ll(j)   = min(H(j), t_scan(j) - ll_lead)     frame follows its producer
   H_ll(j)   = t_scan(j) - ll_lead                frame re-reads a complete frame

in 64-bit unsigned arithmetic, with ``ll_lead`` sign-extended, ``H(j)`` of
`Horizons`_ (including ``lens_row_pad`` when the table is on) and an unsigned
minimum. A scan-out term whose ``ll_lead`` is larger than ``event_stamp +
ll_offset + j * ll_step`` is taken as zero, as ``H(j)`` is. Because the
late-latch test below is strict, a row with a horizon of zero waits for the
first entry stamped after zero. A frame re-reads a complete frame when its
event took the last complete frame of its source (Frames, Start-of-frame
events), and follows its producer otherwise. ``H_ll(j)`` takes the place of
``H(j)`` for the row everywhere: it is the horizon of every query of the row, it orders the row
among the ready rows, and it is shown on the write interface.

For a viewfinder that follows its producer ``H_ll(j)`` is never later than
``H(j)``, so a row that meets the viewfinder lead rule still does, ``H(j)``
usually binds, and late latch then extrapolates where the stream held before.
A re-read frame takes the second form because every ``H(j)`` of a complete
frame lies in the past at its event, and the minimum would build all 17 rows
at the frame begin with spans of 8 to 12 M ticks, far past any span limit.
With the scan-out term alone each row waits until its scan-out is ``ll_lead``
ticks away, and the frame's execution follows the display.

The display scans cell row ``j - 1`` out from ``t_scan(j - 1)``, and its
bands need vertex row ``j``, whose horizon is ``t_scan(j) - ll_lead``. Such a
stream is written ahead of its scan-out only if ``ll_lead`` is at least
``ll_step`` plus ``W`` of `Viewfinder lead`_ (a sample stamped after the
horizon arrives up to ``group_delay + sample_period`` ticks after it) plus the
time to build row ``j`` and execute the bands of the cell row. The engine
does not check this.

A late-latch row has queries when ``rs_en`` is set or ``eis_en`` is clear.
Such a row is ready, in place of the third condition of `Scheduling of row
jobs`_, when ``i_newest_stamp[source] > H_ll(j)`` (unsigned, strictly, two
cycles before) or when it has been otherwise ready for ``giveup_limit``
cycles, and ``give_up`` is set as there. A row without queries waits for no
gyro data. Every query of a late-latch row carries ``horizon = H_ll(j)``,
``extrapolate`` set and ``span_limit = ll_span``, so the rolling-shutter
queries of `Rolling-shutter solve`_ are extrapolated from ``H_ll(j)`` where
their exposure time lies past it. The solve itself is unchanged.

Per-row virtual camera
^^^^^^^^^^^^^^^^^^^^^^

With ``eis_en`` set, ``fo.q_virtual`` serves every row as before, so the
smoothed path is not shaken again within the frame. With ``eis_en`` clear,
each row has its own virtual orientation, the one predicted at its scan-out
and limited to the row budget around row 0. The row first queries the
orientation at ``t_scan(j)`` (``tag`` = 33), and with its answer ``q_sj``:

.. code-block:: text

   r     = round30(fo.q_scan* (x) q_sj)        negated if r.w < 0
   B     = fo.row_budget * 2^10                Q2.30
   r'    = (max(r.w, 63/64), clamp(r.x, -B, B), clamp(r.y, -B, B), clamp(r.z, -B, B))
   r''   = newton(r')
   q_vj  = newton(round30(fo.q_virtual (x) r''))

where ``newton(p) = round30(p * g)`` with ``g`` from ``|p|^2`` as in
Orientation, Integration. ``r`` is the turn of the predicted camera from the
scan-out of row 0 to that of row ``j``, and it is applied on top of the
virtual camera of row 0, clamped or not. ``q_vj`` takes the place of
``fo.q_virtual`` in `Vertex geometry`_ for every vertex of the row. A row in
which any component of ``r`` was clamped pulses ``o_budget_event[n]`` once,
and the registers count it in ``STM_BUDGET_COUNT``. A component is clamped
when its size is above ``B``, and the floor on ``r.w`` alone is no clamp. With
a row budget of zero every row whose turn has a nonzero component pulses.

``fo.row_budget`` is the frame's row budget of Orientation, Late latch, at most
``ll_budget`` and lowered by the smoother where the margin cannot hold the
turn. A row whose turn stays within it on every axis has ``r.w`` above
``sqrt(1 - 3 (2^-4)^2)``, more than 63/64, so the floor on ``r.w`` changes only
a row that is clamped. There it bounds the turn: without it a row turned by
nearly half a turn would keep a tiny ``r.w`` and its clamped components would
normalize to nearly half a turn again. With the floor the turn of ``r''`` is
at most ``phi = 2 asin(sqrt(3) b / (63/64))`` for ``b = fo.row_budget / 2^20``,
below ``113/32 b`` for every 16-bit budget. The smoother keeps room for that
turn in the margin, so estimate 0 of every vertex of the row stays inside the
source.

Cost and timing
^^^^^^^^^^^^^^^

A row with its own virtual camera adds one query and one rotation build to
the row job. Every query takes ``Q_LAT`` = 56 cycles, 24 more than the lookup
and nlerp alone, so a row job with ``rs_en`` set takes about 50 cycles more
whether or not late latch is on, against a consumer that needs about 50,000
cycles per cell row. By this estimate a row job with ``rs_en`` set takes up
to about 1,775 cycles, also with a virtual camera of its own, because the
camera is built while the engine runs its first steps (Implementation below).
With ``Q_LAT`` = 56 and a query port that is always ready, the mesh testbench
measures 1,747 cycles for a row job below row 16 and 1,772 for row 16, with or
without a camera, the row limit included, and 1,859 and 1,884 with the lens
table. With the port ready half the time it measures up to 1,846 cycles
without a camera, 1,855 with one and 1,959 with the table. These are the tests
``mesh_accuracy``, ``mesh_ll_accuracy`` and ``mesh_lens_accuracy`` run with
``+orient_lat=56`` and ``+ready_percent=100`` or ``50``. ``A`` of the
viewfinder lead rule covers them (6,000 cycles with the lens table), and the
pacing tests fail a row job longer than 1,900 cycles (2,900 with the table). The
latency is the same with ``ll_en`` clear, so the values, not the cycles, are
those of the engine without late latch. The waits of `Viewfinder lead`_ gain these terms with late latch:

.. code-block:: text

   frame query   ll_offset - ll_lead + W     from the event, when t_scan0 - ll_lead binds
   later rows    ll_step + W                 when t_scan(j) - ll_lead binds

so ``giveup_limit`` must also cover them. For a re-reading stream whose row 0
is scanned out a display frame after its trigger, that is millions of
cycles, far above the 1,000,000 of the firmware example.

With ``ll_en`` clear, no request has ``extrapolate`` set, every horizon is
``H(j)``, and every vertex and horizon is the same as without late latch.

The reference model computes ``t_scan``, ``H_ll``, the extrapolation and the
row's virtual camera in double precision with the formulas above, replays each
row with the horizon shown on the write interface, and holds the vertex limit
of Accuracy below (1/16 pixel).

Implementation
^^^^^^^^^^^^^^

The horizon pipeline of ``kv_mesh_sched`` forms ``t_scan(j)`` and
``t_scan(j) - ll_lead`` beside ``H(j)``, with a small multiplier of its own
for ``j * ll_step``, and chooses ``H_ll(j)`` in one more stage. The row keeps
``t_scan(j)`` with its horizon for the scan-out query.

The row camera is built by ``kv_mesh_camera`` on one pipelined multiplier of
its own. The scan-out query is queued when the row job starts, ahead of any
vertex query, and its answer starts the camera, which runs the two Hamilton
products, the clamp and the two Newton steps as 48 products with exact
accumulation, while the engine runs the first six program steps (about 200
cycles). The engine waits before the rotation by ``q_v`` only if the camera
is not done by then, so a row with a camera of its own costs about the same
cycles as one without. The answer with tag 33 goes to the camera and not to
the column registers. ``o_budget_event[n]`` is registered, and a row that a
drop or frame start cuts before its camera is done counts no event.

At the product load of the pacing test, with late latch on the viewfinder,
stabilization off, the display timing of the 120 Hz tests and the source
horizons binding, the engine is busy 0.87% of the frame, the same as without
late latch (``mesh_ll_product_pace`` and ``mesh_product_pace``).

The mesh testbench covers late latch with these tests:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - checks
   * - ``mesh_ll_horizon``
     - ``H_ll(j)`` on the write interface and in every query, with either
       term binding in a following frame, and the scan-out term alone in a
       re-read frame whose source term is earlier
   * - ``mesh_ll_stamp``
     - the newest stamp held exactly on each row's horizon starts no row and
       no query, the vertices equal those of the same frame with every stamp
       in the past, and without late latch a stamp on the horizon is enough
   * - ``mesh_ll_extrapolate``
     - rolling-shutter queries extrapolated past the horizon, inside and at
       the span limit
   * - ``mesh_ll_camera``
     - the per-row camera with stabilization off, with and without
       rolling-shutter correction, the scan-out query of every row and one
       ``o_budget_event`` for every clamped row
   * - ``mesh_ll_camera_sign``
     - the per-row camera with ``fo.q_scan`` given with the opposite sign, so
       that every row's turn is negated
   * - ``mesh_ll_camera_wait``
     - a query port that takes a request in about one cycle of fifty, so that
       the engine waits for the row camera before the rotation
   * - ``mesh_ll_no_query``
     - a late-latch row without queries neither queries nor waits
   * - ``mesh_ll_accuracy``
     - random late-latch frames of every kind on four streams against the
       double-precision solve
   * - ``mesh_ll_product_pace``
     - the viewfinder lead rule and the busy fraction at the product load

The testbench's orientation responder turns each source at a constant rate,
so an extrapolated answer is the orientation at the horizon plus the span. It
answers a request with ``extrapolate`` set as held, not extrapolated, when the
newest stamp at acceptance is not past the horizon, as the orientation unit
does.

Lens distortion correction
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each source can carry a mesh offset table that maps the undistorted image of
the vertex geometry onto the distorted sensor image. With ``lens_en`` set in
the frame record's source settings, the mesh generator maps every vertex as
in `Vertex geometry`_, and then adds to it the offset interpolated from the
table at that position. With ``lens_en`` clear, or a table of zeros, every
vertex and horizon is exactly what it is without the table.

The table is a grid of 33x17 points ``P(a, b)``, ``a`` = 0 to 32 across and
``b`` = 0 to 16 down, each an offset ``(dx, dy)`` in signed Q10.5 pixels
(range -1024 to 1023.97, step 1/32 pixel). Point ``(a, b)`` is word
``33 b + a`` of the table. The grid spans the source through two scales of the
source bank, ``lens_scale_x`` and ``lens_scale_y``, in grid cells per source
pixel (unsigned Q0.24). Grid point ``(a, b)`` lies at source position
``(a / kx - 0.5, b / ky - 0.5)`` with ``kx = lens_scale_x / 2^24`` and
``ky = lens_scale_y / 2^24``. Firmware sets ``lens_scale_x =
floor(2^24 * 32 / width)`` and ``lens_scale_y = floor(2^24 * 16 / height)``,
so the grid reaches at least to the far edges of the source.

Interpolation
^^^^^^^^^^^^^

For an undistorted position with raw Q16.8 coordinates ``xu`` and ``yu`` the
offset is exact integer arithmetic:

.. code-block:: text

   tx = clamp((xu + 128) * lens_scale_x, 0, 32 * 2^32)     Q.32 grid cells
   ty = clamp((yu + 128) * lens_scale_y, 0, 16 * 2^32)
   a  = min(tx >> 32, 31)            b = min(ty >> 32, 15)
   u  = (tx - a * 2^32) >> 16        v = (ty - b * 2^32) >> 16    0 to 65536
   h0 = (P(a, b).c * 2^16 + u * (P(a+1, b).c - P(a, b).c)) >>> 5
   h1 = (P(a, b+1).c * 2^16 + u * (P(a+1, b+1).c - P(a, b+1).c)) >>> 5
   o  = h0 * 2^16 + v * (h1 - h0)
   off.c = (o + 2^23) >>> 24         Q16.8

for each component ``c`` of ``dx`` and ``dy``. ``h0`` and ``h1`` are Q.16
pixels and ``o`` is Q.32 pixels. A position outside the grid takes the
offset at the nearest point of the grid's edge, because ``tx`` and ``ty`` are
clamped. At a grid point the offset is the table entry exactly.

The distorted position is ``(sat(xu + off.dx), sat(yu + off.dy))``, where
``sat`` saturates to the 24-bit vertex range. An undistorted vertex at
(-32768, -32768), the marker of a direction behind the source (see `Number
formats and saturation`_), stays the marker.

With ``rs_en`` clear, the stored vertex is the distorted position of the
vertex computed with ``q_m = fo.q_frame``. With ``rs_en`` set, every estimate
of the solve is distorted: estimate 0 and each iteration compute ``(xu, yu)``
with their ``q_m`` and then add the offset at ``(xu, yu)``, and iterations 1
and 2 take the row ``row_q8`` from the previous estimate's distorted ``ys``.
The stored vertex is the distorted estimate 2.

Horizons with the table
^^^^^^^^^^^^^^^^^^^^^^^

The table moves source rows, so with ``lens_en`` set the nominal row of a
vertex row adds the source bank's ``lens_row_pad``:

.. code-block:: text

   nominal(j) = clamp((yc_q17 >>> 17) + margin_y + lens_row_pad, 0, height - 1)

Firmware sets ``lens_row_pad`` to at least the largest downward offset of the
table, ``ceil(max(dy) / 32)`` rows. With ``lens_en`` set a row job takes up to
1,000 cycles more than without, for the table reads and the interpolation of
three estimates per vertex, so ``A`` of the viewfinder lead rule becomes 6,000
cycles. A smaller value never reads an unreleased
row, because the producer gate works on the planned footprint, but the queries
of rows that the table moves further down are then clamped to an earlier
horizon. The viewfinder lead rule of `Viewfinder lead`_ adds ``lens_row_pad``
to ``D``.

Table banks
^^^^^^^^^^^

Each source has three table banks in the mesh generator. Firmware writes a
table over APB into the source's shadow table bank (see Lens tables in
Registers). A commit that copies the source makes that bank the source's
pending table if it was written since it became the shadow bank, and the
pending table becomes active at the source's next SOF, with the rest of the
source bank. Every source frame record therefore names the table that was
active at its SOF (``lens_bank`` of the source settings), and every stream
frame reads the table of the source frame it takes. A preview that re-reads a
complete frame, or a bulk frame that runs behind, keeps using the older table.

A table bank is held while it is the shadow bank, the pending table or the
active table of its source, or while a source frame record, a waiting
start-of-frame event or a running stream frame names it. The scheduler reports
the banks that records, events and frames name on ``o_lens_held[s]``, one bit
per bank, and only a bank that is held by nothing becomes the next shadow
bank. A bank that a frame still reads is therefore never rewritten, and a new
table waits until a bank is free. With the three banks, firmware can write a
new table in every source frame as long as no stream runs more than one frame
behind its source.

While the source bank has ``lens_en`` set, the table's stretch and its effect
on the crop are part of the configuration check (see Frames, Configuration
check), of the footprint bound (Cache, Footprint bound) and of the smoother's
margin use (Orientation, Path smoother). The configuration check reads the
table through a read port of its own, so it never waits for a row job.

Table storage and the lens step
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each of the six table banks is a set of RAMs of its own. Four single-port
RAMs hold the grid points by the parity of their column and row (153, 152,
136 and 135 words), so the four corners of any cell are read in one cycle,
and a fifth holds the whole table for the check port. The bank that firmware
writes is the shadow bank, which no frame reads, so a table word never waits
for a row job and ``LENS_DATA`` takes no wait state in this design. A write
into a bank that a frame reads would take the RAM in that cycle and corrupt
the read. The held bits of the scheduler exclude it, and an assertion in the
table flags it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - port
     - use
   * - ``i_lens_wr_valid``, ``i_lens_wr``
     - table word from the register block: source, bank, index and word, one
       cycle after the access phase that wrote it
   * - ``i_lens_chk_valid``, ``i_lens_chk``
     - read of the check: source, bank and index, one request per cycle
   * - ``o_lens_chk_data``
     - the word, ``LENS_RD_LAT`` = 2 cycles after its request

With ``lens_en`` set in the frame record, every estimate of a row job ends
with a lens step. The step reads the estimate's rounded vertex from the
column registers, interpolates the offset in a pipeline of its own (two
multipliers for the grid position, four for the two rows and two for the
column, 21 cycles from issue to write) and writes the distorted vertex back
over the undistorted one. The next iteration's query therefore takes the
distorted row, and the last lens step stores the vertex in the ring instead
of the last dot step. Each lens step adds 33 cycles to a row job, three per
job with ``rs_en`` set. At the product load of the pacing test the engine is
busy 0.93% of the frame with a barrel table and 0.87% without
(``mesh_lens_product_pace`` and ``mesh_product_pace`` in ``make test``).

Accuracy with the table
^^^^^^^^^^^^^^^^^^^^^^^

The reference model interpolates the table bilinearly in double precision at
its own undistorted position, with the grid given by the two scales, and adds
the offset in double precision. Every vertex is within 1/16 pixel of that
solve on each axis. The integer interpolation adds less than 2^-15 of the
largest difference between neighbouring grid points to the error of
`Accuracy`_, which is under 1/32 pixel for neighbours that differ by up to
1,024 pixels, the most that the configuration check allows.

Number formats and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine works in 32-bit two's complement with fixed binary points:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - value
     - format
     - note
   * - crop point offsets ``xc - cx``
     - Q15.17
     - exact, below 16,384 in size
   * - ``d``, ``w``, ``s``
     - Q4.28
     - below ``sqrt(33)`` (5.75) in size on each axis
   * - ``h = u x v`` of each rotation (below)
     - Q4.28
     - below ``sqrt(33)`` in size on each axis
   * - ``s.x / s.z``, ``s.y / s.z``
     - Q8.24
     - below ``16 sqrt(33)`` (92) in size while ``s.z`` is at least 1/16
   * - quaternions
     - Q2.30
     - as received
   * - vertex
     - Q16.8 (24 bits)
     - rounded, saturated

Each rotation of a vector ``v`` by a quaternion ``(q.w, u)`` is computed as
``v + 2 q.w h + 2 u x h`` with ``h = u x v``, and the engine holds ``h``, not
``2 h``. With ``|d.x|`` and ``|d.y|`` below 4 and ``d.z = 1``, ``|d|`` is below
``sqrt(33)``, every rotation keeps that length, and ``|h| <= |u| |v|`` keeps
``h`` below it as well for any unit quaternion, also at a half turn, where
``2 h`` reaches 11.5. The quotients take the range that the marker threshold
leaves: with ``s.z`` at least 1/16, ``|s.x| / s.z`` and ``|s.y| / s.z`` are
below ``16 |s|``, that is below 92, so a direction up to the threshold, about
89 degrees off the source axis at the crop corners of the widest field of view,
is projected without saturation. The vertex is then ``fx (s.x / s.z) + cx``
and ``fy (s.y / s.z) + cy``.

Every product is truncated to the working format and every sum saturates at
the 32-bit range. Within the ranges below no value of the table saturates
before the vertex. The configuration must keep ``|xc - cx| < 4 fx`` and
``|yc - cy| < 4 fy`` at every vertex (a field of view below 152 degrees); outside
that range the vertices are not specified. The engine also needs ``fx`` and
``fy`` below 32768 pixels, ``|xc - cx|`` and ``|yc - cy|`` below 16,383 pixels
at every vertex (a principal point inside the source keeps them below 8,256),
and ``line_time`` below 2^31 ticks. A projected coordinate outside the
24-bit range saturates to -32768 or 32768 - 1/256. A direction with ``s.z``
below 1/16 (at least 86 degrees off the source axis) gives the vertex
(-32768, -32768). The planner and the resampler treat such vertices as points
outside the source.

Reciprocal unit
~~~~~~~~~~~~~~~

``kv_recip`` is shared with the orientation unit. It takes an unsigned 32-bit
``x`` and returns ``o_mant`` (unsigned Q1.31) and ``o_exp`` with
``1 / x = o_mant * 2^-o_exp``, ``o_exp = floor(log2 x)`` and ``o_mant`` between
0.5 and 1. It accepts one operand per cycle and answers 22 cycles later. A
256-entry table indexed by the eight bits after the leading one seeds two
Newton steps ``y <- y (2 - x y)`` in Q2.30. The relative error
``|o_mant * 2^-o_exp * x - 1|`` is below 2^-28, and the result never exceeds
the true reciprocal by more than that. ``x = 0`` sets ``o_zero`` and returns
the result for ``x = 1``.

Accuracy
~~~~~~~~

Against a double-precision solve of the same formulas, with the same ``fo``
orientations and the same query answers, every vertex is within 1/16 pixel on
each axis, for every direction short of the marker threshold, any
orientations and every focal length below the limit of `Number formats and
saturation`_. The fixed-point errors are:

* the truncations of the Q4.28 direction and of its two rotations, a few
  units of 2^-28 on each axis of ``s``;
* the reciprocal, below 2^-28 relative;
* the truncation of the Q8.24 quotients, below ``fx 2^-24``, which is under
  1/512 pixel at the largest focal length;
* the final rounding, 1/512 pixel.

The quotient divides the errors of ``s`` by ``s.z``, so they grow up to
sixteen times towards the marker threshold, in proportion to the focal length
and, for the error of ``s.z``, to the distance of the coordinate from the
principal point. The worst vertices therefore have focal lengths near 32,768
pixels, ``s.z`` just above 1/16 and a coordinate near the edge of the 24-bit
range. A bit-exact model of the program (``dv/unit/mesh/projection_sweep.py``,
checked against the engine vertex by vertex) gives at most 0.022 pixel over 8
million such vertices with random orientations (focal lengths 30,000 to
32,768 pixels, ``s.z`` within 0.2% of 1/16 for most of them, the coordinate
anywhere in the range), and a search for larger errors from the worst of them
found at most 0.027 pixel. The program with the Q4.28 quotient and ``2 h``
held gave at most 0.015 pixel on 2 million of these vertices, where its
quotients stay below 8. With the turns of
stabilization, up to the margin angle, the error stays near the final rounding
(0.0027 pixel in ``mesh_accuracy``, at focal lengths up to about 10,000
pixels). With the lens table, the interpolation adds less than
1/32 pixel (`Accuracy with the table`_), so the sum stays within 1/16.
A row that the row limit moves takes its offset from its extreme line point,
whose error is that of the vertices it is formed from, plus the rounding up of
the offset by less than 1/256 pixel. Against a model that forms the offset
from its own estimates 2 and, for row 16, from row 15 as the engine stores it,
every vertex of a row with ``rs_en`` set is therefore within 33/256 pixel.
Where the line of a row is wider than the source by less than 1/8 pixel, or
narrower by less, the engine and such a model can take different branches
(offset or clamp), and the bound does not hold.

With ``rs_en`` set, a double-precision model that forms the query time from its own
``ys`` can see a different row only through the rounding of ``ys``, which changes the
time by less than one line time in 256.

The mesh testbench measures the worst vertex error over random orientations
up to the margin limit, roll up to 3 degrees and scales from 0.25 to 2.0 and
prints it (test ``mesh_accuracy``). Test ``mesh_steep`` turns the camera up to
the marker threshold: the case of a 512-pixel-wide source with ``fx`` = 26 and
a 200-pixel crop turned 8 degrees, whose crop edge looks 83.4 degrees off the
axis with ``s.x / s.z`` about 8.6, yaws and pitches to between 90% and 99.99%
of the turn at which the crop edge reaches the threshold, focal lengths of
16,384 to 32,767 pixels turned about 86 degrees, so that rows and columns lie
on both sides of the threshold, and a source turned half a turn, where ``2 h``
exceeds 8 at the crop corners.
