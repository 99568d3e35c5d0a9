// ============================================================================
// sit_model_graceful.cc : graceful-limits target run on the model alone
// ============================================================================

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "sit_model.h"
#include "sit_model_runner.h"
#include "sit_regs.h"

namespace {

namespace runner = sit::runner;

// ============================================================================
// Options
// ============================================================================

struct Options {
  uint64_t seed        = 1;
  int      symbols     = 2;
  int      data_period = 1;
  std::string trace;
  std::vector<double> snr = {22.0, 24.0, 26.0};
};

// Operating point of the target test
constexpr int kVectors    = 1024;
constexpr int kLatency    = 2000;
constexpr int kCadence    = 6;
constexpr int kPeriod     = 6400;
constexpr int kLlrScale   = 2048;
constexpr int kLlrClip    = 127;
constexpr int kQam64      = 3;

void usage() {
  std::fprintf(stderr, "usage: sit_model_graceful [--seed S] [--symbols N] [--snr A,B,..]\n"
                       "       [--data-period CYCLES] [--trace FILE]\n");
  std::exit(2);
}

Options parse(int argc, char** argv) {
  Options options;
  for (const auto& [name, value] : runner::option_pairs(argc, argv, usage)) {
    if (name == "--seed") {
      options.seed = std::strtoull(value.c_str(), nullptr, 10);
    } else if (name == "--symbols") {
      options.symbols = std::atoi(value.c_str());
    } else if (name == "--data-period") {
      options.data_period = std::atoi(value.c_str());
    } else if (name == "--snr") {
      options.snr = runner::numbers(value);
    } else if (name == "--trace") {
      options.trace = value;
    } else {
      usage();
    }
  }
  if (options.symbols < 1 || options.data_period < 1 || options.snr.empty()) usage();
  return options;
}

// ============================================================================
// Stimulus, drawn as the bench draws it
// ============================================================================

struct Beat {
  uint32_t tdata[8] = {};
  int      tuser    = 0;
  int      symbol   = -1;   // index into the sent symbols, data beats only
};

struct Sent {
  int                           point   = 0;
  int                           sym_idx = 0;
  uint32_t                      t0      = 0;
  bool                          started = false;
  std::vector<std::vector<int>> tx_bit;
};

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  runner::Matrix matrix() { return runner::draw_matrix(rng_, normal_); }

  // y = H K s + n on four antennas, random words on the other four
  Beat vector(const runner::Matrix& h, double noise, std::vector<int>* tx_bit) {
    Beat beat;
    runner::Symbols x = runner::draw_symbols(rng_, kQam64, 4);
    tx_bit->assign(48, -1);
    for (int s = 0; s < 4; ++s) {
      for (int b = 0; b < 3; ++b) {
        (*tx_bit)[12 * s + b]     = (runner::gray(x.index_i[s]) >> b) & 1;
        (*tx_bit)[12 * s + 3 + b] = (runner::gray(x.index_q[s]) >> b) & 1;
      }
    }

    int32_t y[8][2] = {};
    runner::receive(h, x, 4, 4, noise, rng_, normal_, y);
    for (int i = 0; i < 4; ++i) {
      beat.tdata[i] = (static_cast<uint32_t>(y[i][0]) & 0xFFFFu) |
                      (static_cast<uint32_t>(y[i][1]) << 16);
    }
    for (int i = 4; i < 8; ++i) beat.tdata[i] = static_cast<uint32_t>(rng_());
    return beat;
  }

 private:
  runner::Random rng_;
  runner::Normal normal_{0.0, 1.0};
};

// ============================================================================
// Bench: APB, stream source and sink around the model
// ============================================================================

struct Tally {
  long bits       = 0;
  long errors     = 0;
  long ref_errors = 0;
  long erased     = 0;
  long early      = 0;
};

class Bench {
 public:
  uint32_t cycle = 0;
  std::vector<Sent> sent;
  std::map<int, int> sent_of;   // symbol index to entry of sent
  std::vector<Tally> by_symbol;
  std::deque<Beat> queue;
  uint32_t offer_from = 0;      // first cycle the queue head may be offered
  uint32_t data_period = 1;     // data beats without sos only in multiples
  long unreferenced = 0;
  long unknown      = 0;
  long late_starts  = 0;
  long beats_out    = 0;
  std::FILE* trace  = nullptr;

  // A write or read takes three cycles from setup to the next setup, a
  // commit 87, as the bench's driver spends them
  int write(uint32_t addr, uint32_t data) {
    int error = sit_model_apb_write(static_cast<int>(cycle), static_cast<int>(addr),
                                    static_cast<int>(data), 0xF);
    if (trace != nullptr) {
      std::fprintf(trace, "write %u %03x %08x %d\n", cycle, addr, data, error);
    }
    run(addr == SIT_REG_COMMIT ? 87 : 3);
    return error;
  }

  uint32_t read(uint32_t addr) {
    int data = 0;
    sit_model_apb_read(static_cast<int>(cycle), static_cast<int>(addr), &data);
    if (trace != nullptr) {
      std::fprintf(trace, "read %u %03x %08x\n", cycle, addr, static_cast<uint32_t>(data));
    }
    run(3);
    return static_cast<uint32_t>(data);
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  bool source_idle() const { return queue.empty(); }

  void step() {
    drive_input();
    sit_model_out_cycle(static_cast<int>(cycle), 0, 1);
    uint32_t data[12];
    int tuser = 0;
    int tlast = 0;
    int show  = 0;
    while (sit_model_out_pop(data, &tuser, &tlast, &show)) {
      if (trace != nullptr) {
        std::fprintf(trace, "out %d %08x %d ", show, static_cast<uint32_t>(tuser), tlast);
        for (int i = 11; i >= 0; --i) std::fprintf(trace, "%08x", data[i]);
        std::fprintf(trace, "\n");
      }
      score(data, tuser);
    }
    ++cycle;
  }

 private:
  long offered_at = -1;   // first cycle the queue head was offered


  // Channel beats are paced at one matrix in 30 cycles, slower than the
  // QRD takes them, because the model does not predict their tready.
  void drive_input() {
    if (queue.empty() || cycle < offer_from) return;
    Beat& beat = queue.front();
    if (offered_at < 0) offered_at = cycle;
    bool channel = beat.tuser & 1;
    bool sos     = !channel && ((beat.tuser >> 1) & 1);
    bool ready;
    if (channel) {
      ready = true;
    } else if (sos) {
      ready = sit_model_admit_cycle_ok(static_cast<int>(cycle), beat.tuser) != 0;
    } else {
      ready = cycle % data_period == 0 && sit_model_data_ready(static_cast<int>(cycle)) != 0;
    }
    if (!ready) return;
    sit_model_in_beat(static_cast<int>(cycle), beat.tdata, beat.tuser);
    if (trace != nullptr) {
      std::fprintf(trace, "in %ld %u %04x ", offered_at, cycle, beat.tuser);
      for (int i = 7; i >= 0; --i) std::fprintf(trace, "%08x", beat.tdata[i]);
      std::fprintf(trace, "\n");
    }
    offered_at = -1;
    if (sos) {
      Sent& entry = sent[beat.symbol];
      entry.started = true;
      entry.t0 = cycle;
    }
    if (channel && ((beat.tuser >> 4) & 3) == 3) offer_from = cycle + 27;
    queue.pop_front();
  }

  void score(const uint32_t* data, int tuser) {
    int sym = tuser & 0xFFFF;
    int vec = (tuser >> 16) & 0x3FF;
    ++beats_out;
    auto found = sent_of.find(sym);
    if (found == sent_of.end()) {
      ++unknown;
      return;
    }
    uint32_t ref[2] = {0, 0};
    if (sit_model_reference_bits(sym, vec, ref) == 0) {
      ++unreferenced;
      return;
    }
    const std::vector<int>& tx = sent[found->second].tx_bit[vec];
    Tally& tally = by_symbol[found->second];
    bool erased = (tuser >> 26) & 1;
    if (erased) {
      ++tally.erased;
    } else if ((tuser >> 28) & 1) {
      ++tally.early;
    }
    for (int b = 0; b < 48; ++b) {
      if (tx[b] < 0) continue;
      int8_t value = static_cast<int8_t>((data[b / 4] >> (8 * (b % 4))) & 0xFF);
      int ref_bit = (ref[b / 32] >> (b % 32)) & 1;
      ++tally.bits;
      if (erased || value == 0 || (value < 0 ? 1 : 0) != tx[b]) ++tally.errors;
      if (ref_bit != tx[b]) ++tally.ref_errors;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  Options options = parse(argc, argv);
  Stimulus stimulus(options.seed);
  Bench bench;
  bench.data_period = static_cast<uint32_t>(options.data_period);
  if (!options.trace.empty()) {
    bench.trace = std::fopen(options.trace.c_str(), "w");
    if (bench.trace == nullptr) {
      std::printf("FAIL: cannot write %s\n", options.trace.c_str());
      return 1;
    }
  }

  // Product configuration, reference search kept from the reset on
  sit_model_init(16, 1024, 1024, 256, 16);
  sit_model_set_lanes(3);
  sit_model_keep_reference(1);
  sit_model_reset();

  // The bench's driver sets up its first access in cycle 1 after a reset,
  // and the replay test repeats these cycles exactly
  bench.run(1);

  // Gray labels on both tables
  uint32_t table[SIT_LABEL_WORDS] = {};
  runner::gray_labels(table);
  for (unsigned w = 0; w < SIT_LABEL_WORDS; ++w) {
    bench.write(SIT_REG_LABEL_I(w), table[w]);
    bench.write(SIT_REG_LABEL_Q(w), table[w]);
  }

  // Budget fields at their reset values
  uint32_t cfg_reset = bench.read(SIT_REG_CFG);
  uint32_t cap       = bench.read(SIT_REG_CAP);
  uint32_t pool      = bench.read(SIT_REG_POOL);

  std::printf("sit_model_graceful: seed %llu, %d symbols per point, 4x4 64-QAM soft, "
              "llr_scale %d clip %d, MMSE off, D %d C %d, offers %d cycles apart, "
              "CFG 0x%08x CAP %u POOL %u, data period %d\n",
              static_cast<unsigned long long>(options.seed), options.symbols, kLlrScale,
              kLlrClip, kLatency, kCadence, kPeriod, cfg_reset, cap, pool, options.data_period);

  std::vector<runner::Matrix> channel;
  int next_sym = 0;
  int previous = -1;
  for (size_t p = 0; p < options.snr.size(); ++p) {
    double noise_power = runner::noise_power(options.snr[p]);
    double noise = runner::axis_noise(noise_power);
    uint32_t sigma2 = static_cast<uint32_t>(std::lround(noise_power * 65536.0 + 0.5));

    // Descriptor, committed for the next symbol
    uint32_t cfg = 4u | (4u << SIT_CFG_ANTENNAS_SHIFT) | SIT_CFG_SOFT_MASK |
                   (cfg_reset & SIT_CFG_BUDGET_MASK);
    uint32_t mod = kQam64 | (kQam64 << 4) | (kQam64 << 8) | (kQam64 << 12);
    bench.write(SIT_REG_CFG, cfg);
    bench.write(SIT_REG_MOD, mod);
    for (int k = 0; k < 4; ++k) bench.write(SIT_REG_SIGMA2(k), sigma2 & 0xFFFFFu);
    bench.write(SIT_REG_LLR, kLlrScale | (kLlrClip << SIT_LLR_CLIP_SHIFT));
    bench.write(SIT_REG_LATENCY, kLatency);
    bench.write(SIT_REG_CADENCE, kCadence | (kVectors << SIT_CADENCE_NVEC_SHIFT));
    uint32_t commit = (next_sym & 0xFFFF) | (p == 0 ? SIT_COMMIT_NEW_CHANNEL_MASK : 0u);
    if (bench.write(SIT_REG_COMMIT, commit) != 0) {
      std::printf("FAIL: commit for symbol %d refused (%s)\n", next_sym, sit_model_note());
      return 1;
    }

    // One channel per subcarrier, uploaded once
    if (p == 0) {
      for (int sc = 0; sc < kVectors; ++sc) {
        channel.push_back(stimulus.matrix());
        for (int j = 0; j < 4; ++j) {
          Beat beat;
          for (int i = 0; i < 8; ++i) {
            beat.tdata[i] = (static_cast<uint32_t>(channel[sc].h[i][j][0]) & 0xFFFFu) |
                            (static_cast<uint32_t>(channel[sc].h[i][j][1]) << 16);
          }
          beat.tuser = 1 | (j << 4) | (sc << 6);
          if (j == 0 && sc == 0) beat.tuser |= 1 << 2;
          if (j == 0 && sc == kVectors - 1) beat.tuser |= 1 << 3;
          bench.queue.push_back(beat);
        }
      }
    }

    for (int s = 0; s < options.symbols; ++s) {
      // Each start is offered exactly one period after the one before
      if (previous >= 0) {
        while (!bench.sent[previous].started || !bench.source_idle()) bench.step();
        uint32_t due = bench.sent[previous].t0 + kPeriod;
        if (bench.cycle < due) bench.run(static_cast<int>(due - bench.cycle));
        bench.offer_from = bench.cycle;
      }
      Sent entry;
      entry.point = static_cast<int>(p);
      entry.sym_idx = next_sym;
      entry.tx_bit.resize(kVectors);
      int index = static_cast<int>(bench.sent.size());
      for (int n = 0; n < kVectors; ++n) {
        Beat beat = stimulus.vector(channel[n], noise, &entry.tx_bit[n]);
        beat.tuser = (n == 0 ? 2 : 0) | (n << 6);
        beat.symbol = index;
        bench.queue.push_back(beat);
      }
      bench.sent.push_back(entry);
      bench.by_symbol.emplace_back();
      bench.sent_of[next_sym] = index;
      next_sym = (next_sym + 1) & 0xFFFF;
      if (previous >= 0) {
        while (!bench.sent[index].started) bench.step();
        if (bench.sent[index].t0 != bench.sent[previous].t0 + kPeriod) ++bench.late_starts;
      }
      previous = index;
    }
    while (!bench.sent[previous].started) bench.step();
  }

  // Drain until no beat is expected
  while (!bench.source_idle()) bench.step();
  int quiet = 0;
  for (long waited = 0; quiet < 64 && waited < 200000; ++waited) {
    bench.step();
    quiet = sit_model_pending() == 0 ? quiet + 1 : 0;
  }

  // Per-symbol lines, then the totals per point
  for (size_t i = 0; i < bench.sent.size(); ++i) {
    const Tally& t = bench.by_symbol[i];
    std::printf("symbol seed %llu snr %.1f sym %d t0 %u bits %ld errors %ld ref_errors %ld "
                "erased %ld early %ld\n",
                static_cast<unsigned long long>(options.seed),
                options.snr[bench.sent[i].point], bench.sent[i].sym_idx, bench.sent[i].t0,
                t.bits, t.errors, t.ref_errors, t.erased, t.early);
  }
  for (size_t p = 0; p < options.snr.size(); ++p) {
    Tally total;
    for (size_t i = 0; i < bench.sent.size(); ++i) {
      if (bench.sent[i].point != static_cast<int>(p)) continue;
      const Tally& t = bench.by_symbol[i];
      total.bits += t.bits;
      total.errors += t.errors;
      total.ref_errors += t.ref_errors;
      total.erased += t.erased;
      total.early += t.early;
    }
    double ratio = total.ref_errors == 0 ? 0.0
                                         : static_cast<double>(total.errors) / total.ref_errors;
    std::printf("point seed %llu snr %.1f bits %ld BER %.5f (%ld errors, %ld erased, %ld "
                "early-stop beats) unstopped BER %.5f (%ld errors) ratio %.3f\n",
                static_cast<unsigned long long>(options.seed), options.snr[p], total.bits,
                static_cast<double>(total.errors) / total.bits, total.errors, total.erased,
                total.early, static_cast<double>(total.ref_errors) / total.bits,
                total.ref_errors, ratio);
  }

  int finished = 0;
  int deadline = 0;
  int budget = 0;
  int phase1 = 0;
  int phase2 = 0;
  int yields = 0;
  int yield_stops = 0;
  sit_model_search_ends(&finished, &deadline, &budget, &phase1, &phase2);
  sit_model_yields(&yields, &yield_stops);
  std::printf("ends seed %llu finished %d deadline %d budget %d yield_stops %d yields %d "
              "phase1 %d phase2 %d DEADLINE %d BUDGET %d POOL_EXHAUSTED %d DROP %d "
              "MISSING %d\n",
              static_cast<unsigned long long>(options.seed), finished, deadline, budget,
              yield_stops, yields, phase1, phase2, sit_model_counter(SIT_CNT_DEADLINE),
              sit_model_counter(SIT_CNT_BUDGET), sit_model_counter(SIT_CNT_POOL_EXHAUSTED),
              sit_model_counter(SIT_CNT_DROP), sit_model_counter(SIT_CNT_MISSING));

  long expected = static_cast<long>(bench.sent.size()) * kVectors;
  bool good = bench.unreferenced == 0 && bench.unknown == 0 && bench.late_starts == 0 &&
              bench.beats_out == expected && sit_model_pending() == 0;
  std::printf("%s seed %llu: %ld of %ld beats, %ld without a reference, %ld of unknown "
              "symbols, %ld late starts, %d assumed\n",
              good ? "PASS" : "FAIL", static_cast<unsigned long long>(options.seed),
              bench.beats_out, expected, bench.unreferenced, bench.unknown, bench.late_starts,
              sit_model_assumed());
  if (bench.trace != nullptr && std::fclose(bench.trace) != 0) good = false;
  return good ? 0 : 1;
}
