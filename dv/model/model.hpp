#pragma once
#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace lmj {

// geometry
constexpr int kStripeLines = 32;
constexpr int kStripPixels = 512;
constexpr int kSegmentBands = 16;
constexpr int kLevels = 3;
constexpr int kCubeCoefs = 16384;
constexpr int kCubeBytes = 40960;
constexpr int kLeafWords = 4096;
constexpr int kOctreeWords = 582;
constexpr int kSubbands = 22;
constexpr int kContexts = 73;
constexpr int kHullRecordBytes = 1024;
constexpr int kMaxHullPoints = 48;
constexpr uint32_t kMagnitudeMax = 524287;
constexpr uint32_t kHullMagic = 0x4C4D4855;
constexpr uint32_t kPacketMagic = 0x4C4D4A50;
constexpr uint32_t kEngineId = 0x4C4D0001;
constexpr int kSampleOffset = 8192;

enum Mode : uint32_t { kLossless = 0, kFixedRate = 1, kFixedQuality = 2 };

struct SubbandShape {
  int level;
  int type;
  int bands;
  int pixels;
  int lines;
  int base;   // first layout index
  int wbase;  // first leaf word
};

SubbandShape subband_shape(int t);
int plane_count(uint32_t magnitude);

// transform, arrays indexed [line][band][pixel]
template <typename T>
struct Grid {
  int lines = 0;
  int bands = 0;
  int pixels = 0;
  std::vector<T> data;
  Grid() = default;
  Grid(int y, int b, int w) : lines(y), bands(b), pixels(w), data(size_t(y) * b * w, 0) {}
  T &at(int y, int b, int x) { return data[(size_t(y) * bands + b) * pixels + x]; }
  T at(int y, int b, int x) const { return data[(size_t(y) * bands + b) * pixels + x]; }
};

using Volume = Grid<int64_t>;
using RealVolume = Grid<double>;

enum Filter : uint32_t { kFilter53 = 0, kFilter97 = 1 };

// 9/7 constants in units of 2^-14, and their real values
constexpr int64_t kCA = -25987;
constexpr int64_t kCB = -868;
constexpr int64_t kCG = 14466;
constexpr int64_t kCD = 7266;
constexpr int64_t kCL = 13318;
constexpr int64_t kCH = 20155;
constexpr double kAlpha = -1.586134342;
constexpr double kBeta = -0.052980119;
constexpr double kGamma = 0.882911076;
constexpr double kDelta = 0.443506852;
constexpr double kScale97 = 1.230174105;
// level-1 9/7 samples are multiplied by this before the spectral lifting, and divided after the inverse
constexpr int64_t kPrescale97 = 3;

void lift53(std::vector<int64_t> &seq);
void unlift53(std::vector<int64_t> &seq);
void lift97(std::vector<int64_t> &seq);
void lift97_real(std::vector<double> &seq);
// quantized: with the fixed-point constants, the inverse matched to lift97
void unlift97_real(std::vector<double> &seq, bool quantized = false);
void transform_level(Volume &v, int level, Filter filter = kFilter53);
void transform_all(Volume &v, int first_level = 1, Filter filter = kFilter53);
void transform_all_real(RealVolume &v, int first_level = 1);
Volume rounded(const RealVolume &v);
void inverse_all(Volume &v);
void inverse_all_real(RealVolume &v, bool quantized = false);

// cube
struct CubeWords {
  std::vector<std::array<uint32_t, 4>> leaf;  // leaf[w][c] is a 20-bit stored word
  std::vector<uint64_t> octree;               // 40-bit words
  std::array<int, kSubbands> roots{};
  int top = 0;
};

uint32_t to_store(int64_t value, bool &saturated);
int64_t from_store(uint32_t word);
std::vector<int32_t> extract_cube(const Volume &stripe, int cube, bool &saturated);
void insert_cube(Volume &stripe, int cube, const std::vector<int32_t> &coefs);
// index in a [line][band][pixel] stripe array of every coefficient of a cube, in cube order
std::vector<size_t> cube_positions(int bands, int cube);
std::vector<uint8_t> cube_to_layout(const std::vector<int32_t> &coefs, bool &saturated);
std::vector<int32_t> layout_to_cube(const uint8_t *bytes);
CubeWords cube_words(const std::vector<int32_t> &coefs);

// partition tree of a cube
enum SetClass { kPixel = 0, kSet4 = 1, kSet32 = 2, kSet256 = 3, kSet2048 = 4 };

struct Node {
  uint8_t size_class;
  uint8_t subband;
  uint16_t id;  // coefficient address, leaf word or octree word
};

struct Tree {
  std::vector<int> pixel_layout;                  // coefficient address -> layout index
  std::vector<int> layout_pixel;                  // layout index -> coefficient address
  std::vector<std::array<Node, 8>> octree_child;  // children of an octree word
  std::vector<uint8_t> octree_subband;
  std::vector<uint8_t> octree_class;
  std::vector<uint8_t> leaf_subband;
  std::array<Node, kSubbands> roots;
};

const Tree &tree();

// decisions
enum DecKind : uint8_t { kDecContext = 0, kDecBypass = 1, kDecPassEnd = 2, kDecCubeEnd = 3 };

struct Decision {
  uint8_t kind;
  uint8_t bit;
  uint8_t context;
  uint8_t new_significant;
  uint8_t refine_one;
  uint8_t subband;
  uint8_t plane;
  bool operator==(const Decision &o) const {
    return kind == o.kind && bit == o.bit && context == o.context &&
           new_significant == o.new_significant && refine_one == o.refine_one &&
           subband == o.subband && plane == o.plane;
  }
};

struct HullPoint {
  uint32_t length;
  uint32_t passes;
  uint64_t distortion;
};

struct CubeParams {
  uint32_t mode = kLossless;
  uint32_t cap_bytes = 0xFFFFFFFFu;
  uint32_t quality_plane = 0;
  uint32_t slot_bytes = 409600;
  bool load_error = false;
  bool saturated = false;
};

struct CubeResult {
  std::vector<uint8_t> emitted;  // every byte the coder produced, flush included
  uint32_t flush_start = 0;      // bytes of emitted that were final before the flush
  uint32_t stream_bytes = 0;
  uint32_t passes = 0;
  int top = 0;
  bool slot_overflow = false;
  uint32_t flags = 0;  // hull record flags
  std::vector<HullPoint> points;  // every recorded pass end, start point first
  std::vector<HullPoint> hull;
  std::vector<uint8_t> hull_record;  // 16 + 16 * points bytes
  std::vector<Decision> decisions;   // beats taken by the coder
  std::vector<uint32_t> lsp;         // coefficient addresses in order of entry
  bool finished = false;             // ended by DecCubeEnd
};

CubeResult encode_cube(const std::vector<int32_t> &coefs, const CubeParams &params);
std::vector<HullPoint> convex_hull(const std::vector<HullPoint> &points);
std::vector<uint8_t> hull_record(const CubeResult &r);

struct DecodeResult {
  std::vector<int32_t> coefs;  // cube order
  std::vector<Decision> decisions;
  uint32_t passes = 0;
  std::vector<uint32_t> lsp;
};

DecodeResult decode_prefix(const uint8_t *bytes, size_t length, int top, uint32_t passes);
uint64_t distortion_of(const std::vector<int32_t> &original, const std::vector<int32_t> &decoded);

// packets and jobs
uint32_t crc32(const uint8_t *bytes, size_t length, uint32_t crc = 0);

struct JobParams {
  uint32_t bands = 16;
  uint32_t mode = kLossless;
  uint32_t filter = 0;
  uint32_t quality_plane = 0;
  uint32_t cube_cap = 8;  // quarter shares
  uint32_t budget = 0;
  uint32_t job_id = 0;
  uint32_t slot_bytes = 409600;
  uint32_t engine_id = kEngineId;
  bool real_transform = false;  // 9/7 in double precision, rounded at the output
  std::array<uint32_t, 16> priority{};  // CUBE_PRIORITY_0 to 15
};

// region-of-interest priority w of cube c, bits 2j+1:2j of CUBE_PRIORITY_k for c = 16k + j
constexpr uint32_t kPriorityMax = 3;
constexpr int kPriorityBinStep = 16;

uint32_t cube_priority(const JobParams &job, uint32_t cube);

// fixed-rate cap of every cube of a stripe
struct Share {
  uint32_t share;
  uint32_t limit;
  uint32_t cap_bytes;
  std::array<uint32_t, kPriorityMax + 1> caps;           // cap_w in quarter shares
  std::array<uint32_t, kPriorityMax + 1> priority_bytes;  // cap in bytes of a cube of priority w
};

// cap_w = floor(cube_cap 2^w N / S) over the job's table, in quarter shares
std::array<uint32_t, kPriorityMax + 1> priority_caps(const JobParams &job);

Share stripe_share(const JobParams &job);

// rate allocation of a fixed-rate stripe
constexpr int kSlopeBins = 768;
constexpr int kEveryBin = kSlopeBins;

int quantized_log2(uint64_t x);
uint64_t padded(uint64_t length);

struct CutPoints {
  std::vector<uint32_t> lengths;  // P_0 to P_K, the tail point last when there is one
  std::vector<int> bins;          // running-minimum bin of the segment ending at each point
  uint32_t clamped = 0;           // segments whose shifted bin passed 767
};

// hull segments of a cube of priority w move up 16w bins, at most to the last bin
CutPoints cut_points(const std::vector<HullPoint> &hull, uint32_t stream_bytes, uint32_t priority = 0);

struct RateAllocation {
  std::vector<uint64_t> histogram;
  uint32_t threshold = 0;
  uint64_t leftover = 0;
  bool over_budget = false;
  std::vector<uint32_t> base;
  std::vector<uint32_t> extent;
  std::vector<uint32_t> payload;
  uint64_t written = 0;  // data ring bytes of the stripe's packets
};

RateAllocation allocate_stripe(const std::vector<CutPoints> &cubes, uint32_t budget);

struct PacketInfo {
  std::vector<uint8_t> header;
  std::vector<uint8_t> payload;  // padded
  std::vector<uint8_t> trailer;
};

std::vector<uint8_t> make_packet(const JobParams &job, uint32_t stripe, uint32_t cube,
                                 const CubeResult &r, uint32_t payload_length, uint32_t header_flags,
                                 uint32_t trailer_flags);

struct JobOutput {
  std::vector<uint8_t> ring;         // packets back to back
  std::vector<uint8_t> descriptors;  // 16 bytes each
};

// line faults as the sensor sends them, numbered as in lmj_model.h
enum FaultKind : uint32_t {
  kFaultShort = 1,
  kFaultLong = 2,
  kFaultMissingBands = 3,
  kFaultExtraBands = 4,
  kFaultTruncated = 5
};

struct LineFault {
  uint32_t kind;
  uint32_t line;  // in the job
  uint32_t band;
  uint32_t length;
};

struct StripeFlags {
  bool fill = false;
  bool overlong = false;
  bool extra_bands = false;
  uint16_t fill_segments = 0;
  uint16_t fill_columns = 0;
};

bool fault_valid(const LineFault &fault, uint32_t bands, uint32_t lines);
// filled, when given, receives 1 at every position that the faults fill
std::vector<StripeFlags> repair_lines(std::vector<uint16_t> &samples, uint32_t stripes, uint32_t bands,
                                      const std::vector<LineFault> &faults, std::vector<uint8_t> *filled = nullptr);
uint32_t line_fault_flags(const StripeFlags &flags, uint32_t cube);

// bad-pixel map: element (band, pixel) is bit pixel % 32 of word 16 band + pixel / 32
constexpr int kMapWords = 4096;
constexpr int kReplaceReach = 4;
using PixelMap = std::vector<uint32_t>;  // kMapWords words; empty for a job without replacement

bool element_bad(const PixelMap &map, uint32_t band, uint32_t pixel);

// samples that ingest fills and replaces, for STAT_FILLED and STAT_REPLACED
struct IngestCounts {
  uint64_t filled = 0;
  uint64_t replaced = 0;
};

// Replacement of the received samples whose element is bad, after the fill. A sample with no
// good neighbour takes 8192 and marks its stripe's fill flags.
void replace_bad_pixels(std::vector<uint16_t> &samples, const std::vector<uint8_t> &filled, uint32_t stripes,
                        uint32_t bands, const PixelMap &map, std::vector<StripeFlags> &flags, IngestCounts &counts);

// what ingest stores: the fill of the line faults, then replacement when the map is given
std::vector<StripeFlags> ingest(std::vector<uint16_t> &samples, uint32_t stripes, uint32_t bands,
                                const std::vector<LineFault> &faults, const PixelMap &map,
                                IngestCounts *counts = nullptr);

Volume transform_stripe(const std::vector<uint16_t> &samples, size_t first, const JobParams &job);

// samples are [stripe][line][band][pixel], 14-bit, as sent at every position
JobOutput run_job(const std::vector<uint16_t> &samples, uint32_t stripes, const JobParams &job,
                  const std::vector<LineFault> &faults = {}, const PixelMap &map = {},
                  IngestCounts *counts = nullptr);

// scenes
std::vector<uint16_t> scene(uint32_t seed, uint32_t bands, uint32_t lines);

// deterministic generator
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed * 0x9E3779B97F4A7C15ull + 0x243F6A8885A308D3ull) {}
  uint64_t next() {
    uint64_t z = (state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  double uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }
  int64_t range(int64_t lo, int64_t hi) { return lo + int64_t(next() % uint64_t(hi - lo + 1)); }
  double gauss();
};

}  // namespace lmj
