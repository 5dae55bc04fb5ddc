// Sag return, unbalanced export and windup peak cases

  localparam real RETURN_PHASE_A = 0.2;
  localparam real RETURN_SAG_S = 0.11;
  localparam real EXPORT_POWER_PU = 0.8;
  localparam real EXPORT_VDC_REF = 1.85;
  localparam real EXPORT_PHASE_A = 0.5;
  localparam int EXPORT_PERIODS = 10;
  localparam int EXPORT_REF_STEPS = 20;
  localparam real PEAK_SKIP_S = 0.04;
  localparam real PEAK_WINDOW_S = 0.04;

  int limit_fd = 0;

  // Open ride.txt and limit.txt, whose U records hold the reference in use
  // of every tick of a window.
  task automatic limit_open();
    ride_open();
    limit_fd = $fopen("limit.txt", "w");
    $fdisplay(limit_fd, "# U phase n time id_ref iq_ref cut_d cut_q valid cut ilim state link pcc");
    $fflush(limit_fd);
  endtask

  // Print a figure for test.py. A miss does not stop the run, so the model
  // replay still runs on the whole log.
  function automatic void limit_figure(string name, real value, real bound, bit upper = 1, bit required = 1);
    string sign;
    if (upper) sign = "<=";
    else sign = ">=";
    $display("  %s = %0.4f, bound %s %0.4f%0s", name, value, sign, bound, required ? "" : " (reported)");
    $fdisplay(ride_fd, "RIDE name=%s value=%0.6f bound=%0.6f kind=%s required=%0d", name, value, bound,
              upper ? "max" : "min", required);
    $fflush(ride_fd);
  endfunction

  task automatic limit_trip_figures();
    string note;
    trip_note(note);
    $display("  %0s, loss of sync %0b, states %0s", note, rt_los, states_seen(rt_states));
    limit_figure("trip", real'(rt_tripped), 0.0);
    limit_figure("loss_of_sync", real'(rt_los), 0.0);
  endtask

  // Reference in use of every tick. The references of imb_outer are taken
  // at F, where imb_cc reads them, and the cut at the done of imb_cc.
  bit use_window = 0;
  string use_phase = "";
  int use_limit = 0;
  int use_ticks = 0;
  int use_cut_ticks = 0;
  int use_invalid_ticks = 0;
  int use_capacitive = 0;
  int use_absorbing = 0;
  int use_first_absorbing = -1;
  real use_worst_q = -1.0e9;
  bit use_recovery_seen = 0;
  int use_sag_again = 0;
  real use_id_ref = 0.0;
  real use_iq_ref = 0.0;

  always @(posedge clk) begin
    if (frame_strobe) begin
      use_id_ref = q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref);
      use_iq_ref = q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref);
    end
    if (u_dut.u_ctrl.o_cc_done && use_window) use_record();
  end

  function automatic void use_record();
    real cut_d, cut_q, pcc, use_q;
    bit cut_flag;
    cut_d = q_real(cc_exp.cut_d);
    cut_q = q_real(cc_exp.cut_q);
    cut_flag = cc_exp.cut_valid && (cc_exp.cut_d_act || cc_exp.cut_q_act);
    pcc = pcc_magnitude();
    use_q = use_iq_ref + cut_q;
    $fdisplay(limit_fd, "U %s %0d %0.7f %0.7f %0.7f %0.7f %0.7f %0d %0d %0d %0d %0.3f %0.5f", use_phase, use_ticks,
              u_plant.t, use_id_ref, use_iq_ref, cut_d, cut_q, cc_exp.cut_valid, cut_flag,
              cc_exp.cut_valid && cc_exp.cut_ilim, u_dut.u_ctrl.o_outer_stat.state, link_v(), pcc);

    // count the capacitive references that the cut turned absorbing
    if (!cc_exp.cut_valid) use_invalid_ticks++;
    if (cut_flag) use_cut_ticks++;
    if (use_iq_ref < 0.0) begin
      use_capacitive++;
      if (use_q > use_worst_q) use_worst_q = use_q;
      if (use_q > 0.0) begin
        use_absorbing++;
        if (use_first_absorbing < 0) use_first_absorbing = use_ticks;
      end
    end
    if (u_dut.u_ctrl.o_outer_stat.state == SUP_RECOVERY) use_recovery_seen = 1;
    else if (use_recovery_seen && u_dut.u_ctrl.o_outer_stat.state == SUP_SAG) use_sag_again++;
    use_ticks++;
    if (use_limit > 0 && use_ticks >= use_limit) use_window = 0;
  endfunction

  task automatic open_use_window(string phase, int limit = 0);
    use_phase = phase;
    use_limit = limit;
    use_ticks = 0;
    use_cut_ticks = 0;
    use_invalid_ticks = 0;
    use_capacitive = 0;
    use_absorbing = 0;
    use_first_absorbing = -1;
    use_worst_q = -1.0e9;
    use_recovery_seen = 0;
    use_sag_again = 0;
    use_window = 1;
  endtask

  task automatic close_use_window();
    use_window = 0;
    $fflush(limit_fd);
    $display("  %s: %0d ticks, cut in %0d, cut not valid in %0d, capacitive reference in %0d, absorbing in use in %0d",
             use_phase, use_ticks, use_cut_ticks, use_invalid_ticks, use_capacitive, use_absorbing);
  endtask

  // Follow the recovery until NORMAL and 40 ticks more, the rule of the
  // balanced-sag matrix.
  task automatic follow_recovery(string label);
    int recovery_max, n;
    recovery_max = ticks_of(RT_RECOVERY_MARGIN_S) + 4 * int'(OUTER_CFG_RESET[3][15:0]);
    n = 0;
    while (n < recovery_max && !(sup_state() == SUP_NORMAL && n >= 40)) begin
      wait_frames(20);
      n += 20;
      if (n % 200 == 0)
        $display("  %s tick %0d: %0s, references %f %f pu, cut %f %f pu, link %0.1f V", label, n,
                 sup_name(sup_state()), use_id_ref, use_iq_ref, q_real(cc_exp.cut_d), q_real(cc_exp.cut_q),
                 link_v());
    end
    wait_frames(40);
  endtask

  // Return from a single-phase sag to 0.2 pu at SCR 6 under the outer loop.
  // RECOVERY ramps the capacitive reference of the curve back to Q_REF, and
  // no tick after the return may use an absorbing current for it.
  task automatic case_recover_1ph();
    real onset, sag_end;
    int sag_ticks, recovery_max;
    limit_open();
    u_plant.scr = 6.0;
    new_log();
    bring_up_outer();
    sag_ticks = ticks_of(RETURN_SAG_S);
    recovery_max = ticks_of(RT_RECOVERY_MARGIN_S) + 4 * int'(OUTER_CFG_RESET[3][15:0]);
    max_cycles = cycle + 64'(ticks_of(0.02) + sag_ticks + recovery_max + 400) * t_half;
    measure_sequences(1);
    print_sequences("before the sag");

    $display("phase a to %0.1f pu for %0.0f ms", RETURN_PHASE_A, RETURN_SAG_S * 1.0e3);
    start_watch();
    u_plant.start_sag('{RETURN_PHASE_A, 1.0, 1.0}, 0.0, RETURN_SAG_S);
    onset = u_plant.sag_start;
    sag_end = onset + RETURN_SAG_S;
    open_use_window("sag");
    for (int k = 0; u_plant.in_sag || k == 0; k++) begin
      wait_frames(1);
      if (k % 400 == 0)
        $display("  sag tick %0d: %0s, |V+| %f pu, references %f %f pu, cut %f %f pu, link %0.1f V", k,
                 sup_name(sup_state()), q_real(sync_exp.vp_mag), use_id_ref, use_iq_ref, q_real(cc_exp.cut_d),
                 q_real(cc_exp.cut_q), link_v());
    end
    close_use_window();

    $display("grid back, capacitive reference followed until NORMAL");
    wait_plant_time(sag_end);
    open_use_window("return");
    follow_recovery("return");
    close_use_window();
    $display("  largest q of the reference in use with a capacitive reference %f pu, first absorbing tick %0d",
             use_worst_q, use_first_absorbing);
    limit_figure("absorbing_ticks", real'(use_absorbing), 0.0);
    limit_figure("capacitive_ticks", real'(use_capacitive), 1.0, 0);
    limit_figure("cut_invalid_ticks", real'(use_invalid_ticks), 0.0);
    limit_figure("cut_ticks_return", real'(use_cut_ticks), real'(use_ticks), 1, 0);
    limit_figure("sag_ticks_after_recovery", real'(use_sag_again), 0.0, 1, 0);
    limit_figure("sag_entered", real'(rt_states[SUP_SAG]), 1.0, 0);
    limit_figure("normal_at_end", real'(sup_state() == SUP_NORMAL), 1.0, 0);
    rt_watch = 0;
    limit_trip_figures();
  endtask

  // Export of 0.8 pu in a single-phase sag to 0.5 pu under the outer loop.
  // VDC_REF is lowered to 1.85 pu, where the rule allows the export on the
  // whole grid but not with the negative sequence of the sag, so the cut
  // acts and the link rises until the export fits. test.py takes the 100 Hz
  // part of the reference in use from the U records of the sag.
  task automatic case_export_unbal();
    real onset, sag_end, v_ref, isc, s_base, vref_pu;
    int window;
    limit_open();
    u_plant.scr = 6.0;
    new_log();
    bring_up_outer();
    window = EXPORT_PERIODS * ticks_of(0.01);
    max_cycles = cycle + 64'(EXPORT_REF_STEPS * 10 + 1300 + 2 * ticks_of(0.02) + ticks_of(JUMP_HOLD_S) + 400) * t_half;

    // size the PV source for the export at the lowered reference
    s_base = 1.5 * V_BASE * I_BASE;
    v_ref = EXPORT_VDC_REF * V_BASE;
    isc = EXPORT_POWER_PU * s_base / v_ref / (1.0 - $exp((v_ref - u_plant.pv_voc) / u_plant.pv_vk));
    $display("PV source to %0.1f A, VDC_REF from 2.0 to %0.2f pu over %0d ticks", isc, EXPORT_VDC_REF,
             EXPORT_REF_STEPS * 10);
    u_plant.pv_isc = isc;
    for (int k = 1; k <= EXPORT_REF_STEPS; k++) begin
      vref_pu = 2.0 - (2.0 - EXPORT_VDC_REF) * k / EXPORT_REF_STEPS;
      bus_write(outer_bank_addr(OUTER_K_VDC_REF), q_of(vref_pu));
      bus_commit();
      wait_frames(10);
    end
    for (int k = 0; k <= 1200; k += 20) begin
      if (abs_real(link_v() - v_ref) < 0.01 * v_ref && k >= 40) break;
      wait_frames(20);
    end
    if (abs_real(link_v() - v_ref) >= 0.01 * v_ref)
      error($sformatf("link %0.1f V, not within 1 %% of %0.1f V", link_v(), v_ref));
    wait_frames(40);
    measure_sequences(1);
    print_sequences("before the sag");
    limit_figure("export_before_pu", ip_d * vp_mag, EXPORT_POWER_PU, 0, 0);

    $display("phase a to %0.1f pu for %0.0f ms", EXPORT_PHASE_A, JUMP_HOLD_S * 1.0e3);
    start_watch();
    u_plant.start_sag('{EXPORT_PHASE_A, 1.0, 1.0}, 0.0, JUMP_HOLD_S);
    onset = u_plant.sag_start;
    sag_end = onset + JUMP_HOLD_S;
    wait_plant_time(onset + EDGE_S);

    // log whole 100 Hz periods of the reference in use
    open_use_window("sag", window);
    for (int k = 0; use_window; k++) begin
      wait_frames(1);
      if (k % 160 == 0)
        $display("  sag tick %0d: %0s, references %f %f pu, cut %f %f pu, link %0.1f V", k + ticks_of(EDGE_S),
                 sup_name(sup_state()), use_id_ref, use_iq_ref, q_real(cc_exp.cut_d), q_real(cc_exp.cut_q),
                 link_v());
    end
    close_use_window();
    measure_sequences(1);
    print_sequences("end of the window");
    limit_figure("export_in_sag_pu", ip_d * vp_mag, EXPORT_POWER_PU, 0, 0);
    limit_figure("cut_invalid_ticks", real'(use_invalid_ticks), 0.0);
    wait_plant_time(sag_end);
    limit_figure("sag_entered", real'(rt_states[SUP_SAG]), 1.0, 0);
    rt_watch = 0;
    limit_trip_figures();
  endtask

  // Peak grid current from two grid cycles after each step of top_windup
  // up to the next step. A step marks the end of the last window.
  real step_from = -1.0;
  real step_peak = 0.0;
  real step_time = 0.0;
  int step_clocks = 0;
  string step_label = "";

  always @(posedge clk) begin
    if (step_from >= 0.0 && u_plant.t >= step_from) begin
      step_clocks++;
      for (int p = 0; p < 3; p++) if (abs_real(u_plant.i2[p]) > step_peak) step_peak = abs_real(u_plant.i2[p]);
    end
  end

  task automatic close_step();
    if (step_label == "") return;
    if (step_clocks == 0)
      $display("  %s: next step %0.1f ms after it, inside the two cycles", step_label,
               (u_plant.t - step_time) * 1.0e3);
    else
      limit_figure({step_label, "_peak_from_40ms_pu"}, step_peak / I_BASE, ride_imax() * (1.0 + 0.10));
    step_from = -1.0;
    step_label = "";
  endtask

  task automatic windup_step(string label);
    close_step();
    step_label = label;
    step_time = u_plant.t;
    step_peak = 0.0;
    step_clocks = 0;
    step_from = step_time + PEAK_SKIP_S;
  endtask

  // Stay at the last reference for two cycles and two more, so that the
  // last step has a window.
  task automatic windup_tail();
    max_cycles += 64'(ticks_of(PEAK_SKIP_S + PEAK_WINDOW_S)) * t_half;
    $display("zero reference held to %0.0f ms after its step", (PEAK_SKIP_S + PEAK_WINDOW_S) * 1.0e3);
    wait_plant_time(step_time + PEAK_SKIP_S + PEAK_WINDOW_S);
    measure_dq();
    $display("  id %f iq %f pu, limit %b", id_pcc, iq_pcc, u_dut.u_ctrl.o_mod_exp.limit_cur);
    close_step();
  endtask

  task automatic case_limit(string name);
    case (name)
      "recover_1ph": case_recover_1ph();
      "export_unbal": case_export_unbal();
      default: fail($sformatf("unknown case %s", name));
    endcase
    $fclose(limit_fd);
    if (error_count > 0) fail($sformatf("%0d checks of the bring-up failed", error_count));
  endtask
