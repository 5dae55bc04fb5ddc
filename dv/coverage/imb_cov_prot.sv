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

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    // first fault by source
    c_first_interlock :
    cover (i_rst_n && $sampled(i_first_interlock));
    c_first_desat :
    cover (i_rst_n && $sampled(i_first_desat));
    c_first_oc :
    cover (i_rst_n && $sampled(i_first_oc));
    c_first_dc_ov :
    cover (i_rst_n && $sampled(i_first_dc_ov));
    c_first_trip_in :
    cover (i_rst_n && $sampled(i_first_trip_in));
    c_first_sd_clk :
    cover (i_rst_n && $sampled(i_first_sd_clk));
    c_first_stuck :
    cover (i_rst_n && $sampled(i_first_stuck));
    c_first_sat :
    cover (i_rst_n && $sampled(i_first_sat));
    c_first_dc_uv :
    cover (i_rst_n && $sampled(i_first_dc_uv));
    c_first_overrun :
    cover (i_rst_n && $sampled(i_first_overrun));
    c_first_watchdog :
    cover (i_rst_n && $sampled(i_first_watchdog));
    c_first_los :
    cover (i_rst_n && $sampled(i_first_los));
    c_first_supervisor :
    cover (i_rst_n && $sampled(i_first_supervisor));
    c_first_host :
    cover (i_rst_n && $sampled(i_first_host));

    // clear collisions
    c_clear_refused :
    cover (i_rst_n && $sampled(i_clear_refused));
    c_clear_and_event :
    cover (i_rst_n && $sampled(i_clear_and_event));
    c_clear_and_host_trip :
    cover (i_rst_n && $sampled(i_clear_and_host_trip));
    c_clear_pass_level :
    cover (i_rst_n && $sampled(i_clear_pass_level));
  end

endmodule
