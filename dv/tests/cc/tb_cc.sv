// Current control testbench
module tb_cc;

  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 6_000_000;
  localparam int unsigned TICK_CLOCKS = 200;
  localparam int unsigned APEX_TO_FRAME = 6 * 32 + 16;
  localparam int unsigned SYNC_EXPORT_CLOCK = 60;
  localparam int unsigned VAB_EXPORT_CLOCK = 45;
  localparam int unsigned RUN_TOGGLE_CLOCK = 80;
  localparam int unsigned FRONT_CLOCK = 57;
  localparam int unsigned PARK_N_CLOCK = 64;
  localparam int unsigned VLIM_CLOCK = 17;
  localparam real CUT_TOL = 1.0e-3;
  localparam real PI = 3.14159265358979323846;
  localparam real SQRT3 = 1.73205080756887729353;
  localparam real OMEGA_BASE = 2.0 * PI * 50.0;
  localparam real TS = 62.5e-6;
  localparam real TOL = 2.0e-4;
  localparam real LSB = 1.0 / 1048576.0;

  // Device under test
  logic               clk;
  logic               rst_n;
  logic               start;
  logic               apex;
  logic               run;
  logic               host_ref;
  q_t                 vlim_word;
  logic               vlim_valid;
  q_t                 imax_word;
  frame_t             frame;
  cc_coef_t           coef;
  sync_exp_t          sync_exp;
  mod_exp_t           mod_exp;
  outer_exp_t         outer_exp;
  cc_exp_t            cc_exp;
  q_t         [ 5:0]  norm;
  logic               done;
  q_t         [CC_N_REGS-1:0] regs;
  logic       [ 7:0]  flags;

  imb_cc u_cc (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_apex     (apex),
      .i_frame    (frame),
      .i_run      (run),
      .i_coef     (coef),
      .i_sync_exp (sync_exp),
      .i_mod_exp  (mod_exp),
      .i_outer_exp(outer_exp),
      .i_host_ref (host_ref),
      .i_vlim     (vlim_word),
      .i_vlim_valid(vlim_valid),
      .i_imax     (imax_word),
      .o_exp      (cc_exp),
      .o_norm     (norm),
      .o_done     (done)
  );

  assign regs  = u_cc.u_eng.o_reg;
  assign flags = u_cc.u_eng.o_flags;

  // Clock and watchdog
  longint unsigned clocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
  end

  // Error count
  int errors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("cc: ERROR %s", message);
  endtask

  task automatic check_close(input string name, input real seen, input real expected,
                             input real tolerance);
    if (seen - expected > tolerance || expected - seen > tolerance) begin
      fail($sformatf("%s: seen %f expected %f", name, seen, expected));
    end
  endtask

  // Number conversion
  function automatic real to_real(input q_t value);
    return real'(value) * LSB;
  endfunction

  function automatic longint round_real(input real value);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic logic [31:0] q_word(input real value);
    return 32'(round_real(value * 1048576.0));
  endfunction

  function automatic logic [31:0] coef_word(input real value, input int frac);
    return 32'(round_real(value * (2.0 ** frac))) & 32'h0003_FFFF;
  endfunction

  function automatic real coef_value(input logic [31:0] word, input int frac);
    return real'(coef_t'(word[17:0])) / (2.0 ** frac);
  endfunction

  function automatic real clip(input real value, input real limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real max_real(input real a, input real b);
    return (a > b) ? a : b;
  endfunction

  // Bank contents in engineering units, rounded back after packing
  real gain[6];
  real offset[6];
  real kp;
  real ki_ts;
  real x_dec;
  real k_ff;
  real k_d;
  real int_max;
  real out_max;
  real id_ref;
  real iq_ref;
  real kp_n;
  real ki_ts_n;
  real id_n_ref;
  real iq_n_ref;
  real k_lpf;
  real k_lpf_keep;
  real k_track;
  real c_f;
  real r_ss;
  real r_g;
  real x_g;
  real v_margin;
  real k_damp_lpf;
  real k_vn_lpf;
  real k_cut_lag;

  task automatic default_bank();
    for (int ch = 0; ch < 6; ch++) begin
      gain[ch]   = 3.0;
      offset[ch] = 0.0;
    end
    kp = 0.5;
    ki_ts = 0.01;
    x_dec = 0.14;
    k_ff = 1.0;
    k_d = 0.5;
    int_max = 1.5;
    out_max = 2.0;
    id_ref = 0.0;
    iq_ref = 0.0;
    kp_n = 0.5;
    ki_ts_n = 0.01;
    id_n_ref = 0.0;
    iq_n_ref = 0.0;
    k_lpf = coef_value(CC_BANK_RESET[CC_K_LPF], 17);
    k_lpf_keep = coef_value(CC_BANK_RESET[CC_K_LPF_KEEP], 17);
    k_track = 0.5;
    c_f = 0.05;
    r_ss = coef_value(CC_BANK_RESET[CC_K_R_SS], 14);
    r_g = coef_value(CC_BANK_RESET[CC_K_R_G], 14);
    x_g = coef_value(CC_BANK_RESET[CC_K_X_G], 14);
    v_margin = to_real(q_t'(CC_BANK_RESET[CC_K_V_MARGIN]));
    k_damp_lpf = coef_value(CC_BANK_RESET[CC_K_DAMP_LPF], 17);
    k_vn_lpf = coef_value(CC_BANK_RESET[CC_K_VN_LPF], 17);
    k_cut_lag = coef_value(CC_BANK_RESET[CC_K_CUT_LAG], 17);
  endtask

  task automatic build_bank();
    logic [CC_BANK_WORDS-1:0][31:0] words;
    for (int ch = 0; ch < 6; ch++) begin
      words[2*ch] = q_word(offset[ch]);
      words[2*ch+1] = coef_word(gain[ch], 14);
      offset[ch] = to_real(q_t'(words[2*ch]));
      gain[ch] = coef_value(words[2*ch+1], 14);
    end
    words[CC_K_KP] = coef_word(kp, 14);
    words[CC_K_KI_TS] = coef_word(ki_ts, 18);
    words[CC_K_X_DEC] = coef_word(x_dec, 14);
    words[CC_K_K_FF] = coef_word(k_ff, 14);
    words[CC_K_K_D] = coef_word(k_d, 14);
    words[CC_K_INT_MAX] = q_word(int_max);
    words[CC_K_OUT_MAX] = q_word(out_max);
    words[CC_K_ID_REF] = q_word(id_ref);
    words[CC_K_IQ_REF] = q_word(iq_ref);
    words[CC_K_KP_N] = coef_word(kp_n, 14);
    words[CC_K_KI_TS_N] = coef_word(ki_ts_n, 18);
    words[CC_K_ID_N_REF] = q_word(id_n_ref);
    words[CC_K_IQ_N_REF] = q_word(iq_n_ref);
    words[CC_K_LPF] = coef_word(k_lpf, 17);
    words[CC_K_LPF_KEEP] = coef_word(k_lpf_keep, 17);
    words[CC_K_TRACK] = coef_word(k_track, 14);
    words[CC_K_C_F] = coef_word(c_f, 18);
    words[CC_K_R_SS] = coef_word(r_ss, 14);
    words[CC_K_R_G] = coef_word(r_g, 14);
    words[CC_K_X_G] = coef_word(x_g, 14);
    words[CC_K_V_MARGIN] = q_word(v_margin);
    words[CC_K_DAMP_LPF] = coef_word(k_damp_lpf, 17);
    words[CC_K_VN_LPF] = coef_word(k_vn_lpf, 17);
    words[CC_K_CUT_LAG] = coef_word(k_cut_lag, 17);
    kp = coef_value(words[CC_K_KP], 14);
    ki_ts = coef_value(words[CC_K_KI_TS], 18);
    x_dec = coef_value(words[CC_K_X_DEC], 14);
    k_ff = coef_value(words[CC_K_K_FF], 14);
    k_d = coef_value(words[CC_K_K_D], 14);
    int_max = to_real(q_t'(words[CC_K_INT_MAX]));
    out_max = to_real(q_t'(words[CC_K_OUT_MAX]));
    id_ref = to_real(q_t'(words[CC_K_ID_REF]));
    iq_ref = to_real(q_t'(words[CC_K_IQ_REF]));
    kp_n = coef_value(words[CC_K_KP_N], 14);
    ki_ts_n = coef_value(words[CC_K_KI_TS_N], 18);
    id_n_ref = to_real(q_t'(words[CC_K_ID_N_REF]));
    iq_n_ref = to_real(q_t'(words[CC_K_IQ_N_REF]));
    k_lpf = coef_value(words[CC_K_LPF], 17);
    k_lpf_keep = coef_value(words[CC_K_LPF_KEEP], 17);
    k_track = coef_value(words[CC_K_TRACK], 14);
    c_f = coef_value(words[CC_K_C_F], 18);
    r_ss = coef_value(words[CC_K_R_SS], 14);
    r_g = coef_value(words[CC_K_R_G], 14);
    x_g = coef_value(words[CC_K_X_G], 14);
    v_margin = to_real(q_t'(words[CC_K_V_MARGIN]));
    k_damp_lpf = coef_value(words[CC_K_DAMP_LPF], 17);
    k_vn_lpf = coef_value(words[CC_K_VN_LPF], 17);
    k_cut_lag = coef_value(words[CC_K_CUT_LAG], 17);
    coef = cc_coef_t'(words);
  endtask

  // Outer references, rounded back after packing
  real outer_pd;
  real outer_pq;
  real outer_nd;
  real outer_nq;

  task automatic set_outer(input real pd, input real pq, input real nd, input real nq);
    outer_exp = '0;
    outer_exp.id_p_ref = q_t'(q_word(pd));
    outer_exp.iq_p_ref = q_t'(q_word(pq));
    outer_exp.id_n_ref = q_t'(q_word(nd));
    outer_exp.iq_n_ref = q_t'(q_word(nq));
    outer_exp.ref_cur_valid = 1'b1;
    outer_pd = to_real(outer_exp.id_p_ref);
    outer_pq = to_real(outer_exp.iq_p_ref);
    outer_nd = to_real(outer_exp.id_n_ref);
    outer_nq = to_real(outer_exp.iq_n_ref);
  endtask

  // Plant state and unit inputs
  real theta;
  real omega;
  real vp_d;
  real vp_q;
  real vn_d;
  real vn_q;
  real ig_d;
  real ig_q;
  real ign_d;
  real ign_q;
  real icap_d;
  real icap_q;
  real icapn_d;
  real icapn_q;
  real res_p;
  real res_n;
  real res_omega;
  real res_angle;
  int  osr;
  real current  [6];
  real sin_used;
  real cos_used;

  // Modulator feedback of the previous tick, and the shares of the tick
  real dv_d;
  real dv_q;
  bit  backstop;
  bit  sat;
  real vn_share;
  real damp_share;

  task automatic set_mod();
    mod_exp = '0;
    mod_exp.vn_share = q_t'(q_word(vn_share));
    mod_exp.damp_share = q_t'(q_word(damp_share));
    mod_exp.vlim_pos = q_t'(q_word(max_real(0.0, vlim - vn_share - damp_share)));
    mod_exp.dv_d_cur = q_t'(q_word(dv_d));
    mod_exp.dv_q_cur = q_t'(q_word(dv_q));
    mod_exp.backstop_cur = backstop;
    mod_exp.sat_cur = sat;
    mod_exp.limit_cur = sat || backstop || mod_exp.dv_d_cur != '0 || mod_exp.dv_q_cur != '0;
    mod_exp.limit_cur_valid = 1'b1;
    dv_d = to_real(mod_exp.dv_d_cur);
    dv_q = to_real(mod_exp.dv_q_cur);
  endtask

  // Pick the 1/R^3 mantissa and shift for an OSR
  function automatic norm_t norm_word(input int ratio);
    norm_t word;
    real   factor;
    int    shift;
    factor = 1048576.0 / (real'(ratio) ** 3);
    shift = 0;
    while (factor * (2.0 ** shift) < 65536.0) shift++;
    word.osr   = OSR_W'(ratio);
    word.shift = NORM_SHIFT_W'(shift);
    word.mant  = NORM_MANT_W'(round_real(factor * (2.0 ** shift)));
    return word;
  endfunction

  // Turn the dq currents of both sequences into the six raw words
  task automatic build_frame();
    real ig_alpha;
    real ig_beta;
    real ic_alpha;
    real ic_beta;
    real full_scale;
    longint raw;
    ig_alpha = ig_d * $cos(theta) - ig_q * $sin(theta) + ign_d * $cos(theta) + ign_q * $sin(theta);
    ig_beta = ig_d * $sin(theta) + ig_q * $cos(theta) - ign_d * $sin(theta) + ign_q * $cos(theta);
    ic_alpha = ig_alpha + icap_d * $cos(theta) - icap_q * $sin(theta)
        + icapn_d * $cos(theta) + icapn_q * $sin(theta) + (res_p + res_n) * $cos(res_angle);
    ic_beta = ig_beta + icap_d * $sin(theta) + icap_q * $cos(theta)
        - icapn_d * $sin(theta) + icapn_q * $cos(theta) + (res_p - res_n) * $sin(res_angle);
    current[0] = ig_alpha;
    current[1] = -0.5 * ig_alpha + 0.5 * SQRT3 * ig_beta;
    current[2] = -0.5 * ig_alpha - 0.5 * SQRT3 * ig_beta;
    current[3] = ic_alpha;
    current[4] = -0.5 * ic_alpha + 0.5 * SQRT3 * ic_beta;
    current[5] = -0.5 * ic_alpha - 0.5 * SQRT3 * ic_beta;
    full_scale = real'(osr) ** 3;
    frame.norm = norm_word(osr);
    for (int ch = 0; ch < int'(N_CH); ch++) begin
      frame.raw[ch] = raw_t'(ch * 1001 - 5000);
    end
    for (int ch = 0; ch < 6; ch++) begin
      raw = round_real((current[ch] / gain[ch] + offset[ch]) * full_scale);
      frame.raw[CH_IGA+ch] = raw_t'(raw);
    end
  endtask

  // Tick-crossing values from the synchronizer, valid for the whole tick
  task automatic set_sync();
    sync_exp = '0;
    sync_exp.sin_cur = coef_t'(round_real($sin(theta) * 65536.0));
    sync_exp.cos_cur = coef_t'(round_real($cos(theta) * 65536.0));
    sync_exp.omega_cur = q_t'(q_word(omega));
    sync_exp.trig_cur_valid = 1'b1;
    sync_exp.omega_cur_valid = 1'b1;
    sin_used = real'(sync_exp.sin_cur) / 65536.0;
    cos_used = real'(sync_exp.cos_cur) / 65536.0;
  endtask

  // DSOGI sequences in alpha-beta, as imb_sync exports them
  function automatic q_t [3:0] v_ab_words();
    q_t [3:0] words;
    words[0] = q_t'(q_word(vp_d * $cos(theta) - vp_q * $sin(theta)));
    words[1] = q_t'(q_word(vp_d * $sin(theta) + vp_q * $cos(theta)));
    words[2] = q_t'(q_word(vn_d * $cos(theta) + vn_q * $sin(theta)));
    words[3] = q_t'(q_word(-vn_d * $sin(theta) + vn_q * $cos(theta)));
    return words;
  endfunction

  // Floating-point controller
  real model_x[4];
  real model_u[4];
  real model_f[4];
  real model_i[4];
  real model_raw[4];
  real model_e[4];
  real model_alpha;
  real model_beta;
  real model_damp_alpha;
  real model_damp_beta;
  real model_base[2];

  bit  model_run_last;
  bit  model_k_ff_seen;
  real model_k_ff_last;

  // Cut of the positive references, as the law gives it in real numbers
  localparam real HOLD_RISE = 1.0 / 16384.0;
  localparam real HOLD_BAND = 1.0 / 32.0;

  real vlim;
  real imax;
  real model_vp_last[2];
  real model_hold;
  bit  model_hold_open;
  real model_damp_filt;
  real model_vn_filt;
  real model_vlim_cut;
  real model_cut[2];
  real model_used[2];
  real model_anchor[2];
  bit  model_lag;
  bit  model_volt_cut;
  bit  model_cur_cut;
  real model_cut_edge;

  // Run at the apex, before the frame, on the values of the tick before
  task automatic model_cut_apex(input real ref_axis[4]);
    real link;
    real src_d;
    real src_q;
    real z_r;
    real z_x;
    real z_sq;
    real star_d;
    real star_q;
    real size;
    real scale;
    real diff_d;
    real diff_q;
    real feas_d;
    real feas_q;
    real current_limit;
    real step_d;
    real step_q;
    real share_d;

    // Filter of |v-dq|, link hold, damping filter and the feasible limit
    link = to_real(vlim_word);
    share_d = to_real(mod_exp.damp_share);
    model_vn_filt = model_vn_filt + k_vn_lpf * (to_real(sync_exp.vn_mag) - model_vn_filt);
    if (model_k_ff_seen) begin
      if (!model_run_last) begin
        model_hold = link;
        model_damp_filt = 0.0;
      end else begin
        model_hold = model_hold_open ? link : max_real(model_hold + HOLD_RISE, link - HOLD_BAND);
        if (model_hold > link) model_hold = link;
        model_damp_filt = model_damp_filt + k_damp_lpf * (share_d - model_damp_filt);
      end
      model_hold_open = 1'b0;
    end
    model_vlim_cut = model_hold_open ? 1.0e6 :
        max_real(0.0, model_hold - model_vn_filt - model_damp_filt - v_margin);

    // Load the filter of |v-dq| after a tick with the gates off
    if (model_k_ff_seen && !model_run_last) model_vn_filt = to_real(sync_exp.vn_mag);

    // Source voltage and the steady-state voltage of the references
    z_r = r_ss + r_g;
    z_x = x_dec + x_g;
    z_sq = z_r * z_r + z_x * z_x;
    src_d = model_vp_last[0] - r_g * model_f[0] + x_g * model_f[1];
    src_q = model_vp_last[1] - r_g * model_f[1] - x_g * model_f[0];
    star_d = src_d + z_r * ref_axis[0] - z_x * ref_axis[1];
    star_q = src_q + z_r * ref_axis[1] + z_x * ref_axis[0];
    size = $sqrt(star_d * star_d + star_q * star_q);
    feas_d = ref_axis[0];
    feas_q = ref_axis[1];
    model_volt_cut = size > model_vlim_cut;
    model_cut_edge = abs_real(size - model_vlim_cut);
    if (model_volt_cut) begin
      scale = model_vlim_cut / size;
      diff_d = scale * star_d - src_d;
      diff_q = scale * star_q - src_q;
      feas_d = (z_r * diff_d + z_x * diff_q) / z_sq;
      feas_q = (z_r * diff_q - z_x * diff_d) / z_sq;
    end

    // Lag of the reference in use towards the target
    if (model_run_last && (model_volt_cut || model_lag)) begin
      step_d = feas_d - model_used[0];
      step_q = feas_q - model_used[1];
      model_lag = model_volt_cut || abs_real((1.0 - k_cut_lag) * step_d) > 1.0 / 128.0
          || abs_real((1.0 - k_cut_lag) * step_q) > 1.0 / 128.0;
      if (abs_real(abs_real((1.0 - k_cut_lag) * step_d) - 1.0 / 128.0) < 2.0e-4
          || abs_real(abs_real((1.0 - k_cut_lag) * step_q) - 1.0 / 128.0) < 2.0e-4) begin
        model_cut_edge = 0.0;
      end
      if (model_lag) begin
        feas_d = model_used[0] + k_cut_lag * step_d;
        feas_q = model_used[1] + k_cut_lag * step_q;
      end
    end else begin
      model_lag = model_volt_cut;
    end
    current_limit = max_real(0.0, to_real(imax_word)
                             - $sqrt(ref_axis[2] * ref_axis[2] + ref_axis[3] * ref_axis[3]));
    size = $sqrt(feas_d * feas_d + feas_q * feas_q);
    model_cur_cut = size > current_limit;
    model_cut_edge = (abs_real(size - current_limit) < model_cut_edge) ?
        abs_real(size - current_limit) : model_cut_edge;
    if (model_cur_cut) begin
      feas_d = feas_d * current_limit / size;
      feas_q = feas_q * current_limit / size;
    end
    model_cut[0] = feas_d - ref_axis[0];
    model_cut[1] = feas_q - ref_axis[1];
    model_used = '{feas_d, feas_q};
    model_anchor[0] = src_d + z_r * feas_d - z_x * feas_q;
    model_anchor[1] = src_q + z_r * feas_q + z_x * feas_d;
  endtask

  task automatic model_reset();
    model_x = '{0.0, 0.0, 0.0, 0.0};
    model_u = '{0.0, 0.0, 0.0, 0.0};
    model_f = '{0.0, 0.0, 0.0, 0.0};
    model_run_last = 1'b0;
    model_k_ff_seen = 1'b0;
    model_k_ff_last = 0.0;
    model_vp_last = '{0.0, 0.0};
    // The cut reads what imb_sync and imb_mod show after their own reset
    sync_exp = '0;
    mod_exp = '0;
    vlim_word = '0;
    vlim_valid = 1'b0;
    model_hold = 0.0;
    model_hold_open = 1'b1;
    model_damp_filt = 0.0;
    model_vn_filt = 0.0;
    model_cut = '{0.0, 0.0};
    model_used = '{0.0, 0.0};
    model_anchor = '{0.0, 0.0};
    model_lag = 1'b0;
  endtask

  // Axes are d+, q+, d-, q- in this order
  task automatic model_tick(input bit run_tick, input bit host_tick);
    real ic_alpha;
    real ic_beta;
    q_t [3:0] sequences;
    real sin2;
    real cos2;
    real ref_axis[4];
    real gain_i[4];
    real track[4];
    real voltage[4];
    real k_ff_old;
    real error_filtered_d;
    real error_filtered_q;
    bit  push;
    bit  held;
    model_alpha = (2.0 * current[0] - current[1] - current[2]) / 3.0;
    model_beta = (current[1] - current[2]) / SQRT3;
    ic_alpha = (2.0 * current[3] - current[4] - current[5]) / 3.0;
    ic_beta = (current[4] - current[5]) / SQRT3;
    sequences = v_ab_words();
    model_damp_alpha = k_d * (model_alpha - ic_alpha
                              - omega * c_f * (to_real(sequences[1]) - to_real(sequences[3])));
    model_damp_beta = k_d * (model_beta - ic_beta
                             + omega * c_f * (to_real(sequences[0]) - to_real(sequences[2])));

    // Park into both frames and decouple with last tick's filters
    model_raw[0] = model_alpha * cos_used + model_beta * sin_used;
    model_raw[1] = -model_alpha * sin_used + model_beta * cos_used;
    model_raw[2] = model_alpha * cos_used - model_beta * sin_used;
    model_raw[3] = model_alpha * sin_used + model_beta * cos_used;
    sin2 = 2.0 * sin_used * cos_used;
    cos2 = 1.0 - 2.0 * sin_used * sin_used;
    model_i[0] = model_raw[0] - cos2 * model_f[2] - sin2 * model_f[3];
    model_i[1] = model_raw[1] + sin2 * model_f[2] - cos2 * model_f[3];
    model_i[2] = model_raw[2] - cos2 * model_f[0] + sin2 * model_f[1];
    model_i[3] = model_raw[3] - sin2 * model_f[0] - cos2 * model_f[1];

    // Errors on the decoupled currents, and on the filtered ones for the
    // negative proportional term
    if (host_tick) ref_axis = '{id_ref, iq_ref, id_n_ref, iq_n_ref};
    else ref_axis = '{outer_pd, outer_pq, outer_nd, outer_nq};
    ref_axis[0] = model_used[0];
    ref_axis[1] = model_used[1];
    for (int axis = 0; axis < 4; axis++) model_e[axis] = ref_axis[axis] - model_i[axis];
    error_filtered_d = ref_axis[2] - model_f[2];
    error_filtered_q = ref_axis[3] - model_f[3];

    // Preset or gain move, then integrators with tracking and the hold rules
    gain_i = '{ki_ts, ki_ts, ki_ts_n, ki_ts_n};
    track = '{dv_d, dv_q, 0.0, 0.0};
    voltage = '{to_real(q_t'(q_word(vp_d))), to_real(q_t'(q_word(vp_q))),
                to_real(q_t'(q_word(vn_d))), to_real(q_t'(q_word(vn_q)))};
    k_ff_old = model_k_ff_seen ? model_k_ff_last : k_ff;
    for (int axis = 0; axis < 4; axis++) begin
      push = (model_e[axis] < 0.0) == (model_u[axis] < 0.0);
      held = model_run_last && sat && push;
      if (axis >= 2) held = held || (model_run_last && backstop);
      if (!run_tick) begin
        model_x[axis] = clip((1.0 - k_ff) * voltage[axis], int_max);
      end else begin
        model_x[axis] = clip(model_x[axis] + (k_ff_old - k_ff) * voltage[axis], int_max);
        if (!held) begin
          model_x[axis] = clip(model_x[axis] + gain_i[axis] * model_e[axis]
                               + (model_run_last ? k_track * track[axis] : 0.0), int_max);
        end
      end
    end
    model_run_last = run_tick;
    model_k_ff_seen = 1'b1;
    model_k_ff_last = k_ff;

    // Outputs
    model_u[0] = clip(kp * model_e[0] + model_x[0] + k_ff * vp_d - x_dec * omega * model_i[1],
                      out_max);
    model_u[1] = clip(kp * model_e[1] + model_x[1] + k_ff * vp_q + x_dec * omega * model_i[0],
                      out_max);
    model_u[2] = clip(kp_n * error_filtered_d + model_x[2] + k_ff * vn_d
                      + x_dec * omega * model_f[3], out_max);
    model_u[3] = clip(kp_n * error_filtered_q + model_x[3] + k_ff * vn_q
                      - x_dec * omega * model_f[2], out_max);
    model_base[0] = clip(model_x[2] + k_ff * vn_d + x_dec * omega * model_f[3], out_max);
    model_base[1] = clip(model_x[3] + k_ff * vn_q - x_dec * omega * model_f[2], out_max);

    // DDSRF filters
    for (int axis = 0; axis < 4; axis++) begin
      model_f[axis] = k_lpf_keep * model_f[axis] + k_lpf * model_i[axis];
    end

    // v+dq as exported, for the cut of the next tick
    model_vp_last = '{to_real(q_t'(q_word(vp_d))), to_real(q_t'(q_word(vp_q)))};
  endtask

  // Tick log for the bit-exact replay
  int log_fd;
  int tick;

  task automatic log_inputs(input bit run_tick, input bit host_tick);
    q_t [3:0] sequences;
    sequences = v_ab_words();
    $fwrite(log_fd, "T %0d %0d %0d\n", tick, run_tick, host_tick);
    $fwrite(log_fd, "F");
    for (int ch = 0; ch < int'(N_CH); ch++) $fwrite(log_fd, " %08h", 32'(frame.raw[ch]));
    $fwrite(log_fd, " %08h\n", 32'(frame.norm));
    $fwrite(log_fd, "B");
    for (int word = 0; word < int'(CC_BANK_WORDS); word++) begin
      $fwrite(log_fd, " %08h", coef[32*word+:32]);
    end
    $fwrite(log_fd, "\n");
    $fwrite(log_fd, "X %08h %05h %05h %08h %08h %08h %08h %08h %08h %0d %0d\n",
            sync_exp.omega_cur, sync_exp.sin_cur, sync_exp.cos_cur, q_word(vp_d), q_word(vp_q),
            q_word(vn_d), q_word(vn_q), mod_exp.dv_d_cur, mod_exp.dv_q_cur, mod_exp.backstop_cur,
            mod_exp.sat_cur);
    $fwrite(log_fd, "O %08h %08h %08h %08h\n", outer_exp.id_p_ref, outer_exp.iq_p_ref,
            outer_exp.id_n_ref, outer_exp.iq_n_ref);
    $fwrite(log_fd, "V %08h %08h %08h %08h\n", sequences[0], sequences[1], sequences[2],
            sequences[3]);
  endtask

  // Inputs of the cut, logged at the apex with the bank
  task automatic log_apex(input bit host_tick);
    $fwrite(log_fd, "A %0d %08h %08h %08h %08h %08h %08h %08h %08h %08h %08h\n", host_tick,
            sync_exp.vp_d, sync_exp.vp_q, vlim_word, imax_word, sync_exp.vn_mag,
            mod_exp.damp_share, outer_exp.id_p_ref, outer_exp.iq_p_ref, outer_exp.id_n_ref,
            outer_exp.iq_n_ref);
    $fwrite(log_fd, "P");
    for (int word = 0; word < int'(CC_BANK_WORDS); word++) begin
      $fwrite(log_fd, " %08h", coef[32*word+:32]);
    end
    $fwrite(log_fd, "\n");
  endtask

  task automatic log_result();
    $fwrite(log_fd, "R");
    for (int r = 0; r < int'(CC_N_REGS); r++) $fwrite(log_fd, " %08h", regs[r]);
    $fwrite(log_fd, " %02h\n", flags);
  endtask

  // Run one tick: strobe, export v+dq and v-dq, wait for done and compare
  int vref_p_clock;
  int vref_n_clock;
  int damp_clock;
  int idq_clock;
  int cut_clock;
  int anchor_clock;
  int done_clock;
  bit toggle_run;
  bit toggle_host;
  bit reset_in_tick;
  bit check_model;
  q_t front[CC_N_REGS];
  q_t park_n[2];
  q_t base_at_valid[2];

  task automatic do_tick(input bit run_tick);
    int n;
    bit host_tick;
    real ref_axis[4];
    q_t [3:0] sequences;

    // Apex: the cut runs on the values that the tick before left
    host_tick = host_ref;
    imax_word = q_t'(q_word(imax));
    if (host_tick) ref_axis = '{id_ref, iq_ref, id_n_ref, iq_n_ref};
    else ref_axis = '{outer_pd, outer_pq, outer_nd, outer_nq};
    log_apex(host_tick);
    apex = 1'b1;
    @(negedge clk);
    apex = 1'b0;
    if (cc_exp.cut_valid || cc_exp.anchor_valid) fail("cut valid bits not cleared at the apex");
    n = 0;
    cut_clock = -1;
    anchor_clock = -1;
    while (n < int'(APEX_TO_FRAME) - 1) begin
      @(negedge clk);
      n++;
      if (cc_exp.cut_valid && cut_clock < 0) cut_clock = n;
      if (cc_exp.anchor_valid && anchor_clock < 0) anchor_clock = n;
      if (done) fail("o_done raised by the cut");
    end
    if (cut_clock != int'(CC_CUT_STEP_EXPORT_CUT) + 3) begin
      fail($sformatf("cut_valid at clock %0d after the apex", cut_clock));
    end
    if (anchor_clock != int'(CC_CUT_STEP_EXPORT_ANCHOR) + 3) begin
      fail($sformatf("anchor_valid at clock %0d after the apex", anchor_clock));
    end
    model_cut_apex(ref_axis);

    // Frame
    build_frame();
    set_sync();
    set_mod();
    run = run_tick;
    vlim_word = q_t'(q_word(vlim));
    vlim_valid = 1'b0;
    log_inputs(run_tick, host_tick);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    if (cc_exp.vref_p_valid || cc_exp.vref_n_valid || cc_exp.damp_valid || cc_exp.idq_valid) begin
      fail("export valid bits not cleared at the frame strobe");
    end
    if (!cc_exp.cut_valid || !cc_exp.anchor_valid) fail("cut not valid through the frame");
    n = 0;
    vref_p_clock = -1;
    vref_n_clock = -1;
    damp_clock = -1;
    idq_clock = -1;
    done_clock = -1;
    while (done_clock < 0 && n < 400) begin
      @(negedge clk);
      n++;
      if (n == int'(SYNC_EXPORT_CLOCK)) begin
        sync_exp.vp_d = q_t'(q_word(vp_d));
        sync_exp.vp_q = q_t'(q_word(vp_q));
        sync_exp.vn_d = q_t'(q_word(vn_d));
        sync_exp.vn_q = q_t'(q_word(vn_q));
        sync_exp.vn_mag = q_t'(q_word($sqrt(vn_d * vn_d + vn_q * vn_q)));
        sync_exp.vp_dq_valid = 1'b1;
        sync_exp.vn_dq_valid = 1'b1;
        sync_exp.mag_valid = 1'b1;
      end
      if (n == int'(VLIM_CLOCK)) vlim_valid = 1'b1;
      if (n == int'(VAB_EXPORT_CLOCK)) begin
        sequences = v_ab_words();
        sync_exp.vp_alpha = sequences[0];
        sync_exp.vp_beta = sequences[1];
        sync_exp.vn_alpha = sequences[2];
        sync_exp.vn_beta = sequences[3];
        sync_exp.v_ab_valid = 1'b1;
      end
      if (n == int'(FRONT_CLOCK)) begin
        for (int r = 0; r < int'(CC_N_REGS); r++) front[r] = regs[r];
      end
      if (n == int'(PARK_N_CLOCK)) park_n = '{regs[CC_R_ID_N], regs[CC_R_IQ_N]};
      if (toggle_run && n == int'(RUN_TOGGLE_CLOCK)) run = !run;
      if (toggle_host && n == int'(RUN_TOGGLE_CLOCK)) host_ref = !host_ref;
      if (reset_in_tick && n == int'(SYNC_EXPORT_CLOCK)) return;
      if (cc_exp.damp_valid && damp_clock < 0) damp_clock = n;
      if (cc_exp.vref_p_valid && vref_p_clock < 0) vref_p_clock = n;
      if (cc_exp.vref_n_valid && vref_n_clock < 0) begin
        vref_n_clock = n;
        base_at_valid = '{cc_exp.vbase_nd, cc_exp.vbase_nq};
      end
      if (cc_exp.idq_valid && idq_clock < 0) idq_clock = n;
      if (done) done_clock = n;
    end

    // Exports rise three clocks after the read of their step
    if (damp_clock != int'(CC_STEP_EXPORT_DAMP) + 3) begin
      fail($sformatf("damp_valid at clock %0d", damp_clock));
    end
    if (vref_p_clock != int'(CC_STEP_EXPORT_VREF_P) + 3) begin
      fail($sformatf("vref_p_valid at clock %0d", vref_p_clock));
    end
    if (idq_clock != vref_p_clock) fail($sformatf("idq_valid at clock %0d", idq_clock));
    if (vref_n_clock != int'(CC_STEP_EXPORT_VREF_N) + 3) begin
      fail($sformatf("vref_n_valid at clock %0d", vref_n_clock));
    end
    if (done_clock != int'(CC_N_STEPS) + 2) fail($sformatf("done at clock %0d", done_clock));
    if (base_at_valid[0] != cc_exp.vbase_nd || base_at_valid[1] != cc_exp.vbase_nq) begin
      fail("negative-sequence base changed after vref_n_valid");
    end

    // Compare with the floating-point controller
    model_tick(run_tick, host_tick);
    if (check_model) compare_model();
    log_result();
    tick++;
    repeat (int'(TICK_CLOCKS) - n) @(negedge clk);
  endtask

  task automatic compare_model();
    string where;
    where = $sformatf("tick %0d", tick);
    check_close({where, " ig alpha"}, to_real(front[CC_R_IG_ALPHA]), model_alpha, TOL);
    check_close({where, " ig beta"}, to_real(front[CC_R_IG_BETA]), model_beta, TOL);
    check_close({where, " id+ before decoupling"}, to_real(front[CC_R_ID_P]), model_raw[0], TOL);
    check_close({where, " iq+ before decoupling"}, to_real(front[CC_R_IQ_P]), model_raw[1], TOL);
    check_close({where, " id- before decoupling"}, to_real(park_n[0]), model_raw[2], TOL);
    check_close({where, " iq- before decoupling"}, to_real(park_n[1]), model_raw[3], TOL);
    check_close({where, " id+"}, to_real(regs[CC_R_ID_P]), model_i[0], TOL);
    check_close({where, " iq+"}, to_real(regs[CC_R_IQ_P]), model_i[1], TOL);
    check_close({where, " id-"}, to_real(regs[CC_R_ID_N]), model_i[2], TOL);
    check_close({where, " iq-"}, to_real(regs[CC_R_IQ_N]), model_i[3], TOL);
    check_close({where, " filtered id+"}, to_real(regs[CC_R_FILT_ID_P]), model_f[0], TOL);
    check_close({where, " filtered iq+"}, to_real(regs[CC_R_FILT_IQ_P]), model_f[1], TOL);
    check_close({where, " filtered id-"}, to_real(regs[CC_R_FILT_ID_N]), model_f[2], TOL);
    check_close({where, " filtered iq-"}, to_real(regs[CC_R_FILT_IQ_N]), model_f[3], TOL);
    check_close({where, " xd+"}, to_real(regs[CC_R_XD_P]), model_x[0], TOL);
    check_close({where, " xq+"}, to_real(regs[CC_R_XQ_P]), model_x[1], TOL);
    check_close({where, " xd-"}, to_real(regs[CC_R_XD_N]), model_x[2], TOL);
    check_close({where, " xq-"}, to_real(regs[CC_R_XQ_N]), model_x[3], TOL);
    check_close({where, " vref d+"}, to_real(cc_exp.vref_pd), model_u[0], TOL);
    check_close({where, " vref q+"}, to_real(cc_exp.vref_pq), model_u[1], TOL);
    check_close({where, " vref d-"}, to_real(cc_exp.vref_nd), model_u[2], TOL);
    check_close({where, " vref q-"}, to_real(cc_exp.vref_nq), model_u[3], TOL);
    check_close({where, " damp alpha"}, to_real(cc_exp.damp_alpha), model_damp_alpha, TOL);
    check_close({where, " damp beta"}, to_real(cc_exp.damp_beta), model_damp_beta, TOL);
    check_close({where, " base d-"}, to_real(cc_exp.vbase_nd), model_base[0], TOL);
    check_close({where, " base q-"}, to_real(cc_exp.vbase_nq), model_base[1], TOL);
    check_close({where, " cut d"}, to_real(cc_exp.cut_d), model_cut[0], CUT_TOL);
    check_close({where, " cut q"}, to_real(cc_exp.cut_q), model_cut[1], CUT_TOL);
    check_close({where, " anchor d"}, to_real(cc_exp.anchor_d), model_anchor[0], CUT_TOL);
    check_close({where, " anchor q"}, to_real(cc_exp.anchor_q), model_anchor[1], CUT_TOL);
    if (cc_exp.cut_tick != outer_exp.ref_tick) fail({where, " cut_tick differs from ref_tick"});
    if (cc_exp.cut_d_act != (cc_exp.cut_d != '0) || cc_exp.cut_q_act != (cc_exp.cut_q != '0)) begin
      fail({where, " cut flags differ from the cut"});
    end
    if (model_cut_edge > 2.0e-3 && cc_exp.cut_ilim != (model_volt_cut && model_cur_cut)) begin
      fail($sformatf("%s cut_ilim %0b, law %0b", where, cc_exp.cut_ilim,
                     model_volt_cut && model_cur_cut));
    end
    if (cc_exp.id_p != regs[CC_R_ID_P] || cc_exp.iq_p != regs[CC_R_IQ_P]
        || cc_exp.id_n != regs[CC_R_ID_N] || cc_exp.iq_n != regs[CC_R_IQ_N]) begin
      fail({where, " exported dq currents differ from their registers"});
    end
  endtask

  // Inductive plant in alpha-beta
  // The voltage computed in tick k is applied during tick k+1 at the
  // modulation angle, so the loop sees one tick of transport delay. The
  // limit gives the negative sequence its share first and cuts the positive
  // vector to the rest with d priority, and a radial limit of the total is
  // the backstop, like imb_mod without the charging reserve and the damping
  // term. The state is the alpha-beta current, and ig_d, ig_q carry all of
  // it into the next frame.
  localparam int unsigned SUBSTEPS = 8;
  localparam int unsigned CYCLE_TICKS = 320;

  real applied_alpha;
  real applied_beta;
  real plant_x;
  real grid_d;
  real grid_q;
  real grid_nd;
  real grid_nq;
  real vector_limit;
  real request_size;
  bit  limited;
  real history_p[CYCLE_TICKS][2];
  real history_n[CYCLE_TICKS][2];
  int  history_count;

  task automatic plant_step();
    real g;
    real i_alpha;
    real i_beta;
    real t;
    real v_alpha;
    real v_beta;
    real request[4];
    real applied[4];
    real angle;
    real negative_size;
    real positive_limit;
    real scale;
    int  slot;
    g = TS * OMEGA_BASE / plant_x / real'(SUBSTEPS);
    i_alpha = ig_d * $cos(theta) - ig_q * $sin(theta) + ign_d * $cos(theta) + ign_q * $sin(theta);
    i_beta = ig_d * $sin(theta) + ig_q * $cos(theta) - ign_d * $sin(theta) + ign_q * $cos(theta);
    for (int sub = 0; sub < int'(SUBSTEPS); sub++) begin
      t = theta + omega * OMEGA_BASE * TS * (real'(sub) + 0.5) / real'(SUBSTEPS);
      v_alpha = grid_d * $cos(t) - grid_q * $sin(t) + grid_nd * $cos(t) + grid_nq * $sin(t);
      v_beta = grid_d * $sin(t) + grid_q * $cos(t) - grid_nd * $sin(t) + grid_nq * $cos(t);
      i_alpha = i_alpha + g * (applied_alpha - v_alpha);
      i_beta = i_beta + g * (applied_beta - v_beta);
    end

    // Limit the new request and report the differences for the next tick
    request = '{to_real(cc_exp.vref_pd), to_real(cc_exp.vref_pq), to_real(cc_exp.vref_nd),
                to_real(cc_exp.vref_nq)};
    applied = request;
    angle = theta + 1.5 * omega * OMEGA_BASE * TS;
    v_alpha = request[0] * $cos(angle) - request[1] * $sin(angle) + request[2] * $cos(angle)
        + request[3] * $sin(angle);
    v_beta = request[0] * $sin(angle) + request[1] * $cos(angle) - request[2] * $sin(angle)
        + request[3] * $cos(angle);
    request_size = $sqrt(v_alpha * v_alpha + v_beta * v_beta);
    negative_size = $sqrt(request[2] * request[2] + request[3] * request[3]);
    backstop = 1'b0;
    if (negative_size >= vector_limit) begin
      scale = (request_size > vector_limit) ? vector_limit / request_size : 1.0;
      for (int axis = 0; axis < 4; axis++) applied[axis] = scale * request[axis];
      backstop = scale < 1.0;
    end else begin
      positive_limit = vector_limit - negative_size;
      applied[0] = clip(request[0], positive_limit);
      applied[1] = clip(request[1], $sqrt(positive_limit ** 2 - applied[0] ** 2));
    end
    dv_d = applied[0] - request[0];
    dv_q = applied[1] - request[1];
    limited = backstop || dv_d != 0.0 || dv_q != 0.0;
    applied_alpha = applied[0] * $cos(angle) - applied[1] * $sin(angle) + applied[2] * $cos(angle)
        + applied[3] * $sin(angle);
    applied_beta = applied[0] * $sin(angle) + applied[1] * $cos(angle) - applied[2] * $sin(angle)
        + applied[3] * $cos(angle);

    // Move to the next tick and keep one grid cycle of both projections
    theta = theta + omega * OMEGA_BASE * TS;
    if (theta > PI) theta = theta - 2.0 * PI;
    ig_d = i_alpha * $cos(theta) + i_beta * $sin(theta);
    ig_q = i_beta * $cos(theta) - i_alpha * $sin(theta);
    ign_d = 0.0;
    ign_q = 0.0;
    slot = history_count % int'(CYCLE_TICKS);
    history_p[slot] = '{ig_d, ig_q};
    history_n[slot] = '{i_alpha * $cos(theta) - i_beta * $sin(theta),
                        i_beta * $cos(theta) + i_alpha * $sin(theta)};
    history_count++;
  endtask

  // Sequence of the plant current, averaged over the last grid cycle
  function automatic real cycle_mean(input bit negative, input int axis);
    real sum;
    sum = 0.0;
    for (int k = 0; k < int'(CYCLE_TICKS); k++) begin
      sum += negative ? history_n[k][axis] : history_p[k][axis];
    end
    return sum / real'(CYCLE_TICKS);
  endfunction

  task automatic plant_reset();
    theta = 0.3;
    omega = 1.0;
    grid_d = 1.0;
    grid_q = 0.0;
    grid_nd = 0.0;
    grid_nq = 0.0;
    vp_d = 1.0;
    vp_q = 0.0;
    vn_d = 0.0;
    vn_q = 0.0;
    ig_d = 0.0;
    ig_q = 0.0;
    ign_d = 0.0;
    ign_q = 0.0;
    icap_d = 0.0;
    icap_q = 0.0;
    icapn_d = 0.0;
    icapn_q = 0.0;
    res_p = 0.0;
    res_n = 0.0;
    res_omega = 0.0;
    res_angle = 0.0;
    applied_alpha = $cos(theta + 1.5 * OMEGA_BASE * TS);
    applied_beta = $sin(theta + 1.5 * OMEGA_BASE * TS);
    history_count = 0;
    for (int k = 0; k < int'(CYCLE_TICKS); k++) begin
      history_p[k] = '{0.0, 0.0};
      history_n[k] = '{0.0, 0.0};
    end
    plant_x = 0.14;
    vector_limit = 10.0;
    dv_d = 0.0;
    dv_q = 0.0;
    backstop = 1'b0;
    limited = 1'b0;
    sat = 1'b0;
    osr = 256;
  endtask

  // Advance the angle without a plant, for open-loop cases
  task automatic turn();
    theta = theta + omega * OMEGA_BASE * TS;
    if (theta > PI) theta = theta - 2.0 * PI;
  endtask

  // Reset the unit and the model
  task automatic reset_all(input int length);
    rst_n = 1'b0;
    start = 1'b0;
    apex = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    $fwrite(log_fd, "Z\n");
  endtask

  task automatic check_reset_state();
    if (regs != CC_REG_RESET) fail("register file differs from CC_REG_RESET");
    if (flags != '0) fail("flags set after reset");
    if (cc_exp.vref_p_valid || cc_exp.vref_n_valid || cc_exp.damp_valid || cc_exp.idq_valid
        || cc_exp.cut_valid || cc_exp.anchor_valid) begin
      fail("export valid after reset");
    end
    if (cc_exp.cut_d != '0 || cc_exp.cut_q != '0 || cc_exp.cut_d_act || cc_exp.cut_q_act
        || cc_exp.cut_ilim) begin
      fail("cut not zero after reset");
    end
    if (norm != '0) fail("normalised outputs not zero after reset");
  endtask

  // Cases
  task automatic case_reset();
    $display("cc: reset state");
    check_reset_state();

    $display("cc: first tick after reset");
    ig_d   = 0.4;
    ig_q   = -0.2;
    icap_q = 0.05;
    id_ref = 0.3;
    iq_ref = 0.1;
    build_bank();
    do_tick(1'b1);
    check_close("first tick xd+", to_real(regs[CC_R_XD_P]), ki_ts * (id_ref - 0.4), TOL);
    check_close("first tick xd-", to_real(regs[CC_R_XD_N]), model_x[2], 1.0e-6);

    $display("cc: reset in mid-tick, strobe in the first clock after it");
    do_tick(1'b1);
    reset_in_tick = 1'b1;
    do_tick(1'b1);
    reset_in_tick = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check_reset_state();
    model_reset();
    $fwrite(log_fd, "Z\n");
    rst_n = 1'b1;
    do_tick(1'b1);
    check_close("first tick xd+ after reset", to_real(regs[CC_R_XD_P]), ki_ts * (id_ref - 0.4),
                TOL);
    do_tick(1'b1);
  endtask

  task automatic case_transforms();
    real norm_expected;
    $display("cc: calibration, Clarke, both Park transforms and damping over angles and OSR");
    gain[0]   = 2.9;
    gain[1]   = 3.1;
    gain[2]   = 3.05;
    gain[3]   = 2.95;
    gain[4]   = 3.0;
    gain[5]   = 3.2;
    offset[0] = 0.01;
    offset[1] = -0.02;
    offset[2] = 0.003;
    offset[3] = -0.015;
    offset[4] = 0.0;
    offset[5] = 0.025;
    build_bank();
    for (int index = 0; index < 24; index++) begin
      osr = (index % 3 == 0) ? 200 : ((index % 3 == 1) ? 256 : 32);
      theta = -PI + 2.0 * PI * real'(index) / 24.0 + 0.01;
      ig_d = 0.8 * $cos(0.7 * index);
      ig_q = 0.6 * $sin(1.3 * index);
      ign_d = 0.3 * $sin(0.4 * index);
      ign_q = -0.2 * $cos(1.1 * index);
      icap_d = 0.05 * $sin(0.5 * index);
      icap_q = 0.07 * $cos(0.9 * index);
      omega = 0.95 + 0.01 * index;
      vp_d = 0.9 + 0.01 * index;
      vp_q = 0.02 * (index - 12);
      vn_d = 0.01 * (index - 12);
      vn_q = 0.1 - 0.005 * index;
      do_tick(1'b1);
      for (int ch = 0; ch < 6; ch++) begin
        norm_expected = real'(frame.raw[CH_IGA+ch]) * real'(frame.norm.mant)
            / (2.0 ** frame.norm.shift) * LSB;
        check_close($sformatf("normalised channel %0d", ch), to_real(norm[ch]), norm_expected, LSB);
        check_close($sformatf("calibrated channel %0d", ch), to_real(front[CC_R_IGA+ch]),
                    current[ch], 1.0e-4);
      end
    end
  endtask

  // Hold both sequences constant and let the DDSRF settle
  task automatic case_sequences();
    real mix[3][4];
    real truth[4];
    real low[4];
    real high[4];
    real seen;
    $display("cc: sequence separation by DDSRF decoupling");
    kp = 0.0;
    ki_ts = 0.0;
    kp_n = 0.0;
    ki_ts_n = 0.0;
    k_ff = 0.0;
    k_d = 0.0;
    build_bank();
    mix[0] = '{0.6, -0.3, 0.2, 0.1};
    mix[1] = '{0.0, 0.0, 0.4, -0.25};
    mix[2] = '{-0.7, 0.5, 0.0, 0.0};
    for (int set = 0; set < 3; set++) begin
      truth = mix[set];
      ig_d  = truth[0];
      ig_q  = truth[1];
      ign_d = truth[2];
      ign_q = truth[3];
      low   = '{10.0, 10.0, 10.0, 10.0};
      high  = '{-10.0, -10.0, -10.0, -10.0};
      for (int index = 0; index < 1000; index++) begin
        do_tick(1'b1);
        turn();
        if (index >= 800) begin
          for (int axis = 0; axis < 4; axis++) begin
            seen = to_real(regs[axis < 2 ? CC_R_ID_P + axis : CC_R_ID_N + axis - 2]);
            if (seen < low[axis]) low[axis] = seen;
            if (seen > high[axis]) high[axis] = seen;
          end
        end
      end
      $display(
          "cc: I+ (%5.2f, %5.2f) I- (%5.2f, %5.2f): decoupled within [%f, %f] [%f, %f] [%f, %f] [%f, %f]",
          truth[0], truth[1], truth[2], truth[3], low[0], high[0], low[1], high[1], low[2], high[2],
          low[3], high[3]);
      for (int axis = 0; axis < 4; axis++) begin
        if (high[axis] - low[axis] > 2.0e-3) fail($sformatf("axis %0d keeps a 2 omega ripple", axis));
        check_close($sformatf("set %0d decoupled axis %0d", set, axis), 0.5 * (low[axis] + high[axis]),
                    truth[axis], 2.0e-3);
        check_close($sformatf("set %0d filtered axis %0d", set, axis),
                    to_real(regs[CC_R_FILT_ID_P+axis]), truth[axis], 2.0e-3);
      end
    end
  endtask

  task automatic case_decoupling();
    real seen_d;
    real seen_q;
    real fd;
    real fq;
    $display("cc: omega L decoupling sign, positive frame");
    kp = 0.0;
    ki_ts = 0.0;
    kp_n = 0.0;
    ki_ts_n = 0.0;
    k_ff = 0.0;
    k_d = 0.0;
    build_bank();
    for (int index = 0; index < 4; index++) begin
      omega = (index < 2) ? 1.0 : 1.2;
      ig_d  = (index % 2 == 0) ? 0.5 : 0.0;
      ig_q  = (index % 2 == 0) ? 0.0 : 0.5;
      do_tick(1'b1);
      seen_d = to_real(cc_exp.vref_pd);
      seen_q = to_real(cc_exp.vref_pq);
      $display("cc: omega %4.2f id+ %4.2f iq+ %4.2f gives vref d+ %8.5f q+ %8.5f", omega, ig_d, ig_q,
               seen_d, seen_q);
      if (ig_d > 0.0 && !(seen_q > 0.0)) fail("q+ decoupling does not add omega L id+");
      if (ig_q > 0.0 && !(seen_d < 0.0)) fail("d+ decoupling does not subtract omega L iq+");
      check_close("d+ decoupling", seen_d, -x_dec * omega * model_i[1], 1.0e-4);
      check_close("q+ decoupling", seen_q, x_dec * omega * model_i[0], 1.0e-4);
    end

    $display("cc: omega L decoupling sign, negative frame, on the filtered currents");
    ig_d = 0.0;
    ig_q = 0.0;
    for (int index = 0; index < 4; index++) begin
      omega = (index < 2) ? 1.0 : 1.2;
      ign_d = (index % 2 == 0) ? 0.5 : 0.0;
      ign_q = (index % 2 == 0) ? 0.0 : 0.5;
      for (int settle = 0; settle < 500; settle++) begin
        do_tick(1'b1);
        turn();
      end
      fd = to_real(regs[CC_R_FILT_ID_N]);
      fq = to_real(regs[CC_R_FILT_IQ_N]);
      do_tick(1'b1);
      turn();
      seen_d = to_real(cc_exp.vref_nd);
      seen_q = to_real(cc_exp.vref_nq);
      $display("cc: omega %4.2f id- %4.2f iq- %4.2f gives vref d- %8.5f q- %8.5f", omega, ign_d,
               ign_q, seen_d, seen_q);
      if (ign_d > 0.0 && !(seen_q < 0.0)) fail("q- decoupling does not subtract omega L id-");
      if (ign_q > 0.0 && !(seen_d > 0.0)) fail("d- decoupling does not add omega L iq-");
      check_close("d- decoupling", seen_d, x_dec * omega * fq, 1.0e-4);
      check_close("q- decoupling", seen_q, -x_dec * omega * fd, 1.0e-4);
    end
  endtask

  // Closed-loop step of one sequence, the other held at zero
  task automatic closed_step(input bit negative, input real ref_d, input real ref_q);
    real peak;
    real seen[2];
    real other[2];
    real progress;
    real step_size;
    int  reach_tick;
    step_size = $sqrt(ref_d * ref_d + ref_q * ref_q);
    for (int index = 0; index < 20; index++) begin
      do_tick(1'b1);
      plant_step();
    end
    if (negative) set_outer(0.0, 0.0, ref_d, ref_q);
    else set_outer(ref_d, ref_q, 0.0, 0.0);
    peak = 0.0;
    reach_tick = -1;
    for (int index = 0; index < 700; index++) begin
      do_tick(1'b1);
      plant_step();
      seen = negative ? history_n[(history_count - 1) % int'(CYCLE_TICKS)]
                      : history_p[(history_count - 1) % int'(CYCLE_TICKS)];
      progress = (seen[0] * ref_d + seen[1] * ref_q) / (step_size * step_size);
      if (progress > peak) peak = progress;
      if (reach_tick < 0 && progress >= 0.9) reach_tick = index + 1;
    end
    seen = '{cycle_mean(negative, 0), cycle_mean(negative, 1)};
    other = '{cycle_mean(!negative, 0), cycle_mean(!negative, 1)};
    $display("cc: %0s step to (%f, %f): 90 %% after %0d ticks, peak %5.1f %%, settles at (%f, %f), other sequence (%f, %f)",
             negative ? "negative" : "positive", ref_d, ref_q, reach_tick, 100.0 * peak, seen[0],
             seen[1], other[0], other[1]);
    check_close("settled d", seen[0], ref_d, 0.02 * step_size);
    check_close("settled q", seen[1], ref_q, 0.02 * step_size);
    if (peak > 1.05) fail("overshoot above 5 % on the plant");
    if ($sqrt(other[0] ** 2 + other[1] ** 2) > 0.02 * step_size) begin
      fail("the other sequence kept more than 2 % of the step");
    end
  endtask

  task automatic case_step();
    $display("cc: positive-sequence reference step on an inductive plant, reset gains");
    kp = 1.0;
    ki_ts = 0.001;
    kp_n = 1.0;
    ki_ts_n = 0.001;
    k_d = 0.0;
    host_ref = 1'b0;
    set_outer(0.0, 0.0, 0.0, 0.0);
    build_bank();
    closed_step(1'b0, 0.8, -0.4);
  endtask

  task automatic case_nseq_step();
    $display("cc: negative-sequence reference step on an inductive plant, reset gains");
    kp = 1.0;
    ki_ts = 0.001;
    kp_n = 1.0;
    ki_ts_n = 0.001;
    k_d = 0.0;
    host_ref = 1'b0;
    set_outer(0.0, 0.0, 0.0, 0.0);
    build_bank();
    closed_step(1'b1, 0.3, 0.2);

    $display("cc: negative-sequence grid voltage with a zero reference");
    set_outer(0.0, 0.0, 0.0, 0.0);
    grid_nd = 0.2;
    grid_nq = -0.1;
    vn_d = 0.2;
    vn_q = -0.1;
    k_ff = 0.5;
    ki_ts_n = 0.004;
    build_bank();
    for (int index = 0; index < 1200; index++) begin
      do_tick(1'b1);
      plant_step();
    end
    $display("cc: I- settles at (%f, %f) against V- (%f, %f)", cycle_mean(1'b1, 0),
             cycle_mean(1'b1, 1), grid_nd, grid_nq);
    check_close("I- d with a zero reference", cycle_mean(1'b1, 0), 0.0, 0.01);
    check_close("I- q with a zero reference", cycle_mean(1'b1, 1), 0.0, 0.01);
  endtask

  task automatic check_integrators(input string label);
    check_close({label, " xd+"}, to_real(regs[CC_R_XD_P]), model_x[0], 5.0e-6);
    check_close({label, " xq+"}, to_real(regs[CC_R_XQ_P]), model_x[1], 5.0e-6);
    check_close({label, " xd-"}, to_real(regs[CC_R_XD_N]), model_x[2], 5.0e-6);
    check_close({label, " xq-"}, to_real(regs[CC_R_XQ_N]), model_x[3], 5.0e-6);
  endtask

  function automatic real integrator(input int axis);
    return to_real(regs[axis < 2 ? CC_R_XD_P + axis : (axis == 2 ? CC_R_XD_N : CC_R_XQ_N)]);
  endfunction

  // Independent preset value of one axis, rounded as the engine rounds it
  function automatic real preset_value(input int axis);
    real voltage[4];
    longint product;
    voltage = '{vp_d, vp_q, vn_d, vn_q};
    product = longint'(q_t'(q_word(voltage[axis]))) * longint'(coef_t'(coef_word(1.0 - k_ff, 14)));
    return clip(real'((product + 8192) >>> 14) * LSB, int_max);
  endfunction

  task automatic check_preset(input string label);
    for (int axis = 0; axis < 4; axis++) begin
      check_close($sformatf("%s integrator %0d", label, axis), integrator(axis),
                  preset_value(axis), 0.5 * LSB);
    end
  endtask

  // Integrators preset to (1 - k_ff) v-dq while run is low
  task automatic case_preset();
    real first_vd;
    real first_vq;
    $display("cc: integrators preset to (1 - k_ff) v-dq every tick while run is low");
    ki_ts  = 0.005;
    ki_ts_n = 0.005;
    k_ff   = 0.5;
    icap_d = 0.0;
    icap_q = 0.0;
    ig_d   = 0.02;
    ig_q   = 0.05;
    ign_d  = 0.03;
    ign_q  = -0.01;
    build_bank();

    // feedback of a stopped tick must be ignored at the release
    dv_d = -0.2;
    dv_q = 0.1;
    backstop = 1'b1;
    sat = 1'b1;
    for (int index = 0; index < 300; index++) begin
      vp_d = 0.95 + 0.1 * $sin(0.05 * index);
      vp_q = 0.05 * $cos(0.07 * index);
      vn_d = 0.1 * $sin(0.03 * index);
      vn_q = -0.08 + 0.02 * $cos(0.11 * index);
      if (index == 150) begin
        k_ff = 0.75;
        build_bank();
      end
      do_tick(1'b0);
      turn();
      check_preset($sformatf("tick %0d", tick));
    end
    $display("cc: preset xd+ %f xq+ %f xd- %f xq- %f for v+ (%f, %f) v- (%f, %f)", integrator(0),
             integrator(1), integrator(2), integrator(3), vp_d, vp_q, vn_d, vn_q);

    $display("cc: first tick with run high applies the grid voltage");
    do_tick(1'b1);
    turn();
    check_integrators("first tick");
    first_vd = to_real(cc_exp.vref_pd) - kp * model_e[0] + x_dec * omega * model_i[1];
    first_vq = to_real(cc_exp.vref_pq) - kp * model_e[1] - x_dec * omega * model_i[0];
    $display("cc: first vref+ less kp e and decoupling (%f, %f) against v+ (%f, %f)", first_vd,
             first_vq, vp_d, vp_q);
    check_close("first vref d+ at the grid voltage", first_vd, vp_d, 0.001);
    check_close("first vref q+ at the grid voltage", first_vq, vp_q, 0.001);
    check_close("first tick xd+ from the preset", integrator(0),
                preset_value(0) + ki_ts * model_e[0], 2.0e-5);
    check_close("first tick xd- from the preset", integrator(2),
                preset_value(2) + ki_ts_n * model_e[2], 2.0e-5);
    do_tick(1'b1);
    turn();
    check_integrators("second tick");

    $display("cc: run sampled at the frame strobe");
    dv_d = 0.0;
    dv_q = 0.0;
    backstop = 1'b0;
    sat = 1'b0;
    toggle_run = 1'b1;
    do_tick(1'b1);
    turn();
    toggle_run = 1'b0;
    check_integrators("run dropped mid-tick");
    do_tick(1'b0);
    turn();
    check_preset("stopped again");
    toggle_run = 1'b1;
    do_tick(1'b0);
    turn();
    toggle_run = 1'b0;
    check_preset("run raised mid-tick");
  endtask

  // Compare backstop on both frames, radial backstop on the negative frame
  task automatic case_backstop();
    q_t held[4];
    q_t previous[4];
    $display("cc: compare backstop held, integrators of both frames frozen while pushing");
    kp = 0.5;
    ki_ts = 0.01;
    kp_n = 0.5;
    ki_ts_n = 0.01;
    host_ref = 1'b1;
    id_ref = 0.5;
    iq_ref = -0.5;
    id_n_ref = 0.3;
    iq_n_ref = -0.3;
    build_bank();
    do_tick(1'b1);
    sat = 1'b1;
    do_tick(1'b1);
    held = '{regs[CC_R_XD_P], regs[CC_R_XQ_P], regs[CC_R_XD_N], regs[CC_R_XQ_N]};
    for (int index = 0; index < 50; index++) begin
      do_tick(1'b1);
      if (regs[CC_R_XD_P] != held[0] || regs[CC_R_XQ_P] != held[1] || regs[CC_R_XD_N] != held[2]
          || regs[CC_R_XQ_N] != held[3]) begin
        fail($sformatf("integrator moved against the backstop in tick %0d", tick));
      end
    end

    $display("cc: unwinding under the backstop when the error reverses");
    id_ref = -0.5;
    iq_ref = 0.5;
    id_n_ref = -0.3;
    iq_n_ref = 0.3;
    build_bank();
    for (int index = 0; index < 20; index++) do_tick(1'b1);
    if (!(regs[CC_R_XD_P] < held[0]) || !(regs[CC_R_XQ_P] > held[1])
        || !(regs[CC_R_XD_N] < held[2]) || !(regs[CC_R_XQ_N] > held[3])) begin
      fail("integrators did not unwind");
    end
    sat = 1'b0;

    $display("cc: radial backstop holds the negative frame only");
    do_tick(1'b1);
    backstop = 1'b1;
    for (int index = 0; index < 30; index++) begin
      previous = '{regs[CC_R_XD_P], regs[CC_R_XQ_P], regs[CC_R_XD_N], regs[CC_R_XQ_N]};
      do_tick(1'b1);
      if (regs[CC_R_XD_N] != previous[2] || regs[CC_R_XQ_N] != previous[3]) begin
        fail($sformatf("negative integrator moved after the radial backstop in tick %0d", tick));
      end
      if (regs[CC_R_XD_P] == previous[0] || regs[CC_R_XQ_P] == previous[1]) begin
        fail($sformatf("positive integrator held by the radial backstop in tick %0d", tick));
      end
    end
    backstop = 1'b0;
    previous = '{regs[CC_R_XD_P], regs[CC_R_XQ_P], regs[CC_R_XD_N], regs[CC_R_XQ_N]};
    do_tick(1'b1);
    if (regs[CC_R_XD_N] == previous[2] || regs[CC_R_XQ_N] == previous[3]) begin
      fail("negative integrator still held after the radial backstop cleared");
    end

    $display("cc: integrator clamp");
    id_ref  = 1.0;
    iq_ref  = -1.0;
    id_n_ref = 1.0;
    iq_n_ref = -1.0;
    ki_ts   = 0.2;
    ki_ts_n = 0.2;
    int_max = 0.75;
    build_bank();
    for (int index = 0; index < 60; index++) do_tick(1'b1);
    if (regs[CC_R_XD_P] != q_t'(q_word(int_max))) fail("xd+ not at its clamp");
    if (regs[CC_R_XQ_P] != ~q_t'(q_word(int_max))) fail("xq+ not at its low clamp");
    if (regs[CC_R_XD_N] != q_t'(q_word(int_max))) fail("xd- not at its clamp");
    if (regs[CC_R_XQ_N] != ~q_t'(q_word(int_max))) fail("xq- not at its low clamp");
  endtask

  // Back-calculation against the per-axis differences of imb_mod
  task automatic case_tracking();
    real x_before[4];
    real expected;
    real gain_i[4];
    real track[4];
    real dv_set[6][2];
    real peak;
    int  limited_ticks;
    $display("cc: tracking term against fixed differences in both axes");
    kp = 0.5;
    ki_ts = 0.01;
    kp_n = 0.5;
    ki_ts_n = 0.01;
    host_ref = 1'b1;
    id_ref = 0.4;
    iq_ref = -0.3;
    id_n_ref = 0.2;
    iq_n_ref = 0.1;
    ig_d = 0.1;
    ign_q = -0.1;
    build_bank();
    gain_i = '{ki_ts, ki_ts, ki_ts_n, ki_ts_n};
    dv_set = '{'{-0.3, 0.0}, '{0.0, 0.25}, '{-0.1, -0.2}, '{0.15, 0.05}, '{-0.6, 0.4}, '{0.0, 0.0}};
    for (int index = 0; index < 4; index++) do_tick(1'b1);
    for (int index = 0; index < 6; index++) begin
      dv_d = dv_set[index][0];
      dv_q = dv_set[index][1];
      x_before = '{integrator(0), integrator(1), integrator(2), integrator(3)};
      do_tick(1'b1);
      track = '{dv_d, dv_q, 0.0, 0.0};
      for (int axis = 0; axis < 4; axis++) begin
        expected = x_before[axis] + gain_i[axis] * model_e[axis] + k_track * track[axis];
        check_close($sformatf("dv (%5.2f, %5.2f) axis %0d integrator", dv_d, dv_q, axis),
                    integrator(axis), expected, 2.0e-5);
      end
    end
    dv_d = 0.0;
    dv_q = 0.0;

    $display("cc: step into the vector limit with the reset gains, and recovery");
    model_reset();
    reset_all(4);
    plant_reset();
    default_bank();
    kp = coef_value(CC_BANK_RESET[CC_K_KP], 14);
    ki_ts = coef_value(CC_BANK_RESET[CC_K_KI_TS], 18);
    kp_n = coef_value(CC_BANK_RESET[CC_K_KP_N], 14);
    ki_ts_n = coef_value(CC_BANK_RESET[CC_K_KI_TS_N], 18);
    k_track = coef_value(CC_BANK_RESET[CC_K_TRACK], 14);
    k_d = 0.0;
    vector_limit = 1.005;
    host_ref = 1'b1;
    build_bank();
    for (int index = 0; index < 20; index++) begin
      do_tick(1'b1);
      plant_step();
    end
    iq_ref = -0.8;
    build_bank();
    peak = 0.0;
    limited_ticks = 0;
    for (int index = 0; index < 300; index++) begin
      do_tick(1'b1);
      plant_step();
      if (limited) limited_ticks++;
      for (int axis = 0; axis < 4; axis++) begin
        if (abs_real(model_x[axis]) > peak) peak = abs_real(model_x[axis]);
      end
    end
    $display("cc: at the limit id+ %f iq+ %f, dv (%f, %f), limited in %0d of 300 ticks, integrators within %f pu",
             cycle_mean(1'b0, 0), cycle_mean(1'b0, 1), dv_d, dv_q, limited_ticks, peak);
    if (!limited) fail("the step did not hold the vector limit");
    if (peak > int_max) fail("integrator beyond int_max");

    $display("cc: limit raised, recovery");
    vector_limit = 10.0;
    peak = 0.0;
    for (int index = 0; index < 400; index++) begin
      do_tick(1'b1);
      plant_step();
      if (-ig_q > peak) peak = -ig_q;
    end
    $display("cc: iq+ settles at %f, peak %f", cycle_mean(1'b0, 1), -peak);
    check_close("recovered iq+", cycle_mean(1'b0, 1), iq_ref, 0.02);
    if (peak > -iq_ref * 1.05) fail("overshoot above 5 % after the limit");
    if (limited) fail("still limited at the end");
  endtask

  // Commit of a new k_ff: move by (old - new) v-dq in the first tick after it
  task automatic commit_k_ff(input real value, input bit run_tick, input string label);
    real x_before[4];
    real v_before[4];
    real old_k_ff;
    real voltage[4];
    real expected;
    real gain_i[4];
    gain_i = '{ki_ts, ki_ts, ki_ts_n, ki_ts_n};
    voltage = '{to_real(q_t'(q_word(vp_d))), to_real(q_t'(q_word(vp_q))),
                to_real(q_t'(q_word(vn_d))), to_real(q_t'(q_word(vn_q)))};
    x_before = '{integrator(0), integrator(1), integrator(2), integrator(3)};
    v_before = '{to_real(cc_exp.vref_pd), to_real(cc_exp.vref_pq), to_real(cc_exp.vref_nd),
                 to_real(cc_exp.vref_nq)};
    old_k_ff = k_ff;
    k_ff = value;
    build_bank();
    do_tick(run_tick);
    turn();
    $display("cc: %s, k_ff %4.2f to %4.2f: vref+ (%f, %f) to (%f, %f), xd+ %f to %f", label,
             old_k_ff, k_ff, v_before[0], v_before[1], to_real(cc_exp.vref_pd),
             to_real(cc_exp.vref_pq), x_before[0], integrator(0));
    for (int axis = 0; axis < 4; axis++) begin
      if (run_tick) begin
        expected = x_before[axis] + (old_k_ff - k_ff) * voltage[axis] + gain_i[axis] * model_e[axis];
        check_close($sformatf("%s integrator %0d", label, axis), integrator(axis), expected, 2.0e-5);
      end else begin
        check_close($sformatf("%s integrator %0d", label, axis), integrator(axis),
                    preset_value(axis), 0.5 * LSB);
      end
    end
  endtask

  // Request of the last tick and its change from the tick before
  real request_last[4];
  real request_step[4];

  task automatic note_request();
    real seen[4];
    seen = '{to_real(cc_exp.vref_pd), to_real(cc_exp.vref_pq), to_real(cc_exp.vref_nd),
             to_real(cc_exp.vref_nq)};
    for (int axis = 0; axis < 4; axis++) request_step[axis] = seen[axis] - request_last[axis];
    request_last = seen;
  endtask

  task automatic case_gain();
    real step_before[4];
    $display("cc: bumpless k_ff change");
    kp = 0.5;
    ki_ts = 0.002;
    kp_n = 0.5;
    ki_ts_n = 0.002;
    k_ff = 0.5;
    host_ref = 1'b1;
    id_ref = 0.2;
    iq_ref = -0.6;
    id_n_ref = 0.05;
    iq_n_ref = 0.0;
    ig_d = 0.2;
    ig_q = -0.6;
    ign_d = 0.05;
    vp_d = 1.0;
    vp_q = 0.02;
    vn_d = 0.12;
    vn_q = -0.05;
    build_bank();
    for (int index = 0; index < 20; index++) begin
      do_tick(1'b0);
      turn();
    end
    for (int index = 0; index < 300; index++) begin
      do_tick(1'b1);
      turn();
      note_request();
    end

    // the request keeps moving by its slow drift and takes no step
    for (int pass = 0; pass < 2; pass++) begin
      step_before = request_step;
      commit_k_ff(pass == 0 ? 1.0 : 0.5, 1'b1, "commit while running");
      note_request();
      for (int axis = 0; axis < 4; axis++) begin
        check_close($sformatf("request step of axis %0d at the commit", axis), request_step[axis],
                    step_before[axis], 1.0e-4);
      end
      step_before = request_step;
      do_tick(1'b1);
      turn();
      note_request();
      check_integrators("tick after the commit");
      for (int axis = 0; axis < 4; axis++) begin
        check_close($sformatf("request step of axis %0d after the commit", axis),
                    request_step[axis], step_before[axis], 1.0e-4);
      end
    end

    $display("cc: trip in the tick of a commit");
    commit_k_ff(0.8, 1'b0, "commit with a trip");
    do_tick(1'b0);
    turn();
    check_preset("tick after the tripped commit");

    $display("cc: gates enabled in the first tick after a commit");
    commit_k_ff(0.6, 1'b1, "commit at enable");
    check_close("enabled xd+ at (1 - new k_ff) v", integrator(0),
                (1.0 - k_ff) * vp_d + ki_ts * model_e[0], 2.0e-5);
    check_close("enabled xd- at (1 - new k_ff) v", integrator(2),
                (1.0 - k_ff) * vn_d + ki_ts_n * model_e[2], 2.0e-5);

    $display("cc: commit that keeps k_ff");
    commit_k_ff(0.6, 1'b1, "same k_ff");
  endtask

  // Reference source: imb_outer by default, the bank with host_ref
  task automatic case_refs();
    $display("cc: references from imb_outer and from the bank");
    kp = 0.5;
    ki_ts = 0.01;
    kp_n = 0.5;
    ki_ts_n = 0.01;
    id_ref = 0.3;
    iq_ref = -0.2;
    id_n_ref = 0.1;
    iq_n_ref = 0.05;
    build_bank();
    set_outer(-0.4, 0.25, -0.15, 0.2);
    for (int index = 0; index < 12; index++) begin
      host_ref = (index % 3 == 1);
      do_tick(1'b1);
      turn();
      check_close("ed+ from the selected source", to_real(regs[CC_R_ED_P]), model_e[0], TOL);
      check_close("eq+ from the selected source", to_real(regs[CC_R_EQ_P]), model_e[1], TOL);
    end

    $display("cc: source sampled at the frame strobe");
    host_ref = 1'b0;
    toggle_host = 1'b1;
    for (int index = 0; index < 6; index++) begin
      do_tick(1'b1);
      turn();
    end
    toggle_host = 1'b0;
  endtask

  // Feasible-reference cut on host references, open loop
  task automatic case_cut();
    int seen_none;
    int seen_voltage;
    real vn_filt_before;
    int seen_current;
    int seen_ilim;
    real worst;
    real refs[8][4] = '{
        '{0.5, -0.3, 0.0, 0.0}, '{1.2, 0.0, 0.0, 0.0}, '{0.0, -1.0, 0.0, 0.0},
        '{-0.9, 0.6, 0.2, -0.1}, '{0.3, 0.4, 0.3, 0.2}, '{1.6, 1.6, 0.0, 0.0},
        '{0.0, 0.0, 0.0, 0.0}, '{-0.2, -1.4, 0.4, 0.0}};
    real limits[6][2] = '{'{4.0, 4.0}, '{4.0, 0.9}, '{1.1, 4.0}, '{0.95, 1.2}, '{0.6, 1.0},
                          '{0.2, 1.5}};
    $display("cc: cut of the positive references against the law, host references");
    host_ref = 1'b1;
    seen_none = 0;
    seen_voltage = 0;
    seen_current = 0;
    seen_ilim = 0;
    worst = 0.0;
    vp_d = 1.0;
    vp_q = 0.05;
    vn_d = 0.08;
    vn_q = -0.03;
    omega = 1.0;
    for (int l = 0; l < 6; l++) begin
      for (int r = 0; r < 8; r++) begin
        vlim = limits[l][0];
        imax = limits[l][1];
        id_ref = refs[r][0];
        iq_ref = refs[r][1];
        id_n_ref = refs[r][2];
        iq_n_ref = refs[r][3];
        build_bank();
        for (int k = 0; k < 3; k++) begin
          do_tick(1'b1);
          turn();
          worst = max_real(worst, abs_real(to_real(cc_exp.cut_d) - model_cut[0]));
          worst = max_real(worst, abs_real(to_real(cc_exp.cut_q) - model_cut[1]));
        end
        if (l == 0 && r < 5 && (cc_exp.cut_d != '0 || cc_exp.cut_q != '0)) begin
          fail($sformatf("feasible reference %0d cut by %f, %f", r, to_real(cc_exp.cut_d),
                         to_real(cc_exp.cut_q)));
        end
        if (!model_volt_cut && !model_cur_cut) seen_none++;
        if (model_volt_cut && !model_cur_cut) seen_voltage++;
        if (model_cur_cut && !model_volt_cut) seen_current++;
        if (cc_exp.cut_ilim) seen_ilim++;
      end
    end
    $display("cc: untouched %0d, voltage cut %0d, current bound alone %0d, cut_ilim %0d",
             seen_none, seen_voltage, seen_current, seen_ilim);
    $display("cc: largest difference of the cut from the law %.2e pu (bound %.0e)", worst,
             CUT_TOL);
    if (seen_none == 0 || seen_voltage == 0 || seen_current == 0 || seen_ilim == 0) begin
      fail("a case of the cut was not reached");
    end
    check_close("link hold", to_real(regs[CC_R_LINK_HOLD]), model_hold, TOL);
    check_close("damping filter", to_real(regs[CC_R_DAMP_HOLD]), model_damp_filt, TOL);

    $display("cc: grid impedance committed alone, shares of imb_mod, a stop and the hold");
    vlim = 1.04;
    imax = 1.5;
    id_ref = 0.7;
    iq_ref = -0.6;
    id_n_ref = 0.0;
    iq_n_ref = 0.0;
    build_bank();
    seen_voltage = 0;
    for (int k = 0; k < 3; k++) begin
      do_tick(1'b0);
      turn();
    end
    check_close("link hold after a stop", to_real(regs[CC_R_LINK_HOLD]), to_real(vlim_word), 0.0);
    for (int k = 0; k < 6; k++) begin
      do_tick(1'b1);
      turn();
      if (model_volt_cut) seen_voltage++;
    end
    r_g = 0.02;
    x_g = 0.3;
    build_bank();
    do_tick(1'b1);
    turn();
    if (model_volt_cut) seen_voltage++;
    $display("cc: first tick after the commit of Z_g, cut (%f, %f), law (%f, %f)",
             to_real(cc_exp.cut_d), to_real(cc_exp.cut_q), model_cut[0], model_cut[1]);
    vn_share = 0.1;
    vn_d = 0.08;
    vn_q = -0.06;
    damp_share = 0.06;
    vn_filt_before = model_vn_filt;
    for (int k = 0; k < 8; k++) begin
      do_tick(1'b1);
      turn();
      if (model_volt_cut) seen_voltage++;
    end
    check_close("damping filter rising", to_real(regs[CC_R_DAMP_HOLD]), model_damp_filt, TOL);
    if (model_damp_filt > 0.5 * damp_share) fail("damping filter rose at once");
    check_close("filter of |v-dq|", to_real(regs[CC_R_VN_FILT]), model_vn_filt, TOL);
    if (model_vn_filt - vn_filt_before > 0.5 * (0.1 - vn_filt_before)) begin
      fail("filter of |v-dq| rose at once");
    end
    damp_share = 0.0;
    vlim = 0.98;
    for (int k = 0; k < 12; k++) begin
      do_tick(1'b1);
      turn();
      if (model_volt_cut) seen_voltage++;
    end
    check_close("damping filter falling", to_real(regs[CC_R_DAMP_HOLD]), model_damp_filt, TOL);
    if (model_damp_filt < 0.005) fail("damping filter fell at once");
    check_close("link hold falling", to_real(regs[CC_R_LINK_HOLD]), 0.98, TOL);
    vlim = 1.04;
    for (int k = 0; k < 4; k++) begin
      do_tick(1'b1);
      turn();
    end
    check_close("link hold rising", to_real(regs[CC_R_LINK_HOLD]), model_hold, TOL);
    if (model_hold < 1.04 - HOLD_BAND - 1.0e-6) fail("link hold below its band");
    if (model_hold > 1.04 - HOLD_BAND + 4.0 * HOLD_RISE + 1.0e-6) begin
      fail("link hold rose faster than its slope");
    end
    if (seen_voltage == 0) fail("no voltage cut with the grid impedance");
    r_g = 0.0;
    x_g = 0.0;
    vn_share = 0.0;
    vn_d = 0.0;
    vn_q = 0.0;
    build_bank();
  endtask

  // Dump the compiled table for the document check
  task automatic dump_table();
    int table_fd;
    table_fd = $fopen("cc_table.log", "w");
    for (int k = 0; k < int'(CC_N_STEPS); k++) $fwrite(table_fd, "S %0d %016h\n", k, CC_TABLE[k]);
    for (int k = 0; k < int'(CC_CUT_N_STEPS); k++) begin
      $fwrite(table_fd, "U %0d %016h\n", k, CC_CUT_TABLE[k]);
    end
    for (int word = 0; word < int'(CC_BANK_WORDS); word++) begin
      $fwrite(table_fd, "K %0d %08h %08h\n", word, CC_BANK_RESET[word], CC_BANK_WMASK[word]);
    end
    $fwrite(table_fd, "N %0d\n", CC_N_REGS);
    for (int r = 0; r < int'(CC_N_REGS); r++) begin
      $fwrite(table_fd, "Z %0d %08h\n", r, CC_REG_RESET[r]);
    end
    $fclose(table_fd);
  endtask

  // Fundamental capacitor current of both sequences, matched to the grid voltage
  task automatic set_fundamental_capacitor();
    icap_d  = -omega * c_f * vp_q;
    icap_q  = omega * c_f * vp_d;
    icapn_d = omega * c_f * vn_q;
    icapn_q = -omega * c_f * vn_d;
  endtask

  task automatic case_damping();
    real resonance_alpha;
    real resonance_beta;
    real worst;
    $display("cc: damping of a fundamental capacitor current in both sequences");
    k_d = 1.5;
    build_bank();
    for (int index = 0; index < 40; index++) begin
      theta = -PI + 2.0 * PI * real'(index) / 40.0 + 0.02;
      omega = 0.96 + 0.002 * index;
      vp_d  = 0.9 + 0.005 * index;
      vp_q  = 0.1 - 0.004 * index;
      vn_d  = 0.2 * $cos(0.3 * index);
      vn_q  = 0.15 * $sin(0.7 * index);
      ig_d  = 0.5;
      ig_q  = -0.3;
      ign_d = 0.1;
      ign_q = 0.05;
      set_fundamental_capacitor();
      if (index == 0) worst = 0.0;

      // A k_d commit must leave the fundamental out as well
      if (index == 20) begin
        k_d = 3.0;
        build_bank();
      end
      do_tick(1'b1);
      if (abs_real(to_real(cc_exp.damp_alpha)) > 2.0e-5 || abs_real(to_real(cc_exp.damp_beta)) > 2.0e-5)
      begin
        fail($sformatf("tick %0d: damping of the fundamental (%g, %g) pu", tick - 1,
                       to_real(cc_exp.damp_alpha), to_real(cc_exp.damp_beta)));
      end
      worst = max_real(worst, abs_real(to_real(cc_exp.damp_alpha)));
      worst = max_real(worst, abs_real(to_real(cc_exp.damp_beta)));
    end
    $display("cc: largest damping component of a fundamental capacitor current %.2e pu", worst);
    worst = 0.0;

    $display("cc: a resonance-frequency component passes in both directions of rotation");
    k_d = 1.5;
    build_bank();
    res_omega = 2.0 * PI * 1100.0 * TS;
    for (int index = 0; index < 40; index++) begin
      theta = -PI + 2.0 * PI * real'(index) / 40.0 + 0.05;
      vn_d = 0.25 * $cos(0.5 * index);
      vn_q = -0.1;
      set_fundamental_capacitor();
      res_angle = res_omega * index;
      res_p = (index < 20) ? 0.04 : 0.0;
      res_n = (index < 10 || index >= 20) ? 0.03 : 0.0;
      do_tick(1'b1);
      resonance_alpha = (res_p + res_n) * $cos(res_angle);
      resonance_beta = (res_p - res_n) * $sin(res_angle);
      check_close($sformatf("tick %0d resonance in damping alpha", tick - 1),
                  to_real(cc_exp.damp_alpha), -k_d * resonance_alpha, 5.0e-5);
      check_close($sformatf("tick %0d resonance in damping beta", tick - 1),
                  to_real(cc_exp.damp_beta), -k_d * resonance_beta, 5.0e-5);
      worst = max_real(worst, abs_real(to_real(cc_exp.damp_alpha) + k_d * resonance_alpha));
      worst = max_real(worst, abs_real(to_real(cc_exp.damp_beta) + k_d * resonance_beta));
    end
    $display("cc: largest difference from minus k_d times the resonance component %.2e pu", worst);
  endtask

  task automatic case_bases();
    real difference;
    $display("cc: negative-sequence base is the output without kp_n times the filtered error");
    kp_n = 1.25;
    ki_ts_n = 0.0015;
    k_ff = 0.5;
    id_n_ref = 0.2;
    iq_n_ref = -0.15;
    build_bank();
    for (int index = 0; index < 60; index++) begin
      ig_d  = 0.3;
      ign_d = 0.05 * $sin(0.2 * index);
      ign_q = 0.04 * $cos(0.3 * index);
      vn_d  = 0.1;
      vn_q  = -0.08;
      do_tick(1'b1);
      turn();
      difference = to_real(cc_exp.vref_nd) - to_real(cc_exp.vbase_nd);
      check_close($sformatf("tick %0d d- proportional term", tick - 1), difference,
                  kp_n * to_real(regs[CC_R_EF_D_N]), 2.0 * LSB);
      difference = to_real(cc_exp.vref_nq) - to_real(cc_exp.vbase_nq);
      check_close($sformatf("tick %0d q- proportional term", tick - 1), difference,
                  kp_n * to_real(regs[CC_R_EF_Q_N]), 2.0 * LSB);
    end

    $display("cc: negative-sequence base at the output clamp");
    out_max = 0.3;
    k_ff = 1.0;
    id_n_ref = -1.0;
    iq_n_ref = 1.0;
    build_bank();
    vn_d = 0.6;
    vn_q = -0.6;
    for (int index = 0; index < 5; index++) begin
      do_tick(1'b1);
      turn();
      if (cc_exp.vbase_nd != q_t'(q_word(out_max))) fail("base d- not at its high clamp");
      if (cc_exp.vbase_nq != ~q_t'(q_word(out_max))) fail("base q- not at its low clamp");
    end
  endtask

  // Run the selected case
  string test_case;
  int    seed;

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("cc: case %s, seed %0d", test_case, seed);
    $fflush();
    $system("date +'cc: wall clock at start %T'");
    errors = 0;
    tick = 0;
    toggle_run = 1'b0;
    toggle_host = 1'b0;
    reset_in_tick = 1'b0;
    check_model = 1'b1;
    apex = 1'b0;
    vn_share = 0.0;
    damp_share = 0.0;
    run = 1'b0;
    host_ref = 1'b1;
    frame = '0;
    sync_exp = '0;
    mod_exp = '0;
    set_outer(0.0, 0.0, 0.0, 0.0);
    vlim = 4.0;
    imax = 4.0;
    vlim_word = '0;
    vlim_valid = 1'b0;
    imax_word = '0;
    log_fd = $fopen("cc_ticks.log", "w");
    dump_table();
    default_bank();
    plant_reset();
    build_bank();
    reset_all(4);

    case (test_case)
      "reset": case_reset();
      "transforms": case_transforms();
      "sequences": case_sequences();
      "decoupling": case_decoupling();
      "step": case_step();
      "nseq_step": case_nseq_step();
      "preset": case_preset();
      "backstop": case_backstop();
      "tracking": case_tracking();
      "gain": case_gain();
      "refs": case_refs();
      "damping": case_damping();
      "bases": case_bases();
      "cut": case_cut();
      default: fail($sformatf("unknown case %s", test_case));
    endcase

    repeat (4) @(negedge clk);
    $fclose(log_fd);
    $display("cc: %0d ticks, %0d clocks simulated", tick, clocks);
    $fflush();
    $system("date +'cc: wall clock at end %T'");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
