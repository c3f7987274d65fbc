Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second reading of the plan against the
requirements found six more cases. Every case below was checked against the plan
and the plan, the specification or the design was changed. The last column
names the test or run that covers the case. A test that is not written yet says
so, and it is also on the known-issues list in the README.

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
     - ``sched_sof_queue``, ``sched_trigger_choice`` (unit); top-level
       ``top_trigger_120hz`` not written yet
   * - R2
     - A source switches from NV12 to P010 while one stream is mid-frame; a
       trigger of the other stream copies the new source bank and both streams
       read with the wrong layout.
     - critical
     - A source bank switches only at that source's own SOF. Each source keeps
       records of the frame being written and the last complete frame, and each
       stream takes a private copy with the frame it takes.
     - ``sched_source_switch`` (unit); top-level ``top_format_change`` not
       written yet
   * - R3
     - Ways move from the preview (0xFF to 0x3F) to a starting bulk stream
       (0xC0). Depending on which frame starts first, a legal change is rejected
       or the bulk stream invalidates ways the preview still fills.
     - major
     - Ways and reserved MSHRs move only when free. The gaining stream keeps its
       old bank, or stays idle, until the giver has switched and has no fill
       outstanding in those ways.
     - ``sched_way_handover`` (unit) with the assertion that no way is held by
       two streams
   * - R4
     - A bulk stream with one way at scale 2.0 P010 needs about 486 lines per
       block against 384. The walk never completes, or lines are evicted before
       use and demand misses stall the shared execute path.
     - critical
     - Prefetched lines are pinned until their block retires. The oldest walk
       may take any unpinned way and younger blocks leave F ways per set. The
       commit check rejects masks smaller than F + 1. An execute miss is an
       internal error and an assertion.
     - ``cache_pin_pressure`` (unit); ``sched_config_check`` (illegal mask);
       top-level smallest-mask test not written yet
   * - R5
     - The engine derived the buffer from its frame count. After a reset in
       mid-traffic, a lost SOF or a count wrap with a ring of three, it reads an
       old buffer under the new frame's rows and stamp.
     - major
     - The producer port carries a 2-bit buffer index sampled with SOF.
     - ``sched_overrun`` (unit); top-level ``top_reset_mid_traffic``
   * - R6
     - With responses in order per ID the read latency is close to 250 cycles,
       so 64 MSHRs give 16.4 B per cycle against the 20 B per cycle that 3.4
       pixels per clock need.
     - critical
     - 128 MSHRs, twice the count in the requirements.
     - top-level ``top_throughput`` (measures pixels per cycle)
   * - R7
     - Level horizon, P010 preview at scale 1.52: all 16 blocks of a band wait
       for one row, one planner context stops there, and 150 to 240 KB remain to
       fetch after release.
     - critical
     - A resume row per lookahead block, so released rows of later blocks are
       walked; 16 blocks per stream; the preview fills its ways up to the
       reserve rule; 128 MSHRs.
     - ``planner_resume`` (unit); top-level ``top_preview_latency``
   * - R8
     - A 120 Hz viewfinder on a 60 Hz source re-reads a complete frame every
       other trigger, so no bound timed from the release of the last row can
       hold for those frames.
     - major
     - The latency bound applies to bands whose last row is released after
       their frame starts. For re-read frames the time from frame start is
       reported with no bound.
     - top-level ``top_preview_latency`` reports both figures
   * - R9
     - The rolling-shutter solve queries past the newest gyro entry, so the
       answer depends on when the shared mesh sequencer reached the row and the
       preview changes with bulk load.
     - critical
     - Every query has a horizon computed from data, the requester waits until
       the history passes it, and the time is clamped to it. The horizon is
       visible at the mesh buffer write interface.
     - ``orient_query`` (unit); ``mesh_accuracy`` (unit, replays horizons);
       top-level isolation tests
   * - R10
     - Output writes have no address window. A bulk stream committed with the
       preview's source address as its destination overwrites the source that
       the preview reads, and no error is raised.
     - critical
     - Each stream has a write window. The writer checks the whole byte range of
       every burst before AW and drops the stream's frame with a firewall error
       if it falls outside.
     - ``writer_firewall`` (unit)
   * - R11
     - NV12, 512 wide, two ways, F = 1. Younger blocks N+1 and N+2 hit and pin
       lines A and B of a set while block N waits for a row. N then misses in
       that set and both ways are pinned by blocks that cannot retire first.
     - critical
     - In each set the ways pinned by blocks younger than the oldest walk are
       limited to the mask size minus F, counting pins made by hits and pins
       taken over. Lookups that would exceed the limit are refused and retried.
     - ``cache_young_pin_limit`` (unit)
   * - R12
     - Stream 1 holds ways 0-5 and stream 2 ways 6-7, and one commit swaps them.
       Each keeps its old bank waiting for the other, so neither new
       configuration ever takes effect.
     - major
     - Streams that block each other each finish their frame, release what
       their new bank omits and stay idle until the new bank is free.
     - ``sched_way_swap`` (unit)
   * - R13
     - A commit only marked the shadow bank pending, so shadow writes made for
       the next setup before the frame began leaked into the committed one (a
       new size with the old destination).
     - critical
     - A commit copies the stream's and its source's shadow registers into a
       pending bank in one cycle. Only that copy is checked and activated.
     - ``regs_commit_copy`` (unit)
   * - R14
     - A source change commits a smaller source with a new viewfinder size. A
       trigger before the source's next SOF takes a frame with the old settings,
       the new bank fails its scale check against them and the viewfinder stays
       dark.
     - major
     - The stream's bank is checked against the source settings committed with
       it. Until a source frame of that commit exists, the stream keeps its old
       bank (or skips the trigger when idle) without a configuration error.
     - ``sched_source_generation`` (unit)
   * - R15
     - Planner boxes that span a mesh cell column can miss a source row, because
       bilinear interpolation is convex only inside one cell.
     - critical
     - Sub-blocks are split at mesh cell columns as well as rows, so each box
       lies inside one cell.
     - ``planner_footprint`` (unit, every coordinate's taps against the planned
       lines)
