// Feasible-reference cases

  localparam real CUT_HOLD_ID = 0.8;
  localparam real CUT_HOLD_IQ = -0.5;
  localparam real CUT_HOLD_V = 540.0;
  localparam real CUT_RAMP_V = 650.0;
  localparam int CUT_RAMP_STEPS = 10;
  localparam int CUT_RAMP_TICKS = 20;
  localparam int CUT_PLL_TICKS = 2000;
  localparam int CUT_BEFORE_TICKS = 20;
  localparam int CUT_HOLD_TICKS = 200;
  localparam int CUT_SCR3_HOLD_TICKS = 960;
  localparam int CUT_COMMIT_TICK = 80;
  localparam real CUT_HIGH_GRID = 1.1;
  localparam real CUT_HIGH_VLIM = 1.10;
  localparam int CUT_HIGH_HOLD_TICKS = 200;
  localparam real CUT_SAG1_ISC = 900.0;
  localparam real CUT_SAG1_PHASE_A = 0.1;
  localparam real CUT_FIRST_S = 0.02;
  localparam real CUT_NIGHT_S = 1.0;
  localparam real CUT_NIGHT_V_REF = 1.6;
  localparam real CUT_NIGHT_BAND = 0.05;
  localparam real CUT_JUMP_LEVEL = 0.5;
  localparam real CUT_JUMP_DEG = 20.0;
  localparam real CUT_JUMP_S = 0.11;
  localparam real CUT_PLL_SETTLE_S = 0.1;
  localparam int unsigned OUTER_K_V_REF_WORD = 5;
  localparam int unsigned CUT_R_G_WORD = 30;
  localparam int unsigned CUT_X_G_WORD = 31;

  int cut_fd = 0;

  // Sample the cut exports at the done of imb_cc and the modulator
  // feedback at F. The window counts ticks for the figures.
  bit cut_window = 0;
  int cut_ticks = 0;
  int cut_act_ticks = 0;
  int cut_ilim_ticks = 0;
  int cut_invalid_ticks = 0;
  int cut_backstop_ticks = 0;
  int cut_limit_ticks = 0;
  int cut_first_act = -1;
  int cut_last_act = -1;
  bit cut_valid_now = 0;
  bit cut_d_now = 0;
  bit cut_q_now = 0;
  bit cut_ilim_now = 0;
  real cut_d_size = 0.0;
  real cut_q_size = 0.0;
  bit cut_limit_now = 0;
  bit cut_backstop_now = 0;

  always @(posedge clk) begin
    if (u_dut.u_ctrl.o_cc_done) begin
      cut_valid_now = cc_exp.cut_valid;
      cut_d_now = cc_exp.cut_valid && cc_exp.cut_d_act;
      cut_q_now = cc_exp.cut_valid && cc_exp.cut_q_act;
      cut_ilim_now = cc_exp.cut_valid && cc_exp.cut_ilim;
      cut_d_size = q_real(cc_exp.cut_d);
      cut_q_size = q_real(cc_exp.cut_q);
      if (cut_window) begin
        cut_ticks++;
        if (!cut_valid_now) cut_invalid_ticks++;
        if (cut_d_now || cut_q_now) begin
          cut_act_ticks++;
          if (cut_first_act < 0) cut_first_act = cut_ticks - 1;
          cut_last_act = cut_ticks - 1;
        end
        if (cut_ilim_now) cut_ilim_ticks++;
      end
    end
    if (frame_strobe) begin
      cut_limit_now = u_dut.u_ctrl.o_mod_exp.limit_cur;
      cut_backstop_now = u_dut.u_ctrl.o_mod_exp.backstop_cur;
      if (cut_window) begin
        if (cut_limit_now) cut_limit_ticks++;
        if (cut_backstop_now) cut_backstop_ticks++;
      end
    end
  end

  // Bound the damping term of the plant at each apex as imb_mod bounds the
  // term of imb_cc: K_D times the capacitor current less the fundamental
  // that c_f predicts from the filter voltage, in alpha-beta.
  real cut_damp_plant = 0.0;
  function automatic real cut_plant_damping();
    real ic[3], ic_a, ic_b, v_a, v_b, k_d, c_f, d_a, d_b;
    k_d = real'(signed'(CC_BANK_RESET[CC_K_K_D][17:0])) / 16384.0;
    c_f = real'(signed'(CC_BANK_RESET[CC_K_C_F][17:0])) / 262144.0;
    for (int p = 0; p < 3; p++) ic[p] = (u_plant.i1[p] - u_plant.i2[p]) / I_BASE;
    ic_a = (2.0 * ic[0] - ic[1] - ic[2]) / 3.0;
    ic_b = (ic[1] - ic[2]) / $sqrt(3.0);
    v_a = (2.0 * u_plant.vc[0] - u_plant.vc[1] - u_plant.vc[2]) / (3.0 * V_BASE);
    v_b = (u_plant.vc[1] - u_plant.vc[2]) / ($sqrt(3.0) * V_BASE);
    d_a = abs_real(k_d * (ic_a + c_f * v_b));
    d_b = abs_real(k_d * (ic_b - c_f * v_a));
    return d_a > d_b ? d_a + d_b / 2.0 : d_b + d_a / 2.0;
  endfunction

  always @(posedge clk) begin
    if (cut_window && u_dut.apex) cut_damp_plant = cut_plant_damping();
  end

  task automatic open_cut_window();
    cut_ticks = 0;
    cut_act_ticks = 0;
    cut_ilim_ticks = 0;
    cut_invalid_ticks = 0;
    cut_backstop_ticks = 0;
    cut_limit_ticks = 0;
    cut_first_act = -1;
    cut_last_act = -1;
    cut_window = 1;
  endtask

  // Open ride.txt and cut.txt. The header of cut.txt carries the plant and
  // the package reset values that the rule of test.py needs.
  task automatic cut_open();
    ride_open();
    cut_fd = $fopen("cut.txt", "w");
    $fwrite(cut_fd, "# phase tick time id iq vc link id_ref iq_ref ");
    $fdisplay(cut_fd, "valid cut_d_act cut_q_act ilim cut_d cut_q limit backstop damp_plant");
    $fflush(cut_fd);
  endtask

  // note the plant and the limits in force
  task automatic cut_plant_note();
    $fdisplay(cut_fd, "P scr=%0.6f x_over_r=%0.6f grid=%0.6f l1=%0.6f r1=%0.6f cf=%0.6f l2=%0.6f r2=%0.6f", u_plant.scr,
              u_plant.x_over_r, u_plant.grid_pu, u_plant.l1_pu, u_plant.r1_pu, u_plant.cf_pu, u_plant.l2_pu,
              u_plant.r2_pu);
    $fdisplay(cut_fd, "L k_lim=%0.9f imax=%0.9f x_dec=%0.9f v_base=%0.6f",
              real'(MOD_BANK_RESET[MOD_W_K_LIM]) / 131072.0, ride_imax(),
              real'(signed'(CC_BANK_RESET[CC_K_X_DEC][17:0])) / 16384.0, V_BASE);
    $fflush(cut_fd);
  endtask

  // Print a figure that test.py judges. Unlike figure(), a miss does not
  // stop the run, so the model replay still runs on the whole log.
  function automatic void cut_figure(string name, real value, real bound, bit upper = 1, bit required = 1);
    string sign;
    if (upper) sign = "<=";
    else sign = ">=";
    $display("  %s = %0.4f, bound %s %0.4f%0s", name, value, sign, bound, required ? "" : " (reported)");
    $fdisplay(ride_fd, "RIDE name=%s value=%0.6f bound=%0.6f kind=%s required=%0d", name, value, bound,
              upper ? "max" : "min", required);
    $fflush(ride_fd);
  endfunction

  // keep a figure whose bound test.py computes from the plant
  function automatic void cut_value(string name, real value);
    $display("  %s = %0.4f, judged by test.py", name, value);
    $fdisplay(cut_fd, "F %s %0.6f", name, value);
    $fflush(cut_fd);
  endfunction

  task automatic cut_trip_figures();
    string note;
    trip_note(note);
    $display("  %0s, loss of sync %0b, states %0s", note, rt_los, states_seen(rt_states));
    cut_figure("trip", real'(rt_tripped), 0.0);
    cut_figure("loss_of_sync", real'(rt_los), 0.0);
  endtask

  // average the grid current and the filter voltage over one tick
  real cut_id, cut_iq, cut_vc;
  task automatic cut_measure_tick();
    real sum_d, sum_q, sum_v;
    sum_d = 0.0;
    sum_q = 0.0;
    sum_v = 0.0;
    for (int k = 0; k < 8; k++) begin
      wait_clocks(t_half / 8);
      measure_dq();
      sum_d += id_pcc;
      sum_q += iq_pcc;
      sum_v += pcc_magnitude();
    end
    cut_id = sum_d / 8.0;
    cut_iq = sum_q / 8.0;
    cut_vc = sum_v / 8.0;
  endtask

  // write one tick record of cut.txt
  function automatic void cut_write(string phase, int k, real id, real iq, real vc, real id_ref, real iq_ref);
    $fdisplay(cut_fd, "C %s %0d %0.7f %0.6f %0.6f %0.6f %0.3f %0.6f %0.6f %0d %0d %0d %0d %0.6f %0.6f %0d %0d %0.6f",
              phase, k, u_plant.t, id, iq, vc, link_v(), id_ref, iq_ref, cut_valid_now, cut_d_now, cut_q_now,
              cut_ilim_now, cut_d_size, cut_q_size, cut_limit_now, cut_backstop_now, cut_damp_plant);
  endfunction

  // Follow n ticks at fixed references and record each of them. The peak
  // meters restart at tick meter_tick.
  task automatic cut_follow(string phase, int n, real id_ref, real iq_ref, int meter_tick = -1);
    for (int k = 0; k < n; k++) begin
      if (k == meter_tick) u_plant.reset_meters();
      cut_measure_tick();
      cut_write(phase, k, cut_id, cut_iq, cut_vc, id_ref, iq_ref);
      if (k % 50 == 0 || k < 3)
        $display("  %s tick %0d: id %f iq %f pu, |vc| %f pu, link %0.1f V, cut %b%b%b (%f, %f), limit %b", phase,
                 k, cut_id, cut_iq, cut_vc, link_v(), cut_d_now, cut_q_now, cut_ilim_now, cut_d_size,
                 cut_q_size, cut_limit_now);
    end
    $fflush(cut_fd);
  endtask

  task automatic cut_counts(string label);
    $display("  %s: %0d ticks, cut in %0d (first %0d, last %0d), current limit won in %0d, cut not valid in %0d",
             label, cut_ticks, cut_act_ticks, cut_first_act, cut_last_act, cut_ilim_ticks, cut_invalid_ticks);
    $display("  %s: vector limit in %0d, radial backstop in %0d", label, cut_limit_ticks, cut_backstop_ticks);
  endtask

  // Ramp host references at a link that allows them, then let the PLL
  // settle on the turned filter voltage (doc/sync.rst gives about 2,000
  // ticks), as top_kff_commit does.
  task automatic cut_ramp_references(real id_ref, real iq_ref);
    for (int k = 1; k <= CUT_RAMP_STEPS; k++) begin
      set_current_ref(id_ref * k / CUT_RAMP_STEPS, iq_ref * k / CUT_RAMP_STEPS);
      wait_frames(CUT_RAMP_TICKS);
    end
    settle_integrators();
    for (int k = 0; k < CUT_PLL_TICKS; k += 500) begin
      wait_frames(500);
      measure_dq();
      $display("  tick %0d after the settling: id %f iq %f pu, v+q %f pu", k + 500, id_pcc, iq_pcc,
               q_real(sync_exp.vp_q));
    end
  endtask

  // Write Z_g as a host that knows its grid would: scale times the grid
  // resistance and reactance of the plant at its SCR and X/R, in Q3.14. A
  // scale of 0 leaves both words at their reset value of 0.
  task automatic cut_grid_impedance(string name, real scale);
    real z_grid, r_g, x_g;
    logic [31:0] r_word, x_word;
    z_grid = u_plant.scr > 0.0 ? 1.0 / u_plant.scr : 0.0;
    r_g = scale * z_grid / $sqrt(1.0 + u_plant.x_over_r ** 2);
    x_g = r_g * u_plant.x_over_r;
    r_word = gain_word(r_g);
    x_word = gain_word(x_g);
    if (scale != 0.0) begin
      $display("Z_g set to %0.2f times the grid of SCR %0.1f: r_g %f, x_g %f pu", scale, u_plant.scr, r_g, x_g);
      bus_write(cc_addr(CUT_R_G_WORD), r_word);
      bus_write(cc_addr(CUT_X_G_WORD), x_word);
      bus_commit();
    end else begin
      $display("Z_g left at 0");
    end
    cut_value({name, "_r_g_pu"}, real'(signed'(r_word[17:0])) / 16384.0);
    cut_value({name, "_x_g_pu"}, real'(signed'(x_word[17:0])) / 16384.0);
  endtask

  // An export reference held where the link cannot give it. Z_g is written
  // before the references are ramped at 2 x 650 V, well inside the rule,
  // then the stiff link steps down to 2 x 540 V. With commit_tick set, Z_g
  // is written again alone in that tick of the hold, and the rest of the
  // hold is recorded as the phase after.
  task automatic cut_hold_run(real scr, real zg_scale, int hold_ticks, int commit_tick = -1,
                              real commit_scale = 0.0, int meter_tick = -1);
    int first_part;
    cut_open();
    max_cycles = cycle + 64'(4000 + hold_ticks) * t_half;
    u_plant.scr = scr;
    u_plant.dc_stiff = 1;
    u_plant.vp_set = CUT_RAMP_V;
    u_plant.vn_set = CUT_RAMP_V;
    new_log();
    cut_plant_note();
    bring_up(1);
    cut_grid_impedance("hold", zg_scale);
    settle_integrators();

    $display("references ramped to (%0.2f, %0.2f) pu at 2 x %0.0f V, SCR %0.1f", CUT_HOLD_ID, CUT_HOLD_IQ,
             u_plant.vp_set, scr);
    cut_ramp_references(CUT_HOLD_ID, CUT_HOLD_IQ);
    open_cut_window();
    cut_follow("before", CUT_BEFORE_TICKS, CUT_HOLD_ID, CUT_HOLD_IQ);
    cut_counts("before the step");

    $display("link stepped to 2 x %0.0f V for %0d ticks", CUT_HOLD_V, hold_ticks);
    start_watch();
    u_plant.vp_set = CUT_HOLD_V;
    u_plant.vn_set = CUT_HOLD_V;
    open_cut_window();
    first_part = commit_tick < 0 ? hold_ticks : commit_tick;
    cut_follow("hold", first_part, CUT_HOLD_ID, CUT_HOLD_IQ, meter_tick);

    // commit Z_g alone, then follow the rest of the hold
    if (commit_tick >= 0) begin
      cut_grid_impedance("commit", commit_scale);
      cut_follow("after", hold_ticks - commit_tick, CUT_HOLD_ID, CUT_HOLD_IQ);
    end
    cut_window = 0;
    cut_counts("hold");
    if (meter_tick >= 0)
      cut_figure("peak_late_pu", u_plant.i2_peak / I_BASE, ride_imax() * (1.0 + 0.10));
    cut_figure("cut_invalid_ticks", real'(cut_invalid_ticks), 0.0);
    cut_figure("cut_ticks", real'(cut_act_ticks), real'(hold_ticks), 1, 0);
    cut_figure("backstop_ticks", real'(cut_backstop_ticks), 0.0, 1, 0);
    rt_watch = 0;
    cut_trip_figures();
  endtask

  // Z_g of the plant at SCR 6
  task automatic case_cut_hold();
    cut_hold_run(6.0, 1.0, CUT_HOLD_TICKS);
  endtask

  // Z_g left at 0 at SCR 3, so the rule works on the filter voltage. The
  // peak meter restarts two grid cycles after the step.
  task automatic case_cut_scr3_zg0();
    cut_hold_run(3.0, 0.0, CUT_SCR3_HOLD_TICKS, -1, 0.0, ticks_of(EDGE_S));
  endtask

  // Z_g from 0 to the plant's in the hold at SCR 6
  task automatic case_cut_zg_commit();
    cut_hold_run(6.0, 0.0, CUT_HOLD_TICKS, CUT_COMMIT_TICK, 1.0);
  endtask

  // Z_g at twice the plant's at SCR 6
  task automatic case_cut_zg_twice();
    cut_hold_run(6.0, 2.0, CUT_HOLD_TICKS);
  endtask

  // Single-phase sag from 1 pu export at SCR 6 under the outer loop. The
  // PV source is raised to 900 A, 0.99 pu of power at the link reference,
  // so that the DC loop and not the current limit holds the link.
  task automatic case_cut_sag1ph();
    real onset, sag_end, imax;
    int recovery_max, n;
    cut_open();
    imax = ride_imax();
    u_plant.scr = 6.0;
    new_log();
    cut_plant_note();
    bring_up_outer();
    max_cycles = cycle + 64'(7000) * t_half;

    $display("PV source raised to %0.0f A", CUT_SAG1_ISC);
    u_plant.pv_isc = CUT_SAG1_ISC;
    bus_write(outer_bank_addr(OUTER_K_KP_DC), 2 * OUTER_BANK_RESET[OUTER_K_KP_DC]);
    bus_write(outer_bank_addr(OUTER_K_KI_TS_DC), raised_ki_ts_dc());
    bus_commit();
    wait_frames(200);
    wait_link_settled(1200);
    bus_write(outer_bank_addr(OUTER_K_KP_DC), OUTER_BANK_RESET[OUTER_K_KP_DC]);
    bus_write(outer_bank_addr(OUTER_K_KI_TS_DC), OUTER_BANK_RESET[OUTER_K_KI_TS_DC]);
    bus_commit();
    wait_frames(40);
    measure_sequences(1);
    print_sequences("before the sag");
    cut_figure("export_before_pu", ip_d, 0.95, 0, 0);

    $display("phase a to %0.1f pu for %0.0f ms", CUT_SAG1_PHASE_A, JUMP_HOLD_S * 1.0e3);
    start_watch();
    open_cut_window();
    u_plant.start_sag('{CUT_SAG1_PHASE_A, 1.0, 1.0}, 0.0, JUMP_HOLD_S);
    onset = u_plant.sag_start;
    sag_end = onset + JUMP_HOLD_S;
    for (int k = 0; k < ticks_of(CUT_FIRST_S); k++) begin
      cut_measure_tick();
      cut_write("sag", k, cut_id, cut_iq, cut_vc, q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref),
                q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref));
    end
    cut_counts("first 20 ms");
    cut_figure("cut_ticks_20ms", real'(cut_act_ticks), 0.0);
    cut_figure("cut_invalid_ticks_20ms", real'(cut_invalid_ticks), 0.0);
    cut_figure("ilim_ticks_20ms", real'(cut_ilim_ticks), 0.0, 1, 0);
    wait_plant_time(onset + EDGE_S);
    u_plant.reset_meters();
    measure_sequences(2);
    print_sequences("40 ms into the sag");
    wait_plant_time(sag_end);
    cut_counts("whole sag");
    cut_figure("peak_in_sag_pu", u_plant.i2_peak / I_BASE, imax * (1.0 + 0.10));
    cut_figure("cut_ticks_sag", real'(cut_act_ticks), real'(cut_ticks), 1, 0);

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
    cut_window = 0;
    cut_figure("peak_after_pu", u_plant.i2_peak / I_BASE, imax * (1.0 + 0.10));
    cut_figure("backstop_ticks", real'(cut_backstop_ticks), 0.0, 1, 0);
    cut_figure("sag_entered", real'(rt_states[SUP_SAG]), 1.0, 0);
    cut_figure("normal_at_end", real'(sup_state() == SUP_NORMAL), 1.0, 0);
    rt_watch = 0;
    cut_trip_figures();
  endtask

  // Night on the bare capacitor: the link is brought to its reference with
  // Q_REF 0, then the droop asks for K_DROOP (|V+| - 1.6) of reactive
  // current, about 1.2 pu capacitive, beyond IMAX, for 1 s.
  task automatic case_cut_night();
    real worst, deviation;
    int worst_tick, night_ticks;
    cut_open();
    night_ticks = ticks_of(CUT_NIGHT_S);
    max_cycles = cycle + 64'(4500 + night_ticks) * t_half;
    bare_start(0.0);
    cut_plant_note();
    settle_integrators();
    wait_link_settled(1200);

    $display("droop on with V_REF %0.2f pu for %0.1f s", CUT_NIGHT_V_REF, CUT_NIGHT_S);
    start_watch();
    bus_write(outer_bank_addr(OUTER_K_V_REF_WORD), q_of(CUT_NIGHT_V_REF));
    bus_commit();
    write_outer_mode(0, 1, 1);
    open_cut_window();
    worst = 0.0;
    worst_tick = 0;
    for (int k = 0; k < night_ticks; k++) begin
      cut_measure_tick();
      deviation = abs_real(link_v() - VDC_REF_V) / VDC_REF_V;
      if (deviation > worst) begin
        worst = deviation;
        worst_tick = k;
      end
      cut_write("night", k, cut_id, cut_iq, cut_vc, q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref),
                q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref));
      if (k % 1000 == 0)
        $display("  night tick %0d: link %0.1f V, id %f iq %f pu, references %f %f pu, cut %b%b%b, limit %b", k,
                 link_v(), cut_id, cut_iq, q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref),
                 q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref), cut_d_now, cut_q_now, cut_ilim_now, cut_limit_now);
    end
    cut_window = 0;
    cut_counts("night");
    $display("  link from %0.1f V to %0.1f V, worst deviation in tick %0d", u_plant.vdc_min, u_plant.vdc_max,
             worst_tick);
    cut_figure("link_deviation", worst, CUT_NIGHT_BAND);
    cut_figure("cut_invalid_ticks", real'(cut_invalid_ticks), 0.0);
    cut_figure("cut_ticks", real'(cut_act_ticks), real'(night_ticks), 1, 0);
    cut_figure("sag_entered", real'(rt_states[SUP_SAG]), 0.0);
    rt_watch = 0;
    cut_trip_figures();
  endtask

  // Export of 1 pu at a grid source of 1.1 pu, with Z_g of the plant. The
  // link is lowered past the point where the cut acts, to a VLIM of 1.10 pu,
  // below the grid voltage whatever the allowances, and held there.
  task automatic case_cut_highgrid();
    real k_lim, v_low, v_start;
    int steps;
    cut_open();
    max_cycles = cycle + 64'(5000) * t_half;
    k_lim = real'(MOD_BANK_RESET[MOD_W_K_LIM]) / 131072.0;
    u_plant.scr = 6.0;
    u_plant.grid_pu = CUT_HIGH_GRID;
    u_plant.dc_stiff = 1;
    new_log();
    cut_plant_note();
    bring_up(1);
    cut_grid_impedance("hold", 1.0);
    settle_integrators();

    $display("export ramped to 1.0 pu at a grid source of %0.2f pu", CUT_HIGH_GRID);
    cut_ramp_references(1.0, 0.0);
    open_cut_window();
    cut_follow("before", CUT_BEFORE_TICKS, 1.0, 0.0);
    cut_counts("before the ramp");

    v_low = CUT_HIGH_VLIM * V_BASE / k_lim / 2.0;
    v_start = u_plant.vp_set;
    steps = int'(v_start - v_low) + 1;
    $display("link lowered from 2 x %0.1f V to 2 x %0.1f V, one step a tick", v_start, v_low);
    start_watch();
    open_cut_window();
    for (int k = 1; k <= steps; k++) begin
      u_plant.vp_set = v_start - (v_start - v_low) * k / steps;
      u_plant.vn_set = u_plant.vp_set;
      cut_measure_tick();
      cut_write("ramp", k - 1, cut_id, cut_iq, cut_vc, 1.0, 0.0);
    end
    cut_counts("ramp");
    $display("held at 2 x %0.1f V for %0d ticks", v_low, CUT_HIGH_HOLD_TICKS);
    open_cut_window();
    cut_follow("hold", CUT_HIGH_HOLD_TICKS, 1.0, 0.0);
    cut_window = 0;
    cut_counts("hold");
    cut_figure("cut_invalid_ticks", real'(cut_invalid_ticks), 0.0);
    cut_figure("backstop_ticks", real'(cut_backstop_ticks), 0.0, 1, 0);
    rt_watch = 0;
    cut_trip_figures();
  endtask

  // Gate enable at zero host references on a stiff link at the rectified
  // line peak, where VLIM is about the grid voltage.
  task automatic case_cut_start();
    int window;
    cut_open();
    max_cycles = cycle + 64'(4000) * t_half;
    u_plant.scr = 6.0;
    u_plant.dc_stiff = 1;
    u_plant.vp_set = LINE_PEAK_V / 2.0;
    u_plant.vn_set = LINE_PEAK_V / 2.0;
    new_log();
    cut_plant_note();
    ride_lock();
    select_host_ref();
    clear_trip();

    $display("gate enable at zero reference, link %0.1f V", link_v());
    cut_measure_tick();
    cut_write("off", 0, cut_id, cut_iq, cut_vc, 0.0, 0.0);
    start_watch();
    open_cut_window();
    glb_ctrl[0] = 1'b1;
    bus_write(glb_addr(GLB_CTRL_WORD), glb_ctrl);
    window = ticks_of(INRUSH_S);
    cut_follow("start", window, 0.0, 0.0);
    cut_counts("first 20 ms");
    cut_value("peak_grid_current_20ms_pu", u_plant.i2_peak / I_BASE);
    cut_figure("cut_invalid_ticks", real'(cut_invalid_ticks), 0.0);
    cut_figure("backstop_ticks", real'(cut_backstop_ticks), 0.0, 1, 0);
    wait_frames(window);
    cut_window = 0;
    rt_watch = 0;
    cut_trip_figures();
  endtask

  // Balanced sag to 0.5 pu with a 20 degree jump under the outer loop. The
  // source turns back at the return, so v+q jumps by sin 20 degrees before
  // the PLL follows.
  task automatic case_cut_jump20();
    real onset, sag_end;
    int recovery_max, n, returned, settle;
    cut_open();
    u_plant.scr = 6.0;
    new_log();
    cut_plant_note();
    bring_up_outer();
    max_cycles = cycle + 64'(4000) * t_half;

    $display("balanced sag to %0.1f pu with a %0.0f degree jump for %0.0f ms", CUT_JUMP_LEVEL, CUT_JUMP_DEG,
             CUT_JUMP_S * 1.0e3);
    start_watch();
    open_cut_window();
    u_plant.start_sag('{CUT_JUMP_LEVEL, CUT_JUMP_LEVEL, CUT_JUMP_LEVEL}, CUT_JUMP_DEG, CUT_JUMP_S);
    onset = u_plant.sag_start;
    sag_end = onset + CUT_JUMP_S;
    wait_plant_time(sag_end);
    cut_counts("sag");
    cut_figure("cut_ticks_sag", real'(cut_act_ticks), real'(cut_ticks), 1, 0);
    cut_figure("backstop_ticks_sag", real'(cut_backstop_ticks), 0.0);

    $display("grid back with the jump undone");
    open_cut_window();
    settle = ticks_of(CUT_PLL_SETTLE_S);
    for (int k = 0; k < settle; k++) begin
      cut_measure_tick();
      cut_write("return", k, cut_id, cut_iq, cut_vc, q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref),
                q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref));
      if (k % 100 == 0 || k < 3)
        $display("  return tick %0d: v+q %f pu, id %f iq %f pu, cut %b%b%b (%f, %f), limit %b", k,
                 q_real(sync_exp.vp_q), cut_id, cut_iq, cut_d_now, cut_q_now, cut_ilim_now, cut_d_size,
                 cut_q_size, cut_limit_now);
    end
    cut_counts("100 ms after the return");
    returned = cut_ticks;
    cut_figure("cut_ticks_return", real'(cut_act_ticks), real'(settle), 1, 0);
    cut_figure("last_cut_tick_return", real'(cut_last_act), real'(settle), 1, 0);
    cut_figure("cut_invalid_ticks", real'(cut_invalid_ticks), 0.0);

    // follow the recovery until NORMAL
    recovery_max = ticks_of(RT_RECOVERY_MARGIN_S) + 4 * int'(OUTER_CFG_RESET[3][15:0]);
    n = returned;
    while (n < recovery_max && !(sup_state() == SUP_NORMAL && n >= 40)) begin
      wait_frames(20);
      n += 20;
    end
    wait_frames(40);
    cut_window = 0;
    cut_counts("return to the end");
    cut_figure("backstop_ticks_after", real'(cut_backstop_ticks), 0.0);
    cut_figure("sag_entered", real'(rt_states[SUP_SAG]), 1.0, 0);
    cut_figure("normal_at_end", real'(sup_state() == SUP_NORMAL), 1.0, 0);
    rt_watch = 0;
    cut_trip_figures();
  endtask

  task automatic case_cut(string name);
    case (name)
      "cut_hold": case_cut_hold();
      "cut_sag1ph": case_cut_sag1ph();
      "cut_night": case_cut_night();
      "cut_highgrid": case_cut_highgrid();
      "cut_start": case_cut_start();
      "cut_jump20": case_cut_jump20();
      "cut_scr3_zg0": case_cut_scr3_zg0();
      "cut_zg_commit": case_cut_zg_commit();
      "cut_zg_twice": case_cut_zg_twice();
      default: fail($sformatf("unknown case %s", name));
    endcase
    $fclose(cut_fd);
    if (error_count > 0) fail($sformatf("%0d checks of the bring-up failed", error_count));
  endtask
