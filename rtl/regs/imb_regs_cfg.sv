// Configuration word storage
module imb_regs_cfg #(
    parameter int unsigned WORDS = 1,
    parameter logic [WORDS-1:0][31:0] RESET = '0,
    parameter logic [WORDS-1:0][31:0] WMASK = '0,
    parameter int unsigned IDX_W = 5
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_wr,
    input  logic [IDX_W-1:0]       i_word,
    input  logic [     31:0]       i_wdata,
    input  logic [     31:0]       i_wmask,
    output logic [WORDS-1:0][31:0] o_cfg
);

  logic [WORDS-1:0][31:0] cfg_r;

  // merge enabled bits of the addressed word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= RESET;
    end else if (i_wr) begin
      for (int w = 0; w < WORDS; w++) begin
        if (IDX_W'(w) == i_word) begin
          cfg_r[w] <= (cfg_r[w] & ~(i_wmask & WMASK[w])) | (i_wdata & i_wmask & WMASK[w]);
        end
      end
    end
  end

  // keep read-only bits at their reset value
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      o_cfg[w] = (cfg_r[w] & WMASK[w]) | (RESET[w] & ~WMASK[w]);
    end
  end

`ifndef SYNTHESIS
  a_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |-> 32'(i_word) < WORDS);
`endif

endmodule
