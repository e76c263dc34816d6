// DPI-C entry points of the reference model
#include <algorithm>
#include <cstring>
#include <vector>

#include "dsd_model.h"

#if __has_include("svdpi.h")
#include "svdpi.h"
#else
typedef uint32_t svBitVecVal;
typedef unsigned char svBit;
#endif

namespace {

int words_of(int bits) { return (bits + 31) / 32; }

// Copy the input so that bits above the record never reach the model
std::vector<uint32_t> input_copy(const svBitVecVal* bits, int width) {
  std::vector<uint32_t> words(size_t(words_of(width)), 0);
  for (int w = 0; w < words_of(width); w++) words[size_t(w)] = bits[w];
  int spare = words_of(width) * 32 - width;
  if (spare) words.back() &= ~0u >> spare;
  return words;
}

void clear_output(svBitVecVal* bits, int width) {
  std::memset(bits, 0, sizeof(svBitVecVal) * size_t(words_of(width)));
}

}  // namespace

extern "C" {

// Widths of the records as the model lays them out, compared with $bits on the SV side
int dsd_model_record_bits(int record) {
  switch (record) {
    case 0: return dsd::task_bits();
    case 1: return dsd::result_bits();
    case 2: return dsd::llr_out_bits();
    case 3: return dsd::group_bits();
    case 4: return dsd::job_cfg_bits();
    case 5: return dsd::qr_out_bits();
    case 6: return dsd::rx_bits();
    case 7: return dsd::park_bits();
    case 8: return dsd::cls_intake_bits();
    case 9: return dsd::cls_decision_bits();
    case 10: return dsd::rerun_bits();
    case 11: return dsd::apri_rec_bits();
    case 12: return dsd::apri_t_bits();
    case 13: return dsd::apri_scaled_bits();
    case 14: return dsd::apri_cfg_bits();
    default: return -1;
  }
}

void dsd_model_engine(const svBitVecVal* task_in, svBitVecVal* result) {
  std::vector<uint32_t> in = input_copy(task_in, dsd::task_bits());
  dsd::Task task = dsd::unpack_task(in.data());
  dsd::Result res = dsd::engine(task);
  clear_output(result, dsd::result_bits());
  dsd::pack_result(res, result);
}

// One RE through any run; an extended run returns 1 and its park record, the others 0 and a result
int dsd_model_engine_run(const svBitVecVal* task_in, svBitVecVal* result, svBitVecVal* park) {
  std::vector<uint32_t> in = input_copy(task_in, dsd::task_bits());
  dsd::EngineOut out = dsd::run_engine(dsd::unpack_task(in.data()));
  clear_output(result, dsd::result_bits());
  clear_output(park, dsd::park_bits());
  if (out.parked) {
    dsd::pack_park(out.park, park);
    return 1;
  }
  dsd::pack_result(out.result, result);
  return 0;
}

// Iterative jobs: task_t with the appended apri_scaled_t and iterative bit given apart.
// The result's appended fields come apart too: apri_scaled_t as the task's, Δ of 17 bits
// in delta_wide (lane 8k + q) and the missing flags; result_t's own delta holds Δ up to 65,535.
void dsd_model_engine_apri(const svBitVecVal* task_in, const svBitVecVal* apri_in, svBit iterative,
                           svBitVecVal* result, svBitVecVal* apri_out, svBitVecVal* delta_wide,
                           svBitVecVal* missing) {
  std::vector<uint32_t> in = input_copy(task_in, dsd::task_bits());
  std::vector<uint32_t> lanes = input_copy(apri_in, dsd::apri_scaled_bits());
  dsd::Task task = dsd::unpack_task(in.data());
  task.apri = iterative != 0;
  dsd::unpack_apri_scaled(lanes.data(), task.apri_llr);
  dsd::Result res = dsd::engine(task);
  clear_output(result, dsd::result_bits());
  clear_output(apri_out, dsd::apri_scaled_bits());
  clear_output(delta_wide, 17 * dsd::kMaxLayers * dsd::kBitsMax);
  dsd::pack_delta_wide(res, delta_wide);
  missing[0] = dsd::missing_flags(res);
  dsd::pack_apri_scaled(task.apri_llr, apri_out);
  dsd::Result narrow = res;
  for (int k = 0; k < dsd::kMaxLayers; k++)
    for (int q = 0; q < dsd::kBitsMax; q++) narrow.delta[k][q] = std::min(narrow.delta[k][q], 0xFFFF);
  dsd::pack_result(narrow, result);
}

// LLR bytes of an iterative result from its appended fields; Lmax is the job's
void dsd_model_llr_apri(const svBitVecVal* result, const svBitVecVal* apri_in, svBit iterative,
                        const svBitVecVal* delta_wide, const svBitVecVal* missing, const svBitVecVal* lmax,
                        const svBitVecVal* llr_scale, svBitVecVal* llr_out) {
  std::vector<uint32_t> in = input_copy(result, dsd::result_bits());
  std::vector<uint32_t> lanes = input_copy(apri_in, dsd::apri_scaled_bits());
  std::vector<uint32_t> wide = input_copy(delta_wide, 17 * dsd::kMaxLayers * dsd::kBitsMax);
  dsd::Result res = dsd::unpack_result(in.data());
  res.apri = iterative != 0;
  res.lmax = int(lmax[0] & 0xFFFFu);
  dsd::unpack_apri_scaled(lanes.data(), res.apri_llr);
  for (int k = 0; k < dsd::kMaxLayers; k++) {
    for (int q = 0; q < dsd::kBitsMax; q++) {
      int lane = 8 * k + q;
      if (res.apri) {
        int value = 0;
        for (int b = 0; b < 17; b++) value |= int((wide[size_t((17 * lane + b) / 32)] >> ((17 * lane + b) % 32)) & 1u) << b;
        res.delta[k][q] = value;
      }
      res.missing[k][q] = res.apri && ((missing[0] >> lane) & 1u);
    }
  }
  dsd::LlrOut out = dsd::llr(res, int(llr_scale[0] & 0xFFu));
  clear_output(llr_out, dsd::llr_out_bits());
  dsd::pack_llr_out(out, llr_out);
}

// Decision of one interferer: votes[m] is V(m) in bits [7m+6:7m]
int dsd_model_decide(const svBitVecVal* cand, const svBitVecVal* votes, const svBitVecVal* vbias) {
  int v[dsd::kNumMods];
  uint32_t packed = votes[0] & 0x0FFFFFFFu;
  for (int m = 0; m < dsd::kNumMods; m++) v[m] = int((packed >> (7 * m)) & 0x7Fu);
  return dsd::decide(int(cand[0] & 0xFu), v, int(vbias[0] & 0xFFu));
}

// Stage-1 limit S1 of a run: 0 decided, 1 extended, 2 resume, 3 re-run
int dsd_model_s1_limit(int kind, int t1, int cap, int nt, int ns, int visits_start) {
  return dsd::run_s1_limit(kind, t1, cap, nt, ns, visits_start);
}

void dsd_model_llr(const svBitVecVal* result, const svBitVecVal* llr_scale, svBitVecVal* llr_out) {
  std::vector<uint32_t> in = input_copy(result, dsd::result_bits());
  dsd::Result res = dsd::unpack_result(in.data());
  dsd::LlrOut out = dsd::llr(res, int(llr_scale[0] & 0xFFu));
  clear_output(llr_out, dsd::llr_out_bits());
  dsd::pack_llr_out(out, llr_out);
}

void dsd_model_llr_job(const svBitVecVal* result, const svBitVecVal* lmax, const svBitVecVal* llr_scale,
                       svBitVecVal* llr_out) {
  std::vector<uint32_t> in = input_copy(result, dsd::result_bits());
  dsd::Result res = dsd::unpack_result(in.data());
  res.lmax = int(lmax[0] & 0xFFFFu);
  dsd::LlrOut out = dsd::llr(res, int(llr_scale[0] & 0xFFu));
  clear_output(llr_out, dsd::llr_out_bits());
  dsd::pack_llr_out(out, llr_out);
}

void dsd_model_qr(const svBitVecVal* group, const svBitVecVal* cfg, const svBitVecVal* ill_cond,
                  svBitVecVal* result) {
  std::vector<uint32_t> g = input_copy(group, dsd::group_bits());
  std::vector<uint32_t> c = input_copy(cfg, dsd::job_cfg_bits());
  dsd::QrOut out = dsd::qr(dsd::unpack_group(g.data()), dsd::unpack_job_cfg(c.data()),
                           int(ill_cond[0] & 0xFFFFu));
  clear_output(result, dsd::qr_out_bits());
  dsd::pack_qr_out(out, result);
}

void dsd_model_rotate(const svBitVecVal* group, const svBitVecVal* rx, const svBitVecVal* nt,
                      svBitVecVal* ybar, svBit* saturated) {
  std::vector<uint32_t> g = input_copy(group, dsd::qr_out_bits());
  std::vector<uint32_t> x = input_copy(rx, dsd::rx_bits());
  dsd::QrOut qr_out = dsd::unpack_qr_out(g.data());
  dsd::Rx rx_rec = dsd::unpack_rx(x.data());
  dsd::Cplx y[dsd::kMaxLayers];
  bool sat = false;
  dsd::rotate(qr_out, rx_rec, int(nt[0] & 7u), y, sat);
  for (int k = 0; k < dsd::kMaxLayers; k++)
    ybar[k] = (uint32_t(y[k].im & 0xFFFF) << 16) | uint32_t(y[k].re & 0xFFFF);
  *saturated = sat ? 1 : 0;
}

// Job level
namespace {
dsd::JobModel& job_model() {
  static dsd::JobModel model;
  return model;
}
}  // namespace

void dsd_model_reset() { job_model().reset(); }

void dsd_model_config(int ill_cond, int input_timeout) { job_model().config(ill_cond, input_timeout); }

void dsd_model_push_desc(const svBitVecVal* desc) {
  uint32_t words[16];
  for (int w = 0; w < 16; w++) words[w] = desc[w];
  job_model().push_desc(words);
}

int dsd_model_insert_desc(int job, const svBitVecVal* desc) {
  uint32_t words[16];
  for (int w = 0; w < 16; w++) words[w] = desc[w];
  return job_model().insert_desc(job, words) ? 1 : 0;
}

void dsd_model_push_chan(const svBitVecVal* data, svBit last, const svBitVecVal* user) {
  uint32_t words[4] = {data[0], data[1], data[2], data[3]};
  job_model().push_chan(words, last != 0, user[0] & 0x3u);
}

void dsd_model_push_rx(const svBitVecVal* data, svBit last, const svBitVecVal* user) {
  uint32_t words[4] = {data[0], data[1], data[2], data[3]};
  job_model().push_rx(words, last != 0, user[0] & 0x3FFFFu);
}

void dsd_model_push_apri(const svBitVecVal* data, svBit last, const svBitVecVal* user) {
  uint32_t words[4] = {data[0], data[1], data[2], data[3]};
  job_model().push_apri(words, last != 0, user[0] & 0x1FFFFu);
}

void dsd_model_input_timeout(int job) { job_model().input_timeout(job); }

int dsd_model_cycle(svBit ready_chan, svBit ready_rx, svBit ready_apri, svBit counting) {
  return job_model().cycle(ready_chan != 0, ready_rx != 0, ready_apri != 0, counting != 0);
}

int dsd_model_drain(int stream) { return stream >= 0 && stream < 3 ? int(job_model().drain(stream)) : -1; }

void dsd_model_abort_input(int job) { job_model().abort_input(job); }

int dsd_model_abort_done(int next) { return job_model().abort_done(next); }

int dsd_model_running() { return job_model().running(); }

int dsd_model_run() { return job_model().run(); }

int dsd_model_discard_input(int ran) { return job_model().discard_input(ran); }

int dsd_model_job_status(int job, svBitVecVal* status) {
  clear_output(status, 128);
  if (job < 0 || job >= job_model().jobs()) return 0;
  const dsd::JobResult& res = job_model().result(job);
  if (!res.done) return 0;
  for (int w = 0; w < 4; w++) status[w] = res.status[w];
  return res.code_mask;
}

int dsd_model_out_beats(int job) {
  if (job < 0 || job >= job_model().jobs()) return -1;
  const dsd::JobResult& res = job_model().result(job);
  if (!res.done || !res.has_packet) return -1;
  return int(res.beats.size());
}

void dsd_model_out_beat(int job, int beat, svBitVecVal* data, svBitVecVal* keep, svBitVecVal* user,
                        svBit* last) {
  clear_output(data, 128);
  keep[0] = 0;
  user[0] = 0;
  *last = 0;
  if (dsd_model_out_beats(job) <= beat || beat < 0) return;
  const dsd::OutBeat& b = job_model().result(job).beats[size_t(beat)];
  for (int w = 0; w < 4; w++) data[w] = b.data[w];
  keep[0] = b.keep;
  user[0] = b.user;
  *last = b.last ? 1 : 0;
}

// Descriptors with NI > 0 are refused with FIELD_ERROR until this is called with 1
void dsd_model_interference(int enable) { job_model().set_interference(enable != 0); }

// Classification groups of a completed job in stream order, -1 while it is not complete
int dsd_model_cls_groups(int job) {
  if (job < 0 || job >= job_model().jobs()) return -1;
  const dsd::JobResult& res = job_model().result(job);
  return res.done ? int(res.groups.size()) : -1;
}

// One group: position, window and decision (d_i in decision[2i+1:2i]); 0 when there is none
int dsd_model_cls_group(int job, int group, int* symbol, int* first_prb, int* window, int* voters,
                        svBitVecVal* decision) {
  *symbol = *first_prb = *window = *voters = 0;
  decision[0] = 0;
  if (dsd_model_cls_groups(job) <= group || group < 0) return 0;
  const dsd::ClsGroupResult& g = job_model().result(job).groups[size_t(group)];
  *symbol = g.symbol;
  *first_prb = g.first_prb;
  *window = g.window;
  *voters = g.voters;
  decision[0] = uint32_t(g.decision[0] & 3) | uint32_t(g.decision[1] & 3) << 2;
  return 1;
}

// V_i(m) of one group, -1 when there is no such group
int dsd_model_cls_votes(int job, int group, int interferer, int modulation) {
  if (dsd_model_cls_groups(job) <= group || group < 0 || interferer < 0 || interferer >= dsd::kNiMax ||
      modulation < 0 || modulation >= dsd::kNumMods)
    return -1;
  return job_model().result(job).groups[size_t(group)].votes[interferer][modulation];
}

// Sum of one health counter over a completed job; 0 while the job is not complete
int dsd_model_health(int job, int res_count, int counter, int64_t* low, int64_t* high) {
  *low = 0;
  *high = 0;
  if (job < 0 || job >= job_model().jobs() || counter < 0 || counter >= dsd::kHealthWords) return 0;
  const dsd::JobResult& res = job_model().result(job);
  if (!res.done) return 0;
  uint64_t sum_low[dsd::kHealthWords];
  uint64_t sum_high[dsd::kHealthWords];
  dsd::health_of_job(res, res_count, sum_low, sum_high);
  *low = int64_t(sum_low[counter]);
  *high = int64_t(sum_high[counter]);
  return 1;
}

// A-priori record of one RE of a completed iterative job: 1 with apri_rec_t (layer order,
// as the rotation takes it), apri_t (level order, as the RE store holds it) and apri_scaled_t
// (level order, as the task carries it), 0 when there is no such RE
int dsd_model_apri_record(int job, int re, svBitVecVal* record, svBitVecVal* store, svBitVecVal* scaled) {
  clear_output(record, dsd::apri_rec_bits());
  clear_output(store, dsd::apri_t_bits());
  clear_output(scaled, dsd::apri_scaled_bits());
  if (job < 0 || job >= job_model().jobs()) return 0;
  const dsd::JobResult& res = job_model().result(job);
  if (!res.done || re < 0 || re >= int(res.apri_records.size())) return 0;
  dsd::pack_apri_rec(res.apri_records[size_t(re)], record);
  const dsd::ApriRec& levels = res.apri_levels[size_t(re)];
  dsd::pack_apri_t(levels.llr, store);
  int metric[dsd::kMaxLayers][dsd::kBitsMax] = {};
  for (int k = 0; k < dsd::kMaxLayers; k++)
    for (int q = 0; q < dsd::kBitsMax; q++) metric[k][q] = dsd::apri_metric(levels.llr[k][q], job_model().apri_scale(job));
  dsd::pack_apri_scaled(metric, scaled);
  return 1;
}

}  // extern "C"
