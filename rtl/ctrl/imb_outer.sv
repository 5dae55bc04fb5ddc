// Outer loop and ride-through supervisor
module imb_outer
  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  logic              i_apex,
    input  logic        [1:0] i_outer_phase,
    input  logic              i_run,
    input  logic              i_tripped,
    input  outer_cfg_t        i_cfg,
    input  outer_coef_t       i_coef,
    // Of imb_cc only the cut and the filtered negative-sequence currents are
    // read, and of imb_sync only the negative sequence and the magnitudes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sync_exp_t         i_sync_exp,
    input  cc_exp_t           i_cc_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dc_exp_t           i_dc_exp,
    // The engine starts at F with the other engines, so the done of imb_cc is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_cc_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output outer_exp_t        o_exp,
    output outer_stat_t       o_stat,
    output logic              o_sup_trip_evt,
    output logic              o_sup_change_evt,
    output logic              o_done
);

  localparam int unsigned FACTOR_FRAC = 15;
  localparam int unsigned FACTOR_SHIFT = Q_FRAC - FACTOR_FRAC;
  localparam int unsigned FACTOR_W = Q_W - FACTOR_SHIFT + 1;
  localparam coef_t COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam coef_t COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};
  localparam coef_t HELP_ONE = coef_t'(1 << TRIG_FRAC);
  localparam q_t Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam int unsigned N_REF = 4;

  // Read other units at least three steps after their export steps
  if (OUTER_STEP_SUP < SYNC_STEP_EXPORT_MAG + 3
      || OUTER_STEP_VN_D < SYNC_STEP_EXPORT_VN + 3
      || OUTER_STEP_VP < MOD_STEP_VN + 3
      || OUTER_STEP_I_NEG_D < CC_STEP_EXPORT_VREF_P + 3)
  begin : g_bad_schedule
    $fatal(1, "imb_outer: a step reads another unit before its export");
  end

  // Read each helper result between its completion and the next start
  if (OUTER_STEP_RAMP_DIV + OUTER_DIV_CLOCKS + 1 > OUTER_STEP_W_FIRST
      || OUTER_STEP_W_LAST > OUTER_STEP_LIMIT_DIV
      || OUTER_STEP_LIMIT_DIV + OUTER_DIV_CLOCKS + 1 > OUTER_STEP_K_FIRST
      || OUTER_STEP_K_LAST > OUTER_STEP_I_NEG_ROOT
      || OUTER_STEP_I_NEG_ROOT + OUTER_ROOT_CLOCKS + 1 > OUTER_STEP_I_NEG_LIMIT + 2
      || OUTER_STEP_I_NEG_LIMIT + 2 > OUTER_STEP_ROOT
      || OUTER_STEP_ROOT + OUTER_ROOT_CLOCKS + 1 > OUTER_STEP_INT + 2)
  begin : g_bad_helper
    $fatal(1, "imb_outer: a step reads the helper outside its result window");
  end

  // Latch run, the trip state and the configuration at F
  // A host clear or configuration write later in the tick then waits for the
  // next F, as the inputs of imb_cc and imb_mod do.
  logic       run_r;
  logic       tripped_r;
  outer_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      tripped_r <= 1'b0;
      cfg_r     <= outer_cfg_t'(OUTER_CFG_RESET);
    end else if (i_start) begin
      run_r     <= i_run;
      tripped_r <= i_tripped;
      cfg_r     <= i_cfg;
    end
  end

  // Start the engine at F of an outer tick
  logic eng_start;

  assign eng_start = i_start && (i_outer_phase == OUTER_PHASE);

  // Count the outer ticks
  // The count of this tick tags its references, and imb_cc returns the tag
  // with the cut it makes for them.
  outer_count_t count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (eng_start) begin
      count_r <= count_r + 1'b1;
    end
  end

  // Look up the step
  localparam int unsigned PC_W = $clog2(OUTER_N_STEPS);

  step_idx_t pc;
  step_idx_t pc_nxt;
  step_t     step;
  logic      busy;

  always_comb begin
    step = STEP_NOP;
    if (pc_nxt < step_idx_t'(OUTER_N_STEPS)) begin
      step = OUTER_TABLE[pc_nxt[PC_W-1:0]];
    end
  end

  // Decode the side-logic clocks from the step being read
  logic eval;
  logic ramp_start;
  logic limit_start;
  logic root_start;

  always_comb begin
    eval = busy && (pc == step_idx_t'(OUTER_STEP_SUP));
    ramp_start = busy && (pc == step_idx_t'(OUTER_STEP_RAMP_DIV));
    limit_start = busy && (pc == step_idx_t'(OUTER_STEP_LIMIT_DIV));
    root_start = busy && (pc == step_idx_t'(OUTER_STEP_I_NEG_ROOT)
        || pc == step_idx_t'(OUTER_STEP_ROOT));
  end

  // Hold the recovery ramp against a cut of iq+
  // The ramp moves iq+ by the sign of iq_nrm - iq_hold, and a cut of the
  // opposite sign means that imb_cc could not deliver the last step.
  q_t   [OUTER_N_REGS-1:0] regs;
  q_t                      ramp_dir;
  logic                    ramp_hold;

  always_comb begin
    ramp_dir = regs[OUTER_R_RAMP_DIR];
    ramp_hold = i_cc_exp.cut_q_act && (ramp_dir != '0)
        && (ramp_dir[Q_W-1] != i_cc_exp.cut_q[Q_W-1]);
  end

  // Supervise the ride-through
  sup_state_e                    state;
  logic       [OUTER_TICK_W-1:0] state_ticks;

  imb_outer_sup u_sup (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_eval      (eval),
      .i_run       (run_r),
      .i_tripped   (tripped_r),
      .i_ramp_hold (ramp_hold),
      .i_vm        (i_sync_exp.vp_mag),
      .i_cfg       (cfg_r),
      .o_state     (state),
      .o_ticks     (state_ticks),
      .o_trip_evt  (o_sup_trip_evt),
      .o_change_evt(o_sup_change_evt)
  );

  // Unpack the bank by word
  logic [OUTER_BANK_WORDS-1:0][31:0] coef_words;
  q_t   [    OUTER_N_COEF-1:0]       coef;

  assign coef_words = i_coef;

  always_comb begin
    for (int word = 0; word < int'(OUTER_N_COEF); word++) begin
      coef[word] = coef_words[word];
    end
  end

  // Choose the helper operation
  // The ramp weight is ticks / RAMP in RECOVERY, 0 in SAG and 1 otherwise,
  // and a numerator at or above the denominator yields exactly 1.0. A RAMP
  // of 0 divides by 1, so that it gives the same weights as a RAMP of 1.
  q_t   ramp_den;
  logic help_start;
  logic help_root;
  q_t   help_num;
  q_t   help_den;

  assign ramp_den = (cfg_r.ramp == '0) ? q_t'(1) : q_t'(cfg_r.ramp);

  always_comb begin
    help_start = ramp_start || limit_start || root_start;
    help_root  = root_start;
    help_num   = regs[OUTER_R_RADICAND];
    help_den   = q_t'(1);
    if (ramp_start) begin
      unique case (state)
        SUP_RECOVERY: begin
          help_num = q_t'(state_ticks);
          help_den = ramp_den;
        end
        SUP_SAG: help_num = '0;
        default: help_num = q_t'(1);
      endcase
    end else if (limit_start) begin
      help_num = regs[OUTER_R_ROOM];
      help_den = regs[OUTER_R_SUM];
    end
  end

  logic [OUTER_HELP_W-1:0] help_result;
  logic                    help_is_root;
  logic                    help_busy;

  imb_outer_divsqrt u_help (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (help_start),
      .i_root  (help_root),
      .i_num   (help_num),
      .i_den   (help_den),
      .o_result(help_result),
      .o_root  (help_is_root),
      .o_busy  (help_busy)
  );

  // Round r11 and r12 to Q3.15 for the B operand
  // They hold the filtered i-dq for its square first, then the two factors of
  // the radicand. Q2.16 would saturate d + |iq+| above 2 pu, which an IMAX
  // above 1 pu reaches.
  logic signed [FACTOR_W-1:0] minus_rounded;
  logic signed [FACTOR_W-1:0] plus_rounded;
  coef_t                      minus_b;
  coef_t                      plus_b;

  function automatic coef_t sat_coef(input logic signed [FACTOR_W-1:0] value);
    if (value > FACTOR_W'(COEF_MAX)) begin
      return COEF_MAX;
    end else if (value < FACTOR_W'(COEF_MIN)) begin
      return COEF_MIN;
    end
    return value[COEF_W-1:0];
  endfunction

  always_comb begin
    minus_rounded = FACTOR_W'(regs[OUTER_R_D_MINUS] >>> FACTOR_SHIFT)
        + FACTOR_W'({1'b0, regs[OUTER_R_D_MINUS][FACTOR_SHIFT-1]});
    plus_rounded = FACTOR_W'(regs[OUTER_R_D_PLUS] >>> FACTOR_SHIFT)
        + FACTOR_W'({1'b0, regs[OUTER_R_D_PLUS][FACTOR_SHIFT-1]});
    minus_b = sat_coef(minus_rounded);
    plus_b = sat_coef(plus_rounded);
  end

  // Take the magnitude of K_NEG
  coef_t k_neg;
  coef_t k_neg_abs;

  always_comb begin
    k_neg = coef[OUTER_K_K_NEG][COEF_W-1:0];
    if (k_neg == COEF_MIN) begin
      k_neg_abs = COEF_MAX;
    end else begin
      k_neg_abs = k_neg[COEF_W-1] ? -k_neg : k_neg;
    end
  end

  // Hold the integrator step against a cut of id+
  // A step in the direction in which imb_cc cut id+ in this tick gets a zero
  // gain, so the integrator is still clamped to the available current.
  coef_t ki;
  logic  step_up;
  logic  int_hold;

  always_comb begin
    ki = coef[OUTER_K_KI_TS_DC][COEF_W-1:0];
    step_up = regs[OUTER_R_LINK_ERR][Q_W-1] == ki[COEF_W-1];
    int_hold = i_cc_exp.cut_d_act && (i_cc_exp.cut_d[Q_W-1] == step_up);
  end

  // Lower the integral gain in SAG and RECOVERY
  // A sag and its return move the link by hundreds of volts, and the full
  // gain, which the restart near the PV open-circuit voltage needs, winds the
  // integrator up on that error until the link falls to an undervoltage trip.
  coef_t ki_step;

  always_comb begin
    ki_step = ki;
    if (state == SUP_SAG || state == SUP_RECOVERY) begin
      ki_step = ki >>> OUTER_KI_RIDE_SHIFT;
    end
  end

  // Assemble the engine inputs
  // The current copy still holds the iq+ of the last outer tick, because
  // the apex that replaces it comes after this tick.
  q_t    [        N_REF-1:0] ref_cur_r;
  q_t    [OUTER_N_A_EXT-1:0] a_ext;
  coef_t [OUTER_N_B_EXT-1:0] b_ext;

  always_comb begin
    a_ext[OUTER_A_VP]        = i_dc_exp.vp;
    a_ext[OUTER_A_VN]        = i_dc_exp.vn;
    a_ext[OUTER_A_VP_MAG]    = i_sync_exp.vp_mag;
    a_ext[OUTER_A_VN_MAG]    = i_sync_exp.vn_mag;
    a_ext[OUTER_A_VN_D]      = i_sync_exp.vn_d;
    a_ext[OUTER_A_VN_Q]      = i_sync_exp.vn_q;
    a_ext[OUTER_A_CUT_Q]     = i_cc_exp.cut_q;
    a_ext[OUTER_A_ID_N_FILT] = i_cc_exp.id_n_filt;
    a_ext[OUTER_A_IQ_N_FILT] = i_cc_exp.iq_n_filt;
    a_ext[OUTER_A_IQ_P_CUR]  = ref_cur_r[1];
    b_ext[OUTER_B_HELP]      = help_result[COEF_W-1:0];
    b_ext[OUTER_B_HELP_INV]  = HELP_ONE - help_result[COEF_W-1:0];
    b_ext[OUTER_B_K_NEG_ABS] = k_neg_abs;
    b_ext[OUTER_B_D_MINUS]   = minus_b;
    b_ext[OUTER_B_D_PLUS]    = plus_b;
    b_ext[OUTER_B_KI]        = int_hold ? '0 : ki_step;
  end

  // Skip the integrator clamp after a step of iq+, |I-| or IMAX
  // The cut that imb_cc reports in this tick belongs to the references of
  // the last outer tick, so a remainder taken from a reference that stepped
  // would clamp the integrator to a current that is not the one delivered.
  // Only f3 to f5 of the engine flags are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_FLAGS-1:0] flags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               skip_clamp;

  assign skip_clamp = flags[OUTER_FL_IMAX_STEP] || flags[OUTER_FL_I_NEG_STEP]
      || flags[OUTER_FL_IQ_STEP];

  // Build the limit pairs
  // The active-current pair is the root in the helper or the floor in r8,
  // whichever is larger. Its low limit is the bitwise inverse (-limit - 1
  // LSB), which saves a negator, and so is the low limit of the step pair.
  // The |I-| pair raises the reference to the measured magnitude, the first
  // root in the helper. The integrator pair opens to the word range, which
  // the engine never counts as a clamp.
  q_t        root;
  q_t        id_limit;
  q_t        int_limit;
  q_t [15:0] lim_lo;
  q_t [15:0] lim_hi;

  always_comb begin
    root = q_t'(help_result);
    id_limit = ($signed(root) < $signed(regs[OUTER_R_FLOOR])) ? regs[OUTER_R_FLOOR] : root;
    int_limit = skip_clamp ? Q_MAX : id_limit;
    lim_lo = '0;
    lim_hi = '0;
    lim_hi[OUTER_LIM_NONNEG] = Q_MAX;
    lim_hi[OUTER_LIM_ID] = id_limit;
    lim_lo[OUTER_LIM_ID] = ~id_limit;
    lim_hi[OUTER_LIM_ROOM] = coef[OUTER_K_IMAX];
    lim_lo[OUTER_LIM_I_NEG] = root;
    lim_hi[OUTER_LIM_I_NEG] = Q_MAX;
    lim_hi[OUTER_LIM_STEP] = coef[OUTER_K_REF_STEP];
    lim_lo[OUTER_LIM_STEP] = ~coef[OUTER_K_REF_STEP];
    lim_hi[OUTER_LIM_INT] = int_limit;
    lim_lo[OUTER_LIM_INT] = ~int_limit;
  end

  // Form the unit conditions
  logic [N_COND-1:0] cond;

  always_comb begin
    cond = '0;
    cond[OUTER_C_RUN] = run_r && (state != SUP_TRIP);
    cond[OUTER_C_DROOP] = cfg_r.droop;
    cond[OUTER_C_SAG] = (state == SUP_SAG);
    cond[OUTER_C_RIDE] = (state == SUP_SAG) || (state == SUP_RECOVERY);
  end

  // Run the engine
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IDX_W-1:0] wb_idx;
  q_t               wb_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             wb;

  imb_eng #(
      .N_STEPS  (OUTER_N_STEPS),
      .N_A_EXT  (OUTER_N_A_EXT),
      .N_B_EXT  (OUTER_N_B_EXT),
      .N_COEF   (OUTER_N_COEF),
      .N_REGS   (OUTER_N_REGS),
      .REG_RESET(OUTER_REG_RESET)
  ) u_eng (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (eng_start),
      .o_pc       (pc),
      .o_pc_nxt   (pc_nxt),
      .i_step     (step),
      .i_a_ext    (a_ext),
      .i_b_ext    (b_ext),
      .i_shift_ext('0),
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
      .N_STEPS(OUTER_N_STEPS),
      .N_REGS (OUTER_N_REGS),
      .TABLE  (OUTER_TABLE)
  ) u_check ();

  // Track the next copy
  // The id+ reference is the last export written, so its write marks the set
  // complete. r3 also carries the last |I-| early in the tick, so only its
  // write after the read stage has stopped counts. A write in the clock of an
  // apex completes the set after that apex has passed, so it waits for the next.
  logic written_r;
  logic started_r;
  logic export_wb;

  assign export_wb = wb && (wb_idx == IDX_W'(OUTER_R_ID_P_REF)) && (pc == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
      started_r <= 1'b0;
    end else if (i_apex) begin
      written_r <= export_wb;
      started_r <= 1'b0;
    end else begin
      written_r <= written_r || export_wb;
      started_r <= started_r || eng_start;
    end
  end

  // Move the references and their count to the current copy at the apex
  outer_count_t ref_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_cur_r  <= '0;
      ref_tick_r <= '0;
    end else if (i_apex && written_r) begin
      ref_cur_r[0] <= regs[OUTER_R_ID_P_REF];
      ref_cur_r[1] <= regs[OUTER_R_IQ_P_REF];
      ref_cur_r[2] <= regs[OUTER_R_ID_N_REF];
      ref_cur_r[3] <= regs[OUTER_R_IQ_N_REF];
      ref_tick_r   <= count_r;
    end
  end

  always_comb begin
    o_exp = '0;
    o_exp.id_p_ref = ref_cur_r[0];
    o_exp.iq_p_ref = ref_cur_r[1];
    o_exp.id_n_ref = ref_cur_r[2];
    o_exp.iq_n_ref = ref_cur_r[3];
    o_exp.ref_tick = ref_tick_r;
    o_exp.ref_cur_valid = 1'b1;
    o_stat.state_ticks = state_ticks;
    o_stat.reserved_state = '0;
    o_stat.state = state;
  end

`ifndef SYNTHESIS
  // Cross-unit reads, checked in the read clock of each step
  a_dc_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && (pc == step_idx_t'(OUTER_STEP_VP) || pc == step_idx_t'(OUTER_STEP_VN))
    |-> i_dc_exp.valid)
  else $error("imb_outer: link voltage read without a valid export");

  a_vn_dq_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && (pc == step_idx_t'(OUTER_STEP_VN_D) || pc == step_idx_t'(OUTER_STEP_VN_Q))
    |-> i_sync_exp.vn_dq_valid)
  else $error("imb_outer: v-dq read at step %0d without a valid export", pc);

  a_i_neg_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && (pc == step_idx_t'(OUTER_STEP_I_NEG_D) || pc == step_idx_t'(OUTER_STEP_I_NEG_Q))
    |-> i_cc_exp.idq_valid)
  else $error("imb_outer: filtered i-dq read at step %0d without a valid export", pc);

  a_mag_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && ((pc >= step_idx_t'(OUTER_STEP_SUP) && pc <= step_idx_t'(OUTER_STEP_MAG_LAST))
    || pc == step_idx_t'(OUTER_STEP_VN_MAG)) |-> i_sync_exp.mag_valid)
  else $error("imb_outer: magnitude read at step %0d without a valid export", pc);

  // The cut is read only once imb_cc has written it
  // A cut that reads zero needs no valid bit, so a stage whose imb_cc
  // computes no cut passes.
  a_cut_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && (pc == step_idx_t'(OUTER_STEP_SUP) || pc == step_idx_t'(OUTER_STEP_INT)
    || (pc >= step_idx_t'(OUTER_STEP_CUT_FIRST) && pc <= step_idx_t'(OUTER_STEP_CUT_LAST)))
    && (i_cc_exp.cut_d != '0 || i_cc_exp.cut_q != '0 || i_cc_exp.cut_d_act || i_cc_exp.cut_q_act)
    |-> i_cc_exp.cut_valid)
  else $error("imb_outer: cut read at step %0d without a valid export", pc);

  // A clamp uses the cut of the references of the last outer tick
  // The check arms at the first non-zero cut_tick, so it stays idle while
  // imb_cc ties the field to zero.
  bit cut_tick_seen;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_tick_seen <= 1'b0;
    end else if (i_cc_exp.cut_valid && i_cc_exp.cut_tick != '0) begin
      cut_tick_seen <= 1'b1;
    end
  end

  a_cut_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && pc == step_idx_t'(OUTER_STEP_INT) && cond[OUTER_C_RUN] && !skip_clamp
    && i_cc_exp.cut_valid && cut_tick_seen |-> i_cc_exp.cut_tick == count_r - 1'b1)
  else
    $error(
        "imb_outer: clamp on the cut of outer tick %0d in outer tick %0d",
        i_cc_exp.cut_tick,
        count_r
    );

  // Helper results are read only while they stand still
  a_weight_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && ((pc >= step_idx_t'(OUTER_STEP_W_FIRST) && pc <= step_idx_t'(OUTER_STEP_W_LAST))
    || (pc >= step_idx_t'(OUTER_STEP_K_FIRST) && pc <= step_idx_t'(OUTER_STEP_K_LAST)))
    |-> !help_busy && !help_is_root)
  else $error("imb_outer: step %0d reads a quotient that is not ready", pc);

  a_root_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (busy && pc == step_idx_t'(OUTER_STEP_INT + 2)) || export_wb |-> !help_busy && help_is_root)
  else $error("imb_outer: the active-current clamp uses a root that is not ready");

  a_i_neg_root_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy && pc == step_idx_t'(OUTER_STEP_I_NEG_LIMIT + 2) |-> !help_busy && help_is_root)
  else $error("imb_outer: the |I-| clamp uses a root that is not ready");

  a_quotient_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !help_busy && !help_is_root |-> help_result <= OUTER_HELP_W'(1 << TRIG_FRAC))
  else $error("imb_outer: quotient above 1.0");

  // Count clocks from the outer start and mark an apex before the write
  localparam int unsigned WRITE_AGE = OUTER_STEP_EXPORT + 3;

  int unsigned start_age;
  bit          passed_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_age <= 0;
      passed_r  <= 1'b0;
    end else begin
      if (eng_start) start_age <= 1;
      else if (start_age != 0 && start_age <= WRITE_AGE) start_age <= start_age + 1;
      if (i_apex) passed_r <= started_r && !written_r;
    end
  end

  // The references are written in their fixed clock, and every apex after it
  // finds them written. A half period shorter than that clock leaves the
  // write to the next apex, which must then find it done.
  a_write_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) export_wb |-> start_age == WRITE_AGE)
  else $error("imb_outer: references written %0d clocks after the outer start", start_age);

  a_next_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apex && started_r && start_age > WRITE_AGE |-> written_r)
  else $error("imb_outer: apex after the write clock before the references were written");

  a_late_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apex && passed_r |-> written_r)
  else $error("imb_outer: references of an outer tick not written by the second apex");

  // The engine starts only in an outer tick, once per tick
  a_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_start |-> !started_r)
  else $error("imb_outer: engine started twice before an apex");
`endif

endmodule
