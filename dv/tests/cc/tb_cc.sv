// Current control testbench
module tb_cc;

  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 3_000_000;
  localparam int unsigned TICK_CLOCKS = 200;
  localparam int unsigned SYNC_EXPORT_CLOCK = 60;
  localparam int unsigned RUN_TOGGLE_CLOCK = 80;
  localparam real PI = 3.14159265358979323846;
  localparam real SQRT3 = 1.73205080756887729353;
  localparam real OMEGA_BASE = 2.0 * PI * 50.0;
  localparam real TS = 62.5e-6;
  localparam real TOL = 2.0e-4;
  localparam real LSB = 1.0 / 1048576.0;

  // Device under test
  logic             clk;
  logic             rst_n;
  logic             start;
  logic             run;
  frame_t           frame;
  cc_coef_t         coef;
  sync_exp_t        sync_exp;
  mod_exp_t         mod_exp;
  cc_exp_t          cc_exp;
  q_t        [ 5:0] norm;
  logic             done;
  q_t        [63:0] regs;
  logic      [ 7:0] flags;

  imb_cc u_cc (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_frame   (frame),
      .i_run     (run),
      .i_coef    (coef),
      .i_sync_exp(sync_exp),
      .i_mod_exp (mod_exp),
      .o_exp     (cc_exp),
      .o_norm    (norm),
      .o_done    (done)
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
    kp = coef_value(words[CC_K_KP], 14);
    ki_ts = coef_value(words[CC_K_KI_TS], 18);
    x_dec = coef_value(words[CC_K_X_DEC], 14);
    k_ff = coef_value(words[CC_K_K_FF], 14);
    k_d = coef_value(words[CC_K_K_D], 14);
    int_max = to_real(q_t'(words[CC_K_INT_MAX]));
    out_max = to_real(q_t'(words[CC_K_OUT_MAX]));
    id_ref = to_real(q_t'(words[CC_K_ID_REF]));
    iq_ref = to_real(q_t'(words[CC_K_IQ_REF]));
    coef = cc_coef_t'(words);
  endtask

  // Plant state and unit inputs
  real theta;
  real omega;
  real vp_d;
  real vp_q;
  real ig_d;
  real ig_q;
  real icap_d;
  real icap_q;
  int  osr;
  real current  [6];
  real sin_used;
  real cos_used;

  // Pick the 1/R^3 mantissa and shift for an OSR
  function automatic norm_t norm_word(input int ratio);
    norm_t word;
    real   scale;
    int    shift;
    scale = 1048576.0 / (real'(ratio) ** 3);
    shift = 0;
    while (scale * (2.0 ** shift) < 65536.0) shift++;
    word.osr   = OSR_W'(ratio);
    word.shift = NORM_SHIFT_W'(shift);
    word.mant  = NORM_MANT_W'(round_real(scale * (2.0 ** shift)));
    return word;
  endfunction

  // Turn dq currents into the six raw words
  task automatic build_frame();
    real ig_alpha;
    real ig_beta;
    real ic_alpha;
    real ic_beta;
    real full_scale;
    longint raw;
    ig_alpha = ig_d * $cos(theta) - ig_q * $sin(theta);
    ig_beta = ig_d * $sin(theta) + ig_q * $cos(theta);
    ic_alpha = (ig_d + icap_d) * $cos(theta) - (ig_q + icap_q) * $sin(theta);
    ic_beta = (ig_d + icap_d) * $sin(theta) + (ig_q + icap_q) * $cos(theta);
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
    sync_exp.vp_dq_valid = 1'b0;
    sin_used = real'(sync_exp.sin_cur) / 65536.0;
    cos_used = real'(sync_exp.cos_cur) / 65536.0;
  endtask

  // Floating-point controller
  real model_xd;
  real model_xq;
  real model_ud;
  real model_uq;
  real model_id;
  real model_iq;
  real model_damp_alpha;
  real model_damp_beta;

  task automatic model_reset();
    model_xd = 0.0;
    model_xq = 0.0;
    model_ud = 0.0;
    model_uq = 0.0;
  endtask

  task automatic model_tick(input bit run_tick, input bit limit_tick);
    real ig_alpha;
    real ig_beta;
    real ic_alpha;
    real ic_beta;
    real ed;
    real eq;
    ig_alpha = (2.0 * current[0] - current[1] - current[2]) / 3.0;
    ig_beta = (current[1] - current[2]) / SQRT3;
    ic_alpha = (2.0 * current[3] - current[4] - current[5]) / 3.0;
    ic_beta = (current[4] - current[5]) / SQRT3;
    model_id = ig_alpha * cos_used + ig_beta * sin_used;
    model_iq = -ig_alpha * sin_used + ig_beta * cos_used;
    model_damp_alpha = k_d * (ig_alpha - ic_alpha);
    model_damp_beta = k_d * (ig_beta - ic_beta);
    ed = id_ref - model_id;
    eq = iq_ref - model_iq;
    if (!run_tick) begin
      model_xd = 0.0;
      model_xq = 0.0;
    end else begin
      if (!(limit_tick && ((ed < 0.0) == (model_ud < 0.0)))) begin
        model_xd = clip(model_xd + ki_ts * ed, int_max);
      end
      if (!(limit_tick && ((eq < 0.0) == (model_uq < 0.0)))) begin
        model_xq = clip(model_xq + ki_ts * eq, int_max);
      end
    end
    model_ud = clip(kp * ed + model_xd + k_ff * vp_d - x_dec * omega * model_iq, out_max);
    model_uq = clip(kp * eq + model_xq + k_ff * vp_q + x_dec * omega * model_id, out_max);
  endtask

  // Tick log for the bit-exact replay
  int log_fd;
  int tick;

  task automatic log_inputs(input bit run_tick, input bit limit_tick);
    $fwrite(log_fd, "T %0d %0d\n", tick, run_tick);
    $fwrite(log_fd, "F");
    for (int ch = 0; ch < int'(N_CH); ch++) $fwrite(log_fd, " %08h", 32'(frame.raw[ch]));
    $fwrite(log_fd, " %08h\n", 32'(frame.norm));
    $fwrite(log_fd, "B");
    for (int word = 0; word < int'(CC_BANK_WORDS); word++) begin
      $fwrite(log_fd, " %08h", coef[32*word+:32]);
    end
    $fwrite(log_fd, "\n");
    $fwrite(log_fd, "X %08h %05h %05h %08h %08h %0d\n", sync_exp.omega_cur, sync_exp.sin_cur,
            sync_exp.cos_cur, q_word(vp_d), q_word(vp_q), limit_tick);
  endtask

  task automatic log_result();
    $fwrite(log_fd, "R");
    for (int r = 0; r < 64; r++) $fwrite(log_fd, " %08h", regs[r]);
    $fwrite(log_fd, " %02h\n", flags);
  endtask

  // Run one tick: strobe, export v+dq, wait for done and compare
  int vref_p_clock;
  int vref_n_clock;
  int damp_clock;
  int done_clock;
  bit toggle_run;
  bit reset_in_tick;

  task automatic do_tick(input bit run_tick, input bit limit_tick);
    int n;
    build_frame();
    set_sync();
    mod_exp.limit_cur = limit_tick;
    mod_exp.limit_cur_valid = 1'b1;
    run = run_tick;
    log_inputs(run_tick, limit_tick);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    if (cc_exp.vref_p_valid || cc_exp.vref_n_valid || cc_exp.damp_valid) begin
      fail("export valid bits not cleared at the frame strobe");
    end
    n = 0;
    vref_p_clock = -1;
    vref_n_clock = -1;
    damp_clock = -1;
    done_clock = -1;
    while (done_clock < 0 && n < 400) begin
      @(negedge clk);
      n++;
      if (n == int'(SYNC_EXPORT_CLOCK)) begin
        sync_exp.vp_d = q_t'(q_word(vp_d));
        sync_exp.vp_q = q_t'(q_word(vp_q));
        sync_exp.vp_dq_valid = 1'b1;
      end
      if (toggle_run && n == int'(RUN_TOGGLE_CLOCK)) run = !run;
      if (reset_in_tick && n == int'(SYNC_EXPORT_CLOCK)) return;
      if (cc_exp.damp_valid && damp_clock < 0) damp_clock = n;
      if (cc_exp.vref_p_valid && vref_p_clock < 0) vref_p_clock = n;
      if (cc_exp.vref_n_valid && vref_n_clock < 0) vref_n_clock = n;
      if (done) done_clock = n;
    end

    // Exports rise three clocks after the read of their step
    if (damp_clock != int'(CC_STEP_EXPORT_DAMP) + 3) begin
      fail($sformatf("damp_valid at clock %0d", damp_clock));
    end
    if (vref_p_clock != int'(CC_STEP_EXPORT_VREF_P) + 3) begin
      fail($sformatf("vref_p_valid at clock %0d", vref_p_clock));
    end
    if (vref_n_clock != int'(CC_STEP_EXPORT_VREF_N) + 3) begin
      fail($sformatf("vref_n_valid at clock %0d", vref_n_clock));
    end
    if (done_clock != int'(CC_N_STEPS) + 2) fail($sformatf("done at clock %0d", done_clock));

    // Compare with the floating-point controller
    model_tick(run_tick, limit_tick);
    check_close($sformatf("tick %0d id+", tick), to_real(regs[CC_R_ID_P]), model_id, TOL);
    check_close($sformatf("tick %0d iq+", tick), to_real(regs[CC_R_IQ_P]), model_iq, TOL);
    check_close($sformatf("tick %0d xd+", tick), to_real(regs[CC_R_XD_P]), model_xd, TOL);
    check_close($sformatf("tick %0d xq+", tick), to_real(regs[CC_R_XQ_P]), model_xq, TOL);
    check_close($sformatf("tick %0d vref d+", tick), to_real(cc_exp.vref_pd), model_ud, TOL);
    check_close($sformatf("tick %0d vref q+", tick), to_real(cc_exp.vref_pq), model_uq, TOL);
    check_close($sformatf("tick %0d damp alpha", tick), to_real(cc_exp.damp_alpha),
                model_damp_alpha, TOL);
    check_close($sformatf("tick %0d damp beta", tick), to_real(cc_exp.damp_beta), model_damp_beta,
                TOL);
    if (cc_exp.vref_nd != '0 || cc_exp.vref_nq != '0) fail("negative-sequence output not zero");
    log_result();
    tick++;
    repeat (int'(TICK_CLOCKS) - n) @(negedge clk);
  endtask

  // Integrating plant in dq
  // The voltage computed in tick k is applied during tick k+1, so the loop
  // sees one tick of transport delay.
  real applied_d;
  real applied_q;
  real plant_x;
  real grid_d;
  real grid_q;
  real vector_limit;
  bit  limit_next;

  task automatic plant_step();
    real gain_per_tick;
    real next_d;
    real next_q;
    real magnitude;
    gain_per_tick = TS * OMEGA_BASE / plant_x;
    next_d = ig_d + gain_per_tick * (applied_d - grid_d + plant_x * omega * ig_q);
    next_q = ig_q + gain_per_tick * (applied_q - grid_q - plant_x * omega * ig_d);
    ig_d = next_d;
    ig_q = next_q;
    applied_d = to_real(cc_exp.vref_pd);
    applied_q = to_real(cc_exp.vref_pq);
    magnitude = $sqrt(applied_d * applied_d + applied_q * applied_q);
    limit_next = (magnitude > vector_limit);
    if (limit_next) begin
      applied_d = applied_d * vector_limit / magnitude;
      applied_q = applied_q * vector_limit / magnitude;
    end
    theta = theta + omega * OMEGA_BASE * TS;
    if (theta > PI) theta = theta - 2.0 * PI;
  endtask

  task automatic plant_reset();
    theta = 0.3;
    omega = 1.0;
    grid_d = 1.0;
    grid_q = 0.0;
    vp_d = 1.0;
    vp_q = 0.0;
    ig_d = 0.0;
    ig_q = 0.0;
    icap_d = 0.0;
    icap_q = 0.0;
    applied_d = 1.0;
    applied_q = 0.0;
    plant_x = 0.14;
    vector_limit = 10.0;
    limit_next = 1'b0;
    osr = 256;
  endtask

  // Reset the unit and the model
  task automatic reset_all(input int length);
    rst_n = 1'b0;
    start = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    $fwrite(log_fd, "Z\n");
  endtask

  task automatic check_reset_state();
    if (regs != CC_REG_RESET) fail("register file differs from CC_REG_RESET");
    if (flags != '0) fail("flags set after reset");
    if (cc_exp.vref_p_valid || cc_exp.vref_n_valid || cc_exp.damp_valid) begin
      fail("export valid after reset");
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
    do_tick(1'b1, 1'b0);
    check_close("first tick xd+", to_real(regs[CC_R_XD_P]), ki_ts * (id_ref - 0.4), TOL);

    $display("cc: reset in mid-tick, strobe in the first clock after it");
    do_tick(1'b1, 1'b0);
    reset_in_tick = 1'b1;
    do_tick(1'b1, 1'b0);
    reset_in_tick = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check_reset_state();
    model_reset();
    $fwrite(log_fd, "Z\n");
    rst_n = 1'b1;
    do_tick(1'b1, 1'b0);
    check_close("first tick xd+ after reset", to_real(regs[CC_R_XD_P]), ki_ts * (id_ref - 0.4),
                TOL);
    do_tick(1'b1, 1'b0);
  endtask

  task automatic case_transforms();
    real norm_expected;
    $display("cc: calibration, Clarke, Park and damping over angles and OSR");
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
      icap_d = 0.05 * $sin(0.5 * index);
      icap_q = 0.07 * $cos(0.9 * index);
      omega = 0.95 + 0.01 * index;
      vp_d = 0.9 + 0.01 * index;
      vp_q = 0.02 * (index - 12);
      do_tick(1'b1, 1'b0);
      for (int ch = 0; ch < 6; ch++) begin
        norm_expected = real'(frame.raw[CH_IGA+ch]) * real'(frame.norm.mant)
            / (2.0 ** frame.norm.shift) * LSB;
        check_close($sformatf("normalised channel %0d", ch), to_real(norm[ch]), norm_expected, LSB);
        check_close($sformatf("calibrated channel %0d", ch), to_real(regs[CC_R_IGA+ch]),
                    current[ch], 1.0e-4);
      end
    end
  endtask

  task automatic case_decoupling();
    real seen_d;
    real seen_q;
    $display("cc: decoupling sign");
    kp = 0.0;
    ki_ts = 0.0;
    k_ff = 0.0;
    k_d = 0.0;
    build_bank();
    for (int index = 0; index < 4; index++) begin
      omega = (index < 2) ? 1.0 : 1.2;
      ig_d  = (index % 2 == 0) ? 0.5 : 0.0;
      ig_q  = (index % 2 == 0) ? 0.0 : 0.5;
      do_tick(1'b1, 1'b0);
      seen_d = to_real(cc_exp.vref_pd);
      seen_q = to_real(cc_exp.vref_pq);
      $display("cc: omega %4.2f id %4.2f iq %4.2f gives vref d %8.5f q %8.5f", omega, ig_d, ig_q,
               seen_d, seen_q);
      if (ig_d > 0.0 && !(seen_q > 0.0)) fail("q decoupling does not add omega L id");
      if (ig_q > 0.0 && !(seen_d < 0.0)) fail("d decoupling does not subtract omega L iq");
      check_close("d decoupling", seen_d, -x_dec * omega * ig_q, 1.0e-4);
      check_close("q decoupling", seen_q, x_dec * omega * ig_d, 1.0e-4);
    end
  endtask

  task automatic case_step();
    real peak;
    real step_size;
    $display("cc: reference step on an integrating plant");
    kp = 2.0;
    ki_ts = 0.01;
    k_d = 0.0;
    build_bank();
    for (int index = 0; index < 10; index++) begin
      do_tick(1'b1, 1'b0);
      plant_step();
    end
    id_ref = 0.8;
    iq_ref = -0.4;
    step_size = 0.8;
    build_bank();
    peak = 0.0;
    for (int index = 0; index < 120; index++) begin
      do_tick(1'b1, 1'b0);
      if (model_id > peak) peak = model_id;
      plant_step();
    end
    $display("cc: id+ settles at %f, peak %f, overshoot %4.1f %%", model_id, peak,
             100.0 * (peak - id_ref) / step_size);
    check_close("settled id+", model_id, id_ref, 0.02 * step_size);
    check_close("settled iq+", model_iq, iq_ref, 0.02 * step_size);
    if (peak > id_ref + 0.05 * step_size) fail("overshoot above 5 % on the integrating plant");
  endtask

  task automatic case_hold();
    $display("cc: integrators held while run is low");
    ki_ts  = 0.005;
    k_ff   = 1.0;
    icap_d = 0.0;
    icap_q = 0.0;
    ig_d   = 0.02;
    ig_q   = 0.05;
    build_bank();
    for (int index = 0; index < 300; index++) begin
      do_tick(1'b0, 1'b0);
      if (regs[CC_R_XD_P] != '0 || regs[CC_R_XQ_P] != '0) begin
        fail($sformatf("integrator moved while stopped in tick %0d", tick));
      end
    end

    $display("cc: release on the first tick with run high");
    do_tick(1'b1, 1'b0);
    check_close("released xd+", to_real(regs[CC_R_XD_P]), -ki_ts * 0.02, 1.0e-6);
    check_close("released xq+", to_real(regs[CC_R_XQ_P]), -ki_ts * 0.05, 1.0e-6);
    do_tick(1'b1, 1'b0);
    check_close("second xd+", to_real(regs[CC_R_XD_P]), -2.0 * ki_ts * 0.02, 1.0e-6);
    check_close("second xq+", to_real(regs[CC_R_XQ_P]), -2.0 * ki_ts * 0.05, 1.0e-6);

    $display("cc: run sampled at the frame strobe");
    toggle_run = 1'b1;
    do_tick(1'b1, 1'b0);
    toggle_run = 1'b0;
    check_close("xd+ with run dropped mid-tick", to_real(regs[CC_R_XD_P]), -3.0 * ki_ts * 0.02,
                1.0e-6);
    check_close("xq+ with run dropped mid-tick", to_real(regs[CC_R_XQ_P]), -3.0 * ki_ts * 0.05,
                1.0e-6);
    do_tick(1'b0, 1'b0);
    if (regs[CC_R_XD_P] != '0 || regs[CC_R_XQ_P] != '0) fail("integrator not back to zero");
    toggle_run = 1'b1;
    do_tick(1'b0, 1'b0);
    toggle_run = 1'b0;
    if (regs[CC_R_XD_P] != '0 || regs[CC_R_XQ_P] != '0) fail("integrator moved in a stopped tick");
  endtask

  task automatic case_windup();
    q_t held_d;
    q_t held_q;
    $display("cc: anti-windup with the modulator limit held");
    kp = 0.5;
    ki_ts = 0.01;
    id_ref = 0.5;
    iq_ref = -0.5;
    build_bank();
    do_tick(1'b1, 1'b0);
    do_tick(1'b1, 1'b1);
    held_d = regs[CC_R_XD_P];
    held_q = regs[CC_R_XQ_P];
    for (int index = 0; index < 50; index++) begin
      do_tick(1'b1, 1'b1);
      if (regs[CC_R_XD_P] != held_d || regs[CC_R_XQ_P] != held_q) begin
        fail($sformatf("integrator moved against the limit in tick %0d", tick));
      end
    end

    $display("cc: unwinding under the limit when the error reverses");
    id_ref = -0.5;
    iq_ref = 0.5;
    build_bank();
    for (int index = 0; index < 20; index++) begin
      do_tick(1'b1, 1'b1);
    end
    if (!(regs[CC_R_XD_P] < held_d) || !(regs[CC_R_XQ_P] > held_q)) begin
      fail("integrators did not unwind");
    end

    $display("cc: integrator clamp");
    id_ref  = 1.0;
    iq_ref  = -1.0;
    ki_ts   = 0.2;
    int_max = 0.75;
    build_bank();
    for (int index = 0; index < 40; index++) do_tick(1'b1, 1'b0);
    if (regs[CC_R_XD_P] != q_t'(q_word(int_max))) fail("xd+ not at its clamp");
    if (regs[CC_R_XQ_P] != ~q_t'(q_word(int_max))) fail("xq+ not at its low clamp");
  endtask

  task automatic case_recovery();
    real peak;
    real max_state;
    $display("cc: large step into the voltage limit and recovery");
    kp = 2.0;
    ki_ts = 0.01;
    k_d = 0.0;
    vector_limit = 1.1;
    build_bank();
    for (int index = 0; index < 10; index++) begin
      do_tick(1'b1, limit_next);
      plant_step();
    end
    id_ref = 1.0;
    build_bank();
    peak = 0.0;
    max_state = 0.0;
    for (int index = 0; index < 200; index++) begin
      do_tick(1'b1, limit_next);
      if (model_id > peak) peak = model_id;
      if (to_real(regs[CC_R_XD_P]) > max_state) max_state = to_real(regs[CC_R_XD_P]);
      plant_step();
    end
    $display("cc: id+ settles at %f, peak %f, largest xd+ %f", model_id, peak, max_state);
    check_close("recovered id+", model_id, id_ref, 0.02);
    if (peak > id_ref * 1.05) fail("overshoot above 5 % after the limit");
    if (limit_next) fail("still limited at the end");
  endtask

  // Dump the compiled table for the document check
  task automatic dump_table();
    int table_fd;
    table_fd = $fopen("cc_table.log", "w");
    for (int k = 0; k < int'(CC_N_STEPS); k++) $fwrite(table_fd, "S %0d %016h\n", k, CC_TABLE[k]);
    for (int word = 0; word < int'(CC_BANK_WORDS); word++) begin
      $fwrite(table_fd, "K %0d %08h %08h\n", word, CC_BANK_RESET[word], CC_BANK_WMASK[word]);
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
    $display("cc: case %s, seed %0d", test_case, seed);
    $fflush();
    $system("date +'cc: wall clock at start %T'");
    errors = 0;
    tick = 0;
    toggle_run = 1'b0;
    reset_in_tick = 1'b0;
    run = 1'b0;
    frame = '0;
    sync_exp = '0;
    mod_exp = '0;
    log_fd = $fopen("cc_ticks.log", "w");
    dump_table();
    default_bank();
    plant_reset();
    build_bank();
    reset_all(4);

    case (test_case)
      "reset": case_reset();
      "transforms": case_transforms();
      "decoupling": case_decoupling();
      "step": case_step();
      "hold": case_hold();
      "windup": case_windup();
      "recovery": case_recovery();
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
