// Formal harness for dsd_classifier: park entry ownership, re-runs once per
// voter and the decision bound, with the rotation, the dispatcher and the
// engines modelled by the harness
module dsd_classifier_props
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES  = 2,
    parameter int WINDOW_MAX   = ROB_DEPTH / 2,
    parameter int DECIDE_BOUND = 4 + NUM_CLS_GROUPS,
    parameter bit OWNERSHIP    = 1'b1,
    parameter bit PROGRESS     = 1'b1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                jp_flush,
    input job_cfg_t     [  NUM_SLOTS-1:0]      jp_cfg,
    input logic                                alloc_pick,
    input logic                                retire_pick,
    input logic                                open_pick,
    input logic                                abstain_pick,
    input logic         [   VOTE_N_W-1:0]      size_pick,
    input logic         [     SLOT_W-1:0]      slot_pick,
    input logic         [NUM_ENGINES-1:0]      eng_cls_park_valid,
    input park_t        [NUM_ENGINES-1:0]      eng_cls_park,
    input logic                                disp_cls_rerun_ready,
    input logic                                watch_pick
);

  localparam int PTR_W = TAG_W + 1;
  localparam int WAIT_W = $clog2(DECIDE_BOUND + 2) + 1;

  logic          [NUM_ENGINES-1:0] cls_eng_park_ready;
  logic                            disp_cls_intake_valid;
  cls_intake_t                     disp_cls_intake;
  logic                            cls_disp_decision_valid;
  cls_decision_t                   cls_disp_decision;
  logic                            cls_disp_rerun_valid;
  rerun_t                          cls_disp_rerun;
  logic                            cls_idle;
  logic          [NI_MAX-1:0][3:0] cls_health_votes;

  dsd_classifier #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_classifier (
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
      .cls_health_votes       (cls_health_votes)
  );

  // Reset once, then run
  logic first_q = 1'b1;
  logic started_q = 1'b0;

  always @(posedge clk) begin
    first_q <= 1'b0;
    if (!first_q) begin
      started_q <= 1'b1;
    end
  end

  always @(*) begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Rotation, dispatcher and reorder buffer model
  // Tags are allocated in order and released in order, at most ROB_DEPTH in
  // flight. A window RE either abstains, which the intake record reports, or
  // is a voter, which is not released before its re-run record is taken.
  // Groups take numbers in order, and the window is the first W REs of the
  // group. A voter parks two cycles after its allocation at the earliest,
  // once its group's intake record has reached the group table.
  logic     [        PTR_W-1:0] next_q;
  logic     [        PTR_W-1:0] retire_q;
  logic     [ROB_DEPTH-1:0][1:0] age_q;
  logic     [ CLS_GROUP_W-1:0] group_next_q;
  logic     [ CLS_GROUP_W-1:0] open_group_q;
  logic     [    VOTE_N_W-1:0] window_left_q;
  logic     [    ROB_DEPTH-1:0] voting_q;
  logic     [    ROB_DEPTH-1:0] parked_q;
  logic     [    ROB_DEPTH-1:0] generation_q;
  logic     [ROB_DEPTH-1:0][CLS_GROUP_W-1:0] group_q;
  logic     [NUM_CLS_GROUPS-1:0] group_held;

  logic                            alloc;
  logic                            retire;
  logic                            open;
  logic                            in_window;
  logic                            voter;
  logic     [      CLS_GROUP_W-1:0] alloc_group;
  tag_t                            alloc_tag;
  logic     [NUM_ENGINES-1:0]      park_take;
  logic                            rerun_take;

  assign alloc_tag   = tag_t'(next_q);
  assign alloc       = rst_n && alloc_pick && !jp_flush && PTR_W'(next_q - retire_q) < PTR_W'(ROB_DEPTH);
  assign retire     = retire_pick && retire_q != next_q &&
                       !(voting_q[retire_q[TAG_W-1:0]] || parked_q[retire_q[TAG_W-1:0]]);
  assign open        = alloc && window_left_q == '0 && open_pick;
  assign in_window   = open || (alloc && window_left_q != '0);
  assign voter       = in_window && !abstain_pick;
  assign alloc_group = open ? group_next_q : open_group_q;
  assign park_take   = eng_cls_park_valid & cls_eng_park_ready;
  assign rerun_take  = cls_disp_rerun_valid & disp_cls_rerun_ready;

  always @(*) begin
    group_held = '0;
    for (int t = 0; t < ROB_DEPTH; t++) begin
      if (voting_q[t] || parked_q[t]) begin
        group_held[group_q[t]] = 1'b1;
      end
    end
  end

  // Intake record of the dispatcher, sent the cycle after the store write
  logic        intake_valid_q;
  cls_intake_t intake_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      intake_valid_q <= 1'b0;
    end else begin
      intake_valid_q <= open || (in_window && abstain_pick);
    end
    intake_q.cls_group <= alloc_group;
    intake_q.slot      <= slot_pick;
    intake_q.open      <= open;
    intake_q.first_tag <= open ? alloc_tag.index : '0;
    intake_q.size      <= open ? size_pick : '0;
    intake_q.abstain   <= in_window && abstain_pick;
  end

  assign disp_cls_intake_valid = intake_valid_q;
  assign disp_cls_intake       = intake_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_q        <= '0;
      retire_q     <= '0;
      group_next_q  <= '0;
      window_left_q <= '0;
      voting_q      <= '0;
      parked_q      <= '0;
    end else if (jp_flush) begin
      retire_q     <= next_q;
      window_left_q <= '0;
      voting_q      <= '0;
      parked_q      <= '0;
    end else begin
      next_q    <= next_q + PTR_W'(alloc);
      retire_q <= retire_q + PTR_W'(retire);
      if (open) begin
        group_next_q  <= group_next_q + 1'b1;
        open_group_q  <= group_next_q;
        window_left_q <= size_pick - 1'b1;
      end else if (in_window) begin
        window_left_q <= window_left_q - 1'b1;
      end
      for (int t = 0; t < ROB_DEPTH; t++) begin
        if (voter && alloc_tag.index == TAG_W'(t)) begin
          voting_q[t] <= 1'b1;
          age_q[t]    <= '0;
        end else if (age_q[t] != 2'd3) begin
          age_q[t] <= age_q[t] + 1'b1;
        end
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (park_take[e] && eng_cls_park[e].tag.index == TAG_W'(t)) begin
            voting_q[t] <= 1'b0;
            parked_q[t] <= 1'b1;
          end
        end
        if (rerun_take && cls_disp_rerun.tag.index == TAG_W'(t)) begin
          parked_q[t] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (voter) begin
      generation_q[alloc_tag.index] <= alloc_tag.gen;
      group_q[alloc_tag.index]      <= alloc_group;
    end
  end

  // Environment
  // Job parameters stay fixed and name one or two interferers. A window has
  // one to WINDOW_MAX REs. A group number is opened again only once its
  // previous group holds no voter, has decided and has been walked, which
  // the 16 numbers and the 12-RE minimum group give in the block. Engines
  // park only voters that have not parked, one engine per tag, and hold a
  // record until it is taken. jp_flush stays high until the classifier is
  // idle, and nothing is parked during it. The path, votes and visits of a
  // park record are held at zero, because no property reads them and the
  // solver runs deeper without them.
  always @(*) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      assume (jp_cfg[s].ni != '0);
    end
    if (open) begin
      assume (size_pick >= VOTE_N_W'(1) && size_pick <= VOTE_N_W'(WINDOW_MAX));
      assume (!group_held[group_next_q]);
      assume (!u_classifier.group_walk_q[group_next_q]);
      assume (!u_classifier.group_valid_q[group_next_q] ||
              u_classifier.group_decided_q[group_next_q]);
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (eng_cls_park_valid[e]) begin
        assume (!jp_flush);
        assume (voting_q[eng_cls_park[e].tag.index]);
        assume (age_q[eng_cls_park[e].tag.index] >= 2'd2);
        assume (generation_q[eng_cls_park[e].tag.index] == eng_cls_park[e].tag.gen);
        assume (group_q[eng_cls_park[e].tag.index] == eng_cls_park[e].cls_group);
        assume (eng_cls_park[e].path == '0 && eng_cls_park[e].vote == '0);
        assume (eng_cls_park[e].visits == '0 && !eng_cls_park[e].s1_cap_hit);
        for (int f = e + 1; f < NUM_ENGINES; f++) begin
          if (eng_cls_park_valid[f]) begin
            assume (eng_cls_park[f].tag.index != eng_cls_park[e].tag.index);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (started_q) begin
      assume (jp_cfg == $past(jp_cfg));
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if ($past(eng_cls_park_valid[e] && !cls_eng_park_ready[e]) && !jp_flush) begin
          assume (eng_cls_park_valid[e] && eng_cls_park[e] == $past(eng_cls_park[e]));
        end
      end
      if ($past(jp_flush && !cls_idle)) begin
        assume (jp_flush);
      end
    end
  end

  // Watched group
  // The solver picks one group at its open and counts its window REs as they
  // are allocated and reported (abstained or parked).
  logic                  watching_q;
  logic [CLS_GROUP_W-1:0] watch_group_q;
  logic [   VOTE_N_W-1:0] watch_size_q;
  logic [   VOTE_N_W-1:0] watch_reported_q;
  logic                  watch_decided_q;
  logic [     WAIT_W-1:0] decide_wait_q;
  logic [   VOTE_N_W-1:0] watch_parks;
  logic                  watch_decision;

  always @(*) begin
    watch_parks = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (park_take[e] && eng_cls_park[e].cls_group == watch_group_q) begin
        watch_parks = watch_parks + 1'b1;
      end
    end
  end

  assign watch_decision = watching_q && cls_disp_decision_valid &&
                          cls_disp_decision.cls_group == watch_group_q;

  always @(posedge clk) begin
    if (!rst_n || jp_flush) begin
      watching_q    <= 1'b0;
      decide_wait_q <= '0;
    end else if (!watching_q && open && watch_pick) begin
      watching_q       <= 1'b1;
      watch_group_q    <= group_next_q;
      watch_size_q     <= size_pick;
      watch_reported_q <= VOTE_N_W'(abstain_pick);
      watch_decided_q  <= 1'b0;
      decide_wait_q    <= '0;
    end else if (watching_q && open && group_next_q == watch_group_q) begin
      watching_q <= 1'b0;
    end else if (watching_q) begin
      watch_reported_q <= watch_reported_q + watch_parks +
                          VOTE_N_W'(in_window && abstain_pick && alloc_group == watch_group_q);
      if (watch_decision) begin
        watch_decided_q <= 1'b1;
      end
      if (!watch_decided_q && watch_reported_q == watch_size_q) begin
        if (decide_wait_q < WAIT_W'(DECIDE_BOUND)) begin
          decide_wait_q <= decide_wait_q + 1'b1;
        end
      end
    end
  end

  // Properties
  always @(posedge clk) begin
    if (!first_q && rst_n) begin
      if (OWNERSHIP) begin
        // a park record lands only on a free entry
        if (u_classifier.park_apply) begin
          assert (!u_classifier.parked_q[u_classifier.park_p1.tag.index]);
        end

        // the walker reads only entries that hold a record of its own group
        if (u_classifier.walk_read) begin
          assert (parked_q[u_classifier.walk_read_index]);
          assert (group_q[u_classifier.walk_read_index] == u_classifier.u_walk.group_q);
        end

        // every re-run record belongs to a parked voter, with its tag and
        // group, so no voter is re-run twice
        if (cls_disp_rerun_valid) begin
          assert (parked_q[cls_disp_rerun.tag.index]);
          assert (generation_q[cls_disp_rerun.tag.index] == cls_disp_rerun.tag.gen);
          assert (group_q[cls_disp_rerun.tag.index] == cls_disp_rerun.cls_group);
        end

        // the watched group decides once, and only after its whole window
        // has reported
        if (watch_decision) begin
          assert (watch_reported_q == watch_size_q);
          assert (!watch_decided_q);
        end
      end

      // a complete window is decided within DECIDE_BOUND cycles
      if (PROGRESS) begin
        if (watching_q && !watch_decided_q) begin
          assert (decide_wait_q < WAIT_W'(DECIDE_BOUND));
        end
      end
    end
  end

endmodule
