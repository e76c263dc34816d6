// Self-test of interference mode: extended alphabet, dropped levels, runs, budgets and the vote
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <string>
#include <vector>

#include "test_check.h"

using namespace dsd;

namespace {

constexpr int kDen[4] = {2, 10, 42, 170};  // 1 / α² per modulation

int side_of(int mod) { return 2 << mod; }
int value_of(int side, int index) { return 2 * index - side + 1; }
int highest(int set) {
  for (int m = 3; m >= 0; m--)
    if ((set >> m) & 1) return m;
  return -1;
}

int64_t floor_div(int64_t x, int64_t d) { return x >= 0 ? x / d : -((-x + d - 1) / d); }

// Chapter formulas, written again from the text
int64_t ref_x(int grid, int mod, int index) {
  int v = value_of(side_of(mod), index);
  if (mod == grid) return int64_t(v) * 1024;
  long double ratio = std::sqrt((long double)kDen[grid] / (long double)kDen[mod]);
  int64_t x = std::llround(std::fabs((long double)v) * ratio * 1024.0L);
  return v < 0 ? -x : x;
}

int ref_mu(int grid, int mod) {
  return int(std::llround(32768.0L * std::sqrt((long double)kDen[mod] / (long double)kDen[grid])));
}

int ref_epsilon(int top, int mod, int value) {
  int64_t edge = side_of(top) - 1;
  int64_t num = 64 * (edge * edge * kDen[mod] - int64_t(value) * value * kDen[top]);
  int64_t den = int64_t(kDen[top]) * kDen[mod];
  return int(floor_div(2 * num + den, 2 * den));
}

struct Point {
  int mod = 0;
  int re = 0;
  int im = 0;
};

Cplx ref_centre_x(const Task& t, int k, const Point* path) {
  int64_t sum_re = 0;
  int64_t sum_im = 0;
  for (int j = k + 1; j < t.nt; j++) {
    if (t.drop[j]) continue;
    int64_t xr = ref_x(t.level_mod[j], path[j].mod, path[j].re);
    int64_t xi = ref_x(t.level_mod[j], path[j].mod, path[j].im);
    const Cplx& r = t.rbar[rbar_index(k, j)];
    sum_re += r.re * xr - r.im * xi;
    sum_im += r.re * xi + r.im * xr;
  }
  int64_t reach = (side_of(t.level_mod[k]) + 8) * 1024;
  Cplx c;
  c.re = std::max(std::min(t.ybar[k].re - floor_div(sum_re, 1024), reach - 1), -reach);
  c.im = std::max(std::min(t.ybar[k].im - floor_div(sum_im, 1024), reach - 1), -reach);
  return c;
}

int64_t ref_increment_x(const Cplx& c, int grid, int top, const Point& p, int weight) {
  auto term = [](int64_t centre, int64_t x) { return std::min<int64_t>((centre - x) * (centre - x) / 16384, 65535); };
  int64_t d = std::min<int64_t>(term(c.re, ref_x(grid, p.mod, p.re)) + term(c.im, ref_x(grid, p.mod, p.im)), 65535);
  int side = side_of(p.mod);
  return ((d * weight) >> 7) + ref_epsilon(top, p.mod, value_of(side, p.re)) +
         ref_epsilon(top, p.mod, value_of(side, p.im));
}

// Metric of a whole path, and whether every visit of a trace follows the formulas
uint32_t ref_path_metric_x(const Task& t, const Point* path) {
  int64_t pm = 0;
  for (int k = t.nt - 1; k >= 0; k--) {
    if (t.drop[k]) continue;
    Cplx c = ref_centre_x(t, k, path);
    pm = std::min<int64_t>(pm + ref_increment_x(c, t.level_mod[k], highest(t.alphabet[k]), path[k], t.weight[k]),
                           kMetricMax);
  }
  return uint32_t(pm);
}

void check_visits_x(const Task& t, const SearchTrace& tr, const std::string& id) {
  for (const NodeVisit& v : tr.nodes) {
    if (v.stage != 1) continue;
    Point p{v.mod, v.index_re, v.index_im};
    int64_t inc = ref_increment_x(v.centre, t.level_mod[v.level], highest(t.alphabet[v.level]), p, t.weight[v.level]);
    bool ok = inc >= 0 && int64_t(v.metric) == std::min<int64_t>(int64_t(v.parent) + inc, kMetricMax) &&
              ((t.alphabet[v.level] >> v.mod) & 1);
    check(ok, id + ": stage-1 visit at level " + std::to_string(v.level) + " off the formulas");
  }
}

// Exhaustive search of the same fixed-point metric; bounded keeps each modulation to the
// cells that its enumerator can give
struct UnionSearch {
  const Task& t;
  bool bounded;
  bool have = false;
  uint32_t best = 0;
  Point best_path[kMaxLayers];
  Point path[kMaxLayers];

  UnionSearch(const Task& task, bool bounded_sets) : t(task), bounded(bounded_sets) {}
  void run() { descend(t.nt - 1, 0); }

  void descend(int k, uint32_t pm) {
    if (k < 0) {
      if (!have || pm < best) {
        best = pm;
        std::copy(path, path + kMaxLayers, best_path);
      }
      have = true;
      return;
    }
    if (t.drop[k]) {
      path[k] = Point();
      descend(k - 1, pm);
      return;
    }
    int grid = t.level_mod[k];
    int top = highest(t.alphabet[k]);
    Cplx c = ref_centre_x(t, k, path);
    for (int m = 0; m < 4; m++) {
      if (!((t.alphabet[k] >> m) & 1)) continue;
      int side = side_of(m);
      std::vector<int> set_re;
      std::vector<int> set_im;
      if (bounded && m == grid && side > 4) {
        set_re = ref_axis_set(ref_shifted(c.re, t.factor[k]), side);
        set_im = ref_axis_set(ref_shifted(c.im, t.factor[k]), side);
      } else {
        for (int a = 0; a < side; a++) {
          set_re.push_back(a);
          set_im.push_back(a);
        }
      }
      for (int a : set_re) {
        for (int b : set_im) {
          path[k] = Point{m, a, b};
          int64_t inc = ref_increment_x(c, grid, top, path[k], t.weight[k]);
          descend(k - 1, uint32_t(std::min<int64_t>(int64_t(pm) + inc, kMetricMax)));
        }
      }
    }
  }
};

// True when a level of the path has a child ahead of it in D' order with a larger increment
bool has_inversion_x(const Task& t, const Point* target) {
  Point path[kMaxLayers];
  for (int k = t.nt - 1; k >= 0; k--) {
    if (t.drop[k]) continue;
    Cplx c = ref_centre_x(t, k, path);
    std::vector<Child> children = level_children(c, t.level_mod[k], t.alphabet[k], t.factor[k], t.weight[k]);
    int64_t chosen = ref_increment_x(c, t.level_mod[k], highest(t.alphabet[k]), target[k], t.weight[k]);
    for (const Child& ch : children) {
      if (ch.mod == target[k].mod && ch.index_re == target[k].re && ch.index_im == target[k].im) break;
      if (int64_t(ch.increment) > chosen) return true;
    }
    path[k] = target[k];
  }
  return false;
}

// The chapter's metric in real arithmetic on the task's own inputs (exact coordinates and
// energy, no floor or saturation), with a bound on how far the fixed-point metric of the same
// path may lie from it: the axis-term and increment floors, the ε table and the rounding of
// X and of the centre, each propagated through its level's weight
struct RealMetric {
  double value = 0;
  double bound = 0;
};

RealMetric real_metric(const Task& t, const Point* path) {
  RealMetric out;
  std::complex<double> x[kMaxLayers];
  for (int k = t.nt - 1; k >= 0; k--) {
    if (t.drop[k]) continue;
    int grid = t.level_mod[k];
    int top = highest(t.alphabet[k]);
    const Point& p = path[k];
    double ratio = std::sqrt(double(kDen[grid]) / double(kDen[p.mod]));
    x[k] = std::complex<double>(value_of(side_of(p.mod), p.re), value_of(side_of(p.mod), p.im)) * ratio;
    std::complex<double> c(double(t.ybar[k].re) / 1024.0, double(t.ybar[k].im) / 1024.0);
    double spread = 1.0 / 1024.0;
    for (int j = k + 1; j < t.nt; j++) {
      if (t.drop[j]) continue;
      const Cplx& r = t.rbar[rbar_index(k, j)];
      c -= std::complex<double>(double(r.re) / 1024.0, double(r.im) / 1024.0) * x[j];
      spread += (std::fabs(double(r.re)) + std::fabs(double(r.im))) / 1024.0 * 0.5 / 1024.0;
    }
    double reach = side_of(grid) + 8;
    c = std::complex<double>(std::max(std::min(c.real(), reach), -reach), std::max(std::min(c.imag(), reach), -reach));
    spread += 0.5 / 1024.0;
    double edge = side_of(top) - 1;
    double energy = 2 * edge * edge / kDen[top] - std::norm(x[k]) / kDen[grid];
    double w = t.weight[k] / 128.0;
    out.value += std::norm(c - x[k]) * w + energy;
    double e_re = std::fabs((c - x[k]).real());
    double e_im = std::fabs((c - x[k]).imag());
    double axes = 2 * (e_re + e_im) * spread + 2 * spread * spread + 2.0 / 64.0;
    out.bound += axes * w + 2.0 / 64.0;
  }
  return out;
}

// Worked example of the chapter: C = {QPSK, 16-QAM}, c = (1331, -410), f = 2560, w = 64
void test_worked_example() {
  Cplx c;
  c.re = 1331;
  c.im = -410;
  std::vector<Child> list = level_children(c, 1, 0x3, 2560, 64);
  struct Row {
    int mod, value_re, value_im, order, distance, energy, increment;
  };
  const Row table[5] = {
      {1, 1, -1, 9, 28, 102, 116},  {1, 3, -1, 33, 208, 51, 155}, {1, 1, 1, 42, 130, 102, 167},
      {0, 1, -1, 53, 271, 52, 187}, {1, 3, 1, 66, 310, 51, 206},
  };
  check(list.size() == 20, "worked example: " + std::to_string(list.size()) + " children, expected 20");
  for (int n = 0; n < 5 && n < int(list.size()); n++) {
    const Child& ch = list[size_t(n)];
    const Row& row = table[n];
    int side = side_of(ch.mod);
    bool ok = ch.mod == row.mod && value_of(side, ch.index_re) == row.value_re &&
              value_of(side, ch.index_im) == row.value_im && int(ch.order) == row.order &&
              int(ch.distance) == row.distance && ch.energy == row.energy && int(ch.increment) == row.increment;
    check(ok, "worked example child " + std::to_string(n + 1) + ": mod " + std::to_string(ch.mod) + " D' " +
                  std::to_string(ch.order) + " D " + std::to_string(ch.distance) + " E " +
                  std::to_string(ch.energy) + " inc " + std::to_string(ch.increment));
  }
  bool rising = true;
  for (size_t n = 1; n < list.size(); n++) rising &= list[n].increment > list[n - 1].increment;
  check(rising && !list.empty() && list.front().increment == 116 && list.back().increment == 961,
        "worked example: increments rise strictly from 116 to 961");
  check(centre_scale_of(1, 0) == 14654 && ((1663 >> 4) * 14654) >> 11 == 736, "worked example: QPSK centre");
}

// X, μ and ε of the model against their formulas, and the plain tables unchanged
void test_tables() {
  for (int grid = 0; grid < 4; grid++) {
    for (int m = 0; m <= grid; m++) {
      for (int a = 0; a < side_of(m); a++) {
        int64_t x = point_coord(grid, m, a);
        check(x == ref_x(grid, m, a), "X of mod " + std::to_string(m) + " on grid " + std::to_string(grid) +
                                          " index " + std::to_string(a) + ": " + std::to_string(x));
        // Every point lies inside the outer points of the grid
        check(std::llabs(x) <= int64_t(side_of(grid) - 1) * 1024, "X outside the grid");
      }
      if (m < grid)
        check(centre_scale_of(grid, m) == ref_mu(grid, m), "mu of mod " + std::to_string(m) + " on grid " +
                                                               std::to_string(grid));
    }
  }
  for (int top = 0; top < 4; top++) {
    for (int m = 0; m <= top; m++) {
      for (int a = 0; a < side_of(m); a++) {
        int e = energy_term(top, m, a);
        check(e == ref_epsilon(top, m, value_of(side_of(m), a)) && e >= 0,
              "epsilon of mod " + std::to_string(m) + " against top " + std::to_string(top));
      }
    }
  }
  for (int m = 0; m < 4; m++)
    for (int a = 0; a < side_of(m); a++) check(energy(m, a) == energy_term(m, m, a), "plain epsilon");
}

void test_decision() {
  int votes[4] = {2, 9, 5, 0};
  check(decide(0x7, votes, 6) == 1, "three candidates: (2, 9, 5) with VBIAS 6 decide 16-QAM");
  int tie[4] = {5, 11, 0, 0};
  check(decide(0x3, tie, 6) == 0, "tie V_I + V_b = V_II decides the lower order");
  tie[1] = 12;
  check(decide(0x3, tie, 6) == 1, "one vote past the tie decides the higher order");
  int none[4] = {0, 0, 0, 0};
  for (int cand : {0x3, 0x6, 0xC, 0x7, 0xF, 0xA, 0x9})
    for (int vbias : {0, 6, 255}) check(decide(cand, none, vbias) == highest(cand & -cand), "window without votes");
  int both[4] = {0, 5, 3, 0};
  check(decide(0x7, both, 2) == 2, "both higher candidates beat l: the higher wins");
  int equal[4] = {4, 4, 4, 4};
  check(decide(0xF, equal, 0) == 0, "equal votes at VBIAS 0 decide l");

  // Every vote pattern of small windows against the thesis pair rule and a restatement
  for (int cand = 0; cand < 16; cand++) {
    if (__builtin_popcount(unsigned(cand)) < 2) continue;
    int low = highest(cand & -cand);
    for (int code = 0; code < 7 * 7 * 7 * 7; code++) {
      int v[4] = {code % 7, code / 7 % 7, code / 49 % 7, code / 343};
      for (int vbias : {0, 1, 3, 6}) {
        int expect = low;
        for (int m = low + 1; m < 4; m++)
          if (((cand >> m) & 1) && v[low] + vbias < v[m]) expect = m;
        if (__builtin_popcount(unsigned(cand)) == 2) {
          int high = highest(cand);
          check(expect == (v[low] + vbias >= v[high] ? low : high), "pair rule restatement");
        }
        check(decide(cand, v, vbias) == expect, "decision of cand " + std::to_string(cand));
      }
    }
  }
}

// Random interference task: desired levels below, interferer levels above with their grids
Task interference_task(std::mt19937& rng, int nt, int ns, const int* cand, int desired_max) {
  Task t = random_task(rng, nt, 1, 600);
  t.ns = ns;
  for (int k = 0; k < kMaxLayers; k++) {
    t.alphabet[k] = 0;
    t.drop[k] = false;
    t.level_interferer[k] = false;
    t.level_index[k] = 0;
  }
  for (int k = 0; k < nt; k++) {
    if (k < ns) {
      t.level_mod[k] = int(rng() % unsigned(desired_max + 1));
      t.alphabet[k] = 1 << t.level_mod[k];
    } else {
      int i = k - ns;
      t.level_mod[k] = highest(cand[i]);
      t.alphabet[k] = cand[i];
      t.level_interferer[k] = true;
      t.level_index[k] = i;
    }
    int side = side_of(t.level_mod[k]);
    int spread = (rng() % 8 == 0) ? 4 * side * 1024 : side * 1024 + 2048;
    t.ybar[k].re = int(rng() % unsigned(2 * spread + 1)) - spread;
    t.ybar[k].im = int(rng() % unsigned(2 * spread + 1)) - spread;
    double gain = std::pow(10.0, -1.0 + 4.0 * double(rng() % 1000) / 1000.0);
    t.weight[k] = int(std::min(65535.0, std::max(1.0, std::round(128 * (1 + gain) / kDen[t.level_mod[k]]))));
    t.factor[k] = consistent_factor(t.level_mod[k], t.weight[k]);
  }
  for (int i = 0; i < kNumRbar; i++) {
    t.rbar[i].re = int(rng() % 2049) - 1024;
    t.rbar[i].im = int(rng() % 2049) - 1024;
  }
  for (int i = 0; i < kMaxLayers; i++) t.b[i] = 1 + int(rng() % 8);
  t.lmax = 1 + int(rng() % 2000);
  return t;
}

int t2_desired(const Task& t) {
  int sum = 0;
  for (int i = t.nt - t.ns + 1; i <= t.nt; i++) sum += t.b[i - 1] * (t.nt + 1 - i);
  return sum;
}

// Extended stage 1 with an unlimited S1 against exhaustive search over the union
void test_extended_exhaustive(std::mt19937& rng) {
  const int sets[][2] = {{0x7, 0}, {0x3, 0}, {0x5, 0}, {0x6, 0}, {0x7, 0x3}, {0x3, 0x7}, {0x5, 0x6}};
  int cases = 0;
  int inversions = 0;
  int full_differs = 0;
  std::vector<std::string> listed;
  for (int n = 0; n < 1400; n++) {
    const int* cand = sets[n % 7];
    int ni = cand[1] ? 2 : 1;
    int ns = 1 + int(rng() % (ni == 2 ? 1 : 2));
    int nt = ns + ni;
    Task t = interference_task(rng, nt, ns, cand, ni == 2 ? 1 : 2);
    if (n % 5 == 0 && ni == 2) t.drop[ns + int(rng() % 2)] = true;
    t.run = kRunExtended;
    t.s1_limit = 1000000;
    t.cap = 2000000;
    std::string id = "extended case " + std::to_string(n);
    SearchTrace tr;
    tr.log_nodes = true;
    EngineOut out = run_engine(t, &tr);
    check(out.parked && tr.have_leaf && !out.park.s1_cap_hit, id + ": unlimited extended run must end by itself");
    check_visits_x(t, tr, id);
    Point found[kMaxLayers];
    for (int k = 0; k < nt; k++) found[k] = Point{tr.mod[k], tr.index_re[k], tr.index_im[k]};
    check(ref_path_metric_x(t, found) == tr.d_ml, id + ": best path metric does not recompute");
    UnionSearch ref(t, true);
    ref.run();
    cases++;
    check(tr.d_ml >= ref.best, id + ": stage 1 below the exhaustive minimum");
    if (tr.d_ml != ref.best) {
      bool explained = has_inversion_x(t, ref.best_path);
      check(explained, id + ": stage 1 minimum " + std::to_string(tr.d_ml) + " against exhaustive " +
                           std::to_string(ref.best) + " without an order inversion");
      inversions++;
      if (listed.size() < 6) listed.push_back(id + " (" + std::to_string(tr.d_ml) + " against " +
                                              std::to_string(ref.best) + ")");
    }
    UnionSearch full(t, false);
    full.run();
    if (full.best != ref.best) full_differs++;

    // Park record: path of every level and a vote per interferer that is not dropped
    for (int k = 0; k < nt; k++) {
      if (t.drop[k]) continue;
      check(out.park.path_re[k] == tr.index_re[k] && out.park.path_im[k] == tr.index_im[k], id + ": parked path");
      if (k >= ns)
        check(out.park.vote[k - ns].valid && out.park.vote[k - ns].mod == tr.mod[k], id + ": parked vote");
    }
    for (int i = 0; i < ni; i++)
      if (t.drop[ns + i]) check(!out.park.vote[i].valid, id + ": vote of a dropped level");
    check(out.park.visits == tr.s1_visits, id + ": parked visits");
  }
  std::printf("extended stage 1 against exhaustive search over the union: %d cases, %d left a level early on an "
              "order inversion; the full 64-QAM grid has a lower minimum than its 4x4 cells in %d\n",
              cases, inversions, full_differs);
  for (const std::string& s : listed) std::printf("  %s\n", s.c_str());
}

// Stage 1 written a second time: recursive, with each level's children sorted by
// (D', modulation, row, column), which is the enumerators' order whenever every axis
// candidate list has order terms that never decrease. It runs the older visit rule, in
// which every sibling is visited and a failing node climbs one level.
struct AltStage1 {
  struct Best {
    size_t at = 0;
    uint32_t radius = 0;
    Point path[kMaxLayers];
    uint32_t pm[kMaxLayers] = {};
  };

  const Task& t;
  int limit = 1 << 28;
  int visits = 0;
  bool capped = false;
  bool have = false;
  bool monotone = true;
  uint32_t radius = 0;
  Point path[kMaxLayers];
  Point best[kMaxLayers];
  uint32_t pm[kMaxLayers] = {};
  std::vector<NodeVisit> log;
  std::vector<Best> leaves;

  explicit AltStage1(const Task& task) : t(task) {}

  struct Cell {
    uint32_t order;
    Point point;
    int row;
    int column;
  };

  std::vector<int> axis(int64_t shifted, int grid, int mod, std::vector<uint32_t>& terms) {
    int side = side_of(mod);
    int wanted = std::min(side, 4);
    int64_t on_grid = mod == grid ? shifted : floor_div(floor_div(shifted, 16) * ref_mu(grid, mod), 2048);
    int a0 = int(std::max<int64_t>(0, std::min<int64_t>(side - 1, floor_div(on_grid + side * 1024, 2048))));
    bool up = shifted >= ref_x(grid, mod, a0);
    std::vector<int> list = {a0};
    for (int step = 1; int(list.size()) < wanted; step++) {
      for (int a : {up ? a0 + step : a0 - step, up ? a0 - step : a0 + step})
        if (a >= 0 && a < side && int(list.size()) < wanted) list.push_back(a);
    }
    terms.clear();
    for (int a : list) {
      int64_t e = shifted - ref_x(grid, mod, a);
      terms.push_back(uint32_t(std::min<int64_t>(e * e / 65536, (1 << 22) - 1)));
    }
    for (size_t n = 1; n < terms.size(); n++)
      if (terms[n] < terms[n - 1]) monotone = false;
    return list;
  }

  // false ends the stage
  bool level(int k, uint32_t parent) {
    if (k < 0) return true;
    if (t.drop[k]) return level(k - 1, parent);
    int grid = t.level_mod[k];
    int top = highest(t.alphabet[k]);
    Cplx c = ref_centre_x(t, k, path);
    int64_t sr = ref_shifted(c.re, t.factor[k]);
    int64_t si = ref_shifted(c.im, t.factor[k]);
    std::vector<Cell> cells;
    for (int m = 0; m < 4; m++) {
      if (!((t.alphabet[k] >> m) & 1)) continue;
      std::vector<uint32_t> tr;
      std::vector<uint32_t> ti;
      std::vector<int> ar = axis(sr, grid, m, tr);
      std::vector<int> ai = axis(si, grid, m, ti);
      for (size_t i = 0; i < ar.size(); i++)
        for (size_t j = 0; j < ai.size(); j++)
          cells.push_back(Cell{tr[i] + ti[j], Point{m, ar[i], ai[j]}, int(i), int(j)});
    }
    std::stable_sort(cells.begin(), cells.end(), [](const Cell& a, const Cell& b) {
      if (a.order != b.order) return a.order < b.order;
      if (a.point.mod != b.point.mod) return a.point.mod < b.point.mod;
      if (a.row != b.row) return a.row < b.row;
      return a.column < b.column;
    });
    int lowest = 0;
    while (lowest < t.nt && t.drop[lowest]) lowest++;
    int highest_level = t.nt - 1;
    while (highest_level > 0 && t.drop[highest_level]) highest_level--;
    for (const Cell& cell : cells) {
      if (visits >= limit) {
        capped = true;
        return false;
      }
      visits++;
      int64_t inc = ref_increment_x(c, grid, top, cell.point, t.weight[k]);
      uint32_t m = uint32_t(std::min<int64_t>(int64_t(parent) + inc, kMetricMax));
      log.push_back(NodeVisit{1, k, cell.point.re, cell.point.im, c, parent, m, cell.point.mod});
      log.back().first = &cell == &cells.front();
      log.back().passed = !(have && m >= radius);
      if (have && m >= radius) return k != highest_level;
      path[k] = cell.point;
      pm[k] = m;
      if (k == lowest) {
        have = true;
        radius = m;
        std::copy(path, path + kMaxLayers, best);
        Best b;
        b.at = log.size() - 1;
        b.radius = m;
        std::copy(path, path + kMaxLayers, b.path);
        std::copy(pm, pm + kMaxLayers, b.pm);
        leaves.push_back(b);
        return k != highest_level;
      }
      if (!level(k - 1, m)) return false;
    }
    // The limit is tested before the level is found exhausted
    if (visits >= limit) {
      capped = true;
      return false;
    }
    return k != highest_level;
  }
};

void test_against_second_stage1(std::mt19937& rng) {
  const int sets[] = {0x3, 0x5, 0x6, 0x7, 0x9, 0xA, 0xC, 0xF, 0xE, 0xB, 0xD};
  int compared = 0;
  int non_monotone = 0;
  long long old_visits = 0;
  long long new_visits = 0;
  for (int n = 0; n < 20000; n++) {
    int ni = 1 + int(rng() % 2);
    int ns = 1 + int(rng() % (4 - ni));
    int nt = ns + ni;
    int cand[2] = {sets[rng() % 11], sets[rng() % 11]};
    Task t = interference_task(rng, nt, ns, cand, 3);
    for (int i = 0; i < ni; i++)
      if (rng() % 5 == 0) t.drop[ns + i] = true;
    // A coarse grid of inputs makes ties in D' common
    if (n % 2 == 0) {
      for (int k = 0; k < nt; k++) {
        t.ybar[k].re = (int(rng() % 41) - 20) * 512;
        t.ybar[k].im = (int(rng() % 41) - 20) * 512;
        t.weight[k] = 64 * int(rng() % 5);
        t.factor[k] = 1024 * int(1 + rng() % 6);
      }
      for (int i = 0; i < kNumRbar; i++) {
        t.rbar[i].re = (int(rng() % 5) - 2) * 512;
        t.rbar[i].im = (int(rng() % 5) - 2) * 512;
      }
    }
    bool extended = rng() % 2 == 0;
    if (!extended)
      for (int k = ns; k < nt; k++) {
        int d = 0;
        do d = int(rng() % 4);
        while (!((t.alphabet[k] >> d) & 1));
        t.alphabet[k] = 1 << d;
      }
    t.run = extended ? kRunExtended : kRunDecided;
    t.s1_limit = nt + int(rng() % 80);
    t.visits_start = int(rng() % 3);
    t.cap = t.visits_start + t.s1_limit + int(rng() % 20);
    SearchTrace tr;
    tr.log_nodes = true;
    EngineOut out = run_engine(t, &tr);
    AltStage1 alt(t);
    int top = nt - 1;
    while (top > 0 && t.drop[top]) top--;
    alt.level(top, 0);
    if (!alt.monotone) {
      non_monotone++;
      continue;
    }
    compared++;
    std::string id = "second stage 1 case " + std::to_string(n);

    // The look-ahead rule: the older rule's visits without its failing siblings, cut at the limit
    const size_t cut = size_t(std::min(t.s1_limit, t.cap - t.visits_start));
    std::vector<NodeVisit> expected;
    size_t last = 0;
    for (size_t i = 0; i < alt.log.size() && expected.size() < cut; i++) {
      if (!alt.log[i].passed && !alt.log[i].first) continue;
      expected.push_back(alt.log[i]);
      last = i;
    }
    bool capped = expected.size() == cut && top != 0;
    const AltStage1::Best* leaf = nullptr;
    for (const AltStage1::Best& b : alt.leaves)
      if (b.at <= last) leaf = &b;
    std::vector<NodeVisit> model_log;
    for (const NodeVisit& v : tr.nodes)
      if (v.stage == 1) model_log.push_back(v);
    bool same = model_log.size() == expected.size();
    for (size_t i = 0; same && i < model_log.size(); i++) {
      const NodeVisit& a = model_log[i];
      const NodeVisit& b = expected[i];
      same = a.level == b.level && a.mod == b.mod && a.index_re == b.index_re && a.index_im == b.index_im &&
             a.metric == b.metric && a.centre.re == b.centre.re && a.centre.im == b.centre.im &&
             a.first == b.first && a.passed == b.passed;
    }
    bool flags = out.result.s1_cap_hit == capped && tr.have_leaf == (leaf != nullptr) &&
                 (!leaf || tr.d_ml == leaf->radius);
    check(same && flags, id + ": differs from the older rule's run without failing siblings");
    check(tr.s1_visits <= int(cut), id + ": above S1 or the cap");

    // Without a limit: the same passing nodes, leaf and metrics as the older rule
    Task free = t;
    free.s1_limit = 1 << 20;
    free.cap = free.visits_start + free.s1_limit + 64;
    SearchTrace ft;
    ft.log_nodes = true;
    run_engine(free, &ft);
    std::vector<NodeVisit> passed_new;
    std::vector<NodeVisit> passed_old;
    for (const NodeVisit& v : ft.nodes)
      if (v.stage == 1 && v.passed) passed_new.push_back(v);
    for (const NodeVisit& v : alt.log)
      if (v.passed) passed_old.push_back(v);
    bool same_passing = passed_new.size() == passed_old.size();
    for (size_t i = 0; same_passing && i < passed_new.size(); i++) {
      const NodeVisit& a = passed_new[i];
      const NodeVisit& b = passed_old[i];
      same_passing = a.level == b.level && a.mod == b.mod && a.index_re == b.index_re &&
                     a.index_im == b.index_im && a.metric == b.metric;
    }
    const AltStage1::Best& final_leaf = alt.leaves.back();
    bool same_leaf = ft.d_ml == final_leaf.radius;
    for (int j = 0; j < nt; j++) {
      if (t.drop[j]) continue;
      same_leaf = same_leaf && ft.index_re[j] == final_leaf.path[j].re && ft.index_im[j] == final_leaf.path[j].im &&
                  ft.mod[j] == final_leaf.path[j].mod && ft.metric[j] == final_leaf.pm[j];
    }
    check(same_passing && same_leaf && !ft.nodes.empty(), id + ": without a limit, differs from the older rule");
    check(ft.s1_visits <= alt.visits, id + ": more visits than the older rule");
    old_visits += alt.visits;
    new_visits += ft.s1_visits;
  }
  std::printf("extended and decided stage 1 without a limit: %lld visits against %lld under the older rule\n",
              new_visits, old_visits);
  check(new_visits < old_visits, "the look-ahead saved no visit");
  std::printf("extended and decided stage 1 against a second implementation: %d cases equal, %d with order terms "
              "that decrease along an axis list left out\n",
              compared, non_monotone);
  check(compared > 15000, "too few cases for the second stage 1");
}

// Budgets of every run at the extremes of the descriptor ranges
void test_budgets(std::mt19937& rng) {
  // The chapter's figures at NT = 4 and NS = 2
  check(run_s1_limit(kKindExtended, 20, 32, 4, 2, 0) == 20, "extended S1 at the defaults");
  check(run_s1_limit(kKindRerun, 20, 32, 4, 2, 20) == 9, "re-run S1 after 20 visits");
  check(run_s1_limit(kKindExtended, 5, 8, 4, 2, 0) == 4, "extended S1 at the smallest budget");
  check(run_s1_limit(kKindRerun, 5, 8, 4, 2, 4) == 4, "re-run S1 at the smallest budget");
  check(run_s1_limit(kKindDecided, 20, 32, 4, 2, 0) == 20, "decided S1");

  const int all_sets[] = {0x3, 0x5, 0x6, 0x7, 0x9, 0xA, 0xC, 0xF, 0xE, 0xB};
  int runs = 0;
  for (int n = 0; n < 6000; n++) {
    int nt = 2 + int(rng() % 3);
    int ni = 1 + int(rng() % std::min(2, nt - 1));
    int ns = nt - ni;
    int cand[2] = {all_sets[rng() % 10], all_sets[rng() % 10]};
    Task t = interference_task(rng, nt, ns, cand, 3);
    for (int i = 0; i < ni; i++)
      if (rng() % 6 == 0) t.drop[ns + i] = true;
    int extreme = n % 3;
    for (int i = 0; i < kMaxLayers; i++) t.b[i] = extreme == 0 ? 1 : extreme == 1 ? 8 : 1 + int(rng() % 8);
    int t2 = t2_desired(t);
    // Smallest T1 that the field check allows, the largest, or any
    int t1_min = std::max(nt, 2 * nt - t2);
    t.t1 = extreme == 0 ? t1_min : extreme == 1 ? 255 : t1_min + int(rng() % 60);
    t.cap = t.t1 + t2;
    t.lmax = 1 + int(rng() % 65535);
    std::string id = "budget case " + std::to_string(n);

    // Extended run
    Task e = t;
    e.run = kRunExtended;
    e.s1_limit = run_s1_limit(kKindExtended, t.t1, t.cap, nt, ns, 0);
    SearchTrace tr;
    EngineOut park = run_engine(e, &tr);
    runs++;
    check(park.parked && tr.have_leaf, id + ": extended run without a leaf");
    check(park.park.visits <= e.s1_limit && park.park.visits <= t.cap - nt, id + ": extended run above its S1");

    // Decision drawn from the candidates
    int decision[2] = {0, 0};
    bool agrees = true;
    for (int i = 0; i < ni; i++) {
      int c = cand[i];
      do decision[i] = int(rng() % 4);
      while (!((c >> decision[i]) & 1));
      if (rng() % 2 == 0 && park.park.vote[i].valid) decision[i] = park.park.vote[i].mod;
      if (park.park.vote[i].valid && park.park.vote[i].mod != decision[i]) agrees = false;
    }
    Task second = t;
    for (int k = ns; k < nt; k++) second.alphabet[k] = 1 << decision[k - ns];
    second.visits_start = park.park.visits;
    for (int k = 0; k < nt; k++) {
      second.path_re[k] = park.park.path_re[k];
      second.path_im[k] = park.park.path_im[k];
    }
    second.resume_s1_cap_hit = park.park.s1_cap_hit;
    if (agrees) {
      second.run = kRunResume;
      second.s1_limit = 0;
    } else {
      second.run = kRunDecided;
      second.s1_limit = run_s1_limit(kKindRerun, t.t1, t.cap, nt, ns, second.visits_start);
      check(second.s1_limit <= t.cap - second.visits_start, id + ": re-run S1 above the visits left");
    }
    SearchTrace tr2;
    Result r = engine(second, &tr2);
    runs++;
    int levels = 0;
    for (int k = 0; k < nt; k++) levels += t.drop[k] ? 0 : 1;
    check(tr2.have_leaf, id + ": second run without a leaf");
    check(r.visits <= t.cap && r.visits == second.visits_start + tr2.s1_visits + tr2.s2_visits,
          id + ": second run visits " + std::to_string(r.visits) + " against cap " + std::to_string(t.cap));
    if (agrees) {
      check(tr2.s1_visits == levels && r.s1_cap_hit == park.park.s1_cap_hit, id + ": resume visits and flag");
      Point p[kMaxLayers];
      for (int k = 0; k < nt; k++)
        p[k] = Point{k < ns ? t.level_mod[k] : decision[k - ns], second.path_re[k], second.path_im[k]};
      check(ref_path_metric_x(second, p) == tr2.d_ml, id + ": resumed metric");
    } else {
      check(tr2.s1_visits <= second.s1_limit, id + ": re-run above its S1");
    }
    check(r.ns == ns && r.nt == nt, id + ": result ns and nt");
    for (int k = ns; k < kMaxLayers; k++) {
      check(r.label[k] == 0, id + ": label of an interferer level");
      for (int q = 0; q < kBitsMax; q++) check(r.delta[k][q] == 0, id + ": delta of an interferer level");
    }
    // At the smallest budget stage 2 gets nothing, so every LLR is at the clip
    if (extreme == 0 && nt == 4 && ns == 2 && levels == 4 && t.cap == 8)
      for (int k = 0; k < ns; k++)
        for (int q = 0; q < mod_bits(t.level_mod[k]); q++)
          check(r.delta[k][q] == t.lmax, id + ": smallest budget leaves a delta below the clip");

    // A later RE: decided run from nothing
    Task later = second;
    later.run = kRunDecided;
    later.visits_start = 0;
    later.s1_limit = t.t1;
    Result d = engine(later);
    runs++;
    check(d.visits <= t.cap, id + ": decided run above cap");
  }
  std::printf("budgets: %d runs within T1 + T2\n", runs);

  // The chapter's defaults: a resume after 20 visits spends 4 and leaves 8 for
  // stage 2. Stage 2 takes min(b_i, Q) candidates of a level, so with both
  // desired levels QPSK it has only 2·2 + 2·1 = 6 visits of work, and the 8 of
  // the chapter's figure need 16-QAM on at least one of them.
  for (int desired : {1, 0}) {
    int cand[2] = {0x3, 0x6};
    Task t = interference_task(rng, 4, 2, cand, 1);
    t.t1 = 20;
    for (int i = 0; i < kMaxLayers; i++) t.b[i] = 4;
    t.cap = 32;
    t.lmax = 65535;
    for (int k = 0; k < 4; k++) t.weight[k] = 1;
    for (int k = 0; k < 2; k++) {
      t.level_mod[k] = desired;
      t.alphabet[k] = 1 << desired;
      t.factor[k] = consistent_factor(desired, t.weight[k]);
    }
    t.run = kRunResume;
    t.alphabet[2] = 1;
    t.alphabet[3] = 2;
    t.visits_start = 20;
    SearchTrace tr;
    Result r = engine(t, &tr);
    int stage2 = desired == 1 ? 8 : 6;
    check(tr.s1_visits == 4 && tr.s2_visits == stage2 && r.visits == 24 + stage2,
          "resume at the defaults: 4 visits then " + std::to_string(stage2) + ", got " +
              std::to_string(tr.s1_visits) + " then " + std::to_string(tr.s2_visits));
  }
}

// A dropped level changes nothing against the same tree without it
void test_dropped_levels(std::mt19937& rng) {
  for (int n = 0; n < 3000; n++) {
    int ns = 1 + int(rng() % 2);
    int cand[2] = {0x3, 0x6};
    int nt = ns + 2;
    Task t = interference_task(rng, nt, ns, cand, 2);
    // One interferer level dropped, or both, which leaves a plain tree of the desired levels
    bool both = n % 3 == 0;
    int one = ns + int(rng() % 2);
    for (int k = ns; k < nt; k++) t.drop[k] = both || k == one;
    // Garbage in the dropped levels' rows, columns and inputs must not matter
    for (int k = ns; k < nt; k++) {
      if (!t.drop[k]) continue;
      t.ybar[k].re = int(rng() % 60000) - 30000;
      t.weight[k] = int(rng() % 65536);
      for (int j = 0; j < nt; j++)
        if (j != k) t.rbar[rbar_index(std::min(j, k), std::max(j, k))].re = int(rng() % 8000) - 4000;
    }
    t.run = n % 2 ? kRunExtended : kRunDecided;
    t.t1 = nt + int(rng() % 30);
    t.cap = t.t1 + t2_desired(t);
    t.s1_limit = t.run == kRunExtended ? run_s1_limit(kKindExtended, t.t1, t.cap, nt, ns, 0) : t.t1;
    if (t.run == kRunDecided) {
      t.alphabet[ns] = 1;
      t.alphabet[ns + 1] = 2;
    }

    // The same tree with the dropped levels taken out
    Task s = t;
    int map[kMaxLayers] = {};
    int kept = 0;
    for (int k = 0; k < nt; k++) {
      if (t.drop[k]) continue;
      map[k] = kept;
      s.level_mod[kept] = t.level_mod[k];
      s.alphabet[kept] = t.alphabet[k];
      s.ybar[kept] = t.ybar[k];
      s.weight[kept] = t.weight[k];
      s.factor[kept] = t.factor[k];
      s.level_interferer[kept] = t.level_interferer[k];
      s.level_index[kept] = t.level_index[k];
      kept++;
    }
    s.nt = kept;
    for (int k = 0; k < kMaxLayers; k++) s.drop[k] = false;
    for (int k = 0; k < nt; k++)
      for (int j = k + 1; j < nt; j++)
        if (!t.drop[k] && !t.drop[j]) s.rbar[rbar_index(map[k], map[j])] = t.rbar[rbar_index(k, j)];
    for (int i = 0; i + nt - kept < kMaxLayers; i++) s.b[i] = t.b[i + nt - kept];
    EngineOut a = run_engine(t);
    EngineOut b = run_engine(s);
    std::string id = "dropped level case " + std::to_string(n);
    check(a.parked == b.parked && a.result.visits == b.result.visits && a.result.s1_cap_hit == b.result.s1_cap_hit,
          id + ": visits or flags differ from the tree without the level");
    if (a.parked) {
      for (int k = 0; k < nt; k++)
        if (!t.drop[k])
          check(a.park.path_re[k] == b.park.path_re[map[k]] && a.park.path_im[k] == b.park.path_im[map[k]],
                id + ": parked path");
      for (int i = 0; i < 2; i++) {
        bool dropped = t.drop[ns + i];
        check(dropped ? !a.park.vote[i].valid
                      : a.park.vote[i].valid == b.park.vote[i].valid && a.park.vote[i].mod == b.park.vote[i].mod,
              id + ": votes");
      }
    } else {
      bool same = a.result.s2_cap_hit == b.result.s2_cap_hit && a.result.prunes == b.result.prunes &&
                  a.result.counter_beat_ml == b.result.counter_beat_ml;
      for (int k = 0; k < ns; k++) {
        same &= a.result.label[k] == b.result.label[k];
        for (int q = 0; q < kBitsMax; q++) same &= a.result.delta[k][q] == b.result.delta[k][q];
      }
      check(same, id + ": result differs from the tree without the level");
      // With both dropped, the plain engine on the desired levels alone gives the same result
      if (both) {
        Task plain;
        plain.nt = ns;
        for (int k = 0; k < ns; k++) {
          plain.level_mod[k] = t.level_mod[k];
          plain.ybar[k] = t.ybar[k];
          plain.weight[k] = t.weight[k];
          plain.factor[k] = t.factor[k];
        }
        plain.rbar[rbar_index(0, 1)] = t.rbar[rbar_index(0, 1)];
        for (int i = 0; i + 2 < kMaxLayers; i++) plain.b[i] = t.b[i + 2];
        plain.t1 = t.t1;
        plain.cap = t.cap;
        plain.lmax = t.lmax;
        Result p = engine(plain);
        bool equal = p.visits == a.result.visits && p.s1_cap_hit == a.result.s1_cap_hit &&
                     p.s2_cap_hit == a.result.s2_cap_hit && p.prunes == a.result.prunes;
        for (int k = 0; k < ns; k++) {
          equal &= p.label[k] == a.result.label[k];
          for (int q = 0; q < kBitsMax; q++) equal &= p.delta[k][q] == a.result.delta[k][q];
        }
        check(equal, id + ": both interferers dropped differs from the plain search of the desired levels");
      }
    }
  }
}

// Random Rayleigh REs with interferers: QR unit, rotation and exhaustive fixed-point
// search over the union against floating-point ML over the extended alphabet
void test_against_float(std::mt19937& rng) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  const double amp = 2048.0;
  struct Config {
    int ns;
    int ni;
    int cand0;
    int cand1;
    double snr_db;
    int cases;
  };
  const Config configs[] = {
      {1, 1, 0x3, 0, 8, 150},   {1, 1, 0x3, 0, 14, 150},  {2, 1, 0x7, 0, 12, 100}, {2, 1, 0x7, 0, 16, 100},
      {1, 2, 0x3, 0x6, 14, 60}, {1, 2, 0x7, 0x3, 16, 40}, {2, 1, 0x6, 0, 16, 100}, {1, 1, 0x7, 0, 18, 150},
  };
  int compared = 0;
  int agree = 0;
  int qr_decided = 0;
  int resolution_decided = 0;
  double worst = 0;
  int engine_agree = 0;
  int skipped = 0;
  std::vector<std::string> listed;
  for (const Config& cf : configs) {
    int nt = cf.ns + cf.ni;
    int cand[2] = {cf.cand0, cf.cand1};
    for (int n = 0; n < cf.cases; n++) {
      JobCfg cfg;
      cfg.nt = nt;
      cfg.ns = cf.ns;
      cfg.ni = cf.ni;
      cfg.cand[0] = cand[0];
      cfg.cand[1] = cand[1];
      int alphabet[kMaxLayers] = {};
      for (int l = 0; l < nt; l++) {
        if (l < cf.ns) {
          cfg.mod[l] = int(rng() % 2);
          alphabet[l] = 1 << cfg.mod[l];
        } else {
          alphabet[l] = cand[l - cf.ns];
        }
      }
      Group g;
      std::complex<double> h[kRxPerBeat][kMaxLayers];
      for (int r = 0; r < kRxPerBeat; r++)
        for (int l = 0; l < nt; l++) {
          double re = std::max(-32768.0, std::min(32767.0, std::round(gauss(rng) * amp / std::sqrt(2.0))));
          double im = std::max(-32768.0, std::min(32767.0, std::round(gauss(rng) * amp / std::sqrt(2.0))));
          g.h[r][l].re = int64_t(re);
          g.h[r][l].im = int64_t(im);
          h[r][l] = std::complex<double>(re, im);
        }
      double noise_var = nt * amp * amp / std::pow(10.0, cf.snr_db / 10.0);
      g.sigma2 = uint32_t(std::max(1.0, std::round(noise_var)));
      Point sent[kMaxLayers];
      for (int l = 0; l < nt; l++) {
        int m = 0;
        do m = int(rng() % 4);
        while (!((alphabet[l] >> m) & 1));
        sent[l] = Point{m, int(rng() % unsigned(side_of(m))), int(rng() % unsigned(side_of(m)))};
      }
      auto symbol = [&](const Point& p) {
        double a = 1.0 / std::sqrt(double(kDen[p.mod]));
        return a * std::complex<double>(value_of(side_of(p.mod), p.re), value_of(side_of(p.mod), p.im));
      };
      Rx rx;
      std::complex<double> y[kRxPerBeat];
      for (int r = 0; r < kRxPerBeat; r++) {
        std::complex<double> v = 0;
        for (int l = 0; l < nt; l++) v += h[r][l] * symbol(sent[l]);
        v += std::complex<double>(gauss(rng), gauss(rng)) * std::sqrt(noise_var / 2);
        double re = std::max(-32768.0, std::min(32767.0, std::round(v.real())));
        double im = std::max(-32768.0, std::min(32767.0, std::round(v.imag())));
        rx.y[r].re = int64_t(re);
        rx.y[r].im = int64_t(im);
        y[r] = std::complex<double>(re, im);
      }
      QrOut o = qr(g, cfg, 16);
      Cplx ybar[kMaxLayers];
      bool saturated = false;
      rotate(o, rx, nt, ybar, saturated);
      bool any_drop = false;
      for (int k = 0; k < nt; k++) any_drop |= o.drop[k];
      if (o.erase != 0 || saturated || any_drop) {
        skipped++;
        continue;
      }
      Task t;
      t.nt = nt;
      t.ns = cf.ns;
      for (int k = 0; k < nt; k++) {
        int l = o.perm[k];
        t.alphabet[k] = alphabet[l];
        t.level_mod[k] = highest(alphabet[l]);
        t.level_interferer[k] = l >= cf.ns;
        t.level_index[k] = l >= cf.ns ? l - cf.ns : 0;
        t.ybar[k] = ybar[k];
        t.weight[k] = o.weight[k];
        t.factor[k] = o.factor[k];
      }
      for (int i = 0; i < kNumRbar; i++) t.rbar[i] = o.rbar[i];
      UnionSearch fixed(t, false);
      fixed.run();
      Point fixed_layer[kMaxLayers];
      for (int k = 0; k < nt; k++) fixed_layer[o.perm[k]] = fixed.best_path[k];

      // Floating-point ML over every layer's alphabet
      auto residual = [&](const Point* p) {
        double sum = 0;
        for (int r = 0; r < kRxPerBeat; r++) {
          std::complex<double> v = y[r];
          for (int l = 0; l < nt; l++) v -= h[r][l] * symbol(p[l]);
          sum += std::norm(v);
        }
        return sum;
      };
      std::vector<std::vector<Point>> choices(static_cast<size_t>(nt));
      for (int l = 0; l < nt; l++)
        for (int m = 0; m < 4; m++)
          if ((alphabet[l] >> m) & 1)
            for (int a = 0; a < side_of(m); a++)
              for (int b = 0; b < side_of(m); b++) choices[size_t(l)].push_back(Point{m, a, b});
      Point cur[kMaxLayers];
      Point best[kMaxLayers];
      double best_value = 1e300;
      std::vector<size_t> pos(size_t(nt), 0);
      while (true) {
        for (int l = 0; l < nt; l++) cur[l] = choices[size_t(l)][pos[size_t(l)]];
        double v = residual(cur);
        if (v < best_value) {
          best_value = v;
          std::copy(cur, cur + nt, best);
        }
        int l = 0;
        while (l < nt && ++pos[size_t(l)] == choices[size_t(l)].size()) pos[size_t(l++)] = 0;
        if (l == nt) break;
      }
      auto same_points = [&](const Point* a, const Point* b) {
        for (int l = 0; l < nt; l++)
          if (a[l].mod != b[l].mod || a[l].re != b[l].re || a[l].im != b[l].im) return false;
        return true;
      };
      compared++;
      std::string id = "NS " + std::to_string(cf.ns) + " NI " + std::to_string(cf.ni) + " cand " +
                       std::to_string(cf.cand0) + "/" + std::to_string(cf.cand1) + " at " +
                       std::to_string(int(cf.snr_db)) + " dB case " + std::to_string(n);
      if (same_points(fixed_layer, best)) {
        agree++;
      } else {
        double gap = (residual(fixed_layer) - best_value) / double(g.sigma2);
        // On the task's own inputs, the fixed-point choice is either the better one, so the QR
        // unit's rounding decided, or within the metric's resolution of the other
        Point level_fixed[kMaxLayers];
        Point level_float[kMaxLayers];
        for (int k = 0; k < nt; k++) {
          level_fixed[k] = fixed_layer[o.perm[k]];
          level_float[k] = best[o.perm[k]];
        }
        RealMetric real_fixed = real_metric(t, level_fixed);
        RealMetric real_float = real_metric(t, level_float);
        double metric_fixed = fixed.best / 64.0;
        double metric_float = ref_path_metric_x(t, level_float) / 64.0;
        check(std::fabs(metric_fixed - real_fixed.value) <= real_fixed.bound &&
                  std::fabs(metric_float - real_float.value) <= real_float.bound,
              id + ": fixed-point metric outside its bound around the real metric");
        double inputs_gap = real_fixed.value - real_float.value;
        bool by_qr = inputs_gap <= 0;
        bool by_resolution = !by_qr && inputs_gap <= real_fixed.bound + real_float.bound;
        char line[240];
        std::snprintf(line, sizeof line,
                      "%s: fixed-point choice %.4f LLR above the floating-point ML point, %.4f on the QR unit's "
                      "output (resolution %.4f)",
                      id.c_str(), gap, inputs_gap, real_fixed.bound + real_float.bound);
        if (by_qr) qr_decided++;
        if (by_resolution) resolution_decided++;
        worst = std::max(worst, gap);
        if (listed.size() < 40) listed.push_back(line);
        check(by_qr || by_resolution, line);
      }

      // The extended run itself with an unlimited S1
      Task e = t;
      e.run = kRunExtended;
      e.s1_limit = 1000000;
      e.cap = 2000000;
      SearchTrace tr;
      run_engine(e, &tr);
      Point engine_layer[kMaxLayers];
      for (int k = 0; k < nt; k++) engine_layer[o.perm[k]] = Point{tr.mod[k], tr.index_re[k], tr.index_im[k]};
      if (same_points(engine_layer, best)) engine_agree++;
    }
  }
  std::printf("extended alphabet against floating-point ML: %d REs, %d agree, %d decided by the QR unit's rounding, "
              "%d within the metric's resolution (worst %.4f LLR), %d skipped as erased or dropped; the unlimited "
              "extended run agrees on %d\n",
              compared, agree, qr_decided, resolution_decided, worst, skipped, engine_agree);
  for (const std::string& s : listed) std::printf("  %s\n", s.c_str());
  check(compared > 600, "too few REs compared against floating-point ML");
}

// QR unit: folding by the finest candidate, forced modified order, dropped columns
void test_qr_interferers(std::mt19937& rng) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (int n = 0; n < 400; n++) {
    int ns = 1 + int(rng() % 2);
    int ni = 1 + int(rng() % 2);
    int nt = ns + ni;
    JobCfg cfg;
    cfg.nt = nt;
    cfg.ns = ns;
    cfg.ni = ni;
    cfg.order_modified = false;
    const int sets[] = {0x3, 0x5, 0x6, 0x7, 0xC, 0xF, 0x9};
    for (int i = 0; i < 2; i++) cfg.cand[i] = sets[rng() % 7];
    for (int l = 0; l < kMaxLayers; l++) cfg.mod[l] = int(rng() % 4);
    Group g;
    g.sigma2 = 1 + rng() % 200000;
    for (int r = 0; r < kRxPerBeat; r++)
      for (int l = 0; l < nt; l++) {
        g.h[r][l].re = int64_t(std::max(-32768.0, std::min(32767.0, std::round(gauss(rng) * 3000))));
        g.h[r][l].im = int64_t(std::max(-32768.0, std::min(32767.0, std::round(gauss(rng) * 3000))));
      }
    std::string id = "interferer QR case " + std::to_string(n);

    // The same group with interferer modulations set to the finest candidate, modified order, no interference
    JobCfg plain = cfg;
    plain.ni = 0;
    plain.order_modified = true;
    for (int i = 0; i < ni; i++) plain.mod[ns + i] = highest(cfg.cand[i]);
    QrOut a = qr(g, cfg, 16);
    QrOut b = qr(g, plain, 16);
    bool any_drop = false;
    for (int k = 0; k < nt; k++) any_drop |= a.drop[k];
    for (int k = 0; k < ns; k++) check(a.perm[k] < ns, id + ": desired layer above an interferer");
    if (!any_drop && (b.erase >> kEraseIllCond & 1) == 0) {
      bool same = a.erase == b.erase;
      for (int k = 0; k < kMaxLayers; k++) {
        same &= a.perm[k] == b.perm[k] && a.weight[k] == b.weight[k] && a.factor[k] == b.factor[k] &&
                a.filt_exp[k] == b.filt_exp[k];
        for (int r = 0; r < kRxPerBeat; r++) same &= a.filt[k][r].re == b.filt[k][r].re && a.filt[k][r].im == b.filt[k][r].im;
      }
      for (int i = 0; i < kNumRbar; i++) same &= a.rbar[i].re == b.rbar[i].re && a.rbar[i].im == b.rbar[i].im;
      check(same, id + ": folding by the finest candidate differs from a plain job of that modulation");
    }
    if (a.erase != 0) {
      check(!any_drop, id + ": drop flag on an erased group");
    }
  }

  // A tiny interferer column is dropped, and the rest equals the group without it
  int dropped_cases = 0;
  for (int n = 0; n < 300; n++) {
    int ns = 1 + int(rng() % 2);
    int nt = ns + 1;
    JobCfg cfg;
    cfg.nt = nt;
    cfg.ns = ns;
    cfg.ni = 1;
    // The fold keeps the grid shift of the desired layers, so the comparison is exact
    cfg.cand[0] = n % 2 ? 0x3 : 0x5;
    for (int l = 0; l < ns; l++) cfg.mod[l] = n % 2 ? 1 : 2;
    Group g;
    g.sigma2 = 1000 + rng() % 100000;
    for (int r = 0; r < kRxPerBeat; r++) {
      for (int l = 0; l < ns; l++) {
        g.h[r][l].re = int64_t(std::round(gauss(rng) * 4000));
        g.h[r][l].im = int64_t(std::round(gauss(rng) * 4000));
      }
      g.h[r][ns].re = n % 3 == 0 ? 0 : int(rng() % 5) - 2;
      g.h[r][ns].im = n % 3 == 0 ? 0 : int(rng() % 5) - 2;
    }
    QrOut a = qr(g, cfg, 16);
    std::string id = "dropped column case " + std::to_string(n);
    if (a.erase != 0) continue;
    check(a.drop[ns] && a.perm[ns] == ns, id + ": tiny interferer column not dropped");
    if (!a.drop[ns]) continue;
    dropped_cases++;
    JobCfg without = cfg;
    without.nt = ns;
    without.ni = 0;
    Group h = g;
    for (int r = 0; r < kRxPerBeat; r++) h.h[r][ns] = Cplx();
    QrOut b = qr(h, without, 16);
    bool same = b.erase == 0 && a.weight[ns] == 0 && a.factor[ns] == 0 && a.filt_exp[ns] == 0;
    for (int r = 0; r < kRxPerBeat; r++) same &= a.filt[ns][r].re == 0 && a.filt[ns][r].im == 0;
    for (int k = 0; k < ns; k++) {
      same &= a.perm[k] == b.perm[k] && a.weight[k] == b.weight[k] && a.factor[k] == b.factor[k] &&
              a.filt_exp[k] == b.filt_exp[k];
      for (int r = 0; r < kRxPerBeat; r++) same &= a.filt[k][r].re == b.filt[k][r].re && a.filt[k][r].im == b.filt[k][r].im;
      same &= a.rbar[rbar_index(k, ns)].re == 0 && a.rbar[rbar_index(k, ns)].im == 0;
    }
    for (int i = 0; i < kNumRbar; i++)
      if (ns == 2 && i == rbar_index(0, 1)) same &= a.rbar[i].re == b.rbar[i].re && a.rbar[i].im == b.rbar[i].im;
    check(same, id + ": the group without the dropped column differs");

    // The same column in a plain job erases the group
    JobCfg plain = cfg;
    plain.ni = 0;
    plain.ns = nt;
    plain.mod[ns] = 0;
    QrOut c = qr(g, plain, 16);
    check((c.erase >> kEraseIllCond) & 1, id + ": the column does not erase a plain job");
  }
  check(dropped_cases > 100, "too few dropped interferer columns");
}

}  // namespace

void test_interference(std::mt19937& rng) {
  test_tables();
  test_worked_example();
  test_decision();
  test_extended_exhaustive(rng);
  test_against_second_stage1(rng);
  test_budgets(rng);
  test_dropped_levels(rng);
  test_against_float(rng);
  test_qr_interferers(rng);
}
