// Block-level invariants of dsd_top: node budget, LLR sign and range,
// in-order release of every tag, and stable handshakes on every port.
// In interference mode the budget covers every run of an RE (extended, resume
// and re-run) and the LLRs cover the desired levels below ns. An iterative
// job's bytes are extrinsic, so there the sign is checked on L_D.
`include "dsd_cover.svh"

module dsd_top_checker
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,

    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [           1:0] m_axi_bresp,

    input logic                    s_axis_chan_tvalid,
    input logic                    s_axis_chan_tready,
    input logic [      AXIS_W-1:0] s_axis_chan_tdata,
    input logic                    s_axis_chan_tlast,
    input logic [CHAN_TUSER_W-1:0] s_axis_chan_tuser,
    input logic                    s_axis_rx_tvalid,
    input logic                    s_axis_rx_tready,
    input logic [      AXIS_W-1:0] s_axis_rx_tdata,
    input logic                    s_axis_rx_tlast,
    input logic [  RX_TUSER_W-1:0] s_axis_rx_tuser,
    input logic                    m_axis_llr_tvalid,
    input logic                    m_axis_llr_tready,
    input logic [      AXIS_W-1:0] m_axis_llr_tdata,
    input logic [  AXIS_BYTES-1:0] m_axis_llr_tkeep,
    input logic                    m_axis_llr_tlast,
    input logic [   AXIS_LLRS-1:0] m_axis_llr_tuser,

    input job_cfg_t  [  NUM_SLOTS-1:0] jp_cfg,
    input logic                        jp_flush,
    input logic      [NUM_ENGINES-1:0] disp_eng_valid,
    input logic      [NUM_ENGINES-1:0] eng_disp_ready,
    input task_t                       disp_eng_task,
    input logic      [NUM_ENGINES-1:0] eng_llr_valid,
    input logic      [NUM_ENGINES-1:0] llr_eng_ready,
    input result_t                     eng_llr_result      [NUM_ENGINES],
    input logic                        disp_llr_erase_valid,
    input logic                        llr_disp_erase_ready,
    input erasure_t                    disp_llr_erase,
    input logic                        llr_rob_valid,
    input logic                        rob_llr_ready,
    input llr_out_t                    llr_rob_result,
    input logic                        rot_rob_alloc_valid,
    input logic                        rob_rot_alloc_ready,
    input rob_meta_t                   rot_rob_alloc_meta,
    input tag_t                        rob_rot_alloc_tag,
    input logic                        rob_pack_valid,
    input logic                        pack_rob_ready,
    input release_t                    rob_pack_release,
    input logic      [NUM_ENGINES-1:0] eng_cls_park_valid,
    input logic      [NUM_ENGINES-1:0] cls_eng_park_ready,
    input park_t     [NUM_ENGINES-1:0] eng_cls_park
);

  // Handshakes on the ports

  `define DSD_STABLE(name, valid, ready, payload) \
    name``_held: assert property (@(posedge clk) disable iff (!rst_n) \
      (valid) && !(ready) |=> (valid)); \
    name``_stable: assert property (@(posedge clk) disable iff (!rst_n) \
      (valid) && !(ready) |=> $stable(payload));

  `DSD_STABLE(axil_aw, s_axil_awvalid, s_axil_awready, s_axil_awaddr)
  `DSD_STABLE(axil_w, s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb})
  `DSD_STABLE(axil_b, s_axil_bvalid, s_axil_bready, s_axil_bresp)
  `DSD_STABLE(axil_ar, s_axil_arvalid, s_axil_arready, s_axil_araddr)
  `DSD_STABLE(axil_r, s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp})
  `DSD_STABLE(axi_ar, m_axi_arvalid, m_axi_arready, {m_axi_arid, m_axi_araddr, m_axi_arlen,
                                                     m_axi_arsize, m_axi_arburst, m_axi_arcache,
                                                     m_axi_arprot})
  `DSD_STABLE(axi_r, m_axi_rvalid, m_axi_rready, {m_axi_rdata, m_axi_rresp, m_axi_rlast})
  `DSD_STABLE(axi_aw, m_axi_awvalid, m_axi_awready, {m_axi_awid, m_axi_awaddr, m_axi_awlen,
                                                     m_axi_awsize, m_axi_awburst, m_axi_awcache,
                                                     m_axi_awprot})
  `DSD_STABLE(axi_w, m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  `DSD_STABLE(axi_b, m_axi_bvalid, m_axi_bready, m_axi_bresp)
  `DSD_STABLE(chan, s_axis_chan_tvalid, s_axis_chan_tready, {s_axis_chan_tdata, s_axis_chan_tlast,
                                                             s_axis_chan_tuser})
  `DSD_STABLE(rx, s_axis_rx_tvalid, s_axis_rx_tready, {s_axis_rx_tdata, s_axis_rx_tlast,
                                                       s_axis_rx_tuser})
  `DSD_STABLE(llr, m_axis_llr_tvalid, m_axis_llr_tready, {m_axis_llr_tdata, m_axis_llr_tkeep,
                                                          m_axis_llr_tlast, m_axis_llr_tuser})

  `undef DSD_STABLE

  // Outputs in reset. The check starts at the second edge, because a reset
  // synchronizer that starts low in a random initial state gives the flops
  // behind it no falling edge, and they only see the reset at the first clock.
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  ready_valid_low_in_reset :
  assert property (@(posedge clk)
    clock_seen && !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid ||
                               s_axil_arready || s_axil_rvalid || m_axi_arvalid ||
                               m_axi_rready || m_axi_awvalid || m_axi_wvalid || m_axi_bready ||
                               s_axis_chan_tready || s_axis_rx_tready || m_axis_llr_tvalid))
  else
    $error(
        "checker: handshake outputs in reset: %b",
        {
          s_axil_awready,
          s_axil_wready,
          s_axil_bvalid,
          s_axil_arready,
          s_axil_rvalid,
          m_axi_arvalid,
          m_axi_rready,
          m_axi_awvalid,
          m_axi_wvalid,
          m_axi_bready,
          s_axis_chan_tready,
          s_axis_rx_tready,
          m_axis_llr_tvalid
        }
    );

  // AXI4 master request shapes
  descriptor_read_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arid == '0 && m_axi_arlen == 8'd3 && m_axi_arsize == 3'd4 &&
                      m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 &&
                      m_axi_arprot == 3'b000 && m_axi_araddr[5:0] == 6'd0);
  status_write_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awlen == 8'd0 && m_axi_awsize == 3'd4 &&
                      m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 &&
                      m_axi_awprot == 3'b000 && m_axi_awaddr[5:0] == 6'(STATUS_OFFSET));
  status_write_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wlast && m_axi_wstrb == '1);

  // LLR stream framing: TKEEP gaps only on the last beat, TUSER only on kept bytes
  llr_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && !m_axis_llr_tlast |-> m_axis_llr_tkeep == '1);
  llr_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> ((m_axis_llr_tkeep + AXIS_BYTES'(1)) & m_axis_llr_tkeep) == '0);
  llr_user_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> (m_axis_llr_tuser & ~m_axis_llr_tkeep) == '0);

  // Outstanding AXI4 transactions and per-tag bookkeeping
  int reads_open;
  int writes_open;
  int w_beats_ahead;
  logic [CAP_W-1:0] task_cap[ROB_DEPTH];
  logic [CAP_W-1:0] task_start[ROB_DEPTH];
  logic [2:0] task_ns[ROB_DEPTH];
  run_e task_run[ROB_DEPTH];
  logic [T1_W-1:0] task_t1[ROB_DEPTH];
  logic task_seen[ROB_DEPTH];
  logic [MAX_LAYERS-1:0][BITS_MAX-1:0] result_label[ROB_DEPTH];
  logic [MAX_LAYERS-1:0][BITS_MAX-1:0][RESULT_DELTA_W-1:0] result_delta[ROB_DEPTH];
  logic [2:0] result_nt[ROB_DEPTH];
  logic [2:0] result_ns[ROB_DEPTH];
  mod_e [MAX_LAYERS-1:0] result_mod[ROB_DEPTH];
  logic [SLOT_W-1:0] result_slot[ROB_DEPTH];
  logic result_seen[ROB_DEPTH];
  logic result_released[ROB_DEPTH];
  logic result_iterative[ROB_DEPTH];
  apri_scaled_t result_apri[ROB_DEPTH];
  logic [MAX_LAYERS-1:0][BITS_MAX-1:0] result_missing[ROB_DEPTH];
  logic [MAX_LAYERS-1:0][BITS_MAX-1:0] result_best[ROB_DEPTH];
  tag_t alloc_queue[$];
  rob_meta_t meta_queue[$];
  int errors;

  // T1 + T2, with T2 over the counter levels i = NT - NS + 1 to NT (root first)
  function automatic int cap_of(task_t t);
    int sum;
    sum = int'(t.t1);
    for (int i = int'(t.nt) - int'(t.ns) + 1; i <= int'(t.nt); i++) begin
      sum += int'(t.b[i-1]) * (int'(t.nt) + 1 - i);
    end
    return sum;
  endfunction

  function automatic int scaled(logic [RESULT_DELTA_W-1:0] delta, logic [LLR_SCALE_W-1:0] scale);
    longint product;
    int mag;
    product = (longint'(delta) * longint'(scale) + 512) >>> 10;
    mag = (product > LLR_MAG_MAX) ? LLR_MAG_MAX : int'(product);
    return (mag == 0) ? 1 : mag;
  endfunction

  // Largest byte magnitude that a job's Lmax and scale allow, at least 1
  function automatic int clip_of(logic [LMAX_W-1:0] lmax, logic [LLR_SCALE_W-1:0] scale);
    longint product;
    product = (longint'(lmax) * longint'(scale) + 512) >>> 10;
    if (product > LLR_MAG_MAX) return LLR_MAG_MAX;
    return (product == 0) ? 1 : int'(product);
  endfunction

  function automatic bit has_priors(apri_scaled_t apri, logic [2:0] nt, logic [2:0] ns,
                                    mod_e [MAX_LAYERS-1:0] level_mod);
    for (int k = 0; k < int'(nt) && k < int'(ns); k++) begin
      for (int q = 0; q < int'(mod_bits(level_mod[k])); q++) begin
        if (apri[k][q].magnitude != '0) return 1;
      end
    end
    return 0;
  endfunction

  // Extrinsic byte of one bit, written from the detection chapter: L_E is
  // s·Lmax for a bit without a counter path and s·Δ - L_A otherwise, clipped
  // to Lmax and scaled, and a magnitude that rounds to 0 leaves as 1 with the
  // sign of L_D.
  function automatic int extrinsic_byte(logic signed [RESULT_DELTA_W-1:0] delta, logic bit_one,
                                        logic missing, apri_metric_t prior,
                                        logic [LMAX_W-1:0] lmax, logic [LLR_SCALE_W-1:0] scale);
    longint sign;
    longint extrinsic;
    longint magnitude;
    sign = bit_one ? -1 : 1;
    if (missing) begin
      extrinsic = sign * longint'(lmax);
    end else begin
      extrinsic = sign * longint'(delta) -
          (prior.sign ? -longint'(prior.magnitude) : longint'(prior.magnitude));
    end
    if (extrinsic > longint'(lmax)) extrinsic = longint'(lmax);
    if (extrinsic < -longint'(lmax)) extrinsic = -longint'(lmax);
    magnitude = ((extrinsic < 0 ? -extrinsic : extrinsic) * longint'(scale) + 512) >>> 10;
    if (magnitude > LLR_MAG_MAX) magnitude = LLR_MAG_MAX;
    if (magnitude == 0) return (missing || delta >= 0) ? int'(sign) : -int'(sign);
    return (extrinsic < 0) ? -int'(magnitude) : int'(magnitude);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  = 0;
      writes_open = 0;
      alloc_queue.delete();
      meta_queue.delete();
      for (int i = 0; i < ROB_DEPTH; i++) begin
        task_seen[i] = 0;
        result_seen[i] = 0;
        result_released[i] = 0;
      end
    end else begin
      // at most two descriptor reads and one status write outstanding
      if (m_axi_arvalid && m_axi_arready) reads_open++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) reads_open--;
      if (m_axi_awvalid && m_axi_awready) writes_open++;
      if (m_axi_bvalid && m_axi_bready) writes_open--;
      outstanding_reads :
      assert (reads_open <= 2 && reads_open >= 0)
      else $error("checker: %0d descriptor reads outstanding", reads_open);
      outstanding_writes :
      assert (writes_open <= 1 && writes_open >= 0)
      else $error("checker: %0d status writes outstanding", writes_open);

      // tags in allocation order
      if (rot_rob_alloc_valid && rob_rot_alloc_ready) begin
        alloc_queue.push_back(rob_rot_alloc_tag);
        meta_queue.push_back(rot_rob_alloc_meta);
        task_seen[rob_rot_alloc_tag.index] = 0;
        result_seen[rob_rot_alloc_tag.index] = 0;
        result_released[rob_rot_alloc_tag.index] = 0;
        if (alloc_queue.size() > 1) begin
          tag_t prev;
          prev = alloc_queue[alloc_queue.size()-2];
          tag_sequence :
          assert ({rob_rot_alloc_tag.gen, rob_rot_alloc_tag.index} ==
                                8'({prev.gen, prev.index} + 1))
          else
            $error(
                "checker: tag %0d.%0d allocated after %0d.%0d",
                rob_rot_alloc_tag.gen,
                rob_rot_alloc_tag.index,
                prev.gen,
                prev.index
            );
        end
        tags_in_flight :
        assert (alloc_queue.size() <= ROB_DEPTH)
        else $error("checker: %0d tags in flight", alloc_queue.size());
        alloc_layers :
        assert (rot_rob_alloc_meta.nt == jp_cfg[rot_rob_alloc_meta.slot].nt &&
                rot_rob_alloc_meta.ns == jp_cfg[rot_rob_alloc_meta.slot].ns)
        else
          $error(
              "checker: tag %0d allocated with nt %0d ns %0d, its job %0d and %0d",
              rob_rot_alloc_tag.index,
              rot_rob_alloc_meta.nt,
              rot_rob_alloc_meta.ns,
              jp_cfg[rot_rob_alloc_meta.slot].nt,
              jp_cfg[rot_rob_alloc_meta.slot].ns
          );
      end

      // budget of each task
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (disp_eng_valid[e] && eng_disp_ready[e]) begin
          task_cap_sum :
          assert (int'(disp_eng_task.cap) == cap_of(disp_eng_task))
          else
            $error(
                "checker: task %0d cap %0d, T1 + T2 is %0d",
                disp_eng_task.tag.index,
                disp_eng_task.cap,
                cap_of(
                    disp_eng_task
                )
            );
          task_layers :
          assert (disp_eng_task.nt == jp_cfg[disp_eng_task.slot].nt &&
                  disp_eng_task.ns == jp_cfg[disp_eng_task.slot].ns)
          else
            $error(
                "checker: task %0d has nt %0d ns %0d, its job %0d and %0d",
                disp_eng_task.tag.index,
                disp_eng_task.nt,
                disp_eng_task.ns,
                jp_cfg[disp_eng_task.slot].nt,
                jp_cfg[disp_eng_task.slot].ns
            );
          task_start_within_cap :
          assert (disp_eng_task.visits_start <= disp_eng_task.cap)
          else
            $error(
                "checker: task %0d starts at %0d visits, cap %0d",
                disp_eng_task.tag.index,
                disp_eng_task.visits_start,
                disp_eng_task.cap
            );
          task_cap[disp_eng_task.tag.index]   = disp_eng_task.cap;
          task_start[disp_eng_task.tag.index] = disp_eng_task.visits_start;
          task_ns[disp_eng_task.tag.index]    = disp_eng_task.ns;
          task_run[disp_eng_task.tag.index]   = disp_eng_task.run;
          task_t1[disp_eng_task.tag.index]    = disp_eng_task.t1;
          task_seen[disp_eng_task.tag.index]  = 1;
        end
      end

      // extended runs park instead of returning a result
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (eng_cls_park_valid[e] && cls_eng_park_ready[e] && !jp_flush) begin
          automatic park_t park = eng_cls_park[e];
          park_has_extended_task :
          assert (task_seen[park.tag.index] && task_run[park.tag.index] == RUN_EXTENDED)
          else
            $error("checker: engine %0d parked tag %0d without an extended run", e, park.tag.index);
          if (task_seen[park.tag.index]) begin
            park_visits_within_cap :
            assert (park.visits <= task_cap[park.tag.index])
            else
              $error(
                  "checker: tag %0d parked after %0d visits, cap %0d",
                  park.tag.index,
                  park.visits,
                  task_cap[park.tag.index]
              );
          end
        end
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (eng_llr_valid[e] && llr_eng_ready[e]) begin
          automatic result_t res = eng_llr_result[e];
          if (!jp_flush) begin
            result_has_task :
            assert (task_seen[res.tag.index])
            else
              $error(
                  "checker: engine %0d returned tag %0d that was never dispatched", e, res.tag.index
              );
          end
          if (task_seen[res.tag.index]) begin
            visits_within_cap :
            assert (res.visits <= task_cap[res.tag.index] &&
                    res.visits >= task_start[res.tag.index])
            else
              $error(
                  "checker: tag %0d took %0d visits, cap %0d, %0d spent before its run",
                  res.tag.index,
                  res.visits,
                  task_cap[res.tag.index],
                  task_start[res.tag.index]
              );
            if (!jp_flush) begin
              result_not_extended :
              assert (task_run[res.tag.index] != RUN_EXTENDED && res.ns == task_ns[res.tag.index])
              else
                $error(
                    "checker: tag %0d returned a result of an extended run or with ns %0d",
                    res.tag.index,
                    res.ns
                );
            end
          end
          result_label[res.tag.index] = res.label;
          result_delta[res.tag.index] = res.delta;
          result_nt[res.tag.index] = res.nt;
          result_ns[res.tag.index] = res.ns;
          result_mod[res.tag.index] = res.level_mod;
          result_slot[res.tag.index] = res.slot;
          result_iterative[res.tag.index] = res.iterative;
          result_apri[res.tag.index] = res.apri;
          result_missing[res.tag.index] = res.missing;
          result_best[res.tag.index] = res.best_label;
          result_seen[res.tag.index] = 1;
        end
      end

      // LLR bytes against the engine result of the same tag
      if (disp_llr_erase_valid && llr_disp_erase_ready) begin
        result_seen[disp_llr_erase.tag.index] = 0;
      end
      if (llr_rob_valid && rob_llr_ready && !llr_rob_result.erase) begin
        automatic int index = int'(llr_rob_result.tag.index);
        llr_has_result :
        assert (result_seen[index])
        else $error("checker: LLRs of tag %0d without an engine result", index);
        if (result_seen[index]) begin
          for (int k = 0; k < MAX_LAYERS; k++) begin
            for (int q = 0; q < BITS_MAX; q++) begin
              if (k >= int'(result_nt[index]) || k >= int'(result_ns[index]) || q >= int'(mod_bits(
                      result_mod[index][k]
                  ))) begin
                llr_unused_zero :
                assert (llr_rob_result.llr[k][q] == '0)
                else $error("checker: tag %0d level %0d bit %0d has an LLR beyond ns", index, k, q);
              end
            end
          end
          for (int k = 0; k < int'(result_nt[index]) && k < int'(result_ns[index]); k++) begin
            for (int q = 0; q < int'(mod_bits(result_mod[index][k])); q++) begin
              automatic logic signed [LLR_W-1:0] value = llr_rob_result.llr[k][q];
              automatic job_cfg_t cfg = jp_cfg[result_slot[index]];
              automatic int magnitude = (value < 0) ? -int'(value) : int'(value);
              llr_nonzero :
              assert (value != 0 && value != -128)
              else $error("checker: tag %0d level %0d bit %0d LLR %0d", index, k, q, value);
              llr_clip :
              assert (magnitude <= clip_of(cfg.lmax, cfg.llr_scale))
              else
                $error(
                    "checker: tag %0d level %0d bit %0d LLR %0d beyond Lmax %0d at scale %0d",
                    index,
                    k,
                    q,
                    value,
                    cfg.lmax,
                    cfg.llr_scale
                );
              if (result_iterative[index]) begin
                automatic logic signed [RESULT_DELTA_W-1:0] delta = result_delta[index][k][q];
                automatic bit priors = has_priors(
                    result_apri[index], result_nt[index], result_ns[index], result_mod[index]
                );
                automatic bit toward_one = priors ? result_best[index][k][q] :
                    result_label[index][k][q];
                automatic int expected = extrinsic_byte(
                    delta,
                    result_label[index][k][q],
                    result_missing[index][k][q],
                    result_apri[index][k][q],
                    cfg.lmax,
                    cfg.llr_scale
                );
                // L_D = s·Δ lies towards the best path's bit, and 0 is a tie
                if (!result_missing[index][k][q]) begin
                  posterior_sign :
                  assert (delta == 0 || ((delta < 0) != (toward_one == result_label[index][k][q])))
                  else
                    $error(
                        "checker: tag %0d level %0d bit %0d delta %0d, stage-1 bit %0d, best bit %0d",
                        index,
                        k,
                        q,
                        delta,
                        result_label[index][k][q],
                        toward_one
                    );
                end
                extrinsic_value :
                assert (int'(value) == expected)
                else
                  $error(
                      "checker: tag %0d level %0d bit %0d LLR %0d, extrinsic rule gives %0d (delta %0d, L_A %s%0d, missing %0d)",
                      index,
                      k,
                      q,
                      value,
                      expected,
                      delta,
                      result_apri[index][k][q].sign ? "-" : "",
                      result_apri[index][k][q].magnitude,
                      result_missing[index][k][q]
                  );
              end else begin
                automatic int expect_mag = scaled(result_delta[index][k][q], cfg.llr_scale);
                llr_sign :
                assert ((value < 0) == result_label[index][k][q])
                else
                  $error(
                      "checker: tag %0d level %0d bit %0d LLR %0d, stage-1 bit %0d",
                      index,
                      k,
                      q,
                      value,
                      result_label[index][k][q]
                  );
                llr_magnitude :
                assert (magnitude == expect_mag)
                else
                  $error(
                      "checker: tag %0d level %0d bit %0d LLR %0d, delta %0d scale %0d",
                      index,
                      k,
                      q,
                      value,
                      result_delta[index][k][q],
                      cfg.llr_scale
                  );
              end
            end
          end
        end
      end

      // every allocated tag leaves once, in allocation order
      if (rob_pack_valid && pack_rob_ready) begin
        if (rob_pack_release.close) begin
          close_after_all :
          assert (alloc_queue.size() == 0)
          else $error("checker: packet closed with %0d tags not released", alloc_queue.size());
        end else begin
          release_has_tag :
          assert (alloc_queue.size() > 0)
          else $error("checker: release with no allocated tag");
          if (alloc_queue.size() > 0) begin
            automatic tag_t tag = alloc_queue.pop_front();
            automatic rob_meta_t meta = meta_queue.pop_front();
            release_meta :
            assert (rob_pack_release.slot == meta.slot &&
                                  rob_pack_release.last == meta.last &&
                                  rob_pack_release.nt == meta.nt &&
                                  rob_pack_release.ns == meta.ns &&
                                  rob_pack_release.layer_mod == meta.layer_mod)
            else $error("checker: release of tag %0d does not match its allocation", tag.index);
            release_once :
            assert (!result_released[tag.index])
            else $error("checker: tag %0d released twice", tag.index);
            result_released[tag.index] = 1;
          end
        end
      end
    end
  end

  // Cover points

  `DSD_COVER(stall_axil_aw, s_axil_awvalid && !s_axil_awready)
  `DSD_COVER(stall_axil_w, s_axil_wvalid && !s_axil_wready)
  `DSD_COVER(stall_axil_b, s_axil_bvalid && !s_axil_bready)
  `DSD_COVER(stall_axil_ar, s_axil_arvalid && !s_axil_arready)
  `DSD_COVER(stall_axil_r, s_axil_rvalid && !s_axil_rready)
  `DSD_COVER(stall_axi_ar, m_axi_arvalid && !m_axi_arready)
  `DSD_COVER(stall_axi_r, m_axi_rvalid && !m_axi_rready)
  `DSD_COVER(stall_axi_aw, m_axi_awvalid && !m_axi_awready)
  `DSD_COVER(stall_axi_w, m_axi_wvalid && !m_axi_wready)
  `DSD_COVER(stall_axi_b, m_axi_bvalid && !m_axi_bready)
  `DSD_COVER(stall_chan, s_axis_chan_tvalid && !s_axis_chan_tready)
  `DSD_COVER(stall_rx, s_axis_rx_tvalid && !s_axis_rx_tready)
  `DSD_COVER(stall_llr, m_axis_llr_tvalid && !m_axis_llr_tready)

  // Receive antennas at the ports: the sender's NR on each start beat taken,
  // the NR_MISMATCH status, and cuts of an eight-antenna sample packet
  // between the two beats of an RE. A cut is judged from the sender's NR bit
  // and the beats taken since the start beat.
  logic rx_take;
  logic rx_start;
  logic chan_start;
  logic rx_open8;
  logic rx_half;
  logic [23:0] timeout_value;
  logic [23:0] half_idle;
  logic [AXIL_ADDR_W-1:0] axil_write_addr;
  logic axil_addr_held;
  logic axil_write;
  logic [AXIL_ADDR_W-1:0] axil_write_to;
  logic half_shadow = 1'b0;
  logic half_at_reset = 1'b0;
  logic reset_cut_seen = 1'b0;

  assign rx_take = s_axis_rx_tvalid && s_axis_rx_tready;
  assign rx_start = rx_take && s_axis_rx_tuser[0];
  assign chan_start = s_axis_chan_tvalid && s_axis_chan_tready && s_axis_chan_tuser[0];
  assign axil_write = s_axil_wvalid && s_axil_wready && (axil_addr_held || s_axil_awvalid);
  assign axil_write_to = axil_addr_held ? axil_write_addr : s_axil_awaddr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open8 <= 1'b0;
      rx_half <= 1'b0;
      timeout_value <= 24'(INPUT_TIMEOUT_RESET);
      half_idle <= '0;
      axil_addr_held <= 1'b0;
      axil_write_addr <= '0;
    end else begin
      if (rx_start) begin
        rx_open8 <= s_axis_rx_tuser[RX_TUSER_NR_BIT] && !s_axis_rx_tlast;
        rx_half <= s_axis_rx_tuser[RX_TUSER_NR_BIT];
      end else if (rx_take && rx_open8) begin
        rx_half <= !rx_half;
        if (s_axis_rx_tlast) rx_open8 <= 1'b0;
      end

      // cycles without any beat taken while a half RE is held
      if (!(rx_open8 && rx_half) || rx_take || (s_axis_chan_tvalid && s_axis_chan_tready)) begin
        half_idle <= '0;
      end else if (half_idle != '1) begin
        half_idle <= half_idle + 1'b1;
      end

      // INPUT_TIMEOUT as written over the register port
      if (s_axil_awvalid && s_axil_awready && !(s_axil_wvalid && s_axil_wready)) begin
        axil_addr_held <= 1'b1;
        axil_write_addr <= s_axil_awaddr;
      end else if (axil_write) begin
        axil_addr_held <= 1'b0;
      end
      if (axil_write && axil_write_to == REG_INPUT_TIMEOUT) begin
        for (int b = 0; b < 3; b++) if (s_axil_wstrb[b]) timeout_value[8*b+:8] <= s_axil_wdata[8*b+:8];
      end
    end
  end

  // A half RE held when reset was asserted, counted once the reset is over.
  // The shadow is not reset, so it still holds the state from before.
  always @(posedge clk) if (rst_n) half_shadow <= rx_open8 && rx_half;
  always @(negedge rst_n) half_at_reset = half_shadow;
  always @(posedge clk) begin
    reset_cut_seen = rst_n && half_at_reset;
    if (rst_n) half_at_reset = 1'b0;
  end

  `DSD_COVER(nr4_rx_start, rx_start && !s_axis_rx_tuser[RX_TUSER_NR_BIT])
  `DSD_COVER(nr8_rx_start, rx_start && s_axis_rx_tuser[RX_TUSER_NR_BIT])
  `DSD_COVER(nr4_chan_start, chan_start && !s_axis_chan_tdata[CHAN_HEADER_NR_BIT])
  `DSD_COVER(nr8_chan_start, chan_start && s_axis_chan_tdata[CHAN_HEADER_NR_BIT])
  `DSD_COVER(status_nr_mismatch, m_axi_wvalid && m_axi_wready && m_axi_wdata[3:0] == STATUS_NR_MISMATCH)
  `DSD_COVER(nr8_cut_start, rx_start && rx_open8 && rx_half)
  `DSD_COVER(nr8_cut_tlast, rx_take && s_axis_rx_tlast &&
             (rx_start ? s_axis_rx_tuser[RX_TUSER_NR_BIT] : rx_open8 && !rx_half))
  `DSD_COVER(nr8_cut_timeout, timeout_value != '0 && half_idle == timeout_value)
  `DSD_COVER(nr8_cut_abort, axil_write && axil_write_to == REG_CTRL && s_axil_wstrb[0] &&
             s_axil_wdata[1] && rx_open8 && rx_half)
  `DSD_COVER(nr8_cut_reset, reset_cut_seen)

  // Every modulation at every level of a task taken by an engine
  logic task_taken;
  logic first_descent_cap;

  assign task_taken = |(disp_eng_valid & eng_disp_ready);

  for (genvar level = 0; level < MAX_LAYERS; level++) begin : g_cover_level
    for (genvar m = 0; m < 4; m++) begin : g_mod
      `DSD_COVER_AS(cover_level_mod, $sformatf("level%0d_%s", level, dsd_cover_pkg::mod_name(m)),
                    task_taken && !jp_flush && 3'(level) < disp_eng_task.nt &&
                    !disp_eng_task.drop[level] && disp_eng_task.level_mod[level] == mod_e'(m))
    end
  end

  // Stage-1 cap on a task whose T1 equals NT, so the first descent used it up
  always_comb begin
    first_descent_cap = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (eng_llr_valid[e] && llr_eng_ready[e] && eng_llr_result[e].s1_cap_hit &&
          task_t1[eng_llr_result[e].tag.index] == T1_W'(eng_llr_result[e].nt)) begin
        first_descent_cap = 1'b1;
      end
    end
  end

  `DSD_COVER(cap_first_descent, first_descent_cap && !jp_flush)

endmodule

bind dsd_top dsd_top_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_dsd_top_checker (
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
    .s_axis_chan_tvalid  (s_axis_chan_tvalid),
    .s_axis_chan_tready  (s_axis_chan_tready),
    .s_axis_chan_tdata   (s_axis_chan_tdata),
    .s_axis_chan_tlast   (s_axis_chan_tlast),
    .s_axis_chan_tuser   (s_axis_chan_tuser),
    .s_axis_rx_tvalid    (s_axis_rx_tvalid),
    .s_axis_rx_tready    (s_axis_rx_tready),
    .s_axis_rx_tdata     (s_axis_rx_tdata),
    .s_axis_rx_tlast     (s_axis_rx_tlast),
    .s_axis_rx_tuser     (s_axis_rx_tuser),
    .m_axis_llr_tvalid   (m_axis_llr_tvalid),
    .m_axis_llr_tready   (m_axis_llr_tready),
    .m_axis_llr_tdata    (m_axis_llr_tdata),
    .m_axis_llr_tkeep    (m_axis_llr_tkeep),
    .m_axis_llr_tlast    (m_axis_llr_tlast),
    .m_axis_llr_tuser    (m_axis_llr_tuser),
    .jp_cfg              (jp_cfg),
    .jp_flush            (jp_flush),
    .disp_eng_valid      (disp_eng_valid),
    .eng_disp_ready      (eng_disp_ready),
    .disp_eng_task       (disp_eng_task),
    .eng_llr_valid       (eng_llr_valid),
    .llr_eng_ready       (llr_eng_ready),
    .eng_llr_result      (eng_llr_result),
    .disp_llr_erase_valid(disp_llr_erase_valid),
    .llr_disp_erase_ready(llr_disp_erase_ready),
    .disp_llr_erase      (disp_llr_erase),
    .llr_rob_valid       (llr_rob_valid),
    .rob_llr_ready       (rob_llr_ready),
    .llr_rob_result      (llr_rob_result),
    .rot_rob_alloc_valid (rot_rob_alloc_valid),
    .rob_rot_alloc_ready (rob_rot_alloc_ready),
    .rot_rob_alloc_meta  (rot_rob_alloc_meta),
    .rob_rot_alloc_tag   (rob_rot_alloc_tag),
    .rob_pack_valid      (rob_pack_valid),
    .pack_rob_ready      (pack_rob_ready),
    .rob_pack_release    (rob_pack_release),
    .eng_cls_park_valid  (eng_cls_park_valid),
    .cls_eng_park_ready  (cls_eng_park_ready),
    .eng_cls_park        (eng_cls_park)
);
