/* Coldwater-DEMOD register map. Masks are given in place, so (value & MASK) >> SHIFT reads a field. */
#ifndef CW_DEMOD_REGS_H
#define CW_DEMOD_REGS_H

/* Windows */
#define CW_CHAN_MAX                        15u
#define CW_CHAN_WINDOW_SIZE                0x1000u
#define CW_CHAN_BASE(c)                    (0x1000u * ((unsigned)(c) + 1u))

/* Global window */
#define CW_ID_OFFSET                       0x000u
#define CW_ID_VALUE_SHIFT                  0u
#define CW_ID_VALUE_MASK                   0xFFFFFFFFu
#define CW_ID_RESET                        0x4357444Du

#define CW_VERSION_OFFSET                  0x004u
#define CW_VERSION_MINOR_SHIFT             0u
#define CW_VERSION_MINOR_MASK              0x000000FFu
#define CW_VERSION_MAJOR_SHIFT             8u
#define CW_VERSION_MAJOR_MASK              0x0000FF00u
#define CW_VERSION_RESET                   0x00000102u

#define CW_CHAN_COUNT_OFFSET               0x008u
#define CW_CHAN_COUNT_VALUE_SHIFT          0u
#define CW_CHAN_COUNT_VALUE_MASK           0x0000000Fu
#define CW_CHAN_COUNT_DEFAULT              4u

#define CW_POWER_OFFSET                    0x010u
#define CW_POWER_CHAN_SHIFT(c)             (2u * (unsigned)(c))
#define CW_POWER_CHAN_MASK(c)              (0x3u << CW_POWER_CHAN_SHIFT(c))
#define CW_POWER_RESET                     0x00000000u
#define CW_POWER_OFF                       0u
#define CW_POWER_HOLD                      1u
#define CW_POWER_RUN                       2u

#define CW_SOFT_RESET_OFFSET               0x014u
#define CW_SOFT_RESET_CHAN_SHIFT(c)        ((unsigned)(c))
#define CW_SOFT_RESET_CHAN_MASK(c)         (0x1u << CW_SOFT_RESET_CHAN_SHIFT(c))
#define CW_SOFT_RESET_RESET(n)             ((1u << (unsigned)(n)) - 1u)

#define CW_IRQ_SUMMARY_OFFSET              0x018u
#define CW_IRQ_SUMMARY_CHAN_SHIFT(c)       ((unsigned)(c))
#define CW_IRQ_SUMMARY_CHAN_MASK(c)        (0x1u << CW_IRQ_SUMMARY_CHAN_SHIFT(c))
#define CW_IRQ_SUMMARY_RESET               0x00000000u

#define CW_IRQ_SUMMARY_ENABLE_OFFSET       0x01Cu
#define CW_IRQ_SUMMARY_ENABLE_CHAN_SHIFT(c) ((unsigned)(c))
#define CW_IRQ_SUMMARY_ENABLE_CHAN_MASK(c) (0x1u << CW_IRQ_SUMMARY_ENABLE_CHAN_SHIFT(c))
#define CW_IRQ_SUMMARY_ENABLE_RESET(n)     ((1u << (unsigned)(n)) - 1u)

/* Channel configuration shadows, offsets within a channel window */
#define CW_MODE_OFFSET                     0x000u
#define CW_MODE_VALUE_SHIFT                0u
#define CW_MODE_VALUE_MASK                 0x00000007u
#define CW_MODE_RESET                      0x00000000u
#define CW_MODE_SOQPSK_MIL                 0u
#define CW_MODE_SOQPSK_TG                  1u
#define CW_MODE_PCMFM                      2u
#define CW_MODE_ARTM                       3u

#define CW_INGRESS_OFFSET                  0x004u
#define CW_INGRESS_DC_SHIFT_SHIFT          0u
#define CW_INGRESS_DC_SHIFT_MASK           0x0000000Fu
#define CW_INGRESS_AGC_ENABLE_SHIFT        8u
#define CW_INGRESS_AGC_ENABLE_MASK         0x00000100u
#define CW_INGRESS_RESET                   0x00000000u

#define CW_AGC_GAIN_INIT_OFFSET            0x008u
#define CW_AGC_GAIN_INIT_VALUE_SHIFT       0u
#define CW_AGC_GAIN_INIT_VALUE_MASK        0x0000FFFFu
#define CW_AGC_GAIN_INIT_RESET             0x00001000u

#define CW_AGC_GAIN_LIMIT_OFFSET           0x00Cu
#define CW_AGC_GAIN_LIMIT_MIN_SHIFT        0u
#define CW_AGC_GAIN_LIMIT_MIN_MASK         0x0000FFFFu
#define CW_AGC_GAIN_LIMIT_MAX_SHIFT        16u
#define CW_AGC_GAIN_LIMIT_MAX_MASK         0xFFFF0000u
#define CW_AGC_GAIN_LIMIT_RESET            0xFFFF0000u

#define CW_AGC_REFERENCE_OFFSET            0x010u
#define CW_AGC_REFERENCE_VALUE_SHIFT       0u
#define CW_AGC_REFERENCE_VALUE_MASK        0x00FFFFFFu
#define CW_AGC_REFERENCE_RESET             0x00000000u

#define CW_AGC_CTRL_OFFSET                 0x014u
#define CW_AGC_CTRL_WINDOW_LOG2_SHIFT      0u
#define CW_AGC_CTRL_WINDOW_LOG2_MASK       0x0000000Fu
#define CW_AGC_CTRL_ATTACK_SHIFT           8u
#define CW_AGC_CTRL_ATTACK_MASK            0x00001F00u
#define CW_AGC_CTRL_DECAY_SHIFT            16u
#define CW_AGC_CTRL_DECAY_MASK             0x001F0000u
#define CW_AGC_CTRL_SUBSAMPLE_LOG2_SHIFT   24u
#define CW_AGC_CTRL_SUBSAMPLE_LOG2_MASK    0x07000000u
#define CW_AGC_CTRL_RESET                  0x00000000u

#define CW_NCO_FREQUENCY_INIT_OFFSET       0x018u
#define CW_NCO_FREQUENCY_INIT_VALUE_SHIFT  0u
#define CW_NCO_FREQUENCY_INIT_VALUE_MASK   0xFFFFFFFFu
#define CW_NCO_FREQUENCY_INIT_RESET        0x00000000u

#define CW_FLL_SHIFT_OFFSET                0x01Cu
#define CW_FLL_SHIFT_VALUE_SHIFT           0u
#define CW_FLL_SHIFT_VALUE_MASK            0x0000001Fu
#define CW_FLL_SHIFT_RESET                 0x00000000u

#define CW_COUNTER_STEP_OFFSET             0x020u
#define CW_COUNTER_STEP_VALUE_SHIFT        0u
#define CW_COUNTER_STEP_VALUE_MASK         0xFFFFFFFFu
#define CW_COUNTER_STEP_RESET              0x80000000u

#define CW_COUNTER_RECIPROCAL_OFFSET       0x024u
#define CW_COUNTER_RECIPROCAL_VALUE_SHIFT  0u
#define CW_COUNTER_RECIPROCAL_VALUE_MASK   0x0000FFFFu
#define CW_COUNTER_RECIPROCAL_RESET        0x00004000u

#define CW_PARITY_OFFSET_OFFSET            0x028u
#define CW_PARITY_OFFSET_VALUE_SHIFT       0u
#define CW_PARITY_OFFSET_VALUE_MASK        0x00000001u
#define CW_PARITY_OFFSET_RESET             0x00000000u

#define CW_TAP_COUNT_OFFSET                0x02Cu
#define CW_TAP_COUNT_Y0_SHIFT              0u
#define CW_TAP_COUNT_Y0_MASK               0x0000003Fu
#define CW_TAP_COUNT_Y1_SHIFT              8u
#define CW_TAP_COUNT_Y1_MASK               0x00003F00u
#define CW_TAP_COUNT_Y2_SHIFT              16u
#define CW_TAP_COUNT_Y2_MASK               0x003F0000u
#define CW_TAP_COUNT_EL_SHIFT              24u
#define CW_TAP_COUNT_EL_MASK               0x3F000000u
#define CW_TAP_COUNT_RESET                 0x00000000u
#define CW_TAP_COUNT_MAX                   32u

#define CW_MF_SHIFT_OFFSET                 0x030u
#define CW_MF_SHIFT_VALUE_SHIFT            0u
#define CW_MF_SHIFT_VALUE_MASK             0x0000000Fu
#define CW_MF_SHIFT_RESET                  0x00000000u

#define CW_TRACEBACK_DEPTH_OFFSET          0x034u
#define CW_TRACEBACK_DEPTH_VALUE_SHIFT     0u
#define CW_TRACEBACK_DEPTH_VALUE_MASK      0x0000003Fu
#define CW_TRACEBACK_DEPTH_RESET           0x00000010u

#define CW_MARGIN_SHIFT_OFFSET             0x038u
#define CW_MARGIN_SHIFT_VALUE_SHIFT        0u
#define CW_MARGIN_SHIFT_VALUE_MASK         0x0000000Fu
#define CW_MARGIN_SHIFT_RESET              0x00000000u

#define CW_TAP_START_OFFSET                0x03Cu
#define CW_TAP_START_Y0_SHIFT              0u
#define CW_TAP_START_Y0_MASK               0x0000000Fu
#define CW_TAP_START_Y1_SHIFT              8u
#define CW_TAP_START_Y1_MASK               0x00000F00u
#define CW_TAP_START_Y2_SHIFT              16u
#define CW_TAP_START_Y2_MASK               0x000F0000u
#define CW_TAP_START_EL_SHIFT              24u
#define CW_TAP_START_EL_MASK               0x0F000000u
#define CW_TAP_START_RESET                 0x00000000u
#define CW_TAP_WINDOW_MAX                  34u

/* Loop gains, all with the same fields */
#define CW_PHASE_KP_ACQ_OFFSET             0x040u
#define CW_PHASE_KI_ACQ_OFFSET             0x044u
#define CW_PHASE_KP_TRK_OFFSET             0x048u
#define CW_PHASE_KI_TRK_OFFSET             0x04Cu
#define CW_TIMING_KP_ACQ_OFFSET            0x050u
#define CW_TIMING_KI_ACQ_OFFSET            0x054u
#define CW_TIMING_KP_TRK_OFFSET            0x058u
#define CW_TIMING_KI_TRK_OFFSET            0x05Cu
#define CW_GAIN_MANT_SHIFT                 0u
#define CW_GAIN_MANT_MASK                  0x000000FFu
#define CW_GAIN_SHIFT_SHIFT                8u
#define CW_GAIN_SHIFT_MASK                 0x00001F00u
#define CW_GAIN_RESET                      0x00000000u
#define CW_PHASE_KP_ACQ_MANT_SHIFT         CW_GAIN_MANT_SHIFT
#define CW_PHASE_KP_ACQ_MANT_MASK          CW_GAIN_MANT_MASK
#define CW_PHASE_KP_ACQ_SHIFT_SHIFT        CW_GAIN_SHIFT_SHIFT
#define CW_PHASE_KP_ACQ_SHIFT_MASK         CW_GAIN_SHIFT_MASK
#define CW_PHASE_KP_ACQ_RESET              CW_GAIN_RESET
#define CW_PHASE_KI_ACQ_MANT_SHIFT         CW_GAIN_MANT_SHIFT
#define CW_PHASE_KI_ACQ_MANT_MASK          CW_GAIN_MANT_MASK
#define CW_PHASE_KI_ACQ_SHIFT_SHIFT        CW_GAIN_SHIFT_SHIFT
#define CW_PHASE_KI_ACQ_SHIFT_MASK         CW_GAIN_SHIFT_MASK
#define CW_PHASE_KI_ACQ_RESET              CW_GAIN_RESET
#define CW_PHASE_KP_TRK_MANT_SHIFT         CW_GAIN_MANT_SHIFT
#define CW_PHASE_KP_TRK_MANT_MASK          CW_GAIN_MANT_MASK
#define CW_PHASE_KP_TRK_SHIFT_SHIFT        CW_GAIN_SHIFT_SHIFT
#define CW_PHASE_KP_TRK_SHIFT_MASK         CW_GAIN_SHIFT_MASK
#define CW_PHASE_KP_TRK_RESET              CW_GAIN_RESET
#define CW_PHASE_KI_TRK_MANT_SHIFT         CW_GAIN_MANT_SHIFT
#define CW_PHASE_KI_TRK_MANT_MASK          CW_GAIN_MANT_MASK
#define CW_PHASE_KI_TRK_SHIFT_SHIFT        CW_GAIN_SHIFT_SHIFT
#define CW_PHASE_KI_TRK_SHIFT_MASK         CW_GAIN_SHIFT_MASK
#define CW_PHASE_KI_TRK_RESET              CW_GAIN_RESET
#define CW_TIMING_KP_ACQ_MANT_SHIFT        CW_GAIN_MANT_SHIFT
#define CW_TIMING_KP_ACQ_MANT_MASK         CW_GAIN_MANT_MASK
#define CW_TIMING_KP_ACQ_SHIFT_SHIFT       CW_GAIN_SHIFT_SHIFT
#define CW_TIMING_KP_ACQ_SHIFT_MASK        CW_GAIN_SHIFT_MASK
#define CW_TIMING_KP_ACQ_RESET             CW_GAIN_RESET
#define CW_TIMING_KI_ACQ_MANT_SHIFT        CW_GAIN_MANT_SHIFT
#define CW_TIMING_KI_ACQ_MANT_MASK         CW_GAIN_MANT_MASK
#define CW_TIMING_KI_ACQ_SHIFT_SHIFT       CW_GAIN_SHIFT_SHIFT
#define CW_TIMING_KI_ACQ_SHIFT_MASK        CW_GAIN_SHIFT_MASK
#define CW_TIMING_KI_ACQ_RESET             CW_GAIN_RESET
#define CW_TIMING_KP_TRK_MANT_SHIFT        CW_GAIN_MANT_SHIFT
#define CW_TIMING_KP_TRK_MANT_MASK         CW_GAIN_MANT_MASK
#define CW_TIMING_KP_TRK_SHIFT_SHIFT       CW_GAIN_SHIFT_SHIFT
#define CW_TIMING_KP_TRK_SHIFT_MASK        CW_GAIN_SHIFT_MASK
#define CW_TIMING_KP_TRK_RESET             CW_GAIN_RESET
#define CW_TIMING_KI_TRK_MANT_SHIFT        CW_GAIN_MANT_SHIFT
#define CW_TIMING_KI_TRK_MANT_MASK         CW_GAIN_MANT_MASK
#define CW_TIMING_KI_TRK_SHIFT_SHIFT       CW_GAIN_SHIFT_SHIFT
#define CW_TIMING_KI_TRK_SHIFT_MASK        CW_GAIN_SHIFT_MASK
#define CW_TIMING_KI_TRK_RESET             CW_GAIN_RESET

#define CW_FREQ_DWELL_OFFSET               0x060u
#define CW_FREQ_DWELL_VALUE_SHIFT          0u
#define CW_FREQ_DWELL_VALUE_MASK           0x0000FFFFu
#define CW_FREQ_DWELL_RESET                0x00000000u

#define CW_PHASE_DWELL_OFFSET              0x064u
#define CW_PHASE_DWELL_VALUE_SHIFT         0u
#define CW_PHASE_DWELL_VALUE_MASK          0x0000FFFFu
#define CW_PHASE_DWELL_RESET               0x00000000u

#define CW_TRACK_DWELL_OFFSET              0x068u
#define CW_TRACK_DWELL_VALUE_SHIFT         0u
#define CW_TRACK_DWELL_VALUE_MASK          0x0000FFFFu
#define CW_TRACK_DWELL_RESET               0x00000000u

#define CW_LOCK_CTRL_OFFSET                0x06Cu
#define CW_LOCK_CTRL_LOCK_SHIFT_SHIFT      0u
#define CW_LOCK_CTRL_LOCK_SHIFT_MASK       0x0000000Fu
#define CW_LOCK_CTRL_EBN0_WINDOW_LOG2_SHIFT 8u
#define CW_LOCK_CTRL_EBN0_WINDOW_LOG2_MASK 0x00000F00u
#define CW_LOCK_CTRL_RESET                 0x00000000u

#define CW_LOCK_ON_THRESHOLD_OFFSET        0x070u
#define CW_LOCK_ON_THRESHOLD_VALUE_SHIFT   0u
#define CW_LOCK_ON_THRESHOLD_VALUE_MASK    0x000FFFFFu
#define CW_LOCK_ON_THRESHOLD_RESET         0x00000000u

#define CW_LOCK_OFF_THRESHOLD_OFFSET       0x074u
#define CW_LOCK_OFF_THRESHOLD_VALUE_SHIFT  0u
#define CW_LOCK_OFF_THRESHOLD_VALUE_MASK   0x000FFFFFu
#define CW_LOCK_OFF_THRESHOLD_RESET        0x00000000u

#define CW_PHASE_KF_ACQ_OFFSET             0x078u
#define CW_PHASE_KF_ACQ_MANT_SHIFT         CW_GAIN_MANT_SHIFT
#define CW_PHASE_KF_ACQ_MANT_MASK          CW_GAIN_MANT_MASK
#define CW_PHASE_KF_ACQ_SHIFT_SHIFT        CW_GAIN_SHIFT_SHIFT
#define CW_PHASE_KF_ACQ_SHIFT_MASK         CW_GAIN_SHIFT_MASK
#define CW_PHASE_KF_ACQ_RESET              CW_GAIN_RESET

#define CW_FREQ_AID_DWELL_OFFSET           0x07Cu
#define CW_FREQ_AID_DWELL_VALUE_SHIFT      0u
#define CW_FREQ_AID_DWELL_VALUE_MASK       0x0000FFFFu
#define CW_FREQ_AID_DWELL_RESET            0x00000000u

/* ARTM energy gain and the PCM/FM tables */
#define CW_ARTM_ENERGY_GAIN_OFFSET         0x080u
#define CW_ARTM_ENERGY_GAIN_VALUE_SHIFT    0u
#define CW_ARTM_ENERGY_GAIN_VALUE_MASK     0x0000FFFFu
#define CW_ARTM_ENERGY_GAIN_RESET          0x00000000u

#define CW_PCMFM_PHASE_STEP_OFFSET         0x084u
#define CW_PCMFM_PHASE_STEP_VALUE_SHIFT    0u
#define CW_PCMFM_PHASE_STEP_VALUE_MASK     0x0000FFFFu
#define CW_PCMFM_PHASE_STEP_RESET          0x00000000u

/* Timing limit and frequency discriminator */
#define CW_TIMING_LIMIT_OFFSET             0x088u
#define CW_TIMING_LIMIT_VALUE_SHIFT        0u
#define CW_TIMING_LIMIT_VALUE_MASK         0x7FFFFFFFu
#define CW_TIMING_LIMIT_RESET              0x00000000u

#define CW_FREQ_DISC_OFFSET                0x08Cu
#define CW_FREQ_DISC_MANT_SHIFT            CW_GAIN_MANT_SHIFT
#define CW_FREQ_DISC_MANT_MASK             CW_GAIN_MANT_MASK
#define CW_FREQ_DISC_SHIFT_SHIFT           CW_GAIN_SHIFT_SHIFT
#define CW_FREQ_DISC_SHIFT_MASK            CW_GAIN_SHIFT_MASK
#define CW_FREQ_DISC_ENABLE_SHIFT          16u
#define CW_FREQ_DISC_ENABLE_MASK           0x00010000u
#define CW_FREQ_DISC_RESET                 0x00000000u

/* TRACK entry: carrier-phase movement allowed over one slope window */
#define CW_PHASE_SLOPE_LIMIT_OFFSET        0x090u
#define CW_PHASE_SLOPE_LIMIT_VALUE_SHIFT   0u
#define CW_PHASE_SLOPE_LIMIT_VALUE_MASK    0xFFFFFFFFu
#define CW_PHASE_SLOPE_LIMIT_RESET         0x00000000u

/* ARTM acquisition: timing and parity estimate, cells and per-survivor phase */
#define CW_ARTM_ACQ_OFFSET                 0x094u
#define CW_ARTM_ACQ_ENABLE_SHIFT           0u
#define CW_ARTM_ACQ_ENABLE_MASK            0x00000001u
#define CW_ARTM_ACQ_EST_LENGTH_LOG2_SHIFT  1u
#define CW_ARTM_ACQ_EST_LENGTH_LOG2_MASK   0x0000001Eu
#define CW_ARTM_ACQ_PSP_SHIFT_SHIFT        8u
#define CW_ARTM_ACQ_PSP_SHIFT_MASK         0x00001F00u
#define CW_ARTM_ACQ_PSP_GEAR_SHIFT_SHIFT   16u
#define CW_ARTM_ACQ_PSP_GEAR_SHIFT_MASK    0x000F0000u
#define CW_ARTM_ACQ_RESET                  0x00000000u

#define CW_ARTM_CELL_OFFSET                0x098u
#define CW_ARTM_CELL_CELL_DWELL_SHIFT      0u
#define CW_ARTM_CELL_CELL_DWELL_MASK       0x0000FFFFu
#define CW_ARTM_CELL_PSP_GEAR_TIME_SHIFT   16u
#define CW_ARTM_CELL_PSP_GEAR_TIME_MASK    0xFFFF0000u
#define CW_ARTM_CELL_RESET                 0x00000000u

#define CW_ARTM_CELL_THRESHOLD_OFFSET      0x09Cu
#define CW_ARTM_CELL_THRESHOLD_VALUE_SHIFT 0u
#define CW_ARTM_CELL_THRESHOLD_VALUE_MASK  0x000FFFFFu
#define CW_ARTM_CELL_THRESHOLD_RESET       0x00000000u

#define CW_PCMFM_FEED_FORWARD_COUNT        7u
#define CW_PCMFM_FEED_FORWARD_OFFSET(k)    (0x0A0u + 4u * (unsigned)(k))
#define CW_PCMFM_FEED_FORWARD_VALUE_SHIFT  0u
#define CW_PCMFM_FEED_FORWARD_VALUE_MASK   0x0000FFFFu
#define CW_PCMFM_FEED_FORWARD_RESET        0x00000000u

#define CW_PCMFM_EXPECTED_COUNT            8u
#define CW_PCMFM_EXPECTED_OFFSET(k)        (0x0C0u + 4u * (unsigned)(k))
#define CW_PCMFM_EXPECTED_I_SHIFT          0u
#define CW_PCMFM_EXPECTED_I_MASK           0x0000FFFFu
#define CW_PCMFM_EXPECTED_Q_SHIFT          16u
#define CW_PCMFM_EXPECTED_Q_MASK           0xFFFF0000u
#define CW_PCMFM_EXPECTED_RESET            0x00000000u

#define CW_PCMFM_ENERGY_COUNT              8u
#define CW_PCMFM_ENERGY_OFFSET(k)          (0x0E0u + 4u * (unsigned)(k))
#define CW_PCMFM_ENERGY_VALUE_SHIFT        0u
#define CW_PCMFM_ENERGY_VALUE_MASK         0x0000FFFFu
#define CW_PCMFM_ENERGY_RESET              0x00000000u

/* Channel control and status */
#define CW_APPLY_OFFSET                    0x100u
#define CW_APPLY_BUSY_SHIFT                0u
#define CW_APPLY_BUSY_MASK                 0x00000001u
#define CW_APPLY_PENDING_SHIFT             1u
#define CW_APPLY_PENDING_MASK              0x00000002u
#define CW_APPLY_FLUSHING_SHIFT            2u
#define CW_APPLY_FLUSHING_MASK             0x00000004u
#define CW_APPLY_RESET                     0x00000000u

/* STATUS and IRQ_ENABLE share their bit positions */
#define CW_STATUS_OFFSET                   0x104u
#define CW_IRQ_ENABLE_OFFSET               0x108u
#define CW_STATUS_OVERFLOW_SHIFT           0u
#define CW_STATUS_OVERFLOW_MASK            0x00000001u
#define CW_STATUS_INPUT_STALL_SHIFT        1u
#define CW_STATUS_INPUT_STALL_MASK         0x00000002u
#define CW_STATUS_LOCK_LOSS_SHIFT          2u
#define CW_STATUS_LOCK_LOSS_MASK           0x00000004u
#define CW_STATUS_REACQUIRE_SHIFT          3u
#define CW_STATUS_REACQUIRE_MASK           0x00000008u
#define CW_STATUS_LOCK_SHIFT               4u
#define CW_STATUS_LOCK_MASK                0x00000010u
#define CW_STATUS_EPOCH_DONE_SHIFT         5u
#define CW_STATUS_EPOCH_DONE_MASK          0x00000020u
#define CW_STATUS_INPUT_SATURATION_SHIFT   6u
#define CW_STATUS_INPUT_SATURATION_MASK    0x00000040u
#define CW_STATUS_AGC_SATURATION_SHIFT     7u
#define CW_STATUS_AGC_SATURATION_MASK      0x00000080u
#define CW_STATUS_MASK                     0x000000FFu
#define CW_STATUS_RESET                    0x00000000u
#define CW_IRQ_ENABLE_RESET                0x00000000u
#define CW_IRQ_ENABLE_OVERFLOW_SHIFT       CW_STATUS_OVERFLOW_SHIFT
#define CW_IRQ_ENABLE_OVERFLOW_MASK        CW_STATUS_OVERFLOW_MASK
#define CW_IRQ_ENABLE_INPUT_STALL_SHIFT    CW_STATUS_INPUT_STALL_SHIFT
#define CW_IRQ_ENABLE_INPUT_STALL_MASK     CW_STATUS_INPUT_STALL_MASK
#define CW_IRQ_ENABLE_LOCK_LOSS_SHIFT      CW_STATUS_LOCK_LOSS_SHIFT
#define CW_IRQ_ENABLE_LOCK_LOSS_MASK       CW_STATUS_LOCK_LOSS_MASK
#define CW_IRQ_ENABLE_REACQUIRE_SHIFT      CW_STATUS_REACQUIRE_SHIFT
#define CW_IRQ_ENABLE_REACQUIRE_MASK       CW_STATUS_REACQUIRE_MASK
#define CW_IRQ_ENABLE_LOCK_SHIFT           CW_STATUS_LOCK_SHIFT
#define CW_IRQ_ENABLE_LOCK_MASK            CW_STATUS_LOCK_MASK
#define CW_IRQ_ENABLE_EPOCH_DONE_SHIFT     CW_STATUS_EPOCH_DONE_SHIFT
#define CW_IRQ_ENABLE_EPOCH_DONE_MASK      CW_STATUS_EPOCH_DONE_MASK
#define CW_IRQ_ENABLE_INPUT_SATURATION_SHIFT CW_STATUS_INPUT_SATURATION_SHIFT
#define CW_IRQ_ENABLE_INPUT_SATURATION_MASK CW_STATUS_INPUT_SATURATION_MASK
#define CW_IRQ_ENABLE_AGC_SATURATION_SHIFT CW_STATUS_AGC_SATURATION_SHIFT
#define CW_IRQ_ENABLE_AGC_SATURATION_MASK  CW_STATUS_AGC_SATURATION_MASK

#define CW_STATE_OFFSET                    0x10Cu
#define CW_STATE_SEQ_SHIFT                 0u
#define CW_STATE_SEQ_MASK                  0x00000007u
#define CW_STATE_LOCKED_SHIFT              4u
#define CW_STATE_LOCKED_MASK               0x00000010u
#define CW_STATE_PARITY_SHIFT              5u
#define CW_STATE_PARITY_MASK               0x00000020u
#define CW_STATE_CORE_CLOCK_SHIFT          8u
#define CW_STATE_CORE_CLOCK_MASK           0x00000100u
#define CW_STATE_RESET                     0x00000001u
#define CW_SEQ_IDLE                        0u
#define CW_SEQ_FREQ_ACQ                    1u
#define CW_SEQ_PHASE_ACQ                   2u
#define CW_SEQ_TRACK                       3u
#define CW_SEQ_LOCKED                      4u

#define CW_AGC_GAIN_OFFSET                 0x110u
#define CW_AGC_GAIN_VALUE_SHIFT            0u
#define CW_AGC_GAIN_VALUE_MASK             0x0000FFFFu
#define CW_AGC_GAIN_RESET                  0x00000000u

#define CW_FLL_FREQUENCY_OFFSET            0x114u
#define CW_FLL_FREQUENCY_VALUE_SHIFT       0u
#define CW_FLL_FREQUENCY_VALUE_MASK        0xFFFFFFFFu
#define CW_FLL_FREQUENCY_RESET             0x00000000u

#define CW_EBN0_OFFSET                     0x118u
#define CW_EBN0_VALUE_SHIFT                0u
#define CW_EBN0_VALUE_MASK                 0xFFFFFFFFu
#define CW_EBN0_RESET                      0x00000000u

#define CW_EPOCH_SYMBOL_OFFSET             0x11Cu
#define CW_EPOCH_SYMBOL_VALUE_SHIFT        0u
#define CW_EPOCH_SYMBOL_VALUE_MASK         0x0000FFFFu
#define CW_EPOCH_SYMBOL_RESET              0x00000000u

/* Saturating counters, any write clears */
#define CW_INPUT_SAT_COUNT_OFFSET          0x120u
#define CW_AGC_SAT_COUNT_OFFSET            0x124u
#define CW_DROP_COUNT_OFFSET               0x128u
#define CW_LOCK_LOSS_COUNT_OFFSET          0x12Cu
#define CW_REACQ_COUNT_OFFSET              0x130u
#define CW_COUNT_VALUE_SHIFT               0u
#define CW_COUNT_VALUE_MASK                0xFFFFFFFFu
#define CW_INPUT_SAT_COUNT_VALUE_SHIFT     CW_COUNT_VALUE_SHIFT
#define CW_INPUT_SAT_COUNT_VALUE_MASK      CW_COUNT_VALUE_MASK
#define CW_INPUT_SAT_COUNT_RESET           0x00000000u
#define CW_AGC_SAT_COUNT_VALUE_SHIFT       CW_COUNT_VALUE_SHIFT
#define CW_AGC_SAT_COUNT_VALUE_MASK        CW_COUNT_VALUE_MASK
#define CW_AGC_SAT_COUNT_RESET             0x00000000u
#define CW_DROP_COUNT_VALUE_SHIFT          CW_COUNT_VALUE_SHIFT
#define CW_DROP_COUNT_VALUE_MASK           CW_COUNT_VALUE_MASK
#define CW_DROP_COUNT_RESET                0x00000000u
#define CW_LOCK_LOSS_COUNT_VALUE_SHIFT     CW_COUNT_VALUE_SHIFT
#define CW_LOCK_LOSS_COUNT_VALUE_MASK      CW_COUNT_VALUE_MASK
#define CW_LOCK_LOSS_COUNT_RESET           0x00000000u
#define CW_REACQ_COUNT_VALUE_SHIFT         CW_COUNT_VALUE_SHIFT
#define CW_REACQ_COUNT_VALUE_MASK          CW_COUNT_VALUE_MASK
#define CW_REACQ_COUNT_RESET               0x00000000u

/* Decision of the ARTM estimate and the cell in use */
#define CW_ARTM_EST_RESULT_OFFSET          0x134u
#define CW_ARTM_EST_RESULT_SLIP_SHIFT      0u
#define CW_ARTM_EST_RESULT_SLIP_MASK       0x00000003u
#define CW_ARTM_EST_RESULT_FLIP_SHIFT      2u
#define CW_ARTM_EST_RESULT_FLIP_MASK       0x00000004u
#define CW_ARTM_EST_RESULT_RUNNER_UP_SLIP_SHIFT 4u
#define CW_ARTM_EST_RESULT_RUNNER_UP_SLIP_MASK 0x00000030u
#define CW_ARTM_EST_RESULT_RUNNER_UP_FLIP_SHIFT 6u
#define CW_ARTM_EST_RESULT_RUNNER_UP_FLIP_MASK 0x00000040u
#define CW_ARTM_EST_RESULT_CELL_SHIFT      8u
#define CW_ARTM_EST_RESULT_CELL_MASK       0x00000300u
#define CW_ARTM_EST_RESULT_THIRD_SLIP_SHIFT 12u
#define CW_ARTM_EST_RESULT_THIRD_SLIP_MASK 0x00003000u
#define CW_ARTM_EST_RESULT_THIRD_FLIP_SHIFT 14u
#define CW_ARTM_EST_RESULT_THIRD_FLIP_MASK 0x00004000u
#define CW_ARTM_EST_RESULT_RESET           0x00000000u

/* Coefficient RAM */
#define CW_COEF_OFFSET                     0x800u
#define CW_COEF_WORDS                      256u
#define CW_COEF_WORD_OFFSET(w)             (CW_COEF_OFFSET + 4u * (unsigned)(w))
#define CW_COEF_SLOT_WORDS                 16u
#define CW_COEF_SLOT_OFFSET(k)             (CW_COEF_OFFSET + 4u * CW_COEF_SLOT_WORDS * (unsigned)(k))
#define CW_COEF_TAP_EVEN_SHIFT             0u
#define CW_COEF_TAP_EVEN_MASK              0x0000FFFFu
#define CW_COEF_TAP_ODD_SHIFT              16u
#define CW_COEF_TAP_ODD_MASK               0xFFFF0000u

/* Access phase bound of a coefficient access, in cycles */
#define CW_COEF_ACCESS_CYCLES_MAX          72u

#endif
