// cc schedule

// Engine register file
localparam int unsigned CC_R_NORM_IGA = 0;
localparam int unsigned CC_R_NORM_IGB = 1;
localparam int unsigned CC_R_NORM_IGC = 2;
localparam int unsigned CC_R_NORM_ICA = 3;
localparam int unsigned CC_R_NORM_ICB = 4;
localparam int unsigned CC_R_NORM_ICC = 5;
localparam int unsigned CC_R_IGA = 6;
localparam int unsigned CC_R_IGB = 7;
localparam int unsigned CC_R_IGC = 8;
localparam int unsigned CC_R_ICA = 9;
localparam int unsigned CC_R_ICB = 10;
localparam int unsigned CC_R_ICC = 11;
localparam int unsigned CC_R_IG_ALPHA = 12;
localparam int unsigned CC_R_IG_BETA = 13;
localparam int unsigned CC_R_IC_ALPHA = 14;
localparam int unsigned CC_R_IC_BETA = 15;
localparam int unsigned CC_R_IG_ALPHA_NEG = 16;
localparam int unsigned CC_R_ID_P = 17;
localparam int unsigned CC_R_IQ_P = 18;
localparam int unsigned CC_R_DIFF_ALPHA = 19;
localparam int unsigned CC_R_DIFF_BETA = 20;
localparam int unsigned CC_R_DAMP_ALPHA = 21;
localparam int unsigned CC_R_DAMP_BETA = 22;
localparam int unsigned CC_R_ED_P = 23;
localparam int unsigned CC_R_EQ_P = 24;
localparam int unsigned CC_R_W_ID_P = 25;
localparam int unsigned CC_R_W_IQ_P = 26;
localparam int unsigned CC_R_W_IQ_P_NEG = 27;
localparam int unsigned CC_R_XD_P = 28;
localparam int unsigned CC_R_XQ_P = 29;
localparam int unsigned CC_R_VREF_PD = 30;
localparam int unsigned CC_R_VREF_PQ = 31;
localparam int unsigned CC_R_VREF_ND = 32;
localparam int unsigned CC_R_VREF_NQ = 33;

// Registers 34 to 47 are kept free for the negative-sequence controller
localparam int unsigned CC_R_NSEQ_FIRST = 34;
localparam int unsigned CC_R_NSEQ_LAST = 47;

// A_EXT inputs
localparam int unsigned CC_A_RAW_IGA = 0;
localparam int unsigned CC_A_RAW_IGB = 1;
localparam int unsigned CC_A_RAW_IGC = 2;
localparam int unsigned CC_A_RAW_ICA = 3;
localparam int unsigned CC_A_RAW_ICB = 4;
localparam int unsigned CC_A_RAW_ICC = 5;
localparam int unsigned CC_A_VP_D = 6;
localparam int unsigned CC_A_VP_Q = 7;
localparam int unsigned CC_N_A_EXT = 8;

// B_EXT inputs
localparam int unsigned CC_B_MANT = 0;
localparam int unsigned CC_B_COS = 1;
localparam int unsigned CC_B_SIN = 2;
localparam int unsigned CC_B_OMEGA = 3;
localparam int unsigned CC_N_B_EXT = 4;

// Bank words
localparam int unsigned CC_K_OFS_IGA = 0;
localparam int unsigned CC_K_GAIN_IGA = 1;
localparam int unsigned CC_K_OFS_IGB = 2;
localparam int unsigned CC_K_GAIN_IGB = 3;
localparam int unsigned CC_K_OFS_IGC = 4;
localparam int unsigned CC_K_GAIN_IGC = 5;
localparam int unsigned CC_K_OFS_ICA = 6;
localparam int unsigned CC_K_GAIN_ICA = 7;
localparam int unsigned CC_K_OFS_ICB = 8;
localparam int unsigned CC_K_GAIN_ICB = 9;
localparam int unsigned CC_K_OFS_ICC = 10;
localparam int unsigned CC_K_GAIN_ICC = 11;
localparam int unsigned CC_K_KP = 12;
localparam int unsigned CC_K_KI_TS = 13;
localparam int unsigned CC_K_X_DEC = 14;
localparam int unsigned CC_K_K_FF = 15;
localparam int unsigned CC_K_K_D = 16;
localparam int unsigned CC_K_INT_MAX = 17;
localparam int unsigned CC_K_OUT_MAX = 18;
localparam int unsigned CC_K_ID_REF = 19;
localparam int unsigned CC_K_IQ_REF = 20;
localparam int unsigned CC_N_COEF = 21;

// Limit pairs
localparam int unsigned CC_LIM_INT = 1;
localparam int unsigned CC_LIM_OUT = 2;

// Unit conditions
localparam int unsigned CC_C_RUN = 0;
localparam int unsigned CC_C_INT_D = 1;
localparam int unsigned CC_C_INT_Q = 2;

// Engine flags
localparam int unsigned CC_FL_ED_NEG = 0;
localparam int unsigned CC_FL_EQ_NEG = 1;
localparam int unsigned CC_FL_UD_NEG = 2;
localparam int unsigned CC_FL_UQ_NEG = 3;

// Predicates as {pred_en, pred_pol, pred_idx}
localparam logic [5:0] CC_P_ALWAYS = 6'b00_0000;
localparam logic [5:0] CC_P_RUN_LOW = {2'b10, 4'(N_FLAGS + CC_C_RUN)};
localparam logic [5:0] CC_P_INT_D = {2'b11, 4'(N_FLAGS + CC_C_INT_D)};
localparam logic [5:0] CC_P_INT_Q = {2'b11, 4'(N_FLAGS + CC_C_INT_Q)};

// Flag updates as {flag_mode, flag_idx}
localparam logic [4:0] CC_F_NONE = 5'b0_0000;
localparam logic [4:0] CC_F_SIGN_ED = {FL_SIGN, 3'(CC_FL_ED_NEG)};
localparam logic [4:0] CC_F_SIGN_EQ = {FL_SIGN, 3'(CC_FL_EQ_NEG)};
localparam logic [4:0] CC_F_SIGN_UD = {FL_SIGN, 3'(CC_FL_UD_NEG)};
localparam logic [4:0] CC_F_SIGN_UQ = {FL_SIGN, 3'(CC_FL_UQ_NEG)};

// Immediates at shift 16 (one) and shift 17 (Clarke)
localparam int CC_ONE = 65536;
localparam int CC_MINUS_ONE = -65536;
localparam int CC_TWO_THIRDS = 87381;
localparam int CC_MINUS_THIRD = -43691;
localparam int CC_INV_SQRT3 = 75674;
localparam int CC_MINUS_INV_SQRT3 = -75674;

localparam int CC_SHIFT_FRAME = -1;
localparam int CC_NO_WB = -1;

// Steps that side logic, other units and testbenches key on
localparam int unsigned CC_STEP_PARK_FIRST = 24;
localparam int unsigned CC_STEP_PARK_LAST = 27;
localparam int unsigned CC_STEP_EXPORT_DAMP = 39;
localparam int unsigned CC_STEP_NSEQ_FRONT_FIRST = 40;
localparam int unsigned CC_STEP_NSEQ_FRONT_LAST = 89;
localparam int unsigned CC_STEP_OMEGA_D = 96;
localparam int unsigned CC_STEP_OMEGA_Q = 97;
localparam int unsigned CC_STEP_INT_D = 99;
localparam int unsigned CC_STEP_INT_Q = 101;
localparam int unsigned CC_STEP_FF_D = 105;
localparam int unsigned CC_STEP_FF_Q = 109;
localparam int unsigned CC_STEP_EXPORT_VREF_P = 110;
localparam int unsigned CC_STEP_NSEQ_PI_FIRST = 111;
localparam int unsigned CC_STEP_NSEQ_PI_LAST = 131;
localparam int unsigned CC_STEP_EXPORT_VREF_N = 131;
localparam int unsigned CC_N_STEPS = 132;

// Build one step. A negative shift selects the frame shift, a negative
// destination writes nothing.
// Integer arguments keep the table readable, and only their low bits are used.
/* verilator lint_off UNUSEDSIGNAL */
function automatic step_t cc_step(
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
// destination, clamp pair, predicate, flag. Missing rows are bubbles, and
// steps 40 to 89 and 111 to 130 are reserved for the negative sequence.
// verilog_format: off
localparam step_t CC_TABLE[CC_N_STEPS] = '{
    // normalise and remove offsets
      0: cc_step(1, A_EXT,  CC_A_RAW_IGA,      B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_IGA,     0,          CC_P_ALWAYS,  CC_F_NONE),
      1: cc_step(0, A_COEF, CC_K_OFS_IGA,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_IGA,          0,          CC_P_ALWAYS,  CC_F_NONE),
      2: cc_step(1, A_EXT,  CC_A_RAW_IGB,      B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_IGB,     0,          CC_P_ALWAYS,  CC_F_NONE),
      3: cc_step(0, A_COEF, CC_K_OFS_IGB,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_IGB,          0,          CC_P_ALWAYS,  CC_F_NONE),
      4: cc_step(1, A_EXT,  CC_A_RAW_IGC,      B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_IGC,     0,          CC_P_ALWAYS,  CC_F_NONE),
      5: cc_step(0, A_COEF, CC_K_OFS_IGC,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_IGC,          0,          CC_P_ALWAYS,  CC_F_NONE),
      6: cc_step(1, A_EXT,  CC_A_RAW_ICA,      B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_ICA,     0,          CC_P_ALWAYS,  CC_F_NONE),
      7: cc_step(0, A_COEF, CC_K_OFS_ICA,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_ICA,          0,          CC_P_ALWAYS,  CC_F_NONE),
      8: cc_step(1, A_EXT,  CC_A_RAW_ICB,      B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_ICB,     0,          CC_P_ALWAYS,  CC_F_NONE),
      9: cc_step(0, A_COEF, CC_K_OFS_ICB,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_ICB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     10: cc_step(1, A_EXT,  CC_A_RAW_ICC,      B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_ICC,     0,          CC_P_ALWAYS,  CC_F_NONE),
     11: cc_step(0, A_COEF, CC_K_OFS_ICC,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_ICC,          0,          CC_P_ALWAYS,  CC_F_NONE),
    // apply gains
     12: cc_step(1, A_REG,  CC_R_IGA,          B_COEF, CC_K_GAIN_IGA,      14,             CC_R_IGA,          0,          CC_P_ALWAYS,  CC_F_NONE),
     13: cc_step(1, A_REG,  CC_R_IGB,          B_COEF, CC_K_GAIN_IGB,      14,             CC_R_IGB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     14: cc_step(1, A_REG,  CC_R_IGC,          B_COEF, CC_K_GAIN_IGC,      14,             CC_R_IGC,          0,          CC_P_ALWAYS,  CC_F_NONE),
     15: cc_step(1, A_REG,  CC_R_ICA,          B_COEF, CC_K_GAIN_ICA,      14,             CC_R_ICA,          0,          CC_P_ALWAYS,  CC_F_NONE),
     16: cc_step(1, A_REG,  CC_R_ICB,          B_COEF, CC_K_GAIN_ICB,      14,             CC_R_ICB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     17: cc_step(1, A_REG,  CC_R_ICC,          B_COEF, CC_K_GAIN_ICC,      14,             CC_R_ICC,          0,          CC_P_ALWAYS,  CC_F_NONE),
    // Clarke and Park of the grid current
     18: cc_step(1, A_REG,  CC_R_IGA,          B_IMM,  CC_TWO_THIRDS,      17,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     19: cc_step(0, A_REG,  CC_R_IGB,          B_IMM,  CC_MINUS_THIRD,     17,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     20: cc_step(0, A_REG,  CC_R_IGC,          B_IMM,  CC_MINUS_THIRD,     17,             CC_R_IG_ALPHA,     0,          CC_P_ALWAYS,  CC_F_NONE),
     21: cc_step(1, A_REG,  CC_R_IGB,          B_IMM,  CC_INV_SQRT3,       17,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     22: cc_step(0, A_REG,  CC_R_IGC,          B_IMM,  CC_MINUS_INV_SQRT3, 17,             CC_R_IG_BETA,      0,          CC_P_ALWAYS,  CC_F_NONE),
     23: cc_step(1, A_REG,  CC_R_IG_ALPHA,     B_IMM,  CC_MINUS_ONE,       16,             CC_R_IG_ALPHA_NEG, 0,          CC_P_ALWAYS,  CC_F_NONE),
     24: cc_step(1, A_REG,  CC_R_IG_ALPHA,     B_EXT,  CC_B_COS,           16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     25: cc_step(0, A_REG,  CC_R_IG_BETA,      B_EXT,  CC_B_SIN,           16,             CC_R_ID_P,         0,          CC_P_ALWAYS,  CC_F_NONE),
     26: cc_step(1, A_REG,  CC_R_IG_BETA,      B_EXT,  CC_B_COS,           16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     27: cc_step(0, A_REG,  CC_R_IG_ALPHA_NEG, B_EXT,  CC_B_SIN,           16,             CC_R_IQ_P,         0,          CC_P_ALWAYS,  CC_F_NONE),
    // Clarke of the converter current
     28: cc_step(1, A_REG,  CC_R_ICA,          B_IMM,  CC_TWO_THIRDS,      17,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     29: cc_step(0, A_REG,  CC_R_ICB,          B_IMM,  CC_MINUS_THIRD,     17,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     30: cc_step(0, A_REG,  CC_R_ICC,          B_IMM,  CC_MINUS_THIRD,     17,             CC_R_IC_ALPHA,     0,          CC_P_ALWAYS,  CC_F_NONE),
     31: cc_step(1, A_REG,  CC_R_ICB,          B_IMM,  CC_INV_SQRT3,       17,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     32: cc_step(0, A_REG,  CC_R_ICC,          B_IMM,  CC_MINUS_INV_SQRT3, 17,             CC_R_IC_BETA,      0,          CC_P_ALWAYS,  CC_F_NONE),
    // capacitor-current damping
     33: cc_step(1, A_REG,  CC_R_IG_ALPHA,     B_IMM,  CC_ONE,             16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     34: cc_step(0, A_REG,  CC_R_IC_ALPHA,     B_IMM,  CC_MINUS_ONE,       16,             CC_R_DIFF_ALPHA,   0,          CC_P_ALWAYS,  CC_F_NONE),
     35: cc_step(1, A_REG,  CC_R_IG_BETA,      B_IMM,  CC_ONE,             16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     36: cc_step(0, A_REG,  CC_R_IC_BETA,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_DIFF_BETA,    0,          CC_P_ALWAYS,  CC_F_NONE),
     37: cc_step(1, A_REG,  CC_R_DIFF_ALPHA,   B_COEF, CC_K_K_D,           14,             CC_R_DAMP_ALPHA,   0,          CC_P_ALWAYS,  CC_F_NONE),
     39: cc_step(1, A_REG,  CC_R_DIFF_BETA,    B_COEF, CC_K_K_D,           14,             CC_R_DAMP_BETA,    0,          CC_P_ALWAYS,  CC_F_NONE),
    // hold integrators while stopped
     90: cc_step(1, A_ONE,  0,                 B_IMM,  0,                  0,              CC_R_XD_P,         0,          CC_P_RUN_LOW, CC_F_NONE),
     91: cc_step(1, A_ONE,  0,                 B_IMM,  0,                  0,              CC_R_XQ_P,         0,          CC_P_RUN_LOW, CC_F_NONE),
    // positive-sequence errors
     92: cc_step(1, A_COEF, CC_K_ID_REF,       B_IMM,  CC_ONE,             16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     93: cc_step(0, A_REG,  CC_R_ID_P,         B_IMM,  CC_MINUS_ONE,       16,             CC_R_ED_P,         0,          CC_P_ALWAYS,  CC_F_SIGN_ED),
     94: cc_step(1, A_COEF, CC_K_IQ_REF,       B_IMM,  CC_ONE,             16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     95: cc_step(0, A_REG,  CC_R_IQ_P,         B_IMM,  CC_MINUS_ONE,       16,             CC_R_EQ_P,         0,          CC_P_ALWAYS,  CC_F_SIGN_EQ),
     96: cc_step(1, A_REG,  CC_R_ID_P,         B_EXT,  CC_B_OMEGA,         14,             CC_R_W_ID_P,       0,          CC_P_ALWAYS,  CC_F_NONE),
     97: cc_step(1, A_REG,  CC_R_IQ_P,         B_EXT,  CC_B_OMEGA,         14,             CC_R_W_IQ_P,       0,          CC_P_ALWAYS,  CC_F_NONE),
    // integrate with anti-windup
     98: cc_step(1, A_REG,  CC_R_XD_P,         B_IMM,  CC_ONE,             16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
     99: cc_step(0, A_REG,  CC_R_ED_P,         B_COEF, CC_K_KI_TS,         18,             CC_R_XD_P,         CC_LIM_INT, CC_P_INT_D,   CC_F_NONE),
    100: cc_step(1, A_REG,  CC_R_XQ_P,         B_IMM,  CC_ONE,             16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
    101: cc_step(0, A_REG,  CC_R_EQ_P,         B_COEF, CC_K_KI_TS,         18,             CC_R_XQ_P,         CC_LIM_INT, CC_P_INT_Q,   CC_F_NONE),
    // negate omega iq for the d axis
    102: cc_step(1, A_REG,  CC_R_W_IQ_P,       B_IMM,  CC_MINUS_ONE,       16,             CC_R_W_IQ_P_NEG,   0,          CC_P_ALWAYS,  CC_F_NONE),
    // d output
    103: cc_step(1, A_REG,  CC_R_ED_P,         B_COEF, CC_K_KP,            14,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
    104: cc_step(0, A_REG,  CC_R_XD_P,         B_IMM,  CC_ONE,             16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
    105: cc_step(0, A_EXT,  CC_A_VP_D,         B_COEF, CC_K_K_FF,          14,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
    106: cc_step(0, A_REG,  CC_R_W_IQ_P_NEG,   B_COEF, CC_K_X_DEC,         14,             CC_R_VREF_PD,      CC_LIM_OUT, CC_P_ALWAYS,  CC_F_SIGN_UD),
    // q output
    107: cc_step(1, A_REG,  CC_R_EQ_P,         B_COEF, CC_K_KP,            14,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
    108: cc_step(0, A_REG,  CC_R_XQ_P,         B_IMM,  CC_ONE,             16,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
    109: cc_step(0, A_EXT,  CC_A_VP_Q,         B_COEF, CC_K_K_FF,          14,             CC_NO_WB,          0,          CC_P_ALWAYS,  CC_F_NONE),
    110: cc_step(0, A_REG,  CC_R_W_ID_P,       B_COEF, CC_K_X_DEC,         14,             CC_R_VREF_PQ,      CC_LIM_OUT, CC_P_ALWAYS,  CC_F_SIGN_UQ),
    // negative-sequence outputs held at zero
    127: cc_step(1, A_ONE,  0,                 B_IMM,  0,                  0,              CC_R_VREF_ND,      0,          CC_P_ALWAYS,  CC_F_NONE),
    131: cc_step(1, A_ONE,  0,                 B_IMM,  0,                  0,              CC_R_VREF_NQ,      0,          CC_P_ALWAYS,  CC_F_NONE),
    default: STEP_NOP
};
// verilog_format: on

localparam int unsigned CC_N_REGS = CC_R_NSEQ_LAST + 1;

localparam logic [CC_N_REGS-1:0][31:0] CC_REG_RESET = '0;
