// Gold and mutant feedback blocks of imb_cc side by side
module feedback_miter
  import imb_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_start,
    input logic     i_apex,
    input logic     i_run,
    input logic     i_host_ref,
    input mod_exp_t i_mod_exp
);

  logic gold_run, mutant_run;
  logic gold_host_ref, mutant_host_ref;
  q_t   gold_dv_d, mutant_dv_d;
  q_t   gold_dv_q, mutant_dv_q;
  logic gold_sat, mutant_sat;
  logic gold_backstop, mutant_backstop;

  feedback_gold u_gold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_apex         (i_apex),
      .i_run          (i_run),
      .i_host_ref     (i_host_ref),
      .i_mod_exp      (i_mod_exp),
      .o_run          (gold_run),
      .o_host_ref     (gold_host_ref),
      .o_dv_d         (gold_dv_d),
      .o_dv_q         (gold_dv_q),
      .o_sat_seen     (gold_sat),
      .o_backstop_seen(gold_backstop)
  );

  feedback_mutant u_mutant (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_apex         (i_apex),
      .i_run          (i_run),
      .i_host_ref     (i_host_ref),
      .i_mod_exp      (i_mod_exp),
      .o_run          (mutant_run),
      .o_host_ref     (mutant_host_ref),
      .o_dv_d         (mutant_dv_d),
      .o_dv_q         (mutant_dv_q),
      .o_sat_seen     (mutant_sat),
      .o_backstop_seen(mutant_backstop)
  );

  // Note a start outside reset
  // The engine of imb_cc reads its operands from the clock after such a
  // start, and writes back with the conditions two clocks later.
  logic init_r = 1'b1;
  logic started_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) started_r <= 1'b0;
    else if (i_start) started_r <= 1'b1;
  end

  // Start from a reset clock, then compare
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) begin
      assert (gold_run == mutant_run && gold_host_ref == mutant_host_ref);
      if (started_r) begin
        assert (gold_dv_d == mutant_dv_d && gold_dv_q == mutant_dv_q);
        assert (gold_sat == mutant_sat && gold_backstop == mutant_backstop);
      end
    end
  end

endmodule
