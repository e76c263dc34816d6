// Health counters
//
// Each counter is an unsigned register that saturates at its all-ones value.
// The handshake taps become one step per counter, which is registered and
// added in the next cycle. The LLR unit registers its own events, so they join
// at the adder and every event reaches its counter two edges after its
// handshake. A clear zeroes the counters and drops the steps due at that edge.
module dsd_health
  import dsd_pkg::*;
#(
    parameter int HEALTH_COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic regs_health_clear,

    // Engine results taken and LLR saturations, one cycle after their handshakes
    input logic                                   llr_health_result_valid,
    input result_stats_t                          llr_health_result,
    input logic                                   llr_health_iterative,
    input logic          [$clog2(LLRS_MAX+1)-1:0] llr_health_saturations,

    // Taps, high in the cycle of their handshake
    input logic    qr_health_ill_cond,
    input logic    disp_health_numeric,
    input logic    inbuf_health_sigma0,
    input logic    inbuf_health_saturated,
    input logic [1:0] inbuf_health_stale,
    input logic    rob_health_erased,
    input logic    jp_health_job_valid,
    input status_e jp_health_job_code,
    input logic    jp_health_write_error,
    input logic    jp_health_fetch_error,

    // Interference mode, one vote per interferer and modulation
    input logic [1:0][3:0] cls_health_votes,
    input logic            cls_health_rerun,
    input logic            cls_health_resume,
    input logic [1:0]      qr_health_dropped_levels,

    // A-priori intake
    input logic                            inbuf_health_apri_dropped,
    input logic [$clog2(AXIS_BYTES+1)-1:0] inbuf_health_apri_clamped,

    output logic [HEALTH_WORDS_ITERATIVE-1:0][AXIL_DATA_W-1:0] health_regs_counters
);

  // Counter words of the window
  localparam int S1_CAP_HITS = 0;
  localparam int S2_CAP_HITS = 1;
  localparam int PRUNES = 2;
  localparam int COUNTER_BEAT_ML = 3;
  localparam int LLR_SATURATIONS = 4;
  localparam int ILL_COND_GROUPS = 5;
  localparam int NUMERIC_ERASED_RES = 6;
  localparam int SIGMA0_PRBS = 7;
  localparam int SATURATED_PRBS = 8;
  localparam int ERASED_RES = 9;
  localparam int DETECTED_RES = 10;
  localparam int NODE_VISITS = 11;
  localparam int JOBS_BY_CODE = 12;
  localparam int STATUS_CODES = 7;
  localparam int VOTES = JOBS_BY_CODE + STATUS_CODES;
  localparam int INTERFERERS = 2;
  localparam int MODULATIONS = 4;
  localparam int RERUNS = VOTES + INTERFERERS * MODULATIONS;
  localparam int RESUMES = RERUNS + 1;
  localparam int DROPPED_LEVELS = RESUMES + 1;
  localparam int STALE_PACKETS = DROPPED_LEVELS + 1;
  localparam int ITERATIVE_RES = HEALTH_ITERATIVE_RES;
  localparam int APRI_DROPPED_PACKETS = HEALTH_APRI_DROPPED_PACKETS;
  localparam int APRI_CLAMPED_BYTES = HEALTH_APRI_CLAMPED_BYTES;
  localparam int NR_MISMATCH_JOBS = HEALTH_NR_MISMATCH_JOBS;
  localparam int NUM_COUNTERS = NR_MISMATCH_JOBS + 1;

  // The largest step is one result's visits or prunes
  localparam int STEP_W = CAP_W;
  localparam int SUM_W = ((HEALTH_COUNT_W > STEP_W) ? HEALTH_COUNT_W : STEP_W) + 1;
  localparam logic [HEALTH_COUNT_W-1:0] COUNT_MAX = '1;

  logic [NUM_COUNTERS-1:0][        STEP_W-1:0] tap_step;
  logic [NUM_COUNTERS-1:0][        STEP_W-1:0] tap_step_q;
  logic [NUM_COUNTERS-1:0][        STEP_W-1:0] step;
  logic [NUM_COUNTERS-1:0][HEALTH_COUNT_W-1:0] count_q;

  // Steps from the taps
  always_comb begin
    tap_step = '0;
    tap_step[ILL_COND_GROUPS] = STEP_W'(qr_health_ill_cond);
    tap_step[NUMERIC_ERASED_RES] = STEP_W'(disp_health_numeric);
    tap_step[SIGMA0_PRBS] = STEP_W'(inbuf_health_sigma0);
    tap_step[SATURATED_PRBS] = STEP_W'(inbuf_health_saturated);
    tap_step[ERASED_RES] = STEP_W'(rob_health_erased);
    for (int code = 0; code < STATUS_CODES; code++) begin
      tap_step[JOBS_BY_CODE+code] = STEP_W'(jp_health_job_valid &&
                                            jp_health_job_code == status_e'(code));
    end
    tap_step[JOBS_BY_CODE+int'(STATUS_BUS_ERROR)] = tap_step[JOBS_BY_CODE+int'(STATUS_BUS_ERROR)] +
        STEP_W'(jp_health_write_error) + STEP_W'(jp_health_fetch_error);
    tap_step[NR_MISMATCH_JOBS] = STEP_W'(jp_health_job_valid &&
                                         jp_health_job_code == STATUS_NR_MISMATCH);
    for (int interferer = 0; interferer < INTERFERERS; interferer++) begin
      for (int modulation = 0; modulation < MODULATIONS; modulation++) begin
        tap_step[VOTES+MODULATIONS*interferer+modulation] =
            STEP_W'(cls_health_votes[interferer][modulation]);
      end
    end
    tap_step[RERUNS] = STEP_W'(cls_health_rerun);
    tap_step[RESUMES] = STEP_W'(cls_health_resume);
    tap_step[DROPPED_LEVELS] = STEP_W'(qr_health_dropped_levels);
    tap_step[STALE_PACKETS] = STEP_W'(inbuf_health_stale[0]) + STEP_W'(inbuf_health_stale[1]);
    tap_step[APRI_DROPPED_PACKETS] = STEP_W'(inbuf_health_apri_dropped);
    tap_step[APRI_CLAMPED_BYTES] = STEP_W'(inbuf_health_apri_clamped);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_step_q <= '0;
    end else begin
      tap_step_q <= tap_step;
    end
  end

  // Steps at the adder, the LLR unit's own beside the registered taps
  always_comb begin
    step = tap_step_q;
    step[S1_CAP_HITS] = STEP_W'(llr_health_result_valid & llr_health_result.s1_cap_hit);
    step[S2_CAP_HITS] = STEP_W'(llr_health_result_valid & llr_health_result.s2_cap_hit);
    step[PRUNES] = llr_health_result_valid ? llr_health_result.prunes : '0;
    step[COUNTER_BEAT_ML] = STEP_W'(llr_health_result_valid & llr_health_result.counter_beat_ml);
    step[LLR_SATURATIONS] = STEP_W'(llr_health_saturations);
    step[DETECTED_RES] = STEP_W'(llr_health_result_valid);
    step[ITERATIVE_RES] = STEP_W'(llr_health_result_valid & llr_health_iterative);
    step[NODE_VISITS] = llr_health_result_valid ? llr_health_result.visits : '0;
  end

  // Saturating counters
  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    logic [SUM_W-1:0] sum;

    assign sum = SUM_W'(count_q[counter]) + SUM_W'(step[counter]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[counter] <= '0;
      end else if (regs_health_clear) begin
        count_q[counter] <= '0;
      end else if (step[counter] != '0) begin
        count_q[counter] <= (|sum[SUM_W-1:HEALTH_COUNT_W]) ? COUNT_MAX : sum[HEALTH_COUNT_W-1:0];
      end
    end
  end

  // Read values
  // A read in the cycle of the clear already returns zero, so no read that
  // follows the clear write sees a count from before it.
  always_comb begin
    health_regs_counters = '0;
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (!regs_health_clear) begin
        health_regs_counters[counter][HEALTH_COUNT_W-1:0] = count_q[counter];
      end
    end
  end

endmodule
