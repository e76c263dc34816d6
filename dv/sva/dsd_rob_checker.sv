// Assertions for dsd_rob
//
// The checker keeps its own count of allocated and released tags, the
// metadata of every tag in flight and whether its result has been taken, and
// compares each release record with them.
`include "dsd_cover.svh"

module dsd_rob_checker
  import dsd_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      jp_flush,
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
    input logic      rob_idle,
    input logic      flushing
);

  localparam int TAGS = 2 * ROB_DEPTH;
  localparam int PTR_W = TAG_W + 1;
  localparam logic [PTR_W:0] DEPTH_COUNT = (PTR_W + 1)'(ROB_DEPTH);

  logic                  alloc;
  logic                  result_take;
  logic                  release_pop;
  logic                  close_pop;
  logic      [PTR_W-1:0] alloc_tag_q;
  logic      [PTR_W-1:0] release_tag_q;
  logic      [  PTR_W:0] occupancy_q;
  logic      [PTR_W-1:0] result_offset;
  logic                  result_live;
  logic                  close_sent_q;
  rob_meta_t             meta_q        [TAGS];
  logic      [ TAGS-1:0] result_q;
  rob_meta_t             head_meta;

  assign alloc         = rot_rob_alloc_valid & rob_rot_alloc_ready;
  assign result_take   = llr_rob_valid & rob_llr_ready;
  assign release_pop   = rob_pack_valid & pack_rob_ready & ~rob_pack_release.close;
  assign close_pop     = rob_pack_valid & pack_rob_ready & rob_pack_release.close;
  assign result_offset = PTR_W'(llr_rob_result.tag) - release_tag_q;
  assign result_live   = result_take & ~flushing & (PTR_W + 1)'(result_offset) < occupancy_q;
  assign head_meta     = meta_q[release_tag_q];

  // Shadow state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_tag_q   <= '0;
      release_tag_q <= '0;
      occupancy_q   <= '0;
      close_sent_q  <= 1'b0;
      result_q      <= '0;
    end else begin
      if (alloc) begin
        alloc_tag_q <= alloc_tag_q + 1'b1;
        result_q[alloc_tag_q] <= 1'b0;
      end
      if (release_pop) begin
        release_tag_q <= release_tag_q + 1'b1;
      end
      occupancy_q <= occupancy_q + (PTR_W + 1)'(alloc) - (PTR_W + 1)'(release_pop);
      if (result_live) begin
        result_q[PTR_W'(llr_rob_result.tag)] <= 1'b1;
      end
      if (!jp_flush) begin
        close_sent_q <= 1'b0;
      end else if (close_pop) begin
        close_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      meta_q[alloc_tag_q] <= rot_rob_alloc_meta;
    end
  end

  // The reset checks start at the second edge, because flops behind a reset
  // synchronizer that starts low in a random initial state see no falling edge
  // and only take the reset at the first clock
  logic clock_seen;
  initial clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  // Ready in reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk) clock_seen && !rst_n |-> !rob_rot_alloc_ready && !rob_llr_ready)
  else $error("dsd_rob: ready high in reset");

  // Tags in order and occupancy
  assert_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rot_alloc_tag == tag_t'(alloc_tag_q))
  else $error("dsd_rob: allocation tag out of order");

  assert_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q <= DEPTH_COUNT)
  else $error("dsd_rob: more than %0d entries in flight", ROB_DEPTH);

  assert_no_alloc_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> occupancy_q < DEPTH_COUNT)
  else $error("dsd_rob: allocation with 128 entries in flight");

  assert_no_alloc_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush |-> !rob_rot_alloc_ready)
  else $error("dsd_rob: allocation ready during a flush");

  // Release exactly once, in order, after the result
  assert_release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) release_pop |-> occupancy_q != '0)
  else $error("dsd_rob: release of a tag that is not allocated");

  assert_release_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_pop |-> rob_pack_release.slot == head_meta.slot
      && rob_pack_release.last == head_meta.last && rob_pack_release.nt == head_meta.nt
      && rob_pack_release.ns == head_meta.ns && rob_pack_release.layer_mod == head_meta.layer_mod)
  else $error("dsd_rob: release record does not carry the metadata of the next tag");

  assert_release_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_pop && !flushing |-> result_q[release_tag_q])
  else $error("dsd_rob: release before the result outside a flush");

  assert_erased_bytes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_pack_valid && rob_pack_release.erase |-> rob_pack_release.llr == '0)
  else $error("dsd_rob: erased release with nonzero LLRs");

  // Close record
  assert_close_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_pop |-> jp_flush && occupancy_q == '0 && !close_sent_q)
  else $error("dsd_rob: close record out of place");

  assert_nothing_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) close_sent_q |-> !rob_pack_valid)
  else $error("dsd_rob: record after the close record");

  assert_idle_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) jp_flush && rob_idle |-> close_sent_q)
  else $error("dsd_rob: idle in a flush before the close record");

  assert_idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flushing && rob_idle |-> occupancy_q == '0 && !rob_pack_valid)
  else $error("dsd_rob: idle while holding entries");

  // Handshake stability
  assert_release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_pack_valid && !pack_rob_ready |=> rob_pack_valid && $stable(
      rob_pack_release
  ))
  else $error("dsd_rob: release record changed before it was taken");

  // Cover points
  logic flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= jp_flush;
  end

  `DSD_COVER(abort_rob_full, jp_flush && !flush_q && occupancy_q == DEPTH_COUNT)
  `DSD_COVER(erase_abort, release_pop && jp_flush && rob_pack_release.erase)

endmodule

bind dsd_rob dsd_rob_checker u_dsd_rob_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .jp_flush           (jp_flush),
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
    .rob_idle           (rob_idle),
    .flushing           (flushing)
);
