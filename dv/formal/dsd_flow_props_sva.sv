// Tag flow through dsd_dispatch, as concurrent assertions. Every RE is
// followed here, not one watched RE.
module dsd_flow_props_sva
  import dsd_pkg::*;
#(
    parameter int NUM_ENGINES = 16,
    parameter int LEAVE_BOUND = ROB_DEPTH + 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input job_cfg_t      [  NUM_SLOTS-1:0] jp_cfg,
    input logic                            jp_flush,
    input logic                            rot_disp_valid,
    input logic                            disp_rot_ready,
    input re_t                             rot_disp_re,
    input logic          [NUM_ENGINES-1:0] disp_eng_valid,
    input logic          [NUM_ENGINES-1:0] eng_disp_ready,
    input task_t                           disp_eng_task,
    input logic                            disp_llr_erase_valid,
    input logic                            llr_disp_erase_ready,
    input erasure_t                        disp_llr_erase,
    input logic                            cls_disp_decision_valid,
    input cls_decision_t                   cls_disp_decision,
    input logic                            cls_disp_rerun_valid,
    input logic                            disp_cls_rerun_ready,
    input rerun_t                          cls_disp_rerun
);

  localparam int WAIT_W = $clog2(LEAVE_BOUND + 2) + 1;

  logic store_write;
  logic task_send;
  logic erase_send;
  logic rerun_take;
  logic decision_take;
  logic write_plain;
  logic ready_cycle;
  tag_t task_tag;
  tag_t erase_tag;

  assign store_write   = rot_disp_valid & disp_rot_ready;
  assign task_send     = |(disp_eng_valid & eng_disp_ready);
  assign erase_send    = disp_llr_erase_valid & llr_disp_erase_ready;
  assign rerun_take    = cls_disp_rerun_valid & disp_cls_rerun_ready;
  assign decision_take = cls_disp_decision_valid & ~jp_flush;
  assign task_tag      = disp_eng_task.tag;
  assign erase_tag     = disp_llr_erase.tag;
  assign write_plain   = jp_cfg[rot_disp_re.slot].ni == '0;
  assign ready_cycle   = (|eng_disp_ready) & llr_disp_erase_ready & ~cls_disp_rerun_valid;

  // Tag states, one per tag index
  logic [ROB_DEPTH-1:0]                  stored_q;
  logic [ROB_DEPTH-1:0]                  rerun_q;
  logic [ROB_DEPTH-1:0]                  erased_q;
  logic [ROB_DEPTH-1:0]                  plain_q;
  logic [ROB_DEPTH-1:0]                  window_q;
  logic [ROB_DEPTH-1:0]                  generation_q;
  logic [ROB_DEPTH-1:0][CLS_GROUP_W-1:0] group_q;
  logic [ROB_DEPTH-1:0][ROB_DEPTH-1:0]   before_q;
  logic [ROB_DEPTH-1:0][   WAIT_W-1:0]   wait_q;
  logic [NUM_CLS_GROUPS-1:0]             decided_q;
  logic [ROB_DEPTH-1:0]                  sent;

  always_comb begin
    sent = '0;
    if (task_send) sent[task_tag.index] = 1'b1;
    if (erase_send) sent[erase_tag.index] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q  <= '0;
      rerun_q   <= '0;
      decided_q <= '0;
    end else if (jp_flush) begin
      stored_q  <= '0;
      rerun_q   <= '0;
      decided_q <= '0;
    end else begin
      stored_q <= stored_q & ~sent;
      rerun_q  <= rerun_q & ~sent;
      if (store_write) begin
        stored_q[rot_disp_re.tag.index] <= 1'b1;
      end
      if (rerun_take) begin
        rerun_q[cls_disp_rerun.tag.index] <= 1'b1;
      end
      for (int g = 0; g < NUM_CLS_GROUPS; g++) begin
        if (store_write && !write_plain && rot_disp_re.cls_open &&
            rot_disp_re.cls_group == CLS_GROUP_W'(g)) begin
          decided_q[g] <= 1'b0;
        end else if (decision_take && cls_disp_decision.cls_group == CLS_GROUP_W'(g)) begin
          decided_q[g] <= 1'b1;
        end
      end
    end
  end

  // Plain REs written earlier on the same path, and the wait of each RE
  always_ff @(posedge clk) begin
    for (int t = 0; t < ROB_DEPTH; t++) begin
      before_q[t] <= before_q[t] & ~sent;
      if (ready_cycle && !jp_flush) begin
        if (wait_q[t] < WAIT_W'(LEAVE_BOUND)) wait_q[t] <= wait_q[t] + 1'b1;
      end else begin
        wait_q[t] <= '0;
      end
    end
    if (store_write) begin
      generation_q[rot_disp_re.tag.index] <= rot_disp_re.tag.gen;
      erased_q[rot_disp_re.tag.index]     <= rot_disp_re.erase != '0;
      plain_q[rot_disp_re.tag.index]      <= write_plain;
      window_q[rot_disp_re.tag.index]     <= rot_disp_re.cls_window;
      group_q[rot_disp_re.tag.index]      <= rot_disp_re.cls_group;
      wait_q[rot_disp_re.tag.index]       <= '0;
      for (int t = 0; t < ROB_DEPTH; t++) begin
        before_q[rot_disp_re.tag.index][t] <= stored_q[t] && !sent[t] && plain_q[t] &&
                                              (erased_q[t] == (rot_disp_re.erase != '0));
      end
    end
  end

  // One engine at a time, and only a ready one
  assert property (@(posedge clk) disable iff (!rst_n)
                   (disp_eng_valid & (disp_eng_valid - 1'b1)) == '0)
  else $error("dsd_flow: task offered to more than one engine");

  assert property (@(posedge clk) disable iff (!rst_n) (disp_eng_valid & ~eng_disp_ready) == '0)
  else $error("dsd_flow: task taken by an engine that was not ready");

  // A store write never lands on a tag the dispatcher still holds
  assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                   store_write |-> !(stored_q[rot_disp_re.tag.index] || rerun_q[rot_disp_re.tag.index]))
  else $error("dsd_flow: RE %0h written over a held tag", rot_disp_re.tag);

  // Every task belongs to a stored RE or a taken re-run record
  assert property (@(posedge clk) disable iff (!rst_n)
                   task_send |-> !jp_flush && (stored_q[task_tag.index] || rerun_q[task_tag.index]) &&
                   generation_q[task_tag.index] == task_tag.gen && !erased_q[task_tag.index])
  else $error("dsd_flow: task %0h without a stored RE or re-run record", task_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
                   task_send && rerun_q[task_tag.index] |-> disp_eng_task.run != RUN_EXTENDED)
  else $error("dsd_flow: second run of %0h sent as an extended run", task_tag);

  // Every erasure belongs to a stored erased RE
  assert property (@(posedge clk) disable iff (!rst_n)
                   erase_send |-> stored_q[erase_tag.index] && erased_q[erase_tag.index] &&
                   generation_q[erase_tag.index] == erase_tag.gen &&
                   !(task_send && task_tag.index == erase_tag.index))
  else $error("dsd_flow: erasure %0h without a stored erased RE", erase_tag);

  // No re-run record is taken during a flush
  assert property (@(posedge clk) disable iff (!rst_n) rerun_take |-> !jp_flush)
  else $error("dsd_flow: re-run record %0h taken during a flush", cls_disp_rerun.tag);

  // A held RE runs only once its group has decided
  assert property (@(posedge clk) disable iff (!rst_n)
                   task_send && stored_q[task_tag.index] && !plain_q[task_tag.index] &&
                   !window_q[task_tag.index] |->
                   decided_q[disp_eng_task.cls_group] ||
                   (decision_take && cls_disp_decision.cls_group == disp_eng_task.cls_group))
  else $error("dsd_flow: RE %0h of group %0d ran before its decision", task_tag, disp_eng_task.cls_group);

  // Plain REs leave in arrival order on each path
  assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                   task_send && stored_q[task_tag.index] && plain_q[task_tag.index] |->
                   before_q[task_tag.index] == '0)
  else $error("dsd_flow: task %0h overtook an earlier plain RE", task_tag);

  assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                   erase_send && plain_q[erase_tag.index] |-> before_q[erase_tag.index] == '0)
  else $error("dsd_flow: erasure %0h overtook an earlier plain erasure", erase_tag);

  // With an engine and the erasure path ready and no re-run record waiting,
  // a plain RE leaves within LEAVE_BOUND cycles of its write
  for (genvar t = 0; t < ROB_DEPTH; t++) begin : g_wait
    assert property (@(posedge clk) disable iff (!rst_n || jp_flush)
                     stored_q[t] && plain_q[t] |-> wait_q[t] < WAIT_W'(LEAVE_BOUND))
    else $error("dsd_flow: plain RE at index %0d waited %0d ready cycles", t, wait_q[t]);
  end

endmodule

bind dsd_dispatch dsd_flow_props_sva #(
    .NUM_ENGINES(NUM_ENGINES)
) u_dsd_flow_props_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .jp_cfg                 (jp_cfg),
    .jp_flush               (jp_flush),
    .rot_disp_valid         (rot_disp_valid),
    .disp_rot_ready         (disp_rot_ready),
    .rot_disp_re            (rot_disp_re),
    .disp_eng_valid         (disp_eng_valid),
    .eng_disp_ready         (eng_disp_ready),
    .disp_eng_task          (disp_eng_task),
    .disp_llr_erase_valid   (disp_llr_erase_valid),
    .llr_disp_erase_ready   (llr_disp_erase_ready),
    .disp_llr_erase         (disp_llr_erase),
    .cls_disp_decision_valid(cls_disp_decision_valid),
    .cls_disp_decision      (cls_disp_decision),
    .cls_disp_rerun_valid   (cls_disp_rerun_valid),
    .disp_cls_rerun_ready   (disp_cls_rerun_ready),
    .cls_disp_rerun         (cls_disp_rerun)
);
