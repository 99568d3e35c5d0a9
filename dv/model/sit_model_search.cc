// ============================================================================
// sit_model_search.cc : prepare, tree search and exhaustive ML
// ============================================================================

#include "sit_model_search.h"

#include <algorithm>
#include <cstring>

namespace sit {

// ============================================================================
// Constants
// ============================================================================

int pair_index(int k, int j) {
  static const int table[4][4] = {
      {-1, 0, 1, 2}, {0, -1, 3, 4}, {1, 3, -1, 5}, {2, 4, 5, -1}};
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
                const int64_t ytilde[4][2], const Tag& tag) {
  CtxLoad load;
  int n_s = std::max(0, std::min(desc.n_streams, 4));
  load.n_levels = 2 * n_s;
  i128 s_k[4] = {};
  for (int k = 0; k < 4; ++k) load.perm[k] = rrec.perm[k];

  for (int k = 0; k < n_s; ++k) {
    int code = desc.modulation[rrec.perm[k] & 3];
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
      int code_j = desc.modulation[rrec.perm[j] & 3];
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
  uint32_t clip_max = 0;
  for (int i = 0; i < n_s; ++i) {
    if (desc.clip_metric[i] > clip_max) clip_max = desc.clip_metric[i];
  }
  load.clip_metric_max = clip_max;
  load.cap_en = (desc.budget_policy == 1 || desc.budget_policy == 2) ? 1 : 0;
  load.cap    = desc.budget_cap;
  load.tag    = tag;
  return load;
}

// ============================================================================
// Tree search
// ============================================================================

namespace {

uint32_t ped_add(uint32_t parent, uint64_t e) {
  uint64_t sum = static_cast<uint64_t>(parent) + e;
  return sum > PED_MAX ? PED_MAX : static_cast<uint32_t>(sum);
}

uint64_t increment(int64_t z, uint32_t g, int s) {
  i128 d  = static_cast<i128>(z) - static_cast<i128>(g) * s;
  i128 sq = (d * d) >> 20;
  return sq > PED_MAX ? PED_MAX : static_cast<uint64_t>(sq);
}

}  // namespace

bool Search::path_less(const int* a, const int* b) const {
  for (int l = 7; l >= 0; --l) {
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
  i128 db = static_cast<i128>(z) - g * (2 * ib - (size - 1));
  bool up = db >= 0;
  Node node = child(parent, level, ib);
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
  sibling->hi = up ? index : node.hi;
  sibling->lo = up ? node.lo : index;
  sibling->last_up = up ? 1 : 0;
  return true;
}

void Search::load(const CtxLoad& load) {
  load_   = load;
  leaf_   = false;
  radius_ = PED_MAX;
  passes_ = 0;
  std::memset(best_, 0, sizeof(best_));
  for (auto& entry : buffer_) entry.valid = false;
  forward_ = Node();
  forward_.valid = true;
  forward_.level = load.n_levels;
  forward_.ped   = 0;
  for (int l = 0; l < 8; ++l) {
    forward_.own_vec.z[l] = load.resid[l];
    forward_.own_vec.c[l] = load.center[l];
  }
}

bool Search::has_node() const {
  if (forward_.valid) return true;
  for (const auto& entry : buffer_) {
    if (entry.valid) return true;
  }
  return false;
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
    for (int l = 0; l < 8; ++l) {
      if (buffer_[l].valid) {
        lowest = l;
        break;
      }
    }
    if (lowest < 0) return;
    x = buffer_[lowest];
    from_buffer = true;
  }
  int l = x.level - 1;
  uint32_t lambda = radius_;
  bool written[8] = {};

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
    if (accept) {
      leaf_   = true;
      radius_ = leaf->ped;
      std::memcpy(best_, leaf->path, sizeof(best_));
    }
  }
  uint32_t lambda_new = radius_;

  // Next sibling of a buffered node
  if (from_buffer) {
    Node sibling;
    bool has = next_sibling(x, &sibling);
    if (has && sibling.ped <= lambda_new) {
      buffer_[x.level] = sibling;
    } else {
      buffer_[x.level].valid = false;
    }
    written[x.level] = true;
  }

  if (l == 0) {
    if (has_second && second_child.ped <= lambda_new) {
      buffer_[0] = second_child;
    } else {
      buffer_[0].valid = false;
    }
    written[0] = true;
  } else if (l > 0) {
    if (best_child.ped <= lambda) forward_ = best_child;
    if (has_second && best_child.ped <= lambda && second_child.ped <= lambda) {
      buffer_[l] = second_child;
    } else {
      buffer_[l].valid = false;
    }
    written[l] = true;
  }

  // Prune
  for (int m = 0; m < 8; ++m) {
    if (!written[m] && buffer_[m].valid && buffer_[m].ped > lambda_new) {
      buffer_[m].valid = false;
    }
  }
}

uint32_t search_unlimited(const CtxLoad& load, ResultHead* head) {
  Search search;
  search.load(load);
  while (search.has_node()) search.pass();
  if (head != nullptr) {
    head->tag = load.tag;
    for (int k = 0; k < 4; ++k) head->perm[k] = load.perm[k];
    for (int l = 0; l < 8; ++l) {
      head->ml_idx[l] = search.has_leaf() ? search.best()[l] : 0;
    }
    head->lambda_ml = search.radius();
    head->passes    = search.passes();
    head->no_leaf   = !search.has_leaf();
    head->erasure   = head->no_leaf;
  }
  return search.passes();
}

// ============================================================================
// Exhaustive ML
// ============================================================================

namespace {

struct Exhaustive {
  const CtxLoad* load;
  int path[8];
  int best[8];
  uint32_t best_ped;
  bool found;

  void descend(int level, uint32_t ped, const int64_t* z) {
    if (level < 0) {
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
      uint32_t next = ped_add(ped, increment(z[level], load->g[k], s));
      int64_t child[8];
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

}  // namespace

bool exhaustive_ml(const CtxLoad& load, long max_leaves, int* ml_idx,
                   uint32_t* lambda) {
  long leaves = 1;
  for (int l = 0; l < load.n_levels; ++l) {
    leaves <<= load.pam_bits[l];
    if (leaves > max_leaves) return false;
  }
  Exhaustive run;
  run.load = &load;
  std::memset(run.path, 0, sizeof(run.path));
  std::memset(run.best, 0, sizeof(run.best));
  run.best_ped = PED_MAX;
  run.found = false;
  run.descend(load.n_levels - 1, 0, load.resid);
  for (int l = 0; l < 8; ++l) ml_idx[l] = run.best[l];
  *lambda = run.best_ped;
  return true;
}

}  // namespace sit
