// Assertions for dsd_llr
`include "dsd_cover.svh"

module dsd_llr_checker
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input job_cfg_t      [  NUM_SLOTS-1:0] jp_cfg,
    input logic                            jp_flush,
    input logic          [NUM_ENGINES-1:0] eng_llr_valid,
    input logic          [NUM_ENGINES-1:0] llr_eng_ready,
    input result_t                         eng_llr_result         [NUM_ENGINES],
    input logic                            disp_llr_erase_valid,
    input logic                            llr_disp_erase_ready,
    input erasure_t                        disp_llr_erase,
    input logic                            llr_rob_valid,
    input logic                            rob_llr_ready,
    input llr_out_t                        llr_rob_result,
    input logic                            llr_idle,
    input logic                            llr_health_result_valid,
    input result_stats_t                   llr_health_result,
    input logic                            llr_health_iterative,
    input logic          [            5:0] llr_health_saturations,
    input logic                            skid_valid,
    input logic          [            3:0] stage_valid
);

  // A result whose bytes carry the stage-1 sign (plain, or iterative with
  // every L_A zero) and the largest magnitude its job's clip allows
  typedef struct packed {
    logic erase;
    tag_t tag;
    logic [2:0] nt;
    logic [2:0] ns;
    mod_e [MAX_LAYERS-1:0] level_mod;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] label;
    logic iterative;
    logic stage1_sign;
    logic [LLR_W-2:0] clip;
  } taken_t;

  function automatic logic lane_in_use(input result_t result, input int k, input int q);
    return k < int'(result.nt) && k < int'(result.ns) && q < int'(mod_bits(result.level_mod[k]));
  endfunction

  function automatic logic has_priors(input result_t result);
    logic priors;
    priors = 1'b0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        priors |= result.iterative && lane_in_use(result, k, q) &&
            result.apri[k][q].magnitude != '0;
      end
    end
    return priors;
  endfunction

  // L_D has the sign of the stage-1 bit in a plain RE and an RE whose L_A are
  // all zero, and the sign of the best path's bit in an RE with priors. A zero
  // L_D is a tie and fits either bit, and a missing bit has no L_D.
  function automatic logic posterior_sign_ok(input result_t result);
    logic ok;
    logic priors;
    logic signed [RESULT_DELTA_W-1:0] delta;
    ok = 1'b1;
    priors = has_priors(result);
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        delta = result.delta[k][q];
        if (lane_in_use(result, k, q) && !(result.iterative && result.missing[k][q])) begin
          if (priors && result.best_label[k][q] != result.label[k][q]) begin
            ok &= delta <= 0;
          end else begin
            ok &= delta >= 0;
          end
        end
      end
    end
    return ok;
  endfunction

  // Cover events of an iterative result as it is taken: a bit without a
  // counter path, and an extrinsic value that rounds to 0 at the job's scale
  function automatic logic has_missing(input result_t result);
    logic found;
    found = 1'b0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        found |= result.iterative && lane_in_use(result, k, q) && result.missing[k][q];
      end
    end
    return found;
  endfunction

  function automatic logic rounds_to_zero(input result_t result, input job_cfg_t cfg);
    logic   found;
    longint extrinsic;
    longint prior;
    found = 1'b0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        if (result.iterative && lane_in_use(result, k, q) && !result.missing[k][q]) begin
          extrinsic = longint'($signed(result.delta[k][q]));
          extrinsic = result.label[k][q] ? -extrinsic : extrinsic;
          prior = longint'(result.apri[k][q].magnitude);
          extrinsic -= result.apri[k][q].sign ? -prior : prior;
          extrinsic = (extrinsic < 0) ? -extrinsic : extrinsic;
          if (extrinsic > longint'(cfg.lmax)) begin
            extrinsic = longint'(cfg.lmax);
          end
          found |= extrinsic * longint'(cfg.llr_scale) < 512;
        end
      end
    end
    return found;
  endfunction

  // Largest byte magnitude of a job: Lmax scaled and rounded, at least 1
  function automatic logic [LLR_W-2:0] clip_of(input job_cfg_t cfg);
    longint scaled;
    scaled = (longint'(cfg.lmax) * longint'(cfg.llr_scale) + 512) >>> 10;
    if (scaled > longint'(LLR_MAG_MAX)) begin
      scaled = longint'(LLR_MAG_MAX);
    end
    if (scaled == 0) begin
      scaled = 1;
    end
    return (LLR_W - 1)'(scaled);
  endfunction

  logic [NUM_ENGINES-1:0] engine_handshake;
  logic                   erase_handshake;
  logic                   out_handshake;

  assign engine_handshake = eng_llr_valid & llr_eng_ready;
  assign erase_handshake  = disp_llr_erase_valid & llr_disp_erase_ready;
  assign out_handshake    = llr_rob_valid & rob_llr_ready;

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  // Ready in reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk) clock_seen && !rst_n |-> llr_eng_ready == '0 && !llr_disp_erase_ready)
  else $error("dsd_llr: ready high in reset");

  // Output handshake
  assert_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !jp_flush && llr_rob_valid && !rob_llr_ready |=>
      jp_flush || (llr_rob_valid && $stable(
      llr_rob_result
  )))
  else $error("dsd_llr: result withdrawn or changed before ready");

  assert_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !jp_flush |-> $onehot0(
      {erase_handshake, engine_handshake}
  ))
  else $error("dsd_llr: more than one record taken in a cycle");

  // Registered grants, one record at most per cycle
  logic [NUM_ENGINES:0] ready_all;
  logic [NUM_ENGINES:0] request_all;

  assign ready_all   = {llr_disp_erase_ready, llr_eng_ready};
  assign request_all = {disp_llr_erase_valid, eng_llr_valid};

  assert_ready_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) !jp_flush |-> $onehot0(ready_all))
  else $error("dsd_llr: more than one ready high");

  assert_ready_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_all != '0 |-> $past(!jp_flush) && (ready_all & ~$past(request_all)) == '0)
  else $error("dsd_llr: ready given to a requester that did not ask in the cycle before");

  assert_skid_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !jp_flush && (engine_handshake != '0 || erase_handshake) |-> !skid_valid)
  else $error("dsd_llr: record taken while the skid register is full");

  // Records in the unit, counted at its ports against its valid flags. A
  // flush empties the unit.
  int held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 0;
    end else if (jp_flush) begin
      held <= 0;
    end else begin
      held <= held + int'(engine_handshake != '0 || erase_handshake) - int'(out_handshake);
    end
  end

  assert_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      held == $countones({skid_valid, stage_valid}))
  else
    $error(
        "dsd_llr: %0d records taken and not left, %0d held",
        held,
        $countones({skid_valid, stage_valid})
    );

  assert_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |-> !llr_rob_valid)
  else $error("dsd_llr: result offered during a flush");

  // Health events, one cycle after their handshakes
  result_stats_t taken_stats;

  always_comb begin
    taken_stats = '0;
    for (int i = 0; i < NUM_ENGINES; i++) begin
      if (engine_handshake[i]) begin
        taken_stats.s1_cap_hit      = eng_llr_result[i].s1_cap_hit;
        taken_stats.s2_cap_hit      = eng_llr_result[i].s2_cap_hit;
        taken_stats.counter_beat_ml = eng_llr_result[i].counter_beat_ml;
        taken_stats.prunes          = eng_llr_result[i].prunes;
        taken_stats.visits          = eng_llr_result[i].visits;
      end
    end
  end

  assert_result_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !jp_flush && engine_handshake != '0 |=>
      llr_health_result_valid && llr_health_result == $past(
      taken_stats
  ))
  else $error("dsd_llr: engine result taken without its health event");

  logic taken_iterative;

  always_comb begin
    taken_iterative = 1'b0;
    for (int i = 0; i < NUM_ENGINES; i++) begin
      taken_iterative |= engine_handshake[i] && eng_llr_result[i].iterative;
    end
  end

  assert_iterative_event :
  assert property (@(posedge clk) disable iff (!rst_n) llr_health_iterative == $past(
      !jp_flush && taken_iterative
  ))
  else $error("dsd_llr: ITERATIVE_RES event differs from the iterative results taken");

  assert_iterative_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_health_iterative |-> llr_health_result_valid)
  else $error("dsd_llr: ITERATIVE_RES event without a result event");

  // Sign of L_D, checked on every engine result as it is taken
  logic [NUM_ENGINES-1:0] posterior_ok;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_posterior
    assign posterior_ok[engine] = posterior_sign_ok(eng_llr_result[engine]);

    assert_posterior_sign :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_llr_valid[engine] && llr_eng_ready[engine] && !jp_flush |-> posterior_ok[engine])
    else
      $error(
          "dsd_llr: engine %0d result %0h has L_D against its path's sign",
          engine,
          eng_llr_result[engine].tag
      );
  end

  assert_result_event_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_flush || engine_handshake == '0 |=> !llr_health_result_valid)
  else $error("dsd_llr: health event without an engine result taken");

  assert_saturations_with_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_handshake |=> llr_health_saturations == '0)
  else $error("dsd_llr: saturation count without a result leaving");

  assert_saturations_bound :
  assert property (@(posedge clk) disable iff (!rst_n) llr_health_saturations <= 6'(LLRS_MAX))
  else $error("dsd_llr: more saturations than LLRs");

  // Every taken record leaves once, in order, with legal bytes
  taken_t taken_order[$];
  taken_t taken;
  taken_t expected;
  logic in_use;
  logic [LLR_W-1:0] llr_byte;
  logic [LLR_W-1:0] llr_magnitude;
  logic against_path;
  logic out_against_path;

  always_comb begin
    taken = '0;
    if (erase_handshake) begin
      taken.erase = 1'b1;
      taken.tag   = disp_llr_erase.tag;
    end
    for (int i = 0; i < NUM_ENGINES; i++) begin
      if (engine_handshake[i]) begin
        taken.tag         = eng_llr_result[i].tag;
        taken.nt          = eng_llr_result[i].nt;
        taken.ns          = eng_llr_result[i].ns;
        taken.level_mod   = eng_llr_result[i].level_mod;
        taken.label       = eng_llr_result[i].label;
        taken.iterative   = eng_llr_result[i].iterative;
        taken.stage1_sign = !has_priors(eng_llr_result[i]);
        taken.clip        = clip_of(jp_cfg[eng_llr_result[i].slot]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    against_path = 1'b0;
    if (!rst_n) begin
      taken_order.delete();
    end else if (jp_flush) begin
      taken_order.delete();
    end else begin
      if (llr_idle) begin
        assert (taken_order.size() == 0)
        else $error("dsd_llr: idle with %0d results owed", taken_order.size());
      end
      if (out_handshake) begin
        if (taken_order.size() == 0) begin
          $error("dsd_llr: result %0h without a taken record", llr_rob_result.tag);
        end else begin
          expected = taken_order.pop_front();
          assert (llr_rob_result.tag == expected.tag && llr_rob_result.erase == expected.erase)
          else
            $error(
                "dsd_llr: result tag %0h erase %0b, expected tag %0h erase %0b",
                llr_rob_result.tag,
                llr_rob_result.erase,
                expected.tag,
                expected.erase
            );
          for (int k = 0; k < MAX_LAYERS; k++) begin
            for (int q = 0; q < BITS_MAX; q++) begin
              llr_byte = llr_rob_result.llr[k][q];
              in_use = !expected.erase && (k < int'(expected.nt)) && (k < int'(expected.ns)) &&
                  (q < int'(mod_bits(expected.level_mod[k])));
              if (!in_use) begin
                assert (llr_byte == '0)
                else $error("dsd_llr: tag %0h byte %0d.%0d not zero", expected.tag, k, q);
              end else begin
                llr_magnitude = llr_byte[LLR_W-1] ? -llr_byte : llr_byte;
                assert (llr_byte != '0 && llr_byte != 8'h80)
                else $error("dsd_llr: tag %0h byte %0d.%0d is %0h", expected.tag, k, q, llr_byte);
                assert (llr_magnitude <= LLR_W'(expected.clip))
                else
                  $error(
                      "dsd_llr: tag %0h byte %0d.%0d is %0h, beyond the clip %0d",
                      expected.tag,
                      k,
                      q,
                      llr_byte,
                      expected.clip
                  );
                against_path |= expected.iterative && llr_byte[LLR_W-1] != expected.label[k][q];
                if (expected.stage1_sign) begin
                  assert (llr_byte[LLR_W-1] == expected.label[k][q])
                  else
                    $error("dsd_llr: tag %0h byte %0d.%0d has the wrong sign", expected.tag, k, q);
                end
              end
            end
          end
        end
      end
      if (erase_handshake || (engine_handshake != '0)) begin
        taken_order.push_back(taken);
      end
    end
    out_against_path <= against_path;
  end

  // Cover points: result flags and saturations as the health unit takes them,
  // and every erase reason of an erasure taken from the dispatcher
  `DSD_COVER(s1_cap_end, llr_health_result_valid && llr_health_result.s1_cap_hit)
  `DSD_COVER(s2_cap_end, llr_health_result_valid && llr_health_result.s2_cap_hit)
  `DSD_COVER(lmax_prune, llr_health_result_valid && llr_health_result.prunes != '0)
  `DSD_COVER(counter_below_s1, llr_health_result_valid && llr_health_result.counter_beat_ml)
  `DSD_COVER(llr_saturation, llr_health_saturations != '0)
  `DSD_COVER(llr_iterative, llr_health_iterative)

  logic taken_missing;
  logic taken_round_to_one;

  always_comb begin
    taken_missing      = 1'b0;
    taken_round_to_one = 1'b0;
    for (int i = 0; i < NUM_ENGINES; i++) begin
      if (engine_handshake[i]) begin
        taken_missing      = has_missing(eng_llr_result[i]);
        taken_round_to_one = rounds_to_zero(eng_llr_result[i], jp_cfg[eng_llr_result[i].slot]);
      end
    end
  end

  `DSD_COVER(apri_no_counter, !jp_flush && taken_missing)
  `DSD_COVER(apri_round_to_one, !jp_flush && taken_round_to_one)
  `DSD_COVER(apri_sign_against_path, out_against_path)

  `DSD_COVER(erase_sigma0, erase_handshake && !jp_flush && disp_llr_erase.erase[ERASE_SIGMA0])
  `DSD_COVER(erase_saturated, erase_handshake && !jp_flush && disp_llr_erase.erase[ERASE_SATURATED])
  `DSD_COVER(erase_missing, erase_handshake && !jp_flush && disp_llr_erase.erase[ERASE_MISSING])
  `DSD_COVER(erase_framing, erase_handshake && !jp_flush && disp_llr_erase.erase[ERASE_FRAMING])
  `DSD_COVER(erase_ill_cond, erase_handshake && !jp_flush && disp_llr_erase.erase[ERASE_ILL_COND])
  `DSD_COVER(erase_numeric, erase_handshake && !jp_flush && disp_llr_erase.erase[ERASE_NUMERIC])

endmodule

bind dsd_llr dsd_llr_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_dsd_llr_checker (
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
    .llr_health_saturations (llr_health_saturations),
    .skid_valid             (skid_valid_q),
    .stage_valid            ({valid_p3, valid_p2, valid_p1, valid_p0})
);
