// Channel-lead tests of tb_top: the channel stream ahead of the samples

// Channel beats of a job that the block takes with the samples of `samples`
// REs counted (interface chapter, Input packets and jobs), capped at the packet
function automatic int lead_bound(int samples, int packet_beats, int nr = 4);
  int group;
  int beats;
  group = samples / GROUP_RES;
  if (nr == 8) beats = CHAN_BEATS_NR8 * (group / GROUPS_PER_PRB) + 8 * (group % GROUPS_PER_PRB) + 34;
  else beats = CHAN_BEATS_NR4 * (group / GROUPS_PER_PRB) + 4 * (group % GROUPS_PER_PRB) + 31;
  return (beats < packet_beats) ? beats : packet_beats;
endfunction

bit lead_measure = 0;
int lead_stalls = 0;
int lead_measured = 0;

always @(posedge clk) begin
  if (rst_n && lead_measure) begin
    lead_measured++;
    if (s_axis_chan_tvalid && !s_axis_chan_tready) lead_stalls++;
  end
end

task automatic lead_wait(ref int counter, input int target, input longint limit,
                         output bit reached);
  longint start;
  start = cycle;
  while (counter < target && cycle - start < limit) @(posedge clk);
  reached = counter >= target;
endtask

// Every PRB's channel beats before its samples, with no bound on the lead
task automatic lead_gate_ahead(int chan_base, int rx_base, int prbs);
  int released;
  released   = 0;
  u_rx.limit = rx_base;
  while (released < prbs) begin
    @(posedge clk);
    while (released < prbs && u_chan.accepted - chan_base >= CHAN_BEATS_NR4 * (released + 1)) begin
      released++;
    end
    u_rx.limit = rx_base + RES_PER_PRB * released;
  end
  u_rx.limit = -1;
endtask

class test_lead_ahead;
  static task run();
    int chan_base;
    int rx_base;
    int prbs;
    backpressure(10);
    configure();
    chan_base = u_chan.accepted;
    rx_base = u_rx.accepted;
    prbs = 0;
    for (int j = 0; j < 4; j++) begin
      tb_job job;
      job = plain_job(rng.range(2, 4), rng.range(0, 2), rng.range(1, 4), rng.range(1, 2), 25.0);
      prbs += job.num_prbs();
      submit(job);
    end
    kick();
    fork
      lead_gate_ahead(chan_base, rx_base, prbs);
    join_none
    run_until_done();
    disable fork;
    u_rx.limit = -1;
    check_jobs();
  endtask
endclass

// Sends one job with the channel exactly at the bound at every step, a group
// of samples at a time, and counts the cycles in which the block refused a
// channel beat while the samples were held back. A sample counts from the
// second cycle after it is taken, so the channel moves on two cycles later.
// Samples are counted in whole REs, NR/4 beats each.
task automatic lead_send_at(tb_job job, int extra, output int stalls);
  int chan_base;
  int rx_base;
  int sent;
  bit reached;
  chan_base = u_chan.accepted;
  rx_base = u_rx.accepted;
  u_rx.limit = rx_base;
  u_chan.limit = chan_base + lead_bound(0, job.chan_pkt.size(), job.nr) + extra;
  submit(job);
  kick();
  lead_wait(u_chan.accepted, chan_base + 1, 100_000, reached);
  if (!reached) fail("channel packet never started");
  stalls = 0;
  sent   = 0;
  while (reached) begin
    int target;
    target = lead_bound(sent, job.chan_pkt.size(), job.nr);
    u_chan.limit = chan_base + target + extra;
    lead_stalls = 0;
    lead_measure = 1;
    lead_wait(u_chan.accepted, chan_base + target, 5_000, reached);
    wait_cycles(50);
    lead_measure = 0;
    stalls += lead_stalls;
    if (!reached) begin
      fail($sformatf(
           "channel stuck at %0d beats with %0d samples in, bound %0d",
           u_chan.accepted - chan_base,
           sent,
           target
           ));
    end
    if (extra > 0 && target < job.chan_pkt.size() &&
        (u_chan.accepted - chan_base != target || !s_axis_chan_tvalid || s_axis_chan_tready)) begin
      fail($sformatf(
           "%0d channel beats taken with %0d samples in, bound %0d",
           u_chan.accepted - chan_base,
           sent,
           target
           ));
    end
    if (sent == job.num_res()) break;
    sent += GROUP_RES;
    u_rx.limit = rx_base + sent * job.rx_beats_per_re();
    lead_wait(u_rx.accepted, rx_base + sent * job.rx_beats_per_re(), 5_000, reached);
    if (!reached) begin
      fail($sformatf("samples stuck at %0d beats of %0d", u_rx.accepted - rx_base,
                     sent * job.rx_beats_per_re()));
    end
    wait_cycles(2);
  end
  u_rx.limit   = -1;
  u_chan.limit = -1;
endtask

class test_lead_bound;
  static task run();
    int stalls;
    int total;
    backpressure(10);
    configure();
    total = 0;
    for (int j = 0; j < 3; j++) begin
      lead_send_at(plain_job(4 - j, 1, 3, 2, 25.0), 0, stalls);
      total += stalls;
      run_until_done();
    end
    $display("RESULT lead_bound chan_stall_cycles=%0d", total);
    if (total != 0) fail($sformatf("channel READY low for %0d cycles within the lead bound", total));
    check_jobs();
  endtask
endclass

// One beat past the bound the channel must wait for the samples at every
// step. A sender that finishes the channel packet before it starts the
// samples completes for two PRBs (26 beats) and ends as INPUT_TIMEOUT with
// every RE erased for three (39 beats), and the job behind it is OK.
class test_lead_past;
  static task run();
    tb_job job;
    int stalls;
    int chan_base;
    int rx_base;
    bit reached;
    backpressure(0);
    input_timeout = 3000;
    configure();
    lead_send_at(plain_job(4, 1, 4, 1, 25.0), 1, stalls);
    run_until_done();

    for (int prbs = 2; prbs <= 3; prbs++) begin
      job = plain_job(4, 1, prbs, 1, 25.0);
      if (prbs == 3) begin
        job.mark_missing_from(0);
        job.exp_code = STATUS_INPUT_TIMEOUT;
      end
      chan_base = u_chan.accepted;
      rx_base = u_rx.accepted;
      u_rx.limit = rx_base;
      submit(job);
      kick();
      lead_wait(u_chan.accepted, chan_base + (prbs == 3 ? 31 : job.chan_pkt.size()), 200_000, reached);
      if (!reached) fail("channel beats up to the lead never taken");
      if (prbs == 3) begin
        // The job times out with 31 channel beats taken. No job takes input
        // then, so the rest of the channel packet waits with the sender, and
        // the next job drops it and the samples within the drain allowance.
        run_until_done();
        if (u_chan.accepted != chan_base + 31) begin
          fail($sformatf("%0d channel beats taken past the lead", u_chan.accepted - chan_base - 31));
        end
        u_rx.limit = -1;
        submit(plain_job(4, 1, 2, 1, 25.0));
        kick();
      end
      u_rx.limit = -1;
      run_until_done();
    end
    check_jobs();
  endtask
endclass

// R4-4: job B's channel packet is sent while the samples are still in job A.
// The block must take A's channel packet and B's start beat, and no more,
// before A's input ends. Returns with the samples of A's last PRB and of B
// held back and some of A's LLRs out. The wait is far shorter than INPUT_TIMEOUT, so that A's input
// is still open.
task automatic lead_packet_ahead(tb_job job_a, tb_job job_b, output int rx_base);
  int chan_base;
  int sink_base;
  bit reached;
  chan_base = u_chan.accepted;
  rx_base = u_rx.accepted;
  sink_base = u_sink.received;
  u_rx.limit = rx_base + job_a.rx_pkt.size() - RES_PER_PRB;
  submit(job_a);
  submit(job_b);
  kick();
  lead_wait(u_chan.accepted, chan_base + 1, 100_000, reached);
  if (!reached) fail("channel packet of job A never started");
  lead_wait(u_chan.accepted, chan_base + job_a.chan_pkt.size() + 1, 1000, reached);
  wait_cycles(100);
  $display("RESULT packet_ahead chan=%0d of %0d samples=%0d of %0d", u_chan.accepted - chan_base,
           job_a.chan_pkt.size() + job_b.chan_pkt.size(), u_rx.accepted - rx_base,
           job_a.rx_pkt.size());
  if (!reached || u_chan.accepted - chan_base != job_a.chan_pkt.size() + 1 ||
      !s_axis_chan_tvalid || s_axis_chan_tready) begin
    fail($sformatf(
         "%0d channel beats taken with job A's samples open, expected A's %0d and B's start beat",
         u_chan.accepted - chan_base,
         job_a.chan_pkt.size()
         ));
  end

  // some of A's LLRs out, so that A's packet is open when its input ends
  lead_wait(u_sink.received, sink_base + 8, 1000, reached);
  if (!reached) fail("no LLR of job A before its input ended");
endtask

class test_lead_abort_stale;
  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    int rx_base;
    bit seen;
    backpressure(10);
    configure();
    job_a = plain_job(4, 1, 3, 1, 25.0);
    job_a.check_mode = CHECK_ABORT;
    job_a.exp_code = STATUS_ABORTED;
    job_b = plain_job(4, 1, 1, 1, 25.0);
    job_b.check_mode = CHECK_ABORT;
    job_b.exp_code = STATUS_ABORTED;
    lead_packet_ahead(job_a, job_b, rx_base);

    // A's samples must drain; B's wait at the source until after the restart
    reg_write(REG_CTRL, 32'h3);
    u_rx.limit = rx_base + job_a.rx_pkt.size();
    wait_irq(IRQ_ABORT_DONE, 200_000, seen);
    if (!seen) fail("ABORT_DONE never set");
    reg_expect(REG_CTRL, 32'h3, 32'h0, "after abort");
    if (u_rx.accepted - rx_base != job_a.rx_pkt.size()) begin
      fail($sformatf("%0d of A's samples taken after the abort", u_rx.accepted - rx_base));
    end

    job_c = plain_job(4, 1, 2, 1, 25.0);
    submit(job_c);
    reg_write(REG_CTRL, 32'h1);
    kick();
    wait_cycles(200);
    u_rx.limit = -1;
    run_until_done();
    check_jobs();
    if (!jobs[2].got_status || jobs[2].got_code != STATUS_OK) fail("job C not clean after the abort");
    if (u_rx.pending() != 0 || u_chan.pending() != 0) fail("stale input left at the sources");
  endtask
endclass

class test_lead_timeout_stale;
  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    int rx_base;
    bit reached;
    backpressure(10);
    input_timeout = 2000;
    configure();
    job_a = plain_job(4, 1, 3, 1, 25.0);
    job_a.mark_missing_from(2 * RES_PER_PRB);
    job_a.exp_code = STATUS_INPUT_TIMEOUT;
    job_b = plain_job(4, 1, 1, 1, 25.0);
    job_b.mark_missing_from(0);
    job_b.exp_code = STATUS_INPUT_TIMEOUT;
    lead_packet_ahead(job_a, job_b, rx_base);

    // A and B time out; B's samples then arrive while C waits for its own
    wait_head(job_b.ring_index + 1, 100_000, reached);
    if (!reached) fail("jobs A and B did not end on the time-out");
    job_c = plain_job(4, 1, 2, 1, 25.0);
    submit(job_c);
    kick();
    u_rx.limit = -1;
    run_until_done();
    check_jobs();
    if (u_rx.pending() != 0 || u_chan.pending() != 0) fail("stale input left at the sources");
  endtask
endclass

