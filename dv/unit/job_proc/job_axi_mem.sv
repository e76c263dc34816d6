// AXI4 memory for the job processor test, with random backpressure and error injection
module job_axi_mem
  import dsd_pkg::*;
  import job_proc_tb_pkg::*;
#(
    parameter int WORDS = 4096
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  m_axi_arvalid,
    output logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_arid,
    input  logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input  logic [           7:0] m_axi_arlen,
    input  logic [           2:0] m_axi_arsize,
    input  logic [           1:0] m_axi_arburst,
    input  logic [           3:0] m_axi_arcache,
    input  logic [           2:0] m_axi_arprot,
    output logic                  m_axi_rvalid,
    input  logic                  m_axi_rready,
    output logic [  AXI_ID_W-1:0] m_axi_rid,
    output logic [AXI_DATA_W-1:0] m_axi_rdata,
    output logic [           1:0] m_axi_rresp,
    output logic                  m_axi_rlast,
    input  logic                  m_axi_awvalid,
    output logic                  m_axi_awready,
    input  logic [  AXI_ID_W-1:0] m_axi_awid,
    input  logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input  logic [           7:0] m_axi_awlen,
    input  logic [           2:0] m_axi_awsize,
    input  logic [           1:0] m_axi_awburst,
    input  logic [           3:0] m_axi_awcache,
    input  logic [           2:0] m_axi_awprot,
    input  logic                  m_axi_wvalid,
    output logic                  m_axi_wready,
    input  logic [AXI_DATA_W-1:0] m_axi_wdata,
    input  logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input  logic                  m_axi_wlast,
    output logic                  m_axi_bvalid,
    input  logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_bid,
    output logic [           1:0] m_axi_bresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Contents and settings, set by the testbench
  logic   [AXI_DATA_W-1:0] mem              [WORDS];
  int                      ar_stall_pct = 0;
  int                      r_stall_pct = 0;
  int                      aw_stall_pct = 0;
  int                      w_stall_pct = 0;
  int                      b_stall_pct = 0;
  int                      b_delay_min = 0;
  int                      b_delay_max = 0;
  bit                      b_hold = 1'b0;
  logic   [           1:0] read_error       [logic   [AXI_ADDR_W-1:0]];
  logic   [           1:0] write_error      [logic   [AXI_ADDR_W-1:0]];

  // Observations for the testbench
  write_t                  writes           [    $];
  int                      reads_issued;
  int                      errors;

  // Channel state
  logic   [AXI_ADDR_W-1:0] ar_queue         [    $];
  logic   [AXI_ADDR_W-1:0] aw_queue         [    $];
  logic   [AXI_DATA_W-1:0] w_queue          [    $];
  write_t                  b_queue          [    $];
  int                      b_wait;
  int                      r_beat;
  int                      r_error_beat;
  int                      reads_open;
  int                      writes_open;

  function automatic int word_index(input logic [AXI_ADDR_W-1:0] addr);
    return int'(addr >> 4) & (WORDS - 1);
  endfunction

  function automatic logic chance(input int pct);
    return int'($urandom_range(99)) >= pct;
  endfunction

  initial begin
    errors       = 0;
    reads_issued = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rid     <= '0;
      m_axi_rdata   <= '0;
      m_axi_rresp   <= '0;
      m_axi_rlast   <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bid     <= '0;
      m_axi_bresp   <= '0;
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      b_wait       = 0;
      r_beat       = 0;
      r_error_beat = 0;
      reads_open   = 0;
      writes_open  = 0;
    end else begin
      // Read address
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arlen != 8'd3 || m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01 ||
            m_axi_arcache != 4'b0011 || m_axi_arprot != 3'd0 || m_axi_arid != '0 ||
            m_axi_araddr[5:0] != '0) begin
          $error("job_axi_mem: bad descriptor read at %h", m_axi_araddr);
          errors++;
        end
        ar_queue.push_back(m_axi_araddr);
        reads_issued++;
        reads_open++;
        if (reads_open > 2) begin
          $error("job_axi_mem: more than two reads outstanding");
          errors++;
        end
      end
      m_axi_arready <= chance(ar_stall_pct);

      // Read data; an injected error lands on one random beat of the burst
      if (m_axi_rvalid && m_axi_rready) begin
        if (r_beat == 3) begin
          if (read_error.exists(ar_queue[0])) begin
            read_error.delete(ar_queue[0]);
          end
          void'(ar_queue.pop_front());
          r_beat = 0;
          reads_open--;
        end else begin
          r_beat++;
        end
        m_axi_rvalid <= 1'b0;
      end
      if ((!m_axi_rvalid || m_axi_rready) && ar_queue.size() > 0 && chance(r_stall_pct)) begin
        if (r_beat == 0) begin
          r_error_beat = int'($urandom_range(3));
        end
        m_axi_rvalid <= 1'b1;
        m_axi_rdata <= mem[word_index(ar_queue[0])+r_beat];
        m_axi_rlast <= r_beat == 3;
        m_axi_rresp <= (read_error.exists(
            ar_queue[0]
        ) && r_beat == r_error_beat) ? read_error[ar_queue[0]] : RESP_OKAY;
      end

      // Write address and data
      if (m_axi_awvalid && m_axi_awready) begin
        if (m_axi_awlen != 8'd0 || m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01 ||
            m_axi_awcache != 4'b0011 || m_axi_awprot != 3'd0 || m_axi_awid != '0) begin
          $error("job_axi_mem: bad status write at %h", m_axi_awaddr);
          errors++;
        end
        aw_queue.push_back(m_axi_awaddr);
        if (writes_open != 0) begin
          $error("job_axi_mem: a second write while one is outstanding");
          errors++;
        end
        writes_open++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != '1 || !m_axi_wlast) begin
          $error("job_axi_mem: status write without all strobes or WLAST");
          errors++;
        end
        w_queue.push_back(m_axi_wdata);
      end
      m_axi_awready <= chance(aw_stall_pct);
      m_axi_wready  <= chance(w_stall_pct);

      // Perform a write once both halves are in; an injected error leaves memory alone
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        write_t write;
        write.addr = aw_queue.pop_front();
        write.data = w_queue.pop_front();
        write.resp = RESP_OKAY;
        if (write_error.exists(write.addr)) begin
          write.resp = write_error[write.addr];
          write_error.delete(write.addr);
        end else begin
          mem[word_index(write.addr)] = write.data;
        end
        b_queue.push_back(write);
        b_wait = int'($urandom_range(b_delay_min, b_delay_max));
      end

      // Write response
      if (m_axi_bvalid && m_axi_bready) begin
        writes.push_back(b_queue.pop_front());
        writes_open--;
        m_axi_bvalid <= 1'b0;
      end else if (!m_axi_bvalid && b_queue.size() > 0 && !b_hold) begin
        if (b_wait > 0) begin
          b_wait--;
        end else if (chance(b_stall_pct)) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= b_queue[0].resp;
        end
      end
    end
  end

endmodule
