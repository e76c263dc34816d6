// Doune-SD transaction-level reference model
#ifndef DSD_MODEL_H
#define DSD_MODEL_H

#include <array>
#include <cstdint>
#include <limits>
#include <string>
#include <vector>

namespace dsd {

// Geometry and formats of the shared package
constexpr int kMaxLayers = 4;
constexpr int kMaxRx = 8;      // MAX_RX
constexpr int kRxPerBeat = 4;  // RX_PER_BEAT, antennas of one sample beat
constexpr int kNumRbar = 6;
constexpr int kBitsMax = 8;
constexpr int kGroupRes = 4;
constexpr int kGroupsPerPrb = 3;
constexpr int kMatricesPerPrb = 3;
constexpr int kCoordFrac = 10;
constexpr uint32_t kMetricMax = (1u << 24) - 1;
constexpr uint32_t kDistanceMax = (1u << 16) - 1;
constexpr int kLlrMagMax = 127;
constexpr int kNiMax = 2;
constexpr int kNumMods = 4;
constexpr int kNumClsGroups = 16;
constexpr int kSeqWindow = 8;                   // SEQ_WINDOW
constexpr uint32_t kDrainMax = (1u << 20) - 1;  // DRAIN_W bits
constexpr int kRxTuserNrBit = 17;               // RX_TUSER_NR_BIT
constexpr int kChanHeaderNrBit = 33;            // CHAN_HEADER_NR_BIT

// Receive antennas of a job, and its beats per PRB and symbol on each stream
inline int rx_count(bool nr8) { return nr8 ? 8 : 4; }
inline int chan_beats_per_prb(bool nr8) { return 1 + kMatricesPerPrb * rx_count(nr8); }
inline int rx_beats_per_re(bool nr8) { return rx_count(nr8) / kRxPerBeat; }

// How an RE is searched (run_e)
enum Run { kRunDecided = 0, kRunExtended = 1, kRunResume = 2 };

// Status codes and erasure reasons
enum Status { kOk = 0, kFieldError = 1, kBusError = 2, kLengthError = 3,
              kFramingError = 4, kInputTimeout = 5, kAborted = 6, kNrMismatch = 7 };
constexpr int kEraseSigma0 = 0;
constexpr int kEraseSaturated = 1;
constexpr int kEraseMissing = 2;
constexpr int kEraseFraming = 3;
constexpr int kEraseIllCond = 4;
constexpr int kEraseNumeric = 5;

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

// Bit vectors as SystemVerilog hands them over: 32-bit words, LSB first
using Words = std::vector<uint32_t>;

// Records of the shared package, unpacked
struct Task {
  int tag = 0;
  int slot = 0;
  int nt = 0;
  int level_mod[kMaxLayers] = {};
  Cplx ybar[kMaxLayers];
  Cplx rbar[kNumRbar];
  int weight[kMaxLayers] = {};
  int factor[kMaxLayers] = {};
  int t1 = 0;
  int b[kMaxLayers] = {};  // b[0] is b_1, the root level
  int cap = 0;
  int lmax = 0;
  int run = kRunDecided;
  int alphabet[kMaxLayers] = {};  // bit m for modulation m
  bool drop[kMaxLayers] = {};
  int ns = 0;
  int s1_limit = 0;
  int visits_start = 0;
  int path_re[kMaxLayers] = {};  // axis indices of the parked path
  int path_im[kMaxLayers] = {};
  bool resume_s1_cap_hit = false;
  int cls_group = 0;
  bool level_interferer[kMaxLayers] = {};
  int level_index[kMaxLayers] = {};
  // Iterative jobs: L_A in level order and metric units (2^-6), positive favours bit 0
  bool apri = false;
  int apri_llr[kMaxLayers][kBitsMax] = {};
};

struct Result {
  int tag = 0;
  int slot = 0;
  int nt = 0;
  int level_mod[kMaxLayers] = {};
  int label[kMaxLayers] = {};
  int delta[kMaxLayers][kBitsMax] = {};
  int visits = 0;
  bool s1_cap_hit = false;
  bool s2_cap_hit = false;
  bool counter_beat_ml = false;
  int prunes = 0;
  int ns = 0;
  // Iterative jobs: delta is L_D in the direction of the path bit (below 0 only for an RE
  // with priors under the same-bit rule), and missing marks a bit without a counter-hypothesis
  bool apri = false;
  int lmax = 0;
  int apri_llr[kMaxLayers][kBitsMax] = {};
  bool missing[kMaxLayers][kBitsMax] = {};
  int best_label[kMaxLayers] = {};  // lowest-metric path of both stages
};

// Interferer votes of one parked RE
struct Vote {
  bool valid = false;
  int mod = 0;
};

// Engine to classifier at the end of an extended run
struct Park {
  int tag = 0;
  int slot = 0;
  int cls_group = 0;
  int path_re[kMaxLayers] = {};
  int path_im[kMaxLayers] = {};
  Vote vote[kNiMax];
  int visits = 0;
  bool s1_cap_hit = false;
};

// Dispatcher to classifier, on a group's first RE and on abstaining window REs
struct ClsIntake {
  int cls_group = 0;
  int slot = 0;
  bool open = false;
  int first_tag = 0;
  int size = 0;
  bool abstain = false;
};

struct ClsDecision {
  int cls_group = 0;
  int decision[kNiMax] = {};
};

// Classifier re-run queue to dispatcher
struct Rerun {
  int tag = 0;
  int slot = 0;
  int cls_group = 0;
  bool resume = false;
  int path_re[kMaxLayers] = {};
  int path_im[kMaxLayers] = {};
  int visits = 0;
  bool s1_cap_hit = false;
};

// One node visit: stage 1 or 2, the level, the point, its centre and both metrics
struct NodeVisit {
  int stage = 0;
  int level = 0;
  int index_re = 0;
  int index_im = 0;
  Cplx centre;
  uint32_t parent = 0;
  uint32_t metric = 0;
  int mod = 0;
  // Stage 1 only: how the search got here and the look-ahead kept beside the visit
  bool first = false;    // first child of a level just entered
  bool passed = false;   // passed the radius test
  int climb_from = -1;   // level left by a step to a kept sibling
  int stale = 0;         // valid kept siblings at or above the radius passed over by that step
  bool ahead = false;    // V[level] after the visit
  int ahead_mod = 0;
  int ahead_re = 0;
  int ahead_im = 0;
  uint32_t ahead_metric = 0;  // the bound (metric without A) in an iterative job
  uint32_t penalty = 0;       // A of the visited point
  bool own_level = false;     // the step that follows may take this level's own sibling
  bool start = false;         // a visit of the start path of an RE with priors
};

// How stage 1 ended
enum S1Stop { kS1StopNone, kS1StopTop, kS1StopExhausted, kS1StopLimitDescent, kS1StopLimitClimb };

// What the search knows beyond the result record, for self-checks
struct SearchTrace {
  bool log_nodes = false;  // set by the caller to fill nodes
  std::vector<NodeVisit> nodes;
  bool have_leaf = false;
  uint32_t d_ml = 0;
  int mod[kMaxLayers] = {};  // modulation of the best path's point
  int index_re[kMaxLayers] = {};
  int index_im[kMaxLayers] = {};
  uint32_t metric[kMaxLayers + 1] = {};
  Cplx centre[kMaxLayers];
  int s1_visits = 0;
  int s1_stop = kS1StopNone;
  unsigned s1_valid = 0;  // V[k] of every level when stage 1 ended, bit k
  int s2_visits = 0;
  int counter_paths = 0;
  int finished_paths = 0;
  bool priors = false;     // the RE has a non-zero L_A, so the start path and ν apply
  int start_visits = 0;
  uint32_t start_metric = 0;
};

struct LlrOut {
  int tag = 0;
  bool erase = false;
  int llr[kMaxLayers][kBitsMax] = {};  // signed bytes
  int saturations = 0;
};

struct JobCfg {
  bool reject = false;
  int seq = 0;
  int nt = 0;
  int ns = 0;
  int ni = 0;
  bool order_modified = false;
  bool nr8 = false;  // set for NR codes 1, 2 and 3
  int nr_code = 0;
  int mod[kMaxLayers] = {};
  int cand[2] = {};
  int sym_first = 0;
  int sym_count = 0;
  int prb_first = 0;
  int prb_count = 0;
  int t1 = 0;
  int b[kMaxLayers] = {};
  int t2 = 0;
  int cap = 0;
  int lmax = 0;
  int llr_scale = 0;
  int vote_n = 0;
  int vbias = 0;
  int group_prbs = 0;
  bool apri = false;
  int apri_scale = 0;
};

struct Group {
  int slot = 0;
  bool last = false;
  bool nr8 = false;
  int symbol = 0;
  int prb = 0;
  int sub = 0;
  int erase = 0;
  uint32_t sigma2 = 0;
  Cplx h[kMaxRx][kMaxLayers];  // h[r][l]
};

struct QrOut {
  int slot = 0;
  bool last = false;
  bool nr8 = false;
  int symbol = 0;
  int prb = 0;
  int sub = 0;
  int erase = 0;
  int perm[kMaxLayers] = {};
  Cplx filt[kMaxLayers][kMaxRx];  // filt[k][r]
  int filt_exp[kMaxLayers] = {};
  Cplx rbar[kNumRbar];
  int weight[kMaxLayers] = {};
  int factor[kMaxLayers] = {};
  bool drop[kMaxLayers] = {};
};

struct Rx {
  int slot = 0;
  bool nr8 = false;
  Cplx y[kMaxRx];
};

// Constellation and labels
int mod_side(int mod);
int mod_bits(int mod);
int axis_value(int mod, int axis_bits);
int axis_index_of_bits(int mod, int axis_bits);
int axis_bits_of_index(int mod, int index);
int label_of_indices(int mod, int index_re, int index_im);
void indices_of_label(int mod, int label, int& index_re, int& index_im);
int rbar_index(int k, int j);
int energy(int mod, int index);  // ε of one axis index, in 2^-6
int energy_term(int top, int mod, int index);  // ε against the alphabet's top
int64_t point_coord(int grid, int mod, int index);  // X on the level's grid, Q5.10
int centre_scale_of(int grid, int mod);  // μ, Q1.15

// Children of one level in the order stage 1 takes them, with their order
// distance D', distance D, energy term E and increment
struct Child {
  int mod = 0;
  int index_re = 0;
  int index_im = 0;
  uint32_t order = 0;
  uint32_t distance = 0;
  int energy = 0;
  uint32_t increment = 0;
};
std::vector<Child> level_children(const Cplx& centre, int grid, int alphabet, int factor, int weight);

// A-priori input of iterative jobs: a byte (-128 taken as -127) times APRI_SCALE
// gives L_A in metric units, and A(x) is the sum of |L_A| over disagreeing bits
int apri_metric(int byte, int apri_scale, bool* clamped = nullptr);
uint32_t apri_axis_penalty(int mod, int index, int axis, const int apri_llr[kBitsMax]);
uint32_t apri_penalty(int mod, int index_re, int index_im, const int apri_llr[kBitsMax]);
int apri_point_label(int mod, int nearest_label, const int apri_llr[kBitsMax]);
// Fills the task's a-priori values from one RE's bytes in original layer order;
// returns the number of -128 bytes
int apri_load(Task& task, const int perm[kMaxLayers], const int bytes[kMaxLayers][kBitsMax], int apri_scale);

// Runs of the budget table; a re-run goes to the engine as a decided task
enum RunKind { kKindDecided = 0, kKindExtended = 1, kKindResume = 2, kKindRerun = 3 };
int run_s1_limit(int kind, int t1, int cap, int nt, int ns, int u);

// Decision of one interferer from its votes per modulation
int decide(int cand, const int votes[kNumMods], int vbias);

// An extended run parks instead of returning a result
struct EngineOut {
  bool parked = false;
  Result result;
  Park park;
};

// The rules of iterative detection that apply to REs with a non-zero L_A only. They
// can be switched off in the model alone, to measure what each one brings; the block
// has no such switch.
struct ApriRules {
  bool start_path = true;       // stage 1 starts with one greedy descent on full metrics
  bool start_beside_s1 = true;  // its visits count against the cap only, not against S1
  bool same_bit = true;         // L_D = μ - ν against the same-bit minimum, not clamped
};
void set_apri_rules(const ApriRules& rules);
ApriRules apri_rules();

// Units
EngineOut run_engine(const Task& task, SearchTrace* trace = nullptr);
Result engine(const Task& task, SearchTrace* trace = nullptr);
LlrOut llr(const Result& result, int llr_scale);
QrOut qr(const Group& group, const JobCfg& cfg, int ill_cond);
void rotate(const QrOut& group, const Rx& rx, int nt, Cplx ybar[kMaxLayers], bool& saturated);

// Record packing by the package's bit layout
int task_bits();
int result_bits();
int llr_out_bits();
int group_bits();
int job_cfg_bits();
int qr_out_bits();
int rx_bits();
int park_bits();
int cls_intake_bits();
int cls_decision_bits();
int rerun_bits();
int apri_t_bits();
int apri_rec_bits();
int apri_scaled_bits();
int apri_cfg_bits();
Task unpack_task(const uint32_t* bits);
void pack_task(const Task& task, uint32_t* bits);
Result unpack_result(const uint32_t* bits);
void pack_result(const Result& result, uint32_t* bits);
void pack_llr_out(const LlrOut& out, uint32_t* bits);
Group unpack_group(const uint32_t* bits);
void pack_group(const Group& group, uint32_t* bits);
JobCfg unpack_job_cfg(const uint32_t* bits);
void pack_job_cfg(const JobCfg& cfg, uint32_t* bits);
QrOut unpack_qr_out(const uint32_t* bits);
void pack_qr_out(const QrOut& out, uint32_t* bits);
Rx unpack_rx(const uint32_t* bits);
void pack_rx(const Rx& rx, uint32_t* bits);
Park unpack_park(const uint32_t* bits);
void pack_park(const Park& park, uint32_t* bits);
ClsIntake unpack_cls_intake(const uint32_t* bits);
void pack_cls_intake(const ClsIntake& intake, uint32_t* bits);
ClsDecision unpack_cls_decision(const uint32_t* bits);
void pack_cls_decision(const ClsDecision& decision, uint32_t* bits);
Rerun unpack_rerun(const uint32_t* bits);
void pack_rerun(const Rerun& rerun, uint32_t* bits);

// A-priori records of iterative jobs. An apri_t lane is a signed value from
// -127 to 127 (sign and magnitude in the package); apri_scaled_t lanes are the
// metric values of Task::apri_llr.
struct ApriRec {
  int slot = 0;
  bool missing = false;
  int llr[kMaxLayers][kBitsMax] = {};
};
void pack_apri_t(const int llr[kMaxLayers][kBitsMax], uint32_t* bits);
void unpack_apri_t(const uint32_t* bits, int llr[kMaxLayers][kBitsMax]);
ApriRec unpack_apri_rec(const uint32_t* bits);
void pack_apri_rec(const ApriRec& rec, uint32_t* bits);
void pack_apri_scaled(const int llr[kMaxLayers][kBitsMax], uint32_t* bits);
void unpack_apri_scaled(const uint32_t* bits, int llr[kMaxLayers][kBitsMax]);
// Fields that the design chapter appends to task_t and result_t, as separate vectors:
// the task's iterative bit and apri_scaled_t, and the result's Δ of 17 bits per lane
// and missing flag per lane (lane 8k + q)
void pack_delta_wide(const Result& result, uint32_t* bits);
uint32_t missing_flags(const Result& result);

// Descriptor decode and field checks
JobCfg decode_descriptor(const uint32_t desc[16], bool interference = false);

// LLRs per RE of a job's LLR and a-priori packets: the bits of layers 0 to NS-1
int llrs_per_re(const JobCfg& cfg);

// Job level: descriptors and input beats in, LLR packets and status records out
struct StreamBeat {
  uint32_t data[4] = {};
  bool last = false;
  uint32_t user = 0;
};

struct OutBeat {
  uint32_t data[4] = {};
  uint32_t keep = 0;
  uint32_t user = 0;
  bool last = false;
};

// Health counters, one 32-bit word each from offset 0x100
constexpr int kHealthWords = 64;
constexpr int kHealthReWords = 12;  // the counters that REs, groups and PRB headers move
enum HealthCounter {
  kHealthS1CapHits = 0,
  kHealthS2CapHits = 1,
  kHealthPrunes = 2,
  kHealthCounterBeatMl = 3,
  kHealthLlrSaturations = 4,
  kHealthIllCondGroups = 5,
  kHealthNumericErasedRes = 6,
  kHealthSigma0Prbs = 7,
  kHealthSaturatedPrbs = 8,
  kHealthErasedRes = 9,
  kHealthDetectedRes = 10,
  kHealthNodeVisits = 11,
  kHealthJobsByCode = 12,
  kHealthVotes = 19,
  kHealthReruns = 27,
  kHealthResumes = 28,
  kHealthDroppedLevels = 29,
  kHealthStalePackets = 30,
  kHealthIterativeRes = 31,
  kHealthApriDroppedPackets = 32,
  kHealthApriClampedBytes = 33,
  kHealthNrMismatchJobs = 34
};

// What one RE adds, with its group and PRB header on the first RE of each;
// low and high differ where the specification leaves the count open
struct HealthRe {
  uint16_t low[kHealthReWords] = {};
  uint16_t high[kHealthReWords] = {};
  uint8_t votes[kNiMax][kNumMods] = {};
  uint8_t reruns = 0;
  uint8_t resumes = 0;
  uint8_t dropped_levels = 0;
};

// One classification group of an interference job and its decision
struct ClsGroupResult {
  int symbol = 0;     // from 0 within the job
  int first_prb = 0;  // from 0 within the job
  int prbs = 0;
  int size = 0;    // REs
  int window = 0;  // W = min(N, size)
  int voters = 0;
  int abstained = 0;
  int votes[kNiMax][kNumMods] = {};
  int decision[kNiMax] = {};
  int reruns = 0;
  int resumes = 0;
};

struct JobResult {
  bool done = false;
  int code = kOk;
  int code_mask = 0;  // every code that a legal cycle timing can give
  int seq = 0;
  uint32_t output_res = 0;
  uint32_t erased_res = 0;
  bool has_packet = false;
  std::vector<OutBeat> beats;
  uint32_t status[4] = {};
  std::vector<HealthRe> health;  // one per RE in RE order
  std::vector<ClsGroupResult> groups;  // interference jobs only, in stream order
  int stale_low = 0;  // stale packets dropped while the job looked for its own
  int stale_high = 0;
  // Iterative jobs and the a-priori stream
  bool iterative = false;
  bool aborted = false;
  int apri_llrs_per_re = 0;
  int apri_dropped_low = 0;  // packets dropped as stale or as belonging to no job
  int apri_dropped_high = 0;
  std::vector<int> apri_clamped;    // bytes of -128 per kept beat
  std::vector<ApriRec> apri_records;  // per RE in layer order, as the rotation takes them
  std::vector<ApriRec> apri_levels;   // per RE in level order, as the RE store holds them
};

// One RE as the health counters see it, filled in by the job-level model
struct HealthEvent {
  int nt = 0;
  const QrOut* group = nullptr;
  bool group_first = false;
  bool prb_first = false;
  bool header_taken = false;  // the PRB's first group carries its header
  bool header_open = false;   // counted or not, as the specification allows either
  uint32_t sigma2 = 0;
  bool sat_flag = false;
  const Rx* sample = nullptr;  // null when the RE's sample is missing
  bool erased = false;
  bool saturated = false;
  const Result* result = nullptr;  // null for an erased RE
  const LlrOut* llr = nullptr;
  const Park* park = nullptr;  // a voter's park record
  bool rerun = false;
  bool resume = false;
};

void health_note_re(JobResult& res, const HealthEvent& event);

// Counter sums of one completed job: REs 0 to res - 1, or the whole job with
// its completion code when res is negative
void health_of_job(const JobResult& res, int res_count, uint64_t low[kHealthWords],
                   uint64_t high[kHealthWords]);

// Input streams of the job level, in the order of JobModel::drain
enum Stream { kStreamChan = 0, kStreamRx = 1, kStreamApri = 2 };

class JobModel {
 public:
  void reset();
  void config(int ill_cond, int input_timeout);
  void set_interference(bool enable) { interference_ = enable; }
  void push_desc(const uint32_t desc[16]);
  // Job run again ahead of jobs that have not completed (a failed status write); false past them
  bool insert_desc(int index, const uint32_t desc[16]);
  void push_chan(const uint32_t data[4], bool last, uint32_t user);
  void push_rx(const uint32_t data[4], bool last, uint32_t user);
  // TKEEP is not checked by the block, so it is not taken
  void push_apri(const uint32_t data[4], bool last, uint32_t user);
  void input_timeout(int job);
  // One clock cycle at the stream ports, called after the beats taken in it are
  // pushed, with each stream's READY. A job that judges a held start beat ends
  // in that cycle, and the input time-out counts by the interface chapter's
  // rule with the drain allowance of each stream. Without counting the
  // time-out is held at 0, as while the block takes no input for a job.
  // Returns the job whose time-out expired in this cycle, or -1.
  int cycle(bool ready_chan, bool ready_rx, bool ready_apri, bool counting = true);
  // Drops every beat that the first `ran` jobs did not take, as the block does
  // after a failed status write, and takes back the completion of later jobs,
  // whose beats the block dropped; returns the jobs completed, or -1 when
  // fewer than `ran` had completed
  int discard_input(int ran);
  // CTRL.ABORT in this cycle, after its beats, with `job` the job taking input.
  // Each stream drains a packet of the job that has started to its TLAST and
  // leaves one that has not for a later job. A job that has no more than a
  // start beat a stream, which the block may hold before its input starts,
  // waits for abort_done, which tells whether it was in the table.
  void abort_input(int job);
  // The abort has ended: jobs up to `next` - 1 were in the table and are aborted,
  // those behind the running one without input. Returns 0, or -1 when no abort
  // is open or the running job took input but `next` leaves it out of the table.
  int abort_done(int next);
  int run();
  int jobs() const { return int(jobs_.size()); }
  const JobResult& result(int job) const { return jobs_.at(size_t(job)).result; }
  int apri_scale(int job) const { return jobs_.at(size_t(job)).cfg.apri_scale; }
  uint32_t drain(int stream) const { return drain_[stream]; }
  int timer() const { return timer_; }
  // The job taking input, as the cycles so far give it, or jobs() when none is left
  int running() const { return completed_; }

 private:
  struct Job {
    uint32_t desc[16] = {};
    JobCfg cfg;
    int ill_cond = 0x10;
    bool timed_out = false;
    size_t timeout_chan = 0;
    size_t timeout_rx = 0;
    size_t timeout_apri = 0;
    // ended by a held start beat on one stream, with the others cut where they stood
    bool cut = false;
    size_t cut_pos[3] = {};
    uint64_t cut_cycle = 0;
    // a-priori beats that a plain job judges, those of the cycles it ran in
    size_t apri_judged = std::numeric_limits<size_t>::max();
    bool own_started[2] = {};  // channel and samples
    bool aborted = false;
    bool abort_here = false;  // the abort came while this job was the running one
    size_t abort_at[3] = {};  // beats pushed on each stream up to the abort
    bool abort_started = false;  // its input had started with held start beats alone
    JobResult result;
  };
  struct Parse;
  struct ApriParse;
  bool parse_stream(const Job& job, bool is_chan, size_t start, Parse& out) const;
  bool parse_apri(const Job& job, size_t start, ApriParse& out) const;
  void finish_job(Job& job, const Parse& chan, const Parse& rx, const ApriParse& apri);
  int beat_seq(int stream, size_t pos) const;
  bool dropped_by_job_before(const Job& job, int stream, size_t pos) const;
  void settle(bool input_running);
  bool cut_on_held_beat(Job& job, bool was_running, bool input_running);
  bool took_before_abort(const Job& job) const;
  bool drains_in_abort(const Job& job) const;
  bool waits_for_abort(const Job& job) const;

  int ill_cond_ = 0x10;
  int input_timeout_ = 0x10000;
  bool interference_ = false;
  std::vector<Job> jobs_;
  std::vector<StreamBeat> chan_;
  std::vector<StreamBeat> rx_;
  std::vector<StreamBeat> apri_;
  std::vector<uint64_t> stamp_[3];  // cycle in which each beat was taken, 0 without cycles
  size_t chan_pos_ = 0;
  size_t rx_pos_ = 0;
  size_t apri_pos_ = 0;
  int completed_ = 0;
  bool abort_open_ = false;  // CTRL.ABORT seen, abort_done not yet
  int abort_job_ = -1;       // the job taking input when it came

  // Time-out and drain allowance, kept by cycle()
  uint64_t cycles_ = 0;
  bool quiet_ = false;  // a cycle without READY since the last job ended
  size_t seen_[3] = {};
  uint32_t drain_[3] = {};
  int timer_ = 0;
  int timer_job_ = -1;
};

}  // namespace dsd

#endif
