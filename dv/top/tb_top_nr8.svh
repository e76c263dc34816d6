// Eight-receive-antenna tests of tb_top

localparam logic [AXIL_ADDR_W-1:0] REG_NR_MISMATCH_JOBS =
    REG_COUNTER_BASE + AXIL_ADDR_W'(4 * HEALTH_NR_MISMATCH_JOBS);

// Cycles with two jobs in the table at different NR
int nr_mixed_cycles = 0;

always @(posedge clk) begin
`ifndef DSD_NETLIST
  if (rst_n && dut.jp_regs_jobs == 2'd2 && dut.jp_cfg[0].nr8 != dut.jp_cfg[1].nr8) begin
    nr_mixed_cycles++;
  end
`endif
end

class nr8_steps;
  // A random plain job of up to three PRBs at the given NR
  static function tb_job random_plain(int nr, real snr_low, real snr_span);
    tb_job job;
    job = new_job();
    job.nr = nr;
    random_shape(job);
    fill(job, snr_low + snr_span * rng.uniform(), 1024.0, rng.chance(50) ? 0.7 : 0.0);
    job.build_packets();
    return job;
  endfunction

  // An iterative job at NR = 8 with one modulation per layer
  static function tb_job iterative(int nt, int mods, int prbs, int symbols, real snr_db,
                                   real mean, int apri_scale = 64);
    tb_job job;
    job = new_job();
    job.nr = 8;
    job.nt = nt;
    job.ns = nt;
    foreach (job.mod[l]) job.mod[l] = (mods >> (2 * l)) & 3;
    job.prb_count = prbs;
    job.sym_count = symbols;
    job.prb_first = rng.range(0, 273 - prbs);
    job.sym_first = rng.range(0, 14 - symbols);
    job.apri = 1;
    job.apri_scale = apri_scale;
    fill(job, snr_db);
    job.make_apri_gauss(rng, mean);
    job.build_packets();
    return job;
  endfunction

  // A job whose descriptor says desc_nr while each stream is sent at its own
  // NR (whole packets at that NR, start bits carrying it)
  static function tb_job mismatch(int desc_nr, int chan_nr, int rx_nr);
    tb_job job;
    job = plain_job(rng.range(2, 4), rng.range(0, 2), 2, 1, 25.0, desc_nr);
    job.chan_nr = chan_nr;
    job.rx_nr = rx_nr;
    job.build_packets();
    job.mark_missing_from(0);
    job.exp_code = STATUS_NR_MISMATCH;
    return job;
  endfunction

  // The sample packet of an eight-antenna job ends after `beats` beats, with
  // or without TLAST on the last one kept
  static function void cut_rx(tb_job job, int beats, bit with_last);
    while (job.rx_pkt.size() > beats) void'(job.rx_pkt.pop_back());
    job.rx_pkt[beats-1].last = with_last;
    job.mark_missing_from(beats / job.rx_beats_per_re());
  endfunction

  static task wait_rx(int target, longint limit);
    longint start;
    start = cycle;
    while (u_rx.accepted < target && cycle - start < limit) @(posedge clk);
    if (u_rx.accepted < target) fail($sformatf("sample beats stuck at %0d of %0d", u_rx.accepted, target));
  endtask

  // Channel beats taken once the ports have settled with the samples held
  static task expect_chan(int base, int low, int high, string what);
    int taken;
    longint start;
    start = cycle;
    while (u_chan.accepted - base < low && cycle - start < 20_000) @(posedge clk);
    wait_cycles(200);
    taken = u_chan.accepted - base;
    $display("RESULT %s chan_beats=%0d expected %0d to %0d", what, taken, low, high);
    if (taken < low || taken > high) begin
      fail($sformatf("%s: %0d channel beats taken, expected %0d to %0d", what, taken, low, high));
    end
    if (taken < high && !(s_axis_chan_tvalid && !s_axis_chan_tready)) begin
      fail($sformatf("%s: channel READY not held low at the lead", what));
    end
  endtask

  // Two jobs of different NR with the samples held at the job boundary. Job A
  // takes its lead, then its whole channel packet, and job B's lead starts
  // only once A's last sample is in.
  static task lead_boundary(tb_job job_a, tb_job job_b);
    int chan_base;
    int rx_base;
    int a_beats;
    int b_lead;
    chan_base = u_chan.accepted;
    rx_base = u_rx.accepted;
    u_rx.limit = rx_base;
    submit(job_a);
    submit(job_b);
    kick();
    expect_chan(chan_base, lead_bound(0, job_a.chan_pkt.size(), job_a.nr),
                lead_bound(0, job_a.chan_pkt.size(), job_a.nr),
                $sformatf("lead_nr%0d_start", job_a.nr));

    // all but A's last RE: A's channel packet complete, B's start beat at most
    a_beats = job_a.chan_pkt.size();
    u_rx.limit = rx_base + job_a.rx_pkt.size() - job_a.rx_beats_per_re();
    wait_rx(u_rx.limit, 50_000);
    expect_chan(chan_base, a_beats, a_beats + 1, $sformatf("lead_nr%0d_end", job_a.nr));

    // A's input ends, and B takes its own lead at its own NR
    u_rx.limit = rx_base + job_a.rx_pkt.size();
    wait_rx(u_rx.limit, 50_000);
    b_lead = lead_bound(0, job_b.chan_pkt.size(), job_b.nr);
    expect_chan(chan_base, a_beats + b_lead, a_beats + b_lead,
                $sformatf("lead_nr%0d_after_nr%0d", job_b.nr, job_a.nr));
    u_rx.limit = -1;
    run_until_done();
  endtask

  // A clean job after a disturbance, checked exactly
  static task clean_after(int nr);
    tb_job job;
    job = plain_job(4, 1, 2, 1, 25.0, nr);
    submit(job);
    reg_write(REG_CTRL, 32'h1);
    kick();
    run_until_done();
  endtask

  static task expect_code(tb_job job, int code, string what);
    if (!job.got_status || job.got_code != code) begin
      fail($sformatf("%s: job %0d ended with code %0d, expected %0d", what, job.seq, job.got_code,
                     code));
    end
  endtask
endclass

// Random plain jobs at NR = 8, every modulation on all four layers
class test_nr8_plain;
  static task run();
    backpressure(20);
    u_mem.ar_stall = 50;
    u_mem.aw_stall = 50;
    u_mem.w_stall = 50;
    configure();
    for (int j = 0; j < 10; j++) begin
      submit(nr8_steps::random_plain(8, 8.0, 20.0));
      if (j == 4) kick();
    end
    for (int mod = 0; mod < 4; mod++) submit(plain_job(4, mod, 1, 1, 14.0 + 4.0 * mod, 8));
    kick();
    run_until_done(1_000_000);
    check_jobs();
  endtask
endclass

// NR = 4 and NR = 8 jobs in one ring, and the channel lead across a job
// boundary of each kind
class test_nr8_ring_mix;
  static task run();
    backpressure(15);
    configure();
    for (int j = 0; j < 12; j++) begin
      submit(nr8_steps::random_plain((j % 3 == 1) ? 4 : 8, 12.0, 16.0));
      if (j == 5) kick();
    end
    kick();
    run_until_done(1_000_000);
    $display("RESULT nr8_ring_mix two_jobs_cycles=%0d mixed_nr_cycles=%0d", two_jobs_cycles,
             nr_mixed_cycles);
`ifndef DSD_NETLIST
    if (nr_mixed_cycles == 0) fail("never two jobs of different NR in the table");
`endif

    // the channel source alone runs freely, so the lead is reached
    u_chan.gap_percent = 0;
    nr8_steps::lead_boundary(plain_job(4, 1, 3, 1, 25.0, 4), plain_job(3, 2, 3, 1, 25.0, 8));
    nr8_steps::lead_boundary(plain_job(2, 1, 3, 1, 25.0, 8), plain_job(4, 0, 3, 1, 25.0, 4));
    check_jobs();
  endtask
endclass

// R8-1: the sender's NR against the descriptor's on the channel stream alone,
// the sample stream alone and both, in both directions, each followed by a
// clean job. Two more jobs have only the start beat's bit wrong.
class test_nr8_mismatch;
  static task run();
    int cases[6][3] = '{'{4, 8, 4}, '{4, 4, 8}, '{4, 8, 8}, '{8, 4, 8}, '{8, 8, 4}, '{8, 4, 4}};
    int mismatched;
    tb_job job;
    backpressure(10);
    configure();
    mismatched = 0;
    foreach (cases[c]) begin
      submit(nr8_steps::mismatch(cases[c][0], cases[c][1], cases[c][2]));
      submit(plain_job(rng.range(1, 4), rng.range(0, 3), 2, 1, 25.0, (c % 2 == 0) ? 8 : 4));
      mismatched++;
    end
    job = plain_job(3, 1, 2, 1, 25.0, 4);
    job.chan_pkt[0].data[CHAN_HEADER_NR_BIT] = 1'b1;
    job.mark_missing_from(0);
    job.exp_code = STATUS_NR_MISMATCH;
    submit(job);
    job = plain_job(3, 1, 2, 1, 25.0, 8);
    job.rx_pkt[0].user[RX_TUSER_NR_BIT] = 1'b0;
    job.mark_missing_from(0);
    job.exp_code = STATUS_NR_MISMATCH;
    submit(job);
    mismatched += 2;
    submit(plain_job(4, 1, 2, 1, 25.0, 8));
    kick();
    run_until_done(1_000_000);
    check_jobs();
    foreach (jobs[j]) begin
      if (jobs[j].exp_code == STATUS_NR_MISMATCH && jobs[j].got_erased_res != jobs[j].num_res()) begin
        fail($sformatf("job %0d: %0d of %0d REs erased on an NR mismatch", jobs[j].seq,
                       jobs[j].got_erased_res, jobs[j].num_res()));
      end
    end
    reg_expect(REG_NR_MISMATCH_JOBS, 32'hFFFF_FFFF, 32'(mismatched), "NR_MISMATCH_JOBS");
    expect_irq((1 << IRQ_JOB_DONE) | (1 << IRQ_JOB_ERROR), 1 << IRQ_BUS_ERROR);
  endtask
endclass

// R8-2: a cut between the two beats of an RE. Job A at NR = 8 with 12 REs
// (24 beats) sends 13 beats and then job B's start beat.
class test_nr8_cut_start;
  static task run();
    tb_job job_a;
    tb_job job_b;
    backpressure(10);
    configure();
    job_a = plain_job(4, 1, 1, 1, 25.0, 8);
    nr8_steps::cut_rx(job_a, 13, 0);
    job_a.exp_code = STATUS_LENGTH_ERROR;
    job_b = plain_job(4, 1, 2, 1, 25.0, 8);
    submit(job_a);
    submit(job_b);
    submit(plain_job(3, 2, 1, 1, 25.0, 4));
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// TLAST on the first beat of RE 6
class test_nr8_cut_tlast;
  static task run();
    tb_job job_a;
    backpressure(10);
    configure();
    job_a = plain_job(4, 1, 1, 1, 25.0, 8);
    nr8_steps::cut_rx(job_a, 13, 1);
    job_a.exp_code = STATUS_LENGTH_ERROR;
    submit(job_a);
    submit(plain_job(4, 1, 2, 1, 25.0, 8));
    submit(plain_job(3, 2, 1, 1, 25.0, 4));
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// A time-out between the two beats of RE 6. The rest of the sample packet
// comes late and falls within the drain allowance.
class test_nr8_cut_timeout;
  static task run();
    tb_job job_a;
    backpressure(5);
    input_timeout = 500;
    configure();
    job_a = plain_job(4, 1, 2, 1, 25.0, 8);
    job_a.rx_pkt[13].delay = 850;
    job_a.mark_missing_from(6);
    job_a.exp_code = STATUS_INPUT_TIMEOUT;
    submit(job_a);
    submit(plain_job(4, 1, 2, 1, 25.0, 8));
    kick();
    run_until_done();
    check_jobs();
  endtask
endclass

// An abort while the block holds the first beat of an RE
class test_nr8_cut_abort;
  static task run();
    tb_job job_a;
    int rx_base;
    bit seen;
    backpressure(10);
    configure();
    job_a = plain_job(4, 1, 4, 1, 25.0, 8);
    job_a.check_mode = CHECK_ABORT;
    job_a.exp_code = STATUS_ABORTED;
    rx_base = u_rx.accepted;
    u_rx.limit = rx_base + 13;
    submit(job_a);
    kick();
    nr8_steps::wait_rx(rx_base + 13, 100_000);
    wait_cycles(1000);

    // the rest of A's samples drain during the abort
    reg_write(REG_CTRL, 32'h3);
    u_rx.limit = rx_base + job_a.rx_pkt.size();
    wait_irq(IRQ_ABORT_DONE, 200_000, seen);
    if (!seen) fail("ABORT_DONE never set");
    reg_expect(REG_CTRL, 32'h3, 32'h0, "after abort");
    u_rx.limit = -1;
    nr8_steps::clean_after(8);
    check_jobs();
    nr8_steps::expect_code(jobs[1], STATUS_OK, "job after the abort");
    if (u_rx.pending() != 0 || u_chan.pending() != 0) fail("input left at the sources");
  endtask
endclass

// A reset while the block holds the first beat of an RE, then a job on the
// fresh block
class test_nr8_cut_reset;
  static task run();
    tb_job job_a;
    tb_job job_b;
    int rx_base;
    backpressure(10);
    configure();
    job_a = plain_job(4, 1, 2, 1, 25.0, 8);
    rx_base = u_rx.accepted;
    u_rx.limit = rx_base + 13;
    submit(job_a);
    kick();
    nr8_steps::wait_rx(rx_base + 13, 100_000);
    wait_cycles(100);
    rst_n <= 0;
    wait_cycles(7);
    foreach (jobs[j]) jobs[j].checked = 1;
    u_sink.beats.delete();
    sink_consumed = 0;
    open_packet = null;
    u_mem.write_log.delete();
    status_consumed = 0;
    tail = 0;
    u_rx.limit = -1;

    job_b = plain_job(4, 1, 2, 1, 25.0, 8);
    @(negedge clk);
    rst_n <= 1;
    wait_cycles(3);
    configure();
    submit(job_b);
    kick();
    run_until_done();
    check_jobs();
    nr8_steps::expect_code(job_b, STATUS_OK, "job after the reset");
  endtask
endclass

// Interference mode at NR = 8, with a 256-QAM layer beside a QPSK interferer
class test_nr8_intf;
  static task run();
    tb_job list[$];
    int qpsk_groups;
    backpressure(15);
    configure();
    for (int j = 0; j < 3; j++) begin
      tb_job job;
      job = intf_job(2, 2, 1, CAND_QPSK_16QAM, CAND_QPSK_16QAM, rng.range(3, 5), 1, j + 1, 16);
      job.nr = 8;
      intf_plan_groups(job);
      intf_fill(job, 16.0 + 4.0 * rng.uniform());
      job.build_packets();
      list.push_back(job);
    end
    for (int j = 0; j < 2; j++) begin
      tb_job job;
      if (j == 0) job = intf_job(1, 1, 3, 4'b0111, 0, 4, 1, 1, 12);
      else job = intf_job(2, 2, 3, 4'b0111, 4'b0111, 3, 1, 2, 16);
      job.nr = 8;
      job.t1 = 40;
      job.tx_mod[job.ns] = 0;
      if (job.ni > 1) job.tx_mod[job.ns+1] = 2;
      intf_fill(job, 34.0);
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
    qpsk_groups = 0;
    for (int j = 3; j < 5; j++) begin
      foreach (list[j].model_groups[g]) if (list[j].model_groups[g].decision[0] == 0) qpsk_groups++;
    end
    $display("RESULT nr8_intf decided_qpsk_beside_256qam=%0d", qpsk_groups);
    if (qpsk_groups == 0) fail("the QPSK interferer was never decided QPSK");
  endtask
endclass

// R8-3: iterative jobs at NR = 8, with backpressure on all three inputs and
// then with the samples slow and the a-priori stream fast
class test_nr8_apri;
  static task run();
    tb_job list[$];
    backpressure(20);
    configure();
    apri_steps::model_begin();
    for (int nt = 1; nt <= 4; nt++) begin
      list.push_back(nr8_steps::iterative(nt, apri_steps::random_mods(), rng.range(1, 3), 1,
                                          8.0 + 6.0 * rng.uniform(), 1.0 + 6.0 * rng.uniform(),
                                          rng.chance(50) ? 64 : 16));
    end
    // 24 LLRs per RE, as in the review's case
    list.push_back(nr8_steps::iterative(4, 8'b10_10_10_10, 2, 1, 14.0, 4.0));
    foreach (list[j]) apri_steps::submit_fed(list[j]);
    kick();
    run_until_done(1_000_000);

    u_rx.gap_percent = 70;
    u_rx.max_gap = 6;
    u_apri.gap_percent = 0;
    u_chan.gap_percent = 0;
    apri_steps::submit_fed(nr8_steps::iterative(4, 8'b10_10_10_10, 3, 1, 14.0, 4.0));
    apri_steps::submit_fed(nr8_steps::iterative(2, 8'b11_11_11_11, 2, 1, 20.0, 2.0));
    kick();
    run_until_done(1_000_000);
    check_jobs();
    apri_steps::model_check();
  endtask
endclass

// An all-zero channel column over all eight rows, at three noise levels
class test_nr8_zero_column;
  static task run();
    real snr[3] = '{30.0, 15.0, 3.0};
    backpressure(10);
    configure();
    for (int j = 0; j < 3; j++) begin
      tb_job job;
      real col_amp[MAX_LAYERS];
      job = new_job();
      job.nr = 8;
      job.nt = 4;
      job.ns = 4;
      job.prb_count = 2;
      foreach (col_amp[l]) col_amp[l] = 1024.0;
      col_amp[j] = 0.0;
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
        fail($sformatf("job %0d: %0d of %0d REs erased with a zero column", jobs[j].seq,
                       jobs[j].got_erased_res, jobs[j].num_res()));
      end
    end
  endtask
endclass

// The saturation flag of a PRB whose clipped samples lie on antennas 4 to 7
// only, between clean PRBs
class test_nr8_sat_upper;
  static task run();
    tb_job job;
    backpressure(10);
    configure();
    job = new_job();
    job.nr = 8;
    job.nt = 3;
    job.ns = 3;
    job.prb_count = 4;
    fill(job, 25.0);
    for (int re = RES_PER_PRB; re < 2 * RES_PER_PRB; re++) begin
      for (int r = 0; r < RX_PER_BEAT; r++) begin
        if ((re + r) % 3 != 0) continue;
        job.y_beat[2*re+1][32*r+:16] = (r % 2 == 0) ? 16'h7FFF : 16'h8000;
      end
    end
    job.sat[1] = 1;
    for (int s = 0; s < RES_PER_PRB; s++) job.erase_missing[RES_PER_PRB+s] = 1;
    job.build_packets();
    submit(job);
    kick();
    run_until_done();
    check_jobs();
    nr8_steps::expect_code(job, STATUS_OK, "saturated PRB");
    if (job.got_erased_res != RES_PER_PRB) begin
      fail($sformatf("%0d REs erased, expected the saturated PRB's %0d", job.got_erased_res,
                     RES_PER_PRB));
    end
  endtask
endclass

// sigma^2 = 0 on some PRBs between normal ones
class test_nr8_sigma0;
  static task run();
    tb_job job;
    backpressure(10);
    configure();
    job = new_job();
    job.nr = 8;
    job.nt = 4;
    job.ns = 4;
    job.prb_count = 5;
    fill(job, 25.0);
    job.sigma2[1] = 0;
    job.sigma2[4] = 0;
    for (int p = 0; p < job.num_prbs(); p++) begin
      if (job.sigma2[p] == 0) for (int s = 0; s < RES_PER_PRB; s++) job.erase_missing[p*RES_PER_PRB+s] = 1;
    end
    job.build_packets();
    submit(job);
    kick();
    run_until_done();
    check_jobs();
    nr8_steps::expect_code(job, STATUS_OK, "sigma^2 = 0");
  endtask
endclass

// Interference 10 dB above the signal: undeclared in plain jobs with a tiny
// sigma^2, and declared interferers in interference mode
class test_nr8_strong;
  static task run();
    tb_job list[$];
    backpressure(15);
    configure();
    for (int j = 0; j < 2; j++) begin
      tb_job job;
      real col_amp[MAX_LAYERS];
      job = new_job();
      job.nr = 8;
      job.nt = j + 3;
      job.ns = job.nt;
      foreach (job.mod[l]) job.mod[l] = (j == 1) ? 3 : 1;
      job.prb_count = 2;
      foreach (col_amp[l]) col_amp[l] = 700.0;
      job.generate_random(rng, 40.0, col_amp, 0.0, 10.0);
      foreach (job.sigma2[p]) job.sigma2[p] = 2;
      job.build_packets();
      list.push_back(job);
    end
    for (int j = 0; j < 2; j++) begin
      tb_job job;
      job = intf_job(2, 2, 1 + j, CAND_QPSK_16QAM, CAND_QPSK_16QAM, 4, 1, 2, 16);
      job.nr = 8;
      intf_plan_groups(job);
      intf_fill(job, 26.0, 10.0, 10.0, 700.0);
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
  endtask
endclass

// R8-4: one 14-symbol job of 273 PRBs at NR = 8 (91,728 sample and 95,550
// channel beats)
class test_nr8_long;
  static task run();
    tb_job job;
    backpressure(5);
    configure();
    job = new_job();
    job.nr = 8;
    job.nt = 2;
    job.ns = 2;
    foreach (job.mod[l]) job.mod[l] = 1;
    job.sym_first = 0;
    job.sym_count = 14;
    job.prb_first = 0;
    job.prb_count = 273;
    fill(job, 18.0);
    job.build_packets();
    $display("RESULT nr8_long chan_beats=%0d rx_beats=%0d", job.chan_pkt.size(), job.rx_pkt.size());
    if (job.chan_pkt.size() != 95_550 || job.rx_pkt.size() != 91_728) fail("packet lengths");
    submit(job);
    kick();
    run_until_done(3_000_000);
    check_jobs();
    nr8_steps::expect_code(job, STATUS_OK, "14 x 273 PRBs");
  endtask
endclass

// R8-5: NR code 2 with packets sent at NR = 8 (2 x 273 PRBs), a time-out
// after 1,000 beats of each packet, and the next job OK
class test_nr8_invalid_drain;
  static task run();
    tb_job job;
    tb_job next;
    backpressure(10);
    input_timeout = 4096;
    configure();
    job = new_job();
    job.nr = 8;
    job.nr_code = 2;
    job.nt = 1;
    job.ns = 1;
    job.sym_count = 2;
    job.prb_first = 0;
    job.prb_count = 273;
    fill(job, 20.0);
    job.build_packets();
    job.rx_pkt[1000].delay = 6000;
    job.chan_pkt[1000].delay = 6000;
    $display("RESULT nr8_invalid_drain rx_beats=%0d chan_beats=%0d", job.rx_pkt.size(),
             job.chan_pkt.size());
    if (job.rx_pkt.size() != 13_104) fail("sample packet length");
    submit(job);
    if (!job.reject) fail("NR code 2 not rejected by the testbench rules");
    next = plain_job(4, 1, 2, 1, 25.0, 8);
    submit(next);
    kick();
    run_until_done(1_000_000);
    check_jobs();
    nr8_steps::expect_code(next, STATUS_OK, "job after the drain");
  endtask
endclass
