// Input buffer: job control, time-out and FIFOs around the three stream intakes
//
// One job at a time takes input. The channel intake writes the job's beats to
// the channel FIFO, the group builder reads them into groups for the QR unit,
// the received-sample intake fills the y FIFO, and the a-priori path cuts an
// iterative job's packet into one record per RE; each intake checks its own
// packet's framing. This module keeps the job's code (first error wins),
// counts the input time-out with each stream's drain allowance, tells the
// intakes when the job is abandoned, and reports the end of the job's input
// once every record of the job is written. A job takes its packets at its own
// NR, and a start beat sent for the other NR ends the job at once with every
// RE erased, as a framing error does.
module dsd_input_buf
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

    // Received-sample stream
    input  logic                  s_axis_rx_tvalid,
    output logic                  s_axis_rx_tready,
    input  logic [    AXIS_W-1:0] s_axis_rx_tdata,
    input  logic                  s_axis_rx_tlast,
    input  logic [RX_TUSER_W-1:0] s_axis_rx_tuser,

    // A-priori stream
    input  logic                    s_axis_apri_tvalid,
    output logic                    s_axis_apri_tready,
    input  logic [      AXIS_W-1:0] s_axis_apri_tdata,
    input  logic [  AXIS_BYTES-1:0] s_axis_apri_tkeep,
    input  logic                    s_axis_apri_tlast,
    input  logic [APRI_TUSER_W-1:0] s_axis_apri_tuser,

    // Job processor
    input  job_cfg_t  [NUM_SLOTS-1:0] jp_cfg,
    input  apri_cfg_t [NUM_SLOTS-1:0] jp_apri_cfg,
    input  logic                      jp_flush,
    input  logic                      jp_inbuf_valid,
    output logic                      inbuf_jp_ready,
    input  logic      [   SLOT_W-1:0] jp_inbuf_slot,
    output logic                      inbuf_jp_done_valid,
    output in_done_t                  inbuf_jp_done,
    input  logic      [TIMEOUT_W-1:0] regs_inbuf_timeout,
    input  logic                      jp_inbuf_discard,
    input  logic                      jp_inbuf_drop,

    // Groups and samples
    output logic   inbuf_qr_valid,
    input  logic   qr_inbuf_ready,
    output group_t inbuf_qr_group,
    output logic   inbuf_rot_valid,
    input  logic   rot_inbuf_ready,
    output rx_t    inbuf_rot_rx,
    output logic   inbuf_idle,

    // A-priori records, one with each sample of an iterative job
    output logic      inbuf_rot_apri_valid,
    input  logic      rot_inbuf_apri_ready,
    output apri_rec_t inbuf_rot_apri,

    // Stale packets, channel in bit 0 and samples in bit 1
    output logic [1:0] inbuf_health_stale,

    // A-priori packets dropped, and bytes of -128 in kept beats
    output logic                             inbuf_health_apri_dropped,
    output logic [$clog2(AXIS_LLRS + 1)-1:0] inbuf_health_apri_clamped
);

  localparam int Y_FIFO_DEPTH = 256;
  localparam int Y_LEVEL_W = $clog2(Y_FIFO_DEPTH + 1);
  // At the channel lead the builder waits with at most 27 beats queued
  localparam int CHAN_FIFO_DEPTH = 32;
  localparam int CHAN_LEVEL_W = $clog2(CHAN_FIFO_DEPTH + 1);
  localparam int COUNT_W = TIMEOUT_W + 1;
  localparam int RE_COUNT_W = 16;
  // Packet lengths of any descriptor, rejected ones included. A valid job
  // needs BEAT_COUNT_W bits, and the raw counts of a rejected one at NR = 8
  // need one more.
  localparam int UNITS_W = SYM_W + PRB_W;
  localparam int RES_PER_PRB = GROUPS_PER_PRB * GROUP_RES;
  localparam int PRB_BEATS_4 = 1 + MATRICES_PER_PRB * RX_PER_BEAT;
  localparam int PRB_BEATS_8 = 1 + MATRICES_PER_PRB * MAX_RX;
  localparam int LENGTH_W = $clog2((2 ** UNITS_W) * PRB_BEATS_8);

  // Running job
  logic run_q;
  logic flush_q;
  logic active_q;
  logic accept;
  logic finish;
  logic watching;
  logic [SLOT_W-1:0] slot_q;
  logic [SEQ_W-1:0] seq_q;
  logic [SYM_W-1:0] last_symbol_q;
  logic [PRB_W-1:0] last_prb_q;
  logic [2:0] nt_q;
  logic reject_q;
  logic iterative_q;
  logic nr8_q;
  status_e code_q;
  status_e code_event;
  logic framed_q;
  logic timed_out_q;
  logic open;
  logic abandon_framing_q;
  logic abandon_timeout_q;

  // Time-out
  logic [COUNT_W-1:0] timeout_count_q;
  logic [COUNT_W-1:0] timeout_limit;
  logic [COUNT_W-1:0] timeout_count_next;
  logic timeout_idle;
  logic timeout_covered;
  logic timeout_restart;
  logic timeout_expire;

  // Packet lengths of the job, loaded in the cycle after its acceptance
  logic accept_q;
  logic [SYM_W-1:0] sym_count_q;
  logic [PRB_W-1:0] prb_count_q;
  logic [UNITS_W-1:0] job_units;
  logic [LENGTH_W-1:0] chan_length;
  logic [LENGTH_W-1:0] rx_length;
  logic drain_widen;
  logic [LENGTH_W-1:0] drain_extra;

  // Intake events
  logic chan_started;
  logic chan_newer;
  logic chan_stale;
  logic chan_length_error;
  logic chan_nr_mismatch;
  logic chan_ready_owed;
  logic chan_fresh;
  logic chan_take;
  logic chan_drain_packet;
  logic chan_drain_packet_last;
  logic chan_drain_own_start;
  logic chan_drain_drop;
  logic chan_drain_ending;
  logic chan_covered;
  logic chan_done;
  logic chan_intake_done;
  logic chan_idle;
  logic chan_ended;
  logic group_complete;
  logic group_idle;
  logic rx_started;
  logic rx_newer;
  logic rx_stale;
  logic rx_length_error;
  logic rx_nr_mismatch;
  logic rx_ready_owed;
  logic rx_fresh;
  logic rx_take;
  logic rx_drain_packet;
  logic rx_drain_packet_last;
  logic rx_drain_own_start;
  logic rx_drain_drop;
  logic rx_drain_ending;
  logic rx_covered;
  logic rx_done;
  logic rx_idle;
  logic [RE_COUNT_W-1:0] rx_count;
  logic rx_filling;
  logic [RE_COUNT_W-1:0] rx_fill_start;
  logic rx_group_end;
  logic rx_prb_end;
  logic rx_ended;
  logic apri_started;
  logic apri_newer;
  logic apri_length_error;
  logic apri_done;
  logic apri_idle;
  logic apri_ready_owed;
  logic apri_fresh;
  logic apri_take;
  logic apri_covered;
  logic newer;
  logic nr_mismatch;
  logic abandon;
  logic length_error;
  logic others_ended;
  logic chan_held;
  logic chan_pop;
  logic rx_held;
  logic rx_pop;
  logic chan_behind;
  logic chan_behind_q;
  logic rx_behind;
  logic rx_behind_q;
  logic others_busy;

  // Channel FIFO
  logic chan_fifo_valid;
  logic fifo_chan_ready;
  logic [AXIS_W-1:0] chan_fifo_data;
  logic fifo_group_valid;
  logic group_fifo_ready;
  logic [AXIS_W-1:0] fifo_group_data;
  logic group_fifo_discard;
  logic [CHAN_LEVEL_W-1:0] chan_level;
  logic chan_fifo_empty;

  // y FIFO
  logic rx_fifo_valid;
  logic fifo_rx_ready;
  rx_t rx_fifo_data;
  logic y_out_valid;
  logic y_out_ready;
  rx_t y_out_data;
  logic [Y_LEVEL_W-1:0] y_level;

  // Job handshake
  assign inbuf_jp_ready = run_q && !active_q && !jp_flush;
  assign accept = jp_inbuf_valid && inbuf_jp_ready;
  assign finish = active_q && !jp_flush && chan_done && rx_done && apri_done;
  assign watching = active_q && !jp_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      flush_q  <= 1'b0;
      active_q <= 1'b0;
    end else begin
      run_q   <= 1'b1;
      flush_q <= jp_flush;
      // An accept never meets a flush or a finish, so the flag takes one write with a
      // select to keep synthesis from joining two writes over an x
      if (jp_flush || finish || accept) begin
        active_q <= !(jp_flush || finish);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q        <= '0;
      seq_q         <= '0;
      last_symbol_q <= '0;
      last_prb_q    <= '0;
      nt_q          <= '0;
      reject_q      <= 1'b0;
      iterative_q   <= 1'b0;
      nr8_q         <= 1'b0;
      sym_count_q   <= '0;
      prb_count_q   <= '0;
    end else if (accept) begin
      slot_q        <= jp_inbuf_slot;
      seq_q         <= jp_cfg[jp_inbuf_slot].seq;
      last_symbol_q <= jp_cfg[jp_inbuf_slot].sym_count - 1'b1;
      last_prb_q    <= jp_cfg[jp_inbuf_slot].prb_count - 1'b1;
      nt_q          <= jp_cfg[jp_inbuf_slot].nt;
      reject_q      <= jp_cfg[jp_inbuf_slot].reject;
      iterative_q   <= jp_apri_cfg[jp_inbuf_slot].iterative;
      nr8_q         <= jp_cfg[jp_inbuf_slot].nr8;
      sym_count_q   <= jp_cfg[jp_inbuf_slot].sym_count;
      prb_count_q   <= jp_cfg[jp_inbuf_slot].prb_count;
    end
  end

  // Job code, lowest code on a tie
  always_comb begin
    code_event = STATUS_OK;
    if (length_error) begin
      code_event = STATUS_LENGTH_ERROR;
    end else if (newer) begin
      code_event = STATUS_FRAMING_ERROR;
    end else if (timeout_expire) begin
      code_event = STATUS_INPUT_TIMEOUT;
    end else if (nr_mismatch) begin
      code_event = STATUS_NR_MISMATCH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q            <= STATUS_OK;
      framed_q          <= 1'b0;
      timed_out_q       <= 1'b0;
      abandon_framing_q <= 1'b0;
      abandon_timeout_q <= 1'b0;
    end else begin
      abandon_framing_q <= watching && abandon;
      abandon_timeout_q <= timeout_expire;
      // One write each, as for active_q
      if (accept || (watching && code_q == STATUS_OK)) begin
        code_q <= accept ? STATUS_OK : code_event;
      end
      if (accept || (watching && abandon)) begin
        framed_q <= !accept;
      end
      if (accept || (watching && timeout_expire)) begin
        timed_out_q <= !accept;
      end
    end
  end

  assign newer = chan_newer || rx_newer || apri_newer;
  assign nr_mismatch = chan_nr_mismatch || rx_nr_mismatch;
  assign abandon = newer || nr_mismatch;
  assign length_error = chan_length_error || rx_length_error || apri_length_error;

  // Groups leave only when the job's packets have started or the job was
  // abandoned. A start beat's NR check sets framed_q in the same edge as its
  // started flag, so no group of a mismatched job goes out with data.
  assign open = (chan_started && rx_started && (apri_started || !iterative_q)) || framed_q ||
                timed_out_q;

  // Time-out counter. Each cycle is judged one cycle late, when the intakes
  // know what became of the beat taken in it. A taken beat restarts the
  // count, a dropped beat within its stream's drain allowance holds it, and a
  // cycle with READY high on a stream that owes the job beats counts. During a
  // flush every beat restarts the count, as the drain runs to TLAST.
  assign timeout_limit = (regs_inbuf_timeout == '0) ? COUNT_W'(1) << TIMEOUT_W :
                                                      COUNT_W'(regs_inbuf_timeout);
  assign timeout_restart = chan_take || rx_take || apri_take ||
                           (jp_flush && (chan_fresh || rx_fresh || apri_fresh));
  assign timeout_covered = !jp_flush && ((chan_fresh && chan_drain_drop && chan_covered) ||
                                         (rx_fresh && rx_drain_drop && rx_covered) ||
                                         apri_covered);
  assign timeout_idle = (chan_ready_owed || rx_ready_owed || apri_ready_owed) && !timeout_covered;
  assign timeout_count_next = timeout_count_q + 1'b1;
  assign timeout_expire = !timeout_restart && timeout_idle && (timeout_count_next >= timeout_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_count_q <= '0;
    end else if (accept || (jp_flush && !flush_q) || timeout_restart || timeout_expire) begin
      timeout_count_q <= '0;
    end else if (timeout_idle) begin
      timeout_count_q <= timeout_count_next;
    end
  end

  // Drain allowances. The packet lengths come from the raw counts, so a
  // rejected job with a count of zero has none.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept;
    end
  end

  assign job_units   = UNITS_W'(sym_count_q) * UNITS_W'(prb_count_q);
  assign chan_length = LENGTH_W'(job_units) * LENGTH_W'(nr8_q ? PRB_BEATS_8 : PRB_BEATS_4);
  assign rx_length   = LENGTH_W'(job_units) * LENGTH_W'(nr8_q ? 2 * RES_PER_PRB : RES_PER_PRB);

  // After an NR mismatch both packets are owed at NR = 8, which adds 12 beats
  // per PRB and symbol on each stream to a job at NR = 4
  assign drain_widen = watching && nr_mismatch && !nr8_q;
  assign drain_extra = LENGTH_W'(job_units) * LENGTH_W'(RES_PER_PRB);

  dsd_input_drain #(
      .LENGTH_W(LENGTH_W)
  ) u_chan_drain (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_drain_load         (accept_q),
      .ctrl_drain_length       (chan_length),
      .ctrl_drain_widen        (drain_widen),
      .ctrl_drain_extra        (drain_extra),
      .intake_drain_packet     (chan_drain_packet),
      .intake_drain_packet_last(chan_drain_packet_last),
      .intake_drain_own_start  (chan_drain_own_start),
      .intake_drain_drop       (chan_drain_drop),
      .intake_drain_ending     (chan_drain_ending),
      .drain_ctrl_covered      (chan_covered)
  );

  dsd_input_drain #(
      .LENGTH_W(LENGTH_W)
  ) u_rx_drain (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_drain_load         (accept_q),
      .ctrl_drain_length       (rx_length),
      .ctrl_drain_widen        (drain_widen),
      .ctrl_drain_extra        (drain_extra),
      .intake_drain_packet     (rx_drain_packet),
      .intake_drain_packet_last(rx_drain_packet_last),
      .intake_drain_own_start  (rx_drain_own_start),
      .intake_drain_drop       (rx_drain_drop),
      .intake_drain_ending     (rx_drain_ending),
      .drain_ctrl_covered      (rx_covered)
  );

  // Stream intakes
  assign chan_done = chan_intake_done && (reject_q || group_complete);

  dsd_input_chan u_chan (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axis_chan_tvalid       (s_axis_chan_tvalid),
      .s_axis_chan_tready       (s_axis_chan_tready),
      .s_axis_chan_tdata        (s_axis_chan_tdata),
      .s_axis_chan_tlast        (s_axis_chan_tlast),
      .s_axis_chan_tuser        (s_axis_chan_tuser),
      .ctrl_chan_run            (run_q),
      .ctrl_chan_active         (active_q),
      .ctrl_chan_finish         (finish),
      .ctrl_chan_flush          (jp_flush),
      .ctrl_chan_abandon_framing(abandon_framing_q),
      .ctrl_chan_abandon_timeout(abandon_timeout_q),
      .ctrl_chan_discard        (jp_inbuf_discard),
      .ctrl_chan_drop           (jp_inbuf_drop),
      .ctrl_chan_seq            (seq_q),
      .ctrl_chan_last_symbol    (last_symbol_q),
      .ctrl_chan_last_prb       (last_prb_q),
      .ctrl_chan_reject         (reject_q),
      .ctrl_chan_nr8            (nr8_q),
      .rx_chan_group_end        (rx_group_end),
      .rx_chan_prb_end          (rx_prb_end),
      .rx_chan_ended            (rx_ended),
      .chan_ctrl_started        (chan_started),
      .chan_ctrl_newer          (chan_newer),
      .chan_ctrl_stale          (chan_stale),
      .chan_ctrl_length_error   (chan_length_error),
      .chan_ctrl_nr_mismatch    (chan_nr_mismatch),
      .chan_ctrl_done           (chan_intake_done),
      .chan_ctrl_idle           (chan_idle),
      .chan_group_ended         (chan_ended),
      .chan_ctrl_held           (chan_held),
      .chan_ctrl_pop            (chan_pop),
      .chan_ctrl_ready_owed     (chan_ready_owed),
      .chan_ctrl_fresh          (chan_fresh),
      .chan_ctrl_take           (chan_take),
      .chan_drain_packet        (chan_drain_packet),
      .chan_drain_packet_last   (chan_drain_packet_last),
      .chan_drain_own_start     (chan_drain_own_start),
      .chan_drain_drop          (chan_drain_drop),
      .chan_drain_ending        (chan_drain_ending),
      .chan_fifo_valid          (chan_fifo_valid),
      .fifo_chan_ready          (fifo_chan_ready),
      .chan_fifo_data           (chan_fifo_data)
  );

  // Channel FIFO, emptied whenever the builder gives its contents up, which
  // includes every flush
  assign chan_fifo_empty = (chan_level == '0);

  dsd_fifo #(
      .WIDTH(AXIS_W),
      .DEPTH(CHAN_FIFO_DEPTH)
  ) u_chan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (group_fifo_discard),
      .in_valid (chan_fifo_valid),
      .in_ready (fifo_chan_ready),
      .in_data  (chan_fifo_data),
      .out_valid(fifo_group_valid),
      .out_ready(group_fifo_ready),
      .out_data (fifo_group_data),
      .level    (chan_level)
  );

  dsd_input_group #(
      .RE_COUNT_W(RE_COUNT_W)
  ) u_group (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_group_active     (active_q),
      .ctrl_group_flush      (jp_flush),
      .ctrl_group_framed     (framed_q),
      .ctrl_group_timed_out  (timed_out_q),
      .ctrl_group_open       (open),
      .ctrl_group_slot       (slot_q),
      .ctrl_group_last_symbol(last_symbol_q),
      .ctrl_group_last_prb   (last_prb_q),
      .ctrl_group_nt         (nt_q),
      .ctrl_group_reject     (reject_q),
      .ctrl_group_nr8        (nr8_q),
      .chan_group_ended      (chan_ended),
      .fifo_group_valid      (fifo_group_valid),
      .group_fifo_ready      (group_fifo_ready),
      .fifo_group_data       (fifo_group_data),
      .fifo_group_empty      (chan_fifo_empty),
      .group_fifo_discard    (group_fifo_discard),
      .rx_group_count        (rx_count),
      .rx_group_filling      (rx_filling),
      .rx_group_fill_start   (rx_fill_start),
      .group_ctrl_complete   (group_complete),
      .group_ctrl_idle       (group_idle),
      .inbuf_qr_valid        (inbuf_qr_valid),
      .qr_inbuf_ready        (qr_inbuf_ready),
      .inbuf_qr_group        (inbuf_qr_group)
  );

  dsd_input_rx #(
      .RE_COUNT_W(RE_COUNT_W)
  ) u_rx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axis_rx_tvalid       (s_axis_rx_tvalid),
      .s_axis_rx_tready       (s_axis_rx_tready),
      .s_axis_rx_tdata        (s_axis_rx_tdata),
      .s_axis_rx_tlast        (s_axis_rx_tlast),
      .s_axis_rx_tuser        (s_axis_rx_tuser),
      .ctrl_rx_run            (run_q),
      .ctrl_rx_active         (active_q),
      .ctrl_rx_finish         (finish),
      .ctrl_rx_flush          (jp_flush),
      .ctrl_rx_abandon_framing(abandon_framing_q),
      .ctrl_rx_abandon_timeout(abandon_timeout_q),
      .ctrl_rx_discard        (jp_inbuf_discard),
      .ctrl_rx_drop           (jp_inbuf_drop),
      .ctrl_rx_slot           (slot_q),
      .ctrl_rx_seq            (seq_q),
      .ctrl_rx_last_symbol    (last_symbol_q),
      .ctrl_rx_last_prb       (last_prb_q),
      .ctrl_rx_reject         (reject_q),
      .ctrl_rx_nr8            (nr8_q),
      .rx_ctrl_started        (rx_started),
      .rx_ctrl_newer          (rx_newer),
      .rx_ctrl_stale          (rx_stale),
      .rx_ctrl_length_error   (rx_length_error),
      .rx_ctrl_nr_mismatch    (rx_nr_mismatch),
      .rx_ctrl_done           (rx_done),
      .rx_ctrl_idle           (rx_idle),
      .rx_ctrl_held           (rx_held),
      .rx_ctrl_pop            (rx_pop),
      .rx_ctrl_ready_owed     (rx_ready_owed),
      .rx_ctrl_fresh          (rx_fresh),
      .rx_ctrl_take           (rx_take),
      .rx_drain_packet        (rx_drain_packet),
      .rx_drain_packet_last   (rx_drain_packet_last),
      .rx_drain_own_start     (rx_drain_own_start),
      .rx_drain_drop          (rx_drain_drop),
      .rx_drain_ending        (rx_drain_ending),
      .rx_chan_group_end      (rx_group_end),
      .rx_chan_prb_end        (rx_prb_end),
      .rx_chan_ended          (rx_ended),
      .rx_group_count         (rx_count),
      .rx_group_filling       (rx_filling),
      .rx_group_fill_start    (rx_fill_start),
      .rx_fifo_valid          (rx_fifo_valid),
      .fifo_rx_ready          (fifo_rx_ready),
      .rx_fifo_data           (rx_fifo_data)
  );

  // y FIFO, deep enough to cover the QR latency at line rate
  dsd_fifo #(
      .WIDTH($bits(rx_t)),
      .DEPTH(Y_FIFO_DEPTH)
  ) u_y_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (jp_flush),
      .in_valid (rx_fifo_valid),
      .in_ready (fifo_rx_ready),
      .in_data  (rx_fifo_data),
      .out_valid(y_out_valid),
      .out_ready(y_out_ready),
      .out_data (y_out_data),
      .level    (y_level)
  );

  assign inbuf_rot_valid = y_out_valid && !jp_flush;
  assign y_out_ready = rot_inbuf_ready && !jp_flush;
  assign inbuf_rot_rx = y_out_data;

  // Job done report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inbuf_jp_done_valid <= 1'b0;
      inbuf_jp_done       <= '0;
    end else begin
      inbuf_jp_done_valid <= finish;
      if (finish) begin
        inbuf_jp_done.slot <= slot_q;
        inbuf_jp_done.code <= code_q;
      end
    end
  end

  // A-priori intake, FIFO and unpacker, with the stream's own drain allowance.
  // A plain job's a-priori input ends with its channel and sample packets.
  assign others_ended = chan_ended && rx_ended;

  // A start beat that a plain job takes in the cycle of its last channel or
  // sample beat belongs to the next job. That beat sits in its intake's holding
  // register in the cycle the a-priori beat is fresh, so the a-priori intake
  // waits until the other intakes have decided the beats they held then. All
  // of this comes from registers, so nothing of the other streams reaches the
  // a-priori READY in the same cycle.
  assign chan_behind = apri_fresh ? chan_held : chan_behind_q;
  assign rx_behind = apri_fresh ? rx_held : rx_behind_q;
  assign others_busy = (chan_behind && !chan_ended) || (rx_behind && !rx_ended);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_behind_q <= 1'b0;
      rx_behind_q   <= 1'b0;
    end else begin
      chan_behind_q <= chan_behind && !chan_pop && !accept;
      rx_behind_q   <= rx_behind && !rx_pop && !accept;
    end
  end

  dsd_input_apri_path u_apri (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axis_apri_tvalid       (s_axis_apri_tvalid),
      .s_axis_apri_tready       (s_axis_apri_tready),
      .s_axis_apri_tdata        (s_axis_apri_tdata),
      .s_axis_apri_tkeep        (s_axis_apri_tkeep),
      .s_axis_apri_tlast        (s_axis_apri_tlast),
      .s_axis_apri_tuser        (s_axis_apri_tuser),
      .jp_cfg                   (jp_cfg),
      .jp_apri_cfg              (jp_apri_cfg),
      .ctrl_apri_run            (run_q),
      .ctrl_apri_accept         (accept),
      .ctrl_apri_slot           (jp_inbuf_slot),
      .ctrl_apri_active         (active_q),
      .ctrl_apri_finish         (finish),
      .ctrl_apri_others_ended   (others_ended),
      .ctrl_apri_others_busy    (others_busy),
      .ctrl_apri_flush          (jp_flush),
      .ctrl_apri_abandon_framing(abandon_framing_q),
      .ctrl_apri_abandon_timeout(abandon_timeout_q),
      .ctrl_apri_discard        (jp_inbuf_discard),
      .ctrl_apri_drop           (jp_inbuf_drop),
      .apri_ctrl_started        (apri_started),
      .apri_ctrl_newer          (apri_newer),
      .apri_ctrl_length_error   (apri_length_error),
      .apri_ctrl_done           (apri_done),
      .apri_ctrl_idle           (apri_idle),
      .apri_ctrl_ready_owed     (apri_ready_owed),
      .apri_ctrl_fresh          (apri_fresh),
      .apri_ctrl_take           (apri_take),
      .apri_ctrl_covered        (apri_covered),
      .inbuf_rot_apri_valid     (inbuf_rot_apri_valid),
      .rot_inbuf_apri_ready     (rot_inbuf_apri_ready),
      .inbuf_rot_apri           (inbuf_rot_apri),
      .inbuf_health_apri_dropped(inbuf_health_apri_dropped),
      .inbuf_health_apri_clamped(inbuf_health_apri_clamped)
  );

  assign inbuf_health_stale = {rx_stale, chan_stale};

  assign inbuf_idle = !active_q && chan_idle && chan_fifo_empty && group_idle && rx_idle &&
                      (y_level == '0) && apri_idle && !inbuf_jp_done_valid;

endmodule
