#include <assert.h>
#include <stdint.h>
#include <stdio.h>

#include "kv_eis_regs.h"

/* OFFSETS, typed from the Registers section of the interface specification */
static_assert(KV_ID == 0x000, "ID");
static_assert(KV_COMMIT == 0x004, "COMMIT");
static_assert(KV_ABORT == 0x008, "ABORT");
static_assert(KV_IRQ_STATUS == 0x010, "IRQ_STATUS");
static_assert(KV_IRQ_ENABLE == 0x014, "IRQ_ENABLE");
static_assert(KV_GAP_COUNT == 0x020, "GAP_COUNT");
static_assert(KV_EARLY_COUNT == 0x024, "EARLY_COUNT");
static_assert(KV_GIVEUP_COUNT == 0x028, "GIVEUP_COUNT");
static_assert(KV_IMU_GIVEUP_LIMIT == 0x118, "IMU_GIVEUP_LIMIT");
static_assert(KV_IMU_MOUNT(0, 0) == 0x120, "IMU_MOUNT0_0");
static_assert(KV_IMU_MOUNT(1, 8) == 0x180, "IMU_MOUNT1_8");
static_assert(KV_SRC(1) + KV_SRC_CY == 0x26C, "source 1 SRC_CY");
static_assert(KV_SRC_ACTIVE(0) + KV_SRC_GEN == 0x2B0, "source 0 SRC_GEN");
static_assert(KV_SRC(1) + KV_SRC_LENS_PAD == 0x27C, "source 1 SRC_LENS_PAD");
static_assert(KV_LENS(1) + KV_LENS_STRETCH_Y == 0x330, "source 1 LENS_STRETCH_Y");
static_assert(KV_STM(3) + KV_STM_SMOOTH(3) == 0x5F4, "stream 3 STM_SMOOTH3");
static_assert(KV_STM_ACTIVE(1) + KV_STM_LEAD == 0x6DC, "stream 1 active STM_LEAD");
static_assert(KV_STM_STATUS_BLOCK(2) + KV_STM_FRAMES_DROPPED == 0x848, "stream 2 dropped");
static_assert(KV_STM_STATUS_BLOCK(3) + KV_STM_CLAMP_COUNT == 0x870, "stream 3 clamps");
static_assert(KV_SPAN_COUNT == 0x02C, "SPAN_COUNT");
static_assert(KV_STM_STATUS_BLOCK(1) + KV_STM_BUDGET_COUNT == 0x834, "stream 1 budget count");
static_assert(KV_STM_LL(2) + KV_STM_LL_BUDGET == 0x954, "stream 2 STM_LL_BUDGET");
static_assert(KV_STM_LL_ACTIVE(3) + KV_STM_LL_SPAN == 0x9F0, "stream 3 active STM_LL_SPAN");

struct reg_entry {
  const char *name;
  uint32_t header;
  uint32_t spec;
};

#define ENTRY(macro, value) {#macro, (macro), (value)}

static const struct reg_entry offsets[] = {
    ENTRY(KV_IMU_BIAS_X, 0x100),       ENTRY(KV_IMU_BIAS_Y, 0x104),
    ENTRY(KV_IMU_BIAS_Z, 0x108),       ENTRY(KV_IMU_GROUP_DELAY, 0x10C),
    ENTRY(KV_IMU_GAP_LIMIT, 0x110),    ENTRY(KV_IMU_TICK_SCALE, 0x114),
    ENTRY(KV_SRC_BASE_L, 0x00),        ENTRY(KV_SRC_BASE_H, 0x04),
    ENTRY(KV_SRC_STRIDE, 0x08),        ENTRY(KV_SRC_SIZE, 0x0C),
    ENTRY(KV_SRC_LAYOUT, 0x10),        ENTRY(KV_SRC_CHROMA, 0x14),
    ENTRY(KV_SRC_LINE_TIME, 0x18),     ENTRY(KV_SRC_EXPOSURE, 0x1C),
    ENTRY(KV_SRC_FX, 0x20),            ENTRY(KV_SRC_FY, 0x24),
    ENTRY(KV_SRC_CX, 0x28),            ENTRY(KV_SRC_CY, 0x2C),
    ENTRY(KV_SRC_LENS_X, 0x34),        ENTRY(KV_SRC_LENS_Y, 0x38),
    ENTRY(KV_SRC_LENS_PAD, 0x3C),      ENTRY(KV_LENS(0), 0x300),
    ENTRY(KV_LENS_INDEX, 0x00),        ENTRY(KV_LENS_DATA, 0x04),
    ENTRY(KV_LENS_STATUS, 0x08),       ENTRY(KV_LENS_STRETCH_X, 0x0C),
    ENTRY(KV_LENS_STRETCH_Y, 0x10),    ENTRY(KV_LENS_STATUS_PENDING_VALID, 0x400),
    ENTRY(KV_SRC_LENS_EN_MASK, 0x80000000u), ENTRY(KV_SRC_LENS_BANK_MASK, 0x00030000u),
    ENTRY(KV_LENS_STATUS_HELD_MASK, 0x00070000u),
    ENTRY(KV_STM_CTRL, 0x00),          ENTRY(KV_STM_OUT_SIZE, 0x04),
    ENTRY(KV_STM_CROP_X, 0x08),        ENTRY(KV_STM_CROP_Y, 0x0C),
    ENTRY(KV_STM_SCALE_X, 0x10),       ENTRY(KV_STM_SCALE_Y, 0x14),
    ENTRY(KV_STM_MARGIN, 0x18),        ENTRY(KV_STM_SCHED, 0x1C),
    ENTRY(KV_STM_CACHE, 0x20),         ENTRY(KV_STM_RD_WIN_LO_L, 0x24),
    ENTRY(KV_STM_RD_WIN_LO_H, 0x28),   ENTRY(KV_STM_RD_WIN_HI_L, 0x2C),
    ENTRY(KV_STM_RD_WIN_HI_H, 0x30),   ENTRY(KV_STM_WR_WIN_LO_L, 0x34),
    ENTRY(KV_STM_WR_WIN_LO_H, 0x38),   ENTRY(KV_STM_WR_WIN_HI_L, 0x3C),
    ENTRY(KV_STM_WR_WIN_HI_H, 0x40),   ENTRY(KV_STM_DST_BASE_L, 0x44),
    ENTRY(KV_STM_DST_BASE_H, 0x48),    ENTRY(KV_STM_DST_STRIDE, 0x4C),
    ENTRY(KV_STM_DST_LAYOUT, 0x50),    ENTRY(KV_STM_DST_CHROMA, 0x54),
    ENTRY(KV_STM_TRIG_ROWS, 0x58),     ENTRY(KV_STM_LEAD, 0x5C),
    ENTRY(KV_STM_PROD_TIMEOUT, 0x60),  ENTRY(KV_STM_RD_TIMEOUT, 0x64),
    ENTRY(KV_STM_SMOOTH(0), 0x68),     ENTRY(KV_STM_SMOOTH(1), 0x6C),
    ENTRY(KV_STM_SMOOTH(2), 0x70),     ENTRY(KV_STM_SMOOTH(3), 0x74),
    ENTRY(KV_STM_STATUS, 0x00),        ENTRY(KV_STM_FRAMES_DONE, 0x04),
    ENTRY(KV_STM_FRAMES_DROPPED, 0x08), ENTRY(KV_STM_FRAMES_SKIPPED, 0x0C),
    ENTRY(KV_STM_CLAMP_COUNT, 0x10),   ENTRY(KV_IRQ_DONE(2), 0x004),
    ENTRY(KV_IRQ_DROPPED(1), 0x020),   ENTRY(KV_IRQ_IMU_GAP, 0x100),
    ENTRY(KV_IRQ_GIVEUP, 0x200),
    ENTRY(KV_STM_BUDGET_COUNT, 0x14),  ENTRY(KV_STM_LL(0), 0x900),
    ENTRY(KV_STM_LL_ACTIVE(0), 0x980), ENTRY(KV_STM_LL_ACTIVE(1), 0x9A0),
    ENTRY(KV_STM_LL_CTRL, 0x00),       ENTRY(KV_STM_LL_OFFSET, 0x04),
    ENTRY(KV_STM_LL_STEP, 0x08),       ENTRY(KV_STM_LL_LEAD, 0x0C),
    ENTRY(KV_STM_LL_SPAN, 0x10),       ENTRY(KV_STM_LL_BUDGET, 0x14),
    ENTRY(KV_STM_LL_CTRL_ENABLE_MASK, 0x1), ENTRY(KV_STM_LL_STEP_MASK, 0x00FFFFFFu),
    ENTRY(KV_STM_LL_SPAN_MASK, 0x00FFFFFFu), ENTRY(KV_STM_LL_BUDGET_MASK, 0x0000FFFFu),
};

/* WORKED EXAMPLE, register values as the specification lists them */
static const struct reg_entry example[] = {
    ENTRY(KV_FIELD(KV_SRC_SIZE_WIDTH, 4608) | KV_FIELD(KV_SRC_SIZE_HEIGHT, 2592), 0x0A201200),
    ENTRY(KV_FIELD(KV_SRC_LAYOUT_PITCH, 9216) | KV_FIELD(KV_SRC_LAYOUT_RING, 3) |
              KV_FIELD(KV_SRC_LAYOUT_FORMAT, KV_FMT_P010),
          0x01032400),
    ENTRY(KV_FIELD(KV_STM_CTRL_ENABLE, 1) | KV_FIELD(KV_STM_CTRL_SOURCE, 0) |
              KV_FIELD(KV_STM_CTRL_EIS, 1) | KV_FIELD(KV_STM_CTRL_RS, 1) |
              KV_FIELD(KV_STM_CTRL_INTERP, KV_INTERP_BICUBIC) |
              KV_FIELD(KV_STM_CTRL_CLASS, KV_CLASS_PREVIEW) |
              KV_FIELD(KV_STM_CTRL_TRIGGER, KV_TRIG_SOF),
          0x00003301),
    ENTRY(KV_FIELD(KV_STM_CTRL_ENABLE, 1) | KV_FIELD(KV_STM_CTRL_EIS, 1) |
              KV_FIELD(KV_STM_CTRL_RS, 1) | KV_FIELD(KV_STM_CTRL_INTERP, KV_INTERP_BICUBIC) |
              KV_FIELD(KV_STM_CTRL_CLASS, KV_CLASS_BULK) |
              KV_FIELD(KV_STM_CTRL_TRIGGER, KV_TRIG_SOF),
          0x00001301),
    ENTRY(KV_FIELD(KV_STM_OUT_SIZE_W, 2048) | KV_FIELD(KV_STM_OUT_SIZE_H, 1536), 0x06000800),
    ENTRY(KV_FIELD(KV_STM_OUT_SIZE_W, 3840) | KV_FIELD(KV_STM_OUT_SIZE_H, 2160), 0x08700F00),
    ENTRY(KV_FIELD(KV_STM_MARGIN_X, 748) | KV_FIELD(KV_STM_MARGIN_Y, 129), 0x008102EC),
    ENTRY(KV_FIELD(KV_STM_SCHED_WEIGHT, 64) | KV_FIELD(KV_STM_SCHED_DEPTH, 16) |
              KV_FIELD(KV_STM_SCHED_PERIOD, 1500),
          0x05DC1040),
    ENTRY(KV_FIELD(KV_STM_SCHED_WEIGHT, 128) | KV_FIELD(KV_STM_SCHED_DEPTH, 1), 0x00000180),
    ENTRY(KV_FIELD(KV_STM_CACHE_WAYS, 0x0F) | KV_FIELD(KV_STM_CACHE_QUOTA, 112) |
              KV_FIELD(KV_STM_CACHE_RESERVE, 32),
          0x0020700F),
    ENTRY(KV_FIELD(KV_STM_CACHE_WAYS, 0x80) | KV_FIELD(KV_STM_CACHE_QUOTA, 96) |
              KV_FIELD(KV_STM_CACHE_RESERVE, 16),
          0x00106080),
    ENTRY(KV_FIELD(KV_STM_DST_LAYOUT_PITCH, 4096) | KV_FIELD(KV_STM_DST_LAYOUT_COUNT, 2),
          0x00021000),
    ENTRY(KV_FIELD(KV_STM_DST_LAYOUT_PITCH, 7680) | KV_FIELD(KV_STM_DST_LAYOUT_COUNT, 3),
          0x00031E00),
    ENTRY(KV_FIELD(KV_STM_SMOOTH_EVEN, 0xB333) | KV_FIELD(KV_STM_SMOOTH_ODD, 0xFFFF), 0xFFFFB333),
    ENTRY(KV_FIELD(KV_COMMIT_STREAM, 0xE) | KV_FIELD(KV_COMMIT_SOURCE, 0x1), 0x0000010E),
    ENTRY(KV_GET(KV_STM_STATUS_ERROR, 0x00000503), KV_ERR_WR_RESP),
    ENTRY(KV_GET(KV_STM_STATUS_STATE, 0x00000503), KV_STATE_DRAINING),
    ENTRY(KV_GET(KV_ID_PART, KV_ID_VALUE), 0x4B56),
};

/* FIRMWARE EXAMPLE, the 120 Hz stream words as the specification lists them */
static const struct reg_entry firmware[] = {
    ENTRY(KV_EXAMPLE_VIEWFINDER_CTRL, 0x00003301),
    ENTRY(KV_EXAMPLE_VIEWFINDER_SCHED, 0x05DC1040),
    ENTRY(KV_EXAMPLE_VIEWFINDER_CACHE, 0x0020700F),
    ENTRY(KV_EXAMPLE_VIEWFINDER_LEAD, 0x000E4600),
    ENTRY(KV_EXAMPLE_VIEWFINDER_DST, 0xA0000000),
    ENTRY(KV_EXAMPLE_RECORDING_CTRL, 0x00001301),
    ENTRY(KV_EXAMPLE_RECORDING_SCHED, 0x00000180),
    ENTRY(KV_EXAMPLE_RECORDING_CACHE, 0x00106080),
    ENTRY(KV_EXAMPLE_RECORDING_LEAD, 0xFFFA81C0),
    ENTRY(KV_EXAMPLE_RECORDING_DST, 0x90000000),
    ENTRY(KV_EXAMPLE_INBETWEEN_CTRL, 0x00005301),
    ENTRY(KV_EXAMPLE_INBETWEEN_SCHED, 0x00000140),
    ENTRY(KV_EXAMPLE_INBETWEEN_CACHE, 0x00004070),
    ENTRY(KV_EXAMPLE_INBETWEEN_TRIG_ROWS, 0x00001FFF),
    ENTRY(KV_EXAMPLE_INBETWEEN_LEAD, 0xFFFA81C0),
    ENTRY(KV_EXAMPLE_INBETWEEN_DST, 0xA2000000),
    ENTRY(KV_EXAMPLE_COMMIT, 0x0000000E),
    ENTRY(KV_EXAMPLE_IRQ_ENABLE, 0x000000EE),
    ENTRY(KV_STM(KV_EXAMPLE_INBETWEEN), 0x580),
};

/* Margin to crop, scale and margin registers by the integer rule of the example. */
static int check_margin(uint32_t src_w, uint32_t src_h, uint32_t out_w, uint32_t out_h,
                        uint32_t margin_percent, uint32_t scale_spec, uint32_t crop_x_spec,
                        uint32_t crop_y_spec, uint32_t margin_spec) {
  uint64_t num = (uint64_t)src_h * (100u - margin_percent) * 65536u;
  uint64_t den = 100u * (uint64_t)out_h;
  uint32_t scale = (uint32_t)((2u * num + den) / (2u * den));
  uint32_t crop_x = (uint32_t)(((uint64_t)src_w * 65536u - (uint64_t)scale * out_w) >> 9);
  uint32_t crop_y = (uint32_t)(((uint64_t)src_h * 65536u - (uint64_t)scale * out_h) >> 9);
  uint32_t margin = KV_FIELD(KV_STM_MARGIN_X, crop_x >> 8) | KV_FIELD(KV_STM_MARGIN_Y, crop_y >> 8);
  int failed = 0;
  if (scale != scale_spec || (scale & ~KV_STM_SCALE_MASK) != 0) failed++;
  if (crop_x != crop_x_spec || crop_y != crop_y_spec) failed++;
  if (margin != margin_spec) failed++;
  if (failed) {
    printf("margin %ux%u: scale 0x%X crop 0x%X 0x%X margin 0x%08X\n", out_w, out_h, scale, crop_x,
           crop_y, margin);
  }
  return failed;
}

int main(void) {
  unsigned passed = 0;
  unsigned failed = 0;
  for (size_t i = 0; i < sizeof offsets / sizeof offsets[0]; i++) {
    if (offsets[i].header == offsets[i].spec) {
      passed++;
    } else {
      failed++;
      printf("%s is 0x%X, expected 0x%X\n", offsets[i].name, offsets[i].header, offsets[i].spec);
    }
  }
  for (size_t i = 0; i < sizeof example / sizeof example[0]; i++) {
    if (example[i].header == example[i].spec) {
      passed++;
    } else {
      failed++;
      printf("%s is 0x%08X, expected 0x%08X\n", example[i].name, example[i].header,
             example[i].spec);
    }
  }
  for (size_t i = 0; i < sizeof firmware / sizeof firmware[0]; i++) {
    if (firmware[i].header == firmware[i].spec) {
      passed++;
    } else {
      failed++;
      printf("%s is 0x%08X, expected 0x%08X\n", firmware[i].name, firmware[i].header,
             firmware[i].spec);
    }
  }
  if (check_margin(4608, 2592, 2048, 1536, 10, 0x184CD, 0x2ECCC, 0x8199, 0x008102EC)) {
    failed++;
  } else {
    passed++;
  }
  if (check_margin(4608, 2592, 3840, 2160, 10, 0x1147B, 0xE665, 0x8199, 0x008100E6)) {
    failed++;
  } else {
    passed++;
  }
  printf("regs_header: %u passed, %u failed\n", passed, failed);
  return (failed != 0 || passed == 0) ? 1 : 0;
}
