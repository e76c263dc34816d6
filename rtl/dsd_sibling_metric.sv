// Second metric lane: the metric of the look-ahead sibling of a stage-1 visit. The
// decision stage finds the sibling and its offsets from the level's centre. The fourth
// stage squares them into the distance D, the first stage of the next pass forms
// ((D·w) >> 7) + E, and the second adds the parent metric of the visited node, whose
// sibling shares it. Each stage holds one product or one add, as the main lane does.
module dsd_sibling_metric
  import dsd_pkg::*;
  import dsd_engine_pkg::*;
(
    input  error_t                  square_error_p3,
    output logic   [  DIST_W-1:0]   square_distance_p3,

    input  logic   [  DIST_W-1:0]   weight_distance_p0,
    input  logic   [WEIGHT_W-1:0]   weight_weight_p0,
    input  logic   [ENERGY_SUM_W-1:0] weight_energy_p0,
    output logic   [   INC_W-1:0]   weight_inc_p0,

    input  logic   [METRIC_W-1:0]   sum_parent_p1,
    input  logic   [   INC_W-1:0]   sum_inc_p1,
    output logic   [METRIC_W-1:0]   sum_metric_p1
);

  // Axis terms and their saturated sum
  logic [DIST_W-1:0] term_re_p3;
  logic [DIST_W-1:0] term_im_p3;

  assign term_re_p3 = metric_term(square_error_p3.re);
  assign term_im_p3 = metric_term(square_error_p3.im);
  assign square_distance_p3 = dist_sum(term_re_p3, term_im_p3);

  // Weighted distance with the energy term in the same product sum
  logic [DIST_W+WEIGHT_W-1:0] energy_row_p0;
  logic [DIST_W+WEIGHT_W-1:0] weighted_p0;

  assign energy_row_p0 = (DIST_W + WEIGHT_W)'(weight_energy_p0) << WEIGHT_FRAC;
  assign weighted_p0 = weight_distance_p0 * weight_weight_p0 + energy_row_p0;
  assign weight_inc_p0 = INC_W'(weighted_p0 >> WEIGHT_FRAC);

  // Metric of the sibling
  assign sum_metric_p1 = sat_add(sum_parent_p1, sum_inc_p1);

endmodule
