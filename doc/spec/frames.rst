Frames and scheduling
---------------------

The scheduler decides when each stream begins a frame, which source frame it
reads, and in which order the 128x16 blocks of all streams are planned and
executed. It also turns every fault of a stream into a dropped frame of that
stream alone. It sits between the register block, the producer ports, the
planner, the cache and the execute path.

Source frames
~~~~~~~~~~~~~

Each source keeps two records: the frame being written and the last complete
frame. A record holds the source settings, their generation, the buffer index
and the SOF stamp of its frame. A frame becomes the frame being written at its
SOF and becomes the last complete frame at the next SOF of the same source, so
the producer must have released every row of a frame before it starts the
next one. Before the first SOF after reset neither record exists, and after it
only the frame being written does.

The scheduler pulses ``i_src_switch[s]`` one cycle after every ``i_sof[s]``,
whether or not a source bank is pending, so the source pending bank becomes
active at that SOF and never in the middle of a frame. The record of the new frame takes the active source bank and
generation of the cycle after the switch. A commit that copies source ``s``
and lands in the SOF cycle or in the cycle after it therefore takes effect at
that frame, and a later commit waits for the next SOF.

The source settings of a record include the lens settings and the number of
the table bank that was active at its SOF (see Mesh, Lens distortion
correction). ``o_lens_held[s]`` has one bit per table bank of source ``s`` and
sets the bit of every bank that a record of the source, a waiting event that
copied such a record, or a running stream frame of the source names while its
``lens_en`` is set. A waiting event names its bank until it begins a frame or
is replaced or discarded, also when its frame is then dropped at the check. A
stream frame names its bank from its frame begin until it has been written in
full or dropped and drained. The bits are registered, so a bank is released
one cycle after its last holder.

In the cycle of ``i_sof[s]`` the new frame is the frame being written, with no
rows released. Its released-row count is ``i_rows_released[s]`` until its
source's next SOF.

Two SOFs of one source can arrive in consecutive cycles. The first frame of
such a pair is complete from the second SOF, like any other frame, although
its records and its event reach the scheduler only after that SOF. A stream
that takes it reads it with ``o_rows_avail[n]`` at its height and waits for
no row. A trigger in the cycle of the first SOF with ``trig_rows`` zero takes
that frame, and a trigger in the cycle of the second SOF takes the second
frame, which is being written.

The engine knows frames only by their SOF. A lost SOF pulse is not detected.
The frame being written keeps its record and its buffer index, and
``o_rows_avail[n]`` of a stream that reads it follows ``i_rows_released[s]``
down and up again, one cycle late as always (so in the cycle in which the count
falls it still shows the higher count), so the planner waits for the rows to be released once more
and then reads them from the buffer of the record. If the count does not rise
for ``prod_timeout`` cycles while the planner waits, the frame is dropped with
``ERR_PROD_TIMEOUT``. The next SOF that arrives starts a new frame as usual.

Start-of-frame events
~~~~~~~~~~~~~~~~~~~~~

A stream's start-of-frame event is the SOF of its source when ``trigger`` is
``TRIG_SOF``, and its ``i_trigger[n]`` pulse when ``trigger`` is ``TRIG_EXT``.
The source, the trigger mode and ``trig_rows`` are taken from the stream's
pending bank if it has one, and otherwise from its active bank, as they stand
in the cycle after the event. Events are ignored while that bank
has ``enable`` clear and while the stream is blocked by a configuration error
(see Configuration check).

At its event the stream chooses the source frame it will read:

* on ``TRIG_SOF`` the frame that starts with this SOF;
* on ``TRIG_EXT`` the frame being written, if its released-row count in the
  trigger cycle is at least ``trig_rows``, and otherwise the last complete
  frame.

A trigger in the cycle of its source's SOF sees the new frame with no rows
released, so it takes the frame that has just completed unless ``trig_rows``
is zero. An event that finds no record to take is counted as skipped.

The event and a copy of the chosen record wait in a queue of one entry. The
frame begins once the stream's previous frame has been written in full or
dropped and drained, and ``i_rd_busy[n]`` and ``i_mshr_busy[n]`` are both low.
A newer event that finds the entry full replaces it, and the older event counts
as a skipped frame. A waiting event whose buffer is overwritten (an SOF of its
source with the same buffer index) is discarded and also counts as skipped.
The ``frame_skipped`` event pulses at most once per cycle.

Every event has a stamp, which late latch uses (Mesh, Late latch). A
``TRIG_SOF`` event has the SOF stamp of the frame that starts, the
``i_sof_stamp[s]`` sampled with ``i_sof[s]``. A ``TRIG_EXT`` event has the
value of ``i_timebase`` in the cycle in which ``i_trigger[n]`` is high at the
port, which the scheduler captures there because it sees the event later. The
stamp waits in the queue with its event and is replaced with it, and
``o_frame[n].event_stamp`` is the stamp of the event that began the frame. It
is set whatever ``ll_en`` is. ``o_frame[n].reread`` is set when that event took the last
complete frame of its source, and clear when it took the frame being written;
late latch and the mesh row order tell a re-read frame from a following one
by it (Mesh, Late latch and Scheduling of row jobs).

The scheduler sees each SOF and trigger two cycles after the port, together
with the source records of that cycle. Every frame takes the latest event that
lies at least three cycles before its ``o_frame_start[n]``, because an event
that arrives while a frame begin is in progress restarts that begin.

Frame begin
~~~~~~~~~~~

When the frame can begin, the scheduler picks the bank to run with, checks it
against the settings of the chosen record, and applies it. The bank is chosen
as follows, where the record has generation ``g_r`` and a pending bank has
generation ``g_p`` (``o_stream_pend_gen``). Generations are compared modulo
256: ``g_r`` is older than ``g_p`` when ``(g_p - g_r) mod 256`` lies in 1 to
127.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - situation
     - bank used
   * - no pending bank
     - the active bank
   * - pending bank of the record's source, ``g_r`` not older than ``g_p``
     - the pending bank
   * - pending bank, and the record predates it (older generation or other
       source)
     - the active bank if it is enabled and reads the record's source, and
       otherwise none: the event is skipped

The check of the second row is made against the record's settings, which
equal the source bank committed with the stream bank (``o_stream_pend_src``)
when the generations are equal. The third row lets a stream keep running on
its old bank while a source change that was committed with its new bank has not
yet reached the source. If the old bank fails the check against a record of
the old generation, the event is skipped without an error.

A pending bank with ``enable`` clear is applied as soon as the stream has no
frame in progress, without a check and without waiting for an event.

With a bank that passes, the frame begins. ``o_stream_activate[n]`` is
pulsed when the pending bank is used. Two cycles later ``o_frame[n]`` holds the
stream's private copy of the record with ``running`` set, and
``o_frame_start[n]``, ``o_invalidate[n]`` and the ``sof_taken`` event pulse.
The active bank at ``i_stream_cfg[n]`` already holds the new settings in that
cycle. ``frame_id`` is the number of frames begun before this one modulo 256,
and ``dst_buf`` the same number modulo ``dst_count``. Both count from zero after
reset.

A begin runs through the check (three cycles), the handover (one cycle or
more) and an apply cycle. The handover waits for the ways and reserve of the
bank, or refuses the bank by the claim rules (Ways and MSHR reserves). When
the pending bank is used, ``o_stream_activate[n]`` pulses in the cycle after
the apply cycle, two cycles before ``o_frame_start[n]``, from a register. With it come
``o_stream_activate_src[n]`` and ``o_stream_activate_gen[n]``, the source and
generation of the pending bank in the apply cycle, which are those of the bank
that was checked. The register block copies its pending bank only if that bank
still has this source and generation, so no bank reaches the active bank
without passing the check, apart from a bank with ``enable`` clear.

A commit of the stream that lands before the pulse, that is three or more
cycles before ``o_frame_start[n]``, restarts the begin, and the pulse copies
nothing. The restarted begin chooses its bank again by the table above. Its
record usually predates the new generation, so the frame then runs with the
active bank and the new bank waits for a record of its generation. A commit in
the cycle of the pulse or later, that is two or fewer cycles before
``o_frame_start[n]``, stays pending for the next frame. The pulse still copies
the checked bank, and the frame begins with it. The same two rules hold for a
begin on the active bank, which has no pulse. A bank with ``enable`` clear that
is committed two or fewer cycles before ``o_frame_start[n]`` is therefore
applied after the frame that begins. An illegal bank is reported with
``ERR_CONFIG`` at the begin that takes it and never becomes active.

Ways and MSHR reserves
~~~~~~~~~~~~~~~~~~~~~~

Ways and reserved MSHRs move between streams only when they are free. A stream
takes the way mask of the bank it applies in the cycle after the grant of its
handover, so while a frame runs or drains it holds exactly the way mask of its
active bank. Between frames it keeps only the ways that its next frame can
still use. In every cycle in which it has no frame running or draining and no
begin past its grant, it cuts its held ways as follows, from the next cycle:

* to none while a configuration error blocks it or its active bank has
  ``enable`` clear;
* to the ways that the pending mask also contains while a bank is pending;
* in its handover, to the ways that the bank it applies also contains.

Otherwise it keeps the ways of the last bank it applied, also between frames.

A stream holds an MSHR reserve only for a frame. It takes the reserve of its
bank in the cycle after the grant of its handover and releases it in the cycle
of the ``frame_done`` event of that frame, in the cycle of the
``frame_dropped`` event that ends its drain, or when the begin restarts after
the grant. An idle or waiting stream holds no reserve. ``o_reserve_held[n]``
is a register that shows the reserve stream ``n`` holds, and the cache keeps
apart exactly these reserves.

A bank may begin a frame only if its way mask meets no way held by another
stream and its reserve plus the reserves held by the other streams is at most
128. Otherwise the stream stays in its handover (``STATE_WAITING``) with its
event queued. It checks again in every cycle and begins as soon as the other
streams have released what it needs. Only one stream applies a bank in any
cycle, the lowest-numbered one, so two streams can never take the same free
way at once.

Ways that another stream keeps and reserves that can never fit would make that
wait endless, so they are configuration errors. Each stream has two claims,
which are registered and therefore one cycle old where they are used:

* The way claim is the set of ways that the stream will keep. It is empty
  while a configuration error blocks the stream or while its pending bank has
  ``enable`` clear. In a cycle of its handover in which the begin does not
  restart, on a bank other than an active bank used in place of a newer
  pending one, it is the way mask of that bank. Otherwise it is the held ways,
  cut to the pending mask when a bank is pending, and empty while the active
  bank has ``enable`` clear.
* The reserve claim is the least reserve that the stream will hold in its next
  frame. It is zero when the way claim is empty for one of these reasons, and
  it is the reserve of the bank in the same handover cycles. Otherwise it is
  the reserve of its active bank, or the reserve of its pending bank if one is
  pending and that is smaller.

In every handover cycle the bank that the stream applies is refused if its way
mask meets the way claim of another stream, or if its reserve plus the reserve
claims of the other streams is above 128. For an active bank used in place of
a newer pending one, each other stream counts with the larger of the reserve it
holds and its reserve claim, because several such frames taking turns could
otherwise keep a waiting stream out for ever. The bank is refused as in
Configuration check, with ``ERR_CONFIG``, or the event is skipped when the bank
is an active bank used in place of a newer pending one. Both claims of a stream
refused with ``ERR_CONFIG`` are zero from the cycle after the refusal, and a
skipped event leaves the claims as the list above gives them. When several
streams reach this in one cycle, only the lowest-numbered one is refused or
skipped. The others stay in their handovers and are decided again in the next
cycle, against the claims as they then stand.

The stream that would complete an impossible set of banks is therefore the one
refused. A stream that keeps running on its active bank with no bank pending
holds its whole mask between frames, and it is never refused because of the
new bank of another stream. A stream that is not refused waits only for ways
and reserves that other streams hold for frames that they run, drain or have
been granted. While it waits, its claims keep the other streams from beginning
frames that would hold back what it needs, so its wait ends after a bounded
number of their frames, one of each in the examples below. Reserves or ways
swapped between two streams in one commit pass, because each claim keeps only
what both banks of its stream contain. Ways or reserve that move between
streams must therefore be committed in one ``COMMIT`` write, or first for the
stream that gives them up: a bank committed alone that takes ways another
stream keeps is refused at its handover.

Example: stream 1 holds ways 0 to 5 and stream 2 ways 6 and 7, and one commit
gives stream 1 ways 2 to 7 and stream 2 ways 0 and 1. Between frames stream 1
keeps ways 2 to 5 and stream 2 keeps none, and these are their way claims
outside their handovers, so neither new mask meets the claim of the other
stream. If stream 1 reaches its handover while stream 2 still runs its frame,
it waits for ways 6 and 7 until that frame ends, and stream 2 likewise waits
for ways 0 and 1 while stream 1 runs. Otherwise each begins at once. Neither
waits longer than one frame of the other, and no way is ever held by two
streams.

Example: streams 0 and 1 are idle with ways 0 to 3 and 4 to 7, and one commit
gives stream 0 ways 0 to 5 and stream 1 ways 2 to 7. Each keeps its old ways,
which its new mask contains, so the way claims are ways 0 to 3 and ways 4 to
7, and each new mask meets the claim of the other stream. The stream that
reaches its handover first is refused with ``ERR_CONFIG`` and holds no way
from the next cycle, and the other then begins. If both reach it in one
cycle, stream 0 is refused and stream 1 is granted in the next cycle. If
instead only stream 1 is committed, with ways 2 to 5, idle stream 0 keeps ways
0 to 3 and stream 1 is refused at its handover.

Configuration check
~~~~~~~~~~~~~~~~~~~

A bank that breaks one of these rules is never applied. The frame is dropped
with ``ERR_CONFIG`` at once (there is nothing to drain), the old active bank
stays, the stream holds no way from the next cycle, and it ignores events until
a new commit of it is pending. The field rules are decided at the end of the
check and the claim rules (way and reserve claims of the other streams) in
every handover cycle. For a stream that is idle with no read outstanding, an
event at the port in cycle ``t`` therefore reports ``frame_dropped`` in cycle
``t + 7`` when a field rule fails and in cycle ``t + 8`` when a claim rule
fails, one cycle later for each cycle in which a lower-numbered stream is
refused or skipped instead. A stream that already waits in its handover reports it in the
cycle after the one in which it is refused.
``W`` and ``H`` are the record's ``width`` and ``height``, crop values are
Q14.8 and scales Q2.16 as the register map gives them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - field
     - rule
   * - ``out_w``
     - multiple of 4, 256 to 4096
   * - ``out_h``
     - even, 256 to 4096
   * - ``scale_x``, ``scale_y``
     - 0.25 to 2.0 inclusive (``0x04000`` to ``0x20000``)
   * - crop, horizontal
     - ``crop_x - 256 margin_x >= 0`` and
       ``256 crop_x + scale_x out_w + 65536 margin_x <= 65536 W``
   * - crop, vertical
     - the same with ``crop_y``, ``scale_y``, ``out_h``, ``margin_y`` and ``H``
   * - ``way_mask``
     - at least ``F`` ways, with ``F`` the footprint bound of the Cache
       section for the record's format and the two scales, and the table's
       stretch when the record's ``lens_en`` is set, and no way in the way
       claim of another stream (see Ways and MSHR reserves)
   * - lens table, when the record's ``lens_en`` is set
     - ``lens_complete`` set, every stretch value at most 1,024 pixels
       (``0x8000``), ``B <= 704`` in the footprint bound with the table, and
       every point of the crop edges at rest moved by the table inside the
       source (below)
   * - ``mshr_quota``, ``mshr_reserve``
     - ``reserve <= quota <= 128`` and ``quota >= 1``, and ``reserve`` plus the
       reserve claims of the other streams at most 128 (see Ways and MSHR
       reserves)
   * - read and write windows
     - ``rd_win_lo < rd_win_hi`` and ``wr_win_lo < wr_win_hi``
   * - destination
     - ``dst_count`` 1 to 4, ``dst_base``, ``dst_stride``, ``dst_pitch`` and
       ``dst_chroma_offset`` multiples of 256 bytes, and ``dst_pitch`` at least
       ``out_w`` times the bytes per sample of the record's format
   * - ``weight``
     - at least 1
   * - ``bucket_depth``, ``bucket_period``
     - for ``CLASS_PREVIEW`` only: depth 1 to 16, period at least 1

The crop rule is exact and uses the crop edges, so the scaled crop with its
margins lies inside the source on both axes.

No rule of the check reads ``ll_budget``. The smoother lowers the row budget
of each frame to the turn that the margin can hold (Orientation, Late latch).

The crop edges at rest are the four edges of the crop with no correction,
through the centers of the output's outer pixels: ``x = xc(0)`` and
``x = xc(out_w - 1)`` for ``yc(0) <= y <= yc(out_h - 1)``, and ``y = yc(0)``
and ``y = yc(out_h - 1)`` across, with ``xc`` and ``yc`` of Mesh, Vertex
geometry rounded to the nearest 1/256 pixel (ties toward plus infinity).
Along such an edge the interpolated offset is linear within each grid cell,
so the check tests each edge at its two ends and at every grid line that it
crosses, at most 35 points an edge. A grid line is crossed when its grid
position lies strictly between the clamped grid positions (``tx`` or ``ty`` of
Mesh, Interpolation) of the edge's two ends.

Each end is moved by the offset interpolated at it as the mesh generator
does. A point on a grid line takes the offset of the interpolation with the
weight across that line zero (``v = 0`` on row line ``b``, ``u = 0`` on column
line ``a``), which is the value that the mesh generator's offset approaches
there. Across the edge the moved coordinate is the edge's Q16.8 position plus
the offset. Along the edge the line lies at ``b / ky - 0.5`` (or
``a / kx - 0.5``), which is not a multiple of 1/256, so that test is made in
grid units without a divide: the point on row line ``b`` with offset ``dy`` in
Q16.8 is inside when ``0 <= b * 2^32 + dy * lens_scale_y <= 2^8 * H *
lens_scale_y``, and likewise with ``a``, ``dx``, ``lens_scale_x`` and ``W``.
Every moved point must lie in ``-0.5 <= x <= W - 0.5`` and
``-0.5 <= y <= H - 0.5``, the edges that the crop rule uses.

The same points give the extents ``ex`` and ``ey`` of the frame, in Q16.8
pixels: the largest distance by which the table moves a point of the left or
right edge outward (``-dx`` on the left edge, ``dx`` on the right), and
likewise for the top and bottom edges, or zero when no point moves outward.
``F`` with the table is the bound of Cache, Footprint bound, held at 15 when it
is larger.

The table check follows the field rules and reads the table through its own
port. The four streams share that port in turn, stream ``n`` in every fourth
cycle, and a check reads up to 192 words (the column pair of each vertical
edge on every row it spans and the row pair of each horizontal edge on every
column line inside it), so a check takes the same time whatever the sizes and
whatever the other streams do: ``LENS_CHECK_CYCLES`` = 1,024 cycles. A frame
whose record has ``lens_en`` set passes the check of the field rules a second
time, ``LENS_CHECK_CYCLES`` after the first, with the way-mask rule taking
``F`` of the table check, and with the table rules. It therefore begins 1,024
cycles later than it would without, a failed field rule still reports
``frame_dropped`` in cycle ``t + 7``, and a failed lens rule, or a way mask
that meets ``F`` of the scales but not ``F`` of the table, reports it in cycle
``t + 7 + 1024``. A newer event, an overwrite, an abort or a commit during the
table check restarts the begin as it does during the field check. The frame
carries ``ex``, ``ey`` and its footprint bound ``F`` from the check to the
smoother, the planner and the cache.

A frame that fails a rule of the lens table alone (the table rules, or the
way mask against ``F`` of the table) is dropped with ``ERR_CONFIG`` as any
other, but the stream is not blocked: the table belongs to the source, and the
next table may be good, so the stream takes its next event as usual.

Blocks
~~~~~~

A frame has ``ceil(out_w / 128)`` blocks across and ``ceil(out_h / 16)`` bands.
Bands are taken from the top, and the blocks of each band from the end that
`Band order`_ picks. Every block gets the next value of the stream's 8-bit
sequence number in that order, which runs on across frames. A block passes
these steps in order:

* dispatch to the planner (``o_plan``), in band order per stream, while the
  stream has fewer than 16 blocks dispatched and not retired;
* walk done (``i_walk_done``);
* ready, from the second cycle after its walk is done, while
  ``i_fill_busy[n]`` of the previous cycle shows no fill outstanding for it or
  any earlier unretired block of its stream (bit ``seq mod 16``);
* issue to execute (``o_exec``), in order within the stream;
* retirement at ``i_read_done``;
* written at ``i_blk_written``.

The frame is done, with the ``frame_done`` event, when its last block in
dispatch order is written. The scheduler registers ``i_walk_done``,
``i_read_done``, ``i_blk_written`` and ``i_fill_busy`` before it uses them, so
``o_retired_seq[n]`` and ``o_mesh_free[n]`` follow ``i_read_done`` two cycles
later, and ``frame_done`` follows the last ``i_blk_written`` two cycles later. ``o_retired_seq[n]`` is the sequence number of the oldest block not
yet retired, or of the next block to be dispatched when none is outstanding.
``o_mesh_free[n]`` is ``floor(16 by / cell_h)`` for band ``by`` of that block,
with ``cell_h = (out_h + 15) >> 4``. It is zero in the cycle of
``o_frame_start[n]`` and equals the value for ``by = ceil(out_h / 16)`` once
every block has retired.

``o_rows_avail[n]`` is the released-row count of the frame the stream reads,
one cycle late, while that frame is still being written, and its height once
the frame is complete. The frame counts as complete from the next SOF of its
source at the port, whether the event that took it is still queued or its
frame runs, and however many source frames pass before the stream finishes it.

When several streams have a block to dispatch, PREVIEW streams go first and
ties are broken round robin. A dispatch or issue offer, once made, is held
until it is accepted, except that it is withdrawn in the cycle in which its
stream drops. A block accepted in the cycle before ``o_stream_drop[n]``
belongs to the dropped frame and execute discards it.

Band order
~~~~~~~~~~

Under roll the two ends of a band need source rows that the producer releases
far apart, so a band is taken from the end that is released first. The
scheduler reads the mesh buffer write interface (``i_mesh_wr_valid`` and
``i_mesh_wr``, Mesh, Write interface and ring) and keeps one bit for every
vertex row of each stream's current frame:

* A write belongs to stream ``n`` when its ``stream`` is ``n`` and its
  ``frame_id`` equals ``o_frame[n].frame_id``. Other writes are ignored.
* Vertex row ``j`` is stored when its column 32 is written, provided rows 0 to
  ``j - 1`` of the frame are stored. The count restarts at zero with
  ``o_frame_start[n]``.
* Its bit is set when ``vtx.y`` of column 32 is smaller than ``vtx.y`` of
  column 0 of the same row (both signed), so the right end of the row lies
  higher in the source.

Band ``by`` takes its bit from vertex row ``j = floor((16 by + 15) / cell_h) +
1``, the lower vertex row of the cell that holds the band's row ``16 by + 15``.
Columns 0 and 32 are the outermost vertices, at the two ends of every band.
With the bit set the band is dispatched right to left, from ``bx =
ceil(out_w / 128) - 1`` down to 0, and otherwise, a tie included, left to right.
No block of the band is dispatched before row ``j`` is stored, and the planner
waits for that row in any case (Planner, Mesh reads). The compare and the
choice take registered steps of their own, so the first block of a band is
offered a few cycles after the row is stored at the earliest.

Issue, retirement and writes follow sequence numbers, so every rule above that
speaks of earlier or older blocks holds unchanged in either order. The last
block of a band in dispatch order moves ``o_mesh_free[n]`` when it retires. The
output does not depend on the order, because every block reads the same
vertices and source lines and is written to its own place.

Issue arbitration
~~~~~~~~~~~~~~~~~

One block is issued per accepted handshake, with no bubble between blocks,
even across streams. In each cycle in which the execute offer is free, the
winner is chosen in two steps.

#. PREVIEW streams with a ready block and at least one token win. Among several
   the choice rotates, starting after the last stream that won this way. The
   winner spends one token.
#. Otherwise, unless step 2 is closed (see below), deficit round robin over
   every stream with a ready block, with ``weight`` as the quantum and one
   block as the cost. The current stream keeps the grant while it is ready and
   its deficit is at least one, and each issue lowers its deficit by one.
   Otherwise the next ready stream after it, in stream order and wrapping
   round, becomes current with a deficit of ``weight - 1``. After reset stream
   0 is current and every deficit is zero.

Grants of the first step leave the round-robin state unchanged. A cycle in
which step 2 is closed issues nothing and changes no deficit, token or
round-robin state. The arbiters
see the ``enable``, ``cls``, ``weight`` and bucket fields of the active bank one
cycle late. Tokens are blocks. A stream that the arbiter sees as an enabled
PREVIEW stream counts cycles from zero, starting in the first such cycle. In a cycle in which the count has
reached ``bucket_period - 1`` it gains a token and the count restarts at zero.
The token is usable from the next cycle, and a stream never holds more than
``bucket_depth`` tokens. Other streams hold no token and no count.

A stream that keeps a ready block is issued before the other streams receive
more than ``B = sum(weight) + sum(bucket_depth + r)`` blocks, where the first
sum runs over the other streams and the second over the other PREVIEW streams,
with ``r`` the tokens each gains while the stream waits. The formal proof of
the scheduler shows this bound at reduced sizes. Step 2 is closed only while
execute has issued work that is not retired (see Closing step 2), so every
cycle of the wait in which nothing is issued is a cycle in which execute works
on a block that was issued before it. The wait in cycles is therefore at most
the execution time of the blocks that were issued and not retired when it
began, plus that of the ``B`` blocks issued during it, plus the cycles in
which execute is stalled by output backpressure or waits for its first beat.

The band latency of a viewfinder depends on its bucket, which firmware must
set as follows. A band can only issue at strict priority as a whole if
``bucket_depth`` is at least the blocks of a band, ``ceil(out_w / 128)`` (at
most 16). The bucket must also be full again when the next band's last row is
released, so ``bucket_period x bucket_depth`` must be below the band interval,
``16 x scale_y x line_time`` in cycles when the timebase counts the clock.
Otherwise the last blocks of a band wait for tokens or for the deficit of the
other streams, up to a whole quantum of a BULK stream. The engine does not
check this rule. For stream 1 of the firmware example (Registers) a band has 16
blocks and the band interval is 16 x 1.51875 x 2,304 = 55,987 cycles, so the
depth is 16 and the period at most 3,499 cycles. The example's 1,500 cycles
also keeps up with the 1,953 cycles per block that 1,536 blocks in 1/120 s
need.

Closing step 2
~~~~~~~~~~~~~~

The scheduler counts the execute work that it has issued and not yet retired.
A block counts ``w / 4 x h`` beats, where ``w`` and ``h`` are its width
and height in output pixels, so a full block counts 512. A block counts from
the cycle after its issue offer is loaded, the cycle in which
``o_exec_valid`` shows it first, until ``o_retired_seq[n]`` moves past it. A
stream's work counts only while it is ``STATE_RUNNING`` and no longer from the
cycle of its ``o_stream_drop[n]``, because execute discards the blocks of a
dropped frame.

Step 2 is closed in a cycle in which either of these holds:

* Execute is full ahead: some stream that the arbiter sees as an enabled
  PREVIEW stream is ``STATE_RUNNING``, and the work counts at least 1,024
  beats, the block being sent and one more.
* A PREVIEW stream holds. Stream ``n`` holds when the arbiter sees it as an
  enabled PREVIEW stream with at least one token, its next block to issue is
  walked and waits only for its fills (from the second cycle after its walk is
  done, while ``i_fill_busy[n]`` of the previous cycle shows a fill for it or
  for an earlier unretired block, and while no drop cause is being taken), the
  work count is not zero, and its hold count is below 1,024.

The hold count of a stream rises by one in each cycle in which the stream
holds, so a block holds for at most 1,024 cycles. It restarts at zero after a
cycle in which a block of the stream is issued, in which its next block is
neither ready nor walked and waiting for fills (a drop, a drain, an abort, the
end of a frame, a block not yet walked), or in which the arbiter does not see
it as an enabled PREVIEW stream. A head that becomes ready keeps its count.

Both rules keep BULK work from queueing in execute ahead of a viewfinder
block. Execute cannot be pre-empted, and the coordinate unit takes up to four
blocks ahead of the offer, so a BULK block issued while the viewfinder's next
block waits for its fills, or a queue of BULK blocks built up before its last
row is released, would run first. The cap leaves room for the block being
sent and one more, which keeps execute busy between blocks. The hold covers
the fill wait of a walked block, about one read latency, and is limited to
1,024 cycles, which covers the read latency and the return of a full preview
quota of reads. A hold that reaches the limit means that the reads are
stalled, and the other streams then go on. Because a stream holds only while
execute has issued work, a hold never leaves execute without a block that it
could have had. A PREVIEW stream without a token is held by another stream's
hold like a BULK stream, and it issues its next band with tokens.

Errors, drop and drain
~~~~~~~~~~~~~~~~~~~~~~

Each of these causes drops the running frame of its stream:

.. list-table::
   :header-rows: 1
   :widths: 36 22 42

   * - cause
     - code
     - seen as
   * - read error response
     - ``ERR_RD_RESP``
     - ``i_rd_err_valid[n]`` with that code
   * - oldest read older than ``rd_timeout``
     - ``ERR_RD_TIMEOUT``
     - ``i_rd_err_valid[n]`` with that code
   * - read outside the read window
     - ``ERR_RD_FIREWALL``
     - ``i_rd_err_valid[n]`` with that code
   * - write error response
     - ``ERR_WR_RESP``
     - ``i_wr_err_valid[n]`` with that code
   * - write outside the write window
     - ``ERR_WR_FIREWALL``
     - ``i_wr_err_valid[n]`` with that code
   * - producer wait
     - ``ERR_PROD_TIMEOUT``
     - the cycle after the ``prod_timeout``-th cycle in a row in which
       ``i_row_wait[n]`` is high and ``o_rows_avail[n]`` equals its value of the
       cycle before (zero disables)
   * - source overrun
     - ``ERR_OVERRUN``
     - an SOF of the frame's source with the frame's buffer index, while the
       frame still has a block not retired
   * - execute miss
     - ``ERR_EXEC_MISS``
     - ``i_ex_miss[n]``
   * - abort
     - ``ERR_ABORT``
     - ``i_abort[n]``
   * - block footprint larger than the stream's ways
     - ``ERR_FOOTPRINT``
     - ``i_fp_err_valid`` with ``i_fp_err_stream`` equal to ``n``

An error input (``i_fp_err_valid`` included) or an abort in cycle ``t``
pulses ``o_stream_drop[n]`` in cycle ``t + 2``, an overrunning SOF in cycle ``t`` in cycle ``t + 3``, and a
producer wait in the cycle after the one that the table gives. The stream
dispatches and issues nothing from the cycle before the pulse, and its planned,
walked and ready blocks are discarded. The stream is ``STATE_DRAINING`` for at least
64 cycles and until ``i_rd_busy[n]``, ``i_mshr_busy[n]`` and ``i_wr_busy[n]``
are all low. It then reports ``frame_dropped`` with the code, and becomes idle
or begins its waiting frame. A stream whose transactions never complete stays
draining. Causes that arrive while a stream drains, or while it has no frame
running, are ignored, and so is ``i_blk_written`` of a dropped frame.

An overrun also stops the reads of the stream at once, because the producer
is now writing the buffer they name. No read that names the overwritten buffer
is first presented on AR after the SOF cycle. The read master compares every
SOF at the port with the source of each stream's active bank and the
``src_buf`` of its ``o_frame[n]``, and from the cycle after a matching SOF it
presents no new read of the stream. In the cycle of ``o_frame_start[n]`` it
also holds the SOFs of the two cycles before against the new record, because
the scheduler discards a waiting event only for SOFs up to three cycles before
its frame start. Such a frame is dropped with ``ERR_OVERRUN`` right after it
begins, as the table gives. A read first presented in the SOF cycle or
earlier and held there by ARREADY low stays on AR until it is taken, as AXI
requires. It completes normally, and its data is dropped with the frame. Every
other read of the stream, queued in the read master or arriving later,
completes without a bus read. It is returned to the cache as an error fill, in
the order of the stream's reads, and raises no ``i_rd_err_valid[n]``. This
lasts until the next ``o_frame_start[n]``, which can only come once all of
these reads have completed. The match is made whether the stream runs, drains
or is idle, and it has no effect on a stream with no reads.

Blocks already issued may still be in execute, where their lookups need their
pins. While the stream drains, ``i_read_done`` of such a block still retires
it in order. When the drain ends, ``o_retired_seq[n]`` moves past every block
the stream dispatched, so the pins of the discarded blocks die. The 64 cycles
cover the lookups that execute still makes for a block it cuts short. An
``i_read_done`` of a dropped block can also arrive after the drain, even after
the next frame has begun, when it waits behind another stream's beats. Its
sequence number then lies outside the issued window of the running frame, and
it is ignored.

An abort also empties the event queue and stops a frame begin in progress.
The register block clears ``enable``, so the stream stays idle after the drain
until it is committed again. An abort of a stream with no frame running
reports nothing.

Streams are independent. A drop never changes the bandwidth, ways, reserve,
tokens or deficit of another stream.

Reported state and events
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - ``o_stream_state[n]``
     - meaning
   * - ``STATE_IDLE``
     - no frame running and no event waiting
   * - ``STATE_WAITING``
     - an event waits, for the previous frame, the check or a handover
   * - ``STATE_RUNNING``
     - a frame runs, from ``o_frame_start`` to its last write
   * - ``STATE_DRAINING``
     - a dropped frame waits for its reads and writes

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - ``o_stream_event[n]``
     - pulses when
   * - ``sof_taken``
     - a frame begins, with ``o_frame_start[n]``
   * - ``frame_done``
     - the last block of a frame is written
   * - ``frame_dropped``
     - a drain ends, or a bank fails the check or is refused in its handover,
       with ``error``
   * - ``frame_skipped``
     - a waiting or unusable event is lost (see Start-of-frame events)

Requests that meet
~~~~~~~~~~~~~~~~~~

In the rows on an abort, the abort is the cycle of ``i_abort[n]``, which the
register block drives in the cycle after the access phase of the ``ABORT``
write.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - APB shadow write and commit in one cycle
     - the register block decides (see Registers); the scheduler sees the
       pending bank from the next cycle
   * - commit of ``n`` in the event cycle of ``n``
     - takes effect at that frame
   * - commit of ``n`` while the check runs
     - the check restarts with the new bank
   * - commit of ``n`` in the cycle before ``o_stream_activate[n]``
     - the pulse copies nothing, the begin restarts and chooses its bank again
   * - commit of ``n`` in the cycle of ``o_stream_activate[n]``
     - the pulse copies the checked bank, the frame begins with it, and the new
       bank stays pending
   * - commit of ``n`` in the cycle of ``o_stream_activate[n]`` or later, that
       is two or fewer cycles before ``o_frame_start[n]``, also for a begin
       without a pulse
     - stays pending for the next frame
   * - commit of ``n`` with ``enable`` clear two or fewer cycles before
       ``o_frame_start[n]``
     - the frame begins with the checked bank, and the bank with ``enable``
       clear is applied after that frame
   * - commit that copies source ``s`` in the SOF cycle of ``s`` or the cycle
       after
     - the source takes it at that SOF
   * - abort and event in one cycle
     - the event is discarded and no frame begins
   * - abort during the check or a handover wait
     - the frame does not begin, no event is reported
   * - abort in the cycle of ``o_frame_start``
     - the frame is dropped with ``ERR_ABORT``
   * - abort while draining
     - the queue is emptied, the first error code is kept
   * - two causes in one cycle
     - one drop, with the smallest code
   * - event while draining
     - queued; the frame begins after the drain
   * - two events while a frame runs
     - the second replaces the first, one skipped frame
   * - trigger and SOF of its source in one cycle
     - the trigger sees the new frame with no rows released
   * - two SOFs of one source in consecutive cycles
     - the first frame is complete from the second SOF. A ``TRIG_SOF``
       stream queues the first event, and the second replaces it as one
       skipped frame
   * - SOF overwriting the buffer of a waiting event
     - the event is discarded, one skipped frame; a newer event of the same
       cycle still enters the queue
   * - last block written and a cause in one cycle
     - the frame is done, the cause is ignored
   * - two streams able to apply a bank in one cycle
     - the lower-numbered stream applies first, the other one cycle later
   * - two streams whose banks meet a claim of another stream in one handover
       cycle
     - the lower-numbered stream is refused (or its event skipped), and the
       other is decided in the next cycle against the claims as they then
       stand
   * - abort, commit of ``n``, newer event or overwrite in the handover cycle in
       which the bank of ``n`` would be refused
     - the begin restarts as the rows above give, with no event. The stream is
       not blocked, and it does not count as the stream refused in that cycle
   * - hold and a drop cause of the holding stream in one cycle
     - the stream does not hold in that cycle, and its count restarts
   * - hold count reaching 1,024 in the cycle in which the head becomes ready
     - the head issues at step 1 if it still has a token, and step 2 is open
   * - holding stream that loses its last token
     - it no longer holds, its count stays until it issues
   * - holding stream disabled or changed to BULK
     - it stops holding from the cycle in which the arbiter sees the new bank
   * - PREVIEW block with a token ready while another stream holds
     - it issues at step 1, which is never closed
