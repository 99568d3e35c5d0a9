// ============================================================================
// sit_model_kbest.cc : K-best search of the lanes
// ============================================================================

#include <algorithm>
#include <cstring>

#include "sit_model_search.h"

namespace sit {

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

int lattice_point(const CtxLoad& load, int level, int index) {
  return 2 * index - ((1 << load.pam_bits[level]) - 1);
}

// Update coefficients u (residual) and v (center) of level m for the point
// of a higher-stream level j, as in the engine's update table
void coefficients(const CtxLoad& load, int m, int j, int64_t* u, int64_t* v) {
  int p = pair_index(m / 2, j / 2);
  bool j_odd = (j & 1) != 0;
  bool m_odd = (m & 1) != 0;
  if (j_odd && m_odd) {
    *u = load.a[p][0];
    *v = load.a_norm[p][0];
  } else if (j_odd) {
    *u = load.a[p][1];
    *v = load.a_norm[p][1];
  } else if (m_odd) {
    *u = -load.a[p][1];
    *v = -load.a_norm[p][1];
  } else {
    *u = load.a[p][0];
    *v = load.a_norm[p][0];
  }
}

struct Node {
  uint64_t ped = 0;
  int      path[kLevels] = {};
};

struct Child {
  int      index = 0;
  uint64_t ped   = 0;
};

// Children of a survivor at level l in Schnorr-Euchner order
std::vector<Child> children(const CtxLoad& load, const Node& parent, int l) {
  int k = l / 2;
  i128 z_sum = load.resid[l];
  i128 c_sum = load.center[l];
  for (int j = l + 1; j < load.n_levels; ++j) {
    if (j / 2 <= k) continue;
    int64_t u = 0;
    int64_t v = 0;
    coefficients(load, l, j, &u, &v);
    int s = lattice_point(load, j, parent.path[j]);
    z_sum -= static_cast<i128>(u) * s;
    c_sum -= static_cast<i128>(v) * s;
  }
  int64_t z = sat_signed(z_sum, 28);
  int64_t c = sat_signed(c_sum, 20);

  // Start, one-step correction and direction
  int  size = 1 << load.pam_bits[l];
  i128 g    = load.g[k];
  int  i0   = 0;
  if (size > 1) {
    int64_t start = floor_shift(c, 11) + size / 2;
    i0 = static_cast<int>(std::max<int64_t>(0, std::min<int64_t>(start, size - 1)));
  }
  i128 d0 = static_cast<i128>(z) - g * (2 * i0 - (size - 1));
  int ib = i0;
  if (d0 > g && i0 < size - 1) {
    ib = i0 + 1;
  } else if (d0 < -g && i0 > 0) {
    ib = i0 - 1;
  }
  bool up = static_cast<i128>(z) - g * (2 * ib - (size - 1)) >= 0;

  // Enumerator state: the next point prefers the side opposite to the last
  std::vector<Child> out;
  int  hi = ib;
  int  lo = ib;
  bool last_up = !up;
  int  index = ib;
  while (true) {
    Child child;
    child.index = index;
    child.ped   = ped_add(parent.ped,
                          increment(z, load.g[k], 2 * index - (size - 1)));
    out.push_back(child);
    if (hi < size - 1 && (!last_up || lo == 0)) {
      index = ++hi;
      last_up = true;
    } else if (lo > 0) {
      index = --lo;
      last_up = false;
    } else {
      break;
    }
  }
  return out;
}

// Index vector order, level 15 most significant
bool path_less(const int* a, const int* b) {
  for (int l = kLevels - 1; l >= 0; --l) {
    if (a[l] != b[l]) return a[l] < b[l];
  }
  return false;
}

}  // namespace

// ============================================================================
// Frontier merge
// ============================================================================

std::vector<KbestPick> kbest_merge(const std::vector<std::vector<uint64_t>>& peds,
                                   int k) {
  std::vector<KbestPick> picks;
  std::vector<int> next(peds.size(), 0);
  for (int turn = 0; turn < kKbestTurns; ++turn) {
    if (turn >= k) continue;
    int chosen = -1;
    for (size_t parent = 0; parent < peds.size(); ++parent) {
      if (next[parent] >= static_cast<int>(peds[parent].size())) continue;
      // Strictly smaller only, so equal PEDs go to the lower parent rank
      if (chosen < 0 || peds[parent][next[parent]] < peds[chosen][next[chosen]]) {
        chosen = static_cast<int>(parent);
      }
    }
    if (chosen < 0) continue;
    KbestPick pick;
    pick.parent = chosen;
    pick.child  = next[chosen]++;
    picks.push_back(pick);
  }
  return picks;
}

// ============================================================================
// Search
// ============================================================================

void kbest_search(const CtxLoad& load, const Labels& labels, ResultHead* head,
                  std::vector<KbestLeaf>* leaves) {
  int k = std::max(1, std::min(load.kb_k, kKbestTurns));
  std::vector<Node> survivors(1);

  // Levels from the top, survivors kept in rank order
  for (int l = load.n_levels - 1; l >= 0; --l) {
    std::vector<std::vector<Child>> sets;
    std::vector<std::vector<uint64_t>> peds;
    for (const Node& parent : survivors) {
      sets.push_back(children(load, parent, l));
      peds.emplace_back();
      for (const Child& child : sets.back()) peds.back().push_back(child.ped);
    }
    std::vector<Node> level;
    for (const KbestPick& pick : kbest_merge(peds, k)) {
      Node node = survivors[pick.parent];
      node.ped = sets[pick.parent][pick.child].ped;
      node.path[l] = sets[pick.parent][pick.child].index;
      level.push_back(node);
    }
    survivors.swap(level);
  }

  // ML leaf: smallest PED, then smallest index vector
  const Node* best = &survivors.front();
  for (const Node& leaf : survivors) {
    if (leaf.ped < best->ped ||
        (leaf.ped == best->ped && path_less(leaf.path, best->path))) {
      best = &leaf;
    }
  }
  if (leaves != nullptr) {
    leaves->clear();
    for (const Node& leaf : survivors) {
      KbestLeaf kept;
      std::memcpy(kept.path, leaf.path, sizeof(kept.path));
      kept.ped = leaf.ped;
      leaves->push_back(kept);
    }
  }

  *head = ResultHead();
  head->tag = load.tag;
  for (int s = 0; s < kStreams; ++s) head->perm[s] = load.perm[s];
  for (int l = 0; l < load.n_levels; ++l) head->ml_idx[l] = best->path[l];
  head->lambda_ml = best->ped;
  if (!load.soft_en) return;

  // Counter-hypothesis metrics over the list, clamped at lambda + clip_k
  auto label = [&](int m, int index) {
    const uint32_t* table = (m & 1) ? labels.label_i : labels.label_q;
    return point_label(table, load.pam_bits[m], index);
  };
  for (int m = 0; m < kLevels; ++m) {
    for (int j = 0; j < 6; ++j) {
      head->cbar[m][j] = PED_MAX;
      if (m >= load.n_levels || j >= load.pam_bits[m]) continue;
      uint32_t ml_bit = (label(m, best->path[m]) >> j) & 1u;
      uint64_t lowest = PED_MAX;
      for (const Node& leaf : survivors) {
        if (((label(m, leaf.path[m]) >> j) & 1u) != ml_bit) {
          lowest = std::min(lowest, leaf.ped);
        }
      }
      head->cbar[m][j] = std::min(lowest, ped_add(best->ped, load.clip_metric[m / 2]));
    }
  }
}

// ============================================================================
// Result beats
// ============================================================================

void cbar_beat(const ResultHead& head, int n_levels, bool soft, int beat,
               uint64_t entries[12]) {
  for (int e = 0; e < 12; ++e) entries[e] = 0;
  if (!soft) return;
  if (n_levels <= 8) {
    for (int b = 0; b < 6; ++b) {
      entries[b]     = head.cbar[2 * beat + 1][b];
      entries[6 + b] = head.cbar[2 * beat][b];
    }
    return;
  }
  for (int h = 0; h < 2; ++h) {
    int k = 2 * beat + h;
    for (int b = 0; b < 3; ++b) {
      entries[6 * h + b]     = head.cbar[2 * k + 1][b];
      entries[6 * h + 3 + b] = head.cbar[2 * k][b];
    }
  }
}

}  // namespace sit
