// Simulation model of the 512x64 SRAM macro
module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  logic [63:0] mem[512];
  logic [63:0] dout_r;

  // write under bit mask, read with one clock of latency
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      mem[A_ADDR] <= (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end
    if (A_MEN && A_REN) begin
      dout_r <= mem[A_ADDR];
    end
  end

  assign A_DOUT = dout_r;

  // BIST port and delay select are not modelled
  logic unused_inputs;
  assign unused_inputs = ^{A_DLY, A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN,
                           A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};

`ifndef SYNTHESIS
  a_single_op :
  assert property (@(posedge A_CLK) A_MEN |-> !(A_WEN && A_REN))
  else $error("SRAM model: read and write in one clock");
`endif

endmodule
