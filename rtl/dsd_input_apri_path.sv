// A-priori path of the input buffer: intake, a-priori FIFO, unpacker and drain allowance
module dsd_input_apri_path
  import dsd_pkg::*;
#(
    localparam int CLAMP_W = $clog2(AXIS_LLRS + 1)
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

    // Job table and the running job
    input job_cfg_t  [NUM_SLOTS-1:0] jp_cfg,
    input apri_cfg_t [NUM_SLOTS-1:0] jp_apri_cfg,
    input logic                      ctrl_apri_run,
    input logic                      ctrl_apri_accept,
    input logic      [   SLOT_W-1:0] ctrl_apri_slot,
    input logic                      ctrl_apri_active,
    input logic                      ctrl_apri_finish,
    input logic                      ctrl_apri_others_ended,
    input logic                      ctrl_apri_others_busy,
    input logic                      ctrl_apri_flush,
    input logic                      ctrl_apri_abandon_framing,
    input logic                      ctrl_apri_abandon_timeout,
    input logic                      ctrl_apri_discard,
    input logic                      ctrl_apri_drop,

    // Job events and time-out terms
    output logic apri_ctrl_started,
    output logic apri_ctrl_newer,
    output logic apri_ctrl_length_error,
    output logic apri_ctrl_done,
    output logic apri_ctrl_idle,
    output logic apri_ctrl_ready_owed,
    output logic apri_ctrl_fresh,
    output logic apri_ctrl_take,
    output logic apri_ctrl_covered,

    // Records to the rotation
    output logic      inbuf_rot_apri_valid,
    input  logic      rot_inbuf_apri_ready,
    output apri_rec_t inbuf_rot_apri,

    // Health events
    output logic               inbuf_health_apri_dropped,
    output logic [CLAMP_W-1:0] inbuf_health_apri_clamped
);

  // Beats of the largest job: 14 symbols of 273 PRBs at 32 LLRs per RE
  localparam int BEATS_MAX = SYMBOLS_PER_SLOT * MAX_PRBS * GROUPS_PER_PRB * GROUP_RES * LLRS_MAX /
                             AXIS_LLRS;
  localparam int BEAT_W = $clog2(BEATS_MAX + 1);
  localparam int UNITS_W = SYM_W + PRB_W;
  localparam int PAIR_W = $clog2(LLRS_MAX / 2 + 1);
  // L / 16 = units * 12 * 2 * pairs / 16 = units * 3 * pairs / 2, units = SYM_COUNT * PRB_COUNT
  localparam int HALF_BEATS_W = UNITS_W + PAIR_W + 2;
  localparam int FIFO_LEVEL_W = $clog2(APRI_FIFO_DEPTH + 1);
  localparam int USED_W = $clog2(APRI_UNPACK_BEATS + 1);

  logic [PAIR_W-1:0] pairs;
  logic accept_q;
  logic iterative_q;
  logic [SYM_W-1:0] sym_count_q;
  logic [PRB_W-1:0] prb_count_q;
  logic [PAIR_W-1:0] pairs_q;
  logic [UNITS_W-1:0] job_units;
  logic [HALF_BEATS_W-1:0] half_beats;
  logic [BEAT_W-1:0] beats;
  logic [BEAT_W-1:0] drain_length;
  logic unpack_accept;

  logic apri_fifo_valid;
  logic fifo_apri_ready;
  apri_byte_t [AXIS_LLRS-1:0] apri_fifo_data;
  logic fifo_unpack_valid;
  logic unpack_fifo_ready;
  apri_byte_t [AXIS_LLRS-1:0] fifo_unpack_data;
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  logic [NUM_SLOTS-1:0][BEAT_W-1:0] apri_unpack_kept;
  logic [NUM_SLOTS-1:0] apri_unpack_ended;
  logic [USED_W-1:0] unpack_apri_used;
  logic intake_idle;
  logic unpack_idle;

  // Drain allowance
  logic drain_packet;
  logic drain_packet_last;
  logic drain_own_start;
  logic drain_drop;
  logic drain_ending;
  logic drain_covered;

  // Packet length of the accepted job, ceil(L / 16) beats, the last one half
  // full when odd. The counts are taken at the accept and multiplied in the
  // next cycle, which keeps the products off the job processor's paths.
  always_comb begin
    pairs = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (3'(layer) < jp_cfg[ctrl_apri_slot].ns) begin
        pairs = pairs + PAIR_W'(jp_cfg[ctrl_apri_slot].mod[layer]) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterative_q <= 1'b0;
      sym_count_q <= '0;
      prb_count_q <= '0;
      pairs_q     <= '0;
    end else if (ctrl_apri_accept) begin
      iterative_q <= jp_apri_cfg[ctrl_apri_slot].iterative;
      sym_count_q <= jp_cfg[ctrl_apri_slot].sym_count;
      prb_count_q <= jp_cfg[ctrl_apri_slot].prb_count;
      pairs_q     <= pairs;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= ctrl_apri_accept;
    end
  end

  assign job_units = UNITS_W'(sym_count_q) * UNITS_W'(prb_count_q);
  assign half_beats = HALF_BEATS_W'(job_units) * HALF_BEATS_W'(pairs_q) * HALF_BEATS_W'(3);
  assign beats = BEAT_W'((half_beats + 1'b1) >> 1);
  assign drain_length = iterative_q ? beats : '0;

  assign unpack_accept = ctrl_apri_accept && jp_apri_cfg[ctrl_apri_slot].iterative &&
                         !jp_cfg[ctrl_apri_slot].reject;

  dsd_input_apri #(
      .BEAT_W(BEAT_W)
  ) u_intake (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_axis_apri_tvalid        (s_axis_apri_tvalid),
      .s_axis_apri_tready        (s_axis_apri_tready),
      .s_axis_apri_tdata         (s_axis_apri_tdata),
      .s_axis_apri_tkeep         (s_axis_apri_tkeep),
      .s_axis_apri_tlast         (s_axis_apri_tlast),
      .s_axis_apri_tuser         (s_axis_apri_tuser),
      .ctrl_apri_run             (ctrl_apri_run),
      .ctrl_apri_accept          (ctrl_apri_accept),
      .ctrl_apri_accept_slot     (ctrl_apri_slot),
      .ctrl_apri_accept_seq      (jp_cfg[ctrl_apri_slot].seq),
      .ctrl_apri_accept_iterative(jp_apri_cfg[ctrl_apri_slot].iterative),
      .ctrl_apri_accept_reject   (jp_cfg[ctrl_apri_slot].reject),
      .ctrl_apri_length_load     (accept_q),
      .ctrl_apri_length_beats    (beats),
      .ctrl_apri_length_half     (half_beats[0]),
      .ctrl_apri_active          (ctrl_apri_active),
      .ctrl_apri_finish          (ctrl_apri_finish),
      .ctrl_apri_others_ended    (ctrl_apri_others_ended),
      .ctrl_apri_others_busy     (ctrl_apri_others_busy),
      .ctrl_apri_flush           (ctrl_apri_flush),
      .ctrl_apri_abandon_framing (ctrl_apri_abandon_framing),
      .ctrl_apri_abandon_timeout (ctrl_apri_abandon_timeout),
      .ctrl_apri_discard         (ctrl_apri_discard),
      .ctrl_apri_drop            (ctrl_apri_drop),
      .apri_ctrl_started         (apri_ctrl_started),
      .apri_ctrl_newer           (apri_ctrl_newer),
      .apri_ctrl_length_error    (apri_ctrl_length_error),
      .apri_ctrl_done            (apri_ctrl_done),
      .apri_ctrl_idle            (intake_idle),
      .apri_ctrl_ready_owed      (apri_ctrl_ready_owed),
      .apri_ctrl_fresh           (apri_ctrl_fresh),
      .apri_ctrl_take            (apri_ctrl_take),
      .apri_drain_packet         (drain_packet),
      .apri_drain_packet_last    (drain_packet_last),
      .apri_drain_own_start      (drain_own_start),
      .apri_drain_drop           (drain_drop),
      .apri_drain_ending         (drain_ending),
      .apri_fifo_valid           (apri_fifo_valid),
      .fifo_apri_ready           (fifo_apri_ready),
      .apri_fifo_data            (apri_fifo_data),
      .apri_unpack_kept          (apri_unpack_kept),
      .apri_unpack_ended         (apri_unpack_ended),
      .unpack_apri_used          (unpack_apri_used),
      .inbuf_health_apri_dropped (inbuf_health_apri_dropped),
      .inbuf_health_apri_clamped (inbuf_health_apri_clamped)
  );

  // Drain allowance of the stream, loaded with the length. A plain job owes no
  // a-priori packet, so it adds nothing.

  dsd_input_drain #(
      .LENGTH_W(BEAT_W)
  ) u_drain (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_drain_load         (accept_q),
      .ctrl_drain_length       (drain_length),
      .ctrl_drain_widen        (1'b0),
      .ctrl_drain_extra        ('0),
      .intake_drain_packet     (drain_packet),
      .intake_drain_packet_last(drain_packet_last),
      .intake_drain_own_start  (drain_own_start),
      .intake_drain_drop       (drain_drop),
      .intake_drain_ending     (drain_ending),
      .drain_ctrl_covered      (drain_covered)
  );

  assign apri_ctrl_covered = apri_ctrl_fresh && drain_drop && drain_covered;

  // A-priori FIFO, on RAM tiles
  dsd_fifo #(
      .WIDTH($bits(apri_fifo_data)),
      .DEPTH(APRI_FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_apri_flush),
      .in_valid (apri_fifo_valid),
      .in_ready (fifo_apri_ready),
      .in_data  (apri_fifo_data),
      .out_valid(fifo_unpack_valid),
      .out_ready(unpack_fifo_ready),
      .out_data (fifo_unpack_data),
      .level    (fifo_level)
  );

  dsd_input_unpack #(
      .BEAT_W(BEAT_W)
  ) u_unpack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .jp_cfg              (jp_cfg),
      .ctrl_unpack_accept  (unpack_accept),
      .ctrl_unpack_slot    (ctrl_apri_slot),
      .ctrl_unpack_flush   (ctrl_apri_flush),
      .apri_unpack_kept    (apri_unpack_kept),
      .apri_unpack_ended   (apri_unpack_ended),
      .unpack_apri_used    (unpack_apri_used),
      .fifo_unpack_valid   (fifo_unpack_valid),
      .unpack_fifo_ready   (unpack_fifo_ready),
      .fifo_unpack_data    (fifo_unpack_data),
      .inbuf_rot_apri_valid(inbuf_rot_apri_valid),
      .rot_inbuf_apri_ready(rot_inbuf_apri_ready),
      .inbuf_rot_apri      (inbuf_rot_apri),
      .unpack_idle         (unpack_idle)
  );

  assign apri_ctrl_idle = intake_idle && (fifo_level == '0) && unpack_idle;

endmodule
