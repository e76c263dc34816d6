// Interference-mode tests of tb_top

localparam logic [AXIL_ADDR_W-1:0] REG_VOTES = 12'h14C;
localparam logic [AXIL_ADDR_W-1:0] REG_RERUNS = 12'h16C;
localparam logic [AXIL_ADDR_W-1:0] REG_RESUMES = 12'h170;
localparam logic [AXIL_ADDR_W-1:0] REG_DROPPED_LEVELS = 12'h174;
localparam int CAND_QPSK_16QAM = 4'b0011;

// Shape of an interference job: layers, modulations, window and budget
function automatic tb_job intf_job(int ns, int ni, int desired_mod, int cand0, int cand1,
                                   int prbs, int symbols, int group_prbs, int vote_n,
                                   int vbias = 6);
  tb_job job;
  job = new_job();
  job.ns = ns;
  job.ni = ni;
  job.nt = ns + ni;
  foreach (job.mod[l]) job.mod[l] = (l < ns) ? desired_mod : rng.range(0, 3);
  job.order = rng.range(0, 1);
  job.cand = (cand0 & 15) | ((ni > 1 ? cand1 : rng.range(0, 15)) << 4);
  job.prb_count = prbs;
  job.sym_count = symbols;
  job.prb_first = rng.range(0, 273 - prbs);
  job.sym_first = rng.range(0, 14 - symbols);
  job.group_prbs = group_prbs;
  job.vote_n = vote_n;
  job.vbias = vbias;
  for (int l = 0; l < ni; l++) job.b[l] = rng.range(0, 15);
  return job;
endfunction

function automatic int pick_from(int cand_set);
  int choice;
  do choice = rng.range(0, 3); while (((cand_set >> choice) & 1) == 0);
  return choice;
endfunction

// Classification group of every RE, numbered from 0 in stream order
function automatic void intf_groups(tb_job job, ref int group_of[]);
  int number;
  group_of = new[job.num_res()];
  number = -1;
  for (int re = 0; re < job.num_res(); re++) begin
    int prb;
    prb = (re / RES_PER_PRB) % job.prb_count;
    if (re % RES_PER_PRB == 0 && prb % job.group_prbs == 0) number++;
    group_of[re] = number;
  end
endfunction

// Interferer modulations drawn once per classification group
function automatic void intf_plan_groups(tb_job job);
  int group_of[];
  int mods[$];
  intf_groups(job, group_of);
  job.re_mod = new[job.num_res()];
  for (int re = 0; re < job.num_res(); re++) begin
    logic [7:0] word;
    if (group_of[re] == mods.size()) begin
      word = '0;
      for (int l = 0; l < job.ns; l++) word[2*l+:2] = 2'(job.mod[l]);
      for (int i = 0; i < job.ni; i++) word[2*(job.ns+i)+:2] = 2'(pick_from(job.cand >> (4 * i)));
      mods.push_back(int'(word));
    end
    job.re_mod[re] = 8'(mods[group_of[re]]);
  end
endfunction

// Channel with the desired layers at one amplitude and each interferer at
// its own offset in dB, SNR per receive antenna over all layers
function automatic void intf_fill(tb_job job, real snr_db, real offset0_db = 0.0,
                                  real offset1_db = 0.0, real amp = 1024.0);
  real col_amp[MAX_LAYERS];
  foreach (col_amp[l]) col_amp[l] = amp;
  if (job.ni > 0) col_amp[job.ns] = amp * (10.0 ** (offset0_db / 20.0));
  if (job.ni > 1) col_amp[job.ns+1] = amp * (10.0 ** (offset1_db / 20.0));
  job.generate_random(rng, snr_db, col_amp, 0.0);
endfunction

// Desired columns below the ill-conditioning limit erase their group; the
// interferer columns are dropped instead
function automatic void intf_mark_weak(tb_job job);
  for (int g = 0; g < job.num_prbs() * GROUPS_PER_PRB; g++) begin
    real limit;
    limit = real'(ill_cond) / 256.0 * real'(job.sigma2[g/GROUPS_PER_PRB]);
    for (int l = 0; l < job.ns; l++) begin
      real energy;
      energy = 0.0;
      for (int r = 0; r < job.nr; r++) begin
        real h_re;
        real h_im;
        h_re = real'($signed(job.h_row(g, r)[32*l+:16]));
        h_im = real'($signed(job.h_row(g, r)[32*l+16+:16]));
        energy += h_re * h_re + h_im * h_im;
      end
      if (energy < 0.95 * limit) begin
        for (int s = 0; s < GROUP_RES; s++) job.erase_missing[g*GROUP_RES+s] = 1;
      end
    end
  end
endfunction

function automatic string mod_name(int mod);
  case (mod)
    0: return "QPSK";
    1: return "16QAM";
    2: return "64QAM";
    default: return "256QAM";
  endcase
endfunction

function automatic void intf_report(tb_job job);
  int voters;
  int reruns;
  int resumes;
  if (!job.model_valid) return;
  voters = 0;
  reruns = 0;
  resumes = 0;
  foreach (job.model_groups[g]) begin
    voters += job.model_groups[g].voters;
    reruns += job.model_groups[g].reruns;
    resumes += job.model_groups[g].resumes;
  end
  $display("job %0d: NS %0d NI %0d CAND %h G %0d N %0d VBIAS %0d: %0d groups, %0d voters, %0d resumes, %0d re-runs, %0d dropped levels",
           job.seq, job.ns, job.ni, job.cand[7:0], job.group_prbs, job.vote_n, job.vbias,
           job.model_groups.size(), voters, resumes, reruns, job.model_dropped_levels);
endfunction

function automatic string group_text(tb_job job, int g);
  string text;
  text = $sformatf("group %0d (RE %0d, window %0d, %0d voters):", g, job.model_groups[g].first_re,
                   job.model_groups[g].size, job.model_groups[g].voters);
  for (int i = 0; i < job.ni; i++) begin
    text = {text, $sformatf(" i%0d votes", i)};
    for (int m = 0; m < 4; m++) begin
      if ((job.cand >> (4 * i + m)) & 1) begin
        text = {text, $sformatf(" %s=%0d", mod_name(m), job.model_groups[g].votes[i][m])};
      end
    end
    text = {text, $sformatf(" -> %s", mod_name(job.model_groups[g].decision[i]))};
  end
  return text;
endfunction

// Interference counters over AXI4-Lite against the sums of the model's runs
task automatic intf_check_counters(int first_job = 0);
  longint votes[NI_MAX][4];
  longint reruns;
  longint resumes;
  longint dropped;
  logic [31:0] data;
  votes = '{default: 0};
  reruns = 0;
  resumes = 0;
  dropped = 0;
  for (int j = first_job; j < jobs.size(); j++) begin
    if (jobs[j].ni == 0 || !jobs[j].model_valid || jobs[j].check_mode != CHECK_EXACT) continue;
    dropped += jobs[j].model_dropped_levels;
    foreach (jobs[j].model_groups[g]) begin
      reruns += jobs[j].model_groups[g].reruns;
      resumes += jobs[j].model_groups[g].resumes;
      for (int i = 0; i < NI_MAX; i++)
      for (int m = 0; m < 4; m++) votes[i][m] += jobs[j].model_groups[g].votes[i][m];
    end
  end
  for (int i = 0; i < NI_MAX; i++) begin
    for (int m = 0; m < 4; m++) begin
      reg_read(REG_VOTES + AXIL_ADDR_W'(4 * (4 * i + m)), data);
      if (longint'(data) != votes[i][m]) begin
        fail($sformatf("VOTES[%0d][%0d] reads %0d, model %0d", i, m, data, votes[i][m]));
      end
    end
  end
  reg_read(REG_RERUNS, data);
  if (longint'(data) != reruns) fail($sformatf("RERUNS reads %0d, model %0d", data, reruns));
  reg_read(REG_RESUMES, data);
  if (longint'(data) != resumes) fail($sformatf("RESUMES reads %0d, model %0d", data, resumes));
  reg_read(REG_DROPPED_LEVELS, data);
  if (longint'(data) != dropped) begin
    fail($sformatf("DROPPED_LEVELS reads %0d, model %0d", data, dropped));
  end
  $display("RESULT intf_counters reruns=%0d resumes=%0d dropped_levels=%0d", reruns, resumes,
           dropped);
endtask

// The job-level model on the same descriptor and packets must reject the
// same descriptors and give the groups and bytes that the testbench composed
// from the unit calls
function automatic void intf_cross_check(tb_job job);
  bit [DESC_W-1:0] desc;
  bit [127:0] record;
  int mask;
  int llr_index;
  int mismatches;
  int groups;
  dsd_model_pkg::dsd_model_reset();
  dsd_model_pkg::dsd_model_interference(1);
  dsd_model_pkg::dsd_model_config(ill_cond, input_timeout);
  desc = '0;
  foreach (job.desc_words[w]) desc[32*w+:32] = job.desc_words[w];
  dsd_model_pkg::dsd_model_push_desc(desc);
  foreach (job.chan_pkt[i]) begin
    dsd_model_pkg::dsd_model_push_chan(job.chan_pkt[i].data, job.chan_pkt[i].last,
                                       job.chan_pkt[i].user[CHAN_TUSER_W-1:0]);
  end
  foreach (job.rx_pkt[i]) begin
    dsd_model_pkg::dsd_model_push_rx(job.rx_pkt[i].data, job.rx_pkt[i].last, job.rx_pkt[i].user);
  end
  foreach (job.apri_pkt[i]) begin
    dsd_model_pkg::dsd_model_push_apri(job.apri_pkt[i].data, job.apri_pkt[i].last,
                                       job.apri_pkt[i].user);
  end
  void'(dsd_model_pkg::dsd_model_run());
  mask = dsd_model_pkg::dsd_model_job_status(0, record);
  if (mask != (1 << (job.reject ? STATUS_FIELD_ERROR : STATUS_OK))) begin
    fail($sformatf("job %0d: job-level model gives code mask %b, testbench rules reject %0d",
                   job.seq, mask[6:0], job.reject));
    return;
  end
  if (job.reject || !job.model_valid) return;

  // groups, windows, votes and decisions
  groups = dsd_model_pkg::dsd_model_cls_groups(0);
  if (groups != job.model_groups.size()) begin
    fail($sformatf("job %0d: %0d groups in the job-level model, %0d composed", job.seq, groups,
                   job.model_groups.size()));
    return;
  end
  for (int g = 0; g < groups; g++) begin
    int symbol;
    int first_prb;
    int window;
    int voters;
    bit [NI_MAX-1:0][1:0] decision;
    bit same;
    void'(dsd_model_pkg::dsd_model_cls_group(0, g, symbol, first_prb, window, voters, decision));
    same = (window == job.model_groups[g].size) && (voters == job.model_groups[g].voters) &&
        ((symbol * job.prb_count + first_prb) * RES_PER_PRB == job.model_groups[g].first_re);
    for (int i = 0; i < job.ni; i++) begin
      if (int'(decision[i]) != job.model_groups[g].decision[i]) same = 0;
      for (int m = 0; m < 4; m++) begin
        if (dsd_model_pkg::dsd_model_cls_votes(0, g, i, m) != job.model_groups[g].votes[i][m]) begin
          same = 0;
        end
      end
    end
    if (!same) begin
      fail($sformatf("job %0d %s differs in the job-level model (W %0d, %0d voters, d %0d %0d)",
                     job.seq, group_text(job, g), window, voters, decision[0], decision[1]));
    end
  end

  // bytes
  llr_index = 0;
  mismatches = 0;
  for (int b = 0; b < dsd_model_pkg::dsd_model_out_beats(0); b++) begin
    bit [AXIS_W-1:0] data;
    bit [AXIS_BYTES-1:0] keep;
    bit [AXIS_LLRS-1:0] user;
    bit last;
    dsd_model_pkg::dsd_model_out_beat(0, b, data, keep, user, last);
    for (int i = 0; i < AXIS_BYTES; i++) begin
      int re;
      if (!keep[i]) continue;
      re = llr_index / job.llrs_per_re();
      if (re >= job.num_res() || data[8*i+:8] != job.model_llr[llr_index] ||
          user[i] != job.model_erase[re]) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display("job %0d LLR %0d (RE %0d): job-level model %0d%s, composed %0d%s", job.seq,
                   llr_index, re, $signed(data[8*i+:8]), user[i] ? "e" : "",
                   $signed(job.model_llr[llr_index]), job.model_erase[re] ? "e" : "");
        end
      end
      llr_index++;
    end
  end
  if (llr_index != job.num_res() * job.llrs_per_re()) mismatches++;
  if (mismatches != 0) begin
    fail($sformatf("job %0d: job-level model and composed model differ on %0d LLRs", job.seq,
                   mismatches));
  end
endfunction

// Submit, run and check a list of jobs with the counters
task automatic intf_run(tb_job list[$], longint limit = 1_000_000);
  foreach (list[j]) begin
    submit(list[j]);
    intf_cross_check(list[j]);
    if (list[j].ni > 0 && list[j].reject) begin
      fail($sformatf("job %0d: legal interference descriptor rejected by the testbench rules",
                     list[j].seq));
    end
    intf_report(list[j]);
  end
  kick();
  run_until_done(limit);
  check_jobs();
  intf_check_counters();
endtask

// NS = NI = 2, 16-QAM desired, interferers from {QPSK, 16-QAM}, several G and N
class test_intf_basic;
  static task run();
    tb_job list[$];
    int shapes[6][2] = '{'{1, 16}, '{2, 16}, '{3, 8}, '{4, 64}, '{1, 1}, '{5, 24}};
    int decided[4];
    backpressure(15);
    configure();
    foreach (shapes[s]) begin
      tb_job job;
      job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, rng.range(4, 7), rng.range(1, 2),
                     shapes[s][0], shapes[s][1]);
      intf_plan_groups(job);
      intf_fill(job, 22.0 + 4.0 * rng.uniform());
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
    decided = '{default: 0};
    foreach (list[j]) begin
      foreach (list[j].model_groups[g]) begin
        for (int i = 0; i < 2; i++) decided[list[j].model_groups[g].decision[i]]++;
      end
    end
    $display("RESULT intf_basic decisions QPSK=%0d 16QAM=%0d", decided[0], decided[1]);
    if (decided[0] == 0 || decided[1] == 0) fail("the jobs never decided both candidates");
  endtask
endclass

// Window REs whose interferer modulation follows a plan: counts[i][m] REs of
// the window send modulation m on interferer i, the REs after the window the
// modulation named in after[i]
function automatic void intf_plan_window(tb_job job, int group, int counts[NI_MAX][4],
                                         int after[NI_MAX]);
  int group_of[];
  int position;
  intf_groups(job, group_of);
  if (job.re_mod.size() != job.num_res()) job.re_mod = new[job.num_res()];
  position = 0;
  for (int re = 0; re < job.num_res(); re++) begin
    logic [7:0] word;
    if (group_of[re] != group) continue;
    word = '0;
    for (int l = 0; l < job.ns; l++) word[2*l+:2] = 2'(job.mod[l]);
    for (int i = 0; i < job.ni; i++) begin
      int mod;
      int seen;
      mod = after[i];
      seen = 0;
      for (int m = 0; m < 4; m++) begin
        if (position >= seen && position < seen + counts[i][m]) mod = m;
        seen += counts[i][m];
      end
      word[2*(job.ns+i)+:2] = 2'(mod);
    end
    job.re_mod[re] = word;
    position++;
  end
endfunction

// Draw the channel and noise again until the model's votes of every group
// follow the plan, so that the votes are known from the stimulus alone
function automatic bit intf_votes_as_planned(tb_job job, int plan[$][NI_MAX][4], real snr_db);
  for (int attempt = 0; attempt < 20; attempt++) begin
    bit ok;
    intf_fill(job, snr_db);
    predict(job, ill_cond);
    ok = (job.model_groups.size() == plan.size());
    foreach (job.model_groups[g]) begin
      if (!ok) break;
      for (int i = 0; i < job.ni; i++)
      for (int m = 0; m < 4; m++) if (job.model_groups[g].votes[i][m] != plan[g][i][m]) ok = 0;
    end
    if (ok) return 1;
  end
  return 0;
endfunction

// Votes that tie at V_I + V_b = V_II, and the votes one either side of it
class test_intf_tie;
  static task run();
    tb_job job;
    tb_job three;
    tb_job list[$];
    int plan[$][NI_MAX][4];
    int counts[NI_MAX][4];
    int after[NI_MAX];
    logic [7:0] tie_llr[];
    int differ;
    backpressure(10);
    configure();

    // two candidates: ties on both interferers, one vote short, one vote over
    job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 4, 2, 2, 16);
    job.t1 = 60;
    job.b[2] = 4;
    job.b[3] = 4;
    job.re_mod = new[job.num_res()];
    plan.delete();
    counts = '{'{5, 11, 0, 0}, '{5, 11, 0, 0}};
    plan.push_back(counts);
    counts = '{'{4, 12, 0, 0}, '{5, 11, 0, 0}};
    plan.push_back(counts);
    counts = '{'{6, 10, 0, 0}, '{3, 13, 0, 0}};
    plan.push_back(counts);
    counts = '{'{5, 11, 0, 0}, '{0, 16, 0, 0}};
    plan.push_back(counts);
    foreach (plan[g]) begin
      after = '{1, 1};
      intf_plan_window(job, g, plan[g], after);
    end
    if (!intf_votes_as_planned(job, plan, 32.0)) begin
      fail("no draw gave the planned votes in the model");
      return;
    end
    foreach (job.model_groups[g]) $display("%s", group_text(job, g));
    if (job.model_groups[0].decision[0] != 0 || job.model_groups[0].decision[1] != 0 ||
        job.model_groups[1].decision[0] != 1 || job.model_groups[2].decision[1] != 1 ||
        job.model_groups[3].decision[0] != 0) begin
      fail("the model's decisions do not follow the vote rule at the tie");
    end

    // the tie decides QPSK: LLRs with 16-QAM forced must differ somewhere
    tie_llr = job.model_llr;
    predict_intf(job, ill_cond, 1, 1);
    differ = 0;
    foreach (tie_llr[i]) if (tie_llr[i] != job.model_llr[i]) differ++;
    $display("RESULT intf_tie llrs_that_tell_the_decisions_apart=%0d", differ);
    if (differ == 0) fail("the stimulus cannot tell the two decisions apart");
    job.build_packets();

    // three candidates: the example of the detection chapter and a tie on 64-QAM
    three = intf_job(2, 2, 1, CAND_QPSK_16QAM, 4'b0111, 4, 1, 2, 16);
    three.t1 = 60;
    three.b[2] = 4;
    three.b[3] = 4;
    three.re_mod = new[three.num_res()];
    plan.delete();
    counts = '{'{5, 11, 0, 0}, '{2, 9, 5, 0}};
    plan.push_back(counts);
    counts = '{'{8, 8, 0, 0}, '{3, 4, 9, 0}};
    plan.push_back(counts);
    foreach (plan[g]) begin
      after = '{0, 1};
      intf_plan_window(three, g, plan[g], after);
    end
    if (!intf_votes_as_planned(three, plan, 34.0)) begin
      fail("no draw gave the planned three-candidate votes in the model");
      return;
    end
    foreach (three.model_groups[g]) $display("%s", group_text(three, g));
    if (three.model_groups[0].decision[1] != 1 || three.model_groups[1].decision[1] != 0) begin
      fail("the model's three-candidate decisions do not follow the vote rule");
    end
    three.build_packets();

    // submit recomputes the model's LLRs with the decisions of the vote
    list.push_back(job);
    list.push_back(three);
    intf_run(list);
    foreach (job.model_llr[i]) begin
      if (job.model_llr[i] != tie_llr[i]) begin
        fail("the model's LLRs changed between two predictions of one job");
        break;
      end
    end
  endtask
endclass

// 256-QAM desired beside a QPSK interferer, candidates QPSK, 16-QAM and 64-QAM
class test_intf_256_qpsk;
  static task run();
    tb_job list[$];
    int qpsk_groups;
    int groups;
    backpressure(10);
    configure();
    for (int j = 0; j < 3; j++) begin
      tb_job job;
      if (j == 0) job = intf_job(1, 1, 3, 4'b0111, 0, 4, 1, 1, 12);
      else job = intf_job(2, 2, 3, 4'b0111, 4'b0111, 3, 1, j, 16);
      job.t1 = 40;
      job.tx_mod[job.ns] = 0;
      if (job.ni > 1) job.tx_mod[job.ns+1] = (j == 1) ? 0 : 2;
      if (j == 2) job.mod[1] = 1;
      intf_fill(job, 38.0);
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
    qpsk_groups = 0;
    groups = 0;
    foreach (list[j]) begin
      foreach (list[j].model_groups[g]) begin
        groups++;
        if (list[j].model_groups[g].decision[0] == 0) qpsk_groups++;
      end
    end
    $display("RESULT intf_256_qpsk groups=%0d decided_qpsk=%0d", groups, qpsk_groups);
    if (qpsk_groups == 0) fail("the QPSK interferer was never decided QPSK");
  endtask
endclass

// Interference 10 dB above the signal
class test_intf_strong;
  static task run();
    tb_job list[$];
    backpressure(15);
    configure();
    for (int j = 0; j < 4; j++) begin
      tb_job job;
      job = intf_job(2, 2, (j == 3) ? 2 : 1, CAND_QPSK_16QAM, (j == 2) ? 4'b0110 : CAND_QPSK_16QAM,
                     4, 1, 2, 16);
      intf_plan_groups(job);
      intf_fill(job, 30.0, 10.0, (j == 1) ? 0.0 : 10.0, 700.0);
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
  endtask
endclass

// R4-2: one interferer column zero and one tiny; the desired layers are
// detected, never erased
class test_intf_zero_tiny;
  static task run();
    tb_job list[$];
    real amps[4][MAX_LAYERS] = '{
        '{1024.0, 1024.0, 0.0, 2.0},
        '{1024.0, 1024.0, 1024.0, 0.0},
        '{1024.0, 1024.0, 1.0, 1024.0},
        '{4000.0, 700.0, 1.0, 0.0}
    };
    backpressure(10);
    configure();
    foreach (amps[j]) begin
      tb_job job;
      real col_amp[MAX_LAYERS];
      job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 3, 1, 1, 12);
      intf_plan_groups(job);
      col_amp = amps[j];
      job.generate_random(rng, 24.0, col_amp, 0.0);
      intf_mark_weak(job);
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
    foreach (list[j]) begin
      if (list[j].got_erased_res != 0) begin
        fail($sformatf("job %0d: %0d REs erased beside a dropped interferer", list[j].seq,
                       list[j].got_erased_res));
      end
      if (list[j].model_dropped_levels == 0) begin
        fail($sformatf("job %0d: the model dropped no interferer level", list[j].seq));
      end
    end
  endtask
endclass

// Two interferers with different candidate sets
class test_intf_two_sets;
  static task run();
    tb_job list[$];
    int sets[4][2] = '{'{4'b0011, 4'b1100}, '{4'b0101, 4'b0110}, '{4'b1111, 4'b0011},
                       '{4'b0110, 4'b1001}};
    backpressure(15);
    configure();
    foreach (sets[s]) begin
      tb_job job;
      job = intf_job(2, 2, (s % 2 == 0) ? 1 : 2, sets[s][0], sets[s][1], 4, 1, 2, 16);
      job.t1 = 40;
      intf_plan_groups(job);
      intf_fill(job, 34.0);
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
  endtask
endclass

// Windows with erasures, a group that ends inside its window, a window
// without votes
class test_intf_window;
  static task run();
    tb_job job;
    tb_job list[$];
    int empty_windows;
    int short_groups;
    backpressure(10);
    configure();

    // sigma^2 = 0 and a saturated PRB inside windows
    job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 6, 1, 2, 16);
    intf_plan_groups(job);
    intf_fill(job, 24.0);
    job.sigma2[0] = 0;
    job.sat[3] = 1;
    for (int s = 0; s < RES_PER_PRB; s++) begin
      job.erase_missing[s] = 1;
      job.erase_missing[3*RES_PER_PRB+s] = 1;
    end
    job.build_packets();
    list.push_back(job);

    // groups of 2, 2 and 1 PRBs with N = 16: the last group ends inside its
    // window; N = 64 takes whole groups
    job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 5, 2, 2, 16);
    intf_plan_groups(job);
    intf_fill(job, 24.0);
    job.build_packets();
    list.push_back(job);
    job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 3, 1, 2, 64);
    intf_plan_groups(job);
    intf_fill(job, 24.0);
    job.build_packets();
    list.push_back(job);

    // a window of one erased PRB decides the lowest candidate for the PRB after it
    job = intf_job(2, 2, 1, CAND_QPSK_16QAM, 4'b0110, 4, 1, 2, 12);
    job.tx_mod[2] = 1;
    job.tx_mod[3] = 2;
    intf_fill(job, 24.0);
    job.sigma2[0] = 0;
    job.sat[2] = 1;
    for (int s = 0; s < RES_PER_PRB; s++) begin
      job.erase_missing[s] = 1;
      job.erase_missing[2*RES_PER_PRB+s] = 1;
    end
    job.build_packets();
    list.push_back(job);

    // a window whose REs have no interferer left abstains too
    job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 2, 1, 1, 16);
    job.generate_random(rng, 24.0, '{1024.0, 1024.0, 0.0, 0.0}, 0.0);
    job.build_packets();
    list.push_back(job);

    intf_run(list);
    empty_windows = 0;
    short_groups = 0;
    foreach (list[j]) begin
      foreach (list[j].model_groups[g]) begin
        if (list[j].model_groups[g].voters == 0) empty_windows++;
        if (list[j].model_groups[g].size == list[j].model_groups[g].res) short_groups++;
        $display("job %0d %s", list[j].seq, group_text(list[j], g));
      end
    end
    $display("RESULT intf_window windows_without_votes=%0d groups_inside_window=%0d", empty_windows,
             short_groups);
    if (empty_windows < 2) fail("fewer than two windows without votes");
    if (short_groups == 0) fail("no group ended inside its window");
    if (list[3].model_groups[0].decision[0] != 0 || list[3].model_groups[0].decision[1] != 1) begin
      fail("a window without votes did not decide the lowest candidates");
    end
  endtask
endclass

// Voters that disagree with the decision re-run and reach the cap
class test_intf_rerun_cap;
  static task run();
    tb_job list[$];
    int at_cap;
    int reruns;
    backpressure(10);
    configure();
    for (int j = 0; j < 3; j++) begin
      tb_job job;
      int counts[NI_MAX][4];
      int after[NI_MAX];
      job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 4, 1, 2, 16);
      case (j)
        0: begin
          // the smallest budget: 4 visits extended, 4 for the re-run
          job.t1 = 5;
          job.b[2] = 1;
          job.b[3] = 1;
        end
        1: begin
          job.t1 = 20;
          job.b[2] = 4;
          job.b[3] = 4;
          job.lmax = 200 * 64;
        end
        default: begin
          job.t1 = 255;
          job.b[2] = 8;
          job.b[3] = 8;
          job.lmax = 1000 * 64;
        end
      endcase
      counts = '{'{4, 12, 0, 0}, '{12, 4, 0, 0}};
      after = '{1, 0};
      for (int g = 0; g < 2; g++) intf_plan_window(job, g, counts, after);
      intf_fill(job, (j == 0) ? 28.0 : 9.0);
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
    at_cap = 0;
    reruns = 0;
    foreach (list[j]) begin
      foreach (list[j].model_rerun[re]) begin
        if (!list[j].model_rerun[re]) continue;
        reruns++;
        if (list[j].model_visits[re] == list[j].t1 + list[j].t2()) at_cap++;
      end
    end
    $display("RESULT intf_rerun_cap reruns=%0d at_cap=%0d", reruns, at_cap);
    if (reruns == 0) fail("no voter re-ran");
    if (at_cap == 0) fail("no re-run reached the cap");
  endtask
endclass

// Parked and held REs as the model predicts them when the REs before tag
// end_re have been admitted and the block is quiet. A group whose whole window
// was admitted has decided, so only the voters of a cut window stay parked,
// and REs after a window wait in the store only while their group has not
// decided.
function automatic void intf_predict_waiting(tb_job job, int end_re, output int parked,
                                             output int held);
  parked = 0;
  held = 0;
  foreach (job.model_groups[g]) begin
    int first;
    int window_end;
    first = job.model_groups[g].first_re;
    window_end = first + job.model_groups[g].size;
    if (window_end <= end_re) continue;
    for (int re = first; re < end_re && re < first + job.model_groups[g].res; re++) begin
      if (re < window_end) parked += int'(job.model_resume[re] || job.model_rerun[re]);
      else held += int'(!job.model_erase[re]);
    end
  end
endfunction

// Abort with every reorder entry in use and voters parked, once the block is
// quiet, then a clean job. Groups are 4 PRBs with N = 44, and PRBs 10 and 11
// have sigma^2 = 0, so the full reorder buffer cuts the window of group 2
// (REs 96 to 139) among abstaining REs wherever the packer's share of the
// released REs ends, up to 11 REs.
class test_intf_abort_full;
  static task run();
    localparam int PACKER_SHARE_MAX = 11;
    tb_job job;
    tb_job clean;
    longint start;
    int full_run;
    int quiet_run;
    int parked_before;
    int held_before;
    int parked_at_abort;
    int held_at_abort;
    int parked_expected;
    int held_expected;
    int packer_share;
    // The test reads inner signals, which a netlist does not have
`ifdef DSD_NETLIST
    fail("intf_abort_full reads inner signals of the block, which a netlist does not have");
`else
    backpressure(5);
    configure();
    job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 16, 1, 4, 44);
    job.t1 = 40;
    job.b[2] = 4;
    job.b[3] = 4;
    intf_plan_groups(job);
    intf_fill(job, 20.0);
    for (int prb = 10; prb <= 11; prb++) begin
      job.sigma2[prb] = 0;
      for (int s = 0; s < RES_PER_PRB; s++) job.erase_missing[prb*RES_PER_PRB+s] = 1;
    end
    job.build_packets();
    job.check_mode = CHECK_ABORT;
    job.exp_code = STATUS_ABORTED;
    submit(job);
    intf_cross_check(job);
    u_sink.hold = 1;
    kick();

    // full reorder buffer, then no task, result or park record for 4000 cycles
    start = cycle;
    full_run = 0;
    while (full_run < 2 && cycle - start < 200_000) begin
      @(posedge clk);
      full_run = dut.rob_rot_alloc_ready ? 0 : full_run + 1;
    end
    if (full_run < 2) fail("reorder buffer never filled");
    quiet_run = 0;
    while (quiet_run < 4000 && cycle - start < 400_000) begin
      @(posedge clk);
      if ((dut.disp_eng_valid & dut.eng_disp_ready) != '0 ||
          (dut.eng_llr_valid & dut.llr_eng_ready) != '0 ||
          (dut.eng_cls_park_valid & dut.cls_eng_park_ready) != '0 || dut.cls_disp_rerun_valid) begin
        quiet_run = 0;
      end else begin
        quiet_run++;
      end
    end
    if (quiet_run < 4000) fail("the block never became quiet with the sink held");
    if (dut.rob_rot_alloc_ready) fail("reorder buffer no longer full before the abort");
    parked_before = dut.u_classifier.u_dsd_classifier_checker.parked_count;
    held_before = dut.u_dispatch.u_dsd_dispatch_checker.held_count;

    reg_write(REG_CTRL, 32'h3);
    wait_cycles(300);
    u_sink.hold = 0;
    begin
      bit seen;
      wait_irq(IRQ_ABORT_DONE, 200_000, seen);
      if (!seen) fail("ABORT_DONE never set");
    end
    reg_expect(REG_CTRL, 32'h3, 32'h0, "after abort");
    parked_at_abort = dut.u_classifier.u_dsd_classifier_checker.parked_at_flush;
    held_at_abort = dut.u_dispatch.u_dsd_dispatch_checker.held_at_flush;

    clean = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 2, 1, 1, 16);
    intf_plan_groups(clean);
    intf_fill(clean, 24.0);
    clean.build_packets();
    submit(clean);
    intf_cross_check(clean);
    reg_write(REG_CTRL, 32'h1);
    kick();
    run_until_done();
    check_jobs();

    // The packet holds the REs released before the abort and then the 128
    // that the abort erased, so its length gives the admitted REs
    packer_share = job.got_output_res - ROB_DEPTH;
    if (!job.got_status || packer_share < 0 || packer_share > PACKER_SHARE_MAX) begin
      fail($sformatf("aborted packet holds %0d REs, expected %0d to %0d", job.got_output_res,
                     ROB_DEPTH, ROB_DEPTH + PACKER_SHARE_MAX));
    end
    intf_predict_waiting(job, job.got_output_res, parked_expected, held_expected);
    $display("RESULT intf_abort_full admitted=%0d parked=%0d held=%0d expected_parked=%0d expected_held=%0d",
             job.got_output_res, parked_at_abort, held_at_abort, parked_expected, held_expected);
    if (parked_expected == 0) fail("the stimulus leaves no voter parked");
    if (parked_at_abort != parked_expected || parked_before != parked_expected) begin
      fail($sformatf("%0d REs parked at the abort (%0d while quiet), model %0d", parked_at_abort,
                     parked_before, parked_expected));
    end
    if (held_at_abort != held_expected || held_before != held_expected) begin
      fail($sformatf("%0d REs held at the abort (%0d while quiet), model %0d", held_at_abort,
                     held_before, held_expected));
    end
`endif
  endtask
endclass

// Reset with interference jobs in flight, then an interference job and a
// plain one from the first cycle after it
class test_intf_reset;
  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    tb_job job_d;
    logic [31:0] data;
    backpressure(10);
    configure();
    job_a = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 8, 1, 1, 16);
    intf_plan_groups(job_a);
    intf_fill(job_a, 20.0);
    job_a.build_packets();
    job_b = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 4, 1, 2, 16);
    intf_plan_groups(job_b);
    intf_fill(job_b, 20.0);
    job_b.build_packets();
    submit(job_a);
    submit(job_b);
    kick();
    wait_beats(20, 200_000);
    rst_n <= 0;
    wait_cycles(7);
    foreach (jobs[j]) jobs[j].checked = 1;
    u_sink.beats.delete();
    sink_consumed = 0;
    open_packet = null;
    u_mem.write_log.delete();
    status_consumed = 0;
    tail = 0;

    job_c = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 3, 1, 1, 16);
    intf_plan_groups(job_c);
    intf_fill(job_c, 24.0);
    job_c.build_packets();
    job_d = plain_job(4, 1, 2, 1, 25.0);
    @(negedge clk);
    rst_n <= 1;
    #1;
    foreach (job_c.chan_pkt[i]) u_chan.push(job_c.chan_pkt[i]);
    foreach (job_c.rx_pkt[i]) u_rx.push(job_c.rx_pkt[i]);
    u_axil.read(REG_ID, data);
    if (data != DSD_ID_VALUE) fail($sformatf("ID after reset reads %h", data));
    for (int m = 0; m < 4; m++) begin
      reg_expect(REG_VOTES + AXIL_ADDR_W'(4 * m), 32'hFFFF_FFFF, 32'h0, "VOTES after reset");
    end
    configure();
    submit(job_c, 0);
    intf_cross_check(job_c);
    submit(job_d);
    kick();
    run_until_done();
    check_jobs(2);
    intf_check_counters(2);
  endtask
endclass

// Every descriptor check of interference mode between good jobs
class test_intf_fields;
  static task run();
    int bad_cases = 16;
    backpressure(10);
    configure();
    for (int j = 0; j < bad_cases; j++) begin
      tb_job job;
      job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 1, 1, 1, 16);
      job.b[0] = 4;
      job.b[1] = 4;
      case (j)
        0: begin
          job.ns = 1;
          job.ni = 3;
        end
        1: job.ns = 1;
        2: begin
          job.nt = 2;
          job.ns = 0;
        end
        3: job.cand = 8'h30;
        4: job.cand = 8'h34;
        5: job.cand = 8'h83;
        6: job.vote_n = 0;
        7: job.vote_n = 65;
        8: job.group_prbs = 0;
        9: job.group_prbs = 274;
        10: begin
          job.t1 = 4;
          job.b[2] = 1;
          job.b[3] = 1;
        end
        11: begin
          job.t1 = 3;
          job.b[2] = 8;
          job.b[3] = 8;
        end
        12: job.b[2] = 0;
        13: job.b[3] = 9;
        14: begin
          job.nt = 2;
          job.ns = 1;
          job.ni = 1;
          job.t1 = 2;
          job.b[1] = 1;
        end
        default: begin
          job.ns = 3;
          job.ni = 2;
        end
      endcase
      job.generate_random(rng, 25.0, '{1024.0, 1024.0, 1024.0, 1024.0}, 0.0);
      job.build_packets();
      submit(job);
      intf_cross_check(job);
      if (!job.reject) fail($sformatf("interference field case %0d not rejected by the testbench rules", j));

      // legal corners between them
      if (j % 3 == 2) begin
        tb_job good;
        good = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 2, 1, 1, 16);
        case (j / 3)
          0: begin
            // unchecked fields: interferer b, MOD and ORDER; VBIAS 255
            good.b[0] = 0;
            good.b[1] = 15;
            good.mod[2] = 3;
            good.mod[3] = 0;
            good.vbias = 255;
          end
          1: begin
            // the smallest budget, cap = 2 NT
            good.t1 = 5;
            good.b[2] = 1;
            good.b[3] = 1;
          end
          2: begin
            good.cand = 8'hF7;
            good.vote_n = 1;
            good.group_prbs = 273;
          end
          3: begin
            // T1 = NT with T2 = NT; CAND of interferer 1 unused at NI = 1
            good = intf_job(1, 1, 2, CAND_QPSK_16QAM, 0, 2, 1, 1, 64);
            good.t1 = 2;
            good.b[1] = 2;
            good.cand = 8'h03;
          end
          default: begin
            good.vote_n = 64;
            good.vbias = 0;
          end
        endcase
        intf_plan_groups(good);
        intf_fill(good, 24.0);
        good.build_packets();
        submit(good);
        intf_cross_check(good);
        if (good.reject) fail($sformatf("legal interference corner %0d rejected by the testbench rules", j / 3));
        kick();
        run_until_done();
      end
    end
    begin
      tb_job last;
      last = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 2, 1, 2, 16);
      intf_plan_groups(last);
      intf_fill(last, 24.0);
      last.build_packets();
      submit(last);
      intf_cross_check(last);
    end
    kick();
    run_until_done();
    check_jobs();
    intf_check_counters();
    reg_expect(REG_STATUS, 32'hF3, 32'h0, "STATUS after the last good job");
    if (u_chan.pending() != 0 || u_rx.pending() != 0) fail("input packets not drained");
  endtask
endclass

// Classifier target: the model's decisions against the floating-point rule.
// A line of cls.hex per group holds the floating-point decisions in [1:0]
// and [3:2], the modulations sent in [5:4] and [7:6], the voters in [15:8]
// and V_i(m) in [16+6(4i+m)+:6].
logic [63:0] case_cls[MAX_PRBS*SYMBOLS_PER_SLOT];

// With measured_only set (eight receive antennas) the agreement is reported
// without a limit, because the requirements give none there
class test_target_classifier;
  static task run(bit measured_only);
    string dir;
    tb_job job;
    int groups;
    int match;
    int sent_match;
    int vote_match;
    int float_sent_match;
    real rate;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("+case=DIR missing");
      return;
    end
    job = load_case(dir, 0);
    $readmemh({dir, "/cls.hex"}, case_cls);
    backpressure(5);
    configure();
    submit(job);
    intf_cross_check(job);
    intf_report(job);
    kick();
    run_until_done(8_000_000);
    check_jobs();
    intf_check_counters();

    groups = job.model_groups.size();
    match = 0;
    sent_match = 0;
    float_sent_match = 0;
    vote_match = 0;
    for (int g = 0; g < groups; g++) begin
      logic [63:0] line;
      bit same;
      bit same_votes;
      line = case_cls[g];
      if ($isunknown(line)) begin
        fail($sformatf("cls.hex has no line for group %0d", g));
        break;
      end
      if (int'(line[15:8]) != job.model_groups[g].voters) begin
        $display("group %0d: %0d voters in the model, %0d in the case", g,
                 job.model_groups[g].voters, line[15:8]);
      end
      same = 1;
      same_votes = 1;
      for (int i = 0; i < job.ni; i++) begin
        if (job.model_groups[g].decision[i] != int'(line[2*i+:2])) same = 0;
        if (job.model_groups[g].decision[i] == int'(line[4+2*i+:2])) sent_match++;
        if (line[2*i+:2] == line[4+2*i+:2]) float_sent_match++;
        for (int m = 0; m < 4; m++) begin
          if (job.model_groups[g].votes[i][m] != int'(line[16+6*(4*i+m)+:6])) same_votes = 0;
        end
      end
      match += same;
      vote_match += same_votes;
      if (!same && g < 400) begin
        $display("%s, floating point %s %s", group_text(job, g), mod_name(int'(line[1:0])),
                 mod_name(int'(line[3:2])));
      end
    end
    if (!$isunknown(case_cls[groups])) fail("cls.hex holds more groups than the job");
    rate = (groups > 0) ? real'(match) / real'(groups) : 0.0;
    $display("RESULT classifier_votes_equal=%0d of %0d groups", vote_match, groups);
    $display("RESULT classifier_decisions_sent model=%0d float=%0d of %0d", sent_match,
             float_sent_match, groups * job.ni);
    if (measured_only) begin
      $display("RESULT classifier_match=%0.4f groups=%0d matched=%0d nr=%0d", rate, groups, match,
               job.nr);
    end else begin
      $display("RESULT classifier_match=%0.4f groups=%0d matched=%0d limit=0.99", rate, groups, match);
    end
    if (groups == 0) fail("no classification group");
    if (!measured_only && rate < 0.99) fail($sformatf("classifier matches the floating-point rule on %0.4f of groups",
                                    rate));
  endtask
endclass

// One 273-PRB symbol in interference mode; no figure is promised
class test_target_intf_symbol;
  static task run();
    string  dir;
    tb_job  job;
    longint symbol_cycles;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("+case=DIR missing");
      return;
    end
    job = load_case(dir, 0);
    backpressure(0);
    configure();
    submit(job);
    intf_cross_check(job);
    intf_report(job);
    kick();
    run_until_done(2_000_000);
    if (status_write_cycles.size() == 0) begin
      fail("no status write");
      return;
    end
    symbol_cycles = status_write_cycles[status_write_cycles.size()-1] - tail_write_cycle;
    check_jobs();
    intf_check_counters();
    $display("RESULT intf_symbol_cycles=%0d res=%0d cap=%0d", symbol_cycles, job.num_res(),
             job.t1 + job.t2());
  endtask
endclass
