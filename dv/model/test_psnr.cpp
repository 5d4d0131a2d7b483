#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "model.hpp"

using namespace lmj;

namespace {

constexpr double kPeak = 16383.0;
constexpr double kLimit = 0.1;

uint32_t get32(const uint8_t *p) { return p[0] | p[1] << 8 | p[2] << 16 | uint32_t(p[3]) << 24; }

struct Coded {
  double mse = 0;
  uint64_t written = 0;
};

// codes a job, decodes every packet and reconstructs the samples
Coded code_and_decode(const std::vector<uint16_t> &samples, uint32_t stripes, const JobParams &job) {
  const JobOutput out = run_job(samples, stripes, job);
  const size_t stripe_samples = size_t(kStripeLines) * job.bands * kStripPixels;
  Coded coded;
  double sum = 0;
  for (uint32_t s = 0; s < stripes; s++) {
    Volume mallat(kStripeLines, int(job.bands), kStripPixels);
    for (uint32_t c = 0; c < job.bands; c++) {
      const uint8_t *d = &out.descriptors[16 * (s * job.bands + c)];
      const uint8_t *p = &out.ring[get32(d)];
      coded.written += get32(d + 4);
      const DecodeResult r = decode_prefix(p + 32, get32(p + 20), p[13], p[14]);
      insert_cube(mallat, int(c), r.coefs);
    }

    // both paths go through the same double-precision decoder, so only the forward transform differs
    RealVolume real(mallat.lines, mallat.bands, mallat.pixels);
    for (size_t i = 0; i < mallat.data.size(); i++) real.data[i] = double(mallat.data[i]);
    inverse_all_real(real);
    const Volume back = rounded(real);
    for (size_t i = 0; i < stripe_samples; i++) {
      const int64_t value = std::clamp<int64_t>(back.data[i] + kSampleOffset, 0, 16383);
      const double error = double(value) - double(samples[s * stripe_samples + i] & 0x3FFF);
      sum += error * error;
    }
  }
  coded.mse = sum / double(stripe_samples * stripes);
  return coded;
}

double psnr(double mse) { return 10.0 * std::log10(kPeak * kPeak / mse); }

}  // namespace

int main() {
  const uint32_t bands = 32;
  const uint32_t stripes = 2;
  const std::vector<uint32_t> seeds = {1, 2, 3};
  const std::vector<double> rates = {0.5, 1.0};
  int passed = 0;
  int failed = 0;

  std::printf("%-6s %-6s %12s %12s %12s\n", "scene", "bps", "fixed dB", "double dB", "difference");
  for (const double rate : rates) {
    double fixed_sum = 0;
    double real_sum = 0;
    for (const uint32_t seed : seeds) {
      const std::vector<uint16_t> samples = scene(seed, bands, kStripeLines * stripes);
      JobParams job;
      job.bands = bands;
      job.mode = kFixedRate;
      job.filter = kFilter97;
      job.budget = uint32_t(rate * kStripeLines * bands * kStripPixels / 8);
      const Coded fixed = code_and_decode(samples, stripes, job);
      job.real_transform = true;
      const Coded real = code_and_decode(samples, stripes, job);

      const double difference = psnr(fixed.mse) - psnr(real.mse);
      std::printf("%-6u %-6.2f %12.3f %12.3f %12.3f%s\n", seed, rate, psnr(fixed.mse), psnr(real.mse), difference,
                  std::fabs(difference) > kLimit ? "  over the limit" : "");
      if (std::fabs(difference) > kLimit) {
        std::printf("FAIL scene %u at %.2f bits per sample differs by more than %.1f dB\n", seed, rate, kLimit);
        failed++;
      } else {
        passed++;
      }
      fixed_sum += fixed.mse;
      real_sum += real.mse;
      if (fixed.written > uint64_t(job.budget) * stripes || real.written > uint64_t(job.budget) * stripes) {
        std::printf("FAIL scene %u wrote more than the budget\n", seed);
        failed++;
      } else {
        passed++;
      }
    }

    // the scenes together
    const double fixed_psnr = psnr(fixed_sum / double(seeds.size()));
    const double real_psnr = psnr(real_sum / double(seeds.size()));
    const double difference = fixed_psnr - real_psnr;
    std::printf("%-6s %-6.2f %12.3f %12.3f %12.3f%s\n", "all", rate, fixed_psnr, real_psnr, difference,
                std::fabs(difference) > kLimit ? "  over the limit" : "");
    if (std::fabs(difference) > kLimit) {
      std::printf("FAIL %.2f bits per sample differ by more than %.1f dB\n", rate, kLimit);
      failed++;
    } else {
      passed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
