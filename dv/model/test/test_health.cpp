// Health counters of the job-level model against the counter map's rules
#include <cmath>
#include <random>
#include <string>
#include <vector>

#include "../dsd_model.h"
#include "test_check.h"

using namespace dsd;

namespace {

struct Plan {
  int seq = 500;
  int nt = 4;
  int mod = 1;
  int prbs = 2;
  int t1 = 20;
  int b = 4;
  int llr_scale = 16;
  int lmax = 640;
  double amp = 1000.0;
  double noise = 30.0;
  uint32_t sigma2 = 1800;
};

struct Packets {
  uint32_t desc[16] = {};
  std::vector<StreamBeat> chan;
  std::vector<StreamBeat> rx;
};

uint32_t iq(double re, double im) {
  auto clip = [](double v) { return int(std::max(-32768.0, std::min(32767.0, std::round(v)))); };
  return uint32_t(clip(re) & 0xFFFF) | uint32_t(clip(im) & 0xFFFF) << 16;
}

// Random channel and samples; the grid is left unnormalised, which only scales y
Packets make(const Plan& p, std::mt19937& rng, std::vector<double> column_amp = {}) {
  Packets k;
  k.desc[0] = uint32_t(p.seq & 0xFFFF);
  k.desc[1] = uint32_t(p.nt) | uint32_t(p.nt) << 4;
  for (int l = 0; l < 4; l++) k.desc[1] |= uint32_t(p.mod) << (16 + 2 * l);
  k.desc[2] = 1u << 4 | uint32_t(p.prbs) << 17;
  k.desc[3] = uint32_t(p.t1) | uint32_t(p.llr_scale) << 24;
  for (int l = 0; l < 4; l++) k.desc[3] |= uint32_t(p.b) << (8 + 4 * l);
  k.desc[4] = uint32_t(p.lmax);
  if (column_amp.empty()) column_amp.assign(4, p.amp);

  std::normal_distribution<double> gauss(0.0, 1.0);
  double alpha = 1.0 / std::sqrt(2.0 * (mod_side(p.mod) * mod_side(p.mod) - 1) / 3.0);
  for (int unit = 0; unit < p.prbs; unit++) {
    StreamBeat header;
    header.data[0] = p.sigma2;
    header.data[1] = uint32_t(p.seq & 0xFFFF) << 16;
    header.user = 2u | (unit == 0 ? 1u : 0u);
    k.chan.push_back(header);
    for (int g = 0; g < kGroupsPerPrb; g++) {
      double h_re[4][4];
      double h_im[4][4];
      for (int r = 0; r < 4; r++) {
        StreamBeat beat;
        for (int l = 0; l < 4; l++) {
          h_re[r][l] = std::round(column_amp[size_t(l)] * gauss(rng) * 0.7071);
          h_im[r][l] = std::round(column_amp[size_t(l)] * gauss(rng) * 0.7071);
          beat.data[l] = iq(h_re[r][l], h_im[r][l]);
        }
        k.chan.push_back(beat);
      }
      for (int i = 0; i < kGroupRes; i++) {
        double x_re[4];
        double x_im[4];
        for (int l = 0; l < p.nt; l++) {
          int side = mod_side(p.mod);
          x_re[l] = (2 * int(rng() % unsigned(side)) - side + 1) * alpha;
          x_im[l] = (2 * int(rng() % unsigned(side)) - side + 1) * alpha;
        }
        StreamBeat beat;
        for (int r = 0; r < 4; r++) {
          double y_re = p.noise * gauss(rng);
          double y_im = p.noise * gauss(rng);
          for (int l = 0; l < p.nt; l++) {
            y_re += h_re[r][l] * x_re[l] - h_im[r][l] * x_im[l];
            y_im += h_re[r][l] * x_im[l] + h_im[r][l] * x_re[l];
          }
          beat.data[r] = iq(y_re, y_im);
        }
        if (k.rx.empty()) beat.user = 1u | uint32_t(p.seq & 0xFFFF) << 1;
        k.rx.push_back(beat);
      }
    }
  }
  k.chan.back().last = true;
  k.rx.back().last = true;
  return k;
}

void feed(JobModel& m, const Packets& k) {
  for (const StreamBeat& b : k.chan) m.push_chan(b.data, b.last, b.user);
  for (const StreamBeat& b : k.rx) m.push_rx(b.data, b.last, b.user);
}

struct Counts {
  uint64_t low[kHealthWords] = {};
  uint64_t high[kHealthWords] = {};
};

Counts whole(const JobModel& m, int job, int res_count = -1) {
  Counts c;
  check(m.result(job).done, "health: job " + std::to_string(job) + " not complete");
  health_of_job(m.result(job), res_count, c.low, c.high);
  return c;
}

Counts single(const Plan& p, std::mt19937& rng, std::vector<double> column_amp = {}) {
  JobModel m;
  Packets k = make(p, rng, column_amp);
  m.push_desc(k.desc);
  feed(m, k);
  check(m.run() == 1, "health: single job not complete");
  return whole(m, 0);
}

// Counters that the job's own input decides exactly
void check_exact(const Counts& c, const std::string& id) {
  for (int n = 0; n < kHealthWords; n++) {
    if (n == kHealthNumericErasedRes) continue;
    check(c.low[n] == c.high[n], id + ": counter " + std::to_string(n) + " left open");
  }
  for (int n = kHealthVotes; n < kHealthWords; n++) check(c.high[n] == 0, id + ": interference counter moved");
}

void test_clean(std::mt19937& rng) {
  Plan p;
  Counts c = single(p, rng);
  int res = 12 * p.prbs;
  int cap = p.t1 + p.b * (4 + 3 + 2 + 1);
  check_exact(c, "clean");
  check(c.low[kHealthDetectedRes] == uint64_t(res) && c.low[kHealthErasedRes] == 0, "clean: detected REs");
  check(c.low[kHealthNodeVisits] >= uint64_t(res * p.nt), "clean: fewer visits than one descent per RE");
  check(c.low[kHealthNodeVisits] <= uint64_t(res * cap), "clean: visits above the cap");
  check(c.low[kHealthS1CapHits] <= uint64_t(res) && c.low[kHealthS2CapHits] <= uint64_t(res), "clean: cap hits");
  check(c.low[kHealthIllCondGroups] == 0 && c.low[kHealthSigma0Prbs] == 0 && c.low[kHealthSaturatedPrbs] == 0,
        "clean: erasure counters");
  check(c.low[kHealthJobsByCode + kOk] == 1, "clean: JOBS_BY_CODE[OK]");
  for (int code = 1; code <= kAborted; code++) check(c.high[kHealthJobsByCode + code] == 0, "clean: other codes");
}

void test_caps_and_prunes(std::mt19937& rng) {
  // T1 = NT: stage 1 always ends on its cap
  Plan p;
  p.t1 = p.nt;
  Counts c = single(p, rng);
  check(c.low[kHealthS1CapHits] == c.low[kHealthDetectedRes], "T1 = NT: every RE hits the stage-1 cap");

  // The same input pruned harder never prunes less
  std::mt19937 again = rng;
  Plan wide;
  wide.lmax = 0xFFFF;
  wide.b = 8;
  Plan tight = wide;
  tight.lmax = 1;
  Counts loose = single(wide, rng);
  Counts hard = single(tight, again);
  check(hard.low[kHealthPrunes] > 0, "Lmax = 1: no path abandoned");
  check(hard.low[kHealthPrunes] >= loose.low[kHealthPrunes], "a smaller Lmax prunes less");
  check(hard.low[kHealthNodeVisits] <= loose.low[kHealthNodeVisits], "a smaller Lmax visits more");
}

void test_saturations(std::mt19937& rng) {
  Plan soft;
  soft.lmax = 64;
  Counts c = single(soft, rng);
  check(c.low[kHealthLlrSaturations] == 0, "Lmax of one LLR unit saturates");

  Plan loud;
  loud.lmax = 64 * 64;
  loud.llr_scale = 255;
  JobModel m;
  Packets k = make(loud, rng);
  m.push_desc(k.desc);
  feed(m, k);
  m.run();
  Counts s = whole(m, 0);
  uint64_t at_limit = 0;
  for (const OutBeat& beat : m.result(0).beats) {
    for (int i = 0; i < 16; i++) {
      int byte = int(int8_t((beat.data[i / 4] >> (8 * (i % 4))) & 0xFF));
      if (((beat.keep >> i) & 1) && (byte == 127 || byte == -127)) at_limit++;
    }
  }
  check(s.low[kHealthLlrSaturations] > 0, "LLR_SCALE = 255: no saturation");
  check(s.low[kHealthLlrSaturations] <= at_limit, "more saturations than bytes at 127");
}

void test_erasures(std::mt19937& rng) {
  // Zero noise in PRB 1, saturation flag in PRB 2, both in PRB 3
  Plan p;
  p.prbs = 4;
  JobModel m;
  Packets k = make(p, rng);
  k.chan[13].data[0] = 0;
  k.chan[26].data[1] |= 1;
  k.chan[39].data[0] = 0;
  k.chan[39].data[1] |= 1;
  m.push_desc(k.desc);
  feed(m, k);
  m.run();
  Counts c = whole(m, 0);
  check_exact(c, "sigma0 and saturation");
  check(c.low[kHealthSigma0Prbs] == 2 && c.low[kHealthSaturatedPrbs] == 2, "sigma0 and saturation: PRB counts");
  check(c.low[kHealthErasedRes] == 36 && c.low[kHealthDetectedRes] == 12, "sigma0 and saturation: RE counts");
  check(c.low[kHealthNumericErasedRes] == 0 && c.high[kHealthNumericErasedRes] == 0,
        "sigma0 and saturation: numeric erasures");

  // An all-zero column flags every group
  Plan z;
  Counts zero = single(z, rng, {1000.0, 0.0, 1000.0, 1000.0});
  check(zero.low[kHealthIllCondGroups] == uint64_t(3 * z.prbs), "zero column: ILL_COND_GROUPS");
  check(zero.low[kHealthErasedRes] == uint64_t(12 * z.prbs) && zero.high[kHealthDetectedRes] == 0,
        "zero column: every RE erased");

  // A header that never arrived is not counted
  Plan cut;
  cut.prbs = 3;
  JobModel short_model;
  Packets s = make(cut, rng);
  s.chan[26].data[0] = 0;
  s.chan.resize(26);
  s.chan.back().last = true;
  short_model.push_desc(s.desc);
  feed(short_model, s);
  short_model.run();
  Counts cut_counts = whole(short_model, 0);
  check(cut_counts.high[kHealthSigma0Prbs] == 0, "short channel packet: missing header counted");
  check(cut_counts.low[kHealthJobsByCode + kLengthError] == 1, "short channel packet: JOBS_BY_CODE");
  check(cut_counts.low[kHealthErasedRes] == 12, "short channel packet: erased REs");

  // A header whose first group never arrived is not counted either
  JobModel header_model;
  Packets h = make(cut, rng);
  h.chan[26].data[0] = 0;
  h.chan.resize(29);
  h.chan.back().last = true;
  header_model.push_desc(h.desc);
  feed(header_model, h);
  header_model.run();
  check(whole(header_model, 0).high[kHealthSigma0Prbs] == 0, "header without its first group counted");

  // The interface chapter's example: two symbols of ten PRBs, the second
  // symbol's headers with zero noise
  Plan ten;
  ten.prbs = 20;
  JobModel example;
  Packets e = make(ten, rng);
  e.desc[2] = 2u << 4 | 10u << 17;
  for (int unit = 10; unit < 20; unit++) e.chan[size_t(unit * 13)].data[0] = 0;
  example.push_desc(e.desc);
  feed(example, e);
  example.run();
  Counts ex = whole(example, 0);
  check(ex.low[kHealthSigma0Prbs] == 10 && ex.high[kHealthSigma0Prbs] == 10, "chapter example: SIGMA0_PRBS");
  check(ex.low[kHealthErasedRes] == 120, "chapter example: ERASED_RES");
}

void test_codes_and_prefix(std::mt19937& rng) {
  // OK, FIELD_ERROR, FRAMING_ERROR (lost y packet), OK, INPUT_TIMEOUT
  JobModel m;
  std::vector<Packets> jobs;
  for (int j = 0; j < 5; j++) {
    Plan p;
    p.seq = 700 + j;
    if (j == 1) p.llr_scale = 0;
    jobs.push_back(make(p, rng));
    m.push_desc(jobs.back().desc);
  }
  jobs[2].chan[13].data[0] = 0;
  for (int j = 0; j < 4; j++) {
    if (j == 2) {
      for (const StreamBeat& b : jobs[j].chan) m.push_chan(b.data, b.last, b.user);
      continue;
    }
    feed(m, jobs[j]);
  }
  for (size_t n = 0; n < jobs[4].chan.size(); n++)
    m.push_chan(jobs[4].chan[n].data, jobs[4].chan[n].last, jobs[4].chan[n].user);
  for (size_t n = 0; n < 10; n++) m.push_rx(jobs[4].rx[n].data, jobs[4].rx[n].last, jobs[4].rx[n].user);
  m.input_timeout(4);
  check(m.run() == 5, "codes: every job complete");

  const int expect[5] = {kOk, kFieldError, kFramingError, kOk, kInputTimeout};
  for (int j = 0; j < 5; j++) {
    Counts c = whole(m, j);
    check(c.low[kHealthJobsByCode + expect[j]] == 1, "codes: job " + std::to_string(j) + " code not counted");
    uint64_t codes = 0;
    for (int code = 0; code <= kAborted; code++) codes += c.high[kHealthJobsByCode + code];
    check(codes == 1, "codes: job " + std::to_string(j) + " counted under several codes");
  }
  Counts rejected = whole(m, 1);
  check(rejected.high[kHealthErasedRes] == 0 && rejected.high[kHealthDetectedRes] == 0, "codes: rejected job REs");
  Counts framing = whole(m, 2);
  check(framing.low[kHealthErasedRes] == 24 && framing.high[kHealthDetectedRes] == 0, "codes: framing REs");
  check(framing.high[kHealthSigma0Prbs] <= 1, "codes: framing header counted twice");
  Counts timeout = whole(m, 4);
  check(timeout.low[kHealthErasedRes] + timeout.low[kHealthDetectedRes] == 24, "codes: time-out REs");

  // Prefixes add up to the whole job without its code
  Counts none = whole(m, 0, 0);
  Counts all = whole(m, 0, 24);
  Counts job = whole(m, 0);
  for (int n = 0; n < kHealthWords; n++) check(none.high[n] == 0, "prefix of no RE is not empty");
  for (int n = 0; n < kHealthReWords; n++) check(all.low[n] == job.low[n], "prefix of every RE differs");
  check(all.high[kHealthJobsByCode] == 0, "prefix carries the code");
  Counts half = whole(m, 0, 12);
  check(half.low[kHealthNodeVisits] < job.low[kHealthNodeVisits], "prefix visits");
}

}  // namespace

void test_health(std::mt19937& rng) {
  test_clean(rng);
  test_caps_and_prunes(rng);
  test_saturations(rng);
  test_erasures(rng);
  test_codes_and_prefix(rng);
}
