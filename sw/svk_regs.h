/* ============================================================================
 * svk_regs.h : Sivakasi-DEMOD register map for software
 * ============================================================================ */

#ifndef SVK_REGS_H
#define SVK_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Address map
 * ------------------------------------------------------------------------- */
#define SVK_GLOBAL_BASE                 0x0000u
#define SVK_CARRIER_BASE                0x1000u
#define SVK_CARRIER_STRIDE              0x0100u
#define SVK_COEF_BASE                   0x8000u
#define SVK_COEF_CARRIER_STRIDE         0x0800u
#define SVK_COEF_BANK_STRIDE            0x0100u
#define SVK_COEF_INDEX_STRIDE           0x0004u
#define SVK_MAX_CARRIERS                16u

#define SVK_CARRIER_ADDR(carrier, offset) \
  (SVK_CARRIER_BASE + (uint32_t)(carrier) * SVK_CARRIER_STRIDE + (offset))
#define SVK_COEF_ADDR(carrier, bank, index)                   \
  (SVK_COEF_BASE + (uint32_t)(carrier) * SVK_COEF_CARRIER_STRIDE + \
   (uint32_t)(bank) * SVK_COEF_BANK_STRIDE + (uint32_t)(index) * SVK_COEF_INDEX_STRIDE)

/* ----------------------------------------------------------------------------
 * Global registers (absolute offsets)
 * ------------------------------------------------------------------------- */
#define SVK_ID                          0x0000u
#define SVK_ID_RESET                    0x53564B44u
#define SVK_ID_VALUE_SHIFT              0u
#define SVK_ID_VALUE_MASK               0xFFFFFFFFu

#define SVK_VERSION                     0x0004u
#define SVK_VERSION_RESET               0x00010002u
#define SVK_VERSION_MINOR_SHIFT         0u
#define SVK_VERSION_MINOR_MASK          0x0000FFFFu
#define SVK_VERSION_MAJOR_SHIFT         16u
#define SVK_VERSION_MAJOR_MASK          0xFFFF0000u

#define SVK_BUILD                       0x0008u
#define SVK_BUILD_NUM_CARRIERS_SHIFT    0u
#define SVK_BUILD_NUM_CARRIERS_MASK     0x0000001Fu
#define SVK_BUILD_INPUT_WIDTH_SHIFT     8u
#define SVK_BUILD_INPUT_WIDTH_MASK      0x00001F00u
#define SVK_BUILD_SOFT_WIDTH_SHIFT      16u
#define SVK_BUILD_SOFT_WIDTH_MASK       0x000F0000u

#define SVK_IRQ_STATUS                  0x000Cu
#define SVK_IRQ_STATUS_RESET            0x00000000u
#define SVK_IRQ_STATUS_CARRIERS_SHIFT   0u
#define SVK_IRQ_STATUS_CARRIERS_MASK    0x0000FFFFu

#define SVK_EVENT_PENDING               0x0010u
#define SVK_EVENT_PENDING_RESET         0x00000000u
#define SVK_EVENT_PENDING_CARRIERS_SHIFT 0u
#define SVK_EVENT_PENDING_CARRIERS_MASK 0x0000FFFFu

#define SVK_ENABLE_STATUS               0x0014u
#define SVK_ENABLE_STATUS_RESET         0x00000000u
#define SVK_ENABLE_STATUS_CARRIERS_SHIFT 0u
#define SVK_ENABLE_STATUS_CARRIERS_MASK 0x0000FFFFu

#define SVK_BUSY_STATUS                 0x0018u
#define SVK_BUSY_STATUS_RESET           0x00000000u
#define SVK_BUSY_STATUS_CARRIERS_SHIFT  0u
#define SVK_BUSY_STATUS_CARRIERS_MASK   0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Carrier registers (offsets inside one carrier block)
 * ------------------------------------------------------------------------- */
#define SVK_CONTROL                     0x000u
#define SVK_CONTROL_RESET               0x00000000u
#define SVK_CONTROL_COMMAND_SHIFT       0u
#define SVK_CONTROL_COMMAND_MASK        0x00000003u
#define SVK_COMMAND_NONE                0u
#define SVK_COMMAND_START               1u
#define SVK_COMMAND_STOP                2u

#define SVK_STATUS                      0x004u
#define SVK_STATUS_ENABLE_SHIFT         0u
#define SVK_STATUS_ENABLE_MASK          0x00000001u
#define SVK_STATUS_STARTING_SHIFT       1u
#define SVK_STATUS_STARTING_MASK        0x00000002u
#define SVK_STATUS_RESTART_BUSY_SHIFT   2u
#define SVK_STATUS_RESTART_BUSY_MASK    0x00000004u
#define SVK_STATUS_NORM_ERROR_SHIFT     3u
#define SVK_STATUS_NORM_ERROR_MASK      0x00000008u
#define SVK_STATUS_NORM_TIMEOUT_SHIFT   4u
#define SVK_STATUS_NORM_TIMEOUT_MASK    0x00000010u
#define SVK_STATUS_ACQ_DONE_SHIFT       5u
#define SVK_STATUS_ACQ_DONE_MASK        0x00000020u
#define SVK_STATUS_ACQ_BUSY_SHIFT       6u
#define SVK_STATUS_ACQ_BUSY_MASK        0x00000040u
#define SVK_STATUS_CARRIER_LOCK_SHIFT   8u
#define SVK_STATUS_CARRIER_LOCK_MASK    0x00000100u
#define SVK_STATUS_RESOLVER_LOCK_SHIFT  9u
#define SVK_STATUS_RESOLVER_LOCK_MASK   0x00000200u
#define SVK_STATUS_FRAMER_LOCK_SHIFT    10u
#define SVK_STATUS_FRAMER_LOCK_MASK     0x00000400u
#define SVK_STATUS_HYPOTHESIS_LOCK_SHIFT 11u
#define SVK_STATUS_HYPOTHESIS_LOCK_MASK 0x00000800u
#define SVK_STATUS_HYPOTHESIS_SHIFT     16u
#define SVK_STATUS_HYPOTHESIS_MASK      0x007F0000u
#define SVK_HYPOTHESIS_MAP_SHIFT        3u
#define SVK_HYPOTHESIS_PHASE_MASK       0x07u
#define SVK_STATUS_EPOCH_SHIFT          24u
#define SVK_STATUS_EPOCH_MASK           0x03000000u

#define SVK_ACQ_BIN                     0x008u
#define SVK_ACQ_BIN_RESET               0x00000000u
#define SVK_ACQ_BIN_BIN_SHIFT           0u
#define SVK_ACQ_BIN_BIN_MASK            0xFFFFFFFFu

#define SVK_ACQ_FREQUENCY               0x00Cu
#define SVK_ACQ_FREQUENCY_RESET         0x00000000u
#define SVK_ACQ_FREQUENCY_WORD_SHIFT    0u
#define SVK_ACQ_FREQUENCY_WORD_MASK     0xFFFFFFFFu

/* A read of MER_ERROR holds MER_SIGNAL of the carrier for the next MER_SIGNAL read */
#define SVK_MER_ERROR                   0x010u
#define SVK_MER_ERROR_VALUE_SHIFT       0u
#define SVK_MER_ERROR_VALUE_MASK        0xFFFFFFFFu

#define SVK_MER_SIGNAL                  0x014u
#define SVK_MER_SIGNAL_VALUE_SHIFT      0u
#define SVK_MER_SIGNAL_VALUE_MASK       0xFFFFFFFFu

#define SVK_NOISE                       0x018u
#define SVK_NOISE_VALUE_SHIFT           0u
#define SVK_NOISE_VALUE_MASK            0x0000FFFFu

/* Record of the last burst detection, kept across restarts */
#define SVK_BURST_METRIC                0x02Cu
#define SVK_BURST_METRIC_RESET          0x00000000u
#define SVK_BURST_METRIC_VALUE_SHIFT    0u
#define SVK_BURST_METRIC_VALUE_MASK     0x0000FFFFu

#define SVK_BURST_FREQUENCY             0x030u
#define SVK_BURST_FREQUENCY_RESET       0x00000000u
#define SVK_BURST_FREQUENCY_WORD_SHIFT  0u
#define SVK_BURST_FREQUENCY_WORD_MASK   0xFFFFFFFFu

#define SVK_BURST_TIMING                0x034u
#define SVK_BURST_TIMING_RESET          0x00000000u
#define SVK_BURST_TIMING_OFFSET_SHIFT   0u
#define SVK_BURST_TIMING_OFFSET_MASK    0x0001FFFFu
#define SVK_BURST_TIMING_ON_TIME_SHIFT  24u
#define SVK_BURST_TIMING_ON_TIME_MASK   0x01000000u

#define SVK_BURST_STATE                 0x038u
#define SVK_BURST_STATE_STATE_SHIFT     0u
#define SVK_BURST_STATE_STATE_MASK      0x00000003u
#define SVK_BURST_STATE_WAITING         0u
#define SVK_BURST_STATE_TAIL            1u
#define SVK_BURST_STATE_PAYLOAD         2u

/* Event bits, shared by EVENT_STATUS and EVENT_ENABLE */
#define SVK_EVENT_STATUS                0x020u
#define SVK_EVENT_STATUS_RESET          0x00000000u
#define SVK_EVENT_ENABLE                0x024u
#define SVK_EVENT_ENABLE_RESET          0x00000000u
#define SVK_EVENT_OVERRUN_SHIFT         0u
#define SVK_EVENT_LOCK_LOSS_SHIFT       1u
#define SVK_EVENT_CYCLE_SLIP_SHIFT      2u
#define SVK_EVENT_RESOLVER_TIMEOUT_SHIFT 3u
#define SVK_EVENT_POLARITY_SLIP_SHIFT   4u
#define SVK_EVENT_SYNC_LOSS_SHIFT       5u
#define SVK_EVENT_CORRECTED_SHIFT       6u
#define SVK_EVENT_UNCORRECTABLE_SHIFT   7u
#define SVK_EVENT_DELIVERED_SHIFT       8u
#define SVK_EVENT_DROPPED_SHIFT         9u
#define SVK_EVENT_NORM_ERROR_SHIFT      10u
#define SVK_EVENT_ACQ_DONE_SHIFT        11u
#define SVK_EVENT_HUNT_OVERFLOW_SHIFT   12u
#define SVK_EVENT_BURST_ABANDONED_SHIFT 13u
#define SVK_EVENT_BURST_CONFIRMED_SHIFT 14u
#define SVK_EVENT_SYNC_ERROR_SHIFT      15u
#define SVK_EVENT_ALL_MASK              0x0000FFFFu

/* Counter clear bits, one per counter in counter address order */
#define SVK_COUNTER_CLEAR               0x028u
#define SVK_COUNTER_CLEAR_RESET         0x00000000u
#define SVK_COUNTER_CLEAR_ALL_MASK      0x00007FFFu

#define SVK_OVERRUN_COUNT               0x040u
#define SVK_LOCK_LOSS_COUNT             0x044u
#define SVK_CYCLE_SLIP_COUNT            0x048u
#define SVK_RESOLVER_TIMEOUT_COUNT      0x04Cu
#define SVK_POLARITY_SLIP_COUNT         0x050u
#define SVK_SYNC_LOSS_COUNT             0x054u
#define SVK_CORRECTED_BYTE_COUNT        0x058u
#define SVK_UNCORRECTABLE_COUNT         0x05Cu
#define SVK_DELIVERED_COUNT             0x060u
#define SVK_DROPPED_COUNT               0x064u
#define SVK_HUNT_OVERFLOW_COUNT         0x068u
#define SVK_ACQ_DONE_COUNT              0x06Cu
#define SVK_BURST_CONFIRMED_COUNT       0x070u
#define SVK_BURST_ABANDONED_COUNT       0x074u
#define SVK_SYNC_ERROR_COUNT            0x078u
#define SVK_COUNTER_FIRST               0x040u
#define SVK_COUNTER_NUMBER              15u
#define SVK_COUNTER_RESET               0x00000000u

/* Shadow parameter set */
#define SVK_NCO_WORD                    0x080u
#define SVK_NCO_WORD_RESET              0x00000000u
#define SVK_NCO_WORD_WORD_SHIFT         0u
#define SVK_NCO_WORD_WORD_MASK          0xFFFFFFFFu

#define SVK_DECIMATION                  0x084u
#define SVK_DECIMATION_RESET            0x00000004u
#define SVK_DECIMATION_CIC_RATIO_SHIFT  0u
#define SVK_DECIMATION_CIC_RATIO_MASK   0x0000007Fu
#define SVK_DECIMATION_HALFBAND_COUNT_SHIFT 8u
#define SVK_DECIMATION_HALFBAND_COUNT_MASK 0x00000300u

#define SVK_OUTPUT_GAIN                 0x088u
#define SVK_OUTPUT_GAIN_RESET           0x00010000u
#define SVK_OUTPUT_GAIN_GAIN_SHIFT      0u
#define SVK_OUTPUT_GAIN_GAIN_MASK       0x0003FFFFu
#define SVK_OUTPUT_GAIN_EXPONENT_SHIFT  18u
#define SVK_OUTPUT_GAIN_EXPONENT_MASK   0x001C0000u

#define SVK_TIMING_STEP                 0x08Cu
#define SVK_TIMING_STEP_RESET           0x00800000u
#define SVK_TIMING_STEP_STEP_SHIFT      0u
#define SVK_TIMING_STEP_STEP_MASK       0x00FFFFFFu
#define SVK_TIMING_STEP_MIN             0x00400000u
#define SVK_TIMING_STEP_MAX             0x00800000u

#define SVK_TIMING_STEP_RECIP           0x090u
#define SVK_TIMING_STEP_RECIP_RESET     0x00010000u
#define SVK_TIMING_STEP_RECIP_RECIP_SHIFT 0u
#define SVK_TIMING_STEP_RECIP_RECIP_MASK 0x0003FFFFu
#define SVK_TIMING_STEP_RECIP_MIN       0x00010000u
#define SVK_TIMING_STEP_RECIP_MAX       0x00020000u

#define SVK_TIMING_GAIN                 0x094u
#define SVK_TIMING_GAIN_RESET           0x00000000u
#define SVK_TIMING_GAIN_KP_SHIFT        0u
#define SVK_TIMING_GAIN_KP_MASK         0x0000FFFFu
#define SVK_TIMING_GAIN_KI_SHIFT        16u
#define SVK_TIMING_GAIN_KI_MASK         0xFFFF0000u

#define SVK_MODE                        0x098u
#define SVK_MODE_RESET                  0x00000001u
#define SVK_MODE_MODULATION_SHIFT       0u
#define SVK_MODE_MODULATION_MASK        0x00000003u
#define SVK_MODE_CODE_RATE_SHIFT        4u
#define SVK_MODE_CODE_RATE_MASK         0x00000070u
#define SVK_MODE_DROP_UNCORRECTABLE_SHIFT 8u
#define SVK_MODE_DROP_UNCORRECTABLE_MASK 0x00000100u
#define SVK_MODULATION_BPSK             0u
#define SVK_MODULATION_QPSK             1u
#define SVK_MODULATION_OQPSK            2u
#define SVK_MODULATION_8PSK             3u
#define SVK_CODE_RATE_1_2               0u
#define SVK_CODE_RATE_2_3               1u
#define SVK_CODE_RATE_3_4               2u
#define SVK_CODE_RATE_5_6               3u
#define SVK_CODE_RATE_7_8               4u

#define SVK_CARRIER_GAIN                0x09Cu
#define SVK_CARRIER_GAIN_RESET          0x00000000u
#define SVK_CARRIER_GAIN_KP_SHIFT       0u
#define SVK_CARRIER_GAIN_KP_MASK        0x0000FFFFu
#define SVK_CARRIER_GAIN_KI_SHIFT       16u
#define SVK_CARRIER_GAIN_KI_MASK        0xFFFF0000u

#define SVK_AGC                         0x0A0u
#define SVK_AGC_RESET                   0x00084000u
#define SVK_AGC_REFERENCE_SHIFT         0u
#define SVK_AGC_REFERENCE_MASK          0x0000FFFFu
#define SVK_AGC_SHIFT_SHIFT             16u
#define SVK_AGC_SHIFT_MASK              0x001F0000u
#define SVK_AGC_REFERENCE_MIN           0x0001u
#define SVK_AGC_REFERENCE_MAX           0x7FFFu

#define SVK_LOCK                        0x0A4u
#define SVK_LOCK_RESET                  0x00A81000u
#define SVK_LOCK_THRESHOLD_SHIFT        0u
#define SVK_LOCK_THRESHOLD_MASK         0x0000FFFFu
#define SVK_LOCK_LOCK_WINDOW_LOG2_SHIFT 16u
#define SVK_LOCK_LOCK_WINDOW_LOG2_MASK  0x000F0000u
#define SVK_LOCK_MER_WINDOW_LOG2_SHIFT  20u
#define SVK_LOCK_MER_WINDOW_LOG2_MASK   0x00F00000u

#define SVK_ACQUISITION                 0x0A8u
#define SVK_ACQUISITION_RESET           0x04000004u
#define SVK_ACQUISITION_FRAMES_SHIFT    0u
#define SVK_ACQUISITION_FRAMES_MASK     0x0000001Fu
#define SVK_ACQUISITION_SETTLE_SHIFT    16u
#define SVK_ACQUISITION_SETTLE_MASK     0xFFFF0000u
/* START of an 8PSK carrier refused below this FRAMES value */
#define SVK_ACQUISITION_FRAMES_MIN_8PSK 4u

#define SVK_RESOLVER                    0x0ACu
/* 0 is reserved and selects the SVK_RESOLVER_RATE_x_y_VALUE of the programmed rate */
#define SVK_RESOLVER_RESET              0x00000000u
#define SVK_RESOLVER_WINDOW_LOG2_SHIFT  0u
#define SVK_RESOLVER_WINDOW_LOG2_MASK   0x0000000Fu
#define SVK_RESOLVER_MARGIN_SHIFT       8u
#define SVK_RESOLVER_MARGIN_MASK        0x0000FF00u
#define SVK_RESOLVER_THRESHOLD_SHIFT    16u
#define SVK_RESOLVER_THRESHOLD_MASK     0x00FF0000u

#define SVK_RESOLVER_TIMEOUT            0x0B0u
#define SVK_RESOLVER_TIMEOUT_RESET      0x00001000u
#define SVK_RESOLVER_TIMEOUT_TIMEOUT_SHIFT 0u
#define SVK_RESOLVER_TIMEOUT_TIMEOUT_MASK 0x0000FFFFu

#define SVK_FRAMER                      0x0B4u
#define SVK_FRAMER_RESET                0x00040033u
#define SVK_FRAMER_HITS_SHIFT           0u
#define SVK_FRAMER_HITS_MASK            0x0000000Fu
#define SVK_FRAMER_MISSES_SHIFT         4u
#define SVK_FRAMER_MISSES_MASK          0x000000F0u
#define SVK_FRAMER_MAP_TIMEOUT_SHIFT    16u
#define SVK_FRAMER_MAP_TIMEOUT_MASK     0xFFFF0000u

#define SVK_CARRIER_TIMEOUT             0x0B8u
#define SVK_CARRIER_TIMEOUT_RESET       0x00000040u
#define SVK_CARRIER_TIMEOUT_TIMEOUT_SHIFT 0u
#define SVK_CARRIER_TIMEOUT_TIMEOUT_MASK 0x0000FFFFu

#define SVK_BURST                       0x0BCu
#define SVK_BURST_RESET                 0x00080100u
#define SVK_BURST_ENABLE_SHIFT          0u
#define SVK_BURST_ENABLE_MASK           0x00000001u
#define SVK_BURST_PACKETS_SHIFT         8u
#define SVK_BURST_PACKETS_MASK          0x00001F00u
#define SVK_BURST_CONFIRM_SHIFT         16u
#define SVK_BURST_CONFIRM_MASK          0x001F0000u
#define SVK_BURST_PACKETS_MIN           1u
#define SVK_BURST_PACKETS_MAX           16u
#define SVK_BURST_CONFIRM_MAX           16u

#define SVK_BURST_DETECT                0x0C0u
#define SVK_BURST_DETECT_RESET          0x00001400u
#define SVK_BURST_DETECT_THRESHOLD_SHIFT 0u
#define SVK_BURST_DETECT_THRESHOLD_MASK 0x0000FFFFu

#define SVK_BURST_GEAR                  0x0C4u
#define SVK_BURST_GEAR_RESET            0x00000200u
#define SVK_BURST_GEAR_GEAR_SHIFT       0u
#define SVK_BURST_GEAR_GEAR_MASK        0x0000FFFFu

#define SVK_BURST_TIMING_GAIN           0x0C8u
#define SVK_BURST_TIMING_GAIN_RESET     0x00000000u
#define SVK_BURST_TIMING_GAIN_KP_SHIFT  0u
#define SVK_BURST_TIMING_GAIN_KP_MASK   0x0000FFFFu
#define SVK_BURST_TIMING_GAIN_KI_SHIFT  16u
#define SVK_BURST_TIMING_GAIN_KI_MASK   0xFFFF0000u

#define SVK_BURST_CARRIER_GAIN          0x0CCu
#define SVK_BURST_CARRIER_GAIN_RESET    0x00000000u
#define SVK_BURST_CARRIER_GAIN_KP_SHIFT 0u
#define SVK_BURST_CARRIER_GAIN_KP_MASK  0x0000FFFFu
#define SVK_BURST_CARRIER_GAIN_KI_SHIFT 16u
#define SVK_BURST_CARRIER_GAIN_KI_MASK  0xFFFF0000u

/* ----------------------------------------------------------------------------
 * START lock timer and map timeout
 * ------------------------------------------------------------------------- */
/* 256 TIMEOUT b R >= R (2^(w+1) + L) + ((G - 1) MAP_TIMEOUT + max(H, 1) + 1) 1632,
   checked for 8PSK at every rate and for QPSK and OQPSK where G > 1 */
#define SVK_CARRIER_TIMEOUT_UNIT_SYMBOLS 256u
#define SVK_FRAMER_PERIOD_BITS          1632u
#define SVK_SYMBOL_BITS_BPSK            1u
#define SVK_SYMBOL_BITS_QPSK            2u
#define SVK_SYMBOL_BITS_OQPSK           2u
#define SVK_SYMBOL_BITS_8PSK            3u
/* MAP_TIMEOUT below this is refused wherever G > 1 */
#define SVK_FRAMER_MAP_TIMEOUT_MIN_TIE  3u
/* HITS below this is refused wherever G > 1 */
#define SVK_FRAMER_HITS_MIN_TIE         2u
#define SVK_8PSK_TIE_GROUP_RATE_1_2     1u
#define SVK_8PSK_TIE_GROUP_RATE_2_3     2u
#define SVK_8PSK_TIE_GROUP_RATE_3_4     1u
#define SVK_8PSK_TIE_GROUP_RATE_5_6     2u
#define SVK_8PSK_TIE_GROUP_RATE_7_8     4u
/* QPSK and OQPSK share their groups */
#define SVK_QPSK_TIE_GROUP_RATE_1_2     1u
#define SVK_QPSK_TIE_GROUP_RATE_2_3     1u
#define SVK_QPSK_TIE_GROUP_RATE_3_4     1u
#define SVK_QPSK_TIE_GROUP_RATE_5_6     2u
#define SVK_QPSK_TIE_GROUP_RATE_7_8     1u

/* ----------------------------------------------------------------------------
 * Coefficient windows
 * ------------------------------------------------------------------------- */
#define SVK_COEF_BANK_HALFBAND1         0u
#define SVK_COEF_BANK_HALFBAND2         1u
#define SVK_COEF_BANK_HALFBAND3         2u
#define SVK_COEF_BANK_COMPENSATOR       3u
#define SVK_COEF_BANK_MATCHED           4u
#define SVK_COEF_PREFILTER_SLOTS        7u
#define SVK_COEF_MATCHED_SLOTS          33u
#define SVK_COEF_DATA_SHIFT             0u
#define SVK_COEF_DATA_MASK              0x0003FFFFu

/* ----------------------------------------------------------------------------
 * Timing of the APB interface, in wait states
 * ------------------------------------------------------------------------- */
#define SVK_WAIT_STATES                 1u
#define SVK_START_WAIT_STATES_BASE       6u
#define SVK_START_WAIT_STATES(num_carriers) ((num_carriers) + SVK_START_WAIT_STATES_BASE)

/* ----------------------------------------------------------------------------
 * RESOLVER register values for each code rate
 * ------------------------------------------------------------------------- */
#define SVK_RESOLVER_RATE_1_2_VALUE     0x00200808u
#define SVK_RESOLVER_RATE_2_3_VALUE     0x00140609u
#define SVK_RESOLVER_RATE_3_4_VALUE     0x0010040Au
#define SVK_RESOLVER_RATE_5_6_VALUE     0x000A040Au
#define SVK_RESOLVER_RATE_7_8_VALUE     0x0008030Au

#endif /* SVK_REGS_H */
