// Detection engine: four contexts share one four-stage node pipeline in fixed rotation.
// Each context record circulates through the stages, so a context issues at most one
// node visit every four cycles and the engine one per cycle. A task waits in the next-RE
// slot until a context comes round free, and a finished context waits until the result
// register takes its result.
module dsd_engine
  import dsd_pkg::*;
  import dsd_engine_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    jp_flush,
    input  logic    disp_eng_valid,
    output logic    eng_disp_ready,
    input  task_t   disp_eng_task,
    output logic    eng_llr_valid,
    input  logic    llr_eng_ready,
    output result_t eng_llr_result,
    output logic    eng_idle
);

  // Context ring and pass records
  ctx_t ring_q[STAGES];
  ctx_t ring_d[STAGES];
  ctx_state_e state_q[STAGES];
  logic [1:0] id_q[STAGES];
  side_t side_q[STAGES];
  side_t side_d[STAGES];
  ctx_t stage_ctx[STAGES];

  always_comb begin
    for (int p = 0; p < STAGES; p++) begin
      stage_ctx[p] = ring_q[p];
      stage_ctx[p].state = state_q[p];
      stage_ctx[p].id = id_q[p];
    end
  end

  // Stage outputs
  logic [METRIC_W-1:0] sum_metric;
  logic sum_pass;
  centre_t sum_centre;
  side_t decide_side_in;
  ctx_t s1_decide_ctx;
  side_t s1_decide_side;
  ctx_t enter_ctx;
  ctx_t s1_climb_ctx;
  ctx_t s2_pick_ctx;

  // Next-RE slot
  logic slot_valid_q;
  task_t slot_task_q;
  logic slot_take;
  logic ready_enable_q;
  logic slot_accept;

  assign eng_disp_ready = ready_enable_q && !jp_flush && !slot_valid_q;
  assign slot_accept = disp_eng_valid && eng_disp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_enable_q <= 1'b0;
      slot_valid_q   <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
      if (jp_flush) begin
        slot_valid_q <= 1'b0;
      end else if (slot_accept) begin
        slot_valid_q <= 1'b1;
      end else if (slot_take) begin
        slot_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_accept) begin
      slot_task_q <= disp_eng_task;
    end
  end

  // Result register
  logic out_valid_q;
  result_t out_result_q;
  logic out_free;
  logic out_load;
  result_t out_result_d;

  assign out_free = !out_valid_q || llr_eng_ready;
  assign eng_llr_valid = out_valid_q && !jp_flush;
  assign eng_llr_result = out_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (jp_flush) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (llr_eng_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_result_q <= out_result_d;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  function automatic result_t result_of(input ctx_t c);
    // verilator lint_on UNUSEDSIGNAL
    result_t r;
    r.tag = c.re.tag;
    r.slot = c.re.slot;
    r.nt = c.re.nt;
    r.level_mod = c.re.level_mod;
    r.visits = c.visits;
    r.s1_cap_hit = c.s1_cap_hit;
    r.s2_cap_hit = c.s2_cap_hit;
    r.counter_beat_ml = c.counter_beat_ml;
    r.prunes = c.prunes;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic [3:0] q_count;
      logic in_use;
      in_use = 3'(unsigned'(l)) < c.re.nt;
      q_count = mod_bits(c.re.level_mod[l]);
      r.label[l] = in_use ? point_label(c.best[l], c.re.level_mod[l]) : '0;
      for (int q = 0; q < BITS_MAX; q++) begin
        r.delta[l][q] = (in_use && (4'(unsigned'(q)) < q_count)) ? c.delta[l][q] : '0;
      end
    end
    return r;
  endfunction

  // Stage 0: result hand-over, load, issue, order terms of the last entry
  ctx_t issue_ctx;
  side_t issue_side;
  logic [INC_W-1:0] issue_inc;
  logic [MAX_LAYERS-2:0][3:0][PROD_W-1:0] issue_prod;
  logic [Q_MAX-1:0][ERR_W-1:0] flip_err;
  logic [1:0][ERR_W-1:0] flip_err_hat;
  logic [Q_MAX-1:0][ORDER_ERR_W-1:0] flip_order_err;
  logic [1:0][ORDER_ERR_W-1:0] flip_order_err_hat;
  logic [Q_MAX-1:0][VALUE_W-1:0] flip_value;

  always_comb begin
    ctx_t c;
    c = stage_ctx[0];
    out_load = 1'b0;
    slot_take = 1'b0;
    out_result_d = result_of(c);
    if (!jp_flush && (c.state == CTX_DONE) && out_free) begin
      out_load = 1'b1;
      c.state  = CTX_IDLE;
    end
    if (!jp_flush && (c.state == CTX_IDLE) && slot_valid_q) begin
      slot_take = 1'b1;
      c.state = CTX_ENTRY;
      c.re = slot_task_q;
      c.visits = '0;
      c.have_leaf = 1'b0;
      c.s1_cap_hit = 1'b0;
      c.s2_cap_hit = 1'b0;
      c.counter_beat_ml = 1'b0;
      c.prunes = '0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int q = 0; q < BITS_MAX; q++) begin
          c.delta[l][q] = slot_task_q.lmax;
        end
      end
    end
    issue_ctx = c;
  end

  // The arithmetic of this stage reads the record as it arrived, not the loaded one,
  // because a load waits on llr_eng_ready and an entry pass needs none of it.
  logic issue_valid;
  logic node_entry;
  logic [LEVEL_W-1:0] node_entry_level;
  logic issue_entry;
  logic [LEVEL_W-1:0] issue_entry_level;

  assign issue_valid = (stage_ctx[0].state == CTX_SEARCH) || (stage_ctx[0].state == CTX_COUNTER);
  assign node_entry = issue_valid && (stage_ctx[0].next.level != '0);
  assign node_entry_level = stage_ctx[0].next.level - 1'b1;
  assign issue_entry = issue_valid ? node_entry : (issue_ctx.state == CTX_ENTRY);
  assign issue_entry_level = issue_valid ? node_entry_level : LEVEL_W'(issue_ctx.re.nt - 3'd1);

  always_comb begin
    issue_side = '0;
    issue_side.issue = issue_valid;
    issue_side.node = issue_ctx.next;
    issue_side.entry = issue_entry;
    issue_side.entry_level = issue_entry_level;
    issue_side.inc = issue_inc;
    issue_side.prod = issue_prod;
    issue_side.rank_err = flip_err;
    issue_side.rank_err_hat = flip_err_hat;
    issue_side.rank_order_err = flip_order_err;
    issue_side.rank_order_err_hat = flip_order_err_hat;
    issue_side.rank.value = flip_value;
    issue_side.action = ACT_NONE;
  end

  // The level entered in the last pass gets its order terms here, before the first
  // stage of the next pass reads them
  logic [LEVEL_W-1:0] fill_level;
  logic [1:0][K_MAX-1:0][ORDER_W-1:0] order_fill;

  assign fill_level = side_q[0].action_level;

  always_comb begin
    ring_d[1] = issue_ctx;
    if (issue_valid) begin
      ring_d[1].visits = issue_ctx.visits + 1'b1;
    end
    if (issue_valid && (side_q[0].action == ACT_ENTER)) begin
      ring_d[1].front[fill_level].order_re = order_fill[0];
      ring_d[1].front[fill_level].order_im = order_fill[1];
    end
    side_d[1] = issue_side;
  end

  dsd_node_metric u_metric (
      .issue_ctx_p0  (stage_ctx[0]),
      .issue_p0      (issue_valid),
      .issue_node_p0 (stage_ctx[0].next),
      .entry_level_p0(node_entry_level),
      .entry_p0      (node_entry),
      .inc_p0        (issue_inc),
      .prod_p0       (issue_prod),
      .sum_ctx_p1    (stage_ctx[1]),
      .sum_side_p1   (side_q[1]),
      .metric_p1     (sum_metric),
      .pass_p1       (sum_pass),
      .centre_p1     (sum_centre)
  );

  // Stage 1: metric, radius test, centre, head candidates, flip squares
  ctx_t head_ctx;
  side_t head_side_in;
  side_t head_side;
  logic [Q_MAX-1:0][DIST_W-1:0] square_term;
  logic [1:0][DIST_W-1:0] square_term_hat;
  logic [Q_MAX-1:0][ORDER_W-1:0] square_order_term;
  logic [1:0][ORDER_W-1:0] square_order_term_hat;

  always_comb begin
    head_side_in = side_q[1];
    head_side_in.entry_factor = stage_ctx[1].re.factor[side_q[1].entry_level];
    head_side_in.entry_mod = stage_ctx[1].re.level_mod[side_q[1].entry_level];
    head_side_in.metric = sum_metric;
    head_side_in.pass = sum_pass;
    head_side_in.entry_centre = sum_centre;
    head_side_in.rank_term = square_term;
    head_side_in.rank_term_hat = square_term_hat;
    head_side_in.rank_order_term = square_order_term;
    head_side_in.rank_order_term_hat = square_order_term_hat;
  end

  dsd_s1_engine u_s1 (
      .head_ctx_p1       (stage_ctx[1]),
      .head_side_p1      (head_side_in),
      .head_ctx_out_p1   (head_ctx),
      .head_side_out_p1  (head_side),
      .decide_ctx_p2     (stage_ctx[2]),
      .decide_side_p2    (decide_side_in),
      .decide_ctx_out_p2 (s1_decide_ctx),
      .decide_side_out_p2(s1_decide_side),
      .climb_ctx_p3      (enter_ctx),
      .climb_side_p3     (side_q[3]),
      .climb_ctx_out_p3  (s1_climb_ctx)
  );

  assign ring_d[2] = head_ctx;
  assign side_d[2] = head_side;

  // Stage 2: shifted centre and zigzags of the entered level, decisions
  shift_t zigzag_shift;
  zigzag_t zigzag_re;
  zigzag_t zigzag_im;
  ctx_t s2_decide_ctx;
  side_t s2_decide_side;

  always_comb begin
    decide_side_in = side_q[2];
    decide_side_in.entry_shift = zigzag_shift;
    decide_side_in.zz_re = zigzag_re;
    decide_side_in.zz_im = zigzag_im;
    if (stage_ctx[2].state == CTX_ENTRY) begin
      decide_side_in.action = ACT_ENTER;
      decide_side_in.action_level = side_q[2].entry_level;
    end
  end

  dsd_s2_engine u_s2 (
      .flip_ctx_p0             (stage_ctx[0]),
      .flip_err_p0             (flip_err),
      .flip_err_hat_p0         (flip_err_hat),
      .flip_order_err_p0       (flip_order_err),
      .flip_order_err_hat_p0   (flip_order_err_hat),
      .flip_value_p0           (flip_value),
      .square_side_p1          (side_q[1]),
      .square_term_p1          (square_term),
      .square_term_hat_p1      (square_term_hat),
      .square_order_term_p1    (square_order_term),
      .square_order_term_hat_p1(square_order_term_hat),
      .decide_ctx_p2           (stage_ctx[2]),
      .decide_side_p2          (decide_side_in),
      .decide_base_ctx_p2      (s1_decide_ctx),
      .decide_base_side_p2     (s1_decide_side),
      .decide_ctx_out_p2       (s2_decide_ctx),
      .decide_side_out_p2      (s2_decide_side),
      .pick_ctx_p3             (s1_climb_ctx),
      .pick_side_p3            (side_q[3]),
      .pick_ctx_out_p3         (s2_pick_ctx)
  );

  assign ring_d[3] = s2_decide_ctx;
  assign side_d[3] = s2_decide_side;

  // Stage 3: frontier of the entered level, next node
  frontier_t enter_front;
  point_t enter_nearest;
  logic [1:0][DIST_W-1:0] next_term;
  logic [1:0][K_MAX-1:0][ORDER_ERR_W-1:0] order_error;

  dsd_node_entry u_entry (
      .zigzag_centre_p2  (side_q[2].entry_centre),
      .zigzag_factor_p2  (side_q[2].entry_factor),
      .zigzag_mod_p2     (side_q[2].entry_mod),
      .zigzag_shift_p2   (zigzag_shift),
      .zigzag_re_p2      (zigzag_re),
      .zigzag_im_p2      (zigzag_im),
      .term_centre_p3    (side_q[3].entry_centre),
      .term_shift_p3     (side_q[3].entry_shift),
      .term_re_p3        (side_q[3].zz_re),
      .term_im_p3        (side_q[3].zz_im),
      .term_mod_p3       (side_q[3].entry_mod),
      .term_head_p3      (side_q[3].action == ACT_HEAD),
      .term_head_error_p3(side_q[3].error),
      .front_p3          (enter_front),
      .nearest_p3        (enter_nearest),
      .next_term_p3      (next_term),
      .order_error_p3    (order_error),
      .order_error_p0    (side_q[0].order_error),
      .order_term_p0     (order_fill)
  );

  always_comb begin
    ctx_t c;
    logic [LEVEL_W-1:0] level;
    c = stage_ctx[3];
    level = side_q[3].action_level;
    if (((c.state == CTX_ENTRY) || (c.state == CTX_SEARCH) || (c.state == CTX_COUNTER))
        && (side_q[3].action == ACT_ENTER)) begin
      c.front[level] = enter_front;
      c.centre[level] = side_q[3].entry_centre;
      c.shift[level] = side_q[3].entry_shift;
      c.next.level = level;
      c.next.x = enter_nearest;
      c.next.from_head = 1'b1;
      if (c.state == CTX_ENTRY) begin
        c.state = CTX_SEARCH;
        c.next.parent = '0;
        c.next.diff = '0;
        c.next.test = 1'b0;
      end else begin
        c.next.parent = side_q[3].metric;
        c.next.diff   = c.diff[level];
        c.next.test   = (c.state == CTX_COUNTER) || c.have_leaf;
      end
    end
    enter_ctx = c;
  end

  // The terms of an entered or climbed-to node join last, after the squares. Every new
  // node takes its level's weight here, off the multiplier's input path.
  always_comb begin
    ring_d[0] = s2_pick_ctx;
    ring_d[0].next.weight = stage_ctx[3].re.weight[side_q[3].action_level];
    if ((side_q[3].action == ACT_ENTER) || (side_q[3].action == ACT_HEAD)) begin
      ring_d[0].next.term = next_term;
    end
  end

  always_comb begin
    side_d[0] = side_q[3];
    side_d[0].order_error = order_error;
  end

  // Ring registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < STAGES; p++) begin
        state_q[p] <= CTX_IDLE;
        id_q[p] <= 2'(unsigned'(STAGES - p));
      end
    end else begin
      for (int p = 0; p < STAGES; p++) begin
        state_q[p] <= jp_flush ? CTX_IDLE : ring_d[p].state;
        id_q[p] <= id_q[(p+STAGES-1)%STAGES];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < STAGES; p++) begin
      ring_q[p] <= ring_d[p];
      side_q[p] <= side_d[p];
    end
  end

  assign eng_idle = !slot_valid_q && !out_valid_q && (state_q[0] == CTX_IDLE)
      && (state_q[1] == CTX_IDLE) && (state_q[2] == CTX_IDLE) && (state_q[3] == CTX_IDLE);

endmodule
