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

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // states and steps
  c_rec_idle :
  cover property (i_idle);
  c_rec_armed :
  cover property (i_armed);
  c_rec_triggered :
  cover property (i_triggered);
  c_rec_done :
  cover property (i_done);
  c_rec_start :
  cover property (i_start);
  c_rec_restart :
  cover property (i_restart);
  c_rec_trigger :
  cover property (i_trigger);
  c_rec_last :
  cover property (i_last);
  c_rec_disarm :
  cover property (i_disarm);

  // trigger sources
  c_rec_trig_fault :
  cover property (i_trig_fault);
  c_rec_trig_supervisor :
  cover property (i_trig_supervisor);
  c_rec_trig_host :
  cover property (i_trig_host);

  // collisions
  c_rec_trig_on_write :
  cover property (i_trig_on_write);
  c_rec_trig_early :
  cover property (i_trig_early);
  c_rec_trig_wrapped :
  cover property (i_trig_wrapped);
  c_rec_trig_disarm :
  cover property (i_trig_disarm);
  c_rec_start_busy :
  cover property (i_start_busy);
  c_rec_trigger_idle :
  cover property (i_trigger_idle);

endmodule
