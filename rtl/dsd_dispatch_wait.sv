// Dispatcher: REs that wait for their group's decision
//
// Every tag keeps its classification group number, and a held and a released
// bit, all in flops. A decision record moves every held RE of its group to the
// released set at once, and a 16-entry copy of the decisions gives the
// alphabets of decided tasks. The released RE closest to the oldest tag is
// picked into a register one cycle ahead of the dispatcher's read.
module dsd_dispatch_wait
  import dsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic jp_flush,

    // RE store writes
    input logic                   write_valid,
    input logic [      TAG_W-1:0] write_index,
    input logic [CLS_GROUP_W-1:0] write_group,
    input logic                   write_open,

    // RE at the dispatcher's read stage
    input  logic [      TAG_W-1:0] hold_index,
    input  logic                   hold_valid,
    input  logic [CLS_GROUP_W-1:0] lookup_group,
    output logic                   lookup_decided,
    output mod_e [     NI_MAX-1:0] lookup_decision,

    // Decisions from the classifier
    input logic          cls_disp_decision_valid,
    input cls_decision_t cls_disp_decision,

    // Next released RE
    output logic             release_valid,
    output logic [TAG_W-1:0] release_index,
    input  logic             release_take,

    output logic wait_empty
);

  logic [ROB_DEPTH-1:0][CLS_GROUP_W-1:0] tag_group_q;
  logic [ROB_DEPTH-1:0] held_q;
  logic [ROB_DEPTH-1:0] released_q;
  logic [ROB_DEPTH-1:0] younger_q;
  logic [NUM_CLS_GROUPS-1:0] decided_q;
  mod_e [NUM_CLS_GROUPS-1:0][NI_MAX-1:0] decision_q;
  logic release_valid_q;
  logic [TAG_W-1:0] release_index_q;

  logic decision_take;
  logic [ROB_DEPTH-1:0] decision_match;
  logic [ROB_DEPTH-1:0] hold_set;
  logic pick_load;
  logic pick_found;
  logic [ROB_DEPTH-1:0] pick_upper;
  logic [ROB_DEPTH-1:0] pick_one_hot;
  logic [TAG_W-1:0] pick_index;
  logic [ROB_DEPTH-1:0] pick_clear;

  // Lowest set bit as a one-hot, found per group of bits and then over the
  // groups, so the search stays two levels deep instead of one chain of 128.
  localparam int GROUP = (ROB_DEPTH >= 8) ? 8 : ROB_DEPTH;
  localparam int GROUPS = ROB_DEPTH / GROUP;

  function automatic logic [ROB_DEPTH-1:0] lowest_one(input logic [ROB_DEPTH-1:0] bits);
    logic [GROUPS-1:0] group_any;
    logic [GROUPS-1:0] group_first;
    logic [ROB_DEPTH-1:0] first;
    logic seen;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |bits[g*GROUP+:GROUP];
    end
    seen = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      group_first[g] = group_any[g] & !seen;
      seen = seen | group_any[g];
    end
    for (int g = 0; g < GROUPS; g++) begin
      seen = 1'b0;
      for (int b = 0; b < GROUP; b++) begin
        first[g*GROUP+b] = bits[g*GROUP+b] & !seen & group_first[g];
        seen = seen | bits[g*GROUP+b];
      end
    end
    return first;
  endfunction

  function automatic logic [TAG_W-1:0] encode(input logic [ROB_DEPTH-1:0] one_hot);
    logic [TAG_W-1:0] index;
    index = '0;
    for (int t = 0; t < ROB_DEPTH; t++) begin
      if (one_hot[t]) begin
        index = index | TAG_W'(t);
      end
    end
    return index;
  endfunction

  assign decision_take = cls_disp_decision_valid && !jp_flush;

  always_comb begin
    for (int t = 0; t < ROB_DEPTH; t++) begin
      decision_match[t] = decision_take && (tag_group_q[t] == cls_disp_decision.cls_group);
      hold_set[t] = hold_valid && (hold_index == TAG_W'(t));
    end
  end

  // A decision that arrives in the cycle of the lookup counts already
  always_comb begin
    if (decision_take && (cls_disp_decision.cls_group == lookup_group)) begin
      lookup_decided  = 1'b1;
      lookup_decision = cls_disp_decision.decision;
    end else begin
      lookup_decided  = decided_q[lookup_group];
      lookup_decision = decision_q[lookup_group];
    end
  end

  // Tag groups and the start of the search, one past the newest tag
  always_ff @(posedge clk) begin
    if (write_valid) begin
      tag_group_q[write_index] <= write_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      younger_q <= '0;
    end else if (write_valid) begin
      for (int t = 0; t < ROB_DEPTH; t++) begin
        younger_q[t] <= TAG_W'(t) > write_index;
      end
    end
  end

  // Decision copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q  <= '0;
      decision_q <= '0;
    end else if (jp_flush) begin
      decided_q <= '0;
    end else begin
      if (decision_take) begin
        decided_q[cls_disp_decision.cls_group]  <= 1'b1;
        decision_q[cls_disp_decision.cls_group] <= cls_disp_decision.decision;
      end
      if (write_valid && write_open) begin
        decided_q[write_group] <= 1'b0;
      end
    end
  end

  // Released RE picked ahead: the first one from the start of the search
  // upwards, else the first one from bit 0
  assign pick_upper = released_q & younger_q;
  assign pick_one_hot = (pick_upper != '0) ? lowest_one(pick_upper) : lowest_one(released_q);
  assign pick_found = released_q != '0;
  assign pick_index = encode(pick_one_hot);
  assign pick_load = pick_found && (!release_valid_q || release_take);
  assign pick_clear = pick_one_hot & {ROB_DEPTH{pick_load}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q          <= '0;
      released_q      <= '0;
      release_valid_q <= 1'b0;
      release_index_q <= '0;
    end else if (jp_flush) begin
      held_q          <= '0;
      released_q      <= '0;
      release_valid_q <= 1'b0;
    end else begin
      held_q     <= (held_q & ~decision_match) | hold_set;
      released_q <= (released_q & ~pick_clear) | (held_q & decision_match);
      if (pick_load) begin
        release_valid_q <= 1'b1;
        release_index_q <= pick_index;
      end else if (release_take) begin
        release_valid_q <= 1'b0;
      end
    end
  end

  assign release_valid = release_valid_q;
  assign release_index = release_index_q;
  assign wait_empty = (held_q == '0) && (released_q == '0) && !release_valid_q;

endmodule
