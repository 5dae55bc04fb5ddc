// Measurement, PLL clamp, comparator and recorder-trigger cases

  // name the bank words of these cases
  localparam int unsigned MS_SYNC_OFS_VA = 0;
  localparam int unsigned MS_SYNC_GAIN_VA = 1;
  localparam int unsigned MS_SYNC_FREQ_LO = 8;
  localparam int unsigned MS_SYNC_FREQ_HI = 9;
  localparam int unsigned MS_SYNC_LOS_ERR = 15;
  localparam int unsigned MS_SYNC_V_MIN = 16;
  localparam int unsigned MS_SYNC_LOS_TICKS = 18;
  localparam int unsigned MS_PROT_HYST_WORD = 2;

  // name the imb_sync registers the cases read
  localparam int unsigned MS_R_PHASE_ERR = 31;
  localparam int unsigned MS_R_VP_MAG = 32;
  localparam int unsigned MS_R_OMEGA = 34;
  localparam int unsigned MS_R_PLL_INT = 35;

  // Sample the cc register file between the write of the last calibrated
  // current (step 33, visible from F+37) and the first reuse of r9 (step
  // 108, written in F+111).
  localparam int unsigned MS_CC_CAL_CLOCK = 60;

  // view the active sync bank by word, as the tick logger does
  logic [SYNC_BANK_WORDS-1:0][31:0] sync_bank_tap;
  assign sync_bank_tap = u_dut.u_ctrl.i_sync_coef;

  function automatic logic [11:0] sync_addr(int word);
    return SYNC_BANK_BASE + 12'(4 * word);
  endfunction

  // saturate to a two's-complement width
  function automatic longint sat_bits(longint value, int bits);
    longint hi = (longint'(1) <<< (bits - 1)) - 1;
    longint lo = -(longint'(1) <<< (bits - 1));
    return value > hi ? hi : (value < lo ? lo : value);
  endfunction

  // one engine product, rounded half up at its shift and saturated to the
  // accumulator
  function automatic longint eng_product(longint a, longint b, int shift);
    longint p = a * b;
    if (shift > 0) p = (p + (longint'(1) <<< (shift - 1))) >>> shift;
    return sat_bits(p, 36);
  endfunction

  function automatic longint coef18(logic [31:0] word);
    return longint'(signed'(word[17:0]));
  endfunction

  // Calibrate one raw word the way the schedules of imb_sync and imb_cc do:
  // normalise, subtract the offset in the same accumulation, then multiply
  // by the gain at shift 14.
  function automatic void calibrate(longint raw, norm_t norm, logic [31:0] ofs, logic [31:0] gain,
                                    output longint normalised, output longint less_offset,
                                    output longint value);
    longint acc;
    acc = eng_product(raw, longint'(norm.mant), int'(norm.shift));
    normalised = sat_bits(acc, 32);
    acc = sat_bits(acc + eng_product(longint'(signed'(ofs)), -65536, 16), 36);
    less_offset = sat_bits(acc, 32);
    value = sat_bits(eng_product(less_offset, coef18(gain), 14), 32);
  endfunction

  // Expected calibration of every frame, checked at the sync done, at the
  // cc done, in the cc register file after step 33 and in the observation
  // words of the next apex.
  bit cal_check = 0;
  int unsigned cal_ticks = 0;
  int unsigned cal_compares = 0;
  int unsigned cal_errors = 0;
  longint cal_norm[9];
  longint cal_less[9];
  longint cal_value[9];
  bit cal_ready = 0;
  bit cal_obs_due = 0;
  int cal_clock = -1;

  int unsigned cal_obs_less = 0;
  int unsigned cal_obs_norm = 0;
  int unsigned cal_prints = 10;

  function automatic void cal_compare(string what, int ch, longint got, longint want,
                                      longint less = 0, longint norm = 0);
    cal_compares++;
    if (got != want) begin
      cal_errors++;
      if (what == "observation word" && got == less) cal_obs_less++;
      if (what == "observation word" && got == norm) cal_obs_norm++;
      if (cal_prints > 0) begin
        cal_prints--;
        error($sformatf("tick %0d: %0s of channel %0d is %08x, calibration gives %08x (normalised %08x, less the offset %08x)",
                        u_dut.u_seq.o_tick, what, ch, 32'(got), 32'(want), 32'(norm), 32'(less)));
      end
    end
  endfunction

  // expected calibrated channels of every apex, for the recorder
  typedef struct {
    bit valid;
    longint value[9];
    longint norm[9];
  } cal_note_t;
  cal_note_t cal_apex[$];

  always @(posedge clk) begin
    cal_note_t note;
    if (u_dut.u_pwm.o_apex) begin
      note.valid = cal_check && cal_ready && cal_obs_due;
      note.value = cal_value;
      note.norm = cal_norm;
      cal_apex.push_back(note);
    end
  end

  always @(posedge clk) begin
    frame_t f;
    logic [31:0] ofs, gain;
    if (!rst_n) begin
      cal_ready = 0;
      cal_obs_due = 0;
      cal_clock = -1;
    end else if (cal_check) begin
      if (frame_strobe) begin
        f = u_dut.u_ctrl.i_frame;
        for (int ch = 0; ch < 9; ch++) begin
          if (ch < 3) begin
            ofs = sync_bank_tap[2*ch];
            gain = sync_bank_tap[2*ch+1];
          end else begin
            ofs = cc_bank_tap[2*(ch-3)];
            gain = cc_bank_tap[2*(ch-3)+1];
          end
          calibrate(longint'(f.raw[ch]), f.norm, ofs, gain, cal_norm[ch], cal_less[ch],
                    cal_value[ch]);
        end
        cal_ready = 1;
        cal_obs_due = 0;
        cal_clock = 0;
      end else if (cal_clock >= 0) begin
        cal_clock++;
      end

      // check the register files of this tick
      if (cal_ready && cal_clock == MS_CC_CAL_CLOCK) begin
        for (int ch = 3; ch < 9; ch++)
          cal_compare("cc register after step 33", ch,
                      longint'(signed'(u_dut.u_ctrl.u_cc.u_eng.o_reg[3+ch])), cal_value[ch]);
      end
      if (cal_ready && u_dut.u_ctrl.o_sync_done) begin
        for (int ch = 0; ch < 3; ch++) begin
          cal_compare("sync normalised", ch, longint'(signed'(u_dut.u_ctrl.u_sync.u_eng.o_reg[ch])),
                      cal_norm[ch]);
          cal_compare("sync less offset", ch,
                      longint'(signed'(u_dut.u_ctrl.u_sync.u_eng.o_reg[3+ch])), cal_less[ch]);
          cal_compare("sync calibrated", ch,
                      longint'(signed'(u_dut.u_ctrl.u_sync.u_eng.o_reg[6+ch])), cal_value[ch]);
        end
      end
      if (cal_ready && u_dut.u_ctrl.o_cc_done) begin
        for (int ch = 3; ch < 9; ch++)
          cal_compare("cc normalised", ch, longint'(signed'(u_dut.u_ctrl.u_cc.u_eng.o_reg[ch-3])),
                      cal_norm[ch]);
        cal_compare("cc calibrated at done", CH_IGC,
                    longint'(signed'(u_dut.u_ctrl.u_cc.u_eng.o_reg[8])), cal_value[CH_IGC]);
        cal_obs_due = 1;
      end

      // the apex that ends the tick shows the normalised channels
      if (cal_ready && cal_obs_due && u_dut.u_pwm.o_apex) begin
        for (int ch = 0; ch < 9; ch++)
          cal_compare("observation word", ch, longint'(signed'(u_dut.u_ctrl.o_obs[ch])),
                      cal_norm[ch], cal_less[ch], cal_norm[ch]);
        cal_obs_due = 0;
        cal_ticks++;
      end
    end
  end

  // Gains and offsets of the voltage and current channels, committed in
  // one bank write each, and the rounding of the calibration checked in
  // every tick at three OSRs.
  localparam real CAL_GAIN_V[3] = '{2.0 * 1.031, 2.0 * 0.962, 2.0 * 1.0007};
  localparam real CAL_OFS_V[3] = '{0.0031, -0.0047, 0.00002};
  localparam real CAL_GAIN_I[6] = '{3.0 * 0.955, 3.0 * 1.048, 3.0 * 1.0003, 3.0 * 1.021,
                                    3.0 * 0.979, 3.0 * 0.9992};
  localparam real CAL_OFS_I[6] = '{0.0052, -0.0038, 0.0001, -0.0061, 0.0029, -0.00003};

  localparam logic [31:0] CAL_REC_SELECT = 32'h0805_0300;
  localparam int CAL_REC_RECORDS = 16;

  task automatic case_meas_calib();
    int osr_list[3] = '{200, 32, 256};
    real want, got;
    int first;
    int rec_compared = 0;
    int rec_differ = 0;
    int rec_norm = 0;
    logic [31:0] lo, hi;
    logic [63:0] record;
    u_plant.dc_stiff = 1;
    cal_check = 1;
    new_log();
    bring_up(0);
    set_current_ref(0.4, -0.2);
    wait_frames(20);
    $display("  reset gains: %0d ticks, %0d values compared", cal_ticks, cal_compares);

    $display("gains and offsets of channels 0 to 8 committed");
    for (int i = 0; i < 3; i++) begin
      u_apb.write(sync_addr(MS_SYNC_OFS_VA + 2 * i), q_of(CAL_OFS_V[i]));
      u_apb.write(sync_addr(MS_SYNC_GAIN_VA + 2 * i), gain_word(CAL_GAIN_V[i]));
    end
    for (int i = 0; i < 6; i++) begin
      u_apb.write(cc_addr(2 * i), q_of(CAL_OFS_I[i]));
      u_apb.write(cc_addr(2 * i + 1), gain_word(CAL_GAIN_I[i]));
    end
    commit();
    cal_prints = 9;
    for (int i = 0; i < 3; i++)
      u_apb.read_expect(sync_addr(MS_SYNC_GAIN_VA + 2 * i) + 12'h400, gain_word(CAL_GAIN_V[i]));
    for (int i = 0; i < 6; i++) u_apb.read_expect(cc_addr(2 * i) + 12'h400, q_of(CAL_OFS_I[i]));
    wait_frames(40);

    // The calibrated phase a voltage must read the plant through the gain,
    // which shows that the gain, not only its rounding, is in use.
    wait_frames(1);
    do @(posedge clk); while (!u_dut.u_ctrl.o_sync_done);
    got = q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[6]);
    want = (q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[0]) - CAL_OFS_V[0]) * CAL_GAIN_V[0];
    $display("  va %f pu from the normalised value %f", got, q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[0]));
    if (abs_real(got - want) > 1.0e-4) fail($sformatf("va %f pu, gain and offset give %f pu", got, want));

    foreach (osr_list[i]) begin
      set_osr(osr_list[i]);
      wait_frames(30);
      $display("  OSR %0d: %0d ticks, %0d values compared, %0d differ", osr_list[i], cal_ticks,
               cal_compares, cal_errors);
    end
    set_osr(128);
    wait_frames(10);

    // record four calibrated channels and read them back
    $display("recorder slots of channels 0, 3, 5 and 8");
    apb_write(rec_addr(REC_SELECT_WORD), CAL_REC_SELECT);
    wait_mid_tick();
    first = apex_log.size();
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0001);
    while (apex_log.size() - first < CAL_REC_RECORDS + 1) wait_frames(1);
    wait_mid_tick();
    apb_write(rec_addr(REC_INDEX_WORD), 0);
    for (int k = 0; k < CAL_REC_RECORDS; k++) begin
      apb_read(rec_addr(REC_DATA_LO_WORD), lo);
      apb_read(rec_addr(REC_DATA_HI_WORD), hi);
      record = {hi, lo};
      if (!cal_apex[first+k].valid) begin
        error($sformatf("record %0d: no calibration expected at its apex", k));
        continue;
      end
      for (int slot = 0; slot < REC_SLOTS; slot++) begin
        int ch = int'(CAL_REC_SELECT[8*slot+:8]);
        logic [31:0] value = 32'(cal_apex[first+k].value[ch]);
        logic [31:0] norm = 32'(cal_apex[first+k].norm[ch]);
        rec_compared++;
        if (record[16*slot+:16] != norm[27:12]) begin
          rec_differ++;
          if (record[16*slot+:16] == value[27:12]) rec_norm++;
          if (rec_differ <= 4)
            error($sformatf("record %0d, channel %0d: %04x, calibrated %04x, normalised %04x", k, ch,
                            record[16*slot+:16], value[27:12], norm[27:12]));
        end
      end
    end
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0000);
    $display("  %0d slots read back, %0d differ from the normalised value, %0d of them equal the calibrated value",
             rec_compared, rec_differ, rec_norm);
    cal_errors += rec_differ;
    cal_check = 0;
    $display("calibration checked in %0d ticks, %0d values, %0d differ, %0d raw frames matched the reference sinc3",
             cal_ticks, cal_compares, cal_errors, frames_checked);
    if (cal_ticks < 100) fail($sformatf("only %0d ticks checked", cal_ticks));
    $display("  observation words equal to the normalised value %0d, to the normalised value less the offset %0d",
             cal_obs_norm, cal_obs_less);
    if (cal_errors > 0) fail($sformatf("%0d calibrated values differ", cal_errors));
  endtask

  // Spare channel in the recorder. Every modulator carries a signal, and
  // slot n of each record must hold bits 27:12 of the normalised word of
  // the channel that REC_SELECT names, formed from the reference sinc3 of
  // the tick and the default NORM (Fault recorder page, Records).
  localparam logic [31:0] SPARE_REC_SELECT = 32'h0B00_0A0B;
  localparam int SPARE_REC_RECORDS = 16;
  localparam real SPARE_AMPLITUDE = 0.6;
  localparam real SPARE_FREQ = 450.0;

  typedef struct {
    bit valid;
    longint raw[N_CH];
    longint norm[N_CH];
  } spare_note_t;
  spare_note_t spare_apex[$];
  bit spare_watch = 0;
  int unsigned spare_frames = 0;

  // note the expected words of every apex while the case runs
  always @(posedge clk) begin
    spare_note_t note;
    norm_t n;
    if (spare_watch && u_dut.u_pwm.o_apex) begin
      n = norm_t'(norm_word(128));
      note.valid = frames_checked == spare_frames + 1;
      for (int ch = 0; ch < N_CH; ch++) begin
        note.raw[ch] = ref_raw[ch];
        note.norm[ch] = sat_bits(eng_product(ref_raw[ch], longint'(n.mant), int'(n.shift)), 32);
      end
      spare_frames = frames_checked;
      spare_apex.push_back(note);
    end
  end

  task automatic case_meas_rec_spare();
    logic [31:0] lo, hi, want32;
    logic [63:0] record;
    logic [15:0] got, want;
    int first, ch;
    int compared = 0;
    int differ = 0;
    int zeros = 0;
    int spare_nonzero = 0;
    int slot_differ[REC_SLOTS] = '{0, 0, 0, 0};
    u_plant.dc_stiff = 1;

    // drive the spare modulator with a sinusoid
    $display("channel 11 at %0.2f of full scale, %0.0f Hz", SPARE_AMPLITUDE, SPARE_FREQ);
    fork
      forever begin
        u_plant.spare = SPARE_AMPLITUDE * $sin(2.0 * PI * SPARE_FREQ * u_plant.t);
        wait_clocks(64);
      end
    join_none
    bring_up(0);
    set_current_ref(0.4, -0.2);
    wait_frames(4);

    // record codes 11, 10, 0 and 11 from the next apex on
    $display("REC_SELECT %08x, REC_CTRL ARM", SPARE_REC_SELECT);
    spare_frames = frames_checked;
    spare_watch = 1;
    apb_write(rec_addr(REC_SELECT_WORD), SPARE_REC_SELECT);
    wait_mid_tick();
    first = spare_apex.size();
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0001);
    while (spare_apex.size() - first < SPARE_REC_RECORDS + 1) wait_frames(1);
    wait_mid_tick();

    // read the ring from the oldest record
    apb_write(rec_addr(REC_INDEX_WORD), 0);
    for (int k = 0; k < SPARE_REC_RECORDS; k++) begin
      apb_read(rec_addr(REC_DATA_LO_WORD), lo);
      apb_read(rec_addr(REC_DATA_HI_WORD), hi);
      record = {hi, lo};
      if (!spare_apex[first+k].valid) begin
        error($sformatf("record %0d: no single matched frame before its apex", k));
        continue;
      end
      for (int slot = 0; slot < REC_SLOTS; slot++) begin
        ch = int'(SPARE_REC_SELECT[8*slot+:8]);
        want32 = 32'(spare_apex[first+k].norm[ch]);
        want = want32[27:12];
        got = record[16*slot+:16];
        compared++;
        if (ch == CH_SPARE && want != '0) spare_nonzero++;
        if (got != want) begin
          differ++;
          slot_differ[slot]++;
          if (got == '0) zeros++;
          if (differ <= 6)
            error($sformatf("record %0d, slot %0d (channel %0d): %04x, expected %04x (raw %0d, normalised %0d)", k,
                            slot, ch, got, want, spare_apex[first+k].raw[ch], spare_apex[first+k].norm[ch]));
        end
      end
    end
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0000);
    spare_watch = 0;

    $display("  %0d slots of %0d records compared, %0d differ (%0d of them read 0000)", compared, SPARE_REC_RECORDS,
             differ, zeros);
    $display("  differences per slot: code 11 %0d, code 10 %0d, code 0 %0d, code 11 %0d", slot_differ[0],
             slot_differ[1], slot_differ[2], slot_differ[3]);
    if (spare_nonzero == 0) error("channel 11 normalised to 0000 in every record, so the slots check nothing");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Follow imb_sync at every done: omega, integrator, clamp flag and the
  // count of bad ticks that the loss-of-sync rule of the Grid
  // synchronisation page gives.
  int unsigned pll_bad = 0;
  int pll_los_predicted = -1;
  int pll_los_seen = -1;
  int pll_tick = 0;
  int pll_clamp_ticks = 0;
  int pll_clamp_first = -1;
  int pll_int_changes = 0;
  int pll_omega_errors = 0;
  logic [31:0] pll_int_held = '0;
  logic [31:0] pll_clamp_word = '0;
  bit pll_clamp_prev = 0;
  bit pll_los_prev = 0;
  bit pll_watch = 0;
  bit pll_check = 0;
  real pll_omega = 1.0;
  real pll_omega_min = 10.0;
  real pll_omega_max = -10.0;
  real pll_omega_sum = 0.0;
  int pll_omega_n = 0;
  bit pll_clamp_any = 0;
  bit pll_los_any = 0;

  always @(posedge clk) begin
    q_t e, m, los_err, v_min;
    logic [31:0] omega, integ;
    longint abs_e;
    bit clamp, bad;
    if (!rst_n) begin
      pll_bad = 0;
      pll_clamp_prev = 0;
      pll_los_prev = 0;
    end else if (u_dut.u_ctrl.o_sync_done) begin
      e = u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_PHASE_ERR];
      m = u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_VP_MAG];
      omega = u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_OMEGA];
      integ = u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_PLL_INT];
      clamp = u_dut.u_ctrl.u_sync.u_eng.o_flags[0];
      los_err = sync_bank_tap[MS_SYNC_LOS_ERR];
      v_min = sync_bank_tap[MS_SYNC_V_MIN];
      abs_e = longint'(signed'(e));
      if (abs_e < 0) abs_e = -abs_e;
      bad = abs_e > longint'(signed'(los_err)) || clamp || signed'(m) < signed'(v_min);
      pll_bad = bad ? (pll_bad < 65535 ? pll_bad + 1 : 65535) : 0;
      pll_tick++;
      pll_omega = q_real(omega);
      if (pll_watch) begin
        if (pll_omega < pll_omega_min) pll_omega_min = pll_omega;
        if (pll_omega > pll_omega_max) pll_omega_max = pll_omega;
        pll_omega_sum += pll_omega;
        pll_omega_n++;
        if (clamp) pll_clamp_any = 1;
        if (sync_flags.loss_of_sync) pll_los_any = 1;
      end

      // a clamped tick holds omega at its bound and the integrator still
      if (clamp && pll_check) begin
        pll_clamp_ticks++;
        if (!pll_clamp_prev) begin
          pll_clamp_first = pll_tick;
          pll_int_held = integ;
        end else if (integ != pll_int_held) begin
          pll_int_changes++;
          if (pll_int_changes <= 5)
            error($sformatf("clamped tick %0d: integrator %08x, held %08x before", pll_tick, integ,
                            pll_int_held));
          pll_int_held = integ;
        end
        if (omega != sync_bank_tap[MS_SYNC_FREQ_HI] &&
            omega != sync_bank_tap[MS_SYNC_FREQ_LO]) begin
          pll_omega_errors++;
          if (pll_omega_errors <= 5) error($sformatf("clamped tick %0d: omega %08x at neither bound", pll_tick, omega));
        end
        pll_clamp_word = omega;
      end
      pll_clamp_prev = clamp;

      // loss of sync rises in the tick whose bad count reaches los_ticks
      if (pll_los_predicted < 0 && bad && pll_bad >= sync_bank_tap[MS_SYNC_LOS_TICKS][15:0])
        pll_los_predicted = pll_tick;
      if (sync_flags.loss_of_sync && !pll_los_prev) pll_los_seen = pll_tick;
      pll_los_prev = sync_flags.loss_of_sync;
    end
  end

  task automatic pll_watch_start();
    pll_omega_min = 10.0;
    pll_omega_max = -10.0;
    pll_omega_sum = 0.0;
    pll_omega_n = 0;
    pll_clamp_any = 0;
    pll_los_any = 0;
    pll_watch = 1;
    pm_min = '{10.0, 10.0};
    pm_max = '{-10.0, -10.0};
  endtask

  // Step the grid frequency inside the clamp range. The Default tuning of
  // the Grid synchronisation page settles the loop to 1e-4 pu in about
  // 2,000 ticks, so the mean over whole grid cycles is judged from then on.
  localparam int PLL_SETTLE_TICKS = 2000;
  localparam real PLL_SETTLE_PU = 1.0e-4;

  task automatic pll_follow_step(real freq, string label);
    int cycle_ticks;
    real mean, want;
    glb_stat_t st;
    $display("grid frequency %0.2f Hz (%0s)", freq, label);
    do @(posedge clk); while (!u_dut.u_ctrl.o_sync_done);
    @(posedge clk);
    pll_model_load();
    pll_clamp_ticks = 0;
    u_plant.grid_freq = freq;
    pll_watch_start();
    for (int k = 0; k < PLL_SETTLE_TICKS; k += 200) begin
      wait_frames(200);
      $display("  tick %0d: omega %f pu, phase error %f turns, flags %4b", k + 200, pll_omega,
               q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_PHASE_ERR]), sync_flags);
    end
    cycle_ticks = int'(1.0 / (freq * real'(t_half) * T_CLK_NS * 1.0e-9) + 0.5);
    $display("  step response: omega %f to %f pu, real-number chain %f to %f pu, %0d ticks at the clamp",
             pll_omega_min, pll_omega_max, pm_min[0], pm_max[0], pll_clamp_ticks);
    pll_omega_sum = 0.0;
    pll_omega_n = 0;
    pll_clamp_any = 0;
    pll_los_any = 0;
    wait_frames(2 * cycle_ticks);
    mean = pll_omega_sum / pll_omega_n;
    want = freq / F_BASE;
    glb_read_stat(st);
    $display("  mean omega %f pu over two grid cycles from tick %0d, grid %f pu, difference %0.2e pu (bound %0.1e)",
             mean, PLL_SETTLE_TICKS, want, mean - want, PLL_SETTLE_PU);
    $display("  in those cycles: clamp flag %b, loss of sync %b, locked %b", pll_clamp_any, pll_los_any, st.locked);
    if (abs_real(mean - want) > PLL_SETTLE_PU)
      error($sformatf("%0s: mean omega %f pu, grid %f pu", label, mean, want));
    if (pll_clamp_any) error($sformatf("%0s: frequency clamp inside the clamp range", label));
    if (pll_los_any) error($sformatf("%0s: loss of sync inside the clamp range", label));
    if (!st.locked || !st.run) error($sformatf("%0s: GLB_STAT %08x, not locked and running", label, 32'(st)));
  endtask

  task automatic case_meas_pll_follow();
    pll_check = 1;
    u_plant.dc_stiff = 1;
    max_cycles += 64'(PLL_SETTLE_TICKS + 1000) * t_half;
    new_log();
    bring_up(1);
    set_current_ref(0.3, 0.0);
    wait_frames(200);
    pll_follow_step(53.5, "inside the upper half of the clamp range");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Step the grid beyond one bound of the clamp, check the clamp, the held
  // integrator and the loss-of-sync tick, let the stage trip on the loss
  // of sync, and bring the grid back to 50 Hz.
  //
  // The Grid synchronisation page gives no figure for the overshoot after
  // the clamp. Two real-number copies of its signal chain (DSOGI, sequence
  // separation, Park, PI with clamp and angle prediction) therefore run
  // beside the chip from its state before the step, fed with the source
  // voltage of the plant at each apex. One stops its integrator while
  // clamped, as the page specifies, and one keeps integrating up to the
  // limits. The return must stay closer to the first than to the second,
  // so the bound is the mean of their overshoots.
  real pm_x[2][4];
  real pm_u[2][2];
  real pm_integ[2];
  real pm_omega[2];
  real pm_theta[2];
  real pm_min[2];
  real pm_max[2];
  bit pm_run = 0;

  function automatic real sync_word(int word, int fraction);
    return real'(coef18(SYNC_BANK_RESET[word])) / (2.0 ** fraction);
  endfunction

  task automatic pll_model_load();
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 4; k++) pm_x[i][k] = q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[19+k]);
      pm_u[i][0] = q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[9]);
      pm_u[i][1] = q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[10]);
      pm_integ[i] = real'(signed'(u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_PLL_INT])) / 268435456.0;
      pm_omega[i] = q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_OMEGA]);
      pm_theta[i] = real'(signed'(u_dut.u_ctrl.u_sync.u_eng.o_reg[37])) / 268435456.0;
    end
    pm_run = 1;
  endtask

  function automatic void pll_model_step(int i, real alpha, real beta);
    real kp = sync_word(6, 14);
    real ki = sync_word(7, 22);
    real gain = sync_word(10, 14);
    real theta_step = sync_word(11, 25);
    real w = pm_omega[i] * sync_word(12, 22);
    real lo = q_real(SYNC_BANK_RESET[MS_SYNC_FREQ_LO]);
    real hi = q_real(SYNC_BANK_RESET[MS_SYNC_FREQ_HI]);
    real x1a, x1b, vpa, vpb, c, sn, vd, vq, e, omega;
    bit clamp;

    // DSOGI on the inputs of the previous tick
    x1a = pm_x[i][0] + w * (gain * (pm_u[i][0] - pm_x[i][0]) - pm_x[i][1] - w / 2.0 * pm_u[i][0]);
    pm_x[i][1] = pm_x[i][1] + w / 2.0 * (pm_x[i][0] + x1a);
    pm_x[i][0] = x1a;
    x1b = pm_x[i][2] + w * (gain * (pm_u[i][1] - pm_x[i][2]) - pm_x[i][3] - w / 2.0 * pm_u[i][1]);
    pm_x[i][3] = pm_x[i][3] + w / 2.0 * (pm_x[i][2] + x1b);
    pm_x[i][2] = x1b;
    pm_u[i][0] = alpha;
    pm_u[i][1] = beta;

    // positive sequence, Park and phase error
    vpa = (pm_x[i][0] - pm_x[i][3]) / 2.0;
    vpb = (pm_x[i][1] + pm_x[i][2]) / 2.0;
    c = $cos(2.0 * PI * pm_theta[i]);
    sn = $sin(2.0 * PI * pm_theta[i]);
    vd = vpa * c + vpb * sn;
    vq = vpb * c - vpa * sn;
    e = $sqrt(vd * vd + vq * vq) >= q_real(SYNC_BANK_RESET[MS_SYNC_V_MIN]) ? $atan2(vq, vd) / (2.0 * PI) : 0.0;

    // PI with the clamp, held or winding integrator, prediction
    omega = pm_integ[i] + (kp + ki) * e;
    clamp = omega > hi || omega < lo;
    pm_omega[i] = clip(omega, lo, hi);
    if (!clamp || i == 1) pm_integ[i] = clip(pm_integ[i] + ki * e, lo, hi);
    pm_theta[i] += pm_omega[i] * theta_step;
    if (pm_theta[i] >= 0.5) pm_theta[i] -= 1.0;
    if (pm_theta[i] < -0.5) pm_theta[i] += 1.0;
    if (pm_omega[i] < pm_min[i]) pm_min[i] = pm_omega[i];
    if (pm_omega[i] > pm_max[i]) pm_max[i] = pm_omega[i];
  endfunction

  // step both copies with the source voltage at the apex of each frame
  always @(posedge clk) begin
    real angle, v[3];
    if (pm_run && frame_strobe) begin
      angle = u_plant.theta - 2.0 * PI * u_plant.grid_freq * (6.0 * frame_osr() + 16.0) * T_CLK_NS * 1.0e-9;
      for (int p = 0; p < 3; p++) v[p] = u_plant.grid_pu * $cos(angle - 2.0 * PI * p / 3.0);
      for (int i = 0; i < 2; i++)
        pll_model_step(i, (2.0 * v[0] - v[1] - v[2]) / 3.0, (v[1] - v[2]) / $sqrt(3.0));
    end
  end

  localparam int PLL_RETURN_TICKS = 1600;
  localparam int PLL_HOLD_TICKS = 1000;
  localparam int PLL_HOLD_LOS_TICKS = 4000;


  // Step the grid beyond a clamp bound with the stage running. With
  // expect_los the bad ticks run up to los_ticks and the stage must trip
  // on the loss of sync. Otherwise los_ticks is above the hold, the grid
  // returns after hold_ticks of clamp and the return is judged. A return
  // after a trip is not judged, because the lightly damped filter of the
  // plant rings with every gate off and distorts the measured voltage.
  task automatic pll_clamp_episode(real freq, int los_ticks, int hold_ticks, bit expect_los, string label);
    logic [31:0] bound_word, data;
    int start_tick, clamp_tick, los_limit;
    real bound, overshoot, allowed, held, windup;
    bit high;
    glb_stat_t st;
    high = freq > F_BASE;
    bound_word = high ? SYNC_BANK_RESET[MS_SYNC_FREQ_HI] : SYNC_BANK_RESET[MS_SYNC_FREQ_LO];
    bound = q_real(bound_word);
    if (los_ticks != int'(sync_bank_tap[MS_SYNC_LOS_TICKS][15:0])) begin
      u_apb.write(sync_addr(MS_SYNC_LOS_TICKS), los_ticks);
      commit();
    end
    los_limit = los_ticks;
    check_running();
    status_clear_all();

    $display("grid frequency %0.2f Hz, beyond the %0s clamp bound of %f pu (%0s), los_ticks %0d", freq,
             high ? "upper" : "lower", bound, label, los_ticks);
    pll_clamp_first = -1;
    pll_los_predicted = -1;
    pll_los_seen = -1;
    pll_int_changes = 0;
    pll_omega_errors = 0;
    pll_clamp_ticks = 0;
    do @(posedge clk); while (!u_dut.u_ctrl.o_sync_done);
    @(posedge clk);
    pll_model_load();
    start_tick = pll_tick;
    u_plant.grid_freq = freq;

    // follow the clamp up to a few ticks before the loss of sync, or for the hold
    while (expect_los ? !(pll_clamp_ticks > 0 && pll_bad + 3 >= los_limit) : pll_clamp_ticks < hold_ticks) begin
      wait_frames(1);
      if ((pll_tick - start_tick) % 200 == 0)
        $display("  tick %0d: omega %f pu, integrator %f pu, phase error %f turns, bad ticks %0d, flags %4b",
                 pll_tick - start_tick, pll_omega,
                 real'(signed'(u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_PLL_INT])) / 268435456.0,
                 q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_PHASE_ERR]), pll_bad, sync_flags);
      if (pll_tick - start_tick > (expect_los ? los_limit : hold_ticks) + 600)
        fail($sformatf("%0s: the clamp did not last within %0d ticks", label, pll_tick - start_tick));
    end
    if (pll_los_seen >= 0) error($sformatf("%0s: loss of sync after %0d bad ticks, los_ticks %0d", label, pll_bad, los_limit));
    if (expect_los) expect_trip(FLT_LOS, $sformatf("%0s, loss of sync", label), -1, -1, FLT_NONE, -1, 0, "los");
    clamp_tick = pll_clamp_first;
    $display("  clamp from tick %0d, omega %08x (bound %08x), integrator held at %f pu in %0d clamped ticks",
             clamp_tick - start_tick, pll_clamp_word, bound_word, real'(signed'(pll_int_held)) / 268435456.0,
             pll_clamp_ticks);
    if (clamp_tick < 0) error($sformatf("%0s: the clamp never acted", label));
    if (pll_clamp_word != bound_word)
      error($sformatf("%0s: clamped omega %08x, bound %08x", label, pll_clamp_word, bound_word));
    if (pll_int_changes > 0) error($sformatf("%0s: integrator moved in %0d clamped ticks", label, pll_int_changes));
    if (pll_omega_errors > 0) error($sformatf("%0s: omega off the bound in %0d clamped ticks", label, pll_omega_errors));

    // loss of sync in the tick of the rule, and the trip it causes
    if (expect_los) begin
      $display("  loss of sync in tick %0d, the bad-tick rule gives tick %0d", pll_los_seen - start_tick,
               pll_los_predicted - start_tick);
      if (pll_los_seen < 0 || pll_los_seen != pll_los_predicted)
        error($sformatf("%0s: loss of sync in tick %0d, expected %0d", label, pll_los_seen - start_tick,
                        pll_los_predicted - start_tick));
      u_apb.read(glb_addr(GLB_STATUS_WORD), data);
      if (!data[9]) error($sformatf("%0s: GLB_STATUS.LOSS_OF_SYNC not set (%08x)", label, data));
      glb_read_stat(st);
      if (!st.tripped || st.run || st.first_fault != FLT_LOS)
        error($sformatf("%0s: GLB_STAT %08x after the loss of sync", label, 32'(st)));
      return;
    end

    // return the grid with the stage still running
    $display("grid back at 50 Hz");
    u_plant.grid_freq = F_BASE;
    $display("  real-number chain before the return: omega %f and %f pu, integrator %f and %f pu", pm_omega[0],
             pm_omega[1], pm_integ[0], pm_integ[1]);
    pll_watch_start();
    for (int k = 0; k < PLL_RETURN_TICKS; k += 200) begin
      wait_frames(200);
      $display("  tick %0d: omega %f pu, phase error %f turns, chain %f pu, flags %4b", k + 200, pll_omega,
               q_real(u_dut.u_ctrl.u_sync.u_eng.o_reg[MS_R_PHASE_ERR]), pm_omega[0], sync_flags);
    end
    overshoot = high ? 1.0 - pll_omega_min : pll_omega_max - 1.0;
    held = high ? 1.0 - pm_min[0] : pm_max[0] - 1.0;
    windup = high ? 1.0 - pm_min[1] : pm_max[1] - 1.0;
    allowed = (held + windup) / 2.0;
    $display("  overshoot beyond 1.0 pu after the return %f pu, real-number chain %f pu with the integrator held and %f pu winding, bound %f pu",
             overshoot, held, windup, allowed);
    if (overshoot > allowed)
      error($sformatf("%0s: overshoot %f pu after the return, bound %f pu", label, overshoot, allowed));
    if (pll_los_any) error($sformatf("%0s: loss of sync in the return, los_ticks %0d", label, los_limit));
    glb_read_stat(st);
    if (!st.locked || !st.run)
      error($sformatf("%0s: GLB_STAT %08x %0d ticks after the return, not locked and running", label, 32'(st),
                      PLL_RETURN_TICKS));
    if (los_ticks != int'(SYNC_BANK_RESET[MS_SYNC_LOS_TICKS])) begin
      u_apb.write(sync_addr(MS_SYNC_LOS_TICKS), SYNC_BANK_RESET[MS_SYNC_LOS_TICKS]);
      commit();
    end
  endtask

  task automatic status_clear_all();
    u_apb.write(glb_addr(GLB_STATUS_WORD), 32'hFFFF_FFFF);
  endtask

  task automatic case_meas_pll_clamp();
    pll_check = 1;
    u_plant.dc_stiff = 1;
    max_cycles += 64'(6000) * t_half;
    new_log();
    bring_up(1);
    set_current_ref(0.3, 0.0);
    wait_frames(200);
    pll_clamp_episode(57.5, PLL_HOLD_LOS_TICKS, PLL_HOLD_TICKS, 0, "upper bound and return");
    wait_frames(200);
    pll_clamp_episode(42.5, int'(SYNC_BANK_RESET[MS_SYNC_LOS_TICKS]), 0, 1, "lower bound, reset los_ticks");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Comparator model of the Protection page for the six current channels:
  // the state follows every sinc2 value with hysteresis and ignores values
  // inside the blanking time after an edge of the own phase. It is
  // compared with the comparator bits of PROT_CMP four clocks after each
  // value, and a value within two clocks of either end of a blanking time
  // takes the chip's state, because the clock in which a value arrives is
  // not pinned to the tap to the clock.
  bit oc_model = 0;
  logic oc_state[6];
  longint oc_edge[3];
  int oc_blank_now = 64;
  int oc_blank_len[3];
  int oc_hi = 32767;
  int oc_lo = -32768;
  int oc_hyst = 0;
  int oc_values = 0;
  int oc_blanked = 0;
  int oc_blanked_high = 0;
  int oc_unsure = 0;
  int oc_mismatch = 0;
  int oc_notes = 0;
  int oc_check_at[$];
  logic [N_GATE-1:0] oc_gate_r = '0;

  initial
    for (int p = 0; p < 3; p++) begin
      oc_edge[p] = -1_000_000;
      oc_blank_len[p] = 0;
    end

  always @(posedge clk) begin
    int v, ch, p, since;
    bit blank, unsure;
    if (!rst_n) begin
      for (int k = 0; k < 6; k++) oc_state[k] = 0;
    end else if (oc_model) begin
      // note the switching edges of each phase
      for (p = 0; p < 3; p++)
        if (gate[4*p+:4] != oc_gate_r[4*p+:4] && oc_blank_now > 0) begin
          oc_edge[p] = prot_clock;
          oc_blank_len[p] = oc_blank_now;
        end

      // follow every value of the current channels
      if (u_dut.u_prot.u_sinc2.o_valid) begin
        for (int k = 0; k < 4; k++) begin
          ch = (u_dut.u_prot.u_sinc2.o_group ? 7 : 3) + k;
          if (ch > 8) continue;
          p = (ch - 3) % 3;
          v = int'(signed'(u_dut.u_prot.u_sinc2.o_value[k]));
          since = int'(prot_clock - oc_edge[p]);
          blank = since < oc_blank_len[p];
          unsure = since <= 2 || abs_real(real'(since - oc_blank_len[p])) <= 2.0;
          oc_values++;
          if (blank) begin
            oc_blanked++;
            if (v > oc_hi || v < oc_lo) oc_blanked_high++;
          end else if (v > oc_hi || v < oc_lo) begin
            if (oc_state[ch-3] !== 1'b1 && oc_notes < 12) begin
              oc_notes++;
              $display("  channel %0d value %0d in clock %0d asserts, %0d clocks after an edge of phase %0d (blanking %0d)",
                       ch, v, prot_clock, since, p, oc_blank_len[p]);
            end
            oc_state[ch-3] = 1;
          end
          else if (v >= oc_lo + oc_hyst && v <= oc_hi - oc_hyst) oc_state[ch-3] = 0;
          if (unsure) oc_state[ch-3] = 1'bx;
        end
        oc_check_at.push_back(int'(prot_clock) + 4);
      end

      // Compare with the over-current source a few clocks later. The
      // source is the OR of the six comparators, so a channel whose value
      // met a blanking edge takes its state from the chip only where that
      // is unambiguous.
      if (oc_check_at.size() > 0 && int'(prot_clock) >= oc_check_at[0]) begin
        bit any_sure, any_unsure, chip;
        void'(oc_check_at.pop_front());
        chip = prot_stat.active[FLT_OC];
        any_sure = 0;
        any_unsure = 0;
        for (int k = 0; k < 6; k++) begin
          if (oc_state[k] === 1'bx) any_unsure = 1;
          else if (oc_state[k]) any_sure = 1;
        end
        if (any_unsure) begin
          oc_unsure++;
          for (int k = 0; k < 6; k++) if (oc_state[k] === 1'bx) oc_state[k] = chip && !any_sure;
        end else if (any_sure != chip) begin
          oc_mismatch++;
          if (oc_mismatch <= 5)
            error($sformatf("over-current source %b in clock %0d, the window rule gives %b (states %b%b%b%b%b%b)",
                            chip, prot_clock, any_sure, oc_state[5], oc_state[4], oc_state[3], oc_state[2],
                            oc_state[1], oc_state[0]));
          if (!chip) for (int k = 0; k < 6; k++) oc_state[k] = 0;
        end
      end
    end
    oc_gate_r = gate;
  end

  task automatic set_oc(int high, int low, int hyst, int blank);
    oc_hi = high;
    oc_lo = low;
    oc_hyst = hyst;
    set_oc_window(high, low);
    prot_write(MS_PROT_HYST_WORD, 32'(hyst));
    set_blank(blank, desat_blank);
    oc_blank_now = blank;
  endtask

  task automatic oc_band(int ch, real sign, string label);
    logic [31:0] data;
    $display("%0s, channel %0d", label, ch);
    wait_outer_high();
    u_plant.offset[ch] = sign * 0.70;
    expect_trip(FLT_OC, $sformatf("channel %0d at %0.2f of full scale", ch, sign * 0.70));
    check_capture(FLT_OC, ch <= CH_IGC + 1 ? 1 : 2, $sformatf("channel %0d", ch));

    // inside the band the comparator holds and the clear is refused
    for (int i = 0; i < 2; i++) begin
      real level = i == 0 ? 0.45 : 0.36;
      u_plant.offset[ch] = sign * level;
      wait_clocks(6 * 32 * CLK_PER_BIT);
      prot_read(PROT_CMP_WORD, data);
      $display("  %0.2f of full scale, inside the band: PROT_CMP %08x", sign * level, data);
      if (!data[ch-3]) error($sformatf("channel %0d released inside the band at %0.2f", ch, sign * level));
      prot_clear(0, $sformatf("channel %0d inside the band at %0.2f", ch, sign * level));
    end

    // below the band it releases and the clear is accepted
    u_plant.offset[ch] = sign * 0.15;
    wait_clocks(6 * 32 * CLK_PER_BIT);
    prot_read(PROT_CMP_WORD, data);
    $display("  %0.2f of full scale, beyond the band: PROT_CMP %08x", sign * 0.15, data);
    if (data[ch-3]) error($sformatf("channel %0d not released beyond the band", ch));
    clear_and_restart($sformatf("channel %0d released", ch));
    u_plant.offset[ch] = 0.0;
    wait_clocks(6 * 32 * CLK_PER_BIT);
  endtask

  // A pulse of the modulator input of phase a that starts 40 clocks after
  // an edge of that phase. Its values stay inside a blanking time of 1,023
  // clocks, which every later edge restarts.
  localparam int OC_PULSE_DELAY = 40;
  localparam int OC_PULSE_CLOCKS = 240;

  task automatic oc_pulse_after_edge(int ch, output longint at);
    int p = (ch - 3) % 3;
    logic [3:0] nibble;
    nibble = gate[4*p+:4];
    while (gate[4*p+:4] == nibble) @(posedge clk);
    wait_clocks(OC_PULSE_DELAY);
    #1;
    at = cycle;
    u_plant.offset[ch] = 0.75;
    wait_clocks(OC_PULSE_CLOCKS);
    #1;
    u_plant.offset[ch] = 0.0;
    wait_clocks(4 * 64 * CLK_PER_BIT);
  endtask

  task automatic case_meas_oc();
    int hi = filt_units(0.5);
    int hyst = filt_units(0.25);
    int blanked_before;
    longint at;
    logic [31:0] data;
    // +oc_zero_ref keeps the reference of the bring-up, zero
    if (!$test$plusargs("oc_zero_ref")) set_reference(0.3, 0.0);
    wait_frames(2);
    oc_model = 1;

    $display("window 0.5 of full scale, hysteresis 0.25");
    set_oc(hi, -hi, hyst, 64);
    oc_band(CH_IGA, 1.0, "high threshold");
    oc_band(CH_ICA + 1, -1.0, "low threshold");

    $display("crossing inside the blanking time after an edge of the same phase");
    set_oc(hi, -hi, hyst, 1023);
    expect_running("blanking");
    for (int i = 0; i < 4; i++) begin
      blanked_before = oc_blanked_high;
      oc_pulse_after_edge(CH_IGA, at);
      $display("  pulse %0d from clock %0d: %0d values beyond the window blanked", i, at,
               oc_blanked_high - blanked_before);
      if (oc_blanked_high == blanked_before) error("the pulse gave no value beyond the window");
      if (prot_stat.latched != 0) fail($sformatf("pulse %0d inside the blanking time tripped (latched %04x)", i, prot_stat.latched));
    end
    expect_running("after the blanked pulses");

    $display("the same crossing without blanking");
    set_oc(hi, -hi, hyst, 0);
    wait_clocks(2 * 1023);
    oc_pulse_after_edge(CH_IGA, at);
    if (!prot_stat.latched[FLT_OC]) fail("the pulse without blanking did not trip");
    expect_trip(FLT_OC, "pulse without blanking");
    prot_read(PROT_CMP_WORD, data);
    clear_and_restart("pulse without blanking");

    set_oc(32'sh7FFF, -32'sh8000, 0, 64);
    $display("comparator model: %0d values, %0d blanked (%0d beyond the window), %0d at a blanking edge taken from the chip, %0d differ",
             oc_values, oc_blanked, oc_blanked_high, oc_unsure, oc_mismatch);
    oc_model = 0;
    report_latency();
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Supervisor trigger of the recorder in a balanced sag. The ring is armed
  // 600 ticks before the sag, so it has wrapped, and keeps PRE records from
  // before the first record in which the supervisor has left NORMAL.
  localparam int REC_SUP_PRE = 200;
  localparam logic [31:0] REC_SUP_SELECT = 32'h1B0F_0C0D;
  int rec_tick_of_apex[$];
  int rec_last_f_tick = -1;
  longint rec_sup_trigger = -1;
  logic [1:0] rec_sup_state_r = 2'd0;

  always @(posedge clk) begin
    if (frame_strobe) rec_last_f_tick = int'(u_dut.u_seq.o_tick);
    if (u_dut.u_pwm.o_apex) rec_tick_of_apex.push_back(rec_last_f_tick);
    if (rec_sup_trigger < 0 && rec_sup_state_r == 2'd0 && u_dut.u_ctrl.o_outer_stat.state != 2'd0)
      rec_sup_trigger = prot_clock;
    rec_sup_state_r = u_dut.u_ctrl.o_outer_stat.state;
  end

  task automatic case_meas_rec_sup();
    rec_stat_t st;
    int first, trigger, oldest, fd, recovery_max, n;
    logic [31:0] status, lo, hi;
    logic [63:0] got, want;
    int mismatches = 0;
    bit ride;
    real level = 0.5;
    real sag_ms = 110.0;

    recovery_max = ticks_of(RT_RECOVERY_MARGIN_S) + 4 * int'(OUTER_CFG_RESET[3][15:0]);
    u_plant.scr = 6.0;
    new_log();
    bring_up_outer();

    $display("recorder armed with the supervisor trigger, PRE %0d", REC_SUP_PRE);
    apb_write(rec_addr(REC_SELECT_WORD), REC_SUP_SELECT);
    rec_select = REC_SUP_SELECT;
    apb_write(rec_addr(REC_PRE_WORD), REC_SUP_PRE);
    status_clear(evt_bit("rec_trigger") | evt_bit("rec_done"));
    wait_mid_tick();
    first = apex_log.size();
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0201);
    rec_status(st);
    if (st.state != REC_ARMED) fail($sformatf("REC_STATUS %08x after arming", 32'(st)));
    while (apex_log.size() - first < 600) wait_frames(1);
    rec_status(st);
    if (st.state != REC_ARMED || !st.wrapped) fail($sformatf("REC_STATUS %08x before the sag", 32'(st)));

    // the sag of the balanced-sag matrix at SCR 6
    rec_sup_trigger = -1;
    start_watch();
    u_plant.start_sag('{level, level, level}, 0.0, sag_ms * 1.0e-3);
    $display("balanced sag to %0.2f pu for %0.0f ms", level, sag_ms);
    while (rec_sup_trigger < 0) begin
      wait_frames(1);
      if (!u_plant.in_sag) fail("the supervisor never left NORMAL in the sag");
    end
    wait_frames(1);
    trigger = -1;
    foreach (apex_log[i]) if (trigger < 0 && apex_log[i].clock >= rec_sup_trigger) trigger = i;
    oldest = trigger - REC_SUP_PRE;
    $display("  supervisor %0s in clock %0d, %0.2f ms into the sag, trigger record at apex %0d",
             sup_name(sup_state()), rec_sup_trigger, (u_plant.t - u_plant.sag_start) * 1.0e3, trigger - first);
    rec_status(st);
    if (st.state != REC_TRIGGERED || st.trig_index != REC_IDX_W'(REC_SUP_PRE))
      error($sformatf("REC_STATUS %08x after the supervisor trigger, expected TRIGGERED, index %0d", 32'(st),
                      REC_SUP_PRE));
    apb_read(glb_addr(GLB_STATUS_WORD), status);
    if ((status & evt_bit("rec_trigger")) == 0) error("REC_TRIGGER not set");

    // the ring stops after the rest of the 512 records
    while (apex_log.size() < oldest + REC_DEPTH) wait_frames(1);
    wait_clocks(100);
    rec_status(st);
    if (st.state != REC_DONE) error($sformatf("REC_STATUS %08x after the ring filled", 32'(st)));
    apb_read(glb_addr(GLB_STATUS_WORD), status);
    if ((status & evt_bit("rec_done")) == 0) error("REC_DONE not set");
    wait_frames(3);

    // read the ring back and keep it for the tick-log check
    fd = $fopen("rec.txt", "w");
    $fdisplay(fd, "P %0d %08x %0d", REC_SUP_PRE, REC_SUP_SELECT, int'(st.trig_index));
    apb_write(rec_addr(REC_INDEX_WORD), 0);
    for (int k = 0; k < REC_DEPTH; k++) begin
      apb_read(rec_addr(REC_DATA_LO_WORD), lo);
      apb_read(rec_addr(REC_DATA_HI_WORD), hi);
      got = {hi, lo};
      for (int slot = 0; slot < REC_SLOTS; slot++)
        want[16*slot+:16] = rec_slot(apex_log[oldest+k], int'(REC_SUP_SELECT[8*slot+:8]));
      $fdisplay(fd, "D %0d %0d %016x", k, rec_tick_of_apex[oldest+k], got);
      if (got != want) begin
        mismatches++;
        if (mismatches <= 5)
          error($sformatf("record %0d (apex clock %0d) %016x, expected %016x", k, apex_log[oldest+k].clock, got,
                          want));
      end
    end
    $fclose(fd);
    $display("  ring read back: %0d of %0d records differ from the apex log", mismatches, REC_DEPTH);
    for (int k = REC_SUP_PRE - 2; k <= REC_SUP_PRE + 2; k++)
      $display("  record %0d (tick %0d): state %0s, |V+| %04x", k, rec_tick_of_apex[oldest+k],
               sup_name(apex_log[oldest+k].sup_state), apex_log[oldest+k].obs[13][27:12]);

    // follow the rest of the sag and the recovery as the matrix does
    while (u_plant.in_sag) wait_frames(1);
    n = 0;
    while (n < recovery_max && !(sup_state() == SUP_NORMAL && n >= 40)) begin
      wait_frames(20);
      n += 20;
    end
    wait_frames(40);
    rt_watch = 0;
    ride = !rt_tripped && !rt_los && sup_state() == SUP_NORMAL;
    $display("  sag over: states %0s, tripped %b, loss of sync %b, supervisor %0s", states_seen(rt_states),
             rt_tripped, rt_los, sup_name(sup_state()));
    if (!ride) error("the sag did not ride through");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Run each case in a process of its own, as the protection cases do.
  int meas_case_id = 0;

  initial
    forever begin
      while (meas_case_id == 0) @(handshake);
      case (meas_case_id)
        1: case_meas_calib();
        2: case_meas_pll_follow();
        3: case_meas_pll_clamp();
        4: case_meas_oc();
        5: case_meas_rec_sup();
        6: case_meas_rec_spare();
        default: fail($sformatf("unknown measurement case %0d", meas_case_id));
      endcase
      meas_case_id = 0;
      handshake++;
    end

  task automatic case_meas(string name);
    case (name)
      "meas_calib": meas_case_id = 1;
      "meas_pll_follow": meas_case_id = 2;
      "meas_pll_clamp": meas_case_id = 3;
      "meas_oc": begin
        u_plant.dc_stiff = 1;
        new_log();
        prot_bring_up();
        require_prot();
        meas_case_id = 4;
      end
      "meas_rec_sup": meas_case_id = 5;
      "meas_rec_spare": meas_case_id = 6;
      default: fail($sformatf("unknown case %s", name));
    endcase
    handshake++;
    while (meas_case_id != 0) @(handshake);
  endtask
