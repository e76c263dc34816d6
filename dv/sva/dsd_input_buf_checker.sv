// Assertions for dsd_input_buf
module dsd_input_buf_checker
  import dsd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      jp_flush,
    input logic                      s_axis_chan_tvalid,
    input logic                      s_axis_chan_tready,
    input logic   [      AXIS_W-1:0] s_axis_chan_tdata,
    input logic                      s_axis_chan_tlast,
    input logic   [CHAN_TUSER_W-1:0] s_axis_chan_tuser,
    input logic                      s_axis_rx_tvalid,
    input logic                      s_axis_rx_tready,
    input logic   [      AXIS_W-1:0] s_axis_rx_tdata,
    input logic                      s_axis_rx_tlast,
    input logic   [  RX_TUSER_W-1:0] s_axis_rx_tuser,
    input logic                      jp_inbuf_valid,
    input logic                      inbuf_jp_ready,
    input logic                      inbuf_jp_done_valid,
    input logic                      inbuf_qr_valid,
    input logic                      qr_inbuf_ready,
    input group_t                    inbuf_qr_group,
    input logic                      inbuf_rot_valid,
    input logic                      rot_inbuf_ready,
    input rx_t                       inbuf_rot_rx,
    input logic                      inbuf_idle,
    input logic                      active,
    input logic                      finish,
    input logic                      reject,
    input logic   [       SYM_W-1:0] last_symbol,
    input logic   [       PRB_W-1:0] last_prb,
    input logic                      group_push,
    input logic                      group_push_last,
    input logic                      rx_push,
    input logic                      inbuf_rx_nr8,
    input logic                      chan_draining,
    input logic                      rx_draining,
    input logic                      run,
    input logic                      chan_fifo_write,
    input logic                      chan_fifo_ready,
    input logic                      chan_fifo_empty,
    input logic                      chan_fifo_head_valid,
    input logic                      chan_fifo_pop,
    input logic                      chan_fifo_discard,
    input logic                      chan_in_body,
    input logic                      chan_hold_valid,
    input logic                      chan_place_beat,
    input logic                      chan_final_leaving,
    input logic                      rx_ended,
    input logic                      jp_inbuf_discard,
    input logic                      jp_inbuf_drop,
    input logic   [       SEQ_W-1:0] seq,
    input logic                      chan_idle,
    input logic                      chan_hold_start,
    input logic   [       SEQ_W-1:0] chan_hold_seq,
    input logic                      chan_newer,
    input logic                      chan_stale,
    input logic                      chan_hold_pop,
    input logic                      rx_idle,
    input logic                      rx_hold_valid,
    input logic                      rx_hold_start,
    input logic   [       SEQ_W-1:0] rx_hold_seq,
    input logic                      rx_newer,
    input logic                      rx_stale,
    input logic                      rx_hold_pop,
    input logic                      abandon_timeout,
    input logic                      abandon_framing,
    input logic                      chan_judging,
    input logic                      rx_judging,
    input logic                      chan_done_judging,
    input logic                      rx_done_judging,
    input logic                      chan_owing,
    input logic                      rx_owing,
    input logic                      accept,
    input logic                      flush_start,
    input logic   [     TIMEOUT_W:0] timeout_count,
    input logic                      timeout_restart,
    input logic                      timeout_covered,
    input logic                      timeout_expire,
    input logic                      chan_ready_owed,
    input logic                      rx_ready_owed,
    input logic                      apri_ready_owed,
    input logic                      chan_write,
    input logic                      rx_write,
    input logic                      chan_own_start,
    input logic                      rx_own_start,
    input logic                      chan_drop,
    input logic                      rx_drop,
    input logic                      chan_close,
    input logic                      rx_close,
    input logic                      chan_add,
    input logic                      rx_add,
    input logic   [     DRAIN_W-1:0] chan_allowance,
    input logic   [     DRAIN_W-1:0] rx_allowance,
    input logic                      nr8,
    input logic                      nr_mismatch,
    input logic                      framed,
    input logic                      rx_take,
    input logic                      rx_second
);

  localparam int COUNT_W = 20;
  localparam int PRB_BEATS_4 = 1 + MATRICES_PER_PRB * RX_PER_BEAT;
  localparam int PRB_BEATS_8 = 1 + MATRICES_PER_PRB * MAX_RX;

  logic [COUNT_W-1:0] groups_q;
  logic [COUNT_W-1:0] res_q;
  logic [COUNT_W-1:0] groups_expected;
  logic [COUNT_W-1:0] chan_placed_q;
  logic [COUNT_W-1:0] samples_q;
  logic [COUNT_W-1:0] chan_taken_next;
  logic [COUNT_W-1:0] chan_lead_limit;
  logic chan_lead_applies;

  assign groups_expected = COUNT_W'((32'(last_symbol) + 1) * (32'(last_prb) + 1) * GROUPS_PER_PRB);

  // Channel lead of the interface chapter: with r REs of the job counted and
  // g = r / 4, the job's channel beats up to 13 * (g / 3) + 4 * (g % 3) + 31 at
  // NR = 4 and 25 * (g / 3) + 8 * (g % 3) + 34 at NR = 8
  function automatic logic [COUNT_W-1:0] lead_limit(input logic [COUNT_W-1:0] samples,
                                                    input logic eight);
    int group;
    group = int'(samples) / GROUP_RES;
    if (eight) begin
      return COUNT_W'(PRB_BEATS_8 * (group / GROUPS_PER_PRB) + MAX_RX * (group % GROUPS_PER_PRB) +
                      34);
    end
    return COUNT_W'(PRB_BEATS_4 * (group / GROUPS_PER_PRB) +
                    RX_PER_BEAT * (group % GROUPS_PER_PRB) + 31);
  endfunction

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  // Ready in reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk)
      clock_seen && !rst_n |-> !s_axis_chan_tready && !s_axis_rx_tready && !inbuf_jp_ready)
  else $error("dsd_input_buf: ready high in reset");

  // Stream senders hold a beat until it is taken
  assert_chan_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_chan_tvalid && !s_axis_chan_tready |=> s_axis_chan_tvalid &&
      $stable(
      s_axis_chan_tdata
  ) && $stable(
      s_axis_chan_tlast
  ) && $stable(
      s_axis_chan_tuser
  ))
  else $error("dsd_input_buf: channel beat dropped or changed by its sender");

  assert_rx_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_rx_tvalid && !s_axis_rx_tready |=> s_axis_rx_tvalid &&
      $stable(
      s_axis_rx_tdata
  ) && $stable(
      s_axis_rx_tlast
  ) && $stable(
      s_axis_rx_tuser
  ))
  else $error("dsd_input_buf: sample beat dropped or changed by its sender");

  // Streams are only taken for a job or while a started packet drains
  assert_chan_ready_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_chan_tready |-> active || chan_draining || jp_inbuf_drop)
  else $error("dsd_input_buf: channel ready without a job");

  assert_rx_ready_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_rx_tready |-> active || rx_draining || jp_inbuf_drop)
  else $error("dsd_input_buf: sample ready without a job");

  // Sequence numbers: d = number - SEQ. A start beat with d from 1 to W is
  // held and ends a job that waits for its own packet as FRAMING_ERROR, and
  // any d above W is dropped as stale and counted once.
  logic [SEQ_W-1:0] chan_ahead;
  logic [SEQ_W-1:0] rx_ahead;
  logic chan_in_window;
  logic rx_in_window;
  logic judge_now;

  assign chan_ahead = chan_hold_seq - seq;
  assign rx_ahead = rx_hold_seq - seq;
  assign chan_in_window = chan_ahead >= 1 && chan_ahead <= SEQ_WINDOW;
  assign rx_in_window = rx_ahead >= 1 && rx_ahead <= SEQ_WINDOW;
  assign judge_now = active && !jp_flush && !abandon_timeout;

  assert_chan_newer_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_newer |-> chan_hold_start && chan_in_window)
  else $error("dsd_input_buf: channel packet %h ended job %h as framing error", chan_hold_seq, seq);

  assert_rx_newer_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) rx_newer |-> rx_hold_start && rx_in_window)
  else $error("dsd_input_buf: sample packet %h ended job %h as framing error", rx_hold_seq, seq);

  assert_chan_window_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      judge_now && chan_judging && chan_hold_valid && chan_hold_start && chan_in_window |->
      chan_newer && !chan_hold_pop)
  else $error("dsd_input_buf: channel packet %h of a later job not held", chan_hold_seq);

  assert_rx_window_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      judge_now && rx_judging && rx_hold_valid && rx_hold_start && rx_in_window |->
      rx_newer && !rx_hold_pop)
  else $error("dsd_input_buf: sample packet %h of a later job not held", rx_hold_seq);

  assert_chan_stale_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      judge_now && chan_judging && chan_hold_valid && chan_hold_start |->
      chan_stale == (chan_ahead != '0 && !chan_in_window))
  else $error("dsd_input_buf: channel packet %h judged wrongly for job %h", chan_hold_seq, seq);

  assert_rx_stale_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      judge_now && rx_judging && rx_hold_valid && rx_hold_start |->
      rx_stale == (rx_ahead != '0 && !rx_in_window))
  else $error("dsd_input_buf: sample packet %h judged wrongly for job %h", rx_hold_seq, seq);

  // A start beat taken before the job saw its own packet's TLAST is judged by
  // the job: it stays when d is from 1 to W and is dropped as stale otherwise
  assert_chan_done_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      judge_now && chan_done_judging && chan_hold_valid && chan_hold_start |->
      chan_stale == !chan_in_window && chan_hold_pop == !chan_in_window)
  else $error("dsd_input_buf: channel packet %h behind a cut packet judged wrongly", chan_hold_seq);

  assert_rx_done_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      judge_now && rx_done_judging && rx_hold_valid && rx_hold_start |->
      rx_stale == !rx_in_window && rx_hold_pop == !rx_in_window)
  else $error("dsd_input_buf: sample packet %h behind a cut packet judged wrongly", rx_hold_seq);

  // A job that judges a packet of a later job takes no beat from the second
  // cycle after on, and one that times out stops within 4 cycles
  assert_framing_ends_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !jp_flush && (chan_newer || rx_newer) |-> ##2 !chan_owing && !rx_owing)
  else $error("dsd_input_buf: job %h still takes input 4 cycles after a framing error", seq);

  assert_timeout_ends_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !jp_flush && timeout_expire |-> ##[1:4] !chan_owing && !rx_owing)
  else $error("dsd_input_buf: job %h still takes input 4 cycles after its time-out", seq);

  // A start beat for the other NR ends the job as a framing error does, and
  // its groups leave only as erasures
  assert_nr_mismatch_erases :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !jp_flush && nr_mismatch |=> framed)
  else $error("dsd_input_buf: job %h not erased after an NR mismatch", seq);

  assert_nr_mismatch_ends_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !jp_flush && nr_mismatch |-> ##2 !chan_owing && !rx_owing)
  else $error("dsd_input_buf: job %h still takes input after an NR mismatch", seq);

  // Records carry the job's NR, and the antennas past NR are zero
  assert_group_rows_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      inbuf_qr_valid && !inbuf_qr_group.nr8 |-> inbuf_qr_group.h[MAX_RX-1:RX_PER_BEAT] == '0)
  else $error("dsd_input_buf: NR = 4 group with rows past 3");

  assert_rx_antennas_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      inbuf_rot_valid && !inbuf_rot_rx.nr8 |-> inbuf_rot_rx.y[MAX_RX-1:RX_PER_BEAT] == '0)
  else $error("dsd_input_buf: NR = 4 sample with antennas past 3");

  assert_group_nr :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_push && active |=> inbuf_qr_group.nr8 == $past(
      nr8
  ))
  else $error("dsd_input_buf: group written with the other NR");

  assert_rx_nr :
  assert property (@(posedge clk) disable iff (!rst_n) rx_push |-> inbuf_rx_nr8 == nr8)
  else $error("dsd_input_buf: sample written with the other NR");

  // At NR = 8 an RE is written whole with its second beat, and a new packet
  // starts with a first beat
  assert_rx_whole :
  assert property (@(posedge clk) disable iff (!rst_n) rx_take && nr8 && !rx_second |-> !rx_push)
  else $error("dsd_input_buf: first beat of an RE written alone");

  assert_rx_half_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) rx_idle |=> !rx_second)
  else $error("dsd_input_buf: half RE kept past the end of a job");

  // A job is abandoned only once both intakes have left their idle state
  assert_abandon_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !jp_flush && (abandon_framing || abandon_timeout) |-> !chan_idle && !rx_idle)
  else $error("dsd_input_buf: job abandoned before its input started");

  // Time-out counter: it holds in a cycle whose dropped beat the allowance
  // covers and in a cycle with READY low on every stream that owes beats
  assert_timeout_covered_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_covered && !timeout_restart && !accept && !flush_start |=>
      timeout_count == $past(
      timeout_count
  ))
  else $error("dsd_input_buf: time-out counted a beat within the drain allowance");

  assert_timeout_ready_low_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chan_ready_owed && !rx_ready_owed && !apri_ready_owed && !timeout_restart && !accept &&
      !flush_start |=>
      timeout_count == $past(
      timeout_count
  ))
  else $error("dsd_input_buf: time-out counted a cycle with READY low on every owing stream");

  // Drain allowance: it never counts down on a beat the job takes, drops by
  // exactly one for a dropped beat, and grows only after a job's input ends
  assert_chan_allowance_kept_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_write && !chan_own_start |=> chan_allowance >= $past(
      chan_allowance
  ))
  else $error("dsd_input_buf: channel allowance used by a taken beat");

  assert_rx_allowance_kept_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_write && !rx_own_start |=> rx_allowance >= $past(
      rx_allowance
  ))
  else $error("dsd_input_buf: sample allowance used by a taken beat");

  assert_chan_allowance_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chan_own_start && !chan_add |=>
      chan_allowance == $past(
      chan_allowance
  ) - DRAIN_W'($past(
      chan_drop && chan_allowance != '0
  )))
  else $error("dsd_input_buf: channel allowance changed without a cause");

  assert_rx_allowance_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rx_own_start && !rx_add |=>
      rx_allowance == $past(
      rx_allowance
  ) - DRAIN_W'($past(
      rx_drop && rx_allowance != '0
  )))
  else $error("dsd_input_buf: sample allowance changed without a cause");

  // The missing beats join the allowance in the cycle after a job's input
  // ends, when no beat of that stream is judged
  assert_chan_allowance_add_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_close |=> chan_add && !chan_own_start && !chan_drop)
  else $error("dsd_input_buf: channel beat judged while its allowance grows");

  assert_rx_allowance_add_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_close |=> rx_add && !rx_own_start && !rx_drop)
  else $error("dsd_input_buf: sample beat judged while its allowance grows");

  // Stale packets are judged by a running job and leave the holding register
  assert_stale_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_stale || rx_stale |-> active && !jp_flush && !jp_inbuf_drop)
  else $error("dsd_input_buf: stale packet counted outside a job or during a flush");

  assert_stale_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_stale || rx_stale |-> (!chan_stale || chan_hold_pop) && (!rx_stale || rx_hold_pop))
  else $error("dsd_input_buf: stale start beat counted and kept");

  // Release after a failed status write: only between jobs, the held beats
  // go, and both streams take every beat while the drop lasts
  assert_release_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_discard |-> !active && !jp_flush && chan_idle && rx_idle)
  else $error("dsd_input_buf: input released while a job or a flush runs");

  assert_drop_with_discard :
  assert property (@(posedge clk) disable iff (!rst_n) jp_inbuf_drop |-> jp_inbuf_discard)
  else $error("dsd_input_buf: drop without discard");

  assert_discard_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_discard |=> !chan_hold_valid && !rx_hold_valid)
  else $error("dsd_input_buf: held beat kept through a discard");

  assert_drop_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_drop && run |-> s_axis_chan_tready && s_axis_rx_tready)
  else $error("dsd_input_buf: READY low during the drop");

  assert_drop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_drop |-> !chan_fifo_write && !rx_push && !chan_stale && !rx_stale &&
      !inbuf_jp_done_valid)
  else $error("dsd_input_buf: dropped beat went on");

  // Records to the QR unit and the rotation hold until taken, except when a
  // flush discards them
  assert_group_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inbuf_qr_valid && !qr_inbuf_ready ##1 !jp_flush |->
      inbuf_qr_valid && $stable(
      inbuf_qr_group
  ))
  else $error("dsd_input_buf: group dropped or changed before it was taken");

  assert_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inbuf_rot_valid && !rot_inbuf_ready ##1 !jp_flush |->
      inbuf_rot_valid && $stable(
      inbuf_rot_rx
  ))
  else $error("dsd_input_buf: sample dropped or changed before it was taken");

  // Flush, done and idle
  assert_no_record_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_flush |-> !inbuf_qr_valid && !inbuf_rot_valid)
  else $error("dsd_input_buf: record sent during a flush");

  assert_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inbuf_jp_done_valid |=> !inbuf_jp_done_valid)
  else $error("dsd_input_buf: done longer than one cycle");

  assert_no_done_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |=> !inbuf_jp_done_valid)
  else $error("dsd_input_buf: done reported for a flushed job");

  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      inbuf_idle |-> !inbuf_qr_valid && !inbuf_rot_valid)
  else $error("dsd_input_buf: idle while holding a record");

  // Channel FIFO: no beat lost at its input, only the running job's beats go
  // in, and nothing is left in it between jobs, after a flush or when idle
  assert_chan_fifo_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) chan_fifo_write |-> chan_fifo_ready)
  else $error("dsd_input_buf: channel beat written to a full FIFO");

  assert_chan_fifo_write_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_fifo_write |-> active && !reject && !jp_flush)
  else $error("dsd_input_buf: channel FIFO written outside a job");

  assert_chan_fifo_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_fifo_pop |-> chan_fifo_head_valid && !chan_fifo_discard)
  else $error("dsd_input_buf: group builder read a beat that is not there");

  assert_chan_fifo_empty_at_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      jp_inbuf_valid && inbuf_jp_ready |-> chan_fifo_empty)
  else $error("dsd_input_buf: channel FIFO not empty when a job starts");

  assert_chan_fifo_empty_after_job :
  assert property (@(posedge clk) disable iff (!rst_n) finish |=> chan_fifo_empty)
  else $error("dsd_input_buf: channel FIFO not empty after a job");

  assert_chan_fifo_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |=> chan_fifo_empty)
  else $error("dsd_input_buf: flush left words in the channel FIFO");

  assert_idle_chan_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) inbuf_idle |-> chan_fifo_empty)
  else $error("dsd_input_buf: idle with words in the channel FIFO");

  // Channel lead, counted independently: beats placed in the packet and REs
  // written for the job. The beat the stream offers would be the job's beat
  // number placed + held + 1. Past the lead READY is low, and within it READY
  // is high whenever the holding register has room or places its beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_placed_q <= '0;
      samples_q     <= '0;
    end else if (!active || jp_flush) begin
      chan_placed_q <= '0;
      samples_q     <= '0;
    end else begin
      chan_placed_q <= chan_placed_q + COUNT_W'(chan_place_beat);
      samples_q     <= samples_q + COUNT_W'(rx_push);
    end
  end

  assign chan_taken_next = chan_placed_q + COUNT_W'(chan_hold_valid) + 1'b1;
  assign chan_lead_limit = lead_limit(samples_q, nr8);
  assign chan_lead_applies = active && !reject && !jp_flush && chan_in_body && !rx_ended &&
                             !chan_final_leaving;

  assert_chan_lead_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_lead_applies && s_axis_chan_tready |-> chan_taken_next <= chan_lead_limit)
  else
    $error(
        "dsd_input_buf: channel beat %0d offered READY with %0d REs, lead ends at %0d",
        chan_taken_next,
        samples_q,
        chan_lead_limit
    );

  assert_chan_lead_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_lead_applies && run && (!chan_hold_valid || chan_place_beat) &&
      chan_taken_next <= chan_lead_limit |-> s_axis_chan_tready)
  else
    $error(
        "dsd_input_buf: channel READY low for beat %0d with %0d REs, lead ends at %0d",
        chan_taken_next,
        samples_q,
        chan_lead_limit
    );

  // Record counts of every finished job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_q <= '0;
      res_q    <= '0;
    end else if (jp_flush || finish || !active) begin
      groups_q <= '0;
      res_q    <= '0;
    end else begin
      groups_q <= groups_q + COUNT_W'(group_push);
      res_q    <= res_q + COUNT_W'(rx_push);
    end
  end

  assert_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish |-> groups_q == (reject ? '0 : groups_expected))
  else
    $error("dsd_input_buf: job finished with %0d groups, expected %0d", groups_q, groups_expected);

  assert_rx_per_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish |-> res_q == COUNT_W'(groups_q * GROUP_RES))
  else $error("dsd_input_buf: job finished with %0d REs for %0d groups", res_q, groups_q);

  assert_last_on_final_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_push |-> group_push_last == (groups_q + 1'b1 == groups_expected))
  else $error("dsd_input_buf: last flag not on the final group");

  assert_no_record_when_rejected :
  assert property (@(posedge clk) disable iff (!rst_n) reject && active |-> !group_push && !rx_push)
  else $error("dsd_input_buf: record of a rejected job");

endmodule

bind dsd_input_buf dsd_input_buf_checker u_input_buf_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .jp_flush            (jp_flush),
    .s_axis_chan_tvalid  (s_axis_chan_tvalid),
    .s_axis_chan_tready  (s_axis_chan_tready),
    .s_axis_chan_tdata   (s_axis_chan_tdata),
    .s_axis_chan_tlast   (s_axis_chan_tlast),
    .s_axis_chan_tuser   (s_axis_chan_tuser),
    .s_axis_rx_tvalid    (s_axis_rx_tvalid),
    .s_axis_rx_tready    (s_axis_rx_tready),
    .s_axis_rx_tdata     (s_axis_rx_tdata),
    .s_axis_rx_tlast     (s_axis_rx_tlast),
    .s_axis_rx_tuser     (s_axis_rx_tuser),
    .jp_inbuf_valid      (jp_inbuf_valid),
    .inbuf_jp_ready      (inbuf_jp_ready),
    .inbuf_jp_done_valid (inbuf_jp_done_valid),
    .inbuf_qr_valid      (inbuf_qr_valid),
    .qr_inbuf_ready      (qr_inbuf_ready),
    .inbuf_qr_group      (inbuf_qr_group),
    .inbuf_rot_valid     (inbuf_rot_valid),
    .rot_inbuf_ready     (rot_inbuf_ready),
    .inbuf_rot_rx        (inbuf_rot_rx),
    .inbuf_idle          (inbuf_idle),
    .active              (active_q),
    .finish              (finish),
    .reject              (reject_q),
    .last_symbol         (last_symbol_q),
    .last_prb            (last_prb_q),
    .group_push          (u_group.push_any),
    .group_push_last     (u_group.group_next.last),
    .rx_push             (rx_fifo_valid && fifo_rx_ready),
    .inbuf_rx_nr8        (rx_fifo_data.nr8),
    .chan_draining       (u_chan.state == dsd_pkg::INTAKE_DROP),
    .rx_draining         (u_rx.state == dsd_pkg::INTAKE_DROP),
    .run                 (run_q),
    .chan_fifo_write     (chan_fifo_valid),
    .chan_fifo_ready     (fifo_chan_ready),
    .chan_fifo_empty     (chan_fifo_empty),
    .chan_fifo_head_valid(fifo_group_valid),
    .chan_fifo_pop       (group_fifo_ready),
    .chan_fifo_discard   (group_fifo_discard),
    .chan_in_body        (u_chan.state == dsd_pkg::INTAKE_BODY),
    .chan_hold_valid     (u_chan.hold_valid),
    .chan_place_beat     (u_chan.write_beat),
    .chan_final_leaving  (u_chan.hold_pop && (u_chan.head_last || u_chan.final_beat)),
    .rx_ended            (rx_ended),
    .jp_inbuf_discard    (jp_inbuf_discard),
    .jp_inbuf_drop       (jp_inbuf_drop),
    .seq                 (seq_q),
    .chan_idle           (u_chan.state == dsd_pkg::INTAKE_IDLE),
    .chan_hold_start     (u_chan.u_seq.head_start),
    .chan_hold_seq       (u_chan.hold_data[u_chan.SEQ_LSB+:SEQ_W]),
    .chan_newer          (chan_newer),
    .chan_stale          (chan_stale),
    .chan_hold_pop       (u_chan.hold_pop),
    .rx_idle             (u_rx.state == dsd_pkg::INTAKE_IDLE),
    .rx_hold_valid       (u_rx.u_seq.hold_valid_q),
    .rx_hold_start       (u_rx.u_seq.head_start),
    .rx_hold_seq         (u_rx.hold_data[AXIS_W+:SEQ_W]),
    .rx_newer            (rx_newer),
    .rx_stale            (rx_stale),
    .rx_hold_pop         (u_rx.u_seq.hold_pop),
    .abandon_timeout     (abandon_timeout_q),
    .abandon_framing     (abandon_framing_q),
    .chan_judging        (u_chan.u_seq.judging),
    .rx_judging          (u_rx.u_seq.judging),
    .chan_done_judging   (u_chan.state == dsd_pkg::INTAKE_DONE && u_chan.u_seq.judge_done_q),
    .rx_done_judging     (u_rx.state == dsd_pkg::INTAKE_DONE && u_rx.u_seq.judge_done_q),
    .chan_owing          (u_chan.u_seq.accepting),
    .rx_owing            (u_rx.u_seq.accepting),
    .accept              (accept),
    .flush_start         (jp_flush && !flush_q),
    .timeout_count       (timeout_count_q),
    .timeout_restart     (timeout_restart),
    .timeout_covered     (timeout_covered),
    .timeout_expire      (timeout_expire),
    .chan_ready_owed     (chan_ready_owed),
    .rx_ready_owed       (rx_ready_owed),
    .apri_ready_owed     (apri_ready_owed),
    .chan_write          (u_chan.write_beat),
    .rx_write            (u_rx.push_data),
    .chan_own_start      (chan_drain_own_start),
    .rx_own_start        (rx_drain_own_start),
    .chan_drop           (chan_drain_drop),
    .rx_drop             (rx_drain_drop),
    .chan_close          (u_chan_drain.close),
    .rx_close            (u_rx_drain.close),
    .chan_add            (u_chan_drain.close_q),
    .rx_add              (u_rx_drain.close_q),
    .chan_allowance      (u_chan_drain.allowance_q),
    .rx_allowance        (u_rx_drain.allowance_q),
    .nr8                 (nr8_q),
    .nr_mismatch         (nr_mismatch),
    .framed              (framed_q),
    .rx_take             (u_rx.take_beat),
    .rx_second           (u_rx.second_q)
);
