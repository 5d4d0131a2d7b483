#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "../model/lmj_model.h"
#include "../model/model.hpp"
#include "svdpi.h"

extern "C" {
void tb_check(svBit condition, const char *what);
unsigned tb_mem_word(int memory, unsigned address);
}

namespace {

constexpr uint32_t kLines = 32;
constexpr uint32_t kPixels = 512;
constexpr int kMassMemory = 1;

struct CubeStream {
  lmj::CubeResult result;
  uint32_t flush_start = 0;
};

struct Cut {
  uint32_t stripe;
  uint32_t cube;
  uint32_t payload;
  uint32_t flush_start;
  uint32_t stream;
};

struct Plan {
  int seed = -1;
  uint32_t bands = 0;
  uint32_t stripes = 0;
  uint32_t cube_cap = 0;
  uint32_t budget = 0;
  std::vector<std::vector<std::vector<int32_t>>> coefs;  // [stripe][cube]
  std::map<uint32_t, std::vector<std::vector<CubeStream>>> streams;  // cap bytes -> [stripe][cube]
  std::vector<std::vector<uint32_t>> payloads;                      // [stripe][cube] at the last budget
  std::vector<Cut> cuts;
};

Plan plan;

const std::vector<std::vector<CubeStream>> &streams_at(uint32_t cap_bytes) {
  auto found = plan.streams.find(cap_bytes);
  if (found != plan.streams.end()) return found->second;
  std::vector<std::vector<CubeStream>> &all = plan.streams[cap_bytes];
  all.resize(plan.stripes);
  for (uint32_t s = 0; s < plan.stripes; s++) {
    for (uint32_t c = 0; c < plan.bands; c++) {
      lmj::CubeParams params;
      params.mode = lmj::kFixedRate;
      params.cap_bytes = cap_bytes;
      CubeStream stream;
      stream.result = lmj::encode_cube(plan.coefs[s][c], params);
      stream.flush_start = stream.result.flush_start;
      all[s].push_back(std::move(stream));
    }
  }
  return all;
}

std::string cube_name(uint32_t stripe, uint32_t cube) {
  return "flush_cut stripe " + std::to_string(stripe) + " cube " + std::to_string(cube);
}

uint32_t packet_word(unsigned address) { return tb_mem_word(kMassMemory, address); }

void check(bool condition, const std::string &what) { tb_check(condition ? 1 : 0, what.c_str()); }

}  // namespace

extern "C" {

// payload lengths of a fixed-rate scene job at one budget; returns how many cubes end inside their flush
int tb_flush_plan(int seed, int bands, int stripes, int cube_cap, int budget) {
  if (bands <= 0 || stripes <= 0) return -1;
  if (plan.seed != seed || plan.bands != uint32_t(bands) || plan.stripes != uint32_t(stripes)) {
    plan = Plan();
    plan.seed = seed;
    plan.bands = uint32_t(bands);
    plan.stripes = uint32_t(stripes);
    const std::vector<uint16_t> samples = lmj::scene(uint32_t(seed), plan.bands, plan.stripes * kLines);
    lmj::JobParams job;
    job.bands = plan.bands;
    plan.coefs.resize(plan.stripes);
    for (uint32_t s = 0; s < plan.stripes; s++) {
      const lmj::Volume v = lmj::transform_stripe(samples, size_t(s) * kLines * plan.bands * kPixels, job);
      for (uint32_t c = 0; c < plan.bands; c++) {
        bool clipped = false;
        plan.coefs[s].push_back(lmj::extract_cube(v, int(c), clipped));
      }
    }
  }
  plan.cube_cap = uint32_t(cube_cap);
  plan.budget = uint32_t(budget);

  lmj::JobParams job;
  job.bands = plan.bands;
  job.mode = lmj::kFixedRate;
  job.cube_cap = plan.cube_cap;
  job.budget = plan.budget;
  const std::vector<std::vector<CubeStream>> &all = streams_at(lmj::stripe_share(job).cap_bytes);

  plan.cuts.clear();
  plan.payloads.assign(plan.stripes, {});
  for (uint32_t s = 0; s < plan.stripes; s++) {
    std::vector<lmj::CutPoints> points;
    for (const CubeStream &stream : all[s]) points.push_back(lmj::cut_points(stream.result.hull, stream.result.stream_bytes));
    const lmj::RateAllocation alloc = lmj::allocate_stripe(points, plan.budget);
    plan.payloads[s] = alloc.payload;
    for (uint32_t c = 0; c < plan.bands; c++) {
      const CubeStream &stream = all[s][c];
      const uint32_t payload = alloc.payload[c];
      if (payload > stream.flush_start && payload < stream.result.stream_bytes)
        plan.cuts.push_back(Cut{s, c, payload, stream.flush_start, stream.result.stream_bytes});
    }
  }
  return int(plan.cuts.size());
}

void tb_flush_cut(int index, int *stripe, int *cube, int *payload, int *flush_start, int *stream) {
  const Cut &cut = plan.cuts.at(size_t(index));
  *stripe = int(cut.stripe);
  *cube = int(cut.cube);
  *payload = int(cut.payload);
  *flush_start = int(cut.flush_start);
  *stream = int(cut.stream);
}

// the plan against the model's own run of the job: same payloads, same stream lengths, same flush bytes
void tb_flush_confirm(int job_id) {
  lmj::JobParams job;
  job.bands = plan.bands;
  job.mode = lmj::kFixedRate;
  job.cube_cap = plan.cube_cap;
  job.budget = plan.budget;
  job.job_id = uint32_t(job_id) & 0xFF;
  const std::vector<uint16_t> samples = lmj::scene(uint32_t(plan.seed), plan.bands, plan.stripes * kLines);
  const lmj::JobOutput out = lmj::run_job(samples, plan.stripes, job);
  const std::vector<std::vector<CubeStream>> &all = streams_at(lmj::stripe_share(job).cap_bytes);

  bool same = out.descriptors.size() == size_t(16) * plan.stripes * plan.bands;
  for (size_t d = 0; same && d < out.descriptors.size() / 16; d++) {
    const uint8_t *descriptor = &out.descriptors[16 * d];
    const uint32_t offset = descriptor[0] | (descriptor[1] << 8) | (descriptor[2] << 16) | (uint32_t(descriptor[3]) << 24);
    const uint32_t stripe = descriptor[9] | (descriptor[10] << 8);
    const uint32_t cube = descriptor[11];
    const uint8_t *packet = &out.ring[offset];
    const uint32_t payload = packet[20] | (packet[21] << 8) | (packet[22] << 16) | (uint32_t(packet[23]) << 24);
    const uint32_t stream = packet[24] | (packet[25] << 8) | (packet[26] << 16) | (uint32_t(packet[27]) << 24);
    const CubeStream &mine = all.at(stripe).at(cube);
    same = payload == plan.payloads[stripe][cube] && stream == mine.result.stream_bytes;
  }
  check(same, "flush_cut: planned payload and stream lengths differ from the model's job");
}

// the engine's packet of a cut cube, read from mass memory, decoded by the model decoder
void tb_flush_decode(unsigned packet_address, int index) {
  const Cut &cut = plan.cuts.at(size_t(index));
  const std::string name = cube_name(cut.stripe, cut.cube);
  std::vector<uint8_t> header(32);
  for (uint32_t i = 0; i < 32; i += 4) {
    const uint32_t word = packet_word(packet_address + i);
    for (uint32_t b = 0; b < 4; b++) header[i + b] = uint8_t(word >> (8 * b));
  }
  const uint32_t stripe = header[9] | (header[10] << 8);
  const uint32_t payload = header[20] | (header[21] << 8) | (header[22] << 16) | (uint32_t(header[23]) << 24);
  const uint32_t stream = header[24] | (header[25] << 8) | (header[26] << 16) | (uint32_t(header[27]) << 24);
  const bool placed = stripe == cut.stripe && header[11] == cut.cube && payload == cut.payload && stream == cut.stream;
  check(placed, name + ": engine packet header gives stripe " + std::to_string(stripe) + " cube " +
                       std::to_string(header[11]) + " payload " + std::to_string(payload) + " stream " +
                       std::to_string(stream) + ", planned payload " + std::to_string(cut.payload) + " of " +
                       std::to_string(cut.stream));
  if (!placed) return;

  std::vector<uint8_t> bytes((payload + 3) & ~3u);
  for (uint32_t i = 0; i < bytes.size(); i += 4) {
    const uint32_t word = packet_word(packet_address + 32 + i);
    for (uint32_t b = 0; b < 4; b++) bytes[i + b] = uint8_t(word >> (8 * b));
  }
  bytes.resize(payload);

  // the cut payload must settle a prefix of the coder's decisions, no fewer than the bytes before the flush
  lmj::JobParams job;
  job.bands = plan.bands;
  job.mode = lmj::kFixedRate;
  job.cube_cap = plan.cube_cap;
  job.budget = plan.budget;
  const CubeStream &full = streams_at(lmj::stripe_share(job).cap_bytes).at(cut.stripe).at(cut.cube);
  const lmj::CubeResult &r = full.result;
  const lmj::DecodeResult cut_decode = lmj::decode_prefix(bytes.data(), bytes.size(), header[13], header[14]);
  const lmj::DecodeResult before_flush = lmj::decode_prefix(r.emitted.data(), cut.flush_start, r.top, r.passes);
  const lmj::DecodeResult whole = lmj::decode_prefix(r.emitted.data(), r.stream_bytes, r.top, r.passes);
  const auto prefix = [](const std::vector<lmj::Decision> &part, const std::vector<lmj::Decision> &of) {
    return part.size() <= of.size() && std::equal(part.begin(), part.end(), of.begin());
  };
  check(header[13] == r.top && header[14] == r.passes, name + ": header plane or pass count");
  check(prefix(cut_decode.decisions, r.decisions),
           name + ": cut payload decodes to decisions the coder did not make");
  check(cut_decode.decisions.size() >= before_flush.decisions.size(),
           name + ": cut payload decodes " + std::to_string(cut_decode.decisions.size()) +
               " decisions, fewer than the " + std::to_string(before_flush.decisions.size()) +
               " of the bytes before the flush");
  check(whole.passes == r.passes && whole.decisions.size() >= cut_decode.decisions.size(),
           name + ": whole stream does not decode every pass");
  check(lmj::distortion_of(plan.coefs[cut.stripe][cut.cube], cut_decode.coefs) >=
               lmj::distortion_of(plan.coefs[cut.stripe][cut.cube], whole.coefs),
           name + ": cut payload has less distortion than the whole stream");
  std::printf("flush_cut: stripe %u cube %u payload %u, flush from byte %u, stream %u bytes, %zu of %zu decisions "
              "(%zu before the flush)\n",
              cut.stripe, cut.cube, payload, cut.flush_start, cut.stream, cut_decode.decisions.size(),
              whole.decisions.size(), before_flush.decisions.size());
}

}  // extern "C"
