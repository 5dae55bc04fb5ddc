// Control, outer-loop and ride-through cases

  // name the outer-loop words
  localparam int unsigned OUTER_MODE_WORD = 0;
  localparam int unsigned OUTER_ENV_V_WORD = 4;
  localparam int unsigned OUTER_ENV_T_WORD = 8;

  localparam int unsigned OUTER_K_KP_DC = 1;
  localparam int unsigned OUTER_K_KI_TS_DC = 2;
  localparam int unsigned OUTER_K_Q_REF = 3;
  localparam int unsigned OUTER_K_IMAX = 6;
  localparam int unsigned OUTER_K_NEG = 15;

  localparam int unsigned MODE_HOST_REF = 0;
  localparam int unsigned MODE_DROOP = 1;
  localparam int unsigned MODE_SUP_EN = 2;

  // set the PV source of the outer cases (0.5 pu of power at the reference)
  localparam real RT_PV_ISC = 500.0;
  localparam real RT_RECOVERY_MARGIN_S = 0.025;
  localparam real VDC_REF_V = 2.0 * V_BASE;

  // Allow 5 % of IMAX on the fundamental of the peak phase current for the
  // tracking error of the current loop, the same share as the step overshoot.
  localparam real IMAX_MARGIN = 0.05;

  function automatic logic [11:0] outer_addr(int word);
    return OUTER_CFG_BASE + 12'(4 * word);
  endfunction

  function automatic logic [11:0] outer_bank_addr(int word);
    return OUTER_BANK_BASE + 12'(4 * word);
  endfunction

  function automatic int ticks_of(real seconds);
    return int'(seconds / (real'(t_half) * T_CLK_NS * 1.0e-9));
  endfunction

  function automatic int outer_ticks_of(real seconds);
    return ticks_of(seconds) / 4;
  endfunction

  function automatic logic [31:0] gain_word(real value);
    return 32'(int'(value * 16384.0)) & 32'h0003_FFFF;
  endfunction

  function automatic real link_v();
    return u_plant.vp + u_plant.vn;
  endfunction

  // forget the mode at every reset
  always @(posedge clk) begin
    if (!rst_n) outer_mode_set = 0;
  end

  // One process makes the host transfers of these cases, for the same
  // reason as the step process below.
  typedef enum int {
    BUS_IDLE,
    BUS_WRITE,
    BUS_READ,
    BUS_COMMIT
  } bus_e;

  bus_e bus_request = BUS_IDLE;
  logic [11:0] bus_addr = '0;
  logic [31:0] bus_data = '0;

  always begin
    while (bus_request == BUS_IDLE) @(handshake);
    case (bus_request)
      BUS_WRITE: u_apb.write(bus_addr, bus_data);
      BUS_READ: u_apb.read(bus_addr, bus_data);
      BUS_COMMIT: commit();
      default: ;
    endcase
    bus_request = BUS_IDLE;
    handshake++;
  end

  task automatic bus_write(logic [11:0] addr, logic [31:0] data);
    bus_addr = addr;
    bus_data = data;
    bus_request = BUS_WRITE;
    handshake++;
    while (bus_request != BUS_IDLE) @(handshake);
  endtask

  task automatic bus_read(logic [11:0] addr, output logic [31:0] data);
    bus_addr = addr;
    bus_request = BUS_READ;
    handshake++;
    while (bus_request != BUS_IDLE) @(handshake);
    data = bus_data;
  endtask

  task automatic bus_commit();
    bus_request = BUS_COMMIT;
    handshake++;
    while (bus_request != BUS_IDLE) @(handshake);
  endtask

  task automatic bus_stat(output glb_stat_t st);
    logic [31:0] data;
    bus_read(glb_addr(GLB_STAT_WORD), data);
    st = glb_stat_t'(data);
  endtask

  task automatic write_outer_mode(bit host_ref, bit droop, bit sup_en);
    logic [31:0] mode, data;
    mode = '0;
    mode[MODE_HOST_REF] = host_ref;
    mode[MODE_DROOP] = droop;
    mode[MODE_SUP_EN] = sup_en;
    bus_write(outer_addr(OUTER_MODE_WORD), mode);
    bus_read(outer_addr(OUTER_MODE_WORD), data);
    if (data != mode) fail($sformatf("OUTER_MODE reads %08x, written %08x", data, mode));
    outer_mode_set = 1;
  endtask

  // Run the long shared steps in one process, so that their code exists
  // once. Verilator inlines a task at every call site, and inlined bodies
  // made the simulator source too large to compile in reasonable time.
  typedef enum int {
    STEP_NONE,
    STEP_HOST_REF,
    STEP_BRING_UP_OUTER,
    STEP_SEQUENCES,
    STEP_FOLLOW_NEGATIVE
  } step_e;

  step_e step_request = STEP_NONE;
  int step_cycles = 1;
  real follow_ref[2];
  real follow_start[2];
  string follow_label = "";
  bit follow_early = 1;

  always begin
    while (step_request == STEP_NONE) @(handshake);
    case (step_request)
      STEP_HOST_REF: write_outer_mode(1, 0, 0);
      STEP_BRING_UP_OUTER: do_bring_up_outer();
      STEP_SEQUENCES: do_measure_sequences(step_cycles);
      STEP_FOLLOW_NEGATIVE: do_follow_negative();
      default: ;
    endcase
    step_request = STEP_NONE;
    handshake++;
  end

  task automatic run_step(step_e step);
    step_request = step;
    handshake++;
    while (step_request != STEP_NONE) @(handshake);
  endtask

  task automatic select_host_ref();
    run_step(STEP_HOST_REF);
  endtask

  task automatic bring_up_outer();
    run_step(STEP_BRING_UP_OUTER);
  endtask

  task automatic measure_sequences(int cycles = 1);
    step_cycles = cycles;
    run_step(STEP_SEQUENCES);
  endtask

  task automatic follow_negative(real d_ref, real q_ref, real d_start, real q_start, string label);
    follow_ref = '{d_ref, q_ref};
    follow_start = '{d_start, q_start};
    follow_label = label;
    run_step(STEP_FOLLOW_NEGATIVE);
  endtask

  function automatic sup_state_e sup_state();
    return u_dut.u_ctrl.o_outer_stat.state;
  endfunction

  function automatic string sup_name(logic [1:0] state);
    case (state)
      2'd0: return "NORMAL";
      2'd1: return "SAG";
      2'd2: return "RECOVERY";
      default: return "TRIP";
    endcase
  endfunction

  // note the clock of the supervisor trip event
  longint sup_evt_clock = -1;
  always @(posedge clk) begin
    if (u_dut.u_ctrl.o_sup_trip_evt) sup_evt_clock = mon_clock;
  end

  // The outer cases run on the reset curve and envelope. A case can change
  // K_NEG and the first envelope breakpoint before its bring-up.
  logic [31:0] outer_k_neg = '0;
  real env_pu = 0.0;
  real env_s = 0.0;

  task automatic configure_outer();
    write_outer_mode(0, 0, 1);
    if (env_s > 0.0) begin
      bus_write(outer_addr(OUTER_ENV_V_WORD), q_of(env_pu));
      bus_write(outer_addr(OUTER_ENV_T_WORD), outer_ticks_of(env_s));
    end
    if (outer_k_neg != 0) begin
      bus_write(outer_bank_addr(OUTER_K_NEG), outer_k_neg);
      bus_commit();
    end
  endtask

  // Saturate the raised integral gain of a bring-up at the largest positive
  // word, because 16 times the reset KI_TS_DC no longer fits its 18 bits.
  localparam logic [31:0] KI_TS_DC_MAX = 32'h0001_FFFF;

  function automatic logic [31:0] raised_ki_ts_dc();
    logic [31:0] word;
    word = 16 * OUTER_BANK_RESET[OUTER_K_KI_TS_DC];
    return word > KI_TS_DC_MAX ? KI_TS_DC_MAX : word;
  endfunction

  // Bring the stage up under the outer loop on a PV-fed link that starts at
  // the open-circuit voltage with the gates off.
  task automatic do_bring_up_outer();
    max_cycles += 64'(3000) * t_half;
    host_ref_mode = 0;
    u_plant.dc_stiff = 0;
    u_plant.pv_isc = RT_PV_ISC;
    u_plant.vp = u_plant.pv_voc / 2.0;
    u_plant.vn = u_plant.pv_voc / 2.0;
    bring_up(1);

    // Raise the DC-link gains while the current integrators settle, so that
    // the link comes down from the open-circuit voltage sooner.
    bus_write(outer_bank_addr(OUTER_K_KP_DC), 2 * OUTER_BANK_RESET[OUTER_K_KP_DC]);
    bus_write(outer_bank_addr(OUTER_K_KI_TS_DC), raised_ki_ts_dc());
    settle_integrators();
    wait_link_settled(1200);
    bus_write(outer_bank_addr(OUTER_K_KP_DC), OUTER_BANK_RESET[OUTER_K_KP_DC]);
    bus_write(outer_bank_addr(OUTER_K_KI_TS_DC), OUTER_BANK_RESET[OUTER_K_KI_TS_DC]);
    bus_commit();
    wait_frames(40);
  endtask

  task automatic wait_link_settled(int max_ticks);
    for (int k = 0; k <= max_ticks; k += 20) begin
      if (abs_real(link_v() - VDC_REF_V) < 0.01 * VDC_REF_V && k >= 40) begin
        measure_dq();
        $display("  link %0.1f V after %0d ticks (reference %0.1f V), id %f iq %f pu", link_v(), k,
                 VDC_REF_V, id_pcc, iq_pcc);
        return;
      end
      wait_frames(20);
    end
    measure_dq();
    error($sformatf("link %0.1f V after %0d ticks, reference %0.1f V (id %f iq %f pu)", link_v(),
                    max_ticks, VDC_REF_V, id_pcc, iq_pcc));
  endtask

  // watch trips, loss of sync and supervisor states clock by clock
  bit rt_watch = 0;
  bit rt_tripped = 0;
  bit rt_los = 0;
  real rt_trip_time = 0.0;
  logic [3:0] rt_states = '0;
  always @(posedge clk) begin
    if (rt_watch) begin
      if (u_dut.u_ctrl.i_tripped && !rt_tripped) rt_trip_time = u_plant.t;
      if (u_dut.u_ctrl.i_tripped) rt_tripped = 1;
      if (sync_flags.loss_of_sync) rt_los = 1;
      rt_states[u_dut.u_ctrl.o_outer_stat.state] = 1'b1;
    end
  end

  task automatic start_watch();
    rt_tripped = 0;
    rt_los = 0;
    rt_states = '0;
    rt_watch = 1;
    u_plant.reset_meters();
  endtask

  // describe a trip seen by the watch, with the first fault from GLB_STAT
  task automatic trip_note(output string note);
    glb_stat_t st;
    bus_stat(st);
    note = rt_tripped ? $sformatf("tripped %0.1f ms after the sag start, first fault %0d", (rt_trip_time -
                                  u_plant.sag_start) * 1.0e3, st.first_fault) : "no trip";
  endtask

  function automatic string states_seen(logic [3:0] seen);
    string list = "";
    for (int k = 0; k < 4; k++) begin
      if (seen[k]) list = list == "" ? sup_name(2'(k)) : {list, ",", sup_name(2'(k))};
    end
    return list == "" ? "-" : list;
  endfunction

  // Fourier meter over whole grid cycles, eight samples a tick, on the
  // angle of the grid source. seq_src holds V+, V-, I+ and I- in the source
  // frame (real and imaginary parts). The results are turned into the frame
  // of V+, the negative sequence by the opposite angle as in a DDSRF.
  real seq_src[8];
  real seq_v_angle;
  real vp_mag, vn_mag, ip_mag, in_mag, ip_d, ip_q, in_d, in_q, peak_phase;

  task automatic do_measure_sequences(int cycles);
    int samples;
    real va, vb, ia, ib, c, s, x, y, amp;
    samples = int'(real'(cycles) / (u_plant.grid_freq * real'(t_half / 8) * T_CLK_NS * 1.0e-9) + 0.5);
    seq_src = '{default: 0.0};
    for (int k = 0; k < samples; k++) begin
      wait_clocks(t_half / 8);
      va = (2.0 * u_plant.vc[0] - u_plant.vc[1] - u_plant.vc[2]) / 3.0 / V_BASE;
      vb = (u_plant.vc[1] - u_plant.vc[2]) / $sqrt(3.0) / V_BASE;
      ia = (2.0 * u_plant.i2[0] - u_plant.i2[1] - u_plant.i2[2]) / 3.0 / I_BASE;
      ib = (u_plant.i2[1] - u_plant.i2[2]) / $sqrt(3.0) / I_BASE;
      c = $cos(u_plant.theta);
      s = $sin(u_plant.theta);

      // turn by -theta for the positive and +theta for the negative sequence
      seq_src[0] += va * c + vb * s;
      seq_src[1] += vb * c - va * s;
      seq_src[2] += va * c - vb * s;
      seq_src[3] += vb * c + va * s;
      seq_src[4] += ia * c + ib * s;
      seq_src[5] += ib * c - ia * s;
      seq_src[6] += ia * c - ib * s;
      seq_src[7] += ib * c + ia * s;
    end
    foreach (seq_src[k]) seq_src[k] /= samples;

    // turn into the V+ frame
    seq_v_angle = $atan2(seq_src[1], seq_src[0]);
    c = $cos(seq_v_angle);
    s = $sin(seq_v_angle);
    ip_d = seq_src[4] * c + seq_src[5] * s;
    ip_q = seq_src[5] * c - seq_src[4] * s;
    in_d = seq_src[6] * c - seq_src[7] * s;
    in_q = seq_src[7] * c + seq_src[6] * s;
    vp_mag = $sqrt(seq_src[0] ** 2 + seq_src[1] ** 2);
    vn_mag = $sqrt(seq_src[2] ** 2 + seq_src[3] ** 2);
    ip_mag = $sqrt(seq_src[4] ** 2 + seq_src[5] ** 2);
    in_mag = $sqrt(seq_src[6] ** 2 + seq_src[7] ** 2);

    // Phase p carries the amplitude |I+ a^-p + conj(I- a^-p)|.
    peak_phase = 0.0;
    for (int p = 0; p < 3; p++) begin
      c = $cos(2.0 * PI * p / 3.0);
      s = $sin(2.0 * PI * p / 3.0);
      x = (seq_src[4] * c + seq_src[5] * s) + (seq_src[6] * c + seq_src[7] * s);
      y = (seq_src[5] * c - seq_src[4] * s) - (seq_src[7] * c - seq_src[6] * s);
      amp = $sqrt(x * x + y * y);
      if (amp > peak_phase) peak_phase = amp;
    end
  endtask

  function automatic void print_sequences(string label);
    $display("  %s: |V+| %f |V-| %f pu, I+ (%f, %f) I- (%f, %f) pu, peak phase %f pu", label, vp_mag,
             vn_mag, ip_d, ip_q, in_d, in_q, peak_phase);
  endfunction

  // Negative-sequence grid current of one tick in the V+ frame. The positive
  // sequence of the last full-cycle measurement is taken out sample by
  // sample, and the eight samples of the tick are averaged.
  real tick_in_d, tick_in_q;
  task automatic measure_negative_tick();
    real ia, ib, c, s, re, im, sum_re, sum_im;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int k = 0; k < 8; k++) begin
      wait_clocks(t_half / 8);
      ia = (2.0 * u_plant.i2[0] - u_plant.i2[1] - u_plant.i2[2]) / 3.0 / I_BASE;
      ib = (u_plant.i2[1] - u_plant.i2[2]) / $sqrt(3.0) / I_BASE;
      c = $cos(u_plant.theta);
      s = $sin(u_plant.theta);
      re = ia - (seq_src[4] * c - seq_src[5] * s);
      im = ib - (seq_src[4] * s + seq_src[5] * c);
      sum_re += re * c - im * s;
      sum_im += re * s + im * c;
    end
    sum_re /= 8.0;
    sum_im /= 8.0;
    c = $cos(seq_v_angle);
    s = $sin(seq_v_angle);
    tick_in_d = sum_re * c - sum_im * s;
    tick_in_q = sum_im * c + sum_re * s;
  endtask

  // Balanced-sag matrix. Every case of the run sags the source of one SCR to
  // one retained voltage for sag_ms, waits for the supervisor to return to
  // NORMAL, and appends one line to sag.txt. A case that misses is followed
  // by a new bring-up, so the next case starts clean. test.py judges the
  // lines, so that the table is printed whatever they hold.
  int sag_fd = 0;

  task automatic case_sag_matrix();
    real scr = 6.0;
    real sag_ms = 110.0;
    string list = "0.8,0.5,0.2";
    real levels[$];
    string item;
    int start, recovery_max;
    bit ride;
    void'($value$plusargs("scr=%f", scr));
    void'($value$plusargs("sag_ms=%f", sag_ms));
    void'($value$plusargs("retained=%s", list));

    // split the retained list
    start = 0;
    for (int k = 0; k <= list.len(); k++) begin
      if (k == list.len() || list[k] == ",") begin
        item = list.substr(start, k - 1);
        levels.push_back(item.atoreal());
        start = k + 1;
      end
    end

    recovery_max = ticks_of(RT_RECOVERY_MARGIN_S) + 4 * int'(OUTER_CFG_RESET[3][15:0]);
    max_cycles = cycle + 64'(levels.size() * (ticks_of(sag_ms * 1.0e-3) + recovery_max + 400)) * t_half;
    sag_fd = $fopen("sag.txt", "w");
    u_plant.scr = scr;
    $display("sag matrix at SCR %0.1f, retained %s pu, %0.0f ms each", scr, list, sag_ms);
    bring_up_outer();
    foreach (levels[i]) begin
      run_sag(scr, levels[i], sag_ms, recovery_max, ride);
      if (!ride && i + 1 < levels.size()) begin
        $display("  new bring-up after the miss");
        bring_up_outer();
      end
    end
    $fclose(sag_fd);
    if (error_count > 0) fail($sformatf("%0d checks of the bring-up failed", error_count));
  endtask

  task automatic run_sag(real scr, real level, real sag_ms, int recovery_max, output bit ride);
    int sag_ticks, n;
    bit required;
    string reason;
    real i_peak, vdc_min;
    glb_stat_t st;
    sag_ticks = ticks_of(sag_ms * 1.0e-3);
    required = scr >= 6.0 && level >= 0.5;
    $display("sag to %0.2f pu at SCR %0.1f for %0.0f ms (%0s)", level, scr, sag_ms,
             required ? "required" : "reported");
    start_watch();
    u_plant.start_sag('{level, level, level}, 0.0, sag_ms * 1.0e-3);

    // follow the sag
    for (int k = 0; u_plant.in_sag || k == 0; k++) begin
      wait_frames(1);
      if (k % 200 == 0 || k == sag_ticks - 1) begin
        measure_dq();
        $display("  sag tick %0d: %0s, |V+| %f pu, id %f iq %f pu, link %0.1f V", k,
                 sup_name(sup_state()), q_real(sync_exp.vp_mag), id_pcc, iq_pcc, link_v());
      end
    end

    // follow the recovery until NORMAL
    n = 0;
    while (n < recovery_max && !(sup_state() == SUP_NORMAL && n >= 40)) begin
      wait_frames(20);
      n += 20;
      if (n % 200 == 0) begin
        measure_dq();
        $display("  recovery tick %0d: %0s, id %f iq %f pu, link %0.1f V", n, sup_name(sup_state()),
                 id_pcc, iq_pcc, link_v());
      end
    end
    wait_frames(40);
    rt_watch = 0;
    bus_stat(st);

    // decide the ride-through
    reason = "";
    if (rt_tripped)
      reason = {reason, $sformatf(" tripped-at-%0.1fms-first-fault-%0d", (rt_trip_time - u_plant.sag_start) * 1.0e3,
                                  st.first_fault)};
    if (rt_los) reason = {reason, " loss-of-sync"};
    if (rt_states[SUP_TRIP]) reason = {reason, " supervisor-TRIP"};
    if (!rt_states[SUP_SAG]) reason = {reason, " SAG-never-entered"};
    if (sup_state() != SUP_NORMAL) reason = {reason, $sformatf(" ended-in-%0s", sup_name(sup_state()))};
    if (!st.run || !st.locked) reason = {reason, $sformatf(" run-%0b-locked-%0b", st.run, st.locked)};
    ride = reason == "";
    i_peak = u_plant.i2_peak / I_BASE;
    vdc_min = u_plant.vdc_min;
    $display("  SCR %0.1f, %0.2f pu: ride-through %0s, peak current %0.3f pu, link %0.1f to %0.1f V, states %0s%0s",
             scr, level, ride ? "yes" : "no", i_peak, vdc_min, u_plant.vdc_max, states_seen(rt_states),
             reason);
    $fdisplay(sag_fd, "SAG scr=%0.1f retained=%0.2f ride=%0s ipeak=%0.3f vdcmin=%0.1f states=%0s note=%0s",
              scr, level, ride ? "yes" : "no", i_peak, vdc_min, states_seen(rt_states),
              ride ? "-" : reason.substr(1, reason.len() - 1));
    $fflush(sag_fd);
    if (required && !ride) $display("  required case missed, test.py fails the test");
  endtask

  // The DC loop at the current limit. IMAX is lowered to 0.3 pu so the PV
  // source pushes the link up while the loop asks for more current than it
  // may have, then IMAX returns to 1.0 pu. A wound-up integrator would
  // hold the export high after the release and pull the link well below its
  // reference. The settling bound is six time constants of the 97 rad/s
  // crossover that the reset gains are tuned for.
  localparam int RELEASE_TICKS = 990;
  task automatic case_outer_windup();
    real v_release, v_min, v_peak;
    int settle_tick;
    u_plant.scr = 6.0;
    new_log();
    bring_up_outer();
    measure_sequences();
    print_sequences("before the limit");

    $display("IMAX lowered to 0.3 pu for %0d ticks", ticks);
    bus_write(outer_bank_addr(OUTER_K_IMAX), q_of(0.3));
    bus_commit();
    for (int k = 0; k < ticks; k += 100) begin
      wait_frames(100);
      measure_dq();
      $display("  tick %0d: link %0.1f V, id %f iq %f pu", k + 100, link_v(), id_pcc, iq_pcc);
    end
    measure_sequences();
    print_sequences("at the limit");
    if (peak_phase > 0.3 * (1.0 + IMAX_MARGIN))
      error($sformatf("peak phase current %f pu above IMAX 0.3 pu", peak_phase));
    v_release = link_v();
    if (v_release < VDC_REF_V + 0.02 * VDC_REF_V)
      error($sformatf("link only %0.1f V at the limit, the limit did not bind", v_release));

    $display("IMAX back to 1.0 pu");
    bus_write(outer_bank_addr(OUTER_K_IMAX), q_of(1.0));
    bus_commit();
    u_plant.reset_meters();
    settle_tick = -1;
    v_peak = 0.0;
    for (int k = 0; k < 1100; k++) begin
      wait_frames(1);
      if (settle_tick < 0 && abs_real(link_v() - VDC_REF_V) < 0.02 * VDC_REF_V) settle_tick = k;
      if (abs_real(link_v() - VDC_REF_V) >= 0.02 * VDC_REF_V) settle_tick = -1;
      if (k % 100 == 0) begin
        measure_dq();
        $display("  release tick %0d: link %0.1f V, id %f iq %f pu", k, link_v(), id_pcc, iq_pcc);
      end
    end
    v_min = u_plant.vdc_min;
    $display("  release from %0.1f V: lowest link %0.1f V (reference %0.1f V), within 2 %% from tick %0d",
             v_release, v_min, VDC_REF_V, settle_tick);
    if (v_min < VDC_REF_V * 0.98)
      error($sformatf("link fell to %0.1f V after the release, bound %0.1f V", v_min, VDC_REF_V * 0.98));
    if (settle_tick < 0 || settle_tick > RELEASE_TICKS)
      error($sformatf("link not within 2 %% of its reference from %0d ticks after the release on", RELEASE_TICKS));
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Unbalanced sag with a phase jump and a non-zero K_NEG. The limit must
  // keep |I+| + |I-|, and with it the peak phase current, within IMAX.
  task automatic case_nseq_limit();
    real k_neg = 2.5;
    string note;
    u_plant.scr = 6.0;
    outer_k_neg = gain_word(k_neg);
    new_log();
    bring_up_outer();
    measure_sequences();
    print_sequences("before the sag");

    $display("phase a to 0.1 pu with a 25 degree jump, K_NEG %0.2f", k_neg);
    start_watch();
    u_plant.start_sag('{0.1, 1.0, 1.0}, 25.0, 0.12);
    wait_frames(ticks_of(0.04));
    measure_sequences(2);
    print_sequences("in the sag");
    trip_note(note);
    $display("  |I+| %f + |I-| %f = %f pu, peak phase %f pu, instantaneous peak %f pu, %0s, %0s", ip_mag,
             in_mag, ip_mag + in_mag, peak_phase, u_plant.i2_peak / I_BASE, states_seen(rt_states), note);
    if (!rt_states[SUP_SAG]) error("supervisor never entered SAG");
    if (in_mag < 0.2) error($sformatf("negative-sequence current %f pu, K_NEG had no effect", in_mag));
    if (peak_phase > 1.0 + IMAX_MARGIN)
      error($sformatf("peak phase current %f pu above IMAX 1.0 pu", peak_phase));
    while (u_plant.in_sag) wait_frames(1);
    wait_frames(ticks_of(0.08));
    rt_watch = 0;
    trip_note(note);
    if (rt_tripped || rt_los) error($sformatf("%0s, loss of sync %0b", note, rt_los));
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Unbalanced sag with a phase jump and K_NEG 0. doc/cc.rst bounds |I-|
  // over the two cycles from 40 ms after the onset at 0.08 pu and over the
  // two cycles from 100 ms at 0.04 pu.
  task automatic case_nseq_zero();
    string note;
    u_plant.scr = 6.0;
    outer_k_neg = '0;
    new_log();
    bring_up_outer();
    measure_sequences();
    print_sequences("before the sag");

    $display("phases a to 0.3 and b to 0.7 pu with a 30 degree jump, K_NEG 0");
    start_watch();
    u_plant.start_sag('{0.3, 0.7, 1.0}, 30.0, 0.16);
    wait_frames(ticks_of(0.04));
    measure_sequences(2);
    print_sequences("40 ms into the sag");
    trip_note(note);
    $display("  instantaneous peak %f pu, %0s, %0s", u_plant.i2_peak / I_BASE, states_seen(rt_states), note);
    if (vn_mag < 0.1) error($sformatf("|V-| only %f pu, the sag is not unbalanced", vn_mag));
    if (in_mag > 0.08) error($sformatf("|I-| %f pu from 40 ms, bound 0.08 pu", in_mag));
    wait_frames(ticks_of(0.02));
    measure_sequences(2);
    print_sequences("100 ms into the sag");
    if (in_mag > 0.04) error($sformatf("|I-| %f pu from 100 ms, bound 0.04 pu", in_mag));
    while (u_plant.in_sag) wait_frames(1);
    wait_frames(ticks_of(0.08));
    rt_watch = 0;
    trip_note(note);
    if (rt_tripped || rt_los) error($sformatf("%0s, loss of sync %0b", note, rt_los));
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Overmodulation on a sagging link with the DC loop active. Q_REF of
  // -1.0 pu takes the whole of IMAX, so no active current is left, while a
  // load and a sagging PV source work to pull the link down. The halves
  // start apart.
  task automatic case_outer_overmod();
    string note;
    int sat_ticks, limit_ticks;
    real x_max, xd, xq, np_start, np_end, v_low;
    u_plant.scr = 6.0;
    new_log();
    bring_up_outer();
    u_plant.vp = 560.0;
    u_plant.vn = 480.0;
    u_plant.r_load = 10.0;
    np_start = u_plant.vp - u_plant.vn;
    $display("Q_REF -1.0 pu, 10 ohm load, PV open-circuit voltage from 1200 V to 1000 V");
    start_watch();
    bus_write(outer_bank_addr(OUTER_K_Q_REF), q_of(-1.0));
    bus_commit();
    x_max = 0.0;
    sat_ticks = 0;
    limit_ticks = 0;
    for (int k = 0; k < ticks; k++) begin
      u_plant.pv_voc = 1200.0 - 200.0 * k / ticks;
      wait_frames(1);
      do @(posedge clk); while (!u_dut.u_ctrl.o_cc_done);
      @(posedge clk);
      xd = abs_real(q_real(u_dut.u_ctrl.u_cc.u_eng.o_reg[CC_R_XD_P]));
      xq = abs_real(q_real(u_dut.u_ctrl.u_cc.u_eng.o_reg[CC_R_XQ_P]));
      if (xd > x_max) x_max = xd;
      if (xq > x_max) x_max = xq;
      if (u_dut.u_ctrl.o_cmp_sat != 0) sat_ticks++;
      if (u_dut.u_ctrl.o_mod_exp.limit_cur) limit_ticks++;
      if (k % 50 == 0)
        $display("  tick %0d: Vp %0.1f V, Vn %0.1f V, %0s, limit %b, integrators up to %f pu", k,
                 u_plant.vp, u_plant.vn, sup_name(sup_state()), u_dut.u_ctrl.o_mod_exp.limit_cur, x_max);
    end
    np_end = u_plant.vp - u_plant.vn;
    v_low = u_plant.vdc_min;
    $display("  limit in %0d of %0d ticks, compare saturation in %0d, integrators up to %f pu", limit_ticks,
             ticks, sat_ticks, x_max);
    $display("  lowest link %0.1f V, Vp - Vn %0.1f V to %0.1f V", v_low, np_start, np_end);
    if (limit_ticks == 0) error("the vector limit was never applied");
    if (sat_ticks != 0) error("compare saturation flag set");
    if (x_max > q_real(CC_BANK_RESET[CC_K_INT_MAX]) + 1.0e-6) error("integrator beyond int_max");
    if (abs_real(np_end) >= abs_real(np_start)) error("neutral-point difference did not fall");

    // give the link back to the DC loop
    $display("Q_REF 0, PV source restored");
    u_plant.pv_voc = 1200.0;
    bus_write(outer_bank_addr(OUTER_K_Q_REF), 32'h0);
    bus_commit();
    v_low = link_v();
    wait_frames(400);
    $display("  link %0.1f V to %0.1f V in 400 ticks", v_low, link_v());
    if (abs_real(link_v() - VDC_REF_V) > 0.01 * VDC_REF_V && abs_real(link_v() - VDC_REF_V) >
        abs_real(v_low - VDC_REF_V) - 10.0)
      error("the link did not move towards its reference");
    rt_watch = 0;
    trip_note(note);
    if (rt_tripped || rt_los) error($sformatf("%0s, loss of sync %0b", note, rt_los));
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Long precharge with the gates off under the outer loop, then a start.
  // The link sits 70 V above its reference the whole time, which would wind
  // up a DC-link integrator that is not held.
  // While the gates are off each positive-frame integrator of imb_cc holds
  // (1 - k_ff) times the v-dq that imb_sync exported in the same tick.
  localparam real PRESET_TOLERANCE = 2.0e-5;

  function automatic void check_preset(q_t xd, q_t xq);
    real keep, want_d, want_q;
    keep = 1.0 - real'(signed'(CC_BANK_RESET[CC_K_K_FF][17:0])) / 16384.0;
    want_d = keep * q_real(u_dut.u_ctrl.o_sync_exp.vp_d);
    want_q = keep * q_real(u_dut.u_ctrl.o_sync_exp.vp_q);
    if (abs_real(q_real(xd) - want_d) > PRESET_TOLERANCE || abs_real(q_real(xq) - want_q) > PRESET_TOLERANCE)
      error($sformatf("cc integrators %f %f pu with the gates off, preset gives %f %f pu", q_real(xd),
                      q_real(xq), want_d, want_q));
  endfunction

  task automatic case_precharge();
    int precharge_ticks = 1600;
    real error_pu, id_bound, keep;
    logic [31:0] kp_dc, ki_dc, data;
    q_t xd, xq;
    glb_stat_t st;
    host_ref_mode = 0;
    u_plant.dc_stiff = 0;
    u_plant.pv_isc = RT_PV_ISC;
    u_plant.vp = 300.0;
    u_plant.vn = 300.0;
    new_log();
    pulse_reset(20);
    bus_read(glb_addr(GLB_ID_WORD), data);
    if (data != GLB_ID_VALUE) fail($sformatf("ID %08x after the reset", data));
    wait_frames(1);
    u_plant.set_grid_angle(2.0 * PI * u_plant.grid_freq * (6.0 * frame_osr() + 16.0) * T_CLK_NS * 1.0e-9);
    configure_outer();
    bus_read(outer_bank_addr(OUTER_K_KP_DC), kp_dc);
    bus_read(outer_bank_addr(OUTER_K_KI_TS_DC), ki_dc);

    $display("precharge with the gates off for %0d ticks", precharge_ticks);
    for (int k = 0; k < precharge_ticks; k += 200) begin
      wait_frames(200);
      bus_stat(st);
      $display("  tick %0d: link %0.1f V, locked %0b, %0s", k + 200, link_v(), st.locked,
               sup_name(sup_state()));
      do @(posedge clk); while (!u_dut.u_ctrl.o_cc_done);
      @(posedge clk);
      xd = u_dut.u_ctrl.u_cc.u_eng.o_reg[CC_R_XD_P];
      xq = u_dut.u_ctrl.u_cc.u_eng.o_reg[CC_R_XQ_P];
      check_preset(xd, xq);
    end
    if (!st.locked) fail("no PLL lock during the precharge");

    // start and catch the first enabled tick
    error_pu = (link_v() - VDC_REF_V) / V_BASE;
    bus_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h4);
    glb_ctrl[0] = 1'b1;
    bus_write(glb_addr(GLB_CTRL_WORD), glb_ctrl);
    do @(posedge clk); while (!(frame_strobe && run));
    do @(posedge clk); while (!u_dut.u_ctrl.o_cc_done);
    @(posedge clk);
    xd = u_dut.u_ctrl.u_cc.u_eng.o_reg[CC_R_XD_P];
    xq = u_dut.u_ctrl.u_cc.u_eng.o_reg[CC_R_XQ_P];
    $display("  first enabled tick: cc integrators %f %f pu, link error %f pu", q_real(xd), q_real(xq),
             error_pu);
    keep = 1.0 - real'(signed'(CC_BANK_RESET[CC_K_K_FF][17:0])) / 16384.0;
    if (abs_real(q_real(xd) - keep * q_real(u_dut.u_ctrl.o_sync_exp.vp_d)) > 0.01 ||
        abs_real(q_real(xq) - keep * q_real(u_dut.u_ctrl.o_sync_exp.vp_q)) > 0.01)
      error("cc integrators not one step from their preset on the first enabled tick");

    // The first outer tick may add one integral step to the proportional part.
    do @(posedge clk); while (!u_dut.u_ctrl.o_outer_done);
    do @(posedge clk); while (!(u_dut.u_ctrl.o_outer_exp.ref_cur_valid && frame_strobe));
    id_bound = (q_real(kp_dc << 6) + q_real(ki_dc)) * abs_real(error_pu) * 1.1 + 0.02;
    $display("  first outer reference: id %f iq %f pu (bound %f pu)",
             q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref), q_real(u_dut.u_ctrl.o_outer_exp.iq_p_ref),
             id_bound);
    if (abs_real(q_real(u_dut.u_ctrl.o_outer_exp.id_p_ref)) > id_bound)
      error("DC-link reference beyond one step of the held integrator");

    // the start must not trip or overshoot
    start_watch();
    for (int k = 0; k < 40; k += 10) begin
      wait_frames(10);
      measure_dq();
      $display("  tick %0d after the start: id %f iq %f pu, link %0.1f V", k + 10, id_pcc, iq_pcc,
               link_v());
    end
    rt_watch = 0;
    if (rt_tripped) error("tripped after the start");
    if (u_plant.i2_peak / I_BASE > 1.2)
      error($sformatf("grid current peak %f pu after the start", u_plant.i2_peak / I_BASE));
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Supervisor TRIP by an envelope of 10 ms below 0.5 pu, then a clear
  // and a restart
  task automatic case_sup_trip();
    real v_start;
    longint event_at;
    glb_stat_t st;
    sup_state_e state;
    int n;
    u_plant.scr = 6.0;
    env_pu = 0.5;
    env_s = 0.01;
    new_log();
    bring_up_outer();

    $display("sag to 0.2 pu for 60 ms against 10 ms allowed below 0.5 pu");
    start_watch();
    u_plant.start_sag('{0.2, 0.2, 0.2}, 0.0, 0.06);
    sup_evt_clock = -1;
    n = 0;
    while (sup_evt_clock < 0) begin
      @(posedge clk);
      if (++n > ticks_of(0.05) * t_half) fail("no supervisor trip event within 50 ms");
    end
    event_at = sup_evt_clock;
    $display("  supervisor trip event %0.1f ms after the sag start", (u_plant.t - u_plant.sag_start) * 1.0e3);
    wait_clocks(16 + DT_MAX + 8);
    check_trip_bound(event_at, "supervisor trip");
    bus_stat(st);
    $display("  GLB_STAT %08x, first fault %0d, supervisor %0s", 32'(st), st.first_fault,
             sup_name(sup_state()));
    if (!st.tripped || st.run) error("stage not tripped");
    if (st.first_fault != FLT_SUPERVISOR)
      error($sformatf("first fault %0d, expected %0d", st.first_fault, FLT_SUPERVISOR));
    if (st.sup_state != 2'(SUP_TRIP)) error("GLB_STAT.SUP_STATE is not TRIP");

    // TRIP holds while the stage is tripped
    while (u_plant.in_sag) wait_frames(1);
    wait_frames(ticks_of(0.02));
    if (sup_state() != SUP_TRIP) error($sformatf("supervisor in %0s before the clear", sup_name(sup_state())));

    $display("clear and restart");
    rt_watch = 0;
    bus_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h4);
    wait_frames(8);
    bus_stat(st);
    if (st.tripped) error($sformatf("clear refused, GLB_STAT %08x", 32'(st)));
    if (sup_state() != SUP_NORMAL) error($sformatf("supervisor in %0s after the clear", sup_name(sup_state())));
    if (!st.run || st.gates_off) error($sformatf("gates not running after the clear (stat %08x)", 32'(st)));

    // The reset DC gains need about half a second to bring the link down
    // from the PV open-circuit voltage, so the link must only be on its way.
    start_watch();
    v_start = link_v();
    wait_frames(400);
    measure_dq();
    rt_watch = 0;
    $display("  restarted: id %f iq %f pu, link %0.1f V to %0.1f V in 400 ticks, states %0s", id_pcc, iq_pcc,
             v_start, link_v(), states_seen(rt_states));
    if (abs_real(link_v() - VDC_REF_V) > 0.01 * VDC_REF_V && abs_real(link_v() - VDC_REF_V) >
        abs_real(v_start - VDC_REF_V) - 10.0)
      error("the link did not move towards its reference after the restart");
    if (sup_state() != SUP_NORMAL) error($sformatf("supervisor in %0s after the restart", sup_name(sup_state())));
    if (rt_tripped) error("tripped again after the restart");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // set the negative-sequence references of the cc bank
  task automatic set_negative_ref(real id_ref, real iq_ref);
    if (host_ref_mode && !outer_mode_set) select_host_ref();
    bus_write(cc_addr(CC_K_ID_N_REF), q_of(id_ref));
    bus_write(cc_addr(CC_K_IQ_N_REF), q_of(iq_ref));
    bus_commit();
  endtask

  // Follow the negative-sequence grid current after a change of its
  // reference. doc/cc.rst bounds the error at 35 % of the step 25 ticks
  // after the change, taken here from the tick value, and at 25 % from 320
  // ticks on, taken as the mean over the grid cycle that starts there. The
  // tick value is only valid while the positive sequence holds still, so a
  // release from the limit, which moves both sequences, is judged by the
  // cycle mean alone.
  localparam int NSEQ_EARLY_TICKS = 25;
  localparam int NSEQ_LATE_TICKS = 320;

  task automatic do_follow_negative();
    real d_ref, q_ref, d_start, q_start, step_size, early, late;
    string label;
    d_ref = follow_ref[0];
    q_ref = follow_ref[1];
    d_start = follow_start[0];
    q_start = follow_start[1];
    label = follow_label;
    step_size = $sqrt((d_ref - d_start) ** 2 + (q_ref - q_start) ** 2);
    early = 0.0;
    for (int k = 0; k < NSEQ_LATE_TICKS; k++) begin
      measure_negative_tick();
      if (k == NSEQ_EARLY_TICKS - 1) early = $sqrt((tick_in_d - d_ref) ** 2 + (tick_in_q - q_ref) ** 2);
      if (k % 40 == 0)
        $display("  %s, tick %0d: I- (%f, %f) pu, limit %b", label, k, tick_in_d, tick_in_q,
                 u_dut.u_ctrl.o_mod_exp.limit_cur);
    end
    do_measure_sequences(1);
    late = $sqrt((in_d - d_ref) ** 2 + (in_q - q_ref) ** 2);
    $display("  %s: from (%f, %f) to (%f, %f) pu, error %0.1f %% after %0d ticks, %0.1f %% over the next cycle",
             label, d_start, q_start, d_ref, q_ref, 100.0 * early / step_size, NSEQ_EARLY_TICKS,
             100.0 * late / step_size);
    if (follow_early && early > 0.35 * step_size)
      error($sformatf("%s: error above 35 %% of the step after %0d ticks", label, NSEQ_EARLY_TICKS));
    if (late > 0.25 * step_size)
      error($sformatf("%s: error above 25 %% of the step over the cycle from tick %0d", label,
                      NSEQ_LATE_TICKS));
  endtask

  // Negative-sequence reference step on the host references at SCR 6
  task automatic case_nseq_step();
    real step_size = 0.2;
    max_cycles += 64'(3000) * t_half;
    u_plant.scr = 6.0;
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(1);
    settle_integrators();
    set_current_ref(0.3, 0.0);
    wait_frames(40);
    measure_sequences();
    print_sequences("before the step");
    if (in_mag > 0.03) error($sformatf("negative-sequence current %f pu at zero reference", in_mag));

    $display("iq- reference step to %0.2f pu", step_size);
    start_watch();
    set_negative_ref(0.0, step_size);
    follow_negative(0.0, step_size, in_d, in_q, "iq- step");
    measure_sequences();
    print_sequences("after the step");

    $display("id- reference step to -%0.2f pu", step_size);
    set_negative_ref(-step_size, 0.0);
    follow_negative(-step_size, 0.0, in_d, in_q, "id- step");
    rt_watch = 0;
    if (rt_tripped) error("tripped during the steps");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Negative-sequence windup at the vector limit of imb_mod. The positive
  // sequence at zero reference needs 1.00 pu of converter voltage and the
  // iq- reference of 0.5 pu takes another 0.15 pu at SCR 6, more than the
  // limit of 1.11 pu on a link of 2 x 540 V. The limit is released once by
  // raising the link to 2 x 600 V (1.23 pu), and once by a negative
  // reference below the current that the limit left, so the error has
  // reversed before the release. A reactive positive reference is left out,
  // because iq+ of -0.5 pu alone needs 1.15 pu, so neither release could
  // clear the limit.
  task automatic case_nseq_windup();
    real iq_n_ref = 0.5;
    real d_start, q_start;
    max_cycles += 64'(3000) * t_half;
    aw_check = 1;

    // The negative sequence builds up through the DDSRF filters, and the
    // current swings along the limit, so half the ticks at the limit show
    // that the hold reaches it.
    aw_hold_share = 0.5;
    follow_early = 0;
    u_plant.scr = 6.0;
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(1);
    settle_integrators();
    wait_frames(40);
    measure_sequences();
    print_sequences("before the hold");

    $display("link lowered to 2 x 540 V, iq- reference %0.2f pu held for %0d ticks", iq_n_ref, ticks);
    u_plant.vp_set = 540.0;
    u_plant.vn_set = 540.0;
    set_negative_ref(0.0, iq_n_ref);
    hold_at_limit("first hold");
    measure_sequences();
    print_sequences("at the limit");
    d_start = in_d;
    q_start = in_q;

    $display("release by raising the link to 2 x 600 V");
    u_plant.vp_set = 600.0;
    u_plant.vn_set = 600.0;
    follow_negative(0.0, iq_n_ref, d_start, q_start, "link raised");
    if (u_dut.u_ctrl.o_mod_exp.limit_cur) error("limit still applied after the link was raised");

    $display("link lowered to 2 x 540 V again");
    u_plant.vp_set = 540.0;
    u_plant.vn_set = 540.0;
    hold_at_limit("second hold");
    measure_sequences();
    print_sequences("at the limit");
    d_start = in_d;
    q_start = in_q;

    // a reference below the limited current reverses the error
    $display("iq- reference lowered to %0.2f pu, below the %f pu that the limit left", 0.4 * q_start,
             q_start);
    set_negative_ref(0.0, 0.4 * q_start);
    follow_negative(0.0, 0.4 * q_start, d_start, q_start, "error reversed");
    if (u_dut.u_ctrl.o_mod_exp.limit_cur) error("limit still applied after the reference fell");

    $display("anti-windup: %0d ticks checked, %0d under the limit, worst difference %0.2e pu", aw_ticks,
             aw_limited, aw_worst);
    if (aw_limited == 0) error("the limit never acted");
    if (aw_x_max > q_real(CC_BANK_RESET[CC_K_INT_MAX]) + 1.0e-6) error("integrator beyond int_max");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask
