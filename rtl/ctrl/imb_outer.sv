// Outer loop and ride-through supervisor
module imb_outer
  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_start,
    input  logic        i_apex,
    input  logic [1:0]  i_outer_phase,
    input  logic        i_run,
    input  logic        i_tripped,
    input  outer_cfg_t  i_cfg,
    input  outer_coef_t i_coef,
    input  sync_exp_t   i_sync_exp,
    input  cc_exp_t     i_cc_exp,
    input  dc_exp_t     i_dc_exp,
    input  logic        i_cc_done,
    output outer_exp_t  o_exp,
    output outer_stat_t o_stat,
    output logic        o_sup_trip_evt,
    output logic        o_sup_change_evt,
    output logic        o_done
);

  // placeholder until the unit is built: zero references, supervisor in NORMAL
  logic unused;
  assign unused = ^{i_start, i_apex, i_outer_phase, i_run, i_tripped, i_cfg, i_coef, i_sync_exp,
                    i_cc_exp, i_dc_exp, i_cc_done, i_clk, i_rst_n};

  always_comb begin
    o_exp = '0;
    o_exp.ref_cur_valid = 1'b1;
    o_stat = '0;
  end

  assign o_sup_trip_evt = 1'b0;
  assign o_sup_change_evt = 1'b0;
  assign o_done = 1'b0;

endmodule
