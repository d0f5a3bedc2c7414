/* Zermatt-DSP register map */

#ifndef ZM_REGS_H
#define ZM_REGS_H

/* identification */
#define ZM_REG_ID 0x0000u
#define ZM_REG_BUILD 0x0004u
#define ZM_ID_VALUE 0x5A4D0100u
#define ZM_BUILD_P 0
#define ZM_BUILD_NTAPS 8
#define ZM_BUILD_NPHASES 16
#define ZM_BUILD_FIELD_W 8

/* global control and status */
#define ZM_REG_CTRL 0x0008u
#define ZM_REG_STATUS 0x000Cu
#define ZM_REG_CAUSE 0x0010u
#define ZM_REG_IRQ_STATUS 0x0014u
#define ZM_REG_IRQ_ENABLE 0x0018u
#define ZM_REG_FRAME 0x001Cu

#define ZM_CTRL_SEQ_EN 0
#define ZM_CTRL_ADAPT_EN 1
#define ZM_CTRL_RESTART 2
#define ZM_CTRL_W 3
#define ZM_RST_CTRL 0x00000001u

#define ZM_STATUS_STATE 0
#define ZM_STATUS_LOCKED 4
#define ZM_STATUS_LOS 5
#define ZM_STATUS_LOL 6
#define ZM_STATUS_TR_LOCK 7
#define ZM_STATUS_FOUND 8
#define ZM_STATUS_WATCHDOG 9
#define ZM_STATUS_FO_LOCK 10
#define ZM_STATUS_CP_LOCK 11
#define ZM_STATUS_CONVERGED 12
#define ZM_STATUS_ARMED 13
#define ZM_STATUS_INFLIGHT 14

#define ZM_CAUSE_CODE 0
#define ZM_CAUSE_STATE 4
#define ZM_CAUSE_COUNT 16
#define ZM_CAUSE_COUNT_W 16

#define ZM_FRAME_SF 0
#define ZM_FRAME_BEAT 16
#define ZM_FRAME_REBASES 28

/* interrupt bits */
#define ZM_IRQ_LOCKED 0
#define ZM_IRQ_LOS 1
#define ZM_IRQ_LOL 2
#define ZM_IRQ_SLIP 3
#define ZM_IRQ_SINGULAR 4
#define ZM_IRQ_FRAME_LOSS 5
#define ZM_IRQ_TIMEOUT 6
#define ZM_IRQ_COMMIT_DONE 7
#define ZM_IRQ_COMMIT_DEFER 8
#define ZM_IRQ_COMMIT_REFUSE 9
#define ZM_IRQ_CAPTURE 10
#define ZM_IRQ_W 11
#define ZM_RST_IRQ_ENABLE 0x00000000u

/* commit engine */
#define ZM_REG_COMMIT 0x0040u
#define ZM_REG_COMMIT_CANCEL 0x0044u
#define ZM_REG_COMMIT_STATUS 0x0048u
#define ZM_REG_COMMIT_LEAD 0x004Cu

#define ZM_COMMIT_ARMED 0
#define ZM_COMMIT_INFLIGHT 1
#define ZM_COMMIT_DONE 2
#define ZM_COMMIT_DEFERRED 3
#define ZM_COMMIT_REFUSED 4
#define ZM_COMMIT_UNLOCKED 5
#define ZM_COMMIT_OFFBOUND 6
#define ZM_COMMIT_CANCELLED 7
#define ZM_COMMIT_SF 16
#define ZM_COMMIT_FLAGS_W 8
#define ZM_COMMIT_TARGET 0
#define ZM_COMMIT_CANCEL_REQ 0
#define ZM_COMMIT_LEAD_BEATS 0
#define ZM_FLIGHT_W 9

/* shadow bank, active bank at ZM_ACTIVE_OFFSET above */
#define ZM_REG_SH_FORMAT 0x0060u
#define ZM_REG_SH_CD_BANK 0x0064u
#define ZM_REG_SH_TAPS 0x0068u
#define ZM_REG_SH_MU 0x006Cu
#define ZM_REG_SH_TR_GAIN 0x0070u
#define ZM_REG_SH_FOE_GAIN 0x0074u
#define ZM_REG_SH_NPHASE 0x0078u
#define ZM_ACTIVE_OFFSET 0x0020u
#define ZM_REG_ACT_FORMAT 0x0080u
#define ZM_REG_ACT_CD_BANK 0x0084u
#define ZM_REG_ACT_TAPS 0x0088u
#define ZM_REG_ACT_MU 0x008Cu
#define ZM_REG_ACT_TR_GAIN 0x0090u
#define ZM_REG_ACT_FOE_GAIN 0x0094u
#define ZM_REG_ACT_NPHASE 0x0098u

#define ZM_FMT_QPSK 0u
#define ZM_FMT_16QAM 1u

/* committed field widths and reset values */
#define ZM_FMT_W 1
#define ZM_BANK_W 1
#define ZM_TAPS_W 5
#define ZM_MU_W 16
#define ZM_GAIN_W 16
#define ZM_NPH_W 7
#define ZM_RST_FORMAT 0u
#define ZM_RST_CD_BANK 0u
#define ZM_RST_MU 0x6686u
#define ZM_RST_TR_GAIN 0x0E08u
#define ZM_RST_FOE_GAIN 0x0C06u

/* committed field limits, active taps and test phases up to the build maximum */
#define ZM_TAPS_MIN 7
#define ZM_NPH_MIN 16
#define ZM_MU_SHIFT_W 4
#define ZM_MU_SHIFT_MIN 1
#define ZM_GAIN_SHIFT_MIN 1

/* step sizes: right shifts of 4 bits each */
#define ZM_MU_CMA 0
#define ZM_MU_RDE 4
#define ZM_MU_DD 8
#define ZM_MU_TRK 12

/* loop gains: proportional and integral right shifts */
#define ZM_GAIN_KP 0
#define ZM_GAIN_KI 8
#define ZM_GAIN_SHIFT_W 5

/* ingress */
#define ZM_REG_ING_SKEW 0x0100u
#define ZM_REG_ING_DC 0x0104u
#define ZM_REG_ING_GSOP 0x0108u
#define ZM_REG_ING_AGC 0x010Cu
#define ZM_REG_ING_POWER_X 0x0110u
#define ZM_REG_ING_POWER_Y 0x0114u
#define ZM_REG_ING_CLIP 0x0118u

#define ZM_SKEW_W 5
#define ZM_SKEW_MAX 16
#define ZM_SKEW_XI 0
#define ZM_SKEW_XQ 8
#define ZM_SKEW_YI 16
#define ZM_SKEW_YQ 24
#define ZM_RST_ING_SKEW 0x00000000u
#define ZM_RST_ING_DC 0x00000102u
#define ZM_RST_ING_GSOP 0x00002801u
#define ZM_RST_ING_AGC 0x02000081u

/* timing recovery */
#define ZM_REG_TR_CTRL 0x0140u
#define ZM_REG_TR_STATUS 0x0144u
#define ZM_REG_TR_SLIPS 0x0148u
#define ZM_REG_TR_FREQ 0x014Cu
#define ZM_RST_TR_CTRL 0x20103633u
#define ZM_RST_TR_CTRL_P64 0x20103613u
#define ZM_REG_TR_PATH 0x0150u
#define ZM_RST_TR_PATH 0x00000074u
#define ZM_RST_TR_PATH_P4 0x000000ACu
#define ZM_RST_TR_PATH_P16 0x0000005Cu
#define ZM_RST_TR_PATH_P64 0x00000054u

/* equalizer and adaptation */
#define ZM_REG_ADAPT_CTRL 0x0160u
#define ZM_REG_ADAPT_STATUS 0x0164u
#define ZM_REG_ADAPT_THR 0x0168u
#define ZM_REG_ADAPT_ERR 0x016Cu
#define ZM_REG_ADAPT_CENTROID 0x0170u
#define ZM_RST_ADAPT_CTRL 0x100F0020u
#define ZM_RST_ADAPT_THR 0x019A0400u
#define ZM_ADAPT_SING_THR 0
#define ZM_ADAPT_SING_THR_W 8
#define ZM_ADAPT_BLOCK 8
#define ZM_ADAPT_BLOCK_W 3
#define ZM_ADAPT_LEAK 12
#define ZM_ADAPT_LEAK_W 4
#define ZM_ADAPT_FIR_EN 16
#define ZM_ADAPT_TRK_EN 17
#define ZM_ADAPT_ROT_EN 18
#define ZM_ADAPT_CENTER_EN 19
#define ZM_ADAPT_CONV_BLOCKS 24
#define ZM_ADAPT_CONV_BLOCKS_W 8
#define ZM_ADAPT_THR_CMA 0
#define ZM_ADAPT_THR_DD 16
#define ZM_ADAPT_THR_W 16
#define ZM_AD_ERR_POWER 0
#define ZM_AD_ERR_COUNT 16
#define ZM_AD_ERR_MODE 24
#define ZM_AD_ERR_CSHIFT 28
#define ZM_AD_CENTROID_MOMENT 0
#define ZM_AD_CENTROID_ENERGY 16
#define ZM_AD_STATUS_OWNER 0
#define ZM_AD_STATUS_SINGULAR 1
#define ZM_AD_STATUS_BUSY 2
#define ZM_AD_STATUS_YSHIFT 4
#define ZM_AD_STATUS_YSHIFT_W 4
#define ZM_AD_STATUS_DET 16

/* tap window word indices */
#define ZM_TAPWIN_FILTER 32
#define ZM_TAPWIN_TRK 256
#define ZM_TAPWIN_ROT 260
#define ZM_TAPWIN_PUSH 264
#define ZM_PUSH_TAPS 0
#define ZM_PUSH_TRK 1
#define ZM_PUSH_ROT 2

/* frame synchronization */
#define ZM_REG_SYNC_CTRL 0x0180u
#define ZM_REG_SYNC_SEED_X 0x0184u
#define ZM_REG_SYNC_SEED_Y 0x0188u
#define ZM_REG_SYNC_STATUS 0x018Cu
#define ZM_REG_SYNC_MISSES 0x0190u
#define ZM_RST_SYNC_CTRL 0x30030C00u

#define ZM_SYNC_CTRL_THRESH 0
#define ZM_SYNC_CTRL_YALIGN 16
#define ZM_SYNC_CTRL_SWAP 17
#define ZM_SYNC_CTRL_AGREE 24
#define ZM_SYNC_TH_W 12
#define ZM_SYNC_AGREE_W 7

#define ZM_SYNC_ST_FOUND 0
#define ZM_SYNC_ST_SEARCH 1
#define ZM_SYNC_ST_SWAPPED 2
#define ZM_SYNC_ST_QUAD_OK 3
#define ZM_SYNC_ST_QUAD_X 4
#define ZM_SYNC_ST_QUAD_Y 6
#define ZM_SYNC_ST_STATE 8
#define ZM_SYNC_ST_SHIFT 16
#define ZM_SYNC_ST_YSHIFT 24
#define ZM_RST_SYNC_SEED_X 0x005D2C47u
#define ZM_RST_SYNC_SEED_Y 0x001B6E93u

/* frequency offset */
#define ZM_REG_FOE_CTRL 0x01A0u
#define ZM_REG_FOE_FREQ 0x01A4u
#define ZM_RST_FOE_CTRL 0x00204001u

#define ZM_FOE_CTRL_TRN_EN 0
#define ZM_FOE_CTRL_HOLD 1
#define ZM_FOE_CTRL_LOCK_ERR 8
#define ZM_FOE_CTRL_LOCK_PILOTS 16

/* phase recovery */
#define ZM_REG_CPR_CTRL 0x01C0u
#define ZM_REG_CPR_STATUS 0x01C4u
#define ZM_RST_CPR_CTRL 0x18000208u
#define ZM_CPR_HALF 0
#define ZM_CPR_HALF_W 4
#define ZM_CPR_LOCK_REFS 8
#define ZM_CPR_LOCK_REFS_W 4
#define ZM_CPR_NO_CORR 16
#define ZM_CPR_LOCK_SCORE 24
#define ZM_CPR_LOCK_SCORE_W 6
#define ZM_CPR_SCORE_STEP 8
#define ZM_CPR_ST_LOCK 0
#define ZM_CPR_ST_RESOLVED 1
#define ZM_CPR_ST_OFF_X 2
#define ZM_CPR_ST_OFF_Y 4
#define ZM_CPR_ST_SLIPS 8
#define ZM_CPR_ST_UNCORR 16

/* demapper */
#define ZM_REG_DEMAP_CTRL 0x01E0u
#define ZM_REG_DEMAP_SIGMA_X 0x01E4u
#define ZM_REG_DEMAP_SIGMA_Y 0x01E8u
#define ZM_RST_DEMAP_CTRL 0x00000608u
#define ZM_DEMAP_GAIN 0
#define ZM_DEMAP_GAIN_W 5
#define ZM_DEMAP_SIGMA_SHIFT 8
#define ZM_DEMAP_SIGMA_SHIFT_W 4

/* monitor */
#define ZM_REG_MON_LOS 0x0200u
#define ZM_REG_MON_WATCHDOG 0x0204u
#define ZM_REG_MON_LOL 0x0208u
#define ZM_REG_MON_STATUS 0x020Cu
#define ZM_REG_MON_FREQ 0x0210u
#define ZM_RST_MON_LOS 0x00400020u
#define ZM_RST_MON_WATCHDOG 0x00001000u
#define ZM_RST_MON_LOL 0x00063003u
#define ZM_MON_PWR_MIN 0
#define ZM_MON_CLIP_MAX 16
#define ZM_MON_WD_CLOCKS_W 24
#define ZM_MON_MISS_MAX 0
#define ZM_MON_MISS_MAX_W 4
#define ZM_MON_EVM_MAX 8
#define ZM_MON_EVM_MAX_W 8
#define ZM_MON_EVM_SHIFT 16
#define ZM_MON_EVM_SHIFT_W 4
#define ZM_MON_ST_LOS 0
#define ZM_MON_ST_LOS_LOW 1
#define ZM_MON_ST_LOS_CLIP 2
#define ZM_MON_ST_WATCHDOG 3
#define ZM_MON_ST_LOL 4
#define ZM_MON_ST_LOL_MISS 5
#define ZM_MON_ST_LOL_EVM 6
#define ZM_MON_ST_LOL_SLIP 7
#define ZM_MON_ST_MISSES 8
#define ZM_MON_ST_LOS_DEAD 12
#define ZM_MON_ST_LOL_HOLD 13
#define ZM_MON_ST_EVM_VALID 14
#define ZM_MON_ST_UNCORR 16
#define ZM_MON_ST_CAPTURE 24

/* monitor measurements and capture */
#define ZM_REG_MON_MEAS 0x0214u
#define ZM_REG_MON_SNR_X 0x0218u
#define ZM_REG_MON_SNR_Y 0x021Cu
#define ZM_REG_MON_EVM 0x0220u
#define ZM_REG_MON_MSE_X 0x0224u
#define ZM_REG_MON_MSE_Y 0x0228u
#define ZM_REG_MON_MEAS_STATUS 0x022Cu
#define ZM_REG_MON_BER_X 0x0230u
#define ZM_REG_MON_BER_Y 0x0234u
#define ZM_REG_MON_BER_BITS 0x0238u
#define ZM_REG_MON_FREQ_COARSE 0x023Cu
#define ZM_REG_MON_FREQ_FINE 0x0260u
#define ZM_REG_MON_CAP_CTRL 0x0264u
#define ZM_REG_MON_CAP_CMD 0x0268u
#define ZM_REG_MON_CAP_STATUS 0x026Cu
#define ZM_REG_MON_CAP_FRAME 0x0270u
#define ZM_RST_MON_MEAS 0x00000402u
#define ZM_RST_MON_CAP_CTRL 0x00000000u
#define ZM_MON_SNR_SHIFT 0
#define ZM_MON_BER_SHIFT 8
#define ZM_MON_MEAS_SHIFT_W 4
#define ZM_MON_SNR_W 24
#define ZM_MON_EVM_W 16
#define ZM_MON_EVM_X 0
#define ZM_MON_EVM_Y 16
#define ZM_MON_MSE_W 25
#define ZM_MON_MS_BLOCKS 0
#define ZM_MON_MS_SNR_DROPS 8
#define ZM_MON_MS_WINDOWS 16
#define ZM_MON_MS_BER_DROPS 24
#define ZM_MON_MS_COUNT_W 8
#define ZM_MON_BER_W 24
#define ZM_MON_CAP_SOURCE 0
#define ZM_MON_CAP_EN_LOL 4
#define ZM_MON_CAP_EN_SLIP 5
#define ZM_MON_CAP_EN_LOS 6
#define ZM_MON_CAP_EN_COMMIT 7
#define ZM_MON_CAP_PRE 16
#define ZM_MON_CAP_PRE_W 9
#define ZM_MON_CMD_ARM 0
#define ZM_MON_CMD_TRIGGER 1
#define ZM_MON_CMD_ABORT 2
#define ZM_MON_CMD_W 3
#define ZM_MON_CS_STATE 0
#define ZM_MON_CS_STATE_W 2
#define ZM_MON_CS_SOURCE 2
#define ZM_MON_CS_MISSED 3
#define ZM_MON_CS_CAUSE 4
#define ZM_MON_CS_CAUSE_W 3
#define ZM_MON_CS_PRE 16
#define ZM_MON_CAP_IDLE 0
#define ZM_MON_CAP_ARMED 1
#define ZM_MON_CAP_POST 2
#define ZM_MON_CAP_DONE 3
#define ZM_MON_TRIG_HOST 1
#define ZM_MON_TRIG_LOL 2
#define ZM_MON_TRIG_SLIP 3
#define ZM_MON_TRIG_LOS 4
#define ZM_MON_TRIG_COMMIT 5
#define ZM_MON_CF_SF 0
#define ZM_MON_CF_BEAT 16

/* word index of each read-only register on mo_regs */
#define ZM_MON_RO_SNR_X 0
#define ZM_MON_RO_SNR_Y 1
#define ZM_MON_RO_EVM 2
#define ZM_MON_RO_MSE_X 3
#define ZM_MON_RO_MSE_Y 4
#define ZM_MON_RO_MEAS_STATUS 5
#define ZM_MON_RO_BER_X 6
#define ZM_MON_RO_BER_Y 7
#define ZM_MON_RO_BER_BITS 8
#define ZM_MON_RO_FREQ_COARSE 9
#define ZM_MON_RO_FREQ_FINE 10
#define ZM_MON_RO_CAP_STATUS 11
#define ZM_MON_RO_CAP_FRAME 12
#define ZM_MON_RO_N 13

/* sequencer timeouts, in units of 256 clocks */
#define ZM_REG_SEQ_TO_BASE 0x0240u
#define ZM_SEQ_TO_W 16
#define ZM_RST_SEQ_TO 0x2000u
#define ZM_REG_SEQ_TO_WAIT 0x0240u
#define ZM_REG_SEQ_TO_CMA 0x0244u
#define ZM_REG_SEQ_TO_FRAME 0x0248u
#define ZM_REG_SEQ_TO_FOE 0x024Cu
#define ZM_REG_SEQ_TO_CPR 0x0250u
#define ZM_REG_SEQ_TO_RDE 0x0254u
#define ZM_REG_SEQ_TO_DD 0x0258u
#define ZM_SEQ_TO_COUNT 7
#define ZM_SEQ_TO_UNIT_W 8
#define ZM_SEQ_SETTLE 16

/* unit memory windows */
#define ZM_WIN_CD_BASE 0x1000u
#define ZM_WIN_CD_SIZE 0x1000u
#define ZM_WIN_CD_BANK1 0x1800u
#define ZM_CD_BANK_BIT 9u
#define ZM_CD_RE 0u
#define ZM_CD_IM 16u
#define ZM_WIN_TAP_BASE 0x2000u
#define ZM_WIN_TAP_SIZE 0x1000u
#define ZM_WIN_CAP_BASE 0x4000u
#define ZM_WIN_CAP_SIZE 0x4000u

/* ingress fields */
#define ZM_ING_SKEW_XI 0
#define ZM_ING_SKEW_XQ 8
#define ZM_ING_SKEW_YI 16
#define ZM_ING_SKEW_YQ 24
#define ZM_ING_DC_SHIFT 0
#define ZM_ING_DC_SHIFT_W 4
#define ZM_ING_DC_EN 8
#define ZM_ING_GSOP_EN 0
#define ZM_ING_GSOP_MIN 8
#define ZM_ING_GSOP_SHIFT 12
#define ZM_ING_GSOP_SHIFT_W 4
#define ZM_ING_AGC_EN 0
#define ZM_ING_AGC_MIN 4
#define ZM_ING_AGC_TARGET 16
#define ZM_ING_MIN_W 4
#define ZM_ING_TARGET_W 11

/* timing recovery fields */
#define ZM_TR_CTRL_EN 0
#define ZM_TR_CTRL_ACQ 4
#define ZM_TR_CTRL_RC 8
#define ZM_TR_CTRL_LOCK_THR 16
#define ZM_TR_CTRL_AID 1
#define ZM_TR_CTRL_AID_ROUNDS 12
#define ZM_TR_CTRL_AID_THR 24
#define ZM_TR_PATH_CLOCKS 0
#define ZM_TR_PATH_CLOCKS_W 10
#define ZM_TR_ST_SLIP 18
#define ZM_TR_ST_AID 19
#define ZM_TR_ST_AID_ROUNDS 24

/* sequencer states */
#define ZM_SEQ_W 4
#define ZM_SEQ_IDLE 0u
#define ZM_SEQ_WAIT 1u
#define ZM_SEQ_CMA 2u
#define ZM_SEQ_FRAME 3u
#define ZM_SEQ_FOE 4u
#define ZM_SEQ_CPR 5u
#define ZM_SEQ_RDE 6u
#define ZM_SEQ_DD 7u
#define ZM_SEQ_LOCKED 8u

/* restart causes */
#define ZM_CAUSE_W 4
#define ZM_CAUSE_NONE 0u
#define ZM_CAUSE_LOS 1u
#define ZM_CAUSE_WATCHDOG 2u
#define ZM_CAUSE_SLIP 3u
#define ZM_CAUSE_FRAME 4u
#define ZM_CAUSE_EVM 5u
#define ZM_CAUSE_SINGULAR 6u
#define ZM_CAUSE_TIMEOUT 7u
#define ZM_CAUSE_HOST 8u

#endif
