// Reorder buffer
//
// Tags are handed out in order to the rotation, the LLR bytes of each result
// are written into a 128 x 256-bit RAM at the tag's index, and the head entry
// is read back and released to the packer as soon as its result is in, one RE
// per cycle. The read is one cycle deep, so a two-entry output buffer holds the
// released records and the head is only read while that buffer has room. On a
// flush every entry still held leaves as an erasure, then one close record.
module dsd_rob
  import dsd_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      jp_flush,
    input  logic      upstream_idle,
    input  logic      rot_rob_alloc_valid,
    output logic      rob_rot_alloc_ready,
    input  rob_meta_t rot_rob_alloc_meta,
    output tag_t      rob_rot_alloc_tag,
    input  logic      llr_rob_valid,
    output logic      rob_llr_ready,
    input  llr_out_t  llr_rob_result,
    output logic      rob_pack_valid,
    input  logic      pack_rob_ready,
    output release_t  rob_pack_release,
    output logic      rob_idle
);

  localparam int PTR_W = TAG_W + 1;
  localparam int LANE_W = BITS_MAX * LLR_W;
  localparam int STORE_W = MAX_LAYERS * LANE_W;
  localparam int BUFFER_DEPTH = 2;
  localparam logic [1:0] BUFFER_FULL = 2'(BUFFER_DEPTH);

  typedef enum logic [1:0] {
    FLUSH_NONE,
    FLUSH_DRAIN,
    FLUSH_CLOSING,
    FLUSH_DONE
  } flush_state_e;

  typedef logic [MAX_LAYERS-1:0][BITS_MAX-1:0][LLR_W-1:0] lanes_t;

  flush_state_e                    flush_state_q;
  logic                            flushing;
  logic                            ready_q;

  logic         [       PTR_W-1:0] alloc_ptr_q;
  logic         [       PTR_W-1:0] release_ptr_q;
  logic         [       PTR_W-1:0] taken_ptr_q;
  logic         [       PTR_W-1:0] occupancy;
  logic         [       PTR_W-1:0] in_flight;
  logic                            full;
  logic                            empty;
  logic                            alloc;

  rob_meta_t                       meta_q             [ROB_DEPTH];
  logic         [   ROB_DEPTH-1:0] done_q;
  logic         [   ROB_DEPTH-1:0] erase_q;

  logic                            result_take;
  logic         [       PTR_W-1:0] result_offset;
  logic                            result_in_window;
  logic                            result_accept;
  logic         [       TAG_W-1:0] result_index;

  logic         [       TAG_W-1:0] head_index;
  logic                            head_ready;
  logic                            buffer_room;
  logic                            issue_entry;
  logic                            issue_close;
  logic                            pop;

  logic                            valid_p1;
  logic                            close_p1;
  logic                            erase_p1;
  rob_meta_t                       meta_p1;
  logic         [     STORE_W-1:0] store_read_data;
  lanes_t                          lanes_p1;
  release_t                        release_p1;

  logic         [             1:0] buffer_level_q;
  logic         [             1:0] buffer_claimed;
  logic                            buffer_write_ptr_q;
  logic                            buffer_read_ptr_q;
  release_t     [BUFFER_DEPTH-1:0] buffer_q;
  logic         [BUFFER_DEPTH-1:0] buffer_erase_q;
  logic         [BUFFER_DEPTH-1:0] write_slot;
  logic         [BUFFER_DEPTH-1:0] read_slot;

  // Ready flop and flush state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state_q <= FLUSH_NONE;
    end else if (!jp_flush) begin
      flush_state_q <= FLUSH_NONE;
    end else begin
      case (flush_state_q)
        FLUSH_NONE: flush_state_q <= FLUSH_DRAIN;
        FLUSH_DRAIN: begin
          if (issue_close) begin
            flush_state_q <= FLUSH_CLOSING;
          end
        end
        FLUSH_CLOSING: begin
          if (!valid_p1 && buffer_level_q == '0) begin
            flush_state_q <= FLUSH_DONE;
          end
        end
        FLUSH_DONE: flush_state_q <= FLUSH_DONE;
        default: flush_state_q <= FLUSH_NONE;
      endcase
    end
  end

  assign flushing = jp_flush | (flush_state_q != FLUSH_NONE);

  // Tag allocation
  // A tag stays in flight until its record is taken by the packer
  assign occupancy = alloc_ptr_q - release_ptr_q;
  assign in_flight = alloc_ptr_q - taken_ptr_q;
  assign full = in_flight[PTR_W-1];
  assign empty = (occupancy == '0);
  assign rob_rot_alloc_ready = ready_q & ~full & ~flushing;
  assign rob_rot_alloc_tag = tag_t'(alloc_ptr_q);
  assign alloc = rot_rob_alloc_valid & rob_rot_alloc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
    end else if (alloc) begin
      alloc_ptr_q <= alloc_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      meta_q[alloc_ptr_q[TAG_W-1:0]] <= rot_rob_alloc_meta;
    end
  end

  // Result intake
  // A tag is live when it lies within the allocated window counted from the
  // head, so the generation bit is checked by the same subtraction. Anything
  // else, and every result during a flush, is taken and dropped.
  assign rob_llr_ready = ready_q;
  assign result_take = llr_rob_valid & ready_q;
  assign result_index = llr_rob_result.tag.index;
  assign result_offset = PTR_W'(llr_rob_result.tag) - release_ptr_q;
  assign result_in_window = result_offset < occupancy;
  assign result_accept = result_take & result_in_window & ~flushing & ~done_q[result_index];

  dsd_ram_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(ROB_DEPTH)
  ) u_store (
      .clk    (clk),
      .wr_en  (result_accept),
      .wr_addr(result_index),
      .wr_data(STORE_W'(llr_rob_result.llr)),
      .rd_en  (issue_entry),
      .rd_addr(head_index),
      .rd_data(store_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      for (int entry = 0; entry < ROB_DEPTH; entry++) begin
        if (result_accept && result_index == TAG_W'($unsigned(entry))) begin
          done_q[entry] <= 1'b1;
        end else if (issue_entry && head_index == TAG_W'($unsigned(entry))) begin
          done_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_accept) begin
      erase_q[result_index] <= llr_rob_result.erase;
    end
  end

  // Head release
  // The head is read while the output buffer has a free place once this
  // cycle's pop and the read in flight are counted.
  assign head_index = release_ptr_q[TAG_W-1:0];
  assign head_ready = ~empty & (done_q[head_index] | flushing);
  assign pop = rob_pack_valid & pack_rob_ready;
  assign buffer_claimed = buffer_level_q + 2'(valid_p1);
  assign buffer_room = (buffer_claimed < BUFFER_FULL) | ((buffer_claimed == BUFFER_FULL) & pop);
  assign issue_entry = ready_q & head_ready & buffer_room;
  assign issue_close = (flush_state_q == FLUSH_DRAIN) & jp_flush & empty & upstream_idle &
                       buffer_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ptr_q <= '0;
    end else if (issue_entry) begin
      release_ptr_q <= release_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_ptr_q <= '0;
    end else if (pop && !rob_pack_release.close) begin
      taken_ptr_q <= taken_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      close_p1 <= 1'b0;
    end else begin
      valid_p1 <= issue_entry | issue_close;
      close_p1 <= issue_close;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_entry) begin
      meta_p1  <= meta_q[head_index];
      erase_p1 <= flushing | ~done_q[head_index] | erase_q[head_index];
    end
  end

  // Undo the layer permutation
  assign lanes_p1 = lanes_t'(store_read_data);

  always_comb begin
    release_p1 = '0;
    if (close_p1) begin
      release_p1.close = 1'b1;
    end else begin
      release_p1.slot = meta_p1.slot;
      release_p1.last = meta_p1.last;
      release_p1.erase = erase_p1;
      release_p1.nt = meta_p1.nt;
      release_p1.ns = meta_p1.ns;
      release_p1.layer_mod = meta_p1.layer_mod;
      if (!erase_p1) begin
        for (int level = 0; level < MAX_LAYERS; level++) begin
          if (3'($unsigned(level)) < meta_p1.nt) begin
            release_p1.llr[meta_p1.perm[level]] = lanes_p1[level];
          end
        end
      end
    end
  end

  // Output buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_level_q     <= '0;
      buffer_write_ptr_q <= 1'b0;
      buffer_read_ptr_q  <= 1'b0;
    end else begin
      buffer_level_q <= buffer_level_q + 2'(valid_p1) - 2'(pop);
      if (valid_p1) begin
        buffer_write_ptr_q <= ~buffer_write_ptr_q;
      end
      if (pop) begin
        buffer_read_ptr_q <= ~buffer_read_ptr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      buffer_q[buffer_write_ptr_q] <= release_p1;
    end
  end

  // Flush of buffered records
  // A record already presented to the packer when the flush starts keeps its
  // LLRs, so the handshake stays stable. Every other buffered record is marked
  // and leaves as an erasure, like the entries still in the store.
  assign write_slot = BUFFER_DEPTH'(1'b1) << buffer_write_ptr_q;
  assign read_slot  = BUFFER_DEPTH'(1'b1) << buffer_read_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_erase_q <= '0;
    end else begin
      for (int slot = 0; slot < BUFFER_DEPTH; slot++) begin
        if (valid_p1 && write_slot[slot]) begin
          buffer_erase_q[slot] <= flushing;
        end else if (flushing && !(rob_pack_valid && read_slot[slot])) begin
          buffer_erase_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    rob_pack_valid   = (buffer_level_q != '0);
    rob_pack_release = buffer_q[buffer_read_ptr_q];
    if (buffer_erase_q[buffer_read_ptr_q] && !rob_pack_release.close) begin
      rob_pack_release.erase = 1'b1;
      rob_pack_release.llr   = '0;
    end
  end

  // Idle report
  always_comb begin
    if (flushing) begin
      rob_idle = (flush_state_q == FLUSH_DONE);
    end else begin
      rob_idle = empty & ~valid_p1 & (buffer_level_q == '0);
    end
  end

endmodule
