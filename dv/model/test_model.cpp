#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <set>
#include <sstream>
#include <string>

#include "lmj_model.h"
#include "lmj_tables.h"
#include "model.hpp"

using namespace lmj;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string &name, const std::string &detail = "") {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string model_dir() {
  const char *dir = std::getenv("LMJ_MODEL_DIR");
  return dir ? dir : "dv/model";
}

std::string work_dir() {
  const char *dir = std::getenv("LMJ_WORK_DIR");
  return dir ? dir : "/tmp";
}

// cubes

std::vector<int32_t> random_cube(uint64_t seed, int planes) {
  Rng rng(seed);
  std::vector<int32_t> c(kCubeCoefs);
  for (auto &v : c) {
    const int p = int(rng.range(0, planes));
    const int64_t m = p ? rng.range(int64_t(1) << (p - 1), (int64_t(1) << p) - 1) : 0;
    v = int32_t(rng.next() & 1 ? -m : m);
  }
  return c;
}

std::vector<int32_t> sparse_cube(uint64_t seed) {
  Rng rng(seed);
  std::vector<int32_t> c(kCubeCoefs, 0);
  for (int i = 0; i < 200; i++) c[rng.range(0, kCubeCoefs - 1)] = int32_t(rng.range(-3000, 3000));
  return c;
}

std::vector<int32_t> scene_cube(uint32_t seed, int cube) {
  const int bands = 16;
  const std::vector<uint16_t> s = scene(seed, bands, kStripeLines);
  Volume v(kStripeLines, bands, kStripPixels);
  for (size_t i = 0; i < s.size(); i++) v.data[i] = int64_t(s[i]) - kSampleOffset;
  transform_all(v);
  bool saturated = false;
  return extract_cube(v, cube, saturated);
}

// geometry

void test_geometry() {
  const Tree &tr = tree();
  // subband 15, pixel (s'=0, x'=0, y'=0) is leaf word 512 child 0
  check(tr.layout_pixel[2048] == 4 * 512, "first_pixel_of_subband_15");
  // subband 15, s'=7 y'=15 x'=15 takes child 7 at every step
  check(tr.layout_pixel[2048 + (7 * 16 + 15) * 16 + 15] == 4 * (512 + 511) + 3, "last_pixel_of_subband_15");
  // subband 0 (2x4x4), s'=1 y'=2 x'=1: c1 = 4+2+0 = 6, inside the set y=0 x=1 so c = 1
  check(tr.layout_pixel[(1 * 4 + 2) * 4 + 1] == 4 * 6 + 1, "pixel_of_subband_0");
  // subband 9 (4x8x8), s'=2 y'=5 x'=3: c1 = 4+2+0, c2 = 0+2+1, pixel y=1 x=1
  check(tr.layout_pixel[512 + (2 * 8 + 5) * 8 + 3] == 4 * (128 + 6 * 8 + 1) + 3, "pixel_of_subband_9");
  check(tr.octree_child[71][0].id == 72 && tr.octree_child[72][7].id == 71 + 9 + 7, "octree_numbering");
  check(tr.octree_child[581][7].id == 4095 && tr.octree_child[581][7].size_class == kSet4, "last_octree_word");

  // octree fields against boxes taken straight from the layout
  const std::vector<int32_t> c = random_cube(11, 12);
  const CubeWords words = cube_words(c);
  bool fields_ok = true;
  for (int t = 15; t < 22; t++)
    for (int c1 = 0; c1 < 8; c1++)
      for (int c2 = 0; c2 < 8; c2++)
        for (int c3 = 0; c3 < 8; c3++) {
          const int s0 = 4 * (c1 >> 2) + 2 * (c2 >> 2) + (c3 >> 2);
          const int y0 = 8 * ((c1 >> 1) & 1) + 4 * ((c2 >> 1) & 1) + 2 * ((c3 >> 1) & 1);
          const int x0 = 8 * (c1 & 1) + 4 * (c2 & 1) + 2 * (c3 & 1);
          int best = 0;
          for (int y = 0; y < 2; y++)
            for (int x = 0; x < 2; x++)
              best = std::max(best, plane_count(uint32_t(std::abs(
                                        c[2048 * (t - 14) + (s0 * 16 + y0 + y) * 16 + x0 + x]))));
          const uint64_t word = words.octree[71 + 73 * (t - 15) + 9 + 8 * c1 + c2];
          if (int((word >> (5 * c3)) & 31) != best) fields_ok = false;
        }
  check(fields_ok, "octree_fields_level_1");
  int top = 0;
  bool roots_ok = true;
  for (int t = 0; t < kSubbands; t++) {
    const SubbandShape sh = subband_shape(t);
    int best = 0;
    for (int i = 0; i < sh.bands * sh.pixels * sh.lines; i++)
      best = std::max(best, plane_count(uint32_t(std::abs(c[sh.base + i]))));
    roots_ok = roots_ok && best == words.roots[t];
    top = std::max(top, best);
  }
  check(roots_ok && top == words.top, "roots_and_top");

  // layout bytes
  std::vector<int32_t> one(kCubeCoefs, 0);
  one[9] = -5;
  bool saturated = false;
  const std::vector<uint8_t> bytes = cube_to_layout(one, saturated);
  // group 1 at byte 20, p = 1: word 0x80005 in bits 39:20 of the group
  check(bytes[20 + 2] == 0x50 && bytes[20 + 3] == 0x00 && bytes[20 + 4] == 0x80, "layout_bits");
  check(layout_to_cube(cube_to_layout(c, saturated).data()) == c && !saturated, "layout_round_trip");
  std::vector<int32_t> big(kCubeCoefs, 0);
  big[0] = 600000;
  cube_to_layout(big, saturated);
  check(saturated, "layout_saturation");
}

// transform against the NumPy reference

void write_volume(const std::string &path, const Volume &v) {
  std::ofstream out(path);
  out << v.lines << " " << v.bands << " " << v.pixels << "\n";
  for (int y = 0; y < v.lines; y++)
    for (int b = 0; b < v.bands; b++) {
      for (int x = 0; x < v.pixels; x++) out << v.at(y, b, x) << (x + 1 < v.pixels ? " " : "\n");
    }
}

bool read_volume(const std::string &path, Volume &v) {
  std::ifstream in(path);
  int y, b, w;
  if (!(in >> y >> b >> w)) return false;
  v = Volume(y, b, w);
  for (auto &value : v.data)
    if (!(in >> value)) return false;
  return true;
}

bool read_real_volume(const std::string &path, RealVolume &v) {
  std::ifstream in(path);
  int y, b, w;
  if (!(in >> y >> b >> w)) return false;
  v = RealVolume(y, b, w);
  for (auto &value : v.data)
    if (!(in >> value)) return false;
  return true;
}

void test_transform97() {
  for (int level = 1; level <= 3; level++) {
    const int bands = 32;
    Rng rng(600 + level);
    Volume v(kStripeLines >> (level - 1), bands >> (level - 1), kStripPixels >> (level - 1));
    for (auto &value : v.data) value = rng.range(-8192, 8191);
    const std::string in = work_dir() + "/dwt97_in.txt";
    const std::string out = work_dir() + "/dwt97_out.txt";
    write_volume(in, v);
    const std::string cmd = "python3 " + model_dir() + "/dwt_ref.py --filter 97 --bands " + std::to_string(bands) +
                            " --level " + std::to_string(level) + " --in " + in + " --out " + out + " --stage ";
    for (const char *stage : {"level", "all"}) {
      Volume expected;
      const bool ran = std::system((cmd + stage).c_str()) == 0 && read_volume(out, expected);
      Volume got = v;
      if (std::string(stage) == "level")
        transform_level(got, level, kFilter97);
      else
        transform_all(got, level, kFilter97);
      check(ran && expected.data == got.data, std::string("transform97_vs_dwt_ref_") + stage + "_" + std::to_string(level));
    }

    RealVolume expected;
    const bool ran = std::system((cmd + "all --float").c_str()) == 0 && read_real_volume(out, expected);
    RealVolume got(v.lines, v.bands, v.pixels);
    for (size_t i = 0; i < v.data.size(); i++) got.data[i] = double(v.data[i]);
    transform_all_real(got, level);
    double error = 0;
    for (size_t i = 0; ran && i < got.data.size(); i++) error = std::max(error, std::fabs(got.data[i] - expected.data[i]));
    check(ran && error < 1e-6, "transform97_real_vs_dwt_ref_" + std::to_string(level), std::to_string(error));
  }

  // constant 100 by hand: D1 = -217, S1 = 123, D2 = 0, S2 = 123, L = r(13318 * 123) = 100, H = 0
  std::vector<int64_t> flat(8, 100);
  lift97(flat);
  check(flat == std::vector<int64_t>({100, 100, 100, 100, 0, 0, 0, 0}), "lift97_known_vector");
}

void test_inverse() {
  const uint32_t bands = 32;
  const std::vector<uint16_t> s = scene(8, bands, kStripeLines);
  Volume v(kStripeLines, int(bands), kStripPixels);
  for (size_t i = 0; i < s.size(); i++) v.data[i] = int64_t(s[i]) - kSampleOffset;

  Volume exact = v;
  transform_all(exact);
  inverse_all(exact);
  check(exact.data == v.data, "inverse53_exact");

  RealVolume real(v.lines, v.bands, v.pixels);
  for (size_t i = 0; i < v.data.size(); i++) real.data[i] = double(v.data[i]);
  transform_all_real(real);
  inverse_all_real(real);
  double error = 0;
  for (size_t i = 0; i < v.data.size(); i++) error = std::max(error, std::fabs(real.data[i] - double(v.data[i])));
  check(error < 1e-6, "inverse97_real", std::to_string(error));

  // the fixed-point transform undone in double precision, with either set of constants
  Volume fixed = v;
  transform_all(fixed, 1, kFilter97);
  for (const bool quantized : {false, true}) {
    RealVolume back(v.lines, v.bands, v.pixels);
    for (size_t i = 0; i < v.data.size(); i++) back.data[i] = double(fixed.data[i]);
    inverse_all_real(back, quantized);
    double worst = 0;
    double sum = 0;
    for (size_t i = 0; i < v.data.size(); i++) {
      const double e = std::fabs(back.data[i] - double(v.data[i]));
      worst = std::max(worst, e);
      sum += e;
    }
    std::printf("  fixed-point 9/7 undone with %s constants: mean error %.4f, largest %.4f\n",
                quantized ? "fixed-point" : "real", sum / double(v.data.size()), worst);
  }
}

// a random stripe through the C interface as the top-level testbench uses it: transform, cubes
// out and back in, inverse; then one coefficient off by one in each of several cubes
void test_stripe_round_trip() {
  const uint32_t bands = 48;
  const size_t count = size_t(kStripeLines) * bands * kStripPixels;
  Rng rng(53);
  std::vector<int32_t> shifted(count);
  for (auto &v : shifted) v = int32_t(rng.range(0, 16383)) - kSampleOffset;
  shifted[0] = -kSampleOffset;
  shifted[count - 1] = 16383 - kSampleOffset;

  std::vector<int32_t> mallat(count), rebuilt(count, INT32_MIN), restored(count);
  std::vector<std::vector<int32_t>> cubes(bands, std::vector<int32_t>(kCubeCoefs));
  check(lmj_transform_stripe(shifted.data(), bands, mallat.data()) == 0, "round_trip_transform");
  bool placed = true;
  for (uint32_t c = 0; c < bands; c++) {
    uint32_t clipped = 0;
    placed = placed && lmj_extract_cube(mallat.data(), bands, c, cubes[c].data(), &clipped) == 0 && !clipped;
    placed = placed && lmj_insert_cube(cubes[c].data(), bands, c, rebuilt.data()) == 0;
  }
  check(placed && rebuilt == mallat, "round_trip_cubes_cover_stripe");
  check(lmj_inverse_stripe(rebuilt.data(), bands, LMJ_FILTER_53, restored.data()) == 0 && restored == shifted,
        "round_trip_samples");
  check(lmj_insert_cube(cubes[0].data(), bands, bands, rebuilt.data()) == -1, "round_trip_insert_refused");

  // level-3 LLL, a level-2 subband and the last level-1 subband, in cubes of every segment
  const int places[][2] = {{0, 0}, {17, 300}, {30, 2048 + 6 * 2048 + 100}, {47, kCubeCoefs - 1}, {33, 5000}};
  for (const auto &place : places) {
    std::vector<int32_t> corrupted = cubes[place[0]];
    corrupted[place[1]] += rng.next() & 1 ? 1 : -1;
    std::vector<int32_t> damaged = rebuilt;
    lmj_insert_cube(corrupted.data(), bands, uint32_t(place[0]), damaged.data());
    lmj_inverse_stripe(damaged.data(), bands, LMJ_FILTER_53, restored.data());
    size_t first = count;
    size_t differing = 0;
    for (size_t i = 0; i < count; i++) {
      if (restored[i] == shifted[i]) continue;
      if (first == count) first = i;
      differing++;
    }
    const std::string name = "round_trip_corruption_cube" + std::to_string(place[0]) + "_coef" +
                             std::to_string(place[1]);
    check(differing != 0, name);
    if (differing != 0)
      std::printf("  cube %d coefficient %d off by one: %zu samples differ, first at line %zu band %zu pixel %zu\n",
                  place[0], place[1], differing, first / (size_t(bands) * kStripPixels),
                  first / kStripPixels % bands, first % kStripPixels);
  }
}

void test_transform() {
  for (int level = 1; level <= 3; level++) {
    const int bands = 32;
    Rng rng(500 + level);
    Volume v(kStripeLines >> (level - 1), bands >> (level - 1), kStripPixels >> (level - 1));
    for (auto &value : v.data) value = rng.range(-(8192 << (level - 1)), (8191 << (level - 1)));
    const std::string in = work_dir() + "/dwt_in.txt";
    const std::string out = work_dir() + "/dwt_out.txt";
    write_volume(in, v);
    for (const char *stage : {"level", "all"}) {
      const std::string cmd = "python3 " + model_dir() + "/dwt_ref.py --bands " + std::to_string(bands) +
                              " --level " + std::to_string(level) + " --stage " + stage + " --in " + in +
                              " --out " + out;
      Volume expected;
      const bool ran = std::system(cmd.c_str()) == 0 && read_volume(out, expected);
      Volume got = v;
      if (std::string(stage) == "level")
        transform_level(got, level);
      else
        transform_all(got, level);
      check(ran && expected.data == got.data, std::string("transform_vs_dwt_ref_") + stage + "_" + std::to_string(level));
    }
  }
}

// coder invariants

bool is_prefix(const std::vector<Decision> &part, const std::vector<Decision> &whole) {
  if (part.size() > whole.size()) return false;
  return std::equal(part.begin(), part.end(), whole.begin());
}

uint64_t closed_form_distortion(const std::vector<int32_t> &c) {
  const Tree &tr = tree();
  uint64_t sum = 0;
  for (int i = 0; i < kCubeCoefs; i++) {
    const uint32_t m = uint32_t(std::abs(c[i]));
    const int t = tr.leaf_subband[tr.layout_pixel[i] / 4];
    for (int n = 0; n < 19; n++)
      if ((m >> n) & 1) sum += uint64_t(lmj_tables::kSubbandWeight[t]) * 2 * (uint64_t(1) << (2 * n));
  }
  return sum;
}

void check_hull(const CubeResult &r, const std::string &name) {
  const auto &h = r.hull;
  bool ok = !h.empty() && h[0].length == 0 && h[0].distortion == 0 && h[0].passes == 0;
  for (size_t i = 1; i < h.size(); i++) {
    ok = ok && h[i].length > h[i - 1].length && h[i].distortion > h[i - 1].distortion;
    if (i + 1 < h.size()) {
      // slopes strictly fall along the hull
      const long double s1 = (long double)(h[i].distortion - h[i - 1].distortion) / (h[i].length - h[i - 1].length);
      const long double s2 = (long double)(h[i + 1].distortion - h[i].distortion) / (h[i + 1].length - h[i].length);
      ok = ok && s2 < s1;
    }
  }
  // no recorded point lies above the hull
  for (const HullPoint &p : r.points) {
    for (size_t i = 1; i < h.size(); i++)
      if (p.length >= h[i - 1].length && p.length <= h[i].length) {
        const long double y = h[i - 1].distortion + (long double)(h[i].distortion - h[i - 1].distortion) *
                                                        (p.length - h[i - 1].length) / (h[i].length - h[i - 1].length);
        ok = ok && (long double)p.distortion <= y * (1 + 1e-12L) + 1;
      }
  }
  check(ok && h.size() <= size_t(kMaxHullPoints), name + "_hull");
  check(r.hull_record.size() == 16 + 16 * h.size() && r.hull_record[0] == 0x55 && r.hull_record[3] == 0x4C &&
            r.hull_record[4] == h.size() && r.hull_record[6] == r.passes,
        name + "_hull_record");
}

void check_lossless(const std::vector<int32_t> &c, const std::string &name, bool prefixes) {
  CubeParams p;
  const CubeResult r = encode_cube(c, p);
  check(r.finished && !r.slot_overflow, name + "_finished");
  check(r.passes == uint32_t(2 * r.top), name + "_pass_count");
  check(r.stream_bytes <= 407509, name + "_lossless_bound", std::to_string(r.stream_bytes));
  check(r.emitted.size() == r.stream_bytes, name + "_flush_is_recorded_length");

  // lsp: every nonzero pixel exactly once
  std::set<uint32_t> seen(r.lsp.begin(), r.lsp.end());
  size_t nonzero = 0;
  for (int32_t v : c) nonzero += v != 0;
  bool lsp_ok = seen.size() == r.lsp.size() && r.lsp.size() == nonzero;
  for (uint32_t a : r.lsp) lsp_ok = lsp_ok && c[tree().pixel_layout[a]] != 0;
  check(lsp_ok, name + "_lsp");

  const DecodeResult d = decode_prefix(r.emitted.data(), r.stream_bytes, r.top, r.passes);
  check(d.coefs == c, name + "_lossless_decode");
  check(is_prefix(d.decisions, r.decisions) && d.decisions.size() + 1 >= r.decisions.size(), name + "_decisions");
  check(r.points.back().distortion == closed_form_distortion(c), name + "_distortion_total");
  check_hull(r, name);

  if (!prefixes) return;
  bool prefix_ok = true;
  bool monotone = true;
  uint64_t last = UINT64_MAX;
  const size_t step = std::max<size_t>(1, r.stream_bytes / 150);
  for (size_t length = 0; length <= r.stream_bytes; length += (length < 40 ? 1 : step)) {
    const DecodeResult part = decode_prefix(r.emitted.data(), length, r.top, r.passes);
    prefix_ok = prefix_ok && is_prefix(part.decisions, r.decisions);
    const uint64_t e = distortion_of(c, part.coefs);
    monotone = monotone && e <= last;
    last = e;
  }
  check(prefix_ok, name + "_prefixes_decode_to_prefixes");
  check(monotone, name + "_error_never_rises");

  // a recorded length settles every decision of its passes
  bool points_ok = true;
  for (const HullPoint &pt : r.points) {
    if (!pt.passes) continue;
    const DecodeResult part = decode_prefix(r.emitted.data(), pt.length, r.top, pt.passes);
    points_ok = points_ok && part.passes == pt.passes;
  }
  check(points_ok, name + "_recorded_lengths_settle");
}

void test_coder() {
  check_lossless(random_cube(1, 14), "random14", true);
  check_lossless(random_cube(2, 4), "random4", true);
  check_lossless(sparse_cube(3), "sparse", true);
  check_lossless(scene_cube(4, 5), "scene", true);
  check_lossless(scene_cube(9, 0), "scene_lll", false);
  check_lossless(random_cube(5, 19), "random19", false);

  // all-zero cube
  {
    const CubeResult r = encode_cube(std::vector<int32_t>(kCubeCoefs, 0), CubeParams{});
    check(r.top == 0 && r.stream_bytes == 0 && r.passes == 0 && r.hull.size() == 1 &&
              r.hull_record.size() == 32 && r.finished,
          "zero_cube");
  }

  // one hot pixel in the finest subband
  {
    std::vector<int32_t> c(kCubeCoefs, 0);
    c[kCubeCoefs - 1] = -1000;
    check_lossless(c, "hot_pixel", true);
    const CubeResult r = encode_cube(c, CubeParams{});
    check(r.top == 10, "hot_pixel_top");
  }

  // noisy cube: bound on the lossless stream
  {
    std::vector<int32_t> c(kCubeCoefs);
    Rng rng(77);
    for (auto &v : c) v = int32_t(rng.range(-int64_t(kMagnitudeMax), kMagnitudeMax));
    const CubeResult r = encode_cube(c, CubeParams{});
    check(r.stream_bytes <= 407509 && r.stream_bytes > 16384 * 18 / 8, "noisy_lossless_bound",
          std::to_string(r.stream_bytes));
    const DecodeResult d = decode_prefix(r.emitted.data(), r.stream_bytes, r.top, r.passes);
    check(d.coefs == c, "noisy_lossless_decode");
  }

  // truncation inside the flush of the last pass
  {
    const std::vector<int32_t> c = random_cube(21, 9);
    const CubeResult r = encode_cube(c, CubeParams{});
    bool ok = true;
    for (size_t cut = r.stream_bytes >= 3 ? r.stream_bytes - 3 : 0; cut <= r.stream_bytes; cut++) {
      const DecodeResult d = decode_prefix(r.emitted.data(), cut, r.top, r.passes);
      ok = ok && is_prefix(d.decisions, r.decisions);
    }
    check(ok, "truncation_in_flush");
    check(r.flush_start < r.emitted.size() && r.emitted.size() - r.flush_start <= 8, "flush_bytes_after_start");
  }

  // slot too small for the cube
  {
    const std::vector<int32_t> c = random_cube(31, 14);
    CubeParams p;
    p.slot_bytes = 4096;
    const CubeResult r = encode_cube(c, p);
    const uint32_t capacity = 4096 - 1024;
    check(r.slot_overflow && (r.flags & 1) && !r.finished, "small_slot_flagged");
    check(r.stream_bytes <= capacity && r.stream_bytes > 0, "small_slot_length", std::to_string(r.stream_bytes));
    const DecodeResult d = decode_prefix(r.emitted.data(), r.stream_bytes, r.top, r.passes);
    check(d.passes == r.passes && is_prefix(d.decisions, r.decisions), "small_slot_decode");
    const CubeResult full = encode_cube(c, CubeParams{});
    check(std::equal(r.emitted.begin(), r.emitted.begin() + r.stream_bytes, full.emitted.begin()),
          "small_slot_prefix_of_full");
    check_hull(r, "small_slot");
  }

  // fixed rate stops at the first pass end at or past the cap
  {
    const std::vector<int32_t> c = scene_cube(6, 3);
    CubeParams p;
    p.mode = kFixedRate;
    p.cap_bytes = 900;
    const CubeResult r = encode_cube(c, p);
    const auto &pts = r.points;
    check(pts.back().length >= 900 && pts[pts.size() - 2].length < 900 && !r.finished, "fixed_rate_cap");
    p.cap_bytes = 0;
    check(encode_cube(c, p).passes == 1, "fixed_rate_zero_cap");
  }

  // fixed quality codes planes down to the quality plane
  {
    const std::vector<int32_t> c = random_cube(41, 12);
    CubeParams p;
    p.mode = kFixedQuality;
    p.quality_plane = 5;
    const CubeResult r = encode_cube(c, p);
    check(r.finished && r.passes == uint32_t(2 * (r.top - 5)), "fixed_quality_passes");
    const DecodeResult d = decode_prefix(r.emitted.data(), r.stream_bytes, r.top, r.passes);
    bool ok = true;
    for (int i = 0; i < kCubeCoefs; i++) {
      const int32_t m = std::abs(c[i]) & ~31;
      ok = ok && d.coefs[i] == (c[i] < 0 ? -m : m);
    }
    check(ok, "fixed_quality_reconstruction");
    p.quality_plane = 20;
    const CubeResult none = encode_cube(c, p);
    check(none.passes == 0 && none.stream_bytes == 0 && none.finished, "fixed_quality_above_top");
  }

  // the load error flag reaches the record, saturation stays out of it
  {
    CubeParams p;
    p.load_error = true;
    p.saturated = true;
    const CubeResult r = encode_cube(sparse_cube(8), p);
    check(r.hull_record[7] == 2, "record_flags");
  }
}

// hull reduction on a hand-made set of points
void test_hull_rule() {
  std::vector<HullPoint> pts = {{0, 0, 0}, {10, 1, 100}, {20, 2, 150}, {20, 3, 190}, {30, 4, 190}, {40, 5, 260}};
  // (20,150) is replaced by (20,190), (30,190) is dropped, then (20,190) stays since 9 > 7
  const std::vector<HullPoint> h = convex_hull(pts);
  check(h.size() == 4 && h[1].length == 10 && h[2].length == 20 && h[2].distortion == 190 && h[3].length == 40,
        "hull_rule_example");
  std::vector<HullPoint> line = {{0, 0, 0}, {10, 1, 100}, {20, 2, 200}, {30, 3, 300}};
  const std::vector<HullPoint> h2 = convex_hull(line);
  check(h2.size() == 2 && h2[1].length == 30, "hull_collinear");
}

// packets and jobs

uint32_t get32(const uint8_t *p) { return p[0] | p[1] << 8 | p[2] << 16 | uint32_t(p[3]) << 24; }

void test_crc() {
  const char *text = "123456789";
  check(crc32(reinterpret_cast<const uint8_t *>(text), 9) == 0xCBF43926u, "crc_check_value");
}

void test_job(uint32_t mode, uint32_t budget, const std::string &name, Filter filter = kFilter53) {
  JobParams job;
  job.bands = 16;
  job.filter = filter;
  job.mode = mode;
  job.budget = budget;
  job.cube_cap = 6;
  job.quality_plane = 3;
  job.job_id = 5;
  const uint32_t stripes = 2;
  std::vector<uint16_t> samples = scene(12, job.bands, kStripeLines * stripes);
  const JobOutput out = run_job(samples, stripes, job);
  const bool over_budget = mode == kFixedRate && budget < 48 * job.bands;
  check(out.descriptors.size() == 16 * job.bands * stripes, name + "_descriptor_count");

  bool ok = true;
  bool decoded_ok = true;
  size_t at = 0;
  for (uint32_t n = 0; n < job.bands * stripes; n++) {
    const uint8_t *d = &out.descriptors[16 * n];
    const uint32_t length = get32(d + 4);
    ok = ok && get32(d) == at && d[8] == 5 && d[11] == n % job.bands && uint32_t(d[9] | d[10] << 8) == n / job.bands;
    ok = ok && d[12] == ((n % 16 == 15 ? 2 : 0) | (n == job.bands * stripes - 1 ? 4 : 0));
    const uint8_t *p = &out.ring[at];
    const uint32_t payload = get32(p + 20);
    const uint32_t padded = (payload + 15) & ~15u;
    ok = ok && get32(p) == kPacketMagic && length == 48 + padded && length % 16 == 0;
    ok = ok && get32(p + 32 + padded + 12) == crc32(p, 32 + padded + 12) && get32(p + 32 + padded + 4) == payload;
    if (mode == kFixedRate) ok = ok && payload <= get32(p + 24) && bool(p[28] & 16) == over_budget;
    if (over_budget) ok = ok && payload == 0;
    if (mode != kFixedRate) ok = ok && payload == get32(p + 24);

    // the payload decodes to the cube, exactly when lossless
    const Volume v = transform_stripe(samples, size_t(n / 16) * kStripeLines * 16 * kStripPixels, job);
    bool saturated = false;
    const std::vector<int32_t> cube = extract_cube(v, int(n % 16), saturated);
    const DecodeResult r = decode_prefix(p + 32, payload, p[13], p[14]);
    if (mode == kLossless) decoded_ok = decoded_ok && r.coefs == cube;
    if (mode != kLossless) decoded_ok = decoded_ok && distortion_of(cube, r.coefs) <= distortion_of(cube, std::vector<int32_t>(kCubeCoefs, 0));
    at += length;
  }
  check(ok && at == out.ring.size(), name + "_packets");
  check(decoded_ok, name + "_payload_decodes");
}

// header byte 28 of every packet of a job, in ring order
std::vector<uint8_t> header_flags(const JobOutput &out) {
  std::vector<uint8_t> flags;
  for (size_t n = 0; n < out.descriptors.size() / 16; n++) flags.push_back(out.ring[get32(&out.descriptors[16 * n]) + 28]);
  return flags;
}

// same packets apart from the flags byte and the CRC over it
bool same_apart_from_flags(const JobOutput &a, const JobOutput &b) {
  if (a.ring.size() != b.ring.size() || a.descriptors != b.descriptors) return false;
  for (size_t n = 0; n < a.descriptors.size() / 16; n++) {
    const uint32_t at = get32(&a.descriptors[16 * n]);
    const uint32_t length = get32(&a.descriptors[16 * n + 4]);
    for (uint32_t i = 0; i < length - 4; i++)
      if (i != 28 && a.ring[at + i] != b.ring[at + i]) return false;
    if (get32(&a.ring[at + length - 4]) != crc32(&a.ring[at], length - 4)) return false;
  }
  return true;
}

struct FaultCase {
  std::string name;
  uint32_t bands;
  LineFault fault;
  std::vector<uint32_t> fill_cubes;  // of the faulty stripe
  bool overlong;
};

void test_line_faults() {
  // cube c covers segment c / 16 and columns 32 (c % 16) to 32 (c % 16) + 31
  std::vector<uint32_t> cubes_9_to_15, cubes_16_to_31, cubes_16_to_47, all_32;
  for (uint32_t c = 9; c < 16; c++) cubes_9_to_15.push_back(c);
  for (uint32_t c = 16; c < 32; c++) cubes_16_to_31.push_back(c);
  for (uint32_t c = 16; c < 48; c++) cubes_16_to_47.push_back(c);
  for (uint32_t c = 0; c < 32; c++) all_32.push_back(c);
  const std::vector<FaultCase> cases = {
      // 300 samples of 512: pixels 300 to 511 filled, columns 9 to 15
      {"short", 16, {kFaultShort, 13, 5, 300}, cubes_9_to_15, false},
      // band 20 is in segment 1
      {"short_segment_1", 32, {kFaultShort, 13, 20, 300}, {25, 26, 27, 28, 29, 30, 31}, false},
      {"short_last_sample", 16, {kFaultShort, 0, 15, 511}, {15}, false},
      {"long", 16, {kFaultLong, 13, 5, 40}, {}, true},
      // band-lines 20 to 47 filled whole: segments 1 and 2, every column
      {"missing_bands", 48, {kFaultMissingBands, 13, 20, 40}, cubes_16_to_47, false},
      {"missing_last_band", 32, {kFaultMissingBands, 31, 31, 0}, cubes_16_to_31, false},
      {"extra_bands", 16, {kFaultExtraBands, 7, 0, 2}, {}, true},
      // from band 3 pixel 100 to the line end: segments 0 and 1, every column
      {"truncated", 32, {kFaultTruncated, 2, 3, 100}, all_32, false},
      // band 31 from pixel 480: segment 1, column 15 only
      {"truncated_last_column", 32, {kFaultTruncated, 2, 31, 480}, {31}, false},
      // band 25 from pixel 300, then band-lines 26 to 31 whole: segment 1, every column
      {"truncated_segment_1", 32, {kFaultTruncated, 30, 25, 300}, cubes_16_to_31, false},
  };

  for (const FaultCase &fc : cases) {
    for (uint32_t stripe = 0; stripe < 2; stripe++) {
      const std::string name = "fault_" + fc.name + "_stripe_" + std::to_string(stripe);
      JobParams job;
      job.bands = fc.bands;
      job.mode = kLossless;
      job.job_id = 3;
      LineFault fault = fc.fault;
      fault.line += stripe * kStripeLines;
      const std::vector<uint16_t> sent = scene(40 + fc.bands, fc.bands, 2 * kStripeLines);

      // what ingest makes of the line, written out from the fault table
      std::vector<uint16_t> repaired = sent;
      const uint32_t line_end = fc.bands * kStripPixels;
      uint32_t first = line_end;
      if (fault.kind == kFaultShort) first = fault.band * kStripPixels + fault.length;
      if (fault.kind == kFaultMissingBands) first = fault.band * kStripPixels;
      if (fault.kind == kFaultTruncated) first = fault.band * kStripPixels + fault.length;
      const uint32_t last = fault.kind == kFaultShort ? (fault.band + 1) * kStripPixels : line_end;
      for (uint32_t position = first; position < last; position++)
        repaired[size_t(fault.line) * line_end + position] = 8192;

      const JobOutput faulty = run_job(sent, 2, job, {fault});
      const JobOutput clean = run_job(repaired, 2, job);
      check(same_apart_from_flags(faulty, clean), name + "_packets");

      const std::vector<uint8_t> flags = header_flags(faulty);
      bool ok = flags.size() == 2 * fc.bands;
      for (uint32_t n = 0; ok && n < flags.size(); n++) {
        const bool own = n / fc.bands == stripe;
        const uint32_t c = n % fc.bands;
        const bool fill = own && std::count(fc.fill_cubes.begin(), fc.fill_cubes.end(), c);
        const uint32_t want = (fill ? 1u : 0u) | (own && fc.overlong ? 2u : 0u);
        ok = (flags[n] & 3u) == want && (header_flags(clean)[n] & 3u) == 0;
      }
      check(ok, name + "_flags");
    }
  }

  // two faults in one stripe add up
  JobParams job;
  job.bands = 16;
  const std::vector<uint16_t> sent = scene(5, 16, kStripeLines);
  const JobOutput both = run_job(sent, 1, job, {{kFaultShort, 4, 2, 64}, {kFaultLong, 9, 0, 1}});
  const std::vector<uint8_t> flags = header_flags(both);
  bool ok = true;
  for (uint32_t c = 0; c < 16; c++) ok = ok && flags[c] == (c >= 2 ? 3u : 2u);
  check(ok, "fault_short_and_long");

  // repair_lines on its own: masks of a short band-line
  std::vector<uint16_t> samples(size_t(kStripeLines) * 32 * kStripPixels, 100);
  const std::vector<StripeFlags> record = repair_lines(samples, 1, 32, {{kFaultShort, 1, 17, 33}});
  check(record[0].fill && record[0].fill_segments == 0x0002 && record[0].fill_columns == 0xFFFE &&
            !record[0].overlong && !record[0].extra_bands,
        "fault_record_masks");
  check(std::count(samples.begin(), samples.end(), 8192) == 512 - 33, "fault_filled_count");

  // bad faults are refused
  const uint32_t lines = kStripeLines;
  check(!fault_valid({kFaultShort, 0, 0, 0}, 16, lines) && !fault_valid({kFaultShort, 0, 0, 512}, 16, lines) &&
            !fault_valid({kFaultShort, 0, 16, 10}, 16, lines) && !fault_valid({kFaultShort, 32, 0, 10}, 16, lines) &&
            !fault_valid({kFaultMissingBands, 0, 0, 0}, 16, lines) &&
            !fault_valid({kFaultMissingBands, 0, 16, 0}, 16, lines) &&
            !fault_valid({kFaultTruncated, 0, 0, 0}, 16, lines) && !fault_valid({kFaultExtraBands, 0, 0, 0}, 16, lines) &&
            !fault_valid({kFaultLong, 0, 0, 0}, 16, lines) && !fault_valid({0, 0, 0, 1}, 16, lines) &&
            !fault_valid({6, 0, 0, 1}, 16, lines),
        "fault_refused");
}

// bad-pixel replacement

// a ramp in every band-line, with the sensor's hot value at every bad element
constexpr uint16_t kHotValue = 16383;

uint16_t ramp(uint32_t line, uint32_t band, uint32_t pixel) { return uint16_t(2000 + 11 * pixel + 7 * band + 3 * line); }

std::vector<uint16_t> ramp_scene(uint32_t bands, const PixelMap &map) {
  std::vector<uint16_t> samples(size_t(kStripeLines) * bands * kStripPixels);
  for (uint32_t y = 0; y < uint32_t(kStripeLines); y++)
    for (uint32_t b = 0; b < bands; b++)
      for (uint32_t x = 0; x < uint32_t(kStripPixels); x++)
        samples[(size_t(y) * bands + b) * kStripPixels + x] = element_bad(map, b, x) ? kHotValue : ramp(y, b, x);
  return samples;
}

void mark_bad(PixelMap &map, uint32_t band, uint32_t first, uint32_t last) {
  for (uint32_t p = first; p <= last; p++) map[band * 16 + p / 32] |= 1u << (p % 32);
}

struct Expect {
  uint32_t line;
  uint32_t band;
  uint32_t pixel;
  uint16_t value;
};

void check_values(const std::vector<uint16_t> &stored, uint32_t bands, const std::vector<Expect> &expected,
                  const std::string &name) {
  for (const Expect &e : expected) {
    const uint16_t seen = stored[(size_t(e.line) * bands + e.band) * kStripPixels + e.pixel];
    check(seen == e.value, name + "_line_" + std::to_string(e.line) + "_band_" + std::to_string(e.band) + "_pixel_" +
                               std::to_string(e.pixel),
          "stored " + std::to_string(seen) + ", expected " + std::to_string(e.value));
  }
}

// positions that differ from the sensor's samples
size_t changed(const std::vector<uint16_t> &stored, const std::vector<uint16_t> &sent) {
  size_t count = 0;
  for (size_t i = 0; i < stored.size(); i++) count += stored[i] != sent[i];
  return count;
}

void test_bad_pixels() {
  const uint32_t bands = 16;
  JobParams job;
  job.bands = bands;
  job.mode = kLossless;
  job.job_id = 5;

  // element addressing
  PixelMap layout(kMapWords, 0);
  layout[16 * 3 + 2] = 1u << 5;
  check(element_bad(layout, 3, 69) && !element_bad(layout, 3, 68) && !element_bad(layout, 2, 69) &&
            !element_bad(PixelMap(), 3, 69),
        "badpix_element_bit");

  // edges, runs and a word boundary, every line alike
  PixelMap map(kMapWords, 0);
  mark_bad(map, 0, 0, 0);
  mark_bad(map, 1, 1, 1);
  mark_bad(map, 2, 510, 510);
  mark_bad(map, 3, 511, 511);
  mark_bad(map, 4, 0, 1);
  mark_bad(map, 5, 100, 108);
  mark_bad(map, 6, 30, 33);
  mark_bad(map, 6, 200, 201);
  const std::vector<uint16_t> sent = ramp_scene(bands, map);
  std::vector<uint16_t> stored = sent;
  IngestCounts counts;
  std::vector<StripeFlags> flags = ingest(stored, 1, bands, {}, map, &counts);
  check_values(stored, bands,
               {{3, 0, 0, 2020},
                {3, 1, 1, 2027},
                {20, 1, 1, 2078},
                {3, 2, 510, 7633},
                {3, 3, 511, 7640},
                {3, 4, 0, 2059},
                {3, 4, 1, 2059},
                {3, 5, 100, 3133},
                {3, 5, 103, 3133},
                {3, 5, 104, 8192},
                {3, 5, 105, 3243},
                {3, 5, 108, 3243},
                {3, 6, 30, 2397},
                {3, 6, 33, 2397},
                {3, 6, 200, 4256},
                {3, 6, 201, 4256},
                {3, 5, 99, 3133},
                {3, 5, 109, 3243}},
               "badpix_edges");
  // 20 replaced and one without a neighbour in every line
  check(counts.replaced == 32 * 20 && counts.filled == 32, "badpix_edges_counts",
        std::to_string(counts.replaced) + " replaced, " + std::to_string(counts.filled) + " filled");
  check(changed(stored, sent) == 32 * 21, "badpix_edges_only_bad_elements");
  // pixel 104 is in column 3 of segment 0
  check(flags[0].fill && flags[0].fill_segments == 0x0001 && flags[0].fill_columns == 0x0008, "badpix_edges_fill_masks");

  // the job codes what ingest stores, and only cube 3 carries the fill flag
  const JobOutput with_map = run_job(sent, 1, job, {}, map);
  const JobOutput from_stored = run_job(stored, 1, job);
  check(same_apart_from_flags(with_map, from_stored), "badpix_job_codes_replaced");
  const std::vector<uint8_t> header = header_flags(with_map);
  bool only_cube_3 = header.size() == bands;
  for (uint32_t c = 0; only_cube_3 && c < bands; c++) only_cube_3 = header[c] == (c == 3 ? 1u : 0u);
  check(only_cube_3, "badpix_job_fill_flag_cube_3");
  check(run_job(sent, 1, job).ring == run_job(sent, 1, job, {}, PixelMap()).ring &&
            run_job(sent, 1, job).ring == run_job(sent, 1, job, {}, PixelMap(kMapWords, 0)).ring,
        "badpix_job_without_map");

  // bad elements in and next to filled spans: a short band-line on lines 5 and 6, the idle
  // timeout on line 9 from band 10 pixel 100, band-lines 12 to 15 missing on line 12
  PixelMap near(kMapWords, 0);
  mark_bad(near, 7, 297, 299);
  mark_bad(near, 7, 305, 305);
  mark_bad(near, 8, 400, 404);
  mark_bad(near, 10, 98, 99);
  mark_bad(near, 10, 102, 103);
  mark_bad(near, 13, 0, 0);
  const std::vector<LineFault> faults = {{kFaultShort, 5, 7, 300},
                                         {kFaultShort, 6, 8, 405},
                                         {kFaultTruncated, 9, 10, 100},
                                         {kFaultMissingBands, 12, 12, 0}};
  const std::vector<uint16_t> near_sent = ramp_scene(bands, near);
  std::vector<uint16_t> near_stored = near_sent;
  IngestCounts near_counts;
  ingest(near_stored, 1, bands, faults, near, &near_counts);
  check_values(near_stored, bands,
               {{5, 7, 297, 5320},
                {5, 7, 299, 5320},
                {5, 7, 305, 8192},
                {3, 7, 297, 5336},
                {3, 7, 299, 5336},
                {3, 7, 305, 5413},
                {6, 8, 400, 6463},
                {6, 8, 403, 6463},
                {6, 8, 404, 8192},
                {3, 8, 400, 6454},
                {3, 8, 401, 6487},
                {3, 8, 403, 6487},
                {3, 8, 404, 6520},
                {9, 10, 98, 3164},
                {9, 10, 99, 3164},
                {9, 10, 102, 8192},
                {9, 10, 103, 8192},
                {3, 10, 98, 3162},
                {3, 10, 103, 3206},
                {12, 13, 0, 8192},
                {3, 13, 0, 2111}},
               "badpix_near_fill");
  // 14 replaced in a clean line, 13 on lines 5, 6 and 12, 11 on line 9; the faults fill 5,339
  // positions and pixel 404 of line 6 has no good neighbour
  check(near_counts.replaced == 28 * 14 + 13 + 13 + 11 + 13 && near_counts.filled == 212 + 107 + 2972 + 2048 + 1,
        "badpix_near_fill_counts",
        std::to_string(near_counts.replaced) + " replaced, " + std::to_string(near_counts.filled) + " filled");

  // a whole bad band-line is filled in every line and flags every cube
  PixelMap whole(kMapWords, 0);
  mark_bad(whole, 9, 0, 511);
  const std::vector<uint16_t> whole_sent = ramp_scene(bands, whole);
  std::vector<uint16_t> whole_stored = whole_sent;
  IngestCounts whole_counts;
  const std::vector<StripeFlags> whole_flags = ingest(whole_stored, 1, bands, {}, whole, &whole_counts);
  bool band_filled = true;
  for (uint32_t y = 0; y < uint32_t(kStripeLines); y++)
    for (uint32_t x = 0; x < uint32_t(kStripPixels); x++)
      band_filled = band_filled && whole_stored[(size_t(y) * bands + 9) * kStripPixels + x] == 8192;
  check(band_filled && changed(whole_stored, whole_sent) == 32 * 512, "badpix_whole_band_line");
  check(whole_counts.replaced == 0 && whole_counts.filled == 32 * 512, "badpix_whole_band_line_counts");
  check(whole_flags[0].fill_segments == 0x0001 && whole_flags[0].fill_columns == 0xFFFF,
        "badpix_whole_band_line_masks");

  // the C interface gives the same
  std::vector<lmj_line_fault_t> c_faults;
  for (const LineFault &f : faults) c_faults.push_back({f.kind, f.line, f.band, f.length});
  std::vector<uint16_t> c_stored(near_sent.size());
  lmj_ingest_counts_t c_counts{};
  check(lmj_ingest(near_sent.data(), 1, bands, c_faults.data(), uint32_t(c_faults.size()), near.data(), c_stored.data(),
                   &c_counts) == 0 &&
            c_stored == near_stored && c_counts.replaced == near_counts.replaced && c_counts.filled == near_counts.filled,
        "badpix_api_ingest");
  lmj_job_params_t params{};
  params.bands = bands;
  params.mode = LMJ_MODE_LOSSLESS;
  params.job_id = 5;
  params.slot_bytes = 409600;
  params.engine_id = kEngineId;
  uint32_t ring_bytes = 0, descriptor_count = 0;
  lmj_run_job_map(sent.data(), 1, &params, nullptr, 0, map.data(), nullptr, 0, &ring_bytes, nullptr, 0,
                  &descriptor_count, nullptr);
  std::vector<uint8_t> ring(ring_bytes), descriptors(16 * size_t(descriptor_count));
  lmj_ingest_counts_t job_counts{};
  const int status = lmj_run_job_map(sent.data(), 1, &params, nullptr, 0, map.data(), ring.data(), ring_bytes,
                                     &ring_bytes, descriptors.data(), descriptor_count, &descriptor_count, &job_counts);
  check(status == 0 && ring == with_map.ring && descriptors == with_map.descriptors && job_counts.replaced == 32 * 20 &&
            job_counts.filled == 32,
        "badpix_api_run_job_map");
}

void test_quantized_log() {
  check(quantized_log2(1) == 0 && quantized_log2(2) == 8 && quantized_log2(3) == 12 && quantized_log2(12) == 28 &&
            quantized_log2(1000) == 79 && quantized_log2(0xFFFFFFFFu) == 255 && quantized_log2(~uint64_t(0)) == 511,
        "alloc_quantized_log");
}

std::vector<HullPoint> hull_of(const std::vector<std::pair<uint32_t, uint64_t>> &points) {
  std::vector<HullPoint> hull;
  for (const auto &p : points) hull.push_back(HullPoint{p.first, 0, p.second});
  return hull;
}

void test_allocation_by_hand() {
  // cube 0: segments (100, 6400) and (200, 1600) give bins 100 - 52 + 256 = 304 and 84 - 60 + 256 = 280,
  // then a tail to S = 350 in bin 0
  // cube 1: (50, 400) and (40, 100) give bins 68 - 44 + 256 = 280 and 52 - 42 + 256 = 266, no tail
  const CutPoints cube0 = cut_points(hull_of({{0, 0}, {100, 6400}, {300, 8000}}), 350);
  const CutPoints cube1 = cut_points(hull_of({{0, 0}, {50, 400}, {90, 500}}), 90);
  check(cube0.bins == std::vector<int>({kEveryBin, 304, 280, 0}) &&
            cube0.lengths == std::vector<uint32_t>({0, 100, 300, 350}),
        "alloc_points_tail");
  check(cube1.bins == std::vector<int>({kEveryBin, 280, 266}) && cube1.lengths == std::vector<uint32_t>({0, 50, 90}),
        "alloc_points");

  // a steeper later segment keeps the earlier bin: (100, 400) is 272, (100, 99600) would be 336
  const CutPoints rising = cut_points(hull_of({{0, 0}, {100, 400}, {200, 100000}}), 200);
  check(rising.bins == std::vector<int>({kEveryBin, 272, 272}), "alloc_running_minimum");

  // histogram: padded steps 112 (304), 192 + 64 (280), 32 (266), 48 (0)
  // C(k) is 448 for k = 0, 400 up to 266, 368 up to 280, 112 up to 304, then 0
  struct Want {
    uint32_t budget;
    uint32_t threshold;
    uint64_t leftover;
    std::vector<uint32_t> payload;
    uint64_t written;
    bool over;
  };
  const std::vector<Want> wants = {
      {544, 0, 0, {350, 90}, 544, false},           // everything fits exactly
      {600, 0, 56, {350, 90}, 544, false},          // room to spare
      {516, 1, 20, {320, 90}, 512, false},          // tail of cube 0 cut at 304 + 16
      {296, 281, 88, {192, 0}, 288, false},         // 112 + 80 of 88, 8 left for cube 1
      {248, 281, 40, {144, 0}, 240, false},         // 112 + 32
      {96, 305, 0, {0, 0}, 96, false},              // headers only
      {95, 768, 0, {0, 0}, 96, true},               // over budget
  };
  for (const Want &w : wants) {
    const RateAllocation a = allocate_stripe({cube0, cube1}, w.budget);
    const std::string name = "alloc_budget_" + std::to_string(w.budget);
    check(a.histogram[304] == 112 && a.histogram[280] == 256 && a.histogram[266] == 32 && a.histogram[0] == 48,
          name + "_histogram");
    check(a.threshold == w.threshold && a.leftover == w.leftover && a.payload == w.payload && a.written == w.written &&
              a.over_budget == w.over,
          name, "T " + std::to_string(a.threshold) + " R " + std::to_string(a.leftover) + " p " +
                    std::to_string(a.payload[0]) + " " + std::to_string(a.payload[1]));
  }

  // a cube with no stream takes nothing: C(k) is 64 up to 280, so T = 281 and R = 40
  const CutPoints empty = cut_points(hull_of({{0, 0}}), 0);
  const RateAllocation a = allocate_stripe({empty, cube1}, 96 + 40);
  check(a.threshold == 281 && a.payload == std::vector<uint32_t>({0, 32}) && a.written == 96 + 32, "alloc_empty_cube");
}

// fixed-rate stripes over the synthetic scenes against the allocation invariants
void test_allocation_jobs() {
  struct Run {
    uint32_t bands;
    uint32_t budget;
    uint32_t cube_cap;
    uint32_t seed;
    bool exceeds;  // the streams hold more than the budget
  };
  const std::vector<Run> runs = {
      {16, 2048 * 16 / 2, 16, 31, true},   // 0.5 bits per sample
      {16, 2048 * 16, 16, 32, true},       // 1 bit per sample
      {32, 2048 * 32 / 4, 16, 33, true},   // 0.25 bits per sample
      {16, 2048 * 16, 1, 34, false},       // cap of a quarter share
      {16, 16 * 48, 16, 35, true},         // headers only
      {16, 16 * 48 + 10, 16, 36, true},    // headers and 10 bytes
      {16, 16 * 48 - 1, 16, 37, true},     // over budget
  };
  for (const Run &run : runs) {
    JobParams job;
    job.bands = run.bands;
    job.mode = kFixedRate;
    job.budget = run.budget;
    job.cube_cap = run.cube_cap;
    const uint32_t stripes = 2;
    const std::vector<uint16_t> samples = scene(run.seed, run.bands, kStripeLines * stripes);
    const JobOutput out = run_job(samples, stripes, job);
    const std::string name = "alloc_job_" + std::to_string(run.bands) + "_" + std::to_string(run.budget);
    const bool over = run.budget < 48 * run.bands;

    bool ok = out.descriptors.size() == 16 * run.bands * stripes;
    bool decodes = true;
    for (uint32_t s = 0; ok && s < stripes; s++) {
      uint64_t written = 0;
      uint64_t content = 0;
      bool whole = true;
      for (uint32_t c = 0; c < run.bands; c++) {
        const uint8_t *d = &out.descriptors[16 * (s * run.bands + c)];
        const uint8_t *p = &out.ring[get32(d)];
        const uint32_t payload = get32(p + 20);
        const uint32_t stream = get32(p + 24);
        written += get32(d + 4);
        content += 48 + padded(stream);
        whole = whole && payload == stream;
        ok = ok && payload <= stream && bool(p[28] & 16) == over && (!over || payload == 0);
        const DecodeResult r = decode_prefix(p + 32, payload, p[13], p[14]);
        decodes = decodes && r.passes <= p[14];
      }
      ok = ok && (content > run.budget) == run.exceeds;
      if (over) {
        ok = ok && written == 48 * run.bands;
      } else if (content > run.budget) {
        // the specification's fill: at least G - 15 bytes and never more than G
        ok = ok && written <= run.budget && written + 15 >= run.budget;
        if (run.budget >= 500) ok = ok && written >= 0.97 * run.budget;
      } else {
        ok = ok && whole && written == content;
      }
      if (!ok)
        std::printf("  %s stripe %u: budget %u, content %llu, written %llu\n", name.c_str(), s, run.budget,
                    (unsigned long long)content, (unsigned long long)written);
    }
    check(ok, name);
    check(decodes, name + "_decodes");
  }
}

void test_jobs97() {
  test_job(kFixedRate, 16 * 4000, "job97_fixed_rate", kFilter97);
  test_job(kFixedRate, 16 * 40, "job97_under_headers", kFilter97);
  test_job(kFixedQuality, 0, "job97_fixed_quality", kFilter97);

  // lossless 9/7 is refused, as START refuses it
  JobParams job;
  job.filter = kFilter97;
  const std::vector<uint16_t> samples = scene(4, 16, kStripeLines);
  bool refused = false;
  try {
    run_job(samples, 1, job);
  } catch (const std::invalid_argument &) {
    refused = true;
  }
  check(refused, "job97_lossless_refused");

  // the fixed-point and the double-precision transform give nearly the same coefficients
  job.mode = kFixedRate;
  const Volume fixed = transform_stripe(samples, 0, job);
  job.real_transform = true;
  const Volume real = transform_stripe(samples, 0, job);
  int64_t worst = 0;
  for (size_t i = 0; i < fixed.data.size(); i++) worst = std::max(worst, std::abs(fixed.data[i] - real.data[i]));

  // within the NumPy reference's bound for this input, plus the output rounding of the double path
  Volume shifted(kStripeLines, 16, kStripPixels);
  for (size_t i = 0; i < shifted.data.size(); i++) shifted.data[i] = int64_t(samples[i]) - kSampleOffset;
  const std::string in = work_dir() + "/dwt97_scene.txt";
  write_volume(in, shifted);
  const std::string cmd = "python3 " + model_dir() + "/dwt_ref.py --filter 97 --bands 16 --stage all --tolerance --in " + in;
  double bound = -1;
  if (FILE *pipe = popen(cmd.c_str(), "r")) {
    if (std::fscanf(pipe, "%lf", &bound) != 1) bound = -1;
    if (pclose(pipe) != 0) bound = -1;
  }
  std::printf("  fixed-point against double-precision 9/7 coefficients: largest difference %lld, bound %.1f\n",
              (long long)worst, bound);
  check(bound > 0 && worst > 0 && double(worst) <= bound + 0.5, "job97_real_transform", std::to_string(worst));

  // 9/7 coefficients stay far below the 19-bit magnitude, so no cube saturates
  int64_t peak = 0;
  for (int64_t value : fixed.data) peak = std::max(peak, std::abs(value));
  check(peak < int64_t(kMagnitudeMax) / 2, "job97_magnitude", std::to_string(peak));
}

// what planes Q and above of a cube decode to: low bits cleared, sign kept where anything is left
std::vector<int32_t> planes_from(const std::vector<int32_t> &cube, int quality) {
  std::vector<int32_t> out(cube.size());
  for (size_t i = 0; i < cube.size(); i++) {
    const int32_t magnitude = (std::abs(cube[i]) >> quality) << quality;
    out[i] = cube[i] < 0 ? -magnitude : magnitude;
  }
  return out;
}

void test_fixed_quality() {
  const std::vector<std::pair<std::string, std::vector<int32_t>>> cubes = {
      {"scene", scene_cube(11, 5)}, {"random", random_cube(12, 12)}, {"sparse", sparse_cube(13)}};
  for (const auto &named : cubes) {
    const std::vector<int32_t> &cube = named.second;
    CubeParams lossless;
    const CubeResult whole = encode_cube(cube, lossless);
    const int top = whole.top;
    for (const int quality : {top + 4, top, top - 1, top / 2, 1, 0}) {
      const std::string name = "quality_" + named.first + "_" + std::to_string(quality);
      CubeParams params;
      params.mode = kFixedQuality;
      params.quality_plane = uint32_t(quality);
      const CubeResult r = encode_cube(cube, params);
      const uint32_t planes = uint32_t(std::max(0, top - quality));

      // coding ends after the refinement pass of the quality plane, or never starts
      check(r.finished && r.passes == 2 * planes && r.top == top, name + "_passes", std::to_string(r.passes));
      if (!planes) {
        check(r.stream_bytes == 0 && r.hull.size() == 1, name + "_empty");
        continue;
      }

      // the same pass ends as the lossless run, up to the last coded pass
      bool same = r.points.size() == 2 * planes + 1 && whole.points.size() > r.points.size() - 1;
      for (size_t i = 0; same && i < r.points.size(); i++)
        same = r.points[i].length == whole.points[i].length && r.points[i].distortion == whole.points[i].distortion;
      check(same, name + "_points");
      check(r.stream_bytes == r.points.back().length, name + "_stream_length");

      const DecodeResult d = decode_prefix(r.emitted.data(), r.stream_bytes, top, r.passes);
      check(d.passes == r.passes && d.coefs == planes_from(cube, quality), name + "_decodes");
      if (quality == 0) check(r.emitted == whole.emitted && d.coefs == cube, name + "_lossless");
    }
  }

  // whole jobs, 5/3 and 9/7, with the quality plane at the top, in the middle and at 0
  for (const Filter filter : {kFilter53, kFilter97}) {
    JobParams job;
    job.bands = 16;
    job.mode = kFixedQuality;
    job.filter = filter;
    const std::vector<uint16_t> samples = scene(14, job.bands, kStripeLines);
    const Volume v = transform_stripe(samples, 0, job);
    int top = 0;
    std::vector<std::vector<int32_t>> truth;
    for (uint32_t c = 0; c < job.bands; c++) {
      bool saturated = false;
      truth.push_back(extract_cube(v, int(c), saturated));
      top = std::max(top, encode_cube(truth.back(), CubeParams()).top);
    }
    for (const int quality : {top, top - 1, top / 2, 0}) {
      job.quality_plane = uint32_t(quality);
      const JobOutput out = run_job(samples, 1, job);
      bool ok = out.descriptors.size() == 16 * job.bands;
      for (uint32_t c = 0; ok && c < job.bands; c++) {
        const uint8_t *p = &out.ring[get32(&out.descriptors[16 * c])];
        const uint32_t payload = get32(p + 20);
        const int cube_top = p[13];
        ok = payload == get32(p + 24) && p[14] == 2 * std::max(0, cube_top - quality) && (p[12] & 3) == kFixedQuality &&
             ((p[12] >> 4) & 1) == filter;
        const DecodeResult d = decode_prefix(p + 32, payload, cube_top, p[14]);
        ok = ok && d.coefs == planes_from(truth[c], quality);
      }
      check(ok, "quality_job_" + std::string(filter == kFilter97 ? "97_" : "53_") + std::to_string(quality));
    }
  }
}

void test_api() {
  const std::vector<int32_t> c = scene_cube(3, 7);
  lmj_cube_params_t p{LMJ_MODE_LOSSLESS, 0xFFFFFFFFu, 0, 409600, 0, 0};
  std::vector<uint8_t> stream(409600), record(1024);
  lmj_cube_result_t r{};
  check(lmj_encode_cube(c.data(), &p, stream.data(), uint32_t(stream.size()), record.data(), &r) == 0, "api_encode");
  std::vector<uint8_t> layout(kCubeBytes);
  uint32_t saturated = 0;
  lmj_cube_to_layout(c.data(), layout.data(), &saturated);
  std::vector<uint8_t> stream2(409600), record2(1024);
  lmj_cube_result_t r2{};
  lmj_encode_cube_layout(layout.data(), &p, stream2.data(), uint32_t(stream2.size()), record2.data(), &r2);
  check(r.stream_bytes == r2.stream_bytes && stream == stream2 && record == record2, "api_layout_encode");
  std::vector<int32_t> back(kCubeCoefs);
  uint32_t decisions = 0, passes = 0;
  lmj_decode_prefix(stream.data(), r.stream_bytes, r.top_planes, r.passes, back.data(), &decisions, &passes);
  check(back == c && passes == r.passes, "api_decode");
  std::vector<uint8_t> leaf(kLeafWords * 10);
  std::vector<uint64_t> octree(kOctreeWords);
  uint8_t roots[22];
  uint32_t top = 0;
  lmj_cube_words(c.data(), leaf.data(), octree.data(), roots, &top);
  // leaf word of subband 15's first set: children are layout 2048, 2049, 2064, 2065
  const Tree &tr = tree();
  bool ok = top == r.top_planes;
  for (int w = 0; w < kLeafWords; w++)
    for (int k = 0; k < 4; k++) {
      uint32_t word = 0;
      for (int b = 0; b < 20; b++) {
        const int bit = 20 * k + b;
        word |= uint32_t((leaf[w * 10 + bit / 8] >> (bit % 8)) & 1) << b;
      }
      bool sat = false;
      ok = ok && word == to_store(c[tr.pixel_layout[4 * w + k]], sat);
    }
  check(ok && tr.pixel_layout[4 * 512 + 2] == 2048 + 16, "api_leaf_words");

  // whole job through the C interface against the C++ entry points
  const uint32_t bands = 16;
  std::vector<uint16_t> samples(size_t(kStripeLines) * bands * kStripPixels);
  check(lmj_scene(21, bands, kStripeLines, samples.data()) == 0 && samples == scene(21, bands, kStripeLines),
        "api_scene");
  std::vector<int32_t> shifted(samples.size()), mallat(samples.size()), cube(kCubeCoefs);
  for (size_t i = 0; i < samples.size(); i++) shifted[i] = int32_t(samples[i]) - kSampleOffset;
  lmj_transform_stripe(shifted.data(), bands, mallat.data());
  uint32_t clipped = 1;
  lmj_extract_cube(mallat.data(), bands, 3, cube.data(), &clipped);
  Volume v(kStripeLines, int(bands), kStripPixels);
  for (size_t i = 0; i < samples.size(); i++) v.data[i] = shifted[i];
  transform_all(v);
  bool saturated_cube = false;
  check(cube == extract_cube(v, 3, saturated_cube) && clipped == 0, "api_transform_and_extract");
  lmj_job_params_t job{bands, LMJ_MODE_FIXED_RATE, 0, 0, 4, bands * 3000, 9, 65536, 0x4C4D0001u, {}};
  std::vector<uint8_t> ring(1 << 20), descriptors(16 * 64);
  uint32_t ring_bytes = 0, descriptor_count = 0;
  const int status = lmj_run_job(samples.data(), 1, &job, ring.data(), uint32_t(ring.size()), &ring_bytes,
                                 descriptors.data(), 64, &descriptor_count);
  JobParams cpp;
  cpp.bands = bands;
  cpp.mode = kFixedRate;
  cpp.cube_cap = 4;
  cpp.budget = bands * 3000;
  cpp.job_id = 9;
  cpp.slot_bytes = 65536;
  const JobOutput out = run_job(samples, 1, cpp);
  check(status == 0 && descriptor_count == bands && ring_bytes == out.ring.size() &&
            std::equal(out.ring.begin(), out.ring.end(), ring.begin()) &&
            std::equal(out.descriptors.begin(), out.descriptors.end(), descriptors.begin()),
        "api_run_job");
  check(lmj_run_job(samples.data(), 1, &job, ring.data(), 16, &ring_bytes, descriptors.data(), 64,
                    &descriptor_count) == -2,
        "api_run_job_small_ring");

  // 9/7 through the C interface
  std::vector<int32_t> mallat97(samples.size()), restored(samples.size());
  check(lmj_transform_stripe_filter(shifted.data(), bands, LMJ_FILTER_97, mallat97.data()) == 0, "api_transform97");
  Volume v97(kStripeLines, int(bands), kStripPixels);
  for (size_t i = 0; i < samples.size(); i++) v97.data[i] = shifted[i];
  transform_all(v97, 1, kFilter97);
  check(std::equal(v97.data.begin(), v97.data.end(), mallat97.begin()), "api_transform97_matches");
  check(lmj_inverse_stripe(mallat.data(), bands, LMJ_FILTER_53, restored.data()) == 0 && restored == shifted,
        "api_inverse53");
  lmj_inverse_stripe(mallat97.data(), bands, LMJ_FILTER_97, restored.data());
  int32_t worst = 0;
  for (size_t i = 0; i < restored.size(); i++) worst = std::max(worst, std::abs(restored[i] - shifted[i]));
  check(worst <= 32, "api_inverse97", std::to_string(worst));
  check(lmj_transform_stripe_filter(shifted.data(), bands, 2, mallat97.data()) == -1 &&
            lmj_inverse_stripe(mallat97.data(), bands, 2, restored.data()) == -1,
        "api_filter_refused");

  lmj_job_params_t job97 = job;
  job97.filter = LMJ_FILTER_97;
  JobParams cpp97 = cpp;
  cpp97.filter = kFilter97;
  const JobOutput out97 = run_job(samples, 1, cpp97);
  check(lmj_run_job(samples.data(), 1, &job97, ring.data(), uint32_t(ring.size()), &ring_bytes, descriptors.data(), 64,
                    &descriptor_count) == 0 &&
            ring_bytes == out97.ring.size() && std::equal(out97.ring.begin(), out97.ring.end(), ring.begin()) &&
            out97.ring != out.ring,
        "api_run_job97");
  job97.mode = LMJ_MODE_LOSSLESS;
  check(lmj_run_job(samples.data(), 1, &job97, ring.data(), uint32_t(ring.size()), &ring_bytes, descriptors.data(), 64,
                    &descriptor_count) == -1,
        "api_run_job97_lossless_refused");

  // line faults through the C interface
  const lmj_line_fault_t faults[2] = {{LMJ_FAULT_SHORT, 13, 5, 300}, {LMJ_FAULT_EXTRA_BANDS, 20, 0, 1}};
  const int fault_status = lmj_run_job_faults(samples.data(), 1, &job, faults, 2, ring.data(), uint32_t(ring.size()),
                                              &ring_bytes, descriptors.data(), 64, &descriptor_count);
  const JobOutput faulty = run_job(samples, 1, cpp, {{kFaultShort, 13, 5, 300}, {kFaultExtraBands, 20, 0, 1}});
  check(fault_status == 0 && ring_bytes == faulty.ring.size() &&
            std::equal(faulty.ring.begin(), faulty.ring.end(), ring.begin()) &&
            std::equal(faulty.descriptors.begin(), faulty.descriptors.end(), descriptors.begin()),
        "api_run_job_faults");
  // the allocation from hull records matches the job's payloads
  std::vector<uint8_t> records(size_t(bands) * LMJ_HULL_RECORD_BYTES, 0);
  std::vector<CutPoints> points;
  const Share share = stripe_share(cpp);
  for (uint32_t c = 0; c < bands; c++) {
    bool clipped = false;
    CubeParams params;
    params.mode = kFixedRate;
    params.cap_bytes = share.cap_bytes;
    params.slot_bytes = cpp.slot_bytes;
    const CubeResult r = encode_cube(extract_cube(v, int(c), clipped), params);
    std::copy(r.hull_record.begin(), r.hull_record.end(), records.begin() + size_t(c) * LMJ_HULL_RECORD_BYTES);
    points.push_back(cut_points(r.hull, r.stream_bytes));
  }
  lmj_alloc_result_t alloc{};
  std::vector<uint32_t> payloads(bands);
  std::vector<uint64_t> histogram(kSlopeBins);
  const RateAllocation direct = allocate_stripe(points, cpp.budget);
  bool same = lmj_allocate_stripe(records.data(), bands, cpp.budget, &alloc, payloads.data(), histogram.data()) == 0 &&
              alloc.threshold == direct.threshold && alloc.leftover == direct.leftover && !alloc.over_budget &&
              payloads == direct.payload && histogram == direct.histogram && alloc.written == direct.written;
  for (uint32_t c = 0; c < bands; c++) same = same && get32(&out.ring[get32(&out.descriptors[16 * c]) + 20]) == payloads[c];
  check(same, "api_allocate_stripe");
  records[4] = 0;
  check(lmj_allocate_stripe(records.data(), bands, cpp.budget, &alloc, payloads.data(), nullptr) == -1,
        "api_allocate_stripe_refused");

  const lmj_line_fault_t outside = {LMJ_FAULT_SHORT, 32, 5, 300};
  check(lmj_run_job_faults(samples.data(), 1, &job, &outside, 1, ring.data(), uint32_t(ring.size()), &ring_bytes,
                           descriptors.data(), 64, &descriptor_count) == -1 &&
            lmj_run_job_faults(samples.data(), 1, &job, nullptr, 1, ring.data(), uint32_t(ring.size()), &ring_bytes,
                               descriptors.data(), 64, &descriptor_count) == -1,
        "api_run_job_faults_refused");
}

// region-of-interest priority

std::array<uint32_t, 16> priority_table(const std::vector<uint32_t> &weights) {
  std::array<uint32_t, 16> table{};
  for (size_t c = 0; c < weights.size(); c++) table[c / 16] |= weights[c] << (2 * (c % 16));
  return table;
}

std::vector<uint32_t> random_weights(uint64_t seed, uint32_t bands) {
  Rng rng(seed);
  std::vector<uint32_t> weights(bands);
  for (auto &w : weights) w = uint32_t(rng.range(0, 3));
  return weights;
}

std::vector<int32_t> job_cube(const std::vector<uint16_t> &samples, const JobParams &job, uint32_t stripe,
                              uint32_t cube) {
  const Volume v = transform_stripe(samples, size_t(stripe) * kStripeLines * job.bands * kStripPixels, job);
  bool saturated = false;
  return extract_cube(v, int(cube), saturated);
}

const uint8_t *packet_of(const JobOutput &out, size_t index) { return &out.ring[get32(&out.descriptors[16 * index])]; }

// every packet byte equal apart from header byte 15 and the CRC, and both CRCs valid
bool same_apart_from_priority(const JobOutput &a, const JobOutput &b) {
  if (a.ring.size() != b.ring.size() || a.descriptors != b.descriptors) return false;
  for (size_t n = 0; n < a.descriptors.size() / 16; n++) {
    const uint32_t at = get32(&a.descriptors[16 * n]);
    const uint32_t length = get32(&a.descriptors[16 * n + 4]);
    for (uint32_t i = 0; i < length - 4; i++)
      if (i != 15 && a.ring[at + i] != b.ring[at + i]) return false;
    if (get32(&a.ring[at + length - 4]) != crc32(&a.ring[at], length - 4)) return false;
    if (get32(&b.ring[at + length - 4]) != crc32(&b.ring[at], length - 4)) return false;
  }
  return true;
}

void test_priority_caps() {
  struct Table {
    std::string name;
    std::vector<uint32_t> weights;
  };
  for (const uint32_t bands : {16u, 256u}) {
    std::vector<uint32_t> one(bands, 0);
    one[bands == 16 ? 5 : 200] = 3;
    const std::vector<Table> tables = {{"zero", std::vector<uint32_t>(bands, 0)},
                                       {"three", std::vector<uint32_t>(bands, 3)},
                                       {"mixed", random_weights(bands, bands)},
                                       {"one", one}};
    for (const Table &table : tables) {
      for (const uint32_t cube_cap : {0u, 1u, 8u, 255u}) {
        const std::string name =
            "priority_caps_" + table.name + "_" + std::to_string(bands) + "_" + std::to_string(cube_cap);
        uint64_t sum = 0;
        for (uint32_t w : table.weights) sum += uint64_t(1) << w;
        JobParams job;
        job.bands = bands;
        job.cube_cap = cube_cap;
        job.priority = priority_table(table.weights);
        const std::array<uint32_t, 4> caps = priority_caps(job);
        bool ok = true;
        for (uint32_t w = 0; w < 4; w++) ok = ok && caps[w] == uint64_t(cube_cap) * (1u << w) * bands / sum;
        check(ok, name, std::to_string(caps[0]) + " " + std::to_string(caps[1]) + " " + std::to_string(caps[2]) +
                            " " + std::to_string(caps[3]));

        // a uniform table keeps cube_cap, and the caps never add up past N cube_cap
        uint64_t total = 0;
        bool uniform = true;
        for (uint32_t w : table.weights) {
          total += caps[w];
          uniform = uniform && w == table.weights[0];
        }
        check(total <= uint64_t(bands) * cube_cap && caps[3] <= 8 * 255 && (!uniform || caps[table.weights[0]] == cube_cap),
              name + "_sum", std::to_string(total));

        uint32_t c_caps[4] = {~0u, ~0u, ~0u, ~0u};
        check(lmj_priority_caps(job.priority.data(), bands, cube_cap, c_caps) == 0 &&
                  std::equal(caps.begin(), caps.end(), c_caps),
              name + "_api");

        // cap in bytes with the limit of a 2,000-byte budget per cube: share 2,000, limit 1,952
        job.budget = 2000 * bands;
        const Share share = stripe_share(job);
        bool bytes = share.limit == 1952 && share.cap_bytes == cube_cap * 1952 / 4;
        for (uint32_t w = 0; w < 4; w++) bytes = bytes && share.priority_bytes[w] == caps[w] * 1952 / 4;
        check(bytes, name + "_bytes");
      }
    }
  }

  // words past the stripe's segments are not read
  JobParams job;
  job.bands = 16;
  job.cube_cap = 8;
  job.priority.fill(0xFFFFFFFFu);
  job.priority[0] = 0;
  const std::array<uint32_t, 4> caps = priority_caps(job);
  check(caps[0] == 8 && caps[1] == 16 && caps[2] == 32 && caps[3] == 64 && cube_priority(job, 15) == 0 &&
            cube_priority(job, 16) == 3,
        "priority_caps_unused_words");
  check(lmj_priority_caps(job.priority.data(), 24, 8, nullptr) == -1, "priority_caps_api_refused");
}

std::vector<uint8_t> hull_records_of(const std::vector<std::pair<std::vector<HullPoint>, uint32_t>> &cubes) {
  std::vector<uint8_t> records(cubes.size() * kHullRecordBytes, 0);
  auto put32 = [](uint8_t *b, uint32_t v) {
    for (int i = 0; i < 4; i++) b[i] = uint8_t(v >> (8 * i));
  };
  for (size_t c = 0; c < cubes.size(); c++) {
    uint8_t *record = &records[c * kHullRecordBytes];
    put32(record, kHullMagic);
    record[4] = uint8_t(cubes[c].first.size());
    put32(record + 8, cubes[c].second);
    for (size_t h = 0; h < cubes[c].first.size(); h++) {
      const HullPoint &p = cubes[c].first[h];
      put32(record + 16 + 16 * h, p.length);
      record[16 + 16 * h + 4] = uint8_t(p.passes);
      put32(record + 16 + 16 * h + 8, uint32_t(p.distortion));
      put32(record + 16 + 16 * h + 12, uint32_t(p.distortion >> 32));
    }
  }
  return records;
}

void test_priority_bins() {
  // steep segments: q(12 2^56) = 476 over length 1 is bin 732, q(2^40) - q(2) is 568, q(2^62) - q(16)
  // is 720, q(15 2^54) = 463 over length 1 is 719 and q(2^52) = 416 over length 1 is 672
  const std::vector<HullPoint> steep = hull_of({{0, 0}, {1, uint64_t(12) << 56}, {3, (uint64_t(12) << 56) + (uint64_t(1) << 40)}});
  const std::vector<HullPoint> edge = hull_of({{0, 0}, {16, uint64_t(1) << 62}});
  const std::vector<HullPoint> below = hull_of({{0, 0}, {1, uint64_t(15) << 54}});
  const std::vector<HullPoint> later = hull_of({{0, 0}, {1, uint64_t(1) << 52}, {2, (uint64_t(1) << 52) + (uint64_t(12) << 56)}});
  const std::vector<HullPoint> rising = hull_of({{0, 0}, {100, 400}, {200, 100000}});

  const CutPoints steep0 = cut_points(steep, 100);
  check(steep0.bins == std::vector<int>({kEveryBin, 732, 568, 0}) && steep0.clamped == 0, "priority_bins_unshifted");
  const CutPoints steep1 = cut_points(steep, 100, 1);
  check(steep1.bins == std::vector<int>({kEveryBin, 748, 584, 0}) && steep1.clamped == 0, "priority_bins_shift_16");
  const CutPoints steep3 = cut_points(steep, 100, 3);
  check(steep3.bins == std::vector<int>({kEveryBin, 767, 616, 0}) && steep3.clamped == 1 &&
            steep3.lengths == steep0.lengths,
        "priority_bins_clamp_tail_stays");
  const CutPoints edge3 = cut_points(edge, 16, 3);
  const CutPoints below3 = cut_points(below, 1, 3);
  check(edge3.bins == std::vector<int>({kEveryBin, 767}) && edge3.clamped == 1 &&
            cut_points(edge, 16, 2).bins == std::vector<int>({kEveryBin, 752}),
        "priority_bins_clamp_at_768");
  check(below3.bins == std::vector<int>({kEveryBin, 767}) && below3.clamped == 0, "priority_bins_767_not_clamped");

  // the running minimum over the shifted bins: 272 then 336 stays at 272 + 32, and a clamped
  // second segment still counts but takes the first one's bin
  check(cut_points(rising, 200, 2).bins == std::vector<int>({kEveryBin, 304, 304}), "priority_bins_running_minimum");
  const CutPoints later3 = cut_points(later, 2, 3);
  check(cut_points(later, 2).bins == std::vector<int>({kEveryBin, 672, 672}) &&
            later3.bins == std::vector<int>({kEveryBin, 720, 720}) && later3.clamped == 1,
        "priority_bins_running_minimum_clamped");
  bool refused = false;
  try {
    cut_points(steep, 100, 4);
  } catch (const std::invalid_argument &) {
    refused = true;
  }
  check(refused, "priority_bins_refused");

  // the same through the C interface: padded steps 16 and 0 of the steep cube, its tail of 96,
  // and 16 for each other first segment
  const std::vector<uint8_t> records = hull_records_of({{steep, 100}, {edge, 16}, {below, 1}, {later, 2}});
  const uint8_t threes[4] = {3, 3, 3, 3};
  const uint8_t zeros[4] = {0, 0, 0, 0};
  std::vector<uint64_t> histogram(kSlopeBins), plain(kSlopeBins), zero_weighted(kSlopeBins);
  std::vector<uint32_t> payloads(4), plain_payloads(4), zero_payloads(4);
  lmj_alloc_result_t weighted{}, unweighted{}, zero_result{};
  const uint32_t budget = 4 * 48 + 1000;
  check(lmj_allocate_stripe_weighted(records.data(), 4, budget, threes, &weighted, payloads.data(), histogram.data()) == 0 &&
            lmj_allocate_stripe(records.data(), 4, budget, &unweighted, plain_payloads.data(), plain.data()) == 0 &&
            lmj_allocate_stripe_weighted(records.data(), 4, budget, zeros, &zero_result, zero_payloads.data(),
                                         zero_weighted.data()) == 0,
        "priority_alloc_api_runs");
  std::vector<uint64_t> want(kSlopeBins, 0), want_plain(kSlopeBins, 0);
  want[767] = 48;
  want[720] = 16;
  want[0] = 96;
  want_plain[732] = want_plain[720] = want_plain[719] = want_plain[672] = 16;
  want_plain[0] = 96;
  check(histogram == want && weighted.clamped == 3, "priority_alloc_histogram_clamped",
        std::to_string(weighted.clamped));
  check(plain == want_plain && unweighted.clamped == 0, "priority_alloc_histogram_unweighted");
  check(zero_weighted == plain && zero_payloads == plain_payloads && zero_result.threshold == unweighted.threshold &&
            zero_result.leftover == unweighted.leftover && zero_result.written == unweighted.written &&
            zero_result.over_budget == unweighted.over_budget && zero_result.clamped == 0,
        "priority_alloc_zero_weights");
  const uint8_t four[4] = {0, 4, 0, 0};
  check(lmj_allocate_stripe_weighted(records.data(), 4, budget, four, &weighted, payloads.data(), nullptr) == -1,
        "priority_alloc_api_refused");

  // two equal cubes with bins 280 and 266, the second at priority 1 (296 and 282). At a budget of
  // 160 the unweighted stripe has T = 281 and R = 64, so cube 0 takes 50 bytes and cube 1 none.
  // Weighted, C(283) = 64 gives T = 283 and R = 0, and cube 1 takes u(50) = 64 to its extent of 90.
  const std::vector<HullPoint> small = hull_of({{0, 0}, {50, 400}, {90, 500}});
  const RateAllocation even = allocate_stripe({cut_points(small, 90), cut_points(small, 90)}, 160);
  const RateAllocation favoured = allocate_stripe({cut_points(small, 90), cut_points(small, 90, 1)}, 160);
  check(even.threshold == 281 && even.leftover == 64 && even.payload == std::vector<uint32_t>({50, 0}) &&
            even.written == 160,
        "priority_alloc_by_hand_even");
  check(favoured.threshold == 283 && favoured.leftover == 0 && favoured.payload == std::vector<uint32_t>({0, 64}) &&
            favoured.histogram[296] == 64 && favoured.histogram[282] == 32 && favoured.written == 160,
        "priority_alloc_by_hand_weighted",
        "T " + std::to_string(favoured.threshold) + " p " + std::to_string(favoured.payload[0]) + " " +
            std::to_string(favoured.payload[1]));
}

// CRC-32 of the ring and of the descriptors of each job below, from the model without priorities
struct Golden {
  uint32_t mode;
  Filter filter;
  size_t ring_bytes;
  uint32_t ring_crc;
  uint32_t descriptor_crc;
};

void test_priority_zero() {
  const std::vector<Golden> goldens = {{kFixedRate, kFilter53, 96000, 0x1C929A69u, 0x8590CCBFu},
                                       {kFixedRate, kFilter97, 96000, 0x4A654795u, 0xC6482C00u},
                                       {kFixedQuality, kFilter53, 264400, 0x0407833Cu, 0x10596180u},
                                       {kFixedQuality, kFilter97, 430608, 0xDF666D28u, 0xD0030D6Bu},
                                       {kLossless, kFilter53, 489936, 0xD58D11DBu, 0xB9F80CABu}};
  const std::vector<uint16_t> samples = scene(61, 16, kStripeLines * 2);
  for (const Golden &g : goldens) {
    const std::string name = std::string("priority_zero_") +
                             (g.mode == kFixedRate ? "rate" : g.mode == kFixedQuality ? "quality" : "lossless") +
                             (g.filter == kFilter97 ? "_97" : "_53");
    JobParams job;
    job.bands = 16;
    job.mode = g.mode;
    job.filter = g.filter;
    job.budget = 16 * 3000;
    job.cube_cap = 6;
    job.quality_plane = 3;
    job.job_id = 7;
    const JobOutput out = run_job(samples, 2, job);
    check(out.ring.size() == g.ring_bytes && crc32(out.ring.data(), out.ring.size()) == g.ring_crc &&
              crc32(out.descriptors.data(), out.descriptors.size()) == g.descriptor_crc,
          name, std::to_string(out.ring.size()));

    // words 1 to 15 name no cube of a 16-band job
    JobParams unused = job;
    unused.priority.fill(0xFFFFFFFFu);
    unused.priority[0] = 0;
    const JobOutput ignored = run_job(samples, 2, unused);
    check(ignored.ring == out.ring && ignored.descriptors == out.descriptors, name + "_unused_words");

    // a zeroed table through the C interface
    lmj_job_params_t params{};
    params.bands = 16;
    params.mode = g.mode;
    params.filter = g.filter;
    params.budget = job.budget;
    params.cube_cap = job.cube_cap;
    params.quality_plane = job.quality_plane;
    params.job_id = job.job_id;
    params.slot_bytes = job.slot_bytes;
    params.engine_id = kEngineId;
    std::vector<uint8_t> ring(out.ring.size()), descriptors(out.descriptors.size());
    uint32_t ring_bytes = 0, count = 0;
    check(lmj_run_job(samples.data(), 2, &params, ring.data(), uint32_t(ring.size()), &ring_bytes, descriptors.data(),
                      uint32_t(descriptors.size() / 16), &count) == 0 &&
              ring == out.ring && descriptors == out.descriptors,
          name + "_api");
  }
}

void test_priority_quality() {
  for (const Filter filter : {kFilter53, kFilter97}) {
    JobParams job;
    job.bands = 32;
    job.mode = kFixedQuality;
    job.filter = filter;
    job.job_id = 11;
    const std::vector<uint32_t> weights = random_weights(70 + filter, job.bands);
    job.priority = priority_table(weights);
    const std::vector<uint16_t> samples = scene(71, job.bands, kStripeLines);
    std::vector<std::vector<int32_t>> truth;
    for (uint32_t c = 0; c < job.bands; c++) truth.push_back(job_cube(samples, job, 0, c));
    for (const uint32_t quality : {5u, 3u, 1u, 0u}) {
      job.quality_plane = quality;
      const JobOutput out = run_job(samples, 1, job);
      const std::string name = std::string("priority_quality_") + (filter == kFilter97 ? "97_" : "53_") +
                               std::to_string(quality);
      bool ok = out.descriptors.size() == 16 * job.bands;
      uint32_t lowered = 0;
      for (uint32_t c = 0; ok && c < job.bands; c++) {
        const uint8_t *p = packet_of(out, c);
        const uint32_t w = weights[c];
        const int last = std::max(0, int(quality) - int(w));
        const int top = p[13];
        const uint32_t payload = get32(p + 20);
        ok = p[15] == w && payload == get32(p + 24) && p[14] == 2 * std::max(0, top - last);
        const DecodeResult d = decode_prefix(p + 32, payload, top, p[14]);
        ok = ok && d.passes == p[14] && d.coefs == planes_from(truth[c], last);
        if (!ok) std::printf("  %s cube %u: w %u, byte 15 %u, top %d, passes %u\n", name.c_str(), c, w, p[15], top, p[14]);
        lowered += last < int(quality) ? 1 : 0;
      }
      check(ok, name);
      check(quality == 0 || lowered > 0, name + "_some_cube_lowered");
    }
  }
}

void test_priority_lossless() {
  JobParams job;
  job.bands = 32;
  job.mode = kLossless;
  job.job_id = 12;
  const std::vector<uint16_t> samples = scene(72, job.bands, 2 * kStripeLines);
  const JobOutput plain = run_job(samples, 2, job);
  const std::vector<uint32_t> weights = random_weights(73, job.bands);
  job.priority = priority_table(weights);
  const JobOutput weighted = run_job(samples, 2, job);
  check(same_apart_from_priority(plain, weighted), "priority_lossless_only_byte_15");
  bool carried = weighted.descriptors.size() == 2 * 16 * job.bands;
  bool changed = false;
  for (size_t n = 0; carried && n < weighted.descriptors.size() / 16; n++) {
    const uint8_t *p = packet_of(weighted, n);
    carried = p[15] == weights[n % job.bands] && packet_of(plain, n)[15] == 0;
    changed = changed || p[15] != 0;
  }
  check(carried && changed, "priority_lossless_header");
}

void test_priority_rate() {
  JobParams job;
  job.bands = 32;
  job.mode = kFixedRate;
  job.cube_cap = 16;
  job.budget = 2048 * 32 / 2;
  job.job_id = 13;
  const uint32_t stripes = 2;
  const std::vector<uint16_t> samples = scene(74, job.bands, stripes * kStripeLines);
  const std::vector<uint32_t> weights = random_weights(75, job.bands);
  job.priority = priority_table(weights);
  const JobOutput out = run_job(samples, stripes, job);

  // cap_w from the weights directly, and the limit of a share of 32,768 / 32 = 1,024 bytes
  uint64_t sum = 0;
  for (uint32_t w : weights) sum += uint64_t(1) << w;
  const uint32_t limit = 1024 - 48;
  bool ok = out.descriptors.size() == 16 * stripes * job.bands;
  bool allocated = true;
  bool api = true;
  double payload_sum[4] = {0, 0, 0, 0};
  uint32_t payload_count[4] = {0, 0, 0, 0};
  for (uint32_t s = 0; ok && s < stripes; s++) {
    std::vector<CutPoints> points;
    std::vector<uint8_t> records(size_t(job.bands) * kHullRecordBytes, 0);
    std::vector<uint8_t> record_weights;
    uint64_t written = 0;
    uint64_t content = 0;
    for (uint32_t c = 0; c < job.bands; c++) {
      const uint8_t *p = packet_of(out, s * job.bands + c);
      const uint32_t w = weights[c];
      CubeParams params;
      params.mode = kFixedRate;
      params.cap_bytes = uint32_t(uint64_t(job.cube_cap) * (1u << w) * job.bands / sum * limit / 4);
      const CubeResult r = encode_cube(job_cube(samples, job, s, c), params);
      ok = ok && p[15] == w && get32(p + 24) == r.stream_bytes && p[13] == r.top && p[14] == r.passes;
      points.push_back(cut_points(r.hull, r.stream_bytes, w));
      std::copy(r.hull_record.begin(), r.hull_record.end(), records.begin() + size_t(c) * kHullRecordBytes);
      record_weights.push_back(uint8_t(w));
      written += 48 + padded(get32(p + 20));
      content += 48 + padded(r.stream_bytes);
      payload_sum[w] += get32(p + 20);
      payload_count[w]++;
    }
    const RateAllocation a = allocate_stripe(points, job.budget);
    for (uint32_t c = 0; c < job.bands; c++) allocated = allocated && get32(packet_of(out, s * job.bands + c) + 20) == a.payload[c];
    allocated = allocated && written == a.written && written <= job.budget && (content <= job.budget || written + 15 >= job.budget);

    lmj_alloc_result_t result{};
    std::vector<uint32_t> payloads(job.bands);
    api = api && lmj_allocate_stripe_weighted(records.data(), job.bands, job.budget, record_weights.data(), &result,
                                              payloads.data(), nullptr) == 0 &&
          payloads == a.payload && result.threshold == a.threshold && result.written == a.written;
  }
  check(ok, "priority_rate_streams_at_weighted_caps");
  check(allocated, "priority_rate_allocation");
  check(api, "priority_rate_api_allocation");
  std::printf("  weighted fixed-rate job: mean payload by priority 0 to 3: %.0f %.0f %.0f %.0f bytes\n",
              payload_sum[0] / std::max(1u, payload_count[0]), payload_sum[1] / std::max(1u, payload_count[1]),
              payload_sum[2] / std::max(1u, payload_count[2]), payload_sum[3] / std::max(1u, payload_count[3]));

  // the C interface gives the same ring
  lmj_job_params_t params{};
  params.bands = job.bands;
  params.mode = LMJ_MODE_FIXED_RATE;
  params.cube_cap = job.cube_cap;
  params.budget = job.budget;
  params.job_id = job.job_id;
  params.slot_bytes = job.slot_bytes;
  params.engine_id = kEngineId;
  std::copy(job.priority.begin(), job.priority.end(), params.priority);
  std::vector<uint8_t> ring(out.ring.size()), descriptors(out.descriptors.size());
  uint32_t ring_bytes = 0, count = 0;
  check(lmj_run_job(samples.data(), stripes, &params, ring.data(), uint32_t(ring.size()), &ring_bytes,
                    descriptors.data(), uint32_t(descriptors.size() / 16), &count) == 0 &&
            ring == out.ring && descriptors == out.descriptors,
        "priority_rate_api_job");

  // every cube at priority 3 keeps cube_cap and moves every bin alike, so only byte 15 changes
  JobParams plain = job;
  plain.priority.fill(0);
  JobParams uniform = job;
  uniform.priority.fill(0xFFFFFFFFu);
  const JobOutput plain_out = run_job(samples, stripes, plain);
  const JobOutput uniform_out = run_job(samples, stripes, uniform);
  bool threes = uniform_out.descriptors.size() == plain_out.descriptors.size();
  for (size_t n = 0; threes && n < uniform_out.descriptors.size() / 16; n++) threes = packet_of(uniform_out, n)[15] == 3;
  check(threes && same_apart_from_priority(plain_out, uniform_out), "priority_rate_uniform_three");
  check(plain_out.ring != out.ring, "priority_rate_weights_change_the_stripe");
}

}  // namespace

int main() {
  test_geometry();
  test_transform();
  test_transform97();
  test_inverse();
  test_stripe_round_trip();
  test_hull_rule();
  test_crc();
  test_coder();
  test_job(kLossless, 0, "job_lossless");
  test_job(kFixedRate, 16 * 4000, "job_fixed_rate");
  test_job(kFixedRate, 16 * 40, "job_under_headers");
  test_job(kFixedQuality, 0, "job_fixed_quality");
  test_jobs97();
  test_fixed_quality();
  test_line_faults();
  test_bad_pixels();
  test_quantized_log();
  test_allocation_by_hand();
  test_allocation_jobs();
  test_api();
  test_priority_caps();
  test_priority_bins();
  test_priority_zero();
  test_priority_quality();
  test_priority_lossless();
  test_priority_rate();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
