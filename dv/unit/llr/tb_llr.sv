// LLR unit test against the reference model
module tb_llr;
  import dsd_pkg::*;
  import dsd_model_pkg::*;

  localparam int NUM_ENGINES = 16;
  localparam int REQUESTERS = NUM_ENGINES + 1;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FLUSH_IDLE_LIMIT = 6;
  localparam int THROUGHPUT_WINDOW = 400;

  logic                            clk;
  logic                            rst_n;
  job_cfg_t      [  NUM_SLOTS-1:0] jp_cfg;
  logic                            jp_flush;
  logic          [NUM_ENGINES-1:0] eng_llr_valid;
  logic          [NUM_ENGINES-1:0] llr_eng_ready;
  result_t                         eng_llr_result          [NUM_ENGINES];
  logic                            disp_llr_erase_valid;
  logic                            llr_disp_erase_ready;
  erasure_t                        disp_llr_erase;
  logic                            llr_rob_valid;
  logic                            rob_llr_ready;
  llr_out_t                        llr_rob_result;
  logic                            llr_idle;
  logic                            llr_health_result_valid;
  result_stats_t                   llr_health_result;
  logic                            llr_health_iterative;
  logic          [            5:0] llr_health_saturations;

  dsd_llr #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .jp_cfg                 (jp_cfg),
      .jp_flush               (jp_flush),
      .eng_llr_valid          (eng_llr_valid),
      .llr_eng_ready          (llr_eng_ready),
      .eng_llr_result         (eng_llr_result),
      .disp_llr_erase_valid   (disp_llr_erase_valid),
      .llr_disp_erase_ready   (llr_disp_erase_ready),
      .disp_llr_erase         (disp_llr_erase),
      .llr_rob_valid          (llr_rob_valid),
      .rob_llr_ready          (rob_llr_ready),
      .llr_rob_result         (llr_rob_result),
      .llr_idle               (llr_idle),
      .llr_health_result_valid(llr_health_result_valid),
      .llr_health_result      (llr_health_result),
      .llr_health_iterative   (llr_health_iterative),
      .llr_health_saturations (llr_health_saturations)
  );

  // Knobs set by the phases, in percent
  int                  seed;
  int                  errors;
  int                  cycle;
  int                  engine_percent;
  int                  erase_percent;
  int                  rob_ready_percent;
  int                  garbage_percent;
  int                  interference_percent;
  int                  interference_results;
  bit                  sources_on;

  // Iterative results: their share, the share of those with priors, missing
  // bits, and results shaped as a plain job's (every L_A 0, L_D below Lmax)
  int                  iterative_percent;
  int                  priors_percent;
  int                  missing_percent;
  bit                  zero_priors;

  // Cases the phases must reach, counted as the results are taken
  int                  iterative_taken;
  int                  twins_checked;
  int                  negative_posteriors;
  int                  missing_lanes;
  int                  clipped_lanes;
  int                  round_to_one;
  int                  round_to_one_flipped;
  int                  extreme_priors         [         2];
  int                  lmax_ends              [         2];
  int                  scale_ends             [         2];

  // Expected outputs by tag, with their saturation counts
  llr_out_t            expected_out           [     tag_t];
  int                  expected_saturations   [     tag_t];
  int                  saturations_due        [         $];
  logic          [7:0] tag_counter;
  int                  results_taken;
  int                  erasures_taken;
  int                  outputs_seen;
  int                  saturations_total;
  int                  skips                  [REQUESTERS];

  // Health events owed for the cycle after each handshake
  bit                  result_event_due;
  result_stats_t       result_event_stats;
  bit                  result_event_iterative;
  int                  result_events;
  int                  iterative_events;

  // Output hold check
  bit                  out_waiting;
  llr_out_t            out_waiting_record;

  // Flush control
  bit                  flush_request;
  bit                  flush_next;
  int                  flush_cycles;
  int                  flush_min;
  int                  flushes_done;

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

  function automatic logic [DELTA_W-1:0] random_delta();
    case (random_range(
        4
    ))
      0: return '0;
      1: return DELTA_W'(random_range(300));
      2: return DELTA_W'(random_range(20000, 6000));
      3: return DELTA_W'(random_range(65535, 60000));
      default: return DELTA_W'(random_bits());
    endcase
  endfunction

  // A-priori value of one lane in metric units, up to 127 * 255 either way
  function automatic apri_metric_t random_prior();
    apri_metric_t prior;
    prior.sign = random_bits() % 2;
    case (random_range(
        4
    ))
      0: prior.magnitude = '0;
      1: prior.magnitude = APRI_METRIC_W'(random_range(200, 1));
      2: prior.magnitude = APRI_METRIC_W'(127 * 255);
      3: prior.magnitude = APRI_METRIC_W'(random_range(127 * 255, 127 * 255 - 300));
      default: prior.magnitude = APRI_METRIC_W'(random_range(127 * 255));
    endcase
    return prior;
  endfunction

  function automatic int signed_prior(input apri_metric_t prior);
    return prior.sign ? -int'(prior.magnitude) : int'(prior.magnitude);
  endfunction

  // L_D of an iterative lane, in the direction of the stage-1 bit. Some land
  // close to L_A, so that L_E rounds to 0, and some on either side of the clip.
  function automatic int random_posterior(input int prior, input bit label, input int lmax);
    int toward;
    int value;
    toward = label ? -1 : 1;
    case (random_range(
        6
    ))
      0: value = 0;
      1: value = random_range(300, -300);
      2: value = toward * (prior + random_range(40, -40));
      3: value = random_range(97919, 0);
      4: value = random_range(0, -97920);
      5: value = toward * (prior + (random_range(1) ? lmax : -lmax) + random_range(1, -1));
      default: value = int'($signed(RESULT_DELTA_W'(random_bits())));
    endcase
    return value;
  endfunction

  function automatic tag_t next_tag();
    tag_t tag = tag_t'(tag_counter);
    tag_counter = tag_counter + 1'b1;
    return tag;
  endfunction

  // An engine result; magnitudes of unused bits are zero unless garbage is asked for.
  // A plain result keeps the engine's clip to Lmax, which the checker's bound
  // on the bytes relies on.
  function automatic result_t random_result();
    result_t result;
    bit      garbage;
    bit      priors;
    bit      used;
    int      lmax;
    int      prior;
    int      value;
    for (int i = 0; i < $bits(result_t); i += 32) begin
      logic [31:0] word = random_bits();
      for (int b = 0; b < 32 && i + b < $bits(result_t); b++) begin
        result[i+b] = word[b];
      end
    end
    garbage = (random_range(99) < garbage_percent);
    result.iterative = random_range(99) < iterative_percent;
    if (!garbage) begin
      result.apri    = '0;
      result.missing = '0;
    end
    result.tag = next_tag();
    result.slot = SLOT_W'(random_range(NUM_SLOTS - 1));
    result.nt = 3'(random_range(MAX_LAYERS, 1));
    // Interference results send the desired levels below ns only; the levels
    // above keep their magnitudes here, which must not leak
    result.ns = (random_range(99) < interference_percent) ? 3'(random_range(int'(result.nt), 1)) :
        result.nt;
    interference_results += int'(result.ns < result.nt);
    lmax   = int'(jp_cfg[result.slot].lmax);

    // Priors and missing bits first, because whether any L_A of the RE is
    // nonzero decides how L_D may lie
    priors = 1'b0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        used = k < int'(result.nt) && q < int'(mod_bits(result.level_mod[k]));
        if (used && result.iterative) begin
          result.missing[k][q] = random_range(99) < missing_percent;
          if (!zero_priors && random_range(99) < priors_percent) begin
            result.apri[k][q] = random_prior();
          end else begin
            result.apri[k][q] = '0;
          end
          priors |= k < int'(result.ns) && result.apri[k][q].magnitude != '0;
        end
      end
    end

    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        used = k < int'(result.nt) && q < int'(mod_bits(result.level_mod[k]));
        result.best_label[k][q] = result.label[k][q];
        if (!used) begin
          result.delta[k][q] = garbage ? RESULT_DELTA_W'(random_delta()) : '0;
        end else if (!result.iterative) begin
          value = int'(random_delta());
          result.delta[k][q] = RESULT_DELTA_W'((value > lmax) ? lmax : value);
        end else if (zero_priors) begin
          value = (random_range(1) == 0) ? random_range(40) : random_range(lmax - 1);
          result.delta[k][q] = RESULT_DELTA_W'((value >= lmax) ? lmax - 1 : value);
        end else begin
          prior = signed_prior(result.apri[k][q]);
          value = random_posterior(prior, result.label[k][q], lmax);
          // A bit without a counter path keeps L_D towards the stage-1 bit, as
          // the engine gives it
          if ((!priors || result.missing[k][q]) && value < 0) begin
            value = (value == -(1 << (RESULT_DELTA_W - 1))) ? (1 << (RESULT_DELTA_W - 1)) - 1 :
                -value;
          end
          result.delta[k][q] = RESULT_DELTA_W'(value);
          // The best path's bit follows the sign of L_D, either bit on a tie
          if (priors && !result.missing[k][q] && k < int'(result.ns)) begin
            if (value < 0) begin
              result.best_label[k][q] = !result.label[k][q];
            end else if (value == 0) begin
              result.best_label[k][q] = random_bits() % 2;
            end
          end
        end
      end
    end
    return result;
  endfunction

  function automatic erasure_t random_erasure();
    erasure_t erasure;
    erasure.tag   = next_tag();
    erasure.slot  = SLOT_W'(random_range(NUM_SLOTS - 1));
    erasure.erase = ERASE_W'(random_range((1 << ERASE_W) - 1, 1));
    return erasure;
  endfunction

  function automatic logic [LMAX_W-1:0] random_lmax();
    case (random_range(
        4
    ))
      0: return 16'd1;
      1: return LMAX_W'(random_range(100, 2));
      2: return 16'hFFFF;
      3: return LMAX_W'(random_range(4096, 512));
      default: return LMAX_W'(random_range(65535, 1));
    endcase
  endfunction

  function automatic logic [LLR_SCALE_W-1:0] random_scale();
    case (random_range(
        3
    ))
      0: return 8'h01;
      1: return 8'h10;
      2: return 8'hFF;
      default: return LLR_SCALE_W'(random_range(255, 1));
    endcase
  endfunction

  // Extrinsic value of an iterative lane before the clip, from the rule of the
  // detection chapter, positive towards bit 0
  function automatic longint extrinsic_of(input result_t result, input int k, input int q,
                                          input int lmax);
    longint posterior;
    posterior = longint'($signed(result.delta[k][q]));
    if (result.label[k][q]) begin
      posterior = -posterior;
    end
    if (result.missing[k][q]) begin
      return result.label[k][q] ? -longint'(lmax) : longint'(lmax);
    end
    return posterior - longint'(signed_prior(result.apri[k][q]));
  endfunction

  // Magnitude before scaling of any lane in use
  function automatic longint magnitude_of(input result_t result, input int k, input int q,
                                          input int lmax);
    longint value;
    if (!result.iterative) begin
      return longint'(result.delta[k][q]);
    end
    value = extrinsic_of(result, k, q, lmax);
    value = (value < 0) ? -value : value;
    return (value > longint'(lmax)) ? longint'(lmax) : value;
  endfunction

  // Saturations straight from the LLR rule, independent of the model
  function automatic int count_saturations(input result_t result, input job_cfg_t cfg);
    int     total = 0;
    longint scaled;
    for (int k = 0; k < int'(result.ns) && k < MAX_LAYERS; k++) begin
      for (int q = 0; q < int'(mod_bits(result.level_mod[k])); q++) begin
        scaled = (magnitude_of(result, k, q, int'(cfg.lmax)) * longint'(cfg.llr_scale) + 512) >>>
            10;
        if (scaled > longint'(LLR_MAG_MAX)) begin
          total++;
        end
      end
    end
    return total;
  endfunction

  // The same RE as a plain job would give it, when every L_A is 0 and every
  // L_D lies below Lmax: a missing bit becomes Lmax
  function automatic bit plain_twin(input result_t result, input int lmax, output result_t twin);
    int value;
    twin = result;
    twin.iterative = 1'b0;
    twin.apri = '0;
    twin.missing = '0;
    if (!result.iterative) begin
      return 1'b0;
    end
    for (int k = 0; k < int'(result.ns) && k < MAX_LAYERS; k++) begin
      for (int q = 0; q < int'(mod_bits(result.level_mod[k])); q++) begin
        value = int'($signed(result.delta[k][q]));
        if (result.apri[k][q].magnitude != '0) begin
          return 1'b0;
        end
        if (result.missing[k][q]) begin
          twin.delta[k][q] = RESULT_DELTA_W'(lmax);
        end else if (value < 0 || value >= lmax) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Tally the cases an iterative result reaches
  function automatic void tally_iterative(input result_t result, input job_cfg_t cfg);
    longint extrinsic;
    longint scaled;
    int     prior;
    iterative_taken++;
    lmax_ends[0] += int'(cfg.lmax == 16'd1);
    lmax_ends[1] += int'(cfg.lmax == 16'hFFFF);
    scale_ends[0] += int'(cfg.llr_scale == 8'd1);
    scale_ends[1] += int'(cfg.llr_scale == 8'hFF);
    for (int k = 0; k < int'(result.ns) && k < MAX_LAYERS; k++) begin
      for (int q = 0; q < int'(mod_bits(result.level_mod[k])); q++) begin
        prior = signed_prior(result.apri[k][q]);
        extreme_priors[0] += int'(prior == 127 * 255);
        extreme_priors[1] += int'(prior == -127 * 255);
        if (result.missing[k][q]) begin
          missing_lanes++;
        end else begin
          negative_posteriors += int'($signed(result.delta[k][q]) < 0);
          extrinsic = extrinsic_of(result, k, q, int'(cfg.lmax));
          clipped_lanes += int'(extrinsic > longint'(cfg.lmax) || extrinsic < -longint'(cfg.lmax));
          scaled = (magnitude_of(result, k, q, int'(cfg.lmax)) * longint'(cfg.llr_scale) + 512) >>>
              10;
          if (scaled == 0 && extrinsic != 0) begin
            round_to_one++;
            round_to_one_flipped += int'($signed(result.delta[k][q]) < 0);
          end
        end
      end
    end
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("tb_llr: %s", message);
  endtask

  task automatic expect_record(input tag_t tag, input llr_out_t out, input int saturations);
    if (expected_out.exists(tag)) begin
      fail($sformatf("tag %0h reused while outstanding", tag));
    end
    expected_out[tag]         = out;
    expected_saturations[tag] = saturations;
  endtask

  // Engines, dispatcher, reorder buffer and scoreboard, sampled at the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_llr: watchdog expired at cycle %0d", cycle);
    end

    if (!rst_n) begin
      if (llr_health_result_valid || llr_health_iterative || llr_health_saturations != '0) begin
        fail("health event in reset");
      end
    end else begin
      // Saturation count one cycle after each output, zero otherwise
      if (saturations_due.size() != 0) begin
        int due;
        due = saturations_due.pop_front();
        if (int'(llr_health_saturations) != due) begin
          fail($sformatf("saturation count %0d, expected %0d", llr_health_saturations, due));
        end
        saturations_total += due;
      end else if (llr_health_saturations != '0) begin
        fail("saturation count without an output");
      end

      // Statistics of each engine result one cycle after it is taken; a
      // flush takes results without reporting them
      if (llr_health_result_valid != result_event_due ||
          (result_event_due && llr_health_result != result_event_stats)) begin
        fail($sformatf(
             "result event %0b %h, expected %0b %h",
             llr_health_result_valid,
             llr_health_result,
             result_event_due,
             result_event_stats
             ));
      end
      if (llr_health_iterative != (result_event_due && result_event_iterative)) begin
        fail($sformatf(
             "ITERATIVE_RES event %0b, expected %0b",
             llr_health_iterative,
             result_event_due && result_event_iterative
             ));
      end
      result_events += int'(llr_health_result_valid);
      iterative_events += int'(llr_health_iterative);
      result_event_due = 1'b0;
      flush_next = jp_flush;

      if (jp_flush) begin
        // Flush: the sources have withdrawn their offers, nothing is sent,
        // and the unit goes idle
        if (llr_rob_valid) begin
          fail("output during a flush");
        end
        if ((eng_llr_valid & llr_eng_ready) != '0 ||
            (disp_llr_erase_valid && llr_disp_erase_ready)) begin
          fail("record taken during a flush");
        end
        expected_out.delete();
        expected_saturations.delete();
        out_waiting  = 1'b0;
        for (int i = 0; i < REQUESTERS; i++) begin
          skips[i] = 0;
        end
        flush_cycles = flush_cycles + 1;
        if (!llr_idle && flush_cycles > FLUSH_IDLE_LIMIT) begin
          fail("not idle after a flush");
        end
        if (llr_idle && flush_cycles >= flush_min) begin
          jp_flush <= 1'b0;
          flush_next = 1'b0;
          flushes_done++;
        end
      end else begin
        // Fairness: a waiting requester is taken within REQUESTERS + 1
        // handshakes, one more than the other requesters because a new request
        // is only granted from the next cycle
        if ((eng_llr_valid & llr_eng_ready) != '0 ||
            (disp_llr_erase_valid && llr_disp_erase_ready)) begin
          for (int i = 0; i < REQUESTERS; i++) begin
            bit valid;
            bit ready;
            valid = (i == NUM_ENGINES) ? disp_llr_erase_valid : eng_llr_valid[i];
            ready = (i == NUM_ENGINES) ? llr_disp_erase_ready : llr_eng_ready[i];
            if (!valid || ready) begin
              skips[i] = 0;
            end else begin
              skips[i]++;
              if (skips[i] > REQUESTERS) begin
                fail($sformatf("requester %0d passed over %0d times", i, skips[i]));
              end
            end
          end
        end

        // Expected output of every record taken; an iterative RE without
        // priors must also give the bytes of its plain twin
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (eng_llr_valid[e] && llr_eng_ready[e]) begin
            logic [$bits(llr_out_t)-1:0] model_out;
            logic [$bits(llr_out_t)-1:0] twin_out;
            job_cfg_t cfg;
            result_t twin;
            cfg = jp_cfg[eng_llr_result[e].slot];
            if (eng_llr_result[e].iterative) begin
              dsd_model_llr_job(eng_llr_result[e], cfg.lmax, cfg.llr_scale, model_out);
              tally_iterative(eng_llr_result[e], cfg);
              if (plain_twin(eng_llr_result[e], int'(cfg.lmax), twin)) begin
                dsd_model_llr(twin, cfg.llr_scale, twin_out);
                if (twin_out != model_out) begin
                  fail($sformatf(
                       "tag %0h: model bytes %h without priors, %h as a plain job",
                       eng_llr_result[e].tag,
                       model_out,
                       twin_out
                       ));
                end
                twins_checked++;
              end
            end else begin
              dsd_model_llr(eng_llr_result[e], cfg.llr_scale, model_out);
            end
            expect_record(eng_llr_result[e].tag, llr_out_t'(model_out), count_saturations(
                          eng_llr_result[e], cfg));
            results_taken++;
            result_event_due                   = 1'b1;
            result_event_iterative             = eng_llr_result[e].iterative;
            result_event_stats.s1_cap_hit      = eng_llr_result[e].s1_cap_hit;
            result_event_stats.s2_cap_hit      = eng_llr_result[e].s2_cap_hit;
            result_event_stats.counter_beat_ml = eng_llr_result[e].counter_beat_ml;
            result_event_stats.prunes          = eng_llr_result[e].prunes;
            result_event_stats.visits          = eng_llr_result[e].visits;
          end
        end
        if (disp_llr_erase_valid && llr_disp_erase_ready) begin
          llr_out_t out;
          out       = '0;
          out.tag   = disp_llr_erase.tag;
          out.erase = 1'b1;
          expect_record(disp_llr_erase.tag, out, 0);
          erasures_taken++;
        end

        // Output
        if (out_waiting && (!llr_rob_valid || llr_rob_result != out_waiting_record)) begin
          fail("output withdrawn or changed before ready");
        end
        out_waiting        = llr_rob_valid && !rob_llr_ready;
        out_waiting_record = llr_rob_result;
        if (llr_rob_valid && rob_llr_ready) begin
          if (!expected_out.exists(llr_rob_result.tag)) begin
            fail($sformatf("output tag %0h not expected", llr_rob_result.tag));
          end else begin
            if (llr_rob_result != expected_out[llr_rob_result.tag]) begin
              fail($sformatf(
                   "output tag %0h is %h, model %h",
                   llr_rob_result.tag,
                   llr_rob_result,
                   expected_out[llr_rob_result.tag]
                   ));
            end
            saturations_due.push_back(expected_saturations[llr_rob_result.tag]);
            expected_out.delete(llr_rob_result.tag);
            expected_saturations.delete(llr_rob_result.tag);
          end
          outputs_seen++;
        end

        if (flush_request) begin
          jp_flush <= 1'b1;
          flush_next = 1'b1;
          flush_request = 1'b0;
          flush_cycles  = 0;
          flush_min     = random_range(10, 1);
        end
      end

      // Engines hold an offer until it is taken, and like the engines and the
      // dispatcher's erasure queue drop it for a flush
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (flush_next) begin
          eng_llr_valid[e] <= 1'b0;
        end else if (!eng_llr_valid[e] || llr_eng_ready[e]) begin
          if (sources_on && random_range(99) < engine_percent) begin
            eng_llr_valid[e]  <= 1'b1;
            eng_llr_result[e] <= random_result();
          end else begin
            eng_llr_valid[e] <= 1'b0;
          end
        end
      end
      if (flush_next) begin
        disp_llr_erase_valid <= 1'b0;
      end else if (!disp_llr_erase_valid || llr_disp_erase_ready) begin
        if (sources_on && random_range(99) < erase_percent) begin
          disp_llr_erase_valid <= 1'b1;
          disp_llr_erase       <= random_erasure();
        end else begin
          disp_llr_erase_valid <= 1'b0;
        end
      end
    end
    rob_llr_ready <= rst_n && (random_range(99) < rob_ready_percent);
  end

  task automatic drain(input int limit);
    int waited = 0;
    sources_on = 1'b0;
    while (eng_llr_valid != '0 || disp_llr_erase_valid || expected_out.size() != 0 || !llr_idle ||
           jp_flush || flush_request || saturations_due.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "tb_llr: drain stuck with %0d results owed", expected_out.size());
      end
    end
  endtask

  task automatic new_config();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int i = 0; i < $bits(job_cfg_t); i += 32) begin
        logic [31:0] word;
        word = random_bits();
        for (int b = 0; b < 32 && i + b < $bits(job_cfg_t); b++) begin
          jp_cfg[s][i+b] = word[b];
        end
      end
      jp_cfg[s].llr_scale = random_scale();
      jp_cfg[s].lmax = random_lmax();
    end
  endtask

  // Both slots at the given ends of Lmax and LLR_SCALE, the second slot with
  // the other Lmax
  task automatic end_config(input int combination);
    jp_cfg[0].lmax      = (combination % 2 == 0) ? 16'd1 : 16'hFFFF;
    jp_cfg[0].llr_scale = (combination / 2 == 0) ? 8'd1 : 8'hFF;
    jp_cfg[1].lmax      = (combination % 2 == 0) ? 16'hFFFF : 16'd1;
    jp_cfg[1].llr_scale = jp_cfg[0].llr_scale;
  endtask

  task automatic run(input int cycles, input bit with_flushes);
    sources_on = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      if (with_flushes && !jp_flush && random_range(399) == 0) begin
        flush_request = 1'b1;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    repeat (4) void'(random_bits());
    if (!dsd_model_layout_ok()) begin
      $fatal(1, "tb_llr: model records do not match dsd_pkg");
    end
    errors                 = 0;
    cycle                  = 0;
    tag_counter            = 8'(random_bits());
    results_taken          = 0;
    erasures_taken         = 0;
    outputs_seen           = 0;
    saturations_total      = 0;
    out_waiting            = 1'b0;
    result_event_due       = 1'b0;
    result_event_iterative = 1'b0;
    result_events          = 0;
    flush_request          = 1'b0;
    flushes_done           = 0;
    sources_on             = 1'b0;
    engine_percent         = 50;
    erase_percent          = 20;
    rob_ready_percent      = 50;
    garbage_percent        = 0;
    interference_percent   = 0;
    interference_results   = 0;
    iterative_percent      = 0;
    priors_percent         = 70;
    missing_percent        = 10;
    zero_priors            = 1'b0;
    iterative_taken        = 0;
    twins_checked          = 0;
    negative_posteriors    = 0;
    missing_lanes          = 0;
    clipped_lanes          = 0;
    round_to_one           = 0;
    round_to_one_flipped   = 0;
    iterative_events       = 0;
    foreach (extreme_priors[i]) extreme_priors[i] = 0;
    foreach (lmax_ends[i]) lmax_ends[i] = 0;
    foreach (scale_ends[i]) scale_ends[i] = 0;
    for (int i = 0; i < REQUESTERS; i++) begin
      skips[i] = 0;
    end
    new_config();
    jp_flush             = 1'b0;
    eng_llr_valid        = '0;
    disp_llr_erase_valid = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      eng_llr_result[e] = random_result();
    end
    disp_llr_erase = random_erasure();

    // Reset, with ready checked low throughout
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (6) begin
      @(negedge clk);
      if (llr_eng_ready != '0 || llr_disp_erase_ready || llr_rob_valid) begin
        fail("ready or valid high in reset");
      end
    end
    rst_n = 1'b1;
    @(posedge clk);

    // Random traffic and backpressure, with flushes; plain results alone in
    // the first two rounds, then mixed with iterative ones
    for (int round = 0; round < 8; round++) begin
      new_config();
      engine_percent       = random_range(100, 5);
      erase_percent        = random_range(60, 0);
      rob_ready_percent    = random_range(100, 10);
      garbage_percent      = random_range(1) * 50;
      interference_percent = (round % 2 == 1) ? 60 : 0;
      iterative_percent    = (round < 2) ? 0 : random_range(100, 20);
      run(1500, 1'b1);
      drain(5000);
    end

    // Lmax and LLR_SCALE at both ends, the two slots at opposite Lmax
    iterative_percent = 80;
    engine_percent    = 60;
    erase_percent     = 10;
    rob_ready_percent = 70;
    for (int combination = 0; combination < 4; combination++) begin
      end_config(combination);
      run(600, 1'b0);
      drain(5000);
    end

    // Iterative results without priors beside plain ones, each against the
    // bytes of the same RE as a plain job
    new_config();
    iterative_percent = 50;
    zero_priors       = 1'b1;
    run(1500, 1'b1);
    drain(5000);
    zero_priors       = 1'b0;
    iterative_percent = 50;

    // Sparse traffic, one record at a time in the pipeline
    engine_percent    = 1;
    erase_percent     = 5;
    rob_ready_percent = 80;
    run(2000, 1'b1);
    drain(5000);

    // Every engine and the erasure input at once, no backpressure
    new_config();
    engine_percent    = 100;
    erase_percent     = 100;
    rob_ready_percent = 100;
    run(THROUGHPUT_WINDOW / 4, 1'b0);
    begin
      int start_outputs;
      start_outputs = outputs_seen;
      run(THROUGHPUT_WINDOW, 1'b0);
      if (outputs_seen - start_outputs < THROUGHPUT_WINDOW - 2) begin
        fail($sformatf(
             "%0d outputs in %0d cycles at full load",
             outputs_seen - start_outputs,
             THROUGHPUT_WINDOW
             ));
      end
      $display("tb_llr: %0d outputs in %0d cycles at full load", outputs_seen - start_outputs,
               THROUGHPUT_WINDOW);
    end
    drain(5000);

    // Heavy backpressure with every requester busy
    rob_ready_percent = 15;
    run(2000, 1'b0);
    drain(5000);

    // Flush with every stage full and the reorder buffer stalled
    rob_ready_percent = 0;
    run(20, 1'b0);
    flush_request = 1'b1;
    drain(1000);
    rob_ready_percent = 60;
    run(500, 1'b0);
    drain(5000);
    @(posedge clk);

    $display("tb_llr: %0d results, %0d erasures, %0d outputs, %0d saturations, %0d flushes",
             results_taken, erasures_taken, outputs_seen, saturations_total, flushes_done);
    $display("tb_llr: %0d results with ns below nt", interference_results);
    $display("tb_llr: %0d iterative results, %0d against their plain twin", iterative_taken,
             twins_checked);
    $display("tb_llr: %0d negative L_D, %0d missing bits, %0d clipped L_E", negative_posteriors,
             missing_lanes, clipped_lanes);
    $display("tb_llr: %0d L_E rounded to 0 and sent as 1, %0d of them against the stage-1 bit",
             round_to_one, round_to_one_flipped);
    $display("tb_llr: L_A of +-127*255 %0d and %0d, Lmax 1 and 65535 %0d and %0d",
             extreme_priors[0], extreme_priors[1], lmax_ends[0], lmax_ends[1]);
    $display("tb_llr: LLR_SCALE 1 and 255 %0d and %0d", scale_ends[0], scale_ends[1]);
    if (iterative_events != iterative_taken) begin
      fail($sformatf(
           "%0d ITERATIVE_RES events for %0d iterative results taken",
           iterative_events,
           iterative_taken
           ));
    end
    if (twins_checked == 0 || negative_posteriors == 0 || missing_lanes == 0 ||
        clipped_lanes == 0 || round_to_one == 0 || round_to_one_flipped == 0 ||
        extreme_priors[0] == 0 || extreme_priors[1] == 0 || lmax_ends[0] == 0 ||
        lmax_ends[1] == 0 || scale_ends[0] == 0 || scale_ends[1] == 0) begin
      fail("a case of the iterative rule was never exercised");
    end
    begin
      string listed[$];
      string missed[$];
      listed = '{"llr_iterative", "apri_no_counter", "apri_round_to_one", "apri_sign_against_path"};
      dsd_cover_pkg::report(listed, missed);
      foreach (missed[i]) begin
        fail($sformatf("cover point %s never hit", missed[i]));
      end
    end
    if (result_events != results_taken) begin
      fail($sformatf("%0d result events for %0d results taken", result_events, results_taken));
    end
    if (saturations_total == 0 || flushes_done < 2 || interference_results == 0) begin
      fail("saturation, flush or a result with ns below nt never exercised");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_llr: %0d errors", errors);
    end
    $finish;
  end

endmodule
