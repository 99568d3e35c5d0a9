// ============================================================================
// sit_model_selftest.cc : standalone end-to-end checks of the model
// ============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <random>
#include <vector>

#include "sit_model.h"
#include "sit_model_arith.h"
#include "sit_model_search.h"

namespace {

// ============================================================================
// Register map
// ============================================================================

constexpr int kCfg = 0x040;
constexpr int kMod = 0x044;
constexpr int kSigma2 = 0x048;
constexpr int kLlr = 0x058;
constexpr int kLatency = 0x05C;
constexpr int kCadence = 0x060;
constexpr int kCap = 0x064;
constexpr int kPool = 0x068;
constexpr int kKbest = 0x06C;
constexpr int kKbParams = 0x030;
constexpr int kModHi = 0x0E0;
constexpr int kSigma2Hi = 0x0E4;
constexpr int kLabelI = 0x080;
constexpr int kLabelQ = 0x100;
constexpr int kBank = 0x020;
constexpr int kCommit = 0x024;
constexpr int kCommitStatus = 0x028;
constexpr int kStatus = 0x010;
constexpr int kIrqStatus = 0x014;
constexpr int kSymbol = 0x01C;

// First label bit of each PAM size in a label table
const int kLabelOffsets[7] = {0, 0, 2, 10, 34, 98, 258};

int failures = 0;
int checks = 0;

void expect(bool condition, const char* what) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("FAIL: %s (%s)\n", what, sit_model_note());
  }
}

// ============================================================================
// Model clock and ports
// ============================================================================

// The output sink is always ready, and every beat shown goes to on_beat
struct Bench {
  int cycle = 0;
  std::function<void(const svBitVecVal* data, int tuser, int show)> on_beat;

  void tick(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      sit_model_out_cycle(cycle, 0, 1);
      svBitVecVal data[12];
      int tuser = 0;
      int tlast = 0;
      int show = 0;
      while (sit_model_out_pop(data, &tuser, &tlast, &show)) {
        if (on_beat) on_beat(data, tuser, show);
      }
      ++cycle;
    }
  }

  // A commit waits out the serial derivation
  int write(int addr, uint32_t data) {
    int err = sit_model_apb_write(cycle, addr, static_cast<int>(data), 0xF);
    tick(addr == kCommit ? 86 : 2);
    return err;
  }

  int read(int addr) {
    int value = 0;
    sit_model_apb_read(cycle, addr, &value);
    tick(2);
    return value;
  }

  void send(const svBitVecVal* beat, int tuser, int cycles) {
    sit_model_in_beat(cycle, beat, tuser);
    tick(cycles);
  }

  // False when the symbol start is still held after limit cycles
  bool wait_admit(int tuser, int limit) {
    for (int waited = 0; !sit_model_admit_cycle_ok(cycle, tuser); ++waited) {
      if (waited == limit) return false;
      tick(1);
    }
    return true;
  }
};

// Descriptor fields up to the cadence. Wide also sets streams 4 to 7.
void program(Bench& bench, uint32_t cfg, uint32_t mod, uint32_t sigma2, uint32_t clip,
             uint32_t latency, uint32_t cadence, uint32_t vectors, bool wide = false) {
  bench.write(kCfg, cfg);
  bench.write(kMod, mod);
  if (wide) bench.write(kModHi, mod);
  for (int k = 0; k < 4; ++k) bench.write(kSigma2 + 4 * k, sigma2);
  for (int k = 0; k < 4 && wide; ++k) bench.write(kSigma2Hi + 4 * k, sigma2);
  bench.write(kLlr, 256u | (clip << 16));
  bench.write(kLatency, latency);
  bench.write(kCadence, cadence | (vectors << 16));
}

// Gray labels of every PAM size, with every bit inverted on request
void gray_labels(uint32_t table[21], bool inverted) {
  for (int p = 1; p <= 6; ++p) {
    for (int i = 0; i < (1 << p); ++i) {
      int gray = i ^ (i >> 1);
      if (inverted) gray ^= (1 << p) - 1;
      sit::set_bits(table, kLabelOffsets[p] + p * i, p, gray);
    }
  }
}

// Column beat j of the matrix of subcarrier sc
int column_tuser(int j, int sc, bool first, bool last) {
  int tuser = 1 | ((j & 3) << 4) | (sc << 6) | ((j >> 2) << 16);
  if (j == 0 && first) tuser |= 1 << 2;
  if (j == 0 && last) tuser |= 1 << 3;
  return tuser;
}

// Data beat of vector n, which starts the symbol when n is 0
int data_tuser(int n) { return (n == 0 ? 2 : 0) | (n << 6); }

// Four-column matrix with value on its first rank diagonal entries
void send_diagonal(Bench& bench, int sc, bool first, bool last, uint32_t value, int rank) {
  for (int j = 0; j < 4; ++j) {
    svBitVecVal beat[8] = {};
    if (j < rank) beat[j] = value;
    bench.send(beat, column_tuser(j, sc, first, last), 1);
  }
}

// ============================================================================
// Scenario
// ============================================================================

struct Scenario {
  int streams = 4;
  int antennas = 4;
  int modulation = 2;
  int mmse = 1;
  int n_vec = 16;
  int symbols = 3;
  int latency = 400;
  int cadence = 8;
  int budget = 0;
  int cap = 0;
  int soft = 0;
  int early_keep = 0;
  int llr_clip = 100;
  int pool = -1;   // negative keeps the reset value
  double snr_db = 40.0;
  int engines = 2;
  int lanes = 1;
  int kbest = 16;
  unsigned seed = 1;
  bool pace_data = true;
  int trace = 0;
};

struct Outcome {
  int beats = 0;
  int timing_errors = 0;
  int sign_errors = 0;
  int erased = 0;
  int early = 0;
  int vectors = 0;
  int ml_checked = 0;
  int ml_mismatch = 0;
  int passes = 0;
  int soft_values = 0;
  int budget_stops = 0;
  int exhausted = 0;
  int deadline_stops = 0;
  int kbest_results = 0;
  int kbest_checked = 0;
  int kbest_differ = 0;
  int variant_beats = 0;     // default-budget depth-first beats, not erased
  int variant_differ = 0;    // their bits that differ from the output signs
  int reference_beats = 0;   // K-best reference bits of the same K
  int reference_differ = 0;
};

int pam_bits(int code) { return code <= 1 ? 1 : code; }

Outcome run(const Scenario& sc) {
  Outcome out;
  sit_model_init(sc.engines, 64, 64, 64, 16);
  sit_model_set_lanes(sc.lanes);
  sit_model_trace(sc.trace);
  sit_model_keep_reference(sc.budget == 3 ? 1 : 0);
  int variant = -1;
  if (sc.budget == 3) {
    variant = sit_model_variant_add_policy(2);
    sit_model_keep_kbest_reference(sc.kbest);
  }
  std::mt19937 rng(sc.seed);
  std::normal_distribution<double> normal(0.0, 1.0);

  Bench bench;
  std::vector<int> sent_bits;
  std::vector<int> t0(sc.symbols, 0);
  bench.on_beat = [&](const svBitVecVal* data, int tuser, int show) {
    int sym = tuser & 0xFFFF;
    int vec = (tuser >> 16) & 0x3FF;
    ++out.beats;
    if (show != t0[sym] + sc.latency + vec * sc.cadence) ++out.timing_errors;
    if ((tuser >> 26) & 1) {
      ++out.erased;
      return;
    }
    // Early beats carry the best leaf found so far, so only their
    // magnitudes are counted
    bool early = (tuser >> 28) & 1;
    if (early) ++out.early;
    if (variant >= 0) {
      auto differ = [&](const svBitVecVal* bits) {
        int count = 0;
        for (int b = 0; b < 48; ++b) {
          int8_t value = static_cast<int8_t>((data[b / 4] >> (8 * (b % 4))) & 0xFF);
          if (static_cast<int>((bits[b / 32] >> (b % 32)) & 1u) != (value < 0 ? 1 : 0)) ++count;
        }
        return count;
      };
      svBitVecVal bits[2] = {0, 0};
      int erased = 1;
      if (sit_model_variant_bits(variant, sym, vec, bits, &erased) && !erased) {
        ++out.variant_beats;
        out.variant_differ += differ(bits);
      }
      if (sit_model_kbest_reference_bits(sym, vec, bits)) {
        ++out.reference_beats;
        out.reference_differ += differ(bits);
      }
    }
    int index = sym * sc.n_vec + vec;
    for (int b = 0; b < 48; ++b) {
      int sent = sent_bits[48 * index + b];
      int8_t value = static_cast<int8_t>((data[b / 4] >> (8 * (b % 4))) & 0xFF);
      if (value != 0 && value != sc.llr_clip && value != -sc.llr_clip) ++out.soft_values;
      if (early) continue;
      if (sent < 0) {
        if (value != 0) ++out.sign_errors;
      } else if ((value < 0) != (sent == 1) || value == 0) {
        ++out.sign_errors;
      }
    }
  };

  // Descriptor with Gray labels
  uint32_t cfg = sc.streams | (sc.antennas << 4) | (sc.mmse << 8) | (sc.soft << 9) |
                 (sc.early_keep << 10) | (sc.budget << 12);
  uint32_t mod = 0;
  for (int k = 0; k < 4; ++k) mod |= static_cast<uint32_t>(sc.modulation) << (4 * k);
  bool wide = sc.streams > 4;
  int columns = wide ? 8 : 4;
  int per_stream = wide ? 6 : 12;
  int bits = pam_bits(sc.modulation);
  double energy = sc.modulation == 0 ? 1.0 : 2.0 * ((1 << (2 * bits)) - 1) / 3.0;
  double sigma2 = sc.streams / std::pow(10.0, sc.snr_db / 10.0);
  uint32_t sigma2_code = static_cast<uint32_t>(std::lround(sigma2 * 65536.0));
  if (sigma2_code == 0) sigma2_code = 1;
  program(bench, cfg, mod, sigma2_code, sc.llr_clip, sc.latency, sc.cadence, sc.n_vec, wide);
  bench.write(kCap, static_cast<uint32_t>(sc.cap));
  if (sc.pool >= 0) bench.write(kPool, static_cast<uint32_t>(sc.pool));
  if (sc.budget == 3) bench.write(kKbest, static_cast<uint32_t>(sc.kbest));
  uint32_t table[21] = {};
  gray_labels(table, false);
  for (int w = 0; w < 21; ++w) {
    bench.write(kLabelI + 4 * w, table[w]);
    bench.write(kLabelQ + 4 * w, table[w]);
  }
  expect(bench.write(kCommit, 0x10000u) == 0, "commit accepted");
  int status = bench.read(kStatus);
  expect((status & 1) == 1, "descriptor pending after commit");

  // Channel upload, one four-column matrix every 30 cycles and one
  // eight-column matrix every 34
  std::vector<std::vector<std::complex<double>>> channel(sc.n_vec);
  auto q312 = [](double v) {
    long code = std::lround(v * 4096.0);
    if (code > 32767) code = 32767;
    if (code < -32768) code = -32768;
    return static_cast<uint32_t>(code) & 0xFFFFu;
  };
  for (int s = 0; s < sc.n_vec; ++s) {
    channel[s].assign(64, 0.0);
    for (int j = 0; j < columns; ++j) {
      svBitVecVal beat[8] = {};
      for (int i = 0; i < sc.antennas; ++i) {
        std::complex<double> h(normal(rng) / std::sqrt(2.0), normal(rng) / std::sqrt(2.0));
        if (j < sc.streams) {
          uint32_t re = q312(h.real());
          uint32_t im = q312(h.imag());
          beat[i] = re | (im << 16);
          channel[s][8 * j + i] = std::complex<double>(
              static_cast<int16_t>(re) / 4096.0, static_cast<int16_t>(im) / 4096.0);
        }
      }
      bench.send(beat, column_tuser(j, s, s == 0, s == sc.n_vec - 1), 1);
    }
    bench.tick(26);
  }

  // Symbols
  sent_bits.assign(48 * sc.n_vec * sc.symbols, -1);
  for (int sym = 0; sym < sc.symbols; ++sym) {
    expect(bench.wait_admit(2, 5000), "symbol admitted");
    t0[sym] = bench.cycle;
    for (int n = 0; n < sc.n_vec; ++n) {
      std::complex<double> x[8];
      int size = 1 << bits;
      for (int k = 0; k < sc.streams; ++k) {
        int ii = static_cast<int>(rng() % size);
        int qi = sc.modulation == 0 ? 0 : static_cast<int>(rng() % size);
        double si = 2 * ii - (size - 1);
        double sq = sc.modulation == 0 ? 0.0 : 2 * qi - (size - 1);
        x[k] = std::complex<double>(si, sq) / std::sqrt(energy);
        int gi = ii ^ (ii >> 1);
        int gq = qi ^ (qi >> 1);
        int base = 48 * (sym * sc.n_vec + n) + per_stream * k;
        for (int b = 0; b < bits; ++b) sent_bits[base + b] = (gi >> b) & 1;
        if (sc.modulation != 0) {
          for (int b = 0; b < bits; ++b) sent_bits[base + bits + b] = (gq >> b) & 1;
        }
      }
      svBitVecVal beat[8] = {};
      for (int i = 0; i < sc.antennas; ++i) {
        std::complex<double> y(normal(rng) * std::sqrt(sigma2 / 2),
                               normal(rng) * std::sqrt(sigma2 / 2));
        for (int k = 0; k < sc.streams; ++k) y += channel[n][8 * k + i] * x[k];
        beat[i] = q312(y.real()) | (q312(y.imag()) << 16);
      }
      bench.send(beat, data_tuser(n), sc.pace_data ? 4 : 1);
    }
    bench.tick(std::max(0, sc.latency + sc.cadence * sc.n_vec - 3 * sc.n_vec));
  }
  bench.tick(sc.latency + 200);
  sit_model_stats(&out.vectors, &out.ml_checked, &out.passes);
  out.ml_mismatch = sit_model_ml_mismatches();
  out.deadline_stops = sit_model_counter(7);
  out.budget_stops = sit_model_counter(8);
  out.exhausted = sit_model_counter(15);
  int overruns = 0;
  sit_model_kbest_stats(&out.kbest_results, &out.kbest_checked, &out.kbest_differ, &overruns);
  sit_model_keep_reference(0);
  sit_model_keep_kbest_reference(0);
  return out;
}

void report(const char* name, const Outcome& got) {
  std::printf("%-28s beats %4d timing %d signs %d erased %d early %d vectors %d "
              "ml %d/%d passes %d soft %d\n",
              name, got.beats, got.timing_errors, got.sign_errors, got.erased,
              got.early, got.vectors, got.ml_checked - got.ml_mismatch,
              got.ml_checked, got.passes, got.soft_values);
}

// ============================================================================
// Replay of a generated vector folder
// ============================================================================

// Programs the descriptor, sends every beat with the sink always ready and
// compares the hard LLR signs with the float max-log LLR signs of the
// generator (expected.txt). Returns the number of differing bits.
int replay(const std::string& folder, int engines) {
  sit_model_init(engines, 1024, 1024, 256, 16);
  Bench bench;
  std::vector<std::vector<int>> seen;
  bench.on_beat = [&](const svBitVecVal* data, int tuser, int show) {
    std::vector<int> beat(50);
    beat[0] = tuser;
    beat[1] = show;
    for (int b = 0; b < 48; ++b) {
      beat[2 + b] = static_cast<int8_t>((data[b / 4] >> (8 * (b % 4))) & 0xFF);
    }
    seen.push_back(beat);
  };

  std::ifstream writes(folder + "/program.txt");
  std::string line;
  while (std::getline(writes, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind;
    unsigned addr = 0;
    unsigned data = 0;
    fields >> kind >> std::hex >> addr >> data;
    bench.write(static_cast<int>(addr), data);
  }

  std::ifstream beats(folder + "/beats.hex");
  while (std::getline(beats, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string user_hex;
    std::string data_hex;
    fields >> user_hex >> data_hex;
    int tuser = static_cast<int>(std::stoul(user_hex, nullptr, 16));
    svBitVecVal words[8] = {};
    for (int w = 0; w < 8; ++w) {
      std::string part = data_hex.substr(64 - 8 * (w + 1), 8);
      words[w] = static_cast<svBitVecVal>(std::stoul(part, nullptr, 16));
    }
    bool data_beat = (tuser & 1) == 0;
    if (data_beat && (tuser & 2)) bench.wait_admit(tuser, 100000);
    bench.send(words, tuser, data_beat ? 4 : 8);
  }
  bench.tick(70000);

  std::ifstream expected(folder + "/expected.txt");
  int compared = 0;
  int differ = 0;
  size_t index = 0;
  while (std::getline(expected, line)) {
    if (line.empty() || line[0] == '#') continue;
    if (index >= seen.size()) break;
    std::string llr_part = line.substr(line.rfind('|') + 1);
    std::istringstream fields(llr_part);
    const std::vector<int>& beat = seen[index++];
    if ((beat[0] >> 26) & 1) continue;
    for (int b = 0; b < 48; ++b) {
      double value = 0.0;
      if (!(fields >> value)) break;
      if (value == 0.0) continue;
      ++compared;
      if ((value > 0) != (beat[2 + b] > 0)) ++differ;
    }
  }
  std::printf("replay %s: %zu beats, %d bits compared with float ML, %d differ\n",
              folder.c_str(), seen.size(), compared, differ);
  return differ;
}

// ============================================================================
// Search against exhaustive ML on random problems
// ============================================================================

struct SearchCounts {
  int problems = 0;
  int hard_differ = 0;
  int soft_ml_differ = 0;
  int cbar_differ = 0;
  int cbar_bits = 0;
  int clamped_bits = 0;
  int unordered = 0;
  int saturated_centers = 0;
  int saturated_peds = 0;
  long hard_passes = 0;
  long soft_passes = 0;
};

sit::Labels random_labels(std::mt19937& rng) {
  sit::Labels labels;
  if (rng() % 2 == 0) {
    for (int w = 0; w < 21; ++w) {
      labels.label_i[w] = rng();
      labels.label_q[w] = rng();
    }
    labels.label_i[20] &= 3u;
    labels.label_q[20] &= 3u;
    return labels;
  }
  gray_labels(labels.label_i, false);
  gray_labels(labels.label_q, true);
  return labels;
}

uint64_t random_clip(std::mt19937_64& rng) {
  switch (rng() % 5) {
    case 0: return 0;
    case 1: return rng() % (1u << 20);
    case 2: return rng() % (1ull << 28);
    case 3: return rng() % (1ull << 39);
    default: return sit::PED_MAX;
  }
}

// Hard and soft search of one problem against the exhaustive leaf and
// counter-hypothesis metrics
void compare_search(sit::CtxLoad load, const sit::Labels& labels,
                    SearchCounts* counts) {
  int idx[sit::kLevels];
  uint64_t lambda = 0;
  if (!sit::exhaustive_ml(load, 1L << 16, idx, &lambda)) return;
  ++counts->problems;
  if (lambda == sit::PED_MAX) ++counts->saturated_peds;
  for (int l = 0; l < load.n_levels; ++l) {
    if (load.center[l] == (1 << 19) - 1 || load.center[l] == -(1 << 19)) {
      ++counts->saturated_centers;
      break;
    }
  }

  auto is_ml = [&](const sit::ResultHead& head) {
    bool same = !head.no_leaf && head.lambda_ml == lambda;
    for (int l = 0; l < sit::kLevels; ++l) same = same && head.ml_idx[l] == idx[l];
    return same;
  };
  sit::ResultHead hard;
  sit::ResultHead soft;
  load.soft_en = 0;
  counts->hard_passes += sit::search_unlimited(load, &hard, labels);
  if (!is_ml(hard)) ++counts->hard_differ;
  load.soft_en = 1;
  counts->soft_passes += sit::search_unlimited(load, &soft, labels);
  if (!is_ml(soft)) ++counts->soft_ml_differ;

  uint64_t cbar[sit::kLevels][6];
  sit::exhaustive_cbar(load, labels, 1L << 16, cbar);
  bool cbar_same = true;
  for (int m = 0; m < sit::kLevels; ++m) {
    for (int j = 0; j < 6; ++j) {
      if (m < load.n_levels && j < load.pam_bits[m]) {
        ++counts->cbar_bits;
        uint64_t clamp = std::min<uint64_t>(lambda + load.clip_metric[m / 2], sit::PED_MAX);
        if (cbar[m][j] == clamp) ++counts->clamped_bits;
      }
      cbar_same = cbar_same && soft.cbar[m][j] == cbar[m][j];
    }
  }
  if (!cbar_same) ++counts->cbar_differ;
}

// Problems through QRD, rotation and prepare: well-conditioned, nearly
// singular channels and large receive samples that saturate the centers
// With wide set, five to eight streams of BPSK and QPSK, whose trees keep
// at most 65,536 leaves for the exhaustive search
void search_chain(int problems, unsigned seed, SearchCounts* counts,
                  bool wide = false) {
  std::mt19937 rng(seed);
  std::mt19937_64 rng64(seed);
  std::normal_distribution<double> normal(0.0, 1.0);
  for (int n = 0; n < problems; ++n) {
    int kind = static_cast<int>(rng() % 4);
    int n_s = wide ? 5 + static_cast<int>(rng() % 4) : 1 + static_cast<int>(rng() % 4);
    int n_a = n_s + static_cast<int>(rng() % (9 - n_s));
    if (kind == 1) n_a = n_s;
    int32_t h[8][sit::kStreams][2] = {};
    int32_t y[8][2] = {};
    double level = (rng() % 4 == 0) ? 3.0 : 0.7;
    double y_level = kind == 2 ? 7.0 : 1.5;
    auto clamp16 = [](double v) {
      return static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, v)));
    };
    for (int i = 0; i < n_a; ++i) {
      for (int j = 0; j < n_s; ++j) {
        for (int part = 0; part < 2; ++part) {
          h[i][j][part] = clamp16(normal(rng) * level * 4096.0);
        }
      }
      for (int part = 0; part < 2; ++part) {
        y[i][part] = clamp16(normal(rng) * y_level * 4096.0);
      }
    }
    // Nearly dependent columns give a tiny r_kk and a saturated reciprocal
    if (kind == 1 && n_s >= 2) {
      int j = 1 + static_cast<int>(rng() % (n_s - 1));
      double spread = (rng() % 2) ? 0.0 : 8.0;
      for (int i = 0; i < n_a; ++i) {
        for (int part = 0; part < 2; ++part) {
          h[i][j][part] = clamp16(h[i][0][part] + normal(rng) * spread);
        }
      }
    }
    uint32_t sigma2[sit::kStreams] = {};
    uint32_t sigma[sit::kStreams] = {};
    int drawn = wide ? sit::kStreams : 4;
    for (int k = 0; k < drawn; ++k) {
      sigma2[k] = 1 + static_cast<uint32_t>(rng() % 30000);
      sigma[k] = sit::derive_sigma(sigma2[k]);
    }
    int mmse = kind == 1 ? 0 : static_cast<int>(rng() % 2);
    sit::QrdResult channel = sit::qrd_matrix(h, n_a, n_s, mmse, sigma2, sigma);
    int64_t ytilde[sit::kStreams][2];
    sit::rotate(channel, y, ytilde);
    sit::PrepareDesc desc;
    desc.n_streams = n_s;
    long leaves = 1;
    for (int k = 0; k < drawn; ++k) {
      desc.modulation[k] = static_cast<int>(rng() % (wide ? 2 : 4));
      desc.clip_metric[k] = random_clip(rng64);
    }
    for (int k = 0; k < n_s; ++k) {
      int code = desc.modulation[channel.rrec.perm[k]];
      leaves <<= sit::pam_bits_i(code) + sit::pam_bits_q(code);
    }
    if (leaves > (wide ? (1L << 16) : (1L << 14))) continue;
    sit::Tag tag;
    sit::CtxLoad load = sit::prepare(desc, channel.rrec, ytilde, tag);
    compare_search(load, random_labels(rng), counts);
  }
}

// Loads with random fields: centers unrelated to the residuals, zero and
// tiny scales, and values on a coarse grid that make many PEDs tie
void search_synthetic(int problems, unsigned seed, SearchCounts* counts) {
  std::mt19937 rng(seed);
  std::mt19937_64 rng64(seed);
  auto signed_field = [&](int width, int grid) -> int64_t {
    int64_t half = int64_t{1} << (width - 1);
    if (grid > 0) {
      int64_t steps = static_cast<int64_t>(rng() % 17) - 8;
      return std::max(-half, std::min(half - 1, steps * grid));
    }
    int64_t span = int64_t{1} << (1 + rng64() % (width - 1));
    return static_cast<int64_t>(rng64() % static_cast<uint64_t>(span)) - span / 2;
  };
  for (int n = 0; n < problems; ++n) {
    sit::CtxLoad load;
    int n_s = 1 + static_cast<int>(rng() % 4);
    load.n_levels = 2 * n_s;
    long leaves = 1;
    for (int k = 0; k < n_s; ++k) {
      int code = static_cast<int>(rng() % 5);
      load.pam_bits[2 * k + 1] = sit::pam_bits_i(code);
      load.pam_bits[2 * k] = sit::pam_bits_q(code);
      leaves <<= load.pam_bits[2 * k + 1] + load.pam_bits[2 * k];
    }
    if (leaves > (1L << 12)) continue;
    int style = static_cast<int>(rng() % 3);
    int grid = style == 2 ? (1 << (8 + rng() % 10)) : 0;
    for (int k = 0; k < n_s; ++k) {
      switch (rng() % 6) {
        case 0: load.g[k] = 0; break;
        case 1: load.g[k] = 1 + rng() % 64; break;
        default:
          load.g[k] = grid > 0 ? static_cast<uint32_t>(grid * (rng() % 9))
                               : static_cast<uint32_t>(rng() % (1u << 22));
          break;
      }
      load.clip_metric[k] = random_clip(rng64);
    }
    for (int p = 0; p < 6; ++p) {
      for (int c = 0; c < 2; ++c) {
        load.a[p][c] = signed_field(24, grid);
        load.a_norm[p][c] = signed_field(24, grid > 0 ? 1 << (rng() % 12) : 0);
      }
    }
    for (int l = 0; l < load.n_levels; ++l) {
      load.resid[l] = signed_field(28, grid);
      switch (style) {
        case 0: {
          // Center near resid / g, 10 fraction bits, with an error
          int k = l / 2;
          int64_t guess = load.g[k] == 0 ? 0 : (load.resid[l] << 10) / load.g[k];
          guess += static_cast<int64_t>(rng() % 4097) - 2048;
          load.center[l] = sit::sat_signed(guess, 20);
          break;
        }
        case 1:
          load.center[l] = (rng() % 2) ? (1 << 19) - 1 : -(1 << 19);
          break;
        default:
          load.center[l] = signed_field(20, 0);
          break;
      }
    }
    compare_search(load, random_labels(rng), counts);
  }
}

void print_counts(const char* name, const SearchCounts& c) {
  std::printf("%-28s %d problems, hard differ %d, soft ML differ %d, cbar differ %d "
              "(%d bits, %d at the clamp), saturated centers %d, saturated ML PEDs %d, "
              "passes hard %ld soft %ld\n",
              name, c.problems, c.hard_differ, c.soft_ml_differ, c.cbar_differ,
              c.cbar_bits, c.clamped_bits, c.saturated_centers, c.saturated_peds,
              c.hard_passes, c.soft_passes);
}

// ============================================================================
// Soft LLRs against a direct evaluation
// ============================================================================

// Magnitude by 64-bit pieces: delta = hi 2^32 + lo
uint32_t direct_magnitude(uint64_t cbar, uint64_t lambda, uint32_t mult,
                          uint32_t clip) {
  uint64_t delta = cbar > lambda ? cbar - lambda : 0;
  uint64_t hi = delta >> 32;
  uint64_t lo = delta & 0xffffffffull;
  uint64_t low_product = lo * mult;
  uint64_t quotient = hi * mult + (low_product >> 32);
  if ((low_product & 0xffffffffull) >= (1ull << 31)) ++quotient;
  if (quotient == 0) quotient = 1;
  return quotient > clip ? clip : static_cast<uint32_t>(quotient);
}

int llr_check(int results, unsigned seed, int* bytes_checked) {
  std::mt19937 rng(seed);
  std::mt19937_64 rng64(seed);
  int differ = 0;
  *bytes_checked = 0;

  // Magnitudes alone, with deltas near rounding points and the clip
  for (int n = 0; n < 200000; ++n) {
    uint64_t lambda = rng64() % (1ull << (rng() % 41));
    uint64_t cbar = std::min<uint64_t>(sit::PED_MAX, lambda + rng64() % (1ull << (rng() % 41)));
    if (rng() % 4 == 0) cbar = rng64() & sit::PED_MAX;
    uint32_t mult = rng() % 3 == 0 ? 0xffffffffu : static_cast<uint32_t>(rng() >> (rng() % 32));
    uint32_t clip = 1 + rng() % 127;
    if (rng() % 4 == 0) {
      // delta m / 2^32 exactly at a half
      uint64_t target = (static_cast<uint64_t>(rng() % 256) << 32) | (1ull << 31);
      mult = 1u << (rng() % 12);
      cbar = std::min<uint64_t>(sit::PED_MAX, lambda + target / mult);
    }
    if (sit::soft_magnitude(cbar, lambda, mult, clip) !=
        direct_magnitude(cbar, lambda, mult, clip)) {
      ++differ;
    }
  }

  // Whole beats
  for (int n = 0; n < results; ++n) {
    sit::LlrDesc desc;
    desc.n_streams = 1 + static_cast<int>(rng() % 8);
    bool wide = desc.n_streams > 4;
    desc.soft_en = static_cast<int>(rng() % 4 != 0);
    desc.early_keep = static_cast<int>(rng() % 2);
    desc.llr_clip = 1 + rng() % 127;
    sit::Labels labels = random_labels(rng);
    std::memcpy(desc.label_i, labels.label_i, sizeof(desc.label_i));
    std::memcpy(desc.label_q, labels.label_q, sizeof(desc.label_q));
    for (int k = 0; k < sit::kStreams; ++k) {
      desc.modulation[k] = static_cast<int>(rng() % (wide ? 4 : 7));
      desc.llr_mult[k] = static_cast<uint32_t>(rng() >> (rng() % 32));
    }
    sit::ResultHead head;
    int order[sit::kStreams] = {0, 1, 2, 3, 4, 5, 6, 7};
    int used = wide ? sit::kStreams : 4;
    std::shuffle(order, order + used, rng);
    for (int k = 0; k < used; ++k) head.perm[k] = order[k];
    if (rng() % 8 == 0) head.perm[rng() % used] = static_cast<int>(rng() % used);
    head.lambda_ml = rng64() % (1ull << 36);
    for (int m = 0; m < 2 * used; ++m) {
      head.ml_idx[m] = static_cast<int>(rng() % (wide ? 8 : 64));
      for (int j = 0; j < 6; ++j) {
        uint64_t span = 1ull << (rng() % 40);
        head.cbar[m][j] = std::min<uint64_t>(sit::PED_MAX, head.lambda_ml + rng64() % span);
        if (rng() % 8 == 0) head.cbar[m][j] = rng64() % (head.lambda_ml + 1);
      }
    }
    head.deadline_stop = rng() % 6 == 0;
    head.budget_stop = !head.deadline_stop && rng() % 6 == 0;
    head.no_leaf = rng() % 20 == 0;
    head.erasure = head.no_leaf || rng() % 20 == 0;

    uint8_t got[48];
    sit::llr_beat(desc, head, got);

    // Byte 12k + b, or 6k + b beyond four streams, from the output
    // section's rules
    int per_stream = wide ? 6 : 12;
    for (int byte = 0; byte < 48; ++byte) {
      int k = byte / per_stream;
      int b = byte % per_stream;
      int expected = 0;
      int p = -1;
      for (int q = desc.n_streams - 1; q >= 0; --q) {
        if (head.perm[q] == k) p = q;
      }
      int bits_i = desc.modulation[k] == 0 ? 1 : (desc.modulation[k] < 2 ? 1 : desc.modulation[k]);
      int bits_q = desc.modulation[k] == 0 ? 0 : bits_i;
      bool stopped = head.deadline_stop || head.budget_stop;
      if (!head.erasure && !head.no_leaf && k < desc.n_streams && p >= 0 &&
          b < bits_i + bits_q) {
        int axis_bits = b < bits_i ? bits_i : bits_q;
        int index = b < bits_i ? head.ml_idx[2 * p + 1] : head.ml_idx[2 * p];
        int bit_in_label = b < bits_i ? b : b - bits_i;
        const uint32_t* table = b < bits_i ? desc.label_i : desc.label_q;
        int pos = kLabelOffsets[axis_bits] + axis_bits * index + bit_in_label;
        int label_bit = (table[pos / 32] >> (pos % 32)) & 1;
        int magnitude = static_cast<int>(desc.llr_clip);
        if (desc.soft_en && (!stopped || desc.early_keep)) {
          int entry = b < bits_i ? b : 6 + b - bits_i;
          uint64_t cbar = entry < 6 ? head.cbar[2 * p + 1][entry] : head.cbar[2 * p][entry - 6];
          magnitude = static_cast<int>(
              direct_magnitude(cbar, head.lambda_ml, desc.llr_mult[k], desc.llr_clip));
        }
        expected = label_bit ? -magnitude : magnitude;
      }
      ++*bytes_checked;
      if (static_cast<int8_t>(got[byte]) != expected) ++differ;
    }
  }
  return differ;
}

// Clip radius: the smallest metric difference whose LLR reaches the clip
int derive_check(int values, unsigned seed) {
  std::mt19937 rng(seed);
  int differ = 0;
  for (int n = 0; n < values; ++n) {
    uint32_t clip = 1 + rng() % 127;
    uint32_t scale = rng() % 65536;
    uint32_t sigma2 = rng() % (1u << 20);
    uint32_t mult = sit::derive_mult(scale, sigma2);
    uint64_t radius = sit::derive_clip(clip, mult);
    if (mult == 0) {
      if (radius != sit::PED_MAX) ++differ;
      continue;
    }
    unsigned __int128 need = static_cast<unsigned __int128>(clip) << 32;
    bool ceiling = static_cast<unsigned __int128>(radius) * mult >= need &&
                   static_cast<unsigned __int128>(radius - 1) * mult < need;
    if (!ceiling || radius >= (1ull << 39)) ++differ;
    if (sit::soft_magnitude(radius, 0, mult, clip) != clip) ++differ;
  }
  return differ;
}

// ============================================================================
// Counts above the port sizes
// ============================================================================

// The QRD must treat 9 to 15 antennas and streams as 8
int over_range_check(unsigned seed) {
  std::mt19937 rng(seed);
  int differ = 0;
  for (int n = 0; n < 200; ++n) {
    int32_t h[8][sit::kStreams][2];
    for (auto& row : h) {
      for (auto& entry : row) {
        entry[0] = static_cast<int16_t>(rng() & 0x3FFF) - 0x2000;
        entry[1] = static_cast<int16_t>(rng() & 0x3FFF) - 0x2000;
      }
    }
    uint32_t sigma2[sit::kStreams];
    uint32_t sigma[sit::kStreams];
    for (int k = 0; k < sit::kStreams; ++k) {
      sigma2[k] = 1 + static_cast<uint32_t>(rng() % 30000);
      sigma[k] = sit::derive_sigma(sigma2[k]);
    }
    int mmse = static_cast<int>(rng() % 2);
    int n_a = 9 + static_cast<int>(rng() % 7);
    int n_s = 9 + static_cast<int>(rng() % 7);
    sit::QrdResult over = sit::qrd_matrix(h, n_a, n_s, mmse, sigma2, sigma);
    sit::QrdResult full = sit::qrd_matrix(h, 8, 8, mmse, sigma2, sigma);
    uint32_t over_rec[47];
    uint32_t full_rec[47];
    sit::pack_rrec_wide(over.rrec, over_rec);
    sit::pack_rrec_wide(full.rrec, full_rec);
    if (std::memcmp(over.qh, full.qh, sizeof(over.qh)) != 0 ||
        std::memcmp(over_rec, full_rec, sizeof(over_rec)) != 0) {
      ++differ;
    }
  }
  return differ;
}

// ============================================================================
// Channel written after a burst of matrices
// ============================================================================

// Last result transfer of n matrices whose column 3 beats reach s_axis in
// cycles first + 4i + 3, worked out from the QR section's resource table
// on its own: ingress offers a matrix from the next cycle, one beat a cycle.
int qrd_last_transfer(int n, int first) {
  const int kNone = -1;
  std::vector<int> col0(n, kNone), col3(n, kNone), start(n, kNone), out(n, kNone);
  int beat_matrix = 0;
  int beat_column = 0;
  int last_out = kNone;
  for (int t = first; out[n - 1] == kNone; ++t) {
    auto before = [t](int x) { return x != kNone && x < t; };
    int buffers = 0;
    int order = 0;
    int entries = 0;
    bool slot_busy[5] = {};
    for (int i = 0; i < n; ++i) {
      if (before(col0[i]) && !before(start[i] == kNone ? kNone : start[i] + 105)) ++buffers;
      if (before(col3[i]) && !before(start[i])) ++order;
      if (before(start[i]) && !before(out[i])) ++entries;
      if (before(start[i]) && start[i] + 105 >= t) slot_busy[(start[i] % 15) / 3] = true;
    }
    for (int i = 0; i < n; ++i) {
      if (out[i] != kNone) continue;
      int offer = start[i] == kNone ? t + 1 : start[i] + 165;
      if (last_out != kNone) offer = std::max(offer, last_out + 5);
      if (start[i] != kNone && t >= offer) {
        out[i] = t;
        last_out = t;
      }
      break;
    }
    for (int i = 0; i < n; ++i) {
      if (start[i] != kNone) continue;
      if (before(col3[i]) && t % 3 == 0 && !slot_busy[(t % 15) / 3] &&
          t >= col3[i] + 5 && entries < 8) {
        start[i] = t;
      }
      break;
    }
    if (beat_matrix < n && t >= first + 4 * beat_matrix + 4) {
      if (beat_column == 0) {
        if (buffers < 6) {
          col0[beat_matrix] = t;
          beat_column = 1;
        }
      } else if (beat_column < 3) {
        ++beat_column;
      } else if (order < 8) {
        col3[beat_matrix] = t;
        ++beat_matrix;
        beat_column = 0;
      }
    }
  }
  return last_out;
}

// A new-channel symbol start is first admitted six cycles after the last
// result transfer: qrd_busy falls in w + 1 and chmem writes in w + 1 to w + 4.
// Returns the admitted cycle minus the predicted one.
int chan_written_check(int matrices) {
  sit_model_init(2, 64, 64, 64, 16);
  Bench bench;
  program(bench, 4u | (4u << 4) | (1u << 8), 0x2222u, 700u, 100u, 400u, 8u, 4u);
  bench.write(kCommit, 0x10000u);
  bench.tick(7);

  int first = bench.cycle;
  for (int m = 0; m < matrices; ++m) {
    send_diagonal(bench, m % 64, m == 0, m == matrices - 1, 0x2000u, 4);
  }
  int predicted = qrd_last_transfer(matrices, first) + 6;
  while (!sit_model_admit_cycle_ok(bench.cycle, 2) && bench.cycle < predicted + 1000) bench.tick(1);
  return bench.cycle - predicted;
}

// ============================================================================
// Upload left open on a bank that starts to drain
// ============================================================================

// Bank 1 takes an upload that is still open when a second flip makes it
// draining. The rest of that upload, sent once the bank is free, must be
// dropped without an end token, so a new upload on bank 1 stays loading.
// Returns the BANK register at the end; bank 1 state is in bits 6:4.
int drain_discard_check(int* bank_errors, int* framing_errors) {
  sit_model_init(2, 64, 64, 64, 16);
  Bench bench;
  auto matrix = [&](int sc, bool first, bool last) {
    send_diagonal(bench, sc, first, last, 0x1000u, 1);
  };
  int symbol_index = 0;
  auto symbol = [&]() {
    expect(bench.wait_admit(2, 5000), "drain check symbol admitted");
    for (int n = 0; n < 4; ++n) {
      svBitVecVal beat[8] = {};
      bench.send(beat, data_tuser(n), 4);
    }
    ++symbol_index;
  };
  auto commit = [&]() {
    expect(bench.write(kCommit, 0x10000u | static_cast<uint32_t>(symbol_index)) == 0,
           "drain check commit accepted");
  };

  program(bench, 1u | (1u << 4), 1u, 100u, 100u, 400u, 8u, 4u);

  // Bank 0 loaded and made active
  for (int sc = 0; sc < 4; ++sc) matrix(sc, sc == 0, sc == 3);
  bench.tick(30);
  commit();
  symbol();

  // Bank 1 opened but not ended, then made active
  matrix(0, true, false);
  matrix(1, false, false);
  bench.tick(30);
  commit();
  symbol();

  // Third flip: bank 1 starts to drain with its upload open
  commit();
  symbol();
  int waited = 0;
  while (((bench.read(kBank) >> 4) & 7) != 0 && waited < 5000) waited += 3;
  expect(waited < 5000, "drain check bank 1 drained");

  // Rest of the old upload, then a new upload that stays open
  matrix(2, false, false);
  matrix(3, false, true);
  matrix(0, true, false);
  bench.tick(600);
  *bank_errors = sit_model_counter(1);
  *framing_errors = sit_model_counter(0);
  return bench.read(kBank);
}

// ============================================================================
// Budget registers
// ============================================================================

// Reset values of the budget fields, and the pool check of a commit against
// the first-leaf reserve 2 N_s N_vec of a full symbol
void budget_register_check() {
  sit_model_init(2, 64, 64, 64, 16);
  Bench bench;
  expect(bench.read(kCfg) == 0x2000, "CFG resets to the pooled policy");
  expect(bench.read(kCap) == 0xFFFF, "CAP resets to 65,535");
  expect(bench.read(kPool) == 0x19000, "POOL resets to 102,400");

  bench.write(kCfg, 4u | (4u << 4) | (2u << 12));
  bench.write(kMod, 0x3333u);
  bench.write(kLlr, 256u | (100u << 16));
  bench.write(kLatency, 400u);
  bench.write(kCadence, 8u | (64u << 16));
  bench.write(kPool, 2 * 4 * 64 - 1);
  expect(bench.write(kCommit, 0) == 1, "pool below the reserve refused");
  expect(bench.read(kCommitStatus) == 8, "pool below the reserve gives code 8");
  bench.write(kCfg, 4u | (4u << 4) | (1u << 12));
  expect(bench.write(kCommit, 0) == 0, "small pool accepted under the cap policy");
  bench.write(kCfg, 4u | (4u << 4) | (2u << 12));
  bench.write(kPool, 2 * 4 * 64);
  bench.write(kCommit, 0);
  expect(bench.read(kCommitStatus) == 2, "second commit finds one pending");
}

// ============================================================================
// K-best search
// ============================================================================

struct KbestCounts {
  int problems = 0;
  int differ = 0;
  int soft_bits = 0;
  int saturated_centers = 0;
  int by_leaves[17] = {};
};

long leaf_count(const sit::CtxLoad& load) {
  long leaves = 1;
  for (int l = 0; l < load.n_levels; ++l) leaves <<= load.pam_bits[l];
  return leaves;
}

// K-best with K at least the leaf count against the unlimited depth-first
// search of the same load, hard and soft: decision, PED and every metric
void compare_kbest(sit::CtxLoad load, const sit::Labels& labels, std::mt19937& rng,
                   KbestCounts* counts) {
  long leaves = leaf_count(load);
  if (leaves > 16) return;
  ++counts->problems;
  ++counts->by_leaves[leaves];
  for (int l = 0; l < load.n_levels; ++l) {
    if (load.center[l] == (1 << 19) - 1 || load.center[l] == -(1 << 19)) {
      ++counts->saturated_centers;
      break;
    }
  }
  load.kb_k = static_cast<int>(leaves + rng() % (17 - leaves));
  bool same = true;
  for (int soft = 0; soft < 2; ++soft) {
    load.soft_en = soft;
    sit::ResultHead depth_first;
    sit::ResultHead kbest;
    std::vector<sit::KbestLeaf> list;
    sit::search_unlimited(load, &depth_first, labels);
    sit::kbest_search(load, labels, &kbest, &list);
    same = same && static_cast<long>(list.size()) == leaves;
    same = same && !depth_first.no_leaf && kbest.lambda_ml == depth_first.lambda_ml;
    for (int l = 0; l < sit::kLevels; ++l) {
      same = same && kbest.ml_idx[l] == depth_first.ml_idx[l];
    }
    for (int m = 0; m < sit::kLevels; ++m) {
      for (int j = 0; j < 6; ++j) {
        same = same && kbest.cbar[m][j] == depth_first.cbar[m][j];
        if (soft && m < load.n_levels && j < load.pam_bits[m]) ++counts->soft_bits;
      }
    }
    same = same && kbest.passes == 0 && !kbest.erasure && !kbest.no_leaf &&
           !kbest.deadline_stop && !kbest.budget_stop && !kbest.chan_bad && !kbest.late;
  }
  if (!same) ++counts->differ;
}

// Trees of at most 16 leaves through QRD, rotation and prepare, with nearly
// dependent columns whose tiny r_kk saturates centers
void kbest_chain(int problems, unsigned seed, KbestCounts* counts) {
  std::mt19937 rng(seed);
  std::mt19937_64 rng64(seed);
  std::normal_distribution<double> normal(0.0, 1.0);
  auto clamp16 = [](double v) {
    return static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, v)));
  };
  for (int n = 0; n < problems; ++n) {
    int n_s = 1 + static_cast<int>(rng() % 4);
    bool dependent = n_s >= 2 && rng() % 3 == 0;
    int n_a = dependent ? n_s : n_s + static_cast<int>(rng() % (9 - n_s));
    int32_t h[8][sit::kStreams][2] = {};
    int32_t y[8][2] = {};
    double y_level = (rng() % 3 == 0) ? 7.0 : 1.5;
    for (int i = 0; i < n_a; ++i) {
      for (int j = 0; j < n_s; ++j) {
        for (int part = 0; part < 2; ++part) h[i][j][part] = clamp16(normal(rng) * 0.7 * 4096.0);
      }
      for (int part = 0; part < 2; ++part) y[i][part] = clamp16(normal(rng) * y_level * 4096.0);
    }
    if (dependent) {
      int j = 1 + static_cast<int>(rng() % (n_s - 1));
      double spread = (rng() % 2) ? 0.0 : 8.0;
      for (int i = 0; i < n_a; ++i) {
        for (int part = 0; part < 2; ++part) {
          h[i][j][part] = clamp16(h[i][0][part] + normal(rng) * spread);
        }
      }
    }
    uint32_t sigma2[sit::kStreams] = {};
    uint32_t sigma[sit::kStreams] = {};
    for (int k = 0; k < 4; ++k) {
      sigma2[k] = 1 + static_cast<uint32_t>(rng() % 30000);
      sigma[k] = sit::derive_sigma(sigma2[k]);
    }
    int mmse = dependent ? 0 : static_cast<int>(rng() % 2);
    sit::QrdResult channel = sit::qrd_matrix(h, n_a, n_s, mmse, sigma2, sigma);
    int64_t ytilde[sit::kStreams][2];
    sit::rotate(channel, y, ytilde);
    sit::PrepareDesc desc;
    desc.n_streams = n_s;
    for (int k = 0; k < 4; ++k) {
      desc.modulation[k] = static_cast<int>(rng() % 3);
      desc.clip_metric[k] = random_clip(rng64);
    }
    sit::Tag tag;
    sit::CtxLoad load = sit::prepare(desc, channel.rrec, ytilde, tag);
    compare_kbest(load, random_labels(rng), rng, counts);
  }
}

// Random loads whose residual sums stay in the Z range, as R entries in
// their formats keep them, with centers unrelated to the residuals and
// values on a grid that make PEDs tie
void kbest_synthetic(int problems, unsigned seed, KbestCounts* counts) {
  std::mt19937 rng(seed);
  std::mt19937_64 rng64(seed);
  auto field = [&](int64_t limit, int64_t grid) -> int64_t {
    if (grid > 0) {
      int64_t steps = static_cast<int64_t>(rng() % 17) - 8;
      return std::max(-limit, std::min(limit, steps * grid));
    }
    return static_cast<int64_t>(rng64() % static_cast<uint64_t>(2 * limit + 1)) - limit;
  };
  for (int n = 0; n < problems; ++n) {
    sit::CtxLoad load;
    int n_s = 1 + static_cast<int>(rng() % 4);
    load.n_levels = 2 * n_s;
    for (int k = 0; k < n_s; ++k) {
      int code = static_cast<int>(rng() % 3);
      load.pam_bits[2 * k + 1] = sit::pam_bits_i(code);
      load.pam_bits[2 * k] = sit::pam_bits_q(code);
    }
    if (leaf_count(load) > 16) continue;
    int64_t grid = (rng() % 2) ? (int64_t{1} << (8 + rng() % 10)) : 0;
    for (int k = 0; k < n_s; ++k) {
      load.g[k] = (rng() % 6 == 0) ? 0u
                  : grid > 0      ? static_cast<uint32_t>(grid * (rng() % 9))
                                  : static_cast<uint32_t>(rng() % (1u << 22));
      load.clip_metric[k] = random_clip(rng64);
    }
    // |a s| within 38.7 in Z units, beside residuals of at most 256
    for (int k = 0; k < n_s; ++k) {
      for (int j = k + 1; j < n_s; ++j) {
        int p = sit::pair_index(k, j);
        int spread = std::max((1 << load.pam_bits[2 * j + 1]) - 1, 1);
        int64_t limit = static_cast<int64_t>(38.7 * 65536.0) / spread;
        for (int c = 0; c < 2; ++c) {
          load.a[p][c] = field(limit, grid);
          load.a_norm[p][c] = field((1 << 23) - 1, 0);
        }
      }
    }
    for (int l = 0; l < load.n_levels; ++l) {
      load.resid[l] = field(int64_t{256} << 16, grid);
      load.center[l] = (rng() % 4 == 0) ? ((rng() % 2) ? (1 << 19) - 1 : -(1 << 19))
                                        : field((1 << 19) - 1, 0);
    }
    compare_kbest(load, random_labels(rng), rng, counts);
  }
}

// Frontier merge of ordered children against a sort by PED, parent rank and
// place in the parent's order: every shape of up to three parents with two
// children and PEDs 0 to 2, then random shapes of up to 16 parents
int kbest_merge_check(unsigned seed, int* cases) {
  int differ = 0;
  *cases = 0;
  auto brute = [](const std::vector<std::vector<uint64_t>>& peds, int k) {
    struct Entry {
      uint64_t ped;
      int parent;
      int child;
    };
    std::vector<Entry> all;
    for (size_t p = 0; p < peds.size(); ++p) {
      for (size_t c = 0; c < peds[p].size(); ++c) {
        all.push_back({peds[p][c], static_cast<int>(p), static_cast<int>(c)});
      }
    }
    std::stable_sort(all.begin(), all.end(), [](const Entry& a, const Entry& b) {
      if (a.ped != b.ped) return a.ped < b.ped;
      if (a.parent != b.parent) return a.parent < b.parent;
      return a.child < b.child;
    });
    std::vector<sit::KbestPick> picks;
    for (int i = 0; i < k && i < static_cast<int>(all.size()); ++i) {
      sit::KbestPick pick;
      pick.parent = all[i].parent;
      pick.child = all[i].child;
      picks.push_back(pick);
    }
    return picks;
  };
  auto same = [](const std::vector<sit::KbestPick>& a, const std::vector<sit::KbestPick>& b) {
    if (a.size() != b.size()) return false;
    for (size_t i = 0; i < a.size(); ++i) {
      if (a[i].parent != b[i].parent || a[i].child != b[i].child) return false;
    }
    return true;
  };

  // Exhaustive: parents 1 to 3, children 1 or 2 each, PEDs 0 to 2
  for (int parents = 1; parents <= 3; ++parents) {
    int shapes = 1;
    for (int p = 0; p < parents; ++p) shapes *= 2 * 3 * 3;
    for (int code = 0; code < shapes; ++code) {
      std::vector<std::vector<uint64_t>> peds(parents);
      int rest = code;
      bool ordered = true;
      for (int p = 0; p < parents; ++p) {
        int count = 1 + rest % 2;
        rest /= 2;
        uint64_t first = rest % 3;
        rest /= 3;
        uint64_t second = rest % 3;
        rest /= 3;
        peds[p].push_back(first);
        if (count == 2) peds[p].push_back(second);
        ordered = ordered && (count == 1 || second >= first);
      }
      if (!ordered) continue;
      for (int k = 1; k <= 16; ++k) {
        ++*cases;
        if (!same(sit::kbest_merge(peds, k), brute(peds, k))) ++differ;
      }
    }
  }

  // Random ordered children of up to 16 parents and 64 children each
  std::mt19937 rng(seed);
  for (int n = 0; n < 20000; ++n) {
    int parents = 1 + static_cast<int>(rng() % 16);
    uint64_t span = 1 + rng() % 40;
    std::vector<std::vector<uint64_t>> peds(parents);
    for (auto& set : peds) {
      int count = 1 << (rng() % 7);
      uint64_t ped = rng() % span;
      for (int c = 0; c < count; ++c) {
        set.push_back(ped);
        ped += rng() % 3 == 0 ? rng() % span : 0;
      }
    }
    int k = 1 + static_cast<int>(rng() % 16);
    ++*cases;
    if (!same(sit::kbest_merge(peds, k), brute(peds, k))) ++differ;
  }

  // Unordered children follow the frontier, not the sort: parent 0 has PEDs
  // 5 then 1, parent 1 has 3, so the survivors are (1, 0) and (0, 0)
  std::vector<std::vector<uint64_t>> unordered = {{5, 1}, {3}};
  std::vector<sit::KbestPick> picks = sit::kbest_merge(unordered, 2);
  ++*cases;
  if (picks.size() != 2 || picks[0].parent != 1 || picks[1].parent != 0 ||
      picks[1].child != 0) {
    ++differ;
  }
  return differ;
}

// Order of the children against the enumeration steps 1 to 4, taken
// literally: one stream whose Q level has a single point, so that with one
// parent the top level keeps the first K children of the order, and the
// leaves show them as a set for every K
int kbest_order_check(int problems, unsigned seed, int* cases) {
  std::mt19937_64 rng(seed);
  int differ = 0;
  *cases = 0;
  for (int n = 0; n < problems; ++n) {
    sit::CtxLoad load;
    load.n_levels = 2;
    load.pam_bits[1] = 1 + static_cast<int>(rng() % 6);
    load.pam_bits[0] = 0;
    int size = 1 << load.pam_bits[1];
    switch (rng() % 4) {
      case 0: load.g[0] = 0; break;
      case 1: load.g[0] = static_cast<uint32_t>(rng() % 64); break;
      default: load.g[0] = static_cast<uint32_t>(rng() % (1u << 22)); break;
    }
    int64_t g = load.g[0];
    load.resid[1] = static_cast<int64_t>(rng() % (1u << 28)) - (1 << 27);
    if (rng() % 3 == 0 && g > 0) {
      // Halfway between two points, so that PEDs tie
      int64_t point = 2 * static_cast<int64_t>(rng() % size) - (size - 1);
      load.resid[1] = sit::sat_signed(static_cast<sit::i128>(g) * point + g, 28);
    }
    load.center[1] = static_cast<int64_t>(rng() % (1u << 20)) - (1 << 19);
    load.resid[0] = static_cast<int64_t>(rng() % (1u << 28)) - (1 << 27);

    // Steps 1 to 4
    int64_t z = load.resid[1];
    int i0 = 0;
    if (size > 1) {
      int64_t start = (load.center[1] >> 11) + size / 2;
      i0 = static_cast<int>(std::max<int64_t>(0, std::min<int64_t>(start, size - 1)));
    }
    auto d_of = [&](int i) { return static_cast<sit::i128>(z) - static_cast<sit::i128>(g) * (2 * i - (size - 1)); };
    int ib = i0;
    if (d_of(i0) > g && i0 < size - 1) {
      ib = i0 + 1;
    } else if (d_of(i0) < -g && i0 > 0) {
      ib = i0 - 1;
    }
    int delta = d_of(ib) >= 0 ? 1 : -1;
    std::vector<int> order = {ib};
    for (int step = 1; step < size; ++step) {
      for (int side : {1, -1}) {
        int i = ib + side * step * delta;
        if (i >= 0 && i < size) order.push_back(i);
      }
    }

    for (int k = 1; k <= std::min(size, 16); ++k) {
      load.kb_k = k;
      sit::ResultHead head;
      std::vector<sit::KbestLeaf> leaves;
      sit::kbest_search(load, sit::Labels(), &head, &leaves);
      std::vector<int> got;
      for (const auto& leaf : leaves) got.push_back(leaf.path[1]);
      std::vector<int> want(order.begin(), order.begin() + k);
      std::sort(got.begin(), got.end());
      std::sort(want.begin(), want.end());
      ++*cases;
      if (got != want) ++differ;
    }
  }
  return differ;
}

// Beat layout of the metrics against the LLR unit's table: beat p (or p / 2
// beyond four streams), entry b of I-axis bit b and 6 + b - p_I (or 6h + b and
// 6h + 3 + b - p_I) of Q-axis bit b, for every bit of every stream count
int cbar_layout_check(unsigned seed, int* bits) {
  std::mt19937_64 rng(seed);
  int differ = 0;
  *bits = 0;
  for (int n_s = 1; n_s <= 8; ++n_s) {
    for (int code = 0; code <= (n_s <= 4 ? 6 : 3); ++code) {
      sit::ResultHead head;
      for (auto& level : head.cbar) {
        for (auto& metric : level) metric = rng() & sit::PED_MAX;
      }
      int p_i = sit::pam_bits_i(code);
      int p_q = sit::pam_bits_q(code);
      for (int p = 0; p < n_s; ++p) {
        int beat = n_s <= 4 ? p : p / 2;
        int h = p % 2;
        uint64_t entries[12];
        sit::cbar_beat(head, 2 * n_s, true, beat, entries);
        for (int b = 0; b < p_i + p_q; ++b) {
          bool i_axis = b < p_i;
          int entry = n_s <= 4 ? (i_axis ? b : 6 + b - p_i)
                               : (i_axis ? 6 * h + b : 6 * h + 3 + b - p_i);
          uint64_t metric = i_axis ? head.cbar[2 * p + 1][b] : head.cbar[2 * p][b - p_i];
          ++*bits;
          if (entries[entry] != metric) ++differ;
        }
        sit::cbar_beat(head, 2 * n_s, false, beat, entries);
        for (uint64_t entry : entries) {
          if (entry != 0) ++differ;
        }
      }
    }
  }
  return differ;
}

// ============================================================================
// K-best registers
// ============================================================================

// Lane parameters, the KBEST field, the unmapped offsets and commit codes
// 11 and 12 with their place after code 8
void kbest_register_check() {
  for (int lanes : {3, 1}) {
    sit_model_init(2, 64, 64, 64, 16);
    sit_model_set_lanes(lanes);
    Bench bench;
    int value = 0;
    uint32_t expected = lanes == 3 ? 0x05400603u : 0x05401001u;
    expect(sit_model_apb_read(bench.cycle, kKbParams, &value) == 0 &&
               static_cast<uint32_t>(value) == expected,
           "KB_PARAMS gives the lanes, the shortest cadence and L_KB");
    bench.tick(2);
    expect(sit_model_apb_write(bench.cycle, kKbParams, 0, 0xF) == 1,
           "a write to KB_PARAMS is refused");
    bench.tick(2);
    expect(bench.read(kKbest) == 0x10, "KBEST resets to 16");
    sit_model_apb_write(bench.cycle, kKbest, -1, 0x2);
    bench.tick(2);
    expect(bench.read(kKbest) == 0x10, "KBEST ignores bytes without a strobe");
    sit_model_apb_write(bench.cycle, kKbest, -1, 0x1);
    bench.tick(2);
    expect(bench.read(kKbest) == 0x1F, "KBEST holds five bits");

    // Every offset below 0x240 answers as the register map lists it
    bool map_ok = true;
    for (int addr = 0; addr < 0x240; addr += 4) {
      bool unmapped = addr == 0x00C || (addr >= 0x038 && addr <= 0x03C) ||
                      (addr >= 0x070 && addr <= 0x07C) || (addr >= 0x0D4 && addr <= 0x0DC) ||
                      (addr >= 0x0F4 && addr <= 0x0FC) || (addr >= 0x154 && addr <= 0x1FC);
      value = 0x5A5A5A5A;
      int error = sit_model_apb_read(bench.cycle, addr, &value);
      bench.tick(2);
      if (unmapped) {
        map_ok = map_ok && error == 1 && value == 0;
      } else {
        map_ok = map_ok && error == 0;
      }
    }
    expect(map_ok, "mapped and unmapped offsets below 0x240");

    // Commit codes, one check at a time from a K-best descriptor that passes
    uint32_t cadence_min = lanes == 3 ? 6 : 16;
    auto commit_code = [&](uint32_t cfg, uint32_t latency, uint32_t cadence, uint32_t k,
                           uint32_t clip, uint32_t commit) {
      bench.write(kCfg, cfg);
      bench.write(kMod, 0x3333u);
      bench.write(kLlr, 256u | (clip << 16));
      bench.write(kLatency, latency);
      bench.write(kCadence, cadence | (64u << 16));
      bench.write(kKbest, k);
      bench.write(kCap, 0);
      bench.write(kPool, 0);
      bench.write(kCommit, commit);
      return bench.read(kCommitStatus);
    };
    uint32_t kbest_cfg = 4u | (4u << 4) | (3u << 12);
    expect(commit_code(kbest_cfg, 1504, cadence_min - 1, 0, 0, 0) == 7,
           "code 7 comes before codes 11 and 12");
    expect(commit_code(kbest_cfg, 1504, cadence_min - 1, 0, 100, 0) == 11,
           "K of 0 gives code 11 before code 12");
    expect(commit_code(kbest_cfg, 1504, cadence_min, 17, 100, 0) == 11, "K of 17 gives code 11");
    expect(commit_code(kbest_cfg, 1504, cadence_min - 1, 16, 100, 0x8000) == 12,
           "C below the shortest cadence gives code 12 before code 9");
    expect(commit_code(kbest_cfg, 1503, cadence_min, 16, 100, 0) == 12,
           "D below 1,504 gives code 12");
    expect(commit_code(kbest_cfg | (1u << 9), 1504, cadence_min, 1, 100, 0) == 5,
           "code 5 comes before codes 11 and 12");
    expect(commit_code(kbest_cfg, 1504, cadence_min, 1, 100, 0x8000) == 9,
           "code 9 follows codes 11 and 12");
    expect(commit_code(kbest_cfg, 1504, cadence_min, 1, 100, 0) == 0,
           "K-best with a zero cap and pool is accepted, no code 8");
    sit_model_apb_write(bench.cycle, kCommit, 0, 0xF);
    bench.tick(4);
    expect(bench.read(kCommitStatus) == 2, "a pending K-best descriptor gives code 2");
  }
}

// ============================================================================
// K-best admission
// ============================================================================

struct AdmitOutcome {
  int offered = 0;   // symbol 1 first offered, cycles after T0 of symbol 0
  int admitted = 0;  // symbol 1 admitted, cycles after T0 of symbol 0
  int holds = 0;
  int beats = 0;
  int timing_errors = 0;
  int erased = 0;
  int kbest_results = 0;
};

// Two symbols of 16 vectors, two streams of QPSK at cadence 8, the first
// under policy0 and latency0, the second under policy1 and latency1. The
// second is offered as soon as its descriptor is pending.
AdmitOutcome admission_case(int policy0, int latency0, int policy1, int latency1) {
  AdmitOutcome out;
  sit_model_init(2, 64, 64, 64, 16);
  sit_model_set_lanes(3);
  Bench bench;
  int t0[2] = {0, 0};
  int latency[2] = {latency0, latency1};
  bench.on_beat = [&](const svBitVecVal*, int tuser, int show) {
    int sym = tuser & 0xFFFF;
    int vec = (tuser >> 16) & 0x3FF;
    ++out.beats;
    if (sym > 1 || show != t0[sym] + latency[sym] + 8 * vec) ++out.timing_errors;
    if ((tuser >> 26) & 1) ++out.erased;
  };
  uint32_t shape = 2u | (2u << 4);
  program(bench, shape | (static_cast<uint32_t>(policy0) << 12), 0x1111u, 0x100u, 100,
          static_cast<uint32_t>(latency0), 8, 16);
  uint32_t table[21] = {};
  gray_labels(table, false);
  for (int w = 0; w < 21; ++w) {
    bench.write(kLabelI + 4 * w, table[w]);
    bench.write(kLabelQ + 4 * w, table[w]);
  }
  bench.write(kCommit, 0x10000u);
  for (int sc = 0; sc < 16; ++sc) {
    send_diagonal(bench, sc, sc == 0, sc == 15, 0x1000u, 2);
    bench.tick(26);
  }

  auto send_symbol = [&](int sym) {
    for (int n = 0; n < 16; ++n) {
      svBitVecVal beat[8] = {};
      beat[0] = (n & 1) ? 0x0B50F4B0u : 0xF4B00B50u;
      beat[1] = (n & 2) ? 0x0B500B50u : 0xF4B0F4B0u;
      if (n == 0) t0[sym] = bench.cycle;
      bench.send(beat, data_tuser(n), 4);
    }
  };
  expect(bench.wait_admit(2, 5000), "first symbol of the admission case admitted");
  send_symbol(0);
  bench.write(kCfg, shape | (static_cast<uint32_t>(policy1) << 12));
  bench.write(kLatency, static_cast<uint32_t>(latency1));
  bench.write(kCommit, 1);
  out.offered = bench.cycle - t0[0];
  int holds = sit_model_counter(3);
  expect(bench.wait_admit(2, 5000), "second symbol of the admission case admitted");
  out.admitted = bench.cycle - t0[0];
  send_symbol(1);
  bench.tick(latency1 + 16 * 8 + 200);
  out.holds = sit_model_counter(3) - holds;
  int checked = 0;
  int differ = 0;
  int overruns = 0;
  sit_model_kbest_stats(&out.kbest_results, &checked, &differ, &overruns);
  return out;
}

// Depth-first to K-best with D lowered, depth-first to depth-first with the
// same timing, and K-best to K-best, each against the cycle the rules give
void kbest_admission_check() {
  struct Row {
    const char* name;
    int policy0, latency0, policy1, latency1;
    int expected;   // admission cycle after T0, or 0 for the offer cycle
    int kbest;
  };
  // Symbol 0 ends its slots at T0 + D0 + 120. Windows: T1 >= T0 + D0 + 128
  // - D1. K-best order: T1 >= T0 + D0 + 128 - X0 - D1 + X1, with X = 32 for
  // two depth-first streams and 1,344 for K-best.
  const Row rows[] = {
      {"depth-first to K-best", 0, 2000, 3, 1504, 2000 + 128 - 32 - 1504 + 1344, 16},
      {"depth-first to depth-first", 0, 2000, 0, 1504, 2000 + 128 - 1504, 0},
      {"K-best to K-best", 3, 3000, 3, 1504, 3000 + 128 - 1504, 32},
      {"K-best to depth-first", 3, 1504, 0, 160, 1504 + 128 - 160, 16},
  };
  for (const Row& row : rows) {
    AdmitOutcome got = admission_case(row.policy0, row.latency0, row.policy1, row.latency1);
    std::printf("%-28s offered %d, admitted %d (rules %d), holds %d, beats %d timing %d "
                "erased %d lanes %d\n",
                row.name, got.offered, got.admitted, row.expected, got.holds, got.beats,
                got.timing_errors, got.erased, got.kbest_results);
    std::string what = std::string(row.name) + ": ";
    expect(row.expected > got.offered, (what + "the rule holds the start").c_str());
    expect(got.admitted == row.expected, (what + "admitted in the cycle the rules give").c_str());
    expect(got.holds == got.admitted - got.offered, (what + "every held cycle counted").c_str());
    expect(got.beats == 32 && got.timing_errors == 0 && got.erased == 0,
           (what + "every beat at its slot, none erased").c_str());
    expect(got.kbest_results == row.kbest, (what + "K-best vectors through the lanes").c_str());
  }
}

// ============================================================================
// Commit checks and the commit hold
// ============================================================================

// Symbols on a bank that was never uploaded, so every vector is a channel
// erasure shown at its slot, and the slot times name the descriptor
struct CommitBench {
  Bench bench;
  std::map<int, std::array<int, 3>> timing;   // symbol: T0, D, C
  int beats = 0;
  int timing_errors = 0;

  CommitBench() {
    sit_model_init(2, 64, 64, 64, 16);
    sit_model_set_lanes(1);
    bench.on_beat = [this](const svBitVecVal*, int tuser, int show) {
      int sym = tuser & 0xFFFF;
      int vec = (tuser >> 16) & 0x3FF;
      ++beats;
      auto found = timing.find(sym);
      if (found == timing.end() ||
          show != found->second[0] + found->second[1] + vec * found->second[2]) {
        ++timing_errors;
      }
    };
    program(bench, 2u | (2u << 4), 0x1111u, 0x100u, 100, 400, 8, 2);
  }

  // Two vectors from the current cycle, under a descriptor of D and C
  void symbol(int sym, int latency, int cadence) {
    timing[sym] = {bench.cycle, latency, cadence};
    svBitVecVal beat[8] = {};
    bench.send(beat, data_tuser(0), 1);
    bench.send(beat, data_tuser(1), 1);
  }

  // Descriptor A (D 400, C 8) applied to symbol 0, whose slots have passed,
  // and descriptor B (D 600, C 12) in the shadow registers
  void first_symbol() {
    bench.write(kCommit, 0);
    expect(bench.wait_admit(2, 10), "symbol 0 admitted under descriptor A");
    symbol(0, 400, 8);
    bench.tick(700);
    bench.write(kLatency, 600);
    bench.write(kCadence, 12u | (2u << 16));
  }

  // Offers a start in every cycle until it transfers; the APB response is
  // taken in cycle respond. Returns the cycle of the transfer, or -1.
  int offer(int respond, int* took, int* slverr) {
    for (int waited = 0; waited < 400; ++waited) {
      if (bench.cycle == respond) *took = sit_model_apb_response(bench.cycle, slverr);
      if (sit_model_admit_cycle_ok(bench.cycle, 2)) return bench.cycle;
      bench.tick(1);
    }
    return -1;
  }

  void finish() { bench.tick(1200); }
};

// A commit with APPLY = SYMBOL, whose start transfers in s + 1, fails the
// second check with code 9 in s + 3. With APPLY = SYMBOL + 1 it passes and
// the next start is held until the descriptor is pending and stable.
void commit_recheck_check() {
  {
    CommitBench run;
    run.first_symbol();
    int s = run.bench.cycle;
    sit_model_apb_write(s, kCommit, 1, 0xF);
    run.bench.tick(1);
    expect(sit_model_admit_cycle_ok(run.bench.cycle, 2) == 1,
           "second check: a start in s + 1 is not held");
    run.symbol(1, 400, 8);
    int slverr = 0;
    int took = sit_model_apb_response(run.bench.cycle, &slverr);
    std::printf("%-28s APPLY = SYMBOL, start in s + 1: completes in s + %d, pslverr %d\n",
                "commit, second check", took, slverr);
    expect(run.bench.cycle == s + 3 && took == 3 && slverr == 1,
           "second check: code 9 completes in s + 3 with PSLVERR");
    expect(run.bench.read(kCommitStatus) == 9, "second check: COMMIT_STATUS is 9");
    expect((run.bench.read(kIrqStatus) >> 17) & 1, "second check: commit-error source raised");
    int status = run.bench.read(kStatus);
    expect((status & 1) == 0 && ((status >> 8) & 15) == 9,
           "second check: nothing pending, STATUS.CODE is 9");
    expect(run.bench.read(kSymbol) == 2, "second check: the start in s + 1 took index 1");
    run.finish();
    expect(run.beats == 4 && run.timing_errors == 0,
           "second check: symbol 1 under the descriptor applied before");
  }
  {
    CommitBench run;
    run.first_symbol();
    int s = run.bench.cycle;
    sit_model_apb_write(s, kCommit, 2, 0xF);
    run.bench.tick(1);
    expect(sit_model_admit_cycle_ok(run.bench.cycle, 2) == 1,
           "APPLY = SYMBOL + 1: a start in s + 1 is not held");
    run.symbol(1, 400, 8);
    int holds = sit_model_counter(3);
    int took = 0;
    int slverr = 1;
    int offered = run.bench.cycle;
    int admitted = run.offer(s + 85, &took, &slverr);
    holds = sit_model_counter(3) - holds;
    std::printf("%-28s APPLY = SYMBOL + 1: completes in s + %d, pslverr %d, next start "
                "offered s + %d, admitted s + %d, %d holds\n",
                "commit, second check", took, slverr, offered - s, admitted - s, holds);
    expect(took == 85 && slverr == 0, "APPLY = SYMBOL + 1: accepted in s + 85");
    expect(admitted == s + 87 && holds == 84,
           "APPLY = SYMBOL + 1: the next start is admitted in s + 87");
    run.symbol(2, 600, 12);
    expect((run.bench.read(kStatus) & 7) == 6,
           "APPLY = SYMBOL + 1: applied into slot 1, none pending");
    run.finish();
    expect(run.beats == 6 && run.timing_errors == 0,
           "APPLY = SYMBOL + 1: the descriptor applies to the next symbol");
  }
}

// A due start is held from s + 2 to s + 86, a start that the commit is not
// due for is not held, and after reset the first commit holds any start
void commit_hold_check() {
  {
    CommitBench run;
    run.first_symbol();
    int s = run.bench.cycle;
    sit_model_apb_write(s, kCommit, 1, 0xF);
    run.bench.tick(2);
    int holds = sit_model_counter(3);
    int took = 0;
    int slverr = 1;
    int admitted = run.offer(s + 85, &took, &slverr);
    holds = sit_model_counter(3) - holds;
    std::printf("%-28s due start offered from s + 2: admitted s + %d, %d holds\n",
                "commit hold", admitted - s, holds);
    expect(took == 85 && slverr == 0, "hold: the commit is accepted in s + 85");
    expect(admitted == s + 87 && holds == 85,
           "hold: a due start is held from s + 2 and admitted in s + 87");
    run.symbol(1, 600, 12);
    expect((run.bench.read(kStatus) & 7) == 6, "hold: applied into slot 1, none pending");
    run.finish();
    expect(run.beats == 4 && run.timing_errors == 0, "hold: the start takes the new descriptor");
  }
  {
    CommitBench run;
    run.first_symbol();
    int s = run.bench.cycle;
    sit_model_apb_write(s, kCommit, 2, 0xF);
    run.bench.tick(2);
    int holds = sit_model_counter(3);
    int took = 0;
    int slverr = 1;
    int admitted = run.offer(-1, &took, &slverr);
    expect(admitted == s + 2 && sit_model_counter(3) == holds,
           "hold: a start the commit is not due for transfers in s + 2");
    run.symbol(1, 400, 8);
    admitted = run.offer(s + 85, &took, &slverr);
    holds = sit_model_counter(3) - holds;
    std::printf("%-28s start not due in s + 2: admitted s + 2, next admitted s + %d, "
                "%d holds\n",
                "commit hold", admitted - s, holds);
    expect(took == 85 && slverr == 0, "hold: the commit for the next symbol is accepted");
    expect(admitted == s + 87 && holds == 83, "hold: the next start is held until s + 87");
    run.symbol(2, 600, 12);
    run.finish();
    expect(run.beats == 6 && run.timing_errors == 0,
           "hold: the old descriptor, then the new one");
  }
  {
    CommitBench run;
    int s = run.bench.cycle;
    sit_model_apb_write(s, kCommit, 5, 0xF);
    run.bench.tick(1);
    expect(sit_model_admit_cycle_ok(run.bench.cycle, 2) == 1,
           "first commit: a start in s + 1 is not held");
    svBitVecVal beat[8] = {};
    run.bench.send(beat, data_tuser(0), 1);
    int holds = sit_model_counter(3);
    int took = 0;
    int slverr = 1;
    int admitted = run.offer(s + 85, &took, &slverr);
    holds = sit_model_counter(3) - holds;
    std::printf("%-28s first commit after reset: start in s + 1 discarded, next "
                "admitted s + %d, %d holds\n",
                "commit hold", admitted - s, holds);
    expect(sit_model_counter(0) == 1, "first commit: the start in s + 1 finds no descriptor");
    expect(took == 85 && slverr == 0, "first commit: accepted in s + 85");
    expect(admitted == s + 87 && holds == 85,
           "first commit: any start is held until the descriptor is stable");
    run.symbol(0, 400, 8);
    expect((run.bench.read(kStatus) & 7) == 2, "first commit: applied into slot 0");
    run.finish();
    expect(run.beats == 2 && run.timing_errors == 0 && sit_model_counter(0) == 1,
           "first commit: applied to symbol 0 whatever its apply index");
  }
  {
    // Busy is high in s + 1 for a commit that fails there, so a due start
    // offered in s + 2 waits one cycle
    CommitBench run;
    run.first_symbol();
    int s = run.bench.cycle;
    sit_model_apb_write(s, kCommit, 1, 0x3);
    run.bench.tick(2);
    int holds = sit_model_counter(3);
    int took = 0;
    int slverr = 0;
    int admitted = run.offer(s + 2, &took, &slverr);
    holds = sit_model_counter(3) - holds;
    std::printf("%-28s commit refused in s + 1: completes in s + %d, due start "
                "admitted s + %d\n",
                "commit hold", took, admitted - s);
    expect(took == 2 && slverr == 1, "refused commit: code 1 completes in s + 2");
    expect(admitted == s + 3 && holds == 1, "refused commit: a due start waits one cycle");
    run.symbol(1, 400, 8);
    expect(run.bench.read(kCommitStatus) == 1, "refused commit: COMMIT_STATUS is 1");
    run.finish();
    expect(run.beats == 4 && run.timing_errors == 0,
           "refused commit: the start keeps the old descriptor");
  }
}

// ============================================================================
// Erasure queue
// ============================================================================

struct Erasure {
  int slot = 0;
  int chan_bad = 0;
  int decided = 0;
  int sent = 0;
  int taken = 0;
};

std::vector<Erasure> erasures() {
  std::vector<Erasure> list;
  Erasure item;
  while (sit_model_erasure_record(static_cast<int>(list.size()), &item.slot, &item.chan_bad,
                                  &item.decided, &item.sent, &item.taken)) {
    list.push_back(item);
  }
  return list;
}

// Beats of one QPSK symbol; slot n of symbol k comes at T0 + D + nC
struct ErasureBench {
  Bench bench;
  std::map<int, int> t0;
  int latency = 0;
  int cadence = 0;
  int beats = 0;
  int erased = 0;
  int missing = 0;
  int timing_errors = 0;
  std::vector<int> erased_vectors;

  // The reduced configuration unless rob is 256, which takes the default
  // subcarrier count, queue and reorder buffer
  ErasureBench(uint32_t cfg, int d, int c, int vectors, int rob = 64)
      : latency(d), cadence(c) {
    int depth = rob == 256 ? 1024 : 64;
    sit_model_init(2, depth, depth, rob, 16);
    sit_model_set_lanes(1);
    sit_model_log_erasures(1);
    bench.on_beat = [this](const svBitVecVal*, int tuser, int show) {
      int sym = tuser & 0xFFFF;
      int vec = (tuser >> 16) & 0x3FF;
      ++beats;
      if (!t0.count(sym) || show != t0[sym] + latency + vec * cadence) ++timing_errors;
      if ((tuser >> 26) & 1) {
        ++erased;
        erased_vectors.push_back(vec);
      }
      if ((tuser >> 27) & 1) ++missing;
    };
    program(bench, cfg, 0x1111u, 0x100u, 100, static_cast<uint32_t>(d),
            static_cast<uint32_t>(c), static_cast<uint32_t>(vectors));
  }

  void vector(int n, int spacing) {
    svBitVecVal beat[8] = {};
    beat[0] = (n & 1) ? 0x0B50F4B0u : 0xF4B00B50u;
    beat[1] = (n & 2) ? 0x0B500B50u : 0xF4B0F4B0u;
    bench.send(beat, data_tuser(n), spacing);
  }
};

// Eight channel erasures whose gates are open. The first finds the queue
// empty and the port free, so it is sent in its decision cycle T + 24. The
// second, decided in T + 29 while the port is busy, is shown behind the
// first from T + 30 and granted in T + 31, the cycle after that result's
// beat 3. Each later one is decided while the port shows beat 1, so from the
// third on a result is sent and transfers every four cycles with no idle
// cycle between them.
void erasure_port_check() {
  ErasureBench run(2u | (2u << 4), 1000, 8, 8);
  run.bench.write(kCommit, 0);
  expect(run.bench.wait_admit(2, 10), "erasure port: symbol admitted");
  int t = run.bench.cycle;
  run.t0[0] = t;
  run.vector(0, 5);
  for (int n = 1; n < 8; ++n) run.vector(n, 4);
  run.bench.tick(1200);

  std::vector<Erasure> list = erasures();
  bool order = list.size() == 8;
  bool decided = order;
  bool sent = order;
  bool taken = order;
  for (int n = 0; n < static_cast<int>(list.size()) && order; ++n) {
    const Erasure& item = list[n];
    int want_decided = n == 0 ? 24 : (n == 1 ? 29 : 25 + 4 * n);
    int want_sent = n == 0 ? 24 : (n == 1 ? 30 : 27 + 4 * n);
    int want_taken = n == 0 ? 27 : (n == 1 ? 32 : 28 + 4 * n);
    order = order && item.slot == n && item.chan_bad == 1;
    decided = decided && item.decided - t == want_decided;
    sent = sent && item.sent - t == want_sent;
    taken = taken && item.taken - t == want_taken;
    std::printf("%-28s slot %d decided T + %d, sent T + %d, beat 0 T + %d\n",
                n == 0 ? "erasure port" : "", item.slot, item.decided - t, item.sent - t,
                item.taken - t);
  }
  expect(order, "erasure port: every channel erasure leaves in order");
  expect(decided, "erasure port: decided at r + 8 with the queue not full");
  expect(sent && list[0].sent == list[0].decided,
         "erasure port: with the queue empty an erasure is sent in its decision cycle");
  expect(taken, "erasure port: an erasure decided in the cycle is shown behind the port's "
                "result, then one result every four cycles");
  expect(run.beats == 8 && run.erased == 8 && run.missing == 0 && run.timing_errors == 0,
         "erasure port: every erasure shown at its slot");
  expect(sit_model_counter(2) == 8 && sit_model_counter(6) == 0,
         "erasure port: channel erasures counted, none late");
}

// Channel erasures at C = 4 with D = 4000, so no slot comes before the last
// vector has arrived. In the reduced configuration two symbols of 64 leave
// 80 entries (slots 48 to 127) waiting for their gates, fewer than the 128 of
// the queue, so no head waits. In the default configuration a symbol of 400
// fills the queue with slots 240 to 367. The head of slot 368 is then
// decided only in the cycle after slot 240 leaves (T0 + 4002), and each
// later head in the cycle after the next entry leaves, every four cycles.
void erasure_full_check() {
  {
    ErasureBench run(2u | (2u << 4), 4000, 4, 64);
    run.bench.write(kCommit, 0);
    expect(run.bench.wait_admit(2, 10), "80 waiting: symbol 0 admitted");
    int t = run.bench.cycle;
    run.t0[0] = t;
    for (int n = 0; n < 64; ++n) run.vector(n, 4);
    expect(sit_model_admit_cycle_ok(run.bench.cycle, 2) == 1 && run.bench.cycle == t + 256,
           "80 waiting: symbol 1 admitted in T0 + 256");
    run.t0[1] = run.bench.cycle;
    for (int n = 0; n < 64; ++n) run.vector(n, 4);
    run.bench.tick(4400);

    std::vector<Erasure> list = erasures();
    bool complete = list.size() == 128;
    bool timely = complete;
    for (int j = 0; j < static_cast<int>(list.size()) && complete; ++j) {
      const Erasure& item = list[j];
      complete = complete && item.slot == j;
      timely = timely && item.decided - t == 24 + 4 * j;
      if (j < 48) timely = timely && item.sent - t == (j == 0 ? 24 : 26 + 4 * j);
    }
    if (complete) {
      std::printf("%-28s slot 127 decided T0 + %d; slots 48 to 50 sent T0 + %d, %d, %d\n",
                  "erasure queue, 80 waiting", list[127].decided - t, list[48].sent - t,
                  list[49].sent - t, list[50].sent - t);
      timely = timely && list[48].sent - t == 4001 && list[49].sent - t == 4007 &&
               list[50].sent - t == 4011;
    }
    expect(complete, "80 waiting: 128 erasures leave in slot order");
    expect(timely, "80 waiting: no head waits, each entry leaves as its gate opens");
    expect(run.beats == 128 && run.erased == 128 && run.missing == 0 &&
               run.timing_errors == 0,
           "80 waiting: every erasure shown at its slot");
  }
  {
    ErasureBench run(2u | (2u << 4), 4000, 4, 400, 256);
    run.bench.write(kCommit, 0);
    expect(run.bench.wait_admit(2, 10), "queue full: symbol admitted");
    int t = run.bench.cycle;
    run.t0[0] = t;
    for (int n = 0; n < 400; ++n) run.vector(n, 4);
    run.bench.tick(5800);

    std::vector<Erasure> list = erasures();
    bool complete = list.size() == 400;
    bool early = complete;
    bool waits = complete;
    for (int j = 0; j < static_cast<int>(list.size()) && complete; ++j) {
      const Erasure& item = list[j];
      complete = complete && item.slot == j;
      if (j < 368) early = early && item.decided - t == 24 + 4 * j;
      if (j < 240) early = early && item.sent - t == (j == 0 ? 24 : 26 + 4 * j);
    }
    if (complete) {
      waits = list[240].sent - t == 4001 && list[241].sent - t == 4007 &&
              list[242].sent - t == 4011 && list[368].decided - t == 4002 &&
              list[369].decided - t == 4008 && list[370].decided - t == 4012 &&
              list[371].decided - t == 4016;
      std::printf("%-28s slot 367 decided T0 + %d; slots 240 to 242 sent T0 + %d, %d, %d; "
                  "heads 368 to 371 decided T0 + %d, %d, %d, %d\n",
                  "erasure queue full", list[367].decided - t, list[240].sent - t,
                  list[241].sent - t, list[242].sent - t, list[368].decided - t,
                  list[369].decided - t, list[370].decided - t, list[371].decided - t);
    }
    expect(complete, "queue full: 400 erasures leave in slot order");
    expect(early, "queue full: open gates send at once, closed ones queue up to 128 entries");
    expect(waits, "queue full: the head waits until an entry leaves");
    expect(run.beats == 400 && run.erased == 400 && run.missing == 0 &&
               run.timing_errors == 0,
           "queue full: every erasure shown at its slot");
  }
}

// A K-best symbol of 64 vectors on one lane at C = 16, with subcarrier 50
// not uploaded. Its head is decided in T0 + 904, after slot 49 leaves for
// the lane, while its slot lies 50 slots ahead of the pointer. It waits in
// the queue until slot 2 has come (T0 + 1537), and heads 51 to 63 still
// reach the lane at their t_kb.
void erasure_kbest_check() {
  ErasureBench run(2u | (2u << 4) | (3u << 12), 1504, 16, 64);
  uint32_t table[21] = {};
  gray_labels(table, false);
  for (int w = 0; w < 21; ++w) {
    run.bench.write(kLabelI + 4 * w, table[w]);
    run.bench.write(kLabelQ + 4 * w, table[w]);
  }
  run.bench.write(kCommit, 0x10000u);
  for (int sc = 0; sc < 64; ++sc) {
    if (sc == 50) continue;
    send_diagonal(run.bench, sc, sc == 0, sc == 63, 0x1000u, 2);
    run.bench.tick(26);
  }
  expect(run.bench.wait_admit(2, 5000), "K-best erasure: symbol admitted");
  int t = run.bench.cycle;
  run.t0[0] = t;
  for (int n = 0; n < 64; ++n) run.vector(n, 4);
  run.bench.tick(2400);

  std::vector<Erasure> list = erasures();
  int results = 0;
  int checked = 0;
  int differ = 0;
  int overruns = 0;
  sit_model_kbest_stats(&results, &checked, &differ, &overruns);
  bool one = list.size() == 1 && list[0].slot == 50 && list[0].chan_bad == 1;
  if (one) {
    std::printf("%-28s slot 50 decided T0 + %d, sent T0 + %d, beat 0 T0 + %d; lane "
                "results %d\n",
                "erasure queue, K-best", list[0].decided - t, list[0].sent - t,
                list[0].taken - t, results);
  }
  expect(one, "K-best erasure: one channel erasure, of slot 50");
  expect(one && list[0].decided - t == 904 && list[0].sent - t == 1537 &&
             list[0].taken - t == 1540,
         "K-best erasure: leaves the head at once and waits for its gate in the queue");
  expect(results == 63 && overruns == 0 && sit_model_counter(6) == 0,
         "K-best erasure: every other head reaches the lane at its t_kb");
  expect(run.beats == 64 && run.erased == 1 && run.missing == 0 && run.timing_errors == 0 &&
             run.erased_vectors.size() == 1 && run.erased_vectors[0] == 50,
         "K-best erasure: only vector 50 erased, every beat at its slot");
}

// ============================================================================
// End-to-end scenarios
// ============================================================================

enum class Check {
  kAllBeats,
  kTiming,
  kSigns,
  kMatchesMl,
  kAllChecked,
  kSoftValues,
  kSomeEarly,
  kNoEarly,
  kPoolAtOnce,
  kStopsCounted,
  kMostByPool,
  kPoolKept,
  kNoErasure,
  kKbestAll,
  kKbestMl,
  kKbestReference,
  kVariantShown,
  kVariantSame,
};

bool holds(Check check, const Scenario& sc, const Outcome& got) {
  const int vectors = sc.symbols * sc.n_vec;
  switch (check) {
    case Check::kAllBeats:     return got.beats == vectors;
    case Check::kTiming:       return got.timing_errors == 0;
    case Check::kSigns:        return got.sign_errors == 0;
    case Check::kMatchesMl:    return got.ml_mismatch == 0;
    case Check::kAllChecked:   return got.ml_checked == vectors;
    case Check::kSoftValues:   return got.soft_values > 0;
    case Check::kSomeEarly:    return got.early > 0;
    case Check::kNoEarly:      return got.early == 0;
    case Check::kPoolAtOnce:   return got.exhausted == sc.symbols;
    case Check::kStopsCounted: return got.budget_stops + got.deadline_stops == got.early;
    case Check::kMostByPool:   return got.budget_stops > vectors / 2;
    case Check::kPoolKept:     return got.exhausted == 0;
    case Check::kNoErasure:    return got.erased == 0;
    case Check::kKbestAll:     return got.kbest_results == vectors && got.vectors == 0;
    case Check::kKbestMl:      return got.kbest_checked == vectors && got.kbest_differ == 0;
    case Check::kKbestReference:
      return got.reference_beats == vectors && got.reference_differ == 0;
    case Check::kVariantShown: return got.variant_beats == vectors;
    case Check::kVariantSame:  return got.variant_differ == 0;
  }
  return false;
}

struct Expectation {
  Check       check;
  const char* what;
};

struct Case {
  const char*              name;
  void                     (*setup)(Scenario&);
  std::vector<Expectation> expectations;
};

const std::vector<Case> kCases = {
    {"4x4 16-QAM MMSE 40 dB",
     [](Scenario&) {},
     {{Check::kAllBeats, "every beat shown"},
      {Check::kTiming, "beats at T0 + D + nC"},
      {Check::kSigns, "hard LLR signs equal the sent bits"},
      {Check::kMatchesMl, "search equals exhaustive ML"},
      {Check::kAllChecked, "every vector checked"}}},
    {"2x3 64-QAM ZF 40 dB",
     [](Scenario& sc) {
       sc.streams = 2;
       sc.antennas = 3;
       sc.modulation = 3;
       sc.mmse = 0;
       sc.seed = 2;
     },
     {{Check::kSigns, "64-QAM signs"},
      {Check::kMatchesMl, "64-QAM search equals exhaustive ML"}}},
    {"4x4 16-QAM MMSE 8 dB",
     [](Scenario& sc) {
       sc.snr_db = 8.0;
       sc.seed = 3;
     },
     {{Check::kMatchesMl, "low SNR search equals exhaustive ML"},
      {Check::kTiming, "low SNR timing"}}},
    {"4x4 256-QAM D=160 C=4 1 eng",
     [](Scenario& sc) {
       sc.modulation = 4;
       sc.snr_db = 12.0;
       sc.latency = 160;
       sc.cadence = 4;
       sc.engines = 1;
       sc.seed = 4;
     },
     {{Check::kTiming, "tight timing shows every beat at its slot"},
      {Check::kAllBeats, "tight timing beats"}}},
    {"1x1 BPSK",
     [](Scenario& sc) {
       sc.streams = 1;
       sc.antennas = 1;
       sc.modulation = 0;
       sc.seed = 5;
     },
     {{Check::kSigns, "BPSK signs"}}},
    {"4x4 16-QAM MMSE 12 dB soft",
     [](Scenario& sc) {
       sc.soft = 1;
       sc.snr_db = 12.0;
       sc.llr_clip = 8;
       sc.latency = 3000;
       sc.engines = 4;
       sc.seed = 6;
     },
     {{Check::kMatchesMl, "soft search equals exhaustive ML and metrics"},
      {Check::kAllChecked, "every soft vector checked"},
      {Check::kSoftValues, "soft LLRs below the clip"},
      {Check::kTiming, "soft timing"}}},
    {"2x2 256-QAM ZF 20 dB soft",
     [](Scenario& sc) {
       sc.soft = 1;
       sc.streams = 2;
       sc.antennas = 2;
       sc.modulation = 4;
       sc.mmse = 0;
       sc.snr_db = 20.0;
       sc.llr_clip = 8;
       sc.latency = 3000;
       sc.engines = 4;
       sc.seed = 7;
     },
     {{Check::kMatchesMl, "256-QAM soft search equals exhaustive ML"},
      {Check::kSoftValues, "256-QAM soft LLRs below the clip"}}},
    {"4x4 16-QAM soft cap 40 keep",
     [](Scenario& sc) {
       sc.soft = 1;
       sc.early_keep = 1;
       sc.budget = 1;
       sc.cap = 40;
       sc.llr_clip = 8;
       sc.snr_db = 10.0;
       sc.seed = 8;
     },
     {{Check::kSomeEarly, "cap stops some soft searches"},
      {Check::kSoftValues, "stopped soft searches keep their metrics"},
      {Check::kTiming, "soft cap timing"}}},
    {"4x4 64-QAM pool at reserve",
     [](Scenario& sc) {
       sc.modulation = 3;
       sc.snr_db = 14.0;
       sc.latency = 600;
       sc.budget = 2;
       sc.cap = 65535;
       sc.pool = 2 * 4 * sc.n_vec;
       sc.seed = 6;
     },
     {{Check::kPoolAtOnce, "a pool at its reserve is exhausted at once"},
      {Check::kStopsCounted, "every early stop counted"},
      {Check::kMostByPool, "most searches stopped by the pool"},
      {Check::kTiming, "pool stops keep the timing"},
      {Check::kAllBeats, "pool stop beats"}}},
    {"4x4 64-QAM default pool",
     [](Scenario& sc) {
       sc.modulation = 3;
       sc.snr_db = 14.0;
       sc.latency = 600;
       sc.budget = 2;
       sc.cap = 65535;
       sc.seed = 6;
     },
     {{Check::kPoolKept, "the default pool is not exhausted"},
      {Check::kNoEarly, "default pool searches run to the end"}}},
    {"8x8 QPSK ZF 40 dB",
     [](Scenario& sc) {
       sc.streams = 8;
       sc.antennas = 8;
       sc.modulation = 1;
       sc.mmse = 0;
       sc.seed = 21;
     },
     {{Check::kAllBeats, "eight streams: every beat shown"},
      {Check::kTiming, "eight streams: beats at T0 + D + nC"},
      {Check::kSigns, "eight streams: hard LLR signs equal the sent bits"},
      {Check::kMatchesMl, "eight streams: search equals exhaustive ML"},
      {Check::kAllChecked, "eight streams: every vector checked"}}},
    {"6x8 64-QAM MMSE 22 dB soft",
     [](Scenario& sc) {
       sc.streams = 6;
       sc.antennas = 8;
       sc.modulation = 3;
       sc.soft = 1;
       sc.snr_db = 22.0;
       sc.llr_clip = 8;
       sc.latency = 8000;
       sc.cadence = 64;
       sc.seed = 22;
     },
     {{Check::kAllBeats, "six streams: every beat shown"},
      {Check::kTiming, "six streams: beats at T0 + D + nC"},
      {Check::kSoftValues, "six streams: soft magnitudes"}}},
    {"8x8 BPSK MMSE 8 dB soft",
     [](Scenario& sc) {
       sc.streams = 8;
       sc.antennas = 8;
       sc.modulation = 0;
       sc.soft = 1;
       sc.snr_db = 8.0;
       sc.latency = 4000;
       sc.cadence = 64;
       sc.seed = 23;
     },
     {{Check::kTiming, "eight BPSK streams: beats at T0 + D + nC"},
      {Check::kMatchesMl, "eight BPSK streams: soft search equals exhaustive ML"},
      {Check::kAllChecked, "eight BPSK streams: every vector checked"}}},
    {"2x2 QPSK K-best 16 ZF 20 dB",
     [](Scenario& sc) {
       sc.streams = 2;
       sc.antennas = 2;
       sc.modulation = 1;
       sc.mmse = 0;
       sc.snr_db = 20.0;
       sc.budget = 3;
       sc.cap = 65535;
       sc.latency = 1504;
       sc.lanes = 3;
       sc.seed = 31;
     },
     {{Check::kAllBeats, "K-best: every beat shown"},
      {Check::kTiming, "K-best: beats at T0 + D + nC"},
      {Check::kNoErasure, "K-best: no vector erased"},
      {Check::kKbestAll, "K-best: every vector through a lane"},
      {Check::kKbestMl, "K-best of 16 leaves: decisions of the unstopped search"},
      {Check::kKbestReference, "K-best: reference bits equal the output signs"},
      {Check::kVariantShown, "K-best: default-budget depth-first beats shown"},
      {Check::kVariantSame, "K-best of 16 leaves: signs of the default-budget search"}}},
    {"4x4 16-QAM K-best 4 soft C=6",
     [](Scenario& sc) {
       sc.soft = 1;
       sc.snr_db = 14.0;
       sc.llr_clip = 8;
       sc.budget = 3;
       sc.cap = 65535;
       sc.kbest = 4;
       sc.latency = 1504;
       sc.cadence = 6;
       sc.lanes = 3;
       sc.seed = 32;
     },
     {{Check::kAllBeats, "soft K-best at the shortest cadence: every beat shown"},
      {Check::kTiming, "soft K-best at the shortest cadence: beats at T0 + D + nC"},
      {Check::kNoErasure, "soft K-best at the shortest cadence: no vector erased"},
      {Check::kKbestAll, "soft K-best at the shortest cadence: every vector through a lane"},
      {Check::kSoftValues, "soft K-best: magnitudes below the clip"},
      {Check::kKbestReference, "soft K-best: reference bits equal the output signs"},
      {Check::kVariantShown, "soft K-best: default-budget depth-first beats shown"}}},
    {"8x8 64-QAM K-best 16 1 lane",
     [](Scenario& sc) {
       sc.streams = 8;
       sc.antennas = 8;
       sc.modulation = 3;
       sc.mmse = 0;
       sc.snr_db = 30.0;
       sc.budget = 3;
       sc.cap = 65535;
       sc.latency = 1504;
       sc.cadence = 16;
       sc.lanes = 1;
       sc.seed = 33;
     },
     {{Check::kAllBeats, "one lane at cadence 16: every beat shown"},
      {Check::kTiming, "one lane at cadence 16: beats at T0 + D + nC"},
      {Check::kNoErasure, "one lane at cadence 16: no vector erased"},
      {Check::kKbestAll, "one lane at cadence 16: every vector through the lane"},
      {Check::kKbestReference, "one lane at cadence 16: reference bits equal the output signs"},
      {Check::kVariantShown, "one lane at cadence 16: default-budget beats shown"}}},
};

}  // namespace

int main(int argc, char** argv) {
  if (argc >= 3 && std::string(argv[1]) == "--replay") {
    int differ = replay(argv[2], argc >= 4 ? std::atoi(argv[3]) : 16);
    std::printf("%d passed, %d failed\n", differ == 0 ? 1 : 0, differ == 0 ? 0 : 1);
    return differ != 0;
  }
  {
    SearchCounts chain;
    search_chain(20000, 7, &chain);
    print_counts("search, QRD chain", chain);
    expect(chain.problems > 10000, "enough random search problems");
    expect(chain.saturated_centers > 100, "saturated centers among the problems");
    expect(chain.hard_differ == 0, "unlimited hard search equals exhaustive ML");
    expect(chain.soft_ml_differ == 0, "unlimited soft search equals exhaustive ML");
    expect(chain.cbar_differ == 0, "soft metrics equal the clamped exhaustive ones");
    SearchCounts wide;
    search_chain(400, 12, &wide, true);
    print_counts("search, QRD chain, 5 to 8", wide);
    expect(wide.problems > 300, "enough random search problems of five to eight streams");
    expect(wide.hard_differ == 0, "5 to 8 streams: hard search equals exhaustive ML");
    expect(wide.soft_ml_differ == 0, "5 to 8 streams: soft search equals exhaustive ML");
    expect(wide.cbar_differ == 0, "5 to 8 streams: soft metrics equal exhaustive ones");
    SearchCounts synthetic;
    search_synthetic(20000, 8, &synthetic);
    print_counts("search, random loads", synthetic);
    expect(synthetic.problems > 10000, "enough random loads");
    expect(synthetic.hard_differ == 0, "random loads: hard search equals exhaustive ML");
    expect(synthetic.soft_ml_differ == 0, "random loads: soft search equals exhaustive ML");
    expect(synthetic.cbar_differ == 0, "random loads: soft metrics equal exhaustive ones");
  }
  {
    int bytes = 0;
    int differ = llr_check(20000, 10, &bytes);
    std::printf("%-28s 200000 magnitudes and %d bytes compared, %d differ\n",
                "soft LLRs, direct formula", bytes, differ);
    expect(differ == 0, "LLRs equal the direct evaluation");
    differ = derive_check(100000, 11);
    std::printf("%-28s 100000 clip radii compared, %d differ\n", "clip radius", differ);
    expect(differ == 0, "clip radius is the rounded-up bound of the clip");
  }
  {
    int differ = over_range_check(9);
    std::printf("%-28s %d matrices compared, %d differ\n", "counts above 8", 200,
                differ);
    expect(differ == 0, "counts above 8 antennas and 8 streams act as 8");
  }
  for (int matrices : {1, 2, 7, 20, 40}) {
    int offset = chan_written_check(matrices);
    std::printf("%-28s %2d matrices, admitted %d cycles from the predicted cycle\n",
                "channel written", matrices, offset);
    expect(offset == 0, "new channel admitted six cycles after the last QR result");
  }
  {
    int bank_errors = 0;
    int framing_errors = 0;
    int bank = drain_discard_check(&bank_errors, &framing_errors);
    std::printf("%-28s BANK 0x%03x, bank errors %d, framing errors %d\n",
                "upload open at drain", bank, bank_errors, framing_errors);
    expect(((bank >> 4) & 7) == 1, "new upload on a drained bank stays loading");
    expect(bank_errors == 0, "no bank error in the drain check");
    expect(framing_errors == 0, "no framing error in the drain check");
  }
  budget_register_check();
  {
    KbestCounts chain;
    kbest_chain(20000, 41, &chain);
    KbestCounts synthetic;
    kbest_synthetic(20000, 42, &synthetic);
    for (const KbestCounts* c : {&chain, &synthetic}) {
      std::printf("%-28s %d problems (2, 4, 8, 16 leaves: %d %d %d %d), differ %d, "
                  "%d soft bits, saturated centers %d\n",
                  c == &chain ? "K-best, QRD chain" : "K-best, random loads", c->problems,
                  c->by_leaves[2], c->by_leaves[4], c->by_leaves[8], c->by_leaves[16],
                  c->differ, c->soft_bits, c->saturated_centers);
    }
    expect(chain.problems > 2000 && synthetic.problems > 2000,
           "enough K-best problems of at most 16 leaves");
    expect(chain.saturated_centers > 50 && synthetic.saturated_centers > 50,
           "saturated centers among the K-best problems");
    expect(chain.differ == 0, "K-best with K at least the leaves equals depth-first");
    expect(synthetic.differ == 0, "random loads: K-best equals depth-first");
    int cases = 0;
    int differ = kbest_merge_check(43, &cases);
    std::printf("%-28s %d cases, %d differ\n", "K-best frontier merge", cases, differ);
    expect(differ == 0, "frontier merge of ordered children equals the sort");
    differ = kbest_order_check(5000, 45, &cases);
    std::printf("%-28s %d cases, %d differ\n", "K-best enumeration order", cases, differ);
    expect(differ == 0, "children follow the enumeration steps 1 to 4");
    int bits = 0;
    differ = cbar_layout_check(44, &bits);
    std::printf("%-28s %d bits, %d differ\n", "result beat layout", bits, differ);
    expect(differ == 0, "beat layout of the metrics matches the LLR unit's table");
  }
  kbest_register_check();
  kbest_admission_check();
  commit_recheck_check();
  commit_hold_check();
  erasure_port_check();
  erasure_full_check();
  erasure_kbest_check();
  for (const Case& item : kCases) {
    Scenario sc;
    item.setup(sc);
    Outcome got = run(sc);
    report(item.name, got);
    if (sc.budget == 2)
      std::printf("%-28s budget stops %d, pools exhausted %d\n", "", got.budget_stops,
                  got.exhausted);
    if (sc.budget == 3)
      std::printf("%-28s lane results %d, unstopped decisions %d/%d, default-budget "
                  "beats %d with %d bits apart, K-best references %d with %d bits apart\n",
                  "", got.kbest_results, got.kbest_checked - got.kbest_differ,
                  got.kbest_checked, got.variant_beats, got.variant_differ,
                  got.reference_beats, got.reference_differ);
    for (const Expectation& entry : item.expectations)
      expect(holds(entry.check, sc, got), entry.what);
  }
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures != 0;
}
