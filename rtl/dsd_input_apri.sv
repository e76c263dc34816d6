// A-priori stream intake of the input buffer
//
// The sequence module judges the beats as on the sample stream, with the
// plain-job rule switched on for jobs without an a-priori packet. Beats kept
// for an iterative job are converted to apri_byte_t and written to the a-priori
// FIFO, and READY follows a count of the beats held up to the unpacker.
module dsd_input_apri
  import dsd_pkg::*;
#(
    parameter  int BEAT_W  = 17,
    localparam int HELD_W  = $clog2(APRI_HELD_BEATS + 1),
    localparam int CLAMP_W = $clog2(AXIS_LLRS + 1),
    localparam int USED_W  = $clog2(APRI_UNPACK_BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    // A-priori stream
    input  logic                    s_axis_apri_tvalid,
    output logic                    s_axis_apri_tready,
    input  logic [      AXIS_W-1:0] s_axis_apri_tdata,
    input  logic [  AXIS_BYTES-1:0] s_axis_apri_tkeep,
    input  logic                    s_axis_apri_tlast,
    input  logic [APRI_TUSER_W-1:0] s_axis_apri_tuser,

    // Running job
    input logic              ctrl_apri_run,
    input logic              ctrl_apri_accept,
    input logic [SLOT_W-1:0] ctrl_apri_accept_slot,
    input logic [ SEQ_W-1:0] ctrl_apri_accept_seq,
    input logic              ctrl_apri_accept_iterative,
    input logic              ctrl_apri_accept_reject,
    input logic              ctrl_apri_length_load,
    input logic [BEAT_W-1:0] ctrl_apri_length_beats,
    input logic              ctrl_apri_length_half,
    input logic              ctrl_apri_active,
    input logic              ctrl_apri_finish,
    input logic              ctrl_apri_others_ended,
    input logic              ctrl_apri_others_busy,
    input logic              ctrl_apri_flush,
    input logic              ctrl_apri_abandon_framing,
    input logic              ctrl_apri_abandon_timeout,
    input logic              ctrl_apri_discard,
    input logic              ctrl_apri_drop,

    // Job events
    output logic apri_ctrl_started,
    output logic apri_ctrl_newer,
    output logic apri_ctrl_length_error,
    output logic apri_ctrl_done,
    output logic apri_ctrl_idle,

    // Time-out view of the previous cycle
    output logic apri_ctrl_ready_owed,
    output logic apri_ctrl_fresh,
    output logic apri_ctrl_take,

    // Drain allowance events
    output logic apri_drain_packet,
    output logic apri_drain_packet_last,
    output logic apri_drain_own_start,
    output logic apri_drain_drop,
    output logic apri_drain_ending,

    // Beats to the a-priori FIFO
    output logic                       apri_fifo_valid,
    input  logic                       fifo_apri_ready,
    output apri_byte_t [AXIS_LLRS-1:0] apri_fifo_data,

    // Progress of each slot's job, and beats used up by the unpacker
    output logic [NUM_SLOTS-1:0][BEAT_W-1:0] apri_unpack_kept,
    output logic [NUM_SLOTS-1:0]             apri_unpack_ended,
    input  logic [   USED_W-1:0]             unpack_apri_used,

    // Health events
    output logic               inbuf_health_apri_dropped,
    output logic [CLAMP_W-1:0] inbuf_health_apri_clamped
);

  localparam int USER_START = 0;
  localparam int USER_SEQ_LSB = 1;
  localparam logic [HELD_W-1:0] HELD_LIMIT = HELD_W'(APRI_HELD_BEATS - 1);
  localparam logic [7:0] BYTE_MIN = 8'h80;
  localparam int HALF_BEAT = AXIS_LLRS / 2;

  // Held beat: the sequence number above the LLRs
  localparam int BEAT_DATA_W = SEQ_W + AXIS_W;

  intake_state_e state;
  intake_state_e state_next;
  logic [BEAT_DATA_W-1:0] hold_data;

  // Job registers
  logic [SLOT_W-1:0] slot_q;
  logic [SEQ_W-1:0] seq_q;
  logic iterative_q;
  logic reject_q;
  logic [BEAT_W-1:0] beats_q;
  logic half_q;
  logic [BEAT_W-1:0] taken_q;

  // Beats of the job's own packet
  logic final_beat;
  logic push;
  logic take;
  logic keeping;
  logic keeping_next;

  // Held beats and per-slot progress
  logic [HELD_W-1:0] held_q;
  logic [BEAT_W-1:0] kept_q[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] ended_q;
  logic count_ok;

  assign final_beat = (taken_q + 1'b1 == beats_q);
  assign push = take && !reject_q;

  // READY: one beat in the holding register and the held count below the limit
  assign count_ok = (held_q < HELD_LIMIT) || ((held_q == HELD_LIMIT) && !push);

  // Framing and sequence, with the plain-job rule. A rejected job's packet is
  // taken up to its TLAST without a length check.
  dsd_input_seq #(
      .DATA_W           (BEAT_DATA_W),
      .SEQ_LSB          (AXIS_W),
      .STALE_REJUDGE    (1'b1),
      .ABANDON_ENDS_DROP(1'b0)
  ) u_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axis_tvalid           (s_axis_apri_tvalid),
      .s_axis_tready           (s_axis_apri_tready),
      .s_axis_data             ({s_axis_apri_tuser[USER_SEQ_LSB+:SEQ_W], s_axis_apri_tdata}),
      .s_axis_tlast            (s_axis_apri_tlast),
      .s_axis_start            (s_axis_apri_tuser[USER_START]),
      .ctrl_seq_run            (ctrl_apri_run),
      .ctrl_seq_active         (ctrl_apri_active),
      .ctrl_seq_finish         (ctrl_apri_finish),
      .ctrl_seq_flush          (ctrl_apri_flush),
      .ctrl_seq_abandon_framing(ctrl_apri_abandon_framing),
      .ctrl_seq_abandon_timeout(ctrl_apri_abandon_timeout),
      .ctrl_seq_discard        (ctrl_apri_discard),
      .ctrl_seq_drop           (ctrl_apri_drop),
      .ctrl_seq_number         (seq_q),
      .ctrl_seq_plain          (!iterative_q),
      .ctrl_seq_plain_ended    (!iterative_q && ctrl_apri_others_ended),
      .ctrl_seq_plain_wait     (!iterative_q && ctrl_apri_others_busy),
      .intake_seq_room         (count_ok),
      .intake_seq_misplaced    (1'b0),
      .intake_seq_final        (!reject_q && final_beat),
      .intake_seq_can_take     (reject_q || fifo_apri_ready),
      .intake_seq_length_check (!reject_q),
      .intake_seq_drop_done    (1'b0),
      .intake_seq_nr_check     (1'b0),
      .intake_seq_nr_differs   (1'b0),
      .seq_intake_valid        (),
      .seq_intake_data         (hold_data),
      .seq_intake_last         (),
      .seq_intake_pop          (),
      .seq_intake_take         (take),
      .seq_intake_state        (state),
      .seq_intake_state_next   (state_next),
      .seq_ctrl_started        (apri_ctrl_started),
      .seq_ctrl_newer          (apri_ctrl_newer),
      .seq_ctrl_stale          (inbuf_health_apri_dropped),
      .seq_ctrl_length_error   (apri_ctrl_length_error),
      .seq_ctrl_nr_mismatch    (),
      .seq_ctrl_ready_owed     (apri_ctrl_ready_owed),
      .seq_ctrl_fresh          (apri_ctrl_fresh),
      .seq_ctrl_take           (apri_ctrl_take),
      .seq_drain_packet        (apri_drain_packet),
      .seq_drain_packet_last   (apri_drain_packet_last),
      .seq_drain_own_start     (apri_drain_own_start),
      .seq_drain_drop          (apri_drain_drop),
      .seq_drain_ending        (apri_drain_ending)
  );

  // Job registers, taken at the accept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q      <= '0;
      seq_q       <= '0;
      iterative_q <= 1'b0;
      reject_q    <= 1'b0;
    end else if (ctrl_apri_accept) begin
      slot_q      <= ctrl_apri_accept_slot;
      seq_q       <= ctrl_apri_accept_seq;
      iterative_q <= ctrl_apri_accept_iterative;
      reject_q    <= ctrl_apri_accept_reject;
    end
  end

  // The length comes a cycle after the accept, before the first beat is judged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
      half_q  <= 1'b0;
    end else if (ctrl_apri_length_load) begin
      beats_q <= ctrl_apri_length_beats;
      half_q  <= ctrl_apri_length_half;
    end
  end

  // Beats of the job's own packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (state == INTAKE_IDLE) begin
      taken_q <= '0;
    end else if (take) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  // Held beats, from the FIFO write to the unpacker's last use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (ctrl_apri_flush) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(push) - HELD_W'(unpack_apri_used);
    end
  end

  // Kept beats and end of input per slot
  assign keeping = (state == INTAKE_WAIT) || (state == INTAKE_STALE) || (state == INTAKE_BODY);
  assign keeping_next = (state_next == INTAKE_WAIT) || (state_next == INTAKE_STALE) ||
                        (state_next == INTAKE_BODY);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_q[slot]  <= '0;
        ended_q[slot] <= 1'b0;
      end else if (ctrl_apri_accept && ctrl_apri_accept_slot == SLOT_W'(slot)) begin
        kept_q[slot]  <= '0;
        ended_q[slot] <= 1'b0;
      end else if (slot_q == SLOT_W'(slot)) begin
        if (push) begin
          kept_q[slot] <= kept_q[slot] + 1'b1;
        end
        if (keeping && !keeping_next) begin
          ended_q[slot] <= 1'b1;
        end
      end
    end

    assign apri_unpack_kept[slot] = kept_q[slot];
  end

  assign apri_unpack_ended = ended_q;

  // Conversion: -128 becomes sign 1 and magnitude 127
  always_comb begin
    for (int index = 0; index < AXIS_LLRS; index++) begin
      logic [7:0] value;
      value = hold_data[8*index+:8];
      apri_fifo_data[index].sign = value[7];
      if (value == BYTE_MIN) begin
        apri_fifo_data[index].magnitude = '1;
      end else if (value[7]) begin
        apri_fifo_data[index].magnitude = APRI_MAG_W'(-value);
      end else begin
        apri_fifo_data[index].magnitude = value[APRI_MAG_W-1:0];
      end
    end
  end

  assign apri_fifo_valid = push;

  // Clamped bytes among the job's LLRs; the last beat holds eight or sixteen
  always_comb begin
    inbuf_health_apri_clamped = '0;
    if (push) begin
      for (int index = 0; index < AXIS_LLRS; index++) begin
        if (hold_data[8*index+:8] == BYTE_MIN &&
            (index < HALF_BEAT || !final_beat || !half_q)) begin
          inbuf_health_apri_clamped = inbuf_health_apri_clamped + 1'b1;
        end
      end
    end
  end

  // Job events
  assign apri_ctrl_done = !iterative_q || (state == INTAKE_DONE);
  assign apri_ctrl_idle = (state == INTAKE_IDLE);

endmodule
