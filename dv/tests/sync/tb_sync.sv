// Grid synchronisation unit test
module tb_sync;
  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;

  import "DPI-C" function real wall_seconds();

  localparam int TICK_CLOCKS = 320;
  localparam int MAX_CLOCKS = 8_000_000;
  localparam real TS = 62.5e-6;
  localparam real F_BASE = 50.0;
  localparam real PI = 3.141592653589793;
  localparam real Q_SCALE = 1048576.0;
  localparam real TRIG_SCALE = 65536.0;

  // Tolerances of one tick of the unit against the float model
  localparam real TOL_CAL = 2.0e-5;
  localparam real TOL_STEP = 2.0e-5;
  localparam real TOL_TRIG = 2.0e-5;
  localparam int TOL_FLAG_TICKS = 5;

  // Tolerances against the true grid once locked
  localparam real TOL_GRID_V = 1.0e-3;
  localparam real TOL_GRID_OMEGA = 5.0e-5;
  localparam real TOL_GRID_OMEGA_MEAN = 1.0e-5;
  localparam real TOL_GRID_THETA = 2.0e-5;

  logic clk;
  logic rst_n;
  logic start;
  logic run;
  frame_t frame;
  sync_coef_t coef;
  logic cordic_req;
  cordic_mode_e cordic_mode;
  q_t cordic_x;
  q_t cordic_y;
  q_t cordic_z;
  logic cordic_valid;
  cordic_owner_e cordic_owner;
  q_t cordic_rx;
  q_t cordic_ry;
  q_t cordic_rz;
  sync_exp_t exp_out;
  sync_flags_t flags;
  q_t [2:0] norm;
  q_t norm_spare;
  logic done;

  imb_sync u_sync (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_frame(frame),
      .i_run(run),
      .i_coef(coef),
      .o_cordic_req(cordic_req),
      .o_cordic_mode(cordic_mode),
      .o_cordic_x(cordic_x),
      .o_cordic_y(cordic_y),
      .o_cordic_z(cordic_z),
      .i_cordic_valid(cordic_valid),
      .i_cordic_owner(cordic_owner),
      .i_cordic_x(cordic_rx),
      .i_cordic_y(cordic_ry),
      .i_cordic_z(cordic_rz),
      .o_exp(exp_out),
      .o_flags(flags),
      .o_norm(norm),
      .o_norm_spare(norm_spare),
      .o_done(done)
  );

  imb_cordic u_cordic (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_req(cordic_req),
      .i_owner(OWN_SYNC),
      .i_mode(cordic_mode),
      .i_x(cordic_x),
      .i_y(cordic_y),
      .i_z(cordic_z),
      .o_valid(cordic_valid),
      .o_owner(cordic_owner),
      .o_x(cordic_rx),
      .o_y(cordic_ry),
      .o_z(cordic_rz)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stop a run that hangs
  longint unsigned clocks = 0;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog after %0d clocks", clocks);
      $fatal(1, "watchdog");
    end
  end

  // Count failures and report them
  int errors = 0;
  int tick = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR tick %0d: %s", tick, msg);
  endtask

  function automatic real q2r(q_t value);
    return real'(value) / Q_SCALE;
  endfunction

  // Integrator and theta keep 28 fraction bits
  function automatic real fine2r(q_t value);
    return real'(value) / 268435456.0;
  endfunction

  function automatic real wrap_turns(real value);
    real w;
    w = value - $floor(value + 0.5);
    return w;
  endfunction

  function automatic real abs_r(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic check_near(string what, real got, real want, real tol);
    if (abs_r(got - want) > tol) begin
      fail($sformatf("%s is %0.7f, expected %0.7f (tolerance %0.1e)", what, got, want, tol));
    end
  endtask

  function automatic real unit_random();
    return real'($urandom) / 4294967296.0;
  endfunction

  // Grid model: positive sequence angle and a negative sequence at a fixed offset
  real grid_angle;
  real grid_freq;
  real vp_amp;
  real vn_amp;
  real vn_offset;
  int osr;
  real ofs_norm[3];
  real gain_word[3];

  function automatic real phase_voltage(int p, real angle);
    real shift;
    shift = 2.0 * PI / 3.0 * real'(p);
    return vp_amp * $cos(angle - shift) + vn_amp * $cos(angle + vn_offset + shift);
  endfunction

  // Float model of the unit, written from the specification
  typedef struct {
    real alpha_p;
    real beta_p;
    real x1a;
    real x2a;
    real x1b;
    real x2b;
    real omega;
    real integ;
    real theta;
    int  good_cnt;
    int  bad_cnt;
    bit  locked;
    bit  los;
  } mstate_t;

  typedef struct {
    real vpd;
    real vpq;
    real vnd;
    real vnq;
    real err;
    real vp_mag;
    real vn_mag;
    real trial;
    real theta_mod;
    bit  clamp;
    bit  pj;
  } mout_t;

  function automatic mstate_t model_reset_state();
    mstate_t m;
    m.alpha_p = 0.0;
    m.beta_p = 0.0;
    m.x1a = 0.0;
    m.x2a = 0.0;
    m.x1b = 0.0;
    m.x2b = 0.0;
    m.omega = 1.0;
    m.integ = 1.0;
    m.theta = 0.0;
    m.good_cnt = 0;
    m.bad_cnt = 0;
    m.locked = 0;
    m.los = 0;
    return m;
  endfunction

  function automatic real clamp_r(real value, real lo, real hi);
    return (value > hi) ? hi : (value < lo) ? lo : value;
  endfunction

  task automatic model_step(inout mstate_t m, output mout_t o, input real va, input real vb,
                            input real vc);
    real w, k, kp, ki, lo, hi, ua, ub, pa, pb, vpa, vpb, vna, vnb, c, sn, step_turns;
    bit good, bad;
    w = m.omega * 2.0 * PI * F_BASE * TS;
    k = real'(coef.dsogi_k) / 16384.0;
    kp = real'(coef.kp) / 16384.0;
    ki = real'(coef.ki) / 4194304.0;
    lo = q2r(coef.freq_lo);
    hi = q2r(coef.freq_hi);
    step_turns = F_BASE * TS;
    c = $cos(2.0 * PI * m.theta);
    sn = $sin(2.0 * PI * m.theta);

    // DSOGI on the previous sample
    ua = k * (m.alpha_p - m.x1a) - m.x2a - w / 2.0 * m.alpha_p;
    ub = k * (m.beta_p - m.x1b) - m.x2b - w / 2.0 * m.beta_p;
    pa = m.x2a + w / 2.0 * m.x1a;
    pb = m.x2b + w / 2.0 * m.x1b;
    m.x1a = m.x1a + w * ua;
    m.x1b = m.x1b + w * ub;
    m.x2a = pa + w / 2.0 * m.x1a;
    m.x2b = pb + w / 2.0 * m.x1b;
    m.alpha_p = (2.0 * va - vb - vc) / 3.0;
    m.beta_p = (vb - vc) / $sqrt(3.0);

    // Sequences and Park
    vpa = 0.5 * (m.x1a - m.x2b);
    vpb = 0.5 * (m.x2a + m.x1b);
    vna = 0.5 * (m.x1a + m.x2b);
    vnb = 0.5 * (m.x1b - m.x2a);
    o.vpd = vpa * c + vpb * sn;
    o.vpq = -vpa * sn + vpb * c;
    o.vnd = vna * c - vnb * sn;
    o.vnq = vna * sn + vnb * c;
    o.vp_mag = $sqrt(o.vpd * o.vpd + o.vpq * o.vpq);
    o.err = (o.vp_mag < q2r(coef.v_min)) ? 0.0 : $atan2(o.vpq, o.vpd) / (2.0 * PI);
    o.vn_mag = $sqrt(o.vnd * o.vnd + o.vnq * o.vnq);

    // PLL with clamp and integrator hold
    o.trial = m.integ + (kp + ki) * o.err;
    o.clamp = (o.trial > hi) || (o.trial < lo);
    m.omega = clamp_r(o.trial, lo, hi);
    if (!o.clamp) m.integ = clamp_r(m.integ + ki * o.err, lo, hi);

    // Prediction and modulation angle
    m.theta = wrap_turns(m.theta + m.omega * step_turns);
    o.theta_mod = wrap_turns(m.theta + 1.5 * m.omega * step_turns);

    // Flags
    good = (abs_r(o.err) <= q2r(coef.lock_err)) && !o.clamp && (o.vp_mag >= q2r(coef.v_min));
    bad = (abs_r(o.err) > q2r(coef.los_err)) || o.clamp || (o.vp_mag < q2r(coef.v_min));
    m.good_cnt = good ? m.good_cnt + 1 : 0;
    m.bad_cnt = bad ? m.bad_cnt + 1 : 0;
    o.pj = abs_r(o.err) > q2r(coef.pj_lim);
    m.locked = good && (m.good_cnt >= int'(coef.lock_ticks[15:0]));
    if (bad && m.bad_cnt >= int'(coef.los_ticks[15:0])) m.los = 1'b1;
    else if (m.locked) m.los = 1'b0;
  endtask

  // Free-running model and its outputs
  mstate_t fm;
  mout_t   fo;

  // Load the one-step model from the unit state at the end of the last tick
  function automatic mstate_t state_of_unit();
    mstate_t m;
    m = model_reset_state();
    m.alpha_p = q2r(u_sync.u_eng.o_reg[SYNC_R_ALPHA]);
    m.beta_p = q2r(u_sync.u_eng.o_reg[SYNC_R_BETA]);
    m.x1a = q2r(u_sync.u_eng.o_reg[SYNC_R_X1A]);
    m.x2a = q2r(u_sync.u_eng.o_reg[SYNC_R_X2A]);
    m.x1b = q2r(u_sync.u_eng.o_reg[SYNC_R_X1B]);
    m.x2b = q2r(u_sync.u_eng.o_reg[SYNC_R_X2B]);
    m.omega = q2r(u_sync.u_eng.o_reg[SYNC_R_OMEGA]);
    m.integ = fine2r(u_sync.u_eng.o_reg[SYNC_R_INTEG]);
    m.theta = fine2r(u_sync.u_eng.o_reg[SYNC_R_THETA]);
    return m;
  endfunction

  // Build the frame of the present grid state
  task automatic make_frame(output real va, output real vb, output real vc);
    real v[3];
    real spare;
    real full_scale;
    longint raw;
    full_scale = real'(osr) * real'(osr) * real'(osr);
    for (int p = 0; p < 3; p++) begin
      v[p] = phase_voltage(p, grid_angle);
      raw = longint'($rtoi((v[p] / (gain_word[p] / 16384.0) + ofs_norm[p]) * full_scale + 0.5));
      frame.raw[p] = raw_t'(raw);
    end
    va = v[0];
    vb = v[1];
    vc = v[2];

    // drive the spare channel, at full scale of either sign now and then
    if (tick % 50 == 7) spare = 1.0;
    else if (tick % 50 == 32) spare = -1.0;
    else spare = 0.9 * $sin(0.37 * real'(tick));
    frame.raw[CH_SPARE] = raw_t'(longint'($rtoi(spare * full_scale)));
  endtask

  function automatic norm_t norm_for(int r);
    norm_t n;
    real ratio;
    int shift;
    ratio = 1048576.0 / (real'(r) * real'(r) * real'(r));
    shift = 0;
    while (ratio * real'(1 << shift) < 65536.0) shift++;
    n.shift = 5'(shift);
    n.mant  = 18'($rtoi(ratio * real'(1 << shift) + 0.5));
    n.osr   = 9'(r);
    return n;
  endfunction

  // Keep what the previous tick exported
  q_t prev_omega_reg;
  q_t prev_cos_reg;
  q_t prev_sin_reg;
  q_t prev_cos_mod_reg;
  q_t prev_sin_mod_reg;

  // Per-tick record of the flags for the cases
  int first_locked_rtl, first_locked_model;
  int first_pj_rtl, first_pj_model;
  int first_los_rtl, first_los_model;
  real max_dev_v, max_dev_omega, max_dev_theta;

  task automatic clear_marks();
    first_locked_rtl = -1;
    first_locked_model = -1;
    first_pj_rtl = -1;
    first_pj_model = -1;
    first_los_rtl = -1;
    first_los_model = -1;
  endtask

  // Valid bits and next-copy written bits against the clocks of doc/sync.rst,
  // counted from F, in every clock of every case
  localparam int VP_VALID_FROM = 53;
  localparam int VN_VALID_FROM = 57;
  localparam int MAG_VALID_FROM = 159;
  localparam int OMEGA_WRITTEN_FROM = 136;
  localparam int TRIG_WRITTEN_FROM = 263;
  localparam int TRIG_MOD_WRITTEN_FROM = 291;

  logic start_q = 1'b0;
  int   since_f = -1;
  int   valid_errors = 0;

  // Spare channel: o_norm_spare holds the frame's channel 11, normalised
  // as the engine rounds it, from the write-back of its step to the next F
  localparam int SPARE_FROM = SYNC_STEP_NORM_SPARE + 4;

  q_t spare_want = '0;
  int unsigned spare_checks = 0;
  int spare_errors = 0;

  function automatic q_t normalised(raw_t raw, norm_t n);
    longint p;
    p = longint'(raw) * longint'(n.mant);
    if (n.shift != 0) p = (p + (longint'(1) <<< (int'(n.shift) - 1))) >>> n.shift;
    if (p > 64'sd2147483647) p = 64'sd2147483647;
    if (p < -64'sd2147483648) p = -64'sd2147483648;
    return q_t'(p);
  endfunction

  always @(posedge clk) start_q <= start;

  task automatic check_bit(string name, logic seen, logic expected);
    if (seen !== expected) begin
      valid_errors++;
      if (valid_errors <= 10)
        fail($sformatf("%s %b %s, expected %b", name, seen,
                       since_f < 0 ? "before the first F" : $sformatf("in clock F+%0d", since_f),
                       expected));
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) since_f = -1;
    else if (start_q) since_f = 1;
    else if (since_f > 0) since_f++;
    if (since_f == 1) spare_want = normalised(frame.raw[CH_SPARE], frame.norm);
    if (rst_n && since_f >= SPARE_FROM) begin
      spare_checks++;
      if (norm_spare !== spare_want) begin
        spare_errors++;
        if (spare_errors <= 10)
          fail($sformatf("o_norm_spare %08x in clock F+%0d, channel 11 normalised %08x",
                         norm_spare, since_f, spare_want));
      end
    end
    if (rst_n && since_f < 0) begin
      check_bit("vp_dq_valid", exp_out.vp_dq_valid, 1'b0);
      check_bit("vn_dq_valid", exp_out.vn_dq_valid, 1'b0);
      check_bit("mag_valid", exp_out.mag_valid, 1'b0);
      check_bit("omega_cur_valid", exp_out.omega_cur_valid, 1'b1);
      check_bit("trig_cur_valid", exp_out.trig_cur_valid, 1'b1);
      check_bit("trig_mod_cur_valid", exp_out.trig_mod_cur_valid, 1'b1);
      check_bit("omega written", u_sync.omega_nxt_wr_r, 1'b1);
      check_bit("trig written", u_sync.trig_nxt_wr_r, 1'b1);
      check_bit("trig_mod written", u_sync.trig_mod_nxt_wr_r, 1'b1);
    end else if (rst_n) begin
      check_bit("vp_dq_valid", exp_out.vp_dq_valid, since_f >= VP_VALID_FROM);
      check_bit("vn_dq_valid", exp_out.vn_dq_valid, since_f >= VN_VALID_FROM);
      check_bit("mag_valid", exp_out.mag_valid, since_f >= MAG_VALID_FROM);
      check_bit("omega_cur_valid", exp_out.omega_cur_valid, 1'b1);
      check_bit("trig_cur_valid", exp_out.trig_cur_valid, 1'b1);
      check_bit("trig_mod_cur_valid", exp_out.trig_mod_cur_valid, 1'b1);
      check_bit("omega written", u_sync.omega_nxt_wr_r, since_f >= OMEGA_WRITTEN_FROM);
      check_bit("trig written", u_sync.trig_nxt_wr_r, since_f >= TRIG_WRITTEN_FROM);
      check_bit("trig_mod written", u_sync.trig_mod_nxt_wr_r, since_f >= TRIG_MOD_WRITTEN_FROM);
    end
  end

  // Run one tick: strobe, wait for done, compare with both models
  task automatic do_tick();
    real va, vb, vc, got;
    int waited;
    real tol_angle;
    bit near_v_min;
    bit near_limit;
    mstate_t sm;
    mout_t so;
    make_frame(va, vb, vc);
    sm = state_of_unit();
    model_step(sm, so, va, vb, vc);
    tol_angle = (so.vp_mag < 0.1) ? TOL_STEP * 0.1 / ((so.vp_mag < 0.001) ? 0.001 : so.vp_mag) : TOL_STEP;
    model_step(fm, fo, va, vb, vc);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;

    // Current copies after F
    if (tick == 0) begin
      if (exp_out.cos_cur != TRIG_ONE || exp_out.sin_cur != 0 || exp_out.cos_mod_cur != TRIG_ONE
          || exp_out.sin_mod_cur != 0 || exp_out.omega_cur != Q_ONE)
        fail("current copies after reset are not cos 1, sin 0, omega 1.0");
    end else begin
      if (exp_out.omega_cur != prev_omega_reg) fail("omega_cur is not the omega written last tick");
      if (q_t'(exp_out.cos_cur) != prev_cos_reg || q_t'(exp_out.sin_cur) != prev_sin_reg)
        fail("sin_cur/cos_cur are not the values rotated last tick");
      if (q_t'(exp_out.cos_mod_cur) != prev_cos_mod_reg || q_t'(exp_out.sin_mod_cur) != prev_sin_mod_reg)
        fail("sin_mod_cur/cos_mod_cur are not the values rotated last tick");
    end
    if (!exp_out.omega_cur_valid || !exp_out.trig_cur_valid || !exp_out.trig_mod_cur_valid)
      fail("a current copy is not valid after F");
    if (exp_out.vp_dq_valid || exp_out.vn_dq_valid || exp_out.mag_valid)
      fail("a same-tick valid bit is still set after F");

    waited = 0;
    while (!done) begin
      @(negedge clk);
      waited++;
      if (waited > TICK_CLOCKS) begin
        fail("no done");
        break;
      end
    end

    // Calibrated voltages
    check_near("va", q2r(u_sync.u_eng.o_reg[SYNC_R_VA]), va, TOL_CAL);
    check_near("vb", q2r(u_sync.u_eng.o_reg[SYNC_R_VB]), vb, TOL_CAL);
    check_near("vc", q2r(u_sync.u_eng.o_reg[SYNC_R_VC]), vc, TOL_CAL);
    if (norm[0] != u_sync.u_eng.o_reg[SYNC_R_NORM_VA]) fail("o_norm[0] is not the normalised va");

    // One tick of the unit against the model started from the same state
    if (!exp_out.vp_dq_valid || !exp_out.vn_dq_valid || !exp_out.mag_valid)
      fail("export not valid at done");
    check_near("vp_d", q2r(exp_out.vp_d), so.vpd, TOL_STEP);
    check_near("vp_q", q2r(exp_out.vp_q), so.vpq, TOL_STEP);
    check_near("vn_d", q2r(exp_out.vn_d), so.vnd, TOL_STEP);
    check_near("vn_q", q2r(exp_out.vn_q), so.vnq, TOL_STEP);
    check_near("vp_mag", q2r(exp_out.vp_mag), so.vp_mag, TOL_STEP);
    check_near("vn_mag", q2r(exp_out.vn_mag), so.vn_mag, TOL_STEP);
    near_v_min = abs_r(so.vp_mag - q2r(coef.v_min)) < TOL_STEP;
    near_limit = abs_r(so.trial - q2r(coef.freq_hi)) < tol_angle * 4.0 ||
        abs_r(so.trial - q2r(coef.freq_lo)) < tol_angle * 4.0;
    if (!near_v_min) begin
      check_near("phase error", q2r(u_sync.u_eng.o_reg[SYNC_R_ERR]), so.err, tol_angle);
      check_near("omega", q2r(u_sync.u_eng.o_reg[SYNC_R_OMEGA]), sm.omega, tol_angle * 4.0);
      if (!near_limit) begin
        check_near("integrator", fine2r(u_sync.u_eng.o_reg[SYNC_R_INTEG]), sm.integ,
                   tol_angle * 4.0);
      end
    end
    check_near("x1a", q2r(u_sync.u_eng.o_reg[SYNC_R_X1A]), sm.x1a, TOL_STEP);
    check_near("x2b", q2r(u_sync.u_eng.o_reg[SYNC_R_X2B]), sm.x2b, TOL_STEP);
    got = fine2r(u_sync.u_eng.o_reg[SYNC_R_THETA]);
    check_near("theta", wrap_turns(got - sm.theta), 0.0, TOL_STEP);
    if (got < -0.5 || got >= 0.5) fail("theta not wrapped");
    got = q2r(u_sync.u_eng.o_reg[SYNC_R_THETA_P]);
    check_near("theta in Q12.20", wrap_turns(got - sm.theta), 0.0, TOL_STEP);
    check_near("cos_nxt", real'(u_sync.u_eng.o_reg[SYNC_R_COS_NXT]) / TRIG_SCALE, $cos(
               2.0 * PI * got), TOL_TRIG);
    check_near("sin_nxt", real'(u_sync.u_eng.o_reg[SYNC_R_SIN_NXT]) / TRIG_SCALE, $sin(
               2.0 * PI * got), TOL_TRIG);
    got = q2r(u_sync.u_eng.o_reg[SYNC_R_THETA_MOD]);
    check_near("theta_mod", wrap_turns(got - so.theta_mod), 0.0, TOL_STEP);
    check_near("cos_mod_nxt", real'(u_sync.u_eng.o_reg[SYNC_R_COS_MOD_NXT]) / TRIG_SCALE, $cos(
               2.0 * PI * got), TOL_TRIG);
    check_near("sin_mod_nxt", real'(u_sync.u_eng.o_reg[SYNC_R_SIN_MOD_NXT]) / TRIG_SCALE, $sin(
               2.0 * PI * got), TOL_TRIG);
    if (!near_limit && !near_v_min && flags.freq_clamp != so.clamp)
      fail($sformatf("frequency clamp flag %0b, expected %0b", flags.freq_clamp, so.clamp));
    if (flags.freq_clamp != u_sync.u_eng.o_flags[SYNC_FLAG_FREQ])
      fail("freq_clamp differs from the engine flag");
    if (flags.phase_jump != (abs_r(q2r(u_sync.u_eng.o_reg[SYNC_R_ERR])) > q2r(coef.pj_lim)))
      fail("phase jump flag does not follow the phase error");

    // Free-running model, deviation only
    got = abs_r(q2r(exp_out.vp_d) - fo.vpd);
    if (got > max_dev_v) max_dev_v = got;
    got = abs_r(q2r(u_sync.u_eng.o_reg[SYNC_R_OMEGA]) - fm.omega);
    if (got > max_dev_omega) max_dev_omega = got;
    got = abs_r(wrap_turns(fine2r(u_sync.u_eng.o_reg[SYNC_R_THETA]) - fm.theta));
    if (got > max_dev_theta) max_dev_theta = got;

    prev_omega_reg = u_sync.u_eng.o_reg[SYNC_R_OMEGA];
    prev_cos_reg = u_sync.u_eng.o_reg[SYNC_R_COS_NXT];
    prev_sin_reg = u_sync.u_eng.o_reg[SYNC_R_SIN_NXT];
    prev_cos_mod_reg = u_sync.u_eng.o_reg[SYNC_R_COS_MOD_NXT];
    prev_sin_mod_reg = u_sync.u_eng.o_reg[SYNC_R_SIN_MOD_NXT];

    // Flag events of the unit and of the free-running model
    if (flags.locked && first_locked_rtl < 0) first_locked_rtl = tick;
    if (fm.locked && first_locked_model < 0) first_locked_model = tick;
    if (flags.phase_jump && first_pj_rtl < 0) first_pj_rtl = tick;
    if (fo.pj && first_pj_model < 0) first_pj_model = tick;
    if (flags.loss_of_sync && first_los_rtl < 0) first_los_rtl = tick;
    if (fm.los && first_los_model < 0) first_los_model = tick;

    // Finish the tick
    while (waited < TICK_CLOCKS - 8) begin
      @(negedge clk);
      waited++;
    end
    grid_angle = grid_angle + 2.0 * PI * grid_freq * TS;
    tick++;
  endtask

  // Run every tick from one process, so the checks are built once
  int ticks_pending = 0;

  initial begin
    forever begin
      wait (ticks_pending > 0);
      do_tick();
      ticks_pending--;
    end
  end

  task automatic run_ticks(int count);
    ticks_pending = count;
    wait (ticks_pending == 0);
  endtask

  // Steady-state accuracy against the true grid
  task automatic check_grid(string label, int count);
    real true_theta, got;
    real worst_v, worst_w, worst_t, sum_w;
    sum_w   = 0.0;
    worst_v = 0.0;
    worst_w = 0.0;
    worst_t = 0.0;
    for (int i = 0; i < count; i++) begin
      run_ticks(1);
      true_theta = (grid_angle) / (2.0 * PI);
      got = abs_r(q2r(exp_out.vp_d) - vp_amp);
      if (got > worst_v) worst_v = got;
      got = abs_r(q2r(exp_out.vp_q));
      if (got > worst_v) worst_v = got;
      got = abs_r(q2r(exp_out.vn_d) - vn_amp * $cos(vn_offset));
      if (got > worst_v) worst_v = got;
      got = abs_r(q2r(exp_out.vn_q) + vn_amp * $sin(vn_offset));
      if (got > worst_v) worst_v = got;
      got = abs_r(q2r(exp_out.vp_mag) - vp_amp);
      if (got > worst_v) worst_v = got;
      got = abs_r(q2r(exp_out.vn_mag) - vn_amp);
      if (got > worst_v) worst_v = got;
      got = q2r(u_sync.u_eng.o_reg[SYNC_R_OMEGA]) - grid_freq / F_BASE;
      sum_w += got;
      if (abs_r(got) > worst_w) worst_w = abs_r(got);
      got = abs_r(wrap_turns(fine2r(u_sync.u_eng.o_reg[SYNC_R_THETA]) - true_theta));
      if (got > worst_t) worst_t = got;
      if (!flags.locked) fail($sformatf("%s: lock lost in steady state", label));
      if (flags.loss_of_sync || flags.phase_jump || flags.freq_clamp)
        fail($sformatf("%s: flag raised in steady state", label));
    end
    $display(
        "  %s: worst |v-dq| error %0.2e pu, |omega| error %0.2e pu (mean %0.2e), |theta| error %0.2e turn",
        label, worst_v, worst_w, sum_w / real'(count), worst_t);
    if (abs_r(sum_w / real'(count)) > TOL_GRID_OMEGA_MEAN)
      fail($sformatf("%s: mean frequency error %0.2e pu", label, sum_w / real'(count)));
    if (worst_v > TOL_GRID_V)
      fail($sformatf("%s: sequence voltage error %0.2e pu", label, worst_v));
    if (worst_w > TOL_GRID_OMEGA) fail($sformatf("%s: frequency error %0.2e pu", label, worst_w));
    if (worst_t > TOL_GRID_THETA)
      fail($sformatf("%s: predicted angle error %0.2e turn", label, worst_t));
  endtask

  // Run until the free-running model has settled
  task automatic settle(string label);
    int calm;
    int from;
    calm = 0;
    from = tick;
    while (calm < 100 && tick - from < 5000) begin
      run_ticks(1);
      if (abs_r(fo.vpq) < 1.0e-4 && abs_r(fm.omega - grid_freq / F_BASE) < 1.0e-5) calm++;
      else calm = 0;
    end
    $display("  %s: model settled after %0d more ticks", label, tick - from);
  endtask

  // Wait for lock and compare the lock tick with the model and a bound
  task automatic expect_lock(string label, int bound);
    int from;
    from = tick;
    clear_marks();
    while (first_locked_rtl < 0 && tick - from < bound + 200) run_ticks(1);
    while (first_locked_model < 0 && tick - from < bound + 200) run_ticks(1);
    $display("  %s: locked after %0d ticks (model %0d, bound %0d)", label, first_locked_rtl - from,
             first_locked_model - from, bound);
    if (first_locked_rtl < 0 || first_locked_rtl - from > bound)
      fail($sformatf("%s: no lock within %0d ticks", label, bound));
    if (first_locked_rtl - first_locked_model > TOL_FLAG_TICKS || first_locked_model - first_locked_rtl > TOL_FLAG_TICKS)
      fail($sformatf(
           "%s: lock tick %0d differs from the model (%0d)",
           label,
           first_locked_rtl,
           first_locked_model
           ));
  endtask

  task automatic set_defaults();
    coef = SYNC_COEF_DEFAULT;
    osr = 256;
    frame = '0;
    frame.norm = norm_for(osr);
    for (int p = 0; p < 3; p++) begin
      ofs_norm[p]  = 0.0;
      gain_word[p] = 32768.0;
    end
    grid_angle = 0.0;
    grid_freq = 50.0;
    vp_amp = 1.0;
    vn_amp = 0.0;
    vn_offset = 0.0;
    run = 1'b0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    start = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    fm   = model_reset_state();
    tick = 0;
    clear_marks();
    max_dev_v = 0.0;
    max_dev_omega = 0.0;
    max_dev_theta = 0.0;
  endtask

  // Use a calibrated, unbalanced grid with a non-default OSR
  task automatic program_calibration();
    osr = 100;
    frame.norm = norm_for(osr);
    ofs_norm[0] = 0.0123;
    ofs_norm[1] = -0.0071;
    ofs_norm[2] = 0.0040;
    gain_word[0] = 32768.0;
    gain_word[1] = 33096.0;
    gain_word[2] = 32440.0;
    coef.ofs_va = q_t'($rtoi(ofs_norm[0] * Q_SCALE));
    coef.ofs_vb = q_t'($rtoi(ofs_norm[1] * Q_SCALE));
    coef.ofs_vc = q_t'($rtoi(ofs_norm[2] * Q_SCALE));
    ofs_norm[0] = q2r(coef.ofs_va);
    ofs_norm[1] = q2r(coef.ofs_vb);
    ofs_norm[2] = q2r(coef.ofs_vc);
    coef.gain_vb = 32'($rtoi(gain_word[1]));
    coef.gain_vc = 32'($rtoi(gain_word[2]));
  endtask

  // Dump the compiled table and bank for the document check
  task automatic dump_table();
    int table_fd;
    table_fd = $fopen("sync_table.log", "w");
    for (int k = 0; k < int'(SYNC_N_STEPS); k++)
      $fwrite(table_fd, "S %0d %016h\n", k, SYNC_TABLE[k]);
    for (int word = 0; word < int'(SYNC_BANK_WORDS); word++)
      $fwrite(table_fd, "K %0d %08h %08h\n", word, SYNC_BANK_RESET[word], SYNC_BANK_WMASK[word]);
    for (int r = 0; r < int'(SYNC_N_REGS); r++) $fwrite(table_fd, "R %0d %08h\n", r, SYNC_REG_RESET[r]);
    $fclose(table_fd);
  endtask

  string test_case;
  int seed;
  real wall_start;

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wall_start = wall_seconds();
    rst_n = 1'b0;
    start = 1'b0;
    set_defaults();
    $display("sync: case %s, seed %0d", test_case, seed);
    reset_dut();

    case (test_case)
      "reset": begin
        $display("phase: table dump for the document check");
        dump_table();
        $display("phase: first ticks after reset");
        grid_angle = 0.7;
        run_ticks(40);
        $display("phase: reset in mid-tick, then restart");
        @(negedge clk);
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        repeat (100) @(negedge clk);
        reset_dut();
        grid_angle = -2.1;
        if (exp_out.cos_cur != TRIG_ONE || exp_out.omega_cur != Q_ONE || flags != '0)
          fail("reset did not restore the current copies and flags");
        run_ticks(40);
      end
      "balanced": begin
        $display("phase: balanced 1.0 pu, 50 Hz, initial angle 1.0 rad");
        grid_angle = 1.0;
        expect_lock("lock", 1200);
        settle("settle");
        check_grid("steady state", 300);
        $display("phase: initial angle 3.0 rad");
        reset_dut();
        grid_angle = 3.0;
        expect_lock("lock", 2500);
        settle("settle");
        check_grid("steady state", 200);
      end
      "unbalanced": begin
        $display("phase: V+ 0.8, V- 0.3, calibrated channels, OSR 100");
        program_calibration();
        vp_amp = 0.8;
        vn_amp = 0.3;
        vn_offset = 0.9;
        grid_angle = -1.0;
        expect_lock("lock", 1200);
        settle("settle");
        check_grid("steady state", 300);
      end
      "frequency": begin
        $display("phase: 48 Hz with V- 0.2");
        grid_freq = 48.0;
        vn_amp = 0.2;
        vn_offset = -2.0;
        grid_angle = 0.5;
        expect_lock("lock 48 Hz", 1200);
        settle("settle 48 Hz");
        check_grid("steady state 48 Hz", 200);
        $display("phase: step to 52 Hz");
        grid_freq = 52.0;
        expect_lock("lock after the step", 1200);
        settle("settle 52 Hz");
        check_grid("steady state 52 Hz", 200);
      end
      "phase_jump": begin
        $display("phase: lock at 50 Hz");
        grid_angle = 0.3;
        expect_lock("lock", 1200);
        run_ticks(50);
        $display("phase: +30 degree jump with a sag to 0.6 pu");
        clear_marks();
        begin
          int jump_tick;
          jump_tick = tick;
          grid_angle = grid_angle + PI / 6.0;
          vp_amp = 0.6;
          vn_amp = 0.1;
          run_ticks(150);
          $display("  phase jump flagged %0d ticks after the jump (model %0d)",
                   first_pj_rtl - jump_tick, first_pj_model - jump_tick);
          if (first_pj_rtl < 0 || first_pj_rtl - jump_tick > 120)
            fail("phase jump not flagged within 120 ticks");
          if (first_pj_rtl - first_pj_model > TOL_FLAG_TICKS || first_pj_model - first_pj_rtl > TOL_FLAG_TICKS)
            fail("phase jump tick differs from the model");
          if (first_los_rtl >= 0) fail("loss of sync on a 30 degree jump");
        end
        expect_lock("relock", 1500);
        settle("settle");
        check_grid("steady state after the jump", 200);
      end
      "loss_of_sync": begin
        $display("phase: lock, then the grid voltage collapses");
        grid_angle = 2.0;
        expect_lock("lock", 2500);
        run_ticks(20);
        clear_marks();
        begin
          int drop_tick;
          drop_tick = tick;
          vp_amp = 0.02;
          run_ticks(2000);
          $display("  loss of sync %0d ticks after the collapse (model %0d)",
                   first_los_rtl - drop_tick, first_los_model - drop_tick);
          if (first_los_rtl < 0) fail("no loss of sync after the collapse");
          if (first_los_rtl - first_los_model > TOL_FLAG_TICKS || first_los_model - first_los_rtl > TOL_FLAG_TICKS)
            fail("loss-of-sync tick differs from the model");
          if (first_los_rtl >= 0 && first_los_rtl - drop_tick < int'(coef.los_ticks) - 1)
            fail("loss of sync came before the programmed tick count");
        end
        $display("phase: voltage returns, loss of sync clears on lock");
        vp_amp = 1.0;
        expect_lock("relock", 2500);
        if (flags.loss_of_sync) fail("loss of sync still set after lock");
        $display("phase: 57.5 Hz beyond the clamp with a short count");
        coef.los_ticks = 32'd200;
        grid_freq = 57.5;
        clear_marks();
        run_ticks(400);
        $display("  loss of sync at tick %0d (model %0d), clamp %0b", first_los_rtl,
                 first_los_model, flags.freq_clamp);
        if (first_los_rtl < 0) fail("no loss of sync with the frequency outside the clamp");
        if (first_los_rtl - first_los_model > TOL_FLAG_TICKS || first_los_model - first_los_rtl > TOL_FLAG_TICKS)
          fail("loss-of-sync tick differs from the model");
        if (fine2r(u_sync.u_eng.o_reg[SYNC_R_INTEG]) > q2r(coef.freq_hi) + 1e-6)
          fail("integrator passed the clamp");
      end
      "random": begin
        $display("phase: random grid from the seed");
        vp_amp = 0.5 + 0.7 * unit_random();
        vn_amp = 0.3 * unit_random();
        vn_offset = 2.0 * PI * unit_random();
        grid_freq = 47.5 + 5.0 * unit_random();
        grid_angle = 2.0 * PI * unit_random() - PI;
        for (int p = 0; p < 3; p++) begin
          ofs_norm[p]  = 0.04 * unit_random() - 0.02;
          gain_word[p] = $floor(32768.0 * (0.98 + 0.04 * unit_random()));
        end
        coef.ofs_va  = q_t'($rtoi(ofs_norm[0] * Q_SCALE));
        coef.ofs_vb  = q_t'($rtoi(ofs_norm[1] * Q_SCALE));
        coef.ofs_vc  = q_t'($rtoi(ofs_norm[2] * Q_SCALE));
        coef.gain_va = 32'($rtoi(gain_word[0]));
        coef.gain_vb = 32'($rtoi(gain_word[1]));
        coef.gain_vc = 32'($rtoi(gain_word[2]));
        for (int p = 0; p < 3; p++) ofs_norm[p] = real'($rtoi(ofs_norm[p] * Q_SCALE)) / Q_SCALE;
        $display("  V+ %0.3f pu, V- %0.3f pu, %0.2f Hz, initial angle %0.2f rad", vp_amp, vn_amp,
                 grid_freq, grid_angle);
        expect_lock("lock", 4000);
        settle("settle");
        check_grid("steady state", 200);
      end
      default: begin
        fail($sformatf("unknown case %s", test_case));
      end
    endcase

    $display(
        "  largest deviation from the float model: v %0.2e pu, omega %0.2e pu, theta %0.2e turn",
        max_dev_v, max_dev_omega, max_dev_theta);
    $display("  spare channel checked in %0d clocks, %0d differ", spare_checks, spare_errors);
    if (spare_checks == 0) fail("the spare channel was never checked");
    $display("sync: %0d ticks, %0d clocks simulated, %.1f s wall", tick, clocks,
             wall_seconds() - wall_start);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "sync test failed");
    end
  end

endmodule
