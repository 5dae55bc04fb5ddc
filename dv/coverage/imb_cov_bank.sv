// Coefficient bank cover points
module imb_cov_bank (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ofs_host_word,
    input logic i_ofs_copy
);

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    c_bank_ofs_host_word :
    cover (i_rst_n && $sampled(i_ofs_host_word));
    c_bank_ofs_copy :
    cover (i_rst_n && $sampled(i_ofs_copy));
  end

endmodule
