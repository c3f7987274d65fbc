Execute path
------------

The execute path turns the coordinate beats of one block at a time into output
samples and writes them to memory. The resampler (``kv_resampler``) contains a
window loader that looks up source lines in the tile cache and a filter stage
that computes four luma samples and one Cb/Cr pair per clock. The output
writer (``kv_writer``) packs the samples into 256-bit AXI beats, writes one
burst per block row of each plane and tracks the write responses. Every
interface between the coordinate unit and the AXI write channels uses
valid/ready, so backpressure from the write channels stalls the path without
loss.

In the resampler, the tap decode (``kv_rs_taps``) feeds the window loader
(``kv_rs_loader``), which queues its line lookups per cache lane in
``kv_rs_lanes``. The filters are in ``kv_rs_filter``, which registers every
line answer before writing it into the window buffer and reads the buffer a
cycle after a beat issues, so the answers of the cache drive only registers.
The writer assembles rows in ``kv_writer`` and passes each burst through the
address stages (``kv_wr_addr``), the W channel (``kv_wr_data``) and the
response queues (``kv_wr_resp``).

Resampler
~~~~~~~~~

Beats
^^^^^

Every coordinate beat that the resampler accepts produces exactly one output
beat, in the same order. The fields ``stream``, ``seq``, ``bx``, ``by``,
``row``, ``quad``, ``crow``, ``ccol``, ``row_last``, ``crow_last`` and
``block_last`` are copied unchanged. ``luma[k]`` is the sample at the luma
coordinate ``luma[k]`` of the beat, and ``cb`` and ``cr`` are the samples at
its chroma coordinate. The samples follow the rules of Resampling above, with
the source settings of ``i_frame[stream]`` and the interpolation mode of
``i_stream_cfg[stream]``. The result is placed in its 16-bit container as it is
stored (NV12 in bits 7:0 with bits 15:8 zero, P010 in bits 15:6 with bits 5:0
zero).

Line lookups
^^^^^^^^^^^^

The window loader looks up exactly the lines that hold a tap the filter reads.
For a plane coordinate with tap origin ``i0`` these are the columns
``i0 - 1`` to ``i0 + 2`` (bicubic) or ``i0`` and ``i0 + 1`` (bilinear), and
the rows likewise, each clamped to the plane. Bilinear never reads the outer
taps, because their weights are zero. A tap column ``x`` lies in line column
``x >> 6`` (NV12 luma), ``x >> 5`` (P010 luma and NV12 chroma) or ``x >> 4``
(P010 chroma). No other line is ever looked up, so a planner footprint that
holds these lines is enough.

The window buffer holds 64 lines per plane. A line sits in row slot ``row mod
8`` and in a column slot that is the line column plus an offset of its output
row (of its chroma row for chroma). Each output row takes the offset that puts
its first line in the column slot after the last one used by the previous row,
so a row start never waits for the lines that the end of the previous row still
holds. A line is therefore looked up about once per output row, and at most once
while its row keeps it. When a beat of another stream or another ``frame_id``
arrives, the buffer stops matching every line it holds. Lookups are spread over
the four lanes by the line row, lane ``row mod 4`` for both planes, and their
order among lanes is not defined. The request ``id`` names the buffer slot
(``{plane, row slot, column slot}``) and the response is matched by it, so any
``EX_LAT`` up to 8 works. Byte ``k`` of a line is in bits ``8k+7:8k`` of
``ex_rsp.data``. A response with ``miss`` set is written like any other, so the
samples of that beat are undefined while the block still completes.

``o_read_done`` reports a block once every lookup made for its beats has
returned. Blocks are reported in the order of their last beats, one per block,
for every block whose ``block_last`` beat was accepted.

Throughput
^^^^^^^^^^

The loader runs ahead of the filter by up to 16 beats, so the cache latency
and the bursts of lookups at row starts and block changes are hidden and the
path sustains one beat per clock while lines hit. A lane that is refused only
delays the lookups queued on it. Three cases cost cycles:

* A beat whose four luma pixels reach taps over more than 8 rows or more than
  16 columns is split into four passes, one per pixel. This needs a roll far
  beyond any stabilization margin at the highest scale.
* A line whose slot still holds a line that a beat in flight needs waits until
  that beat has been filtered. With the row offsets this is rare, but a beat
  holds its slots from its lookups until it enters the filter, so the cost
  grows with the cache latency. It accounts for the loss at latency 8 in the
  table below.
* The first beats after a change of stream find the buffer empty.

The unit testbench measures the rate with a cache model of fixed latency, no
refusals and no output backpressure, over four blocks from the first output
beat:

.. list-table:: Measured cycles per 512 beats (4 pixels per clock is 512)
   :header-rows: 1
   :widths: 44 14 14 14 14

   * - case
     - latency
     - lookups per beat
     - cycles
     - pixels per clock
   * - P010, scale 2.0, roll 3 degrees, bicubic
     - 4
     - 2.10
     - 514.5
     - 3.98
   * - P010, scale 1.52, roll -2 degrees, bicubic
     - 4
     - 1.62
     - 512.5
     - 4.00
   * - P010, scale 1.08, roll 3 degrees, bicubic
     - 4
     - 1.32
     - 512.5
     - 4.00
   * - P010, scale 2.0, roll 3 degrees, bicubic
     - 8
     - 2.10
     - 530.2
     - 3.86

Drop
^^^^

``i_stream_drop[n]`` marks every beat of stream ``n`` inside the resampler,
including a beat accepted in the cycle of the pulse. A marked beat makes no new
cache lookup. Its lookups that are still queued leave their lanes without
reaching the cache, and the window slots they name count as filled with
undefined data. Only lookups taken in the cycle of the pulse or before it are
answered, so the last answer for stream ``n`` comes at most ``EX_LAT`` cycles
after the pulse, well inside the scheduler's drain of 64 cycles. From the cycle
after the pulse no lookup of stream ``n`` is offered until beats accepted after
the pulse reach the lanes. A beat accepted in cycle ``c`` offers its first
lookup in cycle ``c + 6`` at the earliest.

Marked beats still pass through the filter, so ``o_read_done`` is reported for
every block whose ``block_last`` beat was accepted, as above. They produce no
output beat and take no output credit, so the writer never holds them up
directly. A marked beat still leaves the beat queue in order, behind the beats
of other streams ahead of it, and those wait for the writer. Its
``o_read_done`` can therefore come after the drain has ended and after the
stream's next frame has begun. Its ``seq`` then names a block of the dropped
frame, which the scheduler has already retired, and the scheduler must ignore
it.

A beat of stream ``n`` on ``o_pix`` in the cycle of the pulse is taken by the
writer or withdrawn, and from the next cycle ``o_pix_valid`` shows no beat
that was inside the resampler at the pulse. The coordinate source may withdraw
a beat of stream ``n`` that is on offer and not yet accepted in the cycle of
the pulse. Beats accepted after the pulse are handled normally.

Output writer
~~~~~~~~~~~~~

Bursts
^^^^^^

The writer writes each block row of luma and each block row of chroma as one
INCR burst of 256-bit beats with ``AWID`` equal to the stream. A block covers
output columns ``128 bx`` up to ``min(128 bx + 127, out_w - 1)``, so a block of
``Q`` quads per row writes ``B = 4 Q bps`` bytes per row of either plane
(``bps`` is 1 for NV12 and 2 for P010).

.. list-table:: Burst layout of block ``(bx, by)`` in destination buffer ``b``
   :header-rows: 1
   :widths: 16 54 30

   * - burst
     - ``AWADDR``
     - covers
   * - luma row ``r``
     - ``dst_base + b dst_stride + (16 by + r) dst_pitch + 128 bx bps``
     - luma samples of output row ``16 by + r``
   * - chroma row ``c``
     - ``dst_base + b dst_stride + dst_chroma_offset + (8 by + c) dst_pitch + 128 bx bps``
     - chroma pairs of chroma row ``8 by + c``

Every burst has ``AWLEN = ceil(B / 32) - 1``, so 3 for a full NV12 block and 7
for a full P010 block. Bytes are in address order, luma samples as stored and
chroma as Cb, Cr pairs. ``WSTRB`` is all ones except on the last beat of a
burst whose ``B`` is not a multiple of 32, where bits ``0`` to
``(B mod 32) - 1`` are set. This happens only in the last block of a row.

For a block of ``R`` rows the bursts are issued in this order: luma rows 0 and
1, chroma row 0, luma rows 2 and 3, chroma row 1, and so on up to chroma row
``R/2 - 1``. Blocks follow each other in the order of their beats, whatever
their stream. The W beats follow the AW order, and a burst is offered on AW
only once all of its data is buffered, so W never waits for the resampler.

The address rules hold only for a layout that the frame check accepts:
``dst_base``, ``dst_stride``, ``dst_pitch`` and ``dst_chroma_offset`` must be
multiples of 256 and ``dst_pitch`` at least ``out_w bps``. A burst then starts
on a multiple of ``128 bps`` bytes and never crosses a 4 KB boundary.

.. list-table:: Fixed write channel fields
   :header-rows: 1
   :widths: 30 70

   * - field
     - value
   * - ``AWSIZE``, ``AWBURST``
     - 5 (32 bytes), INCR
   * - ``AWCACHE``, ``AWPROT``
     - 4'b0011, 3'b000
   * - ``AWQOS``
     - 4'hC for a ``PREVIEW`` stream, 4'h4 for a ``BULK`` stream

Write window
^^^^^^^^^^^^

Before a burst is offered on AW, its full range ``[AWADDR, AWADDR + 32 (AWLEN
+ 1))`` is compared with the stream's window ``[wr_win_lo, wr_win_hi)``. A
burst that is not wholly inside is never issued. Its data is discarded and
``o_wr_err_valid[n]`` is pulsed with ``o_wr_err_code[n] = ERR_WR_FIREWALL``.
The writer goes on with the bursts behind it, and the scheduler then drops the
frame. Note that the range covers whole beats, so a window that ends inside
the last beat of a partial block row refuses that burst.

Responses and written rows
^^^^^^^^^^^^^^^^^^^^^^^^^^

Write responses return in order per ID, and the writer keeps the bursts of
each stream in a queue of 32 in issue order. A stream with 32 bursts
outstanding holds the AW channel until a response arrives. ``o_axi_bready`` is
high whenever the writer is out of reset. A response is registered before it is
used, so the outputs below change two cycles after its handshake.

* ``o_blk_written`` reports a block when the response of its last burst
  (chroma row ``R/2 - 1``) arrives. Because responses of a stream are in
  order, every burst of the block has then been answered.
* ``o_written_rows[n]`` advances when every block of a band has had the
  response of its last burst, whatever the order of the blocks across the
  band. The writer counts these responses and compares the count with the
  blocks of a band, ``ceil(out_w / 128)`` with ``out_w`` of the active bank at
  ``i_frame_start[n]``. The blocks of a band come together, so the count
  completes at the band's last block in dispatch order. ``o_written_rows[n]``
  then becomes ``min(16 (by + 1), out_h)``, so it moves by 16 and by the real
  height of the last band.
* ``i_frame_start[n]`` sets ``o_written_rows[n]`` to zero and
  ``o_written_buf[n]`` to ``i_frame[n].dst_buf``. Every burst of a frame uses
  that buffer index.
* A response with ``BRESP`` SLVERR or DECERR pulses ``o_wr_err_valid[n]`` with
  ``ERR_WR_RESP``. From then on, until the next frame start of the stream,
  neither ``o_blk_written`` nor ``o_written_rows[n]`` moves for that stream,
  so the band of the failed burst is never counted, whichever of its blocks
  failed. Responses are still collected.

``o_wr_busy[n]`` is high while the writer holds data of stream ``n`` that is
not yet in a burst, a burst of stream ``n`` that is waiting to be issued, or a
burst of stream ``n`` whose response has not arrived.

Drop
^^^^

``i_stream_drop[n]`` discards the writer's data of stream ``n``:

* a beat of stream ``n`` offered in the cycle of the pulse is dropped, and so
  are the partial rows being assembled. The writer takes the beat if
  ``o_pix_ready`` is high, and otherwise the resampler withdraws it, so
  ``i_pix_valid`` need not stay high after a refused beat of a dropped stream;
* a burst of stream ``n`` that has not yet been offered on AW is removed
  without an error;
* a burst of stream ``n`` already offered on AW is completed, because AXI
  cannot withdraw it. Its beats that have not yet reached the W port are sent
  with ``WSTRB`` zero. Up to two beats already staged at the port go out
  unchanged.

The responses of issued bursts are still collected, so ``o_wr_busy[n]`` falls
once every issued burst of the stream has its response. After a drop neither
``o_blk_written`` nor ``o_written_rows[n]`` moves for the stream until its next
frame start.

Reset
~~~~~

Reset empties the window buffer, the beat queue, the lane queues, the write
buffers and the response queues. ``o_axi_awvalid`` and ``o_axi_wvalid`` are low
and ``o_axi_bready`` is low while reset is asserted. The handshake outputs
between the units (``o_beat_ready``, ``o_ex_valid``, ``o_pix_valid`` and
``o_pix_ready``) are driven from registers with no path from an input, and the
first edge of reset clears them. Both units take a transfer in the first cycle
after reset. A lookup whose response was due after reset is lost with the rest
of the cache state, because the cache is reset with the execute path.
