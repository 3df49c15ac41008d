/* ==========================================================================
 * kg_regs.h : Kalgoorlie-GNSS register map, commands and records
 * ========================================================================== */

#ifndef KG_REGS_H
#define KG_REGS_H

#include <stdint.h>

/* A field NAME has NAME_SHIFT (position of its lowest bit) and NAME_MASK
 * (the field's bits in place). Addresses are byte offsets from the base of
 * the AXI4-Lite port. */
#define KG_FIELD_GET(value, name) (((value) & name##_MASK) >> name##_SHIFT)
#define KG_FIELD_PUT(value, name) ((((uint32_t)(value)) << name##_SHIFT) & name##_MASK)

/* ==========================================================================
 * Global and sample path
 * ========================================================================== */

#define KG_ID                           0x0000u
#define KG_ID_VALUE                     0x4B470100u

#define KG_BUILD                        0x0004u
#define KG_BUILD_CHANNELS_SHIFT         0
#define KG_BUILD_CHANNELS_MASK          0x000000FFu
#define KG_BUILD_ENGINES_SHIFT          8
#define KG_BUILD_ENGINES_MASK           0x00000700u
#define KG_BUILD_LANES_SHIFT            12
#define KG_BUILD_LANES_MASK             0x0000F000u
#define KG_BUILD_FFT_LOG2_SHIFT         16
#define KG_BUILD_FFT_LOG2_MASK          0x000F0000u

#define KG_SCRATCH                      0x0008u

#define KG_SAMPLE_CTRL                  0x0100u
#define KG_SAMPLE_CTRL_ENABLE_SHIFT     0
#define KG_SAMPLE_CTRL_ENABLE_MASK      0x00000001u

#define KG_SAMPLE_TIMEOUT               0x0104u
#define KG_SAMPLE_TIMEOUT_STOP_TIMEOUT_SHIFT 0
#define KG_SAMPLE_TIMEOUT_STOP_TIMEOUT_MASK  0x00FFFFFFu

#define KG_SAMPLE_STATUS                0x0108u
#define KG_SAMPLE_STATUS_OPEN_SHIFT     0
#define KG_SAMPLE_STATUS_OPEN_MASK      0x00000001u
#define KG_SAMPLE_STATUS_CLOCK_LOST_SHIFT 1
#define KG_SAMPLE_STATUS_CLOCK_LOST_MASK  0x00000002u
#define KG_SAMPLE_STATUS_RESTARTS_SHIFT 16
#define KG_SAMPLE_STATUS_RESTARTS_MASK  0xFFFF0000u

#define KG_RESTART_COUNT_LO             0x010Cu
#define KG_RESTART_COUNT_HI             0x0110u
#define KG_LATEST_COUNT_LO              0x0114u  /* a read latches _HI */
#define KG_LATEST_COUNT_HI              0x0118u

#define KG_HIST_CTRL                    0x0120u
#define KG_HIST_CTRL_LOG2_SHIFT         0
#define KG_HIST_CTRL_LOG2_MASK          0x0000001Fu

#define KG_HIST_SEQUENCE                0x0124u
#define KG_HIST_SEQUENCE_COUNT_SHIFT    0
#define KG_HIST_SEQUENCE_COUNT_MASK     0x0000FFFFu

#define KG_AGC_CTRL                     0x0128u
#define KG_AGC_CTRL_L1_LOOP_SHIFT       0
#define KG_AGC_CTRL_L1_LOOP_MASK        0x00000001u
#define KG_AGC_CTRL_L5_LOOP_SHIFT       1
#define KG_AGC_CTRL_L5_LOOP_MASK        0x00000002u
#define KG_AGC_CTRL_STEP_SHIFT          8
#define KG_AGC_CTRL_STEP_MASK           0x00000F00u
#define KG_AGC_CTRL_L1_MANUAL_SHIFT     16
#define KG_AGC_CTRL_L1_MANUAL_MASK      0x00FF0000u
#define KG_AGC_CTRL_L5_MANUAL_SHIFT     24
#define KG_AGC_CTRL_L5_MANUAL_MASK      0xFF000000u

#define KG_AGC_THRESHOLD                0x012Cu
#define KG_AGC_THRESHOLD_LOW_SHIFT      0
#define KG_AGC_THRESHOLD_LOW_MASK       0x0000FFFFu
#define KG_AGC_THRESHOLD_HIGH_SHIFT     16
#define KG_AGC_THRESHOLD_HIGH_MASK      0xFFFF0000u

#define KG_AGC_GAIN                     0x0130u
#define KG_AGC_GAIN_L1_SHIFT            0
#define KG_AGC_GAIN_L1_MASK             0x000000FFu
#define KG_AGC_GAIN_L5_SHIFT            8
#define KG_AGC_GAIN_L5_MASK             0x0000FF00u

/* Histogram bin of code c (0 to 15) */
#define KG_HIST_L1_I(c)                 (0x0140u + 4u * (c))
#define KG_HIST_L1_Q(c)                 (0x0180u + 4u * (c))
#define KG_HIST_L5(c)                   (0x01C0u + 4u * (c))
#define KG_HIST_COUNT_SHIFT             0
#define KG_HIST_COUNT_MASK              0x01FFFFFFu

/* ==========================================================================
 * Front end and mitigation
 * ========================================================================== */

#define KG_BAND_L1                      0u
#define KG_BAND_G1                      1u
#define KG_BAND_L5                      2u

#define KG_FE_NCO_L1                    0x0200u
#define KG_FE_NCO_G1                    0x0204u
#define KG_FE_NCO_L5                    0x0208u

/* Mitigation registers of sub-band b */
#define KG_MIT_BASE(b)                  (0x0240u + 0x40u * (b))
#define KG_MIT_BLANK(b)                 (KG_MIT_BASE(b) + 0x00u)
#define KG_MIT_NOTCH(b)                 (KG_MIT_BASE(b) + 0x04u)
#define KG_MIT_SCALE(b)                 (KG_MIT_BASE(b) + 0x08u)
#define KG_MIT_SCALE_LIMITS(b)          (KG_MIT_BASE(b) + 0x0Cu)
#define KG_MIT_POWER_IN(b)              (KG_MIT_BASE(b) + 0x10u)
#define KG_MIT_POWER_OUT(b)             (KG_MIT_BASE(b) + 0x14u)
#define KG_MIT_WINDOW(b)                (KG_MIT_BASE(b) + 0x18u)
#define KG_MIT_SEQUENCE(b)              (KG_MIT_BASE(b) + 0x1Cu)
#define KG_MIT_NOTCH_FREQ(b)            (KG_MIT_BASE(b) + 0x20u)

#define KG_MIT_BLANK_THRESHOLD_SHIFT    0
#define KG_MIT_BLANK_THRESHOLD_MASK     0x00007FFFu
#define KG_MIT_BLANK_ENABLE_SHIFT       15
#define KG_MIT_BLANK_ENABLE_MASK        0x00008000u
#define KG_MIT_BLANK_HOLD_SHIFT         16
#define KG_MIT_BLANK_HOLD_MASK          0x03FF0000u

#define KG_MIT_NOTCH_ENABLE_SHIFT       0
#define KG_MIT_NOTCH_ENABLE_MASK        0x00000003u
#define KG_MIT_NOTCH_SHIFT_SHIFT        4
#define KG_MIT_NOTCH_SHIFT_MASK         0x000000F0u

#define KG_MIT_SCALE_SCALE_SHIFT        0
#define KG_MIT_SCALE_SCALE_MASK         0x00000FFFu
#define KG_MIT_SCALE_ADAPTIVE_SHIFT     12
#define KG_MIT_SCALE_ADAPTIVE_MASK      0x00001000u

#define KG_MIT_SCALE_LIMITS_LOW_SHIFT   0
#define KG_MIT_SCALE_LIMITS_LOW_MASK    0x000007FFu
#define KG_MIT_SCALE_LIMITS_HIGH_SHIFT  16
#define KG_MIT_SCALE_LIMITS_HIGH_MASK   0x07FF0000u

#define KG_MIT_WINDOW_BLANK_COUNT_SHIFT 0
#define KG_MIT_WINDOW_BLANK_COUNT_MASK  0x000007FFu
#define KG_MIT_WINDOW_SCALE_SHIFT       16
#define KG_MIT_WINDOW_SCALE_MASK        0x0FFF0000u

#define KG_MIT_SEQUENCE_COUNT_SHIFT     0
#define KG_MIT_SEQUENCE_COUNT_MASK      0x0000FFFFu

#define KG_MIT_NOTCH_FREQ_0_SHIFT       0
#define KG_MIT_NOTCH_FREQ_0_MASK        0x0000FFFFu
#define KG_MIT_NOTCH_FREQ_1_SHIFT       16
#define KG_MIT_NOTCH_FREQ_1_MASK        0xFFFF0000u

/* ==========================================================================
 * Scheduler and engines
 * ========================================================================== */

#define KG_RING_NEWEST(b)               (0x0300u + 4u * (b))
#define KG_OVERRUN_COUNT                0x0310u
#define KG_ACTIVE_CHANNELS              0x0314u
#define KG_ACTIVE_CHANNELS_COUNT_SHIFT  0
#define KG_ACTIVE_CHANNELS_COUNT_MASK   0x000000FFu

/* Counters of engine e. A read of ENG_BUSY_LO latches the other three. */
#define KG_ENG_BUSY_LO(e)               (0x0320u + 0x10u * (e))
#define KG_ENG_BUSY_HI(e)               (0x0324u + 0x10u * (e))
#define KG_ENG_TOTAL_LO(e)              (0x0328u + 0x10u * (e))
#define KG_ENG_TOTAL_HI(e)              (0x032Cu + 0x10u * (e))
#define KG_ENG_HI_SHIFT                 0
#define KG_ENG_HI_MASK                  0x0000FFFFu

#define KG_ENG_CLEAR                    0x0360u
#define KG_ENG_CLEAR_ALL_SHIFT          0
#define KG_ENG_CLEAR_ALL_MASK           0x00000001u

/* ==========================================================================
 * Commands
 * ========================================================================== */

#define KG_CMD_WORD(w)                  (0x0400u + 4u * (w))  /* the write of word 3 pushes */
#define KG_CMD_LEVEL                    0x0410u
#define KG_CMD_LEVEL_COUNT_SHIFT        0
#define KG_CMD_LEVEL_COUNT_MASK         0x000001FFu
#define KG_CMD_REFUSED                  0x0414u

#define KG_CMD_QUEUE_DEPTH              256u

/* Command word 0 */
#define KG_CMD_OPCODE_SHIFT             0
#define KG_CMD_OPCODE_MASK              0x0000000Fu
#define KG_CMD_ARGUMENT_SHIFT           4
#define KG_CMD_ARGUMENT_MASK            0x000000F0u
#define KG_CMD_CHANNEL_SHIFT            8
#define KG_CMD_CHANNEL_MASK             0x00007F00u
#define KG_CMD_TAG_SHIFT                24
#define KG_CMD_TAG_MASK                 0xFF000000u

#define KG_CMD_START                    1u
#define KG_CMD_STOP                     2u
#define KG_CMD_CODE_RATE                3u
#define KG_CMD_CARRIER_RATE             4u
#define KG_CMD_SLEW                     5u
#define KG_CMD_TAP_OFFSETS              6u
#define KG_CMD_LOOP_MODE                7u
#define KG_CMD_BANDWIDTH                8u

#define KG_LOOP_OPEN                    0u
#define KG_LOOP_TRACKING                1u
#define KG_LOOP_TONG                    2u
#define KG_LOOP_BYPASS                  3u

/* Command status codes */
#define KG_STATUS_APPLIED               0u
#define KG_STATUS_BAD_CHANNEL           1u
#define KG_STATUS_BAD_FIELD             2u  /* also CONFIG */
#define KG_STATUS_OUT_OF_ORDER          3u
#define KG_STATUS_LATE                  4u
#define KG_STATUS_STOPPED               5u
#define KG_STATUS_NOT_IDLE              6u

/* Channel stop reasons */
#define KG_STOP_COMMAND                 1u
#define KG_STOP_OVERRUN                 2u
#define KG_STOP_TIMEBASE                3u
#define KG_STOP_CONFIG                  5u

/* ==========================================================================
 * Channel window
 * ========================================================================== */

#define KG_CH_SELECT                    0x0500u
#define KG_CH_SELECT_CHANNEL_SHIFT      0
#define KG_CH_SELECT_CHANNEL_MASK       0x0000007Fu
#define KG_CH_WORD                      0x0504u  /* increments after each CH_DATA access */
#define KG_CH_WORD_INDEX_SHIFT          0
#define KG_CH_WORD_INDEX_MASK           0x0000003Fu
#define KG_CH_DATA                      0x0508u

/* Word indices of the channel window */
#define KG_CHW_CTRL                     0u
#define KG_CHW_CODE                     1u
#define KG_CHW_SECONDARY                2u
#define KG_CHW_SECONDARY_DATA           3u
#define KG_CHW_PILOT_LFSR1              4u
#define KG_CHW_PILOT_INIT1              5u
#define KG_CHW_PILOT_LFSR2              6u
#define KG_CHW_PILOT_INIT2              7u
#define KG_CHW_DATA_LFSR1               8u
#define KG_CHW_DATA_INIT1               9u
#define KG_CHW_DATA_LFSR2               10u
#define KG_CHW_DATA_INIT2               11u
#define KG_CHW_PILOT_BASE               12u
#define KG_CHW_DATA_BASE                13u
#define KG_CHW_TAPS_EARLY               14u
#define KG_CHW_TAPS_LATE                15u
#define KG_CHW_START_FRACTION           16u
#define KG_CHW_START_CHIP               17u
#define KG_CHW_START_CARRIER            18u
#define KG_CHW_START_CYCLES             19u
#define KG_CHW_START_CODE_RATE          20u
#define KG_CHW_START_CARRIER_RATE       21u
#define KG_CHW_AIDING                   22u
#define KG_CHW_TONG                     23u
#define KG_CHW_TONG_THRESHOLD           24u
#define KG_CHW_BUMP                     25u
#define KG_CHW_STATE                    32u
#define KG_CHW_EPOCH                    33u
#define KG_CHW_CODE_RATE                34u
#define KG_CHW_CARRIER_RATE             35u

#define KG_CH_CTRL_BAND_SHIFT           0
#define KG_CH_CTRL_BAND_MASK            0x00000003u
#define KG_CH_CTRL_PILOT_SOURCE_SHIFT   2
#define KG_CH_CTRL_PILOT_SOURCE_MASK    0x00000004u
#define KG_CH_CTRL_DATA_SOURCE_SHIFT    3
#define KG_CH_CTRL_DATA_SOURCE_MASK     0x00000008u
#define KG_CH_CTRL_DATA_ENABLE_SHIFT    4
#define KG_CH_CTRL_DATA_ENABLE_MASK     0x00000010u
#define KG_CH_CTRL_MODULATION_SHIFT     5
#define KG_CH_CTRL_MODULATION_MASK      0x00000060u
#define KG_CH_CTRL_LOOP_MODE_SHIFT      7
#define KG_CH_CTRL_LOOP_MODE_MASK       0x00000180u
#define KG_CH_CTRL_DUMP_ENABLE_SHIFT    9
#define KG_CH_CTRL_DUMP_ENABLE_MASK     0x00000200u
#define KG_CH_CTRL_BANDWIDTH_SHIFT      16
#define KG_CH_CTRL_BANDWIDTH_MASK       0x00FF0000u

#define KG_SOURCE_LFSR                  0u
#define KG_SOURCE_MEMORY                1u
#define KG_MODULATION_BPSK              0u
#define KG_MODULATION_BOC11             1u
#define KG_MODULATION_CBOC              2u

#define KG_CH_CODE_LENGTH_SHIFT         0
#define KG_CH_CODE_LENGTH_MASK          0x00003FFFu
#define KG_CH_CODE_PERIODS_SHIFT        16
#define KG_CH_CODE_PERIODS_MASK         0x00FF0000u

#define KG_CH_SECONDARY_PILOT_LENGTH_SHIFT 0
#define KG_CH_SECONDARY_PILOT_LENGTH_MASK  0x000000FFu
#define KG_CH_SECONDARY_DATA_LENGTH_SHIFT  8
#define KG_CH_SECONDARY_DATA_LENGTH_MASK   0x0000FF00u
#define KG_CH_SECONDARY_PILOT_WORD_SHIFT   16
#define KG_CH_SECONDARY_PILOT_WORD_MASK    0x0FFF0000u
#define KG_CH_SECONDARY_DATA_WORD_SHIFT    0
#define KG_CH_SECONDARY_DATA_WORD_MASK     0x00000FFFu

#define KG_CH_LFSR_FEEDBACK_SHIFT       0
#define KG_CH_LFSR_FEEDBACK_MASK        0x00003FFFu
#define KG_CH_LFSR_OUTPUT_SHIFT         16
#define KG_CH_LFSR_OUTPUT_MASK          0x3FFF0000u
#define KG_CH_LFSR_INIT_SHIFT           0
#define KG_CH_LFSR_INIT_MASK            0x00003FFFu

#define KG_CH_BASE_ADDRESS_SHIFT        0
#define KG_CH_BASE_ADDRESS_MASK         0x0007FFFFu

/* Tap offsets are signed, in 1/256 chip, from -2,048 to +2,048 */
#define KG_CH_TAPS_VERY_EARLY_SHIFT     0
#define KG_CH_TAPS_VERY_EARLY_MASK      0x0000FFFFu
#define KG_CH_TAPS_EARLY_SHIFT          16
#define KG_CH_TAPS_EARLY_MASK           0xFFFF0000u
#define KG_CH_TAPS_LATE_SHIFT           0
#define KG_CH_TAPS_LATE_MASK            0x0000FFFFu
#define KG_CH_TAPS_VERY_LATE_SHIFT      16
#define KG_CH_TAPS_VERY_LATE_MASK       0xFFFF0000u
#define KG_TAP_OFFSET_LIMIT             2048

#define KG_CH_START_CHIP_CHIP_SHIFT     0
#define KG_CH_START_CHIP_CHIP_MASK      0x00003FFFu
#define KG_CH_START_CHIP_SECONDARY_SHIFT 16
#define KG_CH_START_CHIP_SECONDARY_MASK  0x007F0000u
#define KG_CH_START_CHIP_PERIOD_SHIFT   24
#define KG_CH_START_CHIP_PERIOD_MASK    0xFF000000u

#define KG_CH_TONG_INITIAL_SHIFT        0
#define KG_CH_TONG_INITIAL_MASK         0x000000FFu
#define KG_CH_TONG_DETECTION_SHIFT      8
#define KG_CH_TONG_DETECTION_MASK       0x0000FF00u
#define KG_CH_TONG_STEP_SHIFT           16
#define KG_CH_TONG_STEP_MASK            0xFFFF0000u

#define KG_CH_BUMP_LIMIT_SHIFT          0
#define KG_CH_BUMP_LIMIT_MASK           0x000000FFu

#define KG_CH_STATE_ACTIVE_SHIFT        0
#define KG_CH_STATE_ACTIVE_MASK         0x00000001u
#define KG_CH_STATE_STOP_REASON_SHIFT   1
#define KG_CH_STATE_STOP_REASON_MASK    0x0000000Eu
#define KG_CH_STATE_OVERRUNS_SHIFT      8
#define KG_CH_STATE_OVERRUNS_MASK       0x0000FF00u
#define KG_CH_STATE_CN0_SHIFT           16
#define KG_CH_STATE_CN0_MASK            0x00FF0000u
#define KG_CH_STATE_PHASE_LOCK_SHIFT    24
#define KG_CH_STATE_PHASE_LOCK_MASK     0x01000000u
#define KG_CH_STATE_CN0_LOCK_SHIFT      25
#define KG_CH_STATE_CN0_LOCK_MASK       0x02000000u
#define KG_CH_STATE_BANDWIDTH_SHIFT     26
#define KG_CH_STATE_BANDWIDTH_MASK      0x3C000000u

/* ==========================================================================
 * Loop bandwidth table
 * ========================================================================== */

#define KG_BW_SELECT                    0x0600u
#define KG_BW_SELECT_ENTRY_SHIFT        0
#define KG_BW_SELECT_ENTRY_MASK         0x0000000Fu
#define KG_BW_SELECT_WORD_SHIFT         4
#define KG_BW_SELECT_WORD_MASK          0x00000070u
#define KG_BW_DATA                      0x0604u  /* the word increments after each access */

#define KG_BW_ENTRIES                   16u
#define KG_BW_WORDS                     8u

/* Word of an entry */
#define KG_BWW_K1                       0u
#define KG_BWW_K2                       1u
#define KG_BWW_K3                       2u
#define KG_BWW_F1                       3u
#define KG_BWW_F2                       4u
#define KG_BWW_D1                       5u
#define KG_BWW_D2                       6u
#define KG_BWW_THRESHOLDS               7u

/* Coefficient words 0 to 6 */
#define KG_BW_COEF_MANTISSA_SHIFT       0
#define KG_BW_COEF_MANTISSA_MASK        0x0000FFFFu
#define KG_BW_COEF_SHIFT_SHIFT          16
#define KG_BW_COEF_SHIFT_MASK           0x001F0000u

/* Word 0 also holds the phase-lock threshold, in 2^-10 cycle */
#define KG_BW_K1_PHASE_LOCK_SHIFT       24
#define KG_BW_K1_PHASE_LOCK_MASK        0xFF000000u

/* Word 7: C/N0 band and lock threshold in dB-Hz, entries to switch to */
#define KG_BW_CN0_LOW_SHIFT             0
#define KG_BW_CN0_LOW_MASK              0x000000FFu
#define KG_BW_CN0_HIGH_SHIFT            8
#define KG_BW_CN0_HIGH_MASK             0x0000FF00u
#define KG_BW_DOWN_SHIFT                16
#define KG_BW_DOWN_MASK                 0x000F0000u
#define KG_BW_UP_SHIFT                  20
#define KG_BW_UP_MASK                   0x00F00000u
#define KG_BW_CN0_LOCK_SHIFT            24
#define KG_BW_CN0_LOCK_MASK             0xFF000000u

/* ==========================================================================
 * Acquisition
 * ========================================================================== */

#define KG_ACQ_CTRL                     0x0700u
#define KG_ACQ_CTRL_START_SHIFT         0
#define KG_ACQ_CTRL_START_MASK          0x00000001u
#define KG_ACQ_CTRL_ABORT_SHIFT         1
#define KG_ACQ_CTRL_ABORT_MASK          0x00000002u
#define KG_ACQ_CTRL_BIN_RECORDS_SHIFT   2
#define KG_ACQ_CTRL_BIN_RECORDS_MASK    0x00000004u
#define KG_ACQ_CTRL_JOB_SHIFT           4
#define KG_ACQ_CTRL_JOB_MASK            0x00000070u
#define KG_ACQ_CTRL_SOURCE_SHIFT        8
#define KG_ACQ_CTRL_SOURCE_MASK         0x00000300u
#define KG_ACQ_CTRL_RAW_L5_SHIFT        10
#define KG_ACQ_CTRL_RAW_L5_MASK         0x00000400u

#define KG_ACQ_JOB_CAPTURE              0u
#define KG_ACQ_JOB_SEARCH               1u
#define KG_ACQ_JOB_SPECTRUM             2u
#define KG_ACQ_JOB_SNAPSHOT_OUT         3u
#define KG_ACQ_JOB_SNAPSHOT_IN          4u
#define KG_ACQ_SOURCE_RAW               3u

#define KG_ACQ_STATUS                   0x0704u
#define KG_ACQ_STATUS_BUSY_SHIFT        0
#define KG_ACQ_STATUS_BUSY_MASK         0x00000001u
#define KG_ACQ_STATUS_JOB_SHIFT         8
#define KG_ACQ_STATUS_JOB_MASK          0x0000FF00u
#define KG_ACQ_STATUS_RESULT_SHIFT      16
#define KG_ACQ_STATUS_RESULT_MASK       0x00FF0000u  /* status of the last finished job */

#define KG_ACQ_SIZE                     0x0708u
#define KG_ACQ_SIZE_LOG2_SHIFT          0
#define KG_ACQ_SIZE_LOG2_MASK           0x0000000Fu
#define KG_ACQ_SIZE_BLOCKS_SHIFT        8
#define KG_ACQ_SIZE_BLOCKS_MASK         0x00000F00u
#define KG_ACQ_SIZE_BINS_SHIFT          16
#define KG_ACQ_SIZE_BINS_MASK           0x003F0000u

#define KG_ACQ_MIXER                    0x070Cu
#define KG_ACQ_DECIM                    0x0710u
#define KG_ACQ_LENGTH                   0x0714u
#define KG_ACQ_LENGTH_SAMPLES_SHIFT     0
#define KG_ACQ_LENGTH_SAMPLES_MASK      0x0001FFFFu
#define KG_ACQ_CACHE                    0x0718u
#define KG_ACQ_CACHE_SLOT_SHIFT         0
#define KG_ACQ_CACHE_SLOT_MASK          0x0000000Fu
#define KG_ACQ_WINDOW                   0x071Cu
#define KG_ACQ_WINDOW_SAMPLES_SHIFT     0
#define KG_ACQ_WINDOW_SAMPLES_MASK      0x00003FFFu
#define KG_ACQ_ADDR_LO                  0x0720u
#define KG_ACQ_ADDR_HI                  0x0724u
#define KG_ADDR_HI_SHIFT                0
#define KG_ADDR_HI_MASK                 0x000000FFu
#define KG_ACQ_CYCLES                   0x072Cu  /* core cycles of the last finished job */
#define KG_ACQ_FIRST_LO                 0x0730u  /* receiver count of the first snapshot sample */
#define KG_ACQ_FIRST_HI                 0x0734u

#define KG_DOPPLER_INDEX                0x0740u
#define KG_DOPPLER_INDEX_ENTRY_SHIFT    0
#define KG_DOPPLER_INDEX_ENTRY_MASK     0x0000003Fu
#define KG_DOPPLER_DATA                 0x0744u  /* the index increments after each access */
#define KG_DOPPLER_ENTRIES              64u

/* Spectrum-build replica, as channel words 0, 1, 4, 5, 6, 7, 12 and 2 */
#define KG_ACQ_CODE(w)                  (0x0760u + 4u * (w))

/* ==========================================================================
 * Time
 * ========================================================================== */

#define KG_TIC_CTRL                     0x0800u
#define KG_TIC_CTRL_PERIODIC_SHIFT      0
#define KG_TIC_CTRL_PERIODIC_MASK       0x00000001u
#define KG_TIC_CTRL_NOW_SHIFT           1
#define KG_TIC_CTRL_NOW_MASK            0x00000002u
#define KG_TIC_PERIOD                   0x0804u
#define KG_TIC_NEXT_LO                  0x0808u
#define KG_TIC_NEXT_HI                  0x080Cu  /* a write arms a one-shot TIC */
#define KG_TIC_STATUS                   0x0810u
#define KG_TIC_STATUS_PENDING_SHIFT     0
#define KG_TIC_STATUS_PENDING_MASK      0x00000003u
#define KG_TIC_STATUS_ARMED_SHIFT       2
#define KG_TIC_STATUS_ARMED_MASK        0x00000004u
#define KG_TIC_STATUS_NUMBER_SHIFT      8
#define KG_TIC_STATUS_NUMBER_MASK       0x0000FF00u
#define KG_TIC_STATUS_REFUSED_SHIFT     16
#define KG_TIC_STATUS_REFUSED_MASK      0x00010000u  /* W1C */

#define KG_EVENT_CTRL                   0x0820u
#define KG_EVENT_CTRL_ENABLE_SHIFT      0
#define KG_EVENT_CTRL_ENABLE_MASK       0x00000001u
#define KG_EVENT_STATUS                 0x0828u
#define KG_EVENT_STATUS_EVENTS_SHIFT    0
#define KG_EVENT_STATUS_EVENTS_MASK     0x0000FFFFu  /* events dropped */
#define KG_EVENT_STATUS_PPS_SHIFT       16
#define KG_EVENT_STATUS_PPS_MASK        0xFFFF0000u  /* PPS records dropped */

#define KG_PPS_CTRL                     0x0830u
#define KG_PPS_CTRL_ENABLE_SHIFT        0
#define KG_PPS_CTRL_ENABLE_MASK         0x00000001u
#define KG_PPS_PERIOD                   0x0834u
#define KG_PPS_FRACTION                 0x0838u
#define KG_PPS_STEP                     0x083Cu
#define KG_PPS_WIDTH                    0x0840u
#define KG_PPS_START_LO                 0x0844u
#define KG_PPS_START_HI                 0x0848u  /* a write arms the first edge */

/* ==========================================================================
 * DMA
 * ========================================================================== */

#define KG_RING_DUMP                    0u
#define KG_RING_MEASUREMENT             1u
#define KG_RING_ACQUISITION             2u
#define KG_RING_SNAPSHOT                3u
#define KG_RINGS                        4u

#define KG_RECORD_BYTES                 64u
#define KG_SNAPSHOT_RECORD_BYTES        256u

/* Registers of ring r */
#define KG_RING_BASE(r)                 (0x0900u + 0x40u * (r))
#define KG_RING_BASE_LO(r)              (KG_RING_BASE(r) + 0x00u)
#define KG_RING_BASE_HI(r)              (KG_RING_BASE(r) + 0x04u)
#define KG_RING_SIZE(r)                 (KG_RING_BASE(r) + 0x08u)
#define KG_RING_CTRL(r)                 (KG_RING_BASE(r) + 0x0Cu)
#define KG_RING_WRITE(r)                (KG_RING_BASE(r) + 0x10u)
#define KG_RING_READ(r)                 (KG_RING_BASE(r) + 0x14u)
#define KG_RING_STATUS(r)               (KG_RING_BASE(r) + 0x18u)
#define KG_RING_DISCARDED(r)            (KG_RING_BASE(r) + 0x1Cu)
#define KG_RING_IRQ_COUNT(r)            (KG_RING_BASE(r) + 0x20u)
#define KG_RING_IRQ_TIMEOUT(r)          (KG_RING_BASE(r) + 0x24u)

#define KG_RING_SIZE_LOG2_SHIFT         0
#define KG_RING_SIZE_LOG2_MASK          0x0000001Fu
#define KG_RING_CTRL_ENABLE_SHIFT       0
#define KG_RING_CTRL_ENABLE_MASK        0x00000001u
#define KG_RING_POINTER_SHIFT           0
#define KG_RING_POINTER_MASK            0x00FFFFFFu
#define KG_RING_STATUS_ERROR_SHIFT      0
#define KG_RING_STATUS_ERROR_MASK       0x00000001u
#define KG_RING_STATUS_FULL_SHIFT       1
#define KG_RING_STATUS_FULL_MASK        0x00000002u
#define KG_RING_STATUS_RESPONSE_SHIFT   2
#define KG_RING_STATUS_RESPONSE_MASK    0x0000000Cu
#define KG_RING_IRQ_COUNT_RECORDS_SHIFT 0
#define KG_RING_IRQ_COUNT_RECORDS_MASK  0x0000FFFFu
#define KG_RING_IRQ_TIMEOUT_CYCLES_SHIFT 0
#define KG_RING_IRQ_TIMEOUT_CYCLES_MASK  0x00FFFFFFu

#define KG_LOAD_ADDR_LO                 0x0A00u
#define KG_LOAD_ADDR_HI                 0x0A04u
#define KG_LOAD_WORDS                   0x0A08u
#define KG_LOAD_WORDS_COUNT_SHIFT       0
#define KG_LOAD_WORDS_COUNT_MASK        0x00003FFFu
#define KG_LOAD_TARGET                  0x0A0Cu
#define KG_LOAD_TARGET_WORD_SHIFT       0
#define KG_LOAD_TARGET_WORD_MASK        0x00001FFFu
#define KG_LOAD_CTRL                    0x0A10u
#define KG_LOAD_CTRL_START_SHIFT        0
#define KG_LOAD_CTRL_START_MASK         0x00000001u
#define KG_LOAD_CTRL_SNAPSHOT_SHIFT     1
#define KG_LOAD_CTRL_SNAPSHOT_MASK      0x00000002u
#define KG_LOAD_STATUS                  0x0A14u
#define KG_LOAD_STATUS_BUSY_SHIFT       0
#define KG_LOAD_STATUS_BUSY_MASK        0x00000001u
#define KG_LOAD_STATUS_ERROR_SHIFT      1
#define KG_LOAD_STATUS_ERROR_MASK       0x00000002u

/* ==========================================================================
 * Interrupts
 * ========================================================================== */

#define KG_INT_STATUS                   0x0B00u
#define KG_INT_MASK                     0x0B04u

#define KG_INT_RING(r)                  (1u << (r))
#define KG_INT_ACQ_DONE                 (1u << 4)
#define KG_INT_TIC_DONE                 (1u << 5)
#define KG_INT_EVENT                    (1u << 6)
#define KG_INT_PPS                      (1u << 7)
#define KG_INT_HISTOGRAM                (1u << 8)
#define KG_INT_RING_ERROR               (1u << 9)
#define KG_INT_OVERRUN                  (1u << 10)
#define KG_INT_CLOCK_LOST               (1u << 11)
#define KG_INT_TIMEBASE                 (1u << 12)
#define KG_INT_CMD_REFUSED              (1u << 13)
#define KG_INT_LOAD_ERROR               (1u << 14)

#define KG_INT_GROUP_RING               0x000Fu
#define KG_INT_GROUP_ACQ                0x0010u
#define KG_INT_GROUP_TIME               0x01E0u
#define KG_INT_GROUP_ERROR              0x7E00u

/* ==========================================================================
 * Records
 * ========================================================================== */

/* A record field is given by the bit number of its lowest bit within the
 * record (beat 0 holds bits 127:0, little-endian) and its width. */
static inline uint64_t kg_record_field(const uint32_t *record, unsigned lsb, unsigned width)
{
    uint64_t value = 0;
    for (unsigned bit = 0; bit < width; bit++) {
        unsigned position = lsb + bit;
        value |= (uint64_t)((record[position >> 5] >> (position & 31u)) & 1u) << bit;
    }
    return value;
}

#define KG_REC_DUMP                     1u
#define KG_REC_COMMAND_STATUS           2u
#define KG_REC_CHANNEL_STOP             3u
#define KG_REC_TIC_LATCH                4u
#define KG_REC_TIC_DONE                 5u
#define KG_REC_EVENT                    6u
#define KG_REC_PPS                      7u
#define KG_REC_ACQ_BIN                  8u
#define KG_REC_ACQ_SUMMARY              9u
#define KG_REC_TIMEBASE                 11u
#define KG_REC_ACQ_JOB                  12u

/* Header, every 64-byte record */
#define KG_REC_KIND_LSB                 0u
#define KG_REC_KIND_WIDTH               4u
#define KG_REC_BAND_LSB                 4u
#define KG_REC_BAND_WIDTH               2u
#define KG_REC_CHANNEL_LSB              6u
#define KG_REC_CHANNEL_WIDTH            7u
#define KG_REC_FLAGS_LSB                16u
#define KG_REC_FLAGS_WIDTH              8u

/* Dump (kind 1) */
#define KG_DUMP_FLAG_FIRST              (1u << 0)
#define KG_DUMP_FLAG_SLEW               (1u << 1)
#define KG_DUMP_FLAG_RATE               (1u << 2)
#define KG_DUMP_FLAG_LOOP               (1u << 4)
#define KG_DUMP_FLAG_PHASE_LOCK         (1u << 5)
#define KG_DUMP_FLAG_FINAL              (1u << 6)
#define KG_DUMP_EPOCH_LSB               32u
#define KG_DUMP_EPOCH_WIDTH             32u
#define KG_DUMP_SAMPLES_LSB             64u
#define KG_DUMP_SAMPLES_WIDTH           24u
#define KG_DUMP_LAST_SAMPLE_LSB         88u
#define KG_DUMP_LAST_SAMPLE_WIDTH       40u
#define KG_DUMP_ACC_WIDTH               32u

/* Accumulators of tap t, I and Q */
#define KG_TAP_VE                       0u
#define KG_TAP_E                        1u
#define KG_TAP_P                        2u
#define KG_TAP_L                        3u
#define KG_TAP_VL                       4u
#define KG_TAP_DP                       5u
#define KG_DUMP_ACC_I_LSB(t)            (128u + 64u * (t))
#define KG_DUMP_ACC_Q_LSB(t)            (160u + 64u * (t))

/* Command status (kind 2) and channel stop (kind 3) */
#define KG_CMD_REC_STATUS_LSB           16u
#define KG_CMD_REC_STATUS_WIDTH         8u
#define KG_CMD_REC_OPCODE_LSB           24u
#define KG_CMD_REC_OPCODE_WIDTH         4u
#define KG_CMD_REC_TAG_LSB              32u
#define KG_CMD_REC_TAG_WIDTH            8u
#define KG_CMD_REC_EPOCH_LSB            64u
#define KG_CMD_REC_EPOCH_WIDTH          32u
#define KG_CMD_REC_PAYLOAD_LSB          96u
#define KG_CMD_REC_PAYLOAD_WIDTH        64u
#define KG_STOP_REC_NEXT_SAMPLE_LSB     96u
#define KG_STOP_REC_NEXT_SAMPLE_WIDTH   64u

/* TIC latch (kind 4) */
#define KG_TIC_REC_NUMBER_LSB           16u
#define KG_TIC_REC_NUMBER_WIDTH         8u
#define KG_TIC_REC_NOT_LATCHED_LSB      24u
#define KG_TIC_REC_NOT_LATCHED_WIDTH    1u
#define KG_TIC_REC_COUNT_LSB            32u
#define KG_TIC_REC_COUNT_WIDTH          64u
#define KG_TIC_REC_EPOCH_LSB            96u
#define KG_TIC_REC_EPOCH_WIDTH          32u
#define KG_TIC_REC_PERIOD_LSB           128u
#define KG_TIC_REC_PERIOD_WIDTH         9u
#define KG_TIC_REC_CHIP_LSB             138u
#define KG_TIC_REC_CHIP_WIDTH           14u
#define KG_TIC_REC_SECONDARY_LSB        152u
#define KG_TIC_REC_SECONDARY_WIDTH      7u
#define KG_TIC_REC_CODE_FRACTION_LSB    160u
#define KG_TIC_REC_CODE_FRACTION_WIDTH  32u
#define KG_TIC_REC_CARRIER_FRACTION_LSB 192u
#define KG_TIC_REC_CARRIER_FRACTION_WIDTH 32u
#define KG_TIC_REC_CARRIER_CYCLES_LSB   224u
#define KG_TIC_REC_CARRIER_CYCLES_WIDTH 32u
#define KG_TIC_REC_CODE_RATE_LSB        256u
#define KG_TIC_REC_CODE_RATE_WIDTH      32u
#define KG_TIC_REC_CARRIER_RATE_LSB     288u
#define KG_TIC_REC_CARRIER_RATE_WIDTH   32u

/* TIC completion (kind 5) */
#define KG_TIC_DONE_REC_MISSED_LSB      96u
#define KG_TIC_DONE_REC_MISSED_WIDTH    1u
#define KG_TIC_DONE_REC_ABORTED_LSB     97u
#define KG_TIC_DONE_REC_ABORTED_WIDTH   1u
#define KG_TIC_DONE_REC_LATCHES_LSB     104u
#define KG_TIC_DONE_REC_LATCHES_WIDTH   8u

/* Event tag (kind 6), PPS (kind 7) and timebase (kind 11): a number modulo
 * 256 in the flags field and a receiver count at KG_TIC_REC_COUNT_LSB */
#define KG_PPS_REC_QERR_LSB             96u
#define KG_PPS_REC_QERR_WIDTH           32u

/* Acquisition bin (kind 8), summary (kind 9) and job (kind 12) */
#define KG_ACQ_REC_STATUS_DONE          0u
#define KG_ACQ_REC_STATUS_TIMEBASE      1u
#define KG_ACQ_REC_STATUS_ABORTED       2u
#define KG_ACQ_REC_STATUS_SATURATED     3u
#define KG_ACQ_REC_STATUS_SLOT_REFUSED  4u
#define KG_ACQ_REC_STATUS_OVERRUN       5u
#define KG_ACQ_REC_STATUS_BAD_SETTING   6u
#define KG_ACQ_REC_STATUS_LOAD_ERROR    7u
#define KG_ACQ_REC_STATUS_LSB           16u
#define KG_ACQ_REC_STATUS_WIDTH         8u
#define KG_ACQ_REC_JOB_LSB              24u
#define KG_ACQ_REC_JOB_WIDTH            8u
#define KG_ACQ_REC_DOPPLER_LSB          32u
#define KG_ACQ_REC_DOPPLER_WIDTH        8u
#define KG_ACQ_REC_CODE_PHASE_LSB       48u
#define KG_ACQ_REC_CODE_PHASE_WIDTH     16u
#define KG_ACQ_REC_PEAK_LSB             64u
#define KG_ACQ_REC_PEAK_WIDTH           32u
#define KG_ACQ_REC_SECOND_PEAK_LSB      96u
#define KG_ACQ_REC_SECOND_PEAK_WIDTH    32u
#define KG_ACQ_REC_NOISE_LSB            128u
#define KG_ACQ_REC_NOISE_WIDTH          32u
#define KG_ACQ_REC_EXPONENT_LSB         160u
#define KG_ACQ_REC_EXPONENT_WIDTH       8u
#define KG_ACQ_REC_FIRST_COUNT_LSB      168u
#define KG_ACQ_REC_FIRST_COUNT_WIDTH    64u

/* Job record (kind 12): status, job number and first count as above, and
 * the sub-band of a ring capture in the header's band field */
#define KG_ACQ_JOB_REC_CODE_LSB         32u
#define KG_ACQ_JOB_REC_CODE_WIDTH       3u
#define KG_ACQ_JOB_REC_SAMPLES_LSB      64u
#define KG_ACQ_JOB_REC_SAMPLES_WIDTH    17u

#endif /* KG_REGS_H */
