#ifndef KS_REGS_H
#define KS_REGS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
#define KS_STATIC_ASSERT(condition, message) static_assert(condition, message)
#else
#define KS_STATIC_ASSERT(condition, message) _Static_assert(condition, message)
#endif

/* field helpers */
#define KS_FIELD_MASK(high, low) ((uint32_t)(((1ull << ((high) - (low) + 1)) - 1u) << (low)))
#define KS_FIELD_GET(value, high, low) (((uint32_t)(value) & KS_FIELD_MASK(high, low)) >> (low))
#define KS_FIELD_PUT(value, high, low) (((uint32_t)(value) << (low)) & KS_FIELD_MASK(high, low))

/* register regions, byte address bits 15:12 */
#define KS_REGION_FRONT 0x0000u
#define KS_REGION_CODE 0x1000u
#define KS_REGION_MAPPER 0x2000u
#define KS_REGION_SEQ 0x3000u
#define KS_REGION_CALIB 0x4000u
#define KS_REGION_SENSE 0x5000u

/* region 0x0, front end */
#define KS_ID 0x000u
#define KS_BUILD 0x004u
#define KS_CTRL 0x008u
#define KS_STATUS 0x00Cu
#define KS_IRQ_STATUS 0x010u
#define KS_IRQ_ENABLE 0x014u
#define KS_FETCH_ERR_INDEX 0x018u
#define KS_HALT_CLEAR 0x01Cu
#define KS_SQ_BASE_LO 0x020u
#define KS_SQ_BASE_HI 0x024u
#define KS_SQ_SIZE 0x028u
#define KS_SQ_TAIL 0x02Cu
#define KS_SQ_HEAD 0x030u
#define KS_CQ_BASE_LO 0x040u
#define KS_CQ_BASE_HI 0x044u
#define KS_CQ_SIZE 0x048u
#define KS_CQ_HEAD 0x04Cu
#define KS_CQ_TAIL 0x050u
#define KS_CQ_PHASE 0x054u
#define KS_ITER_DEFAULT 0x060u
#define KS_ITER_MAX 0x064u
#define KS_TIMEOUT 0x068u
#define KS_ERASED_THRESHOLD 0x070u
#define KS_GARBAGE_THRESHOLD 0x074u
#define KS_WEIGHT_THRESHOLD1 0x078u
#define KS_WEIGHT_THRESHOLD2 0x07Cu
#define KS_WEIGHT_THRESHOLD3 0x080u
#define KS_JOBS_ACCEPTED 0x090u
#define KS_JOBS_REJECTED 0x094u
#define KS_JOBS_COMPLETED 0x098u

#define KS_ID_VALUE 0x4B530100u

#define KS_BUILD_NUM_CORES_MASK KS_FIELD_MASK(3, 0)
#define KS_BUILD_NUM_CORES_SHIFT 0
#define KS_BUILD_NUM_TAGS_MASK KS_FIELD_MASK(15, 8)
#define KS_BUILD_NUM_TAGS_SHIFT 8
#define KS_BUILD_NUM_PORTS_MASK KS_FIELD_MASK(19, 16)
#define KS_BUILD_NUM_PORTS_SHIFT 16
#define KS_BUILD_NUM_SLOTS_MASK KS_FIELD_MASK(28, 24)
#define KS_BUILD_NUM_SLOTS_SHIFT 24

#define KS_CTRL_SQ_ENABLE (1u << 0)
#define KS_CTRL_CQ_ENABLE (1u << 1)

#define KS_STATUS_SQ_HALTED (1u << 0)
#define KS_STATUS_CQ_HALTED (1u << 1)
#define KS_STATUS_IDLE (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define KS_IRQ_COMPLETION (1u << 0)
#define KS_IRQ_FETCH_ERROR (1u << 1)
#define KS_IRQ_COMPLETION_ERROR (1u << 2)
#define KS_IRQ_CODE_COMMIT (1u << 3)
#define KS_IRQ_CALIBRATION (1u << 4)
#define KS_IRQ_ALL 0x1Fu

#define KS_FETCH_ERR_INDEX_MASK KS_FIELD_MASK(11, 0)

#define KS_HALT_CLEAR_FETCH (1u << 0)
#define KS_HALT_CLEAR_POST (1u << 1)

#define KS_SQ_BASE_LO_MASK KS_FIELD_MASK(31, 6)
#define KS_CQ_BASE_LO_MASK KS_FIELD_MASK(31, 5)
#define KS_RING_SIZE_MASK KS_FIELD_MASK(3, 0)
#define KS_RING_SIZE_MIN 1u
#define KS_RING_SIZE_MAX 12u
#define KS_RING_SIZE_RESET 6u
#define KS_RING_INDEX_MASK KS_FIELD_MASK(11, 0)
#define KS_CQ_PHASE_BIT (1u << 0)

#define KS_ITER_MASK KS_FIELD_MASK(5, 0)
#define KS_ITER_DEFAULT_RESET 8u
#define KS_ITER_MAX_RESET 32u
#define KS_TIMEOUT_MIN 64u
#define KS_TIMEOUT_RESET 600000u
#define KS_ERASED_THRESHOLD_MASK KS_FIELD_MASK(15, 0)
#define KS_ERASED_THRESHOLD_RESET 368u
#define KS_SYNDROME_THRESHOLD_MASK KS_FIELD_MASK(12, 0)
#define KS_GARBAGE_THRESHOLD_RESET 1900u
#define KS_WEIGHT_THRESHOLD1_RESET 160u
#define KS_WEIGHT_THRESHOLD2_RESET 256u
#define KS_WEIGHT_THRESHOLD3_RESET 320u

/* region 0x1, code table */
#define KS_CODE_SELECT 0x1000u
#define KS_CODE_ADDR 0x1004u
#define KS_CODE_DATA 0x1008u
#define KS_CODE_COMMIT 0x100Cu
#define KS_CODE_STATUS 0x1010u
#define KS_CODE_REFS(code, version) (0x1020u + 4u * (2u * (uint32_t)(code) + (uint32_t)(version)))

#define KS_CODE_SELECT_CODE_MASK KS_FIELD_MASK(1, 0)
#define KS_CODE_SELECT_CODE_SHIFT 0
#define KS_CODE_SELECT_VERSION (1u << 4)
#define KS_CODE_ADDR_MASK KS_FIELD_MASK(11, 0)
#define KS_CODE_COMMIT_GO (1u << 0)

#define KS_CODE_STATUS_BUSY (1u << 0)
#define KS_CODE_STATUS_RESULT_MASK KS_FIELD_MASK(7, 4)
#define KS_CODE_STATUS_RESULT_SHIFT 4
#define KS_CODE_STATUS_VALID(code, version) (1u << (8u + 2u * (uint32_t)(code) + (uint32_t)(version)))
#define KS_CODE_STATUS_CURRENT_VERSION(code) (1u << (16u + (uint32_t)(code)))
#define KS_CODE_REFS_MASK KS_FIELD_MASK(7, 0)
#define KS_CODE_COMMIT_CYCLES_MAX 1400u

/* commit results */
#define KS_COMMIT_OK 0u
#define KS_COMMIT_Z 1u
#define KS_COMMIT_MB 2u
#define KS_COMMIT_NB 3u
#define KS_COMMIT_COUNT 4u
#define KS_COMMIT_COLUMN 5u
#define KS_COMMIT_LAYER 6u
#define KS_COMMIT_SHIFT 7u
#define KS_COMMIT_RANGE 8u

/* code image word addresses and fields */
#define KS_IMAGE_PARAMS 0x000u
#define KS_IMAGE_COUNT 0x001u
#define KS_IMAGE_COLUMN_VIEW(i) (0x400u + (uint32_t)(i))
#define KS_IMAGE_SCHEDULE(i) (0x800u + (uint32_t)(i))

#define KS_PARAMS_Z256 (1u << 0)
#define KS_PARAMS_MB_MASK KS_FIELD_MASK(12, 8)
#define KS_PARAMS_MB_SHIFT 8
#define KS_PARAMS_NB_MASK KS_FIELD_MASK(23, 16)
#define KS_PARAMS_NB_SHIFT 16
#define KS_COUNT_MASK KS_FIELD_MASK(9, 0)

#define KS_COLUMN_SHIFT_MASK KS_FIELD_MASK(7, 0)
#define KS_COLUMN_ROW_MASK KS_FIELD_MASK(11, 8)
#define KS_COLUMN_ROW_SHIFT 8
#define KS_COLUMN_LAST (1u << 15)

#define KS_SCHEDULE_SHIFT_MASK KS_FIELD_MASK(7, 0)
#define KS_SCHEDULE_COLUMN_MASK KS_FIELD_MASK(15, 8)
#define KS_SCHEDULE_COLUMN_SHIFT 8
#define KS_SCHEDULE_ROW_MASK KS_FIELD_MASK(19, 16)
#define KS_SCHEDULE_ROW_SHIFT 16
#define KS_SCHEDULE_LAST (1u << 23)

/* region 0x2, LLR mapper */
#define KS_LLR_LOCK 0x2000u
#define KS_LLR_CLASS 0x2004u
#define KS_LLR_DATA0 0x2008u
#define KS_LLR_DATA1 0x200Cu
#define KS_LLR_SWAP 0x2010u
#define KS_LLR_STATUS 0x2014u
#define KS_LLR_READ_SELECT 0x2020u
#define KS_LLR_READ0 0x2024u
#define KS_LLR_READ1 0x2028u

#define KS_LLR_LOCK_HELD (1u << 0)
#define KS_LLR_CLASS_MASK KS_FIELD_MASK(4, 0)
#define KS_LLR_SWAP_GO (1u << 0)
#define KS_LLR_STATUS_SWAP_PENDING (1u << 0)
#define KS_LLR_STATUS_CALIBRATION (1u << 1)
#define KS_LLR_READ_CLASS_MASK KS_FIELD_MASK(4, 0)
#define KS_LLR_READ_SHADOW (1u << 8)

/* entry e of a table: DATA0 holds entries 0 to 3, DATA1 entries 4 to 7 */
#define KS_LLR_ENTRY_SHIFT(entry) (8u * ((uint32_t)(entry) & 3u))
#define KS_LLR_ENTRY_MASK(entry) (0x7Fu << KS_LLR_ENTRY_SHIFT(entry))
#define KS_LLR_ENTRY_MIN (-64)
#define KS_LLR_ENTRY_MAX 63
#define KS_LLR_CLASSES 32u
#define KS_LLR_PATTERNS 8u

/* region 0x3, sequencer and flash */
#define KS_RECIPE_VALID 0x3000u
#define KS_RECIPE_SELECT 0x3004u
#define KS_RECIPE_DATA 0x3008u
#define KS_DIE_UNBLOCK 0x3010u
#define KS_FLASH_CREDITS 0x3014u
#define KS_LATE_RESPONSES 0x3018u
#define KS_TIMEOUTS 0x301Cu
#define KS_MISCORRECTIONS 0x3020u
#define KS_BLOCKED_DIES 0x3024u
#define KS_DIE_CLASS(die) (0x3200u + 4u * (uint32_t)(die))

#define KS_RECIPE_VALID_MASK KS_FIELD_MASK(15, 0)
#define KS_RECIPE_VALID_RESET 0x1u
#define KS_RECIPE_SELECT_RECIPE_MASK KS_FIELD_MASK(3, 0)
#define KS_RECIPE_SELECT_RECIPE_SHIFT 0
#define KS_RECIPE_SELECT_PASS_MASK KS_FIELD_MASK(6, 4)
#define KS_RECIPE_SELECT_PASS_SHIFT 4
#define KS_RECIPE_HARD_MASK KS_FIELD_MASK(23, 16)
#define KS_RECIPE_HARD_SHIFT 16
#define KS_RECIPE_STROBE1_MASK KS_FIELD_MASK(15, 8)
#define KS_RECIPE_STROBE1_SHIFT 8
#define KS_RECIPE_STROBE2_MASK KS_FIELD_MASK(7, 0)
#define KS_RECIPE_STROBE2_SHIFT 0
#define KS_RECIPE_RELATIVE (1u << 24)
#define KS_DIE_UNBLOCK_MASK KS_FIELD_MASK(6, 0)
#define KS_DIE_CLASS_MASK KS_FIELD_MASK(4, 0)
#define KS_DIE_NUMBER(channel, die) (8u * (uint32_t)(channel) + (uint32_t)(die))
#define KS_DIES 128u
#define KS_RECIPES 16u

/* region 0x4, calibration */
#define KS_CAL_CTRL 0x4000u
#define KS_CAL_MIN_COUNT 0x4004u
#define KS_CAL_SCALE 0x4008u
#define KS_CAL_FRAME_THRESHOLD 0x400Cu
#define KS_CAL_STATUS 0x4010u
#define KS_CAL_COUNT_SELECT 0x4014u
#define KS_CAL_COUNT 0x4018u
#define KS_CAL_FRAMES 0x401Cu
#define KS_TRACK_CTRL 0x4020u
#define KS_TRACK_MIN_COUNT 0x4024u
#define KS_TRACK_GAIN 0x4028u
#define KS_TRACK_DEAD_BAND 0x402Cu
#define KS_TRACK_STEP_MAX 0x4030u
#define KS_TRACK_LIMIT 0x4034u
#define KS_TRACK_MOVES 0x4038u
#define KS_TRACK_SELECT 0x403Cu
#define KS_TRACK_LOW 0x4040u
#define KS_TRACK_HIGH 0x4044u
#define KS_TRACK_STATE 0x4048u
#define KS_TRACK_OFFSET(die_class) (0x4080u + 4u * (uint32_t)(die_class))

#define KS_CAL_CTRL_ENABLE (1u << 0)
#define KS_CAL_CTRL_DERIVE (1u << 1)
#define KS_CAL_CTRL_CLEAR (1u << 2)
#define KS_CAL_MIN_COUNT_RESET 4096u
#define KS_CAL_SCALE_MASK KS_FIELD_MASK(7, 0)
#define KS_CAL_SCALE_RESET 6u
#define KS_CAL_FRAME_THRESHOLD_MASK KS_FIELD_MASK(15, 0)
#define KS_CAL_STATUS_BUSY (1u << 0)
#define KS_CAL_STATUS_CLAIMED (1u << 1)
#define KS_CAL_STATUS_FRAMES_MASK KS_FIELD_MASK(31, 16)
#define KS_CAL_STATUS_FRAMES_SHIFT 16
#define KS_CAL_SELECT_CLASS_MASK KS_FIELD_MASK(4, 0)
#define KS_CAL_SELECT_CLASS_SHIFT 0
#define KS_CAL_SELECT_PATTERN_MASK KS_FIELD_MASK(7, 5)
#define KS_CAL_SELECT_PATTERN_SHIFT 5
#define KS_CAL_SELECT_BIT (1u << 8)
#define KS_CAL_COUNT_MAX 0xFFFFFFFFu
#define KS_CAL_ENTRY_MAX 63

/* read-threshold tracking */
#define KS_TRACK_CTRL_ENABLE (1u << 0)
#define KS_TRACK_MIN_COUNT_MASK KS_FIELD_MASK(23, 0)
#define KS_TRACK_MIN_COUNT_RESET 4096u
#define KS_TRACK_GAIN_MASK KS_FIELD_MASK(7, 0)
#define KS_TRACK_GAIN_RESET 16u
#define KS_TRACK_DEAD_BAND_MASK KS_FIELD_MASK(7, 0)
#define KS_TRACK_DEAD_BAND_RESET 2u
#define KS_TRACK_STEP_MAX_MASK KS_FIELD_MASK(6, 0)
#define KS_TRACK_STEP_MAX_RESET 16u
#define KS_TRACK_LIMIT_MASK KS_FIELD_MASK(6, 0)
#define KS_TRACK_LIMIT_RESET 64u
#define KS_TRACK_SELECT_MASK KS_FIELD_MASK(4, 0)
#define KS_TRACK_LOW_MASK KS_FIELD_MASK(23, 0)
#define KS_TRACK_HIGH_MASK KS_FIELD_MASK(23, 0)
#define KS_TRACK_STATE_ANCHOR_MASK KS_FIELD_MASK(7, 0)
#define KS_TRACK_STATE_ANCHOR_SHIFT 0
#define KS_TRACK_STATE_ANCHOR_SET (1u << 8)
#define KS_TRACK_STATE_PENDING (1u << 9)
#define KS_TRACK_OFFSET_MASK KS_FIELD_MASK(7, 0)

/* region 0x5, sense path */
#define KS_DROPPED_PACKETS 0x5000u
#define KS_SHORT_PACKETS 0x5004u
#define KS_LONG_PACKETS 0x5008u
#define KS_SLOTS_FREE 0x500Cu

/* AXI4-Lite responses */
#define KS_RESP_OKAY 0u
#define KS_RESP_SLVERR 2u

/* descriptor, 64 bytes at SQ_BASE + 64 x index, little endian */
struct ks_locator {
  uint8_t channel;
  uint8_t die;
  uint16_t block;
  uint16_t page;
  uint16_t reserved;
};

struct ks_descriptor {
  uint16_t tag;
  uint8_t code;
  uint8_t recipe;
  uint8_t passes;
  uint8_t iterations;
  uint16_t reserved0;
  struct ks_locator replica_a;
  struct ks_locator replica_b;
  uint64_t dest;
  uint8_t reserved1[32];
};

KS_STATIC_ASSERT(sizeof(struct ks_locator) == 8, "locator is 8 bytes");
KS_STATIC_ASSERT(sizeof(struct ks_descriptor) == 64, "descriptor is 64 bytes");
KS_STATIC_ASSERT(offsetof(struct ks_descriptor, code) == 0x02, "descriptor code at 0x02");
KS_STATIC_ASSERT(offsetof(struct ks_descriptor, iterations) == 0x05,
                 "descriptor iterations at 0x05");
KS_STATIC_ASSERT(offsetof(struct ks_descriptor, replica_a) == 0x08, "replica A at 0x08");
KS_STATIC_ASSERT(offsetof(struct ks_descriptor, replica_b) == 0x10, "replica B at 0x10");
KS_STATIC_ASSERT(offsetof(struct ks_descriptor, dest) == 0x18, "dest at 0x18");

#define KS_DEST_ALIGN 32u
#define KS_PASSES_MAX 8u
#define KS_CHANNELS 16u
#define KS_DIES_PER_CHANNEL 8u
#define KS_CODES 4u

/* completion entry, 32 bytes at CQ_BASE + 32 x index, little endian */
struct ks_completion {
  uint16_t tag;
  uint8_t status;
  uint8_t phase;
  uint8_t cause;
  uint8_t passes;
  uint8_t iterations;
  uint8_t excluded;
  uint16_t sweight_a;
  uint16_t sweight_b;
  uint16_t flags;
  uint16_t zcount_a;
  uint16_t zcount_b;
  uint8_t reserved[14];
};

KS_STATIC_ASSERT(sizeof(struct ks_completion) == 32, "completion entry is 32 bytes");
KS_STATIC_ASSERT(offsetof(struct ks_completion, phase) == 0x03, "phase at 0x03");
KS_STATIC_ASSERT(offsetof(struct ks_completion, excluded) == 0x07, "excluded at 0x07");
KS_STATIC_ASSERT(offsetof(struct ks_completion, flags) == 0x0C, "flags at 0x0C");
KS_STATIC_ASSERT(offsetof(struct ks_completion, zcount_b) == 0x10, "zcount_b at 0x10");

#define KS_COMPLETION_PHASE (1u << 0)
#define KS_EXCLUDED_A (1u << 0)
#define KS_EXCLUDED_B (1u << 1)

/* completion status */
#define KS_STATUS_CORRECTED 0u
#define KS_STATUS_CORRECTED_SINGLE 1u
#define KS_STATUS_ERASED 2u
#define KS_STATUS_UNCORRECTABLE 3u
#define KS_STATUS_REJECTED 4u
#define KS_STATUS_HOST_ERROR 5u

/* reject causes, in the order the checks run */
#define KS_CAUSE_NONE 0u
#define KS_CAUSE_TAG_RANGE 1u
#define KS_CAUSE_TAG_BUSY 2u
#define KS_CAUSE_CODE 3u
#define KS_CAUSE_PASSES 4u
#define KS_CAUSE_RECIPE 5u
#define KS_CAUSE_LOCATOR 6u
#define KS_CAUSE_SAME_CHANNEL 7u
#define KS_CAUSE_DEST_ALIGN 8u

/* completion flags */
#define KS_FLAG_TIMEOUT_A (1u << 0)
#define KS_FLAG_TIMEOUT_B (1u << 1)
#define KS_FLAG_PACKET_A (1u << 2)
#define KS_FLAG_PACKET_B (1u << 3)
#define KS_FLAG_ERASED_A (1u << 4)
#define KS_FLAG_ERASED_B (1u << 5)
#define KS_FLAG_CRC_FAIL (1u << 6)
#define KS_FLAG_CALIBRATED (1u << 7)
#define KS_FLAG_SENSE_FAIL_A (1u << 8)
#define KS_FLAG_SENSE_FAIL_B (1u << 9)
#define KS_FLAG_GARBAGE_A (1u << 10)
#define KS_FLAG_GARBAGE_B (1u << 11)
#define KS_FLAG_BLOCKED_A (1u << 12)
#define KS_FLAG_BLOCKED_B (1u << 13)

/* flash request id */
#define KS_REQ_ID_TAG_MASK 0xFF0000u
#define KS_REQ_ID_TAG_SHIFT 16
#define KS_REQ_ID_TRANSFER (1u << 15)
#define KS_REQ_ID_REPLICA_B (1u << 14)
#define KS_REQ_ID_SEQUENCE_MASK 0x3FFFu

/* transfer id carried in tuser */
#define KS_XFER_SLOT_MASK 0xF000u
#define KS_XFER_SLOT_SHIFT 12
#define KS_XFER_REPLICA_B (1u << 11)
#define KS_XFER_GENERATION_MASK 0x07FFu

#endif
