#include <cstdint>
#include <cstring>
#include <vector>

#include "../../model/lmj_model.h"
#include "svdpi.h"

namespace {

constexpr uint32_t kLines = 32;
constexpr uint32_t kPixels = 512;

lmj_job_params_t job{};
std::vector<uint16_t> stripe_samples;
std::vector<uint8_t> ring;
std::vector<uint8_t> descriptors;
uint32_t packet_count = 0;

void put32(uint8_t *b, uint32_t v) {
  for (int i = 0; i < 4; i++) b[i] = uint8_t(v >> (8 * i));
}

}  // namespace

extern "C" {

void sb_job(int bands, int mode, int quality, int cap, int budget, int job_id, int slot_bytes) {
  job = lmj_job_params_t{};
  job.bands = uint32_t(bands);
  job.mode = uint32_t(mode);
  job.quality_plane = uint32_t(quality);
  job.cube_cap = uint32_t(cap);
  job.budget = uint32_t(budget);
  job.job_id = uint32_t(job_id);
  job.slot_bytes = uint32_t(slot_bytes);
  job.engine_id = 0x4C4D0001u;
  stripe_samples.assign(size_t(kLines) * job.bands * kPixels, 8192);
}

void sb_sample(int line, int band, int pixel, int value) {
  const size_t index = (size_t(line) * job.bands + unsigned(band)) * kPixels + unsigned(pixel);
  if (index < stripe_samples.size()) stripe_samples[index] = uint16_t(value);
}

// codes the stripe held, renumbered as stripe s of the job; returns the packet count
int sb_code(int stripe, int last) {
  uint32_t ring_bytes = 0, count = 0;
  lmj_run_job(stripe_samples.data(), 1, &job, nullptr, 0, &ring_bytes, nullptr, 0, &count);
  ring.assign(ring_bytes, 0);
  descriptors.assign(size_t(count) * 16, 0);
  lmj_run_job(stripe_samples.data(), 1, &job, ring.data(), ring_bytes, &ring_bytes, descriptors.data(),
              count, &count);
  for (uint32_t d = 0; d < count; d++) {
    uint8_t *desc = &descriptors[16 * d];
    const uint32_t offset = desc[0] | (desc[1] << 8) | (desc[2] << 16) | (uint32_t(desc[3]) << 24);
    const uint32_t length = desc[4] | (desc[5] << 8) | (desc[6] << 16) | (uint32_t(desc[7]) << 24);
    uint8_t *packet = &ring[offset];
    packet[9] = uint8_t(stripe);
    packet[10] = uint8_t(stripe >> 8);
    put32(packet + length - 4, lmj_crc32(packet, length - 4));
    desc[9] = uint8_t(stripe);
    desc[10] = uint8_t(stripe >> 8);
    if (!last) desc[12] &= ~4u;
  }
  std::fill(stripe_samples.begin(), stripe_samples.end(), 8192);
  packet_count = count;
  return int(count);
}

int sb_packet_offset(int packet) {
  const uint8_t *d = &descriptors[16 * packet];
  return int(d[0] | (d[1] << 8) | (d[2] << 16) | (uint32_t(d[3]) << 24));
}

int sb_packet_length(int packet) {
  const uint8_t *d = &descriptors[16 * packet];
  return int(d[4] | (d[5] << 8) | (d[6] << 16) | (uint32_t(d[7]) << 24));
}

void sb_packet_word(int packet, int word, svBitVecVal *data) {
  const uint32_t base = uint32_t(sb_packet_offset(packet)) + 16u * uint32_t(word);
  for (int w = 0; w < 4; w++) {
    data[w] = 0;
    for (int b = 0; b < 4; b++) data[w] |= uint32_t(ring[base + 4 * w + b]) << (8 * b);
  }
}

void sb_descriptor(int packet, unsigned ring_offset, int error, svBitVecVal *data) {
  uint8_t d[16];
  std::memcpy(d, &descriptors[16 * packet], 16);
  put32(d, ring_offset);
  if (error) d[12] |= 1;
  for (int w = 0; w < 4; w++) data[w] = d[4 * w] | (d[4 * w + 1] << 8) | (d[4 * w + 2] << 16) | (uint32_t(d[4 * w + 3]) << 24);
}

}  // extern "C"
