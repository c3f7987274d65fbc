Known issues
============

This is the one list of failing tests, missed targets, missing features and
weaknesses found by probes or by reasoning. Tests named here run in
``make test`` and stay in the suite until they pass. The product-size tests run
in ``make product``, outside CI.

Each failing test of ``make test`` is listed in ``dv/known_failures.list``
with a regular expression of the failure given for it below. ``make test`` and
``make coverage`` count it as a known failure only when every failure message
in its log matches and its closing line counts exactly those messages. Any
other failure of the test, such as a sample off, a window or producer-gate
breach, an assertion, a crash or a time-out, fails the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what fails and why
   * - ``preview_latency``
     - The preview (lead of ten line times, below the viewfinder rule) now
       meets the bound: its first four frames have every band within 6,829
       cycles of its release (band 2 of frame 3; 5,979 before the row limit
       at the line of output pixels). The bulk stream never
       completes a frame, for the reason given for ``preview_latency_spec``
       below, so the test's wait for one bulk frame ends at its watchdog of
       900,000 cycles. ``preview_latency_tall`` now fails the same way
       (below).
   * - ``preview_latency_tall``
     - The preview meets the bound, 352 bands over eleven frames within
       9,077 cycles of their release, but the bulk stream drops every frame
       with ``ERR_OVERRUN``, so the test's wait for one bulk frame ends at its
       watchdog of 900,000 cycles. Before the row limit at the line of output
       pixels the bulk stream dropped its frames 0 to 4 and completed frame
       5 (worst preview band 8,241). The row limit's wait for the offset
       makes a rolling-shutter row job 22 cycles longer below row 16 and 47
       longer for row 16 (1,747 and 1,772 cycles at ``Q_LAT`` = 56, against
       1,725), the preview's frames begin up to 557 cycles later, and in
       this set-up, whose sources release rows about twenty times faster
       than the product's, the row engine is over-subscribed as for
       ``preview_latency_spec``, so the bulk stream no longer catches up.
       A limit pipeline that adds the offset at its end instead of holding
       the engine would take back about 12 cycles of a row below 16. It was
       not tried.
   * - ``preview_latency_spec``
     - The sources and streams of ``preview_latency``, with the preview
       programmed by the viewfinder rules (seed 20). Every one of the 64
       preview bands is timed and written within 2,186 cycles of its
       release (band 0 of frame 3; 1,872 before the row limit at the line
       of output pixels), but the bulk stream (320x256 on
       source 1 at 40 cycles a row, three buffers, lead -2,000) never
       completes a frame. Its frame 0 is written up to band 9 when the SOF
       of cycle 82,097 overwrites its buffer, it drops with ``ERR_OVERRUN``
       in cycle 82,100, and so does every later frame. The test waits for
       one bulk frame and ends at its watchdog of 900,000 cycles. The mesh
       row order of the architecture plan (Revision, mesh row order) starts
       every preview row first, and Mesh (Viewfinder lead) says that where a
       cell spans one or two bands the busy row engine then paces the other
       stream. Before
       that order, the first bulk frame completed, and 51 of the 56 preview
       bands released after their frame began were written more than 11,000
       cycles after their release (worst 27,957).
   * - ``product_latency``, ``product_latency_roll_neg``,
       ``product_latency_level`` (``make product``)
     - The output target is missed at the product sizes. With the bulk
       stream backlogged, the camera rolling anticlockwise and the 120 Hz
       worked example's cache settings for streams 1 and 2 (stream 3 left
       out, as the target allows), ``product_latency`` on ``80ca6f9`` gives
       1.951 pixels per cycle over the whole bulk frame against 3.4. Every
       one of the 96 preview bands is within 1,867 cycles of its release,
       so the latency target is met there; the band order took the worst
       band from 11,846 cycles to 1,902 with the earlier settings. The
       bulk stream on its single way is the cause (see the table). No
       frame drops, no sample off and no execute lookup misses.
       On ``9c3e21b`` (``make product`` after the defect mends) the three
       runs give 1.952, 2.006 (clockwise) and 2.073 (level) pixels per cycle,
       with the worst preview band at 1,728 and 1,920 cycles rolling. With the
       camera level, ``product_latency_level`` also misses the latency
       target on two bands of frame 0, written 11,233 and 11,698 cycles after
       their last rows were released (bands 2 and 13). This run had not been
       made on a tree before, and the cause was not traced.

       No cache setting that we measured meets both targets. Each set below
       was run as ``product_latency`` with ``+whole_frames`` and the camera
       rolling anticlockwise, with the plusargs given replacing the
       example's cache settings, except the last two columns, which are
       ``product_120hz``. Columns A to D and H ran on the RTL of
       ``8a18af6`` (testbench of ``c98f3ea`` or ``ab1088c``, which print the
       same figures), before the band order and the mesh row order; E to G
       ran on ``80ca6f9``, which has both, and so did I. Clockwise roll and no roll were
       not run for these sets, except H. Execute idle is a share of the
       whole bulk frame (of the first bulk frame in G and H), and the read
       port's figures are taken over the same window.

       - A: the worked example before, preview ``0x3F`` with quota 112 and
         reserve 48, bulk ``0xC0`` with quota 64 and reserve 16.
       - B: bulk on three ways and preview on five (``+preview_ways=1F
         +bulk_ways=E0``), quotas of A.
       - C: masks of A, bulk quota 96 and preview reserve 32
         (``+bulk_quota=96 +preview_reserve=32``).
       - D: the 120 Hz example's masks for streams 1 and 2, preview
         ``0x0F`` and bulk ``0x80``, with the quotas of C.
       - E: A again on ``80ca6f9`` (``+preview_ways=3F +bulk_ways=C0
         +preview_reserve=48 +bulk_quota=64``).
       - F: the 120 Hz worked example without stream 3, ``product_latency``
         itself.
       - G: the 120 Hz worked example, ``product_120hz`` (three viewfinder
         frames, stream 3 on ``0x70``).
       - H: the 120 Hz masks with the quotas of A and no roll,
         ``product_120hz_level`` with ``+viewfinder_ways=0F +reread_ways=70
         +bulk_ways=80``.
       - I: B again on ``80ca6f9`` (``+preview_ways=1F +bulk_ways=E0
         +preview_reserve=48 +bulk_quota=64``).

       .. list-table::
          :header-rows: 1

          * - figure
            - A
            - B
            - C
            - D
            - E
            - F
            - G
            - H
            - I
          * - output over the bulk frame, pixels per cycle
            - 2.786
            - 3.136
            - 3.028
            - 1.970
            - 3.002
            - 1.951
            - 2.243 (three streams)
            - 2.238 (three streams)
            - 3.219
          * - worst band, first 18 / whole frame (G, H: frames 0, 1, 2)
            - 10,382 / 11,846
            - 11,769 / 13,213
            - 10,585 / 11,720
            - 11,735 / 13,955
            - 1,902 / 1,902
            - 1,867 / 1,867
            - 9,892 / 1,517 / 1,860
            - 9,892 / 3,825 / 2,376
            - 1,626 / 1,626
          * - bands above 11,000
            - 17 of 96
            - 39 of 96
            - 13 of 96
            - 39 of 96
            - none
            - none
            - none of 288
            - none of 288
            - none
          * - idle, fills of walked blocks
            - 15.7%
            - 12.9%
            - 13.9%
            - 18.9%
            - 13.0%
            - 18.2%
            - 17.1%
            - 15.8%
            - 11.4%
          * - idle, bulk head block not walked
            - 5.0%
            - 1.1%
            - 3.9%
            - 17.8%
            - 3.6%
            - 19.1%
            - 14.7%
            - 13.2%
            - 1.0%
          * - idle, MSHR quota
            - 3.8%
            - 0.4%
            - 1.5%
            - 7.9%
            - 2.2%
            - 7.6%
            - 6.2%
            - 9.8%
            - 0.4%
          * - idle, execute pipeline
            - 5.7%
            - 6.9%
            - 4.7%
            - 4.3%
            - 5.9%
            - 4.3%
            - 4.4%
            - 3.9%
            - 6.5%
          * - idle, ways
            - 0.0%
            - 0.0%
            - 0.1%
            - 1.6%
            - 0.0%
            - 1.8%
            - 1.3%
            - 1.3%
            - 0.0%
          * - takeovers, preview / bulk (/ stream 3)
            - 8,147 / 45,584
            - 7,836 / 365
            - 7,865 / 74,647
            - 10,272 / 90,811
            - 2,638 / 14,995
            - 8,777 / 91,660
            - 7,747 / 86,998 / 20
            - 47,130 / 89,515 / 297
            - 4,146 / 21
          * - read port busy (R beats over cycles)
            - 49.7%
            - 52.0%
            - 55.0%
            - 39.4%
            - 50.6%
            - 39.0%
            - 48.0%
            - 45.1%
            - 52.8%
          * - mean lines in flight, preview / bulk (/ stream 3)
            - 18.8 / 44.1
            - 18.4 / 47.9
            - 18.2 / 52.9
            - 20.4 / 31.8
            - 17.7 / 46.1
            - 20.2 / 30.7
            - 19.5 / 26.5 / 15.7
            - 18.2 / 24.6 / 14.9
            - 17.6 / 49.3

       Write channel, scheduler, footprint, row waits and blocks not
       dispatched are each at most 0.1% in every run. What the sets show:

       - A way more for the bulk stream removes nearly all of its takeovers
         and most of its waits for walks, and gives the most output (3.136
         in B, 3.219 in I). Before the band order the preview on five ways
         missed the bound by more (13,213); with it, every band is within
         1,626 cycles (I). This is the best two-stream set measured, but it
         leaves no ways for stream 3 of the 120 Hz configuration.
       - A higher bulk quota with a lower preview reserve adds about 0.24
         pixels per cycle at the same preview latency (C against A), and the
         bulk stream keeps about 53 lines in flight instead of 44. C was not
         run on ``80ca6f9``.
       - With one way the bulk stream walks and fetches its blocks again and
         again (about 90,000 takeovers), execute waits for its walks 15% to
         19% of the frame, and output falls below 2.0 with two streams. In
         G and H the bulk stream completed one frame in about 6.6 million
         cycles, longer than a source period, so it cannot keep 60 Hz
         recording in the 120 Hz configuration.
       - Every set reads at most 55% of the read port's peak and keeps far
         fewer than 128 lines in flight, so the port is not the limit. Fills
         of walked blocks stay the largest idle cause in every set.
       - The viewfinder on three ways (``0x07``, stream 3 on ``0x38``, bulk
         on ``0xC0``) missed the bound in its first frame with no other
         stream running. In ``product_120hz`` on the RTL of ``8a18af6``,
         stopped after 45 bands of that frame, 37 were above 11,000 and the
         worst took 13,615 cycles. In ``product_120hz_roll_neg``, stopped
         after 35 bands, the 6 near-level bands at the top were above 11,000
         (worst 12,975) and the tilted ones below 8,000. That split was not
         run further. On four ways the same first frame gives 9,892, so the
         example gives the viewfinder four ways and the bulk stream one.

       No per-stream register limits the planner's walk depth to what a
       stream's ways hold without takeover. It is not built, and that setting
       was not measured.
   * - ``product_120hz`` (``make product``)
     - The 120 Hz worked example on ``80ca6f9``, roll anticlockwise: every
       band of the three viewfinder frames is within the bound (worst
       9,892, 1,517 and 1,860 cycles in frames 0, 1 and 2; frame 0 is
       written before the other streams start), and stream 3 writes its
       two in-between frames in 2,537,965 and 2,730,701 cycles from their
       triggers, within the 3,000,000 of a refresh. The test fails because
       the bulk stream, on one way, completes one frame (6,561,635 cycles)
       where two source periods ask for two, and its ``kv_status`` shows
       one frame done. Output of the three streams over that bulk frame is
       2.243 pixels per cycle. No drop and no sample off. Column G above
       gives the pacing figures. The first viewfinder frame of this test runs
       alone, so its level bands are not timed beside another stream here;
       ``product_example`` times them beside the bulk stream and gives
       11,006 cycles, just over the bound. ``product_120hz_level`` with the quotas
       before (column H) gave the same result: all bands within 9,892
       cycles and one bulk frame. ``product_120hz_roll_neg`` on ``80ca6f9``
       fails the same way: every band within 9,892, 1,661 and 1,972 cycles in
       frames 0 to 2, in-between frames in 2,554,137 and 2,770,857 cycles,
       one bulk frame in 6,328,544 cycles, and 2.305 pixels per cycle over
       it. ``product_120hz_level`` was not run on ``80ca6f9``.

       The scoreboard still times a band released while an earlier band was
       unwritten from its frame start. The product tests recover the frame
       start from that figure and bound such bands from their release, so
       the catch-up clause that the interface specification dropped is not
       applied by them, but the other tests that use the scoreboard's
       timing still apply it.

   * - ``throughput``, ``mask_f_ways``, ``rel_config_rules``,
       ``lens_illegal``, ``commit_on_activate_illegal``, ``reserve_abort``
     - These tests passed before the mesh row order of the architecture plan
       (Revision, mesh row order) was built and fail since: each passes on
       ``7dae3f3`` and fails on ``be7a3be``, the commit that starts a
       following PREVIEW stream's vertex rows ahead of every other ready row
       (``rel_config_rules``, ``lens_illegal``,
       ``commit_on_activate_illegal`` and ``reserve_abort`` were run on both
       and on three later merges, the other two on the trees before and
       after). ``commit_on_activate_illegal`` misses two windows for frames done.
       Its stream 1 completes 3 frames within 60,000 cycles where 4 are
       expected, and 4 within the 80,000 cycles after the legal commit where
       5 are. ``reserve_abort`` misses one, as its stream 2 completes 1
       frame within 150,000 cycles where 2 are, and its status register then
       shows 1 frame done where at least 2 are expected.
       ``throughput`` gave 3.333 output pixels per cycle against 3.4 on
       ``be7a3be`` (3.582 before) and gives 3.182 on ``f62c0e1``. The fall
       from 3.333 to 3.182 was not traced. ``mask_f_ways`` drops one
       frame of each of its three non-preview streams for source overrun
       (error 8). ``rel_config_rules`` and ``lens_illegal`` end at their
       watchdogs with only stream 0 writing frames; in ``rel_config_rules``
       stream 1's first vertex row is stored 7,557 cycles after its frame
       begins, later rows every 1,700 to 5,200 cycles, and the frame is
       dropped for overrun with 10 of its 17 rows stored. Their sources
       release a row every 128 to 256 cycles, ten to eighteen times faster
       than the product's, and their cells span one or two bands, so the
       single row engine is over-subscribed, and the preview now always
       wins it. For ``throughput`` the preview alone needs 17 row jobs of
       about 1,750 cycles in each 51,152-cycle source period (58% of the
       engine), which leaves the bulk stream about 2.0 pixels per cycle and
       the pair about 3.30; the 3.58 measured before came from the preview
       losing row jobs to the bulk stream. A narrower rule (the preview
       first only for its next three rows) was reviewed and not built,
       because it breaks the viewfinder lead rule in these set-ups and
       cannot give the other streams the engine time they need (review
       table R75). At the product load the engine is under 1% busy
       (``mesh_ll_product_pace``), so the order costs the other streams
       nothing there. A fairness bound on the preview's share, or a faster
       row engine, is not built.
   * - ``band_reread_viewfinder``
     - Design review DR-20 (review table R60). With the frame record's
       ``reread`` bit driven, the viewfinder meets the bound (seed 158:
       every one of its 110 bands within 2,097 cycles of its release), but
       the re-reading PREVIEW stream completes one frame in the test's
       150,000-cycle window instead of two and drops three frames for
       source overrun (error 8), in the same over-subscribed row engine as
       the entry above.

Missed or unmeasured targets
----------------------------

- Preview latency within 11,000 cycles: missed by one band in the worked
  example itself. In ``product_example`` on ``80ca6f9`` the viewfinder's
  first frame, whose top bands are level, runs beside the bulk stream
  following the same SOF, and band 12 is written 11,006 cycles after its
  last needed row is released (worst of the frame; that test reports band
  times without a bound, so it passes). Met with the anticlockwise roll in
  ``product_latency`` (1,867 cycles worst, bulk stream backlogged) and in
  every band of three frames of ``product_120hz`` (9,892 worst, in the frame
  written before the other streams start; 9,892 also with the clockwise roll
  in ``product_120hz_roll_neg``), all on ``80ca6f9``. No roll was not run
  on that tree, and ``product_120hz_level`` on ``8a18af6`` gave 9,892. Before the band order the
  anticlockwise roll missed (11,846 with the earlier settings). The small
  set-ups above still miss.
- Sustained output of 3.4 pixels per cycle over a frame: missed in the small
  set-up since the mesh row order (``throughput``, 3.182 on ``f62c0e1``, see
  Failing tests), where it was met before (3.579 on the tree of ``393a14e``
  and 3.596 at ``3edc01e``), and missed at the product sizes with every cache
  setting measured. The 120 Hz worked example gives 1.951 without stream 3
  (``product_latency`` on ``80ca6f9``), the earlier worked example 3.002 on
  the same tree, and the best set measured, the bulk stream on three ways and
  the preview on five, 3.219 on the same tree (see the settings table above).
- 4K recording at 60 Hz in the 120 Hz configuration: the bulk stream on one
  way writes a frame in about 6.6 million cycles when backlogged, longer than
  the source period of 6 million (``product_120hz``).
- The commit check asks for ``K >= F`` ways, and the random regression's model
  of the check and its illegal banks follow it, and so do the lens tests
  (``kv_rand_pkg::lens_ways_needed``). At ``K = F``, ``mask_f_ways`` runs
  four streams at ``F`` of 3, 3, 1 and 1 (P010 up to 2.0 across and 1.5
  down) with no drop (``make test``). P010 at 2.0 on both axes and NV12 at
  1.52 do not fit the 512x384 sources of ``make test`` and were not run at
  ``K = F``.
- The takeover rules are proved over time (``formal/cache/holders``) on one
  set of one bank and one stream, with the line state, the retirement clears
  and the update register of ``kv_cache`` modelled from the specification,
  and the tag RAM, MSHR file, pseudo-LRU and way ownership free. The glue of
  ``kv_cache`` between the units, the other sets and banks (beyond the
  symmetry of their logic), a reset in traffic and several streams sharing a
  bank's sets are checked in simulation only, by the holder model of the
  cache unit tests. No proof covers the planner's side of the takeover (one
  oldest flag per stream, the walk again of every loser).
- The oldest unretired block's walk is proved to be refused a way only while
  a way of its stream in the set is pending (``holders`` ``oldest``), and a
  younger block is proved to allocate only a free way. That the refusal ends,
  once the fills of the pending ways arrive, is not proved, because the
  harness has no bound on the read latency. This was reasoned, not proved:
  with no free way and no older block, only fills change the set.
- The holder proofs add four tasks to ``make formal``, of 38 to 108 s each on
  one core (Formal proofs in the test plan). ``make formal`` with two jobs
  passed all 19 tasks in 594 s of wall time on a loaded machine. The CI time
  with them was not measured.
- Layout runs unit by unit (``make pnr``), and every unit was laid out on the
  RTL of ``87125c4`` or on RTL that synthesizes to the same netlist. Every
  unit routes with every net and no router DRC violation, meets setup and
  hold at the slow and fast corners, and is proved equal to its RTL with
  unknown values of the RTL free (``make equiv``). ``kv_mesh``, which missed
  fast-corner hold by 27.2 ps on ``i_frame_start[0]`` to
  ``o_mesh_wr_valid`` before the RTL took that withdraw from a register, now
  keeps +13.8 ps. Paths between units are timed only by whole-engine
  synthesis, against port budgets of 40% of the period on each side.
- Main has since taken the lens offset table (``1295662``), the scheduler's
  lens check, the smoother's margin use with the table and the takeover of
  ways, which give nine units new netlists, so the layout results above do
  not hold for them. On that RTL (``51cc02e`` to ``c9d8d15``, see the unit
  table of ``syn/README.rst``) ``kv_regs``, ``kv_mesh``, ``kv_writer``,
  ``kv_axi_rd``, ``kv_smoother``, ``kv_resampler``, ``kv_planner`` and
  ``kv_cache`` were laid out again (``make pnr DESIGN=...``) and checked
  equal to their RTL with unknowns free (``make equiv DESIGN=...``).
  Each routes every net with no router DRC violation and meets setup and hold
  at both corners, with +11.4 ps to +20.3 ps of hold at the fast corner. At
  the slow corner ``kv_cache`` keeps +130.0 ps of setup, ``kv_axi_rd``
  +184.7 ps, ``kv_smoother`` +190.4 ps and ``kv_mesh`` +191.7 ps, less than
  the 278 ps margin. Two layout settings changed for these layouts. Each
  corner is now timed in a mode of its own, because with one mode the
  virtual port clock spanned both clock trees and every output of
  ``kv_regs`` started about 90 ps short of hold at the fast corner, which
  stopped the first attempt at its buffer limit. A macro whose pin edge
  faces the core edge is now mirrored to face inward, because one such ring
  macro of ``kv_mesh`` left shorts to its supply straps after routing.
  ``kv_sched`` was laid out on the same final RTL after them: +215.6 ps
  and +620.1 ps of setup, +38.3 ps and +13.1 ps of hold, no DRC, equal to its
  RTL with unknowns free. The layouts of ``87125c4`` and
  ``393a14e`` above were made with the settings before these changes. Since then ``kv_smoother``, ``kv_orient``,
  ``kv_imu_ingress``, ``kv_mesh``, ``kv_axi_rd``, ``kv_sched`` and ``kv_cache``
  were laid out again on this tree's RTL, each clean, meeting setup and hold
  at both corners and equal to its RTL (``syn/README.rst``); the slow-corner
  setup figures above are replaced there by +188.7 ps, +551.1 ps, +254.2 ps,
  +176.9 ps, +172.0 ps, +307.6 ps and +68.0 ps.
- Synthesis of ``kv_mesh`` alone at ``51cc02e`` estimated that the clock is
  missed by 61 ps (2.2%) on a multiplier of the engine's reciprocal unit.
  At ``e66d928`` it passes its check because the estimate's latest path moved,
  not because that multiplier became faster (see Timing margin below).
- The gate-level frame test (``one_frame`` in ``make gate``) sees the ports
  only. Its vertices come from the mesh model, which is exact only with
  stabilization and rolling-shutter correction off, so the gyro path, the
  smoother and the mesh arithmetic, NV12, bilinear filtering, several streams,
  errors and resets in traffic do not run at gate level.
- Timing margin, latest: synthesis of the engine (``make synth``) at
  ``96f7e03``, with the row limit at the line of output pixels, meets the
  clock in its layout estimate with 33 ps to spare, against 99 ps at
  ``66fab52`` and 192 ps at ``f492ccc``. The latest path is the same as at
  ``66fab52``, inside the multiplier of the smoother's row budget (``far_r``
  to the partial product ``part_v_r`` of ``kv_smoother_budget``), whose RTL
  did not change, so the estimate moved with the rest of the engine (1.70 M
  cells, 403,068 um2). Before buffering no endpoint is negative (the worst is
  +18.0 ps, in the scheduler's lens points). The unit layouts meet the clock
  at both corners, ``kv_smoother`` with +219.4 ps and ``kv_mesh`` with
  +177.3 ps at the slow corner, both below the 278 ps margin. A further
  pipeline stage in the row budget's products was not tried.
- Timing margin: synthesis of the engine (``make synth``) on the RTL of
  ``fceca64``, aimed at 90% of the period, meets the clock in its layout
  estimate with 178 ps to spare, short of the 278 ps margin (282 ps on
  release 1.0), so the target of 10% slack is missed in that estimate. The
  smoother's normalization, frame time add and spans, the lane accumulators
  of ``kv_quat_mac``, the nlerp sum and the last sum stage of the mesh dot
  step were split since, with the same results and latencies, and the
  estimate at ``e66d928`` is 217 ps (178 ps at ``256b0a1``), still short of
  the margin. The path behind it runs inside a multiplier of the mesh lens
  interpolation (``kv_mul``), and the path report before buffering has 377
  endpoints under 278 ps, most inside the shared multipliers, and four
  negative ones on the planner's walk choice (``oldest_seq_r`` to
  ``job_slot_r``, worst -46.2 ps against +79.3 ps at ``256b0a1``), whose RTL
  did not change. ``make synth DESIGN=kv_mesh`` now passes its check, but its
  path report keeps negative endpoints inside the reciprocal's and the lens
  interpolation's multipliers (worst -193.4 ps) and at ``o_mesh_wr``
  (-119.1 ps, -8.6 ps before); its layout meets the clock (``syn/README.rst``,
  Timing margin RTL). The layout's macro pin step now also keeps pins clear of
  M3 tracks, because the first layouts of ``kv_mesh`` on the split dot step
  left violations at pins of ring macros with an M3 track 3 nm from their
  centres; ``kv_planner``, ``kv_writer``, ``kv_cache`` and ``kv_resampler``
  were laid out with the step before it and not again. The
  synthesis log names the smoother's normalization (``norm_round_r`` to
  ``norm_pre_r``) as the latest path, and the estimate first lists a cache
  bank's set into the holder masks (``s1_set_r`` to ``kv_cache_pins``),
  61.9 ps over its boundary budget; which path sets the 178 ps was not worked
  out. The holder masks now take the lookup's set from a one-hot register of
  the cache, and unit synthesis of ``kv_cache`` at ``d431516`` reaches the
  boundary of ``kv_cache_pins`` with +1.3 ps of its budget (-44.2 ps at
  ``256b0a1``), with a worst endpoint of +97.7 ps. The path report before buffering has 333 endpoints under 278 ps and
  none negative (orient 95, smoother 94, sched 78, mesh 39, IMU ingress 14,
  planner 12, writer 1), worst +79.3 ps (the planner's walk choice from
  ``oldest_seq_r``). The engine has 1.55 M cells, 345 k registers and
  381,008 um2, against 1.32 M, 295 k and 316,577 um2 on release 1.0; the
  table check's four engines (one shared engine since, not synthesized in
  the engine again) and the holder masks make most of the growth.
  The holder masks are 6,144 bits of flops per cache bank, because a
  retirement clears a slot's bit in every set at once, which a RAM cannot.
  Unit synthesis, with a 60% input delay on every
  port, leaves ``kv_planner`` at ``3edc01e`` with a worst endpoint of
  +230.9 ps, the walk choice from the oldest sequence numbers inside the
  unit. Its one port path under the margin runs from ``i_mesh_rows`` into the
  box of ``kv_plan_fp`` (+253.3 ps, and +193.7 ps at ``393a14e``, where that
  path is the same RTL); the job choice, the walk choice and the in-flight counts no longer
  start at a port, and every other port path keeps +282 ps or more. ``kv_sched``
  has a worst of +141.3 ps (``i_stream_cfg`` into the frame record), and its
  pending generation reaches ``held_ways_r`` with +311.1 ps in the run of
  ``make pnr DESIGN=kv_sched``. ``kv_regs`` and ``kv_resampler`` have none. Two
  rounds of RTL changes were made for this margin. In the layouts of
  ``87125c4`` nine of the 13 units keep less than 278 ps of setup slack at
  the slow corner: ``kv_coord`` +7.2 ps, ``kv_resampler`` +15.9 ps,
  ``kv_smoother`` +44.0 ps, ``kv_cache`` +71.7 ps, ``kv_mesh`` +111.1 ps,
  ``kv_axi_rd`` +121.4 ps, ``kv_sched`` +203.6 ps, ``kv_orient`` +233.6 ps
  and ``kv_imu_ingress`` +243.7 ps (``make pnr``).
- Unit synthesis of ``kv_cache`` with the takeover has no negative endpoint
  (worst +92.4 ps, ``i_retired_seq`` into the retirement clear of the holder
  masks, then execute-lane paths from ``i_ex_valid`` at +136 ps). Repeated
  runs of the same RTL move these figures by tens of picoseconds.
- CI must finish within 90 minutes on two cores with two jobs, and this
  tree was not timed so. ``.ci/run`` on a clean clone of ``7a324bf`` with
  four jobs on the eight-core machine took 21.5 minutes (``make test`` 375
  tests in 118.8 CPU-minutes). The last two-core run, on ``8a18af6``, took
  68 minutes for 129 CPU-minutes of tests, so this tree comes to about 76
  minutes on two cores, an estimate, not a measurement, with 14 minutes
  left to the limit.
  ``make coverage`` and ``make regress`` run outside CI, in the release
  checklist.
- ``rand_commit_edge`` takes 4.2 CPU-minutes, above the two minutes aimed at
  for one test, because each of its three rounds needs two source frames at
  the random tests' line times.
- Proofs: the read-master proof runs at four MSHRs, where no grant finds a
  second read of its stream queued, so the issue pointer is never proved to
  step along a list and that step is checked in simulation only. The
  ``cover_six`` task reaches such a grant at six MSHRs. There the induction
  first failed on queue entries naming MSHRs 6 and 7, which do not exist, so
  the harness now bounds every listed index. With the bounds, the induction of
  depth 2 was left undecided by bitwuzla after 3 minutes of CPU time, and
  after 6.8 minutes once the ownership lemmas were rewritten as distinct slots
  instead of counts. Boolector and yices left it undecided after 14 minutes
  of wall time. ``abc pdr`` had proved 2 of its outputs and timed out on 84
  when it was stopped after a minute, and at eight MSHRs induction gave no
  answer within 5 minutes of wall time. The service bound is proved in blocks
  for settings held during the wait. Its bound in cycles also needs execute
  to retire work, which the proof does not model.

- The table check reads the table through one port that the four streams
  take in turn, so it takes ``LENS_CHECK_CYCLES`` = 1,024 cycles whatever the
  other streams do, and a frame with ``lens_en`` set begins 1,024 cycles
  (2.8 us) later than one without. The four streams share one check
  engine, which works in each cycle on the state of the stream whose port
  slot it is, and each stream's state stays in registers, so ``kv_sched`` has
  12,852 um2 in unit synthesis against 6,965 um2 before the lens check and
  19,914 um2 with an engine per stream (``make synth DESIGN=kv_sched``).
- The new lens logic of ``kv_mesh`` and ``kv_regs`` is laid out at
  ``51cc02e`` (see the layout entry above). Under ``KV_MACROS`` the table
  banks take 30 RAM macros in ``kv_mesh`` (24 of 256x32 for the parity RAMs
  and 6 of 2048x39 for the check copies). Its coverage was measured on the
  mesh and register unit lists alone, without the two product pacing tests (``make coverage`` with
  those lists and ``COVERAGE_SELECT``): ``kv_mesh_lens`` has 119 of 120 lines,
  the positive saturation of the distorted x being the line not reached, and
  every branch, and ``kv_mesh_lens_table`` and ``kv_regs`` have every line and
  branch. The mutants of the new logic (M34 to M48, in the table, the mesh
  generator, the registers, the table check, the held banks and the
  smoother) are killed by the new tests (``make mutants``).

Weaknesses
----------

- Late latch: the smoother lowers a row budget that the margins cannot hold
  to ``b_fit`` (Orientation, Late latch) without telling firmware. A budget
  at ``b_fit`` leaves the clamp no room for the correction of row 0, which
  the old configuration check would have refused. No register shows the
  row budget in use (review table R87).
- Four RTL files are past the house limit of about 600 lines of logic:
  ``kv_smoother_clamp`` (688), ``kv_smoother_calc`` (703),
  ``kv_sched_frame`` (696) and ``kv_mesh_engine`` (677, with the row limit
  in ``kv_mesh_limit``, which has 574). The engine's further split
  (reciprocal write-back, register-file write select) was not made.
- A yaw of 0.2 rad that takes the crop edge of the 1024x1024 set-up of
  ``projection_steep`` to about 87 degrees off the axis, past the marker
  threshold, dropped frame 1 after 4 of its 17 vertex rows. The error code
  was not read and the case was not followed up. The test runs at 0.17 rad.
- A unit test that reports its checks with ``$error`` stops at the first one
  under Verilator, so it cannot be listed as a known failure for the coverage
  run. The top-level testbench prints at most 40 failure lines, so a top-level
  test with more failures is never counted as known.
- An abort in the handover cycle in which a bank would be refused for a way
  or reserve claim restarts the begin with no event (Frames, Requests that
  meet). No test aims an abort at that cycle (review table R82).
- Late latch: the row camera renormalizes the clamped turn, so a clamped
  component ends above the row budget ``b`` by the factor ``1 / |r'|``, at
  most 64/63 with the floor on ``r.w``. The bound of Orientation, Late latch
  takes this in.
- Late latch: the smoother's reset of its filter when ``ll_en`` changes is
  checked only through the model at the top level, where no test changes
  ``ll_en`` with stabilization on. ``top_ll_toggle`` runs with it off, so that
  its cleared frames can be compared bit for bit with a run without late latch.
- Late latch: in the top-level tests the re-reading stream writes its bands
  after their scan-out, which the engine does not check. On ``ffd1dcf`` the
  last band of a re-read frame is written up to 33,816 ticks late in
  ``top_ll_shake`` and 33,635 in ``top_ll_pan`` (rolling-shutter correction
  on), and up to 7,762 in ``top_ll_tilt_eis`` and 4,546 in ``top_ll_tilt``
  (off), against an ``ll_lead`` of 8,000. The following viewfinder writes
  its last band between 7 ticks late and 5,340 early. The delay is in the
  vertex rows: in ``top_ll_pan`` the last row of the first re-read frame is
  stored 37,160 ticks after its horizon, against at most 4,165 for the
  viewfinder. The tests run the source about twenty times faster than the
  product while a row job and a band take as many cycles, so the row engine,
  whose following viewfinder rows go first, or the ring slots held by the
  re-reader's slower bands may be the cause. Neither was measured, and the
  product's timing was not run with late latch here.
- ``make coverage`` on ``38e3308`` (three jobs, 102 minutes beside other
  work) failed for three reasons, though its totals passed: 99.4% of lines
  (7,180 of 7,226) and 97.9% of branches (1,908 of 1,948), with the new RTL
  at ``kv_sched_lens`` 99.3% and 97.1%, ``kv_smoother_calc`` 99.4% and
  98.6%, ``kv_cache_pins`` and ``kv_mesh_lens`` 100%. All three are mended,
  and ``make coverage`` on ``0994459`` passes (three jobs, 88.5 minutes beside
  other work): 99.4% of lines (7,175 of 7,218), 98.3% of branches (1,917 of
  1,950) and 115 of 115 cover points. It was not run again after the shared
  table-check engine, the one-hot set register of the holder masks and the
  split adds of the smoother, the accumulators, the nlerp and the mesh dot
  step; the scheduler's lens unit tests alone give ``kv_sched_lens`` 99.7% of
  lines and 98.6% of branches and the new ``kv_sched_lens_setup`` 97.6% and
  80.0% (the grid clamps and the P010 branch of the footprint not reached). The cache unit testbench, which did not
  compile under Verilator since the takeover tests (the generated C++ passed a
  queue inside an associative array of a class as constant), now updates
  that queue through a local copy; its 20 tests pass under Verilator and give
  ``kv_cache*`` 98.3% of lines and 94.2% of branches from the cache list
  alone (``kv_cache_ways`` 90.3% and 70.0%). ``planner_ways_full`` failed under
  Verilator (no way refusal waited for a freed way) while it passed in the
  simulator; it now makes its refusal and its wait by construction and passes
  under both (the planner list alone: 99.7% of the planner's lines and 98.5%
  of its branches). The cover point ``kv_cg_rand_event.point.switch_sof`` (a
  source switch at an SOF in the random regression) was missed because a
  stream stays in its frame past the SOF only when its crop reaches near the
  bottom of the source, which two random banks seldom both do;
  ``rand_switch_a`` now places its second switch in the SOF cycle with both
  streams of source 0 held in a frame, and reaches it under Verilator. That
  test no longer commits in the vertical blank, which only
  ``cover_switch_vblank`` in ``make regress`` aims at.

- The planner tells an answer of a dropped block by a drop generation of two
  bits, so an answer still outstanding across four drops of its stream would
  count as live. The scheduler's drain of at least 64 cycles per drop and the
  cache's short answer latency rule this out at the top level. This was
  reasoned, not tested: ``planner_stale_answer`` holds answers at most one
  drop old (it kills mutant M08, which takes ``||`` for ``&&`` in that test).

- With the viewfinder lead rule, vertex rows past the horizon hold an
  orientation up to the lead old (2.6 ms for the product viewfinder), about
  6 pixels of rolling-shutter error in a pan of 1 rad/s.
- The viewfinder's lead and token bucket rules are firmware rules that the
  engine does not check.
- Two reserves that cannot fit together: the stream that begins later is
  refused with ``ERR_CONFIG``, so commits made in separate writes depend on
  their order.
- After a lost SOF pulse, reads that the read master granted before the fall
  of the released-row count reached it are still presented on AR. With ARREADY
  high that is a read granted in the cycle of the fall, presented up to three
  cycles after it. Under AR backpressure up to three such reads can wait in
  front of AR and be presented later. Cancelling them at the head of the issue
  queue would lose lines whose lookups were already answered, and the frame
  would then be dropped with ``ERR_EXEC_MISS``.
- No top-level test loses an SOF while reads wait for their rows. A count of
  held cycles bound into a run of ``missing_sof`` found none, so the read
  master's hold is checked only by the unit test ``axi_rows`` and the
  read-master proof.
- A read error fill that lands while a prefetch of the same line is being
  classified leaves the emptied way pinned until the block retires. The stream
  is dropped for the read error anyway.
- ``rand_lens_0`` draws scales of at most 0.9 and halves each table until the
  two ways of every stream of its source accept it, so strong tables are drawn
  only beside small scales. It commits tables at random times and aims none at
  an SOF cycle.
- No top-level test observes ``o_lens_held`` directly; the unit test
  ``sched_lens_held`` does, for the banks of records and running frames but
  not of waiting events. Grid-line crossings past the grid's edge (a
  ``lens_scale`` that does not span the source) are not tested.
- A takeover's lost mask can name a slot that retired in the cycle of the
  decision. The planner then walks a later block of that slot again, which
  costs walk cycles only (review table R57).
- ``lens_illegal`` checks the drop cycles of one stream's table check at a
  time, with the stream idle. Checks of several streams at once, and a commit
  or a newer event during a check, are not run at the top level; the unit
  test ``sched_lens_streams`` runs the checks of the four streams at once,
  some of them cut short, against the testbench's model of the rules.
- The band order tests judge a band's order from the design's vertices,
  which the scoreboard checks within 1/16 pixel of the model. A band whose
  two ends lie within two source rows of each other may be written either
  way, so the tie rule of the band order is not checked.
- The written-row check of the band tests takes a write response as
  received at the edge that ends its handshake cycle, so a count that rises
  in the cycle of the last handshake counts as early.
- The random tests' floor of frames done counts only the events that the
  testbench predicts find a source record, and it predicts only the external
  triggers that come before their source has a record. Events skipped because
  a newer event replaced them, because an SOF overwrote their buffer, or
  because their record predates a pending bank are not predicted, so a short
  run that loses one of them can still miss the floor. Before this floor,
  ``rand_zero_margin_tiny`` (seed 110) failed it: stream 3 (BULK, external
  trigger with ``trig_rows`` 223, ``F`` = 2 on two ways) got its first trigger
  before source 1 had completed a frame, which the frames specification
  skips, and its two frames took 46,405 and 52,527 cycles against a source
  period of 118,248 with no takeover.
- The two RAM wrappers (``kv_ram_sp`` and ``kv_ram_1r1w``) each hold a copy
  of the same row select and guard of their macro tiles. One module for both
  would need entries in the engine's file list, nine unit file lists and a
  proof's list, and was not made.
- The mesh generator runs one vertex-row job at a time. It is under 2% busy at
  the product load (``mesh_product_pace``), but small outputs with cells of one
  band saturate it.
- The producer sync gate proof treats each stream's frame as one frame; the
  restart of the released-row count at a new frame is covered by simulation
  only.
- Three blocks with fewer than about 28 beats in all, sent back to back ahead
  of a full block, can leave the coordinate unit idle for up to about 22
  cycles. This was reasoned, not measured.
- The writer's word-ring used counts are checked by assertion only against
  the ring size, so a wrong count that lands exactly on a full ring is not
  flagged; the unit tests' closing check that samples are taken after a drain
  is what catches it.
- At a cache latency of 8 cycles, which the product does not use, the
  resampler sustains 3.86 pixels per clock instead of 4.
- Every APB read takes one wait state, so that the read word leaves a register.
- Port paths are laid out against a virtual clock with one latency for both
  corners, which adds about 130 ps of hold pessimism at the fast corner and
  costs hold buffers on port paths.
- The 1 LSB sample tolerance alone let a rounding bias of a quarter LSB in
  the filter pass ``one_frame`` at gate level with 24,254 samples off by one.
  The scoreboard's rounding-bias check now fails such a bias at top level
  (deliberate test bug M33 failed ``one_nv12_bilinear``, see the test plan),
  but the gate-level run with the bias has not been repeated with the check
  in place. ``make mutants`` skips M33 until the mutant runner takes
  top-level tests.
- The random regression's bank model follows the commits of each stream in
  order and takes the checked bank as the specification gives it, and
  ``rand_commit_edge`` places commits one, two and three cycles before a frame
  begin. The model does not cover banks with ``enable`` clear, which the
  random tests never commit, and the directed tests other than the random
  ones still set the scoreboard's expected bank by hand.

Later work
----------

Of the later work that the requirements list, look-ahead smoothing for bulk
streams, fusion of optical-stabilization lens position and a third source are
not built.
