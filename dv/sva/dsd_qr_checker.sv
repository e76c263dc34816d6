// Assertions for dsd_qr
`include "dsd_cover.svh"

module dsd_qr_checker
  import dsd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input job_cfg_t [NUM_SLOTS-1:0] jp_cfg,
    input logic                     jp_flush,
    input logic                     inbuf_qr_valid,
    input logic                     qr_inbuf_ready,
    input group_t                   inbuf_qr_group,
    input logic                     qr_rot_valid,
    input logic                     rot_qr_ready,
    input qr_out_t                  qr_rot_group,
    input logic     [          1:0] qr_health_dropped_levels,
    input logic                     qr_idle
);

  localparam int INTERVAL = 16;
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);
  localparam int POSITION_W = SLOT_W + 2 + SYM_W + PRB_W + SUB_W;

  logic                      accept;
  logic                      leave;
  logic     [           4:0] since_accept_q;
  logic                      accepted_once_q;
  logic     [     ORDER_W:0] in_flight_q;
  logic     [   ORDER_W-1:0] head_q;
  logic     [   ORDER_W-1:0] tail_q;
  logic     [POSITION_W-1:0] order_q           [ORDER_DEPTH];
  logic                      bypass_q          [ORDER_DEPTH];
  logic     [POSITION_W-1:0] leaving_position;
  logic                      order_error;
  logic                      bypass_error;
  job_cfg_t                  leaving_cfg;
  logic     [MAX_LAYERS-1:0] drop_misplaced;
  logic     [MAX_LAYERS-1:0] drop_not_cleared;
  logic     [           2:0] drop_count;
  logic                      columns_beyond_nr;
  logic                      last_accept_nr8_q;

  assign accept = inbuf_qr_valid && qr_inbuf_ready;
  assign leave = qr_rot_valid && rot_qr_ready;
  assign leaving_position = {
    qr_rot_group.slot,
    qr_rot_group.last,
    qr_rot_group.nr8,
    qr_rot_group.symbol,
    qr_rot_group.prb,
    qr_rot_group.sub
  };
  assign order_error = leave && (in_flight_q == 0 || order_q[head_q] != leaving_position);
  assign bypass_error = leave && in_flight_q != 0 && bypass_q[head_q] &&
      (qr_rot_group.perm != '0 || qr_rot_group.weight != '0 || qr_rot_group.factor != '0);

  // Dropped levels of the group at the output. The slot's parameters stay put until
  // its last group has left, so they still describe the leaving group.
  assign leaving_cfg = jp_cfg[qr_rot_group.slot];

  always_comb begin
    drop_count = '0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      drop_count += 3'(qr_rot_group.drop[k]);
      drop_misplaced[k] = qr_rot_group.drop[k] &&
          (leaving_cfg.ni == '0 || 3'(k) < leaving_cfg.ns || 3'(k) >= leaving_cfg.nt);
      drop_not_cleared[k] = qr_rot_group.drop[k] &&
          (qr_rot_group.weight[k] != '0 || qr_rot_group.factor[k] != '0 ||
           qr_rot_group.filt[k] != '0 || qr_rot_group.filt_exp[k] != '0);
      for (int j = 0; j < k; j++) begin
        if (qr_rot_group.drop[k] && qr_rot_group.rbar[rbar_index(2'(j), 2'(k))] != '0) begin
          drop_not_cleared[k] = 1'b1;
        end
      end
      for (int j = k + 1; j < MAX_LAYERS; j++) begin
        if (qr_rot_group.drop[k] && qr_rot_group.rbar[rbar_index(2'(k), 2'(j))] != '0) begin
          drop_not_cleared[k] = 1'b1;
        end
      end
    end
  end

  // Filter columns of antennas beyond NR
  always_comb begin
    columns_beyond_nr = 1'b0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int r = RX_PER_BEAT; r < MAX_RX; r++) begin
        if (!qr_rot_group.nr8 && qr_rot_group.filt[k][r] != '0) columns_beyond_nr = 1'b1;
      end
    end
  end

  // Cycles since the last accepted group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept_q  <= '0;
      accepted_once_q <= 1'b0;
    end else if (accept) begin
      since_accept_q  <= 5'd1;
      accepted_once_q <= 1'b1;
    end else if (since_accept_q != 5'd31) begin
      since_accept_q <= since_accept_q + 5'd1;
    end
  end

  // Shadow queue of group positions, emptied by a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else if (jp_flush) begin
      in_flight_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (accept) begin
        order_q[tail_q] <= {
          inbuf_qr_group.slot,
          inbuf_qr_group.last,
          inbuf_qr_group.nr8,
          inbuf_qr_group.symbol,
          inbuf_qr_group.prb,
          inbuf_qr_group.sub
        };
        bypass_q[tail_q] <= (inbuf_qr_group.sigma2 == '0) || (inbuf_qr_group.erase != '0);
        tail_q <= tail_q + 1'b1;
      end
      if (leave) head_q <= head_q + 1'b1;
      in_flight_q <= in_flight_q + (ORDER_W + 1)'(accept) - (ORDER_W + 1)'(leave);
    end
  end

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  // Ready in reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk) clock_seen && !rst_n |-> !qr_inbuf_ready)
  else $error("dsd_qr: ready high in reset");

  // Output handshake holds until taken, except when a flush discards it
  assert_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_rot_valid && !rot_qr_ready && !jp_flush ##1 !jp_flush
      |-> qr_rot_valid && $stable(
      qr_rot_group
  ))
  else $error("dsd_qr: output dropped or changed before it was taken");

  assert_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(qr_rot_valid))
  else $error("dsd_qr: output valid unknown");

  // Interval between groups
  assert_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && accepted_once_q |-> since_accept_q >= 5'(INTERVAL))
  else $error("dsd_qr: group accepted %0d cycles after the previous one", $sampled(since_accept_q));

  // Order and count, the antenna count included
  assert_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error)
  else $error("dsd_qr: group left out of order or without entering");

  // A group with sigma^2 = 0 or an input erase bit leaves without a decomposition
  assert_bypass_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !bypass_error)
  else $error("dsd_qr: erased group left with a permutation, weights or level factors");

  assert_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= (ORDER_W + 1)'(ORDER_DEPTH - 1))
  else $error("dsd_qr: more groups inside than stages");

  assert_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) qr_idle && !accept |-> in_flight_q == 0)
  else $error("dsd_qr: idle with %0d groups inside", $sampled(in_flight_q));

  // Dropped interferer levels
  assert_drop_interferer_only :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> drop_misplaced == '0)
  else $error("dsd_qr: drop %b outside the interferer levels", $sampled(qr_rot_group.drop));

  assert_drop_not_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_rot_valid && qr_rot_group.drop != '0 |-> qr_rot_group.erase == '0)
  else $error("dsd_qr: drop flags with erase bits %b", $sampled(qr_rot_group.erase));

  assert_drop_outputs_zero :
  assert property (@(posedge clk) disable iff (!rst_n) qr_rot_valid |-> drop_not_cleared == '0)
  else $error("dsd_qr: dropped levels %b carry outputs", $sampled(drop_not_cleared));

  assert_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_rot_valid |-> 3'(qr_health_dropped_levels) == drop_count)
  else $error("dsd_qr: dropped level count %0d", $sampled(qr_health_dropped_levels));

  // A group at NR = 4 leaves with zero filter columns 4 to 7
  assert_columns_beyond_nr_zero :
  assert property (@(posedge clk) disable iff (!rst_n) qr_rot_valid |-> !columns_beyond_nr)
  else $error("dsd_qr: filter columns beyond NR = 4 are not zero");

  // Flush
  assert_no_accept_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |-> !qr_inbuf_ready)
  else $error("dsd_qr: group accepted during flush");

  // Cover points: a channel with a column of zeros in use over its NR rows, groups at
  // eight antennas, and a group whose NR differs from the one accepted before it
  logic [MAX_LAYERS-1:0] zero_column;

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      zero_column[l] = 3'(l) < jp_cfg[inbuf_qr_group.slot].nt;
      for (int r = 0; r < MAX_RX; r++) begin
        if ((r < RX_PER_BEAT || inbuf_qr_group.nr8) && inbuf_qr_group.h[r][l] != '0) begin
          zero_column[l] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_accept_nr8_q <= 1'b0;
    else if (accept) last_accept_nr8_q <= inbuf_qr_group.nr8;
  end

  `DSD_COVER(
      zero_column,
      inbuf_qr_valid && qr_inbuf_ready && !jp_flush && inbuf_qr_group.erase == '0 && zero_column != '0)
  `DSD_COVER(
      zero_column_nr8,
      inbuf_qr_valid && qr_inbuf_ready && !jp_flush && inbuf_qr_group.nr8 && inbuf_qr_group.erase == '0 && zero_column != '0)
  `DSD_COVER(nr_change,
             accept && !jp_flush && accepted_once_q && inbuf_qr_group.nr8 != last_accept_nr8_q)

endmodule

bind dsd_qr dsd_qr_checker u_dsd_qr_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .jp_cfg                  (jp_cfg),
    .jp_flush                (jp_flush),
    .inbuf_qr_valid          (inbuf_qr_valid),
    .qr_inbuf_ready          (qr_inbuf_ready),
    .inbuf_qr_group          (inbuf_qr_group),
    .qr_rot_valid            (qr_rot_valid),
    .rot_qr_ready            (rot_qr_ready),
    .qr_rot_group            (qr_rot_group),
    .qr_health_dropped_levels(qr_health_dropped_levels),
    .qr_idle                 (qr_idle)
);
