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

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    c_osr_min :
    cover (i_rst_n && $sampled(i_frame_valid && 32'(i_osr) == OSR_MIN));
    c_osr_max :
    cover (i_rst_n && $sampled(i_frame_valid && 32'(i_osr) == OSR_MAX));
    c_osr_between :
    cover (i_rst_n && $sampled(i_frame_valid && 32'(i_osr) > OSR_MIN && 32'(i_osr) < OSR_MAX));
    c_osr_change :
    cover (i_rst_n && $sampled(i_frame_valid && seen_r && i_osr != osr_r));
  end

endmodule
