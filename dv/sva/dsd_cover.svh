// Cover points of the bound checkers, counted in dsd_cover_pkg
`ifndef DSD_COVER_SVH
`define DSD_COVER_SVH

// A point named by a string expression, for points made in generate loops.
// The checker must have clk and rst_n.
`define DSD_COVER_AS(label, name, expr) \
  initial dsd_cover_pkg::declare(name); \
  label : cover property (@(posedge clk) disable iff (!rst_n) (expr)) dsd_cover_pkg::hit(name);

`define DSD_COVER(name, expr) `DSD_COVER_AS(cover_``name, `"name`", expr)

`endif
