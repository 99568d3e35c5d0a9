// ============================================================================
// sit_model.cc : DPI-C entry points of the reference model
// ============================================================================

#include "sit_model.h"

#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "sit_model_arith.h"
#include "sit_model_core.h"

namespace {

sit::Model g_model;
std::string g_limits;

// Second model fed the same calls, with the budget policy forced to
// unlimited, whose output beats are kept by symbol and vector
sit::Model g_shadow;
bool g_shadow_on = false;
struct ShadowBeat {
  uint32_t bits[2] = {0, 0};
  bool     erased  = false;
};
std::map<uint32_t, ShadowBeat> g_shadow_beats;

void collect(sit::Model& model, std::map<uint32_t, ShadowBeat>& beats) {
  sit::OutBeat beat;
  while (model.out_pop(&beat)) {
    ShadowBeat kept;
    kept.erased = ((beat.tuser >> 26) & 1u) != 0;
    for (int b = 0; b < 48; ++b) {
      uint32_t byte = (beat.llr_words[b / 4] >> (8 * (b % 4))) & 0xffu;
      if (byte & 0x80u) kept.bits[b / 32] |= 1u << (b % 32);
    }
    beats[beat.tuser & 0x03ffffffu] = kept;
  }
}

void shadow_collect() { collect(g_shadow, g_shadow_beats); }

// Further models fed the same calls with the LLR register replaced and
// CFG bits set
struct Variant {
  sit::Model model;
  bool       llr_kept  = false;
  uint32_t   llr_word  = 0;
  uint32_t   cfg_clear = 0;
  uint32_t   cfg_set   = 0;
  std::map<uint32_t, ShadowBeat> beats;
};
std::vector<std::unique_ptr<Variant>> g_variants;
sit::Config g_config;

int take_beat(std::map<uint32_t, ShadowBeat>& beats, int sym_idx, int vec_idx,
              svBitVecVal* bits, int* erased) {
  uint32_t key = (static_cast<uint32_t>(vec_idx & 0x3ff) << 16) |
                 (static_cast<uint32_t>(sym_idx) & 0xffffu);
  auto found = beats.find(key);
  if (found == beats.end()) return 0;
  bits[0] = found->second.bits[0];
  bits[1] = found->second.bits[1] & 0xffffu;
  *erased = found->second.erased ? 1 : 0;
  beats.erase(found);
  return 1;
}

}  // namespace

extern "C" {

void sit_model_init(int num_engines, int num_subcarriers, int queue_depth,
                    int rob_depth, int rob_slack) {
  sit::Config config;
  config.num_engines     = num_engines;
  config.num_subcarriers = num_subcarriers;
  config.queue_depth     = queue_depth;
  config.rob_depth       = rob_depth;
  config.rob_slack       = rob_slack;
  g_config = config;
  g_model.init(config);
  g_shadow.init(config);
  g_shadow_beats.clear();
  g_variants.clear();
}

void sit_model_set_lanes(int num_lanes) {
  g_config.num_lanes = num_lanes;
  g_model.set_lanes(num_lanes);
  g_shadow.set_lanes(num_lanes);
  g_shadow_beats.clear();
  for (auto& variant : g_variants) {
    variant->model.set_lanes(num_lanes);
    variant->beats.clear();
  }
}

void sit_model_reset(void) {
  g_model.reset();
  g_shadow.reset();
  g_shadow_beats.clear();
  for (auto& variant : g_variants) {
    variant->model.reset();
    variant->beats.clear();
  }
}

int sit_model_apb_write(int cycle, int addr, int data, int strb) {
  if (g_shadow_on) {
    uint32_t value = static_cast<uint32_t>(data);
    if ((static_cast<uint32_t>(addr) & 0xffcu) == 0x040u) value &= ~0x3000u;
    g_shadow.apb_write(static_cast<uint32_t>(cycle), static_cast<uint32_t>(addr),
                       value, static_cast<uint32_t>(strb));
  }
  for (auto& variant : g_variants) {
    uint32_t value = static_cast<uint32_t>(data);
    if ((static_cast<uint32_t>(addr) & 0xffcu) == 0x058u && !variant->llr_kept) {
      value = variant->llr_word;
    }
    if ((static_cast<uint32_t>(addr) & 0xffcu) == 0x040u) {
      value = (value & ~variant->cfg_clear) | variant->cfg_set;
    }
    variant->model.apb_write(static_cast<uint32_t>(cycle), static_cast<uint32_t>(addr),
                             value, static_cast<uint32_t>(strb));
  }
  return g_model.apb_write(static_cast<uint32_t>(cycle),
                           static_cast<uint32_t>(addr),
                           static_cast<uint32_t>(data),
                           static_cast<uint32_t>(strb));
}

int sit_model_apb_read(int cycle, int addr, int* data) {
  uint32_t value = 0;
  int error = g_model.apb_read(static_cast<uint32_t>(cycle),
                               static_cast<uint32_t>(addr), &value);
  *data = static_cast<int>(value);
  return error;
}

int sit_model_apb_response(int cycle, int* slverr) {
  return g_model.apb_response(static_cast<uint32_t>(cycle), slverr);
}

void sit_model_in_beat(int cycle, const svBitVecVal* tdata, int tuser) {
  if (g_shadow_on) {
    g_shadow.in_beat(static_cast<uint32_t>(cycle), tdata,
                     static_cast<uint32_t>(tuser) & 0x1ffffu);
  }
  for (auto& variant : g_variants) {
    variant->model.in_beat(static_cast<uint32_t>(cycle), tdata,
                           static_cast<uint32_t>(tuser) & 0x1ffffu);
  }
  g_model.in_beat(static_cast<uint32_t>(cycle), tdata,
                  static_cast<uint32_t>(tuser) & 0x1ffffu);
}

int sit_model_admit_cycle_ok(int cycle, int tuser) {
  return g_model.admit_cycle_ok(static_cast<uint32_t>(cycle),
                                static_cast<uint32_t>(tuser) & 0x1ffffu);
}

int sit_model_data_ready(int cycle) {
  return g_model.data_ready(static_cast<uint32_t>(cycle));
}

void sit_model_out_cycle(int cycle, int tvalid, int tready) {
  if (g_shadow_on) {
    g_shadow.out_cycle(static_cast<uint32_t>(cycle), tvalid != 0, tready != 0);
    shadow_collect();
  }
  for (auto& variant : g_variants) {
    variant->model.out_cycle(static_cast<uint32_t>(cycle), tvalid != 0, tready != 0);
    collect(variant->model, variant->beats);
  }
  g_model.out_cycle(static_cast<uint32_t>(cycle), tvalid != 0, tready != 0);
}

int sit_model_out_pop(svBitVecVal* tdata, int* tuser, int* tlast,
                      int* t_show) {
  sit::OutBeat beat;
  if (!g_model.out_pop(&beat)) return 0;
  for (int word = 0; word < 12; ++word) tdata[word] = beat.llr_words[word];
  *tuser  = static_cast<int>(beat.tuser);
  *tlast  = beat.tlast;
  *t_show = static_cast<int>(beat.t_show);
  return 1;
}

int sit_model_pending(void) { return g_model.pending(); }

void sit_model_stats(int* vectors, int* ml_checked, int* passes_total) {
  *vectors      = g_model.vectors_;
  *ml_checked   = g_model.ml_checked_;
  *passes_total = static_cast<int>(g_model.passes_total_);
}

int sit_model_ml_mismatches(void) { return g_model.ml_mismatch_; }

int sit_model_assumed(void) { return g_model.assumed_; }

const char* sit_model_limits(void) {
  g_limits = g_model.limits();
  return g_limits.c_str();
}

const char* sit_model_note(void) { return g_model.note_.c_str(); }

int sit_model_counter(int index) {
  return static_cast<int>(g_model.counter(index));
}

void sit_model_trace(int level) { g_model.trace_ = level; }

void sit_model_log_erasures(int enable) { g_model.log_erasures_ = enable != 0; }

int sit_model_erasure_record(int index, int* slot, int* chan_bad, int* decided,
                             int* sent, int* taken) {
  if (index < 0 || index >= static_cast<int>(g_model.erasure_log_.size())) return 0;
  const sit::ErasureRecord& record = g_model.erasure_log_[index];
  *slot     = record.slot;
  *chan_bad = record.chan_bad ? 1 : 0;
  *decided  = static_cast<int>(record.decided);
  *sent     = static_cast<int>(record.sent);
  *taken    = static_cast<int>(record.taken);
  return 1;
}

void sit_model_budget_pulses(int* total, int* most_in_one_cycle) {
  *total             = static_cast<int>(g_model.budget_pulses_);
  *most_in_one_cycle = g_model.most_pulses_;
}

void sit_model_search_ends(int* finished, int* deadline, int* budget,
                           int* stopped_phase1, int* stopped_phase2) {
  *finished       = g_model.searches_finished_;
  *deadline       = g_model.stops_deadline_;
  *budget         = g_model.stops_budget_;
  *stopped_phase1 = g_model.stops_phase_[0];
  *stopped_phase2 = g_model.stops_phase_[1];
}

void sit_model_yields(int* yields, int* yield_stops) {
  *yields      = static_cast<int>(g_model.yields_);
  *yield_stops = g_model.stops_yield_;
}

int sit_model_stale_writes(void) { return g_model.stale_writes_; }

void sit_model_kbest_stats(int* results, int* checked, int* differ, int* overruns) {
  *results  = g_model.kbest_results_;
  *checked  = g_model.kbest_checked_;
  *differ   = g_model.kbest_differ_;
  *overruns = g_model.lane_overruns_;
}

void sit_model_keep_kbest_reference(int k) {
  g_model.kbest_reference_k_ = k < 0 ? 0 : (k > 16 ? 16 : k);
}

int sit_model_kbest_reference_bits(int sym_idx, int vec_idx, svBitVecVal* bits) {
  uint32_t words[2] = {0, 0};
  if (!g_model.kbest_reference_bits(static_cast<uint16_t>(sym_idx),
                                    static_cast<uint16_t>(vec_idx), words)) {
    return 0;
  }
  bits[0] = words[0];
  bits[1] = words[1] & 0xffffu;
  return 1;
}

void sit_model_keep_reference(int enable) { g_model.keep_reference_ = enable != 0; }

void sit_model_shadow_unlimited(int enable) {
  g_shadow_on = enable != 0;
  g_shadow_beats.clear();
}

int sit_model_shadow_bits(int sym_idx, int vec_idx, svBitVecVal* bits,
                          int* erased) {
  return take_beat(g_shadow_beats, sym_idx, vec_idx, bits, erased);
}

int sit_model_variant_add(int llr_word, int cfg_set) {
  auto variant = std::make_unique<Variant>();
  variant->llr_word = static_cast<uint32_t>(llr_word);
  variant->cfg_set  = static_cast<uint32_t>(cfg_set);
  variant->model.init(g_config);
  variant->model.keep_reference_ = cfg_set != 0;
  variant->model.reset();
  g_variants.push_back(std::move(variant));
  return static_cast<int>(g_variants.size()) - 1;
}

int sit_model_variant_add_policy(int policy) {
  auto variant = std::make_unique<Variant>();
  variant->llr_kept  = true;
  variant->cfg_clear = 0x3000u;
  variant->cfg_set   = (static_cast<uint32_t>(policy) & 3u) << 12;
  variant->model.init(g_config);
  g_variants.push_back(std::move(variant));
  return static_cast<int>(g_variants.size()) - 1;
}

int sit_model_variant_bits(int index, int sym_idx, int vec_idx,
                           svBitVecVal* bits, int* erased) {
  if (index < 0 || index >= static_cast<int>(g_variants.size())) return 0;
  return take_beat(g_variants[index]->beats, sym_idx, vec_idx, bits, erased);
}

int sit_model_variant_reference_bits(int index, int sym_idx, int vec_idx,
                                     svBitVecVal* bits) {
  if (index < 0 || index >= static_cast<int>(g_variants.size())) return 0;
  uint32_t words[2] = {0, 0};
  if (!g_variants[index]->model.reference_bits(static_cast<uint16_t>(sym_idx),
                                               static_cast<uint16_t>(vec_idx),
                                               words)) {
    return 0;
  }
  bits[0] = words[0];
  bits[1] = words[1] & 0xffffu;
  return 1;
}

void sit_model_variant_ends(int index, int* finished, int* deadline,
                            int* budget, int* stopped_phase1,
                            int* stopped_phase2) {
  *finished = *deadline = *budget = *stopped_phase1 = *stopped_phase2 = 0;
  if (index < 0 || index >= static_cast<int>(g_variants.size())) return;
  const sit::Model& model = g_variants[index]->model;
  *finished       = model.searches_finished_;
  *deadline       = model.stops_deadline_;
  *budget         = model.stops_budget_;
  *stopped_phase1 = model.stops_phase_[0];
  *stopped_phase2 = model.stops_phase_[1];
}

void sit_model_variant_yields(int index, int* yields, int* yield_stops) {
  *yields = *yield_stops = 0;
  if (index < 0 || index >= static_cast<int>(g_variants.size())) return;
  *yields      = static_cast<int>(g_variants[index]->model.yields_);
  *yield_stops = g_variants[index]->model.stops_yield_;
}

int sit_model_reference_bits(int sym_idx, int vec_idx, svBitVecVal* bits) {
  uint32_t words[2] = {0, 0};
  if (!g_model.reference_bits(static_cast<uint16_t>(sym_idx),
                              static_cast<uint16_t>(vec_idx), words)) {
    return 0;
  }
  bits[0] = words[0];
  bits[1] = words[1] & 0xffffu;
  return 1;
}

void sit_model_qrd_wide(const svBitVecVal* h, int n_streams, int n_antennas,
                        int mmse_en, const svBitVecVal* sigma2,
                        const svBitVecVal* sigma, svBitVecVal* qh,
                        svBitVecVal* rrec) {
  int32_t matrix[8][sit::kStreams][2];
  for (int j = 0; j < sit::kStreams; ++j) {
    for (int i = 0; i < 8; ++i) {
      uint32_t word = h[8 * j + i];
      matrix[i][j][0] = static_cast<int16_t>(word & 0xffffu);
      matrix[i][j][1] = static_cast<int16_t>(word >> 16);
    }
  }
  uint32_t var[sit::kStreams];
  uint32_t dev[sit::kStreams];
  for (int k = 0; k < sit::kStreams; ++k) {
    var[k] = sigma2[k];
    dev[k] = sigma[k];
  }
  sit::QrdResult out =
      sit::qrd_matrix(matrix, n_antennas, n_streams, mmse_en, var, dev);
  for (int r = 0; r < sit::kStreams; ++r) {
    for (int i = 0; i < 8; ++i) {
      qh[8 * r + i] = (static_cast<uint32_t>(out.qh[r][i][0]) & 0xffffu) |
                      (static_cast<uint32_t>(out.qh[r][i][1]) << 16);
    }
  }
  sit::pack_rrec_wide(out.rrec, rrec);
}

}  // extern "C"
