// Second frame of the QR unit. Two lanes of sixteen multipliers accumulate the Gram
// matrix of h' over cycles 0 to 9, two cycles per antenna, lane 0 over antennas 0 to 3
// and lane 1 over antennas 4 to 7. The lanes' sums and the noise terms are then added
// on the diagonal, the whole matrix is normalised so that its largest diagonal has 30
// bits, and the first pivot, chosen in cycle 14, is moved to position 0 on the way out.
// The noise reciprocal runs beside it.
module dsd_qr_gram
  import dsd_pkg::*;
  import dsd_qr_pkg::*;
(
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

  localparam int COMPONENTS = 8;
  localparam int ACC_W = 36;

  typedef struct packed {
    logic signed [15:0] x1;
    logic signed [15:0] y1;
    logic signed [15:0] x2;
    logic signed [15:0] y2;
    logic subtract;
  } operands_t;

  logic                                     valid_q;
  qr_state_t                                st_q;

  operands_t [RX_LANES-1:0][COMPONENTS-1:0] operands;
  typedef logic signed [31:0] product_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  operands_t [  RX_LANES-1:0][COMPONENTS-1:0] operands_p0;
  logic                                       half_p0;
  logic      [           1:0]                 antenna_p0;
  logic                                       accumulate_p0;

  product_t  [  RX_LANES-1:0][COMPONENTS-1:0] first_p1;
  product_t  [  RX_LANES-1:0][COMPONENTS-1:0] second_p1;
  logic      [COMPONENTS-1:0]                 subtract_p1;
  logic                                       half_p1;
  logic      [           1:0]                 antenna_p1;
  logic                                       accumulate_p1;

  acc_t      [  RX_LANES-1:0][MAX_LAYERS-1:0] diag_acc_q;
  acc_t      [  RX_LANES-1:0][ NUM_PAIRS-1:0] off_re_acc_q;
  acc_t      [  RX_LANES-1:0][ NUM_PAIRS-1:0] off_im_acc_q;
  logic      [ NUM_PAIRS-1:0][       ACC_W:0] off_re_sum_q;
  logic      [ NUM_PAIRS-1:0][       ACC_W:0] off_im_sum_q;
  logic      [MAX_LAYERS-1:0][          63:0] diag_sum_q;
  logic      [MAX_LAYERS-1:0][          33:0] diag_low_q;

  logic      [           1:0]                 antenna;
  logic                                       half;
  logic      [          63:0]                 diag_or;
  logic      [          15:0]                 noise_rho;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (flush) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= in_valid;
    end
  end

  // Operands of the eight components of one half antenna in each lane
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
    for (int b = 0; b < RX_LANES; b++) begin
      cplx16_t [MAX_LAYERS-1:0] row;
      row = st_q.hp[{1'(b), antenna}];
      for (int u = 0; u < COMPONENTS; u++) operands[b][u] = '0;
      if (!half) begin
        for (int l = 0; l < MAX_LAYERS; l++) operands[b][l] = real_part(row[l], row[l]);
        operands[b][4] = real_part(row[0], row[1]);
        operands[b][5] = imag_part(row[0], row[1]);
        operands[b][6] = real_part(row[0], row[2]);
        operands[b][7] = imag_part(row[0], row[2]);
      end else begin
        operands[b][0] = real_part(row[0], row[3]);
        operands[b][1] = imag_part(row[0], row[3]);
        operands[b][2] = real_part(row[1], row[2]);
        operands[b][3] = imag_part(row[1], row[2]);
        operands[b][4] = real_part(row[1], row[3]);
        operands[b][5] = imag_part(row[1], row[3]);
        operands[b][6] = real_part(row[2], row[3]);
        operands[b][7] = imag_part(row[2], row[3]);
      end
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
      for (int b = 0; b < RX_LANES; b++) begin
        for (int u = 0; u < COMPONENTS; u++) begin
          first_p1[b][u]  <= operands_p0[b][u].x1 * operands_p0[b][u].y1;
          second_p1[b][u] <= operands_p0[b][u].x2 * operands_p0[b][u].y2;
        end
      end
      for (int u = 0; u < COMPONENTS; u++) subtract_p1[u] <= operands_p0[0][u].subtract;
    end
  end

  // Accumulation, each lane on its own sums
  always_ff @(posedge clk) begin
    if (step_en && accumulate_p1) begin
      for (int b = 0; b < RX_LANES; b++) begin
        for (int u = 0; u < COMPONENTS; u++) begin
          logic signed [ACC_W-1:0] term;
          logic signed [ACC_W-1:0] base;
          if (subtract_p1[u]) term = ACC_W'(first_p1[b][u]) - ACC_W'(second_p1[b][u]);
          else term = ACC_W'(first_p1[b][u]) + ACC_W'(second_p1[b][u]);
          if (!half_p1) begin
            if (u < 4) begin
              base = (antenna_p1 == 2'd0) ? '0 : diag_acc_q[b][u];
              diag_acc_q[b][u] <= base + term;
            end else begin
              int pair;
              pair = (u < 6) ? 0 : 1;
              if (u % 2 == 0) begin
                base = (antenna_p1 == 2'd0) ? '0 : off_re_acc_q[b][pair];
                off_re_acc_q[b][pair] <= base + term;
              end else begin
                base = (antenna_p1 == 2'd0) ? '0 : off_im_acc_q[b][pair];
                off_im_acc_q[b][pair] <= base + term;
              end
            end
          end else begin
            int pair;
            pair = 2 + u / 2;
            if (u % 2 == 0) begin
              base = (antenna_p1 == 2'd0) ? '0 : off_re_acc_q[b][pair];
              off_re_acc_q[b][pair] <= base + term;
            end else begin
              base = (antenna_p1 == 2'd0) ? '0 : off_im_acc_q[b][pair];
              off_im_acc_q[b][pair] <= base + term;
            end
          end
        end
      end
    end
  end

  always_comb begin
    diag_or = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (3'(l) < st_q.nt) diag_or |= diag_sum_q[l];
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
      // Diagonal of both lanes plus noise over two cycles, low half first. The low sum of
      // three terms can carry two into the high half.
      if (cycle == 4'd10) begin
        for (int l = 0; l < MAX_LAYERS; l++) begin
          diag_low_q[l] <= 34'(diag_acc_q[0][l][31:0]) + 34'(diag_acc_q[1][l][31:0]) +
              34'(st_q.noise[l][31:0]);
        end
        for (int p = 0; p < NUM_PAIRS; p++) begin
          off_re_sum_q[p] <= (ACC_W + 1)'(off_re_acc_q[0][p]) + (ACC_W + 1)'(off_re_acc_q[1][p]);
          off_im_sum_q[p] <= (ACC_W + 1)'(off_im_acc_q[0][p]) + (ACC_W + 1)'(off_im_acc_q[1][p]);
        end
      end

      if (cycle == 4'd11) begin
        for (int l = 0; l < MAX_LAYERS; l++) begin
          diag_sum_q[l][63:32] <= 32'($signed(
              diag_acc_q[0][l][ACC_W-1:32]
          )) + 32'($signed(
              diag_acc_q[1][l][ACC_W-1:32]
          )) + 32'(st_q.noise[l][NOISE_W-1:32]) + 32'(diag_low_q[l][33:32]);
          diag_sum_q[l][31:0] <= diag_low_q[l][31:0];
        end
      end

      if (cycle == 4'd12) begin
        st_q.gram_len <= LG_W'(bit_length64(diag_or));
      end

      if (cycle == 4'd13) begin
        logic signed [7:0] amount;
        amount = 8'(30 - int'(st_q.gram_len));
        for (int l = 0; l < MAX_LAYERS; l++) begin
          st_q.g_diag[l] <= GRAM_W'(shift_signed(diag_sum_q[l], amount));
          st_q.vhat[l]   <= VHAT_W'(shift_signed(64'(st_q.noise[l]), amount));
        end
        for (int p = 0; p < NUM_PAIRS; p++) begin
          st_q.g_off[p].re <= GRAM_W'(shift_signed(64'($signed(off_re_sum_q[p])), amount));
          st_q.g_off[p].im <= GRAM_W'(shift_signed(64'($signed(off_im_sum_q[p])), amount));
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
  assign out_state = move_to_front(st_q, pivot_q);

endmodule
