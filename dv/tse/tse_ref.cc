// ============================================================================
// tse_ref.cc : Tree search reference, load generator, exhaustive check
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cmath>
#include <random>
#include <vector>

#include "svdpi.h"

namespace {

// ============================================================================
// Formats
// ============================================================================

constexpr int      kLevels   = 8;
constexpr int      kStreams  = 4;
constexpr int      kZWidth   = 28;
constexpr int      kCWidth   = 20;
constexpr int      kGWidth   = 22;
constexpr int      kAWidth   = 24;
constexpr int      kPassW    = 24;
constexpr int      kPedW     = 40;
constexpr uint64_t kPedMax   = (uint64_t(1) << kPedW) - 1;

enum Mode {
  kModeSmall     = 0,
  kModeMixed     = 1,
  kModeTinyG     = 2,
  kModeTies      = 3,
  kModeExtreme   = 4,
  kModeCount     = 5
};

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
// Search problem
// ============================================================================

struct Tag {
  uint64_t slot, sym, vec, desc_slot, bank, pool_sel, chan_bad, t_slot;
};

struct Problem {
  int     levels;
  int     bits[kLevels];
  int64_t g[kStreams];
  int64_t a[6][2];
  int64_t an[6][2];
  int64_t center[kLevels];
  int64_t resid[kLevels];
  int     soft_en;
  uint64_t clip[kStreams];
  int     cap;
  int     cap_en;
  int     perm[kStreams];
  Tag     tag;
};

int g_load_width = 0;
int g_head_width = 0;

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

Problem unpack(const svBitVecVal* bits) {
  Problem   p{};
  BitReader r{bits, g_load_width};
  p.levels = static_cast<int>(r.take(4));
  for (int l = kLevels - 1; l >= 0; l--) p.bits[l] = static_cast<int>(r.take(3));
  for (int k = kStreams - 1; k >= 0; k--) p.g[k] = static_cast<int64_t>(r.take(kGWidth));
  for (int q = 5; q >= 0; q--)
    for (int part = 1; part >= 0; part--) p.a[q][part] = r.take_signed(kAWidth);
  for (int q = 5; q >= 0; q--)
    for (int part = 1; part >= 0; part--) p.an[q][part] = r.take_signed(kAWidth);
  for (int l = kLevels - 1; l >= 0; l--) p.center[l] = r.take_signed(kCWidth);
  for (int l = kLevels - 1; l >= 0; l--) p.resid[l] = r.take_signed(kZWidth);
  p.soft_en = static_cast<int>(r.take(1));
  for (int k = kStreams - 1; k >= 0; k--) p.clip[k] = r.take(kPedW);
  p.cap     = static_cast<int>(r.take(16));
  p.cap_en  = static_cast<int>(r.take(1));
  for (int k = kStreams - 1; k >= 0; k--) p.perm[k] = static_cast<int>(r.take(2));
  read_tag(r, p.tag);
  if (r.pos != 0) {
    fprintf(stderr, "tse_ref: load layout mismatch, %d bits left\n", r.pos);
    exit(2);
  }
  return p;
}

void pack(const Problem& p, svBitVecVal* bits) {
  BitWriter w{bits, g_load_width};
  w.put(p.levels, 4);
  for (int l = kLevels - 1; l >= 0; l--) w.put(p.bits[l], 3);
  for (int k = kStreams - 1; k >= 0; k--) w.put(p.g[k], kGWidth);
  for (int q = 5; q >= 0; q--)
    for (int part = 1; part >= 0; part--) w.put(p.a[q][part], kAWidth);
  for (int q = 5; q >= 0; q--)
    for (int part = 1; part >= 0; part--) w.put(p.an[q][part], kAWidth);
  for (int l = kLevels - 1; l >= 0; l--) w.put(p.center[l], kCWidth);
  for (int l = kLevels - 1; l >= 0; l--) w.put(p.resid[l], kZWidth);
  w.put(p.soft_en, 1);
  for (int k = kStreams - 1; k >= 0; k--) w.put(p.clip[k], kPedW);
  w.put(p.cap, 16);
  w.put(p.cap_en, 1);
  for (int k = kStreams - 1; k >= 0; k--) w.put(p.perm[k], 2);
  write_tag(w, p.tag);
}

// ============================================================================
// Metric and updates, as in the tree search section of the specification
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

int pair_of(int lower, int upper) {
  static const int table[4][4] = {
      {-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}, {-1, -1, -1, -1}};
  return table[lower][upper];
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

uint64_t ped_add(uint64_t parent, int64_t diff) {
  uint64_t square = static_cast<uint64_t>(diff * diff) >> 12;
  if (square > kPedMax) square = kPedMax;
  uint64_t total = parent + square;
  return total > kPedMax ? kPedMax : total;
}

int64_t point_of(int index, int bits) { return 2 * index - ((1 << bits) - 1); }

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

struct Order {
  int hi, lo;
  bool last_up;
  int index() const { return last_up ? hi : lo; }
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

typedef uint64_t Path;  // six bits per level, level 7 most significant

Path with_index(Path path, int level, int index) {
  path &= ~(Path(63) << (6 * level));
  return path | (Path(index) << (6 * level));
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
  int64_t d_best = z - g * point_of(best, bits);
  Order   order{best, best, d_best < 0};
  int64_t s_best = point_of(best, bits);
  ch.ordered     = g == 0 || ((best == top || z - g * (s_best + 1) <= 0) &&
                          (best == 0 || z - g * (s_best - 1) >= 0));
  ch.best       = best;
  ch.best_ped   = ped_add(x.ped, d_best);
  ch.best_vec   = x.own;
  fix_point(p, ch.best_vec, l, point_of(best, bits));
  ch.second_exists = next_point(order, bits, ch.second);
  if (ch.second_exists) {
    int64_t s     = point_of(ch.second.index(), bits);
    ch.second_ped = ped_add(x.ped, z - g * s);
    ch.second_vec = x.own;
    fix_point(p, ch.second_vec, l, s);
  }
  return ch;
}

struct Outcome {
  uint64_t radius;
  bool     leaf;
  Path     best;
  uint64_t passes;
  bool     deadline_stop;
  bool     budget_stop;
  int64_t  t_end;
  int64_t  t_first_leaf;
};

// Sequential search with the engine's slot timing
Outcome search(const Problem& p, int ctx, int64_t t_load, int64_t t_deadline, int64_t t_budget) {
  Outcome out{kPedMax, false, 0, 0, false, false, -1, -1};
  Entry   buffer[kLevels] = {};
  bool    forward_valid   = true;
  Node    forward{p.levels, 0, 0, {}};
  for (int l = 0; l < kLevels; l++) {
    forward.own.z[l] = p.resid[l];
    forward.own.c[l] = p.center[l];
  }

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
    if (!has_node || stop) {
      out.t_end         = t;
      out.deadline_stop = has_node && deadline;
      out.budget_stop   = has_node && !deadline;
      break;
    }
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
    int  lx      = x.level;
    int  l       = lx - 1;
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

    // Leaf rule
    uint64_t radius    = out.radius;
    bool     accept    = false;
    uint64_t leaf_ped  = 0;
    Path     leaf_path = 0;
    if (l <= 0) {
      leaf_ped  = l == 0 ? ch.best_ped : x.ped;
      leaf_path = l == 0 ? with_index(x.path, 0, ch.best) : x.path;
      accept    = !out.leaf || leaf_ped < radius || (leaf_ped == radius && leaf_path < out.best);
    }
    uint64_t new_radius = accept ? leaf_ped : radius;
    if (accept) {
      if (!out.leaf) out.t_first_leaf = t + 4;
      out.leaf   = true;
      out.radius = leaf_ped;
      out.best   = leaf_path;
    }
    uint64_t bound     = radius;
    uint64_t new_bound = new_radius;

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

    // Pruning by the new radius
    for (int m = 0; m < kLevels; m++) {
      Entry& e = buffer[m];
      if (written[m] || !e.valid) continue;
      uint64_t key = e.ordered ? e.ped : e.parent_ped;
      if (key > new_radius) e.valid = false;
    }
    t += 4;
  }
  if (!out.leaf) out.best = 0;
  return out;
}

// ============================================================================
// Exhaustive search under the same metric
// ============================================================================

void exhaustive_walk(const Problem& p, int level, uint64_t ped, Path path, const Vec& v,
                     uint64_t& best_ped, Path& best_path, bool& found) {
  if (level < 0) {
    if (!found || ped < best_ped || (ped == best_ped && path < best_path)) {
      found     = true;
      best_ped  = ped;
      best_path = path;
    }
    return;
  }
  int bits = p.bits[level];
  for (int i = 0; i < (1 << bits); i++) {
    int64_t  s = point_of(i, bits);
    uint64_t t = ped_add(ped, v.z[level] - p.g[level >> 1] * s);
    Vec      child = v;
    fix_point(p, child, level, s);
    exhaustive_walk(p, level - 1, t, with_index(path, level, i), child, best_ped, best_path, found);
  }
}

uint64_t leaf_count(const Problem& p) {
  uint64_t count = 1;
  for (int l = 0; l < p.levels; l++) count <<= p.bits[l];
  return count;
}

// ============================================================================
// Load generator
// ============================================================================

std::mt19937_64 g_rng;

double uniform(double lo, double hi) {
  return std::uniform_real_distribution<double>(lo, hi)(g_rng);
}

int uniform_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(g_rng); }

int64_t round_to(double value, int frac) { return std::llround(value * std::ldexp(1.0, frac)); }

int pam_i(int modulation) { return modulation <= 1 ? 1 : modulation; }
int pam_q(int modulation) { return modulation == 0 ? 0 : pam_i(modulation); }

// Coupling of level m by level j, in the real domain
double coupling(const double a[6][2], int m, int j) {
  int q = pair_of(m >> 1, j >> 1);
  if (j & 1) return (m & 1) ? a[q][0] : a[q][1];
  return (m & 1) ? -a[q][1] : a[q][0];
}

int g_exhaustive_checked = 0;
int g_exhaustive_failed  = 0;
int g_reported           = 0;

Problem generate(int mode) {
  Problem p{};
  int     streams = uniform_int(1, 4);
  p.levels        = 2 * streams;
  int modulation[kStreams];
  for (int k = 0; k < kStreams; k++) {
    if (mode == kModeSmall || mode == kModeTies) modulation[k] = uniform_int(0, 2);
    else modulation[k] = uniform_int(0, 6);
    if (k >= streams) modulation[k] = uniform_int(0, 6);
  }
  // BPSK beside 4096-QAM
  if (mode == kModeMixed && streams >= 2 && uniform_int(0, 3) == 0) {
    modulation[0] = 0;
    modulation[1] = 6;
  }
  for (int k = 0; k < kStreams; k++) {
    p.bits[2 * k + 1] = pam_i(modulation[k]);
    p.bits[2 * k]     = pam_q(modulation[k]);
  }

  if (mode == kModeExtreme) {
    for (int k = 0; k < kStreams; k++) p.g[k] = static_cast<int64_t>(g_rng() & 0x3FFFFF);
    for (int q = 0; q < 6; q++)
      for (int part = 0; part < 2; part++) {
        p.a[q][part]  = saturate(static_cast<int64_t>(g_rng() % (1 << 24)) - (1 << 23), kAWidth);
        p.an[q][part] = saturate(static_cast<int64_t>(g_rng() % (1 << 24)) - (1 << 23), kAWidth);
        if (uniform_int(0, 1)) {
          p.a[q][part] >>= uniform_int(4, 16);
          p.an[q][part] >>= uniform_int(4, 16);
        }
      }
    for (int l = 0; l < kLevels; l++) {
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
      for (int q = 0; q < 6; q++)
        for (int part = 0; part < 2; part++) {
          p.a[q][part]  = uniform_int(0, 1) ? 1 : -1;
          p.an[q][part] = uniform_int(0, 1) ? 1 : -1;
        }
      for (int l = 0; l < kLevels; l++) {
        int64_t step = uniform_int(0, 3);
        p.resid[l]   = uniform_int(0, 1) ? (int64_t(1) << 27) - 1 - step : -(int64_t(1) << 27) + step;
        p.center[l]  = uniform_int(0, 1) ? (int64_t(1) << 19) - 1 - step : -(int64_t(1) << 19) + step;
      }
    }
  } else {
    // Channel gains and couplings in the real domain
    double g[kStreams];
    double a[6][2];
    for (int k = 0; k < kStreams; k++) {
      if (mode == kModeTinyG) g[k] = uniform_int(0, 1) ? uniform(1.0, 64.0) / 65536.0 : uniform(0.2, 4.0);
      else if (mode == kModeTies) g[k] = uniform_int(1, 3) * 0.5;
      else g[k] = uniform(0.2, 4.0);
      p.g[k] = round_to(g[k], 16);
      g[k]   = std::ldexp(static_cast<double>(p.g[k]), -16);
    }
    for (int q = 0; q < 6; q++) {
      static const int lower_of[6] = {0, 0, 0, 1, 1, 2};
      double            gl          = g[lower_of[q]];
      for (int part = 0; part < 2; part++) {
        double value;
        if (mode == kModeTies) value = 0.5 * uniform_int(-2, 2) * gl;
        else if (mode == kModeTinyG) value = uniform(-1.0, 1.0);
        else value = uniform(-0.5, 0.5) * gl;
        p.a[q][part]  = saturate(round_to(value, 16), kAWidth);
        a[q][part]    = std::ldexp(static_cast<double>(p.a[q][part]), -16);
        p.an[q][part] = saturate(std::llround(static_cast<double>(p.a[q][part]) * 1024.0 /
                                              static_cast<double>(p.g[lower_of[q]])),
                                 kAWidth);
      }
    }

    // Transmitted points and noise
    int    index[kLevels];
    double noise_scale = (mode == kModeSmall) ? uniform(0.0, 1.5) : uniform(0.0, 0.6);
    for (int l = 0; l < kLevels; l++) index[l] = uniform_int(0, (1 << p.bits[l]) - 1);
    for (int m = 0; m < kLevels; m++) {
      double value = g[m >> 1] * point_of(index[m], p.bits[m]);
      for (int j = 0; j < kLevels; j++)
        if ((m >> 1) < (j >> 1)) value += coupling(a, m, j) * point_of(index[j], p.bits[j]);
      if (mode == kModeTies) {
        // Exactly on a point or exactly halfway between two
        value += g[m >> 1] * uniform_int(-1, 1);
        p.resid[m] = saturate(round_to(value, 16), kZWidth);
      } else {
        value += g[m >> 1] * uniform(-1.0, 1.0) * noise_scale * 2.0;
        p.resid[m] = saturate(round_to(value, 16), kZWidth);
      }
      p.center[m] = saturate(std::llround(static_cast<double>(p.resid[m]) * 1024.0 /
                                          static_cast<double>(p.g[m >> 1] ? p.g[m >> 1] : 1)),
                             kCWidth);
      // A center one step off an exact tie reaches the correction boundary
      if (mode == kModeTies) p.center[m] += uniform_int(-1, 1);
    }
  }

  p.soft_en = 0;
  for (int k = 0; k < kStreams; k++) p.clip[k] = g_rng() & kPedMax;
  p.cap_en  = 0;
  p.cap     = 0;
  for (int k = 0; k < kStreams; k++) p.perm[k] = uniform_int(0, 3);
  p.tag.sym       = g_rng() & 0xFFFF;
  p.tag.vec       = g_rng() & 0x3FF;
  p.tag.desc_slot = g_rng() & 1;
  p.tag.bank      = g_rng() & 1;
  p.tag.pool_sel  = g_rng() & 1;
  p.tag.chan_bad  = 0;
  p.tag.t_slot    = g_rng() & 0xFFFFFFFF;
  return p;
}

}  // namespace

// ============================================================================
// DPI-C functions
// ============================================================================

extern "C" {

void tse_init(int seed, int load_width, int head_width) {
  g_rng.seed(static_cast<uint64_t>(seed) * 0x9E3779B97F4A7C15ull + 1);
  g_load_width = load_width;
  g_head_width = head_width;
}

// Random load of the given mode, stop offsets after the load (-1 for none)
void tse_gen_load(int mode, int* actual_mode, svBitVecVal* load, int* deadline_offset,
                  int* budget_offset) {
  if (mode < 0 || mode >= kModeCount) mode = uniform_int(0, kModeCount - 1);
  *actual_mode = mode;
  Problem p = generate(mode);

  *deadline_offset = -1;
  *budget_offset   = -1;
  bool large       = leaf_count(p) > 4096 || mode == kModeExtreme || mode == kModeTinyG;
  int  choice      = uniform_int(0, 9);
  if ((mode == kModeSmall || mode == kModeTies) && !large && choice < 6) {
    // Unlimited search, checked against the exhaustive one
  } else {
    if (choice < 4 || large) *deadline_offset = uniform_int(1, large ? 600 : 200);
    if (choice >= 4 && choice < 7) *budget_offset = uniform_int(1, 120);
    if (choice >= 6) {
      p.cap_en = 1;
      p.cap    = uniform_int(0, 40);
    }
  }
  pack(p, load);
}

// Expected result head, end-of-search cycle and first-leaf cycle
void tse_expect(const svBitVecVal* load, int mode, int ctx, int t_load, int t_deadline,
                int t_budget, svBitVecVal* head, int* t_end, int* t_first_leaf) {
  Problem p   = unpack(load);
  Outcome out = search(p, ctx, t_load, t_deadline, t_budget);
  *t_end        = static_cast<int>(out.t_end);
  *t_first_leaf = static_cast<int>(out.t_first_leaf);

  BitWriter w{head, g_head_width};
  write_tag(w, p.tag);
  for (int k = kStreams - 1; k >= 0; k--) w.put(p.perm[k], 2);
  for (int l = kLevels - 1; l >= 0; l--) w.put((out.best >> (6 * l)) & 63, 6);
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

  // Exhaustive decision for small unlimited searches of consistent problems
  bool unlimited = t_deadline < 0 && t_budget < 0 && !p.cap_en;
  if (unlimited && (mode == kModeSmall || mode == kModeTies) && leaf_count(p) <= 4096) {
    Vec root;
    for (int l = 0; l < kLevels; l++) {
      root.z[l] = p.resid[l];
      root.c[l] = p.center[l];
    }
    uint64_t best_ped  = 0;
    Path     best_path = 0;
    bool     found     = false;
    exhaustive_walk(p, p.levels - 1, 0, 0, root, best_ped, best_path, found);
    g_exhaustive_checked++;
    if (!found || best_ped != out.radius || best_path != out.best) {
      g_exhaustive_failed++;
      if (g_reported++ < 10) {
        fprintf(stderr,
                "tse_ref: exhaustive mismatch (mode %d, slot %llu): search %llu/%012llx, "
                "exhaustive %llu/%012llx\n",
                mode, static_cast<unsigned long long>(p.tag.slot),
                static_cast<unsigned long long>(out.radius),
                static_cast<unsigned long long>(out.best),
                static_cast<unsigned long long>(best_ped),
                static_cast<unsigned long long>(best_path));
      }
    }
  }
}

void tse_exhaustive_stats(int* checked, int* failed) {
  *checked = g_exhaustive_checked;
  *failed  = g_exhaustive_failed;
}

}  // extern "C"
