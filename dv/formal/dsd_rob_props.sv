// Formal harness for dsd_rob: release order, result ownership and drain bounds
module dsd_rob_props
  import dsd_pkg::*;
#(
    parameter int RELEASE_BOUND = 3,
    parameter int FLUSH_BOUND   = ROB_DEPTH + 3,
    parameter bit ORDER         = 1'b1,
    parameter bit DATA          = 1'b1,
    parameter bit PROGRESS      = 1'b1,
    parameter bit HELPERS       = 1'b1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            jp_flush,
    input logic            upstream_idle,
    input logic            rot_rob_alloc_valid,
    input rob_meta_t       rot_rob_alloc_meta,
    input logic            llr_rob_valid,
    input llr_out_t        llr_rob_result,
    input logic            pack_rob_ready,
    input logic            watch_pick,
    input logic      [1:0] watch_level
);

  localparam int PTR_W = TAG_W + 1;
  localparam int COUNT_W = PTR_W + 1;
  localparam int LANE_W = BITS_MAX * LLR_W;
  localparam int WAIT_W = $clog2(FLUSH_BOUND + RELEASE_BOUND + 2) + 1;
  localparam logic [COUNT_W-1:0] DEPTH_COUNT = COUNT_W'(ROB_DEPTH);

  logic                    rob_rot_alloc_ready;
  tag_t                    rob_rot_alloc_tag;
  logic                    rob_llr_ready;
  logic                    rob_pack_valid;
  release_t                rob_pack_release;
  logic                    rob_idle;

  logic                    first_q = 1'b1;
  logic                    started_q = 1'b0;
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
  logic      [ LANE_W-1:0] watch_lane_q;
  logic                    flush_hit_q;
  logic      [ WAIT_W-1:0] release_wait_q;
  logic                    watch_start;
  logic                    watch_pop;
  logic                    watch_result;
  logic      [ LANE_W-1:0] released_lane;
  logic                    lane_in_use;

  dsd_rob u_rob (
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

  assign alloc       = rot_rob_alloc_valid & rob_rot_alloc_ready;
  assign result_take = llr_rob_valid & rob_llr_ready;
  assign entry_pop   = rob_pack_valid & pack_rob_ready & ~rob_pack_release.close;
  assign close_pop   = rob_pack_valid & pack_rob_ready & rob_pack_release.close;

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
  // The rotation holds an allocation request until it is taken, except that a
  // flush discards it. The job processor holds jp_flush until the buffer is
  // idle. The QR unit sends one to four layers, and the levels in use map to
  // distinct layers.
  always @(*) begin
    if (rot_rob_alloc_valid) begin
      assume (rot_rob_alloc_meta.nt >= 3'd1 && rot_rob_alloc_meta.nt <= 3'(MAX_LAYERS));
      for (int a = 0; a < MAX_LAYERS; a++) begin
        for (int b = a + 1; b < MAX_LAYERS; b++) begin
          if (3'(b) < rot_rob_alloc_meta.nt) begin
            assume (rot_rob_alloc_meta.perm[a] != rot_rob_alloc_meta.perm[b]);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (started_q) begin
      assume (watch_level == $past(watch_level));
      if ($past(rot_rob_alloc_valid && !rob_rot_alloc_ready && !jp_flush) && !jp_flush) begin
        assume (rot_rob_alloc_valid);
        assume (rot_rob_alloc_meta == $past(rot_rob_alloc_meta));
      end
      if ($past(jp_flush && !rob_idle)) begin
        assume (jp_flush);
      end
    end
  end

  // Allocation and release counts
  always @(posedge clk) begin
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
  // The solver picks one allocation to follow. Its metadata and the first
  // result that carries its exact tag are kept, and the entries allocated
  // before it are counted down as they leave.
  assign watch_start = !watching_q && watch_pick && alloc;
  assign watch_pop = watching_q && entry_pop && (ahead_q == '0);
  assign watch_result = watching_q && !seen_q && result_take && !jp_flush &&
                        (llr_rob_result.tag == watch_tag_q);
  assign released_lane = rob_pack_release.llr[watch_meta_q.perm[watch_level]];
  assign lane_in_use = (3'(watch_level) < watch_meta_q.nt);

  always @(posedge clk) begin
    if (!rst_n) begin
      watching_q     <= 1'b0;
      seen_q         <= 1'b0;
      flush_hit_q    <= 1'b0;
      ahead_q        <= '0;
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
        watch_lane_q  <= llr_rob_result.llr[watch_level];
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

  // Properties
  // The groups can be proved apart, so that only the data proof carries the
  // LLRs.
  always @(posedge clk) begin
    if (!first_q && rst_n) begin
      if (ORDER) begin
        // tags handed out in order, at most ROB_DEPTH in flight
        assert (rob_rot_alloc_tag == tag_t'(alloc_count_q));
        assert (in_flight_q <= DEPTH_COUNT);
        assert (!alloc || in_flight_q < DEPTH_COUNT);
        assert (!jp_flush || !rob_rot_alloc_ready);

        // every entry released once, in allocation order
        assert (!entry_pop || in_flight_q != '0);
        assert (!watching_q || ahead_q < in_flight_q);
        if (watch_pop) begin
          assert (rob_pack_release.slot == watch_meta_q.slot);
          assert (rob_pack_release.last == watch_meta_q.last);
          assert (rob_pack_release.nt == watch_meta_q.nt);
          assert (rob_pack_release.ns == watch_meta_q.ns);
          assert (rob_pack_release.layer_mod == watch_meta_q.layer_mod);
        end

        // released only after its own result, unless flushed
        if (watch_pop && !flush_hit_q) begin
          assert (seen_q);
          assert (rob_pack_release.erase == watch_erase_q);
        end

        // close record last and once per flush
        assert (!close_pop || (jp_flush && in_flight_q == '0 && !close_sent_q));
        assert (!close_sent_q || !rob_pack_valid);
        assert (!(jp_flush && rob_idle) || close_sent_q);
      end

      if (DATA) begin
        if (watch_pop && !rob_pack_release.erase) begin
          assert (seen_q && !watch_erase_q);
          assert (!lane_in_use || released_lane == watch_lane_q);
        end
        if (rob_pack_valid && rob_pack_release.erase) begin
          assert (rob_pack_release.llr == '0);
        end
      end

      // drain bounds with the packer ready
      if (PROGRESS) begin
        assert (!watching_q || release_wait_q < WAIT_W'(RELEASE_BOUND));
        assert (flush_wait_q < WAIT_W'(FLUSH_BOUND));
      end
    end
  end

  // Induction helpers
  // These tie the counts above to the buffer's pointers and locate the watched
  // entry in the store, the read stage or the output buffer, so that the
  // properties close by k-induction at any depth.
  if (HELPERS) begin : g_helpers
    localparam logic [1:0] STATE_NONE = 2'd0;
    localparam logic [1:0] STATE_CLOSING = 2'd2;
    localparam logic [1:0] STATE_DONE = 2'd3;

    logic     [COUNT_W-1:0] unissued;
    logic     [COUNT_W-1:0] issued;
    logic     [COUNT_W-1:0] buffered;
    logic     [COUNT_W-1:0] buffered_entries;
    logic     [        1:0] buffered_closes;
    logic                   p1_entry;
    logic                   close_held;
    logic     [        1:0] flush_state;
    logic     [  TAG_W-1:0] watch_index;
    logic                   watch_unissued;
    logic                   watch_in_p1;
    logic                   watch_in_buffer;
    logic                   watch_slot;
    release_t               watch_record;
    logic                   watch_record_erase;
    logic     [COUNT_W-1:0] close_stage;
    logic     [COUNT_W-1:0] flush_left;
    logic     [ LANE_W-1:0] stored_lane;
    logic     [ LANE_W-1:0] read_lane;

    assign flush_state = u_rob.flush_state_q;
    assign unissued = COUNT_W'(PTR_W'(u_rob.alloc_ptr_q - u_rob.release_ptr_q));
    assign issued = COUNT_W'(PTR_W'(u_rob.release_ptr_q - u_rob.taken_ptr_q));
    assign buffered = COUNT_W'(u_rob.buffer_level_q);
    assign p1_entry = u_rob.valid_p1 && !u_rob.close_p1;

    always @(*) begin
      buffered_entries = '0;
      buffered_closes  = '0;
      for (int k = 0; k < 2; k++) begin
        if (2'(k) < u_rob.buffer_level_q) begin
          if (u_rob.buffer_q[u_rob.buffer_read_ptr_q^1'(k)].close) begin
            buffered_closes = buffered_closes + 1'b1;
          end else begin
            buffered_entries = buffered_entries + 1'b1;
          end
        end
      end
    end

    assign close_held = (u_rob.valid_p1 && u_rob.close_p1) || (buffered_closes != '0);

    assign watch_index = watch_tag_q.index;
    assign watch_unissued = watching_q && (ahead_q >= issued);
    assign watch_in_buffer = watching_q && (ahead_q < buffered_entries);
    assign watch_in_p1 = watching_q && !watch_unissued && !watch_in_buffer;
    assign watch_slot = u_rob.buffer_read_ptr_q ^ ahead_q[0];
    assign watch_record = u_rob.buffer_q[watch_slot];
    assign watch_record_erase = watch_record.erase || u_rob.buffer_erase_q[watch_slot];
    assign stored_lane = u_rob.u_store.g_array.memory[watch_index][watch_level*LANE_W+:LANE_W];
    assign read_lane = u_rob.store_read_data[watch_level*LANE_W+:LANE_W];

    always @(*) begin
      if (u_rob.valid_p1 && u_rob.close_p1) begin
        close_stage = COUNT_W'(2);
      end else if (buffered_closes != '0) begin
        close_stage = COUNT_W'(1);
      end else begin
        close_stage = COUNT_W'(3);
      end
    end

    assign flush_left = unissued + close_stage +
                      COUNT_W'(flush_state == STATE_NONE && unissued == '0);

    always @(*) begin
      if (!first_q && rst_n) begin
        // pointers and counts
        assert (u_rob.alloc_ptr_q == alloc_count_q);
        assert (unissued + issued == in_flight_q);
        assert (issued == buffered_entries + COUNT_W'(p1_entry));
        assert (u_rob.buffer_level_q + 2'(u_rob.valid_p1) <= 2'd2);
        assert (u_rob.buffer_level_q <= 2'd2);
        assert (u_rob.buffer_write_ptr_q == (u_rob.buffer_read_ptr_q ^ u_rob.buffer_level_q[0]));
        assert (u_rob.ready_q || (in_flight_q == '0 && !u_rob.valid_p1 &&
                u_rob.buffer_level_q == '0 && !watching_q && flush_state == STATE_NONE));
        for (int entry = 0; entry < ROB_DEPTH; entry++) begin
          if (COUNT_W'(TAG_W'(TAG_W'(entry) - u_rob.release_ptr_q[TAG_W-1:0])) >= unissued) begin
            assert (!u_rob.done_q[entry]);
          end
        end

        // close record and flush state
        assert (!close_held || (flush_state == STATE_CLOSING && unissued == '0));
        assert (32'(buffered_closes) + 32'(u_rob.valid_p1 && u_rob.close_p1) <= 1);
        if (buffered_closes != '0) begin
          assert (!u_rob.valid_p1);
          assert (u_rob.buffer_q[u_rob.buffer_read_ptr_q^(u_rob.buffer_level_q[0]^1'b1)].close);
        end
        if (flush_state == STATE_CLOSING || flush_state == STATE_DONE) begin
          assert (unissued == '0);
        end
        if (flush_state == STATE_CLOSING) begin
          assert (close_held || close_sent_q);
        end
        if (flush_state == STATE_DONE) begin
          assert (close_sent_q && !u_rob.valid_p1 && u_rob.buffer_level_q == '0);
        end
        if (close_sent_q) begin
          assert (flush_state == STATE_CLOSING || flush_state == STATE_DONE);
          assert (!u_rob.valid_p1 && u_rob.buffer_level_q == '0);
        end
        for (int k = 0; k < 2; k++) begin
          if (2'(k) < u_rob.buffer_level_q &&
              u_rob.buffer_q[u_rob.buffer_read_ptr_q^1'(k)].erase) begin
            assert (u_rob.buffer_q[u_rob.buffer_read_ptr_q^1'(k)].llr == '0);
          end
        end

        // watched entry
        if (watching_q) begin
          assert (watch_tag_q == tag_t'(u_rob.taken_ptr_q + PTR_W'(ahead_q)));
          assert (watch_meta_q.nt >= 3'd1 && watch_meta_q.nt <= 3'(MAX_LAYERS));
          for (int a = 0; a < MAX_LAYERS; a++) begin
            for (int b = a + 1; b < MAX_LAYERS; b++) begin
              if (3'(b) < watch_meta_q.nt) begin
                assert (watch_meta_q.perm[a] != watch_meta_q.perm[b]);
              end
            end
          end
        end
        if (watch_unissued) begin
          assert (u_rob.meta_q[watch_index] == watch_meta_q);
          assert (u_rob.done_q[watch_index] == seen_q);
          if (seen_q) begin
            assert (u_rob.erase_q[watch_index] == watch_erase_q);
            assert (stored_lane == watch_lane_q);
          end
        end
        if (watch_in_p1) begin
          assert (u_rob.meta_p1 == watch_meta_q);
          if (!flush_hit_q) begin
            assert (seen_q && u_rob.erase_p1 == watch_erase_q);
          end
          if (!u_rob.erase_p1) begin
            assert (seen_q && !watch_erase_q && read_lane == watch_lane_q);
          end
        end
        if (watch_in_buffer) begin
          assert (watch_record.slot == watch_meta_q.slot);
          assert (watch_record.last == watch_meta_q.last);
          assert (watch_record.nt == watch_meta_q.nt);
          assert (watch_record.ns == watch_meta_q.ns);
          assert (watch_record.layer_mod == watch_meta_q.layer_mod);
          assert (!watch_record.close);
          if (!flush_hit_q) begin
            assert (seen_q && !u_rob.buffer_erase_q[watch_slot] &&
                    watch_record.erase == watch_erase_q);
          end
          if (!watch_record.erase) begin
            assert (seen_q && !watch_erase_q);
            assert (!lane_in_use ||
                    watch_record.llr[watch_meta_q.perm[watch_level]] == watch_lane_q);
          end
        end

        // drain bounds
        if (watching_q && seen_q && !flush_hit_q && ahead_q == '0) begin
          if (watch_unissued) begin
            assert (release_wait_q == '0);
          end
          if (watch_in_p1) begin
            assert (release_wait_q <= WAIT_W'(1));
          end
          if (watch_in_buffer) begin
            assert (release_wait_q <= WAIT_W'(2));
          end
        end
        if (flush_wait_q != '0) begin
          assert (!close_sent_q);
          assert (32'(flush_wait_q) + 32'(flush_left) <= FLUSH_BOUND);
        end
      end
    end
  end

endmodule
