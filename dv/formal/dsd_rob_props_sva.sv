// Release order, result ownership and drain bounds of dsd_rob, as concurrent
// assertions
module dsd_rob_props_sva
  import dsd_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      jp_flush,
    input logic      upstream_idle,
    input logic      rot_rob_alloc_valid,
    input logic      rob_rot_alloc_ready,
    input rob_meta_t rot_rob_alloc_meta,
    input tag_t      rob_rot_alloc_tag,
    input logic      llr_rob_valid,
    input logic      rob_llr_ready,
    input llr_out_t  llr_rob_result,
    input logic      rob_pack_valid,
    input logic      pack_rob_ready,
    input release_t  rob_pack_release,
    input logic      rob_idle
);

  localparam int RELEASE_BOUND = 3;
  localparam int FLUSH_BOUND = ROB_DEPTH + 3;
  localparam int PTR_W = TAG_W + 1;
  localparam int COUNT_W = PTR_W + 1;
  localparam int WAIT_W = $clog2(FLUSH_BOUND + 2) + 1;
  localparam logic [COUNT_W-1:0] DEPTH_COUNT = COUNT_W'(ROB_DEPTH);

  typedef logic [MAX_LAYERS-1:0][BITS_MAX-1:0][LLR_W-1:0] lanes_t;

  logic                    alloc;
  logic                    result_take;
  logic                    entry_pop;
  logic                    close_pop;
  logic      [  PTR_W-1:0] alloc_count_q;
  logic      [COUNT_W-1:0] in_flight_q;
  logic                    close_sent_q;
  logic      [ WAIT_W-1:0] flush_wait_q;

  logic                    watching_q;
  tag_t                    watch_tag_q;
  rob_meta_t               watch_meta_q;
  logic      [COUNT_W-1:0] ahead_q;
  logic                    seen_q;
  logic                    watch_erase_q;
  lanes_t                  watch_lanes_q;
  logic                    flush_hit_q;
  logic      [ WAIT_W-1:0] release_wait_q;
  logic                    watch_start;
  logic                    watch_pop;
  logic                    watch_result;
  logic                    lanes_match;

  assign alloc       = rot_rob_alloc_valid & rob_rot_alloc_ready;
  assign result_take = llr_rob_valid & rob_llr_ready;
  assign entry_pop   = rob_pack_valid & pack_rob_ready & ~rob_pack_release.close;
  assign close_pop   = rob_pack_valid & pack_rob_ready & rob_pack_release.close;

  // Allocation and release counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_count_q <= '0;
      in_flight_q   <= '0;
      close_sent_q  <= 1'b0;
      flush_wait_q  <= '0;
    end else begin
      alloc_count_q <= alloc_count_q + PTR_W'(alloc);
      in_flight_q   <= in_flight_q + COUNT_W'(alloc) - COUNT_W'(entry_pop);
      if (!jp_flush) begin
        close_sent_q <= 1'b0;
      end else if (close_pop) begin
        close_sent_q <= 1'b1;
      end
      if (jp_flush && upstream_idle && pack_rob_ready && !close_sent_q && !close_pop) begin
        if (flush_wait_q < WAIT_W'(FLUSH_BOUND)) begin
          flush_wait_q <= flush_wait_q + 1'b1;
        end
      end else begin
        flush_wait_q <= '0;
      end
    end
  end

  // Watched entry
  // Every allocation is watched in turn, the next one once the last has left.
  // The first result with its exact tag after the allocation is the one the
  // buffer must keep.
  assign watch_start = !watching_q && alloc;
  assign watch_pop = watching_q && entry_pop && (ahead_q == '0);
  assign watch_result = watching_q && !seen_q && result_take && !jp_flush &&
                        (llr_rob_result.tag == watch_tag_q);

  always_comb begin
    lanes_match = 1'b1;
    for (int level = 0; level < MAX_LAYERS; level++) begin
      if (3'(level) < watch_meta_q.nt &&
          rob_pack_release.llr[watch_meta_q.perm[level]] != watch_lanes_q[level]) begin
        lanes_match = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_q     <= 1'b0;
      watch_tag_q    <= '0;
      watch_meta_q   <= '0;
      ahead_q        <= '0;
      seen_q         <= 1'b0;
      watch_erase_q  <= 1'b0;
      watch_lanes_q  <= '0;
      flush_hit_q    <= 1'b0;
      release_wait_q <= '0;
    end else if (watch_start) begin
      watching_q     <= 1'b1;
      watch_tag_q    <= rob_rot_alloc_tag;
      watch_meta_q   <= rot_rob_alloc_meta;
      ahead_q        <= in_flight_q - COUNT_W'(entry_pop);
      seen_q         <= 1'b0;
      flush_hit_q    <= 1'b0;
      release_wait_q <= '0;
    end else if (watching_q) begin
      if (watch_pop) begin
        watching_q <= 1'b0;
      end else if (entry_pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (watch_result) begin
        seen_q        <= 1'b1;
        watch_erase_q <= llr_rob_result.erase;
        watch_lanes_q <= llr_rob_result.llr;
      end
      if (jp_flush) begin
        flush_hit_q <= 1'b1;
      end
      if (seen_q && !flush_hit_q && !jp_flush && ahead_q == '0 && pack_rob_ready) begin
        if (release_wait_q < WAIT_W'(RELEASE_BOUND)) begin
          release_wait_q <= release_wait_q + 1'b1;
        end
      end else begin
        release_wait_q <= '0;
      end
    end
  end

  // Tags in order
  assert_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rot_alloc_tag == tag_t'(alloc_count_q))
  else $error("dsd_rob: allocation tag out of order");

  assert_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= DEPTH_COUNT)
  else $error("dsd_rob: more than %0d tags in flight", ROB_DEPTH);

  assert_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> in_flight_q < DEPTH_COUNT)
  else $error("dsd_rob: allocation with every tag in flight");

  assert_no_alloc_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |-> !rob_rot_alloc_ready)
  else $error("dsd_rob: allocation ready during a flush");

  // Release once and in order
  assert_release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) entry_pop |-> in_flight_q != '0)
  else $error("dsd_rob: release with no tag in flight");

  assert_watch_held :
  assert property (@(posedge clk) disable iff (!rst_n) watching_q |-> ahead_q < in_flight_q)
  else $error("dsd_rob: watched entry lost");

  assert_watch_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_pop |-> rob_pack_release.slot == watch_meta_q.slot
      && rob_pack_release.last == watch_meta_q.last && rob_pack_release.nt == watch_meta_q.nt
      && rob_pack_release.ns == watch_meta_q.ns
      && rob_pack_release.layer_mod == watch_meta_q.layer_mod)
  else $error("dsd_rob: release out of allocation order");

  assert_watch_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_pop && !flush_hit_q |-> seen_q && rob_pack_release.erase == watch_erase_q)
  else $error("dsd_rob: release before its result or with another erase flag");

  // Result ownership
  assert_watch_own_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_pop && !rob_pack_release.erase |-> seen_q && !watch_erase_q && lanes_match)
  else $error("dsd_rob: release carries LLRs that are not its own result");

  assert_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_pack_valid && rob_pack_release.erase |-> rob_pack_release.llr == '0)
  else $error("dsd_rob: erased release with nonzero LLRs");

  // Close record
  assert_close_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_pop |-> jp_flush && in_flight_q == '0 && !close_sent_q)
  else $error("dsd_rob: close record before the entries or twice");

  assert_quiet_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) close_sent_q |-> !rob_pack_valid)
  else $error("dsd_rob: record after the close record");

  assert_idle_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush && rob_idle |-> close_sent_q)
  else $error("dsd_rob: idle in a flush before the close record");

  // Drain bounds
  assert_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      watching_q |-> release_wait_q < WAIT_W'(RELEASE_BOUND))
  else $error("dsd_rob: head entry with its result held %0d cycles", RELEASE_BOUND);

  assert_flush_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wait_q < WAIT_W'(FLUSH_BOUND))
  else $error("dsd_rob: no close record %0d cycles into a flush", FLUSH_BOUND);

endmodule

bind dsd_rob dsd_rob_props_sva u_dsd_rob_props_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .jp_flush           (jp_flush),
    .upstream_idle      (upstream_idle),
    .rot_rob_alloc_valid(rot_rob_alloc_valid),
    .rob_rot_alloc_ready(rob_rot_alloc_ready),
    .rot_rob_alloc_meta (rot_rob_alloc_meta),
    .rob_rot_alloc_tag  (rob_rot_alloc_tag),
    .llr_rob_valid      (llr_rob_valid),
    .rob_llr_ready      (rob_llr_ready),
    .llr_rob_result     (llr_rob_result),
    .rob_pack_valid     (rob_pack_valid),
    .pack_rob_ready     (pack_rob_ready),
    .rob_pack_release   (rob_pack_release),
    .rob_idle           (rob_idle)
);
