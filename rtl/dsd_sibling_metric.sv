// Second metric lane: the metric of the look-ahead sibling of a stage-1 visit. The
// decision stage finds the sibling and its offsets from the level's centre. The fourth
// stage squares them into the two axis terms, the first stage of the next pass forms
// ((D·w) >> 7) + E from them, and the second adds the parent metric of the visited node,
// whose sibling shares it.
module dsd_sibling_metric
  import dsd_pkg::*;
  import dsd_engine_pkg::*;
(
    input  error_t                       square_error_p3,
    output logic    [1:0][DIST_W-1:0]    square_term_p3,

    input  logic    [1:0][DIST_W-1:0]    weight_term_p0,
    input  logic    [WEIGHT_W-1:0]       weight_weight_p0,
    input  logic    [ENERGY_SUM_W-1:0]   weight_energy_p0,
    output logic    [INC_W-1:0]          weight_inc_p0,

    input  logic    [METRIC_W-1:0]       sum_parent_p1,
    input  logic    [INC_W-1:0]          sum_inc_p1,
    output logic    [METRIC_W-1:0]       sum_metric_p1
);

  // Axis terms
  assign square_term_p3[0] = metric_term(square_error_p3.re);
  assign square_term_p3[1] = metric_term(square_error_p3.im);

  // Weighted distance with the energy term in the same product sum
  assign weight_inc_p0 = weighted_inc(weight_term_p0, weight_weight_p0, weight_energy_p0);

  // Metric of the sibling
  assign sum_metric_p1 = sat_add(sum_parent_p1, sum_inc_p1);

endmodule
