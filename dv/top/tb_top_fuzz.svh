// Fuzz test of tb_top: random jobs, faults and events against the job-level model

localparam int FUZZ_TIMEOUT = 1000;
localparam int FUZZ_STALL = FUZZ_TIMEOUT + 400;
localparam longint FUZZ_BATCH_LIMIT = 400_000;
localparam longint FUZZ_DRAIN_LIMIT = 50_000;
localparam int FUZZ_MAX_DUMPS = 12;
localparam int FUZZ_INTF_PERCENT = 50;
localparam int FUZZ_APRI_PERCENT = 30;
localparam int FUZZ_NR8_PERCENT = 40;
localparam int FUZZ_NR_MISMATCH_PERCENT = 6;

typedef struct {
  logic [AXIS_W-1:0] data;
  logic [AXIS_BYTES-1:0] keep;
  logic [AXIS_LLRS-1:0] user;
  logic last;
} fuzz_beat_t;

typedef fuzz_beat_t fuzz_packet_t[$];

// One run of a descriptor through the block
class fuzz_run;
  tb_job job;
  int model_index;
  int ring_index;
  logic [AXI_ADDR_W-1:0] ring_base;
  bit tb_reject;
  bit rerun;
  string faults = "";
  logic [31:0] desc[16];

  // packets as sent, with stale or newer packets ahead of the job's own
  beat_t chan_before[$];
  beat_t rx_before[$];
  beat_t chan_clean[$];
  beat_t rx_clean[$];
  // a stale a-priori packet ahead of the job's own, and a stray packet sent while a plain job runs
  beat_t apri_before[$];
  beat_t apri_stray[$];

  // what the stimulus says about each RE
  bit framing;
  bit nr_mismatch;
  bit must_erase[];
  bit shifted[];
  bit damaged;
  bit chan_touched;
  bit rx_touched;
  bit apri_touched;
  bit resent;
  // the job looks past its own packet for the next start bit on that stream
  bit waits_chan;
  bit waits_rx;
  bit waits_apri;
  int stall_unit = -1;
  bit timeout_declared;
  bit timeout_end;

  // a failed status write of another job: this one ran in the table and left without a status
  bit no_status;

  // code that the interface chapter's table of lost packets gives, -1 outside such a run
  int table_code = -1;

  // results
  bit has_write;
  logic [127:0] status;
  logic [1:0] resp;
  bit failed;
endclass

fuzz_run fuzz_runs[$];
int fuzz_next_check = 0;
int fuzz_status_ptr = 0;
int fuzz_log_pos = 0;
int fuzz_sink_pos = 0;
fuzz_beat_t fuzz_open[$];
fuzz_packet_t fuzz_packets[$];
bit fuzz_feed = 0;
logic [AXI_ADDR_W-1:0] fuzz_ring_base = RING_BASE;
int fuzz_ring_size = RING_SIZE;
bit fuzz_trace = 0;
bit fuzz_abort_written = 0;
// service timing draws apart from the stimulus, so that a change of timing
// leaves the jobs of a seed as they were
tb_rng fuzz_wait_rng;

// Results and event counts
int fuzz_checked = 0;
int fuzz_by_code[16];
int fuzz_hangs = 0;
int fuzz_unflagged = 0;
int fuzz_abandoned = 0;
int fuzz_rule_only = 0;
int fuzz_dumps = 0;
int fuzz_failed_runs = 0;
int fuzz_drawn = 0;
int fuzz_batches = 0;
int fuzz_stale_turn = 0;
int fuzz_intf_drawn = 0;
int fuzz_intf_checked = 0;
int fuzz_apri_drawn = 0;
int fuzz_apri_checked = 0;
int fuzz_apri_turn = 0;
int fuzz_apri_age_turn = 0;
int fuzz_nr8_drawn = 0;
int fuzz_cut_turn = 0;
int fuzz_reset_turn = 0;
int fuzz_nr8_checked = 0;
// Jobs drawn plain only. A run of lost packets holds up a job while the sender
// sends on, so an a-priori packet more than W jobs ahead of it would be
// dropped as stale, which the table of lost packets does not foresee.
bit fuzz_plain_only = 0;
int fuzz_packet_only = 0;
int fuzz_reset_cut = 0;
longint fuzz_llrs_compared = 0;
int fuzz_resent = 0;
int fuzz_resent_framing = 0;
// Lost packets in a row: runs drawn by k, recoveries by the host, codes against the table
int fuzz_lost_runs[int];
int fuzz_lost_recovered = 0;
int fuzz_lost_table_fails = 0;
// Beats the block had taken when the table emptied after a failed status write
int fuzz_empty_chan_taken = -1;
int fuzz_empty_rx_taken = -1;
int fuzz_events[string];

// The model follows the block's input cycle by cycle: the job that judges a
// held start beat ends in that cycle, and it counts the input time-out with
// the drain allowances from the READYs seen at the ports, through an abort as
// well. The count is off after a failed status write until the host has sent
// the jobs again, because the host cannot see the cycle in which the table
// emptied.
bit fuzz_abort_batch = 0;  // the batch before had an abort
bit fuzz_abort_near = 0;  // this batch or the one before has an abort
int fuzz_abort_timeouts = 0;
bit fuzz_write_failed = 0;
bit fuzz_fetch_failed = 0;
fuzz_run fuzz_timeout_run = null;

// A packet whose start the block took and whose TLAST it has not, per stream
bit fuzz_chan_open = 0;
bit fuzz_rx_open = 0;
bit fuzz_apri_open = 0;

// Register write in progress, for the cycle of CTRL.ABORT
bit fuzz_aw_taken = 0;
bit fuzz_w_taken = 0;
logic [AXIL_ADDR_W-1:0] fuzz_aw_addr;
logic [AXIL_DATA_W-1:0] fuzz_w_data;
logic [3:0] fuzz_w_strb;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    fuzz_chan_open = 0;
    fuzz_rx_open = 0;
    fuzz_apri_open = 0;
    fuzz_aw_taken  = 0;
    fuzz_w_taken   = 0;
  end else if (fuzz_feed) begin
    int expired;
    bit abort_now;
    if (fuzz_trace && s_axis_chan_tvalid && s_axis_chan_tready &&
        (s_axis_chan_tuser[0] || s_axis_chan_tlast)) begin
      $display("fuzz %0d: chan beat start %0d last %0d seq %0d", cycle, s_axis_chan_tuser[0],
               s_axis_chan_tlast, s_axis_chan_tdata[63:48]);
    end
    if (fuzz_trace && s_axis_rx_tvalid && s_axis_rx_tready &&
        (s_axis_rx_tuser[0] || s_axis_rx_tlast)) begin
      $display("fuzz %0d: rx beat start %0d last %0d seq %0d", cycle, s_axis_rx_tuser[0],
               s_axis_rx_tlast, s_axis_rx_tuser[16:1]);
    end
    if (s_axis_chan_tvalid && s_axis_chan_tready) begin
      dsd_model_pkg::dsd_model_push_chan(s_axis_chan_tdata, s_axis_chan_tlast, s_axis_chan_tuser);
      fuzz_chan_open = !s_axis_chan_tlast;
    end
    if (fuzz_trace && s_axis_apri_tvalid && s_axis_apri_tready &&
        (s_axis_apri_tuser[0] || s_axis_apri_tlast)) begin
      $display("fuzz %0d: apri beat start %0d last %0d seq %0d", cycle, s_axis_apri_tuser[0],
               s_axis_apri_tlast, s_axis_apri_tuser[16:1]);
    end
    if (s_axis_rx_tvalid && s_axis_rx_tready) begin
      dsd_model_pkg::dsd_model_push_rx(s_axis_rx_tdata, s_axis_rx_tlast, s_axis_rx_tuser);
      fuzz_rx_open = !s_axis_rx_tlast;
    end
    if (s_axis_apri_tvalid && s_axis_apri_tready) begin
      dsd_model_pkg::dsd_model_push_apri(s_axis_apri_tdata, s_axis_apri_tlast, s_axis_apri_tuser);
      fuzz_apri_open = !s_axis_apri_tlast;
    end

    // The abort starts at the edge that completes the CTRL write, after the beats taken there
    if (s_axil_awvalid && s_axil_awready) begin
      fuzz_aw_taken = 1;
      fuzz_aw_addr  = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      fuzz_w_taken = 1;
      fuzz_w_data  = s_axil_wdata;
      fuzz_w_strb  = s_axil_wstrb;
    end
    abort_now = 0;
    if (fuzz_aw_taken && fuzz_w_taken) begin
      abort_now = fuzz_aw_addr[11:2] == REG_CTRL[11:2] && fuzz_w_strb[0] && fuzz_w_data[1];
      fuzz_aw_taken = 0;
      fuzz_w_taken = 0;
    end
    if (abort_now) begin
      dsd_model_pkg::dsd_model_abort_input(dsd_model_pkg::dsd_model_running());
      if (fuzz_trace) begin
        $display("fuzz %0d: model abort at run %0d", cycle, dsd_model_pkg::dsd_model_running());
      end
    end

    if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) fuzz_fetch_failed = 1;
    if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) begin
      if (fuzz_fetch_failed && !fuzz_write_failed) fuzz_steps::fuzz_note("fetch_then_write_error");
      fuzz_write_failed = 1;
    end
    expired = dsd_model_pkg::dsd_model_cycle(s_axis_chan_tready, s_axis_rx_tready, s_axis_apri_tready,
                                             !fuzz_write_failed);
    if (expired >= 0 && expired < fuzz_runs.size()) begin
      fuzz_runs[expired].timeout_declared = 1;
      fuzz_steps::fuzz_note("input_timeout");
      if (fuzz_abort_near) begin
        fuzz_abort_timeouts++;
        fuzz_steps::fuzz_note("input_timeout_near_abort");
      end
      if (fuzz_trace) $display("fuzz %0d: model time-out of run %0d", cycle, expired);
    end
  end
end

// The helpers are static methods of one class, which Verilator compiles once
// instead of inlining them at every call.
class fuzz_steps;
  static function void fuzz_note(string name);
    if (fuzz_events.exists(name)) fuzz_events[name]++;
    else fuzz_events[name] = 1;
  endfunction

  static function int fuzz_count(string name);
    return fuzz_events.exists(name) ? fuzz_events[name] : 0;
  endfunction

  // Events whose name contains a part, for the data kinds drawn in pairs
  static function int fuzz_count_part(string part);
    int total;
    total = 0;
    foreach (fuzz_events[name]) begin
      for (int i = 0; i + part.len() <= name.len(); i++) begin
        if (name.substr(i, i + part.len() - 1) == part) begin
          total += fuzz_events[name];
          break;
        end
      end
    end
    return total;
  endfunction

  // Descriptor fields

  static function void fuzz_shape(tb_job job);
    job.nt = rng.range(1, 4);
    job.ns = job.nt;
    job.ni = 0;
    foreach (job.mod[l]) job.mod[l] = rng.range(0, 3);
    job.order = rng.range(0, 1);
    job.cand = rng.range(0, 255);
    job.sym_count = rng.chance(75) ? 1 : rng.range(2, 4);
    job.sym_first = rng.chance(10) ? 14 - job.sym_count : rng.range(0, 14 - job.sym_count);
    job.prb_count = rng.chance(50) ? rng.range(1, 3) : rng.range(1, 8);
    case (rng.range(
        0, 9
    ))
      0: job.prb_first = 273 - job.prb_count;
      1: job.prb_first = 0;
      default: job.prb_first = rng.range(0, 273 - job.prb_count);
    endcase
    case (rng.range(
        0, 9
    ))
      0, 1: job.t1 = job.nt;
      2, 3, 4, 5: job.t1 = rng.range(job.nt, 40);
      default: job.t1 = rng.range(job.nt, 255);
    endcase
    foreach (job.b[l]) job.b[l] = (l < job.nt) ? rng.range(1, 8) : rng.range(0, 15);
    case (rng.range(
        0, 9
    ))
      0: job.llr_scale = 1;
      1: job.llr_scale = 255;
      default: job.llr_scale = rng.range(1, 255);
    endcase
    case (rng.range(
        0, 9
    ))
      0: job.lmax = 1;
      1, 2: job.lmax = rng.range(1, 256);
      3: job.lmax = 65535;
      default: job.lmax = rng.range(64, 64 * 64);
    endcase
    job.vote_n = rng.range(0, 255);
    job.vbias = rng.range(0, 255);
    job.group_prbs = rng.range(0, 511);
    job.nr = rng.chance(FUZZ_NR8_PERCENT) ? 8 : 4;
    if (rng.chance(FUZZ_INTF_PERCENT)) fuzz_shape_intf(job);
    if (!fuzz_plain_only && rng.chance(FUZZ_APRI_PERCENT)) begin
      job.apri = 1;
      case (rng.range(
          0, 9
      ))
        0: job.apri_scale = 1;
        1: job.apri_scale = 255;
        2, 3: job.apri_scale = 64;
        default: job.apri_scale = rng.range(1, 255);
      endcase
    end
  endfunction

  // Interference mode within the interface chapter's limits
  static function void fuzz_shape_intf(tb_job job);
    int cand[NI_MAX];
    job.ni = rng.range(1, 2);
    job.ns = rng.range(1, MAX_LAYERS - job.ni);
    job.nt = job.ns + job.ni;
    foreach (cand[i]) begin
      do cand[i] = rng.range(0, 15); while (i < job.ni && set_size(cand[i]) < 2);
    end
    job.cand = cand[0] | (cand[1] << 4);
    case (rng.range(
        0, 9
    ))
      0: job.vote_n = 1;
      1: job.vote_n = 64;
      2, 3: job.vote_n = rng.range(1, 4);
      default: job.vote_n = rng.range(4, 32);
    endcase
    case (rng.range(
        0, 9
    ))
      0: job.vbias = 0;
      1: job.vbias = 255;
      2: job.vbias = rng.range(0, 255);
      default: job.vbias = rng.range(0, 12);
    endcase
    case (rng.range(
        0, 9
    ))
      0: job.group_prbs = 1;
      1: job.group_prbs = 273;
      2: job.group_prbs = job.prb_count;
      default: job.group_prbs = rng.range(1, job.prb_count + 1);
    endcase
    case (rng.range(
        0, 9
    ))
      0, 1: job.t1 = job.nt;
      2, 3, 4, 5: job.t1 = rng.range(job.nt, 40);
      default: job.t1 = rng.range(job.nt, 255);
    endcase
    foreach (job.b[l]) job.b[l] = (l >= job.ni && l < job.nt) ? rng.range(1, 8) : rng.range(0, 15);

    // the budget keeps room for two descents, and sometimes sits right on it
    if (job.t1 + job.t2() < 2 * job.nt || (rng.chance(10) && 2 * job.nt - job.t2() >= job.nt)) begin
      job.t1 = 2 * job.nt - job.t2();
    end
  endfunction

  // One field out of its range, set after the packets are built so that they
  // keep a sane length whatever the descriptor claims. The last four cases
  // are fields that NI = 0 leaves unused, which must not reject the job.
  static function void fuzz_malform(fuzz_run run);
    tb_job job;
    string field;
    int choice;
    job = run.job;
    if (job.apri && rng.chance(10)) begin
      job.apri_scale = 0;
      fuzz_note("desc_APRI_SCALE");
      run.faults = {run.faults, " desc:APRI_SCALE"};
      return;
    end
    choice = rng.range(0, 19);
    if (job.ni > 0 && (choice inside {[5 : 6], [15 : 18]})) begin
      fuzz_malform_intf(run, choice);
      return;
    end
    case (choice)
      0: begin
        job.nt = rng.chance(50) ? 0 : rng.range(5, 7);
        field  = "NT";
      end
      1: begin
        job.ns = (rng.chance(50) || job.nt == 4) ? 0 : rng.range(job.nt + 1, 7);
        field  = "NS";
      end
      2, 3: begin
        job.ni = rng.range(1, 3);
        job.ns = (rng.chance(70) && job.nt > job.ni) ? job.nt - job.ni : job.nt;
        field  = "NI";
      end
      4: begin
        job.t1 = rng.range(0, job.nt - 1);
        field  = "T1";
      end
      5, 6: begin
        job.b[rng.range(0, job.nt-1)] = rng.chance(30) ? 0 : rng.range(9, 15);
        field = "B";
      end
      7: begin
        job.llr_scale = 0;
        field = "LLR_SCALE";
      end
      8: begin
        job.lmax = 0;
        field = "LMAX";
      end
      9: begin
        job.sym_first = rng.range(14, 15);
        field = "SYM_FIRST";
      end
      10: begin
        job.sym_count = rng.chance(50) ? 0 : 15;
        field = "SYM_COUNT";
      end
      11: begin
        job.sym_first = rng.range(1, 13);
        job.sym_count = rng.range(15 - job.sym_first, 14);
        field = "SYM_SUM";
      end
      12: begin
        job.prb_first = rng.range(273, 511);
        field = "PRB_FIRST";
      end
      13: begin
        job.prb_count = rng.chance(50) ? 0 : rng.range(274, 511);
        field = "PRB_COUNT";
      end
      14: begin
        job.prb_first = rng.range(1, 272);
        job.prb_count = rng.range(274 - job.prb_first, 273);
        field = "PRB_SUM";
      end
      15: begin
        job.vote_n = rng.chance(50) ? 0 : rng.range(65, 255);
        field = "N_UNUSED";
      end
      16: begin
        job.group_prbs = rng.chance(50) ? 0 : rng.range(274, 511);
        field = "G_UNUSED";
      end
      17: begin
        job.cand = 0;
        field = "CAND_UNUSED";
      end
      18: begin
        if (job.nt < 4) job.b[3] = rng.chance(50) ? 0 : rng.range(9, 15);
        field = "B_UNUSED";
      end
      default: begin
        // the packets stay as built, at either NR
        job.nr_code = rng.range(2, 3);
        field = "NR";
      end
    endcase
    fuzz_note({"desc_", field});
    run.faults = {run.faults, " desc:", field};
  endfunction

  // Fields of interference mode out of range. I_B_UNUSED breaks the b_i of
  // an interferer level, which the budget ignores, so it must not reject.
  static function void fuzz_malform_intf(fuzz_run run, int choice);
    tb_job job;
    string field;
    int interferer;
    job = run.job;
    interferer = rng.range(0, job.ni - 1);
    case (choice)
      5: begin
        job.b[rng.range(job.ni, job.nt - 1)] = rng.chance(30) ? 0 : rng.range(9, 15);
        field = "I_B";
      end
      6: begin
        job.b[interferer] = rng.chance(30) ? 0 : rng.range(9, 15);
        field = "I_B_UNUSED";
      end
      15: begin
        job.vote_n = rng.chance(50) ? 0 : rng.range(65, 255);
        field = "I_N";
      end
      16: begin
        job.group_prbs = rng.chance(50) ? 0 : rng.range(274, 511);
        field = "I_G";
      end
      17: begin
        int set;
        set = rng.chance(30) ? 0 : (1 << rng.range(0, 3));
        job.cand = (job.cand & ~(15 << (4 * interferer))) | (set << (4 * interferer));
        field = "I_CAND";
      end
      default: begin
        // T1 = NT with b = 1 misses 2·NT only where NS(NS + 1)/2 < NT
        if (job.ns * (job.ns + 1) / 2 < job.nt) begin
          job.t1 = job.nt;
          for (int l = job.ni; l < job.nt; l++) job.b[l] = 1;
          field = "I_BUDGET";
        end else begin
          job.vote_n = 0;
          field = "I_N";
        end
      end
    endcase
    fuzz_note({"desc_", field});
    run.faults = {run.faults, " desc:", field};
  endfunction

  // Channel and samples, with the corner cases of the input side
  static function void fuzz_data(fuzz_run run);
    tb_job job;
    real   col_amp[MAX_LAYERS];
    real   amp;
    real   snr;
    string kind;
    job = run.job;
    amp = 200.0 + 3000.0 * rng.uniform();
    snr = 35.0 * rng.uniform();
    foreach (col_amp[l]) col_amp[l] = amp;
    kind = "plain";
    case (rng.range(
        0, 19
    ))
      0, 1: begin
        col_amp[rng.range(0, job.nt-1)] = 0.0;
        kind = "zero_column";
      end
      2: begin
        col_amp[rng.range(0, job.nt-1)] = 0.5 + 2.0 * rng.uniform();
        kind = "tiny_column";
      end
      3: begin
        foreach (col_amp[l]) col_amp[l] = 8000.0 + 20000.0 * rng.uniform();
        snr  = 40.0;
        kind = "huge_channel";
      end
      default: ;
    endcase
    if (job.ni > 0) begin
      intf_plan_groups(job);
      for (int l = job.ns; l < job.nt; l++) begin
        if (col_amp[l] == amp) col_amp[l] = amp * (10.0 ** ((20.0 * rng.uniform() - 10.0) / 20.0));
      end
    end
    job.generate_random(rng, snr, col_amp, rng.chance(30) ? 0.9 * rng.uniform() : 0.0);
    case (rng.range(
        0, 11
    ))
      0: begin
        for (int p = 0; p < job.num_prbs(); p++) if (rng.chance(50)) job.sigma2[p] = 0;
        kind = {kind, "+sigma0"};
      end
      1: begin
        for (int p = 0; p < job.num_prbs(); p++) if (rng.chance(50)) job.sat[p] = 1;
        kind = {kind, "+saturated"};
      end
      2: begin
        foreach (job.sigma2[p]) job.sigma2[p] = rng.range(1, 3);
        kind = {kind, "+tiny_sigma2"};
      end
      3: begin
        foreach (job.sigma2[p]) job.sigma2[p] = 32'hFFFF_FFFF;
        kind = {kind, "+huge_sigma2"};
      end
      default: ;
    endcase
    fuzz_note({"data_", kind});
    run.faults = {run.faults, " data:", kind};
    if (job.apri) fuzz_apri_data(run);
    job.build_packets();
  endfunction

  // A-priori bytes: priors consistent with the sent bits, with bits against
  // them or uniform bytes, all zero, and bytes of -128 among any of them
  static function void fuzz_apri_data(fuzz_run run);
    tb_job job;
    string kind;
    job = run.job;
    case (rng.range(
        0, 9
    ))
      0, 1, 2, 3, 4: begin
        job.make_apri_gauss(rng, 0.3 + 8.0 * rng.uniform());
        kind = "gauss";
      end
      5: begin
        job.make_apri_gauss(rng, 2.0 + 6.0 * rng.uniform());
        foreach (job.apri_byte[i]) if (rng.chance(20)) job.apri_byte[i] = -job.apri_byte[i];
        kind = "against";
      end
      6, 7: begin
        job.make_apri_random(rng);
        kind = "uniform";
      end
      default: begin
        job.make_apri_zero();
        kind = "zero";
      end
    endcase
    if (rng.chance(25)) begin
      int count;
      count = rng.chance(20) ? job.apri_llrs() : rng.range(1, 8);
      for (int i = 0; i < count; i++) job.apri_byte[rng.range(0, job.apri_llrs() - 1)] = 8'h80;
      kind = {kind, "+clamp"};
    end
    fuzz_note({"apri_data_", kind});
    run.faults = {run.faults, " apri_data:", kind};
  endfunction

  // Age of a stale packet. Age 1 is the previous job's number, which that job
  // would take while it still looks for its own packet on the stream, so it is
  // drawn only where the caller has ruled that out. Any other age is stale for
  // every job of a batch that can meet it, up to 65,527 (SEQ + W + 1), because a
  // packet left to a later job only grows older there and only SEQ + 1 to
  // SEQ + W would end a job.
  static function int fuzz_stale_age(bit near_ok);
    int age;
    // the named ages by turn, so that a short run meets each of them
    fuzz_stale_turn++;
    case (fuzz_stale_turn % 7)
      0: age = near_ok ? 1 : 2;
      1: age = 32767;
      2: age = 32768;
      3: age = 65536 - SEQ_WINDOW - 1;
      default: age = rng.range(2, 65500);
    endcase
    if (age == 1 || age == 32767 || age == 32768 || age == 65536 - SEQ_WINDOW - 1)
      fuzz_note($sformatf("stale_age%0d", age));
    else fuzz_note("stale_age_other");
    return age;
  endfunction

  // A fault on one input packet of the job. Faults that leave the job waiting
  // for a later start bit are drawn only when a later job of the batch follows.
  static function void fuzz_stream_fault(fuzz_run run, bit chan, bit has_next, bit near_ok,
                                            bit keep_start, int forced = -1);
    tb_job job;
    beat_t pkt[$];
    int size;
    int prbs;
    int choice;
    int k;
    int chan_beats;
    string name;
    job    = run.job;
    chan_beats = job.chan_beats_per_prb();
    pkt    = chan ? job.chan_pkt : job.rx_pkt;
    size   = pkt.size();
    prbs   = job.num_prbs();
    k      = rng.range(1, size - 1);
    choice = (forced >= 0) ? forced : rng.range(0, has_next ? 12 : 8);
    if ((choice == 3 || choice == 7) && chan && prbs < 2) choice = 1;
    if (choice == 4 && size < 3) choice = 1;
    // at eight antennas every other cut of the sample packet falls inside an RE
    if (!chan && job.rx_beats_per_re() > 1 && (choice == 0 || choice == 2 || choice == 3)) begin
      fuzz_cut_turn++;
      k = 2 * rng.range(1, size / 2 - 1) + fuzz_cut_turn % 2;
    end
    // The job before waits for this packet's start beat, which must carry
    // SEQ + 1 for it. Without it that job would drop every later packet as stale.
    if (keep_start && (choice == 9 || choice == 11 || choice == 12)) choice = 1;
    case (choice)
      0: begin
        while (pkt.size() > k) void'(pkt.pop_back());
        pkt[k-1].last = 1;
        name = "short";
      end
      1: begin
        int extra;
        extra = rng.range(1, 6);
        pkt[size-1].last = 0;
        for (int i = 0; i < extra; i++) begin
          beat_t copy;
          copy = pkt[rng.range(1, size-1)];
          copy.last = (i == extra - 1);
          pkt.push_back(copy);
        end
        name = "long";
      end
      2: begin
        pkt[k-1].last = 1;
        name = "extra_tlast";
      end
      3: begin
        // a start bit inside the packet with this job's own number, so that
        // the rest is a stale packet for the next job
        if (chan) k = rng.range(1, prbs - 1) * chan_beats;
        else pkt[k].user[16:1] = 16'(job.seq);
        if (!chan) pkt[k].user[RX_TUSER_NR_BIT] = (job.rx_send_nr() == 8);
        pkt[k].user[0] = 1'b1;
        name = "extra_start";
      end
      4: begin
        k = rng.range(1, size - 2);
        pkt.delete(k);
        name = "drop_beat";
      end
      5: begin
        beat_t copy;
        copy = pkt[k];
        copy.last = 0;
        pkt.insert(k, copy);
        name = "dup_beat";
      end
      6, 7: begin
        if (!chan) begin
          name = "stale_copy";
        end else if (choice == 7) begin
          pkt[rng.range(1, prbs-1)*chan_beats].user[1] = 1'b0;
          name = "header_clear";
        end else begin
          pkt[rng.range(1, chan_beats-1)+chan_beats*rng.range(0, prbs-1)].user[1] = 1'b1;
          name = "header_set";
        end
      end
      8: name = "stale_copy";
      9: begin
        pkt.delete();
        run.framing = 1;
        name = "lost";
      end
      10: begin
        pkt[size-1].last = 0;
        name = has_next ? "lost_tlast" : "lost_tlast_end";
      end
      11: begin
        pkt[0].user[0] = 1'b0;
        run.framing = 1;
        name = "lost_start";
      end
      default: begin
        int age;
        age = fuzz_stale_age(near_ok);
        if (chan) pkt[0].data[63:48] = 16'(job.seq - age);
        else pkt[0].user[16:1] = 16'(job.seq - age);
        run.framing = 1;
        name = "stale_own";
      end
    endcase
    if (chan) run.chan_touched = 1;
    else run.rx_touched = 1;
    // a cut that leaves the first beat of an eight-antenna RE taken alone
    if (!chan && job.rx_beats_per_re() > 1 && k % 2 == 1 &&
        (name == "short" || name == "extra_tlast" || name == "extra_start")) begin
      fuzz_note({"rx_cut_in_re_", name});
    end
    if (name == "lost" || name == "lost_start" || name == "stale_own") begin
      if (chan) run.waits_chan = 1;
      else run.waits_rx = 1;
    end
    if (name == "stale_copy") begin
      beat_t copy[$];
      int age;
      age = fuzz_stale_age(near_ok);
      copy = chan ? job.chan_pkt : job.rx_pkt;
      if (chan) copy[0].data[63:48] = 16'(job.seq - age);
      else copy[0].user[16:1] = 16'(job.seq - age);
      if (chan) run.chan_before = copy;
      else run.rx_before = copy;
    end else begin
      run.damaged = 1;
      if (chan) job.chan_pkt = pkt;
      else job.rx_pkt = pkt;
    end
    fuzz_note({chan ? "chan_" : "rx_", name});
    run.faults = {run.faults, chan ? " chan:" : " rx:", name};
  endfunction

  // Age of a stale a-priori packet. Age 1 needs the same care as on the other
  // streams. The packet can also be judged by a job up to a batch before or
  // after the one it was drawn for, so the other ages keep more than a batch
  // away from the window, and SEQ + W + 1 is not drawn. That one would only
  // show the a-priori start beat in the cycle of a plain job's last input
  // beat, a known issue that apri_meet covers.
  static function int fuzz_apri_age(bit near_ok);
    int age;
    fuzz_apri_age_turn++;
    case (fuzz_apri_age_turn % 5)
      0: age = near_ok ? 1 : 32768;
      1: age = 32767;
      2: age = 32768;
      default: age = rng.range(16, 65500);
    endcase
    if (age == 1 || age == 32767 || age == 32768) fuzz_note($sformatf("apri_stale_age%0d", age));
    else fuzz_note("apri_stale_age_other");
    return age;
  endfunction

  // A fault on an iterative job's a-priori packet, the kind drawn by turn.
  // A job that loses its packet waits for a later job's start beat or for the
  // time-out, so those kinds are drawn only where a later job follows and never
  // at or behind a failed status write, after which the model stops counting.
  static function void fuzz_apri_fault(fuzz_run run, bit near_ok, bit has_next);
    tb_job job;
    beat_t pkt[$];
    int size;
    int k;
    string name;
    job = run.job;
    pkt = job.apri_pkt;
    size = pkt.size();
    k = (size > 1) ? rng.range(1, size - 1) : 1;
    // the kinds that fuzz_quick must meet come first
    case (fuzz_apri_turn % 7)
      0: name = "short";
      1: name = "long";
      2: name = "extra_start";
      3: name = "stale_copy";
      4: name = "lost";
      5: name = "lost_start";
      default: name = "stale_own";
    endcase
    fuzz_apri_turn++;
    if (!has_next && (name == "lost" || name == "lost_start" || name == "stale_own")) begin
      name = "stale_copy";
    end
    if (size < 2 && (name == "short" || name == "extra_start")) name = "long";
    case (name)
      "short": begin
        while (pkt.size() > k) void'(pkt.pop_back());
        pkt[k-1].last = 1;
      end
      "long": begin
        int extra;
        extra = rng.range(1, 4);
        pkt[size-1].last = 0;
        for (int i = 0; i < extra; i++) begin
          beat_t copy;
          copy = pkt[rng.range(0, size-1)];
          copy.user = '0;
          copy.keep = '1;
          copy.last = (i == extra - 1);
          pkt.push_back(copy);
        end
      end
      "extra_start": begin
        // the rest starts a packet with the job's own number, stale for the next job
        pkt[k].user[0] = 1'b1;
        pkt[k].user[16:1] = 16'(job.seq);
      end
      "stale_copy": begin
        int age;
        age = fuzz_apri_age(near_ok);
        run.apri_before = job.apri_pkt;
        run.apri_before[0].user[16:1] = 16'(job.seq - age);
      end
      "lost": pkt.delete();
      "lost_start": pkt[0].user[0] = 1'b0;
      default: pkt[0].user[16:1] = 16'(job.seq - fuzz_apri_age(near_ok));
    endcase
    if (name == "lost" || name == "lost_start" || name == "stale_own") begin
      run.framing = 1;
      run.waits_apri = 1;
    end
    if (name != "stale_copy") begin
      run.damaged = 1;
      job.apri_pkt = pkt;
    end
    run.apri_touched = 1;
    fuzz_note({"apri_", name});
    run.faults = {run.faults, " apri:", name};
  endfunction

  // A stray a-priori packet of one to three beats while a plain job takes
  // input, numbered with the job's own number or stale. Neither ends a job.
  static function void fuzz_apri_stray(fuzz_run run, bit near_ok);
    int number;
    int beats;
    string name;
    if (rng.chance(50)) begin
      number = run.job.seq;
      name = "stray_own";
    end else begin
      number = run.job.seq - fuzz_apri_age(near_ok);
      name = "stray_stale";
    end
    beats = rng.range(1, 3);
    for (int b = 0; b < beats; b++) begin
      beat_t ab;
      ab.data = {rng.next32(), rng.next32(), rng.next32(), rng.next32()};
      ab.keep = '1;
      ab.last = (b == beats - 1);
      ab.user = '0;
      if (b == 0) ab.user = {16'(number), 1'b1};
      ab.delay = 0;
      run.apri_stray.push_back(ab);
    end
    run.apri_touched = 1;
    fuzz_note({"apri_", name});
    run.faults = {run.faults, " apri:", name};
  endfunction

  // A copy of job j+d's own packet ahead of job j, for d = 1 or 2. The copy
  // carries SEQ + d, so jobs j to j+d-1 end as FRAMING_ERROR on it and job j+d
  // takes the copy as its own.
  static function void fuzz_newer(fuzz_run batch[$], int j, bit chan);
    int d;
    d = rng.range(1, 2);
    if (j + d >= batch.size()) return;
    // a job before it that still looks for its own packet would meet the copy first
    for (int i = (j > 0) ? j - 1 : j; i <= j + d; i++) begin
      if (chan ? batch[i].chan_touched : batch[i].rx_touched) return;
    end
    for (int i = j; i <= j + d; i++) begin
      if (chan) batch[i].chan_touched = 1;
      else batch[i].rx_touched = 1;
    end
    if (chan) batch[j].chan_before = batch[j+d].chan_clean;
    else batch[j].rx_before = batch[j+d].rx_clean;
    for (int i = j; i < j + d; i++) begin
      batch[i].framing = 1;
      batch[i].damaged = 1;
      foreach (batch[i].must_erase[r]) begin
        batch[i].must_erase[r] = 1;
        batch[i].shifted[r] = 0;
      end
      batch[i].faults = {batch[i].faults, chan ? " chan:" : " rx:", $sformatf("newer%0d", d)};
    end
    fuzz_note($sformatf("%s_newer%0d", chan ? "chan" : "rx", d));
  endfunction

  // k packets lost in a row on one stream from job `first` on, with the sender
  // sending on, and the code of each job by the interface chapter's table of
  // lost packets. With k = W + 1 the packet of job first + W is held back for
  // the host's recovery (fuzz_recover), and job first + 1, which runs while
  // the host reacts, may end as INPUT_TIMEOUT instead of FRAMING_ERROR.
  static function void fuzz_lose_run(fuzz_run batch[$], int first, int k, bit chan);
    for (int i = 0; i < batch.size(); i++) begin
      fuzz_run run;
      bit lost;
      run = batch[i];
      lost = i >= first && i < first + k;
      run.table_code = 1 << STATUS_OK;
      if (lost && k <= SEQ_WINDOW) run.table_code = 1 << STATUS_FRAMING_ERROR;
      if (lost && k > SEQ_WINDOW) begin
        if (i == first) run.table_code = 1 << STATUS_INPUT_TIMEOUT;
        else if (i == first + 1) run.table_code = (1 << STATUS_FRAMING_ERROR) | (1 << STATUS_INPUT_TIMEOUT);
        else if (i < first + SEQ_WINDOW) run.table_code = 1 << STATUS_FRAMING_ERROR;
        else run.table_code = 1 << STATUS_OK;
      end
      if (!lost) continue;
      if (chan) run.job.chan_pkt.delete();
      else run.job.rx_pkt.delete();
      if (i == first + SEQ_WINDOW) continue;
      run.framing = 1;
      run.damaged = 1;
      foreach (run.must_erase[r]) begin
        run.must_erase[r] = 1;
        run.shifted[r] = 0;
      end
      run.faults = {run.faults, chan ? " chan:" : " rx:", $sformatf("lost_run%0d", k)};
    end
    if (fuzz_lost_runs.exists(k)) fuzz_lost_runs[k]++;
    else fuzz_lost_runs[k] = 1;
    fuzz_note(k > SEQ_WINDOW ? "lost_run_recovery" : "lost_run");
  endfunction

  // The interface chapter's recovery: job `first` has ended as INPUT_TIMEOUT
  // with the sender ahead of the block, so the host sends the packet of job
  // first + W next on that stream, then the later jobs' packets again in ring
  // order, and leaves out those of first + 1 to first + W - 1
  static function void fuzz_recover(fuzz_run batch[$], int first, bit chan);
    if (int'(batch[first].status[3:0]) != STATUS_INPUT_TIMEOUT) begin
      fuzz_fail(batch[first], $sformatf("first of W + 1 lost packets ended with code %0d, not INPUT_TIMEOUT",
                                        batch[first].status[3:0]));
      return;
    end
    for (int i = first + SEQ_WINDOW; i < batch.size(); i++) begin
      if (chan) foreach (batch[i].chan_clean[b]) u_chan.push(batch[i].chan_clean[b]);
      else foreach (batch[i].rx_clean[b]) u_rx.push(batch[i].rx_clean[b]);
    end
    fuzz_lost_recovered++;
    if (fuzz_trace) $display("fuzz %0d: recovery from job %0d", cycle, batch[first].job.seq);
  endfunction

  // REs that the stimulus itself says must be erased, and REs whose input was
  // shifted by a lost or doubled beat, which only the status code can report
  static function void fuzz_mark(fuzz_run run);
    tb_job job;
    int res;
    int chan_taken;
    int rx_taken;
    int chan_beats;
    int rows;
    int per_re;
    job = run.job;
    res = job.num_res();
    chan_beats = job.chan_beats_per_prb();
    rows = job.chan_send_nr();
    per_re = job.rx_beats_per_re();
    run.must_erase = new[res];
    run.shifted = new[res];
    foreach (run.must_erase[r]) begin
      run.must_erase[r] = run.framing || run.nr_mismatch;
      run.shifted[r] = 0;
    end

    // beats of each packet taken before it ends or is found misframed; a
    // sample packet cut inside an RE leaves that RE missing
    chan_taken = 0;
    for (int i = 0; i < job.chan_pkt.size() && i < job.num_prbs() * chan_beats; i++) begin
      if (i > 0 && job.chan_pkt[i].user[0]) break;
      if (job.chan_pkt[i].user[1] != (i % chan_beats == 0)) break;
      chan_taken++;
      if (job.chan_pkt[i].last) break;
    end
    rx_taken = 0;
    for (int i = 0; i < job.rx_pkt.size() && i < res * per_re; i++) begin
      if (i > 0 && job.rx_pkt[i].user[0]) break;
      rx_taken++;
      if (job.rx_pkt[i].last) break;
    end
    rx_taken = rx_taken / per_re;
    if (job.ni > 0) intf_mark_weak(job);
    else mark_weak_columns(job);
    for (int g = 0; g < job.num_prbs() * GROUPS_PER_PRB; g++) begin
      int unit;
      int header;
      int last_beat;
      bit group_shifted;
      unit = g / GROUPS_PER_PRB;
      last_beat = unit * chan_beats + 1 + rows * (g % GROUPS_PER_PRB) + rows - 1;
      group_shifted = 0;
      if (last_beat < chan_taken) begin
        header = unit * chan_beats;
        if (job.chan_pkt[header].data[32:0] != run.chan_clean[header].data[32:0]) group_shifted = 1;
        for (int b = last_beat - rows + 1; b <= last_beat; b++) begin
          if (job.chan_pkt[b].data != run.chan_clean[b].data) group_shifted = 1;
        end
      end
      for (int s = 0; s < GROUP_RES; s++) begin
        int re;
        bit re_shifted;
        re = g * GROUP_RES + s;
        re_shifted = 0;
        if (re < rx_taken) begin
          for (int b = re * per_re; b < (re + 1) * per_re; b++) begin
            if (job.rx_pkt[b].data != run.rx_clean[b].data) re_shifted = 1;
          end
        end
        if (last_beat >= chan_taken || re >= rx_taken) begin
          run.must_erase[re] = 1;
        end else if (group_shifted || re_shifted) begin
          run.shifted[re] = 1;
        end else if (job.erase_missing[re] || job.sigma2[unit] == 0 || job.sat[unit]) begin
          run.must_erase[re] = 1;
        end
      end
    end

    // REs without all their a-priori LLRs, from the packet's beats up to its end or a start bit
    if (job.apri) begin
      int apri_llrs;
      apri_llrs = 0;
      for (int i = 0; i < job.apri_pkt.size() && i < job.apri_beats(); i++) begin
        if (i > 0 && job.apri_pkt[i].user[0]) break;
        apri_llrs += AXIS_BYTES;
        if (job.apri_pkt[i].last) break;
      end
      for (int re = 0; re < res; re++) begin
        if ((re + 1) * job.llrs_per_re() > apri_llrs) run.must_erase[re] = 1;
      end
    end
  endfunction

  // Erasures of a declared time-out, known only once the ports have shown it
  static function void fuzz_mark_timeout(fuzz_run run);
    if (!run.timeout_declared || run.stall_unit < 1) return;
    run.damaged = 1;
    for (int re = run.stall_unit * RES_PER_PRB; re < run.job.num_res(); re++) begin
      run.must_erase[re] = 1;
      run.shifted[re] = 0;
    end
  endfunction

  // The sender's NR against the descriptor's on one stream or both. The
  // packet is sent whole at the other NR, or at the job's own length with
  // only the start beat's bit wrong.
  static function void fuzz_nr_mismatch(fuzz_run run);
    tb_job job;
    int other;
    int streams;
    bit whole;
    string name;
    job = run.job;
    other = (job.nr == 8) ? 4 : 8;
    streams = rng.range(0, 2);
    whole = rng.chance(50);
    if (whole) begin
      if (streams != 1) job.chan_nr = other;
      if (streams != 0) job.rx_nr = other;
      job.build_chan_packet();
      job.build_rx_packet();
    end else begin
      if (streams != 1) job.chan_pkt[0].data[CHAN_HEADER_NR_BIT] = (other == 8);
      if (streams != 0) job.rx_pkt[0].user[RX_TUSER_NR_BIT] = (other == 8);
    end
    run.nr_mismatch = 1;
    run.damaged = 1;
    name = $sformatf("nr_mismatch_%s_%0d_to_%0d%s", (streams == 0) ? "chan" : (streams == 1) ? "rx" : "both",
                     job.nr, other, whole ? "" : "_bit");
    fuzz_note(name);
    run.faults = {run.faults, " ", name};
  endfunction

  static function fuzz_run fuzz_make(bit has_next, bit stall, bit faults_allowed, bit near_chan_ok,
                                        bit near_rx_ok, bit keep_chan_start, bit keep_rx_start,
                                        bit end_tlast, bit near_apri_ok, bit clean = 0);
    fuzz_run run;
    tb_job   job;
    bit      intf_shape;
    int      shaped_ns;
    run = new();
    job = new_job();
    run.job = job;
    fuzz_shape(job);
    fuzz_data(run);
    if (faults_allowed && !stall && !end_tlast && rng.chance(FUZZ_NR_MISMATCH_PERCENT)) begin
      fuzz_nr_mismatch(run);
    end
    run.chan_clean = job.chan_pkt;
    run.rx_clean   = job.rx_pkt;
    if (job.apri) fuzz_apri_drawn++;
    if (job.nr == 8) fuzz_nr8_drawn++;
    if (stall && job.num_prbs() > 1) begin
      int stall_beat;
      run.stall_unit = rng.range(1, job.num_prbs() - 1);
      stall_beat = job.rx_beat_of(run.stall_unit * RES_PER_PRB);
      // at eight antennas the stall sometimes falls between an RE's two beats
      if (job.rx_beats_per_re() > 1 && rng.chance(50)) begin
        stall_beat++;
        fuzz_note("stall_in_re");
      end
      job.chan_pkt[job.chan_beat_of(run.stall_unit)].delay = FUZZ_STALL;
      job.rx_pkt[stall_beat].delay = FUZZ_STALL;
      run.faults = {run.faults, $sformatf(" stall:unit%0d", run.stall_unit)};
      fuzz_note("stall");
    end else if (end_tlast) begin
      // the last job of the batch loses TLAST, so only the time-out can end it
      fuzz_stream_fault(run, rng.chance(50), 0, 0, 0, 10);
      run.timeout_end = 1;
    end else if (faults_allowed && rng.chance(35)) begin
      // A fault on the other stream can end this job early and leave a stale
      // packet to the next job, for which it is one job older
      bit chan;
      bit second;
      chan   = rng.chance(50);
      second = rng.chance(15);
      fuzz_stream_fault(run, chan, has_next, chan ? near_chan_ok : near_rx_ok,
                        chan ? keep_chan_start : keep_rx_start);
      if (second) begin
        fuzz_stream_fault(run, !chan, has_next, chan ? near_rx_ok : near_chan_ok,
                          chan ? keep_rx_start : keep_chan_start);
      end
    end
    if (faults_allowed && job.apri && rng.chance(35)) fuzz_apri_fault(run, near_apri_ok, has_next);
    else if (faults_allowed && !job.apri && rng.chance(20)) fuzz_apri_stray(run, near_apri_ok);
    fuzz_mark(run);
    intf_shape = job.ni > 0;
    shaped_ns = job.ns;
    if (!clean && rng.chance(22)) fuzz_malform(run);
    run.tb_reject = job.fields_bad();

    // NI set by the malform can give a legal interference job, or another
    // split of an interference job, whose interferer columns are dropped
    // rather than erased
    if (job.ni > 0 && (!intf_shape || job.ns != shaped_ns) && !run.tb_reject) begin
      foreach (job.erase_missing[r]) job.erase_missing[r] = 0;
      fuzz_mark(run);
    end
    fuzz_drawn++;
    if (job.ni > 0 && !run.tb_reject) begin
      fuzz_intf_drawn++;
      fuzz_note("intf_job");
    end
    if (job.nr == 8 && !run.tb_reject) begin
      if (job.ni > 0) fuzz_note("nr8_intf_job");
      if (job.apri) fuzz_note("nr8_apri_job");
    end
    return run;
  endfunction

  // Descriptor into the ring and the model, packets to the sources
  static function void fuzz_submit(fuzz_run run, bit reserved_bits);
    tb_job job;
    logic [AXI_ADDR_W-1:0] addr;
    bit [DESC_W-1:0] desc;
    job = run.job;
    job.encode();
    foreach (run.desc[w]) run.desc[w] = job.desc_words[w];
    if (reserved_bits) begin
      // APRI_SCALE ([23:16] of word 5) is a reserved field only in a plain job
      run.desc[0][31:17] = 15'(rng.next32());
      run.desc[1] |= rng.next32() & 32'h0000_E088;
      run.desc[2][31:26] = 6'(rng.next32());
      run.desc[5][31:24] = 8'(rng.next32());
      run.desc[5][15:9]  = 7'(rng.next32());
      if (!job.apri) run.desc[5][23:16] = 8'(rng.next32());
      for (int w = 6; w < 16; w++) run.desc[w] = rng.next32();
      fuzz_note("reserved_bits");
    end
    run.ring_index = tail;
    run.ring_base = fuzz_ring_base;
    addr = fuzz_ring_base + AXI_ADDR_W'(64 * tail);
    for (int beat = 0; beat < DESC_BEATS; beat++) begin
      u_mem.write_word(addr + AXI_ADDR_W'(16 * beat), {
                       run.desc[4*beat+3], run.desc[4*beat+2], run.desc[4*beat+1], run.desc[4*beat]});
    end
    tail = (tail + 1) % fuzz_ring_size;
    fuzz_push_run(run);
    if (fuzz_trace) begin
      $display("fuzz %0d: job %0d ring %0d run %0d word2 %h:%s", cycle, job.seq, run.ring_index,
               run.model_index, run.desc[2], run.faults);
    end
  endfunction

  static function void fuzz_push_run(fuzz_run run);
    bit [DESC_W-1:0] desc;
    foreach (run.desc[w]) desc[32*w+:32] = run.desc[w];
    dsd_model_pkg::dsd_model_push_desc(desc);
    run.model_index = fuzz_runs.size();
    fuzz_runs.push_back(run);
    foreach (run.chan_before[i]) u_chan.push(run.chan_before[i]);
    foreach (run.job.chan_pkt[i]) u_chan.push(run.job.chan_pkt[i]);
    foreach (run.rx_before[i]) u_rx.push(run.rx_before[i]);
    foreach (run.job.rx_pkt[i]) u_rx.push(run.job.rx_pkt[i]);
    foreach (run.apri_before[i]) u_apri.push(run.apri_before[i]);
    foreach (run.job.apri_pkt[i]) u_apri.push(run.job.apri_pkt[i]);
    foreach (run.apri_stray[i]) u_apri.push(run.apri_stray[i]);
  endfunction

  // Outputs

  static function void fuzz_collect();
    while (fuzz_sink_pos < u_sink.beats.size()) begin
      fuzz_beat_t beat;
      beat.data = u_sink.beats[fuzz_sink_pos].data;
      beat.keep = u_sink.beats[fuzz_sink_pos].keep;
      beat.user = u_sink.beats[fuzz_sink_pos].user;
      beat.last = u_sink.beats[fuzz_sink_pos].last;
      fuzz_sink_pos++;
      fuzz_open.push_back(beat);
      if (beat.last) begin
        fuzz_packets.push_back(fuzz_open);
        fuzz_open.delete();
      end
    end
    while (fuzz_log_pos < u_mem.write_log.size()) begin
      fuzz_run run;
      logic [AXI_ADDR_W-1:0] addr;
      addr = u_mem.write_log[fuzz_log_pos].addr;
      while (fuzz_status_ptr < fuzz_runs.size() && fuzz_runs[fuzz_status_ptr].no_status) begin
        fuzz_status_ptr++;
      end
      if (fuzz_status_ptr >= fuzz_runs.size()) begin
        fail($sformatf("status write to %h with no job left", addr));
        fuzz_log_pos++;
        continue;
      end
      run = fuzz_runs[fuzz_status_ptr];
      if (addr != run.ring_base + AXI_ADDR_W'(64 * run.ring_index + STATUS_OFFSET)) begin
        fail($sformatf(
             "job %0d: status write to %h, expected ring entry %0d", run.job.seq, addr, run.ring_index
             ));
      end
      run.has_write = 1;
      run.status = u_mem.write_log[fuzz_log_pos].data;
      run.resp = u_mem.write_log[fuzz_log_pos].resp;
      if (fuzz_trace) begin
        $display(
            "fuzz %0d: status of job %0d written at %0d: code %0d, %0d REs, %0d erased, resp %0d",
            cycle, run.job.seq, u_mem.write_log[fuzz_log_pos].cycle, run.status[3:0],
            run.status[63:32], run.status[95:64], run.resp);
      end
      fuzz_log_pos++;
      fuzz_status_ptr++;
    end
  endfunction

  // Kept LLRs and their erasure flags of a packet, in order
  static function void fuzz_flatten(fuzz_packet_t packet, ref logic [7:0] llr[$], ref bit flag[$],
                                       output bit keep_error, output bit zero_close);
    keep_error = 0;
    zero_close = 0;
    foreach (packet[b]) begin
      int kept;
      kept = 0;
      for (int i = 0; i < AXIS_BYTES; i++) begin
        if (packet[b].keep[i]) begin
          if (kept != i) keep_error = 1;
          kept++;
          llr.push_back(packet[b].data[8*i+:8]);
          flag.push_back(packet[b].user[i]);
        end
      end
      if (!packet[b].last && kept != AXIS_BYTES) keep_error = 1;
      if (packet[b].last && kept == 0) begin
        zero_close = 1;
        if (packet[b].user != 0) keep_error = 1;
      end
    end
  endfunction

  static function void fuzz_model_llrs(int index, ref logic [7:0] llr[$], ref bit flag[$]);
    int beats;
    beats = dsd_model_pkg::dsd_model_out_beats(index);
    for (int b = 0; b < beats; b++) begin
      bit [AXIS_W-1:0] data;
      bit [AXIS_BYTES-1:0] keep;
      bit [AXIS_LLRS-1:0] user;
      bit last;
      dsd_model_pkg::dsd_model_out_beat(index, b, data, keep, user, last);
      for (int i = 0; i < AXIS_BYTES; i++) begin
        if (keep[i]) begin
          llr.push_back(data[8*i+:8]);
          flag.push_back(user[i]);
        end
      end
    end
  endfunction

  static function void fuzz_dump(fuzz_run run, string what, logic [7:0] got[$], bit got_flag[$],
                                    logic [7:0] expected[$], bit expected_flag[$], int re);
    string line;
    int count;
    if (!run.failed) fuzz_failed_runs++;
    run.failed = 1;
    fail($sformatf(
         "job %0d (ring %0d, run %0d): %s", run.job.seq, run.ring_index, run.model_index, what));
    if (fuzz_dumps >= FUZZ_MAX_DUMPS) return;
    fuzz_dumps++;
    $display("  faults:%s%s", run.faults, run.rerun ? " rerun" : "");
    line = "";
    for (int w = 0; w < 6; w++) line = {line, $sformatf(" %08h", run.desc[w])};
    $display("  descriptor words 0-5:%s", line);
    $display("  status %h", run.status);
    if (re < 0) return;
    count = run.job.llrs_per_re();
    line  = "";
    for (int i = re * count; i < (re + 1) * count && i < got.size(); i++)
    line = {line, $sformatf(" %0d%s", $signed(got[i]), got_flag[i] ? "e" : "")};
    $display("  RE %0d got     :%s", re, line);
    line = "";
    for (int i = re * count; i < (re + 1) * count && i < expected.size(); i++)
    line = {line, $sformatf(" %0d%s", $signed(expected[i]), expected_flag[i] ? "e" : "")};
    $display("  RE %0d expected:%s", re, line);
  endfunction

  static function void fuzz_fail(fuzz_run run, string what);
    logic [7:0] none[$];
    bit none_flag[$];
    fuzz_dump(run, what, none, none_flag, none, none_flag, -1);
  endfunction

  // REs the stimulus says are corrupt, counted when they leave unflagged
  static function void fuzz_count_unflagged(fuzz_run run, logic [7:0] got[$], bit got_flag[$],
                                               int code);
    int count;
    int bad;
    count = run.job.llrs_per_re();
    bad   = 0;
    for (int re = 0; re < got.size() / count && re < run.must_erase.size(); re++) begin
      for (int i = re * count; i < (re + 1) * count; i++) begin
        if (got_flag[i]) continue;
        if (run.must_erase[re]) bad++;
        else if (run.shifted[re] && (code == STATUS_OK)) bad++;
      end
    end
    if (run.damaged && code == STATUS_OK && !run.tb_reject) begin
      fuzz_dump(run, "input was damaged but the code is OK", got, got_flag, got, got_flag, -1);
    end
    if (bad > 0) begin
      fuzz_unflagged += bad;
      fuzz_dump(run, $sformatf("%0d LLRs of corrupted REs left unflagged", bad), got, got_flag, got,
                got_flag, -1);
    end
  endfunction

  static function bit fuzz_pop_packet(fuzz_run run, output fuzz_packet_t packet);
    if (fuzz_packets.size() == 0) begin
      fuzz_fail(run, "LLR packet missing");
      return 0;
    end
    packet = fuzz_packets.pop_front();
    return 1;
  endfunction

  // A run that completed by itself: status and packet as the model says
  static function void fuzz_check_exact(fuzz_run run, int mask, bit [127:0] record);
    int code;
    code = int'(run.status[3:0]);
    if (!mask[code]) begin
      fuzz_fail(run, $sformatf("code %0d, the model allows %b", code, mask[6:0]));
    end
    if (run.tb_reject != (mask == (1 << STATUS_FIELD_ERROR))) begin
      fuzz_fail(run, $sformatf(
                "field checks: testbench rejects %0d, model mask %b", run.tb_reject, mask[6:0]));
    end
    if (run.status[127:4] != record[127:4]) begin
      fuzz_fail(run, $sformatf("status record %h, model %h", run.status, record));
    end
    fuzz_check_packet(run, code);
    if (run.job.ni > 0 && !run.tb_reject) fuzz_intf_checked++;
  endfunction

  // The run's LLR packet against the model's, byte for byte. The code is -1
  // for a run that left without a status write.
  static function void fuzz_check_packet(fuzz_run run, int code);
    int beats;
    fuzz_packet_t packet;
    logic [7:0] got[$];
    bit got_flag[$];
    logic [7:0] expected[$];
    bit expected_flag[$];
    bit keep_error;
    bit zero_close;
    beats = dsd_model_pkg::dsd_model_out_beats(run.model_index);
    if (beats < 0) return;
    if (!fuzz_pop_packet(run, packet)) return;
    fuzz_flatten(packet, got, got_flag, keep_error, zero_close);
    fuzz_model_llrs(run.model_index, expected, expected_flag);
    if (keep_error || zero_close || packet.size() != beats) begin
      fuzz_fail(run, $sformatf(
                "packet of %0d beats (keep error %0d, empty close %0d), model %0d",
                packet.size(),
                keep_error,
                zero_close,
                beats
                ));
    end
    if (got.size() != expected.size()) begin
      fuzz_fail(run, $sformatf("%0d LLRs, model %0d", got.size(), expected.size()));
    end else begin
      int count;
      count = run.job.llrs_per_re();
      fuzz_llrs_compared += got.size();
      for (int i = 0; i < got.size(); i++) begin
        if (got[i] != expected[i] || got_flag[i] != expected_flag[i]) begin
          fuzz_dump(run, $sformatf("LLR %0d differs from the model", i), got, got_flag, expected,
                    expected_flag, i / count);
          break;
        end
      end
    end
    fuzz_count_unflagged(run, got, got_flag, code);
  endfunction

  // A run ended by an abort: a prefix of the model's REs, then erasures only
  static function void fuzz_check_aborted(fuzz_run run, int mask, bit [127:0] record);
    int output_res;
    int erased_res;
    int count;
    int res;
    int erased;
    bit tail_erased;
    fuzz_packet_t packet;
    logic [7:0] got[$];
    bit got_flag[$];
    logic [7:0] expected[$];
    bit expected_flag[$];
    bit keep_error;
    bit zero_close;
    output_res = int'(run.status[63:32]);
    erased_res = int'(run.status[95:64]);
    if (!run.status[8] || run.status[31:16] != 16'(run.job.seq) || run.status[127:96] != 0 ||
        run.status[7:4] != 0 || run.status[15:9] != 0) begin
      fuzz_fail(run, "malformed status record of an aborted job");
    end
    if (output_res == 0) begin
      if (erased_res != 0) fuzz_fail(run, "aborted: erased REs without output");
      return;
    end
    if (run.tb_reject) begin
      fuzz_fail(run, "aborted rejected job reports output");
      return;
    end
    if (!fuzz_pop_packet(run, packet)) return;
    fuzz_flatten(packet, got, got_flag, keep_error, zero_close);
    if (mask != 0) fuzz_model_llrs(run.model_index, expected, expected_flag);
    else fuzz_rule_only++;
    count = run.job.llrs_per_re();
    res   = got.size() / count;
    if (keep_error || got.size() % count != 0 || res > run.job.num_res() || res != output_res) begin
      fuzz_fail(run, $sformatf(
                "aborted packet: %0d LLRs, OUTPUT_RES %0d, keep error %0d",
                got.size(),
                output_res,
                keep_error
                ));
      return;
    end
    erased = 0;
    tail_erased = 0;
    for (int re = 0; re < res; re++) begin
      bit all_flag;
      bit none_flag;
      bit all_zero;
      bit same;
      all_flag = 1;
      none_flag = 1;
      all_zero = 1;
      same = (expected.size() >= (re + 1) * count);
      for (int i = re * count; i < (re + 1) * count; i++) begin
        if (got_flag[i]) none_flag = 0;
        else all_flag = 0;
        if (got[i] != 0) all_zero = 0;
        if (same && (got[i] != expected[i] || got_flag[i] != expected_flag[i])) same = 0;
      end
      if (all_flag) erased++;
      if (same) fuzz_llrs_compared += count;
      if (all_flag && all_zero) begin
        if (expected.size() >= (re + 1) * count && !expected_flag[re*count]) tail_erased = 1;
      end else if (!none_flag || tail_erased || (mask != 0 && !same)) begin
        fuzz_dump(run, $sformatf("aborted packet RE %0d is neither the model's nor an erasure", re),
                  got, got_flag, expected, expected_flag, re);
        break;
      end
    end
    if (erased != erased_res) begin
      fuzz_fail(run, $sformatf("aborted: ERASED_RES %0d, packet has %0d", erased_res, erased));
    end
    fuzz_count_unflagged(run, got, got_flag, STATUS_ABORTED);
  endfunction

  // Check every run whose status and model result are known, in ring order.
  // With flush set, what is left is given up (reset) or checked by rule.
  static function void fuzz_progress(bit flush);
    fuzz_collect();
    void'(dsd_model_pkg::dsd_model_run());
    while (fuzz_next_check < fuzz_runs.size()) begin
      fuzz_run run;
      bit [127:0] record;
      int mask;
      int code;
      run = fuzz_runs[fuzz_next_check];
      if (run.no_status) begin
        mask = dsd_model_pkg::dsd_model_job_status(run.model_index, record);
        if (mask == 0) begin
          if (!flush) break;
          fuzz_fail(run, "left without a status write, but the model cannot decide it");
        end else begin
          fuzz_check_packet(run, -1);
        end
        fuzz_note("no_status_checked");
        fuzz_packet_only++;
        fuzz_next_check++;
        continue;
      end
      if (!run.has_write) break;
      mask = dsd_model_pkg::dsd_model_job_status(run.model_index, record);
      code = int'(run.status[3:0]);
      fuzz_mark_timeout(run);
      if (code == STATUS_ABORTED) begin
        if (mask == 0 && !flush) break;
        fuzz_check_aborted(run, mask, record);
      end else if (mask == 0) begin
        if (!flush) break;
        fuzz_fail(run, $sformatf("completed with code %0d but the model cannot decide it", code));
      end else begin
        fuzz_check_exact(run, mask, record);
      end
      if (run.resp != 2'b00) fuzz_note("failed_status_write_checked");
      if (run.table_code >= 0 && !run.tb_reject && !run.table_code[code]) begin
        fuzz_lost_table_fails++;
        fuzz_fail(run, $sformatf("code %0d in a run of lost packets, the interface chapter's table gives %b",
                                 code, run.table_code[6:0]));
      end
      if (run.resent) begin
        fuzz_resent++;
        if (code == STATUS_FRAMING_ERROR && !run.framing) begin
          fuzz_resent_framing++;
          fuzz_fail(run, "sent again after a failed status write and ended as FRAMING_ERROR");
        end
      end
      fuzz_by_code[code]++;
      fuzz_checked++;
      if (run.job.apri && !run.tb_reject) fuzz_apri_checked++;
      if (run.job.nr == 8 && !run.tb_reject) fuzz_nr8_checked++;
      fuzz_next_check++;
    end
  endfunction

  // Runs that have not written a status, given up at the end of the test
  static function void fuzz_abandon_rest();
    fuzz_abandoned += fuzz_runs.size() - fuzz_next_check;
    fuzz_next_check = fuzz_runs.size();
  endfunction

  // Events during a batch

  static task fuzz_serve_irq();
    logic [31:0] status;
    logic [31:0] late;
    logic [31:0] ctrl;
    reg_read(REG_IRQ_STATUS, status);
    if (status == 0) return;
    irq_seen |= int'(status);
    reg_write(REG_IRQ_STATUS, status);
    if (status[IRQ_ABORT_DONE]) begin
      reg_expect(REG_CTRL, 32'h3, 32'h0, "CTRL after ABORT_DONE");
    end
    if (status[IRQ_BUS_ERROR]) begin
      // a later CTRL write of the abort sets ENABLE again, so check only without one
      reg_read(REG_CTRL, ctrl);
      if (ctrl[0] && !fuzz_abort_written) fail("CTRL.ENABLE still set after a bus error");
      // A status write of a job still in the table can fail after a failed
      // fetch, and the restart then follows the failed write, so the host
      // decides only once the table is empty
      fuzz_wait_empty();
      // A bus error in the wait is served here as well, and so is the end of
      // an abort written before it, whose CTRL check must come ahead of the
      // restart below
      reg_read(REG_IRQ_STATUS, late);
      irq_seen |= int'(late);
      if (late[IRQ_ABORT_DONE] && !status[IRQ_ABORT_DONE]) begin
        reg_expect(REG_CTRL, 32'h3, 32'h0, "CTRL after ABORT_DONE in a bus error's wait");
        status[IRQ_ABORT_DONE] = 1;
        fuzz_note("abort_done_in_bus_error_wait");
      end
      reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_BUS_ERROR) | (late & 32'(1 << IRQ_ABORT_DONE)));
      fuzz_collect();
      for (int i = 0; i < fuzz_runs.size(); i++) begin
        if (fuzz_runs[i].has_write && fuzz_runs[i].resp != 2'b00 && !fuzz_runs[i].rerun) begin
          fuzz_rerun_after(i);
        end
      end
    end
    if (status[IRQ_ABORT_DONE]) fuzz_abort_end();
    if (status[IRQ_ABORT_DONE] || status[IRQ_BUS_ERROR]) reg_write(REG_CTRL, 32'h1);
    if (status[IRQ_BUS_ERROR]) fuzz_fetch_failed = 0;
  endtask

  // The abort is over and the ring waits for CTRL.ENABLE. Every job in the
  // table has written its status, so the first run without one is the first
  // that was not in the table.
  static function void fuzz_abort_end();
    int next;
    fuzz_collect();
    next = fuzz_status_ptr;
    while (next < fuzz_runs.size() && fuzz_runs[next].no_status) next++;
    if (dsd_model_pkg::dsd_model_abort_done(next) != 0) begin
      fail($sformatf("the model refused the end of the abort (run %0d running, run %0d first outside the table)",
                     dsd_model_pkg::dsd_model_running(), next));
    end
    if (fuzz_trace) $display("fuzz %0d: abort over, run %0d first outside the table", cycle, next);
  endfunction

  static task fuzz_wait_empty();
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      reg_read(REG_STATUS, status);
      if (cycle - start > FUZZ_BATCH_LIMIT) begin
        fail("the job table did not empty after a bus error");
        return;
      end
    end while (status[0] || status[2]);
  endtask

  // The status write of run number failed got an error response. Once the
  // table is empty the block drops every beat until CTRL.ENABLE = 1, so the
  // sender completes the packets it had started, stops, and after the restart
  // sends every job from RING_HEAD on again: the failed job, the jobs that ran
  // behind it without a status write, and every later job.
  static task fuzz_rerun_after(int failed);
    logic [31:0] status;
    longint start;
    int last;
    int at;
    int completed;
    int packets;
    bit held;
    beat_t chan_again[$];
    beat_t rx_again[$];
    beat_t apri_again[$];
    fuzz_runs[failed].rerun = 1;

    // wait until the job table is empty, then the model shows which runs took their input
    start = cycle;
    do begin
      reg_read(REG_STATUS, status);
      if (cycle - start > FUZZ_BATCH_LIMIT) begin
        fail("the job table did not empty after a failed status write");
        return;
      end
    end while (status[0]);
    fuzz_empty_chan_taken = u_chan.accepted;
    fuzz_empty_rx_taken = u_rx.accepted;
    fuzz_collect();
    void'(dsd_model_pkg::dsd_model_run());

    // The block may have dropped a later job's whole packets before the host saw
    // the table empty, and the model then completes that job from them. A job
    // that ran sent its LLR packet, so the packets left once the runs up to the
    // failed one are checked tell which jobs ran. A rejected job sends none, and
    // it is taken as run: the block takes or drops its packets alike, and
    // fetches it again in either case.
    fuzz_progress(0);
    packets = fuzz_packets.size();
    if (fuzz_next_check != failed + 1) begin
      fail($sformatf("runs up to the failed status write not checked (%0d of %0d)", fuzz_next_check,
                     failed + 1));
    end
    last = failed;
    while (last + 1 < fuzz_runs.size()) begin
      bit [127:0] record;
      if (dsd_model_pkg::dsd_model_job_status(last + 1, record) == 0) break;
      if (dsd_model_pkg::dsd_model_out_beats(last + 1) >= 0) begin
        if (packets <= 0) break;
        packets--;
      end
      last++;
      fuzz_runs[last].no_status = 1;
      fuzz_runs[last].rerun = 1;
      fuzz_note("status_write_error_behind");
      if (fuzz_runs[last].has_write) fail("a job behind a failed status write wrote its status");
    end

    // Complete the packets started at the ports, drop the rest of the queues
    @(negedge clk);
    held = fuzz_trim_queue(u_chan.queue, u_chan.tvalid, fuzz_chan_open);
    held |= fuzz_trim_queue(u_rx.queue, u_rx.tvalid, fuzz_rx_open);
    held |= fuzz_trim_queue(u_apri.queue, u_apri.tvalid, fuzz_apri_open);
    if (held) fuzz_note("started_packet_dropped");
    // a head whose delay was drawn may be gone
    if (u_chan.queue.size() == 0) u_chan.loaded = 0;
    if (u_rx.queue.size() == 0) u_rx.loaded = 0;
    if (u_apri.queue.size() == 0) u_apri.loaded = 0;
    start = cycle;
    while (u_chan.queue.size() > 0 || u_rx.queue.size() > 0 || u_apri.queue.size() > 0 ||
           u_chan.tvalid || u_rx.tvalid || u_apri.tvalid) begin
      if (cycle - start > FUZZ_DRAIN_LIMIT) begin
        fail("the block did not take the rest of a started packet after a failed status write");
        u_chan.queue.delete();
        u_rx.queue.delete();
        u_apri.queue.delete();
        break;
      end
      @(posedge clk);
    end
    fuzz_collect();
    completed = dsd_model_pkg::dsd_model_discard_input(last + 1);
    if (completed != last + 1) begin
      fail($sformatf("the model had not completed the %0d jobs that ran", last + 1));
    end

    // the model takes the runs again in the block's order
    at = last + 1;
    for (int i = failed; i <= last; i++) begin
      fuzz_run old;
      fuzz_run again;
      bit [DESC_W-1:0] desc;
      old = fuzz_runs[i];
      again = new();
      again.job = old.job;
      again.ring_index = old.ring_index;
      again.ring_base = old.ring_base;
      again.desc = old.desc;
      again.chan_before = old.chan_before;
      again.rx_before = old.rx_before;
      again.apri_before = old.apri_before;
      again.apri_stray = old.apri_stray;
      again.tb_reject = old.tb_reject;
      again.must_erase = new[old.must_erase.size()];
      again.shifted = new[old.shifted.size()];
      again.faults = old.faults;
      again.framing = old.framing;
      again.nr_mismatch = old.nr_mismatch;
      again.rerun = 1;
      again.resent = 1;
      foreach (again.desc[w]) desc[32*w+:32] = again.desc[w];
      if (dsd_model_pkg::dsd_model_insert_desc(at, desc) == 0) fail("model refused a re-run job");
      fuzz_runs.insert(at, again);
      at++;
    end
    foreach (fuzz_runs[i]) fuzz_runs[i].model_index = i;
    if (fuzz_status_ptr == last + 1 || fuzz_status_ptr == failed + 1) fuzz_status_ptr = last + 1;
    else fail($sformatf("status writes out of step after a failed one (%0d, %0d)", fuzz_status_ptr, last));

    // every job from RING_HEAD on, in ring order, once the ring runs again
    for (int i = last + 1; i < fuzz_runs.size(); i++) begin
      fuzz_run run;
      run = fuzz_runs[i];
      if (!run.rerun) run.resent = 1;
      foreach (run.chan_before[b]) chan_again.push_back(run.chan_before[b]);
      foreach (run.job.chan_pkt[b]) chan_again.push_back(run.job.chan_pkt[b]);
      foreach (run.rx_before[b]) rx_again.push_back(run.rx_before[b]);
      foreach (run.job.rx_pkt[b]) rx_again.push_back(run.job.rx_pkt[b]);
      foreach (run.apri_before[b]) apri_again.push_back(run.apri_before[b]);
      foreach (run.job.apri_pkt[b]) apri_again.push_back(run.job.apri_pkt[b]);
      foreach (run.apri_stray[b]) apri_again.push_back(run.apri_stray[b]);
    end
    reg_write(REG_CTRL, 32'h1);
    fuzz_write_failed = 0;
    foreach (chan_again[b]) u_chan.push(chan_again[b]);
    foreach (rx_again[b]) u_rx.push(rx_again[b]);
    foreach (apri_again[b]) u_apri.push(apri_again[b]);
    if (fuzz_trace) begin
      $display("fuzz %0d: runs %0d to %0d again, then runs %0d on", cycle, failed, last, at);
    end
  endtask

  // Keeps the beats of a packet that the sender has started, up to its TLAST:
  // the beat on show, or the rest of a packet whose start the block took.
  // Returns 1 when such a packet was found.
  static function bit fuzz_trim_queue(ref beat_t queue[$], input bit shown, input bit open);
    int keep;
    keep = 0;
    if (shown || open) begin
      keep = queue.size();
      foreach (queue[i]) begin
        if (queue[i].last) begin
          keep = i + 1;
          break;
        end
      end
    end
    while (queue.size() > keep) void'(queue.pop_back());
    return shown || open;
  endfunction

  static task fuzz_abort();
    logic [31:0] ctrl;
    fuzz_abort_written = 1;
    if (fuzz_trace) $display("fuzz %0d: abort", cycle);
    reg_write(REG_CTRL, 32'h3);
    reg_read(REG_CTRL, ctrl);
    // an abort with an empty table is ignored and leaves ENABLE set
    if (ctrl[1:0] == 2'b01) begin
      fuzz_note("abort_ignored");
      fuzz_abort_end();
    end else begin
      fuzz_note("abort");
    end
  endtask

  // Reset of the block and of every peer, then an access in the first cycle
  static task fuzz_reset(string why);
    logic [31:0] data;
    beat_t chan_rest[$];
    beat_t rx_rest[$];
    beat_t apri_rest[$];
    if (fuzz_trace) $display("fuzz %0d: %s", cycle, why);

    // what the sender still had, taken between clock edges
    @(negedge clk);
    chan_rest = u_chan.queue;
    rx_rest = u_rx.queue;
    apri_rest = u_apri.queue;
    rst_n <= 0;
    wait_cycles(rng.range(2, 8));
    fuzz_progress(1);
    fuzz_check_cut(chan_rest, rx_rest, apri_rest);
    u_sink.beats.delete();
    fuzz_sink_pos = 0;
    fuzz_open.delete();
    fuzz_packets.delete();
    u_mem.read_error.delete();
    u_mem.write_error.delete();
    fuzz_timeout_run = null;
    fuzz_write_failed = 0;
    fuzz_fetch_failed = 0;
    dsd_model_pkg::dsd_model_reset();
    dsd_model_pkg::dsd_model_config(ill_cond, input_timeout);
    fuzz_runs.delete();
    fuzz_next_check = 0;
    fuzz_status_ptr = 0;
    fuzz_log_pos = u_mem.write_log.size();
    tail = 0;
    fuzz_note(why);
    @(negedge clk);
    rst_n <= 1;
    #1;
    u_axil.read(REG_ID, data);
    if (data != DSD_ID_VALUE) fail($sformatf("ID reads %h in the first cycle after reset", data));
    configure();
  endtask

  // Jobs cut off by a reset. The model finishes them on
  // the beats the sender would still have sent, and every LLR beat that left
  // before the reset must be the beat at the same place in that packet.
  static function void fuzz_check_cut(beat_t chan_rest[$], beat_t rx_rest[$], beat_t apri_rest[$]);
    fuzz_collect();
    foreach (chan_rest[i]) begin
      dsd_model_pkg::dsd_model_push_chan(chan_rest[i].data, chan_rest[i].last,
                                         chan_rest[i].user[CHAN_TUSER_W-1:0]);
    end
    foreach (rx_rest[i]) dsd_model_pkg::dsd_model_push_rx(rx_rest[i].data, rx_rest[i].last, rx_rest[i].user);
    foreach (apri_rest[i]) begin
      dsd_model_pkg::dsd_model_push_apri(apri_rest[i].data, apri_rest[i].last,
                                         apri_rest[i].user[APRI_TUSER_W-1:0]);
    end
    // a packet that lost its TLAST at the end of a batch would have timed out
    if (fuzz_timeout_run != null && fuzz_timeout_run.timeout_end) begin
      dsd_model_pkg::dsd_model_input_timeout(fuzz_timeout_run.model_index);
    end
    void'(dsd_model_pkg::dsd_model_run());

    while (fuzz_next_check < fuzz_runs.size() && (fuzz_packets.size() > 0 || fuzz_open.size() > 0)) begin
      fuzz_run run;
      fuzz_packet_t packet;
      bit complete;
      bit [127:0] record;
      logic [7:0] got[$];
      bit got_flag[$];
      logic [7:0] expected[$];
      bit expected_flag[$];
      bit keep_error;
      bit zero_close;
      int beats;
      run = fuzz_runs[fuzz_next_check];
      if (dsd_model_pkg::dsd_model_job_status(run.model_index, record) == 0) begin
        fuzz_fail(run, "cut by a reset after sending LLRs, and the model cannot finish it");
        break;
      end
      fuzz_next_check++;
      beats = dsd_model_pkg::dsd_model_out_beats(run.model_index);
      if (beats < 0) continue;
      complete = fuzz_packets.size() > 0;
      if (complete) begin
        packet = fuzz_packets.pop_front();
      end else begin
        packet = fuzz_open;
        fuzz_open.delete();
      end
      fuzz_flatten(packet, got, got_flag, keep_error, zero_close);
      fuzz_model_llrs(run.model_index, expected, expected_flag);
      if (keep_error || zero_close || packet.size() > beats || (complete && packet.size() != beats)) begin
        fuzz_fail(run, $sformatf(
                  "cut by a reset: %0d beats (complete %0d, keep error %0d, empty close %0d), model %0d",
                  packet.size(),
                  complete,
                  keep_error,
                  zero_close,
                  beats
                  ));
        continue;
      end
      for (int i = 0; i < got.size(); i++) begin
        if (i >= expected.size() || got[i] != expected[i] || got_flag[i] != expected_flag[i]) begin
          fuzz_dump(run, $sformatf("cut by a reset: LLR %0d differs from the model", i), got, got_flag,
                    expected, expected_flag, i / run.job.llrs_per_re());
          break;
        end
      end
      fuzz_llrs_compared += got.size();
      fuzz_count_unflagged(run, got, got_flag, -1);
      fuzz_reset_cut++;
      fuzz_note(complete ? "reset_cut_complete" : "reset_cut_partial");
    end
    if (fuzz_packets.size() > 0 || fuzz_open.size() > 0) begin
      fail($sformatf("%0d LLR packets and %0d beats before the reset without a job", fuzz_packets.size(),
                     fuzz_open.size()));
    end
    fuzz_abandon_rest();
  endfunction

  static task fuzz_batch(inout int count, input bit final_batch);
    fuzz_run batch[$];
    bit lost_run;
    bit lost_chan;
    bit lost_recovered;
    int lost_k;
    int lost_first;
    bit fetch_then_write;
    bit lost_turn;
    int fetch_at;
    int stall_index;
    bit do_abort;
    bit do_reset;
    bit reset_open;
    bit do_fetch_error;
    bit do_write_error;
    bit mid_error;
    bit end_tlast;
    int write_error_at;
    int turn;
    bit split;
    int split_at;
    longint start;
    longint abort_at;
    longint reset_at;
    logic [31:0] head;
    logic [31:0] status;

    head = '0;
    fuzz_abort_written = 0;
    backpressure(rng.range(0, 6) * 5);

    // Events drawn at random, and one of them by turn, so that a short run meets each kind
    turn = fuzz_batches % 6;
    lost_turn = fuzz_batches % 7 == 6;
    fuzz_batches++;

    // Lost packets in a row take a batch of their own with no other event and
    // no other fault: k lost from job lost_first on, and the jobs behind them
    lost_run = !final_batch && !fuzz_abort_batch && (lost_turn || rng.chance(6));
    lost_recovered = 0;
    if (lost_run) begin
      lost_k = (lost_turn && fuzz_batches % 14 == 7) ? SEQ_WINDOW + 1 : rng.range(1, SEQ_WINDOW + 1);
      lost_chan = rng.chance(50);
      lost_first = rng.range(0, 2);
      count = lost_first + lost_k + ((lost_k > SEQ_WINDOW) ? 3 : 2);
    end

    do_abort = !final_batch && !lost_run && (turn == 0 || rng.chance(12));
    do_reset = !final_batch && !lost_run && !do_abort && (turn == 1 || rng.chance(5));
    do_fetch_error = !final_batch && !lost_run && (turn == 2 || rng.chance(8));
    // a status write that fails after a failed fetch, while the table still holds jobs
    fetch_then_write = do_fetch_error && !do_abort && count > 1 && rng.chance(40);
    fetch_at = fetch_then_write ? rng.range(1, count - 1) : rng.range(0, count - 1);
    do_write_error = !final_batch && !do_abort && !lost_run &&
        (fetch_then_write || turn == 3 || turn == 4 || rng.chance(10));
    if (fetch_then_write) write_error_at = fetch_at - 1;
    else if (turn == 3 && count > 1) write_error_at = rng.range(0, count - 2);
    else write_error_at = do_write_error ? rng.range(0, count - 1) : -1;
    mid_error = do_write_error && write_error_at < count - 1;
    // a re-run of the stalled job would stall again, so a job behind a failed write never stalls
    stall_index = (!mid_error && !lost_run && rng.chance(12)) ? rng.range(0, count - 1) : -1;
    end_tlast = !do_write_error && !lost_run && stall_index < 0 && (turn == 5 || rng.chance(10));
    fuzz_abort_near = do_abort || fuzz_abort_batch;
    fuzz_abort_batch = do_abort;

    // ILL_COND may change only while the ring is idle and disabled
    if (rng.chance(8)) begin
      reg_write(REG_CTRL, 32'h0);
      ill_cond = rng.chance(50) ? 16 : rng.range(0, 1024);
      reg_write(REG_ILL_COND, 32'(ill_cond));
      dsd_model_pkg::dsd_model_config(ill_cond, input_timeout);
      fuzz_note("ill_cond_change");
    end
    reg_write(REG_CTRL, 32'h1);

    // Faults that need the next job's start bit stay off the failed job and the
    // jobs behind it, whose packets are dropped once and sent again
    for (int i = 0; i < count; i++) begin
      bit faults_allowed;
      bit has_next;
      bit near_chan_ok;
      bit near_rx_ok;
      bit near_apri_ok;
      faults_allowed = (stall_index < 0 || i > stall_index) && !lost_run;
      has_next = (i < count - 1) && !(mid_error && i >= write_error_at);
      near_chan_ok = !do_abort && (i == 0 || !batch[i-1].chan_touched);
      near_rx_ok = !do_abort && (i == 0 || !batch[i-1].rx_touched);
      near_apri_ok = !do_abort && (i == 0 || !batch[i-1].apri_touched);
      fuzz_plain_only = lost_run && i >= SEQ_WINDOW;
      batch.push_back(fuzz_make(has_next, i == stall_index, faults_allowed, near_chan_ok, near_rx_ok,
                                i > 0 && batch[i-1].waits_chan, i > 0 && batch[i-1].waits_rx,
                                end_tlast && i == count - 1, near_apri_ok, lost_run));
    end
    fuzz_plain_only = 0;
    if (lost_run) fuzz_lose_run(batch, lost_first, lost_k, lost_chan);
    for (int i = 0; i < count - 1; i++) begin
      if ((stall_index < 0 || i > stall_index) && !mid_error && !lost_run && rng.chance(8)) begin
        fuzz_newer(batch, i, rng.chance(50));
      end
    end
    if (do_write_error && batch[write_error_at].stall_unit < 0) begin
      u_mem.write_error[u_mem.writes_started+write_error_at] = rng.chance(50) ? 2'b10 : 2'b11;
      fuzz_note(mid_error ? "status_write_error_mid" : "status_write_error");
    end
    if (do_fetch_error) begin
      u_mem.read_error[u_mem.reads_started+fetch_at] = rng.chance(50) ? 2'b10 : 2'b11;
      u_mem.read_error_beat = rng.range(0, DESC_BEATS - 1);
      fuzz_note("fetch_error");
      if (fetch_then_write) fuzz_note("fetch_error_write_behind");
    end

    split = (count > 1) && rng.chance(30);
    split_at = split ? rng.range(1, count - 1) : count;
    for (int i = 0; i < split_at; i++) begin
      fuzz_submit(batch[i], rng.chance(25));
      if (i == stall_index || batch[i].timeout_end) fuzz_timeout_run = batch[i];
    end
    kick();
    start = cycle;
    if (split) begin
      wait_cycles(rng.range(0, 150));
      for (int i = split_at; i < count; i++) begin
        fuzz_submit(batch[i], rng.chance(25));
        if (i == stall_index || batch[i].timeout_end) fuzz_timeout_run = batch[i];
      end
      kick();
      fuzz_note("tail_during_traffic");
    end
    abort_at = do_abort ? start + rng.range(0, 250 * count) : -1;
    reset_at = do_reset ? start + rng.range(20, 300 * count) : -1;
    // Every other reset waits for an open LLR packet, up to four times its drawn time,
    // so that a short run also cuts a packet in the middle
    reset_open = do_reset && (fuzz_reset_turn++ % 2 == 1);
    if (reset_open) reset_at = start + 4 * (reset_at - start);

    forever begin
      if (cycle - start > FUZZ_BATCH_LIMIT) begin
        fuzz_hangs++;
        fail($sformatf(
             "hang: ring head %0d, tail %0d after %0d cycles", head[15:0], tail, FUZZ_BATCH_LIMIT));
        for (int i = fuzz_next_check; i < fuzz_runs.size(); i++) begin
          $display("  job %0d ring %0d:%s", fuzz_runs[i].job.seq, fuzz_runs[i].ring_index,
                   fuzz_runs[i].faults);
        end
        fuzz_reset("reset_after_hang");
        break;
      end
      if (reset_at >= 0 && cycle >= reset_at) begin
        fuzz_reset("reset");
        break;
      end
      if (abort_at >= 0 && cycle >= abort_at) begin
        abort_at = -1;
        fuzz_abort();
      end
      if (irq) fuzz_serve_irq();
      fuzz_collect();
      if (reset_open && fuzz_open.size() > 0) begin
        fuzz_note("reset_on_open_packet");
        fuzz_reset("reset");
        break;
      end
      if (lost_run && lost_k > SEQ_WINDOW && !lost_recovered && batch[lost_first].has_write) begin
        fuzz_recover(batch, lost_first, lost_chan);
        lost_recovered = 1;
      end
      reg_read(REG_RING_HEAD, head);
      if (int'(head[15:0]) == tail && abort_at < 0 && reset_at < 0) begin
        reg_read(REG_STATUS, status);
        if (status[2:0] == 0 && !irq) begin
          fuzz_progress(0);
          break;
        end
      end
      wait_cycles(fuzz_wait_rng.range(0, 30));
    end
    u_mem.read_error.delete();
    u_mem.write_error.delete();
    fuzz_timeout_run = null;
  endtask
endclass

class test_fuzz extends fuzz_steps;
  static task run(int default_jobs);
    int fuzz_seed = seed;
    int total;
    int done;
    int lost_total;
    string codes;
    string lost;
    if (!$value$plusargs("fuzz_jobs=%d", total)) total = default_jobs;
    fuzz_trace = $test$plusargs("fuzz_trace");
    // the test runner fixes +seed, so the fuzz seed has a plusarg of its own
    if ($value$plusargs("fuzz_seed=%d", fuzz_seed)) begin
      rng = new(longint'(fuzz_seed));
      u_mem.seed(fuzz_seed);
      u_chan.seed(fuzz_seed + 11);
      u_rx.seed(fuzz_seed + 23);
      u_apri.seed(fuzz_seed + 41);
      u_sink.seed(fuzz_seed + 37);
    end
    fuzz_wait_rng = new(longint'(fuzz_seed) + 1000);
    // sequence numbers wrap past 65535 early in the run
    next_seq = 65400 + (fuzz_seed % 100);
    if (max_cycles == 2_000_000) max_cycles = 10_000 + longint'(total) * 7000;
    input_timeout = FUZZ_TIMEOUT;
    foreach (fuzz_by_code[c]) fuzz_by_code[c] = 0;
    dsd_model_pkg::dsd_model_reset();
    dsd_model_pkg::dsd_model_config(ill_cond, input_timeout);
    fuzz_feed = 1;
    configure();
    // Jobs cut off by a reset are checked only in part, so draw until the checked count is reached
    done = 0;
    while (fuzz_checked < total) begin
      int count;
      int left;
      left = total - fuzz_checked;
      count = rng.chance(20) ? 1 : rng.range(2, 8);
      if (count > left) count = left;
      fuzz_batch(count, count == left);
      done += count;
    end
    fuzz_progress(1);
    fuzz_abandon_rest();
    if (fuzz_packets.size() != 0)
      fail($sformatf("%0d LLR packets without a job", fuzz_packets.size()));

    codes = "";
    for (int c = 0; c <= STATUS_NR_MISMATCH; c++)
      codes = {codes, $sformatf(" code%0d=%0d", c, fuzz_by_code[c])};
    $display("RESULT fuzz drawn=%0d checked=%0d%s hangs=%0d unflagged_corrupted_llrs=%0d", fuzz_drawn,
             fuzz_checked, codes, fuzz_hangs, fuzz_unflagged);
    $display("RESULT fuzz_detail intf_drawn=%0d intf_checked=%0d reset_cut=%0d packet_only=%0d %s",
             fuzz_intf_drawn, fuzz_intf_checked, fuzz_reset_cut, fuzz_packet_only, $sformatf(
             "abandoned=%0d rule_only=%0d failed=%0d llrs=%0d", fuzz_abandoned, fuzz_rule_only,
             fuzz_failed_runs, fuzz_llrs_compared));
    $display("RESULT fuzz_resent jobs=%0d framing_error=%0d", fuzz_resent, fuzz_resent_framing);
    $display("RESULT fuzz_nr8 drawn=%0d checked=%0d mismatch=%0d cut_in_re=%0d stall_in_re=%0d",
             fuzz_nr8_drawn, fuzz_nr8_checked, fuzz_count_part("nr_mismatch_"),
             fuzz_count_part("rx_cut_in_re_"), fuzz_count("stall_in_re"));
    $display("RESULT fuzz_abort aborts=%0d ignored=%0d timeouts=%0d timeouts_near_abort=%0d",
             fuzz_count("abort"), fuzz_count("abort_ignored"), fuzz_count("input_timeout"),
             fuzz_abort_timeouts);
    $display("RESULT fuzz_apri drawn=%0d checked=%0d %s %s", fuzz_apri_drawn, fuzz_apri_checked,
             $sformatf("short=%0d long=%0d extra_start=%0d lost=%0d lost_start=%0d stale_own=%0d",
                       fuzz_count("apri_short"), fuzz_count("apri_long"), fuzz_count("apri_extra_start"),
                       fuzz_count("apri_lost"), fuzz_count("apri_lost_start"), fuzz_count("apri_stale_own")),
             $sformatf("stale_copy=%0d stray_own=%0d stray_stale=%0d clamp=%0d scale_error=%0d",
                       fuzz_count("apri_stale_copy"), fuzz_count("apri_stray_own"),
                       fuzz_count("apri_stray_stale"), fuzz_count_part("+clamp"),
                       fuzz_count("desc_APRI_SCALE")));
    lost = "";
    lost_total = 0;
    for (int k = 1; k <= SEQ_WINDOW + 1; k++) begin
      int drawn;
      drawn = fuzz_lost_runs.exists(k) ? fuzz_lost_runs[k] : 0;
      lost_total += drawn;
      lost = {lost, $sformatf(" k%0d=%0d", k, drawn)};
    end
    $display("RESULT fuzz_lost runs=%0d%s recovered=%0d table_fails=%0d", lost_total, lost,
             fuzz_lost_recovered, fuzz_lost_table_fails);
    foreach (fuzz_events[name]) $display("fuzz event %s: %0d", name, fuzz_events[name]);
    if (fuzz_hangs != 0) fail($sformatf("%0d hangs", fuzz_hangs));
    if (fuzz_unflagged != 0) fail($sformatf("%0d unflagged corrupted LLRs", fuzz_unflagged));
    if (fuzz_lost_table_fails != 0) begin
      fail($sformatf("%0d jobs in runs of lost packets against the interface chapter's table",
                     fuzz_lost_table_fails));
    end
    if (total >= 150 && (lost_total == 0 || fuzz_lost_recovered == 0)) begin
      fail("fuzz never drew lost packets in a row, or never the host's recovery");
    end
    if (total >= 2000 && lost_total < 20) begin
      fail($sformatf("only %0d runs of lost packets in a row", lost_total));
    end
    if (fuzz_resent_framing != 0) begin
      fail($sformatf("%0d jobs sent again after a failed status write ended as FRAMING_ERROR",
                     fuzz_resent_framing));
    end
    if (total >= 150 && 4 * fuzz_intf_drawn < fuzz_drawn) begin
      fail($sformatf("only %0d of %0d jobs drawn in interference mode", fuzz_intf_drawn, fuzz_drawn));
    end
    if (total >= 150 && 5 * fuzz_apri_drawn < fuzz_drawn) begin
      fail($sformatf("only %0d of %0d jobs drawn iterative", fuzz_apri_drawn, fuzz_drawn));
    end
    if (total >= 150 && 10 * fuzz_nr8_drawn < 3 * fuzz_drawn) begin
      fail($sformatf("only %0d of %0d jobs drawn at eight receive antennas", fuzz_nr8_drawn, fuzz_drawn));
    end
    if (total >= 150 && fuzz_count_part("nr_mismatch_") == 0) fail("fuzz never drew an NR mismatch");
    if (total >= 1000) begin
      string cuts[] = '{"rx_cut_in_re_short", "rx_cut_in_re_extra_tlast", "rx_cut_in_re_extra_start",
                        "stall_in_re"};
      foreach (cuts[c]) if (fuzz_count(cuts[c]) == 0) fail({"fuzz never drew ", cuts[c]});
    end

    // every kind of event must have been drawn in a run of this size
    if (total >= 150) begin
      string needed[] = '{
          "abort",
          "reset",
          "fetch_error",
          "status_write_error",
          "status_write_error_mid",
          "status_write_error_behind",
          "no_status_checked",
          "input_timeout",
          "failed_status_write_checked",
          "reset_cut_partial",
          "tail_during_traffic",
          "reserved_bits",
          "stale_age32767",
          "stale_age32768",
          "stale_age_other",
          "lost_run",
          "lost_run_recovery",
          "apri_short",
          "apri_long",
          "apri_stale_copy",
          "apri_stray_own",
          "apri_stray_stale",
          "nr8_intf_job",
          "nr8_apri_job"
      };
      foreach (needed[n]) if (fuzz_count(needed[n]) == 0) fail({"fuzz never drew ", needed[n]});
      if (fuzz_count_part("lost_tlast_end") == 0) fail("fuzz never drew a lost TLAST at a batch end");
      if (fuzz_by_code[STATUS_FIELD_ERROR] == 0 || fuzz_by_code[STATUS_LENGTH_ERROR] == 0 ||
          fuzz_by_code[STATUS_FRAMING_ERROR] == 0 || fuzz_by_code[STATUS_ABORTED] == 0 ||
          fuzz_by_code[STATUS_INPUT_TIMEOUT] == 0) begin
        fail("a completion code was never reported");
      end
    end
    if (total >= 1000) begin
      string faults[] = '{
          "short",
          "long",
          "extra_tlast",
          "extra_start",
          "drop_beat",
          "dup_beat",
          "stale_copy",
          "lost",
          "lost_tlast",
          "lost_start",
          "stale_own",
          "newer1",
          "newer2",
          "lost_tlast_end"
      };
      string fields[] = '{
          "NT",
          "NS",
          "NI",
          "T1",
          "B",
          "LLR_SCALE",
          "LMAX",
          "SYM_FIRST",
          "SYM_COUNT",
          "SYM_SUM",
          "PRB_FIRST",
          "PRB_COUNT",
          "PRB_SUM",
          "N_UNUSED",
          "G_UNUSED",
          "CAND_UNUSED",
          "B_UNUSED",
          "I_B",
          "I_B_UNUSED",
          "I_N",
          "I_G",
          "I_CAND",
          "I_BUDGET",
          "NR"
      };
      string apri_kinds[] = '{
          "apri_extra_start",
          "apri_lost",
          "apri_lost_start",
          "apri_stale_own",
          "apri_stale_age1",
          "apri_stale_age32767",
          "apri_stale_age32768",
          "apri_stale_age_other",
          "desc_APRI_SCALE"
      };
      string apri_data[] = '{"apri_data_gauss", "apri_data_against", "apri_data_uniform", "apri_data_zero"};
      string data[] = '{
          "zero_column",
          "tiny_column",
          "huge_channel",
          "sigma0",
          "saturated",
          "tiny_sigma2",
          "huge_sigma2"
      };
      foreach (faults[f]) begin
        if (fuzz_count({"chan_", faults[f]}) == 0) fail({"fuzz never drew chan_", faults[f]});
        if (fuzz_count({"rx_", faults[f]}) == 0) fail({"fuzz never drew rx_", faults[f]});
      end
      if (fuzz_count("chan_header_set") == 0 || fuzz_count("chan_header_clear") == 0) begin
        fail("fuzz never drew a header bit error of both kinds");
      end
      if (fuzz_count("stale_age1") == 0) fail("fuzz never drew a stale packet 1 job old");
      foreach (apri_kinds[k]) if (fuzz_count(apri_kinds[k]) == 0) fail({"fuzz never drew ", apri_kinds[k]});
      foreach (apri_data[d]) if (fuzz_count_part(apri_data[d]) == 0) fail({"fuzz never drew ", apri_data[d]});
      if (fuzz_count_part("+clamp") == 0) fail("fuzz never drew a-priori bytes of -128");
      if (fuzz_count($sformatf("stale_age%0d", 65536 - SEQ_WINDOW - 1)) == 0) begin
        fail("fuzz never drew a stale packet numbered SEQ + W + 1");
      end
      if (fuzz_abort_timeouts == 0) begin
        fail("the model declared no time-out in or right after a batch with an abort");
      end
      if (fuzz_count("fetch_then_write_error") == 0) begin
        fail("fuzz never saw a status write fail after a failed fetch");
      end
      foreach (fields[f])
      if (fuzz_count({"desc_", fields[f]}) == 0) fail({"fuzz never drew desc_", fields[f]});
      foreach (data[d]) if (fuzz_count_part(data[d]) == 0) fail({"fuzz never drew data ", data[d]});
    end
  endtask
endclass
