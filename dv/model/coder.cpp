#include <algorithm>
#include <stdexcept>

#include "lmj_tables.h"
#include "model.hpp"

namespace lmj {

namespace {

struct Stop {};

int leading_zeros16(uint32_t a) {
  int k = 0;
  while (k < 16 && !(a & (0x8000u >> k))) k++;
  return k;
}

int group_context(int child_class, int i, int count) {
  static const int first[4] = {1, 10, 31, 52};
  const int k = std::min(count, 2);
  const int offset = i == 0 ? 0 : i == 1 ? 1 + k : 3 + 3 * (i - 2) + k;
  return first[child_class] + offset;
}

// arithmetic encoder
struct AcEncoder {
  uint32_t a = 0xFFFF;
  uint64_t low = 0;
  int cnt = 0;
  bool has_buffered = false;
  uint8_t buffered = 0;
  uint64_t pending = 0;
  std::vector<uint8_t> out;
  uint8_t state[kContexts] = {};
  uint8_t mps[kContexts] = {};
  bool lost_carry = false;

  uint64_t assigned() const { return out.size() + (has_buffered ? 1 : 0) + pending; }

  void byte_out() {
    const uint64_t lead = low >> (cnt + 8);
    low &= (uint64_t(1) << (cnt + 8)) - 1;
    cnt -= 8;
    if (lead == 0xFF) {
      pending++;
      return;
    }
    const uint32_t carry = uint32_t(lead >> 8);
    if (has_buffered) {
      if (buffered + carry > 0xFF) lost_carry = true;
      out.push_back(uint8_t(buffered + carry));
    } else if (carry) {
      lost_carry = true;
    }
    for (; pending; pending--) out.push_back(uint8_t(0xFF + carry));
    buffered = uint8_t(lead);
    has_buffered = true;
  }

  void renormalize() {
    const int k = leading_zeros16(a);
    a <<= k;
    low <<= k;
    cnt += k;
    if (cnt >= 8) byte_out();
  }

  void code(bool bit, int ctx) {
    const int s = state[ctx];
    const uint32_t q = lmj_tables::kQe[s];
    if (uint8_t(bit) == mps[ctx]) {
      a -= q;
      state[ctx] = uint8_t(lmj_tables::kNextMps[s]);
    } else {
      low += a - q;
      a = q;
      if (lmj_tables::kSwitch[s]) mps[ctx] ^= 1;
      state[ctx] = uint8_t(lmj_tables::kNextLps[s]);
    }
    renormalize();
  }

  void bypass(bool bit) {
    low = 2 * low + (bit ? a : 0);
    cnt++;
    if (cnt >= 8) byte_out();
  }

  uint64_t pass_end() {
    low = (low + 0x3FFF) & ~uint64_t(0x3FFF);
    a = 0x4000;
    a <<= 1;
    low <<= 1;
    cnt++;
    if (cnt >= 8) byte_out();
    return assigned() + 1;
  }

  void flush() {
    low <<= (8 - cnt);
    cnt = 8;
    byte_out();
    if (has_buffered) out.push_back(buffered);
    has_buffered = false;
    for (; pending; pending--) out.push_back(0xFF);
  }
};

// arithmetic decoder over the received bytes followed by a fixed pad byte
struct AcDecoder {
  const uint8_t *bytes;
  size_t length;
  uint8_t pad;
  uint64_t bit_position = 0;
  int64_t value = 0;  // code value minus L, in units of L's lowest bit
  uint32_t a = 0xFFFF;
  uint32_t low = 0;  // low 16 bits of L
  uint8_t state[kContexts] = {};
  uint8_t mps[kContexts] = {};

  static constexpr int64_t kLimit = int64_t(1) << 40;

  AcDecoder(const uint8_t *b, size_t n, uint8_t p) : bytes(b), length(n), pad(p) {
    for (int i = 0; i < 16; i++) shift_in();
  }

  // out-of-range values stay out of range, so saturating keeps every later decision
  void shift_in() {
    const size_t index = size_t(bit_position >> 3);
    const uint8_t byte = index < length ? bytes[index] : pad;
    const int bit = (byte >> (7 - (bit_position & 7))) & 1;
    bit_position++;
    value = std::clamp<int64_t>(2 * value + bit, -kLimit, kLimit);
  }

  void renormalize() {
    const int k = leading_zeros16(a);
    a <<= k;
    low = (low << k) & 0xFFFF;
    for (int i = 0; i < k; i++) shift_in();
  }

  bool decode(int ctx) {
    const int s = state[ctx];
    const uint32_t q = lmj_tables::kQe[s];
    bool bit;
    if (value < int64_t(a - q)) {
      bit = mps[ctx];
      a -= q;
      state[ctx] = uint8_t(lmj_tables::kNextMps[s]);
    } else {
      bit = !mps[ctx];
      value -= int64_t(a - q);
      low = (low + a - q) & 0xFFFF;
      a = q;
      if (lmj_tables::kSwitch[s]) mps[ctx] ^= 1;
      state[ctx] = uint8_t(lmj_tables::kNextLps[s]);
    }
    renormalize();
    return bit;
  }

  bool bypass() {
    shift_in();
    low = (low << 1) & 0xFFFF;
    if (value >= int64_t(a)) {
      value -= a;
      low = (low + a) & 0xFFFF;
      return true;
    }
    return false;
  }

  void pass_end() {
    const uint32_t aligned = (low + 0x3FFF) & ~uint32_t(0x3FFF);
    value -= int64_t(aligned - low);
    low = aligned & 0xFFFF;
    a = 0x8000;
    low = (low << 1) & 0xFFFF;
    shift_in();
  }
};

// the set-partitioning pass structure, shared by the encoder and the decoder
template <class Sink>
struct Partitioner {
  Sink &sink;
  const Tree &tr = tree();
  const std::vector<uint32_t> *magnitudes = nullptr;  // by coefficient address
  const std::vector<uint8_t> *signs = nullptr;
  std::vector<uint8_t> leaf_planes;
  std::vector<uint8_t> octree_planes;
  std::vector<Node> queue[5];
  std::vector<uint32_t> lsp;
  int plane = 0;

  explicit Partitioner(Sink &s) : sink(s) {}

  void set_data(const std::vector<uint32_t> &mag, const std::vector<uint8_t> &sign) {
    magnitudes = &mag;
    signs = &sign;
    leaf_planes.assign(kLeafWords, 0);
    for (int w = 0; w < kLeafWords; w++)
      for (int c = 0; c < 4; c++)
        leaf_planes[w] = std::max<uint8_t>(leaf_planes[w], uint8_t(plane_count(mag[4 * w + c])));
    octree_planes.assign(kOctreeWords, 0);
    for (int w = kOctreeWords - 1; w >= 0; w--)
      for (int c = 0; c < 8; c++) {
        const Node &child = tr.octree_child[w][c];
        const uint8_t p = child.size_class == kSet4 ? leaf_planes[child.id] : octree_planes[child.id];
        octree_planes[w] = std::max(octree_planes[w], p);
      }
  }

  int planes_of(const Node &node) const {
    if (!magnitudes) return 0;
    if (node.size_class == kPixel) return plane_count((*magnitudes)[node.id]);
    if (node.size_class == kSet4) return leaf_planes[node.id];
    return octree_planes[node.id];
  }

  Node pixel(uint32_t address) const {
    return Node{uint8_t(kPixel), tr.leaf_subband[address / 4], uint16_t(address)};
  }

  Decision make(DecKind kind, bool bit, int context, int subband) const {
    return Decision{uint8_t(kind), uint8_t(bit), uint8_t(context), 0, 0, uint8_t(subband), uint8_t(plane)};
  }

  void significant_pixel(const Node &node) {
    const bool negative = signs ? (*signs)[node.id] : false;
    Decision d = make(kDecBypass, negative, 0, node.subband);
    d.new_significant = 1;
    sink.sign(d, node.id);
    lsp.push_back(node.id);
  }

  void codeset(const Node &set) {
    Node children[8];
    int count_children;
    if (set.size_class == kSet4) {
      count_children = 4;
      for (int c = 0; c < 4; c++) children[c] = pixel(4u * set.id + c);
    } else {
      count_children = 8;
      for (int c = 0; c < 8; c++) children[c] = tr.octree_child[set.id][c];
    }
    const int child_class = children[0].size_class;

    bool sig[8];
    int count = 0;
    for (int i = 0; i < count_children; i++) {
      const bool truth = planes_of(children[i]) > plane;
      if (i == count_children - 1 && count == 0) {
        sig[i] = true;
        sink.implied(truth);
      } else {
        sig[i] = sink.decide(make(kDecContext, truth, group_context(child_class, i, count), set.subband));
      }
      count += sig[i];
    }

    for (int i = 0; i < count_children; i++) {
      if (sig[i] && child_class == kPixel)
        significant_pixel(children[i]);
      else if (sig[i])
        codeset(children[i]);
      else
        queue[child_class].push_back(children[i]);
    }
  }

  void run(int top, int last_plane) {
    for (int t = 0; t < kSubbands; t++) queue[tr.roots[t].size_class].push_back(tr.roots[t]);
    if (top == 0 || last_plane > top - 1) {
      sink.cube_end();
      return;
    }
    int pass = 0;
    for (plane = top - 1; plane >= last_plane; plane--) {
      const size_t old = lsp.size();

      // sorting pass
      for (int cls = kPixel; cls <= kSet2048; cls++) {
        std::vector<Node> scan;
        scan.swap(queue[cls]);
        for (const Node &set : scan) {
          const bool sig = sink.decide(make(kDecContext, planes_of(set) > plane, 0, set.subband));
          if (!sig)
            queue[cls].push_back(set);
          else if (cls == kPixel)
            significant_pixel(set);
          else
            codeset(set);
        }
      }
      sink.pass_end(make(kDecPassEnd, false, 0, 0), pass++);

      // refinement pass
      for (size_t i = 0; i < old; i++) {
        const uint32_t address = lsp[i];
        const bool bit = magnitudes ? (((*magnitudes)[address] >> plane) & 1) : false;
        sink.refine(make(kDecBypass, bit, 0, tr.leaf_subband[address / 4]), address);
      }
      sink.pass_end(make(kDecPassEnd, false, 0, 0), pass++);
    }
    plane = 0;
    sink.cube_end();
  }
};

uint64_t weight_of(int subband, int plane) {
  return uint64_t(lmj_tables::kSubbandWeight[subband]) * 2u * (uint64_t(1) << (2 * plane));
}

struct EncoderSink {
  AcEncoder ac;
  CubeResult &r;
  const CubeParams &params;
  int64_t capacity;
  uint64_t distortion = 0;

  EncoderSink(CubeResult &result, const CubeParams &p)
      : r(result), params(p), capacity(int64_t(p.slot_bytes) - kHullRecordBytes) {}

  void check_capacity() {
    if (int64_t(ac.assigned()) >= capacity) {
      r.slot_overflow = true;
      throw Stop{};
    }
  }

  bool decide(Decision d) {
    ac.code(d.bit, d.context);
    r.decisions.push_back(d);
    check_capacity();
    return d.bit;
  }

  void implied(bool truth) {
    if (!truth) throw std::logic_error("implied child is not significant");
  }

  void sign(Decision d, uint32_t) {
    ac.bypass(d.bit);
    distortion += weight_of(d.subband, d.plane);
    r.decisions.push_back(d);
    check_capacity();
  }

  void refine(Decision d, uint32_t) {
    d.refine_one = d.bit;
    ac.bypass(d.bit);
    if (d.bit) distortion += weight_of(d.subband, d.plane);
    r.decisions.push_back(d);
    check_capacity();
  }

  void pass_end(Decision d, int pass) {
    const uint64_t length = ac.pass_end();
    r.decisions.push_back(d);
    if (int64_t(length) > capacity) {
      r.slot_overflow = true;
      throw Stop{};
    }
    r.points.push_back(HullPoint{uint32_t(length), uint32_t(pass + 1), distortion});
    r.passes = pass + 1;
    r.stream_bytes = uint32_t(length);
    if (params.mode == kFixedRate && length >= params.cap_bytes) throw Stop{};
  }

  void cube_end() {
    r.decisions.push_back(Decision{uint8_t(kDecCubeEnd), 0, 0, 0, 0, 0, 0});
    r.finished = true;
  }
};

struct DecoderSink {
  AcDecoder low_pad;
  AcDecoder high_pad;
  DecodeResult &r;
  uint32_t passes_wanted;
  std::vector<uint32_t> magnitude;
  std::vector<uint8_t> negative;

  DecoderSink(const uint8_t *bytes, size_t length, uint32_t passes, DecodeResult &result)
      : low_pad(bytes, length, 0x00), high_pad(bytes, length, 0xFF), r(result), passes_wanted(passes),
        magnitude(kCubeCoefs, 0), negative(kCubeCoefs, 0) {}

  bool decide(Decision d) {
    const bool first = low_pad.decode(d.context);
    const bool second = high_pad.decode(d.context);
    if (first != second) throw Stop{};
    d.bit = first;
    r.decisions.push_back(d);
    return first;
  }

  void implied(bool) {}

  bool bypass() {
    const bool first = low_pad.bypass();
    const bool second = high_pad.bypass();
    if (first != second) throw Stop{};
    return first;
  }

  void sign(Decision d, uint32_t address) {
    d.bit = bypass();
    r.decisions.push_back(d);
    magnitude[address] |= 1u << d.plane;
    negative[address] = d.bit;
    r.lsp.push_back(address);
  }

  void refine(Decision d, uint32_t address) {
    d.bit = bypass();
    d.refine_one = d.bit;
    r.decisions.push_back(d);
    if (d.bit) magnitude[address] |= 1u << d.plane;
  }

  void pass_end(Decision d, int) {
    low_pad.pass_end();
    high_pad.pass_end();
    r.decisions.push_back(d);
    r.passes++;
    if (r.passes >= passes_wanted) throw Stop{};
  }

  void cube_end() { r.decisions.push_back(Decision{uint8_t(kDecCubeEnd), 0, 0, 0, 0, 0, 0}); }
};

void put_le32(std::vector<uint8_t> &b, size_t at, uint32_t v) {
  for (int i = 0; i < 4; i++) b[at + i] = uint8_t(v >> (8 * i));
}

}  // namespace

std::vector<HullPoint> convex_hull(const std::vector<HullPoint> &points) {
  std::vector<HullPoint> kept;
  for (const HullPoint &p : points) {
    if (kept.empty()) {
      kept.push_back(p);
      continue;
    }
    if (p.distortion <= kept.back().distortion) continue;
    if (kept.size() > 1 && kept.back().length == p.length) kept.pop_back();
    while (kept.size() > 1) {
      const HullPoint &mid = kept[kept.size() - 1];
      const HullPoint &prev = kept[kept.size() - 2];
      // slope(prev, mid) <= slope(mid, p), by cross multiplication
      const unsigned __int128 left =
          (unsigned __int128)(mid.distortion - prev.distortion) * (p.length - mid.length);
      const unsigned __int128 right =
          (unsigned __int128)(p.distortion - mid.distortion) * (mid.length - prev.length);
      if (left <= right)
        kept.pop_back();
      else
        break;
    }
    kept.push_back(p);
  }
  return kept;
}

std::vector<uint8_t> hull_record(const CubeResult &r) {
  std::vector<uint8_t> b(16 + 16 * r.hull.size(), 0);
  put_le32(b, 0, kHullMagic);
  b[4] = uint8_t(r.hull.size());
  b[5] = uint8_t(r.top);
  b[6] = uint8_t(r.passes);
  b[7] = uint8_t(r.flags);
  put_le32(b, 8, r.stream_bytes);
  for (size_t h = 0; h < r.hull.size(); h++) {
    const size_t at = 16 + 16 * h;
    put_le32(b, at, r.hull[h].length);
    b[at + 4] = uint8_t(r.hull[h].passes);
    put_le32(b, at + 8, uint32_t(r.hull[h].distortion));
    put_le32(b, at + 12, uint32_t(r.hull[h].distortion >> 32));
  }
  return b;
}

CubeResult encode_cube(const std::vector<int32_t> &coefs, const CubeParams &params) {
  const Tree &tr = tree();
  CubeResult r;
  std::vector<uint32_t> magnitude(kCubeCoefs);
  std::vector<uint8_t> negative(kCubeCoefs);
  bool saturated = params.saturated;
  for (int address = 0; address < kCubeCoefs; address++) {
    const uint32_t word = to_store(coefs[tr.pixel_layout[address]], saturated);
    magnitude[address] = word & kMagnitudeMax;
    negative[address] = uint8_t(word >> 19);
  }
  for (uint32_t m : magnitude) r.top = std::max(r.top, plane_count(m));

  EncoderSink sink(r, params);
  Partitioner<EncoderSink> coder(sink);
  coder.set_data(magnitude, negative);
  r.points.push_back(HullPoint{0, 0, 0});
  const int last_plane = params.mode == kFixedQuality ? int(params.quality_plane) : 0;
  try {
    coder.run(r.top, last_plane);
  } catch (const Stop &) {
  }
  r.flush_start = uint32_t(sink.ac.out.size());
  sink.ac.flush();
  if (sink.ac.lost_carry) throw std::logic_error("carry out of the coded stream");
  r.emitted = sink.ac.out;
  r.lsp = coder.lsp;
  r.flags = (r.slot_overflow ? 1u : 0u) | (params.load_error ? 2u : 0u);
  r.hull = convex_hull(r.points);
  r.hull_record = hull_record(r);
  return r;
}

DecodeResult decode_prefix(const uint8_t *bytes, size_t length, int top, uint32_t passes) {
  const Tree &tr = tree();
  DecodeResult r;
  DecoderSink sink(bytes, length, passes, r);
  Partitioner<DecoderSink> coder(sink);
  if (passes > 0) {
    try {
      coder.run(top, 0);
    } catch (const Stop &) {
    }
  }
  r.coefs.assign(kCubeCoefs, 0);
  for (int address = 0; address < kCubeCoefs; address++) {
    const int32_t m = int32_t(sink.magnitude[address]);
    r.coefs[tr.pixel_layout[address]] = sink.negative[address] ? -m : m;
  }
  return r;
}

uint64_t distortion_of(const std::vector<int32_t> &original, const std::vector<int32_t> &decoded) {
  uint64_t sum = 0;
  for (size_t i = 0; i < original.size(); i++) {
    const int64_t e = int64_t(original[i]) - decoded[i];
    sum += uint64_t(e * e);
  }
  return sum;
}

}  // namespace lmj
