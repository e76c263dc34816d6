// Internal formats and helpers of the QR unit
package dsd_qr_pkg;

  import dsd_pkg::*;

  localparam int FRAME_CYCLES = 16;
  localparam int CYCLE_W = 4;

  localparam int HP_W = 16;
  localparam int GRAM_W = 32;
  localparam int VHAT_W = 31;
  localparam int NOISE_W = 63;
  localparam int UBAR_W = 22;
  localparam int SUBST_W = 18;
  localparam int EXP_W = 6;
  localparam int LG_W = 6;
  localparam int NUM_PAIRS = 6;

  // Antenna lanes of the Gram, scale and filter arithmetic: lane b takes antennas 4b to 4b+3,
  // so a group at NR = 4 leaves lane 1 on zero rows
  localparam int RX_LANES = MAX_RX / RX_PER_BEAT;

  // Column normalisation per modulation e = 0 to 3: round(2^(16+e) alpha) and
  // round(2^(16+2e) alpha^2), with alpha = 1/sqrt(2), 1/sqrt(10), 1/sqrt(42), 1/sqrt(170)
  localparam logic [15:0] ALPHA_MANT[4] = '{16'd46341, 16'd41449, 16'd40450, 16'd40211};
  localparam logic [15:0] ALPHA_SQ[4] = '{16'd32768, 16'd26214, 16'd24966, 16'd24672};

  typedef logic signed [GRAM_W-1:0] gram_t;

  // Gram sums of one antenna lane, four antennas of products below 2^31 each
  localparam int LANE_SUM_W = 36;
  typedef logic signed [LANE_SUM_W-1:0] lane_sum_t;

  typedef struct packed {
    logic signed [GRAM_W-1:0] im;
    logic signed [GRAM_W-1:0] re;
  } gcplx_t;

  typedef struct packed {
    logic signed [UBAR_W-1:0] im;
    logic signed [UBAR_W-1:0] re;
  } ucplx_t;

  typedef struct packed {
    logic signed [SUBST_W-1:0] im;
    logic signed [SUBST_W-1:0] re;
  } ecplx_t;

  // One group on its way through the frames
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic last;
    logic nr8;
    logic [SYM_W-1:0] symbol;
    logic [PRB_W-1:0] prb;
    logic [SUB_W-1:0] sub;
    logic [ERASE_W-1:0] erase;
    logic bypass;
    logic [2:0] nt;
    logic [2:0] ns;
    logic interference;
    logic order_modified;
    mod_e [MAX_LAYERS-1:0] mod;
    logic [ILL_COND_W-1:0] ill;
    logic [SIGMA2_W-1:0] sigma2;
    cplx16_t [MAX_RX-1:0][MAX_LAYERS-1:0] h;
    logic [4:0] grid_shift;
    logic [15:0] noise_mant;
    logic signed [EXP_W-1:0] noise_exp;
    logic [15:0] noise_rho;
    logic [15:0] noise_recip;
    cplx16_t [MAX_RX-1:0][MAX_LAYERS-1:0] hp;
    logic [MAX_LAYERS-1:0][NOISE_W-1:0] noise;
    logic [LG_W-1:0] gram_len;
    gram_t [MAX_LAYERS-1:0] g_diag;
    gcplx_t [NUM_PAIRS-1:0] g_off;
    logic [MAX_LAYERS-1:0][VHAT_W-1:0] vhat;
    logic [MAX_LAYERS-1:0][1:0] orig;
    logic [MAX_LAYERS-1:0][1:0] perm;
    ucplx_t [MAX_LAYERS-2:0][MAX_LAYERS-1:0] ubar;
    cplx16_t [NUM_RBAR-1:0] rbar;
    ecplx_t [MAX_LAYERS-1:0][MAX_RX-1:0] subst;
    logic [GRAM_W-2:0] pivot_d;
    logic [15:0] pivot_mant;
    logic signed [EXP_W-1:0] pivot_exp;
    logic [15:0] pivot_rho;
    logic delta_positive;
    logic signed [EXP_W-1:0] delta_exp;
    logic [15:0] delta_rho;
    cplx16_t [MAX_LAYERS-1:0][MAX_RX-1:0] filt;
    logic [MAX_LAYERS-1:0][FILT_EXP_W-1:0] filt_exp;
    logic [MAX_LAYERS-1:0][WEIGHT_W-1:0] weight;
    logic [MAX_LAYERS-1:0][FACTOR_W-1:0] factor;
    logic ill_flag;
    logic num_flag;
    logic level_flag;
    logic [MAX_LAYERS-1:0] drop;
  } qr_state_t;

  // Highest-order modulation of a candidate set, or the layer's own when the set is empty
  function automatic mod_e finest_candidate(input logic [CAND_W-1:0] cand, input mod_e fallback);
    mod_e finest;
    finest = fallback;
    for (int m = 0; m < CAND_W; m++) begin
      if (cand[m]) finest = mod_e'(m);
    end
    return finest;
  endfunction

  // Index of the stored upper-triangle element (a, b), a < b
  function automatic int pair_index(input logic [1:0] a, input logic [1:0] b);
    return rbar_index(a, b);
  endfunction

  // Element (a, b) of the stored triangle, picked by comparing the pair's index with each
  // constant one, so that no index reaches past the array whatever a and b hold
  function automatic gcplx_t pair_read(input gcplx_t [NUM_PAIRS-1:0] off, input logic [1:0] a,
                                       input logic [1:0] b);
    gcplx_t element;
    element = off[NUM_PAIRS-1];
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (pair_index(a, b) == p) element = off[p];
    end
    return element;
  endfunction

  function automatic logic [6:0] bit_length64(input logic [63:0] x);
    logic [6:0] len;
    len = '0;
    for (int i = 0; i < 64; i++) begin
      if (x[i]) len = 7'(i + 1);
    end
    return len;
  endfunction

  // Arithmetic shift by a signed amount (left when positive), floor on the right
  function automatic logic signed [63:0] shift_signed(input logic signed [63:0] x,
                                                      input logic signed [7:0] amount);
    if (amount >= 0) return x <<< amount;
    return x >>> (-amount);
  endfunction

  // Round to nearest, half up, by a right shift of at least 0
  function automatic logic signed [63:0] round_shift(input logic signed [63:0] x,
                                                     input logic [6:0] amount);
    logic signed [63:0] half;
    if (amount == 0) return x;
    half = 64'sd1 <<< (amount - 1);
    return (x + half) >>> amount;
  endfunction

  function automatic logic signed [63:0] saturate(input logic signed [63:0] x, input int width);
    logic signed [63:0] hi;
    logic signed [63:0] lo;
    hi = (64'sd1 <<< (width - 1)) - 1;
    lo = -(64'sd1 <<< (width - 1));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  function automatic logic saturates(input logic signed [63:0] x, input int width);
    logic signed [63:0] hi;
    logic signed [63:0] lo;
    hi = (64'sd1 <<< (width - 1)) - 1;
    lo = -(64'sd1 <<< (width - 1));
    return (x > hi) || (x < lo);
  endfunction

  // Hermitian element (a, b), a != b, of the stored upper triangle
  function automatic gcplx_t gram_element(input gcplx_t [NUM_PAIRS-1:0] off, input logic [1:0] a,
                                          input logic [1:0] b);
    gcplx_t element;
    if (a < b) begin
      element = pair_read(off, a, b);
    end else begin
      element = pair_read(off, b, a);
      element.im = -element.im;
    end
    return element;
  endfunction

  // Drop position 0 after its Schur update, moving positions 1 to 3 down by one
  function automatic qr_state_t shift_down(input qr_state_t st);
    qr_state_t shifted;
    shifted = st;
    for (int a = 0; a < MAX_LAYERS - 1; a++) begin
      shifted.g_diag[a] = st.g_diag[a+1];
      shifted.vhat[a]   = st.vhat[a+1];
      shifted.orig[a]   = st.orig[a+1];
      for (int b = a + 1; b < MAX_LAYERS - 1; b++) begin
        shifted.g_off[pair_index(2'(a), 2'(b))] = st.g_off[pair_index(2'(a+1), 2'(b+1))];
      end
    end
    shifted.g_diag[MAX_LAYERS-1] = '0;
    shifted.vhat[MAX_LAYERS-1]   = '0;
    shifted.orig[MAX_LAYERS-1]   = '0;
    for (int a = 0; a < MAX_LAYERS - 1; a++) begin
      shifted.g_off[pair_index(2'(a), 2'(MAX_LAYERS-1))] = '0;
    end
    return shifted;
  endfunction

  // Position of the pivot of level k among the first count positions. All pairs are
  // compared at once, so the choice is one comparator deep: position a wins when it is
  // below every candidate before it and not above any candidate after it.
  function automatic logic [1:0] pivot_position(
      input gram_t [MAX_LAYERS-1:0] diag, input logic [MAX_LAYERS-1:0][1:0] orig,
      input logic [2:0] nt, input logic [2:0] ns, input logic order_modified, input logic [2:0] k);
    logic [1:0] pivot;
    logic [2:0] count;
    logic [MAX_LAYERS-1:0] candidate;
    logic [MAX_LAYERS-1:0] wins;
    logic [MAX_LAYERS-1:0][MAX_LAYERS-1:0] below;
    count = (k < nt) ? nt - k : 3'd0;
    for (int a = 0; a < MAX_LAYERS; a++) begin
      candidate[a] = (3'(a) < count) && (!order_modified || k >= ns || {1'b0, orig[a]} < ns);
      for (int b = 0; b < MAX_LAYERS; b++) begin
        below[a][b] = $signed(diag[a]) < $signed(diag[b]);
      end
    end
    for (int a = 0; a < MAX_LAYERS; a++) begin
      wins[a] = candidate[a];
      for (int b = 0; b < MAX_LAYERS; b++) begin
        if (b < a && candidate[b] && !below[a][b]) wins[a] = 1'b0;
        if (b > a && candidate[b] && below[b][a]) wins[a] = 1'b0;
      end
    end
    pivot = '0;
    for (int a = MAX_LAYERS - 1; a >= 0; a--) begin
      if (wins[a]) pivot = 2'(a);
    end
    return pivot;
  endfunction

  // Fields that no later frame reads, cleared on the way out of frame stage (0 for the
  // scale frame, 2 + 2k and 3 + 2k for the frames of level k), so that a frame laid out
  // alone keeps no registers for them
  function automatic qr_state_t live_fields(input qr_state_t st, input int stage);
    qr_state_t live;
    live = st;
    live.h = '0;
    live.sigma2 = '0;
    live.mod = '0;
    if (stage >= 1) begin
      live.noise = '0;
      live.noise_mant = '0;
    end
    if (stage >= 2) live.noise_rho = '0;
    if (stage >= 2 + 2 * (MAX_LAYERS - 1)) begin
      live.hp   = '0;
      live.ubar = '0;
    end
    return live;
  endfunction

  // Move the pivot to position 0 and the positions before it up by one
  function automatic qr_state_t move_to_front(input qr_state_t st, input logic [1:0] pivot);
    qr_state_t moved;
    logic [1:0] source[MAX_LAYERS];
    source[0] = pivot;
    for (int a = 1; a < MAX_LAYERS; a++) begin
      source[a] = (a <= int'(pivot)) ? 2'(a - 1) : 2'(a);
    end
    moved = st;
    for (int a = 0; a < MAX_LAYERS; a++) begin
      for (int s = 0; s < MAX_LAYERS; s++) begin
        if (source[a] == 2'(s)) begin
          moved.g_diag[a] = st.g_diag[s];
          moved.vhat[a]   = st.vhat[s];
          moved.orig[a]   = st.orig[s];
        end
      end
      for (int b = a + 1; b < MAX_LAYERS; b++) begin
        moved.g_off[pair_index(2'(a), 2'(b))] = gram_element(st.g_off, source[a], source[b]);
      end
    end
    return moved;
  endfunction

endpackage
