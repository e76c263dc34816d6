// Assertions for dsd_classifier
//
// The checker keeps its own group table from the intake and park handshakes
// (open, size, slot, count, decided) and its own set of parked tags, and holds
// the decisions, the walker and the re-run queue against them.
`include "dsd_cover.svh"

module dsd_classifier_checker
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input job_cfg_t      [  NUM_SLOTS-1:0] jp_cfg,
    input logic                            jp_flush,
    input logic          [NUM_ENGINES-1:0] eng_cls_park_valid,
    input logic          [NUM_ENGINES-1:0] cls_eng_park_ready,
    input park_t         [NUM_ENGINES-1:0] eng_cls_park,
    input logic                            disp_cls_intake_valid,
    input cls_intake_t                     disp_cls_intake,
    input logic                            cls_disp_decision_valid,
    input cls_decision_t                   cls_disp_decision,
    input logic                            cls_disp_rerun_valid,
    input logic                            disp_cls_rerun_ready,
    input rerun_t                          cls_disp_rerun,
    input logic                            cls_idle,
    input logic          [  ROB_DEPTH-1:0] parked,
    input logic                            walk_read,
    input logic          [      TAG_W-1:0] walk_read_index,
    input logic                            walk_end,
    input logic          [CLS_GROUP_W-1:0] walk_end_group,
    input logic                            rerun_push,
    input logic                            rerun_push_ready
);

  localparam int GROUPS = NUM_CLS_GROUPS;
  localparam int DECIDE_WAIT_MAX = 24;
  localparam int WAIT_W = 5;

  logic                                  park_accept;
  park_t                                 park_accepted;
  logic                                  intake_take;
  logic                                  rerun_pop;

  logic  [     GROUPS-1:0]               shadow_valid_q;
  logic  [     GROUPS-1:0]               shadow_decided_q;
  logic  [     GROUPS-1:0][  SLOT_W-1:0] shadow_slot_q;
  logic  [     GROUPS-1:0][   TAG_W-1:0] shadow_first_q;
  logic  [     GROUPS-1:0][VOTE_N_W-1:0] shadow_size_q;
  logic  [     GROUPS-1:0][  VOTE_N_W:0] shadow_count_q;
  logic  [     GROUPS-1:0][  WAIT_W-1:0] decide_wait_q;
  logic  [  ROB_DEPTH-1:0]               shadow_parked_q;
  logic  [  ROB_DEPTH-1:0]               shadow_generation_q;
  logic  [CLS_GROUP_W-1:0]               shadow_tag_group_q  [ROB_DEPTH];

  logic  [     GROUPS-1:0][  GROUPS-1:0] opened_before_q;
  logic                                  older_waiting;
  logic  [  ROB_DEPTH-1:0]               window_mask;
  logic  [      TAG_W-1:0]               park_offset;
  logic                                  rerun_parked;
  logic                                  rerun_group_match;

  // One park record per cycle, so the accepted one is found by an OR
  always_comb begin
    park_accepted = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (eng_cls_park_valid[engine] && cls_eng_park_ready[engine]) begin
        park_accepted = park_accepted | eng_cls_park[engine];
      end
    end
  end

  assign park_accept = ((eng_cls_park_valid & cls_eng_park_ready) != '0) & ~jp_flush;
  assign intake_take = disp_cls_intake_valid & ~jp_flush;
  assign rerun_pop = cls_disp_rerun_valid & disp_cls_rerun_ready & ~jp_flush;
  assign park_offset = park_accepted.tag.index - shadow_first_q[park_accepted.cls_group];
  assign rerun_parked = shadow_parked_q[cls_disp_rerun.tag.index] &&
      shadow_generation_q[cls_disp_rerun.tag.index] == cls_disp_rerun.tag.gen;
  assign rerun_group_match = shadow_tag_group_q[cls_disp_rerun.tag.index] ==
      cls_disp_rerun.cls_group;

  // Shadow group table and parked set
  // A record taken in the cycle before a flush is dropped by the classifier,
  // and the flush also clears the shadow state, so both agree.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q   <= '0;
      shadow_decided_q <= '0;
      shadow_parked_q  <= '0;
      shadow_count_q   <= '0;
      decide_wait_q    <= '0;
    end else if (jp_flush) begin
      shadow_valid_q   <= '0;
      shadow_decided_q <= '0;
      shadow_parked_q  <= '0;
      shadow_count_q   <= '0;
      decide_wait_q    <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        if (intake_take && disp_cls_intake.open &&
            disp_cls_intake.cls_group == CLS_GROUP_W'(group)) begin
          shadow_valid_q[group]   <= 1'b1;
          shadow_decided_q[group] <= 1'b0;
          shadow_count_q[group]   <= (VOTE_N_W + 1)'(disp_cls_intake.abstain);
          decide_wait_q[group]    <= '0;
        end else begin
          shadow_count_q[group] <= shadow_count_q[group] +
              (VOTE_N_W + 1)'(intake_take && disp_cls_intake.abstain &&
                              disp_cls_intake.cls_group == CLS_GROUP_W'(group)) +
              (VOTE_N_W + 1)'(park_accept && park_accepted.cls_group == CLS_GROUP_W'(group));
          if (cls_disp_decision_valid && cls_disp_decision.cls_group == CLS_GROUP_W'(group)) begin
            shadow_decided_q[group] <= 1'b1;
          end
          if (shadow_valid_q[group] && !shadow_decided_q[group] &&
              shadow_count_q[group] == (VOTE_N_W + 1)'(shadow_size_q[group])) begin
            decide_wait_q[group] <= decide_wait_q[group] + 1'b1;
          end else begin
            decide_wait_q[group] <= '0;
          end
        end
      end
      shadow_parked_q <= (shadow_parked_q &
                          ~(rerun_pop ? (ROB_DEPTH'(1) << cls_disp_rerun.tag.index) : '0)) |
                         (park_accept ? (ROB_DEPTH'(1) << park_accepted.tag.index) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (intake_take && disp_cls_intake.open) begin
      shadow_slot_q[disp_cls_intake.cls_group]  <= disp_cls_intake.slot;
      shadow_first_q[disp_cls_intake.cls_group] <= disp_cls_intake.first_tag;
      shadow_size_q[disp_cls_intake.cls_group]  <= disp_cls_intake.size;
    end
    if (park_accept) begin
      shadow_generation_q[park_accepted.tag.index] <= park_accepted.tag.gen;
      shadow_tag_group_q[park_accepted.tag.index]  <= park_accepted.cls_group;
    end
  end

  // Tags of the window of the group whose walk ends
  always_comb begin
    for (int tag = 0; tag < ROB_DEPTH; tag++) begin
      window_mask[tag] = (TAG_W'(tag) - shadow_first_q[walk_end_group]) <
                         TAG_W'(shadow_size_q[walk_end_group]) &&
                         shadow_tag_group_q[tag] == walk_end_group;
    end
  end

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  // Reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk) clock_seen && !rst_n |-> cls_eng_park_ready == '0)
  else $error("dsd_classifier: park ready high in reset");

  assert_no_output_in_reset :
  assert property (@(posedge clk) clock_seen && !rst_n
      |-> !cls_disp_decision_valid && !cls_disp_rerun_valid)
  else $error("dsd_classifier: record offered in reset");

  // Park handshake
  assert_park_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cls_eng_park_ready))
  else $error("dsd_classifier: park ready to more than one engine");

  // Engines discard their records during a flush, so these two hold outside it
  assert_park_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !jp_flush |-> (cls_eng_park_ready & ~eng_cls_park_valid) == '0)
  else $error("dsd_classifier: park ready granted to an engine without a record");

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    assert_park_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_cls_park_valid[engine] && !cls_eng_park_ready[engine] && !jp_flush |=>
        jp_flush || (eng_cls_park_valid[engine] && $stable(
        eng_cls_park[engine]
    )))
    else $error("dsd_classifier: engine %0d withdrew or changed its park record", engine);
  end

  assert_park_in_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_accept |-> shadow_valid_q[park_accepted.cls_group] &&
      shadow_slot_q[park_accepted.cls_group] == park_accepted.slot &&
      park_offset < TAG_W'(shadow_size_q[park_accepted.cls_group]))
  else $error("dsd_classifier: park record outside an open window");

  assert_park_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_accept |-> !shadow_parked_q[park_accepted.tag.index])
  else $error("dsd_classifier: tag parked again before its re-run record left");

  // Under the window rule every voter parks before its group decides
  assert_no_late_park :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_accept |-> !shadow_decided_q[park_accepted.cls_group] &&
      !(cls_disp_decision_valid && cls_disp_decision.cls_group == park_accepted.cls_group))
  else $error("dsd_classifier: park record after its group's decision");

  // Intake
  assert_intake_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_take && disp_cls_intake.open |->
      disp_cls_intake.size != '0 && disp_cls_intake.size <= VOTE_N_W'(VOTE_N_MAX))
  else $error("dsd_classifier: group opened with window size %0d", disp_cls_intake.size);

  assert_open_free_number :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_take && disp_cls_intake.open |->
      !shadow_valid_q[disp_cls_intake.cls_group] || shadow_decided_q[disp_cls_intake.cls_group])
  else $error("dsd_classifier: group number opened again before its decision");

  assert_abstain_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_take && disp_cls_intake.abstain && !disp_cls_intake.open |->
      shadow_valid_q[disp_cls_intake.cls_group] &&
      !shadow_decided_q[disp_cls_intake.cls_group])
  else $error("dsd_classifier: abstention for a group that is not collecting votes");

  // Decision
  // Open order, independent of the group numbers: row a, column b is set
  // when a was in use as b opened
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_before_q <= '0;
    end else if (intake_take && disp_cls_intake.open) begin
      for (int group = 0; group < GROUPS; group++) begin
        opened_before_q[group][disp_cls_intake.cls_group] <=
            shadow_valid_q[group] && CLS_GROUP_W'(group) != disp_cls_intake.cls_group;
        opened_before_q[disp_cls_intake.cls_group][group] <= 1'b0;
      end
    end
  end

  // An older group that has been complete at least as long as the decided one
  // must have been decided before it
  always_comb begin
    older_waiting = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      if (opened_before_q[group][cls_disp_decision.cls_group] && shadow_valid_q[group] &&
          !shadow_decided_q[group] &&
          shadow_count_q[group] == (VOTE_N_W + 1)'(shadow_size_q[group]) &&
          decide_wait_q[group] >= decide_wait_q[cls_disp_decision.cls_group]) begin
        older_waiting = 1'b1;
      end
    end
  end

  assert_oldest_decided_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_disp_decision_valid && !jp_flush |-> !older_waiting)
  else $error("dsd_classifier: group %0d decided before an older complete group",
              $sampled(cls_disp_decision.cls_group));

  assert_decision_when_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_disp_decision_valid |-> shadow_valid_q[cls_disp_decision.cls_group] &&
      !shadow_decided_q[cls_disp_decision.cls_group] &&
      shadow_count_q[cls_disp_decision.cls_group] ==
      (VOTE_N_W + 1)'(shadow_size_q[cls_disp_decision.cls_group]))
  else
    $error(
        "dsd_classifier: decision for group %0d before count reached W or twice",
        cls_disp_decision.cls_group
    );

  assert_no_decision_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush && $past(
      jp_flush
  ) |-> !cls_disp_decision_valid)
  else $error("dsd_classifier: decision during a flush");

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    assert_decision_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        decide_wait_q[group] < WAIT_W'(DECIDE_WAIT_MAX))
    else $error("dsd_classifier: group %0d complete but not decided", group);
  end

  // Walker and re-run queue
  assert_walk_reads_parked :
  assert property (@(posedge clk) disable iff (!rst_n) walk_read |-> parked[walk_read_index])
  else $error("dsd_classifier: walker read a tag that is not parked");

  assert_walk_leaves_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_end |-> (parked & window_mask &
      ~(walk_read ? (ROB_DEPTH'(1) << walk_read_index) : '0)) == '0)
  else $error("dsd_classifier: walk of group %0d ended with a parked tag left", walk_end_group);

  assert_push_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) rerun_push |-> rerun_push_ready)
  else $error("dsd_classifier: re-run record pushed into a full queue");

  assert_rerun_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rerun_pop |-> rerun_parked && rerun_group_match)
  else $error("dsd_classifier: re-run record for tag %0h that is not parked", cls_disp_rerun.tag);

  assert_rerun_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      rerun_pop |-> shadow_decided_q[cls_disp_rerun.cls_group])
  else $error("dsd_classifier: re-run record before its group's decision");

  assert_rerun_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_disp_rerun_valid && !disp_cls_rerun_ready && !jp_flush |=>
      jp_flush || (cls_disp_rerun_valid && $stable(
      cls_disp_rerun
  )))
  else $error("dsd_classifier: re-run record changed before it was taken");

  // Idle
  assert_idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_idle |-> shadow_valid_q == '0 && shadow_parked_q == '0 && parked == '0 &&
      !cls_disp_rerun_valid && !cls_disp_decision_valid)
  else $error("dsd_classifier: idle while holding groups or records");

  assert_idle_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush && $past(jp_flush) |-> cls_idle)
  else $error("dsd_classifier: not idle in the second cycle of a flush");

  // REs in the park table, live and as the first cycle of the last flush found
  // them, for the testbench to compare at an abort
  int parked_count;
  int parked_at_flush;
  logic parked_flush_q;

  assign parked_count = $countones(parked);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) parked_flush_q <= 1'b0;
    else parked_flush_q <= jp_flush;
  end

  always_ff @(posedge clk) begin
    if (jp_flush && !parked_flush_q) parked_at_flush <= parked_count;
  end

  // Votes of every group from the park records, for the tie cover points
  logic [GROUPS-1:0][NI_MAX-1:0][3:0][VOTE_W-1:0] votes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      votes_q <= '0;
    end else if (jp_flush) begin
      votes_q <= '0;
    end else begin
      if (intake_take && disp_cls_intake.open) votes_q[disp_cls_intake.cls_group] <= '0;
      if (park_accept) begin
        for (int i = 0; i < NI_MAX; i++) begin
          if (park_accepted.vote[i].valid) begin
            votes_q[park_accepted.cls_group][i][park_accepted.vote[i].modulation] <=
                votes_q[park_accepted.cls_group][i][park_accepted.vote[i].modulation] + 1'b1;
          end
        end
      end
    end
  end

  // A tie puts V_i(l) + VBIAS level with V_i(m) for the lowest candidate l
  // and a higher one m, on any interferer of the deciding group
  job_cfg_t decision_cfg;
  logic tie;
  logic tie_three;
  logic [CAND_W-1:0] tie_cand;
  logic [VOTE_W-1:0] lowest_votes;
  logic lowest_found;

  assign decision_cfg = jp_cfg[shadow_slot_q[cls_disp_decision.cls_group]];

  always_comb begin
    tie = 1'b0;
    tie_three = 1'b0;
    tie_cand = '0;
    lowest_votes = '0;
    lowest_found = 1'b0;
    for (int i = 0; i < NI_MAX; i++) begin
      tie_cand = decision_cfg.cand[i];
      lowest_votes = '0;
      lowest_found = 1'b0;
      for (int m = 0; m < 4; m++) begin
        if (tie_cand[m] && !lowest_found) begin
          lowest_votes = votes_q[cls_disp_decision.cls_group][i][m];
          lowest_found = 1'b1;
        end
      end
      for (int m = 0; m < 4; m++) begin
        if (2'(i) < decision_cfg.ni && tie_cand[m] && lowest_found &&
            (tie_cand & ((CAND_W'(1) << m) - 1'b1)) != '0 &&
            9'(lowest_votes) + 9'(decision_cfg.vbias) ==
            9'(votes_q[cls_disp_decision.cls_group][i][m])) begin
          tie = 1'b1;
          if ($countones(tie_cand) >= 3) tie_three = 1'b1;
        end
      end
    end
  end

  `DSD_COVER(vote_tie, cls_disp_decision_valid && !jp_flush && tie)
  `DSD_COVER(vote_tie_three, cls_disp_decision_valid && !jp_flush && tie_three)

endmodule

bind dsd_classifier dsd_classifier_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_dsd_classifier_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .jp_cfg                 (jp_cfg),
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
    .cls_idle               (cls_idle),
    .parked                 (parked_q),
    .walk_read              (walk_read),
    .walk_read_index        (walk_read_index),
    .walk_end               (walk_end),
    .walk_end_group         (walk_end_group),
    .rerun_push             (u_walk.push),
    .rerun_push_ready       (u_walk.queue_ready)
);
