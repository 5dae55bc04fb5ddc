// Current control
module imb_cc
  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_start,
    input  frame_t          i_frame,
    input  logic            i_run,
    input  cc_coef_t        i_coef,
    // The negative-sequence voltage, magnitudes and modulation angle are for
    // other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sync_exp_t       i_sync_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mod_exp_t        i_mod_exp,
    // The references from imb_outer are taken in by the negative-sequence work.
    /* verilator lint_off UNUSEDSIGNAL */
    input  outer_exp_t      i_outer_exp,
    input  logic            i_host_ref,
    /* verilator lint_on UNUSEDSIGNAL */
    output cc_exp_t         o_exp,
    output q_t        [5:0] o_norm,
    output logic            o_done
);

  localparam int unsigned N_CUR = 6;
  localparam int unsigned OMEGA_FRAC = 14;
  localparam int unsigned OMEGA_SHIFT = Q_FRAC - OMEGA_FRAC;
  localparam int unsigned OMEGA_W = Q_W - OMEGA_SHIFT + 1;
  localparam coef_t COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam coef_t COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};

  // Read v+dq at least three steps after imb_sync writes it
  if (CC_STEP_FF_D < SYNC_STEP_EXPORT_VP + 3 || CC_STEP_FF_Q < SYNC_STEP_EXPORT_VP + 3)
  begin : g_bad_schedule
    $fatal(1, "imb_cc: feedforward read before imb_sync exports v+dq");
  end

  // Latch run for the whole tick
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (i_start) begin
      run_r <= i_run;
    end
  end

  // Round omega to Q3.14 for the B operand
  logic signed [OMEGA_W-1:0] omega_rounded;
  coef_t                     omega_b;

  always_comb begin
    omega_rounded = OMEGA_W'(i_sync_exp.omega_cur >>> OMEGA_SHIFT)
        + OMEGA_W'({1'b0, i_sync_exp.omega_cur[OMEGA_SHIFT-1]});
    if (omega_rounded > OMEGA_W'(COEF_MAX)) begin
      omega_b = COEF_MAX;
    end else if (omega_rounded < OMEGA_W'(COEF_MIN)) begin
      omega_b = COEF_MIN;
    end else begin
      omega_b = omega_rounded[COEF_W-1:0];
    end
  end

  // Assemble the engine inputs
  q_t    [CC_N_A_EXT-1:0] a_ext;
  coef_t [CC_N_B_EXT-1:0] b_ext;

  always_comb begin
    for (int ch = 0; ch < int'(N_CUR); ch++) begin
      a_ext[CC_A_RAW_IGA+ch] = q_t'(i_frame.raw[CH_IGA+ch]);
    end
    a_ext[CC_A_VP_D]  = i_sync_exp.vp_d;
    a_ext[CC_A_VP_Q]  = i_sync_exp.vp_q;
    b_ext[CC_B_MANT]  = coef_t'(i_frame.norm.mant);
    b_ext[CC_B_COS]   = i_sync_exp.cos_cur;
    b_ext[CC_B_SIN]   = i_sync_exp.sin_cur;
    b_ext[CC_B_OMEGA] = omega_b;
  end

  // Unpack the bank by word
  logic [CC_BANK_WORDS-1:0][31:0] coef_words;
  q_t   [    CC_N_COEF-1:0]       coef;

  assign coef_words = i_coef;

  always_comb begin
    for (int word = 0; word < int'(CC_N_COEF); word++) begin
      coef[word] = coef_words[word];
    end
  end

  // Build the limit pairs
  // The low limit is the bitwise inverse of the high word (-HI - 1 LSB),
  // which saves a 32-bit negator per pair.
  q_t [15:0] lim_lo;
  q_t [15:0] lim_hi;

  always_comb begin
    lim_lo = '0;
    lim_hi = '0;
    lim_hi[CC_LIM_INT] = coef[CC_K_INT_MAX];
    lim_lo[CC_LIM_INT] = ~coef[CC_K_INT_MAX];
    lim_hi[CC_LIM_OUT] = coef[CC_K_OUT_MAX];
    lim_lo[CC_LIM_OUT] = ~coef[CC_K_OUT_MAX];
  end

  // Form the integrator conditions
  // An axis integrates while running, unless the modulator limited the last
  // output and the error still pushes the same way as that output.
  logic [N_FLAGS-1:0] flags;
  logic [ N_COND-1:0] cond;
  logic               push_d;
  logic               push_q;

  always_comb begin
    push_d = (flags[CC_FL_ED_NEG] == flags[CC_FL_UD_NEG]);
    push_q = (flags[CC_FL_EQ_NEG] == flags[CC_FL_UQ_NEG]);
    cond = '0;
    cond[CC_C_RUN] = run_r;
    cond[CC_C_INT_D] = run_r && !(i_mod_exp.limit_cur && push_d);
    cond[CC_C_INT_Q] = run_r && !(i_mod_exp.limit_cur && push_q);
  end

  // Look up the step
  localparam int unsigned PC_W = $clog2(CC_N_STEPS);

  step_idx_t pc;
  step_t     step;

  always_comb begin
    step = STEP_NOP;
    if (pc < step_idx_t'(CC_N_STEPS)) begin
      step = CC_TABLE[pc[PC_W-1:0]];
    end
  end

  // Run the engine
  q_t   [CC_N_REGS-1:0] regs;
  logic             wb;
  logic [IDX_W-1:0] wb_idx;
  q_t               wb_data;
  logic             busy;

  imb_eng #(
      .N_STEPS  (CC_N_STEPS),
      .N_A_EXT  (CC_N_A_EXT),
      .N_B_EXT  (CC_N_B_EXT),
      .N_COEF   (CC_N_COEF),
      .N_REGS   (CC_N_REGS),
      .REG_RESET(CC_REG_RESET)
  ) u_eng (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .o_pc       (pc),
      .i_step     (step),
      .i_a_ext    (a_ext),
      .i_b_ext    (b_ext),
      .i_shift_ext(i_frame.norm.shift),
      .i_coef     (coef),
      .i_lim_lo   (lim_lo),
      .i_lim_hi   (lim_hi),
      .i_cond     (cond),
      .o_reg      (regs),
      .o_flags    (flags),
      .o_wb       (wb),
      .o_wb_idx   (wb_idx),
      .o_wb_data  (wb_data),
      .o_busy     (busy),
      .o_done     (o_done)
  );

  imb_eng_check #(
      .N_STEPS(CC_N_STEPS),
      .N_REGS (CC_N_REGS),
      .TABLE  (CC_TABLE)
  ) u_check ();

  // Set the valid bits at the export steps
  logic damp_valid_r;
  logic vref_p_valid_r;
  logic vref_n_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      damp_valid_r   <= 1'b0;
      vref_p_valid_r <= 1'b0;
      vref_n_valid_r <= 1'b0;
    end else if (i_start) begin
      damp_valid_r   <= 1'b0;
      vref_p_valid_r <= 1'b0;
      vref_n_valid_r <= 1'b0;
    end else if (wb) begin
      damp_valid_r   <= damp_valid_r || (wb_idx == IDX_W'(CC_R_DAMP_BETA));
      vref_p_valid_r <= vref_p_valid_r || (wb_idx == IDX_W'(CC_R_VREF_PQ));
      vref_n_valid_r <= vref_n_valid_r || (wb_idx == IDX_W'(CC_R_VREF_NQ));
    end
  end

  // Drive the exports from the register file
  always_comb begin
    o_exp.vref_pd = regs[CC_R_VREF_PD];
    o_exp.vref_pq = regs[CC_R_VREF_PQ];
    o_exp.vref_nd = regs[CC_R_VREF_ND];
    o_exp.vref_nq = regs[CC_R_VREF_NQ];
    o_exp.damp_alpha = regs[CC_R_DAMP_ALPHA];
    o_exp.damp_beta = regs[CC_R_DAMP_BETA];
    o_exp.id_p = regs[CC_R_ID_P];
    o_exp.iq_p = regs[CC_R_IQ_P];
    o_exp.id_n = '0;
    o_exp.iq_n = '0;
    o_exp.idq_valid = vref_p_valid_r;
    o_exp.vref_p_valid = vref_p_valid_r;
    o_exp.vref_n_valid = vref_n_valid_r;
    o_exp.damp_valid = damp_valid_r;
  end

  always_comb begin
    for (int ch = 0; ch < int'(N_CUR); ch++) begin
      o_norm[ch] = regs[CC_R_NORM_IGA+ch];
    end
  end

`ifndef SYNTHESIS
  // Cross-unit reads, checked in the read stage of each step
  a_trig_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && pc >= step_idx_t'(CC_STEP_PARK_FIRST) && pc <= step_idx_t'(CC_STEP_PARK_LAST)
    |-> i_sync_exp.trig_cur_valid)
  else $error("imb_cc: Park at step %0d without valid sin and cos", pc);

  a_omega_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && (pc == step_idx_t'(CC_STEP_OMEGA_D) || pc == step_idx_t'(CC_STEP_OMEGA_Q))
    |-> i_sync_exp.omega_cur_valid)
  else $error("imb_cc: decoupling at step %0d without valid omega", pc);

  a_vp_dq_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && (pc == step_idx_t'(CC_STEP_FF_D) || pc == step_idx_t'(CC_STEP_FF_Q))
    |-> i_sync_exp.vp_dq_valid)
  else $error("imb_cc: feedforward at step %0d without valid v+dq", pc);

  a_limit_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && (pc == step_idx_t'(CC_STEP_INT_D) || pc == step_idx_t'(CC_STEP_INT_Q))
    |-> i_mod_exp.limit_cur_valid)
  else $error("imb_cc: integrator at step %0d without a valid modulator limit", pc);

  // Outputs stay inside the output clamp
  a_vref_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && (wb_idx == IDX_W'(CC_R_VREF_PD) || wb_idx == IDX_W'(CC_R_VREF_PQ))
    |-> wb_data <= coef[CC_K_OUT_MAX] && wb_data >= ~coef[CC_K_OUT_MAX])
  else $error("imb_cc: output %0d outside its clamp", wb_idx);

  // Export registers are written by their export steps only
  a_damp_export_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && wb_idx == IDX_W'(CC_R_DAMP_BETA) |-> pc == step_idx_t'(CC_STEP_EXPORT_DAMP + 2))
  else $error("imb_cc: damping written off its export step");

  a_vref_p_export_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && wb_idx == IDX_W'(CC_R_VREF_PQ) |-> pc == step_idx_t'(CC_STEP_EXPORT_VREF_P + 2))
  else $error("imb_cc: vref+ written off its export step");

  a_vref_n_export_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && wb_idx == IDX_W'(CC_R_VREF_NQ) |-> pc == '0)
  else $error("imb_cc: vref- written before the last step");
`endif

endmodule
