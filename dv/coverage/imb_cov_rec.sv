// Recorder cover points
module imb_cov_rec (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_idle,
    input logic i_armed,
    input logic i_triggered,
    input logic i_done,
    input logic i_start,
    input logic i_restart,
    input logic i_trigger,
    input logic i_last,
    input logic i_disarm,
    input logic i_trig_fault,
    input logic i_trig_supervisor,
    input logic i_trig_host,
    input logic i_trig_on_write,
    input logic i_trig_early,
    input logic i_trig_wrapped,
    input logic i_trig_disarm,
    input logic i_start_busy,
    input logic i_trigger_idle
);

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    // states and steps
    c_rec_idle :
    cover (i_rst_n && $sampled(i_idle));
    c_rec_armed :
    cover (i_rst_n && $sampled(i_armed));
    c_rec_triggered :
    cover (i_rst_n && $sampled(i_triggered));
    c_rec_done :
    cover (i_rst_n && $sampled(i_done));
    c_rec_start :
    cover (i_rst_n && $sampled(i_start));
    c_rec_restart :
    cover (i_rst_n && $sampled(i_restart));
    c_rec_trigger :
    cover (i_rst_n && $sampled(i_trigger));
    c_rec_last :
    cover (i_rst_n && $sampled(i_last));
    c_rec_disarm :
    cover (i_rst_n && $sampled(i_disarm));

    // trigger sources
    c_rec_trig_fault :
    cover (i_rst_n && $sampled(i_trig_fault));
    c_rec_trig_supervisor :
    cover (i_rst_n && $sampled(i_trig_supervisor));
    c_rec_trig_host :
    cover (i_rst_n && $sampled(i_trig_host));

    // collisions
    c_rec_trig_on_write :
    cover (i_rst_n && $sampled(i_trig_on_write));
    c_rec_trig_early :
    cover (i_rst_n && $sampled(i_trig_early));
    c_rec_trig_wrapped :
    cover (i_rst_n && $sampled(i_trig_wrapped));
    c_rec_trig_disarm :
    cover (i_rst_n && $sampled(i_trig_disarm));
    c_rec_start_busy :
    cover (i_rst_n && $sampled(i_start_busy));
    c_rec_trigger_idle :
    cover (i_rst_n && $sampled(i_trigger_idle));
  end

endmodule
