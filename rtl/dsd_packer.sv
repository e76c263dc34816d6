// Output packer
//
// Each released RE is first compacted to its 2 to 32 LLRs, layer after layer,
// and held in an input stage. Only layers below the record's ns are sent, so an
// interference job leaves out its interferers. Up to 16 of its bytes per cycle are appended to a
// 32-byte queue, and a 16-byte beat leaves the queue whenever it is full
// enough. At the end of a packet (the last RE of a job or a close record) the
// queue stops taking bytes until its tail has left with tlast, so the counts
// sent to the job processor belong to that packet alone.
module dsd_packer
  import dsd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       rob_pack_valid,
    output logic                       pack_rob_ready,
    // Only ns counts layers here, nt takes no part
    /* verilator lint_off UNUSEDSIGNAL */
    input  release_t                   rob_pack_release,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       m_axis_llr_tvalid,
    input  logic                       m_axis_llr_tready,
    output logic      [    AXIS_W-1:0] m_axis_llr_tdata,
    output logic      [AXIS_BYTES-1:0] m_axis_llr_tkeep,
    output logic                       m_axis_llr_tlast,
    output logic      [ AXIS_LLRS-1:0] m_axis_llr_tuser,
    output logic                       pack_jp_done_valid,
    output out_done_t                  pack_jp_done,
    output logic                       pack_idle
);

  localparam int RE_BYTES = LLRS_MAX;
  localparam int QUEUE_BYTES = 2 * AXIS_BYTES;
  localparam int RE_W = RE_BYTES * LLR_W;
  localparam int QUEUE_W = QUEUE_BYTES * LLR_W;
  localparam int COUNT_W = $clog2(QUEUE_BYTES + 1);
  localparam logic [COUNT_W-1:0] BEAT_COUNT = COUNT_W'(AXIS_BYTES);
  localparam logic [COUNT_W-1:0] QUEUE_COUNT = COUNT_W'(QUEUE_BYTES);
  localparam int OUT_DEPTH = 2;
  localparam int PAIR_W = 2 * LLR_W;
  localparam int RE_PAIRS = RE_BYTES / 2;
  localparam int PAIR_INDEX_W = $clog2(RE_PAIRS + 1);

  typedef struct packed {
    out_done_t done;
    logic last;
    logic [AXIS_BYTES-1:0] keep;
    logic [AXIS_LLRS-1:0] user;
    logic [AXIS_W-1:0] data;
  } beat_t;

  logic ready_q;

  // Compaction of the incoming RE
  logic [MAX_LAYERS-1:0][2:0] layer_pairs;
  logic [PAIR_INDEX_W-1:0] layer_start[MAX_LAYERS+1];
  logic [RE_W-1:0] compact_bytes;
  logic [COUNT_W-1:0] compact_count;

  // Input stage
  logic s1_valid;
  logic [RE_W-1:0] s1_bytes;
  logic [COUNT_W-1:0] s1_count;
  logic s1_erase;
  logic s1_last;
  logic s1_close;
  logic [SLOT_W-1:0] s1_slot;
  logic s1_second;
  logic s1_load;

  // Byte queue and packet state
  logic [QUEUE_W-1:0] queue_bytes_q;
  logic [QUEUE_W-1:0] queue_bytes_next;
  logic [QUEUE_BYTES-1:0] queue_user_q;
  logic [QUEUE_BYTES-1:0] queue_user_next;
  logic [COUNT_W-1:0] queue_count_q;
  logic end_pending_q;
  logic aborted_q;
  logic opened_q;
  logic [31:0] re_count_q;
  logic [31:0] erased_count_q;
  logic [SLOT_W-1:0] slot_q;

  logic [AXIS_W-1:0] chunk_bytes;
  logic [COUNT_W-1:0] remaining;
  logic [COUNT_W-1:0] chunk_len;
  logic chunk_final;
  logic [AXIS_BYTES-1:0] chunk_user;
  logic out_free;
  logic pop_full;
  logic pop_tail;
  logic pop_empty;
  logic end_silent;
  logic beat_valid;
  logic beat_last;
  logic [COUNT_W-1:0] pop_count;
  logic [COUNT_W-1:0] base;
  logic push;
  logic close_take;
  logic packet_end;
  beat_t beat;
  beat_t out_beat;
  logic out_valid;
  logic fifo_in_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Compaction
  // Layers carry even LLR counts, so pairs are placed by comparing each layer's
  // start with the pair index instead of shifting whole lanes, which keeps the
  // port-to-stage path short. Bytes above the count stay zero for the queue.
  assign layer_start[0] = '0;

  for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_layer
    localparam logic [2:0] LAYER_INDEX = 3'(layer);
    assign layer_pairs[layer] = (LAYER_INDEX < rob_pack_release.ns) ?
                                3'(rob_pack_release.layer_mod[layer]) + 3'd1 : '0;
    assign layer_start[layer+1] = layer_start[layer] + PAIR_INDEX_W'(layer_pairs[layer]);
  end

  always_comb begin
    compact_bytes = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      for (int index = 0; index < BITS_MAX / 2; index++) begin
        for (int pair = index; pair < RE_PAIRS; pair++) begin
          if (layer_start[layer] == PAIR_INDEX_W'(pair - index) &&
              3'(index) < layer_pairs[layer] && !rob_pack_release.erase) begin
            compact_bytes[pair*PAIR_W+:PAIR_W] = compact_bytes[pair*PAIR_W+:PAIR_W] |
                                                 rob_pack_release.llr[layer][2*index+:2];
          end
        end
      end
    end
  end

  assign compact_count = {layer_start[MAX_LAYERS], 1'b0};

  // Input stage
  assign pack_rob_ready = ready_q & (~s1_valid | (push & chunk_final) | close_take);
  assign s1_load = rob_pack_valid & pack_rob_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_second <= 1'b0;
    end else begin
      if (s1_load) begin
        s1_valid  <= 1'b1;
        s1_second <= 1'b0;
      end else if ((push && chunk_final) || close_take) begin
        s1_valid <= 1'b0;
      end else if (push) begin
        s1_second <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1_bytes <= compact_bytes;
      s1_count <= compact_count;
      s1_erase <= rob_pack_release.erase;
      s1_last  <= rob_pack_release.last;
      s1_close <= rob_pack_release.close;
      s1_slot  <= rob_pack_release.slot;
    end
  end

  // Next chunk of the held RE
  assign chunk_bytes = s1_second ? s1_bytes[RE_W-1:AXIS_W] : s1_bytes[AXIS_W-1:0];
  assign remaining   = s1_second ? s1_count - BEAT_COUNT : s1_count;
  assign chunk_len   = chunk_final ? remaining : BEAT_COUNT;

  // End and room of both chunks, picked by s1_second only at the end, because
  // s1_second also selects the chunk's bytes and arrives late on its own load
  logic [COUNT_W-1:0] second_count;
  logic final_first;
  logic final_second;
  logic fits_first;
  logic fits_second;
  logic chunk_fits;

  assign second_count = s1_count - BEAT_COUNT;
  assign final_first  = (s1_count <= BEAT_COUNT);
  assign final_second = (second_count <= BEAT_COUNT);
  assign fits_first   = (queue_count_q + (final_first ? s1_count : BEAT_COUNT)) <= QUEUE_COUNT;
  assign fits_second  = (queue_count_q + (final_second ? second_count : BEAT_COUNT)) <= QUEUE_COUNT;
  assign chunk_final  = s1_second ? final_second : final_first;
  assign chunk_fits   = s1_second ? fits_second : fits_first;

  always_comb begin
    for (int index = 0; index < AXIS_BYTES; index++) begin
      chunk_user[index] = s1_erase & (COUNT_W'($unsigned(index)) < chunk_len);
    end
  end

  // Beat from the queue head
  // A full beat counts as sent once it has formed, so on a close record only
  // the bytes short of a full beat are held and leave with tlast. With none
  // held, an empty beat closes a packet whose beats have left, and a packet
  // with no beat at all ends silently.
  assign out_free = ready_q & fifo_in_ready;
  assign pop_full = out_free & (queue_count_q >= BEAT_COUNT);
  assign pop_tail = out_free & end_pending_q & (queue_count_q < BEAT_COUNT) & (queue_count_q != '0);
  assign pop_empty = out_free & end_pending_q & (queue_count_q == '0) & opened_q;
  assign end_silent = end_pending_q & (queue_count_q == '0) & ~opened_q;
  assign beat_valid = pop_full | pop_tail | pop_empty;
  assign beat_last = pop_tail | pop_empty |
                     (pop_full & end_pending_q & ~aborted_q & (queue_count_q == BEAT_COUNT));
  assign packet_end = beat_last | end_silent;
  assign pop_count = pop_full ? BEAT_COUNT : (pop_tail ? queue_count_q : '0);
  assign base = queue_count_q - pop_count;
  // A push never meets a tail pop, and a full beat leaving always makes room
  // for a chunk, so the room test reads the count before the pop. This keeps
  // the subtraction for base off the path to pack_rob_ready.
  assign push = s1_valid & ~s1_close & ~end_pending_q & (pop_full | chunk_fits);
  assign close_take = s1_valid & s1_close & ~end_pending_q;

  always_comb begin
    beat.data = queue_bytes_q[AXIS_W-1:0];
    beat.user = queue_user_q[AXIS_BYTES-1:0];
    beat.last = beat_last;
    if (pop_full) begin
      beat.keep = '1;
    end else begin
      for (int index = 0; index < AXIS_BYTES; index++) begin
        beat.keep[index] = (COUNT_W'($unsigned(index)) < queue_count_q);
      end
    end
    beat.done.slot = slot_q;
    beat.done.output_res = re_count_q;
    beat.done.erased_res = erased_count_q;
    beat.done.aborted = aborted_q;
  end

  // Queue update
  always_comb begin
    if (pop_full) begin
      queue_bytes_next = queue_bytes_q >> AXIS_W;
      queue_user_next  = queue_user_q >> AXIS_BYTES;
    end else if (pop_tail) begin
      queue_bytes_next = '0;
      queue_user_next  = '0;
    end else begin
      queue_bytes_next = queue_bytes_q;
      queue_user_next  = queue_user_q;
    end
    if (push) begin
      queue_bytes_next = queue_bytes_next | (QUEUE_W'(chunk_bytes) << {base, 3'b000});
      queue_user_next  = queue_user_next | (QUEUE_BYTES'(chunk_user) << base);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_bytes_q <= '0;
      queue_user_q  <= '0;
      queue_count_q <= '0;
    end else if (beat_valid || push) begin
      queue_bytes_q <= queue_bytes_next;
      queue_user_q  <= queue_user_next;
      queue_count_q <= base + (push ? chunk_len : '0);
    end
  end

  // Packet state and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_pending_q  <= 1'b0;
      aborted_q      <= 1'b0;
      opened_q       <= 1'b0;
      re_count_q     <= '0;
      erased_count_q <= '0;
      slot_q         <= '0;
    end else begin
      if (packet_end) begin
        end_pending_q  <= 1'b0;
        aborted_q      <= 1'b0;
        opened_q       <= 1'b0;
        re_count_q     <= '0;
        erased_count_q <= '0;
      end else begin
        if ((push && chunk_final && s1_last) || close_take) begin
          end_pending_q <= 1'b1;
        end
        if (close_take) begin
          aborted_q <= 1'b1;
        end
        if (beat_valid) begin
          opened_q <= 1'b1;
        end
        if (push && !s1_second) begin
          re_count_q     <= re_count_q + 1'b1;
          erased_count_q <= erased_count_q + 32'(s1_erase);
          slot_q         <= s1_slot;
        end
      end
    end
  end

  // Output
  dsd_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (beat_valid),
      .in_ready (fifo_in_ready),
      .in_data  (beat),
      .out_valid(out_valid),
      .out_ready(m_axis_llr_tready),
      .out_data (out_beat),
      .level    (out_level)
  );

  assign m_axis_llr_tvalid = out_valid;
  assign m_axis_llr_tdata  = out_beat.data;
  assign m_axis_llr_tkeep  = out_beat.keep;
  assign m_axis_llr_tlast  = out_beat.last;
  assign m_axis_llr_tuser  = out_beat.user;

  // Done report, one cycle after the last beat is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_jp_done_valid <= 1'b0;
    end else begin
      pack_jp_done_valid <= out_valid & m_axis_llr_tready & out_beat.last;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && m_axis_llr_tready && out_beat.last) begin
      pack_jp_done <= out_beat.done;
    end
  end

  assign pack_idle = ~s1_valid & (queue_count_q == '0) & ~end_pending_q & (out_level == '0) &
                     ~pack_jp_done_valid;

endmodule
