// Health counter tests of tb_top, against the job-level model

localparam int HEALTH_READ_WORDS = 32;
localparam int HEALTH_NODE_VISITS = 11;
localparam int HEALTH_ERASED_RES = 9;
localparam int HEALTH_JOBS_BY_CODE = 12;
localparam int HEALTH_RE_WORDS = 12;

// Expected counter ranges since the last clear or reset
longint health_low[HEALTH_READ_WORDS];
longint health_high[HEALTH_READ_WORDS];

// Jobs as the model numbers them, and whether each one's code is counted
tb_job health_jobs[$];
bit health_code_counted[$];
int health_done = 0;
longint health_last_visits = 0;

// Port handshakes that the counter timing rules refer to
longint health_cycle = 0;
longint health_ar_cycle = 0;
longint health_write_cycle = 0;
longint health_aw_cycle = 0;
longint health_w_cycle = 0;
bit health_aw_seen = 0;
bit health_w_seen = 0;
longint health_ok_writes[$];

always @(posedge clk) begin
  health_cycle++;
  if (rst_n) begin
    if (s_axil_arvalid && s_axil_arready) health_ar_cycle = health_cycle;
    if (s_axil_awvalid && s_axil_awready) begin
      health_aw_cycle = health_cycle;
      health_aw_seen  = 1;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      health_w_cycle = health_cycle;
      health_w_seen  = 1;
    end
    if (health_aw_seen && health_w_seen) begin
      health_write_cycle = (health_aw_cycle > health_w_cycle) ? health_aw_cycle : health_w_cycle;
      health_aw_seen = 0;
      health_w_seen = 0;
    end
    if (m_axi_bvalid && m_axi_bready && !m_axi_bresp[1]) health_ok_writes.push_back(health_cycle);
  end
end

function automatic longint health_limit();
  return (HEALTH_COUNT_W >= 32) ? 64'hFFFF_FFFF : (64'd1 << HEALTH_COUNT_W) - 1;
endfunction

function automatic void health_zero();
  foreach (health_low[c]) begin
    health_low[c]  = 0;
    health_high[c] = 0;
  end
  health_last_visits = 0;
endfunction

// A fresh model sequence; every job before it must have been collected
function automatic void health_new_sequence();
  dsd_model_pkg::dsd_model_reset();
  dsd_model_pkg::dsd_model_config(ill_cond, input_timeout);
  health_jobs.delete();
  health_code_counted.delete();
  health_done = 0;
endfunction

function automatic void health_push_desc(tb_job job, bit code_counted = 1);
  bit [DESC_W-1:0] desc;
  desc = '0;
  foreach (job.desc_words[w]) desc[32*w+:32] = job.desc_words[w];
  dsd_model_pkg::dsd_model_push_desc(desc);
  health_jobs.push_back(job);
  health_code_counted.push_back(code_counted);
endfunction

function automatic void health_push_chan(beat_t beat);
  dsd_model_pkg::dsd_model_push_chan(beat.data, beat.last, beat.user[CHAN_TUSER_W-1:0]);
endfunction

function automatic void health_push_rx(beat_t beat);
  dsd_model_pkg::dsd_model_push_rx(beat.data, beat.last, beat.user);
endfunction

function automatic void health_push_packets(tb_job job);
  foreach (job.chan_pkt[i]) health_push_chan(job.chan_pkt[i]);
  foreach (job.rx_pkt[i]) health_push_rx(job.rx_pkt[i]);
endfunction

// Ring and model together
function automatic void health_submit(tb_job job);
  submit(job);
  health_push_desc(job);
  health_push_packets(job);
endfunction

function automatic void health_add(int counter, longint low, longint high);
  health_low[counter] += low;
  health_high[counter] += high;
endfunction

// One counter of model job `index`, REs 0 to res_count - 1 or the whole job
function automatic void health_of(int index, int res_count, int counter, output longint low,
                                  output longint high);
  if (dsd_model_pkg::dsd_model_health(index, res_count, counter, low, high) == 0) begin
    fail($sformatf("model job %0d not complete for the counters", index));
  end
endfunction

// Adds every job that the model has completed since the last call
function automatic void health_collect();
  int done;
  done = dsd_model_pkg::dsd_model_run();
  for (; health_done < done; health_done++) begin
    tb_job job;
    job = health_jobs[health_done];
    for (int c = 0; c < HEALTH_READ_WORDS; c++) begin
      longint low;
      longint high;
      if (!health_code_counted[health_done] && c >= HEALTH_RE_WORDS) continue;
      health_of(health_done, health_code_counted[health_done] ? -1 : job.num_res(), c, low, high);
      health_add(c, low, high);
    end
  end
  if (done != health_jobs.size()) begin
    fail($sformatf("model completed %0d of %0d jobs", done, health_jobs.size()));
  end
endfunction

// Every counter over AXI4-Lite against the expected range, saturated
task automatic health_compare(string what);
  logic [31:0] value;
  string line;
  line = "";
  for (int c = 0; c < HEALTH_READ_WORDS; c++) begin
    longint low;
    longint high;
    low  = (health_low[c] > health_limit()) ? health_limit() : health_low[c];
    high = (health_high[c] > health_limit()) ? health_limit() : health_high[c];
    reg_read(REG_COUNTER_BASE + AXIL_ADDR_W'(4 * c), value);
    line = {
      line, (low == high) ? $sformatf(" %0d", value) : $sformatf(" %0d(%0d-%0d)", value, low, high)
    };
    if (longint'(value) < low || longint'(value) > high) begin
      fail($sformatf(
           "%s: counter 0x%03h reads %0d, model gives %0d to %0d",
           what,
           REG_COUNTER_BASE + AXIL_ADDR_W'(4 * c),
           value,
           low,
           high
           ));
    end
  end
  $display("RESULT counters %s:%s", what, line);
endtask

// Waits for the ring to empty while reading NODE_VISITS, which must never
// step back between two clears.
task automatic health_run(longint limit = 400_000);
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] head;
  longint start;
  start = cycle;
  while (cycle - start < limit) begin
    reg_read(REG_COUNTER_BASE + AXIL_ADDR_W'(4 * HEALTH_NODE_VISITS), value);
    if (longint'(value) < health_last_visits || longint'(value) > health_limit()) begin
      fail($sformatf("NODE_VISITS reads %0d after %0d", value, health_last_visits));
    end
    health_last_visits = longint'(value);
    reg_read(REG_IRQ_STATUS, status);
    if (status != 0) begin
      irq_seen |= int'(status);
      reg_write(REG_IRQ_STATUS, status);
    end
    reg_read(REG_RING_HEAD, head);
    head_seen = int'(head[15:0]);
    if (int'(head[15:0]) == tail) return;
  end
  fail($sformatf("RING_HEAD stuck at %0d, tail %0d", head_seen, tail));
endtask

task automatic health_clear();
  reg_write(REG_COUNTER_CTRL, 32'h1);
  health_zero();
endtask

// CLEAR and a read of NODE_VISITS, the read's address accepted `delay` cycles
// after the write. A read in the write's own cycle returns the old value, and
// one in any later cycle returns 0.
task automatic health_clear_race(int delay);
  logic [31:0] old_value;
  logic [31:0] value;
  logic [AXIL_ADDR_W-1:0] addr;
  int data_delay;
  longint expected;
  addr = REG_COUNTER_BASE + AXIL_ADDR_W'(4 * HEALTH_NODE_VISITS);
  reg_read(addr, old_value);
  if (old_value == 0) fail("nothing counted before the clear");
  data_delay = u_axil.data_delay;
  u_axil.data_delay = 0;
  fork
    reg_write(REG_COUNTER_CTRL, 32'h1);
    begin
      repeat (delay) @(posedge clk);
      u_axil.read(addr, value);
    end
  join
  u_axil.data_delay = data_delay;
  expected = (health_ar_cycle > health_write_cycle) ? 0 : longint'(old_value);
  $display("clear race: read %0d cycles after the clear reads %0d, before it %0d",
           health_ar_cycle - health_write_cycle, value, old_value);
  if (health_ar_cycle - health_write_cycle != delay) begin
    fail($sformatf(
         "read accepted %0d cycles after the clear, not %0d",
         health_ar_cycle - health_write_cycle,
         delay
         ));
  end
  if (longint'(value) != expected) begin
    fail($sformatf(
         "NODE_VISITS read %0d cycles after CLEAR gives %0d, expected %0d",
         health_ar_cycle - health_write_cycle,
         value,
         expected
         ));
  end
  health_zero();
endtask

// JOBS_BY_CODE[OK] read back to back while jobs complete. A job counts from
// the read whose address is accepted two cycles after its OKAY status
// response, and a read accepted before that response cannot include it.
task automatic health_read_timing();
  logic [31:0] base;
  logic [31:0] value;
  logic [AXIL_ADDR_W-1:0] addr;
  int first;
  int reads;
  longint start;
  addr = REG_COUNTER_BASE + AXIL_ADDR_W'(4 * (HEALTH_JOBS_BY_CODE + STATUS_OK));
  reg_read(addr, base);
  first = health_ok_writes.size();
  for (int j = 0; j < 4; j++) health_submit(plain_job(2, 0, 1, 1, 25.0));
  kick();
  reads = 0;
  start = cycle;
  while (cycle - start < 100_000) begin
    int low;
    int high;
    reg_read(addr, value);
    reads++;
    low  = 0;
    high = 0;
    for (int w = first; w < health_ok_writes.size(); w++) begin
      if (health_ok_writes[w] <= health_ar_cycle - 2) low++;
      if (health_ok_writes[w] <= health_ar_cycle - 1) high++;
    end
    if (value < base + low || value > base + high) begin
      fail($sformatf(
           "JOBS_BY_CODE[OK] reads %0d, %0d to %0d status responses before it",
           value - base,
           low,
           high
           ));
    end
    if (low == 4) break;
  end
  $display("read timing: %0d reads while 4 jobs completed", reads);
  if (health_ok_writes.size() - first != 4) fail("status writes of the timing jobs missing");
  health_run();
endtask

// CLEAR written back to back until a job's OKAY status response. The job
// counts in JOBS_BY_CODE only when the last clear took effect before the
// cycle of that response.
task automatic health_clear_at_completion(int trials);
  logic [31:0] value;
  logic [AXIL_ADDR_W-1:0] addr;
  string offsets;
  addr = REG_COUNTER_BASE + AXIL_ADDR_W'(4 * (HEALTH_JOBS_BY_CODE + STATUS_OK));
  offsets = "";
  for (int trial = 0; trial < trials; trial++) begin
    int responses;
    longint response;
    longint cleared;
    longint start;
    responses = health_ok_writes.size();
    submit(plain_job(2, 0, 1, 1, 25.0));
    kick();
    start = cycle;
    while (health_ok_writes.size() == responses && cycle - start < 100_000) begin
      reg_write(REG_COUNTER_CTRL, 32'h1);
      wait_cycles(trial % 3);
    end
    if (health_ok_writes.size() == responses) begin
      fail("no status response while clearing");
      return;
    end
    response = health_ok_writes[responses];
    cleared  = health_write_cycle;
    run_until_done();
    reg_read(addr, value);
    offsets = {offsets, $sformatf(" %0d", cleared - response)};
    if (value != ((cleared >= response) ? 0 : 1)) begin
      fail($sformatf(
           "JOBS_BY_CODE[OK] reads %0d, last clear %0d cycles after the status response",
           value,
           cleared - response
           ));
    end
  end
  $display("clear at completion: clear minus response cycles:%s", offsets);
  check_jobs();
  health_clear();
endtask

// A status write answered EXOKAY completes its job like OKAY. The scoreboard
// takes only OKAY records, so this one is checked here.
task automatic health_exokay();
  tb_job job;
  job = plain_job(2, 1, 1, 1, 25.0);
  job.expect_status = 0;
  u_mem.write_error[u_mem.writes_started] = 2'b01;
  health_submit(job);
  kick();
  health_run();
  u_mem.write_error.delete();
  check_jobs();
  if (status_consumed >= u_mem.write_log.size()) begin
    fail("no status write answered EXOKAY");
    return;
  end
  if (u_mem.write_log[status_consumed].resp != 2'b01 ||
      u_mem.write_log[status_consumed].addr !=
      RING_BASE + AXI_ADDR_W'(64 * job.ring_index + STATUS_OFFSET) ||
      u_mem.write_log[status_consumed].data[3:0] != STATUS_OK) begin
    fail("EXOKAY status record differs");
  end
  status_consumed++;
endtask

// Jobs for every counter and most completion codes
task automatic health_directed_jobs();
  tb_job job;
  real   col_amp[MAX_LAYERS];

  for (int j = 0; j < 3; j++) begin
    job = new_job();
    random_shape(job, 2);
    job.t1 = rng.range(job.nt, 40);
    foreach (job.b[l]) job.b[l] = rng.range(1, 8);
    job.lmax = rng.range(64, 20 * 64);
    job.llr_scale = rng.range(8, 64);
    fill(job, 8.0 + 20.0 * rng.uniform());
    job.build_packets();
    health_submit(job);
  end

  // stage-1 cap on the first descent, and a full stage-2 budget
  job = plain_job(4, 1, 2, 1, 8.0);
  job.t1 = 4;
  health_submit(job);
  job = plain_job(3, 0, 1, 1, 6.0);
  foreach (job.b[l]) job.b[l] = 8;
  job.lmax = 16'hFFFF;
  health_submit(job);

  // pruning and LLR saturation
  job = plain_job(4, 2, 2, 1, 15.0);
  job.lmax = 2;
  foreach (job.b[l]) job.b[l] = 8;
  health_submit(job);
  job = plain_job(2, 1, 2, 1, 25.0);
  job.llr_scale = 255;
  job.lmax = 64 * 64;
  health_submit(job);

  // zero column, then a tiny column beside a huge one
  job = new_job();
  job.prb_count = 2;
  foreach (col_amp[l]) col_amp[l] = 1024.0;
  col_amp[2] = 0.0;
  job.generate_random(rng, 20.0, col_amp, 0.0);
  mark_weak_columns(job);
  job.build_packets();
  health_submit(job);
  job = new_job();
  foreach (job.mod[l]) job.mod[l] = 2;
  job.prb_count = 2;
  col_amp = '{6000.0, 2.0, 500.0, 500.0};
  job.generate_random(rng, 20.0, col_amp, 0.0);
  mark_weak_columns(job);
  job.build_packets();
  health_submit(job);

  // the ring holds 15 jobs
  kick();
  health_run();

  // sigma^2 = 0 and saturated PRBs
  job = new_job();
  job.nt = 2;
  job.ns = 2;
  job.prb_count = 4;
  fill(job, 25.0);
  job.sigma2[1] = 0;
  job.sat[2] = 1;
  job.sigma2[3] = 0;
  job.sat[3] = 1;
  for (int p = 1; p < 4; p++) begin
    for (int s = 0; s < RES_PER_PRB; s++) job.erase_missing[p*RES_PER_PRB+s] = 1;
  end
  job.build_packets();
  health_submit(job);

  // A channel packet that ends right after a σ² = 0 header: that PRB's first
  // group is a filler and its header is not counted; the saturated PRB before
  // it is
  job = plain_job(2, 1, 3, 1, 25.0);
  job.sigma2[2] = 0;
  job.sat[1] = 1;
  job.build_chan_packet();
  while (job.chan_pkt.size() > 2 * CHAN_BEATS_NR4 + 1) void'(job.chan_pkt.pop_back());
  job.chan_pkt[2*CHAN_BEATS_NR4].last = 1;
  for (int s = RES_PER_PRB; s < 2 * RES_PER_PRB; s++) job.erase_missing[s] = 1;
  job.mark_missing_from(2 * RES_PER_PRB);
  job.exp_code = STATUS_LENGTH_ERROR;
  health_submit(job);

  // A y packet that ends in PRB 0: PRB 1 has its channel but no samples
  job = plain_job(2, 1, 2, 1, 25.0);
  job.sigma2[1] = 0;
  job.build_chan_packet();
  while (job.rx_pkt.size() > 10) void'(job.rx_pkt.pop_back());
  job.rx_pkt[9].last = 1;
  job.mark_missing_from(10);
  job.exp_code = STATUS_LENGTH_ERROR;
  health_submit(job);

  // FIELD_ERROR, LENGTH_ERROR and FRAMING_ERROR
  job = plain_job(2, 1, 1, 1, 25.0);
  job.llr_scale = 0;
  health_submit(job);
  job = plain_job(2, 1, 2, 1, 25.0);
  while (job.rx_pkt.size() > 15) void'(job.rx_pkt.pop_back());
  job.rx_pkt[14].last = 1;
  job.mark_missing_from(15);
  job.exp_code = STATUS_LENGTH_ERROR;
  health_submit(job);
  job = plain_job(2, 1, 2, 1, 25.0);
  job.sigma2[0] = 0;
  job.build_chan_packet();
  job.rx_pkt.delete();
  job.mark_missing_from(0);
  job.exp_code = STATUS_FRAMING_ERROR;
  health_submit(job);
  health_submit(plain_job(3, 1, 2, 1, 25.0));
endtask

// A stall past INPUT_TIMEOUT; the model cuts the job where the beats stop
task automatic health_timeout_jobs();
  tb_job job;
  job = plain_job(4, 1, 4, 1, 25.0);
  job.rx_pkt[2*RES_PER_PRB].delay = 850;
  job.chan_pkt[2*CHAN_BEATS_NR4].delay = 850;
  job.mark_missing_from(2 * RES_PER_PRB);
  job.exp_code = STATUS_INPUT_TIMEOUT;
  submit(job);
  health_push_desc(job);
  for (int i = 0; i < 2 * CHAN_BEATS_NR4; i++) health_push_chan(job.chan_pkt[i]);
  for (int i = 0; i < 2 * RES_PER_PRB; i++) health_push_rx(job.rx_pkt[i]);
  dsd_model_pkg::dsd_model_input_timeout(health_jobs.size() - 1);
  for (int i = 2 * CHAN_BEATS_NR4; i < job.chan_pkt.size(); i++) health_push_chan(job.chan_pkt[i]);
  for (int i = 2 * RES_PER_PRB; i < job.rx_pkt.size(); i++) health_push_rx(job.rx_pkt[i]);
  health_submit(plain_job(2, 1, 2, 1, 25.0));
endtask

// DECERR on a descriptor fetch, then SLVERR on a status write
task automatic health_bus_errors();
  tb_job job_a;
  tb_job job_b;
  tb_job job_d;
  bit seen;
  bit reached;
  tb_job job_c;
  job_a = plain_job(2, 1, 2, 1, 25.0);
  job_b = plain_job(2, 1, 2, 1, 25.0);
  job_c = plain_job(2, 1, 1, 1, 25.0);
  health_submit(job_a);
  health_submit(job_b);
  health_submit(job_c);

  // C's fetch fails too, but it is either discarded in flight or never
  // issued before the ring halts, so one bus error is counted
  u_mem.read_error[u_mem.reads_started+1] = 2'b11;
  u_mem.read_error[u_mem.reads_started+2] = 2'b10;
  u_mem.read_error_beat = 2;
  kick();
  wait_irq(IRQ_BUS_ERROR, 200_000, seen);
  if (!seen) fail("no BUS_ERROR interrupt after a failed fetch");
  wait_head(job_b.ring_index, 100_000, reached);
  if (!reached) fail("job before the failed fetch did not complete");
  health_add(HEALTH_JOBS_BY_CODE + STATUS_BUS_ERROR, 1, 1);
  u_mem.read_error.delete();
  reg_write(REG_CTRL, 32'h1);
  health_run();

  job_d = plain_job(3, 2, 2, 1, 25.0);
  job_d.packet_count = 2;
  job_d.expect_failed_writes = 1;
  u_mem.write_error[u_mem.writes_started] = 2'b10;
  submit(job_d);
  health_push_desc(job_d, 0);
  health_push_packets(job_d);
  kick();
  wait_irq(IRQ_BUS_ERROR, 200_000, seen);
  if (!seen) fail("no BUS_ERROR interrupt after a failed status write");
  health_add(HEALTH_JOBS_BY_CODE + STATUS_BUS_ERROR, 1, 1);
  wait_cycles(100);
  // until CTRL.ENABLE = 1 the block drops every beat, so the packets go after it
  reg_write(REG_CTRL, 32'h1);
  foreach (job_d.chan_pkt[i]) u_chan.push(job_d.chan_pkt[i]);
  foreach (job_d.rx_pkt[i]) u_rx.push(job_d.rx_pkt[i]);
  health_push_desc(job_d);
  health_push_packets(job_d);
  health_run();
endtask

// Abort with REs in flight. An aborted job's REs are bounded by what its
// packet shows: the exact prefix before the first abort erasure surely went
// through the engines, and no RE beyond the job did.
task automatic health_abort();
  tb_job job_a;
  tb_job job_b;
  int first;
  int packet;
  health_collect();
  health_new_sequence();
  first = jobs.size();
  job_a = plain_job(4, 1, 8, 2, 20.0);
  job_a.check_mode = CHECK_ABORT;
  job_a.exp_code = STATUS_ABORTED;
  job_b = plain_job(4, 1, 2, 1, 20.0);
  job_b.check_mode = CHECK_ABORT;
  job_b.exp_code = STATUS_ABORTED;
  health_submit(job_a);
  health_submit(job_b);
  kick();
  wait_beats(u_sink.received + 10, 100_000);
  abort_and_wait();
  if (dsd_model_pkg::dsd_model_run() != 2) fail("model did not complete the aborted jobs");

  collect_packets();
  collect_statuses(first);
  packet = 0;
  for (int j = 0; j < 2; j++) begin
    tb_job job;
    int exact;
    int erased;
    job = jobs[first+j];
    exact = 0;
    erased = 0;
    if (job.got_output_res > 0 && packet < packets.size()) begin
      int count;
      count = job.llrs_per_re();
      exact = packets[packet].llr.size() / count;
      for (int re = 0; re < packets[packet].llr.size() / count; re++) begin
        bit re_erased;
        re_erased = packets[packet].erased[re*count];
        if (re_erased) erased++;
        if (re_erased && !job.erase_missing[re] && !(job.model_valid && job.model_erase[re]) &&
            exact > re) begin
          exact = re;
        end
      end
      packet++;
    end
    for (int c = 0; c < HEALTH_RE_WORDS; c++) begin
      longint low;
      longint high;
      longint unused;
      health_of(j, exact, c, low, unused);
      health_of(j, job.num_res(), c, unused, high);
      if (c == HEALTH_ERASED_RES) begin
        low  = erased;
        high = erased;
      end
      health_add(c, low, high);
    end
    if (job.got_status) health_add(HEALTH_JOBS_BY_CODE + job.got_code, 1, 1);
    $display("aborted job %0d: %0d REs sent, %0d exact, %0d erased", job.seq, job.got_output_res,
             exact, erased);
  end

  // Packets that never started wait at the sources and are dropped as stale.
  // B's start beat may already be held in the block, and it then counts as
  // stale there with the rest of B's packet, so the model gets it first.
  health_new_sequence();
  if (u_chan.queue.size() + 1 == job_b.chan_pkt.size()) health_push_chan(job_b.chan_pkt[0]);
  if (u_rx.queue.size() + 1 == job_b.rx_pkt.size()) health_push_rx(job_b.rx_pkt[0]);
  foreach (u_chan.queue[i]) health_push_chan(u_chan.queue[i]);
  foreach (u_rx.queue[i]) health_push_rx(u_rx.queue[i]);
  health_submit(plain_job(4, 1, 2, 1, 25.0));
  reg_write(REG_CTRL, 32'h1);
  kick();
  health_run();
endtask

// COUNTER_CTRL.CLEAR while job X runs, then job Y. REs of X that left the
// block before the write began were counted before the clear. REs of X whose
// every input beat arrived after the write's response are counted after it,
// and the second half of X's samples is held back until then.
task automatic health_clear_mid_traffic();
  tb_job job_x;
  tb_job job_y;
  int index_x;
  int sink_start;
  int rx_start;
  int chan_start;
  int released;
  int cut;
  int rx_after;
  int chan_after;
  int writes_before;
  health_collect();
  health_new_sequence();
  job_x = plain_job(4, 2, 6, 2, 20.0);
  sink_start = u_sink.received;
  rx_start = u_rx.accepted;
  chan_start = u_chan.accepted;
  u_rx.limit = rx_start + job_x.num_res() / 2;
  health_submit(job_x);
  index_x = health_jobs.size() - 1;
  kick();
  wait_beats(sink_start + 12, 200_000);

  released = ((u_sink.received - sink_start) * AXIS_LLRS) / job_x.llrs_per_re();
  writes_before = status_write_cycles.size();
  reg_write(REG_COUNTER_CTRL, 32'h1);
  rx_after = u_rx.accepted - rx_start;
  chan_after = u_chan.accepted - chan_start;
  cut = rx_after;
  if (RES_PER_PRB * ((chan_after + CHAN_BEATS_NR4 - 1) / CHAN_BEATS_NR4) > cut) begin
    cut = RES_PER_PRB * ((chan_after + CHAN_BEATS_NR4 - 1) / CHAN_BEATS_NR4);
  end
  if (cut > job_x.num_res()) cut = job_x.num_res();
  u_rx.limit = -1;
  if (status_write_cycles.size() != writes_before) fail("job X completed before the clear");
  $display("clear in traffic: %0d REs out before, %0d REs in after of %0d", released,
           job_x.num_res() - cut, job_x.num_res());
  if (released == 0 || cut == job_x.num_res()) fail("the clear did not fall inside job X");

  job_y = plain_job(2, 1, 2, 1, 25.0);
  health_submit(job_y);
  kick();
  health_last_visits = 0;
  health_run();
  if (dsd_model_pkg::dsd_model_run() != 2) fail("model did not complete jobs X and Y");

  health_zero();
  for (int c = 0; c < HEALTH_READ_WORDS; c++) begin
    longint whole_low;
    longint whole_high;
    longint before_low;
    longint before_high;
    longint cut_low;
    longint cut_high;
    longint low;
    health_of(index_x, -1, c, whole_low, whole_high);
    health_of(index_x, released, c, before_low, before_high);
    health_of(index_x, cut, c, cut_low, cut_high);
    low = whole_low - cut_high;
    health_add(c, (low < 0) ? 0 : low, whole_high - before_low);
  end
  health_done = 1;
  health_collect();
endtask

// Reset in mid-traffic, then a counter read in the first cycle after it
task automatic health_reset_read();
  logic [31:0] value;
  submit(plain_job(4, 1, 8, 1, 25.0));
  kick();
  wait_beats(u_sink.received + 5, 100_000);
  rst_n <= 0;
  wait_cycles(7);
  foreach (jobs[j]) jobs[j].checked = 1;
  u_sink.beats.delete();
  sink_consumed = 0;
  open_packet   = null;
  u_mem.write_log.delete();
  status_consumed = 0;
  tail = 0;
  @(negedge clk);
  rst_n <= 1;
  #1;
  u_axil.read(REG_COUNTER_BASE + AXIL_ADDR_W'(4 * HEALTH_NODE_VISITS), value);
  if (value != 0) fail($sformatf("NODE_VISITS reads %0d in the first cycle after reset", value));
  health_zero();
  health_new_sequence();
  health_compare("after reset");
endtask

class test_counters;
  static task run();
    tb_job job;
    backpressure(10);
    health_zero();
    health_new_sequence();
    health_compare("after reset");
    configure();

    health_directed_jobs();
    kick();
    health_run();
    check_jobs();
    health_collect();
    health_compare("directed jobs");

    input_timeout = 500;
    configure();
    health_new_sequence();
    health_timeout_jobs();
    kick();
    health_run();
    check_jobs();
    health_collect();
    health_compare("input time-out");
    input_timeout = 32'h01_0000;
    configure();

    health_new_sequence();
    health_bus_errors();
    check_jobs();
    health_collect();
    health_compare("bus errors");

    health_abort();
    check_jobs();
    health_collect();
    health_compare("abort");

    health_clear_race(0);
    health_compare("clear while idle");
    health_new_sequence();
    health_submit(plain_job(4, 3, 1, 1, 30.0));
    kick();
    health_run();
    check_jobs();
    health_collect();
    health_compare("one job after a clear");
    health_clear_race(1);
    health_compare("second clear while idle");

    health_new_sequence();
    health_read_timing();
    check_jobs();
    health_collect();
    health_compare("read timing");
    health_exokay();
    health_collect();
    health_compare("EXOKAY");
    health_clear_at_completion(12);
    health_compare("clear at job completion");

    health_clear_mid_traffic();
    check_jobs();
    health_compare("clear in traffic");

    health_reset_read();
    configure();
    job = plain_job(2, 1, 1, 1, 25.0);
    health_submit(job);
    kick();
    health_run();
    check_jobs();
    health_collect();
    health_compare("one job after reset");
    expect_irq(
        (1 << IRQ_JOB_DONE) | (1 << IRQ_JOB_ERROR) | (1 << IRQ_BUS_ERROR) | (1 << IRQ_ABORT_DONE), 0);
  endtask
endclass

// With a small HEALTH_COUNT_W every busy counter must stop at its maximum
class test_counters_sat;
  static task run();
    logic [31:0] previous[HEALTH_READ_WORDS];
    logic [31:0] value;
    bit saturated;
    if (HEALTH_COUNT_W > 12) begin
      fail($sformatf("counters_sat needs a small HEALTH_COUNT_W, the block has %0d", HEALTH_COUNT_W));
      return;
    end
    backpressure(10);
    health_zero();
    health_new_sequence();
    configure();
    for (int round = 0; round < 3; round++) begin
      for (int j = 0; j < 3; j++) begin
        tb_job job;
        job = plain_job(4, 2, 2, 1, 12.0);
        job.llr_scale = 255;
        job.lmax = 8;
        job.sigma2[1] = 0;
        for (int s = 0; s < RES_PER_PRB; s++) job.erase_missing[RES_PER_PRB+s] = 1;
        job.build_chan_packet();
        health_submit(job);
      end
      kick();
      health_run();
      check_jobs();
      health_collect();
      health_compare($sformatf("round %0d", round));
      for (int c = 0; c < HEALTH_READ_WORDS; c++) begin
        reg_read(REG_COUNTER_BASE + AXIL_ADDR_W'(4 * c), value);
        if (round > 0 && value < previous[c]) begin
          fail($sformatf("counter %0d stepped back from %0d to %0d", c, previous[c], value));
        end
        previous[c] = value;
      end
    end
    saturated = 0;
    foreach (previous[c]) if (longint'(previous[c]) == health_limit()) saturated = 1;
    if (!saturated) fail("no counter reached its maximum");

    health_clear();
    health_compare("clear after saturation");
    health_new_sequence();
    health_submit(plain_job(2, 1, 1, 1, 25.0));
    kick();
    health_run();
    check_jobs();
    health_collect();
    health_compare("one job after the clear");
  endtask
endclass
