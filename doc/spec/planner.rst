Coordinates and fetch planning
------------------------------

Two units read the mesh. The coordinate unit (``kv_coord``) turns each block
that the scheduler issues to execute into a stream of coordinate beats, four
luma pixels and one chroma pair per clock. The planner (``kv_planner``) takes
each block earlier, when the scheduler dispatches it, works out which source
lines the block can touch and looks them up in the tile cache, row by row, as
the producer releases the rows. Both evaluate coordinates with the
interpolation rule of Coordinate interpolation above, so the planner's
footprint is built from the same numbers that the resampler later sees.

The planner is built from ``kv_planner`` (walk engine and responses),
``kv_plan_slots`` (the state of every slot, its lookups in flight and its
resume point), ``kv_plan_choice`` (walk choice and the oldest block of each
stream), ``kv_plan_retry`` (retry timer, freed ways and the footprint overflow
report), ``kv_plan_done`` (walk completion), ``kv_plan_jobs`` (footprint job
choice, cell constants and the footprint store), ``kv_plan_fp`` (the footprint
of one block, with ``kv_blk_geom`` and the corner interpolation
``kv_plan_corner``), ``kv_plan_step`` (one step of a walk) and
``kv_plan_lookup`` (line addresses, the lookup port and the lookups in
flight).

Ports
~~~~~

Both units run on ``i_clk`` with the synchronous reset. Per-stream inputs are
arrays indexed by stream.

.. list-table:: Coordinate unit
   :header-rows: 1
   :widths: 30 10 60

   * - port
     - dir
     - description
   * - ``i_stream_cfg[n]``, ``i_stream_drop[n]``
     - in
     - active bank (``out_w``, ``out_h``) and the drop pulse of stream ``n``
   * - ``i_blk_valid``, ``o_blk_ready``, ``i_blk``
     - in, out, in
     - blocks issued to execute (``block_t``)
   * - ``o_mrd_valid``, ``o_mrd_stream``, ``o_mrd_col``, ``i_mrd_data[slot]``
     - out, out, out, in
     - mesh read port A, data ``MESH_RD_LAT`` cycles after the request
   * - ``o_beat_valid``, ``i_beat_ready``, ``o_beat``
     - out, in, out
     - coordinate beats (``coord_beat_t``)

.. list-table:: Planner
   :header-rows: 1
   :widths: 30 10 60

   * - port
     - dir
     - description
   * - ``i_stream_cfg[n]``, ``i_frame[n]``, ``i_stream_drop[n]``
     - in
     - active bank (sizes, ``interp``, ``cls``, ``source``), frame record
       (source settings and ``src_buf``) and drop pulse
   * - ``i_plan_valid``, ``o_plan_ready``, ``i_plan``
     - in, out, in
     - blocks dispatched for planning (``block_t``)
   * - ``o_walk_done_valid``, ``o_walk_done``
     - out
     - one-cycle pulse with a block whose walk is complete, in block order
       within a stream
   * - ``i_rows_avail[n]``, ``o_row_wait[n]``
     - in, out
     - released luma rows of the frame read, and the producer-wait flag
   * - ``i_retired_seq[n]``, ``i_mesh_rows[n]``
     - in
     - oldest unretired block, and vertex rows of the frame stored so far
   * - ``o_mrd_valid``, ``o_mrd_stream``, ``o_mrd_col``, ``i_mrd_data[slot]``
     - out, out, out, in
     - mesh read port B
   * - ``o_pf_valid``, ``i_pf_ready``, ``o_pf``
     - out, in, out
     - line lookups (``pf_req_t``)
   * - ``i_pf_rsp_valid``, ``i_pf_rsp``
     - in
     - lookup responses (``pf_rsp_t``) in lookup order
   * - ``i_pf_lost_valid``, ``i_pf_lost_stream``, ``i_pf_lost_slots``
     - in
     - blocks of a stream, by slot, that lost a line to a takeover
   * - ``i_pf_freed[n]``
     - in
     - one-cycle pulse when a way of stream ``n`` was freed
   * - ``o_fp_err_valid``, ``o_fp_err_stream``
     - out
     - one-cycle pulse with a stream whose block overflowed its ways

Cell constants
~~~~~~~~~~~~~~

Each unit keeps ``cell_w``, ``cell_h``, ``RX`` and ``RY`` for every stream. They
are recomputed by a shift-and-subtract sequence whenever ``out_w`` or ``out_h``
of the stream's active bank differs from the values they were computed for,
which takes about 200 cycles for all four streams. The output size is
registered before the comparison, so the constants still read as current in
the cycle after a bank switch. While the constants of any enabled stream with a
non-zero output size are not current, the coordinate unit accepts no block, so
its ready never depends on the block offered. The planner does not start the
footprint of a block of a stream whose constants are not current. A frame needs
its first mesh rows long before that, so the wait is not seen in normal
operation.

Mesh reads
~~~~~~~~~~

A block ``(bx, by)`` of a stream covers output columns ``128 bx`` to
``min(128 bx + 127, out_w - 1)`` and rows ``16 by`` to
``min(16 by + 15, out_h - 1)``. We call its width ``W_b = 4 Q`` (``Q`` quads per
row) and its height ``R``. Its pixels lie in cell columns ``i_f`` to ``i_l`` and
cell rows ``j_f`` to ``j_l``, where ``i_f = floor(128 bx / cell_w)`` and
``j_f = floor(16 by / cell_h)``. Because ``cell_w >= 8`` and ``cell_h >= 16``,
a block spans at most 16 cell columns and two cell rows.

Both units read vertex columns ``i_f`` to ``min(i_f + 16, 32)`` once per block,
one column per cycle, and keep vertex rows ``j_f`` to ``j_f + 2`` of each
column. The planner starts the footprint of a block only when
``i_mesh_rows[n] > j_l + 1``, so every vertex row it reads is stored. The
coordinate unit has no such check, because a block reaches execute only after
its walk is complete, and the scheduler keeps the vertex rows of the oldest
unretired block in the ring.

Coordinate beats
~~~~~~~~~~~~~~~~

Beat order
^^^^^^^^^^

A block of ``Q`` quads and ``R`` rows is sent as exactly ``Q R`` beats. Beat
``t`` (from 0) carries luma quad ``t mod Q`` of block row ``floor(t / Q)`` and
chroma pair ``t mod 2Q`` of block chroma row ``floor(t / 2Q)``. Luma therefore
runs in raster order over the block, and chroma runs in raster order over the
block's ``2Q`` by ``R/2`` chroma pairs, one pair per beat, and both end on the
same beat.

.. list-table:: Fields of beat ``t`` of block ``(bx, by)``
   :header-rows: 1
   :widths: 20 80

   * - field
     - value
   * - ``stream``, ``seq``, ``bx``, ``by``
     - copied from the block
   * - ``row``, ``quad``
     - ``floor(t / Q)``, ``t mod Q``
   * - ``crow``, ``ccol``
     - ``floor(t / 2Q)``, ``t mod 2Q``
   * - ``row_last``
     - ``quad == Q - 1``
   * - ``crow_last``
     - ``ccol == 2Q - 1``
   * - ``block_last``
     - ``t == Q R - 1``
   * - ``luma[k]``
     - the luma-plane coordinate of output pixel
       ``(u, v) = (128 bx + 4 quad + k, 16 by + row)``
   * - ``chroma``
     - the chroma-plane coordinate of output chroma pair
       ``(m, n) = (64 bx + ccol, 8 by + crow)``, sited and converted as in
       Chroma siting

Every coordinate follows the rule of Coordinate interpolation bit for bit.
Nothing is accumulated from one pixel to the next. The cell index and the
offset in the cell (``i``, ``ax``, ``j``, ``ay``) are found by stepping integer
counters, and the coordinate itself is evaluated afresh for every pixel.

Flow
^^^^

The unit accepts a block on ``i_blk_valid`` and ``o_blk_ready`` while it has a
free block buffer (four buffers) and the cell constants are current. It reads
the block's vertex columns while earlier blocks are still being sent, so it
sends one beat per clock across cell boundaries, row ends and block ends
whenever ``i_beat_ready`` allows. The one
exception is a block that needs more vertex columns than the two blocks before
it have beats together, which only happens when two blocks of a single quad
width meet a full block. The latency from a block to its first beat is not part
of the contract. ``o_beat_valid`` stays high, with the beat unchanged, until the
beat is taken.

Drop
^^^^

From the cycle in which ``i_stream_drop[n]`` is high, no beat of a block of
stream ``n`` taken before that cycle is offered, so a beat of that stream
presented in the drop cycle is withdrawn. The unit forgets those blocks,
whether queued, being read or being sent. A block of stream ``n`` offered in
the drop cycle is taken and discarded. Blocks offered after the drop cycle are
handled normally.

Footprint
~~~~~~~~~

Strips and points
^^^^^^^^^^^^^^^^^

The planner splits a block into strips of 32 output columns. Strip ``k`` holds
block columns ``32 k`` to ``min(32 k + 31, W_b - 1)``, so a full block has four
strips. Each strip is split further at every cell column and cell row boundary,
so every piece lies inside one bilinear cell. Bilinear interpolation maps a
rectangle inside one cell into the convex hull of its corner images, and the
weights grow monotonically with ``ax`` and ``ay``, so the corners of the pieces
bound every pixel. A piece that spanned a cell boundary would not be bounded by
its corners, because the mesh bends there.

The corners are evaluated at these output positions, for a strip from column
``u_s`` to ``u_e`` and for the block rows ``v_s = 16 by`` to
``v_e = 16 by + R - 1``:

* columns: ``u_s``, every ``b cell_w`` with ``u_s < b cell_w <= u_e``, and
  ``u_e``;
* rows: ``v_s``, ``(j_f + 1) cell_h`` if it is at most ``v_e``, and ``v_e``.

A cell boundary is evaluated once, at the first pixel of the cell to its right
or below, where the weight is zero. That value equals the limit of the cell on
the other side, so one point serves both pieces.

At each point ``(u, v)`` the planner evaluates two coordinates in the luma
plane. The luma coordinate uses ``i``, ``ax``, ``j`` and ``ay`` of the point and
``wy`` as in Coordinate interpolation, so every luma point is a pixel of the
block.

The chroma coordinate is evaluated at the chroma pairs in the corners of the
pieces. Pairs sit on even ``u`` and even ``v``, at the sited position
``v + 0.5``. Because ``out_w`` is a multiple of 4 and ``out_h`` is even, the
last column ``u_e`` of a strip and the last row ``v_e`` of a block are odd, and
the last pairs lie one pixel before them. The chroma coordinate therefore uses
the ``i``, ``j`` and vertices of the point with the offsets and weights below,
and is then converted to the chroma plane.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - point
     - chroma offset or weight
   * - column ``u_e``
     - ``ax - 1``, or ``ax`` when ``ax = 0``
   * - any other column
     - ``ax``
   * - row ``v_s``
     - chroma ``wy`` of Chroma siting for ``ay``
   * - cell row boundary
     - ``wy = 0``
   * - row ``v_e``
     - chroma ``wy`` for ``ay - 1``, or ``wy = 0`` when ``ay = 0``

An offset of zero at ``u_e`` or ``v_e`` means that the point is the first pixel
of a cell and the last pair lies in the cell before, which needs an odd cell
size. The weight of zero then gives the boundary value, which bounds that
cell.

Box growth and clamping
^^^^^^^^^^^^^^^^^^^^^^^

For each strip and plane the planner takes the smallest and largest coordinate
over the points, ``x_min`` to ``x_max`` and ``y_min`` to ``y_max`` (raw values
with 8 fraction bits). The tap range on each axis is

.. code-block:: text

   lo = ((c_min + 2) >>> 8) - A
   hi = ((c_max + 2) >>> 8) + B

with ``A = 1``, ``B = 2`` for bicubic and ``A = 0``, ``B = 1`` for bilinear, and
``(c + 2) >>> 8`` being the tap origin ``i0`` of Resampling.

The range needs no rounding allowance. Within a piece the weights of every
pixel or pair lie between the weights of its corners, and the exact sum of
Coordinate interpolation is bilinear in ``wx`` and ``wy``, so it takes its
extremes at the corners. A pixel is rounded exactly like a corner, and the
rounding, the conversion to the chroma plane and the tap origin never
decrease, so every tap lies between ``lo`` and ``hi``. The box ends at the
highest row and column that a tap reaches whenever its extreme corner is a
pixel or a pair. That always holds for luma, and for chroma unless the extreme
corner is a cell boundary that falls between pairs.

Both ends are then
clamped to the plane, ``0`` to ``N - 1``, separately. For luma ``N`` is the
source width or height, and for chroma half of it. A box entirely outside the
source collapses onto the edge row or column, which is where edge replication
reads.

Line set
^^^^^^^^

A box with tap rows ``r_lo`` to ``r_hi`` and tap columns ``x_lo`` to ``x_hi``
needs the lines of rows ``r_lo`` to ``r_hi`` and line columns ``c_lo`` to
``c_hi``:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - plane
     - ``c_lo``
     - ``c_hi``
   * - luma
     - ``(x_lo bps) >> 6``
     - ``(x_hi bps) >> 6``
   * - chroma
     - ``(2 x_lo bps) >> 6``
     - ``(2 x_hi bps) >> 6``

The line set of a block is the union of the line sets of its strips in both
planes. It holds every line that the window loader looks up for the block's
beats. The block's producer gate is the number of luma rows that must be
released before the whole set may be read, ``max(R_L + 1, 2 R_C + 2)``, where
``R_L`` and ``R_C`` are the highest luma and chroma rows in the set.

Walk
~~~~

Lookups
^^^^^^^

Each lookup names one line. ``o_pf.tag`` holds the stream's ``source``, the
frame's ``src_buf``, the plane, the plane row and the line column, and
``o_pf.addr`` holds the byte address of Source lines. ``o_pf.seq`` is the
block's sequence number, and ``o_pf.oldest`` is set when the block is the
oldest block of its stream that has not been reported. The flag is computed a
few cycles before the lookup leaves, so it can be low for a lookup sent just
after an older block completed, but it is never set for a block that has an
older one still being walked. ``o_pf_valid`` stays high, with the lookup
unchanged, until it is taken. At most 32 lookups are between the walk and
their responses.

Row order
^^^^^^^^^

A block is walked one plane row at a time. Its luma rows run from the lowest
``r_lo`` to the highest ``r_hi`` over its strips and its chroma rows likewise.
The two planes are merged by the release count each row needs, ``r + 1`` for
luma row ``r`` and ``2 l + 2`` for chroma row ``l``, the luma row going first
when both need the same count. A line is sent only when the count of its row
is at most ``i_rows_avail[n]`` as registered one cycle earlier and
``i_rows_avail[n]`` is not below that registered value. The count normally
only grows, but it falls after a lost SOF. A walk whose current row is no
longer released then pauses at its current line, and the block waits for the
row like any other. No lookup leaves the walk engine naming a luma row ``r``
with ``r >= i_rows_avail[n]`` or a chroma row ``l`` with
``2 l + 2 > i_rows_avail[n]`` in that cycle. Up to three lookups that had left
the walk engine before the count fell can still be offered. The cache answers
them as usual, and the read master holds the reads of their misses until the
count covers them again (Read master, Released rows, in the tile cache).

Within a row the strips are visited from left to right, and each strip whose
row range holds the row sends its line columns ``c_lo`` to ``c_hi`` in
increasing order. Lines that the previous strip of the same row has already
covered are skipped: when a strip's ``c_lo`` lies inside the run of columns
just sent, the strip continues from the end of that run, and a strip entirely
inside it sends nothing. Any other strip sends its whole range, so a line can
be looked up twice when the strips overlap in an unusual order. Lookups are
idempotent, so that costs only a cycle.

Choosing the work
^^^^^^^^^^^^^^^^^

The planner has one walk engine, which sends at most one lookup per clock, and
keeps a resume point (plane rows, strip and line column) for every block in
each stream's lookahead. A block can be walked when its footprint is ready,
its next row is released, it is not waiting after a refusal and no earlier
lookup of it is outstanding after a refusal. Within a stream the engine takes
the oldest block that can be walked, so a block stopped at an unreleased row
lets the rows of later blocks go ahead. Among streams it takes first those
whose candidate block has not been refused since its dispatch, then the
others, and within each group PREVIEW streams ahead of BULK streams, rotating
among streams of the same class. A block counts as refused from a refusal
until its refused line is answered ``PF_DONE``, and the oldest walk of a
stream never counts as refused, so a stream's oldest walk is never held
behind another stream's new walks. One stream's retries therefore never hold
off another stream's new walks. The class is taken from the active bank
through a register, so in the cycle after a bank switch the streams are still
ordered by the old class.

The engine stays with a block to the end of the current row. It then moves on
when the next row is not released, when the stream waits after a refusal, when
another stream of the same or a higher class has work, or when an older block
of the same stream can be walked. Ending a row costs one cycle, a strip that
sends nothing one cycle, and switching blocks two more.

``o_row_wait[n]`` is high, one cycle after the fact, while some block of
stream ``n`` has a ready footprint, has rows left to send and is stopped
because its next row is not released.

Footprints are computed by a separate engine, one block at a time, in order
within a stream. It serves the stream whose oldest block without a footprint
has its vertex rows stored, PREVIEW first. A block takes about 30 cycles of
set-up and mesh reads, one cycle for every point and about 14 cycles to
finish, so between 50 and 115 cycles. When the vertex rows of that block are
not stored yet, the stream is passed over until ``i_mesh_rows[n]``, as
registered one cycle earlier, reaches the count it needs. The count is
compared again when the engine takes the block.

Responses
^^^^^^^^^

Responses arrive in lookup order. ``PF_DONE`` completes its line. On a
refusal the block's resume point is set back to the refused line. Responses
to lookups of that block sent after the refused line are ignored, and the
block is not walked again until they have all arrived. What the block waits
for depends on the answer:

* ``PF_RETRY_WAY`` of a block that is not the oldest walk of its stream: the
  block waits for ``i_pf_freed[n]``, because only a retirement or an error fill
  gives it a free way, or until it becomes the oldest walk. It takes no walk
  cycles meanwhile. A refusal answered in the cycle of a freed pulse or in the
  two cycles after it was classified before the way was freed, so the block
  does not wait.
* ``PF_RETRY_WAY`` of the oldest walk: the ways it may not take are pending
  or held by older blocks that have not retired, so the block waits like an
  MSHR refusal, for a fill or a retirement.
* ``PF_RETRY_MSHR``: the whole stream waits, because its quota covers all its
  blocks. The stream and its blocks are released when ``i_retired_seq[n]``
  changes, because a retirement frees MSHRs, or after 64 cycles, because a
  fill completing in the cache is not seen at the planner's ports.

Other blocks and streams go on meanwhile.

A takeover report names blocks by slot. Each named block of the stream that
is in the planner must walk again. It is not walked until every lookup of it
has been answered, and it then starts again from its first line, so the lost
line is looked up once more. Lines it still holds are hits.

``PF_FOOTPRINT`` (the cache's footprint overflow, see Prefetch lookups in the
tile cache) is handled like ``PF_RETRY_WAY`` for the block, and in addition the
stream stops: the walk engine leaves a block of the stream at once and takes
none until ``i_stream_drop[n]``. An answer counts when it would count as a
refusal, that is when its stream has not been dropped since the lookup and no
earlier refusal of the same block is still being answered. The first such
answer of the stream raises ``o_fp_err_valid`` for one cycle with
``o_fp_err_stream``, in the cycle after ``i_pf_rsp_valid``, unless the stream
is dropped in the cycle of the answer. Later answers of the stream are not
reported again until its drop. The scheduler is expected to drop the frame with
``ERR_FOOTPRINT``. Up to three lookups of the stream that are already past the
walk engine can still be offered after the report. The drop clears the stop,
so the next frame is planned normally, and other streams never wait for it.

A block's walk is complete once every line of its set has been answered with
``PF_DONE`` and it has lost none since. A refused line counts only when a
later lookup of it is answered with ``PF_DONE``. ``o_walk_done_valid`` pulses
for one cycle with a block whose walk is complete once every older block of
its stream has been reported, so a stream's blocks are reported in order and
at most one block per cycle. The block leaves the planner then. A block that
finished its walk but waits behind an older one stays in the planner, where a
takeover can still send it back. A reported block is older than every walk of
its stream, and the cache never takes a line from a block at or before the
oldest walk, so a block handed to the scheduler keeps its lines until it
retires.

Dispatch and drop
^^^^^^^^^^^^^^^^^

A block is stored in slot ``seq mod 16`` of its stream. The scheduler holds at
most 16 blocks of a stream between dispatch and retirement, so the slot is
always free and ``o_plan_ready`` is high in every cycle after reset.
Dispatching a block of one stream therefore never waits for another.

``i_stream_drop[n]`` empties every slot of stream ``n``, stops its footprint
and walk, and clears a stop after a footprint overflow. Lookups of the stream that have not reached ``o_pf`` are removed. A
lookup already offered on ``o_pf`` stays there until it is taken, because the
cache cannot see the drop, and responses to the stream's earlier lookups are
ignored.

Reset
~~~~~

Reset empties both units and clears their cell constants. ``o_blk_ready``,
``o_beat_valid``, ``o_mrd_valid``, ``o_plan_ready``, ``o_pf_valid``,
``o_walk_done_valid``, ``o_fp_err_valid`` and ``o_row_wait`` are low from the
first clock edge that samples the reset. ``o_plan_ready`` rises after the first edge that
samples it released. The coordinate unit takes its first block once the
constants are computed again, about 200 cycles later.
