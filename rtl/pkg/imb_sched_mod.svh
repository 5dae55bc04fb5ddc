// mod schedule

// Engine register file
localparam int unsigned MOD_R_NORM_VP = 0;
localparam int unsigned MOD_R_NORM_VN = 1;
localparam int unsigned MOD_R_VP = 2;
localparam int unsigned MOD_R_VN = 3;
localparam int unsigned MOD_R_VDIFF = 4;
localparam int unsigned MOD_R_DV_D = 4;
localparam int unsigned MOD_R_VDIFF_NEG = 5;
localparam int unsigned MOD_R_DV_Q = 5;
localparam int unsigned MOD_R_VLIM = 6;
localparam int unsigned MOD_R_NP_POS = 7;
localparam int unsigned MOD_R_NP_NEG = 8;
localparam int unsigned MOD_R_RECIP_P = 9;
localparam int unsigned MOD_R_RECIP_N = 10;
localparam int unsigned MOD_R_ALPHA_REST = 11;
localparam int unsigned MOD_R_DELTA_ALPHA = 11;
localparam int unsigned MOD_R_BETA_REST = 12;
localparam int unsigned MOD_R_DELTA_BETA = 12;
localparam int unsigned MOD_R_VALPHA = 13;
localparam int unsigned MOD_R_VBETA = 14;
localparam int unsigned MOD_R_VLIM_POS = 15;
localparam int unsigned MOD_R_ANCHOR_D = 16;
localparam int unsigned MOD_R_VB = 16;
localparam int unsigned MOD_R_ANCHOR_Q = 17;
localparam int unsigned MOD_R_VC = 17;
localparam int unsigned MOD_R_RAD = 18;
localparam int unsigned MOD_R_DISC = 18;
localparam int unsigned MOD_R_V0_MM = 18;
localparam int unsigned MOD_R_VLIM_FINE = 19;
localparam int unsigned MOD_R_ALPHA_TOT = 19;
localparam int unsigned MOD_R_Z_HI = 19;
localparam int unsigned MOD_R_DIFF = 20;
localparam int unsigned MOD_R_C = 20;
localparam int unsigned MOD_R_BETA_TOT = 20;
localparam int unsigned MOD_R_Z_LO = 20;
localparam int unsigned MOD_R_SEG_D = 21;
localparam int unsigned MOD_R_LEVEL_A = 21;
localparam int unsigned MOD_R_DUTY_A = 21;
localparam int unsigned MOD_R_SEG_Q = 22;
localparam int unsigned MOD_R_LEVEL_B = 22;
localparam int unsigned MOD_R_DUTY_B = 22;
localparam int unsigned MOD_R_SUM = 23;
localparam int unsigned MOD_R_SEG_SQ = 23;
localparam int unsigned MOD_R_LEVEL_C = 23;
localparam int unsigned MOD_R_DUTY_C = 23;
localparam int unsigned MOD_R_NB = 24;
localparam int unsigned MOD_R_NP_SENS = 24;
localparam int unsigned MOD_R_CMP_A = 24;
localparam int unsigned MOD_R_MAG_A = 25;
localparam int unsigned MOD_R_W = 25;
localparam int unsigned MOD_R_NP = 25;
localparam int unsigned MOD_R_CMP_B = 25;
localparam int unsigned MOD_R_D_LIM = 26;
localparam int unsigned MOD_R_V0 = 26;
localparam int unsigned MOD_R_CMP_C = 26;
localparam int unsigned MOD_R_Q_LIM = 27;
localparam int unsigned MOD_R_PHASE_A = 27;
localparam int unsigned MOD_R_PHASE_B = 28;
localparam int unsigned MOD_R_PHASE_C = 29;
localparam int unsigned MOD_R_VN_SHARE = 30;
localparam int unsigned MOD_R_DAMP_SHARE = 31;

// A_EXT inputs
localparam int unsigned MOD_A_RAW_VP = 0;
localparam int unsigned MOD_A_RAW_VN = 1;
localparam int unsigned MOD_A_CORDIC_X = 2;
localparam int unsigned MOD_A_CORDIC_Y = 3;
localparam int unsigned MOD_A_CORDIC_Z = 4;
localparam int unsigned MOD_A_VREF_PD = 5;
localparam int unsigned MOD_A_VREF_PQ = 6;
localparam int unsigned MOD_A_VREF_ND = 7;
localparam int unsigned MOD_A_VREF_NQ = 8;
localparam int unsigned MOD_A_DAMP_ALPHA = 9;
localparam int unsigned MOD_A_DAMP_BETA = 10;
localparam int unsigned MOD_A_MAX = 11;
localparam int unsigned MOD_A_MIN = 12;
localparam int unsigned MOD_A_RAW_ICA = 13;
localparam int unsigned MOD_A_RAW_ICB = 14;
localparam int unsigned MOD_A_RAW_ICC = 15;
localparam int unsigned MOD_A_DAMP_BOUND = 16;
localparam int unsigned MOD_A_ANCHOR_D = 17;
localparam int unsigned MOD_A_ANCHOR_Q = 18;
localparam int unsigned MOD_A_RESULT = 19;
localparam int unsigned MOD_N_A_EXT = 20;

// B_EXT inputs
localparam int unsigned MOD_B_MANT = 0;
localparam int unsigned MOD_B_COS = 1;
localparam int unsigned MOD_B_SIN = 2;
localparam int unsigned MOD_B_SIN_NEG = 3;
localparam int unsigned MOD_B_T_HALF = 4;
localparam int unsigned MOD_B_SIGN_A = 5;
localparam int unsigned MOD_B_SIGN_B = 6;
localparam int unsigned MOD_B_SIGN_C = 7;
localparam int unsigned MOD_B_QUOT = 8;
localparam int unsigned MOD_B_QUOT_LESS_ONE = 9;
localparam int unsigned MOD_B_SIGN_NB = 10;
localparam int unsigned MOD_N_B_EXT = 11;

// Bank words
localparam int unsigned MOD_K_OFS_VP = imb_reg_pkg::MOD_W_OFS_VP;
localparam int unsigned MOD_K_GAIN_VP = imb_reg_pkg::MOD_W_GAIN_VP;
localparam int unsigned MOD_K_OFS_VN = imb_reg_pkg::MOD_W_OFS_VN;
localparam int unsigned MOD_K_GAIN_VN = imb_reg_pkg::MOD_W_GAIN_VN;
localparam int unsigned MOD_K_LIM = imb_reg_pkg::MOD_W_K_LIM;
localparam int unsigned MOD_K_NP = imb_reg_pkg::MOD_W_K_NP;
localparam int unsigned MOD_N_COEF = imb_reg_pkg::MOD_BANK_WORDS;

// Limit pairs
localparam int unsigned MOD_LIM_POS = 1;
localparam int unsigned MOD_LIM_VEC = 2;
localparam int unsigned MOD_LIM_ZERO = 3;
localparam int unsigned MOD_LIM_CMP = 4;
localparam int unsigned MOD_LIM_UNIT = 5;

// Unit conditions
localparam int unsigned MOD_C_RUN = 0;
localparam int unsigned MOD_C_NEG_A = 1;
localparam int unsigned MOD_C_NEG_B = 2;
localparam int unsigned MOD_C_NEG_C = 3;

// Engine flags
localparam int unsigned MOD_FL_BACKSTOP = 0;
localparam int unsigned MOD_FL_SENS_NEG = 1;
localparam int unsigned MOD_FL_ZERO_CLAMP = 2;
localparam int unsigned MOD_FL_SAT_A = 3;
localparam int unsigned MOD_FL_SAT_B = 4;
localparam int unsigned MOD_FL_SAT_C = 5;
localparam int unsigned MOD_FL_LIMIT = 6;
localparam int unsigned MOD_FL_SCALED = 7;

// Predicates as {pred_en, pred_pol, pred_idx}
localparam logic [5:0] MOD_P_ALWAYS = 6'b00_0000;
localparam logic [5:0] MOD_P_BACKSTOP = {2'b11, 4'(MOD_FL_BACKSTOP)};
localparam logic [5:0] MOD_P_SENS_NEG = {2'b11, 4'(MOD_FL_SENS_NEG)};
localparam logic [5:0] MOD_P_SENS_POS = {2'b10, 4'(MOD_FL_SENS_NEG)};
localparam logic [5:0] MOD_P_UPPER_A = {2'b10, 4'(N_FLAGS + MOD_C_NEG_A)};
localparam logic [5:0] MOD_P_LOWER_A = {2'b11, 4'(N_FLAGS + MOD_C_NEG_A)};
localparam logic [5:0] MOD_P_UPPER_B = {2'b10, 4'(N_FLAGS + MOD_C_NEG_B)};
localparam logic [5:0] MOD_P_LOWER_B = {2'b11, 4'(N_FLAGS + MOD_C_NEG_B)};
localparam logic [5:0] MOD_P_UPPER_C = {2'b10, 4'(N_FLAGS + MOD_C_NEG_C)};
localparam logic [5:0] MOD_P_LOWER_C = {2'b11, 4'(N_FLAGS + MOD_C_NEG_C)};

// Flag updates as {flag_mode, flag_idx}
localparam logic [4:0] MOD_F_NONE = 5'b0_0000;
localparam logic [4:0] MOD_F_BACKSTOP = {FL_CLAMP, 3'(MOD_FL_BACKSTOP)};
localparam logic [4:0] MOD_F_LIMIT = {FL_CLAMP, 3'(MOD_FL_LIMIT)};
localparam logic [4:0] MOD_F_SCALED = {FL_CLAMP, 3'(MOD_FL_SCALED)};
localparam logic [4:0] MOD_F_SENS = {FL_SIGN, 3'(MOD_FL_SENS_NEG)};
localparam logic [4:0] MOD_F_ZERO = {FL_CLAMP, 3'(MOD_FL_ZERO_CLAMP)};
localparam logic [4:0] MOD_F_SAT_A = {FL_CLAMP, 3'(MOD_FL_SAT_A)};
localparam logic [4:0] MOD_F_SAT_B = {FL_CLAMP, 3'(MOD_FL_SAT_B)};
localparam logic [4:0] MOD_F_SAT_C = {FL_CLAMP, 3'(MOD_FL_SAT_C)};

// Immediates: 1.0 and -1.0 at shift 16, -0.5 and sqrt(3)/2 at shift 17
localparam int MOD_ONE = 65536;
localparam int MOD_MINUS_ONE = -65536;
localparam int MOD_MINUS_HALF = -65536;
localparam int MOD_HALF_SQRT3 = 113512;
localparam int MOD_RECIP_SCALE = 256;
localparam int MOD_UNIT_SCALE = 16;
localparam int MOD_SIGN_ONE = 1;

// Dividend of the half-link reciprocals, 2 - 2^-13 in Q12.20
localparam logic signed [31:0] MOD_RECIP_DIVIDEND = 32'sh001F_FF80;

// Bottom of the UNIT pair, 1.0 in Q12.20
localparam logic signed [31:0] MOD_UNIT_LOW = 32'sh0010_0000;

// CORDIC slot rows of this unit
localparam int unsigned MOD_SLOT_RECIP_P = 0;
localparam int unsigned MOD_SLOT_RECIP_N = 1;
localparam int unsigned MOD_SLOT_VEC_NEG = 4;
localparam int unsigned MOD_SLOT_VEC = 7;
localparam int unsigned MOD_SLOT_ROT = 8;

// Clocks of one root and of one divide of the limit helper
localparam int unsigned MOD_ROOT_CLOCKS = 26;
localparam int unsigned MOD_DIV_CLOCKS = 16;

localparam int MOD_SHIFT_FRAME = -1;
localparam int MOD_NO_WB = -1;

// Steps that side logic, other units and testbenches key on
localparam int unsigned MOD_STEP_VP = 4;
localparam int unsigned MOD_STEP_VN = 6;
localparam int unsigned MOD_STEP_RECIP_P = 40;
localparam int unsigned MOD_STEP_RECIP_N = 68;
localparam int unsigned MOD_STEP_ANCHOR_D = 165;
localparam int unsigned MOD_STEP_ANCHOR_Q = 166;
localparam int unsigned MOD_STEP_RAD = 169;
localparam int unsigned MOD_STEP_MAG_NEG = 181;
localparam int unsigned MOD_STEP_VLIM_POS = 183;
localparam int unsigned MOD_STEP_VN_SHARE = 184;
localparam int unsigned MOD_STEP_DAMP_SHARE = 185;
localparam int unsigned MOD_STEP_PARK_N_FIRST = 191;
localparam int unsigned MOD_STEP_ALPHA_REST = 193;
localparam int unsigned MOD_STEP_PARK_N_LAST = 195;
localparam int unsigned MOD_STEP_BETA_REST = 196;
localparam int unsigned MOD_STEP_MAG_A = 199;
localparam int unsigned MOD_STEP_C = 208;
localparam int unsigned MOD_STEP_SEG_FIRST = 215;
localparam int unsigned MOD_STEP_SCALE_FIRST = 216;
localparam int unsigned MOD_STEP_SCALE_LAST = 220;
localparam int unsigned MOD_STEP_SCALED = 225;
localparam int unsigned MOD_STEP_DISC = 227;
localparam int unsigned MOD_STEP_ROOT = 257;
localparam int unsigned MOD_STEP_W = 258;
localparam int unsigned MOD_STEP_T_FIRST = 278;
localparam int unsigned MOD_STEP_D_LIM = 279;
localparam int unsigned MOD_STEP_Q_LIM = 281;
localparam int unsigned MOD_STEP_LIMIT = 282;
localparam int unsigned MOD_STEP_ALPHA = 285;
localparam int unsigned MOD_STEP_BETA = 288;
localparam int unsigned MOD_STEP_DV_D = 289;
localparam int unsigned MOD_STEP_DV_Q = 290;
localparam int unsigned MOD_STEP_MAG = 317;
localparam int unsigned MOD_STEP_ROT_X = 345;
localparam int unsigned MOD_STEP_ROT_Y = 347;
localparam int unsigned MOD_STEP_SENS = 371;
localparam int unsigned MOD_STEP_V0 = 376;
localparam int unsigned MOD_STEP_CMP_A = 391;
localparam int unsigned MOD_STEP_CMP_C = 393;
localparam int unsigned MOD_STEP_SHADOW = 394;
localparam int unsigned MOD_N_STEPS = 401;

// Each root starts in the clock after its radicand is written, and each
// divide in the clock after its operands are written and the helper is free.
localparam int unsigned MOD_CLOCK_ROOT_ANCHOR = MOD_STEP_RAD + 4;
localparam int unsigned MOD_CLOCK_DIV_SCALE = MOD_CLOCK_ROOT_ANCHOR + MOD_ROOT_CLOCKS + 1;
localparam int unsigned MOD_CLOCK_ROOT_SEG = MOD_STEP_DISC + 4;
localparam int unsigned MOD_CLOCK_DIV_SEG = MOD_STEP_W + 4;

// Build one step. A negative shift selects the frame shift, a negative
// destination writes nothing.
// Integer arguments keep the table readable, and only their low bits are used.
/* verilator lint_off UNUSEDSIGNAL */
function automatic step_t mod_step(
    input bit start, input a_src_e a_src, input int a_idx, input b_src_e b_src, input int b_arg,
    input int shift, input int dest, input int lim, input logic [5:0] pred, input logic [4:0] flag);
  step_t step;
  step = STEP_NOP;
  step.mac = 1'b1;
  step.start = start;
  step.a_src = a_src;
  step.a_idx = IDX_W'(a_idx);
  step.b_src = b_src;
  if (b_src == B_IMM) begin
    step.b_imm = COEF_W'(b_arg);
  end else begin
    step.b_idx = IDX_W'(b_arg);
  end
  step.shift_ext = (shift < 0);
  step.shift = (shift < 0) ? 5'd0 : 5'(shift);
  step.wb = (dest >= 0);
  step.wb_idx = (dest >= 0) ? IDX_W'(dest) : '0;
  step.lim = LIM_W'(lim);
  step.pred_en = pred[5];
  step.pred_pol = pred[4];
  step.pred_idx = pred[3:0];
  step.flag_mode = flag_mode_e'(flag[4:3]);
  step.flag_idx = flag[2:0];
  return step;
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// Rows: start, A source and index, B source and index or immediate, shift,
// destination, clamp pair, predicate, flag. Missing rows are bubbles.
// verilog_format: off
localparam step_t MOD_TABLE[MOD_N_STEPS] = '{
    // Calibrate the half-link voltages
      0: mod_step(1, A_EXT,  MOD_A_RAW_VP,       B_EXT,  MOD_B_MANT,           MOD_SHIFT_FRAME, MOD_R_NORM_VP,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
      1: mod_step(0, A_COEF, MOD_K_OFS_VP,       B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_VP,            0,             MOD_P_ALWAYS,   MOD_F_NONE),
      2: mod_step(1, A_EXT,  MOD_A_RAW_VN,       B_EXT,  MOD_B_MANT,           MOD_SHIFT_FRAME, MOD_R_NORM_VN,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
      3: mod_step(0, A_COEF, MOD_K_OFS_VN,       B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_VN,            0,             MOD_P_ALWAYS,   MOD_F_NONE),
      4: mod_step(1, A_REG,  MOD_R_VP,           B_COEF, MOD_K_GAIN_VP,        14,              MOD_R_VP,            0,             MOD_P_ALWAYS,   MOD_F_NONE),
      6: mod_step(1, A_REG,  MOD_R_VN,           B_COEF, MOD_K_GAIN_VN,        14,              MOD_R_VN,            0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Form the link difference, the vector limit and the neutral-point offsets
      7: mod_step(1, A_REG,  MOD_R_VP,           B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
      9: mod_step(0, A_REG,  MOD_R_VN,           B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_VDIFF,         0,             MOD_P_ALWAYS,   MOD_F_NONE),
     10: mod_step(1, A_REG,  MOD_R_VN,           B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
     11: mod_step(0, A_REG,  MOD_R_VP,           B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_VDIFF_NEG,     0,             MOD_P_ALWAYS,   MOD_F_NONE),
     12: mod_step(1, A_REG,  MOD_R_VP,           B_COEF, MOD_K_LIM,            17,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
     13: mod_step(0, A_REG,  MOD_R_VN,           B_COEF, MOD_K_LIM,            17,              MOD_R_VLIM,          MOD_LIM_POS,   MOD_P_ALWAYS,   MOD_F_NONE),
     14: mod_step(1, A_REG,  MOD_R_VDIFF,        B_COEF, MOD_K_NP,             14,              MOD_R_NP_POS,        0,             MOD_P_ALWAYS,   MOD_F_NONE),
     15: mod_step(1, A_REG,  MOD_R_VDIFF_NEG,    B_COEF, MOD_K_NP,             14,              MOD_R_NP_NEG,        0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Store the half-link reciprocals in Q3.28, so that B_REG reads them in Q3.14
     40: mod_step(1, A_EXT,  MOD_A_CORDIC_Z,     B_IMM,  MOD_RECIP_SCALE,      0,               MOD_R_RECIP_P,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
     68: mod_step(1, A_EXT,  MOD_A_CORDIC_Z,     B_IMM,  MOD_RECIP_SCALE,      0,               MOD_R_RECIP_N,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Copy the negated anchor in Q3.28 and square it
    165: mod_step(1, A_EXT,  MOD_A_ANCHOR_D,     B_IMM,  MOD_MINUS_ONE,        8,               MOD_R_ANCHOR_D,      0,             MOD_P_ALWAYS,   MOD_F_NONE),
    166: mod_step(1, A_EXT,  MOD_A_ANCHOR_Q,     B_IMM,  MOD_MINUS_ONE,        8,               MOD_R_ANCHOR_Q,      0,             MOD_P_ALWAYS,   MOD_F_NONE),
    168: mod_step(1, A_REG,  MOD_R_ANCHOR_D,     B_REG,  MOD_R_ANCHOR_D,       22,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    169: mod_step(0, A_REG,  MOD_R_ANCHOR_Q,     B_REG,  MOD_R_ANCHOR_Q,       22,              MOD_R_RAD,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Take the negative sequence and the damping bound from the linear range
    181: mod_step(1, A_EXT,  MOD_A_CORDIC_X,     B_IMM,  MOD_MINUS_ONE,        16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    182: mod_step(0, A_EXT,  MOD_A_DAMP_BOUND,   B_IMM,  MOD_MINUS_ONE,        16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    183: mod_step(0, A_REG,  MOD_R_VLIM,         B_IMM,  MOD_ONE,              16,              MOD_R_VLIM_POS,      MOD_LIM_POS,   MOD_P_ALWAYS,   MOD_F_NONE),
    184: mod_step(1, A_EXT,  MOD_A_CORDIC_X,     B_IMM,  MOD_ONE,              16,              MOD_R_VN_SHARE,      0,             MOD_P_ALWAYS,   MOD_F_NONE),
    185: mod_step(1, A_EXT,  MOD_A_DAMP_BOUND,   B_IMM,  MOD_ONE,              16,              MOD_R_DAMP_SHARE,    0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Keep VLIM+ in Q3.28
    186: mod_step(1, A_REG,  MOD_R_VLIM_POS,     B_IMM,  MOD_ONE,              8,               MOD_R_VLIM_FINE,     0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Add the negative sequence and the damping term
    191: mod_step(1, A_EXT,  MOD_A_VREF_ND,      B_EXT,  MOD_B_COS,            16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    192: mod_step(0, A_EXT,  MOD_A_VREF_NQ,      B_EXT,  MOD_B_SIN,            16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    193: mod_step(0, A_EXT,  MOD_A_DAMP_ALPHA,   B_IMM,  MOD_ONE,              16,              MOD_R_ALPHA_REST,    0,             MOD_P_ALWAYS,   MOD_F_NONE),
    194: mod_step(1, A_EXT,  MOD_A_VREF_ND,      B_EXT,  MOD_B_SIN_NEG,        16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    195: mod_step(0, A_EXT,  MOD_A_VREF_NQ,      B_EXT,  MOD_B_COS,            16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    196: mod_step(0, A_EXT,  MOD_A_DAMP_BETA,    B_IMM,  MOD_ONE,              16,              MOD_R_BETA_REST,     0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Form c = (VLIM+ - |v_a|) (VLIM+ + |v_a|) in Q3.28, at least 0
    199: mod_step(1, A_EXT,  MOD_A_RESULT,       B_IMM,  MOD_ONE,              8,               MOD_R_MAG_A,         0,             MOD_P_ALWAYS,   MOD_F_NONE),
    202: mod_step(1, A_REG,  MOD_R_VLIM_FINE,    B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    203: mod_step(0, A_REG,  MOD_R_MAG_A,        B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_DIFF,          0,             MOD_P_ALWAYS,   MOD_F_NONE),
    204: mod_step(1, A_REG,  MOD_R_VLIM_FINE,    B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    205: mod_step(0, A_REG,  MOD_R_MAG_A,        B_IMM,  MOD_ONE,              16,              MOD_R_SUM,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    208: mod_step(1, A_REG,  MOD_R_DIFF,         B_REG,  MOD_R_SUM,            14,              MOD_R_C,             MOD_LIM_POS,   MOD_P_ALWAYS,   MOD_F_NONE),
    // Form the segment from the scaled anchor to the request
    215: mod_step(1, A_EXT,  MOD_A_VREF_PD,      B_IMM,  MOD_ONE,              8,               MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    216: mod_step(0, A_REG,  MOD_R_ANCHOR_D,     B_EXT,  MOD_B_QUOT,           16,              MOD_R_SEG_D,         0,             MOD_P_ALWAYS,   MOD_F_NONE),
    217: mod_step(1, A_EXT,  MOD_A_VREF_PQ,      B_IMM,  MOD_ONE,              8,               MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    218: mod_step(0, A_REG,  MOD_R_ANCHOR_Q,     B_EXT,  MOD_B_QUOT,           16,              MOD_R_SEG_Q,         0,             MOD_P_ALWAYS,   MOD_F_NONE),
    219: mod_step(1, A_REG,  MOD_R_ANCHOR_D,     B_EXT,  MOD_B_QUOT,           16,              MOD_R_ANCHOR_D,      0,             MOD_P_ALWAYS,   MOD_F_NONE),
    220: mod_step(1, A_REG,  MOD_R_ANCHOR_Q,     B_EXT,  MOD_B_QUOT,           16,              MOD_R_ANCHOR_Q,      0,             MOD_P_ALWAYS,   MOD_F_NONE),
    221: mod_step(1, A_REG,  MOD_R_SEG_D,        B_REG,  MOD_R_SEG_D,          20,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    222: mod_step(0, A_REG,  MOD_R_SEG_Q,        B_REG,  MOD_R_SEG_Q,          20,              MOD_R_SEG_SQ,        0,             MOD_P_ALWAYS,   MOD_F_NONE),
    223: mod_step(1, A_REG,  MOD_R_SEG_D,        B_REG,  MOD_R_ANCHOR_D,       14,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    224: mod_step(0, A_REG,  MOD_R_SEG_Q,        B_REG,  MOD_R_ANCHOR_Q,       14,              MOD_R_NB,            0,             MOD_P_ALWAYS,   MOD_F_NONE),
    225: mod_step(1, A_EXT,  MOD_A_RESULT,       B_IMM,  MOD_UNIT_SCALE,       0,               MOD_NO_WB,           MOD_LIM_UNIT,  MOD_P_ALWAYS,   MOD_F_SCALED),
    226: mod_step(1, A_REG,  MOD_R_SEG_SQ,       B_REG,  MOD_R_C,              12,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    227: mod_step(0, A_REG,  MOD_R_NB,           B_REG,  MOD_R_NB,             18,              MOD_R_DISC,          0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Add the root to |b| for the quotient
    257: mod_step(1, A_EXT,  MOD_A_RESULT,       B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    258: mod_step(0, A_REG,  MOD_R_NB,           B_EXT,  MOD_B_SIGN_NB,        6,               MOD_R_W,             0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Move the request along the segment by the quotient
    278: mod_step(1, A_EXT,  MOD_A_VREF_PD,      B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    279: mod_step(0, A_REG,  MOD_R_SEG_D,        B_EXT,  MOD_B_QUOT_LESS_ONE,  24,              MOD_R_D_LIM,         0,             MOD_P_ALWAYS,   MOD_F_NONE),
    280: mod_step(1, A_EXT,  MOD_A_VREF_PQ,      B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    281: mod_step(0, A_REG,  MOD_R_SEG_Q,        B_EXT,  MOD_B_QUOT_LESS_ONE,  24,              MOD_R_Q_LIM,         0,             MOD_P_ALWAYS,   MOD_F_NONE),
    282: mod_step(1, A_EXT,  MOD_A_RESULT,       B_IMM,  MOD_UNIT_SCALE,       0,               MOD_NO_WB,           MOD_LIM_UNIT,  MOD_P_ALWAYS,   MOD_F_LIMIT),
    // Add the positive sequence to the total
    283: mod_step(1, A_REG,  MOD_R_ALPHA_REST,   B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    284: mod_step(0, A_REG,  MOD_R_D_LIM,        B_EXT,  MOD_B_COS,            16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    285: mod_step(0, A_REG,  MOD_R_Q_LIM,        B_EXT,  MOD_B_SIN_NEG,        16,              MOD_R_VALPHA,        0,             MOD_P_ALWAYS,   MOD_F_NONE),
    286: mod_step(1, A_REG,  MOD_R_BETA_REST,    B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    287: mod_step(0, A_REG,  MOD_R_D_LIM,        B_EXT,  MOD_B_SIN,            16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    288: mod_step(0, A_REG,  MOD_R_Q_LIM,        B_EXT,  MOD_B_COS,            16,              MOD_R_VBETA,         0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Form the differences of the positive frame and keep the total
    289: mod_step(1, A_REG,  MOD_R_SEG_D,        B_EXT,  MOD_B_QUOT_LESS_ONE,  24,              MOD_R_DV_D,          0,             MOD_P_ALWAYS,   MOD_F_NONE),
    290: mod_step(1, A_REG,  MOD_R_SEG_Q,        B_EXT,  MOD_B_QUOT_LESS_ONE,  24,              MOD_R_DV_Q,          0,             MOD_P_ALWAYS,   MOD_F_NONE),
    291: mod_step(1, A_REG,  MOD_R_VALPHA,       B_IMM,  MOD_ONE,              16,              MOD_R_ALPHA_TOT,     0,             MOD_P_ALWAYS,   MOD_F_NONE),
    292: mod_step(1, A_REG,  MOD_R_VBETA,        B_IMM,  MOD_ONE,              16,              MOD_R_BETA_TOT,      0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Compare the magnitude of the total with the linear range
    317: mod_step(1, A_EXT,  MOD_A_CORDIC_X,     B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           MOD_LIM_VEC,   MOD_P_ALWAYS,   MOD_F_BACKSTOP),
    // Take the radial backstop from the rotation and its change of the total
    345: mod_step(1, A_EXT,  MOD_A_CORDIC_X,     B_IMM,  MOD_ONE,              16,              MOD_R_VALPHA,        0,             MOD_P_BACKSTOP, MOD_F_NONE),
    346: mod_step(0, A_REG,  MOD_R_ALPHA_TOT,    B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_DELTA_ALPHA,   0,             MOD_P_ALWAYS,   MOD_F_NONE),
    347: mod_step(1, A_EXT,  MOD_A_CORDIC_Y,     B_IMM,  MOD_ONE,              16,              MOD_R_VBETA,         0,             MOD_P_BACKSTOP, MOD_F_NONE),
    348: mod_step(0, A_REG,  MOD_R_BETA_TOT,     B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_DELTA_BETA,    0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Split into phases, phase a is alpha
    349: mod_step(1, A_REG,  MOD_R_VALPHA,       B_IMM,  MOD_MINUS_HALF,       17,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    350: mod_step(0, A_REG,  MOD_R_VBETA,        B_IMM,  MOD_HALF_SQRT3,       17,              MOD_R_VB,            0,             MOD_P_ALWAYS,   MOD_F_NONE),
    351: mod_step(1, A_REG,  MOD_R_VALPHA,       B_IMM,  MOD_MINUS_HALF,       17,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    352: mod_step(0, A_REG,  MOD_R_VBETA,        B_IMM, -MOD_HALF_SQRT3,       17,              MOD_R_VC,            0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Form the min-max zero sequence and its limits
    355: mod_step(1, A_EXT,  MOD_A_MAX,          B_IMM,  MOD_MINUS_HALF,       17,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    356: mod_step(0, A_EXT,  MOD_A_MIN,          B_IMM,  MOD_MINUS_HALF,       17,              MOD_R_V0_MM,         0,             MOD_P_ALWAYS,   MOD_F_NONE),
    357: mod_step(1, A_REG,  MOD_R_VP,           B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    358: mod_step(0, A_EXT,  MOD_A_MAX,          B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_Z_HI,          0,             MOD_P_ALWAYS,   MOD_F_NONE),
    359: mod_step(1, A_REG,  MOD_R_VN,           B_IMM,  MOD_MINUS_ONE,        16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    360: mod_step(0, A_EXT,  MOD_A_MIN,          B_IMM,  MOD_MINUS_ONE,        16,              MOD_R_Z_LO,          0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Find the levels with the min-max zero sequence
    361: mod_step(1, A_REG,  MOD_R_VALPHA,       B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    362: mod_step(0, A_REG,  MOD_R_V0_MM,        B_IMM,  MOD_ONE,              16,              MOD_R_LEVEL_A,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
    363: mod_step(1, A_REG,  MOD_R_VB,           B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    364: mod_step(0, A_REG,  MOD_R_V0_MM,        B_IMM,  MOD_ONE,              16,              MOD_R_LEVEL_B,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
    365: mod_step(1, A_REG,  MOD_R_VC,           B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    366: mod_step(0, A_REG,  MOD_R_V0_MM,        B_IMM,  MOD_ONE,              16,              MOD_R_LEVEL_C,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Sign the neutral-point offset by the current sensitivity
    369: mod_step(1, A_EXT,  MOD_A_RAW_ICA,      B_EXT,  MOD_B_SIGN_A,         0,               MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    370: mod_step(0, A_EXT,  MOD_A_RAW_ICB,      B_EXT,  MOD_B_SIGN_B,         0,               MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    371: mod_step(0, A_EXT,  MOD_A_RAW_ICC,      B_EXT,  MOD_B_SIGN_C,         0,               MOD_R_NP_SENS,       0,             MOD_P_ALWAYS,   MOD_F_SENS),
    372: mod_step(1, A_REG,  MOD_R_NP_POS,       B_IMM,  MOD_ONE,              16,              MOD_R_NP,            0,             MOD_P_SENS_NEG, MOD_F_NONE),
    373: mod_step(1, A_REG,  MOD_R_NP_NEG,       B_IMM,  MOD_ONE,              16,              MOD_R_NP,            0,             MOD_P_SENS_POS, MOD_F_NONE),
    // Keep the total zero sequence inside both half-links
    374: mod_step(1, A_REG,  MOD_R_V0_MM,        B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    376: mod_step(0, A_REG,  MOD_R_NP,           B_IMM,  MOD_ONE,              16,              MOD_R_V0,            MOD_LIM_ZERO,  MOD_P_ALWAYS,   MOD_F_ZERO),
    // Add the zero sequence to the phases
    379: mod_step(1, A_REG,  MOD_R_VALPHA,       B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    380: mod_step(0, A_REG,  MOD_R_V0,           B_IMM,  MOD_ONE,              16,              MOD_R_PHASE_A,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
    381: mod_step(1, A_REG,  MOD_R_VB,           B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    382: mod_step(0, A_REG,  MOD_R_V0,           B_IMM,  MOD_ONE,              16,              MOD_R_PHASE_B,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
    383: mod_step(1, A_REG,  MOD_R_VC,           B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    384: mod_step(0, A_REG,  MOD_R_V0,           B_IMM,  MOD_ONE,              16,              MOD_R_PHASE_C,       0,             MOD_P_ALWAYS,   MOD_F_NONE),
    // Divide by the active half-link
    385: mod_step(1, A_REG,  MOD_R_PHASE_A,      B_REG,  MOD_R_RECIP_P,        15,              MOD_R_DUTY_A,        0,             MOD_P_UPPER_A,  MOD_F_NONE),
    386: mod_step(1, A_REG,  MOD_R_PHASE_A,      B_REG,  MOD_R_RECIP_N,        15,              MOD_R_DUTY_A,        0,             MOD_P_LOWER_A,  MOD_F_NONE),
    387: mod_step(1, A_REG,  MOD_R_PHASE_B,      B_REG,  MOD_R_RECIP_P,        15,              MOD_R_DUTY_B,        0,             MOD_P_UPPER_B,  MOD_F_NONE),
    388: mod_step(1, A_REG,  MOD_R_PHASE_B,      B_REG,  MOD_R_RECIP_N,        15,              MOD_R_DUTY_B,        0,             MOD_P_LOWER_B,  MOD_F_NONE),
    389: mod_step(1, A_REG,  MOD_R_PHASE_C,      B_REG,  MOD_R_RECIP_P,        15,              MOD_R_DUTY_C,        0,             MOD_P_UPPER_C,  MOD_F_NONE),
    390: mod_step(1, A_REG,  MOD_R_PHASE_C,      B_REG,  MOD_R_RECIP_N,        15,              MOD_R_DUTY_C,        0,             MOD_P_LOWER_C,  MOD_F_NONE),
    // Scale to compare values, saturated at the carrier
    391: mod_step(1, A_REG,  MOD_R_DUTY_A,       B_EXT,  MOD_B_T_HALF,         20,              MOD_R_CMP_A,         MOD_LIM_CMP,   MOD_P_ALWAYS,   MOD_F_SAT_A),
    392: mod_step(1, A_REG,  MOD_R_DUTY_B,       B_EXT,  MOD_B_T_HALF,         20,              MOD_R_CMP_B,         MOD_LIM_CMP,   MOD_P_ALWAYS,   MOD_F_SAT_B),
    393: mod_step(1, A_REG,  MOD_R_DUTY_C,       B_EXT,  MOD_B_T_HALF,         20,              MOD_R_CMP_C,         MOD_LIM_CMP,   MOD_P_ALWAYS,   MOD_F_SAT_C),
    // Add the backstop to the differences fed back to imb_cc
    395: mod_step(1, A_REG,  MOD_R_DV_D,         B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    396: mod_step(0, A_REG,  MOD_R_DELTA_ALPHA,  B_EXT,  MOD_B_COS,            16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    397: mod_step(0, A_REG,  MOD_R_DELTA_BETA,   B_EXT,  MOD_B_SIN,            16,              MOD_R_DV_D,          0,             MOD_P_BACKSTOP, MOD_F_NONE),
    398: mod_step(1, A_REG,  MOD_R_DV_Q,         B_IMM,  MOD_ONE,              16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    399: mod_step(0, A_REG,  MOD_R_DELTA_ALPHA,  B_EXT,  MOD_B_SIN_NEG,        16,              MOD_NO_WB,           0,             MOD_P_ALWAYS,   MOD_F_NONE),
    400: mod_step(0, A_REG,  MOD_R_DELTA_BETA,   B_EXT,  MOD_B_COS,            16,              MOD_R_DV_Q,          0,             MOD_P_BACKSTOP, MOD_F_NONE),
    default: STEP_NOP
};
// verilog_format: on

localparam int unsigned MOD_N_REGS = MOD_R_DAMP_SHARE + 1;

localparam logic [MOD_N_REGS-1:0][31:0] MOD_REG_RESET = '0;
