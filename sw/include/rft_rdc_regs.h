/* Rifted-RDC read channel: register map as software sees it */
#ifndef RFT_RDC_REGS_H
#define RFT_RDC_REGS_H

#include <stdint.h>

/* address split */
#define RFT_BLOCK_SHIFT 14u
#define RFT_TRACK_SHIFT 12u
#define RFT_BLOCK_GLOBAL 8u
#define RFT_LANE_BASE(lane) ((uint32_t)(lane) << RFT_BLOCK_SHIFT)
#define RFT_TRACK_BASE(lane, slot) \
  (RFT_LANE_BASE(lane) | ((uint32_t)(slot) << RFT_TRACK_SHIFT))
#define RFT_GLOBAL_BASE (RFT_BLOCK_GLOBAL << RFT_BLOCK_SHIFT)

/* per-track registers, offsets from RFT_TRACK_BASE */
#define RFT_TRK_CTRL 0x000u
#define RFT_TRK_BIT_PERIOD 0x004u
#define RFT_TRK_START_PHASE 0x008u
#define RFT_TRK_PHASE_STEP 0x00Cu
#define RFT_TRK_STATUS 0x010u
#define RFT_TRK_IRQ_STATUS 0x014u
#define RFT_TRK_IRQ_ENABLE 0x018u
#define RFT_FE_DC 0x020u
#define RFT_FE_ASYM 0x024u
#define RFT_FE_TA 0x028u
#define RFT_FE_DROPOUT 0x02Cu
#define RFT_AGC_CFG 0x030u
#define RFT_AGC_LOOP 0x034u
#define RFT_ITR_LOOP 0x038u
#define RFT_ITR_SLIP 0x03Cu
#define RFT_EQ_CFG 0x040u
#define RFT_DET_CFG 0x044u
#define RFT_DET_TARGET 0x048u
#define RFT_STAT_CFG 0x04Cu
#define RFT_SYNC_PATTERN 0x050u
#define RFT_SYNC_CFG 0x054u
#define RFT_RESYNC_PATTERN 0x058u
#define RFT_RESYNC_CFG 0x05Cu
#define RFT_SECTOR_CFG 0x060u
#define RFT_SECTOR_CFG2 0x064u
#define RFT_PRE_CFG 0x068u
#define RFT_WR_CFG 0x06Cu
#define RFT_WR_PERIOD 0x070u
#define RFT_TRK_LOOP_FREQ 0x074u
#define RFT_TRK_LOOP_GAIN 0x078u
#define RFT_PRE_SEARCH 0x07Cu
#define RFT_COUNT_BASE 0x080u
#define RFT_COUNT(event) (RFT_COUNT_BASE + 4u * (uint32_t)(event))
#define RFT_FIR_COEF_BASE 0x100u
#define RFT_FIR_COEF(tap) (RFT_FIR_COEF_BASE + 4u * (uint32_t)(tap))
#define RFT_DET_STAGE_P1 0x200u
#define RFT_DET_STAGE_P2 0x204u
#define RFT_DET_STAGE_ADD 0x208u
#define RFT_DET_STAGE_WEIGHT 0x20Cu
#define RFT_DET_STAGE_TB0 0x210u
#define RFT_DET_STAGE_TB1 0x214u
#define RFT_DET_COMMIT 0x218u
#define RFT_DET_CTX_BASE 0x300u
#define RFT_DET_CTX(ctx) (RFT_DET_CTX_BASE + 16u * (uint32_t)(ctx))
#define RFT_DET_TB_BASE 0x400u
#define RFT_DET_TB(branch) (RFT_DET_TB_BASE + 4u * (uint32_t)(branch))

/* TRK_CTRL */
#define RFT_CTRL_ENABLE (1u << 0)
#define RFT_CTRL_EUCLID (1u << 1)
#define RFT_CTRL_ADAPT_HOLD (1u << 2)
#define RFT_CTRL_DC_LOOP_EN (1u << 3)
#define RFT_CTRL_WRITE_EN (1u << 4)
#define RFT_CTRL_CTX_RESET (1u << 8)
#define RFT_CTRL_PHASE_LOAD (1u << 9)
#define RFT_CTRL_SECTOR_ARM (1u << 10)

/* TRK_BIT_PERIOD: samples per bit, 21 fractional bits */
#define RFT_PERIOD_FRAC 21u
#define RFT_PERIOD_MIN 0x2028F6u
#define RFT_PERIOD_MAX 0xA00000u

/* TRK_STATUS */
#define RFT_STATUS_ENABLED (1u << 0)
#define RFT_STATUS_POS_FOUND (1u << 1)
#define RFT_STATUS_FLYWHEEL (1u << 2)
#define RFT_STATUS_LOSS_OF_SYNC (1u << 3)
#define RFT_STATUS_IN_SECTOR (1u << 4)
#define RFT_STATUS_TA_ACTIVE (1u << 5)
#define RFT_STATUS_DROPOUT_ACTIVE (1u << 6)
#define RFT_STATUS_ACQUIRING (1u << 7)
#define RFT_STATUS_LOCKED (1u << 8)
#define RFT_STATUS_TONE_MISS (1u << 9)
#define RFT_STATUS_ROW(value) (((value) >> 16) & 0xFFFu)

/* event codes: TRK_IRQ_STATUS bit, TRK_IRQ_ENABLE bit and COUNT index */
enum rft_event {
  RFT_EVT_SAT = 0,
  RFT_EVT_TA = 1,
  RFT_EVT_DROPOUT = 2,
  RFT_EVT_FRAME_ERR = 3,
  RFT_EVT_SLIP = 4,
  RFT_EVT_SYNC_FOUND = 5,
  RFT_EVT_SYNC_MISS = 6,
  RFT_EVT_RESYNC_FOUND = 7,
  RFT_EVT_RESYNC_MISS = 8,
  RFT_EVT_LOSS_OF_SYNC = 9,
  RFT_EVT_PARITY_FAIL = 10,
  RFT_EVT_CORRECTED = 11,
  RFT_EVT_OVERFLOW = 12,
  RFT_EVT_LATE_DROP = 13,
  RFT_EVT_UNDERRUN = 14,
  RFT_EVT_SINGULAR = 15
};

/* COUNT: 8 bits, saturating */
#define RFT_COUNT_MAX 0xFFu

/* FE_DC */
#define RFT_FE_DC_OFS_INIT(code) ((uint32_t)(code) & 0xFFu)
#define RFT_FE_DC_SHIFT(shift) (((uint32_t)(shift) & 0xFu) << 8)
#define RFT_FE_DC_FAST_SHIFT(shift) (((uint32_t)(shift) & 0xFu) << 12)

/* FE_TA and FE_DROPOUT */
#define RFT_FE_TA_THRESH(level) ((uint32_t)(level) & 0xFFu)
#define RFT_FE_TA_RELEASE(level) (((uint32_t)(level) & 0xFFu) << 8)
#define RFT_FE_TA_SHIFT(shift) (((uint32_t)(shift) & 0xFu) << 16)
#define RFT_FE_DO_THRESH(level) ((uint32_t)(level) & 0xFFu)
#define RFT_FE_DO_COUNT(count) (((uint32_t)(count) & 0xFFu) << 8)
#define RFT_FE_ENV_SHIFT(shift) (((uint32_t)(shift) & 0xFu) << 16)

/* AGC_CFG */
#define RFT_AGC_FINE_GAIN(gain) ((uint32_t)(gain) & 0x3FFu)
#define RFT_AGC_VGA_CODE(code) (((uint32_t)(code) & 0xFFu) << 16)

/* DET_CFG and DET_TARGET */
#define RFT_DET_DELTA_SHIFT(shift) ((uint32_t)(shift) & 0xFu)
#define RFT_DET_EUCLID_WMANT(mant) (((uint32_t)(mant) & 0xFu) << 4)
#define RFT_DET_EUCLID_WSHIFT(shift) (((uint32_t)(shift) & 0xFu) << 8)
#define RFT_DET_TARGET_VALUE(t0, t1, t2)                                  \
  (((uint32_t)(t0) & 0xFFu) | (((uint32_t)(t1) & 0xFFu) << 8) | \
   (((uint32_t)(t2) & 0xFFu) << 16))

/* STAT_CFG. K is taken within 4 to 10, and TGT_MU below max(12, K + 4) as
   max(12, K + 4). */
#define RFT_STAT_CTX_EN (1u << 0)
#define RFT_STAT_TGT_EN (1u << 1)
#define RFT_STAT_K(shift) (((uint32_t)(shift) & 0xFu) << 4)
#define RFT_STAT_TGT_MU(shift) (((uint32_t)(shift) & 0xFu) << 8)
#define RFT_STAT_MIN_COUNT(count) (((uint32_t)(count) & 0x3Fu) << 12)
#define RFT_STAT_TGT_MU_MIN 10u
#define RFT_STAT_TGT_MU_OVER_K 4u

/* SYNC_CFG and RESYNC_CFG */
#define RFT_MARK_LEN(bits) ((uint32_t)(bits) & 0x3Fu)
#define RFT_MARK_TOL(bits) (((uint32_t)(bits) & 0x3Fu) << 8)
#define RFT_MARK_M(count) (((uint32_t)(count) & 0xFu) << 16)
#define RFT_MARK_WINDOW(bits) (((uint32_t)(bits) & 0xFFFu) << 20)

/* SECTOR_CFG and SECTOR_CFG2 */
#define RFT_SECTOR_CODEWORDS(count) ((uint32_t)(count) & 0xFFFu)
#define RFT_SECTOR_TRAIN_LEN(bits) (((uint32_t)(bits) & 0xFFFu) << 16)
#define RFT_SECTOR_MISS_LIMIT(count) ((uint32_t)(count) & 0xFu)

/* WR_CFG: precompensation table, preamble and postamble in units of 4 bits */
#define RFT_WR_PRECOMP(index, code) (((uint32_t)(code) & 0x7u) << (3u * (uint32_t)(index)))
#define RFT_WR_PRE_LEN(units) (((uint32_t)(units) & 0xFFu) << 16)
#define RFT_WR_POST_LEN(units) (((uint32_t)(units) & 0x3Fu) << 24)

/* WR_PERIOD: TRK_BIT_PERIOD format in frames, bits 7:0 not stored */
#define RFT_WR_PERIOD_ONE 0x200000u

/* TRK_LOOP_GAIN */
#define RFT_LOOP_FINE_GAIN(value) ((value) & 0x3FFu)
#define RFT_LOOP_VGA_CODE(value) (((value) >> 16) & 0xFFu)

/* Implemented bits and reset values of the registers that are plain storage
   for their unit */
#define RFT_AGC_LOOP_MASK 0xFFFFFFF3u
#define RFT_AGC_LOOP_RESET 0x00000000u
#define RFT_ITR_LOOP_MASK 0x3FF3FF01u
#define RFT_ITR_LOOP_RESET 0x00000000u
#define RFT_ITR_SLIP_MASK 0x0FFF000Fu
#define RFT_ITR_SLIP_RESET 0x00000000u
#define RFT_EQ_CFG_MASK 0x00000071u
#define RFT_EQ_CFG_RESET 0x00000000u
#define RFT_STAT_CFG_MASK 0x0003FFF3u
#define RFT_STAT_CFG_RESET 0x00000000u
#define RFT_PRE_CFG_MASK 0xFFFFFFF1u
#define RFT_PRE_CFG_RESET 0x00000000u
#define RFT_PRE_SEARCH_MASK 0x00000FFFu
#define RFT_PRE_SEARCH_RESET 0x00000000u
#define RFT_WR_CFG_MASK 0x3FFF0FFFu
#define RFT_WR_CFG_RESET 0x28400000u
#define RFT_WR_PERIOD_MASK 0x00FFFF00u
#define RFT_WR_PERIOD_RESET 0x00400000u
#define RFT_GLB_PPP_CFG_MASK 0x00010FFFu
#define RFT_GLB_PPP_CFG_RESET 0x00000000u
#define RFT_GLB_PPP_EVENT_MASK 0x0001FFFFu
#define RFT_GLB_PPP_EVENT_RESET 0x00000000u

/* detector store weight */
#define RFT_DET_WEIGHT(mant, shift) \
  (((uint32_t)(mant) & 0xFu) | (((uint32_t)(shift) & 0xFu) << 4))

/* global registers, offsets from RFT_GLOBAL_BASE */
#define RFT_GLB_ID 0x000u
#define RFT_GLB_CONFIG 0x004u
#define RFT_GLB_OUT_CFG 0x008u
#define RFT_GLB_IRQ_SUMMARY 0x00Cu
#define RFT_GLB_IRQ_STATUS 0x010u
#define RFT_GLB_IRQ_ENABLE 0x014u
#define RFT_GLB_OVERFLOW_COUNT 0x018u
#define RFT_GLB_PPP_CFG 0x020u
#define RFT_GLB_PPP_EVENT_BASE 0x040u
#define RFT_GLB_PPP_EVENT(index) (RFT_GLB_PPP_EVENT_BASE + 4u * (uint32_t)(index))
#define RFT_GLB_ID_VALUE 0x52444301u
#define RFT_GLB_NUM_PPP_EVENTS 8u

/* GLB_PPP_CFG and GLB_PPP_EVENT */
#define RFT_PPP_THRESHOLD(value) ((uint32_t)(value) & 0xFFu)
#define RFT_PPP_CORRECTED_REL(value) (((uint32_t)(value) & 0xFu) << 8)
#define RFT_PPP_ENABLE (1u << 16)
#define RFT_PPP_EVENT(mask, signs) \
  (((uint32_t)(mask) & 0xFFu) | (((uint32_t)(signs) & 0xFFu) << 8) | (1u << 16))

/* TUSER of the soft-bit stream */
#define RFT_TUSER_TRACK(tuser) ((tuser) & 0x1Fu)
#define RFT_TUSER_ROW(tuser) (((tuser) >> 5) & 0xFFFu)
#define RFT_TUSER_BEAT(tuser) (((tuser) >> 17) & 0x7u)
#define RFT_TUSER_ERASE(tuser) (((tuser) >> 20) & 0xFu)
#define RFT_TUSER_SYNC (1u << 24)
#define RFT_TUSER_RESYNC (1u << 25)
#define RFT_TUSER_PARITY(tuser) (((tuser) >> 26) & 0x3u)
#define RFT_TUSER_OVERFLOW (1u << 28)
#define RFT_TUSER_TIMEOUT (1u << 29)
#define RFT_TUSER_UNSYNC (1u << 30)

/* servo demodulator: block 9, the head in the track field */
#define RFT_BLOCK_SERVO 9u
#define RFT_SERVO_BASE(head) \
  ((RFT_BLOCK_SERVO << RFT_BLOCK_SHIFT) | ((uint32_t)(head) << RFT_TRACK_SHIFT))

/* servo registers, offsets from RFT_SERVO_BASE. The head field selects the
   head for a register of scope head and is ignored for one of scope block,
   which the four heads share. */
#define RFT_SRV_CTRL 0x000u       /* head */
#define RFT_SRV_PITCH_INIT 0x004u /* block */
#define RFT_SRV_DETECT 0x008u     /* block */
#define RFT_SRV_AMP_INIT 0x00Cu   /* block */
#define RFT_SRV_FRAME_CFG 0x010u  /* block */
#define RFT_SRV_PES_K 0x014u      /* head */
#define RFT_SRV_PES_R0 0x018u     /* head */
#define RFT_SRV_SYNC 0x01Cu       /* block */
#define RFT_SRV_STATUS 0x020u     /* head */
#define RFT_SRV_PITCH 0x024u      /* head */
#define RFT_SRV_LAST_LO 0x028u    /* block, last record of any head, bits 31:0 */
#define RFT_SRV_LAST_HI 0x02Cu    /* block, bits 63:32 of the record the last LAST_LO read gave */
#define RFT_SRV_LPOS_WORD 0x030u  /* head */
#define RFT_SRV_IRQ_STATUS 0x034u /* head */
#define RFT_SRV_IRQ_ENABLE 0x038u /* head */
#define RFT_SRV_COUNT_BASE 0x040u /* block, events of all four heads */
#define RFT_SRV_COUNT(event) (RFT_SRV_COUNT_BASE + 4u * (uint32_t)(event))

/* SRV_CTRL */
#define RFT_SRV_ENABLE (1u << 0)
#define RFT_SRV_REVERSE (1u << 1)

/* SRV_DETECT */
#define RFT_SRV_THR_FRAC(sixteenths) ((uint32_t)(sixteenths) & 0xFu)
#define RFT_SRV_AMP_DECAY(shift) (((uint32_t)(shift) & 0xFu) << 4)
#define RFT_SRV_DC_SHIFT(shift) (((uint32_t)(shift) & 0xFu) << 8)
#define RFT_SRV_THR_MIN(level) (((uint32_t)(level) & 0xFFFu) << 12)

/* SRV_FRAME_CFG */
#define RFT_SRV_LOSS_COUNT(frames) ((uint32_t)(frames) & 0xFu)
#define RFT_SRV_LPOS_THR(value) (((uint32_t)(value) & 0x3Fu) << 8)

/* SRV_STATUS */
#define RFT_SRV_STATUS_STATE(value) ((value) & 0x3u)
#define RFT_SRV_STATE_OFF 0u
#define RFT_SRV_STATE_SEARCH 1u
#define RFT_SRV_STATE_LOCK 2u
#define RFT_SRV_STATUS_D(value) (((value) >> 2) & 0x3u)
#define RFT_SRV_STATUS_REVERSE (1u << 4)
#define RFT_SRV_STATUS_AMPLITUDE(value) (((value) >> 16) & 0xFFFu)

/* SRV_PITCH: 7 fraction bits */
#define RFT_SRV_PITCH_FRAC 7u

/* SRV_LPOS_WORD */
#define RFT_SRV_LPOS_DATA(value) ((value) & 0x0FFFFFFFu)
#define RFT_SRV_LPOS_ERASED (1u << 28)
#define RFT_SRV_LPOS_VALID (1u << 29)

/* SRV_IRQ_STATUS and SRV_IRQ_ENABLE */
#define RFT_SRV_IRQ_LOSS (1u << 0)
#define RFT_SRV_IRQ_WORD (1u << 1)
#define RFT_SRV_IRQ_OVERFLOW (1u << 2)
#define RFT_SRV_IRQ_BAD (1u << 3)

/* servo events: SRV_COUNT index */
enum rft_srv_event {
  RFT_SRV_EVT_FRAME = 0,
  RFT_SRV_EVT_BAD = 1,
  RFT_SRV_EVT_LOSS = 2,
  RFT_SRV_EVT_WORD = 3,
  RFT_SRV_EVT_ERASED = 4,
  RFT_SRV_EVT_OVERFLOW = 5
};

/* SRV_COUNT: 16 bits, saturating */
#define RFT_SRV_COUNT_MAX 0xFFFFu

/* servo reset values */
#define RFT_SRV_PITCH_INIT_RESET 0x68u
#define RFT_SRV_THR_FRAC_RESET 0x6u
#define RFT_SRV_AMP_DECAY_RESET 0xCu
#define RFT_SRV_DC_SHIFT_RESET 0xAu
#define RFT_SRV_THR_MIN_RESET 0x30u
#define RFT_SRV_AMP_INIT_RESET 0x200u
#define RFT_SRV_LOSS_COUNT_RESET 0x4u
#define RFT_SRV_LPOS_THR_RESET 0xCu
#define RFT_SRV_PES_K_RESET 0xE245u
#define RFT_SRV_PES_R0_RESET 0x8000u
#define RFT_SRV_SYNC_RESET 0xE8u

/* servo record of the m_servo stream */
#define RFT_SRV_REC_HEAD(rec) ((uint32_t)((rec) >> 0) & 0x3u)
#define RFT_SRV_REC_FRAME(rec) ((uint32_t)((rec) >> 2) & 0xFFu)
#define RFT_SRV_REC_PES1(rec) ((int16_t)(uint16_t)((rec) >> 10))
#define RFT_SRV_REC_PES2(rec) ((int16_t)(uint16_t)((rec) >> 26))
#define RFT_SRV_REC_SPEED(rec) ((uint32_t)((rec) >> 42) & 0xFFFFu)
#define RFT_SRV_REC_PES1_VALID (1ull << 58)
#define RFT_SRV_REC_PES2_VALID (1ull << 59)
#define RFT_SRV_REC_LPOS_BIT (1ull << 60)
#define RFT_SRV_REC_LPOS_ERASED (1ull << 61)
#define RFT_SRV_REC_BAD (1ull << 62)
#define RFT_SRV_REC_LOCK (1ull << 63)

/* servo bits of the global registers */
#define RFT_GLB_CONFIG_SERVO (1u << 16)
#define RFT_GLB_SUMMARY_SERVO (1u << 9)

#endif
