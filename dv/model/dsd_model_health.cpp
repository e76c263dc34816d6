// Health counters of the job-level model
#include <algorithm>

#include "dsd_model.h"

namespace dsd {

void health_note_re(JobResult& res, const HealthEvent& event) {
  HealthRe counts;
  auto add = [&](int counter, bool low, bool high) {
    counts.low[counter] = uint16_t(counts.low[counter] + (low ? 1 : 0));
    counts.high[counter] = uint16_t(counts.high[counter] + (high ? 1 : 0));
  };
  const QrOut& group = *event.group;

  // Group and PRB header, on their first RE
  if (event.group_first && ((group.erase >> kEraseIllCond) & 1)) add(kHealthIllCondGroups, true, true);
  if (event.prb_first && event.header_taken) {
    bool sure = !event.header_open;
    if (event.sigma2 == 0) add(kHealthSigma0Prbs, sure, true);
    if (event.sat_flag) add(kHealthSaturatedPrbs, sure, true);
  }

  if (event.erased) {
    add(kHealthErasedRes, true, true);
    bool numeric = ((group.erase >> kEraseNumeric) & 1) || event.saturated;

    // The rotation still filters the REs of an ill-conditioned group, and the
    // specification does not say whether a saturated ȳ there adds ERASE_NUMERIC.
    bool open = false;
    if (!numeric && group.erase != 0 && event.sample) {
      Cplx ybar[kMaxLayers];
      rotate(group, *event.sample, event.nt, ybar, open);
    }
    add(kHealthNumericErasedRes, numeric, numeric || open);
  } else {
    const Result& result = *event.result;
    add(kHealthDetectedRes, true, true);
    add(kHealthS1CapHits, result.s1_cap_hit, result.s1_cap_hit);
    add(kHealthS2CapHits, result.s2_cap_hit, result.s2_cap_hit);
    add(kHealthCounterBeatMl, result.counter_beat_ml, result.counter_beat_ml);
    counts.low[kHealthPrunes] = counts.high[kHealthPrunes] = uint16_t(result.prunes);
    counts.low[kHealthNodeVisits] = counts.high[kHealthNodeVisits] = uint16_t(result.visits);
    int saturations = event.llr ? event.llr->saturations : 0;
    counts.low[kHealthLlrSaturations] = counts.high[kHealthLlrSaturations] = uint16_t(saturations);
  }

  // Interference mode: votes when the voter parks, its second run, dropped levels per group
  if (event.group_first)
    for (int k = 0; k < kMaxLayers; k++) counts.dropped_levels = uint8_t(counts.dropped_levels + (group.drop[k] ? 1 : 0));
  if (event.park)
    for (int i = 0; i < kNiMax; i++)
      if (event.park->vote[i].valid) counts.votes[i][event.park->vote[i].mod & 3]++;
  counts.reruns = event.rerun ? 1 : 0;
  counts.resumes = event.resume ? 1 : 0;
  res.health.push_back(counts);
}

void health_of_job(const JobResult& res, int res_count, uint64_t low[kHealthWords],
                   uint64_t high[kHealthWords]) {
  std::fill(low, low + kHealthWords, 0);
  std::fill(high, high + kHealthWords, 0);
  size_t count = res_count < 0 ? res.health.size() : std::min(res.health.size(), size_t(res_count));
  for (size_t re = 0; re < count; re++) {
    for (int c = 0; c < kHealthReWords; c++) {
      low[c] += res.health[re].low[c];
      high[c] += res.health[re].high[c];
    }
  }

  // Votes, re-runs, resumes and dropped levels count ahead of their REs' release, so a
  // prefix of REs gives those of the prefix at least and those of the whole job at most
  for (size_t re = 0; re < res.health.size(); re++) {
    const HealthRe& h = res.health[re];
    uint64_t* sums[2] = {re < count ? low : nullptr, high};
    for (uint64_t* sum : sums) {
      if (!sum) continue;
      for (int i = 0; i < kNiMax; i++)
        for (int m = 0; m < kNumMods; m++) sum[kHealthVotes + 4 * i + m] += h.votes[i][m];
      sum[kHealthReruns] += h.reruns;
      sum[kHealthResumes] += h.resumes;
      sum[kHealthDroppedLevels] += h.dropped_levels;
    }
  }
  // Stale packets come ahead of the job's own packets, so every RE follows them
  if (res.done) {
    low[kHealthStalePackets] += res_count == 0 ? 0 : uint64_t(res.stale_low);
    high[kHealthStalePackets] += uint64_t(res.stale_high);
  }

  // Iterative jobs. Clamped bytes count when their beat is kept, ahead of the REs in it.
  // Stale a-priori packets of an iterative job come ahead of its own packet, whereas a
  // plain job may drop a stray packet at any time during its input.
  if (res.iterative) {
    low[kHealthIterativeRes] += low[kHealthDetectedRes];
    high[kHealthIterativeRes] += high[kHealthDetectedRes];
  }
  if (res.done) {
    size_t before = res.apri_clamped.size();
    if (res_count >= 0)
      before = std::min(before, (count * size_t(res.apri_llrs_per_re) + 15) / 16);
    for (size_t beat = 0; beat < res.apri_clamped.size(); beat++) {
      if (beat < before) low[kHealthApriClampedBytes] += uint64_t(res.apri_clamped[beat]);
      high[kHealthApriClampedBytes] += uint64_t(res.apri_clamped[beat]);
    }
    bool ahead = res.iterative ? res_count != 0 : res_count < 0;
    low[kHealthApriDroppedPackets] += ahead ? uint64_t(res.apri_dropped_low) : 0;
    high[kHealthApriDroppedPackets] += uint64_t(res.apri_dropped_high);
  }
  if (res_count >= 0 || !res.done) return;

  // One of the codes that a legal timing gives; code 7 has a word of its own
  int codes = 0;
  for (int code = kOk; code <= kNrMismatch; code++) codes += (res.code_mask >> code) & 1;
  for (int code = kOk; code <= kNrMismatch; code++) {
    if (!((res.code_mask >> code) & 1)) continue;
    const int word = code == kNrMismatch ? kHealthNrMismatchJobs : kHealthJobsByCode + code;
    high[word] += 1;
    if (codes == 1) low[word] += 1;
  }
}

}  // namespace dsd
