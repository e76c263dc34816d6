// Iterative jobs at the job level: the a-priori stream, its errors and counters
#include <algorithm>
#include <complex>
#include <random>
#include <string>
#include <vector>

#include "../dsd_model.h"
#include "test_check.h"

using namespace dsd;

namespace {

struct Job {
  int seq = 100;
  int nt = 2;
  int ns = 2;
  int ni = 0;
  int mod[4] = {1, 2, 0, 0};
  int cand = 0;
  int sym_count = 1;
  int prb_count = 1;
  int t1 = 40;
  int b[4] = {3, 3, 3, 3};
  int llr_scale = 16;
  int lmax = 1280;
  bool apri = true;
  int apri_scale = 16;

  void words(uint32_t w[16]) const {
    std::fill(w, w + 16, 0u);
    w[0] = uint32_t(seq & 0xFFFF) | (apri ? 1u << 16 : 0u);
    w[1] = uint32_t(nt) | uint32_t(ns) << 4 | uint32_t(ni) << 8;
    for (int l = 0; l < 4; l++) w[1] |= uint32_t(mod[l] & 3) << (16 + 2 * l);
    w[1] |= uint32_t(cand & 15) << 24;
    w[2] = uint32_t(sym_count) << 4 | uint32_t(prb_count) << 17;
    w[3] = uint32_t(t1) | uint32_t(llr_scale) << 24;
    for (int i = 0; i < 4; i++) w[3] |= uint32_t(b[i]) << (8 + 4 * i);
    w[4] = uint32_t(lmax) | 16u << 16 | 6u << 24;
    w[5] = 1u | uint32_t(apri_scale & 0xFF) << 16;
  }
  int res() const { return sym_count * prb_count * 12; }
  int per_re() const {
    int n = 0;
    for (int l = 0; l < (ni > 0 ? ns : nt); l++) n += mod_bits(mod[l]);
    return n;
  }
  int llrs() const { return res() * per_re(); }
};

struct Input {
  std::vector<StreamBeat> chan;
  std::vector<StreamBeat> rx;
  std::vector<int> apri;  // L bytes in stream order
};

uint32_t iq(double re, double im) {
  auto clip = [](double v) { return int(std::max(-32768.0, std::min(32767.0, std::round(v)))); };
  return uint32_t(clip(re) & 0xFFFF) | uint32_t(clip(im) & 0xFFFF) << 16;
}

// Noisy samples, so that priors can move decisions, and priors drawn around the sent bits
Input make_input(const Job& j, std::mt19937& rng, double noise, int prior_spread) {
  Input in;
  std::normal_distribution<double> gauss(0.0, 1.0);
  const double amp = 2000.0 / j.nt;
  const double alpha[4] = {0.7071, 0.3162, 0.1543, 0.0767};
  for (int unit = 0; unit < j.sym_count * j.prb_count; unit++) {
    StreamBeat header;
    header.data[0] = uint32_t(std::max(1.0, 4.0 * noise * noise));
    header.data[1] = uint32_t(j.seq & 0xFFFF) << 16;
    header.user = 2u | (unit == 0 ? 1u : 0u);
    in.chan.push_back(header);
    for (int g = 0; g < 3; g++) {
      std::complex<double> h[4][4];
      for (int r = 0; r < 4; r++) {
        StreamBeat beat;
        for (int l = 0; l < 4; l++) {
          h[r][l] = std::complex<double>(std::round(amp * gauss(rng)), std::round(amp * gauss(rng)));
          beat.data[l] = iq(h[r][l].real(), h[r][l].imag());
        }
        in.chan.push_back(beat);
      }
      for (int i = 0; i < 4; i++) {
        std::complex<double> x[4];
        for (int l = 0; l < j.nt; l++) {
          int label = int(rng() % (1u << mod_bits(j.mod[l])));
          int ir = 0;
          int ii = 0;
          indices_of_label(j.mod[l], label, ir, ii);
          int side = mod_side(j.mod[l]);
          x[l] = std::complex<double>(2 * ir - side + 1, 2 * ii - side + 1) * alpha[j.mod[l]];
          if (l < (j.ni > 0 ? j.ns : j.nt)) {
            for (int q = 0; q < mod_bits(j.mod[l]); q++) {
              int sign = ((label >> q) & 1) ? -1 : 1;
              int spread = prior_spread ? int(rng() % uint32_t(2 * prior_spread + 1)) - prior_spread : 0;
              in.apri.push_back(prior_spread ? std::max(-128, std::min(127, sign * prior_spread / 2 + spread)) : 0);
            }
          }
        }
        StreamBeat beat;
        for (int r = 0; r < 4; r++) {
          std::complex<double> y(noise * gauss(rng), noise * gauss(rng));
          for (int l = 0; l < j.nt; l++) y += h[r][l] * x[l];
          beat.data[r] = iq(y.real(), y.imag());
        }
        if (in.rx.empty()) beat.user = 1u | uint32_t(j.seq & 0xFFFF) << 1;
        in.rx.push_back(beat);
      }
    }
  }
  in.chan.back().last = true;
  in.rx.back().last = true;
  return in;
}

// Sixteen bytes a beat from byte 0, start bit and SEQ on the first beat; pad fills past L
std::vector<StreamBeat> apri_beats(const std::vector<int>& bytes, int seq, int pad = 0) {
  std::vector<StreamBeat> beats;
  for (size_t base = 0; base < bytes.size(); base += 16) {
    StreamBeat beat;
    for (size_t n = 0; n < 16; n++) {
      int value = base + n < bytes.size() ? bytes[base + n] : pad;
      beat.data[n / 4] |= uint32_t(value & 0xFF) << (8 * (n % 4));
    }
    if (base == 0) beat.user = 1u | uint32_t(seq & 0xFFFF) << 1;
    beat.last = base + 16 >= bytes.size();
    beats.push_back(beat);
  }
  return beats;
}

void push(JobModel& m, const Job& j) {
  uint32_t w[16];
  j.words(w);
  m.push_desc(w);
}
void push_chan_rx(JobModel& m, const Input& in) {
  for (const StreamBeat& b : in.chan) m.push_chan(b.data, b.last, b.user);
  for (const StreamBeat& b : in.rx) m.push_rx(b.data, b.last, b.user);
}
void push_apri(JobModel& m, const std::vector<StreamBeat>& beats) {
  for (const StreamBeat& b : beats) m.push_apri(b.data, b.last, b.user);
}
void push_all(JobModel& m, const Job& j, const Input& in) {
  push(m, j);
  push_chan_rx(m, in);
  if (j.apri) push_apri(m, apri_beats(in.apri, j.seq));
}

// LLR bytes and erasure flags of a packet
struct Flat {
  std::vector<int> llr;
  std::vector<bool> erased;
  std::vector<int> perm;  // reference only: perm[k] of every RE's group, four entries an RE
};

Flat flatten(const JobResult& r) {
  Flat f;
  for (const OutBeat& b : r.beats)
    for (int i = 0; i < 16; i++) {
      if (!((b.keep >> i) & 1)) continue;
      f.llr.push_back(int(int8_t((b.data[i / 4] >> (8 * (i % 4))) & 0xFF)));
      f.erased.push_back(((b.user >> i) & 1) != 0);
    }
  return f;
}

// The job of a plain-mode iterative descriptor rebuilt RE by RE from the unit functions:
// a-priori bytes taken from the stream order, permuted by the group's perm, and the
// output bytes put back in layer order
Flat reference(const Job& j, const Input& in, const std::vector<bool>& apri_missing) {
  uint32_t w[16];
  j.words(w);
  JobCfg cfg = decode_descriptor(w);
  Flat f;
  const int n = j.per_re();
  int e = 0;
  for (int unit = 0; unit < j.sym_count * j.prb_count; unit++) {
    const StreamBeat& header = in.chan[size_t(unit * 13)];
    for (int g = 0; g < 3; g++) {
      Group group;
      group.sigma2 = header.data[0];
      if (group.sigma2 == 0) group.erase |= 1 << kEraseSigma0;
      for (int r = 0; r < 4; r++)
        for (int l = 0; l < j.nt; l++) {
          uint32_t v = in.chan[size_t(unit * 13 + 1 + 4 * g + r)].data[l];
          group.h[r][l].re = int16_t(v & 0xFFFF);
          group.h[r][l].im = int16_t(v >> 16);
        }
      QrOut qr_out = qr(group, cfg, 0x10);
      for (int i = 0; i < 4; i++, e++) {
        f.perm.insert(f.perm.end(), qr_out.perm, qr_out.perm + 4);
        Rx sample;
        for (int r = 0; r < 4; r++) {
          sample.y[r].re = int16_t(in.rx[size_t(e)].data[r] & 0xFFFF);
          sample.y[r].im = int16_t(in.rx[size_t(e)].data[r] >> 16);
        }
        Task task;
        bool saturated = false;
        rotate(qr_out, sample, j.nt, task.ybar, saturated);
        bool erased = qr_out.erase != 0 || saturated || (j.apri && apri_missing[size_t(e)]);
        std::vector<int> bytes(size_t(n), 0);
        if (!erased) {
          task.nt = j.nt;
          task.ns = j.nt;
          task.t1 = task.s1_limit = j.t1;
          for (int i2 = 0; i2 < 4; i2++) task.b[i2] = j.b[i2];
          task.cap = cfg.cap;
          task.lmax = j.lmax;
          for (int k = 0; k < 4; k++) {
            task.weight[k] = qr_out.weight[k];
            task.factor[k] = qr_out.factor[k];
            if (k < j.nt) {
              task.level_mod[k] = j.mod[qr_out.perm[k]];
              task.alphabet[k] = 1 << j.mod[qr_out.perm[k]];
            }
          }
          for (int r = 0; r < kNumRbar; r++) task.rbar[r] = qr_out.rbar[r];
          if (j.apri) {
            // Level k takes layer perm[k]'s bytes, -128 as -127, times APRI_SCALE
            task.apri = true;
            for (int k = 0; k < j.nt; k++) {
              int layer = qr_out.perm[k];
              int first = e * n;
              for (int l = 0; l < layer; l++) first += mod_bits(j.mod[l]);
              for (int q = 0; q < mod_bits(j.mod[layer]); q++)
                task.apri_llr[k][q] = std::max(-127, in.apri[size_t(first + q)]) * j.apri_scale;
            }
          }
          LlrOut out = llr(engine(task), j.llr_scale);
          int pos = 0;
          for (int l = 0; l < j.nt; l++) {
            int k = 0;
            while (qr_out.perm[k] != l) k++;
            for (int q = 0; q < mod_bits(j.mod[l]); q++) bytes[size_t(pos++)] = out.llr[k][q];
          }
        }
        for (int v : bytes) {
          f.llr.push_back(v);
          f.erased.push_back(erased);
        }
      }
    }
  }
  return f;
}

uint64_t counter(const JobResult& r, int word, bool high = false, int res_count = -1) {
  uint64_t low[kHealthWords];
  uint64_t hi[kHealthWords];
  health_of_job(r, res_count, low, hi);
  return high ? hi[word] : low[word];
}

bool same_counter(const JobResult& r, int word, uint64_t value) {
  return counter(r, word) == value && counter(r, word, true) == value;
}

int clamped_in(const std::vector<int>& bytes) {
  return int(std::count(bytes.begin(), bytes.end(), -128));
}

std::vector<bool> none_missing(const Job& j) { return std::vector<bool>(size_t(j.res()), false); }

// REs whose n LLRs are not all within the first kept beats
std::vector<bool> missing_after(const Job& j, int kept_beats) {
  std::vector<bool> m(size_t(j.res()));
  for (int e = 0; e < j.res(); e++) m[size_t(e)] = (e + 1) * j.per_re() > 16 * kept_beats;
  return m;
}

void expect_job(const JobResult& r, const Job& j, const Flat& want, int code, const std::string& id) {
  check(r.done, id + ": not completed");
  check(r.code == code, id + ": code " + std::to_string(r.code) + ", expected " + std::to_string(code));
  check(r.status[0] == (uint32_t(code) | 1u << 8 | uint32_t(j.seq & 0xFFFF) << 16), id + ": status word 0");
  Flat got = flatten(r);
  check(got.llr == want.llr, id + ": LLR bytes differ from the reference");
  check(got.erased == want.erased, id + ": erasure flags differ from the reference");
  int erased = 0;
  for (size_t e = 0; e < want.erased.size(); e += size_t(j.per_re())) erased += want.erased[e] ? 1 : 0;
  check(r.erased_res == uint32_t(erased) && r.output_res == uint32_t(j.res()), id + ": OUTPUT_RES or ERASED_RES");
}

Job random_job(std::mt19937& rng, int seq) {
  Job j;
  j.seq = seq;
  j.nt = 1 + int(rng() % 4);
  j.ns = j.nt;
  for (int l = 0; l < 4; l++) j.mod[l] = int(rng() % 4);
  j.prb_count = 1 + int(rng() % 2);
  j.t1 = 30 + int(rng() % 40);
  j.llr_scale = 8 + int(rng() % 40);
  j.lmax = 256 + int(rng() % 2000);
  j.apri_scale = 1 + int(rng() % 255);
  return j;
}

// Clean jobs against the unit-level rebuild, with -128 bytes and padding past L
void test_clean(std::mt19937& rng) {
  for (int n = 0; n < 24; n++) {
    Job j = random_job(rng, 1000 + n);
    Input in = make_input(j, rng, 60.0, 60);
    for (size_t b = 0; b < in.apri.size(); b += 7 + rng() % 23) in.apri[b] = -128;
    JobModel m;
    push(m, j);
    push_chan_rx(m, in);
    push_apri(m, apri_beats(in.apri, j.seq, -128));
    std::string id = "iterative job " + std::to_string(n);
    check(m.run() == 1, id + ": not completed");
    const JobResult& r = m.result(0);
    expect_job(r, j, reference(j, in, none_missing(j)), kOk, id);
    check(r.iterative, id + ": not marked iterative");
    check(same_counter(r, kHealthApriClampedBytes, uint64_t(clamped_in(in.apri))),
          id + ": APRI_CLAMPED_BYTES counts the -128 bytes among the L LLRs only");
    check(same_counter(r, kHealthIterativeRes, counter(r, kHealthDetectedRes)) && counter(r, kHealthDetectedRes) > 0,
          id + ": ITERATIVE_RES equals DETECTED_RES");
    check(same_counter(r, kHealthApriDroppedPackets, 0), id + ": nothing dropped");

    // Records in layer order as sent, -128 taken as -127, and in level order by the permutation
    bool records_ok = r.apri_records.size() == size_t(j.res()) && r.apri_levels.size() == size_t(j.res());
    for (int e = 0; records_ok && e < j.res(); e++) {
      const ApriRec& rec = r.apri_records[size_t(e)];
      int pos = e * j.per_re();
      records_ok &= !rec.missing;
      for (int l = 0; l < 4; l++)
        for (int q = 0; q < 8; q++) {
          int want = (l < j.nt && q < mod_bits(j.mod[l])) ? std::max(-127, in.apri[size_t(pos++)]) : 0;
          records_ok &= rec.llr[l][q] == want;
        }
    }
    check(records_ok, id + ": a-priori records in layer order");
    Flat want = reference(j, in, none_missing(j));
    bool levels_ok = true;
    for (int e = 0; levels_ok && e < j.res(); e++)
      for (int k = 0; k < j.nt; k++)
        for (int q = 0; q < 8; q++)
          levels_ok &= r.apri_levels[size_t(e)].llr[k][q] == r.apri_records[size_t(e)].llr[want.perm[size_t(4 * e + k)]][q];
    check(levels_ok, id + ": a-priori records in level order");
  }
}

// R6-4: all-zero priors give the plain job's packet and status
void test_zero_priors(std::mt19937& rng) {
  for (int n = 0; n < 12; n++) {
    Job j = random_job(rng, 2000 + n);
    Input in = make_input(j, rng, 60.0, 0);
    JobModel iterative;
    push_all(iterative, j, in);
    Job plain = j;
    plain.apri = false;
    JobModel reference_model;
    push_all(reference_model, plain, in);
    std::string id = "zero priors " + std::to_string(n);
    check(iterative.run() == 1 && reference_model.run() == 1, id + ": not completed");
    const JobResult& a = iterative.result(0);
    const JobResult& b = reference_model.result(0);
    bool same = a.beats.size() == b.beats.size();
    for (size_t i = 0; same && i < a.beats.size(); i++)
      same = std::equal(a.beats[i].data, a.beats[i].data + 4, b.beats[i].data) && a.beats[i].keep == b.beats[i].keep &&
             a.beats[i].user == b.beats[i].user && a.beats[i].last == b.beats[i].last;
    check(same, id + ": packet differs from the plain job");
    check(std::equal(a.status, a.status + 4, b.status), id + ": status differs from the plain job");
    check(same_counter(b, kHealthIterativeRes, 0) && same_counter(b, kHealthApriClampedBytes, 0),
          id + ": a plain job moves the iterative counters");
  }

  // The same in interference mode, where the packet holds the desired layers only
  Job j;
  j.seq = 2100;
  j.nt = 2;
  j.ns = 1;
  j.ni = 1;
  j.mod[0] = 1;
  j.cand = 0x3;
  j.prb_count = 2;
  Input in = make_input(j, rng, 40.0, 0);
  check(in.apri.size() == size_t(j.res() * 4), "interference priors: one LLR per bit of layer 0");
  JobModel iterative;
  iterative.set_interference(true);
  push_all(iterative, j, in);
  Job plain = j;
  plain.apri = false;
  JobModel reference_model;
  reference_model.set_interference(true);
  push_all(reference_model, plain, in);
  check(iterative.run() == 1 && reference_model.run() == 1, "interference zero priors: not completed");
  check(iterative.result(0).code == kOk, "interference zero priors: packet of NS layers is complete");
  Flat a = flatten(iterative.result(0));
  Flat b = flatten(reference_model.result(0));
  check(a.llr == b.llr && a.erased == b.erased, "interference zero priors: packet differs from the plain job");

  // With priors, the interferer's level gets no lanes, whichever level it sits on
  Input with_priors = make_input(j, rng, 40.0, 40);
  JobModel m;
  m.set_interference(true);
  push_all(m, j, with_priors);
  check(m.run() == 1 && m.result(0).code == kOk, "interference priors: not completed");
  bool lanes_ok = m.result(0).apri_levels.size() == size_t(j.res());
  for (size_t e = 0; lanes_ok && e < m.result(0).apri_levels.size(); e++) {
    int nonzero_levels = 0;
    for (int k = 0; k < 4; k++) {
      bool any = false;
      for (int q = 0; q < 8; q++) any |= m.result(0).apri_levels[e].llr[k][q] != 0;
      nonzero_levels += any ? 1 : 0;
    }
    lanes_ok &= nonzero_levels <= 1 && m.result(0).apri_records[e].llr[1][0] == 0;
  }
  check(lanes_ok, "interference priors: lanes of the desired layer only");
}

// Short, misframed, long, time-out and -128
void test_framing(std::mt19937& rng) {
  Job j;  // n = 10 (16-QAM and 64-QAM), 24 REs, L = 240, 15 beats
  j.prb_count = 2;
  Input in = make_input(j, rng, 60.0, 40);
  std::vector<StreamBeat> packet = apri_beats(in.apri, j.seq);
  check(packet.size() == 15, "framing: fifteen beats for L = 240");

  // Short at TLAST: three beats hold REs 0 to 3 and part of RE 4
  {
    JobModel m;
    push(m, j);
    push_chan_rx(m, in);
    std::vector<StreamBeat> shortened(packet.begin(), packet.begin() + 3);
    shortened.back().last = true;
    push_apri(m, shortened);
    m.run();
    expect_job(m.result(0), j, reference(j, in, missing_after(j, 3)), kLengthError, "short a-priori packet");
    check(m.result(0).apri_records[4].missing && !m.result(0).apri_records[3].missing,
          "short a-priori packet: RE 4 has a filler record");
  }

  // A start bit inside ends the packet as short, and begins the next job's packet
  {
    Job next = j;
    next.seq = j.seq + 1;
    Input in_next = make_input(next, rng, 60.0, 40);
    JobModel m;
    push(m, j);
    push(m, next);
    push_chan_rx(m, in);
    push_chan_rx(m, in_next);
    std::vector<StreamBeat> cut(packet.begin(), packet.begin() + 5);
    push_apri(m, cut);
    push_apri(m, apri_beats(in_next.apri, next.seq));
    check(m.run() == 2, "misframed a-priori packet: jobs not completed");
    expect_job(m.result(0), j, reference(j, in, missing_after(j, 5)), kLengthError, "misframed a-priori packet");
    expect_job(m.result(1), next, reference(next, in_next, none_missing(next)), kOk,
               "job after a misframed a-priori packet");
  }

  // Long: surplus beats up to TLAST are dropped and their -128 bytes not counted
  {
    JobModel m;
    push(m, j);
    push_chan_rx(m, in);
    std::vector<StreamBeat> longer = packet;
    longer.back().last = false;
    StreamBeat extra;
    for (int w = 0; w < 4; w++) extra.data[w] = 0x80808080u;
    longer.push_back(extra);
    extra.last = true;
    longer.push_back(extra);
    push_apri(m, longer);
    m.run();
    expect_job(m.result(0), j, reference(j, in, none_missing(j)), kLengthError, "long a-priori packet");
    check(same_counter(m.result(0), kHealthApriClampedBytes, uint64_t(clamped_in(in.apri))),
          "long a-priori packet: surplus bytes not counted");
  }

  // Time-out after four beats; the rest of the packet is dropped and the next job runs
  {
    Job next = j;
    next.seq = j.seq + 1;
    Input in_next = make_input(next, rng, 60.0, 40);
    JobModel m;
    push(m, j);
    push(m, next);
    push_chan_rx(m, in);
    std::vector<StreamBeat> head(packet.begin(), packet.begin() + 4);
    push_apri(m, head);
    check(m.run() == 0, "a-priori time-out: job completed before the time-out");
    m.input_timeout(0);
    push_apri(m, std::vector<StreamBeat>(packet.begin() + 4, packet.end()));
    push_chan_rx(m, in_next);
    push_apri(m, apri_beats(in_next.apri, next.seq));
    check(m.run() == 2, "a-priori time-out: jobs not completed");
    expect_job(m.result(0), j, reference(j, in, missing_after(j, 4)), kInputTimeout, "a-priori time-out");
    expect_job(m.result(1), next, reference(next, in_next, none_missing(next)), kOk, "job after an a-priori time-out");
    check(same_counter(m.result(1), kHealthApriDroppedPackets, 0), "a-priori time-out: the rest is not a stale packet");
  }

  // The same cycle by cycle with INPUT_TIMEOUT = 50: the a-priori stream owes
  // beats, so its idle cycles count, and the 11 beats missing at the time-out
  // are the stream's drain allowance. The next job holds the count over them
  // and counts only the idle cycles before and after.
  {
    const int timeout = 50;
    Job next = j;
    next.seq = j.seq + 1;
    Input in_next = make_input(next, rng, 60.0, 40);
    JobModel m;
    m.config(0x10, timeout);
    push(m, j);
    push(m, next);
    push_chan_rx(m, in);
    push_chan_rx(m, in_next);
    for (int n = 0; n < 4; n++) {
      m.push_apri(packet[size_t(n)].data, packet[size_t(n)].last, packet[size_t(n)].user);
      check(m.cycle(false, false, true) < 0, "a-priori allowance: time-out while beats come");
    }
    int expired = -1;
    int idle = 0;
    while (expired < 0 && idle < 2 * timeout) {
      expired = m.cycle(false, false, true);
      idle++;
    }
    check(expired == 0 && idle == timeout, "a-priori allowance: job timed out after " + std::to_string(idle) +
                                               " idle cycles");
    check(m.drain(kStreamApri) == uint32_t(packet.size() - 4), "a-priori allowance: " +
                                                                   std::to_string(m.drain(kStreamApri)));
    for (int n = 0; n < 20; n++) m.cycle(false, false, true);
    for (size_t n = 4; n < packet.size(); n++) {
      m.push_apri(packet[n].data, packet[n].last, packet[n].user);
      m.cycle(false, false, true);
    }
    check(m.timer() == 20 && m.drain(kStreamApri) == 0, "a-priori allowance: count " + std::to_string(m.timer()) +
                                                            " over the late beats");
    for (const StreamBeat& b : apri_beats(in_next.apri, next.seq)) {
      m.push_apri(b.data, b.last, b.user);
      m.cycle(false, false, true);
    }
    check(m.run() == 2, "a-priori allowance: jobs not completed");
    expect_job(m.result(1), next, reference(next, in_next, none_missing(next)), kOk, "a-priori allowance: next job");
  }

  // -128 is taken as -127 and counted
  {
    Input low = in;
    Input clamped = in;
    for (size_t b = 0; b < in.apri.size(); b += 3) {
      low.apri[b] = -127;
      clamped.apri[b] = -128;
    }
    JobModel a;
    push_all(a, j, low);
    JobModel b;
    push_all(b, j, clamped);
    a.run();
    b.run();
    Flat fa = flatten(a.result(0));
    Flat fb = flatten(b.result(0));
    check(fa.llr == fb.llr && fa.erased == fb.erased, "-128 a-priori bytes act as -127");
    check(same_counter(a.result(0), kHealthApriClampedBytes, 0) &&
              same_counter(b.result(0), kHealthApriClampedBytes, (in.apri.size() + 2) / 3),
          "APRI_CLAMPED_BYTES counts the -128 bytes");
    // A prefix of REs counts at least the beats that carry it
    check(counter(b.result(0), kHealthApriClampedBytes, false, 8) == 27 &&
              counter(b.result(0), kHealthApriClampedBytes, true, 8) == (in.apri.size() + 2) / 3,
          "APRI_CLAMPED_BYTES range of a prefix");
  }
}

// Sequence rule, stale packets and stray packets of plain jobs
void test_sequence(std::mt19937& rng) {
  Job j;
  j.seq = 0xFFFF;  // SEQ + 1 wraps to 0
  Input in = make_input(j, rng, 60.0, 40);
  Job next = j;
  next.seq = 0;
  Input in_next = make_input(next, rng, 60.0, 40);

  // SEQ + 1: FRAMING_ERROR, every RE erased, the packet held for the next job
  {
    JobModel m;
    push(m, j);
    push(m, next);
    push_chan_rx(m, in);
    push_chan_rx(m, in_next);
    push_apri(m, apri_beats(in_next.apri, next.seq));
    check(m.run() == 2, "a-priori SEQ + 1: jobs not completed");
    Flat all_erased;
    all_erased.llr.assign(size_t(j.llrs()), 0);
    all_erased.erased.assign(size_t(j.llrs()), true);
    expect_job(m.result(0), j, all_erased, kFramingError, "a-priori SEQ + 1");
    check(counter(m.result(0), kHealthStalePackets) == 0 && counter(m.result(0), kHealthStalePackets, true) == 2,
          "a-priori SEQ + 1: the job's own channel and sample packets may be left as stale");
    expect_job(m.result(1), next, reference(next, in_next, none_missing(next)), kOk, "job that takes the held packet");
    check(same_counter(m.result(0), kHealthApriDroppedPackets, 0) &&
              same_counter(m.result(1), kHealthApriDroppedPackets, 0),
          "a-priori SEQ + 1: nothing dropped");
  }

  // Stale numbers ahead of the own packet, also one that is 32,768 jobs ahead
  // and SEQ + W + 1
  {
    JobModel m;
    push(m, j);
    push_chan_rx(m, in);
    for (int stale : {0xFFFE, 0x7FFF, 0x8000, kSeqWindow}) {
      std::vector<int> junk(40, -128);
      push_apri(m, apri_beats(junk, stale));
    }
    StreamBeat loose;  // no start bit, dropped without a count
    m.push_apri(loose.data, true, 0);
    push_apri(m, apri_beats(in.apri, j.seq));
    m.run();
    expect_job(m.result(0), j, reference(j, in, none_missing(j)), kOk, "stale a-priori packets");
    check(same_counter(m.result(0), kHealthApriDroppedPackets, 4), "APRI_DROPPED_PACKETS counts four stale packets");
    check(same_counter(m.result(0), kHealthStalePackets, 0), "stale a-priori packets are not STALE_PACKETS");
    check(same_counter(m.result(0), kHealthApriClampedBytes, uint64_t(clamped_in(in.apri))),
          "stale packets add no clamped bytes");
  }

  // A plain job drops a packet with its own number or a stale one, and holds SEQ + 1
  {
    Job plain = j;
    plain.apri = false;
    JobModel alone;
    push_all(alone, plain, in);
    alone.run();
    JobModel m;
    push(m, plain);
    push(m, next);
    push_chan_rx(m, in);
    std::vector<int> junk(24, -128);
    push_apri(m, apri_beats(junk, plain.seq));
    push_apri(m, apri_beats(junk, 0x1234));
    push_apri(m, apri_beats(in_next.apri, next.seq));
    check(m.run() == 1, "plain job with stray a-priori packets: not completed");
    push_chan_rx(m, in_next);
    check(m.run() == 2, "job after the plain job: not completed");
    Flat a = flatten(alone.result(0));
    Flat b = flatten(m.result(0));
    check(a.llr == b.llr && a.erased == b.erased && m.result(0).code == kOk,
          "stray a-priori packets change the plain job");
    check(same_counter(m.result(0), kHealthApriDroppedPackets, 2), "plain job: two stray packets counted");
    check(counter(m.result(0), kHealthApriDroppedPackets, false, 12) == 0 &&
              counter(m.result(0), kHealthApriDroppedPackets, true, 12) == 2,
          "plain job: stray packets may come before or after any RE");
    check(same_counter(m.result(0), kHealthApriClampedBytes, 0) && same_counter(m.result(0), kHealthIterativeRes, 0),
          "plain job: iterative counters unchanged");
    expect_job(m.result(1), next, reference(next, in_next, none_missing(next)), kOk, "iterative job after a plain job");
  }

  // The chapter's case: job 5 iterative, job 6 plain and job 7 iterative, the
  // a-priori packets of 5 and 7 back to back. The start beat of 7 (d = 2) is
  // held through jobs 5 and 6 and taken by job 7. With W - 1 plain jobs between
  // two iterative ones the second packet is held as well (d = W).
  for (int plain_jobs : {1, kSeqWindow - 1}) {
    const std::string id = std::to_string(plain_jobs) + " plain jobs between two iterative ones";
    JobModel m;
    std::vector<Job> ring;
    std::vector<Input> inputs;
    for (int n = 0; n <= plain_jobs + 1; n++) {
      Job jn = j;
      jn.seq = 5 + n;
      jn.apri = n == 0 || n == plain_jobs + 1;
      ring.push_back(jn);
      inputs.push_back(make_input(jn, rng, 60.0, 40));
      push(m, jn);
    }
    for (const Input& inn : inputs) push_chan_rx(m, inn);
    push_apri(m, apri_beats(inputs.front().apri, ring.front().seq));
    push_apri(m, apri_beats(inputs.back().apri, ring.back().seq));
    check(m.run() == plain_jobs + 2, id + ": not every job completed");
    for (size_t n = 0; n < ring.size(); n++) {
      expect_job(m.result(int(n)), ring[n], reference(ring[n], inputs[n], none_missing(ring[n])), kOk,
                 id + ", job " + std::to_string(ring[n].seq));
      check(same_counter(m.result(int(n)), kHealthApriDroppedPackets, 0), id + ": a packet dropped");
    }
  }

  // An iterative job that lost its a-priori packet ends as FRAMING_ERROR on a
  // held beat of SEQ + 1 to SEQ + W, a plain job between holds it unaffected,
  // and the iterative job it belongs to takes it. SEQ + W + 1 is stale.
  for (int ahead : {2, kSeqWindow, kSeqWindow + 1}) {
    const std::string id = "iterative job before a-priori SEQ + " + std::to_string(ahead);
    JobModel m;
    std::vector<Job> ring;
    std::vector<Input> inputs;
    for (int n = 0; n <= ahead; n++) {
      Job jn = j;
      jn.seq = 50 + n;
      jn.apri = n == 0 || n == ahead;
      ring.push_back(jn);
      inputs.push_back(make_input(jn, rng, 60.0, 40));
      push(m, jn);
    }
    for (const Input& inn : inputs) push_chan_rx(m, inn);
    push_apri(m, apri_beats(inputs.back().apri, ring.back().seq));
    if (ahead > kSeqWindow) {
      check(m.run() == 0, id + ": the job did not wait for its own packet");
      check(counter(m.result(0), kHealthApriDroppedPackets) == 0, id + ": counted before completion");
      continue;
    }
    check(m.run() == ahead + 1, id + ": not every job completed");
    Flat all_erased;
    all_erased.llr.assign(size_t(j.llrs()), 0);
    all_erased.erased.assign(size_t(j.llrs()), true);
    expect_job(m.result(0), ring[0], all_erased, kFramingError, id + ", first job");
    for (int n = 1; n <= ahead; n++)
      expect_job(m.result(n), ring[size_t(n)], reference(ring[size_t(n)], inputs[size_t(n)], none_missing(ring[size_t(n)])),
                 kOk, id + ", job " + std::to_string(ring[size_t(n)].seq));
  }

  // A stray packet that a plain job is still dropping when the next job starts
  {
    Job plain = j;
    plain.apri = false;
    JobModel m;
    push(m, plain);
    push(m, next);
    push_chan_rx(m, in);
    std::vector<int> junk(64, 5);
    std::vector<StreamBeat> stray = apri_beats(junk, 0x2222);
    push_apri(m, std::vector<StreamBeat>(stray.begin(), stray.begin() + 2));
    check(m.run() == 1, "plain job with a stray packet open: not completed");
    push_apri(m, std::vector<StreamBeat>(stray.begin() + 2, stray.end()));
    push_chan_rx(m, in_next);
    push_apri(m, apri_beats(in_next.apri, next.seq));
    check(m.run() == 2, "job after an open stray packet: not completed");
    expect_job(m.result(1), next, reference(next, in_next, none_missing(next)), kOk,
               "job after an open stray packet");
    check(same_counter(m.result(0), kHealthApriDroppedPackets, 1) &&
              same_counter(m.result(1), kHealthApriDroppedPackets, 0),
          "open stray packet counted once, by the plain job");
  }

  // SEQ + 1 on the sample stream: the iterative job's own a-priori packet may be taken
  // or left for the next job to drop as stale
  {
    JobModel m;
    push(m, j);
    push(m, next);
    push_chan_rx(m, Input{in.chan, {}, {}});
    push_chan_rx(m, in_next);
    push_apri(m, apri_beats(in.apri, j.seq));
    push_apri(m, apri_beats(in_next.apri, next.seq));
    check(m.run() == 2, "sample SEQ + 1 in an iterative job: jobs not completed");
    check(m.result(0).code == kFramingError && m.result(0).erased_res == uint32_t(j.res()),
          "sample SEQ + 1 in an iterative job: FRAMING_ERROR, all erased");
    check(counter(m.result(0), kHealthApriDroppedPackets) == 0 &&
              counter(m.result(0), kHealthApriDroppedPackets, true) == 1,
          "sample SEQ + 1: own a-priori packet dropped as stale or not");
    expect_job(m.result(1), next, reference(next, in_next, none_missing(next)), kOk, "job after a sample SEQ + 1");
  }
}

// The interface chapter's example: plain job 7, iterative job 8, an a-priori start beat
// numbered 8 or 9 in the cycle of job 7's last sample beat, or numbered 9 a cycle
// later. Numbered 9 it is held either way, and job 8 ends as FRAMING_ERROR.
void test_job_boundary(std::mt19937& rng) {
  Job seven;
  seven.seq = 7;
  seven.apri = false;
  Job eight = seven;
  eight.seq = 8;
  eight.apri = true;
  Input in7 = make_input(seven, rng, 60.0, 0);
  Input in8 = make_input(eight, rng, 60.0, 40);
  std::vector<int> junk(40, 3);
  Flat all_erased;
  all_erased.llr.assign(size_t(eight.llrs()), 0);
  all_erased.erased.assign(size_t(eight.llrs()), true);

  for (int variant = 0; variant < 3; variant++) {
    JobModel m;
    push(m, seven);
    push(m, eight);
    push_chan_rx(m, in7);
    if (variant == 0) push_apri(m, apri_beats(in8.apri, 8));
    if (variant == 1) push_apri(m, apri_beats(junk, 9));
    check(m.run() == 1, "job boundary: job 7 not completed");
    if (variant == 2) push_apri(m, apri_beats(junk, 9));
    if (variant == 1) push_apri(m, apri_beats(in8.apri, 8));
    push_chan_rx(m, in8);
    check(m.run() == 2, "job boundary: job 8 not completed");
    const std::string id = "job boundary " + std::to_string(variant);
    if (variant == 0)
      expect_job(m.result(1), eight, reference(eight, in8, none_missing(eight)), kOk, id);
    else
      expect_job(m.result(1), eight, all_erased, kFramingError, id);
    check(same_counter(m.result(0), kHealthApriDroppedPackets, 0) &&
              same_counter(m.result(1), kHealthApriDroppedPackets, 0),
          id + ": APRI_DROPPED_PACKETS");
  }

  // Cycle by cycle: the a-priori start beat comes in the cycle of job 7's last
  // input beat, so job 8 judges it. Numbered 7 it is stale for job 8 and
  // counted there, numbered 8 job 8 takes it, numbered 9 job 8 ends as
  // FRAMING_ERROR. One cycle earlier, job 7 judges it: numbered 7 it belongs
  // to no job and is counted by job 7.
  for (int number : {7, 8, 9}) {
    for (int early = 0; early < 2; early++) {
      const std::string id = "job boundary by cycles, numbered " + std::to_string(number) + (early ? ", a cycle early" : "");
      JobModel m;
      push(m, seven);
      push(m, eight);
      std::vector<StreamBeat> stray = apri_beats(number == 8 ? in8.apri : junk, number);
      size_t chan = 0;
      size_t rx = 0;
      size_t apri = 0;
      // one beat a cycle on each stream, the start beat in the cycle of job 7's
      // last input beat, a channel beat (13 a PRB against 12 samples), or the one before
      const size_t last_chan = in7.chan.size() - 1;
      for (int cycle = 0; cycle < 400; cycle++) {
        if (chan < in7.chan.size()) {
          m.push_chan(in7.chan[chan].data, in7.chan[chan].last, in7.chan[chan].user);
          chan++;
        }
        if (rx < in7.rx.size()) {
          m.push_rx(in7.rx[rx].data, in7.rx[rx].last, in7.rx[rx].user);
          rx++;
        }
        bool apri_now = apri > 0 ? apri < stray.size() : chan == last_chan + (early ? 0 : 1);
        if (apri_now) {
          m.push_apri(stray[apri].data, stray[apri].last, stray[apri].user);
          apri++;
        }
        m.cycle(true, true, true);
      }
      if (number != 8) push_apri(m, apri_beats(in8.apri, 8));
      push_chan_rx(m, in8);
      for (int cycle = 0; cycle < 4; cycle++) m.cycle(true, true, true);
      check(m.run() == 2, id + ": jobs not completed");
      const bool held = number == 9;
      if (held)
        expect_job(m.result(1), eight, all_erased, kFramingError, id);
      else
        expect_job(m.result(1), eight, reference(eight, in8, none_missing(eight)), kOk, id);
      const bool by_seven = number == 7 && early;
      const bool by_eight = number == 7 && !early;
      check(same_counter(m.result(0), kHealthApriDroppedPackets, by_seven ? 1 : 0) &&
                same_counter(m.result(1), kHealthApriDroppedPackets, by_eight ? 1 : 0),
            id + ": APRI_DROPPED_PACKETS");
    }
  }

  // A beat held by a plain job for a plain job is that job's own number, so it is dropped
  Job plain8 = eight;
  plain8.apri = false;
  JobModel m;
  push(m, seven);
  push(m, plain8);
  push_chan_rx(m, in7);
  push_apri(m, apri_beats(junk, 8));
  push_chan_rx(m, in8);
  check(m.run() == 2, "held beat for a plain job: jobs not completed");
  check(same_counter(m.result(0), kHealthApriDroppedPackets, 0) && same_counter(m.result(1), kHealthApriDroppedPackets, 1),
        "held beat for a plain job: dropped by that job");
}

// After a failed status write every beat pushed so far is dropped, the held a-priori
// start beat of the next job included, and the re-sent jobs run as the first time
void test_discard(std::mt19937& rng) {
  Job first;
  first.seq = 600;
  Job later = first;
  later.seq = 601;
  Input in_first = make_input(first, rng, 60.0, 40);
  Input in_later = make_input(later, rng, 60.0, 40);
  std::vector<StreamBeat> packet_later = apri_beats(in_later.apri, later.seq);
  JobModel m;
  push_all(m, first, in_first);
  push(m, later);
  push_apri(m, std::vector<StreamBeat>(packet_later.begin(), packet_later.begin() + 1));
  check(m.run() == 1, "discard: the first job alone ran");
  push_chan_rx(m, in_later);
  push_apri(m, std::vector<StreamBeat>(packet_later.begin() + 1, packet_later.end()));
  check(m.discard_input(1) == 1, "discard: the later job is taken back");
  uint32_t w[16];
  first.words(w);
  check(m.insert_desc(1, w), "discard: re-run ahead of the later job");
  Input again = make_input(first, rng, 60.0, 40);
  Input later_again = make_input(later, rng, 60.0, 40);
  push_chan_rx(m, again);
  push_apri(m, apri_beats(again.apri, first.seq));
  push_chan_rx(m, later_again);
  push_apri(m, apri_beats(later_again.apri, later.seq));
  check(m.run() == 3, "discard: three jobs completed");
  expect_job(m.result(1), first, reference(first, again, none_missing(first)), kOk, "discard: re-run");
  expect_job(m.result(2), later, reference(later, later_again, none_missing(later)), kOk, "discard: job behind the re-run");
  for (int n = 0; n < 3; n++)
    check(same_counter(m.result(n), kHealthApriDroppedPackets, 0), "discard: nothing counted as dropped");
}

// R6-5: a FIELD_ERROR iterative job drains its a-priori packet, and the next two run
void test_field_error_ring(std::mt19937& rng) {
  Job bad;
  bad.seq = 300;
  bad.apri_scale = 0;
  Job first = bad;
  first.seq = 301;
  first.apri_scale = 20;
  Job second = first;
  second.seq = 302;
  second.mod[0] = 3;
  Input in_bad = make_input(bad, rng, 60.0, 40);
  Input in_first = make_input(first, rng, 60.0, 40);
  Input in_second = make_input(second, rng, 60.0, 40);
  in_bad.apri[0] = -128;
  JobModel m;
  push_all(m, bad, in_bad);
  push_all(m, first, in_first);
  push_all(m, second, in_second);
  check(m.run() == 3, "R6-5 ring: jobs not completed");
  check(m.result(0).code == kFieldError && !m.result(0).has_packet, "R6-5 ring: FIELD_ERROR without a packet");
  check(same_counter(m.result(0), kHealthApriClampedBytes, 0) && same_counter(m.result(0), kHealthApriDroppedPackets, 0),
        "R6-5 ring: the drained packet is neither counted nor stale");
  expect_job(m.result(1), first, reference(first, in_first, none_missing(first)), kOk, "R6-5 ring: first valid job");
  expect_job(m.result(2), second, reference(second, in_second, none_missing(second)), kOk, "R6-5 ring: second valid job");

  // A rejected descriptor with APRI = 0 is a plain job on the a-priori stream
  Job plain_bad = bad;
  plain_bad.apri = false;
  plain_bad.llr_scale = 0;
  JobModel p;
  push(p, plain_bad);
  push_chan_rx(p, in_bad);
  push_apri(p, apri_beats(in_bad.apri, bad.seq));
  check(p.run() == 1 && p.result(0).code == kFieldError, "rejected plain job: not completed");
  check(same_counter(p.result(0), kHealthApriDroppedPackets, 1), "rejected plain job drops its own number as stray");
}

// Abort: a started a-priori packet is drained, one that has not started is dropped later as stale
void test_abort(std::mt19937& rng) {
  Job j;
  j.seq = 500;
  Job later = j;
  later.seq = 501;
  Job after = j;
  after.seq = 502;
  Input in = make_input(j, rng, 60.0, 40);
  Input in_later = make_input(later, rng, 60.0, 40);
  Input in_after = make_input(after, rng, 60.0, 40);
  std::vector<StreamBeat> packet = apri_beats(in.apri, j.seq);
  for (int w = 0; w < 4; w++) packet[2].data[w] = 0x80808080u;

  // Started: kept beats before the abort count, the rest is drained, job 501 takes nothing
  {
    JobModel m;
    push(m, j);
    push(m, later);
    push_chan_rx(m, in);
    push_apri(m, std::vector<StreamBeat>(packet.begin(), packet.begin() + 2));
    m.abort_input(0);
    push_apri(m, std::vector<StreamBeat>(packet.begin() + 2, packet.end()));
    check(m.abort_done(2) == 0, "abort with a started a-priori packet: end of the abort refused");
    check(m.run() == 2 && m.drain(kStreamApri) == 0, "abort: a packet drained to its TLAST adds to the allowance");
    push_chan_rx(m, in_later);
    push(m, after);
    push_chan_rx(m, in_after);
    push_apri(m, apri_beats(in_later.apri, later.seq));
    push_apri(m, apri_beats(in_after.apri, after.seq));
    check(m.run() == 3, "abort with a started a-priori packet: jobs not completed");
    check(m.result(0).aborted && ((m.result(0).code_mask >> kAborted) & 1), "aborted job marked");
    check(same_counter(m.result(0), kHealthApriClampedBytes, uint64_t(clamped_in(std::vector<int>(in.apri.begin(), in.apri.begin() + 32)))),
          "abort: drained beats add no clamped bytes");
    check(same_counter(m.result(1), kHealthApriDroppedPackets, 0), "abort: the table's next job takes no packet");
    check(same_counter(m.result(2), kHealthApriDroppedPackets, 1), "abort: the next job's own packet is left and dropped later");
    expect_job(m.result(2), after, reference(after, in_after, none_missing(after)), kOk, "job after an abort");
  }

  // Not started: the packet stays and the first job after the abort drops it
  {
    JobModel m;
    push(m, j);
    push_chan_rx(m, in);
    m.abort_input(0);
    check(m.abort_done(1) == 0, "abort before the a-priori packet: end of the abort refused");
    push(m, after);
    push_chan_rx(m, in_after);
    push_apri(m, packet);
    push_apri(m, apri_beats(in_after.apri, after.seq));
    check(m.run() == 2, "abort before the a-priori packet: jobs not completed");
    check(same_counter(m.result(0), kHealthApriClampedBytes, 0), "abort before the packet: nothing kept");
    check(same_counter(m.result(1), kHealthApriDroppedPackets, 1), "abort before the packet: dropped later as stale");
    expect_job(m.result(1), after, reference(after, in_after, none_missing(after)), kOk, "job after an early abort");
  }
}

// Record widths of the package and of the design chapter's record table, and lanes by hand
void test_apri_records() {
  check(apri_t_bits() == 256 && apri_rec_bits() == 258 && apri_scaled_bits() == 512 && apri_cfg_bits() == 9,
        "a-priori record widths");
  check(task_bits() == 1117 && 604 + apri_scaled_bits() + 1 == 1117, "task_t grows from 604 to 1,117 bits");
  check(result_bits() == 1229 && 588 + 2 * 32 + apri_scaled_bits() + 1 + 32 + 32 == 1229,
        "result_t grows from 588 to 1,229 bits");
  check(502 + apri_t_bits() == 758, "re_t grows from 502 to 758 bits");

  // apri_rec_t: slot at 257, missing at 256, lane [k][q] at bits 8(8k + q) + 7 down, sign on top
  ApriRec rec;
  rec.slot = 1;
  rec.missing = true;
  rec.llr[1][2] = -5;
  rec.llr[3][7] = 127;
  uint32_t bits[9] = {};
  pack_apri_rec(rec, bits);
  check(bits[8] == 3u && bits[7] == 0x7F000000u && bits[2] == 0x00850000u && bits[0] == 0 && bits[1] == 0,
        "apri_rec_t lanes");
  ApriRec back = unpack_apri_rec(bits);
  check(back.slot == 1 && back.missing && back.llr[1][2] == -5 && back.llr[3][7] == 127 && back.llr[0][0] == 0,
        "apri_rec_t round trip");

  // apri_scaled_t lane [2][1] (17) at bits 287 down to 272
  int lanes[kMaxLayers][kBitsMax] = {};
  lanes[2][1] = -32385;
  uint32_t scaled[16] = {};
  pack_apri_scaled(lanes, scaled);
  check(scaled[8] == 0xFE810000u && scaled[15] == 0 && scaled[0] == 0, "apri_scaled_t lane");
  int lanes_back[kMaxLayers][kBitsMax] = {};
  unpack_apri_scaled(scaled, lanes_back);
  check(lanes_back[2][1] == -32385 && lanes_back[0][0] == 0, "apri_scaled_t round trip");

  // Δ of 17 bits, lane 31 at bits 543 down to 527, and the missing flags
  Result r;
  r.delta[3][7] = 97919;
  r.delta[0][1] = 1;
  r.missing[3][7] = true;
  r.missing[0][2] = true;
  uint32_t wide[17] = {};
  pack_delta_wide(r, wide);
  check(wide[0] == (1u << 17) && wide[16] == (97919u << 15) && wide[15] == 0,
        "Δ of 17 bits");
  check(missing_flags(r) == 0x80000004u, "missing flags");
}

}  // namespace

void test_apri_jobs(std::mt19937& rng) {
  test_apri_records();
  test_clean(rng);
  test_zero_priors(rng);
  test_framing(rng);
  test_sequence(rng);
  test_job_boundary(rng);
  test_field_error_ring(rng);
  test_abort(rng);
  test_discard(rng);
}
