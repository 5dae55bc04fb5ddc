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

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    c_sup_normal_to_sag :
    cover (i_rst_n && $sampled(i_normal_to_sag));
    c_sup_sag_to_recovery :
    cover (i_rst_n && $sampled(i_sag_to_recovery));
    c_sup_recovery_to_normal :
    cover (i_rst_n && $sampled(i_recovery_to_normal));
    c_sup_recovery_to_sag :
    cover (i_rst_n && $sampled(i_recovery_to_sag));
    c_sup_to_trip :
    cover (i_rst_n && $sampled(i_to_trip));
    c_sup_trip_to_normal :
    cover (i_rst_n && $sampled(i_trip_to_normal));
  end

endmodule
