// Self-test of the reference model against rules taken from the specification
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <chrono>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "../dsd_model.h"
#include "test_check.h"

using namespace dsd;

namespace {


// TS 38.211 section 5.1 mapping, written out per modulation, before normalisation
void ts38211_point(int mod, int label, int& re, int& im) {
  auto s = [&](int q) { return 1 - 2 * ((label >> q) & 1); };
  switch (mod) {
    case 0:
      re = s(0);
      im = s(1);
      break;
    case 1:
      re = s(0) * (2 - s(2));
      im = s(1) * (2 - s(3));
      break;
    case 2:
      re = s(0) * (4 - s(2) * (2 - s(4)));
      im = s(1) * (4 - s(3) * (2 - s(5)));
      break;
    default:
      re = s(0) * (8 - s(2) * (4 - s(4) * (2 - s(6))));
      im = s(1) * (8 - s(3) * (4 - s(5) * (2 - s(7))));
      break;
  }
}

void test_labels() {
  for (int mod = 0; mod < 4; mod++) {
    int side = mod_side(mod);
    std::vector<int> seen(size_t(side * side), 0);
    for (int label = 0; label < (1 << mod_bits(mod)); label++) {
      int ir = 0;
      int ii = 0;
      indices_of_label(mod, label, ir, ii);
      int re = 0;
      int im = 0;
      ts38211_point(mod, label, re, im);
      check(2 * ir - side + 1 == re && 2 * ii - side + 1 == im,
            "label " + std::to_string(label) + " of mod " + std::to_string(mod) + " maps off the TS 38.211 point");
      check(label_of_indices(mod, ir, ii) == label, "label round trip");
      seen[size_t(ir * side + ii)]++;
    }
    for (int n : seen) check(n == 1, "constellation is not a bijection");
  }

  // 16-QAM b0 b1 b2 b3 = 1 0 1 0 is (-3, +1)
  int ir = 0;
  int ii = 0;
  indices_of_label(1, 0x5, ir, ii);
  check(2 * ir - 3 == -3 && 2 * ii - 3 == 1, "16-QAM example 1010");
}

int t2_of(const Task& t) {
  int sum = 0;
  for (int i = 1; i <= t.nt; i++) sum += t.b[i - 1] * (t.nt + 1 - i);
  return sum;
}

void test_first_descent(std::mt19937& rng) {
  for (int n = 0; n < 1000; n++) {
    int nt = 1 + int(rng() % 4);
    Task t = random_task(rng, nt, 3, 65535);
    t.t1 = nt;
    for (int i = 0; i < kMaxLayers; i++) t.b[i] = 1 + int(rng() % 8);
    t.cap = t.t1 + t2_of(t);
    t.lmax = 1 + int(rng() % 65535);
    SearchTrace tr;
    Result r = engine(t, &tr);
    // The first descent takes the nearest cell at every level
    std::string id = "SIC case " + std::to_string(n);
    check(tr.s1_visits == nt && tr.have_leaf, id + ": T1 = NT must reach exactly one leaf");
    check(ref_path_metric(t, tr.index_re, tr.index_im) == tr.d_ml, id + ": SIC path metric");
    int vr[kMaxLayers] = {};
    int vi[kMaxLayers] = {};
    for (int k = nt - 1; k >= 0; k--) {
      int side = mod_side(t.level_mod[k]);
      Cplx c = ref_centre(t, k, vr, vi);
      std::vector<int> set_re = ref_axis_set(ref_shifted(c.re, t.factor[k]), side);
      std::vector<int> set_im = ref_axis_set(ref_shifted(c.im, t.factor[k]), side);
      check(tr.index_re[k] == set_re[0] && tr.index_im[k] == set_im[0], id + ": SIC point not nearest to c'");
      vr[k] = 2 * tr.index_re[k] - side + 1;
      vi[k] = 2 * tr.index_im[k] - side + 1;
    }
    check(r.s1_cap_hit == (nt > 1), id + ": cap flag on the first descent");
    check(r.visits <= t.cap, id + ": visits above cap");
  }
}

void test_stage2(std::mt19937& rng) {
  for (int n = 0; n < 3000; n++) {
    int nt = 1 + int(rng() % 4);
    bool no_prune = (n % 2) == 0;
    Task t = random_task(rng, nt, 3, no_prune ? 4 : 65535);
    t.t1 = nt + int(rng() % 60);
    for (int i = 0; i < kMaxLayers; i++) t.b[i] = 1 + int(rng() % 8);
    int t2 = t2_of(t);
    t.cap = (n % 5 == 1) ? t.t1 + int(rng() % unsigned(t2 + 1)) : t.t1 + t2;
    t.lmax = no_prune ? 65535 : 1 + int(rng() % 2000);
    SearchTrace tr;
    Result r = engine(t, &tr);
    std::string id = "stage-2 case " + std::to_string(n);
    check(r.visits == tr.s1_visits + tr.s2_visits, id + ": visit count");
    check(tr.s2_visits <= t2, id + ": stage 2 above T2");
    check(r.visits <= t.cap, id + ": visits above cap");
    check(r.s2_cap_hit == false || r.visits == t.cap, id + ": s2 cap flag without the cap");
    check(r.tag == t.tag && r.slot == t.slot && r.nt == t.nt, id + ": copied fields");
    if (no_prune && t.cap == t.t1 + t2) {
      // Every counter level gets min(b_i, Q) paths of NT + 1 - i visits
      int expected = 0;
      for (int i = 1; i <= nt; i++) expected += std::min(t.b[i - 1], mod_bits(t.level_mod[nt - i])) * (nt + 1 - i);
      if (r.prunes == 0) check(tr.s2_visits == expected, id + ": stage-2 visits without pruning");
      check(!r.s2_cap_hit, id + ": full budget hit the cap");
    }
    for (int k = 0; k < kMaxLayers; k++) {
      for (int q = 0; q < kBitsMax; q++) {
        bool used = k < nt && q < mod_bits(t.level_mod[k]);
        if (!used) check(r.delta[k][q] == 0, id + ": delta of an unused bit");
        if (used) check(r.delta[k][q] <= t.lmax, id + ": delta above Lmax");
      }
      if (k >= nt) check(r.label[k] == 0, id + ": label of an unused level");
    }
  }
}

// Worked example: one QPSK level, centre (0.5, -0.25), w = 1
void test_worked_example() {
  Task t;
  t.nt = 1;
  t.level_mod[0] = 0;
  t.ybar[0].re = 512;
  t.ybar[0].im = -256;
  t.weight[0] = 128;
  t.factor[0] = 2048;
  t.t1 = 1;
  t.b[0] = 2;
  t.cap = 3;
  t.lmax = 640;
  SearchTrace tr;
  Result r = engine(t, &tr);
  check(tr.d_ml == 52 && r.label[0] == 2, "worked example stage 1");
  check(r.delta[0][0] == 128 && r.delta[0][1] == 64, "worked example deltas");
  check(r.visits == 3 && !r.s1_cap_hit && !r.s2_cap_hit && r.prunes == 0, "worked example flags");
  LlrOut o = llr(r, 16);
  check(o.llr[0][0] == 2 && o.llr[0][1] == -1, "worked example bytes");

  t.lmax = 100;
  r = engine(t);
  check(r.delta[0][0] == 100 && r.delta[0][1] == 64 && r.prunes == 1, "worked example pruned");

  t.lmax = 640;
  t.cap = 2;
  r = engine(t);
  check(r.delta[0][0] == 640 && r.delta[0][1] == 64 && r.s2_cap_hit && r.visits == 2, "worked example cap");
}

void test_llr(std::mt19937& rng) {
  for (int n = 0; n < 20000; n++) {
    Result r;
    r.tag = int(rng() & 0xFF);
    r.nt = 1 + int(rng() % 4);
    for (int k = 0; k < kMaxLayers; k++) {
      r.level_mod[k] = int(rng() % 4);
      r.label[k] = int(rng() & 0xFF);
      for (int q = 0; q < kBitsMax; q++) r.delta[k][q] = (rng() % 4 == 0) ? int(rng() % 64) : int(rng() & 0xFFFF);
    }
    int scale = 1 + int(rng() % 255);
    LlrOut o = llr(r, scale);
    check(o.tag == r.tag && !o.erase, "LLR copies the tag");
    int sats = 0;
    for (int k = 0; k < kMaxLayers; k++) {
      for (int q = 0; q < kBitsMax; q++) {
        bool used = k < r.nt && q < mod_bits(r.level_mod[k]);
        if (!used) {
          check(o.llr[k][q] == 0, "unused LLR lane");
          continue;
        }
        double exact = double(r.delta[k][q]) / 64.0 * double(scale) / 16.0;
        int mag = int(std::floor(exact + 0.5));
        if (mag > 127) {
          mag = 127;
          sats++;
        }
        if (mag == 0) mag = 1;
        int expected = ((r.label[k] >> q) & 1) ? -mag : mag;
        check(o.llr[k][q] == expected, "LLR byte");
        check(o.llr[k][q] != 0 && o.llr[k][q] != -128, "LLR byte range");
      }
    }
    check(o.saturations == sats, "LLR saturation count");
  }
}

void test_records(std::mt19937& rng) {
  check(task_bits() == 1117, "task_t width");
  check(result_bits() == 1229, "result_t width");
  check(llr_out_bits() == 265, "llr_out_t width");
  check(qr_out_bits() == 1404, "qr_out_t width");
  check(rx_bits() == 258, "rx_t width");
  check(group_bits() == 1080, "group_t width");
  check(park_bits() == 61, "park_t width");
  check(cls_intake_bits() == 21, "cls_intake_t width");
  check(cls_decision_bits() == 8, "cls_decision_t width");
  check(rerun_bits() == 56, "rerun_t width");
  const int task_words = (task_bits() + 31) / 32;
  for (int n = 0; n < 200; n++) {
    // The a-priori lanes (words 0 to 15) stay zero, because they hold no
    // negative zero, which the model cannot keep
    std::vector<uint32_t> words(static_cast<size_t>(task_words), 0);
    for (int i = 16; i < task_words; i++) words[size_t(i)] = rng();
    words.back() &= ~0u >> (task_words * 32 - task_bits());
    Task t = unpack_task(words.data());
    std::vector<uint32_t> again(static_cast<size_t>(task_words), 0);
    pack_task(t, again.data());
    check(again == words, "task_t round trip");
  }
  // The shared generator fills as many words as the four-antenna qr_out_t had,
  // so that the groups after this one draw the same cases as before
  const int qr_words = (qr_out_bits() + 31) / 32;
  const int qr_words_nr4 = 28;
  std::mt19937 wide_rng(rng.default_seed);
  for (int n = 0; n < 200; n++) {
    std::vector<uint32_t> words(static_cast<size_t>(qr_words));
    for (int i = 0; i < qr_words; i++) words[size_t(i)] = i < qr_words_nr4 ? rng() : wide_rng();
    words.back() &= ~0u >> (qr_words * 32 - qr_out_bits());
    QrOut o = unpack_qr_out(words.data());
    std::vector<uint32_t> again(static_cast<size_t>(qr_words), 0);
    pack_qr_out(o, again.data());
    check(again == words, "qr_out_t round trip");
  }

  // Fields at their package positions: the tag on top, then Lmax, cap, b and t1 from the
  // bottom of task_t with factor[0] above them; factor[0] and weight[0] at the bottom of qr_out_t
  auto put = [](std::vector<uint32_t>& w, int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; i++)
      if ((value >> i) & 1) w[size_t((lsb + i) >> 5)] |= 1u << ((lsb + i) & 31);
  };
  // The a-priori lanes and the iterative bit sit at the bottom, and the
  // interference fields take the 87 bits above them and below Lmax
  const int apri_bits = 513;
  const int lmax_lsb = apri_bits + 87;
  std::vector<uint32_t> words(static_cast<size_t>(task_words), 0);
  put(words, lmax_lsb, 16, 0xBEEF);
  put(words, lmax_lsb + 16 + 9 + 16 + 8, 16, 0x1234);
  put(words, lmax_lsb + 16 + 9 + 16 + 8 + 64, 16, 0x0777);
  put(words, task_bits() - 8, 8, 0xA5);
  put(words, apri_bits + 0, 1, 1);
  put(words, apri_bits + 5, 1, 1);
  put(words, apri_bits + 8, 4, 0xC);
  put(words, apri_bits + 12, 1, 1);
  put(words, apri_bits + 13, 4, 0x9);
  put(words, apri_bits + 17, 4, 0x6);
  put(words, apri_bits + 45, 9, 0x101);
  put(words, apri_bits + 54, 8, 0x21);
  put(words, apri_bits + 62, 3, 2);
  put(words, apri_bits + 68, 1, 1);
  put(words, apri_bits + 69, 4, 0x3);
  put(words, apri_bits + 85, 2, kRunResume);
  Task t = unpack_task(words.data());
  check(t.lmax == 0xBEEF, "Lmax above the interference fields of task_t");
  check(t.factor[0] == 0x1234 && t.factor[1] == 0 && t.factor[3] == 0, "factor[0] above t1 in task_t");
  check(t.weight[0] == 0x0777, "weight[0] above factor in task_t");
  check(t.tag == 0xA5, "tag at the top of task_t");
  check(t.level_index[0] == 1 && t.level_index[1] == 0 && t.level_interferer[1] && !t.level_interferer[0],
        "level_index and level_interferer at the bottom of task_t");
  check(t.cls_group == 0xC && t.resume_s1_cap_hit, "cls_group and resume_s1_cap_hit in task_t");
  check(t.path_re[0] == 0x9 && t.path_im[0] == 0x6 && t.path_re[1] == 0, "path[0] in task_t");
  check(t.visits_start == 0x101 && t.s1_limit == 0x21 && t.ns == 2, "u, S1 and ns in task_t");
  check(t.drop[3] && !t.drop[0] && t.alphabet[0] == 0x3 && t.alphabet[1] == 0 && t.run == kRunResume,
        "drop, alphabet and run in task_t");
  std::vector<uint32_t> qwords(static_cast<size_t>(qr_words), 0);
  put(qwords, 4, 16, 0x4321);
  put(qwords, 4 + 64, 16, 0x0555);
  put(qwords, 2, 1, 1);
  QrOut o = unpack_qr_out(qwords.data());
  check(o.factor[0] == 0x4321 && o.weight[0] == 0x0555 && o.factor[1] == 0, "factor and weight in qr_out_t");
  check(o.drop[2] && !o.drop[0] && !o.drop[3], "drop at the bottom of qr_out_t");

  // Result: ns above the iterative fields, prunes above it
  const int result_words = (result_bits() + 31) / 32;
  std::vector<uint32_t> rwords(static_cast<size_t>(result_words), 0);
  // The iterative fields take the 577 bits below ns
  put(rwords, 577, 3, 3);
  put(rwords, 580, 9, 0x1AB);
  Result res = unpack_result(rwords.data());
  check(res.ns == 3 && res.prunes == 0x1AB, "ns and prunes in result_t");

  // Round trips of the classification records
  auto round_trip = [&](int bits, auto unpack, auto pack, const char* name) {
    const int count = (bits + 31) / 32;
    for (int n = 0; n < 100; n++) {
      std::vector<uint32_t> in(static_cast<size_t>(count));
      for (auto& w : in) w = rng();
      in.back() &= ~0u >> (count * 32 - bits);
      auto value = unpack(in.data());
      std::vector<uint32_t> out(static_cast<size_t>(count), 0);
      pack(value, out.data());
      check(out == in, std::string(name) + " round trip");
    }
  };
  round_trip(park_bits(), unpack_park, pack_park, "park_t");
  round_trip(cls_intake_bits(), unpack_cls_intake, pack_cls_intake, "cls_intake_t");
  round_trip(cls_decision_bits(), unpack_cls_decision, pack_cls_decision, "cls_decision_t");
  round_trip(rerun_bits(), unpack_rerun, pack_rerun, "rerun_t");

  // Park record: s1_cap_hit at the bottom, visits, then vote[0] = {valid, modulation}
  std::vector<uint32_t> pwords(static_cast<size_t>((park_bits() + 31) / 32), 0);
  put(pwords, 0, 1, 1);
  put(pwords, 1, 9, 0x13);
  put(pwords, 10, 3, 0x6);
  put(pwords, 16 + 4 * 8 - 8, 4, 0x5);
  put(pwords, park_bits() - 8, 8, 0x81);
  Park park = unpack_park(pwords.data());
  check(park.s1_cap_hit && park.visits == 0x13 && park.vote[0].valid && park.vote[0].mod == 2 && !park.vote[1].valid,
        "s1_cap_hit, visits and vote[0] in park_t");
  check(park.path_re[3] == 0x5 && park.path_im[3] == 0 && park.tag == 0x81, "path[3] and tag in park_t");
  std::vector<uint32_t> dwords(1, 0);
  put(dwords, 0, 2, 3);
  put(dwords, 4, 4, 0x9);
  ClsDecision decision = unpack_cls_decision(dwords.data());
  check(decision.decision[0] == 3 && decision.decision[1] == 0 && decision.cls_group == 0x9,
        "decision[0] and cls_group in cls_decision_t");
}

// Second implementation of the search, recursive and with explicit sorted child lists.
// Its stage 1 runs the older visit rule, in which every sibling is visited and a failing
// node climbs one level, without a limit. The look-ahead rule's run is that log without
// the failing siblings, cut at the limit, and stage 2 starts from the best leaf of the cut.
struct AltSearch {
  struct Best {
    size_t at = 0;
    uint32_t radius = 0;
    int re[kMaxLayers] = {};
    int im[kMaxLayers] = {};
    uint32_t pm[kMaxLayers + 1] = {};
    int64_t cr[kMaxLayers] = {};
    int64_t ci[kMaxLayers] = {};
  };

  const Task& t;
  int limit = 1 << 28;
  int visits = 0;
  int old_visits = 0;
  bool capped = false;
  std::vector<NodeVisit> old_log;
  std::vector<NodeVisit> new_log;
  std::vector<Best> leaves;
  bool have = false;
  uint32_t radius = 0;
  int path_re[kMaxLayers] = {};
  int path_im[kMaxLayers] = {};
  int best_re[kMaxLayers] = {};
  int best_im[kMaxLayers] = {};
  uint32_t pm[kMaxLayers + 1] = {};
  uint32_t best_pm[kMaxLayers + 1] = {};
  int64_t best_cr[kMaxLayers] = {};
  int64_t best_ci[kMaxLayers] = {};
  int64_t cur_cr[kMaxLayers] = {};
  int64_t cur_ci[kMaxLayers] = {};

  explicit AltSearch(const Task& task) : t(task) {}

  uint32_t add(uint32_t parent, int64_t cr, int64_t ci, int k, int index_re, int index_im) const {
    int mod = t.level_mod[k];
    int side = mod_side(mod);
    Cplx c;
    c.re = cr;
    c.im = ci;
    int64_t m = int64_t(parent) + ref_increment(c, mod, 2 * index_re - side + 1, 2 * index_im - side + 1, t.weight[k]);
    return m > int64_t(kMetricMax) ? kMetricMax : uint32_t(m);
  }

  void centre(int k, const int* xr, const int* xi, int64_t& cr, int64_t& ci) const {
    int side = mod_side(t.level_mod[k]);
    cr = t.ybar[k].re;
    ci = t.ybar[k].im;
    for (int j = k + 1; j < t.nt; j++) {
      int sj = mod_side(t.level_mod[j]);
      int64_t vr = 2 * xr[j] - sj + 1;
      int64_t vi = 2 * xi[j] - sj + 1;
      const Cplx& r = t.rbar[rbar_index(k, j)];
      cr -= r.re * vr - r.im * vi;
      ci -= r.re * vi + r.im * vr;
    }
    cr = std::max<int64_t>(std::min<int64_t>(cr, (side + 8) * 1024 - 1), -(side + 8) * 1024);
    ci = std::max<int64_t>(std::min<int64_t>(ci, (side + 8) * 1024 - 1), -(side + 8) * 1024);
  }

  // false ends the whole stage
  bool level(int k) {
    int side = mod_side(t.level_mod[k]);
    int64_t cr = 0;
    int64_t ci = 0;
    centre(k, path_re, path_im, cr, ci);
    cur_cr[k] = cr;
    cur_ci[k] = ci;
    int64_t shifted_re = ref_shifted(cr, t.factor[k]);
    int64_t shifted_im = ref_shifted(ci, t.factor[k]);
    std::vector<int> sr = ref_axis_set(shifted_re, side);
    std::vector<int> si = ref_axis_set(shifted_im, side);
    struct Cell {
      uint32_t d;
      int i;
      int j;
    };
    std::vector<Cell> cells;
    for (int i = 0; i < int(sr.size()); i++)
      for (int j = 0; j < int(si.size()); j++)
        cells.push_back(Cell{ref_order_term(shifted_re, 2 * sr[size_t(i)] - side + 1) +
                                 ref_order_term(shifted_im, 2 * si[size_t(j)] - side + 1),
                             i, j});
    std::sort(cells.begin(), cells.end(), [](const Cell& a, const Cell& b) {
      if (a.d != b.d) return a.d < b.d;
      if (a.i != b.i) return a.i < b.i;
      return a.j < b.j;
    });
    size_t next = 0;
    while (true) {
      if (visits >= limit) {
        capped = true;
        return false;
      }
      if (next == cells.size()) return k != t.nt - 1;
      const Cell& c = cells[next++];
      visits++;
      uint32_t m = add(pm[k + 1], cr, ci, k, sr[size_t(c.i)], si[size_t(c.j)]);
      NodeVisit v;
      v.stage = 1;
      v.level = k;
      v.index_re = sr[size_t(c.i)];
      v.index_im = si[size_t(c.j)];
      v.centre.re = cr;
      v.centre.im = ci;
      v.parent = pm[k + 1];
      v.metric = m;
      v.mod = t.level_mod[k];
      v.first = next == 1;
      v.passed = !(have && m >= radius);
      old_log.push_back(v);
      if (!v.passed) return k != t.nt - 1;
      path_re[k] = sr[size_t(c.i)];
      path_im[k] = si[size_t(c.j)];
      if (k == 0) {
        have = true;
        radius = m;
        Best b;
        b.at = old_log.size() - 1;
        b.radius = m;
        for (int j = 0; j < t.nt; j++) {
          b.re[j] = path_re[j];
          b.im[j] = path_im[j];
          b.pm[j] = j == 0 ? m : pm[j];
          b.cr[j] = cur_cr[j];
          b.ci[j] = cur_ci[j];
        }
        leaves.push_back(b);
        return t.nt != 1;
      }
      pm[k] = m;
      if (!level(k - 1)) return false;
    }
  }

  Result run() {
    Result r;
    r.tag = t.tag;
    r.slot = t.slot;
    r.nt = t.nt;
    for (int k = 0; k < kMaxLayers; k++) r.level_mod[k] = t.level_mod[k];
    level(t.nt - 1);
    old_visits = visits;

    // The look-ahead rule: failing siblings dropped, then the limit
    const size_t cut = size_t(std::min(t.t1, t.cap));
    size_t last = 0;
    for (size_t n = 0; n < old_log.size() && new_log.size() < cut; n++) {
      if (!old_log[n].passed && !old_log[n].first) continue;
      new_log.push_back(old_log[n]);
      last = n;
    }
    visits = int(new_log.size());
    capped = new_log.size() == cut && t.nt != 1;
    have = false;
    for (const Best& b : leaves) {
      if (b.at > last || new_log.empty()) break;
      have = true;
      radius = b.radius;
      std::copy(b.re, b.re + kMaxLayers, best_re);
      std::copy(b.im, b.im + kMaxLayers, best_im);
      std::copy(b.pm, b.pm + kMaxLayers + 1, best_pm);
      std::copy(b.cr, b.cr + kMaxLayers, best_cr);
      std::copy(b.ci, b.ci + kMaxLayers, best_ci);
    }
    best_pm[t.nt] = 0;
    r.s1_cap_hit = capped;
    if (!have) {
      r.visits = visits;
      return r;
    }
    uint32_t thr = std::min<uint64_t>(uint64_t(radius) + uint64_t(t.lmax), kMetricMax);
    std::vector<std::vector<int64_t>> mu(4, std::vector<int64_t>(8, -1));
    int labels[kMaxLayers];
    for (int k = 0; k < t.nt; k++) labels[k] = label_of_indices(t.level_mod[k], best_re[k], best_im[k]);
    for (int i = 1; i <= t.nt; i++) {
      int k = t.nt - i;
      int mod = t.level_mod[k];
      int side = mod_side(mod);
      std::vector<std::pair<uint32_t, int>> ranked;
      for (int q = 0; q < mod_bits(mod); q++) {
        int ir = 0;
        int ii = 0;
        indices_of_label(mod, labels[k] ^ (1 << q), ir, ii);
        ranked.push_back({ref_order_term(ref_shifted(best_cr[k], t.factor[k]), 2 * ir - side + 1) +
                              ref_order_term(ref_shifted(best_ci[k], t.factor[k]), 2 * ii - side + 1),
                          q});
      }
      std::sort(ranked.begin(), ranked.end());
      ranked.resize(size_t(std::min<int>(t.b[i - 1], int(ranked.size()))));
      for (auto& cand : ranked) {
        int xr[kMaxLayers];
        int xi[kMaxLayers];
        std::copy(best_re, best_re + kMaxLayers, xr);
        std::copy(best_im, best_im + kMaxLayers, xi);
        indices_of_label(mod, labels[k] ^ (1 << cand.second), xr[k], xi[k]);
        uint32_t m = best_pm[k + 1];
        bool ok = true;
        for (int j = k; j >= 0; j--) {
          if (visits >= t.cap) {
            r.s2_cap_hit = true;
            goto done;
          }
          visits++;
          int64_t cr = best_cr[k];
          int64_t ci = best_ci[k];
          if (j < k) {
            centre(j, xr, xi, cr, ci);
            int sj = mod_side(t.level_mod[j]);
            xr[j] = ref_axis_set(ref_shifted(cr, t.factor[j]), sj)[0];
            xi[j] = ref_axis_set(ref_shifted(ci, t.factor[j]), sj)[0];
          }
          m = add(m, cr, ci, j, xr[j], xi[j]);
          if (m >= thr) {
            r.prunes++;
            ok = false;
            break;
          }
        }
        if (!ok) continue;
        if (m < radius) r.counter_beat_ml = true;
        for (int j = 0; j < t.nt; j++) {
          int diff = label_of_indices(t.level_mod[j], xr[j], xi[j]) ^ labels[j];
          for (int q = 0; q < mod_bits(t.level_mod[j]); q++)
            if (((diff >> q) & 1) && (mu[size_t(j)][size_t(q)] < 0 || m < mu[size_t(j)][size_t(q)]))
              mu[size_t(j)][size_t(q)] = m;
        }
      }
    }
  done:
    r.visits = visits;
    for (int k = 0; k < t.nt; k++) {
      r.label[k] = labels[k];
      for (int q = 0; q < mod_bits(t.level_mod[k]); q++) {
        int64_t u = mu[size_t(k)][size_t(q)];
        r.delta[k][q] = u < 0 ? t.lmax : int(std::max<int64_t>(u - int64_t(radius), 0));
      }
    }
    return r;
  }
};

bool same_result(const Result& a, const Result& b) {
  if (a.tag != b.tag || a.slot != b.slot || a.nt != b.nt || a.visits != b.visits) return false;
  if (a.s1_cap_hit != b.s1_cap_hit || a.s2_cap_hit != b.s2_cap_hit) return false;
  if (a.counter_beat_ml != b.counter_beat_ml || a.prunes != b.prunes) return false;
  for (int k = 0; k < kMaxLayers; k++) {
    if (a.level_mod[k] != b.level_mod[k] || a.label[k] != b.label[k]) return false;
    for (int q = 0; q < kBitsMax; q++)
      if (a.delta[k][q] != b.delta[k][q]) return false;
  }
  return true;
}

bool same_node(const NodeVisit& a, const NodeVisit& b) {
  return a.level == b.level && a.mod == b.mod && a.index_re == b.index_re && a.index_im == b.index_im &&
         a.metric == b.metric && a.parent == b.parent && a.centre.re == b.centre.re && a.centre.im == b.centre.im;
}

bool same_stage1(const SearchTrace& tr, const std::vector<NodeVisit>& expected) {
  std::vector<NodeVisit> got;
  for (const NodeVisit& v : tr.nodes)
    if (v.stage == 1) got.push_back(v);
  if (got.size() != expected.size()) return false;
  for (size_t n = 0; n < got.size(); n++)
    if (!same_node(got[n], expected[n]) || got[n].first != expected[n].first ||
        got[n].passed != expected[n].passed)
      return false;
  return true;
}

bool same_passing(const SearchTrace& tr, const std::vector<NodeVisit>& old_log) {
  std::vector<NodeVisit> got;
  std::vector<NodeVisit> want;
  for (const NodeVisit& v : tr.nodes)
    if (v.stage == 1 && v.passed) got.push_back(v);
  for (const NodeVisit& v : old_log)
    if (v.passed) want.push_back(v);
  if (got.size() != want.size()) return false;
  for (size_t n = 0; n < got.size(); n++)
    if (!same_node(got[n], want[n])) return false;
  return true;
}

// Inputs on a coarse grid make ties in the child order and the ranking common
void test_against_second_search(std::mt19937& rng) {
  long long old_visits = 0;
  long long new_visits = 0;
  for (int n = 0; n < 20000; n++) {
    int nt = 1 + int(rng() % 4);
    bool coarse = (n % 2) == 0;
    Task t = random_task(rng, nt, 3, coarse ? 256 : 65535);
    if (coarse) {
      for (int k = 0; k < kMaxLayers; k++) {
        int side = mod_side(t.level_mod[k]);
        t.ybar[k].re = (int(rng() % unsigned(4 * side + 5)) - 2 * side - 2) * 512;
        t.ybar[k].im = (int(rng() % unsigned(4 * side + 5)) - 2 * side - 2) * 512;
        t.weight[k] = 64 * int(rng() % 5);
        t.factor[k] = 1024 * int(1 + rng() % 6);
      }
      for (int i = 0; i < kNumRbar; i++) {
        t.rbar[i].re = (int(rng() % 5) - 2) * 512;
        t.rbar[i].im = (int(rng() % 5) - 2) * 512;
      }
    }
    t.t1 = nt + int(rng() % 80);
    for (int i = 0; i < kMaxLayers; i++) t.b[i] = 1 + int(rng() % 8);
    t.cap = (n % 4 == 1) ? t.t1 + int(rng() % unsigned(t2_of(t) + 1)) : t.t1 + t2_of(t);
    t.lmax = 1 + int(rng() % (coarse ? 1500 : 65535));
    std::string id = "second search case " + std::to_string(n);
    SearchTrace tr;
    tr.log_nodes = true;
    Result a = engine(t, &tr);
    AltSearch alt(t);
    Result b = alt.run();
    check(same_result(a, b), id + ": results differ");
    check(same_stage1(tr, alt.new_log), id + ": stage-1 visits differ");
    check(a.visits <= t.cap && tr.s1_visits <= t.t1, id + ": above T1 or the cap");

    // Without a limit against the older rule
    Task free = t;
    free.t1 = 1 << 20;
    free.cap = free.t1 + t2_of(free);
    SearchTrace ft;
    ft.log_nodes = true;
    engine(free, &ft);
    AltSearch old(free);
    old.run();
    const AltSearch::Best& leaf = old.leaves.back();
    bool same_leaf = ft.d_ml == leaf.radius;
    for (int j = 0; j < nt; j++)
      same_leaf = same_leaf && ft.index_re[j] == leaf.re[j] && ft.index_im[j] == leaf.im[j] &&
                  ft.metric[j] == leaf.pm[j];
    check(same_leaf, id + ": best leaf without a limit differs from the older rule's");
    check(same_passing(ft, old.old_log), id + ": passing nodes differ from the older rule's");
    check(ft.s1_visits <= old.old_visits, id + ": more visits than the older rule");
    old_visits += old.old_visits;
    new_visits += ft.s1_visits;
  }
  std::printf("plain stage 1 without a limit: %lld visits against %lld under the older rule\n", new_visits,
              old_visits);
  check(new_visits < old_visits, "the look-ahead saved no visit");
}


// QR example: one QPSK layer, h = 1000, sigma^2 = 1000
void test_qr_example() {
  Group g;
  g.slot = 1;
  g.last = true;
  g.symbol = 3;
  g.prb = 200;
  g.sub = 2;
  g.sigma2 = 1000;
  g.h[0][0].re = 1000;
  g.h[1][1].re = 20000;  // layer 1 is not in use
  JobCfg cfg;
  cfg.nt = 1;
  cfg.ns = 1;
  QrOut o = qr(g, cfg, 16);
  check(o.erase == 0 && o.perm[0] == 0, "QR example flags");
  check(o.weight[0] == 64057, "QR example weight " + std::to_string(o.weight[0]));
  // factor = d / (d - v̂) with d = 1024986258 and v̂ = 1024000 from the example
  double factor = 2048.0 * 1024986258.0 / (1024986258.0 - 1024000.0);
  check(std::fabs(o.factor[0] - factor) <= 1, "QR example factor " + std::to_string(o.factor[0]) + " against " +
                                                  std::to_string(factor));
  check(o.filt[0][0].re == 11851 && o.filt[0][0].im == 0 && o.filt_exp[0] == 13,
        "QR example filter " + std::to_string(o.filt[0][0].re) + " >> " + std::to_string(o.filt_exp[0]));
  bool rest_zero = true;
  for (int k = 0; k < kMaxLayers; k++)
    for (int r = 0; r < kRxPerBeat; r++)
      if ((k || r) && (o.filt[k][r].re || o.filt[k][r].im)) rest_zero = false;
  for (int i = 0; i < kNumRbar; i++)
    if (o.rbar[i].re || o.rbar[i].im) rest_zero = false;
  for (int k = 1; k < kMaxLayers; k++)
    if (o.weight[k] || o.factor[k] || o.filt_exp[k] || o.perm[k]) rest_zero = false;
  check(rest_zero, "QR example unused outputs are 0");
  check(o.slot == 1 && o.last && o.symbol == 3 && o.prb == 200 && o.sub == 2, "QR copies metadata");
  Rx rx;
  rx.y[0].re = 707;
  Cplx y[kMaxLayers];
  bool saturated = true;
  rotate(o, rx, 1, y, saturated);
  check(y[0].re == 1023 && y[0].im == 0 && !saturated, "QR example rotation " + std::to_string(y[0].re));

  // Erased and zero-noise groups pass with everything else 0
  g.erase = 1 << kEraseSaturated;
  o = qr(g, cfg, 16);
  check(o.erase == g.erase && o.weight[0] == 0 && o.factor[0] == 0 && o.filt[0][0].re == 0 && o.filt_exp[0] == 0,
        "QR of an erased group");
  g.erase = 0;
  g.sigma2 = 0;
  o = qr(g, cfg, 16);
  check(o.erase == 0 && o.weight[0] == 0 && o.factor[0] == 0 && o.filt[0][0].re == 0, "QR of a zero-noise group");

  // An all-zero column is ill-conditioned at any noise level and any ILL
  cfg.nt = 2;
  cfg.ns = 2;
  for (uint32_t sigma2 : {1u, 1000u, 4000000000u}) {
    for (int ill : {0, 16, 65535}) {
      Group z;
      z.sigma2 = sigma2;
      for (int r = 0; r < kRxPerBeat; r++) z.h[r][0].re = 3000 - 1000 * r;
      o = qr(z, cfg, ill);
      check((o.erase >> kEraseIllCond) & 1, "all-zero column not flagged at sigma^2 " + std::to_string(sigma2));
      // The zero column keeps g = v̂, so its level has δ = 0 and the largest factor
      bool zero_level = false;
      for (int k = 0; k < 2; k++)
        if (o.perm[k] == 1) zero_level = o.factor[k] == 65535;
      check(zero_level, "all-zero column's factor is not 65535 at sigma^2 " + std::to_string(sigma2));
    }
  }
}

// Extreme inputs: full-scale and tiny channels, the noise at both ends of its range
void test_qr_extremes(std::mt19937& rng) {
  const int64_t levels[] = {-32768, 32767, 0, 1, -1};
  const uint32_t noises[] = {1u, 2u, 1000u, 0x7FFFFFFFu, 0xFFFFFFFFu};
  for (int n = 0; n < 3000; n++) {
    JobCfg cfg;
    cfg.nt = 1 + int(rng() % 4);
    cfg.ns = 1 + int(rng() % unsigned(cfg.nt));
    cfg.order_modified = (rng() & 1) != 0;
    for (int l = 0; l < kMaxLayers; l++) cfg.mod[l] = int(rng() % 4);
    Group g;
    int style = int(rng() % 3);
    for (int r = 0; r < kRxPerBeat; r++)
      for (int l = 0; l < kMaxLayers; l++) {
        if (style == 0) {
          g.h[r][l].re = levels[rng() % 5];
          g.h[r][l].im = levels[rng() % 5];
        } else if (style == 1) {
          g.h[r][l].re = int(rng() % 65536) - 32768;
          g.h[r][l].im = int(rng() % 65536) - 32768;
        } else {
          g.h[r][l].re = int(rng() % 5) - 2;
          g.h[r][l].im = int(rng() % 5) - 2;
        }
      }
    g.sigma2 = noises[rng() % 5];
    QrOut o = qr(g, cfg, int(rng() % 65536));
    bool sane = true;
    for (int k = 0; k < kMaxLayers; k++) {
      sane &= o.weight[k] >= 0 && o.weight[k] <= 65535 && o.filt_exp[k] >= 0 && o.filt_exp[k] <= 63;
      sane &= o.factor[k] >= 0 && o.factor[k] <= 65535;
      if (k < cfg.nt && o.erase == 0) sane &= o.factor[k] >= 2048;
      if (k >= cfg.nt) sane &= o.weight[k] == 0 && o.factor[k] == 0 && o.filt_exp[k] == 0 && o.perm[k] == 0;
      for (int r = 0; r < kRxPerBeat; r++)
        sane &= o.filt[k][r].re >= -32768 && o.filt[k][r].re <= 32767 && o.filt[k][r].im >= -32768 &&
                o.filt[k][r].im <= 32767;
    }
    int used = 0;
    for (int k = 0; k < cfg.nt; k++) used |= 1 << o.perm[k];
    sane &= used == (1 << cfg.nt) - 1;
    check(sane, "QR extreme case " + std::to_string(n) + " out of range");
    Rx rx;
    for (int r = 0; r < kRxPerBeat; r++) {
      rx.y[r].re = levels[rng() % 5];
      rx.y[r].im = levels[rng() % 5];
    }
    Cplx y[kMaxLayers];
    bool saturated = false;
    rotate(o, rx, cfg.nt, y, saturated);
    for (int k = 0; k < kMaxLayers; k++)
      check(y[k].re >= -32768 && y[k].re <= 32767 && y[k].im >= -32768 && y[k].im <= 32767, "rotation range");
  }
}

// Floating-point LDL of the same regularized Gram matrix
struct FloatQr {
  int n = 0;
  int perm[kMaxLayers] = {};
  double d[kMaxLayers] = {};
  std::complex<double> u[kMaxLayers][kMaxLayers];
  std::complex<double> hs[kRxPerBeat][kMaxLayers];
  double margin = 1e9;  // smallest relative gap of a pivot choice
  double reach[kMaxLayers] = {};  // S_k / d_k of the QR chapter, "Precision"
  // With a given order: how far each given pivot lies above the smallest
  // candidate, relatively, and S / d of both
  bool order_legal = true;
  double excess[kMaxLayers] = {};
  double pair_reach[kMaxLayers] = {};
};

// The LDL in floating point, pivoting on the smallest candidate, or in the
// order given
FloatQr float_qr(const Group& g, const JobCfg& cfg, const int* order = nullptr) {
  static const double alpha[4] = {1 / std::sqrt(2.0), 1 / std::sqrt(10.0), 1 / std::sqrt(42.0), 1 / std::sqrt(170.0)};
  FloatQr f;
  int n = cfg.nt;
  f.n = n;
  for (int r = 0; r < kRxPerBeat; r++)
    for (int l = 0; l < n; l++)
      f.hs[r][l] = std::complex<double>(double(g.h[r][l].re), double(g.h[r][l].im)) * alpha[cfg.mod[l]];
  std::complex<double> G[kMaxLayers][kMaxLayers];
  for (int l = 0; l < n; l++)
    for (int m = 0; m < n; m++) {
      std::complex<double> sum = 0;
      for (int r = 0; r < kRxPerBeat; r++) sum += std::conj(f.hs[r][l]) * f.hs[r][m];
      if (l == m) sum += double(g.sigma2) * alpha[cfg.mod[l]] * alpha[cfg.mod[l]];
      G[l][m] = sum;
    }
  bool in_set[kMaxLayers] = {};
  for (int l = 0; l < n; l++) in_set[l] = true;
  // S / d of a column still in play after k levels
  auto reach_of = [&](int k, int l) {
    std::complex<double> x[kMaxLayers];
    double sum = 0;
    for (int j = k - 1; j >= 0; j--) {
      x[j] = f.u[j][l];
      for (int i = j + 1; i < k; i++) x[j] -= f.u[j][f.perm[i]] * x[i];
      sum += f.d[j] * std::norm(x[j]);
    }
    return sum / G[l][l].real();
  };
  for (int k = 0; k < n; k++) {
    int p = -1;
    for (int l = 0; l < n; l++) {
      if (!in_set[l] || (cfg.order_modified && k < cfg.ns && l >= cfg.ns)) continue;
      if (p >= 0) f.margin = std::min(f.margin, std::fabs(G[l][l].real() - G[p][p].real()) / G[p][p].real());
      if (p < 0 || G[l][l].real() < G[p][p].real()) p = l;
    }
    if (order) {
      int given = order[k];
      bool allowed = given >= 0 && given < n && in_set[given] && !(cfg.order_modified && k < cfg.ns && given >= cfg.ns);
      f.order_legal &= allowed;
      if (allowed) {
        f.excess[k] = (G[given][given].real() - G[p][p].real()) / G[p][p].real();
        f.pair_reach[k] = reach_of(k, given) + reach_of(k, p);
        p = given;
      }
    }
    f.perm[k] = p;
    in_set[p] = false;
    f.d[k] = G[p][p].real();
    for (int j = 0; j < n; j++)
      if (in_set[j]) f.u[k][j] = G[p][j] / f.d[k];
    for (int i = 0; i < n; i++)
      for (int j = 0; j < n; j++)
        if (in_set[i] && in_set[j]) G[i][j] -= std::conj(G[p][i]) * f.u[k][j];
  }

  // S_k = sum over j < k of d_j |x_j|^2 with x = U_JJ^-1 u_Jk, J the levels above k
  for (int k = 1; k < n; k++) {
    std::complex<double> x[kMaxLayers];
    double sum = 0;
    for (int j = k - 1; j >= 0; j--) {
      x[j] = f.u[j][f.perm[k]];
      for (int i = j + 1; i < k; i++) x[j] -= f.u[j][f.perm[i]] * x[i];
      sum += f.d[j] * std::norm(x[j]);
    }
    f.reach[k] = sum / f.d[k];
  }
  return f;
}

// Relative error bound of a step-9 reciprocal: norm() truncates by less than 2^-15 (1/x larger),
// the floors of rho and q lose less than 2^-14 + 2^-15 (1/x smaller)
constexpr double kRecipError = 3.0 / 32768;

void test_qr_against_float(std::mt19937& rng) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  int compared = 0;
  int order_swaps = 0;
  double worst_w = 0;
  double worst_f = 0;
  double worst_r = 0;
  double worst_y = 0;
  double worst_w_over = 0;
  double worst_reach = 0;
  for (int n = 0; n < 4000; n++) {
    JobCfg cfg;
    cfg.nt = 1 + int(rng() % 4);
    cfg.ns = 1 + int(rng() % unsigned(cfg.nt));
    cfg.order_modified = (rng() & 1) != 0;
    for (int l = 0; l < kMaxLayers; l++) cfg.mod[l] = int(rng() % 4);
    Group g;
    double amp = std::pow(2.0, 6 + int(rng() % 9));
    for (int r = 0; r < kRxPerBeat; r++)
      for (int l = 0; l < kMaxLayers; l++) {
        g.h[r][l].re = int64_t(std::max(-32768.0, std::min(32767.0, std::round(amp * gauss(rng)))));
        g.h[r][l].im = int64_t(std::max(-32768.0, std::min(32767.0, std::round(amp * gauss(rng)))));
      }
    // noise 10 to 40 dB below the channel power
    double snr_db = 10 + double(rng() % 31);
    g.sigma2 = uint32_t(std::max(1.0, amp * amp * std::pow(10.0, -snr_db / 10)));
    QrOut o = qr(g, cfg, 16);
    FloatQr f = float_qr(g, cfg);
    std::string id = "QR case " + std::to_string(n);
    // Well-conditioned groups only. The 16-bit scaled channel of a high-order layer and the
    // 2^-14 reciprocal leave errors of a few 0.1 % that cancellation in the Schur updates amplifies.
    double d_max = 0;
    double d_min = 1e300;
    for (int k = 0; k < cfg.nt; k++) {
      d_max = std::max(d_max, f.d[k]);
      d_min = std::min(d_min, f.d[k]);
    }
    if (o.erase != 0 || f.margin < 1e-3 || d_min < d_max / 16) continue;
    compared++;
    bool same_perm = true;
    for (int k = 0; k < cfg.nt; k++) same_perm &= o.perm[k] == f.perm[k];

    // Each pivot value carries the error bound of the QR chapter ("Precision"),
    // so the block may take a candidate whose floating-point value lies above
    // the smallest by up to the sum of both bounds. The rest is then compared
    // with floating point in the block's order.
    if (!same_perm) {
      FloatQr given = float_qr(g, cfg, o.perm);
      bool explained = given.order_legal;
      for (int k = 0; k < cfg.nt; k++) {
        double spread = kRecipError * given.pair_reach[k];
        explained &= given.excess[k] <= 2 * 2e-2 + spread * (1 + spread);
      }
      check(explained, id + ": level order differs from floating point by more than the pivots' error bound");
      if (!explained) continue;
      order_swaps++;
      f = given;
    }
    for (int k = 0; k < cfg.nt; k++) {
      double w = f.d[k] / double(g.sigma2) * 128;
      if (w < 65000) {
        // The reciprocals' error reaches the weight through the earlier Schur updates
        double spread = kRecipError * f.reach[k];
        double err = std::fabs(o.weight[k] - w) / std::max(w, 1.0);
        worst_w = std::max(worst_w, err);
        worst_w_over =
            std::max(worst_w_over, std::fabs(o.weight[k] - w) / (1 + (2e-2 + spread * (1 + spread)) * w));
        worst_reach = std::max(worst_reach, f.reach[k]);
        check(std::fabs(o.weight[k] - w) <= 1 + (2e-2 + spread * (1 + spread)) * w,
              id + ": weight " + std::to_string(o.weight[k]) + " against " + std::to_string(w) + " at level " +
                  std::to_string(k) + ", S/d " + std::to_string(f.reach[k]));
      }
      static const double den[4] = {2, 10, 42, 170};
      double noise = double(g.sigma2) / den[cfg.mod[f.perm[k]] & 3];
      double factor = 2048.0 * f.d[k] / (f.d[k] - noise);
      if (factor < 30 * 2048) {
        worst_f = std::max(worst_f, std::fabs(o.factor[k] - factor) / factor);
        check(std::fabs(o.factor[k] - factor) <= 1 + 2e-2 * factor,
              id + ": factor " + std::to_string(o.factor[k]) + " against " + std::to_string(factor));
      }
      for (int j = k + 1; j < cfg.nt; j++) {
        std::complex<double> u = f.u[k][f.perm[j]] * 1024.0;
        const Cplx& r = o.rbar[rbar_index(k, j)];
        if (std::abs(u) > 30000) continue;
        double err = std::abs(std::complex<double>(double(r.re), double(r.im)) - u);
        worst_r = std::max(worst_r, err / (1 + std::abs(u)));
        check(err <= 3 + 2e-2 * std::abs(u), id + ": rbar off the floating-point value");
      }
    }
    // A random received vector through the filter
    Rx rx;
    std::complex<double> y[kRxPerBeat];
    for (int r = 0; r < kRxPerBeat; r++) {
      rx.y[r].re = int64_t(std::round(amp * 2 * gauss(rng)));
      rx.y[r].im = int64_t(std::round(amp * 2 * gauss(rng)));
      rx.y[r].re = std::max<int64_t>(-32768, std::min<int64_t>(32767, rx.y[r].re));
      rx.y[r].im = std::max<int64_t>(-32768, std::min<int64_t>(32767, rx.y[r].im));
      y[r] = std::complex<double>(double(rx.y[r].re), double(rx.y[r].im));
    }
    Cplx ybar[kMaxLayers];
    bool saturated = false;
    rotate(o, rx, cfg.nt, ybar, saturated);
    std::complex<double> z[kMaxLayers];
    for (int k = 0; k < cfg.nt; k++) {
      std::complex<double> b = 0;
      for (int r = 0; r < kRxPerBeat; r++) b += std::conj(f.hs[r][f.perm[k]]) * y[r];
      for (int j = 0; j < k; j++) b -= std::conj(f.u[j][f.perm[k]]) * z[j];
      z[k] = b;
      std::complex<double> expect = b / f.d[k] * 1024.0;
      if (std::abs(expect.real()) > 30000 || std::abs(expect.imag()) > 30000) continue;
      double err = std::abs(std::complex<double>(double(ybar[k].re), double(ybar[k].im)) - expect);
      worst_y = std::max(worst_y, err / (1 + std::abs(expect)));
      // The filter runs through the Q5.10 triangle, so its error follows |h| |y| / d, not |ybar|
      double h_norm = 0;
      double y_norm = 0;
      for (int r = 0; r < kRxPerBeat; r++) {
        h_norm += std::norm(f.hs[r][f.perm[k]]);
        y_norm += std::norm(y[r]);
      }
      double scale = 1024.0 * std::sqrt(h_norm * y_norm) / f.d[k];
      check(err <= 4 + 2e-2 * std::abs(expect) + 1e-2 * scale, id + ": ybar " + std::to_string(ybar[k].re) + "," +
                                                    std::to_string(ybar[k].im) + " against " +
                                                    std::to_string(expect.real()) + "," + std::to_string(expect.imag()));
    }
  }
  check(compared > 1500, "too few QR cases compared");
  std::printf("QR against floating point: %d groups, worst relative error weight %.2e, factor %.2e, rbar %.2e, "
              "ybar %.2e\n",
              compared, worst_w, worst_f, worst_r, worst_y);
  std::printf("QR weights: largest S/d %.0f, worst error %.2f of the bound, %d groups in another order\n",
              worst_reach, worst_w_over, order_swaps);
}

void test_determinism(std::mt19937& rng) {
  for (int n = 0; n < 200; n++) {
    Task t = random_task(rng, 1 + int(rng() % 4), 3, 65535);
    t.t1 = t.nt + int(rng() % 40);
    for (int i = 0; i < kMaxLayers; i++) t.b[i] = 1 + int(rng() % 8);
    t.cap = t.t1 + t2_of(t);
    t.lmax = 1 + int(rng() % 65535);
    Result a = engine(t);
    Result b = engine(t);
    check(std::memcmp(&a, &b, sizeof a) == 0, "engine is deterministic");
  }
}

void dump_constellation() {
  for (int mod = 0; mod < 4; mod++) {
    for (int label = 0; label < (1 << mod_bits(mod)); label++) {
      int ir = 0;
      int ii = 0;
      indices_of_label(mod, label, ir, ii);
      std::printf("%d %d %d %d\n", mod, label, 2 * ir - mod_side(mod) + 1, 2 * ii - mod_side(mod) + 1);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1 && std::string(argv[1]) == "--constellation") {
    dump_constellation();
    return 0;
  }
  unsigned seed = 1;
  bool qr_only = false;
  std::string only;
  bool timing = false;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = unsigned(std::atoi(argv[i] + 6));
    if (std::string(argv[i]) == "--qr-float") qr_only = true;
    if (std::strncmp(argv[i], "+only=", 6) == 0) only = std::string(",") + (argv[i] + 6) + ",";
    if (std::string(argv[i]) == "--timing") timing = true;
  }
  std::mt19937 rng(seed);

  // The QR comparison alone, for runs over several seeds
  if (qr_only) {
    test_qr_against_float(rng);
    std::printf("%d checks, %d failed\n", checks, failures);
    if (failures == 0) std::printf("TEST PASSED\n");
    return failures == 0 ? 0 : 1;
  }

  // Groups by name, so that other seeds can run the ones that draw random cases
  const std::vector<std::pair<std::string, std::function<void()>>> groups = {
      {"labels", [&] { test_labels(); }},
      {"worked_example", [&] { test_worked_example(); }},
      {"records", [&] { test_records(rng); }},
      {"first_descent", [&] { test_first_descent(rng); }},
      {"stage2", [&] { test_stage2(rng); }},
      {"second_search", [&] { test_against_second_search(rng); }},
      {"llr", [&] { test_llr(rng); }},
      {"qr_example", [&] { test_qr_example(); }},
      {"qr_float", [&] { test_qr_against_float(rng); }},
      {"qr_extremes", [&] { test_qr_extremes(rng); }},
      {"determinism", [&] { test_determinism(rng); }},
      {"search", [&] { test_search(rng); }},
      {"jobs", [&] { test_jobs(rng); }},
      {"health", [&] { test_health(rng); }},
      {"interference", [&] { test_interference(rng); }},
      {"lookahead", [&] { test_lookahead(rng); }},
      {"apri", [&] { test_apri(rng); }},
      {"apri_jobs", [&] { test_apri_jobs(rng); }},
      {"nr8", [&] { test_nr8_units(rng); }},
      {"nr8_jobs", [&] { test_nr8_jobs(rng); }},
  };
  for (const auto& group : groups) {
    if (!only.empty() && only.find("," + group.first + ",") == std::string::npos) continue;
    auto start = std::chrono::steady_clock::now();
    group.second();
    if (timing) {
      double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
      std::printf("time %s %.1f s\n", group.first.c_str(), seconds);
    }
  }

  std::printf("%d checks, %d failed\n", checks, failures);
  if (failures == 0) std::printf("TEST PASSED\n");
  return failures == 0 ? 0 : 1;
}
