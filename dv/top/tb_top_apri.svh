// Iterative-detection tests of tb_top

`include "dsd_cover.svh"

localparam logic [AXIL_ADDR_W-1:0] REG_STALE_PACKETS = 12'h178;
localparam logic [AXIL_ADDR_W-1:0] REG_ITERATIVE_RES = 12'h17C;
localparam logic [AXIL_ADDR_W-1:0] REG_APRI_DROPPED = 12'h180;
localparam logic [AXIL_ADDR_W-1:0] REG_APRI_CLAMPED = 12'h184;
localparam int HEALTH_DETECTED_RES = 10;
localparam int HEALTH_ITERATIVE_RES = 31;
localparam int HEALTH_APRI_DROPPED = 32;
localparam int HEALTH_APRI_CLAMPED = 33;

// A-priori port, seen from the testbench
`DSD_COVER(stall_apri, s_axis_apri_tvalid && !s_axis_apri_tready)

apri_held :
assert property (@(posedge clk) disable iff (!rst_n)
  s_axis_apri_tvalid && !s_axis_apri_tready |=> s_axis_apri_tvalid &&
      $stable({s_axis_apri_tdata, s_axis_apri_tkeep, s_axis_apri_tlast, s_axis_apri_tuser}));

apri_ready_low_in_reset :
assert property (@(posedge clk) cycle > 1 && !rst_n |-> !s_axis_apri_tready)
else $error("a-priori TREADY high in reset");

// The job-level model fed with every beat the block takes, in the order taken,
// and with apri_cycles set also with the READYs of every cycle, so that it
// ends a job on a held start beat and counts the time-out itself
bit apri_feed = 0;
bit apri_cycles = 0;
int apri_model_timeouts = 0;
tb_job apri_model_jobs[$];
longint apri_stalls_behind = 0;  // a-priori stalls while the sample stream is not held
bit apri_watch_lead = 0;

always @(posedge clk) begin
  if (rst_n && apri_feed) begin
    if (s_axis_chan_tvalid && s_axis_chan_tready) begin
      dsd_model_pkg::dsd_model_push_chan(s_axis_chan_tdata, s_axis_chan_tlast, s_axis_chan_tuser);
    end
    if (s_axis_rx_tvalid && s_axis_rx_tready) begin
      dsd_model_pkg::dsd_model_push_rx(s_axis_rx_tdata, s_axis_rx_tlast, s_axis_rx_tuser);
    end
    if (s_axis_apri_tvalid && s_axis_apri_tready) begin
      dsd_model_pkg::dsd_model_push_apri(s_axis_apri_tdata, s_axis_apri_tlast, s_axis_apri_tuser);
    end
    if (apri_cycles &&
        dsd_model_pkg::dsd_model_cycle(s_axis_chan_tready, s_axis_rx_tready, s_axis_apri_tready, 1'b1) >= 0) begin
      apri_model_timeouts++;
    end
  end
  if (rst_n && apri_watch_lead && s_axis_apri_tvalid && !s_axis_apri_tready &&
      !(s_axis_rx_tvalid && !s_axis_rx_tready)) begin
    apri_stalls_behind++;
  end
end

class apri_steps;
  // A job of one modulation per layer, with priors of mean `mean` LLR
  static function tb_job iterative(int nt, int mods, int prbs, int symbols, real snr_db,
                                   real mean = 4.0, int apri_scale = 64);
    tb_job job;
    job = new_job();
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

  static function int random_mods();
    return rng.range(0, 255);
  endfunction

  // The same channel and samples as `job`, as a plain job with the next number
  static function tb_job plain_copy(tb_job job);
    tb_job copy;
    copy = new_job();
    copy.nt = job.nt;
    copy.ns = job.ns;
    copy.mod = job.mod;
    copy.order = job.order;
    copy.sym_first = job.sym_first;
    copy.sym_count = job.sym_count;
    copy.prb_first = job.prb_first;
    copy.prb_count = job.prb_count;
    copy.t1 = job.t1;
    copy.b = job.b;
    copy.llr_scale = job.llr_scale;
    copy.lmax = job.lmax;
    copy.sigma2 = job.sigma2;
    copy.sat = job.sat;
    copy.h_beat = job.h_beat;
    copy.y_beat = job.y_beat;
    copy.tx_bits = job.tx_bits;
    copy.erase_missing = new[job.num_res()];
    copy.erase_optional = new[job.num_res()];
    copy.build_packets();
    return copy;
  endfunction

  // Model sequence fed from the ports
  static function void model_begin(bit cycles = 0);
    dsd_model_pkg::dsd_model_reset();
    dsd_model_pkg::dsd_model_config(ill_cond, input_timeout);
    apri_model_jobs.delete();
    apri_model_timeouts = 0;
    apri_cycles = cycles;
    apri_feed = 1;
  endfunction

  static function void submit_fed(tb_job job, bit send_packets = 1);
    bit [DESC_W-1:0] desc;
    submit(job, send_packets);
    desc = '0;
    foreach (job.desc_words[w]) desc[32*w+:32] = job.desc_words[w];
    dsd_model_pkg::dsd_model_push_desc(desc);
    apri_model_jobs.push_back(job);
  endfunction

  // Job `job` of the fed model, by its place in the list
  static function int model_index(tb_job job);
    foreach (apri_model_jobs[j]) if (apri_model_jobs[j] == job) return j;
    return -1;
  endfunction

  // Codes and bytes of the fed model against the testbench's expectations:
  // the code must be one the model allows, an RE the model erases must be
  // erased by the testbench's rule, and every other RE must carry the bytes of
  // the composed model.
  static function void model_check();
    int done;
    done = dsd_model_pkg::dsd_model_run();
    foreach (apri_model_jobs[j]) begin
      tb_job job;
      bit [127:0] record;
      int mask;
      int beats;
      int llr_index;
      int mismatches;
      job = apri_model_jobs[j];
      if (j >= done) begin
        fail($sformatf("job %0d: the job-level model did not complete it", job.seq));
        continue;
      end
      mask = dsd_model_pkg::dsd_model_job_status(j, record);
      if (!((mask >> job.exp_code) & 1)) begin
        fail($sformatf("job %0d: the job-level model allows codes %b, the test expects %0d",
                       job.seq, mask[6:0], job.exp_code));
      end
      beats = dsd_model_pkg::dsd_model_out_beats(j);
      if ((beats >= 0) != job.has_packet) begin
        fail($sformatf("job %0d: the job-level model sends %0d beats", job.seq, beats));
        continue;
      end
      if (!job.model_valid) continue;
      llr_index = 0;
      mismatches = 0;
      for (int b = 0; b < beats; b++) begin
        bit [AXIS_W-1:0] data;
        bit [AXIS_BYTES-1:0] keep;
        bit [AXIS_LLRS-1:0] user;
        bit last;
        dsd_model_pkg::dsd_model_out_beat(j, b, data, keep, user, last);
        for (int i = 0; i < AXIS_BYTES; i++) begin
          int re;
          bit erased;
          if (!keep[i]) continue;
          re = llr_index / job.llrs_per_re();
          erased = job.model_erase[re] || job.erase_missing[re];
          if (re >= job.num_res()) begin
            mismatches++;
          end else if (user[i]) begin
            if (!erased && !job.erase_optional[re]) mismatches++;
          end else if (erased || data[8*i+:8] != job.model_llr[llr_index]) begin
            mismatches++;
          end
          llr_index++;
        end
      end
      if (llr_index != job.num_res() * job.llrs_per_re()) mismatches++;
      if (mismatches != 0) begin
        fail($sformatf("job %0d: job-level model and the test's expectation differ on %0d LLRs",
                       job.seq, mismatches));
      end
    end
  endfunction

  // One counter word summed over the fed model's jobs
  static function void model_counter(int word, output longint low, output longint high);
    low  = 0;
    high = 0;
    foreach (apri_model_jobs[j]) begin
      longint job_low;
      longint job_high;
      if (dsd_model_pkg::dsd_model_health(j, -1, word, job_low, job_high) == 0) begin
        fail($sformatf("model job %0d not complete for the counters", j));
        continue;
      end
      low += job_low;
      high += job_high;
    end
  endfunction

  static task counter_expect(int word, string what);
    longint low;
    longint high;
    logic [31:0] value;
    model_counter(word, low, high);
    reg_read(REG_COUNTER_BASE + AXIL_ADDR_W'(4 * word), value);
    $display("RESULT %s=%0d model %0d to %0d", what, value, low, high);
    if (longint'(value) < low || longint'(value) > high) begin
      fail($sformatf("%s reads %0d, model gives %0d to %0d", what, value, low, high));
    end
  endtask

  static task counter_exact(logic [AXIL_ADDR_W-1:0] addr, longint expected, string what);
    logic [31:0] value;
    reg_read(addr, value);
    $display("RESULT %s=%0d expected %0d", what, value, expected);
    if (longint'(value) != expected) fail($sformatf("%s reads %0d, expected %0d", what, value, expected));
  endtask

  // An a-priori packet numbered `number` of `beats` beats, carrying random bytes
  static function void stray(int number, int beats);
    for (int b = 0; b < beats; b++) begin
      beat_t ab;
      ab.data = {rng.next32(), rng.next32(), rng.next32(), rng.next32()};
      ab.keep = '1;
      ab.last = (b == beats - 1);
      ab.user = '0;
      if (b == 0) begin
        ab.user[0] = 1'b1;
        ab.user[16:1] = 16'(number);
      end
      ab.delay = 0;
      u_apri.push(ab);
    end
  endfunction

  // The a-priori packet ends after `beats` beats
  static function void cut_apri(tb_job job, int beats, bit with_last = 1);
    while (job.apri_pkt.size() > beats) void'(job.apri_pkt.pop_back());
    if (beats > 0) job.apri_pkt[beats-1].last = with_last;
    job.mark_apri_missing_from(beats * AXIS_BYTES);
  endfunction

  // Beats accepted on the channel (0), sample (1) or a-priori (2) stream
  static function int accepted(int stream);
    return (stream == 0) ? u_chan.accepted : (stream == 1) ? u_rx.accepted : u_apri.accepted;
  endfunction

  static task wait_accepted(int stream, int target, longint limit, string what);
    longint start;
    start = cycle;
    while (accepted(stream) < target && cycle - start < limit) @(posedge clk);
    if (accepted(stream) < target) begin
      fail($sformatf("%s: %0d of %0d beats after %0d cycles", what, accepted(stream), target, limit));
    end
  endtask

  static task wait_idle();
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      reg_read(REG_STATUS, status);
    end while ((status[0] || status[2]) && cycle - start < 400_000);
    if (status[0] || status[2]) fail($sformatf("block still busy, STATUS %h", status));
  endtask
endclass

// Iterative jobs of every modulation and NT 1 to 4, records over two and three beats
class test_apri_basic;
  static task run();
    tb_job list[$];
    int mods[$] = '{8'b00_00_00_00, 8'b01_01_01_01, 8'b10_10_10_10, 8'b11_11_11_11, 8'b10_01_11_00,
                    8'b11_10_11_10};
    backpressure(20);
    configure();
    apri_steps::model_begin();
    for (int nt = 1; nt <= 4; nt++) begin
      tb_job job;
      job = apri_steps::iterative(nt, apri_steps::random_mods(), rng.range(1, 3), rng.range(1, 2),
                                  14.0 + 6.0 * rng.uniform(), 1.0 + 7.0 * rng.uniform(),
                                  rng.chance(50) ? 64 : 16);
      list.push_back(job);
    end
    foreach (mods[m]) begin
      tb_job job;
      job = apri_steps::iterative(4, mods[m], 2, 1, 16.0 + 4.0 * rng.uniform(),
                                  0.5 + 6.0 * rng.uniform(), 32 + rng.range(0, 100));
      list.push_back(job);
    end
    // a small clip and scale, and T1 = NT, for clipped and flagged bits
    list[0].lmax = 64 * 3;
    list[1].llr_scale = 64;
    list[2].t1 = list[2].nt;
    foreach (list[j]) apri_steps::submit_fed(list[j]);
    kick();
    run_until_done(1_000_000);
    check_jobs();
    apri_steps::model_check();
  endtask
endclass

// Every a-priori byte 0 at an SNR that forces cap hits: each iterative job and
// the same job run plain must send the same packet and status
class test_apri_zero;
  static task run();
    tb_job pairs[$];
    backpressure(15);
    configure();
    apri_steps::model_begin();
    for (int p = 0; p < 4; p++) begin
      tb_job iterative;
      tb_job plain;
      iterative = apri_steps::iterative(p + 1, apri_steps::random_mods(), 2, 1, 4.0 + 3.0 * p);
      iterative.make_apri_zero();
      iterative.build_apri_packet();
      iterative.t1 = iterative.nt + p;
      // a scale at which every magnitude rounds to 0
      if (p == 3) begin
        iterative.llr_scale = 1;
        iterative.lmax = 256;
      end
      plain = apri_steps::plain_copy(iterative);
      apri_steps::submit_fed(iterative);
      apri_steps::submit_fed(plain);
      pairs.push_back(iterative);
      pairs.push_back(plain);
    end
    kick();
    run_until_done(1_000_000);
    collect_packets();
    collect_statuses(0);
    if (packets.size() != pairs.size()) begin
      fail($sformatf("%0d packets for %0d jobs", packets.size(), pairs.size()));
    end else begin
      for (int p = 0; p < pairs.size(); p += 2) begin
        tb_packet iterative;
        tb_packet plain;
        iterative = packets[p];
        plain = packets[p+1];
        if (iterative.llr != plain.llr || iterative.erased != plain.erased) begin
          fail($sformatf("job %0d: packet differs from the same job run plain (job %0d)",
                         pairs[p].seq, pairs[p+1].seq));
        end
        if (pairs[p].got_code != pairs[p+1].got_code ||
            pairs[p].got_output_res != pairs[p+1].got_output_res ||
            pairs[p].got_erased_res != pairs[p+1].got_erased_res) begin
          fail($sformatf("job %0d: status differs from the same job run plain", pairs[p].seq));
        end
      end
    end
    check_jobs();
    apri_steps::model_check();
  endtask
endclass

// Plain and iterative jobs in one ring, then 1 to W - 1 plain jobs between two
// iterative ones with both a-priori packets sent at once
class test_apri_plain_mix;
  static task run();
    int first;
    backpressure(15);
    configure();
    apri_steps::model_begin(1);
    for (int j = 0; j < 10; j++) begin
      tb_job job;
      if (j % 3 == 1) job = plain_job(rng.range(1, 4), rng.range(0, 3), rng.range(1, 3), 1, 20.0);
      else job = apri_steps::iterative(rng.range(1, 4), apri_steps::random_mods(), rng.range(1, 3),
                                       rng.range(1, 2), 16.0, 3.0);
      apri_steps::submit_fed(job);
    end
    kick();
    run_until_done(1_000_000);
    check_jobs();

    for (int gap = 1; gap < SEQ_WINDOW; gap++) begin
      tb_job batch[$];
      first = jobs.size();
      batch.push_back(apri_steps::iterative(2, apri_steps::random_mods(), 1, 1, 18.0));
      for (int p = 0; p < gap; p++) batch.push_back(plain_job(rng.range(1, 2), rng.range(0, 3), 1, 1, 20.0));
      batch.push_back(apri_steps::iterative(2, apri_steps::random_mods(), 1, 1, 18.0));
      foreach (batch[j]) apri_steps::submit_fed(batch[j]);
      kick();
      run_until_done(400_000);
      check_jobs(first);
    end
    apri_steps::model_check();
  endtask
endclass

// Malformed iterative descriptors with their a-priori packets, then valid iterative jobs
class test_apri_field_error;
  static task run();
    tb_job job;
    backpressure(10);
    configure();
    apri_steps::model_begin();
    job = apri_steps::iterative(4, apri_steps::random_mods(), 2, 1, 18.0);
    job.b[2] = 9;
    apri_steps::submit_fed(job);
    job = apri_steps::iterative(2, apri_steps::random_mods(), 1, 2, 18.0);
    job.apri_scale = 0;
    job.build_apri_packet();
    apri_steps::submit_fed(job);
    for (int j = 0; j < 2; j++) begin
      apri_steps::submit_fed(apri_steps::iterative(rng.range(1, 4), apri_steps::random_mods(), 2, 1,
                                                   18.0));
    end
    // a rejected plain descriptor takes no a-priori packet
    job = plain_job(2, 1, 1, 1, 20.0);
    job.t1 = 1;
    apri_steps::submit_fed(job);
    apri_steps::submit_fed(apri_steps::iterative(3, apri_steps::random_mods(), 1, 1, 18.0));
    kick();
    run_until_done();
    check_jobs();
    apri_steps::model_check();
    foreach (jobs[j]) begin
      if (jobs[j].exp_code != (j == 0 || j == 1 || j == 4 ? STATUS_FIELD_ERROR : STATUS_OK)) begin
        fail($sformatf("job %0d: the testbench's field check gives code %0d", jobs[j].seq,
                       jobs[j].exp_code));
      end
    end
    apri_steps::counter_exact(REG_APRI_DROPPED, 0, "apri_dropped_packets");
  endtask
endclass

// A-priori packets while plain jobs take input: numbered SEQ, stale and SEQ + 1,
// and a stray ahead of an iterative job's own packet
class test_apri_stray;
  static task run();
    tb_job plain_a;
    tb_job plain_b;
    tb_job iterative_c;
    tb_job iterative_d;
    tb_job plain_e;
    backpressure(10);
    configure();
    apri_steps::model_begin();
    plain_a = plain_job(4, 1, 4, 2, 20.0);
    plain_b = plain_job(2, 1, 2, 1, 20.0);
    iterative_c = apri_steps::iterative(2, apri_steps::random_mods(), 2, 1, 18.0);
    iterative_d = apri_steps::iterative(3, apri_steps::random_mods(), 2, 1, 18.0);
    plain_e = plain_job(1, 0, 1, 1, 20.0);
    apri_steps::stray(plain_a.seq, 3);
    apri_steps::stray(plain_a.seq - 700, 2);
    apri_steps::stray(plain_a.seq + 1, 2);
    apri_steps::submit_fed(plain_a);
    apri_steps::submit_fed(plain_b);
    apri_steps::submit_fed(iterative_c);
    apri_steps::stray(iterative_c.seq, 1);
    apri_steps::submit_fed(iterative_d);
    apri_steps::submit_fed(plain_e);
    kick();
    run_until_done();
    check_jobs();
    apri_steps::model_check();
    apri_steps::counter_exact(REG_APRI_DROPPED, 4, "apri_dropped_packets");
    apri_steps::counter_exact(REG_STALE_PACKETS, 0, "stale_packets");
    apri_steps::counter_expect(HEALTH_APRI_DROPPED, "apri_dropped_packets_model");
  endtask
endclass

// Stale a-priori packets 1, 32,767 and 65,527 (SEQ + W + 1) jobs old are dropped
// and counted, and one 65,528 jobs old (SEQ + W) is taken for job SEQ + W. A
// plain job judges the four first, with its samples held back until the block
// has taken them, and job P + 8 takes its packet sent eight jobs early. An
// iterative job judges the three dropped ages ahead of its own packet, and
// then job K meets job K + 8's packet ahead of its own and ends as
// FRAMING_ERROR, as do the iterative jobs between that lost their packets.
class test_apri_stale_age;
  static task run();
    int ages[$] = '{1, 32767, 65536 - SEQ_WINDOW - 1};
    tb_job batch[$];
    tb_job job;
    int rx_before;
    int apri_before;
    int first;
    backpressure(10);
    configure();
    health_clear();
    apri_steps::model_begin(1);

    // judged by plain job P
    for (int j = 0; j <= SEQ_WINDOW; j++) begin
      if (j == SEQ_WINDOW) job = apri_steps::iterative(2, apri_steps::random_mods(), 1, 1, 18.0);
      else job = plain_job(rng.range(1, 3), rng.range(0, 3), (j == 0) ? 4 : 1, 1, 20.0);
      batch.push_back(job);
    end
    foreach (ages[a]) apri_steps::stray(batch[0].seq - ages[a], 2);
    foreach (batch[SEQ_WINDOW].apri_pkt[i]) u_apri.push(batch[SEQ_WINDOW].apri_pkt[i]);
    rx_before = u_rx.accepted;
    apri_before = u_apri.accepted;
    u_rx.limit = rx_before + 8;
    foreach (batch[j]) apri_steps::submit_fed(batch[j], j != SEQ_WINDOW);
    foreach (batch[SEQ_WINDOW].chan_pkt[i]) u_chan.push(batch[SEQ_WINDOW].chan_pkt[i]);
    foreach (batch[SEQ_WINDOW].rx_pkt[i]) u_rx.push(batch[SEQ_WINDOW].rx_pkt[i]);
    kick();
    apri_steps::wait_accepted(2, apri_before + 2 * ages.size() + 1, 100_000, "stale packets and the held beat");
    wait_cycles(50);
    $display("RESULT apri_stale_age plain: apri_taken=%0d rx_taken=%0d", u_apri.accepted - apri_before,
             u_rx.accepted - rx_before);
    if (u_rx.accepted - rx_before != 8) fail("the plain job's samples were not held back");
    if (u_apri.accepted - apri_before != 2 * ages.size() + 1) begin
      fail("the block took more of the packet 65,528 jobs old than its first beat");
    end
    u_rx.limit = -1;
    run_until_done();
    check_jobs();
    apri_steps::counter_exact(REG_APRI_DROPPED, ages.size(), "apri_dropped_packets after the plain job");

    // judged by iterative job J, after job J - 1 has taken its own packet
    first = jobs.size();
    batch.delete();
    batch.push_back(apri_steps::iterative(2, apri_steps::random_mods(), 1, 1, 18.0));
    batch.push_back(apri_steps::iterative(3, apri_steps::random_mods(), 2, 1, 18.0));
    apri_steps::submit_fed(batch[0]);
    apri_steps::submit_fed(batch[1], 0);
    foreach (batch[1].chan_pkt[i]) u_chan.push(batch[1].chan_pkt[i]);
    foreach (batch[1].rx_pkt[i]) u_rx.push(batch[1].rx_pkt[i]);
    foreach (ages[a]) apri_steps::stray(batch[1].seq - ages[a], 2);
    foreach (batch[1].apri_pkt[i]) u_apri.push(batch[1].apri_pkt[i]);
    kick();
    run_until_done();
    check_jobs(first);
    apri_steps::counter_exact(REG_APRI_DROPPED, 2 * ages.size(), "apri_dropped_packets after the iterative job");

    // job K + 8's packet ahead of K's own; K + 3 and K + 6 lost theirs
    first = jobs.size();
    batch.delete();
    for (int j = 0; j <= SEQ_WINDOW + 1; j++) begin
      if (j == 0 || j == 3 || j == 6 || j >= SEQ_WINDOW) job = apri_steps::iterative(2, apri_steps::random_mods(), 1, 1, 18.0);
      else job = plain_job(rng.range(1, 3), rng.range(0, 3), 1, 1, 20.0);
      if (j < SEQ_WINDOW && job.apri) begin
        job.exp_code = STATUS_FRAMING_ERROR;
        job.mark_missing_from(0);
      end
      batch.push_back(job);
    end
    foreach (batch[j]) apri_steps::submit_fed(batch[j], 0);
    foreach (batch[j]) begin
      foreach (batch[j].chan_pkt[i]) u_chan.push(batch[j].chan_pkt[i]);
      foreach (batch[j].rx_pkt[i]) u_rx.push(batch[j].rx_pkt[i]);
    end
    // K's own packet is then stale for K + 9 and dropped
    foreach (batch[SEQ_WINDOW].apri_pkt[i]) u_apri.push(batch[SEQ_WINDOW].apri_pkt[i]);
    foreach (batch[0].apri_pkt[i]) u_apri.push(batch[0].apri_pkt[i]);
    foreach (batch[SEQ_WINDOW+1].apri_pkt[i]) u_apri.push(batch[SEQ_WINDOW+1].apri_pkt[i]);
    kick();
    run_until_done();
    check_jobs(first);
    apri_steps::counter_exact(REG_APRI_DROPPED, 2 * ages.size() + 1, "apri_dropped_packets");
    apri_steps::counter_expect(HEALTH_APRI_DROPPED, "apri_dropped_packets_model");
    apri_steps::counter_expect(HEALTH_STALE_PACKETS, "stale_packets_model");
    apri_steps::model_check();
    $display("RESULT apri_stale_age model_timeouts=%0d", apri_model_timeouts);
    if (apri_model_timeouts != 0) fail("the model timed out a job");
  endtask
endclass

// Short and long a-priori packets and a start bit inside one
class test_apri_short_long;
  static task run();
    tb_job job;
    tb_job next;
    backpressure(10);
    configure();
    apri_steps::model_begin();
    // short at TLAST
    job = apri_steps::iterative(2, 8'b00_00_10_01, 2, 1, 18.0);
    apri_steps::cut_apri(job, 5);
    job.exp_code = STATUS_LENGTH_ERROR;
    apri_steps::submit_fed(job);
    // long: three beats past the expected length up to TLAST
    job = apri_steps::iterative(3, apri_steps::random_mods(), 1, 1, 18.0);
    job.apri_pkt[job.apri_pkt.size()-1].last = 0;
    for (int i = 0; i < 3; i++) begin
      beat_t extra;
      extra = job.apri_pkt[i];
      extra.user = '0;
      extra.last = (i == 2);
      job.apri_pkt.push_back(extra);
    end
    job.exp_code = STATUS_LENGTH_ERROR;
    apri_steps::submit_fed(job);
    // a start bit inside: the next job's packet cuts this one
    job = apri_steps::iterative(4, 8'b11_10_01_00, 1, 1, 18.0);
    apri_steps::cut_apri(job, 7, 0);
    job.exp_code = STATUS_LENGTH_ERROR;
    next = apri_steps::iterative(1, 8'b00_00_00_11, 1, 1, 18.0);
    apri_steps::submit_fed(job);
    apri_steps::submit_fed(next);
    // short by one beat, so one record is cut between its beats
    job = apri_steps::iterative(2, 8'b00_00_10_01, 1, 1, 18.0);
    apri_steps::cut_apri(job, job.apri_pkt.size() - 1);
    job.exp_code = STATUS_LENGTH_ERROR;
    apri_steps::submit_fed(job);
    apri_steps::submit_fed(apri_steps::iterative(2, apri_steps::random_mods(), 1, 1, 18.0));
    kick();
    run_until_done();
    check_jobs();
    apri_steps::model_check();
  endtask
endclass

// An iterative job's a-priori packet lost: the next job's start beat ends it
class test_apri_lost_packet;
  static bit reached_first;

  // A ring of small iterative jobs whose packets `first` to `first + lost - 1`
  // are lost on the a-priori stream, the sender sending on
  static task in_a_row(int lost);
    tb_job batch[$];
    int first;
    first = jobs.size();
    for (int j = 0; j < lost + 3; j++) begin
      tb_job job;
      job = apri_steps::iterative(1, 0, 1, 1, 20.0);
      if (j >= 1 && j <= lost) begin
        job.apri_pkt.delete();
        job.mark_missing_from(0);
        job.exp_code = STATUS_FRAMING_ERROR;
      end
      batch.push_back(job);
    end
    if (lost > SEQ_WINDOW) begin
      // Beyond the window job 1 drops the later packets as stale and times out.
      // The host then sends job 1 + W's packet and the ones after it again.
      batch[1].exp_code = STATUS_INPUT_TIMEOUT;
      foreach (batch[j]) apri_steps::submit_fed(batch[j]);
      kick();
      wait_head((batch[1].ring_index + 1) % RING_SIZE, 400_000, reached_first);
      if (!reached_first) fail("the job behind the lost packets never ended");
      for (int j = 1 + SEQ_WINDOW; j < batch.size(); j++) begin
        tb_job again;
        again = batch[j];
        if (j == 1 + SEQ_WINDOW) begin
          again.apri = 1;
          again.build_apri_packet();
          again.erase_missing = new[again.num_res()];
          again.exp_code = STATUS_OK;
        end
        foreach (again.apri_pkt[i]) u_apri.push(again.apri_pkt[i]);
      end
    end else begin
      foreach (batch[j]) apri_steps::submit_fed(batch[j]);
      kick();
    end
    run_until_done(400_000);
    check_jobs(first);
  endtask

  static task run();
    tb_job job;
    tb_job next;
    bit reached;
    int chan_before;
    backpressure(10);
    input_timeout = 4000;
    configure();
    apri_steps::model_begin(1);
    job = apri_steps::iterative(2, apri_steps::random_mods(), 2, 1, 18.0);
    job.apri_pkt.delete();
    job.mark_missing_from(0);
    job.exp_code = STATUS_FRAMING_ERROR;
    apri_steps::submit_fed(job);
    apri_steps::submit_fed(apri_steps::iterative(3, apri_steps::random_mods(), 2, 1, 18.0));
    kick();
    run_until_done();
    check_jobs();

    // R7-1 on the a-priori stream: the samples held back, the channel lead
    // full, and the next job's a-priori start beat must end the job at once
    job = apri_steps::iterative(2, apri_steps::random_mods(), 4, 1, 18.0);
    job.apri_pkt.delete();
    job.mark_missing_from(0);
    job.exp_code = STATUS_FRAMING_ERROR;
    next = apri_steps::iterative(2, apri_steps::random_mods(), 2, 1, 18.0);
    u_rx.hold = 1;
    u_apri.hold = 1;
    chan_before = u_chan.accepted;
    apri_steps::submit_fed(job);
    apri_steps::submit_fed(next);
    kick();
    apri_steps::wait_accepted(0, chan_before + 31, 100_000, "channel lead");
    wait_cycles(200);
    if (u_chan.accepted != chan_before + 31) begin
      fail($sformatf("channel took %0d beats ahead of the samples, the lead is 31",
                     u_chan.accepted - chan_before));
    end
    u_apri.hold = 0;
    wait_head((job.ring_index + 1) % RING_SIZE, 200_000, reached);
    if (!reached) fail("the job whose a-priori packet was lost never ended with its samples held");
    $display("RESULT apri_lost_r7_1 chan_taken=%0d rx_taken=%0d apri_taken=%0d", u_chan.accepted,
             u_rx.accepted, u_apri.accepted);
    u_rx.hold = 0;
    run_until_done();
    check_jobs();
    apri_steps::model_check();

    // W lost packets in a row and around it
    in_a_row(1);
    in_a_row(SEQ_WINDOW - 1);
    in_a_row(SEQ_WINDOW);
    in_a_row(SEQ_WINDOW + 1);
    apri_steps::model_check();
    $display("RESULT apri_lost_packet model_timeouts=%0d", apri_model_timeouts);
    if (apri_model_timeouts != 1) fail($sformatf("the model timed out %0d jobs, the stimulus one", apri_model_timeouts));
  endtask
endclass

// A time-out with the a-priori stream stalled, and with the sample and channel
// streams stalled and the a-priori packet behind them
class test_apri_timeout;
  // Stops the streams after the given beats of `job` (-1: none), waits for its
  // status, tells the model and lets the rest go
  static task stall(tb_job job, int chan_beats, int rx_beats, int apri_beats);
    bit reached;
    int taken[3];
    for (int s = 0; s < 3; s++) taken[s] = apri_steps::accepted(s);
    if (chan_beats >= 0) u_chan.limit = taken[0] + chan_beats;
    if (rx_beats >= 0) u_rx.limit = taken[1] + rx_beats;
    if (apri_beats >= 0) u_apri.limit = taken[2] + apri_beats;
    apri_steps::submit_fed(job);
    kick();
    wait_head((job.ring_index + 1) % RING_SIZE, 200_000, reached);
    if (!reached) fail($sformatf("job %0d never timed out", job.seq));
    dsd_model_pkg::dsd_model_input_timeout(apri_steps::model_index(job));
    u_chan.limit = -1;
    u_rx.limit = -1;
    u_apri.limit = -1;
  endtask

  static task run();
    tb_job job;
    backpressure(10);
    input_timeout = 3000;
    configure();
    apri_steps::model_begin();

    // the a-priori packet stops after 6 beats
    job = apri_steps::iterative(2, 8'b00_00_01_10, 2, 1, 18.0);
    job.exp_code = STATUS_INPUT_TIMEOUT;
    job.mark_apri_missing_from(6 * AXIS_BYTES);
    stall(job, -1, -1, 6);
    apri_steps::submit_fed(apri_steps::iterative(2, apri_steps::random_mods(), 2, 1, 18.0));
    kick();
    run_until_done();

    // the samples stop at RE 13 and the a-priori packet behind them at RE 9
    job = apri_steps::iterative(4, 8'b01_01_01_01, 2, 1, 18.0);
    job.exp_code = STATUS_INPUT_TIMEOUT;
    job.mark_missing_from(13);
    job.mark_apri_missing_from(9 * AXIS_BYTES);
    stall(job, -1, 13, 9);
    apri_steps::submit_fed(apri_steps::iterative(1, 8'b00_00_00_11, 2, 1, 18.0));
    kick();
    run_until_done();

    // the channel stops at the header of PRB 2 and the a-priori packet at RE 16
    job = apri_steps::iterative(1, 8'b00_00_00_11, 3, 1, 18.0);
    job.exp_code = STATUS_INPUT_TIMEOUT;
    job.mark_missing_from(2 * RES_PER_PRB);
    job.mark_apri_missing_from(8 * AXIS_BYTES);
    stall(job, 2 * CHAN_BEATS_NR4, -1, 8);
    apri_steps::submit_fed(apri_steps::iterative(3, apri_steps::random_mods(), 1, 1, 18.0));
    kick();
    run_until_done();
    check_jobs();
    apri_steps::model_check();
  endtask
endclass

// The a-priori stream at its bound of 516 held beats, the samples leading by
// the y FIFO, and both streams in step at n = 32
class test_apri_lead;
  static task run();
    tb_job job;
    int taken[3];
    bit reached;
    backpressure(0);
    input_timeout = 0;
    configure();
    apri_steps::model_begin();

    // samples held: the a-priori stream stops at exactly 516 beats
    job = apri_steps::iterative(4, 8'hFF, 24, 1, 25.0);
    for (int s = 0; s < 3; s++) taken[s] = apri_steps::accepted(s);
    u_rx.hold = 1;
    apri_steps::submit_fed(job);
    kick();
    apri_steps::wait_accepted(2, taken[2] + APRI_HELD_BEATS, 100_000, "a-priori lead");
    wait_cycles(2000);
    $display("RESULT apri_lead held=%0d offered=%0d", u_apri.accepted - taken[2], s_axis_apri_tvalid);
    if (u_apri.accepted - taken[2] != APRI_HELD_BEATS) begin
      fail($sformatf("%0d a-priori beats taken ahead of the samples, the bound is %0d",
                     u_apri.accepted - taken[2], APRI_HELD_BEATS));
    end
    if (!s_axis_apri_tvalid || s_axis_apri_tready) fail("beat 517 not held back with TREADY low");
    u_rx.hold = 0;
    run_until_done();

    // a-priori stream held: the samples lead by the y FIFO
    job = apri_steps::iterative(4, 8'hFF, 24, 1, 25.0);
    for (int s = 0; s < 3; s++) taken[s] = apri_steps::accepted(s);
    u_apri.hold = 1;
    apri_steps::submit_fed(job);
    kick();
    apri_steps::wait_accepted(1, taken[1] + 257, 100_000, "sample lead");
    wait_cycles(2000);
    $display("RESULT apri_lead samples_ahead=%0d", u_rx.accepted - taken[1]);
    if (u_rx.accepted - taken[1] != 257) begin
      fail($sformatf("%0d samples taken with no a-priori beat, the block holds 257",
                     u_rx.accepted - taken[1]));
    end
    u_apri.hold = 0;
    run_until_done();

    // in step: an RE's two a-priori beats go out once its sample is taken
    job = apri_steps::iterative(4, 8'hFF, 30, 1, 25.0);
    for (int s = 0; s < 3; s++) taken[s] = apri_steps::accepted(s);
    u_apri.limit = taken[2];
    apri_steps::submit_fed(job);
    apri_stalls_behind = 0;
    apri_watch_lead = 1;
    kick();
    while (status_write_cycles.size() < jobs.size() && u_apri.accepted < taken[2] + job.apri_beats()) begin
      @(posedge clk);
      u_apri.limit = taken[2] + 2 * (u_rx.accepted - taken[1]);
    end
    u_apri.limit = -1;
    apri_watch_lead = 0;
    run_until_done();
    $display("RESULT apri_lead in_step_stalls=%0d", apri_stalls_behind);
    if (apri_stalls_behind != 0) begin
      fail($sformatf("a-priori stream held in %0d cycles while the sample stream was not",
                     apri_stalls_behind));
    end
    check_jobs();
    apri_steps::model_check();
  endtask
endclass

// Bytes of -128 at every position of a beat and past the job's last LLR
class test_apri_clamp;
  static task run();
    tb_job job;
    int clamped;
    backpressure(10);
    configure();
    health_clear();
    apri_steps::model_begin();
    clamped = 0;

    // beat b has -128 at byte b, and the bytes past the last LLR are -128 too
    job = apri_steps::iterative(2, 8'b00_00_10_01, 3, 1, 18.0);
    for (int b = 0; b < AXIS_BYTES && b * AXIS_BYTES + b < job.apri_llrs(); b++) begin
      job.apri_byte[b*AXIS_BYTES+b] = 8'h80;
    end
    job.apri_byte[job.apri_llrs()-1] = 8'h80;
    foreach (job.apri_byte[i]) if (job.apri_byte[i] == 8'h80) clamped++;
    job.build_apri_packet();
    for (int i = job.apri_llrs() % AXIS_BYTES; i < AXIS_BYTES && i > 0; i++) begin
      job.apri_pkt[job.apri_pkt.size()-1].data[8*i+:8] = 8'h80;
    end
    apri_steps::submit_fed(job);

    // every byte -128, and a stray packet of them that is dropped
    job = apri_steps::iterative(1, 8'b00_00_00_10, 1, 1, 18.0);
    foreach (job.apri_byte[i]) job.apri_byte[i] = 8'h80;
    clamped += job.apri_llrs();
    job.build_apri_packet();
    apri_steps::submit_fed(job);
    begin
      beat_t ab;
      ab.data = {16{8'h80}};
      ab.keep = '1;
      ab.last = 1;
      ab.user = {16'(job.seq - 3), 1'b1};
      ab.delay = 0;
      u_apri.push(ab);
    end
    apri_steps::submit_fed(apri_steps::iterative(2, apri_steps::random_mods(), 1, 1, 18.0));
    kick();
    run_until_done();
    check_jobs();
    apri_steps::model_check();
    apri_steps::counter_exact(REG_APRI_CLAMPED, clamped, "apri_clamped_bytes");
    apri_steps::counter_expect(HEALTH_APRI_CLAMPED, "apri_clamped_bytes_model");
  endtask
endclass

// The iterative counters against the model, and the reserved words reading zero
class test_apri_counters;
  static task run();
    int iterative_res;
    logic [31:0] value;
    backpressure(10);
    configure();
    health_clear();
    apri_steps::model_begin();
    iterative_res = 0;
    for (int j = 0; j < 8; j++) begin
      tb_job job;
      if (j % 3 == 2) begin
        job = plain_job(rng.range(1, 4), rng.range(0, 3), rng.range(1, 2), 1, 18.0);
        apri_steps::stray(job.seq, 2);
        apri_steps::stray(job.seq - 40000, 1);
      end else begin
        job = apri_steps::iterative(rng.range(1, 4), apri_steps::random_mods(), rng.range(1, 2),
                                    rng.range(1, 2), 16.0, 3.0);
        if (j == 3) job.sigma2[0] = 0;
        job.apri_byte[rng.range(0, job.apri_llrs() - 1)] = 8'h80;
        job.build_packets();
      end
      apri_steps::submit_fed(job);
    end
    kick();
    run_until_done();
    check_jobs();
    apri_steps::model_check();
    foreach (jobs[j]) begin
      if (!jobs[j].apri) continue;
      foreach (jobs[j].model_erase[re]) if (!jobs[j].model_erase[re]) iterative_res++;
    end
    apri_steps::counter_exact(REG_ITERATIVE_RES, iterative_res, "iterative_res");
    apri_steps::counter_expect(HEALTH_ITERATIVE_RES, "iterative_res_model");
    apri_steps::counter_expect(HEALTH_APRI_DROPPED, "apri_dropped_packets");
    apri_steps::counter_expect(HEALTH_APRI_CLAMPED, "apri_clamped_bytes");
    apri_steps::counter_expect(HEALTH_DETECTED_RES, "detected_res");
    apri_steps::counter_expect(HEALTH_STALE_PACKETS, "stale_packets");
    apri_steps::counter_exact(REG_APRI_DROPPED, 4, "apri_dropped_packets");
    for (int offset = 12'h188; offset <= 12'h1FC; offset += 4) begin
      reg_read(AXIL_ADDR_W'(offset), value);
      if (value != 0) fail($sformatf("reserved counter word %h reads %h", offset, value));
    end
  endtask
endclass

// Reset in mid-traffic on the a-priori stream, and a beat offered in the first
// cycle after reset
class test_apri_reset;
  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    bit first_offered;
    logic [31:0] value;
    backpressure(10);
    configure();
    job_a = apri_steps::iterative(2, apri_steps::random_mods(), 1, 1, 18.0);
    job_b = apri_steps::iterative(4, 8'hAA, 6, 1, 18.0);
    submit(job_a);
    submit(job_b);
    kick();
    apri_steps::wait_accepted(2, job_a.apri_beats() + 20, 200_000, "a-priori beats before the reset");
    rst_n <= 0;
    wait_cycles(7);
    foreach (jobs[j]) jobs[j].checked = 1;
    u_sink.beats.delete();
    sink_consumed = 0;
    open_packet = null;
    u_mem.write_log.delete();
    status_consumed = 0;
    tail = 0;

    // the new job's packets wait at the sources as reset ends
    job_c = apri_steps::iterative(3, apri_steps::random_mods(), 2, 1, 18.0);
    @(negedge clk);
    rst_n <= 1;
    #1;
    foreach (job_c.apri_pkt[i]) u_apri.push(job_c.apri_pkt[i]);
    foreach (job_c.chan_pkt[i]) u_chan.push(job_c.chan_pkt[i]);
    foreach (job_c.rx_pkt[i]) u_rx.push(job_c.rx_pkt[i]);
    @(posedge clk);
    #1;
    first_offered = s_axis_apri_tvalid && !s_axis_apri_tready;
    if (!first_offered) fail("no a-priori beat waiting in the first cycle after reset");
    for (int word = HEALTH_STALE_PACKETS; word <= HEALTH_APRI_CLAMPED; word++) begin
      reg_read(REG_COUNTER_BASE + AXIL_ADDR_W'(4 * word), value);
      if (value != 0) fail($sformatf("counter word %0d reads %0d after reset", word, value));
    end
    configure();
    submit(job_c, 0);
    kick();
    run_until_done();
    check_jobs();
    apri_steps::counter_exact(REG_APRI_DROPPED, 0, "apri_dropped_packets");
  endtask
endclass

// REs taken into the reorder buffer, for the aborts of apri_abort
int apri_admitted = 0;

`ifndef DSD_NETLIST
always @(posedge clk) begin
  if (rst_n && dut.rot_rob_alloc_valid && dut.rob_rot_alloc_ready) apri_admitted++;
end
`endif

// Abort with REs in the reorder buffer and an a-priori packet started, one not
// started and one whose first beat is held, and the stale packets after the
// restart. The sink holds still until the abort is written, so that the REs
// taken in are still unreleased when it comes.
class test_apri_abort;
  // Waits until no RE has been taken in for 300 cycles, and returns how many were
  static task settle(int admitted_before, output int admitted);
    int last;
    int quiet;
    longint start;
`ifdef DSD_NETLIST
    fail("the test reads the reorder buffer's allocation handshake, which a netlist does not have");
`endif
    start = cycle;
    last = apri_admitted;
    quiet = 0;
    while (quiet < 300 && cycle - start < 50_000) begin
      @(posedge clk);
      quiet = (apri_admitted == last) ? quiet + 1 : 0;
      last = apri_admitted;
    end
    admitted = apri_admitted - admitted_before;
  endtask

  // CTRL.ABORT, then the held streams and the sink let go
  static task abort_release(int admitted, string what);
    bit seen;
    $display("RESULT apri_abort %s admitted=%0d", what, admitted);
    if (admitted < GROUP_RES) fail($sformatf("%s: %0d REs taken in before the abort", what, admitted));
    reg_write(REG_CTRL, 32'h3);
    u_apri.limit = -1;
    u_rx.limit = -1;
    wait_cycles(300);
    u_sink.hold = 0;
    wait_irq(IRQ_ABORT_DONE, 200_000, seen);
    if (!seen) fail("ABORT_DONE never set");
    reg_expect(REG_CTRL, 32'h3, 32'h0, "after abort");
  endtask

  static task run();
    tb_job job_a;
    tb_job job_b;
    tb_job job_c;
    int taken;
    int admitted_before;
    int admitted;
    backpressure(10);
    configure();
    health_clear();

    // A's packet started and stopped after 48 of its 192 REs, B's not started
    job_a = apri_steps::iterative(4, 8'h55, 8, 2, 18.0);
    job_a.check_mode = CHECK_ABORT;
    job_a.exp_code = STATUS_ABORTED;
    job_b = apri_steps::iterative(2, apri_steps::random_mods(), 2, 1, 18.0);
    job_b.check_mode = CHECK_ABORT;
    job_b.exp_code = STATUS_ABORTED;
    taken = u_apri.accepted;
    admitted_before = apri_admitted;
    u_apri.limit = taken + 48;
    u_sink.hold = 1;
    submit(job_a);
    submit(job_b);
    kick();
    apri_steps::wait_accepted(2, taken + 48, 100_000, "a-priori beats of the first job");
    settle(admitted_before, admitted);
    abort_release(admitted, "started");

    // B's packet comes after the restart and is stale for C
    job_c = apri_steps::iterative(2, apri_steps::random_mods(), 2, 1, 18.0);
    submit(job_c);
    reg_write(REG_CTRL, 32'h1);
    kick();
    run_until_done();
    check_jobs();
    apri_steps::counter_exact(REG_APRI_DROPPED, 1, "apri_dropped_packets after the first abort");

    // D's packet complete and E's first beat held while D waits for its last samples
    begin
      tb_job job_d;
      tb_job job_e;
      tb_job job_f;
      int first;
      first = jobs.size();
      job_d = apri_steps::iterative(2, apri_steps::random_mods(), 4, 1, 18.0);
      job_d.check_mode = CHECK_ABORT;
      job_d.exp_code = STATUS_ABORTED;
      job_e = apri_steps::iterative(1, apri_steps::random_mods(), 2, 1, 18.0);
      job_e.check_mode = CHECK_ABORT;
      job_e.exp_code = STATUS_ABORTED;
      taken = u_rx.accepted;
      admitted_before = apri_admitted;
      u_rx.limit = taken + 40;
      u_sink.hold = 1;
      submit(job_d);
      submit(job_e);
      kick();
      apri_steps::wait_accepted(2, job_a.apri_beats() + job_b.apri_beats() + job_c.apri_beats() +
                                job_d.apri_beats() + 1, 100_000, "the next job's start beat");
      settle(admitted_before, admitted);
      abort_release(admitted, "held");
      job_f = apri_steps::iterative(2, apri_steps::random_mods(), 2, 1, 18.0);
      submit(job_f);
      reg_write(REG_CTRL, 32'h1);
      kick();
      run_until_done();
      check_jobs(first);
    end
    apri_steps::counter_exact(REG_APRI_DROPPED, 2, "apri_dropped_packets after the second abort");
    expect_irq((1 << IRQ_ABORT_DONE), 1 << IRQ_BUS_ERROR);
  endtask
endclass

// A failed status write with a-priori packets in flight: the beats behind it
// are dropped without a count until ENABLE, and the jobs are sent again
class test_apri_status_error;
  static task run();
    tb_job batch[$];
    logic [31:0] status;
    longint start;
    backpressure(10);
    configure();
    health_clear();
    for (int j = 0; j < 4; j++) begin
      batch.push_back(apri_steps::iterative(rng.range(1, 3), apri_steps::random_mods(), 2, 1, 18.0));
    end
    // the first job's status write fails, and the second job, in the table, runs without one
    batch[0].expect_failed_writes = 1;
    batch[0].packet_count = 2;
    batch[1].packet_count = 2;
    u_mem.write_error[u_mem.writes_started] = 2'b10;
    foreach (batch[j]) submit(batch[j]);
    kick();

    // halted and empty, then every beat offered is taken and dropped
    start = cycle;
    do begin
      reg_read(REG_STATUS, status);
    end while (!(status[1] && !status[0] && !status[2]) && cycle - start < 400_000);
    if (!status[1]) fail("the ring did not halt on the failed status write");
    start = cycle;
    while ((u_chan.pending() > 0 || u_rx.pending() > 0 || u_apri.pending() > 0) &&
           cycle - start < 100_000) begin
      @(posedge clk);
    end
    if (u_apri.pending() > 0) fail("a-priori beats not dropped after the failed status write");
    apri_steps::counter_exact(REG_APRI_DROPPED, 0, "apri_dropped_packets in the drop");
    apri_steps::counter_exact(REG_STALE_PACKETS, 0, "stale_packets in the drop");

    // restart: every job from RING_HEAD on is sent again
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_write(REG_CTRL, 32'h1);
    foreach (batch[j]) begin
      foreach (batch[j].chan_pkt[i]) u_chan.push(batch[j].chan_pkt[i]);
      foreach (batch[j].rx_pkt[i]) u_rx.push(batch[j].rx_pkt[i]);
      foreach (batch[j].apri_pkt[i]) u_apri.push(batch[j].apri_pkt[i]);
    end
    run_until_done();

    // The packets left in the order first run of jobs 0 and 1, then every job
    // again. The scoreboard gives packets to jobs in ring order, so job 1's
    // first packet moves behind job 0's second.
    collect_packets();
    if (packets.size() != 6) begin
      fail($sformatf("%0d LLR packets, expected two runs of the first two jobs and one of the others",
                     packets.size()));
    end else begin
      tb_packet first_run;
      first_run = packets[1];
      packets[1] = packets[2];
      packets[2] = first_run;
    end
    check_jobs();
    apri_steps::counter_exact(REG_APRI_DROPPED, 0, "apri_dropped_packets after the restart");
  endtask
endclass

// Interference jobs with APRI set: priors on the desired layers in extended
// runs, resumes and re-runs
class test_apri_intf;
  static task run();
    tb_job list[$];
    int shapes[4][2] = '{'{1, 16}, '{2, 24}, '{3, 8}, '{1, 64}};
    int reruns;
    int resumes;
    backpressure(15);
    configure();
    foreach (shapes[s]) begin
      tb_job job;
      job = intf_job(s == 3 ? 1 : 2, s == 2 ? 1 : 2, s == 1 ? 2 : 1, CAND_QPSK_16QAM,
                     CAND_QPSK_16QAM, rng.range(3, 6), 1, shapes[s][0], shapes[s][1]);
      job.apri = 1;
      job.apri_scale = 16 + 16 * s;
      intf_plan_groups(job);
      intf_fill(job, 14.0 + 6.0 * rng.uniform());
      job.make_apri_gauss(rng, 2.0 + 2.0 * s);
      job.build_packets();
      list.push_back(job);
    end
    intf_run(list);
    reruns = 0;
    resumes = 0;
    foreach (list[j]) begin
      foreach (list[j].model_rerun[re]) reruns += list[j].model_rerun[re];
      foreach (list[j].model_resume[re]) resumes += list[j].model_resume[re];
    end
    $display("RESULT apri_intf reruns=%0d resumes=%0d", reruns, resumes);
    if (reruns == 0 || resumes == 0) fail("the jobs did not both re-run and resume voters");
  endtask
endclass

// Requests that meet on the a-priori stream. Plain job P takes its last sample
// beat `offset` cycles after an a-priori start beat numbered P + W + 1, and
// iterative job P + 1 follows: before that cycle P drops the beat as stale,
// from it on P + 1 judges it and holds it for job P + W + 1.
bit apri_meet_armed = 0;
longint apri_meet_last_rx = -1;
longint apri_meet_start = -1;
longint apri_meet_both = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (s_axis_apri_tvalid && s_axis_apri_tready &&
        ((s_axis_rx_tvalid && s_axis_rx_tready) || (s_axis_chan_tvalid && s_axis_chan_tready))) begin
      apri_meet_both++;
    end
    if (apri_meet_armed) begin
      if (s_axis_rx_tvalid && s_axis_rx_tready && s_axis_rx_tlast && apri_meet_last_rx < 0) begin
        apri_meet_last_rx = cycle;
      end
      if (s_axis_apri_tvalid && s_axis_apri_tready && s_axis_apri_tuser[0] && apri_meet_start < 0) begin
        apri_meet_start = cycle;
      end
    end
  end
end

class test_apri_meet;
  static int coincident = 0;

  static task one(int offset);
    tb_job batch[$];
    tb_job plain;
    tb_job distant;
    int first;
    int chan_before;
    int rx_before;
    longint start;
    first = jobs.size();
    plain = plain_job(1, 0, 1, 1, 20.0);
    batch.push_back(plain);
    for (int j = 1; j <= SEQ_WINDOW + 1; j++) begin
      if (j == 1 || j == SEQ_WINDOW + 1) batch.push_back(apri_steps::iterative(1, 0, 1, 1, 20.0));
      else batch.push_back(plain_job(1, 0, 1, 1, 20.0));
    end
    // a plain job at the end drops whatever is left on the a-priori stream
    batch.push_back(plain_job(1, 0, 1, 1, 20.0));
    distant = batch[SEQ_WINDOW+1];
    chan_before = u_chan.accepted;
    rx_before = u_rx.accepted;
    u_rx.limit = rx_before + plain.rx_pkt.size() - 1;
    u_apri.hold = 1;
    // the distant job's packet first, then the next job's own, then the distant one again
    foreach (batch[j]) begin
      submit(batch[j], 0);
      foreach (batch[j].chan_pkt[i]) u_chan.push(batch[j].chan_pkt[i]);
      foreach (batch[j].rx_pkt[i]) u_rx.push(batch[j].rx_pkt[i]);
    end
    foreach (distant.apri_pkt[i]) u_apri.push(distant.apri_pkt[i]);
    foreach (batch[1].apri_pkt[i]) u_apri.push(batch[1].apri_pkt[i]);
    foreach (distant.apri_pkt[i]) u_apri.push(distant.apri_pkt[i]);
    kick();
    apri_steps::wait_accepted(0, chan_before + plain.chan_pkt.size(), 100_000, "channel of P");
    apri_steps::wait_accepted(1, rx_before + plain.rx_pkt.size() - 1, 100_000, "samples of P");
    wait_cycles(20);
    apri_meet_last_rx = -1;
    apri_meet_start = -1;
    apri_meet_armed = 1;
    // release the last sample and the a-priori stream `offset` cycles apart
    if (offset < 0) begin
      u_apri.hold = 0;
      wait_cycles(-offset);
      u_rx.limit = -1;
    end else begin
      u_rx.limit = -1;
      wait_cycles(offset);
      u_apri.hold = 0;
    end
    start = cycle;
    while ((apri_meet_last_rx < 0 || apri_meet_start < 0) && cycle - start < 2000) @(posedge clk);
    apri_meet_armed = 0;
    if (apri_meet_last_rx == apri_meet_start) coincident++;
    $display("RESULT apri_meet offset=%0d last_sample=%0d start_beat=%0d", offset,
             apri_meet_last_rx, apri_meet_start);
    if (apri_meet_last_rx < 0 || apri_meet_start < 0) fail("the handshakes of the meeting were not seen");
    // the outcome follows from the cycles seen, by the rule of the interface chapter
    if (apri_meet_start >= apri_meet_last_rx) begin
      batch[1].exp_code = STATUS_FRAMING_ERROR;
      batch[1].mark_missing_from(0);
    end
    run_until_done();
    check_jobs(first);
  endtask

  static task run();
    backpressure(0);
    configure();
    for (int offset = -2; offset <= 2; offset++) one(offset);
    $display("RESULT apri_meet coincident=%0d beats_with_other_streams=%0d", coincident, apri_meet_both);
    if (coincident == 0) fail("the start beat never met the last sample beat in one cycle");
    if (apri_meet_both == 0) fail("no a-priori beat was taken in a cycle with a channel or sample beat");
  endtask
endclass

// The slot target with a-priori packets: priors of mean 2 LLR on the slot case
class test_slot_apri;
  static task run();
    string dir;
    tb_job job;
    longint slot_cycles;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("+case=DIR missing");
      return;
    end
    job = load_case(dir, 0);
    job.apri = 1;
    job.apri_scale = 16;
    job.make_apri_gauss(rng, 2.0);
    job.build_apri_packet();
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
    $display("RESULT slot_apri_cycles=%0d limit=160000 res=%0d cap=%0d mean_visits=%0.2f",
             slot_cycles, job.num_res(), cap_target,
             (engine_res > 0) ? real'(visits_total) / real'(engine_res) : 0.0);
    report_passes("slot_apri");
    if (slot_cycles > 160_000) fail($sformatf("slot with a-priori packets took %0d cycles", slot_cycles));
  endtask
endclass

// A-posteriori signs, seen on the engine results, per RE in layer order
logic [31:0] apri_post_bits[];
int apri_alloc_count = 0;
int apri_re_of_tag[ROB_DEPTH];
logic [MAX_LAYERS-1:0][1:0] apri_perm_of_tag[ROB_DEPTH];

`ifndef DSD_NETLIST
always @(posedge clk) begin
  if (rst_n && apri_post_bits.size() > 0) begin
    if (dut.rot_rob_alloc_valid && dut.rob_rot_alloc_ready) begin
      apri_re_of_tag[dut.rob_rot_alloc_tag.index] = apri_alloc_count;
      apri_perm_of_tag[dut.rob_rot_alloc_tag.index] = dut.rot_rob_alloc_meta.perm;
      apri_alloc_count++;
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (dut.eng_llr_valid[e] && dut.llr_eng_ready[e]) begin
        automatic result_t res = dut.eng_llr_result[e];
        automatic int re = apri_re_of_tag[res.tag.index];
        if (re < apri_post_bits.size()) begin
          for (int k = 0; k < int'(res.nt); k++) begin
            for (int q = 0; q < BITS_MAX; q++) begin
              automatic logic signed [RESULT_DELTA_W-1:0] delta = res.delta[k][q];
              // L_D = s·Δ is below 0 for bit 1
              apri_post_bits[re][8*apri_perm_of_tag[res.tag.index][k]+q] =
                  res.label[k][q] ? (delta > 0 || res.missing[k][q]) : (delta < 0 && !res.missing[k][q]);
            end
          end
        end
      end
    end
  end
end
`endif

// Extrinsic bytes and a-posteriori signs of the block on a case of dv/gen/apri_ber.py
logic [AXIS_W-1:0] apri_case_rows[CASE_RES];

class test_apri_ber;
  static task run();
    string dir;
    tb_job job;
    int fd;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("+case=DIR missing");
      return;
    end
    job = load_case(dir, 0);
    job.apri = case_desc[0][16];
    job.apri_scale = int'(case_desc[5][23:16]);
    if (!job.apri || job.llrs_per_re() != AXIS_BYTES) begin
      fail("the case is not an iterative job of 16 LLRs per RE");
      return;
    end
    $readmemh({dir, "/apri.hex"}, apri_case_rows, 0, job.num_res() - 1);
    job.apri_byte = new[job.apri_llrs()];
    for (int re = 0; re < job.num_res(); re++) begin
      for (int i = 0; i < AXIS_BYTES; i++) job.apri_byte[re*AXIS_BYTES+i] = apri_case_rows[re][8*i+:8];
    end
    if ($isunknown(apri_case_rows[job.num_res()-1])) fail({"apri.hex in ", dir, " is incomplete"});
    job.build_apri_packet();
    apri_post_bits = new[job.num_res()];
    apri_alloc_count = 0;
    backpressure(0);
    configure();
    submit(job);
    kick();
    run_until_done(4_000_000);
    collect_packets();
    collect_statuses(0);
    if (packets.size() != 1 || packets[0].llr.size() != job.apri_llrs()) begin
      fail("no whole LLR packet");
    end else begin
      fd = $fopen({dir, "/block.hex"}, "w");
      for (int re = 0; re < job.num_res(); re++) begin
        logic [AXIS_W-1:0] data;
        for (int i = 0; i < AXIS_BYTES; i++) data[8*i+:8] = packets[0].llr[re*AXIS_BYTES+i];
        $fdisplay(fd, "%032h %08h", data, apri_post_bits[re]);
      end
      $fclose(fd);
      $display("RESULT apri_ber wrote %0d REs to %s/block.hex", job.num_res(), dir);
    end
    check_jobs();
  endtask
endclass
