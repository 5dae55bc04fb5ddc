// Grid synchronisation
module imb_sync
  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  frame_t              i_frame,
    input  logic                i_run,
    input  sync_coef_t          i_coef,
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
    output sync_exp_t           o_exp,
    output sync_flags_t         o_flags,
    output q_t            [2:0] o_norm,
    output q_t                  o_norm_spare,
    output q_t                  o_theta,
    output logic                o_done
);

  localparam step_idx_t OFS_VP = CORDIC_SLOTS[SYNC_SLOT_VP].offset;
  localparam step_idx_t OFS_VN = CORDIC_SLOTS[SYNC_SLOT_VN].offset;
  localparam step_idx_t OFS_TRIG = CORDIC_SLOTS[SYNC_SLOT_TRIG].offset;
  localparam step_idx_t OFS_TRIG_MOD = CORDIC_SLOTS[SYNC_SLOT_TRIG_MOD].offset;
  localparam step_idx_t RES_VP = OFS_VP + step_idx_t'(CORDIC_LAT);
  localparam step_idx_t RES_VN = OFS_VN + step_idx_t'(CORDIC_LAT);
  localparam step_idx_t RES_TRIG = OFS_TRIG + step_idx_t'(CORDIC_LAT);
  localparam step_idx_t RES_TRIG_MOD = OFS_TRIG_MOD + step_idx_t'(CORDIC_LAT);
  localparam step_idx_t CYCLE_IDLE = '1;
  localparam int unsigned TICK_CNT_W = 16;
  localparam int unsigned ABS_W = Q_W + 1;

  typedef logic [TICK_CNT_W-1:0] tick_cnt_t;
  typedef logic signed [ABS_W-1:0] abs_t;

  localparam logic signed [Q_W:0] TRIG_MAX = (Q_W + 1)'(2 ** (COEF_W - 1) - 1);
  localparam logic signed [Q_W:0] TRIG_MIN = -(Q_W + 1)'(2 ** (COEF_W - 1));

  // Round a CORDIC Q12.20 result to Q2.16, half up, saturated
  function automatic coef_t trig_round(q_t value);
    logic signed [Q_W:0] scaled;
    scaled = ((Q_W + 1)'(value) + (Q_W + 1)'(8)) >>> 4;
    if (scaled > TRIG_MAX) begin
      return coef_t'(TRIG_MAX);
    end else if (scaled < TRIG_MIN) begin
      return coef_t'(TRIG_MIN);
    end
    return scaled[COEF_W-1:0];
  endfunction

  // Count clocks since the frame strobe
  step_idx_t cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= CYCLE_IDLE;
    end else if (i_start) begin
      cycle_r <= step_idx_t'(1);
    end else if (cycle_r != CYCLE_IDLE) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // Run the schedule on the engine
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the lookup reads the step index, and it reads the next one.
  step_idx_t pc;
  /* verilator lint_on UNUSEDSIGNAL */
  step_idx_t pc_nxt;
  step_t step;
  q_t [SYNC_N_AEXT-1:0] a_ext;
  coef_t [SYNC_N_BEXT-1:0] b_ext;
  q_t [SYNC_BANK_WORDS-1:0] coef_words;
  q_t [15:0] lim_lo;
  q_t [15:0] lim_hi;
  logic [N_COND-1:0] cond;
  q_t [SYNC_N_REGS-1:0] eng_reg;
  logic [N_FLAGS-1:0] eng_flags;
  logic eng_wb;
  logic [IDX_W-1:0] eng_wb_idx;
  q_t eng_wb_data;
  logic eng_busy;
  logic eng_done;

  assign step = (pc_nxt < step_idx_t'(SYNC_N_STEPS)) ? SYNC_TABLE[pc_nxt] : STEP_NOP;
  assign coef_words = i_coef;

  always_comb begin
    lim_lo = '0;
    lim_hi = '0;
    lim_lo[SYNC_LIM_FREQ] = i_coef.freq_lo;
    lim_hi[SYNC_LIM_FREQ] = i_coef.freq_hi;
    lim_lo[SYNC_LIM_INTEG] = {i_coef.freq_lo[Q_W-9:0], 8'h00};
    lim_hi[SYNC_LIM_INTEG] = {i_coef.freq_hi[Q_W-9:0], 8'h00};
  end

  imb_eng #(
      .N_STEPS(SYNC_N_STEPS),
      .N_A_EXT(SYNC_N_AEXT),
      .N_B_EXT(SYNC_N_BEXT),
      .N_COEF(SYNC_BANK_WORDS),
      .N_REGS   (SYNC_N_REGS),
      .REG_RESET(SYNC_REG_RESET)
  ) u_eng (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .o_pc(pc),
      .o_pc_nxt(pc_nxt),
      .i_step(step),
      .i_a_ext(a_ext),
      .i_b_ext(b_ext),
      .i_shift_ext(i_frame.norm.shift),
      .i_coef(coef_words),
      .i_lim_lo(lim_lo),
      .i_lim_hi(lim_hi),
      .i_cond(cond),
      .o_reg(eng_reg),
      .o_flags(eng_flags),
      .o_wb(eng_wb),
      .o_wb_idx(eng_wb_idx),
      .o_wb_data(eng_wb_data),
      .o_busy(eng_busy),
      .o_done(eng_done)
  );

  imb_eng_check #(
      .N_STEPS(SYNC_N_STEPS),
      .N_REGS (SYNC_N_REGS),
      .TABLE  (SYNC_TABLE)
  ) u_check ();

  // Register the wrap conditions of the theta sum
  logic wrap_hi_r;
  logic wrap_lo_r;
  logic wrap_none_r;
  q_t   theta_sum;

  assign theta_sum = eng_reg[SYNC_R_THETA_SUM];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrap_hi_r   <= 1'b0;
      wrap_lo_r   <= 1'b0;
      wrap_none_r <= 1'b1;
    end else begin
      wrap_hi_r   <= (theta_sum >= SYNC_HALF_TURN_FINE);
      wrap_lo_r   <= (theta_sum < -SYNC_HALF_TURN_FINE);
      wrap_none_r <= (theta_sum < SYNC_HALF_TURN_FINE) && (theta_sum >= -SYNC_HALF_TURN_FINE);
    end
  end


  // Issue CORDIC requests in the own slots
  q_t theta_wrapped;
  q_t theta_mod_wrapped;

  assign theta_wrapped = {
    {(Q_W - Q_FRAC) {eng_reg[SYNC_R_THETA_P][Q_FRAC-1]}}, eng_reg[SYNC_R_THETA_P][Q_FRAC-1:0]
  };
  assign theta_mod_wrapped = {
    {(Q_W - Q_FRAC) {eng_reg[SYNC_R_THETA_MOD][Q_FRAC-1]}}, eng_reg[SYNC_R_THETA_MOD][Q_FRAC-1:0]
  };

  always_comb begin
    o_cordic_req = 1'b0;
    o_cordic_mode = CORDIC_ROT;
    o_cordic_x = '0;
    o_cordic_y = '0;
    o_cordic_z = '0;
    if (cycle_r == OFS_VP) begin
      o_cordic_req = 1'b1;
      o_cordic_mode = CORDIC_SLOTS[SYNC_SLOT_VP].mode;
      o_cordic_x = eng_reg[SYNC_R_VPD];
      o_cordic_y = eng_reg[SYNC_R_VPQ];
    end else if (cycle_r == OFS_VN) begin
      o_cordic_req = 1'b1;
      o_cordic_mode = CORDIC_SLOTS[SYNC_SLOT_VN].mode;
      o_cordic_x = eng_reg[SYNC_R_VND];
      o_cordic_y = eng_reg[SYNC_R_VNQ];
    end else if (cycle_r == OFS_TRIG) begin
      o_cordic_req = 1'b1;
      o_cordic_mode = CORDIC_SLOTS[SYNC_SLOT_TRIG].mode;
      o_cordic_x = Q_ONE;
      o_cordic_z = theta_wrapped;
    end else if (cycle_r == OFS_TRIG_MOD) begin
      o_cordic_req = 1'b1;
      o_cordic_mode = CORDIC_SLOTS[SYNC_SLOT_TRIG_MOD].mode;
      o_cordic_x = Q_ONE;
      o_cordic_z = theta_mod_wrapped;
    end
  end

  // Capture CORDIC results
  logic own_result;
  logic take_vp;
  logic take_vn;
  logic take_trig;
  logic take_trig_mod;

  assign own_result = i_cordic_valid && (i_cordic_owner == OWN_SYNC);
  assign take_vp = own_result && (cycle_r == RES_VP);
  assign take_vn = own_result && (cycle_r == RES_VN);
  assign take_trig = own_result && (cycle_r == RES_TRIG);
  assign take_trig_mod = own_result && (cycle_r == RES_TRIG_MOD);

  // Vectoring results are rewritten every tick before the engine reads them, so they carry no reset.
  q_t vp_mag_r;
  q_t vp_ang_r;
  q_t vn_mag_r;

  always_ff @(posedge i_clk) begin
    if (take_vp) begin
      vp_mag_r <= i_cordic_x;
      vp_ang_r <= i_cordic_z;
    end
    if (take_vn) begin
      vn_mag_r <= i_cordic_x;
    end
  end

  // Compare abs(V+) with v_min as the result arrives
  logic v_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_ok_r <= 1'b0;
    end else if (take_vp) begin
      v_ok_r <= (i_cordic_x >= i_coef.v_min);
    end
  end

  // Collect the unit conditions
  always_comb begin
    cond = '0;
    cond[SYNC_COND_RUN] = i_run;
    cond[SYNC_COND_WRAP_HI] = wrap_hi_r;
    cond[SYNC_COND_WRAP_LO] = wrap_lo_r;
    cond[SYNC_COND_WRAP_NONE] = wrap_none_r;
    cond[SYNC_COND_V_OK] = v_ok_r;
  end

  // Keep next copies of sin, cos and omega
  coef_t cos_nxt_r;
  coef_t sin_nxt_r;
  coef_t cos_mod_nxt_r;
  coef_t sin_mod_nxt_r;
  q_t omega_nxt_r;
  logic trig_nxt_wr_r;
  logic trig_mod_nxt_wr_r;
  logic omega_nxt_wr_r;
  logic omega_write;

  assign omega_write = eng_wb && (eng_wb_idx == IDX_W'(SYNC_R_OMEGA));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cos_nxt_r <= TRIG_ONE;
      sin_nxt_r <= '0;
      cos_mod_nxt_r <= TRIG_ONE;
      sin_mod_nxt_r <= '0;
      omega_nxt_r <= Q_ONE;
      trig_nxt_wr_r <= 1'b1;
      trig_mod_nxt_wr_r <= 1'b1;
      omega_nxt_wr_r <= 1'b1;
    end else if (i_start) begin
      trig_nxt_wr_r <= 1'b0;
      trig_mod_nxt_wr_r <= 1'b0;
      omega_nxt_wr_r <= 1'b0;
    end else begin
      if (take_trig) begin
        cos_nxt_r <= trig_round(i_cordic_x);
        sin_nxt_r <= trig_round(i_cordic_y);
        trig_nxt_wr_r <= 1'b1;
      end
      if (take_trig_mod) begin
        cos_mod_nxt_r <= trig_round(i_cordic_x);
        sin_mod_nxt_r <= trig_round(i_cordic_y);
        trig_mod_nxt_wr_r <= 1'b1;
      end
      if (omega_write) begin
        omega_nxt_r <= eng_wb_data;
        omega_nxt_wr_r <= 1'b1;
      end
    end
  end

  // Move next copies to the current copies at F
  coef_t cos_cur_r;
  coef_t sin_cur_r;
  coef_t cos_mod_cur_r;
  coef_t sin_mod_cur_r;
  q_t omega_cur_r;
  logic trig_cur_valid_r;
  logic trig_mod_cur_valid_r;
  logic omega_cur_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cos_cur_r <= TRIG_ONE;
      sin_cur_r <= '0;
      cos_mod_cur_r <= TRIG_ONE;
      sin_mod_cur_r <= '0;
      omega_cur_r <= Q_ONE;
      trig_cur_valid_r <= 1'b1;
      trig_mod_cur_valid_r <= 1'b1;
      omega_cur_valid_r <= 1'b1;
    end else if (i_start) begin
      cos_cur_r <= cos_nxt_r;
      sin_cur_r <= sin_nxt_r;
      cos_mod_cur_r <= cos_mod_nxt_r;
      sin_mod_cur_r <= sin_mod_nxt_r;
      omega_cur_r <= omega_nxt_r;
      trig_cur_valid_r <= trig_nxt_wr_r;
      trig_mod_cur_valid_r <= trig_mod_nxt_wr_r;
      omega_cur_valid_r <= omega_nxt_wr_r;
    end
  end

  // Feed the unit operands to the engine
  always_comb begin
    a_ext = '0;
    a_ext[SYNC_AEXT_RAW_VA] = q_t'(i_frame.raw[CH_VA]);
    a_ext[SYNC_AEXT_RAW_VB] = q_t'(i_frame.raw[CH_VB]);
    a_ext[SYNC_AEXT_RAW_VC] = q_t'(i_frame.raw[CH_VC]);
    a_ext[SYNC_AEXT_RAW_SPARE] = q_t'(i_frame.raw[CH_SPARE]);
    a_ext[SYNC_AEXT_VP_MAG] = vp_mag_r;
    a_ext[SYNC_AEXT_VP_ANG] = vp_ang_r;
    a_ext[SYNC_AEXT_VN_MAG] = vn_mag_r;
    a_ext[SYNC_AEXT_COS] = q_t'(cos_nxt_r);
    a_ext[SYNC_AEXT_SIN] = q_t'(sin_nxt_r);
    a_ext[SYNC_AEXT_COS_MOD] = q_t'(cos_mod_nxt_r);
    a_ext[SYNC_AEXT_SIN_MOD] = q_t'(sin_mod_nxt_r);
  end

  always_comb begin
    b_ext = '0;
    b_ext[SYNC_BEXT_MANT] = coef_t'(i_frame.norm.mant);
    b_ext[SYNC_BEXT_COS] = cos_cur_r;
    b_ext[SYNC_BEXT_SIN] = sin_cur_r;
    b_ext[SYNC_BEXT_NSIN] = -sin_cur_r;
  end

  // Mark same-tick exports as they are written
  logic vp_dq_valid_r;
  logic vn_dq_valid_r;
  logic v_ab_valid_r;
  logic mag_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vp_dq_valid_r <= 1'b0;
      vn_dq_valid_r <= 1'b0;
      v_ab_valid_r  <= 1'b0;
      mag_valid_r   <= 1'b0;
    end else if (i_start) begin
      vp_dq_valid_r <= 1'b0;
      vn_dq_valid_r <= 1'b0;
      v_ab_valid_r  <= 1'b0;
      mag_valid_r   <= 1'b0;
    end else if (eng_wb) begin
      if (eng_wb_idx == IDX_W'(SYNC_R_VPQ)) begin
        vp_dq_valid_r <= 1'b1;
      end
      if (eng_wb_idx == IDX_W'(SYNC_R_VNQ)) begin
        vn_dq_valid_r <= 1'b1;
      end
      if (eng_wb_idx == IDX_W'(SYNC_R_VNA)) begin
        v_ab_valid_r <= 1'b1;
      end
      if (eng_wb_idx == IDX_W'(SYNC_R_VN_MAG)) begin
        mag_valid_r <= 1'b1;
      end
    end
  end

  // Judge the tick in the write-back clock of the last step, so the flags are valid with done
  localparam step_idx_t FLAG_CYCLE = step_idx_t'(SYNC_N_STEPS + 2);

  logic flag_eval;
  q_t err;
  q_t vp_mag;
  abs_t err_abs;
  logic freq_clamped;
  logic good_tick;
  logic bad_tick;
  tick_cnt_t good_cnt_nxt;
  tick_cnt_t bad_cnt_nxt;
  logic locked_nxt;
  logic los_set;
  tick_cnt_t good_cnt_r;
  tick_cnt_t bad_cnt_r;
  sync_flags_t flags_r;

  assign flag_eval = (cycle_r == FLAG_CYCLE);
  assign err = eng_reg[SYNC_R_ERR];
  assign vp_mag = eng_reg[SYNC_R_VP_MAG];
  assign freq_clamped = eng_flags[SYNC_FLAG_FREQ];

  always_comb begin
    err_abs = err[Q_W-1] ? -abs_t'(err) : abs_t'(err);
    good_tick = (err_abs <= abs_t'(i_coef.lock_err)) && !freq_clamped && (vp_mag >= i_coef.v_min);
    bad_tick = (err_abs > abs_t'(i_coef.los_err)) || freq_clamped || (vp_mag < i_coef.v_min);
    good_cnt_nxt = !good_tick ? '0 : (good_cnt_r == '1) ? good_cnt_r : good_cnt_r + 1'b1;
    bad_cnt_nxt = !bad_tick ? '0 : (bad_cnt_r == '1) ? bad_cnt_r : bad_cnt_r + 1'b1;
    locked_nxt = good_tick && (good_cnt_nxt >= i_coef.lock_ticks[TICK_CNT_W-1:0]);
    los_set = bad_tick && (bad_cnt_nxt >= i_coef.los_ticks[TICK_CNT_W-1:0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      good_cnt_r <= '0;
      bad_cnt_r <= '0;
      flags_r <= '0;
    end else if (flag_eval) begin
      good_cnt_r <= good_cnt_nxt;
      bad_cnt_r <= bad_cnt_nxt;
      flags_r.locked <= locked_nxt;
      flags_r.phase_jump <= (err_abs > abs_t'(i_coef.pj_lim));
      flags_r.freq_clamp <= freq_clamped;
      if (los_set) begin
        flags_r.loss_of_sync <= 1'b1;
      end else if (locked_nxt) begin
        flags_r.loss_of_sync <= 1'b0;
      end
    end
  end

  assign o_theta = eng_reg[SYNC_R_THETA];

  // Drive the outputs
  always_comb begin
    o_exp.vp_d = eng_reg[SYNC_R_VPD];
    o_exp.vp_q = eng_reg[SYNC_R_VPQ];
    o_exp.vn_d = eng_reg[SYNC_R_VND];
    o_exp.vn_q = eng_reg[SYNC_R_VNQ];
    o_exp.vp_alpha = eng_reg[SYNC_R_VPA];
    o_exp.vp_beta = eng_reg[SYNC_R_VPB];
    o_exp.vn_alpha = eng_reg[SYNC_R_VNA];
    o_exp.vn_beta = eng_reg[SYNC_R_VNB];
    o_exp.vp_mag = eng_reg[SYNC_R_VP_MAG];
    o_exp.vn_mag = eng_reg[SYNC_R_VN_MAG];
    o_exp.omega_cur = omega_cur_r;
    o_exp.sin_cur = sin_cur_r;
    o_exp.cos_cur = cos_cur_r;
    o_exp.sin_mod_cur = sin_mod_cur_r;
    o_exp.cos_mod_cur = cos_mod_cur_r;
    o_exp.vp_dq_valid = vp_dq_valid_r;
    o_exp.vn_dq_valid = vn_dq_valid_r;
    o_exp.v_ab_valid = v_ab_valid_r;
    o_exp.mag_valid = mag_valid_r;
    o_exp.omega_cur_valid = omega_cur_valid_r;
    o_exp.trig_cur_valid = trig_cur_valid_r;
    o_exp.trig_mod_cur_valid = trig_mod_cur_valid_r;
  end

  assign o_flags = flags_r;
  assign o_norm[0] = eng_reg[SYNC_R_NORM_VA];
  assign o_norm[1] = eng_reg[SYNC_R_NORM_VB];
  assign o_norm[2] = eng_reg[SYNC_R_NORM_VC];
  assign o_norm_spare = eng_reg[SYNC_R_NORM_SPARE];
  assign o_done = eng_done;

`ifndef SYNTHESIS
  // Return 1 when the spare channel step is the last step to touch its register
  function automatic bit spare_kept();
    localparam logic [IDX_W-1:0] SPARE = IDX_W'(SYNC_R_NORM_SPARE);
    if (!(SYNC_TABLE[SYNC_STEP_NORM_SPARE].mac && SYNC_TABLE[SYNC_STEP_NORM_SPARE].wb
          && SYNC_TABLE[SYNC_STEP_NORM_SPARE].wb_idx == SPARE
          && SYNC_TABLE[SYNC_STEP_NORM_SPARE].a_src == A_EXT
          && SYNC_TABLE[SYNC_STEP_NORM_SPARE].a_idx == IDX_W'(SYNC_AEXT_RAW_SPARE))) begin
      return 1'b0;
    end
    for (int k = SYNC_STEP_NORM_SPARE + 1; k < int'(SYNC_N_STEPS); k++) begin
      if (SYNC_TABLE[k].mac && ((SYNC_TABLE[k].wb && SYNC_TABLE[k].wb_idx == SPARE)
          || (SYNC_TABLE[k].a_src == A_REG && SYNC_TABLE[k].a_idx == SPARE)
          || (SYNC_TABLE[k].b_src == B_REG && SYNC_TABLE[k].b_idx == SPARE))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Check the schedule against the slot table
  initial begin
    assert (CORDIC_SLOTS[SYNC_SLOT_VP].owner == OWN_SYNC && CORDIC_SLOTS[SYNC_SLOT_VP].mode == CORDIC_VEC)
    else $fatal(1, "imb_sync: slot %0d is not a sync vectoring slot", SYNC_SLOT_VP);
    assert (CORDIC_SLOTS[SYNC_SLOT_VN].owner == OWN_SYNC && CORDIC_SLOTS[SYNC_SLOT_VN].mode == CORDIC_VEC)
    else $fatal(1, "imb_sync: slot %0d is not a sync vectoring slot", SYNC_SLOT_VN);
    assert (CORDIC_SLOTS[SYNC_SLOT_TRIG].owner == OWN_SYNC && CORDIC_SLOTS[SYNC_SLOT_TRIG].mode == CORDIC_ROT)
    else $fatal(1, "imb_sync: slot %0d is not a sync rotation slot", SYNC_SLOT_TRIG);
    assert (CORDIC_SLOTS[SYNC_SLOT_TRIG_MOD].owner == OWN_SYNC
            && CORDIC_SLOTS[SYNC_SLOT_TRIG_MOD].mode == CORDIC_ROT)
    else $fatal(1, "imb_sync: slot %0d is not a sync rotation slot", SYNC_SLOT_TRIG_MOD);
    assert (int'(OFS_VP) >= SYNC_STEP_EXPORT_VP + 4 && int'(OFS_VN) >= SYNC_STEP_EXPORT_VN + 4
            && int'(OFS_TRIG) >= SYNC_STEP_THETA_P + 4 && int'(OFS_TRIG_MOD) >= SYNC_STEP_THETA_MOD + 4)
    else $fatal(1, "imb_sync: a CORDIC slot starts before its operands are written");
    assert (SYNC_STEP_VP_RESULT >= int'(RES_VP) && SYNC_STEP_EXPORT_MAG >= int'(RES_VN)
            && SYNC_STEP_TRIG_RESULT >= int'(RES_TRIG) && SYNC_STEP_TRIG_MOD_RESULT >= int'(RES_TRIG_MOD))
    else $fatal(1, "imb_sync: a step reads a CORDIC result before it arrives");
    assert (SYNC_STEP_WRAP >= SYNC_STEP_THETA_SUM + 4)
    else $fatal(1, "imb_sync: wrap steps run before their conditions settle");
    assert (spare_kept())
    else $fatal(1, "imb_sync: a step after the spare channel step touches its register");
    // The next apex comes at least 6R + 40 clocks after F (Measurement unit page).
    assert (SYNC_STEP_NORM_SPARE + 4 <= 6 * SDM_OSR_MIN + 40)
    else $fatal(1, "imb_sync: the spare channel is written after the earliest apex");
  end

  // Track results seen in this tick
  logic vp_seen_r;
  logic vn_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      vp_seen_r <= 1'b0;
      vn_seen_r <= 1'b0;
    end else begin
      vp_seen_r <= vp_seen_r || take_vp;
      vn_seen_r <= vn_seen_r || take_vn;
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !eng_busy && !eng_done && (cycle_r > RES_TRIG_MOD))
  else $error("imb_sync: frame strobe while the previous tick runs");

  a_next_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> trig_nxt_wr_r && trig_mod_nxt_wr_r && omega_nxt_wr_r)
  else $error("imb_sync: a next copy was not written in the previous tick");

  a_result_vp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycle_r == RES_VP |-> own_result)
  else $error("imb_sync: no vectoring result for v+dq");

  a_result_vn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycle_r == RES_VN |-> own_result)
  else $error("imb_sync: no vectoring result for v-dq");

  a_result_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cycle_r == RES_TRIG || cycle_r == RES_TRIG_MOD |-> own_result)
  else $error("imb_sync: no rotation result");

  a_no_stray_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    own_result |-> take_vp || take_vn || take_trig || take_trig_mod)
  else $error("imb_sync: CORDIC result outside the own slots");

  a_vp_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cycle_r == step_idx_t'(SYNC_STEP_VP_RESULT + 1) |-> vp_seen_r)
  else $error("imb_sync: v+ vectoring result read before it arrived");

  a_vn_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cycle_r == step_idx_t'(SYNC_STEP_EXPORT_MAG + 1) |-> vn_seen_r)
  else $error("imb_sync: v- vectoring result read before it arrived");

  a_frame_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cycle_r <= step_idx_t'(SYNC_STEP_NORM + 1) |-> $stable(
      i_frame.raw[CH_VC:CH_VA]
  ) && $stable(
      i_frame.norm
  ))
  else $error("imb_sync: frame changed while the grid voltages were read");

  a_spare_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cycle_r <= step_idx_t'(SYNC_STEP_NORM_SPARE + 1) |-> $stable(
      i_frame.raw[CH_SPARE]
  ) && $stable(
      i_frame.norm
  ))
  else $error("imb_sync: frame changed while the spare channel was read");

  a_wrap_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
      {wrap_hi_r, wrap_lo_r, wrap_none_r}
  ))
  else $error("imb_sync: wrap conditions not one-hot");

  a_done_exports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> vp_dq_valid_r && vn_dq_valid_r && v_ab_valid_r && mag_valid_r && trig_nxt_wr_r && trig_mod_nxt_wr_r && omega_nxt_wr_r)
  else $error("imb_sync: done before every export was written");

  a_done_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_done |-> cycle_r == FLAG_CYCLE + 1'b1)
  else $error("imb_sync: engine done outside its fixed clock");

  a_theta_wrapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> eng_reg[SYNC_R_THETA] >= -SYNC_HALF_TURN_FINE && eng_reg[SYNC_R_THETA] < SYNC_HALF_TURN_FINE)
  else $error("imb_sync: theta left [-0.5, 0.5)");
`endif

endmodule
