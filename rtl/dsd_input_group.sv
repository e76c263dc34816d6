// Group builder of the input buffer
//
// We read the channel FIFO in packet order: a header beat sets the PRB's noise
// and erase bits, NR - 1 rows wait in flops, and the last row sends the group
// once the sample intake has written the group's four REs, so that a group
// with filler samples can be marked. When the channel packet has ended and the
// FIFO is empty, or after a framing error, or when a time-out has left the
// group without all its samples, the rest of the job leaves as filler groups
// and the FIFO is discarded, so the group count of the job never changes.
module dsd_input_group
  import dsd_pkg::*;
#(
    parameter int RE_COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Running job
    input logic              ctrl_group_active,
    input logic              ctrl_group_flush,
    input logic              ctrl_group_framed,
    input logic              ctrl_group_timed_out,
    input logic              ctrl_group_open,
    input logic [SLOT_W-1:0] ctrl_group_slot,
    input logic [ SYM_W-1:0] ctrl_group_last_symbol,
    input logic [ PRB_W-1:0] ctrl_group_last_prb,
    input logic [       2:0] ctrl_group_nt,
    input logic              ctrl_group_reject,
    input logic              ctrl_group_nr8,

    // Channel intake and FIFO
    input  logic              chan_group_ended,
    input  logic              fifo_group_valid,
    output logic              group_fifo_ready,
    input  logic [AXIS_W-1:0] fifo_group_data,
    input  logic              fifo_group_empty,
    output logic              group_fifo_discard,

    // Progress of the sample intake in this job
    input logic [RE_COUNT_W-1:0] rx_group_count,
    input logic                  rx_group_filling,
    input logic [RE_COUNT_W-1:0] rx_group_fill_start,

    // Job events
    output logic group_ctrl_complete,
    output logic group_ctrl_idle,

    // Groups to the QR unit
    output logic   inbuf_qr_valid,
    input  logic   qr_inbuf_ready,
    output group_t inbuf_qr_group
);

  localparam int SAT_BIT = 32;
  localparam int ROWS_HELD = MAX_RX - 1;
  localparam int ROW_W = $clog2(MAX_RX);
  localparam logic [SUB_W-1:0] LAST_SUB = SUB_W'(GROUPS_PER_PRB - 1);
  localparam logic [RE_COUNT_W-1:0] GROUP_SPAN = RE_COUNT_W'(GROUP_RES);

  // Position of the next group and of the next beat within the PRB
  logic [SYM_W-1:0] symbol_q;
  logic [PRB_W-1:0] prb_q;
  logic [SUB_W-1:0] sub_q;
  logic [ROW_W-1:0] row_q;
  logic [ROW_W-1:0] last_row_index;
  logic expect_header_q;
  logic groups_complete_q;
  logic fillers_only_q;
  logic final_group;
  logic [RE_COUNT_W-1:0] re_base_q;
  logic [RE_COUNT_W-1:0] re_end;

  // Samples of the group
  logic samples_known;
  logic samples_missing;
  logic samples_lost;

  // Header of the current PRB and rows of the group being built
  logic [SIGMA2_W-1:0] sigma2_q;
  logic saturated_q;
  logic [ROWS_HELD-1:0][AXIS_W-1:0] rows_q;

  // FIFO head
  logic beat_valid;
  logic take_header;
  logic take_row;
  logic last_row;

  // Group output register
  logic group_valid_q;
  group_t group_q;
  logic can_push;
  logic push_data;
  logic push_filler;
  logic push_any;
  group_t group_next;

  assign final_group = (symbol_q == ctrl_group_last_symbol) && (prb_q == ctrl_group_last_prb) &&
                       (sub_q == LAST_SUB);
  assign re_end = re_base_q + GROUP_SPAN;
  assign samples_known = (rx_group_count >= re_end);
  assign samples_missing = rx_group_filling && (rx_group_fill_start < re_end);
  // After a time-out a group without all its samples is a filler, whatever
  // the FIFO holds, so the outcome does not depend on how far the channel led
  assign samples_lost = ctrl_group_timed_out && samples_missing;

  // The FIFO is discarded while nothing of it can be used any more
  assign group_fifo_discard = ctrl_group_flush || ctrl_group_framed || fillers_only_q;
  assign beat_valid = fifo_group_valid && !group_fifo_discard && ctrl_group_active &&
                      !ctrl_group_reject;

  assign last_row_index = ctrl_group_nr8 ? ROW_W'(MAX_RX - 1) : ROW_W'(RX_PER_BEAT - 1);
  assign take_header = beat_valid && expect_header_q;
  assign take_row = beat_valid && !expect_header_q && (row_q != last_row_index);
  assign last_row = beat_valid && !expect_header_q && (row_q == last_row_index);

  assign can_push = !group_valid_q && ctrl_group_open && samples_known && !groups_complete_q;
  assign push_data = last_row && can_push && !samples_lost;
  assign push_filler = ctrl_group_active && !ctrl_group_reject && !ctrl_group_flush && can_push &&
                       chan_group_ended && (fifo_group_empty || ctrl_group_framed ||
                                            fillers_only_q || samples_lost);
  assign push_any = push_data || push_filler;

  assign group_fifo_ready = take_header || take_row || push_data;

  // Group position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_q          <= '0;
      prb_q             <= '0;
      sub_q             <= '0;
      row_q             <= '0;
      expect_header_q   <= 1'b1;
      groups_complete_q <= 1'b0;
      fillers_only_q    <= 1'b0;
      re_base_q         <= '0;
    end else if (!ctrl_group_active) begin
      symbol_q          <= '0;
      prb_q             <= '0;
      sub_q             <= '0;
      row_q             <= '0;
      expect_header_q   <= 1'b1;
      groups_complete_q <= 1'b0;
      fillers_only_q    <= 1'b0;
      re_base_q         <= '0;
    end else begin
      if (take_header) begin
        expect_header_q <= 1'b0;
      end
      // A header and a row never meet, so the row count takes one write with a
      // select to keep synthesis from joining two writes over an x
      if (take_header || take_row || push_any) begin
        row_q <= (take_row && !push_any) ? row_q + 1'b1 : '0;
      end
      if (push_filler) begin
        fillers_only_q <= 1'b1;
      end
      if (push_any) begin
        re_base_q <= re_end;
        if (final_group) begin
          groups_complete_q <= 1'b1;
        end
        if (sub_q == LAST_SUB) begin
          sub_q           <= '0;
          expect_header_q <= 1'b1;
          if (prb_q == ctrl_group_last_prb) begin
            prb_q    <= '0;
            symbol_q <= symbol_q + 1'b1;
          end else begin
            prb_q <= prb_q + 1'b1;
          end
        end else begin
          sub_q <= sub_q + 1'b1;
        end
      end
    end
  end

  // Header and rows
  always_ff @(posedge clk) begin
    if (take_header) begin
      sigma2_q    <= fifo_group_data[SIGMA2_W-1:0];
      saturated_q <= fifo_group_data[SAT_BIT];
    end
    if (take_row) begin
      rows_q[row_q] <= fifo_group_data;
    end
  end

  // Group assembly
  always_comb begin
    group_next.slot   = ctrl_group_slot;
    group_next.last   = final_group;
    group_next.nr8    = ctrl_group_nr8;
    group_next.symbol = symbol_q;
    group_next.prb    = prb_q;
    group_next.sub    = sub_q;
    group_next.erase  = '0;
    group_next.sigma2 = '0;
    group_next.h      = '0;
    if (push_data) begin
      group_next.sigma2                 = sigma2_q;
      group_next.erase[ERASE_SIGMA0]    = (sigma2_q == '0);
      group_next.erase[ERASE_SATURATED] = saturated_q;
      group_next.erase[ERASE_MISSING]   = samples_missing;
      // The last row comes straight from the FIFO, row 3 or row 7
      for (int r = 0; r < MAX_RX; r++) begin
        for (int l = 0; l < MAX_LAYERS; l++) begin
          if (l < int'(ctrl_group_nt)) begin
            if (r == RX_PER_BEAT - 1 && !ctrl_group_nr8) begin
              group_next.h[r][l] = fifo_group_data[32*l+:32];
            end else if (r >= RX_PER_BEAT && !ctrl_group_nr8) begin
              group_next.h[r][l] = '0;
            end else if (r < ROWS_HELD) begin
              group_next.h[r][l] = rows_q[r][32*l+:32];
            end else begin
              group_next.h[r][l] = fifo_group_data[32*l+:32];
            end
          end
        end
      end
    end else if (ctrl_group_framed) begin
      group_next.erase[ERASE_FRAMING] = 1'b1;
    end else begin
      group_next.erase[ERASE_MISSING] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else if (ctrl_group_flush) begin
      group_valid_q <= 1'b0;
    end else if (push_any) begin
      group_valid_q <= 1'b1;
    end else if (qr_inbuf_ready) begin
      group_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push_any) begin
      group_q <= group_next;
    end
  end

  assign inbuf_qr_valid = group_valid_q && !ctrl_group_flush;
  assign inbuf_qr_group = group_q;

  // Job events
  assign group_ctrl_complete = groups_complete_q;
  assign group_ctrl_idle = !group_valid_q;

endmodule
