// ============================================================================
// sit_model_search.cc : prepare, tree search and exhaustive ML
// ============================================================================

#include "sit_model_search.h"

#include <algorithm>
#include <cstring>
#include <vector>

namespace sit {

// ============================================================================
// Constants
// ============================================================================

int pair_index(int k, int j) {
  if (k > j) std::swap(k, j);
  if (k == j) return -1;
  if (j >= kNarrowStreams) return j * (j - 1) / 2 + k;
  static const int table[3][4] = {{-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}};
  return table[k][j];
}

int pam_bits_i(int code) {
  switch (code) {
    case 0:
    case 1: return 1;
    case 2: return 2;
    case 3: return 3;
    case 4: return 4;
    case 5: return 5;
    default: return 6;
  }
}

int pam_bits_q(int code) { return code == 0 ? 0 : pam_bits_i(code); }

uint32_t k_mod(int code) {
  static const uint32_t table[8] = {65536, 46341, 20724, 10112,
                                    5026,  2510,  1254,  1254};
  return table[code & 7];
}

uint32_t inv_k_mod(int code) {
  static const uint32_t table[8] = {1024,  1448,  3238,  6636,
                                    13351, 26742, 53503, 53503};
  return table[code & 7];
}

// ============================================================================
// Prepare
// ============================================================================

CtxLoad prepare(const PrepareDesc& desc, const RRecord& rrec,
                const int64_t ytilde[kStreams][2], const Tag& tag) {
  CtxLoad load;
  int n_s = std::max(0, std::min(desc.n_streams, kStreams));
  load.n_levels = 2 * n_s;
  i128 s_k[kStreams] = {};
  for (int k = 0; k < kStreams; ++k) load.perm[k] = rrec.perm[k];

  for (int k = 0; k < n_s; ++k) {
    int code = desc.modulation[rrec.perm[k] & 7];
    load.g[k] = static_cast<uint32_t>(
        sat_unsigned(rnd(static_cast<i128>(rrec.r_diag[k]) * k_mod(code), 14),
                     22));
    s_k[k] = static_cast<i128>(rrec.inv_r[k]) * inv_k_mod(code);
    load.pam_bits[2 * k + 1] = pam_bits_i(code);
    load.pam_bits[2 * k]     = pam_bits_q(code);
    load.resid[2 * k + 1]    = ytilde[k][0];
    load.resid[2 * k]        = ytilde[k][1];
  }

  for (int k = 0; k < n_s; ++k) {
    for (int j = k + 1; j < n_s; ++j) {
      int p = pair_index(k, j);
      int code_j = desc.modulation[rrec.perm[j] & 7];
      for (int c = 0; c < 2; ++c) {
        load.a[p][c] = sat_signed(
            rnd(static_cast<i128>(rrec.r_off[p][c]) * k_mod(code_j), 14), 24);
        load.a_norm[p][c] =
            sat_signed(rnd(static_cast<i128>(load.a[p][c]) * s_k[k], 28), 24);
      }
    }
  }

  for (int l = 0; l < 2 * n_s; ++l) {
    load.center[l] =
        sat_signed(rnd(static_cast<i128>(load.resid[l]) * s_k[l / 2], 28), 20);
  }

  load.soft_en = desc.soft_en;
  for (int k = 0; k < n_s; ++k) {
    load.clip_metric[k] = desc.clip_metric[rrec.perm[k] & 7];
  }
  load.cap_en = (desc.budget_policy == 1 || desc.budget_policy == 2) ? 1 : 0;
  load.cap    = desc.budget_cap;
  load.kb_k   = desc.kbest_k;
  load.tag    = tag;
  return load;
}

// ============================================================================
// Tree search
// ============================================================================

namespace {

uint64_t ped_add(uint64_t parent, uint64_t e) {
  uint64_t sum = parent + e;
  return sum > PED_MAX ? PED_MAX : sum;
}

uint64_t increment(int64_t z, uint32_t g, int s) {
  i128 d  = static_cast<i128>(z) - static_cast<i128>(g) * s;
  i128 sq = (d * d) >> 12;
  return sq > static_cast<i128>(PED_MAX) ? PED_MAX : static_cast<uint64_t>(sq);
}

const int kLabelOffset[7] = {0, 0, 2, 10, 34, 98, 258};

}  // namespace

uint32_t point_label(const uint32_t* table, int bits, int index) {
  if (bits <= 0) return 0;
  return static_cast<uint32_t>(
      get_bits(table, kLabelOffset[bits] + bits * index, bits));
}

uint32_t Search::label(int level, int index) const {
  const uint32_t* table = (level & 1) ? labels_.label_i : labels_.label_q;
  return point_label(table, load_.pam_bits[level], index);
}

bool Search::bit_exists(int level, int bit) const {
  return level < load_.n_levels && bit < load_.pam_bits[level];
}

bool Search::path_less(const int* a, const int* b) const {
  for (int l = kLevels - 1; l >= 0; --l) {
    if (a[l] != b[l]) return a[l] < b[l];
  }
  return false;
}

// Child at the given level and point index; own vector updated
Search::Node Search::child(const Node& parent, int level, int index) const {
  Node node;
  node.valid      = true;
  node.level      = level;
  int size        = 1 << load_.pam_bits[level];
  int s           = 2 * index - (size - 1);
  int k           = level / 2;
  node.parent_ped = parent.ped;
  node.ped        = ped_add(parent.ped,
                            increment(parent.own_vec.z[level], load_.g[k], s));
  std::memcpy(node.path, parent.path, sizeof(node.path));
  node.path[level] = index;
  node.parent_vec  = parent.own_vec;
  node.own_vec     = parent.own_vec;
  for (int m = 0; m < 2 * k; ++m) {
    int p = pair_index(m / 2, k);
    int64_t u;
    int64_t v;
    bool j_odd = (level & 1) != 0;
    bool m_odd = (m & 1) != 0;
    if (j_odd && m_odd) {
      u = load_.a[p][0];
      v = load_.a_norm[p][0];
    } else if (j_odd) {
      u = load_.a[p][1];
      v = load_.a_norm[p][1];
    } else if (m_odd) {
      u = -load_.a[p][1];
      v = -load_.a_norm[p][1];
    } else {
      u = load_.a[p][0];
      v = load_.a_norm[p][0];
    }
    node.own_vec.z[m] =
        sat_signed(static_cast<i128>(node.own_vec.z[m]) - static_cast<i128>(u) * s, 28);
    node.own_vec.c[m] =
        sat_signed(static_cast<i128>(node.own_vec.c[m]) - static_cast<i128>(v) * s, 20);
  }
  return node;
}

// Best child in Schnorr-Euchner order
Search::Node Search::first_child(const Node& parent, int level) const {
  int size  = 1 << load_.pam_bits[level];
  int k     = level / 2;
  int64_t z = parent.own_vec.z[level];
  int64_t c = parent.own_vec.c[level];
  i128 g    = load_.g[k];
  int i0 = 0;
  if (size > 1) {
    int64_t start = floor_shift(c, 11) + size / 2;
    if (start < 0) start = 0;
    if (start > size - 1) start = size - 1;
    i0 = static_cast<int>(start);
  }
  i128 d0 = static_cast<i128>(z) - g * (2 * i0 - (size - 1));
  int ib = i0;
  if (d0 > g && i0 < size - 1) {
    ib = i0 + 1;
  } else if (d0 < -g && i0 > 0) {
    ib = i0 - 1;
  }
  int sb = 2 * ib - (size - 1);
  i128 db = static_cast<i128>(z) - g * sb;
  bool up = db >= 0;
  bool ordered = g == 0 ||
                 ((ib == size - 1 || static_cast<i128>(z) - g * (sb + 1) <= 0) &&
                  (ib == 0 || static_cast<i128>(z) - g * (sb - 1) >= 0));
  Node node = child(parent, level, ib);
  node.ordered = ordered;
  node.hi = ib;
  node.lo = ib;
  node.last_up = up ? 0 : 1;
  return node;
}

// Next point after a node from its enumerator state
bool Search::next_sibling(const Node& node, Node* sibling) const {
  int size = 1 << load_.pam_bits[node.level];
  bool prefer_up = node.last_up == 0;
  int index;
  bool up;
  if (node.hi < size - 1 && (prefer_up || node.lo == 0)) {
    index = node.hi + 1;
    up = true;
  } else if (node.lo > 0) {
    index = node.lo - 1;
    up = false;
  } else {
    return false;
  }
  Node parent;
  parent.ped     = node.parent_ped;
  parent.own_vec = node.parent_vec;
  std::memcpy(parent.path, node.path, sizeof(parent.path));
  *sibling = child(parent, node.level, index);
  sibling->ordered = node.ordered;
  sibling->hi = up ? index : node.hi;
  sibling->lo = up ? node.lo : index;
  sibling->last_up = up ? 1 : 0;
  return true;
}

// Root node, formed from the load for the first pass and for phase 2
Search::Node Search::root() const {
  Node node;
  node.valid = true;
  node.level = load_.n_levels;
  node.ped   = 0;
  for (int l = 0; l < kLevels; ++l) {
    node.own_vec.z[l] = load_.resid[l];
    node.own_vec.c[l] = load_.center[l];
  }
  return node;
}

void Search::load(const CtxLoad& load, const Labels& labels) {
  load_   = load;
  labels_ = labels;
  leaf_   = false;
  radius_ = PED_MAX;
  passes_ = 0;
  bound_  = PED_MAX;
  phase_  = 1;
  round_  = Round();
  std::memset(best_, 0, sizeof(best_));
  std::memset(ml_label_, 0, sizeof(ml_label_));
  for (auto& level : cbar_) {
    for (auto& metric : level) metric = PED_MAX;
  }
  for (auto& entry : buffer_) entry.valid = false;
  forward_ = root();
}

// A soft search in phase 1 always has the root of phase 2 left
bool Search::has_node() const {
  if (forward_.valid) return true;
  for (const auto& entry : buffer_) {
    if (entry.valid) return true;
  }
  return load_.soft_en != 0 && phase_ == 1;
}

void Search::pass() {
  if (passes_ < 0xffffffu) ++passes_;
  Node x;
  bool from_buffer = false;
  if (forward_.valid) {
    x = forward_;
    forward_.valid = false;
  } else {
    int lowest = -1;
    for (int l = 0; l < kLevels; ++l) {
      if (buffer_[l].valid) {
        lowest = l;
        break;
      }
    }
    if (lowest >= 0) {
      x = buffer_[lowest];
      from_buffer = true;
    } else if (load_.soft_en != 0 && phase_ == 1) {
      phase_ = 2;
      x = root();
    } else {
      return;
    }
  }
  int l = x.level - 1;
  bool soft = load_.soft_en != 0;
  bool soft_bound = soft && phase_ == 2;
  uint64_t lambda = radius_;
  uint64_t beta = soft_bound ? bound_ : lambda;
  bool written[kLevels] = {};

  // Children of X
  Node best_child;
  Node second_child;
  bool has_second = false;
  if (l >= 0) {
    best_child = first_child(x, l);
    has_second = next_sibling(best_child, &second_child);
  }

  // Leaf rule
  const Node* leaf = nullptr;
  if (l == 0) leaf = &best_child;
  if (l == -1) leaf = &x;
  if (leaf != nullptr) {
    bool accept = !leaf_ || leaf->ped < lambda ||
                  (leaf->ped == lambda && path_less(leaf->path, best_));
    if (soft) soft_leaf(*leaf, accept, lambda);
    if (accept) {
      leaf_   = true;
      radius_ = leaf->ped;
      std::memcpy(best_, leaf->path, sizeof(best_));
      for (int m = 0; m < kLevels; ++m) ml_label_[m] = label(m, best_[m]);
    }
  }
  uint64_t beta_new = soft_bound ? bound_ : radius_;

  // Next sibling of a buffered node
  if (from_buffer) {
    Node sibling;
    bool has = next_sibling(x, &sibling);
    if (has && key(sibling) <= beta_new) {
      buffer_[x.level] = sibling;
    } else {
      buffer_[x.level].valid = false;
    }
    written[x.level] = true;
  }

  // Second child; unordered children are judged by the parent PED
  uint64_t second_key = best_child.ordered ? second_child.ped : x.ped;
  if (l == 0) {
    if (has_second && second_key <= beta_new) {
      buffer_[0] = second_child;
    } else {
      buffer_[0].valid = false;
    }
    written[0] = true;
  } else if (l > 0) {
    if (best_child.ped <= beta) forward_ = best_child;
    if (has_second && second_key <= beta &&
        (!best_child.ordered || best_child.ped <= beta)) {
      buffer_[l] = second_child;
    } else {
      buffer_[l].valid = false;
    }
    written[l] = true;
  }

  // Radius prune of hard mode and phase 1
  if (!soft_bound) {
    for (int m = 0; m < kLevels; ++m) {
      if (!written[m] && buffer_[m].valid && key(buffer_[m]) > radius_) {
        buffer_[m].valid = false;
      }
    }
  }
  if (!soft) return;

  // The round of the previous leaf event lands at the edge of this pass's
  // writes, so entries written now are not pruned by it.
  if (round_.pending) {
    bound_ = round_.bound;
    for (int m = 0; m < kLevels; ++m) {
      if (!written[m] && buffer_[m].valid && key(buffer_[m]) > round_.theta[m]) {
        buffer_[m].valid = false;
      }
    }
    round_.pending = false;
  }
  if (leaf != nullptr) start_round();
}

// ============================================================================
// Soft mode
// ============================================================================

void Search::soft_leaf(const Node& leaf, bool accept, uint64_t lambda) {
  for (int m = 0; m < kLevels; ++m) {
    uint32_t differ = label(m, leaf.path[m]) ^ ml_label_[m];
    for (int j = 0; j < 6; ++j) {
      if (!bit_exists(m, j) || !((differ >> j) & 1u)) continue;
      if (accept) {
        cbar_[m][j] = lambda;
      } else {
        cbar_[m][j] = std::min(cbar_[m][j], leaf.ped);
      }
    }
  }
  if (!accept) return;
  for (int m = 0; m < kLevels; ++m) {
    uint64_t clamp = ped_add(leaf.ped, load_.clip_metric[m / 2]);
    for (int j = 0; j < 6; ++j) {
      if (bit_exists(m, j)) cbar_[m][j] = std::min(cbar_[m][j], clamp);
    }
  }
}

// Bound and entry thresholds from the state after this pass
void Search::start_round() {
  uint64_t level_max[kLevels] = {};
  uint64_t bound = radius_;
  for (int m = 0; m < kLevels; ++m) {
    for (int j = 0; j < 6; ++j) {
      if (bit_exists(m, j)) level_max[m] = std::max(level_max[m], cbar_[m][j]);
    }
    bound = std::max(bound, level_max[m]);
  }
  round_.pending = true;
  round_.bound   = bound;
  for (int level = 0; level < kLevels; ++level) {
    const Node& entry = buffer_[level];
    uint64_t theta = radius_;
    if (entry.valid) {
      for (int m = 0; m < kLevels; ++m) {
        if (m <= level) {
          theta = std::max(theta, level_max[m]);
          continue;
        }
        uint32_t differ = label(m, entry.path[m]) ^ ml_label_[m];
        for (int j = 0; j < 6; ++j) {
          if (bit_exists(m, j) && ((differ >> j) & 1u)) {
            theta = std::max(theta, cbar_[m][j]);
          }
        }
      }
    }
    round_.theta[level] = theta;
  }
}

uint32_t search_unlimited(const CtxLoad& load, ResultHead* head,
                          const Labels& labels) {
  Search search;
  search.load(load, labels);
  while (search.has_node()) search.pass();
  if (head != nullptr) {
    head->tag = load.tag;
    for (int k = 0; k < kStreams; ++k) head->perm[k] = load.perm[k];
    for (int l = 0; l < kLevels; ++l) {
      head->ml_idx[l] = search.has_leaf() ? search.best()[l] : 0;
    }
    head->lambda_ml = search.radius();
    head->passes    = search.passes();
    head->no_leaf   = !search.has_leaf();
    head->erasure   = head->no_leaf;
    for (int m = 0; m < kLevels; ++m) {
      for (int j = 0; j < 6; ++j) {
        head->cbar[m][j] = load.soft_en ? search.cbar(m, j) : 0;
      }
    }
  }
  return search.passes();
}

// ============================================================================
// Exhaustive ML
// ============================================================================

namespace {

struct Leaf {
  int      path[kLevels];
  uint64_t ped;
};

struct Exhaustive {
  const CtxLoad* load;
  int path[kLevels];
  int best[kLevels];
  uint64_t best_ped;
  bool found;
  std::vector<Leaf>* leaves = nullptr;

  void descend(int level, uint64_t ped, const int64_t* z) {
    if (level < 0) {
      if (leaves != nullptr) {
        Leaf leaf;
        std::memcpy(leaf.path, path, sizeof(leaf.path));
        leaf.ped = ped;
        leaves->push_back(leaf);
      }
      // Index order from the top level makes the first minimum the smallest
      if (!found || ped < best_ped) {
        found = true;
        best_ped = ped;
        std::memcpy(best, path, sizeof(best));
      }
      return;
    }
    int size = 1 << load->pam_bits[level];
    int k = level / 2;
    for (int index = 0; index < size; ++index) {
      int s = 2 * index - (size - 1);
      uint64_t next = ped_add(ped, increment(z[level], load->g[k], s));
      int64_t child[kLevels];
      std::memcpy(child, z, sizeof(child));
      for (int m = 0; m < 2 * k; ++m) {
        int p = pair_index(m / 2, k);
        int64_t u;
        bool j_odd = (level & 1) != 0;
        bool m_odd = (m & 1) != 0;
        if (j_odd && m_odd) {
          u = load->a[p][0];
        } else if (j_odd) {
          u = load->a[p][1];
        } else if (m_odd) {
          u = -load->a[p][1];
        } else {
          u = load->a[p][0];
        }
        child[m] = sat_signed(static_cast<i128>(child[m]) - static_cast<i128>(u) * s, 28);
      }
      path[level] = index;
      descend(level - 1, next, child);
    }
    path[level] = 0;
  }
};

// Every leaf of the tree, each kept in leaves if given. False when the tree
// has more than max_leaves leaves.
bool walk_tree(const CtxLoad& load, long max_leaves, std::vector<Leaf>* leaves,
               Exhaustive* run) {
  long count = 1;
  for (int l = 0; l < load.n_levels; ++l) {
    count <<= load.pam_bits[l];
    if (count > max_leaves) return false;
  }
  run->load = &load;
  run->leaves = leaves;
  std::memset(run->path, 0, sizeof(run->path));
  std::memset(run->best, 0, sizeof(run->best));
  run->best_ped = PED_MAX;
  run->found = false;
  run->descend(load.n_levels - 1, 0, load.resid);
  return true;
}

}  // namespace

bool exhaustive_ml(const CtxLoad& load, long max_leaves, int* ml_idx,
                   uint64_t* lambda) {
  Exhaustive run;
  if (!walk_tree(load, max_leaves, nullptr, &run)) return false;
  for (int l = 0; l < kLevels; ++l) ml_idx[l] = run.best[l];
  *lambda = run.best_ped;
  return true;
}

bool exhaustive_cbar(const CtxLoad& load, const Labels& labels,
                     long max_leaves, uint64_t cbar[kLevels][6]) {
  std::vector<Leaf> leaves;
  Exhaustive run;
  if (!walk_tree(load, max_leaves, &leaves, &run)) return false;

  auto label = [&](int m, int index) {
    const uint32_t* table = (m & 1) ? labels.label_i : labels.label_q;
    return point_label(table, load.pam_bits[m], index);
  };
  for (int m = 0; m < kLevels; ++m) {
    for (int j = 0; j < 6; ++j) {
      cbar[m][j] = PED_MAX;
      if (m >= load.n_levels || j >= load.pam_bits[m]) continue;
      uint32_t ml_bit = (label(m, run.best[m]) >> j) & 1u;
      uint64_t lowest = PED_MAX;
      for (const Leaf& leaf : leaves) {
        if (((label(m, leaf.path[m]) >> j) & 1u) != ml_bit) {
          lowest = std::min(lowest, leaf.ped);
        }
      }
      uint64_t clamp = run.best_ped + load.clip_metric[m / 2];
      cbar[m][j] = std::min(lowest, std::min(clamp, PED_MAX));
    }
  }
  return true;
}

}  // namespace sit
