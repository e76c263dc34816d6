// Assertions for dsd_job_proc
`include "dsd_cover.svh"

module dsd_job_proc_checker
  import dsd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic      [  AXI_ID_W-1:0] m_axi_arid,
    input logic      [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic      [           7:0] m_axi_arlen,
    input logic      [           2:0] m_axi_arsize,
    input logic      [           1:0] m_axi_arburst,
    input logic      [           3:0] m_axi_arcache,
    input logic      [           2:0] m_axi_arprot,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic      [AXI_DATA_W-1:0] m_axi_rdata,
    input logic      [           1:0] m_axi_rresp,
    input logic                       m_axi_rlast,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic      [  AXI_ID_W-1:0] m_axi_awid,
    input logic      [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic      [           7:0] m_axi_awlen,
    input logic      [           2:0] m_axi_awsize,
    input logic      [           1:0] m_axi_awburst,
    input logic      [           3:0] m_axi_awcache,
    input logic      [           2:0] m_axi_awprot,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic      [AXI_DATA_W-1:0] m_axi_wdata,
    input logic      [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic      [           1:0] m_axi_bresp,
    input logic      [AXI_ADDR_W-1:6] regs_jp_ring_base,
    input logic      [RING_IDX_W-1:0] regs_jp_ring_size,
    input logic      [RING_IDX_W-1:0] jp_regs_ring_head,
    input logic      [     IRQ_W-1:0] jp_regs_irq_set,
    input logic                       jp_regs_enable_clear,
    input logic                       jp_regs_halted,
    input job_cfg_t  [ NUM_SLOTS-1:0] jp_cfg,
    input apri_cfg_t [ NUM_SLOTS-1:0] jp_apri_cfg,
    input logic                       jp_flush,
    input logic                       jp_inbuf_valid,
    input logic                       inbuf_jp_ready,
    input logic      [    SLOT_W-1:0] jp_inbuf_slot,
    input logic                       units_jp_idle,
    input logic                       regs_jp_abort,
    input logic                       jp_regs_aborting,
    // Internal state of the job table
    input logic      [ NUM_SLOTS-1:0] occupied,
    input logic                       table_fill,
    input logic      [    SLOT_W-1:0] fill_slot,
    input logic      [    SLOT_W-1:0] head_slot,
    // Input release after a failed status write
    input logic                       regs_jp_enable,
    input logic                       jp_inbuf_discard,
    input logic                       jp_inbuf_drop,
    input logic                       halted,
    input logic                       write_failed,
    input logic      [           1:0] table_jobs,
    input logic                       b_error
);

  localparam int FLUSH_SETTLE = 3;

  logic                  ar_take;
  logic                  r_done;
  logic                  aw_take;
  logic                  b_take;
  logic                  offer_take;
  int                    reads_open;
  int                    writes_open;
  int                    fill_count;
  int                    offer_count;
  int                    slot_fill_number[NUM_SLOTS];
  int                    flush_cycles;
  logic [RING_IDX_W-1:0] head_plus_one;

  assign ar_take = m_axi_arvalid & m_axi_arready;
  assign r_done = m_axi_rvalid & m_axi_rready & m_axi_rlast;
  assign aw_take = m_axi_awvalid & m_axi_awready;
  assign b_take = m_axi_bvalid & m_axi_bready;
  assign offer_take = jp_inbuf_valid & inbuf_jp_ready;
  assign head_plus_one = (jp_regs_ring_head + 1'b1 == regs_jp_ring_size) ? '0 :
                         jp_regs_ring_head + 1'b1;

  // Bookkeeping for the properties below
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open   <= 0;
      writes_open  <= 0;
      fill_count   <= 0;
      offer_count  <= 0;
      flush_cycles <= 0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) slot_fill_number[slot] <= -1;
    end else begin
      reads_open  <= reads_open + int'(ar_take) - int'(r_done);
      writes_open <= writes_open + int'(aw_take) - int'(b_take);
      if (table_fill) begin
        slot_fill_number[fill_slot] <= fill_count;
        fill_count <= fill_count + 1;
      end
      // Jobs left unoffered by an abort are skipped
      if (offer_take) begin
        offer_count <= offer_count + 1;
      end else if ($fell(jp_flush)) begin
        offer_count <= fill_count;
      end
      flush_cycles <= jp_flush ? flush_cycles + 1 : 0;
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
  assert property (@(posedge clk) clock_seen && !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_rready && !m_axi_bready && !jp_inbuf_valid && !jp_flush)
  else $error("dsd_job_proc: a valid or ready output is high in reset");

  // Handshakes on every channel
  assert_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ) && $stable(
      m_axi_arcache
  ) && $stable(
      m_axi_arprot
  ) && $stable(
      m_axi_arid
  ))
  else $error("dsd_job_proc: AR dropped or changed before ready");

  assert_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ) && $stable(
      m_axi_awid
  ))
  else $error("dsd_job_proc: AW dropped or changed before ready");

  assert_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("dsd_job_proc: W dropped or changed before ready");

  assert_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rresp
  ) && $stable(
      m_axi_rlast
  ))
  else $error("dsd_job_proc: R dropped or changed before ready");

  assert_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bresp
  ))
  else $error("dsd_job_proc: B dropped or changed before ready");

  // Burst shapes
  assert_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'(DESC_BEATS - 1) && m_axi_arsize == 3'd4 &&
      m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 && m_axi_arprot == '0 &&
      m_axi_arid == '0 && m_axi_araddr[5:0] == '0)
  else $error("dsd_job_proc: descriptor read is not one aligned 4-beat burst");

  assert_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == '0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == '0 && m_axi_awid == '0 &&
      m_axi_awaddr[5:0] == 6'(STATUS_OFFSET))
  else $error("dsd_job_proc: status write is not one 16-byte beat at offset 48");

  assert_w_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast && m_axi_wstrb == '1)
  else $error("dsd_job_proc: status write beat without WLAST or all strobes");

  // Outstanding transactions
  assert_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> reads_open < 2)
  else $error("dsd_job_proc: a third descriptor read issued");

  assert_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> writes_open == 0)
  else $error("dsd_job_proc: a status write issued while one is outstanding");

  assert_rready_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> reads_open > 0)
  else $error("dsd_job_proc: read data with no read outstanding");

  // Status writes in ring order, at RING_HEAD, which moves by one per completion
  assert_status_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_take |-> m_axi_awaddr[AXI_ADDR_W-1:6] == regs_jp_ring_base +
                                                 (AXI_ADDR_W - 6)'(jp_regs_ring_head))
  else $error("dsd_job_proc: status write not at RING_HEAD");

  assert_head_moves_on_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_take && !m_axi_bresp[1] |=> jp_regs_ring_head == $past(
      head_plus_one
  ))
  else $error("dsd_job_proc: RING_HEAD did not move on after a completed status write");

  assert_head_still :
  assert property (@(posedge clk) disable iff (!rst_n) !(b_take && !m_axi_bresp[1]) |=> $stable(
      jp_regs_ring_head
  ))
  else $error("dsd_job_proc: RING_HEAD moved without a completed status write");

  assert_done_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) jp_regs_irq_set[IRQ_JOB_DONE] |-> $past(
      b_take && !m_axi_bresp[1]
  ))
  else $error("dsd_job_proc: JOB_DONE without a completed status write");

  assert_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_regs_irq_set[IRQ_JOB_ERROR] |-> jp_regs_irq_set[IRQ_JOB_DONE])
  else $error("dsd_job_proc: JOB_ERROR without JOB_DONE");

  // Job table
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assert_cfg_stable :
    assert property (@(posedge clk) disable iff (!rst_n) occupied[slot] |=> $stable(jp_cfg[slot]))
    else $error("dsd_job_proc: jp_cfg of an occupied slot changed");

    assert_apri_cfg_stable :
    assert property (@(posedge clk) disable iff (!rst_n) occupied[slot] |=> $stable(
        jp_apri_cfg[slot]
    ))
    else $error("dsd_job_proc: jp_apri_cfg of an occupied slot changed");

    assert_no_fill_occupied :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_fill && fill_slot == SLOT_W'(slot) |-> !occupied[slot])
    else $error("dsd_job_proc: an occupied slot was filled");
  end

  // Offers in ring order; an offer is withdrawn only by the flush
  assert_offer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_take |-> slot_fill_number[jp_inbuf_slot] == offer_count)
  else $error("dsd_job_proc: job offered out of ring order");

  assert_offer_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) jp_inbuf_valid |-> occupied[jp_inbuf_slot])
  else $error("dsd_job_proc: offer of an empty slot");

  assert_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_valid && !inbuf_jp_ready |=> (jp_inbuf_valid && $stable(
      jp_inbuf_slot
  )) || jp_flush)
  else $error("dsd_job_proc: offer withdrawn or changed without a flush");

  assert_no_offer_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |-> !jp_inbuf_valid)
  else $error("dsd_job_proc: job offered during a flush");

  // Flush starts on an abort, holds until idle and long enough to be seen
  assert_flush_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(jp_flush) |-> $past(regs_jp_abort))
  else $error("dsd_job_proc: flush without an abort");

  // The abort pulse follows its CTRL write by a cycle, so the table is judged
  // on both sides of the write's edge. A write in the cycle the last job's
  // status write completes still aborts, and one with the table empty on
  // both sides is ignored.
  assert_abort_meets_status :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      b_take && !m_axi_bresp[1]
  ) && regs_jp_abort && !jp_regs_aborting |=> jp_flush)
  else $error("dsd_job_proc: an abort written as a status write completed was ignored");

  assert_abort_with_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_jp_abort && !jp_regs_aborting && |occupied |=> jp_flush)
  else $error("dsd_job_proc: an abort with a job in the table was ignored");

  assert_abort_empty_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_jp_abort && !jp_regs_aborting && !(|occupied) && !$past(
      |occupied
  ) |=> !jp_flush && !jp_regs_aborting)
  else $error("dsd_job_proc: an abort with an empty table was not ignored");

  assert_flush_until_idle :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush && !units_jp_idle |=> jp_flush)
  else $error("dsd_job_proc: flush dropped while a unit was busy");

  assert_flush_settles :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      jp_flush
  ) |-> $past(
      flush_cycles
  ) >= FLUSH_SETTLE)
  else $error("dsd_job_proc: flush dropped before the units could see it");

  assert_head_slot_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) |occupied |-> occupied[head_slot])
  else $error("dsd_job_proc: the oldest slot is empty while another is occupied");

  // The input is let go only in a halt after a failed status write, with the
  // table empty and no abort, and the drop ends when ENABLE reads 1
  assert_release_when :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_discard |-> halted && write_failed && table_jobs == '0 && !jp_flush &&
      !jp_regs_aborting && !jp_inbuf_valid)
  else $error("dsd_job_proc: input released outside an empty halted table");

  assert_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_discard && !regs_jp_enable && !regs_jp_abort |=> jp_inbuf_discard)
  else $error("dsd_job_proc: input release ended before ENABLE was written");

  assert_drop_until_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_drop == (jp_inbuf_discard && !regs_jp_enable))
  else $error("dsd_job_proc: drop differs from release without ENABLE");

  assert_release_needs_write_error :
  assert property (@(posedge clk) disable iff (!rst_n) !write_failed ##1 write_failed |-> $past(
      b_error
  ))
  else $error("dsd_job_proc: write failure recorded without a failed status write");

  // The abort's end and a halt reach the registers at one edge together with
  // their ENABLE clear and interrupt, which the register file applies a cycle
  // after it sees them
  assert_abort_done_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_regs_irq_set[IRQ_ABORT_DONE] |-> jp_regs_aborting && jp_regs_enable_clear)
  else $error("dsd_job_proc: ABORT_DONE set pending while the abort no longer reads as running");

  assert_aborting_falls_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      jp_regs_aborting
  ) |-> $past(
      jp_regs_irq_set[IRQ_ABORT_DONE] && jp_regs_enable_clear
  ))
  else $error("dsd_job_proc: aborting fell apart from the ENABLE clear and ABORT_DONE");

  assert_halt_with_bus_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_regs_irq_set[IRQ_BUS_ERROR] |-> jp_regs_enable_clear ##1 jp_regs_halted)
  else $error("dsd_job_proc: a bus error did not clear ENABLE and halt at one edge");

  assert_halted_rises_with_bus_error :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      jp_regs_halted
  ) |-> $past(
      jp_regs_irq_set[IRQ_BUS_ERROR]
  ))
  else $error("dsd_job_proc: HALTED rose apart from the BUS_ERROR event");

  // Cover points: every completion code, in the status record or, for a bus
  // error, in the interrupt it raises instead
  logic status_beat;
  status_e status_code;

  assign status_beat = m_axi_wvalid && m_axi_wready;
  assign status_code = status_e'(m_axi_wdata[3:0]);

  `DSD_COVER(status_ok, status_beat && status_code == STATUS_OK)
  `DSD_COVER(status_field_error, status_beat && status_code == STATUS_FIELD_ERROR)
  `DSD_COVER(status_bus_error, jp_regs_irq_set[IRQ_BUS_ERROR])
  `DSD_COVER(status_length_error, status_beat && status_code == STATUS_LENGTH_ERROR)
  `DSD_COVER(status_framing_error, status_beat && status_code == STATUS_FRAMING_ERROR)
  `DSD_COVER(status_input_timeout, status_beat && status_code == STATUS_INPUT_TIMEOUT)
  `DSD_COVER(status_aborted, status_beat && status_code == STATUS_ABORTED)
  `DSD_COVER(status_nr_mismatch, status_beat && status_code == STATUS_NR_MISMATCH)

endmodule

bind dsd_job_proc dsd_job_proc_checker u_job_proc_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_arcache       (m_axi_arcache),
    .m_axi_arprot        (m_axi_arprot),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rdata         (m_axi_rdata),
    .m_axi_rresp         (m_axi_rresp),
    .m_axi_rlast         (m_axi_rlast),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_awcache       (m_axi_awcache),
    .m_axi_awprot        (m_axi_awprot),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_bresp         (m_axi_bresp),
    .regs_jp_ring_base   (regs_jp_ring_base),
    .regs_jp_ring_size   (regs_jp_ring_size),
    .jp_regs_ring_head   (jp_regs_ring_head),
    .jp_regs_irq_set     (jp_regs_irq_set),
    .jp_regs_enable_clear(jp_regs_enable_clear),
    .jp_regs_halted      (jp_regs_halted),
    .jp_cfg              (jp_cfg),
    .jp_apri_cfg         (jp_apri_cfg),
    .jp_flush            (jp_flush),
    .jp_inbuf_valid      (jp_inbuf_valid),
    .inbuf_jp_ready      (inbuf_jp_ready),
    .jp_inbuf_slot       (jp_inbuf_slot),
    .units_jp_idle       (units_jp_idle),
    .regs_jp_abort       (regs_jp_abort),
    .jp_regs_aborting    (jp_regs_aborting),
    .occupied            (occupied),
    .table_fill          (table_fill),
    .fill_slot           (fill_slot),
    .head_slot           (head_slot),
    .regs_jp_enable      (regs_jp_enable),
    .jp_inbuf_discard    (jp_inbuf_discard),
    .jp_inbuf_drop       (jp_inbuf_drop),
    .halted              (halted),
    .write_failed        (write_failed),
    .table_jobs          (table_jobs),
    .b_error             (b_error)
);
