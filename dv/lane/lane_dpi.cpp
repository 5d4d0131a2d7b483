#include <cstdint>
#include <cstdlib>
#include <vector>

#include "../model/model.hpp"

using namespace lmj;

namespace {

struct Case {
  std::vector<int32_t> coefs;
  CubeWords words;
  CubeResult result;
  std::vector<uint8_t> captured;
  std::vector<uint8_t> prefix_record;
};

std::vector<Case> cases;

Case *find(int id) { return id >= 0 && size_t(id) < cases.size() ? &cases[size_t(id)] : nullptr; }

std::vector<int32_t> scene_cube(uint32_t seed, int cube) {
  const int bands = 16;
  const std::vector<uint16_t> s = scene(seed, bands, kStripeLines);
  Volume v(kStripeLines, bands, kStripPixels);
  for (size_t i = 0; i < s.size(); i++) v.data[i] = int64_t(s[i]) - kSampleOffset;
  transform_all(v);
  bool saturated = false;
  return extract_cube(v, cube, saturated);
}

}  // namespace

extern "C" {

// kind 0 random (param = planes), 1 scene cube (param = cube index), 2 zero,
// 3 one hot pixel in the last subband (param = value), 4 sparse (param = count)
int lmj_tb_make_cube(int kind, int seed, int param) {
  Case c;
  Rng rng{uint64_t(seed)};
  c.coefs.assign(kCubeCoefs, 0);
  switch (kind) {
    case 0:
      for (auto &v : c.coefs) {
        const int p = int(rng.range(0, param));
        const int64_t m = p ? rng.range(int64_t(1) << (p - 1), (int64_t(1) << p) - 1) : 0;
        v = int32_t(rng.next() & 1 ? -m : m);
      }
      break;
    case 1:
      c.coefs = scene_cube(uint32_t(seed), param & 15);
      break;
    case 2:
      break;
    case 3:
      c.coefs[kCubeCoefs - 1 - int(rng.range(0, 2047))] = param;
      break;
    case 4:
      for (int i = 0; i < param; i++) c.coefs[size_t(rng.range(0, kCubeCoefs - 1))] = int32_t(rng.range(-4000, 4000));
      break;
    default:
      return -1;
  }
  c.words = cube_words(c.coefs);
  cases.push_back(std::move(c));
  return int(cases.size() - 1);
}

int lmj_tb_encode(int id, int mode, int cap_bytes, int quality_plane, int slot_bytes, int load_error) {
  Case *c = find(id);
  if (!c) return -1;
  CubeParams p;
  p.mode = uint32_t(mode);
  p.cap_bytes = uint32_t(cap_bytes);
  p.quality_plane = uint32_t(quality_plane);
  p.slot_bytes = uint32_t(slot_bytes);
  p.load_error = load_error != 0;
  c->result = encode_cube(c->coefs, p);
  return 0;
}

// leaf word part 0..2 (bits 31:0, 63:32, 79:64)
int lmj_tb_leaf(int id, int word, int part) {
  Case *c = find(id);
  if (!c || word < 0 || word >= kLeafWords) return 0;
  unsigned __int128 value = 0;
  for (int k = 3; k >= 0; k--) value = (value << 20) | c->words.leaf[size_t(word)][size_t(k)];
  return int(uint32_t(value >> (32 * part)));
}

// octree word part 0..1 (bits 31:0, 39:32)
int lmj_tb_octree(int id, int word, int part) {
  Case *c = find(id);
  if (!c || word < 0 || word >= kOctreeWords) return 0;
  return int(uint32_t(c->words.octree[size_t(word)] >> (32 * part)));
}

int lmj_tb_root(int id, int subband) {
  Case *c = find(id);
  return c && subband >= 0 && subband < kSubbands ? c->words.roots[size_t(subband)] : 0;
}

int lmj_tb_top(int id) {
  Case *c = find(id);
  return c ? c->words.top : 0;
}

// 0 stream bytes, 1 passes, 2 top planes, 3 record flags, 4 record bytes,
// 5 decisions, 6 emitted bytes, 7 slot overflow, 8 finished
int lmj_tb_result(int id, int field) {
  Case *c = find(id);
  if (!c) return -1;
  const CubeResult &r = c->result;
  switch (field) {
    case 0: return int(r.stream_bytes);
    case 1: return int(r.passes);
    case 2: return r.top;
    case 3: return int(r.flags);
    case 4: return int(r.hull_record.size());
    case 5: return int(r.decisions.size());
    case 6: return int(r.emitted.size());
    case 7: return r.slot_overflow ? 1 : 0;
    case 8: return r.finished ? 1 : 0;
  }
  return -1;
}

int lmj_tb_stream_byte(int id, int index) {
  Case *c = find(id);
  if (!c || index < 0 || size_t(index) >= c->result.emitted.size()) return -1;
  return c->result.emitted[size_t(index)];
}

int lmj_tb_record_byte(int id, int index) {
  Case *c = find(id);
  if (!c || index < 0 || size_t(index) >= c->result.hull_record.size()) return -1;
  return c->result.hull_record[size_t(index)];
}

// recorded points, the start point included
int lmj_tb_points(int id) {
  Case *c = find(id);
  return c ? int(c->result.points.size()) : -1;
}

// the hull record when only the first kept points reach the hull, as after an
// uncorrectable error in a read of point number kept; returns its length
int lmj_tb_prefix_record(int id, int kept) {
  Case *c = find(id);
  if (!c || kept < 1 || size_t(kept) > c->result.points.size()) return -1;
  CubeResult r = c->result;
  r.hull = convex_hull(std::vector<HullPoint>(r.points.begin(), r.points.begin() + kept));
  c->prefix_record = hull_record(r);
  return int(c->prefix_record.size());
}

int lmj_tb_prefix_byte(int id, int index) {
  Case *c = find(id);
  if (!c || index < 0 || size_t(index) >= c->prefix_record.size()) return -1;
  return c->prefix_record[size_t(index)];
}

// bytes the lane wrote into the stream area, for the model decoder
void lmj_tb_capture(int id, int index, int value) {
  Case *c = find(id);
  if (!c || index < 0) return;
  if (c->captured.size() <= size_t(index)) c->captured.resize(size_t(index) + 1, 0);
  c->captured[size_t(index)] = uint8_t(value);
}

// decodes the captured stream with the header fields the lane reported and
// returns the number of coefficients that differ from the expected
// reconstruction (the original cube for a cube coded to plane 0)
int lmj_tb_decode_captured(int id, int length, int top_planes, int passes) {
  Case *c = find(id);
  if (!c) return -1;
  c->captured.resize(size_t(length), 0);
  const DecodeResult got = decode_prefix(c->captured.data(), c->captured.size(), top_planes, uint32_t(passes));
  const CubeResult &r = c->result;
  std::vector<int32_t> want;
  if (r.finished && r.passes == uint32_t(2 * r.top)) {
    want = c->coefs;
  } else {
    want = decode_prefix(r.emitted.data(), r.stream_bytes, r.top, r.passes).coefs;
  }
  int wrong = 0;
  for (int i = 0; i < kCubeCoefs; i++) wrong += got.coefs[size_t(i)] != want[size_t(i)];
  if (got.passes != r.passes) wrong++;
  return wrong;
}

}  // extern "C"

namespace {

std::vector<std::vector<Decision>> full_runs;

}  // namespace

extern "C" {

// decisions of the same cube without cap or slot limit, as the sequencer offers
// them; a coder that stops early takes only a prefix
int lmj_tb_full_decisions(int id, int mode, int quality_plane) {
  Case *c = find(id);
  if (!c) return -1;
  CubeParams p;
  p.mode = uint32_t(mode) == kFixedQuality ? kFixedQuality : kLossless;
  p.quality_plane = uint32_t(quality_plane);
  p.slot_bytes = 0x7FFFFFFFu;
  if (full_runs.size() <= size_t(id)) full_runs.resize(size_t(id) + 1);
  full_runs[size_t(id)] = encode_cube(c->coefs, p).decisions;
  return int(full_runs[size_t(id)].size());
}

// kind, bit, context, new_significant, refine_one, subband, plane: 2+1+7+1+1+5+5 bits
int lmj_tb_decision(int id, int index) {
  if (id < 0 || size_t(id) >= full_runs.size() || index < 0 || size_t(index) >= full_runs[size_t(id)].size()) return -1;
  const Decision &d = full_runs[size_t(id)][size_t(index)];
  return (d.kind << 20) | (d.bit << 19) | (d.context << 12) | (d.new_significant << 11) | (d.refine_one << 10) |
         (d.subband << 5) | d.plane;
}

}  // extern "C"
