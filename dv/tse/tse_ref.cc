// ============================================================================
// tse_ref.cc : Tree search reference, load generator, exhaustive checks
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "svdpi.h"

namespace {

// ============================================================================
// Formats
// ============================================================================

constexpr int      kLevels     = 16;
constexpr int      kStreams    = 8;
constexpr int      kPairs      = 28;
constexpr int      kLabelBits  = 6;
constexpr int      kNarrowLevels  = 8;
constexpr int      kNarrowStreams = 4;
constexpr int      kNarrowPairs   = 6;
constexpr int      kWideBits      = 3;
constexpr int      kPermW      = 3;
constexpr int      kKbestKWidth = 5;
constexpr int      kTableBits  = 642;
constexpr int      kZWidth     = 28;
constexpr int      kCWidth     = 20;
constexpr int      kGWidth     = 22;
constexpr int      kAWidth     = 24;
constexpr int      kPedW       = 40;
constexpr int      kPassW      = 24;
constexpr int      kBeats      = 4;
constexpr int      kBeatBits   = 12;
constexpr uint64_t kPedMax     = (uint64_t(1) << kPedW) - 1;
constexpr uint64_t kSmallTree  = 4096;
constexpr uint64_t kWideTree   = 8192;
constexpr uint64_t kTinyTree   = 1024;
constexpr uint64_t kEightTree  = 65536;
constexpr int64_t  kDeepPasses  = 2000;
constexpr int64_t  kEightPasses = 6000;

enum Mode {
  kModeSmall    = 0,
  kModeMixed    = 1,
  kModeTinyG    = 2,
  kModeTies     = 3,
  kModeExtreme  = 4,
  kModeSingular = 5,
  kModeCenters  = 6,
  kModeWide     = 7,
  kModeClean    = 8,
  kModeCount    = 9
};

// Mode -1 draws from the first eight modes only
constexpr int kMixedModes = 8;

// Stop placed against the phase switch of a soft search, chosen at generation
enum Target {
  kTargetNone          = 0,
  kTargetDeadlineEarly = 1,
  kTargetDeadlineLast  = 2,
  kTargetDeadlineAt    = 3,
  kTargetBudgetLast    = 4,
  kTargetBudgetAt      = 5,
  kTargetCapAt         = 6,
  kTargetCapAfter      = 7,
  kTargetDeadlineLate  = 8,
  kTargetBudgetLate    = 9,
  kTargetCount         = 10
};

enum StopKind { kStopNone = 0, kStopDeadline = 1, kStopBudget = 2, kStopCap = 3 };

// ============================================================================
// Packed bit access, most significant field first
// ============================================================================

struct BitReader {
  const svBitVecVal* words;
  int                pos;
  uint64_t take(int width) {
    pos -= width;
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = pos + i;
      value |= static_cast<uint64_t>((words[bit >> 5] >> (bit & 31)) & 1u) << i;
    }
    return value;
  }
  int64_t take_signed(int width) {
    uint64_t value = take(width);
    if (value >> (width - 1)) return static_cast<int64_t>(value) - (int64_t(1) << width);
    return static_cast<int64_t>(value);
  }
};

struct BitWriter {
  svBitVecVal* words;
  int          pos;
  void put(uint64_t value, int width) {
    pos -= width;
    for (int i = 0; i < width; i++) {
      int      bit  = pos + i;
      uint32_t mask = 1u << (bit & 31);
      if ((value >> i) & 1u) words[bit >> 5] |= mask;
      else words[bit >> 5] &= ~mask;
    }
  }
};

// ============================================================================
// Label tables of the two descriptor slots
// ============================================================================

// Label of point i of a p-bit axis, per slot, axis (0 for I, 1 for Q) and p
uint32_t g_labels[2][2][kLabelBits + 1][64];

int label_offset(int bits) {
  static const int offset[kLabelBits + 1] = {0, 0, 2, 10, 34, 98, 258};
  return offset[bits];
}

// ============================================================================
// Search problem
// ============================================================================

struct Tag {
  uint64_t slot, sym, vec, desc_slot, bank, pool_sel, chan_bad, t_slot;
};

struct Problem {
  int      levels;
  int      bits[kLevels];
  int64_t  g[kStreams];
  int64_t  a[kPairs][2];
  int64_t  an[kPairs][2];
  int64_t  center[kLevels];
  int64_t  resid[kLevels];
  int      soft_en;
  uint64_t clip[kStreams];
  int      cap;
  int      cap_en;
  int      perm[kStreams];
  Tag      tag;
  uint32_t label[kLevels][64];
};

int g_load_width   = 0;
int g_head_width   = 0;
int g_labels_width = 0;

void read_tag(BitReader& r, Tag& t) {
  t.slot      = r.take(16);
  t.sym       = r.take(16);
  t.vec       = r.take(10);
  t.desc_slot = r.take(1);
  t.bank      = r.take(1);
  t.pool_sel  = r.take(1);
  t.chan_bad  = r.take(1);
  t.t_slot    = r.take(32);
}

void write_tag(BitWriter& w, const Tag& t) {
  w.put(t.slot, 16);
  w.put(t.sym, 16);
  w.put(t.vec, 10);
  w.put(t.desc_slot, 1);
  w.put(t.bank, 1);
  w.put(t.pool_sel, 1);
  w.put(t.chan_bad, 1);
  w.put(t.t_slot, 32);
}

void attach_labels(Problem& p) {
  int slot = static_cast<int>(p.tag.desc_slot);
  for (int m = 0; m < kLevels; m++)
    for (int i = 0; i < 64; i++)
      p.label[m][i] = p.bits[m] == 0 ? 0 : g_labels[slot][(m & 1) ? 0 : 1][p.bits[m]][i & ((1 << p.bits[m]) - 1)];
}

Problem unpack(const svBitVecVal* bits) {
  Problem   p{};
  BitReader r{bits, g_load_width};
  p.levels = static_cast<int>(r.take(5));
  for (int l = kLevels - 1; l >= 0; l--) p.bits[l] = static_cast<int>(r.take(3));
  for (int k = kStreams - 1; k >= 0; k--) p.g[k] = static_cast<int64_t>(r.take(kGWidth));
  for (int q = kPairs - 1; q >= 0; q--)
    for (int part = 1; part >= 0; part--) p.a[q][part] = r.take_signed(kAWidth);
  for (int q = kPairs - 1; q >= 0; q--)
    for (int part = 1; part >= 0; part--) p.an[q][part] = r.take_signed(kAWidth);
  for (int l = kLevels - 1; l >= 0; l--) p.center[l] = r.take_signed(kCWidth);
  for (int l = kLevels - 1; l >= 0; l--) p.resid[l] = r.take_signed(kZWidth);
  p.soft_en = static_cast<int>(r.take(1));
  for (int k = kStreams - 1; k >= 0; k--) p.clip[k] = r.take(kPedW);
  p.cap    = static_cast<int>(r.take(16));
  p.cap_en = static_cast<int>(r.take(1));
  r.take(kKbestKWidth);
  for (int k = kStreams - 1; k >= 0; k--) p.perm[k] = static_cast<int>(r.take(kPermW));
  read_tag(r, p.tag);
  if (r.pos != 0) {
    fprintf(stderr, "tse_ref: load layout mismatch, %d bits left\n", r.pos);
    exit(2);
  }
  attach_labels(p);
  return p;
}

void pack(const Problem& p, svBitVecVal* bits) {
  BitWriter w{bits, g_load_width};
  w.put(p.levels, 5);
  for (int l = kLevels - 1; l >= 0; l--) w.put(p.bits[l], 3);
  for (int k = kStreams - 1; k >= 0; k--) w.put(p.g[k], kGWidth);
  for (int q = kPairs - 1; q >= 0; q--)
    for (int part = 1; part >= 0; part--) w.put(p.a[q][part], kAWidth);
  for (int q = kPairs - 1; q >= 0; q--)
    for (int part = 1; part >= 0; part--) w.put(p.an[q][part], kAWidth);
  for (int l = kLevels - 1; l >= 0; l--) w.put(p.center[l], kCWidth);
  for (int l = kLevels - 1; l >= 0; l--) w.put(p.resid[l], kZWidth);
  w.put(p.soft_en, 1);
  for (int k = kStreams - 1; k >= 0; k--) w.put(p.clip[k], kPedW);
  w.put(p.cap, 16);
  w.put(p.cap_en, 1);
  w.put(0, kKbestKWidth);
  for (int k = kStreams - 1; k >= 0; k--) w.put(p.perm[k], kPermW);
  write_tag(w, p.tag);
}

bool bit_exists(const Problem& p, int m, int j) { return m < p.levels && j < p.bits[m]; }

// Trees of more than eight levels keep three bits per level
bool wide_tree(const Problem& p) { return p.levels > kNarrowLevels; }

// ============================================================================
// Metric and updates
// ============================================================================

struct Vec {
  int64_t z[kLevels];
  int64_t c[kLevels];
};

int64_t saturate(int64_t value, int width) {
  int64_t hi = (int64_t(1) << (width - 1)) - 1;
  int64_t lo = -(int64_t(1) << (width - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}

// Pairs of the four narrow streams row by row, then the rest column by
// column, so that the first six keep their four-stream meaning
int pair_of(int lower, int upper) {
  static const int table[4][4] = {
      {-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}, {-1, -1, -1, -1}};
  if (upper < kNarrowStreams) return table[lower][upper];
  return upper * (upper - 1) / 2 + lower;
}

void fix_point(const Problem& p, Vec& v, int level, int64_t point) {
  for (int m = 0; m < kLevels; m++) {
    if ((m >> 1) >= (level >> 1)) continue;
    int     q = pair_of(m >> 1, level >> 1);
    int64_t u, w;
    if (level & 1) {
      u = (m & 1) ? p.a[q][0] : p.a[q][1];
      w = (m & 1) ? p.an[q][0] : p.an[q][1];
    } else {
      u = (m & 1) ? -p.a[q][1] : p.a[q][0];
      w = (m & 1) ? -p.an[q][1] : p.an[q][0];
    }
    v.z[m] = saturate(v.z[m] - u * point, kZWidth);
    v.c[m] = saturate(v.c[m] - w * point, kCWidth);
  }
}

// The square of a 29-bit difference fits 58 bits, so no wider type is needed
uint64_t ped_add(uint64_t parent, int64_t diff) {
  uint64_t magnitude = static_cast<uint64_t>(diff < 0 ? -diff : diff);
  uint64_t square    = (magnitude * magnitude) >> 12;
  if (square > kPedMax) square = kPedMax;
  uint64_t total = parent + square;
  return total > kPedMax ? kPedMax : total;
}

uint64_t ped_sum(uint64_t a, uint64_t b) {
  uint64_t total = a + b;
  return total > kPedMax ? kPedMax : total;
}

int64_t point_of(int index, int bits) { return 2 * index - ((1 << bits) - 1); }

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

// ============================================================================
// Enumeration
// ============================================================================

struct Order {
  int  hi, lo;
  bool last_up;
  int  index() const { return last_up ? hi : lo; }
};

bool next_point(const Order& o, int bits, Order& out) {
  int  top     = (1 << bits) - 1;
  bool up_ok   = o.hi < top;
  bool down_ok = o.lo > 0;
  out          = o;
  if (up_ok && (!o.last_up || !down_ok)) {
    out.hi      = o.hi + 1;
    out.last_up = true;
    return true;
  }
  if (down_ok) {
    out.lo      = o.lo - 1;
    out.last_up = false;
    return true;
  }
  return false;
}

typedef unsigned __int128 Path;  // six bits per level, level 15 most significant

// Path as hexadecimal text, 96 bits
const char* path_text(Path path, char* text, size_t size) {
  snprintf(text, size, "%08llx%016llx", static_cast<unsigned long long>(path >> 64),
           static_cast<unsigned long long>(path & ~uint64_t(0)));
  return text;
}

Path with_index(Path path, int level, int index) {
  path &= ~(Path(63) << (6 * level));
  return path | (Path(index) << (6 * level));
}

int index_at(Path path, int level) { return static_cast<int>((path >> (6 * level)) & 63); }

uint32_t label_at(const Problem& p, Path path, int level) {
  return p.label[level][index_at(path, level)];
}

struct Node {
  int      level;
  uint64_t ped;
  Path     path;
  Vec      own;
};

struct Entry {
  bool     valid;
  bool     ordered;
  Order    order;
  uint64_t ped;
  uint64_t parent_ped;
  Path     path;
  Vec      parent;
  Vec      own;
  uint64_t key() const { return ordered ? ped : parent_ped; }
};

struct Children {
  bool     ordered;
  int      best;
  uint64_t best_ped;
  Vec      best_vec;
  bool     second_exists;
  Order    second;
  uint64_t second_ped;
  Vec      second_vec;
};

Children expand(const Problem& p, const Node& x) {
  Children ch{};
  int      l     = x.level - 1;
  int      bits  = p.bits[l];
  int      top   = (1 << bits) - 1;
  int64_t  g     = p.g[l >> 1];
  int64_t  z     = x.own.z[l];
  int      start = 0;
  if (bits != 0) {
    int64_t index = floor_div(x.own.c[l], 2048) + (top + 1) / 2;
    start         = static_cast<int>(index < 0 ? 0 : (index > top ? top : index));
  }
  int64_t d0   = z - g * point_of(start, bits);
  int     best = start;
  if (d0 > g && start < top) best = start + 1;
  else if (d0 < -g && start > 0) best = start - 1;
  int64_t s_best = point_of(best, bits);
  int64_t d_best = z - g * s_best;
  Order   order{best, best, d_best < 0};
  ch.ordered  = g == 0 || ((best == top || z - g * (s_best + 1) <= 0) &&
                          (best == 0 || z - g * (s_best - 1) >= 0));
  ch.best     = best;
  ch.best_ped = ped_add(x.ped, d_best);
  ch.best_vec = x.own;
  fix_point(p, ch.best_vec, l, s_best);
  ch.second_exists = next_point(order, bits, ch.second);
  if (ch.second_exists) {
    int64_t s     = point_of(ch.second.index(), bits);
    ch.second_ped = ped_add(x.ped, z - g * s);
    ch.second_vec = x.own;
    fix_point(p, ch.second_vec, l, s);
  }
  return ch;
}

// ============================================================================
// Search with the engine's slot timing
// ============================================================================

struct Outcome {
  uint64_t radius;
  bool     leaf;
  Path     best;
  uint64_t passes;
  bool     deadline_stop;
  bool     budget_stop;
  int64_t  t_end;
  int64_t  t_first_leaf;
  uint64_t cbar[kLevels][kLabelBits];
  uint64_t rounds;
  uint64_t round_prunes;
  uint64_t clamps;
  uint64_t unordered;
  uint64_t leaf_events;
  int      phase;
  int64_t  t_switch;
  uint64_t phase1_passes;
  uint64_t phase1_radius;
  Path     phase1_best;
  bool     stop_at_switch;
  int      stop_kind;
  uint64_t unordered_phase[3];
  uint64_t phase1_round_prunes;
};

// Threshold round, computed after its pass and applied with the next one
struct Round {
  bool     active;
  int      phase;
  uint64_t bound;
  bool     prune[kLevels];
};

int g_trace_slot = -1;

uint64_t threshold(const Problem& p, const Outcome& out, const Entry& e, int level) {
  uint64_t value = out.radius;
  for (int m = 0; m < p.levels; m++) {
    uint32_t differ = 0;
    if (m > level) differ = label_at(p, e.path, m) ^ label_at(p, out.best, m);
    for (int j = 0; j < p.bits[m]; j++) {
      if (m <= level || ((differ >> j) & 1u)) value = std::max(value, out.cbar[m][j]);
    }
  }
  return value;
}

Round make_round(const Problem& p, const Outcome& out, const Entry* buffer, int phase) {
  Round r{};
  r.active = true;
  r.phase  = phase;
  r.bound  = out.radius;
  for (int m = 0; m < p.levels; m++)
    for (int j = 0; j < p.bits[m]; j++) r.bound = std::max(r.bound, out.cbar[m][j]);
  for (int l = 0; l < kLevels; l++)
    r.prune[l] = buffer[l].valid && buffer[l].key() > threshold(p, out, buffer[l], l);
  return r;
}

void soft_leaf(const Problem& p, Outcome& out, bool accept, uint64_t radius, uint64_t leaf_ped,
               Path leaf_path, bool had_leaf) {
  for (int m = 0; m < p.levels; m++) {
    uint32_t ml     = had_leaf ? label_at(p, out.best, m) : 0;
    uint32_t differ = label_at(p, leaf_path, m) ^ ml;
    for (int j = 0; j < p.bits[m]; j++) {
      if (!((differ >> j) & 1u)) continue;
      if (accept) out.cbar[m][j] = radius;
      else out.cbar[m][j] = std::min(out.cbar[m][j], leaf_ped);
    }
  }
  if (!accept) return;
  for (int m = 0; m < p.levels; m++) {
    uint64_t clamp = ped_sum(leaf_ped, p.clip[m >> 1]);
    for (int j = 0; j < p.bits[m]; j++) {
      if (clamp < out.cbar[m][j]) out.clamps++;
      out.cbar[m][j] = std::min(out.cbar[m][j], clamp);
    }
  }
}

// The single-phase soft search is kept to check that both give the same
// result with an unlimited budget
Outcome search(const Problem& p, int ctx, int64_t t_load, int64_t t_deadline, int64_t t_budget,
               bool two_phase = true) {
  Outcome out{};
  out.radius       = kPedMax;
  out.t_end        = -1;
  out.t_first_leaf = -1;
  out.t_switch     = -1;
  out.phase        = 1;
  for (int m = 0; m < kLevels; m++)
    for (int j = 0; j < kLabelBits; j++) out.cbar[m][j] = kPedMax;

  bool     soft            = p.soft_en != 0;
  bool     trace           = static_cast<int>(p.tag.slot) == g_trace_slot;
  uint64_t bound_soft      = kPedMax;
  Round    pending         = {};
  Entry    buffer[kLevels] = {};
  bool     forward_valid   = true;
  Node     root{p.levels, 0, 0, {}};
  for (int l = 0; l < kLevels; l++) {
    root.own.z[l] = p.resid[l];
    root.own.c[l] = p.center[l];
  }
  Node forward = root;

  int64_t t = t_load + 1;
  while ((t & 3) != ctx) t++;

  for (;;) {
    int lowest = -1;
    for (int l = kLevels - 1; l >= 0; l--)
      if (buffer[l].valid) lowest = l;
    bool has_node = forward_valid || lowest >= 0;
    bool deadline = t_deadline >= 0 && t_deadline < t;
    bool budget   = t_budget >= 0 && t_budget < t;
    bool capped   = p.cap_en && out.passes >= static_cast<uint64_t>(p.cap);
    bool stop     = deadline || (out.leaf && (budget || capped));
    bool phased   = soft && two_phase;

    // A phase-1 context without a node ends only by a stop
    if (!has_node && !stop && phased && out.phase == 1) {
      out.phase         = 2;
      out.t_switch      = t;
      out.phase1_passes = out.passes;
      out.phase1_radius = out.radius;
      out.phase1_best   = out.best;
      forward_valid     = true;
      forward           = root;
      has_node          = true;
      if (trace) fprintf(stderr, "tse_ref: t %lld phase 2\n", static_cast<long long>(t));
    }
    if (!has_node || stop) {
      bool stopped       = has_node || (phased && out.phase == 1);
      out.t_end          = t;
      out.deadline_stop  = stopped && deadline;
      out.budget_stop    = stopped && !deadline;
      out.stop_at_switch = stopped && !has_node;
      out.stop_kind      = kStopNone;
      if (stopped) out.stop_kind = deadline ? kStopDeadline : (budget ? kStopBudget : kStopCap);
      break;
    }
    bool soft_bound = soft && (!two_phase || out.phase == 2);
    if (out.passes < (uint64_t(1) << kPassW) - 1) out.passes++;

    // Node of this pass
    bool from_buffer = !forward_valid;
    Node x;
    if (from_buffer) {
      const Entry& e = buffer[lowest];
      x              = Node{lowest, e.ped, e.path, e.own};
    } else {
      x = forward;
    }
    int  lx               = x.level;
    int  l                = lx - 1;
    bool written[kLevels] = {};

    // Next sibling
    bool     sibling_exists = false;
    Order    sibling{};
    uint64_t sibling_ped = 0;
    Vec      sibling_vec{};
    if (from_buffer) {
      const Entry& e = buffer[lx];
      sibling_exists = next_point(e.order, p.bits[lx], sibling);
      if (sibling_exists) {
        int64_t s   = point_of(sibling.index(), p.bits[lx]);
        sibling_ped = ped_add(e.parent_ped, e.parent.z[lx] - p.g[lx >> 1] * s);
        sibling_vec = e.parent;
        fix_point(p, sibling_vec, lx, s);
      }
    }

    // Children
    Children ch{};
    if (l >= 0) ch = expand(p, x);
    if (l >= 0 && !ch.ordered) {
      out.unordered++;
      out.unordered_phase[out.phase]++;
    }

    // Leaf rule and counter-hypotheses
    uint64_t radius    = out.radius;
    bool     had_leaf  = out.leaf;
    bool     candidate = l <= 0;
    bool     accept    = false;
    uint64_t leaf_ped  = 0;
    Path     leaf_path = 0;
    if (candidate) {
      leaf_ped  = l == 0 ? ch.best_ped : x.ped;
      leaf_path = l == 0 ? with_index(x.path, 0, ch.best) : x.path;
      accept    = !had_leaf || leaf_ped < radius || (leaf_ped == radius && leaf_path < out.best);
      out.leaf_events++;
      if (soft) soft_leaf(p, out, accept, radius, leaf_ped, leaf_path, had_leaf);
    }
    uint64_t new_radius = accept ? leaf_ped : radius;
    if (accept) {
      if (!had_leaf) out.t_first_leaf = t + 4;
      out.leaf   = true;
      out.radius = leaf_ped;
      out.best   = leaf_path;
    }
    uint64_t bound     = soft_bound ? bound_soft : radius;
    uint64_t new_bound = soft_bound ? bound_soft : new_radius;

    if (trace) {
      char path[40];
      fprintf(stderr, "tse_ref: t %lld level %d ped %llu path %s from %s bound %llu",
              static_cast<long long>(t), lx, static_cast<unsigned long long>(x.ped),
              path_text(x.path, path, sizeof path), from_buffer ? "buffer" : "forward",
              static_cast<unsigned long long>(bound));
      if (l >= 0)
        fprintf(stderr, " best %d/%llu second %d/%llu ordered %d", ch.best,
                static_cast<unsigned long long>(ch.best_ped),
                ch.second_exists ? ch.second.index() : -1,
                static_cast<unsigned long long>(ch.second_ped), ch.ordered);
      if (candidate)
        fprintf(stderr, " leaf %llu accept %d", static_cast<unsigned long long>(leaf_ped), accept);
      fprintf(stderr, "\n");
    }

    // Sibling into its own entry
    if (from_buffer) {
      Entry&   e   = buffer[lx];
      uint64_t key = e.ordered ? sibling_ped : e.parent_ped;
      written[lx]  = true;
      e.valid      = sibling_exists && key <= new_bound;
      if (e.valid) {
        e.order = sibling;
        e.ped   = sibling_ped;
        e.path  = with_index(e.path, lx, sibling.index());
        e.own   = sibling_vec;
      }
    }

    // Children into the buffer and the forwarded node
    forward_valid = false;
    if (l >= 0) {
      uint64_t second_key = ch.ordered ? ch.second_ped : x.ped;
      bool     keep       = false;
      if (l == 0) {
        keep = ch.second_exists && second_key <= new_bound;
      } else {
        bool best_in = ch.best_ped <= bound;
        if (best_in) {
          forward_valid = true;
          forward       = Node{l, ch.best_ped, with_index(x.path, l, ch.best), ch.best_vec};
        }
        keep = ch.second_exists && second_key <= bound && (!ch.ordered || best_in);
      }
      Entry& e   = buffer[l];
      written[l] = true;
      e.valid    = keep;
      if (keep) {
        e = Entry{true,  ch.ordered, ch.second, ch.second_ped, x.ped,
                  with_index(x.path, l, ch.second.index()), x.own, ch.second_vec};
      }
    }

    // Hard mode and phase 1: pruning by the new radius
    if (!soft_bound) {
      for (int m = 0; m < kLevels; m++) {
        Entry& e = buffer[m];
        if (!written[m] && e.valid && e.key() > new_radius) e.valid = false;
      }
    }

    // Soft mode: the previous pass's round lands at the edge of this pass's
    // writes, and entries written by this pass are exempt from it
    if (soft && pending.active) {
      bound_soft = pending.bound;
      for (int m = 0; m < kLevels; m++) {
        if (!written[m] && buffer[m].valid && pending.prune[m]) {
          buffer[m].valid = false;
          out.round_prunes++;
          if (pending.phase == 1) out.phase1_round_prunes++;
        }
      }
      pending.active = false;
    }
    if (soft && candidate) {
      pending = make_round(p, out, buffer, out.phase);
      out.rounds++;
    }
    t += 4;
  }
  if (!out.leaf) out.best = 0;
  return out;
}

// ============================================================================
// Exhaustive search under the same metric
// ============================================================================

struct Leaf {
  uint64_t ped;
  Path     path;
};

void exhaustive_walk(const Problem& p, int level, uint64_t ped, Path path, const Vec& v,
                     std::vector<Leaf>& leaves) {
  if (level < 0) {
    leaves.push_back(Leaf{ped, path});
    return;
  }
  int bits = p.bits[level];
  for (int i = 0; i < (1 << bits); i++) {
    int64_t  s     = point_of(i, bits);
    uint64_t t     = ped_add(ped, v.z[level] - p.g[level >> 1] * s);
    Vec      child = v;
    fix_point(p, child, level, s);
    exhaustive_walk(p, level - 1, t, with_index(path, level, i), child, leaves);
  }
}

uint64_t leaf_count(const Problem& p) {
  uint64_t count = 1;
  for (int l = 0; l < p.levels; l++) count <<= p.bits[l];
  return count;
}

int      g_exhaustive_checked = 0;
uint64_t g_rounds             = 0;
uint64_t g_round_prunes       = 0;
uint64_t g_clamps             = 0;
uint64_t g_unordered          = 0;
uint64_t g_soft_stop_no_leaf  = 0;
uint64_t g_soft_stop_one_leaf = 0;
int      g_exhaustive_soft    = 0;
int      g_exhaustive_failed  = 0;
int      g_deep_checked       = 0;
int      g_deep_soft          = 0;
int      g_eight_checked      = 0;
int      g_eight_soft         = 0;
int      g_deep_qam           = 0;
int      g_deep_qam_soft      = 0;
int      g_reported           = 0;

void report(const Problem& p, int mode, const char* what) {
  g_exhaustive_failed++;
  if (g_reported++ < 10)
    fprintf(stderr, "tse_ref: exhaustive mismatch (mode %d, soft %d, slot %llu): %s\n", mode,
            p.soft_en, static_cast<unsigned long long>(p.tag.slot), what);
}

// A search stopped in phase 2 or at the switch has its leaf checked alone
void exhaustive_check(const Problem& p, int mode, const Outcome& out, bool leaf_only = false) {
  Vec root;
  for (int l = 0; l < kLevels; l++) {
    root.z[l] = p.resid[l];
    root.c[l] = p.center[l];
  }
  std::vector<Leaf> leaves;
  exhaustive_walk(p, p.levels - 1, 0, 0, root, leaves);
  Leaf best = leaves[0];
  for (const Leaf& f : leaves)
    if (f.ped < best.ped || (f.ped == best.ped && f.path < best.path)) best = f;

  g_exhaustive_checked++;
  char text[200];
  if (!out.leaf || best.ped != out.radius || best.path != out.best) {
    char found[40];
    char wanted[40];
    snprintf(text, sizeof text, "search %llu/%s, exhaustive %llu/%s",
             static_cast<unsigned long long>(out.radius), path_text(out.best, found, sizeof found),
             static_cast<unsigned long long>(best.ped), path_text(best.path, wanted, sizeof wanted));
    report(p, mode, text);
    return;
  }
  bool eight = leaf_count(p) == kEightTree;
  bool qam   = false;
  for (int m = 0; m < p.levels; m++) qam = qam || p.bits[m] >= 2;
  qam = qam && wide_tree(p);
  if (wide_tree(p)) g_deep_checked++;
  g_eight_checked += eight ? 1 : 0;
  g_deep_qam += qam ? 1 : 0;
  if (!p.soft_en || leaf_only) return;

  // Counter-hypotheses by brute force over every leaf
  g_exhaustive_soft++;
  if (wide_tree(p)) g_deep_soft++;
  g_eight_soft += eight ? 1 : 0;
  g_deep_qam_soft += qam ? 1 : 0;
  uint64_t counter[kLevels][kLabelBits];
  for (int m = 0; m < kLevels; m++)
    for (int j = 0; j < kLabelBits; j++) counter[m][j] = kPedMax;
  for (const Leaf& f : leaves) {
    for (int m = 0; m < p.levels; m++) {
      uint32_t differ = label_at(p, f.path, m) ^ label_at(p, best.path, m);
      for (int j = 0; j < p.bits[m]; j++)
        if ((differ >> j) & 1u) counter[m][j] = std::min(counter[m][j], f.ped);
    }
  }
  for (int m = 0; m < kLevels; m++) {
    for (int j = 0; j < kLabelBits; j++) {
      uint64_t expected = kPedMax;
      if (bit_exists(p, m, j))
        expected = std::min(counter[m][j], ped_sum(best.ped, p.clip[m >> 1]));
      if (out.cbar[m][j] != expected) {
        snprintf(text, sizeof text, "bit (%d, %d): search %llu, exhaustive %llu", m, j,
                 static_cast<unsigned long long>(out.cbar[m][j]),
                 static_cast<unsigned long long>(expected));
        report(p, mode, text);
        return;
      }
    }
  }
}

// ============================================================================
// Phase checks
// ============================================================================

constexpr int64_t kProbeCycles = 4 * 20000;

uint64_t g_switches               = 0;
uint64_t g_first_leaf_phase       = 0;
uint64_t g_stops[3][4]            = {};
uint64_t g_unordered_by[3]        = {};
uint64_t g_phase1_prunes          = 0;
uint64_t g_targets[kTargetCount]  = {};
uint64_t g_unlimited_passes[3]    = {};
int      g_hard_checked           = 0;
int      g_single_checked         = 0;
int      g_stopped_checked        = 0;
uint64_t g_yield_stops[4]         = {};
int      g_yield_checked          = 0;

// Phase 1 of a soft search is the hard-mode search of the same load, pass
// for pass, and ends in the slot cycle of the switch
void check_phase1(const Problem& p, int mode, const Outcome& out, int ctx, int64_t t_load) {
  if (out.t_switch < 0) return;
  Problem hard = p;
  hard.soft_en = 0;
  hard.cap_en  = 0;
  int64_t guard = t_load + 4 * static_cast<int64_t>(out.phase1_passes) + 16;
  Outcome ref   = search(hard, ctx, t_load, guard, -1);
  g_hard_checked++;
  g_exhaustive_checked++;
  if (ref.deadline_stop || ref.passes != out.phase1_passes || ref.t_end != out.t_switch ||
      ref.radius != out.phase1_radius || ref.best != out.phase1_best ||
      ref.t_first_leaf != out.t_first_leaf) {
    char text[200];
    snprintf(text, sizeof text,
             "phase 1 %llu passes to %lld, hard search %llu passes to %lld (stopped %d)",
             static_cast<unsigned long long>(out.phase1_passes),
             static_cast<long long>(out.t_switch), static_cast<unsigned long long>(ref.passes),
             static_cast<long long>(ref.t_end), ref.deadline_stop);
    report(p, mode, text);
  }
}

// With an unlimited budget the two-phase search ends with the result of the
// single-phase soft search
void check_single_phase(const Problem& p, int mode, const Outcome& out) {
  Outcome single = search(p, 0, 0, -1, -1, false);
  g_single_checked++;
  g_unlimited_passes[0] += out.phase1_passes;
  g_unlimited_passes[1] += out.passes;
  g_unlimited_passes[2] += single.passes;
  g_exhaustive_checked++;
  bool same = single.leaf == out.leaf && single.radius == out.radius && single.best == out.best;
  for (int m = 0; m < kLevels; m++)
    for (int j = 0; j < kLabelBits; j++) same = same && single.cbar[m][j] == out.cbar[m][j];
  if (!same) report(p, mode, "two-phase result differs from the single-phase search");
}

void count_phases(const Problem& p, const Outcome& out) {
  if (!p.soft_en) return;
  if (out.t_switch >= 0) g_switches++;
  if (out.t_switch >= 0 && out.phase1_passes == static_cast<uint64_t>(p.levels))
    g_first_leaf_phase++;
  if (out.stop_kind != kStopNone) {
    int where = out.phase == 2 ? 2 : (out.stop_at_switch ? 1 : 0);
    g_stops[where][out.stop_kind]++;
  }
  for (int phase = 1; phase <= 2; phase++) g_unordered_by[phase] += out.unordered_phase[phase];
  g_phase1_prunes += out.phase1_round_prunes;
}

// ============================================================================
// Generators
// ============================================================================

std::mt19937_64 g_rng;

// Fields that a load leaves beyond its draw come from their own generator,
// so that every four-stream load draws the same values as before
std::mt19937_64 g_fill;

// Streams, levels and pairs drawn for a load
struct Span {
  int streams, levels, pairs;
};

Span span_of(bool deep) {
  if (deep) return Span{kStreams, kLevels, kPairs};
  return Span{kNarrowStreams, kNarrowLevels, kNarrowPairs};
}

int lower_of(int pair) {
  for (int upper = 1; upper < kStreams; upper++)
    for (int lower = 0; lower < upper; lower++)
      if (pair_of(lower, upper) == pair) return lower;
  return 0;
}

double uniform(double lo, double hi) {
  return std::uniform_real_distribution<double>(lo, hi)(g_rng);
}

int uniform_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(g_rng); }

uint64_t uniform_u64(uint64_t lo, uint64_t hi) {
  return std::uniform_int_distribution<uint64_t>(lo, hi)(g_rng);
}

int64_t round_to(double value, int frac) { return std::llround(value * std::ldexp(1.0, frac)); }

int pam_i(int modulation) { return modulation <= 1 ? 1 : modulation; }
int pam_q(int modulation) { return modulation == 0 ? 0 : pam_i(modulation); }

// Coupling of level m by level j, in the real domain
double coupling(const double a[kPairs][2], int m, int j) {
  int q = pair_of(m >> 1, j >> 1);
  if (j & 1) return (m & 1) ? a[q][0] : a[q][1];
  return (m & 1) ? -a[q][1] : a[q][0];
}

// Value times 1024 / g in the lattice domain, at the rail of its sign for g = 0
int64_t lattice(int64_t value, int64_t g, int width) {
  if (g == 0) {
    if (value == 0) return 0;
    return value > 0 ? (int64_t(1) << (width - 1)) - 1 : -(int64_t(1) << (width - 1));
  }
  double ratio = static_cast<double>(value) * 1024.0 / static_cast<double>(g);
  if (ratio > 1e15) ratio = 1e15;
  if (ratio < -1e15) ratio = -1e15;
  return saturate(std::llround(ratio), width);
}

void make_labels(int slot) {
  for (int axis = 0; axis < 2; axis++) {
    for (int bits = 1; bits <= kLabelBits; bits++) {
      int size  = 1 << bits;
      int style = uniform_int(0, 3);
      int perm[kLabelBits];
      for (int j = 0; j < bits; j++) perm[j] = j;
      std::shuffle(perm, perm + bits, g_rng);
      uint32_t flip = static_cast<uint32_t>(g_rng()) & (size - 1);
      for (int i = 0; i < size; i++) {
        uint32_t gray  = static_cast<uint32_t>(i ^ (i >> 1));
        uint32_t value = 0;
        if (style == 0) {
          value = gray;
        } else if (style == 1) {
          for (int j = 0; j < bits; j++) value |= ((gray >> j) & 1u) << perm[j];
          value ^= flip;
        } else if (style == 2) {
          value = static_cast<uint32_t>(i) ^ flip;
        } else {
          value = static_cast<uint32_t>(g_rng()) & (size - 1);
        }
        g_labels[slot][axis][bits][i] = value;
      }
    }
  }
}

uint64_t random_clip() {
  switch (uniform_int(0, 7)) {
    case 0: return 0;
    case 1: return uniform_u64(0, 1u << 12);
    case 2: return uniform_u64(0, 1u << 20);
    case 3: return uniform_u64(1u << 20, uint64_t(1) << 26);
    case 4: return uniform_u64(uint64_t(1) << 26, uint64_t(1) << 34);
    case 5: return uniform_u64(0, (uint64_t(1) << 39) - 1);
    case 6: return kPedMax;
    default: return uniform_u64(0, uint64_t(1) << 24);
  }
}

// Half the soft loads of five to eight streams clip at a few point spacings
// above the ML metric, as the LLR clip of a descriptor does. Their max-log
// searches of 8x8 QPSK then stay within a few thousand passes.
uint64_t deep_clip() {
  if (uniform_int(0, 1)) return uniform_u64(uint64_t(1) << 22, uint64_t(1) << 26);
  return random_clip();
}

void extreme_values(Problem& p, const Span& span) {
  for (int k = 0; k < span.streams; k++) p.g[k] = static_cast<int64_t>(g_rng() & 0x3FFFFF);
  for (int q = 0; q < span.pairs; q++)
    for (int part = 0; part < 2; part++) {
      p.a[q][part]  = saturate(static_cast<int64_t>(g_rng() % (1 << 24)) - (1 << 23), kAWidth);
      p.an[q][part] = saturate(static_cast<int64_t>(g_rng() % (1 << 24)) - (1 << 23), kAWidth);
      if (uniform_int(0, 1)) {
        p.a[q][part] >>= uniform_int(4, 16);
        p.an[q][part] >>= uniform_int(4, 16);
      }
    }
  for (int l = 0; l < span.levels; l++) {
    p.resid[l]  = static_cast<int64_t>(g_rng() % (1 << 28)) - (1 << 27);
    p.center[l] = static_cast<int64_t>(g_rng() % (1 << 20)) - (1 << 19);
    if (uniform_int(0, 1)) {
      p.resid[l] >>= uniform_int(4, 12);
      p.center[l] >>= uniform_int(4, 10);
    }
  }

  // Unit couplings beside values a few steps from the saturation limits,
  // so that updates land exactly on a limit
  if (uniform_int(0, 2) == 0) {
    for (int q = 0; q < span.pairs; q++)
      for (int part = 0; part < 2; part++) {
        p.a[q][part]  = uniform_int(0, 1) ? 1 : -1;
        p.an[q][part] = uniform_int(0, 1) ? 1 : -1;
      }
    for (int l = 0; l < span.levels; l++) {
      int64_t step = uniform_int(0, 3);
      p.resid[l]   = uniform_int(0, 1) ? (int64_t(1) << 27) - 1 - step : -(int64_t(1) << 27) + step;
      p.center[l]  = uniform_int(0, 1) ? (int64_t(1) << 19) - 1 - step : -(int64_t(1) << 19) + step;
    }
  }
}

void channel_values(Problem& p, int mode, const Span& span) {
  double g[kStreams]    = {};
  double a[kPairs][2]   = {};
  for (int k = 0; k < span.streams; k++) {
    int64_t raw;
    if (mode == kModeTinyG) {
      raw = round_to(uniform_int(0, 1) ? uniform(1.0, 64.0) / 65536.0 : uniform(0.2, 4.0), 16);
    } else if (mode == kModeTies) {
      raw = round_to(uniform_int(1, 3) * 0.5, 16);
    } else if (mode == kModeSingular) {
      int choice = uniform_int(0, 3);
      if (choice == 0) raw = 0;
      else if (choice == 1) raw = uniform_int(1, 64);
      else if (choice == 2) raw = uniform_int(64, 4096);
      else raw = round_to(uniform(0.2, 4.0), 16);
    } else {
      raw = round_to(uniform(0.2, 4.0), 16);
    }
    p.g[k] = raw;
    g[k]   = std::ldexp(static_cast<double>(raw), -16);
  }

  for (int q = 0; q < span.pairs; q++) {
    double gl = g[lower_of(q)];
    for (int part = 0; part < 2; part++) {
      double value;
      if (mode == kModeTies) value = 0.5 * uniform_int(-2, 2) * gl;
      else if (mode == kModeTinyG) value = uniform(-1.0, 1.0);
      else if (mode == kModeSingular && uniform_int(0, 2) == 0) value = uniform(-127.0, 127.0);
      else value = uniform(-0.5, 0.5) * std::max(gl, 0.2);
      p.a[q][part]  = saturate(round_to(value, 16), kAWidth);
      a[q][part]    = std::ldexp(static_cast<double>(p.a[q][part]), -16);
      p.an[q][part] = lattice(p.a[q][part], p.g[lower_of(q)], kAWidth);
      if (mode == kModeSingular && uniform_int(0, 3) == 0)
        p.an[q][part] = saturate(static_cast<int64_t>(g_rng() % (1 << 24)) - (1 << 23), kAWidth);
    }
  }

  // Transmitted points and noise
  int    index[kLevels] = {};
  double noise_top      = span.levels > kNarrowLevels ? 1.0 : 1.5;
  double noise_scale    = (mode == kModeSmall) ? uniform(0.0, noise_top) : uniform(0.0, 0.6);
  if (mode == kModeClean) noise_scale = uniform(0.0, 0.2);
  for (int l = 0; l < span.levels; l++) index[l] = uniform_int(0, (1 << p.bits[l]) - 1);
  for (int m = 0; m < span.levels; m++) {
    double value = g[m >> 1] * point_of(index[m], p.bits[m]);
    for (int j = 0; j < span.levels; j++)
      if ((m >> 1) < (j >> 1)) value += coupling(a, m, j) * point_of(index[j], p.bits[j]);
    if (mode == kModeTies) {
      // Exactly on a point or exactly halfway between two
      value += g[m >> 1] * uniform_int(-1, 1);
    } else if (mode == kModeSingular && g[m >> 1] < 0.01) {
      value += uniform(-2.0, 2.0);
    } else {
      value += g[m >> 1] * uniform(-1.0, 1.0) * noise_scale * 2.0;
    }
    p.resid[m]  = saturate(round_to(value, 16), kZWidth);
    p.center[m] = lattice(p.resid[m], p.g[m >> 1], kCWidth);

    // A center one step off an exact tie reaches the correction boundary
    if (mode == kModeTies) p.center[m] += uniform_int(-1, 1);

    // Centers at a rail or several spacings away from z / g
    if (mode == kModeCenters) {
      int choice = uniform_int(0, 4);
      if (choice == 1) {
        p.center[m] = uniform_int(0, 1) ? (int64_t(1) << 19) - 1 : -(int64_t(1) << 19);
      } else if (choice == 2 || choice == 3) {
        int spacings = uniform_int(2, 8) * (uniform_int(0, 1) ? 1 : -1);
        p.center[m]  = saturate(p.center[m] + spacings * 2048 + uniform_int(-1023, 1023), kCWidth);
      } else if (choice == 4) {
        p.center[m] = saturate(p.center[m] + uniform_int(-2047, 2047), kCWidth);
      }
    }
  }
}

// Fields beyond the draw of a four-stream load, which the engine must ignore
void fill_unused(Problem& p, const Span& span) {
  auto draw = [](int64_t lo, int64_t hi) {
    return std::uniform_int_distribution<int64_t>(lo, hi)(g_fill);
  };
  for (int l = span.levels; l < kLevels; l++) {
    p.bits[l]   = static_cast<int>(draw(0, kLabelBits));
    p.resid[l]  = draw(-(int64_t(1) << (kZWidth - 1)), (int64_t(1) << (kZWidth - 1)) - 1);
    p.center[l] = draw(-(int64_t(1) << (kCWidth - 1)), (int64_t(1) << (kCWidth - 1)) - 1);
  }
  for (int k = span.streams; k < kStreams; k++) {
    p.g[k]    = draw(0, (int64_t(1) << kGWidth) - 1);
    p.clip[k] = static_cast<uint64_t>(draw(0, static_cast<int64_t>(kPedMax)));
    p.perm[k] = static_cast<int>(draw(0, (1 << kPermW) - 1));
  }
  for (int q = span.pairs; q < kPairs; q++)
    for (int part = 0; part < 2; part++) {
      p.a[q][part]  = draw(-(int64_t(1) << (kAWidth - 1)), (int64_t(1) << (kAWidth - 1)) - 1);
      p.an[q][part] = draw(-(int64_t(1) << (kAWidth - 1)), (int64_t(1) << (kAWidth - 1)) - 1);
    }
}

// Modes of BPSK and QPSK at five to eight streams, where a few loads also
// carry 16-QAM or 64-QAM on one or two streams
bool low_order_mode(int mode) {
  return mode == kModeSmall || mode == kModeTies || mode == kModeSingular ||
         mode == kModeCenters || mode == kModeClean;
}

// Five to eight streams keep to 64-QAM, as the commit check requires
Problem generate(int mode, bool soft, bool deep) {
  Problem p{};
  Span    span    = span_of(deep);
  int     streams = uniform_int(1, 4);
  if (deep) streams = uniform_int(0, 1) ? kStreams : uniform_int(5, kStreams - 1);
  bool all_qpsk = deep && low_order_mode(mode) && uniform_int(0, 1) == 0;
  if (all_qpsk) streams = kStreams;
  p.levels = 2 * streams;
  // Half the deep loads of tiny g and extreme values keep to QPSK, so that
  // some of their trees are small enough for the exhaustive search
  int top = deep ? 3 : 6;
  if (deep && (mode == kModeTinyG || mode == kModeExtreme) && uniform_int(0, 1)) top = 1;
  int modulation[kStreams] = {};
  for (int k = 0; k < span.streams; k++) {
    if (low_order_mode(mode)) modulation[k] = uniform_int(0, deep ? 1 : 2);
    else modulation[k] = uniform_int(0, top);
    if (k >= streams) modulation[k] = uniform_int(0, 6);
  }
  if (all_qpsk) {
    for (int k = 0; k < streams; k++) modulation[k] = 1;
  } else if (deep && low_order_mode(mode) && uniform_int(0, 3) == 0) {
    int count = uniform_int(1, 2);
    for (int n = 0; n < count; n++) modulation[uniform_int(0, streams - 1)] = uniform_int(2, 3);
  }
  // BPSK beside 4096-QAM, or beside 64-QAM at five to eight streams
  if (mode == kModeMixed && streams >= 2 && uniform_int(0, 3) == 0) {
    modulation[0] = 0;
    modulation[1] = deep ? 3 : 6;
  }
  if (mode == kModeWide) {
    int large = deep ? 3 : 6;
    for (int k = 0; k < streams; k++) modulation[k] = uniform_int(0, 2) ? 0 : large;
    if (streams >= 2) {
      int bpsk = uniform_int(0, streams - 1);
      int wide = (bpsk + uniform_int(1, streams - 1)) % streams;
      modulation[bpsk] = 0;
      modulation[wide] = large;
    }
  }
  for (int k = 0; k < span.streams; k++) {
    p.bits[2 * k + 1] = pam_i(modulation[k]);
    p.bits[2 * k]     = pam_q(modulation[k]);
  }

  if (mode == kModeExtreme) extreme_values(p, span);
  else channel_values(p, mode, span);

  p.soft_en = soft ? 1 : 0;
  for (int k = 0; k < span.streams; k++) {
    if (!soft) p.clip[k] = g_rng() & kPedMax;
    else p.clip[k] = deep ? deep_clip() : random_clip();
  }
  p.cap_en = 0;
  p.cap    = 0;
  for (int k = 0; k < span.streams; k++) p.perm[k] = uniform_int(0, span.streams - 1);
  p.tag.sym       = g_rng() & 0xFFFF;
  p.tag.vec       = g_rng() & 0x3FF;
  p.tag.desc_slot = g_rng() & 1;
  p.tag.bank      = g_rng() & 1;
  p.tag.pool_sel  = g_rng() & 1;
  p.tag.chan_bad  = g_rng() & 1;
  p.tag.t_slot    = g_rng() & 0xFFFFFFFF;
  fill_unused(p, span);
  return p;
}

// Largest tree that is searched without a limit and checked exhaustively.
// At five to eight streams that is 8x8 QPSK, except for the modes whose
// metrics are nearly flat and whose searches visit most of the tree.
uint64_t tree_limit(const Problem& p, int mode) {
  if (wide_tree(p)) {
    if (mode == kModeExtreme || mode == kModeTinyG) return kTinyTree;
    if (mode == kModeSingular) return kSmallTree;
    return kEightTree;
  }
  if (mode == kModeWide) return kWideTree;
  if (mode == kModeExtreme) return kTinyTree;
  return kSmallTree;
}

// Packed result head and counter-hypotheses of every beat
void write_expect(const Problem& p, const Outcome& out, svBitVecVal* head, svBitVecVal* cbar) {
  BitWriter w{head, g_head_width};
  write_tag(w, p.tag);
  for (int k = kStreams - 1; k >= 0; k--) w.put(p.perm[k], kPermW);
  for (int l = kLevels - 1; l >= 0; l--) w.put(static_cast<uint64_t>(index_at(out.best, l)), 6);
  w.put(out.radius, kPedW);
  w.put(out.passes, kPassW);
  w.put(!out.leaf, 1);
  w.put(!out.leaf, 1);
  w.put(0, 1);
  w.put(0, 1);
  w.put(out.deadline_stop, 1);
  w.put(out.budget_stop, 1);
  if (w.pos != 0) {
    fprintf(stderr, "tse_ref: head layout mismatch, %d bits left\n", w.pos);
    exit(2);
  }

  // Beat b carries stream b up to eight levels, entries 0 to 5 the I axis
  // and 6 to 11 the Q axis. Above eight levels it carries streams 2b and
  // 2b + 1, six entries each, three of the I axis and then three of the Q.
  BitWriter c{cbar, kBeats * kBeatBits * kPedW};
  for (int beat = kBeats - 1; beat >= 0; beat--)
    for (int b = kBeatBits - 1; b >= 0; b--) {
      int m = b < kLabelBits ? 2 * beat + 1 : 2 * beat;
      int j = b % kLabelBits;
      if (wide_tree(p)) {
        int stream = 2 * beat + b / kLabelBits;
        int entry  = b % kLabelBits;
        m          = entry < kWideBits ? 2 * stream + 1 : 2 * stream;
        j          = entry % kWideBits;
      }
      c.put(p.soft_en ? out.cbar[m][j] : 0, kPedW);
    }
}

}  // namespace

// ============================================================================
// DPI-C functions
// ============================================================================

extern "C" {

void tse_init(int seed, int load_width, int head_width, int labels_width) {
  g_rng.seed(static_cast<uint64_t>(seed) * 0x9E3779B97F4A7C15ull + 1);
  g_fill.seed(static_cast<uint64_t>(seed) * 0xD1B54A32D192ED03ull + 7);
  g_load_width   = load_width;
  g_head_width   = head_width;
  g_labels_width = labels_width;
  const char* trace = getenv("TSE_TRACE_SLOT");
  if (trace) g_trace_slot = atoi(trace);
}

// New random label tables of a descriptor slot, packed as sit_labels_t
void tse_gen_labels(int slot, svBitVecVal* table) {
  slot &= 1;
  make_labels(slot);
  BitWriter w{table, g_labels_width};
  for (int axis = 0; axis < 2; axis++) {
    std::vector<int> bits(kTableBits, 0);
    for (int p = 1; p <= kLabelBits; p++)
      for (int i = 0; i < (1 << p); i++)
        for (int j = 0; j < p; j++)
          bits[label_offset(p) + p * i + j] = (g_labels[slot][axis][p][i] >> j) & 1u;
    for (int b = kTableBits - 1; b >= 0; b--) w.put(static_cast<uint64_t>(bits[b]), 1);
  }
  if (w.pos != 0) {
    fprintf(stderr, "tse_ref: label layout mismatch, %d bits left\n", w.pos);
    exit(2);
  }
}

// Random load of the given mode, stop offsets after the load (-1 for none).
// A soft load may instead get a stop placed against its phase switch, which
// the cap sets here and tse_expect times once it knows the context.
void tse_gen_load(int mode, int soft_percent, int target_percent, int deep_percent,
                  int* actual_mode, svBitVecVal* load, int* deadline_offset, int* budget_offset,
                  int* target) {
  if (mode < 0 || mode >= kModeCount) mode = uniform_int(0, kMixedModes - 1);
  *actual_mode = mode;
  bool    deep = deep_percent > 0 && uniform_int(0, 99) < deep_percent;
  bool    soft = uniform_int(0, 99) < soft_percent;
  Problem p    = generate(mode, soft, deep);

  *deadline_offset = -1;
  *budget_offset   = -1;
  *target          = kTargetNone;
  if (soft && target_percent > 0 && uniform_int(0, 99) < target_percent) {
    Outcome probe = search(p, 0, 0, kProbeCycles, -1);
    if (probe.t_switch >= 0 && probe.phase1_passes < 60000) {
      *target = uniform_int(kTargetNone + 1, kTargetCount - 1);
      if (*target == kTargetCapAt || *target == kTargetCapAfter) {
        p.cap_en = 1;
        p.cap    = static_cast<int>(probe.phase1_passes) + (*target == kTargetCapAfter ? 1 : 0);
      }
      pack(p, load);
      return;
    }
  }

  bool small       = leaf_count(p) <= tree_limit(p, mode);
  int  choice      = uniform_int(0, 9);

  // A deep tree is searched without a limit only when that takes at most
  // kDeepPasses passes, or kEightPasses for 8x8 QPSK, to bound the run time.
  // Otherwise it gets a deadline.
  if (small && wide_tree(p)) {
    int64_t limit = leaf_count(p) == kEightTree ? kEightPasses : kDeepPasses;
    Outcome probe = search(p, 0, 0, 4 * limit + 4, -1);
    if (probe.deadline_stop) small = false;
  }
  if (small && choice < 5) {
    // Unlimited search, checked against the exhaustive one
  } else {
    if (choice < 4 || !small) *deadline_offset = uniform_int(1, small ? 200 : 600);
    if (choice >= 4 && choice < 7) *budget_offset = uniform_int(1, 120);
    if (choice >= 6) {
      p.cap_en = 1;
      p.cap    = uniform_int(0, 40);
    }
    // Stops before the first leaf or just after it. A deep tree reaches its
    // first leaf after one pass per level, so its stops are spread over them.
    int early = uniform_int(0, 7);
    int reach = wide_tree(p) ? 4 * p.levels + 8 : 12;
    if (early == 0) *deadline_offset = uniform_int(1, reach);
    if (early == 1) {
      p.cap_en = 1;
      p.cap    = uniform_int(0, 2);
    }
    if (early == 2) *budget_offset = uniform_int(1, reach - 4);
  }
  pack(p, load);
}

// Expected result head and counter-hypotheses of every beat, end-of-search
// cycle and first-leaf cycle. A timed target moves the stop cycles.
void tse_expect(const svBitVecVal* load, int mode, int target, int ctx, int t_load,
                int* t_deadline_io, int* t_budget_io, svBitVecVal* head, svBitVecVal* cbar,
                int* t_end, int* t_first_leaf, int* t_switch) {
  Problem p = unpack(load);
  if (target > kTargetNone && target < kTargetCount) g_targets[target]++;
  bool timed = target != kTargetNone && target != kTargetCapAt && target != kTargetCapAfter;
  if (timed) {
    Outcome probe = search(p, ctx, t_load, t_load + kProbeCycles, -1);
    if (probe.t_switch >= 0) {
      int64_t at   = probe.t_switch;
      int64_t span = std::max<int64_t>(1, static_cast<int64_t>(probe.passes - probe.phase1_passes));
      int64_t late = at + uniform_int(1, static_cast<int>(std::min<int64_t>(4 * span, 4000)));
      switch (target) {
        case kTargetDeadlineEarly: *t_deadline_io = static_cast<int>(at - uniform_int(2, 9)); break;
        case kTargetDeadlineLast: *t_deadline_io = static_cast<int>(at - 1); break;
        case kTargetDeadlineAt: *t_deadline_io = static_cast<int>(at); break;
        case kTargetBudgetLast: *t_budget_io = static_cast<int>(at - 1); break;
        case kTargetBudgetAt: *t_budget_io = static_cast<int>(at); break;
        case kTargetDeadlineLate: *t_deadline_io = static_cast<int>(late); break;
        default: *t_budget_io = static_cast<int>(late); break;
      }
      if (*t_deadline_io >= 0) *t_deadline_io = std::max(*t_deadline_io, t_load + 1);
      if (*t_budget_io >= 0) *t_budget_io = std::max(*t_budget_io, t_load + 1);
    }
  }
  int     t_deadline = *t_deadline_io;
  int     t_budget   = *t_budget_io;
  Outcome out        = search(p, ctx, t_load, t_deadline, t_budget);
  count_phases(p, out);
  if (p.soft_en) {
    g_exhaustive_checked++;
    if (out.phase1_round_prunes != 0) report(p, mode, "a round of phase 1 invalidated an entry");
  }
  g_rounds += out.rounds;
  g_round_prunes += out.round_prunes;
  g_clamps += out.clamps;
  g_unordered += out.unordered;
  if (p.soft_en && (out.deadline_stop || out.budget_stop)) {
    if (!out.leaf) g_soft_stop_no_leaf++;
    else if (out.leaf_events == 1) g_soft_stop_one_leaf++;
  }
  *t_end        = static_cast<int>(out.t_end);
  *t_first_leaf = static_cast<int>(out.t_first_leaf);
  *t_switch     = static_cast<int>(out.t_switch);
  write_expect(p, out, head, cbar);

  bool unlimited = t_deadline < 0 && t_budget < 0 && !p.cap_en;
  bool small     = leaf_count(p) <= tree_limit(p, mode);
  if (unlimited && small) exhaustive_check(p, mode, out);
  if (p.soft_en) check_phase1(p, mode, out, ctx, t_load);
  if (p.soft_en && unlimited && small) check_single_phase(p, mode, out);
  if (p.soft_en && out.t_switch >= 0 && out.stop_kind != kStopNone && small) {
    g_stopped_checked++;
    exhaustive_check(p, mode, out, true);
  }
}

// Expected result again after a yield, a budget pulse in phase 2 that the
// bench adds while the search runs. Its leaf must still be exhaustive ML.
void tse_restop(const svBitVecVal* load, int mode, int ctx, int t_load, int t_deadline,
                int t_budget, svBitVecVal* head, svBitVecVal* cbar, int* t_end,
                int* t_first_leaf, int* t_switch) {
  Problem p   = unpack(load);
  Outcome out = search(p, ctx, t_load, t_deadline, t_budget);
  *t_end        = static_cast<int>(out.t_end);
  *t_first_leaf = static_cast<int>(out.t_first_leaf);
  *t_switch     = static_cast<int>(out.t_switch);
  write_expect(p, out, head, cbar);

  g_yield_stops[out.stop_kind]++;
  if (out.t_switch >= 0 && out.leaf && leaf_count(p) <= tree_limit(p, mode)) {
    g_yield_checked++;
    exhaustive_check(p, mode, out, true);
  }
}

void tse_yield_stats(int* stops_budget, int* stops_deadline, int* stops_cap, int* natural,
                     int* checked) {
  *stops_budget   = static_cast<int>(g_yield_stops[kStopBudget]);
  *stops_cap      = static_cast<int>(g_yield_stops[kStopCap]);
  *stops_deadline = static_cast<int>(g_yield_stops[kStopDeadline]);
  *natural        = static_cast<int>(g_yield_stops[kStopNone]);
  *checked        = g_yield_checked;
}

void tse_exhaustive_stats(int* checked, int* soft_checked, int* failed) {
  *checked      = g_exhaustive_checked;
  *soft_checked = g_exhaustive_soft;
  *failed       = g_exhaustive_failed;
  fprintf(stdout,
          "tse_ref: %llu threshold rounds, %llu entries pruned by rounds, %llu clamps, "
          "%llu unordered children, soft stops %llu without a leaf and %llu after one leaf\n",
          static_cast<unsigned long long>(g_rounds), static_cast<unsigned long long>(g_round_prunes),
          static_cast<unsigned long long>(g_clamps), static_cast<unsigned long long>(g_unordered),
          static_cast<unsigned long long>(g_soft_stop_no_leaf),
          static_cast<unsigned long long>(g_soft_stop_one_leaf));
  const char* kind[4] = {"", "deadline", "budget", "cap"};
  const char* where[3] = {"in phase 1", "at the switch", "in phase 2"};
  fprintf(stdout,
          "tse_ref: phases: %llu switches, %llu phase 1 ending at its first leaf, %llu phase-1 "
          "round prunes, unordered children %llu in phase 1 and %llu in phase 2\n",
          static_cast<unsigned long long>(g_switches),
          static_cast<unsigned long long>(g_first_leaf_phase),
          static_cast<unsigned long long>(g_phase1_prunes),
          static_cast<unsigned long long>(g_unordered_by[1]),
          static_cast<unsigned long long>(g_unordered_by[2]));
  for (int w = 0; w < 3; w++)
    fprintf(stdout, "tse_ref: phases: soft stops %s: %llu %s, %llu %s, %llu %s\n", where[w],
            static_cast<unsigned long long>(g_stops[w][1]), kind[1],
            static_cast<unsigned long long>(g_stops[w][2]), kind[2],
            static_cast<unsigned long long>(g_stops[w][3]), kind[3]);
  fprintf(stdout, "tse_ref: phases: targets");
  for (int t = 1; t < kTargetCount; t++)
    fprintf(stdout, " %llu", static_cast<unsigned long long>(g_targets[t]));
  fprintf(stdout,
          "; checks: %d phase 1 against the hard search, %d against the single-phase search, "
          "%d stopped leaves against exhaustive ML\n",
          g_hard_checked, g_single_checked, g_stopped_checked);
  fprintf(stdout,
          "tse_ref: above eight levels: %d leaves and %d max-log metric sets against exhaustive "
          "search, %d and %d of them over 65,536 leaves, %d and %d with 16-QAM or 64-QAM\n",
          g_deep_checked, g_deep_soft, g_eight_checked, g_eight_soft, g_deep_qam, g_deep_qam_soft);
  fprintf(stdout,
          "tse_ref: phases: unlimited soft searches took %llu passes in phase 1 and %llu in all, "
          "against %llu for the single-phase search\n",
          static_cast<unsigned long long>(g_unlimited_passes[0]),
          static_cast<unsigned long long>(g_unlimited_passes[1]),
          static_cast<unsigned long long>(g_unlimited_passes[2]));
}

}  // extern "C"
