// Classifier walker and re-run queue
//
// The walker takes the oldest group whose walk bit is set and visits the tags
// of its window in order, one per cycle. A parked tag is read from the park
// table and its parked bit cleared, and one cycle later its record is judged
// against the group's decision and pushed into the re-run queue. A tag is only
// read while the queue has room for it, the push in flight included.
module dsd_classifier_walk
  import dsd_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           jp_flush,
    input  logic        [NUM_CLS_GROUPS-1:0]               group_walk,
    input  logic        [NUM_CLS_GROUPS-1:0][  SLOT_W-1:0] group_slot,
    input  logic        [NUM_CLS_GROUPS-1:0][   TAG_W-1:0] group_first,
    input  logic        [NUM_CLS_GROUPS-1:0][VOTE_N_W-1:0] group_size,
    input  mod_e        [NUM_CLS_GROUPS-1:0][  NI_MAX-1:0] group_decision,
    input  logic        [NUM_CLS_GROUPS-1:0]               group_parked,
    input  logic        [NUM_CLS_GROUPS-1:0]               group_generation,
    input  logic        [   CLS_GROUP_W-1:0]               newest_group,
    input  logic        [     ROB_DEPTH-1:0]               parked,
    input  logic        [     ROB_DEPTH-1:0]               generation,
    input  logic                                           late_park,
    input  logic        [   CLS_GROUP_W-1:0]               late_park_group,
    output logic        [     ROB_DEPTH-1:0]               walk_clear,
    output logic                                           walk_read,
    output logic        [         TAG_W-1:0]               walk_read_index,
    input  park_entry_t                                    walk_read_entry,
    output logic                                           walk_end,
    output logic        [   CLS_GROUP_W-1:0]               walk_end_group,
    output logic                                           walk_idle,
    output logic                                           cls_disp_rerun_valid,
    input  logic                                           disp_cls_rerun_ready,
    output rerun_t                                         cls_disp_rerun,
    output logic                                           rerun_empty
);

  localparam int GROUPS = NUM_CLS_GROUPS;
  localparam int LEVEL_W = $clog2(RERUN_DEPTH + 1);
  localparam int RERUN_W = $bits(rerun_t);

  // Group pick
  logic   [     GROUPS-1:0] pick_older;
  logic   [     GROUPS-1:0] pick_candidates;
  logic   [     GROUPS-1:0] pick;
  logic                     pick_take;
  logic   [CLS_GROUP_W-1:0] pick_group;
  logic   [     SLOT_W-1:0] pick_slot;
  logic   [      TAG_W-1:0] pick_first;
  logic   [   VOTE_N_W-1:0] pick_size;
  mod_e   [     NI_MAX-1:0] pick_decision;
  logic                     pick_parked;
  logic                     pick_generation;

  // Walk state
  logic                     active_q;
  logic   [CLS_GROUP_W-1:0] group_q;
  logic   [     SLOT_W-1:0] slot_q;
  logic   [      TAG_W-1:0] tag_q;
  logic   [   VOTE_N_W-1:0] left_q;
  mod_e   [     NI_MAX-1:0] decision_q;
  logic                     parked_group_q;
  logic                     walk_generation_q;
  logic                     rearm_q;
  logic                     late_here;
  logic                     parked_here;
  logic                     room;
  logic                     advance;
  logic                     finish;

  // Read stage and queue
  logic                     read_valid_p1;
  tag_t                     read_tag_p1;
  logic   [     SLOT_W-1:0] read_slot_p1;
  logic   [CLS_GROUP_W-1:0] read_group_p1;
  mod_e   [     NI_MAX-1:0] read_decision_p1;
  logic                     agree;
  rerun_t                   rerun_record;
  logic                     push;
  // The room check keeps every push accepted, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [    RERUN_W-1:0] queue_out;
  logic   [    LEVEL_W-1:0] queue_level;

  // Oldest group first
  // Numbers are opened in order, so the groups above the newest one are older
  // than those at or below it, and within each run the lower number is older.
  assign pick_older = group_walk & ~((GROUPS'(2) << newest_group) - 1'b1);
  assign pick_candidates = (pick_older != '0) ? pick_older : group_walk;
  assign pick = pick_candidates & (~pick_candidates + 1'b1);
  assign pick_take = ~active_q & (group_walk != '0) & ~jp_flush;

  always_comb begin
    pick_group      = '0;
    pick_slot       = '0;
    pick_first      = '0;
    pick_size       = '0;
    pick_decision   = '0;
    pick_parked     = 1'b0;
    pick_generation = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      if (pick[group]) begin
        pick_group      = pick_group | CLS_GROUP_W'(group);
        pick_slot       = pick_slot | group_slot[group];
        pick_first      = pick_first | group_first[group];
        pick_size       = pick_size | group_size[group];
        pick_decision   = pick_decision | group_decision[group];
        pick_parked     = pick_parked | group_parked[group];
        pick_generation = pick_generation | group_generation[group];
      end
    end
  end

  // Window visit
  // A parked bit of another generation belongs to an RE 128 tags later
  assign parked_here = parked[tag_q] & parked_group_q & (generation[tag_q] == walk_generation_q);
  assign room = (queue_level + LEVEL_W'(read_valid_p1)) < LEVEL_W'(RERUN_DEPTH);
  assign advance = active_q & (~parked_here | room);
  assign walk_read = active_q & parked_here & room;
  assign walk_read_index = tag_q;
  assign walk_clear = walk_read ? (ROB_DEPTH'(1) << tag_q) : '0;
  assign finish = advance & (left_q == VOTE_N_W'(1));

  // A late park record of the group being walked may land behind the walker,
  // so its walk bit then stays set and the window is visited again.
  assign late_here = late_park & (late_park_group == group_q);
  assign walk_end = finish & ~rearm_q & ~late_here;
  assign walk_end_group = group_q;
  assign walk_idle = ~active_q & ~read_valid_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      rearm_q  <= 1'b0;
    end else if (jp_flush) begin
      active_q <= 1'b0;
      rearm_q  <= 1'b0;
    end else if (pick_take) begin
      active_q <= 1'b1;
      rearm_q  <= 1'b0;
    end else if (active_q) begin
      if (finish) begin
        active_q <= 1'b0;
      end
      if (late_here) begin
        rearm_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      group_q        <= pick_group;
      slot_q         <= pick_slot;
      decision_q     <= pick_decision;
      parked_group_q <= pick_parked;
    end
  end

  // A pick and a step never meet, and each register takes one write with a select, so
  // that synthesis puts no x between two exclusive writes
  always_ff @(posedge clk) begin
    if (pick_take || advance) begin
      tag_q  <= pick_take ? pick_first : tag_q + 1'b1;
      left_q <= pick_take ? pick_size : left_q - 1'b1;
    end
    if (pick_take || (advance && tag_q == TAG_W'(ROB_DEPTH - 1))) begin
      walk_generation_q <= pick_take ? pick_generation : ~walk_generation_q;
    end
  end

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_p1 <= 1'b0;
    end else begin
      read_valid_p1 <= walk_read & ~jp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_read) begin
      read_tag_p1.gen   <= generation[tag_q];
      read_tag_p1.index <= tag_q;
      read_slot_p1      <= slot_q;
      read_group_p1     <= group_q;
      read_decision_p1  <= decision_q;
    end
  end

  // A voter agrees when every interferer it voted for got its vote
  always_comb begin
    agree = 1'b1;
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      if (walk_read_entry.vote[interferer].valid &&
          walk_read_entry.vote[interferer].modulation != read_decision_p1[interferer]) begin
        agree = 1'b0;
      end
    end
  end

  always_comb begin
    rerun_record.tag        = read_tag_p1;
    rerun_record.slot       = read_slot_p1;
    rerun_record.cls_group  = read_group_p1;
    rerun_record.resume     = agree;
    rerun_record.path       = walk_read_entry.path;
    rerun_record.visits     = walk_read_entry.visits;
    rerun_record.s1_cap_hit = walk_read_entry.s1_cap_hit;
  end

  // Re-run queue
  assign push = read_valid_p1 & ~jp_flush;

  dsd_fifo #(
      .WIDTH(RERUN_W),
      .DEPTH(RERUN_DEPTH)
  ) u_rerun_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (jp_flush),
      .in_valid (push),
      .in_ready (queue_ready),
      .in_data  (RERUN_W'(rerun_record)),
      .out_valid(cls_disp_rerun_valid),
      .out_ready(disp_cls_rerun_ready),
      .out_data (queue_out),
      .level    (queue_level)
  );

  assign cls_disp_rerun = rerun_t'(queue_out);
  assign rerun_empty = (queue_level == '0);

endmodule
