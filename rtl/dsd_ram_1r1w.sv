// Simple dual-port RAM, one read and one write port on one clock
//
// Read data appears the cycle after rd_en and a read of the address being
// written returns the old word. Simulation uses a plain array. With
// DSD_ASAP7_MACROS defined, arrays over 4,096 bits are tiled onto the ASAP7
// fakeregfile macros, rows selected by the upper address bits.
module dsd_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef DSD_ASAP7_MACROS
  localparam int MACRO_THRESHOLD = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > MACRO_THRESHOLD;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Macro shape and tiling
    localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
    localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) >> MACRO_ADDR_W;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [PADDED_W-1:0] write_word;
    logic [ROWS-1:0][PADDED_W-1:0] read_word;
    logic [MACRO_ADDR_W-1:0] write_offset;
    logic [MACRO_ADDR_W-1:0] read_offset;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;

    assign write_word   = PADDED_W'(wr_data);
    assign write_offset = MACRO_ADDR_W'(wr_addr);
    assign read_offset  = MACRO_ADDR_W'(rd_addr);

    if (ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(wr_addr >> MACRO_ADDR_W);
      assign read_row  = ROW_W'(rd_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Read mux over the rows that exist, so that no row past the end is read
    if (ROWS > 1) begin : g_read_rows
      logic [ROW_W-1:0] read_row_q;
      logic [WIDTH-1:0] read_data;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row_q <= read_row;
        end
      end

      always_comb begin
        read_data = WIDTH'(read_word[0]);
        for (int row = 1; row < ROWS; row++) begin
          if (read_row_q == ROW_W'($unsigned(row))) begin
            read_data = WIDTH'(read_word[row]);
          end
        end
      end

      assign rd_data = read_data;
    end else begin : g_read_one_row
      assign rd_data = WIDTH'(read_word[0]);
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = wr_en & (write_row == ROW_W'($unsigned(row)));
      assign row_read  = rd_en & (read_row == ROW_W'($unsigned(row)));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_offset),
              .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_offset),
              .rdata_out(read_word[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_offset),
              .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_offset),
              .rdata_out(read_word[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_offset),
              .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_offset),
              .rdata_out(read_word[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
    end

    // Depths that are not a power of two read through a mux over the words
    // that exist, so that no address past the end is ever read
    if (DEPTH > 1 && (DEPTH & (DEPTH - 1)) == 0) begin : g_direct
      assign read_word = memory[rd_addr];
    end else begin : g_mux
      always_comb begin
        read_word = memory[0];
        for (int word = 1; word < DEPTH; word++) begin
          if (rd_addr == ADDR_W'($unsigned(word))) begin
            read_word = memory[word];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= read_word;
      end
    end
  end

endmodule
