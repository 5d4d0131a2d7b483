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

uint32_t cube_priority(const JobParams &job, uint32_t cube) {
  if (cube / 16 >= job.priority.size()) return 0;
  return (job.priority[cube / 16] >> (2 * (cube % 16))) & kPriorityMax;
}

std::array<uint32_t, kPriorityMax + 1> priority_caps(const JobParams &job) {
  uint64_t sum = 0;
  for (uint32_t c = 0; c < job.bands; c++) sum += uint64_t(1) << cube_priority(job, c);
  std::array<uint32_t, kPriorityMax + 1> caps{};
  for (uint32_t w = 0; w <= kPriorityMax; w++)
    caps[w] = uint32_t((uint64_t(job.cube_cap) << w) * job.bands / sum);
  return caps;
}

Share stripe_share(const JobParams &job) {
  Share a{};
  a.share = (job.budget / job.bands) & ~15u;
  a.limit = a.share < 48 ? 0 : a.share - 48;
  a.cap_bytes = uint32_t(std::min<uint64_t>((uint64_t(job.cube_cap) * a.limit) / 4, 0xFFFFFFFFu));
  a.caps = priority_caps(job);
  for (uint32_t w = 0; w <= kPriorityMax; w++)
    a.priority_bytes[w] = uint32_t(std::min<uint64_t>((uint64_t(a.caps[w]) * a.limit) / 4, 0xFFFFFFFFu));
  return a;
}

int quantized_log2(uint64_t x) {
  if (!x) throw std::invalid_argument("quantized log of zero");
  const int lead = 63 - __builtin_clzll(x);
  const uint64_t mantissa = lead >= 3 ? x >> (lead - 3) : x << (3 - lead);
  return 8 * lead + int(mantissa) - 8;
}

uint64_t padded(uint64_t length) { return (length + 15) & ~uint64_t(15); }

CutPoints cut_points(const std::vector<HullPoint> &hull, uint32_t stream_bytes, uint32_t priority) {
  if (hull.empty() || hull[0].length || hull[0].distortion) throw std::invalid_argument("hull without its start point");
  if (priority > kPriorityMax) throw std::invalid_argument("priority above 3");
  CutPoints points;
  points.lengths.push_back(0);
  points.bins.push_back(kEveryBin);

  int running = kEveryBin;
  for (size_t h = 1; h < hull.size(); h++) {
    if (hull[h].length <= hull[h - 1].length || hull[h].distortion <= hull[h - 1].distortion)
      throw std::invalid_argument("hull points must rise");
    const int bin = quantized_log2(hull[h].distortion - hull[h - 1].distortion) -
                    quantized_log2(hull[h].length - hull[h - 1].length) + 256;
    const int shifted = bin + kPriorityBinStep * int(priority);
    if (shifted > kSlopeBins - 1) points.clamped++;
    running = std::min(running, std::min(shifted, kSlopeBins - 1));
    points.lengths.push_back(hull[h].length);
    points.bins.push_back(running);
  }

  // tail segment
  if (stream_bytes > hull.back().length) {
    points.lengths.push_back(stream_bytes);
    points.bins.push_back(0);
  }
  return points;
}

RateAllocation allocate_stripe(const std::vector<CutPoints> &cubes, uint32_t budget) {
  RateAllocation a;
  const uint64_t count = cubes.size();
  a.histogram.assign(kSlopeBins, 0);

  // histogram of padded segment bytes
  for (const CutPoints &cube : cubes)
    for (size_t h = 1; h < cube.lengths.size(); h++)
      a.histogram[cube.bins[h]] += padded(cube.lengths[h]) - padded(cube.lengths[h - 1]);

  // threshold: smallest k with 48N + C(k) <= G
  std::vector<uint64_t> above(kSlopeBins + 1, 0);
  for (int k = kSlopeBins - 1; k >= 0; k--) above[k] = above[k + 1] + a.histogram[k];
  a.over_budget = 48 * count > budget;
  a.threshold = kSlopeBins;
  if (!a.over_budget) {
    for (int k = kSlopeBins; k >= 0 && 48 * count + above[k] <= budget; k--) a.threshold = uint32_t(k);
    a.leftover = budget - 48 * count - above[a.threshold];
  }

  // base and extent of every cube, then the leftover in cube order
  const int threshold = int(a.threshold);
  uint64_t leftover = a.leftover;
  for (const CutPoints &cube : cubes) {
    uint32_t base = 0;
    uint32_t extent = 0;
    for (size_t h = 0; h < cube.lengths.size(); h++) {
      if (cube.bins[h] >= threshold) base = cube.lengths[h];
      if (cube.bins[h] >= threshold - 1) extent = cube.lengths[h];
    }
    const uint64_t payload = std::min<uint64_t>(extent, padded(base) + 16 * (leftover / 16));
    leftover -= padded(payload) - padded(base);
    a.base.push_back(base);
    a.extent.push_back(extent);
    a.payload.push_back(uint32_t(payload));
    a.written += 48 + padded(payload);
  }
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
  p[15] = uint8_t(cube_priority(job, cube));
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
                                      const std::vector<LineFault> &faults, std::vector<uint8_t> *filled) {
  std::vector<StripeFlags> flags(stripes);
  const uint32_t lines = stripes * kStripeLines;
  if (filled) filled->assign(size_t(lines) * bands * kStripPixels, 0);

  // positions [first, end) of one line, counted over its band-lines
  auto fill = [&](uint32_t line, uint32_t first, uint32_t end) {
    StripeFlags &f = flags[line / kStripeLines];
    for (uint32_t position = first; position < end; position++) {
      const uint32_t band = position / kStripPixels;
      const uint32_t pixel = position % kStripPixels;
      const size_t index = (size_t(line) * bands + band) * kStripPixels + pixel;
      samples[index] = uint16_t(kSampleOffset);
      if (filled) (*filled)[index] = 1;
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

bool element_bad(const PixelMap &map, uint32_t band, uint32_t pixel) {
  const size_t word = size_t(band) * (kStripPixels / 32) + pixel / 32;
  return word < map.size() && ((map[word] >> (pixel % 32)) & 1u) != 0;
}

void replace_bad_pixels(std::vector<uint16_t> &samples, const std::vector<uint8_t> &filled, uint32_t stripes,
                        uint32_t bands, const PixelMap &map, std::vector<StripeFlags> &flags, IngestCounts &counts) {
  if (map.empty()) return;
  if (map.size() != size_t(kMapWords)) throw std::invalid_argument("bad-pixel map of the wrong size");
  const size_t count = size_t(stripes) * kStripeLines * bands * kStripPixels;
  if (samples.size() < count || filled.size() < count) throw std::invalid_argument("too few samples for the map");

  std::vector<uint16_t> received(kStripPixels);
  std::vector<bool> good(kStripPixels);
  for (uint32_t line = 0; line < stripes * kStripeLines; line++) {
    StripeFlags &f = flags[line / kStripeLines];
    for (uint32_t band = 0; band < bands; band++) {
      const size_t first = (size_t(line) * bands + band) * kStripPixels;

      // neighbours come from the band-line as received, never from a replaced value
      for (uint32_t pixel = 0; pixel < uint32_t(kStripPixels); pixel++) {
        received[pixel] = uint16_t(samples[first + pixel] & 0x3FFF);
        good[pixel] = !filled[first + pixel] && !element_bad(map, band, pixel);
      }

      for (uint32_t pixel = 0; pixel < uint32_t(kStripPixels); pixel++) {
        if (filled[first + pixel] || !element_bad(map, band, pixel)) continue;
        int left = -1;
        int right = -1;
        for (int step = 1; step <= kReplaceReach && left < 0; step++) {
          const int at = int(pixel) - step;
          if (at >= 0 && good[at]) left = at;
        }
        for (int step = 1; step <= kReplaceReach && right < 0; step++) {
          const int at = int(pixel) + step;
          if (at < kStripPixels && good[at]) right = at;
        }

        if (left >= 0 && right >= 0) {
          samples[first + pixel] = uint16_t((uint32_t(received[left]) + received[right]) / 2);
          counts.replaced++;
        } else if (left >= 0 || right >= 0) {
          samples[first + pixel] = received[left >= 0 ? left : right];
          counts.replaced++;
        } else {
          samples[first + pixel] = uint16_t(kSampleOffset);
          counts.filled++;
          f.fill = true;
          f.fill_segments |= uint16_t(1u << (band / kSegmentBands));
          f.fill_columns |= uint16_t(1u << (pixel / 32));
        }
      }
    }
  }
}

std::vector<StripeFlags> ingest(std::vector<uint16_t> &samples, uint32_t stripes, uint32_t bands,
                                const std::vector<LineFault> &faults, const PixelMap &map, IngestCounts *counts) {
  std::vector<uint8_t> filled;
  std::vector<StripeFlags> flags = repair_lines(samples, stripes, bands, faults, &filled);
  IngestCounts own;
  own.filled = uint64_t(std::count(filled.begin(), filled.end(), uint8_t(1)));
  replace_bad_pixels(samples, filled, stripes, bands, map, flags, own);
  if (counts) *counts = own;
  return flags;
}

uint32_t line_fault_flags(const StripeFlags &flags, uint32_t cube) {
  const uint32_t segment = cube / 16;
  const uint32_t column = cube % 16;
  const bool filled = flags.fill && ((flags.fill_segments >> segment) & 1) && ((flags.fill_columns >> column) & 1);
  return (filled ? 1u : 0u) | (flags.overlong || flags.extra_bands ? 2u : 0u);
}

Volume transform_stripe(const std::vector<uint16_t> &samples, size_t first, const JobParams &job) {
  Volume v(kStripeLines, int(job.bands), kStripPixels);
  for (size_t i = 0; i < v.data.size(); i++) v.data[i] = int64_t(samples[first + i] & 0x3FFF) - kSampleOffset;
  if (job.filter != kFilter97) {
    transform_all(v);
  } else if (job.real_transform) {
    RealVolume real(v.lines, v.bands, v.pixels);
    for (size_t i = 0; i < v.data.size(); i++) real.data[i] = double(v.data[i]);
    transform_all_real(real);
    v = rounded(real);
  } else {
    transform_all(v, 1, kFilter97);
  }
  return v;
}

JobOutput run_job(const std::vector<uint16_t> &sent, uint32_t stripes, const JobParams &job,
                  const std::vector<LineFault> &faults, const PixelMap &map, IngestCounts *counts) {
  if (job.filter > kFilter97) throw std::invalid_argument("unknown filter");
  if (job.filter == kFilter97 && job.mode == kLossless) throw std::invalid_argument("lossless 9/7 is refused at START");
  const size_t stripe_samples = size_t(kStripeLines) * job.bands * kStripPixels;
  if (sent.size() < stripe_samples * stripes) throw std::invalid_argument("too few samples");
  std::vector<uint16_t> samples(sent.begin(), sent.begin() + stripe_samples * stripes);
  const std::vector<StripeFlags> line_flags = ingest(samples, stripes, job.bands, faults, map, counts);
  JobOutput out;
  const Share share = stripe_share(job);
  uint32_t ring_written = 0;

  for (uint32_t s = 0; s < stripes; s++) {
    const Volume v = transform_stripe(samples, s * stripe_samples, job);

    // code every cube of the stripe before any is cut
    std::vector<CubeResult> results;
    std::vector<bool> saturated(job.bands, false);
    std::vector<CutPoints> points;
    for (uint32_t c = 0; c < job.bands; c++) {
      bool clipped = false;
      const std::vector<int32_t> coefs = extract_cube(v, int(c), clipped);
      const uint32_t priority = cube_priority(job, c);
      CubeParams params;
      params.mode = job.mode;
      params.cap_bytes = job.mode == kFixedRate ? share.priority_bytes[priority] : 0xFFFFFFFFu;
      params.quality_plane = job.quality_plane;
      if (job.mode == kFixedQuality) params.quality_plane = job.quality_plane > priority ? job.quality_plane - priority : 0;
      params.slot_bytes = job.slot_bytes;
      params.saturated = clipped;
      CubeResult r = encode_cube(coefs, params);
      r.decisions.clear();
      r.decisions.shrink_to_fit();
      r.lsp.clear();
      r.lsp.shrink_to_fit();
      saturated[c] = clipped;
      points.push_back(cut_points(r.hull, r.stream_bytes, priority));
      results.push_back(std::move(r));
    }
    // a clipped coefficient flags every packet of its stripe
    const bool stripe_saturated = std::find(saturated.begin(), saturated.end(), true) != saturated.end();
    const bool fixed_rate = job.mode == kFixedRate;
    const RateAllocation alloc = fixed_rate ? allocate_stripe(points, job.budget) : RateAllocation();

    for (uint32_t c = 0; c < job.bands; c++) {
      const CubeResult &r = results[c];
      const uint32_t payload = fixed_rate ? alloc.payload[c] : r.stream_bytes;
      const uint32_t header_flags = line_fault_flags(line_flags[s], c) | (stripe_saturated ? 4u : 0u) |
                                    (r.slot_overflow ? 8u : 0u) | (fixed_rate && alloc.over_budget ? 16u : 0u);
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
