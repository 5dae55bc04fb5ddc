// sync schedule

localparam int unsigned SYNC_N_STEPS = 293;

// register file
localparam int unsigned SYNC_R_NORM_VA = 0;
localparam int unsigned SYNC_R_NORM_VB = 1;
localparam int unsigned SYNC_R_NORM_VC = 2;
localparam int unsigned SYNC_R_DIFF_VA = 3;
localparam int unsigned SYNC_R_DIFF_VB = 4;
localparam int unsigned SYNC_R_DIFF_VC = 5;
localparam int unsigned SYNC_R_VA = 6;
localparam int unsigned SYNC_R_VB = 7;
localparam int unsigned SYNC_R_VC = 8;
localparam int unsigned SYNC_R_ALPHA = 9;
localparam int unsigned SYNC_R_BETA = 10;
localparam int unsigned SYNC_R_W = 11;
localparam int unsigned SYNC_R_WN = 12;
localparam int unsigned SYNC_R_DA = 13;
localparam int unsigned SYNC_R_DB = 14;
localparam int unsigned SYNC_R_UA = 15;
localparam int unsigned SYNC_R_UB = 16;
localparam int unsigned SYNC_R_PA = 17;
localparam int unsigned SYNC_R_PB = 18;
localparam int unsigned SYNC_R_NORM_SPARE = 18;
localparam int unsigned SYNC_R_X1A = 19;
localparam int unsigned SYNC_R_X2A = 20;
localparam int unsigned SYNC_R_X1B = 21;
localparam int unsigned SYNC_R_X2B = 22;
localparam int unsigned SYNC_R_VPA = 23;
localparam int unsigned SYNC_R_VPB = 24;
localparam int unsigned SYNC_R_VNA = 25;
localparam int unsigned SYNC_R_VNB = 26;
localparam int unsigned SYNC_R_VPD = 27;
localparam int unsigned SYNC_R_VPQ = 28;
localparam int unsigned SYNC_R_VND = 29;
localparam int unsigned SYNC_R_VNQ = 30;
localparam int unsigned SYNC_R_ERR = 31;
localparam int unsigned SYNC_R_VP_MAG = 32;
localparam int unsigned SYNC_R_VN_MAG = 33;
localparam int unsigned SYNC_R_OMEGA = 34;
localparam int unsigned SYNC_R_INTEG = 35;
localparam int unsigned SYNC_R_THETA_SUM = 36;
localparam int unsigned SYNC_R_THETA = 37;
localparam int unsigned SYNC_R_THETA_P = 38;
localparam int unsigned SYNC_R_THETA_MOD = 39;
localparam int unsigned SYNC_R_COS_NXT = 40;
localparam int unsigned SYNC_R_SIN_NXT = 41;
localparam int unsigned SYNC_R_COS_MOD_NXT = 42;
localparam int unsigned SYNC_R_SIN_MOD_NXT = 43;
localparam int unsigned SYNC_N_REGS = 44;

// unit operands
localparam int unsigned SYNC_AEXT_RAW_VA = 0;
localparam int unsigned SYNC_AEXT_RAW_VB = 1;
localparam int unsigned SYNC_AEXT_RAW_VC = 2;
localparam int unsigned SYNC_AEXT_VP_MAG = 3;
localparam int unsigned SYNC_AEXT_VP_ANG = 4;
localparam int unsigned SYNC_AEXT_VN_MAG = 5;
localparam int unsigned SYNC_AEXT_COS = 6;
localparam int unsigned SYNC_AEXT_SIN = 7;
localparam int unsigned SYNC_AEXT_COS_MOD = 8;
localparam int unsigned SYNC_AEXT_SIN_MOD = 9;
localparam int unsigned SYNC_AEXT_RAW_SPARE = 10;
localparam int unsigned SYNC_N_AEXT = 11;

localparam int unsigned SYNC_BEXT_MANT = 0;
localparam int unsigned SYNC_BEXT_COS = 1;
localparam int unsigned SYNC_BEXT_SIN = 2;
localparam int unsigned SYNC_BEXT_NSIN = 3;
localparam int unsigned SYNC_N_BEXT = 4;

// bank words read by the table
localparam int unsigned SYNC_C_OFS_VA = imb_reg_pkg::SYNC_W_OFS_VA;
localparam int unsigned SYNC_C_GAIN_VA = imb_reg_pkg::SYNC_W_GAIN_VA;
localparam int unsigned SYNC_C_OFS_VB = imb_reg_pkg::SYNC_W_OFS_VB;
localparam int unsigned SYNC_C_GAIN_VB = imb_reg_pkg::SYNC_W_GAIN_VB;
localparam int unsigned SYNC_C_OFS_VC = imb_reg_pkg::SYNC_W_OFS_VC;
localparam int unsigned SYNC_C_GAIN_VC = imb_reg_pkg::SYNC_W_GAIN_VC;
localparam int unsigned SYNC_C_KP = imb_reg_pkg::SYNC_W_KP;
localparam int unsigned SYNC_C_KI = imb_reg_pkg::SYNC_W_KI;
localparam int unsigned SYNC_C_DSOGI_K = imb_reg_pkg::SYNC_W_DSOGI_K;
localparam int unsigned SYNC_C_THETA_STEP = imb_reg_pkg::SYNC_W_THETA_STEP;
localparam int unsigned SYNC_C_W_STEP = imb_reg_pkg::SYNC_W_W_STEP;

// conditions, engine flag and limit pairs
localparam int unsigned SYNC_COND_RUN = 0;
localparam int unsigned SYNC_COND_WRAP_HI = 1;
localparam int unsigned SYNC_COND_WRAP_LO = 2;
localparam int unsigned SYNC_COND_WRAP_NONE = 3;
localparam int unsigned SYNC_COND_V_OK = 4;
localparam int unsigned SYNC_FLAG_FREQ = 0;
localparam int unsigned SYNC_LIM_FREQ = 1;
localparam int unsigned SYNC_LIM_INTEG = 2;

// immediates, each scaled for the shift of its step
localparam int SYNC_IMM_ZERO = 0;
localparam int SYNC_IMM_ONE = 65536;
localparam int SYNC_IMM_NEG_ONE = -65536;
localparam int SYNC_IMM_HALF = 32768;
localparam int SYNC_IMM_NEG_HALF = -32768;
localparam int SYNC_IMM_TWO_THIRDS = 87381;
localparam int SYNC_IMM_NEG_THIRD = -87381;
localparam int SYNC_IMM_INV_SQRT3 = 75674;
localparam int SYNC_IMM_NEG_INV_SQRT3 = -75674;

// steps that the unit, other units or the testbench key on
localparam int unsigned SYNC_STEP_NORM = 6;
localparam int unsigned SYNC_STEP_EXPORT_VAB = 45;
localparam int unsigned SYNC_STEP_EXPORT_VP = 49;
localparam int unsigned SYNC_STEP_EXPORT_VN = 53;
localparam int unsigned SYNC_STEP_NORM_SPARE = 54;
localparam int unsigned SYNC_STEP_VP_RESULT = 127;
localparam int unsigned SYNC_STEP_OMEGA = 132;
localparam int unsigned SYNC_STEP_THETA_SUM = 136;
localparam int unsigned SYNC_STEP_WRAP = 140;
localparam int unsigned SYNC_STEP_THETA = 144;
localparam int unsigned SYNC_STEP_THETA_P = 147;
localparam int unsigned SYNC_STEP_THETA_MOD = 150;
localparam int unsigned SYNC_STEP_EXPORT_MAG = 155;
localparam int unsigned SYNC_STEP_TRIG_RESULT = 263;
localparam int unsigned SYNC_STEP_TRIG_MOD_RESULT = 291;

// own rows of CORDIC_SLOTS
localparam int unsigned SYNC_SLOT_VP = 2;
localparam int unsigned SYNC_SLOT_VN = 3;
localparam int unsigned SYNC_SLOT_TRIG = 5;
localparam int unsigned SYNC_SLOT_TRIG_MOD = 6;

localparam logic SYNC_NEW = 1'b1;
localparam logic SYNC_ADD = 1'b0;
localparam int SYNC_NO_WB = -1;

// The helpers take plain ints so the table can name its fields with the localparams above.
/* verilator lint_off UNUSEDSIGNAL */

// Build one product step, with a write-back unless dst is SYNC_NO_WB
function automatic step_t sync_mac(logic start, a_src_e a_src, int a_idx, b_src_e b_src, int b_arg,
                                   int shift, int dst);
  step_t s;
  s = STEP_NOP;
  s.mac = 1'b1;
  s.start = start;
  s.a_src = a_src;
  s.a_idx = IDX_W'(a_idx);
  s.b_src = b_src;
  if (b_src == B_IMM) begin
    s.b_imm = coef_t'(b_arg);
  end else begin
    s.b_idx = IDX_W'(b_arg);
  end
  s.shift = 5'(shift);
  if (dst >= 0) begin
    s.wb = 1'b1;
    s.wb_idx = IDX_W'(dst);
  end
  return s;
endfunction

// Normalise a raw word by the frame mantissa and shift
function automatic step_t sync_norm(int a_idx, int dst);
  step_t s;
  s = sync_mac(SYNC_NEW, A_EXT, a_idx, B_EXT, SYNC_BEXT_MANT, 0, dst);
  s.shift_ext = 1'b1;
  return s;
endfunction

// Clamp the write to a limit pair, optionally keeping the clamp flag
function automatic step_t sync_clamp(step_t s, int lim, int flag = -1);
  step_t c;
  c = s;
  c.lim = LIM_W'(lim);
  if (flag >= 0) begin
    c.flag_mode = FL_CLAMP;
    c.flag_idx  = 3'(flag);
  end
  return c;
endfunction

// Write only while predicate idx (flags 0-7, conditions 8-15) equals pol
function automatic step_t sync_pred(step_t s, int idx, logic pol);
  step_t p;
  p = s;
  p.pred_en = 1'b1;
  p.pred_pol = pol;
  p.pred_idx = 4'(idx);
  return p;
endfunction

/* verilator lint_on UNUSEDSIGNAL */

// verilog_format: off
localparam step_t SYNC_TABLE[SYNC_N_STEPS] = '{
    // DSOGI frequency
    0: sync_mac(SYNC_NEW, A_REG, SYNC_R_OMEGA, B_COEF, SYNC_C_W_STEP, 6, SYNC_R_W),
    // normalise and remove offsets
    1: sync_norm(SYNC_AEXT_RAW_VA, SYNC_R_NORM_VA),
    2: sync_mac(SYNC_ADD, A_COEF, SYNC_C_OFS_VA, B_IMM, SYNC_IMM_NEG_ONE, 16, SYNC_R_DIFF_VA),
    3: sync_mac(SYNC_NEW, A_REG, SYNC_R_W, B_IMM, SYNC_IMM_NEG_ONE, 16, SYNC_R_WN),
    4: sync_norm(SYNC_AEXT_RAW_VB, SYNC_R_NORM_VB),
    5: sync_mac(SYNC_ADD, A_COEF, SYNC_C_OFS_VB, B_IMM, SYNC_IMM_NEG_ONE, 16, SYNC_R_DIFF_VB),
    6: sync_norm(SYNC_AEXT_RAW_VC, SYNC_R_NORM_VC),
    7: sync_mac(SYNC_ADD, A_COEF, SYNC_C_OFS_VC, B_IMM, SYNC_IMM_NEG_ONE, 16, SYNC_R_DIFF_VC),
    // DSOGI input error
    8: sync_mac(SYNC_NEW, A_REG, SYNC_R_ALPHA, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    9: sync_mac(SYNC_ADD, A_REG, SYNC_R_X1A, B_IMM, SYNC_IMM_NEG_ONE, 16, SYNC_R_DA),
    10: sync_mac(SYNC_NEW, A_REG, SYNC_R_BETA, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    11: sync_mac(SYNC_ADD, A_REG, SYNC_R_X1B, B_IMM, SYNC_IMM_NEG_ONE, 16, SYNC_R_DB),
    // apply gains
    12: sync_mac(SYNC_NEW, A_REG, SYNC_R_DIFF_VA, B_COEF, SYNC_C_GAIN_VA, 14, SYNC_R_VA),
    13: sync_mac(SYNC_NEW, A_REG, SYNC_R_DIFF_VB, B_COEF, SYNC_C_GAIN_VB, 14, SYNC_R_VB),
    14: sync_mac(SYNC_NEW, A_REG, SYNC_R_DIFF_VC, B_COEF, SYNC_C_GAIN_VC, 14, SYNC_R_VC),
    // DSOGI drive
    15: sync_mac(SYNC_NEW, A_REG, SYNC_R_DA, B_COEF, SYNC_C_DSOGI_K, 14, SYNC_NO_WB),
    16: sync_mac(SYNC_ADD, A_REG, SYNC_R_X2A, B_IMM, SYNC_IMM_NEG_ONE, 16, SYNC_NO_WB),
    17: sync_mac(SYNC_ADD, A_REG, SYNC_R_ALPHA, B_REG, SYNC_R_WN, 23, SYNC_R_UA),
    18: sync_mac(SYNC_NEW, A_REG, SYNC_R_DB, B_COEF, SYNC_C_DSOGI_K, 14, SYNC_NO_WB),
    19: sync_mac(SYNC_ADD, A_REG, SYNC_R_X2B, B_IMM, SYNC_IMM_NEG_ONE, 16, SYNC_NO_WB),
    20: sync_mac(SYNC_ADD, A_REG, SYNC_R_BETA, B_REG, SYNC_R_WN, 23, SYNC_R_UB),
    // Clarke
    21: sync_mac(SYNC_NEW, A_REG, SYNC_R_VA, B_IMM, SYNC_IMM_TWO_THIRDS, 17, SYNC_NO_WB),
    22: sync_mac(SYNC_ADD, A_REG, SYNC_R_VB, B_IMM, SYNC_IMM_NEG_THIRD, 18, SYNC_NO_WB),
    23: sync_mac(SYNC_ADD, A_REG, SYNC_R_VC, B_IMM, SYNC_IMM_NEG_THIRD, 18, SYNC_R_ALPHA),
    24: sync_mac(SYNC_NEW, A_REG, SYNC_R_VB, B_IMM, SYNC_IMM_INV_SQRT3, 17, SYNC_NO_WB),
    25: sync_mac(SYNC_ADD, A_REG, SYNC_R_VC, B_IMM, SYNC_IMM_NEG_INV_SQRT3, 17, SYNC_R_BETA),
    // DSOGI states
    26: sync_mac(SYNC_NEW, A_REG, SYNC_R_X2A, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    27: sync_mac(SYNC_ADD, A_REG, SYNC_R_X1A, B_REG, SYNC_R_W, 23, SYNC_R_PA),
    28: sync_mac(SYNC_NEW, A_REG, SYNC_R_X2B, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    29: sync_mac(SYNC_ADD, A_REG, SYNC_R_X1B, B_REG, SYNC_R_W, 23, SYNC_R_PB),
    30: sync_mac(SYNC_NEW, A_REG, SYNC_R_X1A, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    31: sync_mac(SYNC_ADD, A_REG, SYNC_R_UA, B_REG, SYNC_R_W, 22, SYNC_R_X1A),
    32: sync_mac(SYNC_NEW, A_REG, SYNC_R_X1B, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    33: sync_mac(SYNC_ADD, A_REG, SYNC_R_UB, B_REG, SYNC_R_W, 22, SYNC_R_X1B),
    34: sync_mac(SYNC_NEW, A_REG, SYNC_R_PA, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    35: sync_mac(SYNC_ADD, A_REG, SYNC_R_X1A, B_REG, SYNC_R_W, 23, SYNC_R_X2A),
    36: sync_mac(SYNC_NEW, A_REG, SYNC_R_PB, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    37: sync_mac(SYNC_ADD, A_REG, SYNC_R_X1B, B_REG, SYNC_R_W, 23, SYNC_R_X2B),
    // sequence separation
    38: sync_mac(SYNC_NEW, A_REG, SYNC_R_X2A, B_IMM, SYNC_IMM_HALF, 16, SYNC_NO_WB),
    39: sync_mac(SYNC_ADD, A_REG, SYNC_R_X1B, B_IMM, SYNC_IMM_HALF, 16, SYNC_R_VPB),
    40: sync_mac(SYNC_NEW, A_REG, SYNC_R_X1B, B_IMM, SYNC_IMM_HALF, 16, SYNC_NO_WB),
    41: sync_mac(SYNC_ADD, A_REG, SYNC_R_X2A, B_IMM, SYNC_IMM_NEG_HALF, 16, SYNC_R_VNB),
    42: sync_mac(SYNC_NEW, A_REG, SYNC_R_X1A, B_IMM, SYNC_IMM_HALF, 16, SYNC_NO_WB),
    43: sync_mac(SYNC_ADD, A_REG, SYNC_R_X2B, B_IMM, SYNC_IMM_NEG_HALF, 16, SYNC_R_VPA),
    44: sync_mac(SYNC_NEW, A_REG, SYNC_R_X1A, B_IMM, SYNC_IMM_HALF, 16, SYNC_NO_WB),
    45: sync_mac(SYNC_ADD, A_REG, SYNC_R_X2B, B_IMM, SYNC_IMM_HALF, 16, SYNC_R_VNA),
    // Park, positive frame then negative frame
    46: sync_mac(SYNC_NEW, A_REG, SYNC_R_VPA, B_EXT, SYNC_BEXT_COS, 16, SYNC_NO_WB),
    47: sync_mac(SYNC_ADD, A_REG, SYNC_R_VPB, B_EXT, SYNC_BEXT_SIN, 16, SYNC_R_VPD),
    48: sync_mac(SYNC_NEW, A_REG, SYNC_R_VPA, B_EXT, SYNC_BEXT_NSIN, 16, SYNC_NO_WB),
    49: sync_mac(SYNC_ADD, A_REG, SYNC_R_VPB, B_EXT, SYNC_BEXT_COS, 16, SYNC_R_VPQ),
    50: sync_mac(SYNC_NEW, A_REG, SYNC_R_VNA, B_EXT, SYNC_BEXT_COS, 16, SYNC_NO_WB),
    51: sync_mac(SYNC_ADD, A_REG, SYNC_R_VNB, B_EXT, SYNC_BEXT_NSIN, 16, SYNC_R_VND),
    52: sync_mac(SYNC_NEW, A_REG, SYNC_R_VNA, B_EXT, SYNC_BEXT_SIN, 16, SYNC_NO_WB),
    53: sync_mac(SYNC_ADD, A_REG, SYNC_R_VNB, B_EXT, SYNC_BEXT_COS, 16, SYNC_R_VNQ),
    // spare channel for the recorder, into the partial x2b that step 36 read last
    54: sync_norm(SYNC_AEXT_RAW_SPARE, SYNC_R_NORM_SPARE),
    // phase error, held at zero while V+ is low
    127: sync_pred(
             sync_mac(SYNC_NEW, A_EXT, SYNC_AEXT_VP_ANG, B_IMM, SYNC_IMM_ONE, 16, SYNC_R_ERR),
             N_FLAGS + SYNC_COND_V_OK, 1'b1),
    128: sync_pred(
             sync_mac(SYNC_NEW, A_ONE, 0, B_IMM, SYNC_IMM_ZERO, 16, SYNC_R_ERR),
             N_FLAGS + SYNC_COND_V_OK, 1'b0),
    129: sync_mac(SYNC_NEW, A_EXT, SYNC_AEXT_VP_MAG, B_IMM, SYNC_IMM_ONE, 16, SYNC_R_VP_MAG),
    // PLL
    130: sync_mac(SYNC_NEW, A_REG, SYNC_R_INTEG, B_IMM, SYNC_IMM_ONE, 24, SYNC_NO_WB),
    131: sync_mac(SYNC_ADD, A_REG, SYNC_R_ERR, B_COEF, SYNC_C_KP, 14, SYNC_NO_WB),
    132: sync_clamp(
             sync_mac(SYNC_ADD, A_REG, SYNC_R_ERR, B_COEF, SYNC_C_KI, 22, SYNC_R_OMEGA),
             SYNC_LIM_FREQ, SYNC_FLAG_FREQ),
    133: sync_mac(SYNC_NEW, A_REG, SYNC_R_INTEG, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    134: sync_pred(sync_clamp(
             sync_mac(SYNC_ADD, A_REG, SYNC_R_ERR, B_COEF, SYNC_C_KI, 14, SYNC_R_INTEG),
             SYNC_LIM_INTEG), SYNC_FLAG_FREQ, 1'b0),
    // theta prediction and wrap
    135: sync_mac(SYNC_NEW, A_REG, SYNC_R_THETA, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    136: sync_mac(SYNC_ADD, A_REG, SYNC_R_OMEGA, B_COEF, SYNC_C_THETA_STEP, 17, SYNC_R_THETA_SUM),
    140: sync_pred(
             sync_mac(SYNC_NEW, A_REG, SYNC_R_THETA_SUM, B_IMM, SYNC_IMM_ONE, 16, SYNC_R_THETA),
             N_FLAGS + SYNC_COND_WRAP_NONE, 1'b1),
    141: sync_mac(SYNC_NEW, A_REG, SYNC_R_THETA_SUM, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    142: sync_pred(
             sync_mac(SYNC_ADD, A_ONE, 0, B_IMM, SYNC_IMM_NEG_ONE, 8, SYNC_R_THETA),
             N_FLAGS + SYNC_COND_WRAP_HI, 1'b1),
    143: sync_mac(SYNC_NEW, A_REG, SYNC_R_THETA_SUM, B_IMM, SYNC_IMM_ONE, 16, SYNC_NO_WB),
    144: sync_pred(
             sync_mac(SYNC_ADD, A_ONE, 0, B_IMM, SYNC_IMM_ONE, 8, SYNC_R_THETA),
             N_FLAGS + SYNC_COND_WRAP_LO, 1'b1),
    // angles for the rotations
    147: sync_mac(SYNC_NEW, A_REG, SYNC_R_THETA, B_IMM, SYNC_IMM_ONE, 24, SYNC_R_THETA_P),
    148: sync_mac(SYNC_NEW, A_REG, SYNC_R_THETA, B_IMM, SYNC_IMM_ONE, 24, SYNC_NO_WB),
    149: sync_mac(SYNC_ADD, A_REG, SYNC_R_OMEGA, B_COEF, SYNC_C_THETA_STEP, 25, SYNC_NO_WB),
    150: sync_mac(SYNC_ADD, A_REG, SYNC_R_OMEGA, B_COEF, SYNC_C_THETA_STEP, 26, SYNC_R_THETA_MOD),
    // negative-sequence magnitude
    155: sync_mac(SYNC_NEW, A_EXT, SYNC_AEXT_VN_MAG, B_IMM, SYNC_IMM_ONE, 16, SYNC_R_VN_MAG),
    // next sin and cos for the log
    263: sync_mac(SYNC_NEW, A_EXT, SYNC_AEXT_COS, B_IMM, SYNC_IMM_ONE, 16, SYNC_R_COS_NXT),
    264: sync_mac(SYNC_NEW, A_EXT, SYNC_AEXT_SIN, B_IMM, SYNC_IMM_ONE, 16, SYNC_R_SIN_NXT),
    291: sync_mac(SYNC_NEW, A_EXT, SYNC_AEXT_COS_MOD, B_IMM, SYNC_IMM_ONE, 16, SYNC_R_COS_MOD_NXT),
    292: sync_mac(SYNC_NEW, A_EXT, SYNC_AEXT_SIN_MOD, B_IMM, SYNC_IMM_ONE, 16, SYNC_R_SIN_MOD_NXT),
    default: STEP_NOP
};
// verilog_format: on

// The integrator and theta keep 28 fraction bits
localparam q_t SYNC_INTEG_ONE = 32'sh1000_0000;
localparam q_t SYNC_HALF_TURN_FINE = 32'sh0800_0000;

// Build the register reset image
function automatic logic [SYNC_N_REGS-1:0][31:0] sync_reg_reset();
  logic [SYNC_N_REGS-1:0][31:0] r;
  r = '0;
  r[SYNC_R_OMEGA] = Q_ONE;
  r[SYNC_R_INTEG] = SYNC_INTEG_ONE;
  r[SYNC_R_COS_NXT] = 32'(TRIG_ONE);
  r[SYNC_R_COS_MOD_NXT] = 32'(TRIG_ONE);
  return r;
endfunction

localparam logic [SYNC_N_REGS-1:0][31:0] SYNC_REG_RESET = sync_reg_reset();
