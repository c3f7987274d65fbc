Registers
---------

Software sees the engine through an APB4 slave with a 12-bit byte address and
32-bit registers on word addresses. Configuration is banked. Firmware writes a
shadow bank, a write to ``COMMIT`` copies it into a pending bank, and the
pending bank becomes active at the next start of frame of the stream or
source. Only the IMU settings are not banked, and a write to them applies from
the next cycle. Status, counters and interrupts sit beside the banks, and a
read-only window shows each active bank for debug.

APB access
~~~~~~~~~~

A write takes no wait state and a read takes one, except a write to
``LENS_DATA`` (see Lens tables). The access phase of a write
completes in its first cycle. In the first cycle of the access phase of a read
``o_pready`` is low, and the read completes in the second. ``o_pready`` is
also low while reset is asserted and in the first cycle in which ``i_rst_n``
of the register block is high. In every other cycle it is high, apart from the
extra wait of an access phase held through reset, described below. At the top
level the reset reaches the block two cycles late. Where the edge that ends
cycle r is the first to sample the port ``i_rst_n`` high, the block's
``i_rst_n`` is first high in r + 2 and ``o_pready`` first rises in r + 3, as
Reset states. A setup phase in the first cycle in which the block's
``i_rst_n`` is high (r + 2 at the top level) is served as any other. An access
phase already driven in that cycle, with no setup phase after reset, is served
as if that cycle were its setup phase. At the top level either one completes in
r + 3 as a write and in r + 4 as a read.

A read returns the register contents of the cycle before ``o_pready`` rises,
which is the first cycle of its access phase, so an event that arrives in
that cycle or later is not yet included. A write takes effect at the clock
edge that ends its access phase and is visible from the next cycle, both to a
read and at the ports of the block.

``o_pslverr`` is asserted in the last cycle of the access phase of an access
to an address that no register occupies (read or write) and of a write to a
read-only register, and is low in every other cycle, also while a read waits.
Such a write has no effect and such a read returns zero. A write to a
write-only register is not an error, and a read of it returns zero.

``o_pready``, ``o_pslverr`` and ``o_prdata`` come straight from flops. The
block registers the address, direction, data and strobes in the setup phase,
decodes the read word from these flops in the following cycle and registers
it, so no APB output depends on an input of its own cycle and the read
multiplexer starts at flops. The write of the access phase uses the request
registered in its setup phase.

A byte lane whose ``i_pstrb`` bit is low keeps its old value. For ``W1C`` and
action registers a lane with its strobe low writes zeros, so it has no effect.
``i_pprot`` is ignored. Bits that no field occupies read as zero and ignore
writes. Fields narrower than the register read back zero-extended, also the
signed ones, and firmware writes the low bits of the two's-complement value.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - access
     - behaviour
   * - RW
     - read and write
   * - RO
     - read only, a write sets ``o_pslverr`` and is ignored
   * - W1C
     - a write of one clears the bit, a write of zero has no effect
   * - W1A
     - a write of one starts the action named in the register, reads return
       the status given with the field
   * - WO
     - a write of one starts the action, reads return zero
   * - W
     - write only, reads return zero

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - range
     - block
     - contents
   * - ``0x000`` to ``0x0FF``
     - global
     - identification, commit, abort, interrupts, global counters
   * - ``0x100`` to ``0x1FF``
     - IMU
     - gyro bias, timing limits, mounting matrices (not banked)
   * - ``0x200 + 0x40 s``
     - source ``s`` shadow
     - source bank, ``s`` = 0 or 1
   * - ``0x280 + 0x40 s``
     - source ``s`` active
     - read-only view of the active source bank and its generation
   * - ``0x300 + 0x20 s``
     - lens table ``s``
     - table access and status of source ``s`` (not banked)
   * - ``0x400 + 0x80 n``
     - stream ``n`` shadow
     - stream bank, ``n`` = 0 to 3
   * - ``0x600 + 0x80 n``
     - stream ``n`` active
     - read-only view of the active stream bank
   * - ``0x800 + 0x20 n``
     - stream ``n`` status
     - state, last error, frame, clamp and budget counters
   * - ``0x900 + 0x20 n``
     - stream ``n`` late latch, shadow
     - late-latch fields of the stream bank
   * - ``0x980 + 0x20 n``
     - stream ``n`` late latch, active
     - read-only view of the late-latch fields of the active stream bank

Every address not listed in the tables below is unmapped, including the
unused words inside each block.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 9 16 8 14 27

   * - offset
     - register
     - bits
     - field
     - access
     - reset
     - description
   * - ``0x000``
     - ``ID``
     - 31:0
     - ``id``
     - RO
     - ``0x4B56_0100``
     - part code ``0x4B56`` in 31:16, major version 1 in 15:8, minor
       version 0 in 7:0
   * - ``0x004``
     - ``COMMIT``
     - 3:0
     - ``stream``
     - W1A
     - 0
     - write: commit the shadow bank of each stream whose bit is one. Read:
       streams with a pending bank
   * -
     -
     - 9:8
     - ``source``
     - RO
     - 0
     - sources with a pending bank (writes ignored, no error)
   * - ``0x008``
     - ``ABORT``
     - 3:0
     - ``stream``
     - WO
     - 0
     - abort each stream whose bit is one
   * - ``0x010``
     - ``IRQ_STATUS``
     - 3:0
     - ``done``
     - W1C
     - 0
     - stream ``n`` finished a frame
   * -
     -
     - 7:4
     - ``dropped``
     - W1C
     - 0
     - stream ``n`` dropped a frame (bit ``4 + n``)
   * -
     -
     - 8
     - ``imu_gap``
     - W1C
     - 0
     - a gap in the gyro samples was detected
   * -
     -
     - 9
     - ``giveup``
     - W1C
     - 0
     - an orientation query gave up waiting for its horizon
   * - ``0x014``
     - ``IRQ_ENABLE``
     - 9:0
     - ``enable``
     - RW
     - 0
     - same layout as ``IRQ_STATUS``
   * - ``0x020``
     - ``GAP_COUNT``
     - 31:0
     - ``count``
     - RO
     - 0
     - IMU gaps detected
   * - ``0x024``
     - ``EARLY_COUNT``
     - 31:0
     - ``count``
     - RO
     - 0
     - orientation queries answered before the oldest history entry
   * - ``0x028``
     - ``GIVEUP_COUNT``
     - 31:0
     - ``count``
     - RO
     - 0
     - orientation queries that gave up waiting for their horizon
   * - ``0x02C``
     - ``SPAN_COUNT``
     - 31:0
     - ``count``
     - RO
     - 0
     - extrapolated orientation queries whose span was held at the limit

IMU registers
~~~~~~~~~~~~~

These hold ``kv_pkg::imu_cfg_t`` and drive ``o_imu_cfg`` from the cycle after
the write. Rates are in rad/s with 20 fraction bits. The mounting matrix of
source ``s`` is stored row-major, element ``k`` (row ``k / 3``, column
``k mod 3``) at ``0x120 + 0x40 s + 4 k``, and resets to the identity.

.. list-table::
   :header-rows: 1
   :widths: 10 18 9 16 8 12 27

   * - offset
     - register
     - bits
     - field
     - access
     - reset
     - description
   * - ``0x100``
     - ``IMU_BIAS_X``
     - 31:0
     - ``bias[0]``
     - RW
     - 0
     - signed rate subtracted from gyro x
   * - ``0x104``
     - ``IMU_BIAS_Y``
     - 31:0
     - ``bias[1]``
     - RW
     - 0
     - signed rate subtracted from gyro y
   * - ``0x108``
     - ``IMU_BIAS_Z``
     - 31:0
     - ``bias[2]``
     - RW
     - 0
     - signed rate subtracted from gyro z
   * - ``0x10C``
     - ``IMU_GROUP_DELAY``
     - 31:0
     - ``group_delay``
     - RW
     - 0
     - ticks subtracted from the acceptance stamp
   * - ``0x110``
     - ``IMU_GAP_LIMIT``
     - 31:0
     - ``gap_limit``
     - RW
     - 0
     - largest stamp difference in ticks that is not a gap
   * - ``0x114``
     - ``IMU_TICK_SCALE``
     - 31:0
     - ``tick_scale``
     - RW
     - 0
     - seconds per timebase tick, unsigned, 48 fraction bits
   * - ``0x118``
     - ``IMU_GIVEUP_LIMIT``
     - 23:0
     - ``giveup_limit``
     - RW
     - 0
     - cycles a requester waits for its horizon
   * - ``0x120 + 0x40 s + 4 k``
     - ``IMU_MOUNT<s>_<k>``
     - 17:0
     - ``mount[s][k]``
     - RW
     - ``0x10000`` for k = 0, 4, 8, else 0
     - signed Q2.16 matrix element

Source registers
~~~~~~~~~~~~~~~~

Source ``s`` has its shadow bank at ``0x200 + 0x40 s`` and a read-only view of
its active bank at ``0x280 + 0x40 s``, with the same layout. The fields are those
of ``kv_pkg::src_cfg_t``. Every field resets to zero. In the active view every
register is RO and one more register follows the bank.

.. list-table::
   :header-rows: 1
   :widths: 10 17 9 17 8 39

   * - offset
     - register
     - bits
     - field
     - access
     - description
   * - ``0x00``
     - ``SRC_BASE_L``
     - 31:0
     - ``base[31:0]``
     - RW
     - byte address of the luma plane of buffer 0
   * - ``0x04``
     - ``SRC_BASE_H``
     - 7:0
     - ``base[39:32]``
     - RW
     -
   * - ``0x08``
     - ``SRC_STRIDE``
     - 31:0
     - ``buf_stride``
     - RW
     - bytes between ring buffers
   * - ``0x0C``
     - ``SRC_SIZE``
     - 13:0
     - ``width``
     - RW
     - luma pixels, even
   * -
     -
     - 28:16
     - ``height``
     - RW
     - luma rows, even
   * - ``0x10``
     - ``SRC_LAYOUT``
     - 15:0
     - ``pitch``
     - RW
     - bytes per row of either plane, multiple of 64
   * -
     -
     - 18:16
     - ``ring_count``
     - RW
     - buffers in the ring, 1 to 4
   * -
     -
     - 24
     - ``format``
     - RW
     - ``kv_pkg::fmt_e``: 0 NV12, 1 P010
   * - ``0x14``
     - ``SRC_CHROMA``
     - 31:0
     - ``chroma_offset``
     - RW
     - bytes from the luma plane to the chroma plane
   * - ``0x18``
     - ``SRC_LINE_TIME``
     - 31:0
     - ``line_time``
     - RW
     - timebase ticks per row
   * - ``0x1C``
     - ``SRC_EXPOSURE``
     - 31:0
     - ``exposure``
     - RW
     - exposure in timebase ticks
   * - ``0x20``
     - ``SRC_FX``
     - 31:0
     - ``fx``
     - RW
     - focal length in pixels, unsigned Q16.16
   * - ``0x24``
     - ``SRC_FY``
     - 31:0
     - ``fy``
     - RW
     - focal length in pixels, unsigned Q16.16
   * - ``0x28``
     - ``SRC_CX``
     - 31:0
     - ``cx``
     - RW
     - principal point in the center system, signed Q16.16
   * - ``0x2C``
     - ``SRC_CY``
     - 31:0
     - ``cy``
     - RW
     - principal point in the center system, signed Q16.16
   * - ``0x30``
     - ``SRC_GEN``
     - 7:0
     - ``gen``
     - RO
     - active view only, generation of the active bank (see Banks and
       commit)
   * - ``0x34``
     - ``SRC_LENS_X``
     - 23:0
     - ``lens_scale_x``
     - RW
     - lens grid cells per source pixel, unsigned Q0.24
   * -
     -
     - 31
     - ``lens_en``
     - RW
     - apply the lens table (Mesh, Lens distortion correction)
   * - ``0x38``
     - ``SRC_LENS_Y``
     - 23:0
     - ``lens_scale_y``
     - RW
     - lens grid cells per source row, unsigned Q0.24
   * - ``0x3C``
     - ``SRC_LENS_PAD``
     - 10:0
     - ``lens_row_pad``
     - RW
     - source rows added to the nominal row of every vertex row
   * -
     -
     - 17:16
     - ``lens_bank``
     - RO
     - table bank of the bank: the shadow table bank in the shadow view, the
       active table in the active view

Lens tables
~~~~~~~~~~~

The lens table of source ``s`` is written through a window at
``0x300 + 0x20 s``. The table itself is not banked like the registers, but it
sits in one of three table banks per source, and the source bank carries the
number of its table bank with it (see Mesh, Lens distortion correction). The
window writes the source's shadow table bank. Every field resets to zero, and
the table words are not reset.

.. list-table::
   :header-rows: 1
   :widths: 10 17 9 17 8 39

   * - offset
     - register
     - bits
     - field
     - access
     - description
   * - ``0x00``
     - ``LENS_INDEX``
     - 9:0
     - ``index``
     - RW
     - word of the next ``LENS_DATA`` write, 0 to 560; a write of 0 starts a
       sweep
   * - ``0x04``
     - ``LENS_DATA``
     - 15:0
     - ``dx``
     - W
     - offset of grid point ``index``, signed Q10.5 pixels; reads return zero
   * -
     -
     - 31:16
     - ``dy``
     - W
     -
   * - ``0x08``
     - ``LENS_STATUS``
     - 0
     - ``ready``
     - RO
     - a shadow table bank is taken and can be written
   * -
     -
     - 1
     - ``written``
     - RO
     - the shadow table bank was written since it was taken
   * -
     -
     - 2
     - ``complete``
     - RO
     - the shadow table bank holds a complete sweep
   * -
     -
     - 5:4
     - ``shadow``
     - RO
     - shadow table bank
   * -
     -
     - 9:8
     - ``pending``
     - RO
     - pending table bank, valid when bit 10 is set
   * -
     -
     - 10
     - ``pending_valid``
     - RO
     -
   * -
     -
     - 13:12
     - ``active``
     - RO
     - active table bank
   * -
     -
     - 18:16
     - ``held``
     - RO
     - banks named by a record, event or frame (``o_lens_held[s]``)
   * - ``0x0C``
     - ``LENS_STRETCH_X``
     - 15:0
     - ``kxx``
     - RO
     - largest ``|dx(a+1, b) - dx(a, b)|`` of the sweep, Q10.5
   * -
     -
     - 31:16
     - ``kxy``
     - RO
     - largest ``|dx(a, b+1) - dx(a, b)|`` of the sweep, Q10.5
   * - ``0x10``
     - ``LENS_STRETCH_Y``
     - 15:0
     - ``kyx``
     - RO
     - largest ``|dy(a+1, b) - dy(a, b)|`` of the sweep, Q10.5
   * -
     -
     - 31:16
     - ``kyy``
     - RO
     - largest ``|dy(a, b+1) - dy(a, b)|`` of the sweep, Q10.5

A write to ``LENS_DATA`` stores the word at
``index`` in the shadow table bank and increments ``index``. Its access phase
can hold ``o_pready`` low for up to 64 cycles while the mesh generator reads
the tables. It is the only write that may have wait states, and in this
design it has none, because the mesh generator keeps each bank in RAMs of its
own (see Mesh, Table storage and the lens step). A write while ``ready`` is
clear, with ``index`` past 560, or with any bit of ``i_pstrb`` low is ignored
and sets ``o_pslverr``.

A sweep is the 561 words written in order from word 0 through word 560. A
sweep starts with a write of 0 to ``LENS_INDEX`` and when a new shadow table
bank is taken, and a write of ``LENS_INDEX`` ends it. Word 560 of a sweep sets
``complete``. The four stretch values are the largest absolute differences
between neighbouring grid points of the sweep so far, saturated at ``0xFFFF``.
The start of a sweep and every other write of ``LENS_INDEX`` clear
``complete`` and the stretch values, and any order of words other than a sweep
leaves ``complete`` clear. After reset ``complete`` and the stretch values are
zero, for every bank.

After reset, bank 0 is the active table of each source, bank 1 its shadow
table bank with ``ready`` set, and no table is pending. Reset counts as
taking bank 1, so a sweep can start without a write of ``LENS_INDEX``. While
``pending_valid`` is clear, ``pending`` keeps the last pending bank. The table banks move
as follows:

- A commit that copies source ``s`` (see Banks and commit) with ``written``
  set makes the shadow table bank the source's pending table, replacing an
  older pending table, and the source's pending bank takes its number, its
  ``complete`` bit and its stretch values. ``ready``, ``written``,
  ``complete`` and the stretch values clear, and ``index`` returns to 0. The
  next shadow table bank is taken in the first cycle in which a bank is held
  by nothing. Taking it starts a sweep.
- A commit with ``written`` clear gives the source's pending bank the table of
  the pending table if there is one, and otherwise that of the active table.
- The switch at the source's SOF (``i_src_switch[s]``) makes the pending table
  the active table, with the rest of the source bank. A commit in the cycle of
  the switch goes straight to the active table, as the source bank does (see
  Banks and commit), and nothing stays pending.
- A bank is held while it is the shadow, pending or active table of its
  source, or while ``o_lens_held[s]`` names it.

Stream registers
~~~~~~~~~~~~~~~~

Stream ``n`` has its shadow bank at ``0x400 + 0x80 n`` and a read-only view of
its active bank at ``0x600 + 0x80 n``, with the same layout. The fields are
those of ``kv_pkg::stream_cfg_t``. Every field resets to zero. The rules that a
committed bank must meet are given with the configuration check in Frames.

.. list-table::
   :header-rows: 1
   :widths: 10 17 9 17 8 39

   * - offset
     - register
     - bits
     - field
     - access
     - description
   * - ``0x00``
     - ``STM_CTRL``
     - 0
     - ``enable``
     - RW
     - stream runs when its active bank has this set
   * -
     -
     - 4
     - ``source``
     - RW
     - source of the stream
   * -
     -
     - 8
     - ``eis_en``
     - RW
     - stabilization on
   * -
     -
     - 9
     - ``rs_en``
     - RW
     - rolling-shutter correction on
   * -
     -
     - 10
     - ``horizon_lock``
     - RW
     - horizon lock on
   * -
     -
     - 12
     - ``interp``
     - RW
     - ``kv_pkg::interp_e``: 0 bilinear, 1 bicubic
   * -
     -
     - 13
     - ``cls``
     - RW
     - ``kv_pkg::class_e``: 0 BULK, 1 PREVIEW
   * -
     -
     - 14
     - ``trigger``
     - RW
     - ``kv_pkg::trig_e``: 0 source SOF, 1 external trigger
   * - ``0x04``
     - ``STM_OUT_SIZE``
     - 12:0
     - ``out_w``
     - RW
     - output width in pixels (13 bits, so 4096 reads as 0x1000)
   * -
     -
     - 28:16
     - ``out_h``
     - RW
     - output height in rows
   * - ``0x08``
     - ``STM_CROP_X``
     - 23:0
     - ``crop_x``
     - RW
     - left crop edge in the edge system, signed, 8 fraction bits
   * - ``0x0C``
     - ``STM_CROP_Y``
     - 23:0
     - ``crop_y``
     - RW
     - top crop edge in the edge system, signed, 8 fraction bits
   * - ``0x10``
     - ``STM_SCALE_X``
     - 17:0
     - ``scale_x``
     - RW
     - source pixels per output pixel, unsigned Q2.16
   * - ``0x14``
     - ``STM_SCALE_Y``
     - 17:0
     - ``scale_y``
     - RW
     - source rows per output row, unsigned Q2.16
   * - ``0x18``
     - ``STM_MARGIN``
     - 15:0
     - ``margin_x``
     - RW
     - source pixels the crop may shift left or right
   * -
     -
     - 31:16
     - ``margin_y``
     - RW
     - source rows the crop may shift up or down
   * - ``0x1C``
     - ``STM_SCHED``
     - 7:0
     - ``weight``
     - RW
     - deficit round robin quantum in blocks
   * -
     -
     - 12:8
     - ``bucket_depth``
     - RW
     - token bucket depth in blocks, 1 to 16
   * -
     -
     - 31:16
     - ``bucket_period``
     - RW
     - cycles per token
   * - ``0x20``
     - ``STM_CACHE``
     - 7:0
     - ``way_mask``
     - RW
     - cache ways owned by the stream
   * -
     -
     - 15:8
     - ``mshr_quota``
     - RW
     - most MSHRs the stream may hold
   * -
     -
     - 23:16
     - ``mshr_reserve``
     - RW
     - MSHRs always available to the stream
   * - ``0x24``
     - ``STM_RD_WIN_LO_L``
     - 31:0
     - ``rd_win_lo[31:0]``
     - RW
     - first byte of the read window (inclusive)
   * - ``0x28``
     - ``STM_RD_WIN_LO_H``
     - 7:0
     - ``rd_win_lo[39:32]``
     - RW
     -
   * - ``0x2C``
     - ``STM_RD_WIN_HI_L``
     - 31:0
     - ``rd_win_hi[31:0]``
     - RW
     - end of the read window (exclusive)
   * - ``0x30``
     - ``STM_RD_WIN_HI_H``
     - 7:0
     - ``rd_win_hi[39:32]``
     - RW
     -
   * - ``0x34``
     - ``STM_WR_WIN_LO_L``
     - 31:0
     - ``wr_win_lo[31:0]``
     - RW
     - first byte of the write window (inclusive)
   * - ``0x38``
     - ``STM_WR_WIN_LO_H``
     - 7:0
     - ``wr_win_lo[39:32]``
     - RW
     -
   * - ``0x3C``
     - ``STM_WR_WIN_HI_L``
     - 31:0
     - ``wr_win_hi[31:0]``
     - RW
     - end of the write window (exclusive)
   * - ``0x40``
     - ``STM_WR_WIN_HI_H``
     - 7:0
     - ``wr_win_hi[39:32]``
     - RW
     -
   * - ``0x44``
     - ``STM_DST_BASE_L``
     - 31:0
     - ``dst_base[31:0]``
     - RW
     - byte address of the output luma plane of buffer 0
   * - ``0x48``
     - ``STM_DST_BASE_H``
     - 7:0
     - ``dst_base[39:32]``
     - RW
     -
   * - ``0x4C``
     - ``STM_DST_STRIDE``
     - 31:0
     - ``dst_stride``
     - RW
     - bytes between output buffers
   * - ``0x50``
     - ``STM_DST_LAYOUT``
     - 15:0
     - ``dst_pitch``
     - RW
     - bytes per output row of either plane
   * -
     -
     - 18:16
     - ``dst_count``
     - RW
     - output buffers, 1 to 4
   * - ``0x54``
     - ``STM_DST_CHROMA``
     - 31:0
     - ``dst_chroma_offset``
     - RW
     - bytes from the output luma plane to the chroma plane
   * - ``0x58``
     - ``STM_TRIG_ROWS``
     - 12:0
     - ``trig_rows``
     - RW
     - released rows at which a trigger takes the frame being written
   * - ``0x5C``
     - ``STM_LEAD``
     - 31:0
     - ``lead``
     - RW
     - horizon lead in ticks, signed
   * - ``0x60``
     - ``STM_PROD_TIMEOUT``
     - 23:0
     - ``prod_timeout``
     - RW
     - cycles of producer wait before a drop, 0 disables
   * - ``0x64``
     - ``STM_RD_TIMEOUT``
     - 23:0
     - ``rd_timeout``
     - RW
     - age in cycles of the oldest read before a drop, 0 disables
   * - ``0x68 + 4 j``
     - ``STM_SMOOTH<j>``
     - 15:0
     - ``smooth_coef[2 j]``
     - RW
     - low-pass coefficient, unsigned Q0.16, ``j`` = 0 to 3
   * -
     -
     - 31:16
     - ``smooth_coef[2 j + 1]``
     - RW
     -

Late-latch registers
~~~~~~~~~~~~~~~~~~~~

The late-latch fields belong to the stream bank (``kv_pkg::stream_cfg_t``) but
do not fit in its page, so stream ``n`` has them at ``0x900 + 0x20 n``, with
the read-only view of the active bank at ``0x980 + 0x20 n`` in the same
layout. They are shadow, pending and active like every other stream field,
and ``COMMIT`` copies them with the rest of the bank. Every field resets to
zero, so late latch is off after reset. Times are timebase ticks.

.. list-table::
   :header-rows: 1
   :widths: 10 17 9 17 8 39

   * - offset
     - register
     - bits
     - field
     - access
     - description
   * - ``0x00``
     - ``STM_LL_CTRL``
     - 0
     - ``ll_en``
     - RW
     - late latch on (Mesh, Late latch)
   * - ``0x04``
     - ``STM_LL_OFFSET``
     - 31:0
     - ``ll_offset``
     - RW
     - scan-out of vertex row 0 after the frame's event stamp, unsigned
   * - ``0x08``
     - ``STM_LL_STEP``
     - 23:0
     - ``ll_step``
     - RW
     - scan-out time per vertex row, unsigned
   * - ``0x0C``
     - ``STM_LL_LEAD``
     - 31:0
     - ``ll_lead``
     - RW
     - latch lead, how long before a row's scan-out its horizon lies, signed
   * - ``0x10``
     - ``STM_LL_SPAN``
     - 23:0
     - ``ll_span``
     - RW
     - longest extrapolation past a horizon, unsigned
   * - ``0x14``
     - ``STM_LL_BUDGET``
     - 15:0
     - ``ll_budget``
     - RW
     - half angle per axis that a vertex row may turn from row 0 with
       stabilization off, unsigned, radians with 20 fraction bits

The words at ``0x18`` and ``0x1C`` of each block are unmapped. Firmware
derives ``ll_offset`` and ``ll_step`` from its display timing, ``ll_step``
being the scan-out time of ``cell_h`` output rows. No configuration rule
reads these fields. The budget is the largest row turn that firmware allows.
The smoother lowers it to the largest turn that the margins can hold,
``b_fit`` of Orientation, Late latch, which leaves no room for the correction
of row 0, so firmware keeps it well below ``b_fit``. A commit that sets or clears
``ll_en`` takes effect at the frame begin that applies the bank, as every
stream field does.

Stream status registers
~~~~~~~~~~~~~~~~~~~~~~~

Stream ``n`` has its status at ``0x800 + 0x20 n``. Every register here is RO and
resets to zero. Counters are 32 bits and wrap.

.. list-table::
   :header-rows: 1
   :widths: 10 20 9 16 45

   * - offset
     - register
     - bits
     - field
     - description
   * - ``0x00``
     - ``STM_STATUS``
     - 1:0
     - ``state``
     - ``kv_pkg::stream_state_e`` as the scheduler reported it in the setup
       phase of the read: 0 idle, 1 waiting, 2 running, 3 draining
   * -
     -
     - 11:8
     - ``last_error``
     - ``kv_pkg::err_e`` of the last dropped frame
   * - ``0x04``
     - ``STM_FRAMES_DONE``
     - 31:0
     - ``count``
     - frames written in full
   * - ``0x08``
     - ``STM_FRAMES_DROPPED``
     - 31:0
     - ``count``
     - frames dropped, whatever the cause
   * - ``0x0C``
     - ``STM_FRAMES_SKIPPED``
     - 31:0
     - ``count``
     - start-of-frame events that began no frame, for any of the causes that
       Frames and scheduling lists
   * - ``0x10``
     - ``STM_CLAMP_COUNT``
     - 31:0
     - ``count``
     - frames whose correction was clamped to the margin
   * - ``0x14``
     - ``STM_BUDGET_COUNT``
     - 31:0
     - ``count``
     - late-latch vertex rows whose turn from row 0 was held at the frame's row
       budget

Banks and commit
~~~~~~~~~~~~~~~~

Each stream and each source has three banks. The shadow bank is what the
registers above write. The pending bank is a committed copy that waits for a
start of frame. The active bank drives the engine (``o_stream_cfg[n]``,
``o_src_cfg[s]``). The pending banks are visible to the scheduler at
``o_stream_pending[n]``, ``o_stream_pend_cfg[n]``, ``o_stream_pend_src[n]``,
``o_stream_pend_gen[n]``, ``o_src_pending[s]`` and ``o_src_pend_cfg[s]``.
Every commit loads the pending bank and generation outputs, and they keep
their value until the next commit.

A write of one to bit ``n`` of ``COMMIT`` does the following at the clock edge
that ends the access phase:

- The shadow bank of stream ``n`` is copied to its pending bank and
  ``o_stream_pending[n]`` is set.
- The shadow bank of the source that the shadow ``source`` field of stream
  ``n`` selects is copied to that source's pending bank, and
  ``o_src_pending[s]`` is set. The same copy goes to ``o_stream_pend_src[n]``.
- The generation counter of that source is incremented, and the new value goes
  to the source's pending bank and to ``o_stream_pend_gen[n]``.

Every source has its own generation counter of eight bits. It is zero after
reset, so the reset banks have generation 0 and the first commit has
generation 1, and it wraps after 255. One ``COMMIT`` write increments a source
once, however many of the committed streams select it, so those streams get
the same generation.

Shadow writes after a commit never reach the committed banks. A commit that
finds a bank already pending replaces it.

Ways or MSHR reserve that move from one stream to another are committed for
both streams in one ``COMMIT`` write, or for the stream that gives them up
first. A bank committed alone that takes ways which another stream still
claims is refused at its frame begin (Frames, Ways and MSHR reserves).

A pulse on ``i_stream_activate[n]`` names a bank by ``i_stream_activate_src[n]``
and ``i_stream_activate_gen[n]``. If a bank is pending and its source and
generation (``o_stream_pend_cfg[n].source`` and ``o_stream_pend_gen[n]``) are
those named, the pulse copies it to the active bank and clears
``o_stream_pending[n]``. Otherwise the pulse changes nothing. The scheduler
names the bank it has checked, so a commit that lands between its check and
its pulse never reaches the active bank. A pulse on ``i_src_switch[s]`` does the same for source
``s`` and also copies the pending generation to ``o_src_gen[s]``. The new
active bank drives the outputs from the next cycle.

A write of one to bit ``n`` of ``ABORT`` drives ``o_abort[n]`` high for exactly
one cycle, the cycle after the access phase. At the same edge the ``enable``
bit of stream ``n`` is cleared in its shadow, pending and active banks. Every
other field is kept, and ``o_stream_pending[n]`` does not change.

When requests meet at the same clock edge, the outcome is as follows. The
cycle of a commit or an abort is the access phase of its write.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - commit of ``n`` and ``i_stream_activate[n]`` in the same cycle
     - the active bank takes the bank that was pending before if the pulse
       names it, and the bank of this commit stays pending
   * - ``i_stream_activate[n]`` naming a bank that is no longer pending
     - nothing changes
   * - commit of ``n`` one or more cycles before the activation
     - the activation takes the committed bank if the pulse names it, and
       otherwise changes nothing
   * - commit of ``n`` one or more cycles after the activation
     - the activation takes the older pending bank, or nothing, and the new
       commit stays pending
   * - commit that copies source ``s`` and ``i_src_switch[s]`` in the same
       cycle
     - the active source bank and ``o_src_gen[s]`` take this commit, nothing
       stays pending for the source
   * - ``ABORT`` of ``n`` and ``i_stream_activate[n]`` in the same cycle
     - the activation takes the pending bank with ``enable`` cleared
   * - two commits of ``n`` before an activation
     - the second replaces the first, the source generation is incremented
       twice
   * - status event and a ``W1C`` write of the same bit
     - the bit stays set
   * - counter event in the first cycle of the access phase of a read
     - the read returns the value before the event
   * - counter event in the setup phase of a read
     - the read returns the value after the event

Status, counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler reports each stream through ``i_stream_event[n]``, a
``kv_pkg::stream_event_t`` that is valid in one cycle per event. In that cycle:

- ``frame_done`` increments ``STM_FRAMES_DONE`` and sets ``IRQ_STATUS.done[n]``.
- ``frame_dropped`` increments ``STM_FRAMES_DROPPED``, stores ``error`` in
  ``STM_STATUS.last_error`` and sets ``IRQ_STATUS.dropped[n]``.
- ``frame_skipped`` increments ``STM_FRAMES_SKIPPED``.
- ``sof_taken`` has no effect on the registers.

Several flags in one cycle each have their effect. ``i_clamp_event[n]``
increments ``STM_CLAMP_COUNT`` of stream ``n`` and ``i_budget_event[n]`` its
``STM_BUDGET_COUNT``. ``i_gap_event`` increments
``GAP_COUNT`` and sets ``IRQ_STATUS.imu_gap``, ``i_query_early`` increments
``EARLY_COUNT``, ``i_query_late`` increments ``GIVEUP_COUNT`` and sets
``IRQ_STATUS.giveup``, and ``i_query_span`` increments ``SPAN_COUNT``.
``STM_STATUS.state`` shows ``i_stream_state[n]`` as it
was in the setup-phase cycle.

``o_irq`` is a registered level. It is high in the cycle after any bit of
``IRQ_STATUS`` and the same bit of ``IRQ_ENABLE`` are both set, and low in the
cycle after no such pair remains.

Firmware example
~~~~~~~~~~~~~~~~

The firmware calls below set up a 120 Hz viewfinder and 4K recording from the
main sensor (source 0). The sensor runs at 60 Hz, so the viewfinder takes two
streams. Stream 1 follows every SOF of the source and writes the viewfinder
frame as its rows arrive. Stream 3 takes the last complete source frame at the
display's in-between trigger and writes the frame shown between two SOFs.
Stream 2 records.

.. code-block:: text

   kv_set_source(0, base=0x8000_0000, w=4608, h=2592, line_cycles=2304, fmt=P010)
   kv_set_stream(1, src=0, out=2048x1536, margin=10%, eis=ON, rs=ON,
                 interp=BICUBIC, class=PREVIEW, weight=64, trigger=SOF)
   kv_set_stream(3, src=0, out=2048x1536, margin=10%, eis=ON, rs=ON,
                 interp=BICUBIC, class=BULK, weight=64, trigger=EXT,
                 trig_rows=8191, dst=0xA200_0000)
   kv_set_stream(2, src=0, out=3840x2160, margin=10%, eis=ON, rs=ON,
                 interp=BICUBIC, class=BULK, weight=128, dst=0x9000_0000)
   kv_commit(0b1110)
   kv_status(2) -> {frames_done, frames_dropped, last_error}

The timebase in this example counts the 360 MHz clock, so ``line_cycles`` is
``line_time`` in ticks. Where a call names no value, the values below are the
example's choices and not defaults of the engine.

Crop, scale and margin
^^^^^^^^^^^^^^^^^^^^^^

Firmware turns a margin of ``m`` percent into registers with integer
arithmetic, for a source of ``W`` x ``H`` and an output of ``out_w`` x
``out_h``:

- The crop height is ``H (1 - m/100)``. The crop width follows from the output
  aspect, so pixels stay square and one scale serves both axes.
- ``scale = round(H (100 - m) 2^16 / (100 out_h))`` goes to ``STM_SCALE_X`` and
  ``STM_SCALE_Y``.
- The crop is centered on the scaled output, ``crop_x = floor((W 2^16 - scale
  out_w) / 2^9)`` and ``crop_y = floor((H 2^16 - scale out_h) / 2^9)``, in
  units of 1/256 pixel.
- The margins are the whole pixels left on each side,
  ``margin_x = crop_x >> 8`` and ``margin_y = crop_y >> 8``.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - quantity
     - streams 1 and 3, 2048x1536
     - stream 2, 3840x2160
   * - crop height, width
     - 2332.8, 3110.4
     - 2332.8, 4147.2
   * - ``scale``
     - 99533 (``0x184CD``, 1.51875)
     - 70779 (``0x1147B``, 1.08000)
   * - ``crop_x``
     - 191692 (``0x2ECCC``, 748.797)
     - 58981 (``0xE665``, 230.395)
   * - ``crop_y``
     - 33177 (``0x8199``, 129.598)
     - 33177 (``0x8199``, 129.598)
   * - ``margin_x``, ``margin_y``
     - 748, 129
     - 230, 129

With these values the crop grown by its margins stays inside the source. For
stream 1 the right edge is at 748.797 + 3110.406 + 748 = 4607.2 and the
bottom edge at 2591.4.

IMU set-up
^^^^^^^^^^

The IMU registers are written once before any commit. The example takes the
gyro at 8 kHz, a 10 us group delay, and a gap limit of one and a half sample
periods. The mounting matrices keep their identity reset values.

The give-up limit must be longer than the longest wait of any stream for its
horizon, or that stream's vertex rows give up and take the newest orientation.
Mesh (Viewfinder lead) gives these waits. In this example the frame query of
stream 2 waits longest, up to 768,800 cycles, and the example sets 1,000,000
cycles.

.. list-table::
   :header-rows: 1
   :widths: 12 22 18 48

   * - address
     - register
     - value
     - note
   * - ``0x10C``
     - ``IMU_GROUP_DELAY``
     - ``0x0000_0E10``
     - 3600 ticks
   * - ``0x110``
     - ``IMU_GAP_LIMIT``
     - ``0x0001_07AC``
     - 67500 ticks, 1.5 periods of 8 kHz
   * - ``0x114``
     - ``IMU_TICK_SCALE``
     - ``0x000B_EE33``
     - round(2^48 / 360e6)
   * - ``0x118``
     - ``IMU_GIVEUP_LIMIT``
     - ``0x000F_4240``
     - 1,000,000 cycles, 2.8 ms

Source 0
^^^^^^^^

P010 takes two bytes per pixel, so the pitch is 9216 bytes and the luma plane
is 9216 x 2592 = 0x16C_8000 bytes. The chroma plane follows it directly. The
example rings three buffers spaced 0x240_0000 bytes apart and uses a focal
length of 3600 pixels with the principal point at the center.

.. list-table::
   :header-rows: 1
   :widths: 12 22 18 48

   * - address
     - register
     - value
     - note
   * - ``0x200``
     - ``SRC_BASE_L``
     - ``0x8000_0000``
     - base
   * - ``0x204``
     - ``SRC_BASE_H``
     - ``0x0000_0000``
     -
   * - ``0x208``
     - ``SRC_STRIDE``
     - ``0x0240_0000``
     - example's choice
   * - ``0x20C``
     - ``SRC_SIZE``
     - ``0x0A20_1200``
     - height 2592, width 4608
   * - ``0x210``
     - ``SRC_LAYOUT``
     - ``0x0103_2400``
     - P010, ring of 3, pitch 9216
   * - ``0x214``
     - ``SRC_CHROMA``
     - ``0x016C_8000``
     - luma plane size
   * - ``0x218``
     - ``SRC_LINE_TIME``
     - ``0x0000_0900``
     - 2304 ticks
   * - ``0x21C``
     - ``SRC_EXPOSURE``
     - ``0x000A_FC80``
     - 720000 ticks (2 ms), example's choice
   * - ``0x220``
     - ``SRC_FX``
     - ``0x0E10_0000``
     - 3600.0
   * - ``0x224``
     - ``SRC_FY``
     - ``0x0E10_0000``
     - 3600.0
   * - ``0x228``
     - ``SRC_CX``
     - ``0x08FF_8000``
     - 2303.5
   * - ``0x22C``
     - ``SRC_CY``
     - ``0x050F_8000``
     - 1295.5

Streams 1, 2 and 3
^^^^^^^^^^^^^^^^^^

Stream 1 is the viewfinder. It begins its frames at the source SOF, so every
band it writes follows the producer and falls under the latency bound of
Preview latency. Its token bucket holds 16 tokens, a whole band, and gives a
block every 1,500 cycles, by the viewfinder bucket rule of Frames (Issue
arbitration). It may hold 112 of the 128 MSHRs, all but the reserve of stream
2, because once a band's last row is released its reads run at about the
quota over the read latency. It holds a reserve of 32. Its lead follows the
viewfinder rule of Mesh (Viewfinder lead). With ``cell_h`` = 96, ``dv`` = 81
and a scale of 1.51875, ``D = ceil(1.51875 x 81) + 2 x 129 + 1 = 383`` rows, so the lead must be at
least 383 x 2,304 + 3,600 + 45,000 + 4,000 = 935,032 ticks. The example
programs 406 line times, 935,424 ticks.

Stream 3 writes the in-between frames. It runs on the external trigger, and
its ``trig_rows`` of 8191 lies above every source height, so at each trigger
it takes the last complete frame. It is of class BULK, so it never issues
ahead of a viewfinder block that holds a token. It has ways of its own and may
hold 64 MSHRs with no reserve. Its weight of 64 against 128 for stream 2 gives it
a third of the BULK issue slots while both are backlogged.

Stream 2 runs on the source SOF and waits 1 ms past each row for real gyro
data (negative lead). It may hold 96 MSHRs with a reserve of 16. The read
windows of all three streams cover the three source buffers, from ``0x8000_0000`` to ``0x86C0_0000``. The output of stream 1
is placed at ``0xA000_0000`` and that of stream 3 at ``0xA200_0000``, each in
two buffers. The output of stream 2 goes to ``0x9000_0000`` in three buffers of
``0x180_0000`` bytes with a pitch of 7680. The smoothing table is the same for
all three streams.

The eight cache ways are split four, three and one. Streams 1 and 3 read at
scale 1.52 and need ``F = 3`` ways each (Cache, Footprint bound), and stream 2
needs one. The viewfinder takes the fourth way because, measured at the product
sizes, a level band on three ways is written up to 13,600 cycles after its
last row is released even with no other stream running, and on four ways
within 9,900 alone and 11,006 beside stream 2, just over the bound. That
leaves stream 2 a single way, which costs output. Neither the output target
of 3.4 pixels per cycle nor, for the level bands, the latency bound is met
with these settings, and the known issues list the settings measured and their
figures.
The quota of 96 for stream 2 and the reserve of 32 for stream 1 are taken
because, with the earlier masks, they raised output over a quota of 64 and a
reserve of 48 at the same preview latency.

Display controller
^^^^^^^^^^^^^^^^^^

The display refreshes at 120 Hz, every 3,000,000 cycles, with every second
refresh at the SOF of source 0 and the others at the in-between trigger
(``i_trigger[3]``). At a SOF refresh it scans out buffer ``o_written_buf[1]``
of stream 1 and may scan a row once ``o_written_rows[1]`` covers it, so the
viewfinder frame is shown while it is written. At an in-between refresh it
scans out buffer ``o_written_buf[3]`` of stream 3, whose frame counts as
ready when ``o_written_rows[3]`` reaches 1536. Each frame is taken from the
counts of the stream that wrote it, and the two streams never write the same
buffer.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 14 38

   * - register
     - stream 1 at ``0x480``
     - stream 2 at ``0x500``
     - stream 3 at ``0x580``
     - note
   * - ``STM_CTRL`` (+0x00)
     - ``0x0000_3301``
     - ``0x0000_1301``
     - ``0x0000_5301``
     - enable, source 0, eis, rs, bicubic, class, trigger
   * - ``STM_OUT_SIZE`` (+0x04)
     - ``0x0600_0800``
     - ``0x0870_0F00``
     - ``0x0600_0800``
     - height, width
   * - ``STM_CROP_X`` (+0x08)
     - ``0x0002_ECCC``
     - ``0x0000_E665``
     - ``0x0002_ECCC``
     -
   * - ``STM_CROP_Y`` (+0x0C)
     - ``0x0000_8199``
     - ``0x0000_8199``
     - ``0x0000_8199``
     -
   * - ``STM_SCALE_X`` (+0x10)
     - ``0x0001_84CD``
     - ``0x0001_147B``
     - ``0x0001_84CD``
     -
   * - ``STM_SCALE_Y`` (+0x14)
     - ``0x0001_84CD``
     - ``0x0001_147B``
     - ``0x0001_84CD``
     -
   * - ``STM_MARGIN`` (+0x18)
     - ``0x0081_02EC``
     - ``0x0081_00E6``
     - ``0x0081_02EC``
     - margin_y, margin_x
   * - ``STM_SCHED`` (+0x1C)
     - ``0x05DC_1040``
     - ``0x0000_0180``
     - ``0x0000_0140``
     - period 1500, depth 16, weight 64 (stream 1), depth 1, weight 128 (stream 2), depth 1, weight 64 (stream 3)
   * - ``STM_CACHE`` (+0x20)
     - ``0x0020_700F``
     - ``0x0010_6080``
     - ``0x0000_4070``
     - reserve, quota, way mask
   * - ``STM_RD_WIN_LO_L`` (+0x24)
     - ``0x8000_0000``
     - ``0x8000_0000``
     - ``0x8000_0000``
     -
   * - ``STM_RD_WIN_LO_H`` (+0x28)
     - ``0x0000_0000``
     - ``0x0000_0000``
     - ``0x0000_0000``
     -
   * - ``STM_RD_WIN_HI_L`` (+0x2C)
     - ``0x86C0_0000``
     - ``0x86C0_0000``
     - ``0x86C0_0000``
     -
   * - ``STM_RD_WIN_HI_H`` (+0x30)
     - ``0x0000_0000``
     - ``0x0000_0000``
     - ``0x0000_0000``
     -
   * - ``STM_WR_WIN_LO_L`` (+0x34)
     - ``0xA000_0000``
     - ``0x9000_0000``
     - ``0xA200_0000``
     -
   * - ``STM_WR_WIN_LO_H`` (+0x38)
     - ``0x0000_0000``
     - ``0x0000_0000``
     - ``0x0000_0000``
     -
   * - ``STM_WR_WIN_HI_L`` (+0x3C)
     - ``0xA120_0000``
     - ``0x9480_0000``
     - ``0xA320_0000``
     -
   * - ``STM_WR_WIN_HI_H`` (+0x40)
     - ``0x0000_0000``
     - ``0x0000_0000``
     - ``0x0000_0000``
     -
   * - ``STM_DST_BASE_L`` (+0x44)
     - ``0xA000_0000``
     - ``0x9000_0000``
     - ``0xA200_0000``
     -
   * - ``STM_DST_BASE_H`` (+0x48)
     - ``0x0000_0000``
     - ``0x0000_0000``
     - ``0x0000_0000``
     -
   * - ``STM_DST_STRIDE`` (+0x4C)
     - ``0x0090_0000``
     - ``0x0180_0000``
     - ``0x0090_0000``
     -
   * - ``STM_DST_LAYOUT`` (+0x50)
     - ``0x0002_1000``
     - ``0x0003_1E00``
     - ``0x0002_1000``
     - count, pitch
   * - ``STM_DST_CHROMA`` (+0x54)
     - ``0x0060_0000``
     - ``0x00FD_2000``
     - ``0x0060_0000``
     - luma plane size
   * - ``STM_TRIG_ROWS`` (+0x58)
     - ``0x0000_0000``
     - ``0x0000_0000``
     - ``0x0000_1FFF``
     - unused by streams 1 and 2, above every height for stream 3
   * - ``STM_LEAD`` (+0x5C)
     - ``0x000E_4600``
     - ``0xFFFA_81C0``
     - ``0xFFFA_81C0``
     - 406 rows (stream 1), -360000 ticks (streams 2 and 3)
   * - ``STM_PROD_TIMEOUT`` (+0x60)
     - ``0x000A_FC80``
     - ``0x000A_FC80``
     - ``0x000A_FC80``
     - 720000 cycles
   * - ``STM_RD_TIMEOUT`` (+0x64)
     - ``0x0000_1000``
     - ``0x0000_1000``
     - ``0x0000_1000``
     - 4096 cycles
   * - ``STM_SMOOTH0`` (+0x68)
     - ``0x0666_0666``
     - ``0x0666_0666``
     - ``0x0666_0666``
     - coefficients 0 and 1
   * - ``STM_SMOOTH1`` (+0x6C)
     - ``0x1999_0CCD``
     - ``0x1999_0CCD``
     - ``0x1999_0CCD``
     - coefficients 2 and 3
   * - ``STM_SMOOTH2`` (+0x70)
     - ``0x6666_3333``
     - ``0x6666_3333``
     - ``0x6666_3333``
     - coefficients 4 and 5
   * - ``STM_SMOOTH3`` (+0x74)
     - ``0xFFFF_B333``
     - ``0xFFFF_B333``
     - ``0xFFFF_B333``
     - coefficients 6 and 7

Commit and status
^^^^^^^^^^^^^^^^^

``kv_commit(0b1110)`` is one write of ``0x0000_000E`` to ``COMMIT``
(``0x004``). All three streams select source 0, so source 0 is copied once,
its generation becomes 1, and ``o_stream_pend_gen`` of streams 1, 2 and 3 is 1.
A read of ``COMMIT`` then returns ``0x0000_010E`` until the first start of
frame. Streams 1 and 2 take their banks at the next source SOF, stream 3 at
its next trigger, and source 0 at its own next SOF.

Firmware usually also writes ``IRQ_ENABLE`` (``0x014``), for example
``0x0000_00EE`` for frame done and dropped of the three streams, and clears
``IRQ_STATUS`` (``0x010``) by writing back the bits it has handled.

``kv_status(2)`` reads three registers of the status block of stream 2 at
``0x840``:

- ``STM_FRAMES_DONE`` at ``0x844`` gives ``frames_done``.
- ``STM_FRAMES_DROPPED`` at ``0x848`` gives ``frames_dropped``.
- ``STM_STATUS`` at ``0x840``, bits 11:8, gives ``last_error``.
