// Dispatcher
//
// REs from the rotation are written into a 128-entry RE store addressed by tag
// index, and their indices queue up in arrival order. The head of the queue is
// read out of the store one RE per cycle into a task register, which is handed
// to a ready engine chosen round robin, or, for an erased RE, into a short
// erasure queue towards the LLR unit, so that a waiting erasure does not hold
// up the engines.
module dsd_dispatch
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  job_cfg_t [  NUM_SLOTS-1:0] jp_cfg,
    input  logic                       jp_flush,
    input  logic                       rot_disp_valid,
    output logic                       disp_rot_ready,
    input  re_t                        rot_disp_re,
    output logic     [NUM_ENGINES-1:0] disp_eng_valid,
    input  logic     [NUM_ENGINES-1:0] eng_disp_ready,
    output task_t                      disp_eng_task,
    output logic                       disp_llr_erase_valid,
    input  logic                       llr_disp_erase_ready,
    output erasure_t                   disp_llr_erase,
    output logic                       disp_idle
);

  localparam int STORE_DEPTH = ROB_DEPTH;
  localparam int QUEUE_LEVEL_W = $clog2(STORE_DEPTH + 1);
  localparam int ERASE_QUEUE_DEPTH = 4;
  localparam int ERASE_LEVEL_W = $clog2(ERASE_QUEUE_DEPTH + 1);

  logic                         active_q;

  // Store write and arrival queue
  logic                         store_write;
  logic                         queue_in_ready;
  logic                         queue_out_valid;
  logic                         queue_pop;
  logic     [        TAG_W-1:0] queue_out_index;
  logic     [QUEUE_LEVEL_W-1:0] queue_level;

  // Store read, stage 1
  logic                         store_read;
  logic     [        TAG_W-1:0] store_read_index;
  re_t                          store_read_re;
  logic                         read_pending_q;
  logic                         re_valid_p1;
  logic     [        TAG_W-1:0] re_index_p1;
  logic                         re_erased_p1;
  logic                         re_advance_p1;
  logic                         re_load_p1;
  /* verilator lint_off UNUSEDSIGNAL */
  job_cfg_t                     re_cfg_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  task_t                        task_p1;
  erasure_t                     erasure_p1;

  // Task register, stage 2
  logic                         task_valid_p2;
  task_t                        task_p2;
  logic                         task_free_p2;
  logic                         task_accept_p2;
  logic     [  NUM_ENGINES-1:0] engine_grant;
  logic     [  NUM_ENGINES-1:0] engine_mask_q;

  // Erasure queue
  logic                         erase_in_valid;
  logic                         erase_in_ready;
  logic                         erase_out_valid;
  logic                         erase_out_ready;
  erasure_t                     erase_out;
  logic     [ERASE_LEVEL_W-1:0] erase_level;

  // Lowest set bit at or above the mask, else the lowest set bit overall
  function automatic logic [NUM_ENGINES-1:0] round_robin_pick(input logic [NUM_ENGINES-1:0] request,
                                                              input logic [NUM_ENGINES-1:0] mask);
    logic [NUM_ENGINES-1:0] masked;
    logic [NUM_ENGINES-1:0] pick;
    logic                   found;
    masked = request & mask;
    pick   = '0;
    found  = 1'b0;
    for (int i = 0; i < NUM_ENGINES; i++) begin
      if (masked[i] && !found) begin
        pick[i] = 1'b1;
        found   = 1'b1;
      end
    end
    for (int i = 0; i < NUM_ENGINES; i++) begin
      if (request[i] && !found) begin
        pick[i] = 1'b1;
        found   = 1'b1;
      end
    end
    return pick;
  endfunction

  // Requesters strictly above the one just granted
  function automatic logic [NUM_ENGINES-1:0] mask_above(input logic [NUM_ENGINES-1:0] grant);
    logic [NUM_ENGINES-1:0] mask;
    logic                   seen;
    mask = '0;
    seen = 1'b0;
    for (int i = 0; i < NUM_ENGINES; i++) begin
      mask[i] = seen;
      seen    = seen | grant[i];
    end
    return mask;
  endfunction

  // Held low in reset so that every ready starts low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign disp_rot_ready = active_q & queue_in_ready & !jp_flush;
  assign store_write    = rot_disp_valid & disp_rot_ready;

  dsd_ram_1r1w #(
      .WIDTH($bits(re_t)),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_write),
      .wr_addr(rot_disp_re.tag.index),
      .wr_data(rot_disp_re),
      .rd_en  (store_read),
      .rd_addr(store_read_index),
      .rd_data(store_read_re)
  );

  // The queue shows a pushed index one cycle later, so the store read of an
  // RE never meets its own write.
  dsd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(STORE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (jp_flush),
      .in_valid (store_write),
      .in_ready (queue_in_ready),
      .in_data  (rot_disp_re.tag.index),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out_index),
      .level    (queue_level)
  );

  // Stage 1 holds the RE on the store output. A stalled RE is read again each
  // cycle instead of being copied, since the store output is not held.
  assign re_erased_p1     = (store_read_re.erase != '0);
  assign re_advance_p1    = re_valid_p1 & (re_erased_p1 ? erase_in_ready : task_free_p2);
  assign re_load_p1       = !re_valid_p1 | re_advance_p1;
  assign queue_pop        = queue_out_valid & re_load_p1 & !jp_flush;

  assign store_read       = !jp_flush & (queue_pop | (re_valid_p1 & !re_advance_p1));
  assign store_read_index = queue_pop ? queue_out_index : re_index_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_valid_p1    <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= store_read;
      if (jp_flush) begin
        re_valid_p1 <= 1'b0;
      end else if (re_load_p1) begin
        re_valid_p1 <= queue_pop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      re_index_p1 <= queue_out_index;
    end
  end

  // Task and erasure records
  assign re_cfg_p1 = jp_cfg[store_read_re.slot];

  always_comb begin
    task_p1.tag       = store_read_re.tag;
    task_p1.slot      = store_read_re.slot;
    task_p1.nt        = store_read_re.nt;
    task_p1.level_mod = store_read_re.level_mod;
    task_p1.ybar      = store_read_re.ybar;
    task_p1.rbar      = store_read_re.rbar;
    task_p1.weight    = store_read_re.weight;
    task_p1.factor    = store_read_re.factor;
    task_p1.t1        = re_cfg_p1.t1;
    task_p1.b         = re_cfg_p1.b;
    task_p1.cap       = re_cfg_p1.cap;
    task_p1.lmax      = re_cfg_p1.lmax;
  end

  always_comb begin
    erasure_p1.tag   = store_read_re.tag;
    erasure_p1.slot  = store_read_re.slot;
    erasure_p1.erase = store_read_re.erase;
  end

  // Task register and engine choice
  assign engine_grant   = round_robin_pick(eng_disp_ready, engine_mask_q);
  assign task_accept_p2 = task_valid_p2 & !jp_flush & (|eng_disp_ready);
  assign task_free_p2   = !task_valid_p2 | task_accept_p2;
  assign disp_eng_valid = engine_grant & {NUM_ENGINES{task_valid_p2 & !jp_flush}};
  assign disp_eng_task  = task_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_valid_p2 <= 1'b0;
      engine_mask_q <= '0;
    end else begin
      if (jp_flush) begin
        task_valid_p2 <= 1'b0;
      end else if (task_free_p2) begin
        task_valid_p2 <= re_valid_p1 & !re_erased_p1;
      end
      if (task_accept_p2) begin
        engine_mask_q <= mask_above(engine_grant);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (task_free_p2 && re_valid_p1 && !re_erased_p1) begin
      task_p2 <= task_p1;
    end
  end

  // Erasures towards the LLR unit
  assign erase_in_valid = re_valid_p1 & re_erased_p1 & !jp_flush;

  dsd_fifo #(
      .WIDTH($bits(erasure_t)),
      .DEPTH(ERASE_QUEUE_DEPTH)
  ) u_erase_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (jp_flush),
      .in_valid (erase_in_valid),
      .in_ready (erase_in_ready),
      .in_data  (erasure_p1),
      .out_valid(erase_out_valid),
      .out_ready(erase_out_ready),
      .out_data (erase_out),
      .level    (erase_level)
  );

  assign disp_llr_erase_valid = erase_out_valid & !jp_flush;
  assign erase_out_ready = llr_disp_erase_ready & !jp_flush;
  assign disp_llr_erase = erase_out;

  // Idle once nothing is stored, queued, read or offered
  assign disp_idle = (queue_level == '0) & !re_valid_p1 & !read_pending_q & !task_valid_p2 &
                     (erase_level == '0);

endmodule
