// Sequence and framing logic shared by the three input intakes
//
// Every beat lands in a one-beat holding register and is judged there, so a
// packet's first beat can be checked against the job's sequence number before
// it is taken, dropped as stale or left parked for a job of the window. The
// intake tells us whether the held beat fits its packet and whether it can be
// written, and we run the framing state, the time-out view and the drain
// allowance events. A plain job on the a-priori stream owns no packet, so it
// takes no start beat and holds one of the window without a framing error.
// The job's own start beat is also checked for the sender's antenna count.
module dsd_input_seq
  import dsd_pkg::*;
#(
    parameter int DATA_W = AXIS_W,
    parameter int SEQ_LSB = 0,
    // A start beat that ends a stale packet is judged a cycle later, from INTAKE_WAIT
    parameter bit STALE_REJUDGE = 1'b0,
    // Beats drain in INTAKE_DROP outside a flush too
    parameter bit DROP_BY_BEAT = 1'b1,
    // An abandoned job also ends a drain to TLAST
    parameter bit ABANDON_ENDS_DROP = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Stream, with what the intake keeps of a beat packed into the data
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [DATA_W-1:0] s_axis_data,
    input  logic              s_axis_tlast,
    input  logic              s_axis_start,

    // Running job
    input logic             ctrl_seq_run,
    input logic             ctrl_seq_active,
    input logic             ctrl_seq_finish,
    input logic             ctrl_seq_flush,
    input logic             ctrl_seq_abandon_framing,
    input logic             ctrl_seq_abandon_timeout,
    input logic             ctrl_seq_discard,
    input logic             ctrl_seq_drop,
    input logic [SEQ_W-1:0] ctrl_seq_number,
    input logic             ctrl_seq_plain,
    input logic             ctrl_seq_plain_ended,
    input logic             ctrl_seq_plain_wait,

    // Checks of the intake on the held beat
    input logic intake_seq_room,
    input logic intake_seq_misplaced,
    input logic intake_seq_final,
    input logic intake_seq_can_take,
    input logic intake_seq_length_check,
    input logic intake_seq_drop_done,
    input logic intake_seq_nr_check,
    input logic intake_seq_nr_differs,

    // Held beat and its decision
    output logic                       seq_intake_valid,
    output logic          [DATA_W-1:0] seq_intake_data,
    output logic                       seq_intake_last,
    output logic                       seq_intake_pop,
    output logic                       seq_intake_take,
    output intake_state_e              seq_intake_state,
    output intake_state_e              seq_intake_state_next,

    // Job events
    output logic seq_ctrl_started,
    output logic seq_ctrl_newer,
    output logic seq_ctrl_stale,
    output logic seq_ctrl_length_error,
    output logic seq_ctrl_nr_mismatch,

    // Time-out view of the previous cycle
    output logic seq_ctrl_ready_owed,
    output logic seq_ctrl_fresh,
    output logic seq_ctrl_take,

    // Drain allowance events
    output logic seq_drain_packet,
    output logic seq_drain_packet_last,
    output logic seq_drain_own_start,
    output logic seq_drain_drop,
    output logic seq_drain_ending
);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic              start;
  } beat_t;

  intake_state_e state_q;
  intake_state_e state_next;
  logic hold_valid_q;
  beat_t hold_q;
  logic hold_pop;
  logic hold_take;
  logic accepting;
  logic discard_now;
  logic drop_now;
  logic started_q;
  logic judge_done_q;
  logic ready_q;
  logic fresh_q;

  // Judgement of the held beat
  logic [SEQ_W-1:0] seq_ahead;
  logic seq_equal;
  logic seq_window;
  logic judging;
  logic rejudge;
  logic head_start;
  logic head_last;
  logic take;
  logic own_start;
  logic nr_mismatch;
  logic newer;
  logic length_error;

  assign head_start = hold_q.start;
  assign head_last = hold_q.last;
  assign seq_ahead = hold_q.data[SEQ_LSB+:SEQ_W] - ctrl_seq_number;
  assign seq_equal = (seq_ahead == '0);
  assign seq_window = !seq_equal && (seq_ahead <= SEQ_W'(SEQ_WINDOW));
  assign judging = (state_q == INTAKE_WAIT) || (!STALE_REJUDGE && state_q == INTAKE_STALE);
  assign rejudge = STALE_REJUDGE && (state_q == INTAKE_STALE) && head_start;

  // Between jobs after a failed status write, the held beat is discarded and
  // every offered beat is taken and dropped
  assign discard_now = ctrl_seq_discard && (state_q == INTAKE_IDLE);
  assign drop_now = ctrl_seq_drop && (state_q == INTAKE_IDLE);

  assign accepting = (state_q != INTAKE_IDLE) && (state_q != INTAKE_DONE);
  assign s_axis_tready = ctrl_seq_run &&
                         ((accepting && (!hold_valid_q || hold_pop) && intake_seq_room) || drop_now);
  assign hold_take = s_axis_tvalid && s_axis_tready && !drop_now;

  // Framing decisions on the held beat
  always_comb begin
    state_next = state_q;
    hold_pop = 1'b0;
    take = 1'b0;
    newer = 1'b0;
    length_error = 1'b0;

    if (hold_valid_q) begin
      case (state_q)
        // A stale packet is dropped up to its TLAST, and any start beat is judged
        INTAKE_WAIT, INTAKE_STALE: begin
          if (rejudge) begin
            state_next = INTAKE_WAIT;
          end else if (!head_start) begin
            hold_pop = 1'b1;
            if (head_last) begin
              state_next = INTAKE_WAIT;
            end
          end else if (ctrl_seq_plain_wait) begin
            // The other streams may still end the plain job with a beat taken
            // up to this one, which would make it the next job's beat
          end else if (seq_equal && !ctrl_seq_plain) begin
            if (intake_seq_misplaced) begin
              hold_pop = 1'b1;
              length_error = 1'b1;
              state_next = head_last ? INTAKE_DONE : INTAKE_DROP;
            end else if (intake_seq_can_take) begin
              hold_pop = 1'b1;
              take = 1'b1;
              if (intake_seq_nr_check && intake_seq_nr_differs) begin
                // A start beat for the other NR is the last beat the job takes on this
                // stream, and its TLAST makes no short packet
                state_next = INTAKE_DONE;
              end else if (intake_seq_final) begin
                state_next = head_last ? INTAKE_DONE : INTAKE_EXTRA;
              end else begin
                state_next   = head_last ? INTAKE_DONE : INTAKE_BODY;
                length_error = head_last && intake_seq_length_check;
              end
            end
          end else if (seq_window) begin
            // A plain job goes on holding a later job's packet
            if (!ctrl_seq_plain) begin
              newer = 1'b1;
              state_next = INTAKE_DONE;
            end
          end else begin
            hold_pop   = 1'b1;
            state_next = head_last ? INTAKE_WAIT : INTAKE_STALE;
          end
        end

        INTAKE_BODY: begin
          if (head_start) begin
            length_error = intake_seq_length_check;
            state_next   = INTAKE_DONE;
          end else if (intake_seq_misplaced) begin
            hold_pop = 1'b1;
            length_error = 1'b1;
            state_next = head_last ? INTAKE_DONE : INTAKE_DROP;
          end else if (intake_seq_can_take) begin
            hold_pop = 1'b1;
            take = 1'b1;
            if (intake_seq_final) begin
              state_next = head_last ? INTAKE_DONE : INTAKE_EXTRA;
            end else if (head_last) begin
              length_error = intake_seq_length_check;
              state_next   = INTAKE_DONE;
            end
          end
        end

        INTAKE_EXTRA: begin
          length_error = 1'b1;
          if (head_start) begin
            state_next = INTAKE_DONE;
          end else begin
            hold_pop = 1'b1;
            if (head_last) begin
              state_next = INTAKE_DONE;
            end
          end
        end

        INTAKE_DROP: begin
          if (DROP_BY_BEAT) begin
            if (head_start) begin
              state_next = intake_seq_drop_done ? INTAKE_DONE : INTAKE_IDLE;
            end else begin
              hold_pop = 1'b1;
              if (head_last) begin
                state_next = intake_seq_drop_done ? INTAKE_DONE : INTAKE_IDLE;
              end
            end
          end
        end

        // A start beat taken before the packet's TLAST is the running job's to
        // judge, and one after it waits for the next job
        INTAKE_DONE: begin
          if (judge_done_q && head_start && !seq_window) begin
            hold_pop = 1'b1;
          end
        end

        INTAKE_IDLE: ;
        default: ;
      endcase
    end

    // Job-level events override the beat decision. A flush drains a started
    // packet and leaves an unstarted one, also a held first beat, with the sender.
    if (ctrl_seq_flush) begin
      take = 1'b0;
      newer = 1'b0;
      length_error = 1'b0;
      case (state_q)
        INTAKE_BODY, INTAKE_STALE, INTAKE_EXTRA, INTAKE_DROP: begin
          hold_pop = hold_valid_q && !head_start;
          if (ctrl_seq_abandon_timeout || (hold_valid_q && (head_start || head_last))) begin
            state_next = INTAKE_IDLE;
          end else begin
            state_next = INTAKE_DROP;
          end
        end
        INTAKE_IDLE, INTAKE_WAIT, INTAKE_DONE: begin
          hold_pop   = 1'b0;
          state_next = INTAKE_IDLE;
        end
        default: ;
      endcase
    end else if (ctrl_seq_finish) begin
      state_next = INTAKE_IDLE;
    end else if (ctrl_seq_plain_ended && (state_q == INTAKE_WAIT || state_q == INTAKE_STALE)) begin
      // The plain job's input has ended, so the held beat is the next job's to judge
      state_next = INTAKE_DONE;
      hold_pop   = 1'b0;
    end else if (ctrl_seq_abandon_timeout || ctrl_seq_abandon_framing) begin
      // A beat that came after the time-out is left for the next job
      if (ctrl_seq_abandon_timeout) begin
        state_next = state_q;
        hold_pop = 1'b0;
        take = 1'b0;
        newer = 1'b0;
        length_error = 1'b0;
      end
      if (state_q != INTAKE_IDLE && (ABANDON_ENDS_DROP || state_q != INTAKE_DROP)) begin
        state_next = INTAKE_DONE;
      end
    end else if (state_q == INTAKE_IDLE && ctrl_seq_active) begin
      state_next = INTAKE_WAIT;
    end
  end

  // Holding register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (hold_take) begin
      hold_valid_q <= 1'b1;
    end else if (hold_pop || discard_now) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_take) begin
      hold_q.data  <= s_axis_data;
      hold_q.last  <= s_axis_tlast;
      hold_q.start <= s_axis_start;
    end
  end

  // Framing state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= INTAKE_IDLE;
      ready_q      <= 1'b0;
      fresh_q      <= 1'b0;
      judge_done_q <= 1'b0;
    end else begin
      state_q <= state_next;
      ready_q <= s_axis_tready;
      fresh_q <= hold_take;
      // The packet ends at its TLAST, or early at a start bit, a framing error
      // or a time-out, after which beats are left to the next job
      if (state_q != INTAKE_DONE && state_next == INTAKE_DONE) begin
        judge_done_q <= !ctrl_seq_plain && !seq_drain_packet_last && !ctrl_seq_abandon_timeout;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (state_q == INTAKE_IDLE || own_start) begin
      // One write with a select, since two writes in exclusive states would be
      // joined by synthesis over an x
      started_q <= state_q != INTAKE_IDLE;
    end
  end

  assign own_start = judging && hold_pop && head_start && seq_equal && !ctrl_seq_plain;
  assign nr_mismatch = own_start && intake_seq_nr_check && intake_seq_nr_differs && !ctrl_seq_flush;

  // Held beat to the intake
  assign seq_intake_valid = hold_valid_q;
  assign seq_intake_data = hold_q.data;
  assign seq_intake_last = head_last;
  assign seq_intake_pop = hold_pop;
  assign seq_intake_take = take;
  assign seq_intake_state = state_q;
  assign seq_intake_state_next = state_next;

  // Job events
  assign seq_ctrl_started = started_q;
  assign seq_ctrl_newer = newer;
  assign seq_ctrl_length_error = length_error;
  assign seq_ctrl_nr_mismatch = nr_mismatch;
  assign seq_ctrl_stale = hold_pop && head_start &&
                          (judging ? !seq_equal || ctrl_seq_plain : state_q == INTAKE_DONE);

  // The time-out judges each cycle one cycle late, when the beat taken in it
  // sits in the holding register. A stream owes beats in every state between
  // the job's start and the end of its packet, and a plain job's a-priori
  // stream only while it drains.
  assign seq_ctrl_ready_owed = ready_q && accepting && (!ctrl_seq_plain || state_q == INTAKE_DROP);
  assign seq_ctrl_fresh = fresh_q;
  assign seq_ctrl_take = fresh_q && !ctrl_seq_plain && !intake_seq_misplaced &&
                         (judging ? head_start && seq_equal :
                                    (state_q == INTAKE_BODY) && !head_start);

  // Drain allowance events
  assign seq_drain_packet = hold_pop && (own_start || (state_q == INTAKE_BODY) ||
                                         (state_q == INTAKE_EXTRA) ||
                                         (state_q == INTAKE_DROP && started_q));
  assign seq_drain_packet_last = seq_drain_packet && head_last;
  assign seq_drain_own_start = own_start;
  assign seq_drain_drop = hold_pop && !take;
  assign seq_drain_ending = (state_q != INTAKE_IDLE || ctrl_seq_active) &&
                            (state_next == INTAKE_IDLE);

endmodule
