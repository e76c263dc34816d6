// Job level: descriptor checks, input framing, the detection chain and LLR packets
#include <algorithm>
#include <limits>
#include <stdexcept>

#include "dsd_model.h"

namespace dsd {
namespace {

uint32_t field(const uint32_t desc[16], int word, int lsb, int width) {
  return (desc[word] >> lsb) & ((width == 32) ? ~0u : ((1u << width) - 1));
}

Cplx half_words(uint32_t word) {
  Cplx c;
  c.re = int16_t(word & 0xFFFF);
  c.im = int16_t(word >> 16);
  return c;
}

bool start_bit(const StreamBeat& beat) { return (beat.user & 1u) != 0; }

int top_candidate(int cand) {
  for (int m = kNumMods - 1; m > 0; m--)
    if ((cand >> m) & 1) return m;
  return 0;
}

// One RE on its way through the job
struct ReState {
  size_t group = 0;
  bool erased = false;
  bool saturated = false;
  const StreamBeat* sample = nullptr;
  Task task;
  Result result;
  bool voter = false;
  bool resume = false;
  Park park;
};
bool header_bit(const StreamBeat& beat) { return (beat.user & 2u) != 0; }

}  // namespace

JobCfg decode_descriptor(const uint32_t desc[16], bool interference) {
  JobCfg c;
  c.seq = int(field(desc, 0, 0, 16));
  c.nt = int(field(desc, 1, 0, 3));
  c.ns = int(field(desc, 1, 4, 3));
  c.ni = int(field(desc, 1, 8, 2));
  c.order_modified = field(desc, 1, 12, 1) != 0;
  for (int l = 0; l < kMaxLayers; l++) c.mod[l] = int(field(desc, 1, 16 + 2 * l, 2));
  c.cand[0] = int(field(desc, 1, 24, 4));
  c.cand[1] = int(field(desc, 1, 28, 4));
  c.sym_first = int(field(desc, 2, 0, 4));
  c.sym_count = int(field(desc, 2, 4, 4));
  c.prb_first = int(field(desc, 2, 8, 9));
  c.prb_count = int(field(desc, 2, 17, 9));
  c.t1 = int(field(desc, 3, 0, 8));
  for (int i = 0; i < kMaxLayers; i++) c.b[i] = int(field(desc, 3, 8 + 4 * i, 4));
  c.llr_scale = int(field(desc, 3, 24, 8));
  c.lmax = int(field(desc, 4, 0, 16));
  int vote_n = int(field(desc, 4, 16, 8));
  c.vote_n = vote_n & 0x7F;
  c.vbias = int(field(desc, 4, 24, 8));
  c.group_prbs = int(field(desc, 5, 0, 9));
  c.apri = field(desc, 0, 16, 1) != 0;
  c.apri_scale = int(field(desc, 5, 16, 8));

  // Counter levels from the root: i = 1 to NT, or the desired levels NI + 1 to NT
  const int levels = std::min(std::max(c.nt, 0), kMaxLayers);
  const int first_counter = c.ni > 0 ? std::min(c.ni, 3) + 1 : 1;
  int t2 = 0;
  for (int i = first_counter; i <= levels; i++) t2 += c.b[i - 1] * (c.nt + 1 - i);

  bool bad = false;
  bad |= c.nt < 1 || c.nt > kMaxLayers;
  bad |= c.ns < 1 || c.ns > c.nt;
  bad |= c.ni > 2 || c.ns + c.ni != c.nt;
  for (int i = 0; i < std::min(c.ni, 2); i++) {
    int count = 0;
    for (int m = 0; m < kNumMods; m++) count += (c.cand[i] >> m) & 1;
    bad |= count < 2;
  }
  bad |= c.sym_first > 13 || c.sym_count < 1 || c.sym_count > 14 || c.sym_first + c.sym_count > 14;
  bad |= c.prb_first > 272 || c.prb_count < 1 || c.prb_count > 273 || c.prb_first + c.prb_count > 273;
  bad |= c.t1 < c.nt;
  for (int i = first_counter; i <= levels; i++) bad |= c.b[i - 1] < 1 || c.b[i - 1] > 8;
  bad |= c.llr_scale == 0;
  bad |= c.lmax == 0;
  bad |= c.apri && c.apri_scale == 0;
  if (c.ni > 0) {
    bad |= vote_n < 1 || vote_n > 64;
    bad |= c.group_prbs < 1 || c.group_prbs > 273;
    bad |= c.t1 + t2 < 2 * c.nt;
  }
  // Until the block takes interference jobs they are refused as well
  bad |= c.ni > 0 && !interference;
  c.reject = bad;

  // The job table holds the modified order for every interference job
  if (c.ni > 0) c.order_modified = true;
  c.t2 = t2 & 0x7F;
  c.cap = (c.t1 + t2) & 0x1FF;
  return c;
}

struct JobModel::Parse {
  size_t end = 0;
  size_t first = 0;
  int received = 0;
  bool length_error = false;
  bool framing_error = false;
  bool timeout = false;
  int stale = 0;
};

// The interference switch is a testbench setting, so a reset keeps it
void JobModel::reset() {
  bool interference = interference_;
  *this = JobModel();
  interference_ = interference;
}

void JobModel::config(int ill_cond, int input_timeout) {
  ill_cond_ = ill_cond & 0xFFFF;
  input_timeout_ = input_timeout;
}

void JobModel::push_desc(const uint32_t desc[16]) { insert_desc(int(jobs_.size()), desc); }

bool JobModel::insert_desc(int index, const uint32_t desc[16]) {
  if (index < completed_ || index > int(jobs_.size())) return false;
  Job job;
  std::copy(desc, desc + 16, job.desc);
  job.cfg = decode_descriptor(desc, interference_);
  // The job level does not take the a-priori stream yet, so it refuses to run an iterative job
  if (job.cfg.apri && !job.cfg.reject) throw std::logic_error("iterative jobs are not modelled at the job level");
  job.ill_cond = ill_cond_;
  jobs_.insert(jobs_.begin() + index, job);
  return true;
}

void JobModel::push_chan(const uint32_t data[4], bool last, uint32_t user) {
  StreamBeat beat;
  std::copy(data, data + 4, beat.data);
  beat.last = last;
  beat.user = user & 0x3u;
  chan_.push_back(beat);
}

void JobModel::push_rx(const uint32_t data[4], bool last, uint32_t user) {
  StreamBeat beat;
  std::copy(data, data + 4, beat.data);
  beat.last = last;
  beat.user = user & 0x1FFFFu;
  rx_.push_back(beat);
}

void JobModel::input_timeout(int job) {
  if (job < 0 || job >= int(jobs_.size())) return;
  Job& j = jobs_[size_t(job)];
  if (j.timed_out) return;
  j.timed_out = true;
  j.timeout_chan = chan_.size();
  j.timeout_rx = rx_.size();
}

// Walks one stream for one job. Returns false while the beats pushed so far cannot decide it.
bool JobModel::parse_stream(const Job& job, bool is_chan, size_t start, Parse& out) const {
  const std::vector<StreamBeat>& q = is_chan ? chan_ : rx_;
  const size_t limit = job.timed_out ? (is_chan ? job.timeout_chan : job.timeout_rx)
                                     : std::numeric_limits<size_t>::max();
  const size_t units = size_t(std::max(job.cfg.sym_count, 0)) * size_t(std::max(job.cfg.prb_count, 0));
  const size_t expected = units * (is_chan ? kBeatsPerPrb : kGroupsPerPrb * kGroupRes);
  out = Parse();
  size_t pos = start;

  // Drops beats up to TLAST or up to the next start bit; false when undecided
  auto drop_rest = [&](bool ended) {
    while (!ended) {
      if (pos >= limit) {
        out.timeout = true;
        return true;
      }
      if (pos >= q.size()) return false;
      if (start_bit(q[pos])) return true;
      ended = q[pos].last;
      pos++;
    }
    return true;
  };

  // Find the job's own packet
  bool seq_known = true;
  while (true) {
    if (pos >= limit) {
      out.timeout = true;
      out.end = pos;
      return true;
    }
    if (pos >= q.size()) return false;
    const StreamBeat& beat = q[pos];
    if (!start_bit(beat)) {
      pos++;
      continue;
    }
    int packet_seq = 0;
    if (is_chan) {
      seq_known = header_bit(beat);
      packet_seq = int(beat.data[1] >> 16);
    } else {
      packet_seq = int((beat.user >> 1) & 0xFFFF);
    }
    if (!seq_known) break;
    int age = (job.cfg.seq - packet_seq) & 0xFFFF;
    if (age == 0) break;
    if (age == 0xFFFF) {
      out.framing_error = true;
      out.end = pos;
      return true;
    }
    out.stale++;
    pos++;
    if (!drop_rest(beat.last)) return false;
    if (out.timeout) {
      out.end = pos;
      return true;
    }
  }

  // Take it
  out.first = pos;
  size_t taken = 0;
  while (true) {
    if (pos >= limit) {
      out.timeout = true;
      out.end = pos;
      return true;
    }
    if (pos >= q.size()) return false;

    // A start bit ends surplus beats too. With SYM_COUNT or PRB_COUNT of 0
    // every beat of the packet is surplus.
    if (pos > out.first && start_bit(q[pos])) {
      out.length_error = true;
      out.end = pos;
      return true;
    }
    const StreamBeat& beat = q[pos];
    if (taken < expected) {
      if (is_chan && header_bit(beat) != (taken % kBeatsPerPrb == 0)) {
        out.length_error = true;
        pos++;
        if (!drop_rest(beat.last)) return false;
        out.end = pos;
        return true;
      }
      taken++;
      pos++;
      out.received = int(taken);
      if (beat.last) {
        if (taken < expected) out.length_error = true;
        out.end = pos;
        return true;
      }
    } else {
      out.length_error = true;
      pos++;
      if (beat.last) {
        out.end = pos;
        return true;
      }
    }
  }
}

namespace {

// What the health counters need of a channel group's input
struct GroupInput {
  bool group_ok = false;
  uint32_t sigma2 = 0;
  bool sat_flag = false;
  bool prb_first = false;
};

// Task of a plain job, or of an interference job before its run is known
Task base_task(const JobCfg& cfg, const QrOut& qr_out, const Cplx ybar[kMaxLayers]) {
  Task task;
  task.nt = cfg.nt;
  task.ns = cfg.ni > 0 ? cfg.ns : cfg.nt;
  task.t1 = cfg.t1;
  task.s1_limit = cfg.t1;
  for (int i = 0; i < kMaxLayers; i++) task.b[i] = cfg.b[i];
  task.cap = cfg.cap;
  task.lmax = cfg.lmax;
  task.run = kRunDecided;
  for (int k = 0; k < kMaxLayers; k++) {
    task.ybar[k] = ybar[k];
    task.weight[k] = qr_out.weight[k];
    task.factor[k] = qr_out.factor[k];
    task.drop[k] = qr_out.drop[k];
    if (k >= cfg.nt) continue;
    int layer = qr_out.perm[k];
    int interferer = layer - cfg.ns;
    if (cfg.ni > 0 && interferer >= 0) {
      task.level_mod[k] = top_candidate(cfg.cand[interferer & 1]);
      task.alphabet[k] = cfg.cand[interferer & 1] & 0xF;
      task.level_interferer[k] = true;
      task.level_index[k] = interferer & 1;
    } else {
      task.level_mod[k] = cfg.mod[layer];
      task.alphabet[k] = 1 << cfg.mod[layer];
    }
  }
  for (int n = 0; n < kNumRbar; n++) task.rbar[n] = qr_out.rbar[n];
  return task;
}

// Classification groups in stream order: G PRBs of one symbol, the window first
void classify(const JobCfg& cfg, std::vector<ReState>& states, JobResult& res) {
  const int per_prb = kGroupsPerPrb * kGroupRes;
  const int group_prbs = std::max(cfg.group_prbs, 1);
  for (int s = 0; s < cfg.sym_count; s++) {
    for (int first = 0; first < cfg.prb_count; first += group_prbs) {
      ClsGroupResult cls;
      cls.symbol = s;
      cls.first_prb = first;
      cls.prbs = std::min(group_prbs, cfg.prb_count - first);
      cls.size = per_prb * cls.prbs;
      cls.window = std::min(std::max(cfg.vote_n, 1), cls.size);
      size_t base = size_t((s * cfg.prb_count + first) * per_prb);

      // Window: erasures and REs without an interferer abstain, voters park
      for (int n = 0; n < cls.window; n++) {
        ReState& st = states[base + size_t(n)];
        if (st.erased) {
          cls.abstained++;
          continue;
        }
        bool interferer = false;
        for (int k = 0; k < cfg.nt; k++) interferer |= st.task.level_interferer[k] && !st.task.drop[k];
        if (!interferer) {
          cls.abstained++;
          continue;
        }
        Task extended = st.task;
        extended.run = kRunExtended;
        extended.s1_limit = run_s1_limit(kKindExtended, cfg.t1, cfg.cap, cfg.nt, cfg.ns, 0);
        EngineOut out = run_engine(extended);
        st.voter = true;
        st.park = out.park;
        cls.voters++;
        for (int i = 0; i < kNiMax; i++)
          if (st.park.vote[i].valid) cls.votes[i][st.park.vote[i].mod & 3]++;
      }

      // Decision
      for (int i = 0; i < kNiMax; i++) cls.decision[i] = i < cfg.ni ? decide(cfg.cand[i], cls.votes[i], cfg.vbias) : 0;

      // Every RE of the group ends with a resume, a re-run or a decided run
      for (int n = 0; n < cls.size; n++) {
        ReState& st = states[base + size_t(n)];
        if (st.erased) continue;
        Task task = st.task;
        for (int k = 0; k < cfg.nt; k++)
          if (task.level_interferer[k]) task.alphabet[k] = 1 << cls.decision[task.level_index[k]];
        if (st.voter) {
          bool agrees = true;
          for (int i = 0; i < kNiMax; i++)
            if (st.park.vote[i].valid && st.park.vote[i].mod != cls.decision[i]) agrees = false;
          st.resume = agrees;
          task.visits_start = st.park.visits;
          task.resume_s1_cap_hit = st.park.s1_cap_hit;
          for (int k = 0; k < kMaxLayers; k++) {
            task.path_re[k] = st.park.path_re[k];
            task.path_im[k] = st.park.path_im[k];
          }
          task.run = agrees ? kRunResume : kRunDecided;
          task.s1_limit = agrees ? 0 : run_s1_limit(kKindRerun, cfg.t1, cfg.cap, cfg.nt, cfg.ns, task.visits_start);
          if (agrees)
            cls.resumes++;
          else
            cls.reruns++;
        }
        st.result = engine(task);
      }
      res.groups.push_back(cls);
    }
  }
}

}  // namespace

void JobModel::finish_job(Job& job, const Parse& chan, const Parse& rx) {
  JobResult& res = job.result;
  const JobCfg& cfg = job.cfg;
  res.done = true;
  res.seq = cfg.seq;

  if (cfg.reject) {
    res.code = kFieldError;
    res.code_mask = 1 << kFieldError;
    res.has_packet = false;
  } else {
    int mask = 0;
    if (chan.framing_error || rx.framing_error) mask |= 1 << kFramingError;
    if (chan.length_error || rx.length_error) mask |= 1 << kLengthError;
    if (chan.timeout || rx.timeout) mask |= 1 << kInputTimeout;
    if (mask == 0) mask = 1 << kOk;
    res.code_mask = mask;
    res.code = 0;
    while (!((mask >> res.code) & 1)) res.code++;
    bool all_erased = (mask >> kFramingError) & 1;

    // Channel groups through the QR unit and REs through the rotation, in RE order
    const int group_count = cfg.sym_count * cfg.prb_count * kGroupsPerPrb;
    std::vector<QrOut> groups(size_t(std::max(group_count, 0)));
    std::vector<GroupInput> inputs(groups.size());
    std::vector<ReState> states(groups.size() * kGroupRes);
    int re_index = 0;
    for (int s = 0; s < cfg.sym_count; s++) {
      for (int p = 0; p < cfg.prb_count; p++) {
        int unit = s * cfg.prb_count + p;
        size_t header_beat = chan.first + size_t(unit) * kBeatsPerPrb;
        bool header_ok = chan.received > unit * kBeatsPerPrb;
        uint32_t sigma2 = header_ok ? chan_[header_beat].data[0] : 0;
        bool sat_flag = header_ok && (chan_[header_beat].data[1] & 1u);
        for (int g = 0; g < kGroupsPerPrb; g++) {
          int matrix = unit * kBeatsPerPrb + 1 + 4 * g;
          bool group_ok = chan.received >= matrix + 4;
          Group group;
          group.last = unit == cfg.sym_count * cfg.prb_count - 1 && g == kGroupsPerPrb - 1;
          group.symbol = cfg.sym_first + s;
          group.prb = cfg.prb_first + p;
          group.sub = g;
          group.sigma2 = sigma2;
          // A group with any missing sample is erased whole (design chapter, group and RE flow)
          bool samples_ok = rx.received >= re_index + kGroupRes;
          if (!group_ok || !samples_ok) group.erase |= 1 << kEraseMissing;
          if (group_ok && sigma2 == 0) group.erase |= 1 << kEraseSigma0;
          if (group_ok && sat_flag) group.erase |= 1 << kEraseSaturated;
          if (all_erased) group.erase |= 1 << kEraseFraming;
          if (group_ok) {
            for (int r = 0; r < kNumRx; r++)
              for (int l = 0; l < cfg.nt; l++) group.h[r][l] = half_words(chan_[chan.first + size_t(matrix + r)].data[l]);
          }
          size_t index = size_t(unit * kGroupsPerPrb + g);
          groups[index] = qr(group, cfg, job.ill_cond);
          inputs[index] = GroupInput{group_ok, sigma2, sat_flag, g == 0};
          const QrOut& qr_out = groups[index];

          for (int i = 0; i < kGroupRes; i++, re_index++) {
            ReState& st = states[size_t(re_index)];
            st.group = index;
            st.erased = qr_out.erase != 0;
            if (re_index < rx.received) st.sample = &rx_[rx.first + size_t(re_index)];
            if (st.erased) continue;
            Rx sample;
            for (int r = 0; r < kNumRx; r++) sample.y[r] = half_words(st.sample->data[r]);
            rotate(qr_out, sample, cfg.nt, st.task.ybar, st.saturated);
            st.erased = st.saturated;
            if (!st.erased) st.task = base_task(cfg, qr_out, st.task.ybar);
          }
        }
      }
    }

    // Searches
    if (cfg.ni > 0) {
      classify(cfg, states, res);
    } else {
      for (ReState& st : states)
        if (!st.erased) st.result = engine(st.task);
    }

    // Health counters and LLR bytes, RE by RE in RE order
    const int layers_out = cfg.ni > 0 ? cfg.ns : cfg.nt;
    std::vector<int> bytes;
    std::vector<bool> erased_bytes;
    for (size_t n = 0; n < states.size(); n++) {
      const ReState& st = states[n];
      const QrOut& qr_out = groups[st.group];
      const GroupInput& in = inputs[st.group];
      bool group_first = n % kGroupRes == 0;
      LlrOut out;
      if (!st.erased) out = llr(st.result, cfg.llr_scale);

      HealthEvent event;
      event.nt = cfg.nt;
      event.group = &qr_out;
      event.group_first = group_first;
      event.prb_first = in.prb_first && group_first;
      event.header_taken = in.group_ok;
      event.header_open = in.group_ok && all_erased;
      event.sigma2 = in.sigma2;
      event.sat_flag = in.sat_flag;
      event.sample = st.sample;
      event.erased = st.erased;
      event.saturated = st.saturated;
      event.result = st.erased ? nullptr : &st.result;
      event.llr = &out;
      event.park = st.voter ? &st.park : nullptr;
      event.rerun = st.voter && !st.resume;
      event.resume = st.voter && st.resume;
      health_note_re(res, event);

      // Back to original layer order
      if (st.erased) res.erased_res++;
      res.output_res++;
      for (int l = 0; l < layers_out; l++) {
        int level = 0;
        while (level < cfg.nt - 1 && qr_out.perm[level] != l) level++;
        for (int q = 0; q < mod_bits(cfg.mod[l]); q++) {
          bytes.push_back(st.erased ? 0 : out.llr[level][q]);
          erased_bytes.push_back(st.erased);
        }
      }
    }

    // Sixteen LLRs a beat
    res.has_packet = true;
    for (size_t base = 0; base < bytes.size(); base += 16) {
      OutBeat beat;
      size_t count = std::min<size_t>(16, bytes.size() - base);
      for (size_t n = 0; n < count; n++) {
        beat.data[n / 4] |= uint32_t(bytes[base + n] & 0xFF) << (8 * (n % 4));
        if (erased_bytes[base + n]) beat.user |= 1u << n;
      }
      beat.keep = count == 16 ? 0xFFFFu : ((1u << count) - 1);
      beat.last = base + 16 >= bytes.size();
      res.beats.push_back(beat);
    }
  }

  res.status[0] = uint32_t(res.code) | (1u << 8) | (uint32_t(cfg.seq) << 16);
  res.status[1] = res.output_res;
  res.status[2] = res.erased_res;
  res.status[3] = 0;
}

int JobModel::run() {
  while (completed_ < int(jobs_.size())) {
    Job& job = jobs_[size_t(completed_)];
    Parse chan;
    Parse rx;
    if (!parse_stream(job, true, chan_pos_, chan)) break;
    if (!parse_stream(job, false, rx_pos_, rx)) break;
    chan_pos_ = chan.end;
    rx_pos_ = rx.end;
    finish_job(job, chan, rx);

    // After a framing error on one stream the block may end the job's input
    // before the other stream's own packet starts, and then drops that packet
    // as stale for the next job instead
    JobResult& res = job.result;
    res.stale_low = chan.stale + rx.stale;
    res.stale_high = res.stale_low;
    if (chan.framing_error && !rx.framing_error && rx.received > 0) res.stale_high++;
    if (rx.framing_error && !chan.framing_error && chan.received > 0) res.stale_high++;
    completed_++;
  }
  return completed_;
}

int JobModel::discard_input(int ran) {
  if (ran < 0 || ran > completed_) return -1;
  for (int job = ran; job < completed_; job++) jobs_[size_t(job)].result = JobResult();
  completed_ = ran;
  chan_pos_ = chan_.size();
  rx_pos_ = rx_.size();
  return completed_;
}

}  // namespace dsd
