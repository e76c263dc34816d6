// Top-level testbench of Doune-SD
//
// Jobs are built in tb_top_pkg, written into the ring held by the AXI4
// memory and streamed in by two sources. Every LLR packet and status record
// is checked against the reference model once the jobs of a test are done.

module tb_top #(
    parameter int HEALTH_COUNT_W = 32
);
  import dsd_pkg::*;
  import tb_top_pkg::*;
  import tb_top_expect_pkg::*;

  localparam int NUM_ENGINES = 16;
  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 32'h0004_0000;
  localparam int RING_SIZE = 16;

  logic                    clk;
  logic                    rst_n;

  // Ports of the block
  logic                    s_axil_awvalid;
  logic                    s_axil_awready;
  logic [ AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [             2:0] s_axil_awprot;
  logic                    s_axil_wvalid;
  logic                    s_axil_wready;
  logic [ AXIL_DATA_W-1:0] s_axil_wdata;
  logic [             3:0] s_axil_wstrb;
  logic                    s_axil_bvalid;
  logic                    s_axil_bready;
  logic [             1:0] s_axil_bresp;
  logic                    s_axil_arvalid;
  logic                    s_axil_arready;
  logic [ AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [             2:0] s_axil_arprot;
  logic                    s_axil_rvalid;
  logic                    s_axil_rready;
  logic [ AXIL_DATA_W-1:0] s_axil_rdata;
  logic [             1:0] s_axil_rresp;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic [    AXI_ID_W-1:0] m_axi_arid;
  logic [  AXI_ADDR_W-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic [             3:0] m_axi_arcache;
  logic [             2:0] m_axi_arprot;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;
  logic [    AXI_ID_W-1:0] m_axi_rid;
  logic [  AXI_DATA_W-1:0] m_axi_rdata;
  logic [             1:0] m_axi_rresp;
  logic                    m_axi_rlast;
  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic [    AXI_ID_W-1:0] m_axi_awid;
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic [             3:0] m_axi_awcache;
  logic [             2:0] m_axi_awprot;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic [  AXI_DATA_W-1:0] m_axi_wdata;
  logic [  AXI_STRB_W-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic [    AXI_ID_W-1:0] m_axi_bid;
  logic [             1:0] m_axi_bresp;
  logic                    s_axis_chan_tvalid;
  logic                    s_axis_chan_tready;
  logic [      AXIS_W-1:0] s_axis_chan_tdata;
  logic                    s_axis_chan_tlast;
  logic [CHAN_TUSER_W-1:0] s_axis_chan_tuser;
  logic                    s_axis_rx_tvalid;
  logic                    s_axis_rx_tready;
  logic [      AXIS_W-1:0] s_axis_rx_tdata;
  logic                    s_axis_rx_tlast;
  logic [  RX_TUSER_W-1:0] s_axis_rx_tuser;
  logic                    s_axis_apri_tvalid;
  logic                    s_axis_apri_tready;
  logic [      AXIS_W-1:0] s_axis_apri_tdata;
  logic [  AXIS_BYTES-1:0] s_axis_apri_tkeep;
  logic                    s_axis_apri_tlast;
  logic [APRI_TUSER_W-1:0] s_axis_apri_tuser;
  logic                    m_axis_llr_tvalid;
  logic                    m_axis_llr_tready;
  logic [      AXIS_W-1:0] m_axis_llr_tdata;
  logic [  AXIS_BYTES-1:0] m_axis_llr_tkeep;
  logic                    m_axis_llr_tlast;
  logic [   AXIS_LLRS-1:0] m_axis_llr_tuser;
  logic                    irq;

  // A synthesized netlist has no parameters and no inner signals to probe
`ifdef DSD_NETLIST
  dsd_top dut (
`else
  dsd_top #(
      .NUM_ENGINES   (NUM_ENGINES),
      .HEALTH_COUNT_W(HEALTH_COUNT_W)
  ) dut (
`endif
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .s_axis_chan_tvalid(s_axis_chan_tvalid),
      .s_axis_chan_tready(s_axis_chan_tready),
      .s_axis_chan_tdata (s_axis_chan_tdata),
      .s_axis_chan_tlast (s_axis_chan_tlast),
      .s_axis_chan_tuser (s_axis_chan_tuser),
      .s_axis_rx_tvalid  (s_axis_rx_tvalid),
      .s_axis_rx_tready  (s_axis_rx_tready),
      .s_axis_rx_tdata   (s_axis_rx_tdata),
      .s_axis_rx_tlast   (s_axis_rx_tlast),
      .s_axis_rx_tuser   (s_axis_rx_tuser),
      .s_axis_apri_tvalid(s_axis_apri_tvalid),
      .s_axis_apri_tready(s_axis_apri_tready),
      .s_axis_apri_tdata (s_axis_apri_tdata),
      .s_axis_apri_tkeep (s_axis_apri_tkeep),
      .s_axis_apri_tlast (s_axis_apri_tlast),
      .s_axis_apri_tuser (s_axis_apri_tuser),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tkeep  (m_axis_llr_tkeep),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .irq               (irq)
  );

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  tb_axil_master u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  tb_axis_source #(
      .USER_W(CHAN_TUSER_W)
  ) u_chan (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_chan_tvalid),
      .tready(s_axis_chan_tready),
      .tdata (s_axis_chan_tdata),
      .tlast (s_axis_chan_tlast),
      .tuser (s_axis_chan_tuser)
  );

  tb_axis_source #(
      .USER_W(RX_TUSER_W)
  ) u_rx (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_rx_tvalid),
      .tready(s_axis_rx_tready),
      .tdata (s_axis_rx_tdata),
      .tlast (s_axis_rx_tlast),
      .tuser (s_axis_rx_tuser)
  );

  tb_axis_source #(
      .USER_W(APRI_TUSER_W)
  ) u_apri (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_apri_tvalid),
      .tready(s_axis_apri_tready),
      .tdata (s_axis_apri_tdata),
      .tlast (s_axis_apri_tlast),
      .tuser (s_axis_apri_tuser),
      .tkeep (s_axis_apri_tkeep)
  );

  tb_axis_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata (m_axis_llr_tdata),
      .tkeep (m_axis_llr_tkeep),
      .tlast (m_axis_llr_tlast),
      .tuser (m_axis_llr_tuser)
  );

  // Clock, cycle count and watchdog

  longint tail_write_cycle = 0;
  longint status_write_cycles[$];
  logic [AXIL_ADDR_W-1:0] axil_write_addr;
  int two_jobs_cycles = 0;
  int alloc_stall_cycles = 0;
  int cap_hit_res = 0;
  int cap_target = 0;
  int engine_res = 0;
  longint visits_total = 0;
  longint cycle = 0;
  longint max_cycles = 2_000_000;
  int errors = 0;
  string test_name;
  int seed = 1;
  tb_rng rng;

  initial clk = 0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle % 100_000 == 0) begin
      $display("cycle %0d: %0d LLR beats, %0d status writes", cycle, u_sink.received,
               status_write_cycles.size());
    end
    if (cycle > max_cycles) begin
      $display("RESULT cycles=%0d", cycle);
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, max_cycles);
    end
  end

  // Port monitors

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axil_awvalid && s_axil_awready) axil_write_addr = s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready && s_axil_awaddr == REG_RING_TAIL && s_axil_awvalid) begin
        tail_write_cycle = cycle;
      end else if (s_axil_wvalid && s_axil_wready && axil_write_addr == REG_RING_TAIL &&
                   !s_axil_awvalid) begin
        tail_write_cycle = cycle;
      end
      if (m_axi_wvalid && m_axi_wready) status_write_cycles.push_back(cycle);
`ifndef DSD_NETLIST
      if (dut.jp_regs_jobs == 2'd2) two_jobs_cycles++;
      if (!dut.rob_rot_alloc_ready) alloc_stall_cycles++;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (dut.eng_llr_valid[e] && dut.llr_eng_ready[e]) begin
          engine_res++;
          visits_total += longint'(dut.eng_llr_result[e].visits);
          if (cap_target > 0 && int'(dut.eng_llr_result[e].visits) >= cap_target) cap_hit_res++;
        end
      end
`endif
    end
  end

  `include "tb_top_passes.svh"

  // Control outputs known once out of reset. A netlist that starts from X has
  // only its resets to bring these to known values, so every test checks them
  // from the fourth cycle after the release on.
  localparam int KNOWN_AFTER_RESET = 4;
  int out_of_reset_cycles = 0;
  longint known_checks = 0;
  int unknown_cycles = 0;

  function automatic void check_known_controls();
    string unknown[$];
    known_checks++;
    if ($isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}))
      unknown.push_back("AXI4-Lite READY or VALID");
    if (s_axil_bvalid && $isunknown(s_axil_bresp)) unknown.push_back("s_axil_bresp");
    if (s_axil_rvalid && $isunknown(s_axil_rresp)) unknown.push_back("s_axil_rresp");
    if ($isunknown({m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready}))
      unknown.push_back("AXI4 READY or VALID");
    if ($isunknown({m_axi_arid, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
                    m_axi_arprot, m_axi_awid, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                    m_axi_awcache, m_axi_awprot, m_axi_wstrb, m_axi_wlast}))
      unknown.push_back("AXI4 burst controls");
    if (m_axi_arvalid && $isunknown(m_axi_araddr)) unknown.push_back("m_axi_araddr");
    if (m_axi_awvalid && $isunknown(m_axi_awaddr)) unknown.push_back("m_axi_awaddr");
    if ($isunknown({s_axis_chan_tready, s_axis_rx_tready, s_axis_apri_tready,
                    m_axis_llr_tvalid}))
      unknown.push_back("stream TREADY or TVALID");
    if (m_axis_llr_tvalid && $isunknown({m_axis_llr_tkeep, m_axis_llr_tlast, m_axis_llr_tuser}))
      unknown.push_back("LLR stream TKEEP, TLAST or TUSER");
    if ($isunknown(irq)) unknown.push_back("irq");
    if (unknown.size() > 0) begin
      unknown_cycles++;
      if (unknown_cycles <= 10) begin
        string names;
        names = unknown[0];
        for (int i = 1; i < unknown.size(); i++) names = {names, ", ", unknown[i]};
        fail($sformatf("cycle %0d: unknown control outputs: %s", cycle, names));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      out_of_reset_cycles = 0;
    end else if (out_of_reset_cycles < KNOWN_AFTER_RESET) begin
      out_of_reset_cycles++;
    end else begin
      check_known_controls();
    end
  end

  // Test state

  tb_job jobs[$];
  int tail = 0;
  int head_seen = 0;
  int ill_cond = 16;
  int input_timeout = 32'h01_0000;
  int next_seq = 100;
  int irq_seen = 0;
  longint sign_bits = 0;
  longint sign_errors = 0;
  int checked_packets = 0;
  int checked_res = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Register accesses, out of line for Verilator like the scoreboard below
  class register_bus;
    static task write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
      u_axil.write(addr, data);
    endtask

    static task read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
      u_axil.read(addr, data);
    endtask

    static task check(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] mask, logic [31:0] value,
                      string what);
      logic [31:0] data;
      u_axil.read(addr, data);
      if ((data & mask) != (value & mask)) begin
        fail($sformatf(
             "%s: register %h reads %h, expected %h under mask %h", what, addr, data, value, mask));
      end
    endtask
  endclass

  task automatic reg_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    register_bus::write(addr, data);
  endtask

  task automatic reg_read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    register_bus::read(addr, data);
  endtask

  task automatic reg_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] mask, logic [31:0] value,
                            string what);
    register_bus::check(addr, mask, value, what);
  endtask

  task automatic configure();
    reg_write(REG_RING_BASE, RING_BASE);
    reg_write(REG_RING_SIZE, RING_SIZE);
    reg_write(REG_IRQ_ENABLE, 32'hF);
    reg_write(REG_ILL_COND, 32'(ill_cond));
    reg_write(REG_INPUT_TIMEOUT, 32'(input_timeout));
    reg_write(REG_CTRL, 32'h1);
  endtask

  // A fresh job with the next sequence number
  function automatic tb_job new_job();
    tb_job job;
    job = new(next_seq);
    next_seq = (next_seq + 1) & 16'hFFFF;
    return job;
  endfunction

  function automatic void random_shape(tb_job job, int max_prbs = 3);
    job.nt = rng.range(1, 4);
    job.ns = job.nt;
    for (int l = 0; l < MAX_LAYERS; l++) job.mod[l] = rng.range(0, 3);
    job.order = rng.range(0, 1);
    job.sym_count = rng.range(1, 2);
    job.sym_first = rng.range(0, 14 - job.sym_count);
    job.prb_count = rng.range(1, max_prbs);
    job.prb_first = rng.range(0, 273 - job.prb_count);
  endfunction

  function automatic void fill(tb_job job, real snr_db, real amp = 1024.0, real corr = 0.0);
    real col_amp[MAX_LAYERS];
    foreach (col_amp[l]) col_amp[l] = amp;
    job.generate_random(rng, snr_db, col_amp, corr);
  endfunction

  // Write the descriptor into the ring and queue the packets at the sources
  class job_submit;
    static function void run(tb_job job, bit send_packets = 1);
      int index;
      logic [AXI_ADDR_W-1:0] addr;
      job.encode();
      job.reject = job.fields_bad();
      if (job.reject) begin
        job.has_packet = 0;
        job.exp_code   = STATUS_FIELD_ERROR;
      end
      index = tail;
      job.ring_index = index;
      addr = RING_BASE + AXI_ADDR_W'(64 * index);
      for (int beat = 0; beat < DESC_BEATS; beat++) begin
        u_mem.write_word(addr + AXI_ADDR_W'(16 * beat), {
                         job.desc_words[4*beat+3],
                         job.desc_words[4*beat+2],
                         job.desc_words[4*beat+1],
                         job.desc_words[4*beat]
                         });
      end
      if (send_packets) begin
        foreach (job.chan_pkt[i]) u_chan.push(job.chan_pkt[i]);
        foreach (job.rx_pkt[i]) u_rx.push(job.rx_pkt[i]);
        foreach (job.apri_pkt[i]) u_apri.push(job.apri_pkt[i]);
      end
      if (!job.reject && job.y_beat.size() > 0) predict(job, ill_cond);
      jobs.push_back(job);
      tail = (tail + 1) % RING_SIZE;
    endfunction
  endclass

  function automatic void submit(tb_job job, bit send_packets = 1);
    job_submit::run(job, send_packets);
  endfunction

  task automatic kick();
    reg_write(REG_RING_TAIL, 32'(tail));
  endtask

  // Serve interrupts until RING_HEAD reaches the tail or the limit passes
  task automatic wait_head(int target, longint limit, output bit reached);
    logic [31:0] status;
    logic [31:0] head;
    longint start;
    start   = cycle;
    reached = 0;
    while (cycle - start < limit) begin
      while (!irq && cycle - start < limit) @(posedge clk);
      reg_read(REG_IRQ_STATUS, status);
      if (status != 0) begin
        irq_seen |= int'(status);
        reg_write(REG_IRQ_STATUS, status);
      end
      reg_read(REG_RING_HEAD, head);
      head_seen = int'(head[15:0]);
      if (int'(head[15:0]) == target) begin
        reached = 1;
        return;
      end
    end
  endtask

  task automatic run_until_done(longint limit = 400_000);
    bit reached;
    wait_head(tail, limit, reached);
    if (!reached) fail($sformatf("RING_HEAD stuck at %0d, tail %0d", head_seen, tail));
  endtask

  // Outputs against expectations

  class tb_packet;
    logic [7:0] llr[$];
    bit erased[$];
    bit zero_close;
    bit keep_error;
  endclass

  tb_packet packets[$];
  tb_packet open_packet = null;
  int sink_consumed = 0;
  int status_consumed = 0;

  // The scoreboard is a class, because module functions are inlined at every
  // call in Verilator while a class method is compiled once.
  class scoreboard;
    // Split the sink's beats into packets at TLAST
    static function void collect_packets();
      while (sink_consumed < u_sink.beats.size()) begin
        automatic int beat = sink_consumed;
        int kept;
        if (open_packet == null) open_packet = new();
        kept = 0;
        for (int i = 0; i < AXIS_BYTES; i++) begin
          if (u_sink.beats[beat].keep[i]) begin
            kept++;
            open_packet.llr.push_back(u_sink.beats[beat].data[8*i+:8]);
            open_packet.erased.push_back(u_sink.beats[beat].user[i]);
          end
        end
        if (!u_sink.beats[beat].last && kept != AXIS_BYTES) open_packet.keep_error = 1;
        if (u_sink.beats[beat].last && kept == 0) begin
          open_packet.zero_close = 1;
          if (u_sink.beats[beat].user != 0) open_packet.keep_error = 1;
        end
        sink_consumed++;
        if (u_sink.beats[beat].last) begin
          packets.push_back(open_packet);
          open_packet = null;
        end
      end
    endfunction

    // Status records from the memory, matched to jobs in ring order
    static function void collect_statuses(int first_job);
      for (int j = first_job; j < jobs.size(); j++) begin
        tb_job job;
        job = jobs[j];
        if (!job.expect_status || job.got_status || job.checked) continue;
        while (status_consumed < u_mem.write_log.size()) begin
          logic [AXI_ADDR_W-1:0] addr;
          logic [AXI_DATA_W-1:0] data;
          addr = u_mem.write_log[status_consumed].addr;
          data = u_mem.write_log[status_consumed].data;
          if (addr != RING_BASE + AXI_ADDR_W'(64 * job.ring_index + STATUS_OFFSET)) begin
            fail($sformatf(
                 "job %0d: status write to %h, expected ring entry %0d", job.seq, addr, job.ring_index
                 ));
            status_consumed++;
            break;
          end
          status_consumed++;
          if (u_mem.write_log[status_consumed-1].resp != 2'b00) begin
            job.failed_writes++;
            continue;
          end
          job.got_status = 1;
          job.got_code = int'(data[3:0]);
          job.got_output_res = int'(data[63:32]);
          job.got_erased_res = int'(data[95:64]);
          if (!data[8]) fail($sformatf("job %0d: status DONE bit clear", job.seq));
          if (data[31:16] != 16'(job.seq)) begin
            fail($sformatf("job %0d: status SEQ %0d", job.seq, data[31:16]));
          end
          if (data[7:4] != 0 || data[15:9] != 0 || data[127:96] != 0) begin
            fail($sformatf("job %0d: reserved status bits set: %h", job.seq, data));
          end
          break;
        end
      end
    endfunction

    // One RE of a packet against the model, or as an erasure
    static function bit re_matches(tb_job job, tb_packet packet, int re, int offset,
                                      output bit erased);
      int count;
      bit all_zero;
      bit all_flag;
      bit none_flag;
      bit same;
      count = job.llrs_per_re();
      all_zero = 1;
      all_flag = 1;
      none_flag = 1;
      same = 1;
      for (int i = 0; i < count; i++) begin
        if (packet.llr[offset+i] != 0) all_zero = 0;
        if (packet.erased[offset+i]) none_flag = 0;
        else all_flag = 0;
        if (job.model_valid && packet.llr[offset+i] != job.model_llr[re*count+i]) same = 0;
      end
      erased = all_flag;
      if (all_flag) return all_zero;
      if (!none_flag) return 0;
      for (int i = 0; i < count; i++) begin
        if (packet.llr[offset+i] == 8'h00 || packet.llr[offset+i] == 8'h80) return 0;
      end
      return same;
    endfunction

    static function void sign_count(tb_job job, tb_packet packet, int re, int offset);
      int pos;
      pos = offset;
      for (int l = 0; l < job.out_layers(); l++) begin
        for (int q = 0; q < bits_of(job.mod[l]); q++) begin
          bit decided;
          decided = packet.llr[pos][7];
          sign_bits++;
          if (decided != job.tx_bits[re][8*l+q]) sign_errors++;
          pos++;
        end
      end
    endfunction

    static function void check_packet(tb_job job, tb_packet packet);
      int count;
      int res;
      int erased_res;
      bit abort_tail;
      count = job.llrs_per_re();
      checked_packets++;
      if (packet.keep_error) fail($sformatf("job %0d: TKEEP or TUSER malformed", job.seq));
      if (packet.zero_close && job.check_mode != CHECK_ABORT) begin
        fail($sformatf("job %0d: packet closed by an empty beat", job.seq));
      end
      if (packet.llr.size() % count != 0) begin
        fail($sformatf(
             "job %0d: %0d LLRs is not a whole number of %0d-LLR REs",
             job.seq,
             packet.llr.size(),
             count
             ));
        return;
      end
      res = packet.llr.size() / count;
      if (job.check_mode == CHECK_EXACT && res != job.num_res()) begin
        fail($sformatf("job %0d: packet holds %0d REs, expected %0d", job.seq, res, job.num_res()));
      end
      if (res > job.num_res()) begin
        fail($sformatf("job %0d: packet holds %0d REs, job has %0d", job.seq, res, job.num_res()));
        res = job.num_res();
      end
      if (job.got_status && job.got_output_res != res) begin
        fail($sformatf(
             "job %0d: status OUTPUT_RES %0d, packet holds %0d REs", job.seq, job.got_output_res, res
             ));
      end
      erased_res = 0;
      abort_tail = 0;
      for (int re = 0; re < res; re++) begin
        bit erased;
        bit ok;
        bit expect_erased;
        ok = re_matches(job, packet, re, re * count, erased);
        expect_erased = job.erase_missing[re] || (job.model_valid && job.model_erase[re]);
        if (erased) erased_res++;
        checked_res++;
        if (job.check_mode == CHECK_ABORT && erased && !expect_erased) abort_tail = 1;
        if (!ok) begin
          fail($sformatf(
               "job %0d RE %0d: LLRs differ from the model (erased %0d)", job.seq, re, erased));
          if (errors < 20) dump_re(job, packet, re, re * count);
        end else if (erased != expect_erased && !job.erase_optional[re] &&
                     !(job.check_mode == CHECK_ABORT && erased)) begin
          fail($sformatf(
               "job %0d RE %0d: erased %0d, expected %0d", job.seq, re, erased, expect_erased));
        end else if (abort_tail && !erased) begin
          fail($sformatf("job %0d RE %0d: detected RE after abort erasures", job.seq, re));
        end
        // Extrinsic bytes carry no decision of their own
        if (!erased && !job.apri && job.tx_bits.size() > re) sign_count(job, packet, re, re * count);
      end
      $display("job %0d: code %0d, %0d REs, %0d erased", job.seq, job.got_code, res, erased_res);
      if (job.got_status && job.got_erased_res != erased_res) begin
        fail($sformatf(
             "job %0d: status ERASED_RES %0d, packet has %0d erased REs",
             job.seq,
             job.got_erased_res,
             erased_res
             ));
      end
    endfunction

    static function void dump_re(tb_job job, tb_packet packet, int re, int offset);
      string got;
      string expected;
      got = "";
      expected = "";
      for (int i = 0; i < job.llrs_per_re(); i++) begin
        got = {
          got, $sformatf(" %0d%s", $signed(packet.llr[offset+i]), packet.erased[offset+i] ? "e" : "")
        };
        if (job.model_valid) begin
          expected = {expected, $sformatf(" %0d", $signed(job.model_llr[re*job.llrs_per_re()+i]))};
        end
      end
      $display("  got     :%s", got);
      $display("  expected:%s%s", expected,
               (job.model_valid && job.model_erase[re]) ? " (erased)" : "");
    endfunction

    // Check every job from first_job on; packets go to jobs in ring order
    static function void check_jobs(int first_job = 0);
      collect_packets();
      collect_statuses(first_job);
      for (int j = first_job; j < jobs.size(); j++) begin
        tb_job job;
        int expected_packets;
        job = jobs[j];
        if (job.checked) continue;
        job.checked = 1;
        if (job.expect_status) begin
          if (!job.got_status) begin
            fail($sformatf("job %0d: no status written", job.seq));
          end else if (job.got_code != job.exp_code &&
                       !(job.check_mode == CHECK_ABORT && job.got_code == job.alt_code)) begin
            fail($sformatf(
                 "job %0d: status code %0d, expected %0d", job.seq, job.got_code, job.exp_code));
          end
          if (job.failed_writes != job.expect_failed_writes) begin
            fail($sformatf(
                 "job %0d: %0d failed status writes, expected %0d",
                 job.seq,
                 job.failed_writes,
                 job.expect_failed_writes
                 ));
          end
        end
        expected_packets = job.has_packet ? job.packet_count : 0;
        if (job.check_mode == CHECK_ABORT) expected_packets = (job.got_output_res > 0) ? 1 : 0;
        if (job.reject && job.got_status && job.got_output_res != 0) begin
          fail($sformatf("job %0d: rejected job reports %0d REs", job.seq, job.got_output_res));
        end
        for (int p = 0; p < expected_packets; p++) begin
          if (packets.size() == 0) begin
            fail($sformatf("job %0d: LLR packet missing", job.seq));
            break;
          end
          check_packet(job, packets.pop_front());
        end
      end
      if (packets.size() != 0) fail($sformatf("%0d LLR packets without a job", packets.size()));
      while (packets.size() > 0) void'(packets.pop_front());
    endfunction
  endclass

  function automatic void collect_packets();
    scoreboard::collect_packets();
  endfunction

  function automatic void collect_statuses(int first_job);
    scoreboard::collect_statuses(first_job);
  endfunction

  function automatic void check_jobs(int first_job = 0);
    scoreboard::check_jobs(first_job);
  endfunction

  // Cover points each test must hit, with +cover=NAME+NAME adding more

  function automatic void cover_plan(string test, ref string names[$]);
    string plain_random_stalls[$] = '{"stall_axi_ar", "stall_axi_aw", "stall_axi_w", "stall_chan",
                                      "stall_rx", "stall_llr"};
    string extra;
    case (test)
      "smoke": names = '{"status_ok", "stall_chan", "stall_rx", "stall_llr"};
      "plain_random": begin
        for (int level = 0; level < MAX_LAYERS; level++) begin
          for (int mod = 0; mod < 4; mod++) begin
            names.push_back($sformatf("level%0d_%s", level, dsd_cover_pkg::mod_name(mod)));
          end
        end
        foreach (plain_random_stalls[i]) names.push_back(plain_random_stalls[i]);
      end
      "random_caps": names = '{"s1_cap_end", "lmax_prune", "counter_below_s1", "llr_saturation",
                               "s1_climb_levels", "s1_stale_sibling"};
      "t1_eq_nt": names = '{"cap_first_descent", "s1_cap_end"};
      "zero_column": names = '{"zero_column", "erase_ill_cond"};
      "tiny_column": names = '{"erase_ill_cond", "erase_numeric"};
      "sigma0_sat": names = '{"erase_sigma0", "erase_saturated"};
      "lost_tlast": names = '{"erase_missing", "status_length_error"};
      "short_long": names = '{"erase_missing", "status_length_error"};
      "lost_packet": names = '{"erase_framing", "status_framing_error"};
      "lost_lead_full", "seq_next": names = '{"erase_framing", "status_framing_error"};
      "lost_run": names = '{"erase_framing", "status_framing_error", "status_input_timeout"};
      "timeout_tail": names = '{"erase_missing", "status_input_timeout"};
      "input_timeout": names = '{"erase_missing", "status_input_timeout"};
      "abort_mid": names = '{"erase_abort", "status_aborted"};
      "abort_full": names = '{"abort_rob_full", "erase_abort", "status_aborted"};
      "registers": names = '{"stall_axil_b", "stall_axil_r"};
      "field_error": names = '{"status_field_error"};
      "bus_error": names = '{"status_bus_error"};
      "reset_traffic": names = '{"stall_axil_aw", "stall_axil_w", "stall_axil_ar"};
      "counters_sat": names = '{"counter_saturated"};
      "intf_basic": names = '{"resume", "rerun", "held_released"};
      "intf_tie": names = '{"vote_tie", "vote_tie_three"};
      "intf_256_qpsk": names = '{"qam256_beside_qpsk"};
      "intf_zero_tiny": names = '{"zero_column"};
      "intf_rerun_cap": names = '{"rerun", "s2_cap_end"};
      "intf_abort_full": names = '{"abort_rob_full", "erase_abort", "erase_sigma0", "resume",
                                   "held_released"};
      "apri_basic": names = '{"apri_sign_against_path", "apri_no_counter", "apri_point_taken",
                              "apri_straddle", "stall_apri", "llr_iterative"};
      "apri_zero": names = '{"apri_round_to_one"};
      "apri_short_long": names = '{"apri_filler", "status_length_error"};
      "apri_timeout": names = '{"apri_filler", "status_input_timeout"};
      "apri_lost_packet": names = '{"erase_framing", "status_framing_error"};
      "apri_field_error": names = '{"status_field_error"};
      "apri_clamp": names = '{"apri_clamped"};
      "apri_stray": names = '{"apri_stray_dropped", "apri_held_next"};
      "apri_stale_age": names = '{"apri_stray_dropped", "apri_held_next", "apri_stale_iterative",
                                  "erase_framing", "status_framing_error"};
      "apri_lead": names = '{"apri_lead_full"};
      "apri_abort": names = '{"erase_abort", "status_aborted"};
      "nr8_plain": begin
        names = '{"nr8_rx_start", "nr8_chan_start"};
        foreach (plain_random_stalls[i]) names.push_back(plain_random_stalls[i]);
        for (int level = 0; level < MAX_LAYERS; level++) begin
          for (int mod = 0; mod < 4; mod++) begin
            names.push_back($sformatf("level%0d_%s", level, dsd_cover_pkg::mod_name(mod)));
          end
        end
      end
      "nr8_ring_mix": names = '{"nr4_rx_start", "nr8_rx_start", "nr4_chan_start", "nr8_chan_start",
                                "stall_chan"};
      "nr8_mismatch": names = '{"status_nr_mismatch", "nr4_rx_start", "nr8_rx_start",
                                "nr4_chan_start", "nr8_chan_start"};
      "nr8_cut_start": names = '{"nr8_cut_start", "erase_missing", "status_length_error"};
      "nr8_cut_tlast": names = '{"nr8_cut_tlast", "erase_missing", "status_length_error"};
      "nr8_cut_timeout": names = '{"nr8_cut_timeout", "erase_missing", "status_input_timeout"};
      "nr8_cut_abort": names = '{"nr8_cut_abort", "status_aborted"};
      "nr8_cut_reset": names = '{"nr8_cut_reset", "status_ok"};
      "nr8_intf": names = '{"qam256_beside_qpsk", "resume", "held_released", "nr8_rx_start"};
      "nr8_apri": names = '{"stall_apri", "stall_rx", "stall_chan", "llr_iterative", "nr8_rx_start"};
      "nr8_zero_column": names = '{"zero_column", "erase_ill_cond"};
      "nr8_sat_upper": names = '{"erase_saturated"};
      "nr8_sigma0": names = '{"erase_sigma0"};
      "nr8_invalid_drain": names = '{"status_field_error", "nr8_rx_start"};
      default: ;
    endcase
    if ($value$plusargs("cover=%s", extra)) dsd_cover_pkg::split(extra, names);
  endfunction

  function automatic void check_cover();
    string listed[$];
    string missed[$];
    cover_plan(test_name, listed);
    dsd_cover_pkg::report(listed, missed);
    foreach (missed[i]) begin
      fail($sformatf("cover point %s %s", missed[i],
                     dsd_cover_pkg::declared(missed[i]) ? "never hit" : "does not exist"));
    end
  endfunction

  // Common endings

  task automatic finish_test();
`ifndef DSD_NETLIST
    check_cover();
`endif
    if (u_axil.errors != 0) fail("AXI4-Lite errors");
    if (u_mem.protocol_errors != 0) fail("AXI4 write bursts without WLAST");
    if (intf_model_faults != 0) fail($sformatf("%0d model calls disagree with the testbench's rules",
                                               intf_model_faults));
    if (sign_bits > 0) begin
      $display("RESULT sign_errors=%0d sign_bits=%0d", sign_errors, sign_bits);
    end
    $display("RESULT test=%s cycles=%0d packets=%0d res=%0d", test_name, cycle, checked_packets,
             checked_res);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  `include "tb_top_tests.svh"

  initial begin
    // a falling edge, so that flops starting from a random state see the reset
    rst_n = 1;
    #1 rst_n = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    rng = new(longint'(seed));
    u_mem.seed(seed);
    u_chan.seed(seed + 11);
    u_rx.seed(seed + 23);
    u_apri.seed(seed + 41);
    u_sink.seed(seed + 37);
    next_seq = 100 + (seed % 1000);
    $display("tb_top: test %s seed %0d", test_name, seed);
    if (!model_ready()) fail("reference model not usable");
    dsd_model_pkg::dsd_model_interference(1);
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);
    run_test(test_name);
    finish_test();
  end

endmodule
