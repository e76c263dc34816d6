// Rotation: applies the QR unit's filter to the four REs of each group
//
// An RE goes through the multiply pipeline in two passes of two levels each,
// every level summed over all eight antennas, so 64 multipliers give one RE
// every two cycles at either NR. At NR = 4 antennas 4 to 7 of the samples and
// of the filter are zero and add nothing. Issue is limited by credits
// for the output FIFO, so the pipeline itself never stalls. At the FIFO head
// each RE allocates its reorder-buffer tag and then waits in a two-entry
// buffer for the dispatcher. In an interference job, each group record also
// opens or continues a classification group, and its four REs carry the group
// number and their window bits. An iterative job's samples come with their
// a-priori records, which wait in a small FIFO beside the pipeline and are put
// in level order when their RE takes its tag.
module dsd_rotate
  import dsd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input job_cfg_t  [NUM_SLOTS-1:0] jp_cfg,
    input apri_cfg_t [NUM_SLOTS-1:0] jp_apri_cfg,
    input logic                      jp_flush,

    // Groups and samples
    // The sample slot and the NR bits are only checked by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    qr_rot_valid,
    output logic    rot_qr_ready,
    input  qr_out_t qr_rot_group,
    input  logic    inbuf_rot_valid,
    output logic    rot_inbuf_ready,
    input  rx_t     inbuf_rot_rx,
    /* verilator lint_on UNUSEDSIGNAL */

    // A-priori records of iterative jobs
    input  logic      inbuf_rot_apri_valid,
    output logic      rot_inbuf_apri_ready,
    input  apri_rec_t inbuf_rot_apri,

    // Tag allocation
    output logic      rot_rob_alloc_valid,
    input  logic      rob_rot_alloc_ready,
    output rob_meta_t rot_rob_alloc_meta,
    input  tag_t      rob_rot_alloc_tag,

    // REs to the dispatcher
    output logic rot_disp_valid,
    input  logic disp_rot_ready,
    output re_t  rot_disp_re,
    output logic rot_idle
);

  localparam int LANES = 2;
  localparam int PRODUCT_W = 2 * IQ_W;
  localparam int TERM_W = PRODUCT_W + 1;
  localparam int PAIR_W = TERM_W + 1;
  localparam int QUAD_W = PAIR_W + 1;
  localparam int SUM_W = QUAD_W + 1;
  // Beyond this shift every sum rounds to 0, so larger exponents are clamped
  localparam int SHIFT_MAX = SUM_W;
  localparam int ROUND_W = SUM_W + 2;
  localparam int SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int OUT_DEPTH = 8;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(OUT_DEPTH);
  localparam logic [1:0] LAST_RE = 2'(GROUP_RES - 1);
  localparam logic [FILT_EXP_W-1:0] EXP_CLAMP = FILT_EXP_W'(SHIFT_MAX);
  localparam int STAGES = 8;
  localparam logic signed [ROUND_W-1:0] SAT_MAX = ROUND_W'(32767);
  localparam logic signed [ROUND_W-1:0] SAT_MIN = -ROUND_W'(32768);
  localparam int PRB_SUM_W = PRB_W + 1;
  localparam int RES_PER_PRB = GROUP_RES * GROUPS_PER_PRB;
  // From this many PRBs on, 12 REs per PRB always cover the largest window
  localparam int FULL_WINDOW_PRBS = VOTE_N_MAX / RES_PER_PRB + 1;
  localparam logic [VOTE_N_W-1:0] COUNT_MAX = VOTE_N_W'(VOTE_N_MAX);
  localparam int APRI_LEVEL_W = $clog2(APRI_ROTATE_DEPTH + 1);

  // What an RE carries besides its samples
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic last;
    logic [2:0] nt;
    logic [ERASE_W-1:0] erase;
    logic [MAX_LAYERS-1:0][1:0] perm;
    mod_e [MAX_LAYERS-1:0] layer_mod;
    mod_e [MAX_LAYERS-1:0] level_mod;
    cplx16_t [NUM_RBAR-1:0] rbar;
    logic [MAX_LAYERS-1:0][WEIGHT_W-1:0] weight;
    logic [MAX_LAYERS-1:0][FACTOR_W-1:0] factor;
    logic [MAX_LAYERS-1:0] drop;
    logic [2:0] ns;
    logic [MAX_LAYERS-1:0] level_interferer;
    logic [MAX_LAYERS-1:0] level_index;
    logic [CLS_GROUP_W-1:0] cls_group;
    logic cls_window;
    logic cls_open;
    logic [VOTE_N_W-1:0] cls_size;
  } re_meta_t;

  // Window position of a channel group's four REs
  typedef struct packed {
    logic open;
    logic [GROUP_RES-1:0] window;
    logic [VOTE_N_W-1:0] size;
  } group_window_t;

  typedef struct packed {
    re_meta_t meta;
    cplx16_t [MAX_LAYERS-1:0] ybar;
    logic numeric;
  } out_entry_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] rr;
    logic signed [PRODUCT_W-1:0] ii;
    logic signed [PRODUCT_W-1:0] ri;
    logic signed [PRODUCT_W-1:0] ir;
  } products_t;

  typedef struct packed {
    logic signed [TERM_W-1:0] re;
    logic signed [TERM_W-1:0] im;
  } term_t;

  typedef struct packed {
    logic signed [PAIR_W-1:0] re;
    logic signed [PAIR_W-1:0] im;
  } pair_t;

  typedef struct packed {
    logic signed [QUAD_W-1:0] re;
    logic signed [QUAD_W-1:0] im;
  } quad_t;

  typedef logic signed [ROUND_W-1:0] round_t;

  typedef struct packed {
    round_t re;
    round_t im;
  } wide_t;

  // Group held for its four REs
  logic run_q;
  logic group_valid_q;
  cplx16_t [MAX_LAYERS-1:0][MAX_RX-1:0] filt_q;
  logic [MAX_LAYERS-1:0][FILT_EXP_W-1:0] filt_exp_q;
  logic group_last_q;
  re_meta_t group_meta_q;
  logic [1:0] re_index_q;
  logic pass_q;
  cplx16_t [MAX_RX-1:0] y_hold_q;
  logic credit_ok;
  logic issue_first;
  logic issue_second;
  logic issue;
  logic group_take;
  logic [CREDIT_W-1:0] in_flight_q;
  re_meta_t group_meta_next;
  /* verilator lint_off UNUSEDSIGNAL */
  job_cfg_t group_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Classification groups in stream order
  logic track_start_q;
  logic [CLS_GROUP_W-1:0] track_group_q;
  logic [CLS_GROUP_W-1:0] track_next_q;
  logic [SYM_W-1:0] track_symbol_q;
  logic [PRB_SUM_W-1:0] track_end_q;
  logic [VOTE_N_W-1:0] track_count_q;
  logic [VOTE_N_W-1:0] track_size_q;
  logic take_interference;
  logic [SYM_W-1:0] group_symbol_q;
  logic [PRB_W-1:0] group_prb_q;
  logic [SUB_W-1:0] group_sub_q;
  /* verilator lint_off UNUSEDSIGNAL */
  job_cfg_t window_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic group_interference;
  logic group_opens;
  logic group_end;
  logic [VOTE_N_W-1:0] group_offset;
  logic [VOTE_N_W-1:0] group_size;
  logic [VOTE_N_W-1:0] open_size;
  group_window_t group_window;

  // Pipeline, stage p0 holds the operands
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] pass_stage_q;
  re_meta_t meta_q[STAGES];
  logic [LANES-1:0] used_q[STAGES];
  cplx16_t [LANES-1:0][MAX_RX-1:0] y_p0;
  cplx16_t [LANES-1:0][MAX_RX-1:0] filt_p0;
  logic [LANES-1:0][SHIFT_W-1:0] shift_q[STAGES];
  products_t [LANES-1:0][MAX_RX-1:0] product_p1;
  term_t [LANES-1:0][MAX_RX-1:0] term_p2;
  pair_t [LANES-1:0][MAX_RX/2-1:0] pair_p3;
  quad_t [LANES-1:0][1:0] quad_p4;
  round_t [LANES-1:0] half_p5;
  wide_t [LANES-1:0] sum_p5;
  wide_t [LANES-1:0] shifted_p6;
  cplx16_t [LANES-1:0] ybar_p7;
  logic [LANES-1:0] saturated_p7;

  // Results of the first pass and the output side
  cplx16_t [LANES-1:0] ybar_half_q;
  logic numeric_half_q;
  logic out_push;
  out_entry_t out_push_data;
  logic out_valid;
  logic out_ready;
  out_entry_t out_data;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic out_in_ready;
  logic alloc_fire;
  logic [1:0] disp_count_q;
  logic disp_write_q;
  logic disp_read_q;
  re_t disp_q[2];
  re_t disp_next;
  logic disp_fire;

  // A-priori records
  logic group_iterative_q;
  logic head_iterative;
  logic sample_record_ok;
  logic apri_push;
  logic apri_pop;
  // The FIFO's ready and valid and the record's slot are only checked by assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic apri_in_ready;
  logic apri_valid;
  apri_rec_t apri_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [APRI_LEVEL_W-1:0] apri_level;
  apri_t apri_levels;

  function automatic logic signed [IQ_W-1:0] saturate(input logic signed [ROUND_W-1:0] value,
                                                      output logic hit);
    hit = 1'b0;
    if (value > SAT_MAX) begin
      hit = 1'b1;
      return IQ_W'(SAT_MAX);
    end
    if (value < SAT_MIN) begin
      hit = 1'b1;
      return IQ_W'(SAT_MIN);
    end
    return IQ_W'(value);
  endfunction

  // Highest-order candidate, the grid of an interferer level
  function automatic mod_e finest(input logic [CAND_W-1:0] cand);
    finest = MOD_QPSK;
    for (int m = 1; m < CAND_W; m++) begin
      if (cand[m]) begin
        finest = mod_e'(m);
      end
    end
  endfunction

  // W = min(N, 12 min(G, PRB_COUNT - p)) for a group opening at PRB p
  function automatic logic [VOTE_N_W-1:0] window_size(
      input logic [PRB_W-1:0] prb_count, input logic [GROUP_PRBS_W-1:0] group_prbs,
      input logic [VOTE_N_W-1:0] vote_n, input logic [PRB_W-1:0] prb);
    logic [GROUP_PRBS_W-1:0] left;
    logic [GROUP_PRBS_W-1:0] span;
    logic [VOTE_N_W-1:0] res;
    left = (prb_count > prb) ? prb_count - prb : '0;
    span = (left < group_prbs) ? left : group_prbs;
    if (span >= GROUP_PRBS_W'(FULL_WINDOW_PRBS)) begin
      return vote_n;
    end
    res = VOTE_N_W'({span[2:0], 3'b000}) + VOTE_N_W'({span[2:0], 2'b00});
    return (res < vote_n) ? res : vote_n;
  endfunction

  // Input side
  // The credit count alone keeps the FIFO from overflowing; its ready only adds
  // an interlock for the first cycle after reset
  assign credit_ok = (in_flight_q < CREDITS) && out_in_ready;
  assign sample_record_ok = !group_iterative_q || inbuf_rot_apri_valid;
  assign issue_first = group_valid_q && !pass_q && inbuf_rot_valid && sample_record_ok &&
                       credit_ok && !jp_flush;
  assign issue_second = group_valid_q && pass_q && !jp_flush;
  assign issue = issue_first || issue_second;

  // An iterative job's sample and its record are taken together, so each ready
  // looks at the other stream's valid. During a flush both are taken and dropped.
  assign rot_inbuf_ready = run_q && (jp_flush || (group_valid_q && !pass_q && credit_ok &&
                                                  sample_record_ok));
  assign rot_inbuf_apri_ready = run_q && (jp_flush || (group_valid_q && !pass_q && credit_ok &&
                                                       group_iterative_q && inbuf_rot_valid));
  assign rot_qr_ready = run_q && (jp_flush || !group_valid_q ||
                                  (pass_q && (re_index_q == LAST_RE)));
  assign group_take = qr_rot_valid && rot_qr_ready && !jp_flush;

  assign group_cfg = jp_cfg[qr_rot_group.slot];

  always_comb begin
    group_meta_next.slot = qr_rot_group.slot;
    group_meta_next.last = 1'b0;
    group_meta_next.nt = group_cfg.nt;
    group_meta_next.erase = qr_rot_group.erase;
    group_meta_next.perm = qr_rot_group.perm;
    group_meta_next.layer_mod = group_cfg.mod;
    group_meta_next.rbar = qr_rot_group.rbar;
    group_meta_next.weight = qr_rot_group.weight;
    group_meta_next.factor = qr_rot_group.factor;
    group_meta_next.drop = qr_rot_group.drop;
    group_meta_next.ns = take_interference ? group_cfg.ns : group_cfg.nt;
    // Interferer i = perm[k] - NS is 0 or 1, so its low bit names it
    for (int k = 0; k < MAX_LAYERS; k++) begin
      logic interferer;
      interferer = qr_rot_group.perm[k][0] ^ group_cfg.ns[0];
      group_meta_next.level_interferer[k] = take_interference && (k >= int'(group_cfg.ns)) &&
                                            (k < int'(group_cfg.nt));
      group_meta_next.level_index[k] = group_meta_next.level_interferer[k] && interferer;
      if (group_meta_next.level_interferer[k]) begin
        group_meta_next.level_mod[k] = finest(group_cfg.cand[interferer]);
      end else if (k < int'(group_cfg.nt)) begin
        group_meta_next.level_mod[k] = group_cfg.mod[qr_rot_group.perm[k]];
      end else begin
        group_meta_next.level_mod[k] = MOD_QPSK;
      end
    end
    group_meta_next.cls_group  = '0;
    group_meta_next.cls_window = 1'b0;
    group_meta_next.cls_open   = 1'b0;
    group_meta_next.cls_size   = '0;
  end

  // Window tracking
  // Groups only open on the first RE of a channel group. The group record's
  // position is registered at the take and its window worked out from there
  // while its REs issue, which keeps the input ports off these paths. The
  // tracking state moves on when the group's last RE issues.
  assign take_interference = group_cfg.ni != '0;
  assign window_cfg = jp_cfg[group_meta_q.slot];
  assign group_interference = window_cfg.ni != '0;
  assign group_opens = group_interference &&
                       (track_start_q || (group_symbol_q != track_symbol_q) ||
                        ((group_sub_q == '0) && (PRB_SUM_W'(group_prb_q) == track_end_q)));
  assign open_size = window_size(
      window_cfg.prb_count, window_cfg.group_prbs, window_cfg.vote_n, group_prb_q
  );
  assign group_offset = group_opens ? '0 : track_count_q;
  assign group_size = group_opens ? open_size : track_size_q;
  assign group_end = issue_second && (re_index_q == LAST_RE);

  always_comb begin
    group_window.open = group_opens;
    group_window.size = group_size;
    for (int e = 0; e < GROUP_RES; e++) begin
      group_window.window[e] = group_interference && ((group_offset + VOTE_N_W'(e)) < group_size);
    end
  end

  // One write with a select rather than two exclusive ones, between which synthesis would
  // put an x
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_start_q <= 1'b1;
    end else if (jp_flush || group_end) begin
      track_start_q <= jp_flush || group_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_group_q  <= '0;
      track_next_q   <= '0;
      track_symbol_q <= '0;
      track_end_q    <= '0;
      track_count_q  <= '0;
      track_size_q   <= '0;
    end else if (group_end && !jp_flush) begin
      if (group_opens) begin
        track_group_q  <= track_next_q;
        track_next_q   <= track_next_q + 1'b1;
        track_symbol_q <= group_symbol_q;
        track_end_q    <= PRB_SUM_W'(group_prb_q) + PRB_SUM_W'(window_cfg.group_prbs);
        track_count_q  <= VOTE_N_W'(GROUP_RES);
        track_size_q   <= open_size;
      end else if (group_interference && (track_count_q < COUNT_MAX)) begin
        track_count_q <= track_count_q + VOTE_N_W'(GROUP_RES);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      group_valid_q <= 1'b0;
      re_index_q    <= '0;
      pass_q        <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (jp_flush) begin
        group_valid_q <= 1'b0;
        re_index_q    <= '0;
        pass_q        <= 1'b0;
      end else begin
        if (issue) begin
          pass_q <= !pass_q;
        end
        if (issue_second) begin
          re_index_q <= re_index_q + 1'b1;
        end
        if (group_take) begin
          group_valid_q <= 1'b1;
        end else if (issue_second && (re_index_q == LAST_RE)) begin
          group_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_iterative_q <= 1'b0;
    end else if (group_take) begin
      group_iterative_q <= jp_apri_cfg[qr_rot_group.slot].iterative;
    end
  end

  always_ff @(posedge clk) begin
    if (group_take) begin
      filt_q         <= qr_rot_group.filt;
      filt_exp_q     <= qr_rot_group.filt_exp;
      group_last_q   <= qr_rot_group.last;
      group_meta_q   <= group_meta_next;
      group_symbol_q <= qr_rot_group.symbol;
      group_prb_q    <= qr_rot_group.prb;
      group_sub_q    <= qr_rot_group.sub;
    end
    if (issue_first) begin
      y_hold_q <= inbuf_rot_rx.y;
    end
  end

  // Operands, two levels per pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (jp_flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pass_stage_q[0] <= pass_q;
      meta_q[0] <= group_meta_q;
      meta_q[0].last <= group_last_q && (re_index_q == LAST_RE);
      meta_q[0].cls_window <= group_window.window[re_index_q];
      meta_q[0].cls_open <= group_window.open && (re_index_q == '0);
      meta_q[0].cls_size <= (group_window.open && (re_index_q == '0)) ? group_window.size : '0;
      if (!group_interference) begin
        meta_q[0].cls_group <= '0;
      end else if (group_opens) begin
        meta_q[0].cls_group <= track_next_q;
      end else begin
        meta_q[0].cls_group <= track_group_q;
      end
      // Each lane takes its own copy of the samples, and only for a level in
      // use. Synthesis then keeps both copies, which halves the load on the
      // multipliers' shared operand, the latest path of the unit.
      for (int lane = 0; lane < LANES; lane++) begin
        if ((LANES * int'(pass_q) + lane) < int'(group_meta_q.nt)) begin
          y_p0[lane] <= issue_first ? inbuf_rot_rx.y : y_hold_q;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        filt_p0[lane]   <= filt_q[LANES*int'(pass_q)+lane];
        used_q[0][lane] <= (LANES * int'(pass_q) + lane) < int'(group_meta_q.nt);
        if (filt_exp_q[LANES*int'(pass_q)+lane] > EXP_CLAMP) begin
          shift_q[0][lane] <= SHIFT_W'(SHIFT_MAX);
        end else begin
          shift_q[0][lane] <= filt_exp_q[LANES*int'(pass_q)+lane];
        end
      end
    end
  end

  // Side data follows the samples down the pipeline
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        pass_stage_q[stage] <= pass_stage_q[stage-1];
        meta_q[stage]       <= meta_q[stage-1];
        used_q[stage]       <= used_q[stage-1];
        shift_q[stage]      <= shift_q[stage-1];
      end
    end
  end

  // p1 products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int r = 0; r < MAX_RX; r++) begin
          product_p1[lane][r].rr <= filt_p0[lane][r].re * y_p0[lane][r].re;
          product_p1[lane][r].ii <= filt_p0[lane][r].im * y_p0[lane][r].im;
          product_p1[lane][r].ri <= filt_p0[lane][r].re * y_p0[lane][r].im;
          product_p1[lane][r].ir <= filt_p0[lane][r].im * y_p0[lane][r].re;
        end
      end
    end
  end

  // p2 complex products
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int r = 0; r < MAX_RX; r++) begin
          term_p2[lane][r].re <= TERM_W'(product_p1[lane][r].rr) - TERM_W'(product_p1[lane][r].ii);
          term_p2[lane][r].im <= TERM_W'(product_p1[lane][r].ri) + TERM_W'(product_p1[lane][r].ir);
        end
      end
    end
  end

  // p3 antenna pairs
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int pair = 0; pair < MAX_RX / 2; pair++) begin
          pair_p3[lane][pair].re <= PAIR_W'(term_p2[lane][2*pair].re) +
                                    PAIR_W'(term_p2[lane][2*pair+1].re);
          pair_p3[lane][pair].im <= PAIR_W'(term_p2[lane][2*pair].im) +
                                    PAIR_W'(term_p2[lane][2*pair+1].im);
        end
      end
    end
  end

  // p4 antenna quads
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int quad = 0; quad < 2; quad++) begin
          quad_p4[lane][quad].re <= QUAD_W'(pair_p3[lane][2*quad].re) +
                                    QUAD_W'(pair_p3[lane][2*quad+1].re);
          quad_p4[lane][quad].im <= QUAD_W'(pair_p3[lane][2*quad].im) +
                                    QUAD_W'(pair_p3[lane][2*quad+1].im);
        end
      end
    end
  end

  // p5 sum over antennas and the rounding term
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sum_p5[lane].re <= ROUND_W'(quad_p4[lane][0].re) + ROUND_W'(quad_p4[lane][1].re);
        sum_p5[lane].im <= ROUND_W'(quad_p4[lane][0].im) + ROUND_W'(quad_p4[lane][1].im);
        if (shift_q[4][lane] == '0) begin
          half_p5[lane] <= '0;
        end else begin
          half_p5[lane] <= round_t'(1) << (shift_q[4][lane] - 1'b1);
        end
      end
    end
  end

  // p6 rounding and arithmetic shift
  // We add the rounding term in the shift's stage to keep eight stages at
  // eight antennas. The add and the shift together are still far shorter than
  // a multiply stage.
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        shifted_p6[lane].re <= (sum_p5[lane].re + half_p5[lane]) >>> shift_q[5][lane];
        shifted_p6[lane].im <= (sum_p5[lane].im + half_p5[lane]) >>> shift_q[5][lane];
      end
    end
  end

  // p7 saturation, unused levels read as 0
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic hit_re;
        logic hit_im;
        logic signed [IQ_W-1:0] value_re;
        logic signed [IQ_W-1:0] value_im;
        value_re = saturate(shifted_p6[lane].re, hit_re);
        value_im = saturate(shifted_p6[lane].im, hit_im);
        if (used_q[6][lane]) begin
          ybar_p7[lane].re   <= value_re;
          ybar_p7[lane].im   <= value_im;
          saturated_p7[lane] <= hit_re || hit_im;
        end else begin
          ybar_p7[lane] <= '0;
          saturated_p7[lane] <= 1'b0;
        end
      end
    end
  end

  // Pair the two passes of an RE
  always_ff @(posedge clk) begin
    if (valid_q[STAGES-1] && !pass_stage_q[STAGES-1]) begin
      ybar_half_q <= ybar_p7;
      numeric_half_q <= |saturated_p7;
    end
  end

  assign out_push = valid_q[STAGES-1] && pass_stage_q[STAGES-1] && !jp_flush;
  always_comb begin
    out_push_data.meta = meta_q[STAGES-1];
    for (int lane = 0; lane < LANES; lane++) begin
      out_push_data.ybar[lane]       = ybar_half_q[lane];
      out_push_data.ybar[LANES+lane] = ybar_p7[lane];
    end
    out_push_data.numeric = numeric_half_q || (|saturated_p7);
  end

  // Output FIFO; credits guarantee it has room for every RE issued
  dsd_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (jp_flush),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_push_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (out_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (jp_flush) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + CREDIT_W'(issue_first) - CREDIT_W'(alloc_fire);
    end
  end

  // Record FIFO
  // Records skip the multiply pipeline. Each RE of an iterative job holds a
  // credit until its tag is allocated, so the credits keep this FIFO from
  // overflowing as they do the output FIFO. The head RE's job is looked up
  // in the job table rather than carried, because one more bit per RE would
  // push the output FIFO past 4,096 bits and onto RAM tiles.
  assign head_iterative = jp_apri_cfg[out_data.meta.slot].iterative;
  assign apri_push = issue_first && group_iterative_q;
  assign apri_pop = alloc_fire && head_iterative;

  dsd_fifo #(
      .WIDTH($bits(apri_rec_t)),
      .DEPTH(APRI_ROTATE_DEPTH)
  ) u_apri_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (jp_flush),
      .in_valid (apri_push),
      .in_ready (apri_in_ready),
      .in_data  (inbuf_rot_apri),
      .out_valid(apri_valid),
      .out_ready(apri_pop),
      .out_data (apri_head),
      .level    (apri_level)
  );

  // Level order: level k takes layer perm[k] below NS, up to its modulation's bits
  always_comb begin
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        logic desired;
        logic in_level;
        desired  = k < int'(out_data.meta.ns);
        in_level = q < int'(mod_bits(out_data.meta.level_mod[k]));
        if (head_iterative && desired && in_level) begin
          apri_levels[k][q] = apri_head.llr[out_data.meta.perm[k]][q];
        end else begin
          apri_levels[k][q] = '0;
        end
      end
    end
  end

  // Tag allocation at the FIFO head
  assign rot_rob_alloc_valid = out_valid && (disp_count_q != 2'd2) && !jp_flush;
  assign alloc_fire = rot_rob_alloc_valid && rob_rot_alloc_ready;
  assign out_ready = alloc_fire;

  always_comb begin
    rot_rob_alloc_meta.slot = out_data.meta.slot;
    rot_rob_alloc_meta.last = out_data.meta.last;
    rot_rob_alloc_meta.nt = out_data.meta.nt;
    rot_rob_alloc_meta.ns = out_data.meta.ns;
    rot_rob_alloc_meta.perm = out_data.meta.perm;
    rot_rob_alloc_meta.layer_mod = out_data.meta.layer_mod;
  end

  always_comb begin
    disp_next.tag = rob_rot_alloc_tag;
    disp_next.slot = out_data.meta.slot;
    disp_next.erase = out_data.meta.erase;
    disp_next.erase[ERASE_NUMERIC] = out_data.meta.erase[ERASE_NUMERIC] || out_data.numeric;
    disp_next.erase[ERASE_MISSING] = out_data.meta.erase[ERASE_MISSING] ||
                                     (head_iterative && apri_head.missing);
    disp_next.nt = out_data.meta.nt;
    disp_next.level_mod = out_data.meta.level_mod;
    disp_next.ybar = out_data.ybar;
    disp_next.rbar = out_data.meta.rbar;
    disp_next.weight = out_data.meta.weight;
    disp_next.factor = out_data.meta.factor;
    disp_next.drop = out_data.meta.drop;
    disp_next.ns = out_data.meta.ns;
    disp_next.level_interferer = out_data.meta.level_interferer;
    disp_next.level_index = out_data.meta.level_index;
    disp_next.cls_group = out_data.meta.cls_group;
    disp_next.cls_window = out_data.meta.cls_window;
    disp_next.cls_open = out_data.meta.cls_open;
    disp_next.cls_size = out_data.meta.cls_size;
    disp_next.apri = apri_levels;
  end

  // Two-entry buffer to the dispatcher
  assign disp_fire = rot_disp_valid && disp_rot_ready;
  assign rot_disp_valid = (disp_count_q != '0) && !jp_flush;
  assign rot_disp_re = disp_q[disp_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_count_q <= '0;
      disp_write_q <= 1'b0;
      disp_read_q  <= 1'b0;
    end else if (jp_flush) begin
      disp_count_q <= '0;
      disp_write_q <= 1'b0;
      disp_read_q  <= 1'b0;
    end else begin
      disp_count_q <= disp_count_q + 2'(alloc_fire) - 2'(disp_fire);
      if (alloc_fire) begin
        disp_write_q <= !disp_write_q;
      end
      if (disp_fire) begin
        disp_read_q <= !disp_read_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      disp_q[disp_write_q] <= disp_next;
    end
  end

  assign rot_idle = !group_valid_q && (valid_q == '0) && !out_valid && (out_level == '0) &&
                    (disp_count_q == '0) && (apri_level == '0);

endmodule
