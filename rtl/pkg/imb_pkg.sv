// Imabari-PCS common types
package imb_pkg;

  // Q12.20 state and 18-bit coefficient formats
  localparam int unsigned Q_W = 32;
  localparam int unsigned Q_FRAC = 20;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned TRIG_FRAC = 16;

  typedef logic signed [Q_W-1:0] q_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  localparam q_t Q_ONE = 32'sh0010_0000;
  localparam coef_t TRIG_ONE = 18'sh1_0000;

  // measurement channels
  localparam int unsigned N_CH = 12;
  localparam int unsigned RAW_W = 26;
  localparam int unsigned OSR_W = 9;
  localparam int unsigned NORM_MANT_W = 18;
  localparam int unsigned NORM_SHIFT_W = 5;

  localparam int unsigned CH_VA = 0;
  localparam int unsigned CH_VB = 1;
  localparam int unsigned CH_VC = 2;
  localparam int unsigned CH_IGA = 3;
  localparam int unsigned CH_IGB = 4;
  localparam int unsigned CH_IGC = 5;
  localparam int unsigned CH_ICA = 6;
  localparam int unsigned CH_ICB = 7;
  localparam int unsigned CH_ICC = 8;
  localparam int unsigned CH_VP = 9;
  localparam int unsigned CH_VN = 10;
  localparam int unsigned CH_SPARE = 11;

  typedef logic signed [RAW_W-1:0] raw_t;

  // OSR and its 1/R^3 normalisation travel as one word
  typedef struct packed {
    logic [NORM_SHIFT_W-1:0] shift;
    logic [NORM_MANT_W-1:0] mant;
    logic [OSR_W-1:0] osr;
  } norm_t;

  typedef struct packed {
    raw_t [N_CH-1:0] raw;
    norm_t norm;
  } frame_t;

  // gates: nibble p of o_gate is {S1, S2, S3, S4} of phase p
  localparam int unsigned N_PH = 3;
  localparam int unsigned N_GATE = 12;

  typedef enum logic [3:0] {
    LEG_OFF = 4'b0000,
    LEG_S2 = 4'b0100,
    LEG_S3 = 4'b0010,
    LEG_O = 4'b0110,
    LEG_P = 4'b1100,
    LEG_N = 4'b0011
  } leg_state_e;

  // carrier and shadow compare set
  localparam int unsigned CNT_W = 16;
  localparam int unsigned DT_W = 8;
  localparam int unsigned DT_MAX = 255;

  typedef logic [CNT_W-1:0] cnt_t;

  typedef struct packed {
    cnt_t [N_PH-1:0] cmp;
    logic [N_PH-1:0] upper;
  } shadow_t;

  // fault sources, listed from highest to lowest priority
  typedef enum logic [4:0] {
    FLT_NONE = 5'd0,
    FLT_INTERLOCK = 5'd1,
    FLT_DESAT = 5'd2,
    FLT_OC = 5'd3,
    FLT_DC_OV = 5'd4,
    FLT_TRIP_IN = 5'd5,
    FLT_SD_CLK = 5'd6,
    FLT_STUCK = 5'd7,
    FLT_SAT = 5'd8,
    FLT_DC_UV = 5'd9,
    FLT_OVERRUN = 5'd10,
    FLT_WATCHDOG = 5'd11,
    FLT_LOS = 5'd12,
    FLT_SUPERVISOR = 5'd13,
    FLT_HOST = 5'd14
  } fault_e;

  // one bit per fault source, bit n is the source with code n
  localparam int unsigned N_FLT = 15;

  typedef logic [N_FLT-1:0] flt_vec_t;

  // ride-through supervisor
  typedef enum logic [1:0] {
    SUP_NORMAL = 2'd0,
    SUP_SAG = 2'd1,
    SUP_RECOVERY = 2'd2,
    SUP_TRIP = 2'd3
  } sup_state_e;

  // tick-crossing and same-tick results exported by imb_sync
  typedef struct packed {
    q_t vp_d;
    q_t vp_q;
    q_t vn_d;
    q_t vn_q;
    q_t vp_alpha;
    q_t vp_beta;
    q_t vn_alpha;
    q_t vn_beta;
    q_t vp_mag;
    q_t vn_mag;
    q_t omega_cur;
    coef_t sin_cur;
    coef_t cos_cur;
    coef_t sin_mod_cur;
    coef_t cos_mod_cur;
    logic vp_dq_valid;
    logic vn_dq_valid;
    logic v_ab_valid;
    logic mag_valid;
    logic omega_cur_valid;
    logic trig_cur_valid;
    logic trig_mod_cur_valid;
  } sync_exp_t;

  typedef struct packed {
    logic locked;
    logic phase_jump;
    logic loss_of_sync;
    logic freq_clamp;
  } sync_flags_t;

  // outer-tick count that travels with the outer references and the cut
  localparam int unsigned OUTER_COUNT_W = 8;

  typedef logic [OUTER_COUNT_W-1:0] outer_count_t;

  // voltage references exported by imb_cc (same tick)
  // vbase_nd and vbase_nq are the negative-sequence reference without its
  // proportional term, valid with vref_n_valid. cut_d and cut_q are the
  // feasible positive-sequence reference minus the requested one, cut_d_act
  // and cut_q_act flag a non-zero cut of each axis, cut_ilim flags a tick in
  // which the current limit won over the voltage limit, all valid with
  // cut_valid. id_n_filt and iq_n_filt are the filtered negative-sequence
  // currents of the decoupling, valid with idq_valid. anchor_d and anchor_q
  // are the steady-state converter voltage of the reference in use, valid
  // with anchor_valid, and cut_tick is the outer-tick count of the
  // references that the cut of this tick was made for, valid with cut_valid.
  typedef struct packed {
    q_t vref_pd;
    q_t vref_pq;
    q_t vref_nd;
    q_t vref_nq;
    q_t vbase_nd;
    q_t vbase_nq;
    q_t damp_alpha;
    q_t damp_beta;
    q_t id_p;
    q_t iq_p;
    q_t id_n;
    q_t iq_n;
    q_t cut_d;
    q_t cut_q;
    q_t id_n_filt;
    q_t iq_n_filt;
    q_t anchor_d;
    q_t anchor_q;
    outer_count_t cut_tick;
    logic anchor_valid;
    logic cut_d_act;
    logic cut_q_act;
    logic cut_ilim;
    logic cut_valid;
    logic vref_p_valid;
    logic vref_n_valid;
    logic damp_valid;
    logic idq_valid;
  } cc_exp_t;

  // calibrated half-link voltages exported by imb_mod (same tick)
  typedef struct packed {
    q_t vp;
    q_t vn;
    logic valid;
  } dc_exp_t;

  // limit that imb_mod applied, fed back to imb_cc (tick-crossing)
  // dv_d_cur and dv_q_cur are the applied minus the requested positive-frame
  // d and q voltage of tick k-1, backstop_cur flags the radial backstop,
  // limit_cur any vector limit or compare backstop, sat_cur the compare
  // backstop alone. vn_share and damp_share are the parts of VLIM that the
  // negative sequence and the damping term took, and vlim_pos the rest,
  // VLIM+. imb_mod writes all three in its tick and holds them until it
  // writes them again in the next tick.
  typedef struct packed {
    q_t dv_d_cur;
    q_t dv_q_cur;
    q_t vn_share;
    q_t damp_share;
    q_t vlim_pos;
    logic backstop_cur;
    logic limit_cur;
    logic sat_cur;
    logic limit_cur_valid;
  } mod_exp_t;

  // current references from imb_outer (tick-crossing, moved at the apex)
  // ref_tick is the outer-tick count of the outer tick that wrote them.
  typedef struct packed {
    q_t id_p_ref;
    q_t iq_p_ref;
    q_t id_n_ref;
    q_t iq_n_ref;
    outer_count_t ref_tick;
    logic ref_cur_valid;
  } outer_exp_t;

  // observation points for the fault recorder, one Q12.20 word each
  localparam int unsigned OBS_CH_FIRST = 0;
  localparam int unsigned OBS_OMEGA = 12;
  localparam int unsigned OBS_VP_MAG = 13;
  localparam int unsigned OBS_ID_P = 14;
  localparam int unsigned OBS_IQ_P = 15;
  localparam int unsigned OBS_ID_N = 16;
  localparam int unsigned OBS_IQ_N = 17;
  localparam int unsigned OBS_VREF_PD = 18;
  localparam int unsigned OBS_VREF_PQ = 19;
  localparam int unsigned OBS_VREF_ND = 20;
  localparam int unsigned OBS_VREF_NQ = 21;
  localparam int unsigned OBS_CMP_A = 22;
  localparam int unsigned OBS_CMP_B = 23;
  localparam int unsigned OBS_CMP_C = 24;
  localparam int unsigned OBS_THETA = 25;
  localparam int unsigned OBS_VN_MAG = 26;
  localparam int unsigned OBS_STATE = 27;
  localparam int unsigned OBS_CUT_D = 28;
  localparam int unsigned OBS_CUT_Q = 29;
  localparam int unsigned N_OBS = 30;

  typedef logic [N_OBS-1:0][Q_W-1:0] obs_t;

endpackage
