// Supervisor cover points
module imb_cov_sup (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_normal_to_sag,
    input logic i_sag_to_recovery,
    input logic i_recovery_to_normal,
    input logic i_recovery_to_sag,
    input logic i_to_trip,
    input logic i_trip_to_normal
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  c_sup_normal_to_sag :
  cover property (i_normal_to_sag);
  c_sup_sag_to_recovery :
  cover property (i_sag_to_recovery);
  c_sup_recovery_to_normal :
  cover property (i_recovery_to_normal);
  c_sup_recovery_to_sag :
  cover property (i_recovery_to_sag);
  c_sup_to_trip :
  cover property (i_to_trip);
  c_sup_trip_to_normal :
  cover property (i_trip_to_normal);

endmodule
