// Node metric, child order, stage 1 and stage 2 of one RE
#include <algorithm>

#include "dsd_model.h"

namespace dsd {
namespace {

constexpr int kAxisCandMax = 4;
constexpr int64_t kOrderTermMax = (int64_t(1) << 22) - 1;
constexpr int64_t kShiftedMax = (int64_t(1) << 19) - 1;

// Energy term ε per modulation, indexed by |v| / 2, in 2^-6
constexpr int kEnergy[4][8] = {
    {0},
    {51, 0},
    {73, 61, 37, 0},
    {84, 81, 75, 66, 54, 39, 21, 0},
};

int grid_value(int side, int index) { return 2 * index - side + 1; }

int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return std::min(std::max(v, lo), hi); }

uint32_t axis_term(int64_t centre, int value) {
  int64_t e = centre - int64_t(value) * (1 << kCoordFrac);
  return uint32_t(std::min<int64_t>((e * e) >> 14, kDistanceMax));
}

uint32_t order_term(int64_t shifted, int value) {
  int64_t e = shifted - int64_t(value) * (1 << kCoordFrac);
  return uint32_t(std::min<int64_t>((e * e) >> 16, kOrderTermMax));
}

uint32_t distance(uint32_t term_re, uint32_t term_im) {
  return std::min<uint32_t>(term_re + term_im, kDistanceMax);
}

// Node metric of grid point (index_re, index_im) at centre c
uint32_t child_metric(uint32_t parent, const Cplx& c, int mod, int index_re, int index_im, int weight) {
  int side = mod_side(mod);
  uint32_t dist = distance(axis_term(c.re, grid_value(side, index_re)), axis_term(c.im, grid_value(side, index_im)));
  uint64_t inc = ((uint64_t(dist) * uint64_t(weight)) >> 7) + uint64_t(energy(mod, index_re) + energy(mod, index_im));
  return uint32_t(std::min<uint64_t>(uint64_t(parent) + inc, kMetricMax));
}

int64_t shifted_centre(int64_t centre, int factor) {
  return clamp((centre * int64_t(factor)) >> 11, -kShiftedMax - 1, kShiftedMax);
}

// Zigzag from the nearest index to the shifted centre, the first min(L, 4) indices kept
struct AxisSet {
  int count = 0;
  int index[kAxisCandMax] = {};
  uint32_t term[kAxisCandMax] = {};
};

AxisSet axis_set(int64_t shifted, int side) {
  AxisSet set;
  int wanted = std::min(side, kAxisCandMax);
  int a0 = int(clamp((shifted + int64_t(side) * 1024) >> 11, 0, side - 1));
  bool up_first = shifted >= int64_t(grid_value(side, a0)) * 1024;
  auto add = [&](int a) {
    if (a < 0 || a >= side || set.count >= wanted) return;
    set.index[set.count] = a;
    set.term[set.count] = order_term(shifted, grid_value(side, a));
    set.count++;
  };
  add(a0);
  for (int s = 1; set.count < wanted && s < side; s++) {
    add(up_first ? a0 + s : a0 - s);
    add(up_first ? a0 - s : a0 + s);
  }
  return set;
}

// Exact order by D' over the K x K cells, one pointer per row
struct Level {
  Cplx centre;
  AxisSet re;
  AxisSet im;
  int next[kAxisCandMax] = {};

  void enter(const Cplx& c, int mod, int factor) {
    centre = c;
    re = axis_set(shifted_centre(c.re, factor), mod_side(mod));
    im = axis_set(shifted_centre(c.im, factor), mod_side(mod));
    std::fill(next, next + kAxisCandMax, 0);
  }

  bool take(int& index_re, int& index_im) {
    int k = re.count;
    int best = -1;
    uint32_t best_order = 0;
    for (int i = 0; i < k; i++) {
      bool eligible = next[i] < k && (i == 0 || next[i - 1] > next[i]);
      if (!eligible) continue;
      uint32_t d = re.term[i] + im.term[next[i]];
      if (best < 0 || d < best_order) {
        best = i;
        best_order = d;
      }
    }
    if (best < 0) return false;
    index_re = re.index[best];
    index_im = im.index[next[best]];
    next[best]++;
    return true;
  }
};

// Centre of level k below the path held in index_re/index_im for levels above k
Cplx centre_of(const Task& task, int k, const int* index_re, const int* index_im) {
  int64_t acc_re = task.ybar[k].re;
  int64_t acc_im = task.ybar[k].im;
  for (int j = k + 1; j < task.nt; j++) {
    int side_j = mod_side(task.level_mod[j]);
    int64_t xr = grid_value(side_j, index_re[j]);
    int64_t xi = grid_value(side_j, index_im[j]);
    const Cplx& r = task.rbar[rbar_index(k, j)];
    acc_re -= r.re * xr - r.im * xi;
    acc_im -= r.re * xi + r.im * xr;
  }
  int64_t reach = (mod_side(task.level_mod[k]) + 8) * 1024;
  Cplx c;
  c.re = clamp(acc_re, -reach, reach - 1);
  c.im = clamp(acc_im, -reach, reach - 1);
  return c;
}

void log_visit(SearchTrace& tr, int stage, int k, int index_re, int index_im, const Cplx& c, uint32_t parent,
               uint32_t metric) {
  if (!tr.log_nodes) return;
  tr.nodes.push_back(NodeVisit{stage, k, index_re, index_im, c, parent, metric});
}

}  // namespace

int energy(int mod, int index) {
  int side = mod_side(mod);
  int value = grid_value(side, index);
  return kEnergy[mod & 3][(value < 0 ? -value : value) / 2];
}

Result engine(const Task& task, SearchTrace* trace) {
  Result result;
  result.tag = task.tag;
  result.slot = task.slot;
  result.nt = task.nt;
  for (int k = 0; k < kMaxLayers; k++) result.level_mod[k] = task.level_mod[k];

  SearchTrace local;
  SearchTrace& tr = trace ? *trace : local;
  bool log_nodes = tr.log_nodes;
  tr = SearchTrace();
  tr.log_nodes = log_nodes;

  const int nt = task.nt;
  if (nt < 1 || nt > kMaxLayers) return result;

  // Stage 1
  Level levels[kMaxLayers];
  int path_re[kMaxLayers] = {};
  int path_im[kMaxLayers] = {};
  uint32_t pm[kMaxLayers + 1] = {};
  const int limit = std::min(task.t1, task.cap);
  int visits = 0;
  bool have_leaf = false;
  bool stopped = false;
  uint32_t radius = 0;

  int k = nt - 1;
  levels[k].enter(centre_of(task, k, path_re, path_im), task.level_mod[k], task.factor[k]);
  while (visits < limit) {
    int ir = 0;
    int ii = 0;
    if (!levels[k].take(ir, ii)) {
      if (k == nt - 1) {
        stopped = true;
        break;
      }
      k++;
      continue;
    }
    visits++;
    uint32_t m = child_metric(pm[k + 1], levels[k].centre, task.level_mod[k], ir, ii, task.weight[k]);
    log_visit(tr, 1, k, ir, ii, levels[k].centre, pm[k + 1], m);
    if (have_leaf && m >= radius) {
      if (k == nt - 1) {
        stopped = true;
        break;
      }
      k++;
      continue;
    }
    if (k == 0) {
      radius = m;
      have_leaf = true;
      for (int j = 1; j < nt; j++) {
        tr.index_re[j] = path_re[j];
        tr.index_im[j] = path_im[j];
        tr.metric[j] = pm[j];
      }
      tr.index_re[0] = ir;
      tr.index_im[0] = ii;
      tr.metric[0] = m;
      tr.metric[nt] = 0;
      for (int j = 0; j < nt; j++) tr.centre[j] = levels[j].centre;
      if (nt == 1) {
        stopped = true;
        break;
      }
      k = 1;
      continue;
    }
    path_re[k] = ir;
    path_im[k] = ii;
    pm[k] = m;
    k--;
    levels[k].enter(centre_of(task, k, path_re, path_im), task.level_mod[k], task.factor[k]);
  }
  result.s1_cap_hit = !stopped;
  tr.have_leaf = have_leaf;
  tr.d_ml = radius;
  tr.s1_visits = visits;

  // A cap below NT leaves no leaf, which the field checks rule out
  if (!have_leaf) {
    result.visits = visits;
    return result;
  }

  int best_label[kMaxLayers] = {};
  for (int j = 0; j < nt; j++)
    best_label[j] = label_of_indices(task.level_mod[j], tr.index_re[j], tr.index_im[j]);

  // Stage 2
  const uint32_t d_ml = radius;
  const uint32_t thr = uint32_t(std::min<uint64_t>(uint64_t(d_ml) + uint64_t(task.lmax), kMetricMax));
  uint32_t mu[kMaxLayers][kBitsMax] = {};
  bool touched[kMaxLayers][kBitsMax] = {};

  bool budget_out = false;
  for (int i = 1; i <= nt && !budget_out; i++) {
    int lk = nt - i;
    int mod = task.level_mod[lk];
    int side = mod_side(mod);
    int q_count = mod_bits(mod);
    const Cplx& c_hat = tr.centre[lk];
    int64_t shifted_re = shifted_centre(c_hat.re, task.factor[lk]);
    int64_t shifted_im = shifted_centre(c_hat.im, task.factor[lk]);

    // Ranking
    struct Candidate {
      uint32_t score;
      int q;
      int index_re;
      int index_im;
    };
    Candidate cands[kBitsMax];
    for (int q = 0; q < q_count; q++) {
      int flipped = best_label[lk] ^ (1 << q);
      int ir = 0;
      int ii = 0;
      indices_of_label(mod, flipped, ir, ii);
      uint32_t score = order_term(shifted_re, grid_value(side, ir)) + order_term(shifted_im, grid_value(side, ii));
      cands[q] = Candidate{score, q, ir, ii};
    }
    for (int a = 1; a < q_count; a++) {
      Candidate moving = cands[a];
      int b = a;
      while (b > 0 && (cands[b - 1].score > moving.score ||
                       (cands[b - 1].score == moving.score && cands[b - 1].q > moving.q))) {
        cands[b] = cands[b - 1];
        b--;
      }
      cands[b] = moving;
    }
    int kept = std::min(task.b[i - 1], q_count);

    // Counter paths
    for (int n = 0; n < kept; n++) {
      if (visits >= task.cap) {
        result.s2_cap_hit = true;
        budget_out = true;
        break;
      }
      visits++;
      tr.counter_paths++;
      uint32_t m = child_metric(tr.metric[lk + 1], c_hat, mod, cands[n].index_re, cands[n].index_im, task.weight[lk]);
      log_visit(tr, 2, lk, cands[n].index_re, cands[n].index_im, c_hat, tr.metric[lk + 1], m);
      if (m >= thr) {
        result.prunes++;
        continue;
      }
      int cp_re[kMaxLayers];
      int cp_im[kMaxLayers];
      for (int j = 0; j < nt; j++) {
        cp_re[j] = tr.index_re[j];
        cp_im[j] = tr.index_im[j];
      }
      cp_re[lk] = cands[n].index_re;
      cp_im[lk] = cands[n].index_im;

      bool abandoned = false;
      for (int j = lk - 1; j >= 0; j--) {
        Cplx c = centre_of(task, j, cp_re, cp_im);
        int side_j = mod_side(task.level_mod[j]);
        AxisSet re = axis_set(shifted_centre(c.re, task.factor[j]), side_j);
        AxisSet im = axis_set(shifted_centre(c.im, task.factor[j]), side_j);
        if (visits >= task.cap) {
          result.s2_cap_hit = true;
          budget_out = true;
          break;
        }
        visits++;
        uint32_t parent = m;
        m = child_metric(parent, c, task.level_mod[j], re.index[0], im.index[0], task.weight[j]);
        log_visit(tr, 2, j, re.index[0], im.index[0], c, parent, m);
        if (m >= thr) {
          result.prunes++;
          abandoned = true;
          break;
        }
        cp_re[j] = re.index[0];
        cp_im[j] = im.index[0];
      }
      if (budget_out) break;
      if (abandoned) continue;

      // Finished path
      tr.finished_paths++;
      if (m < d_ml) result.counter_beat_ml = true;
      for (int j = 0; j < nt; j++) {
        int label = label_of_indices(task.level_mod[j], cp_re[j], cp_im[j]);
        int diff = label ^ best_label[j];
        for (int q = 0; q < mod_bits(task.level_mod[j]); q++) {
          if (!((diff >> q) & 1)) continue;
          if (!touched[j][q] || m < mu[j][q]) mu[j][q] = m;
          touched[j][q] = true;
        }
      }
    }
  }
  tr.s2_visits = visits - tr.s1_visits;

  // Result
  result.visits = visits;
  for (int j = 0; j < nt; j++) {
    result.label[j] = best_label[j];
    for (int q = 0; q < mod_bits(task.level_mod[j]); q++) {
      if (!touched[j][q])
        result.delta[j][q] = task.lmax;
      else
        result.delta[j][q] = mu[j][q] > d_ml ? int(mu[j][q] - d_ml) : 0;
    }
  }
  return result;
}

LlrOut llr(const Result& result, int llr_scale) {
  LlrOut out;
  out.tag = result.tag;
  out.erase = false;
  int nt = std::min(std::max(result.nt, 0), kMaxLayers);
  for (int k = 0; k < nt; k++) {
    for (int q = 0; q < mod_bits(result.level_mod[k]); q++) {
      uint64_t scaled = (uint64_t(result.delta[k][q]) * uint64_t(llr_scale) + 512) >> 10;
      int mag = int(std::min<uint64_t>(scaled, kLlrMagMax));
      if (scaled > uint64_t(kLlrMagMax)) out.saturations++;
      if (mag == 0) mag = 1;
      out.llr[k][q] = ((result.label[k] >> q) & 1) ? -mag : mag;
    }
  }
  return out;
}

}  // namespace dsd
