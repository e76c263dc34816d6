// Park entry ownership, re-runs and the decision bound of dsd_classifier, as
// concurrent assertions over every group and tag
module dsd_classifier_props_sva
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES  = 16,
    parameter int DECIDE_BOUND = 4 + NUM_CLS_GROUPS
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     jp_flush,
    input logic          [NUM_ENGINES-1:0]          eng_cls_park_valid,
    input logic          [NUM_ENGINES-1:0]          cls_eng_park_ready,
    input park_t         [NUM_ENGINES-1:0]          eng_cls_park,
    input logic                                     disp_cls_intake_valid,
    input cls_intake_t                              disp_cls_intake,
    input logic                                     cls_disp_decision_valid,
    input cls_decision_t                            cls_disp_decision,
    input logic                                     cls_disp_rerun_valid,
    input logic                                     disp_cls_rerun_ready,
    input rerun_t                                   cls_disp_rerun,
    input logic                                     park_apply,
    input tag_t                                     park_apply_tag,
    input logic          [  ROB_DEPTH-1:0]          parked,
    input logic                                     walk_read,
    input logic          [      TAG_W-1:0]          walk_read_index,
    input logic          [CLS_GROUP_W-1:0]          walk_group
);

  localparam int GROUPS = NUM_CLS_GROUPS;
  localparam int WAIT_W = $clog2(DECIDE_BOUND + 2) + 1;

  // Parked voters by tag index, from the park port
  logic [ROB_DEPTH-1:0]                  voter_q;
  logic [ROB_DEPTH-1:0]                  generation_q;
  logic [ROB_DEPTH-1:0][CLS_GROUP_W-1:0] group_q;
  logic                                  rerun_take;

  assign rerun_take = cls_disp_rerun_valid & disp_cls_rerun_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voter_q <= '0;
    end else if (jp_flush) begin
      voter_q <= '0;
    end else begin
      if (rerun_take) begin
        voter_q[cls_disp_rerun.tag.index] <= 1'b0;
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (eng_cls_park_valid[e] && cls_eng_park_ready[e]) begin
          voter_q[eng_cls_park[e].tag.index]      <= 1'b1;
          generation_q[eng_cls_park[e].tag.index] <= eng_cls_park[e].tag.gen;
          group_q[eng_cls_park[e].tag.index]      <= eng_cls_park[e].cls_group;
        end
      end
    end
  end

  // Window reports per group, from the intake and park ports
  logic [GROUPS-1:0]               open_q;
  logic [GROUPS-1:0]               decided_q;
  logic [GROUPS-1:0][VOTE_N_W-1:0] size_q;
  logic [GROUPS-1:0][VOTE_N_W-1:0] reported_q;
  logic [GROUPS-1:0][  WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      wait_q <= '0;
    end else if (jp_flush) begin
      open_q <= '0;
      wait_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        logic [VOTE_N_W-1:0] parks;
        logic                abstain;
        parks = '0;
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (eng_cls_park_valid[e] && cls_eng_park_ready[e] &&
              eng_cls_park[e].cls_group == CLS_GROUP_W'(g)) begin
            parks = parks + 1'b1;
          end
        end
        abstain = disp_cls_intake_valid && disp_cls_intake.abstain &&
                  disp_cls_intake.cls_group == CLS_GROUP_W'(g);
        if (disp_cls_intake_valid && disp_cls_intake.open &&
            disp_cls_intake.cls_group == CLS_GROUP_W'(g)) begin
          open_q[g]     <= 1'b1;
          decided_q[g]  <= 1'b0;
          size_q[g]     <= disp_cls_intake.size;
          reported_q[g] <= VOTE_N_W'(abstain) + parks;
          wait_q[g]     <= '0;
        end else begin
          reported_q[g] <= reported_q[g] + VOTE_N_W'(abstain) + parks;
          if (cls_disp_decision_valid && cls_disp_decision.cls_group == CLS_GROUP_W'(g)) begin
            decided_q[g] <= 1'b1;
          end
          if (open_q[g] && !decided_q[g] && reported_q[g] == size_q[g]) begin
            if (wait_q[g] < WAIT_W'(DECIDE_BOUND)) wait_q[g] <= wait_q[g] + 1'b1;
          end else begin
            wait_q[g] <= '0;
          end
        end
      end
    end
  end

  // A park record lands only on a free entry
  assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                   park_apply |-> !parked[park_apply_tag.index])
  else $error("dsd_classifier: park record %0h overwrites a parked entry", park_apply_tag);

  // The walker reads only records of the group it walks
  assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                   walk_read |-> voter_q[walk_read_index] && group_q[walk_read_index] == walk_group)
  else $error("dsd_classifier: walker of group %0d read entry %0d", walk_group, walk_read_index);

  // Every re-run record belongs to a parked voter, with its tag and group
  assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                   cls_disp_rerun_valid |-> voter_q[cls_disp_rerun.tag.index] &&
                   generation_q[cls_disp_rerun.tag.index] == cls_disp_rerun.tag.gen &&
                   group_q[cls_disp_rerun.tag.index] == cls_disp_rerun.cls_group)
  else $error("dsd_classifier: re-run record %0h without a parked voter", cls_disp_rerun.tag);

  // A group decides once, and only after its whole window has reported
  assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                   cls_disp_decision_valid |-> open_q[cls_disp_decision.cls_group] &&
                   !decided_q[cls_disp_decision.cls_group] &&
                   reported_q[cls_disp_decision.cls_group] == size_q[cls_disp_decision.cls_group])
  else $error("dsd_classifier: group %0d decided before its window reported or twice",
              cls_disp_decision.cls_group);

  // A complete window is decided within DECIDE_BOUND cycles
  for (genvar g = 0; g < GROUPS; g++) begin : g_wait
    assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                     wait_q[g] < WAIT_W'(DECIDE_BOUND))
    else $error("dsd_classifier: complete group %0d waited %0d cycles for its decision", g, wait_q[g]);
  end

endmodule

bind dsd_classifier dsd_classifier_props_sva #(
    .NUM_ENGINES(NUM_ENGINES)
) u_dsd_classifier_props_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .jp_flush               (jp_flush),
    .eng_cls_park_valid     (eng_cls_park_valid),
    .cls_eng_park_ready     (cls_eng_park_ready),
    .eng_cls_park           (eng_cls_park),
    .disp_cls_intake_valid  (disp_cls_intake_valid),
    .disp_cls_intake        (disp_cls_intake),
    .cls_disp_decision_valid(cls_disp_decision_valid),
    .cls_disp_decision      (cls_disp_decision),
    .cls_disp_rerun_valid   (cls_disp_rerun_valid),
    .disp_cls_rerun_ready   (disp_cls_rerun_ready),
    .cls_disp_rerun         (cls_disp_rerun),
    .park_apply             (park_apply),
    .park_apply_tag         (park_p1.tag),
    .parked                 (parked_q),
    .walk_read              (walk_read),
    .walk_read_index        (walk_read_index),
    .walk_group             (u_walk.group_q)
);
