// QR unit test: directed and random channel groups against the reference model
module tb_qr;
  import dsd_pkg::*;
  import dsd_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int RANDOM_GROUPS = 1500;
  localparam int INTERVAL = 16;
  localparam string NR_COVER_POINTS[2] = '{"zero_column_nr8", "nr_change"};

  typedef enum int {
    CH_RAYLEIGH,
    CH_CORRELATED,
    CH_RANK_DEFICIENT,
    CH_ZERO_COLUMN,
    CH_TINY_HUGE,
    CH_INTERFERENCE,
    CH_SIGMA_ZERO,
    CH_SATURATED,
    CH_EXTREME,
    CH_RANDOM_BITS,
    CH_TINY_SIGMA,
    CH_NEAR_LIMIT,
    CH_KINDS,
    // Interference jobs only, outside the random draw
    CH_INTERFERER_ZERO,
    CH_INTERFERER_TINY,
    CH_INTERFERERS_GONE,
    CH_DESIRED_ZERO,
    CH_INTERFERER_COPY,
    // Directed only
    CH_ZERO_CHANNEL
  } channel_e;

  // Candidate sets of two to four modulations
  localparam int NUM_CAND_SETS = 11;
  localparam logic [3:0] CAND_SETS[NUM_CAND_SETS] = '{
      4'b0011,
      4'b0101,
      4'b0110,
      4'b1001,
      4'b1010,
      4'b1100,
      4'b0111,
      4'b1011,
      4'b1101,
      4'b1110,
      4'b1111
  };

  logic clk;
  logic rst_n;
  int seed;
  int errors;
  longint cycle;

  job_cfg_t [NUM_SLOTS-1:0] jp_cfg;
  logic jp_flush;
  logic [ILL_COND_W-1:0] ill_cond;
  logic inbuf_qr_valid;
  logic qr_inbuf_ready;
  group_t inbuf_qr_group;
  logic qr_rot_valid;
  logic rot_qr_ready;
  qr_out_t qr_rot_group;
  logic [1:0] qr_health_dropped_levels;
  logic qr_idle;

  dsd_qr dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .jp_cfg                  (jp_cfg),
      .jp_flush                (jp_flush),
      .regs_qr_ill_cond        (ill_cond),
      .inbuf_qr_valid          (inbuf_qr_valid),
      .qr_inbuf_ready          (qr_inbuf_ready),
      .inbuf_qr_group          (inbuf_qr_group),
      .qr_rot_valid            (qr_rot_valid),
      .rot_qr_ready            (rot_qr_ready),
      .qr_rot_group            (qr_rot_group),
      .qr_health_dropped_levels(qr_health_dropped_levels),
      .qr_idle                 (qr_idle)
  );

  // Scoreboard
  qr_out_t expected[$];
  longint accept_cycle[$];
  group_t accepted_group[$];
  channel_e sent_kind[$];
  int sent_column[$];
  int sent_other[$];
  int zero_column_checked;
  int tiny_huge_checked;
  int near_limit_hit[4];
  int factor_saturated;
  int tiny_sigma_checked;
  int interferer_zero_checked;
  int interferer_tiny_checked;
  int interferers_gone_checked;
  int desired_zero_checked;
  int interferer_copy_dropped;
  int zero_channel_checked;
  int zero_channel_shift_limit;
  int interference_groups;
  int dropped_levels;
  int compared_nr8;
  int erased_ill_nr8;
  int erased_numeric_nr8;
  int extreme_nr8;
  int zero_column_nr8_checked;
  int zero_channel_nr8_checked;
  int nr_changes;
  int nr_changes_back_to_back;
  int stray_row_groups;
  int random_start;
  bit stray_rows;
  logic last_accept_nr8;
  job_cfg_t accepted_cfg[$];
  logic [ILL_COND_W-1:0] accepted_ill[$];
  int in_flight[NUM_SLOTS];
  int accepted;
  int compared;
  int erased_ill;
  int erased_numeric;
  int ready_percent;
  longint last_accept;
  int min_interval;
  int max_latency;
  int min_latency;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_qr: watchdog expired");
    end
  end

  // Gaussian-like draw with standard deviation near scale
  function automatic int gauss(input int scale);
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += int'($urandom_range(0, 2048)) - 1024;
    return int'((longint'(sum) * scale) / 1182);
  endfunction

  function automatic logic signed [15:0] clip16(input int x);
    if (x > 32767) return 16'sd32767;
    if (x < -32768) return -16'sd32768;
    return 16'(x);
  endfunction

  function automatic cplx16_t random_entry(input int scale);
    cplx16_t entry;
    entry.re = clip16(gauss(scale));
    entry.im = clip16(gauss(scale));
    return entry;
  endfunction

  function automatic group_t make_group(input channel_e kind, input logic [SLOT_W-1:0] slot,
                                        input int index, output int column, output int other);
    group_t group;
    int scale;
    int rows;
    scale = 1 << $urandom_range(4, 13);
    column = $urandom_range(0, MAX_LAYERS - 1);
    other = (column + 1 + $urandom_range(0, MAX_LAYERS - 2)) % MAX_LAYERS;
    group = '0;
    group.slot = slot;
    group.symbol = 4'(index / 3);
    group.prb = 9'(index);
    group.sub = 2'(index % 3);
    group.last = ($urandom_range(0, 15) == 0);
    group.nr8 = jp_cfg[slot].nr8;
    rows = group.nr8 ? MAX_RX : RX_PER_BEAT;
    for (int r = 0; r < rows; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) group.h[r][l] = random_entry(scale);
    end
    // Noise a few dB to 40 dB below the channel
    group.sigma2 = 32'((longint'(scale) * scale) >> $urandom_range(0, 13)) +
        32'($urandom_range(1, 3));

    case (kind)
      CH_CORRELATED: begin
        for (int r = 0; r < rows; r++) begin
          group.h[r][other].re = clip16(int'(group.h[r][column].re) + gauss(scale / 16));
          group.h[r][other].im = clip16(int'(group.h[r][column].im) + gauss(scale / 16));
        end
      end
      CH_RANK_DEFICIENT: begin
        for (int r = 0; r < rows; r++) group.h[r][other] = group.h[r][column];
      end
      CH_ZERO_COLUMN: begin
        for (int r = 0; r < rows; r++) group.h[r][column] = '0;
        case ($urandom_range(
            0, 2
        ))
          0: group.sigma2 = 32'($urandom_range(1, 4));
          1: group.sigma2 = 32'((longint'(scale) * scale) >> 6) + 1;
          default: group.sigma2 = 32'($urandom_range(32'h0100_0000, 32'hFFFF_FFFF));
        endcase
      end
      CH_TINY_HUGE: begin
        for (int r = 0; r < rows; r++) begin
          group.h[r][column] = random_entry(2);
          group.h[r][other]  = random_entry(20000);
        end
        group.sigma2 = 32'($urandom_range(1, 16));
      end
      CH_INTERFERENCE: begin
        for (int r = 0; r < rows; r++) begin
          group.h[r][column].re = clip16((int'(group.h[r][column].re) * 316) / 100);
          group.h[r][column].im = clip16((int'(group.h[r][column].im) * 316) / 100);
        end
      end
      CH_SIGMA_ZERO: group.sigma2 = '0;
      CH_SATURATED: group.erase[ERASE_SATURATED] = 1'b1;
      CH_EXTREME: begin
        for (int r = 0; r < rows; r++) begin
          for (int l = 0; l < MAX_LAYERS; l++) begin
            group.h[r][l].re = $urandom_range(0, 1) ? 16'sh7FFF : -16'sh8000;
            group.h[r][l].im = $urandom_range(0, 1) ? 16'sh7FFF : -16'sh8000;
          end
        end
        group.sigma2 = $urandom_range(0, 1) ? 32'hFFFF_FFFF : 32'd1;
      end
      CH_RANDOM_BITS: begin
        for (int r = 0; r < rows; r++) begin
          for (int l = 0; l < MAX_LAYERS; l++) group.h[r][l] = cplx16_t'($urandom);
        end
        group.sigma2 = $urandom;
        if (group.sigma2 == 0) group.sigma2 = 1;
      end
      CH_TINY_SIGMA: group.sigma2 = 32'($urandom_range(1, 3));
      CH_NEAR_LIMIT: set_near_limit(group, column);
      CH_INTERFERER_ZERO, CH_INTERFERER_TINY, CH_INTERFERERS_GONE:
      set_weak_interferers(group, kind, jp_cfg[slot], column, other);
      CH_DESIRED_ZERO: begin
        column = $urandom_range(0, int'(jp_cfg[slot].ns) - 1);
        for (int r = 0; r < rows; r++) group.h[r][column] = '0;
      end
      CH_INTERFERER_COPY: set_interferer_copy(group, jp_cfg[slot], column, other);
      // Noise of 2^31 and more over no signal takes a filter row's shift past 63
      CH_ZERO_CHANNEL: begin
        group.h = '0;
        group.sigma2 = 32'($urandom_range(32'h8000_0000, 32'hFFFF_FFFF));
      end
      default: ;
    endcase

    // Rows beyond NR carry values that the unit must ignore
    if (!group.nr8 && stray_rows) begin
      for (int r = RX_PER_BEAT; r < MAX_RX; r++) begin
        for (int l = 0; l < MAX_LAYERS; l++) group.h[r][l] = random_entry(scale);
      end
    end
    return group;
  endfunction

  // Strong desired columns, each dominant on its own antenna so that the desired levels
  // are well conditioned at 30 dB and more, and one or both interferer columns zero or
  // tiny. A tiny column gets noise 128 to 1024 times its energy, so it fails the test at
  // the reset threshold whatever the rounding of h'. A second interferer that is not
  // weak is as strong as the desired columns.
  function automatic void set_weak_interferers(inout group_t group, input channel_e kind,
                                               input job_cfg_t cfg, output int column,
                                               output int other);
    int weak_count;
    int ni;
    int ns;
    bit weak_column[MAX_LAYERS];
    bit tiny_column[MAX_LAYERS];
    longint energy;
    int rows;
    rows = group.nr8 ? MAX_RX : RX_PER_BEAT;
    ni = int'(cfg.ni);
    ns = int'(cfg.ns);
    column = ns + $urandom_range(0, ni - 1);
    other = (ni == 2) ? 2 * ns + 1 - column : column;
    weak_count = (kind == CH_INTERFERERS_GONE) ? ni : 1;
    energy = 0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      weak_column[l] = (l == column) || (weak_count == 2 && l == other);
      tiny_column[l] = weak_column[l] && (kind == CH_INTERFERER_TINY ||
                            (kind == CH_INTERFERERS_GONE && $urandom_range(0, 1) == 1));
      for (int r = 0; r < rows; r++) begin
        if (tiny_column[l]) begin
          group.h[r][l] = random_entry(2);
        end else if (weak_column[l]) begin
          group.h[r][l] = '0;
        end else begin
          group.h[r][l] = random_entry(1500);
          if (r == l) group.h[r][l].re = clip16(int'(group.h[r][l].re) + 20000);
        end
      end
      if (tiny_column[l]) begin
        if (group.h[0][l] == '0) group.h[0][l].re = 16'sd1;
        for (int r = 0; r < rows; r++) begin
          energy += longint'(group.h[r][l].re) * group.h[r][l].re +
              longint'(group.h[r][l].im) * group.h[r][l].im;
        end
      end
    end
    if (energy > 0) group.sigma2 = SIGMA2_W'(energy << $urandom_range(7, 10));
    else group.sigma2 = SIGMA2_W'($urandom_range(1, 1 << 16));
  endfunction

  // Noise that puts the column just above the ill-conditioning limit, where
  // |h|^2 = ILL sigma^2 / 256, or a little below it for one group in four. The column is
  // made the weakest so that it is the first pivot under the standard ordering. With
  // ILL_COND = 0 the noise is 4 to 4096 times the column's energy.
  function automatic void set_near_limit(inout group_t group, input int column);
    longint energy;
    longint noise;
    int column_scale;
    int rows;
    rows = group.nr8 ? MAX_RX : RX_PER_BEAT;
    column_scale = 1 << $urandom_range(4, 9);
    energy = 0;
    for (int r = 0; r < rows; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        group.h[r][l] = random_entry((l == column) ? column_scale : 8 * column_scale);
      end
      energy += longint'(group.h[r][column].re) * group.h[r][column].re +
          longint'(group.h[r][column].im) * group.h[r][column].im;
    end
    if (energy == 0) begin
      group.h[0][column].re = 16'(column_scale);
      energy = longint'(column_scale) * column_scale;
    end
    if (ill_cond == 0) begin
      noise = energy << $urandom_range(2, 12);
    end else begin
      longint limit;
      longint margin;
      limit  = (energy * 256) / ill_cond;
      margin = limit >> $urandom_range(7, 12);
      if (margin == 0) margin = 1;
      noise = ($urandom_range(0, 3) == 0) ? limit + margin : limit - margin;
    end
    if (noise < 1) noise = 1;
    if (noise > longint'(32'hFFFF_FFFF)) noise = longint'(32'hFFFF_FFFF);
    group.sigma2 = SIGMA2_W'(noise);
  endfunction

  // An interferer column that is a scaled desired column plus a little noise, with tiny
  // noise variance. Its level is dropped in about one group in ten, and then the
  // quantized R-bar can leave a residual in its filter row that saturates, which must
  // not erase the group.
  function automatic void set_interferer_copy(inout group_t group, input job_cfg_t cfg,
                                              output int column, output int other);
    int scale;
    int gain;
    bit negate;
    int rows;
    rows   = group.nr8 ? MAX_RX : RX_PER_BEAT;
    scale  = 1 << $urandom_range(9, 12);
    column = int'(cfg.ns) + $urandom_range(0, int'(cfg.ni) - 1);
    other  = $urandom_range(0, int'(cfg.ns) - 1);
    gain   = $urandom_range(0, 5) - 2;
    negate = 1'($urandom_range(0, 1));
    for (int r = 0; r < rows; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) group.h[r][l] = random_entry(scale);
      for (int part = 0; part < 2; part++) begin
        int value;
        value = part ? int'(group.h[r][other].im) : int'(group.h[r][other].re);
        value = (gain >= 0) ? value <<< gain : value >>> -gain;
        if (negate) value = -value;
        value += gauss(1 << $urandom_range(0, 1));
        if (part) group.h[r][column].im = clip16(value);
        else group.h[r][column].re = clip16(value);
      end
    end
    group.sigma2 = 32'((longint'(scale) * scale) >> $urandom_range(18, 30)) +
        32'($urandom_range(1, 3));
  endfunction

  function automatic job_cfg_t make_cfg();
    job_cfg_t cfg;
    cfg = '0;
    cfg.nt = 3'($urandom_range(1, MAX_LAYERS));
    cfg.ns = 3'($urandom_range(1, int'(cfg.nt)));
    cfg.order_modified = 1'($urandom_range(0, 1));
    for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = mod_e'($urandom_range(0, 3));
    cfg.t1 = 8'd20;
    return cfg;
  endfunction

  // NI interferers after NS desired layers. The ORDER field is left random and the
  // interferers' own modulations too, as the unit must ignore both.
  function automatic job_cfg_t make_interference_cfg(input int ni, input logic [3:0] first,
                                                     input logic [3:0] second);
    job_cfg_t cfg;
    cfg = make_cfg();
    cfg.ni = 2'(ni);
    cfg.ns = 3'($urandom_range(1, MAX_LAYERS - ni));
    cfg.nt = cfg.ns + 3'(ni);
    cfg.cand[0] = first;
    cfg.cand[1] = (ni == 2) ? second : 4'd0;
    return cfg;
  endfunction

  function automatic job_cfg_t random_interference_cfg();
    return make_interference_cfg(
        $urandom_range(
            1, NI_MAX
        ),
        CAND_SETS[$urandom_range(
            0, NUM_CAND_SETS-1
        )],
        CAND_SETS[$urandom_range(
            0, NUM_CAND_SETS-1)]
    );
  endfunction

  task automatic report_mismatch(input qr_out_t got, input qr_out_t want);
    $display("tb_qr: mismatch at output %0d (cycle %0d)", compared, cycle);
    if (got.erase != want.erase) $display("  erase %b, expected %b", got.erase, want.erase);
    if (got.perm != want.perm) $display("  perm %h, expected %h", got.perm, want.perm);
    if (got.drop != want.drop) $display("  drop %b, expected %b", got.drop, want.drop);
    for (int k = 0; k < MAX_LAYERS; k++) begin
      if (got.weight[k] != want.weight[k]) begin
        $display("  weight[%0d] %0d, expected %0d", k, got.weight[k], want.weight[k]);
      end
      if (got.factor[k] != want.factor[k]) begin
        $display("  factor[%0d] %0d, expected %0d", k, got.factor[k], want.factor[k]);
      end
      if (got.filt_exp[k] != want.filt_exp[k]) begin
        $display("  filt_exp[%0d] %0d, expected %0d", k, got.filt_exp[k], want.filt_exp[k]);
      end
      for (int r = 0; r < MAX_RX; r++) begin
        if (got.filt[k][r] != want.filt[k][r]) begin
          $display("  filt[%0d][%0d] (%0d, %0d), expected (%0d, %0d)", k, r, got.filt[k][r].re,
                   got.filt[k][r].im, want.filt[k][r].re, want.filt[k][r].im);
        end
      end
    end
    for (int i = 0; i < NUM_RBAR; i++) begin
      if (got.rbar[i] != want.rbar[i]) begin
        $display("  rbar[%0d] (%0d, %0d), expected (%0d, %0d)", i, got.rbar[i].re, got.rbar[i].im,
                 want.rbar[i].re, want.rbar[i].im);
      end
    end
    if ({got.slot, got.last, got.symbol, got.prb, got.sub} !=
        {want.slot, want.last, want.symbol, want.prb, want.sub}) begin
      $display("  position fields differ");
    end
  endtask

  // Robustness rules of the QR chapter, checked on the expected record: an all-zero
  // column in use is ill-conditioned at any noise level, and a tiny column beside a
  // huge one ends as an erasure under the standard ordering.
  task automatic check_robustness(input qr_out_t want, input group_t group, input job_cfg_t cfg,
                                  input channel_e kind, input int column, input int other,
                                  input logic [ILL_COND_W-1:0] ill);
    if (group.sigma2 == 0 || group.erase != 0) begin
      if (want.factor != '0) begin
        $error("tb_qr: erased group carries level factors %h", want.factor);
        errors++;
      end
      return;
    end
    check_factors(want, cfg, kind, column, ill);
    check_interference(want, group, cfg, kind, column, other, ill);
    if (kind == CH_ZERO_CHANNEL) begin
      check_zero_channel(want, cfg);
      if (group.nr8) zero_channel_nr8_checked++;
    end
    if (group.nr8 && (kind == CH_EXTREME || kind == CH_RANDOM_BITS)) extreme_nr8++;
    if (kind == CH_ZERO_COLUMN && column < int'(cfg.nt) &&
        (cfg.ni == 0 || column < int'(cfg.ns))) begin
      zero_column_checked++;
      if (group.nr8) zero_column_nr8_checked++;
      if (!want.erase[ERASE_ILL_COND]) begin
        $error("tb_qr: zero column %0d not flagged ill-conditioned", column);
        errors++;
      end
    end
    if (kind == CH_TINY_HUGE && !cfg.order_modified && cfg.ni == 0 && column < int'(cfg.nt) &&
        other < int'(cfg.nt)) begin
      tiny_huge_checked++;
      if (!want.erase[ERASE_ILL_COND] && !want.erase[ERASE_NUMERIC]) begin
        $error("tb_qr: tiny column %0d beside huge column %0d not erased", column, other);
        errors++;
      end
    end
  endtask

  // A channel of zeros is ill-conditioned at every level in use and its filter rows are
  // zero. The shift limit of 63 is counted from the expected record.
  task automatic check_zero_channel(input qr_out_t want, input job_cfg_t cfg);
    zero_channel_checked++;
    if (!want.erase[ERASE_ILL_COND]) begin
      $error("tb_qr: zero channel not flagged ill-conditioned");
      errors++;
    end
    for (int k = 0; k < int'(cfg.nt); k++) begin
      if (want.filt[k] != '0) begin
        $error("tb_qr: zero channel has a nonzero filter row %0d", k);
        errors++;
      end
      if (want.filt_exp[k] == 6'd63) zero_channel_shift_limit++;
    end
  endtask

  // Level factors against the ill-conditioning test of the QR chapter. A factor is
  // r^2 / (r^2 - sigma^2 alpha^2) in Q5.11, so it is never below 1. A level that passes
  // the test has r^2 - sigma^2 alpha^2 > ILL sigma^2 alpha^2, so its factor is below
  // 1 + 256 / ILL (ILL in Q8.8), and the check allows 2^-13 for the reciprocals. An
  // all-zero column keeps r^2 = sigma^2 alpha^2 exactly and takes the largest factor.
  task automatic check_factors(input qr_out_t want, input job_cfg_t cfg, input channel_e kind,
                               input int column, input logic [ILL_COND_W-1:0] ill);
    real limit;
    bit  passed;
    passed = !want.erase[ERASE_ILL_COND];
    limit  = (ill == 0) ? 1.0e9 : 2048.0 * (256.0 + real'(ill)) / real'(ill);
    for (int k = 0; k < MAX_LAYERS; k++) begin
      // A dropped level has no factor, and keeps none when the group is erased as well
      if (cfg.ni != 0 && k >= int'(cfg.ns) && want.factor[k] == 0 &&
          (want.drop[k] || want.erase != 0)) begin
        continue;
      end
      if (k >= int'(cfg.nt)) begin
        if (want.factor[k] != 0) begin
          $error("tb_qr: unused level %0d has factor %0d", k, want.factor[k]);
          errors++;
        end
        continue;
      end
      if (want.factor[k] < 2047) begin
        $error("tb_qr: level %0d factor %0d is below 1", k, want.factor[k]);
        errors++;
      end
      if (passed && limit < 65535.0 && real'(want.factor[k]) > limit * (1.0 + 1.0 / 8192.0) + 1.0)
      begin
        $error("tb_qr: level %0d factor %0d above %0.1f for ILL_COND %0d", k, want.factor[k],
               limit, ill);
        errors++;
      end
      if (passed && want.factor[k] == FACTOR_MAX) factor_saturated++;
      if (kind == CH_ZERO_COLUMN && int'(want.perm[k]) == column && want.factor[k] != FACTOR_MAX)
      begin
        $error("tb_qr: zero column %0d at level %0d has factor %0d", column, k, want.factor[k]);
        errors++;
      end
      if (kind == CH_NEAR_LIMIT && passed && int'(want.perm[k]) == column && ill != 0 &&
          real'(want.factor[k]) >= 0.97 * ((limit < 65535.0) ? limit : 65535.0))
        near_limit_hit[cfg.mod[column]]++;
    end
    if (kind == CH_TINY_SIGMA && passed) tiny_sigma_checked++;
  endtask

  // Interference rules of the QR chapter, checked on the expected record: drops only at
  // interferer levels and never in an erased group, a zero interferer column dropped at
  // any threshold, a tiny one dropped from the reset threshold up, neither erasing the
  // group, and a zero desired column still erasing it
  task automatic check_interference(input qr_out_t want, input group_t group, input job_cfg_t cfg,
                                    input channel_e kind, input int column, input int other,
                                    input logic [ILL_COND_W-1:0] ill);
    int level[MAX_LAYERS];
    bit tiny_dropped;
    bit both_zero;
    int rows;
    rows = group.nr8 ? MAX_RX : RX_PER_BEAT;
    both_zero = 1'b1;
    for (int r = 0; r < rows; r++) begin
      if (group.h[r][column] != '0 || group.h[r][other] != '0) both_zero = 1'b0;
    end
    for (int k = 0; k < MAX_LAYERS; k++) begin
      if (k < int'(cfg.nt)) level[int'(want.perm[k])] = k;
      if (want.drop[k] && (cfg.ni == 0 || k < int'(cfg.ns) || k >= int'(cfg.nt))) begin
        $error("tb_qr: level %0d dropped outside the interferer levels", k);
        errors++;
      end
    end
    if (want.drop != '0 && want.erase != '0) begin
      $error("tb_qr: drop %b in a group erased with %b", want.drop, want.erase);
      errors++;
    end
    if (cfg.ni != 0) interference_groups++;
    tiny_dropped = (ill >= ILL_COND_RESET);
    case (kind)
      CH_INTERFERER_ZERO, CH_INTERFERER_TINY: begin
        if (kind == CH_INTERFERER_ZERO || tiny_dropped) begin
          if (kind == CH_INTERFERER_ZERO) interferer_zero_checked++;
          else interferer_tiny_checked++;
          if (want.erase != '0 || !want.drop[level[column]] || $countones(want.drop) != 1) begin
            $error("tb_qr: weak interferer column %0d gave erase %b and drop %b", column,
                   want.erase, want.drop);
            errors++;
          end
        end
      end
      CH_INTERFERERS_GONE: begin
        if (cfg.ni == 2 && (tiny_dropped || both_zero)) begin
          interferers_gone_checked++;
          if (want.erase != '0 || !want.drop[level[column]] || !want.drop[level[other]]) begin
            $error("tb_qr: weak interferer columns %0d and %0d gave erase %b and drop %b", column,
                   other, want.erase, want.drop);
            errors++;
          end
        end
      end
      CH_INTERFERER_COPY: if (want.drop != '0) interferer_copy_dropped++;
      CH_DESIRED_ZERO: begin
        desired_zero_checked++;
        if (!want.erase[ERASE_ILL_COND] || want.drop != '0) begin
          $error("tb_qr: zero desired column %0d gave erase %b and drop %b", column, want.erase,
                 want.drop);
          errors++;
        end
      end
      default: ;
    endcase
  endtask

  // Accepted groups and their expected results
  always @(posedge clk) begin
    if (rst_n && inbuf_qr_valid && qr_inbuf_ready) begin
      bit [$bits(qr_out_t)-1:0] result;
      dsd_model_qr(inbuf_qr_group, jp_cfg[inbuf_qr_group.slot], ill_cond, result);
      expected.push_back(qr_out_t'(result));
      accept_cycle.push_back(cycle);
      accepted_group.push_back(inbuf_qr_group);
      accepted_cfg.push_back(jp_cfg[inbuf_qr_group.slot]);
      accepted_ill.push_back(ill_cond);
      in_flight[inbuf_qr_group.slot]++;
      if (accepted > 0 && inbuf_qr_group.nr8 != last_accept_nr8) begin
        nr_changes++;
        if (cycle - last_accept == INTERVAL) nr_changes_back_to_back++;
      end
      if (!inbuf_qr_group.nr8 && stray_rows) stray_row_groups++;
      last_accept_nr8 = inbuf_qr_group.nr8;
      if (accepted > 0 && cycle - last_accept < min_interval)
        min_interval = int'(cycle - last_accept);
      last_accept = cycle;
      accepted++;
    end
  end

  // Outputs in order, every field compared
  always @(posedge clk) begin
    if (rst_n && qr_rot_valid && rot_qr_ready) begin
      if (expected.size() == 0) begin
        $error("tb_qr: output with nothing expected");
        errors++;
      end else begin
        qr_out_t want;
        group_t group;
        job_cfg_t cfg;
        logic [ILL_COND_W-1:0] ill;
        int latency;
        want = expected.pop_front();
        group = accepted_group.pop_front();
        cfg = accepted_cfg.pop_front();
        ill = accepted_ill.pop_front();
        latency = int'(cycle - accept_cycle.pop_front());
        if (latency > max_latency) max_latency = latency;
        if (latency < min_latency) min_latency = latency;
        in_flight[want.slot]--;
        if (qr_health_dropped_levels !== 2'($countones(want.drop))) begin
          $error("tb_qr: dropped level count %0d, expected %0d", qr_health_dropped_levels,
                 $countones(want.drop));
          errors++;
        end
        dropped_levels += $countones(want.drop);
        if (qr_rot_group !== want) begin
          report_mismatch(qr_rot_group, want);
          $display("  group %h", group);
          $display("  nt %0d ns %0d ni %0d cand %h order %0d mod %h ill %h", cfg.nt, cfg.ns,
                   cfg.ni, cfg.cand, cfg.order_modified, cfg.mod, ill);
          $error("tb_qr: output %0d differs from the model", compared);
          errors++;
        end
        check_robustness(want, group, cfg, sent_kind.pop_front(), sent_column.pop_front(),
                         sent_other.pop_front(), ill);
        if (want.erase[ERASE_ILL_COND]) erased_ill++;
        if (want.erase[ERASE_NUMERIC]) erased_numeric++;
        if (group.nr8) begin
          if (want.erase[ERASE_ILL_COND]) erased_ill_nr8++;
          if (want.erase[ERASE_NUMERIC]) erased_numeric_nr8++;
          compared_nr8++;
        end
        compared++;
      end
    end
  end

  // Output backpressure
  always @(posedge clk) begin
    if (!rst_n) rot_qr_ready <= 1'b0;
    else rot_qr_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  task automatic send(input group_t group, input int gap_percent);
    while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
    inbuf_qr_valid = 1'b1;
    inbuf_qr_group = group;
    while (!qr_inbuf_ready) @(negedge clk);
    @(negedge clk);
    inbuf_qr_valid = 1'b0;
  endtask

  task automatic wait_drained();
    while (expected.size() != 0) @(negedge clk);
  endtask

  // One job in a slot: new parameters once that slot has nothing in flight
  task automatic run_job(input logic [SLOT_W-1:0] slot, input job_cfg_t cfg, input int groups,
                         input int gap_percent, input int kind);
    while (in_flight[slot] != 0) @(negedge clk);
    jp_cfg[slot] = cfg;
    @(negedge clk);
    for (int i = 0; i < groups; i++) begin
      channel_e this_kind;
      group_t group;
      int column;
      int other;
      this_kind = (kind < 0) ? channel_e'($urandom_range(0, CH_KINDS - 1)) : channel_e'(kind);
      group = make_group(this_kind, slot, i, column, other);
      send(group, gap_percent);
      sent_kind.push_back(this_kind);
      sent_column.push_back(column);
      sent_other.push_back(other);
    end
  endtask

  task automatic measure_rate(input bit nr8);
    job_cfg_t cfg;
    longint start;
    int count;
    cfg = make_cfg();
    cfg.nr8 = nr8;
    wait_drained();
    ready_percent = 100;
    min_interval = 1 << 30;
    max_latency = 0;
    min_latency = 1 << 30;
    count = 64;
    start = cycle;
    run_job(0, cfg, count, 0, CH_RAYLEIGH);
    wait_drained();
    $display(
        "tb_qr: NR = %0d, initiation interval %0d cycles (minimum between accepts), %0d groups in %0d cycles",
        nr8 ? 8 : 4, min_interval, count, cycle - start);
    $display("tb_qr: latency %0d to %0d cycles from accept to output", min_latency, max_latency);
    if (min_interval != INTERVAL) begin
      $error("tb_qr: initiation interval %0d, expected %0d", min_interval, INTERVAL);
      errors++;
    end
    if (cycle - start > longint'(count) * INTERVAL + max_latency + 2 * INTERVAL) begin
      $error("tb_qr: %0d groups took %0d cycles", count, cycle - start);
      errors++;
    end
  endtask

  task automatic flush_test(input bit nr8);
    job_cfg_t cfg;
    cfg = make_cfg();
    cfg.nr8 = nr8;
    fork
      run_job(1, cfg, 8, 0, -1);
    join_none
    repeat ($urandom_range(40, 120)) @(negedge clk);
    disable fork;
    inbuf_qr_valid = 1'b0;
    if (expected.size() == 0) begin
      $error("tb_qr: flush with no group inside");
      errors++;
    end
    $display("tb_qr: flush with %0d groups inside", expected.size());
    jp_flush = 1'b1;
    @(negedge clk);
    while (!qr_idle) @(negedge clk);
    repeat (3) @(negedge clk);
    if (qr_inbuf_ready || qr_rot_valid) begin
      $error("tb_qr: activity during flush");
      errors++;
    end
    clear_scoreboard();
    jp_flush = 1'b0;
    @(negedge clk);
  endtask

  task automatic clear_scoreboard();
    expected.delete();
    accept_cycle.delete();
    accepted_group.delete();
    accepted_cfg.delete();
    accepted_ill.delete();
    sent_kind.delete();
    sent_column.delete();
    sent_other.delete();
    for (int s = 0; s < NUM_SLOTS; s++) in_flight[s] = 0;
  endtask

  // Reset with groups inside, then a group offered in the first cycle after it
  task automatic reset_test(input bit nr8);
    job_cfg_t cfg;
    int first;
    longint released;
    cfg = make_cfg();
    cfg.nr8 = nr8;
    fork
      run_job(0, cfg, 12, 0, -1);
    join_none
    repeat ($urandom_range(30, 200)) @(negedge clk);
    disable fork;
    inbuf_qr_valid = 1'b0;
    $display("tb_qr: reset with %0d groups inside", expected.size());
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (qr_inbuf_ready || qr_rot_valid || !qr_idle) begin
      $error("tb_qr: not empty and quiet in reset");
      errors++;
    end
    clear_scoreboard();
    first = accepted;
    jp_cfg[1] = make_cfg();
    jp_cfg[1].nr8 = nr8;
    begin
      int column;
      int other;
      inbuf_qr_group = make_group(CH_RAYLEIGH, 1'b1, 0, column, other);
      sent_kind.push_back(CH_RAYLEIGH);
      sent_column.push_back(column);
      sent_other.push_back(other);
    end
    inbuf_qr_valid = 1'b1;
    rst_n = 1'b1;
    released = cycle;
    while (!qr_inbuf_ready) @(negedge clk);
    @(negedge clk);
    inbuf_qr_valid = 1'b0;
    if (accepted != first + 1 || cycle - released > INTERVAL + 1) begin
      $error("tb_qr: first group after reset taken %0d cycles after release", cycle - released);
      errors++;
    end
    wait_drained();
  endtask

  // Groups of both antenna counts back to back: slot 0 holds a job at NR = 4 and slot 1
  // one at NR = 8, and each group picks its slot at random
  task automatic run_mixed(input job_cfg_t cfg4, input job_cfg_t cfg8, input int groups,
                           input int kind);
    while (in_flight[0] != 0 || in_flight[1] != 0) @(negedge clk);
    cfg4.nr8  = 1'b0;
    cfg8.nr8  = 1'b1;
    jp_cfg[0] = cfg4;
    jp_cfg[1] = cfg8;
    @(negedge clk);
    for (int i = 0; i < groups; i++) begin
      channel_e this_kind;
      group_t group;
      logic [SLOT_W-1:0] slot;
      int column;
      int other;
      slot = 1'($urandom_range(0, 1));
      this_kind = (kind < 0) ? channel_e'($urandom_range(0, CH_KINDS - 1)) : channel_e'(kind);
      group = make_group(this_kind, slot, i, column, other);
      send(group, 0);
      sent_kind.push_back(this_kind);
      sent_column.push_back(column);
      sent_other.push_back(other);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    accepted = 0;
    compared = 0;
    erased_ill = 0;
    erased_numeric = 0;
    zero_column_checked = 0;
    tiny_huge_checked = 0;
    near_limit_hit = '{default: 0};
    factor_saturated = 0;
    tiny_sigma_checked = 0;
    interferer_zero_checked = 0;
    interferer_tiny_checked = 0;
    interferers_gone_checked = 0;
    desired_zero_checked = 0;
    interferer_copy_dropped = 0;
    zero_channel_checked = 0;
    zero_channel_shift_limit = 0;
    interference_groups = 0;
    dropped_levels = 0;
    compared_nr8 = 0;
    erased_ill_nr8 = 0;
    erased_numeric_nr8 = 0;
    extreme_nr8 = 0;
    zero_column_nr8_checked = 0;
    zero_channel_nr8_checked = 0;
    nr_changes = 0;
    nr_changes_back_to_back = 0;
    stray_row_groups = 0;
    stray_rows = 1'b0;
    last_accept_nr8 = 1'b0;
    ready_percent = 100;
    min_interval = 1 << 30;
    max_latency = 0;
    min_latency = 1 << 30;
    for (int s = 0; s < NUM_SLOTS; s++) in_flight[s] = 0;
    rst_n = 1'b0;
    jp_cfg = '0;
    jp_flush = 1'b0;
    ill_cond = ILL_COND_RESET;
    inbuf_qr_valid = 1'b0;
    inbuf_qr_group = '0;
    if (!dsd_model_layout_ok()) $fatal(1, "tb_qr: model record layout differs from dsd_pkg");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Rate and latency with a free output
    measure_rate(1'b0);

    // Every channel kind at every NT and ordering
    ready_percent = 70;
    for (int kind = 0; kind < CH_KINDS; kind++) begin
      for (int nt = 1; nt <= MAX_LAYERS; nt++) begin
        for (int order = 0; order < 2; order++) begin
          job_cfg_t cfg;
          cfg = make_cfg();
          cfg.nt = 3'(nt);
          cfg.ns = 3'($urandom_range(1, nt));
          cfg.order_modified = 1'(order);
          run_job(1'((kind + nt + order) % 2), cfg, 3, 10, kind);
        end
      end
    end

    // Every modulation mix with the reset threshold and with others
    for (int mix = 0; mix < 256; mix++) begin
      job_cfg_t cfg;
      cfg = make_cfg();
      cfg.nt = 3'd4;
      for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = mod_e'((mix >> (2 * l)) & 3);
      run_job(1'(mix % 2), cfg, 1, 0, -1);
    end
    wait_drained();

    // Zero channels under the largest noise, QPSK at every level so that c is smallest
    for (int nt = 1; nt <= MAX_LAYERS; nt++) begin
      job_cfg_t cfg;
      cfg = make_cfg();
      cfg.nt = 3'(nt);
      cfg.ns = 3'(nt);
      for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = MOD_QPSK;
      run_job(1'(nt % 2), cfg, 4, 0, CH_ZERO_CHANNEL);
    end
    wait_drained();
    ill_cond = 16'd0;
    run_job(0, make_cfg(), 20, 0, CH_ZERO_COLUMN);
    wait_drained();
    ill_cond = 16'h0100;
    run_job(1, make_cfg(), 20, 0, -1);
    wait_drained();

    // Columns at the ill-conditioning limit and tiny noise, at every modulation, under
    // the reset threshold, ILL_COND = 0 and 1 and a threshold of 1.0
    for (int t = 0; t < 4; t++) begin
      case (t)
        0: ill_cond = ILL_COND_RESET;
        1: ill_cond = 16'd0;
        2: ill_cond = 16'd1;
        default: ill_cond = 16'h0100;
      endcase
      for (int mod = 0; mod < 4; mod++) begin
        for (int order = 0; order < 2; order++) begin
          job_cfg_t cfg;
          cfg = make_cfg();
          cfg.order_modified = 1'(order);
          for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = mod_e'(mod);
          run_job(1'(mod % 2), cfg, 6, 0, CH_NEAR_LIMIT);
          run_job(1'(mod % 2), cfg, 2, 0, CH_TINY_SIGMA);
        end
      end
    end
    wait_drained();
    ill_cond = ILL_COND_RESET;

    // Interference jobs with every candidate set for each interferer, on every channel kind
    for (int ni = 1; ni <= NI_MAX; ni++) begin
      for (int set = 0; set < NUM_CAND_SETS; set++) begin
        job_cfg_t cfg;
        cfg = make_interference_cfg(ni, CAND_SETS[set], CAND_SETS[(7*set+3)%NUM_CAND_SETS]);
        run_job(1'(set % 2), cfg, 6, 10, -1);
      end
    end

    // Zero and tiny interferers beside strong desired columns, and a zero desired column,
    // at the reset threshold and at ILL_COND = 0 and 1
    for (int t = 0; t < 3; t++) begin
      wait_drained();
      case (t)
        0: ill_cond = ILL_COND_RESET;
        1: ill_cond = 16'd0;
        default: ill_cond = 16'd1;
      endcase
      for (int ni = 1; ni <= NI_MAX; ni++) begin
        for (int kind = CH_INTERFERER_ZERO; kind <= CH_INTERFERER_COPY; kind++) begin
          job_cfg_t cfg;
          if (kind == CH_INTERFERERS_GONE && ni == 1) continue;
          cfg = make_interference_cfg(
              ni,
              CAND_SETS[$urandom_range(
                  0, NUM_CAND_SETS-1
              )],
              CAND_SETS[$urandom_range(
                  0, NUM_CAND_SETS-1)]
          );
          run_job(1'(kind % 2), cfg,
                  (kind == CH_INTERFERERS_GONE || kind == CH_INTERFERER_COPY) ? 16 : 8, 0, kind);
        end
      end
    end
    wait_drained();
    ill_cond = ILL_COND_RESET;

    // Flush with groups in flight, then more traffic
    flush_test(1'b0);

    reset_test(1'b0);

    // Random jobs under backpressure
    ready_percent = 40;
    while (accepted < RANDOM_GROUPS) begin
      job_cfg_t cfg;
      cfg = ($urandom_range(0, 2) == 0) ? random_interference_cfg() : make_cfg();
      run_job(1'($urandom_range(0, 1)), cfg, $urandom_range(4, 40), $urandom_range(0, 30), -1);
      if ($urandom_range(0, 3) == 0) ready_percent = $urandom_range(5, 100);
    end
    wait_drained();

    // Eight receive antennas: rate and latency with a free output
    measure_rate(1'b1);

    // Every channel kind at every NT and ordering
    ready_percent = 70;
    for (int kind = 0; kind < CH_KINDS; kind++) begin
      for (int nt = 1; nt <= MAX_LAYERS; nt++) begin
        for (int order = 0; order < 2; order++) begin
          job_cfg_t cfg;
          cfg = make_cfg();
          cfg.nr8 = 1'b1;
          cfg.nt = 3'(nt);
          cfg.ns = 3'($urandom_range(1, nt));
          cfg.order_modified = 1'(order);
          run_job(1'((kind + nt + order) % 2), cfg, 3, 10, kind);
        end
      end
    end

    // Every modulation mix
    for (int mix = 0; mix < 256; mix++) begin
      job_cfg_t cfg;
      cfg = make_cfg();
      cfg.nr8 = 1'b1;
      cfg.nt = 3'd4;
      for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = mod_e'((mix >> (2 * l)) & 3);
      run_job(1'(mix % 2), cfg, 1, 0, -1);
    end
    wait_drained();

    // Zero channels, zero columns over all eight rows at ILL_COND = 0, and full-scale
    // channels, which take the Gram sums of eight rows to their largest values
    for (int nt = 1; nt <= MAX_LAYERS; nt++) begin
      job_cfg_t cfg;
      cfg = make_cfg();
      cfg.nr8 = 1'b1;
      cfg.nt = 3'(nt);
      cfg.ns = 3'(nt);
      for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = MOD_QPSK;
      run_job(1'(nt % 2), cfg, 4, 0, CH_ZERO_CHANNEL);
    end
    wait_drained();
    ill_cond = 16'd0;
    begin
      job_cfg_t cfg;
      cfg = make_cfg();
      cfg.nr8 = 1'b1;
      run_job(0, cfg, 20, 0, CH_ZERO_COLUMN);
    end
    wait_drained();
    ill_cond = ILL_COND_RESET;
    for (int nt = 1; nt <= MAX_LAYERS; nt++) begin
      for (int mod = 0; mod < 4; mod++) begin
        job_cfg_t cfg;
        cfg = make_cfg();
        cfg.nr8 = 1'b1;
        cfg.nt = 3'(nt);
        cfg.ns = 3'(nt);
        for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = mod_e'(mod);
        run_job(1'(mod % 2), cfg, 4, 0, CH_EXTREME);
        run_job(1'(mod % 2), cfg, 4, 0, CH_RANDOM_BITS);
      end
    end

    // Columns at the ill-conditioning limit under the reset threshold and ILL_COND = 1
    for (int t = 0; t < 2; t++) begin
      wait_drained();
      ill_cond = (t == 0) ? ILL_COND_RESET : 16'd1;
      for (int mod = 0; mod < 4; mod++) begin
        job_cfg_t cfg;
        cfg = make_cfg();
        cfg.nr8 = 1'b1;
        for (int l = 0; l < MAX_LAYERS; l++) cfg.mod[l] = mod_e'(mod);
        run_job(1'(mod % 2), cfg, 6, 0, CH_NEAR_LIMIT);
        run_job(1'(mod % 2), cfg, 2, 0, CH_TINY_SIGMA);
      end
    end
    wait_drained();
    ill_cond = ILL_COND_RESET;

    // Weak and copied interferers
    for (int ni = 1; ni <= NI_MAX; ni++) begin
      for (int kind = CH_INTERFERER_ZERO; kind <= CH_INTERFERER_COPY; kind++) begin
        job_cfg_t cfg;
        if (kind == CH_INTERFERERS_GONE && ni == 1) continue;
        cfg = make_interference_cfg(
            ni,
            CAND_SETS[$urandom_range(
                0, NUM_CAND_SETS-1
            )],
            CAND_SETS[$urandom_range(
                0, NUM_CAND_SETS-1)]
        );
        cfg.nr8 = 1'b1;
        run_job(1'(kind % 2), cfg, 8, 0, kind);
      end
    end
    wait_drained();

    // Groups at NR = 4 with values in rows 4 to 7
    stray_rows = 1'b1;
    for (int i = 0; i < 8; i++) run_job(1'(i % 2), make_cfg(), 8, 0, -1);
    wait_drained();
    stray_rows = 1'b0;

    // Both antenna counts back to back, with a free output and under backpressure
    ready_percent = 100;
    run_mixed(make_cfg(), make_cfg(), 64, CH_RAYLEIGH);
    wait_drained();
    if (nr_changes_back_to_back == 0) begin
      $error("tb_qr: no groups of both antenna counts were accepted back to back");
      errors++;
    end
    for (int i = 0; i < 12; i++) begin
      job_cfg_t cfg4;
      job_cfg_t cfg8;
      cfg4 = ($urandom_range(0, 2) == 0) ? random_interference_cfg() : make_cfg();
      cfg8 = ($urandom_range(0, 2) == 0) ? random_interference_cfg() : make_cfg();
      ready_percent = $urandom_range(20, 100);
      run_mixed(cfg4, cfg8, $urandom_range(10, 40), -1);
    end
    wait_drained();

    flush_test(1'b1);
    reset_test(1'b1);

    // Random jobs of either antenna count under backpressure
    ready_percent = 40;
    random_start  = accepted;
    while (accepted - random_start < RANDOM_GROUPS) begin
      job_cfg_t cfg;
      cfg = ($urandom_range(0, 2) == 0) ? random_interference_cfg() : make_cfg();
      cfg.nr8 = 1'($urandom_range(0, 1));
      run_job(1'($urandom_range(0, 1)), cfg, $urandom_range(4, 40), $urandom_range(0, 30), -1);
      if ($urandom_range(0, 3) == 0) ready_percent = $urandom_range(5, 100);
    end
    wait_drained();
    repeat (20) @(negedge clk);
    if (!qr_idle) begin
      $error("tb_qr: not idle after the last output");
      errors++;
    end

    $display("tb_qr: %0d groups compared, %0d ill-conditioned, %0d numeric erasures", compared,
             erased_ill, erased_numeric);
    $display("tb_qr: %0d zero-column and %0d tiny-beside-huge groups checked for erasure",
             zero_column_checked, tiny_huge_checked);
    $display(
        "tb_qr: level factors near 1 + 1/ILL_COND: %0d QPSK, %0d 16-QAM, %0d 64-QAM, %0d 256-QAM",
        near_limit_hit[0], near_limit_hit[1], near_limit_hit[2], near_limit_hit[3]);
    $display("tb_qr: %0d level factors saturated without erasure", factor_saturated);
    $display("tb_qr: %0d groups with tiny noise passed the ill-conditioning test",
             tiny_sigma_checked);
    $display("tb_qr: %0d interference groups, %0d dropped levels", interference_groups,
             dropped_levels);
    $display("tb_qr: dropped interferers checked: %0d zero, %0d tiny, %0d groups with both",
             interferer_zero_checked, interferer_tiny_checked, interferers_gone_checked);
    $display("tb_qr: %0d zero desired columns checked for erasure", desired_zero_checked);
    $display("tb_qr: %0d groups with a copied interferer column dropped it",
             interferer_copy_dropped);
    $display("tb_qr: %0d zero channels checked, %0d filter rows at the shift limit",
             zero_channel_checked, zero_channel_shift_limit);
    $display("tb_qr: NR = 8: %0d groups compared, %0d ill-conditioned, %0d numeric erasures",
             compared_nr8, erased_ill_nr8, erased_numeric_nr8);
    $display("tb_qr: NR = 8: %0d zero-column, %0d zero-channel and %0d full-scale groups",
             zero_column_nr8_checked, zero_channel_nr8_checked, extreme_nr8);
    $display("tb_qr: %0d changes of NR between accepted groups, %0d of them back to back",
             nr_changes, nr_changes_back_to_back);
    $display("tb_qr: %0d groups at NR = 4 with values in rows 4 to 7", stray_row_groups);
    if (compared_nr8 == 0 || erased_ill_nr8 == 0 || erased_numeric_nr8 == 0 ||
        zero_column_nr8_checked == 0 || zero_channel_nr8_checked == 0 || extreme_nr8 == 0 ||
        stray_row_groups == 0) begin
      $error("tb_qr: a case at eight antennas was never exercised");
      errors++;
    end
    foreach (NR_COVER_POINTS[n]) begin
      $display("tb_qr: checker cover point %s hit %0d times", NR_COVER_POINTS[n],
               dsd_cover_pkg::count(NR_COVER_POINTS[n]));
      if (dsd_cover_pkg::count(NR_COVER_POINTS[n]) == 0) begin
        $error("tb_qr: checker cover point %s never hit", NR_COVER_POINTS[n]);
        errors++;
      end
    end
    if (erased_ill == 0 || erased_numeric == 0 || zero_column_checked == 0 ||
        tiny_huge_checked == 0) begin
      $error("tb_qr: an erasure reason was never exercised");
      errors++;
    end
    if (interferer_zero_checked == 0 || interferer_tiny_checked == 0 ||
        interferers_gone_checked == 0 || desired_zero_checked == 0 || dropped_levels == 0 ||
        interferer_copy_dropped == 0) begin
      $error("tb_qr: an interference case was never exercised");
      errors++;
    end
    if (zero_channel_checked == 0 || zero_channel_shift_limit == 0) begin
      $error("tb_qr: no zero channel reached the filter rows' shift limit");
      errors++;
    end
    if (near_limit_hit[0] == 0 || near_limit_hit[1] == 0 || near_limit_hit[2] == 0 ||
        near_limit_hit[3] == 0 || factor_saturated == 0 || tiny_sigma_checked == 0) begin
      $error("tb_qr: a level factor case was never exercised");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_qr: %0d errors", errors);
    $finish;
  end

endmodule
