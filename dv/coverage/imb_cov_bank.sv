// Coefficient bank cover points
module imb_cov_bank (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ofs_host_word,
    input logic i_ofs_copy
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  c_bank_ofs_host_word :
  cover property (i_ofs_host_word);
  c_bank_ofs_copy :
  cover property (i_ofs_copy);

endmodule
