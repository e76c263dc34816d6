// Classifier unit test with its own reference of the vote and the walk
module tb_classifier;
  import dsd_pkg::*;

  localparam int NUM_ENGINES = 16;
  localparam int TAGS = 2 * ROB_DEPTH;
  localparam int MODS = 4;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int DRAIN_TIMEOUT = 20000;
  localparam int DECIDE_TIMEOUT = 40;

  logic                                      clk;
  logic                                      rst_n;
  job_cfg_t      [  NUM_SLOTS-1:0]           jp_cfg;
  logic                                      jp_flush;
  logic          [NUM_ENGINES-1:0]           eng_cls_park_valid;
  logic          [NUM_ENGINES-1:0]           cls_eng_park_ready;
  park_t         [NUM_ENGINES-1:0]           eng_cls_park;
  logic                                      disp_cls_intake_valid;
  cls_intake_t                               disp_cls_intake;
  logic                                      cls_disp_decision_valid;
  cls_decision_t                             cls_disp_decision;
  logic                                      cls_disp_rerun_valid;
  logic                                      disp_cls_rerun_ready;
  rerun_t                                    cls_disp_rerun;
  logic                                      cls_idle;
  logic          [     NI_MAX-1:0][MODS-1:0] cls_health_votes;

  dsd_classifier #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dut (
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

  // Window RE kinds
  typedef enum int {
    RE_ABSTAIN,
    RE_VOTER,
    RE_LATE,
    RE_AFTER
  } re_kind_e;

  typedef struct {
    int       number;
    int       slot;
    int       first;
    int       size;
    int       window;
    int       issued;
    int       reported;
    int       votes[NI_MAX][MODS];
    bit       decided;
    int       decided_cycle;
    int       complete_cycle;
    int       retire_delay;
    int       voters[$];
    int       next_voter;
    park_t    records[int];
    re_kind_e kinds[$];
  } group_t;

  typedef struct {
    int    engine_ready_cycle;
    park_t record;
  } pending_park_t;

  // Reference state
  int            seed;
  int            cycle;
  int            errors;
  group_t        groups              [int];
  int            live_serial         [NUM_CLS_GROUPS];
  int            next_serial;
  int            filling_serial;
  int            next_number;
  int            next_tag;
  int            head_tag;
  re_kind_e      tag_kind            [          TAGS];
  int            tag_serial          [          TAGS];
  bit            tag_retired         [          TAGS];
  rerun_t        expected_rerun      [int];
  int            expected_serial     [int];
  bit            expected_late       [int];
  pending_park_t engine_queue        [   NUM_ENGINES] [   $];
  pending_park_t late_queue          [             $];
  bit            park_taken          [   NUM_ENGINES];
  int            expected_votes      [        NI_MAX] [MODS];
  int            seen_votes          [        NI_MAX] [MODS];
  park_t         last_accepted;
  bit            last_accepted_valid;

  // Stimulus controls
  int            issue_percent;
  int            abstain_percent;
  int            drop_percent;
  int            ready_percent;
  int            late_percent;
  int            tie_percent;
  int            max_delay;
  int            stall_cycles;
  bit            allow_stalls;
  bit            issue_enable;
  bit            first_park_now;

  // Statistics
  int            decisions;
  int            reruns;
  int            resumes;
  int            parks;
  int            abstentions;
  int            ties;
  int            empty_windows;
  int            late_parks;
  int            full_cycles;
  int            flushes;
  int            cand_sizes          [             5];
  int            tie_decisions;
  int            voteless_decisions;
  int            decisions_by_ni     [    NI_MAX + 1];
  int            tags_full_cycles;
  int            oldest_first_runs;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $error("tb_classifier cycle %0d: %s", cycle, message);
  endtask

  // Reference vote, written from the detection chapter: the highest-order
  // candidate m with V(l) + VBIAS < V(m) wins, else the lowest candidate l
  function automatic mod_e reference_decision(input logic [CAND_W-1:0] cand, input int votes[MODS],
                                              input int vbias);
    int lowest;
    lowest = -1;
    for (int modulation = 0; modulation < MODS; modulation++) begin
      if (cand[modulation] && lowest < 0) begin
        lowest = modulation;
      end
    end
    for (int modulation = MODS - 1; modulation > lowest; modulation--) begin
      if (cand[modulation] && votes[lowest] + vbias < votes[modulation]) begin
        return mod_e'(modulation);
      end
    end
    return mod_e'(lowest);
  endfunction

  function automatic int reference_lowest(input logic [CAND_W-1:0] cand);
    for (int modulation = 0; modulation < MODS; modulation++) begin
      if (cand[modulation]) begin
        return modulation;
      end
    end
    return 0;
  endfunction

  function automatic logic [CAND_W-1:0] random_cand();
    logic [CAND_W-1:0] cand;
    int                size;
    size = $urandom_range(2, 4);
    cand = '0;
    while ($countones(
        cand
    ) < size) begin
      cand[$urandom_range(0, MODS-1)] = 1'b1;
    end
    return cand;
  endfunction

  function automatic job_cfg_t random_cfg();
    job_cfg_t cfg;
    for (int index = 0; index < $bits(job_cfg_t); index++) begin
      cfg[index] = 1'($urandom);
    end
    cfg.ni = 2'($urandom_range(1, NI_MAX));
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      cfg.cand[interferer] = random_cand();
    end
    case ($urandom_range(
        0, 3
    ))
      0: cfg.vbias = '0;
      1: cfg.vbias = VBIAS_W'($urandom_range(1, 8));
      2: cfg.vbias = VBIAS_W'($urandom_range(0, 40));
      default: cfg.vbias = VBIAS_W'($urandom);
    endcase
    return cfg;
  endfunction

  function automatic int candidate_list(input logic [CAND_W-1:0] cand, output int list[$]);
    list.delete();
    for (int modulation = 0; modulation < MODS; modulation++) begin
      if (cand[modulation]) begin
        list.push_back(modulation);
      end
    end
    return list.size();
  endfunction

  // Votes of a window's voters, one column per interferer. A tie plan gives
  // the lowest candidate a votes and another candidate a + VBIAS + delta.
  task automatic plan_votes(input int serial, input int voter_count, output vote_t plan[$]);
    job_cfg_t cfg;
    vote_t    column[NI_MAX][$];
    cfg = jp_cfg[groups[serial].slot];
    plan.delete();
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      int list[$];
      void'(candidate_list(cfg.cand[interferer], list));
      if (interferer < int'(cfg.ni) && $urandom_range(
              1, 100
          ) <= tie_percent && int'(cfg.vbias) < voter_count) begin
        int lowest_votes;
        int other;
        int other_votes;
        lowest_votes = $urandom_range(0, (voter_count - int'(cfg.vbias)) / 2);
        other_votes  = lowest_votes + int'(cfg.vbias) + $urandom_range(0, 2) - 1;
        if (other_votes < 0) other_votes = 0;
        if (lowest_votes + other_votes > voter_count) other_votes = voter_count - lowest_votes;
        other = list[$urandom_range(1, list.size()-1)];
        for (int voter = 0; voter < voter_count; voter++) begin
          vote_t vote;
          if (voter < lowest_votes) begin
            vote.valid = 1'b1;
            vote.modulation = mod_e'(list[0]);
          end else if (voter < lowest_votes + other_votes) begin
            vote.valid = 1'b1;
            vote.modulation = mod_e'(other);
          end else begin
            vote.valid = 1'b0;
            vote.modulation = mod_e'($urandom_range(0, 3));
          end
          column[interferer].push_back(vote);
        end
        column[interferer].shuffle();
        ties++;
      end else begin
        int favourite;
        favourite = list[$urandom_range(0, list.size()-1)];
        for (int voter = 0; voter < voter_count; voter++) begin
          vote_t vote;
          vote.valid = (interferer < int'(cfg.ni)) && ($urandom_range(1, 100) > drop_percent);
          if ($urandom_range(0, 1) == 0) begin
            vote.modulation = mod_e'(favourite);
          end else begin
            vote.modulation = mod_e'(list[$urandom_range(0, list.size()-1)]);
          end
          if (!vote.valid) begin
            vote.modulation = mod_e'($urandom_range(0, 3));
          end
          column[interferer].push_back(vote);
        end
      end
    end
    for (int voter = 0; voter < voter_count; voter++) begin
      for (int interferer = 0; interferer < NI_MAX; interferer++) begin
        plan.push_back(column[interferer][voter]);
      end
    end
  endtask

  function automatic bit group_dead(input int serial);
    if (serial < 0 || !groups.exists(serial)) begin
      return 1'b1;
    end
    if (!groups[serial].decided || groups[serial].issued != groups[serial].size) begin
      return 1'b0;
    end
    for (int offset = 0; offset < groups[serial].size; offset++) begin
      if (!tag_retired[(groups[serial].first+offset)%TAGS]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int tags_in_flight();
    return (next_tag - head_tag + TAGS) % TAGS;
  endfunction

  // Open the next group: 12 to 72 REs, window of N capped at the group
  task automatic open_group();
    int    serial;
    int    voter_count;
    vote_t plan[$];
    int    plan_index;
    int    slot;
    group_t fresh;
    serial = next_serial++;
    slot = $urandom_range(0, NUM_SLOTS - 1);
    fresh.number = next_number;
    fresh.slot = slot;
    fresh.first = next_tag;
    fresh.issued = 0;
    fresh.reported = 0;
    fresh.decided = 1'b0;
    fresh.decided_cycle = 0;
    fresh.complete_cycle = 0;
    fresh.next_voter = 0;
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      for (int modulation = 0; modulation < MODS; modulation++) begin
        fresh.votes[interferer][modulation] = 0;
      end
    end
    groups[serial] = fresh;
    groups[serial].size = 12 * $urandom_range(1, 6);
    groups[serial].window = $urandom_range(0, 3) == 0 ? $urandom_range(1, 12) :
        $urandom_range(1, VOTE_N_MAX);
    if (groups[serial].window > groups[serial].size) begin
      groups[serial].window = groups[serial].size;
    end
    groups[serial].retire_delay = $urandom_range(0, 20);
    cand_sizes[$countones(jp_cfg[slot].cand[0])]++;
    if (jp_cfg[slot].ni == 2) begin
      cand_sizes[$countones(jp_cfg[slot].cand[1])]++;
    end

    // Window members
    voter_count = 0;
    for (int offset = 0; offset < groups[serial].window; offset++) begin
      re_kind_e kind;
      if ($urandom_range(1, 100) <= abstain_percent) begin
        kind = ($urandom_range(1, 100) <= late_percent) ? RE_LATE : RE_ABSTAIN;
      end else begin
        kind = RE_VOTER;
        voter_count++;
      end
      groups[serial].kinds.push_back(kind);
    end
    plan_votes(serial, voter_count, plan);
    plan_index = 0;
    for (int offset = 0; offset < groups[serial].window; offset++) begin
      if (groups[serial].kinds[offset] == RE_VOTER || groups[serial].kinds[offset] == RE_LATE) begin
        park_t record;
        int    tag;
        tag = (next_tag + offset) % TAGS;
        for (int index = 0; index < $bits(park_t); index++) begin
          record[index] = 1'($urandom);
        end
        record.tag = tag_t'(tag);
        record.slot = SLOT_W'(slot);
        record.cls_group = CLS_GROUP_W'(next_number);
        if (groups[serial].kinds[offset] == RE_VOTER) begin
          for (int interferer = 0; interferer < NI_MAX; interferer++) begin
            record.vote[interferer] = plan[plan_index++];
          end
        end
        groups[serial].records[tag] = record;
      end
    end
    if (voter_count == 0 || plan.size() == 0) begin
      empty_windows++;
    end
    live_serial[next_number] = serial;
    filling_serial = serial;
    next_number = (next_number + 1) % NUM_CLS_GROUPS;
  endtask

  // Issue one RE of the group being filled, as the dispatcher writes its store
  task automatic issue_re();
    int serial;
    int offset;
    int tag;
    disp_cls_intake_valid = 1'b0;
    for (int index = 0; index < $bits(cls_intake_t); index++) begin
      disp_cls_intake[index] = 1'($urandom);
    end
    if (!issue_enable || $urandom_range(1, 100) > issue_percent) begin
      return;
    end
    if (tags_in_flight() >= ROB_DEPTH) begin
      return;
    end
    if (filling_serial < 0 || groups[filling_serial].issued == groups[filling_serial].size) begin
      if (!group_dead(live_serial[next_number])) begin
        return;
      end
      open_group();
    end
    serial = filling_serial;
    offset = groups[serial].issued;
    tag = next_tag;
    next_tag = (next_tag + 1) % TAGS;
    groups[serial].issued++;
    tag_serial[tag]  = serial;
    tag_retired[tag] = 1'b0;
    if (offset < groups[serial].window) begin
      tag_kind[tag] = groups[serial].kinds[offset];
    end else begin
      tag_kind[tag] = RE_AFTER;
    end

    if (offset == 0 || tag_kind[tag] == RE_ABSTAIN || tag_kind[tag] == RE_LATE) begin
      disp_cls_intake_valid = 1'b1;
      disp_cls_intake.cls_group = CLS_GROUP_W'(groups[serial].number);
      disp_cls_intake.slot = SLOT_W'(groups[serial].slot);
      disp_cls_intake.open = (offset == 0);
      disp_cls_intake.abstain = (tag_kind[tag] == RE_ABSTAIN || tag_kind[tag] == RE_LATE);
      if (offset == 0) begin
        disp_cls_intake.first_tag = TAG_W'(tag);
        disp_cls_intake.size = VOTE_N_W'(groups[serial].window);
      end
      if (disp_cls_intake.abstain) begin
        groups[serial].reported++;
        abstentions++;
        if (tag_kind[tag] == RE_ABSTAIN) begin
          tag_retired[tag] = 1'b1;
        end
      end
    end

    if (tag_kind[tag] == RE_VOTER) begin
      pending_park_t pending;
      int            engine;
      engine = $urandom_range(0, NUM_ENGINES - 1);
      pending.engine_ready_cycle = first_park_now ? cycle :
          cycle + 1 + $urandom_range(0, max_delay);
      pending.record = groups[serial].records[tag];
      engine_queue[engine].push_back(pending);
      groups[serial].voters.push_back(tag);
    end
    if (groups[serial].reported == groups[serial].window && groups[serial].complete_cycle == 0) begin
      groups[serial].complete_cycle = cycle + 1;
    end
  endtask

  // Engines present their records in their own order once they are done
  task automatic drive_engines();
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (!eng_cls_park_valid[engine] || park_taken[engine]) begin
        eng_cls_park_valid[engine] = 1'b0;
        for (int index = 0; index < $bits(park_t); index++) begin
          eng_cls_park[engine][index] = 1'($urandom);
        end
        if (engine_queue[engine].size() != 0 &&
            engine_queue[engine][0].engine_ready_cycle <= cycle) begin
          eng_cls_park_valid[engine] = 1'b1;
          eng_cls_park[engine] = engine_queue[engine].pop_front().record;
        end
      end
    end
  endtask

  // Late records stand for results that arrive after their group's decision
  task automatic drive_late();
    for (int index = 0; index < late_queue.size(); index++) begin
      if (late_queue[index].engine_ready_cycle <= cycle) begin
        engine_queue[$urandom_range(0, NUM_ENGINES-1)].push_back(late_queue[index]);
        late_queue.delete(index);
        break;
      end
    end
  endtask

  task automatic drive_ready();
    if (stall_cycles > 0) begin
      stall_cycles--;
      disp_cls_rerun_ready = 1'b0;
    end else begin
      if (allow_stalls && $urandom_range(0, 399) == 0) begin
        stall_cycles = $urandom_range(10, 200);
      end
      disp_cls_rerun_ready = ($urandom_range(1, 100) <= ready_percent);
    end
  endtask

  task automatic drive();
    issue_re();
    drive_late();
    drive_engines();
    drive_ready();
  endtask

  // Expected re-run records once a group has decided
  task automatic judge_group(input int serial, input mod_e decision[NI_MAX]);
    foreach (groups[serial].records[tag]) begin
      park_t  record;
      rerun_t expected;
      bit     agree;
      record = groups[serial].records[tag];
      if (tag_kind[tag] == RE_LATE) begin
        continue;
      end
      agree = 1'b1;
      for (int interferer = 0; interferer < NI_MAX; interferer++) begin
        if (record.vote[interferer].valid && record.vote[interferer].modulation != decision[interferer]) begin
          agree = 1'b0;
        end
      end
      expected.tag = record.tag;
      expected.slot = record.slot;
      expected.cls_group = record.cls_group;
      expected.resume = agree;
      expected.path = record.path;
      expected.visits = record.visits;
      expected.s1_cap_hit = record.s1_cap_hit;
      expected_rerun[tag] = expected;
      expected_serial[tag] = serial;
      expected_late[tag] = 1'b0;
    end
  endtask

  // A late record votes as the decision or against it and is queued after it
  task automatic send_late(input int serial, input mod_e decision[NI_MAX]);
    foreach (groups[serial].records[tag]) begin
      pending_park_t pending;
      rerun_t        expected;
      bit            agree;
      if (tag_kind[tag] != RE_LATE) begin
        continue;
      end
      pending.record = groups[serial].records[tag];
      agree = 1'b1;
      for (int interferer = 0; interferer < NI_MAX; interferer++) begin
        pending.record.vote[interferer].valid = (interferer < int'(jp_cfg[groups[serial].slot].ni));
        pending.record.vote[interferer].modulation = $urandom_range(0, 1) ? decision[interferer] :
            mod_e'($urandom_range(0, 3));
        if (pending.record.vote[interferer].valid &&
            pending.record.vote[interferer].modulation != decision[interferer]) begin
          agree = 1'b0;
        end
      end
      pending.engine_ready_cycle = cycle + $urandom_range(0, 30);
      late_queue.push_back(pending);
      expected.tag = pending.record.tag;
      expected.slot = pending.record.slot;
      expected.cls_group = pending.record.cls_group;
      expected.resume = agree;
      expected.path = pending.record.path;
      expected.visits = pending.record.visits;
      expected.s1_cap_hit = pending.record.s1_cap_hit;
      expected_rerun[tag] = expected;
      expected_serial[tag] = serial;
      expected_late[tag] = 1'b1;
    end
  endtask

  task automatic check_decision();
    int       serial;
    job_cfg_t cfg;
    mod_e     decision[NI_MAX];
    serial = live_serial[cls_disp_decision.cls_group];
    if (serial < 0 || !groups.exists(serial)) begin
      fail($sformatf("decision for group number %0d, which is not open", cls_disp_decision.cls_group
           ));
      return;
    end
    if (groups[serial].decided) begin
      fail($sformatf("second decision for group %0d", serial));
      return;
    end
    if (groups[serial].reported != groups[serial].window) begin
      fail($sformatf(
           "group %0d decided with %0d of %0d window REs reported",
           serial,
           groups[serial].reported,
           groups[serial].window
           ));
    end
    // An older group that was complete no later than this one goes first
    foreach (groups[other]) begin
      if (other < serial && !groups[other].decided && groups[other].complete_cycle != 0 &&
          groups[serial].complete_cycle != 0 &&
          groups[other].complete_cycle <= groups[serial].complete_cycle) begin
        fail($sformatf(
             "group %0d decided before group %0d, which is older and complete since cycle %0d",
             serial,
             other,
             groups[other].complete_cycle
             ));
      end
    end
    cfg = jp_cfg[groups[serial].slot];
    decisions_by_ni[cfg.ni]++;
    if (groups[serial].votes == '{default: '{default: 0}}) begin
      voteless_decisions++;
    end
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      int votes[MODS];
      for (int modulation = 0; modulation < MODS; modulation++) begin
        votes[modulation] = groups[serial].votes[interferer][modulation];
      end
      decision[interferer] = cls_disp_decision.decision[interferer];
      if (interferer < int'(cfg.ni)) begin
        mod_e expected;
        expected = reference_decision(cfg.cand[interferer], votes, int'(cfg.vbias));
        for (int modulation = 1; modulation < MODS; modulation++) begin
          int lowest;
          lowest = reference_lowest(cfg.cand[interferer]);
          if (cfg.cand[interferer][modulation] && modulation > lowest &&
              votes[lowest] + int'(cfg.vbias) == votes[modulation] && votes[modulation] != 0) begin
            tie_decisions++;
          end
        end
        if (cls_disp_decision.decision[interferer] != expected) begin
          fail($sformatf(
               "group %0d interferer %0d decided %0d, expected %0d (votes %p, bias %0d, cand %b)",
               serial,
               interferer,
               cls_disp_decision.decision[interferer],
               expected,
               votes,
               cfg.vbias,
               cfg.cand[interferer]
               ));
        end
      end
    end
    groups[serial].decided = 1'b1;
    groups[serial].decided_cycle = cycle;
    decisions++;
    judge_group(serial, decision);
    send_late(serial, decision);
  endtask

  task automatic check_rerun();
    int     tag;
    int     serial;
    rerun_t expected;
    tag = int'(cls_disp_rerun.tag.index) + (cls_disp_rerun.tag.gen ? ROB_DEPTH : 0);
    if (!expected_rerun.exists(tag)) begin
      fail($sformatf("re-run record for tag %0h that is not expected", tag));
      return;
    end
    expected = expected_rerun[tag];
    serial   = expected_serial[tag];
    if (cls_disp_rerun != expected) begin
      fail($sformatf("tag %0h re-run record %p, expected %p", tag, cls_disp_rerun, expected));
    end
    if (!expected_late[tag]) begin
      if (groups[serial].voters[groups[serial].next_voter] != tag) begin
        fail($sformatf("tag %0h left out of window order", tag));
      end
      groups[serial].next_voter++;
    end
    if (cls_disp_rerun.resume) begin
      resumes++;
    end else begin
      reruns++;
    end
    expected_rerun.delete(tag);
    expected_serial.delete(tag);
    expected_late.delete(tag);
    tag_retired[tag] = 1'b1;
  endtask

  task automatic retire_tags();
    for (int tag = 0; tag < TAGS; tag++) begin
      if (tag_kind[tag] == RE_AFTER && !tag_retired[tag] && ((tag - head_tag + TAGS) % TAGS) <
          tags_in_flight()) begin
        int serial;
        serial = tag_serial[tag];
        if (groups[serial].decided && cycle >= groups[serial].decided_cycle +
            groups[serial].retire_delay) begin
          tag_retired[tag] = 1'b1;
        end
      end
    end
    while (tags_in_flight() != 0 && tag_retired[head_tag]) begin
      head_tag = (head_tag + 1) % TAGS;
    end
    foreach (groups[serial]) begin
      if (group_dead(serial) && live_serial[groups[serial].number] != serial) begin
        groups.delete(serial);
      end
    end
  endtask

  // Check the outputs and move the reference on before the edge takes effect
  task automatic sample ();
    // Votes of a record taken in the previous cycle count unless a flush dropped it
    if (last_accepted_valid && !jp_flush) begin
      for (int interferer = 0; interferer < NI_MAX; interferer++) begin
        if (last_accepted.vote[interferer].valid) begin
          expected_votes[interferer][last_accepted.vote[interferer].modulation]++;
        end
      end
    end
    last_accepted_valid = 1'b0;
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      for (int modulation = 0; modulation < MODS; modulation++) begin
        seen_votes[interferer][modulation] += int'(cls_health_votes[interferer][modulation]);
      end
    end

    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      park_taken[engine] = eng_cls_park_valid[engine] && cls_eng_park_ready[engine];
      if (park_taken[engine] && !jp_flush) begin
        park_t record;
        int    tag;
        int    serial;
        record = eng_cls_park[engine];
        tag = int'(record.tag);
        serial = tag_serial[tag];
        last_accepted = record;
        last_accepted_valid = 1'b1;
        parks++;
        if (tag_kind[tag] == RE_LATE) begin
          late_parks++;
        end else begin
          groups[serial].reported++;
          for (int interferer = 0; interferer < NI_MAX; interferer++) begin
            if (record.vote[interferer].valid) begin
              groups[serial].votes[interferer][record.vote[interferer].modulation]++;
            end
          end
          if (groups[serial].reported == groups[serial].window) begin
            groups[serial].complete_cycle = cycle;
          end
        end
      end
    end

    if (jp_flush) begin
      return;
    end
    if (cls_disp_decision_valid) begin
      check_decision();
    end
    if (cls_disp_rerun_valid && disp_cls_rerun_ready) begin
      check_rerun();
    end
    if (u_dut.u_walk.queue_level == 3'(RERUN_DEPTH)) begin
      full_cycles++;
    end
    if (tags_in_flight() == ROB_DEPTH) begin
      tags_full_cycles++;
    end
    foreach (groups[serial]) begin
      if (!groups[serial].decided && groups[serial].complete_cycle != 0 &&
          cycle - groups[serial].complete_cycle > DECIDE_TIMEOUT) begin
        fail($sformatf(
             "group %0d complete since cycle %0d but not decided",
             serial,
             groups[serial].complete_cycle
             ));
        groups[serial].complete_cycle = cycle;
      end
    end
    retire_tags();
  endtask

  task automatic step();
    @(negedge clk);
    drive();
    @(posedge clk);
    cycle++;
    sample ();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic set_mix(input int issue, input int abstain, input int drop, input int ready);
    issue_percent   = issue;
    abstain_percent = abstain;
    drop_percent    = drop;
    ready_percent   = ready;
  endtask

  task automatic compare_votes();
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      for (int modulation = 0; modulation < MODS; modulation++) begin
        if (seen_votes[interferer][modulation] != expected_votes[interferer][modulation]) begin
          fail($sformatf(
               "%0d vote strobes for interferer %0d modulation %0d, expected %0d",
               seen_votes[interferer][modulation],
               interferer,
               modulation,
               expected_votes[interferer][modulation]
               ));
        end
        seen_votes[interferer][modulation] = 0;
        expected_votes[interferer][modulation] = 0;
      end
    end
  endtask

  function automatic bit engines_empty();
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (engine_queue[engine].size() != 0 || eng_cls_park_valid[engine]) begin
        return 1'b0;
      end
    end
    return late_queue.size() == 0;
  endfunction

  // Finish the open group, let everything run out and check that nothing is left
  task automatic drain();
    int waited;
    int saved_ready;
    saved_ready = ready_percent;
    ready_percent = 100;
    allow_stalls = 1'b0;
    stall_cycles = 0;
    issue_percent = 100;
    waited = 0;
    while (filling_serial >= 0 && groups.exists(
        filling_serial
    ) && groups[filling_serial].issued != groups[filling_serial].size) begin
      step();
      if (++waited > DRAIN_TIMEOUT) $fatal(1, "tb_classifier: drain could not finish the group");
    end
    issue_enable = 1'b0;
    while (tags_in_flight() != 0 || !engines_empty() || expected_rerun.size() != 0 ||
           cls_disp_rerun_valid) begin
      step();
      if (++waited > DRAIN_TIMEOUT) begin
        $fatal(1, "tb_classifier: drain stuck, %0d tags and %0d re-runs outstanding",
               tags_in_flight(), expected_rerun.size());
      end
    end
    run(4);
    foreach (groups[serial]) begin
      if (!groups[serial].decided) begin
        fail($sformatf("group %0d never decided", serial));
      end
    end
    if (u_dut.parked_q != '0) begin
      fail("parked bits left after the drain");
    end
    compare_votes();
    issue_enable  = 1'b1;
    allow_stalls  = 1'b1;
    ready_percent = saved_ready;
  endtask

  task automatic forget_all();
    groups.delete();
    expected_rerun.delete();
    expected_serial.delete();
    expected_late.delete();
    late_queue.delete();
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_queue[engine].delete();
    end
    foreach (live_serial[number]) live_serial[number] = -1;
    filling_serial = -1;
    head_tag = next_tag;
    for (int tag = 0; tag < TAGS; tag++) begin
      tag_retired[tag] = 1'b1;
    end
  endtask

  // Flush with records parked, queued and in flight
  task automatic flush();
    int waited;
    if (cls_idle) begin
      fail("idle before the flush with groups open");
    end
    @(negedge clk);
    jp_flush = 1'b1;
    drive();
    @(posedge clk);
    cycle++;
    sample ();
    // Engines keep offering for a few cycles, then drop what they hold
    run($urandom_range(1, 6));
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_queue[engine].delete();
    end
    late_queue.delete();
    @(negedge clk);
    eng_cls_park_valid = '0;
    disp_cls_intake_valid = 1'b0;
    @(posedge clk);
    cycle++;
    sample ();
    waited = 0;
    while (!cls_idle) begin
      step();
      if (++waited > 4) begin
        fail("not idle during the flush");
        break;
      end
    end
    run($urandom_range(0, 10));
    if (!cls_idle) begin
      fail("idle dropped during the flush");
    end
    forget_all();
    @(negedge clk);
    jp_flush = 1'b0;
    eng_cls_park_valid = '0;
    disp_cls_intake_valid = 1'b0;
    @(posedge clk);
    cycle++;
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      for (int modulation = 0; modulation < MODS; modulation++) begin
        seen_votes[interferer][modulation] = 0;
        expected_votes[interferer][modulation] = 0;
      end
    end
    last_accepted_valid = 1'b0;
    flushes++;
  endtask

  // Reset in mid-traffic; in the first cycle after it a group of one voter
  // opens and its park record is offered at once
  task automatic mid_reset();
    run($urandom_range(100, 400));
    @(negedge clk);
    rst_n = 1'b0;
    eng_cls_park_valid = '0;
    disp_cls_intake_valid = 1'b0;
    repeat (3) @(negedge clk);
    forget_all();
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      for (int modulation = 0; modulation < MODS; modulation++) begin
        seen_votes[interferer][modulation] = 0;
        expected_votes[interferer][modulation] = 0;
      end
    end
    last_accepted_valid = 1'b0;
    park_taken = '{default: 1'b0};
    rst_n = 1'b1;
    set_mix(100, 0, 0, 100);
    tie_percent = 0;
    first_park_now = 1'b1;
    drive();
    first_park_now = 1'b0;
    if (!disp_cls_intake_valid || eng_cls_park_valid == '0) begin
      fail("no park record in the first cycle after reset");
    end
    @(posedge clk);
    cycle++;
    sample ();
  endtask

  // Three groups of one window RE each, opened as numbers 14, 15 and 0. The
  // oldest (14) and the youngest (0) complete in one cycle, by a park record
  // and an abstention, and the middle one (15) a cycle later, so the order of
  // the decisions must be 14, 15, 0 and not the lowest number first.
  task automatic oldest_first();
    localparam int NUMBERS[3] = '{14, 15, 0};
    park_t    records[3];
    int       tags[3];
    int       order[$];
    int       rerun_tags[$];
    job_cfg_t cfg;
    int       waited;

    issue_enable = 1'b0;
    cfg = jp_cfg[0];
    for (int group = 0; group < 3; group++) begin
      tags[group] = (next_tag + group) % TAGS;
      for (int index = 0; index < $bits(park_t); index++) begin
        records[group][index] = 1'($urandom);
      end
      records[group].tag = tag_t'(tags[group]);
      records[group].slot = '0;
      records[group].cls_group = CLS_GROUP_W'(NUMBERS[group]);
      for (int interferer = 0; interferer < NI_MAX; interferer++) begin
        records[group].vote[interferer].valid = (interferer < int'(cfg.ni));
      end
    end

    // Opens of 14 and 15, whose window REs vote
    for (int group = 0; group < 2; group++) begin
      @(negedge clk);
      eng_cls_park_valid = '0;
      disp_cls_intake_valid = 1'b1;
      disp_cls_intake = '0;
      disp_cls_intake.cls_group = CLS_GROUP_W'(NUMBERS[group]);
      disp_cls_intake.open = 1'b1;
      disp_cls_intake.first_tag = TAG_W'(tags[group]);
      disp_cls_intake.size = VOTE_N_W'(1);
      @(posedge clk);
      cycle++;
    end

    // 14 parks alone and is granted
    @(negedge clk);
    disp_cls_intake_valid = 1'b0;
    eng_cls_park_valid[0] = 1'b1;
    eng_cls_park[0] = records[0];
    @(posedge clk);
    cycle++;

    // 14's record is taken as 0 opens and abstains, and 15 asks
    @(negedge clk);
    if (!cls_eng_park_ready[0]) begin
      fail("oldest first: the record of group 14 is not taken when planned");
    end
    disp_cls_intake_valid = 1'b1;
    disp_cls_intake = '0;
    disp_cls_intake.cls_group = CLS_GROUP_W'(NUMBERS[2]);
    disp_cls_intake.open = 1'b1;
    disp_cls_intake.abstain = 1'b1;
    disp_cls_intake.first_tag = TAG_W'(tags[2]);
    disp_cls_intake.size = VOTE_N_W'(1);
    eng_cls_park_valid[1] = 1'b1;
    eng_cls_park[1] = records[1];
    @(posedge clk);
    cycle++;

    @(negedge clk);
    if (!cls_eng_park_ready[1]) begin
      fail("oldest first: the record of group 15 is not taken when planned");
    end
    disp_cls_intake_valid = 1'b0;
    eng_cls_park_valid[0] = 1'b0;
    @(posedge clk);
    cycle++;

    // Decisions, then the two voters' records out of the re-run queue
    @(negedge clk);
    eng_cls_park_valid = '0;
    disp_cls_rerun_ready = 1'b1;
    waited = 0;
    while (order.size() < 3 || !u_dut.rerun_empty || u_dut.parked_q != '0 ||
           !u_dut.walk_idle) begin
      @(posedge clk);
      cycle++;
      if (cls_disp_decision_valid) begin
        int votes[MODS];
        int group;
        order.push_back(int'(cls_disp_decision.cls_group));
        group = (cls_disp_decision.cls_group == CLS_GROUP_W'(NUMBERS[0])) ? 0 :
            (cls_disp_decision.cls_group == CLS_GROUP_W'(NUMBERS[1])) ? 1 : 2;
        for (int interferer = 0; interferer < int'(cfg.ni); interferer++) begin
          foreach (votes[modulation]) votes[modulation] = 0;
          if (group < 2) votes[records[group].vote[interferer].modulation] = 1;
          if (cls_disp_decision.decision[interferer] !=
              reference_decision(cfg.cand[interferer], votes, int'(cfg.vbias))) begin
            fail($sformatf("oldest first: group %0d interferer %0d decided %0d",
                           cls_disp_decision.cls_group, interferer,
                           cls_disp_decision.decision[interferer]));
          end
        end
      end
      if (cls_disp_rerun_valid && disp_cls_rerun_ready) begin
        rerun_tags.push_back(int'(cls_disp_rerun.tag));
      end
      if (++waited > 200) begin
        fail("oldest first: the three groups did not run out");
        break;
      end
      @(negedge clk);
    end
    if (order.size() != 3 || order[0] != NUMBERS[0] || order[1] != NUMBERS[1] ||
        order[2] != NUMBERS[2]) begin
      fail($sformatf("oldest first: decision order %p, expected 14, 15, 0", order));
    end
    if (rerun_tags.size() != 2 || rerun_tags[0] != tags[0] || rerun_tags[1] != tags[1]) begin
      fail($sformatf("oldest first: re-run records for tags %p, expected %0d and %0d",
                     rerun_tags, tags[0], tags[1]));
    end
    oldest_first_runs++;

    foreach (NUMBERS[group]) live_serial[NUMBERS[group]] = -1;
    next_number = (NUMBERS[2] + 1) % NUM_CLS_GROUPS;
    park_taken = '{default: 1'b0};
    issue_enable = 1'b1;
  endtask

  task automatic random_traffic(input int cycles);
    for (int block = 0; block < cycles; block += 250) begin
      case ($urandom_range(
          0, 4
      ))
        0: set_mix(90, 10, 10, 100);
        1: set_mix(60, 40, 30, 50);
        2: set_mix(100, 0, 0, 100);
        3: set_mix(100, 5, 5, 10);
        default:
        set_mix($urandom_range(20, 100), $urandom_range(0, 60), $urandom_range(0, 50),
                $urandom_range(5, 100));
      endcase
      run(250);
    end
  endtask

  task automatic new_jobs();
    drain();
    jp_cfg[0] = random_cfg();
    jp_cfg[1] = random_cfg();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_serial = 0;
    next_number = 0;
    next_tag = 0;
    stall_cycles = 0;
    allow_stalls = 1'b1;
    issue_enable = 1'b1;
    first_park_now = 1'b0;
    tie_percent = 20;
    late_percent = 0;
    max_delay = 60;
    forget_all();
    foreach (cand_sizes[size]) cand_sizes[size] = 0;
    foreach (decisions_by_ni[ni]) decisions_by_ni[ni] = 0;
    tie_decisions = 0;
    voteless_decisions = 0;
    tags_full_cycles = 0;
    oldest_first_runs = 0;
    for (int interferer = 0; interferer < NI_MAX; interferer++) begin
      for (int modulation = 0; modulation < MODS; modulation++) begin
        seen_votes[interferer][modulation] = 0;
        expected_votes[interferer][modulation] = 0;
      end
    end
    last_accepted_valid = 1'b0;
    park_taken = '{default: 1'b0};
    set_mix(0, 0, 0, 0);
    jp_cfg[0] = random_cfg();
    jp_cfg[1] = random_cfg();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    jp_flush = 1'b0;
    eng_cls_park_valid = '0;
    eng_cls_park = '0;
    disp_cls_intake_valid = 1'b0;
    disp_cls_intake = '0;
    disp_cls_rerun_ready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Random windows over both slots
    for (int job = 0; job < 6; job++) begin
      random_traffic(3000);
      new_jobs();
    end

    // Ties and windows without votes
    tie_percent = 100;
    set_mix(100, 0, 0, 100);
    run(3000);
    new_jobs();
    tie_percent = 20;
    set_mix(100, 100, 0, 100);
    run(1500);
    new_jobs();
    set_mix(100, 20, 100, 100);
    run(1500);
    new_jobs();

    // Re-run queue full with the dispatcher stalling
    set_mix(100, 0, 0, 0);
    max_delay = 4;
    run(600);
    set_mix(100, 0, 0, 5);
    run(2000);
    max_delay = 60;
    new_jobs();

    // Two complete groups at once, the younger one with the lower number
    oldest_first();
    random_traffic(1000);
    new_jobs();

    // Flushes with records parked and queued
    for (int round = 0; round < 6; round++) begin
      set_mix(100, 10, 10, $urandom_range(0, 60));
      run($urandom_range(50, 800));
      flush();
      jp_cfg[0] = random_cfg();
      jp_cfg[1] = random_cfg();
    end
    random_traffic(2000);
    new_jobs();

    // Reset in mid-traffic
    for (int round = 0; round < 3; round++) begin
      set_mix(90, 20, 10, 60);
      mid_reset();
      random_traffic(1000);
      new_jobs();
    end

    // Park records after the decision, which the window rule rules out
    $assertoff(0, tb_classifier.u_dut.u_dsd_classifier_checker.assert_no_late_park);
    late_percent = 50;
    set_mix(100, 30, 10, 80);
    run(3000);
    new_jobs();
    late_percent = 0;
    $asserton(0, tb_classifier.u_dut.u_dsd_classifier_checker.assert_no_late_park);
    random_traffic(1000);
    drain();
    flush();

    $display("tb_classifier: %0d decisions, %0d parks, %0d abstentions, %0d resumes, %0d re-runs",
             decisions, parks, abstentions, resumes, reruns);
    $display("tb_classifier: %0d tie plans, %0d windows without voters, %0d late parks", ties,
             empty_windows, late_parks);
    $display("tb_classifier: candidate sets of 2, 3, 4: %0d, %0d, %0d; %0d cycles queue full",
             cand_sizes[2], cand_sizes[3], cand_sizes[4], full_cycles);
    $display("tb_classifier: %0d decisions on a tie, %0d without votes, by NI 1 and 2: %0d, %0d",
             tie_decisions, voteless_decisions, decisions_by_ni[1], decisions_by_ni[2]);
    $display("tb_classifier: %0d cycles with every tag in flight", tags_full_cycles);
    $display("tb_classifier: %0d flushes, %0d errors", flushes, errors);
    if (late_parks == 0 || ties == 0 || empty_windows == 0 || full_cycles == 0 ||
        tie_decisions == 0 || voteless_decisions == 0 || decisions_by_ni[1] == 0 ||
        decisions_by_ni[2] == 0 || tags_full_cycles == 0 || oldest_first_runs == 0 ||
        cand_sizes[2] == 0 || cand_sizes[3] == 0 || cand_sizes[4] == 0) begin
      fail("a case of the plan was not reached");
    end
    if (errors != 0) begin
      $fatal(1, "tb_classifier: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_classifier: watchdog expired");
  end

endmodule
