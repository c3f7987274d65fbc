Tile cache and read master
--------------------------

The tile cache (``kv_cache``) holds 3,072 source lines of 64 bytes, 192 KB in
all, as 8 ways by 384 sets. The sets are split over 8 banks of 48 sets. In each
bank the line data sits in a single-port RAM of 384 words of 512 bits, so a
bank reads or writes one whole line per cycle, and the tags sit in a
single-port RAM of 48 words, one word per set. A tag word holds, for each of
the 8 ways, the 25-bit line tag (``line_tag_t``) and the 7-bit index of the MSHR
that fills the way. Valid, pending, pin and pseudo-LRU state is kept in flops.

Two kinds of lookup reach the cache. The planner sends prefetch lookups, which
allocate, pin and fetch lines ahead of execution. The resampler's window loader
sends execute lookups on four lanes, which read lines that a prefetch has
pinned. Misses are tracked in 128 MSHRs, and the read master (``kv_axi_rd``)
turns each MSHR into one AXI read of the line and returns the data as a fill.

The RTL splits the cache into ``kv_cache`` (queues, prefetch issue, fills),
``kv_cache_decide`` (the decision cycle of a prefetch lookup),
``kv_cache_ways`` (registered stream settings, way ownership and pin sweep),
``kv_cache_lanes`` (execute lanes), ``kv_cache_bank`` (one bank with its RAMs
and line state), ``kv_cache_policy`` (the prefetch classification of one set)
and ``kv_cache_mshr`` (the MSHR file).

A stream's lookups match only lines in the ways set in its ``way_mask`` and
take victims only from them, so streams that read the same source keep
separate copies. While a frame runs, these are the ways the stream owns (see
Invalidation).

Set index
~~~~~~~~~

A line ``(source, buffer, plane, row, col)`` is placed in bank ``b`` and set
``p`` of that bank (set number ``48 b + p``):

.. code-block:: text

   b = (row mod 8) xor (4 * (col mod 2))
   g = (row[4:3] + buffer + 2 * source) mod 4
   p = ((col mod 48) + 12 * g + 6 * plane) mod 48

``row`` counts rows of the line's plane. Eight consecutive rows of one column
fall in eight different banks. Lookups of rows that are equal modulo 4 always
share the low two bank bits, so the four execute lanes, which the window
loader assigns by row modulo 4, never meet in one bank.

Within a bank, line column ``c`` of row group ``g`` sits at ``c + 12 g``. Two
lines of one plane whose columns differ by less than 12 therefore share a set
only when they are in the same column and their rows differ by a multiple
of 32. A chroma line sits 6 sets away from the luma line of the same column and
row group, so a luma and a chroma line whose columns differ by less than 6
never share a set.

Footprint bound
~~~~~~~~~~~~~~~

``F`` is the most lines that one block can place in one set. It follows from
the set index and the extent of the block's footprint, and both the cache and
the scheduler's commit check use it. The commit check asks for at least
``F`` ways (``K >= F``). The takeover rules below keep a stream free of
deadlock with exactly ``F`` ways, because the oldest walk can take over every
way that younger blocks hold (see Prefetch lookups). What ``K >= F`` gives is
progress, not a rate: no deadlock, no execute miss and no starvation of
another stream's walks. How fast a stream on exactly ``F`` ways writes its
frames depends on its footprint, its MSHR quota and the line times, and no
figure of it is promised here.

For a block of 128x16 output pixels at scales ``sx`` and ``sy`` we bound the
footprint by a rotation of the block up to a slope of 1/16 (3.6 degrees) plus
the reach of the 4-tap filter:

.. code-block:: text

   luma rows     R = 16 sy + 8 sx + 6
   bytes per row B = (128 sx + 2 sy + 16) * bps        (bps 1 NV12, 2 P010)
   n = ceil(R / 32)
   F = n        if B <= 320     (both planes within 6 line columns)
   F = n + 1    otherwise       (at most 12 line columns, one chroma line)

With the lens table of the source enabled, the table stretches and shears the
footprint. With ``kxx``, ``kxy``, ``kyx`` and ``kyy`` the table's stretch
values (Registers, Lens tables) turned into pixels of offset per source pixel,
``kxx' = kxx * lens_scale_x / 2^29`` and likewise ``kyx'`` with
``lens_scale_x`` and ``kxy'``, ``kyy'`` with ``lens_scale_y``, the bound is

.. code-block:: text

   R = (16 sy + 8 sx) (1 + kyy') + (128 sx + sy) kyx' + 6
   B = ((128 sx + 2 sy) (1 + kxx') + (16 sy + 8 sx) kxy' + 16) * bps
   F = ceil(R / 32) + (B > 320 ? ceil((R / 2 + 3) / 32) : 0)

The vertical terms of the rolled block stretch with ``kyy'`` and the
horizontal ones with ``kxx'``, and each axis shears into the other. ``R`` and
``B`` are evaluated with the ``k'`` values rounded up to 16 fraction bits, so
``F`` never falls below the real bound. The configuration check rejects a
table with ``B > 704``, past which a luma line pair more than 12 columns apart
can share a set. With the stretch values zero the bound is the one above. The
check computes ``F`` once per frame and the frame carries it, so the cache's
rules use the ``F`` of the frame and not that of the scales alone.

The chroma footprint has at most ``R / 2 + 3`` rows, fewer than 32, so it adds
at most one line per set, and none when the block stays within 6 line columns.
At scale 2.0 a P010 block spans at most 10 line columns, so the limit of 12
columns always holds. ``kv_cache_pkg::footprint_ways(format, scale_x,
scale_y)`` evaluates the rule on the Q2.16 scale fields.

.. list-table::
   :header-rows: 1

   * - format
     - scale
     - R
     - B
     - F
     - smallest way mask
   * - P010
     - 1.08 (bulk product stream)
     - 31.9
     - 313
     - 1
     - 1
   * - P010
     - 1.52 (preview product stream)
     - 42.5
     - 427
     - 3
     - 3
   * - NV12
     - 1.52
     - 42.5
     - 214
     - 2
     - 2
   * - P010
     - 2.0
     - 54
     - 552
     - 3
     - 3
   * - NV12
     - 0.25
     - 12
     - 49
     - 1
     - 1

A block whose real footprint exceeds the bound (a roll past 3.6 degrees, for
instance) can need more lines in one set than its stream has ways. The cache
detects this and answers ``PF_FOOTPRINT`` (see Prefetch lookups), the planner
reports it to the scheduler, and the scheduler drops the frame with
``ERR_FOOTPRINT``. A block that exceeds ``F`` is served normally as long as it
needs no more lines in one set than its stream has ways, because the oldest
walk takes over the ways that younger blocks hold (see Prefetch lookups).

Line state
~~~~~~~~~~

Each way of each set has a valid bit, a pending bit and a holder mask of 16
bits, one for each lookahead slot of the way's owner (``kv_cache_pins``, one
per bank, in flops).

.. list-table::
   :header-rows: 1

   * - valid
     - pending
     - meaning
   * - 0
     - 0
     - empty
   * - 1
     - 1
     - allocated, fill outstanding in the MSHR named in the tag word
   * - 1
     - 0
     - holds the line

Bit ``k`` of the holder mask is set while the block in slot ``k`` of the owner
(sequence number modulo 16) needs the line: a ``PF_DONE`` answer sets the bit
of its block, and the block's retirement clears it. The mask therefore names
every live block that uses the line, which matters because a line is often
shared by neighbouring blocks and by the next band. A way is held when its
mask is not zero. When ``i_retired_seq[n]`` moves on, the slots it passed are
cleared in every set of the ways that stream ``n`` owns, in one cycle, and a
move of 16 or more clears all of them. A decision in that cycle already sees
the slots cleared. The clear reaches the masks two cycles after
``i_retired_seq[n]`` moves, so the first lookup of a block must come later
than that after the retirement that freed its slot; the planner's footprint
step takes far longer. An error fill clears the mask of its way in the cycle
after the fill, before any update of that cycle, so the masks end as if the
clear had come with the fill. An oldest walk classified in that cycle sees the
emptied way still held and can take it over, naming its old holders as
losers; they walk again and find the line missing as they would anyway. An invalidation clears the masks of the ways it
empties in the cycle after it. The masks are cleared in the cycle after each
reset cycle, from a registered copy of the reset.

The bank keeps its own pin bit, the youngest holder's sequence number and the
background sweep of the pins. No rule below reads them.

Each set has a 7-bit tree pseudo-LRU. Bit 0 chooses between ways 0-3 and 4-7,
bits 1 and 2 between the pairs of each half, and bits 3 to 6 between the ways
of each pair. A bit of 0 points to the lower half as the older side. A touch of
way ``w`` sets every bit on the path of ``w`` to point away from it.

Prefetch lookups
~~~~~~~~~~~~~~~~

A prefetch lookup (``pf_req_t``) names a stream ``n``, the block ``s``, the
oldest flag, the line tag and the byte address. Lookups enter a two-entry
queue, so ``o_pf_ready`` depends on no input, and are answered in order, at
least five cycles after they are taken, with ``PF_DONE``, ``PF_RETRY_WAY``,
``PF_RETRY_MSHR`` or ``PF_FOOTPRINT``. ``PF_DONE`` means the line is present, pending or newly
allocated, and in every case pinned for block ``s``. A refused lookup changes
nothing and can be sent again.

With ``r`` the stream's ``i_retired_seq`` and ``s`` the lookup's block, a
lookup with the oldest flag guards the slots of blocks ``r`` to ``s``. Within
the stream's ``K`` ways of the set the cache finds:

* the free ways: not pending and not held;
* the ways it may take over, for a lookup with the oldest flag only: valid,
  not pending, held, and held by no guarded slot.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - answer
   * - hit or merge
     - ``PF_DONE``
   * - miss, a free way
     - ``PF_DONE`` if an MSHR may be taken, else ``PF_RETRY_MSHR``
   * - miss, no free way, a way to take over
     - ``PF_DONE`` with a takeover if an MSHR may be taken, else
       ``PF_RETRY_MSHR``
   * - miss, nothing to take, overflow rule met
     - ``PF_FOOTPRINT``
   * - miss otherwise
     - ``PF_RETRY_WAY``

A lookup is answered ``PF_FOOTPRINT`` when all of these hold in its
classification cycle:

* it has the oldest flag;
* its block is the stream's oldest unretired block, ``s = r`` with ``r`` as
  the cache has registered it;
* it misses, so no way of the stream holds the line, valid or pending;
* no way of the stream is pending, free or open to a takeover, so every way
  holds a line that the block holds itself.

Those lines go only when the block retires, so the line can never be placed.
Ways still pending are left to their fills, because an error fill empties its
way, so an overflow next to a read error is reported as the read error. The
answer comes at the usual latency and, like a refusal, changes nothing.

A hit or merge answered ``PF_DONE`` sets the block's bit in the holder mask
and touches the pseudo-LRU. Every lookup that finds its line pending, answered
``PF_DONE`` or refused, moves the MSHR's block to ``s`` when ``s`` is older than
the block it holds, so the fill counts against the older block. For a refused
lookup this only makes block ``s`` wait for a fill that arrives anyway. A miss
answered ``PF_DONE`` takes the lowest-numbered empty way if there is one,
otherwise the free way that the pseudo-LRU reaches by following, at each node,
its older side when that side holds a free way and the other side when not.
A takeover takes, among the ways open to it, the one whose oldest holder is
the youngest, counted from ``r``, and the lowest-numbered on a tie. That way
is chosen in the classification cycle. Either way becomes pending, its holder
mask becomes the block's bit alone, it is touched and the MSHR is sent to the
read master.

A takeover names the blocks that lost the line, the old holder mask, on
``o_pf_lost_valid``, ``o_pf_lost_stream`` and ``o_pf_lost_slots`` in the cycle
of its answer. Every one of them is younger than ``s``. ``o_pf_freed[n]``
pulses for one cycle in the cycle after a retirement of stream ``n`` cleared
its slots or an error fill of stream ``n`` cleared a holder mask (two cycles
after the fill), the only two events that give a younger block of the stream
a free way.

These rules keep the planner free of deadlock. The planner flags only the
oldest block of a stream that it has not yet handed to the scheduler, and it hands a block to
the scheduler only after every older block's walk is complete, so every block
before the oldest walk has finished its walk and waits only for its fills and
for execution, which depend on nothing the planner holds. A takeover never
touches a line that such a block or the oldest walk holds, so nothing in or
near execution loses a line. Once the blocks before it have retired, the
oldest walk finds, in any set, either a free way, a way to take over, a
pending way whose fill will come, or every way held by itself, which is the
overflow. It therefore never waits on a younger block, whatever those blocks
have pinned, and ``K >= F`` is enough.

An example with two ways and ``F = 1``: blocks 0, 1 and 5 hold line ``A`` and
block 3 holds ``B`` of one set. After block 0 retires, block 2, the oldest
walk, misses ``C`` in the set. It may not take ``A``, because block 1 still
holds it, although the oldest and the youngest holder of ``A`` lie outside
blocks 1 and 2. It takes ``B`` and names block 3, which walks again.

MSHRs
~~~~~

An MSHR holds its stream, its block, and the set and way it fills. Stream
``n`` holds ``h[n]`` MSHRs, the free count is ``128 - sum h``, and the unused
reserve of a stream is ``max(i_reserve_held[n] - h[n], 0)``. Stream ``n`` may
take an MSHR when

* ``h[n] < mshr_quota[n]``, and
* the free count is greater than the sum of the unused reserves of the other
  three streams.

``i_reserve_held[n]`` is the reserve that the scheduler has handed to stream
``n`` (see Ways and MSHR reserves), not the ``mshr_reserve`` field of its
active bank.
The scheduler grants a reserve only while the held reserves sum to at most
128, and a stream holds it only from its frame's handover until that frame is
done or its drop has drained (see Ways and MSHR reserves). An idle or waiting
stream therefore keeps nothing apart, and a stream that is under its held
reserve can always take an MSHR.

The check counts every allocation at once. An MSHR freed by a fill is counted
as held for the lookups decided in the cycle the fill is taken and in the cycle
after.

Only one prefetch lookup is decided per cycle, so two streams never ask for an
MSHR in the same cycle at the cache. The planner's port sets the order, with
PREVIEW streams first, and the read master's address arbitration again favours
PREVIEW.

``o_fill_busy[n][k]`` is set while an MSHR of stream ``n`` is held for a block
whose sequence number modulo 16 is ``k``, and ``o_mshr_busy[n]`` while stream
``n`` holds any MSHR. Both are registered. An allocation, or a merge that moves
an MSHR to an older block, shows by the cycle of its ``PF_DONE`` answer, and a
fill clears its bit two cycles after it is written.

The cache takes way masks, quotas and ``i_retired_seq`` through a register, so
a change reaches the pin rules one cycle later. The MSHR file registers each
stream's unused reserve from ``i_reserve_held`` together with its count, and
the MSHR check of a decision is formed in the cycle before it, so a change of a
quota or a held reserve reaches the MSHR rule two cycles later. A retirement
seen a cycle late only keeps a pin live for that cycle.

Execute lookups
~~~~~~~~~~~~~~~

Each of the ``EX_LANES = 4`` lanes takes one lookup per cycle (``ex_req_t``)
and answers exactly ``EX_LAT = 4`` cycles after it is taken, in order and with
no backpressure. Lane ``i`` must only carry lines of banks ``i`` and ``i + 4``,
which holds when the window loader assigns lookups to lanes by row modulo 4, so
lanes never meet in a bank. ``o_ex_ready[i]`` is registered. It is low for one
cycle when the bank pair of lane ``i`` is reserved, for a tag write or for a
prefetch that has yielded to the lane for two cycles. A lookup hits when a way
of the stream holds the line, valid and not pending. The answer carries the line and the lookup's ``id``. Execute
lookups change no pin and no pseudo-LRU state, because the lines they read are
pinned by the block in execution.

A miss is an internal error. The answer has ``miss`` set and its data is
undefined, and ``o_ex_miss[n]`` pulses for one cycle with it. An assertion
flags a miss of a stream that has had no error fill since its last
invalidation.

Banks and pipeline
~~~~~~~~~~~~~~~~~~

Every lookup reads the tag word of its set in the cycle it reaches its bank,
which for a lane is the cycle it is taken. A lane compares the tags and decides
in the cycle after, and an execute hit reads the data RAM in the cycle after
its decision. A prefetch lookup compares the tags in the cycle after its tag
read and classifies the ways of its set from their state in that cycle
(match, holder masks, free ways and ways open to a takeover). It decides in the next cycle, when
it also reads the MSHR check, and MSHR state changes at the end of the
decision cycle. Pin, valid, pending and pseudo-LRU state change at the end of
the cycle after the decision, the update cycle, in which a miss also writes the
new tag word. A prefetch lookup is answered two cycles after
its decision.

Beside the set register of each bank, the cache registers the set of a
lookup in its tag-read cycle decoded to one bit per set, and the bank's holder
masks are read with that copy in the classification cycle. Their read then
needs no decode of the set register that selects the line state, and no cycle
above changes.

Fills enter a two-entry buffer, so ``o_fill_ready`` depends on no input. The
MSHR's set and way are looked up for the fill at the head of the buffer, and a
held MSHR never changes them. The fill at the head of the buffer writes the
data RAM in the first cycle in which its bank's data RAM
is not read for an execute hit, and its state changes and MSHR free take place
in that cycle. An error fill writes no data and never waits for the bank.

A bank takes at most one lookup per cycle. A prefetch lookup is not taken in
the two cycles after another prefetch lookup of the same set was taken, so a
prefetch lookup classifies its set only after the update of the one before it
in that set, and sees that decision, including a tag written by it. A
second lookup of a line just allocated therefore merges.

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - two lanes in one bank in one cycle
     - cannot occur, because lane ``i`` only reaches banks ``i`` and ``i + 4``
       (an assertion checks the lane rule)
   * - prefetch and lane in one bank in one cycle
     - the lane is taken and the prefetch waits; after the prefetch has waited
       two cycles for lanes, the lane of that bank is not ready in the next
       cycle and the prefetch is taken then
   * - lookup in a bank whose tag word is written in this cycle
     - the prefetch waits, and the lane of that bank is not ready (the tag RAM
       has one port)
   * - fill and execute hit on one bank's data RAM in one cycle
     - the hit reads and the fill waits in its buffer; an error fill never
       waits
   * - two prefetch lookups of one set within two cycles
     - the second waits until two cycles have passed
   * - fill write of a line in the classification, decision or update cycle
       of a prefetch of that line
     - the prefetch sees the line pending and merges (``PF_DONE``); the fill
       frees the MSHR as usual, and the merge moves no block
   * - error fill write of a line in the classification, decision or update
       cycle of a prefetch of that line
     - the prefetch answers ``PF_DONE``, then the line becomes empty (an error
       fill before the update cycle leaves the empty way pinned by the block)
   * - two MSHR requests in one cycle
     - cannot occur (one prefetch decision per cycle)
   * - sweep and lookup decision in the same set
     - the lookup's pin update is kept
   * - ``i_invalidate[n]`` with a lookup or a fill of stream ``n``
     - not allowed; invalidation wins

Fills
~~~~~

A fill names its MSHR. A good fill writes the line into its way, clears
pending and frees the MSHR. An error fill frees the MSHR and empties the way,
clearing its pin, without writing the data. The read master reports the error
to the scheduler, which drops the stream's frame.

Invalidation
~~~~~~~~~~~~

``i_invalidate[n]`` empties, in one cycle, every way of stream ``n`` in every
set and clears their pins. It uses the way mask of ``i_stream_cfg[n]`` in that
cycle, which must already be the mask of the frame being begun, so ways handed
over from another stream are cleared too. The scheduler raises it only when
stream ``n`` holds no MSHR and has no lookup in flight, and never for two
streams with a common way in one cycle.

A way changes holder only at a frame begin, so the owner of each way is the
stream whose ``i_invalidate[n]`` cleared it last, from the cycle after. The
active banks do not decide ownership: a waiting stream's active bank still
names its old ways, and in a handover one stream's active bank can name a way
for a cycle or more before the other stream's active bank lets it go. Until
its first invalidation after reset a way holds no pin of a frame, and the
lowest-numbered enabled stream whose active bank names it stands in as owner.
A stream with a frame running owns every way of its active bank, and the cache
allocates a line only in a way that the allocating stream owns, so no stream
fills another stream's ways.

The scheduler must also keep the block in execute unretired until its last
execute lookup has returned, and move ``i_retired_seq[n]`` past every block it
discards.

Read master
~~~~~~~~~~~

The read master takes one read request per MSHR from the cache and issues one
AXI read for it: ``ARLEN`` 1 (two beats), ``ARSIZE`` 5, ``ARBURST`` INCR,
``ARCACHE`` 4'b0011, ``ARPROT`` 3'b000, ``ARID`` the stream and ``ARADDR`` the
line address. ``ARQOS`` comes from the stream's class:

.. list-table::
   :header-rows: 1

   * - class
     - ``ARQOS``
   * - PREVIEW
     - 4'hC
   * - BULK
     - 4'h4

The read master registers each request and places it in the next cycle. It
takes a request in every cycle after reset, except while the four-entry
firewall error queue could not hold it. Requests wait in one queue per stream.
Each cycle the master picks a stream
with a waiting request, a PREVIEW stream before any BULK stream, and rotates
among streams of the same class. The address enters a four-entry issue queue
that drives the AR channel, so one read can issue per cycle.

In the RTL, ``kv_axi_rd`` holds the queues, the issue arbitration, the
per-stream lists and the read data path, and ``kv_axi_rd_guard`` holds the
checks of each stream: the overwritten-frame flag, the firewall, the timeout
and the error reports.

Every stream's reads are kept, in issue order, in a list of MSHR indices, and
the read data of ID ``n`` belongs to the oldest read of the list of stream
``n``. Read data of different IDs may arrive in any order and may interleave
beat by beat. The first beat of a read holds bytes 0 to 31 of the line and the
second bytes 32 to 63. Each beat is registered and handled in the next cycle.
A read whose two beats are in is passed to the cache as a fill through a
four-entry fill queue, and ``RREADY`` is high while that queue has room for the
beat, the beat registered before it and one firewall error. A read with
``RRESP`` of SLVERR or DECERR on either beat becomes an error fill and reports
``ERR_RD_RESP``.

Firewall
^^^^^^^^

A request is checked against the stream's read window in the cycle after the
read master takes it. The line must satisfy ``rd_win_lo <= addr`` and
``addr + 64 <= rd_win_hi``. A line outside the window is never issued, is
returned to the cache as an error fill and reports ``ERR_RD_FIREWALL``.

Released rows
^^^^^^^^^^^^^

Each read request carries the released-row count that its line needs
(``need``: ``r + 1`` for luma row ``r``, ``2 l + 2`` for chroma row ``l``),
which the cache forms from the tag it allocates. The read master keeps, per
stream, the highest need of the requests it has listed since the stream last
had no read waiting for issue. While the stream's ``i_frame[n].running`` is set
and that highest need exceeds ``i_rows_avail[n]``, the stream is passed over
in the issue arbitration, and its reads wait in order. The walk sends a line
only once its rows are released and the count does not fall within a frame
except after a lost SOF, so this never holds a read in normal operation. After
a lost SOF it holds the reads of up to three lookups that left the walk before
the fall, and every read still queued, until the count rises past the highest
need again. The wait can be longer than the rows of a single read call for,
which costs nothing because the planner waits for the same rows.

A stream whose frame stops running while it is held (its last running cycle
had the highest need above the count) has every read that it is granted from
then on, until its next ``i_frame_start[n]``, completed like the reads of an
overwritten frame: without a bus read, as an error fill in list order, with no
error report. Reads granted before the fall reached the read master are shown
on AR as usual.

Timeout
^^^^^^^

The age of a read counts cycles from the cycle its address enters the issue
queue. When ``rd_timeout`` of the stream is not zero and the age of the
stream's oldest outstanding read exceeds it, ``ERR_RD_TIMEOUT`` is reported
once. The report is armed again when the stream has no read queued or
outstanding.

Errors and status
^^^^^^^^^^^^^^^^^

``o_rd_err_valid[n]`` pulses for one cycle with ``o_rd_err_code[n]``. A stream
reports at most one error per cycle. When several arise together the order is
``ERR_RD_RESP``, ``ERR_RD_FIREWALL``, ``ERR_RD_TIMEOUT``, and the others of that
cycle are not reported. A timeout counts as reported in that case too.

``o_rd_busy[n]`` is high from the cycle after the read master takes a request
of stream ``n`` until its fill has been taken by the cache.

Reset
~~~~~

Reset empties both units: every way becomes empty, every MSHR is free and
every queue and list is empty. ``o_pf_ready``, ``o_ex_ready``, ``o_fill_ready``,
``o_rrq_ready``, ``o_axi_arvalid`` and ``o_axi_rready`` come from a register that
reset clears. They are low while the units' reset is asserted and in the first
cycle after it, and may be high from the second cycle on.
Data and tag RAM contents are not cleared and are never used before a line is
allocated.
