// Modulator
module imb_mod
  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    // Only the raw words of the DC and converter-current channels are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t              i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_run,
    input  cnt_t                i_t_half,
    input  mod_coef_t           i_coef,
    // The modulation angle of imb_sync and the voltage references of imb_cc
    // are the only fields read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sync_exp_t           i_sync_exp,
    input  cc_exp_t             i_cc_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                o_cordic_req,
    output cordic_mode_e        o_cordic_mode,
    output q_t                  o_cordic_x,
    output q_t                  o_cordic_y,
    output q_t                  o_cordic_z,
    input  logic                i_cordic_valid,
    input  cordic_owner_e       i_cordic_owner,
    input  q_t                  i_cordic_x,
    input  q_t                  i_cordic_y,
    input  q_t                  i_cordic_z,
    output mod_exp_t            o_exp,
    output dc_exp_t             o_dc_exp,
    output q_t                  o_vlim,
    output logic                o_vlim_valid,
    output logic                o_shadow_req,
    output shadow_t             o_shadow,
    output logic                o_cmp_sat,
    output q_t            [1:0] o_norm,
    output logic                o_done
);

  localparam int unsigned CLOCK_MAX = (1 << STEP_W) - 1;
  localparam int unsigned SHADOW_CLOCK = MOD_STEP_SHADOW + 3;
  localparam int unsigned SHADOW_CLOCK_MAX = 455;
  localparam int unsigned EXPORT_CLOCK = MOD_N_STEPS + 3;
  localparam coef_t SIGN_PLUS = 18'sd1;
  localparam coef_t SIGN_MINUS = -18'sd1;
  localparam coef_t QUOT_ONE = 18'sd65536;

  // Find the slot clocks of this unit
  localparam int unsigned CLOCK_RECIP_P = int'(CORDIC_SLOTS[MOD_SLOT_RECIP_P].offset);
  localparam int unsigned CLOCK_RECIP_N = int'(CORDIC_SLOTS[MOD_SLOT_RECIP_N].offset);
  localparam int unsigned CLOCK_VEC_NEG = int'(CORDIC_SLOTS[MOD_SLOT_VEC_NEG].offset);
  localparam int unsigned CLOCK_VEC = int'(CORDIC_SLOTS[MOD_SLOT_VEC].offset);
  localparam int unsigned CLOCK_ROT = int'(CORDIC_SLOTS[MOD_SLOT_ROT].offset);

  // Check that a step reads a CORDIC result while the CORDIC still holds it
  function automatic bit holds_result(int unsigned slot, int unsigned step);
    int unsigned first;
    int unsigned last;
    first = int'(CORDIC_SLOTS[slot].offset) + CORDIC_LAT;
    last  = (slot + 1 < N_SLOTS) ? int'(CORDIC_SLOTS[slot+1].offset) + CORDIC_LAT : CLOCK_MAX;
    return (step + 1 >= first) && (step + 1 < last);
  endfunction

  // Check that a step reads an operand only where the schedule means it
  function automatic bit named(int unsigned step, int unsigned first, int unsigned last);
    return step >= first && step <= last;
  endfunction

  // Check that every read of a CORDIC result, a helper result or a cc export
  // sits at a named step
  function automatic bit reads_at_named_steps();
    int unsigned index;
    bit anchor;
    bit request;
    bit segment;
    bit negative;
    for (int unsigned k = 0; k < MOD_N_STEPS; k++) begin
      index = int'(MOD_TABLE[k].a_idx);
      if (MOD_TABLE[k].mac && MOD_TABLE[k].a_src == A_EXT) begin
        if ((index == MOD_A_CORDIC_X || index == MOD_A_CORDIC_Y || index == MOD_A_CORDIC_Z)
            && !(k == MOD_STEP_RECIP_P || k == MOD_STEP_RECIP_N || k == MOD_STEP_MAG_NEG
                 || k == MOD_STEP_VN_SHARE || k == MOD_STEP_MAG || k == MOD_STEP_ROT_X
                 || k == MOD_STEP_ROT_Y)) begin
          return 1'b0;
        end
        if (index == MOD_A_RESULT && !(k == MOD_STEP_MAG_A || k == MOD_STEP_SCALED
                                       || k == MOD_STEP_ROOT || k == MOD_STEP_LIMIT)) begin
          return 1'b0;
        end
        anchor = (index == MOD_A_ANCHOR_D || index == MOD_A_ANCHOR_Q);
        if (anchor && !named(k, MOD_STEP_ANCHOR_D, MOD_STEP_ANCHOR_Q)) begin
          return 1'b0;
        end
        request = (index == MOD_A_VREF_PD || index == MOD_A_VREF_PQ);
        segment = named(k, MOD_STEP_SEG_FIRST, MOD_STEP_SEG_FIRST + 2);
        if (request && !segment && !named(k, MOD_STEP_T_FIRST, MOD_STEP_T_FIRST + 2)) begin
          return 1'b0;
        end
        if (index == MOD_A_DAMP_BOUND && !(k == MOD_STEP_MAG_NEG + 1 || k == MOD_STEP_DAMP_SHARE)) begin
          return 1'b0;
        end
        negative = (index == MOD_A_VREF_ND || index == MOD_A_VREF_NQ);
        if (negative && !named(k, MOD_STEP_PARK_N_FIRST, MOD_STEP_PARK_N_LAST)) begin
          return 1'b0;
        end
        if ((index == MOD_A_DAMP_ALPHA || index == MOD_A_DAMP_BETA)
            && !(k == MOD_STEP_ALPHA_REST || k == MOD_STEP_BETA_REST)) begin
          return 1'b0;
        end
      end
      index = int'(MOD_TABLE[k].b_idx);
      if (MOD_TABLE[k].mac && MOD_TABLE[k].b_src == B_EXT) begin
        if (index == MOD_B_QUOT && !named(k, MOD_STEP_SCALE_FIRST, MOD_STEP_SCALE_LAST)) begin
          return 1'b0;
        end
        if (index == MOD_B_QUOT_LESS_ONE && !named(k, MOD_STEP_T_FIRST, MOD_STEP_DV_Q)) begin
          return 1'b0;
        end
        if (index == MOD_B_SIGN_NB && k != MOD_STEP_W) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Check the schedule against the slots, the other units, the helper and the budget
  localparam bit BUDGET_OK = (MOD_STEP_SHADOW == MOD_STEP_CMP_C + 1)
      && (MOD_N_STEPS > MOD_STEP_SHADOW) && (SHADOW_CLOCK <= SHADOW_CLOCK_MAX);
  localparam bit EXPORTS_OK = (MOD_STEP_SEG_FIRST >= CC_STEP_EXPORT_VREF_P + 3)
      && (MOD_STEP_PARK_N_FIRST >= CC_STEP_EXPORT_VREF_N + 3)
      && (CLOCK_VEC_NEG >= CC_STEP_EXPORT_VREF_N + 4) && (CLOCK_VEC_NEG >= CC_STEP_EXPORT_VBASE_N + 4)
      && (MOD_STEP_MAG_NEG >= CC_STEP_EXPORT_DAMP + 3)
      && (MOD_STEP_ALPHA_REST >= CC_STEP_EXPORT_DAMP + 3);
  localparam bit REQUESTS_OK = (CLOCK_RECIP_P >= MOD_STEP_VP + 4)
      && (CLOCK_RECIP_N >= MOD_STEP_VN + 4) && (CLOCK_VEC >= MOD_STEP_BETA + 4);
  localparam bit SLOTS_OK = (CORDIC_SLOTS[MOD_SLOT_VEC_NEG].owner == OWN_MOD)
      && (CORDIC_SLOTS[MOD_SLOT_VEC_NEG].mode == CORDIC_VEC)
      && (CORDIC_SLOTS[MOD_SLOT_VEC].owner == OWN_MOD)
      && (CORDIC_SLOTS[MOD_SLOT_VEC].mode == CORDIC_VEC)
      && (CORDIC_SLOTS[MOD_SLOT_ROT].owner == OWN_MOD)
      && (CORDIC_SLOTS[MOD_SLOT_ROT].mode == CORDIC_ROT) && (MOD_SLOT_ROT == MOD_SLOT_VEC + 1);
  localparam bit HELPER_OK = (MOD_CLOCK_ROOT_ANCHOR == MOD_STEP_RAD + 4)
      && (MOD_STEP_RAD >= MOD_STEP_ANCHOR_Q + 3)
      && (MOD_CLOCK_DIV_SCALE >= MOD_CLOCK_ROOT_ANCHOR + MOD_ROOT_CLOCKS + 1)
      && (MOD_CLOCK_DIV_SCALE >= MOD_STEP_VLIM_POS + 4)
      && (MOD_STEP_MAG_A + 1 == MOD_CLOCK_DIV_SCALE) && (MOD_STEP_C < MOD_STEP_SEG_FIRST)
      && (MOD_STEP_DISC >= MOD_STEP_C + 3)
      && (MOD_STEP_SCALE_FIRST + 1 >= MOD_CLOCK_DIV_SCALE + MOD_DIV_CLOCKS + 1)
      && (MOD_STEP_SCALED > MOD_STEP_SCALE_LAST) && (MOD_STEP_SCALED + 1 <= MOD_CLOCK_ROOT_SEG)
      && (MOD_CLOCK_ROOT_SEG == MOD_STEP_DISC + 4)
      && (MOD_CLOCK_ROOT_SEG >= MOD_CLOCK_DIV_SCALE + MOD_DIV_CLOCKS + 1)
      && (MOD_STEP_ROOT + 1 >= MOD_CLOCK_ROOT_SEG + MOD_ROOT_CLOCKS + 1)
      && (MOD_CLOCK_DIV_SEG == MOD_STEP_W + 4) && (MOD_STEP_W == MOD_STEP_ROOT + 1)
      && (MOD_STEP_T_FIRST + 1 >= MOD_CLOCK_DIV_SEG + MOD_DIV_CLOCKS + 1)
      && (MOD_STEP_DISC >= MOD_STEP_SCALE_LAST + 3);
  localparam bit RECIP_P_HELD = holds_result(MOD_SLOT_RECIP_P, MOD_STEP_RECIP_P);
  localparam bit RECIP_N_HELD = holds_result(MOD_SLOT_RECIP_N, MOD_STEP_RECIP_N);
  localparam bit MAG_NEG_HELD = holds_result(MOD_SLOT_VEC_NEG, MOD_STEP_MAG_NEG);
  localparam bit SHARE_HELD = holds_result(MOD_SLOT_VEC_NEG, MOD_STEP_VN_SHARE);
  localparam bit MAG_HELD = holds_result(MOD_SLOT_VEC, MOD_STEP_MAG);
  localparam bit ANGLE_HELD = holds_result(MOD_SLOT_VEC, CLOCK_ROT - 1);
  localparam bit ROT_X_HELD = holds_result(MOD_SLOT_ROT, MOD_STEP_ROT_X);
  localparam bit ROT_Y_HELD = holds_result(MOD_SLOT_ROT, MOD_STEP_ROT_Y);
  localparam bit READS_NAMED = reads_at_named_steps();
  localparam bit SCHEDULE_OK = READS_NAMED && BUDGET_OK && EXPORTS_OK && REQUESTS_OK && SLOTS_OK
      && HELPER_OK && RECIP_P_HELD && RECIP_N_HELD && MAG_NEG_HELD && SHARE_HELD && MAG_HELD
      && ANGLE_HELD && ROT_X_HELD && ROT_Y_HELD;

  if (!SCHEDULE_OK) begin : g_bad_schedule
    $fatal(1, "imb_mod: schedule does not fit the slots, the helper, the cc exports or the budget");
  end

  // Latch run and the half period for the tick
  logic run_r;
  cnt_t t_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      t_half_r <= '0;
    end else if (i_start) begin
      run_r <= i_run;
      t_half_r <= i_t_half;
    end
  end

  // Count clocks after the frame strobe
  step_idx_t tick_clock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_clock_r <= step_idx_t'(CLOCK_MAX);
    end else if (i_start) begin
      tick_clock_r <= step_idx_t'(1);
    end else if (tick_clock_r != step_idx_t'(CLOCK_MAX)) begin
      tick_clock_r <= tick_clock_r + 1'b1;
    end
  end

  // Show the engine state to the side logic
  q_t [MOD_N_REGS-1:0] regs;
  logic [N_FLAGS-1:0] flags;

  // Request the CORDIC in the slots of this unit
  always_comb begin
    o_cordic_req = 1'b0;
    o_cordic_mode = CORDIC_LIN;
    o_cordic_x = regs[MOD_R_VP];
    o_cordic_y = MOD_RECIP_DIVIDEND;
    o_cordic_z = '0;
    unique case (int'(tick_clock_r))
      CLOCK_RECIP_P: begin
        o_cordic_req = 1'b1;
      end
      CLOCK_RECIP_N: begin
        o_cordic_req = 1'b1;
        o_cordic_x   = regs[MOD_R_VN];
        o_cordic_y   = -MOD_RECIP_DIVIDEND;
      end
      CLOCK_VEC_NEG: begin
        o_cordic_req = 1'b1;
        o_cordic_mode = CORDIC_VEC;
        o_cordic_x = i_cc_exp.vbase_nd;
        o_cordic_y = i_cc_exp.vbase_nq;
      end
      CLOCK_VEC: begin
        o_cordic_req = 1'b1;
        o_cordic_mode = CORDIC_VEC;
        o_cordic_x = regs[MOD_R_VALPHA];
        o_cordic_y = regs[MOD_R_VBETA];
      end
      CLOCK_ROT: begin
        o_cordic_req = 1'b1;
        o_cordic_mode = CORDIC_ROT;
        o_cordic_x = regs[MOD_R_VLIM];
        o_cordic_y = '0;
        o_cordic_z = i_cordic_z;
      end
      default: ;
    endcase
  end

  // Pick the largest and smallest phase voltage
  q_t phase_max;
  q_t phase_min;
  q_t max_ab;
  q_t min_ab;

  always_comb begin
    max_ab = (regs[MOD_R_VALPHA] >= regs[MOD_R_VB]) ? regs[MOD_R_VALPHA] : regs[MOD_R_VB];
    min_ab = (regs[MOD_R_VALPHA] < regs[MOD_R_VB]) ? regs[MOD_R_VALPHA] : regs[MOD_R_VB];
    phase_max = (max_ab >= regs[MOD_R_VC]) ? max_ab : regs[MOD_R_VC];
    phase_min = (min_ab < regs[MOD_R_VC]) ? min_ab : regs[MOD_R_VC];
  end

  // Unpack the bank by word
  logic [MOD_BANK_WORDS-1:0][31:0] coef_words;
  q_t   [    MOD_N_COEF-1:0]       coef;

  assign coef_words = i_coef;

  always_comb begin
    for (int word = 0; word < int'(MOD_N_COEF); word++) begin
      coef[word] = coef_words[word];
    end
  end

  // Start the roots and divides of the segment
  // The first divide takes the anchor magnitude straight from the helper
  // result. The second picks c / w or w / |d|^2 by the sign of b, which is the
  // form without a difference of two near-equal terms, and takes all three in
  // Q10.22.
  q_t   damp_bound;
  q_t   result;
  logic root_start;
  logic divide_start;
  logic b_positive;
  q_t   num;
  q_t   den;
  /* verilator lint_off UNUSEDSIGNAL */
  // Busy is observed by the assertions only.
  logic help_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    root_start = (int'(tick_clock_r) == MOD_CLOCK_ROOT_ANCHOR)
        || (int'(tick_clock_r) == MOD_CLOCK_ROOT_SEG);
    divide_start = (int'(tick_clock_r) == MOD_CLOCK_DIV_SCALE)
        || (int'(tick_clock_r) == MOD_CLOCK_DIV_SEG);
    b_positive = regs[MOD_R_NB][Q_W-1];
    if (int'(tick_clock_r) == MOD_CLOCK_ROOT_ANCHOR) begin
      num = regs[MOD_R_RAD];
      den = '0;
    end else if (int'(tick_clock_r) == MOD_CLOCK_DIV_SCALE) begin
      num = regs[MOD_R_VLIM_POS];
      den = result;
    end else if (int'(tick_clock_r) == MOD_CLOCK_ROOT_SEG) begin
      num = regs[MOD_R_DISC];
      den = '0;
    end else if (b_positive) begin
      num = regs[MOD_R_C] >>> 6;
      den = regs[MOD_R_W];
    end else begin
      num = regs[MOD_R_W];
      den = regs[MOD_R_SEG_SQ];
    end
  end

  imb_mod_limit u_limit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_damp_alpha(i_cc_exp.damp_alpha),
      .i_damp_beta (i_cc_exp.damp_beta),
      .i_root      (root_start),
      .i_divide    (divide_start),
      .i_num       (num),
      .i_den       (den),
      .o_damp_bound(damp_bound),
      .o_result    (result),
      .o_busy      (help_busy)
  );

  // Assemble the engine inputs
  q_t    [MOD_N_A_EXT-1:0] a_ext;
  coef_t [MOD_N_B_EXT-1:0] b_ext;

  always_comb begin
    a_ext[MOD_A_RAW_VP] = q_t'(i_frame.raw[CH_VP]);
    a_ext[MOD_A_RAW_VN] = q_t'(i_frame.raw[CH_VN]);
    a_ext[MOD_A_CORDIC_X] = i_cordic_x;
    a_ext[MOD_A_CORDIC_Y] = i_cordic_y;
    a_ext[MOD_A_CORDIC_Z] = i_cordic_z;
    a_ext[MOD_A_VREF_PD] = i_cc_exp.vref_pd;
    a_ext[MOD_A_VREF_PQ] = i_cc_exp.vref_pq;
    a_ext[MOD_A_VREF_ND] = i_cc_exp.vref_nd;
    a_ext[MOD_A_VREF_NQ] = i_cc_exp.vref_nq;
    a_ext[MOD_A_DAMP_ALPHA] = i_cc_exp.damp_alpha;
    a_ext[MOD_A_DAMP_BETA] = i_cc_exp.damp_beta;
    a_ext[MOD_A_MAX] = phase_max;
    a_ext[MOD_A_MIN] = phase_min;
    a_ext[MOD_A_RAW_ICA] = q_t'(i_frame.raw[CH_ICA]);
    a_ext[MOD_A_RAW_ICB] = q_t'(i_frame.raw[CH_ICB]);
    a_ext[MOD_A_RAW_ICC] = q_t'(i_frame.raw[CH_ICC]);
    a_ext[MOD_A_DAMP_BOUND] = damp_bound;
    a_ext[MOD_A_ANCHOR_D] = i_cc_exp.anchor_d;
    a_ext[MOD_A_ANCHOR_Q] = i_cc_exp.anchor_q;
    a_ext[MOD_A_RESULT] = result;
    b_ext[MOD_B_MANT] = coef_t'(i_frame.norm.mant);
    b_ext[MOD_B_COS] = i_sync_exp.cos_mod_cur;
    b_ext[MOD_B_SIN] = i_sync_exp.sin_mod_cur;
    b_ext[MOD_B_SIN_NEG] = -i_sync_exp.sin_mod_cur;
    b_ext[MOD_B_T_HALF] = coef_t'({2'b00, t_half_r});
    b_ext[MOD_B_SIGN_A] = regs[MOD_R_LEVEL_A][Q_W-1] ? SIGN_PLUS : SIGN_MINUS;
    b_ext[MOD_B_SIGN_B] = regs[MOD_R_LEVEL_B][Q_W-1] ? SIGN_PLUS : SIGN_MINUS;
    b_ext[MOD_B_SIGN_C] = regs[MOD_R_LEVEL_C][Q_W-1] ? SIGN_PLUS : SIGN_MINUS;
    b_ext[MOD_B_QUOT] = result[COEF_W-1:0];
    b_ext[MOD_B_QUOT_LESS_ONE] = result[COEF_W-1:0] - QUOT_ONE;
    b_ext[MOD_B_SIGN_NB] = regs[MOD_R_NB][Q_W-1] ? SIGN_MINUS : SIGN_PLUS;
  end

  // Drive the limit pairs
  q_t [15:0] lim_lo;
  q_t [15:0] lim_hi;

  always_comb begin
    lim_lo = '0;
    lim_hi = '0;
    lim_hi[MOD_LIM_POS] = {1'b0, {(Q_W - 1) {1'b1}}};
    lim_hi[MOD_LIM_VEC] = regs[MOD_R_VLIM];
    lim_lo[MOD_LIM_ZERO] = regs[MOD_R_Z_LO];
    lim_hi[MOD_LIM_ZERO] = regs[MOD_R_Z_HI];
    lim_hi[MOD_LIM_CMP] = q_t'({16'd0, t_half_r});
    lim_lo[MOD_LIM_UNIT] = MOD_UNIT_LOW;
    lim_hi[MOD_LIM_UNIT] = {1'b0, {(Q_W - 1) {1'b1}}};
  end

  // Drive the unit conditions
  logic [N_COND-1:0] cond;

  always_comb begin
    cond = '0;
    cond[MOD_C_RUN] = run_r;
    cond[MOD_C_NEG_A] = regs[MOD_R_PHASE_A][Q_W-1];
    cond[MOD_C_NEG_B] = regs[MOD_R_PHASE_B][Q_W-1];
    cond[MOD_C_NEG_C] = regs[MOD_R_PHASE_C][Q_W-1];
  end

  // Look up the step
  localparam int unsigned PC_W = $clog2(MOD_N_STEPS);

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the lookup reads the step index, and it reads the next one.
  step_idx_t pc;
  /* verilator lint_on UNUSEDSIGNAL */
  step_idx_t pc_nxt;
  step_t     step;

  always_comb begin
    step = STEP_NOP;
    if (pc_nxt < step_idx_t'(MOD_N_STEPS)) begin
      step = MOD_TABLE[pc_nxt[PC_W-1:0]];
    end
  end

  // Run the engine
  /* verilator lint_off UNUSEDSIGNAL */
  // The write-back port and busy are observed by the assertions only.
  logic             wb;
  logic [IDX_W-1:0] wb_idx;
  q_t               wb_data;
  logic             busy;
  /* verilator lint_on UNUSEDSIGNAL */

  imb_eng #(
      .N_STEPS  (MOD_N_STEPS),
      .N_A_EXT  (MOD_N_A_EXT),
      .N_B_EXT  (MOD_N_B_EXT),
      .N_COEF   (MOD_N_COEF),
      .N_REGS   (MOD_N_REGS),
      .REG_RESET(MOD_REG_RESET)
  ) u_eng (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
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
      .o_done     (o_done)
  );

  imb_eng_check #(
      .N_STEPS(MOD_N_STEPS),
      .N_REGS (MOD_N_REGS),
      .TABLE  (MOD_TABLE)
  ) u_check ();

  // Request the shadow load
  logic shadow_req;
  logic cmp_sat;

  always_comb begin
    shadow_req = (int'(tick_clock_r) == SHADOW_CLOCK);
    cmp_sat = flags[MOD_FL_SAT_A] || flags[MOD_FL_SAT_B] || flags[MOD_FL_SAT_C];
    o_shadow.cmp[0] = regs[MOD_R_CMP_A][CNT_W-1:0];
    o_shadow.cmp[1] = regs[MOD_R_CMP_B][CNT_W-1:0];
    o_shadow.cmp[2] = regs[MOD_R_CMP_C][CNT_W-1:0];
    o_shadow.upper[0] = !regs[MOD_R_PHASE_A][Q_W-1];
    o_shadow.upper[1] = !regs[MOD_R_PHASE_B][Q_W-1];
    o_shadow.upper[2] = !regs[MOD_R_PHASE_C][Q_W-1];
  end

  assign o_shadow_req = shadow_req;
  assign o_cmp_sat = shadow_req && cmp_sat;

  // Export the applied limit to imb_cc
  // The next copy resets as written, so the first tick after reset reads
  // a valid open limit.
  logic export_written;
  logic vector_limit;
  q_t   dv_d_next_r;
  q_t   dv_q_next_r;
  logic backstop_next_r;
  logic limit_next_r;
  logic sat_next_r;
  logic limit_written_r;
  q_t   dv_d_cur_r;
  q_t   dv_q_cur_r;
  logic backstop_cur_r;
  logic limit_cur_r;
  logic sat_cur_r;
  logic limit_cur_valid_r;

  assign export_written = (int'(tick_clock_r) == EXPORT_CLOCK);
  assign vector_limit   = flags[MOD_FL_LIMIT] || flags[MOD_FL_BACKSTOP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dv_d_next_r <= '0;
      dv_q_next_r <= '0;
      backstop_next_r <= 1'b0;
      limit_next_r <= 1'b0;
      sat_next_r <= 1'b0;
      limit_written_r <= 1'b1;
      dv_d_cur_r <= '0;
      dv_q_cur_r <= '0;
      backstop_cur_r <= 1'b0;
      limit_cur_r <= 1'b0;
      sat_cur_r <= 1'b0;
      limit_cur_valid_r <= 1'b1;
    end else if (i_start) begin
      dv_d_cur_r <= dv_d_next_r;
      dv_q_cur_r <= dv_q_next_r;
      backstop_cur_r <= backstop_next_r;
      limit_cur_r <= limit_next_r;
      sat_cur_r <= sat_next_r;
      limit_cur_valid_r <= limit_written_r;
      limit_written_r <= 1'b0;
    end else if (export_written) begin
      dv_d_next_r <= regs[MOD_R_DV_D];
      dv_q_next_r <= regs[MOD_R_DV_Q];
      backstop_next_r <= flags[MOD_FL_BACKSTOP];
      limit_next_r <= vector_limit || cmp_sat;
      sat_next_r <= cmp_sat;
      limit_written_r <= 1'b1;
    end
  end

  // Export the calibrated link halves once Vn is written
  logic dc_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_valid_r <= 1'b0;
    end else if (i_start) begin
      dc_valid_r <= 1'b0;
    end else if (wb && wb_idx == IDX_W'(MOD_R_VN)) begin
      dc_valid_r <= 1'b1;
    end
  end

  // Export the linear range once it is written
  logic vlim_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vlim_valid_r <= 1'b0;
    end else if (i_start) begin
      vlim_valid_r <= 1'b0;
    end else if (wb && wb_idx == IDX_W'(MOD_R_VLIM)) begin
      vlim_valid_r <= 1'b1;
    end
  end

  assign o_vlim = regs[MOD_R_VLIM];
  assign o_vlim_valid = vlim_valid_r;

  always_comb begin
    o_dc_exp.vp = regs[MOD_R_VP];
    o_dc_exp.vn = regs[MOD_R_VN];
    o_dc_exp.valid = dc_valid_r;
  end

  always_comb begin
    o_exp = '0;
    o_exp.dv_d_cur = dv_d_cur_r;
    o_exp.dv_q_cur = dv_q_cur_r;
    o_exp.vn_share = regs[MOD_R_VN_SHARE];
    o_exp.damp_share = regs[MOD_R_DAMP_SHARE];
    o_exp.vlim_pos = regs[MOD_R_VLIM_POS];
    o_exp.backstop_cur = backstop_cur_r;
    o_exp.limit_cur = limit_cur_r;
    o_exp.sat_cur = sat_cur_r;
    o_exp.limit_cur_valid = limit_cur_valid_r;
    o_norm[0] = regs[MOD_R_NORM_VP];
    o_norm[1] = regs[MOD_R_NORM_VN];
  end

`ifndef SYNTHESIS
  // Hold the checks until the first reset, because the state before it is
  // random in simulation and the top releases its reset through a synchronizer.
  /* verilator lint_off PROCASSINIT */
  // The flag lives only in simulation and must start clear before any reset.
  bit checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_clk) begin
    if (!i_rst_n) checks_on <= 1'b1;
  end

  // Check cross-unit reads in the read clock of each step
  function automatic bit reading(int unsigned first, int unsigned last);
    return (int'(tick_clock_r) >= first + 1) && (int'(tick_clock_r) <= last + 1);
  endfunction

  a_vref_p_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) reading(
      MOD_STEP_SEG_FIRST, MOD_STEP_Q_LIM
  ) |-> i_cc_exp.vref_p_valid)
  else $error("imb_mod: positive-sequence reference read while not valid");

  a_vref_n_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) reading(
      MOD_STEP_PARK_N_FIRST, MOD_STEP_PARK_N_LAST
  ) |-> i_cc_exp.vref_n_valid)
  else $error("imb_mod: negative-sequence reference read while not valid");

  a_damp_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) reading(
      MOD_STEP_ALPHA_REST, MOD_STEP_ALPHA_REST
  ) || reading(
      MOD_STEP_BETA_REST, MOD_STEP_BETA_REST
  ) |-> i_cc_exp.damp_valid)
  else $error("imb_mod: damping term read while not valid");

  a_trig_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) reading(
      MOD_STEP_PARK_N_FIRST, MOD_STEP_BETA
  ) || reading(
      MOD_STEP_SHADOW + 1, MOD_N_STEPS - 1
  ) |-> i_sync_exp.trig_mod_cur_valid)
  else $error("imb_mod: modulation angle read while not valid");

  a_vref_n_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    int'(tick_clock_r) == CLOCK_VEC_NEG |-> i_cc_exp.vref_n_valid)
  else $error("imb_mod: negative-sequence base vector sent to the CORDIC while not valid");

  a_anchor_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) reading(
      MOD_STEP_ANCHOR_D, MOD_STEP_ANCHOR_Q
  ) |-> i_cc_exp.anchor_valid)
  else $error("imb_mod: anchor read while not valid");

  a_damp_bound_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) reading(
      MOD_STEP_MAG_NEG + 1, MOD_STEP_MAG_NEG + 1
  ) || reading(
      MOD_STEP_DAMP_SHARE, MOD_STEP_DAMP_SHARE
  ) |-> i_cc_exp.damp_valid)
  else $error("imb_mod: damping bound read while not valid");

  // Check that CORDIC results arrive on time and are still held when read
  a_cordic_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (int'(tick_clock_r) == CLOCK_RECIP_P + CORDIC_LAT || int'(tick_clock_r) == CLOCK_RECIP_N + CORDIC_LAT
     || int'(tick_clock_r) == CLOCK_VEC_NEG + CORDIC_LAT
     || int'(tick_clock_r) == CLOCK_VEC + CORDIC_LAT || int'(tick_clock_r) == CLOCK_ROT + CORDIC_LAT)
    |-> i_cordic_valid && i_cordic_owner == OWN_MOD)
  else $error("imb_mod: CORDIC result missing at clock %0d", tick_clock_r);

  a_cordic_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) reading(
      MOD_STEP_RECIP_P, MOD_STEP_RECIP_P
  ) || reading(
      MOD_STEP_RECIP_N, MOD_STEP_RECIP_N
  ) || reading(
      MOD_STEP_MAG_NEG, MOD_STEP_MAG_NEG
  ) || reading(
      MOD_STEP_VN_SHARE, MOD_STEP_VN_SHARE
  ) || reading(
      MOD_STEP_MAG, MOD_STEP_MAG
  ) || reading(
      MOD_STEP_ROT_X, MOD_STEP_ROT_Y
  ) || int'(tick_clock_r) == CLOCK_ROT |-> i_cordic_owner == OWN_MOD)
  else $error("imb_mod: CORDIC result of another owner read at clock %0d", tick_clock_r);

  // Check that the positive sequence stays inside its share
  // The margins cover the rounding of the 14-bit factors, which costs the
  // most at a small VLIM+. The check holds in the range of the Q3.28 words
  // only, where VLIM+ is below 1.5 pu and each axis of the request below 2 pu.
  localparam real SHARE_MARGIN = 1.0 / 1024.0;
  localparam real SQUARE_MARGIN = 1.0 / 16384.0;
  localparam real RANGE_LIMIT = 1.5;
  localparam real RANGE_REQUEST = 2.0;

  function automatic real per_unit(q_t value);
    return $itor(value) / 1048576.0;
  endfunction

  function automatic bit inside_share(q_t d, q_t q, q_t limit);
    real bound;
    bound = per_unit(limit) + SHARE_MARGIN;
    return per_unit(d) * per_unit(d) + per_unit(q) * per_unit(q) <= bound * bound + SQUARE_MARGIN;
  endfunction

  function automatic bit in_range(q_t limit, q_t d, q_t q);
    return per_unit(limit) < RANGE_LIMIT && per_unit(d) < RANGE_REQUEST &&
        per_unit(d) > -RANGE_REQUEST && per_unit(q) < RANGE_REQUEST && per_unit(q) > -RANGE_REQUEST;
  endfunction

  logic limited_inside;

  always_comb begin
    limited_inside = inside_share(regs[MOD_R_D_LIM], regs[MOD_R_Q_LIM], regs[MOD_R_VLIM_POS]) ||
        !in_range(regs[MOD_R_VLIM_POS], i_cc_exp.vref_pd, i_cc_exp.vref_pq);
  end

  a_positive_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    int'(tick_clock_r) == MOD_STEP_LIMIT + 4 |-> regs[MOD_R_VLIM_POS] >= 0
    && regs[MOD_R_VLIM_POS] <= regs[MOD_R_VLIM] && (!flags[MOD_FL_LIMIT] || limited_inside))
  else $error("imb_mod: limited positive sequence outside VLIM+");

  a_request_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    int'(tick_clock_r) == MOD_STEP_LIMIT + 4 && !flags[MOD_FL_LIMIT]
    |-> regs[MOD_R_D_LIM] == i_cc_exp.vref_pd && regs[MOD_R_Q_LIM] == i_cc_exp.vref_pq)
  else $error("imb_mod: positive request changed without the limit");

  // Check that each tick writes the next limit before the next frame strobe
  a_limit_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_start |-> limit_written_r)
  else $error("imb_mod: frame strobe before the applied limit of the last tick was written");

  a_shadow_in_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) shadow_req |-> !i_start)
  else $error("imb_mod: shadow request and frame strobe in one clock");

  // Count the outcomes of the limit in the clock the next copy is written
  logic vlim_pos_zero;

  assign vlim_pos_zero = (regs[MOD_R_VLIM_POS] == '0);

  // Count in one clocked block, because every cover directive costs the
  // simulator two assertion-control calls per clock. The block is kept out
  // of line coverage, where it would add a point that every clock hits.
  // verilator coverage_off
  always @(posedge i_clk) begin
    c_lim_none :
    cover (i_rst_n && $sampled(export_written && !vector_limit && !cmp_sat && !vlim_pos_zero));
    c_lim_segment :
    cover (i_rst_n && $sampled(
        export_written && flags[MOD_FL_LIMIT] && !flags[MOD_FL_SCALED] && !vlim_pos_zero
    ));
    c_lim_scaled :
    cover (i_rst_n && $sampled(
        export_written && flags[MOD_FL_LIMIT] && flags[MOD_FL_SCALED] && !vlim_pos_zero
    ));
    c_lim_zero : cover (i_rst_n && $sampled(export_written && vlim_pos_zero));
    c_lim_backstop : cover (i_rst_n && $sampled(export_written && flags[MOD_FL_BACKSTOP]));
    c_lim_cmp : cover (i_rst_n && $sampled(export_written && cmp_sat));
    c_lim_scaled_inside :
    cover (i_rst_n && $sampled(
        export_written && !flags[MOD_FL_LIMIT] && flags[MOD_FL_SCALED] && !vlim_pos_zero
    ));
  end
  // verilator coverage_on
`endif

endmodule
