// Filter row of one level, placed beside the level's update frame and run on the same
// frame cycles. Four multipliers, each split in two halves of the reciprocal, scale the
// eight antennas of the row of E over cycles 1 to 4. The row shift follows in cycles 6
// and 7, and the mantissas and their clamps are ready from cycle 9.
module dsd_qr_filter
  import dsd_pkg::*;
  import dsd_qr_pkg::*;
(
    input  logic                         clk,
    input  logic                         step_en,
    input  logic        [   CYCLE_W-1:0] cycle,
    input  ecplx_t      [    MAX_RX-1:0] row,
    input  logic        [          15:0] recip,
    input  logic signed [           7:0] base,
    output cplx16_t     [    MAX_RX-1:0] filt,
    output logic        [FILT_EXP_W-1:0] filt_exp,
    output logic                         clipped
);

  localparam int FILT_MULTS = 2 * RX_LANES;

  typedef logic signed [34:0] scaled_t;
  typedef logic signed [26:0] scaled_part_t;
  typedef logic signed [SUBST_W-1:0] ecomp_t;

  logic         [   CYCLE_W-1:0]            cycle_next;
  logic         [          15:0]            recip_q;
  logic         [FILT_MULTS-1:0][3:0]       item_q;
  ecomp_t       [FILT_MULTS-1:0]            operand_q;
  scaled_part_t [FILT_MULTS-1:0]            scaled_high_q;
  scaled_part_t [FILT_MULTS-1:0]            scaled_low_q;
  logic         [FILT_MULTS-1:0][3:0]       scaled_item_q;
  scaled_t      [    MAX_RX-1:0][1:0]       scaled_q;
  logic         [           5:0]            scaled_len_q;
  logic         [           5:0]            row_shift_q;
  logic         [           5:0]            mant_shift_q;
  logic         [          34:0]            magnitude_or;
  logic         [    MAX_RX-1:0][1:0]       mant_high_q;
  logic         [    MAX_RX-1:0][1:0]       mant_low_q;
  logic         [    MAX_RX-1:0][1:0][17:0] mant_halves_q;

  assign cycle_next = cycle + 1'b1;

  // Operands, picked a cycle ahead of their products so that the pick from the frame's
  // cycle count stays off the multipliers' path
  always_ff @(posedge clk) begin
    if (step_en) begin
      if (cycle == 4'd0) recip_q <= recip;
      for (int u = 0; u < FILT_MULTS; u++) begin
        logic [3:0] item;
        item = 4'((int'(cycle_next) - 1) * FILT_MULTS + u);
        item_q[u] <= item;
        operand_q[u] <= item[0] ? row[item[3:1]].im : row[item[3:1]].re;
      end
    end
  end

  always_comb begin
    magnitude_or = '0;
    for (int r = 0; r < MAX_RX; r++) begin
      for (int part = 0; part < 2; part++) begin
        if (scaled_q[r][part] < 0) magnitude_or |= 35'(-scaled_q[r][part]);
        else magnitude_or |= 35'(scaled_q[r][part]);
      end
    end
  end

  // Scale by the reciprocal in two halves of it and sum them a cycle later, find the row
  // shift, round the mantissas
  always_ff @(posedge clk) begin
    if (step_en) begin
      if (int'(cycle) >= 1 && int'(cycle) < 1 + MAX_RX * 2 / FILT_MULTS) begin
        for (int u = 0; u < FILT_MULTS; u++) begin
          scaled_item_q[u] <= item_q[u];
          scaled_high_q[u] <= operand_q[u] * $signed({1'b0, recip_q[15:8]});
          scaled_low_q[u]  <= operand_q[u] * $signed({1'b0, recip_q[7:0]});
        end
      end

      if (int'(cycle) >= 2 && int'(cycle) < 2 + MAX_RX * 2 / FILT_MULTS) begin
        for (int u = 0; u < FILT_MULTS; u++) begin
          scaled_q[scaled_item_q[u][3:1]][scaled_item_q[u][0]] <=
              (scaled_t'(scaled_high_q[u]) <<< 8) + scaled_t'(scaled_low_q[u]);
        end
      end

      if (cycle == 4'd6) begin
        scaled_len_q <= 6'(bit_length64(64'(magnitude_or)));
      end

      if (cycle == 4'd7) begin
        int shift;
        int mant_shift;
        shift = int'(base) - (int'(scaled_len_q) - 14);
        if (shift < 0) shift = 0;
        if (shift > 63) shift = 63;
        row_shift_q <= 6'(shift);

        // A left shift past 20 saturates every nonzero mantissa anyway, so it stops there.
        // The register holds the right shift of the mantissa moved up by 21 bits.
        mant_shift = int'(base) - shift;
        if (mant_shift < -20) mant_shift = -20;
        if (mant_shift > 40) mant_shift = 40;
        mant_shift_q <= 6'(20 + mant_shift);
      end

      // Mantissas over two cycles: twice the shifted value and its clamp, then the round
      if (cycle == 4'd8) begin
        for (int r = 0; r < MAX_RX; r++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [55:0] halves;
            halves = (56'(scaled_q[r][part]) <<< 21) >>> mant_shift_q;
            mant_high_q[r][part] <= halves >= 56'sd65535;
            mant_low_q[r][part] <= halves <= -56'sd65538;
            mant_halves_q[r][part] <= 18'(halves);
          end
        end
      end
    end
  end

  always_comb begin
    clipped = 1'b0;
    for (int r = 0; r < MAX_RX; r++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [15:0] mant;
        if (mant_high_q[r][part]) mant = 16'sh7FFF;
        else if (mant_low_q[r][part]) mant = -16'sh8000;
        else mant = 16'(($signed(mant_halves_q[r][part]) + 18'sd1) >>> 1);
        if (part == 0) filt[r].re = mant;
        else filt[r].im = mant;
        if (mant_high_q[r][part] || mant_low_q[r][part]) clipped = 1'b1;
      end
    end
  end

  assign filt_exp = row_shift_q;

endmodule
