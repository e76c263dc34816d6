// Assertions for dsd_input_apri_path
`include "dsd_cover.svh"

module dsd_input_apri_checker
  import dsd_pkg::*;
#(
    parameter int BEAT_W  = 17,
    parameter int HELD_W  = 10,
    parameter int LEVEL_W = 10,
    parameter int USED_W  = 2,
    parameter int CLAMP_W = 5
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     run,
    input logic                                     active,
    input logic                                     flush,
    input logic                                     discard,
    input logic                                     drop,
    input logic                                     intake_idle,
    input logic                                     idle,
    input logic                                     s_axis_apri_tvalid,
    input logic                                     s_axis_apri_tready,
    input logic      [      AXIS_W-1:0]             s_axis_apri_tdata,
    input logic                                     s_axis_apri_tlast,
    input logic      [APRI_TUSER_W-1:0]             s_axis_apri_tuser,
    input logic                                     inbuf_rot_apri_valid,
    input logic                                     rot_inbuf_apri_ready,
    input apri_rec_t                                inbuf_rot_apri,
    input logic                                     hold_valid,
    input logic                                     hold_pop,
    input logic                                     drop_all,
    input logic                                     push,
    input logic                                     fifo_ready,
    input logic                                     iterative,
    input logic                                     reject,
    input logic      [      BEAT_W-1:0]             beats,
    input logic      [      SLOT_W-1:0]             slot,
    input logic      [      HELD_W-1:0]             held,
    input logic      [     LEVEL_W-1:0]             fifo_level,
    input logic      [      USED_W-1:0]             window_count,
    input logic      [      USED_W-1:0]             used,
    input logic      [   NUM_SLOTS-1:0][BEAT_W-1:0] kept,
    input logic                                     job_valid,
    input logic      [      USED_W-1:0]             needed,
    input logic                                     dropped_packet,
    input logic      [     CLAMP_W-1:0]             clamped,
    input logic                                     waiting,
    input logic                                     held_for_later
);

  logic taken;
  logic [HELD_W:0] in_block;

  assign taken = inbuf_rot_apri_valid && rot_inbuf_apri_ready;
  assign in_block = (HELD_W + 1)'(held) + (HELD_W + 1)'(hold_valid);

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  assert_ready_low_in_reset :
  assert property (@(posedge clk) clock_seen && !rst_n |-> !s_axis_apri_tready)
  else $error("dsd_input_apri: TREADY high in reset");

  // Sender and unit handshakes
  assert_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_apri_tvalid && !s_axis_apri_tready |=> s_axis_apri_tvalid &&
      $stable(
      s_axis_apri_tdata
  ) && $stable(
      s_axis_apri_tlast
  ) && $stable(
      s_axis_apri_tuser
  ))
  else $error("dsd_input_apri: a-priori beat dropped or changed by its sender");

  assert_record_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      inbuf_rot_apri_valid && !rot_inbuf_apri_ready |=> (inbuf_rot_apri_valid &&
      $stable(
      inbuf_rot_apri
  )) || flush)
  else $error("dsd_input_apri: record withdrawn or changed before the rotation took it");

  assert_no_record_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !inbuf_rot_apri_valid)
  else $error("dsd_input_apri: record offered during a flush");

  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !inbuf_rot_apri_valid)
  else $error("dsd_input_apri: idle while offering a record");

  assert_record_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) inbuf_rot_apri_valid |-> job_valid)
  else $error("dsd_input_apri: record offered with no iterative job");

  assert_filler_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      inbuf_rot_apri_valid && inbuf_rot_apri.missing |-> inbuf_rot_apri.llr == '0)
  else $error("dsd_input_apri: filler record with a nonzero lane");

  // Held-beat count: it is the FIFO and the window, and with the intake register
  // never more than the limit
  assert_held_is_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (HELD_W + 1)'(held) == (HELD_W + 1)'(fifo_level) + (HELD_W + 1)'(window_count))
  else
    $error(
        "dsd_input_apri: held count %0d, FIFO %0d and window %0d", held, fifo_level, window_count
    );

  assert_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_block <= (HELD_W + 1)'(APRI_HELD_BEATS))
  else $error("dsd_input_apri: %0d beats held", in_block);

  assert_ready_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_apri_tready && !flush |-> (HELD_W + 1)'(held) + (HELD_W + 1)'(push) <
      (HELD_W + 1)'(APRI_HELD_BEATS))
  else $error("dsd_input_apri: TREADY high with %0d beats held", held);

  assert_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_apri_tready && hold_valid |-> hold_pop || drop_all)
  else $error("dsd_input_apri: TREADY high while the intake register stays full");

  // FIFO writes: only kept beats of an iterative job, never past its length or during a flush
  assert_push_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready && hold_valid)
  else $error("dsd_input_apri: FIFO write without room or beat");

  assert_push_iterative :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> iterative && !reject && !flush)
  else $error("dsd_input_apri: beat kept for a plain or rejected job or in a flush");

  assert_kept_bound :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> kept[slot] < beats)
  else $error("dsd_input_apri: beat kept past the job's length");

  assert_clamped_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !push |-> clamped == '0)
  else $error("dsd_input_apri: clamped bytes counted for a beat not kept");

  assert_used_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) used <= window_count)
  else $error("dsd_input_apri: %0d beats used up from a window of %0d", used, window_count);

  assert_fifo_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> fifo_level == '0)
  else $error("dsd_input_apri: flush left beats in the a-priori FIFO");

  // Dropped packets are judged by a running job and leave the holding register
  assert_dropped_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) dropped_packet |-> active && !flush && !drop)
  else $error("dsd_input_apri: packet dropped outside a job or during a flush");

  assert_dropped_popped :
  assert property (@(posedge clk) disable iff (!rst_n) dropped_packet |-> hold_pop)
  else $error("dsd_input_apri: dropped start beat kept");

  // Release after a failed status write: only between jobs, the held beat
  // goes, and the stream takes every beat while the drop lasts
  assert_release_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !active && !flush && intake_idle)
  else $error("dsd_input_apri: input released while a job or a flush runs");

  assert_discard_empties :
  assert property (@(posedge clk) disable iff (!rst_n) discard |=> !hold_valid)
  else $error("dsd_input_apri: held beat kept through a discard");

  assert_drop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) drop && run |-> s_axis_apri_tready)
  else $error("dsd_input_apri: TREADY low during the drop");

  assert_drop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !push && !dropped_packet)
  else $error("dsd_input_apri: dropped beat went on");

  // Cover points
  `DSD_COVER(apri_straddle, taken && !inbuf_rot_apri.missing && needed == USED_W'(3))
  `DSD_COVER(apri_filler, taken && inbuf_rot_apri.missing)
  `DSD_COVER(apri_clamped, clamped != '0)
  `DSD_COVER(apri_stray_dropped, dropped_packet && !iterative)
  `DSD_COVER(apri_stale_iterative, dropped_packet && iterative)
  `DSD_COVER(apri_held_next, waiting && !iterative && held_for_later)
  `DSD_COVER(apri_lead_full, s_axis_apri_tvalid && in_block == (HELD_W + 1)'(APRI_HELD_BEATS))

endmodule

bind dsd_input_apri_path dsd_input_apri_checker #(
    .BEAT_W (BEAT_W),
    .HELD_W ($clog2(dsd_pkg::APRI_HELD_BEATS + 1)),
    .LEVEL_W(FIFO_LEVEL_W),
    .USED_W (USED_W),
    .CLAMP_W(CLAMP_W)
) u_input_apri_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(ctrl_apri_run),
    .active(ctrl_apri_active),
    .flush(ctrl_apri_flush),
    .discard(ctrl_apri_discard),
    .drop(ctrl_apri_drop),
    .intake_idle(u_intake.state == dsd_pkg::INTAKE_IDLE),
    .idle(apri_ctrl_idle),
    .s_axis_apri_tvalid(s_axis_apri_tvalid),
    .s_axis_apri_tready(s_axis_apri_tready),
    .s_axis_apri_tdata(s_axis_apri_tdata),
    .s_axis_apri_tlast(s_axis_apri_tlast),
    .s_axis_apri_tuser(s_axis_apri_tuser),
    .inbuf_rot_apri_valid(inbuf_rot_apri_valid),
    .rot_inbuf_apri_ready(rot_inbuf_apri_ready),
    .inbuf_rot_apri(inbuf_rot_apri),
    .hold_valid(u_intake.u_seq.hold_valid_q),
    .hold_pop(u_intake.u_seq.hold_pop),
    .drop_all(u_intake.u_seq.drop_now),
    .push(u_intake.push),
    .fifo_ready(fifo_apri_ready),
    .iterative(u_intake.iterative_q),
    .reject(u_intake.reject_q),
    .beats(u_intake.beats_q),
    .slot(u_intake.slot_q),
    .held(u_intake.held_q),
    .fifo_level(fifo_level),
    .window_count(u_unpack.count_q),
    .used(unpack_apri_used),
    .kept(apri_unpack_kept),
    .job_valid(u_unpack.job_valid),
    .needed(u_unpack.needed),
    .dropped_packet(inbuf_health_apri_dropped),
    .clamped(inbuf_health_apri_clamped),
    .waiting(u_intake.state == dsd_pkg::INTAKE_WAIT && u_intake.u_seq.hold_valid_q &&
             u_intake.u_seq.head_start),
    .held_for_later(u_intake.u_seq.seq_window)
);
