Kingsville-EIS interface specification
=======================================

Kingsville-EIS warps up to four output streams from two image sensors. Each
stream reads its source frame from memory through a tile cache, resamples it
along a per-frame mesh derived from gyro data, and writes the result back to
memory. This document specifies what is seen at the ports, the registers and
the few internal interfaces that the testbench observes. It is complete enough
to write a reference model from. Where it is silent, the behaviour is not part
of the contract.

Fixed sizes are four streams, two sources, sources up to 8192x4096, outputs from
256x256 up to 4096x4096, scale from 0.25 to 2.0 source pixels per output pixel
on each axis, 128x16 output blocks and 40-bit AXI addresses. Every port runs on
``i_clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 10 8 56

   * - port
     - width
     - dir
     - description
   * - ``i_clk``
     - 1
     - in
     - the only clock, 360 MHz
   * - ``i_rst_n``
     - 1
     - in
     - synchronous active-low reset, see Reset
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - 1 each
     - in
     - APB4 slave control
   * - ``i_paddr``
     - 12
     - in
     - byte address, bits 1:0 ignored
   * - ``i_pwdata``, ``o_prdata``
     - 32 each
     - in, out
     - APB4 data
   * - ``i_pstrb``
     - 4
     - in
     - byte strobes, a lane with its strobe low keeps its value
   * - ``i_pprot``
     - 3
     - in
     - accepted and ignored
   * - ``o_pready``, ``o_pslverr``
     - 1 each
     - out
     - see Registers
   * - ``i_imu_tvalid``, ``o_imu_tready``
     - 1 each
     - in, out
     - AXI4-Stream of gyro samples, one sample per beat
   * - ``i_imu_tdata``
     - 128
     - in
     - sample payload, see Orientation
   * - ``i_timebase``
     - 64
     - in
     - free-running monotonic timebase, one tick per unit of every stamp
   * - ``i_sof[s]``
     - 2 x 1
     - in
     - start-of-frame pulse of source ``s``
   * - ``i_sof_buf[s]``
     - 2 x 2
     - in
     - buffer index of the frame starting, sampled with ``i_sof``
   * - ``i_sof_stamp[s]``
     - 2 x 64
     - in
     - timebase stamp of the start of exposure of row 0, sampled with ``i_sof``
   * - ``i_rows_released[s]``
     - 2 x 13
     - in
     - rows of the current frame written by the producer; zero in the cycle of
       ``i_sof`` and never decreasing until the next one
   * - ``i_trigger[n]``
     - 4 x 1
     - in
     - frame trigger pulse of stream ``n`` (display frame start); the
       ``i_timebase`` of its cycle is the frame's event stamp
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``
     - 
     - 
     - AXI4 write channels, 256-bit data, 2-bit ID, 40-bit address
   * - ``o_axi_ar*``, ``i_axi_r*``
     - 
     - 
     - AXI4 read channels, 256-bit data, 2-bit ID, 40-bit address
   * - ``o_written_rows[n]``
     - 4 x 13
     - out
     - output rows of stream ``n`` whose writes have all been acknowledged
   * - ``o_written_buf[n]``
     - 4 x 2
     - out
     - destination buffer index of the frame those rows belong to
   * - ``o_irq``
     - 1
     - out
     - level interrupt, OR of the enabled status bits

The AXI ports carry the usual signal set: ``id``, ``addr``, ``len``, ``size``,
``burst``, ``cache``, ``prot`` and ``qos`` on each address channel, ``data``,
``strb`` and ``last`` on write data, ``id`` and ``resp`` on responses, ``data``
and ``last`` on read data. Every burst is INCR with ``size`` 5 (32 bytes).
``cache`` is 4'b0011 and ``prot`` 3'b000. The ID of every transaction is the
stream number. Reads are 64-byte lines (``len`` 1). Writes never cross a 4 KB
boundary.

The blocks of a band of 16 output rows are written in either order across the
band. ``o_written_rows[n]`` covers a band only once every block of the band
has its write responses, so the display controller reads no row beyond it.

Reset
-----

The block has one clock and one reset. Reset takes effect at the first rising
edge of ``i_clk`` that samples ``i_rst_n`` low. From that edge on,
``o_imu_tready``, ``o_pready``, ``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_arvalid``, ``o_axi_bready``, ``o_axi_rready`` and ``o_irq`` are low,
``o_written_rows`` and ``o_written_buf`` are zero, and no port accepts a
transfer. Before the first such edge after power-up these outputs are unknown,
so the system must hold ``i_rst_n`` low for at least one clock edge (we use
eight).

Let E0 be the first rising edge that samples ``i_rst_n`` high, and r the
cycle that it ends. The units stay in reset at E0 and E1 and leave it at E2.
The ready outputs and the AXI valids may first be high in the cycle that
follows E2 (r + 3). An APB setup phase may be driven in r + 2 (or earlier).
One in r + 2 completes in r + 3 for a write and in r + 4 for a read, which
always takes one wait state. An access set up earlier, or held through reset,
completes as one set up in r + 2 (see Registers).

Reset returns every unit to idle, empties every queue and history, clears
status and counters, and sets every register to its reset value. A transaction
that was in flight on the AXI port when reset was asserted is abandoned, so the
system must reset the interconnect with the block.

Geometry and number formats
---------------------------

Coordinates
~~~~~~~~~~~

Source and output pixels are addressed by their sample index. A coordinate in
the sample-center system has the center of sample ``i`` at ``i``. Crop edges are
given in the edge system, in which the left edge of sample 0 is at 0, so an edge
coordinate ``e`` is the center coordinate ``e - 0.5``.

Vertex and source coordinates are signed two's-complement numbers of 24 bits
with 8 fraction bits (range -32768 to 32768 - 1/256). They name a point in the
luma plane of the source in the sample-center system unless stated otherwise.

Camera and orientation
~~~~~~~~~~~~~~~~~~~~~~

A camera frame has x to the right, y down and z along the optical axis. An
orientation is a unit quaternion ``q = (w, x, y, z)`` with Hamilton product; it
rotates camera-frame vectors into the world frame, ``v_w = q v_c q*``, and
``R(q)`` is the matching rotation matrix. Each component is a signed 32-bit Q2.30
number. Gyro rates are body rates in the camera frame of each source, so the
orientation integrates as ``q <- q (1, w dt / 2)``.

For a source with intrinsics ``fx``, ``fy``, ``cx``, ``cy`` (center system), a
source pixel ``(xs, ys)`` views the camera-frame direction
``((xs - cx) / fx, (ys - cy) / fy, 1)``. The virtual camera of a stream has the
same intrinsics as its source.

Output mapping
~~~~~~~~~~~~~~

Output pixel ``(u, v)`` of a stream first maps to the crop point

.. code-block:: text

   xc = crop_x + scale_x * (u + 0.5) - 0.5
   yc = crop_y + scale_y * (v + 0.5) - 0.5

(``crop_x`` and ``crop_y`` in the edge system). The crop point is a direction
``d_v`` of the virtual camera. With measured orientation ``q_m`` and virtual
orientation ``q_v`` the source direction is ``d_s = R(q_m)^T R(q_v) d_v`` and the
source point is ``xs = fx d_s.x / d_s.z + cx``, ``ys = fy d_s.y / d_s.z + cy``.
How ``q_v`` and ``q_m`` are found is given under Orientation and Mesh.

A stream with late latch on (``ll_en``) takes its virtual camera at the
display's scan-out instead of at the exposure. Each vertex row has a scan-out
time, given by the frame's event stamp and two stream registers. An
orientation that a row needs past its horizon is extrapolated from the gyro
data up to that horizon alone, so the output does not depend on the load or
the errors of other streams. With stabilization off every vertex row has
its own virtual camera, and with it on the smoothed camera of row 0 serves the
frame. Orientation (Extrapolation, Late latch) and Mesh (Late latch) give the
rules. A stream whose ``ll_en`` has been clear since reset gives output
bit-identical to that of the engine without late latch (Orientation, Late
latch, says what a stream that clears it gives).

Mesh grid
~~~~~~~~~

Each stream frame has 33x17 vertices on a 32x16 grid of cells. The cell size in
output pixels is ``cell_w = (out_w + 31) >> 5`` and ``cell_h = (out_h + 15) >> 4``,
so the grid covers the output and may reach past its right and bottom edges.
Vertex ``(i, j)`` (column ``i`` from 0 to 32, row ``j`` from 0 to 16) is the source
point of output position ``(i cell_w, j cell_h)``.

Coordinate interpolation
~~~~~~~~~~~~~~~~~~~~~~~~

Every per-pixel coordinate is interpolated bilinearly from the four vertices of
the pixel's cell, evaluated directly for each pixel. The rule below is exact; the
reference model reproduces every bit.

.. code-block:: text

   RX = floor((2^20 + floor(cell_w / 2)) / cell_w)      (and RY from cell_h)
   i  = floor(u / cell_w),   ax = u - i * cell_w
   j  = floor(v / cell_h),   ay = v - j * cell_h
   wx = (ax * RX + 2^7) >> 8                           (0 <= wx < 4096)
   wy = (ay * RY + 2^7) >> 8
   Ci = V(i, j)   * (4096 - wy) + V(i, j+1)   * wy      (exact, per coordinate)
   Ci1= V(i+1, j) * (4096 - wy) + V(i+1, j+1) * wy
   P  = (Ci * (4096 - wx) + Ci1 * wx + 2^23) >>> 24     (8 fraction bits)

``>>>`` is an arithmetic shift (floor). ``x`` and ``y`` are interpolated
separately with the same weights.

Chroma siting
~~~~~~~~~~~~~

Frames are 4:2:0 with MPEG-2 siting. Chroma sample ``(k, l)`` of a plane sits at
luma position ``(2k, 2l + 0.5)``. Output chroma sample ``(m, n)`` therefore takes
the mesh at output position ``(2m, 2n + 0.5)``, which the interpolation above
evaluates with ``u = 2m``, ``j`` and ``ay`` of ``v = 2n`` and

.. code-block:: text

   wy = ((2 * ay + 1) * RY + 2^8) >> 9

The result ``(xs, ys)`` is converted to chroma-plane coordinates with
``xcp = xs >>> 1`` and ``ycp = (ys - 128) >>> 1`` (raw 8-fraction-bit values).
Source width and height are even. The chroma plane of a ``W`` x ``H`` source is
``W/2`` x ``H/2`` pairs, each a Cb sample followed by a Cr sample.

Sample formats
~~~~~~~~~~~~~~

NV12 samples are 8-bit bytes, range 0 to 255. P010 samples are 16-bit
little-endian words holding a 10-bit value in bits 15:6; bits 5:0 are ignored on
read and written as zero, and the range is 0 to 1023. Both planes of a frame have
the same pitch. The chroma plane starts ``chroma_offset`` bytes after the luma
plane.

Resampling
~~~~~~~~~~

A plane coordinate ``c`` (raw, 8 fraction bits) splits into a tap origin and a
6-bit phase:

.. code-block:: text

   p  = (c + 2) >>> 2          (1/64 units, round half up)
   i0 = p >>> 6
   ph = p & 63

Bicubic uses taps ``i0 - 1`` to ``i0 + 2`` with weights ``C[ph][0..3]``. Bilinear
uses taps ``i0`` and ``i0 + 1`` with weights ``256 - 4 ph`` and ``4 ph``, which is
the same 4-tap form with outer weights of zero. A tap index outside the plane is
replaced by the nearest edge index (``0`` or ``N - 1``), on each axis separately.

The Catmull-Rom table is built from, with ``t = ph / 64``,

.. code-block:: text

   c0 = (-t^3 + 2 t^2 - t) / 2      c1 = (3 t^3 - 5 t^2 + 2) / 2
   c2 = (-3 t^3 + 4 t^2 + t) / 2    c3 = (t^3 - t^2) / 2

Let ``a = 1`` for ``ph < 32`` and ``a = 2`` otherwise. ``C[ph][k]`` is
``256 c_k`` rounded to nearest, ties away from zero, for every ``k`` other than
``a``, and ``C[ph][a] = 256`` minus the sum of the other three, so every phase
sums to exactly 256.

The filter is separable, horizontal first. For the four tap rows ``r``,
``h_r = sum_k C[phx][k] * S(row_r, col_k)``, kept exact. The vertical pass gives
``s = sum_r C[phy][r] * h_r`` and the output sample is
``clamp((s + 2^15) >>> 16, 0, MAX)`` with ``MAX`` 255 for NV12 and 1023 for P010.
Cb and Cr are filtered separately with the same chroma coordinate.

Output layout
~~~~~~~~~~~~~

The output frame of a stream has its source's format. Luma sample ``(u, v)`` of
destination buffer ``b`` is at
``dst_base + b * dst_stride + v * dst_pitch + u * bps`` with ``bps`` 1 for NV12
and 2 for P010. Chroma pair ``(m, n)`` is at
``dst_base + b * dst_stride + dst_chroma_offset + n * dst_pitch + 2 m * bps``.

Source lines
~~~~~~~~~~~~

The cache holds 64-byte lines. Line ``(source, buffer, plane, row, col)`` is at
``base + buffer * buf_stride + (plane ? chroma_offset : 0) + row * pitch + 64 col``
where ``row`` counts rows of that plane. ``base``, ``buf_stride``,
``chroma_offset`` and ``pitch`` are multiples of 64, so a line never crosses a
4 KB boundary and its first beat holds bytes 0 to 31. A chroma row ``l`` holds chroma of luma
rows ``2l`` and ``2l + 1`` and counts as released once luma row ``2l + 1`` is.

Reads and released rows
~~~~~~~~~~~~~~~~~~~~~~~

A line of luma row ``r`` needs ``r + 1`` released rows, and a line of chroma
row ``l`` needs ``2l + 2``. While the source frame that stream ``n`` reads is
being written (Frames, Source frames), a read of the stream is granted for the
AR channel only in a cycle ``g`` in which ``i_rows_released[s]`` of cycle
``g - 1`` is at least the need of its line. It is first presented on AR
(``ARID`` ``n``) in cycle ``g + 2`` if ARREADY was high in the cycles before,
so with ARREADY held high every read first presented in cycle ``p`` needs at
most ``i_rows_released[s]`` of cycle ``p - 3``. Under AR backpressure up to
three granted reads wait in front of AR and are presented in grant order later.

The count of a frame being written normally only grows, so this holds without
any wait. After a lost SOF the count falls (Frames, Source frames). Reads of
lines above the fallen count, from lookups made before the planner saw the
fall, are not granted until the count covers them again, and other reads of
the stream queued behind them wait as well. They are then read normally, so
nothing is lost or read twice. A frame that is complete has every row released. When a
stream's frame is dropped while such reads wait, they complete without a bus
read.

Preview latency
~~~~~~~~~~~~~~~

The latency of a band of 16 output rows of a PREVIEW stream runs from the
cycle in which ``i_rows_released`` of its source first reaches the band's last
needed row to the cycle in which ``o_written_rows`` of the stream first covers
the band. The last needed row is the highest source row of any tap of any
pixel of the band, for chroma the luma row ``2l + 1`` of chroma row ``l``,
clamped to the source. The requirements bound this latency at 11,000 cycles
for every band whose last needed row is released after the stream's frame has
begun. A viewfinder that begins its frames at the source SOF and follows the
producer has every band released after its start, so the bound applies to
every band of each of its frames.

The bound holds only for a stream programmed as a viewfinder: its lead by the
rule of Mesh, Viewfinder lead, and its token bucket by the rule of Frames, so
that a whole band can issue at strict priority.

A frame that re-reads a complete source frame has no band released after its
start. Its bands are reported as a time from the frame start with no bound. A
120 Hz viewfinder over a 60 Hz source therefore takes two streams of the same
source. The viewfinder stream follows every SOF. A second stream of class
BULK, with its own ways and MSHR quota, takes the last complete frame at the
display's in-between trigger and writes the frames between, so its backlog
never delays a viewfinder band. The display controller takes each frame from
``o_written_rows`` and ``o_written_buf`` of the stream that wrote it
(Registers, Firmware example).

Sections
--------

.. include:: spec/registers.rst
.. include:: spec/frames.rst
.. include:: spec/orientation.rst
.. include:: spec/mesh.rst
.. include:: spec/planner.rst
.. include:: spec/cache.rst
.. include:: spec/execute.rst
