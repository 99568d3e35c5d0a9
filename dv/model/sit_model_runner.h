// ============================================================================
// sit_model_runner.h : stimulus and option helpers of the model runners
// ============================================================================

#ifndef SIT_MODEL_RUNNER_H
#define SIT_MODEL_RUNNER_H

#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "sit_model_search.h"

namespace sit::runner {

// ============================================================================
// Options
// ============================================================================

using Option = std::pair<std::string, std::string>;

// Name and value pairs of the command line, usage() on a name without a value
inline std::vector<Option> option_pairs(int argc, char** argv, void (*usage)()) {
  std::vector<Option> pairs;
  for (int i = 1; i < argc; i += 2) {
    if (i + 1 >= argc) usage();
    pairs.emplace_back(argv[i], argv[i + 1]);
  }
  return pairs;
}

inline std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> parts;
  size_t start = 0;
  while (start <= text.size()) {
    size_t comma = text.find(',', start);
    if (comma == std::string::npos) comma = text.size();
    parts.push_back(text.substr(start, comma - start));
    start = comma + 1;
  }
  return parts;
}

inline std::vector<double> numbers(const std::string& text) {
  std::vector<double> values;
  for (const auto& part : split(text)) values.push_back(std::atof(part.c_str()));
  return values;
}

// ============================================================================
// Rounding and labels
// ============================================================================

inline int32_t sat16(double value) {
  double rounded = value >= 0.0 ? std::floor(value + 0.5) : -std::floor(-value + 0.5);
  if (rounded > 32767.0) return 32767;
  if (rounded < -32768.0) return -32768;
  return static_cast<int32_t>(rounded);
}

inline uint32_t gray(uint32_t index) { return index ^ (index >> 1); }

// Gray labels of every PAM size, ORed into one zeroed table of 21 words
inline void gray_labels(uint32_t* table) {
  static const int offsets[7] = {0, 0, 2, 10, 34, 98, 258};
  for (int bits = 1; bits <= 6; ++bits) {
    for (uint32_t i = 0; i < (1u << bits); ++i) {
      for (int b = 0; b < bits; ++b) {
        int pos = offsets[bits] + bits * static_cast<int>(i) + b;
        if ((gray(i) >> b) & 1u) table[pos >> 5] |= 1u << (pos & 31);
      }
    }
  }
}

// ============================================================================
// Channel and received vector
// ============================================================================

using Random = std::mt19937_64;
using Normal = std::normal_distribution<double>;

inline double noise_power(double snr_db) { return 1.0 / std::pow(10.0, snr_db / 10.0); }

inline double axis_noise(double power) { return std::sqrt(power / 2.0); }

// h[i][j][part]: antenna i, stream j, Q3.12
struct Matrix {
  int32_t h[8][sit::kStreams][2] = {};
};

struct Symbols {
  int    index_i[kStreams] = {};
  int    index_q[kStreams] = {};
  double re[kStreams]      = {};
  double im[kStreams]      = {};
};

// Entries CN(0, 0.25), all eight rows as the testbench fills them. Four
// columns are drawn unless asked, so that four-stream runs draw as before.
inline Matrix draw_matrix(Random& rng, Normal& gauss, int columns = 4) {
  Matrix out;
  for (int i = 0; i < 8; ++i) {
    for (int j = 0; j < columns; ++j) {
      out.h[i][j][0] = sat16(gauss(rng) * 0.5 * 4096.0 * 0.7071);
      out.h[i][j][1] = sat16(gauss(rng) * 0.5 * 4096.0 * 0.7071);
    }
  }
  return out;
}

// Points K s of the first streams, I axis drawn before Q
inline Symbols draw_symbols(Random& rng, int code, int streams) {
  Symbols out;
  int p_i = pam_bits_i(code);
  int p_q = pam_bits_q(code);
  double k = k_mod(code) / 65536.0;
  for (int s = 0; s < streams; ++s) {
    out.index_i[s] = static_cast<int>(rng() % (1u << p_i));
    out.index_q[s] = p_q == 0 ? 0 : static_cast<int>(rng() % (1u << p_q));
    out.re[s] = k * (2 * out.index_i[s] - ((1 << p_i) - 1));
    out.im[s] = p_q == 0 ? 0.0 : k * (2 * out.index_q[s] - ((1 << p_q) - 1));
  }
  return out;
}

// y = H K s + n on the first antennas, Q3.12, the others left alone
inline void receive(const Matrix& channel, const Symbols& x, int streams, int antennas,
                    double noise, Random& rng, Normal& gauss, int32_t y[8][2]) {
  for (int i = 0; i < antennas; ++i) {
    double y_re = 0.0;
    double y_im = 0.0;
    for (int s = 0; s < streams; ++s) {
      double a = channel.h[i][s][0] / 4096.0;
      double b = channel.h[i][s][1] / 4096.0;
      y_re += a * x.re[s] - b * x.im[s];
      y_im += a * x.im[s] + b * x.re[s];
    }
    y_re += noise * gauss(rng);
    y_im += noise * gauss(rng);
    y[i][0] = sat16(y_re * 4096.0);
    y[i][1] = sat16(y_im * 4096.0);
  }
}

}  // namespace sit::runner

#endif
