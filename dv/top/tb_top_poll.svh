// Registers read back to back around the end of an abort and around a bus error

typedef struct {
  longint cycle;
  logic [AXIL_ADDR_W-1:0] addr;
  logic [AXIL_DATA_W-1:0] data;
  bit irq;
} poll_read_t;

// Port trace in one clock count. A read belongs to the edge that takes its
// address. irq is sampled at that edge as well, and with one IRQ_ENABLE bit
// set it shows that IRQ_STATUS bit as a read taken at the same edge sees it.
longint poll_cycle = 0;
poll_read_t poll_waiting[$];
poll_read_t poll_reads[$];
longint poll_fetch_offers[$];
longint poll_ctrl_writes[$];
longint poll_error_beat = -1;
longint poll_error_last = -1;
longint poll_irq_rise = -1;
longint poll_irq_fall = -1;
int poll_rresp_errors = 0;
bit poll_error_burst = 0;
bit poll_ar_last = 0;
bit poll_ar_ready_last = 0;
bit poll_aw_taken = 0;
bit poll_w_taken = 0;
logic [AXIL_ADDR_W-1:0] poll_aw_addr;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    poll_waiting.delete();
    poll_aw_taken = 0;
    poll_w_taken = 0;
    poll_ar_last = 0;
    poll_error_burst = 0;
  end else begin
    poll_cycle++;

    // AXI4-Lite reads, answered in order
    if (s_axil_arvalid && s_axil_arready) begin
      poll_waiting.push_back('{poll_cycle, s_axil_araddr, '0, irq});
    end
    if (s_axil_rvalid && s_axil_rready && poll_waiting.size() > 0) begin
      poll_read_t read;
      read = poll_waiting.pop_front();
      read.data = s_axil_rdata;
      if (s_axil_rresp != 2'b00) poll_rresp_errors++;
      poll_reads.push_back(read);
    end

    // CTRL writes complete at the edge that takes the later of address and data
    if (s_axil_awvalid && s_axil_awready) begin
      poll_aw_taken = 1;
      poll_aw_addr  = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) poll_w_taken = 1;
    if (poll_aw_taken && poll_w_taken) begin
      if (poll_aw_addr == REG_CTRL) poll_ctrl_writes.push_back(poll_cycle);
      poll_aw_taken = 0;
      poll_w_taken  = 0;
    end

    // descriptor requests as first offered
    if (m_axi_arvalid && !(poll_ar_last && !poll_ar_ready_last)) begin
      poll_fetch_offers.push_back(poll_cycle);
    end
    poll_ar_last = m_axi_arvalid;
    poll_ar_ready_last = m_axi_arready;

    // first error response of a descriptor read, and the last beat of its burst
    if (m_axi_rvalid && m_axi_rready) begin
      if (m_axi_rresp[1] && poll_error_beat < 0) begin
        poll_error_beat  = poll_cycle;
        poll_error_burst = 1;
      end
      if (m_axi_rlast && poll_error_burst) begin
        poll_error_last  = poll_cycle;
        poll_error_burst = 0;
      end
    end

    if (irq && poll_irq_rise < 0) poll_irq_rise = poll_cycle;
    if (!irq && poll_irq_rise >= 0 && poll_irq_fall < 0) poll_irq_fall = poll_cycle;
  end
end

// The monitor records a read at the edge on which read() returns, so the
// clear waits until every process of that edge has run.
task automatic poll_clear_trace();
  #1;
  poll_reads.delete();
  poll_fetch_offers.delete();
  poll_ctrl_writes.delete();
  poll_error_beat = -1;
  poll_error_last = -1;
  poll_error_burst = 0;
  poll_irq_rise = -1;
  poll_irq_fall = -1;
endtask

localparam logic [AXIL_ADDR_W-1:0] POLL_BUS_ERROR_JOBS =
    REG_COUNTER_BASE + AXIL_ADDR_W'(4 * (HEALTH_JOBS_BY_CODE + STATUS_BUS_ERROR));

class poll_steps;
  static int mixes = 0;
  static int reads = 0;
  static longint min_gap = 0;
  static longint max_gap = 0;

  static task configure_ring(logic [31:0] irq_enable);
    reg_write(REG_RING_BASE, RING_BASE);
    reg_write(REG_RING_SIZE, RING_SIZE);
    reg_write(REG_IRQ_ENABLE, irq_enable);
    reg_write(REG_ILL_COND, 32'(ill_cond));
    reg_write(REG_INPUT_TIMEOUT, 32'(input_timeout));
  endtask

  static function string reg_name(logic [AXIL_ADDR_W-1:0] addr);
    case (addr)
      REG_CTRL: return "CTRL";
      REG_STATUS: return "STATUS";
      REG_IRQ_STATUS: return "IRQ_STATUS";
      REG_RING_HEAD: return "RING_HEAD";
      POLL_BUS_ERROR_JOBS: return "JOBS_BY_CODE[2]";
      default: return $sformatf("%h", addr);
    endcase
  endfunction

  static function void pattern_of(int kind, ref logic [AXIL_ADDR_W-1:0] pattern[$]);
    pattern.delete();
    case (kind)
      0: pattern = '{REG_CTRL};
      1: pattern = '{REG_STATUS};
      2: pattern = '{REG_CTRL, REG_STATUS};
      3: pattern = '{REG_CTRL, REG_IRQ_STATUS};
      default:
      pattern = '{REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_RING_HEAD, POLL_BUS_ERROR_JOBS};
    endcase
  endfunction

  static function string pattern_name(logic [AXIL_ADDR_W-1:0] pattern[$]);
    string name;
    name = reg_name(pattern[0]);
    for (int i = 1; i < pattern.size(); i++) name = {name, "+", reg_name(pattern[i])};
    return name;
  endfunction

  // Spacing of the address handshakes, for the RESULT line
  static function void note_gaps();
    for (int i = 1; i < poll_reads.size(); i++) begin
      longint gap;
      gap = poll_reads[i].cycle - poll_reads[i-1].cycle;
      if (min_gap == 0 || gap < min_gap) min_gap = gap;
      if (gap > max_gap) max_gap = gap;
    end
    reads += poll_reads.size();
  endfunction

  static function void mix(string what);
    mixes++;
    fail(what);
  endfunction

  static function bit abort_over(poll_read_t read);
    case (read.addr)
      REG_CTRL: return !read.data[1];
      REG_STATUS: return !read.data[2];
      REG_IRQ_STATUS: return read.data[IRQ_ABORT_DONE];
      default: return 0;
    endcase
  endfunction

  // Read pattern back to back until after reads have followed the first that
  // shows the abort over. The block takes a read every other cycle at best,
  // because its ARREADY is low while RVALID is high, and read() in a loop
  // keeps that pace.
  static task poll_abort(logic [AXIL_ADDR_W-1:0] pattern[$], int after, longint limit,
                         output bit ended);
    poll_read_t read;
    longint start;
    int count;
    int first;
    ended = 0;
    start = cycle;
    count = 0;
    first = -1;
    while (cycle - start < limit) begin
      read.addr = pattern[count%pattern.size()];
      u_axil.read(read.addr, read.data);
      if (first < 0 && abort_over(read)) first = count;
      count++;
      if (first >= 0 && count > first + after) begin
        ended = 1;
        break;
      end
    end
    @(posedge clk);
  endtask

  // Read pattern back to back, release the held descriptor reads after lead
  // reads, and go on until well past the last beat of the failed burst
  static task poll_bus_error(logic [AXIL_ADDR_W-1:0] pattern[$], int lead, longint limit,
                             output bit ended);
    logic [31:0] data;
    longint start;
    int count;
    ended = 0;
    start = cycle;
    count = 0;
    while (cycle - start < limit) begin
      u_axil.read(pattern[count%pattern.size()], data);
      count++;
      if (count == lead) u_mem.r_stall = 0;
      if (poll_error_last >= 0 && poll_cycle > poll_error_last + 40) begin
        ended = 1;
        break;
      end
    end
    @(posedge clk);
  endtask

  // Every read taken after the abort write against the edge at which
  // ABORT_DONE was set, which irq gives in every cycle
  static function void check_abort_reads(int index, longint write_cycle);
    longint done;
    int early;
    int after;
    bit over_seen;
    done = poll_irq_rise;
    early = 0;
    after = 0;
    over_seen = 0;
    if (done < 0) begin
      fail($sformatf("abort %0d: ABORT_DONE never set while polling", index));
      return;
    end
    if (done <= write_cycle) begin
      fail($sformatf("abort %0d: ABORT_DONE set at %0d, before the abort write at %0d", index, done,
                     write_cycle));
    end
    if (poll_irq_fall >= 0) begin
      fail($sformatf("abort %0d: ABORT_DONE fell at %0d without a write", index, poll_irq_fall));
    end
    foreach (poll_reads[i]) begin
      poll_read_t read;
      string bad;
      read = poll_reads[i];
      if (read.cycle <= write_cycle) continue;
      if (read.cycle >= done) after++;
      else early++;
      if (read.irq != (read.cycle >= done)) bad = "irq sampled out of step with its trace";
      case (read.addr)
        REG_CTRL: begin
          if (read.data[1:0] == 2'b01) bad = "ABORT 0 while ENABLE reads 1";
          else if (read.data[1:0] == 2'b10) bad = "ENABLE 0 while ABORT reads 1";
          else if (!read.data[1] && !read.irq) bad = "ABORT 0 while ABORT_DONE reads 0";
          else if (read.data[1] && read.irq) bad = "ABORT 1 while ABORT_DONE reads 1";
          else if (read.data[31:2] != 0) bad = "reserved CTRL bits set";
        end
        REG_STATUS: begin
          if (!read.data[2] && !read.irq) bad = "ABORTING 0 while ABORT_DONE reads 0";
          else if (read.data[2] && read.irq) bad = "ABORTING 1 while ABORT_DONE reads 1";
          else if (read.irq && (read.data[0] || read.data[9:8] != 0)) bad = "job in the table after the abort";
          else if (read.irq && read.data[7:4] != 4'(STATUS_ABORTED)) bad = "last code not ABORTED after the abort";
          else if (read.data[1]) bad = "HALTED during an abort";
        end
        REG_IRQ_STATUS: begin
          if (read.data[IRQ_ABORT_DONE] != read.irq) bad = "IRQ_STATUS.ABORT_DONE differs from irq";
          else if (read.data[IRQ_BUS_ERROR]) bad = "BUS_ERROR set by an abort";
        end
        default: ;
      endcase
      if (bad == "" && over_seen && !read.irq) bad = "ABORT_DONE 0 after a read showed the abort over";
      if (bad == "" && over_seen && read.addr == REG_CTRL && read.data[0]) begin
        bad = "ENABLE 1 after a read showed the abort over";
      end
      if (abort_over(read)) over_seen = 1;
      if (bad != "") begin
        mix($sformatf(
            "abort %0d: %s read at cycle %0d from ABORT_DONE returns %h: %s",
            index,
            reg_name(read.addr),
            read.cycle - done,
            read.data,
            bad
            ));
      end
    end
    if (early == 0) fail($sformatf("abort %0d: no read before the end of the abort", index));
    if (after < 8) fail($sformatf("abort %0d: only %0d reads after the end of the abort", index, after));
    $display("abort %0d: %0d reads before ABORT_DONE and %0d from it on", index, early, after);
  endfunction

  // Descriptor requests before the ENABLE write that ends the wait
  static function void check_no_fetch(string what, longint from, longint enable_cycle);
    foreach (poll_fetch_offers[i]) begin
      if (poll_fetch_offers[i] > from && poll_fetch_offers[i] <= enable_cycle) begin
        fail($sformatf(
             "%s: descriptor requested at cycle %0d, ENABLE written at %0d",
             what,
             poll_fetch_offers[i],
             enable_cycle
             ));
      end
    end
  endfunction

  // One job aborted after beats sample beats, with pattern polled from the
  // completion of the abort write on
  static task abort_once(int index, int beats, int kind);
    tb_job job;
    logic [AXIL_ADDR_W-1:0] pattern[$];
    logic [31:0] data;
    longint start;
    longint write_cycle;
    longint enable_cycle;
    int rx_start;
    int taken;
    bit ended;
    pattern_of(kind, pattern);
    job = plain_job(2, 1, 4, 1, 25.0);
    job.check_mode = CHECK_ABORT;
    job.exp_code = STATUS_ABORTED;
    submit(job);
    rx_start = u_rx.accepted;

    // RING_TAIL first, then ENABLE: nothing may be fetched in between
    kick();
    wait_cycles(64);
    reg_write(REG_CTRL, 32'h1);
    enable_cycle = poll_ctrl_writes[$];
    check_no_fetch($sformatf("abort %0d", index), -1, enable_cycle);

    start = cycle;
    while (u_rx.accepted < rx_start + beats && cycle - start < 20_000) @(posedge clk);
    if (u_rx.accepted < rx_start + beats) begin
      fail($sformatf("abort %0d: only %0d sample beats taken", index, u_rx.accepted - rx_start));
    end
    poll_clear_trace();
    reg_write(REG_CTRL, 32'h3);
    write_cycle = poll_ctrl_writes[$];
    taken = u_rx.accepted - rx_start;
    poll_abort(pattern, 8, 20_000, ended);
    if (!ended) fail($sformatf("abort %0d: the abort never showed as over", index));
    $display("abort %0d: %0d sample beats taken at the write, polling %s", index, taken,
             pattern_name(pattern));
    note_gaps();
    check_abort_reads(index, write_cycle);

    // state after the abort
    reg_read(REG_IRQ_STATUS, data);
    if (!data[IRQ_ABORT_DONE] || !data[IRQ_JOB_DONE] || !data[IRQ_JOB_ERROR] ||
        data[IRQ_BUS_ERROR]) begin
      fail($sformatf("abort %0d: IRQ_STATUS %h after the polling", index, data));
    end
    reg_expect(REG_CTRL, 32'hFFFF_FFFF, 32'h0, $sformatf("abort %0d: CTRL", index));
    reg_expect(REG_STATUS, 32'h3F7, 32'(STATUS_ABORTED) << 4, $sformatf("abort %0d: STATUS", index));
    reg_expect(REG_RING_HEAD, 32'hFFFF, 32'(tail), $sformatf("abort %0d: RING_HEAD", index));
    reg_write(REG_IRQ_STATUS, 32'hF);

    // the sources finish the packets that the abort drains
    start = cycle;
    while ((u_chan.pending() != 0 || u_rx.pending() != 0) && cycle - start < 5_000) @(posedge clk);
    if (u_chan.pending() != 0 || u_rx.pending() != 0) begin
      fail($sformatf("abort %0d: packets not drained", index));
    end
  endtask

  // Every read of the bus-error polling against the edge at which BUS_ERROR
  // was set, which irq gives in every cycle
  static function void check_bus_error_reads(int index, int head, int jobs_max,
                                             logic [31:0] count_before);
    longint set;
    int early;
    int after;
    set = poll_irq_rise;
    early = 0;
    after = 0;
    if (poll_error_beat < 0 || poll_error_last < 0) begin
      fail($sformatf("bus error %0d: no error response while polling", index));
      return;
    end
    if (set < 0) begin
      fail($sformatf("bus error %0d: BUS_ERROR never set while polling", index));
      return;
    end
    if (set <= poll_error_beat) begin
      fail($sformatf(
           "bus error %0d: BUS_ERROR seen at %0d, the error response came at %0d",
           index,
           set,
           poll_error_beat
           ));
    end
    if (poll_irq_fall >= 0) begin
      fail($sformatf("bus error %0d: BUS_ERROR fell at %0d without a write", index, poll_irq_fall));
    end
    foreach (poll_fetch_offers[i]) begin
      if (poll_fetch_offers[i] > set) begin
        fail($sformatf(
             "bus error %0d: descriptor requested at %0d from the halt",
             index,
             poll_fetch_offers[i] - set
             ));
      end
    end
    foreach (poll_reads[i]) begin
      poll_read_t read;
      string bad;
      read = poll_reads[i];
      if (read.cycle >= set) after++;
      else early++;
      bad = "";
      if (read.irq != (read.cycle >= set)) bad = "irq sampled out of step with its trace";
      case (read.addr)
        REG_CTRL: begin
          if (read.data[0] && read.irq) bad = "ENABLE 1 while BUS_ERROR reads 1";
          else if (!read.data[0] && !read.irq) bad = "ENABLE 0 while BUS_ERROR reads 0";
          else if (read.data[31:1] != 0) bad = "ABORT or reserved CTRL bits set";
        end
        REG_STATUS: begin
          if (read.data[1] && !read.irq) bad = "HALTED 1 while BUS_ERROR reads 0";
          else if (!read.data[1] && read.irq) bad = "HALTED 0 while BUS_ERROR reads 1";
          else if (read.data[2]) bad = "ABORTING without an abort";
          else if (read.data[0] != (read.data[9:8] != 0)) bad = "BUSY and the job count disagree";
          else if (int'(read.data[9:8]) > jobs_max) bad = "the failed descriptor entered the table";
        end
        REG_IRQ_STATUS: begin
          if (read.data[IRQ_BUS_ERROR] != read.irq) bad = "IRQ_STATUS.BUS_ERROR differs from irq";
          else if (read.data[IRQ_ABORT_DONE]) bad = "ABORT_DONE without an abort";
        end
        REG_RING_HEAD: begin
          if (int'(read.data[15:0]) != head) bad = "RING_HEAD moved";
        end
        POLL_BUS_ERROR_JOBS: begin
          // The count comes two cycles after its handshake, which lies between
          // the error beat and the last beat of the burst
          if (read.cycle <= poll_error_beat + 1 && read.data != count_before) begin
            bad = "counted before the error response";
          end else if (read.cycle >= poll_error_last + 2 && read.data != count_before + 1) begin
            bad = "not counted once two cycles after the burst";
          end else if (read.data != count_before && read.data != count_before + 1) begin
            bad = "counted more than once";
          end
        end
        default: ;
      endcase
      if (bad != "") begin
        mix($sformatf(
            "bus error %0d: %s read at cycle %0d from BUS_ERROR returns %h: %s",
            index,
            reg_name(read.addr),
            read.cycle - set,
            read.data,
            bad
            ));
      end
    end
    if (early < 2) fail($sformatf("bus error %0d: only %0d reads before the bus error", index, early));
    if (after < 8) fail($sformatf("bus error %0d: only %0d reads after the bus error", index, after));
    $display("bus error %0d: error beat at %0d and last beat at %0d from BUS_ERROR, %0d reads before and %0d from it on",
             index, poll_error_beat - set, poll_error_last - set, early, after);
  endfunction

  // A fetch fails with resp on beat. The failed descriptor is the first of
  // two in the ring, or, with behind set, the second of three while the
  // first waits for its input in the table.
  static task bus_error_once(int index, bit behind, logic [1:0] resp, int beat, int kind);
    tb_job first;
    tb_job second;
    tb_job third;
    logic [AXIL_ADDR_W-1:0] pattern[$];
    logic [31:0] count_before;
    logic [31:0] head;
    longint start;
    longint set;
    int head_index;
    int wanted;
    bit ended;
    pattern_of(kind, pattern);
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_BUS_ERROR);
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_read(POLL_BUS_ERROR_JOBS, count_before);

    first = plain_job(2, 1, 2, 1, 25.0);
    second = plain_job(2, 1, 2, 1, 25.0);
    submit(first);
    submit(second);
    if (behind) begin
      third = plain_job(2, 1, 2, 1, 25.0);
      submit(third);
      u_chan.hold = 1;
      u_rx.hold = 1;
    end
    head_index = first.ring_index;
    u_mem.read_error[u_mem.reads_started+(behind ? 1 : 0)] = resp;
    u_mem.read_error_beat = beat;
    u_mem.r_stall = 100;
    poll_clear_trace();
    kick();

    // both reads in flight before the data flows, where the block issues them
    wanted = behind ? 2 : 1;
    start = cycle;
    while (poll_fetch_offers.size() < wanted && cycle - start < 200) @(posedge clk);
    poll_bus_error(pattern, 4 + index % 3, 5_000, ended);
    if (!ended) fail($sformatf("bus error %0d: polling ended without the failed burst", index));
    $display("bus error %0d: %s on beat %0d of the %s descriptor, polling %s", index,
             (resp == 2'b11) ? "DECERR" : "SLVERR", beat, behind ? "second" : "first",
             pattern_name(pattern));
    note_gaps();
    check_bus_error_reads(index, head_index, behind ? 1 : 0, count_before);
    set = poll_irq_rise;

    // state after the bus error
    reg_expect(REG_CTRL, 32'hFFFF_FFFF, 32'h0, $sformatf("bus error %0d: CTRL", index));
    reg_expect(REG_STATUS, 32'h307, behind ? 32'h103 : 32'h002,
               $sformatf("bus error %0d: STATUS", index));
    reg_expect(REG_IRQ_STATUS, 32'hF, 32'h1 << IRQ_BUS_ERROR,
               $sformatf("bus error %0d: IRQ_STATUS", index));
    reg_expect(REG_RING_HEAD, 32'hFFFF, 32'(head_index), $sformatf("bus error %0d: RING_HEAD", index));
    reg_expect(POLL_BUS_ERROR_JOBS, 32'hFFFF_FFFF, count_before + 1,
               $sformatf("bus error %0d: JOBS_BY_CODE[2]", index));

    // the job in the table finishes, the ring stays halted
    if (behind) begin
      u_chan.hold = 0;
      u_rx.hold = 0;
      start = cycle;
      head = 32'(head_index);
      while (int'(head[15:0]) != second.ring_index && cycle - start < 50_000) begin
        wait_cycles(10);
        reg_read(REG_RING_HEAD, head);
      end
      if (int'(head[15:0]) != second.ring_index) begin
        fail($sformatf("bus error %0d: the job in the table did not finish", index));
      end
      reg_expect(REG_STATUS, 32'h307, 32'h002,
                 $sformatf("bus error %0d: STATUS after the job in the table", index));
    end
    wait_cycles(64);
    u_mem.read_error.delete();
    reg_write(REG_IRQ_ENABLE, 32'hF);
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_write(REG_CTRL, 32'h1);
    check_no_fetch($sformatf("bus error %0d", index), set, poll_ctrl_writes[$]);
    run_until_done();
  endtask
endclass

class test_abort_poll;
  static task run();
    int beats[16] = '{5, 7, 9, 12, 14, 16, 19, 21, 23, 26, 28, 30, 33, 35, 37, 40};
    tb_job job;
    longint enable_cycle;
    backpressure(0);
    poll_steps::configure_ring(32'h1 << IRQ_ABORT_DONE);
    foreach (beats[a]) poll_steps::abort_once(a, beats[a], a % 4);

    // the block still runs a job to the end once ENABLE is written again
    job = plain_job(2, 1, 4, 1, 25.0);
    submit(job);
    kick();
    wait_cycles(64);
    reg_write(REG_IRQ_ENABLE, 32'hF);
    reg_write(REG_CTRL, 32'h1);
    enable_cycle = poll_ctrl_writes[$];
    poll_steps::check_no_fetch("job after the aborts", -1, enable_cycle);
    run_until_done();
    check_jobs();
    foreach (jobs[j]) begin
      if (j < $size(beats) && jobs[j].got_code != STATUS_ABORTED) begin
        fail($sformatf("abort %0d: job %0d ended with code %0d", j, jobs[j].seq, jobs[j].got_code));
      end
    end
    if (poll_rresp_errors != 0) fail($sformatf("%0d register reads not OKAY", poll_rresp_errors));
    $display("RESULT abort_poll aborts=%0d reads=%0d read_gap=%0d..%0d mixes=%0d", $size(beats),
             poll_steps::reads, poll_steps::min_gap, poll_steps::max_gap, poll_steps::mixes);
  endtask
endclass

class test_bus_error_poll;
  static task run();
    bit behind[10] = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
    logic [1:0] resp[10] = '{2'b10, 2'b11, 2'b11, 2'b10, 2'b10, 2'b11, 2'b11, 2'b10, 2'b10, 2'b11};
    int beat[10] = '{0, 1, 2, 3, 3, 0, 1, 2, 1, 3};
    int kind[10] = '{0, 0, 1, 1, 2, 2, 3, 3, 4, 4};
    backpressure(0);
    poll_steps::configure_ring(32'h1 << IRQ_BUS_ERROR);
    reg_write(REG_CTRL, 32'h1);
    foreach (behind[t]) poll_steps::bus_error_once(t, behind[t], resp[t], beat[t], kind[t]);
    check_jobs();
    if (poll_rresp_errors != 0) fail($sformatf("%0d register reads not OKAY", poll_rresp_errors));
    $display("RESULT bus_error_poll errors=%0d reads=%0d read_gap=%0d..%0d mixes=%0d", $size(behind),
             poll_steps::reads, poll_steps::min_gap, poll_steps::max_gap, poll_steps::mixes);
  endtask
endclass
