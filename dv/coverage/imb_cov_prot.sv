// Protection cover points
module imb_cov_prot (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_first_interlock,
    input logic i_first_desat,
    input logic i_first_oc,
    input logic i_first_dc_ov,
    input logic i_first_trip_in,
    input logic i_first_sd_clk,
    input logic i_first_stuck,
    input logic i_first_sat,
    input logic i_first_dc_uv,
    input logic i_first_overrun,
    input logic i_first_watchdog,
    input logic i_first_los,
    input logic i_first_supervisor,
    input logic i_first_host,
    input logic i_clear_refused,
    input logic i_clear_and_event,
    input logic i_clear_and_host_trip,
    input logic i_clear_pass_level
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // first fault by source
  c_first_interlock :
  cover property (i_first_interlock);
  c_first_desat :
  cover property (i_first_desat);
  c_first_oc :
  cover property (i_first_oc);
  c_first_dc_ov :
  cover property (i_first_dc_ov);
  c_first_trip_in :
  cover property (i_first_trip_in);
  c_first_sd_clk :
  cover property (i_first_sd_clk);
  c_first_stuck :
  cover property (i_first_stuck);
  c_first_sat :
  cover property (i_first_sat);
  c_first_dc_uv :
  cover property (i_first_dc_uv);
  c_first_overrun :
  cover property (i_first_overrun);
  c_first_watchdog :
  cover property (i_first_watchdog);
  c_first_los :
  cover property (i_first_los);
  c_first_supervisor :
  cover property (i_first_supervisor);
  c_first_host :
  cover property (i_first_host);

  // clear collisions
  c_clear_refused :
  cover property (i_clear_refused);
  c_clear_and_event :
  cover property (i_clear_and_event);
  c_clear_and_host_trip :
  cover property (i_clear_and_host_trip);
  c_clear_pass_level :
  cover property (i_clear_pass_level);

endmodule
