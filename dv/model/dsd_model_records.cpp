// Packed records of the shared package, walked from the most significant member
#include <algorithm>
#include <stdexcept>

#include "dsd_model.h"

namespace dsd {
namespace {

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1u)
      words[bit >> 5] |= mask;
    else
      words[bit >> 5] &= ~mask;
  }
}

// A visitor sees every member in declaration order, the first member at the top
struct Sizer {
  int total = 0;
  void field(int width, int&, bool = false) { total += width; }
  void field(int width, uint32_t&) { total += width; }
  void field(int width, bool&) { total += width; }
  void field(int width, int64_t&, bool) { total += width; }
};

struct Reader {
  const uint32_t* words;
  int pos;
  uint64_t take(int width) {
    pos -= width;
    if (pos < 0) throw std::logic_error("record layout overrun");
    return get_bits(words, pos, width);
  }
  void field(int width, int& value, bool is_signed = false) {
    uint64_t raw = take(width);
    if (is_signed && ((raw >> (width - 1)) & 1u)) raw |= ~uint64_t(0) << width;
    value = int(int64_t(raw));
  }
  void field(int width, uint32_t& value) { value = uint32_t(take(width)); }
  void field(int width, bool& value) { value = take(width) != 0; }
  void field(int width, int64_t& value, bool is_signed) {
    uint64_t raw = take(width);
    if (is_signed && ((raw >> (width - 1)) & 1u)) raw |= ~uint64_t(0) << width;
    value = int64_t(raw);
  }
};

struct Writer {
  uint32_t* words;
  int pos;
  void put(int width, uint64_t value) {
    pos -= width;
    if (pos < 0) throw std::logic_error("record layout overrun");
    set_bits(words, pos, width, value);
  }
  void field(int width, int& value, bool = false) { put(width, uint64_t(int64_t(value))); }
  void field(int width, uint32_t& value) { put(width, value); }
  void field(int width, bool& value) { put(width, value ? 1 : 0); }
  void field(int width, int64_t& value, bool) { put(width, uint64_t(value)); }
};

template <class V>
void visit_cplx(V& v, Cplx& c) {
  v.field(16, c.im, true);
  v.field(16, c.re, true);
}

// axis_pair_t [MAX_LAYERS-1:0], im above re
template <class V>
void visit_path(V& v, int* path_re, int* path_im) {
  for (int k = kMaxLayers - 1; k >= 0; k--) {
    v.field(4, path_im[k]);
    v.field(4, path_re[k]);
  }
}

template <class V>
void visit_lanes(V& v, int llr[kMaxLayers][kBitsMax], int magnitude_bits);

template <class V>
void visit_task(V& v, Task& t) {
  v.field(8, t.tag);
  v.field(1, t.slot);
  v.field(3, t.nt);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(2, t.level_mod[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--) visit_cplx(v, t.ybar[k]);
  for (int i = kNumRbar - 1; i >= 0; i--) visit_cplx(v, t.rbar[i]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(16, t.weight[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(16, t.factor[k]);
  v.field(8, t.t1);
  for (int i = kMaxLayers - 1; i >= 0; i--) v.field(4, t.b[i]);
  v.field(9, t.cap);
  v.field(16, t.lmax);
  v.field(2, t.run);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(4, t.alphabet[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(1, t.drop[k]);
  v.field(3, t.ns);
  v.field(8, t.s1_limit);
  v.field(9, t.visits_start);
  visit_path(v, t.path_re, t.path_im);
  v.field(1, t.resume_s1_cap_hit);
  v.field(4, t.cls_group);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(1, t.level_interferer[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(1, t.level_index[k]);
  v.field(1, t.apri);
  visit_lanes(v, t.apri_llr, 15);
}

template <class V>
void visit_result(V& v, Result& r) {
  v.field(8, r.tag);
  v.field(1, r.slot);
  v.field(3, r.nt);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(2, r.level_mod[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(8, r.label[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--)
    for (int q = kBitsMax - 1; q >= 0; q--) v.field(18, r.delta[k][q], true);
  v.field(9, r.visits);
  v.field(1, r.s1_cap_hit);
  v.field(1, r.s2_cap_hit);
  v.field(1, r.counter_beat_ml);
  v.field(9, r.prunes);
  v.field(3, r.ns);
  v.field(1, r.apri);
  visit_lanes(v, r.apri_llr, 15);
  for (int k = kMaxLayers - 1; k >= 0; k--)
    for (int q = kBitsMax - 1; q >= 0; q--) v.field(1, r.missing[k][q]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(8, r.best_label[k]);
}

template <class V>
void visit_llr_out(V& v, LlrOut& o) {
  v.field(8, o.tag);
  v.field(1, o.erase);
  for (int k = kMaxLayers - 1; k >= 0; k--)
    for (int q = kBitsMax - 1; q >= 0; q--) v.field(8, o.llr[k][q], true);
}

template <class V>
void visit_group(V& v, Group& g) {
  v.field(1, g.slot);
  v.field(1, g.last);
  v.field(1, g.nr8);
  v.field(4, g.symbol);
  v.field(9, g.prb);
  v.field(2, g.sub);
  v.field(6, g.erase);
  v.field(32, g.sigma2);
  for (int r = kMaxRx - 1; r >= 0; r--)
    for (int l = kMaxLayers - 1; l >= 0; l--) visit_cplx(v, g.h[r][l]);
}

template <class V>
void visit_job_cfg(V& v, JobCfg& c) {
  v.field(1, c.reject);
  v.field(16, c.seq);
  v.field(3, c.nt);
  v.field(3, c.ns);
  v.field(2, c.ni);
  v.field(1, c.order_modified);
  v.field(1, c.nr8);
  for (int l = kMaxLayers - 1; l >= 0; l--) v.field(2, c.mod[l]);
  for (int i = 1; i >= 0; i--) v.field(4, c.cand[i]);
  v.field(4, c.sym_first);
  v.field(4, c.sym_count);
  v.field(9, c.prb_first);
  v.field(9, c.prb_count);
  v.field(8, c.t1);
  for (int i = kMaxLayers - 1; i >= 0; i--) v.field(4, c.b[i]);
  v.field(7, c.t2);
  v.field(9, c.cap);
  v.field(16, c.lmax);
  v.field(8, c.llr_scale);
  v.field(7, c.vote_n);
  v.field(8, c.vbias);
  v.field(9, c.group_prbs);
}

template <class V>
void visit_qr_out(V& v, QrOut& o) {
  v.field(1, o.slot);
  v.field(1, o.last);
  v.field(1, o.nr8);
  v.field(4, o.symbol);
  v.field(9, o.prb);
  v.field(2, o.sub);
  v.field(6, o.erase);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(2, o.perm[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--)
    for (int r = kMaxRx - 1; r >= 0; r--) visit_cplx(v, o.filt[k][r]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(6, o.filt_exp[k]);
  for (int i = kNumRbar - 1; i >= 0; i--) visit_cplx(v, o.rbar[i]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(16, o.weight[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(16, o.factor[k]);
  for (int k = kMaxLayers - 1; k >= 0; k--) v.field(1, o.drop[k]);
}

template <class V>
void visit_rx(V& v, Rx& x) {
  v.field(1, x.slot);
  v.field(1, x.nr8);
  for (int r = kMaxRx - 1; r >= 0; r--) visit_cplx(v, x.y[r]);
}

template <class V>
void visit_park(V& v, Park& p) {
  v.field(8, p.tag);
  v.field(1, p.slot);
  v.field(4, p.cls_group);
  visit_path(v, p.path_re, p.path_im);
  for (int i = kNiMax - 1; i >= 0; i--) {
    v.field(1, p.vote[i].valid);
    v.field(2, p.vote[i].mod);
  }
  v.field(9, p.visits);
  v.field(1, p.s1_cap_hit);
}

template <class V>
void visit_cls_intake(V& v, ClsIntake& c) {
  v.field(4, c.cls_group);
  v.field(1, c.slot);
  v.field(1, c.open);
  v.field(7, c.first_tag);
  v.field(7, c.size);
  v.field(1, c.abstain);
}

template <class V>
void visit_cls_decision(V& v, ClsDecision& c) {
  v.field(4, c.cls_group);
  for (int i = kNiMax - 1; i >= 0; i--) v.field(2, c.decision[i]);
}

template <class V>
void visit_rerun(V& v, Rerun& r) {
  v.field(8, r.tag);
  v.field(1, r.slot);
  v.field(4, r.cls_group);
  v.field(1, r.resume);
  visit_path(v, r.path_re, r.path_im);
  v.field(9, r.visits);
  v.field(1, r.s1_cap_hit);
}

// Sign and magnitude lanes of apri_t (7-bit) and apri_scaled_t (15-bit), [3][7] on top
template <class V>
void visit_lanes(V& v, int llr[kMaxLayers][kBitsMax], int magnitude_bits) {
  for (int k = kMaxLayers - 1; k >= 0; k--) {
    for (int q = kBitsMax - 1; q >= 0; q--) {
      bool sign = llr[k][q] < 0;
      int magnitude = sign ? -llr[k][q] : llr[k][q];
      v.field(1, sign);
      v.field(magnitude_bits, magnitude);
      llr[k][q] = sign ? -magnitude : magnitude;
    }
  }
}

struct ApriLanes {
  int llr[kMaxLayers][kBitsMax] = {};
};

struct ApriCfg {
  bool iterative = false;
  int scale = 0;
};

template <class V>
void visit_apri_t(V& v, ApriLanes& a) {
  visit_lanes(v, a.llr, 7);
}

template <class V>
void visit_apri_rec(V& v, ApriRec& r) {
  v.field(1, r.slot);
  v.field(1, r.missing);
  visit_lanes(v, r.llr, 7);
}

template <class V>
void visit_apri_scaled(V& v, ApriLanes& a) {
  visit_lanes(v, a.llr, 15);
}

template <class V>
void visit_apri_cfg(V& v, ApriCfg& c) {
  v.field(1, c.iterative);
  v.field(8, c.scale);
}

template <class T, void (*Visit)(Sizer&, T&)>
int size_of() {
  Sizer s;
  T t;
  Visit(s, t);
  return s.total;
}

}  // namespace

int task_bits() { return size_of<Task, visit_task<Sizer>>(); }
int result_bits() { return size_of<Result, visit_result<Sizer>>(); }
int llr_out_bits() { return size_of<LlrOut, visit_llr_out<Sizer>>(); }
int group_bits() { return size_of<Group, visit_group<Sizer>>(); }
int job_cfg_bits() { return size_of<JobCfg, visit_job_cfg<Sizer>>(); }
int qr_out_bits() { return size_of<QrOut, visit_qr_out<Sizer>>(); }
int rx_bits() { return size_of<Rx, visit_rx<Sizer>>(); }
int park_bits() { return size_of<Park, visit_park<Sizer>>(); }
int cls_intake_bits() { return size_of<ClsIntake, visit_cls_intake<Sizer>>(); }
int cls_decision_bits() { return size_of<ClsDecision, visit_cls_decision<Sizer>>(); }
int rerun_bits() { return size_of<Rerun, visit_rerun<Sizer>>(); }
int apri_t_bits() { return size_of<ApriLanes, visit_apri_t<Sizer>>(); }
int apri_rec_bits() { return size_of<ApriRec, visit_apri_rec<Sizer>>(); }
int apri_scaled_bits() { return size_of<ApriLanes, visit_apri_scaled<Sizer>>(); }
int apri_cfg_bits() { return size_of<ApriCfg, visit_apri_cfg<Sizer>>(); }

Task unpack_task(const uint32_t* bits) {
  Task t;
  Reader r{bits, task_bits()};
  visit_task(r, t);
  return t;
}

void pack_task(const Task& task, uint32_t* bits) {
  Task t = task;
  Writer w{bits, task_bits()};
  visit_task(w, t);
}

Result unpack_result(const uint32_t* bits) {
  Result t;
  Reader r{bits, result_bits()};
  visit_result(r, t);
  return t;
}

void pack_result(const Result& result, uint32_t* bits) {
  Result t = result;
  Writer w{bits, result_bits()};
  visit_result(w, t);
}

void pack_llr_out(const LlrOut& out, uint32_t* bits) {
  LlrOut t = out;
  Writer w{bits, llr_out_bits()};
  visit_llr_out(w, t);
}

Group unpack_group(const uint32_t* bits) {
  Group t;
  Reader r{bits, group_bits()};
  visit_group(r, t);
  return t;
}

void pack_group(const Group& group, uint32_t* bits) {
  Group t = group;
  Writer w{bits, group_bits()};
  visit_group(w, t);
}

JobCfg unpack_job_cfg(const uint32_t* bits) {
  JobCfg t;
  Reader r{bits, job_cfg_bits()};
  visit_job_cfg(r, t);
  return t;
}

void pack_job_cfg(const JobCfg& cfg, uint32_t* bits) {
  JobCfg t = cfg;
  Writer w{bits, job_cfg_bits()};
  visit_job_cfg(w, t);
}

QrOut unpack_qr_out(const uint32_t* bits) {
  QrOut t;
  Reader r{bits, qr_out_bits()};
  visit_qr_out(r, t);
  return t;
}

void pack_qr_out(const QrOut& out, uint32_t* bits) {
  QrOut t = out;
  Writer w{bits, qr_out_bits()};
  visit_qr_out(w, t);
}

Rx unpack_rx(const uint32_t* bits) {
  Rx t;
  Reader r{bits, rx_bits()};
  visit_rx(r, t);
  return t;
}

void pack_rx(const Rx& rx, uint32_t* bits) {
  Rx t = rx;
  Writer w{bits, rx_bits()};
  visit_rx(w, t);
}

#define DSD_RECORD_PACKING(Type, name)                  \
  Type unpack_##name(const uint32_t* bits) {            \
    Type t;                                             \
    Reader r{bits, name##_bits()};                      \
    visit_##name(r, t);                                 \
    return t;                                           \
  }                                                     \
  void pack_##name(const Type& value, uint32_t* bits) { \
    Type t = value;                                     \
    Writer w{bits, name##_bits()};                      \
    visit_##name(w, t);                                 \
  }

DSD_RECORD_PACKING(Park, park)
DSD_RECORD_PACKING(ClsIntake, cls_intake)
DSD_RECORD_PACKING(ClsDecision, cls_decision)
DSD_RECORD_PACKING(Rerun, rerun)
DSD_RECORD_PACKING(ApriRec, apri_rec)

void pack_apri_t(const int llr[kMaxLayers][kBitsMax], uint32_t* bits) {
  ApriLanes a;
  std::copy(&llr[0][0], &llr[0][0] + kMaxLayers * kBitsMax, &a.llr[0][0]);
  Writer w{bits, apri_t_bits()};
  visit_apri_t(w, a);
}

void unpack_apri_t(const uint32_t* bits, int llr[kMaxLayers][kBitsMax]) {
  ApriLanes a;
  Reader r{bits, apri_t_bits()};
  visit_apri_t(r, a);
  std::copy(&a.llr[0][0], &a.llr[0][0] + kMaxLayers * kBitsMax, &llr[0][0]);
}

void pack_apri_scaled(const int llr[kMaxLayers][kBitsMax], uint32_t* bits) {
  ApriLanes a;
  std::copy(&llr[0][0], &llr[0][0] + kMaxLayers * kBitsMax, &a.llr[0][0]);
  Writer w{bits, apri_scaled_bits()};
  visit_apri_scaled(w, a);
}

void unpack_apri_scaled(const uint32_t* bits, int llr[kMaxLayers][kBitsMax]) {
  ApriLanes a;
  Reader r{bits, apri_scaled_bits()};
  visit_apri_scaled(r, a);
  std::copy(&a.llr[0][0], &a.llr[0][0] + kMaxLayers * kBitsMax, &llr[0][0]);
}

// Lane 8k + q at bits [17(8k+q)+16 : 17(8k+q)]
void pack_delta_wide(const Result& result, uint32_t* bits) {
  for (int k = 0; k < kMaxLayers; k++)
    for (int q = 0; q < kBitsMax; q++) set_bits(bits, 17 * (8 * k + q), 17, uint64_t(result.delta[k][q]) & 0x1FFFF);
}

uint32_t missing_flags(const Result& result) {
  uint32_t flags = 0;
  for (int k = 0; k < kMaxLayers; k++)
    for (int q = 0; q < kBitsMax; q++)
      if (result.missing[k][q]) flags |= 1u << (8 * k + q);
  return flags;
}

}  // namespace dsd
