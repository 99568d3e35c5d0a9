// ============================================================================
// sit_model_core.cc : Situla-SD reference model, top-level behaviour
// ============================================================================

#include "sit_model_core.h"

namespace sit {

void Model::init(const Config& config) {
  config_ = config;
  reset();
}

void Model::reset() {
  now_ = 0;
  expected_.clear();
  counters_.assign(15, 0);
  counters_[14] = 0xffffffffu;
  vectors_ = ml_checked_ = ml_mismatch_ = assumed_ = 0;
  passes_total_ = 0;
  note_.clear();
}

void Model::advance(uint32_t cycle) {
  while (static_cast<int32_t>(cycle - now_) > 0) {
    ++now_;
  }
}

int Model::apb_write(uint32_t cycle, uint32_t, uint32_t, uint32_t) {
  advance(cycle);
  return 0;
}

int Model::apb_read(uint32_t cycle, uint32_t, uint32_t* data) {
  advance(cycle);
  *data = 0;
  return 0;
}

void Model::in_beat(uint32_t cycle, const uint32_t*, uint32_t) {
  advance(cycle);
}

int Model::admit_cycle_ok(uint32_t cycle, uint32_t) {
  advance(cycle);
  return 1;
}

void Model::out_cycle(uint32_t cycle, int, int) { advance(cycle); }

bool Model::out_pop(OutBeat* beat) {
  if (expected_.empty()) return false;
  *beat = expected_.front();
  expected_.pop_front();
  return true;
}

uint32_t Model::counter(int index) const {
  if (index < 0 || index >= static_cast<int>(counters_.size())) return 0;
  return counters_[index];
}

}  // namespace sit
