// Drain allowance of one input stream
//
// We count the beats of the running job's packet that have not arrived. When
// the job's input ends without the packet's TLAST, the missing beats join the
// stream's allowance in the next cycle, which covers the late rest of the
// packet in the jobs behind. Every dropped beat uses one up, and a job that
// takes its own start beat clears it. A job that ends on a start beat for the
// other NR owes its packets at the length of NR = 8, so the intake can widen
// the count by the difference.
module dsd_input_drain
  import dsd_pkg::*;
#(
    parameter int LENGTH_W = 17
) (
    input logic clk,
    input logic rst_n,

    // Running job
    input logic                ctrl_drain_load,
    input logic [LENGTH_W-1:0] ctrl_drain_length,
    input logic                ctrl_drain_widen,
    input logic [LENGTH_W-1:0] ctrl_drain_extra,

    // Beats of the intake
    input logic intake_drain_packet,
    input logic intake_drain_packet_last,
    input logic intake_drain_own_start,
    input logic intake_drain_drop,
    input logic intake_drain_ending,

    output logic drain_ctrl_covered
);

  localparam logic [DRAIN_W-1:0] ALLOWANCE_MAX = '1;

  logic                open_q;
  logic                tlast_seen_q;
  logic [LENGTH_W-1:0] remaining_q;
  logic [LENGTH_W-1:0] remaining_next;
  logic [LENGTH_W-1:0] missing;
  logic                close;
  logic                close_q;
  logic [ DRAIN_W-1:0] allowance_q;
  logic [ DRAIN_W-1:0] allowance_left;
  logic [   DRAIN_W:0] allowance_sum;
  logic [ DRAIN_W-1:0] allowance_next;

  // Beats still owed by the job's packet
  assign remaining_next = remaining_q - LENGTH_W'(intake_drain_packet && remaining_q != '0) +
                          (ctrl_drain_widen ? ctrl_drain_extra : '0);
  // The length comes in the job's second cycle, which a flush can already end
  assign close = (open_q || ctrl_drain_load) && intake_drain_ending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      close_q      <= 1'b0;
      tlast_seen_q <= 1'b0;
      remaining_q  <= '0;
    end else begin
      close_q <= close;
      if (ctrl_drain_load || close) begin
        open_q <= !close;
      end
      if (ctrl_drain_load || intake_drain_packet_last) begin
        tlast_seen_q <= !ctrl_drain_load;
      end
      if (ctrl_drain_load || intake_drain_packet || ctrl_drain_widen) begin
        remaining_q <= ctrl_drain_load ? ctrl_drain_length : remaining_next;
      end
    end
  end

  // Allowance. The missing beats are added from registers in the cycle after
  // the close, which keeps the beat decode out of the adder's path. Nothing
  // is dropped or taken in that cycle, because both intakes are then idle.
  assign missing = tlast_seen_q ? '0 : remaining_q;

  always_comb begin
    allowance_left = allowance_q;
    if (intake_drain_own_start) begin
      allowance_left = '0;
    end else if (intake_drain_drop && allowance_q != '0) begin
      allowance_left = allowance_q - 1'b1;
    end
  end

  assign allowance_sum = {1'b0, allowance_q} + (DRAIN_W + 1)'(missing);
  assign allowance_next = !close_q ? allowance_left :
                          allowance_sum[DRAIN_W] ? ALLOWANCE_MAX : allowance_sum[DRAIN_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowance_q <= '0;
    end else if (intake_drain_own_start || intake_drain_drop || close_q) begin
      allowance_q <= allowance_next;
    end
  end

  assign drain_ctrl_covered = (allowance_q != '0);

endmodule
