/* Gridley-GNSS register map, record layouts and command format */
#ifndef GRD_REGS_H
#define GRD_REGS_H

#include <stdint.h>

/* Build parameters */
#define GRD_LARGE_PORTS 4u
#define GRD_LARGE_CHANNELS 96u
#define GRD_LARGE_ENGINES 4u
#define GRD_LARGE_FFT_POINTS 8192u
#define GRD_SMALL_PORTS 2u
#define GRD_SMALL_CHANNELS 24u
#define GRD_SMALL_ENGINES 1u
#define GRD_SMALL_FFT_POINTS 2048u

/* Global */
#define GRD_ID 0x0000u
#define GRD_BUILD 0x0004u
#define GRD_SCRATCH 0x000Cu
#define GRD_IRQ_STATUS 0x0010u
#define GRD_IRQ_ENABLE 0x0014u
#define GRD_ENGINE_STALLS(e) (0x0020u + 4u * (e))

#define GRD_ID_VALUE 0x47524430u

#define GRD_BUILD_PORTS_SHIFT 0
#define GRD_BUILD_PORTS_MASK 0x0000000Fu
#define GRD_BUILD_CHANNELS_SHIFT 4
#define GRD_BUILD_CHANNELS_MASK 0x00000FF0u
#define GRD_BUILD_ENGINES_SHIFT 12
#define GRD_BUILD_ENGINES_MASK 0x0000F000u
#define GRD_BUILD_FFT_LOG2_SHIFT 16
#define GRD_BUILD_FFT_LOG2_MASK 0x000F0000u

/* Interrupt causes, in IRQ_STATUS and IRQ_ENABLE */
#define GRD_IRQ_DUMP_RING (1u << 0)
#define GRD_IRQ_MEAS_RING (1u << 1)
#define GRD_IRQ_ACQ_RING (1u << 2)
#define GRD_IRQ_TIC (1u << 3)
#define GRD_IRQ_ACQ_DONE (1u << 4)
#define GRD_IRQ_REACQ (1u << 5)
#define GRD_IRQ_OVERRUN (1u << 6)
#define GRD_IRQ_FIFO_OVERFLOW (1u << 7)
#define GRD_IRQ_CMD_REJECT (1u << 8)
#define GRD_IRQ_AXI_ERROR (1u << 9)
#define GRD_IRQ_CFG_ERROR (1u << 10)
#define GRD_IRQ_PORT_DOWN (1u << 11)
#define GRD_IRQ_TIME_MARK (1u << 12)
#define GRD_IRQ_FROZEN_WRITE (1u << 13)
#define GRD_IRQ_ARRAY_DOWN (1u << 14)
#define GRD_IRQ_ARRAY_LIMIT (1u << 15)
#define GRD_IRQ_ALL 0x0000FFFFu

/* Ports */
#define GRD_PORT_BASE(p) (0x0100u + 0x40u * (p))
#define GRD_PORT_CTRL(p) (GRD_PORT_BASE(p) + 0x00u)
#define GRD_BLANK_THR(p) (GRD_PORT_BASE(p) + 0x04u)
#define GRD_HIST_WINDOW(p) (GRD_PORT_BASE(p) + 0x08u)
#define GRD_PORT_STATUS(p) (GRD_PORT_BASE(p) + 0x0Cu)
#define GRD_DROP_COUNT(p) (GRD_PORT_BASE(p) + 0x10u)
#define GRD_BLANK_COUNT(p) (GRD_PORT_BASE(p) + 0x14u)
#define GRD_DC_EST(p) (GRD_PORT_BASE(p) + 0x18u)
#define GRD_HIST_SEQ(p) (GRD_PORT_BASE(p) + 0x1Cu)
#define GRD_DOWN_COUNT(p) (GRD_PORT_BASE(p) + 0x20u)
#define GRD_NOTCH_CFG(p, k) (GRD_PORT_BASE(p) + 0x24u + 8u * (k))
#define GRD_NOTCH_FREQ(p, k) (GRD_PORT_BASE(p) + 0x28u + 8u * (k))
#define GRD_NOTCHES 2u
#define GRD_HIST_BIN(p, k) (0x0200u + 0x40u * (p) + 4u * (k))
#define GRD_HIST_BINS 16u

#define GRD_PORT_CTRL_DC_EN (1u << 0)
#define GRD_PORT_CTRL_DC_SHIFT_SHIFT 4
#define GRD_PORT_CTRL_DC_SHIFT_MASK 0x000000F0u
#define GRD_PORT_CTRL_BLANK_EN (1u << 8)
#define GRD_BLANK_THR_MASK 0x0000FFFFu
#define GRD_HIST_WINDOW_MASK 0x00FFFFFFu
#define GRD_PORT_STATUS_UP (1u << 0)
#define GRD_PORT_STATUS_OVERFLOW (1u << 1)
#define GRD_PORT_STATUS_DISCONTINUITY (1u << 2)
#define GRD_PORT_STATUS_DRIFT (1u << 3)
#define GRD_DC_EST_I_SHIFT 0
#define GRD_DC_EST_I_MASK 0x0000FFFFu
#define GRD_DC_EST_Q_SHIFT 16
#define GRD_DC_EST_Q_MASK 0xFFFF0000u
#define GRD_DOWN_COUNT_MASK 0x0000FFFFu
#define GRD_NOTCH_CFG_EN (1u << 0)
#define GRD_NOTCH_CFG_RADIUS_SHIFT 4
#define GRD_NOTCH_CFG_RADIUS_MASK 0x000000F0u
#define GRD_NOTCH_CFG_RADIUS_MAX 12u
#define GRD_NOTCH_CFG_STEP_SHIFT 8
#define GRD_NOTCH_CFG_STEP_MASK 0x00001F00u
#define GRD_NOTCH_CFG_RESET 0x00001260u
/* Signed 2^-24 cycles per sample; writes are clamped to +-GRD_NOTCH_FREQ_MAX */
#define GRD_NOTCH_FREQ_MAX 7340032

/* Time base */
#define GRD_TB_NOW_LO 0x0300u
#define GRD_TB_NOW_HI 0x0304u
#define GRD_TB_CTRL 0x0308u
#define GRD_TB_STATUS 0x030Cu
#define GRD_TIC_PERIOD 0x0310u
#define GRD_TIC_NEXT_LO 0x0314u
#define GRD_TIC_NEXT_HI 0x0318u
#define GRD_TIC_COUNT 0x031Cu
#define GRD_PPS_NEXT_LO 0x0320u
#define GRD_PPS_NEXT_HI 0x0324u
#define GRD_PPS_WIDTH 0x0328u
#define GRD_MARK_LO 0x0330u
#define GRD_MARK_HI 0x0334u
#define GRD_MARK_COUNT 0x0338u

#define GRD_TB_CTRL_REF_PORT_SHIFT 0
#define GRD_TB_CTRL_REF_PORT_MASK 0x00000003u
#define GRD_TB_CTRL_TIC_EN (1u << 4)
#define GRD_TB_CTRL_PPS_EN (1u << 5)
#define GRD_TB_STATUS_ACTIVE_REF_SHIFT 0
#define GRD_TB_STATUS_ACTIVE_REF_MASK 0x00000003u
#define GRD_TB_STATUS_LIVE (1u << 2)
#define GRD_TIC_PERIOD_MASK 0x003FFFFFu
#define GRD_TIC_PERIOD_MIN 32736u
#define GRD_TIC_PERIOD_MAX 3273600u
#define GRD_PPS_WIDTH_MASK 0x00FFFFFFu
#define GRD_PPS_PERIOD 32736000u

/* Rings: 0 dumps, 1 measurements, 2 acquisition results, 3 commands */
#define GRD_RING_DUMP 0u
#define GRD_RING_MEAS 1u
#define GRD_RING_ACQ 2u
#define GRD_RING_CMD 3u
#define GRD_RING_BASE_ADDR(r) (0x0400u + 0x20u * (r))
#define GRD_RING_CTRL(r) (GRD_RING_BASE_ADDR(r) + 0x00u)
#define GRD_RING_BASE(r) (GRD_RING_BASE_ADDR(r) + 0x04u)
#define GRD_RING_WPTR(r) (GRD_RING_BASE_ADDR(r) + 0x08u)
#define GRD_RING_RPTR(r) (GRD_RING_BASE_ADDR(r) + 0x0Cu)
#define GRD_RING_THRESH(r) (GRD_RING_BASE_ADDR(r) + 0x10u)
#define GRD_RING_STATUS(r) (GRD_RING_BASE_ADDR(r) + 0x14u)
#define GRD_RING_DROPS(r) (GRD_RING_BASE_ADDR(r) + 0x18u)

#define GRD_RING_CTRL_ENABLE (1u << 0)
#define GRD_RING_CTRL_CLEAR (1u << 1)
#define GRD_RING_CTRL_SIZE_LOG2_SHIFT 8
#define GRD_RING_CTRL_SIZE_LOG2_MASK 0x00001F00u
#define GRD_RING_SIZE_LOG2_MIN 12u
#define GRD_RING_SIZE_LOG2_MAX 24u
#define GRD_RING_PTR_MASK 0x00FFFFFFu
#define GRD_RING_STATUS_ERROR (1u << 0)
#define GRD_RING_STATUS_FULL (1u << 1)
#define GRD_RING_STATUS_RESP_SHIFT 2
#define GRD_RING_STATUS_RESP_MASK 0x0000000Cu
#define GRD_RING_STATUS_IDLE (1u << 4)
#define GRD_RING_STATUS_WPTR_ERROR (1u << 5)

/* Commands */
#define GRD_CMD_DATA(i) (0x0500u + 4u * (i))
#define GRD_CMD_ISSUE 0x0540u
#define GRD_CMD_LAST 0x0544u
#define GRD_REJ_COUNT(reason) (0x0544u + 4u * (reason))
#define GRD_ACCEPT_COUNT 0x0560u

#define GRD_CMD_LAST_REASON_SHIFT 0
#define GRD_CMD_LAST_REASON_MASK 0x00000007u
#define GRD_CMD_LAST_CHANNEL_SHIFT 8
#define GRD_CMD_LAST_CHANNEL_MASK 0x00007F00u

/* Command rejection reasons */
#define GRD_REJ_NONE 0u
#define GRD_REJ_MISALIGNED 1u
#define GRD_REJ_LATE 2u
#define GRD_REJ_ORDER 3u
#define GRD_REJ_STOPPED 4u
#define GRD_REJ_FULL 5u
#define GRD_REJ_MALFORMED 6u

/* Commit */
#define GRD_COMMIT_ARM(i) (0x0600u + 4u * (i))
#define GRD_COMMIT_FROZEN(i) (0x0610u + 4u * (i))
#define GRD_FROZEN_WRITES 0x0620u

/* Code RAM window */
#define GRD_CODE_ADDR 0x0700u
#define GRD_CODE_DATA 0x0704u
#define GRD_CODE_ADDR_MASK 0x00007FFFu
#define GRD_CODE_SLOTS 64u
#define GRD_CODE_SLOT_CHIPS 16384u
#define GRD_CODE_SLOT_WORDS 512u
#define GRD_CODE_WORD(slot, chip) (GRD_CODE_SLOT_WORDS * (slot) + (chip) / 32u)

/* Loop profiles */
#define GRD_LOOP_PROFILES 8u
#define GRD_PROFILE_BASE(k) (0x0800u + 0x40u * (k))
#define GRD_PROFILE_KP1(k) (GRD_PROFILE_BASE(k) + 0x00u)
#define GRD_PROFILE_KP2(k) (GRD_PROFILE_BASE(k) + 0x04u)
#define GRD_PROFILE_KP3(k) (GRD_PROFILE_BASE(k) + 0x08u)
#define GRD_PROFILE_KF0(k) (GRD_PROFILE_BASE(k) + 0x0Cu)
#define GRD_PROFILE_KF1(k) (GRD_PROFILE_BASE(k) + 0x10u)
#define GRD_PROFILE_KF2(k) (GRD_PROFILE_BASE(k) + 0x14u)
#define GRD_PROFILE_KD1(k) (GRD_PROFILE_BASE(k) + 0x18u)
#define GRD_PROFILE_KD2(k) (GRD_PROFILE_BASE(k) + 0x1Cu)
#define GRD_PROFILE_KS1(k) (GRD_PROFILE_BASE(k) + 0x20u)
#define GRD_PROFILE_KS2(k) (GRD_PROFILE_BASE(k) + 0x24u)
#define GRD_PROFILE_LOOP_FLL(k) (GRD_PROFILE_BASE(k) + 0x28u)
#define GRD_PROFILE_LOOP_DE(k) (GRD_PROFILE_BASE(k) + 0x2Cu)
#define GRD_PROFILE_LOOP_SPACING(k) (GRD_PROFILE_BASE(k) + 0x30u)
#define GRD_PROFILE_LOOP_BJ(k) (GRD_PROFILE_BASE(k) + 0x34u)
#define GRD_PROFILE_SUPERVISOR(k, i) (GRD_PROFILE_BASE(k) + 0x38u + 4u * (i))

/* Gain word: signed mantissa and signed power of two (-16 to 15) */
#define GRD_GAIN_MANT_SHIFT 0
#define GRD_GAIN_MANT_MASK 0x0000FFFFu
#define GRD_GAIN_EXP_SHIFT 16
#define GRD_GAIN_EXP_MASK 0x001F0000u
#define GRD_GAIN(mant, exp) \
  ((((uint32_t)(mant)) & GRD_GAIN_MANT_MASK) | \
   ((((uint32_t)(exp)) << GRD_GAIN_EXP_SHIFT) & GRD_GAIN_EXP_MASK))

#define GRD_LOOP_FLL_THR_SHIFT 0
#define GRD_LOOP_FLL_THR_MASK 0x0000FFFFu
#define GRD_LOOP_FLL_COUNT_SHIFT 16
#define GRD_LOOP_FLL_COUNT_MASK 0x00FF0000u
#define GRD_LOOP_DE_ALPHA_SHIFT 0
#define GRD_LOOP_DE_ALPHA_MASK 0x0000FFFFu
#define GRD_LOOP_DE_BETA_SHIFT 16
#define GRD_LOOP_DE_BETA_MASK 0xFFFF0000u
#define GRD_LOOP_SPACING_NARROW_SHIFT 0
#define GRD_LOOP_SPACING_NARROW_MASK 0x000007FFu
#define GRD_LOOP_SPACING_STEP_LOG2_SHIFT 16
#define GRD_LOOP_SPACING_STEP_LOG2_MASK 0x00070000u
#define GRD_LOOP_BJ_THR_MASK 0x000000FFu

/* Lock status of channel c, read only */
#define GRD_LOCK_STATUS(c) (0x0C00u + 4u * (c))
#define GRD_LOCK_STATUS_LOOP0_MASK 0x0000FFFFu
#define GRD_LOCK_STATUS_RJ_SHIFT 21
#define GRD_LOCK_STATUS_RJ_MASK 0x01E00000u
#define GRD_LOCK_STATUS_LOSS (1u << 25)
#define GRD_LOCK_STATUS_FAIL (1u << 26)
#define GRD_LOCK_STATUS_REJUMP (1u << 27)
#define GRD_LOCK_STATUS_SYM_SYNC (1u << 28)
#define GRD_LOCK_STATUS_SLIP (1u << 29)

/* Symbol synchronization of channel c, read only */
#define GRD_LOCK_SYNC(c) (0x0E00u + 4u * (c))
#define GRD_LOCK_SYNC_BR_SHIFT 0
#define GRD_LOCK_SYNC_BR_MASK 0x00003FFFu
#define GRD_LOCK_SYNC_BIT_SYNC (1u << 14)
#define GRD_LOCK_SYNC_SYM_SYNC (1u << 15)
#define GRD_LOCK_SYNC_SO_SHIFT 16
#define GRD_LOCK_SYNC_SO_MASK 0x3FFF0000u
#define GRD_LOCK_SYNC_MF_SHIFT 30
#define GRD_LOCK_SYNC_MF_MASK 0xC0000000u

/* Acquisition */
#define GRD_ACQ_CTRL 0x0A00u
#define GRD_ACQ_CMD 0x0A04u
#define GRD_ACQ_STATUS 0x0A08u
#define GRD_ACQ_CODE 0x0A0Cu
#define GRD_ACQ_LEN 0x0A10u
#define GRD_ACQ_DOPPLER 0x0A14u
#define GRD_ACQ_COUNT 0x0A18u
#define GRD_ACQ_START_LO 0x0A1Cu
#define GRD_ACQ_START_HI 0x0A20u
#define GRD_ACQ_HANDOFF 0x0A24u
#define GRD_ACQ_MARGIN 0x0A28u
#define GRD_ACQ_CODE_RATE_LO 0x0A2Cu
#define GRD_ACQ_CODE_RATE_HI 0x0A30u
#define GRD_ACQ_AID 0x0A34u
#define GRD_ACQ_SCALE 0x0A38u
#define GRD_ACQ_SCALE_DATA 0x0A3Cu
#define GRD_ACQ_SCALE_CODE 0x0A40u
#define GRD_ACQ_REFUSED 0x0A48u
#define GRD_ACQ_REACQ_DROPS 0x0A4Cu
#define GRD_ACQ_CYCLES 0x0A50u
#define GRD_ACQ_RECORDS 0x0A54u

#define GRD_ACQ_CTRL_HANDOFF_EN (1u << 0)
#define GRD_ACQ_CTRL_REACQ_EN (1u << 1)
#define GRD_ACQ_CMD_GO (1u << 0)
#define GRD_ACQ_CMD_ABORT (1u << 1)
#define GRD_ACQ_CMD_FLUSH (1u << 2)
#define GRD_ACQ_STATUS_BUSY (1u << 0)
#define GRD_ACQ_STATUS_LAST_SHIFT 4
#define GRD_ACQ_STATUS_LAST_MASK 0x000000F0u
#define GRD_ACQ_STATUS_REFUSE_SHIFT 8
#define GRD_ACQ_STATUS_REFUSE_MASK 0x00000F00u
#define GRD_ACQ_STATUS_CACHE_VALID (1u << 12)
#define GRD_ACQ_STATUS_QUEUED_SHIFT 16
#define GRD_ACQ_STATUS_QUEUED_MASK 0x00070000u
#define GRD_ACQ_CODE_SLOT_SHIFT 0
#define GRD_ACQ_CODE_SLOT_MASK 0x0000003Fu
#define GRD_ACQ_CODE_PORT_SHIFT 8
#define GRD_ACQ_CODE_PORT_MASK 0x00000300u
#define GRD_ACQ_CODE_SPC_LOG2_SHIFT 12
#define GRD_ACQ_CODE_SPC_LOG2_MASK 0x00003000u
#define GRD_ACQ_CODE_BOC_RATIO_SHIFT 16
#define GRD_ACQ_CODE_BOC_RATIO_MASK 0x001F0000u
#define GRD_ACQ_CODE_BOC_COS (1u << 21)
#define GRD_ACQ_CODE_TAG_SHIFT 24
#define GRD_ACQ_CODE_TAG_MASK 0xFF000000u
#define GRD_ACQ_DOPPLER_MIN_SHIFT 0
#define GRD_ACQ_DOPPLER_MIN_MASK 0x000000FFu
#define GRD_ACQ_DOPPLER_BINS_SHIFT 8
#define GRD_ACQ_DOPPLER_BINS_MASK 0x0000FF00u
#define GRD_ACQ_DOPPLER_FINE_LOG2_SHIFT 16
#define GRD_ACQ_DOPPLER_FINE_LOG2_MASK 0x00030000u
#define GRD_ACQ_COUNT_COH_SHIFT 0
#define GRD_ACQ_COUNT_COH_MASK 0x0000000Fu
#define GRD_ACQ_COUNT_NONCOH_SHIFT 8
#define GRD_ACQ_COUNT_NONCOH_MASK 0x00003F00u
#define GRD_ACQ_HANDOFF_CH_SHIFT 0
#define GRD_ACQ_HANDOFF_CH_MASK 0x0000007Fu
#define GRD_ACQ_HANDOFF_THRESH_SHIFT 16
#define GRD_ACQ_HANDOFF_THRESH_MASK 0xFFFF0000u
#define GRD_ACQ_AID_CODE_SHIFT 0
#define GRD_ACQ_AID_CODE_MASK 0x0000FFFFu
#define GRD_ACQ_AID_SHIFT_SHIFT 16
#define GRD_ACQ_AID_SHIFT_MASK 0x000F0000u
#define GRD_ACQ_SCALE_QSHIFT_SHIFT 0
#define GRD_ACQ_SCALE_QSHIFT_MASK 0x0000000Fu
#define GRD_ACQ_SCALE_PROD_SHIFT_SHIFT 8
#define GRD_ACQ_SCALE_PROD_SHIFT_MASK 0x00001F00u
#define GRD_ACQ_SCALE_SIDE_THR_SHIFT 16
#define GRD_ACQ_SCALE_SIDE_THR_MASK 0x00FF0000u

/* Acquisition status codes, in ACQ_STATUS and the record */
#define GRD_ACQ_DONE 0u
#define GRD_ACQ_BUSY 1u
#define GRD_ACQ_PARAM 2u
#define GRD_ACQ_LONG 3u
#define GRD_ACQ_SPAN 4u
#define GRD_ACQ_PORT 5u
#define GRD_ACQ_LATE 6u
#define GRD_ACQ_ABORT 7u
#define GRD_ACQ_BOC 8u

/* Channel status */
#define GRD_CH_BASE(c) (0x1000u + 0x10u * (c))
#define GRD_CH_STATE(c) (GRD_CH_BASE(c) + 0x0u)
#define GRD_CH_EPOCH(c) (GRD_CH_BASE(c) + 0x4u)
#define GRD_CH_DUMPS(c) (GRD_CH_BASE(c) + 0x8u)
#define GRD_CH_BLOCK(c) (GRD_CH_BASE(c) + 0xCu)

#define GRD_CH_STATE_RUNNING (1u << 0)
#define GRD_CH_STATE_STOP_SHIFT 1
#define GRD_CH_STATE_STOP_MASK 0x0000000Eu
#define GRD_CH_STATE_ARMED (1u << 4)
#define GRD_CH_STATE_FROZEN (1u << 5)
#define GRD_CH_STATE_VERSION_SHIFT 6
#define GRD_CH_STATE_VERSION_MASK 0x000000C0u
#define GRD_CH_STATE_QUEUED_SHIFT 8
#define GRD_CH_STATE_QUEUED_MASK 0x00000300u
#define GRD_CH_STATE_OVERRUN (1u << 10)

/* Stop reasons */
#define GRD_STOP_NONE 0u
#define GRD_STOP_HOST 1u
#define GRD_STOP_OVERRUN 2u
#define GRD_STOP_PORT 3u
#define GRD_STOP_CONFIG 4u
#define GRD_STOP_LOCK 5u

/* Channel configuration shadow */
#define GRD_CFG_BASE(c) (0x2000u + 0x40u * (c))
#define GRD_CFG_MODE(c) (GRD_CFG_BASE(c) + 0x00u)
#define GRD_CFG_CODE(c) (GRD_CFG_BASE(c) + 0x04u)
#define GRD_CFG_LEN(c) (GRD_CFG_BASE(c) + 0x08u)
#define GRD_CFG_INT(c) (GRD_CFG_BASE(c) + 0x0Cu)
#define GRD_CFG_TAP(c, j) (GRD_CFG_BASE(c) + 0x10u + 4u * (j))
#define GRD_CFG_LOOP(c, i) (GRD_CFG_BASE(c) + 0x30u + 4u * (i))

#define GRD_CFG_MODE_TRACK_SHIFT 0
#define GRD_CFG_MODE_TRACK_MASK 0x00000003u
#define GRD_CFG_MODE_CTRL_SHIFT 2
#define GRD_CFG_MODE_CTRL_MASK 0x0000000Cu
#define GRD_CFG_MODE_BOC_RATIO_SHIFT 4
#define GRD_CFG_MODE_BOC_RATIO_MASK 0x000001F0u
#define GRD_CFG_MODE_BOC_COS (1u << 9)
#define GRD_CFG_MODE_SHIFT_SHIFT 10
#define GRD_CFG_MODE_SHIFT_MASK 0x00001C00u
#define GRD_CFG_MODE_PORT_SHIFT 13
#define GRD_CFG_MODE_PORT_MASK 0x00006000u
#define GRD_CFG_MODE_OVL_EN (1u << 15)
#define GRD_CFG_MODE_ALIGN_EN (1u << 16)

#define GRD_TRACK_CONV 0u
#define GRD_TRACK_DE 1u
#define GRD_TRACK_BJ 2u
#define GRD_CTRL_SCALAR 0u
#define GRD_CTRL_VECTOR 1u
#define GRD_CTRL_BLENDED 2u

#define GRD_CFG_CODE_SLOT_SHIFT 0
#define GRD_CFG_CODE_SLOT_MASK 0x0000003Fu
#define GRD_CFG_CODE_OVL_SLOT_SHIFT 8
#define GRD_CFG_CODE_OVL_SLOT_MASK 0x00003F00u
#define GRD_CFG_CODE_OVL_OFFSET_SHIFT 16
#define GRD_CFG_CODE_OVL_OFFSET_MASK 0x3FFF0000u
#define GRD_CFG_LEN_LEN_SHIFT 0
#define GRD_CFG_LEN_LEN_MASK 0x00007FFFu
#define GRD_CFG_LEN_OVL_LEN_SHIFT 16
#define GRD_CFG_LEN_OVL_LEN_MASK 0x7FFF0000u
#define GRD_CFG_INT_EPOCHS_SHIFT 0
#define GRD_CFG_INT_EPOCHS_MASK 0x000003FFu
#define GRD_CFG_INT_ALIGN_RES_SHIFT 16
#define GRD_CFG_INT_ALIGN_RES_MASK 0x3FFF0000u
#define GRD_CFG_TAP_CODE_OFS_SHIFT 0
#define GRD_CFG_TAP_CODE_OFS_MASK 0x00000FFFu
#define GRD_CFG_TAP_SC_OFS_SHIFT 16
#define GRD_CFG_TAP_SC_OFS_MASK 0x0FFF0000u

/* CFG_LOOP0 and CFG_LOOP1 */
#define GRD_CFG_LOOP0_PROFILE_SHIFT 0
#define GRD_CFG_LOOP0_PROFILE_MASK 0x00000007u
#define GRD_CFG_LOOP0_FLL_PULLIN (1u << 3)
#define GRD_CFG_LOOP0_NORM (1u << 4)
#define GRD_CFG_LOOP0_FOUR_POINT (1u << 5)
#define GRD_CFG_LOOP0_ADAPT (1u << 6)
#define GRD_CFG_LOOP0_CARR_ORDER3 (1u << 7)
#define GRD_CFG_LOOP0_CODE_ORDER2 (1u << 8)
#define GRD_CFG_LOOP0_DE_CORR (1u << 9)
#define GRD_CFG_LOOP1_AID_CODE_SHIFT 0
#define GRD_CFG_LOOP1_AID_CODE_MASK 0x0000FFFFu
#define GRD_CFG_LOOP1_AID_SHIFT_SHIFT 16
#define GRD_CFG_LOOP1_AID_SHIFT_MASK 0x000F0000u

/* CFG_LOOP2 and CFG_LOOP3 */
#define GRD_CFG_LOOP2_CN0_OFS_SHIFT 0
#define GRD_CFG_LOOP2_CN0_OFS_MASK 0x00000FFFu
#define GRD_CFG_LOOP2_BIT_LEN_SHIFT 12
#define GRD_CFG_LOOP2_BIT_LEN_MASK 0x0001F000u
#define GRD_CFG_LOOP2_BIT_COUNT_SHIFT 17
#define GRD_CFG_LOOP2_BIT_COUNT_MASK 0x007E0000u
#define GRD_CFG_LOOP2_LOSS_LIMIT_SHIFT 24
#define GRD_CFG_LOOP2_LOSS_LIMIT_MASK 0xFF000000u
#define GRD_CFG_LOOP3_FL_RATIO_SHIFT 0
#define GRD_CFG_LOOP3_FL_RATIO_MASK 0x000000FFu
#define GRD_CFG_LOOP3_SYM_COUNT_SHIFT 8
#define GRD_CFG_LOOP3_SYM_COUNT_MASK 0x0000FF00u

/* Array: control, status, snapshot and covariance */
#define GRD_ARRAY_CTRL 0x4000u
#define GRD_ARRAY_STATUS 0x4004u
#define GRD_ARRAY_FLAGS 0x4008u
#define GRD_ARRAY_DOWNS 0x400Cu
#define GRD_ARRAY_PAIR_ERRORS 0x4010u
#define GRD_ARRAY_REFUSED 0x4014u
#define GRD_ARRAY_ARM 0x4018u
#define GRD_ARRAY_SNAP_INDEX_LO 0x4020u
#define GRD_ARRAY_SNAP_INDEX_HI 0x4024u
#define GRD_ARRAY_SNAP_SEQ 0x4028u
#define GRD_ARRAY_SNAP_POWER 0x402Cu
#define GRD_ARRAY_SNAP_POWER_EXP 0x4030u
#define GRD_ARRAY_COV_WINDOW 0x4040u
#define GRD_ARRAY_COV_SEQ 0x4044u
#define GRD_ARRAY_COV_RE(i) (0x4080u + 8u * (i))
#define GRD_ARRAY_COV_IM(i) (0x4084u + 8u * (i))

#define GRD_ARRAY_CTRL_EN (1u << 0)
#define GRD_ARRAY_CTRL_PWR_SHIFT_SHIFT 4
#define GRD_ARRAY_CTRL_PWR_SHIFT_MASK 0x000000F0u
#define GRD_ARRAY_STATUS_UP (1u << 0)
#define GRD_ARRAY_STATUS_UNPAIRED (1u << 1)
#define GRD_ARRAY_STATUS_ARMED_SHIFT 8
#define GRD_ARRAY_STATUS_ARMED_MASK 0x00000F00u
#define GRD_ARRAY_FLAGS_WEIGHT_SAT(j) (1u << (j))
#define GRD_ARRAY_FLAGS_GAIN_LIMIT(j) (1u << (4u + (j)))
#define GRD_ARRAY_FLAGS_REFUSED (1u << 8)
#define GRD_ARRAY_FLAGS_PAIR_ERROR (1u << 9)
#define GRD_ARRAY_SNAP_POWER_EXP_MASK 0x0000001Fu
#define GRD_ARRAY_COV_WINDOW_MASK 0x0000FFFFu

/* Covariance pairs k <= l in row order: 10 in the large build, 3 in the small */
#define GRD_ARRAY_COV_PAIRS_LARGE 10u
#define GRD_ARRAY_COV_PAIRS_SMALL 3u

/* Beam j: shadow, gain and snapshot */
#define GRD_BEAM_W_SHADOW(j, k) (0x4100u + 0x40u * (j) + 4u * (k))
#define GRD_BEAM_CFG(j) (0x4110u + 0x40u * (j))
#define GRD_BEAM_GAIN_STATUS(j) (0x4114u + 0x40u * (j))
#define GRD_BEAM_SNAP_GAIN(j) (0x4118u + 0x40u * (j))
#define GRD_BEAM_SNAP_W(j, k) (0x4120u + 0x40u * (j) + 4u * (k))

/* Weight word: signed wr in [15:0] and wi in [31:16], 14 fraction bits */
#define GRD_BEAM_WEIGHT_ONE 0x4000u
#define GRD_BEAM_WEIGHT(re, im) (((uint32_t)(uint16_t)(im) << 16) | (uint16_t)(re))

#define GRD_BEAM_CFG_MODE_SHIFT 0
#define GRD_BEAM_CFG_MODE_MASK 0x00000003u
#define GRD_BEAM_CFG_KEEP (1u << 2)
#define GRD_BEAM_CFG_REF_SHIFT 4
#define GRD_BEAM_CFG_REF_MASK 0x00000030u
#define GRD_BEAM_CFG_STEP_SHIFT 8
#define GRD_BEAM_CFG_STEP_MASK 0x00000F00u
#define GRD_BEAM_CFG_GAIN_AUTO (1u << 12)
#define GRD_BEAM_CFG_GAIN_SHIFT 16
#define GRD_BEAM_CFG_GAIN_MASK 0x001F0000u
#define GRD_BEAM_GAIN_STATUS_GAIN_MASK 0x0000001Fu
#define GRD_BEAM_GAIN_STATUS_CHANGES_SHIFT 16
#define GRD_BEAM_GAIN_STATUS_CHANGES_MASK 0xFFFF0000u

/* Beam modes */
#define GRD_BEAM_FIXED 0u
#define GRD_BEAM_ADAPTIVE 1u
#define GRD_BEAM_FROZEN 2u

/* Gain exponent range, and the largest stable step of the delayed update */
#define GRD_BEAM_GAIN_MIN (-8)
#define GRD_BEAM_GAIN_MAX 12
#define GRD_BEAM_STEP_MIN 1u

/* Command, 16 little-endian words in CMD_DATA and in the command ring */
#define GRD_CMD_WORDS 16u
#define GRD_CMD_BYTES 64u
#define GRD_CMD_W0_OP_SHIFT 0
#define GRD_CMD_W0_OP_MASK 0x0000000Fu
#define GRD_CMD_W0_CHANNEL_SHIFT 8
#define GRD_CMD_W0_CHANNEL_MASK 0x00007F00u
#define GRD_CMD_W0_CARR_STEP_EN (1u << 16)
#define GRD_CMD_W0_CODE_STEP_EN (1u << 17)
#define GRD_CMD_W0_SC_STEP_EN (1u << 18)
#define GRD_CMD_W0_SC_RATE_EN (1u << 19)

#define GRD_OP_START 1u
#define GRD_OP_RATE 2u
#define GRD_OP_STOP 3u

/* Word index of each field; 48-bit fields take the low word and bits
   [15:0] of the next */
#define GRD_CMD_W_CONTROL 0u
#define GRD_CMD_W_TARGET 2u
#define GRD_CMD_W_CARR_RATE 4u
#define GRD_CMD_W_CODE_RATE 6u
#define GRD_CMD_W_SC_RATE 8u
#define GRD_CMD_W_CARR_PHASE 10u
#define GRD_CMD_W_CODE_PHASE 12u
#define GRD_CMD_W_SC_PHASE 14u

typedef struct {
  uint32_t control;
  uint32_t reserved;
  uint64_t target;
  uint64_t carr_rate;  /* signed, low 48 bits */
  uint64_t code_rate;  /* low 48 bits, below 2^47 */
  uint64_t sc_rate;    /* low 48 bits */
  uint64_t carr_phase; /* START: fraction; RATE: signed step, low 48 bits */
  uint64_t code_phase; /* START: chip * 2^48 + fraction; RATE: signed step */
  uint64_t sc_phase;   /* START: count * 2^48 + fraction; RATE: signed step */
} grd_cmd_t;

/* Records, written as 128-bit beats, beat 0 at the lowest address */
#define GRD_DUMP_RECORD_BYTES 256u
#define GRD_MEAS_RECORD_BYTES 64u
#define GRD_ACQ_RECORD_BYTES 64u
#define GRD_MEAS_CLOSING_CHANNEL 127u

/* Dump record, as 64 little-endian words */
#define GRD_DUMP_W_INDEX_LO 0u
#define GRD_DUMP_W_INDEX_HI 1u
#define GRD_DUMP_W_EPOCH 2u
#define GRD_DUMP_W_HEADER 3u
#define GRD_DUMP_W_TAP_I(j) (4u + 2u * (j))
#define GRD_DUMP_W_TAP_Q(j) (5u + 2u * (j))
#define GRD_DUMP_W_CODE_PHASE_LO 20u
#define GRD_DUMP_W_CODE_PHASE_HI 21u
#define GRD_DUMP_W_CARR_FRAC_LO 22u
#define GRD_DUMP_W_CARR_FRAC_HI 23u /* [15:0] fraction, [31:16] sub-chips */
#define GRD_DUMP_W_CARR_CYCLES 24u
#define GRD_DUMP_W_OVL_SC_FRAC 25u /* [13:0] overlay, [31:16] sc fraction */
#define GRD_DUMP_W_SC_FRAC_HI 26u
#define GRD_DUMP_W_LOOP0 27u
#define GRD_DUMP_W_CARR_RATE_LO 28u
#define GRD_DUMP_W_RATES_MID 29u /* [15:0] carrier, [31:16] code rate */
#define GRD_DUMP_W_CODE_RATE_HI 30u
#define GRD_DUMP_W_LOOP1 31u

/* Fields of the header word (word 3, beat 0 bits [127:96]) */
#define GRD_DUMP_HDR_CHANNEL_SHIFT 0
#define GRD_DUMP_HDR_CHANNEL_MASK 0x0000007Fu
#define GRD_DUMP_HDR_FLAGS_SHIFT 8
#define GRD_DUMP_HDR_FLAGS_MASK 0x0000FF00u
#define GRD_DUMP_HDR_VERSION_SHIFT 16
#define GRD_DUMP_HDR_VERSION_MASK 0x00030000u
#define GRD_DUMP_HDR_TRACK_SHIFT 18
#define GRD_DUMP_HDR_TRACK_MASK 0x000C0000u
#define GRD_DUMP_HDR_CTRL_SHIFT 20
#define GRD_DUMP_HDR_CTRL_MASK 0x00300000u

#define GRD_DUMP_FLAG_SAT (1u << 0)
#define GRD_DUMP_FLAG_FIRST (1u << 1)
#define GRD_DUMP_FLAG_SHORT (1u << 2)
#define GRD_DUMP_FLAG_COMMIT (1u << 3)
#define GRD_DUMP_FLAG_BEAM_COMMIT (1u << 4)
#define GRD_DUMP_FLAG_HOST_STEP (1u << 5)

/* Loop words */
#define GRD_LOOP0_CN0_MASK 0x000003FFu
#define GRD_LOOP0_PHASE_LOCK (1u << 10)
#define GRD_LOOP0_CODE_LOCK (1u << 11)
#define GRD_LOOP0_FREQ_LOCK (1u << 12)
#define GRD_LOOP0_AMBIGUITY_VALID (1u << 13)
#define GRD_LOOP0_FALSE_LOCK (1u << 14)
#define GRD_LOOP0_BIT_SYNC (1u << 15)
#define GRD_LOOP0_SLIPS_SHIFT 16
#define GRD_LOOP0_SLIPS_MASK 0x3FFF0000u
#define GRD_LOOP0_SYM_SYNC (1u << 30)
#define GRD_LOOP0_SLIP (1u << 31)
#define GRD_LOOP1_CODE_DISC_SHIFT 0
#define GRD_LOOP1_CODE_DISC_MASK 0x0000FFFFu
#define GRD_LOOP1_CARR_DISC_SHIFT 16
#define GRD_LOOP1_CARR_DISC_MASK 0xFFFF0000u

/* Loop engine results, words 32 to 59 of the dump record (beats 8 to 14) */
#define GRD_DUMP_W_RANGE_LO 32u
#define GRD_DUMP_W_RANGE_HI 33u
#define GRD_DUMP_W_DISC_CODE_SC 34u /* [15:0] D_code, [31:16] D_sc */
#define GRD_DUMP_W_DISC_PLL_FLL 35u /* [15:0] e_p, [31:16] e_f */
#define GRD_DUMP_W_CARR_LOOP_LO 36u
#define GRD_DUMP_W_LOOP_RATES_MID 37u /* [15:0] r_c, [31:16] r_k */
#define GRD_DUMP_W_CODE_LOOP_HI 38u
#define GRD_DUMP_W_ANGLE 39u
#define GRD_DUMP_W_SC_LOOP_LO 40u
#define GRD_DUMP_W_SC_LOOP_DIFF 41u /* [15:0] r_s, [31:16] delta_14 */
#define GRD_DUMP_W_DIFF_FILT 42u
#define GRD_DUMP_W_MAG0 43u /* [27:0] M_0, [31:28] prescale */
#define GRD_DUMP_W_CODE_STEP_LO 44u
#define GRD_DUMP_W_CODE_STEP_HI 45u
#define GRD_DUMP_W_SC_STEP_LO 46u
#define GRD_DUMP_W_SC_STEP_HI 47u
#define GRD_DUMP_W_MAG(j) (47u + (j)) /* j = 1 to 7, [27:0] */
#define GRD_DUMP_W_LOOP_STATE 55u
#define GRD_DUMP_W_SPACING 56u
#define GRD_DUMP_W_SPACING_FILT 57u
#define GRD_DUMP_MAG_MASK 0x0FFFFFFFu

/* Fields of the loop state word (word 55) */
#define GRD_DUMP_LS_BJ_EARLY_SHIFT 0
#define GRD_DUMP_LS_BJ_EARLY_MASK 0x000000FFu
#define GRD_DUMP_LS_BJ_LATE_SHIFT 8
#define GRD_DUMP_LS_BJ_LATE_MASK 0x0000FF00u
#define GRD_DUMP_LS_FLL_COUNT_SHIFT 16
#define GRD_DUMP_LS_FLL_COUNT_MASK 0x00FF0000u
#define GRD_DUMP_LS_FLL (1u << 24)
#define GRD_DUMP_LS_JUMP (1u << 25)
#define GRD_DUMP_LS_CORRECTION (1u << 26)
#define GRD_DUMP_LS_SPACING_EN (1u << 27)
#define GRD_DUMP_LS_VECTOR (1u << 28)
#define GRD_DUMP_SPACING_MASK 0x000007FFu

/* Measurement record, as 16 little-endian words */
#define GRD_MEAS_W_TIC_LO 0u
#define GRD_MEAS_W_TIC_HI 1u
#define GRD_MEAS_W_TIC_COUNT 2u
#define GRD_MEAS_W_HEADER 3u /* [6:0] channel, [15:8] flags, [18:16] note reason,
                                [21:20] configuration version, [23:22] tracking mode */
#define GRD_MEAS_W_CODE_LO 4u
#define GRD_MEAS_W_CODE_HI 5u /* [29:0] code phase bits [61:32] */
#define GRD_MEAS_W_EPOCH 6u
#define GRD_MEAS_W_OVL_SC 7u /* [13:0] overlay index, [31:16] sub-chip count */
#define GRD_MEAS_W_CARR_FRAC_LO 8u
#define GRD_MEAS_W_CARR_MID 9u /* [15:0] fraction [47:32], [31:16] cycles [15:0] */
#define GRD_MEAS_W_CARR_HI 10u /* [15:0] cycles [31:16], [31:16] rate [15:0] */
#define GRD_MEAS_W_CARR_RATE_HI 11u /* rate [47:16] */
#define GRD_MEAS_W_SC_FRAC_LO 12u
#define GRD_MEAS_W_SC_LOOP 13u /* [15:0] fraction [47:32], [31:16] loop word 0 */
#define GRD_MEAS_W_RHO_LO 14u
#define GRD_MEAS_W_RHO_HI 15u
#define GRD_MEAS_W_CLOSE_COUNTS 4u /* closing record: members, snapshots, notes, skipped */
#define GRD_MEAS_CLOSE_CHANNEL 127u

/* Measurement record flags (header word bits [15:8]) */
#define GRD_MEAS_FLAG_SNAP (1u << 0)
#define GRD_MEAS_FLAG_NOTE (1u << 1)
#define GRD_MEAS_FLAG_CLOSE (1u << 2)
#define GRD_MEAS_FLAG_LOOP (1u << 3)
#define GRD_MEAS_FLAG_AMBIGUITY_VALID (1u << 4)
#define GRD_MEAS_FLAG_CODE_LOCK (1u << 5)
#define GRD_MEAS_FLAG_PHASE_LOCK (1u << 6)

/* Measurement note reasons: the stop reasons, and a START after the tic */
#define GRD_MEAS_NOTE_START 6u

/* Acquisition result record, as 16 little-endian words */
#define GRD_ACQ_W_START_LO 0u
#define GRD_ACQ_W_START_HI 1u
#define GRD_ACQ_W_TARGET_LO 2u
#define GRD_ACQ_W_TARGET_HI 3u
#define GRD_ACQ_W_HEADER 4u
#define GRD_ACQ_W_VERDICT 5u
#define GRD_ACQ_W_NOISE 6u
#define GRD_ACQ_W_SIDE 7u
#define GRD_ACQ_W_PEAK_PHASE_DOP(q) (8u + 2u * (q))
#define GRD_ACQ_W_PEAK_POWER(q) (9u + 2u * (q))

#define GRD_ACQ_HDR_TAG_MASK 0x000000FFu
#define GRD_ACQ_HDR_PORT_SHIFT 8
#define GRD_ACQ_HDR_PORT_MASK 0x00000300u
#define GRD_ACQ_HDR_SLOT_SHIFT 10
#define GRD_ACQ_HDR_SLOT_MASK 0x0000FC00u
#define GRD_ACQ_HDR_STATUS_SHIFT 16
#define GRD_ACQ_HDR_STATUS_MASK 0x000F0000u
#define GRD_ACQ_HDR_REACQ (1u << 20)
#define GRD_ACQ_HDR_DETECT (1u << 21)
#define GRD_ACQ_HDR_HANDOFF (1u << 22)
#define GRD_ACQ_HDR_SIDE_TESTED (1u << 23)
#define GRD_ACQ_HDR_SIDE_OK (1u << 24)
#define GRD_ACQ_HDR_CACHE_HIT (1u << 25)
#define GRD_ACQ_HDR_CH_SHIFT 28
#define GRD_ACQ_HDR_CH_MASK 0xF0000000u
#define GRD_ACQ_VERDICT_CH_HI_MASK 0x00000007u
#define GRD_ACQ_VERDICT_SHIFT 4
#define GRD_ACQ_VERDICT_MASK 0x00000070u
/* Peak, noise-floor and side powers are shifted right by this power shift */
#define GRD_ACQ_VERDICT_POWER_SHIFT_SHIFT 8
#define GRD_ACQ_VERDICT_POWER_SHIFT_MASK 0x00000F00u

static inline unsigned grd_acq_handoff_ch(const uint32_t *w) {
  return (w[GRD_ACQ_W_HEADER] >> GRD_ACQ_HDR_CH_SHIFT) |
         ((w[GRD_ACQ_W_VERDICT] & GRD_ACQ_VERDICT_CH_HI_MASK) << 4);
}

static inline unsigned grd_acq_peak_phase(const uint32_t *w, unsigned q) {
  return w[GRD_ACQ_W_PEAK_PHASE_DOP(q)] & 0xFFFFu;
}

static inline int32_t grd_acq_peak_doppler(const uint32_t *w, unsigned q) {
  return (int16_t)(w[GRD_ACQ_W_PEAK_PHASE_DOP(q)] >> 16);
}

/* Field extraction from a dump record held as 32 words */
static inline uint64_t grd_dump_index(const uint32_t *w) {
  return ((uint64_t)w[GRD_DUMP_W_INDEX_HI] << 32) | w[GRD_DUMP_W_INDEX_LO];
}

static inline int32_t grd_dump_tap_i(const uint32_t *w, unsigned j) {
  return (int32_t)w[GRD_DUMP_W_TAP_I(j)];
}

static inline int32_t grd_dump_tap_q(const uint32_t *w, unsigned j) {
  return (int32_t)w[GRD_DUMP_W_TAP_Q(j)];
}

static inline uint64_t grd_dump_code_phase(const uint32_t *w) {
  return (((uint64_t)w[GRD_DUMP_W_CODE_PHASE_HI] << 32) | w[GRD_DUMP_W_CODE_PHASE_LO]) &
         0x3FFFFFFFFFFFFFFFull;
}

static inline uint64_t grd_dump_carr_frac(const uint32_t *w) {
  return (((uint64_t)w[GRD_DUMP_W_CARR_FRAC_HI] & 0xFFFFu) << 32) | w[GRD_DUMP_W_CARR_FRAC_LO];
}

static inline uint32_t grd_dump_sc_count(const uint32_t *w) {
  return w[GRD_DUMP_W_CARR_FRAC_HI] >> 16;
}

static inline uint64_t grd_dump_sc_frac(const uint32_t *w) {
  return ((uint64_t)w[GRD_DUMP_W_SC_FRAC_HI] << 16) | (w[GRD_DUMP_W_OVL_SC_FRAC] >> 16);
}

static inline uint64_t grd_dump_carr_rate(const uint32_t *w) {
  return (((uint64_t)w[GRD_DUMP_W_RATES_MID] & 0xFFFFu) << 32) | w[GRD_DUMP_W_CARR_RATE_LO];
}

static inline uint64_t grd_dump_code_rate(const uint32_t *w) {
  return ((uint64_t)w[GRD_DUMP_W_CODE_RATE_HI] << 16) | (w[GRD_DUMP_W_RATES_MID] >> 16);
}

#endif /* GRD_REGS_H */
