// Hand-worked cases of the stage-1 look-ahead rule, and the order-versus-value tie region
#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../dsd_model.h"
#include "test_check.h"

using namespace dsd;

namespace {

// QPSK children of a level centred on (p/8, +1) with factor 1, as (I, Q) indices in order:
// (+1, +1), (-1, +1), (+1, -1), (-1, -1). With weight 128·s their increments are
// s·(8-p)², s·(8+p)², s·((8-p)² + 256) and s·((8+p)² + 256) for 0 < p < 8.
constexpr int kChildRe[4] = {1, 0, 1, 0};
constexpr int kChildIm[4] = {1, 1, 0, 0};

struct Step {
  int level;
  int child;  // 0 to 3 as above, or -1 with the indices given
  uint32_t metric;
  bool passed;
  int climb_from;
  int index_re = 0;
  int index_im = 0;
  int mod = 0;
};

Task qpsk_task(int nt, const int* p, const int* scale, int t1) {
  Task t;
  t.nt = nt;
  for (int k = 0; k < nt; k++) {
    t.level_mod[k] = 0;
    t.ybar[k].re = 128 * p[k];
    t.ybar[k].im = 1024;
    t.weight[k] = 128 * scale[k];
    t.factor[k] = 2048;
  }
  t.t1 = t1;
  for (int i = 0; i < kMaxLayers; i++) t.b[i] = 1;
  t.cap = t1 + nt * (nt + 1) / 2;
  t.lmax = 640;
  return t;
}

void check_steps(const Task& t, const std::vector<Step>& want, int stop, bool cap_hit, uint32_t d_ml,
                 const std::string& id, SearchTrace* out = nullptr) {
  SearchTrace tr;
  tr.log_nodes = true;
  EngineOut o = run_engine(t, &tr);
  std::vector<NodeVisit> got;
  for (const NodeVisit& v : tr.nodes)
    if (v.stage == 1) got.push_back(v);
  check(got.size() == want.size(), id + ": " + std::to_string(got.size()) + " visits, expected " +
                                       std::to_string(want.size()));
  for (size_t n = 0; n < std::min(got.size(), want.size()); n++) {
    const Step& s = want[n];
    int re = s.child >= 0 ? kChildRe[s.child] : s.index_re;
    int im = s.child >= 0 ? kChildIm[s.child] : s.index_im;
    const NodeVisit& v = got[n];
    check(v.level == s.level && v.index_re == re && v.index_im == im && v.mod == s.mod && v.metric == s.metric &&
              v.passed == s.passed && v.climb_from == s.climb_from,
          id + ": visit " + std::to_string(n + 1) + " at level " + std::to_string(v.level) + " (" +
              std::to_string(v.index_re) + ", " + std::to_string(v.index_im) + ") metric " +
              std::to_string(v.metric) + " from " + std::to_string(v.climb_from));
  }
  check(tr.s1_stop == stop && o.result.s1_cap_hit == cap_hit && tr.d_ml == d_ml,
        id + ": end " + std::to_string(tr.s1_stop) + ", flag " + std::to_string(o.result.s1_cap_hit) + ", d_ML " +
            std::to_string(tr.d_ml));
  if (out) *out = tr;
}

// Root at p = 5, level 1 at p = 7, leaf at p = 1 with weight 4: the leaf's radius 206 lies
// below level 1's kept sibling (234) but above the root's (169), so the search climbs two
// levels at once. Under the root's second child the leaf fails and both kept siblings are
// at or above the radius.
const int kTwoP[3] = {1, 7, 5};
const int kTwoScale[3] = {4, 1, 1};
const std::vector<Step> kTwoSteps = {
    {2, 0, 9, true, -1},   {1, 0, 10, true, -1},  {0, 0, 206, true, -1},
    {2, 1, 169, true, 0},  {1, 0, 170, true, -1}, {0, 0, 366, false, -1},
};

void test_climbs() {
  Task t = qpsk_task(3, kTwoP, kTwoScale, 100);
  SearchTrace tr;
  check_steps(t, kTwoSteps, kS1StopExhausted, false, 206, "climb over two levels", &tr);
  check(tr.nodes.size() >= 4 && tr.nodes[3].stale == 1, "climb over two levels: the stale sibling of level 1");
  check(tr.nodes.size() >= 2 && tr.nodes[0].ahead && tr.nodes[0].ahead_metric == 169 && tr.nodes[1].ahead &&
            tr.nodes[1].ahead_metric == 234,
        "climb over two levels: look-ahead metrics");

  // The older rule spends three more visits on failing siblings: level 1's second child
  // (234) after the first leaf, then level 1's (394) and the root's third child (265)
  check(tr.s1_visits == 6, "climb over two levels: six visits against nine");

  // One more level at p = 7 between: the first leaf climbs three levels
  const int p4[4] = {1, 7, 7, 5};
  const int s4[4] = {4, 1, 1, 1};
  t = qpsk_task(4, p4, s4, 100);
  check_steps(t,
              {{3, 0, 9, true, -1},
               {2, 0, 10, true, -1},
               {1, 0, 11, true, -1},
               {0, 0, 207, true, -1},
               {3, 1, 169, true, 0},
               {2, 0, 170, true, -1},
               {1, 0, 171, true, -1},
               {0, 0, 367, false, -1}},
              kS1StopExhausted, false, 207, "climb over three levels", &tr);
  check(tr.nodes.size() >= 5 && tr.nodes[4].stale == 2, "climb over three levels: two stale siblings passed over");
}

// Two levels coupled by R̄_01 = 0.375: under the root's first child the leaf centre is
// (0.25, 1) and the leaf costs 288, so the root's third child (265) is kept below the radius
// 297. Under the second child the leaf sits on (+1, +1) and the radius drops to 169, so that
// kept sibling is stale when it is read.
void test_stale_sibling() {
  const int p[2] = {0, 5};
  const int s[2] = {8, 1};
  Task t = qpsk_task(2, p, s, 100);
  t.ybar[0].re = 640;
  t.ybar[0].im = 1408;
  t.ybar[1].re = 640;
  t.rbar[rbar_index(0, 1)].re = 384;
  SearchTrace tr;
  check_steps(t, {{1, 0, 9, true, -1}, {0, 0, 297, true, -1}, {1, 1, 169, true, 0}, {0, 0, 169, true, -1}},
              kS1StopExhausted, false, 169, "stale kept sibling", &tr);
  check(tr.s1_valid == 0x2 && tr.nodes.size() >= 3 && tr.nodes[2].ahead_metric == 265,
        "stale kept sibling: level 1 still valid at 265 when the search ends");
}

// Root at p = 5 above a leaf that costs 441: all four root children pass, every leaf
// below the first fails, and the last child keeps no sibling
void test_every_child_passes() {
  const int p[2] = {1, 5};
  const int s[2] = {9, 1};
  Task t = qpsk_task(2, p, s, 100);
  SearchTrace tr;
  check_steps(t,
              {{1, 0, 9, true, -1},
               {0, 0, 450, true, -1},
               {1, 1, 169, true, 0},
               {0, 0, 610, false, -1},
               {1, 2, 265, true, 0},
               {0, 0, 706, false, -1},
               {1, 3, 425, true, 0},
               {0, 0, 866, false, -1}},
              kS1StopExhausted, false, 450, "QPSK level with every child passing", &tr);
  check(tr.nodes.size() >= 7 && !tr.nodes[6].ahead && tr.s1_valid == 0,
        "QPSK level with every child passing: no sibling after the last");
}

void test_limits() {
  // T1 = NT stops on the climb after the first leaf
  Task t = qpsk_task(3, kTwoP, kTwoScale, 3);
  check_steps(t, std::vector<Step>(kTwoSteps.begin(), kTwoSteps.begin() + 3), kS1StopLimitClimb, true, 206,
              "T1 = NT");

  // The limit on the last climb sets the flag though no kept sibling would pass
  t = qpsk_task(3, kTwoP, kTwoScale, 6);
  check_steps(t, kTwoSteps, kS1StopLimitClimb, true, 206, "limit on a climb");
  t = qpsk_task(3, kTwoP, kTwoScale, 5);
  check_steps(t, std::vector<Step>(kTwoSteps.begin(), kTwoSteps.begin() + 5), kS1StopLimitDescent, true, 206,
              "limit on a descent");
  t = qpsk_task(3, kTwoP, kTwoScale, 7);
  check_steps(t, kTwoSteps, kS1StopExhausted, false, 206, "limit one above the search");

  // A single level ends at the top without the flag, whatever T1
  const int p[1] = {5};
  const int s[1] = {1};
  for (int t1 : {1, 20}) {
    t = qpsk_task(1, p, s, t1);
    check_steps(t, {{0, 0, 9, true, -1}}, kS1StopTop, false, 9, "NT = 1 at T1 = " + std::to_string(t1));
  }
}

// The two-level climb with a dropped interferer level between the root and level 1
void test_dropped_level() {
  const int p[4] = {1, 7, 0, 5};
  const int s[4] = {4, 1, 1, 1};
  Task t = qpsk_task(4, p, s, 20);
  t.ns = 2;
  t.run = kRunDecided;
  t.s1_limit = 20;
  for (int k = 0; k < 4; k++) t.alphabet[k] = 1;
  t.level_interferer[2] = t.level_interferer[3] = true;
  t.level_index[3] = 1;
  t.drop[2] = true;
  t.level_mod[2] = 2;
  t.ybar[2].re = -9000;
  t.weight[2] = 30000;
  t.factor[2] = 4000;
  t.rbar[rbar_index(1, 2)].re = 2000;
  t.rbar[rbar_index(0, 2)].im = -1500;
  t.cap = 20 + 3;
  SearchTrace tr;
  check_steps(t,
              {{3, 0, 9, true, -1},
               {1, 0, 10, true, -1},
               {0, 0, 206, true, -1},
               {3, 1, 169, true, 0},
               {1, 0, 170, true, -1},
               {0, 0, 366, false, -1}},
              kS1StopExhausted, false, 206, "dropped interferer level", &tr);
  check(tr.nodes.size() >= 4 && tr.nodes[3].stale == 1 && !(tr.s1_valid & 0x4),
        "dropped interferer level: climbs over it, its V stays clear");
}

// The chapter's worked example as the root of an extended run, above a leaf that costs 73:
// its children 2 to 4 pass and the QPSK child 4 is the look-ahead of 16-QAM child 3
void test_extended_lookahead() {
  Task t;
  t.nt = 2;
  t.ns = 1;
  t.level_mod[1] = 1;
  t.alphabet[1] = 0x3;
  t.level_interferer[1] = true;
  t.ybar[1].re = 1331;
  t.ybar[1].im = -410;
  t.weight[1] = 64;
  t.factor[1] = 2560;
  t.level_mod[0] = 0;
  t.alphabet[0] = 0x1;
  t.ybar[0].re = 128;
  t.ybar[0].im = 1024;
  t.weight[0] = 192;
  t.factor[0] = 2048;
  t.t1 = 20;
  t.b[1] = 1;
  t.cap = 21;
  t.lmax = 640;
  t.run = kRunExtended;
  t.s1_limit = run_s1_limit(kKindExtended, 20, 21, 2, 1, 0);
  auto root = [](int re, int im, uint32_t metric, int from, int mod) {
    Step s{1, -1, metric, true, from};
    s.index_re = re;
    s.index_im = im;
    s.mod = mod;
    return s;
  };
  SearchTrace tr;
  check_steps(t,
              {root(2, 1, 116, -1, 1),
               {0, 0, 189, true, -1},
               root(3, 1, 155, 0, 1),
               {0, 0, 228, false, -1},
               root(2, 2, 167, 0, 1),
               {0, 0, 240, false, -1},
               root(1, 0, 187, 0, 0),
               {0, 0, 260, false, -1}},
              kS1StopExhausted, false, 189, "look-ahead from another enumerator", &tr);
  check(tr.nodes.size() >= 7 && tr.nodes[4].ahead && tr.nodes[4].ahead_mod == 0 && tr.nodes[6].ahead &&
            tr.nodes[6].ahead_mod == 1 && tr.nodes[6].ahead_metric == 206,
        "look-ahead from another enumerator: QPSK after 16-QAM and back");
}

// A 16-QAM leaf with w = 100 and its factor 2050 (1.001) at c = (2047, 1024): the
// order terms of +3 and +1 on the I axis are both 16, so row 0 (+3) goes first at 6451,
// while +1 costs 6402. Stage 2's flip of b2 finds +1 below d_ML.
void test_tie_region() {
  Task t;
  t.nt = 1;
  t.level_mod[0] = 1;
  t.ybar[0].re = 2047;
  t.ybar[0].im = 1024;
  t.weight[0] = 12800;
  t.factor[0] = 2050;
  t.t1 = 20;
  t.b[0] = 1;
  t.cap = 21;
  t.lmax = 6400;
  Step s{0, -1, 6451, true, -1};
  s.index_re = 3;
  s.index_im = 2;
  s.mod = 1;
  SearchTrace tr;
  check_steps(t, {s}, kS1StopTop, false, 6451, "tie region", &tr);
  EngineOut o = run_engine(t);
  std::vector<Child> children = level_children(t.ybar[0], 1, 0x2, t.factor[0], t.weight[0]);
  check(children.size() == 16 && children[1].index_re == 2 && children[1].index_im == 2 &&
            children[1].increment == 6402 && children[0].order == children[1].order,
        "tie region: +1 second in the order at the same D'");
  check(o.result.counter_beat_ml && o.result.delta[0][2] == 0 && !o.result.s1_cap_hit,
        "tie region: the counter path below d_ML is flagged");
}

// How far the first child's increment can lie above the best of the K x K set, on random
// leaf levels whose factor follows the weight; half of the centres lie within 1/64 of a
// midpoint between grid values, where the order and the value part
void measure_order_excess(std::mt19937& rng) {
  const int count = 200000;
  for (int mod = 0; mod < 4; mod++) {
    int side = mod_side(mod);
    uint32_t worst = 0;
    int worst_weight = 0;
    double worst_per_weight = 0;
    int inverted = 0;
    int levels = 0;
    int beyond_bound = 0;
    for (int n = 0; n < count; n++) {
      int weight = 1 + int(rng() % 65535);
      int factor = consistent_factor(mod, weight);
      if (factor >= 65535) continue;
      int reach = (side + 8) * 1024;
      Cplx c;
      if (n % 2) {
        c.re = int(rng() % unsigned(2 * reach)) - reach;
        c.im = int(rng() % unsigned(2 * reach)) - reach;
      } else {
        auto near_midpoint = [&]() {
          int even = 2 * (int(rng() % unsigned(side + 1)) - side / 2);
          return int64_t(even) * 1024 + int(rng() % 33) - 16;
        };
        c.re = near_midpoint();
        c.im = n % 4 ? near_midpoint() : int(rng() % unsigned(2 * reach)) - reach;
      }
      std::vector<Child> children = level_children(c, mod, 1 << mod, factor, weight);
      uint32_t best = children[0].increment;
      for (const Child& child : children) best = std::min(best, child.increment);
      uint32_t excess = children[0].increment - best;
      levels++;
      if (excess) inverted++;
      if (excess > worst) {
        worst = excess;
        worst_weight = weight;
      }
      worst_per_weight = std::max(worst_per_weight, excess / 64.0 / (weight / 128.0));
      // The increment itself is a whole number of 1/64 LLR, so one step of excess
      // is possible at any weight, and it dominates below w = 0.4
      if (excess > 1 && (excess - 1) / 64.0 > 0.04 * (weight / 128.0)) beyond_bound++;
    }
    std::printf("order against value at mod %d: %d leaf levels, %d with a better later sibling, worst %.3f LLR "
                "(w = %.2f), worst %.4f w\n",
                mod, levels, inverted, worst / 64.0, worst_weight / 128.0, worst_per_weight);
    check(beyond_bound == 0, "order against value: " + std::to_string(beyond_bound) +
                                 " visited leaves more than 0.04 w + 1/64 LLR above their best sibling");
  }
}

}  // namespace

void test_lookahead(std::mt19937& rng) {
  test_climbs();
  test_stale_sibling();
  test_every_child_passes();
  test_limits();
  test_dropped_level();
  test_extended_lookahead();
  test_tie_region();
  measure_order_excess(rng);
}
