// Second frame of the QR unit. The Gram sums of h' come from dsd_qr_gram_sum beside
// this frame, which adds the noise terms on the diagonal, and are ready in cycle 12.
// The whole matrix is then normalised so that its largest diagonal has 30 bits, and the
// first pivot, chosen in cycle 14, is moved to position 0 on the way out. The noise
// reciprocal runs beside it.
module dsd_qr_gram
  import dsd_pkg::*;
  import dsd_qr_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       flush,
    input  logic                                       advance,
    input  logic                                       step_en,
    input  logic      [   CYCLE_W-1:0]                 cycle,
    input  logic                                       in_valid,
    input  qr_state_t                                  in_state,
    output logic                                       out_valid,
    output qr_state_t                                  out_state,
    output cplx16_t   [    MAX_RX-1:0][MAX_LAYERS-1:0] sum_rows,
    output logic      [MAX_LAYERS-1:0][   NOISE_W-1:0] sum_noise,
    input  logic      [MAX_LAYERS-1:0][          63:0] sum_diag,
    input  logic      [ NUM_PAIRS-1:0][  LANE_SUM_W:0] sum_off_re,
    input  logic      [ NUM_PAIRS-1:0][  LANE_SUM_W:0] sum_off_im
);

  logic             valid_q;
  qr_state_t        st_q;


  logic      [63:0] diag_or;
  logic      [15:0] noise_rho;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (flush) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= in_valid;
    end
  end

  assign sum_rows  = st_q.hp;
  assign sum_noise = st_q.noise;

  always_comb begin
    diag_or = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (3'(l) < st_q.nt) diag_or |= sum_diag[l];
    end
  end

  dsd_qr_rsqrt #(
      .START(0)
  ) u_noise_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_en(step_en),
      .cycle  (cycle),
      .mant   (st_q.noise_mant),
      .rho    (noise_rho)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      st_q <= in_state;
    end else if (step_en) begin
      if (cycle == 4'd12) begin
        st_q.gram_len <= LG_W'(bit_length64(diag_or));
      end

      if (cycle == 4'd13) begin
        logic signed [7:0] amount;
        amount = 8'(30 - int'(st_q.gram_len));
        for (int l = 0; l < MAX_LAYERS; l++) begin
          st_q.g_diag[l] <= GRAM_W'(shift_signed(sum_diag[l], amount));
          st_q.vhat[l]   <= VHAT_W'(shift_signed(64'(st_q.noise[l]), amount));
        end
        for (int p = 0; p < NUM_PAIRS; p++) begin
          st_q.g_off[p].re <= GRAM_W'(shift_signed(64'($signed(sum_off_re[p])), amount));
          st_q.g_off[p].im <= GRAM_W'(shift_signed(64'($signed(sum_off_im[p])), amount));
        end
      end

      // Squared in the first reciprocal frame, as the last bit of rho leaves no cycle here
      if (cycle == 4'd14) begin
        st_q.noise_rho <= noise_rho;
      end
    end
  end

  // The pivot is chosen a cycle ahead of the frame boundary, so that the path into the
  // next frame holds the move alone and not the comparison as well
  logic [1:0] pivot_q;

  always_ff @(posedge clk) begin
    if (step_en && cycle == 4'd14) begin
      pivot_q <=
          pivot_position(st_q.g_diag, st_q.orig, st_q.nt, st_q.ns, st_q.order_modified, 3'd0);
    end
  end

  assign out_valid = valid_q;
  assign out_state = move_to_front(live_fields(st_q, 1), pivot_q);

endmodule
