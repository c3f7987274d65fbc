#ifndef KV_EIS_REGS_H
#define KV_EIS_REGS_H

#include <stdint.h>

#define KV_FIELD(name, value) ((((uint32_t)(value)) << name##_SHIFT) & name##_MASK)
#define KV_GET(name, word) ((((uint32_t)(word)) & name##_MASK) >> name##_SHIFT)

/* GLOBAL */
#define KV_ID                    0x000u
#define KV_ID_VALUE              0x4B560100u
#define KV_ID_PART_SHIFT         16
#define KV_ID_PART_MASK          0xFFFF0000u
#define KV_ID_MAJOR_SHIFT        8
#define KV_ID_MAJOR_MASK         0x0000FF00u
#define KV_ID_MINOR_SHIFT        0
#define KV_ID_MINOR_MASK         0x000000FFu

#define KV_COMMIT                0x004u
#define KV_COMMIT_STREAM_SHIFT   0
#define KV_COMMIT_STREAM_MASK    0x0000000Fu
#define KV_COMMIT_SOURCE_SHIFT   8
#define KV_COMMIT_SOURCE_MASK    0x00000300u

#define KV_ABORT                 0x008u
#define KV_ABORT_STREAM_SHIFT    0
#define KV_ABORT_STREAM_MASK     0x0000000Fu

#define KV_IRQ_STATUS            0x010u
#define KV_IRQ_ENABLE            0x014u
#define KV_IRQ_DONE(n)           (1u << (n))
#define KV_IRQ_DROPPED(n)        (1u << (4u + (n)))
#define KV_IRQ_IMU_GAP           (1u << 8)
#define KV_IRQ_GIVEUP            (1u << 9)
#define KV_IRQ_ALL               0x000003FFu

#define KV_GAP_COUNT             0x020u
#define KV_EARLY_COUNT           0x024u
#define KV_GIVEUP_COUNT          0x028u
#define KV_SPAN_COUNT            0x02Cu

/* IMU, not banked */
#define KV_IMU_BIAS_X            0x100u
#define KV_IMU_BIAS_Y            0x104u
#define KV_IMU_BIAS_Z            0x108u
#define KV_IMU_GROUP_DELAY       0x10Cu
#define KV_IMU_GAP_LIMIT         0x110u
#define KV_IMU_TICK_SCALE        0x114u
#define KV_IMU_GIVEUP_LIMIT      0x118u
#define KV_IMU_GIVEUP_LIMIT_MASK 0x00FFFFFFu
#define KV_IMU_MOUNT(s, k)       (0x120u + 0x40u * (s) + 4u * (k))
#define KV_IMU_MOUNT_MASK        0x0003FFFFu
#define KV_IMU_MOUNT_ONE         0x00010000u

/* SOURCE BANKS, register address is block plus register offset */
#define KV_SRC(s)                (0x200u + 0x40u * (s))
#define KV_SRC_ACTIVE(s)         (0x280u + 0x40u * (s))

#define KV_SRC_BASE_L            0x00u
#define KV_SRC_BASE_H            0x04u
#define KV_SRC_STRIDE            0x08u
#define KV_SRC_SIZE              0x0Cu
#define KV_SRC_LAYOUT            0x10u
#define KV_SRC_CHROMA            0x14u
#define KV_SRC_LINE_TIME         0x18u
#define KV_SRC_EXPOSURE          0x1Cu
#define KV_SRC_FX                0x20u
#define KV_SRC_FY                0x24u
#define KV_SRC_CX                0x28u
#define KV_SRC_CY                0x2Cu
#define KV_SRC_GEN               0x30u /* active view only */

#define KV_SRC_BASE_H_MASK       0x000000FFu
#define KV_SRC_SIZE_WIDTH_SHIFT  0
#define KV_SRC_SIZE_WIDTH_MASK   0x00003FFFu
#define KV_SRC_SIZE_HEIGHT_SHIFT 16
#define KV_SRC_SIZE_HEIGHT_MASK  0x1FFF0000u
#define KV_SRC_LAYOUT_PITCH_SHIFT 0
#define KV_SRC_LAYOUT_PITCH_MASK 0x0000FFFFu
#define KV_SRC_LAYOUT_RING_SHIFT 16
#define KV_SRC_LAYOUT_RING_MASK  0x00070000u
#define KV_SRC_LAYOUT_FORMAT_SHIFT 24
#define KV_SRC_LAYOUT_FORMAT_MASK 0x01000000u
#define KV_SRC_GEN_MASK          0x000000FFu
#define KV_SRC_LENS_X            0x34u
#define KV_SRC_LENS_Y            0x38u
#define KV_SRC_LENS_PAD          0x3Cu
#define KV_SRC_LENS_SCALE_SHIFT  0
#define KV_SRC_LENS_SCALE_MASK   0x00FFFFFFu
#define KV_SRC_LENS_EN_SHIFT     31
#define KV_SRC_LENS_EN_MASK      0x80000000u
#define KV_SRC_LENS_PAD_ROWS_SHIFT 0
#define KV_SRC_LENS_PAD_ROWS_MASK 0x000007FFu
#define KV_SRC_LENS_BANK_SHIFT   16
#define KV_SRC_LENS_BANK_MASK    0x00030000u

/* LENS TABLES, not banked, register address is window plus register offset */
#define KV_LENS(s)               (0x300u + 0x20u * (s))

#define KV_LENS_INDEX            0x00u
#define KV_LENS_DATA             0x04u
#define KV_LENS_STATUS           0x08u
#define KV_LENS_STRETCH_X        0x0Cu
#define KV_LENS_STRETCH_Y        0x10u

#define KV_LENS_WORDS            561u /* 33 x 17 grid points, word 33 b + a */
#define KV_LENS_INDEX_SHIFT      0
#define KV_LENS_INDEX_MASK       0x000003FFu
#define KV_LENS_DATA_DX_SHIFT    0
#define KV_LENS_DATA_DX_MASK     0x0000FFFFu
#define KV_LENS_DATA_DY_SHIFT    16
#define KV_LENS_DATA_DY_MASK     0xFFFF0000u
#define KV_LENS_STATUS_READY     (1u << 0)
#define KV_LENS_STATUS_WRITTEN   (1u << 1)
#define KV_LENS_STATUS_COMPLETE  (1u << 2)
#define KV_LENS_STATUS_SHADOW_SHIFT 4
#define KV_LENS_STATUS_SHADOW_MASK 0x00000030u
#define KV_LENS_STATUS_PENDING_SHIFT 8
#define KV_LENS_STATUS_PENDING_MASK 0x00000300u
#define KV_LENS_STATUS_PENDING_VALID (1u << 10)
#define KV_LENS_STATUS_ACTIVE_SHIFT 12
#define KV_LENS_STATUS_ACTIVE_MASK 0x00003000u
#define KV_LENS_STATUS_HELD_SHIFT 16
#define KV_LENS_STATUS_HELD_MASK 0x00070000u
#define KV_LENS_STRETCH_LOW_SHIFT 0   /* kxx in STRETCH_X, kyx in STRETCH_Y */
#define KV_LENS_STRETCH_LOW_MASK 0x0000FFFFu
#define KV_LENS_STRETCH_HIGH_SHIFT 16 /* kxy in STRETCH_X, kyy in STRETCH_Y */
#define KV_LENS_STRETCH_HIGH_MASK 0xFFFF0000u

#define KV_FMT_NV12              0u
#define KV_FMT_P010              1u

/* STREAM BANKS */
#define KV_STM(n)                (0x400u + 0x80u * (n))
#define KV_STM_ACTIVE(n)         (0x600u + 0x80u * (n))

#define KV_STM_CTRL              0x00u
#define KV_STM_OUT_SIZE          0x04u
#define KV_STM_CROP_X            0x08u
#define KV_STM_CROP_Y            0x0Cu
#define KV_STM_SCALE_X           0x10u
#define KV_STM_SCALE_Y           0x14u
#define KV_STM_MARGIN            0x18u
#define KV_STM_SCHED             0x1Cu
#define KV_STM_CACHE             0x20u
#define KV_STM_RD_WIN_LO_L       0x24u
#define KV_STM_RD_WIN_LO_H       0x28u
#define KV_STM_RD_WIN_HI_L       0x2Cu
#define KV_STM_RD_WIN_HI_H       0x30u
#define KV_STM_WR_WIN_LO_L       0x34u
#define KV_STM_WR_WIN_LO_H       0x38u
#define KV_STM_WR_WIN_HI_L       0x3Cu
#define KV_STM_WR_WIN_HI_H       0x40u
#define KV_STM_DST_BASE_L        0x44u
#define KV_STM_DST_BASE_H        0x48u
#define KV_STM_DST_STRIDE        0x4Cu
#define KV_STM_DST_LAYOUT        0x50u
#define KV_STM_DST_CHROMA        0x54u
#define KV_STM_TRIG_ROWS         0x58u
#define KV_STM_LEAD              0x5Cu
#define KV_STM_PROD_TIMEOUT      0x60u
#define KV_STM_RD_TIMEOUT        0x64u
#define KV_STM_SMOOTH(j)         (0x68u + 4u * (j))

#define KV_STM_CTRL_ENABLE_SHIFT 0
#define KV_STM_CTRL_ENABLE_MASK  0x00000001u
#define KV_STM_CTRL_SOURCE_SHIFT 4
#define KV_STM_CTRL_SOURCE_MASK  0x00000010u
#define KV_STM_CTRL_EIS_SHIFT    8
#define KV_STM_CTRL_EIS_MASK     0x00000100u
#define KV_STM_CTRL_RS_SHIFT     9
#define KV_STM_CTRL_RS_MASK      0x00000200u
#define KV_STM_CTRL_HORIZON_SHIFT 10
#define KV_STM_CTRL_HORIZON_MASK 0x00000400u
#define KV_STM_CTRL_INTERP_SHIFT 12
#define KV_STM_CTRL_INTERP_MASK  0x00001000u
#define KV_STM_CTRL_CLASS_SHIFT  13
#define KV_STM_CTRL_CLASS_MASK   0x00002000u
#define KV_STM_CTRL_TRIGGER_SHIFT 14
#define KV_STM_CTRL_TRIGGER_MASK 0x00004000u

#define KV_STM_OUT_SIZE_W_SHIFT  0
#define KV_STM_OUT_SIZE_W_MASK   0x00001FFFu
#define KV_STM_OUT_SIZE_H_SHIFT  16
#define KV_STM_OUT_SIZE_H_MASK   0x1FFF0000u
#define KV_STM_CROP_MASK         0x00FFFFFFu /* signed, 8 fraction bits */
#define KV_STM_SCALE_MASK        0x0003FFFFu /* unsigned Q2.16 */
#define KV_STM_MARGIN_X_SHIFT    0
#define KV_STM_MARGIN_X_MASK     0x0000FFFFu
#define KV_STM_MARGIN_Y_SHIFT    16
#define KV_STM_MARGIN_Y_MASK     0xFFFF0000u
#define KV_STM_SCHED_WEIGHT_SHIFT 0
#define KV_STM_SCHED_WEIGHT_MASK 0x000000FFu
#define KV_STM_SCHED_DEPTH_SHIFT 8
#define KV_STM_SCHED_DEPTH_MASK  0x00001F00u
#define KV_STM_SCHED_PERIOD_SHIFT 16
#define KV_STM_SCHED_PERIOD_MASK 0xFFFF0000u
#define KV_STM_CACHE_WAYS_SHIFT  0
#define KV_STM_CACHE_WAYS_MASK   0x000000FFu
#define KV_STM_CACHE_QUOTA_SHIFT 8
#define KV_STM_CACHE_QUOTA_MASK  0x0000FF00u
#define KV_STM_CACHE_RESERVE_SHIFT 16
#define KV_STM_CACHE_RESERVE_MASK 0x00FF0000u
#define KV_STM_ADDR_H_MASK       0x000000FFu /* bits 39:32 of an address */
#define KV_STM_DST_LAYOUT_PITCH_SHIFT 0
#define KV_STM_DST_LAYOUT_PITCH_MASK 0x0000FFFFu
#define KV_STM_DST_LAYOUT_COUNT_SHIFT 16
#define KV_STM_DST_LAYOUT_COUNT_MASK 0x00070000u
#define KV_STM_TRIG_ROWS_MASK    0x00001FFFu
#define KV_STM_TIMEOUT_MASK      0x00FFFFFFu
#define KV_STM_SMOOTH_EVEN_SHIFT 0
#define KV_STM_SMOOTH_EVEN_MASK  0x0000FFFFu
#define KV_STM_SMOOTH_ODD_SHIFT  16
#define KV_STM_SMOOTH_ODD_MASK   0xFFFF0000u

#define KV_INTERP_BILINEAR       0u
#define KV_INTERP_BICUBIC        1u
#define KV_CLASS_BULK            0u
#define KV_CLASS_PREVIEW         1u
#define KV_TRIG_SOF              0u
#define KV_TRIG_EXT              1u

/* LATE LATCH, part of the stream bank, register address is block plus register offset */
#define KV_STM_LL(n)             (0x900u + 0x20u * (n))
#define KV_STM_LL_ACTIVE(n)      (0x980u + 0x20u * (n))

#define KV_STM_LL_CTRL           0x00u
#define KV_STM_LL_OFFSET         0x04u
#define KV_STM_LL_STEP           0x08u
#define KV_STM_LL_LEAD           0x0Cu
#define KV_STM_LL_SPAN           0x10u
#define KV_STM_LL_BUDGET         0x14u

#define KV_STM_LL_CTRL_ENABLE_SHIFT 0
#define KV_STM_LL_CTRL_ENABLE_MASK 0x00000001u
#define KV_STM_LL_STEP_MASK      0x00FFFFFFu /* ticks per vertex row */
#define KV_STM_LL_SPAN_MASK      0x00FFFFFFu /* ticks */
#define KV_STM_LL_BUDGET_MASK    0x0000FFFFu /* radians, 20 fraction bits */

/* STREAM STATUS */
#define KV_STM_STATUS_BLOCK(n)   (0x800u + 0x20u * (n))

#define KV_STM_STATUS            0x00u
#define KV_STM_FRAMES_DONE       0x04u
#define KV_STM_FRAMES_DROPPED    0x08u
#define KV_STM_FRAMES_SKIPPED    0x0Cu
#define KV_STM_CLAMP_COUNT       0x10u
#define KV_STM_BUDGET_COUNT      0x14u

#define KV_STM_STATUS_STATE_SHIFT 0
#define KV_STM_STATUS_STATE_MASK 0x00000003u
#define KV_STM_STATUS_ERROR_SHIFT 8
#define KV_STM_STATUS_ERROR_MASK 0x00000F00u

#define KV_STATE_IDLE            0u
#define KV_STATE_WAITING         1u
#define KV_STATE_RUNNING         2u
#define KV_STATE_DRAINING        3u

#define KV_ERR_NONE              0u
#define KV_ERR_CONFIG            1u
#define KV_ERR_RD_RESP           2u
#define KV_ERR_RD_TIMEOUT        3u
#define KV_ERR_RD_FIREWALL       4u
#define KV_ERR_WR_RESP           5u
#define KV_ERR_WR_FIREWALL       6u
#define KV_ERR_PROD_TIMEOUT      7u
#define KV_ERR_OVERRUN           8u
#define KV_ERR_EXEC_MISS         9u
#define KV_ERR_ABORT             10u
#define KV_ERR_FOOTPRINT         11u

/* FIRMWARE EXAMPLE, 120 Hz viewfinder on source 0 */
#define KV_EXAMPLE_VIEWFINDER    1u
#define KV_EXAMPLE_RECORDING     2u
#define KV_EXAMPLE_INBETWEEN     3u

#define KV_EXAMPLE_CTRL(class_, trigger)                                                     \
  (KV_FIELD(KV_STM_CTRL_ENABLE, 1) | KV_FIELD(KV_STM_CTRL_SOURCE, 0) |                      \
   KV_FIELD(KV_STM_CTRL_EIS, 1) | KV_FIELD(KV_STM_CTRL_RS, 1) |                             \
   KV_FIELD(KV_STM_CTRL_INTERP, KV_INTERP_BICUBIC) | KV_FIELD(KV_STM_CTRL_CLASS, class_) | \
   KV_FIELD(KV_STM_CTRL_TRIGGER, trigger))
#define KV_EXAMPLE_CACHE(ways, quota, reserve)                                  \
  (KV_FIELD(KV_STM_CACHE_WAYS, ways) | KV_FIELD(KV_STM_CACHE_QUOTA, quota) | \
   KV_FIELD(KV_STM_CACHE_RESERVE, reserve))
#define KV_EXAMPLE_SCHED(weight, depth, period)                                  \
  (KV_FIELD(KV_STM_SCHED_WEIGHT, weight) | KV_FIELD(KV_STM_SCHED_DEPTH, depth) | \
   KV_FIELD(KV_STM_SCHED_PERIOD, period))

#define KV_EXAMPLE_VIEWFINDER_CTRL  KV_EXAMPLE_CTRL(KV_CLASS_PREVIEW, KV_TRIG_SOF)
#define KV_EXAMPLE_VIEWFINDER_SCHED KV_EXAMPLE_SCHED(64, 16, 1500)
#define KV_EXAMPLE_VIEWFINDER_CACHE KV_EXAMPLE_CACHE(0x0F, 112, 32)
#define KV_EXAMPLE_VIEWFINDER_LEAD  (406u * 2304u)
#define KV_EXAMPLE_VIEWFINDER_DST   0xA0000000u

#define KV_EXAMPLE_RECORDING_CTRL   KV_EXAMPLE_CTRL(KV_CLASS_BULK, KV_TRIG_SOF)
#define KV_EXAMPLE_RECORDING_SCHED  KV_EXAMPLE_SCHED(128, 1, 0)
#define KV_EXAMPLE_RECORDING_CACHE  KV_EXAMPLE_CACHE(0x80, 96, 16)
#define KV_EXAMPLE_RECORDING_LEAD   ((uint32_t)-360000)
#define KV_EXAMPLE_RECORDING_DST    0x90000000u

#define KV_EXAMPLE_INBETWEEN_CTRL   KV_EXAMPLE_CTRL(KV_CLASS_BULK, KV_TRIG_EXT)
#define KV_EXAMPLE_INBETWEEN_SCHED  KV_EXAMPLE_SCHED(64, 1, 0)
#define KV_EXAMPLE_INBETWEEN_CACHE  KV_EXAMPLE_CACHE(0x70, 64, 0)
#define KV_EXAMPLE_INBETWEEN_TRIG_ROWS KV_STM_TRIG_ROWS_MASK /* above every height */
#define KV_EXAMPLE_INBETWEEN_LEAD   ((uint32_t)-360000)
#define KV_EXAMPLE_INBETWEEN_DST    0xA2000000u

#define KV_EXAMPLE_COMMIT                                                                     \
  ((1u << KV_EXAMPLE_VIEWFINDER) | (1u << KV_EXAMPLE_RECORDING) | (1u << KV_EXAMPLE_INBETWEEN))
#define KV_EXAMPLE_IRQ_ENABLE                                                          \
  (KV_IRQ_DONE(KV_EXAMPLE_VIEWFINDER) | KV_IRQ_DONE(KV_EXAMPLE_RECORDING) |            \
   KV_IRQ_DONE(KV_EXAMPLE_INBETWEEN) | KV_IRQ_DROPPED(KV_EXAMPLE_VIEWFINDER) |         \
   KV_IRQ_DROPPED(KV_EXAMPLE_RECORDING) | KV_IRQ_DROPPED(KV_EXAMPLE_INBETWEEN))

#endif
