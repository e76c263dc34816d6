// LLR byte order, packet end and drain bound of dsd_packer, as concurrent
// assertions
module dsd_packer_props_sva
  import dsd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      rob_pack_valid,
    input logic                      pack_rob_ready,
    // The slot field is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input release_t                  rob_pack_release,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      m_axis_llr_tvalid,
    input logic                      m_axis_llr_tready,
    input logic     [    AXIS_W-1:0] m_axis_llr_tdata,
    input logic     [AXIS_BYTES-1:0] m_axis_llr_tkeep,
    input logic                      m_axis_llr_tlast,
    input logic     [ AXIS_LLRS-1:0] m_axis_llr_tuser,
    input logic                      pack_idle
);

  localparam int END_BOUND = 6;
  localparam int COUNT_W = 8;
  localparam int WAIT_W = $clog2(END_BOUND + 2) + 1;

  typedef logic [LLRS_MAX-1:0][LLR_W-1:0] re_bytes_t;

  logic                    load;
  logic                    beat_take;
  logic      [COUNT_W-1:0] load_bytes;
  logic      [COUNT_W-1:0] compact_count;
  re_bytes_t               compact;
  logic      [COUNT_W-1:0] beat_bytes;
  logic      [COUNT_W-1:0] held_q;

  // Watched RE
  // Every incoming RE is watched in turn once the last has left. All of its
  // bytes are compared, the first one at the place the byte count gives.
  logic                    watching_q;
  re_bytes_t               watch_bytes_q;
  logic      [COUNT_W-1:0] watch_count_q;
  logic      [COUNT_W-1:0] watch_sent_q;
  logic                    watch_erase_q;
  logic                    watch_last_q;
  logic      [COUNT_W-1:0] ahead_q;
  logic                    watch_start;
  logic      [COUNT_W-1:0] beat_room;
  logic      [COUNT_W-1:0] beat_share;
  logic                    bytes_match;
  logic                    user_match;
  logic                    watch_done;

  logic      [        2:0] ends_q;
  logic                    packet_open_q;
  logic                    end_taken;
  logic                    tlast_taken;
  logic      [ WAIT_W-1:0] end_wait_q;

  assign load      = rob_pack_valid & pack_rob_ready;
  assign beat_take = m_axis_llr_tvalid & m_axis_llr_tready;

  // Reference compaction
  always_comb begin
    int position;
    int width;
    compact  = '0;
    position = 0;
    width    = 0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (3'(layer) < rob_pack_release.ns) begin
        width = 2 * (int'(rob_pack_release.layer_mod[layer]) + 1);
        for (int index = 0; index < BITS_MAX; index++) begin
          if (index < width && !rob_pack_release.erase) begin
            compact[position+index] = rob_pack_release.llr[layer][index];
          end
        end
        position = position + width;
      end
    end
    compact_count = COUNT_W'(position);
  end

  assign load_bytes = rob_pack_release.close ? '0 : compact_count;

  always_comb begin
    beat_bytes = '0;
    for (int index = 0; index < AXIS_BYTES; index++) begin
      beat_bytes = beat_bytes + COUNT_W'(m_axis_llr_tkeep[index]);
    end
  end

  // Part of the watched RE in this beat
  assign beat_room = beat_bytes - ahead_q;
  assign beat_share = ((watch_count_q - watch_sent_q) < beat_room) ?
                      (watch_count_q - watch_sent_q) : beat_room;
  assign watch_done = watching_q && beat_take && (ahead_q < beat_bytes) &&
                      (watch_sent_q + beat_share == watch_count_q);

  always_comb begin
    bytes_match = 1'b1;
    user_match  = 1'b1;
    for (int index = 0; index < AXIS_BYTES; index++) begin
      if (COUNT_W'(index) >= ahead_q && COUNT_W'(index) < ahead_q + beat_share) begin
        if (m_axis_llr_tdata[index*LLR_W+:LLR_W] !=
            watch_bytes_q[COUNT_W'(index) - ahead_q + watch_sent_q]) begin
          bytes_match = 1'b0;
        end
        if (m_axis_llr_tuser[index] != watch_erase_q) begin
          user_match = 1'b0;
        end
      end
    end
  end

  assign watch_start = !watching_q && load && !rob_pack_release.close && (load_bytes != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (load ? load_bytes : '0) - (beat_take ? beat_bytes : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_q    <= 1'b0;
      watch_bytes_q <= '0;
      watch_count_q <= '0;
      watch_sent_q  <= '0;
      watch_erase_q <= 1'b0;
      watch_last_q  <= 1'b0;
      ahead_q       <= '0;
    end else if (watch_start) begin
      watching_q    <= 1'b1;
      watch_bytes_q <= compact;
      watch_count_q <= load_bytes;
      watch_sent_q  <= '0;
      watch_erase_q <= rob_pack_release.erase;
      watch_last_q  <= rob_pack_release.last;
      ahead_q       <= held_q - (beat_take ? beat_bytes : '0);
    end else if (watching_q && beat_take) begin
      if (watch_done) begin
        watching_q <= 1'b0;
      end else if (ahead_q < beat_bytes) begin
        watch_sent_q <= watch_sent_q + beat_share;
        ahead_q      <= '0;
      end else begin
        ahead_q <= ahead_q - beat_bytes;
      end
    end
  end

  // Packet end
  // A packet ends with the last RE of a job, or with a close record once it
  // holds LLRs, and each end owes exactly one tlast beat. A close record with
  // nothing since the previous end ends silently. While an end is owed and
  // tready is high, the tlast beat must leave within END_BOUND cycles.
  assign end_taken   = load && (rob_pack_release.last || (rob_pack_release.close && packet_open_q));
  assign tlast_taken = beat_take && m_axis_llr_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ends_q        <= '0;
      packet_open_q <= 1'b0;
      end_wait_q    <= '0;
    end else begin
      ends_q <= ends_q + 3'(end_taken) - 3'(tlast_taken);
      if (load) begin
        packet_open_q <= !(rob_pack_release.last || rob_pack_release.close);
      end
      if (ends_q != '0 && m_axis_llr_tready && !tlast_taken) begin
        if (end_wait_q < WAIT_W'(END_BOUND)) begin
          end_wait_q <= end_wait_q + 1'b1;
        end
      end else begin
        end_wait_q <= '0;
      end
    end
  end

  // Byte count
  assert_no_extra_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> beat_bytes <= held_q)
  else $error("dsd_packer: beat carries more LLRs than were received");

  assert_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pack_idle |-> held_q == '0)
  else $error("dsd_packer: idle with %0d LLRs not sent", held_q);

  assert_watch_held :
  assert property (@(posedge clk) disable iff (!rst_n) watching_q |-> ahead_q < held_q)
  else $error("dsd_packer: watched RE lost");

  // Byte order and erasure flags
  assert_watch_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      watching_q && beat_take && ahead_q < beat_bytes |-> bytes_match && user_match)
  else $error("dsd_packer: LLRs of an RE out of order, corrupted or with a wrong tuser");

  // Packet end on the last RE of a job
  assert_watch_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_done && watch_last_q |-> m_axis_llr_tlast && ahead_q + beat_share == beat_bytes)
  else $error("dsd_packer: last RE of a job not closed by tlast");

  // One tlast per packet end, within the bound
  assert_tlast_owed :
  assert property (@(posedge clk) disable iff (!rst_n) tlast_taken |-> ends_q != '0)
  else $error("dsd_packer: tlast beat with no packet end");

  assert_ends_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ends_q <= 3'd4)
  else $error("dsd_packer: more than four packet ends owed");

  assert_end_bound :
  assert property (@(posedge clk) disable iff (!rst_n) end_wait_q < WAIT_W'(END_BOUND))
  else $error("dsd_packer: tlast beat not sent %0d cycles after a packet end", END_BOUND);

endmodule

bind dsd_packer dsd_packer_props_sva u_dsd_packer_props_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .rob_pack_valid   (rob_pack_valid),
    .pack_rob_ready   (pack_rob_ready),
    .rob_pack_release (rob_pack_release),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tdata (m_axis_llr_tdata),
    .m_axis_llr_tkeep (m_axis_llr_tkeep),
    .m_axis_llr_tlast (m_axis_llr_tlast),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .pack_idle        (pack_idle)
);
