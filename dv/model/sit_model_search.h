// ============================================================================
// sit_model_search.h : prepare, tree search and exhaustive ML of the model
// ============================================================================

#ifndef SIT_MODEL_SEARCH_H
#define SIT_MODEL_SEARCH_H

#include <cstdint>
#include <vector>

#include "sit_model_fixed.h"

namespace sit {

// ============================================================================
// Sizes
// ============================================================================

constexpr int kStreams = 8;
constexpr int kLevels  = 16;
constexpr int kOffDiag = 28;
constexpr int kNarrowStreams = 4;

// ============================================================================
// Records
// ============================================================================

struct Tag {
  uint16_t slot      = 0;
  uint16_t sym_idx   = 0;
  uint16_t vec_idx   = 0;
  int      desc_slot = 0;
  int      bank      = 0;
  int      pool_sel  = 0;
  int      chan_bad  = 0;
  uint32_t t_slot    = 0;
};

struct RRecord {
  uint32_t r_diag[kStreams]     = {};
  uint32_t inv_r[kStreams]      = {};
  int32_t  r_off[kOffDiag][2]   = {};
  int      perm[kStreams]       = {0, 1, 2, 3, 4, 5, 6, 7};
};

struct CtxLoad {
  int      n_levels              = 0;
  int      pam_bits[kLevels]     = {};
  uint32_t g[kStreams]           = {};
  int64_t  a[kOffDiag][2]        = {};
  int64_t  a_norm[kOffDiag][2]   = {};
  int64_t  center[kLevels]       = {};
  int64_t  resid[kLevels]        = {};
  int      soft_en               = 0;
  uint64_t clip_metric[kStreams] = {};
  uint32_t cap                   = 0;
  int      cap_en                = 0;
  int      kb_k                  = 0;
  int      perm[kStreams]        = {0, 1, 2, 3, 4, 5, 6, 7};
  Tag      tag;
};

struct ResultHead {
  Tag      tag;
  int      perm[kStreams] = {0, 1, 2, 3, 4, 5, 6, 7};
  int      ml_idx[kLevels] = {};
  uint64_t lambda_ml     = 0;
  uint32_t passes        = 0;
  bool     erasure       = false;
  bool     no_leaf       = false;
  bool     chan_bad      = false;
  bool     late          = false;
  bool     deadline_stop = false;
  bool     budget_stop   = false;
  uint64_t cbar[kLevels][6] = {};   // [level][bit], zero in hard mode
};

// Label tables of one applied descriptor
struct Labels {
  uint32_t label_i[21] = {};
  uint32_t label_q[21] = {};
};

// Label of point index of a p-bit axis, zero for p = 0
uint32_t point_label(const uint32_t* table, int bits, int index);

// Descriptor fields the prepare step reads
struct PrepareDesc {
  int      n_streams             = 1;
  int      modulation[kStreams]  = {};
  int      soft_en               = 0;
  int      budget_policy         = 0;
  uint32_t budget_cap            = 0;
  int      kbest_k               = 0;
  uint64_t clip_metric[kStreams] = {};
};

// Off-diagonal entry of sorted streams (k, j), k < j: the six pairs of
// four streams first, then column by column from j = 4
int pair_index(int k, int j);

// Package constants per modulation code
int      pam_bits_i(int code);
int      pam_bits_q(int code);
uint32_t k_mod(int code);
uint32_t inv_k_mod(int code);

// ============================================================================
// Prepare
// ============================================================================

CtxLoad prepare(const PrepareDesc& desc, const RRecord& rrec,
                const int64_t ytilde[kStreams][2], const Tag& tag);

// ============================================================================
// Tree search, one context
// ============================================================================

class Search {
 public:
  void load(const CtxLoad& load, const Labels& labels = Labels());
  bool has_node() const;
  void pass();

  bool     has_leaf() const { return leaf_; }
  uint64_t radius() const { return radius_; }
  uint32_t passes() const { return passes_; }
  const int* best() const { return best_; }
  const CtxLoad& problem() const { return load_; }
  uint64_t cbar(int level, int bit) const { return cbar_[level][bit]; }
  uint64_t bound() const { return bound_; }
  int      phase() const { return phase_; }

 private:
  struct Vec {
    int64_t z[kLevels];
    int64_t c[kLevels];
  };
  struct Node {
    bool     valid = false;
    bool     ordered = true;
    int      level = 0;
    uint64_t ped   = 0;
    uint64_t parent_ped = 0;
    int      path[kLevels] = {};
    Vec      parent_vec{};
    Vec      own_vec{};
    int      hi = 0;
    int      lo = 0;
    int      last_up = 0;
  };

  // Threshold round of a soft leaf event, applied with the next pass
  struct Round {
    bool     pending = false;
    uint64_t bound   = PED_MAX;
    uint64_t theta[kLevels] = {};
  };

  Node root() const;
  Node child(const Node& parent, int level, int index) const;
  Node first_child(const Node& parent, int level) const;
  bool next_sibling(const Node& node, Node* sibling) const;
  bool path_less(const int* a, const int* b) const;
  static uint64_t key(const Node& node) {
    return node.ordered ? node.ped : node.parent_ped;
  }
  uint32_t label(int level, int index) const;
  bool bit_exists(int level, int bit) const;
  void soft_leaf(const Node& leaf, bool accept, uint64_t lambda);
  void start_round();

  CtxLoad  load_;
  Labels   labels_;
  bool     leaf_   = false;
  uint64_t radius_ = PED_MAX;
  uint32_t passes_ = 0;
  int      best_[kLevels] = {};
  uint32_t ml_label_[kLevels] = {};
  uint64_t cbar_[kLevels][6] = {};
  uint64_t bound_ = PED_MAX;
  int      phase_  = 1;
  Round    round_;
  Node     forward_;
  Node     buffer_[kLevels];
};

// Run a search without any stop; returns the pass count
uint32_t search_unlimited(const CtxLoad& load, ResultHead* head,
                          const Labels& labels = Labels());

// Exhaustive search under the same fixed-point metric. Returns false when
// the tree has more than max_leaves leaves.
bool exhaustive_ml(const CtxLoad& load, long max_leaves, int* ml_idx,
                   uint64_t* lambda);

// Exhaustive counter-hypothesis metrics of the ML leaf, clamped at
// lambda + clip_k of each stream; PED_MAX for bits that do not exist.
// Returns false when the tree has more than max_leaves leaves.
bool exhaustive_cbar(const CtxLoad& load, const Labels& labels,
                     long max_leaves, uint64_t cbar[kLevels][6]);

// ============================================================================
// K-best search
// ============================================================================

constexpr int      kKbestTurns   = 16;
constexpr uint32_t kKbestLatency = 1344;

// Survivor of one frontier turn: rank of its parent and its place in the
// parent's Schnorr-Euchner order
struct KbestPick {
  int parent = 0;
  int child  = 0;
};

// Survivors of one level in rank order, chosen in 16 turns from the child
// PEDs of every parent (parents in rank order, children in enumeration order)
std::vector<KbestPick> kbest_merge(const std::vector<std::vector<uint64_t>>& peds,
                                   int k);

struct KbestLeaf {
  int      path[kLevels] = {};
  uint64_t ped           = 0;
};

// K-best search with K = load.kb_k; the head is the lane's result, and
// leaves gets the list of level 0 in rank order if given
void kbest_search(const CtxLoad& load, const Labels& labels, ResultHead* head,
                  std::vector<KbestLeaf>* leaves = nullptr);

// Twelve cbar entries of result beat 0 to 3 in the layout of the engine and
// the lane for a tree of n_levels levels, zero in hard mode
void cbar_beat(const ResultHead& head, int n_levels, bool soft, int beat,
               uint64_t entries[12]);

}  // namespace sit

#endif
