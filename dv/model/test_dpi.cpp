#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../../include/lmj_regs.h"
#include "svdpi.h"

extern "C" {
int tb_job_prepare(int slot, int seed, int pattern, int bands, int stripes, int mode, int quality, int cap,
                   int budget, int job_id, int slot_bytes);
int tb_packet_word(int job_id, int stripe, int cube, int index, svBitVecVal *word);
void tb_weights_clear();
void tb_weights_set(int segment, unsigned value);
unsigned tb_weights_word(int segment);
unsigned tb_weight_cap(int job_id, int w);
int tb_cube_payload(int job_id, int stripe, int cube);
double tb_cube_psnr(int job_id, int stripe, int cube);
int tb_clamped_segments(int job_id, int stripe);
unsigned tb_passed();
unsigned tb_failed();
}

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

constexpr int kScene = 0;
constexpr int kHotPixel = 2;
constexpr int kSlotBytes = 409600;

uint32_t header_byte(int job_id, int stripe, int cube, int byte) {
  svBitVecVal word[4] = {0, 0, 0, 0};
  if (!tb_packet_word(job_id, stripe, cube, byte / 16, word)) return 0x100;
  return (word[(byte % 16) / 4] >> (8 * (byte % 4))) & 0xFF;
}

uint32_t header_word(int job_id, int stripe, int cube, int byte) {
  uint32_t value = 0;
  for (int i = 3; i >= 0; i--) value = (value << 8) | header_byte(job_id, stripe, cube, byte + i);
  return value;
}

uint32_t weight_of(const std::vector<uint32_t> &table, int cube) { return LMJ_PRIORITY_OF(table[cube / 16], cube % 16); }

}  // namespace

int main() {
  const int bands = 32;
  const int stripes = 2;
  const int budget = 2048 * bands / 2;

  // the table readback
  const std::vector<uint32_t> table = {0xE4E4E4E4u, 0x0000C003u};
  tb_weights_clear();
  tb_weights_set(0, table[0]);
  tb_weights_set(1, table[1]);
  bool readback = tb_weights_word(0) == table[0] && tb_weights_word(1) == table[1];
  for (int k = 2; k < 16; k++) readback = readback && tb_weights_word(k) == 0;
  check(readback, "dpi_weights_word");

  // back to back: the weighted fixed-rate job between two without priorities
  tb_weights_clear();
  check(tb_job_prepare(0, 5, kScene, bands, stripes, LMJ_MODE_FIXED_RATE, 3, 8, budget, 1, kSlotBytes) ==
            bands * stripes,
        "dpi_prepare_plain");
  tb_weights_set(0, table[0]);
  tb_weights_set(1, table[1]);
  check(tb_job_prepare(1, 5, kScene, bands, stripes, LMJ_MODE_FIXED_RATE, 3, 8, budget, 2, kSlotBytes) ==
            bands * stripes,
        "dpi_prepare_weighted");
  tb_weights_clear();
  check(tb_job_prepare(2, 5, kScene, bands, stripes, LMJ_MODE_FIXED_RATE, 3, 8, budget, 3, kSlotBytes) ==
            bands * stripes,
        "dpi_prepare_cleared");

  uint64_t sum = 0;
  for (int c = 0; c < bands; c++) sum += uint64_t(1) << weight_of(table, c);
  bool caps = true;
  for (int w = 0; w < 4; w++)
    caps = caps && tb_weight_cap(1, w) == 8u << w && tb_weight_cap(3, w) == 8u << w &&
           tb_weight_cap(2, w) == uint32_t(uint64_t(8) * (1u << w) * bands / sum);
  check(caps, "dpi_weight_caps");

  bool headers = true;
  bool payloads = true;
  bool moved = false;
  for (int s = 0; s < stripes; s++)
    for (int c = 0; c < bands; c++) {
      headers = headers && header_byte(1, s, c, LMJ_HEADER_PRIORITY) == 0 &&
                header_byte(3, s, c, LMJ_HEADER_PRIORITY) == 0 &&
                header_byte(2, s, c, LMJ_HEADER_PRIORITY) == weight_of(table, c);
      payloads = payloads && tb_cube_payload(2, s, c) == int(header_word(2, s, c, LMJ_HEADER_PAYLOAD_LENGTH)) &&
                 tb_cube_payload(1, s, c) == tb_cube_payload(3, s, c);
      moved = moved || tb_cube_payload(1, s, c) != tb_cube_payload(2, s, c);
    }
  check(headers, "dpi_back_to_back_priority_bytes");
  check(payloads && moved, "dpi_cube_payload");
  check(tb_cube_payload(2, 0, bands) == -1 && tb_cube_payload(2, stripes, 0) == -1 && tb_cube_payload(9, 0, 0) == -1,
        "dpi_cube_payload_none");

  // the DPI's own allocation from recoded hull records agrees with the prepared packets
  for (int s = 0; s < stripes; s++) {
    const unsigned failures = tb_failed();
    const int clamped = tb_clamped_segments(2, s);
    check(clamped >= 0 && tb_failed() == failures, "dpi_clamped_segments_stripe_" + std::to_string(s),
          std::to_string(clamped));
  }

  // fixed quality: a cube of priority w is coded to plane q - w, so never decodes worse
  tb_job_prepare(3, 6, kScene, bands, 1, LMJ_MODE_FIXED_QUALITY, 4, 8, 0, 4, kSlotBytes);
  tb_weights_set(0, table[0]);
  tb_weights_set(1, table[1]);
  tb_job_prepare(4, 6, kScene, bands, 1, LMJ_MODE_FIXED_QUALITY, 4, 8, 0, 5, kSlotBytes);
  bool never_worse = true;
  bool better = false;
  double by_weight[4] = {0, 0, 0, 0};
  int count[4] = {0, 0, 0, 0};
  for (int c = 0; c < bands; c++) {
    const uint32_t w = weight_of(table, c);
    const double plain = tb_cube_psnr(4, 0, c);
    const double weighted = tb_cube_psnr(5, 0, c);
    never_worse = never_worse && plain > 0 && weighted >= plain && (w != 0 || weighted == plain);
    better = better || weighted > plain;
    by_weight[w] += weighted;
    count[w]++;
  }
  check(never_worse && better, "dpi_psnr_quality");
  std::printf("  fixed quality 4, mean PSNR by priority 0 to 3: %.2f %.2f %.2f %.2f dB\n", by_weight[0] / count[0],
              by_weight[1] / count[1], by_weight[2] / count[2], by_weight[3] / count[3]);

  // lossless and quality 0 cubes are exact
  tb_job_prepare(5, 7, kScene, 16, 1, LMJ_MODE_LOSSLESS, 0, 8, 0, 6, kSlotBytes);
  tb_job_prepare(6, 7, kScene, 16, 1, LMJ_MODE_FIXED_QUALITY, 0, 8, 0, 7, kSlotBytes);
  bool exact = true;
  for (int c = 0; c < 16; c++) exact = exact && tb_cube_psnr(6, 0, c) == 999.0 && tb_cube_psnr(7, 0, c) == 999.0;
  check(exact, "dpi_psnr_exact");

  // a hot pixel in a fixed-rate job with every cube at priority 3
  for (int k = 0; k < 16; k++) tb_weights_set(k, 0xFFFFFFFFu);
  tb_job_prepare(7, 11, kHotPixel, 16, 1, LMJ_MODE_FIXED_RATE, 3, 8, 16 * 2048, 8, kSlotBytes);
  const int hot = tb_clamped_segments(8, 0);
  check(hot >= 0, "dpi_clamped_segments_hot_pixel");
  std::printf("  hot pixel at priority 3: %d segments clamped\n", hot);
  tb_weights_clear();

  // the testbench's own checks count too
  check(tb_failed() == 0, "dpi_testbench_checks", std::to_string(tb_failed()) + " failed");
  std::printf("%d passed, %d failed\n", passed + int(tb_passed()), failed + int(tb_failed()));
  return failed || tb_failed() ? 1 : 0;
}
