Orientation
-----------

The orientation path has three units. The IMU ingress takes gyro samples from
the AXI4-Stream port, stamps them, removes bias and group delay and rotates each
sample into the camera frame of both sources. The integrator keeps one
quaternion per source, a 512-entry history of it and a query port that answers
the orientation at any time inside the history. The smoother runs once per
stream frame and produces the virtual camera orientation that the mesh
generator warps to.

The ingress is ``kv_imu_ingress``. In the integrator, ``kv_orient_integ``
advances the quaternions, ``kv_orient`` keeps the history and the query port,
``kv_orient_search`` finds the bracketing pair of a query and
``kv_orient_nlerp`` interpolates it. The smoother is ``kv_smoother`` with its
arithmetic in ``kv_smoother_calc`` and the normalization datapath of that
arithmetic in ``kv_smoother_norm``.

All arithmetic of the ingress and the integrator is integer and is given below
bit for bit. The reference model may compute it in real arithmetic instead and
compare within the tolerances given in `Accuracy`_. In the formulas, ``>>>`` is
an arithmetic (floor) shift and ``sat_n(v)`` clamps ``v`` to the signed
``n``-bit range. Rounding is to nearest with ties toward plus infinity
(add half, then shift).

Sample payload
~~~~~~~~~~~~~~

One beat of ``i_imu_tdata`` is one gyro sample.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - bits
     - field
   * - 31:0
     - ``raw[0]``, rate about the IMU x axis, signed, rad/s with 20 fraction bits
   * - 63:32
     - ``raw[1]``, rate about the IMU y axis, same format
   * - 95:64
     - ``raw[2]``, rate about the IMU z axis, same format
   * - 111:96
     - ``count``, sample counter, incremented by one per sample (mod 2^16)
   * - 127:112
     - reserved, ignored

IMU ingress
~~~~~~~~~~~

``o_imu_tready`` is high whenever the four-entry input FIFO has room, except
while the ingress's own reset is asserted and in the first cycle after it, so
at the top level it is first high in the cycle that follows E2 (see Reset). A
beat is accepted in every cycle in which ``i_imu_tvalid`` and ``o_imu_tready``
are both high, and the ingress records ``i_timebase`` of that cycle with it.

Samples leave the FIFO in order, at most one every 128 cycles. For each one the
ingress computes

.. code-block:: text

   stamp   = i_timebase at acceptance - group_delay
   d[i]    = sat32(raw[i] - bias[i])                          i = 0..2
   rate[s][r] = sat32((sum_c mount[s][3r + c] * d[c] + 2^15) >>> 16)

with ``mount`` in Q2.16, so ``rate`` has 20 fraction bits again. The settings
are read when the sample leaves the FIFO.

A sample accepted while ``i_timebase`` is below ``group_delay`` (unsigned)
cannot be placed in time and is discarded, so the first sample passed on after
reset is the first that can be placed. A timebase that counts from zero with
the engine therefore loses the samples of its first ``group_delay`` ticks.
Because ``i_timebase`` is monotonic, stamps never wrap and are compared
unsigned.

Against the previous sample passed on since reset (``prev``), the ingress forms

.. code-block:: text

   dt  = min(stamp - prev.stamp, 2^31 - 1)
   gap = (count != (prev.count + 1) mod 2^16)
         or (gap_limit != 0 and stamp - prev.stamp > gap_limit)

The first sample passed on after reset has ``dt = 0`` and no gap. A sample
whose stamp is not above ``prev.stamp`` is discarded as well, which can happen
only when ``group_delay`` grows between samples. A discarded sample still
raises a gap event, and ``prev`` keeps its old value.

Every sample with ``gap`` set or discarded pulses ``o_gap_event`` for one cycle,
which the registers count in ``GAP_COUNT``. A gap does not change the
integration. The next step simply covers the whole interval ``dt`` with the rate
of the sample that ends it.

Integration
~~~~~~~~~~~

Each source ``s`` has its own orientation ``q = (w, x, y, z)``, a Q2.30
quaternion in the convention of `Camera and orientation`_. The first sample
passed on after reset sets ``q`` of both sources to the identity ``(2^30, 0, 0, 0)`` and
becomes the first history entry. Each later sample ``k`` advances both sources
over ``(stamp[k-1], stamp[k]]`` with its own rate:

.. code-block:: text

   P    = dt * tick_scale[30:0]                  seconds, 48 fraction bits
   hdt  = min((P + 2^13) >> 14, 2^31 - 1)        dt / 2 in seconds, 35 fraction bits
   h[i] = clamp((rate[s][i] * hdt + 2^24) >>> 25, -2^26, 2^26)     Q2.30
   p    = round30(q (x) (2^30, h[0], h[1], h[2]))
   n    = p.w^2 + p.x^2 + p.y^2 + p.z^2          60 fraction bits, exact
   g    = (3 * 2^60 - n + 2^30) >>> 31           Q2.30
   q'   = round30(p * g)

``(x)`` is the Hamilton product. ``round30`` sums each output component exactly
at 60 fraction bits and returns ``sat32((sum + 2^29) >>> 30)``. The product with
``(2^30, h)`` is the first-order step ``q (1, w dt / 2)`` of
`Camera and orientation`_, and the last two lines are one Newton step of
``q (3 - |q|^2) / 2``.

Notes on range:

* ``tick_scale`` must be below 2^31, so a tick is at most about 7.6 us.
* ``hdt`` saturates at 62.5 ms, so a single step covers at most 125 ms.
* ``dt`` saturates at 2^31 - 1 ticks. A query inside a longer interval takes
  both the interval and ``t - t_e`` as at most 2^31 - 1 ticks, so ``f`` reaches
  one before the end of the interval.
* The clamp of ``h`` limits one step to a half angle of 2^-4 rad per axis. At
  8 kHz it never engages below 1,000 rad/s, so it only shortens a step that
  follows a long gap. It bounds ``|p|^2`` to 1.012, from which the Newton step
  returns within 10^-4 of unit norm, and the following steps converge.

History
~~~~~~~

Each sample that the ingress passes on appends one entry to the history, so
the first entry after reset is the first sample that could be placed, and
every entry is stamped above the one before. An entry holds the stamp,
the quaternion of each source and the reciprocal of the interval to the next
entry. The reciprocal is computed when the next entry arrives. Both sources share
the stamps.

The history is a ring of 512 positions in 32 segments of 16. The first entry
after reset goes to position 0. When the ring wraps, the first entry written
into a segment retires the whole segment, so the history holds between 497 and
512 entries once full, and the oldest entry is always the first of a segment.
Reset empties the history.

``o_newest_stamp[s]`` is the stamp of the newest entry (the same for both
sources), or zero while the history is empty. It changes in the same cycle as
the history that queries see.

Queries
~~~~~~~

The query port has two requesters, port 0 (the smoother) and port 1 (the mesh
generator), each with a valid/ready request and a response valid without ready.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - meaning
   * - ``req.source``
     - source whose orientation is wanted
   * - ``req.time_stamp``
     - time wanted, in ticks
   * - ``req.horizon``
     - latest stamp the answer may depend on
   * - ``req.give_up``
     - the requester stopped waiting for its horizon
   * - ``req.tag``
     - returned unchanged
   * - ``req.extrapolate``
     - advance the answer past the horizon (late latch) instead of holding it
   * - ``req.span_limit``
     - longest extrapolation in ticks, 24 bits
   * - ``rsp.q``
     - Q2.30 orientation, near unit norm
   * - ``rsp.before_oldest``
     - the query time was before the oldest entry
   * - ``rsp.after_newest``
     - the query time was after the newest entry, or the history was empty
   * - ``rsp.extrapolated``
     - the answer was advanced past the horizon (see `Extrapolation`_)
   * - ``rsp.span_limited``
     - the extrapolation was held at ``span_limit``

A requester computes its horizon and waits until ``o_newest_stamp[source] >=
horizon`` (unsigned) or until it has waited ``giveup_limit`` cycles, whichever
comes first, and then raises its request with ``give_up`` set only in the
second case. A requester that sets ``extrapolate`` waits instead until
``o_newest_stamp[source] > horizon``, so that the history holds the whole
interval in which the horizon lies, also when the horizon falls on a stamp. A
request must stay valid and unchanged until it is accepted.

At most one request is accepted per cycle. ``o_q_ready`` comes from a register
and is high on at most one port, the one that holds the grant (port 1 after
reset). The grant moves to the other port in the cycle after that port is valid
while the holder is either accepted or not valid. Two ports that keep requesting
are therefore accepted in turn, and a request raised on the port without the
grant waits one cycle. ``o_q_ready`` is also low in reset, in the first cycle
after reset and while a sample is being added to the history, which takes at
most 16 cycles per sample. A requester must not make its valid depend on its
ready.

The response to a request accepted in cycle ``c`` appears on ``o_r_valid`` of the
same port in cycle ``c + 56`` (``Q_LAT``), whether or not the query is
extrapolated. Responses are therefore in order on each port and
in acceptance order across ports. The response fields are defined only in the
cycle in which ``o_r_valid`` is high, because both ports share one output stage,
so a requester that uses the answer later keeps its own copy.

The answer is computed from the history as it is in the cycle of acceptance.
The query time is first clamped to the horizon, ``t = min(time_stamp,
horizon)``. Then, with ``t_old`` and ``t_new`` the stamps of the oldest and
newest entries:

.. list-table::
   :header-rows: 1
   :widths: 32 48 10 10

   * - case
     - ``rsp.q``
     - before
     - after
   * - history empty
     - identity
     - 0
     - 1
   * - ``t < t_old``
     - oldest quaternion
     - 1
     - 0
   * - ``t = t_new``
     - newest quaternion
     - 0
     - 0
   * - ``t > t_new``
     - newest quaternion
     - 0
     - 1
   * - otherwise
     - nlerp of the bracketing pair
     - 0
     - 0

For the last case, ``e`` is the entry with ``t_e <= t < t_e+1`` and

.. code-block:: text

   f  = (t - t_e) / (t_e+1 - t_e)             Q1.30, truncated, at most 2^30
   l  = round30(q_e * 2^30 + f * (q_e+1 - q_e))
   n  = |l|^2,   g = (3 * 2^60 - n + 2^30) >>> 31
   q  = round30(l * g)

``f`` is formed from the stored reciprocal of the interval, whose relative error
is below 2^-28, so ``f`` may differ from the exact ratio by a few units of
2^-30. The three other cases pass their quaternion through the same
normalization with ``f = 0``, which can move a component by one unit of 2^-30.
A single Newton step is enough because consecutive entries are close. Its
limits are given under `Accuracy`_.

``o_query_early`` pulses with every response that has ``before_oldest`` set,
``o_query_late`` with every response to a request that had ``give_up`` set and
``o_query_span`` with every response that has ``span_limited`` set. The
registers count them in ``EARLY_COUNT``, ``GIVEUP_COUNT`` and ``SPAN_COUNT``.

Extrapolation
~~~~~~~~~~~~~

A late-latch stream asks for orientations past its horizon, up to the scan-out
time of the display. The answer is the orientation at the horizon advanced by
the rate of the history interval that holds the horizon. The rate comes from
the two entries of that interval and its stored reciprocal, so the history
keeps no rate of its own, and the answer depends only on gyro data, whenever
the query runs and whatever the history holds past that interval.

With ``h = horizon`` and ``t = time_stamp``, a request is extrapolated when all
of these hold in the cycle of acceptance:

* ``extrapolate`` is set and ``give_up`` is clear;
* ``t > h`` (unsigned);
* ``t_old <= h < t_new``.

Every other request is answered as in `Queries`_, with ``extrapolated`` and
``span_limited`` clear. For an extrapolated request, ``e`` is the entry with
``t_e <= h < t_e+1`` and ``mant`` and ``exp`` are the stored reciprocal of
its interval, ``1 / (t_e+1 - t_e) = mant * 2^-(31 + exp)``:

.. code-block:: text

   q_h  = answer of Queries at time h           (nlerp of e and e+1)
   c    = round30(conj(q_e) (x) q_e+1)          d = (c.x, c.y, c.z)
   lim  = (t - h > span_limit)
   s    = lim ? span_limit : t - h              ticks, 24 bits
   r    = (s * (mant >> 1)) >> 24               31 bits
   v[i] = clamp((d[i] * r) >>> (exp + 6), -2^26, 2^26)     Q2.30, i = x, y, z
   p    = round30(q_h (x) (2^30, v[0], v[1], v[2]))
   n    = p.w^2 + p.x^2 + p.y^2 + p.z^2
   g    = (3 * 2^60 - n + 2^30) >>> 31
   q    = round30(p * g)

``conj(q_e)`` negates the vector part of ``q_e``, saturating ``-2^31`` to
``2^31 - 1``. ``d`` is the half-angle vector of the interval, so
``v = d * s / (t_e+1 - t_e)`` is the half-angle vector of the span, and the last
four lines are the integrator's step and its Newton normalization. ``r`` is
``s / (t_e+1 - t_e)`` with ``30 + exp - 24`` fraction bits. The clamp of ``v``
is the integrator's, a half angle of 2^-4 rad per axis, and engages only for
fast turns over long spans (above 6 rad/s over 20 ms). The response has
``rsp.q = q``, ``extrapolated`` set, ``span_limited = lim``, and
``before_oldest`` and ``after_newest`` clear.

A horizon that falls on a stamp takes the interval that starts there, with
``q_h = q_e``. A horizon in the interval of a gap takes the rate of the
sample after the gap, with which the integrator covered the gap. A gap after
the horizon has no effect on the answer, but it delays the sample stamped
after the horizon, and a requester whose wait reaches ``giveup_limit`` raises
its request with ``give_up`` set. That request is not extrapolated. It takes
the answer of `Queries`_ at ``min(t, h)``, which is the newest quaternion with
``after_newest`` set while the history still ends before ``h``, and it is
counted in ``GIVEUP_COUNT`` and raises ``IRQ_STATUS.giveup``. A horizon before
the oldest entry is not extrapolated either, and is answered with the oldest
quaternion and ``before_oldest`` set.

Path smoother
~~~~~~~~~~~~~

The smoother keeps, for each stream, the virtual camera orientation ``q_v`` of
its last frame and a horizon-lock reference ``q_ref``. Both are invalid after
reset.

Frame query
^^^^^^^^^^^

In the cycle after ``i_frame_start[n]`` the smoother reads stream ``n``'s frame
record ``i_frame[n]`` and ``stream_cfg.lead`` and forms, in 64-bit unsigned
arithmetic,

.. code-block:: text

   time    = sof_stamp + (src.exposure >> 1)
   horizon = time - lead                      (lead sign-extended)

A horizon whose subtraction borrows (``time < lead``) is taken as zero. This
happens with a timebase that counts from zero with the engine, for a frame
that starts within ``lead`` ticks of reset, and the horizon would otherwise lie
just below 2^64 and end in a give-up. A horizon of zero passes the test of
`Queries`_ at once, also while the history is empty. The query time is then
clamped to zero, so the answer is the oldest quaternion with
``before_oldest`` set, unless the oldest entry is stamped zero, or the
identity with ``after_newest`` set while the history is still empty.

The smoother then waits for the horizon as in `Queries`_ and queries port 0 with
``source = stream_cfg.source``, ``time_stamp = time``, ``horizon`` and ``tag``
holding the stream number. The answer is the measured orientation ``q_m``.
Streams waiting for their horizons wait independently, and among the streams
that may query, the lowest stream number goes first. The horizon is ready in the
fourth cycle after the pulse, the wait is counted from then, and the horizon test
is registered and reads ``i_newest_stamp`` of the cycle before, so a query is
raised at the earliest in the sixth cycle after the pulse. One frame is
computed at a time. The other stream settings and the intrinsics of the frame
record are read while the frame is computed, so they must hold for the whole
frame, as the active bank and the frame record do.

Virtual orientation
^^^^^^^^^^^^^^^^^^^

The steps below are exact in real arithmetic. The unit computes them in Q2.30
with every quaternion normalized to within 2^-26, so the reference model
compares ``q_virtual`` within the tolerance in `Accuracy`_.

With ``stream_cfg.eis_en`` clear, ``q_v = q_m``, the result is not clamped and
the lock reference is dropped. The same holds for the first frame after reset or
after ``q_v`` was invalid, so switching stabilization on starts from the current
measured orientation.

With ``eis_en`` set, the smoother forms:

1. The correction before smoothing, ``c0 = q_m* (x) q_v``. If ``c0.w < 0``, the
   previous ``q_v`` is negated first, so the shortest path is taken.
2. The margin use ``m0 = use(c0)`` as defined below.
3. The coefficient ``a = smooth_coef[k] / 2^16`` with ``k = min(floor(8 m0), 7)``.
   Firmware programs a rising table, so the virtual camera follows faster as the
   correction grows. A correction beyond the margin takes the last entry and is
   then held by the clamp.
4. The smoothed orientation ``q_s = nlerp(q_v, q_m, a)``, where
   ``nlerp(p, q, a) = (p + a (q - p)) / |p + a (q - p)|``.
5. Horizon lock, if ``stream_cfg.horizon_lock`` is set. When ``q_ref`` is
   invalid, which is the case in the first frame with the lock set after it was
   clear or after ``q_ref`` was dropped, ``q_ref = q_s``. In every frame with
   the lock set, with ``r = q_ref* (x) q_s``, the roll of the virtual camera
   about its optical axis is removed:
   ``q_l = q_s (x) (r.w, 0, 0, -r.z) / |(r.w, r.z)|``. This is the twist of a
   swing-twist split of ``r`` about the optical axis. It is removed on the
   right, so the camera turns about its own optical axis and not about that of
   ``q_ref``, and ``q_ref* (x) q_l`` has no z component. The sign of the twist
   does not matter because step 6 fixes the sign of ``q_l``. When
   ``r.w^2 + r.z^2 < 2^-12`` the camera points within about 1.8 degrees of the
   opposite of the reference, the roll is undefined (and the twist too
   ill-conditioned to hold the accuracy below) and ``q_l = q_s`` for that
   frame. Without the lock, ``q_l = q_s`` and ``q_ref`` is dropped.
6. The correction after smoothing, ``c = q_m* (x) q_l``. If ``c.w < 0``, both
   ``q_l`` and ``c`` are negated.
7. The clamp of `Margin clamp`_. If ``c`` passes its test, ``q_v = q_l``.
   Otherwise the frame is clamped and ``q_v = nlerp(q_m, q_l, lambda)`` with
   the clamp factor ``lambda`` that the clamp finds, and ``q_v = q_m`` for
   ``lambda = 0``.

The margin use of step 2 is a small-angle estimate of how far a correction
``c`` moves the crop in the source, relative to the margin the stream allows.
It only picks the coefficient of step 3:

.. code-block:: text

   ux  = 2 fx |c.y| + out_h scale_y |c.z|
   uy  = 2 fy |c.x| + out_w scale_x |c.z|
   use = max(ux / margin_x, uy / margin_y)

With the lens table of the frame's source enabled, the table stretches the
shift and uses part of the margin at rest, so the terms become

.. code-block:: text

   sx0 = 2 fx |c.y| + out_h scale_y |c.z|
   sy0 = 2 fy |c.x| + out_w scale_x |c.z|
   ux  = sx0 (1 + kxx') + sy0 kxy'
   uy  = sy0 (1 + kyy') + sx0 kyx'
   use = max(ux / (margin_x - ex), uy / (margin_y - ey))

with the stretch values ``k'`` of Cache, Footprint bound, rounded up to 16
fraction bits, and the extents ``ex`` and ``ey`` that the configuration check
found for the frame (Frames, Configuration check). A shift of the crop along
one axis moves the table's offsets along the other, so each axis takes the
shear of the other's shift. A margin that the table uses up whole
(``margin_x <= ex``) counts as a margin of zero. With the table disabled, the
stretch values and the extents of the frame record are not read, and the use
is the one above.

``fx`` and ``fy`` come from the frame record, the rest from ``stream_cfg``. The
first term of each is the shift of the crop center by yaw or pitch, the second
the extra shift of a crop corner by roll (half the crop size times the roll
angle). The unit holds ``use`` with 24 fraction bits and saturates it just below
128. A saturated use, which includes any nonzero correction with a margin of
zero, takes the last entry. The estimate ignores the principal point and the
growth of the shift toward the edge of a wide field of view, so near the
margin it can pick a lower entry than the real shift would. The clamp does
not use it.

Margin clamp
^^^^^^^^^^^^

The clamp keeps the crop inside the source. It moves a few points of the crop,
its test points, by a candidate correction to their source points (Output
mapping in the interface) and tests each against the crop at rest grown by the
room that the margins leave. With ``xc`` and ``yc`` of Mesh, Vertex geometry,
the outer output pixels have their centers at (center system)

.. code-block:: text

   x0 = crop_x + scale_x / 2 - 0.5                 xc of u = 0
   x1 = crop_x + scale_x (out_w - 1/2) - 0.5       xc of u = out_w - 1
   y0 = crop_y + scale_y / 2 - 0.5                 yc of v = 0
   y1 = crop_y + scale_y (out_h - 1/2) - 0.5       yc of v = out_h - 1
   xm = (x0 + x1) / 2                              ym = (y0 + y1) / 2

The test points are the crop's four corners ``(x0, y0)``, ``(x1, y0)``,
``(x0, y1)`` and ``(x1, y1)``. With the lens table of the frame's source
enabled, the four edge midpoints ``(xm, y0)``, ``(xm, y1)``, ``(x0, ym)`` and
``(x1, ym)`` are test points too. A corner takes all four tests below, one
for each edge of the crop. A midpoint takes the test of its own edge only:
``(xm, y0)`` the top test, ``(xm, y1)`` the bottom, ``(x0, ym)`` the left and
``(x1, ym)`` the right. The rooms are

.. code-block:: text

   room_x = max(margin_x - ex - bx, 0)
   room_y = max(margin_y - ey - by, 0)

with the extents ``ex`` and ``ey`` of the configuration check when the table is
enabled and zero otherwise, and the rooms ``bx`` and ``by`` of the rows' own
turn (Late latch below), which are zero unless the frame has ``ll_en`` set and
``eis_en`` clear.

A correction ``e``, a nonzero quaternion of which only the direction counts,
moves the test point ``p = (px, py)`` along its ray ``d`` to ``p'``:

.. code-block:: text

   d        = ((px - cx) / fx, (py - cy) / fy, 1)
   s        = R(e / |e|) d
   p'       = (cx + fx s.x / s.z, cy + fy s.y / s.z)
   (dx, dy) = p' - p

For ``e = q_m* (x) q_v`` this is the source point of Output mapping. ``fx``,
``fy``, ``cx`` and ``cy`` come from the frame record, and the crop, the scales,
the sizes and the margins from ``stream_cfg``. The unit forms ``d`` with the
reciprocals of ``fx`` and ``fy`` from the smoother's own reciprocal unit (as in
Mesh, Reciprocal unit), so it needs no divide. The point passes when
``s.z > 0`` and each of its tests holds:

.. code-block:: text

   left      -dx + kxx' ax + kxy' ay <= room_x + (px - x0)
   right      dx + kxx' ax + kxy' ay <= room_x + (x1 - px)
   top       -dy + kyy' ay + kyx' ax <= room_y + (py - y0)
   bottom     dy + kyy' ay + kyx' ax <= room_y + (y1 - py)

Each test keeps the moved point on the inner side of one edge of the rectangle
``x0 - room_x <= x <= x1 + room_x``, ``y0 - room_y <= y <= y1 + room_y``.
``ax`` and ``ay`` are the sizes of the shift, ``|dx|`` and ``|dy|`` for ``c``
itself and bounds of them for the other candidates (below), and the ``k'`` are
the stretch values of step 2 with the table and zero without it. A correction
passes when every test point passes.

The candidates are the corrections on the way from no correction to ``c``:

.. code-block:: text

   e(lambda) = (1 - lambda) (1, 0, 0, 0) + lambda c          0 <= lambda <= 1

``e(lambda)`` is, up to its norm, the correction of ``nlerp(q_m, q_l,
lambda)`` (for ``q_m`` of unit norm), a turn about the axis of ``c`` by an angle that grows with
``lambda``. ``e(1) = c``, and ``e(0)`` is no correction, which moves no point
and passes, because no room is negative. Because ``R(e) |e|^2`` is quadratic in
``e``, the ray of a test point under ``e(lambda)`` and its shift times ``s.z``
are sums of three parts, in which only the weights depend on ``lambda``:

.. code-block:: text

   Y          = c.w d + (c.x, c.y, c.z) x d            (x the cross product)
   Z          = |c|^2 R(c / |c|) d
   s |e|^2    = (1 - lambda)^2 d + 2 lambda (1 - lambda) Y + lambda^2 Z
   hx(V)      = fx V.x - (px - cx) V.z                 hx(d) = 0
   hy(V)      = fy V.y - (py - cy) V.z                 hy(d) = 0
   dx s.z |e|^2 = 2 lambda (1 - lambda) hx(Y) + lambda^2 hx(Z)
   dy s.z |e|^2 = 2 lambda (1 - lambda) hy(Y) + lambda^2 hy(Z)

For every candidate the clamp takes

.. code-block:: text

   ax s.z |e|^2 = 2 lambda (1 - lambda) |hx(Y)| + lambda^2 |hx(Z)|
   ay s.z |e|^2 = 2 lambda (1 - lambda) |hy(Y)| + lambda^2 |hy(Z)|

which is ``|dx|`` and ``|dy|`` at ``lambda = 1``, and at other ``lambda`` never
less. The two are equal unless the point's shift turns back on the way, in
which case the bound only makes the clamp stricter. With both sides multiplied
by ``s.z |e|^2``, which is positive for a point that passes, every test is a
quadratic in ``lambda`` without a divide.

The clamp then runs:

.. code-block:: text

   if c passes:    not clamped
   else:           k = 0
                   for b = 11 down to 0:
                       if e((k + 2^b) / 4096) passes: k = k + 2^b
                   lambda = k / 4096, clamped

Each ``k`` that the search keeps passes, ``k = 0`` included, so the clamped
camera passes its own test. Where the tests fail from some ``lambda`` on, as
for a turn that moves the test points steadily outward, ``lambda`` is the
largest multiple of 1/4096 that passes. Where they do not, the search still
ends on one that passes.

Without the table the test holds the whole crop. A rotation maps straight
lines to straight lines, so while the four corners have ``s.z > 0`` the source
points of all the crop's pixel centers form the convex quadrilateral of the
corners' source points. Every corner lies inside the rectangle above, whatever
the size of the turn, so the whole quadrilateral does. The crop rule of the
configuration check puts the rectangle at least ``scale_x / 2`` source pixels
inside the source edges ``x = -0.5`` and ``x = W - 0.5`` (likewise in ``y``).
With the table, each test point's offset at ``p'`` differs from its offset at
rest by at most ``kxx' |dx| + kxy' |dy|`` across and ``kyy' |dy| + kyx' |dx|``
down, because the stretch values bound the slope of the bilinear offsets, and
the offset at rest moves a point of the left or right edge out by at most
``ex`` (``ey`` for the top and bottom edges). So every test point stays inside
the source after the table as well, on its own edges. Between the test points
an edge is held to the extent that the table's offsets along it stay within
those bounds, as the configuration check assumes at rest, and the tests of a
corner against the far edges take its offset at rest as at most ``ex`` and
``ey`` too. The mesh places each output pixel by bilinear interpolation between
vertices (Coordinate interpolation), and a pixel of the last column or row of
cells reads vertices past the crop's last pixel, so its point may differ from
its source point above by the vertex error and by the curvature of the warp
over one cell. For the product's settings these are a fraction of the
``scale_x / 2`` pixels between the outer pixel centers and the crop edges.

The clamp tests the correction against ``q_m``, the orientation at the row-0
exposure, which is estimate 0 of every vertex (Mesh, Vertex geometry). With
``rs_en`` set each vertex then takes the measured orientation of its own
exposure, and the camera's turn during the readout, which the smoother cannot
know, is limited where each row is built (Mesh, Row limit), which moves a row
back only where its output pixels would leave the source. The clamp keeps no
room for the readout.

The test runs on the smoother's multipliers. A frame that goes through steps 6
and 7 spends about 220 cycles, about 600 with the table, setting up the parts
of its tests, and about 75 cycles (90 with the table) on each candidate. A
frame that passes tests one candidate and a clamped frame 13, so the clamp
takes up to about 1,200 cycles, and 1,750 with the table. A frame with
``ll_en`` set and ``eis_en`` clear forms its row budget (`Late latch`_) before
the set-up.

Late latch
^^^^^^^^^^

With ``stream_cfg.ll_en`` set, the virtual camera is taken at the display's
scan-out of vertex row 0 instead of at the exposure, and the smoother makes
two queries per frame. With the frame record's ``event_stamp`` (Frames,
Start-of-frame events) it forms, in 64-bit unsigned arithmetic,

.. code-block:: text

   time    = sof_stamp + (src.exposure >> 1)
   t_scan0 = event_stamp + ll_offset
   horizon = min(time - lead, t_scan0 - ll_lead)   frame follows its producer
   horizon = t_scan0 - ll_lead                     frame re-reads a complete frame

with the leads sign-extended and an unsigned minimum. A re-read frame is one
whose event took the last complete frame, as in Mesh, Late latch. Each
difference whose subtraction borrows is taken as zero, as in `Frame query`_.
The smoother waits until ``i_newest_stamp[source] > horizon`` or for
``giveup_limit`` cycles, so a horizon of zero waits for the first entry stamped
after zero. The horizon is ready in the sixth cycle after the pulse, so the
first query is raised at the earliest in the eighth. The two queries go out
on port 0 one after the other, each with ``horizon``, the same ``give_up``,
``span_limit = ll_span`` and the stream as tag. The first has
``time_stamp = time`` and ``extrapolate`` clear, and its answer is ``q_m``, the
orientation at the row-0 exposure midpoint, held at the horizon as without
late latch. The second has ``time_stamp = t_scan0`` and ``extrapolate`` set,
and its answer is ``q_p``, the orientation predicted at scan-out.

``q_m`` is not extrapolated because the clamp measures the correction against
it, and the rows' rolling-shutter orientations come from gyro data up to their
own horizons. An orientation extrapolated past the smoother's horizon could
show a turn that the rows never see, and the clamp would then let the crop
leave the source by that turn.

Once the first query is raised the second always follows it, also when the
frame is dropped in between, and both answers are counted as any other
(``SPAN_COUNT``, ``GIVEUP_COUNT``). The results of a dropped frame are then
discarded as below.

The filter then works on the prediction, and the clamp still measures against
the exposure. The orientation ``q_l`` that goes into step 6 is:

* with ``eis_en`` clear, ``q_l = q_p``, and the lock reference is dropped;
* with ``eis_en`` set and ``q_v`` invalid, ``q_l = q_p``, and the lock
  reference is dropped;
* otherwise the result of steps 1 to 5 with ``q_p`` in place of ``q_m``.

Steps 6 and 7 follow as written, with ``q_m`` and with every frame going
through the clamp, so ``c = q_m* (x) q_l`` is the whole rotation from the
exposure to the virtual camera at row 0. With ``eis_en`` clear each vertex row
then turns further from row 0 (Mesh, Per-row virtual camera), by at most the
half angle ``b = row_budget / 2^20`` rad on each axis, and the clamp keeps
room for that turn.

The row budget is ``ll_budget``, lowered where the margin cannot hold its
turn. A turn of the quaternion components allowed by ``b`` is a rotation by at
most ``phi = (113/32) b`` (Mesh, Per-row virtual camera), in any direction and
also after the correction ``c``, because a rotation keeps the angle between two
directions. A rotation with angular rate ``w`` moves the image point
``(cx + fx a, cy + fy b')`` at most ``fx |w| sqrt((1 + a^2)(1 + a^2 + b'^2))``
across and ``fy |w| sqrt((1 + b'^2)(1 + a^2 + b'^2))`` down, which grow toward
the edge of the field. With ``A`` and ``B`` the largest ``|a|`` and ``|b'|`` in
the crop grown by its margins,

.. code-block:: text

   X  = max(|crop_x - margin_x - 0.5 - cx|, |crop_x + scale_x out_w + margin_x - 0.5 - cx|)
   Y  = max(|crop_y - margin_y - 0.5 - cy|, |crop_y + scale_y out_h + margin_y - 0.5 - cy|)
   A  = X / fx                 B = Y / fy
   Sx = fx (1 + A^2 + B^2 / 2)
   Sy = fy (1 + B^2 + A^2 / 2)
   Tx = (113/32) (Sx (1 + kxx') + Sy kxy')
   Ty = (113/32) (Sy (1 + kyy') + Sx kyx')

(``crop_x`` and ``crop_y`` in source pixels) bound the shift per radian of
budget across and down, with the stretch values ``k'`` of the margin use when
the lens table is enabled and zero otherwise (the table moves a shifted point
by at most the stretch times the shift). The square root is bounded by the
mean of its two factors. The smoother forms

.. code-block:: text

   b_fit      = largest integer k with k Tx <= 2^20 (margin_x - ex)
                                   and k Ty <= 2^20 (margin_y - ey)
   row_budget = min(ll_budget, b_fit)                units of 2^-20 rad
   bx         = row_budget Tx / 2^20
   by         = row_budget Ty / 2^20

with ``b_fit`` zero where a margin is used up by the table. The unit forms
``A``, ``B``, the ``S`` and the ``T`` with its own reciprocals of ``fx`` and
``fy``, raised so that they are never below the true reciprocals, and rounds
each step up, so its ``bx`` and ``by`` are never below the real bound. It may
take ``b_fit`` up to two units below the largest budget of the real values
(formats below). The rooms of `Margin clamp`_ then give up ``bx`` and ``by``.
Every test point moved by ``c`` lies inside the crop grown by the rooms, so a
row's further turn moves it, along a path that stays inside the crop grown by
the margins, by at most ``bx`` across and ``by`` down, and its source point
stays inside the source. With ``eis_en`` set the frame has one virtual camera,
``bx = by = 0`` and ``row_budget`` is zero. ``o_fo.row_budget`` carries the row
budget to the mesh. ``b_fit`` depends only on the stream's settings and the
frame record, so a budget that the margin cannot hold is lowered to the same
value in every frame with those settings, and the rows that reach the lowered
budget are counted in ``STM_BUDGET_COUNT``. A budget at ``b_fit`` gives rooms
of zero, and the clamp then takes out every correction of row 0 that moves
a test point outward. Firmware keeps ``ll_budget`` well below ``b_fit`` (half
of it keeps half of each margin for the correction of row 0). The engine does
not report the lowered budget.

The unit's formats are:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - value
     - format
   * - ``X``, ``Y``
     - Q18.13, rounded up from the exact value in Q.16
   * - ``1 / fx``, ``1 / fy``
     - the reciprocal unit's mantissa halved and raised by 9 units of 2^-30
       (Mesh, Reciprocal unit), which covers its error of 2^-28
   * - ``A``, ``B``
     - Q4.27, rounded up
   * - ``A^2``, ``B^2``
     - Q8.23, rounded up
   * - ``Sx / fx``, ``Sy / fy``
     - Q9.22, each term rounded up
   * - ``fx``, ``fy`` in ``S``
     - Q16.14, rounded up
   * - ``Tx``, ``Ty``
     - Q36.12 pixels per radian, rounded up from the exact products
   * - ``row_budget Tx``, ``row_budget Ty``
     - exact, in units of 2^-32 pixel
   * - rooms of `Margin clamp`_
     - Q16.16, truncated

The unit finds ``b_fit`` and the row budget together, one bit from the top
at a time. A bit is kept when the budget stays within ``ll_budget`` and both
``k Tx <= 2^20 (margin_x - ex)`` and ``k Ty <= 2^20 (margin_y - ey)`` hold,
compared as exact integers in units of 2^-32 pixel with the unit's ``T``. The
budget is therefore never one too large for the unit's ``T``. The rounding
raises each ``T`` by less than 2^-15.8 of itself while ``fx`` and ``fy`` are
at least 16 pixels, and by less than 2^-17.5 from 64 pixels, so ``b_fit``
falls at most two units below the real value, and at most one from 64 pixels.
A frame whose ``A`` or ``B`` reaches 16, whose ``T`` reaches 2^36 pixels or
whose ``fx`` or ``fy`` is zero takes a row budget of zero. The row budget adds
about 90 cycles to a frame with ``ll_en`` set and ``eis_en`` clear.

A frame whose correction fails the test is clamped whether or not
stabilization is on. That is the case of a re-read frame during a fast pan: 19
ms from exposure to scan-out at 120 degrees per second takes about 143 rows at
``fy`` = 3,600, more than the product's margin of 129 rows.

With ``ll_en`` clear the smoother makes one query as in `Frame query`_.

The smoother keeps with ``q_v`` the ``ll_en`` of the frame that stored it. A
frame whose ``ll_en`` differs from it takes ``q_v`` and ``q_ref`` as invalid,
as for the first frame after reset, so a late-latch prediction never enters the
filter of a frame without late latch, or the other way round. A stream whose
``ll_en`` has been clear since reset therefore gives every result of the
engine without late latch, and a stream that clears ``ll_en`` gives, from that frame
on, the results of the engine without late latch after a reset of the
stream's filter.

Output
^^^^^^

Each computed frame is offered on ``o_fo`` with valid/ready. ``o_fo.stream`` is
the stream, ``q_virtual`` is ``q_v``, ``q_frame`` is ``q_m`` and ``clamped`` is
set when step 7 clamped. ``q_scan`` is ``q_p`` with ``ll_en`` set, and zero
otherwise. ``row_budget`` is the row budget of `Late latch`_ with ``ll_en``
set and ``eis_en`` clear, and zero otherwise. The smoother stores ``q_v`` and ``q_ref`` for the next
frame, with their validity, only when the result is accepted. A reference that a
frame captures or drops therefore counts only if that frame's result is
accepted. ``o_clamp_event[n]`` pulses in the cycle after a clamped result of
stream ``n`` is accepted.

``i_stream_drop[n]`` discards stream ``n``'s work in every state. A frame still
waiting for its horizon is forgotten, a frame being computed is finished without
output, and a result offered on ``o_fo`` is withdrawn in the cycle of the drop
itself (``o_fo_valid`` is low in that cycle), so a result of a dropped frame is
never accepted, stored or counted. ``q_v`` and ``q_ref`` keep the values of the
last accepted frame, and the next frame of the stream starts from them, however
many frames were discarded in between. A new ``i_frame_start[n]`` while stream
``n`` still has a frame pending replaces that frame in the same way. A query
already raised for the discarded frame stays valid until it is accepted, and its
answer is ignored.

Accuracy
~~~~~~~~

* The ingress and the integrator are exact as written above.
* The integrated orientation stays within 0.01 degree of a double-precision
  integration of the same samples over 64,000 samples, for the rates of a hand
  held camera panning at up to 2 rad/s at 8 kHz. The double-precision reference
  integrates ``q <- normalize(q (1, w dt / 2))`` with the same ``dt``.
* A query answer points within 2^-26 (per component, once normalized) of the
  normalized nlerp of the two stored entries in real arithmetic. Its norm is the
  norm that one Newton step gives from the nlerp, ``|l| (3 - |l|^2) / 2``. That
  is within 2^-26 of one while the two entries are less than about 3 degrees
  apart, which every step at 8 kHz is. Only across a larger step after a gap
  does the norm fall short of one by more, never the direction.
* An extrapolated answer, once normalized, points within
  ``2^-26 + 2^-29 (2 + s / (t_e+1 - t_e))`` per component of the
  real-arithmetic step ``normalize(q_h (1, v))`` computed from the same two
  stored entries and the same span ``s``, with ``q_h`` their normalized nlerp
  at ``h``, ``d`` the exact vector part of ``conj(q_e) q_e+1`` and ``v``
  clamped as above, while the rate stays below 2^-25 rad per tick (about
  10 rad/s at 360 MHz). The rounding of ``d`` is multiplied by ``s / (t_e+1 - t_e)``,
  so samples that arrive bunched (an interval far shorter than the sample
  period) lose precision. At 8 kHz, a 360 MHz tick and a 20 ms span the ratio
  is 160 and the bound is below 2^-20. The norm is the Newton step's from
  ``|p|``, within 10^-4 of one with the clamp.
* The smoother output is within 2^-24 of its real-arithmetic steps, except where
  ``m0`` lies within 2^-12 of a multiple of 1/8, where the table index may go
  either way, and where a test of the clamp lies within its tolerance below.
* The clamp decides each test on its left-hand side less its right-hand side,
  times ``s.z`` for the unit quaternion ``e / |e|`` (pixels times ``s.z``), to
  within ``eps = (2^-8 + 2^-16 (fx + fy)) (1 + kxx' + kxy' + kyx' + kyy')``,
  with the ``k'`` zero without the table. A test whose real value lies within
  ``eps`` of zero may go either way. The decision to clamp and each step of the
  search may then follow either outcome, and ``k``, ``clamped`` and ``q_v``
  with them. ``eps`` covers the unit's fixed-point test and the difference
  between the unit's ``q_l`` and the real one, a turn of about 2^-22 rad at
  most, which moves a test point by less than ``2^-16 fx`` at a field of view
  below 152 degrees.
* With a row budget (`Late latch`_), the rooms take ``bx`` and ``by`` of a
  budget that may lie up to two units below the real ``b_fit``, so where the
  budget is lowered they may be wider than the real rooms by up to
  ``2 Tx / 2^20`` and ``2 Ty / 2^20``. A test within that band of zero may go
  either way, and ``k``, ``clamped`` and ``q_v`` with it.
* The unit holds ``ux`` and ``uy`` in pixels with 16 fraction bits, truncated.
  With the lens table, they are formed from ``sx0`` and ``sy0`` truncated to 32
  fraction bits, so where the real value lies less than 2^-20 above a multiple
  of 2^-16 they may fall one unit below the truncated real value. With
  ``margin_x - ex`` (or ``margin_y - ey``) zero or less, a correction whose
  ``ux`` (or ``uy``) is below 2^-16 (or, with the table, below
  2^-16 + 2^-20) may therefore count as zero or as nonzero in ``m0``, and the
  table index and ``q_v`` may then follow either value.
* ``sx0``, ``sy0``, ``ux`` and ``uy`` saturate just below 2^15 pixels. With a
  margin of at most 4,096 pixels, which the configuration check allows, a
  saturated term gives a use of 8 or more, which takes the last entry as the
  real use does.
