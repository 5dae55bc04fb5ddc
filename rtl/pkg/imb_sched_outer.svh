// outer schedule

// Engine register file
localparam int unsigned OUTER_R_LINK_ERR = 0;
localparam int unsigned OUTER_R_INT = 1;
localparam int unsigned OUTER_R_IQ_HOLD = 2;
localparam int unsigned OUTER_R_ID_P_REF = 3;
localparam int unsigned OUTER_R_I_NEG_LAST = 3;
localparam int unsigned OUTER_R_IQ_P_REF = 4;
localparam int unsigned OUTER_R_ID_N_REF = 5;
localparam int unsigned OUTER_R_IQ_N_REF = 6;
localparam int unsigned OUTER_R_I_NEG = 7;
localparam int unsigned OUTER_R_IQ_NRM = 8;
localparam int unsigned OUTER_R_FLOOR = 8;
localparam int unsigned OUTER_R_DROOP_ERR = 9;
localparam int unsigned OUTER_R_RAMP_DIR = 9;
localparam int unsigned OUTER_R_SUM = 9;
localparam int unsigned OUTER_R_AVAIL = 9;
localparam int unsigned OUTER_R_IMAX_LAST = 9;
localparam int unsigned OUTER_R_HINGE0 = 10;
localparam int unsigned OUTER_R_HINGE1 = 11;
localparam int unsigned OUTER_R_HINGE2 = 12;
localparam int unsigned OUTER_R_HINGE3 = 13;
localparam int unsigned OUTER_R_I_NEG_D = 11;
localparam int unsigned OUTER_R_I_NEG_Q = 12;
localparam int unsigned OUTER_R_ROOM = 10;
localparam int unsigned OUTER_R_D_MINUS = 11;
localparam int unsigned OUTER_R_D_PLUS = 12;
localparam int unsigned OUTER_R_I_NEG_LIM = 13;
localparam int unsigned OUTER_R_RADICAND = 13;
localparam int unsigned OUTER_N_REGS = 14;

// A_EXT inputs
localparam int unsigned OUTER_A_VP = 0;
localparam int unsigned OUTER_A_VN = 1;
localparam int unsigned OUTER_A_VP_MAG = 2;
localparam int unsigned OUTER_A_VN_MAG = 3;
localparam int unsigned OUTER_A_VN_D = 4;
localparam int unsigned OUTER_A_VN_Q = 5;
localparam int unsigned OUTER_A_CUT_Q = 6;
localparam int unsigned OUTER_A_ID_N_FILT = 7;
localparam int unsigned OUTER_A_IQ_N_FILT = 8;
localparam int unsigned OUTER_A_IQ_P_CUR = 9;
localparam int unsigned OUTER_N_A_EXT = 10;

// B_EXT inputs
localparam int unsigned OUTER_B_HELP = 0;
localparam int unsigned OUTER_B_HELP_INV = 1;
localparam int unsigned OUTER_B_K_NEG_ABS = 2;
localparam int unsigned OUTER_B_D_MINUS = 3;
localparam int unsigned OUTER_B_D_PLUS = 4;
localparam int unsigned OUTER_B_KI = 5;
localparam int unsigned OUTER_N_B_EXT = 6;

// Right shift of KI_TS_DC in SAG and RECOVERY
localparam int unsigned OUTER_KI_RIDE_SHIFT = 3;

// Bank words
localparam int unsigned OUTER_K_VDC_REF = 0;
localparam int unsigned OUTER_K_KP_DC = 1;
localparam int unsigned OUTER_K_KI_TS_DC = 2;
localparam int unsigned OUTER_K_Q_REF = 3;
localparam int unsigned OUTER_K_K_DROOP = 4;
localparam int unsigned OUTER_K_V_REF = 5;
localparam int unsigned OUTER_K_IMAX = 6;
localparam int unsigned OUTER_K_CURVE_V0 = 7;
localparam int unsigned OUTER_K_CURVE_V1 = 8;
localparam int unsigned OUTER_K_CURVE_V2 = 9;
localparam int unsigned OUTER_K_CURVE_V3 = 10;
localparam int unsigned OUTER_K_CURVE_S0 = 11;
localparam int unsigned OUTER_K_CURVE_S1 = 12;
localparam int unsigned OUTER_K_CURVE_S2 = 13;
localparam int unsigned OUTER_K_CURVE_S3 = 14;
localparam int unsigned OUTER_K_K_NEG = 15;
localparam int unsigned OUTER_K_I_FLOOR = 16;
localparam int unsigned OUTER_K_REF_STEP = 17;
localparam int unsigned OUTER_N_COEF = 18;

// Limit pairs
localparam int unsigned OUTER_LIM_NONNEG = 1;
localparam int unsigned OUTER_LIM_ID = 2;
localparam int unsigned OUTER_LIM_ROOM = 3;
localparam int unsigned OUTER_LIM_I_NEG = 4;
localparam int unsigned OUTER_LIM_STEP = 5;
localparam int unsigned OUTER_LIM_INT = 6;

// Unit conditions
localparam int unsigned OUTER_C_RUN = 0;
localparam int unsigned OUTER_C_DROOP = 1;
localparam int unsigned OUTER_C_SAG = 2;
localparam int unsigned OUTER_C_RIDE = 3;

// Engine flags
localparam int unsigned OUTER_FL_IQ_NEG = 0;
localparam int unsigned OUTER_FL_SHORT = 1;
localparam int unsigned OUTER_FL_DEL_NEG = 2;
localparam int unsigned OUTER_FL_IMAX_STEP = 3;
localparam int unsigned OUTER_FL_I_NEG_STEP = 4;
localparam int unsigned OUTER_FL_IQ_STEP = 5;

// Predicates as {pred_en, pred_pol, pred_idx}
localparam logic [5:0] OUTER_P_ALWAYS = 6'b00_0000;
localparam logic [5:0] OUTER_P_RUN = {2'b11, 4'(N_FLAGS + OUTER_C_RUN)};
localparam logic [5:0] OUTER_P_HOLD = {2'b10, 4'(N_FLAGS + OUTER_C_RUN)};
localparam logic [5:0] OUTER_P_DROOP = {2'b11, 4'(N_FLAGS + OUTER_C_DROOP)};
localparam logic [5:0] OUTER_P_SETPOINT = {2'b10, 4'(N_FLAGS + OUTER_C_DROOP)};
localparam logic [5:0] OUTER_P_SAG = {2'b11, 4'(N_FLAGS + OUTER_C_SAG)};
localparam logic [5:0] OUTER_P_RIDE = {2'b11, 4'(N_FLAGS + OUTER_C_RIDE)};
localparam logic [5:0] OUTER_P_IQ_POS = {2'b10, 4'(OUTER_FL_IQ_NEG)};
localparam logic [5:0] OUTER_P_IQ_NEG = {2'b11, 4'(OUTER_FL_IQ_NEG)};
localparam logic [5:0] OUTER_P_FLOOR_FITS = {2'b10, 4'(OUTER_FL_SHORT)};
localparam logic [5:0] OUTER_P_FLOOR_SHORT = {2'b11, 4'(OUTER_FL_SHORT)};
localparam logic [5:0] OUTER_P_DEL_POS = {2'b10, 4'(OUTER_FL_DEL_NEG)};
localparam logic [5:0] OUTER_P_DEL_NEG = {2'b11, 4'(OUTER_FL_DEL_NEG)};

// Flag updates as {flag_mode, flag_idx}
localparam logic [4:0] OUTER_F_NONE = 5'b0_0000;
localparam logic [4:0] OUTER_F_SIGN_IQ = {FL_SIGN, 3'(OUTER_FL_IQ_NEG)};
localparam logic [4:0] OUTER_F_SIGN_SHORT = {FL_SIGN, 3'(OUTER_FL_SHORT)};
localparam logic [4:0] OUTER_F_SIGN_DEL = {FL_SIGN, 3'(OUTER_FL_DEL_NEG)};
localparam logic [4:0] OUTER_F_STEP_IMAX = {FL_CLAMP, 3'(OUTER_FL_IMAX_STEP)};
localparam logic [4:0] OUTER_F_STEP_I_NEG = {FL_CLAMP, 3'(OUTER_FL_I_NEG_STEP)};
localparam logic [4:0] OUTER_F_STEP_IQ = {FL_CLAMP, 3'(OUTER_FL_IQ_STEP)};

// Immediates at shift 16
localparam int OUTER_ONE = 65536;
localparam int OUTER_MINUS_ONE = -65536;
localparam int OUTER_NO_WB = -1;

// Steps that side logic and testbenches key on
localparam int unsigned OUTER_STEP_IMAX_STEP = 141;
localparam int unsigned OUTER_STEP_I_NEG_STEP = 227;
localparam int unsigned OUTER_STEP_IQ_STEP = 229;
localparam int unsigned OUTER_STEP_VP = 150;
localparam int unsigned OUTER_STEP_VN = 151;
localparam int unsigned OUTER_STEP_VN_D = 153;
localparam int unsigned OUTER_STEP_VN_Q = 154;
localparam int unsigned OUTER_STEP_MAG_FIRST = 158;
localparam int unsigned OUTER_STEP_MAG_LAST = 170;
localparam int unsigned OUTER_STEP_VN_MAG = 173;
localparam int unsigned OUTER_STEP_SUP = 175;
localparam int unsigned OUTER_STEP_RAMP_DIV = 176;
localparam int unsigned OUTER_STEP_I_NEG_D = 180;
localparam int unsigned OUTER_STEP_I_NEG_Q = 181;
localparam int unsigned OUTER_STEP_W_FIRST = 193;
localparam int unsigned OUTER_STEP_W_LAST = 197;
localparam int unsigned OUTER_STEP_LIMIT_DIV = 204;
localparam int unsigned OUTER_STEP_K_FIRST = 221;
localparam int unsigned OUTER_STEP_K_LAST = 224;
localparam int unsigned OUTER_STEP_I_NEG_ROOT = 225;
localparam int unsigned OUTER_STEP_I_NEG_LIMIT = 250;
localparam int unsigned OUTER_STEP_CUT_FIRST = 255;
localparam int unsigned OUTER_STEP_CUT_LAST = 264;
localparam int unsigned OUTER_STEP_ROOT = 272;
localparam int unsigned OUTER_STEP_INT = 299;
localparam int unsigned OUTER_STEP_EXPORT = 302;
localparam int unsigned OUTER_N_STEPS = 303;

// Helper clocks per operation and the tick phase that runs the outer loop
localparam int unsigned OUTER_DIV_CLOCKS = 16;
localparam int unsigned OUTER_ROOT_CLOCKS = 26;
localparam int unsigned OUTER_HELP_W = 26;
localparam int unsigned OUTER_TICK_W = 16;
localparam logic [1:0] OUTER_PHASE = 2'd1;

// Build one step. A negative destination writes nothing.
// Integer arguments keep the table readable, and only their low bits are used.
/* verilator lint_off UNUSEDSIGNAL */
function automatic step_t outer_step(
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
  step.shift = 5'(shift);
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
localparam step_t OUTER_TABLE[OUTER_N_STEPS] = '{
    // step of IMAX since the last outer tick, and the last |I-| kept in r3
    140: outer_step(1, A_COEF, OUTER_K_IMAX,      B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    141: outer_step(0, A_REG,  OUTER_R_IMAX_LAST, B_IMM,  OUTER_MINUS_ONE,   16, OUTER_NO_WB,       OUTER_LIM_STEP,   OUTER_P_ALWAYS,      OUTER_F_STEP_IMAX),
    142: outer_step(1, A_REG,  OUTER_R_I_NEG,     B_IMM,  OUTER_ONE,         16, OUTER_R_I_NEG_LAST, 0,               OUTER_P_ALWAYS,      OUTER_F_NONE),
    // link error
    150: outer_step(1, A_EXT,  OUTER_A_VP,        B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    151: outer_step(0, A_EXT,  OUTER_A_VN,        B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    152: outer_step(0, A_COEF, OUTER_K_VDC_REF,   B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_LINK_ERR,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // negative sequence before the ramp, turned by -90 degrees so that I- lowers V-
    153: outer_step(1, A_EXT,  OUTER_A_VN_D,      B_COEF, OUTER_K_K_NEG,     14, OUTER_R_IQ_N_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    154: outer_step(1, A_EXT,  OUTER_A_VN_Q,      B_COEF, OUTER_K_K_NEG,     14, OUTER_R_ID_N_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    156: outer_step(1, A_REG,  OUTER_R_IQ_N_REF,  B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_IQ_N_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // normal reactive reference
    158: outer_step(1, A_EXT,  OUTER_A_VP_MAG,    B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    159: outer_step(0, A_COEF, OUTER_K_V_REF,     B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_DROOP_ERR, 0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    160: outer_step(1, A_COEF, OUTER_K_Q_REF,     B_IMM,  OUTER_ONE,         16, OUTER_R_IQ_NRM,    0,                OUTER_P_SETPOINT,    OUTER_F_NONE),
    162: outer_step(1, A_REG,  OUTER_R_DROOP_ERR, B_COEF, OUTER_K_K_DROOP,   14, OUTER_R_IQ_NRM,    0,                OUTER_P_DROOP,       OUTER_F_NONE),
    // hinges of the sag curve
    163: outer_step(1, A_COEF, OUTER_K_CURVE_V0,  B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    164: outer_step(0, A_EXT,  OUTER_A_VP_MAG,    B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_HINGE0,    OUTER_LIM_NONNEG, OUTER_P_ALWAYS,      OUTER_F_NONE),
    165: outer_step(1, A_COEF, OUTER_K_CURVE_V1,  B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    166: outer_step(0, A_EXT,  OUTER_A_VP_MAG,    B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_HINGE1,    OUTER_LIM_NONNEG, OUTER_P_ALWAYS,      OUTER_F_NONE),
    167: outer_step(1, A_COEF, OUTER_K_CURVE_V2,  B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    168: outer_step(0, A_EXT,  OUTER_A_VP_MAG,    B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_HINGE2,    OUTER_LIM_NONNEG, OUTER_P_ALWAYS,      OUTER_F_NONE),
    169: outer_step(1, A_COEF, OUTER_K_CURVE_V3,  B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    170: outer_step(0, A_EXT,  OUTER_A_VP_MAG,    B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_HINGE3,    OUTER_LIM_NONNEG, OUTER_P_ALWAYS,      OUTER_F_NONE),
    // ramp direction for the supervisor
    171: outer_step(1, A_REG,  OUTER_R_IQ_NRM,    B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    172: outer_step(0, A_REG,  OUTER_R_IQ_HOLD,   B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_RAMP_DIR,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // negative-sequence magnitude
    173: outer_step(1, A_EXT,  OUTER_A_VN_MAG,    B_EXT,  OUTER_B_K_NEG_ABS, 14, OUTER_R_I_NEG,     0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // curve, kept while in SAG
    174: outer_step(1, A_REG,  OUTER_R_HINGE0,    B_COEF, OUTER_K_CURVE_S0,  14, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    175: outer_step(0, A_REG,  OUTER_R_HINGE1,    B_COEF, OUTER_K_CURVE_S1,  14, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    176: outer_step(0, A_REG,  OUTER_R_HINGE2,    B_COEF, OUTER_K_CURVE_S2,  14, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    177: outer_step(0, A_REG,  OUTER_R_HINGE3,    B_COEF, OUTER_K_CURVE_S3,  14, OUTER_R_IQ_HOLD,   0,                OUTER_P_SAG,         OUTER_F_NONE),
    // room above the floor
    178: outer_step(1, A_COEF, OUTER_K_IMAX,      B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    179: outer_step(0, A_COEF, OUTER_K_I_FLOOR,   B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_ROOM,      OUTER_LIM_ROOM,   OUTER_P_ALWAYS,      OUTER_F_NONE),
    // square of the measured |I-|, rooted after the scale
    180: outer_step(1, A_EXT,  OUTER_A_ID_N_FILT, B_IMM,  OUTER_ONE,         16, OUTER_R_I_NEG_D,   0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    181: outer_step(1, A_EXT,  OUTER_A_IQ_N_FILT, B_IMM,  OUTER_ONE,         16, OUTER_R_I_NEG_Q,   0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    185: outer_step(1, A_REG,  OUTER_R_I_NEG_D,   B_EXT,  OUTER_B_D_MINUS,   15, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    186: outer_step(0, A_REG,  OUTER_R_I_NEG_Q,   B_EXT,  OUTER_B_D_PLUS,    15, OUTER_R_RADICAND,  OUTER_LIM_NONNEG, OUTER_P_ALWAYS,      OUTER_F_NONE),
    // recovery ramp
    193: outer_step(1, A_REG,  OUTER_R_IQ_HOLD,   B_EXT,  OUTER_B_HELP_INV,  16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    194: outer_step(0, A_REG,  OUTER_R_IQ_NRM,    B_EXT,  OUTER_B_HELP,      16, OUTER_R_IQ_P_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_SIGN_IQ),
    195: outer_step(1, A_REG,  OUTER_R_I_NEG,     B_EXT,  OUTER_B_HELP_INV,  16, OUTER_R_I_NEG,     0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    196: outer_step(1, A_REG,  OUTER_R_ID_N_REF,  B_EXT,  OUTER_B_HELP_INV,  16, OUTER_R_ID_N_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    197: outer_step(1, A_REG,  OUTER_R_IQ_N_REF,  B_EXT,  OUTER_B_HELP_INV,  16, OUTER_R_IQ_N_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // reactive sum for the limit
    198: outer_step(1, A_REG,  OUTER_R_IQ_P_REF,  B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    199: outer_step(0, A_REG,  OUTER_R_I_NEG,     B_IMM,  OUTER_ONE,         16, OUTER_R_SUM,       0,                OUTER_P_IQ_POS,      OUTER_F_NONE),
    200: outer_step(1, A_REG,  OUTER_R_IQ_P_REF,  B_IMM,  OUTER_MINUS_ONE,   16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    201: outer_step(0, A_REG,  OUTER_R_I_NEG,     B_IMM,  OUTER_ONE,         16, OUTER_R_SUM,       0,                OUTER_P_IQ_NEG,      OUTER_F_NONE),
    // hold the integrator while stopped
    202: outer_step(1, A_ONE,  0,                 B_IMM,  0,                  0, OUTER_R_INT,       0,                OUTER_P_HOLD,        OUTER_F_NONE),
    // scale the reactive parts
    221: outer_step(1, A_REG,  OUTER_R_I_NEG,     B_EXT,  OUTER_B_HELP,      16, OUTER_R_I_NEG,     0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    222: outer_step(1, A_REG,  OUTER_R_IQ_P_REF,  B_EXT,  OUTER_B_HELP,      16, OUTER_R_IQ_P_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    223: outer_step(1, A_REG,  OUTER_R_ID_N_REF,  B_EXT,  OUTER_B_HELP,      16, OUTER_R_ID_N_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    224: outer_step(1, A_REG,  OUTER_R_IQ_N_REF,  B_EXT,  OUTER_B_HELP,      16, OUTER_R_IQ_N_REF,  0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // steps of |I-| and iq+ since the last outer tick
    226: outer_step(1, A_REG,  OUTER_R_I_NEG,     B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    227: outer_step(0, A_REG,  OUTER_R_I_NEG_LAST, B_IMM, OUTER_MINUS_ONE,   16, OUTER_NO_WB,       OUTER_LIM_STEP,   OUTER_P_ALWAYS,      OUTER_F_STEP_I_NEG),
    228: outer_step(1, A_REG,  OUTER_R_IQ_P_REF,  B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    229: outer_step(0, A_EXT,  OUTER_A_IQ_P_CUR,  B_IMM,  OUTER_MINUS_ONE,   16, OUTER_NO_WB,       OUTER_LIM_STEP,   OUTER_P_ALWAYS,      OUTER_F_STEP_IQ),
    // measured |I-| above the reference in SAG and RECOVERY, kept apart from the reference
    248: outer_step(1, A_REG,  OUTER_R_I_NEG,     B_IMM,  OUTER_ONE,         16, OUTER_R_I_NEG_LIM, 0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    250: outer_step(1, A_REG,  OUTER_R_I_NEG,     B_IMM,  OUTER_ONE,         16, OUTER_R_I_NEG_LIM, OUTER_LIM_I_NEG,  OUTER_P_RIDE,        OUTER_F_NONE),
    // available current d
    253: outer_step(1, A_COEF, OUTER_K_IMAX,      B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    254: outer_step(0, A_REG,  OUTER_R_I_NEG_LIM, B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_AVAIL,     0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // signs of the delivered iq and of room - |I-|
    255: outer_step(1, A_REG,  OUTER_R_IQ_P_REF,  B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    256: outer_step(0, A_EXT,  OUTER_A_CUT_Q,     B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_SIGN_DEL),
    257: outer_step(1, A_REG,  OUTER_R_ROOM,      B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    258: outer_step(0, A_REG,  OUTER_R_I_NEG_LIM, B_IMM,  OUTER_MINUS_ONE,   16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_SIGN_SHORT),
    // d minus and plus the delivered iq
    259: outer_step(1, A_REG,  OUTER_R_AVAIL,     B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    260: outer_step(0, A_REG,  OUTER_R_IQ_P_REF,  B_IMM,  OUTER_MINUS_ONE,   16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    261: outer_step(0, A_EXT,  OUTER_A_CUT_Q,     B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_D_MINUS,   0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    262: outer_step(1, A_REG,  OUTER_R_AVAIL,     B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    263: outer_step(0, A_REG,  OUTER_R_IQ_P_REF,  B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    264: outer_step(0, A_EXT,  OUTER_A_CUT_Q,     B_IMM,  OUTER_ONE,         16, OUTER_R_D_PLUS,    0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // floor kept for the active current
    265: outer_step(1, A_COEF, OUTER_K_IMAX,      B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    266: outer_step(0, A_REG,  OUTER_R_ROOM,      B_IMM,  OUTER_MINUS_ONE,   16, OUTER_R_FLOOR,     0,                OUTER_P_FLOOR_FITS,  OUTER_F_NONE),
    267: outer_step(1, A_REG,  OUTER_R_AVAIL,     B_IMM,  OUTER_ONE,         16, OUTER_R_FLOOR,     0,                OUTER_P_FLOOR_SHORT, OUTER_F_NONE),
    // radicand of the available active current as (d - iq)(d + iq)
    // The exact A operand is the smaller factor, so the radicand stays exact
    // where little active current is left.
    268: outer_step(1, A_REG,  OUTER_R_D_PLUS,    B_EXT,  OUTER_B_D_MINUS,   15, OUTER_R_RADICAND,  OUTER_LIM_NONNEG, OUTER_P_DEL_NEG,     OUTER_F_NONE),
    269: outer_step(1, A_REG,  OUTER_R_D_MINUS,   B_EXT,  OUTER_B_D_PLUS,    15, OUTER_R_RADICAND,  OUTER_LIM_NONNEG, OUTER_P_DEL_POS,     OUTER_F_NONE),
    // IMAX kept for the step test of the next outer tick
    275: outer_step(1, A_COEF, OUTER_K_IMAX,      B_IMM,  OUTER_ONE,         16, OUTER_R_IMAX_LAST, 0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    // DC-link PI inside the available current, the integrator unclamped after a step
    298: outer_step(1, A_REG,  OUTER_R_INT,       B_IMM,  OUTER_ONE,         16, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    299: outer_step(0, A_REG,  OUTER_R_LINK_ERR,  B_EXT,  OUTER_B_KI,        20, OUTER_R_INT,       OUTER_LIM_INT,    OUTER_P_RUN,         OUTER_F_NONE),
    300: outer_step(1, A_REG,  OUTER_R_LINK_ERR,  B_COEF, OUTER_K_KP_DC,     14, OUTER_NO_WB,       0,                OUTER_P_ALWAYS,      OUTER_F_NONE),
    302: outer_step(0, A_REG,  OUTER_R_INT,       B_IMM,  OUTER_ONE,         16, OUTER_R_ID_P_REF,  OUTER_LIM_ID,     OUTER_P_ALWAYS,      OUTER_F_NONE),
    default: STEP_NOP
};
// verilog_format: on

localparam logic [OUTER_N_REGS-1:0][31:0] OUTER_REG_RESET = '0;
