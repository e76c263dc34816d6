// Single package functions at ports, for proofs of mutants inside a function

module dsd_sat_add_view
  import dsd_pkg::*;
  import dsd_engine_pkg::*;
(
    input  logic [METRIC_W-1:0] a,
    input  logic [   INC_W-1:0] b,
    output logic [METRIC_W-1:0] sum
);
  assign sum = sat_add(a, b);
endmodule

module dsd_order_term_view
  import dsd_engine_pkg::*;
(
    input  logic signed [ORDER_ERR_W-1:0] err,
    output logic        [    ORDER_W-1:0] term
);
  assign term = order_term(err);
endmodule
