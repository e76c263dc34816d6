// Register file and job processor test against a reference written from the interface chapter
module tb_job_proc;
  import dsd_pkg::*;
  import job_proc_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MEM_WORDS = 4096;
  localparam logic [31:0] RING_BASE = 32'h0000_4000;
  localparam int MAX_RING = 64;
  localparam int BAD_KINDS = 28;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Descriptor fields as software writes them
  typedef struct {
    int unsigned seq;
    int unsigned nt;
    int unsigned ns;
    int unsigned ni;
    int unsigned nr;
    int unsigned order;
    int unsigned modulation[4];
    int unsigned cand[2];
    int unsigned sym_first;
    int unsigned sym_count;
    int unsigned prb_first;
    int unsigned prb_count;
    int unsigned t1;
    int unsigned b[4];
    int unsigned llr_scale;
    int unsigned lmax;
    int unsigned vote_n;
    int unsigned vbias;
    int unsigned group_prbs;
    int unsigned apri;
    int unsigned apri_scale;
  } fields_t;

  // One run of a descriptor through the block
  typedef struct {
    bit          reject;
    int          slot;
    status_e     in_code;
    bit          in_sent;
    longint      in_cycle;
    bit          pack_sent;
    longint      pack_cycle;
    int unsigned output_res;
    int unsigned erased_res;
    longint      offer_cycle;
  } job_t;

  typedef struct {
    int     index;
    int     slot;
    longint due;
  } pack_t;

  logic                        clk;
  logic                        rst_n;
  int                          seed;
  longint                      cycle;
  int                          errors;

  // Register slave
  logic                        s_axil_awvalid;
  logic                        s_axil_awready;
  logic      [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic      [            2:0] s_axil_awprot;
  logic                        s_axil_wvalid;
  logic                        s_axil_wready;
  logic      [AXIL_DATA_W-1:0] s_axil_wdata;
  logic      [            3:0] s_axil_wstrb;
  logic                        s_axil_bvalid;
  logic                        s_axil_bready;
  logic      [            1:0] s_axil_bresp;
  logic                        s_axil_arvalid;
  logic                        s_axil_arready;
  logic      [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic      [            2:0] s_axil_arprot;
  logic                        s_axil_rvalid;
  logic                        s_axil_rready;
  logic      [AXIL_DATA_W-1:0] s_axil_rdata;
  logic      [            1:0] s_axil_rresp;

  // Memory master
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic      [   AXI_ID_W-1:0] m_axi_arid;
  logic      [ AXI_ADDR_W-1:0] m_axi_araddr;
  logic      [            7:0] m_axi_arlen;
  logic      [            2:0] m_axi_arsize;
  logic      [            1:0] m_axi_arburst;
  logic      [            3:0] m_axi_arcache;
  logic      [            2:0] m_axi_arprot;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;
  logic      [   AXI_ID_W-1:0] m_axi_rid;
  logic      [ AXI_DATA_W-1:0] m_axi_rdata;
  logic      [            1:0] m_axi_rresp;
  logic                        m_axi_rlast;
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic      [   AXI_ID_W-1:0] m_axi_awid;
  logic      [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic      [            7:0] m_axi_awlen;
  logic      [            2:0] m_axi_awsize;
  logic      [            1:0] m_axi_awburst;
  logic      [            3:0] m_axi_awcache;
  logic      [            2:0] m_axi_awprot;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic      [ AXI_DATA_W-1:0] m_axi_wdata;
  logic      [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic      [   AXI_ID_W-1:0] m_axi_bid;
  logic      [            1:0] m_axi_bresp;

  // Between the register file and the job processor
  logic                        regs_jp_enable;
  logic                        regs_jp_abort;
  logic      [ AXI_ADDR_W-1:6] regs_jp_ring_base;
  logic      [ RING_IDX_W-1:0] regs_jp_ring_size;
  logic      [ RING_IDX_W-1:0] regs_jp_ring_tail;
  logic      [ ILL_COND_W-1:0] regs_qr_ill_cond;
  logic      [  TIMEOUT_W-1:0] regs_inbuf_timeout;
  logic                        regs_health_clear;
  logic      [ RING_IDX_W-1:0] jp_regs_ring_head;
  logic                        jp_regs_busy;
  logic                        jp_regs_halted;
  logic                        jp_regs_aborting;
  status_e                     jp_regs_last_code;
  logic      [            1:0] jp_regs_jobs;
  logic      [      IRQ_W-1:0] jp_regs_irq_set;
  logic                        jp_regs_enable_clear;
  logic                        irq;

  // Job table and units
  job_cfg_t  [  NUM_SLOTS-1:0] jp_cfg;
  apri_cfg_t [  NUM_SLOTS-1:0] jp_apri_cfg;
  logic                        jp_flush;
  logic                        jp_inbuf_valid;
  logic                        inbuf_jp_ready;
  logic      [     SLOT_W-1:0] jp_inbuf_slot;
  logic                        inbuf_jp_done_valid;
  in_done_t                    inbuf_jp_done;
  logic                        pack_jp_done_valid;
  out_done_t                   pack_jp_done;
  logic                        units_jp_idle;
  logic                        jp_inbuf_discard;
  logic                        jp_inbuf_drop;

  // Ring as software keeps it
  fields_t                     ring_fields           [MAX_RING];
  int                          ring_size;
  int                          sw_tail;
  int                          next_seq;

  // Reference state
  job_t                        jobs                  [int];
  int                          expect_head;
  int                          expect_offer;
  logic      [      IRQ_W-1:0] expect_irq;
  status_e                     expect_last_code;
  bit                          write_failed;
  bit                          expect_halt;
  bit                          abort_active;
  longint                      abort_cycle;
  int                          abort_completions;
  int                          abort_min_completions;
  int                          completions;
  int                          aborted_jobs;
  int                          own_code_in_abort;
  bit                          was_aborting;
  bit                          was_halted;
  bit                          was_busy;

  // Stand-in settings
  int                          inbuf_ready_pct;
  int                          input_cycles_min;
  int                          input_cycles_max;
  int                          pack_delay_min;
  int                          pack_delay_max;
  int                          error_code_pct;
  bit                          forced_input_code_on;
  status_e                     forced_input_code;
  int                          nr_outcomes           [       4] [16];
  int                          axil_delay_max;

  // Input buffer and packer stand-ins
  bit                          inbuf_busy;
  int                          inbuf_index;
  int                          inbuf_slot;
  int                          inbuf_left;
  pack_t                       pack_queue            [       $];
  longint                      pack_last_due;
  longint                      last_input_end;
  int                          offer_gap_max;
  int                          offer_gap_count;
  bit                          measure_gap;

  // W1C against an event
  bit                          lite_aw_seen;
  bit                          lite_w_seen;
  bit                          lite_write_now;
  logic      [AXIL_ADDR_W-1:0] lite_write_addr;
  logic      [AXIL_DATA_W-1:0] lite_write_data;
  bit                          w1c_collision;
  int                          w1c_collisions;
  longint                      lite_ar_cycle;
  longint                      lite_write_cycle;

  // Abort written around a status acknowledge
  longint                      status_b_cycle;
  longint                      abort_write_cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_job_proc: watchdog expired at cycle %0d", cycle);
    end
  end

  // Health counters: a fixed pattern behind the window, and fetch errors seen
  logic [HEALTH_WORDS_ITERATIVE-1:0][AXIL_DATA_W-1:0] health_regs_counters;
  logic jp_health_fetch_error;
  int fetch_error_pulses;
  int fetch_errors_injected;

  dsd_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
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
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .regs_jp_enable      (regs_jp_enable),
      .regs_jp_abort       (regs_jp_abort),
      .regs_jp_ring_base   (regs_jp_ring_base),
      .regs_jp_ring_size   (regs_jp_ring_size),
      .regs_jp_ring_tail   (regs_jp_ring_tail),
      .regs_qr_ill_cond    (regs_qr_ill_cond),
      .regs_inbuf_timeout  (regs_inbuf_timeout),
      .regs_health_clear   (regs_health_clear),
      .jp_regs_ring_head   (jp_regs_ring_head),
      .jp_regs_busy        (jp_regs_busy),
      .jp_regs_halted      (jp_regs_halted),
      .jp_regs_aborting    (jp_regs_aborting),
      .jp_regs_last_code   (jp_regs_last_code),
      .jp_regs_jobs        (jp_regs_jobs),
      .jp_regs_irq_set     (jp_regs_irq_set),
      .jp_regs_enable_clear(jp_regs_enable_clear),
      .health_regs_counters(health_regs_counters),
      .irq                 (irq)
  );

  dsd_job_proc u_job_proc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .regs_jp_enable       (regs_jp_enable),
      .regs_jp_abort        (regs_jp_abort),
      .regs_jp_ring_base    (regs_jp_ring_base),
      .regs_jp_ring_size    (regs_jp_ring_size),
      .regs_jp_ring_tail    (regs_jp_ring_tail),
      .jp_regs_ring_head    (jp_regs_ring_head),
      .jp_regs_busy         (jp_regs_busy),
      .jp_regs_halted       (jp_regs_halted),
      .jp_regs_aborting     (jp_regs_aborting),
      .jp_regs_last_code    (jp_regs_last_code),
      .jp_regs_jobs         (jp_regs_jobs),
      .jp_regs_irq_set      (jp_regs_irq_set),
      .jp_regs_enable_clear (jp_regs_enable_clear),
      .jp_cfg               (jp_cfg),
      .jp_apri_cfg          (jp_apri_cfg),
      .jp_flush             (jp_flush),
      .jp_inbuf_valid       (jp_inbuf_valid),
      .inbuf_jp_ready       (inbuf_jp_ready),
      .jp_inbuf_slot        (jp_inbuf_slot),
      .inbuf_jp_done_valid  (inbuf_jp_done_valid),
      .inbuf_jp_done        (inbuf_jp_done),
      .pack_jp_done_valid   (pack_jp_done_valid),
      .pack_jp_done         (pack_jp_done),
      .units_jp_idle        (units_jp_idle),
      .jp_inbuf_discard     (jp_inbuf_discard),
      .jp_inbuf_drop        (jp_inbuf_drop),
      .jp_health_fetch_error(jp_health_fetch_error)
  );

  function automatic logic [31:0] counter_pattern(input int index);
    return 32'hC0DE_0000 | 32'(index * 257 + 1);
  endfunction

  always_comb begin
    for (int index = 0; index < HEALTH_WORDS_ITERATIVE; index++) begin
      health_regs_counters[index] = counter_pattern(index);
    end
  end

  initial begin
    fetch_error_pulses    = 0;
    fetch_errors_injected = 0;
  end

  always @(posedge clk) begin
    if (rst_n && jp_health_fetch_error) begin
      fetch_error_pulses++;
    end
  end

  job_axi_mem #(
      .WORDS(MEM_WORDS)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // ---------------------------------------------------------------------------
  // Reference: descriptor fields, checks and decode

  function automatic void fail(input string message);
    errors++;
    $error("tb_job_proc: cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic int ring_next(input int index);
    return (index + 1 == ring_size) ? 0 : index + 1;
  endfunction

  function automatic fields_t random_good();
    fields_t f;
    f.seq = next_seq & 16'hFFFF;
    f.nt = $urandom_range(1, 4);
    f.ns = f.nt;
    f.ni = 0;
    f.nr = $urandom_range(1);
    f.order = $urandom_range(1);
    for (int layer = 0; layer < 4; layer++) begin
      f.modulation[layer] = $urandom_range(3);
      f.b[layer] = (layer < int'(f.nt)) ? $urandom_range(1, 8) : $urandom_range(15);
    end
    f.cand[0] = $urandom_range(15);
    f.cand[1] = $urandom_range(15);
    f.sym_first = $urandom_range(13);
    f.sym_count = $urandom_range(1, 14 - f.sym_first);
    f.prb_first = $urandom_range(272);
    f.prb_count = $urandom_range(1, 273 - f.prb_first);
    f.t1 = $urandom_range(f.nt, 255);
    f.llr_scale = $urandom_range(1, 255);
    f.lmax = $urandom_range(1, 65535);
    f.vote_n = $urandom_range(255);
    f.vbias = $urandom_range(255);
    f.group_prbs = $urandom_range(511);
    // APRI_SCALE of a plain job is anything, zero included
    f.apri = $urandom_range(1);
    f.apri_scale = (f.apri != 0) ? $urandom_range(1, 255) : $urandom_range(255) * $urandom_range(1);
    return f;
  endfunction

  // A valid interference descriptor, which kinds 6 and 21 to 24 break
  function automatic fields_t interference_base(input fields_t good);
    fields_t f;
    f = good;
    f.nt = 3;
    f.ns = 2;
    f.ni = 1;
    f.cand[0] = 4'b0110;
    f.vote_n = 16;
    f.group_prbs = 4;
    f.t1 = 255;
    f.b = '{2, 2, 2, 2};
    return f;
  endfunction

  // One field broken at a time; kinds at or above BAD_KINDS stay valid
  function automatic fields_t with_fault(input fields_t good, input int kind);
    fields_t f;
    f = good;
    case (kind)
      0: begin
        f.nt = 0;
        f.ns = 0;
      end
      1: begin
        f.nt = $urandom_range(5, 7);
        f.ns = f.nt;
        f.t1 = 255;
        f.b  = '{3, 3, 3, 3};
      end
      2:  f.ns = 0;
      3: begin
        f.nt = $urandom_range(1, 3);
        f.ns = f.nt + 1;
        f.t1 = 255;
        f.b  = '{3, 3, 3, 3};
      end
      4: begin
        f.nt = 4;
        f.ns = 1;
        f.ni = 3;
        f.t1 = 255;
      end
      5: begin
        f.nt = 4;
        f.ns = 2;
        f.ni = 0;
        f.t1 = 255;
        f.b  = '{1, 1, 1, 1};
      end
      6: begin
        f = interference_base(good);
        f.cand[0] = 4'b0100;
      end
      7: begin
        f.nt = 4;
        f.ns = 2;
        f.ni = 2;
        f.cand[0] = 4'b0011;
        f.cand[1] = 0;
        f.t1 = 255;
        f.b = '{2, 2, 2, 2};
      end
      8:  f.sym_first = $urandom_range(14, 15);
      9:  f.sym_count = 0;
      10: begin
        f.sym_first = 0;
        f.sym_count = 15;
      end
      11: begin
        f.sym_first = $urandom_range(1, 13);
        f.sym_count = 15 - f.sym_first;
      end
      12: f.prb_first = $urandom_range(273, 511);
      13: f.prb_count = 0;
      14: begin
        f.prb_first = 0;
        f.prb_count = $urandom_range(274, 511);
      end
      15: begin
        f.prb_first = $urandom_range(1, 272);
        f.prb_count = 274 - f.prb_first;
      end
      16: f.t1 = $urandom_range(0, f.nt - 1);
      17: f.b[$urandom_range(f.nt-1)] = 0;
      18: f.b[$urandom_range(f.nt-1)] = $urandom_range(9, 15);
      19: f.llr_scale = 0;
      20: f.lmax = 0;
      21: begin
        f = interference_base(good);
        f.vote_n = 0;
      end
      22: begin
        f = interference_base(good);
        f.vote_n = $urandom_range(65, 255);
      end
      23: begin
        f = interference_base(good);
        f.group_prbs = 0;
      end
      24: begin
        f = interference_base(good);
        f.group_prbs = $urandom_range(274, 511);
      end
      25: begin
        f.apri = 1;
        f.apri_scale = 0;
      end
      26: f.nr = 2;
      27: f.nr = 3;
      // Fields that are checked in interference mode or iterative jobs only, or unused levels
      28: begin
        f.vote_n = 0;
        f.group_prbs = 0;
        f.cand = '{0, 0};
      end
      29: begin
        f.nt = 2;
        f.ns = 2;
        f.t1 = 2;
        f.b  = '{8, 1, 0, 0};
      end
      30: begin
        f.sym_first = 13;
        f.sym_count = 1;
        f.prb_first = 272;
        f.prb_count = 1;
      end
      31: begin
        f.apri = 0;
        f.apri_scale = 0;
      end
      32: begin
        f.apri = 1;
        f.apri_scale = 255;
      end
      default: begin
        f.sym_first = 0;
        f.sym_count = 14;
        f.prb_first = 0;
        f.prb_count = 273;
        f.b = '{8, 8, 8, 8};
        f.nt = 4;
        f.ns = 4;
        f.t1 = 255;
      end
    endcase
    return f;
  endfunction

  function automatic int count_bits(input int unsigned value);
    int count;
    count = 0;
    for (int index = 0; index < 32; index++) begin
      count += int'(value[index]);
    end
    return count;
  endfunction

  // Counter levels i (root first): 1 to NT, or NI + 1 to NT with interferers
  function automatic bit counter_level(input fields_t f, input int level);
    return level > int'(f.ni) && level <= int'(f.nt);
  endfunction

  // The checks of the descriptor table
  function automatic bit reference_fields_ok(input fields_t f);
    bit ok;
    bit interference;
    interference = f.ni != 0;
    ok = f.nt >= 1 && f.nt <= 4;
    ok &= f.nr <= 1;
    ok &= f.ns >= 1 && f.ns <= f.nt;
    ok &= f.ni <= 2 && f.ns + f.ni == f.nt;
    for (int interferer = 0; interferer < 2; interferer++) begin
      if (interferer < int'(f.ni)) begin
        ok &= count_bits(f.cand[interferer] & 4'hF) >= 2;
      end
    end
    ok &= f.sym_first <= 13 && f.sym_count >= 1 && f.sym_count <= 14;
    ok &= f.sym_first + f.sym_count <= 14;
    ok &= f.prb_first <= 272 && f.prb_count >= 1 && f.prb_count <= 273;
    ok &= f.prb_first + f.prb_count <= 273;
    ok &= f.t1 >= f.nt && f.t1 <= 255;
    for (int level = 1; level <= 4; level++) begin
      if (counter_level(f, level)) begin
        ok &= f.b[level-1] >= 1 && f.b[level-1] <= 8;
      end
    end
    ok &= f.llr_scale != 0;
    ok &= f.lmax != 0;
    ok &= f.apri == 0 || f.apri_scale != 0;
    if (interference) begin
      ok &= f.vote_n >= 1 && f.vote_n <= 64;
      ok &= f.group_prbs >= 1 && f.group_prbs <= 273;
      if (ok) begin
        ok &= f.t1 + reference_t2(f) >= 2 * f.nt;
      end
    end
    return ok;
  endfunction

  function automatic bit reference_reject(input fields_t f);
    return !reference_fields_ok(f);
  endfunction

  function automatic int unsigned reference_t2(input fields_t f);
    int unsigned t2;
    t2 = 0;
    for (int level = 1; level <= 4; level++) begin
      if (counter_level(f, level)) begin
        t2 += f.b[level-1] * (f.nt + 1 - level);
      end
    end
    return t2;
  endfunction

  function automatic void write_word(input int index, input int word, input logic [31:0] value);
    int line;
    line = ((int'(RING_BASE) >> 4) + index * 4 + word / 4) & (MEM_WORDS - 1);
    u_mem.mem[line][32*(word%4)+:32] = value;
  endfunction

  function automatic logic [31:0] read_word(input int index, input int word);
    int line;
    line = ((int'(RING_BASE) >> 4) + index * 4 + word / 4) & (MEM_WORDS - 1);
    return u_mem.mem[line][32*(word%4)+:32];
  endfunction

  // Reserved bits are filled with noise, which the block must ignore
  function automatic void store_descriptor(input int index, input fields_t f);
    logic [31:0] word;
    word = $urandom;
    write_word(index, 0, {word[31:17], f.apri[0], f.seq[15:0]});
    word = $urandom & 32'h0000_E088;
    word |= f.nt[2:0] | (f.ns[2:0] << 4) | (f.ni[1:0] << 8) | (f.nr[1:0] << 10) |
        (f.order[0] << 12);
    for (int layer = 0; layer < 4; layer++) begin
      word |= f.modulation[layer][1:0] << (16 + 2 * layer);
    end
    word |= (f.cand[0][3:0] << 24) | (f.cand[1][3:0] << 28);
    write_word(index, 1, word);
    word = $urandom & 32'hFC00_0000;
    word |= f.sym_first[3:0] | (f.sym_count[3:0] << 4) | (f.prb_first[8:0] << 8) |
        (f.prb_count[8:0] << 17);
    write_word(index, 2, word);
    word = f.t1[7:0] | (f.llr_scale[7:0] << 24);
    for (int level = 0; level < 4; level++) begin
      word |= f.b[level][3:0] << (8 + 4 * level);
    end
    write_word(index, 3, word);
    write_word(index, 4, f.lmax[15:0] | (f.vote_n[7:0] << 16) | (f.vbias[7:0] << 24));
    word = $urandom & 32'hFF00_FE00;
    write_word(index, 5, word | (f.apri_scale[7:0] << 16) | f.group_prbs[8:0]);
    for (int w = 6; w < 16; w++) begin
      write_word(index, w, $urandom);
    end
  endfunction

  function automatic void check_cfg(input job_cfg_t cfg, input apri_cfg_t apri_cfg,
                                    input int index);
    fields_t f;
    bit reject;
    int unsigned t2;
    f = ring_fields[index];
    if (apri_cfg.iterative !== f.apri[0] ||
        apri_cfg.scale !== ((f.apri != 0) ? f.apri_scale[7:0] : 8'd0)) begin
      fail($sformatf(
           "job %0d: iterative %0b scale %0d, expected APRI %0d APRI_SCALE %0d",
           index,
           apri_cfg.iterative,
           apri_cfg.scale,
           f.apri,
           f.apri_scale
           ));
    end
    reject = reference_reject(f);
    if (cfg.reject !== reject) begin
      fail($sformatf("job %0d: reject %0b, expected %0b", index, cfg.reject, reject));
    end
    if (cfg.seq !== f.seq[15:0] || cfg.nt !== f.nt[2:0] || cfg.ns !== f.ns[2:0] ||
        cfg.ni !== f.ni[1:0] || cfg.order_modified !== (f.order[0] || f.ni != 0) ||
        cfg.sym_first !== f.sym_first[3:0] || cfg.sym_count !== f.sym_count[3:0] ||
        cfg.prb_first !== f.prb_first[8:0] || cfg.prb_count !== f.prb_count[8:0] ||
        cfg.t1 !== f.t1[7:0] || cfg.llr_scale !== f.llr_scale[7:0] ||
        cfg.lmax !== f.lmax[15:0] || cfg.vote_n !== f.vote_n[6:0] ||
        cfg.vbias !== f.vbias[7:0] || cfg.group_prbs !== f.group_prbs[8:0]) begin
      fail($sformatf("job %0d: decoded fields differ from the descriptor", index));
    end
    for (int layer = 0; layer < 4; layer++) begin
      if (cfg.mod[layer] !== f.modulation[layer][1:0] || cfg.b[layer] !== f.b[layer][3:0]) begin
        fail($sformatf("job %0d: MOD or B of layer %0d differs", index, layer));
      end
    end
    if (cfg.cand[0] !== f.cand[0][3:0] || cfg.cand[1] !== f.cand[1][3:0]) begin
      fail($sformatf("job %0d: CAND differs", index));
    end
    // Codes 2 and 3 are rejected and drain at NR = 8
    if (cfg.nr8 !== (f.nr != 0)) begin
      fail($sformatf("job %0d: nr8 %0b for NR code %0d", index, cfg.nr8, f.nr));
    end
    t2 = reference_t2(f);
    if (reference_fields_ok(f) && (int'(cfg.t2) != t2 || int'(cfg.cap) != f.t1 + t2)) begin
      fail($sformatf(
           "job %0d: t2 %0d cap %0d, expected %0d and %0d", index, cfg.t2, cfg.cap, t2, f.t1 + t2));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Input buffer and packer stand-ins

  function automatic status_e draw_input_code();
    if (forced_input_code_on) begin
      return forced_input_code;
    end
    if (!chance(error_code_pct)) begin
      return STATUS_OK;
    end
    case ($urandom_range(
        3
    ))
      0: return STATUS_LENGTH_ERROR;
      1: return STATUS_FRAMING_ERROR;
      2: return STATUS_NR_MISMATCH;
      default: return STATUS_INPUT_TIMEOUT;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inbuf_jp_ready      <= 1'b0;
      inbuf_jp_done_valid <= 1'b0;
      inbuf_jp_done       <= '0;
      pack_jp_done_valid  <= 1'b0;
      pack_jp_done        <= '0;
      units_jp_idle       <= 1'b0;
      inbuf_busy = 1'b0;
      pack_queue.delete();
      pack_last_due = 0;
    end else begin
      inbuf_jp_done_valid <= 1'b0;
      pack_jp_done_valid  <= 1'b0;

      // Job offers
      if (jp_inbuf_valid && inbuf_jp_ready) begin
        job_t job;
        if (inbuf_busy) begin
          fail("input buffer accepted a job during the previous job's input");
        end
        if (expect_offer == sw_tail) begin
          fail("a job was offered beyond RING_TAIL");
        end
        check_cfg(jp_cfg[jp_inbuf_slot], jp_apri_cfg[jp_inbuf_slot], expect_offer);
        job.reject         = reference_reject(ring_fields[expect_offer]);
        job.slot           = int'(jp_inbuf_slot);
        job.in_code        = draw_input_code();
        job.in_sent        = 1'b0;
        job.in_cycle       = 0;
        job.pack_sent      = 1'b0;
        job.pack_cycle     = 0;
        job.output_res     = 0;
        job.erased_res     = 0;
        job.offer_cycle    = cycle;
        jobs[expect_offer] = job;
        if (measure_gap && last_input_end > 0) begin
          if (int'(cycle - last_input_end) > offer_gap_max) begin
            offer_gap_max = int'(cycle - last_input_end);
          end
          offer_gap_count++;
        end
        inbuf_busy   = 1'b1;
        inbuf_index  = expect_offer;
        inbuf_slot   = int'(jp_inbuf_slot);
        inbuf_left   = $urandom_range(input_cycles_min, input_cycles_max);
        expect_offer = ring_next(expect_offer);
      end else if (inbuf_busy) begin
        if (jp_flush) begin
          // A started packet drains; the end may or may not be reported
          if (chance(30)) begin
            if (chance(50)) begin
              inbuf_jp_done_valid <= 1'b1;
              inbuf_jp_done.slot  <= SLOT_W'(inbuf_slot);
              inbuf_jp_done.code  <= jobs[inbuf_index].in_code;
              jobs[inbuf_index].in_sent  = 1'b1;
              jobs[inbuf_index].in_cycle = cycle;
            end
            inbuf_busy = 1'b0;
          end
        end else if (inbuf_left == 0) begin
          inbuf_jp_done_valid <= 1'b1;
          inbuf_jp_done.slot  <= SLOT_W'(inbuf_slot);
          inbuf_jp_done.code  <= jobs[inbuf_index].in_code;
          jobs[inbuf_index].in_sent = 1'b1;
          jobs[inbuf_index].in_cycle = cycle;
          last_input_end = cycle;
          if (!jobs[inbuf_index].reject) begin
            pack_t pack;
            pack.index = inbuf_index;
            pack.slot  = inbuf_slot;
            pack.due   = cycle + $urandom_range(pack_delay_min, pack_delay_max);
            if (pack.due <= pack_last_due) begin
              pack.due = pack_last_due + 1;
            end
            pack_last_due = pack.due;
            pack_queue.push_back(pack);
          end
          inbuf_busy = 1'b0;
        end else begin
          inbuf_left--;
        end
      end
      inbuf_jp_ready <= !inbuf_busy && chance(inbuf_ready_pct);

      // Packets close in job order; under flush they close early or vanish
      if (pack_queue.size() > 0) begin
        if (jp_flush ? chance(30) : cycle >= pack_queue[0].due) begin
          pack_t pack;
          pack = pack_queue.pop_front();
          if (!jp_flush || chance(50)) begin
            jobs[pack.index].pack_sent  = 1'b1;
            jobs[pack.index].pack_cycle = cycle;
            jobs[pack.index].output_res = $urandom;
            jobs[pack.index].erased_res = $urandom_range(jobs[pack.index].output_res);
            pack_jp_done_valid      <= 1'b1;
            pack_jp_done.slot       <= SLOT_W'(pack.slot);
            pack_jp_done.output_res <= jobs[pack.index].output_res;
            pack_jp_done.erased_res <= jobs[pack.index].erased_res;
            pack_jp_done.aborted    <= jp_flush;
          end
        end
      end

      // Idle is only looked at during a flush, so it is noise otherwise
      units_jp_idle <= jp_flush ? (!inbuf_busy && pack_queue.size() == 0) : chance(50);
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard: status writes in ring order, abort and halt bookkeeping

  function automatic void check_status_write(input write_t write);
    logic [31:0] expect_addr;
    job_status_t record;
    job_t job;
    status_e code;
    bit closed;
    expect_addr = RING_BASE + 32'(expect_head * 64 + 48);
    if (write.addr !== expect_addr) begin
      fail($sformatf(
           "status write at %h, expected %h (job %0d)", write.addr, expect_addr, expect_head));
      return;
    end
    if (write_failed) begin
      fail("status written after a failed status write, before the restart");
    end
    if (write.resp != 2'b00) begin
      write_failed = 1'b1;
      expect_halt = 1'b1;
      expect_irq[IRQ_BUS_ERROR] = 1'b1;
      return;
    end
    record = job_status_t'(write.data);
    if (!jobs.exists(expect_head)) begin
      if (!abort_active) begin
        fail($sformatf("job %0d completed without being offered", expect_head));
      end
      job.reject     = reference_reject(ring_fields[expect_head]);
      job.in_sent    = 1'b0;
      job.pack_sent  = 1'b0;
      job.output_res = 0;
      job.erased_res = 0;
      job.in_code    = STATUS_OK;
    end else begin
      job = jobs[expect_head];
    end
    closed = job.reject ? job.in_sent && job.in_cycle + 1 <= abort_cycle :
        job.pack_sent && job.pack_cycle + 1 <= abort_cycle;
    if (abort_active && !closed) begin
      code = STATUS_ABORTED;
      aborted_jobs++;
    end else begin
      if (!job.in_sent || (!job.reject && !job.pack_sent)) begin
        fail($sformatf("job %0d completed before its input and packet ended", expect_head));
      end
      code = job.reject ? STATUS_FIELD_ERROR : job.in_code;
      if (abort_active) begin
        own_code_in_abort++;
      end
      nr_outcomes[ring_fields[expect_head].nr%4][record.code]++;
    end
    if (record.code !== code || record.done !== 1'b1 ||
        record.seq !== ring_fields[expect_head].seq[15:0] ||
        record.output_res !== (job.pack_sent ? job.output_res : 0) ||
        record.erased_res !== (job.pack_sent ? job.erased_res : 0) || record.reserved !== '0 ||
        record.reserved_flags !== '0 || record.reserved_code !== '0) begin
      fail($sformatf(
           "job %0d: status %h, expected code %0d seq %h",
           expect_head,
           write.data,
           code,
           ring_fields[expect_head].seq[15:0]
           ));
    end
    if (abort_active) begin
      abort_completions++;
    end
    expect_irq[IRQ_JOB_DONE] = 1'b1;
    if (code != STATUS_OK) begin
      expect_irq[IRQ_JOB_ERROR] = 1'b1;
    end
    expect_last_code = code;
    jobs.delete(expect_head);
    expect_head = ring_next(expect_head);
    completions++;
  endfunction

  function automatic int offered_open();
    int count;
    count = 0;
    foreach (jobs[index]) begin
      count++;
    end
    return count;
  endfunction

  function automatic int closed_open();
    int count;
    count = 0;
    foreach (jobs[index]) begin
      if (jobs[index].reject ? jobs[index].in_sent : jobs[index].pack_sent) count++;
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      while (u_mem.writes.size() > 0) begin
        check_status_write(u_mem.writes.pop_front());
      end

      // An abort counts when the table holds a job on either side of the
      // edge that completes the CTRL write, which is the edge before the
      // pulse. Jobs the input buffer has taken are known to be there;
      // unoffered ones only STATUS.BUSY can tell.
      if (regs_jp_abort && !abort_active && !was_aborting && offered_open() > 0 &&
          !jp_regs_busy) begin
        fail("STATUS.BUSY is low with an offered job open");
      end
      if (regs_jp_abort && !abort_active && !was_aborting && (jp_regs_busy || was_busy)) begin
        abort_active          = 1'b1;
        abort_cycle           = cycle;
        abort_completions     = 0;
        abort_min_completions = offered_open();
      end

      // Abort done: the jobs left were discarded and are fetched again
      if (was_aborting && !jp_regs_aborting) begin
        if (!abort_active) begin
          fail("an abort ran that the reference did not expect");
        end
        if (abort_completions < abort_min_completions || abort_completions > 2) begin
          fail($sformatf(
               "%0d jobs completed in the abort, %0d were in the table",
               abort_completions,
               abort_min_completions
               ));
        end
        abort_active = 1'b0;
        expect_irq[IRQ_ABORT_DONE] = 1'b1;
        jobs.delete();
        expect_offer = expect_head;
      end

      // Restart after a halt
      if (was_halted && !jp_regs_halted) begin
        if (offered_open() != 0 && !write_failed) begin
          fail("ring restarted while jobs were in the table");
        end
        write_failed = 1'b0;
        expect_halt  = 1'b0;
        jobs.delete();
        expect_offer = expect_head;
      end

      was_aborting = jp_regs_aborting;
      was_halted   = jp_regs_halted;
      was_busy     = jp_regs_busy;
    end else begin
      was_aborting = 1'b0;
      was_halted   = 1'b0;
      was_busy     = 1'b0;
    end
  end

  // Input release after a failed status write: from the first cycle in which
  // the halted table is empty, outside an abort, the held input is discarded,
  // and beats are dropped while CTRL.ENABLE reads 0
  int release_cycles;
  int drop_cycles;
  int discard_enabled_cycles;
  int fetch_halt_cycles;

  always @(posedge clk) begin
    bit expect_release;
    if (rst_n) begin
      expect_release = write_failed && jp_regs_halted && !jp_regs_busy && !jp_regs_aborting;
      if (jp_inbuf_discard !== expect_release) begin
        fail($sformatf("input discard %b, expected %b", jp_inbuf_discard, expect_release));
      end
      if (jp_inbuf_drop !== (expect_release && !regs_jp_enable)) begin
        fail($sformatf(
             "input drop %b, expected %b with CTRL.ENABLE %b",
             jp_inbuf_drop,
             expect_release && !regs_jp_enable,
             regs_jp_enable
             ));
      end
      release_cycles += int'(expect_release);
      drop_cycles += int'(expect_release && !regs_jp_enable);
      discard_enabled_cycles += int'(expect_release && regs_jp_enable);
      fetch_halt_cycles += int'(jp_regs_halted && !write_failed && !jp_regs_busy);
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver

  always @(posedge clk) begin
    lite_write_now = 1'b0;
    if (!rst_n) begin
      lite_aw_seen = 1'b0;
      lite_w_seen  = 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        lite_aw_seen    = 1'b1;
        lite_write_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        lite_w_seen     = 1'b1;
        lite_write_data = s_axil_wdata;
      end
      if (lite_aw_seen && lite_w_seen) begin
        lite_write_now   = 1'b1;
        lite_write_cycle = cycle;
        lite_aw_seen     = 1'b0;
        lite_w_seen      = 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        lite_ar_cycle = cycle;
      end
      if (lite_write_now && lite_write_addr == REG_CTRL && lite_write_data[1]) begin
        abort_write_cycle = cycle;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        status_b_cycle = cycle;
      end
      if (lite_write_now && lite_write_addr == REG_IRQ_STATUS && lite_write_data[IRQ_JOB_DONE] &&
          jp_regs_irq_set[IRQ_JOB_DONE]) begin
        w1c_collision = 1'b1;
      end
    end
  end

  task automatic lite_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    int aw_delay;
    int w_delay;
    int step;
    bit aw_done;
    bit w_done;
    aw_delay = $urandom_range(axil_delay_max);
    w_delay  = $urandom_range(axil_delay_max);
    aw_done  = 1'b0;
    w_done   = 1'b0;
    step     = 0;
    s_axil_awaddr <= addr;
    s_axil_wdata  <= data;
    s_axil_wstrb  <= strb;
    while (!(aw_done && w_done)) begin
      s_axil_awvalid <= !aw_done && step >= aw_delay;
      s_axil_wvalid  <= !w_done && step >= w_delay;
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      step++;
    end
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    do begin
      s_axil_bready <= chance(70);
      @(posedge clk);
    end while (!(s_axil_bvalid && s_axil_bready));
    if (s_axil_bresp != 2'b00) begin
      fail("AXI4-Lite write response not OKAY");
    end
    s_axil_bready <= 1'b0;
  endtask

  task automatic lite_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    int step;
    int ar_delay;
    ar_delay = $urandom_range(axil_delay_max);
    step = 0;
    s_axil_araddr <= addr;
    do begin
      s_axil_arvalid <= step >= ar_delay;
      @(posedge clk);
      step++;
    end while (!(s_axil_arvalid && s_axil_arready));
    s_axil_arvalid <= 1'b0;
    do begin
      s_axil_rready <= chance(70);
      @(posedge clk);
    end while (!(s_axil_rvalid && s_axil_rready));
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00) begin
      fail("AXI4-Lite read response not OKAY");
    end
    s_axil_rready <= 1'b0;
  endtask

  task automatic lite_expect(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] mask,
                             input logic [31:0] value, input string what);
    logic [31:0] data;
    lite_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("%s: read %h, expected %h under mask %h", what, data, value, mask));
    end
  endtask

  // Write and read of one register, all three channels presented together
  task automatic lite_write_read(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                                 output logic [31:0] read_data);
    bit aw_done;
    bit w_done;
    bit ar_done;
    s_axil_awaddr  <= addr;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_araddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_arvalid <= 1'b1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    ar_done = 1'b0;
    while (!(aw_done && w_done && ar_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      if (s_axil_arvalid && s_axil_arready) ar_done = 1'b1;
      s_axil_awvalid <= !aw_done;
      s_axil_wvalid  <= !w_done;
      s_axil_arvalid <= !ar_done;
    end
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    @(posedge clk);
    while (!s_axil_bvalid || !s_axil_rvalid) begin
      @(posedge clk);
    end
    read_data = s_axil_rdata;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    @(posedge clk);
    if (lite_ar_cycle != lite_write_cycle) begin
      fail("the read and write of one register did not meet in one cycle");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenario helpers

  task automatic reset_block(input int low_cycles);
    #2;
    rst_n = 1'b0;
    repeat (low_cycles) @(posedge clk);
    // Every ready and valid output is low while the reset is held
    if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
        m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready ||
        jp_inbuf_valid || jp_flush || jp_inbuf_discard || jp_inbuf_drop || irq) begin
      fail("a ready or valid output is high in reset");
    end
    jobs.delete();
    expect_head      = 0;
    expect_offer     = 0;
    sw_tail          = 0;
    expect_irq       = '0;
    expect_last_code = STATUS_OK;
    write_failed     = 1'b0;
    expect_halt      = 1'b0;
    abort_active     = 1'b0;
    abort_cycle      = 64'h7FFF_FFFF_FFFF_FFFF;
    u_mem.read_error.delete();
    u_mem.write_error.delete();
    u_mem.writes.delete();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_rready  <= 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic setup_ring(input int size);
    ring_size = size;
    lite_write(REG_RING_BASE, RING_BASE);
    lite_write(REG_RING_SIZE, 32'(size));
    lite_write(REG_IRQ_ENABLE, 32'hF);
  endtask

  // Software may fill the ring up to one short of RING_HEAD
  task automatic post_job(input fields_t f);
    int used;
    do begin
      used = sw_tail - expect_head;
      if (used < 0) used += ring_size;
      if (used >= ring_size - 1) @(posedge clk);
    end while (used >= ring_size - 1);
    f.seq = next_seq & 16'hFFFF;
    next_seq++;
    ring_fields[sw_tail] = f;
    store_descriptor(sw_tail, f);
    sw_tail = ring_next(sw_tail);
    lite_write(REG_RING_TAIL, 32'(sw_tail));
  endtask

  task automatic wait_ring_idle(input int limit);
    int waited;
    waited = 0;
    while ((expect_head != sw_tail || jp_regs_busy || jp_regs_aborting) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("ring did not drain: head %0d tail %0d", expect_head, sw_tail));
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check_and_clear_irq(input string what);
    lite_expect(REG_IRQ_STATUS, 32'hF, 32'(expect_irq), {what, ": IRQ_STATUS"});
    if (irq !== |expect_irq) begin
      fail($sformatf("%s: irq pin %0b", what, irq));
    end
    lite_write(REG_IRQ_STATUS, 32'hF);
    expect_irq = '0;
    lite_expect(REG_IRQ_STATUS, 32'hF, 32'h0, {what, ": IRQ_STATUS after clear"});
  endtask

  task automatic set_traffic(input int stall_pct);
    u_mem.ar_stall_pct = stall_pct;
    u_mem.r_stall_pct  = stall_pct;
    u_mem.aw_stall_pct = stall_pct;
    u_mem.w_stall_pct  = stall_pct;
    u_mem.b_stall_pct  = stall_pct;
    u_mem.b_delay_max  = stall_pct / 10;
    inbuf_ready_pct    = 100 - stall_pct / 2;
    axil_delay_max     = stall_pct / 20;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  task automatic run_wrap();
    setup_ring(5);
    lite_write(REG_CTRL, 32'h1);
    for (int job = 0; job < 23; job++) begin
      post_job(chance(20) ? with_fault(random_good(), $urandom_range(BAD_KINDS - 1)
               ) : random_good());
    end
    wait_ring_idle(20000);
    lite_expect(REG_RING_HEAD, 32'hFFFF, 32'(expect_head), "RING_HEAD after wrap");
    lite_expect(REG_RING_TAIL, 32'hFFFF_FFFF, 32'(sw_tail), "RING_TAIL after wrap");
    lite_expect(REG_STATUS, 32'h3F7, {22'd0, 2'd0, 4'(expect_last_code), 4'd0},
                "STATUS after wrap");
    check_and_clear_irq("wrap");
  endtask

  task automatic run_field_checks();
    setup_ring(16);
    lite_write(REG_CTRL, 32'h1);
    for (int kind = 0; kind < BAD_KINDS + 6; kind++) begin
      fields_t f;
      f = with_fault(random_good(), kind);
      if (reference_reject(f) != (kind < BAD_KINDS)) begin
        fail($sformatf("testbench: fault kind %0d does not give the intended verdict", kind));
      end
      post_job(f);
      if (chance(50)) begin
        post_job(random_good());
      end
    end
    wait_ring_idle(40000);
    check_and_clear_irq("field checks");
  endtask

  // Every NR code, valid or not, against input codes that include
  // NR_MISMATCH, then one NR_MISMATCH job alone so that LAST_CODE shows it
  task automatic run_nr_checks();
    setup_ring(16);
    lite_write(REG_CTRL, 32'h1);
    error_code_pct = 50;
    for (int job = 0; job < 40; job++) begin
      fields_t f;
      f = random_good();
      f.nr = job % 4;
      post_job(f);
    end
    wait_ring_idle(40000);
    check_and_clear_irq("NR codes");
    error_code_pct = 20;
    for (int nr = 0; nr < 2; nr++) begin
      fields_t f;
      f = random_good();
      f.nr = nr;
      forced_input_code_on = 1'b1;
      forced_input_code = STATUS_NR_MISMATCH;
      post_job(f);
      wait_ring_idle(20000);
      forced_input_code_on = 1'b0;
      lite_expect(REG_STATUS, 32'h3F7, {22'd0, 2'd0, 4'(STATUS_NR_MISMATCH), 4'd0},
                  "STATUS after an NR_MISMATCH job");
      check_and_clear_irq("NR_MISMATCH job");
    end
  endtask

  // Two to four candidate modulations
  function automatic int unsigned random_candidates();
    int unsigned candidates;
    int bits;
    bits = 0;
    while (bits < 2) begin
      candidates = $urandom_range(15);
      bits = count_bits(candidates);
    end
    return candidates;
  endfunction

  // A random interference descriptor that passes every check
  function automatic fields_t random_interference();
    fields_t f;
    f = random_good();
    f.nt = $urandom_range(2, 4);
    f.ni = $urandom_range(1, (f.nt > 2) ? 2 : 1);
    f.ns = f.nt - f.ni;
    for (int interferer = 0; interferer < 2; interferer++) begin
      f.cand[interferer] = random_candidates();
    end
    for (int level = 1; level <= 4; level++) begin
      f.b[level-1] = counter_level(f, level) ? $urandom_range(1, 8) : $urandom_range(15);
    end
    f.t1 = $urandom_range(2 * f.nt, 255);
    f.vote_n = $urandom_range(1, 64);
    f.group_prbs = $urandom_range(1, 273);
    return f;
  endfunction

  // Interference cases, each with the verdict of the field checks
  function automatic fields_t interference_case(input int kind, output bit fields_ok);
    fields_t f;
    f = random_interference();
    fields_ok = 1'b1;
    case (kind)
      // ORDER, interferer MOD and B entries, and the unused CAND are ignored
      0: begin
        f.nt = 4;
        f.ns = 2;
        f.ni = 2;
        f.order = 0;
        f.b = '{0, 15, 3, 5};
      end
      1: begin
        f.nt = 3;
        f.ns = 2;
        f.ni = 1;
        f.cand[1] = 0;
        f.b = '{0, 2, 2, 0};
      end
      // The smallest budgets: T1 + T2 = 2 NT
      2: begin
        f.nt = 4;
        f.ns = 2;
        f.ni = 2;
        f.t1 = 5;
        f.b  = '{9, 0, 1, 1};
      end
      3: begin
        f.nt = 2;
        f.ns = 1;
        f.ni = 1;
        f.t1 = 2;
        f.b  = '{0, 2, 0, 0};
      end
      4: begin
        f.nt = 3;
        f.ns = 1;
        f.ni = 2;
        f.t1 = 3;
        f.b  = '{0, 0, 3, 0};
      end
      // Four candidates and the largest window and group
      5: begin
        f.nt = 4;
        f.ns = 3;
        f.ni = 1;
        f.cand[0] = 4'hF;
        f.vote_n = 64;
        f.group_prbs = 273;
        // Levels 2 to 4 are counter levels now, whatever NT was drawn
        for (int level = 2; level <= 4; level++) f.b[level-1] = $urandom_range(1, 8);
      end
      // One candidate only
      6: begin
        f.ni = 1;
        f.ns = f.nt - 1;
        f.cand[0] = 4'b1 << $urandom_range(3);
        fields_ok = 1'b0;
      end
      7: begin
        f.nt = 4;
        f.ns = 2;
        f.ni = 2;
        f.cand[1] = $urandom_range(1) ? 0 : 4'b1 << $urandom_range(3);
        fields_ok = 1'b0;
      end
      // T1 + T2 one short of 2 NT, with T1 >= NT
      8: begin
        f.nt = 4;
        f.ns = 2;
        f.ni = 2;
        f.t1 = 4;
        f.b = '{8, 8, 1, 1};
        fields_ok = 1'b0;
      end
      9: begin
        f.nt = 2;
        f.ns = 1;
        f.ni = 1;
        f.t1 = 2;
        f.b = '{8, 1, 0, 0};
        fields_ok = 1'b0;
      end
      // B of a desired level out of range
      10: begin
        f.nt = 4;
        f.ns = 3;
        f.ni = 1;
        f.b[$urandom_range(1, 3)] = 0;
        fields_ok = 1'b0;
      end
      11: begin
        f.nt = 3;
        f.ns = 1;
        f.ni = 2;
        f.b[2] = $urandom_range(9, 15);
        fields_ok = 1'b0;
      end
      // T1 below NT even with a large T2
      12: begin
        f.nt = 3;
        f.ns = 2;
        f.ni = 1;
        f.t1 = 2;
        f.b = '{1, 8, 8, 1};
        fields_ok = 1'b0;
      end
      default: ;
    endcase
    return f;
  endfunction

  task automatic run_interference_checks();
    setup_ring(16);
    lite_write(REG_CTRL, 32'h1);
    for (int kind = 0; kind < 16; kind++) begin
      fields_t f;
      bit fields_ok;
      f = interference_case(kind, fields_ok);
      if (reference_fields_ok(f) != fields_ok) begin
        fail($sformatf("testbench: interference case %0d does not give the intended verdict", kind
             ));
      end
      post_job(f);
      if (chance(50)) begin
        post_job(random_good());
      end
    end
    wait_ring_idle(40000);
    check_and_clear_irq("interference checks");
  endtask

  task automatic run_fetch_error(input logic [1:0] resp);
    int victim;
    int skip;
    int pulses_before;
    pulses_before = fetch_error_pulses;
    fetch_errors_injected++;
    skip   = $urandom_range(0, 3);
    victim = sw_tail;
    for (int step = 0; step < skip; step++) victim = ring_next(victim);
    u_mem.read_error[RING_BASE+32'(victim*64)] = resp;
    for (int job = 0; job < skip + 4; job++) begin
      post_job(random_good());
    end
    // Jobs ahead of the failed descriptor finish; the ring stops on it
    while (!jp_regs_halted) @(posedge clk);
    expect_irq[IRQ_BUS_ERROR] = 1'b1;
    while (jp_regs_busy) @(posedge clk);
    repeat (20) @(posedge clk);
    if (fetch_error_pulses - pulses_before != 1) begin
      fail($sformatf(
           "%0d fetch error events for one failed fetch", fetch_error_pulses - pulses_before));
    end
    if (expect_head != victim) begin
      fail($sformatf("after a fetch error the head is %0d, expected %0d", expect_head, victim));
    end
    lite_expect(REG_RING_HEAD, 32'hFFFF, 32'(victim), "RING_HEAD after a fetch error");
    lite_expect(REG_STATUS, 32'h3, 32'h2, "STATUS.HALTED after a fetch error");
    lite_expect(REG_CTRL, 32'h1, 32'h0, "CTRL.ENABLE after a fetch error");
    check_and_clear_irq("fetch error");
    lite_write(REG_CTRL, 32'h1);
    wait_ring_idle(20000);
    lite_expect(REG_STATUS, 32'h3, 32'h0, "STATUS after the restart");
    check_and_clear_irq("fetch error restart");
  endtask

  task automatic run_write_error(input logic [1:0] resp);
    int victim;
    int skip;
    skip   = $urandom_range(0, 2);
    victim = sw_tail;
    for (int step = 0; step < skip; step++) victim = ring_next(victim);
    u_mem.write_error[RING_BASE+32'(victim*64+48)] = resp;
    for (int job = 0; job < skip + 4; job++) begin
      post_job(random_good());
    end
    while (!jp_regs_halted) @(posedge clk);
    while (jp_regs_busy) @(posedge clk);
    repeat (20) @(posedge clk);
    if (expect_head != victim) begin
      fail($sformatf("after a write error the head is %0d, expected %0d", expect_head, victim));
    end
    lite_expect(REG_RING_HEAD, 32'hFFFF, 32'(victim), "RING_HEAD after a write error");
    lite_expect(REG_STATUS, 32'h3, 32'h2, "STATUS.HALTED after a write error");
    check_and_clear_irq("write error");
    lite_write(REG_CTRL, 32'h1);
    wait_ring_idle(20000);
    check_and_clear_irq("write error restart");
  endtask

  // CTRL.ENABLE written again while the jobs behind the failed status write
  // still run: the held input is discarded when the table empties, and
  // nothing is dropped
  task automatic run_write_error_early_enable();
    int victim;
    int discards_before;
    int drops_before;
    discards_before = discard_enabled_cycles;
    drops_before = drop_cycles;
    input_cycles_min = 150;
    input_cycles_max = 250;
    victim = sw_tail;
    u_mem.write_error[RING_BASE+32'(victim*64+48)] = RESP_SLVERR;
    for (int job = 0; job < 3; job++) begin
      post_job(random_good());
    end
    while (!jp_regs_halted) @(posedge clk);
    while (regs_jp_enable) @(posedge clk);
    repeat (2) @(posedge clk);
    if (!jp_regs_busy) begin
      fail("early enable: the table was empty before ENABLE could be written");
    end
    lite_write(REG_CTRL, 32'h1);
    wait_ring_idle(20000);
    check_and_clear_irq("write error, early enable");
    if (discard_enabled_cycles - discards_before != 1 || drop_cycles != drops_before) begin
      fail($sformatf(
           "early enable: %0d discard cycles and %0d drop cycles, expected 1 and 0",
           discard_enabled_cycles - discards_before,
           drop_cycles - drops_before
           ));
    end
    input_cycles_min = 0;
    input_cycles_max = 30;
  endtask

  // Reset in the middle of the drop window, then a normal ring
  task automatic run_reset_in_drop();
    int victim;
    int waited;
    lite_write(REG_CTRL, 32'h1);
    victim = sw_tail;
    u_mem.write_error[RING_BASE+32'(victim*64+48)] = RESP_DECERR;
    for (int job = 0; job < 2; job++) begin
      post_job(random_good());
    end
    waited = 0;
    while (!jp_inbuf_drop && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!jp_inbuf_drop) begin
      fail("reset in drop: the drop window never opened");
    end
    repeat ($urandom_range(0, 20)) @(posedge clk);
    reset_block($urandom_range(1, 4));
    if (jp_inbuf_discard || jp_inbuf_drop) begin
      fail("reset in drop: the input release outlived the reset");
    end
    setup_ring(8);
    lite_write(REG_CTRL, 32'h1);
    for (int job = 0; job < 3; job++) begin
      post_job(random_good());
    end
    wait_ring_idle(20000);
    check_and_clear_irq("after reset in drop");
  endtask

  task automatic run_back_to_back();
    int saved_min;
    int saved_max;
    set_traffic(0);
    input_cycles_min = 40;
    input_cycles_max = 60;
    pack_delay_min   = 4;
    pack_delay_max   = 10;
    offer_gap_max    = 0;
    offer_gap_count  = 0;
    last_input_end   = 0;
    measure_gap      = 1'b1;
    lite_write(REG_CTRL, 32'h1);
    for (int job = 0; job < 8; job++) begin
      post_job(random_good());
    end
    wait_ring_idle(20000);
    measure_gap = 1'b0;
    // The ready comes back the cycle after the end, so two cycles is no gap at all
    if (offer_gap_count < 7 || offer_gap_max > 2) begin
      fail($sformatf(
           "back-to-back: %0d gaps measured, largest %0d cycles", offer_gap_count, offer_gap_max));
    end
    $display("tb_job_proc: back-to-back offers %0d, largest gap %0d cycles", offer_gap_count,
             offer_gap_max);
    check_and_clear_irq("back-to-back");
  endtask

  task automatic run_abort_busy(input int jobs_to_post, input bit closed_first);
    if (closed_first) begin
      input_cycles_min  = 2;
      input_cycles_max  = 12;
      pack_delay_min    = 0;
      pack_delay_max    = 6;
      u_mem.b_delay_max = 60;
    end else begin
      input_cycles_min = 30;
      input_cycles_max = 200;
      pack_delay_min   = 0;
      pack_delay_max   = 30;
    end
    lite_write(REG_CTRL, 32'h1);
    for (int job = 0; job < jobs_to_post; job++) begin
      post_job(chance(closed_first ? 50 : 15) ? with_fault(
               random_good(), $urandom_range(BAD_KINDS - 1)) : random_good());
    end
    if (closed_first) begin
      // Abort while jobs whose packets have closed wait for their status
      // writes; with slow write responses the second job often closes too
      int waited;
      waited = 0;
      while (closed_open() < 2 && expect_head != sw_tail && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      while (closed_open() == 0 && expect_head != sw_tail) @(posedge clk);
      if (closed_open() == 0) begin
        post_job(random_good());
      end
    end else begin
      // Abort at a random point, but while a job is still taking its input
      repeat ($urandom_range(
          0, 120
      )) begin
        if (expect_offer == sw_tail) break;
        @(posedge clk);
      end
    end
    while (offered_open() == 0) @(posedge clk);
    lite_write(REG_CTRL, 32'h3);
    // The abort pulse follows the write by a cycle
    repeat (2) @(posedge clk);
    while (jp_regs_aborting) @(posedge clk);
    repeat (4) @(posedge clk);
    lite_expect(REG_CTRL, 32'h3, 32'h0, "CTRL after an abort");
    lite_expect(REG_STATUS, 32'h7, 32'h0, "STATUS after an abort");
    check_and_clear_irq("abort");
    // The rest of the ring runs after software enables it again
    input_cycles_min = 0;
    input_cycles_max = 20;
    lite_write(REG_CTRL, 32'h1);
    wait_ring_idle(40000);
    check_and_clear_irq("after abort");
  endtask

  // Both jobs have closed before the abort: the first waits for its status
  // write response and the second for its turn, so both keep their codes
  task automatic run_abort_closed(input bit second_rejected);
    int kept;
    int waited;
    kept = own_code_in_abort;
    set_traffic(0);
    u_mem.b_delay_min = 150;
    u_mem.b_delay_max = 150;
    input_cycles_min  = 2;
    input_cycles_max  = 5;
    pack_delay_min    = 0;
    pack_delay_max    = 3;
    lite_write(REG_CTRL, 32'h1);
    post_job(random_good());
    post_job(second_rejected ? with_fault(random_good(), $urandom_range(BAD_KINDS - 1)
             ) : random_good());
    waited = 0;
    while (closed_open() < 2 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (closed_open() < 2) begin
      fail("abort with closed jobs: the jobs did not close");
    end
    lite_write(REG_CTRL, 32'h3);
    repeat (2) @(posedge clk);
    while (jp_regs_aborting) @(posedge clk);
    if (own_code_in_abort - kept != 2) begin
      fail($sformatf(
           "abort with closed jobs: %0d kept their code, expected 2", own_code_in_abort - kept));
    end
    u_mem.b_delay_min = 0;
    wait_ring_idle(2000);
    check_and_clear_irq("abort with closed jobs");
  endtask

  task automatic run_abort_empty();
    lite_write(REG_CTRL, 32'h0);
    wait_ring_idle(1000);
    lite_write(REG_CTRL, 32'h2);
    repeat (10) @(posedge clk);
    if (jp_regs_aborting || jp_flush) begin
      fail("an abort with an empty table was not ignored");
    end
    lite_expect(REG_CTRL, 32'h3, 32'h0, "CTRL after an abort with an empty table");
    check_and_clear_irq("abort with an empty table");
  endtask

  // CTRL.ABORT written at the edge where the only job's status write is
  // acknowledged, or one edge before or after it. The job is in the table up
  // to and including that edge, so the abort runs for the first two and is
  // ignored for the last. The job has closed, so it keeps its own code.
  task automatic run_abort_meet(input int offset);
    int index;
    int waited;
    status_e code;
    bit expect_abort;
    logic [31:0] data;
    logic [31:0] expect_status;
    set_traffic(0);
    input_cycles_min  = 2;
    input_cycles_max  = 10;
    pack_delay_min    = 0;
    pack_delay_max    = 5;
    u_mem.b_delay_min = 0;
    u_mem.b_hold      = 1'b1;
    status_b_cycle    = -1;
    abort_write_cycle = -1;
    index             = sw_tail;
    lite_write(REG_CTRL, 32'h1);
    post_job(random_good());
    waited = 0;
    while (u_mem.b_queue.size() == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (u_mem.b_queue.size() == 0 || !jobs.exists(index)) begin
      fail("abort meeting a status write: the status write never came");
      u_mem.b_hold = 1'b0;
      wait_ring_idle(2000);
      return;
    end
    code = jobs[index].reject ? STATUS_FIELD_ERROR : jobs[index].in_code;
    repeat (3) @(posedge clk);

    // The released response is raised at the next edge and taken at the one after
    u_mem.b_hold <= 1'b0;
    repeat (offset + 1) @(posedge clk);
    s_axil_awaddr  <= REG_CTRL;
    s_axil_wdata   <= 32'h3;
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    @(posedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    s_axil_bready <= 1'b0;
    repeat (20) @(posedge clk);
    while (jp_regs_aborting) @(posedge clk);
    repeat (4) @(posedge clk);

    if (status_b_cycle < 0 || abort_write_cycle - status_b_cycle != offset) begin
      fail($sformatf(
           "abort meeting a status write: written at %0d, status acknowledged at %0d, offset %0d",
           abort_write_cycle,
           status_b_cycle,
           offset
           ));
    end
    expect_abort  = abort_write_cycle <= status_b_cycle;
    expect_status = 32'(1 << IRQ_JOB_DONE);
    if (code != STATUS_OK) expect_status |= 32'(1 << IRQ_JOB_ERROR);
    if (expect_abort) expect_status |= 32'(1 << IRQ_ABORT_DONE);
    lite_expect(REG_IRQ_STATUS, 32'hF, expect_status, $sformatf(
                "IRQ_STATUS after an abort at offset %0d from the status write", offset));
    lite_expect(REG_CTRL, 32'h3, expect_abort ? 32'h0 : 32'h1, $sformatf(
                "CTRL after an abort at offset %0d from the status write", offset));
    lite_expect(REG_STATUS, 32'h3F7, {22'd0, 2'd0, 4'(code), 4'd0}, $sformatf(
                "STATUS after an abort at offset %0d from the status write", offset));
    data = read_word(index, 12);
    if (data[3:0] !== 4'(code) || data[8] !== 1'b1) begin
      fail($sformatf("abort at offset %0d: status word %h, expected code %0d", offset, data, code));
    end
    // Drop the missed abort from the reference so that later jobs are judged alone
    if (abort_active) begin
      fail("abort meeting a status write: the reference still waits for the abort");
      abort_active = 1'b0;
    end
    lite_write(REG_IRQ_STATUS, 32'hF);
    expect_irq = '0;
  endtask

  task automatic run_w1c_collision();
    int attempts;
    logic [31:0] data;
    w1c_collisions = 0;
    attempts = 0;
    input_cycles_min = 0;
    input_cycles_max = 3;
    pack_delay_min = 0;
    pack_delay_max = 3;
    lite_write(REG_CTRL, 32'h1);
    while (w1c_collisions < 3 && attempts < 3000) begin
      if (sw_tail == expect_head) begin
        for (int job = 0; job < 3; job++) post_job(random_good());
      end
      w1c_collision = 1'b0;
      lite_write(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_DONE));
      if (w1c_collision) begin
        lite_read(REG_IRQ_STATUS, data);
        if (!data[IRQ_JOB_DONE]) begin
          fail("a W1C in the cycle of a JOB_DONE event cleared the bit");
        end
        w1c_collisions++;
      end
      attempts++;
    end
    if (w1c_collisions < 3) begin
      fail($sformatf("W1C against an event met only %0d times", w1c_collisions));
    end
    wait_ring_idle(20000);
    lite_write(REG_IRQ_STATUS, 32'hF);
    expect_irq = '0;
  endtask

  task automatic run_same_cycle_access();
    logic [31:0] data;
    logic [31:0] old_value;
    logic [31:0] value;
    logic [AXIL_ADDR_W-1:0] targets[4];
    logic [31:0] masks[4];
    targets = '{REG_IRQ_ENABLE, REG_ILL_COND, REG_INPUT_TIMEOUT, REG_RING_BASE};
    masks   = '{32'h0000_000F, 32'h0000_FFFF, 32'h00FF_FFFF, 32'hFFFF_FFC0};
    foreach (targets[target]) begin
      lite_read(targets[target], old_value);
      value = (old_value ^ $urandom) & masks[target];
      if (value == old_value) value = old_value ^ (masks[target] & ~(masks[target] << 1));
      lite_write_read(targets[target], value, data);
      if (data !== old_value) begin
        fail(
            $sformatf(
            "read meeting a write at %h returned %h, old value %h", targets[target], data, old_value
            ));
      end
      lite_read(targets[target], data);
      if (data !== value) begin
        fail($sformatf(
             "write meeting a read at %h left %h, expected %h", targets[target], data, value));
      end
      lite_write(targets[target], old_value);
    end
  endtask

  task automatic run_register_defaults();
    lite_expect(REG_ID, 32'hFFFF_FFFF, DSD_ID_VALUE, "ID");
    lite_expect(REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL reset value");
    lite_expect(REG_STATUS, 32'hFFFF_FFFF, 32'h0, "STATUS reset value");
    lite_expect(REG_ILL_COND, 32'hFFFF_FFFF, 32'(ILL_COND_RESET), "ILL_COND reset value");
    lite_expect(REG_INPUT_TIMEOUT, 32'hFFFF_FFFF, 32'(INPUT_TIMEOUT_RESET),
                "INPUT_TIMEOUT reset value");
    lite_expect(REG_RING_HEAD, 32'hFFFF_FFFF, 32'h0, "RING_HEAD reset value");
    lite_expect(REG_RING_TAIL, 32'hFFFF_FFFF, 32'h0, "RING_TAIL reset value");
    for (int index = 0; index < HEALTH_WORDS_ITERATIVE; index++) begin
      lite_expect(REG_COUNTER_BASE + 12'(4 * index), 32'hFFFF_FFFF, counter_pattern(index),
                  "COUNTERS");
    end
    lite_expect(REG_COUNTER_BASE - 12'h4, 32'hFFFF_FFFF, 32'h0, "below COUNTERS");
    lite_expect(REG_COUNTER_BASE + 12'(4 * HEALTH_WORDS_ITERATIVE), 32'hFFFF_FFFF, 32'h0,
                "above COUNTERS");
    lite_expect(12'h030, 32'hFFFF_FFFF, 32'h0, "unmapped offset");
    // Strobes, reserved bits and the outputs behind the registers
    lite_write(REG_ILL_COND, 32'hFFFF_ABCD, 4'b0010);
    lite_expect(REG_ILL_COND, 32'hFFFF_FFFF, 32'h0000_AB10, "ILL_COND byte strobe");
    if (regs_qr_ill_cond !== 16'hAB10) fail("ILL_COND output");
    lite_write(REG_INPUT_TIMEOUT, 32'hFF00_0000);
    lite_expect(REG_INPUT_TIMEOUT, 32'hFFFF_FFFF, 32'h0, "INPUT_TIMEOUT zero");
    if (regs_inbuf_timeout !== 24'h0) fail("INPUT_TIMEOUT output");
    lite_write(REG_INPUT_TIMEOUT, 32'(INPUT_TIMEOUT_RESET));
    lite_write(REG_ILL_COND, 32'(ILL_COND_RESET));
    lite_write(REG_RING_BASE, 32'hFFFF_FFFF);
    lite_expect(REG_RING_BASE, 32'hFFFF_FFFF, 32'hFFFF_FFC0, "RING_BASE alignment");
    if (regs_jp_ring_base !== 26'h3FF_FFFF) fail("RING_BASE output");
    lite_write(REG_RING_SIZE, 32'hFFFF_1234, 4'b0001);
    lite_expect(REG_RING_SIZE, 32'hFFFF_FFFF, 32'h0000_0034, "RING_SIZE byte strobe");
    lite_write(REG_RING_TAIL, 32'hABCD_0021);
    lite_expect(REG_RING_TAIL, 32'hFFFF_FFFF, 32'h0000_0021, "RING_TAIL reserved bits");
    lite_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    lite_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'hF, "IRQ_ENABLE reserved bits");
    fork
      begin
        lite_write(REG_COUNTER_CTRL, 32'h1);
      end
      begin
        while (!regs_health_clear) @(posedge clk);
        @(posedge clk);
        if (regs_health_clear) fail("COUNTER_CTRL.CLEAR is longer than one cycle");
      end
    join
    lite_expect(REG_COUNTER_CTRL, 32'hFFFF_FFFF, 32'h0, "COUNTER_CTRL reads back");
  endtask

  // Reset with traffic in flight, then an access and a fetch in the first cycle
  task automatic run_reset_in_traffic();
    int waited;
    input_cycles_min = 5;
    input_cycles_max = 40;
    lite_write(REG_CTRL, 32'h1);
    for (int job = 0; job < 4; job++) post_job(random_good());
    repeat ($urandom_range(20, 200)) @(posedge clk);
    reset_block($urandom_range(1, 5));
    // First edge after release: write RING_TAIL and read ID together
    ring_size = 8;
    for (int job = 0; job < 3; job++) begin
      fields_t f;
      f = random_good();
      f.seq = next_seq & 16'hFFFF;
      next_seq++;
      ring_fields[job] = f;
      store_descriptor(job, f);
    end
    sw_tail = 3;
    s_axil_awaddr  <= REG_RING_TAIL;
    s_axil_wdata   <= 32'd3;
    s_axil_wstrb   <= 4'hF;
    s_axil_araddr  <= REG_ID;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_bready  <= 1'b1;
    s_axil_rready  <= 1'b1;
    @(posedge clk);
    if (!(s_axil_awready && s_axil_wready && s_axil_arready)) begin
      fail("the first edge after reset did not take an AXI4-Lite access");
    end
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    @(posedge clk);
    while (!s_axil_rvalid) @(posedge clk);
    if (s_axil_rdata !== DSD_ID_VALUE) fail("ID read in the first cycle after reset");
    while (!s_axil_bvalid) @(posedge clk);
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    @(posedge clk);
    lite_write(REG_RING_BASE, RING_BASE);
    lite_write(REG_RING_SIZE, 32'(ring_size));
    lite_write(REG_IRQ_ENABLE, 32'hF);
    lite_write(REG_CTRL, 32'h1);
    wait_ring_idle(20000);
    check_and_clear_irq("after reset");

    // Reset again in traffic; the first cycle writes RING_BASE, and the fetch
    // starts as soon as ENABLE is written, which reset cleared
    for (int job = 0; job < 3; job++) post_job(random_good());
    repeat ($urandom_range(5, 60)) @(posedge clk);
    reset_block(2);
    s_axil_awaddr  <= REG_RING_BASE;
    s_axil_wdata   <= RING_BASE;
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    @(posedge clk);
    if (!(s_axil_awready && s_axil_wready)) fail("no write taken in the first cycle after reset");
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    @(posedge clk);
    while (!s_axil_bvalid) @(posedge clk);
    s_axil_bready <= 1'b0;
    ring_size = 8;
    lite_write(REG_RING_SIZE, 32'(ring_size));
    lite_write(REG_IRQ_ENABLE, 32'hF);
    for (int job = 0; job < 3; job++) post_job(random_good());
    lite_write(REG_CTRL, 32'h1);
    waited = 0;
    while (!m_axi_arvalid && waited < 4) begin
      @(posedge clk);
      waited++;
    end
    if (!m_axi_arvalid) fail("no descriptor fetch right after the enable");
    wait_ring_idle(20000);
    check_and_clear_irq("after second reset");
  endtask

  // Scenarios above drawn at random, on one ring, with random backpressure
  task automatic run_random_mix(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      set_traffic($urandom_range(0, 70));
      error_code_pct   = $urandom_range(0, 50);
      input_cycles_min = 0;
      input_cycles_max = $urandom_range(1, 60);
      pack_delay_min   = 0;
      pack_delay_max   = $urandom_range(1, 40);
      lite_write(REG_CTRL, 32'h1);
      case ($urandom_range(
          0, 9
      ))
        0: run_fetch_error(chance(50) ? RESP_SLVERR : RESP_DECERR);
        1: run_write_error(chance(50) ? RESP_SLVERR : RESP_DECERR);
        2: run_abort_busy($urandom_range(1, 5), 1'b0);
        3: run_abort_busy($urandom_range(1, 5), 1'b1);
        default: begin
          repeat ($urandom_range(
              1, 12
          )) begin
            post_job(chance(25) ? with_fault(random_good(), $urandom_range(BAD_KINDS - 1)
                     ) : random_good());
          end
          wait_ring_idle(40000);
          check_and_clear_irq("random mix");
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    release_cycles = 0;
    drop_cycles = 0;
    discard_enabled_cycles = 0;
    fetch_halt_cycles = 0;
    aborted_jobs = 0;
    own_code_in_abort = 0;
    completions = 0;
    next_seq = $urandom_range(16'hFFF0, 16'hFFFF);
    was_aborting = 1'b0;
    was_halted = 1'b0;
    w1c_collision = 1'b0;
    measure_gap = 1'b0;
    lite_ar_cycle = -1;
    lite_write_cycle = -2;
    error_code_pct = 20;
    forced_input_code_on = 1'b0;
    forced_input_code = STATUS_OK;
    foreach (nr_outcomes[nr, code]) nr_outcomes[nr][code] = 0;
    input_cycles_min = 0;
    input_cycles_max = 30;
    pack_delay_min = 0;
    pack_delay_max = 30;
    s_axil_awprot = 3'd0;
    s_axil_arprot = 3'd0;
    s_axil_awaddr = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_araddr = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    // Power up with the reset asserted by an edge, as the random initial state needs
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    set_traffic(30);
    repeat (3) @(posedge clk);
    reset_block(2);

    run_register_defaults();
    reset_block(2);
    set_traffic(30);

    run_wrap();
    $display("tb_job_proc: ring wrap done, %0d jobs", completions);
    set_traffic(40);
    run_field_checks();
    $display("tb_job_proc: field checks done, %0d jobs", completions);
    run_nr_checks();
    $display("tb_job_proc: NR checks done, %0d jobs", completions);
    run_interference_checks();
    $display("tb_job_proc: interference checks done, %0d jobs", completions);
    set_traffic(20);
    run_fetch_error(RESP_SLVERR);
    run_fetch_error(RESP_DECERR);
    $display("tb_job_proc: fetch errors done, %0d jobs", completions);
    run_write_error(RESP_SLVERR);
    run_write_error(RESP_DECERR);
    run_write_error_early_enable();
    $display("tb_job_proc: write errors done, %0d jobs", completions);
    run_back_to_back();
    for (int round = 0; round < 12; round++) begin
      // Slow write responses let aborts meet a status write in flight
      set_traffic(30);
      u_mem.b_delay_max = (round % 2 == 1) ? 40 : 3;
      run_abort_busy($urandom_range(1, 5), round % 3 == 1);
    end
    set_traffic(30);
    $display("tb_job_proc: aborts done, %0d aborted, %0d kept their code", aborted_jobs,
             own_code_in_abort);
    if (aborted_jobs == 0 || own_code_in_abort == 0) begin
      fail("aborts met no job that was aborted, or none that kept its code");
    end
    run_abort_closed(1'b0);
    run_abort_closed(1'b1);
    run_abort_empty();
    for (int round = 0; round < 2; round++) begin
      for (int offset = -1; offset <= 1; offset++) run_abort_meet(offset);
    end
    $display("tb_job_proc: aborts around a status acknowledge done, %0d jobs", completions);
    run_w1c_collision();
    $display("tb_job_proc: W1C met an event %0d times", w1c_collisions);
    run_same_cycle_access();
    set_traffic(50);
    run_reset_in_traffic();
    run_reset_in_drop();
    set_traffic(60);
    run_wrap();
    run_random_mix(60);

    if (u_mem.errors != 0) begin
      errors += u_mem.errors;
    end
    $display("tb_job_proc: input released %0d cycles, dropped %0d, discarded with ENABLE set %0d",
             release_cycles, drop_cycles, discard_enabled_cycles);
    $display("tb_job_proc: %0d cycles halted on a fetch error with the table empty",
             fetch_halt_cycles);
    if (drop_cycles == 0 || discard_enabled_cycles == 0 || fetch_halt_cycles == 0) begin
      fail("the input release, its early-enable case or a fetch-error halt was never seen");
    end
    if (fetch_error_pulses != fetch_errors_injected) begin
      fail(
          $sformatf(
          "%0d fetch error events for %0d failed fetches", fetch_error_pulses, fetch_errors_injected
          ));
    end
    for (int nr = 0; nr < 4; nr++) begin
      $display(
          "tb_job_proc: NR code %0d: %0d OK, %0d FIELD_ERROR, %0d NR_MISMATCH, %0d other", nr,
          nr_outcomes[nr][STATUS_OK], nr_outcomes[nr][STATUS_FIELD_ERROR],
          nr_outcomes[nr][STATUS_NR_MISMATCH],
          nr_outcomes[nr].sum() - nr_outcomes[nr][STATUS_OK] - nr_outcomes[nr][STATUS_FIELD_ERROR] - nr_outcomes[nr][STATUS_NR_MISMATCH]);
      if (nr < 2 && (nr_outcomes[nr][STATUS_OK] == 0 || nr_outcomes[nr][STATUS_NR_MISMATCH] == 0)) begin
        fail($sformatf("NR code %0d never completed as OK and as NR_MISMATCH", nr));
      end
      if (nr >= 2 && nr_outcomes[nr][STATUS_FIELD_ERROR] == 0) begin
        fail($sformatf("NR code %0d never completed as FIELD_ERROR", nr));
      end
    end
    $display("tb_job_proc: %0d jobs completed in %0d cycles", completions, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
