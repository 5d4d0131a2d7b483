#include "model.hpp"

#include <cmath>
#include <stdexcept>

namespace lmj {

namespace {

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

int segment_bands(int level) { return kSegmentBands >> (level - 1); }

// r(v) = floor((v + 8192) / 16384), an arithmetic shift on the hardware
int64_t round14(int64_t v) { return floor_div(v + 8192, 16384); }

template <typename T>
void check_even(const std::vector<T> &seq) {
  if (seq.size() < 2 || seq.size() % 2) throw std::invalid_argument("lifting needs an even length");
}

// one lifting step with the per-step symmetric extension of either neighbour
template <typename T, typename Step>
void lift_step(std::vector<T> &target, const std::vector<T> &source, bool from_previous, Step step) {
  const size_t half = source.size();
  for (size_t i = 0; i < half; i++) {
    const T other = from_previous ? source[i ? i - 1 : 0] : source[i + 1 < half ? i + 1 : half - 1];
    target[i] += step(source[i] + other);
  }
}

template <typename T>
void split(const std::vector<T> &seq, std::vector<T> &even, std::vector<T> &odd) {
  const size_t half = seq.size() / 2;
  even.resize(half);
  odd.resize(half);
  for (size_t i = 0; i < half; i++) {
    even[i] = seq[2 * i];
    odd[i] = seq[2 * i + 1];
  }
}

template <typename T>
void join_mallat(std::vector<T> &seq, const std::vector<T> &low, const std::vector<T> &high) {
  const size_t half = low.size();
  for (size_t i = 0; i < half; i++) {
    seq[i] = low[i];
    seq[half + i] = high[i];
  }
}

template <typename T, typename Lift>
void lift_axes(Grid<T> &v, int level, Lift lift) {
  const int width = segment_bands(level);
  std::vector<T> seq;

  // spectral, inside each segment
  seq.resize(width);
  for (int y = 0; y < v.lines; y++)
    for (int x = 0; x < v.pixels; x++)
      for (int k = 0; k < v.bands / width; k++) {
        for (int s = 0; s < width; s++) seq[s] = v.at(y, k * width + s, x);
        lift(seq);
        for (int s = 0; s < width; s++) v.at(y, k * width + s, x) = seq[s];
      }

  // cross-track
  seq.resize(v.pixels);
  for (int y = 0; y < v.lines; y++)
    for (int b = 0; b < v.bands; b++) {
      for (int x = 0; x < v.pixels; x++) seq[x] = v.at(y, b, x);
      lift(seq);
      for (int x = 0; x < v.pixels; x++) v.at(y, b, x) = seq[x];
    }

  // along-track
  seq.resize(v.lines);
  for (int b = 0; b < v.bands; b++)
    for (int x = 0; x < v.pixels; x++) {
      for (int y = 0; y < v.lines; y++) seq[y] = v.at(y, b, x);
      lift(seq);
      for (int y = 0; y < v.lines; y++) v.at(y, b, x) = seq[y];
    }
}

template <typename T, typename Lift>
void unlift_axes(Grid<T> &v, int level, Lift unlift) {
  const int width = segment_bands(level);
  std::vector<T> seq;

  // along-track, cross-track, then spectral
  seq.resize(v.lines);
  for (int b = 0; b < v.bands; b++)
    for (int x = 0; x < v.pixels; x++) {
      for (int y = 0; y < v.lines; y++) seq[y] = v.at(y, b, x);
      unlift(seq);
      for (int y = 0; y < v.lines; y++) v.at(y, b, x) = seq[y];
    }
  seq.resize(v.pixels);
  for (int y = 0; y < v.lines; y++)
    for (int b = 0; b < v.bands; b++) {
      for (int x = 0; x < v.pixels; x++) seq[x] = v.at(y, b, x);
      unlift(seq);
      for (int x = 0; x < v.pixels; x++) v.at(y, b, x) = seq[x];
    }
  seq.resize(width);
  for (int y = 0; y < v.lines; y++)
    for (int x = 0; x < v.pixels; x++)
      for (int k = 0; k < v.bands / width; k++) {
        for (int s = 0; s < width; s++) seq[s] = v.at(y, k * width + s, x);
        unlift(seq);
        for (int s = 0; s < width; s++) v.at(y, k * width + s, x) = seq[s];
      }
}

// LLL of a level, in the next level's band numbering, and back
template <typename T>
Grid<T> take_lll(const Grid<T> &v, int level) {
  const int width = segment_bands(level);
  Grid<T> lll(v.lines / 2, v.bands / 2, v.pixels / 2);
  for (int y = 0; y < lll.lines; y++)
    for (int b = 0; b < lll.bands; b++)
      for (int x = 0; x < lll.pixels; x++) lll.at(y, b, x) = v.at(y, (b / (width / 2)) * width + b % (width / 2), x);
  return lll;
}

template <typename T>
void put_lll(Grid<T> &v, const Grid<T> &lll, int level) {
  const int width = segment_bands(level);
  for (int y = 0; y < lll.lines; y++)
    for (int b = 0; b < lll.bands; b++)
      for (int x = 0; x < lll.pixels; x++) v.at(y, (b / (width / 2)) * width + b % (width / 2), x) = lll.at(y, b, x);
}

template <typename T, typename Lift>
void forward(Grid<T> &v, int level, Lift lift) {
  lift_axes(v, level, lift);
  if (level >= kLevels) return;
  Grid<T> lll = take_lll(v, level);
  forward(lll, level + 1, lift);
  put_lll(v, lll, level);
}

template <typename T, typename Lift>
void inverse(Grid<T> &v, int level, Lift unlift) {
  if (level < kLevels) {
    Grid<T> lll = take_lll(v, level);
    inverse(lll, level + 1, unlift);
    put_lll(v, lll, level);
  }
  unlift_axes(v, level, unlift);
}

void lift_for(std::vector<int64_t> &seq, Filter filter) {
  if (filter == kFilter97)
    lift97(seq);
  else
    lift53(seq);
}

}  // namespace

void lift53(std::vector<int64_t> &seq) {
  check_even(seq);
  const size_t count = seq.size();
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

  join_mallat(seq, low, high);
}

void unlift53(std::vector<int64_t> &seq) {
  check_even(seq);
  const size_t half = seq.size() / 2;
  std::vector<int64_t> even(half), odd(half);
  for (size_t i = 0; i < half; i++) {
    const int64_t prev = seq[half + (i ? i - 1 : 0)];
    even[i] = seq[i] - floor_div(prev + seq[half + i] + 2, 4);
  }
  for (size_t i = 0; i < half; i++) {
    const int64_t next = even[i + 1 < half ? i + 1 : half - 1];
    odd[i] = seq[half + i] + floor_div(even[i] + next, 2);
  }
  for (size_t i = 0; i < half; i++) {
    seq[2 * i] = even[i];
    seq[2 * i + 1] = odd[i];
  }
}

void lift97(std::vector<int64_t> &seq) {
  check_even(seq);
  std::vector<int64_t> even, odd;
  split(seq, even, odd);
  lift_step(odd, even, false, [](int64_t v) { return round14(kCA * v); });
  lift_step(even, odd, true, [](int64_t v) { return round14(kCB * v); });
  lift_step(odd, even, false, [](int64_t v) { return round14(kCG * v); });
  lift_step(even, odd, true, [](int64_t v) { return round14(kCD * v); });
  for (auto &v : even) v = round14(kCL * v);
  for (auto &v : odd) v = round14(kCH * v);
  join_mallat(seq, even, odd);
}

void lift97_real(std::vector<double> &seq) {
  check_even(seq);
  std::vector<double> even, odd;
  split(seq, even, odd);
  lift_step(odd, even, false, [](double v) { return kAlpha * v; });
  lift_step(even, odd, true, [](double v) { return kBeta * v; });
  lift_step(odd, even, false, [](double v) { return kGamma * v; });
  lift_step(even, odd, true, [](double v) { return kDelta * v; });
  for (auto &v : even) v /= kScale97;
  for (auto &v : odd) v *= kScale97;
  join_mallat(seq, even, odd);
}

void unlift97_real(std::vector<double> &seq, bool quantized) {
  check_even(seq);
  const double unit = 1.0 / 16384;
  const double alpha = quantized ? kCA * unit : kAlpha;
  const double beta = quantized ? kCB * unit : kBeta;
  const double gamma = quantized ? kCG * unit : kGamma;
  const double delta = quantized ? kCD * unit : kDelta;
  const double low_gain = quantized ? kCL * unit : 1.0 / kScale97;
  const double high_gain = quantized ? kCH * unit : kScale97;

  const size_t half = seq.size() / 2;
  std::vector<double> even(seq.begin(), seq.begin() + half), odd(seq.begin() + half, seq.end());
  for (auto &v : even) v /= low_gain;
  for (auto &v : odd) v /= high_gain;
  lift_step(even, odd, true, [delta](double v) { return -delta * v; });
  lift_step(odd, even, false, [gamma](double v) { return -gamma * v; });
  lift_step(even, odd, true, [beta](double v) { return -beta * v; });
  lift_step(odd, even, false, [alpha](double v) { return -alpha * v; });
  for (size_t i = 0; i < half; i++) {
    seq[2 * i] = even[i];
    seq[2 * i + 1] = odd[i];
  }
}

template <typename T>
void prescale97(Grid<T> &v, int level) {
  if (level == 1)
    for (auto &value : v.data) value *= kPrescale97;
}

void transform_level(Volume &v, int level, Filter filter) {
  if (filter == kFilter97) prescale97(v, level);
  lift_axes(v, level, [filter](std::vector<int64_t> &seq) { lift_for(seq, filter); });
}

void transform_all(Volume &v, int first_level, Filter filter) {
  if (filter == kFilter97) prescale97(v, first_level);
  forward(v, first_level, [filter](std::vector<int64_t> &seq) { lift_for(seq, filter); });
}

void transform_all_real(RealVolume &v, int first_level) {
  prescale97(v, first_level);
  forward(v, first_level, lift97_real);
}

Volume rounded(const RealVolume &v) {
  Volume out(v.lines, v.bands, v.pixels);
  for (size_t i = 0; i < v.data.size(); i++) out.data[i] = int64_t(std::floor(v.data[i] + 0.5));
  return out;
}

void inverse_all(Volume &v) { inverse(v, 1, unlift53); }

void inverse_all_real(RealVolume &v, bool quantized) {
  inverse(v, 1, [quantized](std::vector<double> &seq) { unlift97_real(seq, quantized); });
  for (auto &value : v.data) value /= double(kPrescale97);
}

}  // namespace lmj
