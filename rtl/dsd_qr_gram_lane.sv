// One antenna lane of the Gram frame: sixteen multipliers accumulate the products of
// four antenna rows of h' over cycles 0 to 9, two cycles per antenna. The sums hold
// from cycle 10 until the next frame's cycle 2, where the frame reads them.
module dsd_qr_gram_lane
  import dsd_pkg::*;
  import dsd_qr_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        step_en,
    input  logic      [    CYCLE_W-1:0]                 cycle,
    input  cplx16_t   [RX_PER_BEAT-1:0][MAX_LAYERS-1:0] rows,
    output lane_sum_t [ MAX_LAYERS-1:0]                 diag,
    output lane_sum_t [  NUM_PAIRS-1:0]                 off_re,
    output lane_sum_t [  NUM_PAIRS-1:0]                 off_im
);

  localparam int COMPONENTS = 8;

  typedef struct packed {
    logic signed [15:0] x1;
    logic signed [15:0] y1;
    logic signed [15:0] x2;
    logic signed [15:0] y2;
    logic subtract;
  } operands_t;

  typedef logic signed [31:0] product_t;

  operands_t [COMPONENTS-1:0] operands;
  operands_t [COMPONENTS-1:0] operands_p0;
  logic                       half_p0;
  logic      [           1:0] antenna_p0;
  logic                       accumulate_p0;

  product_t  [COMPONENTS-1:0] first_p1;
  product_t  [COMPONENTS-1:0] second_p1;
  logic      [COMPONENTS-1:0] subtract_p1;
  logic                       half_p1;
  logic      [           1:0] antenna_p1;
  logic                       accumulate_p1;

  lane_sum_t [MAX_LAYERS-1:0] diag_acc_q;
  lane_sum_t [ NUM_PAIRS-1:0] off_re_acc_q;
  lane_sum_t [ NUM_PAIRS-1:0] off_im_acc_q;

  logic      [           1:0] antenna;
  logic                       half;

  // Operands of the eight components of one half antenna
  assign antenna = cycle[2:1];
  assign half = cycle[0];

  function automatic operands_t real_part(input cplx16_t a, input cplx16_t b);
    operands_t ops;
    ops.x1 = a.re;
    ops.y1 = b.re;
    ops.x2 = a.im;
    ops.y2 = b.im;
    ops.subtract = 1'b0;
    return ops;
  endfunction

  function automatic operands_t imag_part(input cplx16_t a, input cplx16_t b);
    operands_t ops;
    ops.x1 = a.re;
    ops.y1 = b.im;
    ops.x2 = a.im;
    ops.y2 = b.re;
    ops.subtract = 1'b1;
    return ops;
  endfunction

  always_comb begin
    cplx16_t [MAX_LAYERS-1:0] row;
    row = rows[antenna];
    for (int u = 0; u < COMPONENTS; u++) operands[u] = '0;
    if (!half) begin
      for (int l = 0; l < MAX_LAYERS; l++) operands[l] = real_part(row[l], row[l]);
      operands[4] = real_part(row[0], row[1]);
      operands[5] = imag_part(row[0], row[1]);
      operands[6] = real_part(row[0], row[2]);
      operands[7] = imag_part(row[0], row[2]);
    end else begin
      operands[0] = real_part(row[0], row[3]);
      operands[1] = imag_part(row[0], row[3]);
      operands[2] = real_part(row[1], row[2]);
      operands[3] = imag_part(row[1], row[2]);
      operands[4] = real_part(row[1], row[3]);
      operands[5] = imag_part(row[1], row[3]);
      operands[6] = real_part(row[2], row[3]);
      operands[7] = imag_part(row[2], row[3]);
    end
  end

  // Operands, then products
  always_ff @(posedge clk) begin
    if (step_en) begin
      accumulate_p0 <= (cycle <= 4'd7);
      half_p0 <= half;
      antenna_p0 <= antenna;
      operands_p0 <= operands;
      accumulate_p1 <= accumulate_p0;
      half_p1 <= half_p0;
      antenna_p1 <= antenna_p0;
      for (int u = 0; u < COMPONENTS; u++) begin
        first_p1[u] <= operands_p0[u].x1 * operands_p0[u].y1;
        second_p1[u] <= operands_p0[u].x2 * operands_p0[u].y2;
        subtract_p1[u] <= operands_p0[u].subtract;
      end
    end
  end

  // Accumulation. It takes no step enable, which would put a port on the adders' path
  // in a layout of the lane alone: a frame is held only in cycle 15, where
  // accumulate_p1 is low.
  always_ff @(posedge clk) begin
    if (accumulate_p1) begin
      for (int u = 0; u < COMPONENTS; u++) begin
        lane_sum_t term;
        lane_sum_t base;
        if (subtract_p1[u]) term = LANE_SUM_W'(first_p1[u]) - LANE_SUM_W'(second_p1[u]);
        else term = LANE_SUM_W'(first_p1[u]) + LANE_SUM_W'(second_p1[u]);
        if (!half_p1) begin
          if (u < 4) begin
            base = (antenna_p1 == 2'd0) ? '0 : diag_acc_q[u];
            diag_acc_q[u] <= base + term;
          end else begin
            int pair;
            pair = (u < 6) ? 0 : 1;
            if (u % 2 == 0) begin
              base = (antenna_p1 == 2'd0) ? '0 : off_re_acc_q[pair];
              off_re_acc_q[pair] <= base + term;
            end else begin
              base = (antenna_p1 == 2'd0) ? '0 : off_im_acc_q[pair];
              off_im_acc_q[pair] <= base + term;
            end
          end
        end else begin
          int pair;
          pair = 2 + u / 2;
          if (u % 2 == 0) begin
            base = (antenna_p1 == 2'd0) ? '0 : off_re_acc_q[pair];
            off_re_acc_q[pair] <= base + term;
          end else begin
            base = (antenna_p1 == 2'd0) ? '0 : off_im_acc_q[pair];
            off_im_acc_q[pair] <= base + term;
          end
        end
      end
    end
  end

  assign diag   = diag_acc_q;
  assign off_re = off_re_acc_q;
  assign off_im = off_im_acc_q;

endmodule
