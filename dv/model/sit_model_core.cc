// ============================================================================
// sit_model_core.cc : Situla-SD reference model, cycle behaviour
// ============================================================================

#include "sit_model_core.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace sit {

// ============================================================================
// Constants
// ============================================================================

namespace {

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegVersion = 0x004;
constexpr uint32_t kRegParams = 0x008;
constexpr uint32_t kRegStatus = 0x010;
constexpr uint32_t kRegIrqStatus = 0x014;
constexpr uint32_t kRegIrqEnable = 0x018;
constexpr uint32_t kRegSymbol = 0x01C;
constexpr uint32_t kRegBank = 0x020;
constexpr uint32_t kRegCommit = 0x024;
constexpr uint32_t kRegCommitStatus = 0x028;
constexpr uint32_t kRegCounterClear = 0x02C;
constexpr uint32_t kRegKbParams = 0x030;
constexpr uint32_t kRegParams2 = 0x034;
constexpr uint32_t kRegCfg = 0x040;
constexpr uint32_t kRegMod = 0x044;
constexpr uint32_t kRegSigma2 = 0x048;
constexpr uint32_t kRegLlr = 0x058;
constexpr uint32_t kRegLatency = 0x05C;
constexpr uint32_t kRegCadence = 0x060;
constexpr uint32_t kRegCap = 0x064;
constexpr uint32_t kRegPool = 0x068;
constexpr uint32_t kRegKbest = 0x06C;
constexpr uint32_t kRegModHi = 0x0E0;
constexpr uint32_t kRegSigma2Hi = 0x0E4;
constexpr uint32_t kRegLabelI = 0x080;
constexpr uint32_t kRegLabelQ = 0x100;
constexpr uint32_t kRegCounter = 0x200;

constexpr int kActiveState = 3;

constexpr int kCommitWideModulation = 10;
constexpr int kCommitKbestK        = 11;
constexpr int kCommitKbestRate     = 12;

constexpr int      kPolicyKbest = 3;
constexpr uint32_t kDMin        = 160;

// Register reset values of the budget fields
constexpr uint32_t kCfgReset  = 0x00002000u;
constexpr uint32_t kCapReset  = 0x0000FFFFu;
constexpr uint32_t kPoolReset = 0x00019000u;
constexpr uint32_t kKbestReset = 0x00000010u;

constexpr uint32_t kIrqMask = 0x00031FC7u;
constexpr uint32_t kIrqApplied = 16;
constexpr uint32_t kIrqCommitError = 17;

constexpr int kCommitChecked   = 1;    // check in s + 1
constexpr int kCommitRechecked = 2;    // apply index checked again in s + 2
constexpr int kCommitDone      = 84;   // derived at the edge ending s + 84
constexpr int kCommitApply     = 9;

// APB completion, in cycles after the setup cycle
constexpr int kDoneNormal   = 1;
constexpr int kDoneFailed   = 2;
constexpr int kDoneRefused  = 3;   // failed the second apply check
constexpr int kDoneAccepted = 85;

// Check of code 9: the apply index lies in the future half from SYMBOL
bool apply_passed(uint16_t apply_idx, uint16_t symbol) {
  return static_cast<uint16_t>(apply_idx - symbol) < 0x8000u;
}

// Writable bits of the shadow registers
uint32_t rw_mask(uint32_t addr) {
  if (addr == kRegCfg) return 0x000037FFu;
  if (addr == kRegMod || addr == kRegModHi) return 0x00007777u;
  if (addr >= kRegSigma2 && addr < kRegSigma2 + 16) return 0x000FFFFFu;
  if (addr >= kRegSigma2Hi && addr < kRegSigma2Hi + 16) return 0x000FFFFFu;
  if (addr == kRegLlr) return 0x007FFFFFu;
  if (addr == kRegLatency) return 0x0000FFFFu;
  if (addr == kRegCadence) return 0x07FF00FFu;
  if (addr == kRegCap) return 0x0000FFFFu;
  if (addr == kRegPool) return 0x00FFFFFFu;
  if (addr == kRegKbest) return 0x0000001Fu;
  if (addr >= kRegLabelI && addr < kRegLabelI + 84) {
    return addr == kRegLabelI + 80 ? 0x3u : 0xFFFFFFFFu;
  }
  if (addr >= kRegLabelQ && addr < kRegLabelQ + 84) {
    return addr == kRegLabelQ + 80 ? 0x3u : 0xFFFFFFFFu;
  }
  return 0;
}

uint32_t strobe_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte) {
    if ((strb >> byte) & 1u) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

// Lead of the latest dispatch time over the slot, less L_tail
uint32_t dispatch_lead(const Desc& desc) {
  if (desc.budget_policy == kPolicyKbest) return kKbestLatency;
  return 16 + 8 * static_cast<uint32_t>(desc.n_streams);
}

}  // namespace

// ============================================================================
// Lifecycle
// ============================================================================

void Model::init(const Config& config) {
  config_ = config;
  const char* level = std::getenv("SIT_MODEL_TRACE");
  if (level != nullptr) trace_ = std::atoi(level);
  reset();
}

void Model::reset() {
  Config config = config_;
  int trace = trace_;
  bool keep_reference = keep_reference_;
  int kbest_reference_k = kbest_reference_k_;
  bool log_erasures = log_erasures_;
  *this = Model();
  config_ = config;
  trace_ = trace;
  keep_reference_ = keep_reference;
  kbest_reference_k_ = kbest_reference_k;
  log_erasures_ = log_erasures;
  valid_.assign(2, std::vector<bool>(1024, false));
  data_.assign(2, std::vector<QrdResult>(1024));
  contexts_.assign(config_.num_engines * config_.num_contexts, Context());
  ports_.assign(config_.num_engines + config_.num_lanes + 1, Port());
  lanes_.assign(config_.num_lanes, Lane());
  rob_.assign(config_.rob_depth, RobEntry());
  pool_contexts_.assign(contexts_.size(), PoolContext());
  budget_pulse_at_.assign(contexts_.size(), 0);
  budget_pulse_due_.assign(contexts_.size(), false);
  budget_pulse_yield_.assign(contexts_.size(), false);
  yield_ctx_.assign(config_.num_engines, -1);
  shadow_[kRegCfg] = kCfgReset;
  shadow_[kRegCap] = kCapReset;
  shadow_[kRegPool] = kPoolReset;
  shadow_[kRegKbest] = kKbestReset;
  counters_[kMinMargin] = 0xFFFFFFFFu;
  now_ = 0;
  pending_hist_[0] = pending_hist_[1] = pending_hist_[2] = false;
  begin_cycle();
}

// Called right after init, so the reset loses no history
void Model::set_lanes(int lanes) {
  config_.num_lanes = std::max(1, lanes);
  reset();
}

void Model::assume(const std::string& what) {
  ++assumed_;
  note_ = what;
}

void Model::event(uint32_t cycle, int index) { events_[cycle].push_back(index); }

uint32_t Model::counter(int index) const {
  if (index < 0 || index >= 16) return 0;
  return counters_[index];
}

std::string Model::limits() const {
  return
      "ingress: a complete matrix is taken to stay in the channel FIFO until "
      "its column 3 beat transfers to the QRD (channel-written rule)\n"
      "ingress: the first apply after reset is taken to write applied slot "
      "0\n"
      "ingress: s_axis_tready of channel beats and of data beats without sos "
      "is not predicted\n"
      "ingress: V of the room rule is taken as 8 (DATA_FIFO_VECTORS of both "
      "configurations), because sit_model_init does not pass it\n"
      "chmem: a channel matrix with a subcarrier index at or above "
      "NUM_SUBCARRIERS is kept at that index; the specification leaves it "
      "open\n"
      "qrd: an end token is taken to wait for wr_ready like a matrix result\n"
      "regs: the pslverr returned for a commit in its setup cycle is foreseen "
      "before the beats of cycles s to s + 1 are known (counted as assumed "
      "when a check overturns it); sit_model_apb_response gives the final "
      "answer from cycle s + 2\n"
      "kbest: a lane result that comes due while the previous result of its "
      "lane still waits on the port is offered after it; the specification "
      "only flags the case by an assertion (counted as a lane overrun)\n"
      "kbest: the lane takes the label tables of its descriptor slot at the "
      "load, because the slot is not rewritten before the result leaves\n"
      "kbest: results carry their metrics by level and bit; the cbar beat "
      "layout is checked against the LLR unit's table in the self-test only\n"
      "kbest: K outside 1 to 16, which the commit check refuses, is searched "
      "as the nearest of the two\n";
}

// ============================================================================
// Time
// ============================================================================

void Model::advance(uint32_t cycle) {
  while (before(now_, cycle)) {
    end_cycle();
    ++now_;
    begin_cycle();
  }
}

void Model::begin_cycle() {
  pending_hist_[0] = pending_hist_[1];
  pending_hist_[1] = pending_hist_[2];
  pending_hist_[2] = pending_;
  admit_now_ = false;
  apply_now_ = false;
  flip_now_ = false;
  upload_start_now_ = false;
  chan_added_now_ = false;
  tready_now_ = 1;
  tvalid_now_ = 0;
  writes_now_.clear();
  irq_clear_now_ = 0;
  show_decision(now_);
}

void Model::end_cycle() {
  uint32_t t = now_;

  // Readers of registered state first, writers last
  step_engines(t);
  step_rot(t);
  step_sched(t);
  step_pools(t);
  step_reorder(t);
  step_qrd(t);
  step_chmem(t);

  // Symbol fields sampled in t + 1 are those after this edge
  if (cur_info_.bank < 0 && admit_now_) {
    cur_info_.bank = active_;
    // A bank decomposed for another stream or antenna count is not ready
    const Desc& desc = apply_now_ ? pending_desc_ : applied_[cur_info_.desc_slot];
    bool same_shape = shape_[active_].n_streams == desc.n_streams &&
                      shape_[active_].n_antennas == desc.n_antennas;
    cur_info_.chan_bad = (complete_[active_] && same_shape) ? 0 : 1;
    rob_syms_.push_back(cur_info_);
  }
  for (auto& vec : held_) {
    if (vec.tag.bank < 0) {
      vec.tag.bank = cur_info_.bank;
      vec.tag.chan_bad = cur_info_.chan_bad;
      count_delta_[vec.tag.bank][t + 1] += 1;
    }
  }

  // Registers
  for (auto& write : writes_now_) {
    uint32_t addr = write.first;
    shadow_[addr] = write.second;
  }
  if (irq_clear_now_ != 0) irq_status_ &= ~irq_clear_now_;

  // Rule descriptor ready for a start in t + 1, from commit_o, cur_sym_o and
  // the applied flag of t
  bool commit_busy = commit_.phase != 0 && before(commit_.setup, t);
  commit_hold_ = commit_busy &&
                 (!applied_any_ || static_cast<uint16_t>(cur_sym_ - commit_.apply) < 0x8000u);

  // Commit checks in s + 1 and s + 2, derivation done at the end of s + 84
  if (commit_.phase == 1 && t == commit_.setup + kCommitChecked) {
    commit_.first = commit_check(commit_.strb, commit_.apply, pending_, cur_sym_);
    if (commit_.first != commit_.predicted) {
      assume("commit check in s + 1 differs from the one foreseen in the setup cycle");
    }
    if (commit_.first != 0) {
      commit_code_ = commit_.first;
      irq_status_ |= 1u << kIrqCommitError;
      commit_.phase = 0;
    } else {
      commit_.phase = 2;
    }
  } else if (commit_.phase == 2 && t == commit_.setup + kCommitRechecked) {
    commit_.second = apply_passed(commit_.apply, cur_sym_) ? 0 : kCommitApply;
    if (commit_.second != 0) {
      if (commit_.predicted == 0) {
        assume("second apply check in s + 2 fails after a symbol admitted in s + 1");
      }
      commit_code_ = commit_.second;
      irq_status_ |= 1u << kIrqCommitError;
      commit_.phase = 0;
    } else {
      commit_desc_ = desc_from_shadow(commit_.apply, commit_.new_channel);
      commit_.phase = 3;
    }
  } else if (commit_.phase == 3 && t == commit_.setup + kCommitDone) {
    commit_.phase = 0;
    pending_ = true;
    pending_desc_ = commit_desc_;
    commit_code_ = 0;
    qrd_params_.n_streams = commit_desc_.n_streams;
    qrd_params_.n_antennas = commit_desc_.n_antennas;
    qrd_params_.mmse_en = commit_desc_.mmse_en;
    for (int k = 0; k < kStreams; ++k) {
      qrd_params_.sigma2[k] = commit_desc_.sigma2[k];
      qrd_params_.sigma[k] = commit_desc_.sigma[k];
    }
  }
  if (apply_now_) {
    applied_[apply_slot_now_] = pending_desc_;
    pending_ = false;
    applied_any_ = true;
    last_slot_ = apply_slot_now_;
    desc_ptr_ = apply_slot_now_;
    irq_status_ |= 1u << kIrqApplied;
  }
  if (admit_now_) {
    ++cur_sym_;
    last_admit_ = t;
    any_admit_ = true;
  }

  // Windows
  for (auto& window : win_) {
    if (window.in_flight && window.t_last == t) window.in_flight = false;
  }

  // Events and counters
  bool clearing = clear_armed_ && clear_cycle_ == t;
  auto found = events_.find(t);
  if (found != events_.end()) {
    for (int index : found->second) {
      if (!clearing && counters_[index] != 0xFFFFFFFFu) ++counters_[index];
      if (index <= 12 && ((kIrqMask >> index) & 1u)) irq_status_ |= 1u << index;
    }
    events_.erase(found);
  }
  auto margin = margins_.find(t);
  if (margin != margins_.end()) {
    if (!clearing && margin->second < counters_[kMinMargin]) {
      counters_[kMinMargin] = margin->second;
    }
    margins_.erase(margin);
  }
  if (clearing) {
    clear_armed_ = false;
    for (int i = 0; i < 16; ++i) counters_[i] = 0;
    counters_[kMinMargin] = 0xFFFFFFFFu;
  }
}

// ============================================================================
// Registers
// ============================================================================

Desc Model::desc_from_shadow(uint16_t apply_idx, int new_channel) const {
  auto reg = [this](uint32_t addr) {
    auto it = shadow_.find(addr);
    return it == shadow_.end() ? 0u : it->second;
  };
  Desc desc;
  uint32_t cfg = reg(kRegCfg);
  desc.n_streams = cfg & 15;
  desc.n_antennas = (cfg >> 4) & 15;
  desc.mmse_en = (cfg >> 8) & 1;
  desc.soft_en = (cfg >> 9) & 1;
  desc.early_keep = (cfg >> 10) & 1;
  desc.budget_policy = (cfg >> 12) & 3;
  uint32_t mod = reg(kRegMod);
  uint32_t mod_hi = reg(kRegModHi);
  for (int k = 0; k < 4; ++k) {
    desc.modulation[k] = (mod >> (4 * k)) & 7;
    desc.modulation[4 + k] = (mod_hi >> (4 * k)) & 7;
    desc.sigma2[k] = reg(kRegSigma2 + 4 * k) & 0xFFFFFu;
    desc.sigma2[4 + k] = reg(kRegSigma2Hi + 4 * k) & 0xFFFFFu;
  }
  uint32_t llr = reg(kRegLlr);
  desc.llr_scale = llr & 0xFFFFu;
  desc.llr_clip = (llr >> 16) & 0x7Fu;
  desc.latency_d = reg(kRegLatency) & 0xFFFFu;
  uint32_t cadence = reg(kRegCadence);
  desc.cadence_c = cadence & 0xFFu;
  desc.n_vec = (cadence >> 16) & 0x7FFu;
  desc.budget_cap = reg(kRegCap) & 0xFFFFu;
  desc.kbest_k = static_cast<int>(reg(kRegKbest) & 0x1Fu);
  desc.pool_size = reg(kRegPool) & 0xFFFFFFu;
  for (int w = 0; w < 21; ++w) {
    desc.label_i[w] = reg(kRegLabelI + 4 * w);
    desc.label_q[w] = reg(kRegLabelQ + 4 * w);
  }
  desc.apply_idx = apply_idx;
  desc.new_channel = new_channel;
  for (int k = 0; k < kStreams; ++k) {
    if (k < desc.n_streams) {
      desc.sigma[k] = derive_sigma(desc.sigma2[k]);
      desc.llr_mult[k] = derive_mult(desc.llr_scale, desc.sigma2[k]);
      desc.clip_metric[k] = derive_clip(desc.llr_clip, desc.llr_mult[k]);
    }
  }
  return desc;
}

int Model::commit_check(uint32_t strb, uint16_t apply_idx, bool pending,
                        uint16_t symbol) const {
  Desc desc = desc_from_shadow(apply_idx, 0);
  int n_s = desc.n_streams;
  if ((strb & 7u) != 7u) return 1;
  if (pending) return 2;
  if (n_s == 0 || n_s > kStreams || desc.n_antennas == 0 ||
      desc.n_antennas > 8 || n_s > desc.n_antennas) {
    return 3;
  }
  for (int k = 0; k < n_s; ++k) {
    if (desc.modulation[k] == 7) return 4;
  }
  if (n_s > kNarrowStreams) {
    for (int k = 0; k < n_s; ++k) {
      if (desc.modulation[k] > 3) return kCommitWideModulation;
    }
  }
  if (desc.soft_en || desc.mmse_en) {
    for (int k = 0; k < n_s; ++k) {
      if (desc.sigma2[k] == 0) return 5;
    }
  }
  if (desc.latency_d < 160 || desc.cadence_c < 4 || desc.n_vec == 0 ||
      desc.n_vec > static_cast<uint32_t>(config_.num_subcarriers)) {
    return 6;
  }
  if (desc.llr_clip == 0) return 7;
  if ((desc.budget_policy == 1 || desc.budget_policy == 2) &&
      desc.budget_cap < static_cast<uint32_t>(2 * n_s)) {
    return 8;
  }
  if (desc.budget_policy == 2 &&
      desc.pool_size < static_cast<uint32_t>(2 * n_s) * desc.n_vec) {
    return 8;
  }
  if (desc.budget_policy == kPolicyKbest) {
    if (desc.kbest_k == 0 || desc.kbest_k > kKbestTurns) return kCommitKbestK;
    if (desc.cadence_c < kbest_cadence_min() || desc.latency_d < kKbestLatency + kDMin) {
      return kCommitKbestRate;
    }
  }
  if (!apply_passed(apply_idx, symbol)) return kCommitApply;
  return 0;
}

int Model::apb_write(uint32_t cycle, uint32_t addr, uint32_t data,
                     uint32_t strb) {
  advance(cycle);
  addr &= 0xFFCu;
  uint32_t smask = strobe_mask(strb);

  apb_commit_ = addr == kRegCommit;
  apb_error_ = 0;
  if (addr == kRegCommit) {
    // Pending flag and SYMBOL of s + 1, as far as known in cycle s
    bool pending = pending_ && !apply_now_;
    uint16_t symbol = static_cast<uint16_t>(cur_sym_ + (admit_now_ ? 1 : 0));
    commit_ = Commit();
    commit_.phase = 1;
    commit_.setup = cycle;
    commit_.strb = strb;
    commit_.apply = static_cast<uint16_t>(data & 0xFFFFu);
    commit_.new_channel = (data >> 16) & 1;
    commit_.predicted = commit_check(strb, commit_.apply, pending, symbol);
    return commit_.predicted != 0 ? 1 : 0;
  }
  if (addr == kRegCounterClear) {
    if ((strb & 1u) && (data & 1u)) {
      clear_armed_ = true;
      clear_cycle_ = cycle + 1;
    }
    return 0;
  }
  if (addr == kRegIrqStatus) {
    irq_clear_now_ = data & smask & kIrqMask;
    return 0;
  }
  if (addr == kRegIrqEnable) {
    irq_enable_ = (irq_enable_ & ~smask) | (data & smask & kIrqMask);
    return 0;
  }
  uint32_t mask = rw_mask(addr);
  if (mask != 0) {
    uint32_t old = shadow_.count(addr) ? shadow_[addr] : 0u;
    writes_now_.push_back({addr, (old & ~(smask & mask)) | (data & smask & mask)});
    return 0;
  }
  // Read-only and unmapped addresses both answer with an error
  apb_error_ = 1;
  return 1;
}

int Model::apb_read(uint32_t cycle, uint32_t addr, uint32_t* data) {
  advance(cycle);
  addr &= 0xFFCu;
  *data = 0;
  apb_commit_ = false;
  apb_error_ = 0;
  switch (addr) {
    case kRegId: *data = 0x53495453u; return 0;
    case kRegParams2: *data = kStreams | (8u << 4); return 0;
    case kRegKbParams:
      *data = (static_cast<uint32_t>(config_.num_lanes) & 0xFu) |
              ((kbest_cadence_min() & 0xFFu) << 8) | (kKbestLatency << 16);
      return 0;
    case kRegVersion: *data = 0x00030000u; return 0;
    case kRegParams:
      *data = (config_.num_engines & 0xFF) | ((config_.num_contexts & 0xFF) << 8) |
              ((config_.num_subcarriers & 0xFFFF) << 16);
      return 0;
    case kRegStatus:
      *data = (pending_ ? 1u : 0u) | (applied_any_ ? 2u : 0u) |
              (static_cast<uint32_t>(last_slot_) << 2) |
              (static_cast<uint32_t>(commit_code_) << 8);
      return 0;
    case kRegIrqStatus: *data = irq_status_; return 0;
    case kRegIrqEnable: *data = irq_enable_; return 0;
    case kRegSymbol: *data = cur_sym_; return 0;
    case kRegBank:
      *data = static_cast<uint32_t>(bank_state_[0]) |
              (static_cast<uint32_t>(bank_state_[1]) << 4) |
              (static_cast<uint32_t>(active_) << 8);
      return 0;
    case kRegCommit: return 0;
    case kRegCommitStatus: *data = static_cast<uint32_t>(commit_code_); return 0;
    case kRegCounterClear: return 0;
    default: break;
  }
  if (rw_mask(addr) != 0) {
    auto it = shadow_.find(addr);
    *data = it == shadow_.end() ? 0u : it->second;
    return 0;
  }
  if (addr >= kRegCounter && addr < kRegCounter + 64) {
    *data = counters_[(addr - kRegCounter) / 4];
    return 0;
  }
  apb_error_ = 1;
  return 1;
}

// The second check reads SYMBOL of s + 2, which is known once the model has
// reached s + 2, so the answer is final from then on
int Model::apb_response(uint32_t cycle, int* slverr) {
  advance(cycle);
  if (!apb_commit_) {
    *slverr = apb_error_;
    return kDoneNormal;
  }
  uint32_t checked = commit_.setup + kCommitRechecked;
  int first = commit_.first >= 0 ? commit_.first : commit_.predicted;
  int second = commit_.second;
  if (second < 0) {
    second = 0;
    if (first == 0 && !before(now_, checked)) {
      second = apply_passed(commit_.apply, cur_sym_) ? 0 : kCommitApply;
    }
  }
  *slverr = (first != 0 || second != 0) ? 1 : 0;
  if (first != 0) return kDoneFailed;
  if (second != 0) return kDoneRefused;
  return kDoneAccepted;
}

// ============================================================================
// Ingress: admission
// ============================================================================

bool Model::pending_applies() const {
  if (!pending_) return false;
  if (!applied_any_) return true;
  return static_cast<uint16_t>(cur_sym_ - pending_desc_.apply_idx) < 0x8000u;
}

bool Model::admission_rules(uint32_t t, bool* discard_only,
                            const char** failed) const {
  *discard_only = false;
  *failed = "";
  if (any_admit_ && (last_admit_ == t - 1 || last_admit_ == t - 2)) {
    *failed = "spacing";
    return false;
  }
  if (pending_hist_[0] != pending_hist_[1] ||
      pending_hist_[1] != pending_hist_[2]) {
    *failed = "stable descriptor";
    return false;
  }
  if (commit_hold_) {
    *failed = "descriptor ready";
    return false;
  }
  if (held_.size() >= static_cast<size_t>(config_.data_fifo)) {
    *failed = "room";
    return false;
  }
  if (!applied_any_ && !pending_) {
    *discard_only = true;
    return true;
  }
  const Desc& desc = pending_applies() ? pending_desc_ : applied_[desc_ptr_];
  if (win_[0].in_flight) {
    uint32_t lhs = t + desc.latency_d;
    uint32_t rhs = win_[0].t_last + win_[0].cadence;
    if (before(lhs, rhs)) {
      *failed = "windows in order";
      return false;
    }
  }
  if (win_[1].in_flight) {
    *failed = "two symbols";
    return false;
  }
  bool kbest = desc.budget_policy == kPolicyKbest;
  if (win_[0].in_flight && (kbest || win_[0].kbest)) {
    uint32_t lhs = t + desc.latency_d - dispatch_lead(desc);
    uint32_t rhs = win_[0].t_last - win_[0].lead + win_[0].cadence;
    if (before(lhs, rhs)) {
      *failed = "K-best order";
      return false;
    }
  }
  if (pending_applies() && desc.new_channel && !chan_quiet_prev_) {
    *failed = "channel written";
    return false;
  }
  return true;
}

int Model::admit_cycle_ok(uint32_t cycle, uint32_t tuser) {
  advance(cycle);
  (void)tuser;
  bool discard_only = false;
  const char* failed = "";
  bool ok = admission_rules(cycle, &discard_only, &failed);
  if (!ok) {
    event(cycle, kHold);
    note_ = std::string("admission rule failed: ") + failed;
  }
  return ok ? 1 : 0;
}

// s_axis_tready for a data beat without sos, for a bench that has no design
int Model::data_ready(uint32_t cycle) {
  advance(cycle);
  return held_.size() < static_cast<size_t>(config_.data_fifo) ? 1 : 0;
}

// ============================================================================
// Ingress: beats
// ============================================================================

void Model::in_beat(uint32_t cycle, const uint32_t* tdata, uint32_t tuser) {
  advance(cycle);
  if (tuser & 1u) {
    chan_beat(cycle, tdata, tuser);
  } else {
    data_beat(cycle, tdata, tuser);
  }
}

void Model::data_beat(uint32_t t, const uint32_t* tdata, uint32_t tuser) {
  bool sos = (tuser >> 1) & 1u;
  uint32_t index = (tuser >> 6) & 0x3FFu;

  if (sos) {
    if (!applied_any_ && !pending_) {
      event(t, kFraming);
      sym_open_ = false;
      return;
    }
    bool applies = pending_applies();
    const Desc& desc = applies ? pending_desc_ : applied_[desc_ptr_];
    SymInfo info;
    info.sym_idx = cur_sym_;
    info.slot_base = next_base_;
    info.n_vec = desc.n_vec;
    info.t0 = t;
    info.t_first = t + desc.latency_d;
    info.cadence = desc.cadence_c;
    info.desc_slot = applies ? 1 - desc_ptr_ : desc_ptr_;
    info.pool_sel = pool_next_;
    info.known = t + 1;
    info.bank = -1;
    if (applies) {
      apply_now_ = true;
      apply_slot_now_ = 1 - desc_ptr_;
      if (desc.new_channel) {
        flip_now_ = true;
        // An upload still open on the active bank loses it to draining
        if (upload_open_ && upload_started_ && upload_bank_ == active_ &&
            bank_state_[active_] == kActiveState) {
          upload_started_ = false;
          if (trace_ >= 1) {
            std::printf("model: cycle %u upload on bank %d discarded, bank drains\n",
                        t, upload_bank_);
          }
        }
      }
    }
    admit_now_ = true;
    event(t, kSymbols);
    if (trace_ >= 1) {
      std::printf("model: cycle %u symbol %u admitted, apply %d flip %d, D %u C %u N %u\n",
                  t, cur_sym_, applies ? 1 : 0, (applies && desc.new_channel) ? 1 : 0,
                  desc.latency_d, desc.cadence_c, desc.n_vec);
    }
    PoolLoad load;
    load.at = t + 1;
    load.pool_sel = info.pool_sel;
    load.desc_slot = info.desc_slot;
    load.sym_idx = info.sym_idx;
    load.n_vec = desc.n_vec;
    pool_loads_.push_back(load);
    next_base_ = static_cast<uint16_t>(next_base_ + desc.n_vec);
    pool_next_ ^= 1;
    win_[1] = win_[0];
    win_[0].t_last = info.t_first + (desc.n_vec - 1) * desc.cadence_c;
    win_[0].cadence = desc.cadence_c;
    win_[0].in_flight = true;
    win_[0].kbest = desc.budget_policy == kPolicyKbest;
    win_[0].lead = dispatch_lead(desc);
    cur_info_ = info;
    sym_open_ = true;
    sym_n_ = desc.n_vec;
    sym_m_ = 0;
  } else if (!sym_open_) {
    event(t, kFraming);
    return;
  }

  if (index < sym_m_ || index >= sym_n_) {
    event(t, kFraming);
    return;
  }
  sym_m_ = index + 1;
  event(t, kVectorsIn);
  Vector vec;
  for (int i = 0; i < 8; ++i) {
    vec.y[i][0] = static_cast<int16_t>(tdata[i] & 0xFFFFu);
    vec.y[i][1] = static_cast<int16_t>(tdata[i] >> 16);
  }
  vec.tag.slot = static_cast<uint16_t>(cur_info_.slot_base + index);
  vec.tag.sym_idx = cur_info_.sym_idx;
  vec.tag.vec_idx = static_cast<uint16_t>(index);
  vec.tag.desc_slot = cur_info_.desc_slot;
  vec.tag.bank = cur_info_.bank;
  vec.tag.pool_sel = cur_info_.pool_sel;
  vec.tag.chan_bad = cur_info_.chan_bad;
  vec.tag.t_slot = cur_info_.t_first + index * cur_info_.cadence;
  vec.avail = t + 3;
  if (vec.tag.bank >= 0) count_delta_[vec.tag.bank][t + 1] += 1;
  held_.push_back(vec);
}
}  // namespace sit
