// e + a*b + c*d, with either product negated, exact, in three pipeline stages. Every
// operand is split into a signed upper part and an unsigned lower part, so that the
// first stage holds only multipliers of at most 17x9 bits. The second stage adds all
// terms below bit LOW_W and keeps the parts above it, and the third adds those with the
// carry, so that no stage holds a carry chain much longer than 32 bits. A negated product
// is taken as ~a * b + b: the caller registers a (or c) already inverted and raises its
// negate flag, and b is added back in the second stage. Neither the flag nor a one's
// complement of the products then sits on the multiplier path.
module dsd_qr_dot2 (
    input  logic               clk,
    input  logic               step_en,
    input  logic signed [31:0] a,
    input  logic signed [22:0] b,
    input  logic signed [31:0] c,
    input  logic signed [22:0] d,
    input  logic signed [56:0] addend,
    input  logic               negate_ab,
    input  logic               negate_cd,
    output logic signed [56:0] result
);

  localparam int WIDE_SPLIT = 16;
  localparam int NARROW_SPLIT = 8;
  localparam int NARROW_PARTS = 3;
  localparam int SUM_W = 57;
  localparam int LOW_W = 29;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int LOW_SUM_W = LOW_W + 5;

  typedef logic signed [25:0] partial_t;
  typedef logic signed [HIGH_W-1:0] high_t;

  partial_t    [          1:0][NARROW_PARTS-1:0] ab_p1;
  partial_t    [          1:0][NARROW_PARTS-1:0] cd_p1;
  logic signed [         22:0]                   b_back_p1;
  logic signed [         22:0]                   d_back_p1;
  logic signed [    SUM_W-1:0]                   addend_p1;

  high_t       [          1:0][NARROW_PARTS-1:0] ab_high_p2;
  high_t       [          1:0][NARROW_PARTS-1:0] cd_high_p2;
  high_t                                         back_high_p2;
  high_t                                         addend_high_p2;
  logic        [LOW_SUM_W-1:0]                   low_sum_p2;

  function automatic logic signed [16:0] wide_part(input logic signed [31:0] x, input logic high);
    if (high) return 17'($signed(x[31:WIDE_SPLIT]));
    return $signed({1'b0, x[WIDE_SPLIT-1:0]});
  endfunction

  function automatic logic signed [8:0] narrow_part(input logic signed [22:0] x, input int part);
    if (part == NARROW_PARTS - 1) return 9'($signed(x[22:NARROW_SPLIT*(NARROW_PARTS-1)]));
    return $signed({1'b0, x[part*NARROW_SPLIT+:NARROW_SPLIT]});
  endfunction

  function automatic int offset(input int i, input int j);
    return i * WIDE_SPLIT + j * NARROW_SPLIT;
  endfunction

  // Partial products
  always_ff @(posedge clk) begin
    if (step_en) begin
      addend_p1 <= addend;
      b_back_p1 <= negate_ab ? b : '0;
      d_back_p1 <= negate_cd ? d : '0;
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < NARROW_PARTS; j++) begin
          ab_p1[i][j] <= wide_part(a, i[0]) * narrow_part(b, j);
          cd_p1[i][j] <= wide_part(c, i[0]) * narrow_part(d, j);
        end
      end
    end
  end

  // Low sum, upper parts kept
  always_ff @(posedge clk) begin
    if (step_en) begin
      logic [LOW_SUM_W-1:0] low;
      logic signed [SUM_W-1:0] b_term;
      logic signed [SUM_W-1:0] d_term;
      b_term = SUM_W'(b_back_p1);
      d_term = SUM_W'(d_back_p1);
      low = LOW_SUM_W'(addend_p1[LOW_W-1:0]) + LOW_SUM_W'(b_term[LOW_W-1:0]) +
          LOW_SUM_W'(d_term[LOW_W-1:0]);
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < NARROW_PARTS; j++) begin
          logic signed [SUM_W-1:0] ab_term;
          logic signed [SUM_W-1:0] cd_term;
          ab_term = SUM_W'(ab_p1[i][j]) <<< offset(i, j);
          cd_term = SUM_W'(cd_p1[i][j]) <<< offset(i, j);
          low += LOW_SUM_W'(ab_term[LOW_W-1:0]) + LOW_SUM_W'(cd_term[LOW_W-1:0]);
          ab_high_p2[i][j] <= HIGH_W'(ab_term >>> LOW_W);
          cd_high_p2[i][j] <= HIGH_W'(cd_term >>> LOW_W);
        end
      end
      low_sum_p2 <= low;
      back_high_p2 <= HIGH_W'(b_term >>> LOW_W) + HIGH_W'(d_term >>> LOW_W);
      addend_high_p2 <= HIGH_W'(addend_p1 >>> LOW_W);
    end
  end

  // High sum with the carry out of the low one
  always_ff @(posedge clk) begin
    if (step_en) begin
      high_t high;
      high = addend_high_p2 + back_high_p2 + HIGH_W'(low_sum_p2 >> LOW_W);
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < NARROW_PARTS; j++) high += ab_high_p2[i][j] + cd_high_p2[i][j];
      end
      result <= {high, low_sum_p2[LOW_W-1:0]};
    end
  end

endmodule
