// Channel stream intake of the input buffer
//
// The sequence module holds and judges each beat, and we tell it whether the
// held beat sits in its place as header or row. Beats in their place go to the
// channel FIFO, and the group builder behind it turns them into groups. A lead
// counter keeps the job's channel beats within the specified lead over the
// received samples, so the FIFO never has to hold more than that. A PRB has
// NR rows per matrix, and the lead is one PRB at NR = 8 against two at NR = 4.
module dsd_input_chan
  import dsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channel stream
    input  logic                    s_axis_chan_tvalid,
    output logic                    s_axis_chan_tready,
    input  logic [      AXIS_W-1:0] s_axis_chan_tdata,
    input  logic                    s_axis_chan_tlast,
    input  logic [CHAN_TUSER_W-1:0] s_axis_chan_tuser,

    // Running job
    input logic             ctrl_chan_run,
    input logic             ctrl_chan_active,
    input logic             ctrl_chan_finish,
    input logic             ctrl_chan_flush,
    input logic             ctrl_chan_abandon_framing,
    input logic             ctrl_chan_abandon_timeout,
    input logic             ctrl_chan_discard,
    input logic             ctrl_chan_drop,
    input logic [SEQ_W-1:0] ctrl_chan_seq,
    input logic [SYM_W-1:0] ctrl_chan_last_symbol,
    input logic [PRB_W-1:0] ctrl_chan_last_prb,
    input logic             ctrl_chan_reject,
    input logic             ctrl_chan_nr8,

    // Sample groups written by the sample intake
    input logic rx_chan_group_end,
    input logic rx_chan_prb_end,
    input logic rx_chan_ended,

    // Job events
    output logic chan_ctrl_started,
    output logic chan_ctrl_newer,
    output logic chan_ctrl_stale,
    output logic chan_ctrl_length_error,
    output logic chan_ctrl_nr_mismatch,
    output logic chan_ctrl_done,
    output logic chan_ctrl_idle,
    output logic chan_group_ended,

    // Held beat, for the a-priori intake's plain-job rule
    output logic chan_ctrl_held,
    output logic chan_ctrl_pop,

    // Time-out view of the previous cycle
    output logic chan_ctrl_ready_owed,
    output logic chan_ctrl_fresh,
    output logic chan_ctrl_take,

    // Drain allowance events
    output logic chan_drain_packet,
    output logic chan_drain_packet_last,
    output logic chan_drain_own_start,
    output logic chan_drain_drop,
    output logic chan_drain_ending,

    // Beats to the channel FIFO
    output logic              chan_fifo_valid,
    input  logic              fifo_chan_ready,
    output logic [AXIS_W-1:0] chan_fifo_data
);

  localparam int SEQ_LSB = 48;
  localparam int USER_START = 0;
  localparam int USER_HEADER = 1;
  localparam int PRB_BEATS_4 = 1 + MATRICES_PER_PRB * RX_PER_BEAT;
  localparam int PRB_BEATS_8 = 1 + MATRICES_PER_PRB * MAX_RX;
  localparam int BEAT_W = $clog2(PRB_BEATS_8);
  localparam logic [BEAT_W-1:0] LAST_BEAT_4 = BEAT_W'(PRB_BEATS_4 - 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT_8 = BEAT_W'(PRB_BEATS_8 - 1);

  // Lead over the samples: the first group's header and rows, then two PRBs
  // at NR = 4 or one at NR = 8
  localparam int LEAD_START_4 = 1 + RX_PER_BEAT + 2 * PRB_BEATS_4;
  localparam int LEAD_START_8 = 1 + MAX_RX + PRB_BEATS_8;
  localparam int LEAD_MAX = PRB_BEATS_8 * (2 ** PRB_W) * (2 ** SYM_W) + LEAD_START_8;
  localparam int LEAD_W = $clog2(LEAD_MAX + 1);

  // Held beat: the header flag above the beat
  localparam int HELD_W = 1 + AXIS_W;

  intake_state_e state;
  logic hold_valid;
  logic hold_pop;
  logic [HELD_W-1:0] hold_data;
  logic head_header;
  logic head_last;
  logic write_beat;

  // Position of the next beat in the packet
  logic [SYM_W-1:0] symbol_q;
  logic [PRB_W-1:0] prb_q;
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] last_beat;
  logic expect_header;
  logic final_beat;

  // Lead over the samples
  logic [LEAD_W-1:0] lead_q;
  logic [LEAD_W-1:0] lead_step;
  logic [LEAD_W-1:0] lead_start;
  logic [LEAD_W-1:0] group_step;
  logic lead_stop;

  assign head_header = hold_data[AXIS_W];
  assign last_beat = ctrl_chan_nr8 ? LAST_BEAT_8 : LAST_BEAT_4;
  assign expect_header = (beat_q == '0);
  assign final_beat = (symbol_q == ctrl_chan_last_symbol) && (prb_q == ctrl_chan_last_prb) &&
                      (beat_q == last_beat);

  // The lead holds only the job's own beats, and only while samples can still
  // come. The beat taken while the packet's final beat leaves is not the job's.
  assign lead_stop = (state == INTAKE_BODY) && !rx_chan_ended &&
                     !(hold_pop && (head_last || final_beat)) &&
                     (lead_q <= LEAD_W'(hold_valid));

  // Framing and sequence. A beat out of its place as header or row ends the
  // packet, and the rest is dropped up to TLAST.
  dsd_input_seq #(
      .DATA_W (HELD_W),
      .SEQ_LSB(SEQ_LSB)
  ) u_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axis_tvalid           (s_axis_chan_tvalid),
      .s_axis_tready           (s_axis_chan_tready),
      .s_axis_data             ({s_axis_chan_tuser[USER_HEADER], s_axis_chan_tdata}),
      .s_axis_tlast            (s_axis_chan_tlast),
      .s_axis_start            (s_axis_chan_tuser[USER_START]),
      .ctrl_seq_run            (ctrl_chan_run),
      .ctrl_seq_active         (ctrl_chan_active),
      .ctrl_seq_finish         (ctrl_chan_finish),
      .ctrl_seq_flush          (ctrl_chan_flush),
      .ctrl_seq_abandon_framing(ctrl_chan_abandon_framing),
      .ctrl_seq_abandon_timeout(ctrl_chan_abandon_timeout),
      .ctrl_seq_discard        (ctrl_chan_discard),
      .ctrl_seq_drop           (ctrl_chan_drop),
      .ctrl_seq_number         (ctrl_chan_seq),
      .ctrl_seq_plain          (1'b0),
      .ctrl_seq_plain_ended    (1'b0),
      .ctrl_seq_plain_wait     (1'b0),
      .intake_seq_room         (!lead_stop),
      .intake_seq_misplaced    (head_header != expect_header),
      .intake_seq_final        (final_beat),
      .intake_seq_can_take     (ctrl_chan_reject || fifo_chan_ready),
      .intake_seq_length_check (1'b1),
      .intake_seq_drop_done    (ctrl_chan_active),
      .intake_seq_nr_check     (head_header),
      .intake_seq_nr_differs   (hold_data[CHAN_HEADER_NR_BIT] != ctrl_chan_nr8),
      .seq_intake_valid        (hold_valid),
      .seq_intake_data         (hold_data),
      .seq_intake_last         (head_last),
      .seq_intake_pop          (hold_pop),
      .seq_intake_take         (write_beat),
      .seq_intake_state        (state),
      .seq_intake_state_next   (),
      .seq_ctrl_started        (chan_ctrl_started),
      .seq_ctrl_newer          (chan_ctrl_newer),
      .seq_ctrl_stale          (chan_ctrl_stale),
      .seq_ctrl_length_error   (chan_ctrl_length_error),
      .seq_ctrl_nr_mismatch    (chan_ctrl_nr_mismatch),
      .seq_ctrl_ready_owed     (chan_ctrl_ready_owed),
      .seq_ctrl_fresh          (chan_ctrl_fresh),
      .seq_ctrl_take           (chan_ctrl_take),
      .seq_drain_packet        (chan_drain_packet),
      .seq_drain_packet_last   (chan_drain_packet_last),
      .seq_drain_own_start     (chan_drain_own_start),
      .seq_drain_drop          (chan_drain_drop),
      .seq_drain_ending        (chan_drain_ending)
  );

  // Packet position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_q <= '0;
      prb_q    <= '0;
      beat_q   <= '0;
    end else if (state == INTAKE_IDLE) begin
      symbol_q <= '0;
      prb_q    <= '0;
      beat_q   <= '0;
    end else if (write_beat) begin
      if (beat_q == last_beat) begin
        beat_q <= '0;
        if (prb_q == ctrl_chan_last_prb) begin
          prb_q    <= '0;
          symbol_q <= symbol_q + 1'b1;
        end else begin
          prb_q <= prb_q + 1'b1;
        end
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Lead counter: beats the job may still send, one fewer per beat taken and
  // one group's beats more (with the next header at a PRB end) per sample group
  assign lead_start = ctrl_chan_nr8 ? LEAD_W'(LEAD_START_8) : LEAD_W'(LEAD_START_4);
  assign group_step = ctrl_chan_nr8 ? LEAD_W'(MAX_RX) : LEAD_W'(RX_PER_BEAT);
  assign lead_step  = rx_chan_group_end ? group_step + LEAD_W'(rx_chan_prb_end) : '0;

  // The start value is loaded while idle, and the last idle cycle of a job
  // already sees its NR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= LEAD_W'(LEAD_START_4);
    end else if (state == INTAKE_IDLE) begin
      lead_q <= lead_start;
    end else if (write_beat || rx_chan_group_end) begin
      lead_q <= lead_q + lead_step - LEAD_W'(write_beat);
    end
  end

  // FIFO write; a rejected job's beats are only counted
  assign chan_fifo_valid = write_beat && !ctrl_chan_reject;
  assign chan_fifo_data = hold_data[AXIS_W-1:0];

  // Job events
  assign chan_ctrl_done = (state == INTAKE_DONE);
  assign chan_ctrl_idle = (state == INTAKE_IDLE);
  assign chan_group_ended = (state == INTAKE_DONE) || (state == INTAKE_DROP);
  assign chan_ctrl_held = hold_valid;
  assign chan_ctrl_pop = hold_pop;

endmodule
