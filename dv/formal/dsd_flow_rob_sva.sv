// Results that reach dsd_rob in the whole block, as a concurrent assertion.
// Only the top-level testbench binds it, because the unit testbench of the
// reorder buffer sends stray results on purpose.
module dsd_flow_rob_sva (
    input logic clk,
    input logic rst_n,
    input logic flushing,
    input logic result_take,
    input logic result_accept
);

  // Outside a flush the reorder buffer takes every returned result
  assert property (@(posedge clk) disable iff (!rst_n) result_take && !flushing |-> result_accept)
  else $error("dsd_rob: a returned result was dropped outside a flush");

endmodule

bind dsd_rob dsd_flow_rob_sva u_dsd_flow_rob_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .flushing     (flushing),
    .result_take  (result_take),
    .result_accept(result_accept)
);
