// Tests of tb_top, selected by +test=NAME

// Random backpressure on every port
function automatic void backpressure(int percent);
  u_mem.ar_stall = percent;
  u_mem.r_stall = percent;
  u_mem.aw_stall = percent;
  u_mem.w_stall = percent;
  u_mem.b_stall = percent;
  u_chan.gap_percent = percent;
  u_rx.gap_percent = percent;
  u_apri.gap_percent = percent;
  u_sink.stall_percent = percent;
  u_axil.data_delay = percent % 3;
endfunction

function automatic tb_job plain_job(int nt, int mod, int prbs, int symbols, real snr_db,
                                    int nr = 4);
  tb_job job;
  job = new_job();
  job.nr = nr;
  job.nt = nt;
  job.ns = nt;
  foreach (job.mod[l]) job.mod[l] = mod;
  job.prb_count = prbs;
  job.sym_count = symbols;
  job.prb_first = 10;
  job.sym_first = 2;
  fill(job, snr_db);
  job.build_packets();
  return job;
endfunction

// Groups that the relative ill-conditioning test must flag whatever the
// ordering: a column whose whole energy is below ILL_COND * sigma^2.
function automatic void mark_weak_columns(tb_job job);
  for (int g = 0; g < job.num_prbs() * GROUPS_PER_PRB; g++) begin
    real limit;
    bit  flagged;
    limit   = real'(ill_cond) / 256.0 * real'(job.sigma2[g/GROUPS_PER_PRB]);
    flagged = 0;
    for (int l = 0; l < job.nt; l++) begin
      real energy;
      energy = 0.0;
      for (int r = 0; r < job.nr; r++) begin
        real h_re;
        real h_im;
        h_re = real'($signed(job.h_row(g, r)[32*l+:16]));
        h_im = real'($signed(job.h_row(g, r)[32*l+16+:16]));
        energy += h_re * h_re + h_im * h_im;
      end
      if (energy < 0.95 * limit) flagged = 1;
    end
    if (flagged) for (int s = 0; s < GROUP_RES; s++) job.erase_missing[g*GROUP_RES+s] = 1;
  end
endfunction

// Interrupt causes seen while the test served irq
function automatic void expect_irq(int required, int forbidden);
  if ((irq_seen & required) != required || (irq_seen & forbidden) != 0) begin
    fail($sformatf(
         "IRQ_STATUS causes seen %b, required %b, forbidden %b",
         irq_seen[3:0],
         required[3:0],
         forbidden[3:0]
         ));
  end
endfunction

function automatic void require_sign_ber(real limit);
  real ber;
  if (sign_bits == 0) begin
    fail("no detected LLR to check signs on");
    return;
  end
  ber = real'(sign_errors) / real'(sign_bits);
  $display("RESULT sign_ber=%0.5f", ber);
  if (ber > limit) fail($sformatf("sign BER %0.5f above %0.5f at high SNR", ber, limit));
endfunction

task automatic wait_irq(int bit_index, longint limit, output bit seen);
  logic [31:0] status;
  longint start;
  start = cycle;
  seen  = 0;
  while (cycle - start < limit) begin
    while (!irq && cycle - start < limit) @(posedge clk);
    if (!irq) break;
    reg_read(REG_IRQ_STATUS, status);
    if (status != 0) begin
      irq_seen |= int'(status);
      reg_write(REG_IRQ_STATUS, status);
    end
    if (status[bit_index]) begin
      seen = 1;
      return;
    end
  end
endtask

task automatic wait_beats(int count, longint limit);
  longint start;
  start = cycle;
  while (u_sink.received < count && cycle - start < limit) @(posedge clk);
  if (u_sink.received < count) fail($sformatf("only %0d LLR beats of %0d", u_sink.received, count));
endtask

task automatic abort_and_wait();
  bit seen;
  reg_write(REG_CTRL, 32'h3);
  wait_irq(IRQ_ABORT_DONE, 200_000, seen);
  if (!seen) fail("ABORT_DONE never set");
  reg_expect(REG_CTRL, 32'h3, 32'h0, "after abort");
  reg_expect(REG_STATUS, 32'h7, 32'h0, "after abort");
endtask

// A clean job after a disturbance, checked exactly
task automatic clean_job_after();
  tb_job job;
  job = plain_job(4, 1, 2, 1, 25.0);
  submit(job);
  reg_write(REG_CTRL, 32'h1);
  kick();
  run_until_done();
endtask

// Reset alone, for a netlist that starts from X: the control outputs are
// checked every cycle from the fourth after the release
class test_reset_known;
  static task run();
    wait_cycles(KNOWN_AFTER_RESET + 16);
    if (known_checks < 16) fail($sformatf("control outputs checked in %0d cycles only", known_checks));
    reg_expect(REG_ID, 32'hFFFF_FFFF, DSD_ID_VALUE, "ID");
    reg_expect(REG_STATUS, 32'h3F7, 32'h0, "idle STATUS");
  endtask
endclass

class test_smoke;
  static task run();
    tb_job job;
    backpressure(10);
    configure();
    job = plain_job(4, 1, 2, 1, 25.0);
    submit(job);
    kick();
    run_until_done();
    check_jobs();
    expect_irq(1 << IRQ_JOB_DONE, ~(1 << IRQ_JOB_DONE));
    require_sign_ber(0.01);
    reg_expect(REG_ID, 32'hFFFF_FFFF, DSD_ID_VALUE, "ID");
    reg_expect(REG_STATUS, 32'h3F7, 32'h0, "idle STATUS");
  endtask
endclass

class test_plain_random;
  static task run();
    backpressure(20);
    u_mem.ar_stall = 50;
    u_mem.aw_stall = 50;
    u_mem.w_stall = 50;
    next_seq = 65530;
    configure();
    for (int j = 0; j < 12; j++) begin
      tb_job job;
      job = new_job();
      random_shape(job);
      fill(job, 12.0 + 20.0 * rng.uniform(), 1024.0, rng.chance(50) ? 0.7 : 0.0);
      job.build_packets();
      submit(job);
      if (j == 5) kick();
    end

    // every modulation on all four layers, so on every level whatever the order
    for (int mod = 0; mod < 4; mod++) submit(plain_job(4, mod, 1, 1, 20.0 + 4.0 * mod));
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

class test_back_to_back;
  static task run();
    backpressure(5);
    configure();
    for (int j = 0; j < 8; j++) submit(plain_job(rng.range(2, 4), rng.range(0, 2), 2, 1, 25.0));
    kick();
    run_until_done();
    check_jobs();
    $display("RESULT two_jobs_cycles=%0d", two_jobs_cycles);
    if (two_jobs_cycles == 0) fail("never two jobs in the table");
  endtask
endclass

class test_random_caps;
  static task run();
    backpressure(15);
    configure();
    for (int j = 0; j < 10; j++) begin
      tb_job job;
      job = new_job();
      random_shape(job, 2);
      job.t1 = rng.range(job.nt, (j < 5) ? 40 : 255);
      foreach (job.b[l]) job.b[l] = rng.range(1, 8);
      job.lmax = rng.range(64, 40 * 64);
      job.llr_scale = rng.range(1, 255);
      fill(job, 5.0 + 25.0 * rng.uniform());
      job.build_packets();
      submit(job);
    end
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

class test_t1_eq_nt;
  static task run();
    backpressure(10);
    configure();
    for (int nt = 1; nt <= 4; nt++) begin
      tb_job job;
      job = new_job();
      job.nt = nt;
      job.ns = nt;
      foreach (job.mod[l]) job.mod[l] = (nt + l) % 4;
      job.t1 = nt;
      job.prb_count = 2;
      fill(job, 8.0);
      job.build_packets();
      submit(job);
    end
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// DR-6: an all-zero column at three noise levels
class test_zero_column;
  static task run();
    real snr[3] = '{30.0, 15.0, 3.0};
    backpressure(10);
    configure();
    for (int j = 0; j < 3; j++) begin
      tb_job job;
      real   col_amp[MAX_LAYERS];
      job = new_job();
      job.nt = 4;
      job.ns = 4;
      job.prb_count = 2;
      foreach (col_amp[l]) col_amp[l] = 1024.0;
      col_amp[j%4+1] = 0.0;
      job.generate_random(rng, snr[j], col_amp, 0.0);
      mark_weak_columns(job);
      job.build_packets();
      submit(job);
    end
    kick();
    run_until_done();
    check_jobs();
    foreach (jobs[j]) begin
      if (jobs[j].got_erased_res != jobs[j].num_res()) begin
        fail($sformatf(
             "job %0d: %0d of %0d REs erased with a zero column",
             jobs[j].seq,
             jobs[j].got_erased_res,
             jobs[j].num_res()
             ));
      end
    end
  endtask
endclass

// DR-4: sigma^2 = 0 and saturated PRBs between normal ones
class test_sigma0_sat;
  static task run();
    tb_job job;
    backpressure(10);
    configure();
    job = new_job();
    job.nt = 3;
    job.ns = 3;
    job.prb_count = 6;
    fill(job, 25.0);
    job.sigma2[1] = 0;
    job.sat[2] = 1;
    job.sigma2[4] = 0;
    job.sat[4] = 1;
    for (int p = 0; p < job.num_prbs(); p++) begin
      if (job.sigma2[p] == 0 || job.sat[p]) begin
        for (int s = 0; s < RES_PER_PRB; s++) job.erase_missing[p*RES_PER_PRB+s] = 1;
      end
    end
    job.build_packets();
    submit(job);
    kick();
    run_until_done();
    check_jobs();
    if (jobs[0].got_code != STATUS_OK) fail("erasures of the input changed the job code");
  endtask
endclass

// DR-7: lost TLAST on each stream and an extra start bit
class test_lost_tlast;
  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    tb_job job_d;
    tb_job job_e;
    tb_job job_f;
    backpressure(10);
    configure();
    job_a = plain_job(2, 1, 2, 1, 25.0);
    job_a.rx_pkt[job_a.rx_pkt.size()-1].last = 0;
    job_a.exp_code = STATUS_LENGTH_ERROR;
    job_b = plain_job(2, 1, 2, 1, 25.0);
    job_c = plain_job(2, 2, 2, 1, 25.0);
    job_c.chan_pkt[job_c.chan_pkt.size()-1].last = 0;
    job_c.exp_code = STATUS_LENGTH_ERROR;
    job_d = plain_job(2, 1, 2, 1, 25.0);
    job_e = plain_job(4, 1, 3, 1, 25.0);
    job_e.rx_pkt[17].user[0] = 1'b1;
    job_e.rx_pkt[17].user[16:1] = 16'(job_e.seq);
    job_e.mark_missing_from(17);
    job_e.exp_code = STATUS_LENGTH_ERROR;
    job_f = plain_job(4, 1, 2, 1, 25.0);
    submit(job_a);
    submit(job_b);
    submit(job_c);
    submit(job_d);
    submit(job_e);
    submit(job_f);
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// A TLAST inside a packet with the rest of the packet still following. The
// rest has no start bit, so it can belong to no job and must be dropped.
class test_extra_tlast;
  static task run();
    tb_job job;
    backpressure(10);
    configure();
    job = plain_job(2, 1, 2, 1, 25.0);
    job.rx_pkt[14].last = 1;
    job.mark_missing_from(15);
    job.exp_code = STATUS_LENGTH_ERROR;
    submit(job);
    submit(plain_job(3, 1, 2, 1, 25.0));
    job = plain_job(2, 1, 3, 1, 25.0);
    job.chan_pkt[CHAN_BEATS_NR4-1].last = 1;
    job.mark_missing_from(RES_PER_PRB);
    job.exp_code = STATUS_LENGTH_ERROR;
    submit(job);
    submit(plain_job(4, 1, 2, 1, 25.0));
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// One lost packet costs one flagged job; stale packets are dropped
class test_lost_packet;
  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    tb_job job_d;
    tb_job job_stale;
    backpressure(10);
    configure();
    job_a = plain_job(2, 1, 2, 1, 25.0);
    job_a.rx_pkt.delete();
    job_a.mark_missing_from(0);
    job_a.exp_code = STATUS_FRAMING_ERROR;
    job_b = plain_job(3, 1, 2, 1, 25.0);
    job_c = plain_job(2, 0, 2, 1, 25.0);
    job_c.chan_pkt.delete();
    job_c.mark_missing_from(0);
    job_c.exp_code = STATUS_FRAMING_ERROR;
    job_d = plain_job(4, 1, 2, 1, 25.0);
    // a stale copy with an older sequence number ahead of D on both streams
    job_stale = plain_job(4, 1, 1, 1, 25.0);
    foreach (job_stale.rx_pkt[i])
      if (job_stale.rx_pkt[i].user[0]) job_stale.rx_pkt[i].user[16:1] = 16'(job_d.seq - 7);
    job_stale.chan_pkt[0].data[63:48] = 16'(job_d.seq - 7);
    submit(job_a);
    submit(job_b);
    submit(job_c);
    foreach (job_stale.chan_pkt[i]) u_chan.push(job_stale.chan_pkt[i]);
    foreach (job_stale.rx_pkt[i]) u_rx.push(job_stale.rx_pkt[i]);
    submit(job_d);
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

class test_short_long;
  static task run();
    tb_job job;
    backpressure(10);
    configure();
    // short y packet
    job = plain_job(2, 1, 2, 1, 25.0);
    while (job.rx_pkt.size() > 15) void'(job.rx_pkt.pop_back());
    job.rx_pkt[14].last = 1;
    job.mark_missing_from(15);
    job.exp_code = STATUS_LENGTH_ERROR;
    submit(job);
    // long y packet
    job = plain_job(2, 1, 2, 1, 25.0);
    job.rx_pkt[job.rx_pkt.size()-1].last = 0;
    for (int i = 0; i < 5; i++) begin
      beat_t extra;
      extra = job.rx_pkt[i];
      extra.user = '0;
      extra.last = (i == 4);
      job.rx_pkt.push_back(extra);
    end
    job.exp_code = STATUS_LENGTH_ERROR;
    submit(job);
    // short channel packet
    job = plain_job(2, 1, 3, 1, 25.0);
    while (job.chan_pkt.size() > CHAN_BEATS_NR4) void'(job.chan_pkt.pop_back());
    job.chan_pkt[CHAN_BEATS_NR4-1].last = 1;
    job.mark_missing_from(RES_PER_PRB);
    job.exp_code = STATUS_LENGTH_ERROR;
    submit(job);
    // long channel packet
    job = plain_job(2, 1, 2, 1, 25.0);
    job.chan_pkt[job.chan_pkt.size()-1].last = 0;
    for (int i = 1; i < 5; i++) begin
      beat_t extra;
      extra = job.chan_pkt[i];
      extra.last = (i == 4);
      job.chan_pkt.push_back(extra);
    end
    job.exp_code = STATUS_LENGTH_ERROR;
    submit(job);
    job = plain_job(3, 2, 2, 1, 25.0);
    submit(job);
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// Undeclared interference 10 dB above each layer, with a tiny sigma^2
class test_interference;
  static task run();
    backpressure(10);
    configure();
    for (int j = 0; j < 3; j++) begin
      tb_job job;
      real   col_amp[MAX_LAYERS];
      job = new_job();
      job.nt = j + 2;
      job.ns = job.nt;
      foreach (job.mod[l]) job.mod[l] = (j == 2) ? 3 : 1;
      job.prb_count = 2;
      foreach (col_amp[l]) col_amp[l] = 700.0;
      job.generate_random(rng, 40.0, col_amp, 0.0, 10.0);
      foreach (job.sigma2[p]) job.sigma2[p] = 2;
      job.build_packets();
      submit(job);
    end
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// A tiny column beside a huge one must end as erasures
class test_tiny_column;
  static task run();
    backpressure(10);
    configure();
    for (int j = 0; j < 2; j++) begin
      tb_job job;
      real   col_amp[MAX_LAYERS];
      job = new_job();
      job.nt = 4;
      job.ns = 4;
      foreach (job.mod[l]) job.mod[l] = 2;
      job.prb_count = 2;
      col_amp = '{6000.0, 2.0, 500.0, 500.0};
      if (j == 1) col_amp = '{500.0, 500.0, 6000.0, 1.0};
      job.generate_random(rng, 20.0, col_amp, 0.0);
      mark_weak_columns(job);
      job.build_packets();
      submit(job);
    end
    kick();
    run_until_done();
    check_jobs();
    foreach (jobs[j]) begin
      if (jobs[j].got_erased_res != jobs[j].num_res()) begin
        fail($sformatf(
             "job %0d: only %0d of %0d REs erased beside a tiny column",
             jobs[j].seq,
             jobs[j].got_erased_res,
             jobs[j].num_res()
             ));
      end
    end
  endtask
endclass

// Two PRBs 30 dB apart in one job: the clip holds in LLR units on both
class test_sigma_spread;
  static task run();
    tb_job job;
    tb_job noisy;
    int clip;
    int peak[2];
    int count;
    backpressure(10);
    configure();
    job = new_job();
    job.prb_count = 2;
    job.lmax = 8 * 64;
    job.llr_scale = 16;
    fill(job, 30.0);
    noisy = new(0);
    noisy.prb_count = 2;
    noisy.generate_random(rng, 0.0, '{1024.0, 1024.0, 1024.0, 1024.0}, 0.0);
    job.sigma2[1] = noisy.sigma2[1];
    for (int i = GROUPS_PER_PRB * RX_PER_BEAT; i < 2 * GROUPS_PER_PRB * RX_PER_BEAT; i++)
      job.h_beat[i] = noisy.h_beat[i];
    for (int r = RES_PER_PRB; r < 2 * RES_PER_PRB; r++) begin
      job.y_beat[r]  = noisy.y_beat[r];
      job.tx_bits[r] = noisy.tx_bits[r];
    end
    job.build_packets();
    submit(job);
    kick();
    run_until_done();
    collect_packets();
    clip  = (job.lmax * job.llr_scale + 512) >> 10;
    peak  = '{0, 0};
    count = job.llrs_per_re();
    if (packets.size() > 0) begin
      for (int i = 0; i < packets[0].llr.size(); i++) begin
        int value;
        value = $signed(packets[0].llr[i]);
        if (value < 0) value = -value;
        if (value > peak[(i/count)/RES_PER_PRB]) peak[(i/count)/RES_PER_PRB] = value;
      end
    end
    check_jobs();
    $display("RESULT clip=%0d peak_prb0=%0d peak_prb1=%0d", clip, peak[0], peak[1]);
    if (peak[0] > clip || peak[1] > clip) fail("an LLR exceeds the clip");
    if (peak[0] != clip) fail("the clean PRB never reaches the clip");
  endtask
endclass

class test_abort_mid;
  static task run();
    tb_job job_a;
    tb_job job_b;
    backpressure(10);
    configure();
    job_a = plain_job(4, 1, 8, 2, 20.0);
    job_a.check_mode = CHECK_ABORT;
    job_a.exp_code = STATUS_ABORTED;
    job_b = plain_job(4, 1, 2, 1, 20.0);
    job_b.check_mode = CHECK_ABORT;
    job_b.exp_code = STATUS_ABORTED;
    submit(job_a);
    submit(job_b);
    kick();
    wait_beats(10, 100_000);
    abort_and_wait();
    clean_job_after();
    check_jobs();
    expect_irq((1 << IRQ_JOB_ERROR) | (1 << IRQ_ABORT_DONE), 1 << IRQ_BUS_ERROR);
  endtask
endclass

// DR-8: abort with every reorder entry full while the sink holds still
class test_abort_full;
  static task run();
    tb_job job_a;
    longint start;
    int full_run;
    backpressure(5);
    configure();
    job_a = plain_job(4, 1, 16, 1, 20.0);
    job_a.check_mode = CHECK_ABORT;
    job_a.exp_code = STATUS_ABORTED;
    submit(job_a);
    u_sink.hold = 1;
    kick();
    start = cycle;
    full_run = 0;
    while (full_run < 200 && cycle - start < 200_000) begin
      @(posedge clk);
`ifdef DSD_NETLIST
      fail("the test reads the reorder buffer's allocation ready, which a netlist does not have");
      break;
`else
      full_run = dut.rob_rot_alloc_ready ? 0 : full_run + 1;
`endif
    end
    if (full_run < 200) fail("reorder buffer never filled");
    abort_and_wait_with_sink();
    clean_job_after();
    check_jobs();
  endtask
endclass

task automatic abort_and_wait_with_sink();
  bit seen;
  reg_write(REG_CTRL, 32'h3);
  wait_cycles(300);
  u_sink.hold = 0;
  wait_irq(IRQ_ABORT_DONE, 200_000, seen);
  if (!seen) fail("ABORT_DONE never set");
  reg_expect(REG_CTRL, 32'h3, 32'h0, "after abort");
endtask

// Abort once every released RE of an unfinished job has left
class test_abort_closed;
  static task run();
    tb_job  job_a;
    longint start;
    backpressure(0);
    configure();
    job_a = plain_job(4, 1, 4, 1, 25.0);
    job_a.check_mode = CHECK_ABORT;
    job_a.exp_code = STATUS_ABORTED;
    job_a.rx_pkt[2*RES_PER_PRB].delay = 6000;
    job_a.chan_pkt[2*CHAN_BEATS_NR4].delay = 6000;
    submit(job_a);
    kick();
    wait_beats(2 * RES_PER_PRB, 50_000);
    wait_cycles(200);
    if (u_sink.received != 2 * RES_PER_PRB) fail("unexpected LLR beats before the abort");
    abort_and_wait();
    clean_job_after();
    collect_packets();
    if (packets.size() > 0 && !packets[0].zero_close) fail("packet not closed by an empty beat");
    check_jobs();
  endtask
endclass

class test_abort_empty;
  static task run();
    logic [31:0] status;
    backpressure(10);
    configure();
    reg_write(REG_CTRL, 32'h3);
    wait_cycles(200);
    reg_expect(REG_CTRL, 32'h3, 32'h1, "abort with an empty table");
    reg_read(REG_IRQ_STATUS, status);
    if (status[IRQ_ABORT_DONE]) fail("ABORT_DONE set by an ignored abort");
    clean_job_after();
    check_jobs();
  endtask
endclass

// Register reset values, field widths, byte strobes and interrupt masking
class test_registers;
  static task run();
    tb_job job;
    logic [31:0] head;
    longint start;
    bit irq_rose;
    backpressure(10);
    u_axil.resp_stall = 30;
    reg_expect(REG_ID, 32'hFFFF_FFFF, DSD_ID_VALUE, "ID");
    reg_expect(REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL reset value");
    reg_expect(REG_STATUS, 32'hFFFF_FFFF, 32'h0, "STATUS reset value");
    reg_expect(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS reset value");
    reg_expect(REG_ILL_COND, 32'hFFFF_FFFF, 32'(ILL_COND_RESET), "ILL_COND reset value");
    reg_expect(REG_INPUT_TIMEOUT, 32'hFFFF_FFFF, 32'(INPUT_TIMEOUT_RESET),
               "INPUT_TIMEOUT reset value");
    reg_write(REG_RING_BASE, 32'hFFFF_FFFF);
    reg_expect(REG_RING_BASE, 32'hFFFF_FFFF, 32'hFFFF_FFC0, "RING_BASE width");
    reg_write(REG_RING_SIZE, 32'hFFFF_FFFF);
    reg_expect(REG_RING_SIZE, 32'hFFFF_FFFF, 32'h0000_FFFF, "RING_SIZE width");
    reg_write(REG_INPUT_TIMEOUT, 32'hFFFF_FFFF);
    reg_expect(REG_INPUT_TIMEOUT, 32'hFFFF_FFFF, 32'h00FF_FFFF, "INPUT_TIMEOUT width");
    u_axil.write(REG_INPUT_TIMEOUT, 32'h0012_3456, 4'b0010);
    reg_expect(REG_INPUT_TIMEOUT, 32'hFFFF_FFFF, 32'h00FF_34FF, "INPUT_TIMEOUT byte strobe");
    reg_write(12'h0F0, 32'hFFFF_FFFF);
    reg_expect(12'h0F0, 32'hFFFF_FFFF, 32'h0, "unmapped offset");

    // a job with every interrupt masked: irq stays low, IRQ_STATUS still records
    input_timeout = int'(INPUT_TIMEOUT_RESET);
    configure();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    job = plain_job(2, 1, 1, 1, 25.0);
    submit(job);
    kick();
    start = cycle;
    irq_rose = 0;
    head = '0;
    while (head[15:0] != 16'(tail) && cycle - start < 100_000) begin
      if (irq) irq_rose = 1;
      reg_read(REG_RING_HEAD, head);
    end
    if (irq_rose) fail("irq rose with IRQ_ENABLE = 0");
    reg_expect(REG_IRQ_STATUS, 32'hF, 32'h1, "IRQ_STATUS with interrupts masked");
    reg_write(REG_IRQ_ENABLE, 32'h1);
    wait_cycles(4);
    if (!irq) fail("irq low with JOB_DONE pending and enabled");
    reg_write(REG_IRQ_STATUS, 32'h1);
    wait_cycles(4);
    if (irq) fail("irq high after JOB_DONE was cleared");
    reg_expect(REG_IRQ_STATUS, 32'hF, 32'h0, "IRQ_STATUS after write of 1");
    check_jobs();
  endtask
endclass

// Malformed descriptors between good jobs
class test_field_error;
  static task run();
    backpressure(10);
    configure();
    for (int j = 0; j < 15; j++) begin
      tb_job job;
      job = plain_job(2, 1, 1, 1, 25.0);
      case (j)
        0: job.nt = 0;
        1: job.nt = 5;
        2: job.ns = 0;
        3: job.ns = 3;
        4: begin
          job.ns   = 1;
          job.ni   = 1;
          job.cand = 3;
        end
        5: job.t1 = 1;
        6: job.b[1] = 0;
        7: job.b[0] = 9;
        8: job.llr_scale = 0;
        9: job.lmax = 0;
        10: job.sym_count = 0;
        11: begin
          job.sym_first = 10;
          job.sym_count = 5;
        end
        12: job.prb_count = 0;
        13: begin
          job.prb_first = 200;
          job.prb_count = 74;
        end
        default: job.prb_first = 273;
      endcase
      submit(job);
      if (!job.reject) fail($sformatf("field case %0d not rejected by the testbench rules", j));
      if (j % 3 == 2) begin
        submit(plain_job(2, 1, 1, 1, 25.0));
        kick();
        run_until_done();
      end
    end
    submit(plain_job(4, 1, 2, 1, 25.0));
    kick();
    run_until_done();
    check_jobs();
    expect_irq((1 << IRQ_JOB_DONE) | (1 << IRQ_JOB_ERROR), 1 << IRQ_BUS_ERROR);
    reg_expect(REG_STATUS, 32'hF3, 32'h0, "STATUS after the last good job");
    if (u_chan.pending() != 0 || u_rx.pending() != 0) fail("input packets not drained");
  endtask
endclass

class test_bus_error;
  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    tb_job job_d;
    bit seen;
    bit reached;
    backpressure(10);
    configure();

    // DECERR on the second descriptor fetch
    job_a = plain_job(2, 1, 2, 1, 25.0);
    job_b = plain_job(2, 1, 2, 1, 25.0);
    submit(job_a);
    submit(job_b);
    u_mem.read_error[1]   = 2'b11;
    u_mem.read_error_beat = 2;
    kick();
    wait_irq(IRQ_BUS_ERROR, 200_000, seen);
    if (!seen) fail("no BUS_ERROR interrupt after a failed fetch");
    wait_head(1, 100_000, reached);
    if (!reached) fail("job before the failed fetch did not complete");
    wait_cycles(100);
    reg_expect(REG_STATUS, 32'h2, 32'h2, "HALTED after a failed fetch");
    reg_expect(REG_RING_HEAD, 32'hFFFF, 32'd1, "RING_HEAD on the failed descriptor");
    u_mem.read_error.delete();
    reg_write(REG_CTRL, 32'h1);
    reg_expect(REG_STATUS, 32'h2, 32'h0, "HALTED after re-enable");
    job_c = plain_job(3, 1, 2, 1, 25.0);
    submit(job_c);
    kick();
    run_until_done();

    // SLVERR on the next status write: the job runs again after re-enable
    job_d = plain_job(2, 2, 2, 1, 25.0);
    job_d.packet_count = 2;
    job_d.expect_failed_writes = 1;
    u_mem.write_error[u_mem.writes_started] = 2'b10;
    submit(job_d);
    kick();
    wait_irq(IRQ_BUS_ERROR, 200_000, seen);
    if (!seen) fail("no BUS_ERROR interrupt after a failed status write");
    wait_cycles(100);
    reg_expect(REG_STATUS, 32'h2, 32'h2, "HALTED after a failed status write");
    reg_expect(REG_RING_HEAD, 32'hFFFF, 32'(job_d.ring_index), "RING_HEAD on the failed job");
  // until CTRL.ENABLE = 1 the block drops every beat, so the packets go after it
  reg_write(REG_CTRL, 32'h1);
    foreach (job_d.chan_pkt[i]) u_chan.push(job_d.chan_pkt[i]);
    foreach (job_d.rx_pkt[i]) u_rx.push(job_d.rx_pkt[i]);
    run_until_done();
    check_jobs();
    expect_irq((1 << IRQ_JOB_DONE) | (1 << IRQ_BUS_ERROR), 0);
  endtask
endclass

class test_input_timeout;
  static task run();
    tb_job job_a;
    backpressure(5);
    input_timeout = 500;
    configure();
    // the stall must end before the next job times out on it as well
    job_a = plain_job(4, 1, 4, 1, 25.0);
    job_a.rx_pkt[2*RES_PER_PRB].delay = 850;
    job_a.chan_pkt[2*CHAN_BEATS_NR4].delay = 850;
    job_a.mark_missing_from(2 * RES_PER_PRB);
    job_a.exp_code = STATUS_INPUT_TIMEOUT;
    submit(job_a);
    submit(plain_job(2, 1, 2, 1, 25.0));
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// DR-10: long sink stalls must never count toward the input time-out
class test_sink_stall;
  static task run();
    backpressure(3);
    input_timeout = 100;
    u_sink.long_every = 8;
    u_sink.long_length = 1200;
    configure();
    submit(plain_job(4, 1, 8, 2, 25.0));
    submit(plain_job(4, 2, 4, 1, 25.0));
    kick();
    run_until_done(1_000_000);
    check_jobs();
  endtask
endclass

// DR-9: reset in mid-traffic, then an access on every port in the first cycle
class test_reset_traffic;
  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    longint start;
    logic [31:0] data;
    backpressure(10);
    configure();
    job_a = plain_job(2, 1, 1, 1, 25.0);
    job_b = plain_job(4, 1, 8, 1, 25.0);
    submit(job_a);
    submit(job_b);
    kick();
    start = cycle;
    while (!(m_axi_awvalid && m_axi_awready) && cycle - start < 200_000) @(posedge clk);
    if (cycle - start >= 200_000) fail("no status write to reset under");
    rst_n <= 0;
    wait_cycles(7);
    foreach (jobs[j]) jobs[j].checked = 1;
    u_sink.beats.delete();
    sink_consumed = 0;
    open_packet   = null;
    u_mem.write_log.delete();
    status_consumed = 0;
    tail = 0;

    // the new job's packets wait at the sources as reset ends
    job_c = plain_job(4, 1, 2, 1, 25.0);
    @(negedge clk);
    rst_n <= 1;
    #1;
    foreach (job_c.chan_pkt[i]) u_chan.push(job_c.chan_pkt[i]);
    foreach (job_c.rx_pkt[i]) u_rx.push(job_c.rx_pkt[i]);
    fork
      u_axil.read(REG_ID, data);
      u_axil.write(REG_IRQ_ENABLE, 32'hF);
    join
    if (data != DSD_ID_VALUE) fail($sformatf("ID after reset reads %h", data));
    reg_expect(REG_IRQ_ENABLE, 32'hF, 32'hF, "IRQ_ENABLE written in the first cycle after reset");
    reg_expect(REG_RING_HEAD, 32'hFFFF, 32'h0, "RING_HEAD after reset");
    reg_expect(REG_CTRL, 32'h3, 32'h0, "CTRL after reset");
    configure();
    submit(job_c, 0);
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// Target tests read their stimulus from a case folder made by dv/gen
localparam int CASE_CHAN_BEATS = MAX_PRBS * SYMBOLS_PER_SLOT * CHAN_BEATS_NR8;
localparam int CASE_RES = MAX_PRBS * SYMBOLS_PER_SLOT * RES_PER_PRB;
localparam int CASE_RX_BEATS = CASE_RES * MAX_RX / RX_PER_BEAT;
logic [31:0] case_desc[16];
logic [AXIS_W-1:0] case_chan[CASE_CHAN_BEATS];
logic [AXIS_W-1:0] case_rx[CASE_RX_BEATS];
logic [31:0] case_bits[CASE_RES];
logic [31:0] case_ml[CASE_RES];

function automatic tb_job load_case(string dir, bit with_ml);
  tb_job job;
  $readmemh({dir, "/desc.hex"}, case_desc);
  job = new(int'(case_desc[0][15:0]));
  job.nt = int'(case_desc[1][2:0]);
  job.ns = int'(case_desc[1][6:4]);
  job.ni = int'(case_desc[1][9:8]);
  job.order = int'(case_desc[1][12]);
  for (int l = 0; l < MAX_LAYERS; l++) job.mod[l] = int'(case_desc[1][16+2*l+:2]);
  job.sym_first = int'(case_desc[2][3:0]);
  job.sym_count = int'(case_desc[2][7:4]);
  job.prb_first = int'(case_desc[2][16:8]);
  job.prb_count = int'(case_desc[2][25:17]);
  job.t1 = int'(case_desc[3][7:0]);
  for (int l = 0; l < MAX_LAYERS; l++) job.b[l] = int'(case_desc[3][8+4*l+:4]);
  job.llr_scale = int'(case_desc[3][31:24]);
  job.lmax = int'(case_desc[4][15:0]);
  job.cand = int'(case_desc[1][31:24]);
  job.vote_n = int'(case_desc[4][23:16]);
  job.vbias = int'(case_desc[4][31:24]);
  job.group_prbs = int'(case_desc[5][8:0]);
  job.nr = (case_desc[1][11:10] == NR_CODE_4) ? 4 : 8;
  job.alloc();
  $readmemh({dir, "/chan.hex"}, case_chan, 0, job.num_prbs() * job.chan_beats_per_prb() - 1);
  $readmemh({dir, "/rx.hex"}, case_rx, 0, job.num_res() * job.rx_beats_per_re() - 1);
  $readmemh({dir, "/bits.hex"}, case_bits, 0, job.num_res() - 1);
  if (with_ml) $readmemh({dir, "/ml.hex"}, case_ml, 0, job.num_res() - 1);
  for (int p = 0; p < job.num_prbs(); p++) begin
    int header;
    header = p * job.chan_beats_per_prb();
    job.sigma2[p] = case_chan[header][31:0];
    job.sat[p] = case_chan[header][32];
    for (int m = 0; m < GROUPS_PER_PRB * job.nr; m++) begin
      job.h_beat[p*GROUPS_PER_PRB*job.nr+m] = case_chan[header+1+m];
    end
  end
  foreach (job.y_beat[b]) job.y_beat[b] = case_rx[b];
  foreach (job.tx_bits[re]) job.tx_bits[re] = case_bits[re];
  if ($isunknown(job.y_beat[job.y_beat.size()-1])) fail({"case files in ", dir, " are incomplete"});
  job.build_packets();
  return job;
endfunction

// Slot target: cycles from the RING_TAIL write to the status write
class test_slot;
  static task run(bit at_cap);
    string  dir;
    tb_job  job;
    longint slot_cycles;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("+case=DIR missing");
      return;
    end
    job = load_case(dir, 0);
    cap_target = job.t1 + job.t2();
    backpressure(0);
    u_sink.stall_percent = 10;
    configure();
    submit(job);
    kick();
    run_until_done(2_000_000);
    if (status_write_cycles.size() == 0) begin
      fail("no status write");
      return;
    end
    slot_cycles = status_write_cycles[status_write_cycles.size()-1] - tail_write_cycle;
    check_jobs();
    $display("RESULT slot_cycles=%0d limit=160000 res=%0d cap=%0d", slot_cycles, job.num_res(),
             job.t1 + job.t2());
    $display("RESULT slot_alloc_stall_cycles=%0d", alloc_stall_cycles);
    report_passes(at_cap ? "slot_cap" : "slot");
    $display("RESULT slot_res_at_cap=%0d of %0d, mean_visits=%0.2f", cap_hit_res, engine_res,
             (engine_res > 0) ? real'(visits_total) / real'(engine_res) : 0.0);
    if (slot_cycles > 160_000) fail($sformatf("slot took %0d cycles", slot_cycles));
    // No stimulus found makes every RE spend its cap, so the run must at least
    // come close: a mean within 2% of the cap over at least 95% of the REs.
    if (at_cap && (real'(visits_total) < 0.98 * real'(cap_target) * real'(engine_res) ||
                   engine_res * 100 < job.num_res() * 95)) begin
      fail($sformatf(
           "mean visits %0.2f over %0d REs is not the worst case",
           real'(visits_total) / real'(engine_res),
           engine_res
           ));
    end
  endtask
endclass

// BER target: sign decisions against exhaustive ML on the same REs
class test_ber;
  static task run();
    string dir;
    tb_job job;
    longint block_errors;
    longint ml_errors;
    longint bits;
    int erased;
    int count;
    real ratio;
    logic [31:0] beat_ml;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("+case=DIR missing");
      return;
    end
    job = load_case(dir, 1);
    backpressure(5);
    configure();
    submit(job);
    kick();
    run_until_done(2_000_000);
    collect_packets();
    block_errors = 0;
    ml_errors = 0;
    bits = 0;
    erased = 0;
    count = job.llrs_per_re();
    if (packets.size() == 0 || packets[0].llr.size() != job.num_res() * count) begin
      fail("BER packet missing or short");
    end else begin
      for (int re = 0; re < job.num_res(); re++) begin
        int pos;
        pos = re * count;
        if (packets[0].erased[pos]) erased++;
        for (int l = 0; l < job.nt; l++) begin
          for (int q = 0; q < bits_of(job.mod[l]); q++) begin
            bit sent;
            sent = case_bits[re][8*l+q];
            bits++;
            // an erased LLR gives no decision, so it counts as an error
            if (packets[0].erased[pos] || packets[0].llr[pos][7] != sent) block_errors++;
            if (case_ml[re][8*l+q] != sent) ml_errors++;
            pos++;
          end
        end
      end
    end
    check_jobs();

    // Counter paths below the stage-1 metric, capped or from an order inversion
    reg_read(REG_COUNTER_BASE + 12'h00C, beat_ml);
    $display("RESULT ber_counter_beat_ml=%0d res=%0d", beat_ml, job.num_res());

    ratio = (ml_errors > 0) ? real'(block_errors) / real'(ml_errors) : 999.0;
    $display("RESULT ber_block=%0.6f ber_ml=%0.6f bits=%0d erased_res=%0d",
             real'(block_errors) / real'(bits), real'(ml_errors) / real'(bits), bits, erased);
    $display("RESULT ber_ratio=%0.4f limit=1.25", ratio);
    if (ml_errors == 0) fail("no ML errors, the case is not at the target SNR");
    if (ratio > 1.25) fail($sformatf("BER ratio %0.4f above 1.25", ratio));
  endtask
endclass

`include "tb_top_health.svh"
`include "tb_top_lead.svh"
`include "tb_top_fuzz.svh"
`include "tb_top_release.svh"
`include "tb_top_window.svh"
`include "tb_top_regs.svh"
`include "tb_top_intf.svh"
`include "tb_top_apri.svh"
`include "tb_top_nr8.svh"
`include "tb_top_poll.svh"

// Every test is the static task run() of a class named after it. Verilator
// inlines module tasks into their caller, which made all the tests one C++
// function too large to compile, while a class method stays a function of its own.
task automatic run_test(string name);
  case (name)
    "smoke", "rand_init": test_smoke::run();
    "reset_known": test_reset_known::run();
    "plain_random": test_plain_random::run();
    "back_to_back": test_back_to_back::run();
    "random_caps": test_random_caps::run();
    "t1_eq_nt": test_t1_eq_nt::run();
    "zero_column": test_zero_column::run();
    "sigma0_sat": test_sigma0_sat::run();
    "lost_tlast": test_lost_tlast::run();
    "extra_tlast": test_extra_tlast::run();
    "lost_packet": test_lost_packet::run();
    "short_long": test_short_long::run();
    "interference": test_interference::run();
    "tiny_column": test_tiny_column::run();
    "sigma_spread": test_sigma_spread::run();
    "abort_mid": test_abort_mid::run();
    "abort_full": test_abort_full::run();
    "abort_closed": test_abort_closed::run();
    "abort_empty": test_abort_empty::run();
    "abort_poll": test_abort_poll::run();
    "registers": test_registers::run();
    "field_error": test_field_error::run();
    "bus_error": test_bus_error::run();
    "bus_error_poll": test_bus_error_poll::run();
    "input_timeout": test_input_timeout::run();
    "sink_stall": test_sink_stall::run();
    "reset_traffic": test_reset_traffic::run();
    "slot", "slot_cap": test_slot::run(name == "slot_cap");
    "ber": test_ber::run();
    "counters": test_counters::run();
    "counters_sat": test_counters_sat::run();
    "lead_ahead": test_lead_ahead::run();
    "lead_bound": test_lead_bound::run();
    "lead_past": test_lead_past::run();
    "lead_abort_stale": test_lead_abort_stale::run();
    "lead_timeout_stale": test_lead_timeout_stale::run();
    "fuzz": test_fuzz::run(2000);
    "fuzz_quick": test_fuzz::run(150);
    "stale_age": test_stale_age::run();
    "stale_left": test_stale_left::run();
    "seq_next": test_seq_next::run();
    "write_error_held": test_write_error_held::run();
    "lost_lead_full": test_lost_lead_full::run();
    "lost_run": test_lost_run::run();
    "timeout_tail": test_timeout_tail::run();
    "reg_meet": test_reg_meet::run();
    "ring_change": test_ring_change::run();
    "intf_basic": test_intf_basic::run();
    "intf_tie": test_intf_tie::run();
    "intf_256_qpsk": test_intf_256_qpsk::run();
    "intf_strong": test_intf_strong::run();
    "intf_zero_tiny": test_intf_zero_tiny::run();
    "intf_two_sets": test_intf_two_sets::run();
    "intf_window": test_intf_window::run();
    "intf_rerun_cap": test_intf_rerun_cap::run();
    "intf_abort_full": test_intf_abort_full::run();
    "intf_reset": test_intf_reset::run();
    "intf_fields": test_intf_fields::run();
    "classifier": test_target_classifier::run(0);
    "classifier_nr8": test_target_classifier::run(1);
    "intf_symbol": test_target_intf_symbol::run();
    "apri_basic": test_apri_basic::run();
    "apri_zero": test_apri_zero::run();
    "apri_plain_mix": test_apri_plain_mix::run();
    "apri_field_error": test_apri_field_error::run();
    "apri_stray": test_apri_stray::run();
    "apri_stale_age": test_apri_stale_age::run();
    "apri_short_long": test_apri_short_long::run();
    "apri_lost_packet": test_apri_lost_packet::run();
    "apri_timeout": test_apri_timeout::run();
    "apri_lead": test_apri_lead::run();
    "apri_abort": test_apri_abort::run();
    "apri_status_error": test_apri_status_error::run();
    "apri_reset": test_apri_reset::run();
    "apri_clamp": test_apri_clamp::run();
    "apri_intf": test_apri_intf::run();
    "apri_meet": test_apri_meet::run();
    "apri_counters": test_apri_counters::run();
    "slot_apri": test_slot_apri::run();
    "apri_ber": test_apri_ber::run();
    "nr8_plain": test_nr8_plain::run();
    "nr8_ring_mix": test_nr8_ring_mix::run();
    "nr8_mismatch": test_nr8_mismatch::run();
    "nr8_cut_start": test_nr8_cut_start::run();
    "nr8_cut_tlast": test_nr8_cut_tlast::run();
    "nr8_cut_timeout": test_nr8_cut_timeout::run();
    "nr8_cut_abort": test_nr8_cut_abort::run();
    "nr8_cut_reset": test_nr8_cut_reset::run();
    "nr8_intf": test_nr8_intf::run();
    "nr8_apri": test_nr8_apri::run();
    "nr8_zero_column": test_nr8_zero_column::run();
    "nr8_sat_upper": test_nr8_sat_upper::run();
    "nr8_sigma0": test_nr8_sigma0::run();
    "nr8_strong": test_nr8_strong::run();
    "nr8_long": test_nr8_long::run();
    "nr8_invalid_drain": test_nr8_invalid_drain::run();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
