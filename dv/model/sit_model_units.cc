// ============================================================================
// sit_model_units.cc : model of channel, search and output units
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "sit_model_core.h"

namespace sit {

// ============================================================================
// Constants
// ============================================================================

namespace {

enum BankState { kFree = 0, kLoading = 1, kLoaded = 2, kActive = 3, kDraining = 4 };

constexpr uint32_t kQrdResultDelay = 165;
constexpr uint32_t kQrdSlotBusy    = 106;  // released in u + 105
constexpr uint32_t kQrdResultDelayWide = 229;
constexpr uint32_t kQrdSlotBusyWide    = 113;  // released in u + 112
constexpr uint32_t kQrdAfterNarrow     = 108;  // wide start after a narrow one
constexpr uint32_t kQrdAfterWide       = 116;  // narrow start after a wide one
constexpr int      kQrdBuffers     = 6;
constexpr int      kQrdEntries     = 8;
constexpr int      kQrdOrder       = 8;
constexpr uint32_t kTail           = 40;
constexpr int      kPolicyKbest    = 3;
constexpr int32_t  kRobMargin      = 6;
constexpr size_t   kErsQueueDepth  = 128;

bool slot_lower(uint16_t a, uint16_t b) {
  return static_cast<uint16_t>(a - b) >= 0x8000u;
}

// R of a pool is a 26-bit two's complement register
int64_t wrap_remainder(int64_t value) {
  int64_t low = value & ((int64_t{1} << 26) - 1);
  return low >= (int64_t{1} << 25) ? low - (int64_t{1} << 26) : low;
}

uint32_t l_leaf(int n_streams) { return 16 + 8 * static_cast<uint32_t>(n_streams); }

}  // namespace

// ============================================================================
// Channel framing
// ============================================================================

void Model::end_upload(uint32_t t) {
  if (upload_open_ && upload_started_) {
    ChanItem token;
    token.token = true;
    token.bank  = upload_bank_;
    token.last  = true;
    token.ready = t + 1;
    token.upload = uploads_[upload_bank_];
    chan_fifo_.push_back(token);
    chan_added_now_ = true;
  }
  upload_open_    = false;
  upload_started_ = false;
}

void Model::chan_beat(uint32_t t, const uint32_t* tdata, uint32_t tuser) {
  bool first   = (tuser >> 2) & 1u;
  bool last    = (tuser >> 3) & 1u;
  int  column  = static_cast<int>(((tuser >> 4) & 3u) | (((tuser >> 16) & 1u) << 2));
  int  sc      = (tuser >> 6) & 0x3FF;
  bool framing = false;

  if (column == 0) {
    if (asm_active_) {
      framing = true;
      asm_active_ = false;
      if (asm_last_) end_upload(t);
    }
    if (first) {
      end_upload(t);
      upload_open_ = true;
      asm_columns_ = qrd_params_.n_streams > kNarrowStreams ? kStreams : 4;
      int target = 1 - active_;
      if (trace_ >= 1) {
        std::printf("model: cycle %u upload opens on bank %d (state %d)\n", t,
                    target, bank_state_[target]);
      }
      if (bank_state_[target] == kFree) {
        upload_started_    = true;
        upload_bank_       = target;
        upload_params_     = qrd_params_;
        upload_start_now_  = true;
        upload_start_bank_ = target;
        ++uploads_[target];
      } else {
        upload_started_ = false;
        event(t, kBank);
      }
    }
    if (!upload_open_) {
      framing = true;
    } else {
      asm_active_ = true;
      asm_next_   = 1;
      asm_sc_     = sc;
      asm_last_   = last;
      std::memset(asm_h_, 0, sizeof(asm_h_));
      for (int i = 0; i < 8; ++i) {
        asm_h_[i][0][0] = static_cast<int16_t>(tdata[i] & 0xFFFFu);
        asm_h_[i][0][1] = static_cast<int16_t>(tdata[i] >> 16);
      }
    }
  } else if (asm_active_ && column == asm_next_) {
    for (int i = 0; i < 8; ++i) {
      asm_h_[i][column][0] = static_cast<int16_t>(tdata[i] & 0xFFFFu);
      asm_h_[i][column][1] = static_cast<int16_t>(tdata[i] >> 16);
    }
    ++asm_next_;
    if (column == asm_columns_ - 1) {
      asm_active_ = false;
      if (upload_started_) {
        ChanItem item;
        item.columns = asm_columns_;
        item.sc     = asm_sc_;
        item.bank   = upload_bank_;
        item.last   = asm_last_;
        item.params = upload_params_;
        item.ready  = t + 1;
        item.upload = uploads_[upload_bank_];
        std::memcpy(item.h, asm_h_, sizeof(item.h));
        chan_fifo_.push_back(item);
        chan_added_now_ = true;
        if (asm_last_) {
          upload_open_    = false;
          upload_started_ = false;
        }
      } else if (asm_last_) {
        upload_open_ = false;
      }
    }
  } else {
    // Out of order, or past the last column: the partial matrix goes with
    // the beat
    framing = true;
    if (asm_active_) {
      asm_active_ = false;
      if (asm_last_) end_upload(t);
    }
  }
  if (framing) event(t, kFraming);
}

// ============================================================================
// QR decomposition timing
// ============================================================================

void Model::step_qrd(uint32_t t) {
  // Channel-written state of this cycle, sampled by an admission in t + 1
  bool fifo_holds = !chan_fifo_.empty();
  bool busy = false;
  for (const auto& item : chan_fifo_) {
    if (item.beats_out > 0 && before(item.first_beat, t)) busy = true;
  }
  for (const auto& item : qrd_items_) {
    if (before(item.first_beat, t)) busy = true;
  }
  bool wr_busy = wr_busy_any_ && !before(wr_busy_until_, t) &&
                 !before(t, wr_busy_until_ - 3);
  chan_quiet_prev_ = !fifo_holds && !chan_added_now_ && !busy && !wr_busy;

  // Resource counts held at the start of the cycle
  while (!qrd_buffer_release_.empty() &&
         !before(t, qrd_buffer_release_.front())) {
    qrd_buffer_release_.pop_front();
    --qrd_buffers_;
  }
  int buffers_used = qrd_buffers_;
  int order_used   = 0;
  int entries_used = 0;
  for (const auto& item : qrd_items_) {
    if (item.started) {
      ++entries_used;
    } else {
      ++order_used;
    }
  }

  // Result transfer, in order, one per cycle, while the write port is ready
  if (!qrd_items_.empty()) {
    ChanItem& head = qrd_items_.front();
    if (head.started && !before(t, head.offer) && !wr_busy) {
      Write write;
      write.bank   = head.bank;
      write.sc     = head.sc;
      write.last   = head.last;
      write.token  = head.token;
      write.upload = head.upload;
      write.result = head.result;
      write.at     = head.token ? t : t + 4;
      writes_.push_back(write);
      if (!head.token) {
        wr_busy_any_   = true;
        wr_busy_until_ = t + 4;
      }
      if (trace_ >= 2) {
        std::printf("model: cycle %u qrd result sc %d bank %d token %d last %d\n",
                    t, head.sc, head.bank, head.token ? 1 : 0, head.last ? 1 : 0);
      }
      qrd_items_.pop_front();
      if (!qrd_items_.empty() && before(qrd_items_.front().offer, t + 1)) {
        qrd_items_.front().offer = t + 1;
      }
    }
  }

  // Head of the order queue: the oldest entry not started
  for (auto& item : qrd_items_) {
    if (item.started) continue;
    if (!before(item.col3, t)) break;
    if (item.token) {
      if (entries_used < kQrdEntries) {
        item.started = true;
        item.start   = t;
        item.offer   = t + 1;
      }
    } else {
      // Slots hold one width at a time, and a change of width also waits
      // for the feeder to finish the last matrix of the other width
      bool wide = item.columns > 4;
      bool narrow_busy = false;
      bool wide_busy = false;
      for (uint32_t idle_at : qrd_slot_idle_) narrow_busy = narrow_busy || before(t, idle_at);
      for (uint32_t idle_at : qrd_wide_idle_) wide_busy = wide_busy || before(t, idle_at);
      bool free = false;
      int  slot = 0;
      if (wide && t % 4 == 0) {
        slot = static_cast<int>((t % 16) / 4);
        free = !before(t, qrd_wide_idle_[slot]) && !narrow_busy &&
               (!qrd_any_narrow_ || !before(t, qrd_last_narrow_ + kQrdAfterNarrow));
      } else if (!wide && t % 3 == 0) {
        slot = static_cast<int>((t % 15) / 3);
        free = !before(t, qrd_slot_idle_[slot]) && !wide_busy &&
               (!qrd_any_wide_ || !before(t, qrd_last_wide_ + kQrdAfterWide));
      }
      if (free && entries_used < kQrdEntries && !before(t, item.col3 + 5)) {
        item.started = true;
        item.start   = t;
        if (wide) {
          item.offer            = t + kQrdResultDelayWide;
          qrd_wide_idle_[slot]  = t + kQrdSlotBusyWide;
          qrd_any_wide_         = true;
          qrd_last_wide_        = t;
          qrd_buffer_release_.push_back(t + kQrdSlotBusyWide);
        } else {
          item.offer            = t + kQrdResultDelay;
          qrd_slot_idle_[slot]  = t + kQrdSlotBusy;
          qrd_any_narrow_       = true;
          qrd_last_narrow_      = t;
          qrd_buffer_release_.push_back(t + kQrdSlotBusy);
        }
        if (trace_ >= 2) {
          std::printf("model: cycle %u qrd start sc %d (column 3 in %u)\n", t,
                      item.sc, item.col3);
        }
        item.result = qrd_matrix(item.h, item.params.n_antennas,
                                 item.params.n_streams, item.params.mmse_en,
                                 item.params.sigma2, item.params.sigma);
      }
    }
    break;
  }

  // Results leave in order: a later offer never precedes an earlier one
  uint32_t floor_offer = 0;
  bool have_floor = false;
  for (auto& item : qrd_items_) {
    if (!item.started) break;
    if (have_floor && before(item.offer, floor_offer)) item.offer = floor_offer;
    floor_offer = item.offer;
    have_floor = true;
  }

  // Column beats and tokens from the ingress channel FIFO
  if (!chan_fifo_.empty()) {
    ChanItem& head = chan_fifo_.front();
    if (!before(t, head.ready)) {
      if (head.token) {
        if (order_used < kQrdOrder) {
          head.first_beat = t;
          head.col3 = t;
          qrd_items_.push_back(head);
          chan_fifo_.pop_front();
        }
      } else if (head.beats_out == 0) {
        if (buffers_used < kQrdBuffers) {
          head.first_beat = t;
          head.beats_out = 1;
          ++qrd_buffers_;
        }
      } else if (head.beats_out < head.columns - 1) {
        ++head.beats_out;
      } else if (order_used < kQrdOrder) {
        head.beats_out = head.columns;
        head.col3 = t;
        qrd_items_.push_back(head);
        chan_fifo_.pop_front();
      }
    }
  }
}

// ============================================================================
// Channel memory
// ============================================================================

void Model::step_chmem(uint32_t t) {
  while (!writes_.empty() && !before(t, writes_.front().at)) {
    Write write = writes_.front();
    writes_.pop_front();
    int bank = write.bank;

    // The input section rules out a result of an earlier upload of the bank
    if (write.upload != uploads_[bank]) {
      ++stale_writes_;
      char text[120];
      std::snprintf(text, sizeof(text),
                    "cycle %u: %s of an earlier upload written into bank %d",
                    t, write.token ? "end token" : "matrix", bank);
      note_ = text;
    }
    if (!write.token && write.sc < static_cast<int>(valid_[bank].size())) {
      data_[bank][write.sc]  = write.result;
      valid_[bank][write.sc] = true;
    }
    if (trace_ >= 1 && (write.token || write.last)) {
      std::printf("model: cycle %u bank %d complete (%s)\n", t, bank,
                  write.token ? "end token" : "last matrix");
    }
    if (write.token || write.last) {
      complete_[bank] = true;
      if (bank_state_[bank] == kLoading) bank_state_[bank] = kLoaded;
    }
  }

  for (int bank = 0; bank < 2; ++bank) {
    if (bank_state_[bank] == kDraining && count_[bank] == 0) {
      bank_state_[bank] = kFree;
      complete_[bank] = false;
      std::fill(valid_[bank].begin(), valid_[bank].end(), false);
    }
  }

  if (upload_start_now_) {
    int bank = upload_start_bank_;
    bank_state_[bank] = kLoading;
    complete_[bank] = false;
    shape_[bank].n_streams  = upload_params_.n_streams;
    shape_[bank].n_antennas = upload_params_.n_antennas;
    std::fill(valid_[bank].begin(), valid_[bank].end(), false);
  }
  if (flip_now_) {
    int target = 1 - active_;
    if (trace_ >= 1) {
      std::printf("model: cycle %u flip to bank %d (complete %d)\n", t, target,
                  complete_[target] ? 1 : 0);
    }
    if (bank_state_[active_] == kActive) bank_state_[active_] = kDraining;
    bank_state_[target] = kActive;
    active_ = target;
  }

  for (int bank = 0; bank < 2; ++bank) {
    auto it = count_delta_[bank].find(t);
    if (it != count_delta_[bank].end()) {
      count_[bank] += it->second;
      count_delta_[bank].erase(it);
    }
  }
}

// ============================================================================
// Rotation
// ============================================================================

void Model::step_rot(uint32_t t) {
  int  in_use = static_cast<int>(rot_jobs_.size() + rot_out_.size());
  bool spaced = !rot_any_ || !before(t, rot_last_accept_ + 4);

  // Reads in a + 1 see the channel memory of that cycle
  for (auto& job : rot_jobs_) {
    if (job.accept + 1 != t) continue;
    std::memset(job.ytilde, 0, sizeof(job.ytilde));
    if (job.vec.tag.chan_bad) continue;
    int bank = job.vec.tag.bank;
    int sc   = job.vec.tag.vec_idx;
    if (sc >= static_cast<int>(valid_[bank].size()) || !valid_[bank][sc]) {
      job.vec.tag.chan_bad = 1;
      continue;
    }
    rotate(data_[bank][sc], job.vec.y, job.ytilde);
  }

  // Output FIFO written at the end of a + 11
  while (!rot_jobs_.empty() && rot_jobs_.front().accept + 11 == t) {
    RotJob job = rot_jobs_.front();
    rot_jobs_.pop_front();
    job.vec.avail = t + 1;
    rot_out_.push_back(job);
  }

  if (!held_.empty() && !before(t, held_.front().avail) && spaced &&
      in_use < 4) {
    RotJob job;
    job.vec    = held_.front();
    job.accept = t;
    held_.pop_front();
    rot_jobs_.push_back(job);
    rot_any_ = true;
    rot_last_accept_ = t;
  }
}

// ============================================================================
// Scheduler
// ============================================================================

// Low from the cycle after the load to the cycle of the last result beat
bool Model::ctx_free(int index, uint32_t t) const {
  const Context& ctx = contexts_[index];
  if (ctx.busy) return before(t, ctx.t_load + 1);
  return !before(t, ctx.free_from);
}

// Busy context of lowest slot, pairs (0, 1) and (2, 3) first, the lower
// context on equal slots; -1 when none is busy
int Model::oldest_busy(int engine, uint32_t t) const {
  int per = config_.num_contexts;
  auto slot_of = [this, engine, per](int c) {
    return contexts_[engine * per + c].search.problem().tag.slot;
  };
  int winner[2] = {-1, -1};
  for (int g = 0; g < 2; ++g) {
    for (int m = 0; m < 2; ++m) {
      int c = 2 * g + m;
      if (c >= per) continue;
      const Context& ctx = contexts_[engine * per + c];
      if (!ctx.busy || !before(ctx.t_load, t)) continue;
      if (winner[g] < 0 || slot_lower(slot_of(c), slot_of(winner[g]))) {
        winner[g] = c;
      }
    }
  }
  int best = winner[0] >= 0 ? winner[0] : winner[1];
  if (winner[0] >= 0 && winner[1] >= 0 &&
      slot_lower(slot_of(winner[1]), slot_of(winner[0]))) {
    best = winner[1];
  }
  return best;
}

// The oldest busy context of each engine, offered while it searches in
// phase 2 and no stop has reached it
void Model::offer_yields(uint32_t t) {
  int per = config_.num_contexts;
  for (int e = 0; e < config_.num_engines; ++e) {
    yield_ctx_[e] = -1;
    int c = oldest_busy(e, t);
    if (c < 0) continue;
    const Context& ctx = contexts_[e * per + c];
    if (!ctx.search.problem().soft_en || ctx.search.phase() != 2) continue;
    if (ctx.ended || ctx.deadline || ctx.budget) continue;
    yield_ctx_[e] = c;
  }
}

// Head waits for a context: stop the offered context of the lowest engine
// that is in an active pool with budget left and has no pulse yet
bool Model::try_yield(uint32_t t) {
  if (yield_flag_) return false;
  int per = config_.num_contexts;
  for (int e = 0; e < config_.num_engines; ++e) {
    if (yield_ctx_[e] < 0) continue;
    int x = e * per + yield_ctx_[e];
    const PoolContext& pc = pool_contexts_[x];
    const Pool& pool = pools_[pc.pool];
    if (!pc.member || pc.sent || !pool.active || pool.exhausted) continue;
    yield_now_  = x;
    yield_flag_ = true;
    ++yields_;
    if (trace_ >= 2) {
      const Tag& tag = contexts_[x].search.problem().tag;
      std::printf("model: cycle %u yield engine %d ctx %d slot %u sym %u vec %u "
                  "passes %u\n",
                  t, e, yield_ctx_[e], tag.slot, tag.sym_idx, tag.vec_idx,
                  contexts_[x].search.passes());
    }
    return true;
  }
  return false;
}

void Model::step_sched(uint32_t t) {
  yield_now_ = -1;
  int queue_count = static_cast<int>(queue_.size());
  int prep_count  = static_cast<int>(prep_.size());

  // Queue read
  if (queue_count > 0 && prep_count < 4) {
    SchedItem item = queue_.front();
    queue_.pop_front();
    item.read = t;
    prep_.push_back(item);
  }

  // Rotated vector written into the queue
  if (!rot_out_.empty() && !before(t, rot_out_.front().vec.avail) &&
      queue_count < config_.queue_depth) {
    SchedItem item;
    item.tag = rot_out_.front().vec.tag;
    std::memcpy(item.ytilde, rot_out_.front().ytilde, sizeof(item.ytilde));
    item.write = t;
    rot_out_.pop_front();
    queue_.push_back(item);
  }

  // Descriptor and R record of r + 2
  for (auto& item : prep_) {
    if (item.prepared || item.read + 2 != t) continue;
    item.prepared  = true;
    const Desc& desc = applied_[item.tag.desc_slot];
    item.n_streams = desc.n_streams;
    item.t_stop    = item.tag.t_slot - kTail;
    item.t_disp    = item.t_stop - l_leaf(desc.n_streams);
    item.t_kb      = item.t_stop - kKbestLatency;
    item.kbest     = desc.budget_policy == kPolicyKbest;
    int bank = item.tag.bank;
    int sc   = item.tag.vec_idx;
    if (item.tag.chan_bad ||
        sc >= static_cast<int>(valid_[bank].size()) || !valid_[bank][sc]) {
      item.chan_erase = true;
      continue;
    }
    PrepareDesc pd;
    pd.n_streams = desc.n_streams;
    for (int k = 0; k < kStreams; ++k) {
      pd.modulation[k]  = desc.modulation[k];
      pd.clip_metric[k] = desc.clip_metric[k];
    }
    pd.soft_en       = desc.soft_en;
    pd.budget_policy = desc.budget_policy;
    pd.budget_cap    = desc.budget_cap;
    pd.kbest_k       = desc.kbest_k;
    item.load = prepare(pd, data_[bank][sc].rrec, item.ytilde, item.tag);
    uint32_t key = (static_cast<uint32_t>(item.tag.sym_idx) << 16) | item.tag.vec_idx;
    Labels labels;
    std::memcpy(labels.label_i, desc.label_i, sizeof(labels.label_i));
    std::memcpy(labels.label_q, desc.label_q, sizeof(labels.label_q));
    if (keep_reference_) {
      ResultHead head;
      search_unlimited(item.load, &head, labels);
      reference_[key] = hard_bits(desc, head);
    }
    if (kbest_reference_k_ > 0) {
      ResultHead head;
      CtxLoad load = item.load;
      load.kb_k = kbest_reference_k_;
      kbest_search(load, labels, &head);
      kbest_reference_[key] = hard_bits(desc, head);
    }
  }

  // Head decision, then the erasure port, which can send an erasure decided
  // in t at once when the queue is empty
  bool ers_full = ers_queue_.size() >= kErsQueueDepth;
  ErasureEntry decided;
  bool erased = decide_head(t, ers_full, &decided);
  serve_erasures(t, erased ? &decided : nullptr);
}

bool Model::decide_head(uint32_t t, bool ers_full, ErasureEntry* erasure) {
  load_decided_now_ = false;
  if (prep_.empty()) return false;
  SchedItem& head = prep_.front();
  if (!head.prepared || before(t, head.read + 8)) return false;
  int16_t distance = static_cast<int16_t>(head.tag.slot - slot_ptr_);
  bool gate     = distance < config_.rob_depth - config_.rob_slack;
  uint32_t latest = head.kbest ? head.t_kb : head.t_disp;
  bool late      = static_cast<int32_t>(t - latest) >= 0;
  if (head.chan_erase || late) {
    // An entry sent in t still counts against the depth
    if (ers_full) return false;
    erasure->head.tag      = head.tag;
    erasure->head.erasure  = true;
    erasure->head.chan_bad = head.chan_erase;
    erasure->head.late     = !head.chan_erase;
    erasure->decided       = t;
    event(t + 1, head.chan_erase ? kChanNotReady : kLateDispatch);
    erasure_releases_[t + 1].push_back({head.tag.pool_sel, head.tag.sym_idx});
    count_delta_[head.tag.bank][t + 1] -= 1;
    prep_.pop_front();
    yield_flag_ = false;
    return true;
  }

  // A K-best head leaves only in the cycle before its t_kb, with no gate
  if (head.kbest) {
    if (t != head.t_kb - 1) return false;
    int lane = -1;
    for (int i = 0; i < config_.num_lanes && lane < 0; ++i) {
      if (lane_free(i, t)) lane = i;
    }
    if (lane < 0) return false;
    load_lane(lane, head, t + 1);
    count_delta_[head.tag.bank][t + 1] -= 1;
    prep_.pop_front();
    yield_flag_ = false;
    return false;
  }

  if (!gate) return false;
  int chosen = -1;
  for (int index = 0; index < static_cast<int>(contexts_.size()); ++index) {
    if (ctx_free(index, t)) {
      chosen = index;
      break;
    }
  }
  if (chosen < 0) {
    try_yield(t);
    return false;
  }
  if (load_decided_prev_) return false;
  load_pending_     = true;
  load_ctx_         = chosen;
  load_item_        = head;
  load_decided_now_ = true;
  count_delta_[head.tag.bank][t + 1] -= 1;
  prep_.pop_front();
  yield_flag_ = false;
  return false;
}

// The engine step has already freed a port whose beat 3 transferred in t,
// so ers_valid_o of t is an active port or that beat
void Model::serve_erasures(uint32_t t, const ErasureEntry* decided) {
  int  ers = erasure_port();
  bool ers_valid = ports_[ers].active || ers_beat3_now_;
  bool ers_free  = !ports_[ers].active;
  ers_next_ = false;

  // Oldest entry, or with the queue empty the erasure decided in t
  const ErasureEntry* next = ers_queue_.empty() ? decided : &ers_queue_.front();
  bool sent = false;
  if (next != nullptr) {
    int16_t ahead = static_cast<int16_t>(next->head.tag.slot - slot_ptr_);
    bool    open  = ahead < config_.rob_depth - config_.rob_slack;

    // Offered to the LLR unit in t + 1 while the port's result transfers
    if (open && ers_valid) {
      ers_next_      = true;
      ers_next_head_ = next->head;
    }
    if (open && ers_free) {
      sent            = true;
      ers_sent_       = true;
      ers_sent_entry_ = *next;
      ers_ready_      = t + 1;
      if (log_erasures_) {
        ErasureRecord record;
        record.slot     = next->head.tag.slot;
        record.chan_bad = next->head.chan_bad;
        record.decided  = next->decided;
        record.sent     = t;
        erasure_log_.push_back(record);
      }
    }
  }

  // A sent erasure decided in t never enters the queue
  bool sent_decided = sent && next == decided;
  if (sent && !sent_decided) ers_queue_.pop_front();
  if (decided != nullptr && !sent_decided) ers_queue_.push_back(*decided);
}

// ============================================================================
// K-best lanes
// ============================================================================

// Free in cycle d unless loaded in one of the cycles d - 14 to d
bool Model::lane_free(int lane, uint32_t t) const {
  const Lane& state = lanes_[lane];
  return !state.loaded || static_cast<int32_t>(t - state.last_load) > 14;
}

// The search runs at the load, and its result waits for the offer cycle
void Model::load_lane(int lane, const SchedItem& item, uint32_t t_load) {
  Lane& state = lanes_[lane];
  state.loaded    = true;
  state.last_load = t_load;
  const Desc& desc = applied_[item.tag.desc_slot];
  Labels labels;
  std::memcpy(labels.label_i, desc.label_i, sizeof(labels.label_i));
  std::memcpy(labels.label_q, desc.label_q, sizeof(labels.label_q));
  LaneResult result;
  kbest_search(item.load, labels, &result.head);
  result.offer = t_load + kKbestLatency;
  state.results.push_back(result);
  ++kbest_results_;

  // Decision against the unstopped search, where it was kept
  uint32_t key = (static_cast<uint32_t>(item.tag.sym_idx) << 16) | item.tag.vec_idx;
  auto found = reference_.find(key);
  if (found != reference_.end()) {
    ++kbest_checked_;
    if (hard_bits(desc, result.head) != found->second) ++kbest_differ_;
  }
  if (trace_ >= 2) {
    std::printf("model: cycle %u lane %d slot %u sym %u vec %u K %d lambda %llu\n",
                t_load, lane, item.tag.slot, item.tag.sym_idx, item.tag.vec_idx,
                item.load.kb_k, static_cast<unsigned long long>(result.head.lambda_ml));
  }
}

// Hard bits of a result, one per LLR byte, 1 for a negative LLR
std::vector<uint32_t> Model::hard_bits(const Desc& desc, const ResultHead& head) const {
  LlrDesc ld;
  ld.n_streams = desc.n_streams;
  for (int k = 0; k < kStreams; ++k) ld.modulation[k] = desc.modulation[k];
  ld.llr_clip = 1;
  std::memcpy(ld.label_i, desc.label_i, sizeof(ld.label_i));
  std::memcpy(ld.label_q, desc.label_q, sizeof(ld.label_q));
  uint8_t llr[48];
  llr_beat(ld, head, llr);
  std::vector<uint32_t> bits(2, 0);
  for (int b = 0; b < 48; ++b) {
    if (llr[b] & 0x80u) bits[b / 32] |= 1u << (b % 32);
  }
  return bits;
}

// ============================================================================
// Search engines
// ============================================================================

void Model::finish_context(int index, uint32_t t, bool stopped) {
  Context& ctx = contexts_[index];
  ctx.ended = true;
  ctx.t_end = t;
  const Search&  search = ctx.search;
  const CtxLoad& load   = search.problem();
  ResultHead&    head   = ctx.head;
  head = ResultHead();
  head.tag = load.tag;
  for (int k = 0; k < kStreams; ++k) head.perm[k] = load.perm[k];
  if (search.has_leaf()) {
    for (int l = 0; l < load.n_levels; ++l) head.ml_idx[l] = search.best()[l];
  }
  head.lambda_ml     = search.has_leaf() ? search.radius() : PED_MAX;
  if (load.soft_en) {
    for (int m = 0; m < kLevels; ++m) {
      for (int j = 0; j < 6; ++j) head.cbar[m][j] = search.cbar(m, j);
    }
  }
  head.passes        = search.passes();
  head.no_leaf       = !search.has_leaf();
  head.erasure       = head.no_leaf;
  head.deadline_stop = stopped && ctx.deadline;
  head.budget_stop   = stopped && !head.deadline_stop;

  // Search ends by cause and phase
  if (!stopped) {
    ++searches_finished_;
  } else {
    if (head.deadline_stop) ++stops_deadline_;
    if (head.budget_stop) ++stops_budget_;
    if (head.budget_stop && ctx.yielded) ++stops_yield_;
    ++stops_phase_[search.phase() == 2 ? 1 : 0];
  }
  if (trace_ >= 2) {
    std::printf("model: cycle %u ctx %d slot %u sym %u vec %u loaded %u passes %u "
                "leaf %d stop %d deadline %d lambda %llu\n",
                t, index, head.tag.slot, head.tag.sym_idx, head.tag.vec_idx,
                ctx.t_load, head.passes, search.has_leaf() ? 1 : 0,
                stopped ? 1 : 0, ctx.deadline ? 1 : 0,
                static_cast<unsigned long long>(head.lambda_ml));
  }
  if (!stopped) check_ml(ctx);
}

void Model::check_ml(const Context& ctx) {
  const CtxLoad& load = ctx.search.problem();
  int idx[kLevels];
  uint64_t lambda = 0;
  if (!exhaustive_ml(load, 1L << 16, idx, &lambda)) return;
  ++ml_checked_;
  bool same = ctx.search.has_leaf() && lambda == ctx.search.radius();
  for (int l = 0; l < load.n_levels && same; ++l) {
    if (idx[l] != ctx.search.best()[l]) same = false;
  }
  if (same && load.soft_en) {
    uint64_t cbar[kLevels][6];
    exhaustive_cbar(load, ctx.labels, 1L << 16, cbar);
    for (int m = 0; m < kLevels; ++m) {
      for (int j = 0; j < 6; ++j) same = same && cbar[m][j] == ctx.search.cbar(m, j);
    }
  }
  if (same) return;
  ++ml_mismatch_;
  char text[160];
  std::snprintf(text, sizeof(text),
                "search differs from exhaustive ML: sym %u vec %u lambda %llu "
                "vs %llu",
                load.tag.sym_idx, load.tag.vec_idx,
                static_cast<unsigned long long>(ctx.search.radius()),
                static_cast<unsigned long long>(lambda));
  note_ = text;
}

void Model::step_engines(uint32_t t) {
  int engines = config_.num_engines;
  int per     = config_.num_contexts;
  int ers     = erasure_port();

  // Yield offers from the state at the start of t
  offer_yields(t);

  // Idle port owner: busy context of lowest slot
  for (int e = 0; e < engines; ++e) {
    Port& port = ports_[e];
    if (port.active) continue;
    int best = oldest_busy(e, t);
    if (best < 0) continue;

    // An owner still searching holds back every newer result
    Context& ctx = contexts_[e * per + best];
    if (!ctx.ended || !before(ctx.t_end, t)) continue;
    ctx.sending  = true;
    port.active  = true;
    port.context = e * per + best;
    port.beat    = 0;
    port.head    = ctx.head;
    port.offered = t;
  }

  // Lane results at t_L + L_KB; one still waiting on the port delays the
  // next, which the design flags by an assertion
  for (int i = 0; i < config_.num_lanes; ++i) {
    Lane& lane = lanes_[i];
    if (lane.results.empty() || before(t, lane.results.front().offer)) continue;
    Port& port = ports_[engines + i];
    if (port.active) {
      if (lane.results.front().offer == t) {
        ++lane_overruns_;
        note_ = "lane result due while the previous one of its lane waits";
      }
      continue;
    }
    port.active  = true;
    port.context = -1;
    port.beat    = 0;
    port.head    = lane.results.front().head;
    port.offered = t;
    lane.results.pop_front();
  }
  if (!ports_[ers].active && ers_sent_ && !before(t, ers_ready_)) {
    Port& port = ports_[ers];
    port.active  = true;
    port.context = -1;
    port.beat    = 0;
    port.head    = ers_sent_entry_.head;
    port.offered = t;
    ers_sent_    = false;
  }
  for (auto& port : ports_) {
    port.beat0_now = port.active && port.beat == 0;
    port.offer_now = port.head;
  }

  // While an erasure transfers, the erasure waiting behind it is offered
  Port& ers_port = ports_[ers];
  if (ers_port.active && ers_port.beat != 0 && ers_next_) {
    ers_port.beat0_now = true;
    ers_port.offer_now = ers_next_head_;
  }

  // Beats taken by the LLR unit in g + 1 to g + 4
  ers_beat3_now_ = false;
  if (llr_any_grant_ && before(llr_grant_, t) && !before(llr_grant_ + 4, t)) {
    Port& port = ports_[llr_port_];
    int beat = static_cast<int>(t - llr_grant_ - 1);
    port.beat = beat + 1;
    if (beat == 0 && llr_port_ == ers && log_erasures_) {
      for (auto record = erasure_log_.rbegin(); record != erasure_log_.rend(); ++record) {
        if (record->slot == port.head.tag.slot && record->taken == 0) {
          record->taken = t;
          break;
        }
      }
    }
    if (beat == 3) {
      port.active = false;
      if (llr_port_ == ers) {
        ers_beat3_now_ = true;
      } else if (llr_port_ < engines) {
        Context& ctx = contexts_[port.context];
        ctx.busy      = false;
        ctx.sending   = false;
        ctx.ended     = false;
        ctx.free_from = t + 1;
      }
    }
  }

  // Grant among the ports that offered beat 0 in t - 1
  if (!llr_any_grant_ || !before(t, llr_grant_ + 4)) {
    int winner = -1;
    for (int p = 0; p <= ers; ++p) {
      if (!ports_[p].beat0_prev) continue;
      if (winner < 0 ||
          slot_lower(ports_[p].offer_prev.tag.slot, ports_[winner].offer_prev.tag.slot)) {
        winner = p;
      }
    }
    if (winner >= 0) {
      llr_any_grant_ = true;
      llr_grant_     = t;
      llr_port_      = winner;
      LlrResult result;
      result.head   = ports_[winner].offer_prev;
      result.arrive = t + 10;
      llr_out_.push_back(result);
      if (result.head.budget_stop) event(t + 2, kBudget);
      if (result.head.no_leaf) event(t + 2, kNoLeaf);
    }
  }
  for (auto& port : ports_) {
    port.beat0_prev = port.beat0_now;
    port.offer_prev = port.offer_now;
  }

  // Load decided in t - 1, latched at the end of t
  if (load_pending_ && load_decided_now_) {
    load_pending_ = false;
    Context& ctx = contexts_[load_ctx_];
    ctx = Context();
    ctx.busy      = true;
    ctx.t_load    = t;
    ctx.armed     = true;
    ctx.t_stop    = load_item_.t_stop;
    ctx.n_streams = load_item_.n_streams;
    const Desc& desc = applied_[load_item_.tag.desc_slot];
    std::memcpy(ctx.labels.label_i, desc.label_i, sizeof(desc.label_i));
    std::memcpy(ctx.labels.label_q, desc.label_q, sizeof(desc.label_q));
    ctx.search.load(load_item_.load, ctx.labels);
    ++vectors_;
  }

  // Passes in the slot cycles of each context
  for (int index = 0; index < static_cast<int>(contexts_.size()); ++index) {
    Context& ctx = contexts_[index];
    if (!ctx.busy || ctx.ended || ctx.t_load == t) continue;
    if (static_cast<int>(t % 4) != index % per) continue;
    const Search& search = ctx.search;
    bool stop = ctx.deadline || (search.has_leaf() && ctx.budget);
    if (search.has_leaf() && search.problem().cap_en &&
        search.passes() >= search.problem().cap) {
      stop = true;
    }
    if (search.has_node() && !stop) {
      bool had_leaf = search.has_leaf();
      ctx.search.pass();
      ++passes_total_;
      passes_now_.push_back(index);
      if (!had_leaf && search.has_leaf()) first_leaves_[t + 4].push_back(index);
    } else {
      finish_context(index, t, search.has_node());
    }
  }

  // Deadline stops in t_stop while the context holds its vector
  for (int index = 0; index < static_cast<int>(contexts_.size()); ++index) {
    Context& ctx = contexts_[index];
    if (!ctx.armed || ctx.t_stop != t || ctx_free(index, t)) continue;
    event(t, kDeadline);
    ctx.armed = false;
    if (ctx.busy && !ctx.ended) ctx.deadline = true;
  }

  // Budget pulses decided in t - 1, none to a free context
  int pulses = 0;
  for (int index = 0; index < static_cast<int>(contexts_.size()); ++index) {
    if (!budget_pulse_due_[index] || budget_pulse_at_[index] != t) continue;
    budget_pulse_due_[index] = false;
    if (ctx_free(index, t)) continue;
    ++pulses;
    Context& ctx = contexts_[index];
    if (ctx.busy && !ctx.ended) {
      ctx.budget  = true;
      ctx.yielded = ctx.yielded || budget_pulse_yield_[index];
    }
  }
  budget_pulses_ += pulses;
  if (pulses > most_pulses_) most_pulses_ = pulses;

  load_decided_prev_ = load_decided_now_;
}

// ============================================================================
// Budget pools
// ============================================================================

void Model::step_pools(uint32_t t) {
  int count = static_cast<int>(contexts_.size());

  // Pool load of the symbol whose sym_valid is in t
  bool     pool_load[2] = {false, false};
  PoolLoad load;
  while (!pool_loads_.empty() && before(pool_loads_.front().at, t)) {
    pool_loads_.pop_front();
  }
  if (!pool_loads_.empty() && pool_loads_.front().at == t) {
    load = pool_loads_.front();
    pool_loads_.pop_front();
    pool_load[load.pool_sel] = true;
  }

  // Context loads and free contexts of t
  std::vector<bool> loaded(count, false);
  std::vector<bool> freed(count, false);
  for (int x = 0; x < count; ++x) {
    loaded[x] = contexts_[x].busy && contexts_[x].t_load == t;
    freed[x]  = ctx_free(x, t);
  }

  // Charges and releases of t, from the flags of t
  int charges[2]  = {0, 0};
  int releases[2] = {0, 0};
  for (int x : passes_now_) {
    if (pool_contexts_[x].member) ++charges[pool_contexts_[x].pool];
  }
  passes_now_.clear();
  std::vector<bool> leaf(count, false);
  auto leaves = first_leaves_.find(t);
  if (leaves != first_leaves_.end()) {
    for (int x : leaves->second) leaf[x] = true;
    first_leaves_.erase(leaves);
  }
  std::vector<bool> released(count, false);
  for (int x = 0; x < count; ++x) {
    const PoolContext& pc = pool_contexts_[x];
    if (pc.noleaf && (leaf[x] || freed[x])) {
      released[x] = true;
      ++releases[pc.pool];
    }
  }
  auto erasures = erasure_releases_.find(t);
  if (erasures != erasure_releases_.end()) {
    for (const auto& erasure : erasures->second) {
      if (erasure.second == pools_[erasure.first].symbol) ++releases[erasure.first];
    }
    erasure_releases_.erase(erasures);
  }

  // Exhaustion and budget stops, from the registers of t
  bool exhausted[2] = {false, false};
  for (int p = 0; p < 2; ++p) {
    const Pool& pool = pools_[p];
    exhausted[p] = pool.active && !pool.exhausted &&
                   pool.remainder <= pool.reserve && !pool_load[p];
  }
  if (exhausted[0] || exhausted[1]) {
    event(t + 1, kPoolExhausted);
    if (trace_ >= 1) {
      for (int p = 0; p < 2; ++p) {
        if (!exhausted[p]) continue;
        std::printf("model: cycle %u pool %d of symbol %u exhausted, R %lld V %lld\n",
                    t, p, pools_[p].symbol,
                    static_cast<long long>(pools_[p].remainder),
                    static_cast<long long>(pools_[p].reserve));
      }
    }
  }
  std::vector<bool> hit(count, false);
  for (int x = 0; x < count; ++x) {
    const PoolContext& pc = pool_contexts_[x];
    hit[x] = pc.member && pools_[pc.pool].exhausted && !pc.sent;
  }

  // Charges and releases reach R and V at the edge that ends t + 3
  for (int p = 0; p < 2; ++p) {
    PoolUpdate update;
    update.at       = t;
    update.charges  = charges[p];
    update.releases = releases[p];
    pool_updates_[p].push_back(update);
    Pool& pool = pools_[p];
    while (!pool_updates_[p].empty() && pool_updates_[p].front().at + 3 == t) {
      const PoolUpdate& due = pool_updates_[p].front();
      pool.remainder = wrap_remainder(pool.remainder - due.charges);
      pool.reserve  -= 2 * static_cast<int64_t>(pool.streams) * due.releases;
      pool_updates_[p].pop_front();
    }
    if (exhausted[p]) pool.exhausted = true;
  }

  // Pool load, discarding every charge and release not yet applied
  if (pool_load[0] || pool_load[1]) {
    int p = load.pool_sel;
    const Desc& desc = applied_[load.desc_slot];
    Pool& pool = pools_[p];
    pool.active    = desc.budget_policy == 2;
    pool.streams   = desc.n_streams;
    pool.symbol    = load.sym_idx;
    pool.remainder = wrap_remainder(desc.pool_size);
    pool.reserve   = 2 * static_cast<int64_t>(desc.n_streams) * load.n_vec;
    pool.exhausted = false;
    pool_updates_[p].clear();
  }

  // Context flags
  for (int x = 0; x < count; ++x) {
    PoolContext& pc = pool_contexts_[x];
    if (hit[x] || x == yield_now_) {
      pc.sent = true;
      budget_pulse_at_[x]    = t + 1;
      budget_pulse_due_[x]   = true;
      budget_pulse_yield_[x] = x == yield_now_;
    }
    if (loaded[x]) {
      pc.pool   = contexts_[x].search.problem().tag.pool_sel;
      pc.member = true;
      pc.noleaf = true;
      pc.sent   = false;
      continue;
    }
    if (released[x] || freed[x]) pc.noleaf = false;
    if (freed[x]) pc.member = false;
    if (pool_load[pc.pool]) {
      pc.member = false;
      pc.noleaf = false;
    }
  }
}

// ============================================================================
// Reorder buffer
// ============================================================================

void Model::step_reorder(uint32_t t) {
  if (showing_ && tready_now_) showing_ = false;

  // ROB writes land at the end of w + 1
  while (!rob_writes_.empty() && !before(t, rob_writes_.front().first)) {
    const RobEntry& write = rob_writes_.front().second;
    rob_[write.slot % config_.rob_depth] = write;
    rob_writes_.pop_front();
  }

  // Slots closed in t_slot - 4
  for (auto& info : rob_syms_) {
    if (before(t, info.known)) continue;
    while (info.next_close < info.n_vec) {
      uint32_t t_slot = info.t_first + info.next_close * info.cadence;
      if (before(t, t_slot - 4)) break;
      uint16_t slot = static_cast<uint16_t>(info.slot_base + info.next_close);
      RobEntry& entry = rob_[slot % config_.rob_depth];
      EgressBeat beat;
      beat.slot    = slot;
      beat.sym_idx = info.sym_idx;
      beat.vec     = static_cast<uint16_t>(info.next_close);
      beat.t_slot  = t_slot;
      beat.tlast   = info.next_close + 1 == info.n_vec;
      if (entry.valid && entry.slot == slot) {
        std::memcpy(beat.llr, entry.llr, 48);
        beat.erasure = entry.erasure;
        beat.early   = entry.early;
      } else {
        beat.missing = true;
        beat.erasure = true;
      }
      entry.valid = false;
      beat.discarded = info.dropped;
      egress_.push_back(beat);
      ++info.next_close;
    }
  }

  // Slot comes: drop rule, slot pointer
  for (auto& info : rob_syms_) {
    if (before(t, info.known) || info.n_vec == 0) continue;
    uint32_t offset = t - info.t_first;
    if (static_cast<int32_t>(offset) < 0 || offset % info.cadence != 0) continue;
    uint32_t n = offset / info.cadence;
    if (n >= info.n_vec) continue;
    int waiting = 0;
    int oldest  = -1;
    for (const auto& beat : egress_) {
      if (beat.discarded || !before(beat.t_slot, t)) continue;
      if (oldest < 0) oldest = beat.sym_idx;
      ++waiting;
    }
    if (waiting >= config_.rob_slack && oldest >= 0) {
      uint16_t sym = static_cast<uint16_t>(oldest);
      for (auto& beat : egress_) {
        if (beat.sym_idx == sym) beat.discarded = true;
      }
      for (auto& other : rob_syms_) {
        if (other.sym_idx == sym) other.dropped = true;
      }
      any_drop_  = true;
      last_drop_ = t;
      drop_flag_ = true;
      event(t + 1, kDrop);
    }
    slot_ptr_ = static_cast<uint16_t>(info.slot_base + n + 1);
  }
  while (!rob_syms_.empty()) {
    const SymInfo& info = rob_syms_.front();
    uint32_t t_last = info.t_first + (info.n_vec - 1) * info.cadence;
    if (info.next_close < info.n_vec || before(t, t_last)) break;
    rob_syms_.pop_front();
  }

  // LLR beats reaching the unit in w
  while (!llr_out_.empty() && !before(t, llr_out_.front().arrive)) {
    LlrResult result = llr_out_.front();
    llr_out_.pop_front();
    const ResultHead& head = result.head;
    int32_t margin = static_cast<int32_t>(head.tag.t_slot - t);
    if (margin < kRobMargin) {
      event(t + 1, kLateResult);
      continue;
    }
    margins_[t + 1] = static_cast<uint32_t>(margin);
    const Desc& desc = applied_[head.tag.desc_slot];
    LlrDesc ld;
    ld.n_streams  = desc.n_streams;
    ld.soft_en    = desc.soft_en;
    ld.early_keep = desc.early_keep;
    for (int k = 0; k < kStreams; ++k) {
      ld.modulation[k] = desc.modulation[k];
      ld.llr_mult[k]   = desc.llr_mult[k];
    }
    ld.llr_clip = desc.llr_clip;
    std::memcpy(ld.label_i, desc.label_i, sizeof(ld.label_i));
    std::memcpy(ld.label_q, desc.label_q, sizeof(ld.label_q));
    RobEntry entry;
    entry.valid   = true;
    entry.slot    = head.tag.slot;
    entry.erasure = head.erasure || head.no_leaf;
    entry.early   = head.deadline_stop || head.budget_stop;
    llr_beat(ld, head, entry.llr);
    rob_writes_.push_back({t + 1, entry});
  }
}

// ============================================================================
// Egress
// ============================================================================

void Model::show_decision(uint32_t t) {
  if (showing_) return;
  while (!egress_.empty() && egress_.front().discarded) egress_.pop_front();
  if (egress_.empty()) return;
  if (before(t, egress_.front().t_slot)) return;
  if (any_drop_ && before(last_drop_, t) && !before(last_drop_ + 3, t)) return;
  shown_ = egress_.front();
  egress_.pop_front();
  showing_ = true;
  OutBeat out;
  for (int b = 0; b < 48; ++b) {
    out.llr_words[b / 4] |= static_cast<uint32_t>(shown_.llr[b]) << (8 * (b % 4));
  }
  out.tuser = static_cast<uint32_t>(shown_.sym_idx) |
              (static_cast<uint32_t>(shown_.vec & 0x3FF) << 16) |
              (shown_.erasure ? 1u << 26 : 0u) |
              (shown_.missing ? 1u << 27 : 0u) |
              (shown_.early ? 1u << 28 : 0u) | (drop_flag_ ? 1u << 29 : 0u);
  out.tlast  = shown_.tlast ? 1 : 0;
  out.t_show = t;
  drop_flag_ = false;
  expected_.push_back(out);
  event(t, kVectorsOut);
  if (shown_.missing) event(t, kMissing);
}

void Model::out_cycle(uint32_t cycle, int tvalid, int tready) {
  advance(cycle);
  tvalid_now_ = tvalid;
  tready_now_ = tready;
  if ((tvalid != 0) != showing_) {
    char text[120];
    std::snprintf(text, sizeof(text),
                  "m_axis_tvalid %d in cycle %u, model shows %d", tvalid, cycle,
                  showing_ ? 1 : 0);
    note_ = text;
  }
}

// Beats still to be shown: known ones, closed ones and slots not yet closed
int Model::pending() const {
  int count = static_cast<int>(expected_.size());
  for (const auto& beat : egress_) {
    if (!beat.discarded) ++count;
  }
  for (const auto& info : rob_syms_) {
    if (!info.dropped) count += static_cast<int>(info.n_vec - info.next_close);
  }
  return count;
}

bool Model::reference_bits(uint16_t sym_idx, uint16_t vec_idx,
                           uint32_t bits[2]) {
  auto found = reference_.find((static_cast<uint32_t>(sym_idx) << 16) | vec_idx);
  if (found == reference_.end()) return false;
  bits[0] = found->second[0];
  bits[1] = found->second[1];
  reference_.erase(found);
  return true;
}

bool Model::kbest_reference_bits(uint16_t sym_idx, uint16_t vec_idx,
                                 uint32_t bits[2]) {
  auto found = kbest_reference_.find((static_cast<uint32_t>(sym_idx) << 16) | vec_idx);
  if (found == kbest_reference_.end()) return false;
  bits[0] = found->second[0];
  bits[1] = found->second[1];
  kbest_reference_.erase(found);
  return true;
}

bool Model::out_pop(OutBeat* beat) {
  if (expected_.empty()) return false;
  *beat = expected_.front();
  expected_.pop_front();
  return true;
}

}  // namespace sit
