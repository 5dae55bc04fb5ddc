// APB4 host model
module regs_apb_host (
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

  int unsigned transfers = 0;
  int unsigned errors = 0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // Call just after a rising edge. The setup phase starts in that clock, so
  // transfers issued one after another run back to back.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : 32'($urandom);
    o_pstrb   = write ? strb : 4'b0000;
    o_pprot   = 3'($urandom);
    @(posedge i_clk);
    #1;
    o_penable = 1'b1;
    do @(negedge i_clk); while (!i_pready);
    rdata = i_prdata;
    err   = i_pslverr;
    transfers++;
    if (err) errors++;
    @(posedge i_clk);
    #1;
    o_psel    = 1'b0;
    o_penable = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit err,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic idle(input int unsigned clocks);
    repeat (clocks) begin
      @(posedge i_clk);
      #1;
    end
    #1;
  endtask

endmodule
