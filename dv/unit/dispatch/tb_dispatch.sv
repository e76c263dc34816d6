// Dispatcher unit test
module tb_dispatch;
  import dsd_pkg::*;

  localparam int NUM_ENGINES = 16;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FLUSH_IDLE_LIMIT = 8;
  localparam int THROUGHPUT_WINDOW = 400;

  logic                       clk;
  logic                       rst_n;
  job_cfg_t [  NUM_SLOTS-1:0] jp_cfg;
  logic                       jp_flush;
  logic                       rot_disp_valid;
  logic                       disp_rot_ready;
  re_t                        rot_disp_re;
  logic     [NUM_ENGINES-1:0] disp_eng_valid;
  logic     [NUM_ENGINES-1:0] eng_disp_ready;
  task_t                      disp_eng_task;
  logic                       disp_llr_erase_valid;
  logic                       llr_disp_erase_ready;
  erasure_t                   disp_llr_erase;
  logic                       disp_idle;

  dsd_dispatch #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .jp_cfg              (jp_cfg),
      .jp_flush            (jp_flush),
      .rot_disp_valid      (rot_disp_valid),
      .disp_rot_ready      (disp_rot_ready),
      .rot_disp_re         (rot_disp_re),
      .disp_eng_valid      (disp_eng_valid),
      .eng_disp_ready      (eng_disp_ready),
      .disp_eng_task       (disp_eng_task),
      .disp_llr_erase_valid(disp_llr_erase_valid),
      .llr_disp_erase_ready(llr_disp_erase_ready),
      .disp_llr_erase      (disp_llr_erase),
      .disp_idle           (disp_idle)
  );

  // Knobs set by the phases, in percent or cycles
  int       seed;
  int       errors;
  int       cycle;
  int       send_percent;
  int       erase_percent;
  int       engine_ready_percent;
  int       engine_busy_max;
  int       llr_ready_percent;
  bit       llr_hold_off;
  int       to_send;
  int       forced_erase_every;
  int       reset_release_cycle;

  // Rotation model
  tag_t     next_tag;
  int       in_flight;
  bit       offering;
  int       sent_total;

  // Expected records in arrival order
  re_t      expected_tasks       [          $];
  re_t      expected_erasures    [          $];

  // Engine and LLR models
  int       engine_busy          [NUM_ENGINES];
  int       engine_skips         [NUM_ENGINES];
  int       engine_tasks         [NUM_ENGINES];
  int       tasks_total;
  int       erasures_total;
  bit       erase_waiting_q;
  erasure_t erase_waiting_record;

  // Flush control
  bit       flush_request;
  int       flush_cycles;
  int       flush_min;
  int       flushes_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Own generator, so that +seed drives every process alike in any simulator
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

  function automatic re_t random_re(input bit erased);
    re_t re;
    for (int i = 0; i < $bits(re_t); i += 32) begin
      logic [31:0] word = random_bits();
      for (int b = 0; b < 32 && i + b < $bits(re_t); b++) begin
        re[i+b] = word[b];
      end
    end
    re.slot = SLOT_W'(random_range(NUM_SLOTS - 1));
    re.nt   = 3'(random_range(4, 1));
    if (erased) begin
      re.erase = ERASE_W'(random_range((1 << ERASE_W) - 1, 1));
    end else begin
      re.erase = '0;
    end
    return re;
  endfunction

  function automatic job_cfg_t random_cfg();
    job_cfg_t cfg;
    for (int i = 0; i < $bits(job_cfg_t); i += 32) begin
      logic [31:0] word = random_bits();
      for (int b = 0; b < 32 && i + b < $bits(job_cfg_t); b++) begin
        cfg[i+b] = word[b];
      end
    end
    return cfg;
  endfunction

  function automatic tag_t tag_after(input tag_t tag, input int steps);
    tag_t next = tag;
    for (int i = 0; i < steps; i++) begin
      if (next.index == TAG_W'(ROB_DEPTH - 1)) begin
        next.index = '0;
        next.gen   = ~next.gen;
      end else begin
        next.index = next.index + 1'b1;
      end
    end
    return next;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("tb_dispatch: %s", message);
  endtask

  // Rotation, engines, LLR unit and scoreboard, all sampled at the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_dispatch: watchdog expired at cycle %0d", cycle);
    end

    if (rst_n) begin
      // Flush: the dispatcher must drop everything and go idle
      if (jp_flush) begin
        if ((|disp_eng_valid) || disp_llr_erase_valid || disp_rot_ready) begin
          fail("traffic during a flush");
        end
        expected_tasks.delete();
        expected_erasures.delete();
        in_flight       = 0;
        erase_waiting_q = 1'b0;
        flush_cycles    = flush_cycles + 1;
        if (!disp_idle && flush_cycles > FLUSH_IDLE_LIMIT) begin
          fail("not idle after a flush");
        end
        if (disp_idle && flush_cycles >= flush_min) begin
          jp_flush <= 1'b0;
          flushes_done = flushes_done + 1;
          next_tag     = tag_after(next_tag, random_range(6));
        end
        rot_disp_valid <= 1'b0;
        offering = 1'b0;
      end else begin
        // Engine handshake
        if (!$onehot0(disp_eng_valid)) begin
          fail("disp_eng_valid not one-hot");
        end
        if ((disp_eng_valid & ~eng_disp_ready) != '0) begin
          fail("task offered to a busy engine");
        end
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (disp_eng_valid[e] && eng_disp_ready[e]) begin
            re_t      re;
            job_cfg_t cfg;
            if (expected_tasks.size() == 0) begin
              fail($sformatf("unexpected task tag %0h", disp_eng_task.tag));
            end else begin
              re  = expected_tasks.pop_front();
              cfg = jp_cfg[re.slot];
              if (disp_eng_task.tag !== re.tag || disp_eng_task.slot !== re.slot ||
                  disp_eng_task.nt !== re.nt || disp_eng_task.level_mod !== re.level_mod ||
                  disp_eng_task.ybar !== re.ybar || disp_eng_task.rbar !== re.rbar ||
                  disp_eng_task.weight !== re.weight || disp_eng_task.factor !== re.factor) begin
                fail($sformatf("task tag %0h does not match RE tag %0h", disp_eng_task.tag, re.tag
                     ));
              end
              if (disp_eng_task.t1 !== cfg.t1 || disp_eng_task.b !== cfg.b ||
                  disp_eng_task.cap !== cfg.cap || disp_eng_task.lmax !== cfg.lmax) begin
                fail($sformatf("task tag %0h budget differs from slot %0d", re.tag, re.slot));
              end
            end
            in_flight--;
            tasks_total++;
            engine_tasks[e]++;
            engine_busy[e] = random_range(engine_busy_max);
          end
        end

        // Fairness: an engine ready at every grant is granted within NUM_ENGINES grants
        if (|(disp_eng_valid & eng_disp_ready)) begin
          for (int e = 0; e < NUM_ENGINES; e++) begin
            if (disp_eng_valid[e]) begin
              engine_skips[e] = 0;
            end else if (eng_disp_ready[e]) begin
              engine_skips[e]++;
              if (engine_skips[e] >= NUM_ENGINES) begin
                fail($sformatf("engine %0d passed over %0d times", e, engine_skips[e]));
              end
            end else begin
              engine_skips[e] = 0;
            end
          end
        end

        // Erasure handshake
        if (erase_waiting_q && (!disp_llr_erase_valid || disp_llr_erase != erase_waiting_record))
        begin
          fail("erasure withdrawn or changed before ready");
        end
        erase_waiting_q      = disp_llr_erase_valid && !llr_disp_erase_ready;
        erase_waiting_record = disp_llr_erase;
        if (disp_llr_erase_valid && llr_disp_erase_ready) begin
          re_t re;
          if (expected_erasures.size() == 0) begin
            fail($sformatf("unexpected erasure tag %0h", disp_llr_erase.tag));
          end else begin
            re = expected_erasures.pop_front();
            if (disp_llr_erase.tag !== re.tag || disp_llr_erase.slot !== re.slot ||
                disp_llr_erase.erase !== re.erase) begin
              fail($sformatf("erasure tag %0h does not match RE tag %0h", disp_llr_erase.tag, re.tag
                   ));
            end
          end
          in_flight--;
          erasures_total++;
        end

        // Rotation: one RE offered until taken, tags bound what is in flight
        if (!disp_rot_ready && in_flight < ROB_DEPTH && cycle > reset_release_cycle + 1) begin
          fail($sformatf("store refused an RE with %0d in flight", in_flight));
        end
        if (rot_disp_valid && disp_rot_ready) begin
          if (rot_disp_re.erase != '0) begin
            expected_erasures.push_back(rot_disp_re);
          end else begin
            expected_tasks.push_back(rot_disp_re);
          end
          in_flight++;
          sent_total++;
          to_send--;
          offering = 1'b0;
        end
        if (!offering && to_send > 0 && in_flight < ROB_DEPTH && random_range(
                99
            ) < send_percent) begin
          re_t re;
          bit  erased;
          if (forced_erase_every > 0) begin
            erased = ((sent_total % forced_erase_every) == 0);
          end else begin
            erased = (random_range(99) < erase_percent);
          end
          re       = random_re(erased);
          re.tag   = next_tag;
          next_tag = tag_after(next_tag, 1);
          rot_disp_re    <= re;
          rot_disp_valid <= 1'b1;
          offering = 1'b1;
        end else if (!offering) begin
          rot_disp_valid <= 1'b0;
          rot_disp_re    <= random_re(1'(random_range(1)));
        end

        if (flush_request) begin
          jp_flush <= 1'b1;
          flush_request = 1'b0;
          flush_cycles  = 0;
          flush_min     = random_range(12, 1);
        end
      end
    end

    // Ready patterns, registered so they never depend on valid
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!rst_n) begin
        eng_disp_ready[e] <= 1'b0;
      end else if (engine_busy[e] > 0) begin
        engine_busy[e]--;
        eng_disp_ready[e] <= 1'b0;
      end else begin
        eng_disp_ready[e] <= (random_range(99) < engine_ready_percent);
      end
    end
    llr_disp_erase_ready <= rst_n && !llr_hold_off && (random_range(99) < llr_ready_percent);
  end

  // Wait until every RE has been handed out and the dispatcher is idle
  task automatic drain(input int limit);
    int waited = 0;
    while (to_send > 0 || expected_tasks.size() != 0 || expected_erasures.size() != 0 ||
           !disp_idle || jp_flush || offering) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "tb_dispatch: drain stuck, %0d tasks and %0d erasures owed, %0d to send",
               expected_tasks.size(), expected_erasures.size(), to_send);
      end
    end
  endtask

  task automatic new_config();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      jp_cfg[s] = random_cfg();
    end
  endtask

  task automatic phase_random(input int count, input bit with_flushes);
    to_send              = count;
    send_percent         = random_range(100, 30);
    erase_percent        = random_range(40, 5);
    engine_ready_percent = random_range(90, 20);
    engine_busy_max      = random_range(60);
    llr_ready_percent    = random_range(100, 20);
    while (to_send > 0) begin
      @(posedge clk);
      if (with_flushes && !jp_flush && random_range(599) == 0) begin
        flush_request = 1'b1;
        @(posedge clk);
      end
    end
    drain(20000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    repeat (4) void'(random_bits());
    errors               = 0;
    cycle                = 0;
    to_send              = 0;
    send_percent         = 0;
    erase_percent        = 0;
    forced_erase_every   = 0;
    engine_ready_percent = 50;
    engine_busy_max      = 0;
    llr_ready_percent    = 50;
    llr_hold_off         = 1'b0;
    next_tag             = '{gen: 1'(random_range(1)), index: TAG_W'(random_range(ROB_DEPTH - 1))};
    in_flight            = 0;
    offering             = 1'b0;
    sent_total           = 0;
    tasks_total          = 0;
    erasures_total       = 0;
    erase_waiting_q      = 1'b0;
    flush_request        = 1'b0;
    flushes_done         = 0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_busy[e]  = 0;
      engine_skips[e] = 0;
      engine_tasks[e] = 0;
    end
    new_config();
    jp_flush       = 1'b0;
    rot_disp_valid = 1'b0;
    rot_disp_re    = random_re(1'b0);

    // Reset, with ready checked low throughout
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (6) begin
      @(negedge clk);
      if (disp_rot_ready || disp_eng_valid != '0 || disp_llr_erase_valid) begin
        fail("ready or valid high in reset");
      end
    end
    rst_n               = 1'b1;
    reset_release_cycle = cycle;
    @(posedge clk);

    // Random traffic with flushes in the middle
    for (int round = 0; round < 6; round++) begin
      new_config();
      phase_random(1500, 1'b1);
    end
    if (flushes_done == 0) begin
      flush_request = 1'b1;
      @(posedge clk);
      drain(1000);
    end

    // Engines stalled: the store fills to 128 REs, then a flush empties it
    new_config();
    engine_ready_percent = 0;
    llr_ready_percent    = 0;
    erase_percent        = 20;
    send_percent         = 100;
    to_send              = ROB_DEPTH + 20;
    repeat (ROB_DEPTH + 60) @(posedge clk);
    if (in_flight != ROB_DEPTH) begin
      fail($sformatf("store held %0d REs with every engine stalled", in_flight));
    end
    to_send       = 0;
    flush_request = 1'b1;
    @(posedge clk);
    drain(1000);

    // Full store drains once the engines come back
    engine_ready_percent = 0;
    llr_ready_percent    = 0;
    to_send              = ROB_DEPTH + 40;
    repeat (ROB_DEPTH + 60) @(posedge clk);
    engine_ready_percent = 70;
    llr_ready_percent    = 70;
    engine_busy_max      = 10;
    drain(20000);

    // Full rate: every engine ready, no erasures, one RE per cycle expected
    erase_percent        = 0;
    engine_ready_percent = 100;
    engine_busy_max      = 0;
    llr_ready_percent    = 100;
    send_percent         = 100;
    to_send              = 3 * THROUGHPUT_WINDOW;
    repeat (THROUGHPUT_WINDOW / 2) @(posedge clk);
    begin
      int start_tasks;
      start_tasks = tasks_total;
      repeat (THROUGHPUT_WINDOW) @(posedge clk);
      if (tasks_total - start_tasks < THROUGHPUT_WINDOW - 4) begin
        fail($sformatf(
             "%0d tasks in %0d cycles at full rate", tasks_total - start_tasks, THROUGHPUT_WINDOW));
      end
      $display("tb_dispatch: %0d tasks in %0d cycles at full rate", tasks_total - start_tasks,
               THROUGHPUT_WINDOW);
    end
    drain(5000);

    // Erasures stuck at the LLR unit must not hold up the engines
    llr_hold_off       = 1'b1;
    forced_erase_every = 41;
    sent_total         = 0;
    to_send            = 3 * 41;
    begin
      int start_tasks;
      int start_erasures;
      start_tasks    = tasks_total;
      start_erasures = erasures_total;
      repeat (200) @(posedge clk);
      if (tasks_total - start_tasks != 3 * 40) begin
        fail($sformatf("%0d of %0d tasks passed waiting erasures", tasks_total - start_tasks, 3 * 40
             ));
      end
      if (erasures_total != start_erasures || expected_erasures.size() != 3) begin
        fail("erasures left before the LLR unit was ready");
      end
    end
    llr_hold_off       = 1'b0;
    forced_erase_every = 0;
    drain(2000);

    // Fairness under heavy load with random ready patterns
    engine_ready_percent = 60;
    engine_busy_max      = 3;
    erase_percent        = 10;
    to_send              = 3000;
    drain(20000);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (engine_tasks[e] == 0) begin
        fail($sformatf("engine %0d never received a task", e));
      end
    end

    $display("tb_dispatch: %0d tasks, %0d erasures, %0d flushes, %0d cycles", tasks_total,
             erasures_total, flushes_done, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_dispatch: %0d errors", errors);
    end
    $finish;
  end

endmodule
