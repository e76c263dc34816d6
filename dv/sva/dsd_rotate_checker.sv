// Assertions for dsd_rotate
module dsd_rotate_checker
  import dsd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   jp_flush,
    input logic                   qr_rot_valid,
    input logic                   rot_qr_ready,
    input qr_out_t                qr_rot_group,
    input logic                   inbuf_rot_valid,
    input logic                   rot_inbuf_ready,
    input rx_t                    inbuf_rot_rx,
    input logic                   rot_rob_alloc_valid,
    input logic                   rob_rot_alloc_ready,
    input rob_meta_t              rot_rob_alloc_meta,
    input logic                   rot_disp_valid,
    input logic                   disp_rot_ready,
    input re_t                    rot_disp_re,
    input logic                   rot_idle,
    input logic                   issue_first,
    input logic      [SLOT_W-1:0] group_slot,
    input logic                   out_push,
    input logic                   out_in_ready,
    input logic      [       3:0] in_flight,
    input logic                   inbuf_rot_apri_valid,
    input logic                   rot_inbuf_apri_ready,
    input apri_rec_t              inbuf_rot_apri,
    input logic                   group_iterative,
    input logic                   apri_push,
    input logic                   apri_pop,
    input logic                   apri_in_ready,
    input logic                   apri_valid,
    input apri_rec_t              apri_head,
    input logic      [       3:0] apri_level,
    input logic                   head_iterative,
    input logic      [SLOT_W-1:0] head_slot
);

  localparam int OUT_DEPTH = 8;

  logic alloc_fire;
  logic disp_fire;
  logic have_tag_q;
  tag_t last_tag_q;
  logic [1:0] re_in_group_q;

  assign alloc_fire = rot_rob_alloc_valid && rob_rot_alloc_ready;
  assign disp_fire  = rot_disp_valid && disp_rot_ready;

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  // Ready in reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk)
      clock_seen && !rst_n |-> !rot_qr_ready && !rot_inbuf_ready && !rot_inbuf_apri_ready)
  else $error("dsd_rotate: ready high in reset");

  // Handshakes hold until taken, except when a flush discards them
  assert_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_rob_alloc_valid && !rob_rot_alloc_ready && !jp_flush ##1 !jp_flush
      |-> rot_rob_alloc_valid && $stable(
      rot_rob_alloc_meta
  ))
  else $error("dsd_rotate: allocation request dropped or changed");

  assert_disp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_disp_valid && !disp_rot_ready && !jp_flush ##1 !jp_flush
      |-> rot_disp_valid && $stable(
      rot_disp_re
  ))
  else $error("dsd_rotate: RE to the dispatcher dropped or changed");

  // Nothing leaves during a flush
  assert_no_alloc_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |-> !rot_rob_alloc_valid)
  else $error("dsd_rotate: tag allocated during flush");

  assert_no_disp_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |-> !rot_disp_valid)
  else $error("dsd_rotate: RE sent during flush");

  // A group and its samples belong to the same job slot
  assert_slot_match :
  assert property (@(posedge clk) disable iff (!rst_n) issue_first |-> inbuf_rot_rx.slot == group_slot)
  else $error("dsd_rotate: sample slot differs from its group");

  // Every RE taken is whole: it has its group's NR, and at NR = 4 antennas
  // 4 to 7 are zero. An RE of the wrong shape comes from a fault in the input
  // buffer, and the sum over eight antennas would take it in silently.
  logic group_nr8_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_nr8_q <= 1'b0;
    end else if (qr_rot_valid && rot_qr_ready && !jp_flush) begin
      group_nr8_q <= qr_rot_group.nr8;
    end
  end

  assert_re_nr_of_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_first |-> inbuf_rot_rx.nr8 == group_nr8_q)
  else
    $error(
        "dsd_rotate: RE at NR = %0d in a group at NR = %0d",
        inbuf_rot_rx.nr8 ? 8 : 4,
        group_nr8_q ? 8 : 4
    );

  assert_re_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_first && !inbuf_rot_rx.nr8 |-> inbuf_rot_rx.y[MAX_RX-1:RX_PER_BEAT] == '0)
  else $error("dsd_rotate: RE at NR = 4 with samples on antennas 4 to 7");

  // Credits keep the output FIFO from overflowing
  assert_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready)
  else $error("dsd_rotate: output FIFO full on a push");

  assert_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 4'(OUT_DEPTH))
  else $error("dsd_rotate: more REs in flight than credits");

  // Tags reach the dispatcher in allocation order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_tag_q <= 1'b0;
      last_tag_q <= '0;
    end else if (jp_flush) begin
      have_tag_q <= 1'b0;
    end else if (disp_fire) begin
      have_tag_q <= 1'b1;
      last_tag_q <= rot_disp_re.tag;
    end
  end

  assert_tags_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_fire && have_tag_q && !jp_flush |-> rot_disp_re.tag == last_tag_q + 1'b1)
  else $error("dsd_rotate: tag out of order");

  // Last RE of a job is the fourth RE of its group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_in_group_q <= '0;
    end else if (jp_flush) begin
      re_in_group_q <= '0;
    end else if (alloc_fire) begin
      re_in_group_q <= re_in_group_q + 1'b1;
    end
  end

  assert_last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && rot_rob_alloc_meta.last |-> re_in_group_q == 2'd3)
  else $error("dsd_rotate: job end not on the fourth RE of a group");

  // Window bits run from a group's first RE without a gap
  logic prev_window_q;
  logic [CLS_GROUP_W-1:0] prev_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_window_q <= 1'b0;
      prev_group_q  <= '0;
    end else if (jp_flush) begin
      prev_window_q <= 1'b0;
    end else if (disp_fire) begin
      prev_window_q <= rot_disp_re.cls_window;
      prev_group_q  <= rot_disp_re.cls_group;
    end
  end

  assert_window_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_fire && rot_disp_re.cls_window && !rot_disp_re.cls_open |->
      prev_window_q && (prev_group_q == rot_disp_re.cls_group))
  else $error("dsd_rotate: window RE after the end of its group's window");

  assert_size_on_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_fire |-> (rot_disp_re.cls_open ? (rot_disp_re.cls_size <= VOTE_N_W'(VOTE_N_MAX)) :
                                            (rot_disp_re.cls_size == '0)))
  else $error("dsd_rotate: window size out of range or off the group's first RE");

  assert_interferers_above_ns :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_fire |-> (rot_disp_re.ns <= rot_disp_re.nt) &&
                    ((rot_disp_re.level_interferer & ((4'b1 << rot_disp_re.ns) - 4'b1)) == '0))
  else $error("dsd_rotate: interferer level below NS");

  // A sample of an iterative job is taken only with its record, and a plain
  // job never takes a record
  logic sample_fire;
  logic record_fire;

  assign sample_fire = inbuf_rot_valid && rot_inbuf_ready;
  assign record_fire = inbuf_rot_apri_valid && rot_inbuf_apri_ready;

  assert_record_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      !jp_flush |-> (record_fire == (sample_fire && group_iterative)))
  else $error("dsd_rotate: record and sample of an iterative job taken apart");

  assert_plain_no_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      !jp_flush && !group_iterative |-> !rot_inbuf_apri_ready)
  else $error("dsd_rotate: record port ready for a plain job");

  assert_record_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      apri_push |-> issue_first && (inbuf_rot_apri.slot == group_slot))
  else $error("dsd_rotate: record slot differs from its group");

  // Record FIFO: never full on a take, never empty when its RE leaves, and
  // never more records than REs holding a credit
  assert_record_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) apri_push |-> apri_in_ready)
  else $error("dsd_rotate: record FIFO full on a push");

  assert_record_fifo_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && head_iterative |-> apri_valid && apri_pop && (apri_head.slot == head_slot))
  else $error("dsd_rotate: iterative RE left without its record");

  assert_record_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apri_level <= in_flight) && (apri_level <= 4'(APRI_ROTATE_DEPTH)))
  else $error("dsd_rotate: more records than REs in flight");

  assert_record_fifo_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |=> apri_level == '0)
  else $error("dsd_rotate: record FIFO kept records over a flush");

  // Records leave in the order they were taken
  apri_rec_t record_order[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_order.delete();
    end else if (jp_flush) begin
      record_order.delete();
    end else begin
      if (apri_pop) begin
        if (record_order.size() == 0) begin
          $error("dsd_rotate: record popped with none taken");
        end else begin
          assert (apri_head == record_order[0])
          else $error("dsd_rotate: record FIFO out of order");
          void'(record_order.pop_front());
        end
      end
      if (apri_push) begin
        record_order.push_back(inbuf_rot_apri);
      end
    end
  end

  assert_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_idle |-> !rot_rob_alloc_valid && !rot_disp_valid)
  else $error("dsd_rotate: idle while holding an RE");

endmodule

bind dsd_rotate dsd_rotate_checker u_rotate_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .jp_flush            (jp_flush),
    .qr_rot_valid        (qr_rot_valid),
    .rot_qr_ready        (rot_qr_ready),
    .qr_rot_group        (qr_rot_group),
    .inbuf_rot_valid     (inbuf_rot_valid),
    .rot_inbuf_ready     (rot_inbuf_ready),
    .inbuf_rot_rx        (inbuf_rot_rx),
    .rot_rob_alloc_valid (rot_rob_alloc_valid),
    .rob_rot_alloc_ready (rob_rot_alloc_ready),
    .rot_rob_alloc_meta  (rot_rob_alloc_meta),
    .rot_disp_valid      (rot_disp_valid),
    .disp_rot_ready      (disp_rot_ready),
    .rot_disp_re         (rot_disp_re),
    .rot_idle            (rot_idle),
    .issue_first         (issue_first),
    .group_slot          (group_meta_q.slot),
    .out_push            (out_push),
    .out_in_ready        (out_in_ready),
    .in_flight           (in_flight_q),
    .inbuf_rot_apri_valid(inbuf_rot_apri_valid),
    .rot_inbuf_apri_ready(rot_inbuf_apri_ready),
    .inbuf_rot_apri      (inbuf_rot_apri),
    .group_iterative     (group_iterative_q),
    .apri_push           (apri_push),
    .apri_pop            (apri_pop),
    .apri_in_ready       (apri_in_ready),
    .apri_valid          (apri_valid),
    .apri_head           (apri_head),
    .apri_level          (apri_level),
    .head_iterative      (head_iterative),
    .head_slot           (out_data.meta.slot)
);
