// Reciprocal frame of level LEVEL. The pivot sits at position 0: its diagonal is
// normalised in cycle 0 and the reciprocal square root runs over the rest of the frame.
// A second one, for the level factor, works on the pivot minus its noise term, which is
// subtracted in cycle 0 and normalised as the recurrence loads in cycle 1. Meanwhile the
// level's column of R-bar is rounded, and the level's filter row before scaling is found
// by forward substitution through the rows above it, in two lanes of four antennas.
// A saturation of that row is held as a level flag, because only the update frame
// knows whether the level is dropped.
module dsd_qr_solve
  import dsd_pkg::*;
  import dsd_qr_pkg::*;
#(
    parameter int LEVEL = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    advance,
    input  logic                    step_en,
    input  logic      [CYCLE_W-1:0] cycle,
    input  logic                    in_valid,
    input  qr_state_t               in_state,
    output logic                    out_valid,
    output qr_state_t               out_state
);

  localparam int ITEMS = RX_PER_BEAT * LEVEL;
  localparam int ITEM_W = 4;

  typedef logic signed [18:0] part_product_t;
  typedef logic signed [36:0] subst_sum_t;

  logic                                     valid_q;
  qr_state_t                                st_q;
  logic                                     in_use;
  logic          [           1:0]           column;

  logic          [    GRAM_W-2:0]           pivot_d;
  logic          [           5:0]           pivot_len;
  logic          [          15:0]           rho;

  logic signed   [      GRAM_W:0]           delta_q;
  logic          [    GRAM_W-2:0]           delta_d;
  logic          [           5:0]           delta_len;
  logic          [          15:0]           delta_mant;
  logic          [          15:0]           delta_rho;

  logic          [   CYCLE_W-1:0]           cycle_next;
  logic                                     item_issue_next;
  logic          [    ITEM_W-1:0]           item_next;
  logic          [           1:0]           item_antenna_next;
  logic          [           1:0]           item_row_next;
  logic                                     item_issue;
  logic          [           1:0]           item_antenna;
  logic          [           1:0]           item_row;
  cplx16_t       [MAX_LAYERS-1:0]           column_rbar;
  logic          [MAX_LAYERS-1:0]           column_clip;
  cplx16_t                                  coef;
  ecplx_t        [  RX_LANES-1:0]           operand;
  cplx16_t                                  coef_next;
  ecplx_t        [  RX_LANES-1:0]           operand_next;

  logic                                     item_valid_p1;
  logic          [           1:0]           item_antenna_p1;
  logic          [           1:0]           item_row_p1;
  part_product_t [  RX_LANES-1:0][1:0][1:0] rr_p1;
  part_product_t [  RX_LANES-1:0][1:0][1:0] ii_p1;
  part_product_t [  RX_LANES-1:0][1:0][1:0] ri_p1;
  part_product_t [  RX_LANES-1:0][1:0][1:0] ir_p1;

  logic                                     item_valid_p2;
  logic          [           1:0]           item_antenna_p2;
  logic                                     item_last_p2;
  subst_sum_t    [  RX_LANES-1:0]           acc_re_p2;
  subst_sum_t    [  RX_LANES-1:0]           acc_im_p2;
  subst_sum_t    [  RX_LANES-1:0]           base_re_p2;
  subst_sum_t    [  RX_LANES-1:0]           base_im_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (flush) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= in_valid;
    end
  end

  assign in_use = (3'(LEVEL) < st_q.nt);
  assign column = st_q.orig[0];

  // Pivot normalisation
  always_comb begin
    if ($signed(st_q.g_diag[0]) < 1) pivot_d = 31'd1;
    else pivot_d = st_q.g_diag[0][GRAM_W-2:0];
    pivot_len = 6'(bit_length64(64'(pivot_d)));
  end

  // Pivot minus noise, normalised in cycle 1. A level whose difference is not positive
  // takes the largest factor, and its recurrence runs on the mantissa of 1.
  always_comb begin
    if (delta_q < 1) delta_d = 31'd1;
    else delta_d = delta_q[GRAM_W-2:0];
    delta_len = 6'(bit_length64(64'(delta_d)));
    if (delta_len <= 6'd16) delta_mant = 16'(delta_d << (16 - delta_len));
    else delta_mant = 16'(delta_d >> (delta_len - 16));
  end

  dsd_qr_rsqrt #(
      .START(1)
  ) u_delta_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_en(step_en),
      .cycle  (cycle),
      .mant   (delta_mant),
      .rho    (delta_rho)
  );

  dsd_qr_rsqrt #(
      .START(1)
  ) u_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_en(step_en),
      .cycle  (cycle),
      .mant   (st_q.pivot_mant),
      .rho    (rho)
  );

  // Column LEVEL of R-bar, from the rows of U that stay put through the frame
  always_comb begin
    column_rbar = '0;
    column_clip = '0;
    for (int j = 0; j < LEVEL; j++) begin
      logic signed [63:0] re_value;
      logic signed [63:0] im_value;
      re_value = round_shift(64'(st_q.ubar[j][column].re), 7'd6);
      im_value = round_shift(64'(st_q.ubar[j][column].im), 7'd6);
      column_rbar[j].re = 16'(saturate(re_value, 16));
      column_rbar[j].im = 16'(saturate(im_value, 16));
      column_clip[j] = saturates(re_value, 16) || saturates(im_value, 16);
    end
  end

  // Forward substitution products, one complex product per lane and cycle from cycle 1,
  // antenna-major. The item of the next cycle is decoded a cycle ahead, and its rows of E
  // and its coefficient are read then. The coefficient comes from the column above rather
  // than from the R-bar register, which is written only in cycle 0.
  assign cycle_next = cycle + 1'b1;
  assign item_issue_next = (ITEMS > 0) && (cycle_next >= 4'd1) && (int'(cycle_next) <= ITEMS);
  assign item_next = ITEM_W'(int'(cycle_next) - 1);
  always_comb begin
    item_antenna_next = '0;
    item_row_next = '0;
    for (int i = 0; i < ITEMS; i++) begin
      if (int'(item_next) == i) begin
        item_antenna_next = 2'(i / (LEVEL > 0 ? LEVEL : 1));
        item_row_next = 2'(i % (LEVEL > 0 ? LEVEL : 1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_issue <= 1'b0;
      item_antenna <= '0;
      item_row <= '0;
    end else if (step_en) begin
      item_issue <= item_issue_next;
      item_antenna <= item_antenna_next;
      item_row <= item_row_next;
    end
  end

  // The row is compared with each constant one, which keeps every read inside the arrays
  always_comb begin
    for (int b = 0; b < RX_LANES; b++) operand_next[b] = st_q.subst[0][{1'(b), item_antenna_next}];
    coef_next = column_rbar[0];
    for (int j = 1; j < MAX_LAYERS; j++) begin
      if (item_row_next == 2'(j)) begin
        for (int b = 0; b < RX_LANES; b++) begin
          operand_next[b] = st_q.subst[j][{1'(b), item_antenna_next}];
        end
        coef_next = column_rbar[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      operand <= operand_next;
      coef <= coef_next;
    end
  end

  // Each product is taken in four parts, over two halves of the coefficient and two of
  // the operand, which the accumulation sums. Halving the operand as well keeps these
  // multipliers clear of the frame's critical path.
  function automatic logic signed [8:0] coef_part(input logic signed [15:0] x, input int high);
    if (high != 0) return 9'($signed(x[15:8]));
    return $signed({1'b0, x[7:0]});
  endfunction

  function automatic logic signed [9:0] operand_part(input logic signed [SUBST_W-1:0] x,
                                                     input int high);
    if (high != 0) return 10'($signed(x[SUBST_W-1:9]));
    return $signed({1'b0, x[8:0]});
  endfunction

  always_ff @(posedge clk) begin
    if (step_en) begin
      item_valid_p1 <= item_issue;
      item_antenna_p1 <= item_antenna;
      item_row_p1 <= item_row;
      for (int b = 0; b < RX_LANES; b++) begin
        for (int c = 0; c < 2; c++) begin
          for (int o = 0; o < 2; o++) begin
            rr_p1[b][c][o] <= coef_part(coef.re, c) * operand_part(operand[b].re, o);
            ii_p1[b][c][o] <= coef_part(coef.im, c) * operand_part(operand[b].im, o);
            ri_p1[b][c][o] <= coef_part(coef.re, c) * operand_part(operand[b].im, o);
            ir_p1[b][c][o] <= coef_part(coef.im, c) * operand_part(operand[b].re, o);
          end
        end
      end
    end
  end

  // Accumulate conj(R-bar) * E over the rows above. Each sum starts from a base register
  // that is cleared behind the adder after an antenna's last row, so that no select
  // sits in front of the carry chain.
  always_ff @(posedge clk) begin
    if (step_en) begin
      for (int b = 0; b < RX_LANES; b++) begin
        subst_sum_t sum_re;
        subst_sum_t sum_im;
        sum_re = base_re_p2[b];
        sum_im = base_im_p2[b];
        for (int c = 0; c < 2; c++) begin
          for (int o = 0; o < 2; o++) begin
            int shift;
            shift = 8 * c + 9 * o;
            sum_re += (37'(rr_p1[b][c][o]) <<< shift) + (37'(ii_p1[b][c][o]) <<< shift);
            sum_im += (37'(ri_p1[b][c][o]) <<< shift) - (37'(ir_p1[b][c][o]) <<< shift);
          end
        end
        acc_re_p2[b] <= sum_re;
        acc_im_p2[b] <= sum_im;
        if (!item_valid_p1 || int'(item_row_p1) == LEVEL - 1) begin
          base_re_p2[b] <= '0;
          base_im_p2[b] <= '0;
        end else begin
          base_re_p2[b] <= sum_re;
          base_im_p2[b] <= sum_im;
        end
      end
      item_valid_p2 <= item_valid_p1;
      item_antenna_p2 <= item_antenna_p1;
      item_last_p2 <= (int'(item_row_p1) == LEVEL - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      st_q <= in_state;
    end else if (step_en) begin
      if (cycle == 4'd0) begin
        delta_q <= (GRAM_W + 1)'(st_q.g_diag[0]) - (GRAM_W + 1)'(st_q.vhat[0]);
        st_q.perm[LEVEL] <= column;
        st_q.level_flag <= 1'b0;
        st_q.pivot_d <= pivot_d;
        st_q.pivot_exp <= EXP_W'(int'(pivot_len) - 16);
        if (pivot_len <= 6'd16) st_q.pivot_mant <= 16'(pivot_d << (16 - pivot_len));
        else st_q.pivot_mant <= 16'(pivot_d >> (pivot_len - 16));

        for (int j = 0; j < LEVEL; j++) begin
          st_q.rbar[rbar_index(2'(j), 2'(LEVEL))] <= column_rbar[j];
          if (in_use && column_clip[j]) st_q.num_flag <= 1'b1;
        end

        if (LEVEL == 0) begin
          st_q.noise_recip <= 16'((32'(st_q.noise_rho) * 32'(st_q.noise_rho)) >> 15);
          for (int r = 0; r < MAX_RX; r++) begin
            st_q.subst[0][r].re <= SUBST_W'(st_q.hp[r][column].re);
            st_q.subst[0][r].im <= -SUBST_W'(st_q.hp[r][column].im);
          end
        end
      end

      if (cycle == 4'd1) begin
        st_q.delta_positive <= (delta_q >= 1);
        st_q.delta_exp <= EXP_W'(int'(delta_len) - 16);
      end

      // E = conj(h') - rnd(acc, 10), folded into one add
      if (item_valid_p2 && item_last_p2) begin
        for (int b = 0; b < RX_LANES; b++) begin
          logic [2:0] r;
          logic signed [63:0] re_value;
          logic signed [63:0] im_value;
          r = {1'(b), item_antenna_p2};
          re_value = ((64'(st_q.hp[r][column].re) <<< 10) - 64'(acc_re_p2[b]) + 511) >>> 10;
          im_value = ((-64'(st_q.hp[r][column].im) <<< 10) - 64'(acc_im_p2[b]) + 511) >>> 10;
          st_q.subst[LEVEL][r].re <= SUBST_W'(saturate(re_value, SUBST_W));
          st_q.subst[LEVEL][r].im <= SUBST_W'(saturate(im_value, SUBST_W));
          if (in_use && (saturates(re_value, SUBST_W) || saturates(im_value, SUBST_W))) begin
            st_q.level_flag <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    out_state = live_fields(st_q, 2 + 2 * LEVEL);
    out_state.pivot_rho = rho;
    out_state.delta_rho = delta_rho;
  end
  assign out_valid = valid_q;

endmodule
