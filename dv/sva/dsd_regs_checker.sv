// Assertions for dsd_regs
module dsd_regs_checker
  import dsd_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               s_axil_awvalid,
    input logic                                               s_axil_awready,
    input logic [           AXIL_ADDR_W-1:0]                  s_axil_awaddr,
    input logic                                               s_axil_wvalid,
    input logic                                               s_axil_wready,
    input logic [           AXIL_DATA_W-1:0]                  s_axil_wdata,
    input logic [                       3:0]                  s_axil_wstrb,
    input logic                                               s_axil_bvalid,
    input logic                                               s_axil_bready,
    input logic [                       1:0]                  s_axil_bresp,
    input logic                                               s_axil_arvalid,
    input logic                                               s_axil_arready,
    input logic [           AXIL_ADDR_W-1:0]                  s_axil_araddr,
    input logic                                               s_axil_rvalid,
    input logic                                               s_axil_rready,
    input logic [           AXIL_DATA_W-1:0]                  s_axil_rdata,
    input logic [                       1:0]                  s_axil_rresp,
    input logic                                               regs_jp_enable,
    input logic                                               regs_jp_abort,
    input logic                                               regs_health_clear,
    input logic                                               jp_regs_aborting,
    input logic                                               jp_regs_halted,
    input logic [                 IRQ_W-1:0]                  jp_regs_irq_set,
    input logic                                               jp_regs_enable_clear,
    input logic                                               irq,
    input logic [HEALTH_WORDS_ITERATIVE-1:0][AXIL_DATA_W-1:0] health_regs_counters,
    // Internal state
    input logic [                 IRQ_W-1:0]                  irq_status,
    input logic [                 IRQ_W-1:0]                  irq_enable
);

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  int   aw_open;
  int   w_open;
  int   reads_open;

  assign aw_take = s_axil_awvalid & s_axil_awready;
  assign w_take  = s_axil_wvalid & s_axil_wready;
  assign b_take  = s_axil_bvalid & s_axil_bready;
  assign ar_take = s_axil_arvalid & s_axil_arready;
  assign r_take  = s_axil_rvalid & s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open    <= 0;
      w_open     <= 0;
      reads_open <= 0;
    end else begin
      aw_open    <= aw_open + int'(aw_take) - int'(b_take);
      w_open     <= w_open + int'(w_take) - int'(b_take);
      reads_open <= reads_open + int'(ar_take) - int'(r_take);
    end
  end

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  // Ready and valid in reset
  assert_quiet_in_reset :
  assert property (@(posedge clk) clock_seen && !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("dsd_regs: a ready or valid output is high in reset");

  // Handshakes, both directions
  assert_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("dsd_regs: AW dropped or changed before ready");

  assert_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("dsd_regs: W dropped or changed before ready");

  assert_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("dsd_regs: AR dropped or changed before ready");

  assert_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("dsd_regs: B dropped or changed before ready");

  assert_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("dsd_regs: R dropped or changed before ready");

  // One write and one read at a time, answered in order
  assert_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 1 && w_open <= 1)
  else $error("dsd_regs: a second write taken while one is in progress");

  assert_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 1)
  else $error("dsd_regs: a second read taken while one is in progress");

  assert_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_open == 1 && w_open == 1)
  else $error("dsd_regs: write response without a complete write");

  assert_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open == 1)
  else $error("dsd_regs: read data without a read");

  assert_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00)
  else $error("dsd_regs: write response other than OKAY");

  assert_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else $error("dsd_regs: read response other than OKAY");

  // Commands and events
  assert_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_jp_abort |=> !regs_jp_abort)
  else $error("dsd_regs: abort longer than one cycle");

  assert_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_health_clear |=> !regs_health_clear)
  else $error("dsd_regs: counter clear longer than one cycle");

  assert_ctrl_abort_reads_aborting :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take && s_axil_araddr[AXIL_ADDR_W-1:2] == REG_CTRL[AXIL_ADDR_W-1:2] |=>
      s_axil_rdata[1] == $past(
      jp_regs_aborting
  ))
  else $error("dsd_regs: CTRL.ABORT does not read the abort in progress");

  // Counter window, 0x100 to 0x1FF, one word per counter. The addressed word
  // is selected outside the property because Verilator rejects a variable
  // index inside $past.
  logic [AXIL_DATA_W-1:0] counter_addressed;
  assign counter_addressed = health_regs_counters[s_axil_araddr[7:2]];

  assert_counter_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take && s_axil_araddr[AXIL_ADDR_W-1:8] == REG_COUNTER_BASE[AXIL_ADDR_W-1:8] |=>
      s_axil_rdata == $past(
      counter_addressed
  ))
  else $error("dsd_regs: a counter read does not return the counter's value");

  assert_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_regs_irq_set != '0 |=> (irq_status & $past(
      jp_regs_irq_set
  )) == $past(
      jp_regs_irq_set
  ))
  else $error("dsd_regs: an IRQ event did not set its bit");

  assert_enable_clear :
  assert property (@(posedge clk) disable iff (!rst_n) jp_regs_enable_clear |=> !regs_jp_enable)
  else $error("dsd_regs: CTRL.ENABLE not cleared");

  // CTRL.ABORT and STATUS.ABORTING fall, and STATUS.HALTED rises, at the edge
  // that clears ENABLE and sets the event's interrupt, so no read sees one
  // without the others
  assert_abort_end_reads_together :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      jp_regs_aborting
  ) |-> !regs_jp_enable && irq_status[IRQ_ABORT_DONE])
  else $error("dsd_regs: CTRL.ABORT reads 0 while ENABLE reads 1 or ABORT_DONE reads 0");

  assert_halt_reads_together :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      jp_regs_halted
  ) |-> !regs_jp_enable && irq_status[IRQ_BUS_ERROR])
  else $error("dsd_regs: STATUS.HALTED reads 1 while ENABLE reads 1 or BUS_ERROR reads 0");

  assert_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("dsd_regs: irq does not follow IRQ_STATUS and IRQ_ENABLE");

endmodule

bind dsd_regs dsd_regs_checker u_regs_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_awaddr       (s_axil_awaddr),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .s_axil_wdata        (s_axil_wdata),
    .s_axil_wstrb        (s_axil_wstrb),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_araddr       (s_axil_araddr),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .regs_jp_enable      (regs_jp_enable),
    .regs_jp_abort       (regs_jp_abort),
    .regs_health_clear   (regs_health_clear),
    .jp_regs_aborting    (jp_regs_aborting),
    .jp_regs_halted      (jp_regs_halted),
    .jp_regs_irq_set     (jp_regs_irq_set),
    .jp_regs_enable_clear(jp_regs_enable_clear),
    .irq                 (irq),
    .health_regs_counters(health_regs_counters),
    .irq_status          (irq_status),
    .irq_enable          (irq_enable)
);
