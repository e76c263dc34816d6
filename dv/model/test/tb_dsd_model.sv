// Calls every DPI-C entry of the reference model on hand-worked cases
// Checked fields are narrower than the 64-bit compare and widen on purpose
/* verilator lint_off WIDTHEXPAND */
module tb_dsd_model;
  import dsd_pkg::*;
  import dsd_model_pkg::*;

  int errors = 0;

  task automatic expect_equal(input longint got, input longint want, input string what);
    if (got != want) begin
      $error("%s: got %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  // One QPSK level, centre (0.5, -0.25), unit weight
  task automatic check_engine_and_llr();
    task_t task_in;
    result_t result;
    llr_out_t llr_out;

    task_in = '0;
    task_in.tag = '{gen: 1'b1, index: 7'd42};
    task_in.slot = 1'b1;
    task_in.nt = 3'd1;
    task_in.level_mod[0] = MOD_QPSK;
    task_in.ybar[0].re = 16'sd512;
    task_in.ybar[0].im = -16'sd256;
    task_in.weight[0] = 16'd128;
    task_in.factor[0] = 16'd2048;
    task_in.t1 = 8'd1;
    task_in.b[0] = 4'd2;
    task_in.cap = 9'd3;
    task_in.lmax = 16'd640;
    dsd_model_engine(task_in, result);

    expect_equal(result.tag, {1'b1, 7'd42}, "result tag");
    expect_equal(result.slot, 1, "result slot");
    expect_equal(result.nt, 1, "result nt");
    expect_equal(result.label[0], 2, "stage-1 label");
    expect_equal(result.delta[0][0], 128, "delta of b0");
    expect_equal(result.delta[0][1], 64, "delta of b1");
    expect_equal(result.delta[0][2], 0, "delta beyond QPSK");
    expect_equal(result.visits, 3, "visits");
    expect_equal(result.s1_cap_hit, 0, "s1_cap_hit");
    expect_equal(result.s2_cap_hit, 0, "s2_cap_hit");
    expect_equal(result.prunes, 0, "prunes");

    dsd_model_llr(result, 8'h10, llr_out);
    expect_equal(llr_out.tag, {1'b1, 7'd42}, "LLR tag");
    expect_equal(llr_out.erase, 0, "LLR erase");
    expect_equal($signed(llr_out.llr[0][0]), 2, "LLR of b0");
    expect_equal($signed(llr_out.llr[0][1]), -1, "LLR of b1");

    task_in.cap = 9'd2;
    dsd_model_engine(task_in, result);
    expect_equal(result.delta[0][0], 640, "delta of b0 at the cap");
    expect_equal(result.s2_cap_hit, 1, "s2_cap_hit at the cap");
  endtask

  // Two QPSK levels where only R̄_01 = 2 moves the leaf's centre onto (-1, +1)
  task automatic check_engine_triangle();
    task_t   task_in;
    result_t result;

    task_in = '0;
    task_in.nt = 3'd2;
    task_in.level_mod = {MOD_QPSK, MOD_QPSK, MOD_QPSK, MOD_QPSK};
    task_in.ybar[1] = '{im: 16'sd1024, re: 16'sd1024};
    task_in.ybar[0] = '{im: 16'sd3072, re: 16'sd1024};
    task_in.rbar[rbar_index(0, 1)] = '{im: 16'sd0, re: 16'sd2048};
    task_in.weight[0] = 16'd128;
    task_in.weight[1] = 16'd128;
    task_in.factor[0] = 16'd2048;
    task_in.factor[1] = 16'd2048;
    task_in.t1 = 8'd20;
    task_in.b[0] = 4'd2;
    task_in.b[1] = 4'd2;
    task_in.cap = 9'd26;
    task_in.lmax = 16'd640;
    dsd_model_engine(task_in, result);
    expect_equal(result.label[1], 0, "root label");
    expect_equal(result.label[0], 1, "leaf label through R-bar");
    expect_equal(result.nt, 2, "two-level nt");
  endtask

  // One 16-QAM level at c = (1.9, 1), w = 0.5: the inner point is nearer, but with the
  // energy term and the shifted centre c' = 1.25c the outer point (3, 1) wins
  task automatic check_engine_energy();
    task_t   task_in;
    result_t result;

    task_in = '0;
    task_in.nt = 3'd1;
    task_in.level_mod[0] = MOD_16QAM;
    task_in.ybar[0] = '{im: 16'sd1024, re: 16'sd1946};
    task_in.weight[0] = 16'd64;
    task_in.factor[0] = 16'd2560;
    task_in.t1 = 8'd20;
    task_in.b[0] = 4'd4;
    task_in.cap = 9'd24;
    task_in.lmax = 16'd1280;
    dsd_model_engine(task_in, result);
    // (3, 1) is b0 b1 b2 b3 = 0 0 1 0
    expect_equal(result.label[0], 4, "outer 16-QAM point");

    // Without the factor the order is taken around (0, 0), so the first leaf is (1, 1)
    task_in.factor[0] = 16'd0;
    task_in.t1 = 8'd1;
    task_in.cap = 9'd5;
    dsd_model_engine(task_in, result);
    expect_equal(result.label[0], 0, "first child around a zero shifted centre");
  endtask

  // An interferer over {QPSK, 16-QAM} on the root at c = (1.30, -0.40) above a QPSK level
  // centred on (+1, +1): the extended run parks a 16-QAM vote after two visits (the root's
  // look-ahead, 155 against the radius 116, fails without a visit), and the resume takes two
  // more and one counter path
  task automatic check_interference();
    task_t task_in;
    result_t result;
    park_t park;
    bit [3:0][VOTE_W-1:0] votes;

    task_in = '0;
    task_in.tag = '{gen: 1'b0, index: 7'd9};
    task_in.nt = 3'd2;
    task_in.ns = 3'd1;
    task_in.level_mod = {MOD_QPSK, MOD_QPSK, MOD_16QAM, MOD_QPSK};
    task_in.alphabet[0] = 4'b0001;
    task_in.alphabet[1] = 4'b0011;
    task_in.level_interferer[1] = 1'b1;
    task_in.ybar[1] = '{im: -16'sd410, re: 16'sd1331};
    task_in.ybar[0] = '{im: 16'sd1024, re: 16'sd1024};
    task_in.weight[0] = 16'd128;
    task_in.weight[1] = 16'd64;
    task_in.factor[0] = 16'd2048;
    task_in.factor[1] = 16'd2560;
    task_in.t1 = 8'd20;
    task_in.b[1] = 4'd1;
    task_in.cap = 9'd21;
    task_in.lmax = 16'd640;
    task_in.run = RUN_EXTENDED;
    task_in.s1_limit = 8'(dsd_model_s1_limit(1, 20, 21, 2, 1, 0));
    task_in.cls_group = 4'd5;
    expect_equal(task_in.s1_limit, 19, "extended S1");
    expect_equal(dsd_model_engine_run(task_in, result, park), 1, "extended run parks");
    expect_equal(park.tag, {1'b0, 7'd9}, "park tag");
    expect_equal(park.cls_group, 5, "park group");
    expect_equal(park.vote[0].valid, 1, "vote of interferer 0");
    expect_equal(park.vote[0].modulation, MOD_16QAM, "16-QAM vote");
    expect_equal(park.vote[1].valid, 0, "no second interferer");
    expect_equal(park.path[1].re, 2, "parked I index");
    expect_equal(park.path[1].im, 1, "parked Q index");
    expect_equal(park.visits, 2, "parked visits");
    expect_equal(park.s1_cap_hit, 0, "parked cap flag");

    task_in.run = RUN_RESUME;
    task_in.alphabet[1] = 4'b0010;
    task_in.path = park.path;
    task_in.visits_start = park.visits;
    task_in.resume_s1_cap_hit = park.s1_cap_hit;
    expect_equal(dsd_model_engine_run(task_in, result, park), 0, "resume returns a result");
    expect_equal(result.visits, 5, "resume visits");
    expect_equal(result.ns, 1, "result ns");
    expect_equal(result.label[0], 0, "desired label");
    expect_equal(result.label[1], 0, "interferer label");
    expect_equal(result.delta[1][0], 0, "interferer delta");

    votes = '0;
    votes[0] = 7'd2;
    votes[1] = 7'd9;
    votes[2] = 7'd5;
    expect_equal(dsd_model_decide(4'b0111, votes, 8'd6), MOD_16QAM, "three-candidate decision");
    votes = '0;
    votes[0] = 7'd5;
    votes[1] = 7'd11;
    expect_equal(dsd_model_decide(4'b0011, votes, 8'd6), MOD_QPSK, "tie decides the lower order");
    expect_equal(dsd_model_s1_limit(3, 20, 32, 4, 2, 20), 9, "re-run S1");
  endtask

  // Filter of level k picks antenna k at 2^k with a shift of k
  task automatic check_rotate();
    qr_out_t group;
    rx_t rx;
    cplx16_t [MAX_LAYERS-1:0] ybar;
    bit saturated;

    group = '0;
    rx = '0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      group.filt[k][k].re = 16'(1 << k);
      group.filt_exp[k] = 6'(k);
      rx.y[k].re = 16'sd101;
      rx.y[k].im = -16'sd7;
    end
    group.filt[1][0].im = 16'sd2;
    dsd_model_rotate(group, rx, 3'd4, ybar, saturated);
    expect_equal(ybar[0].re, 101, "ybar[0] re");
    expect_equal(ybar[0].im, -7, "ybar[0] im");
    // (2 * (101 - 7j) + 2j * (101 - 7j) + 1) >> 1 = (216 + 188j + 1) >> 1
    expect_equal(ybar[1].re, 108, "ybar[1] re");
    expect_equal(ybar[1].im, 94, "ybar[1] im");
    expect_equal(saturated, 0, "no saturation");

    group.filt[3][3].re = 16'sh7fff;
    group.filt_exp[3]   = 6'd0;
    dsd_model_rotate(group, rx, 3'd3, ybar, saturated);
    expect_equal(ybar[3].re, 32767, "ybar[3] saturates");
    expect_equal(saturated, 0, "level 3 unused at NT = 3");
    dsd_model_rotate(group, rx, 3'd4, ybar, saturated);
    expect_equal(saturated, 1, "level 3 saturates at NT = 4");
  endtask

  // One QPSK layer, h = 1000, sigma^2 = 1000
  task automatic check_qr();
    group_t group;
    job_cfg_t cfg;
    qr_out_t qr_out;
    rx_t rx;
    cplx16_t [MAX_LAYERS-1:0] ybar;
    bit saturated;

    group = '0;
    group.slot = 1'b1;
    group.prb = 9'd17;
    group.sigma2 = 32'd1000;
    group.h[0][0].re = 16'sd1000;
    cfg = '0;
    cfg.nt = 3'd1;
    cfg.ns = 3'd1;
    dsd_model_qr(group, cfg, ILL_COND_RESET, qr_out);
    expect_equal(qr_out.slot, 1, "QR slot");
    expect_equal(qr_out.prb, 17, "QR prb");
    expect_equal(qr_out.erase, 0, "QR erase");
    expect_equal(qr_out.weight[0], 64057, "QR weight");
    expect_equal(qr_out.filt[0][0].re, 11851, "QR filter");
    expect_equal(qr_out.filt_exp[0], 13, "QR filter shift");
    // 2048 d / (d - v̂) with d = 1024986258 and v̂ = 1024000, rounded
    expect_equal(qr_out.factor[0], 2050, "QR level factor");
    expect_equal(qr_out.factor[1], 0, "QR level factor of an unused level");

    rx = '0;
    rx.y[0].re = 16'sd707;
    dsd_model_rotate(qr_out, rx, 3'd1, ybar, saturated);
    expect_equal(ybar[0].re, 1023, "rotated sample");
    expect_equal(saturated, 0, "rotated sample saturation");

    group.erase[ERASE_SATURATED] = 1'b1;
    dsd_model_qr(group, cfg, ILL_COND_RESET, qr_out);
    expect_equal(qr_out.erase, 1 << ERASE_SATURATED, "QR keeps input erase bits");
    expect_equal(qr_out.weight[0], 0, "QR of an erased group");

    // The same channel on antenna 6 of an NR = 8 group gives the same numbers
    group = '0;
    group.nr8 = 1'b1;
    group.sigma2 = 32'd1000;
    group.h[6][0].re = 16'sd1000;
    dsd_model_qr(group, cfg, ILL_COND_RESET, qr_out);
    expect_equal(qr_out.nr8, 1, "QR copies nr8");
    expect_equal(qr_out.weight[0], 64057, "QR weight at NR = 8");
    expect_equal(qr_out.filt[0][6].re, 11851, "QR filter at NR = 8");
    expect_equal(qr_out.filt[0][0].re, 0, "QR filter of a zero antenna at NR = 8");
    rx = '0;
    rx.nr8 = 1'b1;
    rx.y[6].re = 16'sd707;
    dsd_model_rotate(qr_out, rx, 3'd1, ybar, saturated);
    expect_equal(ybar[0].re, 1023, "rotated sample at NR = 8");

    // At NR = 4 rows and antennas 4 to 7 are ignored
    group.nr8 = 1'b0;
    group.h[0][0].re = 16'sd1000;
    group.h[6][0].re = 16'sd5000;
    dsd_model_qr(group, cfg, ILL_COND_RESET, qr_out);
    expect_equal(qr_out.weight[0], 64057, "QR weight with rows 4 to 7 set at NR = 4");
    expect_equal(qr_out.filt[0][6].re, 0, "QR filter column 6 at NR = 4");
    rx.y[0].re = 16'sd707;
    rx.y[6].re = 16'sd9999;
    dsd_model_rotate(qr_out, rx, 3'd1, ybar, saturated);
    expect_equal(ybar[0].re, 1023, "rotated sample with antenna 6 set at NR = 4");
  endtask

  // Two one-PRB QPSK jobs through the job-level model, the second with zero noise
  task automatic check_jobs();
    bit [DESC_W-1:0] desc;
    bit [AXIS_W-1:0] data;
    bit [127:0] status;
    bit [AXIS_BYTES-1:0] keep;
    bit [AXIS_LLRS-1:0] user;
    bit last;
    int mask;
    int llr_index;
    longint low;
    longint high;
    logic signed [IQ_W-1:0] sample_re[12];
    logic signed [IQ_W-1:0] sample_im[12];

    dsd_model_reset();
    dsd_model_config(int'(ILL_COND_RESET), int'(INPUT_TIMEOUT_RESET));
    for (int job = 0; job < 2; job++) begin
      desc = '0;
      desc[15:0] = 16'h1234 + 16'(job);
      desc[34:32] = 3'd1;
      desc[38:36] = 3'd1;
      desc[71:68] = 4'd1;
      desc[89:81] = 9'd1;
      desc[103:96] = 8'd4;
      desc[107:104] = 4'd2;
      desc[127:120] = 8'h10;
      desc[143:128] = 16'd640;
      dsd_model_push_desc(desc);
    end

    for (int job = 0; job < 2; job++) begin
      data = '0;
      data[31:0] = job == 0 ? 32'd1000 : 32'd0;
      data[63:48] = 16'h1234 + 16'(job);
      dsd_model_push_chan(data, 1'b0, 2'b11);
      for (int beat = 0; beat < 12; beat++) begin
        data = '0;
        if (beat % 4 == 0) data[15:0] = 16'sd1000;
        dsd_model_push_chan(data, beat == 11, 2'b00);
      end
      for (int re = 0; re < 12; re++) begin
        sample_re[re] = re[0] ? -16'sd707 : 16'sd707;
        sample_im[re] = re[1] ? -16'sd707 : 16'sd707;
        data = '0;
        data[15:0] = sample_re[re];
        data[31:16] = sample_im[re];
        dsd_model_push_rx(data, re == 11, re == 0 ? {16'h1234 + 16'(job), 1'b1} : 17'd0);
      end
    end
    expect_equal(dsd_model_run(), 2, "jobs completed");

    mask = dsd_model_job_status(0, status);
    expect_equal(mask, 1 << STATUS_OK, "first job code set");
    expect_equal(status[31:0], {16'h1234, 7'd0, 1'b1, 4'd0, STATUS_OK}, "first job status word");
    expect_equal(status[63:32], 12, "first job OUTPUT_RES");
    expect_equal(status[95:64], 0, "first job ERASED_RES");
    expect_equal(dsd_model_out_beats(0), 2, "first job beats");
    llr_index = 0;
    for (int beat = 0; beat < 2; beat++) begin
      dsd_model_out_beat(0, beat, data, keep, user, last);
      expect_equal(keep, beat == 0 ? 16'hffff : 16'h00ff, "first job TKEEP");
      expect_equal(last, beat == 1, "first job TLAST");
      expect_equal(user, 0, "first job TUSER");
      for (int byte_index = 0; byte_index < AXIS_LLRS; byte_index++) begin
        if (keep[byte_index]) begin
          // b0 follows the I sign and b1 the Q sign
          if (llr_index % 2 == 0)
            expect_equal($signed(data[8*byte_index+:8]) < 0, sample_re[llr_index/2] < 0,
                         "sign of b0");
          else
            expect_equal($signed(data[8*byte_index+:8]) < 0, sample_im[llr_index/2] < 0,
                         "sign of b1");
          expect_equal(data[8*byte_index+:8] != 0, 1, "LLR magnitude");
          llr_index++;
        end
      end
    end
    expect_equal(llr_index, 24, "first job LLR count");

    mask = dsd_model_job_status(1, status);
    expect_equal(mask, 1 << STATUS_OK, "second job code set");
    expect_equal(status[95:64], 12, "second job ERASED_RES");
    dsd_model_out_beat(1, 1, data, keep, user, last);
    expect_equal(user, 16'h00ff, "second job TUSER");
    expect_equal(data == 0, 1, "second job LLRs");
    expect_equal(dsd_model_out_beats(2), -1, "no third job");

    // Health counters: the zero-noise PRB and its twelve erasures
    expect_equal(dsd_model_health(1, -1, 7, low, high), 1, "health of the second job");
    expect_equal(low, 1, "SIGMA0_PRBS low");
    expect_equal(high, 1, "SIGMA0_PRBS high");
    void'(dsd_model_health(1, -1, 9, low, high));
    expect_equal(low, 12, "ERASED_RES");
    void'(dsd_model_health(0, -1, 10, low, high));
    expect_equal(low, 12, "DETECTED_RES of the first job");
    void'(dsd_model_health(0, -1, 12, low, high));
    expect_equal(low, 1, "JOBS_BY_CODE[OK] of the first job");
    expect_equal(dsd_model_health(2, -1, 0, low, high), 0, "health of no third job");
    void'(dsd_model_health(0, -1, 30, low, high));
    expect_equal(high, 0, "STALE_PACKETS of the first job");

    // a held start beat dropped after a failed status write
    dsd_model_push_rx(data, 1'b0, {16'h1236, 1'b1});
    expect_equal(dsd_model_discard_input(2), 2, "jobs completed at the drop");
  endtask

  // One NI = 1 job whose interferer column is zero: every level is dropped, the window
  // abstains and the group decides QPSK, its lowest candidate
  task automatic check_interference_job();
    bit [DESC_W-1:0] desc;
    bit [AXIS_W-1:0] data;
    bit [127:0] status;
    bit [NI_MAX-1:0][1:0] decision;
    int symbol;
    int first_prb;
    int window;
    int voters;
    longint low;
    longint high;

    dsd_model_reset();
    desc = '0;
    desc[15:0] = 16'h0200;
    desc[34:32] = 3'd2;
    desc[38:36] = 3'd1;
    desc[41:40] = 2'd1;
    desc[59:56] = 4'b0011;
    desc[71:68] = 4'd1;
    desc[89:81] = 9'd1;
    desc[103:96] = 8'd4;
    desc[111:108] = 4'd2;
    desc[127:120] = 8'h10;
    desc[143:128] = 16'd640;
    desc[151:144] = 8'd16;
    desc[159:152] = 8'd6;
    desc[168:160] = 9'd1;
    dsd_model_push_desc(desc);
    dsd_model_interference(1);
    desc[15:0] = 16'h0201;
    dsd_model_push_desc(desc);
    dsd_model_interference(0);
    for (int job = 0; job < 2; job++) begin
      data = '0;
      data[31:0] = 32'd1000;
      data[63:48] = 16'h0200 + 16'(job);
      dsd_model_push_chan(data, 1'b0, 2'b11);
      for (int beat = 0; beat < 12; beat++) begin
        data = '0;
        if (beat % 4 == 0) data[15:0] = 16'sd1000;
        dsd_model_push_chan(data, beat == 11, 2'b00);
      end
      for (int re = 0; re < 12; re++) begin
        data = '0;
        data[15:0] = re[0] ? -16'sd707 : 16'sd707;
        data[31:16] = 16'sd707;
        dsd_model_push_rx(data, re == 11, re == 0 ? {16'h0200 + 16'(job), 1'b1} : 17'd0);
      end
    end
    expect_equal(dsd_model_run(), 2, "interference jobs completed");
    expect_equal(dsd_model_job_status(0, status), 1 << STATUS_FIELD_ERROR, "NI = 1 refused with the switch off");
    expect_equal(dsd_model_cls_groups(0), 0, "no group in a refused job");
    expect_equal(dsd_model_job_status(1, status), 1 << STATUS_OK, "NI = 1 taken with the switch on");
    expect_equal(dsd_model_out_beats(1), 2, "two QPSK LLRs per RE");
    expect_equal(dsd_model_cls_groups(1), 1, "one group");
    expect_equal(dsd_model_cls_group(1, 0, symbol, first_prb, window, voters, decision), 1, "group 0");
    expect_equal(window, 12, "window of one PRB");
    expect_equal(voters, 0, "no voter beside a dropped interferer");
    expect_equal(decision[0], MOD_QPSK, "no votes decide QPSK");
    expect_equal(dsd_model_cls_votes(1, 0, 0, 0), 0, "no QPSK vote");
    void'(dsd_model_health(1, -1, 29, low, high));
    expect_equal(low, 3, "DROPPED_LEVELS");
    void'(dsd_model_health(1, -1, 10, low, high));
    expect_equal(low, 12, "DETECTED_RES of the interference job");
  endtask

  // One iterative QPSK job with a -128 byte in RE 5, then an iterative job aborted before its
  // a-priori packet starts, which the plain job after it drops as stale
  task automatic check_iterative_job();
    bit [DESC_W-1:0] desc;
    bit [AXIS_W-1:0] data;
    bit [127:0] status;
    bit [$bits(apri_rec_t)-1:0] record_bits;
    bit [$bits(apri_t)-1:0] store_bits;
    bit [$bits(apri_scaled_t)-1:0] scaled_bits;
    apri_rec_t record;
    apri_t store;
    apri_scaled_t scaled;
    byte apri_bytes[24];
    longint low;
    longint high;

    dsd_model_reset();
    desc = '0;
    desc[DESC_APRI_BIT] = 1'b1;
    desc[DESC_APRI_SCALE_LSB+:8] = 8'h40;
    desc[34:32] = 3'd1;
    desc[38:36] = 3'd1;
    desc[71:68] = 4'd1;
    desc[89:81] = 9'd1;
    desc[103:96] = 8'd4;
    desc[107:104] = 4'd2;
    desc[127:120] = 8'h10;
    desc[143:128] = 16'd640;
    for (int job = 0; job < 3; job++) begin
      desc[15:0] = 16'h0300 + 16'(job);
      desc[DESC_APRI_BIT] = job < 2;
      dsd_model_push_desc(desc);
      data = '0;
      data[31:0] = 32'd1000;
      data[63:48] = 16'h0300 + 16'(job);
      dsd_model_push_chan(data, 1'b0, 2'b11);
      for (int beat = 0; beat < 12; beat++) begin
        data = '0;
        if (beat % 4 == 0) data[15:0] = 16'sd1000;
        dsd_model_push_chan(data, beat == 11, 2'b00);
      end
      for (int re = 0; re < 12; re++) begin
        data = '0;
        data[15:0] = re[0] ? -16'sd707 : 16'sd707;
        data[31:16] = 16'sd707;
        dsd_model_push_rx(data, re == 11, re == 0 ? {16'h0300 + 16'(job), 1'b1} : 17'd0);
      end
      if (job == 1) dsd_model_abort_input(1);
    end

    // Job 0's packet: 24 LLRs in two beats, then job 1's packet after the abort
    for (int n = 0; n < 24; n++) apri_bytes[n] = byte'(3 * n - 20);
    apri_bytes[11] = -8'sd128;
    for (int job = 0; job < 2; job++) begin
      for (int beat = 0; beat < 2; beat++) begin
        data = '0;
        for (int n = 0; n < 16; n++) if (16 * beat + n < 24) data[8*n+:8] = apri_bytes[16*beat+n];
        dsd_model_push_apri(data, beat == 1, beat == 0 ? {16'h0300 + 16'(job), 1'b1} : 17'd0);
      end
    end
    expect_equal(dsd_model_abort_done(2), 0, "end of the abort with job 1 in the table");
    expect_equal(dsd_model_run(), 3, "iterative, aborted and plain jobs completed");
    expect_equal(dsd_model_job_status(0, status), 1 << STATUS_OK, "iterative job OK");
    expect_equal(dsd_model_out_beats(0), 2, "24 extrinsic LLRs in two beats");
    expect_equal(dsd_model_job_status(1, status) >> STATUS_ABORTED & 1, 1, "aborted job");

    expect_equal(dsd_model_apri_record(0, 5, record_bits, store_bits, scaled_bits), 1, "record of RE 5");
    record = apri_rec_t'(record_bits);
    store = apri_t'(store_bits);
    scaled = apri_scaled_t'(scaled_bits);
    expect_equal(record.missing, 0, "RE 5 has its record");
    expect_equal(record.llr[0][0], {1'b0, 7'd10}, "RE 5 b0 is byte 10");
    expect_equal(record.llr[0][1], {1'b1, 7'd127}, "RE 5 b1 is -128 taken as -127");
    expect_equal(store[0][1], {1'b1, 7'd127}, "one layer needs no permutation");
    expect_equal(scaled[0][1], {1'b1, 15'd8128}, "-127 at APRI_SCALE 1.0 is 8,128 metric units");
    expect_equal(scaled[1][0], 0, "no lanes above NT");
    expect_equal(dsd_model_apri_record(2, 0, record_bits, store_bits, scaled_bits), 0, "no record in a plain job");

    void'(dsd_model_health(0, -1, HEALTH_APRI_CLAMPED_BYTES, low, high));
    expect_equal(low, 1, "APRI_CLAMPED_BYTES");
    void'(dsd_model_health(0, -1, HEALTH_ITERATIVE_RES, low, high));
    expect_equal(low, 12, "ITERATIVE_RES");
    void'(dsd_model_health(2, -1, HEALTH_APRI_DROPPED_PACKETS, low, high));
    expect_equal(low, 1, "job 1's packet dropped as stale by job 2");
    void'(dsd_model_health(2, -1, HEALTH_ITERATIVE_RES, low, high));
    expect_equal(high, 0, "ITERATIVE_RES of a plain job");
  endtask

  // Extrinsic bytes by hand: L_D = +1000, L_A = +200 clipped to Lmax 640, and a missing bit
  // with stage-1 bit 1 at -Lmax; 640 * 16 / 1024 rounds to 10
  task automatic check_llr_apri();
    task_t task_in;
    result_t result;
    result_t result_plain;
    apri_scaled_t apri_in;
    apri_scaled_t apri_out;
    bit [LLRS_MAX-1:0][APRI_DELTA_W-1:0] delta_wide;
    bit [LLRS_MAX-1:0] missing;
    llr_out_t llr_out;

    result = '0;
    result.nt = 3'd1;
    result.ns = 3'd1;
    result.level_mod[0] = MOD_QPSK;
    result.label[0] = 8'b10;
    apri_in = '0;
    apri_in[0][0] = {1'b0, 15'd200};
    delta_wide = '0;
    delta_wide[0] = 17'd1000;
    missing = '0;
    missing[1] = 1'b1;
    dsd_model_llr_apri(result, apri_in, 1'b1, delta_wide, missing, 16'd640, 8'h10, llr_out);
    expect_equal($signed(llr_out.llr[0][0]), 10, "extrinsic byte clipped to Lmax");
    expect_equal($signed(llr_out.llr[0][1]), -10, "missing counter-hypothesis at -Lmax");

    // A plain task through the iterative entry gives the plain result
    task_in = '0;
    task_in.nt = 3'd1;
    task_in.level_mod[0] = MOD_QPSK;
    task_in.ybar[0].re = 16'sd512;
    task_in.ybar[0].im = -16'sd256;
    task_in.weight[0] = 16'd128;
    task_in.factor[0] = 16'd2048;
    task_in.t1 = 8'd1;
    task_in.b[0] = 4'd2;
    task_in.cap = 9'd3;
    task_in.lmax = 16'd640;
    dsd_model_engine(task_in, result_plain);
    dsd_model_engine_apri(task_in, '0, 1'b0, result, apri_out, delta_wide, missing);
    expect_equal(result == result_plain, 1, "plain task through the iterative entry");
    expect_equal(missing, 0, "no missing flag in a plain task");
    expect_equal(delta_wide[0], result_plain.delta[0][0], "wide delta of a plain task");
  endtask

  initial begin
    if (!dsd_model_layout_ok()) begin
      $error("model record layout differs from dsd_pkg");
      errors++;
    end
    check_engine_and_llr();
    check_engine_triangle();
    check_engine_energy();
    check_interference();
    check_rotate();
    check_qr();
    check_jobs();
    check_interference_job();
    check_iterative_job();
    check_llr_apri();
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end
endmodule
