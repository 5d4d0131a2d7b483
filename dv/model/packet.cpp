#include <algorithm>
#include <stdexcept>

#include "model.hpp"

namespace lmj {

namespace {

void put16(std::vector<uint8_t> &b, size_t at, uint32_t v) {
  b[at] = uint8_t(v);
  b[at + 1] = uint8_t(v >> 8);
}

void put32(std::vector<uint8_t> &b, size_t at, uint32_t v) {
  for (int i = 0; i < 4; i++) b[at + i] = uint8_t(v >> (8 * i));
}

}  // namespace

uint32_t crc32(const uint8_t *bytes, size_t length, uint32_t crc) {
  crc = ~crc;
  for (size_t i = 0; i < length; i++) {
    crc ^= bytes[i];
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

Allocation allocate(const JobParams &job) {
  Allocation a{};
  a.share = (job.budget / job.bands) & ~15u;
  a.over_budget = a.share < 48;
  a.limit = a.over_budget ? 0 : a.share - 48;
  a.cap_bytes = uint32_t((uint64_t(job.cube_cap) * a.limit) / 4);
  return a;
}

std::vector<uint8_t> make_packet(const JobParams &job, uint32_t stripe, uint32_t cube,
                                 const CubeResult &r, uint32_t payload_length, uint32_t header_flags,
                                 uint32_t trailer_flags) {
  const uint32_t padded = (payload_length + 15) & ~15u;
  std::vector<uint8_t> p(32 + padded + 16, 0);

  // header
  put32(p, 0, kPacketMagic);
  put32(p, 4, job.engine_id);
  p[8] = uint8_t(job.job_id);
  put16(p, 9, stripe);
  p[11] = uint8_t(cube);
  p[12] = uint8_t((job.mode & 3) | ((job.filter & 1) << 4));
  p[13] = uint8_t(r.top);
  p[14] = uint8_t(r.passes);
  put16(p, 16, job.bands);
  put32(p, 20, payload_length);
  put32(p, 24, r.stream_bytes);
  p[28] = uint8_t(header_flags);

  // payload, zero padded
  if (payload_length > r.emitted.size()) throw std::logic_error("payload past the coded bytes");
  std::copy(r.emitted.begin(), r.emitted.begin() + payload_length, p.begin() + 32);

  // trailer
  const size_t t = 32 + padded;
  p[t] = uint8_t(trailer_flags);
  put32(p, t + 4, payload_length);
  put32(p, t + 12, crc32(p.data(), t + 12));
  return p;
}

bool fault_valid(const LineFault &fault, uint32_t bands, uint32_t lines) {
  if (fault.line >= lines) return false;
  switch (fault.kind) {
    case kFaultShort:
      return fault.band < bands && fault.length >= 1 && fault.length < uint32_t(kStripPixels);
    case kFaultLong:
      return fault.band < bands && fault.length >= 1;
    case kFaultMissingBands:
      return fault.band >= 1 && fault.band < bands;
    case kFaultExtraBands:
      return fault.length >= 1;
    case kFaultTruncated:
      return fault.band < bands && fault.length < uint32_t(kStripPixels) && (fault.band || fault.length);
    default:
      return false;
  }
}

std::vector<StripeFlags> repair_lines(std::vector<uint16_t> &samples, uint32_t stripes, uint32_t bands,
                                      const std::vector<LineFault> &faults) {
  std::vector<StripeFlags> flags(stripes);
  const uint32_t lines = stripes * kStripeLines;

  // positions [first, end) of one line, counted over its band-lines
  auto fill = [&](uint32_t line, uint32_t first, uint32_t end) {
    StripeFlags &f = flags[line / kStripeLines];
    for (uint32_t position = first; position < end; position++) {
      const uint32_t band = position / kStripPixels;
      const uint32_t pixel = position % kStripPixels;
      samples[(size_t(line) * bands + band) * kStripPixels + pixel] = uint16_t(kSampleOffset);
      f.fill = true;
      f.fill_segments |= uint16_t(1u << (band / kSegmentBands));
      f.fill_columns |= uint16_t(1u << (pixel / 32));
    }
  };

  for (const LineFault &fault : faults) {
    if (!fault_valid(fault, bands, lines)) throw std::invalid_argument("line fault out of range");
    const uint32_t line_end = bands * kStripPixels;
    StripeFlags &f = flags[fault.line / kStripeLines];
    switch (fault.kind) {
      case kFaultShort:
        fill(fault.line, fault.band * kStripPixels + fault.length, (fault.band + 1) * kStripPixels);
        break;
      case kFaultLong:
        f.overlong = true;
        break;
      case kFaultMissingBands:
        fill(fault.line, fault.band * kStripPixels, line_end);
        break;
      case kFaultExtraBands:
        f.extra_bands = true;
        break;
      case kFaultTruncated:
        fill(fault.line, fault.band * kStripPixels + fault.length, line_end);
        break;
    }
  }
  return flags;
}

uint32_t line_fault_flags(const StripeFlags &flags, uint32_t cube) {
  const uint32_t segment = cube / 16;
  const uint32_t column = cube % 16;
  const bool filled = flags.fill && ((flags.fill_segments >> segment) & 1) && ((flags.fill_columns >> column) & 1);
  return (filled ? 1u : 0u) | (flags.overlong || flags.extra_bands ? 2u : 0u);
}

JobOutput run_job(const std::vector<uint16_t> &sent, uint32_t stripes, const JobParams &job,
                  const std::vector<LineFault> &faults) {
  const size_t stripe_samples = size_t(kStripeLines) * job.bands * kStripPixels;
  if (sent.size() < stripe_samples * stripes) throw std::invalid_argument("too few samples");
  std::vector<uint16_t> samples(sent.begin(), sent.begin() + stripe_samples * stripes);
  const std::vector<StripeFlags> line_flags = repair_lines(samples, stripes, job.bands, faults);
  JobOutput out;
  const Allocation alloc = allocate(job);
  uint32_t ring_written = 0;

  for (uint32_t s = 0; s < stripes; s++) {
    Volume v(kStripeLines, int(job.bands), kStripPixels);
    for (size_t i = 0; i < stripe_samples; i++)
      v.data[i] = int64_t(samples[s * stripe_samples + i] & 0x3FFF) - kSampleOffset;
    transform_all(v);

    for (uint32_t c = 0; c < job.bands; c++) {
      bool saturated = false;
      const std::vector<int32_t> coefs = extract_cube(v, int(c), saturated);
      CubeParams params;
      params.mode = job.mode;
      params.cap_bytes = job.mode == kFixedRate ? alloc.cap_bytes : 0xFFFFFFFFu;
      params.quality_plane = job.quality_plane;
      params.slot_bytes = job.slot_bytes;
      params.saturated = saturated;
      const CubeResult r = encode_cube(coefs, params);

      const uint32_t payload =
          job.mode == kFixedRate ? std::min(r.stream_bytes, alloc.limit) : r.stream_bytes;
      const uint32_t header_flags = line_fault_flags(line_flags[s], c) | (saturated ? 4u : 0u) |
                                    (r.slot_overflow ? 8u : 0u) |
                                    (job.mode == kFixedRate && alloc.over_budget ? 16u : 0u);
      const std::vector<uint8_t> packet = make_packet(job, s, c, r, payload, header_flags, 0);

      std::vector<uint8_t> d(16, 0);
      put32(d, 0, ring_written);
      put32(d, 4, uint32_t(packet.size()));
      d[8] = uint8_t(job.job_id);
      put16(d, 9, s);
      d[11] = uint8_t(c);
      const bool last_of_stripe = c + 1 == job.bands;
      d[12] = uint8_t((last_of_stripe ? 2u : 0u) | (last_of_stripe && s + 1 == stripes ? 4u : 0u));

      out.ring.insert(out.ring.end(), packet.begin(), packet.end());
      out.descriptors.insert(out.descriptors.end(), d.begin(), d.end());
      ring_written += uint32_t(packet.size());
    }
  }
  return out;
}

}  // namespace lmj
