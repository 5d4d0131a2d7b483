#include "model.hpp"

#include <stdexcept>

namespace lmj {

namespace {

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

int segment_bands(int level) { return kSegmentBands >> (level - 1); }

}  // namespace

void lift53(std::vector<int64_t> &seq) {
  const size_t count = seq.size();
  if (count < 2 || count % 2) throw std::invalid_argument("lifting needs an even length");
  const size_t half = count / 2;
  std::vector<int64_t> low(half), high(half);

  // predict, with x[N] = x[N-2]
  for (size_t i = 0; i < half; i++) {
    const int64_t next = (2 * i + 2 < count) ? seq[2 * i + 2] : seq[count - 2];
    high[i] = seq[2 * i + 1] - floor_div(seq[2 * i] + next, 2);
  }

  // update, with H[-1] = H[0]
  for (size_t i = 0; i < half; i++) {
    const int64_t prev = i ? high[i - 1] : high[0];
    low[i] = seq[2 * i] + floor_div(prev + high[i] + 2, 4);
  }

  for (size_t i = 0; i < half; i++) {
    seq[i] = low[i];
    seq[half + i] = high[i];
  }
}

void transform_level(Volume &v, int level) {
  const int width = segment_bands(level);
  std::vector<int64_t> seq;

  // spectral, inside each segment
  seq.resize(width);
  for (int y = 0; y < v.lines; y++)
    for (int x = 0; x < v.pixels; x++)
      for (int k = 0; k < v.bands / width; k++) {
        for (int s = 0; s < width; s++) seq[s] = v.at(y, k * width + s, x);
        lift53(seq);
        for (int s = 0; s < width; s++) v.at(y, k * width + s, x) = seq[s];
      }

  // cross-track
  seq.resize(v.pixels);
  for (int y = 0; y < v.lines; y++)
    for (int b = 0; b < v.bands; b++) {
      for (int x = 0; x < v.pixels; x++) seq[x] = v.at(y, b, x);
      lift53(seq);
      for (int x = 0; x < v.pixels; x++) v.at(y, b, x) = seq[x];
    }

  // along-track
  seq.resize(v.lines);
  for (int b = 0; b < v.bands; b++)
    for (int x = 0; x < v.pixels; x++) {
      for (int y = 0; y < v.lines; y++) seq[y] = v.at(y, b, x);
      lift53(seq);
      for (int y = 0; y < v.lines; y++) v.at(y, b, x) = seq[y];
    }
}

void transform_all(Volume &v, int first_level) {
  transform_level(v, first_level);
  if (first_level >= kLevels) return;

  // LLL goes down a level with its coordinates kept
  const int width = segment_bands(first_level);
  Volume lll(v.lines / 2, v.bands / 2, v.pixels / 2);
  for (int y = 0; y < lll.lines; y++)
    for (int b = 0; b < lll.bands; b++)
      for (int x = 0; x < lll.pixels; x++)
        lll.at(y, b, x) = v.at(y, (b / (width / 2)) * width + b % (width / 2), x);
  transform_all(lll, first_level + 1);
  for (int y = 0; y < lll.lines; y++)
    for (int b = 0; b < lll.bands; b++)
      for (int x = 0; x < lll.pixels; x++)
        v.at(y, (b / (width / 2)) * width + b % (width / 2), x) = lll.at(y, b, x);
}

int64_t mallat_coef(const Volume &stripe, int level, int band, int pixel, int line) {
  const int width = segment_bands(level);
  return stripe.at(line, (band / width) * kSegmentBands + band % width, pixel);
}

}  // namespace lmj
