#include "model.hpp"

#include <stdexcept>

namespace lmj {

SubbandShape subband_shape(int t) {
  if (t < 8) return {3, t, 2, 4, 4, 32 * t, 8 * t};
  if (t < 15) return {2, t - 7, 4, 8, 8, 256 + 256 * (t - 8), 64 + 64 * (t - 8)};
  return {1, t - 14, 8, 16, 16, 2048 + 2048 * (t - 15), 512 + 512 * (t - 15)};
}

int plane_count(uint32_t magnitude) {
  int count = 0;
  while (magnitude) {
    count++;
    magnitude >>= 1;
  }
  return count;
}

uint32_t to_store(int64_t value, bool &saturated) {
  uint64_t magnitude = value < 0 ? uint64_t(-value) : uint64_t(value);
  if (magnitude > kMagnitudeMax) {
    magnitude = kMagnitudeMax;
    saturated = true;
  }
  const uint32_t sign = (value < 0) ? 1u : 0u;
  return (sign << 19) | uint32_t(magnitude);
}

int64_t from_store(uint32_t word) {
  const int64_t magnitude = word & kMagnitudeMax;
  return (word >> 19) & 1 ? -magnitude : magnitude;
}

namespace {

// visits every coefficient of a cube with its layout index and its place in the stripe
template <typename Visit>
void for_each_coef(int cube, Visit visit) {
  const int segment = cube / 16;
  const int column = cube % 16;
  for (int t = 0; t < kSubbands; t++) {
    const SubbandShape shape = subband_shape(t);
    const int n = kSegmentBands >> (shape.level - 1);
    const int width = kStripPixels >> (shape.level - 1);
    const int lines = kStripeLines >> (shape.level - 1);
    const int sigma = (shape.type >> 2) & 1;
    const int alpha = (shape.type >> 1) & 1;
    const int chi = shape.type & 1;
    for (int s = 0; s < shape.bands; s++)
      for (int y = 0; y < shape.lines; y++)
        for (int x = 0; x < shape.pixels; x++) {
          const int band = segment * n + sigma * (n / 2) + s;
          const int stripe_band = (band / n) * kSegmentBands + band % n;
          const int pixel = chi * (width / 2) + column * shape.pixels + x;
          const int line = alpha * (lines / 2) + y;
          visit(shape.base + (s * shape.lines + y) * shape.pixels + x, line, stripe_band, pixel);
        }
  }
}

}  // namespace

std::vector<int32_t> extract_cube(const Volume &stripe, int cube, bool &saturated) {
  std::vector<int32_t> coefs(kCubeCoefs);
  for_each_coef(cube, [&](int index, int line, int band, int pixel) {
    int64_t value = stripe.at(line, band, pixel);
    if (value > int64_t(kMagnitudeMax)) {
      value = kMagnitudeMax;
      saturated = true;
    } else if (value < -int64_t(kMagnitudeMax)) {
      value = -int64_t(kMagnitudeMax);
      saturated = true;
    }
    coefs[index] = int32_t(value);
  });
  return coefs;
}

void insert_cube(Volume &stripe, int cube, const std::vector<int32_t> &coefs) {
  for_each_coef(cube, [&](int index, int line, int band, int pixel) { stripe.at(line, band, pixel) = coefs[index]; });
}

std::vector<size_t> cube_positions(int bands, int cube) {
  std::vector<size_t> positions(kCubeCoefs);
  for_each_coef(cube, [&](int index, int line, int band, int pixel) {
    positions[index] = (size_t(line) * bands + band) * kStripPixels + pixel;
  });
  return positions;
}

std::vector<uint8_t> cube_to_layout(const std::vector<int32_t> &coefs, bool &saturated) {
  std::vector<uint8_t> bytes(kCubeBytes, 0);
  for (int i = 0; i < kCubeCoefs; i++) {
    const uint64_t word = to_store(coefs[i], saturated);
    const int bit = 160 * (i / 8) + 20 * (i % 8);
    for (int b = 0; b < 20; b++)
      if ((word >> b) & 1) bytes[(bit + b) / 8] |= uint8_t(1u << ((bit + b) % 8));
  }
  return bytes;
}

std::vector<int32_t> layout_to_cube(const uint8_t *bytes) {
  std::vector<int32_t> coefs(kCubeCoefs);
  for (int i = 0; i < kCubeCoefs; i++) {
    const int bit = 160 * (i / 8) + 20 * (i % 8);
    uint32_t word = 0;
    for (int b = 0; b < 20; b++) word |= uint32_t((bytes[(bit + b) / 8] >> ((bit + b) % 8)) & 1) << b;
    coefs[i] = int32_t(from_store(word));
  }
  return coefs;
}

namespace {

struct Box {
  int s, x, y, ds, dx, dy;
};

// children in increasing c = 4*sh + 2*yh + xh; every extent here is a power of two
std::vector<std::pair<int, Box>> split(const Box &box) {
  std::vector<std::pair<int, Box>> children;
  const int sparts = box.ds > 1 ? 2 : 1;
  for (int sh = 0; sh < sparts; sh++)
    for (int yh = 0; yh < 2; yh++)
      for (int xh = 0; xh < 2; xh++) {
        Box child = box;
        if (box.ds > 1) {
          child.ds = box.ds / 2;
          child.s = box.s + sh * ((box.ds + 1) / 2);
        }
        child.dy = box.dy / 2;
        child.y = box.y + yh * ((box.dy + 1) / 2);
        child.dx = box.dx / 2;
        child.x = box.x + xh * ((box.dx + 1) / 2);
        children.push_back({4 * sh + 2 * yh + xh, child});
      }
  return children;
}

int size_class(const Box &box) {
  switch (box.ds * box.dx * box.dy) {
    case 1: return kPixel;
    case 4: return kSet4;
    case 32: return kSet32;
    case 256: return kSet256;
    case 2048: return kSet2048;
  }
  throw std::logic_error("unexpected set size");
}

struct Builder {
  Tree t;

  int octree_index(int subband, const std::vector<int> &path) {
    const int level = subband_shape(subband).level;
    if (level == 3) return subband;
    if (level == 2) {
      const int root = 8 + 9 * (subband - 8);
      return path.empty() ? root : root + 1 + path[0];
    }
    const int root = 71 + 73 * (subband - 15);
    if (path.empty()) return root;
    if (path.size() == 1) return root + 1 + path[0];
    return root + 9 + 8 * path[0] + path[1];
  }

  Node build(int subband, const Box &box, std::vector<int> &path) {
    const SubbandShape shape = subband_shape(subband);
    const int cls = size_class(box);
    if (cls == kSet4) {
      int offset = 0;
      for (int c : path) offset = offset * 8 + c;
      const int word = shape.wbase + offset;
      t.leaf_subband[word] = uint8_t(subband);
      for (auto &child : split(box)) {
        const int address = 4 * word + child.first;
        const Box &p = child.second;
        const int layout = shape.base + (p.s * shape.lines + p.y) * shape.pixels + p.x;
        t.pixel_layout[address] = layout;
        t.layout_pixel[layout] = address;
      }
      return Node{uint8_t(kSet4), uint8_t(subband), uint16_t(word)};
    }
    const int word = octree_index(subband, path);
    t.octree_subband[word] = uint8_t(subband);
    t.octree_class[word] = uint8_t(cls);
    for (auto &child : split(box)) {
      path.push_back(child.first);
      t.octree_child[word][child.first] = build(subband, child.second, path);
      path.pop_back();
    }
    return Node{uint8_t(cls), uint8_t(subband), uint16_t(word)};
  }

  Builder() {
    t.pixel_layout.assign(kCubeCoefs, -1);
    t.layout_pixel.assign(kCubeCoefs, -1);
    t.octree_child.resize(kOctreeWords);
    t.octree_subband.assign(kOctreeWords, 0xFF);
    t.octree_class.assign(kOctreeWords, 0);
    t.leaf_subband.assign(kLeafWords, 0xFF);
    for (int s = 0; s < kSubbands; s++) {
      const SubbandShape shape = subband_shape(s);
      std::vector<int> path;
      t.roots[s] = build(s, Box{0, 0, 0, shape.bands, shape.pixels, shape.lines}, path);
    }
    for (int i = 0; i < kCubeCoefs; i++)
      if (t.pixel_layout[i] < 0 || t.layout_pixel[i] < 0) throw std::logic_error("tree misses a pixel");
    for (int w = 0; w < kOctreeWords; w++)
      if (t.octree_subband[w] == 0xFF) throw std::logic_error("tree misses an octree word");
    for (int w = 0; w < kLeafWords; w++)
      if (t.leaf_subband[w] == 0xFF) throw std::logic_error("tree misses a leaf word");
  }
};

}  // namespace

const Tree &tree() {
  static const Builder builder;
  return builder.t;
}

CubeWords cube_words(const std::vector<int32_t> &coefs) {
  const Tree &tr = tree();
  CubeWords words;
  words.leaf.assign(kLeafWords, {0, 0, 0, 0});
  words.octree.assign(kOctreeWords, 0);
  bool saturated = false;
  std::vector<int> leaf_planes(kLeafWords, 0);
  for (int w = 0; w < kLeafWords; w++)
    for (int c = 0; c < 4; c++) {
      const uint32_t word = to_store(coefs[tr.pixel_layout[4 * w + c]], saturated);
      words.leaf[w][c] = word;
      const int planes = plane_count(word & kMagnitudeMax);
      if (planes > leaf_planes[w]) leaf_planes[w] = planes;
    }

  // octree words bottom up: children have larger word numbers inside a subband
  std::vector<int> octree_planes(kOctreeWords, 0);
  for (int w = kOctreeWords - 1; w >= 0; w--) {
    uint64_t word = 0;
    int best = 0;
    for (int c = 0; c < 8; c++) {
      const Node &child = tr.octree_child[w][c];
      const int planes = child.size_class == kSet4 ? leaf_planes[child.id] : octree_planes[child.id];
      word |= uint64_t(planes) << (5 * c);
      if (planes > best) best = planes;
    }
    words.octree[w] = word;
    octree_planes[w] = best;
  }
  for (int s = 0; s < kSubbands; s++) {
    words.roots[s] = octree_planes[tr.roots[s].id];
    if (words.roots[s] > words.top) words.top = words.roots[s];
  }
  return words;
}

}  // namespace lmj
