// Second metric lane: the metric of the look-ahead sibling of a stage-1 visit. The
// decision stage finds the sibling and its offsets from the level's centre. The fourth
// stage squares them into the two axis terms, the first stage of the next pass forms
// (D·w) >> 7 from them and, beside it, PM + E with the parent metric of the visited node,
// whose sibling shares it. The second stage adds the two.
module dsd_sibling_metric
  import dsd_pkg::*;
  import dsd_engine_pkg::*;
(
    input  error_t                       square_error_p3,
    output logic    [1:0][DIST_W-1:0]    square_term_p3,

    input  logic    [1:0][DIST_W-1:0]    weight_term_p0,
    input  logic    [WEIGHT_W-1:0]       weight_weight_p0,
    output logic    [INC_W-1:0]          weight_weighted_p0,

    input  logic    [METRIC_W-1:0]       base_parent_p0,
    input  point_t                       base_point_p0,
    input  mod_e                         base_top_p0,
    output logic    [METRIC_W:0]         base_sum_p0,

    input  logic    [METRIC_W:0]         sum_base_p1,
    input  logic    [INC_W-1:0]          sum_weighted_p1,
    output logic    [METRIC_W-1:0]       sum_metric_p1
);

  // Axis terms
  assign square_term_p3[0] = metric_term(square_error_p3.re);
  assign square_term_p3[1] = metric_term(square_error_p3.im);

  // Weighted distance
  assign weight_weighted_p0 = weighted_dist(weight_term_p0, weight_weight_p0);

  // Parent metric and energy
  assign base_sum_p0 = energy_base(base_parent_p0, base_point_p0, base_top_p0);

  // Metric of the sibling
  assign sum_metric_p1 = metric_sum(sum_base_p1, sum_weighted_p1);

endmodule
