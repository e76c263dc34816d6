// AXI4-Lite master for register access
module tb_axil_master
  import dsd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   awvalid,
    input  logic                   awready,
    output logic [AXIL_ADDR_W-1:0] awaddr,
    output logic [            2:0] awprot,
    output logic                   wvalid,
    input  logic                   wready,
    output logic [AXIL_DATA_W-1:0] wdata,
    output logic [            3:0] wstrb,
    input  logic                   bvalid,
    output logic                   bready,
    input  logic [            1:0] bresp,
    output logic                   arvalid,
    input  logic                   arready,
    output logic [AXIL_ADDR_W-1:0] araddr,
    output logic [            2:0] arprot,
    input  logic                   rvalid,
    output logic                   rready,
    input  logic [AXIL_DATA_W-1:0] rdata,
    input  logic [            1:0] rresp
);

  int errors = 0;
  int data_delay = 0;

  initial begin
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  end

  // Both response READYs come from this block alone, so that no two tasks in
  // a row drive the same READY in one time step. They are high outside reset
  // unless a test sets resp_stall, the percentage of cycles each is dropped.
  int resp_stall = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready <= 0;
      rready <= 0;
    end else begin
      bready <= resp_stall == 0 || $urandom_range(99) >= resp_stall;
      rready <= resp_stall == 0 || $urandom_range(99) >= resp_stall;
    end
  end

  // A peer in reset drops every request
  task automatic drop();
    awvalid <= 0;
    wvalid  <= 0;
    arvalid <= 0;
  endtask

  // Address and data go out on their own, data_delay cycles apart
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                       input logic [3:0] strb = 4'hF);
    bit aw_done;
    bit w_done;
    int delay;
    aw_done = 0;
    w_done  = 0;
    delay   = data_delay;
    awvalid <= 1;
    awaddr  <= addr;
    if (delay == 0) begin
      wvalid <= 1;
      wdata  <= data;
      wstrb  <= strb;
    end
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!rst_n) begin
        drop();
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 0;
      end
      if (!w_done && !wvalid) begin
        if (delay > 0) delay--;
        if (delay == 0) begin
          wvalid <= 1;
          wdata  <= data;
          wstrb  <= strb;
        end
      end
    end
    do begin
      @(posedge clk);
      if (!rst_n) begin
        drop();
        return;
      end
    end while (!(bvalid && bready));
    if (bresp != 2'b00) begin
      $error("axil: write of %h answered %0d", addr, bresp);
      errors++;
    end
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data);
    arvalid <= 1;
    araddr  <= addr;
    data = '0;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        drop();
        return;
      end
    end while (!arready);
    arvalid <= 0;
    while (!(rvalid && rready)) begin
      @(posedge clk);
      if (!rst_n) begin
        drop();
        return;
      end
    end
    data = rdata;
    if (rresp != 2'b00) begin
      $error("axil: read of %h answered %0d", addr, rresp);
      errors++;
    end
  endtask

endmodule
