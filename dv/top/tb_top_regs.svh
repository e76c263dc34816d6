// Register requests that meet, and the ring moved to another place, seen at the ports

typedef struct {
  longint cycle;
  logic [AXIL_ADDR_W-1:0] addr;
  logic [AXIL_DATA_W-1:0] data;
} meet_access_t;

typedef struct {
  longint cycle;
  logic [AXI_ADDR_W-1:0] addr;
} meet_fetch_t;

// Port trace, all in one clock count. A write is complete at the edge that
// takes the later of its address and data, a read at its R handshake.
longint meet_cycle = 0;
bit meet_aw_taken = 0;
bit meet_w_taken = 0;
logic [AXIL_ADDR_W-1:0] meet_aw_addr;
logic [AXIL_DATA_W-1:0] meet_w_data;
meet_access_t meet_writes[$];
meet_access_t meet_reads[$];
longint meet_ar_cycles[$];
longint meet_irq_rises[$];
longint meet_b_cycles[$];
meet_fetch_t meet_fetch_requests[$];
meet_fetch_t meet_fetch_taken[$];
int meet_reads_out = 0;
int meet_writes_out = 0;
int meet_reads_out_at_write[$];
bit meet_irq_last = 0;
bit meet_arvalid_last = 0;
bit meet_arready_last = 0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    meet_aw_taken = 0;
    meet_w_taken = 0;
    meet_reads_out = 0;
    meet_writes_out = 0;
    meet_irq_last = 0;
    meet_arvalid_last = 0;
  end else begin
    meet_cycle++;

    // AXI4-Lite
    if (s_axil_awvalid && s_axil_awready) begin
      meet_aw_taken = 1;
      meet_aw_addr  = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      meet_w_taken = 1;
      meet_w_data  = s_axil_wdata;
    end
    if (meet_aw_taken && meet_w_taken) begin
      meet_writes.push_back('{meet_cycle, meet_aw_addr, meet_w_data});
      meet_reads_out_at_write.push_back(meet_reads_out);
      meet_aw_taken = 0;
      meet_w_taken  = 0;
    end
    if (s_axil_arvalid && s_axil_arready) meet_ar_cycles.push_back(meet_cycle);
    if (s_axil_rvalid && s_axil_rready)
      meet_reads.push_back('{meet_cycle, s_axil_araddr, s_axil_rdata});

    // interrupt line
    if (irq && !meet_irq_last) meet_irq_rises.push_back(meet_cycle);
    meet_irq_last = irq;

    // AXI4 master: requests as first offered, and as taken
    if (m_axi_arvalid && !(meet_arvalid_last && !meet_arready_last)) begin
      meet_fetch_requests.push_back('{meet_cycle, m_axi_araddr});
    end
    meet_arvalid_last = m_axi_arvalid;
    meet_arready_last = m_axi_arready;
    if (m_axi_arvalid && m_axi_arready) begin
      meet_fetch_taken.push_back('{meet_cycle, m_axi_araddr});
      meet_reads_out++;
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) meet_reads_out--;
    if (m_axi_awvalid && m_axi_awready) meet_writes_out++;
    if (m_axi_bvalid && m_axi_bready) begin
      meet_b_cycles.push_back(meet_cycle);
      meet_writes_out--;
    end
  end
end

function automatic void meet_clear_trace();
  meet_writes.delete();
  meet_reads.delete();
  meet_ar_cycles.delete();
  meet_irq_rises.delete();
  meet_b_cycles.delete();
  meet_fetch_requests.delete();
  meet_fetch_taken.delete();
  meet_reads_out_at_write.delete();
endfunction

// Last completed write to one register, or -1
function automatic longint meet_write_cycle(logic [AXIL_ADDR_W-1:0] addr);
  for (int i = meet_writes.size() - 1; i >= 0; i--) begin
    if (meet_writes[i].addr == addr) return meet_writes[i].cycle;
  end
  return -1;
endfunction

// An event's edge, from the first rise of irq that follows it. Each case
// enables only the interrupt of its own event, and irq is IRQ_STATUS &
// IRQ_ENABLE without a register, so the bit was set one edge earlier.
function automatic longint meet_event_cycle();
  if (meet_irq_rises.size() == 0) return -1;
  return meet_irq_rises[0] - 1;
endfunction

// A small clean job for the scoreboard of the fuzz test
function automatic fuzz_run meet_job(int nt = 2);
  fuzz_run run;
  tb_job   job;
  run = new();
  job = new_job();
  run.job = job;
  job.nt = nt;
  job.ns = nt;
  foreach (job.mod[l]) job.mod[l] = 1;
  job.prb_first = rng.range(0, 272);
  fill(job, 25.0);
  job.build_packets();
  run.chan_clean = job.chan_pkt;
  run.rx_clean   = job.rx_pkt;
  fuzz_steps::fuzz_mark(run);
  run.tb_reject = 0;
  return run;
endfunction

task automatic meet_start();
  backpressure(0);
  dsd_model_pkg::dsd_model_reset();
  dsd_model_pkg::dsd_model_config(ill_cond, input_timeout);
  fuzz_feed = 1;
  configure();
endtask

// Wait until the ring is idle, then check every finished job
task automatic meet_idle(string what, longint limit = 100_000);
  logic [31:0] head;
  logic [31:0] status;
  longint start;
  start = cycle;
  forever begin
    reg_read(REG_RING_HEAD, head);
    reg_read(REG_STATUS, status);
    if (int'(head[15:0]) == tail && status[2:0] == 0) break;
    if (cycle - start > limit) begin
      fail($sformatf(
           "%s: ring not idle, head %0d tail %0d STATUS %h", what, head[15:0], tail, status));
      break;
    end
    wait_cycles(10);
  end
  fuzz_steps::fuzz_progress(0);
endtask

// A clean job takes the packets that an abort left with the sources as
// stale, so that no later hold stops a source inside one of them
task automatic meet_flush_stale(string what);
  fuzz_steps::fuzz_submit(meet_job(), 0);
  kick();
  meet_idle(what);
  if (u_chan.pending() != 0 || u_rx.pending() != 0) fail({what, ": packets left at the sources"});
endtask

task automatic meet_irq_reset(logic [31:0] enable);
  reg_write(REG_IRQ_ENABLE, enable);
  reg_write(REG_IRQ_STATUS, 32'hF);
endtask

// Hold every B response until a status write has its address and data in
task automatic meet_hold_status_write(string what);
  longint start;
  start = cycle;
  while (meet_writes_out == 0 && cycle - start < 50_000) @(posedge clk);
  if (meet_writes_out == 0) begin
    logic [31:0] st;
    logic [31:0] ctrl;
    logic [31:0] head;
    reg_read(REG_STATUS, st);
    reg_read(REG_CTRL, ctrl);
    reg_read(REG_RING_HEAD, head);
    fail($sformatf(
         "%s: no status write to hold (STATUS %h, CTRL %h, RING_HEAD %0d, tail %0d)",
         what,
         st,
         ctrl,
         head[15:0],
         tail
         ));
  end
  wait_cycles(5);
endtask

// Release the held R or B channel and write a register offset cycles
// apart, the write first for a negative offset
localparam int MEET_R = 0;
localparam int MEET_B = 1;

task automatic meet_release_and_write(int channel, int offset, logic [AXIL_ADDR_W-1:0] addr,
                                      logic [31:0] data);
  fork
    begin
      if (offset < 0) wait_cycles(-offset);
      if (channel == MEET_R) u_mem.r_stall = 0;
      else u_mem.b_stall = 0;
    end
    begin
      if (offset > 0) wait_cycles(offset);
      reg_write(addr, data);
    end
  join
endtask

// CTRL.ENABLE = 1 written around the bus error that clears it
task automatic meet_enable_bus_error(int offset, ref int hits);
  fuzz_run run;
  logic [31:0] ctrl;
  longint start;
  longint write_cycle;
  longint clear_cycle;
  bit expect_zero;
  meet_irq_reset(32'h1 << IRQ_BUS_ERROR);
  u_mem.r_stall = 100;
  u_mem.read_error[u_mem.reads_started] = 2'b10;
  u_mem.read_error_beat = 0;
  run = meet_job();
  fuzz_steps::fuzz_submit(run, 0);
  meet_clear_trace();
  kick();
  start = cycle;
  while (meet_reads_out == 0 && cycle - start < 10_000) @(posedge clk);
  wait_cycles(3);
  meet_release_and_write(MEET_R, offset, REG_CTRL, 32'h1);
  wait_cycles(30);
  reg_read(REG_CTRL, ctrl);
  write_cycle = meet_write_cycle(REG_CTRL);
  clear_cycle = meet_event_cycle();
  if (clear_cycle < 0) begin
    fail("ENABLE meeting a bus error: no BUS_ERROR interrupt");
  end else begin
    expect_zero = (write_cycle <= clear_cycle);
    if (write_cycle == clear_cycle) hits++;
    if (ctrl[0] != !expect_zero) begin
      fail($sformatf(
           "ENABLE written at %0d, bus error clears it at %0d: ENABLE reads %0d",
           write_cycle,
           clear_cycle,
           ctrl[0]
           ));
    end
  end
  u_mem.read_error.delete();
  meet_irq_reset(32'h0);
  reg_write(REG_CTRL, 32'h1);
  meet_idle("ENABLE meeting a bus error");
endtask

// CTRL.ENABLE = 1 written around the end of an abort, which clears it
task automatic meet_enable_abort_end(int offset, ref int hits);
  fuzz_run run;
  logic [31:0] ctrl;
  longint write_cycle;
  longint clear_cycle;
  meet_irq_reset(32'h1 << IRQ_ABORT_DONE);
  u_chan.hold = 1;
  u_rx.hold = 1;
  run = meet_job();
  fuzz_steps::fuzz_submit(run, 0);
  kick();
  wait_cycles(200);
  u_mem.b_stall = 100;
  meet_clear_trace();
  reg_write(REG_CTRL, 32'h3);
  meet_hold_status_write("ENABLE meeting the end of an abort");
  meet_release_and_write(MEET_B, offset, REG_CTRL, 32'h1);
  wait_cycles(30);
  reg_read(REG_CTRL, ctrl);
  write_cycle = meet_write_cycle(REG_CTRL);
  clear_cycle = meet_event_cycle();
  if (clear_cycle < 0) begin
    fail("ENABLE meeting the end of an abort: no ABORT_DONE interrupt");
  end else begin
    if (write_cycle == clear_cycle) hits++;
    if (ctrl[0] != (write_cycle > clear_cycle) || ctrl[1]) begin
      fail($sformatf(
           "ENABLE written at %0d, abort ends at %0d: CTRL reads %h", write_cycle, clear_cycle, ctrl
           ));
    end
  end
  // The model hears of the end only after the ENABLE write of the meeting. No
  // job is left in the ring and the sources are held, so no input comes between.
  fuzz_steps::fuzz_abort_end();
  u_chan.hold = 0;
  u_rx.hold   = 0;
  meet_irq_reset(32'h0);
  reg_write(REG_CTRL, 32'h1);
  meet_idle("ENABLE meeting the end of an abort");
  meet_flush_stale("ENABLE meeting the end of an abort");
endtask

// CTRL.ABORT written around the acknowledge of the last job's status write
task automatic meet_abort_last_status(int offset, ref int hits);
  fuzz_run run;
  logic [31:0] ctrl;
  logic [31:0] status;
  longint write_cycle;
  longint b_cycle;
  longint done_cycle;
  bit abort_ran;
  meet_irq_reset(32'h1 << IRQ_JOB_DONE);
  u_mem.b_stall = 100;
  run = meet_job();
  fuzz_steps::fuzz_submit(run, 0);
  meet_clear_trace();
  kick();
  meet_hold_status_write("ABORT meeting the last status write");
  meet_release_and_write(MEET_B, offset, REG_CTRL, 32'h3);
  wait_cycles(100);
  reg_read(REG_IRQ_STATUS, status);
  reg_read(REG_CTRL, ctrl);
  write_cycle = meet_write_cycle(REG_CTRL);
  b_cycle = (meet_b_cycles.size() > 0) ? meet_b_cycles[0] : -1;
  done_cycle = meet_event_cycle();
  abort_ran = status[IRQ_ABORT_DONE];
  if ($test$plusargs("meet_trace")) begin
    $display("meet: ABORT written at %0d, status B at %0d, JOB_DONE at %0d: abort ran %0d, CTRL %h",
             write_cycle, b_cycle, done_cycle, abort_ran, ctrl);
  end
  if (b_cycle < 0 || done_cycle < b_cycle) begin
    fail($sformatf(
         "ABORT meeting the last status write: B at %0d, JOB_DONE at %0d", b_cycle, done_cycle));
  end else begin
    if (write_cycle == b_cycle) hits++;
    // the job leaves the table with JOB_DONE; until then the abort runs
    if (write_cycle <= b_cycle && !(abort_ran && ctrl[1:0] == 2'b00)) begin
      fail($sformatf(
           "ABORT at %0d, status acknowledged at %0d: no abort (CTRL %h, IRQ %h)",
           write_cycle,
           b_cycle,
           ctrl,
           status
           ));
    end
    if (write_cycle > done_cycle && !(!abort_ran && ctrl[1:0] == 2'b01)) begin
      fail($sformatf(
           "ABORT at %0d with the table empty since %0d: not ignored (CTRL %h, IRQ %h)",
           write_cycle,
           done_cycle,
           ctrl,
           status
           ));
    end
  end
  // an ignored abort ends in the model as well
  fuzz_steps::fuzz_abort_end();
  meet_irq_reset(32'h0);
  reg_write(REG_CTRL, 32'h1);
  meet_idle("ABORT meeting the last status write");
  if (run.has_write && run.status[3:0] != STATUS_OK) begin
    fail($sformatf("job of the ABORT meeting ended with code %0d", run.status[3:0]));
  end
endtask

// CTRL.ABORT = 1 again while an abort runs
task automatic meet_abort_twice(ref int hits);
  fuzz_run run;
  logic [31:0] status_before;
  logic [31:0] status_after;
  logic [31:0] status;
  meet_irq_reset(32'h0);
  u_chan.hold = 1;
  u_rx.hold = 1;
  run = meet_job();
  fuzz_steps::fuzz_submit(run, 0);
  kick();
  wait_cycles(200);
  u_mem.b_stall = 100;
  reg_write(REG_CTRL, 32'h3);
  meet_hold_status_write("second ABORT");
  reg_read(REG_STATUS, status_before);
  reg_write(REG_CTRL, 32'h3);
  reg_read(REG_STATUS, status_after);
  if (status_before[2] && status_after[2]) hits++;
  u_mem.b_stall = 0;
  wait_cycles(100);
  reg_read(REG_IRQ_STATUS, status);
  reg_expect(REG_CTRL, 32'h3, 32'h0, "CTRL after an abort written twice");
  if (!status[IRQ_ABORT_DONE]) fail("ABORT_DONE missing after an abort written twice");
  reg_write(REG_IRQ_STATUS, 32'hF);
  wait_cycles(300);
  reg_read(REG_IRQ_STATUS, status);
  if (status[IRQ_ABORT_DONE]) fail("a second ABORT_DONE after an abort written twice");
  fuzz_steps::fuzz_abort_end();
  u_chan.hold = 0;
  u_rx.hold   = 0;
  reg_write(REG_CTRL, 32'h1);
  meet_idle("second ABORT");
  meet_flush_stale("second ABORT");
endtask

// IRQ_STATUS.JOB_DONE written 1 around the edge that sets it
task automatic meet_w1c_event(int offset, ref int hits);
  fuzz_run run;
  logic [31:0] status;
  longint write_cycle;
  longint set_cycle;
  meet_irq_reset(32'h1 << IRQ_JOB_DONE);
  u_mem.b_stall = 100;
  run = meet_job();
  fuzz_steps::fuzz_submit(run, 0);
  meet_clear_trace();
  kick();
  meet_hold_status_write("W1C meeting JOB_DONE");
  meet_release_and_write(MEET_B, offset, REG_IRQ_STATUS, 32'h1 << IRQ_JOB_DONE);
  wait_cycles(10);
  reg_read(REG_IRQ_STATUS, status);
  write_cycle = meet_write_cycle(REG_IRQ_STATUS);
  set_cycle   = meet_event_cycle();
  if (set_cycle < 0) begin
    fail("W1C meeting JOB_DONE: irq never rose");
  end else begin
    if (write_cycle == set_cycle) hits++;
    if (status[IRQ_JOB_DONE] != (write_cycle <= set_cycle)) begin
      fail($sformatf(
           "W1C at %0d, JOB_DONE set at %0d: JOB_DONE reads %0d",
           write_cycle,
           set_cycle,
           status[IRQ_JOB_DONE]
           ));
    end
  end
  meet_irq_reset(32'h0);
  meet_idle("W1C meeting JOB_DONE");
endtask

// CTRL.ABORT around the acknowledge of one job's status with a second job
// in the table: the first keeps its own code, the second is aborted
task automatic meet_abort_status_ack(int offset, ref int hits);
  fuzz_run first;
  fuzz_run second;
  longint  start;
  longint  write_cycle;
  meet_irq_reset(32'h0);
  u_mem.b_stall = 100;
  first = meet_job();
  second = meet_job();
  fuzz_steps::fuzz_submit(first, 0);
  // the second job's input waits behind a long gap, so it stays in the table
  second.job.chan_pkt[0].delay = 3000;
  second.job.rx_pkt[0].delay   = 3000;
  fuzz_steps::fuzz_submit(second, 0);
  meet_clear_trace();
  kick();
  meet_hold_status_write("ABORT meeting a status acknowledge");
  start = cycle;
  while (meet_fetch_taken.size() < 2 && cycle - start < 10_000) @(posedge clk);
  wait_cycles(10);
  meet_release_and_write(MEET_B, offset, REG_CTRL, 32'h3);
  write_cycle = meet_write_cycle(REG_CTRL);
  if (meet_b_cycles.size() > 0 && meet_b_cycles[0] == write_cycle) hits++;
  wait_cycles(100);
  reg_expect(REG_CTRL, 32'h3, 32'h0, "CTRL after an abort meeting a status acknowledge");
  fuzz_steps::fuzz_abort_end();
  reg_write(REG_IRQ_STATUS, 32'hF);
  reg_write(REG_CTRL, 32'h1);
  meet_idle("ABORT meeting a status acknowledge", 20_000);
  if (first.has_write && first.status[3:0] != STATUS_OK) begin
    fail($sformatf("first job ended with code %0d beside an abort", first.status[3:0]));
  end
  if (second.has_write && second.status[3:0] != STATUS_ABORTED) begin
    fail($sformatf("job in the table ended with code %0d, not ABORTED", second.status[3:0]));
  end
  meet_flush_stale("ABORT meeting a status acknowledge");
endtask

// RING_TAIL written while a descriptor fetch is in flight
task automatic meet_tail_in_fetch(int offset, ref int hits);
  fuzz_run first;
  fuzz_run second;
  longint start;
  longint write_cycle;
  logic [AXI_ADDR_W-1:0] second_addr;
  meet_irq_reset(32'h0);
  first  = meet_job();
  second = meet_job();
  fuzz_steps::fuzz_submit(first, 0);
  fuzz_steps::fuzz_submit(second, 0);
  second_addr   = fuzz_ring_base + AXI_ADDR_W'(64 * second.ring_index);
  u_mem.r_stall = 100;
  meet_clear_trace();
  reg_write(REG_RING_TAIL, 32'((first.ring_index + 1) % fuzz_ring_size));
  start = cycle;
  while (meet_reads_out == 0 && cycle - start < 10_000) @(posedge clk);
  if (offset > 0) begin
    u_mem.r_stall = 0;
    wait_cycles(offset - 1);
  end
  reg_write(REG_RING_TAIL, 32'(tail));
  u_mem.r_stall = 0;
  write_cycle   = meet_write_cycle(REG_RING_TAIL);
  foreach (meet_writes[i]) begin
    if (meet_writes[i].cycle == write_cycle && meet_writes[i].addr == REG_RING_TAIL &&
        meet_reads_out_at_write[i] > 0) begin
      hits++;
    end
  end
  meet_idle("RING_TAIL during a fetch");
  foreach (meet_fetch_requests[i]) begin
    if (meet_fetch_requests[i].addr == second_addr &&
        meet_fetch_requests[i].cycle <= write_cycle) begin
      fail($sformatf(
           "descriptor beyond the old tail requested at %0d, tail written at %0d",
           meet_fetch_requests[i].cycle,
           write_cycle
           ));
    end
  end
endtask

// A read and a write of IRQ_ENABLE around one cycle
task automatic meet_read_write(int offset, ref int hits);
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] data;
  longint write_cycle;
  longint ar_cycle;
  longint r_cycle;
  old_value = 32'h5;
  new_value = 32'hA;
  reg_write(REG_IRQ_ENABLE, old_value);
  meet_clear_trace();
  fork
    begin
      if (offset < 0) wait_cycles(-offset);
      reg_write(REG_IRQ_ENABLE, new_value);
    end
    begin
      if (offset > 0) wait_cycles(offset);
      reg_read(REG_IRQ_ENABLE, data);
    end
  join
  // The read returns on the edge that the monitor records it on, and the two
  // run in either order, so wait for the record before reading the trace.
  wait (meet_reads.size() > 0);
  write_cycle = meet_write_cycle(REG_IRQ_ENABLE);
  ar_cycle = (meet_ar_cycles.size() > 0) ? meet_ar_cycles[0] : -1;
  r_cycle = (meet_reads.size() > 0) ? meet_reads[0].cycle : -1;
  if (write_cycle == r_cycle) hits++;
  if (write_cycle >= r_cycle && data != old_value) begin
    fail($sformatf(
         "read done at %0d, write at %0d: read %h, old value %h",
         r_cycle,
         write_cycle,
         data,
         old_value
         ));
  end
  if (write_cycle < ar_cycle && data != new_value) begin
    fail($sformatf(
         "read taken at %0d after the write at %0d: read %h, new value %h",
         ar_cycle,
         write_cycle,
         data,
         new_value
         ));
  end
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

function automatic void meet_require(string what, int hits);
  $display("RESULT meet %s hits=%0d", what, hits);
  if (hits == 0) fail({what, ": the requests never met"});
endfunction

// +meet_case=NAME runs one case alone
function automatic bit meet_case(string name);
  string only;
  if (!$value$plusargs("meet_case=%s", only)) return 1;
  return only == name;
endfunction

class test_reg_meet;
  static task run();
    int hits;
    meet_start();

    if (meet_case("enable_bus_error")) begin
      hits = 0;
      for (int offset = -6; offset <= 10; offset++) meet_enable_bus_error(offset, hits);
      meet_require("enable_bus_error", hits);
    end

    if (meet_case("enable_abort_end")) begin
      hits = 0;
      for (int offset = -6; offset <= 10; offset++) meet_enable_abort_end(offset, hits);
      meet_require("enable_abort_end", hits);
    end

    if (meet_case("abort_last_status")) begin
      hits = 0;
      for (int offset = -6; offset <= 10; offset++) meet_abort_last_status(offset, hits);
      meet_require("abort_last_status", hits);
    end

    if (meet_case("abort_during_abort")) begin
      hits = 0;
      for (int trial = 0; trial < 3; trial++) meet_abort_twice(hits);
      meet_require("abort_during_abort", hits);
    end

    if (meet_case("w1c_event")) begin
      hits = 0;
      for (int offset = -6; offset <= 10; offset++) meet_w1c_event(offset, hits);
      meet_require("w1c_event", hits);
    end

    if (meet_case("abort_status_ack")) begin
      hits = 0;
      for (int offset = -6; offset <= 10; offset++) meet_abort_status_ack(offset, hits);
      meet_require("abort_status_ack", hits);
    end

    if (meet_case("tail_during_fetch")) begin
      hits = 0;
      for (int offset = 0; offset < 8; offset++) meet_tail_in_fetch(offset, hits);
      meet_require("tail_during_fetch", hits);
    end

    if (meet_case("read_write")) begin
      hits = 0;
      for (int offset = -6; offset <= 6; offset++) meet_read_write(offset, hits);
      meet_require("read_write_same_register", hits);
    end

    fuzz_steps::fuzz_progress(1);
    $display("RESULT meet jobs=%0d", fuzz_checked);
  endtask
endclass

// Ring registers changed between two rings, with the block idle
task automatic ring_move(logic [AXI_ADDR_W-1:0] base, int size, int new_ill_cond);
  logic [31:0] status;
  logic [31:0] head;
  reg_write(REG_CTRL, 32'h0);
  reg_read(REG_STATUS, status);
  reg_read(REG_RING_HEAD, head);
  if (status[0] || int'(head[15:0]) != tail) begin
    fail($sformatf(
         "ring not idle for a move: STATUS %h, head %0d, tail %0d", status, head[15:0], tail));
  end
  if (meet_reads_out != 0 || meet_writes_out != 0) begin
    fail($sformatf(
         "%0d reads and %0d writes in flight with the ring idle", meet_reads_out, meet_writes_out));
  end
  reg_write(REG_RING_BASE, base);
  reg_write(REG_RING_SIZE, 32'(size));
  reg_write(REG_ILL_COND, 32'(new_ill_cond));
  reg_write(REG_INPUT_TIMEOUT, 32'h0000_4000);
  reg_expect(REG_RING_BASE, 32'hFFFF_FFFF, base, "RING_BASE after a move");
  reg_expect(REG_RING_SIZE, 32'hFFFF_FFFF, 32'(size), "RING_SIZE after a move");
  reg_expect(REG_RING_HEAD, 32'hFFFF_FFFF, 32'(tail), "RING_HEAD after a move");
  ill_cond = new_ill_cond;
  input_timeout = 32'h4000;
  dsd_model_pkg::dsd_model_config(ill_cond, input_timeout);
  fuzz_ring_base = base;
  fuzz_ring_size = (size == 0) ? 65536 : size;
  reg_write(REG_CTRL, 32'h1);
endtask

// Every descriptor request since the move lies in the new ring's owned part
function automatic void ring_check_fetches(logic [AXI_ADDR_W-1:0] base, int first, int count,
                                           int size);
  foreach (meet_fetch_taken[i]) begin
    longint offset;
    int index;
    bit owned;
    offset = longint'(meet_fetch_taken[i].addr) - longint'(base);
    index  = int'(offset / 64);
    owned  = 0;
    for (int k = 0; k < count; k++) if (index == (first + k) % size) owned = 1;
    if (offset < 0 || offset % 64 != 0 || !owned) begin
      fail($sformatf(
           "descriptor read at %h outside the owned part of the ring at %h",
           meet_fetch_taken[i].addr,
           base
           ));
    end
  end
endfunction

task automatic ring_batch(int count);
  int first;
  first = tail;
  meet_clear_trace();
  for (int i = 0; i < count; i++) fuzz_steps::fuzz_submit(meet_job(rng.range(1, 4)), 0);
  kick();
  meet_idle("ring batch");
  ring_check_fetches(fuzz_ring_base, first, count, fuzz_ring_size);
endtask

// Fill a stretch of a ring with descriptors that must never run
function automatic void ring_poison(logic [AXI_ADDR_W-1:0] base, int first, int count);
  for (int i = 0; i < count; i++) begin
    for (int beat = 0; beat < DESC_BEATS; beat++) begin
      u_mem.write_word(base + AXI_ADDR_W'(64 * (first + i) + 16 * beat),
                       {4{32'hDEAD_0000 + 32'(i)}});
    end
  end
endfunction

class test_ring_change;
  static task run();
    logic [AXI_ADDR_W-1:0] second_base;
    logic [AXI_ADDR_W-1:0] third_base;
    backpressure(10);
    meet_start();

    // three jobs on the first ring
    ring_batch(3);

    // a smaller ring elsewhere, which wraps after two jobs; the old ring's
    // next entries hold descriptors that must never be read
    ring_poison(RING_BASE, 3, 6);
    second_base = 32'h0008_0000 + 32'(64 * rng.range(0, 255));
    ring_move(second_base, 5, 40);
    ring_batch(4);
    ring_batch(3);

    // RING_SIZE = 0 stands for 65,536 descriptors
    ring_poison(second_base, 0, 5);
    third_base = 32'h0010_0000;
    ring_move(third_base, 0, 16);
    ring_batch(3);

    // and back to the first ring
    ring_move(RING_BASE, RING_SIZE, 16);
    ring_batch(2);

    fuzz_steps::fuzz_progress(1);
    $display("RESULT ring_change jobs=%0d", fuzz_checked);
    if (fuzz_checked != 15) fail($sformatf("%0d jobs checked, 15 sent", fuzz_checked));
  endtask
endclass
