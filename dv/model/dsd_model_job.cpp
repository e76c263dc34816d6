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
  bool has_sample = false;
  Rx sample;
  Task task;
  Result result;
  bool voter = false;
  bool resume = false;
  Park park;
};
bool header_bit(const StreamBeat& beat) { return (beat.user & 2u) != 0; }

// The sender's NR bit on a start beat: header bit 33 of the channel, TUSER bit 17 of the samples
bool nr_bit(const StreamBeat& beat, bool is_chan) {
  if (is_chan) return ((beat.data[kChanHeaderNrBit / 32] >> (kChanHeaderNrBit % 32)) & 1u) != 0;
  return ((beat.user >> kRxTuserNrBit) & 1u) != 0;
}

}  // namespace

JobCfg decode_descriptor(const uint32_t desc[16], bool interference) {
  JobCfg c;
  c.seq = int(field(desc, 0, 0, 16));
  c.nt = int(field(desc, 1, 0, 3));
  c.ns = int(field(desc, 1, 4, 3));
  c.ni = int(field(desc, 1, 8, 2));
  c.order_modified = field(desc, 1, 12, 1) != 0;
  c.nr_code = int(field(desc, 1, 10, 2));
  c.nr8 = c.nr_code != 0;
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
  bad |= c.nr_code > 1;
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

int llrs_per_re(const JobCfg& cfg) {
  const int layers = cfg.ni > 0 ? cfg.ns : cfg.nt;
  int n = 0;
  for (int l = 0; l < std::min(std::max(layers, 0), kMaxLayers); l++) n += mod_bits(cfg.mod[l]);
  return n;
}

struct JobModel::ApriParse {
  size_t end = 0;
  size_t first = 0;
  int kept = 0;  // beats kept for the job
  int expected = 0;
  bool started = false;
  bool length_error = false;
  bool framing_error = false;
  bool timeout = false;
  bool cut = false;  // the job's input ended on another stream
  bool cut_by_start = false;
  bool cut_by_abort = false;  // the abort came before the job's own packet
  size_t drain_from = 0;      // beats drained after the abort count as the job's own
  int drained = 0;
  int dropped = 0;
  std::vector<int> clamped;
};

struct JobModel::Parse {
  size_t end = 0;
  size_t first = 0;
  int received = 0;
  int expected = 0;
  bool started = false;
  bool length_error = false;
  bool framing_error = false;
  bool timeout = false;
  bool cut = false;  // the job's input ended on another stream
  bool cut_by_start = false;
  bool cut_by_abort = false;
  size_t drain_from = 0;
  int drained = 0;
  bool nr_mismatch = false;
  bool nr_cut = false;  // the mismatched packet goes on after the start beat
  int stale = 0;
  std::vector<size_t> stale_at;  // start beats of the stale packets
};

namespace {

// Number of a start beat against the job's SEQ, modulo 2^16
int seq_delta(int packet_seq, int seq) { return (packet_seq - seq) & 0xFFFF; }
bool in_window(int delta) { return delta >= 1 && delta <= kSeqWindow; }

}  // namespace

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
  stamp_[kStreamChan].push_back(cycles_);
}

void JobModel::push_rx(const uint32_t data[4], bool last, uint32_t user) {
  StreamBeat beat;
  std::copy(data, data + 4, beat.data);
  beat.last = last;
  beat.user = user & 0x3FFFFu;
  rx_.push_back(beat);
  stamp_[kStreamRx].push_back(cycles_);
}

void JobModel::push_apri(const uint32_t data[4], bool last, uint32_t user) {
  StreamBeat beat;
  std::copy(data, data + 4, beat.data);
  beat.last = last;
  beat.user = user & 0x1FFFFu;
  apri_.push_back(beat);
  stamp_[kStreamApri].push_back(cycles_);
}

void JobModel::input_timeout(int job) {
  if (job < 0 || job >= int(jobs_.size())) return;
  Job& j = jobs_[size_t(job)];
  if (j.timed_out || j.cut) return;
  j.timed_out = true;
  j.timeout_chan = chan_.size();
  j.timeout_rx = rx_.size();
  j.timeout_apri = apri_.size();
}

// A write of CTRL.ABORT while an abort runs is ignored
void JobModel::abort_input(int job) {
  if (abort_open_ || job < completed_) return;
  abort_open_ = true;
  abort_job_ = job;
  if (job >= int(jobs_.size())) return;
  Job& j = jobs_[size_t(job)];
  j.aborted = true;
  j.abort_here = true;
  j.abort_at[kStreamChan] = chan_.size();
  j.abort_at[kStreamRx] = rx_.size();
  j.abort_at[kStreamApri] = apri_.size();
}

int JobModel::abort_done(int next) {
  if (!abort_open_) return -1;
  abort_open_ = false;
  const int job = abort_job_;
  abort_job_ = -1;
  if (job >= int(jobs_.size())) return next > job ? -1 : 0;
  Job& running = jobs_[size_t(job)];
  if (next > job) {
    for (int n = job + 1; n < next && n < int(jobs_.size()); n++) jobs_[size_t(n)].aborted = true;
    // A job in the table whose input had started drains its packets in the
    // abort, so beats behind a held start beat of its own show that it took it
    if (completed_ == job && !took_before_abort(running)) {
      const size_t starts[3] = {chan_pos_, rx_pos_, apri_pos_};
      const size_t sizes[3] = {chan_.size(), rx_.size(), apri_.size()};
      for (int s = 0; s < 3; s++) {
        const std::vector<StreamBeat>& q = s == kStreamChan ? chan_ : s == kStreamRx ? rx_ : apri_;
        size_t pos = starts[s];
        while (pos < running.abort_at[s] && !start_bit(q[pos])) pos++;
        if (pos >= running.abort_at[s] || sizes[s] <= running.abort_at[s]) continue;
        if (s == kStreamApri && !running.cfg.apri) continue;
        if (s == kStreamChan && !header_bit(q[pos])) continue;
        running.abort_started |= seq_delta(beat_seq(s, pos), running.cfg.seq) == 0;
      }
    }
    return 0;
  }

  // The job was not in the table, so what it had was at most held start beats
  if (completed_ > job || took_before_abort(running)) return -1;
  running.aborted = false;
  running.abort_here = false;
  timer_job_ = -1;
  return 0;
}

// Beats pushed before the abort from where the running job's input starts,
// more than one start beat a stream. The block may hold one start beat for a
// job whose input has not started, and it goes on dropping a stale packet
// while no job takes input, so beats without a start bit ahead of the first
// start beat prove nothing either.
bool JobModel::took_before_abort(const Job& job) const {
  if (!job.abort_here || completed_ >= int(jobs_.size()) || &job != &jobs_[size_t(completed_)]) return false;
  const size_t starts[3] = {chan_pos_, rx_pos_, apri_pos_};
  for (int s = 0; s < 3; s++) {
    const std::vector<StreamBeat>& q = s == kStreamChan ? chan_ : s == kStreamRx ? rx_ : apri_;
    size_t pos = starts[s];
    while (pos < job.abort_at[s] && !start_bit(q[pos])) pos++;
    if (job.abort_at[s] > pos + 1) return true;
  }
  return false;
}

bool JobModel::drains_in_abort(const Job& job) const {
  return job.aborted && job.abort_here && (job.abort_started || took_before_abort(job));
}

// A job with no more than held start beats when the abort came may have been
// outside the table, so it waits until the abort has ended
bool JobModel::waits_for_abort(const Job& job) const {
  return abort_open_ && job.abort_here && !took_before_abort(job);
}

// Number carried by a start beat
int JobModel::beat_seq(int stream, size_t pos) const {
  if (stream == kStreamChan) return int(chan_[pos].data[1] >> 16);
  const StreamBeat& beat = stream == kStreamRx ? rx_[pos] : apri_[pos];
  return int((beat.user >> 1) & 0xFFFF);
}

// A start beat taken in the cycle after the job before judged a held beat is
// judged by that job, which drops it unless it falls in its window
bool JobModel::dropped_by_job_before(const Job& job, int stream, size_t pos) const {
  const size_t index = size_t(&job - jobs_.data());
  if (index == 0 || index > jobs_.size()) return false;
  const Job& before = jobs_[index - 1];
  if (!before.cut || stamp_[stream][pos] != before.cut_cycle + 1) return false;
  return !in_window(seq_delta(beat_seq(stream, pos), before.cfg.seq));
}

// The a-priori stream for one job. A plain job judges every start beat pushed so
// far and never waits. An iterative job waits for its own packet like the sample
// stream, and a rejected one drains it. Returns false while undecided.
bool JobModel::parse_apri(const Job& job, size_t start, ApriParse& out) const {
  const std::vector<StreamBeat>& q = apri_;
  const bool keep = job.cfg.apri && !job.cfg.reject;
  const size_t no_limit = std::numeric_limits<size_t>::max();
  const size_t timeout_at = job.timed_out ? job.timeout_apri : no_limit;
  const size_t cut_at = job.cut ? job.cut_pos[kStreamApri] : no_limit;
  const size_t limit = std::min(timeout_at, cut_at);
  out = ApriParse();
  if (waits_for_abort(job)) return false;
  // No start beat is judged after the abort, so a packet that has not started stays for a later job
  const bool drains = drains_in_abort(job);
  if (job.aborted && !drains) {
    out.end = start;
    return true;
  }
  const size_t abort_at = drains ? job.abort_at[kStreamApri] : no_limit;
  const int per_re = llrs_per_re(job.cfg);
  const size_t res = size_t(std::max(job.cfg.sym_count, 0)) * size_t(std::max(job.cfg.prb_count, 0)) *
                     size_t(kGroupsPerPrb * kGroupRes);
  const size_t llrs = keep ? res * size_t(per_re) : 0;
  const size_t expected = (llrs + 15) / 16;
  out.expected = int(expected);
  size_t pos = start;
  auto at_limit = [&] {
    out.timeout = pos >= timeout_at;
    out.cut = !out.timeout && pos >= cut_at;
    out.cut_by_abort = !out.timeout && !out.cut && out.drained == 0;
    out.end = pos;
    return true;
  };

  // Judge start beats until the job's own packet; other beats are dropped silently
  const size_t judged = job.cfg.apri ? q.size() : std::min(q.size(), job.apri_judged);
  while (true) {
    if (pos >= std::min(limit, abort_at)) return at_limit();
    if (pos >= judged) {
      if (!job.cfg.apri) {
        out.end = pos;
        return true;
      }
      return false;
    }
    const StreamBeat& beat = q[pos];
    if (!start_bit(beat)) {
      pos++;
      continue;
    }
    int delta = seq_delta(int((beat.user >> 1) & 0xFFFF), job.cfg.seq);
    if (in_window(delta) && !dropped_by_job_before(job, kStreamApri, pos)) {
      // Held for a later job; an iterative job has lost its own packet
      out.framing_error = job.cfg.apri;
      out.end = pos;
      return true;
    }
    if (delta == 0 && job.cfg.apri) break;
    // Stale, or the plain job's own number, which belongs to no job
    out.dropped++;
    pos++;
    bool ended = beat.last;
    while (!ended) {
      if (pos >= std::min(limit, abort_at) || pos >= judged || start_bit(q[pos])) break;
      ended = q[pos].last;
      pos++;
    }
  }

  // Take the packet: kept beats first, then surplus beats up to TLAST
  out.started = true;
  out.first = pos;
  size_t taken = 0;
  while (true) {
    if (pos >= limit) return at_limit();
    if (pos >= q.size()) return false;
    const StreamBeat& beat = q[pos];

    // Drained to TLAST after the abort and no longer kept. A start bit ends
    // the drain and is left to a later job.
    if (pos >= abort_at) {
      if (out.drained == 0) out.drain_from = pos;
      if (start_bit(beat)) {
        out.length_error = keep;
        out.cut_by_start = true;
        out.end = pos;
        return true;
      }
      out.drained++;
      pos++;
      if (beat.last) {
        out.end = pos;
        return true;
      }
      continue;
    }
    if (pos > out.first && start_bit(beat)) {
      // the beat that cuts the packet is judged by this job
      out.length_error = keep;
      out.cut_by_start = true;
      if (!in_window(seq_delta(beat_seq(kStreamApri, pos), job.cfg.seq))) {
        out.dropped++;
        pos++;
      }
      out.end = pos;
      return true;
    }
    if (taken < expected) {
      int count = 0;
      size_t first_llr = taken * 16;
      for (size_t n = 0; n < 16 && first_llr + n < llrs; n++)
        if (((beat.data[n / 4] >> (8 * (n % 4))) & 0xFF) == 0x80) count++;
      out.clamped.push_back(count);
      taken++;
      out.kept = int(taken);
    } else {
      out.length_error = keep;
    }
    pos++;
    if (beat.last) {
      if (taken < expected) out.length_error = keep;
      out.end = pos;
      return true;
    }
  }
}

// Walks one stream for one job. Returns false while the beats pushed so far cannot decide it.
bool JobModel::parse_stream(const Job& job, bool is_chan, size_t start, Parse& out) const {
  const std::vector<StreamBeat>& q = is_chan ? chan_ : rx_;
  const size_t no_limit = std::numeric_limits<size_t>::max();
  const size_t timeout_at = job.timed_out ? (is_chan ? job.timeout_chan : job.timeout_rx) : no_limit;
  const int stream = is_chan ? kStreamChan : kStreamRx;
  const size_t cut_at = job.cut ? job.cut_pos[stream] : no_limit;
  const size_t limit = std::min(timeout_at, cut_at);
  const size_t units = size_t(std::max(job.cfg.sym_count, 0)) * size_t(std::max(job.cfg.prb_count, 0));
  const size_t chan_per_prb = size_t(chan_beats_per_prb(job.cfg.nr8));
  const size_t rx_per_prb = size_t(kGroupsPerPrb * kGroupRes * rx_beats_per_re(job.cfg.nr8));
  const size_t expected = units * (is_chan ? chan_per_prb : rx_per_prb);
  out = Parse();
  out.expected = int(expected);
  if (waits_for_abort(job)) return false;
  const bool drains = drains_in_abort(job);
  if (job.aborted && !drains) {
    out.end = start;
    return true;
  }
  // After the abort no start beat is judged and a stale packet is cut, while
  // the job's own packet, once started, drains to its TLAST
  const size_t abort_at = drains ? job.abort_at[stream] : no_limit;
  size_t pos = start;
  auto at_limit = [&] {
    out.timeout = pos >= timeout_at;
    out.cut = !out.timeout && pos < abort_at;
    out.cut_by_abort = !out.timeout && !out.cut;
    out.end = pos;
    return true;
  };

  // Drops beats up to TLAST or up to the next start bit; false when undecided
  bool hit_limit = false;
  size_t drop_limit = std::min(limit, abort_at);
  auto drop_rest = [&](bool ended) {
    while (!ended) {
      if (pos >= drop_limit) {
        hit_limit = true;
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
    if (pos >= std::min(limit, abort_at)) return at_limit();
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
    int delta = seq_delta(packet_seq, job.cfg.seq);
    const bool dropped_before = dropped_by_job_before(job, stream, pos);
    if (delta == 0 && !dropped_before) break;
    if (in_window(delta) && !dropped_before) {
      // Held for job SEQ + delta: this job's own packet was lost
      out.framing_error = true;
      out.end = pos;
      return true;
    }
    out.stale_at.push_back(pos);
    out.stale++;
    pos++;
    if (!drop_rest(beat.last)) return false;
    if (hit_limit) return at_limit();
  }

  // Take it. A start beat with the other NR ends the job there; with cycles the
  // cut decides how far its streams went, and without them the rest of the
  // mismatched packet is left to be dropped behind the job.
  out.started = true;
  out.first = pos;
  drop_limit = limit;
  if (seq_known && nr_bit(q[pos], is_chan) != job.cfg.nr8) {
    out.nr_mismatch = true;
    if (!job.cut && pos < limit) {
      out.received = 1;
      out.nr_cut = !q[pos].last;
      out.end = pos + 1;
      return true;
    }
  }
  size_t taken = 0;
  while (true) {
    if (pos >= limit) {
      at_limit();
      out.cut_by_abort = false;
      return true;
    }
    if (pos >= q.size()) return false;

    // Drained after the abort: every beat counts as the job's own and none
    // carries data. A start bit ends the drain and is left to a later job.
    if (pos >= abort_at) {
      if (out.drained == 0) out.drain_from = pos;
      if (start_bit(q[pos])) {
        out.length_error = true;
        out.cut_by_start = true;
        out.end = pos;
        return true;
      }
      out.drained++;
      if (q[pos++].last) {
        out.end = pos;
        return true;
      }
      continue;
    }

    // A start bit ends surplus beats too. With SYM_COUNT or PRB_COUNT of 0
    // every beat of the packet is surplus.
    if (pos > out.first && start_bit(q[pos])) {
      // the beat that cuts the packet is judged by this job; without the
      // header bit on the channel it carries no number and waits
      out.length_error = true;
      out.cut_by_start = true;
      const bool numbered = !is_chan || header_bit(q[pos]);
      if (numbered && !in_window(seq_delta(beat_seq(stream, pos), job.cfg.seq))) {
        out.stale_at.push_back(pos);
        out.stale++;
        pos++;
      }
      out.end = pos;
      return true;
    }
    const StreamBeat& beat = q[pos];
    if (taken < expected) {
      if (is_chan && header_bit(beat) != (taken % chan_per_prb == 0)) {
        out.length_error = true;
        pos++;
        if (!drop_rest(beat.last)) return false;
        if (hit_limit) return at_limit();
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

void JobModel::finish_job(Job& job, const Parse& chan, const Parse& rx, const ApriParse& apri) {
  JobResult& res = job.result;
  const JobCfg& cfg = job.cfg;
  res.done = true;
  res.seq = cfg.seq;
  res.iterative = cfg.apri && !cfg.reject;
  res.aborted = job.aborted;
  res.apri_dropped_low = apri.dropped;
  res.apri_dropped_high = apri.dropped;
  res.apri_clamped = apri.clamped;
  res.apri_llrs_per_re = llrs_per_re(cfg);

  if (cfg.reject) {
    res.code = kFieldError;
    res.code_mask = 1 << kFieldError;
    res.has_packet = false;
  } else {
    int mask = 0;
    if (chan.framing_error || rx.framing_error) mask |= 1 << kFramingError;
    if (chan.length_error || rx.length_error) mask |= 1 << kLengthError;
    if (chan.timeout || rx.timeout) mask |= 1 << kInputTimeout;
    if (chan.nr_mismatch || rx.nr_mismatch) mask |= 1 << kNrMismatch;
    if (res.iterative) {
      if (apri.framing_error) mask |= 1 << kFramingError;
      if (apri.length_error) mask |= 1 << kLengthError;
      if (apri.timeout) mask |= 1 << kInputTimeout;
    }
    if (mask == 0) mask = 1 << kOk;
    // Abort timing is not modelled, so the job's own code stays possible
    if (job.aborted) mask |= 1 << kAborted;
    res.code_mask = mask;
    res.code = 0;
    while (!((mask >> res.code) & 1)) res.code++;
    bool all_erased = ((mask >> kFramingError) & 1) || ((mask >> kNrMismatch) & 1);

    // A-priori records in RE order from the kept beats; an RE without all its n LLRs is missing
    const int per_re = llrs_per_re(cfg);
    const int layers_in = cfg.ni > 0 ? cfg.ns : cfg.nt;
    const size_t received = size_t(apri.kept) * 16;
    auto apri_byte = [&](size_t n) {
      const StreamBeat& beat = apri_[apri.first + n / 16];
      int value = int(int8_t((beat.data[(n % 16) / 4] >> (8 * (n % 4))) & 0xFF));
      return value == -128 ? -127 : value;
    };

    // Channel groups through the QR unit and REs through the rotation, in RE order.
    // Only whole REs count, so the first beat of an RE cut at NR = 8 is discarded.
    const int nr = rx_count(cfg.nr8);
    const int chan_per_prb = chan_beats_per_prb(cfg.nr8);
    const int rx_per_re = rx_beats_per_re(cfg.nr8);
    const int res_received = rx.received / rx_per_re;
    const int group_count = cfg.sym_count * cfg.prb_count * kGroupsPerPrb;
    std::vector<QrOut> groups(size_t(std::max(group_count, 0)));
    std::vector<GroupInput> inputs(groups.size());
    std::vector<ReState> states(groups.size() * kGroupRes);
    int re_index = 0;
    for (int s = 0; s < cfg.sym_count; s++) {
      for (int p = 0; p < cfg.prb_count; p++) {
        int unit = s * cfg.prb_count + p;
        size_t header_beat = chan.first + size_t(unit) * size_t(chan_per_prb);
        bool header_ok = chan.received > unit * chan_per_prb;
        uint32_t sigma2 = header_ok ? chan_[header_beat].data[0] : 0;
        bool sat_flag = header_ok && (chan_[header_beat].data[1] & 1u);
        for (int g = 0; g < kGroupsPerPrb; g++) {
          int matrix = unit * chan_per_prb + 1 + nr * g;
          bool group_ok = chan.received >= matrix + nr;
          Group group;
          group.nr8 = cfg.nr8;
          group.last = unit == cfg.sym_count * cfg.prb_count - 1 && g == kGroupsPerPrb - 1;
          group.symbol = cfg.sym_first + s;
          group.prb = cfg.prb_first + p;
          group.sub = g;
          group.sigma2 = sigma2;
          // A group with any missing sample is erased whole (design chapter, group and RE flow)
          bool samples_ok = res_received >= re_index + kGroupRes;
          if (!group_ok || !samples_ok) group.erase |= 1 << kEraseMissing;
          if (group_ok && sigma2 == 0) group.erase |= 1 << kEraseSigma0;
          if (group_ok && sat_flag) group.erase |= 1 << kEraseSaturated;
          if (all_erased) group.erase |= 1 << kEraseFraming;
          if (group_ok) {
            for (int r = 0; r < nr; r++)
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
            if (re_index < res_received) {
              st.has_sample = true;
              st.sample.nr8 = cfg.nr8;
              for (int r = 0; r < nr; r++) {
                const StreamBeat& beat = rx_[rx.first + size_t(re_index * rx_per_re + r / kRxPerBeat)];
                st.sample.y[r] = half_words(beat.data[r % kRxPerBeat]);
              }
            }

            // The record in layer order, and in level order by the group's permutation
            ApriRec record;
            ApriRec levels;
            if (res.iterative) {
              size_t base = size_t(re_index) * size_t(per_re);
              record.missing = base + size_t(per_re) > received;
              for (int l = 0, n = 0; l < layers_in && !record.missing; l++)
                for (int q = 0; q < mod_bits(cfg.mod[l]); q++, n++) record.llr[l][q] = apri_byte(base + size_t(n));
              levels.missing = record.missing;
              for (int k = 0; k < cfg.nt; k++)
                for (int q = 0; q < kBitsMax; q++) levels.llr[k][q] = record.llr[qr_out.perm[k] & 3][q];
              res.apri_records.push_back(record);
              res.apri_levels.push_back(levels);
            }
            if (st.erased) continue;
            rotate(qr_out, st.sample, cfg.nt, st.task.ybar, st.saturated);
            st.erased = st.saturated || record.missing;
            if (st.erased) continue;
            st.task = base_task(cfg, qr_out, st.task.ybar);
            if (res.iterative) apri_load(st.task, qr_out.perm, record.llr, cfg.apri_scale);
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
      event.sample = st.has_sample ? &st.sample : nullptr;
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
    // An aborted job that had not taken input when the abort came takes none
    const bool no_input = job.aborted && !drains_in_abort(job);
    Parse chan;
    Parse rx;
    ApriParse apri;
    if (!parse_stream(job, true, chan_pos_, chan)) break;
    if (!parse_stream(job, false, rx_pos_, rx)) break;
    if (!parse_apri(job, apri_pos_, apri)) break;
    chan_pos_ = chan.end;
    rx_pos_ = rx.end;
    apri_pos_ = apri.end;
    finish_job(job, chan, rx, apri);

    JobResult& res = job.result;
    const bool apri_framing = res.iterative && apri.framing_error;
    res.stale_low = chan.stale + rx.stale;
    res.stale_high = res.stale_low;
    if (!job.cut) {
      // Without cycles the job takes its packets on the other streams to their
      // end, where the block may end its input before another stream's own
      // packet starts, and then drops that packet as stale for the next job
      if ((chan.framing_error || apri_framing) && !rx.framing_error && rx.received > 0) res.stale_high++;
      if ((rx.framing_error || apri_framing) && !chan.framing_error && chan.received > 0) res.stale_high++;
      if (res.iterative && (chan.framing_error || rx.framing_error) && !apri.framing_error && apri.started)
        res.apri_dropped_high++;
    }

    // A job ended by a held beat may still take a beat in the cycle after the
    // one it judges it in. A start beat of its own packet on another stream in
    // that cycle, which the model leaves to a later job as stale, may then be
    // its own in the block and not counted.
    const Parse* parses[2] = {&chan, &rx};
    for (int s = 0; s < 2; s++) {
      for (size_t p : parses[s]->stale_at) {
        const int number = beat_seq(s, p);
        for (int back = 1; back <= kSeqWindow + 2 && back <= completed_; back++) {
          const Job& earlier = jobs_[size_t(completed_ - back)];
          if (earlier.cut && !earlier.own_started[s] && earlier.cfg.seq == number &&
              stamp_[s][p] == earlier.cut_cycle + 1) {
            res.stale_low--;
            break;
          }
        }
      }
    }
    job.own_started[kStreamChan] = chan.started;
    job.own_started[kStreamRx] = rx.started;

    if (no_input) {
      completed_++;
      continue;
    }

    // Drain allowance: a stream whose own packet started is cleared, and one
    // that ended before the expected length adds the beats still missing.
    // Beats drained after an abort count as the job's own.
    const bool ends[3] = {chan.timeout || chan.cut || chan.framing_error || chan.cut_by_start || chan.cut_by_abort ||
                              chan.nr_cut,
                          rx.timeout || rx.cut || rx.framing_error || rx.cut_by_start || rx.cut_by_abort || rx.nr_cut,
                          apri.timeout || apri.cut || apri.framing_error || apri.cut_by_start || apri.cut_by_abort};
    const bool started[3] = {chan.started, rx.started, apri.started && job.cfg.apri};
    // A rejected descriptor's a-priori packet is drained whole, and its length
    // counts from the raw fields with NS above 4 taken as 4
    int apri_missing = apri.expected - apri.kept - apri.drained;
    if (job.cfg.reject && job.cfg.apri) {
      uint64_t llrs = uint64_t(std::max(job.cfg.sym_count, 0)) * uint64_t(std::max(job.cfg.prb_count, 0)) *
                      uint64_t(kGroupsPerPrb * kGroupRes);
      int bits = 0;
      for (int l = 0; l < std::min(std::max(job.cfg.ns, 0), kMaxLayers); l++) bits += mod_bits(job.cfg.mod[l]);
      int64_t taken = apri.started ? int64_t(apri.end - apri.first) : 0;
      apri_missing = int(std::max<int64_t>(0, int64_t((llrs * uint64_t(bits) + 15) / 16) - taken));
    }
    // A job that ended as NR_MISMATCH owes its packets at eight antennas, the
    // larger length, because the sender's NR on the stream not yet started is unknown
    int chan_expected = chan.expected;
    int rx_expected = rx.expected;
    if (chan.nr_mismatch || rx.nr_mismatch) {
      const int64_t units = int64_t(std::max(job.cfg.sym_count, 0)) * int64_t(std::max(job.cfg.prb_count, 0));
      chan_expected = int(units * chan_beats_per_prb(true));
      rx_expected = int(units * kGroupsPerPrb * kGroupRes * rx_beats_per_re(true));
    }
    const int missing[3] = {chan_expected - chan.received - chan.drained, rx_expected - rx.received - rx.drained,
                            apri_missing};
    for (int s = 0; s < 3; s++) {
      if (started[s]) drain_[s] = 0;
      if (ends[s] && missing[s] > 0) drain_[s] = uint32_t(std::min<uint64_t>(kDrainMax, uint64_t(drain_[s]) + uint64_t(missing[s])));
    }
    completed_++;
  }
  return completed_;
}

// A running job that meets a start beat numbered SEQ + 1 to SEQ + W before
// its own packet on a stream, or its own start beat with the other NR, ends
// there, and its other streams stop where they stand in this cycle. A job that finds such a beat held when it becomes
// the running job judges it when its input starts in the block, which the
// ports show by a beat that the job takes or drops, or by READY rising after
// a cycle in which no stream was ready, since no input is taken between two
// jobs and the block starts a job only once the one before has ended.
bool JobModel::cut_on_held_beat(Job& job, bool was_running, bool input_running) {
  if (job.cut || job.timed_out) return false;
  Parse parses[2];
  ApriParse apri;
  size_t held_at[3];
  bool held[3] = {};
  // A start beat with the other NR ends the job like a held beat, but it is the job's own
  for (int s = 0; s < 2; s++) {
    const bool decided = parse_stream(job, s == kStreamChan, s == kStreamChan ? chan_pos_ : rx_pos_, parses[s]);
    held[s] = decided && (parses[s].framing_error || parses[s].nr_mismatch);
    held_at[s] = parses[s].framing_error ? parses[s].end : parses[s].first;
  }
  held[kStreamApri] = job.cfg.apri && parse_apri(job, apri_pos_, apri) && apri.framing_error;
  held_at[kStreamApri] = apri.end;

  bool judged_now = false;
  bool any_held = false;
  for (int s = 0; s < 3; s++) {
    if (!held[s]) continue;
    any_held = true;
    judged_now |= was_running && held_at[s] >= seen_[s];
  }
  if (!any_held) return false;
  if (!judged_now) {
    const size_t starts[3] = {chan_pos_, rx_pos_, apri_pos_};
    const size_t sizes[3] = {chan_.size(), rx_.size(), apri_.size()};
    bool beat_here = false;
    for (int s = 0; s < 3; s++) beat_here |= sizes[s] > std::max(held[s] ? held_at[s] + 1 : starts[s], seen_[s]);
    if (!beat_here && !(input_running && quiet_)) return false;
  }
  job.cut = true;
  job.cut_pos[kStreamChan] = chan_.size();
  job.cut_pos[kStreamRx] = rx_.size();
  job.cut_pos[kStreamApri] = apri_.size();
  job.cut_cycle = cycles_;
  return true;
}

void JobModel::settle(bool input_running) {
  const int was_running = completed_;
  while (true) {
    int before = completed_;
    run();
    if (completed_ != before) quiet_ = false;
    if (completed_ >= int(jobs_.size())) return;
    if (!cut_on_held_beat(jobs_[size_t(completed_)], completed_ == was_running, input_running)) return;
  }
}

int JobModel::cycle(bool ready_chan, bool ready_rx, bool ready_apri, bool counting) {
  const bool ready[3] = {ready_chan, ready_rx, ready_apri};
  const size_t sizes[3] = {chan_.size(), rx_.size(), apri_.size()};
  int expired = -1;
  // A plain job judges the a-priori beats of the cycles it runs in, except
  // those of the cycle of its last input beat, which the next job judges
  if (completed_ < int(jobs_.size())) jobs_[size_t(completed_)].apri_judged = seen_[kStreamApri];
  const bool input_running = ready_chan || ready_rx || ready_apri;
  settle(input_running);
  if (!input_running) quiet_ = true;

  if (completed_ < int(jobs_.size())) {
    Job& job = jobs_[size_t(completed_)];
    job.apri_judged = sizes[kStreamApri];
    Parse chan;
    Parse rx;
    ApriParse apri;
    bool decided[3];
    decided[kStreamChan] = parse_stream(job, true, chan_pos_, chan);
    decided[kStreamRx] = parse_stream(job, false, rx_pos_, rx);
    decided[kStreamApri] = parse_apri(job, apri_pos_, apri);
    const size_t start[3] = {chan_pos_, rx_pos_, apri_pos_};
    const bool started[3] = {chan.started, rx.started, apri.started};
    const size_t first[3] = {chan.first, rx.first, apri.first};
    const size_t taken[3] = {size_t(chan.received), size_t(rx.received), size_t(apri.kept)};
    const size_t drain_from[3] = {chan.drain_from, rx.drain_from, apri.drain_from};
    const size_t drained[3] = {size_t(chan.drained), size_t(rx.drained), size_t(apri.drained)};
    const size_t end[3] = {chan.end, rx.end, apri.end};
    const bool owes[3] = {!decided[kStreamChan], !decided[kStreamRx], job.cfg.apri && !decided[kStreamApri]};
    // No job takes input once the running job's drains after an abort have ended
    const bool stopped = abort_open_ && (completed_ > abort_job_ || waits_for_abort(job));

    // A job that has just begun takes a held start beat of its own packet
    if (timer_job_ != completed_) {
      timer_job_ = completed_;
      timer_ = 0;
      for (int s = 0; s < 3; s++)
        if (started[s] && first[s] < seen_[s]) drain_[s] = 0;
    }

    // The beats of this cycle: taken by the job, dropped, or beyond its end on that stream
    bool taken_any = false;
    bool covered = false;
    bool idle = false;
    for (int s = 0; s < 3 && !stopped; s++) {
      bool taken_here = false;
      for (size_t p = std::max(seen_[s], start[s]); p < sizes[s]; p++) {
        const bool own = p >= first[s] && p < first[s] + taken[s];
        const bool own_drained = p >= drain_from[s] && p < drain_from[s] + drained[s];
        if (started[s] && (own || own_drained)) {
          taken_here = true;
          if (p == first[s]) drain_[s] = 0;
          continue;
        }
        if (decided[s] && p >= end[s]) continue;
        if (drain_[s] > 0) {
          drain_[s]--;
          covered = true;
        }
      }
      taken_any |= taken_here;
      idle |= owes[s] && ready[s] && !taken_here;
    }
    if (!counting || taken_any || stopped) {
      timer_ = 0;
    } else if (idle && !covered) {
      timer_++;
    }
    const int limit = input_timeout_ == 0 ? (1 << 24) : input_timeout_;
    if (counting && timer_ >= limit) {
      expired = completed_;
      input_timeout(completed_);
      timer_ = 0;
      settle(false);
      quiet_ = false;
    }
  }

  for (int s = 0; s < 3; s++) seen_[s] = sizes[s];
  cycles_++;
  return expired;
}

int JobModel::discard_input(int ran) {
  if (ran < 0 || ran > completed_) return -1;
  for (int job = ran; job < int(jobs_.size()); job++) {
    Job& j = jobs_[size_t(job)];
    j.result = JobResult();
    j.timed_out = false;
    j.cut = false;
    j.apri_judged = std::numeric_limits<size_t>::max();
  }
  completed_ = ran;
  chan_pos_ = chan_.size();
  rx_pos_ = rx_.size();
  apri_pos_ = apri_.size();
  timer_ = 0;
  timer_job_ = -1;
  return completed_;
}

}  // namespace dsd
