#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "../../include/lmj_regs.h"
#include "../model/lmj_model.h"

namespace {

struct Macro {
  const char *name;
  uint32_t value;
  bool asked;
};

#define LMJ_ENTRY(name) {#name, name, false}

Macro macros[] = {
    LMJ_ENTRY(LMJ_ID),
    LMJ_ENTRY(LMJ_VERSION),
    LMJ_ENTRY(LMJ_CTRL),
    LMJ_ENTRY(LMJ_STATUS),
    LMJ_ENTRY(LMJ_JOB_BANDS),
    LMJ_ENTRY(LMJ_JOB_MODE),
    LMJ_ENTRY(LMJ_JOB_STRIPES),
    LMJ_ENTRY(LMJ_JOB_BUDGET),
    LMJ_ENTRY(LMJ_JOB_ID),
    LMJ_ENTRY(LMJ_COEF_BASE),
    LMJ_ENTRY(LMJ_STREAM_BASE),
    LMJ_ENTRY(LMJ_SLOT_BYTES),
    LMJ_ENTRY(LMJ_DRING_BASE),
    LMJ_ENTRY(LMJ_DRING_SIZE),
    LMJ_ENTRY(LMJ_DRING_WR),
    LMJ_ENTRY(LMJ_DRING_RD),
    LMJ_ENTRY(LMJ_DESC_BASE),
    LMJ_ENTRY(LMJ_DESC_COUNT),
    LMJ_ENTRY(LMJ_DESC_PROD),
    LMJ_ENTRY(LMJ_DESC_CONS),
    LMJ_ENTRY(LMJ_IRQ_STATUS),
    LMJ_ENTRY(LMJ_IRQ_ENABLE),
    LMJ_ENTRY(LMJ_ERROR_LOG),
    LMJ_ENTRY(LMJ_IDLE_TIMEOUT),
    LMJ_ENTRY(LMJ_STAT_DISCARDED),
    LMJ_ENTRY(LMJ_STAT_FILLED),
    LMJ_ENTRY(LMJ_STAT_DROPPED),
    LMJ_ENTRY(LMJ_STAT_PACKETS),
    LMJ_ENTRY(LMJ_STAT_BUS_ERRORS),
    LMJ_ENTRY(LMJ_STAT_ECC_CORRECTED),
    LMJ_ENTRY(LMJ_STAT_ECC_UNCORRECTED),
    LMJ_ENTRY(LMJ_STAT_SAMPLES),
    LMJ_ENTRY(LMJ_STAT_BAND_LINES),
    LMJ_ENTRY(LMJ_STAT_STRIPES),
    LMJ_ENTRY(LMJ_STAT_CUBES),
    LMJ_ENTRY(LMJ_STAT_BYTES),
    LMJ_ENTRY(LMJ_STAT_LPDDR_ERRORS),
    LMJ_ENTRY(LMJ_STAT_MASS_ERRORS),
    LMJ_ENTRY(LMJ_STAT_TRUNCATED),
    LMJ_ENTRY(LMJ_STAT_OVERLONG),
    LMJ_ENTRY(LMJ_STAT_SATURATED),
    LMJ_ENTRY(LMJ_STAT_REPLACED),
    LMJ_ENTRY(LMJ_BADPIX_INDEX),
    LMJ_ENTRY(LMJ_BADPIX_DATA),
    LMJ_ENTRY(LMJ_ID_VALUE),
    LMJ_ENTRY(LMJ_VERSION_VALUE),
    LMJ_ENTRY(LMJ_STATUS_RESET),
    LMJ_ENTRY(LMJ_JOB_BANDS_RESET),
    LMJ_ENTRY(LMJ_JOB_MODE_RESET),
    LMJ_ENTRY(LMJ_JOB_STRIPES_RESET),
    LMJ_ENTRY(LMJ_SLOT_BYTES_RESET),
    LMJ_ENTRY(LMJ_DRING_SIZE_RESET),
    LMJ_ENTRY(LMJ_DESC_COUNT_RESET),
    LMJ_ENTRY(LMJ_CTRL_START),
    LMJ_ENTRY(LMJ_CTRL_ABORT),
    LMJ_ENTRY(LMJ_STATUS_JOB_ACTIVE),
    LMJ_ENTRY(LMJ_STATUS_INGEST_IDLE),
    LMJ_ENTRY(LMJ_STATUS_ENGINE_IDLE),
    LMJ_ENTRY(LMJ_STATUS_START_REFUSED),
    LMJ_ENTRY(LMJ_STATUS_JOB_ERROR),
    LMJ_ENTRY(LMJ_JOB_BANDS_MASK),
    LMJ_ENTRY(LMJ_JOB_BANDS_MIN),
    LMJ_ENTRY(LMJ_JOB_BANDS_MAX),
    LMJ_ENTRY(LMJ_JOB_BANDS_STEP),
    LMJ_ENTRY(LMJ_MODE_SHIFT),
    LMJ_ENTRY(LMJ_MODE_MASK),
    LMJ_ENTRY(LMJ_MODE_LOSSLESS),
    LMJ_ENTRY(LMJ_MODE_FIXED_RATE),
    LMJ_ENTRY(LMJ_MODE_FIXED_QUALITY),
    LMJ_ENTRY(LMJ_FILTER_SHIFT),
    LMJ_ENTRY(LMJ_FILTER_MASK),
    LMJ_ENTRY(LMJ_FILTER_53),
    LMJ_ENTRY(LMJ_FILTER_97),
    LMJ_ENTRY(LMJ_QUALITY_PLANE_SHIFT),
    LMJ_ENTRY(LMJ_QUALITY_PLANE_MASK),
    LMJ_ENTRY(LMJ_CUBE_CAP_SHIFT),
    LMJ_ENTRY(LMJ_CUBE_CAP_MASK),
    LMJ_ENTRY(LMJ_BADPIX_ENABLE_SHIFT),
    LMJ_ENTRY(LMJ_BADPIX_ENABLE),
    LMJ_ENTRY(LMJ_BADPIX_WORDS),
    LMJ_ENTRY(LMJ_BADPIX_INDEX_MASK),
    LMJ_ENTRY(LMJ_JOB_STRIPES_MASK),
    LMJ_ENTRY(LMJ_JOB_ID_MASK),
    LMJ_ENTRY(LMJ_DESC_INDEX_MASK),
    LMJ_ENTRY(LMJ_LPDDR_ALIGN_MASK),
    LMJ_ENTRY(LMJ_RING_ALIGN_MASK),
    LMJ_ENTRY(LMJ_SLOT_BYTES_MIN),
    LMJ_ENTRY(LMJ_SLOT_BYTES_LOSSLESS_MIN),
    LMJ_ENTRY(LMJ_DRING_SIZE_MIN),
    LMJ_ENTRY(LMJ_DESC_COUNT_MIN),
    LMJ_ENTRY(LMJ_DESC_COUNT_MAX),
    LMJ_ENTRY(LMJ_COEF_BUFFERS),
    LMJ_ENTRY(LMJ_COEF_BUFFER_BYTES),
    LMJ_ENTRY(LMJ_COEF_CUBE_BYTES),
    LMJ_ENTRY(LMJ_STREAM_SLOTS),
    LMJ_ENTRY(LMJ_SLOT_HULL_BYTES),
    LMJ_ENTRY(LMJ_IRQ_DESC_PUBLISHED),
    LMJ_ENTRY(LMJ_IRQ_JOB_DONE),
    LMJ_ENTRY(LMJ_IRQ_JOB_ERROR),
    LMJ_ENTRY(LMJ_IRQ_STRIPE_DROPPED),
    LMJ_ENTRY(LMJ_IRQ_ECC_UNCORRECTABLE),
    LMJ_ENTRY(LMJ_IRQ_START_REFUSED),
    LMJ_ENTRY(LMJ_IRQ_ALL),
    LMJ_ENTRY(LMJ_REASON_NO_BUFFER),
    LMJ_ENTRY(LMJ_REASON_FIFO_OVERFLOW),
    LMJ_ENTRY(LMJ_REASON_LPDDR_ERROR),
    LMJ_ENTRY(LMJ_REASON_PACKET_ERROR),
    LMJ_ENTRY(LMJ_REASON_DESCRIPTOR_ERROR),
    LMJ_ENTRY(LMJ_REASON_START_REFUSED),
    LMJ_ENTRY(LMJ_REASON_ABORTED),
    LMJ_ENTRY(LMJ_REASON_ECC_UNCORRECTABLE),
    LMJ_ENTRY(LMJ_REASON_LOSSLESS_97),
    LMJ_ENTRY(LMJ_REASON_RING_SHORT),
    LMJ_ENTRY(LMJ_PACKET_MAGIC),
    LMJ_ENTRY(LMJ_PACKET_HEADER_BYTES),
    LMJ_ENTRY(LMJ_PACKET_TRAILER_BYTES),
    LMJ_ENTRY(LMJ_PACKET_OVERHEAD_BYTES),
    LMJ_ENTRY(LMJ_HEADER_FLAG_FILLED),
    LMJ_ENTRY(LMJ_HEADER_FLAG_OVERLONG),
    LMJ_ENTRY(LMJ_HEADER_FLAG_SATURATED),
    LMJ_ENTRY(LMJ_HEADER_FLAG_SLOT_OVERFLOW),
    LMJ_ENTRY(LMJ_HEADER_FLAG_OVER_BUDGET),
    LMJ_ENTRY(LMJ_TRAILER_FLAG_READ_ERROR),
    LMJ_ENTRY(LMJ_TRAILER_FLAG_ECC_ERROR),
    LMJ_ENTRY(LMJ_TRAILER_FLAG_CUBE_LPDDR_ERROR),
    LMJ_ENTRY(LMJ_DESCRIPTOR_BYTES),
    LMJ_ENTRY(LMJ_CUBE_PRIORITY_REGS),
    LMJ_ENTRY(LMJ_PRIORITY_MAX),
    LMJ_ENTRY(LMJ_HEADER_PRIORITY),
};

// the job that the model runs for the packet checks
constexpr uint32_t kBands = 32;
constexpr uint32_t kStripes = 2;
constexpr uint32_t kLines = 32;
constexpr uint32_t kPixels = 512;
constexpr uint32_t kMaxPlanes = 19;

int checks_passed = 0;
int checks_failed = 0;

void check(bool condition, const std::string &what) {
  if (condition) {
    checks_passed++;
  } else {
    checks_failed++;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

uint32_t get16(const uint8_t *bytes) { return uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8; }

uint32_t get32(const uint8_t *bytes) { return get16(bytes) | get16(bytes + 2) << 16; }

uint32_t crc32(const uint8_t *bytes, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t index = 0; index < length; index++) {
    crc ^= bytes[index];
    for (int bit = 0; bit < 8; bit++) crc = (crc & 1u) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
  }
  return ~crc;
}

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

}  // namespace

extern "C" {

// value of the named macro, with found cleared for a name not in the table
uint32_t tb_regs_macro(const char *name, int *found) {
  for (Macro &macro : macros) {
    if (std::strcmp(macro.name, name) == 0) {
      macro.asked = true;
      *found = 1;
      return macro.value;
    }
  }
  *found = 0;
  return 0;
}

// macros of the table that the testbench never asked for
int tb_regs_unasked() {
  int count = 0;
  for (const Macro &macro : macros) {
    if (!macro.asked) {
      std::printf("FAIL: %s has no check\n", macro.name);
      count++;
    }
  }
  return count;
}

uint32_t tb_regs_job_mode(uint32_t mode, uint32_t filter, uint32_t plane, uint32_t cap) {
  return LMJ_JOB_MODE_VALUE(mode, filter, plane, cap);
}

// 0 map word, 1 bit within the word
uint32_t tb_regs_badpix(uint32_t band, uint32_t pixel, int which) {
  return which == 0 ? LMJ_BADPIX_WORD(band, pixel) : LMJ_BADPIX_BIT(pixel);
}

// 0 LMJ_CUBE_PRIORITY(a), 1 LMJ_PRIORITY_SHIFT(a), 2 LMJ_PRIORITY_FIELD(a, b), 3 LMJ_PRIORITY_OF(a, b)
uint32_t tb_regs_priority(int which, uint32_t a, uint32_t b) {
  switch (which) {
    case 0:
      return LMJ_CUBE_PRIORITY(a);
    case 1:
      return LMJ_PRIORITY_SHIFT(a);
    case 2:
      return LMJ_PRIORITY_FIELD(a, b);
    default:
      return LMJ_PRIORITY_OF(a, b);
  }
}

// 0 reason, 1 stripe, 2 job
uint32_t tb_regs_log_field(uint32_t value, int which) {
  return which == 0 ? LMJ_LOG_REASON(value) : which == 1 ? LMJ_LOG_STRIPE(value) : LMJ_LOG_JOB(value);
}

// Packets and descriptors of a model job, read through the header's offsets, flags and
// descriptor struct. Returns the number of failed checks and counts the passed ones.
int tb_regs_packets(uint32_t engine_id, uint32_t job_id, int *passed) {
  checks_passed = 0;
  checks_failed = 0;

  const size_t stripe_samples = size_t(kLines) * kBands * kPixels;
  std::vector<uint16_t> samples(stripe_samples * kStripes);
  lmj_scene(7, kBands, kLines * kStripes, samples.data());

  lmj_job_params_t job = {};
  job.bands = kBands;
  job.mode = LMJ_MODE_FIXED_RATE;
  job.filter = LMJ_FILTER_97;
  job.cube_cap = 8;
  job.budget = kBands * 200;
  job.job_id = job_id;
  job.slot_bytes = 0x10000;
  job.engine_id = engine_id;

  std::vector<uint8_t> ring(size_t(kStripes) * kBands * 0x10000);
  std::vector<uint8_t> descriptors(size_t(kStripes) * kBands * LMJ_DESCRIPTOR_BYTES);
  uint32_t ring_bytes = 0;
  uint32_t descriptor_count = 0;
  const int status = lmj_run_job(samples.data(), kStripes, &job, ring.data(), uint32_t(ring.size()), &ring_bytes,
                                 descriptors.data(), kStripes * kBands, &descriptor_count);
  check(status == 0, "model job runs");
  check(descriptor_count == kStripes * kBands, "one descriptor a cube");
  if (status != 0 || descriptor_count != kStripes * kBands) {
    *passed = checks_passed;
    return checks_failed;
  }

  // top plane count of every cube, from the model's transform
  std::vector<uint32_t> top_planes;
  std::vector<int32_t> stripe(stripe_samples);
  std::vector<int32_t> mallat(stripe_samples);
  std::vector<int32_t> coefs(LMJ_CUBE_COEFS);
  std::vector<uint8_t> leaf(size_t(LMJ_LEAF_WORDS) * LMJ_LEAF_WORD_BYTES);
  std::vector<uint64_t> octree(LMJ_OCTREE_WORDS);
  std::vector<uint8_t> roots(LMJ_SUBBANDS);
  for (uint32_t number = 0; number < kStripes; number++) {
    for (size_t index = 0; index < stripe_samples; index++) {
      stripe[index] = int32_t(samples[number * stripe_samples + index] & 0x3FFF) - 8192;
    }
    lmj_transform_stripe_filter(stripe.data(), kBands, job.filter, mallat.data());
    for (uint32_t cube = 0; cube < kBands; cube++) {
      uint32_t saturated = 0;
      uint32_t top = 0;
      lmj_extract_cube(mallat.data(), kBands, cube, coefs.data(), &saturated);
      lmj_cube_words(coefs.data(), leaf.data(), octree.data(), roots.data(), &top);
      top_planes.push_back(top);
    }
  }

  // the model never sets the error bit, so it is held to bit 0, as the top-level bench sets it
  check(sizeof(lmj_descriptor) == LMJ_DESCRIPTOR_BYTES, "descriptor struct size");
  check(LMJ_DESC_FLAG_ERROR == 1u && !(LMJ_DESC_FLAG_ERROR & (LMJ_DESC_FLAG_STRIPE_END | LMJ_DESC_FLAG_JOB_END)),
        "descriptor error bit");
  uint32_t start = 0;
  for (uint32_t index = 0; index < descriptor_count; index++) {
    const uint32_t number = index / kBands;
    const uint32_t cube = index % kBands;
    const std::string name = "stripe " + std::to_string(number) + " cube " + std::to_string(cube);
    lmj_descriptor descriptor;
    std::memcpy(&descriptor, descriptors.data() + size_t(index) * LMJ_DESCRIPTOR_BYTES, sizeof descriptor);

    // descriptor
    const bool stripe_end = cube + 1 == kBands;
    const bool job_end = stripe_end && number + 1 == kStripes;
    check(descriptor.start == start, name + ": descriptor start");
    check(descriptor.job == job_id, name + ": descriptor job");
    check((uint32_t(descriptor.stripe_low) | uint32_t(descriptor.stripe_high) << 8) == number, name + ": descriptor stripe");
    check(descriptor.cube == cube, name + ": descriptor cube");
    check(descriptor.flags == ((stripe_end ? LMJ_DESC_FLAG_STRIPE_END : 0u) | (job_end ? LMJ_DESC_FLAG_JOB_END : 0u)),
          name + ": descriptor flags");
    check(descriptor.reserved[0] == 0 && descriptor.reserved[1] == 0 && descriptor.reserved[2] == 0,
          name + ": descriptor reserved bytes");
    if (descriptor.start != start || uint64_t(start) + descriptor.length > ring_bytes ||
        descriptor.length < LMJ_PACKET_OVERHEAD_BYTES) {
      check(false, name + ": packet outside the ring");
      break;
    }

    // header
    const uint8_t *packet = ring.data() + start;
    const uint8_t *trailer = packet + descriptor.length - LMJ_PACKET_TRAILER_BYTES;
    const uint32_t payload = get32(packet + LMJ_HEADER_PAYLOAD_LENGTH);
    const uint32_t mode_byte = packet[LMJ_HEADER_MODE];
    check(get32(packet + LMJ_HEADER_MAGIC) == LMJ_PACKET_MAGIC, name + ": magic");
    check(get32(packet + LMJ_HEADER_ENGINE_ID) == engine_id, name + ": engine ID");
    check(packet[LMJ_HEADER_JOB] == job_id, name + ": header job");
    check(get16(packet + LMJ_HEADER_STRIPE) == number, name + ": header stripe");
    check(packet[LMJ_HEADER_CUBE] == cube, name + ": header cube");
    check(field(mode_byte, LMJ_MODE_MASK, LMJ_MODE_SHIFT) == job.mode, name + ": header mode");
    check(field(mode_byte, LMJ_FILTER_MASK, LMJ_FILTER_SHIFT) == job.filter, name + ": header filter");
    check((mode_byte & ~(LMJ_MODE_MASK | LMJ_FILTER_MASK)) == 0, name + ": header mode byte, other bits");
    check(packet[LMJ_HEADER_TOP_PLANES] == top_planes[index], name + ": header top plane count");
    check(packet[LMJ_HEADER_TOP_PLANES] <= kMaxPlanes, name + ": header top plane count in range");
    check(payload == 0 || packet[LMJ_HEADER_PASSES] != 0, name + ": header passes of a payload");
    check(packet[LMJ_HEADER_PRIORITY] == 0, name + ": header priority of a job without priorities");
    check(get16(packet + LMJ_HEADER_BANDS) == kBands, name + ": header band count");
    check(descriptor.length == LMJ_PACKET_OVERHEAD_BYTES + ((payload + 15u) & ~15u),
          name + ": packet length from the payload length");
    check(get32(packet + LMJ_HEADER_STREAM_LENGTH) >= payload, name + ": stream length");
    check((packet[LMJ_HEADER_FLAGS] & ~LMJ_HEADER_FLAG_OVER_BUDGET) == 0, name + ": header flags");

    // trailer
    check(trailer[LMJ_TRAILER_FLAGS] == 0, name + ": trailer flags");
    check(get32(trailer + LMJ_TRAILER_PAYLOAD_LENGTH) == payload, name + ": trailer payload length");
    check(get32(trailer + LMJ_TRAILER_CRC) == crc32(packet, descriptor.length - 4), name + ": CRC");

    start += descriptor.length;
  }
  check(start == ring_bytes, "descriptors cover the ring");

  *passed = checks_passed;
  return checks_failed;
}
}
