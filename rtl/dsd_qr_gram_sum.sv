// Gram sums of the Gram frame, placed beside it and run on the same frame cycles. Two
// antenna lanes accumulate their products over cycles 0 to 9. Their sums are added in
// cycle 10, with the noise terms on the diagonal, where the low 32 bits of both lanes
// and of v[l] go into one three-term add, and the diagonal's upper half follows in
// cycle 11. The finished sums hold from cycle 12 to the next frame's cycle 10.
module dsd_qr_gram_sum
  import dsd_pkg::*;
  import dsd_qr_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     step_en,
    input  logic    [   CYCLE_W-1:0]                 cycle,
    input  cplx16_t [    MAX_RX-1:0][MAX_LAYERS-1:0] rows,
    input  logic    [MAX_LAYERS-1:0][   NOISE_W-1:0] noise,
    output logic    [MAX_LAYERS-1:0][          63:0] diag,
    output logic    [ NUM_PAIRS-1:0][  LANE_SUM_W:0] off_re,
    output logic    [ NUM_PAIRS-1:0][  LANE_SUM_W:0] off_im
);

  lane_sum_t [  RX_LANES-1:0][MAX_LAYERS-1:0] lane_diag;
  lane_sum_t [  RX_LANES-1:0][ NUM_PAIRS-1:0] lane_off_re;
  lane_sum_t [  RX_LANES-1:0][ NUM_PAIRS-1:0] lane_off_im;

  logic      [MAX_LAYERS-1:0][   NOISE_W-1:0] noise_q;
  logic      [MAX_LAYERS-1:0][          33:0] diag_low_q;
  logic      [MAX_LAYERS-1:0][          63:0] diag_q;
  logic      [ NUM_PAIRS-1:0][  LANE_SUM_W:0] off_re_q;
  logic      [ NUM_PAIRS-1:0][  LANE_SUM_W:0] off_im_q;

  for (genvar b = 0; b < RX_LANES; b++) begin : g_lane
    dsd_qr_gram_lane u_lane (
        .clk    (clk),
        .step_en(step_en),
        .cycle  (cycle),
        .rows   (rows[b*RX_PER_BEAT+:RX_PER_BEAT]),
        .diag   (lane_diag[b]),
        .off_re (lane_off_re[b]),
        .off_im (lane_off_im[b])
    );
  end

  // The noise terms are taken from the frame's state in cycle 0, so that no adder
  // follows the port in a layout of this part alone
  always_ff @(posedge clk) begin
    if (step_en) begin
      if (cycle == 4'd0) noise_q <= noise;

      // Diagonal plus noise over two cycles, low half first. The low sum of three terms
      // can carry two into the upper half.
      if (cycle == 4'd10) begin
        for (int l = 0; l < MAX_LAYERS; l++) begin
          diag_low_q[l] <= 34'(lane_diag[0][l][31:0]) + 34'(lane_diag[1][l][31:0]) +
              34'(noise_q[l][31:0]);
        end
        for (int p = 0; p < NUM_PAIRS; p++) begin
          off_re_q[p] <= (LANE_SUM_W + 1)'(lane_off_re[0][p]) +
              (LANE_SUM_W + 1)'(lane_off_re[1][p]);
          off_im_q[p] <= (LANE_SUM_W + 1)'(lane_off_im[0][p]) +
              (LANE_SUM_W + 1)'(lane_off_im[1][p]);
        end
      end

      if (cycle == 4'd11) begin
        for (int l = 0; l < MAX_LAYERS; l++) begin
          diag_q[l][63:32] <= 32'($signed(
              lane_diag[0][l][LANE_SUM_W-1:32]
          )) + 32'($signed(
              lane_diag[1][l][LANE_SUM_W-1:32]
          )) + 32'(noise_q[l][NOISE_W-1:32]) + 32'(diag_low_q[l][33:32]);
          diag_q[l][31:0] <= diag_low_q[l][31:0];
        end
      end
    end
  end

  assign diag   = diag_q;
  assign off_re = off_re_q;
  assign off_im = off_im_q;

endmodule
