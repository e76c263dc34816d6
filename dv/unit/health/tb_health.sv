// Health counter unit test against a reference written from the counter rules
module tb_health;
  import dsd_pkg::*;

  localparam int NUM_WIDTHS = 3;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SAT_COUNT_W = $clog2(LLRS_MAX + 1);
  localparam int CLAMPED_W = $clog2(AXIS_BYTES + 1);
  // Codes 0 to 6 have a JOBS_BY_CODE word, code 7 a word of its own
  localparam int STATUS_CODES = 7;

  // Counter offsets of the register map
  localparam int OFFSET_S1_CAP_HITS = 'h100;
  localparam int OFFSET_S2_CAP_HITS = 'h104;
  localparam int OFFSET_PRUNES = 'h108;
  localparam int OFFSET_COUNTER_BEAT_ML = 'h10C;
  localparam int OFFSET_LLR_SATURATIONS = 'h110;
  localparam int OFFSET_ILL_COND_GROUPS = 'h114;
  localparam int OFFSET_NUMERIC_ERASED_RES = 'h118;
  localparam int OFFSET_SIGMA0_PRBS = 'h11C;
  localparam int OFFSET_SATURATED_PRBS = 'h120;
  localparam int OFFSET_ERASED_RES = 'h124;
  localparam int OFFSET_DETECTED_RES = 'h128;
  localparam int OFFSET_NODE_VISITS = 'h12C;
  localparam int OFFSET_JOBS_BY_CODE = 'h130;
  localparam int OFFSET_VOTES = 'h14C;
  localparam int OFFSET_RERUNS = 'h16C;
  localparam int OFFSET_RESUMES = 'h170;
  localparam int OFFSET_DROPPED_LEVELS = 'h174;
  localparam int OFFSET_STALE_PACKETS = 'h178;
  localparam int OFFSET_ITERATIVE_RES = 'h17C;
  localparam int OFFSET_APRI_DROPPED_PACKETS = 'h180;
  localparam int OFFSET_APRI_CLAMPED_BYTES = 'h184;
  localparam int OFFSET_NR_MISMATCH_JOBS = 'h188;
  localparam int OFFSET_END = 'h18C;
  localparam int WORDS = (OFFSET_END - OFFSET_S1_CAP_HITS) / 4;

  logic clk;
  logic rst_n;
  logic regs_health_clear;
  logic llr_health_result_valid;
  result_stats_t llr_health_result;
  logic llr_health_iterative;
  logic [SAT_COUNT_W-1:0] llr_health_saturations;
  logic qr_health_ill_cond;
  logic disp_health_numeric;
  logic inbuf_health_sigma0;
  logic inbuf_health_saturated;
  logic [1:0] inbuf_health_stale;
  logic rob_health_erased;
  logic jp_health_job_valid;
  status_e jp_health_job_code;
  logic jp_health_write_error;
  logic jp_health_fetch_error;
  logic [1:0][3:0] cls_health_votes;
  logic cls_health_rerun;
  logic cls_health_resume;
  logic [1:0] qr_health_dropped_levels;
  logic inbuf_health_apri_dropped;
  logic [CLAMPED_W-1:0] inbuf_health_apri_clamped;
  logic [HEALTH_WORDS_ITERATIVE-1:0][AXIL_DATA_W-1:0] counters[NUM_WIDTHS];

  // One unit at the full width and two narrow ones that saturate
  function automatic int width_of(input int index);
    case (index)
      0: return 32;
      1: return 7;
      default: return 1;
    endcase
  endfunction

  for (genvar index = 0; index < NUM_WIDTHS; index++) begin : g_dut
    dsd_health #(
        .HEALTH_COUNT_W(width_of(index))
    ) u_dut (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .regs_health_clear        (regs_health_clear),
        .llr_health_result_valid  (llr_health_result_valid),
        .llr_health_result        (llr_health_result),
        .llr_health_iterative     (llr_health_iterative),
        .llr_health_saturations   (llr_health_saturations),
        .qr_health_ill_cond       (qr_health_ill_cond),
        .disp_health_numeric      (disp_health_numeric),
        .inbuf_health_sigma0      (inbuf_health_sigma0),
        .inbuf_health_saturated   (inbuf_health_saturated),
        .inbuf_health_stale       (inbuf_health_stale),
        .rob_health_erased        (rob_health_erased),
        .jp_health_job_valid      (jp_health_job_valid),
        .jp_health_job_code       (jp_health_job_code),
        .jp_health_write_error    (jp_health_write_error),
        .jp_health_fetch_error    (jp_health_fetch_error),
        .cls_health_votes         (cls_health_votes),
        .cls_health_rerun         (cls_health_rerun),
        .cls_health_resume        (cls_health_resume),
        .qr_health_dropped_levels (qr_health_dropped_levels),
        .inbuf_health_apri_dropped(inbuf_health_apri_dropped),
        .inbuf_health_apri_clamped(inbuf_health_apri_clamped),
        .health_regs_counters     (counters[index])
    );
  end

  int     seed;
  int     errors;
  int     cycle;

  // Knobs, in percent
  int     event_percent;
  int     clear_percent;
  bit     big_values;
  bit     traffic_on;

  // Reference: each counter sums the events of a window of cycles. Tap events
  // count from the cycle of the clear on, two cycles late; the LLR unit's
  // ports count from the cycle after the clear on, one cycle late. After a
  // reset both windows start at the first edge with reset released.
  longint tap_events         [     WORDS] [$];
  longint llr_events         [     WORDS] [$];
  longint tap_total          [     WORDS];
  longint llr_total          [     WORDS];
  int     tap_start;
  int     llr_start;
  bit     reset_seen;

  // Coverage of the cases asked for
  int     clears;
  int     clears_met;
  int     saturated_seen     [NUM_WIDTHS];
  int     iterative_saturated[         4];
  int     nr_mismatch_jobs;
  int     resets;
  int     first_reads;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint unsigned rng_state;

  function automatic logic [31:0] random_bits();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  function automatic int random_range(input int high, input int low = 0);
    return low + int'(random_bits() % (32'(high - low) + 1));
  endfunction

  function automatic bit chance(input int percent);
    return random_range(99) < percent;
  endfunction

  function automatic int word(input int offset);
    return (offset - OFFSET_S1_CAP_HITS) / 4;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("tb_health cycle %0d: %s", cycle, message);
  endtask

  // Events of this cycle by counter word, read from the ports
  function automatic void tap_steps(output longint steps[WORDS]);
    foreach (steps[index]) steps[index] = 0;
    steps[word(OFFSET_ILL_COND_GROUPS)] = longint'(qr_health_ill_cond);
    steps[word(OFFSET_NUMERIC_ERASED_RES)] = longint'(disp_health_numeric);
    steps[word(OFFSET_SIGMA0_PRBS)] = longint'(inbuf_health_sigma0);
    steps[word(OFFSET_SATURATED_PRBS)] = longint'(inbuf_health_saturated);
    steps[word(OFFSET_ERASED_RES)] = longint'(rob_health_erased);
    if (jp_health_job_valid && int'(jp_health_job_code) < STATUS_CODES) begin
      steps[word(OFFSET_JOBS_BY_CODE)+int'(jp_health_job_code)] += 1;
    end
    steps[word(OFFSET_NR_MISMATCH_JOBS)] =
        longint'(jp_health_job_valid && jp_health_job_code == STATUS_NR_MISMATCH);
    steps[word(
        OFFSET_JOBS_BY_CODE
    )+int'(STATUS_BUS_ERROR)] += longint'(jp_health_write_error) + longint'(jp_health_fetch_error);
    for (int interferer = 0; interferer < 2; interferer++) begin
      for (int modulation = 0; modulation < 4; modulation++) begin
        steps[word(OFFSET_VOTES)+4*interferer+modulation] =
            longint'(cls_health_votes[interferer][modulation]);
      end
    end
    steps[word(OFFSET_RERUNS)] = longint'(cls_health_rerun);
    steps[word(OFFSET_RESUMES)] = longint'(cls_health_resume);
    steps[word(OFFSET_DROPPED_LEVELS)] = longint'(qr_health_dropped_levels);
    steps[word(OFFSET_STALE_PACKETS)] = longint'(inbuf_health_stale[0]) +
        longint'(inbuf_health_stale[1]);
    steps[word(OFFSET_APRI_DROPPED_PACKETS)] = longint'(inbuf_health_apri_dropped);
    steps[word(OFFSET_APRI_CLAMPED_BYTES)] = longint'(inbuf_health_apri_clamped);
  endfunction

  function automatic void llr_steps(output longint steps[WORDS]);
    foreach (steps[index]) steps[index] = 0;
    if (llr_health_result_valid) begin
      steps[word(OFFSET_S1_CAP_HITS)] = longint'(llr_health_result.s1_cap_hit);
      steps[word(OFFSET_S2_CAP_HITS)] = longint'(llr_health_result.s2_cap_hit);
      steps[word(OFFSET_PRUNES)] = longint'(llr_health_result.prunes);
      steps[word(OFFSET_COUNTER_BEAT_ML)] = longint'(llr_health_result.counter_beat_ml);
      steps[word(OFFSET_DETECTED_RES)] = 1;
      steps[word(OFFSET_NODE_VISITS)] = longint'(llr_health_result.visits);
      steps[word(OFFSET_ITERATIVE_RES)] = longint'(llr_health_iterative);
    end
    steps[word(OFFSET_LLR_SATURATIONS)] = longint'(llr_health_saturations);
  endfunction

  function automatic longint expected_count(input int index, input int width);
    longint total;
    longint limit;
    total = 0;
    for (int event_cycle = tap_start; event_cycle <= cycle - 2; event_cycle++) begin
      total += tap_events[index][event_cycle];
    end
    for (int event_cycle = llr_start; event_cycle <= cycle - 1; event_cycle++) begin
      total += llr_events[index][event_cycle];
    end
    limit = (longint'(1) << width) - 1;
    return (total > limit) ? limit : total;
  endfunction

  // Sums kept per window so the reference stays fast; expected_count above
  // is the same rule written out and is used on a sample of cycles.
  function automatic longint window_count(input int index, input int width);
    longint limit;
    limit = (longint'(1) << width) - 1;
    return (tap_total[index] + llr_total[index] > limit) ? limit :
        tap_total[index] + llr_total[index];
  endfunction

  // Check at every edge, then log this cycle's events
  always @(posedge clk) begin
    longint tap_now[WORDS];
    longint llr_now[WORDS];
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_health: watchdog expired at cycle %0d", cycle);
    end

    // Windows move on by one cycle
    for (int index = 0; index < WORDS; index++) begin
      if (cycle - 2 >= tap_start && cycle >= 2) begin
        tap_total[index] += tap_events[index][cycle-2];
      end
      if (cycle - 1 >= llr_start && cycle >= 1) begin
        llr_total[index] += llr_events[index][cycle-1];
      end
    end

    if (reset_seen) begin
      for (int dut = 0; dut < NUM_WIDTHS; dut++) begin
        for (int index = 0; index < HEALTH_WORDS_ITERATIVE; index++) begin
          longint expected;
          if (!rst_n || regs_health_clear || index >= WORDS) begin
            expected = 0;
          end else begin
            expected = window_count(index, width_of(dut));
            if (cycle % 97 == 0 && expected != expected_count(index, width_of(dut))) begin
              fail($sformatf("reference window sums disagree on word %0d", index));
            end
            if (width_of(dut) < 32 && expected == (longint'(1) << width_of(dut)) - 1) begin
              saturated_seen[dut]++;
              if (dut == 1 && index >= word(OFFSET_ITERATIVE_RES)) begin
                iterative_saturated[index-word(OFFSET_ITERATIVE_RES)]++;
              end
            end
          end
          if (longint'(counters[dut][index]) != expected) begin
            fail($sformatf(
                 "width %0d, offset %03h reads %0d, expected %0d",
                 width_of(
                     dut
                 ),
                 OFFSET_S1_CAP_HITS + 4 * index,
                 counters[dut][index],
                 expected
                 ));
          end
        end
      end
    end

    tap_steps(tap_now);
    llr_steps(llr_now);
    nr_mismatch_jobs += int'(tap_now[word(OFFSET_NR_MISMATCH_JOBS)]);
    for (int index = 0; index < WORDS; index++) begin
      tap_events[index].push_back(tap_now[index]);
      llr_events[index].push_back(llr_now[index]);
    end

    // A reset or a clear restarts both windows
    if (!rst_n) begin
      reset_seen = 1'b1;
      tap_start  = cycle + 1;
      llr_start  = cycle + 1;
      foreach (tap_total[index]) tap_total[index] = 0;
      foreach (llr_total[index]) llr_total[index] = 0;
    end else if (regs_health_clear) begin
      tap_start = cycle;
      llr_start = cycle + 1;
      foreach (tap_total[index]) tap_total[index] = 0;
      foreach (llr_total[index]) llr_total[index] = 0;
      clears++;
      if (tap_events[word(
              OFFSET_ERASED_RES
          )][cycle] != 0 || (cycle > 0 && tap_events[word(
              OFFSET_ERASED_RES
          )][cycle-1] != 0) || llr_events[word(
              OFFSET_DETECTED_RES
          )][cycle] != 0) begin
        clears_met++;
      end
    end
  end

  // Stimulus, driven between edges
  task automatic drive_quiet();
    regs_health_clear         = 1'b0;
    llr_health_result_valid   = 1'b0;
    llr_health_result         = result_stats_t'($bits(result_stats_t)'(random_bits()));
    llr_health_iterative      = random_bits() % 2;
    llr_health_saturations    = '0;
    qr_health_ill_cond        = 1'b0;
    disp_health_numeric       = 1'b0;
    inbuf_health_sigma0       = 1'b0;
    inbuf_health_saturated    = 1'b0;
    inbuf_health_stale        = '0;
    rob_health_erased         = 1'b0;
    jp_health_job_valid       = 1'b0;
    jp_health_job_code        = status_e'(random_range(STATUS_CODES));
    jp_health_write_error     = 1'b0;
    jp_health_fetch_error     = 1'b0;
    cls_health_votes          = '0;
    cls_health_rerun          = 1'b0;
    cls_health_resume         = 1'b0;
    qr_health_dropped_levels  = '0;
    inbuf_health_apri_dropped = 1'b0;
    inbuf_health_apri_clamped = '0;
  endtask

  task automatic drive_random();
    drive_quiet();
    llr_health_result_valid = chance(event_percent);
    llr_health_result.s1_cap_hit = chance(50);
    llr_health_result.s2_cap_hit = chance(50);
    llr_health_result.counter_beat_ml = chance(50);
    llr_health_result.prunes = big_values ? CAP_W'(random_range(511, 400)) :
        CAP_W'(random_range(511));
    llr_health_result.visits = big_values ? CAP_W'(random_range(511, 400)) :
        CAP_W'(random_range(80));
    llr_health_saturations = chance(event_percent) ? SAT_COUNT_W'(random_range(LLRS_MAX)) : '0;
    qr_health_ill_cond = chance(event_percent);
    disp_health_numeric = chance(event_percent);
    inbuf_health_sigma0 = chance(event_percent);
    inbuf_health_saturated = chance(event_percent);
    inbuf_health_stale = {chance(event_percent), chance(event_percent)};
    rob_health_erased = chance(event_percent);
    jp_health_job_valid = chance(event_percent);
    jp_health_write_error = chance(event_percent);
    jp_health_fetch_error = chance(event_percent);
    for (int interferer = 0; interferer < 2; interferer++) begin
      for (int modulation = 0; modulation < 4; modulation++) begin
        cls_health_votes[interferer][modulation] = chance(event_percent);
      end
    end
    cls_health_rerun = chance(event_percent);
    cls_health_resume = chance(event_percent);
    qr_health_dropped_levels = chance(event_percent) ? 2'(random_range(2)) : '0;
    inbuf_health_apri_dropped = chance(event_percent);
    if (chance(event_percent)) begin
      inbuf_health_apri_clamped = big_values ? CLAMPED_W'(AXIS_BYTES) :
          CLAMPED_W'(random_range(AXIS_BYTES, 1));
    end
    regs_health_clear = chance(clear_percent);
  endtask

  // One event on every port
  task automatic drive_all_once();
    drive_quiet();
    llr_health_result_valid = 1'b1;
    llr_health_iterative = 1'b1;
    llr_health_result = '{
        s1_cap_hit: 1'b1,
        s2_cap_hit: 1'b1,
        counter_beat_ml: 1'b1,
        prunes: CAP_W'(3),
        visits: CAP_W'(5)
    };
    llr_health_saturations = SAT_COUNT_W'(2);
    qr_health_ill_cond = 1'b1;
    disp_health_numeric = 1'b1;
    inbuf_health_sigma0 = 1'b1;
    inbuf_health_saturated = 1'b1;
    inbuf_health_stale = 2'b11;
    rob_health_erased = 1'b1;
    jp_health_job_valid = 1'b1;
    jp_health_job_code = STATUS_NR_MISMATCH;
    jp_health_fetch_error = 1'b1;
    cls_health_votes = '1;
    cls_health_rerun = 1'b1;
    cls_health_resume = 1'b1;
    qr_health_dropped_levels = 2'd2;
    inbuf_health_apri_dropped = 1'b1;
    inbuf_health_apri_clamped = CLAMPED_W'(AXIS_BYTES);
  endtask

  always @(negedge clk) begin
    if (traffic_on) begin
      drive_random();
    end
  end

  task automatic run(input int cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
  endtask

  task automatic quiet(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive_quiet();
    end
  endtask

  // Clear against a single event at every offset around it. By the rule of
  // the interface chapter, a tap event counts when it comes in or after the
  // clear's cycle, and an LLR event, which arrives one cycle late, when it
  // comes after the clear's cycle.
  task automatic clear_offsets();
    for (int offset = -4; offset <= 4; offset++) begin
      quiet(3);
      @(negedge clk);
      regs_health_clear = 1'b1;
      quiet(6);
      for (int step = -6; step <= 6; step++) begin
        @(negedge clk);
        if (step == offset) begin
          drive_all_once();
        end else begin
          drive_quiet();
        end
        regs_health_clear = (step == 0);
      end
      quiet(4);
      @(posedge clk);
      #1;
      if (counters[0][word(OFFSET_ERASED_RES)] != 32'(offset >= 0)) begin
        fail($sformatf(
             "tap event at clear offset %0d: ERASED_RES reads %0d",
             offset,
             counters[0][word(
                 OFFSET_ERASED_RES
             )]
             ));
      end
      if (counters[0][word(OFFSET_JOBS_BY_CODE)+int'(STATUS_BUS_ERROR)] != 32'(offset >= 0)) begin
        fail($sformatf(
             "tap event at clear offset %0d: BUS_ERROR jobs read %0d",
             offset,
             counters[0][word(
                 OFFSET_JOBS_BY_CODE
             )+int'(STATUS_BUS_ERROR)]
             ));
      end
      if (counters[0][word(
              OFFSET_NR_MISMATCH_JOBS
          )] != 32'(offset >= 0) || counters[0][word(
              OFFSET_JOBS_BY_CODE
          )+int'(STATUS_OK)] != '0) begin
        fail($sformatf(
             "NR_MISMATCH job at clear offset %0d: NR_MISMATCH_JOBS reads %0d, OK jobs %0d",
             offset,
             counters[0][word(
                 OFFSET_NR_MISMATCH_JOBS
             )],
             counters[0][word(
                 OFFSET_JOBS_BY_CODE
             )+int'(STATUS_OK)]
             ));
      end
      if (counters[0][word(OFFSET_STALE_PACKETS)] != ((offset >= 0) ? 32'd2 : 32'd0)) begin
        fail($sformatf(
             "stale packets on both streams at clear offset %0d: STALE_PACKETS reads %0d",
             offset,
             counters[0][word(
                 OFFSET_STALE_PACKETS
             )]
             ));
      end
      if (counters[0][word(
              OFFSET_APRI_DROPPED_PACKETS
          )] != 32'(offset >= 0) || counters[0][word(
              OFFSET_APRI_CLAMPED_BYTES
          )] != ((offset >= 0) ? 32'(AXIS_BYTES) : 32'd0)) begin
        fail($sformatf(
             "a-priori events at clear offset %0d: APRI_DROPPED_PACKETS %0d, APRI_CLAMPED_BYTES %0d",
             offset,
             counters[0][word(
                 OFFSET_APRI_DROPPED_PACKETS
             )],
             counters[0][word(
                 OFFSET_APRI_CLAMPED_BYTES
             )]
             ));
      end
      if (counters[0][word(OFFSET_ITERATIVE_RES)] != 32'(offset >= 1)) begin
        fail($sformatf(
             "LLR event at clear offset %0d: ITERATIVE_RES reads %0d",
             offset,
             counters[0][word(
                 OFFSET_ITERATIVE_RES
             )]
             ));
      end
      if (counters[0][word(OFFSET_NODE_VISITS)] != ((offset >= 1) ? 32'd5 : 32'd0)) begin
        fail($sformatf(
             "LLR event at clear offset %0d: NODE_VISITS reads %0d",
             offset,
             counters[0][word(
                 OFFSET_NODE_VISITS
             )]
             ));
      end
      if (counters[2][word(OFFSET_NODE_VISITS)] != 32'(offset >= 1)) begin
        fail($sformatf(
             "LLR event at clear offset %0d: one-bit NODE_VISITS reads %0d",
             offset,
             counters[2][word(
                 OFFSET_NODE_VISITS
             )]
             ));
      end
    end
  endtask

  // The cycle after the release, before its first edge, is the first in which
  // a register read can be accepted
  task automatic check_first_read();
    for (int dut = 0; dut < NUM_WIDTHS; dut++) begin
      if (counters[dut] != '0) begin
        fail($sformatf("width %0d reads nonzero in the first cycle after reset", width_of(dut)));
      end
    end
    first_reads++;
  endtask

  // Reset with traffic running, asserted and released between edges, and
  // the counters read in the first cycle after the release
  task automatic reset_in_traffic();
    int hold;
    traffic_on = 1'b1;
    repeat (random_range(200, 20)) @(posedge clk);
    #(random_range(8, 1));
    rst_n = 1'b0;
    hold  = random_range(4, 1);
    repeat (hold) @(posedge clk);
    #(random_range(8, 1));
    rst_n = 1'b1;
    #1;
    check_first_read();
    resets++;
    repeat (random_range(100, 10)) @(posedge clk);
    traffic_on = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    repeat (4) void'(random_bits());
    errors           = 0;
    cycle            = 0;
    clears           = 0;
    clears_met       = 0;
    resets           = 0;
    first_reads      = 0;
    nr_mismatch_jobs = 0;
    tap_start        = 0;
    llr_start        = 0;
    reset_seen       = 1'b0;
    traffic_on       = 1'b0;
    event_percent    = 50;
    clear_percent    = 0;
    big_values       = 1'b0;
    foreach (saturated_seen[dut]) saturated_seen[dut] = 0;
    foreach (iterative_saturated[index]) iterative_saturated[index] = 0;
    foreach (tap_total[index]) tap_total[index] = 0;
    foreach (llr_total[index]) llr_total[index] = 0;

    // Reset from the random initial state, with events offered throughout
    drive_quiet();
    rst_n = 1'b1;
    traffic_on = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #3 rst_n = 1'b1;
    #1;
    check_first_read();
    @(posedge clk);
    traffic_on = 1'b0;

    // Dense traffic, every port busy, rare clears
    event_percent = 90;
    clear_percent = 1;
    run(3000);

    // Sparse traffic with frequent clears, so clears meet events in every phase
    event_percent = 30;
    clear_percent = 20;
    run(3000);

    // Back-to-back clears and a clear held high
    event_percent = 100;
    clear_percent = 70;
    run(400);

    clear_offsets();

    // Large steps until the narrow counters saturate, and no clear
    event_percent = 100;
    clear_percent = 0;
    big_values = 1'b1;
    run(2000);
    big_values = 1'b0;

    // Resets in mid-traffic
    event_percent = 60;
    clear_percent = 5;
    for (int round = 0; round < 10; round++) begin
      reset_in_traffic();
    end

    event_percent = 50;
    clear_percent = 2;
    run(3000);
    quiet(5);

    $display("tb_health: %0d cycles, %0d clears (%0d met events), %0d resets, %0d first reads",
             cycle, clears, clears_met, resets, first_reads);
    $display("tb_health: saturated reads %0d at width %0d, %0d at width %0d", saturated_seen[1],
             width_of(1), saturated_seen[2], width_of(2));
    $display(
        "tb_health: ITERATIVE_RES, APRI_DROPPED_PACKETS, APRI_CLAMPED_BYTES and NR_MISMATCH_JOBS saturated %0d, %0d, %0d and %0d times at width %0d",
        iterative_saturated[0], iterative_saturated[1], iterative_saturated[2],
        iterative_saturated[3], width_of(1));
    $display("tb_health: %0d jobs completed as NR_MISMATCH", nr_mismatch_jobs);
    if (clears_met == 0 || saturated_seen[1] == 0 || saturated_seen[2] == 0 || resets == 0 ||
        nr_mismatch_jobs == 0) begin
      fail("clear, saturation or reset never exercised");
    end
    foreach (iterative_saturated[index]) begin
      if (iterative_saturated[index] == 0) begin
        fail($sformatf("counter word %0d never saturated", word(OFFSET_ITERATIVE_RES) + index));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_health: %0d errors", errors);
    end
    $finish;
  end

endmodule
