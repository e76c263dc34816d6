// Self-test of the ML search metric: exhaustive searches, floating-point ML and directed cases
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "test_check.h"

using namespace dsd;

namespace {

constexpr int kDen[4] = {2, 10, 42, 170};  // 1 / α² per modulation

int value_of(int side, int index) { return 2 * index - side + 1; }

int64_t floor_shift(int64_t x, int s) { return x >= 0 ? x >> s : -((-x + (int64_t(1) << s) - 1) >> s); }

}  // namespace

// Chapter formulas

int ref_energy(int mod, int value) {
  int side = mod_side(mod);
  int64_t num = 64 * (int64_t(side - 1) * (side - 1) - int64_t(value) * value);
  return int((2 * num + kDen[mod & 3]) / (2 * kDen[mod & 3]));
}

int64_t ref_shifted(int64_t centre, int factor) {
  int64_t s = floor_shift(centre * factor, 11);
  return std::max<int64_t>(std::min<int64_t>(s, (1 << 19) - 1), -(1 << 19));
}

uint32_t ref_order_term(int64_t shifted, int value) {
  int64_t e = shifted - int64_t(value) * 1024;
  return uint32_t(std::min<int64_t>(e * e / 65536, (1 << 22) - 1));
}

// K nearest indices to the shifted centre, a tie going to the higher index
std::vector<int> ref_axis_set(int64_t shifted, int side) {
  std::vector<int> idx;
  for (int a = 0; a < side; a++) idx.push_back(a);
  auto err = [&](int a) { return std::llabs(shifted - int64_t(value_of(side, a)) * 1024); };
  std::stable_sort(idx.begin(), idx.end(), [&](int a, int b) {
    if (err(a) != err(b)) return err(a) < err(b);
    return a > b;
  });
  idx.resize(size_t(std::min(side, 4)));
  return idx;
}

Cplx ref_centre(const Task& task, int k, const int* value_re, const int* value_im) {
  int64_t cr = task.ybar[k].re;
  int64_t ci = task.ybar[k].im;
  for (int j = k + 1; j < task.nt; j++) {
    const Cplx& r = task.rbar[rbar_index(k, j)];
    cr -= r.re * value_re[j] - r.im * value_im[j];
    ci -= r.re * value_im[j] + r.im * value_re[j];
  }
  int64_t reach = (mod_side(task.level_mod[k]) + 8) * 1024;
  Cplx c;
  c.re = std::max(std::min(cr, reach - 1), -reach);
  c.im = std::max(std::min(ci, reach - 1), -reach);
  return c;
}

int64_t ref_increment(const Cplx& centre, int mod, int value_re, int value_im, int weight) {
  auto term = [](int64_t c, int v) {
    int64_t e = c - int64_t(v) * 1024;
    return std::min<int64_t>(e * e / 16384, 65535);
  };
  int64_t d = std::min<int64_t>(term(centre.re, value_re) + term(centre.im, value_im), 65535);
  return ((d * weight) >> 7) + ref_energy(mod, value_re) + ref_energy(mod, value_im);
}

uint32_t ref_path_metric(const Task& task, const int* index_re, const int* index_im) {
  int vr[kMaxLayers] = {};
  int vi[kMaxLayers] = {};
  int64_t pm = 0;
  for (int k = task.nt - 1; k >= 0; k--) {
    int side = mod_side(task.level_mod[k]);
    Cplx c = ref_centre(task, k, vr, vi);
    vr[k] = value_of(side, index_re[k]);
    vi[k] = value_of(side, index_im[k]);
    pm = std::min<int64_t>(pm + ref_increment(c, task.level_mod[k], vr[k], vi[k], task.weight[k]), kMetricMax);
  }
  return uint32_t(pm);
}

// f = w / (w - α²) in Q5.11 for a Q9.7 weight, as the QR unit would give it
int consistent_factor(int mod, int weight) {
  int64_t den = kDen[mod & 3];
  int64_t gap = int64_t(weight) * den - 128;
  if (gap <= 0) return 65535;
  int64_t f = (2 * 2048 * int64_t(weight) * den + gap) / (2 * gap);
  return int(std::min<int64_t>(f, 65535));
}

Task random_task(std::mt19937& rng, int nt, int mod_max, int weight_max) {
  Task t;
  t.tag = int(rng() & 0xFF);
  t.slot = int(rng() & 1);
  t.nt = nt;
  for (int k = 0; k < kMaxLayers; k++) {
    t.level_mod[k] = int(rng() % unsigned(mod_max + 1));
    int side = mod_side(t.level_mod[k]);
    // mostly near the grid, sometimes far outside it
    int spread = (rng() % 8 == 0) ? 32767 : side * 1024 + 2048;
    t.ybar[k].re = int(rng() % unsigned(2 * spread + 1)) - spread;
    t.ybar[k].im = int(rng() % unsigned(2 * spread + 1)) - spread;
    t.weight[k] = int(rng() % unsigned(weight_max + 1));
    switch (rng() % 8) {
      case 0: t.factor[k] = int(rng() % 65536); break;
      case 1: t.factor[k] = 65535; break;
      default: t.factor[k] = consistent_factor(t.level_mod[k], t.weight[k]); break;
    }
  }
  for (int i = 0; i < kNumRbar; i++) {
    t.rbar[i].re = int(rng() % 4097) - 2048;
    t.rbar[i].im = int(rng() % 4097) - 2048;
  }
  return t;
}

namespace {

// Minimum of the chapter's metric over the bounded child sets or over the whole grid
struct Exhaustive {
  const Task& task;
  bool bounded = true;
  bool energy = true;  // false gives the regularized metric alone
  bool have = false;
  uint32_t best = 0;
  long leaves = 0;
  int best_re[kMaxLayers] = {};
  int best_im[kMaxLayers] = {};
  int cur_re[kMaxLayers] = {};
  int cur_im[kMaxLayers] = {};
  int val_re[kMaxLayers] = {};
  int val_im[kMaxLayers] = {};

  Exhaustive(const Task& t, bool bounded_sets) : task(t), bounded(bounded_sets) {}

  void run() { descend(task.nt - 1, 0); }

  void descend(int k, uint32_t pm) {
    int mod = task.level_mod[k];
    int side = mod_side(mod);
    Cplx c = ref_centre(task, k, val_re, val_im);
    std::vector<int> set_re;
    std::vector<int> set_im;
    if (bounded) {
      set_re = ref_axis_set(ref_shifted(c.re, task.factor[k]), side);
      set_im = ref_axis_set(ref_shifted(c.im, task.factor[k]), side);
    } else {
      for (int a = 0; a < side; a++) {
        set_re.push_back(a);
        set_im.push_back(a);
      }
    }
    for (int a : set_re) {
      for (int b : set_im) {
        val_re[k] = value_of(side, a);
        val_im[k] = value_of(side, b);
        int64_t inc = ref_increment(c, mod, val_re[k], val_im[k], task.weight[k]);
        if (!energy) inc -= ref_energy(mod, val_re[k]) + ref_energy(mod, val_im[k]);
        uint32_t m = uint32_t(std::min<int64_t>(int64_t(pm) + inc, kMetricMax));
        cur_re[k] = a;
        cur_im[k] = b;
        if (k == 0) {
          leaves++;
          if (!have || m < best) {
            best = m;
            std::copy(cur_re, cur_re + kMaxLayers, best_re);
            std::copy(cur_im, cur_im + kMaxLayers, best_im);
          }
          have = true;
        } else {
          descend(k - 1, m);
        }
      }
    }
  }
};

// True when some level of the path has a sibling ahead of it in D' order with a larger
// increment, which is the only way the chapter's order lets stage 1 leave a level early
bool has_inversion(const Task& t, const int* path_re, const int* path_im) {
  int vr[kMaxLayers] = {};
  int vi[kMaxLayers] = {};
  for (int k = t.nt - 1; k >= 0; k--) {
    int mod = t.level_mod[k];
    int side = mod_side(mod);
    Cplx c = ref_centre(t, k, vr, vi);
    int64_t sr = ref_shifted(c.re, t.factor[k]);
    int64_t si = ref_shifted(c.im, t.factor[k]);
    std::vector<int> ar = ref_axis_set(sr, side);
    std::vector<int> ai = ref_axis_set(si, side);
    struct Cell {
      uint32_t order;
      int i;
      int j;
    };
    std::vector<Cell> cells;
    for (int i = 0; i < int(ar.size()); i++)
      for (int j = 0; j < int(ai.size()); j++)
        cells.push_back(Cell{ref_order_term(sr, value_of(side, ar[size_t(i)])) +
                                 ref_order_term(si, value_of(side, ai[size_t(j)])),
                             i, j});
    std::sort(cells.begin(), cells.end(), [](const Cell& a, const Cell& b) {
      if (a.order != b.order) return a.order < b.order;
      if (a.i != b.i) return a.i < b.i;
      return a.j < b.j;
    });
    int64_t chosen = ref_increment(c, mod, value_of(side, path_re[k]), value_of(side, path_im[k]), t.weight[k]);
    for (const Cell& cell : cells) {
      int a = ar[size_t(cell.i)];
      int b = ai[size_t(cell.j)];
      if (a == path_re[k] && b == path_im[k]) break;
      if (ref_increment(c, mod, value_of(side, a), value_of(side, b), t.weight[k]) > chosen) return true;
    }
    vr[k] = value_of(side, path_re[k]);
    vi[k] = value_of(side, path_im[k]);
  }
  return false;
}

// Every logged visit: increment from the chapter's formula at the visit's own centre, never negative
int check_visits(const Task& t, const SearchTrace& tr, const std::string& id) {
  int bad = 0;
  for (const NodeVisit& v : tr.nodes) {
    int mod = t.level_mod[v.level];
    int side = mod_side(mod);
    int64_t reach = (side + 8) * 1024;
    bool in_clamp = v.centre.re >= -reach && v.centre.re < reach && v.centre.im >= -reach && v.centre.im < reach;
    int64_t inc = ref_increment(v.centre, mod, value_of(side, v.index_re), value_of(side, v.index_im), t.weight[v.level]);
    int64_t expect = std::min<int64_t>(int64_t(v.parent) + inc, kMetricMax);
    bool ok = in_clamp && inc >= 0 && v.metric >= v.parent && int64_t(v.metric) == expect;
    if (!ok) bad++;
    check(ok, id + ": visit at level " + std::to_string(v.level) + " has metric " + std::to_string(v.metric) +
                  " after " + std::to_string(v.parent) + ", formula gives increment " + std::to_string(inc));
  }
  return bad;
}

int t2_of(const Task& t) {
  int sum = 0;
  for (int i = 1; i <= t.nt; i++) sum += t.b[i - 1] * (t.nt + 1 - i);
  return sum;
}

// Weight of a level with w = α² · (1 + gain), gain from 10^lo to 10^hi
int weight_at(std::mt19937& rng, int mod, double lo, double hi) {
  std::uniform_real_distribution<double> u(lo, hi);
  double w = (1.0 + std::pow(10.0, u(rng))) / kDen[mod & 3];
  return int(std::min(65535.0, std::max(1.0, std::round(128 * w))));
}

Task consistent_task(std::mt19937& rng, int nt, const int* mods) {
  Task t;
  t.nt = nt;
  for (int k = 0; k < nt; k++) {
    t.level_mod[k] = mods[k];
    int side = mod_side(mods[k]);
    int spread = (rng() % 8 == 0) ? 4 * side * 1024 : side * 1024 + 2048;
    t.ybar[k].re = int(rng() % unsigned(2 * spread + 1)) - spread;
    t.ybar[k].im = int(rng() % unsigned(2 * spread + 1)) - spread;
    t.weight[k] = weight_at(rng, mods[k], -1.2, 3.0);
    t.factor[k] = consistent_factor(mods[k], t.weight[k]);
  }
  for (int i = 0; i < kNumRbar; i++) {
    t.rbar[i].re = int(rng() % 2049) - 1024;
    t.rbar[i].im = int(rng() % 2049) - 1024;
  }
  return t;
}

struct Misses {
  int cases = 0;
  int misses = 0;
  std::vector<std::string> list;
};

// Stage 1 with an unlimited T1 against the bounded exhaustive search of the same metric
void stage1_against_exhaustive(const Task& task_in, const std::string& id, Misses& tally) {
  Task t = task_in;
  t.t1 = 1000000;
  for (int i = 0; i < kMaxLayers; i++) t.b[i] = 4;
  t.cap = 2000000;
  t.lmax = 1280;
  SearchTrace tr;
  tr.log_nodes = true;
  Result r = engine(t, &tr);
  Exhaustive ref(t, true);
  ref.run();
  tally.cases++;
  check(tr.have_leaf && !r.s1_cap_hit, id + ": unlimited stage 1 should end by itself");
  check(ref_path_metric(t, tr.index_re, tr.index_im) == tr.d_ml, id + ": best path metric does not recompute");
  check(tr.d_ml >= ref.best, id + ": stage 1 below the exhaustive minimum");
  check(tr.s1_visits <= ref.leaves * t.nt, id + ": stage 1 visited more than the tree");
  check_visits(t, tr, id);
  if (tr.d_ml != ref.best) {
    bool explained = has_inversion(t, ref.best_re, ref.best_im);
    check(explained, id + ": stage 1 minimum " + std::to_string(tr.d_ml) + " against exhaustive " +
                         std::to_string(ref.best) + " without an order inversion");
    tally.misses++;
    if (tally.list.size() < 8)
      tally.list.push_back(id + " (" + std::to_string(tr.d_ml) + " against " + std::to_string(ref.best) + ")");
  }
}

void report(const char* what, const Misses& m) {
  std::printf("%s: %d cases, %d left a level early on an order inversion\n", what, m.cases, m.misses);
  for (const std::string& s : m.list) std::printf("  %s\n", s.c_str());
}

void test_stage1_exhaustive(std::mt19937& rng) {
  Misses tally;
  for (int nt = 1; nt <= 2; nt++) {
    for (int mod = 0; mod < 4; mod++) {
      for (int n = 0; n < 500; n++) {
        int mods[kMaxLayers] = {mod, mod, mod, mod};
        Task t = consistent_task(rng, nt, mods);
        stage1_against_exhaustive(t, "NT " + std::to_string(nt) + " mod " + std::to_string(mod) + " case " +
                                         std::to_string(n),
                                  tally);
      }
    }
  }
  // Mixed modulations up to four levels
  for (int n = 0; n < 600; n++) {
    int nt = 1 + int(rng() % 4);
    int mods[kMaxLayers];
    for (int k = 0; k < kMaxLayers; k++) mods[k] = int(rng() % (nt >= 3 ? 2 : 4));
    Task t = consistent_task(rng, nt, mods);
    stage1_against_exhaustive(t, "mixed case " + std::to_string(n), tally);
  }
  report("stage 1 against exhaustive search over the child sets", tally);

  // Factors unrelated to the weights still give an exact search when nothing inverts
  Misses unrelated;
  for (int n = 0; n < 600; n++) {
    Task t = random_task(rng, 1 + int(rng() % 2), 3, 600);
    stage1_against_exhaustive(t, "random factor case " + std::to_string(n), unrelated);
  }
  report("stage 1 against exhaustive search, factors unrelated to the weights", unrelated);
}

// Floating-point ML over the quantised channel and samples against the fixed-point chain
void test_ml_against_float(std::mt19937& rng) {
  struct Config {
    int mod;
    int nt;
    double snr_db;
    int cases;
  };
  const Config configs[] = {
      {0, 4, 6, 150},  {0, 4, 12, 150}, {1, 4, 12, 150}, {1, 4, 16, 150}, {1, 4, 19, 150},
      {1, 4, 24, 150}, {2, 2, 12, 150}, {2, 2, 16, 150}, {2, 2, 22, 150}, {2, 2, 28, 150},
      {3, 1, 24, 150}, {3, 1, 32, 150}, {3, 2, 26, 60},  {3, 2, 34, 60},
  };
  std::normal_distribution<double> gauss(0.0, 1.0);
  const double amp = 2048.0;
  int compared = 0;
  int agree = 0;
  int agree_regularized = 0;
  int rounding = 0;
  int skipped = 0;
  double worst_gap = 0;
  std::vector<std::string> listed;
  for (const Config& cfg_case : configs) {
    int mod = cfg_case.mod;
    int nt = cfg_case.nt;
    int side = mod_side(mod);
    double alpha = 1.0 / std::sqrt(double(kDen[mod]));
    for (int n = 0; n < cfg_case.cases; n++) {
      // Channel, symbols and noise, quantised as the block sees them
      std::complex<double> h[kRxPerBeat][kMaxLayers];
      Group g;
      for (int r = 0; r < kRxPerBeat; r++)
        for (int l = 0; l < nt; l++) {
          double re = std::round(gauss(rng) * amp / std::sqrt(2.0));
          double im = std::round(gauss(rng) * amp / std::sqrt(2.0));
          re = std::max(-32768.0, std::min(32767.0, re));
          im = std::max(-32768.0, std::min(32767.0, im));
          g.h[r][l].re = int64_t(re);
          g.h[r][l].im = int64_t(im);
          h[r][l] = std::complex<double>(re, im);
        }
      double noise_var = nt * amp * amp / std::pow(10.0, cfg_case.snr_db / 10.0);
      g.sigma2 = uint32_t(std::max(1.0, std::round(noise_var)));
      int sent_re[kMaxLayers];
      int sent_im[kMaxLayers];
      for (int l = 0; l < nt; l++) {
        sent_re[l] = int(rng() % unsigned(side));
        sent_im[l] = int(rng() % unsigned(side));
      }
      Rx rx;
      std::complex<double> y[kRxPerBeat];
      for (int r = 0; r < kRxPerBeat; r++) {
        std::complex<double> v = 0;
        for (int l = 0; l < nt; l++)
          v += h[r][l] * alpha * std::complex<double>(value_of(side, sent_re[l]), value_of(side, sent_im[l]));
        v += std::complex<double>(gauss(rng), gauss(rng)) * std::sqrt(noise_var / 2);
        double re = std::max(-32768.0, std::min(32767.0, std::round(v.real())));
        double im = std::max(-32768.0, std::min(32767.0, std::round(v.imag())));
        rx.y[r].re = int64_t(re);
        rx.y[r].im = int64_t(im);
        y[r] = std::complex<double>(re, im);
      }
      JobCfg cfg;
      cfg.nt = nt;
      cfg.ns = nt;
      for (int l = 0; l < kMaxLayers; l++) cfg.mod[l] = mod;
      QrOut o = qr(g, cfg, 16);
      Cplx ybar[kMaxLayers];
      bool saturated = false;
      rotate(o, rx, nt, ybar, saturated);
      if (o.erase != 0 || saturated) {
        skipped++;
        continue;
      }
      Task t;
      t.nt = nt;
      for (int k = 0; k < nt; k++) {
        t.level_mod[k] = mod;
        t.ybar[k] = ybar[k];
        t.weight[k] = o.weight[k];
        t.factor[k] = o.factor[k];
      }
      for (int i = 0; i < kNumRbar; i++) t.rbar[i] = o.rbar[i];

      // Fixed-point exhaustive ML over the whole grid, and the regularized metric alone
      Exhaustive fixed(t, false);
      fixed.run();
      Exhaustive regularized(t, false);
      regularized.energy = false;
      regularized.run();
      int fx_re[kMaxLayers] = {};
      int fx_im[kMaxLayers] = {};
      int rg_re[kMaxLayers] = {};
      int rg_im[kMaxLayers] = {};
      for (int k = 0; k < nt; k++) {
        fx_re[o.perm[k]] = fixed.best_re[k];
        fx_im[o.perm[k]] = fixed.best_im[k];
        rg_re[o.perm[k]] = regularized.best_re[k];
        rg_im[o.perm[k]] = regularized.best_im[k];
      }

      // Floating-point exhaustive ML, min |y - Hs|^2
      auto residual = [&](const int* ir, const int* ii) {
        double sum = 0;
        for (int r = 0; r < kRxPerBeat; r++) {
          std::complex<double> v = y[r];
          for (int l = 0; l < nt; l++)
            v -= h[r][l] * alpha * std::complex<double>(value_of(side, ir[l]), value_of(side, ii[l]));
          sum += std::norm(v);
        }
        return sum;
      };
      int fl_re[kMaxLayers] = {};
      int fl_im[kMaxLayers] = {};
      int cur_re[kMaxLayers] = {};
      int cur_im[kMaxLayers] = {};
      double fl_best = 1e300;
      long tuples = 1;
      for (int l = 0; l < nt; l++) tuples *= long(side) * side;
      for (long code = 0; code < tuples; code++) {
        long rest = code;
        for (int l = 0; l < nt; l++) {
          cur_re[l] = int(rest % side);
          rest /= side;
          cur_im[l] = int(rest % side);
          rest /= side;
        }
        double m = residual(cur_re, cur_im);
        if (m < fl_best) {
          fl_best = m;
          std::copy(cur_re, cur_re + kMaxLayers, fl_re);
          std::copy(cur_im, cur_im + kMaxLayers, fl_im);
        }
      }

      compared++;
      bool same = std::equal(fx_re, fx_re + nt, fl_re) && std::equal(fx_im, fx_im + nt, fl_im);
      bool same_rg = std::equal(rg_re, rg_re + nt, fl_re) && std::equal(rg_im, rg_im + nt, fl_im);
      if (same_rg) agree_regularized++;
      if (same) {
        agree++;
      } else {
        // How much worse the fixed-point choice is in floating point, in LLR units
        double gap = (residual(fx_re, fx_im) - fl_best) / double(g.sigma2);
        worst_gap = std::max(worst_gap, gap);
        std::string id = "mod " + std::to_string(mod) + " NT " + std::to_string(nt) + " at " +
                         std::to_string(int(cfg_case.snr_db)) + " dB case " + std::to_string(n);
        // The chapter's formats keep the metric to a few 2^-6 per level, so a larger gap is an error
        bool by_rounding = gap <= 0.05 * nt;
        char line[160];
        std::snprintf(line, sizeof line, "%s: fixed-point choice %.4f LLR above the floating-point ML point", id.c_str(),
                      gap);
        if (by_rounding) {
          listed.push_back(line);
          rounding++;
        }
        check(by_rounding, line);
      }

      // The engine itself, with an unlimited T1, over the same task
      Task e = t;
      e.t1 = 1000000;
      e.b[0] = e.b[1] = e.b[2] = e.b[3] = 4;
      e.cap = 2000000;
      e.lmax = 1280;
      SearchTrace tr;
      engine(e, &tr);
      if (mod <= 1) {
        bool ok = tr.d_ml == fixed.best || has_inversion(t, fixed.best_re, fixed.best_im);
        check(ok, "engine misses the fixed-point ML point on mod " + std::to_string(mod) + " case " + std::to_string(n));
      }
    }
  }
  std::printf("fixed-point against floating-point ML: %d REs, %d agree, %d decided by rounding (worst %.4f LLR), "
              "%d skipped as erased; the regularized metric alone agrees on %d\n",
              compared, agree, rounding, worst_gap, skipped, agree_regularized);
  for (const std::string& s : listed) std::printf("  %s\n", s.c_str());
  check(compared > 1700, "too few REs compared with floating-point ML");
  check(agree_regularized < agree, "the comparison does not tell the ML metric from the regularized one");
}

// One 16-QAM level: the regularized metric takes the inner point 1, the ML metric the outer point 3
void test_inner_outer() {
  Task t;
  t.nt = 1;
  t.level_mod[0] = 1;
  t.ybar[0].re = 1946;  // 1.9
  t.ybar[0].im = 1024;
  t.weight[0] = 64;  // w = 0.5 against α² = 0.1
  t.factor[0] = consistent_factor(1, 64);
  t.t1 = 20;
  t.b[0] = 4;
  t.cap = 24;
  t.lmax = 1280;
  Cplx c = t.ybar[0];
  int64_t reg_inner = ref_increment(c, 1, 1, 1, 64) - ref_energy(1, 1) - ref_energy(1, 1);
  int64_t reg_outer = ref_increment(c, 1, 3, 1, 64) - ref_energy(1, 3) - ref_energy(1, 1);
  int64_t ml_inner = ref_increment(c, 1, 1, 1, 64);
  int64_t ml_outer = ref_increment(c, 1, 3, 1, 64);
  check(reg_inner < reg_outer && ml_outer < ml_inner, "inner/outer case does not separate the two metrics");
  SearchTrace tr;
  Result r = engine(t, &tr);
  check(value_of(4, tr.index_re[0]) == 3 && value_of(4, tr.index_im[0]) == 1,
        "16-QAM inner/outer case: stage 1 took (" + std::to_string(value_of(4, tr.index_re[0])) + ", " +
            std::to_string(value_of(4, tr.index_im[0])) + ") instead of (3, 1)");
  check(tr.d_ml == uint32_t(ml_outer), "16-QAM inner/outer case metric");
  check(tr.s1_visits >= 1 && !r.s1_cap_hit, "16-QAM inner/outer case ends by itself");
  std::printf("16-QAM inner/outer case: regularized %lld against %lld, ML %lld against %lld (2^-6)\n",
              (long long)reg_inner, (long long)reg_outer, (long long)ml_inner, (long long)ml_outer);
}

// R4-3: 16-QAM with r² = 2σ²α² and c = 1.6. The shifted centre in symbol units is 3.2, so
// the first child and the leaf are the outer point 3.
void test_shifted_centre_units() {
  Task t;
  t.nt = 1;
  t.level_mod[0] = 1;
  t.ybar[0].re = 1638;
  t.ybar[0].im = -1024;
  t.weight[0] = 26;
  t.factor[0] = consistent_factor(1, 26);
  t.t1 = 20;
  t.b[0] = 4;
  t.cap = 24;
  t.lmax = 1280;
  SearchTrace tr;
  tr.log_nodes = true;
  engine(t, &tr);
  check(ref_shifted(t.ybar[0].re, t.factor[0]) > 3 * 1024, "shifted centre of the 16-QAM units case");
  check(!tr.nodes.empty() && value_of(4, tr.nodes[0].index_re) == 3 && value_of(4, tr.nodes[0].index_im) == -1,
        "16-QAM units case: first child is not (3, -1)");
  check(value_of(4, tr.index_re[0]) == 3 && value_of(4, tr.index_im[0]) == -1, "16-QAM units case: leaf");
  check_visits(t, tr, "16-QAM units case");
}

// A centre up to four spacings outside the grid keeps its distance to the edge points
void test_outside_grid(std::mt19937& rng) {
  for (int mod = 0; mod < 4; mod++) {
    int side = mod_side(mod);
    for (int spacings = 1; spacings <= 4; spacings++) {
      for (int sign : {1, -1}) {
        for (int axis = 0; axis < 2; axis++) {
          Task t;
          t.nt = 1;
          t.level_mod[0] = mod;
          t.weight[0] = weight_at(rng, mod, 0.5, 2.5);
          t.factor[0] = consistent_factor(mod, t.weight[0]);
          int64_t far = sign * int64_t(side - 1 + 2 * spacings) * 1024;
          int64_t near = int64_t(value_of(side, int(rng() % unsigned(side)))) * 1024 + int(rng() % 401) - 200;
          t.ybar[0].re = axis == 0 ? far : near;
          t.ybar[0].im = axis == 0 ? near : far;
          t.t1 = 100;
          t.b[0] = 4;
          t.cap = 104;
          t.lmax = 1280;
          SearchTrace tr;
          tr.log_nodes = true;
          engine(t, &tr);
          std::string id = "mod " + std::to_string(mod) + " centre " + std::to_string(spacings) + " spacings out";
          int edge = sign > 0 ? side - 1 : 0;
          int got_far = axis == 0 ? tr.index_re[0] : tr.index_im[0];
          check(got_far == edge, id + ": edge point not taken");
          Cplx c = t.ybar[0];
          int vr = value_of(side, tr.index_re[0]);
          int vi = value_of(side, tr.index_im[0]);
          check(tr.d_ml == uint32_t(ref_increment(c, mod, vr, vi, t.weight[0])), id + ": distance to the edge not kept");
          check_visits(t, tr, id);
        }
      }
    }
  }
}

// R4-1: levels just above the ill-conditioning limit with centres far outside the grid
void test_ill_limit(std::mt19937& rng) {
  Misses tally;
  int visits_checked = 0;
  for (int mod = 0; mod < 4; mod++) {
    int side = mod_side(mod);
    // Smallest Q9.7 weight above α² (1 + 1/16), and a factor just below 17
    int w_limit = int(128 * 17 / (16 * kDen[mod])) + 1;
    for (int n = 0; n < 300; n++) {
      int nt = 1 + n % 2;
      Task t;
      t.nt = nt;
      for (int k = 0; k < nt; k++) {
        t.level_mod[k] = mod;
        t.weight[k] = w_limit + int(rng() % 2);
        t.factor[k] = 17 * 2048 - int(rng() % 100);
        for (int64_t* part : {&t.ybar[k].re, &t.ybar[k].im}) {
          int64_t out = int64_t(side - 1) * 1024 + int64_t(rng() % unsigned(24 * 1024));
          *part = std::min<int64_t>(32767, out) * ((rng() & 1) ? 1 : -1);
        }
      }
      for (int i = 0; i < kNumRbar; i++) {
        t.rbar[i].re = int(rng() % 1025) - 512;
        t.rbar[i].im = int(rng() % 1025) - 512;
      }
      std::string id = "ill-limit mod " + std::to_string(mod) + " case " + std::to_string(n);
      stage1_against_exhaustive(t, id, tally);

      // Default budget with stage 2, every visit checked
      t.t1 = 20;
      for (int i = 0; i < kMaxLayers; i++) t.b[i] = 4;
      t.cap = 20 + t2_of(t);
      t.lmax = 1 + int(rng() % 4000);
      SearchTrace tr;
      tr.log_nodes = true;
      Result r = engine(t, &tr);
      check_visits(t, tr, id + " at T1 = 20");
      visits_checked += int(tr.nodes.size());
      check(r.visits <= t.cap, id + ": visits above cap");
    }
  }
  report("levels just above the ill-conditioning limit", tally);
  std::printf("levels just above the ill-conditioning limit: %d visits checked, no increment negative\n",
              visits_checked);

  // The review's case: 64-QAM with c' = 5c, c = (6, 0). The first child is (7, 1), and
  // its increment comes from c, not from c'.
  Task t;
  t.nt = 1;
  t.level_mod[0] = 2;
  t.weight[0] = 4;
  t.factor[0] = 5 * 2048;
  t.ybar[0].re = 6 * 1024;
  t.ybar[0].im = 0;
  t.t1 = 20;
  t.b[0] = 4;
  t.cap = 24;
  t.lmax = 1280;
  SearchTrace tr;
  tr.log_nodes = true;
  engine(t, &tr);
  std::vector<int> ar = ref_axis_set(ref_shifted(t.ybar[0].re, t.factor[0]), 8);
  std::vector<int> ai = ref_axis_set(ref_shifted(t.ybar[0].im, t.factor[0]), 8);
  check(!tr.nodes.empty() && tr.nodes[0].index_re == ar[0] && tr.nodes[0].index_im == ai[0] &&
            value_of(8, ar[0]) == 7 && value_of(8, ai[0]) == 1,
        "64-QAM review case: first child is not (7, 1)");
  check_visits(t, tr, "64-QAM review case");
}

void test_energy_table() {
  for (int mod = 0; mod < 4; mod++) {
    int side = mod_side(mod);
    for (int a = 0; a < side; a++) {
      int v = value_of(side, a);
      double exact = 64.0 * ((side - 1) * (side - 1) - v * v) / kDen[mod];
      int expect = int(std::floor(exact + 0.5));
      check(energy(mod, a) == expect, "energy of mod " + std::to_string(mod) + " value " + std::to_string(v) + " is " +
                                          std::to_string(energy(mod, a)) + ", formula gives " +
                                          std::to_string(expect));
      check(ref_energy(mod, v) == expect, "test's own energy term");
    }
  }
}

}  // namespace

void test_search(std::mt19937& rng) {
  test_energy_table();
  test_inner_outer();
  test_shifted_centre_units();
  test_outside_grid(rng);
  test_stage1_exhaustive(rng);
  test_ill_limit(rng);
  test_ml_against_float(rng);
}
