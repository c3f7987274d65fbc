Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan (R1 to R9). A second reading of the plan against the
requirements found six more cases (R10 to R15). Once the unit specifications
were written, a reading of the interfaces between units found five more (R16
to R20). Work on isolation and frame control, and the first runs at the
product sizes, found R21 to R29. Three changes made for the viewfinder latency
were each reviewed before their RTL by a reviewer who had not worked on them
(R30 to R32), and so was a change of the frame begin made for timing (R33).
The gate-level run from unknown state found R34. A review of the plan for
the lens offset table found R35 to R37, and a reviewer who had not worked on
its specification found R38 to R45 in the specification before its RTL.
R46 to R48 close weaknesses that release 1.0 listed as known issues. The
review of the prefetch-depth revision (Design review of the architecture
plan, its DR-10 and DR-11) gave R49 and R50, and a reviewer who had not
worked on the takeover found R51 to R57 in its specification and in the plan
of its second design before that RTL. The review of the band order, mesh row
order, product settings and late-latch revisions (Design review of the
architecture plan, its DR-17, DR-18 and DR-20) gave R58 to R60. The late-latch
plan's review (its DR-15, DR-16 and DR-19) gave R61 to R63, and a reviewer who
had not worked on the late-latch specification found R64 to R74 in it before
its RTL. A reviewer who had not worked on the mesh row order found R75 in a
proposed change to it, which was then not built. Two defects found at the
engine's ports changed specified rules, the margin clamp and the way handover,
and a reviewer who had not worked on either found R76 to R83 in the new
specification text before its RTL. Two more defects found at the engine's
ports (the readout turn under the rolling-shutter solve, and late latch's
small-angle row budget) changed the mesh, the smoother and the check, and a
reviewer who had not worked on them found R84 to R94 in the new
specification text before its RTL. A defect found at the engine's ports (the
row limit moved a still camera's crop at the last vertex row and column)
changed the row limit again, and a fresh review of the new text before its
RTL gave R95 to R105.
Every case below was checked against the plan
or the specification, and the plan, the specification or the design was
changed. The last column names the test or run that covers the case. A test
that is not written yet says so, and it is also in the known-issues list
(``doc/known_issues.rst``).

Severity: critical means wrong output, a hang or a missed target in normal
product use; major means the same under a rarer sequence of events.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A 120 Hz trigger, or the next SOF of a backlogged bulk stream, arrives
       while the previous frame still has blocks planned and fills pending.
       Banks, ways and the stamp change mid-frame and a late fill lands in a
       re-allocated way.
     - critical
     - Start-of-frame events wait in a one-deep queue until the previous frame
       is written or dropped and no read is outstanding. A newer event replaces
       the waiting one and is counted as skipped. An externally triggered stream
       takes the frame in progress only past a programmed row count.
     - ``sched_skip``, ``sched_trigger`` (unit); ``trigger_120hz_a``,
       ``trigger_120hz_b``, ``trigger_120hz_c`` (top level, three trigger phases);
       ``rel_trigger_backlog_a`` to ``rel_trigger_backlog_c`` (the 120 Hz
       viewfinder beside a backlogged bulk stream of the same source)
   * - R2
     - A source switches from NV12 to P010 while one stream is mid-frame; a
       trigger of the other stream copies the new source bank and both streams
       read with the wrong layout.
     - critical
     - A source bank switches only at that source's own SOF. Each source keeps
       records of the frame being written and the last complete frame, and each
       stream takes a private copy with the frame it takes.
     - ``sched_srcgen`` (unit); ``rand_switch_a`` (``make test``) and
       ``rand_switch_b`` to ``rand_switch_d`` (``make regress``), top level,
       source 0 switched between NV12 and P010 under both of its streams,
       commits at six phases, ``rand_switch_a`` with one in the SOF cycle while
       both streams of the source are in a frame; the commit in the vertical
       blank in ``cover_switch_vblank`` (``make regress``)
   * - R3
     - Ways move from the preview (0xFF to 0x3F) to a starting bulk stream
       (0xC0). Depending on which frame starts first, a legal change is rejected
       or the bulk stream invalidates ways the preview still fills.
     - major
     - Ways and reserved MSHRs move only when free. The gaining stream keeps its
       old bank, or stays idle, until the giver has switched and has no fill
       outstanding in those ways.
     - ``sched_handover`` (unit) with the assertion that no way is held by
       two streams; ``way_handover``, ``reserve_handover`` and ``rand_mix_0``
       to ``rand_mix_5`` (top level)
   * - R4
     - A bulk stream with one way at scale 2.0 P010 needs about 486 lines per
       block against 384. The walk never completes, or lines are evicted before
       use and demand misses stall the shared execute path.
     - critical
     - Prefetched lines are pinned until their block retires. The oldest walk
       may take any unpinned way and younger blocks leave F ways per set. The
       commit check rejects masks smaller than F + 1. An execute miss is an
       internal error and an assertion.
     - ``cache_pressure``, ``cache_wide`` (unit, F = 3); ``sched_config``
       (illegal mask); ``bulk_two_ways`` (top level, smallest legal mask);
       ``rel_mask_max_scale`` (top level, smallest legal mask at scale 2.0)
   * - R5
     - The engine derived the buffer from its frame count. After a reset in
       mid-traffic, a lost SOF or a count wrap with a ring of three, it reads an
       old buffer under the new frame's rows and stamp.
     - major
     - The producer port carries a 2-bit buffer index sampled with SOF.
     - ``sched_drop_overrun`` (unit); ``overrun``, ``reset_first_access``,
       ``rand_reset_traffic`` (top level, reset in mid-traffic, four streams
       and a ring of three); ``missing_sof`` (top level)
   * - R6
     - With responses in order per ID the read latency is close to 250 cycles,
       so 64 MSHRs give 16.4 B per cycle against the 20 B per cycle that 3.4
       pixels per clock need.
     - critical
     - 128 MSHRs, twice the count in the requirements.
     - ``throughput`` (top level, output over whole frames);
       ``product_latency`` (``make product``, misses at the product sizes, see
       the known-issues list)
   * - R7
     - Level horizon, P010 preview at scale 1.52: all 16 blocks of a band wait
       for one row, one planner context stops there, and 150 to 240 KB remain to
       fetch after release.
     - critical
     - A resume row per lookahead block, so released rows of later blocks are
       walked; 16 blocks per stream; the preview fills its ways up to the
       reserve rule; 128 MSHRs.
     - ``planner_slow_producer``, ``planner_producer_gate`` (unit);
       ``preview_latency`` (top level, whose preview meets the bound but
       whose bulk stream never completes a frame); ``product_latency``
       (``make product``); see the known-issues list
   * - R8
     - A 120 Hz viewfinder on a 60 Hz source re-reads a complete frame every
       other trigger, so no bound timed from the release of the last row can
       hold for those frames.
     - major
     - The latency bound applies to bands whose last row is released after
       their frame starts. For re-read frames the time from frame start is
       reported with no bound.
     - ``preview_latency`` (top level) and ``product_example``
       (``make product``) report the time from frame start for re-read
       frames
   * - R9
     - The rolling-shutter solve queries past the newest gyro entry, so the
       answer depends on when the shared mesh sequencer reached the row and the
       preview changes with bulk load.
     - critical
     - Every query has a horizon computed from data, the requester waits until
       the history passes it, and the time is clamped to it. The horizon is
       visible at the mesh buffer write interface.
     - ``orient_query``, ``mesh_give_up`` (unit); ``mesh_accuracy`` (unit,
       replays horizons); ``two_bulk_slverr``, ``two_bulk_stall`` (top level,
       preview bit-identical with and without the bulk fault)
   * - R10
     - Output writes have no address window. A bulk stream committed with the
       preview's source address as its destination overwrites the source that
       the preview reads, and no error is raised.
     - critical
     - Each stream has a write window. The writer checks the whole byte range of
       every burst before AW and drops the stream's frame with a firewall error
       if it falls outside.
     - ``wr_firewall`` (unit); ``write_firewall`` (top level)
   * - R11
     - NV12, 512 wide, two ways, F = 1. Younger blocks N+1 and N+2 hit and pin
       lines A and B of a set while block N waits for a row. N then misses in
       that set and both ways are pinned by blocks that cannot retire first.
     - critical
     - In each set the ways pinned by blocks younger than the oldest walk are
       limited to the mask size minus F, counting pins made by hits and pins
       taken over. Lookups that would exceed the limit are refused and retried.
     - ``cache_review`` (unit, the case as stated)
   * - R12
     - Stream 1 holds ways 0-5 and stream 2 ways 6-7, and one commit swaps them.
       Each keeps its old bank waiting for the other, so neither new
       configuration ever takes effect.
     - major
     - Streams that block each other each finish their frame, release what
       their new bank omits and stay idle until the new bank is free.
     - ``sched_handover`` (unit, the swap); ``way_handover`` (top level)
   * - R13
     - A commit only marked the shadow bank pending, so shadow writes made for
       the next setup before the frame began leaked into the committed one (a
       new size with the old destination).
     - critical
     - A commit copies the stream's and its source's shadow registers into a
       pending bank in one cycle. Only that copy is checked and activated.
     - ``regs_commit`` (unit)
   * - R14
     - A source change commits a smaller source with a new viewfinder size. A
       trigger before the source's next SOF takes a frame with the old settings,
       the new bank fails its scale check against them and the viewfinder stays
       dark.
     - major
     - The stream's bank is checked against the source settings committed with
       it. Until a source frame of that commit exists, the stream keeps its old
       bank (or skips the trigger when idle) without a configuration error.
     - ``sched_srcgen`` (unit)
   * - R15
     - Planner boxes that span a mesh cell column can miss a source row, because
       bilinear interpolation is convex only inside one cell.
     - critical
     - Sub-blocks are split at mesh cell columns as well as rows, so each box
       lies inside one cell.
     - ``planner_basic``, ``planner_roll`` (unit, every tap of every
       coordinate that the coordinate unit emits against the planned lines)
   * - R16
     - A commit lands in the cycle that activates the stream's pending bank. The
       register block puts it straight into the active bank, and the scheduler
       checked it against an older source record, so a legal commit was refused.
     - major
     - The activation pulse names the checked bank by its source and
       generation, and the register block copies only that bank. A commit in
       the cycle of the pulse stays pending and is checked at the next begin, so
       no bank reaches the active bank unchecked.
     - ``sched_commit_activate``, ``regs_commit`` (unit);
       ``commit_on_activate``, ``commit_on_activate_illegal``,
       ``commit_on_sof`` (top level)
   * - R17
     - Beats of a dropped stream, held behind the writer, made cache lookups
       hundreds of cycles after the drop, after the next frame had invalidated
       the stream's ways, so that frame was dropped with an execute miss.
     - major
     - The window loader makes no lookup of a dropped stream from the cycle
       after the drop; the last answer returns within the execute latency. A
       late read-done of a dropped block is ignored by the scheduler.
     - ``rs_drop_stalled_lookups``, ``rs_drop_stalled_done``,
       ``rs_drop_credit_wall`` (unit)
   * - R18
     - The cache counted the MSHR reserve of every active bank while the
       scheduler counted only reserves held, so an abort of a stream with a
       large reserve, or a reserve swap, could starve the other stream.
     - major
     - The scheduler reports the reserve each stream holds, from its handover
       grant until its frame is written or its drain ends, and the cache keeps
       apart only those.
     - ``cache_reserve_abort``, ``cache_reserve_handover``, ``sched_reserve``
       (unit); ``reserve_handover``, ``reserve_abort`` (top level)
   * - R19
     - While a waiting stream's active mask overlapped a running stream's, the
       cache gave the way to the lower stream, so the running stream's pins were
       judged against the other stream's retired block.
     - major
     - A way belongs to the stream whose frame begin last cleared it, so
       ownership changes only at a frame begin; the cache checks that a running
       stream owns its mask and allocates only in ways it owns.
     - ``way_handover`` (top level, a swap of masks between running streams)
   * - R20
     - The handshake outputs kept their values for two edges after reset was
       asserted, so AXI valids stayed high into the interconnect's reset.
     - major
     - Handshake outputs close at the first edge that samples reset, through a
       registered enable in the reset synchronizer; the units reset one edge
       later.
     - ``reset_first_access`` (top level), ``random_start`` (top level)
   * - R21
     - A stream's source buffer is overwritten while reads of its frame still
       wait in the read master. They were issued for up to 10 cycles after the
       producer's SOF and read rows of the new frame.
     - critical
     - From the cycle after an SOF names a stream's buffer, the read master
       shows no new read of that stream and completes the queued ones as error
       fills without a bus read. A read already shown stays on AR until taken,
       as AXI requires.
     - ``axi_overrun`` (unit); ``drop_storm``, ``bulk_two_ways``,
       ``overrun_backpressure`` (top level)
   * - R22
     - Two streams' MSHR reserves together exceed the MSHR count. The second
       stream waited for a reserve that could never be handed over.
     - major
     - A reserve that cannot fit beside the claims of the other streams is a
       configuration error: the frame is dropped with ``ERR_CONFIG``.
     - ``sched_reserve`` (unit); ``reserve_never_fits``, ``rel_config_rules``
       (top level)
   * - R23
     - A bulk stream reads one source frame for more than 16 source frames. The
       4-bit source frame count wrapped and the frame was taken as still being
       written, so the row gate held released rows back.
     - major
     - A flag per stream records whether its source frame is still being
       written; the source's next SOF clears it.
     - ``sched_count_wrap`` (unit); ``bulk_long_frame`` (top level)
   * - R24
     - A block's footprint exceeds its stream's ways (roll past the 3.6 degrees
       that F assumes). The oldest walk finds no victim and the stream hangs.
     - critical
     - The cache answers the oldest block's lookup with a footprint status when
       every way of the set is filled and pinned by that block or younger ones.
       The planner reports it and the scheduler drops the frame with
       ``ERR_FOOTPRINT``; the next frame plans normally.
     - ``cache_footprint``, ``planner_fp_err``, ``sched_drop_footprint``
       (unit); ``footprint_roll6`` (top level)
   * - R25
     - The producer's SOF pulse is lost while it goes on to the next frame, so
       the released-row count falls with no SOF.
     - major
     - The row gate follows the producer's count of the cycle before, down as
       well as up. The stream waits and drops with ``ERR_PROD_TIMEOUT`` when
       the count stalls, and recovers at the next SOF.
     - ``planner_count_fall``, ``sched_drop_prod_timeout`` (unit);
       ``missing_sof`` (top level)
   * - R26
     - A 120 Hz viewfinder takes the source frame being written with half its
       rows released. It first catches up on the released bands, about 48
       bands at 8,192 cycles each, so the bands released during the catch-up
       cannot be written within 11,000 cycles by any engine of 4 pixels per
       clock.
     - major
     - The bound covers the bands released after the frame began and after the
       stream has written every earlier band (interface specification,
       Preview latency). The others are reported from the frame start.
     - ``product_example`` (``make product``)
   * - R27
     - The worked firmware example programmed the viewfinder with a lead of ten
       line times and a token bucket of eight blocks. Vertex rows then waited
       for gyro data from rows far below their band, and only half a band could
       issue at strict priority.
     - major
     - The mesh specification gives the least lead of a viewfinder (Viewfinder
       lead) and the give-up limit it needs; the frame control page gives the
       bucket rule (depth at least the blocks per band). The example follows
       both.
     - ``mesh_product_pace`` (unit); ``product_latency`` (``make product``)
   * - R28
     - Two very short edge blocks of different streams ahead of a full block
       left the coordinate unit without a free block buffer for up to 26
       cycles.
     - minor
     - The coordinate unit has four block buffers.
     - ``coord_edge_pairs``, ``coord_edge_corner`` (unit)
   * - R29
     - A stream is dropped while the writer holds a partial chroma row that
       wrapped past the end of its word ring. The words given back were counted
       one bit too wide, 16 too many, so the used count read as a full ring and
       the writer refused every sample from then on: the execute path of every
       stream stopped.
     - critical
     - The words of a dropped partial row are counted modulo the ring size.
       Every writer test ends by checking that samples are taken again after
       the drain.
     - ``wr_drop_wrap`` (unit); ``bulk_two_ways`` (top level)
   * - R30
     - The planner evaluated the chroma corner of a block's last row half an
       output row below the last chroma pair and grew every box by one more
       LSB for a rounding that does not occur. At the product viewfinder 898 of
       1,152 chroma boxes ended one row past the highest tap, and 56 of 72
       bands waited two line times longer than their taps need.
     - critical
     - Chroma corners at the last column and the last row take the offsets of
       the last chroma pair, and the tap range has no rounding allowance. The
       rule stays bilinear in the weights and every later step is monotonic, so
       every tap stays inside the box.
     - ``planner_product`` (exact line set from the model), ``planner_tap_edge``
       (unit); ``plan_gate`` proof; ``product_latency`` (``make product``)
   * - R31
     - While a viewfinder block waited for its fills, the deficit round robin
       issued BULK blocks, and the coordinate unit and the offer register held
       up to five BULK blocks ahead of execute, so the first block of a band
       waited 1,500 to 2,500 cycles behind BULK work. A hold on a timer alone
       would idle execute and, with a short bucket period, starve the BULK
       stream while the service bound in blocks still held.
     - critical
     - Step 2 of issue arbitration is closed while a running viewfinder has
       1,024 beats or more issued and not retired ahead of it, and while a
       walked viewfinder block with a token waits for its fills, for at most
       1,024 cycles and only while execute has issued work (Frames, Closing
       step 2). No closed cycle idles execute, so the bound in blocks bounds
       the wait in cycles.
     - ``sched_hold_*`` (unit); ``sched_bound`` proof with the closing rules
       and ``a_work_conserving``; ``throughput``; ``product_latency``
       (``make product``)
   * - R32
     - A younger block's miss was refused unless its set kept ``F`` unpinned
       ways beyond those the oldest walk had already pinned, so only about a
       fifth of a viewfinder band was placed before its last row was released.
     - major
     - Where ``L`` is at least 2 a younger miss counts the ways pinned by the
       oldest walk toward ``F`` and still needs ``Y + 1 <= L``, so younger pins
       never exceed ``K - F`` and the deadlock argument holds. Streams with
       ``L`` below 2 keep the old count, so a two-way BULK stream drops no
       earlier on a footprint overflow than before. The takeover rules of
       R49 have since replaced this count.
     - ``cache_band``, ``cache_band_skip``, ``cache_band_paced`` (unit);
       ``product_latency`` (``make product``)
   * - R33
     - The confirm cycle of a frame begin compared the live pending generation
       ahead of the frame-record enable, 38 ps against the 278 ps margin in
       unit synthesis. A registered compare that sampled the bank before the
       settle cycle would miss a commit in the apply cycle, so the frame would
       begin on the old active bank while holding the checked bank's ways and
       reserve.
     - major
     - The compare is registered in the settle cycle. A commit three or more
       cycles before ``o_frame_start[n]`` restarts the begin, and a commit in
       the cycle of the activation pulse or later stays pending while the
       pulse still copies the checked bank (Frames, Begin).
     - ``sched_commit_activate`` (unit: exact begin cycle for commits three
       and two cycles before the frame start, pending and active-bank begins,
       differing way masks, a disabling commit); ``commit_on_activate``,
       ``commit_on_activate_illegal``, ``commit_on_apply``; ``sched_gate``
       proof; unit synthesis of ``kv_sched``
   * - R34
     - Started from unknown state, the engine netlist left control registers
       of the scheduler, planner, smoother, mesh engine, resampler lanes and
       cache unset by reset. In the first frame an unknown prefetch valid
       reached the cache through the planner's walk, the AXI read valid became
       unknown and no read was issued. RTL simulation hid it, because its
       conditions take an unknown as false.
     - major
     - Every control register named is reset, and data registers load only
       with their valid, so no unknown reaches a port.
     - ``one_frame`` and ``one_frame_random`` (``make gate``, the netlist
       from an all-unknown start); ``reg_access`` with ``kv_gate_xcheck``
   * - R35
     - A pincushion table with 5 to 27 pixels at the corners takes a bulk block
       past 32 rows or 320 bytes, so it needs two or three lines of one set
       against its two ways. The boxes bound which lines a block reads, not how
       many fall in one set, so the commit check passes and the corner blocks
       overflow and drop.
     - major
     - The footprint bound at commit includes the table's stretch and shear
       with scale and roll (Cache, Footprint bound).
     - ``sched_lens_rules`` (unit); ``lens_corner_masks``, ``lens_illegal``
   * - R36
     - A table switched at SOF k+1 is used by a 120 Hz preview re-reading
       frame k and by a bulk frame running behind, which then mix tables.
     - major
     - The table belongs to the source frame record, each stream frame uses
       its source frame's table, and a bank still named by a record, event or
       frame is not rewritten (Mesh, Table banks).
     - ``sched_lens_held`` (unit); ``lens_switch_every_frame``,
       ``rand_lens_0``
   * - R37
     - A pincushion table of 256 pixels at the corners with a 90% crop: the
       clamp, ignoring the table, allows corrections that take the output
       corners outside the sensor.
     - major
     - The margin use takes the table's stretch and the extents it uses at
       rest, and the commit rejects a table that alone moves the crop outside
       the source.
     - ``smoother_lens_case`` (unit); ``lens_fast_pan``, ``lens_illegal``
   * - R38
     - The cache took the footprint bound from the scales alone, so with a
       lensed ``F`` of 3 and a mask of four ways it still let younger blocks
       pin three ways, and the oldest corner block overflowed.
     - major
     - The check computes ``F`` once per frame and the frame carries it to the
       cache.
     - ``lens_corner_masks``
   * - R39
     - The first bound with the table scaled the roll rise by the horizontal
       stretch and left out two shear terms, so a vertical stretch of 10% gave
       ``F = 1`` for a block that spans 32.4 rows. Past 12 line columns, or
       with chroma over 32 rows, more lines share a set than it counted.
     - major
     - The bound of Cache, Footprint bound, and a check that rejects
       ``B > 704`` and neighbour differences over 1,024 pixels.
     - ``lens_illegal``; a unit test of the bound
       against a count of lines per set is not written yet
   * - R40
     - The margin use multiplied each axis by its own stretch only, so a pure
       pitch at the clamp, with a radial table of 256 pixels at the corners,
       moved a corner 12.9 pixels outside the sensor.
     - major
     - Each axis takes the shear of the other's shift (Orientation, Path
       smoother).
     - ``lens_fast_pan``
   * - R41
     - Testing the crop at eight points missed an outward peak of the table
       between them, 28 rows outside the source for a table whose points
       passed.
     - minor
     - The check tests every crop edge at its ends and at every grid line it
       crosses, where the bilinear offset along the edge has its extremes.
     - ``lens_illegal``
   * - R42
     - The table rules needed 32 table words and about 14 multiplies a point
       inside the three cycles of the field check, from a bank that sits in
       the mesh generator, with no port to read it and no path for the
       extents to the smoother.
     - major
     - A table check of fixed latency with its own read port follows the
       field rules, and the frame carries ``ex``, ``ey`` and ``F``. The four
       streams take the port in turn, so the check takes 1,024 cycles
       whatever the other streams do (Frames, Configuration check).
     - ``sched_lens_rules``, ``sched_lens_held`` (unit); ``lens_illegal``
   * - R43
     - Taking a new shadow bank cleared neither ``complete`` nor the stretch
       values, so 561 words written without a new index write kept the old
       bank's stretch and completeness, or a partial table passed.
     - major
     - Taking a shadow bank starts a sweep (Registers, Lens tables).
     - a register unit test of both sequences (with the register RTL)
   * - R44
     - With the table enabled and all zero, a crop at scale 0.5 with zero
       margin was rejected, because its outer pixel centers lie a quarter
       pixel outside ``[0, W - 1]``.
     - minor
     - The moved points are tested against the crop rule's edges,
       ``-0.5`` to ``W - 0.5``.
     - ``lens_illegal``
   * - R45
     - A stream whose source table failed a rule stayed blocked until it was
       committed again, though the next table of the source was good, so a
       bad table committed through the bulk stream stopped the preview.
     - minor
     - A frame that fails a lens rule alone is dropped without blocking the
       stream.
     - ``lens_illegal``
   * - R46
     - Two SOFs of one source arrive in consecutive cycles. The record of the
       first frame took its frame number from the source count two cycles
       later, which had also counted the second SOF, so the frame was taken
       as still being written. A stream that took it read with the second
       frame's released-row count and waited for rows it did not need.
     - major
     - The frame number travels with its SOF through the two-cycle record
       pipeline. The first frame of such a pair is complete from the second
       SOF (Frames, Source frames).
     - ``sched_sof_pair`` (unit)
   * - R47
     - A lost SOF lowers the producer's released-row count. Up to three
       lookups that had left the planner's walk, and every read already
       queued in the read master, still issued on AR for rows above the
       fallen count.
     - major
     - Each read request carries the rows its line needs. The read master
       passes over a running stream while the highest need of its queued reads
       exceeds the stream's rows available, and completes those reads without
       a bus read if the frame stops meanwhile (Tile cache, Read master,
       Released rows). A read granted before the fall reaches the read master
       is still shown (known issues).
     - ``axi_rows`` (unit). ``missing_sof`` (top level) passes, but a count
       in a local copy of its run found no cycle with a read held, so no
       top-level test reaches the case yet
   * - R48
     - Synthesis warned of twelve reads that could pass the end of an array:
       the FIFO at depths 13 and 40, the 48-set line state of a cache bank,
       the RAM models at 33, 48, 132 and 384 words, the planner's vertex
       buffer, the filter's output FIFO and the resampler's beat RAM tile.
       Simulation gave unknowns there and the netlist any value, which kept
       the equivalence checks from treating unknowns as free values.
     - major
     - The FIFO, the RAM models and the macro row select read through a
       guard below a power of two, and a single row of macros is read
       without a select. The cache bank guards its set reads, whose hash
       never names a set past the last. The vertex read drops the top bit of
       a column offset that is at most 15. ``make elab`` fails on such a
       read in the plain build and ``make synth`` in the macro build.
     - ``common_fifo13``, ``common_fifo40``, ``common_ram384``,
       ``common_macros_one_tile``, ``common_macros_three_rows`` (unit);
       ``make elab``; unit synthesis of ``kv_cache``, ``kv_planner``,
       ``kv_resampler``; ``make equiv`` of every unit with the unknowns of
       the RTL free (syn/README.rst)
   * - R49
     - With takeover by the oldest walk, a pin that records only the youngest
       block cannot tell whether a block between the oldest and the youngest
       holder still needs a line, so a takeover evicts a line that a block in
       execution reads. Younger blocks filling every way make the oldest
       unretired block meet the overflow condition. A takeover answered after
       a refused lookup of the losing block is ignored, and a one-shot
       walk-done pulse leaves the losing block unwalked.
     - critical
     - Every way keeps a holder mask, one bit per lookahead slot. A takeover
       takes only a way that is not pending and that no block at or before
       the taker holds, and names its losers beside its answer, on their own
       port. The overflow answer needs every way held by the oldest unretired
       block itself. The planner keeps a finished block until every older
       block is reported, sends a losing block back to walk from its first
       line once its lookups are answered, and reports walks in block order
       (Prefetch lookups in the tile cache, Responses in the planner). With
       takeover a way mask of ``F`` ways is free of deadlock, so the commit
       check asks ``K >= F`` (Footprint bound).
     - ``cache_takeover``, ``cache_review``, ``cache_takeover_events``
       (takeover beside a refused lookup of the losing block, a retirement and
       an error fill swept across the takeover, a frame begin after it),
       ``cache_wide_min`` (``K = F`` at ``F`` = 3, 3, 1 and 1), the holder
       model of ``cache_random`` and the band tests with
       ``a_takeover_oldest``, ``a_takeover_unguarded``, ``a_lost_with_answer``
       and ``a_ex_no_miss`` (unit); ``planner_takeover``,
       ``planner_takeover_drop`` with ``a_lost_younger``,
       ``a_lost_not_reported`` and ``a_report_in_order`` (unit); ``rand_*``;
       ``product_latency`` (``make product``); ``make formal``:
       ``cache/takeover`` ``prove`` (the classification of one set),
       ``cache/holders`` ``hold`` and ``hold_last`` (the holder masks of the
       first and the last set of a bank name every block that needs a line,
       and no takeover displaces a block at or before the oldest walk) and
       ``cache/holders`` ``cover``. The planner's side of the takeover is not
       proved.
   * - R50
     - With the viewfinder's ways full of younger pins, its refused blocks
       retry every 64 cycles at several walk cycles each, viewfinder first,
       and the bulk stream's walks get few engine cycles, so the bulk runs dry
       after the blocks it has walked.
     - critical
     - A younger block refused for a way waits for a freed way (a retirement
       or an error fill) or until it is the oldest walk, and takes no walk
       cycles meanwhile. Streams with new walks go ahead of a stream whose
       candidate was refused, except that a stream's oldest walk never counts
       as refused, and a block's refusal mark clears when its refused line is
       answered. MSHR refusals keep the timed retry.
     - ``planner_ways_full``, and the case of ``cache_takeover_events`` in
       which another stream allocates while one stream's ways are full
       (unit); walk-engine cycles by stream and execute idle cycles by cause
       printed by ``product_latency`` (``make product``); ``make formal``:
       ``cache/holders`` ``oldest`` (the oldest unretired block's walk is
       refused a way only while a way of its stream in the set is pending,
       never for ways that younger blocks hold); ``planner_preview_oldest``
       (unit), which refuses the viewfinder's oldest walk a way while the
       bulk stream has new walks and retries waiting, and fails when more
       than one bulk walk begins between the cycle in which the refused block
       can walk again (plus a margin of 10 cycles) and its next lookup of the
       refused line. On a scratch copy of the RTL in which retries rank ahead
       of new walks, it failed in 4 of 632 refusals, with up to 7 bulk
       retries begun ahead of the oldest walk.
   * - R51
     - With the takeover's pick one stage after the classification, a
       younger block's lookup of the taken line, taken three cycles after the
       taker's, classifies on the old state, hits the taken way and adds its
       bit to the mask that now holds the taker's line, so the block is
       reported without its line. Two misses of one set can also pick the
       same way.
     - critical
     - The taking way is chosen in the classification cycle, ranked by
       holder age there, and registered, so a same-set lookup still waits
       two cycles and classifies after the update. The lost mask is read from
       the state that the update replaces (Cache, Prefetch lookups).
     - ``cache_takeover_events`` (same-set lookups 0 to 4 cycles behind a
       takeover, a hit on the taken line and a second miss, against the
       holder model) (unit); ``make formal``: ``cache/holders`` ``hold``
   * - R52
     - Taking a tilted band right to left in the planner alone would let the
       writer's row count move when the band's last block in raster order is
       answered, before the others are written, and a lower-numbered block,
       as the oldest walk, could take a line from an already reported block
       of the same band.
     - critical
     - The band order is not changed; blocks are still numbered, walked,
       reported, issued and retired in raster order. Release order needs the
       scheduler to number a band's blocks in the chosen order before its
       first dispatch and the writer to count a band's blocks. That is how
       the band order was later built (Frames, Band order).
     - ``a_report_in_order`` (unit) holds the planner's order;
       ``band_roll_pos``, ``band_roll_neg``, ``band_faults`` and
       ``band_flip_commit`` (top level) check each band's order against its
       vertices and every advance of ``o_written_rows`` against the
       acknowledged bytes
   * - R53
     - A refusal classified in the cycle in which a retirement reaches the
       cache is answered at the last cycle that the freed window covers, so
       any further stage would lose the wake-up of a younger block.
     - major
     - No stage was added to the classification; the oldest walk wakes as a
       level (Planner, Responses).
     - ``cache_takeover_events``, ``planner_ways_full`` (unit)
   * - R54
     - A block's refusal mark never cleared, so a viewfinder's oldest walk,
       once refused for MSHRs or for pending ways, ranked behind every new
       bulk walk.
     - major
     - A stream's oldest walk never counts as refused, and the mark clears
       when the refused line is answered ``PF_DONE``.
     - ``planner_preview_oldest`` (unit); walk-engine cycles by stream in
       ``product_latency`` (``make product``). On a scratch copy of the RTL
       whose oldest walk counts as refused, ``planner_preview_oldest``
       failed in 4 of 581 refusals, with up to 7 new bulk walks begun ahead
       of the oldest walk
   * - R55
     - With ``K >= F`` no spare way is left, so a stale or missing holder bit
       becomes a false footprint overflow or a stalled walk.
     - major
     - Holder masks proved over time for one set of a bank; masks of exactly
       ``F`` ways tested at every footprint the test sources allow.
     - ``cache_wide_min`` (unit); ``mask_f_ways``,
       ``footprint_roll6_one_way``; ``make formal``: ``cache/holders``
       ``hold`` and ``hold_last``
   * - R56
     - The property that the oldest walk is never refused a way once every
       older block has retired is false: it is refused while a younger
       block's fill in its set is pending.
     - major
     - The proof states that the oldest walk is refused only while a way of
       its stream in the set is pending. That the wait ends with the fill is
       reasoned, not proved, and is in the known-issues list.
     - ``make formal``: ``cache/holders`` ``oldest``
   * - R57
     - The planner ignored lost slots whose block had left it, which is what
       a wrong takeover of a reported block's line would look like.
     - major
     - An assertion that no lost slot lies between the retired pointer and
       the oldest unreported block. A slot retired in the decision cycle can
       still be named, which only walks a later block of that slot again; it
       is in the known-issues list.
     - ``a_lost_not_reported`` in every planner unit test and top-level test
   * - R58
     - A 120 Hz viewfinder on one stream over a 60 Hz source begins each
       following frame behind a re-read, with hundreds of rows already
       released, and about seven bands of every following frame wait some
       320,000 cycles past the bound. The latency definition's clause that
       timed only bands released after the earlier bands were written hid
       this.
     - critical
     - The viewfinder stream begins its frames at the source SOF, the re-read
       frames run on a second stream of the same source that never delays
       it, and the clause is removed from the latency definition.
     - ``band_reread_viewfinder`` (top level, every band of four following
       viewfinder frames beside a re-reading stream and a backlogged bulk
       stream); ``preview_latency_spec`` and ``preview_latency_tall_spec``
       (top level, bands timed without the clause); ``product_120hz``
       (``make product``), the run in the 120 Hz configuration that the
       review asks for
   * - R59
     - Masks swapped in one commit (stream 0 from 0x3F to 0xF8, stream 1 from
       0xC0 to 0x07): each waits for the other, and two overlapping pending
       masks whose frames start in one cycle could both take a way.
     - major
     - A waiting stream gives up every way its new mask does not contain, and
       only the lowest-numbered stream applies a bank in a cycle (Frames, Ways
       and MSHR reserves). Between frames a stream holds only its way claim,
       so an idle giver lets go of the swapped ways when the commit lands.
     - ``way_swap_first0``, ``way_swap_first1``, ``way_swap_same`` (top
       level, the swap with either SOF first and with both in one cycle,
       frame begins checked against a model of the way holds, active views
       read back, exact output); ``sched_handover`` (unit)
   * - R60
     - Two PREVIEW streams, one re-reading: its horizons have all passed and
       are the lowest, so a lowest-horizon row order builds its rows ahead of
       the following viewfinder's row.
     - minor
     - A following PREVIEW stream's rows go first, then the others by lowest
       horizon (Mesh, Scheduling of row jobs).
     - ``band_reread_viewfinder`` (top level, a re-reading PREVIEW stream
       beside a following viewfinder and a backlogged bulk stream, every
       viewfinder band within 11,000 cycles of its release)
   * - R61
     - Late-latch rule "row v stored before the first source row of the band
       above it": every band of cell row v-1 reads row v, so a band whose last
       row is released long before row v's scan-out waits for it and is
       written about 230,000 cycles late (plan review DR-15).
     - critical
     - A late-latch row's horizon is the earlier of its source-row horizon
       and its scan-out time less the latch lead (Mesh, Late latch).
     - ``mesh_ll_horizon`` (unit, both terms binding, following and re-read
       frames); ``smoother_ll_case`` (unit, the smoother's horizon);
       ``mesh_ll_product_pace`` (unit, the viewfinder lead rule at the
       product load with late latch on). The product run in the 120 Hz
       configuration with late latch is not built (known issues).
   * - R62
     - The smoother fed only the orientation predicted at scan-out: a re-read
       frame 19 ms from exposure to scan-out during a 120 degree per second
       tilt needs about 131 pixels of correction against 129 rows of margin,
       and the clamp never acts (plan review DR-16).
     - critical
     - The clamp measures the correction against the row-0 exposure
       orientation, with the per-row angle budget taken from the margin when
       stabilization is off (Orientation, Late latch).
     - ``smoother_ll_case`` (unit, the clamp against ``q_m`` with and
       without the budget, rotation beyond the margin); ``top_ll_tilt``,
       ``top_ll_tilt_eis`` (top level, fast tilt with a re-read frame, every
       source coordinate of the crop inside the source), and
       ``top_ll_tilt_rs``, ``top_ll_tilt_eis_rs`` with the rolling-shutter
       solve on as the product runs it (R77)
   * - R63
     - An extrapolated query whose horizon lies exactly on a sample stamp has
       no end entry for its interval yet, so its rate depends on when the
       query runs (plan review DR-19).
     - minor
     - A late-latch requester waits for an entry stamped strictly after its
       horizon.
     - ``orient_ll_stamp`` (unit, the same answer whatever the query's
       timing); ``mesh_ll_stamp``, ``smoother_ll_case`` (unit, the strict
       wait)
   * - R64
     - A re-read frame's source-row horizons all lie in the past at its
       event, so the earlier-of rule builds all 17 rows at the frame begin
       with spans of 8 to 12 M ticks, far past the span limit, and execution
       does not follow the display.
     - critical
     - A frame whose event took the last complete source frame takes the
       scan-out term alone, for its rows and its smoother run; the frame
       record carries ``reread``.
     - ``mesh_ll_horizon`` (unit, 51 re-read rows where the minimum would
       differ); ``smoother_ll_case`` (unit); ``sched_stamp`` (unit, the
       ``reread`` bit); ``band_reread_viewfinder`` (top level)
   * - R65
     - The smoother's exposure query was extrapolated, so the clamp measured
       against a turn the rows never see; a tilt that stops just after the
       horizon leaves the crop 19.6 pixels outside the source on a re-read
       frame.
     - major
     - The exposure query is made with ``extrapolate`` clear and held at the
       horizon as without late latch.
     - ``smoother_ll_case`` (unit, first query with ``extrapolate`` clear);
       ``top_ll_tilt``, ``top_ll_tilt_eis`` (top level)
   * - R66
     - The specification of the row order did not carry the DR-20 rule, so a
       re-reading stream's four ready rows could run ahead of a viewfinder
       row.
     - major
     - The rule went into Mesh (Scheduling of row jobs).
     - ``mesh_row_order`` (unit); ``band_reread_viewfinder`` (top level)
   * - R67
     - With late latch, ``eis_en`` and ``rs_en`` clear, rows wait for their
       horizons, but the viewfinder lead rule applied only with ``rs_en``
       set, so firmware that follows the text misses the bound by 273,000
       cycles.
     - minor
     - The lead rule covers every late-latch row that has queries.
     - none; the rule is a firmware rule of Mesh (Viewfinder lead)
   * - R68
     - The filter state of a late-latch frame carried into later frames
       without it, so a stream that clears ``ll_en`` never gives the output
       of the engine without late latch again.
     - minor
     - ``q_v`` and ``q_ref`` are invalid when ``ll_en`` differs from the
       frame that stored them; the promise of identical output is stated for
       a stream whose ``ll_en`` has been clear since reset.
     - ``smoother_ll_case`` (unit, both directions); ``top_ll_toggle`` (top
       level)
   * - R69
     - The query latency rose to 56 cycles for every query while figures of
       the lead rule and the test plan kept 32.
     - minor
     - One latency, ``Q_LAT`` = 56, for every query; ``A`` of the lead rule
       is 4,000 cycles; the promise of identical output covers values, not
       cycles.
     - every top-level test (the scoreboard checks each answer at 56
       cycles); the orient unit list
   * - R70
     - A give-up answer with the horizon on the newest stamp was said to set
       ``after_newest``, which the query rules do not.
     - minor
     - The text says "while the history still ends before h".
     - ``orient_ll_stop`` (unit)
   * - R71
     - A drop between the smoother's two queries left open whether the
       second is raised, so the span and give-up counts could differ by one
       between the model and the design.
     - minor
     - The second query always follows the first.
     - ``smoother_ll_case`` (unit, a drop and a replacing start between the
       two queries)
   * - R72
     - With the lens table the report cycle of the budget rule's failure was
       ambiguous (three readings).
     - minor
     - Each pass runs four cycles longer; failures report at ``t + 11`` and
       ``t + 11 + 1024``.
     - ``sched_budget`` (unit)
   * - R73
     - The latch-lead rule for a re-reading stream left out the wait for a
       sample stamped after the horizon, up to 48,600 ticks.
     - minor
     - The rule adds ``W`` (Mesh, Late latch).
     - none; firmware rule
   * - R74
     - The test plan's display timing scanned output rows below about 1,272
       out before their source rows were released for a following
       viewfinder.
     - minor
     - The following viewfinder's ``ll_offset`` is 3,500,000 ticks in the
       tests.
     - ``top_ll_pan``, ``top_ll_shake`` (top level, the test plan's timing)
   * - R75
     - A proposed narrowing of the row order, a following PREVIEW row first
       only while it is one of the next three rows, ties a row's store time
       to the retirement of the band three bands earlier, so in the small
       set-ups the viewfinder lead rule fails for almost every band; nor can
       any row order give the bulk stream back the row engine time that the
       three small tests need.
     - major
     - The proposal was not built; the row order stays as the plan gives it,
       and the tests whose row engine is over-subscribed are in the
       known-issues list with the arithmetic.
     - ``throughput``, ``mask_f_ways``, ``preview_latency_spec`` (top level,
       listed as failing)
   * - R76
     - The clamp's first draft tested each corner of the crop only against the
       two edges beside it. A roll of 101.5 to 178 degrees (a stream whose
       virtual orientation is old, or horizon lock after a large roll) carries
       a corner past the far edge, so the frame passed unclamped with output
       pixels up to 633 pixels outside the source.
     - major
     - Every corner is tested against all four edges of the grown crop
       (Orientation, Path smoother).
     - ``smoother_margin_case`` (unit, yaw, pitch and roll); ``margin_exhaust_yaw``,
       ``margin_exhaust_wide`` (top level)
   * - R77
     - With the rolling-shutter solve on, each vertex row adds the camera's turn
       since row 0 to the clamped correction. A 0.5 rad/s pan of the 4K stream
       with the virtual camera 0.3 rad behind puts output pixel (0, 2159) 40
       pixels outside the source after the clamp.
     - major
     - Each row with ``rs_en`` set is checked where it is built and moved
       back as a whole where its line of output pixels would leave the
       source (Mesh, Row limit).
     - ``mesh_row_limit``, ``mesh_row_limit_lens``,
       ``mesh_row_limit_overhang`` (unit); ``margin_exhaust_rs``,
       ``margin_exhaust_rs_neg``, ``margin_exhaust_rs_tilt`` (top level)
   * - R78
     - The late-latch rooms ``bx`` and ``by`` are small-angle figures. A row's
       own turn on three axes at once exceeds them by 20 to 55%, so with
       ``ll_en`` set and ``eis_en`` clear the viewfinder at ``ll_budget``
       13,018 puts output pixel (0, 0) 23 pixels above the source with no
       correction at all.
     - major
     - The rooms bound the real shift of a turn of the row budget at the edge
       of the crop grown by its margins, with the table's stretch, and the
       smoother lowers a budget that the margins cannot hold to ``b_fit``.
       The configuration check's budget rule is removed (Orientation, Late
       latch; Frames, Configuration check).
     - ``smoother_budget_defect``, ``smoother_budget_fits``,
       ``smoother_budget_lens``, ``smoother_budget_used_up``,
       ``smoother_budget_sweep``, ``sched_budget`` (unit);
       ``ll_budget_corner``, ``ll_budget_corner_lens``, ``ll_budget_max``
       (top level)
   * - R79
     - The test points' rays were written with a divide by ``fx`` and ``fy``.
     - minor
     - The unit takes the reciprocals of ``fx`` and ``fy`` from its own
       reciprocal unit, and the tolerance covers its error.
     - ``smoother_margin_case`` (unit)
   * - R80
     - Two streams that re-run their active banks in place of newer pending
       ones take turns holding the two ways that a third, waiting stream
       needs, so it never finds both free while their source is stopped.
     - major
     - A stream in its handover claims its whole bank, and an old active bank
       that meets that claim is skipped. An old active bank also counts the
       larger of each other stream's held reserve and reserve claim.
     - ``sched_ways_fallback_ways``, ``sched_ways_fallback_reserve`` (unit)
   * - R81
     - A stream committed to take ways in an earlier ``COMMIT`` write than the
       stream that gives them up is refused at its handover, where the old
       rule let it wait.
     - minor
     - Firmware commits moved ways or reserve in one write, or the giver first
       (Frames, Ways and MSHR reserves; Registers, Banks and commit).
     - ``sched_handover`` (unit, the refusal and then the giver first)
   * - R82
     - An abort in the handover cycle in which the bank would be refused had
       no defined outcome.
     - minor
     - A begin that restarts in that cycle restarts with no event, is not
       blocked and takes no part in that cycle's refusal (Frames, Requests
       that meet).
     - not written; in the known-issues list
   * - R83
     - "Refused" covered both an ``ERR_CONFIG`` refusal and a skipped event,
       so whether a skip cleared the stream's claims had two readings.
     - minor
     - Only an ``ERR_CONFIG`` refusal clears the claims. A skipped event
       leaves them as the claim list gives them.
     - ``sched_ways_fallback_ways`` (unit)
   * - R84
     - The row limit took its allowances from the estimates 0 of every
       vertex. The first vertex row past the last output row can lie outside
       the source at rest when the frame is clamped at that edge, and the
       row above it then kept its whole allowance, so pixels of the last cell
       row could still leave the source (7.4 pixels at a 1080-row output).
     - major
     - Row 16 is checked at output row ``out_h - 1``, between row 15 as
       stored and row 16, so the last cell row stays inside (Mesh, Row
       limit).
     - ``mesh_row_limit_overhang`` (unit); ``margin_pan`` (top level)
   * - R85
     - Vertex columns past the output, which no pixel reads, entered the
       row's extremes and could zero an allowance at rest.
     - minor
     - The extremes are taken over the columns that pixels read.
     - ``mesh_row_limit_overhang`` (unit, output 260 wide)
   * - R86
     - A limited vertex takes its allowance from another vertex's estimate,
       so it can be 1/8 pixel from a model that forms its own.
     - minor
     - Mesh, Accuracy states the bound of a row that the limit moves
       (R96).
     - ``mesh_row_limit`` (unit)
   * - R87
     - A budget at ``b_fit`` leaves the clamp no room for the correction of
       row 0, and the old check would have refused it. Nothing tells
       firmware that the budget was lowered.
     - major
     - The specification says so and gives firmware the rule of keeping the
       budget well below ``b_fit``. No register reports the row budget in
       use.
     - ``ll_budget_max`` (top level); in the known-issues list
   * - R88
     - The reciprocal unit can fall below the true reciprocal by 2^-28, so
       rounding the products up did not make ``bx`` and ``by`` upper bounds.
     - minor
     - The reciprocals are raised by 9 units of 2^-30 before use.
     - ``smoother_budget_sweep`` (unit)
   * - R89
     - The formats of ``A``, ``B``, ``S``, ``T`` and the rooms, and the way
       ``b_fit`` is found, were not given, so the tolerance could not be
       checked.
     - minor
     - Orientation, Late latch gives the formats and the bit search, exact
       against the unit's ``T``.
     - ``smoother_budget_sweep`` (unit)
   * - R90
     - Whether the floor on ``r.w`` alone counts as a budget event, and what
       a row budget of zero does, were not stated.
     - minor
     - A component above ``B`` is a clamp, the floor alone is not, and with a
       row budget of zero every turned row pulses.
     - ``mesh_ll_row_budget``, ``mesh_ll_half_turn`` (unit);
       ``ll_budget_floor`` (top level)
   * - R91
     - Without a floor on ``r.w``, a row turned by nearly half a turn kept a
       tiny ``r.w`` and its clamped components normalized to nearly half a
       turn again.
     - major
     - The row camera floors ``r.w`` at 63/64 before the Newton step.
     - ``mesh_ll_half_turn`` (unit); ``ll_budget_floor`` (top level)
   * - R92
     - A marker estimate was left undefined under the limit.
     - minor
     - A marker is an estimate like any other (R104).
     - ``mesh_extreme``, ``mesh_steep`` (unit, with ``rs_en`` cleared in the
       frames that aim at markers)
   * - R93
     - The clamp's tolerance did not cover the rooms of a budget that the
       bit search takes up to two units low.
     - minor
     - Orientation, Accuracy gives the band in which a test may go either way.
     - ``top_ll_isolation`` (top level)
   * - R94
     - Text elsewhere still described the removed budget rule, its four
       extra cycles and the small-angle rooms.
     - minor
     - The test plan, the register map and the known-issues list were
       brought to the new rules.
     - none needed
   * - R95
     - With an offset, a read column of row 16 that saturates does not move
       by ``c``, so the last pixel could stay outside (a row-15 vertex
       thousands of pixels outside, near the marker threshold).
     - minor
     - The offset is taken only if no column that pixels read saturates;
       otherwise the coordinate is clamped.
     - ``mesh_limit_saturate`` (unit)
   * - R96
     - The Accuracy sentence did not say which row 15 a model uses for row
       16, and its row-16 bound grew as ``4096 / wy``. Engine and model can
       take different branches where the line is about as wide as the
       source.
     - minor
     - The model takes row 15 as the engine stores it, every vertex of a
       rolling-shutter row is within 33/256 pixel, and rows within 1/8 pixel
       of the branch threshold are excepted (Mesh, Accuracy).
     - ``mesh_limit_row16`` (unit); the top-level scoreboard
   * - R97
     - The implementation gave no cycle cost, and the measured row-job
       figures elsewhere were stale.
     - minor
     - The division has 24 quotient bits, and the row-job cycles were
       measured again (Mesh, Cost and timing).
     - ``mesh_product_pace`` (unit)
   * - R98
     - The multipliers of the line points and the steps that write estimate
       2 were not named.
     - minor
     - Mesh, Row limit, Implementation names them.
     - none needed
   * - R99
     - The widths of the line points and the bound on the offset were not
       given.
     - minor
     - The points are 49 bits signed and the offset is below 2^23.
     - ``mesh_limit_row16`` (unit)
   * - R100
     - "The line is wider than the source" was not the exact condition of
       the clamp, which does not keep the row's shape.
     - minor
     - The text says that no offset brings the line inside and that the
       clamp, reached with a marker or a line wider than the source, does
       not keep the shape.
     - ``mesh_limit_clamp`` (unit)
   * - R101
     - The test ran before the final rounding, so a row whose rounded pixels
       are all inside could be moved by 1/256 pixel.
     - minor
     - ``lo`` and ``hi`` are the exact bounds of a rounded pixel.
     - ``model_row_limit`` (model)
   * - R102
     - The clause for ``wy = 0`` could not be reached: ``out_h`` is even and
       at least 256, so ``wy`` is at least 482.
     - minor
     - The clause is removed and the bound stated.
     - none needed
   * - R103
     - "A still camera, whose line points are those of the crop" did not
       hold with the lens table.
     - minor
     - The text limits it to a still camera without the table and says what
       the table gives.
     - ``limit_still_rows``, ``limit_still_cols`` (top level)
   * - R104
     - What the limit does with a marker was no longer stated.
     - minor
     - A marker is an estimate like any other, and one in a column that
       pixels read forces the clamp.
     - ``mesh_limit_clamp`` (unit)
   * - R105
     - The test plan still said that every limited vertex lies inside.
     - minor
     - The test plan states the line points and source points instead.
     - none needed
