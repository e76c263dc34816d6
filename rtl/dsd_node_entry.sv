// Entry of a level: the shifted centre, the per-axis zigzags around it and their terms.
// The third stage multiplies the centre by the level factor, which is the one multiply of
// that stage, and takes the nearest index and the first direction straight from the
// product's upper bits. The fourth stage squares the next node's offset from the
// unshifted centre into the two axis terms of its metric, lists the first K values of
// each zigzag and forms their offsets from the shifted centre, which the first stage of
// the next pass squares into the order terms of the new frontier.
module dsd_node_entry
  import dsd_pkg::*;
  import dsd_engine_pkg::*;
(
    input  centre_t                zigzag_centre_p2,
    input  logic    [FACTOR_W-1:0] zigzag_factor_p2,
    input  mod_e                   zigzag_mod_p2,
    output shift_t                 zigzag_shift_p2,
    output zigzag_t                zigzag_re_p2,
    output zigzag_t                zigzag_im_p2,

    input  centre_t                                      term_centre_p3,
    input  shift_t                                       term_shift_p3,
    input  zigzag_t                                      term_re_p3,
    input  zigzag_t                                      term_im_p3,
    input  mod_e                                         term_mod_p3,
    input  logic                                         term_head_p3,
    input  error_t                                       term_head_error_p3,
    output frontier_t                                    front_p3,
    output point_t                                       nearest_p3,
    output logic      [1:0][DIST_W-1:0]                  next_term_p3,
    output logic      [1:0][ K_MAX-1:0][ORDER_ERR_W-1:0] order_error_p3,

    input  logic [1:0][K_MAX-1:0][ORDER_ERR_W-1:0] order_error_p0,
    output logic [1:0][K_MAX-1:0][    ORDER_W-1:0] order_term_p0
);

  localparam int PRODUCT_W = CENTRE_W + FACTOR_W + 1;
  localparam int COARSE_W = PRODUCT_W - FACTOR_FRAC - COORD_FRAC;

  // c·f, exact
  function automatic logic signed [PRODUCT_W-1:0] product_of(
      input logic signed [CENTRE_W-1:0] centre, input logic [FACTOR_W-1:0] factor);
    return PRODUCT_W'(centre) * $signed({1'b0, factor});
  endfunction

  // c' = clamp((c·f) >> 11)
  function automatic logic signed [SHIFT_W-1:0] shift_of(
      input logic signed [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W-FACTOR_FRAC-1:0] scaled;
    scaled = (PRODUCT_W - FACTOR_FRAC)'(product >>> FACTOR_FRAC);
    if (scaled < -(PRODUCT_W - FACTOR_FRAC)'(1 << (SHIFT_W - 1))) begin
      return {1'b1, {(SHIFT_W - 1) {1'b0}}};
    end
    if (scaled > (PRODUCT_W - FACTOR_FRAC)'((1 << (SHIFT_W - 1)) - 1)) begin
      return {1'b0, {(SHIFT_W - 1) {1'b1}}};
    end
    return scaled[SHIFT_W-1:0];
  endfunction

  // The nearest index and the first direction depend on floor(c'/2^10) = (c·f) >> 21
  // alone, also where c' saturates, because the saturation lies far outside every grid.
  // Within the grid (|floor(c'/2^10)| < L) a0 is that value plus L, halved, and its low bit
  // says up or down. With L a power of two this is bit selection.
  // verilator lint_off UNUSEDSIGNAL
  function automatic zigzag_t axis_zigzag(input logic signed [PRODUCT_W-1:0] product,
                                          input mod_e mod);
    // verilator lint_on UNUSEDSIGNAL
    zigzag_t zz;
    logic [COARSE_W-1:0] coarse;
    logic sign;
    logic high;
    logic low;
    coarse = product[PRODUCT_W-1:FACTOR_FRAC+COORD_FRAC];
    sign   = coarse[COARSE_W-1];
    case (mod)
      MOD_QPSK: begin
        high = !sign && (coarse[COARSE_W-1:1] != '0);
        low = sign && (coarse[COARSE_W-1:1] != '1);
        zz.index = {3'b000, ~coarse[1]};
      end
      MOD_16QAM: begin
        high = !sign && (coarse[COARSE_W-1:2] != '0);
        low = sign && (coarse[COARSE_W-1:2] != '1);
        zz.index = {2'b00, ~coarse[2], coarse[1]};
      end
      MOD_64QAM: begin
        high = !sign && (coarse[COARSE_W-1:3] != '0);
        low = sign && (coarse[COARSE_W-1:3] != '1);
        zz.index = {1'b0, ~coarse[3], coarse[2:1]};
      end
      default: begin
        high = !sign && (coarse[COARSE_W-1:4] != '0);
        low = sign && (coarse[COARSE_W-1:4] != '1);
        zz.index = {~coarse[4], coarse[3:1]};
      end
    endcase
    zz.up = coarse[0];
    if (low) begin
      zz.index = '0;
      zz.up = 1'b0;
    end else if (high) begin
      zz.index = 4'(axis_side(mod) - 1);
      zz.up = 1'b1;
    end
    return zz;
  endfunction

  // Value 2a - L + 1 of index a
  function automatic logic signed [VALUE_W-1:0] index_value(input logic [3:0] index,
                                                            input mod_e mod);
    case (mod)
      MOD_QPSK:  return {{4{~index[0]}}, 1'b1};
      MOD_16QAM: return {{3{~index[1]}}, index[0], 1'b1};
      MOD_64QAM: return {{2{~index[2]}}, index[1:0], 1'b1};
      default:   return {~index[3], index[2:0], 1'b1};
    endcase
  endfunction

  // First K values of the zigzag, skipping indices off the grid
  function automatic logic [K_MAX-1:0][VALUE_W-1:0] axis_values(input zigzag_t zz, input mod_e mod);
    logic [K_MAX-1:0][VALUE_W-1:0] value;
    logic [3:0] far;
    logic [1:0] room_up;
    logic [1:0] room_down;
    logic signed [VALUE_W-1:0] near_value;
    logic signed [2:0] step;
    logic fits;
    int filled;
    int limit;
    value = '0;
    case (mod)
      MOD_QPSK:  far = {3'b000, ~zz.index[0]};
      MOD_16QAM: far = {2'b00, ~zz.index[1:0]};
      MOD_64QAM: far = {1'b0, ~zz.index[2:0]};
      default:   far = ~zz.index;
    endcase
    room_up = (far[3:2] != '0) ? 2'd3 : far[1:0];
    room_down = (zz.index[3:2] != '0) ? 2'd3 : zz.index[1:0];
    near_value = index_value(zz.index, mod);
    limit = int'(cand_count(mod));
    filled = 0;
    for (int s = 0; s < 7; s++) begin
      case (s)
        0: step = 3'sd0;
        1: step = zz.up ? 3'sd1 : -3'sd1;
        2: step = zz.up ? -3'sd1 : 3'sd1;
        3: step = zz.up ? 3'sd2 : -3'sd2;
        4: step = zz.up ? -3'sd2 : 3'sd2;
        5: step = zz.up ? 3'sd3 : -3'sd3;
        default: step = zz.up ? -3'sd3 : 3'sd3;
      endcase
      fits = (step >= 0) ?
          ($unsigned(step) <= {1'b0, room_up}) : ($unsigned(-step) <= {1'b0, room_down});
      if (fits && (filled < limit)) begin
        value[filled] = $unsigned(near_value + (VALUE_W'(step) <<< 1));
        filled++;
      end
    end
    return value;
  endfunction

  logic signed [PRODUCT_W-1:0] product_re_p2;
  logic signed [PRODUCT_W-1:0] product_im_p2;

  assign product_re_p2 = product_of(zigzag_centre_p2.re, zigzag_factor_p2);
  assign product_im_p2 = product_of(zigzag_centre_p2.im, zigzag_factor_p2);
  assign zigzag_shift_p2.re = shift_of(product_re_p2);
  assign zigzag_shift_p2.im = shift_of(product_im_p2);
  assign zigzag_re_p2 = axis_zigzag(product_re_p2, zigzag_mod_p2);
  assign zigzag_im_p2 = axis_zigzag(product_im_p2, zigzag_mod_p2);


  // New frontier: pointers cleared, the nearest cell at the head. The order terms join
  // in the next stage.
  logic [K_MAX-1:0][VALUE_W-1:0] values_re_p3;
  logic [K_MAX-1:0][VALUE_W-1:0] values_im_p3;

  assign values_re_p3  = axis_values(term_re_p3, term_mod_p3);
  assign values_im_p3  = axis_values(term_im_p3, term_mod_p3);
  assign nearest_p3.re = index_value(term_re_p3.index, term_mod_p3);
  assign nearest_p3.im = index_value(term_im_p3.index, term_mod_p3);

  always_comb begin
    front_p3            = '0;
    front_p3.axis_re    = values_re_p3;
    front_p3.axis_im    = values_im_p3;
    front_p3.head_valid = 1'b1;
    front_p3.head_row   = '0;
    front_p3.head_col   = '0;
    for (int j = 0; j < K_MAX; j++) begin
      order_error_p3[0][j] = shift_error(term_shift_p3.re, $signed(values_re_p3[j]));
      order_error_p3[1][j] = shift_error(term_shift_p3.im, $signed(values_im_p3[j]));
    end
  end

  // Metric terms of the next node, the nearest point of an entered level or a head
  error_t next_error;

  always_comb begin
    if (term_head_p3) begin
      next_error = term_head_error_p3;
    end else begin
      next_error.re = centre_error(term_centre_p3.re, nearest_p3.re);
      next_error.im = centre_error(term_centre_p3.im, nearest_p3.im);
    end
    next_term_p3[0] = metric_term(next_error.re);
    next_term_p3[1] = metric_term(next_error.im);
  end

  // Order terms of the frontier entered in the last pass
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int j = 0; j < K_MAX; j++) begin
        order_term_p0[a][j] = order_term($signed(order_error_p0[a][j]));
      end
    end
  end

endmodule
