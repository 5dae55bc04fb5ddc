// Current control
module imb_cc
  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic             i_apex,
    input  frame_t           i_frame,
    input  logic             i_run,
    input  cc_coef_t         i_coef,
    // Magnitudes, the modulation angle and some flags are for other units,
    // and the valid bits are read by the assertions only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sync_exp_t        i_sync_exp,
    input  mod_exp_t         i_mod_exp,
    input  outer_exp_t       i_outer_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_host_ref,
    input  q_t               i_vlim,
    input  logic             i_vlim_valid,
    input  q_t               i_imax,
    output cc_exp_t          o_exp,
    output q_t         [5:0] o_norm,
    output logic             o_done
);

  localparam int unsigned N_CUR = 6;
  localparam int unsigned OMEGA_FRAC = 14;
  localparam int unsigned OMEGA_SHIFT = Q_FRAC - OMEGA_FRAC;
  localparam int unsigned OMEGA_W = Q_W - OMEGA_SHIFT + 1;
  localparam coef_t COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam coef_t COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};
  localparam q_t Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam int unsigned SIN_PAD = Q_FRAC - TRIG_FRAC;
  localparam int unsigned LATENCY_MAX = 480;
  localparam int unsigned GAIN_FRAC = 14;
  localparam coef_t GAIN_ONE = coef_t'(1 << GAIN_FRAC);
  localparam int unsigned SCALE_ONE = 1 << 16;
  localparam int unsigned PC_W = $clog2(CC_ENG_STEPS);
  localparam int unsigned OSR_MIN = 32;

  // Read v+dq and v-dq at least three steps after imb_sync writes them
  if (CC_STEP_FF_D < SYNC_STEP_EXPORT_VP + 3 || CC_STEP_FF_Q < SYNC_STEP_EXPORT_VP + 3
      || CC_STEP_FF_ND < SYNC_STEP_EXPORT_VN + 3 || CC_STEP_FF_NQ < SYNC_STEP_EXPORT_VN + 3)
  begin : g_bad_schedule
    $fatal(1, "imb_cc: feedforward read before imb_sync exports v-dq");
  end

  if (CC_STEP_MOVE_DP < SYNC_STEP_EXPORT_VP + 3 || CC_STEP_MOVE_QP < SYNC_STEP_EXPORT_VP + 3
      || CC_STEP_MOVE_DN < SYNC_STEP_EXPORT_VN + 3 || CC_STEP_MOVE_QN < SYNC_STEP_EXPORT_VN + 3)
  begin : g_bad_move
    $fatal(1, "imb_cc: integrator preset read before imb_sync exports v-dq");
  end

  if (CC_STEP_CAP_FIRST < SYNC_STEP_EXPORT_VAB + 3) begin : g_bad_sequences
    $fatal(1, "imb_cc: damping reads the sequences before imb_sync exports them");
  end

  if (CC_STEP_VBASE_ND >= CC_STEP_EXPORT_VBASE_N || CC_STEP_EXPORT_VBASE_N >= CC_STEP_EXPORT_VREF_N)
  begin : g_bad_base
    $fatal(1, "imb_cc: negative-sequence base written after its valid bit");
  end

  // Time the helper with its own clock counts
  if (CC_ROOT_CLOCKS != OUTER_ROOT_CLOCKS || CC_DIV_CLOCKS != OUTER_DIV_CLOCKS) begin : g_bad_help_clocks
    $fatal(1, "imb_cc: helper clock counts differ from imb_outer_divsqrt");
  end

  // Start each helper operation after its operand is written and after the
  // operation before it ends, and read each result while it is held
  if (CC_CLOCK_DIV_ADM < CC_CUT_STEP_ZSQ + 3
      || CC_CUT_STEP_ADM < CC_CLOCK_DIV_ADM + CC_DIV_CLOCKS + 1
      || CC_CLOCK_ROOT_V < CC_CLOCK_DIV_ADM + CC_DIV_CLOCKS + 1
      || CC_CLOCK_ROOT_V < CC_CUT_STEP_ADM || CC_CLOCK_ROOT_V < CC_CUT_STEP_RAD_V + 3
      || CC_CLOCK_DIV_V < CC_CLOCK_ROOT_V + CC_ROOT_CLOCKS + 1
      || CC_CLOCK_DIV_V < CC_CUT_STEP_VLIM_CUT + 3
      || CC_CUT_STEP_SCALE_FIRST < CC_CLOCK_DIV_V + CC_DIV_CLOCKS + 1
      || CC_CLOCK_ROOT_NEG < CC_CUT_STEP_SCALE_LAST
      || CC_CLOCK_ROOT_NEG < CC_CUT_STEP_RAD_NEG + 3
      || CC_CUT_STEP_ILIM_READ < CC_CLOCK_ROOT_NEG + CC_ROOT_CLOCKS + 1
      || CC_CLOCK_ROOT_I < CC_CLOCK_ROOT_NEG + CC_ROOT_CLOCKS + 1
      || CC_CLOCK_ROOT_I < CC_CUT_STEP_ILIM_READ || CC_CLOCK_ROOT_I < CC_CUT_STEP_RAD_I + 3
      || CC_CLOCK_DIV_I < CC_CLOCK_ROOT_I + CC_ROOT_CLOCKS + 1
      || CC_CLOCK_DIV_I < CC_CUT_STEP_ILIM + 3
      || CC_CUT_STEP_BOUND_D < CC_CLOCK_DIV_I + CC_DIV_CLOCKS + 1)
  begin : g_bad_helper
    $fatal(1, "imb_cc: helper operations out of order with their steps");
  end

  // Take the lag flag and the lag predicate after both lag products are
  // written, and the lag gain after the voltage flag
  if (CC_CUT_STEP_LAG_FLAG < CC_CUT_STEP_LAG_LAST + 4
      || CC_CUT_STEP_FEAS_D < CC_CUT_STEP_LAG_LAST + 1
      || CC_CUT_STEP_LAG_FIRST < CC_CUT_STEP_VOLT_FLAG + 1)
  begin : g_bad_lag
    $fatal(1, "imb_cc: lag gain or flag taken before its operands are written");
  end

  // Finish the cut before the earliest frame strobe, 6 R + 16 clocks after
  // the apex at the smallest OSR
  if (CC_ENG_STEPS + 4 > 6 * OSR_MIN + 16) begin : g_bad_cut_length
    $fatal(1, "imb_cc: cut schedule runs into the frame strobe");
  end

  // Finish well inside the tick latency
  if (CC_N_STEPS + 3 > LATENCY_MAX) begin : g_bad_length
    $fatal(1, "imb_cc: schedule of %0d steps overruns the latency limit", CC_N_STEPS);
  end

  // Latch run for the frame and the reference source for the whole tick
  // run_last_r is run of the tick before, the tick that the modulator
  // feedback describes. The reference source is taken at the apex, so the
  // cut and both controllers of a tick use the same references.
  logic run_r;
  logic run_last_r;
  logic host_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      run_last_r <= 1'b0;
    end else if (i_start) begin
      run_r <= i_run;
      run_last_r <= run_r;
    end
  end

  // Start the cut only at an apex that follows a frame
  // An apex without its frame (a missing frame before the watchdog trips)
  // would step the filters of the cut twice for one tick of the units, so
  // the cut of the earlier apex stays in force until the next frame. Until
  // the first frame after reset every apex starts the cut, because the
  // first windows after a reset give no frame and the cut must see the
  // references of the apex before the first frame.
  logic framed_r;
  logic frame_seen_r;
  logic cut_apex;

  assign cut_apex = i_apex && frame_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      framed_r     <= 1'b0;
      frame_seen_r <= 1'b1;
    end else if (i_start) begin
      framed_r     <= 1'b1;
      frame_seen_r <= 1'b1;
    end else if (i_apex && framed_r) begin
      frame_seen_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_ref_r <= 1'b0;
    end else if (cut_apex) begin
      host_ref_r <= i_host_ref;
    end
  end

  // Run the cut schedule from the apex and the frame schedule from F
  logic cut_run_r;
  logic cut_next;

  assign cut_next = cut_apex || (cut_run_r && !i_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_run_r <= 1'b0;
    end else begin
      cut_run_r <= cut_next;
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

  // Negate omega for the minus-omega products
  coef_t omega_neg_b;

  assign omega_neg_b = (omega_b == COEF_MIN) ? COEF_MAX : -omega_b;

  // Negate sine for Park
  // sin_cur never reaches -2.0, so the negation cannot overflow.
  coef_t sin_neg_b;

  assign sin_neg_b = -i_sync_exp.sin_cur;

  // Unpack the bank by word
  logic [CC_BANK_WORDS-1:0][31:0] coef_words;
  q_t   [    CC_N_COEF-1:0]       coef;

  assign coef_words = i_coef;

  always_comb begin
    for (int word = 0; word < int'(CC_N_COEF); word++) begin
      coef[word] = coef_words[word];
    end
  end

  // Engine register file and the voltage flag, read by the side logic
  q_t    [CC_N_REGS-1:0] regs;
  logic                  volt_cut_r;

  // Keep the feedforward gain of the last finished tick
  // A bank swap at the apex changes k_ff before the next F, so the gain that
  // the integrators were built with is kept here and compared in the next
  // tick.
  coef_t                 k_ff_b;
  coef_t                 k_ff_last_r;
  logic                  k_ff_seen_r;

  assign k_ff_b = coef[CC_K_K_FF][COEF_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_ff_last_r <= '0;
      k_ff_seen_r <= 1'b0;
    end else if (o_done) begin
      k_ff_last_r <= k_ff_b;
      k_ff_seen_r <= 1'b1;
    end
  end

  // Form the integrator preset and move
  // While stopped an integrator is replaced by (1 - k_ff) v-dq. While
  // running it keeps its value and moves by (old - new) k_ff v-dq, which is
  // zero unless the bank swap before this tick changed k_ff.
  logic signed [COEF_W:0] rest_wide;
  logic signed [COEF_W:0] change_wide;
  coef_t                  rest_b;
  coef_t                  change_b;
  coef_t                  keep_b;
  coef_t                  move_b;

  always_comb begin
    rest_wide   = (COEF_W + 1)'(GAIN_ONE) - (COEF_W + 1)'(k_ff_b);
    change_wide = (COEF_W + 1)'(k_ff_last_r) - (COEF_W + 1)'(k_ff_b);
    if (rest_wide > (COEF_W + 1)'(COEF_MAX)) begin
      rest_b = COEF_MAX;
    end else if (rest_wide < (COEF_W + 1)'(COEF_MIN)) begin
      rest_b = COEF_MIN;
    end else begin
      rest_b = rest_wide[COEF_W-1:0];
    end
    if (!k_ff_seen_r) begin
      change_b = '0;
    end else if (change_wide > (COEF_W + 1)'(COEF_MAX)) begin
      change_b = COEF_MAX;
    end else if (change_wide < (COEF_W + 1)'(COEF_MIN)) begin
      change_b = COEF_MIN;
    end else begin
      change_b = change_wide[COEF_W-1:0];
    end
    keep_b = run_r ? GAIN_ONE : '0;
    move_b = run_r ? change_b : rest_b;
  end

  // Negate the filter and grid resistance and the grid reactance
  // Every word is at least -2^17 + 1 in any useful bank, so the saturation
  // only keeps a wrong bank from wrapping.
  coef_t r_ss_b;
  coef_t r_g_b;
  coef_t x_g_b;
  coef_t r_neg_b;
  coef_t rg_neg_b;
  coef_t xg_neg_b;

  assign r_ss_b   = coef[CC_K_R_SS][COEF_W-1:0];
  assign r_g_b    = coef[CC_K_R_G][COEF_W-1:0];
  assign x_g_b    = coef[CC_K_X_G][COEF_W-1:0];
  assign r_neg_b  = (r_ss_b == COEF_MIN) ? COEF_MAX : -r_ss_b;
  assign rg_neg_b = (r_g_b == COEF_MIN) ? COEF_MAX : -r_g_b;
  assign xg_neg_b = (x_g_b == COEF_MIN) ? COEF_MAX : -x_g_b;

  // Register the negated words
  // The negation ripples from the bank port into the operand register and
  // missed the slow corner by 19 ps once hold repair had padded that path.
  // The words change only at an apex, and the cut reads them from its step 9.
  coef_t r_neg_r;
  coef_t rg_neg_r;
  coef_t xg_neg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_neg_r  <= '0;
      rg_neg_r <= '0;
      xg_neg_r <= '0;
    end else begin
      r_neg_r  <= r_neg_b;
      rg_neg_r <= rg_neg_b;
      xg_neg_r <= xg_neg_b;
    end
  end

  // Run the root and divide helper at its fixed cut steps
  // The first divide gives 2^-8 / |Z|^2, which the cut keeps as the
  // admittance scale. The roots take |v*|, |I-| and |i_f| from their
  // squares, and the other divides give VLIM' / |v*| and (IMAX - |I-|) /
  // |i_f|, each 1.0 when the limit does not act.
  logic                         help_start;
  logic                         help_root;
  q_t                           help_num;
  q_t                           help_den;
  logic      [OUTER_HELP_W-1:0] help_result;
  logic                         help_busy;

  step_idx_t                    pc;
  logic                         busy;
  logic                         cut_busy;

  assign cut_busy = busy && cut_run_r;

  always_comb begin
    help_start = 1'b0;
    help_root  = 1'b1;
    help_num   = regs[CC_R_RAD];
    help_den   = Q_W'(help_result);
    if (cut_busy) begin
      unique case (int'(pc))
        CC_CLOCK_ROOT_V: help_start = 1'b1;
        CC_CLOCK_ROOT_I: begin
          help_start = 1'b1;
          help_num   = regs[CC_R_RAD_FEAS];
        end
        CC_CLOCK_ROOT_NEG: begin
          help_start = 1'b1;
          help_num   = regs[CC_R_RAD_NEG];
        end
        CC_CLOCK_DIV_ADM: begin
          help_start = 1'b1;
          help_root  = 1'b0;
          help_num   = q_t'(CC_ADM_NUM);
          help_den   = regs[CC_R_ZSQ];
        end
        CC_CLOCK_DIV_V: begin
          help_start = 1'b1;
          help_root  = 1'b0;
          help_num   = regs[CC_R_VLIM_CUT];
        end
        CC_CLOCK_DIV_I: begin
          help_start = 1'b1;
          help_root  = 1'b0;
          help_num   = regs[CC_R_ILIM];
        end
        default: ;
      endcase
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  imb_outer_divsqrt u_help (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (help_start),
      .i_root  (help_root),
      .i_num   (help_num),
      .i_den   (help_den),
      .o_result(help_result),
      .o_root  (),
      .o_busy  (help_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Form the scale operands from the last divide
  // A divide never returns more than 1.0 (65536), so both fit 18 bits.
  coef_t scale_b;
  coef_t scale_m1_b;

  assign scale_b = coef_t'(help_result[COEF_W-1:0]);
  assign scale_m1_b = scale_b - coef_t'(SCALE_ONE);

  // Form one minus the lag gain
  // The engine takes 0 when neither the cut nor the lag of the last tick
  // acts, so the target then passes exactly. It is also 0 after a tick with
  // the gates off, so that the gate enable starts from the cut of the
  // references of that tick and not from a reference that was in use before
  // the stop.
  localparam int unsigned LAG_W = COEF_W + 2;
  localparam int unsigned LAG_ONE = 1 << CC_LAG_FRAC;

  coef_t                   lag_word;
  logic                    lag_r;
  logic signed [LAG_W-1:0] lag_keep;
  coef_t                   keep_lag_b;

  assign lag_word = coef[CC_K_CUT_LAG][COEF_W-1:0];

  always_comb begin
    lag_keep = LAG_W'(LAG_ONE) - LAG_W'(lag_word);
    if (!run_r || !(volt_cut_r || lag_r)) begin
      keep_lag_b = '0;
    end else if (lag_keep > LAG_W'(COEF_MAX)) begin
      keep_lag_b = COEF_MAX;
    end else begin
      keep_lag_b = lag_keep[COEF_W-1:0];
    end
  end

  // Keep the lag acting while the reference in use is off its target
  // The lag products are the target minus the lagged reference, 2^7 times,
  // so 2^-7 pu is 2^20 there.
  localparam q_t LAG_SPAN = q_t'(1 << 20);

  logic lag_far;

  always_comb begin
    lag_far = ($signed(regs[CC_R_LAG_D]) > LAG_SPAN) || ($signed(regs[CC_R_LAG_D]) < -LAG_SPAN) ||
        ($signed(regs[CC_R_LAG_Q]) > LAG_SPAN) || ($signed(regs[CC_R_LAG_Q]) < -LAG_SPAN);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_r <= 1'b0;
    end else if (cut_busy && pc == step_idx_t'(CC_CUT_STEP_LAG_FLAG)) begin
      lag_r <= volt_cut_r || lag_far;
    end
  end

  // Take the modulator feedback only after a running tick
  q_t   dv_d;
  q_t   dv_q;
  logic sat_seen;
  logic backstop_seen;

  always_comb begin
    dv_d = run_last_r ? i_mod_exp.dv_d_cur : '0;
    dv_q = run_last_r ? i_mod_exp.dv_q_cur : '0;
    sat_seen = run_last_r && i_mod_exp.sat_cur;
    backstop_seen = run_last_r && i_mod_exp.backstop_cur;
  end

  // Pick the references
  q_t ref_pd;
  q_t ref_pq;
  q_t ref_nd;
  q_t ref_nq;

  always_comb begin
    if (host_ref_r) begin
      ref_pd = coef[CC_K_ID_REF];
      ref_pq = coef[CC_K_IQ_REF];
      ref_nd = coef[CC_K_ID_N_REF];
      ref_nq = coef[CC_K_IQ_N_REF];
    end else begin
      ref_pd = i_outer_exp.id_p_ref;
      ref_pq = i_outer_exp.iq_p_ref;
      ref_nd = i_outer_exp.id_n_ref;
      ref_nq = i_outer_exp.iq_n_ref;
    end
  end

  // Assemble the engine inputs
  q_t    [CC_N_A_EXT-1:0] a_ext;
  coef_t [CC_N_B_EXT-1:0] b_ext;

  always_comb begin
    for (int ch = 0; ch < int'(N_CUR); ch++) begin
      a_ext[CC_A_RAW_IGA+ch] = q_t'(i_frame.raw[CH_IGA+ch]);
    end
    a_ext[CC_A_VP_D] = i_sync_exp.vp_d;
    a_ext[CC_A_VP_Q] = i_sync_exp.vp_q;
    a_ext[CC_A_VN_D] = i_sync_exp.vn_d;
    a_ext[CC_A_VN_Q] = i_sync_exp.vn_q;
    a_ext[CC_A_SIN] = q_t'(i_sync_exp.sin_cur) <<< SIN_PAD;
    a_ext[CC_A_REF_PD] = ref_pd;
    a_ext[CC_A_REF_PQ] = ref_pq;
    a_ext[CC_A_REF_ND] = ref_nd;
    a_ext[CC_A_REF_NQ] = ref_nq;
    a_ext[CC_A_DV_D] = dv_d;
    a_ext[CC_A_DV_Q] = dv_q;
    a_ext[CC_A_VP_ALPHA] = i_sync_exp.vp_alpha;
    a_ext[CC_A_VP_BETA] = i_sync_exp.vp_beta;
    a_ext[CC_A_VN_ALPHA] = i_sync_exp.vn_alpha;
    a_ext[CC_A_VN_BETA] = i_sync_exp.vn_beta;
    a_ext[CC_A_VLIM] = i_vlim;
    a_ext[CC_A_IMAX] = i_imax;
    a_ext[CC_A_HELP] = Q_W'(help_result);
    a_ext[CC_A_VN_MAG] = i_sync_exp.vn_mag;
    a_ext[CC_A_DAMP_SHARE] = i_mod_exp.damp_share;
    b_ext[CC_B_MANT] = coef_t'(i_frame.norm.mant);
    b_ext[CC_B_COS] = i_sync_exp.cos_cur;
    b_ext[CC_B_SIN] = i_sync_exp.sin_cur;
    b_ext[CC_B_OMEGA] = omega_b;
    b_ext[CC_B_OMEGA_NEG] = omega_neg_b;
    b_ext[CC_B_KEEP] = keep_b;
    b_ext[CC_B_MOVE] = move_b;
    b_ext[CC_B_SIN_NEG] = sin_neg_b;
    b_ext[CC_B_R_NEG] = r_neg_r;
    b_ext[CC_B_XG_NEG] = xg_neg_r;
    b_ext[CC_B_SCALE] = scale_b;
    b_ext[CC_B_SCALE_M1] = scale_m1_b;
    b_ext[CC_B_KEEP_LAG] = keep_lag_b;
    b_ext[CC_B_RG_NEG] = rg_neg_r;
  end

  // Build the limit pairs
  // The low limit is the bitwise inverse of the high word (-HI - 1 LSB),
  // which saves a 32-bit negator per pair. The link hold is kept within
  // 2^-5 pu below VLIM, and VLIM is never negative, so the band cannot wrap.
  q_t [15:0] lim_lo;
  q_t [15:0] lim_hi;

  always_comb begin
    lim_lo = '0;
    lim_hi = '0;
    lim_hi[CC_LIM_INT] = coef[CC_K_INT_MAX];
    lim_lo[CC_LIM_INT] = ~coef[CC_K_INT_MAX];
    lim_hi[CC_LIM_OUT] = coef[CC_K_OUT_MAX];
    lim_lo[CC_LIM_OUT] = ~coef[CC_K_OUT_MAX];
    lim_hi[CC_LIM_POS] = Q_MAX;
    lim_lo[CC_LIM_LINK] = i_vlim - q_t'(CC_HOLD_BAND);
    lim_hi[CC_LIM_LINK] = i_vlim;
  end

  // Form the integrator conditions
  // An axis integrates while running, unless the compare backstop clipped the
  // last output and the error still pushes the same way as that output. The
  // negative frame also holds in every tick after the radial backstop.
  logic [N_FLAGS-1:0] flags;
  logic [ N_COND-1:0] cond;
  logic               push_dp;
  logic               push_qp;
  logic               push_dn;
  logic               push_qn;

  always_comb begin
    push_dp = (flags[CC_FL_ED_P_NEG] == flags[CC_FL_UD_P_NEG]);
    push_qp = (flags[CC_FL_EQ_P_NEG] == flags[CC_FL_UQ_P_NEG]);
    push_dn = (flags[CC_FL_ED_N_NEG] == flags[CC_FL_UD_N_NEG]);
    push_qn = (flags[CC_FL_EQ_N_NEG] == flags[CC_FL_UQ_N_NEG]);
    cond = '0;
    cond[CC_C_RUN] = run_r;
    cond[CC_C_INT_DP] = run_r && !(sat_seen && push_dp);
    cond[CC_C_INT_QP] = run_r && !(sat_seen && push_qp);
    cond[CC_C_INT_DN] = run_r && !backstop_seen && !(sat_seen && push_dn);
    cond[CC_C_INT_QN] = run_r && !backstop_seen && !(sat_seen && push_qn);
    cond[CC_C_TICKED] = k_ff_seen_r;
    cond[CC_C_STOPPED] = k_ff_seen_r && !run_r;
    cond[CC_C_LAGGING] = volt_cut_r || lag_far;
  end

  // Look up the step in the table of the running schedule
  step_idx_t pc_nxt;
  step_t     step;

  always_comb begin
    step = STEP_NOP;
    if (cut_next) begin
      if (pc_nxt < step_idx_t'(CC_CUT_N_STEPS)) begin
        step = CC_CUT_TABLE[pc_nxt[PC_W-1:0]];
      end
    end else if (pc_nxt < step_idx_t'(CC_N_STEPS)) begin
      step = CC_TABLE[pc_nxt[PC_W-1:0]];
    end
  end

  // Run the engine
  logic             wb;
  logic [IDX_W-1:0] wb_idx;
  q_t               wb_data;
  logic             eng_start;
  logic             eng_done;

  assign eng_start = i_start || cut_apex;
  assign o_done = eng_done && !cut_run_r;

  imb_eng #(
      .N_STEPS  (CC_ENG_STEPS),
      .N_A_EXT  (CC_N_A_EXT),
      .N_B_EXT  (CC_N_B_EXT),
      .N_COEF   (CC_N_COEF),
      .N_REGS   (CC_N_REGS),
      .REG_RESET(CC_REG_RESET)
  ) u_eng (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (eng_start),
      .o_pc       (pc),
      .o_pc_nxt   (pc_nxt),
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
      .o_done     (eng_done)
  );

  imb_eng_check #(
      .N_STEPS(CC_N_STEPS),
      .N_REGS (CC_N_REGS),
      .TABLE  (CC_TABLE)
  ) u_check ();

  imb_eng_check #(
      .N_STEPS(CC_CUT_N_STEPS),
      .N_REGS (CC_N_REGS),
      .TABLE  (CC_CUT_TABLE)
  ) u_check_cut ();

  // Set the valid bits at the export steps
  logic damp_valid_r;
  logic vref_p_valid_r;
  logic vref_n_valid_r;
  logic cut_valid_r;
  logic anchor_valid_r;
  logic cut_wb_cut;
  logic cut_wb_anchor;

  assign cut_wb_cut = cut_busy && wb && pc == step_idx_t'(CC_CUT_STEP_EXPORT_CUT + 2);
  assign cut_wb_anchor = cut_busy && wb && pc == step_idx_t'(CC_CUT_STEP_EXPORT_ANCHOR + 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      damp_valid_r   <= 1'b0;
      vref_p_valid_r <= 1'b0;
      vref_n_valid_r <= 1'b0;
    end else if (i_start) begin
      damp_valid_r   <= 1'b0;
      vref_p_valid_r <= 1'b0;
      vref_n_valid_r <= 1'b0;
    end else if (wb && !cut_run_r) begin
      damp_valid_r   <= damp_valid_r || (wb_idx == IDX_W'(CC_R_DAMP_BETA));
      vref_p_valid_r <= vref_p_valid_r || (wb_idx == IDX_W'(CC_R_VREF_PQ));
      vref_n_valid_r <= vref_n_valid_r || (wb_idx == IDX_W'(CC_R_VREF_NQ));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_valid_r    <= 1'b0;
      anchor_valid_r <= 1'b0;
    end else if (cut_apex) begin
      cut_valid_r    <= 1'b0;
      anchor_valid_r <= 1'b0;
    end else begin
      cut_valid_r    <= cut_valid_r || cut_wb_cut;
      anchor_valid_r <= anchor_valid_r || cut_wb_anchor;
    end
  end

  // Flag the current limit winning over the voltage limit
  // The scaling steps read the divide of the voltage limit and the bounding
  // steps the divide of the current limit. Each is below 1.0 exactly when
  // its limit acts, and the flag needs both.
  logic cut_ilim_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      volt_cut_r <= 1'b0;
      cut_ilim_r <= 1'b0;
    end else if (cut_apex) begin
      volt_cut_r <= 1'b0;
      cut_ilim_r <= 1'b0;
    end else if (cut_busy && pc == step_idx_t'(CC_CUT_STEP_VOLT_FLAG)) begin
      volt_cut_r <= (int'(help_result) < int'(SCALE_ONE));
    end else if (cut_busy && pc == step_idx_t'(CC_CUT_STEP_BOUND_D)) begin
      cut_ilim_r <= volt_cut_r && (int'(help_result) < int'(SCALE_ONE));
    end
  end

  // Drive the exports from the register file
  always_comb begin
    o_exp = '0;
    o_exp.vref_pd = regs[CC_R_VREF_PD];
    o_exp.vref_pq = regs[CC_R_VREF_PQ];
    o_exp.vref_nd = regs[CC_R_VREF_ND];
    o_exp.vref_nq = regs[CC_R_VREF_NQ];
    o_exp.vbase_nd = regs[CC_R_VBASE_ND];
    o_exp.vbase_nq = regs[CC_R_VBASE_NQ];
    o_exp.damp_alpha = regs[CC_R_DAMP_ALPHA];
    o_exp.damp_beta = regs[CC_R_DAMP_BETA];
    o_exp.id_p = regs[CC_R_ID_P];
    o_exp.iq_p = regs[CC_R_IQ_P];
    o_exp.id_n = regs[CC_R_ID_N];
    o_exp.iq_n = regs[CC_R_IQ_N];
    o_exp.id_n_filt = regs[CC_R_FILT_ID_N];
    o_exp.iq_n_filt = regs[CC_R_FILT_IQ_N];
    o_exp.idq_valid = vref_p_valid_r;
    o_exp.vref_p_valid = vref_p_valid_r;
    o_exp.vref_n_valid = vref_n_valid_r;
    o_exp.damp_valid = damp_valid_r;
    o_exp.cut_d = regs[CC_R_CUT_D];
    o_exp.cut_q = regs[CC_R_CUT_Q];
    o_exp.cut_d_act = (regs[CC_R_CUT_D] != '0);
    o_exp.cut_q_act = (regs[CC_R_CUT_Q] != '0);
    o_exp.cut_ilim = cut_ilim_r;
    o_exp.cut_valid = cut_valid_r;
    o_exp.cut_tick = i_outer_exp.ref_tick;
    o_exp.anchor_d = regs[CC_R_ANCHOR_D];
    o_exp.anchor_q = regs[CC_R_ANCHOR_Q];
    o_exp.anchor_valid = anchor_valid_r;
  end

  always_comb begin
    for (int ch = 0; ch < int'(N_CUR); ch++) begin
      o_norm[ch] = regs[CC_R_NORM_IGA+ch];
    end
  end

`ifndef SYNTHESIS
  // Mark the read stage of the steps that take other units' results
  function automatic bit at_step(int unsigned first, int unsigned last);
    return busy && !cut_run_r && int'(pc) >= first && int'(pc) <= last;
  endfunction

  function automatic step_t running_step();
    if (!busy) begin
      return STEP_NOP;
    end else if (cut_run_r) begin
      return (int'(pc) < int'(CC_CUT_N_STEPS)) ? CC_CUT_TABLE[pc[PC_W-1:0]] : STEP_NOP;
    end
    return (int'(pc) < int'(CC_N_STEPS)) ? CC_TABLE[pc[PC_W-1:0]] : STEP_NOP;
  endfunction

  // Only the operand fields of the step are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit reads_a(int unsigned index);
    step_t now;
    now = running_step();
    return now.mac && now.a_src == A_EXT && int'(now.a_idx) == index;
  endfunction

  function automatic bit reads_b(int unsigned index);
    step_t now;
    now = running_step();
    return now.mac && now.b_src == B_EXT && int'(now.b_idx) == index;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic read_trig;
  logic read_omega;
  logic read_vp;
  logic read_vn;
  logic read_vab;
  logic read_dv;
  logic read_limit;
  logic read_outer;
  logic read_vlim;
  logic read_mag;
  logic read_before;

  always_comb begin
    read_trig = reads_a(CC_A_SIN) || reads_b(CC_B_COS) || reads_b(CC_B_SIN) ||
        reads_b(CC_B_SIN_NEG);
    read_omega = reads_b(CC_B_OMEGA) || reads_b(CC_B_OMEGA_NEG);
    read_vab = reads_a(CC_A_VP_ALPHA) || reads_a(CC_A_VP_BETA) || reads_a(CC_A_VN_ALPHA) ||
        reads_a(CC_A_VN_BETA);
    read_vp = reads_a(CC_A_VP_D) || reads_a(CC_A_VP_Q);
    read_vn = reads_a(CC_A_VN_D) || reads_a(CC_A_VN_Q);
    read_dv = reads_a(CC_A_DV_D) || reads_a(CC_A_DV_Q);
    read_limit = read_dv || at_step(CC_STEP_INT_DP, CC_STEP_INT_DP) ||
        at_step(CC_STEP_INT_QP, CC_STEP_INT_QP) || at_step(CC_STEP_INT_DN, CC_STEP_INT_DN) ||
        at_step(CC_STEP_INT_QN, CC_STEP_INT_QN);
    read_outer = !host_ref_r && (reads_a(CC_A_REF_PD) || reads_a(CC_A_REF_PQ) ||
                                 reads_a(CC_A_REF_ND) || reads_a(CC_A_REF_NQ));
    read_vlim = reads_a(CC_A_VLIM);
    read_mag = reads_a(CC_A_VN_MAG);
    // The cut reads v+dq, |v-dq| and VLIM of the tick before, which are valid
    // once a tick has run since reset.
    read_before = cut_run_r && !k_ff_seen_r;
  end

  // Keep the step of each write-back, because the read stage is idle when
  // the last steps write
  step_idx_t read_d1;
  step_idx_t wb_step;

  always_ff @(posedge i_clk) begin
    read_d1 <= pc;
    wb_step <= read_d1;
  end

  // Check cross-unit reads in the read stage of each step
  a_trig_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_trig |-> i_sync_exp.trig_cur_valid)
  else $error("imb_cc: sin and cos read at step %0d while not valid", pc);

  a_omega_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_omega |-> i_sync_exp.omega_cur_valid)
  else $error("imb_cc: decoupling at step %0d without valid omega", pc);

  a_vp_dq_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_vp && !read_before |-> i_sync_exp.vp_dq_valid)
  else $error("imb_cc: v+dq read at step %0d while not valid", pc);

  a_mag_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_mag && !read_before |-> i_sync_exp.mag_valid)
  else $error("imb_cc: |v-dq| read at step %0d while not valid", pc);

  a_vn_dq_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_vn |-> i_sync_exp.vn_dq_valid)
  else $error("imb_cc: feedforward at step %0d without valid v-dq", pc);

  a_v_ab_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_vab |-> i_sync_exp.v_ab_valid)
  else $error("imb_cc: damping at step %0d without valid sequences", pc);

  a_limit_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_limit |-> i_mod_exp.limit_cur_valid)
  else $error("imb_cc: modulator limit read at step %0d while not valid", pc);

  a_vlim_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_vlim && !read_before |-> i_vlim_valid)
  else $error("imb_cc: linear range read at step %0d while not valid", pc);

  // The registered negations equal the bank wherever a step reads them
  a_neg_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (reads_b(
      CC_B_R_NEG
  ) || reads_b(
      CC_B_RG_NEG
  ) || reads_b(
      CC_B_XG_NEG
  )) |-> (r_neg_r == r_neg_b && rg_neg_r == rg_neg_b && xg_neg_r == xg_neg_b))
  else $error("imb_cc: negated bank word read at step %0d before it was registered", pc);

  // The helper is idle whenever an operation starts
  a_help_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) help_start |-> !help_busy)
  else $error("imb_cc: helper started at step %0d while busy", pc);

  // The cut and the frame schedule never overlap
  a_frame_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy)
  else $error("imb_cc: frame strobe while the cut or the last frame is running");

  a_apex_after_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apex |-> !busy)
  else $error("imb_cc: apex while the frame schedule is running");

  // The cut and the anchor are exported by their own steps only
  a_cut_export_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && (wb_idx == IDX_W'(CC_R_CUT_Q) || wb_idx == IDX_W'(CC_R_CUT_D)) |-> cut_run_r)
  else $error("imb_cc: cut written off the cut schedule");

  a_anchor_export_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && (wb_idx == IDX_W'(CC_R_ANCHOR_D) || wb_idx == IDX_W'(CC_R_ANCHOR_Q)) |-> cut_run_r
    && !anchor_valid_r)
  else $error("imb_cc: anchor written while valid or off the cut schedule");

  a_outer_ref_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_outer |-> i_outer_exp.ref_cur_valid)
  else $error("imb_cc: outer reference read at step %0d while not valid", pc);

  // Keep the feasible limit of each cut and the states it was built from
  // VLIM' may exceed the VLIM+ that imb_mod applies in the tick of the cut by
  // the fall of VLIM below the link hold and by the lag of both filters
  // behind the shares that imb_mod took in that tick.
  longint vlim_cut_seen;
  longint hold_seen;
  longint vn_filt_seen;
  longint damp_filt_seen;
  bit     vlim_armed;
  bit     vlim_kept;
  longint vlim_allowed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vlim_armed <= 1'b0;
      vlim_kept  <= 1'b0;
    end else begin
      if (cut_busy && wb && pc == step_idx_t'(CC_CUT_STEP_VLIM_CUT + 2)) begin
        vlim_cut_seen <= longint'($signed(wb_data));
        hold_seen <= longint'($signed(regs[CC_R_LINK_HOLD]));
        vn_filt_seen <= longint'($signed(regs[CC_R_VN_FILT]));
        damp_filt_seen <= longint'($signed(regs[CC_R_DAMP_HOLD]));
        vlim_kept <= k_ff_seen_r;
      end
      if (cut_apex) begin
        vlim_armed <= 1'b0;
      end else if (i_start) begin
        vlim_armed <= vlim_kept;
      end
    end
  end

  function automatic longint excess(longint value, longint limit);
    return (value > limit) ? value - limit : 0;
  endfunction

  always_comb begin
    vlim_allowed = longint'($signed(i_mod_exp.vlim_pos)) +
        excess(hold_seen, longint'($signed(i_vlim))) +
        excess(longint'($signed(i_mod_exp.vn_share)), vn_filt_seen) +
        excess(longint'($signed(i_mod_exp.damp_share)), damp_filt_seen);
  end

  a_vlim_cut_reachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cut_apex && vlim_armed |-> vlim_cut_seen <= vlim_allowed)
  else $error("imb_cc: VLIM' %0d above the allowance %0d", vlim_cut_seen, vlim_allowed);

  // Outputs stay inside the output clamp
  a_vref_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && (wb_idx == IDX_W'(CC_R_VREF_PD) || wb_idx == IDX_W'(CC_R_VREF_PQ)
           || wb_idx == IDX_W'(CC_R_VREF_ND) || wb_idx == IDX_W'(CC_R_VREF_NQ))
    |-> wb_data <= coef[CC_K_OUT_MAX] && wb_data >= ~coef[CC_K_OUT_MAX])
  else $error("imb_cc: output %0d outside its clamp", wb_idx);

  a_vbase_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && !cut_run_r
    && (pc == step_idx_t'(CC_STEP_VBASE_ND + 2) || pc == step_idx_t'(CC_STEP_EXPORT_VBASE_N + 2))
    |-> wb_data <= coef[CC_K_OUT_MAX] && wb_data >= ~coef[CC_K_OUT_MAX])
  else $error("imb_cc: negative-sequence base outside the output clamp");

  // Export registers are written by their export steps only
  a_damp_export_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && wb_idx == IDX_W'(CC_R_DAMP_BETA)
    |-> !cut_run_r && pc == step_idx_t'(CC_STEP_EXPORT_DAMP + 2))
  else $error("imb_cc: damping written off its export step");

  a_vref_p_export_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && wb_idx == IDX_W'(CC_R_VREF_PQ)
    |-> !cut_run_r && wb_step == step_idx_t'(CC_STEP_EXPORT_VREF_P))
  else $error("imb_cc: vref+ written off its export step");

  a_vref_n_export_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && wb_idx == IDX_W'(CC_R_VREF_NQ)
    |-> !cut_run_r && pc == step_idx_t'(CC_STEP_EXPORT_VREF_N + 2))
  else $error("imb_cc: vref- written off its export step");

  // Integration steps never write while stopped
  a_no_integration_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb && !cut_run_r
    && (pc == step_idx_t'(CC_STEP_INT_DP + 2) || pc == step_idx_t'(CC_STEP_INT_QP + 2)
        || pc == step_idx_t'(CC_STEP_INT_DN + 2) || pc == step_idx_t'(CC_STEP_INT_QN + 2))
    |-> run_r)
  else $error("imb_cc: integrator step %0d written with run low", pc - 2);

  // The negative frame holds after the radial backstop
  a_negative_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    backstop_seen && !cut_run_r && (pc == step_idx_t'(CC_STEP_INT_DN + 2)
                      || pc == step_idx_t'(CC_STEP_INT_QN + 2)) |-> !wb)
  else $error("imb_cc: negative integrator written after the radial backstop");
`endif

endmodule
