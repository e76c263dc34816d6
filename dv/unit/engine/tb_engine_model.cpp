// Engine testbench: one task through the model, and directed tasks found by the model's trace
#include <algorithm>
#include <cstring>
#include <random>
#include <vector>

#include "../../model/dsd_model.h"

#if __has_include("svdpi.h")
#include "svdpi.h"
#else
typedef uint32_t svBitVecVal;
#endif

namespace {

int words_of(int bits) { return (bits + 31) / 32; }

dsd::Task read_task(const svBitVecVal* bits) {
  int task_words = words_of(dsd::task_bits());
  std::vector<uint32_t> in(size_t(task_words), 0);
  for (int w = 0; w < task_words; w++) in[size_t(w)] = bits[w];
  int spare = task_words * 32 - dsd::task_bits();
  if (spare) in.back() &= ~0u >> spare;
  return dsd::unpack_task(in.data());
}

// Events of the directed cases; the numbers are shared with tb_engine.sv
enum Event {
  kClimbTwo = 0,
  kClimbThree = 1,
  kStaleSibling = 2,
  kOtherRow = 3,
  kOtherEnumerator = 4,
  kQpskAllPass = 5,
  kT1EqualsNt = 6,
  kSingleLevel = 7,
  kTwoLevels = 8,
  kFourLevels = 9,
  kLimitOnClimb = 10,
  kValidAtLevel2 = 11,
  kDroppedClimb = 12,
  kTieRegion = 13,
  kOwnFail = 14,
  kOwnLeaf = 15,
  kApriExtension = 16,
  kStartAtNt = 17,
  kStartCapped = 18,
  kStartRetrace = 19,
  kNuBelowD = 20,
  kSkipBelow = 21,
  kThrSaturated = 22,
  kReachSaturated = 23,
  kEventCount = 24
};

constexpr int kDen[4] = {2, 10, 42, 170};

int factor_of(int mod, int weight) {
  int64_t gap = int64_t(weight) * kDen[mod] - 128;
  if (gap <= 0) return 65535;
  return int(std::min<int64_t>((2 * 2048 * int64_t(weight) * kDen[mod] + gap) / (2 * gap), 65535));
}

int draw(std::mt19937& rng, int low, int high) { return low + int(rng() % unsigned(high - low + 1)); }

void fill_level(std::mt19937& rng, dsd::Task& t, int k, int mod) {
  int side = dsd::mod_side(mod);
  t.level_mod[k] = mod;
  t.alphabet[k] = 1 << mod;
  t.weight[k] = draw(rng, 64, 6400);
  t.factor[k] = factor_of(mod, t.weight[k]);
  t.ybar[k].re = draw(rng, -side * 1024, side * 1024);
  t.ybar[k].im = draw(rng, -side * 1024, side * 1024);
}

int stage2_budget(const dsd::Task& t) {
  int sum = 0;
  for (int i = t.nt - t.ns + 1; i <= t.nt; i++) sum += t.b[i - 1] * (t.nt + 1 - i);
  return sum;
}

// A plain task of nt levels, every level of mod or of random modulations when mod < 0
dsd::Task plain_task(std::mt19937& rng, int nt, int mod, int t1) {
  dsd::Task t;
  t.nt = nt;
  t.ns = nt;
  for (int k = 0; k < nt; k++) fill_level(rng, t, k, mod >= 0 ? mod : draw(rng, 0, 3));
  for (int j = 1; j < nt; j++)
    for (int k = 0; k < j; k++) {
      t.rbar[dsd::rbar_index(k, j)].re = draw(rng, -1500, 1500);
      t.rbar[dsd::rbar_index(k, j)].im = draw(rng, -1500, 1500);
    }
  t.t1 = t1;
  t.s1_limit = t1;
  for (int i = 0; i < nt; i++) t.b[i] = draw(rng, 1, 4);
  t.cap = t1 + stage2_budget(t);
  t.lmax = draw(rng, 200, 3000);
  return t;
}

// Four levels, two desired and two interferers, decided; level 2 is interferer 0
dsd::Task decided_task(std::mt19937& rng, bool drop_level2) {
  dsd::Task t = plain_task(rng, 4, -1, draw(rng, 8, 30));
  t.ns = 2;
  for (int k = 2; k < 4; k++) {
    t.level_interferer[k] = true;
    t.level_index[k] = k - 2;
    int grid = draw(rng, 1, 3);
    int decided = draw(rng, 0, grid);
    fill_level(rng, t, k, grid);
    t.alphabet[k] = 1 << decided;
    t.weight[k] = draw(rng, 64, 6400);
    t.factor[k] = factor_of(grid, t.weight[k]);
  }
  if (drop_level2) {
    // The QR unit leaves a dropped level's row, column, weight and factor at 0
    t.drop[2] = true;
    t.ybar[2] = dsd::Cplx();
    t.weight[2] = 0;
    t.factor[2] = 0;
    for (int k = 0; k < 2; k++) t.rbar[dsd::rbar_index(k, 2)] = dsd::Cplx();
    t.rbar[dsd::rbar_index(2, 3)] = dsd::Cplx();
  }
  t.s1_limit = t.t1;
  t.cap = t.t1 + stage2_budget(t);
  return t;
}

// An extended run with one or two interferers over a candidate set of two or more
dsd::Task extended_task(std::mt19937& rng) {
  int ni = draw(rng, 1, 2);
  int ns = draw(rng, 1, 4 - ni);
  dsd::Task t = plain_task(rng, ns + ni, -1, draw(rng, 12, 30));
  t.ns = ns;
  for (int k = ns; k < t.nt; k++) {
    int cand = 0;
    while (__builtin_popcount(unsigned(cand)) < 2) cand = draw(rng, 3, 15);
    int grid = 31 - __builtin_clz(unsigned(cand));
    fill_level(rng, t, k, grid);
    t.alphabet[k] = cand;
    t.level_interferer[k] = true;
    t.level_index[k] = k - ns;
  }
  t.run = dsd::kRunExtended;
  t.cap = t.t1 + stage2_budget(t);
  t.s1_limit = dsd::run_s1_limit(dsd::kKindExtended, t.t1, t.cap, t.nt, ns, 0);
  return t;
}

// The order-versus-value tie of a 16-QAM leaf: w = 100, f = 2050, I centre ±2047
dsd::Task tie_task(std::mt19937& rng) {
  int nt = draw(rng, 1, 2);
  dsd::Task t = plain_task(rng, nt, -1, 20);
  t.level_mod[0] = 1;
  t.alphabet[0] = 0x2;
  t.weight[0] = 12800;
  t.factor[0] = 2050;
  t.ybar[0].re = rng() % 2 ? 2047 : -2047;
  t.ybar[0].im = 1024 * (2 * draw(rng, 0, 3) - 3);
  if (nt == 2) t.rbar[dsd::rbar_index(0, 1)] = dsd::Cplx();
  t.b[nt - 1] = 4;
  t.cap = t.t1 + stage2_budget(t);
  t.lmax = 6400;
  return t;
}

// A plain task whose counter level lk keeps b paths while level lk - 1 keeps none
dsd::Task skip_below_task(std::mt19937& rng) {
  int nt = draw(rng, 2, 4);
  dsd::Task t = plain_task(rng, nt, -1, draw(rng, 8, 40));
  int lk = draw(rng, 1, nt - 1);
  t.b[nt - lk] = 0;
  t.cap = t.t1 + stage2_budget(t);
  return t;
}

// A plain task of four levels with large weights and every centre near its clamp,
// so that d alone comes near 2^24 - 1; L_max is drawn over its whole field
dsd::Task far_task(std::mt19937& rng) {
  dsd::Task t = plain_task(rng, 4, -1, draw(rng, 8, 40));
  for (int k = 0; k < t.nt; k++) {
    int reach = (dsd::mod_side(t.level_mod[k]) + 8) * 1024;
    t.weight[k] = draw(rng, 32768, 65535);
    t.factor[k] = factor_of(t.level_mod[k], t.weight[k]);
    t.ybar[k].re = (rng() % 2 ? 1 : -1) * draw(rng, reach - 2048, reach - 1);
    t.ybar[k].im = (rng() % 2 ? 1 : -1) * draw(rng, reach - 2048, reach - 1);
  }
  t.lmax = draw(rng, 200, 65535);
  return t;
}

// Random a-priori values on the desired levels, a quarter of them zero, at a random scale
void add_priors(std::mt19937& rng, dsd::Task& t) {
  t.apri = true;
  int scale = draw(rng, 1, 255);
  for (int k = 0; k < t.ns; k++)
    for (int q = 0; q < dsd::mod_bits(t.level_mod[k]); q++)
      t.apri_llr[k][q] = rng() % 4 == 0 ? 0 : draw(rng, -127, 127) * scale;
}

// Replays the stage-1 trace and marks the events it shows
void events_of(const dsd::Task& t, bool hit[kEventCount]) {
  std::fill(hit, hit + kEventCount, false);
  dsd::SearchTrace tr;
  tr.log_nodes = true;
  dsd::EngineOut out = dsd::run_engine(t, &tr);
  const int nt = t.nt;
  hit[kSingleLevel] = nt == 1 && tr.s1_visits == 1;
  hit[kTwoLevels] = nt == 2 && tr.have_leaf;
  hit[kFourLevels] = nt == 4 && tr.have_leaf;
  hit[kT1EqualsNt] = nt > 1 && t.s1_limit == nt && tr.s1_visits == nt && out.result.s1_cap_hit;
  hit[kLimitOnClimb] = tr.s1_stop == dsd::kS1StopLimitClimb && out.result.s1_cap_hit;
  hit[kValidAtLevel2] = nt == 4 && !t.drop[2] && ((tr.s1_valid >> 2) & 1);

  // Start path: at T1 = NT, with the limit inside the search that follows, and its leaf
  // reached again by the search and failing at its own metric
  hit[kStartAtNt] = tr.start_visits > 0 && t.s1_limit == nt;
  hit[kStartCapped] = tr.start_visits > 0 && out.result.s1_cap_hit && tr.s1_visits > tr.start_visits;
  const dsd::NodeVisit* start_leaf = nullptr;
  for (const dsd::NodeVisit& v : tr.nodes) {
    if (v.stage != 1) continue;
    if (v.start && v.level == 0) start_leaf = &v;
    if (!v.start && start_leaf && v.level == 0 && !v.passed && v.index_re == start_leaf->index_re &&
        v.index_im == start_leaf->index_im && v.metric == start_leaf->metric)
      hit[kStartRetrace] = true;
  }

  // A counter path below d that keeps a bit, so that bit's ν lies below d and Δ < 0 elsewhere
  bool below = false;
  for (int k = 0; k < t.ns; k++)
    for (int q = 0; q < dsd::mod_bits(t.level_mod[k]); q++)
      below |= !out.result.missing[k][q] && out.result.delta[k][q] < 0;
  hit[kNuBelowD] = tr.priors && out.result.counter_beat_ml && below;

  bool have = false;
  uint32_t radius = 0;
  bool valid[dsd::kMaxLayers] = {};
  bool kept_below[dsd::kMaxLayers] = {};
  int last_mod[dsd::kMaxLayers] = {};
  int last_re[dsd::kMaxLayers] = {};
  int passes[dsd::kMaxLayers] = {};
  auto stale_read = [&](int from, int to) {
    for (int l = from + 1; l < to; l++)
      if (valid[l] && kept_below[l]) hit[kStaleSibling] = true;
  };
  int level = -1;
  const dsd::NodeVisit* last = nullptr;
  for (const dsd::NodeVisit& v : tr.nodes) {
    if (v.stage != 1) continue;
    // A step back to the level of a node with A > 0, after it failed or after a leaf
    if (last && v.climb_from == last->level && v.level == last->level && last->penalty > 0) {
      if (!last->passed) hit[kOwnFail] = true;
      if (last->level == 0 && last->passed && v.passed) hit[kOwnLeaf] = true;
    }
    last = &v;
    int k = v.level;
    level = k;
    if (v.climb_from >= 0) {
      int span = 0;
      for (int l = v.climb_from + 1; l <= k; l++)
        if (!t.drop[l]) span++;
      if (span == 2) hit[kClimbTwo] = true;
      if (span == 3) hit[kClimbThree] = true;
      for (int l = v.climb_from + 1; l < k; l++)
        if (t.drop[l]) hit[kDroppedClimb] = true;
      stale_read(v.climb_from, k);
      if (v.mod == last_mod[k] && v.index_re != last_re[k]) hit[kOtherRow] = true;
      if (v.mod != last_mod[k] && (t.alphabet[k] & (t.alphabet[k] - 1))) hit[kOtherEnumerator] = true;
    }
    if (v.first) passes[k] = 0;
    if (v.passed) passes[k]++;
    if (k > 0 && t.level_mod[k] == 0 && passes[k] == 4) hit[kQpskAllPass] = true;
    last_mod[k] = v.mod;
    last_re[k] = v.index_re;
    valid[k] = v.ahead;
    kept_below[k] = v.ahead && have && v.ahead_metric < radius;
    if (k == 0 && v.passed) {
      have = true;
      radius = v.metric;
    }
  }
  if (tr.s1_stop == dsd::kS1StopExhausted && level >= 0) stale_read(level, nt);

  // A counter path's extension that took the a-priori point over the nearest one. An
  // extension follows its parent's visit one level down and starts from its metric.
  const dsd::NodeVisit* parent = nullptr;
  for (const dsd::NodeVisit& v : tr.nodes) {
    if (v.stage != 2) continue;
    if (parent && parent->level > v.level && v.parent == parent->metric) {
      std::vector<dsd::Child> children =
          dsd::level_children(v.centre, t.level_mod[v.level], t.alphabet[v.level], t.factor[v.level], t.weight[v.level]);
      if (!children.empty() && (children[0].index_re != v.index_re || children[0].index_im != v.index_im))
        hit[kApriExtension] = true;
    }
    parent = &v;
  }
  // Stage 2 ends every path of a counter level and the level below keeps none
  auto kept = [&](int k) { return std::min(t.b[nt - 1 - k], dsd::mod_bits(t.level_mod[k])); };
  if (tr.have_leaf && !out.result.s2_cap_hit)
    for (int k = 1; k < t.ns; k++)
      if (!t.drop[k] && !t.drop[k - 1] && kept(k) > 0 && kept(k - 1) == 0) hit[kSkipBelow] = true;

  // A counter path whose branch threshold d + L_max + reach saturates at 2^24 - 1, with d
  // itself below it
  hit[kThrSaturated] = tr.have_leaf && tr.counter_paths > 0 && tr.d_ml < dsd::kMetricMax &&
                       uint64_t(tr.d_ml) + uint64_t(t.lmax) > dsd::kMetricMax;

  // The same through the reach alone: d + L_max does not pass 2^24 - 1, and a counter level
  // has a path bit below it whose agreement s_b L_A takes the sum past it. Without a cap
  // hit in stage 2 every kept path of every level was started.
  if (tr.have_leaf && tr.priors && !out.result.s2_cap_hit && uint64_t(tr.d_ml) + uint64_t(t.lmax) <= dsd::kMetricMax) {
    int64_t room = int64_t(dsd::kMetricMax) - int64_t(tr.d_ml) - int64_t(t.lmax);
    int64_t below = 0;
    for (int k = 0; k < t.ns; k++) {
      if (t.drop[k]) continue;
      int kept = std::min(t.b[nt - 1 - k], dsd::mod_bits(t.level_mod[k]));
      if (kept > 0 && below > room) hit[kReachSaturated] = true;
      if (t.level_interferer[k]) continue;
      int label = dsd::label_of_indices(t.level_mod[k], tr.index_re[k], tr.index_im[k]);
      for (int q = 0; q < dsd::mod_bits(t.level_mod[k]); q++) {
        int llr = t.apri_llr[k][q];
        below = std::max<int64_t>(below, ((label >> q) & 1) ? -llr : llr);
      }
    }
  }

  // The visited leaf of the best path has a sibling with a lower increment
  if (tr.have_leaf && t.level_mod[0] == 1) {
    std::vector<dsd::Child> children =
        dsd::level_children(tr.centre[0], t.level_mod[0], t.alphabet[0], t.factor[0], t.weight[0]);
    uint32_t best = children.empty() ? 0 : children[0].increment;
    for (const dsd::Child& c : children) best = std::min(best, c.increment);
    hit[kTieRegion] = !children.empty() && children[0].index_re == tr.index_re[0] &&
                      children[0].index_im == tr.index_im[0] && children[0].increment > best;
  }
}

dsd::Task draw_for(std::mt19937& rng, int event) {
  switch (event) {
    case kClimbThree:
    case kFourLevels: return plain_task(rng, 4, -1, draw(rng, 8, 40));
    case kOtherEnumerator: return extended_task(rng);
    case kQpskAllPass: return plain_task(rng, draw(rng, 2, 4), 0, draw(rng, 10, 40));
    case kT1EqualsNt: {
      int nt = draw(rng, 2, 4);
      return plain_task(rng, nt, -1, nt);
    }
    case kSingleLevel: return plain_task(rng, 1, -1, draw(rng, 1, 20));
    case kTwoLevels: return plain_task(rng, 2, -1, draw(rng, 2, 20));
    case kLimitOnClimb: {
      int nt = draw(rng, 2, 4);
      return plain_task(rng, nt, -1, draw(rng, nt, nt + 8));
    }
    case kValidAtLevel2: return decided_task(rng, false);
    case kDroppedClimb: return decided_task(rng, true);
    case kTieRegion: return tie_task(rng);
    case kStartAtNt: {
      int nt = draw(rng, 1, 4);
      dsd::Task t = plain_task(rng, nt, -1, nt);
      add_priors(rng, t);
      return t;
    }
    case kStartCapped:
    case kNuBelowD: {
      int nt = draw(rng, 2, 4);
      dsd::Task t = plain_task(rng, nt, -1, draw(rng, nt, nt + 6));
      add_priors(rng, t);
      return t;
    }
    case kOwnFail:
    case kOwnLeaf:
    case kStartRetrace:
    case kApriExtension: {
      dsd::Task t = plain_task(rng, draw(rng, 1, 4), -1, draw(rng, 8, 40));
      add_priors(rng, t);
      return t;
    }
    case kSkipBelow: return skip_below_task(rng);
    case kThrSaturated: {
      dsd::Task t = far_task(rng);
      if (rng() % 2) add_priors(rng, t);
      return t;
    }
    case kReachSaturated: {
      // Strong priors and a small L_max widen the window of d that the reach alone can push over
      dsd::Task t = far_task(rng);
      add_priors(rng, t);
      int scale = draw(rng, 128, 255);
      for (int k = 0; k < t.ns; k++)
        for (int q = 0; q < dsd::mod_bits(t.level_mod[k]); q++)
          if (t.apri_llr[k][q] != 0) t.apri_llr[k][q] = draw(rng, -127, 127) * scale;
      t.lmax = draw(rng, 200, 1000);
      return t;
    }
    default: return plain_task(rng, draw(rng, 2, 4), -1, draw(rng, 8, 40));
  }
}

}  // namespace

extern "C" {

// Returns 1 when the run parks; the result is then all zero apart from the copied fields
int tb_engine_model_run(const svBitVecVal* task_in, svBitVecVal* result, svBitVecVal* park) {
  dsd::EngineOut out = dsd::run_engine(read_task(task_in));
  std::memset(result, 0, sizeof(svBitVecVal) * size_t(words_of(dsd::result_bits())));
  std::memset(park, 0, sizeof(svBitVecVal) * size_t(words_of(dsd::park_bits())));
  dsd::pack_result(out.result, result);
  dsd::pack_park(out.park, park);
  return out.parked ? 1 : 0;
}

// 1 when the model's trace of the task shows the event
int tb_engine_event(const svBitVecVal* task_in, int event) {
  if (event < 0 || event >= kEventCount) return 0;
  bool hit[kEventCount];
  events_of(read_task(task_in), hit);
  return hit[event] ? 1 : 0;
}

// Draws random tasks from the seed until one shows the event; returns 0 when none did
int tb_engine_find(int event, int seed, svBitVecVal* task_out) {
  std::memset(task_out, 0, sizeof(svBitVecVal) * size_t(words_of(dsd::task_bits())));
  if (event < 0 || event >= kEventCount) return 0;
  std::mt19937 rng(uint32_t(seed) * 2654435761u + uint32_t(event));
  for (int tries = 0; tries < 200000; tries++) {
    dsd::Task t = draw_for(rng, event);
    bool hit[kEventCount];
    events_of(t, hit);
    if (!hit[event]) continue;
    dsd::pack_task(t, task_out);
    return 1;
  }
  return 0;
}
}
