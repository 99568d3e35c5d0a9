// ============================================================================
// sit_model_arith.cc : QRD, rotation, derivation and LLR arithmetic
// ============================================================================

#include "sit_model_arith.h"

#include <algorithm>
#include <cmath>
#include <cstring>

namespace sit {

// ============================================================================
// QRD working formats
// ============================================================================

namespace {

constexpr int kLaneW   = 24;
constexpr int kCsW     = 18;
constexpr int kInvMax  = (1 << 24) - 1;
constexpr int64_t kOne = 1 << 16;

// Round half up, shift right by s; shift left when s is negative
int64_t round_up_shift(int64_t x, int s) {
  if (s > 0) return (x + (static_cast<int64_t>(1) << (s - 1))) >> s;
  return x * (static_cast<int64_t>(1) << (-s));
}

int64_t floor_shift_any(int64_t x, int s) {
  if (s >= 0) return x >> s;
  return x * (static_cast<int64_t>(1) << (-s));
}

int bit_length(uint64_t v) {
  int n = 0;
  while (v != 0) {
    ++n;
    v >>= 1;
  }
  return n;
}

uint32_t isqrt64(uint64_t v) {
  uint64_t r = static_cast<uint64_t>(std::sqrt(static_cast<double>(v)));
  while (r * r > v) --r;
  while ((r + 1) * (r + 1) <= v) ++r;
  return static_cast<uint32_t>(r);
}

// Seed y0[n] = round(2^16 / sqrt((n + 0.5) / 512)), exact integer form
int64_t seed(int index) {
  // y0^2 = 2^42 / (2n + 1); round(sqrt(x)) = (isqrt(4x) + 1) / 2
  i128 four_x = (static_cast<i128>(4) << 42) / (2 * index + 1);
  uint64_t root = isqrt64(static_cast<uint64_t>(four_x));
  return static_cast<int64_t>((root + 1) / 2);
}

struct Diag {
  int64_t c;
  int64_t s_re;
  int64_t s_im;
  int64_t r;
  int64_t inv;
};

Diag diag_cell(int64_t r, int64_t x_re, int64_t x_im, bool skip) {
  if (skip) {
    x_re = 0;
    x_im = 0;
  }
  Diag out{};
  uint64_t v = static_cast<uint64_t>(r * r + x_re * x_re + x_im * x_im);
  if (v == 0) {
    out.c = kOne;
    out.inv = kInvMax;
    return out;
  }
  int b = bit_length(v);
  int q = b + (b & 1);
  int e = q / 2 - 16;
  int64_t mant = floor_shift_any(static_cast<int64_t>(v), q - 24);
  int64_t y0 = seed(static_cast<int>(mant >> 15));
  int64_t t1 = (y0 * y0) >> 8;
  int64_t t2 = (mant * t1) >> 24;
  int64_t t3 = (static_cast<int64_t>(3) << 24) - t2;
  int64_t y1 = (y0 * t3 + (static_cast<int64_t>(1) << 22)) >> 23;

  int64_t r_n  = floor_shift_any(r, e - 6);
  int64_t xr_n = floor_shift_any(x_re, e - 6);
  int64_t xi_n = floor_shift_any(x_im, e - 6);
  out.c    = sat_signed(round_up_shift(r_n * y1, 24), kCsW);
  out.s_re = sat_signed(round_up_shift(xr_n * y1, 24), kCsW);
  out.s_im = sat_signed(round_up_shift(xi_n * y1, 24), kCsW);
  out.r    = static_cast<int64_t>(
      sat_unsigned(round_up_shift(mant * y1, 26 - e), kLaneW - 1));
  out.inv  = static_cast<int64_t>(sat_unsigned(round_up_shift(y1, 6 + e), 24));
  if (skip) {
    out.c = kOne;
    out.s_re = 0;
    out.s_im = 0;
    out.r = r;
  }
  return out;
}

}  // namespace

// ============================================================================
// Sorted QR decomposition
// ============================================================================

QrdResult qrd_matrix(const int32_t h_in[8][kStreams][2], int n_antennas,
                     int n_streams, int mmse_en,
                     const uint32_t sigma2[kStreams],
                     const uint32_t sigma[kStreams]) {
  // Counts above the port sizes act as 8 antennas and 8 streams
  n_antennas = std::max(0, std::min(n_antennas, 8));
  n_streams  = std::max(0, std::min(n_streams, kStreams));

  // Processors past the stream count pass every value through unchanged, so
  // a matrix of four streams gives exactly the four-processor result
  constexpr int kWidth = kStreams + 8;
  int64_t h[8][kStreams][2] = {};
  for (int i = 0; i < n_antennas; ++i) {
    for (int j = 0; j < n_streams; ++j) {
      h[i][j][0] = h_in[i][j][0];
      h[i][j][1] = h_in[i][j][1];
    }
  }

  // Column order by augmented norm
  int64_t norm[kStreams] = {};
  for (int j = 0; j < n_streams; ++j) {
    for (int i = 0; i < n_antennas; ++i) {
      norm[j] += h[i][j][0] * h[i][j][0] + h[i][j][1] * h[i][j][1];
    }
    if (mmse_en) norm[j] += static_cast<int64_t>(sigma2[j]) << 8;
  }
  // Stable insertion sort keeps ties in index order
  int perm[kStreams] = {0, 1, 2, 3, 4, 5, 6, 7};
  for (int a = 1; a < n_streams; ++a) {
    int key = perm[a];
    int b = a - 1;
    while (b >= 0 && norm[perm[b]] > norm[key]) {
      perm[b + 1] = perm[b];
      --b;
    }
    perm[b + 1] = key;
  }

  // Row processors
  int64_t r_diag[kStreams];
  int64_t inv[kStreams];
  int64_t state[kStreams][kWidth][2] = {};
  for (int k = 0; k < kStreams; ++k) {
    r_diag[k] = mmse_en ? sigma[perm[k]] : 0;
    inv[k] = kInvMax;
  }
  for (int i = 0; i < 8; ++i) {
    int64_t x[kWidth][2] = {};
    for (int k = 0; k < kStreams; ++k) {
      x[k][0] = h[i][perm[k]][0] * 16;
      x[k][1] = h[i][perm[k]][1] * 16;
    }
    x[kStreams + i][0] = kOne;
    for (int k = 0; k < kStreams; ++k) {
      bool skip = i >= n_antennas || k >= n_streams;
      Diag d = diag_cell(r_diag[k], x[k][0], x[k][1], skip);
      r_diag[k] = d.r;
      inv[k] = d.inv;
      int64_t next[kWidth][2] = {};
      for (int p = k + 1; p < kWidth; ++p) {
        int64_t rr = state[k][p][0];
        int64_t ri = state[k][p][1];
        int64_t xr = x[p][0];
        int64_t xi = x[p][1];
        int64_t half = 1 << 15;
        state[k][p][0] = sat_signed((d.c * rr + d.s_re * xr + d.s_im * xi + half) >> 16, kLaneW);
        state[k][p][1] = sat_signed((d.c * ri + d.s_re * xi - d.s_im * xr + half) >> 16, kLaneW);
        next[p][0] = sat_signed((d.c * xr - d.s_re * rr + d.s_im * ri + half) >> 16, kLaneW);
        next[p][1] = sat_signed((d.c * xi - d.s_re * ri - d.s_im * rr + half) >> 16, kLaneW);
      }
      std::memcpy(x, next, sizeof(x));
    }
  }

  // Result record
  QrdResult out;
  for (int k = 0; k < kStreams; ++k) out.rrec.perm[k] = perm[k];
  for (int k = 0; k < n_streams; ++k) {
    out.rrec.r_diag[k] =
        static_cast<uint32_t>(sat_unsigned(round_up_shift(r_diag[k], 2), 20));
    out.rrec.inv_r[k] = static_cast<uint32_t>(inv[k]);
    for (int i = 0; i < 8; ++i) {
      for (int part = 0; part < 2; ++part) {
        out.qh[k][i][part] = static_cast<int32_t>(
            sat_signed(round_up_shift(state[k][kStreams + i][part], 2), 16));
      }
    }
  }
  for (int j = 1; j < n_streams; ++j) {
    for (int k = 0; k < j; ++k) {
      int p = pair_index(k, j);
      for (int part = 0; part < 2; ++part) {
        out.rrec.r_off[p][part] = static_cast<int32_t>(
            sat_signed(round_up_shift(state[k][j][part], 2), 20));
      }
    }
  }
  return out;
}

void pack_rrec_wide(const RRecord& rrec, uint32_t* words) {
  constexpr int kOffLsb  = 3 * kStreams;
  constexpr int kInvLsb  = kOffLsb + 2 * 20 * kOffDiag;
  constexpr int kDiagLsb = kInvLsb + 24 * kStreams;
  for (int w = 0; w < 47; ++w) words[w] = 0;
  for (int k = 0; k < kStreams; ++k) set_bits(words, 3 * k, 3, rrec.perm[k] & 7);
  for (int p = 0; p < kOffDiag; ++p) {
    for (int c = 0; c < 2; ++c) {
      set_bits(words, kOffLsb + (2 * p + c) * 20, 20,
               static_cast<uint32_t>(rrec.r_off[p][c]) & 0xfffffu);
    }
  }
  for (int k = 0; k < kStreams; ++k) set_bits(words, kInvLsb + 24 * k, 24, rrec.inv_r[k]);
  for (int k = 0; k < kStreams; ++k) set_bits(words, kDiagLsb + 20 * k, 20, rrec.r_diag[k]);
}

// ============================================================================
// Rotation
// ============================================================================

void rotate(const QrdResult& channel, const int32_t y[8][2],
            int64_t ytilde[kStreams][2]) {
  for (int k = 0; k < kStreams; ++k) {
    int64_t sum_re = 0;
    int64_t sum_im = 0;
    for (int i = 0; i < 8; ++i) {
      int64_t qr = channel.qh[k][i][0];
      int64_t qi = channel.qh[k][i][1];
      sum_re += qr * y[i][0] - qi * y[i][1];
      sum_im += qr * y[i][1] + qi * y[i][0];
    }
    int64_t sums[2] = {sum_re, sum_im};
    for (int part = 0; part < 2; ++part) {
      int64_t x = sums[part];
      int64_t rounded = x >= 0 ? ((x + 512) >> 10) : ((x + 511) >> 10);
      ytilde[k][part] = sat_signed(rounded, 28);
    }
  }
}

// ============================================================================
// Derivation
// ============================================================================

uint32_t derive_sigma(uint32_t sigma2) {
  uint64_t v = static_cast<uint64_t>(sigma2) << 16;
  uint64_t r = isqrt64(v);
  if (v - r * r > r) ++r;
  return static_cast<uint32_t>(r);
}

uint32_t derive_mult(uint32_t scale, uint32_t sigma2) {
  if (sigma2 == 0) return 0xffffffffu;
  uint64_t num = static_cast<uint64_t>(scale) << 20;
  uint64_t q = num / sigma2;
  uint64_t rem = num % sigma2;
  if (2 * rem >= sigma2) ++q;
  return q > 0xffffffffull ? 0xffffffffu : static_cast<uint32_t>(q);
}

uint64_t derive_clip(uint32_t clip, uint32_t mult) {
  if (mult == 0) return PED_MAX;
  uint64_t num = static_cast<uint64_t>(clip) << 32;
  uint64_t q = (num + mult - 1) / mult;
  return q > PED_MAX ? PED_MAX : q;
}

// ============================================================================
// LLRs
// ============================================================================

uint32_t soft_magnitude(uint64_t cbar, uint64_t lambda, uint32_t mult,
                        uint32_t clip) {
  using u128 = unsigned __int128;
  uint64_t delta = cbar > lambda ? cbar - lambda : 0;
  u128 scaled = (static_cast<u128>(delta) * mult + (static_cast<u128>(1) << 31)) >> 32;
  if (scaled < 1) scaled = 1;
  if (scaled > clip) scaled = clip;
  return static_cast<uint32_t>(scaled);
}

void llr_beat(const LlrDesc& desc, const ResultHead& head, uint8_t llr[48]) {
  std::memset(llr, 0, 48);
  if (head.erasure || head.no_leaf) return;
  bool stopped = head.deadline_stop || head.budget_stop;
  bool soft = desc.soft_en && (!stopped || desc.early_keep);
  uint32_t clip = desc.llr_clip & 0x7f;
  int n_s = std::max(0, std::min(desc.n_streams, kStreams));
  int bytes = n_s <= kNarrowStreams ? 12 : 6;
  for (int k = 0; k < n_s; ++k) {
    int p = -1;
    for (int q = 0; q < n_s; ++q) {
      if (head.perm[q] == k) {
        p = q;
        break;
      }
    }
    if (p < 0) continue;
    int code = desc.modulation[k];
    int bits_i = pam_bits_i(code);
    int bits_q = pam_bits_q(code);
    uint32_t label_i = point_label(desc.label_i, bits_i, head.ml_idx[2 * p + 1]);
    uint32_t label_q = point_label(desc.label_q, bits_q, head.ml_idx[2 * p]);
    for (int b = 0; b < bits_i + bits_q; ++b) {
      bool i_axis = b < bits_i;
      int bit = i_axis ? (label_i >> b) & 1 : (label_q >> (b - bits_i)) & 1;
      uint32_t magnitude = clip;
      if (soft) {
        uint64_t cbar = i_axis ? head.cbar[2 * p + 1][b] : head.cbar[2 * p][b - bits_i];
        magnitude = soft_magnitude(cbar, head.lambda_ml, desc.llr_mult[k], clip);
      }
      llr[bytes * k + b] = static_cast<uint8_t>(bit ? -static_cast<int>(magnitude)
                                                 : static_cast<int>(magnitude));
    }
  }
}

}  // namespace sit
