#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "../../include/lmj_regs.h"
#include "../model/lmj_model.h"
#include "svdpi.h"

namespace {

constexpr uint32_t kLines = 32;
constexpr uint32_t kPixels = 512;
constexpr uint32_t kPageBytes = 4096;
constexpr uint32_t kPacketMagic = 0x4C4D4A50u;

// scene patterns
enum Pattern : int { kScene = 0, kZeroSegment = 1, kHotPixel = 2, kFlat = 3 };

uint32_t get32(const uint8_t *b) { return b[0] | (b[1] << 8) | (b[2] << 16) | (uint32_t(b[3]) << 24); }
uint32_t get16(const uint8_t *b) { return b[0] | (b[1] << 8); }

// sparse byte memory with write tracking for the read-after-write rule
class Memory {
 public:
  uint8_t *page(uint32_t address) {
    auto &slot = pages_[address / kPageBytes];
    if (!slot) {
      slot.reset(new std::array<uint8_t, kPageBytes>);
      slot->fill(0);
    }
    return slot->data();
  }
  uint8_t read(uint32_t address) {
    auto it = pages_.find(address / kPageBytes);
    return it == pages_.end() ? 0 : (*it->second)[address % kPageBytes];
  }
  void write(uint32_t address, uint8_t value) { page(address)[address % kPageBytes] = value; }
  void mark(uint32_t address, int delta) {
    int &count = pending_[address];
    count += delta;
    if (count <= 0) pending_.erase(address);
  }
  bool pending(uint32_t address) const { return pending_.count(address) != 0; }
  void clear_pending() { pending_.clear(); }
  void clear() {
    pages_.clear();
    pending_.clear();
  }

 private:
  std::unordered_map<uint32_t, std::unique_ptr<std::array<uint8_t, kPageBytes>>> pages_;
  std::unordered_map<uint32_t, int> pending_;
};

struct WriteBurst {
  int memory;
  uint32_t address;
  uint32_t bytes;
  bool complete = false;
  std::vector<uint32_t> written;
};

struct Expected {
  uint32_t job_id;
  uint32_t stripe;
  uint32_t cube;
  uint32_t mode;
  uint32_t bands;
  uint32_t budget;
  uint32_t pattern_slot;
  std::vector<uint8_t> packet;
  std::vector<uint8_t> descriptor;
  bool seen = false;
  bool retired = false;  // replaced by a later prepare of the same job
  bool dropped = false;  // its stripe was dropped by the engine
};

struct JobData {
  uint32_t bands = 16;
  uint32_t stripes = 1;
  uint32_t mode = 0;
  uint32_t budget = 0;
  uint32_t job_id = 0;
  uint32_t filter = 0;
  uint32_t slot_bytes = 0;
  uint32_t cube_cap = 0;
  std::array<uint32_t, LMJ_CUBE_PRIORITY_REGS> priority{};
  std::vector<uint16_t> samples;  // [line][band][pixel], as the engine should code them
  std::vector<uint16_t> sent;     // as the sensor sends them
  std::vector<std::vector<int32_t>> mallat;  // per stripe, filled on demand
  lmj_line_fault_t fault{};                  // the sensor's line fault, when kind is not 0
  std::vector<uint16_t> stored;  // what ingest stores, when the job has the map or several faults
  // decoded lossy cubes against the model transform
  uint64_t truth_energy = 0;
  uint64_t decoded_error = 0;
  uint64_t model_error = 0;
  uint32_t decoded_cubes = 0;
};

Memory memories[2];
std::map<int, WriteBurst> bursts;
int next_burst = 1;
std::map<int, JobData> jobs;
std::vector<Expected> expected;
std::map<uint64_t, size_t> expected_index;  // (job, stripe, cube) -> expected
uint32_t passed_count = 0;
uint32_t failed_count = 0;
uint32_t verbose_failures = 40;

// ring state of the consumer
uint32_t ring_written = 0;
int64_t last_order_key = -1;
std::map<uint64_t, uint32_t> stripe_bytes;  // (job, stripe) -> bytes in the data ring
std::map<uint64_t, uint32_t> stripe_packets;
std::map<uint64_t, uint32_t> stripe_flags;

// Lossless stripes rebuilt from the engine's packets. The inverse runs once the stripe's last
// cube is decoded, and a stripe with an error flag is left out, because its data is undefined.
struct StripeSamples {
  uint32_t slot = 0;
  uint32_t bands = 0;
  std::vector<int32_t> mallat;
  std::vector<bool> decoded;
  uint32_t cubes = 0;
  std::string flagged;  // why the stripe has no sample check
  bool checked = false;
  uint64_t compared = 0;
};
std::map<uint64_t, StripeSamples> stripe_samples;  // (job, stripe)
uint64_t samples_compared = 0;
uint32_t stripes_compared = 0;

// header flags that leave a lossless stripe short of exact: saturation, slot overflow, over budget
constexpr uint32_t kInexactFlags = 0x1C;

// cubes whose decoded copy the testbench alters, to show that the sample check fails
int corrupt_cubes = 0;

// line fault of the next prepared job, as the sensor model sends it
int fault_kind = 0, fault_line = -1, fault_band = 0, fault_length = 0;

// Long and extra band-lines of the next prepared job, given to the model beside the fault above.
// They change no stored sample, so the sample check needs only the one fault.
std::vector<lmj_line_fault_t> more_faults;

// filter of the next prepared job
uint32_t next_filter = 0;

// the bad-pixel map as software writes it, and how the next prepared job takes it
std::vector<uint32_t> badpix_map(LMJ_BADPIX_WORDS, 0);
bool next_badpix = false;
std::vector<uint32_t> next_unread;  // words the next job's model reads as all good
std::vector<lmj_line_fault_t> next_faults;
std::map<uint32_t, lmj_ingest_counts_t> ingest_counts;  // by job

// CUBE_PRIORITY_0 to 15 as software writes them. They stay until changed, as the registers do,
// and every prepared job takes a copy.
std::array<uint32_t, LMJ_CUBE_PRIORITY_REGS> priority_words{};
std::map<uint32_t, int> job_slots;  // job ID -> slot of its latest prepare

uint64_t key_of(uint32_t job, uint32_t stripe, uint32_t cube) {
  return (uint64_t(job & 0xFF) << 32) | (uint64_t(stripe & 0xFFFF) << 8) | (cube & 0xFF);
}

void check(bool condition, const std::string &what) {
  if (condition) {
    passed_count++;
    return;
  }
  failed_count++;
  if (verbose_failures) {
    verbose_failures--;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string where(const Expected &e) {
  return "job " + std::to_string(e.job_id) + " stripe " + std::to_string(e.stripe) + " cube " +
         std::to_string(e.cube);
}

const std::vector<int32_t> &stripe_mallat(JobData &job, uint32_t stripe) {
  if (job.mallat.size() <= stripe) job.mallat.resize(stripe + 1);
  std::vector<int32_t> &m = job.mallat[stripe];
  if (m.empty()) {
    const size_t count = size_t(kLines) * job.bands * kPixels;
    std::vector<int32_t> shifted(count);
    for (size_t i = 0; i < count; i++)
      shifted[i] = int32_t(job.samples[stripe * count + i] & 0x3FFF) - 8192;
    m.resize(count);
    lmj_transform_stripe_filter(shifted.data(), job.bands, job.filter, m.data());
  }
  return m;
}

uint64_t squared_error(const std::vector<int32_t> &a, const std::vector<int32_t> &b) {
  uint64_t sum = 0;
  for (size_t i = 0; i < a.size(); i++) {
    const int64_t e = int64_t(a[i]) - b[i];
    sum += uint64_t(e * e);
  }
  return sum;
}

// packets whose trailer must or may carry error flags, by (job, stripe, cube); WholeStripe names
// every cube of a stripe
constexpr uint32_t kWholeStripe = 0x1FF;
struct FlagRule {
  uint32_t flags;
  bool optional;    // the packet may go out with these trailer flags or without any
  bool exact;       // an optional packet with the flags still holds the model's data
  bool line_flags;  // header flag bits 0 and 1 (fill, line faults) may be set over the model's
};
std::map<uint64_t, FlagRule> flag_rules;

uint64_t rule_key(uint32_t job, uint32_t stripe, uint32_t cube) {
  return (uint64_t(job & 0xFF) << 32) | (uint64_t(stripe & 0xFFFF) << 9) | (cube & 0x1FF);
}

const FlagRule *find_rule(uint32_t job, uint32_t stripe, uint32_t cube) {
  auto it = flag_rules.find(rule_key(job, stripe, cube));
  if (it == flag_rules.end()) it = flag_rules.find(rule_key(job, stripe, kWholeStripe));
  return it == flag_rules.end() ? nullptr : &it->second;
}

StripeSamples &stripe_state(const Expected &e) {
  StripeSamples &s = stripe_samples[key_of(e.job_id, e.stripe, 0)];
  if (s.bands == 0) {
    s.slot = e.pattern_slot;
    s.bands = e.bands;
    s.decoded.assign(e.bands, false);
  }
  return s;
}

void flag_stripe(const Expected &e, const std::string &why) {
  if (e.mode != LMJ_MODE_LOSSLESS) return;
  StripeSamples &s = stripe_state(e);
  if (!s.flagged.empty() || s.checked) return;
  s.flagged = why;
  s.mallat.clear();
  s.mallat.shrink_to_fit();
  std::printf("samples: job %u stripe %u flagged (%s), no sample check\n", e.job_id, e.stripe, why.c_str());
}

// what ingest must store at a position: the sensor's 14 bits, or 8192 where a line is filled
int32_t stored_sample(const JobData &job, size_t line, uint32_t band, uint32_t pixel) {
  if (!job.stored.empty()) return job.stored[(line * job.bands + band) * kPixels + pixel] & 0x3FFF;
  const lmj_line_fault_t &f = job.fault;
  if (f.kind != 0 && line == f.line) {
    if (f.kind == LMJ_FAULT_SHORT && band == f.band && pixel >= f.length) return 8192;
    if (f.kind == LMJ_FAULT_MISSING_BANDS && band >= f.band) return 8192;
  }
  return job.sent[(line * job.bands + band) * kPixels + pixel] & 0x3FFF;
}

// the whole stripe back from its decoded cubes, every sample against the sensor's after the
// level shift
void check_stripe_samples(uint32_t job_id, uint32_t stripe, StripeSamples &s) {
  JobData &job = jobs[s.slot];
  const size_t plane = size_t(s.bands) * kPixels;
  const size_t count = kLines * plane;
  std::vector<int32_t> restored(count);
  const std::string name = "job " + std::to_string(job_id) + " stripe " + std::to_string(stripe);
  const bool inverted = lmj_inverse_stripe(s.mallat.data(), s.bands, LMJ_FILTER_53, restored.data()) == 0;
  check(inverted && job.sent.size() >= (size_t(stripe) + 1) * count, name + ": no inverse or no sensor samples");
  if (!inverted || job.sent.size() < (size_t(stripe) + 1) * count) return;

  const size_t first_line = size_t(stripe) * kLines;
  size_t differing = 0, first = count;
  for (size_t i = 0; i < count; i++) {
    const int32_t want = stored_sample(job, first_line + i / plane, uint32_t(i / kPixels % s.bands), uint32_t(i % kPixels));
    if (restored[i] == want - 8192) continue;
    if (first == count) first = i;
    differing++;
  }
  s.checked = true;
  s.compared = count;
  samples_compared += count;
  stripes_compared++;
  std::printf("samples: %s, %zu samples compared with the sensor's, %zu differ\n", name.c_str(), count, differing);
  if (differing == 0) {
    passed_count++;
  } else {
    const size_t line = first / plane;
    const uint32_t band = uint32_t(first / kPixels % s.bands), pixel = uint32_t(first % kPixels);
    const int32_t want = stored_sample(job, first_line + line, band, pixel);
    const int32_t sent = job.sent[((first_line + line) * job.bands + band) * kPixels + pixel] & 0x3FFF;
    check(false, name + ": " + std::to_string(differing) + " samples differ, first at line " +
                     std::to_string(first_line + line) + " (stripe line " + std::to_string(line) + ") band " +
                     std::to_string(band) + " pixel " + std::to_string(pixel) + ": reconstructed " +
                     std::to_string(restored[first] + 8192) + ", expected " + std::to_string(want) +
                     (want != sent ? " (filled or replaced, sent " + std::to_string(sent) + ")" : ""));
  }
  s.mallat.clear();
  s.mallat.shrink_to_fit();
  if (stripe < job.mallat.size()) {
    job.mallat[stripe].clear();
    job.mallat[stripe].shrink_to_fit();
  }
}

// a decoded lossless cube joins its stripe
void collect_cube(const Expected &e, const std::vector<int32_t> &decoded, uint32_t header_flags) {
  if (header_flags & kInexactFlags) {
    flag_stripe(e, "header flags " + hex(header_flags));
    return;
  }
  StripeSamples &s = stripe_state(e);
  if (!s.flagged.empty() || s.checked || s.decoded[e.cube]) return;
  if (s.mallat.empty()) s.mallat.assign(size_t(kLines) * s.bands * kPixels, 0);
  std::vector<int32_t> coefs = decoded;
  if (corrupt_cubes > 0) {
    corrupt_cubes--;
    coefs[5000] += 1;
    std::printf("samples: %s: coefficient 5000 of the decoded copy altered by the testbench\n", where(e).c_str());
  }
  lmj_insert_cube(coefs.data(), s.bands, e.cube, s.mallat.data());
  s.decoded[e.cube] = true;
  if (++s.cubes == s.bands) check_stripe_samples(e.job_id, e.stripe, s);
}

// decode the payload and check the prefix invariants
void check_decoding(const Expected &e, const std::vector<uint8_t> &packet) {
  JobData &job = jobs[e.pattern_slot];
  const uint32_t top = packet[13];
  const uint32_t passes = packet[14];
  const uint32_t payload = get32(&packet[20]);
  const uint8_t *bytes = packet.data() + 32;

  std::vector<int32_t> truth(LMJ_CUBE_COEFS);
  uint32_t saturated = 0;
  lmj_extract_cube(stripe_mallat(job, e.stripe).data(), job.bands, e.cube, truth.data(), &saturated);

  std::vector<int32_t> decoded(LMJ_CUBE_COEFS);
  uint32_t decisions = 0, passes_done = 0;
  lmj_decode_prefix(bytes, payload, top, passes, decoded.data(), &decisions, &passes_done);
  if (e.mode == LMJ_MODE_LOSSLESS) {
    check(decoded == truth, where(e) + ": lossless reconstruction differs from the transform");
    check(passes_done == passes, where(e) + ": decoder finished " + std::to_string(passes_done) +
                                     " of " + std::to_string(passes) + " passes");
    collect_cube(e, decoded, packet[28]);
  } else if (e.packet.size() >= 48) {
    // a lossy cube must decode to what the model's own packet decodes to
    std::vector<int32_t> want(LMJ_CUBE_COEFS);
    uint32_t want_decisions = 0, want_passes = 0;
    lmj_decode_prefix(e.packet.data() + 32, get32(&e.packet[20]), e.packet[13], e.packet[14], want.data(),
                      &want_decisions, &want_passes);
    check(decoded == want, where(e) + ": decoded cube differs from the model's");
    job.truth_energy += squared_error(truth, std::vector<int32_t>(LMJ_CUBE_COEFS, 0));
    job.decoded_error += squared_error(truth, decoded);
    job.model_error += squared_error(truth, want);
    job.decoded_cubes++;
  }

  // every prefix decodes and distortion never rises; the whole payload's reconstruction is the
  // reference, so a wrong transform upstream does not hide or fake a coder fault
  const int steps = payload > 4096 ? 4 : 8;
  uint64_t last_error = UINT64_MAX;
  uint32_t last_decisions = 0;
  bool monotonic = true;
  for (int step = 0; step <= steps; step++) {
    const uint32_t length = uint32_t(uint64_t(payload) * step / steps);
    std::vector<int32_t> partial(LMJ_CUBE_COEFS);
    uint32_t count = 0, done = 0;
    if (lmj_decode_prefix(bytes, length, top, passes, partial.data(), &count, &done) != 0) monotonic = false;
    const uint64_t error = squared_error(decoded, partial);
    if (error > last_error || count < last_decisions) monotonic = false;
    last_error = error;
    last_decisions = count;
  }
  check(monotonic, where(e) + ": prefix decoding is not monotonic");
  check(last_decisions == decisions, where(e) + ": whole payload decoded differently in steps");
}

// A packet under a flag rule. Where the flags are required, the data read with the error is
// undefined, so only the fields that do not depend on the cube's coefficients are compared.
void check_flagged(const Expected &e, const std::vector<uint8_t> &d, const std::vector<uint8_t> &packet,
                   const FlagRule &rule, const std::string &id) {
  const size_t length = packet.size();
  const uint32_t flags = packet[length - 16];
  std::vector<uint8_t> want = e.packet;
  if (flags != 0 && want.size() >= 48) {
    want[want.size() - 16] = uint8_t(flags);
    const uint32_t crc = lmj_crc32(want.data(), uint32_t(want.size() - 4));
    for (int i = 0; i < 4; i++) want[want.size() - 4 + i] = uint8_t(crc >> (8 * i));
  }
  std::vector<uint8_t> want_desc = e.descriptor;
  std::vector<uint8_t> seen_desc = d;
  for (int i = 0; i < 4; i++) want_desc[i] = seen_desc[i] = 0;
  if (flags != 0) want_desc[12] |= 1;
  const bool content = packet == want;

  // a required flag over data that the error left intact
  if (!rule.optional && rule.exact) {
    flag_stripe(e, "trailer flags " + hex(flags));
    check(flags == rule.flags, id + ": trailer flags " + hex(flags) + ", expected " + hex(rule.flags));
    check(content, id + ": packet differs from the model with the trailer flags added");
    check(seen_desc == want_desc, id + ": descriptor differs from the model with the error bit set");
    return;
  }

  // an optional flag over undefined data is judged as a required one when it is set
  if (rule.optional && (flags == 0 || rule.exact)) {
    check((flags & ~rule.flags) == 0,
          id + ": trailer flags " + hex(flags) + ", expected none or some of " + hex(rule.flags));
    check(content, id + ": packet differs from the model" + (flags ? std::string(" with trailer flags added") : ""));
    check(seen_desc == want_desc, id + ": descriptor differs from the model");
    if (flags == 0 && content) check_decoding(e, packet);
    if (flags != 0) flag_stripe(e, "trailer flags " + hex(flags));
    return;
  }

  flag_stripe(e, "trailer flags " + hex(flags));
  check(flags == rule.flags, id + ": trailer flags " + hex(flags) + ", expected " + hex(rule.flags));
  check((d[12] & 1) != 0, id + ": descriptor error bit clear with trailer flags " + hex(flags));
  for (int i = 4; i < 8; i++) seen_desc[i] = want_desc[i] = 0;
  seen_desc[12] |= 1;
  want_desc[12] |= 1;
  check(seen_desc == want_desc, id + ": descriptor job, stripe, cube or last bits differ from the model");
  static const int fixed[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 15, 16, 17, 18, 19, 28, 29, 30, 31};
  bool header = true;
  for (int i : fixed) {
    const uint8_t free_bits = (i == 28 && rule.line_flags) ? 0x03 : 0x00;
    header = header && (packet[i] | free_bits) == (e.packet[i] | free_bits);
  }
  check(header, id + ": header fields other than the coded ones differ from the model");
  std::printf("%s: trailer flags %s, packet %s the model's with the flags added\n", id.c_str(),
              hex(flags).c_str(), content ? "equals" : "differs from");
}

// the slot of a prepared job, or null when the slot has since gone to another job
JobData *job_of(uint32_t job_id) {
  auto slot = job_slots.find(job_id & 0xFF);
  if (slot == job_slots.end()) return nullptr;
  JobData &job = jobs[slot->second];
  return job.job_id == (job_id & 0xFF) ? &job : nullptr;
}

const Expected *expected_of(uint32_t job_id, uint32_t stripe, uint32_t cube) {
  auto found = expected_index.find(key_of(job_id, stripe, cube));
  if (found == expected_index.end() || expected[found->second].packet.size() < 48) return nullptr;
  return &expected[found->second];
}

uint32_t priority_of(const JobData &job, uint32_t cube) {
  return LMJ_PRIORITY_OF(job.priority[(cube / 16) % LMJ_CUBE_PRIORITY_REGS], cube % 16);
}

void fill_pattern(JobData &job, int pattern, uint32_t seed) {
  const size_t lines = size_t(job.stripes) * kLines;
  job.samples.assign(lines * job.bands * kPixels, 8192);
  if (pattern == kScene || pattern == kZeroSegment) lmj_scene(seed, job.bands, uint32_t(lines), job.samples.data());
  if (pattern == kZeroSegment) {
    for (size_t y = 0; y < lines; y++)
      for (uint32_t b = 0; b < 16; b++)
        for (uint32_t x = 0; x < kPixels; x++) job.samples[(y * job.bands + b) * kPixels + x] = 8192;
  }
  // what ingest makes of a faulty line: fill with 8192, drop the extras
  if (fault_line >= 0 && size_t(fault_line) < lines) {
    const size_t y = size_t(fault_line);
    if (fault_kind == 1)
      for (uint32_t x = uint32_t(fault_length); x < kPixels; x++)
        job.samples[(y * job.bands + uint32_t(fault_band)) * kPixels + x] = 8192;
    if (fault_kind == 3)
      for (uint32_t b = uint32_t(fault_band); b < job.bands; b++)
        for (uint32_t x = 0; x < kPixels; x++) job.samples[(y * job.bands + b) * kPixels + x] = 8192;
  }
  if (pattern == kHotPixel) {
    const uint32_t y = seed % lines, b = (seed / 7) % job.bands, x = (seed / 3) % kPixels;
    job.samples[(y * job.bands + b) * kPixels + x] = 16383;
  }
}

}  // namespace

extern "C" {

// memory
void tb_mem_write(int memory, unsigned address, const svBitVecVal *data, const svBitVecVal *strobe,
                  int burst) {
  Memory &m = memories[memory & 1];
  const uint32_t base = address & ~15u;
  for (uint32_t i = 0; i < 16; i++) {
    if (!((strobe[0] >> i) & 1)) continue;
    m.write(base + i, uint8_t(data[i / 4] >> (8 * (i % 4))));
    auto it = bursts.find(burst);
    if (it != bursts.end()) {
      m.mark(base + i, 1);
      it->second.written.push_back(base + i);
    }
  }
}

void tb_mem_read(int memory, unsigned address, svBitVecVal *data) {
  Memory &m = memories[memory & 1];
  const uint32_t base = address & ~15u;
  for (int w = 0; w < 4; w++) data[w] = 0;
  for (uint32_t i = 0; i < 16; i++) data[i / 4] |= uint32_t(m.read(base + i)) << (8 * (i % 4));
}

int tb_burst_open(int memory, unsigned address, unsigned bytes) {
  WriteBurst b;
  b.memory = memory & 1;
  b.address = address;
  b.bytes = bytes;
  bursts[next_burst] = b;
  return next_burst++;
}

void tb_burst_data_done(int burst) {
  auto it = bursts.find(burst);
  if (it != bursts.end()) it->second.complete = true;
}

// write response sent: its bytes may now be read
void tb_burst_close(int burst) {
  auto it = bursts.find(burst);
  if (it == bursts.end()) return;
  for (uint32_t a : it->second.written) memories[it->second.memory].mark(a, -1);
  bursts.erase(it);
}

// bytes of a read that still wait for a write response
int tb_read_hazard(int memory, unsigned address, unsigned bytes) {
  int hazards = 0;
  for (uint32_t i = 0; i < bytes; i++)
    if (memories[memory & 1].pending(address + i)) hazards++;
  for (const auto &entry : bursts) {
    const WriteBurst &b = entry.second;
    if (b.memory != (memory & 1) || b.complete) continue;
    if (address < b.address + b.bytes && b.address < address + bytes) hazards++;
  }
  return hazards;
}

// reset drops every transaction but keeps the contents
void tb_mem_reset(int memory) {
  for (auto it = bursts.begin(); it != bursts.end();) {
    if (it->second.memory == (memory & 1)) {
      for (uint32_t a : it->second.written) memories[it->second.memory].mark(a, -1);
      it = bursts.erase(it);
    } else {
      ++it;
    }
  }
  memories[memory & 1].clear_pending();
}

void tb_mem_clear(int memory) { memories[memory & 1].clear(); }

unsigned tb_mem_word(int memory, unsigned address) {
  uint8_t b[4];
  for (int i = 0; i < 4; i++) b[i] = memories[memory & 1].read(address + i);
  return get32(b);
}

// jobs
int tb_job_prepare(int slot, int seed, int pattern, int bands, int stripes, int mode, int quality,
                   int cap, int budget, int job_id, int slot_bytes) {
  JobData &job = jobs[slot];
  job = JobData();
  job.bands = uint32_t(bands);
  job.stripes = uint32_t(stripes);
  job.mode = uint32_t(mode);
  job.budget = uint32_t(budget);
  job.job_id = uint32_t(job_id) & 0xFF;
  job.filter = next_filter;
  job.slot_bytes = uint32_t(slot_bytes);
  job.cube_cap = uint32_t(cap);
  job.priority = priority_words;
  next_filter = 0;
  // the sensor sends the scene, the model codes what ingest should make of it
  const int kind = fault_kind;
  fault_kind = 0;
  fill_pattern(job, pattern, uint32_t(seed));
  std::vector<uint16_t> sent = job.samples;
  fault_kind = kind;
  if (kind == 1 || kind == 3) fill_pattern(job, pattern, uint32_t(seed));

  lmj_job_params_t params{};
  params.bands = job.bands;
  params.mode = job.mode;
  params.filter = job.filter;
  params.quality_plane = uint32_t(quality);
  params.cube_cap = uint32_t(cap);
  params.budget = job.budget;
  params.job_id = job.job_id;
  params.slot_bytes = uint32_t(slot_bytes);
  params.engine_id = 0x4C4D0001u;
  std::copy(job.priority.begin(), job.priority.end(), params.priority);

  // the model fills the faulty line itself and sets the header flags
  lmj_line_fault_t fault{uint32_t(kind), uint32_t(fault_line), uint32_t(fault_band), uint32_t(fault_length)};
  const uint32_t faults = kind != 0 && fault_line >= 0 ? 1 : 0;
  std::vector<lmj_line_fault_t> all_faults = more_faults;
  all_faults.insert(all_faults.end(), next_faults.begin(), next_faults.end());
  if (faults) all_faults.insert(all_faults.begin(), fault);
  std::vector<uint32_t> map = badpix_map;
  for (uint32_t word : next_unread) map[word & LMJ_BADPIX_INDEX_MASK] = 0;
  const uint32_t *job_map = next_badpix ? map.data() : nullptr;
  const bool own_ingest = job_map || !next_faults.empty() || !more_faults.empty();
  next_badpix = false;
  next_unread.clear();
  next_faults.clear();
  more_faults.clear();

  uint32_t ring_bytes = 0, descriptors = 0;
  lmj_ingest_counts_t counts{};
  lmj_run_job_map(sent.data(), job.stripes, &params, all_faults.data(), uint32_t(all_faults.size()), job_map,
                  nullptr, 0, &ring_bytes, nullptr, 0, &descriptors, nullptr);
  std::vector<uint8_t> ring(ring_bytes), table(size_t(descriptors) * 16);
  const int status = lmj_run_job_map(sent.data(), job.stripes, &params, all_faults.data(),
                                     uint32_t(all_faults.size()), job_map, ring.data(), ring_bytes, &ring_bytes,
                                     table.data(), descriptors, &descriptors, &counts);
  if (status != 0) return status;
  ingest_counts[job.job_id] = counts;
  job_slots[job.job_id] = slot;
  if (own_ingest) {
    job.stored.resize(sent.size());
    const int stored = lmj_ingest(sent.data(), job.stripes, job.bands, all_faults.data(),
                                  uint32_t(all_faults.size()), job_map, job.stored.data(), nullptr);
    if (stored != 0) return stored;
    job.samples = job.stored;
  }

  for (Expected &old : expected)
    if (old.job_id == job.job_id) old.retired = true;
  for (uint32_t d = 0; d < descriptors; d++) {
    Expected e;
    e.descriptor.assign(table.begin() + 16 * d, table.begin() + 16 * d + 16);
    const uint32_t offset = get32(&e.descriptor[0]);
    const uint32_t length = get32(&e.descriptor[4]);
    e.packet.assign(ring.begin() + offset, ring.begin() + offset + length);
    e.job_id = job.job_id;
    e.stripe = get16(&e.descriptor[9]);
    e.cube = e.descriptor[11];
    e.mode = job.mode;
    e.bands = job.bands;
    e.budget = job.budget;
    e.pattern_slot = uint32_t(slot);
    expected_index[key_of(e.job_id, e.stripe, e.cube)] = expected.size();
    expected.push_back(std::move(e));
  }
  job.sent.swap(sent);
  if (faults) job.fault = fault;
  for (auto it = stripe_samples.begin(); it != stripe_samples.end();)
    it = (it->first >> 32) == job.job_id ? stripe_samples.erase(it) : std::next(it);
  fault_kind = 0;
  fault_line = -1;
  return int(descriptors);
}

void tb_job_filter(int filter) { next_filter = uint32_t(filter); }

// coefficient SNR of a job's decoded lossy cubes, the engine's packets against the model's
void tb_decode_report(int slot) {
  const JobData &job = jobs[slot];
  check(job.decoded_cubes != 0, "job " + std::to_string(job.job_id) + ": no lossy cube decoded");
  if (job.decoded_cubes == 0) return;
  auto snr = [&](uint64_t error) {
    return error ? 10.0 * std::log10(double(job.truth_energy) / double(error)) : 999.0;
  };
  std::printf("decode: job %u, filter %s, %u cubes, coefficient SNR %.2f dB, model %.2f dB\n", job.job_id,
              job.filter ? "9/7" : "5/3", job.decoded_cubes, snr(job.decoded_error), snr(job.model_error));
  check(job.decoded_error == job.model_error,
        "job " + std::to_string(job.job_id) + ": decoded error differs from the model's");
}

void tb_fault(int kind, int line, int band, int length) {
  fault_kind = kind;
  fault_line = line;
  fault_band = band;
  fault_length = length;
}

void tb_fault_more(int kind, int line, int band, int length) {
  check(kind == LMJ_FAULT_LONG || kind == LMJ_FAULT_EXTRA_BANDS,
        "line fault of kind " + std::to_string(kind) + " given beside another, but it changes stored samples");
  more_faults.push_back(lmj_line_fault_t{uint32_t(kind), uint32_t(line), uint32_t(band), uint32_t(length)});
}

unsigned tb_stripe_flags(int job_id, int stripe) { return stripe_flags[key_of(job_id, stripe, 0)]; }

// header bit 2 of the model's packets of a stripe: 1 when set, 0 when clear, -1 for no such stripe
int tb_stripe_saturated(int job_id, int stripe) {
  auto found = expected_index.find(key_of(uint32_t(job_id), uint32_t(stripe), 0));
  if (found == expected_index.end()) return -1;
  const std::vector<uint8_t> &packet = expected[found->second].packet;
  return packet.size() > 28 && (packet[28] & 4) != 0 ? 1 : 0;
}

int tb_sample(int slot, int line, int band, int pixel) {
  const JobData &job = jobs[slot];
  const size_t index = (size_t(line) * job.bands + unsigned(band)) * kPixels + unsigned(pixel);
  return index < job.sent.size() ? job.sent[index] : 8192;
}

// consumer: take the descriptor at ring index, check it and its packet, return the packet length
int tb_consume(unsigned desc_base, unsigned desc_count, unsigned desc_index, unsigned dring_base,
               unsigned dring_size, int expect_error) {
  Memory &mass = memories[1];
  std::vector<uint8_t> d(16);
  const uint32_t desc_address = desc_base + 16 * (desc_index & (desc_count - 1));
  for (uint32_t i = 0; i < 16; i++) d[i] = mass.read(desc_address + i);
  const uint32_t start = get32(&d[0]);
  const uint32_t length = get32(&d[4]);
  const uint32_t job = d[8], stripe = get16(&d[9]), cube = d[11], flags = d[12];
  const std::string id = "descriptor " + std::to_string(desc_index) + " (job " + std::to_string(job) +
                         " stripe " + std::to_string(stripe) + " cube " + std::to_string(cube) + ")";

  check(start == ring_written, id + ": ring offset " + hex(start) + ", expected " + hex(ring_written));
  check(d[13] == 0 && d[14] == 0 && d[15] == 0 && (flags & ~7u) == 0, id + ": reserved bits set");
  const bool sane_length = length >= 48 && length % 16 == 0 && length <= dring_size;
  check(sane_length, id + ": packet length " + std::to_string(length));
  if (!sane_length) return -1;

  std::vector<uint8_t> packet(length);
  for (uint32_t i = 0; i < length; i++) packet[i] = mass.read(dring_base + ((start + i) & (dring_size - 1)));
  ring_written += length;

  // order: stripes in order, cubes in order within a stripe
  const int64_t order = int64_t(key_of(job, stripe, cube));
  auto found = expected_index.find(key_of(job, stripe, cube));
  check(found != expected_index.end(), id + ": no such packet expected");
  if (found == expected_index.end()) return int(length);
  Expected &e = expected[found->second];
  check(!e.seen, id + ": published twice");
  check(!e.dropped, id + ": published from a stripe the engine dropped");
  e.seen = true;
  if (last_order_key >= 0 && (order >> 32) == (last_order_key >> 32))
    check(order > last_order_key, id + ": out of order");
  last_order_key = order;
  stripe_bytes[key_of(job, stripe, 0)] += length;
  stripe_packets[key_of(job, stripe, 0)]++;

  // a packet write answered with an error leaves its bytes undefined
  if (expect_error) {
    flag_stripe(e, "error response to a packet write");
    std::vector<uint8_t> want = e.descriptor;
    std::vector<uint8_t> seen_desc = d;
    want[0] = want[1] = want[2] = want[3] = seen_desc[0] = seen_desc[1] = seen_desc[2] = seen_desc[3] = 0;
    check(flags & 1, id + ": error bit not set after an error response");
    seen_desc[12] &= ~1u;
    check(seen_desc == want, id + ": descriptor differs from the model");
    return int(length);
  }

  // packet checks independent of the model
  check(get32(&packet[0]) == kPacketMagic, id + ": packet magic " + hex(get32(&packet[0])));
  const uint32_t payload = get32(&packet[20]);
  const uint32_t padded = (payload + 15) & ~15u;
  check(48 + padded == length, id + ": payload " + std::to_string(payload) + " in length " + std::to_string(length));
  if (48 + padded == length) {
    check(lmj_crc32(packet.data(), length - 4) == get32(&packet[length - 4]), id + ": CRC");
    check(get32(&packet[length - 12]) == payload, id + ": trailer length");
  }

  const FlagRule *rule = find_rule(job, stripe, cube);
  if (rule && 48 + padded == length) {
    check_flagged(e, d, packet, *rule, id);
    stripe_flags[key_of(job, stripe, 0)] |= packet[28];
    return int(length);
  }

  // descriptor and packet against the model
  std::vector<uint8_t> want = e.descriptor;
  want[0] = want[1] = want[2] = want[3] = 0;
  std::vector<uint8_t> seen_desc = d;
  seen_desc[0] = seen_desc[1] = seen_desc[2] = seen_desc[3] = 0;

  stripe_flags[key_of(job, stripe, 0)] |= packet[28];
  const std::vector<uint8_t> &seen_packet = packet;
  const std::vector<uint8_t> &want_packet = e.packet;
  bool same = seen_packet == want_packet;
  if (!same) {
    size_t first = 0;
    while (first < std::min(seen_packet.size(), want_packet.size()) && seen_packet[first] == want_packet[first])
      first++;
    check(false, id + ": packet differs from the model at byte " + std::to_string(first) + " of " +
                     std::to_string(e.packet.size()) + " (length " + std::to_string(length) + ")");
  } else {
    passed_count++;
  }
  if (48 + padded == length) check_decoding(e, packet);
  return int(length);
}

// trailer flags that the packets of a stripe (cube -1) or of one cube must carry (optional 0), may
// carry in part or whole over the model's data (1), may carry over undefined data (2), must carry
// over the model's data (3), or must carry over samples that may have moved, so that the header's
// fill and line fault flags may be set as well (4)
void tb_expect_flags(int job_id, int stripe, int cube, int flags, int optional) {
  const uint32_t which = cube < 0 ? kWholeStripe : uint32_t(cube);
  flag_rules[rule_key(uint32_t(job_id), uint32_t(stripe), which)] =
      FlagRule{uint32_t(flags), optional == 1 || optional == 2, optional == 1 || optional == 3, optional == 4};
}

// The hull record of a lossless cube in LPDDR against the model's. A cut record must keep the
// model's header apart from the point count and hold the start point alone.
void tb_hull_check(int job_id, int stripe, int cube, unsigned address, int cut) {
  auto found = expected_index.find(key_of(uint32_t(job_id), uint32_t(stripe), uint32_t(cube)));
  const std::string name = "job " + std::to_string(job_id) + " stripe " + std::to_string(stripe) + " cube " +
                           std::to_string(cube) + " hull record";
  check(found != expected_index.end(), name + ": no such cube expected");
  if (found == expected_index.end()) return;
  const Expected &e = expected[found->second];
  check(e.mode == LMJ_MODE_LOSSLESS, name + ": only lossless records are checked");
  if (e.mode != LMJ_MODE_LOSSLESS) return;
  JobData &job = jobs[e.pattern_slot];

  std::vector<int32_t> coefs(LMJ_CUBE_COEFS);
  uint32_t saturated = 0;
  lmj_extract_cube(stripe_mallat(job, e.stripe).data(), job.bands, e.cube, coefs.data(), &saturated);
  lmj_cube_params_t params{};
  params.mode = LMJ_MODE_LOSSLESS;
  params.slot_bytes = job.slot_bytes;
  params.saturated = saturated;
  std::vector<uint8_t> stream(job.slot_bytes), want(LMJ_HULL_RECORD_BYTES, 0);
  lmj_cube_result_t result{};
  lmj_encode_cube(coefs.data(), &params, stream.data(), uint32_t(stream.size()), want.data(), &result);

  std::vector<uint8_t> seen(LMJ_HULL_RECORD_BYTES);
  for (uint32_t i = 0; i < seen.size(); i++) seen[i] = memories[0].read(address + i);
  std::printf("%s: %u points, model %u\n", name.c_str(), seen[4], result.hull_points);
  if (!cut) {
    check(std::equal(want.begin(), want.begin() + result.record_bytes, seen.begin()),
          name + ": differs from the model");
    return;
  }
  bool header = true;
  for (int i = 0; i < 16; i++) header = header && (i == 4 || seen[i] == want[i]);
  check(header, name + ": header other than the point count differs from the model");
  check(seen[4] == 1, name + ": " + std::to_string(seen[4]) + " points after the cut, expected the start point alone");
  check(std::all_of(seen.begin() + 16, seen.begin() + 32, [](uint8_t b) { return b == 0; }),
        name + ": first point is not the start point");
}

// packets of a job not seen; stripes in the list of dropped ones are excused
int tb_missing(int job_id, int report) {
  int missing = 0;
  for (const Expected &e : expected) {
    if (e.job_id != (uint32_t(job_id) & 0xFF) || e.seen || e.retired || e.dropped) continue;
    missing++;
    if (report) check(false, where(e) + ": packet never published");
  }
  if (report && missing == 0) passed_count++;
  return missing;
}

// fixed-rate budget use of every stripe of a job, printed, and checked against 97 to 100% on request
void tb_budget_report(int job_id, int check_fill) {
  for (const auto &entry : stripe_bytes) {
    if ((entry.first >> 32) != (uint32_t(job_id) & 0xFF)) continue;
    const uint32_t stripe = uint32_t(entry.first >> 8) & 0xFFFF;
    auto found = expected_index.find(key_of(job_id, stripe, 0));
    if (found == expected_index.end()) continue;
    const Expected &e = expected[found->second];
    if (e.mode != LMJ_MODE_FIXED_RATE || e.budget == 0) continue;
    std::printf("budget: job %d stripe %u used %u of %u bytes (%.1f%%) in %u packets\n", job_id, stripe,
                entry.second, e.budget, 100.0 * entry.second / e.budget, stripe_packets[entry.first]);
    if (check_fill)
      check(uint64_t(entry.second) * 100 >= uint64_t(e.budget) * 97 && entry.second <= e.budget,
            "job " + std::to_string(job_id) + " stripe " + std::to_string(stripe) + ": budget use " +
                std::to_string(entry.second) + " of " + std::to_string(e.budget) + " bytes, outside 97 to 100%");
  }
}

// packets of one stripe the consumer has taken
int tb_stripe_published(int job_id, int stripe) {
  int count = 0;
  for (const Expected &e : expected)
    if (e.job_id == (uint32_t(job_id) & 0xFF) && e.stripe == uint32_t(stripe) && !e.retired && e.seen) count++;
  return count;
}

// published packets of a job (what 0), those cut short of their stream (1) and those with the
// slot overflow flag (2)
int tb_job_count(int job_id, int what) {
  int count = 0;
  for (const Expected &e : expected) {
    if (e.job_id != (uint32_t(job_id) & 0xFF) || e.retired || !e.seen) continue;
    const uint8_t *p = e.packet.data();
    if (what == 0 || (what == 1 && get32(p + 20) < get32(p + 24)) || (what == 2 && (p[28] & 8) != 0)) count++;
  }
  return count;
}

// a stripe the engine dropped is not expected, and none of its packets may appear later
void tb_drop_stripe(int job_id, int stripe) {
  for (Expected &e : expected)
    if (e.job_id == (uint32_t(job_id) & 0xFF) && e.stripe == uint32_t(stripe) && !e.retired) e.dropped = true;
}

// largest top plane count over the cubes of a prepared job
int tb_job_top_plane(int job_id) {
  int top = -1;
  for (const Expected &e : expected)
    if (e.job_id == (uint32_t(job_id) & 0xFF) && !e.retired && e.packet.size() > 13) top = std::max(top, int(e.packet[13]));
  return top;
}

// ring bytes of the job's expected packets that come before (stripe, cube)
int tb_packet_offset(int job_id, int stripe, int cube) {
  long long bytes = 0;
  for (const Expected &e : expected)
    if (e.job_id == (uint32_t(job_id) & 0xFF) && !e.retired &&
        (e.stripe < uint32_t(stripe) || (e.stripe == uint32_t(stripe) && e.cube < uint32_t(cube))))
      bytes += (long long)e.packet.size();
  return int(bytes);
}

// bus word (16 bytes, address order from bit 0) of an expected packet, or 0 past its end
int tb_packet_word(int job_id, int stripe, int cube, int index, svBitVecVal *word) {
  for (int w = 0; w < 4; w++) word[w] = 0;
  auto found = expected_index.find(key_of(uint32_t(job_id), uint32_t(stripe), uint32_t(cube)));
  if (found == expected_index.end() || index < 0) return 0;
  const std::vector<uint8_t> &packet = expected[found->second].packet;
  const size_t first = size_t(index) * 16;
  if (first + 16 > packet.size()) return 0;
  for (size_t i = 0; i < 16; i++) word[i / 4] |= uint32_t(packet[first + i]) << (8 * (i % 4));
  return 1;
}

// after an abort the ring continues at DRING_WR, past packets that were never published
void tb_ring_resync(unsigned written) {
  ring_written = written;
  last_order_key = -1;
}

void tb_ring_reset() {
  ring_written = 0;
  last_order_key = -1;
}

unsigned tb_ring_written() { return ring_written; }

void tb_forget_jobs() {
  expected.clear();
  expected_index.clear();
  stripe_bytes.clear();
  stripe_packets.clear();
  stripe_flags.clear();
  flag_rules.clear();
  jobs.clear();
  job_slots.clear();
  stripe_samples.clear();
}

// Samples of a lossless job compared with the sensor's, with every stripe left out and why. A
// stripe whose packets were all published, none with an error flag, must have been compared,
// and whole_stripes, when not negative, is how many such stripes the test expects.
int tb_samples_report(int job_id, int whole_stripes) {
  const uint32_t id = uint32_t(job_id) & 0xFF;
  struct Published {
    uint32_t packets = 0;
    uint32_t seen = 0;
    bool dropped = false;
  };
  std::map<uint32_t, Published> stripes;
  uint32_t bands = 0;
  bool lossless = false;
  for (const Expected &e : expected) {
    if (e.job_id != id || e.retired) continue;
    Published &p = stripes[e.stripe];
    p.packets++;
    p.seen += e.seen ? 1 : 0;
    p.dropped = p.dropped || e.dropped;
    bands = e.bands;
    lossless = e.mode == LMJ_MODE_LOSSLESS;
  }
  const std::string job = "job " + std::to_string(id);
  check(lossless, job + ": sample check asked for a job that is not lossless");
  if (!lossless) return 0;

  uint64_t compared = 0;
  uint32_t whole = 0;
  for (const auto &entry : stripes) {
    const uint32_t stripe = entry.first;
    const Published &p = entry.second;
    auto found = stripe_samples.find(key_of(id, stripe, 0));
    const StripeSamples *s = found == stripe_samples.end() ? nullptr : &found->second;
    if (s && s->checked) compared += s->compared;
    if (p.dropped) {
      std::printf("samples: %s stripe %u dropped, no sample check\n", job.c_str(), stripe);
      continue;
    }
    if (s && !s->flagged.empty()) {
      std::printf("samples: %s stripe %u flagged (%s), no sample check\n", job.c_str(), stripe, s->flagged.c_str());
      continue;
    }
    if (p.seen < p.packets) {
      std::printf("samples: %s stripe %u incomplete, %u of %u packets published, no sample check\n", job.c_str(),
                  stripe, p.seen, p.packets);
      continue;
    }
    whole++;
  }
  const uint64_t stripe_samples_count = uint64_t(kLines) * bands * kPixels;
  std::printf("samples: %s, %llu samples compared in %u of %zu stripes\n", job.c_str(), (unsigned long long)compared,
              uint32_t(compared / stripe_samples_count), stripes.size());
  check(compared == whole * stripe_samples_count, job + ": " + std::to_string(compared) +
                                                     " samples compared, expected " + std::to_string(whole) +
                                                     " stripes of " + std::to_string(stripe_samples_count));
  if (whole_stripes >= 0)
    check(whole == uint32_t(whole_stripes), job + ": " + std::to_string(whole) +
                                                " stripes published whole and unflagged, expected " +
                                                std::to_string(whole_stripes));
  return int(compared);
}

void tb_samples_summary() {
  std::printf("samples: %llu compared in %u lossless stripes\n", (unsigned long long)samples_compared,
              stripes_compared);
}

void tb_corrupt_coefficient(int cubes) { corrupt_cubes = cubes; }

void tb_check(svBit condition, const char *what) { check(condition != 0, what); }
unsigned tb_passed() { return passed_count; }
unsigned tb_failed() { return failed_count; }

// seeded generator shared by every harness model
static unsigned long long rng_state = 0x243F6A8885A308D3ull;
void tb_seed(int seed) { rng_state = 0x9E3779B97F4A7C15ull * unsigned(seed) + 0x243F6A8885A308D3ull; }
unsigned tb_random(unsigned bound) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  z ^= z >> 31;
  return bound ? unsigned(z % bound) : unsigned(z);
}

// bad-pixel map, kept as software writes it, element by element through the register header
void tb_badpix_clear() { std::fill(badpix_map.begin(), badpix_map.end(), 0u); }

void tb_badpix_mark(int band, int first, int last) {
  for (int pixel = first; pixel <= last; pixel++)
    badpix_map[LMJ_BADPIX_WORD(band, pixel) & LMJ_BADPIX_INDEX_MASK] |= LMJ_BADPIX_BIT(pixel);
}

void tb_badpix_unmark(int band, int first, int last) {
  for (int pixel = first; pixel <= last; pixel++)
    badpix_map[LMJ_BADPIX_WORD(band, pixel) & LMJ_BADPIX_INDEX_MASK] &= ~LMJ_BADPIX_BIT(pixel);
}

// Clusters of bad elements up to 9 pixels wide and 3 bands high, drawn until about permille /
// 1000 of the elements of bands [0, bands) are bad. Returns the bad elements.
int tb_badpix_clusters(int bands, int permille) {
  const uint32_t target = uint32_t(bands) * kPixels * uint32_t(permille) / 1000;
  uint32_t bad = 0;
  while (bad < target) {
    const int band = int(tb_random(unsigned(bands)));
    const int pixel = int(tb_random(kPixels));
    const int width = 1 + int(tb_random(9));
    const int height = 1 + int(tb_random(3));
    for (int b = band; b < std::min(band + height, bands); b++)
      tb_badpix_mark(b, pixel, std::min(pixel + width, int(kPixels)) - 1);
    bad = 0;
    for (int b = 0; b < bands; b++)
      for (uint32_t w = 0; w < kPixels / 32; w++) bad += uint32_t(__builtin_popcount(badpix_map[LMJ_BADPIX_WORD(b, 32 * w)]));
  }
  return int(bad);
}

unsigned tb_badpix_word(int index) { return badpix_map[unsigned(index) & LMJ_BADPIX_INDEX_MASK]; }

// the next prepared job has JOB_MODE bit 24 set
void tb_badpix_next(int enable) { next_badpix = enable != 0; }

// a map word that the next prepared job reads with an uncorrectable error, so none of its
// elements is replaced
void tb_badpix_unread(int index) { next_unread.push_back(unsigned(index)); }

// one more line fault of the next prepared job, beside the one of tb_fault
void tb_line_fault(int kind, int line, int band, int length) {
  next_faults.push_back(lmj_line_fault_t{uint32_t(kind), uint32_t(line), uint32_t(band), uint32_t(length)});
}

// the model's STAT_FILLED (what 0) or STAT_REPLACED (1) for a prepared job
unsigned tb_ingest_count(int job_id, int what) {
  auto found = ingest_counts.find(uint32_t(job_id) & 0xFF);
  if (found == ingest_counts.end()) return 0xFFFFFFFFu;
  return what ? found->second.replaced : found->second.filled;
}

// region-of-interest priority table of the next prepared job
void tb_weights_clear() { priority_words.fill(0); }

void tb_weights_set(int segment, unsigned value) {
  check(segment >= 0 && segment < int(LMJ_CUBE_PRIORITY_REGS), "CUBE_PRIORITY_" + std::to_string(segment) + " set");
  if (segment >= 0 && segment < int(LMJ_CUBE_PRIORITY_REGS)) priority_words[size_t(segment)] = value;
}

unsigned tb_weights_word(int segment) {
  check(segment >= 0 && segment < int(LMJ_CUBE_PRIORITY_REGS), "CUBE_PRIORITY_" + std::to_string(segment) + " read");
  return segment >= 0 && segment < int(LMJ_CUBE_PRIORITY_REGS) ? priority_words[size_t(segment)] : 0;
}

// cap_w of a prepared job in quarter shares, 0xFFFFFFFF for an unknown job or w
unsigned tb_weight_cap(int job_id, int w) {
  const JobData *job = job_of(uint32_t(job_id));
  uint32_t caps[4] = {0, 0, 0, 0};
  const bool known = job && w >= 0 && w <= int(LMJ_PRIORITY_MAX) &&
                     lmj_priority_caps(job->priority.data(), job->bands, job->cube_cap, caps) == 0;
  check(known, "cap of priority " + std::to_string(w) + " asked for job " + std::to_string(job_id) +
                   ", which is not prepared");
  return known ? caps[w] : 0xFFFFFFFFu;
}

// payload length of the model's packet of a cube, -1 when there is none
int tb_cube_payload(int job_id, int stripe, int cube) {
  const Expected *e = expected_of(uint32_t(job_id), uint32_t(stripe), uint32_t(cube));
  return e ? int(get32(&e->packet[LMJ_HEADER_PAYLOAD_LENGTH])) : -1;
}

// PSNR of the cube decoded from the model's packet against its exact coefficients, with the
// largest magnitude of the cube as the peak. 999 stands for an exact cube, and -1000 for a cube
// with no packet.
double tb_cube_psnr(int job_id, int stripe, int cube) {
  const Expected *e = expected_of(uint32_t(job_id), uint32_t(stripe), uint32_t(cube));
  check(e != nullptr, "PSNR asked for job " + std::to_string(job_id) + " stripe " + std::to_string(stripe) +
                          " cube " + std::to_string(cube) + ", which has no packet");
  if (!e) return -1000.0;
  JobData &job = jobs[e->pattern_slot];
  check(job.job_id == e->job_id, where(*e) + ": its slot holds another job, no PSNR");
  if (job.job_id != e->job_id) return -1000.0;
  std::vector<int32_t> truth(LMJ_CUBE_COEFS), decoded(LMJ_CUBE_COEFS);
  uint32_t saturated = 0, decisions = 0, passes = 0;
  lmj_extract_cube(stripe_mallat(job, e->stripe).data(), job.bands, e->cube, truth.data(), &saturated);
  const uint8_t *packet = e->packet.data();
  lmj_decode_prefix(packet + LMJ_PACKET_HEADER_BYTES, get32(packet + LMJ_HEADER_PAYLOAD_LENGTH),
                    packet[LMJ_HEADER_TOP_PLANES], packet[LMJ_HEADER_PASSES], decoded.data(), &decisions, &passes);

  const uint64_t error = squared_error(truth, decoded);
  if (error == 0) return 999.0;
  int64_t peak = 0;
  for (int32_t value : truth) peak = std::max<int64_t>(peak, value < 0 ? -int64_t(value) : value);
  check(peak > 0, where(*e) + ": a cube of zeros decodes to nonzero coefficients");
  if (peak == 0) return -1000.0;
  const double mse = double(error) / LMJ_CUBE_COEFS;
  return 10.0 * std::log10(double(peak) * double(peak) / mse);
}

// Hull segments of a fixed-rate stripe whose bin b + 16w passed 767. The cubes are coded again at
// their own caps and allocated from their hull records, and the payloads must match the packets
// of the prepared job. -1 for a stripe that was not prepared or is not fixed rate.
int tb_clamped_segments(int job_id, int stripe) {
  const std::string name = "job " + std::to_string(job_id) + " stripe " + std::to_string(stripe) + " clamped segments";
  const Expected *first = expected_of(uint32_t(job_id), uint32_t(stripe), 0);
  check(first && first->mode == LMJ_MODE_FIXED_RATE, name + ": no fixed-rate stripe prepared");
  if (!first || first->mode != LMJ_MODE_FIXED_RATE) return -1;
  JobData &job = jobs[first->pattern_slot];
  check(job.job_id == first->job_id, name + ": the job's slot holds another job");
  if (job.job_id != first->job_id) return -1;

  uint32_t caps[4] = {0, 0, 0, 0};
  lmj_priority_caps(job.priority.data(), job.bands, job.cube_cap, caps);
  const uint32_t share = (job.budget / job.bands) & ~15u;
  const uint32_t limit = share < 48 ? 0 : share - 48;
  std::vector<uint8_t> records(size_t(job.bands) * LMJ_HULL_RECORD_BYTES, 0), weights(job.bands);
  std::vector<uint8_t> stream(job.slot_bytes);
  std::vector<int32_t> coefs(LMJ_CUBE_COEFS);
  for (uint32_t c = 0; c < job.bands; c++) {
    const uint32_t w = priority_of(job, c);
    uint32_t saturated = 0;
    lmj_extract_cube(stripe_mallat(job, uint32_t(stripe)).data(), job.bands, c, coefs.data(), &saturated);
    lmj_cube_params_t params{};
    params.mode = LMJ_MODE_FIXED_RATE;
    params.cap_bytes = uint32_t(std::min<uint64_t>(uint64_t(caps[w]) * limit / 4, 0xFFFFFFFFu));
    params.slot_bytes = job.slot_bytes;
    params.saturated = saturated;
    lmj_cube_result_t result{};
    lmj_encode_cube(coefs.data(), &params, stream.data(), uint32_t(stream.size()),
                    &records[size_t(c) * LMJ_HULL_RECORD_BYTES], &result);
    weights[c] = uint8_t(w);
  }

  lmj_alloc_result_t alloc{};
  std::vector<uint32_t> payloads(job.bands);
  const int status = lmj_allocate_stripe_weighted(records.data(), job.bands, job.budget, weights.data(), &alloc,
                                                  payloads.data(), nullptr);
  bool same = status == 0;
  for (uint32_t c = 0; same && c < job.bands; c++)
    same = tb_cube_payload(job_id, stripe, int(c)) == int(payloads[c]);
  check(same, name + ": the allocation from the hull records differs from the prepared packets");
  std::printf("%s: %u, threshold %u\n", name.c_str(), alloc.clamped, alloc.threshold);
  return status == 0 ? int(alloc.clamped) : -1;
}

}  // extern "C"
