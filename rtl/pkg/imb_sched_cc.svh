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
localparam int unsigned CC_R_CAP_ALPHA = 14;
localparam int unsigned CC_R_CAP_BETA = 15;
localparam int unsigned CC_R_SIN2 = 16;
localparam int unsigned CC_R_ID_P = 17;
localparam int unsigned CC_R_IQ_P = 18;
localparam int unsigned CC_R_DIFF_ALPHA = 19;
localparam int unsigned CC_R_SIN2_NEG = 20;
localparam int unsigned CC_R_DAMP_ALPHA = 21;
localparam int unsigned CC_R_DAMP_BETA = 22;
localparam int unsigned CC_R_ED_P = 23;
localparam int unsigned CC_R_EQ_P = 24;
localparam int unsigned CC_R_W_ID_P = 25;
localparam int unsigned CC_R_W_IQ_P_NEG = 26;
localparam int unsigned CC_R_XQ_N = 27;
localparam int unsigned CC_R_XD_P = 28;
localparam int unsigned CC_R_XQ_P = 29;
localparam int unsigned CC_R_VREF_PD = 30;
localparam int unsigned CC_R_VREF_PQ = 31;
localparam int unsigned CC_R_VREF_ND = 32;
localparam int unsigned CC_R_VREF_NQ = 33;
localparam int unsigned CC_R_COS2_NEG = 34;
localparam int unsigned CC_R_ID_N = 35;
localparam int unsigned CC_R_IQ_N = 36;
localparam int unsigned CC_R_FILT_ID_P = 37;
localparam int unsigned CC_R_FILT_IQ_P = 38;
localparam int unsigned CC_R_FILT_ID_N = 39;
localparam int unsigned CC_R_FILT_IQ_N = 40;
localparam int unsigned CC_R_XD_N = 41;
localparam int unsigned CC_R_ANCHOR_D = 42;
localparam int unsigned CC_R_ANCHOR_Q = 43;
localparam int unsigned CC_R_LINK_HOLD = 44;
localparam int unsigned CC_R_CUT_D = 45;
localparam int unsigned CC_R_CUT_Q = 46;
localparam int unsigned CC_R_USED_D = 47;
localparam int unsigned CC_R_USED_Q = 48;
localparam int unsigned CC_R_DAMP_HOLD = 49;
localparam int unsigned CC_R_VN_FILT = 50;

// Second uses of registers whose first value is no longer read
localparam int unsigned CC_R_DIFF_BETA = CC_R_SIN2_NEG;
localparam int unsigned CC_R_ED_N = CC_R_ICA;
localparam int unsigned CC_R_EQ_N = CC_R_ICB;
localparam int unsigned CC_R_EF_D_N = CC_R_IGA;
localparam int unsigned CC_R_EF_Q_N = CC_R_IGB;
localparam int unsigned CC_R_W_IQ_N = CC_R_ICC;
localparam int unsigned CC_R_W_ID_N_NEG = CC_R_SIN2;
localparam int unsigned CC_R_VBASE_ND = CC_R_IG_ALPHA;
localparam int unsigned CC_R_VBASE_NQ = CC_R_IG_BETA;

// Scratch of the cut, in registers that the controller writes after F
localparam int unsigned CC_R_ZX = CC_R_IGA;
localparam int unsigned CC_R_ZR = CC_R_IGB;
localparam int unsigned CC_R_ZSQ = CC_R_IGC;
localparam int unsigned CC_R_VSTAR_D_NEG = CC_R_ICA;
localparam int unsigned CC_R_VSTAR_Q = CC_R_ICB;
localparam int unsigned CC_R_RAD = CC_R_ICC;
localparam int unsigned CC_R_REF_ND = CC_R_CAP_ALPHA;
localparam int unsigned CC_R_REF_NQ = CC_R_CAP_BETA;
localparam int unsigned CC_R_RAD_NEG = CC_R_SIN2;
localparam int unsigned CC_R_ADM = CC_R_DIFF_ALPHA;
localparam int unsigned CC_R_VS_D_NEG = CC_R_SIN2_NEG;
localparam int unsigned CC_R_VS_Q = CC_R_COS2_NEG;
localparam int unsigned CC_R_DAMP_DIFF = CC_R_IGB;
localparam int unsigned CC_R_VN_DIFF = CC_R_ICA;
localparam int unsigned CC_R_VLIM_CUT = CC_R_ICC;
localparam int unsigned CC_R_W_D = CC_R_IGA;
localparam int unsigned CC_R_W_Q = CC_R_IGB;
localparam int unsigned CC_R_YV_D = CC_R_IGC;
localparam int unsigned CC_R_YV_Q = CC_R_CAP_ALPHA;
localparam int unsigned CC_R_FEAS_D = CC_R_ED_P;
localparam int unsigned CC_R_FEAS_Q = CC_R_EQ_P;
localparam int unsigned CC_R_STEP_D = CC_R_W_ID_P;
localparam int unsigned CC_R_STEP_Q = CC_R_W_IQ_P_NEG;
localparam int unsigned CC_R_LAG_D = CC_R_W_ID_P;
localparam int unsigned CC_R_LAG_Q = CC_R_W_IQ_P_NEG;
localparam int unsigned CC_R_RAD_FEAS = CC_R_ICC;
localparam int unsigned CC_R_ILIM = CC_R_IGA;

localparam int unsigned CC_N_REGS = CC_R_VN_FILT + 1;

// The link hold starts open, so the first tick after reset takes VLIM at once
localparam logic [CC_N_REGS-1:0][31:0] CC_REG_RESET =
    (CC_N_REGS * 32)'(32'h7FFF_FFFF) << (32 * CC_R_LINK_HOLD);

// A_EXT inputs
localparam int unsigned CC_A_RAW_IGA = 0;
localparam int unsigned CC_A_RAW_IGB = 1;
localparam int unsigned CC_A_RAW_IGC = 2;
localparam int unsigned CC_A_RAW_ICA = 3;
localparam int unsigned CC_A_RAW_ICB = 4;
localparam int unsigned CC_A_RAW_ICC = 5;
localparam int unsigned CC_A_VP_D = 6;
localparam int unsigned CC_A_VP_Q = 7;
localparam int unsigned CC_A_VN_D = 8;
localparam int unsigned CC_A_VN_Q = 9;
localparam int unsigned CC_A_SIN = 10;
localparam int unsigned CC_A_REF_PD = 11;
localparam int unsigned CC_A_REF_PQ = 12;
localparam int unsigned CC_A_REF_ND = 13;
localparam int unsigned CC_A_REF_NQ = 14;
localparam int unsigned CC_A_DV_D = 15;
localparam int unsigned CC_A_DV_Q = 16;
localparam int unsigned CC_A_VP_ALPHA = 17;
localparam int unsigned CC_A_VP_BETA = 18;
localparam int unsigned CC_A_VN_ALPHA = 19;
localparam int unsigned CC_A_VN_BETA = 20;
localparam int unsigned CC_A_VLIM = 21;
localparam int unsigned CC_A_IMAX = 22;
localparam int unsigned CC_A_HELP = 23;
localparam int unsigned CC_A_VN_MAG = 24;
localparam int unsigned CC_A_DAMP_SHARE = 25;
localparam int unsigned CC_N_A_EXT = 26;

// B_EXT inputs
localparam int unsigned CC_B_MANT = 0;
localparam int unsigned CC_B_COS = 1;
localparam int unsigned CC_B_SIN = 2;
localparam int unsigned CC_B_OMEGA = 3;
localparam int unsigned CC_B_OMEGA_NEG = 4;
localparam int unsigned CC_B_KEEP = 5;
localparam int unsigned CC_B_MOVE = 6;
localparam int unsigned CC_B_SIN_NEG = 7;
localparam int unsigned CC_B_R_NEG = 8;
localparam int unsigned CC_B_XG_NEG = 9;
localparam int unsigned CC_B_SCALE = 10;
localparam int unsigned CC_B_SCALE_M1 = 11;
localparam int unsigned CC_B_KEEP_LAG = 12;
localparam int unsigned CC_B_RG_NEG = 13;
localparam int unsigned CC_N_B_EXT = 14;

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
localparam int unsigned CC_K_KP_N = 21;
localparam int unsigned CC_K_KI_TS_N = 22;
localparam int unsigned CC_K_ID_N_REF = 23;
localparam int unsigned CC_K_IQ_N_REF = 24;
localparam int unsigned CC_K_LPF = 25;
localparam int unsigned CC_K_LPF_KEEP = 26;
localparam int unsigned CC_K_TRACK = 27;
localparam int unsigned CC_K_C_F = 28;
localparam int unsigned CC_K_R_SS = 29;
localparam int unsigned CC_K_R_G = 30;
localparam int unsigned CC_K_X_G = 31;
localparam int unsigned CC_K_V_MARGIN = 32;
localparam int unsigned CC_K_DAMP_LPF = 33;
localparam int unsigned CC_K_VN_LPF = 34;
localparam int unsigned CC_K_CUT_LAG = 35;
localparam int unsigned CC_N_COEF = 36;

// Limit pairs
localparam int unsigned CC_LIM_INT = 1;
localparam int unsigned CC_LIM_OUT = 2;
localparam int unsigned CC_LIM_POS = 3;
localparam int unsigned CC_LIM_LINK = 4;

// Unit conditions
localparam int unsigned CC_C_RUN = 0;
localparam int unsigned CC_C_INT_DP = 1;
localparam int unsigned CC_C_INT_QP = 2;
localparam int unsigned CC_C_INT_DN = 3;
localparam int unsigned CC_C_INT_QN = 4;
localparam int unsigned CC_C_TICKED = 5;
localparam int unsigned CC_C_STOPPED = 6;
localparam int unsigned CC_C_LAGGING = 7;

// Engine flags
localparam int unsigned CC_FL_ED_P_NEG = 0;
localparam int unsigned CC_FL_EQ_P_NEG = 1;
localparam int unsigned CC_FL_UD_P_NEG = 2;
localparam int unsigned CC_FL_UQ_P_NEG = 3;
localparam int unsigned CC_FL_ED_N_NEG = 4;
localparam int unsigned CC_FL_EQ_N_NEG = 5;
localparam int unsigned CC_FL_UD_N_NEG = 6;
localparam int unsigned CC_FL_UQ_N_NEG = 7;

// Predicates as {pred_en, pred_pol, pred_idx}
localparam logic [5:0] CC_P_ALWAYS = 6'b00_0000;
localparam logic [5:0] CC_P_INT_DP = {2'b11, 4'(N_FLAGS + CC_C_INT_DP)};
localparam logic [5:0] CC_P_INT_QP = {2'b11, 4'(N_FLAGS + CC_C_INT_QP)};
localparam logic [5:0] CC_P_INT_DN = {2'b11, 4'(N_FLAGS + CC_C_INT_DN)};
localparam logic [5:0] CC_P_INT_QN = {2'b11, 4'(N_FLAGS + CC_C_INT_QN)};
localparam logic [5:0] CC_P_TICKED = {2'b11, 4'(N_FLAGS + CC_C_TICKED)};
localparam logic [5:0] CC_P_STOPPED = {2'b11, 4'(N_FLAGS + CC_C_STOPPED)};
localparam logic [5:0] CC_P_LAGGING = {2'b11, 4'(N_FLAGS + CC_C_LAGGING)};

// Flag updates as {flag_mode, flag_idx}
localparam logic [4:0] CC_F_NONE = 5'b0_0000;
localparam logic [4:0] CC_F_SIGN_ED_P = {FL_SIGN, 3'(CC_FL_ED_P_NEG)};
localparam logic [4:0] CC_F_SIGN_EQ_P = {FL_SIGN, 3'(CC_FL_EQ_P_NEG)};
localparam logic [4:0] CC_F_SIGN_UD_P = {FL_SIGN, 3'(CC_FL_UD_P_NEG)};
localparam logic [4:0] CC_F_SIGN_UQ_P = {FL_SIGN, 3'(CC_FL_UQ_P_NEG)};
localparam logic [4:0] CC_F_SIGN_ED_N = {FL_SIGN, 3'(CC_FL_ED_N_NEG)};
localparam logic [4:0] CC_F_SIGN_EQ_N = {FL_SIGN, 3'(CC_FL_EQ_N_NEG)};
localparam logic [4:0] CC_F_SIGN_UD_N = {FL_SIGN, 3'(CC_FL_UD_N_NEG)};
localparam logic [4:0] CC_F_SIGN_UQ_N = {FL_SIGN, 3'(CC_FL_UQ_N_NEG)};

// Immediates at shift 16 (one) and shift 17 (Clarke)
localparam int CC_ONE = 65536;
localparam int CC_MINUS_ONE = -65536;
localparam int CC_ZERO = 0;
localparam int CC_MINUS_SIXTEENTH = -4096;
localparam int CC_TWO_THIRDS = 87381;
localparam int CC_MINUS_THIRD = -43691;
localparam int CC_INV_SQRT3 = 75674;
localparam int CC_MINUS_INV_SQRT3 = -75674;
localparam int CC_MINUS_TWO_THIRDS = -87381;
localparam int CC_THIRD = 43691;

// Gain of the lag as one minus the lag gain, Q1.17
localparam int unsigned CC_LAG_FRAC = 17;

// Rounding allowance of the current limit, 2^-13 pu as one times 128 at shift 20
localparam int CC_ILIM_ALLOW = 128;

// Rise of the link hold, 2^-14 pu per tick as one times 64 at shift 20
localparam int CC_HOLD_RISE = 64;

// Band below VLIM that the link hold closes at once, 2^-5 pu in Q12.20
localparam int unsigned CC_HOLD_BAND = 1 << 15;

localparam int CC_SHIFT_FRAME = -1;
localparam int CC_NO_WB = -1;

// Numerator of the admittance divide, |Z_MIN|^2 = 2^-8 pu^2 in the scale of CC_R_ZSQ
localparam int unsigned CC_ADM_NUM = 1 << 18;

// Steps of the frame schedule that side logic, other units and testbenches key on
localparam int unsigned CC_STEP_TRIG_FIRST = 43;
localparam int unsigned CC_STEP_TRIG_LAST = 54;
localparam int unsigned CC_STEP_CAP_FIRST = 75;
localparam int unsigned CC_STEP_CAP_LAST = 80;
localparam int unsigned CC_STEP_MOVE_DP = 103;
localparam int unsigned CC_STEP_EXPORT_DAMP = 104;
localparam int unsigned CC_STEP_MOVE_QP = 106;
localparam int unsigned CC_STEP_REF_N_FIRST = 107;
localparam int unsigned CC_STEP_REF_N_LAST = 113;
localparam int unsigned CC_STEP_OMEGA_QN = 115;
localparam int unsigned CC_STEP_OMEGA_DN = 116;
localparam int unsigned CC_STEP_MOVE_DN = 118;
localparam int unsigned CC_STEP_MOVE_QN = 120;
localparam int unsigned CC_STEP_INT_DN = 122;
localparam int unsigned CC_STEP_INT_QN = 124;
localparam int unsigned CC_STEP_FF_ND = 126;
localparam int unsigned CC_STEP_VBASE_ND = 127;
localparam int unsigned CC_STEP_FF_NQ = 130;
localparam int unsigned CC_STEP_EXPORT_VBASE_N = 131;
localparam int unsigned CC_STEP_EXPORT_VREF_N = 132;
localparam int unsigned CC_STEP_OMEGA_DP = 141;
localparam int unsigned CC_STEP_OMEGA_QP = 142;
localparam int unsigned CC_STEP_REF_DP = 153;
localparam int unsigned CC_STEP_REF_QP = 155;
localparam int unsigned CC_STEP_INT_DP = 159;
localparam int unsigned CC_STEP_INT_QP = 162;
localparam int unsigned CC_STEP_FF_D = 165;
localparam int unsigned CC_STEP_FF_Q = 169;
localparam int unsigned CC_STEP_EXPORT_VREF_P = 170;
localparam int unsigned CC_N_STEPS = 171;

// Steps of the cut schedule, which runs from the apex
localparam int unsigned CC_CUT_STEP_ZSQ = 6;
localparam int unsigned CC_CUT_STEP_RAD_V = 23;
localparam int unsigned CC_CUT_STEP_ADM = 26;
localparam int unsigned CC_CUT_STEP_RAD_NEG = 28;
localparam int unsigned CC_CUT_STEP_VLIM_CUT = 50;
localparam int unsigned CC_CUT_STEP_SCALE_FIRST = 70;
localparam int unsigned CC_CUT_STEP_VOLT_FLAG = 71;
localparam int unsigned CC_CUT_STEP_SCALE_LAST = 73;
localparam int unsigned CC_CUT_STEP_LAG_FIRST = 78;
localparam int unsigned CC_CUT_STEP_LAG_LAST = 80;
localparam int unsigned CC_CUT_STEP_FEAS_D = 82;
localparam int unsigned CC_CUT_STEP_LAG_FLAG = 84;
localparam int unsigned CC_CUT_STEP_RAD_I = 87;
localparam int unsigned CC_CUT_STEP_ILIM_READ = 100;
localparam int unsigned CC_CUT_STEP_ILIM = 101;
localparam int unsigned CC_CUT_STEP_BOUND_D = 144;
localparam int unsigned CC_CUT_STEP_EXPORT_CUT = 159;
localparam int unsigned CC_CUT_STEP_EXPORT_ANCHOR = 160;
localparam int unsigned CC_CUT_N_STEPS = 161;

// Helper operations start in the read clock of these cut steps
localparam int unsigned CC_CLOCK_DIV_ADM = 9;
localparam int unsigned CC_CLOCK_ROOT_V = 26;
localparam int unsigned CC_CLOCK_DIV_V = 53;
localparam int unsigned CC_CLOCK_ROOT_NEG = 73;
localparam int unsigned CC_CLOCK_ROOT_I = 100;
localparam int unsigned CC_CLOCK_DIV_I = 127;
localparam int unsigned CC_ROOT_CLOCKS = 26;
localparam int unsigned CC_DIV_CLOCKS = 16;

// The engine runs the longer of the two tables from either start
localparam int unsigned CC_ENG_STEPS = (CC_N_STEPS > CC_CUT_N_STEPS) ? CC_N_STEPS : CC_CUT_N_STEPS;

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
// destination, clamp pair, predicate, flag. STEP_NOP rows and rows left out
// are bubbles.
// verilog_format: off
localparam step_t CC_TABLE[CC_N_STEPS] = '{
      0: STEP_NOP,
      1: STEP_NOP,
      2: STEP_NOP,
      3: STEP_NOP,
      4: STEP_NOP,
      5: STEP_NOP,
    // normalise and remove offsets
      6: cc_step(1, A_EXT,  CC_A_RAW_IGA,       B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_IGA,       0,          CC_P_ALWAYS,  CC_F_NONE),
      7: cc_step(0, A_COEF, CC_K_OFS_IGA,       B_IMM,  CC_MINUS_ONE,       16,             CC_R_IGA,            0,          CC_P_ALWAYS,  CC_F_NONE),
      8: STEP_NOP,
      9: STEP_NOP,
     10: STEP_NOP,
     11: STEP_NOP,
    // normalise and remove offsets
     12: cc_step(1, A_EXT,  CC_A_RAW_IGB,       B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_IGB,       0,          CC_P_ALWAYS,  CC_F_NONE),
     13: cc_step(0, A_COEF, CC_K_OFS_IGB,       B_IMM,  CC_MINUS_ONE,       16,             CC_R_IGB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     14: cc_step(1, A_EXT,  CC_A_RAW_IGC,       B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_IGC,       0,          CC_P_ALWAYS,  CC_F_NONE),
     15: cc_step(0, A_COEF, CC_K_OFS_IGC,       B_IMM,  CC_MINUS_ONE,       16,             CC_R_IGC,            0,          CC_P_ALWAYS,  CC_F_NONE),
     16: cc_step(1, A_EXT,  CC_A_RAW_ICA,       B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_ICA,       0,          CC_P_ALWAYS,  CC_F_NONE),
     17: cc_step(0, A_COEF, CC_K_OFS_ICA,       B_IMM,  CC_MINUS_ONE,       16,             CC_R_ICA,            0,          CC_P_ALWAYS,  CC_F_NONE),
     18: cc_step(1, A_EXT,  CC_A_RAW_ICB,       B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_ICB,       0,          CC_P_ALWAYS,  CC_F_NONE),
     19: cc_step(0, A_COEF, CC_K_OFS_ICB,       B_IMM,  CC_MINUS_ONE,       16,             CC_R_ICB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     20: cc_step(1, A_EXT,  CC_A_RAW_ICC,       B_EXT,  CC_B_MANT,          CC_SHIFT_FRAME, CC_R_NORM_ICC,       0,          CC_P_ALWAYS,  CC_F_NONE),
     21: cc_step(0, A_COEF, CC_K_OFS_ICC,       B_IMM,  CC_MINUS_ONE,       16,             CC_R_ICC,            0,          CC_P_ALWAYS,  CC_F_NONE),
     22: STEP_NOP,
     23: STEP_NOP,
     24: STEP_NOP,
     25: STEP_NOP,
     26: STEP_NOP,
     27: STEP_NOP,
    // apply gains
     28: cc_step(1, A_REG,  CC_R_IGA,           B_COEF, CC_K_GAIN_IGA,      14,             CC_R_IGA,            0,          CC_P_ALWAYS,  CC_F_NONE),
     29: cc_step(1, A_REG,  CC_R_IGB,           B_COEF, CC_K_GAIN_IGB,      14,             CC_R_IGB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     30: cc_step(1, A_REG,  CC_R_IGC,           B_COEF, CC_K_GAIN_IGC,      14,             CC_R_IGC,            0,          CC_P_ALWAYS,  CC_F_NONE),
     31: cc_step(1, A_REG,  CC_R_ICA,           B_COEF, CC_K_GAIN_ICA,      14,             CC_R_ICA,            0,          CC_P_ALWAYS,  CC_F_NONE),
     32: cc_step(1, A_REG,  CC_R_ICB,           B_COEF, CC_K_GAIN_ICB,      14,             CC_R_ICB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     33: cc_step(1, A_REG,  CC_R_ICC,           B_COEF, CC_K_GAIN_ICC,      14,             CC_R_ICC,            0,          CC_P_ALWAYS,  CC_F_NONE),
    // Clarke of the grid current
     34: cc_step(1, A_REG,  CC_R_IGA,           B_IMM,  CC_TWO_THIRDS,      17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     35: cc_step(0, A_REG,  CC_R_IGB,           B_IMM,  CC_MINUS_THIRD,     17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     36: cc_step(0, A_REG,  CC_R_IGC,           B_IMM,  CC_MINUS_THIRD,     17,             CC_R_IG_ALPHA,       0,          CC_P_ALWAYS,  CC_F_NONE),
     37: cc_step(1, A_REG,  CC_R_IGB,           B_IMM,  CC_INV_SQRT3,       17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     38: cc_step(0, A_REG,  CC_R_IGC,           B_IMM,  CC_MINUS_INV_SQRT3, 17,             CC_R_IG_BETA,        0,          CC_P_ALWAYS,  CC_F_NONE),
     39: STEP_NOP,
     40: STEP_NOP,
     41: STEP_NOP,
     42: STEP_NOP,
    // double angle and Park into both frames
     43: cc_step(1, A_EXT,  CC_A_SIN,           B_EXT,  CC_B_COS,           5,              CC_R_SIN2,           0,          CC_P_ALWAYS,  CC_F_NONE),
     44: cc_step(1, A_EXT,  CC_A_SIN,           B_EXT,  CC_B_SIN,           5,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     45: cc_step(0, A_ONE,  0,                  B_IMM,  CC_MINUS_ONE,       6,              CC_R_COS2_NEG,       0,          CC_P_ALWAYS,  CC_F_NONE),
     46: cc_step(1, A_REG,  CC_R_IG_ALPHA,      B_EXT,  CC_B_COS,           16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     47: cc_step(0, A_REG,  CC_R_IG_BETA,       B_EXT,  CC_B_SIN,           16,             CC_R_ID_P,           0,          CC_P_ALWAYS,  CC_F_NONE),
     48: cc_step(1, A_REG,  CC_R_SIN2,          B_IMM,  CC_MINUS_ONE,       16,             CC_R_SIN2_NEG,       0,          CC_P_ALWAYS,  CC_F_NONE),
     49: cc_step(1, A_REG,  CC_R_IG_BETA,       B_EXT,  CC_B_COS,           16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     50: cc_step(0, A_REG,  CC_R_IG_ALPHA,      B_EXT,  CC_B_SIN_NEG,       16,             CC_R_IQ_P,           0,          CC_P_ALWAYS,  CC_F_NONE),
     51: cc_step(1, A_REG,  CC_R_IG_ALPHA,      B_EXT,  CC_B_COS,           16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     52: cc_step(0, A_REG,  CC_R_IG_BETA,       B_EXT,  CC_B_SIN_NEG,       16,             CC_R_ID_N,           0,          CC_P_ALWAYS,  CC_F_NONE),
     53: cc_step(1, A_REG,  CC_R_IG_ALPHA,      B_EXT,  CC_B_SIN,           16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     54: cc_step(0, A_REG,  CC_R_IG_BETA,       B_EXT,  CC_B_COS,           16,             CC_R_IQ_N,           0,          CC_P_ALWAYS,  CC_F_NONE),
    // DDSRF decoupling
     55: cc_step(1, A_REG,  CC_R_ID_P,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     56: cc_step(0, A_REG,  CC_R_FILT_ID_N,     B_REG,  CC_R_COS2_NEG,      16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     57: cc_step(0, A_REG,  CC_R_FILT_IQ_N,     B_REG,  CC_R_SIN2_NEG,      16,             CC_R_ID_P,           0,          CC_P_ALWAYS,  CC_F_NONE),
     58: STEP_NOP,
     59: STEP_NOP,
     60: STEP_NOP,
     61: STEP_NOP,
    // DDSRF decoupling
     62: cc_step(1, A_REG,  CC_R_IQ_P,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     63: cc_step(0, A_REG,  CC_R_FILT_ID_N,     B_REG,  CC_R_SIN2,          16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     64: cc_step(0, A_REG,  CC_R_FILT_IQ_N,     B_REG,  CC_R_COS2_NEG,      16,             CC_R_IQ_P,           0,          CC_P_ALWAYS,  CC_F_NONE),
     65: cc_step(1, A_REG,  CC_R_ID_N,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     66: cc_step(0, A_REG,  CC_R_FILT_ID_P,     B_REG,  CC_R_COS2_NEG,      16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     67: cc_step(0, A_REG,  CC_R_FILT_IQ_P,     B_REG,  CC_R_SIN2,          16,             CC_R_ID_N,           0,          CC_P_ALWAYS,  CC_F_NONE),
     68: cc_step(1, A_REG,  CC_R_IQ_N,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     69: cc_step(0, A_REG,  CC_R_FILT_ID_P,     B_REG,  CC_R_SIN2_NEG,      16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     70: cc_step(0, A_REG,  CC_R_FILT_IQ_P,     B_REG,  CC_R_COS2_NEG,      16,             CC_R_IQ_N,           0,          CC_P_ALWAYS,  CC_F_NONE),
     71: STEP_NOP,
     72: STEP_NOP,
     73: STEP_NOP,
     74: STEP_NOP,
    // fundamental capacitor current over C_F
     75: cc_step(1, A_EXT,  CC_A_VP_BETA,       B_EXT,  CC_B_OMEGA_NEG,     14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     76: cc_step(0, A_EXT,  CC_A_VN_BETA,       B_EXT,  CC_B_OMEGA,         14,             CC_R_CAP_ALPHA,      0,          CC_P_ALWAYS,  CC_F_NONE),
     77: STEP_NOP,
     78: STEP_NOP,
    // fundamental capacitor current over C_F
     79: cc_step(1, A_EXT,  CC_A_VP_ALPHA,      B_EXT,  CC_B_OMEGA,         14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     80: cc_step(0, A_EXT,  CC_A_VN_ALPHA,      B_EXT,  CC_B_OMEGA_NEG,     14,             CC_R_CAP_BETA,       0,          CC_P_ALWAYS,  CC_F_NONE),
     81: STEP_NOP,
     82: STEP_NOP,
     83: STEP_NOP,
     84: STEP_NOP,
     85: STEP_NOP,
     86: STEP_NOP,
    // capacitor-current damping
     87: cc_step(1, A_REG,  CC_R_IG_ALPHA,      B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     88: cc_step(0, A_REG,  CC_R_ICA,           B_IMM,  CC_MINUS_TWO_THIRDS, 17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     89: cc_step(0, A_REG,  CC_R_ICB,           B_IMM,  CC_THIRD,           17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     90: cc_step(0, A_REG,  CC_R_ICC,           B_IMM,  CC_THIRD,           17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     91: cc_step(0, A_REG,  CC_R_CAP_ALPHA,     B_COEF, CC_K_C_F,           18,             CC_R_DIFF_ALPHA,     0,          CC_P_ALWAYS,  CC_F_NONE),
     92: STEP_NOP,
     93: STEP_NOP,
     94: STEP_NOP,
     95: STEP_NOP,
     96: STEP_NOP,
    // capacitor-current damping
     97: cc_step(1, A_REG,  CC_R_IG_BETA,       B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     98: cc_step(0, A_REG,  CC_R_ICB,           B_IMM,  CC_MINUS_INV_SQRT3, 17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     99: cc_step(0, A_REG,  CC_R_ICC,           B_IMM,  CC_INV_SQRT3,       17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    100: cc_step(0, A_REG,  CC_R_CAP_BETA,      B_COEF, CC_K_C_F,           18,             CC_R_DIFF_BETA,      0,          CC_P_ALWAYS,  CC_F_NONE),
    101: cc_step(1, A_REG,  CC_R_DIFF_ALPHA,    B_COEF, CC_K_K_D,           14,             CC_R_DAMP_ALPHA,     0,          CC_P_ALWAYS,  CC_F_NONE),
    // preset or move positive-sequence integrators
    102: cc_step(1, A_REG,  CC_R_XD_P,          B_EXT,  CC_B_KEEP,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    103: cc_step(0, A_EXT,  CC_A_VP_D,          B_EXT,  CC_B_MOVE,          14,             CC_R_XD_P,           CC_LIM_INT, CC_P_ALWAYS,  CC_F_NONE),
    // capacitor-current damping
    104: cc_step(1, A_REG,  CC_R_DIFF_BETA,     B_COEF, CC_K_K_D,           14,             CC_R_DAMP_BETA,      0,          CC_P_ALWAYS,  CC_F_NONE),
    // preset or move positive-sequence integrators
    105: cc_step(1, A_REG,  CC_R_XQ_P,          B_EXT,  CC_B_KEEP,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    106: cc_step(0, A_EXT,  CC_A_VP_Q,          B_EXT,  CC_B_MOVE,          14,             CC_R_XQ_P,           CC_LIM_INT, CC_P_ALWAYS,  CC_F_NONE),
    // negative-sequence errors
    107: cc_step(1, A_EXT,  CC_A_REF_ND,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    108: cc_step(0, A_REG,  CC_R_ID_N,          B_IMM,  CC_MINUS_ONE,       16,             CC_R_ED_N,           0,          CC_P_ALWAYS,  CC_F_SIGN_ED_N),
    109: cc_step(1, A_EXT,  CC_A_REF_NQ,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    110: cc_step(0, A_REG,  CC_R_IQ_N,          B_IMM,  CC_MINUS_ONE,       16,             CC_R_EQ_N,           0,          CC_P_ALWAYS,  CC_F_SIGN_EQ_N),
    111: cc_step(1, A_EXT,  CC_A_REF_ND,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    112: cc_step(0, A_REG,  CC_R_FILT_ID_N,     B_IMM,  CC_MINUS_ONE,       16,             CC_R_EF_D_N,         0,          CC_P_ALWAYS,  CC_F_NONE),
    113: cc_step(1, A_EXT,  CC_A_REF_NQ,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    114: cc_step(0, A_REG,  CC_R_FILT_IQ_N,     B_IMM,  CC_MINUS_ONE,       16,             CC_R_EF_Q_N,         0,          CC_P_ALWAYS,  CC_F_NONE),
    115: cc_step(1, A_REG,  CC_R_FILT_IQ_N,     B_EXT,  CC_B_OMEGA,         14,             CC_R_W_IQ_N,         0,          CC_P_ALWAYS,  CC_F_NONE),
    116: cc_step(1, A_REG,  CC_R_FILT_ID_N,     B_EXT,  CC_B_OMEGA_NEG,     14,             CC_R_W_ID_N_NEG,     0,          CC_P_ALWAYS,  CC_F_NONE),
    // preset or move negative-sequence integrators
    117: cc_step(1, A_REG,  CC_R_XD_N,          B_EXT,  CC_B_KEEP,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    118: cc_step(0, A_EXT,  CC_A_VN_D,          B_EXT,  CC_B_MOVE,          14,             CC_R_XD_N,           CC_LIM_INT, CC_P_ALWAYS,  CC_F_NONE),
    119: cc_step(1, A_REG,  CC_R_XQ_N,          B_EXT,  CC_B_KEEP,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    120: cc_step(0, A_EXT,  CC_A_VN_Q,          B_EXT,  CC_B_MOVE,          14,             CC_R_XQ_N,           CC_LIM_INT, CC_P_ALWAYS,  CC_F_NONE),
    // negative-sequence integrators
    121: cc_step(1, A_REG,  CC_R_XD_N,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    122: cc_step(0, A_REG,  CC_R_ED_N,          B_COEF, CC_K_KI_TS_N,       18,             CC_R_XD_N,           CC_LIM_INT, CC_P_INT_DN,  CC_F_NONE),
    123: cc_step(1, A_REG,  CC_R_XQ_N,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    124: cc_step(0, A_REG,  CC_R_EQ_N,          B_COEF, CC_K_KI_TS_N,       18,             CC_R_XQ_N,           CC_LIM_INT, CC_P_INT_QN,  CC_F_NONE),
    // negative-sequence bases and outputs
    125: cc_step(1, A_REG,  CC_R_XD_N,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    126: cc_step(0, A_EXT,  CC_A_VN_D,          B_COEF, CC_K_K_FF,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    127: cc_step(0, A_REG,  CC_R_W_IQ_N,        B_COEF, CC_K_X_DEC,         14,             CC_R_VBASE_ND,       CC_LIM_OUT, CC_P_ALWAYS,  CC_F_NONE),
    128: cc_step(0, A_REG,  CC_R_EF_D_N,        B_COEF, CC_K_KP_N,          14,             CC_R_VREF_ND,        CC_LIM_OUT, CC_P_ALWAYS,  CC_F_SIGN_UD_N),
    129: cc_step(1, A_REG,  CC_R_XQ_N,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    130: cc_step(0, A_EXT,  CC_A_VN_Q,          B_COEF, CC_K_K_FF,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    131: cc_step(0, A_REG,  CC_R_W_ID_N_NEG,    B_COEF, CC_K_X_DEC,         14,             CC_R_VBASE_NQ,       CC_LIM_OUT, CC_P_ALWAYS,  CC_F_NONE),
    132: cc_step(0, A_REG,  CC_R_EF_Q_N,        B_COEF, CC_K_KP_N,          14,             CC_R_VREF_NQ,        CC_LIM_OUT, CC_P_ALWAYS,  CC_F_SIGN_UQ_N),
    // DDSRF filters
    133: cc_step(1, A_REG,  CC_R_FILT_ID_P,     B_COEF, CC_K_LPF_KEEP,      17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    134: cc_step(0, A_REG,  CC_R_ID_P,          B_COEF, CC_K_LPF,           17,             CC_R_FILT_ID_P,      0,          CC_P_ALWAYS,  CC_F_NONE),
    135: cc_step(1, A_REG,  CC_R_FILT_IQ_P,     B_COEF, CC_K_LPF_KEEP,      17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    136: cc_step(0, A_REG,  CC_R_IQ_P,          B_COEF, CC_K_LPF,           17,             CC_R_FILT_IQ_P,      0,          CC_P_ALWAYS,  CC_F_NONE),
    137: cc_step(1, A_REG,  CC_R_FILT_ID_N,     B_COEF, CC_K_LPF_KEEP,      17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    138: cc_step(0, A_REG,  CC_R_ID_N,          B_COEF, CC_K_LPF,           17,             CC_R_FILT_ID_N,      0,          CC_P_ALWAYS,  CC_F_NONE),
    139: cc_step(1, A_REG,  CC_R_FILT_IQ_N,     B_COEF, CC_K_LPF_KEEP,      17,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    140: cc_step(0, A_REG,  CC_R_IQ_N,          B_COEF, CC_K_LPF,           17,             CC_R_FILT_IQ_N,      0,          CC_P_ALWAYS,  CC_F_NONE),
    // decoupling products of the positive sequence
    141: cc_step(1, A_REG,  CC_R_ID_P,          B_EXT,  CC_B_OMEGA,         14,             CC_R_W_ID_P,         0,          CC_P_ALWAYS,  CC_F_NONE),
    142: cc_step(1, A_REG,  CC_R_IQ_P,          B_EXT,  CC_B_OMEGA_NEG,     14,             CC_R_W_IQ_P_NEG,     0,          CC_P_ALWAYS,  CC_F_NONE),
    143: STEP_NOP,
    144: STEP_NOP,
    145: STEP_NOP,
    146: STEP_NOP,
    147: STEP_NOP,
    148: STEP_NOP,
    149: STEP_NOP,
    150: STEP_NOP,
    151: STEP_NOP,
    152: STEP_NOP,
    // positive-sequence errors
    153: cc_step(1, A_REG,  CC_R_USED_D,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    154: cc_step(0, A_REG,  CC_R_ID_P,          B_IMM,  CC_MINUS_ONE,       16,             CC_R_ED_P,           0,          CC_P_ALWAYS,  CC_F_SIGN_ED_P),
    155: cc_step(1, A_REG,  CC_R_USED_Q,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    156: cc_step(0, A_REG,  CC_R_IQ_P,          B_IMM,  CC_MINUS_ONE,       16,             CC_R_EQ_P,           0,          CC_P_ALWAYS,  CC_F_SIGN_EQ_P),
    // positive-sequence integrators
    157: cc_step(1, A_REG,  CC_R_XD_P,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    158: cc_step(0, A_REG,  CC_R_ED_P,          B_COEF, CC_K_KI_TS,         18,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    159: cc_step(0, A_EXT,  CC_A_DV_D,          B_COEF, CC_K_TRACK,         14,             CC_R_XD_P,           CC_LIM_INT, CC_P_INT_DP,  CC_F_NONE),
    160: cc_step(1, A_REG,  CC_R_XQ_P,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    161: cc_step(0, A_REG,  CC_R_EQ_P,          B_COEF, CC_K_KI_TS,         18,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    162: cc_step(0, A_EXT,  CC_A_DV_Q,          B_COEF, CC_K_TRACK,         14,             CC_R_XQ_P,           CC_LIM_INT, CC_P_INT_QP,  CC_F_NONE),
    // positive-sequence outputs
    163: cc_step(1, A_REG,  CC_R_ED_P,          B_COEF, CC_K_KP,            14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    164: cc_step(0, A_REG,  CC_R_XD_P,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    165: cc_step(0, A_EXT,  CC_A_VP_D,          B_COEF, CC_K_K_FF,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    166: cc_step(0, A_REG,  CC_R_W_IQ_P_NEG,    B_COEF, CC_K_X_DEC,         14,             CC_R_VREF_PD,        CC_LIM_OUT, CC_P_ALWAYS,  CC_F_SIGN_UD_P),
    167: cc_step(1, A_REG,  CC_R_EQ_P,          B_COEF, CC_K_KP,            14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    168: cc_step(0, A_REG,  CC_R_XQ_P,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    169: cc_step(0, A_EXT,  CC_A_VP_Q,          B_COEF, CC_K_K_FF,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    170: cc_step(0, A_REG,  CC_R_W_ID_P,        B_COEF, CC_K_X_DEC,         14,             CC_R_VREF_PQ,        CC_LIM_OUT, CC_P_ALWAYS,  CC_F_SIGN_UQ_P),
    default: STEP_NOP
};

// Cut schedule, started at the apex
localparam step_t CC_CUT_TABLE[CC_CUT_N_STEPS] = '{
    // impedance Z_f + Z_g, scaled so that B_REG reads the Q3.14 sum
      0: cc_step(1, A_ONE,  0,                  B_COEF, CC_K_X_G,           6,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
      1: cc_step(0, A_ONE,  0,                  B_COEF, CC_K_X_DEC,         6,              CC_R_ZX,             0,          CC_P_ALWAYS,  CC_F_NONE),
      2: cc_step(1, A_ONE,  0,                  B_COEF, CC_K_R_SS,          6,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
      3: cc_step(0, A_ONE,  0,                  B_COEF, CC_K_R_G,           6,              CC_R_ZR,             0,          CC_P_ALWAYS,  CC_F_NONE),
    // square of the impedance
      4: cc_step(1, A_REG,  CC_R_ZX,            B_REG,  CC_R_ZX,            16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
      6: cc_step(0, A_REG,  CC_R_ZR,            B_REG,  CC_R_ZR,            16,             CC_R_ZSQ,            0,          CC_P_ALWAYS,  CC_F_NONE),
    // steady-state voltage of the references, minus d and q, times 2^7
      7: cc_step(1, A_EXT,  CC_A_VP_D,          B_IMM,  CC_MINUS_ONE,       9,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
      8: cc_step(0, A_REG,  CC_R_FILT_ID_P,     B_COEF, CC_K_R_G,           7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
      9: cc_step(0, A_REG,  CC_R_FILT_IQ_P,     B_EXT,  CC_B_XG_NEG,        7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     10: cc_step(0, A_EXT,  CC_A_REF_PD,        B_EXT,  CC_B_R_NEG,         7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     11: cc_step(0, A_EXT,  CC_A_REF_PD,        B_EXT,  CC_B_RG_NEG,        7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     12: cc_step(0, A_EXT,  CC_A_REF_PQ,        B_COEF, CC_K_X_DEC,         7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     13: cc_step(0, A_EXT,  CC_A_REF_PQ,        B_COEF, CC_K_X_G,           7,              CC_R_VSTAR_D_NEG,    0,          CC_P_ALWAYS,  CC_F_NONE),
     14: cc_step(1, A_EXT,  CC_A_VP_Q,          B_IMM,  CC_ONE,             9,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     15: cc_step(0, A_REG,  CC_R_FILT_IQ_P,     B_EXT,  CC_B_RG_NEG,        7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     16: cc_step(0, A_REG,  CC_R_FILT_ID_P,     B_EXT,  CC_B_XG_NEG,        7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     17: cc_step(0, A_EXT,  CC_A_REF_PQ,        B_COEF, CC_K_R_SS,          7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     18: cc_step(0, A_EXT,  CC_A_REF_PQ,        B_COEF, CC_K_R_G,           7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     19: cc_step(0, A_EXT,  CC_A_REF_PD,        B_COEF, CC_K_X_DEC,         7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     20: cc_step(0, A_EXT,  CC_A_REF_PD,        B_COEF, CC_K_X_G,           7,              CC_R_VSTAR_Q,        0,          CC_P_ALWAYS,  CC_F_NONE),
    // square of v*
     21: cc_step(1, A_REG,  CC_R_VSTAR_D_NEG,   B_REG,  CC_R_VSTAR_D_NEG,   20,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     23: cc_step(0, A_REG,  CC_R_VSTAR_Q,       B_REG,  CC_R_VSTAR_Q,       20,             CC_R_RAD,            0,          CC_P_ALWAYS,  CC_F_NONE),
    // copy the negative-sequence references, times 2^7
     24: cc_step(1, A_EXT,  CC_A_REF_ND,        B_IMM,  CC_ONE,             9,              CC_R_REF_ND,         0,          CC_P_ALWAYS,  CC_F_NONE),
     25: cc_step(1, A_EXT,  CC_A_REF_NQ,        B_IMM,  CC_ONE,             9,              CC_R_REF_NQ,         0,          CC_P_ALWAYS,  CC_F_NONE),
    // keep the reciprocal of |Z|^2
     26: cc_step(1, A_ONE,  0,                  B_EXT,  CC_B_SCALE,         6,              CC_R_ADM,            0,          CC_P_ALWAYS,  CC_F_NONE),
    // square of the negative-sequence reference, times 2^8
     27: cc_step(1, A_REG,  CC_R_REF_ND,        B_REG,  CC_R_REF_ND,        12,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     28: cc_step(0, A_REG,  CC_R_REF_NQ,        B_REG,  CC_R_REF_NQ,        12,             CC_R_RAD_NEG,        0,          CC_P_ALWAYS,  CC_F_NONE),
    // source voltage, minus d and q
     29: cc_step(1, A_EXT,  CC_A_VP_D,          B_IMM,  CC_MINUS_ONE,       16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     30: cc_step(0, A_REG,  CC_R_FILT_ID_P,     B_COEF, CC_K_R_G,           14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     31: cc_step(0, A_REG,  CC_R_FILT_IQ_P,     B_EXT,  CC_B_XG_NEG,        14,             CC_R_VS_D_NEG,       0,          CC_P_ALWAYS,  CC_F_NONE),
     32: cc_step(1, A_EXT,  CC_A_VP_Q,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     33: cc_step(0, A_REG,  CC_R_FILT_IQ_P,     B_EXT,  CC_B_RG_NEG,        14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     34: cc_step(0, A_REG,  CC_R_FILT_ID_P,     B_EXT,  CC_B_XG_NEG,        14,             CC_R_VS_Q,           0,          CC_P_ALWAYS,  CC_F_NONE),
    // filter of |v-dq|
     35: cc_step(1, A_EXT,  CC_A_VN_MAG,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     36: cc_step(0, A_REG,  CC_R_VN_FILT,       B_IMM,  CC_MINUS_ONE,       16,             CC_R_VN_DIFF,        0,          CC_P_ALWAYS,  CC_F_NONE),
    // hold of the link, open while the gates are off
     37: cc_step(1, A_REG,  CC_R_LINK_HOLD,     B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     38: cc_step(0, A_ONE,  0,                  B_IMM,  CC_HOLD_RISE,       20,             CC_R_LINK_HOLD,      CC_LIM_LINK,CC_P_TICKED,  CC_F_NONE),
    // filter of the damping share, cleared while the gates are off
     39: cc_step(1, A_EXT,  CC_A_DAMP_SHARE,    B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     40: cc_step(0, A_REG,  CC_R_DAMP_HOLD,     B_IMM,  CC_MINUS_ONE,       16,             CC_R_DAMP_DIFF,      0,          CC_P_ALWAYS,  CC_F_NONE),
     41: cc_step(1, A_REG,  CC_R_VN_FILT,       B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     42: cc_step(0, A_REG,  CC_R_VN_DIFF,       B_COEF, CC_K_VN_LPF,        17,             CC_R_VN_FILT,        0,          CC_P_ALWAYS,  CC_F_NONE),
     43: cc_step(1, A_EXT,  CC_A_VLIM,          B_IMM,  CC_ONE,             16,             CC_R_LINK_HOLD,      0,          CC_P_STOPPED, CC_F_NONE),
     44: cc_step(1, A_REG,  CC_R_DAMP_HOLD,     B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     45: cc_step(0, A_REG,  CC_R_DAMP_DIFF,     B_COEF, CC_K_DAMP_LPF,      17,             CC_R_DAMP_HOLD,      0,          CC_P_ALWAYS,  CC_F_NONE),
     46: cc_step(1, A_ONE,  0,                  B_IMM,  CC_ZERO,            16,             CC_R_DAMP_HOLD,      0,          CC_P_STOPPED, CC_F_NONE),
    // feasible voltage limit
     47: cc_step(1, A_REG,  CC_R_LINK_HOLD,     B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     48: cc_step(0, A_REG,  CC_R_VN_FILT,       B_IMM,  CC_MINUS_ONE,       16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     49: cc_step(0, A_REG,  CC_R_DAMP_HOLD,     B_IMM,  CC_MINUS_ONE,       16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     50: cc_step(0, A_COEF, CC_K_V_MARGIN,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_VLIM_CUT,       CC_LIM_POS, CC_P_ALWAYS,  CC_F_NONE),
    // conj(Z) times the source voltage, times 2^7
     51: cc_step(1, A_REG,  CC_R_VS_D_NEG,      B_EXT,  CC_B_R_NEG,         7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     52: cc_step(0, A_REG,  CC_R_VS_D_NEG,      B_EXT,  CC_B_RG_NEG,        7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     53: cc_step(0, A_REG,  CC_R_VS_Q,          B_COEF, CC_K_X_DEC,         7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     54: cc_step(0, A_REG,  CC_R_VS_Q,          B_COEF, CC_K_X_G,           7,              CC_R_W_D,            0,          CC_P_ALWAYS,  CC_F_NONE),
     55: cc_step(1, A_REG,  CC_R_VS_Q,          B_COEF, CC_K_R_SS,          7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     56: cc_step(0, A_REG,  CC_R_VS_Q,          B_COEF, CC_K_R_G,           7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     57: cc_step(0, A_REG,  CC_R_VS_D_NEG,      B_COEF, CC_K_X_DEC,         7,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     58: cc_step(0, A_REG,  CC_R_VS_D_NEG,      B_COEF, CC_K_X_G,           7,              CC_R_W_Q,            0,          CC_P_ALWAYS,  CC_F_NONE),
    // admittance times the source voltage
     59: cc_step(1, A_REG,  CC_R_W_D,           B_REG,  CC_R_ADM,           15,             CC_R_YV_D,           0,          CC_P_ALWAYS,  CC_F_NONE),
     61: cc_step(1, A_REG,  CC_R_W_Q,           B_REG,  CC_R_ADM,           15,             CC_R_YV_Q,           0,          CC_P_ALWAYS,  CC_F_NONE),
    // filter of |v-dq| follows it while the gates are off
     62: cc_step(1, A_EXT,  CC_A_VN_MAG,        B_IMM,  CC_ONE,             16,             CC_R_VN_FILT,        0,          CC_P_STOPPED, CC_F_NONE),
    // references scaled onto the voltage limit, times 2^7
     70: cc_step(1, A_EXT,  CC_A_REF_PD,        B_EXT,  CC_B_SCALE,         9,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     71: cc_step(0, A_REG,  CC_R_YV_D,          B_EXT,  CC_B_SCALE_M1,      9,              CC_R_FEAS_D,         0,          CC_P_ALWAYS,  CC_F_NONE),
     72: cc_step(1, A_EXT,  CC_A_REF_PQ,        B_EXT,  CC_B_SCALE,         9,              CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     73: cc_step(0, A_REG,  CC_R_YV_Q,          B_EXT,  CC_B_SCALE_M1,      9,              CC_R_FEAS_Q,         0,          CC_P_ALWAYS,  CC_F_NONE),
    // step of the target from the reference in use
     74: cc_step(1, A_REG,  CC_R_FEAS_D,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     75: cc_step(0, A_REG,  CC_R_USED_D,        B_IMM,  CC_MINUS_ONE,       9,              CC_R_STEP_D,         0,          CC_P_ALWAYS,  CC_F_NONE),
     76: cc_step(1, A_REG,  CC_R_FEAS_Q,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     77: cc_step(0, A_REG,  CC_R_USED_Q,        B_IMM,  CC_MINUS_ONE,       9,              CC_R_STEP_Q,         0,          CC_P_ALWAYS,  CC_F_NONE),
    // lag of the reference
     78: cc_step(1, A_REG,  CC_R_STEP_D,        B_EXT,  CC_B_KEEP_LAG,      17,             CC_R_LAG_D,          0,          CC_P_ALWAYS,  CC_F_NONE),
     80: cc_step(1, A_REG,  CC_R_STEP_Q,        B_EXT,  CC_B_KEEP_LAG,      17,             CC_R_LAG_Q,          0,          CC_P_ALWAYS,  CC_F_NONE),
     81: cc_step(1, A_REG,  CC_R_FEAS_D,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     82: cc_step(0, A_REG,  CC_R_LAG_D,         B_IMM,  CC_MINUS_ONE,       16,             CC_R_FEAS_D,         0,          CC_P_LAGGING, CC_F_NONE),
     83: cc_step(1, A_REG,  CC_R_FEAS_Q,        B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     84: cc_step(0, A_REG,  CC_R_LAG_Q,         B_IMM,  CC_MINUS_ONE,       16,             CC_R_FEAS_Q,         0,          CC_P_LAGGING, CC_F_NONE),
    // square of the feasible current
     85: cc_step(1, A_REG,  CC_R_FEAS_D,        B_REG,  CC_R_FEAS_D,        20,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
     87: cc_step(0, A_REG,  CC_R_FEAS_Q,        B_REG,  CC_R_FEAS_Q,        20,             CC_R_RAD_FEAS,       0,          CC_P_ALWAYS,  CC_F_NONE),
    // current limit less the negative-sequence reference
     99: cc_step(1, A_EXT,  CC_A_IMAX,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    100: cc_step(0, A_EXT,  CC_A_HELP,          B_IMM,  CC_MINUS_SIXTEENTH, 16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    101: cc_step(0, A_ONE,  0,                  B_IMM,  CC_ILIM_ALLOW,      20,             CC_R_ILIM,           CC_LIM_POS, CC_P_ALWAYS,  CC_F_NONE),
    // references bounded by the current limit
    144: cc_step(1, A_REG,  CC_R_FEAS_D,        B_EXT,  CC_B_SCALE,         23,             CC_R_USED_D,         0,          CC_P_ALWAYS,  CC_F_NONE),
    145: cc_step(1, A_REG,  CC_R_FEAS_Q,        B_EXT,  CC_B_SCALE,         23,             CC_R_USED_Q,         0,          CC_P_ALWAYS,  CC_F_NONE),
    // anchor, minus d first
    146: cc_step(1, A_REG,  CC_R_VS_D_NEG,      B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    147: cc_step(0, A_REG,  CC_R_USED_D,        B_EXT,  CC_B_R_NEG,         14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    148: cc_step(0, A_REG,  CC_R_USED_D,        B_EXT,  CC_B_RG_NEG,        14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    149: cc_step(0, A_REG,  CC_R_USED_Q,        B_COEF, CC_K_X_DEC,         14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    150: cc_step(0, A_REG,  CC_R_USED_Q,        B_COEF, CC_K_X_G,           14,             CC_R_ANCHOR_D,       0,          CC_P_ALWAYS,  CC_F_NONE),
    151: cc_step(1, A_REG,  CC_R_VS_Q,          B_IMM,  CC_ONE,             16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    152: cc_step(0, A_REG,  CC_R_USED_Q,        B_COEF, CC_K_R_SS,          14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    153: cc_step(0, A_REG,  CC_R_USED_Q,        B_COEF, CC_K_R_G,           14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    154: cc_step(0, A_REG,  CC_R_USED_D,        B_COEF, CC_K_X_DEC,         14,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    155: cc_step(0, A_REG,  CC_R_USED_D,        B_COEF, CC_K_X_G,           14,             CC_R_ANCHOR_Q,       0,          CC_P_ALWAYS,  CC_F_NONE),
    // cut of each axis
    156: cc_step(1, A_EXT,  CC_A_REF_PD,        B_IMM,  CC_MINUS_ONE,       16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    157: cc_step(0, A_REG,  CC_R_USED_D,        B_IMM,  CC_ONE,             16,             CC_R_CUT_D,          0,          CC_P_ALWAYS,  CC_F_NONE),
    158: cc_step(1, A_EXT,  CC_A_REF_PQ,        B_IMM,  CC_MINUS_ONE,       16,             CC_NO_WB,            0,          CC_P_ALWAYS,  CC_F_NONE),
    159: cc_step(0, A_REG,  CC_R_USED_Q,        B_IMM,  CC_ONE,             16,             CC_R_CUT_Q,          0,          CC_P_ALWAYS,  CC_F_NONE),
    // turn the d anchor to its sign
    160: cc_step(1, A_REG,  CC_R_ANCHOR_D,      B_IMM,  CC_MINUS_ONE,       16,             CC_R_ANCHOR_D,       0,          CC_P_ALWAYS,  CC_F_NONE),
    default: STEP_NOP
};
// verilog_format: on
