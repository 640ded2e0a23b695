// =============================================================================
// pbl_apb_bfm.sv
// APB4 requester with PSLVERR check
// =============================================================================

module pbl_apb_bfm
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic                    o_psel,
    output logic                    o_penable,
    output logic                    o_pwrite,
    output logic [  APB_ADDR_W-1:0] o_paddr,
    output logic [  APB_DATA_W-1:0] o_pwdata,
    output logic [APB_DATA_W/8-1:0] o_pstrb,
    output logic [             2:0] o_pprot,
    input  logic [  APB_DATA_W-1:0] i_prdata,
    input  logic                    i_pready,
    input  logic                    i_pslverr
);

  localparam int READY_TIMEOUT = 1000;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // A completer must not answer while the block is in reset
  always @(posedge i_clk) begin
    if (!i_rst_n && o_psel && o_penable && i_pready)
      tb_error("APB transfer completed while in reset");
  end

  // ---------------------------------------------------------------------------
  // Transfer
  // ---------------------------------------------------------------------------
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output bit slverr);
    int waited;
    @(posedge i_clk);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= write ? wdata : '0;
    o_pstrb   <= write ? '1 : '0;
    o_pprot   <= 3'b000;
    @(posedge i_clk);
    o_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!i_pready && waited < READY_TIMEOUT);
    if (!i_pready)
      tb_error($sformatf("APB %s of 0x%03x never completed", write ? "write" : "read", addr));
    rdata  = i_prdata;
    slverr = i_pslverr;
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Request server
  // ---------------------------------------------------------------------------
  // Tests queue their transfers through pbl_tb_seq, and this one process
  // runs them, so the pin sequence is compiled once
  initial begin
    forever begin
      seq_apb_req_t                  request;
      logic         [APB_DATA_W-1:0] rdata;
      bit                            slverr;
      wait (seq_apb_served != seq_apb_issued);
      request = seq_apb_queue.pop_front();
      transfer(request.write, request.addr, request.wdata, rdata, slverr);
      seq_apb_rdata[seq_apb_served]  = rdata;
      seq_apb_slverr[seq_apb_served] = slverr;
      seq_apb_served++;
    end
  end

  // ---------------------------------------------------------------------------
  // Pin-level phases
  // ---------------------------------------------------------------------------
  // Sets the pins for the cycle after the current rising edge, for tests
  // that place phases back to back or against a reset. The request server
  // must be idle while a test drives the pins.
  task automatic drive_pins(input bit sel, input bit enable, input bit write,
                            input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata);
    o_psel    <= sel;
    o_penable <= enable;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= write ? wdata : '0;
    o_pstrb   <= write ? '1 : '0;
    o_pprot   <= 3'b000;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input bit expect_err = 0);
    pbl_tb_seq::apb_write(addr, data, expect_err);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_err = 0);
    pbl_tb_seq::apb_read(addr, data, expect_err);
  endtask

endmodule
