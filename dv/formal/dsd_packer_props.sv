// Formal harness for dsd_packer: LLR byte order, packet end and drain bound
module dsd_packer_props
  import dsd_pkg::*;
#(
    parameter int END_BOUND = 6,
    parameter bit BYTES     = 1'b1,
    parameter bit ENDS      = 1'b1,
    parameter bit HELPERS   = 1'b1
) (
    input logic           clk,
    input logic           rst_n,
    input logic           rob_pack_valid,
    input release_t       rob_pack_release,
    input logic           m_axis_llr_tready,
    input logic           watch_pick,
    input logic     [4:0] watch_offset
);

  localparam int COUNT_W = 8;
  localparam int WAIT_W = $clog2(END_BOUND + 2) + 1;

  logic                       pack_rob_ready;
  logic                       m_axis_llr_tvalid;
  logic      [    AXIS_W-1:0] m_axis_llr_tdata;
  logic      [AXIS_BYTES-1:0] m_axis_llr_tkeep;
  logic                       m_axis_llr_tlast;
  logic      [ AXIS_LLRS-1:0] m_axis_llr_tuser;
  logic                       pack_jp_done_valid;
  out_done_t                  pack_jp_done;
  logic                       pack_idle;

  logic                       first_q = 1'b1;
  logic                       started_q = 1'b0;
  logic                       load;
  logic                       beat_take;
  logic      [   COUNT_W-1:0] load_bytes;
  logic      [   COUNT_W-1:0] beat_bytes;
  logic      [   COUNT_W-1:0] held_q;
  logic      [     LLR_W-1:0] offset_byte;

  logic                       watching_q;
  logic      [     LLR_W-1:0] watch_byte_q;
  logic                       watch_erase_q;
  logic                       watch_end_q;
  logic      [   COUNT_W-1:0] ahead_q;
  logic                       watch_start;
  logic                       watch_out;
  logic      [     LLR_W-1:0] beat_byte;
  logic                       beat_user;

  logic      [           2:0] ends_q;
  logic                       packet_open_q;
  logic                       end_taken;
  logic                       tlast_taken;
  logic      [    WAIT_W-1:0] end_wait_q;

  dsd_packer u_packer (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_pack_valid    (rob_pack_valid),
      .pack_rob_ready    (pack_rob_ready),
      .rob_pack_release  (rob_pack_release),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tkeep  (m_axis_llr_tkeep),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .pack_jp_done_valid(pack_jp_done_valid),
      .pack_jp_done      (pack_jp_done),
      .pack_idle         (pack_idle)
  );

  assign load      = rob_pack_valid & pack_rob_ready;
  assign beat_take = m_axis_llr_tvalid & m_axis_llr_tready;

  // Reset once, then run
  always @(posedge clk) begin
    first_q <= 1'b0;
    if (!first_q) begin
      started_q <= 1'b1;
    end
  end

  always @(*) begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Environment
  // The reorder buffer holds a record until it is taken, sends one to four
  // layers per RE with one to nt of them desired, and sends a close record
  // with every other field zero.
  always @(*) begin
    release_t bare;
    bare = rob_pack_release;
    bare.close = 1'b0;
    if (rob_pack_valid && !rob_pack_release.close) begin
      assume (rob_pack_release.nt >= 3'd1 && rob_pack_release.nt <= 3'(MAX_LAYERS));
      assume (rob_pack_release.ns >= 3'd1 && rob_pack_release.ns <= rob_pack_release.nt);
    end
    if (rob_pack_valid && rob_pack_release.close) begin
      assume (bare == '0);
    end
  end

  always @(posedge clk) begin
    if (started_q && $past(rob_pack_valid && !pack_rob_ready)) begin
      assume (rob_pack_valid);
      assume (rob_pack_release == $past(rob_pack_release));
    end
  end

  // Reference compaction
  // Layer l below ns carries 2, 4, 6 or 8 LLRs by its modulation, and the
  // layers of an RE follow each other without gaps.
  always @(*) begin
    int position;
    int width;
    load_bytes  = '0;
    offset_byte = '0;
    position    = 0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (3'(layer) < rob_pack_release.ns) begin
        width = 2 * (int'(rob_pack_release.layer_mod[layer]) + 1);
        for (int index = 0; index < BITS_MAX; index++) begin
          if (index < width && 5'(position + index) == watch_offset) begin
            offset_byte = rob_pack_release.llr[layer][index];
          end
        end
        position = position + width;
      end
    end
    if (!rob_pack_release.close) begin
      load_bytes = COUNT_W'(position);
    end
    if (rob_pack_release.erase) begin
      offset_byte = '0;
    end
  end

  always @(*) begin
    beat_bytes = '0;
    for (int index = 0; index < AXIS_BYTES; index++) begin
      beat_bytes = beat_bytes + COUNT_W'(m_axis_llr_tkeep[index]);
    end
  end

  // Byte count
  always @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (load ? load_bytes : '0) - (beat_take ? beat_bytes : '0);
    end
  end

  // Watched byte
  // The solver picks one LLR of an incoming RE. The bytes ahead of it are
  // counted down beat by beat until the beat that must carry it.
  assign watch_start = !watching_q && watch_pick && load && !rob_pack_release.close &&
                       (COUNT_W'(watch_offset) < load_bytes);
  assign watch_out = watching_q && beat_take && (ahead_q < beat_bytes);
  assign beat_byte = m_axis_llr_tdata[ahead_q[3:0]*LLR_W+:LLR_W];
  assign beat_user = m_axis_llr_tuser[ahead_q[3:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
      ahead_q    <= '0;
    end else if (watch_start) begin
      watching_q    <= 1'b1;
      watch_byte_q  <= offset_byte;
      watch_erase_q <= rob_pack_release.erase;
      watch_end_q   <= rob_pack_release.last && (COUNT_W'(watch_offset) == load_bytes - 1'b1);
      ahead_q       <= held_q - (beat_take ? beat_bytes : '0) + COUNT_W'(watch_offset);
    end else if (watch_out) begin
      watching_q <= 1'b0;
    end else if (watching_q && beat_take) begin
      ahead_q <= ahead_q - beat_bytes;
    end
  end

  // Packet end
  // A packet ends with the last RE of a job, or with a close record once it
  // holds LLRs, and each end owes exactly one tlast beat. A close record with
  // nothing since the previous end ends silently. While an end is owed and
  // tready is high, the tlast beat must leave within END_BOUND cycles.
  assign end_taken   = load && (rob_pack_release.last || (rob_pack_release.close && packet_open_q));
  assign tlast_taken = beat_take && m_axis_llr_tlast;

  always @(posedge clk) begin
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

  // Properties
  always @(posedge clk) begin
    if (!first_q && rst_n && BYTES) begin
      // no byte sent that was not received, none left behind when idle
      assert (!beat_take || beat_bytes <= held_q);
      assert (!pack_idle || held_q == '0);
      assert (!watching_q || ahead_q < held_q);

      // every LLR sent once, in order, with its erasure flag
      if (watch_out) begin
        assert (beat_byte == watch_byte_q);
        assert (beat_user == watch_erase_q);
      end

      // the last LLR of a job closes the packet
      if (watch_out && watch_end_q) begin
        assert (m_axis_llr_tlast);
        assert (ahead_q == beat_bytes - 1'b1);
      end

    end
    if (!first_q && rst_n && ENDS) begin
      // one tlast per packet end, within the bound
      assert (!tlast_taken || ends_q != '0);
      assert (ends_q <= 3'd4);
      assert (end_wait_q < WAIT_W'(END_BOUND));
    end
  end

  // Induction helpers
  // These tie the byte count to the input stage, the queue and the output
  // FIFO, and locate the watched byte in one of them.
  if (HELPERS) begin : g_helpers
    // Same layout as the packer's own beat record
    typedef struct packed {
      out_done_t done;
      logic last;
      logic [AXIS_BYTES-1:0] keep;
      logic [AXIS_LLRS-1:0] user;
      logic [AXIS_W-1:0] data;
    } beat_t;

    beat_t               fifo_entry  [2];

    logic                read_ptr;
    logic  [        1:0] fifo_level;
    logic  [COUNT_W-1:0] fifo_bytes  [2];
    logic  [COUNT_W-1:0] s1_left;
    logic  [COUNT_W-1:0] s1_base;
    logic  [COUNT_W-1:0] queue_count;
    logic  [COUNT_W-1:0] position;
    logic  [        4:0] s1_index;
    logic                queue_busy;
    logic                queue_end;
    logic                s1_end;
    logic  [        1:0] fifo_lasts;

    assign read_ptr = u_packer.u_out_fifo.g_flops.read_ptr_q;
    assign fifo_entry[0] = read_ptr ? beat_t'(u_packer.u_out_fifo.g_flops.storage[1]) :
                           beat_t'(u_packer.u_out_fifo.g_flops.storage[0]);
    assign fifo_entry[1] = read_ptr ? beat_t'(u_packer.u_out_fifo.g_flops.storage[0]) :
                           beat_t'(u_packer.u_out_fifo.g_flops.storage[1]);
    assign fifo_level = u_packer.u_out_fifo.level_q;
    assign queue_count = COUNT_W'(u_packer.queue_count_q);
    assign s1_base = u_packer.s1_second ? COUNT_W'(AXIS_BYTES) : '0;
    assign s1_left     = (u_packer.s1_valid && !u_packer.s1_close) ?
                         COUNT_W'(u_packer.s1_count) - s1_base : '0;

    always @(*) begin
      for (int entry = 0; entry < 2; entry++) begin
        fifo_bytes[entry] = '0;
        if (2'(entry) < fifo_level) begin
          for (int index = 0; index < AXIS_BYTES; index++) begin
            fifo_bytes[entry] = fifo_bytes[entry] + COUNT_W'(fifo_entry[entry].keep[index]);
          end
        end
      end
    end

    assign queue_busy = (u_packer.queue_count_q != '0) || u_packer.opened_q;
    assign queue_end = u_packer.end_pending_q && queue_busy;
    assign s1_end = u_packer.s1_valid && (u_packer.s1_close ?
                    (!u_packer.end_pending_q && queue_busy) : u_packer.s1_last);

    always @(*) begin
      fifo_lasts = '0;
      for (int entry = 0; entry < 2; entry++) begin
        if (2'(entry) < fifo_level && fifo_entry[entry].last) begin
          fifo_lasts = fifo_lasts + 1'b1;
        end
      end
    end

    assign position = ahead_q - fifo_bytes[0] - fifo_bytes[1] - queue_count;
    assign s1_index = 5'(position + s1_base);

    always @(*) begin
      if (!first_q && rst_n) begin
        // stages and counts
        assert (u_packer.ready_q || (held_q == '0 && !watching_q && !u_packer.s1_valid &&
                u_packer.queue_count_q == '0 && fifo_level == '0));
        assert (fifo_level <= 2'd2);
        assert (u_packer.u_out_fifo.write_ptr_q == (read_ptr ^ fifo_level[0]));
        assert (u_packer.u_out_fifo.in_ready_q == (fifo_level != 2'd2) ||
                (!u_packer.ready_q && fifo_level == '0));
        assert (held_q == fifo_bytes[0] + fifo_bytes[1] + queue_count + s1_left);
        assert (u_packer.queue_count_q <= 6'd32);
        assert (!u_packer.aborted_q || u_packer.end_pending_q);
        for (int index = 0; index < 2 * AXIS_BYTES; index++) begin
          if (6'(index) >= u_packer.queue_count_q) begin
            assert (u_packer.queue_bytes_q[index*LLR_W+:LLR_W] == '0);
            assert (!u_packer.queue_user_q[index]);
          end
        end
        if (u_packer.s1_valid && !u_packer.s1_close) begin
          assert (u_packer.s1_count >= 6'd2 && u_packer.s1_count <= 6'd32);
          assert (!u_packer.s1_second || u_packer.s1_count > 6'd16);
          for (int index = 0; index < LLRS_MAX; index++) begin
            if (6'(index) >= u_packer.s1_count || u_packer.s1_erase) begin
              assert (u_packer.s1_bytes[index*LLR_W+:LLR_W] == '0);
            end
          end
        end
        if (u_packer.s1_valid && u_packer.s1_close) begin
          assert (!u_packer.s1_last);
        end
        for (int entry = 0; entry < 2; entry++) begin
          if (2'(entry) < fifo_level) begin
            assert (((fifo_entry[entry].keep + 1'b1) & fifo_entry[entry].keep) == '0);
            assert (fifo_entry[entry].last || fifo_entry[entry].keep == '1);
          end
        end

        // packet ends owed by each stage
        if (ENDS) begin
          assert (32'(ends_q) == 32'(fifo_lasts) + 32'(queue_end) + 32'(s1_end));
          assert (packet_open_q == (u_packer.s1_valid ?
                  !(u_packer.s1_last || u_packer.s1_close) : (!u_packer.end_pending_q && queue_busy)));
        end

        // watched byte
        if (watching_q && BYTES) begin
          if (ahead_q < fifo_bytes[0]) begin
            assert (fifo_entry[0].data[ahead_q[3:0]*LLR_W+:LLR_W] == watch_byte_q);
            assert (fifo_entry[0].user[ahead_q[3:0]] == watch_erase_q);
            if (watch_end_q) begin
              assert (fifo_entry[0].last);
              assert (ahead_q == fifo_bytes[0] - 1'b1);
            end
          end else if (ahead_q < fifo_bytes[0] + fifo_bytes[1]) begin
            assert (fifo_entry[1].data[4'(ahead_q-fifo_bytes[0])*LLR_W+:LLR_W] == watch_byte_q);
            assert (fifo_entry[1].user[4'(ahead_q-fifo_bytes[0])] == watch_erase_q);
            if (watch_end_q) begin
              assert (fifo_entry[1].last);
              assert (ahead_q == fifo_bytes[0] + fifo_bytes[1] - 1'b1);
            end
          end else if (ahead_q < fifo_bytes[0] + fifo_bytes[1] + queue_count) begin
            assert (u_packer.queue_bytes_q[5'(ahead_q - fifo_bytes[0] - fifo_bytes[1])*LLR_W+:
                    LLR_W] == watch_byte_q);
            assert (u_packer.queue_user_q[5'(ahead_q - fifo_bytes[0] - fifo_bytes[1])] ==
                    watch_erase_q);
            if (watch_end_q) begin
              assert (u_packer.end_pending_q && !u_packer.aborted_q);
              assert (ahead_q == fifo_bytes[0] + fifo_bytes[1] + queue_count - 1'b1);
            end
          end else begin
            assert (u_packer.s1_valid && !u_packer.s1_close);
            assert (u_packer.s1_bytes[s1_index*LLR_W+:LLR_W] == watch_byte_q);
            assert (u_packer.s1_erase == watch_erase_q);
            if (watch_end_q) begin
              assert (u_packer.s1_last);
              assert (6'(s1_index) == u_packer.s1_count - 1'b1);
            end
          end
        end
      end
    end
  end

endmodule
