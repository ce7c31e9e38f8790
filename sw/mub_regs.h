/* =============================================================================
 * mub_regs.h : Mirabilite-UWB register offsets and fields
 * ============================================================================= */

#ifndef MUB_REGS_H
#define MUB_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets (bytes)
 * ----------------------------------------------------------------------------- */
#define MUB_REG_ID                      0x000u
#define MUB_REG_CMD                     0x004u
#define MUB_REG_STATUS                  0x008u
#define MUB_REG_IRQ_STATUS              0x00Cu
#define MUB_REG_IRQ_ENABLE              0x010u
#define MUB_REG_ERROR                   0x014u
#define MUB_REG_TIME_LO                 0x018u
#define MUB_REG_TIME_HI                 0x01Cu
#define MUB_REG_TIME_LOAD_LO            0x020u
#define MUB_REG_TIME_LOAD_HI            0x024u
#define MUB_REG_TX_TIME_LO              0x028u
#define MUB_REG_TX_TIME_HI              0x02Cu
#define MUB_REG_COMMIT_TIME_LO          0x030u
#define MUB_REG_COMMIT_TIME_HI          0x034u
#define MUB_REG_RX_COUNTS               0x038u
#define MUB_REG_RX_TS_LO                0x03Cu
#define MUB_REG_RX_TS_HI                0x040u
#define MUB_REG_RX_STS                  0x044u
#define MUB_REG_RX_STS_CTR              0x048u
#define MUB_REG_RX_AOA                  0x04Cu
#define MUB_REG_TXS_INFO                0x050u
#define MUB_REG_TXS_TIME_LO             0x054u
#define MUB_REG_TXS_TIME_HI             0x058u
#define MUB_REG_TXS_ANT_TIME_LO         0x05Cu
#define MUB_REG_TXS_ANT_TIME_HI         0x060u
#define MUB_REG_TXS_POP                 0x064u
#define MUB_REG_RX_AOA_INFO             0x068u
#define MUB_REG_FRAME_CFG               0x080u
#define MUB_REG_RF_CFG                  0x084u
#define MUB_REG_ANT_DELAY               0x088u
#define MUB_REG_LISTEN_TIMEOUT          0x08Cu
#define MUB_REG_TURNAROUND              0x090u
#define MUB_REG_ACT_FRAME_CFG           0x0A0u
#define MUB_REG_ACT_RF_CFG              0x0A4u
#define MUB_REG_ACT_ANT_DELAY           0x0A8u
#define MUB_REG_ACT_LISTEN_TIMEOUT      0x0ACu
#define MUB_REG_ACT_TURNAROUND          0x0B0u
#define MUB_REG_ACT_STS_TX_CTR          0x0B4u
#define MUB_REG_ACT_STS_RX_CTR          0x0B8u
#define MUB_REG_DET_THRESHOLD           0x0C0u
#define MUB_REG_FP_CTRL                 0x0C4u
#define MUB_REG_AGC_CTRL                0x0C8u
#define MUB_REG_STS_CTRL                0x0CCu
#define MUB_REG_CIR_CTRL                0x0D0u
#define MUB_REG_CIR_RE                  0x0D4u
#define MUB_REG_CIR_IM                  0x0D8u
#define MUB_REG_CIR_INFO                0x0DCu
#define MUB_REG_AOA_CFG                 0x0E0u
#define MUB_REG_AOA_CAL                 0x0E4u
#define MUB_REG_AOA_CAL_CTRL            0x0E8u
#define MUB_REG_AOA_CAL_RES             0x0ECu
#define MUB_REG_STS_KEY0                0x100u
#define MUB_REG_STS_KEY1                0x104u
#define MUB_REG_STS_KEY2                0x108u
#define MUB_REG_STS_KEY3                0x10Cu
#define MUB_REG_STS_TX_V0               0x110u
#define MUB_REG_STS_TX_V1               0x114u
#define MUB_REG_STS_TX_V2               0x118u
#define MUB_REG_STS_TX_V3               0x11Cu
#define MUB_REG_STS_RX_V0               0x120u
#define MUB_REG_STS_RX_V1               0x124u
#define MUB_REG_STS_RX_V2               0x128u
#define MUB_REG_STS_RX_V3               0x12Cu

#define MUB_ID_VALUE                    0x4D554201u

/* -----------------------------------------------------------------------------
 * CMD
 * ----------------------------------------------------------------------------- */
#define MUB_CMD_TX_START_SHIFT          0u
#define MUB_CMD_TX_START_MASK           0x00000001u
#define MUB_CMD_TX_START_AT_SHIFT       1u
#define MUB_CMD_TX_START_AT_MASK        0x00000002u
#define MUB_CMD_RX_START_SHIFT          2u
#define MUB_CMD_RX_START_MASK           0x00000004u
#define MUB_CMD_RX_STOP_SHIFT           3u
#define MUB_CMD_RX_STOP_MASK            0x00000008u
#define MUB_CMD_ABORT_SHIFT             4u
#define MUB_CMD_ABORT_MASK              0x00000010u
#define MUB_CMD_COMMIT_SHIFT            8u
#define MUB_CMD_COMMIT_MASK             0x00000100u
#define MUB_CMD_COMMIT_AT_SHIFT         9u
#define MUB_CMD_COMMIT_AT_MASK          0x00000200u
#define MUB_CMD_TIME_LOAD_SHIFT         16u
#define MUB_CMD_TIME_LOAD_MASK          0x00010000u

/* -----------------------------------------------------------------------------
 * STATUS
 * ----------------------------------------------------------------------------- */
#define MUB_STATUS_STATE_SHIFT          0u
#define MUB_STATUS_STATE_MASK           0x00000007u
#define MUB_STATUS_PKT_READY_SHIFT      3u
#define MUB_STATUS_PKT_READY_MASK       0x00000008u
#define MUB_STATUS_PENDING_SHIFT        4u
#define MUB_STATUS_PENDING_MASK         0x00000010u
#define MUB_STATUS_TIMED_SHIFT          5u
#define MUB_STATUS_TIMED_MASK           0x00000020u
#define MUB_STATUS_GEN_SHIFT            8u
#define MUB_STATUS_GEN_MASK             0x0000FF00u
#define MUB_STATUS_TXS_COUNT_SHIFT      16u
#define MUB_STATUS_TXS_COUNT_MASK       0x000F0000u
#define MUB_STATUS_RF_TX_EN_SHIFT       20u
#define MUB_STATUS_RF_TX_EN_MASK        0x00100000u
#define MUB_STATUS_RF_RX_EN_SHIFT       21u
#define MUB_STATUS_RF_RX_EN_MASK        0x00200000u
#define MUB_STATUS_STS_READY_SHIFT      22u
#define MUB_STATUS_STS_READY_MASK       0x00400000u
#define MUB_STATUS_AOA_CAL_BUSY_SHIFT   23u
#define MUB_STATUS_AOA_CAL_BUSY_MASK    0x00800000u

/* STATUS.STATE values */
#define MUB_STATE_IDLE                  0u
#define MUB_STATE_TX_WAIT               1u
#define MUB_STATE_TX_SEND               2u
#define MUB_STATE_TURN                  3u
#define MUB_STATE_LISTEN                4u
#define MUB_STATE_RX_FRAME              5u
#define MUB_STATE_REARM                 6u

/* -----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------- */
#define MUB_IRQ_TX_DONE_SHIFT           0u
#define MUB_IRQ_TX_DONE_MASK            0x00000001u
#define MUB_IRQ_TX_FAIL_SHIFT           1u
#define MUB_IRQ_TX_FAIL_MASK            0x00000002u
#define MUB_IRQ_RX_ACQ_SHIFT            2u
#define MUB_IRQ_RX_ACQ_MASK             0x00000004u
#define MUB_IRQ_RX_SFD_SHIFT            3u
#define MUB_IRQ_RX_SFD_MASK             0x00000008u
#define MUB_IRQ_RX_DONE_SHIFT           4u
#define MUB_IRQ_RX_DONE_MASK            0x00000010u
#define MUB_IRQ_RX_HDR_ERR_SHIFT        5u
#define MUB_IRQ_RX_HDR_ERR_MASK         0x00000020u
#define MUB_IRQ_RX_TIMEOUT_SHIFT        6u
#define MUB_IRQ_RX_TIMEOUT_MASK         0x00000040u
#define MUB_IRQ_COMMIT_SHIFT            7u
#define MUB_IRQ_COMMIT_MASK             0x00000080u
#define MUB_IRQ_ABORT_SHIFT             8u
#define MUB_IRQ_ABORT_MASK              0x00000100u
#define MUB_IRQ_ERROR_SHIFT             9u
#define MUB_IRQ_ERROR_MASK              0x00000200u
#define MUB_IRQ_AOA_CAL_DONE_SHIFT      10u
#define MUB_IRQ_AOA_CAL_DONE_MASK       0x00000400u

/* -----------------------------------------------------------------------------
 * ERROR
 * ----------------------------------------------------------------------------- */
#define MUB_ERROR_TXS_OVERFLOW_SHIFT    0u
#define MUB_ERROR_TXS_OVERFLOW_MASK     0x00000001u
#define MUB_ERROR_CMD_IGNORED_SHIFT     1u
#define MUB_ERROR_CMD_IGNORED_MASK      0x00000002u
#define MUB_ERROR_RX_DROPPED_SHIFT      2u
#define MUB_ERROR_RX_DROPPED_MASK       0x00000004u
#define MUB_ERROR_RX_CUT_SHIFT          3u
#define MUB_ERROR_RX_CUT_MASK           0x00000008u
#define MUB_ERROR_STS_KEY_SHIFT         4u
#define MUB_ERROR_STS_KEY_MASK          0x00000010u
#define MUB_ERROR_STS_LIMIT_SHIFT       5u
#define MUB_ERROR_STS_LIMIT_MASK        0x00000020u

/* -----------------------------------------------------------------------------
 * Upper time words (TIME_HI, TIME_LOAD_HI, TX_TIME_HI, COMMIT_TIME_HI,
 * RX_TS_HI, TXS_TIME_HI, TXS_ANT_TIME_HI), time bits 39:32
 * ----------------------------------------------------------------------------- */
#define MUB_TIME_HI_SHIFT               0u
#define MUB_TIME_HI_MASK                0x000000FFu

/* -----------------------------------------------------------------------------
 * RX_COUNTS and RX_TS_HI
 * ----------------------------------------------------------------------------- */
#define MUB_RX_COUNTS_FRAMES_SHIFT       0u
#define MUB_RX_COUNTS_FRAMES_MASK        0x000000FFu
#define MUB_RX_COUNTS_HDR_ERRORS_SHIFT   8u
#define MUB_RX_COUNTS_HDR_ERRORS_MASK    0x0000FF00u
#define MUB_RX_COUNTS_FALSE_ALARMS_SHIFT 16u
#define MUB_RX_COUNTS_FALSE_ALARMS_MASK  0x00FF0000u
#define MUB_RX_COUNTS_DROPS_SHIFT        24u
#define MUB_RX_COUNTS_DROPS_MASK         0xFF000000u

#define MUB_RX_TS_INVALID_SHIFT         8u
#define MUB_RX_TS_INVALID_MASK          0x00000100u
#define MUB_RX_TS_FP_OFFSET_SHIFT       16u
#define MUB_RX_TS_FP_OFFSET_MASK        0xFFFF0000u

/* -----------------------------------------------------------------------------
 * RX_STS, RX_STS_CTR, ACT_STS_TX_CTR and ACT_STS_RX_CTR
 * ----------------------------------------------------------------------------- */
/* DIFF is signed, in 1/64 sample. */
#define MUB_RX_STS_DIFF_SHIFT           0u
#define MUB_RX_STS_DIFF_MASK            0x00000FFFu
#define MUB_RX_STS_QUALITY_SHIFT        16u
#define MUB_RX_STS_QUALITY_MASK         0x00FF0000u
#define MUB_RX_STS_FAIL_SHIFT           24u
#define MUB_RX_STS_FAIL_MASK            0x01000000u
#define MUB_RX_STS_AOA_INVALID_SHIFT    25u
#define MUB_RX_STS_AOA_INVALID_MASK     0x02000000u
#define MUB_RX_STS_AOA_CLIP_SHIFT       26u
#define MUB_RX_STS_AOA_CLIP_MASK        0x04000000u

#define MUB_RX_STS_CTR_SHIFT            0u
#define MUB_RX_STS_CTR_MASK             0xFFFFFFFFu
#define MUB_ACT_STS_CTR_SHIFT           0u
#define MUB_ACT_STS_CTR_MASK            0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * TXS_INFO
 * ----------------------------------------------------------------------------- */
#define MUB_TXS_VALID_SHIFT             0u
#define MUB_TXS_VALID_MASK              0x00000001u
#define MUB_TXS_RESULT_SHIFT            1u
#define MUB_TXS_RESULT_MASK             0x0000000Eu
#define MUB_TXS_ANT_SHIFT               4u
#define MUB_TXS_ANT_MASK                0x00000010u
#define MUB_TXS_GEN_SHIFT               8u
#define MUB_TXS_GEN_MASK                0x0000FF00u
#define MUB_TXS_OCTETS_SHIFT            16u
#define MUB_TXS_OCTETS_MASK             0x07FF0000u
#define MUB_TXS_COUNT_SHIFT             28u
#define MUB_TXS_COUNT_MASK              0xF0000000u

/* TXS_INFO.RESULT values */
#define MUB_TXS_RESULT_SENT             0u
#define MUB_TXS_RESULT_LATE             1u
#define MUB_TXS_RESULT_NO_PACKET        2u
#define MUB_TXS_RESULT_BAD_LEN          3u
#define MUB_TXS_RESULT_ABORTED          4u

/* -----------------------------------------------------------------------------
 * Shadow and active bank
 * ----------------------------------------------------------------------------- */
#define MUB_FRAME_CFG_RATE_SHIFT        0u
#define MUB_FRAME_CFG_RATE_MASK         0x00000007u
#define MUB_FRAME_CFG_MHR_LEN_SHIFT     4u
#define MUB_FRAME_CFG_MHR_LEN_MASK      0x000001F0u
#define MUB_FRAME_CFG_STS_MODE_SHIFT    12u
#define MUB_FRAME_CFG_STS_MODE_MASK     0x00001000u
#define MUB_FRAME_CFG_STS_SEG_SHIFT     13u
#define MUB_FRAME_CFG_STS_SEG_MASK      0x00006000u
#define MUB_FRAME_CFG_AOA_MODE_SHIFT    15u
#define MUB_FRAME_CFG_AOA_MODE_MASK     0x00008000u
#define MUB_FRAME_CFG_N_REP_SHIFT       16u
#define MUB_FRAME_CFG_N_REP_MASK        0x00FF0000u
#define MUB_FRAME_CFG_N_CIR_SHIFT       24u
#define MUB_FRAME_CFG_N_CIR_MASK        0x7F000000u

#define MUB_RF_CFG_ANT_SEL_SHIFT        0u
#define MUB_RF_CFG_ANT_SEL_MASK         0x00000001u
#define MUB_RF_CFG_CARRIER_RATIO2_SHIFT 8u
#define MUB_RF_CFG_CARRIER_RATIO2_MASK  0x00001F00u
#define MUB_RF_CFG_RX_CONTINUOUS_SHIFT  16u
#define MUB_RF_CFG_RX_CONTINUOUS_MASK   0x00010000u
#define MUB_RF_CFG_RX_REARM_SHIFT       17u
#define MUB_RF_CFG_RX_REARM_MASK        0x00020000u
#define MUB_RF_CFG_TURNAROUND_EN_SHIFT  18u
#define MUB_RF_CFG_TURNAROUND_EN_MASK   0x00040000u

#define MUB_ANT_DELAY0_SHIFT            0u
#define MUB_ANT_DELAY0_MASK             0x0000FFFFu
#define MUB_ANT_DELAY1_SHIFT            16u
#define MUB_ANT_DELAY1_MASK             0xFFFF0000u

#define MUB_LISTEN_TIMEOUT_SHIFT        0u
#define MUB_LISTEN_TIMEOUT_MASK         0xFFFFFFFFu

#define MUB_TURNAROUND_DELAY_SHIFT      0u
#define MUB_TURNAROUND_DELAY_MASK       0x00FFFFFFu

/* STS_KEYi, STS_TX_Vi and STS_RX_Vi hold bytes 4i to 4i + 3 of their value,
 * byte 4i in bits 31:24, so word 3 of a counter value holds V[31:0]. */

/* Limits of the frame settings; a write that leaves a field outside them
 * ends with PSLVERR and changes nothing. N_REP must also be at least
 * N_CIR + MUB_LIMIT_N_REP_MARGIN, and N_CIR even. */
#define MUB_LIMIT_RATE_MAX              5u
#define MUB_LIMIT_MHR_LEN_MAX           16u
#define MUB_LIMIT_N_REP_MIN             16u
#define MUB_LIMIT_N_REP_MAX             128u
#define MUB_LIMIT_N_CIR_MIN             2u
#define MUB_LIMIT_N_CIR_MAX             64u
#define MUB_LIMIT_N_REP_MARGIN          8u
#define MUB_LIMIT_CARRIER_RATIO2_MIN    6u
#define MUB_LIMIT_CARRIER_RATIO2_MAX    16u
#define MUB_LIMIT_STS_SEG_MAX           2u

/* -----------------------------------------------------------------------------
 * Live settings
 * ----------------------------------------------------------------------------- */
#define MUB_DET_THRESHOLD_SHIFT         0u
#define MUB_DET_THRESHOLD_MASK          0x0000FFFFu

#define MUB_FP_FACTOR_SHIFT             0u
#define MUB_FP_FACTOR_MASK              0x000000FFu
#define MUB_FP_WINDOW_SHIFT             8u
#define MUB_FP_WINDOW_MASK              0x00007F00u

#define MUB_AGC_ENABLE_SHIFT            0u
#define MUB_AGC_ENABLE_MASK             0x00000001u
#define MUB_AGC_TARGET_SHIFT            8u
#define MUB_AGC_TARGET_MASK             0x0000FF00u
#define MUB_AGC_BLANK_SHIFT             16u
#define MUB_AGC_BLANK_MASK              0x003F0000u
#define MUB_AGC_GAIN_MANUAL_SHIFT       24u
#define MUB_AGC_GAIN_MANUAL_MASK        0x3F000000u

#define MUB_STS_CTRL_THRESH_SHIFT       0u
#define MUB_STS_CTRL_THRESH_MASK        0x000000FFu
#define MUB_STS_CTRL_MIN_QUAL_SHIFT     8u
#define MUB_STS_CTRL_MIN_QUAL_MASK      0x0000FF00u
#define MUB_STS_CTRL_TOL_SHIFT          16u
#define MUB_STS_CTRL_TOL_MASK           0x07FF0000u
#define MUB_STS_CTRL_FLOOR_SHIFT        28u
#define MUB_STS_CTRL_FLOOR_MASK         0x70000000u

/* -----------------------------------------------------------------------------
 * Angle of arrival
 * ----------------------------------------------------------------------------- */
/* PDOA, ANGLE, PHASE and MEAN are signed, in 2^-16 cycle. SPACING is the
 * wavelength over the antenna spacing, unsigned 2.14, so 0x8000 is
 * half-wave spacing. MAG0 and MAG1 are in lag units divided by 64. */
#define MUB_RX_AOA_PDOA_SHIFT           0u
#define MUB_RX_AOA_PDOA_MASK            0x0000FFFFu
#define MUB_RX_AOA_ANGLE_SHIFT          16u
#define MUB_RX_AOA_ANGLE_MASK           0xFFFF0000u

#define MUB_RX_AOA_INFO_MAG0_SHIFT      0u
#define MUB_RX_AOA_INFO_MAG0_MASK       0x0000FFFFu
#define MUB_RX_AOA_INFO_MAG1_SHIFT      16u
#define MUB_RX_AOA_INFO_MAG1_MASK       0xFFFF0000u

#define MUB_AOA_CFG_SPACING_SHIFT       0u
#define MUB_AOA_CFG_SPACING_MASK        0x0000FFFFu

#define MUB_AOA_CAL_PHASE_SHIFT         0u
#define MUB_AOA_CAL_PHASE_MASK          0x0000FFFFu

/* START reads zero. LOG2N from 9 to 15 acts as 8. */
#define MUB_AOA_CAL_CTRL_START_SHIFT    0u
#define MUB_AOA_CAL_CTRL_START_MASK     0x00000001u
#define MUB_AOA_CAL_CTRL_LOAD_SHIFT     1u
#define MUB_AOA_CAL_CTRL_LOAD_MASK      0x00000002u
#define MUB_AOA_CAL_CTRL_LOG2N_SHIFT    4u
#define MUB_AOA_CAL_CTRL_LOG2N_MASK     0x000000F0u

#define MUB_AOA_CAL_RES_MEAN_SHIFT      0u
#define MUB_AOA_CAL_RES_MEAN_MASK       0x0000FFFFu
#define MUB_AOA_CAL_RES_COHERENCE_SHIFT 16u
#define MUB_AOA_CAL_RES_COHERENCE_MASK  0x00FF0000u
#define MUB_AOA_CAL_RES_DONE_SHIFT      31u
#define MUB_AOA_CAL_RES_DONE_MASK       0x80000000u

/* -----------------------------------------------------------------------------
 * Channel estimate readout
 * ----------------------------------------------------------------------------- */
/* A CIR_RE read returns the real part of bin BIN and captures the imaginary
 * part, and the CIR_IM read after it advances BIN. Both rails are 24-bit
 * values sign-extended to 32 bits. */
#define MUB_CIR_CTRL_BIN_SHIFT          0u
#define MUB_CIR_CTRL_BIN_MASK           0x000003FFu

#define MUB_CIR_RE_SHIFT                0u
#define MUB_CIR_RE_MASK                 0xFFFFFFFFu
#define MUB_CIR_IM_SHIFT                0u
#define MUB_CIR_IM_MASK                 0xFFFFFFFFu

#define MUB_CIR_INFO_PEAK_BIN_SHIFT     0u
#define MUB_CIR_INFO_PEAK_BIN_MASK      0x000003FFu
#define MUB_CIR_INFO_PAIRS_SHIFT        16u
#define MUB_CIR_INFO_PAIRS_MASK         0x007F0000u
#define MUB_CIR_INFO_VALID_SHIFT        24u
#define MUB_CIR_INFO_VALID_MASK         0x01000000u

#endif /* MUB_REGS_H */
