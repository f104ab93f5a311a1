/* ============================================================================
 * osd_regs.h : Ostuni-DSP register map for software
 * ========================================================================== */

#ifndef OSD_REGS_H
#define OSD_REGS_H

/* register addresses (byte offsets) */
#define OSD_ID               0x000u
#define OSD_CTRL             0x004u
#define OSD_STATUS           0x008u
#define OSD_FE_CFG           0x00Cu
#define OSD_DESKEW_X         0x010u
#define OSD_DESKEW_Y         0x014u
#define OSD_AGC_TARGET       0x018u
#define OSD_DET_ON           0x01Cu
#define OSD_DET_OFF          0x020u
#define OSD_DET_CFG          0x024u
#define OSD_TIM_CFG          0x028u
#define OSD_STK_CFG          0x02Cu
#define OSD_FRQ_CFG          0x030u
#define OSD_TAP_CFG          0x034u
#define OSD_TAP_LIMITS       0x038u
#define OSD_CAR_CFG          0x03Cu
#define OSD_LLR_CFG          0x040u
#define OSD_PRECOMP(k)       (0x044u + 4u * (k))
#define OSD_QAM_CFG          0x068u
#define OSD_DISP_CFG         0x06Cu
#define OSD_CNT_GRANT        0x080u
#define OSD_CNT_STATUS(c)    (0x084u + 4u * (c))
#define OSD_CNT_DETECT       0x0A4u
#define OSD_CNT_UNMATCHED    0x0A8u
#define OSD_MON_BURST        0x0B0u
#define OSD_MON_DGD          0x0B4u
#define OSD_MON_PDL          0x0B8u
#define OSD_MON_FREQ_ACQ     0x0BCu
#define OSD_MON_FREQ_END     0x0C0u
#define OSD_MON_EVM          0x0C4u
#define OSD_MON_SNR          0x0C8u
#define OSD_MON_CNT_LOCK     0x0CCu
#define OSD_MON_CNT_UNLOCK   0x0D0u
#define OSD_MON_CNT_SLIP     0x0D4u
#define OSD_MON_CNT_RESEED   0x0D8u
#define OSD_MON_CNT_ERROR    0x0DCu
#define OSD_MON_CLEAR        0x0E0u
#define OSD_CAP_CTRL         0x0E4u
#define OSD_CAP_STATUS       0x0E8u
#define OSD_CAP_BURST        0x0ECu
#define OSD_CAP_INDEX        0x0F0u
#define OSD_CAP_DATA         0x0F4u
#define OSD_CTX_WORD0(n)     (0x800u + 8u * (n))
#define OSD_CTX_WORD1(n)     (0x804u + 8u * (n))

#define OSD_ID_VALUE         0x05D00001u
#define OSD_PRECOMP_TAPS     9u
#define OSD_ONUS             256u

/* CTRL */
#define OSD_CTRL_RX_ENABLE              (1u << 0)
#define OSD_CTRL_DC_ENABLE              (1u << 1)
#define OSD_CTRL_IQ_ENABLE              (1u << 2)
#define OSD_CTRL_CLK_TRACK_ENABLE       (1u << 3)
#define OSD_CTRL_FREQ_TRACK_ENABLE      (1u << 4)
#define OSD_CTRL_FREQ_PRIOR_ENABLE      (1u << 5)
#define OSD_CTRL_DD_ENABLE              (1u << 6)
#define OSD_CTRL_RESEED_ENABLE          (1u << 7)
#define OSD_CTRL_PAYLOAD_STOKES_ENABLE  (1u << 8)
#define OSD_CTRL_TRIAL_ENABLE           (1u << 9)
#define OSD_CTRL_OFFSET_SEED_ENABLE     (1u << 10)

/* STATUS */
#define OSD_STATUS_GRANT_LEVEL_SHIFT    0u
#define OSD_STATUS_GRANT_LEVEL_MASK     0x1Fu
#define OSD_STATUS_CTX_BUSY_SHIFT       8u
#define OSD_STATUS_CTX_BUSY_MASK        0x3u
#define OSD_STATUS_BURST_LIVE           (1u << 10)
#define OSD_STATUS_REPORT_LEVEL_SHIFT   16u
#define OSD_STATUS_REPORT_LEVEL_MASK    0x1Fu

/* FE_CFG */
#define OSD_FE_CFG_DC_SHIFT_SHIFT       0u
#define OSD_FE_CFG_IQ_SHIFT_SHIFT       4u
#define OSD_FE_CFG_SHIFT_MASK           0xFu

/* DET_CFG */
#define OSD_DET_CFG_COUNT_SHIFT         0u
#define OSD_DET_CFG_COUNT_MASK          0xFu
#define OSD_DET_CFG_LOSS_SHIFT          8u
#define OSD_DET_CFG_LOSS_MASK           0xFFu
#define OSD_DET_CFG_STEP_SHIFT          16u
#define OSD_DET_CFG_STEP_MASK           0xFu

/* TIM_CFG */
#define OSD_TIM_CFG_LINE_MIN_SHIFT      0u
#define OSD_TIM_CFG_LINE_MIN_MASK       0xFFFFu
#define OSD_TIM_CFG_TRACK_SHIFT         16u
#define OSD_TIM_CFG_TRACK_MASK          0xFu

/* TAP_CFG and TAP_LIMITS */
#define OSD_TAP_CFG_CMA_SHIFT           0u
#define OSD_TAP_CFG_DD_SHIFT            4u
#define OSD_TAP_CFG_CMA_FAST_SHIFT      8u
#define OSD_TAP_CFG_CMA_FAST_CYCLES     12u
#define OSD_TAP_CFG_SHIFT_MASK          0xFu
#define OSD_TAP_LIMITS_SINGULAR_SHIFT   0u
#define OSD_TAP_LIMITS_DIVERGE_SHIFT    16u
#define OSD_TAP_LIMITS_MASK             0xFFFFu

/* CAR_CFG */
#define OSD_CAR_CFG_SYNC_MIN_SHIFT      0u
#define OSD_CAR_CFG_SYNC_MIN_MASK       0xFFFFu
#define OSD_CAR_CFG_VV_HALF_SHIFT       16u
#define OSD_CAR_CFG_VV_HALF_MASK        0xFu
#define OSD_CAR_CFG_FREQ_FB_SHIFT       20u
#define OSD_CAR_CFG_FREQ_FB_MASK        0xFu
#define OSD_CAR_CFG_SLIP_PILOTS_SHIFT   24u
#define OSD_CAR_CFG_SLIP_PILOTS_MASK    0x7u

/* QAM_CFG */
#define OSD_QAM_CFG_RDE_SHIFT_SHIFT     0u
#define OSD_QAM_CFG_DD16_SHIFT_SHIFT    4u
#define OSD_QAM_CFG_SHIFT_MASK          0xFu
#define OSD_QAM_CFG_RDE_CYCLES_SHIFT    8u
#define OSD_QAM_CFG_RDE_CYCLES_MASK     0xFFu
#define OSD_QAM_CFG_BPS_HALF_SHIFT      16u
#define OSD_QAM_CFG_BPS_HALF_MASK       0xFu

/* DISP_CFG, signed Q3.12 symbols per turn per symbol */
#define OSD_DISP_CFG_GD_COEF_SHIFT      0u
#define OSD_DISP_CFG_GD_COEF_MASK       0xFFFFu

/* PRECOMP, signed 16-bit halves, 1.0 = 8192 */
#define OSD_PRECOMP_RE_SHIFT            0u
#define OSD_PRECOMP_IM_SHIFT            16u
#define OSD_PRECOMP_ONE                 0x2000u

/* context entry */
#define OSD_CTX_GAIN_SHIFT              0u
#define OSD_CTX_GAIN_MASK               0xFFFFu
#define OSD_CTX_PHASE_SHIFT             16u
#define OSD_CTX_PHASE_MASK              0xFFFFu
#define OSD_CTX_FREQ_SHIFT              0u
#define OSD_CTX_FREQ_MASK               0xFFFFFu
#define OSD_CTX_VALID                   (1u << 31)

/* MON_BURST, last measured burst */
#define OSD_MON_BURST_TAG_SHIFT         0u
#define OSD_MON_BURST_ONU_SHIFT         8u
#define OSD_MON_BURST_STATUS_SHIFT      16u
#define OSD_MON_BURST_STATUS_MASK       0xFu
#define OSD_MON_BURST_FMT               (1u << 20)
#define OSD_MON_BURST_LOCKED            (1u << 24)
#define OSD_MON_BURST_VALID             (1u << 31)

/* MON_EVM and MON_SNR: last burst low, running value high */
#define OSD_MON_LAST_SHIFT              0u
#define OSD_MON_RUNNING_SHIFT           16u
#define OSD_MON_HALF_MASK               0xFFFFu

/* MON_CLEAR */
#define OSD_MON_CLEAR_LOCK              (1u << 0)
#define OSD_MON_CLEAR_UNLOCK            (1u << 1)
#define OSD_MON_CLEAR_SLIP              (1u << 2)
#define OSD_MON_CLEAR_RESEED            (1u << 3)
#define OSD_MON_CLEAR_ERROR             (1u << 4)
#define OSD_MON_CLEAR_RUNNING           (1u << 8)

/* CAP_CTRL */
#define OSD_CAP_CTRL_MODE_SHIFT         0u
#define OSD_CAP_CTRL_MODE_MASK          0x3u
#define OSD_CAP_MODE_NEXT               0u
#define OSD_CAP_MODE_ONU                1u
#define OSD_CAP_MODE_TAG                2u
#define OSD_CAP_MODE_STATUS             3u
#define OSD_CAP_CTRL_MATCH_SHIFT        8u
#define OSD_CAP_CTRL_MATCH_MASK         0xFFu
#define OSD_CAP_CTRL_CODE_SHIFT         16u
#define OSD_CAP_CTRL_CODE_MASK          0xFu
#define OSD_CAP_CTRL_CANCEL             (1u << 30)
#define OSD_CAP_CTRL_ARM                (1u << 31)

/* CAP_STATUS */
#define OSD_CAP_STATE_MASK              0x7u
#define OSD_CAP_STATE_IDLE              0u
#define OSD_CAP_STATE_ARMED             1u
#define OSD_CAP_STATE_CAPTURING         2u
#define OSD_CAP_STATE_PENDING           3u
#define OSD_CAP_STATE_FILLED            4u
#define OSD_CAP_STATUS_COUNT_SHIFT      16u
#define OSD_CAP_STATUS_COUNT_MASK       0x7FFu

/* capture buffer, word i is position i / 2 of polarization i % 2 */
#define OSD_CAP_SYMBOLS                 1024u
#define OSD_CAP_WORDS                   2048u
#define OSD_CAP_RE_SHIFT                0u
#define OSD_CAP_IM_SHIFT                16u

/* report beat 2 and 3 monitor fields */
#define OSD_RPT_FREQ_ACQ_SHIFT          52u
#define OSD_RPT_FREQ_ACQ_MASK           0xFFFu
#define OSD_RPT_DGD_SHIFT               48u
#define OSD_RPT_DGD_MASK                0xFFFFu
#define OSD_DGD_ONE_SYMBOL              4096u

/* report status codes */
#define OSD_ST_OK                       0u
#define OSD_ST_EARLY                    1u
#define OSD_ST_MISSED                   2u
#define OSD_ST_TRUNCATED                3u
#define OSD_ST_COLLISION                4u
#define OSD_ST_INVALID                  5u
#define OSD_ST_SYNC_FAIL                6u
#define OSD_ST_LOW_CONFIDENCE           7u

#endif
