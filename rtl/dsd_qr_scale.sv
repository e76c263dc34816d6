// First frame of the QR unit. It finds the group's block shift and grid shift, scales
// every channel entry by its layer's normalisation into the 16-bit channel h' (eight
// split multipliers over cycles 2 to 9, one antenna row per cycle), and forms the noise terms sigma^2 alpha^2 in
// the units of the Gram matrix (one split multiplier over cycles 2 to 5).
module dsd_qr_scale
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

  localparam int SCALE_MULTS = 2 * MAX_LAYERS;
  localparam int ITEM_W = 6;

  logic                                    valid_q;
  qr_state_t                               st_q;
  logic      [            3:0]             block_shift_q;
  logic      [            1:0]             min_exp_q;

  logic      [           14:0]             magnitude_or;
  logic      [            3:0]             block_shift;
  logic      [            1:0]             min_exp;
  logic      [            5:0]             noise_len;

  logic                                    scale_issue;
  logic      [SCALE_MULTS-1:0][ITEM_W-1:0] scale_item;
  logic      [SCALE_MULTS-1:0][ITEM_W-1:0] scale_item_p1;
  logic      [SCALE_MULTS-1:0][ITEM_W-1:0] scale_item_p2;
  logic      [SCALE_MULTS-1:0][ITEM_W-1:0] scale_item_p3;
  typedef logic signed [33:0] scale_prod_t;
  typedef logic signed [24:0] scale_part_t;
  logic signed [SCALE_MULTS-1:0][15:0] scale_entry_p1;
  logic        [SCALE_MULTS-1:0][15:0] scale_mant_p1;
  logic        [SCALE_MULTS-1:0][ 4:0] scale_amount_p1;
  scale_part_t [SCALE_MULTS-1:0]       scale_high_p2;
  scale_part_t [SCALE_MULTS-1:0]       scale_low_p2;
  scale_prod_t [SCALE_MULTS-1:0]       scale_half_p2;
  logic        [SCALE_MULTS-1:0][ 4:0] scale_amount_p2;
  scale_prod_t [SCALE_MULTS-1:0]       scale_round_p3;
  logic        [SCALE_MULTS-1:0][ 4:0] scale_amount_p3;
  logic                                scale_valid_p1;
  logic                                scale_valid_p2;
  logic                                scale_valid_p3;

  logic                                noise_issue;
  logic        [            1:0]       noise_layer_p1;
  logic        [            1:0]       noise_layer_p2;
  logic        [            1:0]       noise_layer_p3;
  logic        [           15:0]       noise_beta_p1;
  logic        [           31:0]       noise_high_p2;
  logic        [           31:0]       noise_low_p2;
  logic        [           47:0]       noise_sum_p3;
  logic signed [            7:0]       noise_shift_p3;
  logic                                noise_valid_p1;
  logic                                noise_valid_p2;
  logic                                noise_valid_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (flush) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= in_valid;
    end
  end

  // Block shift, grid shift and noise mantissa
  always_comb begin
    magnitude_or = '0;
    min_exp = 2'd3;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (3'(l) < st_q.nt) begin
        for (int r = 0; r < MAX_RX; r++) begin
          magnitude_or |= st_q.h[r][l].re[14:0] ^ {15{st_q.h[r][l].re[15]}};
          magnitude_or |= st_q.h[r][l].im[14:0] ^ {15{st_q.h[r][l].im[15]}};
        end
        if (2'(st_q.mod[l]) < min_exp) min_exp = 2'(st_q.mod[l]);
      end
    end
    block_shift = 4'(15 - int'(bit_length64(64'(magnitude_or))));
    noise_len   = 6'(bit_length64(64'(st_q.sigma2)));
  end

  // Scaling products, eight per cycle, operands picked over cycles 1 to 8. Each product is
  // taken in two halves of the mantissa, which are summed a cycle later with the rounding
  // term, and the shift follows in the cycle after that.
  assign scale_issue = (cycle >= 4'd1) && (cycle <= 4'd8);
  always_comb begin
    for (int u = 0; u < SCALE_MULTS; u++) begin
      scale_item[u] = ITEM_W'((int'(cycle) - 1) * SCALE_MULTS + u);
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      scale_valid_p1 <= scale_issue;
      for (int u = 0; u < SCALE_MULTS; u++) begin
        logic [2:0] r;
        logic [1:0] l;
        logic signed [15:0] x;
        int amount;
        r = scale_item[u][5:3];
        l = scale_item[u][2:1];
        x = scale_item[u][0] ? st_q.h[r][l].im : st_q.h[r][l].re;
        amount = 16 + int'(st_q.mod[l]) - int'(min_exp_q) - int'(block_shift_q);
        if (amount < 0) amount = 0;
        scale_item_p1[u]   <= scale_item[u];
        scale_entry_p1[u]  <= x;
        scale_mant_p1[u]   <= ALPHA_MANT[st_q.mod[l]];
        scale_amount_p1[u] <= 5'(amount);
      end
      scale_valid_p2 <= scale_valid_p1;
      for (int u = 0; u < SCALE_MULTS; u++) begin
        scale_item_p2[u] <= scale_item_p1[u];
        scale_high_p2[u] <= $signed(scale_entry_p1[u]) * $signed({1'b0, scale_mant_p1[u][15:8]});
        scale_low_p2[u] <= $signed(scale_entry_p1[u]) * $signed({1'b0, scale_mant_p1[u][7:0]});
        scale_amount_p2[u] <= scale_amount_p1[u];
        if (scale_amount_p1[u] == '0) scale_half_p2[u] <= '0;
        else scale_half_p2[u] <= scale_prod_t'(1) <<< (scale_amount_p1[u] - 1'b1);
      end
      scale_valid_p3 <= scale_valid_p2;
      for (int u = 0; u < SCALE_MULTS; u++) begin
        scale_item_p3[u] <= scale_item_p2[u];
        scale_amount_p3[u] <= scale_amount_p2[u];
        scale_round_p3[u] <= (scale_prod_t'(scale_high_p2[u]) <<< 8) +
            scale_prod_t'(scale_low_p2[u]) + scale_half_p2[u];
      end
    end
  end

  // Noise products sigma^2 * beta, one layer per cycle, operands picked over cycles 1 to 4
  assign noise_issue = (cycle >= 4'd1) && (cycle <= 4'd4);
  always_ff @(posedge clk) begin
    if (step_en) begin
      logic [1:0] l;
      l = 2'(int'(cycle) - 1);
      noise_valid_p1 <= noise_issue;
      noise_layer_p1 <= l;
      noise_beta_p1  <= ALPHA_SQ[st_q.mod[l]];
      noise_valid_p2 <= noise_valid_p1;
      noise_layer_p2 <= noise_layer_p1;
      noise_high_p2  <= st_q.sigma2[31:16] * noise_beta_p1;
      noise_low_p2   <= st_q.sigma2[15:0] * noise_beta_p1;
      noise_valid_p3 <= noise_valid_p2;
      noise_layer_p3 <= noise_layer_p2;
      noise_sum_p3   <= (48'(noise_high_p2) << 16) + 48'(noise_low_p2);
      noise_shift_p3 <= 8'(2 * int'(st_q.grid_shift) - 2 * int'(st_q.mod[noise_layer_p2]) - 16);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      st_q <= in_state;
    end else if (step_en) begin
      if (cycle == 4'd0) begin
        block_shift_q <= block_shift;
        min_exp_q <= min_exp;
        st_q.grid_shift <= 5'(block_shift) + 5'(min_exp);
        st_q.noise_exp <= EXP_W'(int'(noise_len) - 16);
        if (noise_len <= 6'd16) begin
          st_q.noise_mant <= 16'(st_q.sigma2 << (16 - noise_len));
        end else begin
          st_q.noise_mant <= 16'(st_q.sigma2 >> (noise_len - 16));
        end
      end

      if (scale_valid_p3) begin
        for (int u = 0; u < SCALE_MULTS; u++) begin
          logic [2:0] r;
          logic [1:0] l;
          logic signed [HP_W-1:0] value;
          r = scale_item_p3[u][5:3];
          l = scale_item_p3[u][2:1];
          value = HP_W'(scale_round_p3[u] >>> scale_amount_p3[u]);
          if (scale_item_p3[u][0]) st_q.hp[r][l].im <= value;
          else st_q.hp[r][l].re <= value;
        end
      end

      if (noise_valid_p3) begin
        st_q.noise[noise_layer_p3] <= NOISE_W'(shift_signed(64'(noise_sum_p3), noise_shift_p3));
      end
    end
  end

  assign out_valid = valid_q;
  assign out_state = live_fields(st_q, 0);

endmodule
