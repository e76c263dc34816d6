// Job processor of Doune-SD
//
// The fetch unit reads descriptors ahead of the running job and hands them,
// decoded, to a two-slot job table that is filled, offered to the input
// buffer and completed in ring order. A job completes when its input has
// ended and its packet has closed (a rejected job needs only the input), and
// its status record is then written back and acknowledged before RING_HEAD
// moves on. An abort raises the flush until every unit is idle and then
// completes the jobs left in the table as ABORTED.
module dsd_job_proc
  import dsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor and status master
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    // Reads and writes use ID 0 only and complete in order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register file
    input  logic                     regs_jp_enable,
    input  logic                     regs_jp_abort,
    input  logic    [AXI_ADDR_W-1:6] regs_jp_ring_base,
    input  logic    [RING_IDX_W-1:0] regs_jp_ring_size,
    input  logic    [RING_IDX_W-1:0] regs_jp_ring_tail,
    output logic    [RING_IDX_W-1:0] jp_regs_ring_head,
    output logic                     jp_regs_busy,
    output logic                     jp_regs_halted,
    output logic                     jp_regs_aborting,
    output status_e                  jp_regs_last_code,
    output logic    [           1:0] jp_regs_jobs,
    output logic    [     IRQ_W-1:0] jp_regs_irq_set,
    output logic                     jp_regs_enable_clear,

    // Job table and units
    output job_cfg_t  [NUM_SLOTS-1:0] jp_cfg,
    output apri_cfg_t [NUM_SLOTS-1:0] jp_apri_cfg,
    output logic                      jp_flush,
    output logic                      jp_inbuf_valid,
    input  logic                      inbuf_jp_ready,
    output logic      [   SLOT_W-1:0] jp_inbuf_slot,
    input  logic                      inbuf_jp_done_valid,
    input  in_done_t                  inbuf_jp_done,
    input  logic                      pack_jp_done_valid,
    // The abort flag of a closed packet is implied by the job's own state
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_done_t                 pack_jp_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      units_jp_idle,
    output logic                      jp_inbuf_discard,
    output logic                      jp_inbuf_drop,

    // Health counters
    output logic jp_health_fetch_error
);

  localparam int RING_BASE_W = AXI_ADDR_W - 6;
  localparam int FLUSH_WAIT_W = 2;
  localparam logic [FLUSH_WAIT_W-1:0] FLUSH_SETTLE = 2'd3;
  localparam logic [5:0] STATUS_BYTE = 6'(STATUS_OFFSET);
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  typedef enum logic [1:0] {
    ABORT_IDLE,
    ABORT_FLUSH,
    ABORT_DRAIN,
    ABORT_CLOSE
  } abort_state_e;

  // Fetch unit
  logic                                  fetch_run;
  logic                                  fetch_discard;
  logic                                  fetch_resync;
  logic                                  fetch_job_valid;
  logic                                  fetch_job_ready;
  job_cfg_t                              fetch_job_cfg;
  apri_cfg_t                             fetch_apri_cfg;
  logic                                  fetch_bus_error;

  // Job table, oldest slot first
  logic         [      SLOT_W-1:0]       head_slot;
  logic         [             1:0]       table_jobs;
  logic         [   NUM_SLOTS-1:0]       occupied;
  logic         [      SLOT_W-1:0]       fill_slot;
  logic                                  table_fill;
  logic                                  table_free;
  logic         [   NUM_SLOTS-1:0]       offered;
  logic         [   NUM_SLOTS-1:0]       input_done;
  logic         [   NUM_SLOTS-1:0]       packet_done;
  logic         [   NUM_SLOTS-1:0]       aborted;
  status_e      [   NUM_SLOTS-1:0]       job_code;
  logic         [   NUM_SLOTS-1:0][31:0] output_res;
  logic         [   NUM_SLOTS-1:0][31:0] erased_res;
  logic         [   NUM_SLOTS-1:0]       closed;
  logic                                  offer_take;

  // Completion and status write
  logic                                  head_ready;
  status_e                               head_code;
  logic                                  write_start;
  logic                                  write_busy;
  logic                                  aw_take;
  logic                                  w_take;
  logic                                  b_take;
  logic                                  b_error;
  logic                                  job_complete;
  logic                                  job_retire;
  logic         [  RING_IDX_W-1:0]       ring_head;
  logic         [  RING_IDX_W-1:0]       ring_head_next;
  job_status_t                           status_record;

  // Ring halt and abort
  logic                                  halted;
  logic                                  write_failed;
  logic                                  restart_armed;
  logic                                  restart;
  logic                                  bus_error;
  abort_state_e                          abort_state;
  logic         [FLUSH_WAIT_W-1:0]       flush_wait;
  logic                                  flush_step;
  logic                                  abort_start;
  logic                                  abort_finish;
  logic                                  table_busy_last;
  logic                                  input_release;

  // Descriptor fetch; the enable clear takes two cycles to show in ENABLE
  assign fetch_run = regs_jp_enable && !jp_regs_enable_clear && !halted &&
                     abort_state == ABORT_IDLE;
  assign fetch_discard = abort_start | b_error;
  assign fetch_resync = restart | abort_finish;

  dsd_job_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .regs_jp_ring_base (regs_jp_ring_base),
      .regs_jp_ring_size (regs_jp_ring_size),
      .regs_jp_ring_tail (regs_jp_ring_tail),
      .fetch_run         (fetch_run),
      .fetch_discard     (fetch_discard),
      .fetch_resync      (fetch_resync),
      .fetch_resync_index(ring_head),
      .fetch_table_jobs  (table_jobs),
      .fetch_job_valid   (fetch_job_valid),
      .fetch_job_ready   (fetch_job_ready),
      .fetch_job_cfg     (fetch_job_cfg),
      .fetch_apri_cfg    (fetch_apri_cfg),
      .fetch_bus_error   (fetch_bus_error)
  );

  // Failed fetches for the health counters
  assign jp_health_fetch_error = fetch_bus_error;

  // Table occupancy
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      occupied[slot] = table_jobs == 2'd2 || (table_jobs == 2'd1 && head_slot == slot[SLOT_W-1:0]);
    end
  end

  assign fill_slot       = head_slot ^ table_jobs[0];
  assign fetch_job_ready = table_jobs != 2'd2 && abort_state == ABORT_IDLE && !fetch_discard;
  assign table_fill      = fetch_job_valid & fetch_job_ready;
  assign table_free      = job_complete | job_retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_slot  <= '0;
      table_jobs <= '0;
    end else begin
      if (table_free) begin
        head_slot <= ~head_slot;
      end
      if (table_fill != table_free) begin
        table_jobs <= table_fill ? table_jobs + 1'b1 : table_jobs - 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    localparam logic [SLOT_W-1:0] SLOT_INDEX = SLOT_W'(unsigned'(slot));

    logic slot_fill;
    logic slot_input_done;
    logic slot_packet_done;

    assign slot_fill = table_fill && fill_slot == SLOT_INDEX;
    assign slot_input_done = inbuf_jp_done_valid && inbuf_jp_done.slot == SLOT_INDEX &&
                             occupied[slot];
    assign slot_packet_done = pack_jp_done_valid && pack_jp_done.slot == SLOT_INDEX &&
                              occupied[slot];

    // A job has closed once its packet has closed, or its input has ended if rejected
    assign closed[slot] = jp_cfg[slot].reject ? input_done[slot] | slot_input_done :
                                                packet_done[slot] | slot_packet_done;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jp_cfg[slot] <= '0;
      end else if (slot_fill) begin
        jp_cfg[slot] <= fetch_job_cfg;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jp_apri_cfg[slot] <= '0;
      end else if (slot_fill) begin
        jp_apri_cfg[slot] <= fetch_apri_cfg;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offered[slot]     <= 1'b0;
        input_done[slot]  <= 1'b0;
        packet_done[slot] <= 1'b0;
        aborted[slot]     <= 1'b0;
      end else if (slot_fill) begin
        offered[slot]     <= 1'b0;
        input_done[slot]  <= 1'b0;
        packet_done[slot] <= 1'b0;
        aborted[slot]     <= 1'b0;
      end else begin
        if (offer_take && jp_inbuf_slot == SLOT_INDEX) begin
          offered[slot] <= 1'b1;
        end
        if (slot_input_done) begin
          input_done[slot] <= 1'b1;
        end
        if (slot_packet_done) begin
          packet_done[slot] <= 1'b1;
        end
        if (abort_start && occupied[slot] && !closed[slot]) begin
          aborted[slot] <= 1'b1;
        end
      end
    end

    // The first error reported sets the code; the field check comes first
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_code[slot] <= STATUS_OK;
      end else if (slot_fill) begin
        job_code[slot] <= fetch_job_cfg.reject ? STATUS_FIELD_ERROR : STATUS_OK;
      end else if (slot_input_done && job_code[slot] == STATUS_OK) begin
        job_code[slot] <= inbuf_jp_done.code;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        output_res[slot] <= '0;
        erased_res[slot] <= '0;
      end else if (slot_fill) begin
        output_res[slot] <= '0;
        erased_res[slot] <= '0;
      end else if (slot_packet_done) begin
        output_res[slot] <= pack_jp_done.output_res;
        erased_res[slot] <= pack_jp_done.erased_res;
      end
    end
  end

  // Offer to the input buffer; an offer is withdrawn when the flush starts
  assign jp_inbuf_slot = offered[head_slot] ? ~head_slot : head_slot;
  assign jp_inbuf_valid = occupied[jp_inbuf_slot] && !offered[jp_inbuf_slot] &&
                          abort_state == ABORT_IDLE;
  assign offer_take = jp_inbuf_valid & inbuf_jp_ready;

  // Head job completion
  assign head_ready = occupied[head_slot] &&
                      (abort_state == ABORT_DRAIN || (abort_state == ABORT_IDLE &&
                       input_done[head_slot] &&
                       (jp_cfg[head_slot].reject || packet_done[head_slot])));
  assign head_code = aborted[head_slot] ? STATUS_ABORTED : job_code[head_slot];

  // After a failed status write, the jobs left finish without a status
  assign write_start = head_ready && !write_busy && !write_failed;
  assign job_retire = head_ready && !write_busy && write_failed;

  always_comb begin
    status_record            = '0;
    status_record.code       = head_code;
    status_record.done       = 1'b1;
    status_record.seq        = jp_cfg[head_slot].seq;
    status_record.output_res = output_res[head_slot];
    status_record.erased_res = erased_res[head_slot];
  end

  assign aw_take = m_axi_awvalid & m_axi_awready;
  assign w_take = m_axi_wvalid & m_axi_wready;
  assign b_take = m_axi_bvalid & m_axi_bready;
  assign b_error = b_take & m_axi_bresp[1];
  assign job_complete = b_take & ~m_axi_bresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy    <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b0;
    end else begin
      // A start and a response never meet, so the flag takes one write with a
      // select to keep synthesis from joining two writes over an x
      if (write_start || b_take) begin
        write_busy <= write_start;
      end
      if (write_start) begin
        m_axi_awvalid <= 1'b1;
      end else if (aw_take) begin
        m_axi_awvalid <= 1'b0;
      end
      if (write_start) begin
        m_axi_wvalid <= 1'b1;
      end else if (w_take) begin
        m_axi_wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awaddr <= '0;
      m_axi_wdata  <= '0;
    end else if (write_start) begin
      m_axi_awaddr <= {regs_jp_ring_base + RING_BASE_W'(ring_head), STATUS_BYTE};
      m_axi_wdata  <= status_record;
    end
  end

  assign m_axi_bready  = write_busy;
  assign m_axi_awid    = '0;
  assign m_axi_awlen   = '0;
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot  = '0;
  assign m_axi_wstrb   = '1;
  assign m_axi_wlast   = 1'b1;

  // Ring head and last code
  assign ring_head_next = (ring_head + 1'b1 == regs_jp_ring_size) ? '0 : ring_head + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head <= '0;
    end else if (job_complete) begin
      ring_head <= ring_head_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jp_regs_last_code <= STATUS_OK;
    end else if (job_complete) begin
      jp_regs_last_code <= status_e'(m_axi_wdata[3:0]);
    end
  end

  // Halt on a bus error. ENABLE is cleared as well, so a later write of
  // ENABLE = 1 is seen as a restart; it takes effect once the table is empty.
  // HALTED is set from the registered event, so it reads 1 from the same edge
  // as the ENABLE clear and BUS_ERROR. The pending clear stops the fetch in
  // the cycle between.
  assign bus_error = fetch_bus_error | b_error;
  assign restart = halted && restart_armed && regs_jp_enable && table_jobs == '0 &&
                   !write_busy && abort_state == ABORT_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted        <= 1'b0;
      write_failed  <= 1'b0;
      restart_armed <= 1'b0;
    end else begin
      if (jp_regs_irq_set[IRQ_BUS_ERROR]) begin
        halted <= 1'b1;
      end else if (restart) begin
        halted <= 1'b0;
      end
      if (b_error || restart) begin
        write_failed <= b_error;  // one write, as for the busy flag
      end
      if (bus_error || restart) begin
        restart_armed <= 1'b0;
      end else if (halted && !regs_jp_enable) begin
        restart_armed <= 1'b1;
      end
    end
  end

  // After a failed status write every job from RING_HEAD on is sent again, so
  // once the table is empty the input buffer lets go of the input it holds and
  // drops what comes until software writes ENABLE = 1
  assign input_release = halted && write_failed && table_jobs == '0 && !write_busy &&
                         abort_state == ABORT_IDLE;
  assign jp_inbuf_discard = input_release;
  assign jp_inbuf_drop = input_release && !regs_jp_enable;

  // Abort sequence. The abort pulse comes a cycle after its CTRL write, so we
  // also look at the table as it stood before that write's edge, where a job
  // whose status write completed at the same edge still counts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy_last <= 1'b0;
    end else begin
      table_busy_last <= table_jobs != '0;
    end
  end

  assign abort_start  = regs_jp_abort && abort_state == ABORT_IDLE &&
                        (table_jobs != '0 || table_busy_last);
  assign abort_finish = abort_state == ABORT_DRAIN && table_jobs == '0 && !write_busy;

  // Idle is sampled only after the units have seen the flush for a few cycles
  assign flush_step = abort_state == ABORT_FLUSH && flush_wait != FLUSH_SETTLE;

  // The count takes one write with a select. Two writes in exclusive states
  // would be joined by synthesis over an x.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_wait <= '0;
    end else if (abort_state == ABORT_IDLE || flush_step) begin
      flush_wait <= flush_step ? flush_wait + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_state <= ABORT_IDLE;
    end else begin
      case (abort_state)
        ABORT_IDLE: begin
          if (abort_start) begin
            abort_state <= ABORT_FLUSH;
          end
        end
        ABORT_FLUSH: begin
          if (flush_wait == FLUSH_SETTLE && units_jp_idle) begin
            abort_state <= ABORT_DRAIN;
          end
        end
        ABORT_DRAIN: begin
          if (abort_finish) begin
            abort_state <= ABORT_CLOSE;
          end
        end
        // The abort reads as running until the ENABLE clear and ABORT_DONE
        // registered from its finish take effect, so the three change at one edge
        ABORT_CLOSE: abort_state <= ABORT_IDLE;
        default: abort_state <= ABORT_IDLE;
      endcase
    end
  end

  assign jp_flush = abort_state == ABORT_FLUSH;

  // Events for the register file
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jp_regs_irq_set      <= '0;
      jp_regs_enable_clear <= 1'b0;
    end else begin
      jp_regs_irq_set[IRQ_JOB_DONE]   <= job_complete;
      jp_regs_irq_set[IRQ_JOB_ERROR]  <= job_complete && m_axi_wdata[3:0] != STATUS_OK;
      jp_regs_irq_set[IRQ_BUS_ERROR]  <= bus_error;
      jp_regs_irq_set[IRQ_ABORT_DONE] <= abort_finish;
      jp_regs_enable_clear            <= abort_finish | bus_error;
    end
  end

  assign jp_regs_ring_head = ring_head;
  assign jp_regs_busy      = table_jobs != '0;
  assign jp_regs_halted    = halted;
  assign jp_regs_aborting  = abort_state != ABORT_IDLE;
  assign jp_regs_jobs      = table_jobs;

endmodule
