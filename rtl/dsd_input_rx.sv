// Received-sample stream intake of the input buffer
//
// The sequence module holds and judges each beat. An RE takes one beat at
// NR = 4 and two at NR = 8, where we keep the first beat in a half register
// and write the whole RE to the y FIFO with the second. A packet cut between
// the two beats leaves the half register unused. Once the input of the job
// has ended the missing REs are written as zero samples, so the RE count of
// the job never changes.
module dsd_input_rx
  import dsd_pkg::*;
#(
    parameter int RE_COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Received-sample stream
    input  logic                  s_axis_rx_tvalid,
    output logic                  s_axis_rx_tready,
    input  logic [    AXIS_W-1:0] s_axis_rx_tdata,
    input  logic                  s_axis_rx_tlast,
    input  logic [RX_TUSER_W-1:0] s_axis_rx_tuser,

    // Running job
    input logic              ctrl_rx_run,
    input logic              ctrl_rx_active,
    input logic              ctrl_rx_finish,
    input logic              ctrl_rx_flush,
    input logic              ctrl_rx_abandon_framing,
    input logic              ctrl_rx_abandon_timeout,
    input logic              ctrl_rx_discard,
    input logic              ctrl_rx_drop,
    input logic [SLOT_W-1:0] ctrl_rx_slot,
    input logic [ SEQ_W-1:0] ctrl_rx_seq,
    input logic [ SYM_W-1:0] ctrl_rx_last_symbol,
    input logic [ PRB_W-1:0] ctrl_rx_last_prb,
    input logic              ctrl_rx_reject,
    input logic              ctrl_rx_nr8,

    // Job events
    output logic rx_ctrl_started,
    output logic rx_ctrl_newer,
    output logic rx_ctrl_stale,
    output logic rx_ctrl_length_error,
    output logic rx_ctrl_nr_mismatch,
    output logic rx_ctrl_done,
    output logic rx_ctrl_idle,

    // Held beat, for the a-priori intake's plain-job rule
    output logic rx_ctrl_held,
    output logic rx_ctrl_pop,

    // Time-out view of the previous cycle
    output logic rx_ctrl_ready_owed,
    output logic rx_ctrl_fresh,
    output logic rx_ctrl_take,

    // Drain allowance events
    output logic rx_drain_packet,
    output logic rx_drain_packet_last,
    output logic rx_drain_own_start,
    output logic rx_drain_drop,
    output logic rx_drain_ending,

    // Progress seen by the channel intake and the group builder
    output logic                  rx_chan_group_end,
    output logic                  rx_chan_prb_end,
    output logic                  rx_chan_ended,
    output logic [RE_COUNT_W-1:0] rx_group_count,
    output logic                  rx_group_filling,
    output logic [RE_COUNT_W-1:0] rx_group_fill_start,

    // Samples to the y FIFO
    output logic rx_fifo_valid,
    input  logic fifo_rx_ready,
    output rx_t  rx_fifo_data
);

  localparam int RES_PER_PRB = GROUP_RES * GROUPS_PER_PRB;
  localparam int RE_W = $clog2(RES_PER_PRB);
  localparam int USER_START = 0;
  localparam int USER_SEQ_LSB = 1;
  localparam logic [RE_W-1:0] LAST_RE = RE_W'(RES_PER_PRB - 1);
  localparam int GROUP_RE_W = $clog2(GROUP_RES);
  localparam logic [GROUP_RE_W-1:0] LAST_GROUP_RE = GROUP_RE_W'(GROUP_RES - 1);

  // Held beat: the NR bit and the sequence number above the samples
  localparam int HELD_W = 1 + SEQ_W + AXIS_W;
  localparam int HELD_NR_BIT = SEQ_W + AXIS_W;

  intake_state_e state;
  logic [HELD_W-1:0] hold_data;
  logic can_push;
  logic can_take;
  logic take_beat;
  logic push_data;
  logic push_filler;
  logic push_any;

  // First beat of an RE at NR = 8
  logic second_q;
  logic half_drop;
  logic re_beat_last;
  logic [AXIS_W-1:0] half_q;

  // Position of the next RE
  logic [SYM_W-1:0] symbol_q;
  logic [PRB_W-1:0] prb_q;
  logic [RE_W-1:0] re_q;
  logic res_complete_q;
  logic [RE_COUNT_W-1:0] count_q;
  logic filling_q;
  logic [RE_COUNT_W-1:0] fill_start_q;
  logic final_re;

  assign final_re = (symbol_q == ctrl_rx_last_symbol) && (prb_q == ctrl_rx_last_prb) &&
                    (re_q == LAST_RE);
  assign can_push = ctrl_rx_reject || fifo_rx_ready;
  assign re_beat_last = !ctrl_rx_nr8 || second_q;
  assign can_take = can_push || !re_beat_last;

  // Framing and sequence. Samples drain only during a flush.
  dsd_input_seq #(
      .DATA_W      (HELD_W),
      .SEQ_LSB     (AXIS_W),
      .DROP_BY_BEAT(1'b0)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_rx_tvalid),
      .s_axis_tready(s_axis_rx_tready),
      .s_axis_data({
        s_axis_rx_tuser[RX_TUSER_NR_BIT], s_axis_rx_tuser[USER_SEQ_LSB+:SEQ_W], s_axis_rx_tdata
      }),
      .s_axis_tlast(s_axis_rx_tlast),
      .s_axis_start(s_axis_rx_tuser[USER_START]),
      .ctrl_seq_run(ctrl_rx_run),
      .ctrl_seq_active(ctrl_rx_active),
      .ctrl_seq_finish(ctrl_rx_finish),
      .ctrl_seq_flush(ctrl_rx_flush),
      .ctrl_seq_abandon_framing(ctrl_rx_abandon_framing),
      .ctrl_seq_abandon_timeout(ctrl_rx_abandon_timeout),
      .ctrl_seq_discard(ctrl_rx_discard),
      .ctrl_seq_drop(ctrl_rx_drop),
      .ctrl_seq_number(ctrl_rx_seq),
      .ctrl_seq_plain(1'b0),
      .ctrl_seq_plain_ended(1'b0),
      .ctrl_seq_plain_wait(1'b0),
      .intake_seq_room(1'b1),
      .intake_seq_misplaced(1'b0),
      .intake_seq_final(final_re && re_beat_last),
      .intake_seq_can_take(can_take),
      .intake_seq_length_check(1'b1),
      .intake_seq_drop_done(1'b0),
      .intake_seq_nr_check(1'b1),
      .intake_seq_nr_differs(hold_data[HELD_NR_BIT] != ctrl_rx_nr8),
      .seq_intake_valid(rx_ctrl_held),
      .seq_intake_data(hold_data),
      .seq_intake_last(),
      .seq_intake_pop(rx_ctrl_pop),
      .seq_intake_take(take_beat),
      .seq_intake_state(state),
      .seq_intake_state_next(),
      .seq_ctrl_started(rx_ctrl_started),
      .seq_ctrl_newer(rx_ctrl_newer),
      .seq_ctrl_stale(rx_ctrl_stale),
      .seq_ctrl_length_error(rx_ctrl_length_error),
      .seq_ctrl_nr_mismatch(rx_ctrl_nr_mismatch),
      .seq_ctrl_ready_owed(rx_ctrl_ready_owed),
      .seq_ctrl_fresh(rx_ctrl_fresh),
      .seq_ctrl_take(rx_ctrl_take),
      .seq_drain_packet(rx_drain_packet),
      .seq_drain_packet_last(rx_drain_packet_last),
      .seq_drain_own_start(rx_drain_own_start),
      .seq_drain_drop(rx_drain_drop),
      .seq_drain_ending(rx_drain_ending)
  );

  // RE assembly. The half register is only ever read with the second beat
  // that follows it in the same packet.
  assign push_data = take_beat && re_beat_last;

  assign half_drop = (state == INTAKE_IDLE) || (state == INTAKE_DONE) || (state == INTAKE_DROP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (half_drop || (take_beat && ctrl_rx_nr8)) begin
      second_q <= !half_drop && !second_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat && ctrl_rx_nr8 && !second_q) begin
      half_q <= hold_data[AXIS_W-1:0];
    end
  end

  // Zero fillers once the input has ended
  assign push_filler = ctrl_rx_active && !ctrl_rx_reject && !ctrl_rx_flush && !res_complete_q &&
                       fifo_rx_ready && (state == INTAKE_DONE);
  assign push_any = push_data || push_filler;

  // RE position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_q       <= '0;
      prb_q          <= '0;
      re_q           <= '0;
      res_complete_q <= 1'b0;
    end else if (state == INTAKE_IDLE) begin
      symbol_q       <= '0;
      prb_q          <= '0;
      re_q           <= '0;
      res_complete_q <= 1'b0;
    end else if (push_any) begin
      if (final_re) begin
        res_complete_q <= 1'b1;
      end
      if (re_q == LAST_RE) begin
        re_q <= '0;
        if (prb_q == ctrl_rx_last_prb) begin
          prb_q    <= '0;
          symbol_q <= symbol_q + 1'b1;
        end else begin
          prb_q <= prb_q + 1'b1;
        end
      end else begin
        re_q <= re_q + 1'b1;
      end
    end
  end

  // Progress seen by the group builder, which marks groups with missing samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      filling_q    <= 1'b0;
      fill_start_q <= '0;
    end else if (state == INTAKE_IDLE) begin
      count_q      <= '0;
      filling_q    <= 1'b0;
      fill_start_q <= '0;
    end else begin
      if (push_any) begin
        count_q <= count_q + 1'b1;
      end
      if (push_filler && !filling_q) begin
        filling_q    <= 1'b1;
        fill_start_q <= count_q;
      end
    end
  end

  assign rx_group_count = count_q;
  assign rx_group_filling = filling_q;
  assign rx_group_fill_start = fill_start_q;

  // Sample groups for the channel lead, fillers included
  assign rx_chan_group_end = push_any && (re_q[GROUP_RE_W-1:0] == LAST_GROUP_RE);
  assign rx_chan_prb_end = push_any && (re_q == LAST_RE);
  assign rx_chan_ended = (state == INTAKE_DONE) || (state == INTAKE_DROP);

  // FIFO write
  assign rx_fifo_valid = push_any && !ctrl_rx_reject;
  always_comb begin
    rx_fifo_data.slot = ctrl_rx_slot;
    rx_fifo_data.nr8 = ctrl_rx_nr8;
    rx_fifo_data.y = '0;
    if (push_data) begin
      for (int r = 0; r < RX_PER_BEAT; r++) begin
        if (ctrl_rx_nr8) begin
          rx_fifo_data.y[r] = half_q[32*r+:32];
          rx_fifo_data.y[RX_PER_BEAT+r] = hold_data[32*r+:32];
        end else begin
          rx_fifo_data.y[r] = hold_data[32*r+:32];
        end
      end
    end
  end

  // Job events
  assign rx_ctrl_done = (state == INTAKE_DONE) && (ctrl_rx_reject || res_complete_q);
  assign rx_ctrl_idle = (state == INTAKE_IDLE);

endmodule
