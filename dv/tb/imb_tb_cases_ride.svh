// Start, restart and ride-through corner cases

  localparam real LINE_PEAK_V = 1.7320508 * V_BASE;
  localparam real INRUSH_PU = 0.1;
  localparam real INRUSH_S = 0.02;
  localparam real LINK_BAND = 0.02;
  localparam real TRACK_PU = 0.05;
  localparam int TRACK_TICKS = 40;
  localparam real JUMP_HOLD_S = 0.15;
  localparam real EDGE_S = 0.04;
  localparam real DROOP_SETTLE_S = 0.2;
  localparam real DROOP_STEP = 0.05;

  localparam int unsigned OUTER_K_VDC_REF = 0;
  localparam int unsigned OUTER_K_DROOP = 4;
  localparam int unsigned OUTER_K_V_REF = 5;
  localparam logic [31:0] K_DROOP_DOC = 32'h0000_8000;
  localparam logic [31:0] V_REF_DOC = 32'h0010_0000;

  // DC_UV at 1.5 pu of the whole link (3,072 filter units), DC_OV left at its reset value
  localparam logic [31:0] PROT_DC_UV_1P5 = 32'h0C00_7FFF;

  int ride_fd = 0;
  bit ride_report = 0;

  task automatic ride_open();
    ride_fd = $fopen("ride.txt", "w");
  endtask

  // print one figure against its bound and keep it for test.py
  function automatic void figure(string name, real value, real bound, bit upper = 1);
    bit pass;
    string verdict;
    string sign;
    pass = upper ? value <= bound : value >= bound;
    if (pass) verdict = "met";
    else if (ride_report) verdict = "missed, reported";
    else verdict = "MISSED";
    if (upper) sign = "<=";
    else sign = ">=";
    $display("  %s = %0.4f, bound %s %0.4f, %s", name, value, sign, bound, verdict);
    $fdisplay(ride_fd, "RIDE name=%s value=%0.6f bound=%0.6f kind=%s required=%0d", name, value, bound,
              upper ? "max" : "min", !ride_report);
    $fflush(ride_fd);
    if (!pass && !ride_report) error($sformatf("%s = %0.4f misses its bound %0.4f", name, value, bound));
  endfunction

  function automatic real ride_imax();
    return q_real(OUTER_BANK_RESET[OUTER_K_IMAX]);
  endfunction

  // wait for the frame at or after a plant time
  task automatic wait_plant_time(real time_s);
    while (u_plant.t < time_s) wait_frames(1);
  endtask

  // average the grid current of one tick in the PCC frame
  real tick_id, tick_iq;
  task automatic measure_tick_dq();
    real sum_d, sum_q;
    sum_d = 0.0;
    sum_q = 0.0;
    for (int k = 0; k < 8; k++) begin
      wait_clocks(t_half / 8);
      measure_dq();
      sum_d += id_pcc;
      sum_q += iq_pcc;
    end
    tick_id = sum_d / 8.0;
    tick_iq = sum_q / 8.0;
  endtask

  function automatic real pcc_magnitude();
    real va, vb;
    va = (2.0 * u_plant.vc[0] - u_plant.vc[1] - u_plant.vc[2]) / 3.0;
    vb = (u_plant.vc[1] - u_plant.vc[2]) / $sqrt(3.0);
    return $sqrt(va * va + vb * vb) / V_BASE;
  endfunction

  // reset, first access and PLL lock with the gates off
  task automatic ride_lock();
    glb_stat_t st;
    logic [31:0] data;
    int n;
    pulse_reset(20);
    bus_read(glb_addr(GLB_ID_WORD), data);
    if (data != GLB_ID_VALUE) fail($sformatf("ID %08x after the reset", data));
    wait_frames(1);
    u_plant.set_grid_angle(2.0 * PI * u_plant.grid_freq * (6.0 * frame_osr() + 16.0) * T_CLK_NS * 1.0e-9);
    n = 0;
    do begin
      wait_frames(lock_step);
      n += lock_step;
      bus_stat(st);
      if (n > 2000) fail($sformatf("no PLL lock after %0d frames", n));
    end while (!st.locked);
    $display("  PLL locked after %0d frames, link %0.1f V", n, link_v());
  endtask

  // clear the fault latch and wait until imb_prot lets go
  task automatic clear_trip();
    int n;
    bus_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h4);
    n = 0;
    while (u_dut.u_ctrl.i_tripped) begin
      @(posedge clk);
      if (++n > t_half) fail("clear not accepted within a tick");
    end
  endtask

  // outer loop on, any early fault cleared, meters restarted, gates on
  task automatic ride_enable();
    configure_outer();
    clear_trip();
    start_watch();
    glb_ctrl[0] = 1'b1;
    bus_write(glb_addr(GLB_CTRL_WORD), glb_ctrl);
  endtask

  // Follow the link for n ticks. settled is the first tick from which it
  // stays within LINK_BAND of the reference, n when it never does.
  task automatic follow_link(int n, real ref_v, string label, output int settled);
    settled = -1;
    for (int k = 0; k < n; k++) begin
      wait_frames(1);
      if (abs_real(link_v() - ref_v) < LINK_BAND * ref_v) begin
        if (settled < 0) settled = k;
      end else begin
        settled = -1;
      end
      if (k % 100 == 0) begin
        measure_dq();
        $display("  %s tick %0d: link %0.1f V, id %f iq %f pu, %0s, limit %b", label, k, link_v(), id_pcc,
                 iq_pcc, sup_name(sup_state()), u_dut.u_ctrl.o_mod_exp.limit_cur);
      end
    end
    if (settled < 0) settled = n;
  endtask

  task automatic trip_figures(string prefix);
    string note;
    trip_note(note);
    $display("  %0s, loss of sync %0b, states %0s", note, rt_los, states_seen(rt_states));
    figure({prefix, "trip"}, real'(rt_tripped), 0.0);
    figure({prefix, "loss_of_sync"}, real'(rt_los), 0.0);
  endtask

  // Gate enable on a live grid with the link charged (stiff, at its
  // reference) under the outer loop
  task automatic case_start_live();
    int window;
    ride_open();
    max_cycles = cycle + 64'(4000) * t_half;
    host_ref_mode = 0;
    u_plant.scr = 6.0;
    u_plant.dc_stiff = 1;
    u_plant.vp_set = VDC_REF_V / 2.0;
    u_plant.vn_set = VDC_REF_V / 2.0;
    new_log();
    ride_lock();

    $display("gate enable on a live 1.0 pu grid, link %0.1f V", link_v());
    ride_enable();
    window = ticks_of(INRUSH_S);
    for (int k = 0; k < window; k += 40) begin
      wait_frames(40);
      measure_dq();
      $display("  tick %0d after the enable: id %f iq %f pu, peak so far %f pu", k + 40, id_pcc, iq_pcc,
               u_plant.i2_peak / I_BASE);
    end
    figure("peak_grid_current_20ms_pu", u_plant.i2_peak / I_BASE, INRUSH_PU);
    wait_frames(ticks_of(INRUSH_S));
    rt_watch = 0;
    trip_figures("");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Settling bound of the restart: six time constants of the crossover of
  // the DC-link loop 315 (KP_DC + KI_DC / s) / s of the outer page, taken
  // from the reset words of the package. The documented figure is kept
  // beside it, so that a change of the reset gains fails here until the
  // bound is derived again.
  localparam int RESTART_SETTLE_DOC = 189;
  localparam real RESTART_TIME_CONSTANTS = 6.0;
  localparam int RESTART_STAY_TICKS = 110;

  function automatic int restart_settle_ticks();
    real kp, ki, gain, a, b, crossover, tick_s;
    tick_s = real'(t_half) * T_CLK_NS * 1.0e-9;
    kp = real'(signed'(OUTER_BANK_RESET[OUTER_K_KP_DC][17:0])) / 16384.0;
    ki = real'(OUTER_BANK_RESET[OUTER_K_KI_TS_DC][17:0]) / 1048576.0 / (4.0 * tick_s);
    gain = 1.5 * V_BASE * I_BASE / (u_plant.c_half / 2.0 * VDC_REF_V * V_BASE);

    // solve |gain (kp + ki / jw) / jw| = 1
    a = gain * kp;
    b = gain * ki;
    crossover = $sqrt((a * a + $sqrt(a ** 4 + 4.0 * b * b)) / 2.0);
    $display("  DC-link crossover %0.1f rad/s (KP_DC %0.4f, KI_DC %0.2f /s, plant %0.1f /s)", crossover, kp, ki,
             gain);
    return int'(RESTART_TIME_CONSTANTS / (crossover * tick_s));
  endfunction

  // Host trip under the outer loop, the PV source lifts the idle link to its
  // open-circuit voltage, then a clear restarts the stage. The DC loop asks
  // for KP_DC times the link error from the first tick after the clear, so
  // the inrush is the peak grid current above the largest reference of the
  // window.
  task automatic case_restart_voc();
    glb_stat_t st;
    int settled, window, bound, run_ticks;
    real v_clear, ref_size, ref_peak;
    ride_open();
    max_cycles = cycle + 64'(3000) * t_half;
    u_plant.scr = 6.0;
    new_log();
    bring_up_outer();
    bound = restart_settle_ticks();
    if (bound != RESTART_SETTLE_DOC)
      error($sformatf("settling bound %0d ticks from the reset gains, %0d documented", bound, RESTART_SETTLE_DOC));
    window = ticks_of(INRUSH_S);
    run_ticks = bound + RESTART_STAY_TICKS > window ? bound + RESTART_STAY_TICKS : window;
    $display("settling bound %0d ticks, %0d ticks followed after the clear", bound, run_ticks);

    $display("host trip with the link at %0.1f V", link_v());
    bus_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h2);
    wait_frames(4);
    bus_stat(st);
    if (!st.tripped || st.run) fail($sformatf("host trip not taken (stat %08x)", 32'(st)));
    wait_frames(ticks_of(INRUSH_S));
    v_clear = link_v();
    $display("  link %0.1f V after %0.0f ms with the gates off, open-circuit voltage %0.1f V", v_clear,
             INRUSH_S * 1.0e3, u_plant.pv_voc);
    if (v_clear < u_plant.pv_voc - LINK_BAND * VDC_REF_V)
      fail("the link did not reach the open-circuit voltage before the clear");

    // follow the references for the inrush and the link for the settling
    $display("clear and restart");
    clear_trip();
    start_watch();
    ref_peak = 0.0;
    settled = -1;
    for (int k = 1; k <= run_ticks; k++) begin
      wait_frames(1);
      if (k <= window) begin
        ref_size = $sqrt(q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref) ** 2 +
                         q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref) ** 2);
        if (ref_size > ref_peak) ref_peak = ref_size;
      end
      if (k == window) begin
        $display("  peak grid current %f pu, largest reference %f pu", u_plant.i2_peak / I_BASE, ref_peak);
        figure("inrush_20ms_pu", u_plant.i2_peak / I_BASE - ref_peak, INRUSH_PU);
      end
      if (abs_real(link_v() - VDC_REF_V) < LINK_BAND * VDC_REF_V) begin
        if (settled < 0) settled = k;
      end else begin
        settled = -1;
      end
      if (k % 40 == 0) begin
        measure_dq();
        $display("  tick %0d after the clear: id %f iq %f pu, references %f %f pu, link %0.1f V, peak %f pu",
                 k, id_pcc, iq_pcc, q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref),
                 q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref), link_v(), u_plant.i2_peak / I_BASE);
      end
    end
    bus_stat(st);
    if (st.tripped || !st.run) error($sformatf("stage not running after the clear (stat %08x)", 32'(st)));
    $display("  link %0.1f V at the end, %0.2f %% from its reference", link_v(),
             100.0 * abs_real(link_v() - VDC_REF_V) / VDC_REF_V);
    figure("link_settled_tick", real'(settled < 0 ? run_ticks : settled), real'(bound));
    rt_watch = 0;
    trip_figures("");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Bring the stage up on the bare capacitor: no PV, the link at the
  // rectified line peak, a DC under-voltage threshold of 1.5 pu and the
  // given Q set-point committed before the gates start.
  task automatic bare_start(real q_ref);
    host_ref_mode = 0;
    u_plant.scr = 6.0;
    u_plant.dc_stiff = 0;
    u_plant.pv_isc = 0.0;
    u_plant.vp = LINE_PEAK_V / 2.0;
    u_plant.vn = LINE_PEAK_V / 2.0;
    new_log();
    ride_lock();
    bus_write(PROT_BASE + 12'(4 * PROT_DC_WORD), PROT_DC_UV_1P5);
    bus_write(outer_bank_addr(OUTER_K_Q_REF), q_of(q_ref));
    bus_commit();
    $display("gate enable on the bare capacitor at %0.1f V, Q_REF %0.2f pu", link_v(), q_ref);
    ride_enable();
  endtask

  task automatic case_start_bare();
    int settled;
    ride_open();
    max_cycles = cycle + 64'(4000) * t_half;
    bare_start(-0.5);
    follow_link(RELEASE_TICKS + 110, VDC_REF_V, "start", settled);
    measure_dq();
    $display("  end: link %0.1f V, lowest %0.1f V, id %f iq %f pu", link_v(), u_plant.vdc_min, id_pcc, iq_pcc);
    figure("link_settled_tick", real'(settled), real'(RELEASE_TICKS));
    rt_watch = 0;
    trip_figures("");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Balanced sag to 0.5 pu for 110 ms on the bare capacitor, and recovery
  task automatic case_sag_bare();
    int sag_ticks, settled;
    ride_open();
    sag_ticks = ticks_of(0.11);
    max_cycles = cycle + 64'(5000 + sag_ticks) * t_half;
    bare_start(0.0);
    settle_integrators();
    wait_link_settled(1200);
    if (error_count > 0) fail("the link did not reach its reference before the sag");

    $display("balanced sag to 0.5 pu for 110 ms");
    start_watch();
    u_plant.start_sag('{0.5, 0.5, 0.5}, 0.0, 0.11);
    for (int k = 0; k < sag_ticks; k++) begin
      wait_frames(1);
      if (k % 200 == 0)
        $display("  sag tick %0d: %0s, link %0.1f V, limit %b", k, sup_name(sup_state()), link_v(),
                 u_dut.u_ctrl.o_mod_exp.limit_cur);
    end
    while (u_plant.in_sag) wait_frames(1);
    follow_link(RELEASE_TICKS + 110, VDC_REF_V, "recovery", settled);
    $display("  lowest link %0.1f V, highest %0.1f V", u_plant.vdc_min, u_plant.vdc_max);
    figure("sag_entered", real'(rt_states[SUP_SAG]), 1.0, 0);
    figure("normal_at_end", real'(sup_state() == SUP_NORMAL), 1.0, 0);
    figure("link_settled_tick", real'(settled), real'(RELEASE_TICKS));
    rt_watch = 0;
    trip_figures("");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Commit k_ff 0.5 to 1.0 and back while exporting 1 pu on host
  // references
  task automatic follow_reference(int n, real id_ref, real iq_ref, string label, output real worst);
    real error_size, own_error, own_worst;
    int worst_tick;
    worst = 0.0;
    own_worst = 0.0;
    worst_tick = 0;
    for (int k = 0; k < n; k++) begin
      measure_tick_dq();
      error_size = $sqrt((tick_id - id_ref) ** 2 + (tick_iq - iq_ref) ** 2);
      own_error = $sqrt((q_real(cc_exp.id_p) - id_ref) ** 2 + (q_real(cc_exp.iq_p) - iq_ref) ** 2);
      if (own_error > own_worst) own_worst = own_error;
      if (error_size > worst) begin
        worst = error_size;
        worst_tick = k;
      end
      if (k % 100 == 0 || k < 5)
        $display("  %s tick %0d: id %f iq %f pu, imb_cc reads %f %f pu, v+q %f pu, limit %b", label, k,
                 tick_id, tick_iq, q_real(cc_exp.id_p), q_real(cc_exp.iq_p), q_real(sync_exp.vp_q),
                 u_dut.u_ctrl.o_mod_exp.limit_cur);
    end
    $display("  %s: worst error %f pu in tick %0d (%f pu as imb_cc reads it)", label, worst, worst_tick,
             own_worst);
  endtask

  // Ramp the export up in steps that stay inside the vector limit. A single
  // 1 pu step drives d to out_max and holds the limit for about 200 ticks,
  // the raised settling gain winds xd+ up to 1.5 pu, and the current then
  // overshoots to 1.5 pu and needs more than 1,000 ticks of the reset gain
  // to come back.
  localparam int KFF_RAMP_STEPS = 10;
  localparam int KFF_RAMP_TICKS = 20;

  // The ramp turns the filter voltage by about 9.5 degrees at SCR 6, and the
  // PLL with its DSOGI needs about 2,000 ticks to settle (doc/sync.rst). A
  // frame error of 3 degrees alone would move the current by 0.05 pu.
  localparam int KFF_PLL_TICKS = 2000;

  task automatic case_kff_commit();
    real worst;
    ride_open();
    max_cycles = cycle + 64'(8000) * t_half;
    u_plant.scr = 6.0;
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(1);

    $display("export ramped to 1.0 pu in %0d steps of %0d ticks", KFF_RAMP_STEPS, KFF_RAMP_TICKS);
    for (int k = 1; k <= KFF_RAMP_STEPS; k++) begin
      set_current_ref(real'(k) / KFF_RAMP_STEPS, 0.0);
      wait_frames(KFF_RAMP_TICKS);
      measure_dq();
      $display("  reference %0.1f pu: id %f iq %f pu, limit %b", real'(k) / KFF_RAMP_STEPS, id_pcc, iq_pcc,
               u_dut.u_ctrl.o_mod_exp.limit_cur);
    end
    settle_integrators();
    for (int k = 0; k < KFF_PLL_TICKS; k += 500) begin
      wait_frames(500);
      $display("  tick %0d after the settling: v+q %f pu, imb_cc reads %f %f pu", k + 500,
               q_real(sync_exp.vp_q), q_real(cc_exp.id_p), q_real(cc_exp.iq_p));
    end
    follow_reference(100, 1.0, 0.0, "k_ff 0.5", worst);
    figure("error_before_pu", worst, TRACK_PU);

    $display("commit k_ff 1.0");
    start_watch();
    u_apb.write(cc_addr(CC_K_K_FF), 32'h0000_4000);
    commit();
    follow_reference(800, 1.0, 0.0, "k_ff 1.0", worst);
    figure("error_kff_up_pu", worst, TRACK_PU);

    $display("commit k_ff 0.5");
    u_apb.write(cc_addr(CC_K_K_FF), 32'h0000_2000);
    commit();
    follow_reference(800, 1.0, 0.0, "k_ff 0.5", worst);
    figure("error_kff_down_pu", worst, TRACK_PU);
    rt_watch = 0;
    trip_figures("");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // count the ticks at a limit while a window is open
  // A tick counts when the vector limit of imb_mod acted or the cut of
  // imb_cc made the positive references feasible, because the cut now keeps
  // an infeasible reference off the vector limit.
  bit limit_window = 0;
  bit limit_cut_seen = 0;
  int limit_ticks = 0;
  int window_ticks = 0;
  always @(posedge clk) begin
    if (u_dut.u_ctrl.o_cc_done) begin
      limit_cut_seen = u_dut.u_ctrl.o_cc_exp.cut_valid &&
          (u_dut.u_ctrl.o_cc_exp.cut_d_act || u_dut.u_ctrl.o_cc_exp.cut_q_act);
    end
    if (frame_strobe && limit_window) begin
      window_ticks++;
      if (u_dut.u_ctrl.o_mod_exp.limit_cur || limit_cut_seen) limit_ticks++;
    end
  end

  task automatic open_limit_window();
    limit_ticks = 0;
    window_ticks = 0;
    limit_window = 1;
  endtask

  // Unbalanced sag at the limit and recovery. The stiff link gives a
  // VLIM of 1.10 pu, and a capacitive reference of 1.0 pu is infeasible
  // before, during and after the sag, so the cut or the vector limit acts.
  task automatic case_nseq_recover();
    real onset, sag_end;
    ride_open();
    max_cycles = cycle + 64'(10000) * t_half;
    u_plant.scr = 6.0;
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(1);
    settle_integrators();
    u_plant.vp_set = 1.10 * V_BASE * $sqrt(3.0) / 2.0;
    u_plant.vn_set = u_plant.vp_set;
    set_current_ref(0.0, -1.0);
    wait_frames(ticks_of(EDGE_S));
    measure_sequences(2);
    print_sequences("at the limit before the sag");

    $display("phase a to 0.3 pu for %0.0f ms", JUMP_HOLD_S * 1.0e3);
    start_watch();
    u_plant.start_sag('{0.3, 1.0, 1.0}, 0.0, JUMP_HOLD_S);
    onset = u_plant.sag_start;
    wait_plant_time(onset + 0.10);
    measure_sequences(2);
    print_sequences("100 ms into the sag");
    sag_end = onset + JUMP_HOLD_S;
    wait_plant_time(sag_end);

    $display("grid back, |I-| after the sag");
    open_limit_window();
    wait_plant_time(sag_end + EDGE_S);
    measure_sequences(2);
    print_sequences("40 ms after the sag");
    figure("in_40ms_after_pu", in_mag, 0.08);
    wait_plant_time(sag_end + 0.10);
    measure_sequences(2);
    print_sequences("100 ms after the sag");
    figure("in_100ms_after_pu", in_mag, 0.04);
    limit_window = 0;
    $display("  vector limit or cut in %0d of %0d ticks after the sag", limit_ticks, window_ticks);
    figure("limit_share_after", real'(limit_ticks) / real'(window_ticks > 0 ? window_ticks : 1), 0.5, 0);
    rt_watch = 0;
    trip_figures("");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Unbalanced sags with a phase jump under the outer loop, held for
  // 150 ms. +jump_cases selects rows of the table below, +scr the grid and
  // +report prints the figures without failing.
  localparam real JUMP_TABLE[4][4] = '{
      '{0.3, 0.7, 30.0, 0.0},
      '{0.3, 0.7, 30.0, 2.5},
      '{0.1, 1.0, 25.0, 0.0},
      '{0.1, 1.0, 25.0, 2.5}
  };

  task automatic run_jump(int row, real scr, output bit clean);
    real onset, sag_end, k_neg, imax;
    int recovery_max, n;
    string prefix;
    k_neg = JUMP_TABLE[row][3];
    imax = ride_imax();
    prefix = $sformatf("scr%0d_a%0d_b%0d_j%0d_k%0d_", int'(scr), int'(10.0 * JUMP_TABLE[row][0]),
                       int'(10.0 * JUMP_TABLE[row][1]), int'(JUMP_TABLE[row][2]), int'(10.0 * k_neg));
    $display("phase a %0.1f pu, b %0.1f pu, %0.0f degree jump, K_NEG %0.1f, SCR %0.1f, %0.0f ms",
             JUMP_TABLE[row][0], JUMP_TABLE[row][1], JUMP_TABLE[row][2], k_neg, scr, JUMP_HOLD_S * 1.0e3);
    bus_write(outer_bank_addr(OUTER_K_NEG), gain_word(k_neg));
    bus_commit();
    measure_sequences(1);
    print_sequences("before the sag");

    start_watch();
    u_plant.start_sag('{JUMP_TABLE[row][0], JUMP_TABLE[row][1], 1.0}, JUMP_TABLE[row][2], JUMP_HOLD_S);
    onset = u_plant.sag_start;
    sag_end = onset + JUMP_HOLD_S;
    wait_plant_time(onset + EDGE_S);
    u_plant.reset_meters();
    measure_sequences(2);
    print_sequences("40 ms into the sag");
    if (k_neg == 0.0) figure({prefix, "in_40ms_pu"}, in_mag, 0.08);
    wait_plant_time(onset + 0.10);
    measure_sequences(2);
    print_sequences("100 ms into the sag");
    if (k_neg == 0.0) figure({prefix, "in_100ms_pu"}, in_mag, 0.04);
    wait_plant_time(sag_end);
    figure({prefix, "peak_in_sag_pu"}, u_plant.i2_peak / I_BASE, imax * (1.0 + 0.10));

    // skip the two cycles after the return, then follow the recovery
    wait_plant_time(sag_end + EDGE_S);
    u_plant.reset_meters();
    recovery_max = ticks_of(RT_RECOVERY_MARGIN_S) + 4 * int'(OUTER_CFG_RESET[3][15:0]);
    n = 0;
    while (n < recovery_max && !(sup_state() == SUP_NORMAL && n >= 40)) begin
      wait_frames(20);
      n += 20;
    end
    wait_frames(40);
    figure({prefix, "peak_after_pu"}, u_plant.i2_peak / I_BASE, imax * (1.0 + 0.10));
    figure({prefix, "sag_entered"}, real'(rt_states[SUP_SAG]), 1.0, 0);
    figure({prefix, "normal_at_end"}, real'(sup_state() == SUP_NORMAL), 1.0, 0);
    rt_watch = 0;
    trip_figures(prefix);
    clean = !rt_tripped && !rt_los && sup_state() == SUP_NORMAL;
  endtask

  task automatic case_jump();
    real scr = 6.0;
    string list = "0";
    int rows[$];
    int start;
    bit clean;
    string item;
    void'($value$plusargs("scr=%f", scr));
    void'($value$plusargs("jump_cases=%s", list));
    ride_report = $test$plusargs("report");
    start = 0;
    for (int k = 0; k <= list.len(); k++) begin
      if (k == list.len() || list[k] == ",") begin
        item = list.substr(start, k - 1);
        rows.push_back(item.atoi());
        start = k + 1;
      end
    end
    ride_open();
    max_cycles = cycle + 64'(rows.size() * 5000 + 1000) * t_half;
    u_plant.scr = scr;
    new_log();
    bring_up_outer();
    foreach (rows[i]) begin
      run_jump(rows[i], scr, clean);
      if (!clean && i + 1 < rows.size()) begin
        $display("  new bring-up after the miss");
        new_log();
        bring_up_outer();
      end
    end
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Overmodulation on a sagging link. With the PV source removed and a load
  // on the link, the link reference falls to 1.7 pu, below the 1.73 pu that
  // a 1.0 pu grid needs at the reset K_LIM, and the DC loop pulls the link
  // down into the limit. The reference then returns to 2.0 pu.
  task automatic case_overmod_sag();
    real k_lim, vlim, need, ref_v, worst, error_size, release_error, vref_pu;
    int below, release_tick, hold_ticks, recover_ticks, steps;
    bit limited;
    ride_open();
    hold_ticks = 640;
    recover_ticks = RELEASE_TICKS + 110;
    max_cycles = cycle + 64'(4000 + hold_ticks + recover_ticks) * t_half;
    k_lim = real'(MOD_BANK_RESET[MOD_W_K_LIM]) / 131072.0;
    u_plant.scr = 6.0;
    new_log();
    bring_up_outer();

    $display("PV source removed, 10 ohm load, VDC_REF from 2.0 to 1.7 pu over 200 ticks");
    u_plant.pv_isc = 0.0;
    u_plant.r_load = 10.0;
    start_watch();
    steps = 20;
    for (int k = 1; k <= steps; k++) begin
      vref_pu = 2.0 - 0.3 * k / steps;
      bus_write(outer_bank_addr(OUTER_K_VDC_REF), q_of(vref_pu));
      bus_commit();
      wait_frames(10);
    end
    ref_v = 1.7 * V_BASE;

    $display("held for %0d ticks", hold_ticks);
    u_plant.reset_meters();
    open_limit_window();
    below = 0;
    for (int k = 0; k < hold_ticks; k++) begin
      wait_frames(1);
      vlim = k_lim * link_v() / V_BASE;
      need = pcc_magnitude();
      if (vlim < need) below++;
      if (k % 100 == 0)
        $display("  hold tick %0d: link %0.1f V, VLIM %f pu, |v pcc| %f pu, limit %b, %0s", k, link_v(), vlim,
                 need, u_dut.u_ctrl.o_mod_exp.limit_cur, sup_name(sup_state()));
    end
    limit_window = 0;
    measure_sequences(2);
    print_sequences("end of the hold");
    $display("  vector limit or cut in %0d of %0d ticks, VLIM below |v pcc| in %0d ticks, lowest link %0.1f V", limit_ticks,
             window_ticks, below, u_plant.vdc_min);
    figure("link_below_need_ticks", real'(below), 100.0, 0);
    figure("limit_ticks", real'(limit_ticks), 100.0, 0);
    figure("peak_phase_fundamental_pu", peak_phase, ride_imax() * (1.0 + IMAX_MARGIN));
    figure("peak_grid_current_pu", u_plant.i2_peak / I_BASE, ride_imax() * (1.0 + 0.10));

    $display("VDC_REF back to 2.0 pu");
    bus_write(outer_bank_addr(OUTER_K_VDC_REF), OUTER_BANK_RESET[OUTER_K_VDC_REF]);
    bus_commit();
    release_tick = -1;
    release_error = 0.0;
    worst = 0.0;
    // The release needs both the cut and the vector limit clear, because
    // the references of imb_outer can be tracked only once the cut is.
    for (int k = 0; k < recover_ticks; k++) begin
      limited = u_dut.u_ctrl.o_mod_exp.limit_cur || limit_cut_seen;
      measure_tick_dq();
      error_size = $sqrt((tick_id - q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref)) ** 2 +
                         (tick_iq - q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref)) ** 2);
      if (limited || u_dut.u_ctrl.o_mod_exp.limit_cur || limit_cut_seen) begin
        release_tick = -1;
        worst = 0.0;
      end else if (release_tick < 0) begin
        release_tick = k;
        release_error = error_size;
      end else if (k >= release_tick + TRACK_TICKS && error_size > worst) begin
        worst = error_size;
      end
      if (k % 100 == 0)
        $display("  recovery tick %0d: link %0.1f V, id %f iq %f pu, references %f %f pu, limit %b", k,
                 link_v(), tick_id, tick_iq, q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref),
                 q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref), limited);
    end
    $display("  cut and limit clear from recovery tick %0d, error %f pu there, worst %f pu from %0d ticks later",
             release_tick, release_error, worst, TRACK_TICKS);
    figure("release_tick", real'(release_tick < 0 ? recover_ticks : release_tick), real'(RELEASE_TICKS));
    figure("tracking_error_pu", release_tick < 0 ? 1.0 : worst, TRACK_PU);
    figure("link_error_end_pu", abs_real(link_v() - VDC_REF_V) / VDC_REF_V, LINK_BAND);
    rt_watch = 0;
    trip_figures("");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Voltage droop at SCR 6: the grid source steps by 5 % up and back, and
  // 200 ms after each step the reactive current must have moved by
  // K_DROOP times the change of |V+| at the filter, within 10 %.
  task automatic case_droop();
    real k_droop, v_ref, vm_before, iq_before, expected, moved;
    real levels[2];
    logic [31:0] k_droop_word, v_ref_word;
    ride_open();
    max_cycles = cycle + 64'(4000 + 3 * (ticks_of(DROOP_SETTLE_S) + 700)) * t_half;
    u_plant.scr = 6.0;
    new_log();
    bring_up_outer();

    // Take the slope from the active copy and hold it to the documented reset
    // values, so that a wrong reset constant cannot set its own expectation.
    bus_read(outer_bank_addr(OUTER_K_DROOP) + ACTIVE_MIRROR_OFS, k_droop_word);
    bus_read(outer_bank_addr(OUTER_K_V_REF) + ACTIVE_MIRROR_OFS, v_ref_word);
    if (k_droop_word != K_DROOP_DOC || v_ref_word != V_REF_DOC)
      error($sformatf("active K_DROOP %08x and V_REF %08x, documented %08x and %08x", k_droop_word, v_ref_word,
                      K_DROOP_DOC, V_REF_DOC));
    k_droop = real'(signed'(k_droop_word[17:0])) / 16384.0;
    v_ref = q_real(v_ref_word);
    $display("droop slope %0.4f pu/pu from V_REF %0.4f pu (active copy)", k_droop, v_ref);
    write_outer_mode(0, 1, 1);
    start_watch();
    wait_frames(ticks_of(DROOP_SETTLE_S));
    measure_sequences(2);
    print_sequences("droop on, grid 1.0 pu");
    vm_before = vp_mag;
    iq_before = ip_q;
    $display("  iq %f pu against K_DROOP (|V+| - V_REF) = %f pu", ip_q, k_droop * (vp_mag - v_ref));

    levels = '{1.0 + DROOP_STEP, 1.0};
    foreach (levels[i]) begin
      $display("grid source to %0.2f pu", levels[i]);
      u_plant.grid_pu = levels[i];
      wait_frames(ticks_of(DROOP_SETTLE_S));
      measure_sequences(2);
      print_sequences($sformatf("200 ms after the step to %0.2f pu", levels[i]));
      expected = k_droop * (vp_mag - vm_before);
      moved = ip_q - iq_before;
      $display("  iq moved by %f pu, K_DROOP times the |V+| change %f pu", moved, expected);
      figure(i == 0 ? "droop_error_up" : "droop_error_down",
             abs_real(moved - expected) / abs_real(expected), 0.10);
      vm_before = vp_mag;
      iq_before = ip_q;
    end
    rt_watch = 0;
    figure("sag_entered", real'(rt_states[SUP_SAG]), 0.0);
    trip_figures("");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask
