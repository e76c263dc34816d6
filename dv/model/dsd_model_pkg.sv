// Reference model entry points, implemented in C++ through DPI-C
package dsd_model_pkg;
  import dsd_pkg::*;

  // One RE through stage 1 and stage 2
  import "DPI-C" function void dsd_model_engine(
    input  bit [  $bits(task_t)-1:0] task_in,
    output bit [$bits(result_t)-1:0] result
  );

  // One RE through any run of task_in.run; returns 1 with the park record of an
  // extended run, and 0 with the result of any other run
  import "DPI-C" function int dsd_model_engine_run(
    input  bit [  $bits(task_t)-1:0] task_in,
    output bit [$bits(result_t)-1:0] result,
    output bit [  $bits(park_t)-1:0] park
  );

  // One RE of an iterative job. The design chapter appends apri_scaled_t and an iterative
  // bit to task_t, and to result_t the same two, Δ of APRI_DELTA_W bits and a missing flag
  // per lane. Those fields are passed apart here, lane 8k + q of delta_wide and missing
  // for level k and bit q, and result's own delta holds Δ up to 65,535.
  import "DPI-C" function void dsd_model_engine_apri(
    input  bit [  $bits(task_t)-1:0] task_in,
    input  bit [$bits(apri_scaled_t)-1:0] apri_in,
    input  bit iterative,
    output bit [$bits(result_t)-1:0] result,
    output bit [$bits(apri_scaled_t)-1:0] apri_out,
    output bit [LLRS_MAX-1:0][APRI_DELTA_W-1:0] delta_wide,
    output bit [LLRS_MAX-1:0] missing
  );

  // Extrinsic LLR bytes of one iterative result, in level order
  import "DPI-C" function void dsd_model_llr_apri(
    input bit [$bits(result_t)-1:0] result,
    input bit [$bits(apri_scaled_t)-1:0] apri_in,
    input bit iterative,
    input bit [LLRS_MAX-1:0][APRI_DELTA_W-1:0] delta_wide,
    input bit [LLRS_MAX-1:0] missing,
    input bit [LMAX_W-1:0] lmax,
    input bit [7:0] llr_scale,
    output bit [$bits(llr_out_t)-1:0] llr_out
  );

  // Decision of one interferer from its votes per modulation, V(m) in votes[m]
  import "DPI-C" function int dsd_model_decide(
    input bit [CAND_W-1:0] cand,
    input bit [3:0][VOTE_W-1:0] votes,
    input bit [VBIAS_W-1:0] vbias
  );

  // Stage-1 limit S1 of a run: 0 decided, 1 extended, 2 resume, 3 re-run
  import "DPI-C" function int dsd_model_s1_limit(
    input int kind,
    input int t1,
    input int cap,
    input int nt,
    input int ns,
    input int visits_start
  );

  // LLR bytes of one engine result, in level order
  import "DPI-C" function void dsd_model_llr(
    input bit [$bits(result_t)-1:0] result,
    input bit [7:0] llr_scale,
    output bit [$bits(llr_out_t)-1:0] llr_out
  );

  // The same with the job's Lmax, which result_t does not carry and which an
  // iterative result's clip needs
  import "DPI-C" function void dsd_model_llr_job(
    input bit [$bits(result_t)-1:0] result,
    input bit [LMAX_W-1:0] lmax,
    input bit [7:0] llr_scale,
    output bit [$bits(llr_out_t)-1:0] llr_out
  );

  // Triangle, weights and filter of one channel group, over four or eight
  // antenna rows as group.nr8 says
  import "DPI-C" function void dsd_model_qr(
    input bit [$bits(group_t)-1:0] group,
    input bit [$bits(job_cfg_t)-1:0] cfg,
    input bit [15:0] ill_cond,
    output bit [$bits(qr_out_t)-1:0] result
  );

  // ybar of one RE from its group's filter, summed over the antennas of
  // group.nr8
  import "DPI-C" function void dsd_model_rotate(
    input bit [$bits(qr_out_t)-1:0] group,
    input bit [$bits(rx_t)-1:0] rx,
    input bit [2:0] nt,
    output bit [4*32-1:0] ybar,
    output bit saturated
  );

  // Job level, fed in the order the testbench sends
  import "DPI-C" function void dsd_model_reset();
  import "DPI-C" function void dsd_model_config(
    input int ill_cond,
    input int input_timeout
  );
  import "DPI-C" function void dsd_model_push_desc(input bit [DESC_W-1:0] desc);
  // A descriptor placed at job index job, ahead of jobs not yet complete; 0 when it cannot be
  import "DPI-C" function int dsd_model_insert_desc(
    input int job,
    input bit [DESC_W-1:0] desc
  );
  import "DPI-C" function void dsd_model_push_chan(
    input bit [AXIS_W-1:0] data,
    input bit last,
    input bit [CHAN_TUSER_W-1:0] user
  );
  import "DPI-C" function void dsd_model_push_rx(
    input bit [AXIS_W-1:0] data,
    input bit last,
    input bit [RX_TUSER_W-1:0] user
  );
  // TKEEP is not taken, because the block does not check it
  import "DPI-C" function void dsd_model_push_apri(
    input bit [AXIS_W-1:0] data,
    input bit last,
    input bit [APRI_TUSER_W-1:0] user
  );
  import "DPI-C" function void dsd_model_input_timeout(input int job);
  // One clock cycle at the stream ports, after the beats taken in it are pushed:
  // ends a job that judged a held start beat and counts the input time-out with
  // each stream's drain allowance. Returns the job that timed out, or -1. Without
  // counting the time-out is held at 0.
  import "DPI-C" function int dsd_model_cycle(
    input bit ready_chan,
    input bit ready_rx,
    input bit ready_apri,
    input bit counting
  );
  // Drain allowance of the channel (0), sample (1) or a-priori (2) stream
  import "DPI-C" function int dsd_model_drain(input int stream);
  // CTRL.ABORT in this cycle, after its beats are pushed, with job the one taking input
  // (dsd_model_running). On every stream a packet of that job that has started is drained
  // to its TLAST, and one that has not is left for a later job to drop as stale.
  import "DPI-C" function void dsd_model_abort_input(input int job);
  // The abort has ended, before CTRL.ENABLE is written 1: jobs up to next - 1 were in the
  // table. Returns 0, or -1 when it contradicts the input the model saw.
  import "DPI-C" function int dsd_model_abort_done(input int next);
  // The job taking input as the cycles so far give it
  import "DPI-C" function int dsd_model_running();
  import "DPI-C" function int dsd_model_run();
  // Drops every beat pushed so far that the first `ran` jobs did not take, as the block
  // does after a failed status write, and takes back the completion of later jobs;
  // returns the jobs completed, or -1 when fewer than `ran` had completed
  import "DPI-C" function int dsd_model_discard_input(input int ran);

  // Returns 0 until the job completes, then one bit per status code a legal timing can give
  import "DPI-C" function int dsd_model_job_status(
    input int job,
    output bit [127:0] status
  );

  // Descriptors with NI > 0 are refused with FIELD_ERROR until this is called with 1;
  // the setting survives dsd_model_reset
  import "DPI-C" function void dsd_model_interference(input int enable);

  // Classification groups of a completed job in stream order, -1 while it is not complete
  import "DPI-C" function int dsd_model_cls_groups(input int job);

  // One group of a completed job: symbol and first PRB from 0 within the job, window W,
  // voters and the decision d_i of each interferer; returns 0 when there is no such group
  import "DPI-C" function int dsd_model_cls_group(
    input int job,
    input int group,
    output int symbol,
    output int first_prb,
    output int window,
    output int voters,
    output bit [NI_MAX-1:0][1:0] decision
  );

  // V_i(m) of one group, -1 when there is no such group
  import "DPI-C" function int dsd_model_cls_votes(
    input int job,
    input int group,
    input int interferer,
    input int modulation
  );

  // -1 when the job sends no packet
  import "DPI-C" function int dsd_model_out_beats(input int job);
  import "DPI-C" function void dsd_model_out_beat(
    input int job,
    input int beat,
    output bit [AXIS_W-1:0] data,
    output bit [AXIS_BYTES-1:0] keep,
    output bit [AXIS_LLRS-1:0] user,
    output bit last
  );

  // One health counter of a completed job (REs 0 to res_count - 1, or the whole
  // job with its code when res_count is negative), as a range where the
  // specification leaves a choice; returns 0 while the job is not complete
  import "DPI-C" function int dsd_model_health(
    input int job,
    input int res_count,
    input int counter,
    output longint low,
    output longint high
  );

  // A-priori record of one RE of a completed iterative job: apri_rec_t in layer order,
  // apri_t in level order as the RE store holds it, apri_scaled_t as the task carries it;
  // returns 0 when there is no such RE
  import "DPI-C" function int dsd_model_apri_record(
    input int job,
    input int re,
    output bit [$bits(apri_rec_t)-1:0] record,
    output bit [$bits(apri_t)-1:0] store,
    output bit [$bits(apri_scaled_t)-1:0] scaled
  );

  import "DPI-C" function int dsd_model_record_bits(input int record);

  // Returns 0 when the model's record layout differs from dsd_pkg
  function automatic bit dsd_model_layout_ok();
    int expected  [15];
    bit ok = 1'b1;
    expected[0] = $bits(task_t);
    expected[1] = $bits(result_t);
    expected[2] = $bits(llr_out_t);
    expected[3] = $bits(group_t);
    expected[4] = $bits(job_cfg_t);
    expected[5] = $bits(qr_out_t);
    expected[6] = $bits(rx_t);
    expected[7] = $bits(park_t);
    expected[8] = $bits(cls_intake_t);
    expected[9] = $bits(cls_decision_t);
    expected[10] = $bits(rerun_t);
    expected[11] = $bits(apri_rec_t);
    expected[12] = $bits(apri_t);
    expected[13] = $bits(apri_scaled_t);
    expected[14] = $bits(apri_cfg_t);
    for (int record = 0; record < 15; record++) begin
      if (dsd_model_record_bits(record) != expected[record]) begin
        $display("dsd_model: record %0d is %0d bits in the model and %0d in dsd_pkg", record,
                 dsd_model_record_bits(record), expected[record]);
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

endpackage
