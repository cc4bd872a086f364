/* xt register map */
#ifndef XT_REGS_H
#define XT_REGS_H

/* Global registers */
#define XT_ID                      0x000u
#define XT_STATUS                  0x004u
#define XT_IRQ_STATUS              0x008u
#define XT_IRQ_ENABLE              0x00Cu
#define XT_REQUANT                 0x010u
#define XT_SAT_COUNT               0x014u
#define XT_TIME_LO                 0x018u
#define XT_TIME_HI                 0x01Cu
#define XT_BANK_ERROR              0x020u
#define XT_RECORD_DROPS            0x024u
#define XT_CAPTURE_DROPS           0x028u
#define XT_TRK_DROPS               0x02Cu
#define XT_TRK_OVERLAPS            0x030u
#define XT_TRK_CMD                 0x034u
#define XT_TRK_TRACKED             0x038u

#define XT_ID_VALUE                0x58540105u
#define XT_ID_BLOCK_SHIFT          16
#define XT_ID_BLOCK_MASK           0xFFFF0000u
#define XT_ID_MAJOR_SHIFT          8
#define XT_ID_MAJOR_MASK           0x0000FF00u
#define XT_ID_MINOR_SHIFT          0
#define XT_ID_MINOR_MASK           0x000000FFu
#define XT_VERSION_MAJOR           1u
#define XT_VERSION_MINOR           5u

#define XT_STATUS_LINK_BUSY_SHIFT  0
#define XT_STATUS_LINK_BUSY_MASK   0x000000FFu
#define XT_STATUS_ENGINE_BUSY_SHIFT 8
#define XT_STATUS_ENGINE_BUSY_MASK 0x00000100u

#define XT_REQUANT_SHIFT_SHIFT     0
#define XT_REQUANT_SHIFT_MASK      0x00000007u

#define XT_TIME_HI_SHIFT           0
#define XT_TIME_HI_MASK            0x0000FFFFu

#define XT_BANK_ERROR_SHIFT        1
#define XT_BANK_ERROR_MASK         0x0000003Eu

/* Interrupt bits of IRQ_STATUS and IRQ_ENABLE */
#define XT_IRQ_ACQ_DONE            0
#define XT_IRQ_NOT_FOUND           1
#define XT_IRQ_ABORTED             2
#define XT_IRQ_REJECTED            3
#define XT_IRQ_LOCK_LOST           4
#define XT_IRQ_RECORD_DROP         5
#define XT_IRQ_BANK_ERROR          6
#define XT_IRQ_CAPTURE_DROP        7
#define XT_IRQ_TRK_DROP            8
#define XT_IRQ_MASK                0x000001FFu

/* Code configuration of link l */
#define XT_CODE_BASE(l)            (0x100u + 0x10u * (unsigned)(l))
#define XT_CODE_TAPS(l)            (XT_CODE_BASE(l) + 0x0u)
#define XT_CODE_DEGREE(l)          (XT_CODE_BASE(l) + 0x4u)
#define XT_CODE_INIT(l)            (XT_CODE_BASE(l) + 0x8u)
#define XT_CODE_LENGTH(l)          (XT_CODE_BASE(l) + 0xCu)

#define XT_CODE_TAPS_MASK          0x01FFFFFFu
#define XT_CODE_DEGREE_MASK        0x0000001Fu
#define XT_CODE_INIT_MASK          0x01FFFFFFu
#define XT_CODE_LENGTH_MASK        0x01FFFFFFu

#define XT_CODE_TAPS_RESET         0x00010004u
#define XT_CODE_DEGREE_RESET       17u
#define XT_CODE_INIT_RESET         0x0001FFFFu
#define XT_CODE_LENGTH_RESET       131071u

/* Job submission */
#define XT_JOB_CTRL                0x200u
#define XT_JOB_STEP                0x204u
#define XT_JOB_WIN_START           0x208u
#define XT_JOB_WIN_SPAN            0x20Cu
#define XT_JOB_REF_TIME_LO         0x210u
#define XT_JOB_REF_TIME_HI         0x214u
#define XT_JOB_CENTER_FCW          0x218u
#define XT_JOB_STEP_FCW            0x21Cu
#define XT_JOB_BINS                0x220u
#define XT_JOB_EXCL                0x224u
#define XT_JOB_PEAK_THR            0x228u
#define XT_JOB_CONF_THR            0x22Cu
#define XT_JOB_BUDGET              0x230u
#define XT_JOB_CMD                 0x234u
#define XT_JOB_RESULT              0x238u
#define XT_JOB_EXCISE              0x23Cu

#define XT_JOB_CTRL_LINK_SHIFT     0
#define XT_JOB_CTRL_LINK_MASK      0x00000007u
#define XT_JOB_CTRL_LOG2N_SHIFT    4
#define XT_JOB_CTRL_LOG2N_MASK     0x000000F0u
#define XT_JOB_CTRL_F_SHIFT        8
#define XT_JOB_CTRL_F_MASK         0x00003F00u
#define XT_JOB_CTRL_LOG2K_SHIFT    16
#define XT_JOB_CTRL_LOG2K_MASK     0x00030000u
#define XT_JOB_CTRL_NTH_SHIFT      20
#define XT_JOB_CTRL_NTH_MASK       0x00700000u
#define XT_JOB_CTRL_HANDOFF_SHIFT  24
#define XT_JOB_CTRL_HANDOFF_MASK   0x01000000u
#define XT_JOB_CTRL_LOG2P_SHIFT    25
#define XT_JOB_CTRL_LOG2P_MASK     0x06000000u
/* Reserved for code-Doppler compensation, without effect in this version */
#define XT_JOB_CTRL_CDC_SHIFT      27
#define XT_JOB_CTRL_CDC_MASK       0x08000000u

#define XT_JOB_STEP_MASK           0x01FFFFFFu
#define XT_JOB_WIN_START_MASK      0x01FFFFFFu
#define XT_JOB_WIN_SPAN_MASK       0x01FFFFFFu
#define XT_JOB_REF_TIME_HI_MASK    0x0000FFFFu
#define XT_JOB_BINS_MASK           0x000000FFu
#define XT_JOB_EXCL_MASK           0x00003FFFu
#define XT_JOB_PEAK_THR_MASK       0x0000FFFFu

#define XT_JOB_CMD_SUBMIT_SHIFT    0
#define XT_JOB_CMD_SUBMIT_MASK     0x00000001u
#define XT_JOB_CMD_ABORT_SHIFT     1
#define XT_JOB_CMD_ABORT_MASK      0x00000002u
#define XT_JOB_CMD_LINK_SHIFT      4
#define XT_JOB_CMD_LINK_MASK       0x00000070u

#define XT_JOB_RESULT_ACCEPTED_SHIFT 0
#define XT_JOB_RESULT_ACCEPTED_MASK  0x00000001u
#define XT_JOB_RESULT_REJECTED_SHIFT 1
#define XT_JOB_RESULT_REJECTED_MASK  0x00000002u
#define XT_JOB_RESULT_REASON_SHIFT   4
#define XT_JOB_RESULT_REASON_MASK    0x000000F0u
#define XT_JOB_RESULT_ANSWERED_SHIFT 8
#define XT_JOB_RESULT_ANSWERED_MASK  0x00000100u
#define XT_JOB_RESULT_REASON4_SHIFT  9
#define XT_JOB_RESULT_REASON4_MASK   0x00000200u

/* Full rejection reason of a JOB_RESULT value */
#define XT_JOB_RESULT_REASON(v) ((((v) & XT_JOB_RESULT_REASON_MASK) >> XT_JOB_RESULT_REASON_SHIFT) | \
                                 (((v) & XT_JOB_RESULT_REASON4_MASK) >> (XT_JOB_RESULT_REASON4_SHIFT - 4)))

#define XT_JOB_EXCISE_ON_SHIFT     0
#define XT_JOB_EXCISE_ON_MASK      0x00000001u
#define XT_JOB_EXCISE_THR_SHIFT    8
#define XT_JOB_EXCISE_THR_MASK     0x0000FF00u
#define XT_EXCISE_THR_MIN          0x40u

/* Rejection reasons */
#define XT_REASON_NONE             0u
#define XT_REASON_LOG2N            1u
#define XT_REASON_F                2u
#define XT_REASON_K                3u
#define XT_REASON_NTH              4u
#define XT_REASON_COVERAGE         5u
#define XT_REASON_STEP_ZERO        6u
#define XT_REASON_STEP_LARGE       7u
#define XT_REASON_THRESHOLD        8u
#define XT_REASON_LINK_BUSY        9u
#define XT_REASON_BINS             10u
#define XT_REASON_SPAN             11u
#define XT_REASON_CODE             12u
#define XT_REASON_EXCL             13u
#define XT_REASON_TRACKED          14u
#define XT_REASON_PULL_IN          15u
#define XT_REASON_EXC_THR          16u
#define XT_REASON_FOLD             17u
#define XT_REASON_FOLD_NTH         18u
#define XT_REASON_FOLD_COVER       19u
#define XT_REASON_FOLD_EXCISE      20u
/* Reserved, never reported in this version */
#define XT_REASON_CDC_LIMIT        21u

/* Largest JOB_STEP_FCW of a handoff job, 2^(31 - log2 N - log2 K) */
#define XT_HANDOFF_STEP_MAX(log2n, log2k) (0x80000000u >> ((unsigned)(log2n) + (unsigned)(log2k)))

/* Results of link l */
#define XT_RES_BASE(l)             (0x400u + 0x20u * (unsigned)(l))
#define XT_RES_STATE(l)            (XT_RES_BASE(l) + 0x00u)
#define XT_RES_CHIPS(l)            (XT_RES_BASE(l) + 0x04u)
#define XT_RES_FRAC(l)             (XT_RES_BASE(l) + 0x08u)
#define XT_RES_FCW(l)              (XT_RES_BASE(l) + 0x0Cu)
#define XT_RES_BIN(l)              (XT_RES_BASE(l) + 0x10u)
#define XT_RES_TIME_LO(l)          (XT_RES_BASE(l) + 0x14u)
#define XT_RES_TIME_HI(l)          (XT_RES_BASE(l) + 0x18u)
#define XT_RES_CYCLES(l)           (XT_RES_BASE(l) + 0x1Cu)

#define XT_RES_STATE_STATE_SHIFT   0
#define XT_RES_STATE_STATE_MASK    0x00000007u
#define XT_RES_STATE_NS_SHIFT      8
#define XT_RES_STATE_NS_MASK       0x00000700u
#define XT_RES_STATE_SEGMENT_SHIFT 16
#define XT_RES_STATE_SEGMENT_MASK  0x00FF0000u
#define XT_RES_STATE_REASON_SHIFT  28
#define XT_RES_STATE_REASON_MASK   0xF0000000u
#define XT_RES_STATE_REASON4_SHIFT 27
#define XT_RES_STATE_REASON4_MASK  0x08000000u
#define XT_RES_STATE_REASON(v) ((((v) & XT_RES_STATE_REASON_MASK) >> XT_RES_STATE_REASON_SHIFT) | \
                                (((v) & XT_RES_STATE_REASON4_MASK) >> (XT_RES_STATE_REASON4_SHIFT - 4)))
#define XT_RES_CHIPS_MASK          0x01FFFFFFu
#define XT_RES_FRAC_MASK           0x000000FFu
#define XT_RES_BIN_MASK            0x000000FFu
#define XT_RES_TIME_HI_MASK        0x0000FFFFu

/* Excision result of link l */
#define XT_RES_EXCISE(l)           (0x500u + 0x4u * (unsigned)(l))
#define XT_RES_EXCISE_ON_SHIFT     0
#define XT_RES_EXCISE_ON_MASK      0x00000001u
#define XT_RES_EXCISE_SHIFT_SHIFT  8
#define XT_RES_EXCISE_SHIFT_MASK   0x00001F00u
#define XT_RES_EXCISE_ZEROED_SHIFT 16
#define XT_RES_EXCISE_ZEROED_MASK  0x7FFF0000u

/* Job states */
#define XT_JSTATE_IDLE             0u
#define XT_JSTATE_QUEUED           1u
#define XT_JSTATE_ACTIVE           2u
#define XT_JSTATE_DETECTED         3u
#define XT_JSTATE_NOT_FOUND        4u
#define XT_JSTATE_ABORTED          5u
#define XT_JSTATE_ERROR            6u
#define XT_JSTATE_REJECTED         7u

/* Tracking commands */
#define XT_TRK_CMD_COMMIT_SHIFT    0
#define XT_TRK_CMD_COMMIT_MASK     0x00000001u
#define XT_TRK_CMD_STOP_SHIFT      1
#define XT_TRK_CMD_STOP_MASK       0x00000002u
#define XT_TRK_CMD_LINK_SHIFT      4
#define XT_TRK_CMD_LINK_MASK       0x00000070u

/* Tracking settings and status of link l, staged until XT_TRK_CMD commits them */
#define XT_TRK_BASE(l)             (0x600u + 0x20u * (unsigned)(l))
#define XT_TRK_PERIODS(l)          (XT_TRK_BASE(l) + 0x00u)
#define XT_TRK_GAINS(l)            (XT_TRK_BASE(l) + 0x04u)
#define XT_TRK_AID(l)              (XT_TRK_BASE(l) + 0x08u)
#define XT_TRK_PLL_THR(l)          (XT_TRK_BASE(l) + 0x0Cu)
#define XT_TRK_CN0_THR(l)          (XT_TRK_BASE(l) + 0x10u)
#define XT_TRK_LOCK_COUNT(l)       (XT_TRK_BASE(l) + 0x14u)
#define XT_TRK_STATUS(l)           (XT_TRK_BASE(l) + 0x18u)
#define XT_TRK_FREQ_THR(l)         (XT_TRK_BASE(l) + 0x1Cu)

#define XT_TRK_PERIODS_T_SHIFT     0
#define XT_TRK_PERIODS_T_MASK      0x0000000Fu
#define XT_TRK_PERIODS_PULL_SHIFT  8
#define XT_TRK_PERIODS_PULL_MASK   0x00000F00u
#define XT_TRK_PERIODS_MIN_SHIFT_SHIFT 16
#define XT_TRK_PERIODS_MIN_SHIFT_MASK  0x000F0000u
#define XT_TRK_GAINS_KD_SHIFT      0
#define XT_TRK_GAINS_KD_MASK       0x0000000Fu
#define XT_TRK_GAINS_KP_SHIFT      8
#define XT_TRK_GAINS_KP_MASK       0x00000F00u
#define XT_TRK_GAINS_KI_SHIFT      16
#define XT_TRK_GAINS_KI_MASK       0x000F0000u
#define XT_TRK_GAINS_KS_SHIFT      20
#define XT_TRK_GAINS_KS_MASK       0x00F00000u
#define XT_TRK_GAINS_KF_SHIFT      24
#define XT_TRK_GAINS_KF_MASK       0x0F000000u
#define XT_TRK_GAINS_KF_LIVE_SHIFT 28
#define XT_TRK_GAINS_KF_LIVE_MASK  0xF0000000u
#define XT_TRK_GAINS_MASK          0xFFFF0F0Fu
#define XT_TRK_PLL_THR_MASK        0x0000FFFFu
#define XT_TRK_CN0_THR_TRACK_SHIFT 0
#define XT_TRK_CN0_THR_TRACK_MASK  0x0000FFFFu
#define XT_TRK_CN0_THR_PULL_SHIFT  16
#define XT_TRK_CN0_THR_PULL_MASK   0xFFFF0000u
#define XT_TRK_CN0_THR_MASK        0xFFFFFFFFu
#define XT_TRK_LOCK_COUNT_CODE_SHIFT 0
#define XT_TRK_LOCK_COUNT_CODE_MASK  0x000000FFu
#define XT_TRK_LOCK_COUNT_GAIN_RUN_SHIFT 8
#define XT_TRK_LOCK_COUNT_GAIN_RUN_MASK  0x00000F00u
#define XT_TRK_LOCK_COUNT_LOSE_RUN_SHIFT 12
#define XT_TRK_LOCK_COUNT_LOSE_RUN_MASK  0x0000F000u
#define XT_TRK_LOCK_COUNT_MASK     0x0000FFFFu
#define XT_TRK_FREQ_THR_THR_SHIFT  0
#define XT_TRK_FREQ_THR_THR_MASK   0x00FFFFFFu
#define XT_TRK_FREQ_THR_N_MIN_SHIFT 24
#define XT_TRK_FREQ_THR_N_MIN_MASK  0x0F000000u
#define XT_TRK_FREQ_THR_N_FLOOR_SHIFT 28
#define XT_TRK_FREQ_THR_N_FLOOR_MASK  0xF0000000u
#define XT_TRK_FREQ_THR_MASK       0xFFFFFFFFu

#define XT_TRK_PERIODS_RESET       0x00020A0Au
#define XT_TRK_GAINS_RESET         0x12340202u
#define XT_TRK_PLL_THR_RESET       0x00001000u
#define XT_TRK_CN0_THR_RESET       0xFFA8FFA0u
#define XT_TRK_LOCK_COUNT_RESET    0x00003308u
#define XT_TRK_FREQ_THR_RESET      0xF6007482u

#define XT_TRK_STATUS_STATE_SHIFT  0
#define XT_TRK_STATUS_STATE_MASK   0x00000007u
#define XT_TRK_STATUS_CODE_LOCK_SHIFT 4
#define XT_TRK_STATUS_CODE_LOCK_MASK  0x00000010u
#define XT_TRK_STATUS_CARRIER_LOCK_SHIFT 5
#define XT_TRK_STATUS_CARRIER_LOCK_MASK  0x00000020u
#define XT_TRK_STATUS_COARSE_SHIFT 6
#define XT_TRK_STATUS_COARSE_MASK  0x00000040u
#define XT_TRK_STATUS_SKIPPED_SHIFT 8
#define XT_TRK_STATUS_SKIPPED_MASK  0x0000FF00u
#define XT_TRK_STATUS_CN0_SHIFT    16
#define XT_TRK_STATUS_CN0_MASK     0xFFFF0000u

/* Tracking states */
#define XT_TSTATE_OFF              0u
#define XT_TSTATE_HANDOFF          1u
#define XT_TSTATE_PULL             2u
#define XT_TSTATE_TRACK            3u
#define XT_TSTATE_LOST             4u

/* Acquisition record, four 64-bit beats */
#define XT_REC_BEATS               4
#define XT_REC_TYPE_ACQ            0x41u
#define XT_REC0_TYPE_SHIFT         56
#define XT_REC0_TYPE_MASK          0xFF00000000000000ull
#define XT_REC0_LINK_SHIFT         53
#define XT_REC0_LINK_MASK          0x00E0000000000000ull
#define XT_REC0_STATE_SHIFT        48
#define XT_REC0_STATE_MASK         0x0007000000000000ull
#define XT_REC0_TIME_SHIFT         0
#define XT_REC0_TIME_MASK          0x0000FFFFFFFFFFFFull
#define XT_REC1_FCW_SHIFT          32
#define XT_REC1_FCW_MASK           0xFFFFFFFF00000000ull
#define XT_REC1_BIN_SHIFT          24
#define XT_REC1_BIN_MASK           0x00000000FF000000ull
#define XT_REC1_NS_SHIFT           16
#define XT_REC1_NS_MASK            0x0000000000070000ull
#define XT_REC1_SEGMENT_SHIFT      8
#define XT_REC1_SEGMENT_MASK       0x000000000000FF00ull
#define XT_REC2_CHIPS_SHIFT        8
#define XT_REC2_CHIPS_MASK         0x00000001FFFFFF00ull
#define XT_REC2_FRAC_SHIFT         0
#define XT_REC2_FRAC_MASK          0x00000000000000FFull
#define XT_REC3_CYCLES_SHIFT       32
#define XT_REC3_CYCLES_MASK        0xFFFFFFFF00000000ull
#define XT_REC3_METRIC_SHIFT       0
#define XT_REC3_METRIC_MASK        0x00000000FFFFFFFFull

/* Measurement record, four 64-bit beats */
#define XT_REC_TYPE_TRK            0x54u
#define XT_MREC0_STATE_SHIFT       50
#define XT_MREC0_STATE_MASK        0x001C000000000000ull
#define XT_MREC0_OVERLAP_SHIFT     49
#define XT_MREC0_OVERLAP_MASK      0x0002000000000000ull
#define XT_MREC0_COARSE_SHIFT      48
#define XT_MREC0_COARSE_MASK       0x0001000000000000ull
#define XT_MREC1_CHIPS_SHIFT       32
#define XT_MREC1_CHIPS_MASK        0x01FFFFFF00000000ull
#define XT_MREC1_FRAC_SHIFT        0
#define XT_MREC1_FRAC_MASK         0x00000000FFFFFFFFull
#define XT_MREC2_CPHASE_SHIFT      32
#define XT_MREC2_CPHASE_MASK       0xFFFFFFFF00000000ull
#define XT_MREC2_FCW_SHIFT         0
#define XT_MREC2_FCW_MASK          0x00000000FFFFFFFFull
#define XT_MREC3_RATE_SHIFT        30
#define XT_MREC3_RATE_MASK         0xFFFFFFFFC0000000ull
#define XT_MREC3_CODE_LOCK_SHIFT   17
#define XT_MREC3_CODE_LOCK_MASK    0x0000000000020000ull
#define XT_MREC3_CARRIER_LOCK_SHIFT 16
#define XT_MREC3_CARRIER_LOCK_MASK 0x0000000000010000ull
#define XT_MREC3_CN0_SHIFT         0
#define XT_MREC3_CN0_MASK          0x000000000000FFFFull

#endif /* XT_REGS_H */
