// Descriptor field checks and decode into the job table record
module dsd_job_decode
  import dsd_pkg::*;
(
    // Reserved bits and the status area take no part in the decode
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t     desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output job_cfg_t  cfg,
    output apri_cfg_t apri_cfg
);

  localparam int PRB_SUM_W = PRB_W + 1;
  localparam int SYM_SUM_W = SYM_W + 1;
  localparam logic [PRB_SUM_W-1:0] PRB_LIMIT = PRB_SUM_W'(MAX_PRBS);
  localparam logic [SYM_SUM_W-1:0] SYM_LIMIT = SYM_SUM_W'(SYMBOLS_PER_SLOT);
  localparam logic [VOTE_N_W:0] VOTE_N_LIMIT = (VOTE_N_W + 1)'(VOTE_N_MAX);
  localparam logic [B_W-1:0] B_LIMIT = B_W'(B_MAX);
  localparam logic [2:0] NT_LIMIT = 3'(MAX_LAYERS);
  localparam logic [1:0] NI_LIMIT = 2'(NI_MAX);

  logic                         interference;
  logic                         layers_ok;
  logic                         nr_ok;
  logic [      NI_MAX-1:0]      cand_ok;
  logic                         symbols_ok;
  logic                         prbs_ok;
  logic                         t1_ok;
  logic                         budget_ok;
  logic                         b_ok;
  logic                         output_ok;
  logic                         vote_ok;
  logic [      DESC_W-1:0]      desc_bits;
  logic                         apri;
  logic [APRI_SCALE_W-1:0]      apri_scale;
  logic                         apri_ok;
  logic [   SYM_SUM_W-1:0]      sym_end;
  logic [   PRB_SUM_W-1:0]      prb_end;
  logic [  MAX_LAYERS-1:0]      level_used;
  logic [  MAX_LAYERS-1:0][2:0] level_weight;
  logic [        T2_W-1:0]      t2;
  logic [       CAP_W-1:0]      cap;

  // Layer counts
  assign interference = desc.ni != 2'd0;
  assign layers_ok = desc.nt >= 3'd1 && desc.nt <= NT_LIMIT && desc.ns >= 3'd1 &&
                     desc.ns <= desc.nt && desc.ni <= NI_LIMIT &&
                     desc.ns + 3'(desc.ni) == desc.nt;

  // Receive antennas. Codes 2 and 3 are rejected but still set nr8, so that
  // the drain of such a job takes the longer lengths of NR = 8.
  assign nr_ok = desc.nr == NR_CODE_4 || desc.nr == NR_CODE_8;

  // Each interferer in use needs at least two candidate modulations
  for (genvar interferer = 0; interferer < NI_MAX; interferer++) begin : g_cand
    localparam logic [1:0] INTERFERER_INDEX = 2'(interferer);
    logic [CAND_W-1:0] cand;

    assign cand = desc.cand[interferer];
    assign cand_ok[interferer] = desc.ni <= INTERFERER_INDEX || !$onehot0(cand);
  end

  // Symbols and PRBs
  assign sym_end = SYM_SUM_W'(desc.sym_first) + SYM_SUM_W'(desc.sym_count);
  assign prb_end = PRB_SUM_W'(desc.prb_first) + PRB_SUM_W'(desc.prb_count);
  assign symbols_ok = SYM_SUM_W'(desc.sym_first) < SYM_LIMIT && desc.sym_count != '0 &&
                      sym_end <= SYM_LIMIT;
  assign prbs_ok = PRB_SUM_W'(desc.prb_first) < PRB_LIMIT && desc.prb_count != '0 &&
                   prb_end <= PRB_LIMIT;

  // Search budgets. Level i (root first) weighs NT + 1 - i, and with
  // interferers only the desired levels i = NI + 1 to NT are counter levels.
  assign t1_ok = desc.t1 >= T1_W'(desc.nt);

  always_comb begin
    b_ok = 1'b1;
    t2   = '0;
    for (int level = 0; level < MAX_LAYERS; level++) begin
      level_used[level]   = level[2:0] < desc.nt && level[2:0] >= 3'(desc.ni);
      level_weight[level] = desc.nt - level[2:0];
      if (level_used[level]) begin
        if (desc.b[level] == '0 || desc.b[level] > B_LIMIT) begin
          b_ok = 1'b0;
        end
        t2 = t2 + T2_W'(desc.b[level]) * T2_W'(level_weight[level]);
      end
    end
  end

  // A voting RE needs room for two first descents
  assign cap = CAP_W'(desc.t1) + CAP_W'(t2);
  assign budget_ok = !interference || cap >= CAP_W'({desc.nt, 1'b0});

  // Output and classification settings
  assign output_ok = desc.llr_scale != '0 && desc.lmax != '0;
  assign vote_ok = !interference || (desc.vote_n != '0 && desc.vote_n <= VOTE_N_LIMIT &&
                                     desc.group_prbs != '0 &&
                                     PRB_SUM_W'(desc.group_prbs) <= PRB_LIMIT);

  // Iterative jobs; APRI_SCALE of a plain job is not looked at
  assign desc_bits = desc;
  assign apri = desc_bits[DESC_APRI_BIT];
  assign apri_scale = desc_bits[DESC_APRI_SCALE_LSB+:APRI_SCALE_W];
  assign apri_ok = !apri || apri_scale != '0;

  always_comb begin
    apri_cfg.iterative = apri;
    apri_cfg.scale     = apri ? apri_scale : '0;
  end

  // Decoded record
  always_comb begin
    cfg = '0;
    cfg.reject = !(layers_ok && nr_ok && (&cand_ok) && symbols_ok && prbs_ok && t1_ok &&
                   budget_ok && b_ok && output_ok && vote_ok && apri_ok);
    cfg.seq = desc.seq;
    cfg.nt = desc.nt;
    cfg.ns = desc.ns;
    cfg.ni = desc.ni;
    cfg.order_modified = desc.order_modified || interference;
    cfg.nr8 = desc.nr != NR_CODE_4;
    cfg.mod = desc.mod;
    cfg.cand = desc.cand;
    cfg.sym_first = desc.sym_first;
    cfg.sym_count = desc.sym_count;
    cfg.prb_first = desc.prb_first;
    cfg.prb_count = desc.prb_count;
    cfg.t1 = desc.t1;
    cfg.b = desc.b;
    cfg.t2 = t2;
    cfg.cap = cap;
    cfg.lmax = desc.lmax;
    cfg.llr_scale = desc.llr_scale;
    cfg.vote_n = desc.vote_n[VOTE_N_W-1:0];
    cfg.vbias = desc.vbias;
    cfg.group_prbs = desc.group_prbs;
  end

endmodule
