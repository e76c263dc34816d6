// Engine unit test against the reference model
module tb_engine;

  import dsd_pkg::*;
  import dsd_model_pkg::*;

  // The model's run of one task, with the park record when it is an extended run
  import "DPI-C" function int tb_engine_model_run(
    input bit [$bits(task_t)-1:0] task_in,
    output bit [$bits(result_t)-1:0] result,
    output bit [$bits(park_t)-1:0] park
  );

  // Directed tasks: random tasks kept when the model's trace shows the event
  import "DPI-C" function int tb_engine_find(
    input int event_kind,
    input int seed,
    output bit [$bits(task_t)-1:0] task_out
  );
  import "DPI-C" function int tb_engine_event(
    input bit [$bits(task_t)-1:0] task_in,
    input int event_kind
  );

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int TAGS = 256;
  localparam int LOAD_TASKS = 3000;

  typedef enum int {
    MIX_RANDOM,
    MIX_SIC,
    MIX_OPEN,
    MIX_PRUNE,
    MIX_FAR,
    MIX_TIGHT,
    MIX_SLOT,
    MIX_ZERO_B
  } mix_e;

  // Runs of an interference job
  typedef enum int {
    RUN_KIND_EXTENDED,
    RUN_KIND_DECIDED,
    RUN_KIND_RERUN,
    RUN_KIND_RESUME
  } run_kind_e;

  // Interference scenes
  typedef enum int {
    SCENE_RANDOM,
    SCENE_STRONG,
    SCENE_QAM256,
    SCENE_SIC,
    SCENE_NEAR_CAP
  } scene_e;

  // Events of the directed tasks, numbered as in tb_engine_model.cpp
  typedef enum int {
    EV_CLIMB_TWO,
    EV_CLIMB_THREE,
    EV_STALE_SIBLING,
    EV_OTHER_ROW,
    EV_OTHER_ENUMERATOR,
    EV_QPSK_ALL_PASS,
    EV_T1_EQUALS_NT,
    EV_SINGLE_LEVEL,
    EV_TWO_LEVELS,
    EV_FOUR_LEVELS,
    EV_LIMIT_ON_CLIMB,
    EV_VALID_AT_LEVEL2,
    EV_DROPPED_CLIMB,
    EV_TIE_REGION,
    EV_OWN_FAIL,
    EV_OWN_LEAF,
    EV_APRI_EXTENSION,
    EV_START_AT_NT,
    EV_START_CAPPED,
    EV_START_RETRACE,
    EV_NU_BELOW_D,
    EV_SKIP_BELOW,
    EV_THR_SATURATED,
    EV_REACH_SATURATED
  } event_e;

  // A-priori values of an iterative task, aimed at the plain search's path where they
  // agree with it or oppose it
  typedef enum int {
    PRIOR_RANDOM,
    PRIOR_AGREE,
    PRIOR_AGAINST,
    PRIOR_EDGE,
    PRIOR_ZERO
  } prior_e;

  // Directed level shapes of the ML metric, one modulation at a time
  typedef enum int {
    SHAPE_INNER_OUTER,
    SHAPE_OUTSIDE,
    SHAPE_ILL,
    SHAPE_EXHAUST
  } shape_e;

  logic clk;
  logic rst_n;
  logic jp_flush;
  logic disp_eng_valid;
  logic eng_disp_ready;
  task_t disp_eng_task;
  logic eng_llr_valid;
  logic llr_eng_ready;
  result_t eng_llr_result;
  logic eng_cls_park_valid;
  logic cls_eng_park_ready;
  park_t eng_cls_park;
  logic eng_idle;

  int seed;
  int errors;
  int cycle;
  int ready_percent;
  int gap_percent;

  result_t expected[TAGS];
  park_t expected_park[TAGS];
  logic parks[TAGS];
  logic intf_case[TAGS];
  run_kind_e kind_of[TAGS];
  scene_e scene_of[TAGS];
  task_t sent[TAGS];
  logic pending[TAGS];
  logic [T2_W-1:0] task_t2[TAGS];
  logic open_case[TAGS];
  int pending_count;
  int sent_count;
  int checked_count;
  logic [7:0] next_tag;
  logic accepted;
  int hits[string];
  shape_e shape_of[TAGS];
  logic shaped[TAGS];
  prior_e prior_of[TAGS];
  logic stage1_phase;
  result_t got_result[TAGS];
  logic edge_scale[TAGS];

  dsd_engine u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .jp_flush      (jp_flush),
      .disp_eng_valid(disp_eng_valid),
      .eng_disp_ready(eng_disp_ready),
      .disp_eng_task (disp_eng_task),
      .eng_llr_valid (eng_llr_valid),
      .llr_eng_ready (llr_eng_ready),
      .eng_llr_result(eng_llr_result),
      .eng_cls_park_valid(eng_cls_park_valid),
      .cls_eng_park_ready(cls_eng_park_ready),
      .eng_cls_park  (eng_cls_park),
      .eng_idle      (eng_idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_engine: watchdog after %0d cycles", cycle);
    end
  end

  // Random draws
  function automatic int draw(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic logic [15:0] draw_signed(input int magnitude);
    return 16'(draw(-magnitude, magnitude));
  endfunction

  // Level factor, mostly r²/(r² - σ²α²) of a healthy level, sometimes anything
  function automatic logic [FACTOR_W-1:0] draw_factor();
    case ($urandom % 20)
      0, 1, 2: return FACTOR_W'(draw(4096, 34816));
      3: return FACTOR_W'(draw(0, 65535));
      4: return FACTOR_MAX;
      default: return FACTOR_W'(draw(2048, 4096));
    endcase
  endfunction

  // Weight and factor of a level with w = r²/σ², so that f = w / (w - α²)
  function automatic void level_factor(input real w, input mod_e mod,
                                       output logic [WEIGHT_W-1:0] weight,
                                       output logic [FACTOR_W-1:0] factor);
    real alpha2;
    real f;
    case (mod)
      MOD_QPSK:  alpha2 = 1.0 / 2.0;
      MOD_16QAM: alpha2 = 1.0 / 10.0;
      MOD_64QAM: alpha2 = 1.0 / 42.0;
      default:   alpha2 = 1.0 / 170.0;
    endcase
    weight = WEIGHT_W'(int'(w * 128.0));
    f = real'(weight) / 128.0 / (real'(weight) / 128.0 - alpha2);
    factor = (f * 2048.0 >= 65535.0) ? FACTOR_MAX : FACTOR_W'(int'(f * 2048.0));
  endfunction

  function automatic int stage2_budget(input task_t t);
    int total;
    total = 0;
    for (int i = 1; i <= int'(t.nt); i++) begin
      total += int'(t.b[i-1]) * (int'(t.nt) + 1 - i);
    end
    return total;
  endfunction

  // A-priori values on the desired levels, in metric units as the dispatcher scales them.
  // The plain search's labels only aim the values; every expected result still comes from
  // the model. Lanes outside the desired levels' bits sometimes carry values that the
  // engine must ignore.
  function automatic void add_priors(inout task_t t, input prior_e kind);
    result_t plain;
    park_t plain_park;
    int scale;
    void'(tb_engine_model_run(t, plain, plain_park));
    t.iterative = 1'b1;
    t.apri = '0;
    scale = (kind == PRIOR_EDGE) ? (($urandom % 2 == 1) ? 1 : 255) : draw(1, 255);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        int value;
        logic path_bit;
        logic used;
        used = (l < int'(t.ns)) && !t.level_interferer[l] && (q < int'(mod_bits(t.level_mod[l])));
        path_bit = plain.label[l][q];
        case (kind)
          PRIOR_AGREE: value = ($urandom % 5 == 0) ? 0 : (path_bit ? -draw(1, 127) : draw(1, 127));
          PRIOR_AGAINST: value = path_bit ? draw(40, 127) : -draw(40, 127);
          PRIOR_EDGE: value = ($urandom % 2 == 1) ? 127 : -127;
          PRIOR_ZERO: value = 0;
          default: value = ($urandom % 4 == 0) ? 0 : draw(-127, 127);
        endcase
        if (!used) begin
          value = ($urandom % 8 == 0) ? draw(-127, 127) : 0;
        end
        t.apri[l][q].sign = value < 0;
        t.apri[l][q].magnitude = APRI_METRIC_W'(((value < 0) ? -value : value) * scale);
      end
    end
  endfunction

  // At least one non-zero L_A on a desired level's bits, which starts the start path and the
  // same-bit reference
  function automatic logic has_priors(input task_t t);
    if (!t.iterative) return 1'b0;
    for (int l = 0; l < int'(t.ns); l++) begin
      if (t.level_interferer[l] || t.drop[l]) continue;
      for (int q = 0; q < int'(mod_bits(t.level_mod[l])); q++) begin
        if (t.apri[l][q].magnitude != '0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // No counter paths: the result is stage 1's alone
  function automatic void stage1_only(inout task_t t);
    t.b = '0;
    if (t.cap > CAP_W'(int'(t.t1) + int'(t.nt))) begin
      t.cap = CAP_W'(int'(t.t1) + int'(t.nt));
    end
  endfunction

  // Fields of a plain job: every level desired with its own modulation, a decided run
  function automatic void plain_fields(inout task_t t);
    t.run = RUN_DECIDED;
    t.ns = t.nt;
    t.s1_limit = t.t1;
    t.visits_start = '0;
    t.drop = '0;
    t.level_interferer = '0;
    t.level_index = '0;
    t.cls_group = '0;
    t.path = '0;
    t.resume_s1_cap_hit = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      t.alphabet[l] = CAND_W'(1) << int'(t.level_mod[l]);
    end
  endfunction

  function automatic task_t make_task(input mix_e mix, input logic [7:0] tag);
    task_t t;
    int spread;
    int r_spread;
    int weight_max;
    t = '0;
    t.tag = tag;
    t.slot = 1'($urandom);
    t.nt = 3'(draw(1, 4));
    for (int l = 0; l < MAX_LAYERS; l++) begin
      t.level_mod[l] = mod_e'($urandom % 4);
    end
    if ((mix == MIX_OPEN) || (mix == MIX_PRUNE)) begin
      t.nt = 3'(draw(2, 4));
      for (int l = 0; l < MAX_LAYERS; l++) begin
        t.level_mod[l] = ($urandom % 2 == 1) ? MOD_64QAM : MOD_256QAM;
      end
    end
    spread = (mix == MIX_FAR) ? 32767 : (($urandom % 3 == 0) ? 32767 : 12000);
    r_spread = (mix == MIX_FAR) ? 32767 : (($urandom % 2 == 1) ? 4000 : 1200);
    weight_max = (mix == MIX_OPEN) ? 64 : (($urandom % 3 == 0) ? 65535 : 4000);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      t.ybar[l].re = draw_signed(spread);
      t.ybar[l].im = draw_signed(spread);
      t.weight[l]  = 16'(draw(0, weight_max));
      t.factor[l]  = draw_factor();
    end
    for (int r = 0; r < NUM_RBAR; r++) begin
      t.rbar[r].re = draw_signed(r_spread);
      t.rbar[r].im = draw_signed(r_spread);
    end
    for (int l = 0; l < MAX_LAYERS; l++) begin
      t.b[l] = 4'(draw(1, 8));
    end
    // Four 64-QAM layers at cap 60, as in a full slot
    if (mix == MIX_SLOT) begin
      t.nt = 3'd4;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        t.level_mod[l] = MOD_64QAM;
        t.b[l] = 4'd4;
      end
    end
    // Counter counts of zero, outside the descriptor's range, skip their levels
    if (mix == MIX_ZERO_B) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if ($urandom % 2 == 1) begin
          t.b[l] = '0;
        end
      end
    end
    case (mix)
      MIX_SIC: t.t1 = 8'(t.nt);
      MIX_SLOT: t.t1 = 8'd20;
      MIX_OPEN, MIX_PRUNE: t.t1 = 8'(draw(int'(t.nt) + 20, 120));
      default: t.t1 = 8'(($urandom % 4 == 0) ? draw(int'(t.nt), 255) : draw(int'(t.nt), 40));
    endcase
    t.cap = CAP_W'(int'(t.t1) + stage2_budget(t));
    plain_fields(t);
    if (mix == MIX_TIGHT) begin
      t.cap = CAP_W'(draw(int'(t.t1), int'(t.cap)));
      if ($urandom % 2 == 1) begin
        t.cap = CAP_W'(draw(int'(t.nt), int'(t.t1)));
      end
    end
    case (mix)
      MIX_OPEN:  t.lmax = 16'hFFFF;
      MIX_PRUNE: t.lmax = 16'(draw(1, 400));
      default:   t.lmax = 16'(($urandom % 2 == 1) ? draw(1, 65535) : draw(1, 2000));
    endcase
    return t;
  endfunction

  // One level shape at one modulation, for every level in use
  function automatic task_t make_shape(input shape_e shape, input mod_e mod, input logic [7:0] tag);
    task_t t;
    int side;
    t = make_task(MIX_RANDOM, tag);
    side = int'(mod_side(mod));
    for (int l = 0; l < MAX_LAYERS; l++) begin
      t.level_mod[l] = mod;
    end
    case (shape)
      // 16-QAM: c_re between 1.55 and 1.95 is nearer the inner point 1, and with
      // w < 0.99 the energy term makes the outer point 3 the ML choice
      SHAPE_INNER_OUTER: begin
        t.nt = 3'd1;
        t.level_mod[0] = MOD_16QAM;
        level_factor(0.25 + 0.7 * real'(draw(0, 1000)) / 1000.0, MOD_16QAM, t.weight[0],
                     t.factor[0]);
        t.ybar[0].re = 16'(draw(1587, 1997));
        t.ybar[0].im = draw_signed(3000);
        if ($urandom % 2 == 1) begin
          t.ybar[0].re = -t.ybar[0].re;
        end
        if (tag[0]) begin
          {t.ybar[0].re, t.ybar[0].im} = {t.ybar[0].im, t.ybar[0].re};
        end
      end
      // Centres 2 to 12 spacings beyond the edge point, some past the clamp
      SHAPE_OUTSIDE: begin
        t.nt = 3'(draw(1, 4));
        for (int l = 0; l < MAX_LAYERS; l++) begin
          int beyond;
          beyond = (side - 1 + 2 * draw(2, 12)) * 1024 + draw(-400, 400);
          beyond = (beyond > 32767) ? 32767 : beyond;
          t.ybar[l].re = 16'(($urandom % 2 == 1) ? -beyond : beyond);
          t.ybar[l].im = ($urandom % 2 == 1) ? 16'(($urandom % 2 == 1) ? -beyond : beyond)
                                              : draw_signed(side * 1024);
          level_factor(0.5 + 4.0 * real'(draw(0, 1000)) / 1000.0, mod, t.weight[l], t.factor[l]);
        end
        for (int r = 0; r < NUM_RBAR; r++) begin
          t.rbar[r].re = draw_signed(300);
          t.rbar[r].im = draw_signed(300);
        end
      end
      // r² just above (1 + 1/16)·σ²: f near 17, centres far outside the grid
      SHAPE_ILL: begin
        t.nt = 3'(draw(1, 4));
        for (int l = 0; l < MAX_LAYERS; l++) begin
          int  beyond;
          real alpha2;
          alpha2 = (mod == MOD_QPSK) ? 0.5 : (mod == MOD_16QAM) ? 0.1 : (mod == MOD_64QAM) ? 1.0 / 42.0
                                                                                             : 1.0 / 170.0;
          t.weight[l] =
              WEIGHT_W'(int'(128.0 * alpha2 * (1.0625 + 0.05 * real'(draw(0, 100)) / 100.0)));
          t.factor[l] = FACTOR_W'(draw(32000, 35300));
          beyond = (side - 1 + draw(1, 9)) * 1024 + draw(-1000, 1000);
          beyond = (beyond > 32767) ? 32767 : beyond;
          t.ybar[l].re = 16'(($urandom % 2 == 1) ? -beyond : beyond);
          t.ybar[l].im = 16'(($urandom % 2 == 1) ? -beyond : draw(-beyond, beyond));
        end
      end
      // T1 at its largest and a strong channel, so that stage 1 exhausts the tree
      SHAPE_EXHAUST: begin
        t.nt = 3'(draw(1, 2));
        t.t1 = 8'd255;
        for (int l = 0; l < MAX_LAYERS; l++) begin
          t.ybar[l].re = 16'((2 * draw(0, side - 1) - side + 1) * 1024 + draw(-700, 700));
          t.ybar[l].im = 16'((2 * draw(0, side - 1) - side + 1) * 1024 + draw(-700, 700));
          level_factor(real'(draw(200, 4000)) / 128.0, mod, t.weight[l], t.factor[l]);
        end
        for (int r = 0; r < NUM_RBAR; r++) begin
          t.rbar[r].re = draw_signed(1500);
          t.rbar[r].im = draw_signed(1500);
        end
        t.lmax = 16'(draw(1, 65535));
      end
      default: ;
    endcase
    if (t.t1 < 8'(t.nt)) begin
      t.t1 = 8'(t.nt);
    end
    t.cap = CAP_W'(int'(t.t1) + stage2_budget(t));
    plain_fields(t);
    return t;
  endfunction

  // Interference tasks. Levels 0 to NS-1 are desired, the interferers sit above them, and
  // interferer i's level has the grid of its finest candidate.
  function automatic logic [CAND_W-1:0] draw_cand();
    logic [CAND_W-1:0] cand;
    do begin
      cand = CAND_W'($urandom);
    end while ($countones(cand) < 2);
    return cand;
  endfunction

  function automatic mod_e top_of(input logic [CAND_W-1:0] set);
    for (int m = 3; m >= 0; m--) begin
      if (set[m]) return mod_e'(m);
    end
    return MOD_QPSK;
  endfunction

  function automatic mod_e draw_member(input logic [CAND_W-1:0] set);
    mod_e m;
    do begin
      m = mod_e'($urandom % 4);
    end while (!set[m]);
    return m;
  endfunction

  // Coordinate of axis index a of modulation m on grid g, in Q5.10, from the Interference
  // mode tables of the Detection chapter
  function automatic int coord(input mod_e grid, input mod_e mod, input int index);
    int side;
    int value;
    int size;
    int x;
    side = int'(mod_side(mod));
    value = 2 * index - side + 1;
    size = (value < 0) ? -value : value;
    if (mod == grid) return value * 1024;
    case ({grid, mod})
      {MOD_16QAM, MOD_QPSK}: x = 2290;
      {MOD_64QAM, MOD_QPSK}: x = 4693;
      {MOD_64QAM, MOD_16QAM}: x = (size == 1) ? 2099 : 6296;
      {MOD_256QAM, MOD_QPSK}: x = 9441;
      {MOD_256QAM, MOD_16QAM}: x = (size == 1) ? 4222 : 12666;
      default: x = (size == 1) ? 2060 : (size == 3) ? 6180 : (size == 5) ? 10301 : 14421;
    endcase
    return (value < 0) ? -x : x;
  endfunction

  function automatic logic [15:0] clip16(input longint v);
    return 16'((v > 32767) ? 32767 : (v < -32768) ? -32768 : v);
  endfunction

  function automatic int desired_budget(input task_t t);
    int total;
    total = 0;
    for (int i = int'(t.nt - t.ns) + 1; i <= int'(t.nt); i++) begin
      total += int'(t.b[i-1]) * (int'(t.nt) + 1 - i);
    end
    return total;
  endfunction

  function automatic task_t make_intf(input run_kind_e kind, input scene_e scene, input int ni,
                                      input logic [CAND_W-1:0] fixed_cand, input logic [7:0] tag);
    task_t t;
    logic [NI_MAX-1:0][CAND_W-1:0] cand;
    mod_e [NI_MAX-1:0] decision;
    int nt;
    int ns;
    int t2;
    int u;
    longint acc;
    int point_re[MAX_LAYERS];
    int point_im[MAX_LAYERS];
    mod_e point_mod[MAX_LAYERS];
    logic swap;
    t = '0;
    t.tag = tag;
    t.slot = 1'($urandom);
    t.cls_group = CLS_GROUP_W'($urandom);
    nt = draw(ni + 1, 4);
    ns = nt - ni;
    t.nt = 3'(nt);
    t.ns = 3'(ns);
    for (int i = 0; i < NI_MAX; i++) begin
      cand[i] = (fixed_cand != '0) ? fixed_cand : draw_cand();
      if (scene == SCENE_QAM256) begin
        cand[i] = 4'b0011;
      end
      decision[i] = draw_member(cand[i]);
    end
    for (int l = 0; l < MAX_LAYERS; l++) begin
      t.level_mod[l] = mod_e'($urandom % 4);
      if (scene == SCENE_QAM256) begin
        t.level_mod[l] = MOD_256QAM;
      end
      t.alphabet[l] = CAND_W'(1) << int'(t.level_mod[l]);
    end
    swap = (ni == 2) && ($urandom % 2 == 1);
    for (int l = ns; l < nt; l++) begin
      int i;
      i = (l - ns) ^ int'(swap);
      t.level_interferer[l] = 1'b1;
      t.level_index[l] = 1'(i);
      t.level_mod[l] = top_of(cand[i]);
      t.alphabet[l] = (kind == RUN_KIND_EXTENDED) ? cand[i] : (CAND_W'(1) << int'(decision[i]));
      if ((scene == SCENE_RANDOM) && ($urandom % 4 == 0)) begin
        t.drop[l] = 1'b1;
      end
    end

    // Budget: T2 over the desired levels, and cap at least 2·NT
    for (int l = 0; l < MAX_LAYERS; l++) begin
      t.b[l] = 4'(draw(1, 8));
    end
    t.t1 = 8'(($urandom % 5 == 0) ? draw(nt, 255) : draw(nt, 40));
    if (scene == SCENE_SIC) begin
      t.t1 = 8'(nt);
    end
    t2 = desired_budget(t);
    while (int'(t.t1) + t2 < 2 * nt) begin
      if (scene == SCENE_SIC) begin
        t.b[nt-1] = t.b[nt-1] + 1'b1;
        t2 = desired_budget(t);
      end else begin
        t.t1 = t.t1 + 1'b1;
      end
    end
    t.cap = CAP_W'(int'(t.t1) + t2);
    case (kind)
      RUN_KIND_EXTENDED: begin
        t.run = RUN_EXTENDED;
        t.s1_limit = 8'((int'(t.t1) < int'(t.cap) - nt) ? int'(t.t1) : int'(t.cap) - nt);
      end
      RUN_KIND_DECIDED: begin
        t.run = RUN_DECIDED;
        t.s1_limit = t.t1;
      end
      RUN_KIND_RERUN: begin
        int keep;
        int limit;
        u = (scene == SCENE_NEAR_CAP) ? int'(t.cap) - nt - draw(0, 2) : draw(nt, int'(t.cap) - nt);
        u = (u < nt) ? nt : u;
        keep = ns * (ns + 1) / 2;
        limit = int'(t.t1);
        if (int'(t.cap) - u - keep < limit) limit = int'(t.cap) - u - keep;
        if (limit < nt) limit = nt;
        t.run = RUN_DECIDED;
        t.visits_start = CAP_W'(u);
        t.s1_limit = 8'(limit);
      end
      default: begin
        u = (scene == SCENE_NEAR_CAP) ? int'(t.cap) - nt - draw(0, 2) : draw(nt, int'(t.cap) - nt);
        u = (u < nt) ? nt : u;
        t.run = RUN_RESUME;
        t.visits_start = CAP_W'(u);
        t.resume_s1_cap_hit = 1'($urandom);
      end
    endcase

    // Channel: a path of true points, couplings, and noise of the level's weight
    for (int l = 0; l < nt; l++) begin
      mod_e m;
      m = top_of(t.alphabet[l]);
      if ((kind == RUN_KIND_EXTENDED) && t.level_interferer[l]) begin
        m = decision[t.level_index[l]];
      end
      point_mod[l] = m;
      point_re[l] = draw(0, int'(mod_side(m)) - 1);
      point_im[l] = draw(0, int'(mod_side(m)) - 1);
      if (kind == RUN_KIND_RESUME) begin
        t.path[l].re = AXIS_INDEX_W'(($urandom % 3 == 0) ? draw(0, int'(mod_side(m)) - 1) : point_re[l]);
        t.path[l].im = AXIS_INDEX_W'(($urandom % 3 == 0) ? draw(0, int'(mod_side(m)) - 1) : point_im[l]);
      end
    end
    for (int r = 0; r < NUM_RBAR; r++) begin
      t.rbar[r].re = draw_signed(($urandom % 2 == 1) ? 4000 : 1200);
      t.rbar[r].im = draw_signed(($urandom % 2 == 1) ? 4000 : 1200);
    end
    for (int l = 0; l < MAX_LAYERS; l++) begin
      real w;
      w = real'(draw(50, 3000)) / 128.0;
      if ((scene == SCENE_STRONG) && t.level_interferer[l]) begin
        w = w * 10.0;
      end
      level_factor(w, t.level_mod[l], t.weight[l], t.factor[l]);
      if ($urandom % 8 == 0) begin
        t.factor[l] = draw_factor();
      end
    end
    if (scene == SCENE_STRONG) begin
      for (int k = 0; k < ns; k++) begin
        for (int j = ns; j < nt; j++) begin
          int index;
          index = rbar_index(2'(k), 2'(j));
          t.rbar[index].re = clip16(longint'(t.rbar[index].re) * 316 / 100);
          t.rbar[index].im = clip16(longint'(t.rbar[index].im) * 316 / 100);
        end
      end
    end
    for (int k = 0; k < MAX_LAYERS; k++) begin
      longint acc_re;
      longint acc_im;
      real sigma;
      if (k >= nt) begin
        t.ybar[k].re = draw_signed(12000);
        t.ybar[k].im = draw_signed(12000);
        continue;
      end
      acc_re = coord(t.level_mod[k], point_mod[k], point_re[k]);
      acc_im = coord(t.level_mod[k], point_mod[k], point_im[k]);
      for (int j = k + 1; j < nt; j++) begin
        cplx16_t r;
        longint xr;
        longint xi;
        if (t.drop[j]) continue;
        r = t.rbar[rbar_index(2'(k), 2'(j))];
        xr = coord(t.level_mod[j], point_mod[j], point_re[j]);
        xi = coord(t.level_mod[j], point_mod[j], point_im[j]);
        acc_re += (longint'(r.re) * xr - longint'(r.im) * xi) / 1024;
        acc_im += (longint'(r.re) * xi + longint'(r.im) * xr) / 1024;
      end
      sigma = 1024.0 / $sqrt(real'(t.weight[k] + 1) / 128.0);
      acc_re += longint'(sigma * real'(draw(-1000, 1000)) / 1000.0);
      acc_im += longint'(sigma * real'(draw(-1000, 1000)) / 1000.0);
      t.ybar[k].re = clip16(acc_re);
      t.ybar[k].im = clip16(acc_im);
    end
    t.lmax = 16'(($urandom % 2 == 1) ? draw(1, 65535) : draw(1, 2000));
    return t;
  endfunction

  task automatic send_intf(input run_kind_e kind, input scene_e scene, input int ni,
                           input logic [CAND_W-1:0] fixed_cand);
    task_t t;
    while (pending[next_tag]) begin
      @(posedge clk);
    end
    t = make_intf(kind, scene, ni, fixed_cand, next_tag);
    open_case[next_tag] = 1'b0;
    intf_case[next_tag] = 1'b1;
    kind_of[next_tag] = kind;
    scene_of[next_tag] = scene;
    next_tag++;
    send(t);
    task_t2[t.tag] = T2_W'(desired_budget(t));
  endtask

  function automatic mix_e draw_mix();
    case ($urandom % 8)
      0: return MIX_SIC;
      1: return MIX_OPEN;
      2: return MIX_PRUNE;
      3: return MIX_FAR;
      4: return MIX_TIGHT;
      default: return MIX_RANDOM;
    endcase
  endfunction

  // Driver
  task automatic send(input task_t t);
    result_t r;
    logic [7:0] tag;
    tag = t.tag;
    parks[tag] = tb_engine_model_run(t, r, expected_park[tag]) != 0;
    expected[tag] = r;
    sent[tag] = t;
    task_t2[tag] = T2_W'(stage2_budget(t));
    pending[tag] = 1'b1;
    pending_count++;
    sent_count++;
    @(negedge clk);
    disp_eng_valid = 1'b1;
    disp_eng_task  = t;
    do begin
      @(negedge clk);
    end while (!accepted);
    disp_eng_valid = 1'b0;
    disp_eng_task  = 'x;
  endtask

  // Handshakes are sampled at the rising edge and read at the falling one
  always @(posedge clk) begin
    accepted <= disp_eng_valid && eng_disp_ready;
  end

  task automatic send_many(input int count, input mix_e fixed, input logic use_fixed);
    for (int n = 0; n < count; n++) begin
      task_t t;
      mix_e  mix;
      while (pending[next_tag]) begin
        @(posedge clk);
      end
      mix = use_fixed ? fixed : draw_mix();
      t = make_task(mix, next_tag);
      open_case[next_tag] = (mix == MIX_OPEN);
      intf_case[next_tag] = 1'b0;
      next_tag++;
      if (($urandom % 100) < gap_percent) begin
        repeat (draw(1, 12)) @(posedge clk);
      end
      send(t);
    end
  endtask

  // One iterative task; with stage1 set its stage 2 has no counter paths
  task automatic send_iterative(input mix_e mix, input prior_e kind, input logic stage1);
    task_t t;
    while (pending[next_tag]) begin
      @(posedge clk);
    end
    t = make_task(mix, next_tag);
    add_priors(t, kind);
    if (stage1) begin
      stage1_only(t);
    end
    open_case[next_tag] = 1'b0;
    intf_case[next_tag] = 1'b0;
    prior_of[next_tag] = kind;
    next_tag++;
    if (($urandom % 100) < gap_percent) begin
      repeat (draw(1, 12)) @(posedge clk);
    end
    send(t);
  endtask

  // The review's cases. R6-1: one 64-QAM level at w = 3, centre (4.2, 1.0), L_A = 100 LLR on
  // b2, whose flip the ranking must keep. R6-2: two QPSK levels where the root's b0 flip moves
  // the leaf centre to (-0.2, 1.0) against L_A = 40 LLR for +1 on the leaf's b0.
  function automatic task_t make_review(input int which, input logic [7:0] tag);
    task_t t;
    t = '0;
    t.tag = tag;
    t.slot = 1'($urandom);
    t.t1 = 8'd20;
    t.lmax = 16'd2048;
    if (which == 3) begin
      // R7-4's two levels from the detection chapter
      t.nt = 3'd2;
      t.t1 = 8'd2;
      t.lmax = 16'd4096;
      for (int l = 0; l < 2; l++) begin
        t.level_mod[l] = MOD_QPSK;
        t.weight[l] = 16'd1024;
        t.factor[l] = 16'd2185;
        t.b[l] = 4'd2;
      end
      t.ybar[1].re = 16'sd256;
      t.ybar[1].im = 16'sd1024;
      t.ybar[0].re = 16'sd2931;
      t.ybar[0].im = 16'sd835;
      t.rbar[rbar_index(2'd0, 2'd1)].re = -16'sd189;
    end else if (which == 1) begin
      t.nt = 3'd1;
      t.level_mod[0] = MOD_64QAM;
      t.weight[0] = 16'd384;
      t.factor[0] = 16'd2064;
      t.ybar[0].re = 16'sd4301;
      t.ybar[0].im = 16'sd1024;
      t.b[0] = 4'd4;
    end else begin
      t.nt = 3'd2;
      for (int l = 0; l < 2; l++) begin
        t.level_mod[l] = MOD_QPSK;
        t.weight[l] = 16'd1280;
        t.factor[l] = 16'd2156;
        t.b[l] = 4'd4;
      end
      t.ybar[1].re = -16'sd241;
      t.ybar[1].im = 16'sd1024;
      t.ybar[0].re = 16'sd410;
      t.ybar[0].im = 16'sd410;
      t.rbar[rbar_index(2'd0, 2'd1)].re = -16'sd614;
    end
    t.cap = CAP_W'(int'(t.t1) + stage2_budget(t));
    plain_fields(t);
    t.iterative = 1'b1;
    if (which == 3) begin
      t.apri[1][0].sign = 1'b1;
      t.apri[1][0].magnitude = APRI_METRIC_W'(768);
    end else if (which == 1) begin
      t.apri[0][2].magnitude = APRI_METRIC_W'(6400);
    end else begin
      t.apri[0][0].magnitude = APRI_METRIC_W'(2560);
    end
    return t;
  endfunction

  task automatic send_review(input int which);
    task_t t;
    while (pending[next_tag]) begin
      @(posedge clk);
    end
    t = make_review(which, next_tag);
    open_case[next_tag] = 1'b0;
    intf_case[next_tag] = 1'b0;
    prior_of[next_tag] = PRIOR_RANDOM;
    next_tag++;
    send(t);
    if (which == 3) begin
      if (expected[t.tag].missing[1][0] == 1'b0) begin
        hits["review_r7_4"]++;
      end
    end
    if (which == 2) begin
      if (tb_engine_event(t, int'(EV_APRI_EXTENSION)) != 0) begin
        hits["review_r6_2"]++;
      end else begin
        $error("tb_engine: the R6-2 case does not take the a-priori point in the model");
        errors++;
      end
    end
  endtask

  // The same task plain and with every L_A = 0; both must give the plain search's result
  task automatic send_zero_pair(input mix_e mix);
    task_t t;
    logic [7:0] plain_tag;
    logic [7:0] zero_tag;
    result_t plain;
    result_t zero;
    while (pending[next_tag] || pending[8'(next_tag + 1)]) begin
      @(posedge clk);
    end
    t = make_task(mix, next_tag);
    plain_tag = next_tag;
    zero_tag = 8'(next_tag + 1);
    open_case[plain_tag] = 1'b0;
    intf_case[plain_tag] = 1'b0;
    open_case[zero_tag] = 1'b0;
    intf_case[zero_tag] = 1'b0;
    next_tag += 8'd2;
    send(t);
    add_priors(t, PRIOR_ZERO);
    t.tag = zero_tag;
    prior_of[zero_tag] = PRIOR_ZERO;
    send(t);
    drain(8000);
    plain = got_result[plain_tag];
    zero = got_result[zero_tag];
    if ((plain.label != zero.label) || (plain.delta != zero.delta) || (plain.visits != zero.visits)
        || (plain.s1_cap_hit != zero.s1_cap_hit) || (plain.s2_cap_hit != zero.s2_cap_hit)
        || (plain.counter_beat_ml != zero.counter_beat_ml) || (plain.prunes != zero.prunes)
        || (plain.best_label != zero.best_label) || (zero.apri != '0) || !zero.iterative) begin
      $error("tb_engine: tags %0d and %0d, plain and with every L_A = 0, differ", plain_tag, zero_tag);
      errors++;
    end else begin
      hits["zero_priors_equal_plain"]++;
    end
  endtask

  // One iterative interference run
  task automatic send_intf_iterative(input run_kind_e kind, input scene_e scene, input prior_e prior);
    task_t t;
    while (pending[next_tag]) begin
      @(posedge clk);
    end
    t = make_intf(kind, scene, draw(1, NI_MAX), '0, next_tag);
    add_priors(t, prior);
    open_case[next_tag] = 1'b0;
    intf_case[next_tag] = 1'b1;
    kind_of[next_tag] = kind;
    scene_of[next_tag] = scene;
    prior_of[next_tag] = prior;
    next_tag++;
    send(t);
    task_t2[t.tag] = T2_W'(desired_budget(t));
    if (kind != RUN_KIND_EXTENDED) begin
      hits[$sformatf("iterative_%s", kind.name())]++;
    end else begin
      hits["iterative_RUN_KIND_EXTENDED"]++;
    end
  endtask

  task automatic send_shape(input shape_e shape, input mod_e mod);
    task_t t;
    while (pending[next_tag]) begin
      @(posedge clk);
    end
    t = make_shape(shape, mod, next_tag);
    open_case[next_tag] = 1'b0;
    intf_case[next_tag] = 1'b0;
    shape_of[next_tag] = shape;
    shaped[next_tag] = 1'b1;
    next_tag++;
    send(t);
  endtask

  // Directed tasks, sent back to back so that they fill the contexts
  task automatic send_event(input event_e kind, input int count);
    for (int n = 0; n < count; n++) begin
      task_t t;
      logic intf;
      string name;
      while (pending[next_tag]) begin
        @(posedge clk);
      end
      if (tb_engine_find(int'(kind), int'($urandom), t) == 0) begin
        $error("tb_engine: no task with event %s found", kind.name());
        errors++;
        return;
      end
      t.tag = next_tag;
      t.slot = 1'($urandom);
      if (stage1_phase) begin
        stage1_only(t);
      end
      if (tb_engine_event(t, int'(kind)) != 0) begin
        name = $sformatf("%s_%s", (kind >= EV_SKIP_BELOW) ? "s2" : "s1", kind.name());
        hits[name]++;
      end else begin
        $error("tb_engine: directed task %s misses its event", kind.name());
        errors++;
      end
      intf = t.ns != t.nt;
      open_case[next_tag] = 1'b0;
      intf_case[next_tag] = intf;
      kind_of[next_tag] = t.run == RUN_EXTENDED ? RUN_KIND_EXTENDED : RUN_KIND_DECIDED;
      scene_of[next_tag] = SCENE_RANDOM;
      next_tag++;
      send(t);
      if (intf) task_t2[t.tag] = T2_W'(desired_budget(t));
    end
  endtask

  // Events of the interference cases
  function automatic void count_intf_events(input task_t t, input result_t r);
    int nt;
    nt = int'(t.nt);
    hits[$sformatf("intf_ni%0d", int'(t.nt - t.ns))]++;
    if (t.drop != '0) hits["intf_drop"]++;
    if ((kind_of[t.tag] == RUN_KIND_DECIDED) && (t.s1_limit == 8'(t.nt))) hits["intf_s1_nt"]++;
    for (int l = int'(t.ns); l < nt; l++) begin
      if (!t.drop[l] && (top_of(t.alphabet[l]) != t.level_mod[l])) hits["intf_decided_lower"]++;
    end
    case (kind_of[t.tag])
      RUN_KIND_RESUME: begin
        hits["intf_resume"]++;
        if (r.s2_cap_hit) hits["intf_resume_s2_cap"]++;
      end
      RUN_KIND_RERUN: begin
        hits["intf_rerun"]++;
        if (int'(t.visits_start) + int'(t.nt) + 2 >= int'(t.cap)) hits["intf_rerun_near_cap"]++;
      end
      default: ;
    endcase
    if (scene_of[t.tag] == SCENE_STRONG) hits["intf_strong"]++;
    if (scene_of[t.tag] == SCENE_QAM256) hits["intf_qam256_qpsk"]++;
    if (r.visits == t.cap) hits["intf_visits_at_cap"]++;
  endfunction

  function automatic void count_park_events(input park_t p, input task_t t);
    hits[$sformatf("park_ni%0d", int'(t.nt - t.ns))]++;
    if (p.s1_cap_hit) hits["park_s1_cap_hit"]++;
    for (int l = int'(t.ns); l < int'(t.nt); l++) begin
      if (!t.drop[l]) begin
        hits[$sformatf("ext_cand_%h", t.alphabet[l])]++;
        if (p.vote[t.level_index[l]].modulation != t.level_mod[l]) begin
          hits["park_vote_lower"]++;
        end
      end
    end
    if (t.drop != '0) hits["park_drop"]++;
  endfunction

  // Events of iterative results
  function automatic void count_iterative_events(input result_t r, input task_t t);
    logic above;
    logic missing;
    logic clip_high;
    logic clip_low;
    above = 1'b0;
    missing = 1'b0;
    clip_high = 1'b0;
    clip_low = 1'b0;
    for (int l = 0; l < int'(r.ns); l++) begin
      hits[$sformatf("iter_mod%0d", int'(r.level_mod[l]))]++;
      for (int q = 0; q < int'(mod_bits(r.level_mod[l])); q++) begin
        above |= !r.missing[l][q] && ($signed(r.delta[l][q]) > $signed({2'b00, t.lmax}));
        missing |= r.missing[l][q];
        clip_high |= !r.missing[l][q] && ($signed(r.delta[l][q]) == (1 <<< APRI_DELTA_W) - 1);
        clip_low |= !r.missing[l][q] && ($signed(r.delta[l][q]) == 1 - (1 <<< APRI_DELTA_W));
      end
    end
    if (above) hits["iter_delta_above_lmax"]++;
    if (missing) hits["iter_missing"]++;
    if (clip_high) hits["iter_delta_clip_high"]++;
    if (clip_low) hits["iter_delta_clip_low"]++;
    if (r.s1_cap_hit) hits["iter_s1_cap_hit"]++;
    if (r.s2_cap_hit) hits["iter_s2_cap_hit"]++;
    if (r.counter_beat_ml) hits["iter_counter_beat_ml"]++;
    if (prior_of[t.tag] == PRIOR_AGAINST) hits["prior_against"]++;
    if (prior_of[t.tag] == PRIOR_EDGE) begin
      for (int l = 0; l < int'(t.ns); l++) begin
        if (t.apri[l][0].magnitude == APRI_METRIC_W'(127)) hits["prior_edge_scale_1"]++;
        if (t.apri[l][0].magnitude == APRI_METRIC_W'(127 * 255)) hits["prior_edge_scale_255"]++;
      end
    end
    // R6-1: the flip of b2 is kept and its counter path finishes
    if ((t.nt == 3'd1) && (t.level_mod[0] == MOD_64QAM) && (t.weight[0] == 16'd384)
        && (t.factor[0] == 16'd2064) && (t.apri[0][2].magnitude == APRI_METRIC_W'(6400))
        && !r.missing[0][2]) begin
      hits["review_r6_1"]++;
    end
  endfunction

  // Result checks
  // Events the cases must reach
  function automatic void count_events(input result_t r, input task_t t);
    logic touched;
    logic zero;
    touched = 1'b0;
    zero = 1'b0;
    hits[$sformatf("nt%0d", r.nt)]++;
    for (int l = 0; l < int'(r.nt); l++) begin
      hits[$sformatf("mod%0d", int'(r.level_mod[l]))]++;
      for (int q = 0; q < int'(mod_bits(r.level_mod[l])); q++) begin
        touched |= r.delta[l][q] != t.lmax;
        zero |= r.delta[l][q] == 0;
      end
    end
    if (r.s1_cap_hit) hits["s1_cap_hit"]++;
    if (t.iterative) begin
      hits["iterative"]++;
      count_iterative_events(r, t);
    end
    if (r.s2_cap_hit) hits["s2_cap_hit"]++;
    if (r.counter_beat_ml) hits["counter_beat_ml"]++;
    if (r.prunes != 0) hits["prunes"]++;
    if (touched) hits["delta_below_clip"]++;
    if (zero) hits["delta_zero"]++;
    if (t.t1 == 8'(t.nt)) hits["t1_equals_nt"]++;
    if (r.visits == t.cap) hits["visits_at_cap"]++;
    if (shaped[t.tag]) begin
      case (shape_of[t.tag])
        // The model's path took the outer point on the axis between 1 and 3
        SHAPE_INNER_OUTER: begin
          if (r.label[0][t.tag[0]?3 : 2]) hits["ml_outer_point"]++;
        end
        SHAPE_OUTSIDE: hits[$sformatf("outside_mod%0d", int'(t.level_mod[0]))]++;
        SHAPE_ILL: hits[$sformatf("ill_mod%0d", int'(t.level_mod[0]))]++;
        SHAPE_EXHAUST: begin
          if (!r.s1_cap_hit)
            hits[$sformatf("exhausted_mod%0d_nt%0d", int'(t.level_mod[0]), r.nt)]++;
        end
        default: ;
      endcase
    end
  endfunction

  task automatic compare(input result_t got);
    result_t want;
    logic [7:0] tag;
    int errors_before;
    tag = got.tag;
    if (!pending[tag]) begin
      $error("tb_engine: result for tag %0d that is not pending", tag);
      errors++;
      return;
    end
    want = expected[tag];
    got_result[tag] = got;
    errors_before = errors;
    if (parks[tag]) begin
      $error("tb_engine: result for tag %0d, whose extended run must park", tag);
      errors++;
    end
    if (intf_case[tag]) begin
      count_intf_events(sent[tag], want);
      if (sent[tag].iterative) begin
        count_iterative_events(want, sent[tag]);
      end
    end else begin
      count_events(want, sent[tag]);
    end
    pending[tag] = 1'b0;
    pending_count--;
    checked_count++;
    if (got.slot != want.slot || got.nt != want.nt || got.level_mod != want.level_mod
        || got.ns != want.ns) begin
      $error("tb_engine: tag %0d slot/nt/mod mismatch", tag);
      errors++;
    end
    if (got.label != want.label) begin
      $error("tb_engine: tag %0d label got %h want %h", tag, got.label, want.label);
      errors++;
    end
    // With priors best_label is that of the lowest-metric path of both stages, and every L_D
    // must also have the sign of its bit
    if (got.best_label != want.best_label) begin
      $error("tb_engine: tag %0d best_label got %h want %h", tag, got.best_label, want.best_label);
      errors++;
    end
    if (has_priors(sent[tag])) begin
      if (got.best_label != got.label) begin
        hits["best_label_below_d"]++;
      end
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int q = 0; q < BITS_MAX; q++) begin
          logic in_use;
          logic flips;
          in_use = (l < int'(want.ns)) && (q < int'(mod_bits(want.level_mod[l])));
          flips = got.best_label[l][q] != want.label[l][q];
          if (!in_use ? got.best_label[l][q]
              : (want.missing[l][q] ? flips
                 : (($signed(want.delta[l][q]) < 0) ? !flips : (($signed(want.delta[l][q]) > 0) && flips))))
          begin
            $error("tb_engine: tag %0d best_label[%0d][%0d] = %b disagrees with L_D %0d", tag, l, q,
                   got.best_label[l][q], $signed(want.delta[l][q]));
            errors++;
          end
        end
      end
    end
    if ((got.iterative != want.iterative) || (got.apri != want.apri)) begin
      $error("tb_engine: tag %0d iterative/apri got %b %h want %b %h", tag, got.iterative, got.apri,
             want.iterative, want.apri);
      errors++;
    end
    if (got.missing != want.missing) begin
      $error("tb_engine: tag %0d missing got %h want %h", tag, got.missing, want.missing);
      errors++;
    end
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        if (got.delta[l][q] != want.delta[l][q]) begin
          $error("tb_engine: tag %0d delta[%0d][%0d] got %0d want %0d", tag, l, q,
                 $signed(got.delta[l][q]), $signed(want.delta[l][q]));
          errors++;
        end
      end
    end
    if (got.visits != want.visits) begin
      $error("tb_engine: tag %0d visits got %0d want %0d", tag, got.visits, want.visits);
      errors++;
    end
    if (got.s1_cap_hit != want.s1_cap_hit || got.s2_cap_hit != want.s2_cap_hit) begin
      $error("tb_engine: tag %0d cap flags got %b%b want %b%b", tag, got.s1_cap_hit,
             got.s2_cap_hit, want.s1_cap_hit, want.s2_cap_hit);
      errors++;
    end
    if (got.counter_beat_ml != want.counter_beat_ml) begin
      $error("tb_engine: tag %0d counter_beat_ml got %b want %b", tag, got.counter_beat_ml,
             want.counter_beat_ml);
      errors++;
    end
    if (got.prunes != want.prunes) begin
      $error("tb_engine: tag %0d prunes got %0d want %0d", tag, got.prunes, want.prunes);
      errors++;
    end
    if (got.visits > sent[tag].cap) begin
      $error("tb_engine: tag %0d used %0d visits over its cap %0d", tag, got.visits, sent[tag].cap);
      errors++;
    end
    if (errors != errors_before) begin
      $display("tb_engine: tag %0d task %h", tag, sent[tag]);
      if (intf_case[tag]) begin
        $display("tb_engine: tag %0d is %s in %s, nt %0d ns %0d drop %b alphabet %h u %0d cap %0d",
                 tag, kind_of[tag].name(), scene_of[tag].name(), sent[tag].nt, sent[tag].ns,
                 sent[tag].drop, sent[tag].alphabet, sent[tag].visits_start, sent[tag].cap);
      end
    end
    if (errors > 20) begin
      $fatal(1, "tb_engine: too many errors");
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !jp_flush && eng_llr_valid && llr_eng_ready) begin
      compare(eng_llr_result);
    end
  end

  // Park records of extended runs
  task automatic compare_park(input park_t got);
    park_t want;
    logic [7:0] tag;
    tag = got.tag;
    if (!pending[tag] || !parks[tag]) begin
      $error("tb_engine: park record for tag %0d that is not a pending extended run", tag);
      errors++;
      return;
    end
    want = expected_park[tag];
    pending[tag] = 1'b0;
    pending_count--;
    checked_count++;
    count_park_events(want, sent[tag]);
    if (got != want) begin
      $error("tb_engine: tag %0d park got %h want %h", tag, got, want);
      $display("tb_engine: tag %0d task %h", tag, sent[tag]);
      errors++;
    end
    if (got.visits > sent[tag].cap) begin
      $error("tb_engine: tag %0d parked with %0d visits over its cap %0d", tag, got.visits,
             sent[tag].cap);
      errors++;
    end
    if (errors > 20) begin
      $fatal(1, "tb_engine: too many errors");
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !jp_flush && eng_cls_park_valid && cls_eng_park_ready) begin
      compare_park(eng_cls_park);
    end
  end

  always @(posedge clk) begin
    llr_eng_ready <= ($urandom % 100) < ready_percent;
    cls_eng_park_ready <= ($urandom % 100) < ready_percent;
  end

  // Throughput probes
  int issue_cycles;
  int busy_cycles;
  int worst_overhead;
  int slots[4];
  int prep_passes[4];
  int wait_passes[4];
  int s1_visits[4];
  int wait_total;
  int wait_worst;
  int iterative_re;
  int iterative_slots;
  int iterative_visits;
  int prep_run[4];
  int worst_prep_run;
  int worst_by_kind[5];
  int checked_by_kind[5];
  int s2_visits[4];
  int counted_re;
  int open_checked;
  logic full_load_seen;

  always @(posedge clk) begin
    if (rst_n && !jp_flush) begin
      automatic dsd_engine_pkg::ctx_t c = u_dut.issue_ctx;
      automatic int id = int'(u_dut.id_q[0]);
      if (!eng_idle) begin
        busy_cycles++;
      end
      if (u_dut.slot_valid_q && (u_dut.state_q[0] != dsd_engine_pkg::CTX_IDLE)
          && (u_dut.state_q[1] != dsd_engine_pkg::CTX_IDLE)
          && (u_dut.state_q[2] != dsd_engine_pkg::CTX_IDLE)
          && (u_dut.state_q[3] != dsd_engine_pkg::CTX_IDLE)) begin
        full_load_seen = 1'b1;
      end
      if ((u_dut.u_metric.acc_re_p1 != 24'(u_dut.u_metric.centre_p1.re))
          && (u_dut.state_q[1] != dsd_engine_pkg::CTX_IDLE) && u_dut.side_q[1].entry) begin
        hits["centre_clamped"]++;
      end
      if (u_dut.issue_side.issue) begin
        issue_cycles++;
      end
      // A counter path continues from its a-priori point, and a branch gets a threshold
      // above d + Lmax
      if (u_dut.alternative_taken && u_dut.side_q[1].issue
          && (u_dut.state_q[1] == dsd_engine_pkg::CTX_COUNTER)) begin
        hits["alternative_taken"]++;
      end
      if (((u_dut.side_q[3].action == dsd_engine_pkg::ACT_PICK)
           || (u_dut.side_q[3].action == dsd_engine_pkg::ACT_FRESH))
          && ((u_dut.state_q[3] == dsd_engine_pkg::CTX_COUNTER)
              || (u_dut.state_q[3] == dsd_engine_pkg::CTX_RANK))) begin
        automatic longint plain_thr = longint'(u_dut.stage_ctx[3].radius)
            + longint'(u_dut.stage_ctx[3].re.lmax);
        if (plain_thr > longint'(METRIC_MAX)) plain_thr = longint'(METRIC_MAX);
        if (longint'(u_dut.s2_pick_ctx.thr) > plain_thr) begin
          hits["branch_reach"]++;
        end
      end
      // Return bound of every RE, results and park records alike: its own visits, two
      // slots, two ranking passes per skipped level and the preparation passes of its
      // extended or mapped levels, which are bounded per entry below
      if (u_dut.out_load || u_dut.park_load) begin
        automatic dsd_engine_pkg::ctx_t d = u_dut.stage_ctx[0];
        automatic int own = int'(d.visits) - int'(d.re.visits_start);
        automatic int overhead = slots[id] - own - prep_passes[id] - wait_passes[id];
        automatic logic [7:0] tag = d.re.tag;
        automatic int skipped = 0;
        for (int i = 0; i < int'(d.re.nt); i++) begin
          skipped += int'(d.re.b[i] == '0);
        end
        // A skipped level costs up to two ranking passes
        overhead -= 2 * skipped;
        if (overhead > worst_overhead) begin
          worst_overhead = overhead;
        end
        begin
          automatic int kind = intf_case[tag] ? 1 + int'(kind_of[tag]) : 0;
          if (overhead > worst_by_kind[kind]) begin
            worst_by_kind[kind] = overhead;
          end
          checked_by_kind[kind]++;
        end
        // A withdrawn guess follows a stage-1 visit
        if (wait_passes[id] > s1_visits[id]) begin
          $error("tb_engine: tag %0d withdrew %0d guesses after %0d stage-1 visits",
                 tag, wait_passes[id], s1_visits[id]);
          errors++;
        end
        if (d.re.iterative) begin
          iterative_re++;
          iterative_slots += slots[id];
          iterative_visits += own;
          wait_total += wait_passes[id];
          if (wait_passes[id] > wait_worst) begin
            wait_worst = wait_passes[id];
          end
        end
        if (slots[id] - prep_passes[id] - wait_passes[id]
            > int'(d.re.cap) - int'(d.re.visits_start) + 2 + 2 * skipped)
        begin
          $error("tb_engine: tag %0d (%s) took %0d issue slots, %0d of them preparation, at cap %0d from %0d",
                 tag, d.re.run.name(), slots[id], prep_passes[id], d.re.cap, d.re.visits_start);
          errors++;
        end
        if ((d.re.run == RUN_RESUME) && (prep_passes[id] != 0)) begin
          $error("tb_engine: resume tag %0d took %0d preparation passes", tag, prep_passes[id]);
          errors++;
        end
        if (s2_visits[id] > int'(task_t2[tag])) begin
          $error("tb_engine: tag %0d stage 2 used %0d visits over T2 %0d", tag, s2_visits[id],
                 task_t2[tag]);
          errors++;
        end
        // Nothing pruned and no cap: every counter level got min(b_i, Q) paths
        if (open_case[tag] && !d.s2_cap_hit && (d.prunes == 0)) begin
          automatic int want = 0;
          for (int i = 1; i <= int'(d.re.nt); i++) begin
            automatic int k = int'(d.re.nt) - i;
            automatic int q = int'(mod_bits(d.re.level_mod[k]));
            automatic int b = int'(d.re.b[i-1]);
            want += ((b < q) ? b : q) * (int'(d.re.nt) + 1 - i);
          end
          open_checked++;
          if (s2_visits[id] != want) begin
            $error("tb_engine: tag %0d stage 2 made %0d visits, open search wants %0d", tag,
                   s2_visits[id], want);
            errors++;
          end
        end
        counted_re++;
      end
      if (c.state == dsd_engine_pkg::CTX_ENTRY) begin
        slots[id] = 1;
        prep_passes[id] = 0;
        wait_passes[id] = 0;
        s1_visits[id] = 0;
        s2_visits[id] = 0;
      end else if (c.state != dsd_engine_pkg::CTX_IDLE && c.state != dsd_engine_pkg::CTX_DONE) begin
        slots[id]++;
        if (c.state == dsd_engine_pkg::CTX_COUNTER) begin
          s2_visits[id]++;
        end
        if (c.state == dsd_engine_pkg::CTX_SEARCH) begin
          s1_visits[id]++;
        end
      end
      // A withdrawn guess is an issue slot without a visit, counted in its decision stage
      if (u_dut.s1_decide_side.withdrawn) begin
        automatic int decided = int'(u_dut.stage_ctx[2].id);
        wait_passes[decided]++;
        s1_visits[decided]--;
        hits["guess_withdrawn"]++;
      end

      // Preparation passes of one entry: one per modulation of the level's alphabet and
      // one to select the first child
      if (c.state == dsd_engine_pkg::CTX_PREP) begin
        automatic int size = $countones(c.re.alphabet[c.prep_level]);
        prep_passes[id]++;
        prep_run[id]++;
        if (prep_run[id] > worst_prep_run) begin
          worst_prep_run = prep_run[id];
        end
        if (prep_run[id] > size + 1) begin
          $error("tb_engine: tag %0d took %0d preparation passes at a level of %0d modulations",
                 c.re.tag, prep_run[id], size);
          errors++;
        end
      end else begin
        prep_run[id] = 0;
      end
    end
  end

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while (pending_count != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (pending_count != 0) begin
      $error("tb_engine: %0d results missing after %0d cycles", pending_count, limit);
      errors++;
    end
  endtask

  // Flush in the middle of traffic
  task automatic flush_test();
    send_many(draw(1, 6), MIX_RANDOM, 1'b0);
    repeat (draw(0, 100)) @(posedge clk);
    @(negedge clk);
    jp_flush = 1'b1;
    @(negedge clk);
    repeat (3) begin
      @(negedge clk);
      if (eng_disp_ready || eng_llr_valid) begin
        $error("tb_engine: ready or valid during flush");
        errors++;
      end
    end
    if (!eng_idle) begin
      $error("tb_engine: not idle three cycles into a flush");
      errors++;
    end
    jp_flush = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      if (pending[t]) begin
        pending[t] = 1'b0;
        pending_count--;
      end
    end
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!dsd_model_layout_ok()) begin
      $fatal(1, "tb_engine: model record layout differs from dsd_pkg");
    end
    errors = 0;
    cycle = 0;
    next_tag = 0;
    pending_count = 0;
    sent_count = 0;
    checked_count = 0;
    issue_cycles = 0;
    busy_cycles = 0;
    worst_overhead = 0;
    counted_re = 0;
    wait_total = 0;
    wait_worst = 0;
    iterative_re = 0;
    iterative_slots = 0;
    iterative_visits = 0;
    open_checked = 0;
    full_load_seen = 1'b0;
    stage1_phase = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      pending[t]   = 1'b0;
      open_case[t] = 1'b0;
      shaped[t]    = 1'b0;
      parks[t]     = 1'b0;
      intf_case[t] = 1'b0;
    end
    jp_flush = 1'b0;
    disp_eng_valid = 1'b0;
    disp_eng_task = '0;
    ready_percent = 100;
    gap_percent = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (eng_disp_ready) begin
      $error("tb_engine: ready high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Directed mixes, one task at a time
    for (int m = 0; m <= int'(MIX_ZERO_B); m++) begin
      for (int n = 0; n < 40; n++) begin
        send_many(1, mix_e'(m), 1'b1);
        drain(4000);
      end
    end
    $display("tb_engine: directed mixes done, %0d checked", checked_count);

    // Level shapes of the ML metric at every modulation
    for (int n = 0; n < 60; n++) begin
      send_shape(SHAPE_INNER_OUTER, MOD_16QAM);
      drain(4000);
    end
    for (int m = 0; m < 4; m++) begin
      for (int n = 0; n < 30; n++) begin
        send_shape(SHAPE_OUTSIDE, mod_e'(m));
        drain(4000);
        send_shape(SHAPE_ILL, mod_e'(m));
        drain(4000);
        send_shape(SHAPE_EXHAUST, mod_e'(m));
        drain(4000);
      end
    end
    for (int t = 0; t < TAGS; t++) begin
      shaped[t] = 1'b0;
    end
    $display("tb_engine: level shapes done, %0d checked", checked_count);

    // Stage-1 look-ahead events, four of a kind to fill every context, then four of the next.
    // Each pair puts the second kind right behind the first in the same context.
    for (int n = 0; n < 6; n++) begin
      send_event(EV_CLIMB_TWO, 4);
      send_event(EV_CLIMB_THREE, 4);
      send_event(EV_STALE_SIBLING, 4);
      send_event(EV_OTHER_ROW, 4);
      send_event(EV_OTHER_ENUMERATOR, 4);
      send_event(EV_QPSK_ALL_PASS, 4);
      send_event(EV_T1_EQUALS_NT, 4);
      send_event(EV_SINGLE_LEVEL, 4);
      send_event(EV_FOUR_LEVELS, 4);
      send_event(EV_TWO_LEVELS, 4);
      send_event(EV_LIMIT_ON_CLIMB, 4);
      send_event(EV_TIE_REGION, 4);
      // A dropped interferer level behind an RE that left that level's sibling valid
      send_event(EV_VALID_AT_LEVEL2, 4);
      send_event(EV_DROPPED_CLIMB, 4);
      drain(20000);
    end
    $display("tb_engine: stage-1 look-ahead cases done, %0d checked", checked_count);

    // Counter levels above a level with b = 0, which stage 2 must pass over
    for (int n = 0; n < 6; n++) begin
      send_event(EV_SKIP_BELOW, 4);
      drain(20000);
    end
    $display("tb_engine: counter levels above a skipped level done, %0d checked", checked_count);

    // Back-to-back with stalls
    ready_percent = 60;
    gap_percent   = 10;
    send_many(1500, MIX_RANDOM, 1'b0);
    drain(20000);
    $display("tb_engine: stalled traffic done, %0d checked", checked_count);

    // Flushes
    for (int f = 0; f < 5; f++) begin
      flush_test();
      send_many(20, MIX_RANDOM, 1'b0);
      drain(20000);
    end
    $display("tb_engine: flush rounds done, %0d checked", checked_count);

    // Interference: extended runs over every candidate union, with one and two interferers
    ready_percent = 100;
    gap_percent   = 0;
    for (int mask = 3; mask < 16; mask++) begin
      if ($countones(mask) < 2) continue;
      for (int ni = 1; ni <= NI_MAX; ni++) begin
        for (int n = 0; n < 8; n++) begin
          send_intf(RUN_KIND_EXTENDED, SCENE_RANDOM, ni, CAND_W'(mask));
          drain(8000);
        end
      end
    end
    $display("tb_engine: candidate unions done, %0d checked", checked_count);

    // Every run in every scene, one task at a time
    for (int n = 0; n < 40; n++) begin
      for (int k = 0; k <= int'(RUN_KIND_RESUME); k++) begin
        for (int sc = 0; sc <= int'(SCENE_NEAR_CAP); sc++) begin
          if ((sc == int'(SCENE_NEAR_CAP)) && (k < int'(RUN_KIND_RERUN))) continue;
          send_intf(run_kind_e'(k), scene_e'(sc), draw(1, NI_MAX), '0);
          drain(8000);
        end
      end
    end
    $display("tb_engine: interference runs done, %0d checked", checked_count);

    // Interference and plain tasks back to back with stalls
    ready_percent = 60;
    gap_percent   = 5;
    for (int n = 0; n < 800; n++) begin
      if ($urandom % 3 == 0) begin
        send_many(1, MIX_RANDOM, 1'b0);
      end else begin
        send_intf(run_kind_e'($urandom % 4), scene_e'($urandom % 5), draw(1, NI_MAX), '0);
      end
    end
    drain(40000);
    $display("tb_engine: mixed traffic done, %0d checked", checked_count);

    // Iterative tasks with stage 1 alone, every mix and every kind of prior
    stage1_phase = 1'b1;
    ready_percent = 100;
    gap_percent = 0;
    for (int m = 0; m <= int'(MIX_ZERO_B); m++) begin
      for (int n = 0; n < 30; n++) begin
        send_iterative(mix_e'(m), prior_e'(n % 5), 1'b1);
        drain(4000);
      end
    end
    for (int n = 0; n < 6; n++) begin
      send_event(EV_OWN_FAIL, 4);
      send_event(EV_OWN_LEAF, 4);
      drain(20000);
    end
    stage1_phase = 1'b0;
    $display("tb_engine: iterative stage-1 cases done, %0d checked", checked_count);

    // Iterative tasks with both stages, every mix and every kind of prior
    for (int m = 0; m <= int'(MIX_ZERO_B); m++) begin
      for (int n = 0; n < 40; n++) begin
        send_iterative(mix_e'(m), prior_e'(n % 5), 1'b0);
        drain(4000);
      end
    end
    for (int n = 0; n < 4; n++) begin
      send_review(1);
      send_review(2);
      send_review(3);
      drain(4000);
    end
    for (int n = 0; n < 6; n++) begin
      send_event(EV_OWN_FAIL, 4);
      send_event(EV_OWN_LEAF, 4);
      send_event(EV_APRI_EXTENSION, 4);
      send_event(EV_START_AT_NT, 4);
      send_event(EV_START_CAPPED, 4);
      send_event(EV_START_RETRACE, 4);
      send_event(EV_NU_BELOW_D, 4);
      drain(20000);
    end
    for (int n = 0; n < 80; n++) begin
      send_zero_pair(draw_mix());
    end
    $display("tb_engine: iterative cases done, %0d checked", checked_count);

    // Iterative interference runs, every run in every scene
    for (int n = 0; n < 20; n++) begin
      for (int k = 0; k <= int'(RUN_KIND_RESUME); k++) begin
        for (int sc = 0; sc <= int'(SCENE_NEAR_CAP); sc++) begin
          if ((sc == int'(SCENE_NEAR_CAP)) && (k < int'(RUN_KIND_RERUN))) continue;
          send_intf_iterative(run_kind_e'(k), scene_e'(sc), prior_e'($urandom % 4));
          drain(8000);
        end
      end
    end
    $display("tb_engine: iterative interference runs done, %0d checked", checked_count);

    // Plain, iterative and interference tasks back to back with stalls
    ready_percent = 60;
    gap_percent   = 5;
    for (int n = 0; n < 900; n++) begin
      case ($urandom % 4)
        0: send_many(1, MIX_RANDOM, 1'b0);
        1: send_iterative(draw_mix(), prior_e'($urandom % 5), 1'b0);
        2: send_intf_iterative(run_kind_e'($urandom % 4), scene_e'($urandom % 5), prior_e'($urandom % 4));
        default: send_intf(run_kind_e'($urandom % 4), scene_e'($urandom % 5), draw(1, NI_MAX), '0);
      endcase
    end
    drain(40000);
    ready_percent = 100;
    gap_percent   = 0;
    $display("tb_engine: mixed iterative traffic done, %0d checked", checked_count);

    // Loaded runs for the throughput figure
    ready_percent = 100;
    gap_percent   = 0;
    issue_cycles  = 0;
    busy_cycles   = 0;
    send_many(LOAD_TASKS, MIX_RANDOM, 1'b0);
    drain(20000);
    $display("tb_engine: loaded random run, %0d visits in %0d busy cycles (%0.3f per cycle)",
             issue_cycles, busy_cycles, real'(issue_cycles) / real'(busy_cycles));
    issue_cycles = 0;
    busy_cycles  = 0;
    send_many(LOAD_TASKS / 3, MIX_SLOT, 1'b1);
    drain(20000);
    $display("tb_engine: loaded run at cap 60, %0d visits in %0d busy cycles (%0.3f per cycle)",
             issue_cycles, busy_cycles, real'(issue_cycles) / real'(busy_cycles));
    $display("tb_engine: worst issue slots over visits per RE: %0d (%0d REs)", worst_overhead,
             counted_re);
    for (int k = 0; k < 5; k++) begin
      automatic run_kind_e run = run_kind_e'((k == 0) ? 0 : k - 1);
      automatic string name = (k == 0) ? "plain" : run.name();
      $display("tb_engine: %s REs: %0d, worst slots over visits and preparation %0d", name,
               checked_by_kind[k], worst_by_kind[k]);
    end
    $display("tb_engine: worst preparation passes of one entry: %0d", worst_prep_run);
    $display("tb_engine: iterative REs: %0d, %0d issue slots for %0d visits, %0d withdrawn guesses (worst %0d in one RE)",
             iterative_re, iterative_slots, iterative_visits, wait_total, wait_worst);
    $display("tb_engine: open stage-2 cases checked for full paths: %0d", open_checked);

    // Branch thresholds that saturate. These run after the figures above so that they
    // leave them as they were.
    for (int n = 0; n < 4; n++) begin
      send_event(EV_THR_SATURATED, 4);
      send_event(EV_REACH_SATURATED, 4);
      drain(20000);
    end
    $display("tb_engine: saturated branch thresholds done, %0d checked", checked_count);

    foreach (hits[name]) begin
      $display("tb_engine: event %s reached %0d times", name, hits[name]);
    end
    begin
      automatic
      string
      needed[$] = '{
          "nt1",
          "nt2",
          "nt3",
          "nt4",
          "mod0",
          "mod1",
          "mod2",
          "mod3",
          "s1_cap_hit",
          "s2_cap_hit",
          "counter_beat_ml",
          "prunes",
          "delta_below_clip",
          "delta_zero",
          "t1_equals_nt",
          "visits_at_cap",
          "centre_clamped",
          "ml_outer_point",
          "outside_mod0",
          "outside_mod1",
          "outside_mod2",
          "outside_mod3",
          "ill_mod0",
          "ill_mod1",
          "ill_mod2",
          "ill_mod3",
          "exhausted_mod0_nt1",
          "exhausted_mod0_nt2",
          "exhausted_mod1_nt1",
          "exhausted_mod1_nt2",
          "exhausted_mod2_nt1",
          "exhausted_mod2_nt2",
          "exhausted_mod3_nt1",
          "exhausted_mod3_nt2",
          "intf_ni1",
          "intf_ni2",
          "park_ni1",
          "park_ni2",
          "ext_cand_3",
          "ext_cand_5",
          "ext_cand_6",
          "ext_cand_7",
          "ext_cand_9",
          "ext_cand_a",
          "ext_cand_b",
          "ext_cand_c",
          "ext_cand_d",
          "ext_cand_e",
          "ext_cand_f",
          "park_vote_lower",
          "park_s1_cap_hit",
          "park_drop",
          "intf_drop",
          "intf_s1_nt",
          "intf_decided_lower",
          "intf_resume",
          "intf_resume_s2_cap",
          "intf_rerun",
          "intf_rerun_near_cap",
          "intf_strong",
          "intf_qam256_qpsk",
          "intf_visits_at_cap",
          "s1_EV_CLIMB_TWO",
          "s1_EV_CLIMB_THREE",
          "s1_EV_STALE_SIBLING",
          "s1_EV_OTHER_ROW",
          "s1_EV_OTHER_ENUMERATOR",
          "s1_EV_QPSK_ALL_PASS",
          "s1_EV_T1_EQUALS_NT",
          "s1_EV_SINGLE_LEVEL",
          "s1_EV_TWO_LEVELS",
          "s1_EV_FOUR_LEVELS",
          "s1_EV_LIMIT_ON_CLIMB",
          "s1_EV_VALID_AT_LEVEL2",
          "s1_EV_DROPPED_CLIMB",
          "s1_EV_TIE_REGION",
          "s1_EV_OWN_FAIL",
          "s1_EV_OWN_LEAF",
          "iterative",
          "guess_withdrawn",
          "s1_EV_APRI_EXTENSION",
          "review_r6_1",
          "review_r6_2",
          "review_r7_4",
          "best_label_below_d",
          "s1_EV_START_AT_NT",
          "s1_EV_START_CAPPED",
          "s1_EV_START_RETRACE",
          "s1_EV_NU_BELOW_D",
          "zero_priors_equal_plain",
          "prior_against",
          "prior_edge_scale_1",
          "prior_edge_scale_255",
          "iter_mod0",
          "iter_mod1",
          "iter_mod2",
          "iter_mod3",
          "iter_delta_above_lmax",
          "iter_delta_clip_high",
          "iter_delta_clip_low",
          "iter_missing",
          "iter_s1_cap_hit",
          "iter_s2_cap_hit",
          "iter_counter_beat_ml",
          "alternative_taken",
          "branch_reach",
          "iterative_RUN_KIND_EXTENDED",
          "iterative_RUN_KIND_DECIDED",
          "iterative_RUN_KIND_RERUN",
          "iterative_RUN_KIND_RESUME",
          "s2_EV_SKIP_BELOW",
          "s2_EV_THR_SATURATED",
          "s2_EV_REACH_SATURATED"
      };
      foreach (needed[n]) begin
        if (!hits.exists(needed[n])) begin
          $error("tb_engine: event %s never reached", needed[n]);
          errors++;
        end
      end
    end
    // Cover points of the engine's checker
    begin
      automatic string points[$] = '{
          "s1_climb_levels",
          "s1_stale_sibling",
          "apri_own_kept",
          "apri_own_withdrawn",
          "apri_above_kept",
          "apri_above_withdrawn",
          "apri_own_leaf",
          "apri_start_leaf",
          "apri_start_point_taken",
          "apri_point_taken",
          "apri_same_bit_below"
      };
      foreach (points[n]) begin
        $display("tb_engine: checker cover point %s hit %0d times", points[n],
                 dsd_cover_pkg::count(points[n]));
        if (dsd_cover_pkg::count(points[n]) == 0) begin
          $error("tb_engine: checker cover point %s never hit", points[n]);
          errors++;
        end
      end
    end
    if (!full_load_seen) begin
      $error("tb_engine: four busy contexts with a full next-RE slot never seen");
      errors++;
    end
    if (worst_overhead > 2) begin
      $error("tb_engine: an RE needed %0d issue slots beyond its visits", worst_overhead);
      errors++;
    end
    if (errors == 0 && checked_count > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_engine: %0d errors, %0d results checked", errors, checked_count);
    end
    $finish;
  end

endmodule
