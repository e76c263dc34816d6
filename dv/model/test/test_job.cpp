// Job-level self-test: descriptor checks, framing rules, erasures and packing
#include <cmath>
#include <complex>
#include <deque>
#include <vector>

#include "../dsd_model.h"
#include "test_check.h"

using namespace dsd;

namespace {

struct Desc {
  int seq = 1;
  int nt = 2;
  int ns = 2;
  int ni = 0;
  int order = 0;
  int mod[4] = {1, 1, 1, 1};
  int cand[2] = {0, 0};
  int sym_first = 2;
  int sym_count = 1;
  int prb_first = 10;
  int prb_count = 2;
  int t1 = 20;
  int b[4] = {4, 4, 4, 4};
  int llr_scale = 16;
  int lmax = 640;
  int vote_n = 16;
  int vbias = 6;
  int group = 4;

  void words(uint32_t w[16]) const {
    for (int i = 0; i < 16; i++) w[i] = 0;
    w[0] = uint32_t(seq & 0xFFFF);
    w[1] = uint32_t(nt & 7) | uint32_t(ns & 7) << 4 | uint32_t(ni & 3) << 8 | uint32_t(order & 1) << 12;
    for (int l = 0; l < 4; l++) w[1] |= uint32_t(mod[l] & 3) << (16 + 2 * l);
    w[1] |= uint32_t(cand[0] & 15) << 24 | uint32_t(cand[1] & 15) << 28;
    w[2] = uint32_t(sym_first & 15) | uint32_t(sym_count & 15) << 4 | uint32_t(prb_first & 511) << 8 |
           uint32_t(prb_count & 511) << 17;
    w[3] = uint32_t(t1 & 255) | uint32_t(llr_scale & 255) << 24;
    for (int i = 0; i < 4; i++) w[3] |= uint32_t(b[i] & 15) << (8 + 4 * i);
    w[4] = uint32_t(lmax & 0xFFFF) | uint32_t(vote_n & 255) << 16 | uint32_t(vbias & 255) << 24;
    w[5] = uint32_t(group & 511);
    // Reserved bits and the status area are ignored
    w[6] = 0xDEADBEEF;
    w[12] = 0xFFFFFFFF;
  }
  int units() const { return sym_count * prb_count; }
  int res() const { return units() * 12; }
  int llrs_per_re() const {
    int n = 0;
    for (int l = 0; l < nt; l++) n += mod_bits(mod[l]);
    return n;
  }
};

bool rejected(const Desc& d) {
  uint32_t w[16];
  d.words(w);
  return decode_descriptor(w).reject;
}

void test_field_checks() {
  Desc good;
  check(!rejected(good), "a good descriptor is rejected");
  auto bad = [&](auto change, const char* what) {
    Desc d = good;
    change(d);
    check(rejected(d), std::string("descriptor accepted with ") + what);
  };
  auto fine = [&](auto change, const char* what) {
    Desc d = good;
    change(d);
    check(!rejected(d), std::string("descriptor rejected with ") + what);
  };
  bad([](Desc& d) { d.nt = 0; }, "NT = 0");
  bad([](Desc& d) { d.nt = 5; d.ns = 5; }, "NT = 5");
  bad([](Desc& d) { d.ns = 0; }, "NS = 0");
  bad([](Desc& d) { d.ns = 3; }, "NS > NT");
  bad([](Desc& d) { d.ns = 1; }, "NS + NI != NT");
  bad([](Desc& d) { d.ns = 1; d.ni = 1; d.cand[0] = 2; }, "NI = 1");
  bad([](Desc& d) { d.nt = 4; d.ns = 2; d.ni = 2; d.cand[0] = 2; d.cand[1] = 4; }, "NI = 2");
  bad([](Desc& d) { d.sym_first = 14; }, "SYM_FIRST = 14");
  bad([](Desc& d) { d.sym_count = 0; }, "SYM_COUNT = 0");
  bad([](Desc& d) { d.sym_first = 10; d.sym_count = 5; }, "SYM_FIRST + SYM_COUNT = 15");
  fine([](Desc& d) { d.sym_first = 0; d.sym_count = 14; }, "14 symbols");
  bad([](Desc& d) { d.prb_first = 273; d.prb_count = 1; }, "PRB_FIRST = 273");
  bad([](Desc& d) { d.prb_count = 0; }, "PRB_COUNT = 0");
  bad([](Desc& d) { d.prb_first = 200; d.prb_count = 74; }, "PRB_FIRST + PRB_COUNT = 274");
  fine([](Desc& d) { d.prb_first = 0; d.prb_count = 273; }, "273 PRBs");
  bad([](Desc& d) { d.t1 = 1; }, "T1 < NT");
  fine([](Desc& d) { d.t1 = 2; }, "T1 = NT");
  bad([](Desc& d) { d.b[1] = 0; }, "b_2 = 0");
  bad([](Desc& d) { d.b[0] = 9; }, "b_1 = 9");
  fine([](Desc& d) { d.b[2] = 0; d.b[3] = 15; }, "b beyond NT");
  bad([](Desc& d) { d.llr_scale = 0; }, "LLR_SCALE = 0");
  bad([](Desc& d) { d.lmax = 0; }, "LMAX = 0");
  fine([](Desc& d) { d.vote_n = 0; d.group = 0; }, "N and G unused without interference");

  uint32_t w[16];
  good.words(w);
  JobCfg cfg = decode_descriptor(w);
  check(cfg.t2 == 4 * 2 + 4 * 1 && cfg.cap == 20 + 12, "T2 and cap of a 2-layer job");
}

// One job's input packets, with its symbols and channel kept for checking
struct Stimulus {
  std::vector<StreamBeat> chan;
  std::vector<StreamBeat> rx;
  std::vector<std::vector<int>> labels;  // per RE, per layer
};

constexpr double kAlpha[4] = {0.70710678118654752, 0.31622776601683794, 0.15430334996209191, 0.076696498884737041};

uint32_t pack_iq(double re, double im) {
  auto clip = [](double v) { return int(std::max(-32768.0, std::min(32767.0, std::round(v)))); };
  return uint32_t(clip(re) & 0xFFFF) | uint32_t(clip(im) & 0xFFFF) << 16;
}

Stimulus make_job(const Desc& d, std::mt19937& rng, double amp, double noise, uint32_t sigma2) {
  Stimulus s;
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (int unit = 0; unit < d.units(); unit++) {
    StreamBeat header;
    header.data[0] = sigma2;
    header.data[1] = uint32_t(d.seq & 0xFFFF) << 16;
    header.user = 2 | (unit == 0 ? 1 : 0);
    s.chan.push_back(header);
    for (int g = 0; g < 3; g++) {
      std::complex<double> h[4][4];
      for (int r = 0; r < 4; r++) {
        StreamBeat beat;
        for (int l = 0; l < 4; l++) {
          h[r][l] = std::complex<double>(std::round(amp * gauss(rng)), std::round(amp * gauss(rng)));
          beat.data[l] = pack_iq(h[r][l].real(), h[r][l].imag());
        }
        s.chan.push_back(beat);
      }
      for (int i = 0; i < 4; i++) {
        std::vector<int> labels;
        std::complex<double> x[4];
        for (int l = 0; l < d.nt; l++) {
          int label = int(rng() % (1u << mod_bits(d.mod[l])));
          labels.push_back(label);
          int ir = 0;
          int ii = 0;
          indices_of_label(d.mod[l], label, ir, ii);
          int side = mod_side(d.mod[l]);
          x[l] = std::complex<double>(2 * ir - side + 1, 2 * ii - side + 1) * kAlpha[d.mod[l]];
        }
        s.labels.push_back(labels);
        StreamBeat beat;
        for (int r = 0; r < 4; r++) {
          std::complex<double> y(noise * gauss(rng), noise * gauss(rng));
          for (int l = 0; l < d.nt; l++) y += h[r][l] * x[l];
          beat.data[r] = pack_iq(y.real(), y.imag());
        }
        if (s.rx.empty()) beat.user = 1u | uint32_t(d.seq & 0xFFFF) << 1;
        s.rx.push_back(beat);
      }
    }
  }
  s.chan.back().last = true;
  s.rx.back().last = true;
  return s;
}

void feed(JobModel& m, const Desc& d) {
  uint32_t w[16];
  d.words(w);
  m.push_desc(w);
}

void feed(JobModel& m, const std::vector<StreamBeat>& chan, const std::vector<StreamBeat>& rx) {
  for (const StreamBeat& b : chan) m.push_chan(b.data, b.last, b.user);
  for (const StreamBeat& b : rx) m.push_rx(b.data, b.last, b.user);
}

// LLRs of one packet with their erasure bits, checking the beat format on the way
struct Unpacked {
  std::vector<int> llr;
  std::vector<bool> erased;
};

Unpacked unpack(const JobResult& r, const std::string& id) {
  Unpacked u;
  for (size_t n = 0; n < r.beats.size(); n++) {
    const OutBeat& b = r.beats[n];
    bool last = n + 1 == r.beats.size();
    check(b.last == last, id + ": TLAST only on the last beat");
    if (!last) check(b.keep == 0xFFFF, id + ": TKEEP full before the last beat");
    check(b.keep != 0 && (b.keep & (b.keep + 1)) == 0, id + ": TKEEP from byte 0 upwards");
    for (int i = 0; i < 16; i++) {
      int byte = int(int8_t((b.data[i / 4] >> (8 * (i % 4))) & 0xFF));
      if (!((b.keep >> i) & 1)) {
        check(byte == 0 && !((b.user >> i) & 1), id + ": bytes outside TKEEP are 0");
        continue;
      }
      u.llr.push_back(byte);
      u.erased.push_back(((b.user >> i) & 1) != 0);
    }
  }
  return u;
}

// Without noise, the fixed-point QR unit and rotation still leave a small error,
// so a group's first descent can go wrong, and stage 1 can then reach its limit
// before it finds the sent point. Hard decisions are promised right only in an
// RE whose stage 1 ended by itself (see the model's README, "Bounds").
int excused_bits = 0;

bool stage1_cut(const JobResult& r, int re) {
  return size_t(re) < r.health.size() && r.health[size_t(re)].low[kHealthS1CapHits] != 0;
}

// Checks counts, erasure bytes and, for REs not erased, the hard decisions
void check_packet(const JobResult& r, const Desc& d, const Stimulus& s, const std::vector<bool>& expect_erased,
                  int code, const std::string& id, bool check_signs) {
  check(r.done, id + ": job not completed");
  check(r.code == code, id + ": code " + std::to_string(r.code) + ", expected " + std::to_string(code));
  check(r.status[0] == (uint32_t(code) | 1u << 8 | uint32_t(d.seq & 0xFFFF) << 16), id + ": status word 0");
  check(r.output_res == uint32_t(d.res()) && r.status[1] == r.output_res, id + ": OUTPUT_RES");
  int expect_count = 0;
  for (bool e : expect_erased) expect_count += e ? 1 : 0;
  check(r.erased_res == uint32_t(expect_count) && r.status[2] == r.erased_res,
        id + ": ERASED_RES " + std::to_string(r.erased_res) + ", expected " + std::to_string(expect_count));
  check(r.has_packet, id + ": no packet");
  Unpacked u = unpack(r, id);
  size_t per_re = size_t(d.llrs_per_re());
  check(u.llr.size() == per_re * size_t(d.res()), id + ": LLR count");
  if (u.llr.size() != per_re * size_t(d.res())) return;
  int wrong = 0;
  for (int re = 0; re < d.res(); re++) {
    size_t base = size_t(re) * per_re;
    bool erased = u.erased[base];
    check(erased == expect_erased[size_t(re)], id + ": erasure of RE " + std::to_string(re));
    size_t n = base;
    for (int l = 0; l < d.nt; l++) {
      for (int q = 0; q < mod_bits(d.mod[l]); q++, n++) {
        check(u.erased[n] == erased, id + ": TUSER differs inside an RE");
        if (erased) {
          check(u.llr[n] == 0, id + ": erased LLR not 0");
        } else {
          check(u.llr[n] != 0 && u.llr[n] != -128, id + ": LLR magnitude outside 1 to 127");
          if (check_signs && !s.labels.empty() && ((u.llr[n] < 0) != (((s.labels[size_t(re)][size_t(l)] >> q) & 1) != 0))) {
            if (stage1_cut(r, re))
              excused_bits++;
            else
              wrong++;
          }
        }
      }
    }
  }
  if (check_signs) check(wrong == 0, id + ": " + std::to_string(wrong) + " hard decisions wrong at high SNR");
}

// STALE_PACKETS of one completed job as a range
void check_stale(const JobResult& r, int low, int high, const std::string& id) {
  uint64_t sum_low[kHealthWords];
  uint64_t sum_high[kHealthWords];
  health_of_job(r, -1, sum_low, sum_high);
  check(sum_low[kHealthStalePackets] == uint64_t(low) && sum_high[kHealthStalePackets] == uint64_t(high),
        id + ": STALE_PACKETS " + std::to_string(sum_low[kHealthStalePackets]) + " to " +
            std::to_string(sum_high[kHealthStalePackets]) + ", expected " + std::to_string(low) + " to " +
            std::to_string(high));
}

void test_clean_jobs(std::mt19937& rng) {
  for (int n = 0; n < 40; n++) {
    Desc d;
    d.seq = int(rng() & 0xFFFF);
    d.nt = 1 + int(rng() % 4);
    d.ns = d.nt;
    for (int l = 0; l < 4; l++) d.mod[l] = int(rng() % 4);
    d.order = int(rng() & 1);
    d.sym_count = 1 + int(rng() % 2);
    d.prb_count = 1 + int(rng() % 3);
    d.t1 = 60;
    d.llr_scale = 1 + int(rng() % 255);
    JobModel m;
    feed(m, d);
    Stimulus s = make_job(d, rng, 2000.0 / d.nt, 0.0, 50);
    feed(m, s.chan, s.rx);
    std::string id = "clean job " + std::to_string(n);
    check(m.run() == 1, id + ": not completed");
    const JobResult& r = m.result(0);
    // A group whose channel is singular is erased, which is legal, so only erased REs are excused
    Unpacked u = unpack(r, id);
    std::vector<bool> erased(size_t(d.res()), false);
    for (int re = 0; re < d.res() && size_t(re) * size_t(d.llrs_per_re()) < u.erased.size(); re++)
      erased[size_t(re)] = u.erased[size_t(re) * size_t(d.llrs_per_re())];
    check(r.erased_res * 4 <= r.output_res, id + ": more than a quarter erased without noise");
    check_packet(r, d, s, erased, kOk, id, true);
  }
}

void test_erasures_and_errors(std::mt19937& rng) {
  Desc d;
  d.nt = 2;
  d.ns = 2;
  d.mod[0] = 0;
  d.mod[1] = 1;
  d.sym_count = 2;
  d.prb_count = 2;
  d.t1 = 40;
  const int res = d.res();

  // Zero noise in PRB unit 1, saturation flag in unit 2
  {
    JobModel m;
    feed(m, d);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    s.chan[1 * 13].data[0] = 0;
    s.chan[2 * 13].data[1] |= 1;
    feed(m, s.chan, s.rx);
    m.run();
    std::vector<bool> erased(size_t(res), false);
    for (int re = 12; re < 36; re++) erased[size_t(re)] = true;
    check_packet(m.result(0), d, s, erased, kOk, "zero noise and saturation", true);
  }

  // Short received-sample packet
  {
    JobModel m;
    feed(m, d);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    s.rx.resize(size_t(res - 5));
    s.rx.back().last = true;
    feed(m, s.chan, s.rx);
    m.run();
    std::vector<bool> erased(size_t(res), false);
    // A group with a missing sample is erased whole
    for (int re = (res - 5) / 4 * 4; re < res; re++) erased[size_t(re)] = true;
    check_packet(m.result(0), d, s, erased, kLengthError, "short rx packet", true);
  }

  // Short channel packet: the last group loses one matrix beat
  {
    JobModel m;
    feed(m, d);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    s.chan.pop_back();
    s.chan.back().last = true;
    feed(m, s.chan, s.rx);
    m.run();
    std::vector<bool> erased(size_t(res), false);
    for (int re = res - 4; re < res; re++) erased[size_t(re)] = true;
    check_packet(m.result(0), d, s, erased, kLengthError, "short channel packet", true);
  }

  // Long packet: extra beats are dropped, nothing erased
  {
    JobModel m;
    feed(m, d);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    s.rx.back().last = false;
    s.rx.push_back(s.rx[3]);
    s.rx.push_back(s.rx[4]);
    s.rx.back().last = true;
    feed(m, s.chan, s.rx);
    m.run();
    check_packet(m.result(0), d, s, std::vector<bool>(size_t(res), false), kLengthError, "long rx packet", true);
  }

  // Misframed channel beat in PRB unit 3: the header bit set on a matrix beat
  {
    JobModel m;
    feed(m, d);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    s.chan[3 * 13 + 6].user |= 2;
    feed(m, s.chan, s.rx);
    m.run();
    std::vector<bool> erased(size_t(res), false);
    for (int re = 3 * 12 + 4; re < res; re++) erased[size_t(re)] = true;
    check_packet(m.result(0), d, s, erased, kLengthError, "misframed channel beat", true);
  }

  // Stale packets first on both streams, then the job's own ones
  {
    JobModel m;
    feed(m, d);
    Desc old = d;
    old.seq = d.seq - 3;
    Stimulus stale = make_job(old, rng, 1000, 0.0, 50);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    feed(m, stale.chan, stale.rx);
    feed(m, s.chan, s.rx);
    m.run();
    check_packet(m.result(0), d, s, std::vector<bool>(size_t(res), false), kOk, "stale packets dropped", true);
  }

  // Sequence number wraps: 0xFFFF is older than 0x0000
  {
    JobModel m;
    Desc wrap = d;
    wrap.seq = 0;
    feed(m, wrap);
    Desc old = d;
    old.seq = 0xFFFF;
    Stimulus stale = make_job(old, rng, 1000, 0.0, 50);
    Stimulus s = make_job(wrap, rng, 1000, 0.0, 50);
    feed(m, stale.chan, std::vector<StreamBeat>());
    feed(m, s.chan, s.rx);
    m.run();
    check_packet(m.result(0), wrap, s, std::vector<bool>(size_t(res), false), kOk, "sequence wrap", true);
  }

  // A number outside SEQ to SEQ + W is stale whatever its age, on either
  // stream, and the job is not affected. Ages 65,528 and up are SEQ + 8 and
  // less, which the window takes for a later job (below).
  for (int gap : {1, 2, 100, 32767, 32768, 32769, 65536 - kSeqWindow - 1}) {
    for (bool on_chan : {true, false}) {
      JobModel m;
      feed(m, d);
      Desc other = d;
      other.seq = (d.seq - gap) & 0xFFFF;
      Stimulus foreign = make_job(other, rng, 1000, 0.0, 50);
      Stimulus s = make_job(d, rng, 1000, 0.0, 50);
      if (on_chan)
        feed(m, foreign.chan, std::vector<StreamBeat>());
      else
        feed(m, std::vector<StreamBeat>(), foreign.rx);
      feed(m, s.chan, s.rx);
      std::string id = std::string(on_chan ? "channel" : "sample") + " packet " + std::to_string(gap) + " old";
      check(m.run() == 1, id + ": not completed");
      check_packet(m.result(0), d, s, std::vector<bool>(size_t(res), false), kOk, id, true);
      check_stale(m.result(0), 1, 1, id);
    }
  }

  // SEQ + delta for delta = 1 to W ahead of the own packet: the packet is held
  // for job SEQ + delta, every job before it ends as FRAMING_ERROR when it
  // judges the held beat, and job SEQ + delta takes the packet as its own
  for (int delta = 1; delta <= kSeqWindow; delta++) {
    for (bool on_chan : {true, false}) {
      JobModel m;
      std::vector<Desc> ds;
      std::vector<Stimulus> ss;
      for (int j = 0; j <= delta + 1; j++) {
        Desc dj = d;
        dj.seq = (d.seq + j) & 0xFFFF;
        ds.push_back(dj);
        ss.push_back(make_job(dj, rng, 1000, 0.0, 50));
        feed(m, dj);
      }
      // jobs 0 to delta - 1 lost their packet on that stream
      std::vector<StreamBeat> chan;
      std::vector<StreamBeat> rx;
      for (int j = 0; j <= delta + 1; j++) {
        bool lost = j < delta;
        const Stimulus& sj = ss[size_t(j)];
        if (!(lost && on_chan)) chan.insert(chan.end(), sj.chan.begin(), sj.chan.end());
        if (!(lost && !on_chan)) rx.insert(rx.end(), sj.rx.begin(), sj.rx.end());
      }
      feed(m, chan, rx);
      std::string id = std::string(on_chan ? "channel" : "sample") + " SEQ + " + std::to_string(delta);
      check(m.run() == delta + 2, id + ": not every job completed");
      for (int j = 0; j <= delta + 1; j++) {
        bool lost = j < delta;
        check_packet(m.result(j), ds[size_t(j)], ss[size_t(j)], std::vector<bool>(size_t(res), lost),
                     lost ? kFramingError : kOk, id + ", job " + std::to_string(j), !lost);
      }
    }
  }

  // A job that has taken its own packet is not affected by a held beat: the
  // packet of job SEQ + 3 right behind its sample packet ends jobs SEQ + 1 and
  // SEQ + 2 only
  {
    JobModel m;
    std::vector<Desc> ds;
    std::vector<Stimulus> ss;
    for (int j = 0; j < 4; j++) {
      Desc dj = d;
      dj.seq = (d.seq + j) & 0xFFFF;
      ds.push_back(dj);
      ss.push_back(make_job(dj, rng, 1000, 0.0, 50));
      feed(m, dj);
    }
    std::vector<StreamBeat> rx = ss[0].rx;
    rx.insert(rx.end(), ss[3].rx.begin(), ss[3].rx.end());
    std::vector<StreamBeat> chan;
    for (const Stimulus& sj : ss) chan.insert(chan.end(), sj.chan.begin(), sj.chan.end());
    feed(m, chan, rx);
    check(m.run() == 4, "held beat behind an own packet: every job completes");
    for (int j = 0; j < 4; j++) {
      bool lost = j == 1 || j == 2;
      check_packet(m.result(j), ds[size_t(j)], ss[size_t(j)], std::vector<bool>(size_t(res), lost),
                   lost ? kFramingError : kOk, "held beat behind an own packet, job " + std::to_string(j), !lost);
    }
  }

  // A start beat that cuts the job's packet is judged by that job: SEQ and
  // SEQ + W + 1 are dropped as stale there (the rest of that packet goes
  // without a count), SEQ + 1 is held for the next job
  for (int delta : {0, 1, kSeqWindow + 1}) {
    for (bool on_chan : {true, false}) {
      const std::string id = std::string(on_chan ? "channel" : "sample") + " packet cut by SEQ + " + std::to_string(delta);
      JobModel m;
      Desc next = d;
      next.seq = d.seq + 1;
      feed(m, d);
      feed(m, next);
      Stimulus s = make_job(d, rng, 1000, 0.0, 50);
      Stimulus s2 = make_job(next, rng, 1000, 0.0, 50);
      Desc cutting = d;
      cutting.seq = (d.seq + delta) & 0xFFFF;
      Stimulus cut = delta == 1 ? s2 : make_job(cutting, rng, 1000, 0.0, 50);
      const size_t at = on_chan ? size_t(chan_beats_per_prb(false)) : 12;
      std::vector<StreamBeat>& own = on_chan ? s.chan : s.rx;
      std::vector<StreamBeat> cut_own(own.begin(), own.begin() + long(at));
      std::vector<StreamBeat> stream = cut_own;
      const std::vector<StreamBeat>& cutter = on_chan ? cut.chan : cut.rx;
      stream.insert(stream.end(), cutter.begin(), cutter.end());
      if (delta != 1) {
        const std::vector<StreamBeat>& next_own = on_chan ? s2.chan : s2.rx;
        stream.insert(stream.end(), next_own.begin(), next_own.end());
      }
      if (on_chan)
        feed(m, stream, s.rx);
      else
        feed(m, s.chan, stream);
      const std::vector<StreamBeat> empty;
      feed(m, on_chan ? empty : s2.chan, on_chan ? s2.rx : empty);
      check(m.run() == 2, id + ": jobs not completed");
      std::vector<bool> erased(size_t(res), false);
      for (int re = 12; re < res; re++) erased[size_t(re)] = true;
      check_packet(m.result(0), d, s, erased, kLengthError, id, true);
      check_stale(m.result(0), delta == 1 ? 0 : 1, delta == 1 ? 0 : 1, id);
      check_packet(m.result(1), next, s2, std::vector<bool>(size_t(res), false), kOk, id + ", next job", true);
      check_stale(m.result(1), 0, 0, id + ", next job");
    }
  }

  // The chapter's example: with SEQ = 40000, 7233, 7232, 39999 and 40009 are
  // dropped, and 40001 and 40008 end the job. A packet 65,528 jobs old is
  // numbered 40008 and taken by job 40008. The example also names 39992, which
  // is 8 jobs old by the rule (d = 65,528) and dropped.
  {
    std::vector<StreamBeat> before;
    for (int number : {7233, 7232, 39999, 40009, 39992}) {
      Desc other = d;
      other.seq = number;
      Stimulus foreign = make_job(other, rng, 1000, 0.0, 50);
      before.insert(before.end(), foreign.chan.begin(), foreign.chan.end());
    }
    for (int held : {40001, 40008}) {
      const int jobs = held - 40000 + 1;
      const std::string id = "SEQ 40000 with " + std::to_string(held);
      JobModel m;
      std::vector<Desc> ds;
      std::vector<Stimulus> ss;
      for (int j = 0; j < jobs; j++) {
        Desc dj = d;
        dj.seq = 40000 + j;
        ds.push_back(dj);
        ss.push_back(make_job(dj, rng, 1000, 0.0, 50));
        feed(m, dj);
      }
      // the jobs before the held packet lost their channel packets
      std::vector<StreamBeat> chan = before;
      chan.insert(chan.end(), ss.back().chan.begin(), ss.back().chan.end());
      std::vector<StreamBeat> rx;
      for (const Stimulus& sj : ss) rx.insert(rx.end(), sj.rx.begin(), sj.rx.end());
      feed(m, chan, rx);
      check(m.run() == jobs, id + ": every job completes");
      for (int j = 0; j < jobs; j++) {
        bool lost = j < jobs - 1;
        const std::string job_id = id + ", job " + std::to_string(40000 + j);
        check_packet(m.result(j), ds[size_t(j)], ss[size_t(j)], std::vector<bool>(size_t(res), lost),
                     lost ? kFramingError : kOk, job_id, !lost);
        // a framing job may leave its own sample packet to the next job as stale
        if (j == 0)
          check_stale(m.result(j), 5, 6, job_id);
        else
          check_stale(m.result(j), 0, lost ? 1 : 0, job_id);
      }
    }
  }

  // A job that ends early on the channel stream leaves a stale sample packet
  // to the next job, for which it is 32,768 old, and every later job runs
  {
    const int jobs = 6;
    JobModel m;
    std::vector<Desc> ds;
    std::vector<Stimulus> ss;
    for (int j = 0; j < jobs; j++) {
      Desc dj = d;
      dj.seq = (0x7FF0 + j) & 0xFFFF;
      ds.push_back(dj);
      ss.push_back(make_job(dj, rng, 1000, 0.0, 50));
      feed(m, dj);
    }
    Desc old = d;
    old.seq = (ds[0].seq - 32767) & 0xFFFF;
    Stimulus stale = make_job(old, rng, 1000, 0.0, 50);
    // job 0 lost its channel packet, and the stale sample packet comes after its own
    std::vector<StreamBeat> rx = ss[0].rx;
    rx.insert(rx.end(), stale.rx.begin(), stale.rx.end());
    feed(m, std::vector<StreamBeat>(), rx);
    for (int j = 1; j < jobs; j++) feed(m, ss[size_t(j)].chan, ss[size_t(j)].rx);
    check(m.run() == jobs, "left-over stale packet: every job completes");
    check_packet(m.result(0), ds[0], ss[0], std::vector<bool>(size_t(res), true), kFramingError,
                 "job ended early on the channel stream", false);
    check_stale(m.result(0), 0, 1, "job ended early on the channel stream");
    for (int j = 1; j < jobs; j++) {
      std::string id = "job " + std::to_string(j) + " after a left-over stale packet";
      check_packet(m.result(j), ds[size_t(j)], ss[size_t(j)], std::vector<bool>(size_t(res), false), kOk, id, true);
      check_stale(m.result(j), j == 1 ? 1 : 0, j == 1 ? 1 : 0, id);
    }
  }

  // Newer packet on the rx stream: FRAMING_ERROR, and the packet serves the next job
  {
    JobModel m;
    Desc next = d;
    next.seq = d.seq + 1;
    feed(m, d);
    feed(m, next);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    Stimulus s2 = make_job(next, rng, 1000, 0.0, 50);
    feed(m, s.chan, std::vector<StreamBeat>());
    feed(m, s2.chan, s2.rx);
    check(m.run() == 2, "framing: both jobs complete");
    check_packet(m.result(0), d, s, std::vector<bool>(size_t(res), true), kFramingError, "framing error", false);
    check_packet(m.result(1), next, s2, std::vector<bool>(size_t(res), false), kOk, "job after a framing error", true);
  }

  // A start bit inside the rx packet ends it short, and that beat starts the next job's packet
  {
    JobModel m;
    Desc next = d;
    next.seq = d.seq + 1;
    feed(m, d);
    feed(m, next);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    Stimulus s2 = make_job(next, rng, 1000, 0.0, 50);
    s.rx.resize(20);
    feed(m, s.chan, s.rx);
    feed(m, s2.chan, s2.rx);
    check(m.run() == 2, "start bit inside: both jobs complete");
    std::vector<bool> erased(size_t(res), false);
    for (int re = 20; re < res; re++) erased[size_t(re)] = true;
    check_packet(m.result(0), d, s, erased, kLengthError, "start bit inside a packet", true);
    check_packet(m.result(1), next, s2, std::vector<bool>(size_t(res), false), kOk, "job after a cut packet", true);
  }

  // Time-out with part of the rx packet sent; the rest arrives later and is dropped
  {
    JobModel m;
    Desc next = d;
    next.seq = d.seq + 1;
    feed(m, d);
    feed(m, next);
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    Stimulus s2 = make_job(next, rng, 1000, 0.0, 50);
    std::vector<StreamBeat> head(s.rx.begin(), s.rx.begin() + 30);
    std::vector<StreamBeat> tail(s.rx.begin() + 30, s.rx.end());
    feed(m, s.chan, head);
    check(m.run() == 0, "time-out: job waits for its beats");
    m.input_timeout(0);
    feed(m, std::vector<StreamBeat>(), tail);
    feed(m, s2.chan, s2.rx);
    check(m.run() == 2, "time-out: both jobs complete");
    std::vector<bool> erased(size_t(res), false);
    for (int re = 28; re < res; re++) erased[size_t(re)] = true;
    check_packet(m.result(0), d, s, erased, kInputTimeout, "input time-out", true);
    check_packet(m.result(1), next, s2, std::vector<bool>(size_t(res), false), kOk, "job after a time-out", true);
  }

  // Rejected descriptor: no packet, its input drained, the next job unaffected
  {
    JobModel m;
    Desc bad = d;
    bad.llr_scale = 0;
    Desc next = d;
    next.seq = d.seq + 1;
    feed(m, bad);
    feed(m, next);
    Stimulus s = make_job(bad, rng, 1000, 0.0, 50);
    Stimulus s2 = make_job(next, rng, 1000, 0.0, 50);
    feed(m, s.chan, s.rx);
    feed(m, s2.chan, s2.rx);
    check(m.run() == 2, "rejected: both jobs complete");
    const JobResult& r = m.result(0);
    check(r.code == kFieldError && !r.has_packet && r.output_res == 0 && r.erased_res == 0,
          "rejected descriptor status");
    check(r.status[0] == (uint32_t(kFieldError) | 1u << 8 | uint32_t(bad.seq) << 16), "rejected status word");
    check_packet(m.result(1), next, s2, std::vector<bool>(size_t(res), false), kOk, "job after a rejected one", true);
  }

  // Packing: 3 REs of QPSK + 16-QAM is 18 LLRs per RE, so beats end off the RE boundary
  {
    Desc small = d;
    small.sym_count = 1;
    small.prb_count = 1;
    JobModel m;
    feed(m, small);
    Stimulus s = make_job(small, rng, 1000, 0.0, 50);
    feed(m, s.chan, s.rx);
    m.run();
    const JobResult& r = m.result(0);
    check(r.beats.size() == size_t((12 * 6 + 15) / 16), "beat count of a 12-RE job");
    check(r.beats.back().keep == (1u << ((12 * 6) % 16)) - 1, "TKEEP of the last beat");
  }
}

// A rejected descriptor whose expected packet length is 0 drains its packets
// by the same rules: surplus beats up to TLAST, cut at the next start bit
void test_empty_rejected(std::mt19937& rng) {
  Desc d;
  d.sym_count = 1;
  d.prb_count = 1;
  const int res = d.res();
  for (int field = 0; field < 2; field++) {
    for (int lost_tlast = 0; lost_tlast < 4; lost_tlast++) {
      std::string id = std::string(field == 0 ? "SYM_COUNT" : "PRB_COUNT") + " = 0, TLAST lost on " +
                       (lost_tlast == 0 ? "neither" : lost_tlast == 1 ? "rx" : lost_tlast == 2 ? "chan" : "both");
      Desc empty = d;
      empty.seq = 10;
      Desc next = d;
      next.seq = 11;
      Stimulus s = make_job(empty, rng, 1000, 0.0, 50);
      Stimulus s2 = make_job(next, rng, 1000, 0.0, 50);
      if (field == 0) empty.sym_count = 0;
      else empty.prb_count = 0;
      if (lost_tlast & 1) s.rx.back().last = false;
      if (lost_tlast & 2) s.chan.back().last = false;

      // The next job's packets follow
      {
        JobModel m;
        feed(m, empty);
        feed(m, next);
        feed(m, s.chan, s.rx);
        feed(m, s2.chan, s2.rx);
        check(m.run() == 2, id + ": both jobs complete");
        const JobResult& r = m.result(0);
        check(r.done && r.code == kFieldError && r.code_mask == (1 << kFieldError) && !r.has_packet &&
                  r.output_res == 0,
              id + ": rejected");
        if (m.jobs() == 2 && m.result(1).done)
          check_packet(m.result(1), next, s2, std::vector<bool>(size_t(res), false), kOk, id + ": next job", true);
      }

      // Nothing follows yet: undecided without TLAST until the time-out, then the next job is exact
      {
        JobModel m;
        feed(m, empty);
        feed(m, next);
        feed(m, s.chan, s.rx);
        int done = m.run();
        check(done == (lost_tlast == 0 ? 1 : 0), id + ": " + std::to_string(done) + " jobs decided before the next packets");
        if (lost_tlast != 0) {
          m.input_timeout(0);
          check(m.run() == 1 && m.result(0).code == kFieldError, id + ": rejected after the time-out");
        }
        feed(m, s2.chan, s2.rx);
        check(m.run() == 2, id + ": next job completes after the drain");
        if (m.jobs() == 2 && m.result(1).done)
          check_packet(m.result(1), next, s2, std::vector<bool>(size_t(res), false), kOk,
                       id + ": next job after the drain", true);
      }
    }
  }
}

// Descriptor checks with NI > 0, with the block's switch set and not set
void test_interference_checks() {
  Desc good;
  good.nt = 4;
  good.ns = 2;
  good.ni = 2;
  good.cand[0] = 0x3;
  good.cand[1] = 0x6;
  auto decode = [](const Desc& d, bool on) {
    uint32_t w[16];
    d.words(w);
    return decode_descriptor(w, on);
  };
  check(decode(good, false).reject, "NI > 0 accepted while the switch is off");
  JobCfg cfg = decode(good, true);
  check(!cfg.reject, "a good interference descriptor is rejected");
  check(cfg.order_modified, "interference job without the modified order");
  check(cfg.t2 == 4 * 2 + 4 * 1 && cfg.cap == 20 + 12, "T2 over the desired levels only");
  auto bad = [&](auto change, const char* what) {
    Desc d = good;
    change(d);
    check(decode(d, true).reject, std::string("interference descriptor accepted with ") + what);
  };
  auto fine = [&](auto change, const char* what) {
    Desc d = good;
    change(d);
    check(!decode(d, true).reject, std::string("interference descriptor rejected with ") + what);
  };
  bad([](Desc& d) { d.cand[0] = 0x4; }, "one candidate");
  bad([](Desc& d) { d.cand[1] = 0; }, "no candidate");
  fine([](Desc& d) { d.cand[0] = 0xF; }, "four candidates");
  fine([](Desc& d) { d.ni = 1; d.nt = 3; d.cand[1] = 0; }, "CAND of interferer 1 unused at NI = 1");
  bad([](Desc& d) { d.ni = 3; d.ns = 1; }, "NI = 3");
  bad([](Desc& d) { d.ns = 3; }, "NS + NI != NT");
  bad([](Desc& d) { d.vote_n = 0; }, "N = 0");
  bad([](Desc& d) { d.vote_n = 65; }, "N = 65");
  fine([](Desc& d) { d.vote_n = 64; }, "N = 64");
  bad([](Desc& d) { d.group = 0; }, "G = 0");
  bad([](Desc& d) { d.group = 274; }, "G = 274");
  fine([](Desc& d) { d.group = 273; }, "G = 273");
  fine([](Desc& d) { d.b[0] = 0; d.b[1] = 15; }, "b of interferer levels");
  bad([](Desc& d) { d.b[2] = 0; }, "b_3 = 0 at a desired level");
  bad([](Desc& d) { d.b[3] = 9; }, "b_4 = 9");
  // At NT = 4 and NS = 2 with b = 1, T2 = 3, so T1 = 5 is the smallest budget
  fine([](Desc& d) { d.b[2] = d.b[3] = 1; d.t1 = 5; }, "T1 + T2 = 2 NT");
  bad([](Desc& d) { d.b[2] = d.b[3] = 1; d.t1 = 4; }, "T1 + T2 below 2 NT");
  fine([](Desc& d) { d.order = 0; d.mod[2] = 3; }, "ORDER and interferer MOD");
  fine([](Desc& d) { d.vbias = 255; }, "VBIAS = 255");
}

// Groups of an interference job and the erasures a window may hold
void test_interference_jobs(std::mt19937& rng) {
  struct Case {
    int ns;
    int ni;
    int cand0;
    int cand1;
    int truth0;
    int truth1;
    int prb_count;
    int group;
    int vote_n;
  };
  const Case cases[] = {
      {2, 1, 0x3, 0, 0, 0, 5, 2, 16},  {2, 1, 0x3, 0, 1, 0, 5, 2, 16},  {1, 2, 0x7, 0x6, 2, 1, 3, 3, 64},
      {2, 2, 0x5, 0xA, 0, 3, 2, 1, 12}, {3, 1, 0x6, 0, 2, 0, 4, 4, 1},   {1, 1, 0xF, 0, 3, 0, 3, 2, 30},
  };
  int decided_right = 0;
  int decisions = 0;
  for (int n = 0; n < int(sizeof cases / sizeof cases[0]); n++) {
    const Case& c = cases[n];
    Desc d;
    d.seq = 100 + n;
    d.ns = c.ns;
    d.ni = c.ni;
    d.nt = c.ns + c.ni;
    d.cand[0] = c.cand0;
    d.cand[1] = c.cand1;
    for (int l = 0; l < d.ns; l++) d.mod[l] = int(rng() % 3);
    // The true interferer modulations go into MOD, which the block does not read for them
    d.mod[d.ns] = c.truth0;
    if (c.ni == 2) d.mod[d.ns + 1] = c.truth1;
    d.sym_count = 2;
    d.prb_count = c.prb_count;
    d.group = c.group;
    d.vote_n = c.vote_n;
    d.t1 = 40;
    std::string id = "interference job " + std::to_string(n);
    Stimulus s = make_job(d, rng, 2000.0 / d.nt, 0.0, 50);

    JobModel off;
    feed(off, d);
    feed(off, s.chan, s.rx);
    check(off.run() == 1 && off.result(0).code == kFieldError, id + ": accepted with the switch off");

    JobModel m;
    m.set_interference(true);
    m.reset();
    feed(m, d);
    feed(m, s.chan, s.rx);
    check(m.run() == 1, id + ": not completed");
    const JobResult& r = m.result(0);
    check(r.code == kOk && r.output_res == uint32_t(d.res()), id + ": status");

    // LLRs of the desired layers only, in layer order, signs right without noise
    Unpacked u = unpack(r, id);
    size_t per_re = 0;
    for (int l = 0; l < d.ns; l++) per_re += size_t(mod_bits(d.mod[l]));
    check(u.llr.size() == per_re * size_t(d.res()), id + ": LLR count of the desired layers");
    // A group whose vote went wrong detects its desired layers against the wrong interferer
    int per_symbol = (c.prb_count + c.group - 1) / c.group;
    auto group_right = [&](int re) {
      int symbol = re / (12 * c.prb_count);
      int prb = re % (12 * c.prb_count) / 12;
      size_t g = size_t(symbol * per_symbol + prb / c.group);
      if (g >= r.groups.size()) return false;
      return r.groups[g].decision[0] == c.truth0 && (c.ni < 2 || r.groups[g].decision[1] == c.truth1);
    };
    int wrong = 0;
    int erased = 0;
    for (int re = 0; re < d.res() && u.llr.size() == per_re * size_t(d.res()); re++) {
      size_t base = size_t(re) * per_re;
      if (u.erased[base]) {
        erased++;
        continue;
      }
      if (!group_right(re)) continue;
      size_t i = base;
      for (int l = 0; l < d.ns; l++)
        for (int q = 0; q < mod_bits(d.mod[l]); q++, i++)
          if ((u.llr[i] < 0) != (((s.labels[size_t(re)][size_t(l)] >> q) & 1) != 0)) {
            if (stage1_cut(r, re))
              excused_bits++;
            else
              wrong++;
          }
    }
    check(uint32_t(erased) == r.erased_res, id + ": ERASED_RES");
    check(wrong == 0, id + ": " + std::to_string(wrong) + " desired hard decisions wrong without noise in groups "
                           "that decided right");

    // Groups: G PRBs of one symbol, the window first, a decision per interferer
    check(int(r.groups.size()) == 2 * per_symbol, id + ": group count");
    int voters = 0;
    int votes = 0;
    int reruns = 0;
    int resumes = 0;
    for (size_t g = 0; g < r.groups.size(); g++) {
      const ClsGroupResult& cls = r.groups[g];
      int prbs = std::min(c.group, c.prb_count - int(g % size_t(per_symbol)) * c.group);
      check(cls.symbol == int(g) / per_symbol && cls.prbs == prbs && cls.size == 12 * prbs &&
                cls.window == std::min(c.vote_n, 12 * prbs),
            id + ": group " + std::to_string(g) + " position and window");
      check(cls.voters + cls.abstained == cls.window && cls.reruns + cls.resumes == cls.voters,
            id + ": window REs");
      voters += cls.voters;
      reruns += cls.reruns;
      resumes += cls.resumes;
      int truths[2] = {c.truth0, c.truth1};
      for (int i = 0; i < c.ni; i++) {
        int sum = 0;
        for (int m2 = 0; m2 < 4; m2++) sum += cls.votes[i][m2];
        votes += sum;
        check(sum <= cls.voters, id + ": more votes than voters");
        decisions++;
        if (cls.decision[i] == truths[i]) decided_right++;
      }
    }

    // Health counters of the interference mode
    uint64_t low[kHealthWords];
    uint64_t high[kHealthWords];
    health_of_job(r, -1, low, high);
    uint64_t counted_votes = 0;
    for (int w = kHealthVotes; w < kHealthVotes + 8; w++) counted_votes += low[w];
    check(counted_votes == uint64_t(votes) && low[kHealthReruns] == uint64_t(reruns) &&
              low[kHealthResumes] == uint64_t(resumes) && high[kHealthReruns] == low[kHealthReruns],
          id + ": VOTES, RERUNS and RESUMES");
    check(low[kHealthDetectedRes] + low[kHealthErasedRes] == uint64_t(d.res()), id + ": every RE counted once");
    uint32_t words[16];
    d.words(words);
    check(low[kHealthNodeVisits] <= uint64_t(d.res()) * uint64_t(decode_descriptor(words, true).cap),
          id + ": NODE_VISITS above the budget");
    check(voters > 0, id + ": no voter");
  }
  // Without noise the vote finds the interferer's modulation in most groups
  std::printf("interference jobs without noise: %d of %d decisions equal the sent modulation\n", decided_right,
              decisions);
  check(decided_right * 10 >= decisions * 9, "interference decisions mostly wrong without noise");

  // A window that is erased whole decides the lowest candidate; the REs after it still run
  {
    Desc d;
    d.seq = 300;
    d.nt = 3;
    d.ns = 2;
    d.ni = 1;
    d.cand[0] = 0x6;
    d.mod[2] = 2;
    d.prb_count = 2;
    d.group = 2;
    d.vote_n = 12;
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    s.chan[0].data[0] = 0;  // σ² = 0 in the first PRB
    JobModel m;
    m.set_interference(true);
    feed(m, d);
    feed(m, s.chan, s.rx);
    m.run();
    const JobResult& r = m.result(0);
    check(r.groups.size() == 1 && r.groups[0].voters == 0 && r.groups[0].abstained == 12 &&
              r.groups[0].decision[0] == 1,
          "erased window: no votes decide 16-QAM, the lowest candidate");
    check(r.erased_res == 12 && r.output_res == 24, "erased window: the second PRB is detected");
    uint64_t low[kHealthWords];
    uint64_t high[kHealthWords];
    health_of_job(r, -1, low, high);
    check(low[kHealthDetectedRes] == 12 && low[kHealthReruns] + low[kHealthResumes] == 0,
          "erased window: counters");
  }

  // A dropped interferer column: its REs abstain and still detect the desired layers
  {
    Desc d;
    d.seq = 301;
    d.nt = 2;
    d.ns = 1;
    d.ni = 1;
    d.mod[0] = 1;
    d.cand[0] = 0x3;
    d.prb_count = 1;
    d.group = 1;
    d.vote_n = 12;
    Stimulus s = make_job(d, rng, 1000, 0.0, 50);
    for (int g = 0; g < 3; g++)
      for (int r2 = 0; r2 < 4; r2++) s.chan[size_t(1 + 4 * g + r2)].data[1] = 0;
    JobModel m;
    m.set_interference(true);
    feed(m, d);
    feed(m, s.chan, s.rx);
    m.run();
    const JobResult& r = m.result(0);
    uint64_t low[kHealthWords];
    uint64_t high[kHealthWords];
    health_of_job(r, -1, low, high);
    check(r.erased_res == 0 && r.groups.size() == 1 && r.groups[0].voters == 0 && r.groups[0].decision[0] == 0,
          "dropped interferer: every window RE abstains");
    check(low[kHealthDroppedLevels] == 3 && high[kHealthDroppedLevels] == 3, "dropped interferer: DROPPED_LEVELS");
  }
}

// A job inserted ahead of a pending one takes the stream first, as a re-run after a failed status write
void test_insert(std::mt19937& rng) {
  Desc first;
  first.seq = 300;
  Desc again = first;
  Desc later = first;
  later.seq = 301;
  JobModel m;
  feed(m, first);
  feed(m, later);
  Stimulus s0 = make_job(first, rng, 1000.0, 0.0, 50);
  feed(m, s0.chan, s0.rx);
  check(m.run() == 1, "insert: first job not completed alone");
  uint32_t w[16];
  again.words(w);
  check(!m.insert_desc(0, w), "insert: a completed job cannot be passed");
  check(m.insert_desc(1, w), "insert: ahead of the pending job");
  Stimulus s1 = make_job(again, rng, 1000.0, 0.0, 50);
  Stimulus s2 = make_job(later, rng, 1000.0, 0.0, 50);
  feed(m, s1.chan, s1.rx);
  feed(m, s2.chan, s2.rx);
  check(m.run() == 3, "insert: three jobs completed");
  for (int j = 0; j < 3; j++) {
    check(m.result(j).code == kOk, "insert: job " + std::to_string(j) + " OK");
    check((m.result(j).status[0] >> 16) == uint32_t(j < 2 ? 300 : 301), "insert: job order");
  }
}

// After a failed status write the block drops the held start beat and every
// beat until the restart, and the host sends every job from RING_HEAD again.
// After a failed fetch alone nothing is dropped.
void test_discard(std::mt19937& rng) {
  Desc first;
  first.seq = 500;
  Desc later = first;
  later.seq = 501;
  Stimulus s0 = make_job(first, rng, 1000.0, 0.0, 50);
  Stimulus s1 = make_job(later, rng, 1000.0, 0.0, 50);
  uint32_t w[16];
  {
    JobModel m;
    feed(m, first);
    feed(m, later);
    feed(m, s0.chan, s0.rx);
    // the held first beat of the later job's packets when the table empties,
    // then the rest as the host completes them, which would complete that job
    feed(m, std::vector<StreamBeat>(s1.chan.begin(), s1.chan.begin() + 1),
         std::vector<StreamBeat>(s1.rx.begin(), s1.rx.begin() + 1));
    check(m.run() == 1, "discard: the first job alone ran");
    feed(m, std::vector<StreamBeat>(s1.chan.begin() + 1, s1.chan.end()),
         std::vector<StreamBeat>(s1.rx.begin() + 1, s1.rx.end()));
    check(m.run() == 2, "discard: the dropped beats complete the later job");
    check(m.discard_input(3) == -1, "discard: more jobs ran than completed");
    check(m.discard_input(1) == 1 && !m.result(1).done, "discard: the later job taken back");
    first.words(w);
    check(m.insert_desc(1, w), "discard: re-run ahead of the pending job");
    Stimulus again = make_job(first, rng, 1000.0, 0.0, 50);
    Stimulus later_again = make_job(later, rng, 1000.0, 0.0, 50);
    feed(m, again.chan, again.rx);
    feed(m, later_again.chan, later_again.rx);
    check(m.run() == 3, "discard: three jobs completed");
    const int res = first.res();
    check_packet(m.result(1), first, again, std::vector<bool>(size_t(res), false), kOk, "discard: re-run", true);
    check_packet(m.result(2), later, later_again, std::vector<bool>(size_t(res), false), kOk,
                 "discard: job behind the re-run", true);
    for (int j = 0; j < 3; j++) check_stale(m.result(j), 0, 0, "discard: job " + std::to_string(j));
  }
  {
    // without the discard the held beats stay for the later job
    JobModel m;
    feed(m, first);
    feed(m, later);
    feed(m, s0.chan, s0.rx);
    feed(m, std::vector<StreamBeat>(), s1.rx);
    check(m.run() == 1, "no discard: the later job waits for its channel packet");
    feed(m, s1.chan, std::vector<StreamBeat>());
    check(m.run() == 2, "no discard: the later job completes");
    check_packet(m.result(1), later, s1, std::vector<bool>(size_t(first.res()), false), kOk, "no discard", true);
  }
}

// Stream ports cycle by cycle: each beat waits its gap, then one beat a cycle
// per stream while that stream's READY is high
struct Ports {
  struct Queued {
    StreamBeat beat;
    int gap = 0;
  };
  std::deque<Queued> queue[3];
  bool ready[3] = {true, true, true};
  uint64_t cycle = 0;
  uint64_t last_taken[3] = {};  // cycle of the last beat pushed on each stream
  std::vector<std::pair<int, uint64_t>> expired;  // job and cycle of each time-out

  void send(int stream, const std::vector<StreamBeat>& beats, int gap_before = 0) {
    for (size_t n = 0; n < beats.size(); n++) queue[stream].push_back(Queued{beats[n], n == 0 ? gap_before : 0});
  }
  void step(JobModel& m) {
    for (int s = 0; s < 3; s++) {
      if (!ready[s] || queue[s].empty()) continue;
      Queued& head = queue[s].front();
      if (head.gap > 0) {
        head.gap--;
        continue;
      }
      if (s == kStreamChan) m.push_chan(head.beat.data, head.beat.last, head.beat.user);
      if (s == kStreamRx) m.push_rx(head.beat.data, head.beat.last, head.beat.user);
      if (s == kStreamApri) m.push_apri(head.beat.data, head.beat.last, head.beat.user);
      last_taken[s] = cycle;
      queue[s].pop_front();
    }
    int job = m.cycle(ready[kStreamChan], ready[kStreamRx], ready[kStreamApri]);
    if (job >= 0) expired.push_back({job, cycle});
    cycle++;
  }
  void run(JobModel& m, int cycles) {
    for (int n = 0; n < cycles; n++) step(m);
  }
  bool empty() const { return queue[0].empty() && queue[1].empty() && queue[2].empty(); }
  void drain(JobModel& m, int extra) {
    while (!empty()) step(m);
    run(m, extra);
  }
};

// Lost packets in a row on one stream with the sender sending on, by the
// interface chapter's table: k up to W ends jobs J to J + k - 1 as
// FRAMING_ERROR in the cycle the held beat comes, and k = W + 1 times job J out,
// after which the host sends the packet of J + W next and the block is back in step
void test_lost_in_a_row(std::mt19937& rng) {
  const int timeout = 200;
  Desc d;
  d.prb_count = 2;
  const int res = d.res();
  for (bool on_chan : {true, false}) {
    for (int k : {1, kSeqWindow - 1, kSeqWindow, kSeqWindow + 1}) {
      const std::string id = std::string(on_chan ? "channel" : "sample") + ", " + std::to_string(k) + " lost";
      const int lossy = on_chan ? kStreamChan : kStreamRx;
      const int whole = on_chan ? kStreamRx : kStreamChan;
      const int jobs = k + 3;
      JobModel m;
      m.config(0x10, timeout);
      std::vector<Desc> ds;
      std::vector<Stimulus> ss;
      for (int j = 0; j < jobs; j++) {
        Desc dj = d;
        dj.seq = (0xFFFC + j) & 0xFFFF;
        ds.push_back(dj);
        ss.push_back(make_job(dj, rng, 1000, 0.0, 50));
        feed(m, dj);
      }
      auto packet = [&](int j, int stream) { return stream == kStreamChan ? ss[size_t(j)].chan : ss[size_t(j)].rx; };
      Ports ports;
      for (int j = 0; j < jobs; j++) ports.send(whole, packet(j, whole));
      for (int j = k; j < jobs; j++) ports.send(lossy, packet(j, lossy));

      if (k <= kSeqWindow) {
        // job 0 ends in the cycle that brings the start beat of job k, and each
        // later one in the next cycle with input running
        ports.step(m);
        check(m.running() == 1, id + ": job 0 not ended at once");
        ports.run(m, k - 1);
        check(m.running() == k, id + ": jobs before the held packet not ended one a cycle");
        ports.drain(m, 50);
        check(ports.expired.empty(), id + ": a time-out");
      } else {
        // The start beat of job W + 1 and every later one is stale for job 0,
        // which times out INPUT_TIMEOUT cycles after the last beat it takes
        for (int n = 0; n < 2000 && ports.expired.empty(); n++) ports.step(m);
        check(ports.expired.size() == 1 && ports.expired[0].first == 0, id + ": job 0 did not time out");
        if (ports.expired.empty()) continue;
        const uint64_t expiry = ports.expired[0].second;
        check(m.drain(lossy) == uint32_t(on_chan ? 26 : 24), id + ": drain allowance of the lossy stream");
        // jobs 1 to W - 1 are judged by the packet of job W, sent next by the host
        ports.queue[lossy].clear();
        ports.send(lossy, packet(kSeqWindow, lossy), 30);
        for (int j = kSeqWindow + 1; j < jobs; j++) ports.send(lossy, packet(j, lossy));
        ports.drain(m, 50);
        check(ports.expired.size() == 1, id + ": a time-out after the host's recovery");
        // job 0 takes its whole packet on the other stream, one beat a cycle from cycle 0
        check(expiry == packet(0, whole).size() - 1 + uint64_t(timeout),
              id + ": time-out " + std::to_string(expiry) + " cycles in");
      }
      check(m.run() == jobs, id + ": every job completes");
      for (int j = 0; j < jobs; j++) {
        int code = kOk;
        if (k <= kSeqWindow && j < k) code = kFramingError;
        if (k > kSeqWindow && j == 0) code = kInputTimeout;
        if (k > kSeqWindow && j >= 1 && j < kSeqWindow) code = kFramingError;
        check_packet(m.result(j), ds[size_t(j)], ss[size_t(j)], std::vector<bool>(size_t(res), code != kOk), code,
                     id + ", job " + std::to_string(j), code == kOk);
      }
    }
  }
}

// The time-out counts dropped beats as idle, holds while READY is low on every
// stream that owes beats, and holds over dropped beats within a stream's drain
// allowance, which a job that ends early fills with the beats it did not take
void test_timeout_rule(std::mt19937& rng) {
  const int timeout = 100;
  Desc d;
  d.prb_count = 2;
  Desc next = d;
  next.seq = d.seq + 1;
  Stimulus s = make_job(d, rng, 1000, 0.0, 50);
  Stimulus s2 = make_job(next, rng, 1000, 0.0, 50);
  Desc stale = d;
  stale.seq = d.seq + kSeqWindow + 1;
  Stimulus junk = make_job(stale, rng, 1000, 0.0, 50);

  // Stale packets arriving every cycle do not hold the job
  {
    JobModel m;
    m.config(0x10, timeout);
    feed(m, d);
    Ports ports;
    ports.send(kStreamChan, s.chan);
    for (int n = 0; n < 12; n++) ports.send(kStreamRx, junk.rx);
    ports.run(m, 26 + timeout + 20);
    check(ports.expired.size() == 1 && ports.expired[0].first == 0, "stale traffic: no time-out");
    if (!ports.expired.empty())
      check(ports.expired[0].second == ports.last_taken[kStreamChan] + uint64_t(timeout),
            "stale traffic: time-out " + std::to_string(ports.expired[0].second) + " cycles in, expected " +
                std::to_string(ports.last_taken[kStreamChan] + uint64_t(timeout)));
    check(m.run() == 1 && m.result(0).code == kInputTimeout, "stale traffic: INPUT_TIMEOUT");
    check(m.result(0).stale_low >= 4, "stale traffic: stale packets counted");
  }

  // READY low on the only stream that owes beats holds the count
  {
    JobModel m;
    m.config(0x10, timeout);
    feed(m, d);
    Ports ports;
    ports.send(kStreamChan, s.chan);
    ports.run(m, 26);
    ports.ready[kStreamRx] = false;
    ports.run(m, 3 * timeout);
    check(ports.expired.empty() && m.timer() == 0, "READY low: the count moved");
    ports.ready[kStreamRx] = true;
    ports.run(m, timeout - 1);
    check(ports.expired.empty() && m.timer() == timeout - 1, "READY high again: the count did not run");
    ports.run(m, 1);
    check(ports.expired.size() == 1, "READY high again: no time-out");
  }

  // Job 0 times out after 10 of its 24 samples: 14 beats of allowance. Job 1
  // waits 60 idle cycles, holds over the 14 late beats and counts 5 beats past
  // them and 30 idle cycles, 95 in all, below the time-out of 100, which
  // counting the late beats as idle would pass
  {
    JobModel m;
    m.config(0x10, timeout);
    feed(m, d);
    feed(m, next);
    Ports ports;
    ports.send(kStreamChan, s.chan);
    ports.send(kStreamRx, std::vector<StreamBeat>(s.rx.begin(), s.rx.begin() + 10));
    ports.run(m, 26 + timeout);
    check(ports.expired.size() == 1 && ports.expired[0].first == 0, "allowance: job 0 did not time out");
    check(m.drain(kStreamRx) == 14 && m.drain(kStreamChan) == 0,
          "allowance: " + std::to_string(m.drain(kStreamRx)) + " on the sample stream, expected 14");
    ports.send(kStreamChan, s2.chan);
    ports.run(m, 26);
    check(m.timer() == 0 && m.running() == 1, "allowance: job 1 has not taken its channel packet");
    ports.run(m, 60);
    std::vector<StreamBeat> late(s.rx.begin() + 10, s.rx.end());
    for (int n = 0; n < 5; n++) late.push_back(s.rx[5]);
    late.back().last = true;
    late[size_t(late.size() - 6)].last = false;
    ports.send(kStreamRx, late);
    ports.run(m, 14);
    check(m.timer() == 60 && m.drain(kStreamRx) == 0, "allowance: the late beats moved the count to " +
                                                          std::to_string(m.timer()));
    ports.run(m, 5 + 30);
    check(m.timer() == 95, "allowance: beats past it and idle cycles counted " + std::to_string(m.timer()));
    ports.send(kStreamRx, s2.rx);
    ports.drain(m, 10);
    check(ports.expired.size() == 1, "allowance: job 1 timed out");
    check(m.run() == 2 && m.result(1).code == kOk, "allowance: job 1 not OK");
    check(m.drain(kStreamRx) == 0, "allowance: not cleared by the own packet");
  }

  // Job 0 judges a start beat taken in the cycle after it met a held beat:
  // numbered SEQ + W + 1 it is stale for job 0 and dropped, where job 1 would
  // hold it (d = W)
  {
    JobModel m;
    m.config(0x10, timeout);
    feed(m, d);
    feed(m, next);
    Ports ports;
    std::vector<StreamBeat> far = s.chan;
    far[0].data[1] = (far[0].data[1] & 0xFFFFu) | uint32_t((d.seq + kSeqWindow + 1) & 0xFFFF) << 16;
    ports.send(kStreamRx, s2.rx, 29);
    ports.send(kStreamChan, far, 30);
    ports.send(kStreamChan, s2.chan);
    ports.run(m, 200);
    check(m.run() == 2 && m.result(0).code == kFramingError && m.result(1).code == kOk,
          "beat after a held beat: codes " + std::to_string(m.result(0).code) + " and " +
              std::to_string(m.result(1).code));
    check_stale(m.result(1), 1, 1, "beat after a held beat");
  }

  // A packet that ends short at its TLAST adds nothing, and a rejected
  // descriptor cut by the time-out adds what is missing to its raw length
  {
    JobModel m;
    m.config(0x10, timeout);
    feed(m, d);
    Desc bad = next;
    bad.llr_scale = 0;
    feed(m, bad);
    Ports ports;
    std::vector<StreamBeat> short_rx(s.rx.begin(), s.rx.begin() + 10);
    short_rx.back().last = true;
    ports.send(kStreamChan, s.chan);
    ports.send(kStreamRx, short_rx);
    ports.run(m, 40);
    check(m.running() == 1 && m.result(0).code == kLengthError, "short at TLAST: job not ended as LENGTH_ERROR");
    check(m.drain(kStreamRx) == 0 && m.drain(kStreamChan) == 0, "short at TLAST: allowance " +
                                                                   std::to_string(m.drain(kStreamRx)));
    ports.send(kStreamChan, s2.chan);
    ports.send(kStreamRx, std::vector<StreamBeat>(s2.rx.begin(), s2.rx.begin() + 5));
    ports.run(m, 40 + timeout);
    check(ports.expired.size() == 1 && ports.expired[0].first == 1, "rejected: no time-out");
    check(m.run() == 2 && m.result(1).code == kFieldError, "rejected: not FIELD_ERROR");
    check(m.drain(kStreamRx) == 19 && m.drain(kStreamChan) == 0,
          "rejected: allowance " + std::to_string(m.drain(kStreamRx)) + ", expected 19");
  }

  // The chapter's example: INPUT_TIMEOUT = 4,096, one-symbol jobs of 273 PRBs,
  // job 0's samples pause after 1,000 beats and it times out with an allowance
  // of 2,276, and job 1 takes its own packet behind the late beats. The
  // channel pauses with the samples, at the header of PRB 84.
  {
    const int big_timeout = 4096;
    Desc wide = d;
    wide.prb_first = 0;
    wide.prb_count = 273;
    wide.nt = 1;
    wide.ns = 1;
    wide.mod[0] = 0;
    Desc wide_next = wide;
    wide_next.seq = wide.seq + 1;
    Stimulus w0 = make_job(wide, rng, 1000, 0.0, 50);
    Stimulus w1 = make_job(wide_next, rng, 1000, 0.0, 50);
    JobModel m;
    m.config(0x10, big_timeout);
    feed(m, wide);
    feed(m, wide_next);
    Ports ports;
    const size_t chan_pause = 84 * chan_beats_per_prb(false);
    ports.send(kStreamChan, std::vector<StreamBeat>(w0.chan.begin(), w0.chan.begin() + long(chan_pause)));
    ports.send(kStreamRx, std::vector<StreamBeat>(w0.rx.begin(), w0.rx.begin() + 1000));
    ports.run(m, 5300);
    check(ports.expired.size() == 1 && ports.expired[0].first == 0, "273 PRBs: job 0 did not time out");
    check(m.drain(kStreamRx) == 2276, "273 PRBs: sample allowance " + std::to_string(m.drain(kStreamRx)) +
                                          ", the chapter gives 2,276");
    check(m.drain(kStreamChan) == 273 * chan_beats_per_prb(false) - chan_pause, "273 PRBs: channel allowance");
    ports.send(kStreamChan, std::vector<StreamBeat>(w0.chan.begin() + long(chan_pause), w0.chan.end()));
    ports.send(kStreamRx, std::vector<StreamBeat>(w0.rx.begin() + 1000, w0.rx.end()));
    ports.send(kStreamChan, w1.chan);
    ports.send(kStreamRx, w1.rx);
    ports.drain(m, 10);
    check(ports.expired.size() == 1, "273 PRBs: job 1 timed out behind the late beats");
    check(m.run() == 2 && m.result(0).code == kInputTimeout && m.result(1).code == kOk &&
              m.result(1).erased_res == 0,
          "273 PRBs: codes " + std::to_string(m.result(0).code) + " and " + std::to_string(m.result(1).code) +
              ", job 1 erased " + std::to_string(m.result(1).erased_res));
  }

  // The allowance saturates at 2^20 - 1: 22 jobs of 14 symbols of 273 PRBs
  // time out with nothing sent, 49,686 channel beats missing each
  {
    JobModel m;
    m.config(0x10, 1);
    Desc full = d;
    full.sym_first = 0;
    full.sym_count = 14;
    full.prb_first = 0;
    full.prb_count = 273;
    for (int j = 0; j < 22; j++) {
      full.seq = d.seq + j;
      feed(m, full);
    }
    Ports ports;
    ports.run(m, 2 * 22 + 2);
    check(ports.expired.size() == 22, "saturation: " + std::to_string(ports.expired.size()) + " time-outs");
    check(m.drain(kStreamChan) == kDrainMax && m.drain(kStreamRx) == 22u * 14 * 273 * 12,
          "saturation: allowance " + std::to_string(m.drain(kStreamChan)));
  }
}


// An abort on the channel and sample streams: the running job drains a packet
// that has started to its TLAST, and those beats count as its own, while a
// packet that has not started is left to a later job and its expected length
// joins the allowance. Jobs behind it in the table take no input and add
// nothing, and no time-out counts between the drains and the restart.
void test_abort_input(std::mt19937& rng) {
  const int timeout = 100;
  Desc ds[3];
  Stimulus ss[3];
  for (int j = 0; j < 3; j++) {
    ds[j].prb_count = 2;
    ds[j].seq = 40 + j;
    ss[j] = make_job(ds[j], rng, 1000, 0.0, 50);
  }
  const int chan_len = 2 * chan_beats_per_prb(false);
  const int rx_len = 24;

  // Both packets started: the rest is drained to TLAST and adds nothing. Job
  // 1 was in the table, so job 2 drops its packets as stale and idle.
  {
    JobModel m;
    m.config(0x10, timeout);
    for (const Desc& d : ds) feed(m, d);
    Ports ports;
    ports.send(kStreamChan, std::vector<StreamBeat>(ss[0].chan.begin(), ss[0].chan.begin() + 12));
    ports.send(kStreamRx, std::vector<StreamBeat>(ss[0].rx.begin(), ss[0].rx.begin() + 10));
    ports.run(m, 15);
    m.abort_input(m.running());
    ports.send(kStreamChan, std::vector<StreamBeat>(ss[0].chan.begin() + 12, ss[0].chan.end()), 40);
    ports.send(kStreamRx, std::vector<StreamBeat>(ss[0].rx.begin() + 10, ss[0].rx.end()), 40);
    ports.run(m, 40 + chan_len);
    check(ports.expired.empty() && m.running() == 1, "abort, started: job 0 not ended after its drains");
    check(m.drain(kStreamChan) == 0 && m.drain(kStreamRx) == 0,
          "abort, started: allowance " + std::to_string(m.drain(kStreamChan)) + " and " +
              std::to_string(m.drain(kStreamRx)) + " after packets drained to TLAST");
    ports.run(m, 3 * timeout);
    check(ports.expired.empty() && m.timer() == 0, "abort, started: the count ran before the restart");
    check(m.abort_done(2) == 0, "abort, started: end of the abort refused");
    for (int j : {1, 2}) {
      ports.send(kStreamChan, ss[j].chan);
      ports.send(kStreamRx, ss[j].rx);
    }
    ports.run(m, rx_len);
    check(m.running() == 2 && m.timer() == rx_len, "abort, started: job 2 counted " +
                                                         std::to_string(m.timer()) + " cycles over job 1's packets");
    ports.drain(m, 10);
    check(ports.expired.empty() && m.run() == 3, "abort, started: jobs not completed");
    check(m.result(0).aborted && m.result(1).aborted && !m.result(2).aborted, "abort, started: aborted jobs");
    check((m.result(0).code_mask >> kAborted) & 1, "abort, started: job 0 may report ABORTED");
    check(m.result(1).output_res == uint32_t(ds[1].res()) && m.result(1).erased_res == uint32_t(ds[1].res()),
          "abort, started: job 1 took input");
    check_stale(m.result(2), 2, 2, "abort, started: job 2");
    check_packet(m.result(2), ds[2], ss[2], std::vector<bool>(size_t(ds[2].res()), false), kOk,
                 "abort, started: job 2", true);
  }

  // The drain stops at the time-out: the beats drained count as the job's
  // own and restart the count, and what is still missing joins the allowance
  {
    JobModel m;
    m.config(0x10, timeout);
    feed(m, ds[0]);
    feed(m, ds[1]);
    Ports ports;
    ports.send(kStreamChan, ss[0].chan);
    ports.send(kStreamRx, std::vector<StreamBeat>(ss[0].rx.begin(), ss[0].rx.begin() + 10));
    ports.run(m, 12);
    m.abort_input(m.running());
    ports.send(kStreamRx, std::vector<StreamBeat>(ss[0].rx.begin() + 10, ss[0].rx.begin() + 14), 20);
    ports.run(m, 20 + 4 + timeout + 5);
    check(ports.expired.size() == 1 && ports.expired[0].first == 0 &&
              ports.expired[0].second == ports.last_taken[kStreamRx] + uint64_t(timeout),
          "abort, time-out in the drain: not timed out after the last drained beat");
    check(m.drain(kStreamRx) == uint32_t(rx_len - 14),
          "abort, time-out in the drain: allowance " + std::to_string(m.drain(kStreamRx)) + ", expected 10");
    check(m.abort_done(1) == 0, "abort, time-out in the drain: end of the abort refused");
    check(m.run() == 1 && ((m.result(0).code_mask >> kAborted) & 1), "abort, time-out in the drain: job 0");
  }

  // The sample packet had not started: job 0 ends at the abort, the allowance
  // takes its 24 beats, and job 1 holds its count over them
  {
    JobModel m;
    m.config(0x10, timeout);
    feed(m, ds[0]);
    feed(m, ds[1]);
    Ports ports;
    ports.send(kStreamChan, ss[0].chan);
    ports.run(m, chan_len + 2);
    m.abort_input(m.running());
    ports.run(m, 1);
    check(m.running() == 1 && m.drain(kStreamRx) == uint32_t(rx_len) && m.drain(kStreamChan) == 0,
          "abort before the samples: allowance " + std::to_string(m.drain(kStreamRx)) + ", expected 24");
    check(m.abort_done(1) == 0, "abort before the samples: end of the abort refused");
    ports.send(kStreamRx, ss[0].rx);
    ports.run(m, rx_len);
    check(m.timer() == 0 && m.drain(kStreamRx) == 0, "abort before the samples: job 1 counted " +
                                                         std::to_string(m.timer()) + " over the late packet");
    ports.send(kStreamChan, ss[1].chan);
    ports.send(kStreamRx, ss[1].rx);
    ports.drain(m, 10);
    check(ports.expired.empty() && m.run() == 2 && m.result(1).code == kOk, "abort before the samples: job 1");
    check_stale(m.result(1), 1, 1, "abort before the samples: job 1");
  }

  // A job that had taken nothing may have been outside the table: it waits
  // for the end of the abort, and runs as usual when it was not aborted
  for (bool in_table : {false, true}) {
    const std::string id = in_table ? "abort before any beat, in the table" : "abort outside the table";
    JobModel m;
    m.config(0x10, timeout);
    feed(m, ds[0]);
    feed(m, ds[1]);
    Ports ports;
    ports.run(m, 5);
    m.abort_input(m.running());
    ports.run(m, 2 * timeout);
    check(ports.expired.empty() && m.running() == 0, id + ": job 0 did not wait");
    check(m.abort_done(in_table ? 1 : 0) == 0, id + ": end of the abort refused");
    for (int j : {0, 1}) {
      ports.send(kStreamChan, ss[j].chan);
      ports.send(kStreamRx, ss[j].rx);
    }
    ports.drain(m, 10);
    check(ports.expired.empty() && m.run() == 2, id + ": jobs not completed");
    check(m.result(0).aborted == in_table && m.drain(kStreamChan) == 0 && m.drain(kStreamRx) == 0, id + ": job 0");
    check_stale(m.result(1), in_table ? 2 : 0, in_table ? 2 : 0, id + ": job 1");
    check(m.result(1).code == kOk, id + ": job 1 not OK");
  }

  // Start beats held right behind job 0's packets: job 1 was outside the
  // table and takes them after the restart, or in the table without its input
  // started, where job 2 drops them as stale, or in the table with its input
  // started, where the packets drain after the abort
  for (int kind = 0; kind < 3; kind++) {
    const std::string id = kind == 0 ? "held beats, outside the table"
                                     : (kind == 1 ? "held beats, input not started" : "held beats, input started");
    JobModel m;
    m.config(0x10, timeout);
    for (const Desc& d : ds) feed(m, d);
    Ports ports;
    ports.send(kStreamChan, ss[0].chan);
    ports.send(kStreamRx, ss[0].rx);
    ports.send(kStreamChan, std::vector<StreamBeat>(ss[1].chan.begin(), ss[1].chan.begin() + 1));
    ports.send(kStreamRx, std::vector<StreamBeat>(ss[1].rx.begin(), ss[1].rx.begin() + 1));
    ports.run(m, chan_len + 4);
    check(m.running() == 1, id + ": job 0 not ended");
    m.abort_input(m.running());
    if (kind == 2) {
      ports.send(kStreamChan, std::vector<StreamBeat>(ss[1].chan.begin() + 1, ss[1].chan.end()));
      ports.send(kStreamRx, std::vector<StreamBeat>(ss[1].rx.begin() + 1, ss[1].rx.end()));
    }
    ports.drain(m, 2 * timeout);
    check(ports.expired.empty() && m.running() == 1, id + ": job 1 did not wait for the end of the abort");
    check(m.abort_done(kind == 0 ? 1 : 2) == 0, id + ": end of the abort refused");
    if (kind != 2) {
      ports.send(kStreamChan, std::vector<StreamBeat>(ss[1].chan.begin() + 1, ss[1].chan.end()));
      ports.send(kStreamRx, std::vector<StreamBeat>(ss[1].rx.begin() + 1, ss[1].rx.end()));
    }
    ports.send(kStreamChan, ss[2].chan);
    ports.send(kStreamRx, ss[2].rx);
    ports.drain(m, 10);
    check(ports.expired.empty() && m.run() == 3, id + ": jobs not completed");
    check(m.result(1).aborted == (kind != 0), id + ": job 1");
    if (kind == 0) check(m.result(1).code == kOk && m.result(1).erased_res == 0, id + ": job 1 not run in full");
    check_stale(m.result(2), kind == 1 ? 2 : 0, kind == 1 ? 2 : 0, id + ": job 2");
    check(m.result(2).code == kOk && m.drain(kStreamChan) == 0 && m.drain(kStreamRx) == 0, id + ": job 2");
  }

  // Job 0 drops a stale sample packet when job 1's channel start beat ends it,
  // and the block goes on dropping that packet with no job taking input, so
  // job 1, outside the table at the abort, has only its held start beat
  {
    Desc old = ds[0];
    old.seq = ds[0].seq - 10;
    Stimulus junk = make_job(old, rng, 1000, 0.0, 50);
    JobModel m;
    m.config(0x10, timeout);
    for (const Desc& d : ds) feed(m, d);
    Ports ports;
    ports.send(kStreamRx, junk.rx);
    ports.send(kStreamChan, std::vector<StreamBeat>(ss[1].chan.begin(), ss[1].chan.begin() + 1), 5);
    ports.run(m, 12);
    check(m.running() == 1, "stale packet in the abort: job 0 not ended by the held beat");
    m.abort_input(m.running());
    check(m.abort_done(1) == 0, "stale packet in the abort: its rest taken as job 1's input");
    ports.send(kStreamChan, std::vector<StreamBeat>(ss[1].chan.begin() + 1, ss[1].chan.end()));
    ports.send(kStreamRx, ss[1].rx);
    ports.send(kStreamChan, ss[2].chan);
    ports.send(kStreamRx, ss[2].rx);
    ports.drain(m, 10);
    check(m.run() == 3 && m.result(0).code == kFramingError && m.result(1).code == kOk && m.result(2).code == kOk &&
              !m.result(1).aborted,
          "stale packet in the abort: codes");
  }

  // A job that took input cannot have been outside the table
  {
    JobModel m;
    feed(m, ds[0]);
    Ports ports;
    ports.send(kStreamChan, std::vector<StreamBeat>(ss[0].chan.begin(), ss[0].chan.begin() + 3));
    ports.run(m, 5);
    m.abort_input(m.running());
    check(m.abort_done(0) == -1, "abort: a job with input left out of the table was accepted");
    check(m.abort_done(1) == -1, "abort: ended twice");
  }
}

}  // namespace

void test_jobs(std::mt19937& rng) {
  test_field_checks();
  test_clean_jobs(rng);
  test_erasures_and_errors(rng);
  test_empty_rejected(rng);
  test_interference_checks();
  test_interference_jobs(rng);
  test_insert(rng);
  test_discard(rng);
  test_lost_in_a_row(rng);
  test_timeout_rule(rng);
  test_abort_input(rng);
  std::printf("hard decisions without noise: %d wrong bits, all in REs whose stage 1 reached its limit\n",
              excused_bits);
}
