// Classifier
//
// Engines park the results of their extended runs here, one record per cycle
// through a round-robin arbiter, and the dispatcher reports every group's open
// and its abstaining window REs. We count each group's votes in a 16-entry
// table in flops and decide once the whole window has reported, the oldest
// complete group first. The walker (dsd_classifier_walk) then reads the
// group's parked records back and queues each one for the dispatcher as a
// resume or a re-run.
module dsd_classifier
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  job_cfg_t      [  NUM_SLOTS-1:0]      jp_cfg,
    input  logic                                 jp_flush,
    input  logic          [NUM_ENGINES-1:0]      eng_cls_park_valid,
    output logic          [NUM_ENGINES-1:0]      cls_eng_park_ready,
    input  park_t         [NUM_ENGINES-1:0]      eng_cls_park,
    input  logic                                 disp_cls_intake_valid,
    input  cls_intake_t                          disp_cls_intake,
    output logic                                 cls_disp_decision_valid,
    output cls_decision_t                        cls_disp_decision,
    output logic                                 cls_disp_rerun_valid,
    input  logic                                 disp_cls_rerun_ready,
    output rerun_t                               cls_disp_rerun,
    output logic                                 cls_idle,
    output logic          [     NI_MAX-1:0][3:0] cls_health_votes
);

  localparam int GROUPS = NUM_CLS_GROUPS;
  localparam int MODS = 4;
  localparam int SUM_W = VBIAS_W + 1;

  typedef logic [NI_MAX-1:0][MODS-1:0][VOTE_W-1:0] votes_t;

  // Park arbiter
  logic          [NUM_ENGINES-1:0]               park_ready_q;
  logic          [NUM_ENGINES-1:0]               park_take;
  logic          [NUM_ENGINES-1:0]               park_request;
  logic          [NUM_ENGINES-1:0]               park_upper;
  logic          [NUM_ENGINES-1:0]               park_candidates;
  logic          [NUM_ENGINES-1:0]               park_grant;
  logic          [NUM_ENGINES-1:0]               park_mask_q;
  park_t                                         park_record;

  // Input registers
  logic                                          park_valid_p1;
  // The job slot of a park record is not needed, because its group holds one
  /* verilator lint_off UNUSEDSIGNAL */
  park_t                                         park_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          intake_valid_p1;
  cls_intake_t                                   intake_p1;
  logic                                          park_apply;
  logic                                          intake_apply;
  logic          [     GROUPS-1:0]               open_hit;
  logic          [     GROUPS-1:0]               abstain_hit;
  logic          [     GROUPS-1:0]               park_hit;
  logic                                          park_late;

  // Group table
  logic          [     GROUPS-1:0]               group_valid_q;
  logic          [     GROUPS-1:0]               group_decided_q;
  logic          [     GROUPS-1:0]               group_walk_q;
  logic          [     GROUPS-1:0]               group_parked_q;
  logic          [     GROUPS-1:0]               group_generation_q;
  logic          [     GROUPS-1:0][  SLOT_W-1:0] group_slot_q;
  logic          [     GROUPS-1:0][   TAG_W-1:0] group_first_q;
  logic          [     GROUPS-1:0][VOTE_N_W-1:0] group_size_q;
  logic          [     GROUPS-1:0][VOTE_N_W-1:0] group_count_q;
  votes_t        [     GROUPS-1:0]               group_votes_q;
  mod_e          [     GROUPS-1:0][  NI_MAX-1:0] group_decision_q;
  logic          [CLS_GROUP_W-1:0]               newest_group_q;

  // Decision
  logic          [     GROUPS-1:0]               decide_ready;
  logic          [     GROUPS-1:0]               decide_older;
  logic          [     GROUPS-1:0]               decide_candidates;
  logic          [     GROUPS-1:0]               decide_pick;
  logic          [     GROUPS-1:0]               decide_hit;
  logic                                          decide_valid_p1;
  logic          [CLS_GROUP_W-1:0]               decide_group_p1;
  votes_t                                        decide_votes_p1;
  logic          [     NI_MAX-1:0][  CAND_W-1:0] decide_cand_p1;
  logic          [    VBIAS_W-1:0]               decide_vbias_p1;
  logic          [            1:0]               decide_ni_p1;
  logic          [CLS_GROUP_W-1:0]               decide_pick_group;
  votes_t                                        decide_pick_votes;
  logic          [     SLOT_W-1:0]               decide_pick_slot;
  mod_e          [     NI_MAX-1:0]               decide_result;
  logic                                          decision_valid_q;
  cls_decision_t                                 decision_q;

  // Park table and walker
  park_entry_t                                   park_entry;
  logic                                          walk_read;
  logic          [      TAG_W-1:0]               walk_read_index;
  park_entry_t                                   walk_read_entry;
  logic          [     GROUPS-1:0]               walk_end_hit;
  logic                                          walk_end;
  logic          [CLS_GROUP_W-1:0]               walk_end_group;
  logic                                          walk_idle;
  logic                                          rerun_empty;
  logic          [  ROB_DEPTH-1:0]               parked_q;
  logic          [  ROB_DEPTH-1:0]               park_set;
  logic          [  ROB_DEPTH-1:0]               walk_clear;
  logic          [  ROB_DEPTH-1:0]               generation_q;

  logic          [     NI_MAX-1:0][    MODS-1:0] health_votes_q;

  // Round-robin park arbiter
  // Ready is a flop granted from the previous cycle's requests. An engine
  // that is taken this cycle may present a new record next cycle, so it is
  // left out of the next grant, and a granted engine always has a record.
  assign park_take = eng_cls_park_valid & park_ready_q;
  assign park_request = eng_cls_park_valid & ~park_take;
  assign park_upper = park_request & park_mask_q;
  assign park_candidates = (park_upper != '0) ? park_upper : park_request;
  assign park_grant = park_candidates & (~park_candidates + 1'b1);
  assign cls_eng_park_ready = park_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_ready_q <= '0;
      park_mask_q  <= '0;
    end else begin
      park_ready_q <= park_grant;
      if (park_grant != '0) begin
        park_mask_q <= ~((park_grant << 1) - 1'b1);
      end
    end
  end

  always_comb begin
    park_record = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (park_take[engine]) begin
        park_record = park_record | eng_cls_park[engine];
      end
    end
  end

  // Input registers
  // Records that arrive during a flush are taken and dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_p1   <= 1'b0;
      intake_valid_p1 <= 1'b0;
    end else begin
      park_valid_p1   <= (park_take != '0) & ~jp_flush;
      intake_valid_p1 <= disp_cls_intake_valid & ~jp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (park_take != '0) begin
      park_p1 <= park_record;
    end
    if (disp_cls_intake_valid) begin
      intake_p1 <= disp_cls_intake;
    end
  end

  assign park_apply   = park_valid_p1 & ~jp_flush;
  assign intake_apply = intake_valid_p1 & ~jp_flush;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      open_hit[group] = intake_apply & intake_p1.open &
                        (intake_p1.cls_group == CLS_GROUP_W'(group));
      abstain_hit[group] = intake_apply & intake_p1.abstain &
                           (intake_p1.cls_group == CLS_GROUP_W'(group));
      park_hit[group] = park_apply & (park_p1.cls_group == CLS_GROUP_W'(group));
    end
  end

  // A park record after its group's decision is parked as usual and walked again
  assign park_late = park_apply & group_decided_q[park_p1.cls_group];

  // Park table
  dsd_ram_1r1w #(
      .WIDTH($bits(park_entry_t)),
      .DEPTH(ROB_DEPTH)
  ) u_park_table (
      .clk    (clk),
      .wr_en  (park_apply),
      .wr_addr(park_p1.tag.index),
      .wr_data(park_entry),
      .rd_en  (walk_read),
      .rd_addr(walk_read_index),
      .rd_data(walk_read_entry)
  );

  always_comb begin
    park_entry.path = park_p1.path;
    park_entry.vote = park_p1.vote;
    park_entry.visits = park_p1.visits;
    park_entry.s1_cap_hit = park_p1.s1_cap_hit;
  end

  // Parked bits and generations
  assign park_set = park_apply ? (ROB_DEPTH'(1) << park_p1.tag.index) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= '0;
    end else if (jp_flush) begin
      parked_q <= '0;
    end else begin
      parked_q <= (parked_q & ~walk_clear) | park_set;
    end
  end

  always_ff @(posedge clk) begin
    if (park_apply) begin
      generation_q[park_p1.tag.index] <= park_p1.tag.gen;
    end
  end

  // Group table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q   <= '0;
      group_decided_q <= '0;
      group_walk_q    <= '0;
      group_count_q   <= '0;
    end else if (jp_flush) begin
      group_valid_q   <= '0;
      group_decided_q <= '0;
      group_walk_q    <= '0;
      group_count_q   <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        if (open_hit[group]) begin
          group_valid_q[group]   <= 1'b1;
          group_decided_q[group] <= 1'b0;
          group_walk_q[group]    <= 1'b0;
          group_count_q[group]   <= VOTE_N_W'(abstain_hit[group]);
        end else begin
          if (abstain_hit[group] || park_hit[group]) begin
            group_count_q[group] <= group_count_q[group] + VOTE_N_W'(abstain_hit[group]) +
                                    VOTE_N_W'(park_hit[group]);
          end
          if (decide_hit[group]) begin
            group_decided_q[group] <= 1'b1;
          end
          if (decide_hit[group] || (park_late && park_hit[group])) begin
            group_walk_q[group] <= 1'b1;
          end else if (walk_end_hit[group]) begin
            group_walk_q[group] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (open_hit[group]) begin
        group_slot_q[group]  <= intake_p1.slot;
        group_first_q[group] <= intake_p1.first_tag;
        group_size_q[group]  <= intake_p1.size;
        group_votes_q[group] <= '0;
      end else if (park_hit[group]) begin
        for (int interferer = 0; interferer < NI_MAX; interferer++) begin
          for (int modulation = 0; modulation < MODS; modulation++) begin
            if (park_p1.vote[interferer].valid &&
                park_p1.vote[interferer].modulation == mod_e'(modulation)) begin
              group_votes_q[group][interferer][modulation] <=
                  group_votes_q[group][interferer][modulation] + 1'b1;
            end
          end
        end
      end
      if (decide_hit[group]) begin
        group_decision_q[group] <= decide_result;
      end
    end
  end

  // Generation of each window's first tag, taken from its park records. The
  // walker only takes a parked tag of its own generation, because once an
  // abstaining RE of the window has left, its index can be parked again by
  // an RE 128 tags later before the walker gets there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_parked_q <= '0;
    end else if (jp_flush) begin
      group_parked_q <= '0;
    end else begin
      group_parked_q <= (group_parked_q & ~open_hit) | park_hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (park_hit[group]) begin
        group_generation_q[group] <= park_p1.tag.gen ^ (park_p1.tag.index < group_first_q[group]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_group_q <= '0;
    end else if (intake_apply && intake_p1.open) begin
      newest_group_q <= intake_p1.cls_group;
    end
  end

  // Decision, stage 1: pick the oldest complete group
  // The group in stage 2 still reads as undecided for one cycle, so it is
  // left out of the pick.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      decide_ready[group] = group_valid_q[group] & ~group_decided_q[group] &
                            (group_count_q[group] == group_size_q[group]) &
                            ~(decide_valid_p1 && decide_group_p1 == CLS_GROUP_W'(group));
    end
  end

  // Oldest complete group first, in the walker's order: numbers are opened in
  // turn, so those above the newest number are older than those at or below it
  assign decide_older = decide_ready & ~((GROUPS'(2) << newest_group_q) - 1'b1);
  assign decide_candidates = (decide_older != '0) ? decide_older : decide_ready;
  assign decide_pick = decide_candidates & (~decide_candidates + 1'b1);

  always_comb begin
    decide_pick_group = '0;
    decide_pick_votes = '0;
    decide_pick_slot  = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (decide_pick[group]) begin
        decide_pick_group = decide_pick_group | CLS_GROUP_W'(group);
        decide_pick_votes = decide_pick_votes | group_votes_q[group];
        decide_pick_slot  = decide_pick_slot | group_slot_q[group];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_p1 <= 1'b0;
    end else begin
      decide_valid_p1 <= (decide_ready != '0) & ~jp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_ready != '0) begin
      decide_group_p1 <= decide_pick_group;
      decide_votes_p1 <= decide_pick_votes;
      decide_cand_p1  <= jp_cfg[decide_pick_slot].cand;
      decide_vbias_p1 <= jp_cfg[decide_pick_slot].vbias;
      decide_ni_p1    <= jp_cfg[decide_pick_slot].ni;
    end
  end

  // Decision, stage 2: biased vote of every interferer
  function automatic mod_e decide(input logic [CAND_W-1:0] cand,
                                  input logic [MODS-1:0][VOTE_W-1:0] votes,
                                  input logic [VBIAS_W-1:0] vbias);
    logic [1:0] lowest;
    logic [SUM_W-1:0] threshold;
    mod_e choice;
    lowest = '0;
    for (int modulation = MODS - 1; modulation >= 0; modulation--) begin
      if (cand[modulation]) begin
        lowest = 2'(modulation);
      end
    end
    threshold = SUM_W'(votes[lowest]) + SUM_W'(vbias);
    choice = mod_e'(lowest);
    for (int modulation = 0; modulation < MODS; modulation++) begin
      if (cand[modulation] && 2'(modulation) > lowest &&
          threshold < SUM_W'(votes[modulation])) begin
        choice = mod_e'(modulation);
      end
    end
    return choice;
  endfunction

  always_comb begin
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      if (2'(interferer) < decide_ni_p1) begin
        decide_result[interferer] =
            decide(decide_cand_p1[interferer], decide_votes_p1[interferer], decide_vbias_p1);
      end else begin
        decide_result[interferer] = MOD_QPSK;
      end
    end
  end

  // The table takes the decision in the same edge as the record register
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      decide_hit[group] = decide_valid_p1 & (decide_group_p1 == CLS_GROUP_W'(group));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid_q <= 1'b0;
    end else begin
      decision_valid_q <= decide_valid_p1 & ~jp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid_p1) begin
      decision_q.cls_group <= decide_group_p1;
      decision_q.decision  <= decide_result;
    end
  end

  assign cls_disp_decision_valid = decision_valid_q;
  assign cls_disp_decision       = decision_q;

  // Walker and re-run queue
  dsd_classifier_walk u_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .jp_flush            (jp_flush),
      .group_walk          (group_walk_q),
      .group_slot          (group_slot_q),
      .group_first         (group_first_q),
      .group_size          (group_size_q),
      .group_decision      (group_decision_q),
      .group_parked        (group_parked_q),
      .group_generation    (group_generation_q),
      .newest_group        (newest_group_q),
      .parked              (parked_q),
      .generation          (generation_q),
      .late_park           (park_late),
      .late_park_group     (park_p1.cls_group),
      .walk_clear          (walk_clear),
      .walk_read           (walk_read),
      .walk_read_index     (walk_read_index),
      .walk_read_entry     (walk_read_entry),
      .walk_end            (walk_end),
      .walk_end_group      (walk_end_group),
      .walk_idle           (walk_idle),
      .cls_disp_rerun_valid(cls_disp_rerun_valid),
      .disp_cls_rerun_ready(disp_cls_rerun_ready),
      .cls_disp_rerun      (cls_disp_rerun),
      .rerun_empty         (rerun_empty)
  );

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      walk_end_hit[group] = walk_end & (walk_end_group == CLS_GROUP_W'(group));
    end
  end

  // Vote strobes for the health counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_votes_q <= '0;
    end else begin
      for (int interferer = 0; interferer < NI_MAX; interferer++) begin
        for (int modulation = 0; modulation < MODS; modulation++) begin
          health_votes_q[interferer][modulation] <=
              park_apply & park_p1.vote[interferer].valid &
              (park_p1.vote[interferer].modulation == mod_e'(modulation));
        end
      end
    end
  end

  assign cls_health_votes = health_votes_q;

  // Idle report
  assign cls_idle = (group_valid_q == '0) & (parked_q == '0) & rerun_empty & walk_idle &
                    ~park_valid_p1 & ~intake_valid_p1 & ~decide_valid_p1 & ~decision_valid_q;

endmodule
