// Assertions for dsd_health
`include "dsd_cover.svh"

module dsd_health_checker
  import dsd_pkg::*;
#(
    parameter int HEALTH_COUNT_W = 32,
    parameter int NUM_COUNTERS   = 30,
    parameter int STEP_W         = 9,
    parameter int STALE_INDEX    = 30
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     regs_health_clear,
    input logic    [HEALTH_WORDS_ITERATIVE-1:0][   AXIL_DATA_W-1:0] health_regs_counters,
    input logic    [                       1:0]                     inbuf_health_stale,
    input logic                                                     inbuf_health_apri_dropped,
    input logic    [  $clog2(AXIS_BYTES+1)-1:0]                     inbuf_health_apri_clamped,
    input logic                                                     llr_health_result_valid,
    input logic                                                     llr_health_iterative,
    input logic                                                     jp_health_job_valid,
    input status_e                                                  jp_health_job_code,
    // Internal state
    input logic    [          NUM_COUNTERS-1:0][        STEP_W-1:0] step,
    input logic    [          NUM_COUNTERS-1:0][HEALTH_COUNT_W-1:0] count_q
);

  localparam logic [HEALTH_COUNT_W-1:0] COUNT_MAX = '1;

  initial begin
    assert (HEALTH_COUNT_W >= 1 && HEALTH_COUNT_W <= AXIL_DATA_W)
    else $error("dsd_health: HEALTH_COUNT_W of %0d does not fit a register", HEALTH_COUNT_W);
    assert (NUM_COUNTERS <= HEALTH_WORDS_ITERATIVE)
    else $error("dsd_health: %0d counters do not fit the window", NUM_COUNTERS);
  end

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    longint next_count;

    always_comb begin
      next_count = longint'(count_q[counter]) + longint'(step[counter]);
      if (next_count > longint'(COUNT_MAX)) begin
        next_count = longint'(COUNT_MAX);
      end
    end

    assert_reset_zero :
    assert property (@(posedge clk) clock_seen && !rst_n |-> count_q[counter] == '0)
    else $error("dsd_health: counter %0d not zero in reset", counter);

    assert_clear_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_health_clear |=> count_q[counter] == '0)
    else $error("dsd_health: counter %0d not zero after a clear", counter);

    assert_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        !regs_health_clear |=> count_q[counter] >= $past(
        count_q[counter]
    ))
    else $error("dsd_health: counter %0d went down without a clear", counter);

    assert_saturation_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !regs_health_clear && count_q[counter] == COUNT_MAX |=> count_q[counter] == COUNT_MAX)
    else $error("dsd_health: counter %0d left its saturated value", counter);

    // The expected count is registered here instead of taken by $past,
    // because in Verilator the $past of this variable is shared between the
    // checker's parameter sets
    longint expected_count;
    always @(posedge clk) expected_count <= next_count;

    assert_step_added :
    assert property (@(posedge clk) disable iff (!rst_n)
        !regs_health_clear |=> longint'(count_q[counter]) == expected_count)
    else $error("dsd_health: counter %0d did not add its step", counter);

    assert_read_value :
    assert property (@(posedge clk) disable iff (!rst_n)
        health_regs_counters[counter] ==
        (regs_health_clear ? '0 : AXIL_DATA_W'(longint'(count_q[counter]))))
    else $error("dsd_health: counter %0d read value differs from the count", counter);
  end

  // Stale packets of both streams in one cycle count twice
  logic [1:0] stale_step_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_step_expected <= '0;
    end else begin
      stale_step_expected <= 2'(inbuf_health_stale[0]) + 2'(inbuf_health_stale[1]);
    end
  end

  assert_stale_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step[STALE_INDEX] == STEP_W'(stale_step_expected))
  else
    $error(
        "dsd_health: STALE_PACKETS step %0d, expected %0d", step[STALE_INDEX], stale_step_expected
    );

  // A-priori intake taps, registered like the others, and ITERATIVE_RES
  // beside DETECTED_RES from the LLR unit's own register
  logic                            apri_dropped_expected;
  logic [$clog2(AXIS_BYTES+1)-1:0] apri_clamped_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apri_dropped_expected <= 1'b0;
      apri_clamped_expected <= '0;
    end else begin
      apri_dropped_expected <= inbuf_health_apri_dropped;
      apri_clamped_expected <= inbuf_health_apri_clamped;
    end
  end

  assert_apri_dropped_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step[HEALTH_APRI_DROPPED_PACKETS] == STEP_W'(apri_dropped_expected))
  else
    $error(
        "dsd_health: APRI_DROPPED_PACKETS step %0d, expected %0d",
        step[HEALTH_APRI_DROPPED_PACKETS],
        apri_dropped_expected
    );

  assert_apri_clamped_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step[HEALTH_APRI_CLAMPED_BYTES] == STEP_W'(apri_clamped_expected))
  else
    $error(
        "dsd_health: APRI_CLAMPED_BYTES step %0d, expected %0d",
        step[HEALTH_APRI_CLAMPED_BYTES],
        apri_clamped_expected
    );

  assert_iterative_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step[HEALTH_ITERATIVE_RES] == STEP_W'(llr_health_result_valid && llr_health_iterative))
  else
    $error(
        "dsd_health: ITERATIVE_RES step %0d without an iterative result", step[HEALTH_ITERATIVE_RES]
    );

  // NR_MISMATCH_JOBS takes the one code that JOBS_BY_CODE has no word for
  logic nr_mismatch_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nr_mismatch_expected <= 1'b0;
    end else begin
      nr_mismatch_expected <= jp_health_job_valid && jp_health_job_code == STATUS_NR_MISMATCH;
    end
  end

  assert_nr_mismatch_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step[HEALTH_NR_MISMATCH_JOBS] == STEP_W'(nr_mismatch_expected))
  else
    $error(
        "dsd_health: NR_MISMATCH_JOBS step %0d, expected %0d",
        step[HEALTH_NR_MISMATCH_JOBS],
        nr_mismatch_expected
    );

  for (genvar index = NUM_COUNTERS; index < HEALTH_WORDS_ITERATIVE; index++) begin : g_reserved
    assert_reserved_zero :
    assert property (@(posedge clk) health_regs_counters[index] == '0)
    else $error("dsd_health: reserved word %0d reads nonzero", index);
  end

  // Cover point: a counter stopped at its largest value
  logic [NUM_COUNTERS-1:0] at_max;

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_at_max
    assign at_max[counter] = count_q[counter] == COUNT_MAX;
  end

  `DSD_COVER(counter_saturated, at_max != '0)

endmodule

bind dsd_health dsd_health_checker #(
    .HEALTH_COUNT_W(HEALTH_COUNT_W),
    .NUM_COUNTERS  (NUM_COUNTERS),
    .STEP_W        (STEP_W),
    .STALE_INDEX   (STALE_PACKETS)
) u_dsd_health_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_health_clear        (regs_health_clear),
    .health_regs_counters     (health_regs_counters),
    .inbuf_health_stale       (inbuf_health_stale),
    .inbuf_health_apri_dropped(inbuf_health_apri_dropped),
    .inbuf_health_apri_clamped(inbuf_health_apri_clamped),
    .llr_health_result_valid  (llr_health_result_valid),
    .llr_health_iterative     (llr_health_iterative),
    .jp_health_job_valid      (jp_health_job_valid),
    .jp_health_job_code       (jp_health_job_code),
    .step                     (step),
    .count_q                  (count_q)
);
