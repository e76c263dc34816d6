// Reciprocal square root by digit recurrence: the largest rho with rho^2 * m <= 2^46.
// The mantissa is taken in cycle START. Bits 15 and 14 of rho are fixed (2^15 <= rho <=
// 46340) and bit 13 is a comparison of m with a constant, so cycle START + 1 loads the
// recurrence for bit 12, bits 12 to 1 take one cycle each after it, and bit 0 is read
// from the stable registers. The result can be read at any later cycle of the frame, and
// a held frame repeats nothing.
module dsd_qr_rsqrt
  import dsd_qr_pkg::*;
#(
    parameter int START = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               step_en,
    input  logic [CYCLE_W-1:0] cycle,
    input  logic [       15:0] mant,
    output logic [       15:0] rho
);

  localparam int STEPS = 12;
  localparam int SUM_W = 33;
  localparam logic [15:0] BIT13_LIMIT = 16'd41943;

  typedef logic [SUM_W-1:0] sum_t;

  // For bit k, with R = (2^46 - rho^2 m) / 2^2k and B = (4 (rho >> (k+1)) + 1) m, the
  // registers hold the trial T = R - B and the two terms U = 2B + 3m and D = 2B + m.
  // The bit is the sign of T, a register, and the next T is 4T - U when it is set and
  // 4T + D otherwise, so a step is one add behind a register-driven select. T stays
  // within 33 signed bits for every mantissa from 2^15 to 2^16 - 1, so all three are
  // kept modulo 2^33.
  logic [       15:0] mant_q;
  sum_t               mant3_q;
  logic [       15:0] rho_q;
  logic [       15:0] bit_q;
  sum_t               trial_q;
  sum_t               up_q;
  sum_t               down_q;
  logic               take;
  logic               load;
  logic               active;
  logic               set;
  logic [CYCLE_W-1:0] cycle_next;

  // Step of the next cycle, decoded a cycle ahead
  assign cycle_next = cycle + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take   <= (START == 0);
      load   <= 1'b0;
      active <= 1'b0;
    end else if (step_en) begin
      take   <= (cycle_next == CYCLE_W'(START));
      load   <= (int'(cycle_next) - START == 1);
      active <= (int'(cycle_next) - START >= 2) && (int'(cycle_next) - START < 2 + STEPS);
    end
  end

  function automatic sum_t times(input logic [15:0] m, input int factor);
    return sum_t'(m) * sum_t'(factor);
  endfunction

  assign set = !trial_q[SUM_W-1];

  always_ff @(posedge clk) begin
    if (step_en && take) begin
      mant_q <= mant;
    end

    // Bit 13 is set when 25m <= 2^20
    if (step_en && load) begin
      bit_q   <= 16'h1000;
      mant3_q <= times(mant_q, 3);
      if (mant_q <= BIT13_LIMIT) begin
        rho_q   <= 16'hA000;
        trial_q <= sum_t'(1 << 22) - times(mant_q, 121);
        up_q    <= times(mant_q, 45);
        down_q  <= times(mant_q, 43);
      end else begin
        rho_q   <= 16'h8000;
        trial_q <= sum_t'(1 << 22) - times(mant_q, 81);
        up_q    <= times(mant_q, 37);
        down_q  <= times(mant_q, 35);
      end
    end else if (step_en && active) begin
      bit_q <= bit_q >> 1;
      if (set) begin
        rho_q   <= rho_q | bit_q;
        trial_q <= (trial_q << 2) - up_q;
        up_q    <= (up_q << 1) + mant3_q;
        down_q  <= (up_q << 1) + sum_t'(mant_q);
      end else begin
        trial_q <= (trial_q << 2) + down_q;
        up_q    <= (down_q << 1) - sum_t'(mant_q);
        down_q  <= (down_q << 1) - mant3_q;
      end
    end
  end

  // Bit 0
  assign rho = rho_q | {15'd0, set};

endmodule
