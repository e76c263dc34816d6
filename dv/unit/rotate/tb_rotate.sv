// Rotation unit test: random groups at both NR against the rotation formula
module tb_rotate;
  import dsd_pkg::*;
  import dsd_model_pkg::*;

  // The model's level order of one record (dv/unit/tb_apri_model.cpp)
  import "DPI-C" function void tb_apri_levels(
    input bit [$bits(apri_rec_t)-1:0] record,
    input bit [7:0] perm,
    input int nt,
    input int ns,
    input bit [7:0] level_mod,
    output bit [$bits(apri_t)-1:0] levels
  );

  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int RANDOM_GROUPS = 600;

  logic clk;
  logic rst_n;
  int seed;
  int errors;
  longint cycle;

  job_cfg_t [NUM_SLOTS-1:0] jp_cfg;
  apri_cfg_t [NUM_SLOTS-1:0] jp_apri_cfg;
  logic jp_flush;
  logic qr_rot_valid;
  logic rot_qr_ready;
  qr_out_t qr_rot_group;
  logic inbuf_rot_valid;
  logic rot_inbuf_ready;
  rx_t inbuf_rot_rx;
  logic inbuf_rot_apri_valid;
  logic rot_inbuf_apri_ready;
  apri_rec_t inbuf_rot_apri;
  logic rot_rob_alloc_valid;
  logic rob_rot_alloc_ready;
  rob_meta_t rot_rob_alloc_meta;
  tag_t rob_rot_alloc_tag;
  logic rot_disp_valid;
  logic disp_rot_ready;
  re_t rot_disp_re;
  logic rot_idle;

  dsd_rotate dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .jp_cfg              (jp_cfg),
      .jp_apri_cfg         (jp_apri_cfg),
      .jp_flush            (jp_flush),
      .qr_rot_valid        (qr_rot_valid),
      .rot_qr_ready        (rot_qr_ready),
      .qr_rot_group        (qr_rot_group),
      .inbuf_rot_valid     (inbuf_rot_valid),
      .rot_inbuf_ready     (rot_inbuf_ready),
      .inbuf_rot_rx        (inbuf_rot_rx),
      .inbuf_rot_apri_valid(inbuf_rot_apri_valid),
      .rot_inbuf_apri_ready(rot_inbuf_apri_ready),
      .inbuf_rot_apri      (inbuf_rot_apri),
      .rot_rob_alloc_valid (rot_rob_alloc_valid),
      .rob_rot_alloc_ready (rob_rot_alloc_ready),
      .rot_rob_alloc_meta  (rot_rob_alloc_meta),
      .rob_rot_alloc_tag   (rob_rot_alloc_tag),
      .rot_disp_valid      (rot_disp_valid),
      .disp_rot_ready      (disp_rot_ready),
      .rot_disp_re         (rot_disp_re),
      .rot_idle            (rot_idle)
  );

  // Stimulus and expected records
  qr_out_t group_queue[$];
  rx_t rx_queue[$];
  re_t expect_re[$];
  rob_meta_t expect_meta[$];
  tag_t alloc_tags[$];
  int alloc_count;
  int disp_count;
  int saturated_count;
  int model_checks;
  int valid_percent;
  int alloc_percent;
  int disp_percent;
  bit long_alloc_stall;
  bit discard;

  // A-priori records of iterative jobs, in RE order
  apri_rec_t record_queue[$];
  int record_percent;
  int junk_percent;
  int missing_percent;
  int records_sent;
  int records_missing;
  int records_junk;
  int model_apri_checks;
  int interferer_lanes_zeroed;
  int beyond_bits_zeroed;
  int sample_waits;
  int record_waits;
  int plain_record_offers;
  int fifo_full_cycles;
  int fifo_empty_waits;
  int flushes_with_records;
  int perm_groups;

  // Receive antenna counts in stream order
  int nr4_res;
  int nr8_res;
  int nr_switches;
  int widest_groups;
  bit previous_nr8;
  bit any_group;

  // Window reference, run on every group the rotation takes
  typedef struct packed {
    logic [CLS_GROUP_W-1:0] cls_group;
    logic cls_window;
    logic cls_open;
    logic [VOTE_N_W-1:0] cls_size;
  } cls_fields_t;

  cls_fields_t expect_cls[$];
  bit ref_job_start;
  int ref_next_group;
  bit ref_open_pending;
  bit ref_open_armed;
  int ref_open_samples;
  int ref_group;
  int ref_symbol;
  int ref_block;
  int ref_count;
  int ref_size;
  int opens_seen;
  int window_res_seen;
  int short_groups_seen;
  int interference_res;
  int cut_windows;
  int flush_cut_opens;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "tb_rotate: watchdog expired");
      end
    end
  end

  function automatic mod_e finest_of(input logic [CAND_W-1:0] cand);
    mod_e top;
    top = MOD_QPSK;
    for (int m = 0; m < CAND_W; m++) begin
      if (cand[m]) top = mod_e'(m);
    end
    return top;
  endfunction

  // Groups as the detection chapter counts them: PRB blocks of G within a
  // symbol, numbered by an integer division, and W from its formula
  task automatic reference_window(input qr_out_t group);
    job_cfg_t cfg;
    int block;
    cfg = jp_cfg[group.slot];
    if (cfg.ni == 0) begin
      for (int e = 0; e < GROUP_RES; e++) expect_cls.push_back('0);
      ref_job_start = group.last;
      return;
    end
    block = int'(group.prb) / int'(cfg.group_prbs);
    for (int e = 0; e < GROUP_RES; e++) begin
      cls_fields_t fields;
      fields = '0;
      if (e == 0 && (ref_job_start || int'(group.symbol) != ref_symbol || block != ref_block)) begin
        int first_prb;
        int span;
        first_prb = block * int'(cfg.group_prbs);
        span = int'(cfg.prb_count) - first_prb;
        if (int'(cfg.group_prbs) < span) span = int'(cfg.group_prbs);
        if (ref_count < ref_size) cut_windows++;
        ref_size = (12 * span < int'(cfg.vote_n)) ? 12 * span : int'(cfg.vote_n);
        ref_group = ref_next_group;
        ref_next_group = (ref_next_group + 1) % NUM_CLS_GROUPS;
        ref_open_pending = 1'b1;
        ref_open_samples = GROUP_RES;
        ref_symbol = int'(group.symbol);
        ref_block = block;
        ref_count = 0;
        ref_job_start = 1'b0;
        fields.cls_open = 1'b1;
        fields.cls_size = VOTE_N_W'(ref_size);
        opens_seen++;
        if (ref_size < int'(cfg.vote_n)) short_groups_seen++;
      end
      fields.cls_group  = CLS_GROUP_W'(ref_group);
      fields.cls_window = ref_count < ref_size;
      window_res_seen += int'(fields.cls_window);
      interference_res++;
      ref_count++;
      expect_cls.push_back(fields);
    end
    ref_job_start = group.last;
  endtask

  function automatic string differences(input re_t got, input re_t want);
    string text;
    text = "";
    if (got.tag !== want.tag) text = {text, " tag"};
    if (got.slot !== want.slot || got.erase !== want.erase || got.nt !== want.nt) begin
      text = {text, " slot, erase or nt"};
    end
    if (got.level_mod !== want.level_mod)
      text = {text, $sformatf(" level_mod %h/%h", got.level_mod, want.level_mod)};
    if (got.ybar !== want.ybar) text = {text, " ybar"};
    if (got.apri !== want.apri) text = {text, $sformatf(" apri %h/%h", got.apri, want.apri)};
    if (got.rbar !== want.rbar || got.weight !== want.weight || got.factor !== want.factor) begin
      text = {text, " rbar, weight or factor"};
    end
    if (got.drop !== want.drop || got.ns !== want.ns) text = {text, " drop or ns"};
    if (got.level_interferer !== want.level_interferer || got.level_index !== want.level_index) begin
      text = {
        text,
        $sformatf(
            " interferers %b/%b %b/%b",
            got.level_interferer,
            want.level_interferer,
            got.level_index,
            want.level_index
        )
      };
    end
    if (got.cls_group !== want.cls_group || got.cls_window !== want.cls_window ||
        got.cls_open !== want.cls_open || got.cls_size !== want.cls_size) begin
      text = {
        text,
        $sformatf(
            " group %0d/%0d window %b/%b open %b/%b size %0d/%0d",
            got.cls_group,
            want.cls_group,
            got.cls_window,
            want.cls_window,
            got.cls_open,
            want.cls_open,
            got.cls_size,
            want.cls_size
        )
      };
    end
    return text;
  endfunction

  function automatic logic [15:0] random_sample(input int kind);
    case (kind)
      0: return 16'($urandom);
      1: return 16'($signed(($urandom % 512)) - 256);
      2: return ($urandom % 2) ? 16'h8000 : 16'h7fff;
      4: return 16'h8000;
      default: return 16'($signed(($urandom % 16384)) - 8192);
    endcase
  endfunction

  // Reference: ybar_k = sat16((sum_{r<NR} F_kr y_r + h) >> s_k)
  function automatic void reference(input qr_out_t group, input rx_t rx, input logic [2:0] nt,
                                    output cplx16_t [MAX_LAYERS-1:0] ybar, output bit saturated);
    int antennas;
    antennas  = group.nr8 ? 8 : 4;
    saturated = 0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      longint acc_re;
      longint acc_im;
      longint half;
      int shift;
      acc_re = 0;
      acc_im = 0;
      for (int r = 0; r < antennas; r++) begin
        longint fr;
        longint fi;
        longint yr;
        longint yi;
        fr = longint'(group.filt[k][r].re);
        fi = longint'(group.filt[k][r].im);
        yr = longint'(rx.y[r].re);
        yi = longint'(rx.y[r].im);
        acc_re += fr * yr - fi * yi;
        acc_im += fr * yi + fi * yr;
      end
      shift  = int'(group.filt_exp[k]);
      half   = (shift == 0) ? 0 : (longint'(1) <<< (shift - 1));
      acc_re = (acc_re + half) >>> shift;
      acc_im = (acc_im + half) >>> shift;
      if (k < int'(nt)) begin
        if (acc_re > 32767 || acc_re < -32768 || acc_im > 32767 || acc_im < -32768) begin
          saturated = 1;
        end
        ybar[k].re = (acc_re > 32767) ? 16'sd32767 : (acc_re < -32768) ? -16'sd32768 : 16'(acc_re);
        ybar[k].im = (acc_im > 32767) ? 16'sd32767 : (acc_im < -32768) ? -16'sd32768 : 16'(acc_im);
      end else begin
        ybar[k] = '0;
      end
    end
  endfunction

  // The reference model must agree with the formula above on the levels in use
  task automatic cross_check(input qr_out_t group, input rx_t rx, input logic [2:0] nt,
                             input cplx16_t [MAX_LAYERS-1:0] ybar, input bit saturated);
    bit [4*32-1:0] model_ybar;
    bit model_saturated;
    dsd_model_rotate(group, rx, nt, model_ybar, model_saturated);
    model_checks++;
    for (int k = 0; k < int'(nt); k++) begin
      if (model_ybar[32*k+:32] != ybar[k]) begin
        $error("tb_rotate: model ybar[%0d] %h, formula %h", k, model_ybar[32*k+:32], ybar[k]);
        errors++;
      end
    end
    if (model_saturated != saturated) begin
      $error("tb_rotate: model saturation %0d, formula %0d", model_saturated, saturated);
      errors++;
    end
  endtask

  // A record as the unpacker hands it over: the job's LLRs of layers below NS
  // in lanes up to each layer's modulation, zero elsewhere, or a filler with
  // missing set. Some records carry junk in the lanes that must not be used.
  function automatic apri_rec_t random_record(input int slot);
    apri_rec_t record;
    job_cfg_t cfg;
    int layers;
    cfg = jp_cfg[slot];
    layers = (cfg.ni != 0) ? int'(cfg.ns) : int'(cfg.nt);
    record = '0;
    record.slot = SLOT_W'(slot);
    if ($urandom % 100 < missing_percent) begin
      record.missing = 1'b1;
      records_missing++;
      return record;
    end
    for (int l = 0; l < layers; l++) begin
      for (int q = 0; q < int'(mod_bits(cfg.mod[l])); q++) begin
        // A zero byte always has sign 0, as the intake converts it
        case ($urandom % 4)
          0: record.llr[l][q].magnitude = 7'(LLR_MAG_MAX);
          1: record.llr[l][q].magnitude = 7'($urandom % 4);
          default: record.llr[l][q].magnitude = 7'($urandom);
        endcase
        record.llr[l][q].sign = (record.llr[l][q].magnitude != 0) && ($urandom % 2);
      end
    end
    if ($urandom % 100 < junk_percent) begin
      records_junk++;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int q = 0; q < BITS_MAX; q++) begin
          if (l >= layers || q >= int'(mod_bits(cfg.mod[l]))) begin
            record.llr[l][q].magnitude = 7'(1 + $urandom % LLR_MAG_MAX);
            record.llr[l][q].sign = 1'($urandom);
          end
        end
      end
    end
    return record;
  endfunction

  // Level k takes the lanes of layer perm[k] below NS, up to its modulation's
  // bits, and every other lane is zero; checked against the model's apri_load
  function automatic apri_t level_order(input apri_rec_t record, input qr_out_t group,
                                        input re_t re);
    apri_t levels;
    bit [$bits(apri_t)-1:0] model_levels;
    levels = '0;
    for (int k = 0; k < int'(re.ns); k++) begin
      for (int q = 0; q < int'(mod_bits(re.level_mod[k])); q++) begin
        levels[k][q] = record.llr[group.perm[k]][q];
      end
    end
    for (int k = 0; k < int'(re.nt); k++) begin
      for (int q = 0; q < BITS_MAX; q++) begin
        if (levels[k][q] == '0 && record.llr[group.perm[k]][q] != '0) begin
          if (k >= int'(re.ns)) interferer_lanes_zeroed++;
          else beyond_bits_zeroed++;
        end
      end
    end
    tb_apri_levels(record, group.perm, int'(re.nt), int'(re.ns), re.level_mod, model_levels);
    model_apri_checks++;
    if (model_levels != levels) begin
      $error("tb_rotate: model level order %h, rule %h", model_levels, levels);
      errors++;
    end
    return levels;
  endfunction

  // One random group and its four REs, queued with their expected records
  task automatic add_group(input int slot, input bit last, input int symbol = -1,
                           input int prb = -1, input int sub = -1, input int fixed_perm = -1);
    qr_out_t group;
    int kind;
    logic [2:0] nt;
    job_cfg_t cfg;
    int order[MAX_LAYERS];
    kind = ($urandom % 64 == 0) ? 4 : $urandom % 4;
    cfg  = jp_cfg[slot];
    if (any_group && cfg.nr8 != previous_nr8) nr_switches++;
    previous_nr8 = cfg.nr8;
    any_group = 1'b1;
    if (kind == 4 && cfg.nr8) widest_groups++;
    nt = cfg.nt;
    group = '0;
    group.slot = SLOT_W'(slot);
    group.last = last;
    group.nr8 = cfg.nr8;
    group.symbol = (symbol < 0) ? SYM_W'($urandom) : SYM_W'(symbol);
    group.prb = (prb < 0) ? PRB_W'($urandom) : PRB_W'(prb);
    group.sub = (sub < 0) ? SUB_W'($urandom % 3) : SUB_W'(sub);
    group.erase = ($urandom % 4 == 0) ? ERASE_W'($urandom) & ~(ERASE_W'(1) << ERASE_NUMERIC) : '0;
    // Modified order in an interference job: desired layers below NS, the
    // interferers above, each part shuffled
    for (int k = 0; k < MAX_LAYERS; k++) order[k] = k;
    if (cfg.ni != 0) begin
      for (int k = int'(cfg.ns) - 1; k > 0; k--) begin
        int j;
        int swap;
        j = $urandom % (k + 1);
        swap = order[k];
        order[k] = order[j];
        order[j] = swap;
      end
      if (cfg.ni == 2 && ($urandom % 2)) begin
        order[cfg.ns]   = int'(cfg.ns) + 1;
        order[cfg.ns+1] = int'(cfg.ns);
      end
    end
    for (int k = 0; k < MAX_LAYERS; k++) begin
      if (fixed_perm >= 0) begin
        group.perm[k] = 2'(fixed_perm >> (2 * k));
      end else begin
        group.perm[k] = (cfg.ni != 0) ? 2'(order[k]) : 2'($urandom);
      end
      if (cfg.ni != 0 && k >= int'(cfg.ns) && k < int'(nt)) group.drop[k] = ($urandom % 3 == 0);
      for (int r = 0; r < (cfg.nr8 ? MAX_RX : RX_PER_BEAT); r++) begin
        group.filt[k][r].re = random_sample(kind);
        group.filt[k][r].im = random_sample(kind);
      end
      case ($urandom % 8)
        0: group.filt_exp[k] = 0;
        1: group.filt_exp[k] = FILT_EXP_W'(30 + $urandom % 34);
        2: group.filt_exp[k] = FILT_EXP_W'(1 + $urandom % 16);
        default: group.filt_exp[k] = FILT_EXP_W'(16 + $urandom % 8);
      endcase
      group.weight[k] = WEIGHT_W'($urandom);
      group.factor[k] = FACTOR_W'($urandom);
    end
    for (int i = 0; i < NUM_RBAR; i++) begin
      group.rbar[i] = cplx16_t'($urandom);
    end
    group_queue.push_back(group);
    for (int e = 0; e < GROUP_RES; e++) begin
      rx_t rx;
      re_t re;
      rob_meta_t meta;
      bit saturated;
      rx = '0;
      rx.slot = SLOT_W'(slot);
      rx.nr8 = cfg.nr8;
      for (int r = 0; r < (cfg.nr8 ? MAX_RX : RX_PER_BEAT); r++) begin
        rx.y[r].re = random_sample(kind);
        rx.y[r].im = random_sample(kind);
      end
      rx_queue.push_back(rx);
      nr4_res += int'(!cfg.nr8);
      nr8_res += int'(cfg.nr8);
      re = '0;
      reference(group, rx, nt, re.ybar, saturated);
      cross_check(group, rx, nt, re.ybar, saturated);
      saturated_count += int'(saturated);
      re.slot = SLOT_W'(slot);
      re.erase = group.erase;
      re.erase[ERASE_NUMERIC] = saturated;
      re.nt = nt;
      re.ns = (cfg.ni != 0) ? cfg.ns : nt;
      re.drop = group.drop;
      for (int k = 0; k < MAX_LAYERS; k++) begin
        if (cfg.ni != 0 && k >= int'(cfg.ns) && k < int'(nt)) begin
          int interferer;
          interferer = int'(group.perm[k]) - int'(cfg.ns);
          re.level_interferer[k] = 1'b1;
          re.level_index[k] = 1'(interferer);
          re.level_mod[k] = finest_of(cfg.cand[interferer]);
        end else begin
          re.level_mod[k] = (k < int'(nt)) ? cfg.mod[group.perm[k]] : MOD_QPSK;
        end
      end
      re.rbar   = group.rbar;
      re.weight = group.weight;
      re.factor = group.factor;
      if (jp_apri_cfg[slot].iterative) begin
        apri_rec_t record;
        record = random_record(slot);
        record_queue.push_back(record);
        records_sent++;
        re.apri = level_order(record, group, re);
        re.erase[ERASE_MISSING] = re.erase[ERASE_MISSING] || record.missing;
      end
      expect_re.push_back(re);
      meta.slot = SLOT_W'(slot);
      meta.last = last && (e == GROUP_RES - 1);
      meta.nt = nt;
      meta.ns = re.ns;
      meta.perm = group.perm;
      meta.layer_mod = jp_cfg[slot].mod;
      expect_meta.push_back(meta);
    end
  endtask

  // Upstream drivers, valid held until ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_rot_valid <= 1'b0;
      inbuf_rot_valid <= 1'b0;
    end else begin
      bit group_fire;
      bit rx_fire;
      group_fire = qr_rot_valid && rot_qr_ready;
      rx_fire = inbuf_rot_valid && rot_inbuf_ready;
      // A group number is spent once the opening channel group's last RE
      // issues, the cycle after its fourth sample is taken. A flush before
      // that leaves the number to the next group.
      if (jp_flush) begin
        if (ref_open_pending) begin
          ref_next_group = (ref_next_group + NUM_CLS_GROUPS - 1) % NUM_CLS_GROUPS;
          flush_cut_opens++;
        end
        ref_open_pending = 1'b0;
      end else if (ref_open_armed) begin
        ref_open_pending = 1'b0;
      end
      ref_open_armed = 1'b0;
      if (rx_fire && !jp_flush && ref_open_pending) begin
        ref_open_samples--;
        ref_open_armed = ref_open_samples == 0;
      end
      if (group_fire) begin
        if (!jp_flush) reference_window(qr_rot_group);
        void'(group_queue.pop_front());
      end
      if (rx_fire) begin
        void'(rx_queue.pop_front());
      end
      if (!qr_rot_valid || group_fire) begin
        qr_rot_valid <= 1'b0;
        if (group_queue.size() != 0 && ($urandom % 100 < valid_percent)) begin
          qr_rot_valid <= 1'b1;
          qr_rot_group <= group_queue[0];
        end
      end
      if (!inbuf_rot_valid || rx_fire) begin
        inbuf_rot_valid <= 1'b0;
        if (rx_queue.size() != 0 && ($urandom % 100 < valid_percent)) begin
          inbuf_rot_valid <= 1'b1;
          inbuf_rot_rx <= rx_queue[0];
        end
      end
      if (discard) begin
        group_queue.delete();
        rx_queue.delete();
        qr_rot_valid <= 1'b0;
        inbuf_rot_valid <= 1'b0;
      end
    end
  end

  // Record stream, independent of the samples, so it can run ahead of them or
  // lag behind, also across a plain job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inbuf_rot_apri_valid <= 1'b0;
    end else begin
      bit record_fire;
      record_fire = inbuf_rot_apri_valid && rot_inbuf_apri_ready;
      if (record_fire) begin
        void'(record_queue.pop_front());
      end
      if (!inbuf_rot_apri_valid || record_fire) begin
        inbuf_rot_apri_valid <= 1'b0;
        if (record_queue.size() != 0 && ($urandom % 100 < record_percent)) begin
          inbuf_rot_apri_valid <= 1'b1;
          inbuf_rot_apri <= record_queue[0];
        end
      end
      if (discard) begin
        record_queue.delete();
        inbuf_rot_apri_valid <= 1'b0;
      end
    end
  end

  // What the record handshake went through
  always @(posedge clk) begin
    if (rst_n && !jp_flush && dut.group_valid_q && !dut.pass_q && dut.credit_ok) begin
      if (dut.group_iterative_q) begin
        if (inbuf_rot_valid && !inbuf_rot_apri_valid) sample_waits++;
        if (!inbuf_rot_valid && inbuf_rot_apri_valid) record_waits++;
        if (!inbuf_rot_apri_valid && dut.apri_level == '0) fifo_empty_waits++;
      end else if (inbuf_rot_apri_valid) begin
        plain_record_offers++;
      end
    end
    if (rst_n && dut.apri_level == APRI_ROTATE_DEPTH) fifo_full_cycles++;
  end

  // Reorder-buffer allocation: next tag on the port, generation flips on wrap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_rot_alloc_tag   <= '0;
      rob_rot_alloc_ready <= 1'b0;
    end else begin
      if (rot_rob_alloc_valid && rob_rot_alloc_ready) begin
        rob_meta_t meta;
        if (jp_flush) begin
          $error("tb_rotate: tag allocated during flush");
          errors++;
        end
        if (expect_meta.size() == 0) begin
          $error("tb_rotate: allocation with nothing expected");
          errors++;
        end else begin
          meta = expect_meta.pop_front();
          if (rot_rob_alloc_meta !== meta) begin
            $error("tb_rotate: allocation %0d meta %h, expected %h", alloc_count,
                   rot_rob_alloc_meta, meta);
            errors++;
          end
        end
        alloc_tags.push_back(rob_rot_alloc_tag);
        alloc_count++;
        rob_rot_alloc_tag <= rob_rot_alloc_tag + 1'b1;
      end
      rob_rot_alloc_ready <= !long_alloc_stall && ($urandom % 100 < alloc_percent);
    end
  end

  // Dispatcher sink
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_rot_ready <= 1'b0;
    end else begin
      if (rot_disp_valid && disp_rot_ready) begin
        re_t expected;
        if (expect_re.size() == 0 || alloc_tags.size() == 0) begin
          $error("tb_rotate: RE with nothing expected");
          errors++;
        end else begin
          expected = expect_re.pop_front();
          expected.tag = alloc_tags.pop_front();
          if (expect_cls.size() == 0) begin
            $error("tb_rotate: RE %0d left before its group was taken", disp_count);
            errors++;
          end else begin
            cls_fields_t fields;
            fields = expect_cls.pop_front();
            expected.cls_group = fields.cls_group;
            expected.cls_window = fields.cls_window;
            expected.cls_open = fields.cls_open;
            expected.cls_size = fields.cls_size;
          end
          if (rot_disp_re !== expected) begin
            $error("tb_rotate: RE %0d differs in%s", disp_count, differences(rot_disp_re, expected
                   ));
            errors++;
          end
        end
        disp_count++;
      end
      disp_rot_ready <= ($urandom % 100 < disp_percent);
    end
  end

  task automatic set_config(input int interference_percent = 0, input int iterative_percent = 0);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      jp_apri_cfg[slot] = '0;
      if (iterative_percent > 0 && ($urandom % 100 < iterative_percent)) begin
        jp_apri_cfg[slot].iterative = 1'b1;
        jp_apri_cfg[slot].scale = APRI_SCALE_W'(1 + $urandom % 255);
      end
      jp_cfg[slot] = '0;
      jp_cfg[slot].nt = 3'(1 + $urandom % MAX_LAYERS);
      for (int l = 0; l < MAX_LAYERS; l++) begin
        jp_cfg[slot].mod[l] = mod_e'($urandom % 4);
      end
      jp_cfg[slot].seq = SEQ_W'($urandom);
      jp_cfg[slot].nr8 = 1'($urandom);
      jp_cfg[slot].prb_count = PRB_W'(1 + $urandom % 24);
      jp_cfg[slot].group_prbs = GROUP_PRBS_W'(1 + $urandom % 26);
      jp_cfg[slot].vote_n = VOTE_N_W'(1 + $urandom % VOTE_N_MAX);
      if ($urandom % 100 < interference_percent) begin
        jp_cfg[slot].nt = 3'(2 + $urandom % (MAX_LAYERS - 1));
        jp_cfg[slot].ni = 2'(1 + $urandom % ((jp_cfg[slot].nt > 2) ? NI_MAX : 1));
        jp_cfg[slot].ns = jp_cfg[slot].nt - 3'(jp_cfg[slot].ni);
        jp_cfg[slot].order_modified = 1'b1;
        for (int i = 0; i < NI_MAX; i++) begin
          do begin jp_cfg[slot].cand[i] = 4'($urandom);
              end while ($countones(jp_cfg[slot].cand[i]) < 2);
        end
      end
    end
  endtask

  // One job of whole symbols in stream order
  task automatic add_job(input int slot, input int symbols);
    int prbs;
    prbs = int'(jp_cfg[slot].prb_count);
    for (int symbol = 0; symbol < symbols; symbol++) begin
      for (int prb = 0; prb < prbs; prb++) begin
        for (int sub = 0; sub < GROUPS_PER_PRB; sub++) begin
          add_group(slot, symbol == symbols - 1 && prb == prbs - 1 && sub == GROUPS_PER_PRB - 1,
                    symbol, prb, sub);
        end
      end
    end
  endtask

  // Slot 0 runs the interference job under test, slot 1 a plain or
  // interference job between its two runs
  task automatic window_batch(input int group_prbs, input int prb_count, input int vote_n);
    set_config(50);
    jp_cfg[0].prb_count = PRB_W'(prb_count);
    jp_cfg[0].group_prbs = GROUP_PRBS_W'(group_prbs);
    jp_cfg[0].vote_n = VOTE_N_W'(vote_n);
    jp_cfg[0].nt = 3'(2 + $urandom % (MAX_LAYERS - 1));
    jp_cfg[0].ni = 2'(1 + $urandom % ((jp_cfg[0].nt > 2) ? NI_MAX : 1));
    jp_cfg[0].ns = jp_cfg[0].nt - 3'(jp_cfg[0].ni);
    jp_cfg[0].cand = {4'b1010, 4'b0111};
    jp_cfg[1].prb_count = PRB_W'(1 + $urandom % 4);
    add_job(0, 2);
    add_job(1, 1);
    add_job(0, 1);
    wait_drained("window batch");
  endtask

  task automatic wait_drained(input string what);
    int guard;
    guard = 0;
    while (expect_re.size() != 0 || !rot_idle || group_queue.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) begin
        $fatal(1, "tb_rotate: %s did not drain (%0d REs left)", what, expect_re.size());
      end
    end
    if (expect_cls.size() != 0) begin
      $error("tb_rotate: %s left %0d window records", what, expect_cls.size());
      errors++;
      expect_cls.delete();
    end
  endtask

  // Every order of NT layers as packed 2-bit levels, desired layers below NS
  // when NS < NT as the modified order keeps them; levels at or above NT random
  function automatic void permutations(input int nt, input int ns, ref int perms[$]);
    perms.delete();
    for (int code = 0; code < (1 << (2 * nt)); code++) begin
      bit ok;
      bit [MAX_LAYERS-1:0] seen;
      int perm;
      ok   = 1'b1;
      seen = '0;
      for (int k = 0; k < nt; k++) begin
        int layer;
        layer = (code >> (2 * k)) & 3;
        if (layer >= nt || seen[layer] || ((k < ns) != (layer < ns))) ok = 1'b0;
        else seen[layer] = 1'b1;
      end
      if (ok) begin
        perm = code;
        for (int k = nt; k < MAX_LAYERS; k++) perm |= int'($urandom % 4) << (2 * k);
        perms.push_back(perm);
      end
    end
  endfunction

  // One job per slot, each with one group per order. Slot 0 takes modulation
  // mix mix and slot 1 mix + 1, counted over the desired layers
  task automatic permutation_batch(input int nt, input int ni, input int mix);
    int perms[$];
    int ns;
    ns = nt - ni;
    set_config((ni != 0) ? 100 : 0, 100);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      jp_cfg[slot].nt = 3'(nt);
      if (ni == 0) begin
        jp_cfg[slot].ni = '0;
        jp_cfg[slot].ns = '0;
      end else begin
        jp_cfg[slot].ni = 2'(ni);
        jp_cfg[slot].ns = 3'(ns);
      end
      for (int l = 0; l < ns; l++) begin
        jp_cfg[slot].mod[l] = mod_e'(((mix + slot) >> (2 * l)) & 3);
      end
    end
    // Groups in stream order within one symbol, so that windows stay legal
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      permutations(nt, ns, perms);
      jp_cfg[slot].prb_count = PRB_W'((perms.size() + GROUPS_PER_PRB - 1) / GROUPS_PER_PRB);
      foreach (perms[i]) begin
        add_group(slot, i == perms.size() - 1, 0, i / GROUPS_PER_PRB, i % GROUPS_PER_PRB, perms[i]);
        perm_groups++;
      end
    end
    wait_drained("permutation batch");
  endtask

  // Traffic of n groups over both slots, jobs of random length, the last one
  // cut short so that the next job starts after a job end
  task automatic add_traffic(input int groups);
    int slot;
    int left;
    slot = 0;
    left = 1 + $urandom % 12;
    for (int g = 0; g < groups; g++) begin
      left--;
      if (g == groups - 1) left = 0;
      add_group(slot, left == 0);
      if (left == 0) begin
        slot = 1 - slot;
        left = 1 + $urandom % 12;
      end
    end
  endtask

  initial begin
    int start_cycle;
    int rate_res;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    alloc_count = 0;
    disp_count = 0;
    saturated_count = 0;
    model_checks = 0;
    ref_job_start = 1'b1;
    ref_next_group = 0;
    ref_open_pending = 1'b0;
    ref_open_armed = 1'b0;
    ref_open_samples = 0;
    flush_cut_opens = 0;
    ref_group = 0;
    ref_symbol = 0;
    ref_block = 0;
    ref_count = 0;
    ref_size = 0;
    opens_seen = 0;
    window_res_seen = 0;
    short_groups_seen = 0;
    interference_res = 0;
    cut_windows = 0;
    record_percent = 100;
    junk_percent = 0;
    missing_percent = 0;
    records_sent = 0;
    records_missing = 0;
    records_junk = 0;
    model_apri_checks = 0;
    interferer_lanes_zeroed = 0;
    beyond_bits_zeroed = 0;
    sample_waits = 0;
    record_waits = 0;
    plain_record_offers = 0;
    fifo_full_cycles = 0;
    fifo_empty_waits = 0;
    flushes_with_records = 0;
    perm_groups = 0;
    nr4_res = 0;
    nr8_res = 0;
    nr_switches = 0;
    widest_groups = 0;
    previous_nr8 = 1'b0;
    any_group = 1'b0;
    jp_flush = 1'b0;
    discard = 1'b0;
    long_alloc_stall = 1'b0;
    valid_percent = 100;
    alloc_percent = 100;
    disp_percent = 100;
    set_config();
    // An explicit falling edge, so that reset acts from any initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Full rate: four REs per group in at most eight cycles, with the two
    // slots at different NR so that groups of both come back to back
    jp_cfg[0].nr8 = 1'b1;
    jp_cfg[1].nr8 = 1'b0;
    add_traffic(64);
    @(posedge clk);
    start_cycle = int'(cycle);
    wait_drained("full-rate traffic");
    rate_res = disp_count;
    $display("tb_rotate: %0d REs in %0d cycles at full rate", rate_res, int'(cycle) - start_cycle);
    if ((int'(cycle) - start_cycle) > 2 * rate_res + 40) begin
      $error("tb_rotate: slower than one RE every two cycles");
      errors++;
    end

    // Random traffic and backpressure
    for (int round = 0; round < 4; round++) begin
      set_config();
      valid_percent = 30 + $urandom % 71;
      alloc_percent = 20 + $urandom % 81;
      disp_percent  = 20 + $urandom % 81;
      add_traffic(RANDOM_GROUPS / 4);
      repeat ($urandom % 200) @(posedge clk);
      long_alloc_stall = 1'b1;
      repeat (300) @(posedge clk);
      long_alloc_stall = 1'b0;
      wait_drained("random traffic");
    end

    // Window tracking over G, PRB_COUNT and N, with groups shorter than N,
    // PRB counts that are not a multiple of G and symbol boundaries
    valid_percent = 100;
    alloc_percent = 100;
    disp_percent  = 100;
    for (int group_prbs = 1; group_prbs <= 8; group_prbs++) begin
      for (int prb_count = 1; prb_count <= 7; prb_count++) begin
        window_batch(group_prbs, prb_count, 1 + $urandom % VOTE_N_MAX);
      end
    end
    for (int prb_count = 1; prb_count <= 7; prb_count++) begin
      window_batch(MAX_PRBS, prb_count, VOTE_N_MAX);
      window_batch(12, prb_count, 1 + $urandom % VOTE_N_MAX);
    end
    for (int vote_n = 1; vote_n <= VOTE_N_MAX; vote_n++) begin
      window_batch(1 + $urandom % 8, 1 + $urandom % 8, vote_n);
    end

    // Interference and plain jobs under backpressure
    for (int round = 0; round < 4; round++) begin
      set_config(70);
      valid_percent = 30 + $urandom % 71;
      alloc_percent = 20 + $urandom % 81;
      disp_percent  = 20 + $urandom % 81;
      for (int job = 0; job < 6; job++) begin
        add_job(job % 2, 1 + $urandom % 2);
      end
      wait_drained("interference traffic");
    end

    // Flush with REs in every stage, inside interference jobs' windows
    for (int round = 0; round < 6; round++) begin
      valid_percent = 100;
      alloc_percent = 60;
      disp_percent  = 40;
      if (round < 3) begin
        set_config();
        add_traffic(40);
      end else begin
        set_config(100);
        add_job(0, 2);
        add_job(1, 2);
      end
      repeat (20 + $urandom % 60) @(posedge clk);
      jp_flush <= 1'b1;
      discard  <= 1'b1;
      @(posedge clk);
      discard <= 1'b0;
      expect_re.delete();
      expect_meta.delete();
      alloc_tags.delete();
      expect_cls.delete();
      ref_job_start = 1'b1;
      repeat (2 + $urandom % 10) @(posedge clk);
      while (!rot_idle) begin
        @(posedge clk);
      end
      jp_flush <= 1'b0;
      @(posedge clk);
      if (round < 3) begin
        add_traffic(30);
      end else begin
        add_job(1, 1);
        add_job(0, 1);
      end
      wait_drained("traffic after flush");
    end

    // Iterative jobs at full rate: records taken with their samples
    valid_percent = 100;
    alloc_percent = 100;
    disp_percent  = 100;
    set_config(0, 100);
    add_traffic(64);
    @(posedge clk);
    start_cycle = int'(cycle);
    rate_res = disp_count;
    wait_drained("iterative traffic at full rate");
    rate_res = disp_count - rate_res;
    $display("tb_rotate: %0d iterative REs in %0d cycles at full rate", rate_res,
             int'(cycle) - start_cycle);
    if ((int'(cycle) - start_cycle) > 2 * rate_res + 40) begin
      $error("tb_rotate: iterative REs slower than one every two cycles");
      errors++;
    end

    // Level order for every order of the layers and every modulation mix of
    // the desired layers, with junk in the lanes that must stay unused
    junk_percent = 30;
    missing_percent = 4;
    for (int nt = 1; nt <= MAX_LAYERS; nt++) begin
      for (int mix = 0; mix < (1 << (2 * nt)); mix += 2) begin
        permutation_batch(nt, 0, mix);
      end
    end
    for (int nt = 2; nt <= MAX_LAYERS; nt++) begin
      for (int ni = 1; ni <= NI_MAX && ni < nt; ni++) begin
        for (int mix = 0; mix < (1 << (2 * (nt - ni))); mix += 2) begin
          permutation_batch(nt, ni, mix);
        end
      end
    end

    // Records against backpressure: allocation stalls fill the record FIFO,
    // and late records leave samples waiting with the FIFO empty
    for (int round = 0; round < 6; round++) begin
      set_config(30, 100);
      valid_percent  = 30 + $urandom % 71;
      record_percent = (round % 2 == 0) ? 10 + $urandom % 30 : 50 + $urandom % 51;
      alloc_percent  = 20 + $urandom % 81;
      disp_percent   = 20 + $urandom % 81;
      for (int job = 0; job < 4; job++) add_job(job % 2, 1);
      repeat ($urandom % 200) @(posedge clk);
      long_alloc_stall = 1'b1;
      repeat (300) @(posedge clk);
      long_alloc_stall = 1'b0;
      wait_drained("records under backpressure");
    end

    // Plain and iterative jobs in the two slots, plain or interference, with
    // the next iterative job's records offered during plain jobs
    for (int round = 0; round < 6; round++) begin
      set_config(40);
      jp_apri_cfg[round%2].iterative = 1'b1;
      jp_apri_cfg[round%2].scale = APRI_SCALE_W'(1 + $urandom % 255);
      valid_percent = 30 + $urandom % 71;
      record_percent = 100;
      alloc_percent = 20 + $urandom % 81;
      disp_percent = 20 + $urandom % 81;
      for (int job = 0; job < 6; job++) add_job(job % 2, 1);
      wait_drained("plain and iterative jobs");
    end

    // Flush with records in the FIFO and in flight on the record stream
    for (int round = 0; round < 6; round++) begin
      valid_percent  = 100;
      record_percent = 60 + $urandom % 41;
      alloc_percent  = 30;
      disp_percent   = 30;
      set_config((round < 3) ? 0 : 100, 100);
      add_job(0, 1);
      add_job(1, 1);
      repeat (20 + $urandom % 60) @(posedge clk);
      if (dut.apri_level != '0) flushes_with_records++;
      jp_flush <= 1'b1;
      discard  <= 1'b1;
      @(posedge clk);
      discard <= 1'b0;
      expect_re.delete();
      expect_meta.delete();
      alloc_tags.delete();
      expect_cls.delete();
      ref_job_start = 1'b1;
      repeat (2 + $urandom % 10) @(posedge clk);
      while (!rot_idle) begin
        @(posedge clk);
      end
      jp_flush <= 1'b0;
      @(posedge clk);
      alloc_percent = 100;
      disp_percent  = 100;
      add_job(1, 1);
      add_job(0, 1);
      wait_drained("iterative traffic after flush");
    end

    if (records_sent == 0 || records_missing == 0 || records_junk == 0 ||
        model_apri_checks != records_sent || interferer_lanes_zeroed == 0 ||
        beyond_bits_zeroed == 0) begin
      $error("tb_rotate: record cases not reached (%0d records, %0d missing, %0d with junk)",
             records_sent, records_missing, records_junk);
      errors++;
    end
    if (sample_waits == 0 || record_waits == 0 || plain_record_offers == 0 ||
        fifo_full_cycles == 0 || fifo_empty_waits == 0 || flushes_with_records == 0) begin
      $error("tb_rotate: record handshake cases not reached (%0d %0d %0d %0d %0d %0d)",
             sample_waits, record_waits, plain_record_offers, fifo_full_cycles, fifo_empty_waits,
             flushes_with_records);
      errors++;
    end
    if (opens_seen < 500 || short_groups_seen == 0 || window_res_seen == 0 || cut_windows == 0 ||
        window_res_seen == interference_res) begin
      $error("tb_rotate: window cases not reached (%0d opens, %0d short groups)", opens_seen,
             short_groups_seen);
      errors++;
    end
    if (saturated_count == 0) begin
      $error("tb_rotate: no saturated RE was generated");
      errors++;
    end
    if (nr4_res == 0 || nr8_res == 0 || nr_switches < 10 || widest_groups == 0) begin
      $error("tb_rotate: NR cases not reached (%0d REs at NR = 8, %0d NR changes, %0d widest)",
             nr8_res, nr_switches, widest_groups);
      errors++;
    end
    if (errors == 0) begin
      $display("tb_rotate: %0d REs checked, %0d saturated, %0d agreed with the model", disp_count,
               saturated_count, model_checks);
      $display(
          "tb_rotate: %0d REs at NR = 8, %0d changes of NR between groups, %0d groups of -32768 at NR = 8",
          nr8_res, nr_switches, widest_groups);
      $display(
          "tb_rotate: %0d groups opened, %0d shorter than N, %0d after a flush inside a window, %0d openings cut by a flush",
          opens_seen, short_groups_seen, cut_windows, flush_cut_opens);
      $display("tb_rotate: %0d of %0d interference REs in a window", window_res_seen,
               interference_res);
      $display(
          "tb_rotate: %0d records (%0d missing, %0d with junk), %0d agreed with the model, %0d groups over every order",
          records_sent, records_missing, records_junk, model_apri_checks, perm_groups);
      $display("tb_rotate: lanes zeroed: %0d on interferer levels, %0d beyond a level's bits",
               interferer_lanes_zeroed, beyond_bits_zeroed);
      $display(
          "tb_rotate: %0d samples waited for a record, %0d records for a sample, %0d of those with the FIFO empty",
          sample_waits, record_waits, fifo_empty_waits);
      $display(
          "tb_rotate: %0d records offered during plain jobs, %0d cycles with the FIFO full, %0d flushes with records held",
          plain_record_offers, fifo_full_cycles, flushes_with_records);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_rotate: %0d errors", errors);
    end
    $finish;
  end

endmodule
