// Next-copy tracking of imb_outer on its own
module `NEXT_COPY_NAME
  import imb_pkg::*;
  import imb_sched_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_apex,
    input  logic                         i_start,
    input  logic                         i_wb,
    input  logic [            IDX_W-1:0] i_wb_idx,
    input  step_idx_t                    i_pc,
    input  outer_count_t                 i_count,
    input  q_t   [     OUTER_N_REGS-1:0] i_regs,
    output q_t   [                  3:0] o_ref,
    output outer_count_t                 o_ref_tick
);

  localparam int unsigned N_REF = 4;

  logic                    eng_start;
  logic                    wb;
  logic [       IDX_W-1:0] wb_idx;
  q_t   [OUTER_N_REGS-1:0] regs;
  step_idx_t               pc;
  outer_count_t            count_r;
  q_t   [       N_REF-1:0] ref_cur_r;
  logic                    ran_r;

  // The engine register file and the count leave reset at zero and change
  // only after a start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ran_r <= 1'b0;
    else if (i_start) ran_r <= 1'b1;
  end

  assign eng_start = i_start;
  assign wb = i_wb && ran_r;
  assign wb_idx = i_wb_idx;
  assign regs = ran_r ? i_regs : '0;
  assign pc = i_pc;
  assign count_r = ran_r ? i_count : '0;

`include "next_copy.svh"

  assign o_ref = ref_cur_r;
  assign o_ref_tick = ref_tick_r;

  // Start from a reset clock, and start no outer tick before the first apex
  // after reset, because the first frame comes with the second apex
  logic init_r = 1'b1;
  logic apex_seen_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) apex_seen_r <= 1'b0;
    else if (i_apex) apex_seen_r <= 1'b1;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!(i_start && !apex_seen_r));
  end

endmodule
