// Update frame of level LEVEL. The reciprocals of the pivot and of the pivot minus its
// noise term are formed in cycle 0, then shared two-product units compute the pivot's
// row of U, the ill-conditioning product, the level weight, the level factor and the
// Schur complement of the remaining positions, in that order. The level's filter row is
// scaled and rounded by dsd_qr_filter beside this frame, which takes its row of E, its
// reciprocal and its shift base from here. An interferer level that fails the
// ill-conditioning test is dropped: its row of U is cleared, its Schur writes are held
// off and its saturations are ignored. The next level's pivot is chosen in cycle 14,
// and on the way out position 0 is dropped and that pivot is moved to the front.
module dsd_qr_update
  import dsd_pkg::*;
  import dsd_qr_pkg::*;
#(
    parameter int LEVEL = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         advance,
    input  logic                         step_en,
    input  logic        [   CYCLE_W-1:0] cycle,
    input  logic                         in_valid,
    input  qr_state_t                    in_state,
    output logic                         out_valid,
    output qr_state_t                    out_state,
    output ecplx_t      [    MAX_RX-1:0] filter_row,
    output logic        [          15:0] filter_recip,
    output logic signed [           7:0] filter_base,
    input  cplx16_t     [    MAX_RX-1:0] filter_mant,
    input  logic        [FILT_EXP_W-1:0] filter_exp,
    input  logic                         filter_clipped
);

  // Operation counts and schedule
  localparam int REMAINING = MAX_LAYERS - 1 - LEVEL;
  localparam int UNITS = (LEVEL == 0) ? 2 : 1;
  localparam int ROW_OPS = 2 * REMAINING;
  localparam int SCHUR_OPS = REMAINING * REMAINING;
  localparam int DOT_LATENCY = 3;
  localparam int EARLY_OPS = 3;
  localparam int ROW_CYCLES = (ROW_OPS + UNITS - 1) / UNITS;
  localparam int EARLY_START = 1 + ROW_CYCLES;
  localparam int EARLY_CYCLES = (EARLY_OPS + UNITS - 1) / UNITS;
  localparam int SCHUR_START = schur_start();
  localparam int UBAR_LEVEL = (LEVEL < MAX_LAYERS - 1) ? LEVEL : 0;
  localparam int ILL_DONE = EARLY_START + DOT_LATENCY;
  localparam int FILT_FLAG_CYCLE = 9;

  if (SCHUR_START + (SCHUR_OPS + UNITS - 1) / UNITS + DOT_LATENCY > FRAME_CYCLES - 1)
  begin : g_schur_schedule
    $error("dsd_qr_update: Schur update of level %0d ends too late", LEVEL);
  end

  // The drop decision lands in the cycle after the test's result, and every write that
  // it gates comes later. Row results come earlier, so their flags wait for it.
  if (ILL_DONE >= FILT_FLAG_CYCLE || ILL_DONE >= SCHUR_START + DOT_LATENCY) begin : g_schedule
    $error("dsd_qr_update: drop decision of level %0d is too late", LEVEL);
  end

  typedef enum logic [2:0] {
    OP_NONE,
    OP_ROW,
    OP_SCHUR,
    OP_ILL,
    OP_WEIGHT,
    OP_FACTOR
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [1:0] row;
    logic [1:0] col;
    logic imag;
  } op_t;

  logic                       valid_q;
  qr_state_t                  st_q;
  logic                       in_use;
  logic                       interferer_level;
  logic                       dropped;
  logic      [           2:0] count;
  logic                       row_clip_seen;

  logic      [          15:0] recip;
  logic      [          15:0] factor_recip_q;
  logic      [           1:0] pivot_q;
  qr_state_t                  remaining_state;
  ucplx_t    [MAX_LAYERS-1:0] row_q;

  logic      [   CYCLE_W-1:0] cycle_next;
  op_t       [     UNITS-1:0] op_next;
  op_t       [     UNITS-1:0] op;
  op_t       [     UNITS-1:0] op_p1;
  op_t       [     UNITS-1:0] op_p2;
  op_t       [     UNITS-1:0] op_p3;
  typedef logic signed [31:0] dot_wide_t;
  typedef logic signed [22:0] dot_narrow_t;
  typedef logic signed [56:0] dot_result_t;
  typedef logic signed [57:0] dot_halves_t;

  dot_wide_t   [UNITS-1:0]               dot_a;
  dot_narrow_t [UNITS-1:0]               dot_b;
  dot_wide_t   [UNITS-1:0]               dot_c;
  dot_narrow_t [UNITS-1:0]               dot_d;
  dot_narrow_t [UNITS-1:0]               d_next;
  dot_result_t [UNITS-1:0]               dot_addend;
  logic        [UNITS-1:0]               dot_negate_ab;
  logic        [UNITS-1:0]               dot_negate_cd;
  dot_result_t [UNITS-1:0]               dot_result;

  dot_wide_t   [UNITS-1:0]               a_next;
  dot_wide_t   [UNITS-1:0]               c_next;
  dot_result_t [UNITS-1:0]               addend_next;
  logic        [UNITS-1:0]               negate_ab_next;
  logic        [UNITS-1:0]               negate_cd_next;
  dot_narrow_t [UNITS-1:0]               b_next;

  logic        [      5:0]               ubar_shift_q;
  logic        [      5:0]               weight_shift_q;
  logic        [      5:0]               factor_shift_q;
  logic        [UNITS-1:0]               row_clip;
  logic        [UNITS-1:0][  UBAR_W-1:0] row_value;
  logic        [UNITS-1:0]               schur_clip;
  gram_t       [UNITS-1:0]               schur_value;
  logic        [UNITS-1:0]               ill_hit;
  logic        [UNITS-1:0][WEIGHT_W-1:0] weight_value;
  logic        [UNITS-1:0][FACTOR_W-1:0] factor_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (flush) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= in_valid;
    end
  end

  assign in_use = (3'(LEVEL) < st_q.nt);
  assign count = in_use ? st_q.nt - 3'(LEVEL) : 3'd0;
  assign interferer_level = st_q.interference && (3'(LEVEL) >= st_q.ns);
  assign dropped = st_q.drop[LEVEL];

  // Operation list: row of U, ill-conditioning, weight and factor, Schur components
  function automatic op_t row_op(input int index);
    op_t o;
    o.kind = OP_ROW;
    o.row  = 2'd0;
    o.col  = 2'(1 + index / 2);
    o.imag = index[0];
    return o;
  endfunction

  function automatic op_t early_op(input int index);
    op_t o;
    o = '0;
    if (index == 0) o.kind = OP_ILL;
    if (index == 1) o.kind = OP_WEIGHT;
    if (index == 2) o.kind = OP_FACTOR;
    return o;
  endfunction

  // Diagonal components come first, so that the next pivot can be chosen early
  function automatic op_t schur_op(input int index);
    op_t o;
    int  n;
    o = '0;
    n = 0;
    for (int i = 1; i <= REMAINING; i++) begin
      if (n == index) begin
        o.kind = OP_SCHUR;
        o.row  = 2'(i);
        o.col  = 2'(i);
      end
      n++;
    end
    for (int i = 1; i <= REMAINING; i++) begin
      for (int j = i + 1; j <= REMAINING; j++) begin
        for (int part = 0; part < 2; part++) begin
          if (n == index) begin
            o.kind = OP_SCHUR;
            o.row  = 2'(i);
            o.col  = 2'(j);
            o.imag = part[0];
          end
          n++;
        end
      end
    end
    return o;
  endfunction

  // Cycle at whose end column j of the row of U is in place
  function automatic int row_written(input int j);
    return 1 + (2 * j - 1) / UNITS + DOT_LATENCY;
  endfunction

  // The Schur products read the row of U a cycle ahead of their issue, so each one
  // starts at least two cycles after its column was written
  function automatic int schur_start();
    int start;
    bit late;
    start = ROW_CYCLES + 1 + DOT_LATENCY;
    do begin
      late = 1'b0;
      for (int index = 0; index < SCHUR_OPS; index++) begin
        if (row_written(int'(schur_op(index).col)) > start + index / UNITS - 2) late = 1'b1;
      end
      if (late) start++;
    end while (late);
    return start;
  endfunction

  // The operation of the next cycle is decoded a cycle ahead
  assign cycle_next = cycle + 1'b1;

  always_comb begin
    op_next = '0;
    for (int u = 0; u < UNITS; u++) begin
      int index;
      index = 0;
      if (int'(cycle_next) >= 1 && int'(cycle_next) < 1 + ROW_CYCLES) begin
        index = (int'(cycle_next) - 1) * UNITS + u;
        if (index < ROW_OPS) op_next[u] = row_op(index);
      end else if (int'(cycle_next) >= EARLY_START &&
                   int'(cycle_next) < EARLY_START + EARLY_CYCLES) begin
        index = (int'(cycle_next) - EARLY_START) * UNITS + u;
        if (index < EARLY_OPS) op_next[u] = early_op(index);
      end else if (int'(cycle_next) >= SCHUR_START) begin
        index = (int'(cycle_next) - SCHUR_START) * UNITS + u;
        if (index < SCHUR_OPS) op_next[u] = schur_op(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op <= '0;
    end else if (step_en) begin
      op <= op_next;
    end
  end

  // Operands. The Schur update and the ill-conditioning test pass their subtraction and
  // rounding to the unit as a negated product and an addend, with a or c inverted here.
  // Every operand is read a cycle ahead, which is safe because an operation reads no
  // element that another operation of the frame writes, and the Schur products start
  // late enough to find their column of U in place. The row of U issues in cycle 1, so
  // its b is the reciprocal straight from the product.
  assign recip = 16'((32'(st_q.pivot_rho) * 32'(st_q.pivot_rho)) >> 15);

  always_comb begin
    a_next = '0;
    b_next = '0;
    c_next = '0;
    addend_next = '0;
    negate_ab_next = '0;
    negate_cd_next = '0;
    d_next = '0;
    for (int u = 0; u < UNITS; u++) begin
      gcplx_t pivot_row;
      gram_t  old_value;
      old_value = '0;
      if (op_next[u].kind == OP_SCHUR) pivot_row = pair_read(st_q.g_off, 2'd0, op_next[u].row);
      else if (op_next[u].col == 2'd0) pivot_row = st_q.g_off[pair_index(2'd0, 2'd1)];
      else pivot_row = pair_read(st_q.g_off, 2'd0, op_next[u].col);
      case (op_next[u].kind)
        OP_ROW: begin
          a_next[u] = op_next[u].imag ? pivot_row.im : pivot_row.re;
          b_next[u] = 23'(recip);
        end
        OP_SCHUR: begin
          a_next[u] = ~pivot_row.re;
          c_next[u] = op_next[u].imag ? pivot_row.im : ~pivot_row.im;
          b_next[u] = 23'(op_next[u].imag ? row_q[op_next[u].col].im : row_q[op_next[u].col].re);
          d_next[u] = 23'(op_next[u].imag ? row_q[op_next[u].col].re : row_q[op_next[u].col].im);
          if (op_next[u].row == op_next[u].col) begin
            old_value = st_q.g_diag[op_next[u].row];
          end else if (op_next[u].imag) begin
            old_value = pair_read(st_q.g_off, op_next[u].row, op_next[u].col).im;
          end else begin
            old_value = pair_read(st_q.g_off, op_next[u].row, op_next[u].col).re;
          end
          addend_next[u] = dot_result_t'($signed({old_value, 16'h7FFF}));
          negate_ab_next[u] = 1'b1;
          negate_cd_next[u] = !op_next[u].imag;
        end
        OP_ILL: begin
          // Signed, because a pivot can fall below zero by rounding
          a_next[u] = ~32'(st_q.vhat[0]);
          b_next[u] = 23'(st_q.ill);
          addend_next[u] = (dot_result_t'(st_q.g_diag[0]) -
                            dot_result_t'($signed({1'b0, st_q.vhat[0]}))) <<< 8;
          negate_ab_next[u] = 1'b1;
        end
        OP_WEIGHT: begin
          a_next[u] = 32'(st_q.pivot_d);
          b_next[u] = 23'(st_q.noise_recip);
        end
        OP_FACTOR: begin
          a_next[u] = 32'(st_q.pivot_d);
          b_next[u] = 23'(factor_recip_q);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      dot_a <= a_next;
      dot_b <= b_next;
      dot_c <= c_next;
      dot_d <= d_next;
      dot_addend <= addend_next;
      dot_negate_ab <= negate_ab_next;
      dot_negate_cd <= negate_cd_next;
    end
  end

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    dsd_qr_dot2 u_dot2 (
        .clk      (clk),
        .step_en  (step_en),
        .a        (dot_a[u]),
        .b        (dot_b[u]),
        .c        (dot_c[u]),
        .d        (dot_d[u]),
        .addend   (dot_addend[u]),
        .negate_ab(dot_negate_ab[u]),
        .negate_cd(dot_negate_cd[u]),
        .result   (dot_result[u])
    );
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      op_p1 <= op;
      op_p2 <= op_p1;
      op_p3 <= op_p2;
    end
  end

  // Results of the two-product units. A rounding right shift takes the floor of twice
  // the value first and adds one after, so the add and the clamp see only the low bits.
  // The Schur sum is g * 2^16 - t + 32767 and the margin of the ill-conditioning test
  // arrives whole.
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      dot_halves_t row_halves;
      dot_halves_t weight_halves;
      dot_halves_t factor_halves;
      logic        row_high;
      logic        row_low;

      row_halves = (dot_halves_t'(dot_result[u]) <<< 1) >>> ubar_shift_q;
      row_high = row_halves >= dot_halves_t'((64'sd1 <<< UBAR_W) - 1);
      row_low = row_halves <= dot_halves_t'(-(64'sd1 <<< UBAR_W) - 2);
      row_clip[u] = row_high || row_low;
      if (row_high) row_value[u] = {1'b0, {(UBAR_W - 1) {1'b1}}};
      else if (row_low) row_value[u] = {1'b1, {(UBAR_W - 1) {1'b0}}};
      else row_value[u] = UBAR_W'((24'(row_halves) + 24'sd1) >>> 1);

      schur_clip[u] = (dot_result[u][56:47] != '0) && (dot_result[u][56:47] != '1);
      if (!schur_clip[u]) schur_value[u] = dot_result[u][47:16];
      else if (dot_result[u][56]) schur_value[u] = {1'b1, {(GRAM_W - 1) {1'b0}}};
      else schur_value[u] = {1'b0, {(GRAM_W - 1) {1'b1}}};

      ill_hit[u] = (dot_result[u] <= 0);

      weight_halves = (dot_halves_t'(dot_result[u]) <<< 1) >>> weight_shift_q;
      if (weight_halves >= dot_halves_t'(2 * 65536 - 1)) weight_value[u] = '1;
      else weight_value[u] = WEIGHT_W'((18'(weight_halves) + 18'd1) >> 1);

      factor_halves = (dot_halves_t'(dot_result[u]) <<< 1) >>> factor_shift_q;
      if (!st_q.delta_positive || factor_halves >= dot_halves_t'(2 * 65536 - 1)) begin
        factor_value[u] = FACTOR_MAX;
      end else begin
        factor_value[u] = FACTOR_W'((18'(factor_halves) + 18'd1) >> 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      if (cycle == 4'd0) begin
        int weight_shift;
        factor_recip_q <= 16'((32'(st_q.delta_rho) * 32'(st_q.delta_rho)) >> 15);
        factor_shift_q <= 6'(20 + int'(st_q.delta_exp));
        ubar_shift_q   <= 6'(15 + int'(st_q.pivot_exp));
        weight_shift = 54 + 2 * int'(st_q.grid_shift) + int'(st_q.noise_exp) - int'(st_q.gram_len);
        if (weight_shift < 0) weight_shift = 0;
        if (weight_shift > 63) weight_shift = 63;
        weight_shift_q <= 6'(weight_shift);
      end
    end
  end

  // Saturations of the row of U, held until the drop decision
  always_ff @(posedge clk) begin
    if (step_en) begin
      if (cycle == 4'd0) row_clip_seen <= 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        if (op_p3[u].kind == OP_ROW && 3'(op_p3[u].col) < count && row_clip[u]) begin
          row_clip_seen <= 1'b1;
        end
      end
    end
  end

  // Row of U by position, kept for the Schur update
  always_ff @(posedge clk) begin
    if (step_en) begin
      for (int u = 0; u < UNITS; u++) begin
        if (op_p3[u].kind == OP_ROW) begin
          if (op_p3[u].imag) row_q[op_p3[u].col].im <= row_value[u];
          else row_q[op_p3[u].col].re <= row_value[u];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      st_q <= in_state;
    end else if (step_en) begin
      for (int u = 0; u < UNITS; u++) begin
        logic valid_position;
        valid_position = (3'(op_p3[u].col) < count);
        case (op_p3[u].kind)
          OP_ROW: begin
            if (LEVEL < MAX_LAYERS - 1) begin
              if (op_p3[u].imag) st_q.ubar[UBAR_LEVEL][st_q.orig[op_p3[u].col]].im <= row_value[u];
              else st_q.ubar[UBAR_LEVEL][st_q.orig[op_p3[u].col]].re <= row_value[u];
            end
          end
          OP_SCHUR: begin
            if (!dropped) begin
              if (op_p3[u].row == op_p3[u].col) begin
                st_q.g_diag[op_p3[u].row] <= schur_value[u];
              end else if (op_p3[u].imag) begin
                st_q.g_off[pair_index(op_p3[u].row, op_p3[u].col)].im <= schur_value[u];
              end else begin
                st_q.g_off[pair_index(op_p3[u].row, op_p3[u].col)].re <= schur_value[u];
              end
              if (valid_position && schur_clip[u]) st_q.num_flag <= 1'b1;
            end
          end
          OP_ILL: begin
            if (in_use && ill_hit[u] && interferer_level) begin
              st_q.drop[LEVEL] <= 1'b1;
            end else if (in_use) begin
              if (ill_hit[u]) st_q.ill_flag <= 1'b1;
              if (row_clip_seen || st_q.level_flag) st_q.num_flag <= 1'b1;
            end
          end
          OP_WEIGHT: begin
            st_q.weight[LEVEL] <= weight_value[u];
          end
          OP_FACTOR: begin
            st_q.factor[LEVEL] <= factor_value[u];
          end
          default: ;
        endcase

        // The clear of a dropped level's row stands apart from the row writes, because
        // synthesis would otherwise merge the two exclusive writes over an x
        if (LEVEL < MAX_LAYERS - 1 && op_p3[u].kind == OP_ILL && in_use && ill_hit[u] &&
            interferer_level) begin
          st_q.ubar[UBAR_LEVEL] <= '0;
        end
      end

      // Filter row from dsd_qr_filter: its shift in cycle 8, its mantissas in cycle 9
      if (cycle == 4'd8) st_q.filt_exp[LEVEL] <= filter_exp;

      if (cycle == CYCLE_W'(FILT_FLAG_CYCLE)) begin
        st_q.filt[LEVEL] <= filter_mant;
        if (in_use && !dropped && filter_clipped) st_q.num_flag <= 1'b1;
      end
    end
  end

  // Operands of the filter row
  always_comb begin
    filter_row   = st_q.subst[LEVEL];
    filter_recip = recip;
    filter_base  = 8'(int'(st_q.gram_len) + int'(st_q.pivot_exp) - int'(st_q.grid_shift) - 9);
  end

  // The last diagonal is written by the end of cycle 12, so the pivot can be chosen in
  // cycle 14 and the path into the next frame holds the move alone
  assign remaining_state = shift_down(st_q);

  always_ff @(posedge clk) begin
    if (step_en && cycle == 4'd14) begin
      pivot_q <= pivot_position(
          remaining_state.g_diag,
          remaining_state.orig,
          st_q.nt,
          st_q.ns,
          st_q.order_modified,
          3'(LEVEL + 1)
      );
    end
  end

  always_comb begin
    if (LEVEL < MAX_LAYERS - 1) out_state = move_to_front(remaining_state, pivot_q);
    else out_state = st_q;
    out_state = live_fields(out_state, 3 + 2 * LEVEL);
  end
  assign out_valid = valid_q;

endmodule
