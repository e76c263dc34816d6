// Node metric: increment of the issued node and the centre of the level below.
// The first stage forms D·w with the energy term folded into the same product sum, and
// the R·x partial products of the entry level; the second adds them up. The partial
// products stay apart until the second stage so that it holds a single carry-save sum
// and one carry-propagate add. The node brings D as its two axis terms, which enter the
// product as two rows each, so no add sits in front of the multiply.
module dsd_node_metric
  import dsd_pkg::*;
  import dsd_engine_pkg::*;
(
    // Whole records come in and a few of their fields are read
    // verilator lint_off UNUSEDSIGNAL
    input  ctx_t                                    issue_ctx_p0,
    input  logic                                    issue_p0,
    input  node_t                                   issue_node_p0,
    // verilator lint_on UNUSEDSIGNAL
    input  logic  [   LEVEL_W-1:0]                  entry_level_p0,
    input  logic                                    entry_p0,
    output logic  [     INC_W-1:0]                  inc_p0,
    output logic  [MAX_LAYERS-2:0][3:0][PROD_W-1:0] prod_p0,

    // verilator lint_off UNUSEDSIGNAL
    input  ctx_t                   sum_ctx_p1,
    input  side_t                  sum_side_p1,
    // verilator lint_on UNUSEDSIGNAL
    output logic    [METRIC_W-1:0] metric_p1,
    output logic                   pass_p1,
    output centre_t                centre_p1
);

  // Weighted distance plus energy, ((D·w) >> 7) + E as one product sum. D saturates
  // where the two terms carry out, and then the product takes D = 2^16 - 1.
  logic [WEIGHT_W-1:0] weight_p0;
  logic [ENERGY_SUM_W-1:0] energy_p0;
  logic [DIST_W:0] distance_p0;
  logic [DIST_W+WEIGHT_W-1:0] energy_row_p0;
  logic [DIST_W+WEIGHT_W-1:0] weighted_p0;

  assign weight_p0 = issue_node_p0.weight;
  assign energy_p0 = point_energy(issue_node_p0.x, issue_ctx_p0.re.level_mod[issue_node_p0.level]);
  assign energy_row_p0 = (DIST_W + WEIGHT_W)'(energy_p0) << WEIGHT_FRAC;
  assign distance_p0 = {1'b0, issue_node_p0.term[0]} + {1'b0, issue_node_p0.term[1]};

  always_comb begin
    if (distance_p0[DIST_W]) begin
      weighted_p0 = DIST_MAX * weight_p0 + energy_row_p0;
    end else begin
      weighted_p0 = issue_node_p0.term[0] * weight_p0 + issue_node_p0.term[1] * weight_p0
          + energy_row_p0;
    end
  end

  assign inc_p0 = INC_W'(weighted_p0 >> WEIGHT_FRAC);

  // Partial products of the entry level, one lane per level above it
  always_comb begin
    prod_p0 = '0;
    for (int j = 1; j < MAX_LAYERS; j++) begin
      point_t x;
      cplx16_t r;
      logic lane_on;
      logic signed [PROD_W-1:0] r_re;
      logic signed [PROD_W-1:0] r_im;
      logic signed [PROD_W-1:0] x_re;
      logic signed [PROD_W-1:0] x_im;
      if (issue_p0 && (LEVEL_W'(unsigned'(j)) == issue_node_p0.level)) begin
        x = issue_node_p0.x;
      end else if ((issue_ctx_p0.state == CTX_COUNTER) && (LEVEL_W'(unsigned'(j)) > issue_ctx_p0.s2_level)) begin
        x = issue_ctx_p0.best[j];
      end else begin
        x = issue_ctx_p0.path[j];
      end
      r = issue_ctx_p0.re.rbar[rbar_index(entry_level_p0, LEVEL_W'(unsigned'(j)))];
      lane_on = entry_p0 && (3'(unsigned'(j)) < issue_ctx_p0.re.nt) && (LEVEL_W'(unsigned'(j)) > entry_level_p0);
      r_re = PROD_W'(r.re);
      r_im = PROD_W'(r.im);
      x_re = PROD_W'(x.re);
      x_im = PROD_W'(x.im);
      if (lane_on) begin
        prod_p0[j-1][0] = $unsigned(r_re * x_re);
        prod_p0[j-1][1] = $unsigned(r_im * x_im);
        prod_p0[j-1][2] = $unsigned(r_re * x_im);
        prod_p0[j-1][3] = $unsigned(r_im * x_re);
      end
    end
  end

  // Metric and radius test
  logic [INC_W-1:0] diff_wide_p1;

  assign metric_p1 = sat_add(sum_side_p1.node.parent, sum_side_p1.inc);
  assign diff_wide_p1 = {1'b0, sum_side_p1.node.diff};
  assign pass_p1 = !sum_side_p1.node.test || (sum_side_p1.inc < diff_wide_p1);

  // Centre of the entry level, clamped well beyond the grid
  logic signed [ACC_W-1:0] acc_re_p1;
  logic signed [ACC_W-1:0] acc_im_p1;
  logic signed [ACC_W-1:0] limit_p1;
  cplx16_t ybar_p1;
  mod_e entry_mod_p1;

  assign ybar_p1 = sum_ctx_p1.re.ybar[sum_side_p1.entry_level];
  assign entry_mod_p1 = sum_ctx_p1.re.level_mod[sum_side_p1.entry_level];
  assign limit_p1 = ACC_W'(centre_limit(entry_mod_p1));

  always_comb begin
    acc_re_p1 = ACC_W'(ybar_p1.re);
    acc_im_p1 = ACC_W'(ybar_p1.im);
    for (int j = 0; j < MAX_LAYERS - 1; j++) begin
      acc_re_p1 = acc_re_p1 - ACC_W'($signed(sum_side_p1.prod[j][0])) +
          ACC_W'($signed(sum_side_p1.prod[j][1]));
      acc_im_p1 = acc_im_p1 - ACC_W'($signed(sum_side_p1.prod[j][2])) -
          ACC_W'($signed(sum_side_p1.prod[j][3]));
    end
  end

  always_comb begin
    if (acc_re_p1 < -limit_p1) begin
      centre_p1.re = CENTRE_W'(-limit_p1);
    end else if (acc_re_p1 > limit_p1 - 1) begin
      centre_p1.re = CENTRE_W'(limit_p1 - 1);
    end else begin
      centre_p1.re = CENTRE_W'(acc_re_p1);
    end
    if (acc_im_p1 < -limit_p1) begin
      centre_p1.im = CENTRE_W'(-limit_p1);
    end else if (acc_im_p1 > limit_p1 - 1) begin
      centre_p1.im = CENTRE_W'(limit_p1 - 1);
    end else begin
      centre_p1.im = CENTRE_W'(acc_im_p1);
    end
  end

endmodule
