// Run latch and limit feedback of imb_cc on their own
module `CUT_NAME
  import imb_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_start,
    input  logic     i_apex,
    input  logic     i_run,
    input  logic     i_host_ref,
    input  mod_exp_t i_mod_exp,
    output logic     o_run,
    output logic     o_host_ref,
    output q_t       o_dv_d,
    output q_t       o_dv_q,
    output logic     o_sat_seen,
    output logic     o_backstop_seen
);

`include "feedback.svh"

  assign o_run = run_r;
  assign o_host_ref = host_ref_r;
  assign o_dv_d = dv_d;
  assign o_dv_q = dv_q;
  assign o_sat_seen = sat_seen;
  assign o_backstop_seen = backstop_seen;

endmodule
