// ============================================================================
// sit_model_core.h : Situla-SD reference model internals
// ============================================================================

#ifndef SIT_MODEL_CORE_H
#define SIT_MODEL_CORE_H

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "sit_model_arith.h"
#include "sit_model_search.h"

namespace sit {

// ============================================================================
// Configuration
// ============================================================================

struct Config {
  int num_engines     = 16;
  int num_contexts    = 4;
  int num_subcarriers = 1024;
  int queue_depth     = 1024;
  int rob_depth       = 256;
  int rob_slack       = 16;
  int chan_fifo       = 2;
  int data_fifo       = 8;   // DATA_FIFO_VECTORS, 8 in both configurations
  int num_lanes       = 1;
};

// ============================================================================
// Counters, by register index
// ============================================================================

enum Counter {
  kFraming = 0,
  kBank = 1,
  kChanNotReady = 2,
  kHold = 3,
  kSymbols = 4,
  kVectorsIn = 5,
  kLateDispatch = 6,
  kDeadline = 7,
  kBudget = 8,
  kNoLeaf = 9,
  kLateResult = 10,
  kMissing = 11,
  kDrop = 12,
  kVectorsOut = 13,
  kMinMargin = 14,
  kPoolExhausted = 15
};

// ============================================================================
// Records
// ============================================================================

struct OutBeat {
  uint32_t llr_words[12] = {};
  uint32_t tuser         = 0;
  int      tlast         = 0;
  uint32_t t_show        = 0;
};

struct Desc {
  int      n_streams      = 0;
  int      n_antennas     = 0;
  int      modulation[kStreams] = {};
  uint32_t sigma2[kStreams]     = {};
  int      mmse_en        = 0;
  int      soft_en        = 0;
  int      early_keep     = 0;
  uint32_t llr_scale      = 0;
  uint32_t llr_clip       = 0;
  uint32_t label_i[21]    = {};
  uint32_t label_q[21]    = {};
  int      budget_policy  = 0;
  int      kbest_k        = 0;
  uint32_t budget_cap     = 0;
  uint32_t pool_size      = 0;
  uint32_t latency_d      = 0;
  uint32_t cadence_c      = 0;
  uint32_t n_vec          = 0;
  uint16_t apply_idx      = 0;
  int      new_channel    = 0;
  uint32_t sigma[kStreams]       = {};
  uint32_t llr_mult[kStreams]    = {};
  uint64_t clip_metric[kStreams] = {};
};

struct QrdParams {
  int      n_streams  = 0;
  int      n_antennas = 0;
  int      mmse_en    = 0;
  uint32_t sigma2[kStreams] = {};
  uint32_t sigma[kStreams]  = {};
};

// Stream and antenna counts a bank was decomposed with
struct Shape {
  int n_streams  = 0;
  int n_antennas = 0;
};

struct Window {
  uint32_t t_last    = 0;
  uint32_t cadence   = 0;
  bool     in_flight = false;
  bool     kbest     = false;
  uint32_t lead      = 0;   // X of the K-best order rule
};

// Channel item in the ingress FIFO and the QRD order queue
struct ChanItem {
  bool      token     = false;
  int       sc        = 0;
  int       bank      = 0;
  bool      last      = false;
  int32_t   h[8][kStreams][2] = {};
  QrdParams params;
  uint32_t  ready     = 0;   // first cycle offered to the QRD
  uint32_t  upload    = 0;   // upload number of its bank, for the stale check
  int       columns   = 4;   // column beats of the matrix
  int       beats_out = 0;   // column beats accepted by the QRD
  uint32_t  first_beat = 0;  // cycle of the first accepted beat
  uint32_t  col3      = 0;   // cycle the last column beat was accepted
  bool      started   = false;
  uint32_t  start     = 0;
  bool      has_entry = false;
  uint32_t  offer     = 0;   // first cycle the result may be offered
  bool      released  = false;
  QrdResult result;
};

struct Vector {
  int32_t  y[8][2] = {};
  Tag      tag;
  uint32_t avail   = 0;
};

struct RotJob {
  Vector   vec;
  uint32_t accept = 0;
  bool     done   = false;
  int64_t  ytilde[kStreams][2] = {};
};

struct SchedItem {
  Tag      tag;
  int64_t  ytilde[kStreams][2] = {};
  uint32_t write  = 0;
  uint32_t read   = 0;
  bool     prepared = false;
  bool     chan_erase = false;
  uint32_t t_stop = 0;
  uint32_t t_disp = 0;
  uint32_t t_kb   = 0;
  bool     kbest  = false;
  CtxLoad  load;
  int      n_streams = 1;
};

struct Context {
  bool       busy       = false;  // between load and the cycle after beat 3
  bool       ended      = false;
  bool       sending    = false;
  uint32_t   t_load     = 0;
  uint32_t   t_end      = 0;
  uint32_t   free_from  = 0;
  bool       deadline   = false;
  bool       budget     = false;
  bool       yielded    = false;
  bool       armed      = false;
  uint32_t   t_stop     = 0;
  int        n_streams  = 1;
  Search     search;
  Labels     labels;
  ResultHead head;
};

struct Port {
  bool       active  = false;   // a result is offered
  int        context = -1;      // -1 for a lane or the erasure port
  int        beat    = 0;
  ResultHead head;
  uint32_t   offered = 0;       // cycle beat 0 was first offered
  bool       beat0_now  = false;
  bool       beat0_prev = false;
  ResultHead offer_now;         // head of the result offered as beat 0
  ResultHead offer_prev;
};

struct LaneResult {
  ResultHead head;
  uint32_t   offer = 0;         // t_L + L_KB
};

struct Lane {
  bool     loaded    = false;
  uint32_t last_load = 0;
  std::deque<LaneResult> results;
};

// Erasure decided at the head, waiting in the erasure queue
struct ErasureEntry {
  ResultHead head;
  uint32_t   decided = 0;
};

// Erasure result that left the erasure queue
struct ErasureRecord {
  uint16_t slot     = 0;
  bool     chan_bad = false;
  uint32_t decided  = 0;
  uint32_t sent     = 0;
  uint32_t taken    = 0;   // beat 0 transferred, 0 until then
};

// Commit between its setup cycle and its last check or derivation
struct Commit {
  int      phase       = 0;   // 0 none, 1 first check, 2 second check, 3 derivation
  uint32_t setup       = 0;
  uint32_t strb        = 0;
  uint16_t apply       = 0;
  int      new_channel = 0;
  int      predicted   = 0;   // code foreseen in the setup cycle
  int      first       = -1;  // code of the check in s + 1, -1 until made
  int      second      = -1;  // code of the check in s + 2, -1 until made
};

struct LlrResult {
  ResultHead head;
  uint32_t   arrive = 0;        // cycle the beat reaches the reorder unit
};

struct RobEntry {
  bool     valid = false;
  uint16_t slot  = 0;
  uint8_t  llr[48] = {};
  bool     erasure = false;
  bool     early   = false;
};

struct SymInfo {
  uint16_t sym_idx   = 0;
  uint16_t slot_base = 0;
  uint32_t n_vec     = 0;
  uint32_t t_first   = 0;
  uint32_t cadence   = 0;
  int      desc_slot = 0;
  int      bank      = 0;
  int      pool_sel  = 0;
  int      chan_bad  = 0;
  uint32_t t0        = 0;
  uint32_t known     = 0;   // cycle of sym_valid
  uint32_t next_close = 0;  // vector index of the next close
  bool     dropped   = false;
};

struct EgressBeat {
  uint16_t slot     = 0;
  uint16_t sym_idx  = 0;
  uint16_t vec      = 0;
  uint32_t t_slot   = 0;
  uint8_t  llr[48]  = {};
  bool     erasure  = false;
  bool     missing  = false;
  bool     early    = false;
  bool     tlast    = false;
  bool     discarded = false;
};

// Budget pool registers of the dispatch unit
struct Pool {
  bool     active    = false;
  int      streams   = 0;
  uint16_t symbol    = 0;
  int64_t  remainder = 0;
  int64_t  reserve   = 0;
  bool     exhausted = false;
};

struct PoolContext {
  int  pool   = 0;
  bool member = false;
  bool noleaf = false;
  bool sent   = false;
};

struct PoolUpdate {
  uint32_t at       = 0;   // cycle of the charges and releases
  int      charges  = 0;
  int      releases = 0;
};

struct PoolLoad {
  uint32_t at        = 0;  // cycle of sym_valid
  int      pool_sel  = 0;
  int      desc_slot = 0;
  uint16_t sym_idx   = 0;
  uint32_t n_vec     = 0;
};

// ============================================================================
// Model
// ============================================================================

class Model {
 public:
  void init(const Config& config);
  void reset();
  void set_lanes(int lanes);

  int  apb_write(uint32_t cycle, uint32_t addr, uint32_t data, uint32_t strb);
  int  apb_read(uint32_t cycle, uint32_t addr, uint32_t* data);
  int  apb_response(uint32_t cycle, int* slverr);
  void in_beat(uint32_t cycle, const uint32_t* tdata, uint32_t tuser);
  int  admit_cycle_ok(uint32_t cycle, uint32_t tuser);
  int  data_ready(uint32_t cycle);
  void out_cycle(uint32_t cycle, int tvalid, int tready);
  bool out_pop(OutBeat* beat);
  int  pending() const;
  bool reference_bits(uint16_t sym_idx, uint16_t vec_idx, uint32_t bits[2]);
  bool kbest_reference_bits(uint16_t sym_idx, uint16_t vec_idx, uint32_t bits[2]);

  uint32_t counter(int index) const;
  std::string limits() const;

  int  vectors_      = 0;
  int  ml_checked_   = 0;
  int  ml_mismatch_  = 0;
  long passes_total_ = 0;
  int  assumed_      = 0;
  int  trace_        = 0;
  bool keep_reference_ = false;
  int  stale_writes_   = 0;
  long budget_pulses_  = 0;
  int  most_pulses_    = 0;
  int  searches_finished_ = 0;
  int  stops_deadline_    = 0;
  int  stops_budget_      = 0;
  int  stops_phase_[2]    = {0, 0};
  long yields_            = 0;
  int  stops_yield_       = 0;
  int  kbest_results_     = 0;
  int  kbest_checked_     = 0;
  int  kbest_differ_      = 0;
  int  lane_overruns_     = 0;
  int  kbest_reference_k_ = 0;
  bool log_erasures_      = false;
  std::vector<ErasureRecord> erasure_log_;
  std::string note_;

 private:
  // Time
  void advance(uint32_t cycle);
  void begin_cycle();
  void end_cycle();
  void event(uint32_t cycle, int index);
  void assume(const std::string& what);

  // Units
  Desc desc_from_shadow(uint16_t apply_idx, int new_channel) const;
  int  commit_check(uint32_t strb, uint16_t apply_idx, bool pending,
                    uint16_t symbol) const;
  bool admission_rules(uint32_t t, bool* discard_only,
                       const char** failed) const;
  bool pending_applies() const;
  void data_beat(uint32_t t, const uint32_t* tdata, uint32_t tuser);
  void chan_beat(uint32_t t, const uint32_t* tdata, uint32_t tuser);
  void end_upload(uint32_t t);
  void step_qrd(uint32_t t);
  void step_chmem(uint32_t t);
  void step_rot(uint32_t t);
  void step_sched(uint32_t t);
  bool decide_head(uint32_t t, bool ers_full, ErasureEntry* erasure);
  void serve_erasures(uint32_t t, const ErasureEntry* decided);
  void step_engines(uint32_t t);
  void step_pools(uint32_t t);
  void step_llr(uint32_t t);
  void step_reorder(uint32_t t);
  void show_decision(uint32_t t);
  bool ctx_free(int index, uint32_t t) const;
  int  oldest_busy(int engine, uint32_t t) const;
  void offer_yields(uint32_t t);
  bool try_yield(uint32_t t);
  void finish_context(int index, uint32_t t, bool stopped);
  void check_ml(const Context& ctx);
  bool lane_free(int lane, uint32_t t) const;
  void load_lane(int lane, const SchedItem& item, uint32_t t_load);
  std::vector<uint32_t> hard_bits(const Desc& desc, const ResultHead& head) const;
  int  erasure_port() const { return config_.num_engines + config_.num_lanes; }
  uint32_t kbest_cadence_min() const {
    return (16u + config_.num_lanes - 1) / static_cast<uint32_t>(config_.num_lanes);
  }

  Config   config_;
  uint32_t now_ = 0;

  // Registers
  std::map<uint32_t, uint32_t> shadow_;
  bool     pending_ = false;
  Desc     pending_desc_;
  Commit   commit_;
  Desc     commit_desc_;
  bool     commit_hold_ = false;   // rule descriptor ready fails in the next cycle
  bool     apb_commit_ = false;    // the last access was a commit
  int      apb_error_ = 0;         // pslverr of the last other access
  Desc     applied_[2];
  bool     applied_any_ = false;
  int      last_slot_ = 0;
  int      commit_code_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  QrdParams qrd_params_;
  uint32_t counters_[16] = {};
  bool     clear_armed_ = false;
  uint32_t clear_cycle_ = 0;
  std::map<uint32_t, std::vector<int>> events_;
  std::map<uint32_t, uint32_t> margins_;
  std::vector<std::pair<uint32_t, uint32_t>> writes_now_;
  uint32_t irq_clear_now_ = 0;

  // Ingress
  bool     sym_open_ = false;
  uint32_t sym_n_ = 0;
  uint32_t sym_m_ = 0;
  SymInfo  cur_info_;
  uint16_t cur_sym_ = 0;
  uint16_t next_base_ = 0;
  int      pool_next_ = 0;
  int      desc_ptr_ = 1;       // slot of the current applied descriptor
  bool     admit_now_ = false;
  bool     apply_now_ = false;
  bool     flip_now_ = false;
  int      apply_slot_now_ = 0;
  bool     pending_hist_[3] = {};  // pending_o in t-2, t-1, t
  uint32_t last_admit_ = 0;
  bool     any_admit_ = false;
  Window   win_[2];             // [0] symbol k-1, [1] symbol k-2
  bool     chan_quiet_prev_ = true;
  bool     chan_added_now_ = false;
  std::deque<Vector> held_;     // stages and data FIFO

  // Uploads
  bool      upload_open_ = false;
  bool      upload_started_ = false;
  int       upload_bank_ = 0;
  QrdParams upload_params_;
  bool      asm_active_ = false;
  int       asm_next_ = 0;
  int       asm_sc_ = 0;
  bool      asm_last_ = false;
  int       asm_columns_ = 4;
  int32_t   asm_h_[8][kStreams][2] = {};
  std::deque<ChanItem> chan_fifo_;
  bool      upload_start_now_ = false;
  int       upload_start_bank_ = 0;

  // QRD
  std::deque<ChanItem> qrd_items_;
  int       qrd_buffers_ = 0;
  std::deque<uint32_t> qrd_buffer_release_;
  uint32_t  qrd_slot_idle_[5] = {};
  uint32_t  qrd_wide_idle_[4] = {};
  bool      qrd_any_narrow_ = false;
  bool      qrd_any_wide_ = false;
  uint32_t  qrd_last_narrow_ = 0;
  uint32_t  qrd_last_wide_ = 0;
  uint32_t  qrd_last_transfer_ = 0;
  bool      qrd_any_transfer_ = false;

  // Channel memory
  int       bank_state_[2] = {0, 0};
  bool      complete_[2] = {false, false};
  int       active_ = 1;
  int       count_[2] = {0, 0};
  uint32_t  uploads_[2] = {0, 0};
  Shape     shape_[2];
  std::vector<std::vector<bool>> valid_;
  std::vector<std::vector<QrdResult>> data_;
  struct Write {
    uint32_t at;
    int bank;
    int sc;
    bool last;
    bool token;
    uint32_t upload;
    QrdResult result;
  };
  std::deque<Write> writes_;
  uint32_t wr_busy_until_ = 0;
  bool     wr_busy_any_ = false;
  std::map<uint32_t, int> count_delta_[2];

  // Rotation
  std::deque<RotJob> rot_jobs_;
  std::deque<RotJob> rot_out_;
  uint32_t rot_last_accept_ = 0;
  bool     rot_any_ = false;

  // Scheduler
  std::deque<SchedItem> queue_;
  std::deque<SchedItem> prep_;
  bool     load_decided_prev_ = false;
  bool     load_decided_now_ = false;
  int      load_ctx_ = -1;
  SchedItem load_item_;
  bool     load_pending_ = false;
  std::deque<ErasureEntry> ers_queue_;
  bool     ers_sent_ = false;     // left the queue, beat 0 shown from ers_ready_
  ErasureEntry ers_sent_entry_;
  uint32_t ers_ready_ = 0;
  bool     ers_beat3_now_ = false;
  bool     ers_next_ = false;     // erasure waiting behind the port's result
  ResultHead ers_next_head_;

  // Engines, then the K-best lanes
  std::vector<Context> contexts_;
  std::vector<Port>    ports_;
  std::vector<Lane>    lanes_;
  std::map<uint32_t, std::vector<uint32_t>> kbest_reference_;

  // Budget pools
  Pool     pools_[2];
  std::vector<PoolContext> pool_contexts_;
  std::deque<PoolUpdate> pool_updates_[2];
  std::deque<PoolLoad> pool_loads_;
  std::vector<int> passes_now_;
  std::map<uint32_t, std::vector<int>> first_leaves_;
  std::map<uint32_t, std::vector<std::pair<int, uint16_t>>> erasure_releases_;
  std::vector<uint32_t> budget_pulse_at_;
  std::vector<bool> budget_pulse_due_;
  std::vector<bool> budget_pulse_yield_;

  // Yield stops
  std::vector<int> yield_ctx_;     // per engine, its offered context or -1
  bool     yield_flag_ = false;    // Y
  int      yield_now_  = -1;       // context yielded in this cycle
  std::map<uint32_t, std::vector<uint32_t>> reference_;

  // LLR
  bool     llr_any_grant_ = false;
  uint32_t llr_grant_ = 0;
  int      llr_port_ = -1;
  ResultHead llr_head_;
  std::deque<LlrResult> llr_out_;

  // Reorder and egress
  std::vector<RobEntry> rob_;
  std::deque<std::pair<uint32_t, RobEntry>> rob_writes_;
  std::deque<SymInfo> rob_syms_;
  uint16_t slot_ptr_ = 0;
  std::deque<EgressBeat> egress_;
  bool     showing_ = false;
  EgressBeat shown_;
  uint32_t last_drop_ = 0;
  bool     any_drop_ = false;
  bool     drop_flag_ = false;
  int      tready_now_ = 1;
  int      tvalid_now_ = 0;
  std::deque<OutBeat> expected_;
};

}  // namespace sit

#endif
