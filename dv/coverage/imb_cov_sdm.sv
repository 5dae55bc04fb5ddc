// OSR cover points
module imb_cov_sdm #(
    parameter int unsigned OSR_W = 9,
    parameter int unsigned OSR_MIN = 32,
    parameter int unsigned OSR_MAX = 256
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_frame_valid,
    input logic [OSR_W-1:0] i_osr
);

  logic             seen_r;
  logic [OSR_W-1:0] osr_r;

  // remember the OSR of the last frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
      osr_r  <= '0;
    end else if (i_frame_valid) begin
      seen_r <= 1'b1;
      osr_r  <= i_osr;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  c_osr_min :
  cover property (i_frame_valid && 32'(i_osr) == OSR_MIN);
  c_osr_max :
  cover property (i_frame_valid && 32'(i_osr) == OSR_MAX);
  c_osr_between :
  cover property (i_frame_valid && 32'(i_osr) > OSR_MIN && 32'(i_osr) < OSR_MAX);
  c_osr_change :
  cover property (i_frame_valid && seen_r && i_osr != osr_r);

endmodule
