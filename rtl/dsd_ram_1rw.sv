// Single-port RAM, one read or one write per cycle
//
// Read data appears the cycle after en with wr_en low. Simulation uses a plain
// array. With DSD_ASAP7_MACROS defined, arrays over 4,096 bits are tiled onto
// the ASAP7 fakeram macros, rows selected by the upper address bits.
module dsd_ram_1rw #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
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
    localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 :
                                 ((DEPTH <= 128) ? 128 : ((DEPTH <= 256) ? 256 : 2048));
    localparam int MACRO_WIDTH = (MACRO_DEPTH == 64) ? 256 :
                                 ((MACRO_DEPTH == 128) ? 64 :
                                 ((MACRO_DEPTH == 256) ? ((WIDTH <= 32) ? 32 : 256) : 39));
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) >> MACRO_ADDR_W;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [PADDED_W-1:0] write_word;
    logic [ROWS-1:0][PADDED_W-1:0] read_word;
    logic [MACRO_ADDR_W-1:0] offset;
    logic [ROW_W-1:0] row_select;

    assign write_word = PADDED_W'(wr_data);
    assign offset     = MACRO_ADDR_W'(addr);

    if (ROWS > 1) begin : g_rows
      assign row_select = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_select = '0;
    end

    // Read mux over the rows that exist, so that no row past the end is read
    if (ROWS > 1) begin : g_read_rows
      logic [ROW_W-1:0] read_row_q;
      logic [WIDTH-1:0] read_data;

      always_ff @(posedge clk) begin
        if (en && !wr_en) begin
          read_row_q <= row_select;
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
      logic row_enable;

      assign row_enable = en & (row_select == ROW_W'($unsigned(row)));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (wr_en),
              .addr_in(offset),
              .wd_in  (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (read_word[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (wr_en),
              .addr_in(offset),
              .wd_in  (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (read_word[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (wr_en),
              .addr_in(offset),
              .wd_in  (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (read_word[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (wr_en),
              .addr_in(offset),
              .wd_in  (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (read_word[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (wr_en),
              .addr_in(offset),
              .wd_in  (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (read_word[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (en && wr_en) begin
        memory[addr] <= wr_data;
      end
    end

    // Depths that are not a power of two read through a mux over the words
    // that exist, so that no address past the end is ever read
    if (DEPTH > 1 && (DEPTH & (DEPTH - 1)) == 0) begin : g_direct
      assign read_word = memory[addr];
    end else begin : g_mux
      always_comb begin
        read_word = memory[0];
        for (int word = 1; word < DEPTH; word++) begin
          if (addr == ADDR_W'($unsigned(word))) begin
            read_word = memory[word];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en && !wr_en) begin
        rd_data <= read_word;
      end
    end
  end

endmodule
