#ifndef LMJ_REGS_H
#define LMJ_REGS_H

#include <stdint.h>

/* register offsets from the APB base */
#define LMJ_ID 0x000u
#define LMJ_VERSION 0x004u
#define LMJ_CTRL 0x008u
#define LMJ_STATUS 0x00Cu
#define LMJ_JOB_BANDS 0x010u
#define LMJ_JOB_MODE 0x014u
#define LMJ_JOB_STRIPES 0x018u
#define LMJ_JOB_BUDGET 0x01Cu
#define LMJ_JOB_ID 0x020u
#define LMJ_COEF_BASE 0x024u
#define LMJ_STREAM_BASE 0x028u
#define LMJ_SLOT_BYTES 0x02Cu
#define LMJ_DRING_BASE 0x030u
#define LMJ_DRING_SIZE 0x034u
#define LMJ_DRING_WR 0x038u
#define LMJ_DRING_RD 0x03Cu
#define LMJ_DESC_BASE 0x040u
#define LMJ_DESC_COUNT 0x044u
#define LMJ_DESC_PROD 0x048u
#define LMJ_DESC_CONS 0x04Cu
#define LMJ_IRQ_STATUS 0x050u
#define LMJ_IRQ_ENABLE 0x054u
#define LMJ_ERROR_LOG 0x058u
#define LMJ_IDLE_TIMEOUT 0x05Cu
#define LMJ_STAT_DISCARDED 0x060u
#define LMJ_STAT_FILLED 0x064u
#define LMJ_STAT_DROPPED 0x068u
#define LMJ_STAT_PACKETS 0x06Cu
#define LMJ_STAT_BUS_ERRORS 0x070u
#define LMJ_STAT_ECC_CORRECTED 0x074u
#define LMJ_STAT_ECC_UNCORRECTED 0x078u
#define LMJ_STAT_SAMPLES 0x07Cu
#define LMJ_STAT_BAND_LINES 0x080u
#define LMJ_STAT_STRIPES 0x084u
#define LMJ_STAT_CUBES 0x088u
#define LMJ_STAT_BYTES 0x08Cu
#define LMJ_STAT_LPDDR_ERRORS 0x090u
#define LMJ_STAT_MASS_ERRORS 0x094u
#define LMJ_STAT_TRUNCATED 0x098u
#define LMJ_STAT_OVERLONG 0x09Cu
#define LMJ_STAT_SATURATED 0x0A0u
#define LMJ_STAT_REPLACED 0x0A4u
#define LMJ_BADPIX_INDEX 0x0A8u
#define LMJ_BADPIX_DATA 0x0ACu
#define LMJ_CUBE_PRIORITY(segment) (0x0B0u + 4u * ((uint32_t)(segment) & 0xFu))

/* reset values */
#define LMJ_ID_VALUE 0x4C4D0001u
#define LMJ_VERSION_VALUE 0x00010000u
#define LMJ_STATUS_RESET 0x00000006u
#define LMJ_JOB_BANDS_RESET 16u
#define LMJ_JOB_MODE_RESET 0x00080000u
#define LMJ_JOB_STRIPES_RESET 1u
#define LMJ_SLOT_BYTES_RESET 0x00010000u
#define LMJ_DRING_SIZE_RESET 0x00100000u
#define LMJ_DESC_COUNT_RESET 64u

/* CTRL */
#define LMJ_CTRL_START (1u << 0)
#define LMJ_CTRL_ABORT (1u << 1)

/* STATUS */
#define LMJ_STATUS_JOB_ACTIVE (1u << 0)
#define LMJ_STATUS_INGEST_IDLE (1u << 1)
#define LMJ_STATUS_ENGINE_IDLE (1u << 2)
#define LMJ_STATUS_START_REFUSED (1u << 3)
#define LMJ_STATUS_JOB_ERROR (1u << 4)

/* JOB_BANDS */
#define LMJ_JOB_BANDS_MASK 0x1FFu
#define LMJ_JOB_BANDS_MIN 16u
#define LMJ_JOB_BANDS_MAX 256u
#define LMJ_JOB_BANDS_STEP 16u

/* JOB_MODE */
#define LMJ_MODE_SHIFT 0u
#define LMJ_MODE_MASK (0x3u << LMJ_MODE_SHIFT)
#define LMJ_MODE_LOSSLESS 0u
#define LMJ_MODE_FIXED_RATE 1u
#define LMJ_MODE_FIXED_QUALITY 2u
#define LMJ_FILTER_SHIFT 4u
#define LMJ_FILTER_MASK (0x1u << LMJ_FILTER_SHIFT)
#define LMJ_FILTER_53 0u
#define LMJ_FILTER_97 1u
#define LMJ_QUALITY_PLANE_SHIFT 8u
#define LMJ_QUALITY_PLANE_MASK (0x1Fu << LMJ_QUALITY_PLANE_SHIFT)
#define LMJ_CUBE_CAP_SHIFT 16u
#define LMJ_CUBE_CAP_MASK (0xFFu << LMJ_CUBE_CAP_SHIFT)
#define LMJ_BADPIX_ENABLE_SHIFT 24u
#define LMJ_BADPIX_ENABLE (0x1u << LMJ_BADPIX_ENABLE_SHIFT)

#define LMJ_JOB_MODE_VALUE(mode, filter, plane, cap)                                   \
  ((((uint32_t)(mode) << LMJ_MODE_SHIFT) & LMJ_MODE_MASK) |                             \
   (((uint32_t)(filter) << LMJ_FILTER_SHIFT) & LMJ_FILTER_MASK) |                       \
   (((uint32_t)(plane) << LMJ_QUALITY_PLANE_SHIFT) & LMJ_QUALITY_PLANE_MASK) |          \
   (((uint32_t)(cap) << LMJ_CUBE_CAP_SHIFT) & LMJ_CUBE_CAP_MASK))

/* JOB_STRIPES, JOB_ID, DESC_PROD, DESC_CONS */
#define LMJ_JOB_STRIPES_MASK 0xFFFFu
#define LMJ_JOB_ID_MASK 0xFFu
#define LMJ_DESC_INDEX_MASK 0xFFFFu

/* bits kept of COEF_BASE, STREAM_BASE and SLOT_BYTES */
#define LMJ_LPDDR_ALIGN_MASK 0xFFFFF000u

/* bits kept of DRING_BASE and DESC_BASE */
#define LMJ_RING_ALIGN_MASK 0xFFFFFFF0u

/* limits checked at START */
#define LMJ_SLOT_BYTES_MIN 4096u
#define LMJ_SLOT_BYTES_LOSSLESS_MIN 409600u
#define LMJ_DRING_SIZE_MIN 4096u
#define LMJ_DESC_COUNT_MIN 2u
#define LMJ_DESC_COUNT_MAX 32768u

/* bad-pixel map: BADPIX_INDEX selects a word, each BADPIX_DATA access steps it */
#define LMJ_BADPIX_WORDS 4096u
#define LMJ_BADPIX_INDEX_MASK 0xFFFu
#define LMJ_BADPIX_WORD(band, pixel) ((((uint32_t)(band)) << 4) | (((uint32_t)(pixel)) >> 5))
#define LMJ_BADPIX_BIT(pixel) (1u << (((uint32_t)(pixel)) & 31u))

/* CUBE_PRIORITY_k: priority w of cube c = 16 k + j in bits 2j+1:2j, 0 to 3 */
#define LMJ_CUBE_PRIORITY_REGS 16u
#define LMJ_PRIORITY_MAX 3u
#define LMJ_PRIORITY_SHIFT(column) (2u * ((uint32_t)(column) & 0xFu))
#define LMJ_PRIORITY_FIELD(column, w) ((((uint32_t)(w)) & 0x3u) << LMJ_PRIORITY_SHIFT(column))
#define LMJ_PRIORITY_OF(value, column) ((((uint32_t)(value)) >> LMJ_PRIORITY_SHIFT(column)) & 0x3u)

/* LPDDR regions */
#define LMJ_COEF_BUFFERS 3u
#define LMJ_COEF_BUFFER_BYTES 0x00A00000u
#define LMJ_COEF_CUBE_BYTES 40960u
#define LMJ_STREAM_SLOTS 512u
#define LMJ_SLOT_HULL_BYTES 1024u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define LMJ_IRQ_DESC_PUBLISHED (1u << 0)
#define LMJ_IRQ_JOB_DONE (1u << 1)
#define LMJ_IRQ_JOB_ERROR (1u << 2)
#define LMJ_IRQ_STRIPE_DROPPED (1u << 3)
#define LMJ_IRQ_ECC_UNCORRECTABLE (1u << 4)
#define LMJ_IRQ_START_REFUSED (1u << 5)
#define LMJ_IRQ_ALL 0x3Fu

/* ERROR_LOG */
#define LMJ_LOG_REASON(value) ((uint32_t)(value) & 0xFFu)
#define LMJ_LOG_STRIPE(value) (((uint32_t)(value) >> 8) & 0xFFFFu)
#define LMJ_LOG_JOB(value) (((uint32_t)(value) >> 24) & 0xFFu)
#define LMJ_REASON_NO_BUFFER 1u
#define LMJ_REASON_FIFO_OVERFLOW 2u
#define LMJ_REASON_LPDDR_ERROR 3u
#define LMJ_REASON_PACKET_ERROR 4u
#define LMJ_REASON_DESCRIPTOR_ERROR 5u
#define LMJ_REASON_START_REFUSED 6u
#define LMJ_REASON_ABORTED 7u
#define LMJ_REASON_ECC_UNCORRECTABLE 8u
#define LMJ_REASON_LOSSLESS_97 9u
#define LMJ_REASON_RING_SHORT 10u

/* packets in the data ring: header, payload padded to 16 bytes, trailer */
#define LMJ_PACKET_MAGIC 0x4C4D4A50u
#define LMJ_PACKET_HEADER_BYTES 32u
#define LMJ_PACKET_TRAILER_BYTES 16u
#define LMJ_PACKET_OVERHEAD_BYTES 48u

/* Header offsets count from the packet's first byte, trailer offsets from the
   trailer's, LMJ_PACKET_TRAILER_BYTES before the packet end. The mode byte holds
   the mode and filter fields at their JOB_MODE positions. */
#define LMJ_HEADER_MAGIC 0u
#define LMJ_HEADER_ENGINE_ID 4u
#define LMJ_HEADER_JOB 8u
#define LMJ_HEADER_STRIPE 9u
#define LMJ_HEADER_CUBE 11u
#define LMJ_HEADER_MODE 12u
#define LMJ_HEADER_TOP_PLANES 13u
#define LMJ_HEADER_PASSES 14u
#define LMJ_HEADER_PRIORITY 15u
#define LMJ_HEADER_BANDS 16u
#define LMJ_HEADER_PAYLOAD_LENGTH 20u
#define LMJ_HEADER_STREAM_LENGTH 24u
#define LMJ_HEADER_FLAGS 28u
#define LMJ_TRAILER_FLAGS 0u
#define LMJ_TRAILER_PAYLOAD_LENGTH 4u
#define LMJ_TRAILER_CRC 12u

/* header and trailer flags */
#define LMJ_HEADER_FLAG_FILLED (1u << 0)
#define LMJ_HEADER_FLAG_OVERLONG (1u << 1)
#define LMJ_HEADER_FLAG_SATURATED (1u << 2)
#define LMJ_HEADER_FLAG_SLOT_OVERFLOW (1u << 3)
#define LMJ_HEADER_FLAG_OVER_BUDGET (1u << 4)
#define LMJ_TRAILER_FLAG_READ_ERROR (1u << 0)
#define LMJ_TRAILER_FLAG_ECC_ERROR (1u << 1)
#define LMJ_TRAILER_FLAG_CUBE_LPDDR_ERROR (1u << 2)

/* descriptors, at DESC_BASE + LMJ_DESCRIPTOR_BYTES * (index mod DESC_COUNT) */
#define LMJ_DESCRIPTOR_BYTES 16u
#define LMJ_DESC_FLAG_ERROR (1u << 0)
#define LMJ_DESC_FLAG_STRIPE_END (1u << 1)
#define LMJ_DESC_FLAG_JOB_END (1u << 2)

/* Fields are little endian, so the struct matches the ring on a little-endian
   processor. The stripe number is stripe_low | stripe_high << 8. */
struct lmj_descriptor {
  uint32_t start;
  uint32_t length;
  uint8_t job;
  uint8_t stripe_low;
  uint8_t stripe_high;
  uint8_t cube;
  uint8_t flags;
  uint8_t reserved[3];
};

#endif
