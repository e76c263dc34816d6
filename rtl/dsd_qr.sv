// QR unit: regularized sorted LDL decomposition of one channel group every 16 cycles,
// at four or eight receive antennas. Ten frame stages of 16 cycles each run in lockstep,
// and a group moves to the next stage at every frame boundary: scaling, Gram matrix, then
// a reciprocal frame and an update frame per level. The Gram frame's sums and each
// update frame's filter row sit beside their frames, so that every part can be laid out
// alone. A frame boundary waits while the output register is full, and the cycles of
// a held frame repeat no work.
module dsd_qr
  import dsd_pkg::*;
  import dsd_qr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  job_cfg_t [ NUM_SLOTS-1:0] jp_cfg,
    input  logic                      jp_flush,
    input  logic     [ILL_COND_W-1:0] regs_qr_ill_cond,
    input  logic                      inbuf_qr_valid,
    output logic                      qr_inbuf_ready,
    input  group_t                    inbuf_qr_group,
    output logic                      qr_rot_valid,
    input  logic                      rot_qr_ready,
    output qr_out_t                   qr_rot_group,
    output logic     [           1:0] qr_health_dropped_levels,
    output logic                      qr_idle
);

  localparam int STAGES = 2 + 2 * MAX_LAYERS;

  logic      [   CYCLE_W-1:0]                 cycle_q;
  logic                                       hold_q;
  logic                                       step_en;
  logic                                       advance;
  logic                                       accept;

  qr_state_t                                  entry_state;
  logic      [      STAGES:0]                 stage_valid;
  qr_state_t [      STAGES:0]                 stage_state;

  cplx16_t   [    MAX_RX-1:0][MAX_LAYERS-1:0] gram_rows;
  logic      [MAX_LAYERS-1:0][   NOISE_W-1:0] gram_noise;
  logic      [MAX_LAYERS-1:0][          63:0] gram_diag;
  logic      [ NUM_PAIRS-1:0][  LANE_SUM_W:0] gram_off_re;
  logic      [ NUM_PAIRS-1:0][  LANE_SUM_W:0] gram_off_im;

  // Frame counter and hold
  assign advance = (cycle_q == CYCLE_W'(FRAME_CYCLES - 1)) &&
      !(stage_valid[STAGES] && qr_rot_valid);
  assign step_en = !hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      hold_q  <= 1'b0;
    end else begin
      if (advance) begin
        cycle_q <= '0;
        hold_q  <= 1'b0;
      end else if (cycle_q == CYCLE_W'(FRAME_CYCLES - 1)) begin
        hold_q <= 1'b1;
      end else begin
        cycle_q <= cycle_q + 1'b1;
      end
    end
  end

  // Intake, gated by the reset itself so that ready is low from the first cycle of reset
  assign qr_inbuf_ready = rst_n && advance && !jp_flush;
  assign accept = inbuf_qr_valid && qr_inbuf_ready;

  // The unit reads a few fields of the slot's parameters
  /* verilator lint_off UNUSEDSIGNAL */
  job_cfg_t entry_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_cfg = jp_cfg[inbuf_qr_group.slot];

  // An interferer column is scaled for its finest candidate, and the order is always
  // the modified one, so that the interferers take the levels from NS up
  always_comb begin
    entry_state = '0;
    entry_state.slot = inbuf_qr_group.slot;
    entry_state.last = inbuf_qr_group.last;
    entry_state.nr8 = inbuf_qr_group.nr8;
    entry_state.symbol = inbuf_qr_group.symbol;
    entry_state.prb = inbuf_qr_group.prb;
    entry_state.sub = inbuf_qr_group.sub;
    entry_state.erase = inbuf_qr_group.erase;
    entry_state.bypass = (inbuf_qr_group.sigma2 == '0) || (inbuf_qr_group.erase != '0);
    entry_state.nt = entry_cfg.nt;
    entry_state.ns = entry_cfg.ns;
    entry_state.interference = (entry_cfg.ni != '0);
    entry_state.order_modified = entry_cfg.order_modified || entry_state.interference;
    entry_state.mod = entry_cfg.mod;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic [2:0] interferer;
      interferer = 3'(l) - entry_cfg.ns;
      if (3'(l) >= entry_cfg.ns && interferer < 3'(entry_cfg.ni) && interferer < 3'(NI_MAX)) begin
        entry_state.mod[l] = finest_candidate(entry_cfg.cand[interferer[0]], entry_cfg.mod[l]);
      end
    end
    entry_state.ill = regs_qr_ill_cond;
    entry_state.sigma2 = inbuf_qr_group.sigma2;
    entry_state.h = inbuf_qr_group.h;

    // Rows beyond NR are cleared here, so that every frame can work on all eight rows
    if (!inbuf_qr_group.nr8) begin
      for (int r = RX_PER_BEAT; r < MAX_RX; r++) entry_state.h[r] = '0;
    end
    for (int a = 0; a < MAX_LAYERS; a++) entry_state.orig[a] = 2'(a);
  end

  assign stage_valid[0] = accept;
  assign stage_state[0] = entry_state;

  // Frames
  dsd_qr_scale u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (jp_flush),
      .advance  (advance),
      .step_en  (step_en),
      .cycle    (cycle_q),
      .in_valid (stage_valid[0]),
      .in_state (stage_state[0]),
      .out_valid(stage_valid[1]),
      .out_state(stage_state[1])
  );

  dsd_qr_gram u_gram (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (jp_flush),
      .advance   (advance),
      .step_en   (step_en),
      .cycle     (cycle_q),
      .in_valid  (stage_valid[1]),
      .in_state  (stage_state[1]),
      .out_valid (stage_valid[2]),
      .out_state (stage_state[2]),
      .sum_rows  (gram_rows),
      .sum_noise (gram_noise),
      .sum_diag  (gram_diag),
      .sum_off_re(gram_off_re),
      .sum_off_im(gram_off_im)
  );

  dsd_qr_gram_sum u_gram_sum (
      .clk    (clk),
      .step_en(step_en),
      .cycle  (cycle_q),
      .rows   (gram_rows),
      .noise  (gram_noise),
      .diag   (gram_diag),
      .off_re (gram_off_re),
      .off_im (gram_off_im)
  );

  for (genvar k = 0; k < MAX_LAYERS; k++) begin : g_level
    dsd_qr_solve #(
        .LEVEL(k)
    ) u_solve (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (jp_flush),
        .advance  (advance),
        .step_en  (step_en),
        .cycle    (cycle_q),
        .in_valid (stage_valid[2+2*k]),
        .in_state (stage_state[2+2*k]),
        .out_valid(stage_valid[3+2*k]),
        .out_state(stage_state[3+2*k])
    );

    ecplx_t      [    MAX_RX-1:0] filter_row;
    logic        [          15:0] filter_recip;
    logic signed [           7:0] filter_base;
    cplx16_t     [    MAX_RX-1:0] filter_mant;
    logic        [FILT_EXP_W-1:0] filter_exp;
    logic                         filter_clipped;

    dsd_qr_update #(
        .LEVEL(k)
    ) u_update (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (jp_flush),
        .advance       (advance),
        .step_en       (step_en),
        .cycle         (cycle_q),
        .in_valid      (stage_valid[3+2*k]),
        .in_state      (stage_state[3+2*k]),
        .out_valid     (stage_valid[4+2*k]),
        .out_state     (stage_state[4+2*k]),
        .filter_row    (filter_row),
        .filter_recip  (filter_recip),
        .filter_base   (filter_base),
        .filter_mant   (filter_mant),
        .filter_exp    (filter_exp),
        .filter_clipped(filter_clipped)
    );

    dsd_qr_filter u_filter (
        .clk     (clk),
        .step_en (step_en),
        .cycle   (cycle_q),
        .row     (filter_row),
        .recip   (filter_recip),
        .base    (filter_base),
        .filt    (filter_mant),
        .filt_exp(filter_exp),
        .clipped (filter_clipped)
    );
  end

  // Output record, with unused levels, dropped levels and bypassed groups cleared
  // The last frame still carries working values that the record leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  qr_state_t                  st;
  /* verilator lint_on UNUSEDSIGNAL */
  qr_out_t                    record;
  logic      [MAX_LAYERS-1:0] level_kept;
  logic      [           2:0] dropped_count;

  assign st = stage_state[STAGES];

  always_comb begin
    for (int k = 0; k < MAX_LAYERS; k++) level_kept[k] = (3'(k) < st.nt) && !st.drop[k];
  end

  always_comb begin
    record = '0;
    record.slot = st.slot;
    record.last = st.last;
    record.nr8 = st.nr8;
    record.symbol = st.symbol;
    record.prb = st.prb;
    record.sub = st.sub;
    record.erase = st.erase;
    if (!st.bypass) begin
      record.erase[ERASE_ILL_COND] = st.ill_flag;
      record.erase[ERASE_NUMERIC]  = st.num_flag;
      for (int k = 0; k < MAX_LAYERS; k++) begin
        if (3'(k) < st.nt) record.perm[k] = st.perm[k];
        if (3'(k) < st.nt && !st.ill_flag && !st.num_flag) record.drop[k] = st.drop[k];
        if (level_kept[k]) begin
          record.filt[k] = st.filt[k];
          record.filt_exp[k] = st.filt_exp[k];
          record.weight[k] = st.weight[k];
          record.factor[k] = st.factor[k];
          for (int j = k + 1; j < MAX_LAYERS; j++) begin
            if (level_kept[j])
              record.rbar[rbar_index(2'(k), 2'(j))] = st.rbar[rbar_index(2'(k), 2'(j))];
          end
        end
      end
    end
  end

  always_comb begin
    dropped_count = '0;
    for (int k = 0; k < MAX_LAYERS; k++) dropped_count += 3'(record.drop[k]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_rot_valid <= 1'b0;
    end else if (jp_flush) begin
      qr_rot_valid <= 1'b0;
    end else if (advance && stage_valid[STAGES]) begin
      qr_rot_valid <= 1'b1;
    end else if (rot_qr_ready) begin
      qr_rot_valid <= 1'b0;
    end
  end

  // At most NI levels can be dropped, so the count fits in two bits
  always_ff @(posedge clk) begin
    if (advance && stage_valid[STAGES]) begin
      qr_rot_group <= record;
      qr_health_dropped_levels <= 2'(dropped_count);
    end
  end

  assign qr_idle = !(|stage_valid[STAGES:1]) && !qr_rot_valid;

endmodule
