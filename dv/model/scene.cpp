#include <algorithm>
#include <cmath>

#include "model.hpp"

namespace lmj {

double Rng::gauss() {
  const double u = std::max(uniform(), 1e-300);
  const double v = uniform();
  return std::sqrt(-2.0 * std::log(u)) * std::cos(6.283185307179586 * v);
}

namespace {

constexpr int kEndmembers = 4;

// smooth reflectance-like curve: a slope plus a few broad bumps
std::vector<double> endmember(Rng &rng, uint32_t bands) {
  const double base = 0.2 + 0.5 * rng.uniform();
  const double slope = 0.4 * (rng.uniform() - 0.5);
  std::vector<double> curve(bands);
  double centers[3], widths[3], heights[3];
  for (int i = 0; i < 3; i++) {
    centers[i] = rng.uniform();
    widths[i] = 0.05 + 0.2 * rng.uniform();
    heights[i] = 0.4 * (rng.uniform() - 0.3);
  }
  for (uint32_t b = 0; b < bands; b++) {
    const double f = bands > 1 ? double(b) / (bands - 1) : 0.0;
    double value = base + slope * f;
    for (int i = 0; i < 3; i++) {
      const double z = (f - centers[i]) / widths[i];
      value += heights[i] * std::exp(-0.5 * z * z);
    }
    curve[b] = std::clamp(value, 0.02, 1.0);
  }
  return curve;
}

struct Texture {
  int kind;  // 0 smooth field, 1 edges, 2 stripes
  double fx[3], fy[3], phase[3], amp[3];
  double edge_angle, edge_offset, stripe_period;
};

Texture texture(Rng &rng, int kind) {
  Texture t{};
  t.kind = kind;
  for (int i = 0; i < 3; i++) {
    t.fx[i] = 0.002 + 0.03 * rng.uniform();
    t.fy[i] = 0.002 + 0.03 * rng.uniform();
    t.phase[i] = 6.283185307179586 * rng.uniform();
    t.amp[i] = 0.3 + rng.uniform();
  }
  t.edge_angle = 3.141592653589793 * rng.uniform();
  t.edge_offset = 512.0 * rng.uniform();
  t.stripe_period = 6.0 + 40.0 * rng.uniform();
  return t;
}

double texture_value(const Texture &t, double line, double pixel) {
  double smooth = 0.0;
  for (int i = 0; i < 3; i++)
    smooth += t.amp[i] * std::sin(t.fx[i] * pixel * 6.283185307179586 + t.fy[i] * line * 6.283185307179586 + t.phase[i]);
  if (t.kind == 0) return smooth;
  if (t.kind == 1) {
    const double d = pixel * std::cos(t.edge_angle) + line * std::sin(t.edge_angle) - t.edge_offset;
    return (d > 0 ? 2.0 : -2.0) + 0.3 * smooth;
  }
  const double stripe = std::fmod(pixel + 0.3 * line, t.stripe_period) < t.stripe_period / 2 ? 1.5 : -1.5;
  return stripe + 0.3 * smooth;
}

}  // namespace

std::vector<uint16_t> scene(uint32_t seed, uint32_t bands, uint32_t lines) {
  Rng rng(seed);
  std::vector<std::vector<double>> spectra;
  std::vector<Texture> fields;
  for (int e = 0; e < kEndmembers; e++) {
    spectra.push_back(endmember(rng, bands));
    fields.push_back(texture(rng, e % 3));
  }
  const double gain = 6000.0 + 6000.0 * rng.uniform();
  const double noise = 2.0 + 10.0 * rng.uniform();

  std::vector<uint16_t> samples(size_t(lines) * bands * kStripPixels);
  std::vector<double> abundance(kEndmembers);
  for (uint32_t y = 0; y < lines; y++)
    for (int x = 0; x < kStripPixels; x++) {
      // softmax keeps the abundances positive and summing to one
      double total = 0.0;
      for (int e = 0; e < kEndmembers; e++) {
        abundance[e] = std::exp(texture_value(fields[e], y, x));
        total += abundance[e];
      }
      for (int e = 0; e < kEndmembers; e++) abundance[e] /= total;
      for (uint32_t b = 0; b < bands; b++) {
        double value = 800.0;
        for (int e = 0; e < kEndmembers; e++) value += gain * abundance[e] * spectra[e][b];
        value += noise * rng.gauss();
        const long rounded = std::lround(value);
        samples[(size_t(y) * bands + b) * kStripPixels + x] = uint16_t(std::clamp<long>(rounded, 0, 16383));
      }
    }
  return samples;
}

}  // namespace lmj
