#include <algorithm>
#include <cstring>
#include <exception>

#include "lmj_model.h"
#include "model.hpp"

using namespace lmj;

namespace {

int encode(const std::vector<int32_t> &coefs, const lmj_cube_params_t *params, uint8_t *stream,
           uint32_t stream_capacity, uint8_t *record, lmj_cube_result_t *result) {
  if (!params || !result) return -1;
  CubeParams p;
  p.mode = params->mode;
  p.cap_bytes = params->cap_bytes;
  p.quality_plane = params->quality_plane;
  p.slot_bytes = params->slot_bytes;
  p.load_error = params->load_error != 0;
  p.saturated = params->saturated != 0;
  const CubeResult r = encode_cube(coefs, p);
  result->stream_bytes = r.stream_bytes;
  result->emitted_bytes = uint32_t(r.emitted.size());
  result->passes = r.passes;
  result->top_planes = uint32_t(r.top);
  result->flags = r.flags;
  result->hull_points = uint32_t(r.hull.size());
  result->record_bytes = uint32_t(r.hull_record.size());
  result->decisions = uint32_t(r.decisions.size());
  result->finished = r.finished ? 1 : 0;
  if (stream) std::memcpy(stream, r.emitted.data(), std::min<size_t>(stream_capacity, r.emitted.size()));
  if (record) std::memcpy(record, r.hull_record.data(), std::min<size_t>(kHullRecordBytes, r.hull_record.size()));
  return 0;
}

bool copy_faults(const lmj_line_fault_t *faults, uint32_t fault_count, uint32_t bands, uint32_t stripes,
                 std::vector<LineFault> &line_faults) {
  if (fault_count && !faults) return false;
  for (uint32_t i = 0; i < fault_count; i++) {
    const LineFault f{faults[i].kind, faults[i].line, faults[i].band, faults[i].length};
    if (!fault_valid(f, bands, stripes * kStripeLines)) return false;
    line_faults.push_back(f);
  }
  return true;
}

}  // namespace

extern "C" {

int lmj_encode_cube(const int32_t *coefs, const lmj_cube_params_t *params, uint8_t *stream,
                    uint32_t stream_capacity, uint8_t *hull_record, lmj_cube_result_t *result) {
  if (!coefs) return -1;
  try {
    return encode(std::vector<int32_t>(coefs, coefs + kCubeCoefs), params, stream, stream_capacity,
                  hull_record, result);
  } catch (const std::exception &) {
    return -3;
  }
}

int lmj_encode_cube_layout(const uint8_t *layout, const lmj_cube_params_t *params, uint8_t *stream,
                           uint32_t stream_capacity, uint8_t *hull_record,
                           lmj_cube_result_t *result) {
  if (!layout) return -1;
  try {
    return encode(layout_to_cube(layout), params, stream, stream_capacity, hull_record, result);
  } catch (const std::exception &) {
    return -3;
  }
}

int lmj_cube_to_layout(const int32_t *coefs, uint8_t *layout, uint32_t *saturated) {
  if (!coefs || !layout) return -1;
  bool clipped = false;
  const std::vector<uint8_t> bytes = cube_to_layout(std::vector<int32_t>(coefs, coefs + kCubeCoefs), clipped);
  std::memcpy(layout, bytes.data(), bytes.size());
  if (saturated) *saturated = clipped ? 1 : 0;
  return 0;
}

int lmj_layout_to_cube(const uint8_t *layout, int32_t *coefs) {
  if (!layout || !coefs) return -1;
  const std::vector<int32_t> c = layout_to_cube(layout);
  std::memcpy(coefs, c.data(), c.size() * sizeof(int32_t));
  return 0;
}

int lmj_cube_words(const int32_t *coefs, uint8_t *leaf, uint64_t *octree, uint8_t *roots,
                   uint32_t *top_planes) {
  if (!coefs) return -1;
  const CubeWords words = cube_words(std::vector<int32_t>(coefs, coefs + kCubeCoefs));
  if (leaf) {
    for (int w = 0; w < kLeafWords; w++) {
      unsigned __int128 value = 0;
      for (int c = 3; c >= 0; c--) value = (value << 20) | words.leaf[w][c];
      for (int b = 0; b < LMJ_LEAF_WORD_BYTES; b++) leaf[w * LMJ_LEAF_WORD_BYTES + b] = uint8_t(value >> (8 * b));
    }
  }
  if (octree) std::memcpy(octree, words.octree.data(), kOctreeWords * sizeof(uint64_t));
  if (roots)
    for (int s = 0; s < kSubbands; s++) roots[s] = uint8_t(words.roots[s]);
  if (top_planes) *top_planes = uint32_t(words.top);
  return 0;
}

int lmj_decode_prefix(const uint8_t *bytes, uint32_t length, uint32_t top_planes, uint32_t passes,
                      int32_t *coefs, uint32_t *decisions, uint32_t *passes_done) {
  if (!bytes && length) return -1;
  const DecodeResult r = decode_prefix(bytes, length, int(top_planes), passes);
  if (coefs) std::memcpy(coefs, r.coefs.data(), r.coefs.size() * sizeof(int32_t));
  if (decisions) *decisions = uint32_t(r.decisions.size());
  if (passes_done) *passes_done = r.passes;
  return 0;
}

int lmj_transform_stripe(const int32_t *samples, uint32_t bands, int32_t *mallat) {
  if (!samples || !mallat || bands % 16 || bands < 16 || bands > 256) return -1;
  Volume v(kStripeLines, int(bands), kStripPixels);
  for (size_t i = 0; i < v.data.size(); i++) v.data[i] = samples[i];
  transform_all(v);
  for (size_t i = 0; i < v.data.size(); i++) mallat[i] = int32_t(v.data[i]);
  return 0;
}

int lmj_transform_stripe_filter(const int32_t *samples, uint32_t bands, uint32_t filter, int32_t *mallat) {
  if (!samples || !mallat || bands % 16 || bands < 16 || bands > 256 || filter > LMJ_FILTER_97) return -1;
  Volume v(kStripeLines, int(bands), kStripPixels);
  for (size_t i = 0; i < v.data.size(); i++) v.data[i] = samples[i];
  transform_all(v, 1, Filter(filter));
  for (size_t i = 0; i < v.data.size(); i++) mallat[i] = int32_t(v.data[i]);
  return 0;
}

int lmj_inverse_stripe(const int32_t *mallat, uint32_t bands, uint32_t filter, int32_t *samples) {
  if (!samples || !mallat || bands % 16 || bands < 16 || bands > 256 || filter > LMJ_FILTER_97) return -1;
  const size_t count = size_t(kStripeLines) * bands * kStripPixels;
  if (filter == LMJ_FILTER_53) {
    Volume v(kStripeLines, int(bands), kStripPixels);
    for (size_t i = 0; i < count; i++) v.data[i] = mallat[i];
    inverse_all(v);
    for (size_t i = 0; i < count; i++) samples[i] = int32_t(v.data[i]);
    return 0;
  }
  RealVolume v(kStripeLines, int(bands), kStripPixels);
  for (size_t i = 0; i < count; i++) v.data[i] = mallat[i];
  inverse_all_real(v);
  const Volume back = rounded(v);
  for (size_t i = 0; i < count; i++) samples[i] = int32_t(back.data[i]);
  return 0;
}

int lmj_extract_cube(const int32_t *mallat, uint32_t bands, uint32_t cube, int32_t *coefs,
                     uint32_t *saturated) {
  if (!mallat || !coefs || bands % 16 || bands < 16 || bands > 256 || cube >= bands) return -1;
  Volume v(kStripeLines, int(bands), kStripPixels);
  for (size_t i = 0; i < v.data.size(); i++) v.data[i] = mallat[i];
  bool clipped = false;
  const std::vector<int32_t> c = extract_cube(v, int(cube), clipped);
  std::memcpy(coefs, c.data(), c.size() * sizeof(int32_t));
  if (saturated) *saturated = clipped ? 1 : 0;
  return 0;
}

int lmj_insert_cube(const int32_t *coefs, uint32_t bands, uint32_t cube, int32_t *mallat) {
  if (!mallat || !coefs || bands % 16 || bands < 16 || bands > 256 || cube >= bands) return -1;
  const std::vector<size_t> positions = cube_positions(int(bands), int(cube));
  for (int i = 0; i < kCubeCoefs; i++) mallat[positions[i]] = coefs[i];
  return 0;
}

int lmj_scene(uint32_t seed, uint32_t bands, uint32_t lines, uint16_t *samples) {
  if (!samples || !bands) return -1;
  const std::vector<uint16_t> s = scene(seed, bands, lines);
  std::memcpy(samples, s.data(), s.size() * sizeof(uint16_t));
  return 0;
}

int lmj_run_job(const uint16_t *samples, uint32_t stripes, const lmj_job_params_t *job,
                uint8_t *ring, uint32_t ring_capacity, uint32_t *ring_bytes, uint8_t *descriptors,
                uint32_t descriptor_capacity, uint32_t *descriptor_count) {
  return lmj_run_job_faults(samples, stripes, job, nullptr, 0, ring, ring_capacity, ring_bytes, descriptors,
                            descriptor_capacity, descriptor_count);
}

int lmj_run_job_faults(const uint16_t *samples, uint32_t stripes, const lmj_job_params_t *job,
                       const lmj_line_fault_t *faults, uint32_t fault_count, uint8_t *ring,
                       uint32_t ring_capacity, uint32_t *ring_bytes, uint8_t *descriptors,
                       uint32_t descriptor_capacity, uint32_t *descriptor_count) {
  return lmj_run_job_map(samples, stripes, job, faults, fault_count, nullptr, ring, ring_capacity, ring_bytes,
                         descriptors, descriptor_capacity, descriptor_count, nullptr);
}

int lmj_ingest(const uint16_t *samples, uint32_t stripes, uint32_t bands, const lmj_line_fault_t *faults,
               uint32_t fault_count, const uint32_t *map, uint16_t *stored, lmj_ingest_counts_t *counts) {
  if (!samples || !stored || !stripes || bands % 16 || bands < 16 || bands > 256) return -1;
  std::vector<LineFault> line_faults;
  if (!copy_faults(faults, fault_count, bands, stripes, line_faults)) return -1;
  const size_t count = size_t(stripes) * kStripeLines * bands * kStripPixels;
  std::vector<uint16_t> values(samples, samples + count);
  IngestCounts own;
  try {
    ingest(values, stripes, bands, line_faults, map ? PixelMap(map, map + kMapWords) : PixelMap(), &own);
  } catch (const std::exception &) {
    return -3;
  }
  std::memcpy(stored, values.data(), count * sizeof(uint16_t));
  if (counts) {
    counts->filled = uint32_t(own.filled);
    counts->replaced = uint32_t(own.replaced);
  }
  return 0;
}

int lmj_run_job_map(const uint16_t *samples, uint32_t stripes, const lmj_job_params_t *job,
                    const lmj_line_fault_t *faults, uint32_t fault_count, const uint32_t *map, uint8_t *ring,
                    uint32_t ring_capacity, uint32_t *ring_bytes, uint8_t *descriptors,
                    uint32_t descriptor_capacity, uint32_t *descriptor_count, lmj_ingest_counts_t *counts) {
  if (!samples || !job || !stripes || job->bands % 16 || job->bands < 16 || job->bands > 256) return -1;
  if (job->filter > LMJ_FILTER_97 || (job->filter == LMJ_FILTER_97 && job->mode == LMJ_MODE_LOSSLESS)) return -1;
  std::vector<LineFault> line_faults;
  if (!copy_faults(faults, fault_count, job->bands, stripes, line_faults)) return -1;
  JobParams p;
  p.bands = job->bands;
  p.mode = job->mode;
  p.filter = job->filter;
  p.quality_plane = job->quality_plane;
  p.cube_cap = job->cube_cap;
  p.budget = job->budget;
  p.job_id = job->job_id;
  p.slot_bytes = job->slot_bytes;
  p.engine_id = job->engine_id;
  std::copy(job->priority, job->priority + p.priority.size(), p.priority.begin());
  const size_t count = size_t(stripes) * kStripeLines * job->bands * kStripPixels;
  JobOutput out;
  IngestCounts own;
  try {
    out = run_job(std::vector<uint16_t>(samples, samples + count), stripes, p, line_faults,
                  map ? PixelMap(map, map + kMapWords) : PixelMap(), &own);
  } catch (const std::exception &) {
    return -3;
  }
  if (counts) {
    counts->filled = uint32_t(own.filled);
    counts->replaced = uint32_t(own.replaced);
  }
  if (ring_bytes) *ring_bytes = uint32_t(out.ring.size());
  if (descriptor_count) *descriptor_count = uint32_t(out.descriptors.size() / 16);
  if (out.ring.size() > ring_capacity || out.descriptors.size() > size_t(descriptor_capacity) * 16) return -2;
  if (ring) std::memcpy(ring, out.ring.data(), out.ring.size());
  if (descriptors) std::memcpy(descriptors, out.descriptors.data(), out.descriptors.size());
  return 0;
}

int lmj_priority_caps(const uint32_t *priority, uint32_t bands, uint32_t cube_cap, uint32_t *caps) {
  if (!priority || !caps || bands % 16 || bands < 16 || bands > 256) return -1;
  JobParams job;
  job.bands = bands;
  job.cube_cap = cube_cap;
  std::copy(priority, priority + bands / 16, job.priority.begin());
  const auto all = priority_caps(job);
  std::copy(all.begin(), all.end(), caps);
  return 0;
}

int lmj_allocate_stripe(const uint8_t *hull_records, uint32_t cubes, uint32_t budget, lmj_alloc_result_t *result,
                        uint32_t *payloads, uint64_t *histogram) {
  return lmj_allocate_stripe_weighted(hull_records, cubes, budget, nullptr, result, payloads, histogram);
}

int lmj_allocate_stripe_weighted(const uint8_t *hull_records, uint32_t cubes, uint32_t budget,
                                 const uint8_t *weights, lmj_alloc_result_t *result, uint32_t *payloads,
                                 uint64_t *histogram) {
  if (!hull_records || !cubes || !result) return -1;
  if (weights && std::any_of(weights, weights + cubes, [](uint8_t w) { return w > kPriorityMax; })) return -1;
  auto get32 = [](const uint8_t *b) { return uint32_t(b[0] | b[1] << 8 | b[2] << 16 | uint32_t(b[3]) << 24); };
  std::vector<CutPoints> points;
  try {
    for (uint32_t c = 0; c < cubes; c++) {
      const uint8_t *record = hull_records + size_t(c) * kHullRecordBytes;
      const uint32_t count = record[4];
      if (get32(record) != kHullMagic || !count || 16 + 16 * count > uint32_t(kHullRecordBytes)) return -1;
      std::vector<HullPoint> hull;
      for (uint32_t h = 0; h < count; h++) {
        const uint8_t *point = record + 16 + 16 * h;
        hull.push_back(HullPoint{get32(point), point[4], get32(point + 8) | uint64_t(get32(point + 12)) << 32});
      }
      points.push_back(cut_points(hull, get32(record + 8), weights ? weights[c] : 0));
    }
  } catch (const std::exception &) {
    return -1;
  }
  const RateAllocation a = allocate_stripe(points, budget);
  result->clamped = 0;
  for (const CutPoints &p : points) result->clamped += p.clamped;
  result->threshold = a.threshold;
  result->leftover = uint32_t(a.leftover);
  result->over_budget = a.over_budget ? 1 : 0;
  result->written = uint32_t(a.written);
  if (payloads) std::copy(a.payload.begin(), a.payload.end(), payloads);
  if (histogram) std::copy(a.histogram.begin(), a.histogram.end(), histogram);
  return 0;
}

uint32_t lmj_crc32(const uint8_t *bytes, uint32_t length) { return crc32(bytes, length); }

}  // extern "C"
