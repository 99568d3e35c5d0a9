// ============================================================================
// sit_model_passes.cc : pass counts and bit errors of unstopped searches
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "sit_model_arith.h"
#include "sit_model_runner.h"
#include "sit_model_search.h"

namespace {

namespace runner = sit::runner;

// ============================================================================
// Options
// ============================================================================

struct ClipPoint {
  uint32_t scale;
  uint32_t clip;
};

struct Options {
  long   vectors  = 10000;
  int    streams  = 4;
  int    antennas = 4;
  int    code     = 3;
  uint64_t seed   = 1;
  std::vector<double>    snr   = {22.0, 24.0, 26.0};
  std::vector<int>       mmse  = {0, 1};
  std::vector<ClipPoint> clips = {{4096, 127}, {2048, 127}, {1024, 127}, {256, 100}};
};

void usage() {
  std::fprintf(stderr,
               "usage: sit_model_passes [--vectors N] [--seed S] [--mod CODE]\n"
               "       [--streams N] [--antennas N] [--snr A,B,..] [--mmse 0,1]\n"
               "       [--clips SCALE:CLIP,...]\n");
  std::exit(2);
}

Options parse(int argc, char** argv) {
  Options options;
  for (const auto& [name, value] : runner::option_pairs(argc, argv, usage)) {
    if (name == "--vectors") {
      options.vectors = std::atol(value.c_str());
    } else if (name == "--seed") {
      options.seed = std::strtoull(value.c_str(), nullptr, 10);
    } else if (name == "--mod") {
      options.code = std::atoi(value.c_str());
    } else if (name == "--streams") {
      options.streams = std::atoi(value.c_str());
    } else if (name == "--antennas") {
      options.antennas = std::atoi(value.c_str());
    } else if (name == "--snr") {
      options.snr = runner::numbers(value);
    } else if (name == "--mmse") {
      options.mmse.clear();
      for (const auto& part : runner::split(value)) {
        options.mmse.push_back(std::atoi(part.c_str()));
      }
    } else if (name == "--clips") {
      options.clips.clear();
      for (const auto& part : runner::split(value)) {
        size_t colon = part.find(':');
        if (colon == std::string::npos) usage();
        ClipPoint point;
        point.scale = static_cast<uint32_t>(std::atol(part.substr(0, colon).c_str()));
        point.clip  = static_cast<uint32_t>(std::atol(part.substr(colon + 1).c_str()));
        options.clips.push_back(point);
      }
    } else {
      usage();
    }
  }
  if (options.streams < 1 || options.streams > sit::kStreams || options.antennas < options.streams ||
      options.antennas > 8 || options.code < 0 || options.code > 6 || options.vectors < 1) {
    usage();
  }
  return options;
}

// ============================================================================
// Stimulus as the testbench draws it
// ============================================================================

struct Draw {
  runner::Matrix  channel;
  int32_t         y[8][2] = {};
  runner::Symbols symbols;
};

Draw draw(runner::Random& rng, const Options& options, double noise) {
  // The distribution is made afresh for every vector. libstdc++ keeps the
  // second normal of each pair, so one kept across vectors changes the draws.
  runner::Normal gauss(0.0, 1.0);
  Draw out;
  out.channel = runner::draw_matrix(rng, gauss, options.streams > 4 ? sit::kStreams : 4);
  out.symbols = runner::draw_symbols(rng, options.code, options.streams);
  runner::receive(out.channel, out.symbols, options.streams, options.antennas, noise, rng, gauss,
                  out.y);
  return out;
}

// ============================================================================
// Searches
// ============================================================================

// Bit errors of a leaf against the sent points, through the permutation
int bit_errors(const sit::CtxLoad& load, const int* ml_idx, const Draw& sent) {
  int errors = 0;
  for (int p = 0; p < load.n_levels / 2; ++p) {
    int k = load.perm[p];
    uint32_t sent_i = runner::gray(sent.symbols.index_i[k]);
    uint32_t sent_q = runner::gray(sent.symbols.index_q[k]);
    errors += __builtin_popcount(runner::gray(ml_idx[2 * p + 1]) ^ sent_i);
    errors += __builtin_popcount(runner::gray(ml_idx[2 * p]) ^ sent_q);
  }
  return errors;
}

struct Run {
  uint32_t passes       = 0;
  uint32_t first_leaf   = 0;   // passes up to and with the first leaf
  uint32_t phase1       = 0;   // passes before the root pass of phase 2
  int      first_errors = 0;
  int      errors       = 0;
};

Run run(const sit::CtxLoad& load, const sit::Labels& labels, const Draw& sent) {
  sit::Search search;
  search.load(load, labels);
  Run out;
  while (search.has_node()) {
    int phase = search.phase();
    search.pass();
    if (phase == 1 && search.phase() == 2) out.phase1 = search.passes() - 1;
    if (out.first_leaf == 0 && search.has_leaf()) {
      out.first_leaf   = search.passes();
      out.first_errors = bit_errors(load, search.best(), sent);
    }
  }
  out.passes = search.passes();
  if (search.phase() == 1) out.phase1 = out.passes;
  out.errors = bit_errors(load, search.best(), sent);
  return out;
}

// ============================================================================
// Statistics
// ============================================================================

struct Column {
  std::string        name;
  std::vector<uint32_t> passes;
  long               first_errors = 0;
  long               errors       = 0;
  long               within       = 0;   // searches of at most 100 passes
  long               phase1_differ = 0;  // phase 1 unlike the hard search
};

void print_column(const Column& column, long bits) {
  std::vector<uint32_t> sorted = column.passes;
  std::sort(sorted.begin(), sorted.end());
  size_t count = sorted.size();
  double sum = 0.0;
  for (uint32_t value : sorted) sum += value;
  auto percentile = [&](double share) {
    size_t index = static_cast<size_t>(std::ceil(share * count)) - 1;
    return sorted[std::min(index, count - 1)];
  };
  std::printf("  %-18s mean %9.1f  p90 %7u  p99 %7u  max %8u  <=100 %6.2f %%"
              "  BER first leaf %.5f  BER search %.5f  phase 1 unlike hard %ld\n",
              column.name.c_str(), sum / count, percentile(0.90), percentile(0.99),
              sorted.back(), 100.0 * column.within / count,
              static_cast<double>(column.first_errors) / bits,
              static_cast<double>(column.errors) / bits, column.phase1_differ);
}

}  // namespace

int main(int argc, char** argv) {
  Options options = parse(argc, argv);
  sit::Labels labels;
  runner::gray_labels(labels.label_i);
  runner::gray_labels(labels.label_q);
  int bits_per_vector =
      options.streams * (sit::pam_bits_i(options.code) + sit::pam_bits_q(options.code));

  std::printf("sit_model_passes: %d x %d, modulation %d, %ld vectors per point, seed %llu\n",
              options.streams, options.antennas, options.code, options.vectors,
              static_cast<unsigned long long>(options.seed));
  for (double snr : options.snr) {
    for (int mmse : options.mmse) {
      runner::Random rng(options.seed * 1000003u + static_cast<uint64_t>(snr * 10.0));
      double noise_power = runner::noise_power(snr);
      double noise = runner::axis_noise(noise_power);
      uint32_t sigma2 = static_cast<uint32_t>(noise_power * 65536.0 + 0.5);
      uint32_t sigma2s[sit::kStreams] = {sigma2, sigma2, sigma2, sigma2};
      uint32_t sigmas[sit::kStreams];
      for (auto& value : sigmas) value = sit::derive_sigma(sigma2);

      std::vector<Column> columns(1 + options.clips.size());
      columns[0].name = "hard";
      for (size_t c = 0; c < options.clips.size(); ++c) {
        char name[48];
        double nats = options.clips[c].clip * 256.0 / options.clips[c].scale;
        std::snprintf(name, sizeof(name), "soft %.1f nats", nats);
        columns[1 + c].name = name;
      }

      for (long v = 0; v < options.vectors; ++v) {
        Draw sent = draw(rng, options, noise);
        sit::QrdResult channel = sit::qrd_matrix(sent.channel.h, options.antennas, options.streams,
                                                 mmse, sigma2s, sigmas);
        int64_t ytilde[sit::kStreams][2];
        sit::rotate(channel, sent.y, ytilde);

        sit::PrepareDesc desc;
        desc.n_streams = options.streams;
        for (int k = 0; k < sit::kStreams; ++k) desc.modulation[k] = options.code;
        sit::Tag tag;
        uint32_t hard_passes = 0;
        for (size_t c = 0; c <= options.clips.size(); ++c) {
          desc.soft_en = c == 0 ? 0 : 1;
          if (c > 0) {
            uint32_t mult = sit::derive_mult(options.clips[c - 1].scale, sigma2);
            uint64_t clip = sit::derive_clip(options.clips[c - 1].clip, mult);
            for (auto& value : desc.clip_metric) value = clip;
          }
          sit::CtxLoad load = sit::prepare(desc, channel.rrec, ytilde, tag);
          Run result = run(load, labels, sent);
          Column& column = columns[c];
          column.passes.push_back(result.passes);
          column.first_errors += result.first_errors;
          column.errors += result.errors;
          if (result.passes <= 100) ++column.within;
          if (c == 0) hard_passes = result.passes;
          if (result.phase1 != hard_passes) ++column.phase1_differ;
        }
      }

      std::printf("SNR %.1f dB, MMSE %s, sigma2 %u:\n", snr, mmse ? "on" : "off", sigma2);
      for (const Column& column : columns) {
        print_column(column, options.vectors * bits_per_vector);
      }
    }
  }
  return 0;
}
