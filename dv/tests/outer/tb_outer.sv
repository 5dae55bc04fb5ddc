// Outer loop testbench
module tb_outer;

  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 5_000_000;
  localparam int TICK_CLOCKS = 340;
  localparam int APEX_CLOCK = 320;
  localparam int DC_VALID_CLOCK = MOD_STEP_VN + 4;
  localparam int VN_VALID_CLOCK = SYNC_STEP_EXPORT_VN + 4;
  localparam int MAG_VALID_CLOCK = SYNC_STEP_EXPORT_MAG + 4;
  localparam int CUT_VALID_CLOCK = 150;
  localparam int I_NEG_VALID_CLOCK = CC_STEP_EXPORT_VREF_P + 4;
  localparam int DONE_CLOCK = OUTER_N_STEPS + 3;
  localparam int EVAL_CLOCK = OUTER_STEP_SUP + 1;
  localparam real LSB = 1.0 / 1048576.0;
  localparam real TOL = 2.0e-4;

  // Device under test
  logic              clk;
  logic              rst_n;
  logic              start;
  logic              apex;
  logic        [1:0] phase;
  logic              run;
  logic              tripped;
  outer_cfg_t        cfg;
  outer_coef_t       coef;
  sync_exp_t         sync_exp;
  cc_exp_t           cc_exp;
  dc_exp_t           dc_exp;
  outer_exp_t        outer_exp;
  outer_stat_t       stat;
  logic              trip_evt;
  logic              change_evt;
  logic              done;

  imb_outer u_outer (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_apex          (apex),
      .i_outer_phase   (phase),
      .i_run           (run),
      .i_tripped       (tripped),
      .i_cfg           (cfg),
      .i_coef          (coef),
      .i_sync_exp      (sync_exp),
      .i_cc_exp        (cc_exp),
      .i_dc_exp        (dc_exp),
      .i_cc_done       (1'b0),
      .o_exp           (outer_exp),
      .o_stat          (stat),
      .o_sup_trip_evt  (trip_evt),
      .o_sup_change_evt(change_evt),
      .o_done          (done)
  );

  q_t [OUTER_N_REGS-1:0] regs;
  logic [7:0] flags;

  assign regs  = u_outer.u_eng.o_reg;
  assign flags = u_outer.u_eng.o_flags;

  // Helper on its own
  logic                    help_start;
  logic                    help_root;
  logic [            31:0] help_num;
  logic [            31:0] help_den;
  logic [OUTER_HELP_W-1:0] help_result;
  logic                    help_is_root;
  logic                    help_busy;

  imb_outer_divsqrt u_help (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_start (help_start),
      .i_root  (help_root),
      .i_num   (help_num),
      .i_den   (help_den),
      .o_result(help_result),
      .o_root  (help_is_root),
      .o_busy  (help_busy)
  );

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
    if (errors <= 30) $display("ERROR: %s", message);
  endtask

  task automatic check_close(input string name, input real seen, input real expected,
                             input real tol);
    if (seen - expected > tol || expected - seen > tol) begin
      fail($sformatf("%s: seen %.6f expected %.6f", name, seen, expected));
    end
  endtask

  function automatic real to_real(input q_t value);
    return real'(value) * LSB;
  endfunction

  function automatic q_t q_word(input real value);
    return q_t'($rtoi(value * 1048576.0 + (value >= 0.0 ? 0.5 : -0.5)));
  endfunction

  function automatic logic [31:0] coef_word(input real value, input int frac);
    return 32'($rtoi(value * real'(1 << frac) + (value >= 0.0 ? 0.5 : -0.5))) & 32'h0003_FFFF;
  endfunction

  function automatic real coef_value(input logic [31:0] word, input int frac);
    return real'($signed(word[17:0])) / real'(1 << frac);
  endfunction

  function automatic real clip(input real value, input real limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic real pos(input real value);
    return value > 0.0 ? value : 0.0;
  endfunction

  // Tick inputs that the cases set
  real        vp;
  real        vn;
  real        vp_mag;
  real        vn_mag;
  real        vn_d;
  real        vn_q;
  real        id_n_filt;
  real        iq_n_filt;
  real        cut_d;
  real        cut_q;
  bit         cut_d_act;
  bit         cut_q_act;
  bit         cut_ilim;

  // Floating-point model of one outer tick, written from doc/outer.rst
  sup_state_e m_state;
  int         m_ticks;
  int         m_env        [4];
  real        m_x;
  real        m_hold;
  real        m_id;
  real        m_iq;
  real        m_ind;
  real        m_inq;
  real        m_imag;
  real        m_idmax;
  real        m_floor;
  real        m_iq_del;
  real        m_ineg_lim;
  real        m_last       [3];
  bit         m_skip;
  int         m_count;
  bit         m_root_rules;
  bit         m_hold_int;
  bit         m_ramp_hold;
  bit         m_change;
  bit         m_trip;
  q_t         m_cur        [4];

  task automatic model_reset();
    m_state = SUP_NORMAL;
    m_ticks = 0;
    foreach (m_env[i]) m_env[i] = 0;
    m_x = 0.0;
    m_hold = 0.0;
    foreach (m_cur[i]) m_cur[i] = '0;
    foreach (m_last[i]) m_last[i] = 0.0;
    m_count = 0;
  endtask

  function automatic bit stepped(input real value, input real last, input real limit);
    return value - last > limit || last - value > limit;
  endfunction

  task automatic model_tick(input bit run_tick, input bit tripped_tick, input outer_cfg_t cfg);
    sup_state_e next;
    int inc[4];
    bit active;
    bit expired;
    bit ramp_hold;
    real w;
    real e;
    real iq_nrm;
    real curve;
    real iq_t;
    real k_neg;
    real s;
    real k;
    real d;
    real radicand;
    real vm;
    real step;
    real i_neg;
    real i_neg_meas;
    real ref_step;
    int ramp;
    vm = vp_mag;

    // normal reference and the ramp direction ahead of the supervisor
    e = vp + vn - to_real(coef.vdc_ref);
    iq_nrm = cfg.droop ? coef_value(coef.k_droop, 14) * (vm - to_real(coef.v_ref)) :
        to_real(coef.q_ref);
    ramp_hold = m_state == SUP_RECOVERY && cut_q_act && (iq_nrm - m_hold) * cut_q < 0.0;
    m_ramp_hold = ramp_hold;

    // supervisor
    active = cfg.sup_en && run_tick && m_state != SUP_TRIP;
    expired = 1'b0;
    for (int i = 0; i < 4; i++) begin
      inc[i] = (active && vm < to_real(cfg.env_v[i])) ? (m_env[i] < 65535 ? m_env[i] + 1 : 65535) :
          0;
      if (active && cfg.env_t[i][15:0] != 0 && inc[i] >= int'(cfg.env_t[i][15:0])) expired = 1'b1;
    end
    next = m_state;
    if (m_state == SUP_TRIP) begin
      if (!tripped_tick) next = SUP_NORMAL;
    end else if (!(cfg.sup_en && run_tick)) begin
      next = SUP_NORMAL;
    end else if (expired) begin
      next = SUP_TRIP;
    end else if (m_state == SUP_NORMAL) begin
      if (vm < to_real(cfg.sag_enter)) next = SUP_SAG;
    end else if (m_state == SUP_SAG) begin
      if (vm > to_real(cfg.sag_exit)) next = SUP_RECOVERY;
    end else begin
      if (vm < to_real(cfg.sag_enter)) next = SUP_SAG;
      else if (!ramp_hold && m_ticks + 1 >= int'(cfg.ramp)) next = SUP_NORMAL;
    end
    m_change = (next != m_state);
    m_trip   = m_change && next == SUP_TRIP;
    if (m_change) m_ticks = 0;
    else if (!ramp_hold) m_ticks = m_ticks < 65535 ? m_ticks + 1 : 65535;
    for (int i = 0; i < 4; i++) m_env[i] = (next == SUP_TRIP) ? 0 : inc[i];
    m_state = next;

    // ramp weight
    if (m_state == SUP_RECOVERY) begin
      ramp = (cfg.ramp == 0) ? 1 : int'(cfg.ramp);
      w = (m_ticks >= ramp) ? 1.0 : real'(m_ticks) / real'(ramp);
    end else begin
      w = (m_state == SUP_SAG) ? 0.0 : 1.0;
    end

    // references
    curve = 0.0;
    for (int i = 0; i < 4; i++) begin
      curve += coef_value(coef.curve_s[i], 14) * pos(to_real(coef.curve_v[i]) - vm);
    end
    if (m_state == SUP_SAG) m_hold = curve;
    iq_t = (1.0 - w) * m_hold + w * iq_nrm;
    k_neg = coef_value(coef.k_neg, 14);
    m_ind = (1.0 - w) * k_neg * vn_q;
    m_inq = -(1.0 - w) * k_neg * vn_d;
    m_imag = (1.0 - w) * (k_neg < 0.0 ? -k_neg : k_neg) * vn_mag;

    // reactive priority above the floor
    m_floor = to_real(coef.i_floor);
    if (m_floor < 0.0) m_floor = 0.0;
    if (m_floor > to_real(coef.imax)) m_floor = to_real(coef.imax);
    s = (iq_t < 0.0 ? -iq_t : iq_t) + m_imag;
    k = (s > to_real(coef.imax) - m_floor) ? (to_real(coef.imax) - m_floor) / s : 1.0;
    m_iq = iq_t * k;
    m_ind = m_ind * k;
    m_inq = m_inq * k;
    m_imag = m_imag * k;

    // active current left by the delivered reactive current, the measured |I-| counted in a sag
    i_neg = m_imag;
    i_neg_meas = $sqrt(id_n_filt * id_n_filt + iq_n_filt * iq_n_filt);
    if ((m_state == SUP_SAG || m_state == SUP_RECOVERY) && i_neg_meas > i_neg) i_neg = i_neg_meas;
    m_ineg_lim = i_neg;
    d = to_real(coef.imax) - i_neg;
    m_iq_del = m_iq + cut_q;
    radicand = d * d - m_iq_del * m_iq_del;
    m_idmax = $sqrt(pos(radicand));
    m_root_rules = m_idmax >= (m_floor < d ? m_floor : d);
    if (!m_root_rules) m_idmax = m_floor < d ? m_floor : d;

    // clamp skipped where iq+, |I-| or IMAX stepped since the last outer tick
    ref_step = to_real(coef.ref_step);
    m_skip = stepped(m_iq, m_last[0], ref_step) || stepped(m_imag, m_last[1], ref_step) ||
        stepped(to_real(coef.imax), m_last[2], ref_step);
    m_last[0] = m_iq;
    m_last[1] = m_imag;
    m_last[2] = to_real(coef.imax);

    // DC-link PI, its step held against a cut of id+ and an eighth in a sag
    step = coef_value(coef.ki_ts_dc, 20) * e;
    if (m_state == SUP_SAG || m_state == SUP_RECOVERY) step = step / 8.0;
    m_hold_int = cut_d_act && step * cut_d < 0.0;
    if (run_tick && m_state != SUP_TRIP) begin
      m_x = m_x + (m_hold_int ? 0.0 : step);
      if (!m_skip) m_x = clip(m_x, m_idmax);
    end else begin
      m_x = 0.0;
    end
    m_id = clip(coef_value(coef.kp_dc, 14) * e + m_x, m_idmax);
  endtask

  // Tick log for the bit-exact replay
  int log_fd;
  int tick;

  task automatic log_inputs(input bit outer, input bit run_tick, input bit tripped_tick);
    logic [OUTER_BANK_WORDS-1:0][31:0] bank_words;
    logic [ OUTER_CFG_WORDS-1:0][31:0] cfg_words;
    logic [                 2:0]       cut_flags;
    bank_words = coef;
    cfg_words  = cfg;
    $fwrite(log_fd, "T %0d %0d %0d %0d\n", tick, outer, run_tick, tripped_tick);
    if (!outer) return;
    $fwrite(log_fd, "B");
    for (int word = 0; word < int'(OUTER_BANK_WORDS); word++) begin
      $fwrite(log_fd, " %08h", bank_words[word]);
    end
    $fwrite(log_fd, "\nC");
    for (int word = 0; word < int'(OUTER_CFG_WORDS); word++) begin
      $fwrite(log_fd, " %08h", cfg_words[word]);
    end
    $fwrite(log_fd, "\nX %08h %08h %08h %08h %08h %08h", q_word(vp), q_word(vn), q_word(vp_mag),
            q_word(vn_mag), q_word(vn_d), q_word(vn_q));
    cut_flags = {cut_ilim, cut_q_act, cut_d_act};
    $fwrite(log_fd, " %08h %08h %01h", q_word(cut_d), q_word(cut_q), cut_flags);
    $fwrite(log_fd, " %08h %08h\n", q_word(id_n_filt), q_word(iq_n_filt));
  endtask

  task automatic log_result(input bit trip_seen, input bit change_seen);
    $fwrite(log_fd, "R");
    for (int r = 0; r < int'(OUTER_N_REGS); r++) $fwrite(log_fd, " %08h", regs[r]);
    $fwrite(log_fd, " %02h %0d %0d %0d %0d\n", flags, stat.state, stat.state_ticks, trip_seen,
            change_seen);
  endtask

  // Compare the current copy with the references it should hold
  function automatic bit current_is(input q_t id_p, input q_t iq_p, input q_t id_n, input q_t iq_n);
    return outer_exp.id_p_ref == id_p && outer_exp.iq_p_ref == iq_p && outer_exp.id_n_ref == id_n
        && outer_exp.iq_n_ref == iq_n && outer_exp.ref_cur_valid;
  endfunction

  task automatic log_current();
    $fwrite(log_fd, "O %08h %08h %08h %08h\n", outer_exp.id_p_ref, outer_exp.iq_p_ref,
            outer_exp.id_n_ref, outer_exp.iq_n_ref);
  endtask

  // Drive the exports of the other units
  // Values are junk until their valid bits rise, so an early read shows.
  task automatic exports_invalid();
    dc_exp.valid = 1'b0;
    sync_exp.vn_dq_valid = 1'b0;
    sync_exp.mag_valid = 1'b0;
    dc_exp.vp = q_t'($urandom);
    dc_exp.vn = q_t'($urandom);
    sync_exp.vn_d = q_t'($urandom);
    sync_exp.vn_q = q_t'($urandom);
    sync_exp.vp_mag = q_t'($urandom);
    sync_exp.vn_mag = q_t'($urandom);
    cc_exp.cut_valid = 1'b0;
    cc_exp.cut_d = q_t'($urandom);
    cc_exp.cut_q = q_t'($urandom);
    cc_exp.cut_d_act = 1'($urandom);
    cc_exp.cut_q_act = 1'($urandom);
    cc_exp.cut_ilim = 1'($urandom);
    cc_exp.cut_tick = outer_count_t'($urandom);
    cc_exp.idq_valid = 1'b0;
    cc_exp.id_n_filt = q_t'($urandom);
    cc_exp.iq_n_filt = q_t'($urandom);
  endtask

  // Run one tick: strobe, exports, apex, and the model for an outer tick
  bit         reset_in_tick;
  int         reset_clock;

  // Host write planned inside the next outer tick
  int         host_clock = -1;
  bit         host_tripped;
  outer_cfg_t host_cfg;

  task automatic do_tick(input bit outer);
    int done_clock;
    int change_clock;
    int trip_clock;
    bit run_tick;
    bit tripped_tick;
    outer_cfg_t cfg_tick;
    outer_count_t ref_tick;
    real id_tol;
    ref_tick = outer_exp.ref_tick;
    run_tick = run;
    tripped_tick = tripped;
    cfg_tick = cfg;
    phase = outer ? OUTER_PHASE : OUTER_PHASE + 2'd1;
    log_inputs(outer, run_tick, tripped_tick);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    exports_invalid();
    done_clock   = -1;
    change_clock = -1;
    trip_clock   = -1;
    for (int n = 1; n < TICK_CLOCKS; n++) begin
      if (n == DC_VALID_CLOCK) begin
        dc_exp.vp = q_word(vp);
        dc_exp.vn = q_word(vn);
        dc_exp.valid = 1'b1;
      end
      if (n == VN_VALID_CLOCK) begin
        sync_exp.vn_d = q_word(vn_d);
        sync_exp.vn_q = q_word(vn_q);
        sync_exp.vn_dq_valid = 1'b1;
      end
      if (n == CUT_VALID_CLOCK) begin
        cc_exp.cut_d = q_word(cut_d);
        cc_exp.cut_q = q_word(cut_q);
        cc_exp.cut_d_act = cut_d_act;
        cc_exp.cut_q_act = cut_q_act;
        cc_exp.cut_ilim = cut_ilim;
        cc_exp.cut_tick = ref_tick;
        cc_exp.cut_valid = 1'b1;
      end
      if (n == I_NEG_VALID_CLOCK) begin
        cc_exp.id_n_filt = q_word(id_n_filt);
        cc_exp.iq_n_filt = q_word(iq_n_filt);
        cc_exp.idq_valid = 1'b1;
      end
      if (n == MAG_VALID_CLOCK) begin
        sync_exp.vp_mag = q_word(vp_mag);
        sync_exp.vn_mag = q_word(vn_mag);
        sync_exp.mag_valid = 1'b1;
      end
      if (outer && n == host_clock) begin
        tripped = host_tripped;
        cfg = host_cfg;
        host_clock = -1;
      end
      apex = (n == APEX_CLOCK);
      if (reset_in_tick && n == reset_clock) begin
        apex = 1'b0;
        return;
      end
      // Outputs seen after this edge belong to clock n + 1
      @(negedge clk);
      if (change_evt) change_clock = n + 1;
      if (trip_evt) trip_clock = n + 1;
      if (done) begin
        done_clock = n + 1;
        log_result(trip_clock >= 0, change_clock >= 0);
      end
      if (n < APEX_CLOCK && !current_is(m_cur[0], m_cur[1], m_cur[2], m_cur[3])) begin
        fail($sformatf("tick %0d: current copy changed before the apex, clock %0d", tick, n + 1));
      end
      if (n < APEX_CLOCK && outer_exp.ref_tick != ref_tick) begin
        fail($sformatf("tick %0d: count changed before the apex, clock %0d", tick, n + 1));
      end
      if (n == APEX_CLOCK) log_current();
    end
    apex = 1'b0;

    if (!outer) begin
      if (!current_is(m_cur[0], m_cur[1], m_cur[2], m_cur[3])) begin
        fail($sformatf("tick %0d: current copy changed in a tick of another phase", tick));
      end
      if (done_clock >= 0 || change_clock >= 0)
        fail($sformatf("tick %0d: unit ran in a tick of another phase", tick));
      tick++;
      return;
    end
    if (done_clock != DONE_CLOCK) fail($sformatf("tick %0d: done at clock %0d", tick, done_clock));
    if (change_clock >= 0 && change_clock != EVAL_CLOCK + 1) begin
      fail($sformatf("tick %0d: change event at clock %0d", tick, change_clock));
    end
    if (trip_clock >= 0 && trip_clock != EVAL_CLOCK + 1) begin
      fail($sformatf("tick %0d: trip event at clock %0d", tick, trip_clock));
    end

    // Compare with the floating-point model
    model_tick(run_tick, tripped_tick, cfg_tick);
    if (stat.state != m_state)
      fail($sformatf("tick %0d: state %s expected %s", tick, stat.state.name(), m_state.name()));
    if (int'(stat.state_ticks) != m_ticks)
      fail($sformatf("tick %0d: state ticks %0d expected %0d", tick, stat.state_ticks, m_ticks));
    if ((change_clock >= 0) != m_change)
      fail($sformatf("tick %0d: change event %0d expected %0d", tick, change_clock >= 0, m_change));
    if ((trip_clock >= 0) != m_trip)
      fail($sformatf("tick %0d: trip event %0d expected %0d", tick, trip_clock >= 0, m_trip));
    // A radicand of a few LSBs gives a root of a few thousandths, so the
    // active current is compared more loosely where little of it is left.
    id_tol = (m_idmax < 0.05) ? 5.0e-3 : 1.0e-3;
    check_close($sformatf("tick %0d x", tick), to_real(regs[OUTER_R_INT]), m_x, id_tol);
    check_close($sformatf("tick %0d id+", tick), to_real(regs[OUTER_R_ID_P_REF]), m_id, id_tol);
    check_close($sformatf("tick %0d iq+", tick), to_real(regs[OUTER_R_IQ_P_REF]), m_iq, TOL);
    check_close($sformatf("tick %0d id-", tick), to_real(regs[OUTER_R_ID_N_REF]), m_ind, TOL);
    check_close($sformatf("tick %0d iq-", tick), to_real(regs[OUTER_R_IQ_N_REF]), m_inq, TOL);
    if (u_outer.skip_clamp != m_skip) begin
      fail($sformatf("tick %0d: clamp skip %0d expected %0d", tick, u_outer.skip_clamp, m_skip));
    end
    check_bound();

    // The apex moved this tick's references and their count
    for (int i = 0; i < 4; i++) m_cur[i] = regs[OUTER_R_ID_P_REF+i];
    if (!current_is(m_cur[0], m_cur[1], m_cur[2], m_cur[3])) begin
      fail($sformatf("tick %0d: current copy differs from the next copy after the apex", tick));
    end
    m_count = (m_count + 1) % 256;
    if (int'(outer_exp.ref_tick) != m_count) begin
      fail($sformatf("tick %0d: count %0d expected %0d", tick, outer_exp.ref_tick, m_count));
    end
    tick++;
  endtask

  // Peak phase current against IMAX
  // The root bounds the delivered reference while it fits in d. Otherwise id+
  // is at most the floor, which the reactive references leave room for.
  real worst_excess;

  task automatic check_bound();
    real id;
    real iq;
    real ind;
    real inq;
    real total;
    real imax;
    real excess;
    imax = to_real(coef.imax);
    id   = to_real(regs[OUTER_R_ID_P_REF]);
    iq   = to_real(regs[OUTER_R_IQ_P_REF]);
    if (m_root_rules && m_iq_del * m_iq_del <= pos(imax - m_ineg_lim) ** 2) begin
      iq = m_iq_del;
    end
    ind = to_real(regs[OUTER_R_ID_N_REF]);
    inq = to_real(regs[OUTER_R_IQ_N_REF]);
    total = $sqrt(id * id + iq * iq) + $sqrt(ind * ind + inq * inq);
    excess = total - imax;
    if (excess > worst_excess) worst_excess = excess;
    if (imax - m_ineg_lim >= 0.1 && excess > 1.0e-4) begin
      fail($sformatf("tick %0d: |I+| + |I-| = %.6f above IMAX %.6f", tick, total, imax));
    end
  endtask

  task automatic reset_all(input int length);
    rst_n = 1'b0;
    start = 1'b0;
    apex = 1'b0;
    help_start = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    $fwrite(log_fd, "Z\n");
  endtask

  task automatic idle_tick();
    do_tick(1'b0);
  endtask

  // Run n outer ticks with the three other ticks between them
  task automatic outer_ticks(input int n);
    repeat (n) begin
      do_tick(1'b1);
      repeat (3) idle_tick();
    end
  endtask

  task automatic nominal_grid();
    vp = 1.0;
    vn = 1.0;
    vp_mag = 1.0;
    vn_mag = 0.0;
    vn_d = 0.0;
    vn_q = 0.0;
    id_n_filt = 0.0;
    iq_n_filt = 0.0;
    no_cut();
  endtask

  task automatic no_cut();
    cut_d = 0.0;
    cut_q = 0.0;
    cut_d_act = 1'b0;
    cut_q_act = 1'b0;
    cut_ilim = 1'b0;
  endtask

  // Helper against exact integer arithmetic
  function automatic longint unsigned isqrt(input longint unsigned value);
    longint unsigned root;
    root = longint'($sqrt(real'(value)));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  task automatic help_op(input bit root, input logic [31:0] num, input logic [31:0] den);
    longint unsigned expected;
    int n;
    int clocks_taken;
    if (root) begin
      expected = num[31] ? 0 : isqrt(longint'(num) << 20);
    end else if (num >= den) begin
      expected = 65536;
    end else begin
      expected = (longint'(num) << 16) / longint'(den);
    end
    help_start = 1'b1;
    help_root  = root;
    help_num   = num;
    help_den   = den;
    @(negedge clk);
    help_start = 1'b0;
    help_num = $urandom;
    help_den = $urandom;
    n = 0;
    while (help_busy && n < 40) begin
      @(negedge clk);
      n++;
    end
    clocks_taken = n;
    if (clocks_taken != (root ? int'(OUTER_ROOT_CLOCKS) : int'(OUTER_DIV_CLOCKS))) begin
      fail($sformatf("helper took %0d clocks", clocks_taken));
    end
    if (longint'(help_result) != expected || help_is_root != root) begin
      fail($sformatf(
           "helper %s %08h %08h: result %0d expected %0d",
           root ? "root" : "divide",
           num,
           den,
           help_result,
           expected
           ));
    end
  endtask

  task automatic case_helper();
    logic [31:0] edges[] = '{
        32'd0,
        32'd1,
        32'd2,
        32'd3,
        32'h0000_FFFF,
        32'h0010_0000,
        32'h0040_0000,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'hFFFF_FFFF
    };
    foreach (edges[i]) begin
      help_op(1'b1, edges[i], 32'd0);
      foreach (edges[j]) help_op(1'b0, edges[i], edges[j]);
    end
    for (int i = 0; i < 2000; i++) begin
      help_op(1'b1, $urandom_range(0, 3) == 0 ? $urandom : 32'($urandom_range(0, 1 << 23)), 32'd0);
      help_op(1'b0, $urandom >> $urandom_range(0, 31), $urandom >> $urandom_range(0, 31));
    end
    $display("outer: helper checked on %0d operations",
             2 * 2000 + edges.size() * (edges.size() + 1));
  endtask

  // Supervisor transitions
  task automatic expect_state(input sup_state_e state, input string where);
    if (stat.state != state)
      fail($sformatf("%s: state %s expected %s", where, stat.state.name(), state.name()));
  endtask

  task automatic case_supervisor();
    outer_cfg_t reset_cfg;
    reset_cfg = outer_cfg_t'(OUTER_CFG_RESET);
    nominal_grid();
    run = 1'b1;
    cfg.ramp = 16'd5;
    outer_ticks(2);
    expect_state(SUP_NORMAL, "nominal");

    // NORMAL to SAG, hysteresis, RECOVERY and back to NORMAL
    vp_mag = 0.6;
    outer_ticks(3);
    expect_state(SUP_SAG, "sag");
    vp_mag = 0.93;
    outer_ticks(2);
    expect_state(SUP_SAG, "inside the hysteresis");
    vp_mag = 0.97;
    outer_ticks(1);
    expect_state(SUP_RECOVERY, "recovery");
    outer_ticks(4);
    expect_state(SUP_RECOVERY, "recovery ramp");
    outer_ticks(1);
    expect_state(SUP_NORMAL, "end of the ramp");

    // RECOVERY back to SAG
    vp_mag = 0.5;
    outer_ticks(2);
    vp_mag = 1.0;
    outer_ticks(2);
    vp_mag = 0.7;
    outer_ticks(1);
    expect_state(SUP_SAG, "second sag during recovery");
    vp_mag = 1.0;
    outer_ticks(8);
    expect_state(SUP_NORMAL, "after the second sag");

    // RAMP of 0 and 1, with a negative-sequence gain so that w shows
    coef.k_neg = coef_word(0.5, 14);
    vn_d = 0.1;
    vn_q = -0.05;
    vn_mag = 0.112;
    for (int ramp = 0; ramp < 2; ramp++) begin
      cfg.ramp = 16'(ramp);
      vp_mag   = 0.5;
      outer_ticks(2);
      vp_mag = 1.0;
      outer_ticks(1);
      expect_state(SUP_RECOVERY, "short ramp");
      if (regs[OUTER_R_ID_N_REF] == '0)
        fail($sformatf("RAMP %0d: no negative sequence in the recovery tick", ramp));
      outer_ticks(1);
      expect_state(SUP_NORMAL, "short ramp done");
    end
    coef.k_neg = '0;
    nominal_grid();
    cfg.ramp = 16'd5;

    // Host clear between F and S, latched at F
    cfg.env_v = '0;
    cfg.env_t = '0;
    cfg.env_v[0] = q_word(0.3);
    cfg.env_t[0] = 32'd2;
    vp_mag = 0.25;
    outer_ticks(1);
    tripped = 1'b1;
    outer_ticks(1);
    expect_state(SUP_TRIP, "trip before the clear");
    run = 1'b0;
    host_clock = 40;
    host_tripped = 1'b0;
    host_cfg = cfg;
    outer_ticks(1);
    expect_state(SUP_TRIP, "clear at F+40 waits for the next F");
    outer_ticks(1);
    expect_state(SUP_NORMAL, "clear seen at F");
    run = 1'b1;
    cfg.env_t[0] = 32'd0;
    vp_mag = 0.85;
    cfg.sag_enter = q_word(0.8);
    cfg.sag_exit = q_word(0.82);
    outer_ticks(1);
    expect_state(SUP_NORMAL, "above a lowered threshold");

    // Configuration write between F and S, latched at F
    host_clock = 100;
    host_tripped = 1'b0;
    host_cfg = cfg;
    host_cfg.sag_enter = q_word(0.9);
    host_cfg.sag_exit = q_word(0.95);
    outer_ticks(1);
    expect_state(SUP_NORMAL, "threshold written at F+100 waits for the next F");
    outer_ticks(1);
    expect_state(SUP_SAG, "threshold seen at F");
    vp_mag = 1.0;
    outer_ticks(7);
    expect_state(SUP_NORMAL, "after the host writes");

    // Envelope of each breakpoint, then trip, hold and clear
    for (int i = 0; i < 4; i++) begin
      cfg.env_v = '0;
      cfg.env_t = '0;
      cfg.env_v[i] = q_word(0.3 + 0.1 * i);
      cfg.env_t[i] = 32'(3 + i);
      vp_mag = 0.25 + 0.1 * i;
      outer_ticks(2 + i);
      expect_state(SUP_SAG, "below the envelope");
      tripped = 1'b1;
      outer_ticks(1);
      expect_state(SUP_TRIP, "envelope ran out");
      run = 1'b0;
      vp_mag = 1.0;
      outer_ticks(3);
      expect_state(SUP_TRIP, "held while tripped");
      tripped = 1'b0;
      outer_ticks(1);
      expect_state(SUP_NORMAL, "trip cleared");
      run = 1'b1;
      outer_ticks(1);
    end

    // A breakpoint left before its time restarts its count
    cfg.env_v = '0;
    cfg.env_t = '0;
    cfg.env_v[0] = q_word(0.3);
    cfg.env_t[0] = 32'd4;
    vp_mag = 0.2;
    outer_ticks(3);
    vp_mag = 0.35;
    outer_ticks(1);
    vp_mag = 0.2;
    outer_ticks(3);
    expect_state(SUP_SAG, "envelope count restarted");
    vp_mag = 1.0;
    outer_ticks(7);

    // Trip that imb_prot does not latch
    vp_mag = 0.2;
    outer_ticks(4);
    expect_state(SUP_TRIP, "unlatched trip");
    outer_ticks(1);
    expect_state(SUP_NORMAL, "unlatched trip returns");
    vp_mag = 1.0;
    outer_ticks(7);

    // SUP_EN and run low force NORMAL
    vp_mag = 0.5;
    outer_ticks(1);
    expect_state(SUP_SAG, "sag before disable");
    cfg.sup_en = 1'b0;
    outer_ticks(2);
    expect_state(SUP_NORMAL, "supervisor disabled");
    cfg.sup_en = 1'b1;
    outer_ticks(1);
    expect_state(SUP_SAG, "supervisor enabled again");
    run = 1'b0;
    outer_ticks(2);
    expect_state(SUP_NORMAL, "not running");
    run = 1'b1;
    cfg = reset_cfg;
    vp_mag = 1.0;
    outer_ticks(3);
  endtask

  // Current limit with reactive priority
  // With the floor at 0 this is the pure reactive priority.
  task automatic case_limit();
    nominal_grid();
    run = 1'b1;
    coef.i_floor = '0;
    coef.vdc_ref = q_word(1.0);
    coef.ki_ts_dc = coef_word(0.05, 20);
    outer_ticks(20);

    // Measured |I-| left out in NORMAL
    id_n_filt = 0.18;
    iq_n_filt = -0.24;
    outer_ticks(2);
    check_close("NORMAL id+ with a measured |I-|", to_real(regs[OUTER_R_ID_P_REF]), 1.0, 1.0e-4);
    id_n_filt = 0.0;
    iq_n_filt = 0.0;

    // Deep balanced sag: the curve takes the whole current
    vp_mag = 0.3;
    outer_ticks(10);
    check_close("full reactive iq+", to_real(regs[OUTER_R_IQ_P_REF]), -1.0, TOL);

    // Moderate sag: reactive first, the rest active
    vp_mag = 0.6;
    outer_ticks(10);
    check_close("moderate sag iq+", to_real(regs[OUTER_R_IQ_P_REF]), -0.6, TOL);
    check_close("moderate sag id+", to_real(regs[OUTER_R_ID_P_REF]), 0.8, 1.0e-3);

    // Measured |I-| above the zero reference counted in the sag
    id_n_filt = 0.18;
    iq_n_filt = -0.24;
    outer_ticks(10);
    check_close("limit |I-|", m_ineg_lim, 0.3, 1.0e-4);
    check_close("id+ with a measured |I-|", to_real(regs[OUTER_R_ID_P_REF]), $sqrt(0.49 - 0.36),
                1.0e-3);
    id_n_filt = 0.0;
    iq_n_filt = 0.0;

    // Unbalanced sag with negative-sequence injection scaled with iq+
    coef.k_neg = coef_word(2.0, 14);
    vp_mag = 0.6;
    vn_mag = 0.3;
    vn_d = 0.18;
    vn_q = -0.24;
    outer_ticks(10);
    check_close("scaled iq+", to_real(regs[OUTER_R_IQ_P_REF]), -0.6 / 1.2, TOL);
    check_close("scaled id-", to_real(regs[OUTER_R_ID_N_REF]), -0.48 / 1.2, TOL);
    check_close("scaled iq-", to_real(regs[OUTER_R_IQ_N_REF]), -0.36 / 1.2, TOL);

    // Reduced IMAX and a large K_NEG
    coef.imax  = q_word(0.8);
    coef.k_neg = coef_word(-6.0, 14);
    for (int i = 0; i < 20; i++) begin
      vp_mag = 0.2 + 0.04 * i;
      vn_mag = 0.02 * i;
      vn_d   = 0.6 * vn_mag;
      vn_q   = 0.8 * vn_mag;
      outer_ticks(1);
    end
    vn_mag = 0.0;
    vn_d = 0.0;
    vn_q = 0.0;

    // IMAX above 1 pu, where d + |iq+| passes 2 pu
    coef.imax = q_word(1.4);
    coef.k_neg = '0;
    vp_mag = 0.3;
    outer_ticks(20);
    check_close("id+ with IMAX 1.4", to_real(regs[OUTER_R_ID_P_REF]), $sqrt(1.96 - 1.0), 1.0e-4);
    vp_mag = 1.0;
    coef   = outer_coef_t'(OUTER_BANK_RESET);
    outer_ticks(10);
    $display("outer: largest excess of |I+| + |I-| over IMAX %.3g pu", worst_excess);
  endtask

  // DC-link PI, its clamp and the reactive modes
  task automatic case_dcloop();
    nominal_grid();
    run = 1'b1;

    // Link above its reference integrates up to the available current
    vp  = 1.5;
    vn  = 1.5;
    outer_ticks(30);
    coef.ki_ts_dc = coef_word(0.05, 20);
    outer_ticks(60);
    check_close("integrator at the limit", to_real(regs[OUTER_R_INT]), 1.0, 2.0e-6);
    check_close("output at the limit", to_real(regs[OUTER_R_ID_P_REF]), 1.0, 2.0e-6);

    // Release: the output leaves the limit in the first tick
    vp = 0.95;
    vn = 0.95;
    outer_ticks(1);
    if (to_real(regs[OUTER_R_ID_P_REF]) > 0.99) fail("output stayed at the limit after release");
    outer_ticks(20);

    // Reactive set-point takes the available current away
    coef.q_ref = q_word(-0.8);
    vp = 1.1;
    vn = 1.1;
    outer_ticks(20);
    check_close("integrator inside the reduced limit", to_real(regs[OUTER_R_INT]), 0.6, 1.0e-5);

    // Droop
    cfg.droop = 1'b1;
    for (int i = 0; i < 8; i++) begin
      vp_mag = 0.92 + 0.03 * i;
      outer_ticks(1);
    end
    cfg.droop = 1'b0;
    coef = outer_coef_t'(OUTER_BANK_RESET);
    vp = 1.0;
    vn = 1.0;
    vp_mag = 1.0;
    outer_ticks(10);
  endtask

  // Integrator held while not running or tripped
  task automatic case_hold();
    nominal_grid();
    vp  = 1.08;
    vn  = 1.08;
    run = 1'b0;
    outer_ticks(20);
    if (regs[OUTER_R_INT] != '0) fail("integrator not held at zero while stopped");
    run = 1'b1;
    outer_ticks(1);
    check_close("first tick integrator", to_real(regs[OUTER_R_INT]), coef_value(coef.ki_ts_dc, 20
                ) * 0.16, 2.0e-6);
    outer_ticks(10);

    // Supervisor trip holds the integrator
    cfg.env_v[0] = q_word(0.5);
    cfg.env_t[0] = 32'd2;
    vp_mag = 0.3;
    tripped = 1'b1;
    outer_ticks(2);
    expect_state(SUP_TRIP, "trip for the hold");
    if (regs[OUTER_R_INT] != '0) fail("integrator not zero in TRIP");
    tripped = 1'b0;
    vp_mag  = 1.0;
    outer_ticks(2);
    expect_state(SUP_NORMAL, "after the hold trip");
    cfg = outer_cfg_t'(OUTER_CFG_RESET);
    outer_ticks(5);
  endtask

  // Integrator and recovery ramp held against the cut, delivered reactive current
  task automatic check_int(input string name, input real expected);
    check_close(name, to_real(regs[OUTER_R_INT]), expected, 1.0e-5);
  endtask

  task automatic case_cut();
    real x_before;
    nominal_grid();
    run = 1'b1;
    coef.ki_ts_dc = coef_word(0.05, 20);

    // Link above its reference steps up, held while id+ is cut below the request
    vp = 1.05;
    vn = 1.05;
    outer_ticks(4);
    x_before = to_real(regs[OUTER_R_INT]);
    cut_d = -0.2;
    cut_d_act = 1'b1;
    outer_ticks(3);
    check_int("upward step against a cut below", x_before);
    cut_d = 0.2;
    outer_ticks(2);
    check_int("upward step away from a cut above", x_before + 2.0 * 0.005);

    // Link below its reference steps down, held while id+ is cut above the request
    vp = 0.95;
    vn = 0.95;
    cut_d = 0.2;
    x_before = to_real(regs[OUTER_R_INT]);
    outer_ticks(3);
    check_int("downward step against a cut above", x_before);
    cut_d = -0.2;
    outer_ticks(2);
    check_int("downward step away from a cut below", x_before - 2.0 * 0.005);

    // A negative gain turns the step, and the flag decides
    coef.ki_ts_dc = coef_word(-0.05, 20);
    x_before = to_real(regs[OUTER_R_INT]);
    outer_ticks(2);
    check_int("negative gain, upward step against a cut below", x_before);
    cut_d_act = 1'b0;
    outer_ticks(2);
    check_int("cut value without its flag", x_before + 2.0 * 0.005);

    // A held integrator is still clamped when reactive current takes the room
    coef.ki_ts_dc = coef_word(0.1, 20);
    no_cut();
    vp = 1.25;
    vn = 1.25;
    outer_ticks(24);
    check_int("integrator at the limit", 1.0);
    cut_d = -0.2;
    cut_d_act = 1'b1;
    coef.q_ref = q_word(-0.8);
    outer_ticks(1);
    check_int("held integrator unclamped in the tick of the step", 1.0);
    outer_ticks(1);
    check_int("held integrator clamped to the new limit", 0.6);
    no_cut();

    // The limit follows the reactive current that imb_cc delivers after its cut
    coef.q_ref = q_word(-0.9);
    outer_ticks(4);
    check_close("id+ under an uncut -0.9 pu", to_real(regs[OUTER_R_ID_P_REF]), $sqrt(0.19), 1.0e-4);
    cut_q = 0.4;
    cut_q_act = 1'b1;
    outer_ticks(12);
    check_close("id+ with -0.5 pu delivered", to_real(regs[OUTER_R_ID_P_REF]), $sqrt(0.75), 1.0e-4);
    check_close("iq+ keeps its reference", to_real(regs[OUTER_R_IQ_P_REF]), -0.9, TOL);
    cut_q = -0.1;
    outer_ticks(2);
    check_close("id+ at the floor with -1.0 pu delivered", to_real(regs[OUTER_R_ID_P_REF]), 0.04,
                1.0e-4);
    no_cut();
    coef.q_ref = '0;
    coef.ki_ts_dc = coef_word(0.05, 20);
    vp = 1.0;
    vn = 1.0;
    outer_ticks(4);

    // Recovery ramp from a -0.4 pu curve to a zero set-point, rising by 0.05 pu a tick
    cfg.ramp = 16'd8;
    vp_mag   = 0.7;
    outer_ticks(2);
    expect_state(SUP_SAG, "sag before the ramp");
    vp_mag = 1.0;
    outer_ticks(3);
    expect_ramp(2, -0.3, "ramp running");
    cut_q = -0.1;
    cut_q_act = 1'b1;
    outer_ticks(3);
    expect_ramp(2, -0.3, "ramp held by a cut below");
    cut_q = 0.1;
    outer_ticks(5);
    expect_ramp(7, -0.05, "ramp away from a cut above");
    cut_q = -0.1;
    outer_ticks(2);
    expect_ramp(7, -0.05, "end of the ramp held");
    no_cut();
    outer_ticks(1);
    expect_state(SUP_NORMAL, "ramp ends once released");
    cfg  = outer_cfg_t'(OUTER_CFG_RESET);
    coef = outer_coef_t'(OUTER_BANK_RESET);
    outer_ticks(4);
    $display("outer: cut case done");
  endtask

  // Clamp skipped in the outer tick in which a reference steps
  task automatic expect_skip(input string where, input bit skip);
    if (m_skip != skip) fail($sformatf("%s: model skip %0d expected %0d", where, m_skip, skip));
  endtask

  task automatic case_skip();
    real root;
    outer_coef_t reset_coef;
    reset_coef = outer_coef_t'(OUTER_BANK_RESET);
    nominal_grid();
    run = 1'b1;
    coef.ki_ts_dc = coef_word(0.1, 20);
    vp = 1.25;
    vn = 1.25;
    outer_ticks(24);
    check_int("integrator at the limit", 1.0);
    vp = 1.0;
    vn = 1.0;
    outer_ticks(2);

    // Q_REF step without a cut: unclamped once, then clamped to the uncut remainder
    coef.q_ref = q_word(-0.9);
    outer_ticks(1);
    expect_skip("Q_REF step", 1'b1);
    check_int("integrator kept in the tick of the step", 1.0);
    root = $sqrt(0.19);
    check_close("output bounded in the step", to_real(regs[OUTER_R_ID_P_REF]), root, 1.0e-4);
    outer_ticks(1);
    expect_skip("after the step", 1'b0);
    check_root("integrator clamped in the next tick", $sqrt(0.19));

    // Q_REF step that imb_cc cuts from the next tick: the clamp sees the cut remainder
    coef.q_ref = '0;
    vp = 1.25;
    vn = 1.25;
    outer_ticks(12);
    check_int("integrator back at the limit", 1.0);
    vp = 1.0;
    vn = 1.0;
    coef.q_ref = q_word(-0.9);
    outer_ticks(1);
    check_int("integrator kept before the cut", 1.0);
    cut_q = 0.5;
    cut_q_act = 1'b1;
    outer_ticks(1);
    check_root("integrator clamped to the cut remainder", $sqrt(0.84));
    no_cut();
    coef.q_ref = '0;
    outer_ticks(2);

    // Droop moving iq+ by less than the step every tick keeps the clamp in every tick
    coef.k_droop = coef_word(7.5, 14);
    cfg.droop = 1'b1;
    vp = 1.25;
    vn = 1.25;
    outer_ticks(8);
    vp = 1.0;
    vn = 1.0;
    for (int i = 1; i <= 24; i++) begin
      vp_mag = 1.0 - 0.004 * i;
      outer_ticks(1);
      expect_skip("droop", 1'b0);
    end
    root = $sqrt(1.0 - (7.5 * 0.096) ** 2);
    check_close("droop iq+", to_real(regs[OUTER_R_IQ_P_REF]), -7.5 * 0.096, TOL);
    check_root("integrator clamped along the droop", root);
    cfg.droop = 1'b0;
    coef.k_droop = reset_coef.k_droop;
    vp_mag = 1.0;
    outer_ticks(2);

    // IMAX steps above and below the step size
    vp = 1.25;
    vn = 1.25;
    outer_ticks(8);
    vp = 1.0;
    vn = 1.0;
    coef.imax = q_word(0.97);
    outer_ticks(1);
    expect_skip("small IMAX step", 1'b0);
    check_int("integrator clamped to a slightly lower IMAX", 0.97);
    coef.imax = q_word(0.5);
    outer_ticks(1);
    expect_skip("IMAX step", 1'b1);
    check_int("integrator kept in the tick of the IMAX step", 0.97);
    outer_ticks(1);
    check_int("integrator clamped after the IMAX step", 0.5);
    coef.imax = q_word(1.0);
    vp = 1.25;
    vn = 1.25;
    outer_ticks(12);

    // |I-| step in a sag, the measured |I-| left at zero
    // The integrator reaches the limit in NORMAL above, because it takes an
    // eighth of the gain in SAG.
    cfg.ramp = 16'd2;
    coef.i_floor = '0;
    coef.k_neg = coef_word(2.0, 14);
    vp_mag = 0.85;
    outer_ticks(4);
    vp = 1.0;
    vn = 1.0;
    outer_ticks(1);
    x_check_sag();
    vn_mag = 0.2;
    vn_d   = 0.12;
    vn_q   = -0.16;
    outer_ticks(1);
    expect_skip("|I-| step", 1'b1);
    outer_ticks(1);
    expect_skip("after the |I-| step", 1'b0);
    check_root("integrator clamped after the |I-| step", $sqrt(0.6 * 0.6 - 0.1 * 0.1));
    nominal_grid();
    coef.k_neg   = '0;
    coef.i_floor = reset_coef.i_floor;
    outer_ticks(8);

    // A step of 0x7FFF_FFFF never skips, and a step of 0 skips on any change
    coef.ref_step = 32'h7FFF_FFFF;
    vp = 1.25;
    vn = 1.25;
    outer_ticks(10);
    vp = 1.0;
    vn = 1.0;
    coef.q_ref = q_word(-0.9);
    outer_ticks(1);
    expect_skip("largest step", 1'b0);
    check_root("integrator clamped in the tick of the step", $sqrt(0.19));
    coef.ref_step = '0;
    coef.q_ref = q_word(-0.8999);
    outer_ticks(1);
    expect_skip("zero step", 1'b1);
    outer_ticks(1);
    expect_skip("zero step, no change", 1'b0);
    coef = outer_coef_t'(OUTER_BANK_RESET);
    cfg  = outer_cfg_t'(OUTER_CFG_RESET);
    nominal_grid();
    outer_ticks(4);
    $display("outer: skip case done, reference count %0d", outer_exp.ref_tick);
  endtask

  // Integrator at the remainder of a sag without I-
  task automatic x_check_sag();
    expect_state(SUP_SAG, "sag for the |I-| step");
    check_root("integrator at the sag remainder", $sqrt(1.0 - 0.1 * 0.1));
  endtask

  // Roots carry the rounding of the radicand factors
  task automatic check_root(input string name, input real expected);
    check_close(name, to_real(regs[OUTER_R_INT]), expected, 1.0e-4);
  endtask

  task automatic expect_ramp(input int ticks, input real iq, input string where);
    expect_state(SUP_RECOVERY, where);
    if (int'(stat.state_ticks) != ticks)
      fail($sformatf("%s: ramp at tick %0d expected %0d", where, stat.state_ticks, ticks));
    check_close({where, " iq+"}, to_real(regs[OUTER_R_IQ_P_REF]), iq, TOL);
  endtask

  // Import floor
  task automatic expect_refs(input string where, input real iq, input real id);
    check_close({where, " iq+"}, to_real(regs[OUTER_R_IQ_P_REF]), iq, TOL);
    check_close({where, " id+"}, to_real(regs[OUTER_R_ID_P_REF]), id, 1.0e-4);
  endtask

  task automatic case_floor();
    logic [OUTER_BANK_WORDS-1:0][31:0] reset_words;
    reset_words = OUTER_BANK_RESET;
    if (reset_words[OUTER_K_I_FLOOR] != 32'h0000_A3D7 || OUTER_BANK_WMASK[OUTER_K_I_FLOOR] != '1
        || coef.i_floor != reset_words[OUTER_K_I_FLOOR]) begin
      fail($sformatf(
           "I_FLOOR reset %08h mask %08h",
           reset_words[OUTER_K_I_FLOOR],
           OUTER_BANK_WMASK[OUTER_K_I_FLOOR]
           ));
    end
    nominal_grid();
    run = 1'b1;
    coef.ki_ts_dc = coef_word(0.1, 20);
    vp = 1.25;
    vn = 1.25;
    vp_mag = 0.3;
    outer_ticks(6);
    expect_refs("reset floor in a deep sag", -0.96, $sqrt(1.0 - 0.96 * 0.96));

    // Floor 0 gives the whole current to the curve
    coef.i_floor = '0;
    outer_ticks(3);
    expect_refs("floor 0", -1.0, 0.0);

    // A floor above the remainder scales the reactive part down
    // The deep sag gives the integrator an eighth of the gain, so it needs
    // about 35 outer ticks to the new limit.
    coef.i_floor = q_word(0.5);
    outer_ticks(40);
    expect_refs("floor 0.5", -0.5, $sqrt(0.75));

    // Delivered reactive current beyond the room leaves the floor
    coef.i_floor = q_word(0.3);
    cut_q = -0.3;
    cut_q_act = 1'b1;
    outer_ticks(3);
    expect_refs("floor 0.3 with -1.0 pu delivered", -0.7, 0.3);
    no_cut();

    // The floor is bounded by 0 and IMAX
    coef.i_floor = q_word(-0.2);
    outer_ticks(3);
    expect_refs("negative floor", -1.0, 0.0);
    coef.i_floor = q_word(1.5);
    outer_ticks(60);
    expect_refs("floor above IMAX", 0.0, 1.0);

    // Floor with the negative sequence scaled in
    coef.i_floor = q_word(0.1);
    coef.k_neg = coef_word(2.0, 14);
    vp_mag = 0.6;
    vn_mag = 0.3;
    vn_d = 0.18;
    vn_q = -0.24;
    outer_ticks(6);
    expect_refs("floor 0.1 with I-", -0.6 * 0.9 / 1.2, $sqrt(0.55 * 0.55 - 0.45 * 0.45));
    check_close("|I-| with the floor", to_real(regs[OUTER_R_I_NEG]), 0.6 * 0.9 / 1.2, TOL);
    nominal_grid();
    coef = outer_coef_t'(OUTER_BANK_RESET);
    outer_ticks(4);
    $display("outer: floor case done");
  endtask

  // Reset values, the first tick, reset in mid-tick
  task automatic case_reset();
    if (stat != '0 || outer_exp.id_p_ref != '0 || outer_exp.iq_p_ref != '0
        || outer_exp.id_n_ref != '0 || outer_exp.iq_n_ref != '0 || !outer_exp.ref_cur_valid) begin
      fail("state after reset");
    end
    for (int r = 0; r < int'(OUTER_N_REGS); r++) begin
      if (regs[r] != '0) fail($sformatf("r%0d not zero after reset", r));
    end
    nominal_grid();
    vp  = 1.05;
    vn  = 1.05;
    run = 1'b1;
    outer_ticks(6);
    vp_mag = 0.5;
    outer_ticks(2);

    // Reset in the middle of an outer tick, then a strobe in the first clock after it
    for (int clock = 20; clock < 280; clock += 65) begin
      reset_in_tick = 1'b1;
      reset_clock   = clock;
      do_tick(1'b1);
      reset_in_tick = 1'b0;
      rst_n = 1'b0;
      @(negedge clk);
      reset_all(1 + clock % 3);
      if (stat != '0 || outer_exp.id_p_ref != '0 || outer_exp.iq_p_ref != '0) begin
        fail($sformatf("state after a reset at clock %0d", clock));
      end
      outer_ticks(3);
    end
    vp_mag = 1.0;
    outer_ticks(3);
  endtask

  // Dump the compiled table for the document check
  task automatic dump_table();
    int table_fd;
    table_fd = $fopen("outer_table.log", "w");
    for (int k = 0; k < int'(OUTER_N_STEPS); k++) begin
      $fwrite(table_fd, "S %0d %016h\n", k, OUTER_TABLE[k]);
    end
    for (int word = 0; word < int'(OUTER_BANK_WORDS); word++) begin
      $fwrite(table_fd, "K %0d %08h %08h\n", word, OUTER_BANK_RESET[word], OUTER_BANK_WMASK[word]);
    end
    for (int word = 0; word < int'(OUTER_CFG_WORDS); word++) begin
      $fwrite(table_fd, "G %0d %08h %08h\n", word, OUTER_CFG_RESET[word], OUTER_CFG_WMASK[word]);
    end
    $fclose(table_fd);
  endtask

  // Run the selected case
  string test_case;
  int    seed;

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("outer: case %s, seed %0d", test_case, seed);
    $fflush();
    errors = 0;
    tick = 0;
    worst_excess = -1.0;
    reset_in_tick = 1'b0;
    run = 1'b0;
    tripped = 1'b0;
    phase = '0;
    cc_exp = '0;
    sync_exp = '0;
    dc_exp = '0;
    help_root = 1'b0;
    help_num = '0;
    help_den = '0;
    cfg = outer_cfg_t'(OUTER_CFG_RESET);
    coef = outer_coef_t'(OUTER_BANK_RESET);
    nominal_grid();
    log_fd = $fopen("outer_ticks.log", "w");
    dump_table();
    reset_all(4);

    case (test_case)
      "helper": case_helper();
      "supervisor": case_supervisor();
      "limit": case_limit();
      "cut": case_cut();
      "floor": case_floor();
      "dcloop": case_dcloop();
      "hold": case_hold();
      "skip": case_skip();
      "reset": case_reset();
      default: fail($sformatf("unknown case %s", test_case));
    endcase

    repeat (4) @(negedge clk);
    $fclose(log_fd);
    $display("outer: %0d ticks, %0d clocks simulated", tick, clocks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
