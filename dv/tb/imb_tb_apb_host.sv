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

  // Between transfers the request lines keep their last values (IDLE_HOLD),
  // take random values (IDLE_RANDOM) or are driven unknown (IDLE_UNKNOWN).
  // Outside IDLE_HOLD a read also carries random PWDATA and PPROT.
  localparam int IDLE_HOLD = 0;
  localparam int IDLE_RANDOM = 1;
  localparam int IDLE_UNKNOWN = 2;
  int idle_mode = IDLE_HOLD;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // One process makes every transfer, so that its timing code exists once.
  // A task that waits is inlined at every call site, and the many host
  // accesses of the top-level cases made one simulator function too large
  // to compile quickly.
  bit req = 0;
  bit req_write;
  logic [11:0] req_addr;
  logic [31:0] req_wdata;
  logic [31:0] req_rdata;
  logic [3:0] req_strb;
  logic req_err;

  // Outputs change 1 ns after a clock edge, and the response is taken at
  // the falling edge before the edge that completes the access, so no
  // sampling race with the slave can occur.
  always begin
    int unsigned waited;
    while (!req) @(req);

    // drive the setup phase
    #1;
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = req_write;
    o_paddr = req_addr;
    o_pwdata = req_write ? req_wdata : (idle_mode == IDLE_HOLD ? 32'h0 : $urandom);
    o_pstrb = req_write ? req_strb : 4'h0;
    o_pprot = idle_mode == IDLE_HOLD ? 3'b000 : 3'($urandom);
    @(posedge i_clk);
    #1;

    // wait out the access phase
    o_penable = 1'b1;
    waited = 0;
    forever begin
      @(negedge i_clk);
      if (i_pready === 1'b1) break;
      waited++;
      if (waited > TIMEOUT) fail($sformatf("APB timeout at 0x%03x", req_addr));
    end
    req_rdata = i_prdata;
    req_err = i_pslverr;
    @(posedge i_clk);
    #1;

    // return to idle
    o_psel = 1'b0;
    o_penable = 1'b0;
    if (idle_mode == IDLE_RANDOM) begin
      o_pwrite = 1'($urandom);
      o_paddr = 12'($urandom);
      o_pwdata = $urandom;
      o_pstrb = 4'($urandom);
      o_pprot = 3'($urandom);
    end else if (idle_mode == IDLE_UNKNOWN) begin
      o_pwrite = 1'bx;
      o_paddr = 'x;
      o_pwdata = 'x;
      o_pstrb = 'x;
      o_pprot = 'x;
    end
    transfers++;
    if (verbose)
      $display("  apb %s 0x%03x %08x%s", req_write ? "wr" : "rd", req_addr,
               req_write ? req_wdata : req_rdata, req_err ? " slverr" : "");
    req = 0;
  end

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    req_write = write;
    req_addr = addr;
    req_wdata = wdata;
    req_strb = strb;
    req = 1;
    while (req) @(req);
    rdata = req_rdata;
    err = req_err;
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
