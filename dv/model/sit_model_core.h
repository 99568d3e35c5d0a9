// ============================================================================
// sit_model_core.h : Situla-SD reference model internals
// ============================================================================

#ifndef SIT_MODEL_CORE_H
#define SIT_MODEL_CORE_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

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
};

// ============================================================================
// Expected output beat
// ============================================================================

struct OutBeat {
  uint32_t llr_words[12] = {};
  uint32_t tuser         = 0;
  int      tlast         = 0;
  uint32_t t_show        = 0;
};

// ============================================================================
// Model
// ============================================================================

class Model {
 public:
  void init(const Config& config);
  void reset();

  int  apb_write(uint32_t cycle, uint32_t addr, uint32_t data, uint32_t strb);
  int  apb_read(uint32_t cycle, uint32_t addr, uint32_t* data);
  void in_beat(uint32_t cycle, const uint32_t* tdata, uint32_t tuser);
  int  admit_cycle_ok(uint32_t cycle, uint32_t tuser);
  void out_cycle(uint32_t cycle, int tvalid, int tready);
  bool out_pop(OutBeat* beat);
  int  pending() const { return static_cast<int>(expected_.size()); }

  int vectors_      = 0;
  int ml_checked_   = 0;
  int ml_mismatch_  = 0;
  long passes_total_ = 0;
  int assumed_      = 0;
  std::string note_;
  int trace_ = 0;

  uint32_t counter(int index) const;

 private:
  void advance(uint32_t cycle);

  Config config_;
  uint32_t now_ = 0;
  std::deque<OutBeat> expected_;
  std::vector<uint32_t> counters_;
};

}  // namespace sit

#endif
