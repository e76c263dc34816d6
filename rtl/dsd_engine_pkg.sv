// Context record, node record and symbol tables of the detection engine
package dsd_engine_pkg;

  import dsd_pkg::*;

  localparam int STAGES = 4;
  localparam int LEVEL_W = 2;
  localparam int VALUE_W = 5;
  localparam int DIST_W = 16;
  localparam int CENTRE_W = 16;
  localparam int ERR_W = 17;
  localparam int SHIFT_W = 20;
  localparam int ORDER_ERR_W = 21;
  localparam int ORDER_W = 22;
  localparam int ORDER_DIST_W = 23;
  localparam int ENERGY_SUM_W = ENERGY_W + 1;
  localparam int TERM_SHIFT = 14;
  localparam int ORDER_SHIFT = 16;
  localparam int CENTRE_MARGIN = 8;
  localparam int INC_W = 25;
  localparam int ACC_W = 24;
  localparam int PROD_W = 21;
  localparam int PTR_W = 3;
  localparam int CAND_W = 2;
  localparam int QIDX_W = 3;
  localparam int COUNT_W = 4;
  localparam int K_MAX = AXIS_CAND_MAX;
  localparam int Q_MAX = BITS_MAX;
  localparam int AXIS_BITS_MAX = BITS_MAX / 2;
  localparam logic [DIST_W-1:0] DIST_MAX = '1;
  localparam logic [ORDER_W-1:0] ORDER_MAX = '1;

  typedef enum logic [2:0] {
    CTX_IDLE    = 3'd0,
    CTX_ENTRY   = 3'd1,
    CTX_SEARCH  = 3'd2,
    CTX_RANK    = 3'd3,
    CTX_COUNTER = 3'd4,
    CTX_DONE    = 3'd5
  } ctx_state_e;

  // What the third stage issues next
  typedef enum logic [2:0] {
    ACT_NONE   = 3'd0,
    ACT_ENTER  = 3'd1,
    ACT_HEAD   = 3'd2,
    ACT_PICK   = 3'd3,
    ACT_FRESH  = 3'd4,
    ACT_RANK   = 3'd5,
    ACT_S1_END = 3'd6,
    ACT_DONE   = 3'd7
  } action_e;

  typedef struct packed {
    logic signed [VALUE_W-1:0] im;
    logic signed [VALUE_W-1:0] re;
  } point_t;

  typedef struct packed {
    logic signed [CENTRE_W-1:0] im;
    logic signed [CENTRE_W-1:0] re;
  } centre_t;

  // Shifted centre c', used for the child order only
  typedef struct packed {
    logic signed [SHIFT_W-1:0] im;
    logic signed [SHIFT_W-1:0] re;
  } shift_t;

  // Offset of a point from the centre, both axes
  typedef struct packed {
    logic signed [ERR_W-1:0] im;
    logic signed [ERR_W-1:0] re;
  } error_t;

  // Bounded Schnorr-Euchner frontier of one level, ordered by D'
  typedef struct packed {
    logic [K_MAX-1:0][VALUE_W-1:0] axis_re;
    logic [K_MAX-1:0][VALUE_W-1:0] axis_im;
    logic [K_MAX-1:0][ORDER_W-1:0] order_re;
    logic [K_MAX-1:0][ORDER_W-1:0] order_im;
    logic [K_MAX-1:0][PTR_W-1:0]   ptr;
    logic                          head_valid;
    logic [CAND_W-1:0]             head_row;
    logic [CAND_W-1:0]             head_col;
  } frontier_t;

  typedef struct packed {
    logic [LEVEL_W-1:0]     level;
    point_t                 x;
    logic [WEIGHT_W-1:0]    weight;
    logic [1:0][DIST_W-1:0] term;
    logic [METRIC_W-1:0]    parent;
    logic [METRIC_W-1:0]    diff;
    logic                   test;
    logic                   from_head;
  } node_t;

  // One context; the four of them circulate through the four stages
  typedef struct packed {
    ctx_state_e                                       state;
    logic [1:0]                                       id;
    task_t                                            re;
    logic [CAP_W-1:0]                                 visits;
    node_t                                            next;
    frontier_t [MAX_LAYERS-1:0]                       front;
    point_t [MAX_LAYERS-1:0]                          path;
    centre_t [MAX_LAYERS-1:0]                         centre;
    shift_t [MAX_LAYERS-1:0]                          shift;
    logic [MAX_LAYERS-1:0][METRIC_W-1:0]              pm;
    logic [MAX_LAYERS-1:0][METRIC_W-1:0]              diff;
    logic                                             have_leaf;
    logic [METRIC_W-1:0]                              radius;
    point_t [MAX_LAYERS-1:0]                          best;
    centre_t [MAX_LAYERS-1:0]                         best_centre;
    shift_t [MAX_LAYERS-1:0]                          best_shift;
    logic [MAX_LAYERS-1:0][METRIC_W-1:0]              best_pm;
    logic                                             s1_cap_hit;
    logic                                             s2_cap_hit;
    logic                                             counter_beat_ml;
    logic [CAP_W-1:0]                                 prunes;
    logic [METRIC_W-1:0]                              thr;
    logic [LEVEL_W-1:0]                               s2_level;
    logic [Q_MAX-1:0][ORDER_DIST_W-1:0]               rank_dist;
    logic [Q_MAX-1:0][DIST_W-1:0]                     rank_metric;
    logic [Q_MAX-1:0][VALUE_W-1:0]                    rank_value;
    logic [Q_MAX-1:0]                                 rank_used;
    logic [COUNT_W-1:0]                               started;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0][DELTA_W-1:0] delta;
  } ctx_t;

  // Start of the per-axis zigzag of a newly entered level
  typedef struct packed {
    logic [3:0] index;
    logic       up;
  } zigzag_t;

  // Stage-2 ranking of one level: order score, metric distance and flipped value per bit
  typedef struct packed {
    logic [Q_MAX-1:0][ORDER_DIST_W-1:0] distance;
    logic [Q_MAX-1:0][DIST_W-1:0]       metric;
    logic [Q_MAX-1:0][VALUE_W-1:0]      value;
  } rank_t;

  // Side record that travels with a context through one pass
  typedef struct packed {
    logic                                   issue;
    logic                                   entry;
    logic [LEVEL_W-1:0]                     entry_level;
    node_t                                  node;
    logic [INC_W-1:0]                       inc;
    logic [METRIC_W-1:0]                    metric;
    logic                                   pass;
    logic [MAX_LAYERS-2:0][3:0][PROD_W-1:0] prod;
    logic [FACTOR_W-1:0]                    entry_factor;
    mod_e                                   entry_mod;
    centre_t                                entry_centre;
    shift_t                                 entry_shift;
    zigzag_t                                zz_re;
    zigzag_t                                zz_im;
    error_t                                 error;
    logic [1:0][K_MAX-1:0][ORDER_ERR_W-1:0] order_error;
    logic [K_MAX-1:0][ORDER_DIST_W-1:0]     head_cand;
    logic [K_MAX-1:0]                       head_elig;
    logic [Q_MAX-1:0][ERR_W-1:0]            rank_err;
    logic [1:0][ERR_W-1:0]                  rank_err_hat;
    logic [Q_MAX-1:0][ORDER_ERR_W-1:0]      rank_order_err;
    logic [1:0][ORDER_ERR_W-1:0]            rank_order_err_hat;
    logic [Q_MAX-1:0][DIST_W-1:0]           rank_term;
    logic [1:0][DIST_W-1:0]                 rank_term_hat;
    logic [Q_MAX-1:0][ORDER_W-1:0]          rank_order_term;
    logic [1:0][ORDER_W-1:0]                rank_order_term_hat;
    rank_t                                  rank;
    action_e                                action;
    logic [LEVEL_W-1:0]                     action_level;
    logic                                   finished;
    logic [LEVEL_W-1:0]                     counter_level;
    logic [Q_MAX/2-1:0]                     pair_avail;
    logic [Q_MAX/2-1:0][QIDX_W-1:0]         pair_index;
    logic [Q_MAX/2-1:0][ORDER_DIST_W-1:0]   pair_dist;
    logic [DELTA_W-1:0]                     gain;
  } side_t;

  // Grid side and axis candidates of a modulation
  function automatic int axis_side(input mod_e mod);
    return 2 << int'(mod);
  endfunction

  function automatic logic [2:0] cand_count(input mod_e mod);
    return (mod == MOD_QPSK) ? 3'd2 : 3'd4;
  endfunction

  // Centre clamp at (L+8)·2^10, nine units beyond the edge points
  function automatic logic signed [CENTRE_W-1:0] centre_limit(input mod_e mod);
    return CENTRE_W'((axis_side(mod) + CENTRE_MARGIN) << COORD_FRAC);
  endfunction

  // Energy term of one axis, round(2^6·α²·((L-1)² - v²))
  function automatic logic [ENERGY_W-1:0] axis_energy(input logic signed [VALUE_W-1:0] value,
                                                      input mod_e mod);
    logic [ VALUE_W-1:0] mag;
    logic [ENERGY_W-1:0] energy;
    mag = $unsigned(value[VALUE_W-1] ? -value : value);
    energy = '0;
    case (mod)
      MOD_16QAM: energy = (mag == 5'd1) ? 7'd51 : 7'd0;
      MOD_64QAM: begin
        case (mag)
          5'd1: energy = 7'd73;
          5'd3: energy = 7'd61;
          5'd5: energy = 7'd37;
          default: energy = 7'd0;
        endcase
      end
      MOD_256QAM: begin
        case (mag)
          5'd1: energy = 7'd84;
          5'd3: energy = 7'd81;
          5'd5: energy = 7'd75;
          5'd7: energy = 7'd66;
          5'd9: energy = 7'd54;
          5'd11: energy = 7'd39;
          5'd13: energy = 7'd21;
          default: energy = 7'd0;
        endcase
      end
      default:   energy = '0;
    endcase
    return energy;
  endfunction

  function automatic logic [ENERGY_SUM_W-1:0] point_energy(input point_t x, input mod_e mod);
    return ENERGY_SUM_W'(axis_energy(x.re, mod)) + ENERGY_SUM_W'(axis_energy(x.im, mod));
  endfunction

  // Axis term of the metric, min(floor(e²/2^14), 2^16-1). The square is taken of the
  // one's complement m of a negative e, with |e|² = m² + 2m + 1 folded into the same
  // product sum, so that no increment sits in front of the multiply.
  function automatic logic [DIST_W-1:0] metric_term(input logic signed [ERR_W-1:0] err);
    logic sign;
    logic [ERR_W-2:0] ones;
    logic [ERR_W-3:0] low;
    logic [2*(ERR_W-2)-1:0] square;
    sign = err[ERR_W-1];
    ones = err[ERR_W-2:0] ^ {(ERR_W - 1) {sign}};
    low = ones[ERR_W-3:0];
    square = (2 * (ERR_W - 2))'(low) * (2 * (ERR_W - 2))'(low)
        + (sign ? (2 * (ERR_W - 2))'({low, 1'b1}) : '0);
    if (ones[ERR_W-2] || (sign && (&low))) begin
      return DIST_MAX;
    end
    return DIST_W'(square >> TERM_SHIFT);
  endfunction

  // Order term, min(floor(e'²/2^16), 2^22-1), squared in the same way
  function automatic logic [ORDER_W-1:0] order_term(input logic signed [ORDER_ERR_W-1:0] err);
    logic sign;
    logic [ORDER_ERR_W-2:0] ones;
    logic [ORDER_ERR_W-3:0] low;
    logic [2*(ORDER_ERR_W-2)-1:0] square;
    sign = err[ORDER_ERR_W-1];
    ones = err[ORDER_ERR_W-2:0] ^ {(ORDER_ERR_W - 1) {sign}};
    low = ones[ORDER_ERR_W-3:0];
    square = (2 * (ORDER_ERR_W - 2))'(low) * (2 * (ORDER_ERR_W - 2))'(low)
        + (sign ? (2 * (ORDER_ERR_W - 2))'({low, 1'b1}) : '0);
    if (ones[ORDER_ERR_W-2] || (sign && (&low))) begin
      return ORDER_MAX;
    end
    return ORDER_W'(square >> ORDER_SHIFT);
  endfunction

  function automatic logic [ORDER_DIST_W-1:0] order_sum(input logic [ORDER_W-1:0] a,
                                                        input logic [ORDER_W-1:0] b);
    return {1'b0, a} + {1'b0, b};
  endfunction

  // Offsets of the grid value v from a centre, c - v·2^10
  function automatic logic signed [ERR_W-1:0] centre_error(input logic signed [CENTRE_W-1:0] centre,
                                                           input logic signed [VALUE_W-1:0] value);
    return ERR_W'(centre) - (ERR_W'(value) <<< COORD_FRAC);
  endfunction

  function automatic logic signed [ORDER_ERR_W-1:0] shift_error(
      input logic signed [SHIFT_W-1:0] shift, input logic signed [VALUE_W-1:0] value);
    return ORDER_ERR_W'(shift) - (ORDER_ERR_W'(value) <<< COORD_FRAC);
  endfunction

  // TS 38.211 axis value from its bits, g0 (sign) at bit 0
  function automatic logic signed [VALUE_W-1:0] axis_value(input logic [AXIS_BITS_MAX-1:0] g,
                                                           input mod_e mod);
    logic [VALUE_W-1:0] mag;
    logic [2:0] low;
    low = g[3:1];
    case (mod)
      MOD_QPSK:  mag = 5'd1;
      MOD_16QAM: mag = g[1] ? 5'd3 : 5'd1;
      MOD_64QAM: begin
        case (g[2:1])
          2'b00:   mag = 5'd3;
          2'b10:   mag = 5'd1;
          2'b01:   mag = 5'd5;
          default: mag = 5'd7;
        endcase
      end
      MOD_256QAM: begin
        case (low)
          3'b000:  mag = 5'd5;
          3'b100:  mag = 5'd7;
          3'b010:  mag = 5'd3;
          3'b110:  mag = 5'd1;
          3'b001:  mag = 5'd11;
          3'b101:  mag = 5'd9;
          3'b011:  mag = 5'd13;
          default: mag = 5'd15;
        endcase
      end
      default:   mag = 5'd1;
    endcase
    return g[0] ? -$signed(mag) : $signed(mag);
  endfunction

  // Inverse of axis_value
  function automatic logic [AXIS_BITS_MAX-1:0] axis_label(input logic signed [VALUE_W-1:0] value,
                                                          input mod_e mod);
    logic [VALUE_W-1:0] mag;
    logic [AXIS_BITS_MAX-1:0] g;
    mag = $unsigned(value[VALUE_W-1] ? -value : value);
    g = '0;
    g[0] = value[VALUE_W-1];
    case (mod)
      MOD_QPSK:  ;
      MOD_16QAM: g[1] = (mag == 5'd3);
      MOD_64QAM: begin
        case (mag)
          5'd1: g[2:1] = 2'b10;
          5'd3: g[2:1] = 2'b00;
          5'd5: g[2:1] = 2'b01;
          default: g[2:1] = 2'b11;
        endcase
      end
      MOD_256QAM: begin
        case (mag)
          5'd1: g[3:1] = 3'b110;
          5'd3: g[3:1] = 3'b010;
          5'd5: g[3:1] = 3'b000;
          5'd7: g[3:1] = 3'b100;
          5'd9: g[3:1] = 3'b101;
          5'd11: g[3:1] = 3'b001;
          5'd13: g[3:1] = 3'b011;
          default: g[3:1] = 3'b111;
        endcase
      end
      default:   ;
    endcase
    return g;
  endfunction

  // Symbol label, I bits at even and Q bits at odd positions
  function automatic logic [BITS_MAX-1:0] point_label(input point_t x, input mod_e mod);
    logic [AXIS_BITS_MAX-1:0] g_re;
    logic [AXIS_BITS_MAX-1:0] g_im;
    logic [BITS_MAX-1:0] label;
    g_re = axis_label(x.re, mod);
    g_im = axis_label(x.im, mod);
    for (int j = 0; j < AXIS_BITS_MAX; j++) begin
      label[2*j]   = g_re[j];
      label[2*j+1] = g_im[j];
    end
    return label;
  endfunction

  function automatic logic [METRIC_W-1:0] sat_add(input logic [METRIC_W-1:0] a,
                                                  input logic [INC_W-1:0] b);
    logic [INC_W:0] sum;
    sum = {2'b00, a} + {1'b0, b};
    return (sum > (INC_W + 1)'(METRIC_MAX)) ? METRIC_MAX : sum[METRIC_W-1:0];
  endfunction

  function automatic logic [DIST_W-1:0] dist_sum(input logic [DIST_W-1:0] a,
                                                 input logic [DIST_W-1:0] b);
    logic [DIST_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[DIST_W] ? DIST_MAX : sum[DIST_W-1:0];
  endfunction

  // Parent metric of a node at a level, zero at the root
  function automatic logic [METRIC_W-1:0] parent_of(input logic [MAX_LAYERS-1:0][METRIC_W-1:0] pm,
                                                    input logic [LEVEL_W-1:0] level,
                                                    input logic [2:0] nt);
    logic [LEVEL_W:0] up;
    up = {1'b0, level} + 1'b1;
    return ({1'b0, up} >= {1'b0, nt}) ? '0 : pm[up[LEVEL_W-1:0]];
  endfunction

endpackage
