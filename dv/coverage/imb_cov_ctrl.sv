// Anchor, cut and outer-step cover points
module imb_cov_ctrl
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_apex,
    input logic                                  i_start,
    input logic                                  i_cc_done,
    input logic                                  i_mod_done,
    input logic                                  i_outer_done,
    input logic        [CC_BANK_WORDS-1:0][31:0] i_cc_bank,
    input outer_coef_t                           i_outer_coef,
    input cc_exp_t                               i_cc_exp,
    input mod_exp_t                              i_mod_exp,
    input outer_exp_t                            i_outer_exp
);

  localparam int unsigned CC_WORD_R_G = 30;
  localparam int unsigned CC_WORD_X_G = 31;

  localparam logic [CC_BANK_WORDS-1:0][31:0] IMPEDANCE_WORDS =
      (CC_BANK_WORDS * 32)'({32'hFFFF_FFFF, 32'hFFFF_FFFF}) << (32 * CC_WORD_R_G);

  // Z_g committed alone. The bank is compared from frame to frame, because
  // it is steady for many clocks before F in the chip and in the harness.
  logic [CC_BANK_WORDS-1:0][31:0] cc_bank_r;
  logic bank_known_r;
  logic cut_seen_r;
  logic cut_now;
  logic impedance_alone;

  assign cut_now = i_cc_exp.cut_valid && (i_cc_exp.cut_d_act || i_cc_exp.cut_q_act);
  assign impedance_alone = i_start && bank_known_r && i_cc_bank != cc_bank_r
      && ((i_cc_bank ^ cc_bank_r) & ~IMPEDANCE_WORDS) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_known_r <= 1'b0;
      cut_seen_r   <= 1'b0;
    end else begin
      if (i_start) bank_known_r <= 1'b1;
      if (i_cc_done) cut_seen_r <= cut_now;
    end
    if (i_start) cc_bank_r <= i_cc_bank;
  end

  // Steps of an outer tick. The references of an outer tick reach the
  // current copy at the apex after its done, so its steps are measured in
  // the clock after that apex, against IMAX and REF_STEP of its own tick.
  q_t   iq_before_r;
  real  in_before_r;
  q_t   imax_before_r;
  q_t   imax_tick_r;
  q_t   step_tick_r;
  logic outer_ran_r;
  logic apex_r;
  logic measured_r;
  logic large_before_r;
  real  in_now;
  real  iq_change;
  real  in_change;
  real  imax_change;
  logic step_measure;
  logic step_large;

  assign in_now = $sqrt(real'(i_outer_exp.id_n_ref) ** 2 + real'(i_outer_exp.iq_n_ref) ** 2);
  assign iq_change = real'(i_outer_exp.iq_p_ref) - real'(iq_before_r);
  assign in_change = in_now - in_before_r;
  assign imax_change = real'(imax_tick_r) - real'(imax_before_r);
  assign step_measure = apex_r && outer_ran_r && measured_r;
  assign step_large = iq_change > real'(step_tick_r) || -iq_change > real'(step_tick_r)
      || in_change > real'(step_tick_r) || -in_change > real'(step_tick_r)
      || imax_change > real'(step_tick_r) || -imax_change > real'(step_tick_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outer_ran_r    <= 1'b0;
      apex_r         <= 1'b0;
      measured_r     <= 1'b0;
      large_before_r <= 1'b0;
    end else begin
      apex_r <= i_apex;
      if (i_outer_done) begin
        outer_ran_r <= 1'b1;
        imax_tick_r <= i_outer_coef.imax;
        step_tick_r <= i_outer_coef.ref_step;
      end else if (apex_r && outer_ran_r) begin
        outer_ran_r    <= 1'b0;
        measured_r     <= 1'b1;
        large_before_r <= measured_r && step_large;
        iq_before_r    <= i_outer_exp.iq_p_ref;
        in_before_r    <= in_now;
        imax_before_r  <= imax_tick_r;
      end
    end
  end

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    // vector limit of imb_mod towards the anchor, radial backstop clear
    c_ctrl_anchor_limit :
    cover (i_rst_n && $sampled(
        i_cc_done && i_mod_exp.limit_cur_valid && !i_mod_exp.backstop_cur
        && (i_mod_exp.dv_d_cur != '0 || i_mod_exp.dv_q_cur != '0)
    ));

    c_ctrl_anchor_outside :
    cover (i_rst_n && $sampled(
        i_mod_done && i_cc_exp.anchor_valid && i_mod_exp.vlim_pos > 0
        && real'(i_cc_exp.anchor_d) ** 2 + real'(i_cc_exp.anchor_q) ** 2
        > real'(i_mod_exp.vlim_pos) ** 2
    ));

    c_ctrl_cut_impedance :
    cover (i_rst_n && $sampled(
        i_cc_done && cut_now && (i_cc_bank[CC_WORD_R_G] != '0 || i_cc_bank[CC_WORD_X_G] != '0)
    ));

    c_ctrl_impedance_alone : cover (i_rst_n && $sampled(impedance_alone));

    c_ctrl_impedance_alone_cut : cover (i_rst_n && $sampled(impedance_alone && cut_seen_r));

    // the outer tick that skips the DC-link clamp, and the one after it
    c_ctrl_clamp_skip : cover (i_rst_n && $sampled(step_measure && step_large));

    c_ctrl_clamp_next : cover (i_rst_n && $sampled(step_measure && !step_large && large_before_r));
  end

endmodule
