// APB4 host model
module imb_tb_apb_host #(
    parameter int unsigned TIMEOUT = 64
) (
    input  logic        i_clk,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic        i_pready,
    input  logic [31:0] i_prdata,
    input  logic        i_pslverr
);

  import imb_tb_pkg::*;

  int unsigned transfers = 0;
  bit verbose = 0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // One transfer. Outputs change 1 ns after a clock edge, and the response
  // is taken at the falling edge before the edge that completes the access,
  // so no sampling race with the slave can occur.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int unsigned waited;

    // drive the setup phase
    #1;
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? wdata : 32'h0;
    o_pstrb = write ? strb : 4'h0;
    o_pprot = 3'b000;
    @(posedge i_clk);
    #1;

    // wait out the access phase
    o_penable = 1'b1;
    waited = 0;
    forever begin
      @(negedge i_clk);
      if (i_pready === 1'b1) break;
      waited++;
      if (waited > TIMEOUT) fail($sformatf("APB timeout at 0x%03x", addr));
    end
    rdata = i_prdata;
    err = i_pslverr;
    @(posedge i_clk);
    #1;

    // return to idle
    o_psel = 1'b0;
    o_penable = 1'b0;
    transfers++;
    if (verbose)
      $display("  apb %s 0x%03x %08x%s", write ? "wr" : "rd", addr, write ? wdata : rdata,
               err ? " slverr" : "");
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] rdata;
    logic err;
    transfer(1'b1, addr, data, 4'hf, rdata, err);
    if (err !== expect_err)
      fail($sformatf("APB write 0x%03x: PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] rdata;
    logic err;
    transfer(1'b1, addr, data, strb, rdata, err);
    if (err !== 1'b0) fail($sformatf("APB write 0x%03x: PSLVERR", addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    logic err;
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err !== expect_err)
      fail($sformatf("APB read 0x%03x: PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    read(addr, data);
    if (((data ^ expected) & mask) != 0)
      fail($sformatf("APB read 0x%03x: %08x, expected %08x (mask %08x)", addr, data, expected, mask));
  endtask

endmodule
