/* Unau-BF register map, descriptor words and line block header. */
#ifndef UBF_REGS_H
#define UBF_REGS_H

#include <stdint.h>

#define UBF_FIELD_GET(value, name) (((uint32_t)(value) >> name##_SHIFT) & name##_MASK)
#define UBF_FIELD_SET(value, name) (((uint32_t)(value) & name##_MASK) << name##_SHIFT)

/* Identification and configuration */
#define UBF_ID                      0x000u
#define UBF_ID_VALUE                0x55424601u
#define UBF_CONFIG                  0x004u
#define UBF_CONFIG_CHANNELS_SHIFT   0
#define UBF_CONFIG_CHANNELS_MASK    0xFFu
#define UBF_CONFIG_BEAMS_SHIFT      8
#define UBF_CONFIG_BEAMS_MASK       0xFu
#define UBF_CONFIG_LANES_SHIFT      16
#define UBF_CONFIG_LANES_MASK       0xFFu

/* Control */
#define UBF_CTRL                    0x008u
#define UBF_CTRL_ENABLE             (1u << 0)
#define UBF_CTRL_SHADOW_COMMIT      (1u << 1)

/* Status, interrupt enable (same bits) */
#define UBF_STATUS                  0x00Cu
#define UBF_IRQ_ENABLE              0x010u
#define UBF_STATUS_TRIGGER_OVERRUN  (1u << 0)
#define UBF_STATUS_TRIGGER_DISABLED (1u << 1)
#define UBF_STATUS_DESCRIPTOR_ERROR (1u << 2)
#define UBF_STATUS_CONTEXT_FULL     (1u << 3)
#define UBF_STATUS_WINDOW_ERROR     (1u << 4)
#define UBF_STATUS_ALIGN_ERROR      (1u << 5)
#define UBF_STATUS_OVERFLOW         (1u << 6)
#define UBF_STATUS_WRITE_ERROR      (1u << 7)
#define UBF_STATUS_READ_ERROR       (1u << 8)
#define UBF_STATUS_ANGLE_SEQUENCE   (1u << 9)
#define UBF_STATUS_LINE_DONE        (1u << 10)
#define UBF_STATUS_ENSEMBLE_SEQUENCE (1u << 11)
#define UBF_STATUS_ALL              0xFFFu

/* Block state */
#define UBF_STATE                   0x014u
#define UBF_STATE_IDLE              (1u << 0)
#define UBF_STATE_FIRING            (1u << 1)
#define UBF_STATE_TIMEBASE_RUNNING  (1u << 2)
#define UBF_STATE_COMMIT_PENDING    (1u << 3)
#define UBF_STATE_FRAME_SHIFT       16
#define UBF_STATE_FRAME_MASK        0xFFFFu

/* Event counters, saturating; any write clears */
#define UBF_TRIGGER_OVERRUN_COUNT   0x018u
#define UBF_TRIGGER_DISABLED_COUNT  0x01Cu
#define UBF_DESCRIPTOR_ERROR_COUNT  0x020u
#define UBF_WINDOW_ERROR_COUNT      0x024u
#define UBF_OVERFLOW_COUNT          0x028u

/* Last accepted firing and AXI error capture */
#define UBF_LAST_FIRING             0x02Cu
#define UBF_FIRING_INDEX_MASK       0x3FFu
#define UBF_WRITE_ERROR_ADDR        0x030u
#define UBF_WRITE_ERROR_FIRING      0x034u
#define UBF_READ_ERROR_ADDR         0x038u
#define UBF_READ_ERROR_FIRING       0x03Cu

/* Shadowed settings */
#define UBF_OUTPUT_BASE             0x040u
#define UBF_OUTPUT_STRIDE           0x044u
#define UBF_OUTPUT_ALIGN_MASK       0xFFFFFFF0u
#define UBF_OUTPUT_MODE             0x048u
#define UBF_OUTPUT_MODE_RF          (1u << 0)
#define UBF_OUTPUT_MODE_DECIMATION_SHIFT 4
#define UBF_OUTPUT_MODE_DECIMATION_MASK  0x3u
#define UBF_OUTPUT_MODE_GAIN_SHIFT_SHIFT 8
#define UBF_OUTPUT_MODE_GAIN_SHIFT_MASK  0xFu
#define UBF_NCO_STEP                0x04Cu
#define UBF_ELEMENT_PITCH           0x050u
#define UBF_ELEMENT_PITCH_MASK      0x3FFFFFFFu /* unsigned Q4.26 samples */
#define UBF_APERTURE_SLOPE          0x054u
#define UBF_APERTURE_MIN            0x058u
#define UBF_DEAD_MASK(word)         (0x060u + 4u * (uint32_t)(word))
#define UBF_FILTER_COEF(index)      (0x080u + 4u * (uint32_t)(index))
#define UBF_FILTER_COEFS            8u
#define UBF_WINDOW(index)           (0x100u + 4u * (uint32_t)(index))
#define UBF_WINDOW_ENTRIES          64u
#define UBF_DOPPLER_BASE            0x0E8u
#define UBF_DOPPLER_BASE_MASK       0xFFFFF000u /* address bits 31:12 of the filtered blocks */
#define UBF_DOPPLER_TAPS            0x0ECu
#define UBF_DOPPLER_TAPS_MASK       0x7u
#define UBF_DOPPLER_TAPS_MIN        2u
#define UBF_DOPPLER_TAPS_MAX        4u
#define UBF_DOPPLER_COEF(tap)       (0x0F0u + 4u * (uint32_t)(tap)) /* signed Q3.13 */
#define UBF_DOPPLER_COEF_MASK       0xFFFFu
#define UBF_DOPPLER_COEFS           4u

/* Live settings and per-channel status */
#define UBF_DC_CONTROL              0x05Cu
#define UBF_DC_CONTROL_SHIFT_MASK   0xFu
#define UBF_ALIGN_ERROR(word)       (0x0C0u + 4u * (uint32_t)(word))
#define UBF_SATURATION_COUNT(ch)    (0x200u + 4u * (uint32_t)(ch))
#define UBF_SATURATION_COUNT_MASK   0xFFFFu

/* Test pattern, live: a write that lands before slot 13 of period j applies from frame j + 2 */
#define UBF_TEST_PATTERN            0x0E0u
#define UBF_TEST_PATTERN_MODE_SHIFT 0
#define UBF_TEST_PATTERN_MODE_MASK  0x7u
#define UBF_TEST_PATTERN_AFE        0u
#define UBF_TEST_PATTERN_CONSTANT   1u
#define UBF_TEST_PATTERN_RAMP       2u
#define UBF_TEST_PATTERN_PRBS       3u
#define UBF_TEST_PATTERN_IMPULSE    4u
#define UBF_TEST_PATTERN_VALUE_SHIFT 16 /* signed 12-bit sample */
#define UBF_TEST_PATTERN_VALUE_MASK  0xFFFu
#define UBF_TEST_PATTERN_INTERVAL   0x0E4u
#define UBF_TEST_PATTERN_INTERVAL_SHIFT 0 /* samples, 0 is 65536 */
#define UBF_TEST_PATTERN_INTERVAL_MASK  0xFFFFu
#define UBF_TEST_PATTERN_PRBS_SEED(ch)  (0x800u + (uint32_t)(ch))

/* Descriptor table: word w of descriptor i */
#define UBF_DESC_BASE               0x8000u
#define UBF_DESC_WORDS              8u
#define UBF_DESC_ADDR(index, word)  (UBF_DESC_BASE + 32u * (uint32_t)(index) + 4u * (uint32_t)(word))

/* Word 0: T0 bits 31:0; T0 is signed Q13.19 samples, 33 bits with bit 32 in word 2 */
#define UBF_DESC_TX_OFFSET_LOW_SHIFT   0
#define UBF_DESC_TX_OFFSET_LOW_MASK    0xFFFFFFFFu
/* Word 1: T1 bits 31:0; T1 is signed Q1.32 samples per step, 34 bits with bits 33:32 in word 2 */
#define UBF_DESC_TX_SLOPE_LOW_SHIFT    0
#define UBF_DESC_TX_SLOPE_LOW_MASK     0xFFFFFFFFu
/* Word 2 */
#define UBF_DESC_TX_BEAM_OFFSET_SHIFT  0  /* signed Q6.22 samples per beam */
#define UBF_DESC_TX_BEAM_OFFSET_MASK   0x1FFFFFFFu
#define UBF_DESC_TX_OFFSET_HIGH_SHIFT  29 /* T0 bit 32 */
#define UBF_DESC_TX_OFFSET_HIGH_MASK   0x1u
#define UBF_DESC_TX_SLOPE_HIGH_SHIFT   30 /* T1 bits 33:32 */
#define UBF_DESC_TX_SLOPE_HIGH_MASK    0x3u
/* Word 3 */
#define UBF_DESC_BEAM_ORIGIN_SHIFT     0  /* signed Q11.8 samples */
#define UBF_DESC_BEAM_ORIGIN_MASK      0xFFFFFu
#define UBF_DESC_LINE_SLOT_SHIFT       20
#define UBF_DESC_LINE_SLOT_MASK        0x3FFu
#define UBF_DESC_ACCUMULATE_SHIFT      30
#define UBF_DESC_ACCUMULATE_MASK       0x1u
#define UBF_DESC_FRAME_END_SHIFT       31
#define UBF_DESC_FRAME_END_MASK        0x1u
/* Word 4 */
#define UBF_DESC_BEAM_SPACING_SHIFT    0  /* signed Q11.8 samples */
#define UBF_DESC_BEAM_SPACING_MASK     0xFFFFFu
#define UBF_DESC_RANGE_STEP_SHIFT      20 /* unsigned Q1.8, 1 to 256 */
#define UBF_DESC_RANGE_STEP_MASK       0x1FFu
#define UBF_DESC_DOPPLER_SHIFT         29 /* Doppler member, the angle field is e */
#define UBF_DESC_DOPPLER_MASK          0x1u
#define UBF_DESC_HOLD_COMMIT_SHIFT     30 /* a pending SHADOW_COMMIT stays pending */
#define UBF_DESC_HOLD_COMMIT_MASK      0x1u
#define UBF_DESC_CAPTURE_SHIFT         31 /* raw channel capture */
#define UBF_DESC_CAPTURE_MASK          0x1u
/* Word 5 */
#define UBF_DESC_START_DEPTH_SHIFT     0
#define UBF_DESC_START_DEPTH_MASK      0x3FFFu
#define UBF_DESC_SIN_THETA_SHIFT       14 /* signed Q1.12, -4088 to 4088 */
#define UBF_DESC_SIN_THETA_MASK        0x3FFFu
#define UBF_DESC_ANGLE_SHIFT           28
#define UBF_DESC_ANGLE_MASK            0xFu
/* Word 6, in sample periods */
#define UBF_DESC_CAPTURE_DELAY_SHIFT   0
#define UBF_DESC_CAPTURE_DELAY_MASK    0xFFFFu
#define UBF_DESC_OUTPUT_LAG_SHIFT      16
#define UBF_DESC_OUTPUT_LAG_MASK       0xFFFFu
/* Word 7, bit 15 reserved */
#define UBF_DESC_SAMPLE_COUNT_SHIFT    0
#define UBF_DESC_SAMPLE_COUNT_MASK     0x7FFFu
#define UBF_DESC_STEP_RATE_SHIFT       16 /* unsigned Q1.15, 1 to 0x8000 */
#define UBF_DESC_STEP_RATE_MASK        0xFFFFu


#define UBF_DEPTH_MAX                  16384u
#define UBF_STEP_RATE_ONE              0x8000u
#define UBF_RANGE_STEP_ONE             256u
#define UBF_RANGE_STEP_MAX             192u /* dr <= 3/4 */
#define UBF_SIN_THETA_MAX              4088 /* abs(sin(theta)) <= 0.998 */

/* Line block header, beat 0 of every line block */
#define UBF_LINE_HEADER_BYTES          16u
/* Word 0 */
#define UBF_HDR_VALID_BEATS_SHIFT      0
#define UBF_HDR_VALID_BEATS_MASK       0xFFFFu
#define UBF_HDR_FRAME_SHIFT            16
#define UBF_HDR_FRAME_MASK             0xFFFFu
/* Word 1 */
#define UBF_HDR_FIRING_SHIFT           0
#define UBF_HDR_FIRING_MASK            0x3FFu
#define UBF_HDR_ANGLE_SHIFT            10
#define UBF_HDR_ANGLE_MASK             0xFu
#define UBF_HDR_ACCUMULATE_SHIFT       14
#define UBF_HDR_ACCUMULATE_MASK        0x1u
#define UBF_HDR_FRAME_END_SHIFT        15
#define UBF_HDR_FRAME_END_MASK         0x1u
#define UBF_HDR_LINE_SLOT_SHIFT        16
#define UBF_HDR_LINE_SLOT_MASK         0x3FFu
#define UBF_HDR_TAPS_SHIFT             26 /* T of a filtered block, 0 otherwise */
#define UBF_HDR_TAPS_MASK              0x7u
#define UBF_HDR_FILTERED_SHIFT         29 /* filtered block of a Doppler member */
#define UBF_HDR_FILTERED_MASK          0x1u
#define UBF_HDR_DOPPLER_SHIFT          30 /* Doppler member, raw or filtered block */
#define UBF_HDR_DOPPLER_MASK           0x1u
#define UBF_HDR_CAPTURE_SHIFT          31 /* 1 in a capture line header */
#define UBF_HDR_CAPTURE_MASK           0x1u
/* Word 2 */
#define UBF_HDR_FLAG_OVERFLOW          (1u << 0)
#define UBF_HDR_FLAG_WRITE_ERROR       (1u << 1)
#define UBF_HDR_FLAG_READ_ERROR        (1u << 2)
#define UBF_HDR_FLAG_WINDOW_ERROR      (1u << 3)
#define UBF_HDR_FLAG_ANGLE_SEQUENCE    (1u << 4)
#define UBF_HDR_FLAG_SATURATED         (1u << 5)
#define UBF_HDR_FLAG_ENSEMBLE_SEQUENCE (1u << 6)
#define UBF_HDR_RF_MODE_SHIFT          8
#define UBF_HDR_RF_MODE_MASK           0x1u
#define UBF_HDR_DECIMATION_SHIFT       9
#define UBF_HDR_DECIMATION_MASK        0x3u
#define UBF_HDR_BEAMS_SHIFT            12
#define UBF_HDR_BEAMS_MASK             0xFu
#define UBF_HDR_EXPECTED_BEATS_SHIFT   16
#define UBF_HDR_EXPECTED_BEATS_MASK    0xFFFFu
/* Word 3 */
#define UBF_HDR_START_DEPTH_SHIFT      0
#define UBF_HDR_START_DEPTH_MASK       0x3FFFu
#define UBF_HDR_SAMPLE_COUNT_SHIFT     16
#define UBF_HDR_SAMPLE_COUNT_MASK      0x7FFFu

/* Capture line header. Word 1 is as above with CAPTURE set, word 2 bits 1:0
   are UBF_HDR_FLAG_OVERFLOW and UBF_HDR_FLAG_WRITE_ERROR. */
#define UBF_CAPTURE_BLOCK_SAMPLES      8u
/* Word 0 */
#define UBF_CAP_HDR_VALID_BEATS_SHIFT  0
#define UBF_CAP_HDR_VALID_BEATS_MASK   0xFFFFFu
/* Word 2 */
#define UBF_CAP_HDR_FRAME_SHIFT        16
#define UBF_CAP_HDR_FRAME_MASK         0xFFFFu
/* Word 3 */
#define UBF_CAP_HDR_BLOCKS_SHIFT       0
#define UBF_CAP_HDR_BLOCKS_MASK        0x1FFFu
#define UBF_CAP_HDR_POSITION_SHIFT     13 /* m0 mod 8 */
#define UBF_CAP_HDR_POSITION_MASK      0x7u
#define UBF_CAP_HDR_SAMPLE_COUNT_SHIFT 16
#define UBF_CAP_HDR_SAMPLE_COUNT_MASK  0x7FFFu

#endif /* UBF_REGS_H */
