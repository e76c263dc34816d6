// LLR unit
//
// The engines' results and the dispatcher's erasures meet in one round-robin
// arbiter that takes one record per cycle. Its readies are flops, each set
// from the previous cycle's requests, and a skid register in front of stage 0
// holds a record that stage 0 cannot take at once. Four pipeline stages
// follow: the chosen record is registered, the extrinsic value L_E = L_D - L_A
// of an iterative result is formed and clipped to the job's Lmax (a plain
// result passes its magnitude through), every magnitude is multiplied by the
// job's LLR scale and rounded, and the products are cut to 7 bits and signed.
// Only levels below the result's ns carry bytes, so the interferer levels of
// an interference job stay zero. Erasures pass through the same stages and
// leave as zeros.
// The health counters get the statistics of every engine result taken and the
// saturation count of every RE that leaves, each one cycle after its handshake.
module dsd_llr
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_cfg_t [  NUM_SLOTS-1:0] jp_cfg,
    input  logic                       jp_flush,
    input  logic     [NUM_ENGINES-1:0] eng_llr_valid,
    output logic     [NUM_ENGINES-1:0] llr_eng_ready,
    input  result_t                    eng_llr_result      [NUM_ENGINES],
    input  logic                       disp_llr_erase_valid,
    output logic                       llr_disp_erase_ready,
    input  erasure_t                   disp_llr_erase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       llr_rob_valid,
    input  logic                       rob_llr_ready,
    output llr_out_t                   llr_rob_result,
    output logic                       llr_idle,

    // Health counter events
    output logic                                   llr_health_result_valid,
    output result_stats_t                          llr_health_result,
    output logic                                   llr_health_iterative,
    output logic          [$clog2(LLRS_MAX+1)-1:0] llr_health_saturations
);

  // The erasure input is the last requester
  localparam int REQUESTERS = NUM_ENGINES + 1;
  localparam int ERASE_REQUEST = NUM_ENGINES;
  localparam int EXTRINSIC_W = RESULT_DELTA_W + 1;
  localparam int PRODUCT_W = LMAX_W + LLR_SCALE_W;
  localparam int SCALED_W = PRODUCT_W - 10;
  localparam int MAG_W = LLR_W - 1;
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1 << 9);
  localparam int SAT_COUNT_W = $clog2(LLRS_MAX + 1);
  localparam logic [SCALED_W-1:0] SCALED_MAX = SCALED_W'(LLR_MAG_MAX);

  typedef struct packed {
    logic erase;
    tag_t tag;
    logic [SLOT_W-1:0] slot;
    logic [2:0] nt;
    logic [2:0] ns;
    mod_e [MAX_LAYERS-1:0] level_mod;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] label;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0][RESULT_DELTA_W-1:0] delta;
    logic iterative;
    apri_scaled_t apri;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] missing;
  } pick_t;

  // Per lane: the magnitude before scaling, the byte's sign, and the sign of
  // L_D, which a magnitude that rounds to 0 takes instead
  typedef struct packed {
    logic erase;
    tag_t tag;
    logic [LLR_SCALE_W-1:0] scale;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] in_use;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] negative;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] posterior_negative;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0][LMAX_W-1:0] magnitude;
  } extrinsic_t;

  typedef struct packed {
    logic erase;
    tag_t tag;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] in_use;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] negative;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] posterior_negative;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0][PRODUCT_W-1:0] rounded;
  } product_t;

  // Arbitration
  logic          [REQUESTERS-1:0]               request;
  logic          [REQUESTERS-1:0]               ready_q;
  logic          [REQUESTERS-1:0]               taken;
  logic          [REQUESTERS-1:0]               waiting;
  logic          [REQUESTERS-1:0]               grant;
  logic          [REQUESTERS-1:0]               grant_mask_q;
  logic                                         accept;
  logic                                         room;
  pick_t                                        pick;

  // Skid register
  logic                                         skid_valid_q;
  pick_t                                        skid_q;

  // Pipeline
  logic                                         valid_p0;
  logic                                         free_p0;
  pick_t                                        pick_p0;
  logic          [    LMAX_W-1:0]               lmax_p0;
  extrinsic_t                                   extrinsic_p0;
  logic                                         valid_p1;
  logic                                         free_p1;
  logic                                         load_p1;
  extrinsic_t                                   extrinsic_p1;
  product_t                                     product_p1;
  logic                                         valid_p2;
  logic                                         free_p2;
  logic                                         load_p2;
  product_t                                     product_p2;
  llr_out_t                                     out_p2;
  logic          [MAX_LAYERS-1:0][BITS_MAX-1:0] saturated_p2;
  logic                                         valid_p3;
  logic                                         free_p3;
  logic                                         load_p3;
  llr_out_t                                     out_p3;
  logic          [MAX_LAYERS-1:0][BITS_MAX-1:0] saturated_p3;
  logic                                         out_accept;

  // Health events
  result_stats_t                                pick_stats;

  function automatic logic [REQUESTERS-1:0] round_robin_pick(input logic [REQUESTERS-1:0] requests,
                                                             input logic [REQUESTERS-1:0] mask);
    logic [REQUESTERS-1:0] masked;
    logic [REQUESTERS-1:0] choice;
    logic                  found;
    masked = requests & mask;
    choice = '0;
    found  = 1'b0;
    for (int i = 0; i < REQUESTERS; i++) begin
      if (masked[i] && !found) begin
        choice[i] = 1'b1;
        found     = 1'b1;
      end
    end
    for (int i = 0; i < REQUESTERS; i++) begin
      if (requests[i] && !found) begin
        choice[i] = 1'b1;
        found     = 1'b1;
      end
    end
    return choice;
  endfunction

  function automatic logic [REQUESTERS-1:0] mask_above(input logic [REQUESTERS-1:0] granted);
    logic [REQUESTERS-1:0] mask;
    logic                  seen;
    mask = '0;
    seen = 1'b0;
    for (int i = 0; i < REQUESTERS; i++) begin
      mask[i] = seen;
      seen    = seen | granted[i];
    end
    return mask;
  endfunction

  function automatic logic [SAT_COUNT_W-1:0] count_ones(
      input logic [MAX_LAYERS-1:0][BITS_MAX-1:0] flags);
    logic [SAT_COUNT_W-1:0] total;
    total = '0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        total = total + SAT_COUNT_W'(flags[k][q]);
      end
    end
    return total;
  endfunction

  // Stage handshakes
  assign out_accept = valid_p3 & rob_llr_ready & !jp_flush;
  assign free_p3 = !valid_p3 | out_accept;
  assign load_p3 = valid_p2 & free_p3;
  assign free_p2 = !valid_p2 | load_p3;
  assign load_p2 = valid_p1 & free_p2;
  assign free_p1 = !valid_p1 | load_p2;
  assign load_p1 = valid_p0 & free_p1;
  assign free_p0 = !valid_p0 | load_p1;

  // Transfer
  // A record moves when its valid meets the registered ready. A grant is only
  // made while the skid register will be empty in the granted cycle, so a
  // transfer always has a place even if stage 0 stalls.
  assign request = {disp_llr_erase_valid, eng_llr_valid};
  assign taken = request & ready_q & {REQUESTERS{!jp_flush}};
  assign accept = |taken;

  assign llr_eng_ready = ready_q[NUM_ENGINES-1:0];
  assign llr_disp_erase_ready = ready_q[ERASE_REQUEST];

  // Next cycle's grant
  // A request taken now is not granted again while another one waits,
  // because its valid for the next cycle is not known yet. With no other
  // request it keeps its grant, so a lone requester can still send one
  // record per cycle, and an unused grant costs nothing.
  assign waiting = request & ~taken;
  assign room = free_p0 | !(skid_valid_q | accept);

  always_comb begin
    grant = '0;
    if (!jp_flush && room) begin
      grant = (waiting != '0) ? round_robin_pick(waiting, grant_mask_q) : taken;
    end
  end

  always_comb begin
    pick = '0;
    for (int i = 0; i < NUM_ENGINES; i++) begin
      if (ready_q[i]) begin
        pick.tag       = pick.tag | eng_llr_result[i].tag;
        pick.slot      = pick.slot | eng_llr_result[i].slot;
        pick.nt        = pick.nt | eng_llr_result[i].nt;
        pick.ns        = pick.ns | eng_llr_result[i].ns;
        pick.level_mod = pick.level_mod | eng_llr_result[i].level_mod;
        pick.label     = pick.label | eng_llr_result[i].label;
        pick.delta     = pick.delta | eng_llr_result[i].delta;
        pick.iterative = pick.iterative | eng_llr_result[i].iterative;
        pick.apri      = pick.apri | eng_llr_result[i].apri;
        pick.missing   = pick.missing | eng_llr_result[i].missing;
      end
    end
    if (ready_q[ERASE_REQUEST]) begin
      pick.erase = 1'b1;
      pick.tag   = pick.tag | disp_llr_erase.tag;
      pick.slot  = pick.slot | disp_llr_erase.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= '0;
      grant_mask_q <= '0;
      skid_valid_q <= 1'b0;
      valid_p0     <= 1'b0;
      valid_p1     <= 1'b0;
      valid_p2     <= 1'b0;
      valid_p3     <= 1'b0;
    end else begin
      ready_q <= grant;
      if (grant != '0) begin
        grant_mask_q <= mask_above(grant);
      end
      if (jp_flush) begin
        skid_valid_q <= 1'b0;
        valid_p0     <= 1'b0;
        valid_p1     <= 1'b0;
        valid_p2     <= 1'b0;
        valid_p3     <= 1'b0;
      end else begin
        skid_valid_q <= !free_p0 & (skid_valid_q | accept);
        if (free_p0) begin
          valid_p0 <= skid_valid_q | accept;
        end
        if (free_p1) begin
          valid_p1 <= valid_p0;
        end
        if (free_p2) begin
          valid_p2 <= valid_p1;
        end
        if (free_p3) begin
          valid_p3 <= valid_p2;
        end
      end
    end
  end

  // Skid register and stage 0, chosen record
  // The skid register is empty whenever a record is taken, so it can load
  // every record taken. Stage 0 takes the skid register first to keep order.
  always_ff @(posedge clk) begin
    if (accept) begin
      skid_q <= pick;
    end
    if (free_p0 && (skid_valid_q || accept)) begin
      pick_p0 <= skid_valid_q ? skid_q : pick;
    end
  end

  // Stage 1, extrinsic value and clip
  // A plain result keeps its magnitude and the stage-1 sign unclipped, so its
  // bytes are those of the unit before iterative jobs whatever the job's Lmax.
  assign lmax_p0 = jp_cfg[pick_p0.slot].lmax;

  // L_E is formed towards the stage-1 bit, L_E' = Δ - s·L_A, with both signs of
  // it and the clip tests as sums of their own, so that one carry chain and a
  // select lie between the record and the stage register. Only the sign of
  // L_E' matters when it is 0, because the magnitude is then 0 and the byte
  // takes the sign of L_D.
  always_comb begin
    logic signed [RESULT_DELTA_W-1:0] delta;
    logic signed [   EXTRINSIC_W-1:0] delta_wide;
    logic signed [   EXTRINSIC_W-1:0] prior;
    logic signed [   EXTRINSIC_W-1:0] toward;
    logic        [        LMAX_W-1:0] away;
    logic signed [     EXTRINSIC_W:0] toward_over;
    logic signed [     EXTRINSIC_W:0] away_over;
    logic signed [     EXTRINSIC_W:0] limit;
    logic                             label;
    logic                             prior_against;
    extrinsic_p0.erase = pick_p0.erase;
    extrinsic_p0.tag   = pick_p0.tag;
    extrinsic_p0.scale = jp_cfg[pick_p0.slot].llr_scale;
    limit              = (EXTRINSIC_W + 1)'(lmax_p0);
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        extrinsic_p0.in_use[k][q] = !pick_p0.erase && ($unsigned(3'(k)) < pick_p0.nt) &&
            ($unsigned(3'(k)) < pick_p0.ns) && ($unsigned(4'(q)) < mod_bits(pick_p0.level_mod[k]));
        label = pick_p0.label[k][q];
        delta = pick_p0.delta[k][q];

        // L_A towards the stage-1 bit is negative when its sign differs from the bit
        prior_against = pick_p0.apri[k][q].sign ^ label;
        delta_wide = EXTRINSIC_W'(delta);
        prior = EXTRINSIC_W'(pick_p0.apri[k][q].magnitude);

        // Both signs of L_E' and the clip tests
        toward = prior_against ? delta_wide + prior : delta_wide - prior;
        away = LMAX_W'(prior_against ? -delta_wide - prior : prior - delta_wide);
        toward_over = prior_against ? (EXTRINSIC_W + 1)'(delta_wide) + (EXTRINSIC_W + 1)'(prior) - limit :
            (EXTRINSIC_W + 1)'(delta_wide) - (EXTRINSIC_W + 1)'(prior) - limit;
        away_over = prior_against ? -(EXTRINSIC_W + 1)'(delta_wide) - (EXTRINSIC_W + 1)'(prior) - limit :
            (EXTRINSIC_W + 1)'(prior) - (EXTRINSIC_W + 1)'(delta_wide) - limit;

        if (!pick_p0.iterative) begin
          extrinsic_p0.magnitude[k][q]          = delta[LMAX_W-1:0];
          extrinsic_p0.negative[k][q]           = label;
          extrinsic_p0.posterior_negative[k][q] = label;
        end else if (pick_p0.missing[k][q]) begin
          extrinsic_p0.magnitude[k][q]          = lmax_p0;
          extrinsic_p0.negative[k][q]           = label;
          extrinsic_p0.posterior_negative[k][q] = label;
        end else begin
          if (toward_over > 0 || away_over > 0) begin
            extrinsic_p0.magnitude[k][q] = lmax_p0;
          end else if (toward[EXTRINSIC_W-1]) begin
            extrinsic_p0.magnitude[k][q] = away;
          end else begin
            extrinsic_p0.magnitude[k][q] = toward[LMAX_W-1:0];
          end
          extrinsic_p0.negative[k][q]           = label ^ toward[EXTRINSIC_W-1];
          extrinsic_p0.posterior_negative[k][q] = label ^ delta[RESULT_DELTA_W-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_p1) begin
      extrinsic_p1 <= extrinsic_p0;
    end
  end

  // Stage 2, scale and round
  always_comb begin
    product_p1.erase              = extrinsic_p1.erase;
    product_p1.tag                = extrinsic_p1.tag;
    product_p1.in_use             = extrinsic_p1.in_use;
    product_p1.negative           = extrinsic_p1.negative;
    product_p1.posterior_negative = extrinsic_p1.posterior_negative;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        product_p1.rounded[k][q] = PRODUCT_W'(extrinsic_p1.magnitude[k][q]) *
            PRODUCT_W'(extrinsic_p1.scale) + ROUND_HALF;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_p2) begin
      product_p2 <= product_p1;
    end
  end

  // Stage 3, cut to 7 bits and sign
  always_comb begin
    logic [SCALED_W-1:0] scaled;
    logic [   MAG_W-1:0] magnitude;
    logic                negative;
    out_p2.tag   = product_p2.tag;
    out_p2.erase = product_p2.erase;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        scaled = product_p2.rounded[k][q][PRODUCT_W-1:10];
        saturated_p2[k][q] = product_p2.in_use[k][q] && (scaled > SCALED_MAX);
        negative = product_p2.negative[k][q];
        if (scaled > SCALED_MAX) begin
          magnitude = MAG_W'(LLR_MAG_MAX);
        end else if (scaled == '0) begin
          magnitude = MAG_W'(1);
          negative  = product_p2.posterior_negative[k][q];
        end else begin
          magnitude = scaled[MAG_W-1:0];
        end
        if (!product_p2.in_use[k][q]) begin
          out_p2.llr[k][q] = '0;
        end else if (negative) begin
          out_p2.llr[k][q] = -{1'b0, magnitude};
        end else begin
          out_p2.llr[k][q] = {1'b0, magnitude};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_p3) begin
      out_p3       <= out_p2;
      saturated_p3 <= saturated_p2;
    end
  end

  assign llr_rob_valid  = valid_p3 & !jp_flush;
  assign llr_rob_result = out_p3;
  assign llr_idle       = !skid_valid_q & !valid_p0 & !valid_p1 & !valid_p2 & !valid_p3;

  // Health events
  always_comb begin
    pick_stats = '0;
    for (int i = 0; i < NUM_ENGINES; i++) begin
      if (ready_q[i]) begin
        pick_stats.s1_cap_hit = pick_stats.s1_cap_hit | eng_llr_result[i].s1_cap_hit;
        pick_stats.s2_cap_hit = pick_stats.s2_cap_hit | eng_llr_result[i].s2_cap_hit;
        pick_stats.counter_beat_ml = pick_stats.counter_beat_ml | eng_llr_result[i].counter_beat_ml;
        pick_stats.prunes = pick_stats.prunes | eng_llr_result[i].prunes;
        pick_stats.visits = pick_stats.visits | eng_llr_result[i].visits;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_health_result_valid <= 1'b0;
      llr_health_result       <= '0;
      llr_health_iterative    <= 1'b0;
      llr_health_saturations  <= '0;
    end else begin
      llr_health_result_valid <= accept & !taken[ERASE_REQUEST];
      if (accept) begin
        llr_health_result <= pick_stats;
      end
      llr_health_iterative   <= accept & !taken[ERASE_REQUEST] & pick.iterative;
      llr_health_saturations <= out_accept ? count_ones(saturated_p3) : '0;
    end
  end

endmodule
