  // Gate stage features at the pins

  localparam logic [11:0] A_PWM_CFG0 = 12'h180;
  localparam logic [11:0] A_PWM_CFG1 = 12'h184;
  localparam logic [11:0] A_PWM_STAT0 = 12'h188;
  localparam logic [11:0] A_PWM_STAT1 = 12'h18C;
  localparam logic [11:0] A_SEQ_FLAGS = 12'h094;
  localparam int GATE_T_MIN = 512;

  // fields of PWM_CFG0 and PWM_CFG1
  function automatic int cfg_t_half(logic [31:0] cfg0);
    int t = int'(cfg0[14:0]);
    return t < GATE_T_MIN ? GATE_T_MIN : t;
  endfunction

  function automatic int cfg_dead_time(logic [31:0] cfg0);
    return cfg0[23:16] == 0 ? 1 : int'(cfg0[23:16]);
  endfunction

  function automatic int cfg_sync_limit(logic [31:0] cfg0);
    return int'(cfg0[31:24]);
  endfunction

  function automatic int cfg_min_pulse(logic [31:0] cfg1);
    return int'(cfg1[15:0]);
  endfunction

  function automatic bit cfg_follow(logic [31:0] cfg1);
    return cfg1[16];
  endfunction

  function automatic logic [31:0] make_cfg0(int t_half_value, int dead_time, int sync_limit);
    return {8'(sync_limit), 8'(dead_time), 1'b0, 15'(t_half_value)};
  endfunction

  function automatic logic [31:0] make_cfg1(int min_pulse, bit follow);
    return {15'h0, follow, 16'(min_pulse)};
  endfunction

  // PWM configuration as the unit sees it: a write is seen from the clock
  // after its access clock, which is the clock in which the host task returns
  typedef struct {
    longint from;
    logic [31:0] cfg0;
    logic [31:0] cfg1;
  } pwm_cfg_note_t;
  pwm_cfg_note_t pwm_cfg_notes[$];

  function automatic pwm_cfg_note_t pwm_cfg_at(longint clock);
    for (int i = pwm_cfg_notes.size() - 1; i >= 0; i--)
      if (pwm_cfg_notes[i].from <= clock) return pwm_cfg_notes[i];
    fail($sformatf("no PWM configuration known for clock %0d", clock));
  endfunction

  task automatic pwm_cfg_start();
    pwm_cfg_note_t note;
    u_apb.read(A_PWM_CFG0, note.cfg0);
    u_apb.read(A_PWM_CFG1, note.cfg1);
    note.from = 0;
    pwm_cfg_notes.delete();
    pwm_cfg_notes.push_back(note);
  endtask

  task automatic pwm_write(int word, logic [31:0] value);
    pwm_cfg_note_t note = pwm_cfg_notes[pwm_cfg_notes.size() - 1];
    u_apb.write(word == 0 ? A_PWM_CFG0 : A_PWM_CFG1, value);
    note.from = cycle;
    if (word == 0) note.cfg0 = value;
    else note.cfg1 = value;
    pwm_cfg_notes.push_back(note);
    if (pwm_cfg_notes.size() > 64) void'(pwm_cfg_notes.pop_front());
  endtask

  // start the next host call so that its setup clock is clock t
  task automatic gate_setup_at(longint t);
    @(negedge clk);
    if (cycle > t - 1) fail($sformatf("stimulus late: clock %0d, setup wanted in %0d", cycle, t));
    while (cycle < t - 1) @(negedge clk);
    @(posedge clk);
  endtask

  // Clock-by-clock reference of the gate stage

  typedef struct {
    longint apex;
    bit rising;
    int length;
    shadow_t set;
    int min_pulse;
    int dead_time;
    int mode[3];
  } gate_half_t;

  localparam int MODE_AS_IS = 0;
  localparam int MODE_ALL_O = 1;
  localparam int MODE_ALL_ACTIVE = 2;

  bit gate_watch = 0;
  bit gate_drive_mon = 0;
  bit gate_hold = 0;
  gate_half_t gate_halves[$];
  shadow_t gate_req_set = '0;
  shadow_t gate_loaded = '0;
  longint gate_load_clock = -1;
  int unsigned gate_loads = 0;
  longint gate_valley = -1;
  longint gate_fall[12];
  logic [11:0] gate_prev = '0;
  int gate_req_prev[3];
  int gate_dt_prev = 0;
  bit gate_prev_valid = 0;
  bit gate_req_valid = 0;
  int unsigned gate_mismatches = 0;
  longint gate_clocks_checked = 0;
  int unsigned gate_dropped_active = 0;
  int unsigned gate_dropped_o = 0;
  int unsigned gate_zero_parts = 0;
  int unsigned gate_direct = 0;
  int unsigned gate_halves_seen = 0;

  // Dead times seen at the pins since the last reset of the figures. The
  // slack is the low time of the complement less the dead time in force.
  int gate_slack_min = 1 << 30;
  int unsigned gate_dead_exact = 0;
  int gate_dt_lo = 1 << 30;
  int gate_dt_hi = 0;
  int unsigned gate_rises = 0;
  longint gate_first_rise_after = -1;
  longint gate_rise_mark = -1;
  int gate_rise_mark_phase = -1;
  int gate_rise_mark_low = 0;

  initial foreach (gate_fall[g]) gate_fall[g] = -1_000_000;

  function automatic void gate_figures_reset();
    gate_slack_min = 1 << 30;
    gate_dead_exact = 0;
    gate_dt_lo = 1 << 30;
    gate_dt_hi = 0;
    gate_rises = 0;
    gate_dropped_active = 0;
    gate_dropped_o = 0;
    gate_zero_parts = 0;
    gate_halves_seen = 0;
  endfunction

  // decide how a half will look, from the compare being copied
  function automatic gate_half_t gate_new_half(longint apex, bit rising, int length);
    gate_half_t h;
    pwm_cfg_note_t cfg = pwm_cfg_at(apex);
    h.apex = apex;
    h.rising = rising;
    h.length = length;
    h.set = gate_loaded;
    h.min_pulse = cfg_min_pulse(cfg.cfg1);
    h.dead_time = cfg_dead_time(cfg.cfg0);
    for (int p = 0; p < 3; p++) begin
      int cmp = int'(h.set.cmp[p]);
      int b = rising ? cmp : (cmp == 0 ? 0 : cmp - 1);
      int a = b < length ? b : length;
      int o = length - a;
      h.mode[p] = MODE_AS_IS;
      if (a > 0 && a < h.min_pulse) h.mode[p] = MODE_ALL_O;
      else if (o > 0 && o < h.min_pulse) h.mode[p] = MODE_ALL_ACTIVE;
    end
    return h;
  endfunction

  function automatic int gate_half_of(longint clock);
    for (int i = gate_halves.size() - 1; i >= 0; i--) if (gate_halves[i].apex <= clock) return i;
    return -1;
  endfunction

  // request of one phase for the carrier of a clock: 1 P, -1 N, 0 O
  function automatic int gate_request(int index, longint clock, int p);
    gate_half_t h = gate_halves[index];
    longint i = clock - h.apex;
    bit active;
    int cmp = int'(h.set.cmp[p]);
    if (h.mode[p] == MODE_ALL_O) active = 0;
    else if (h.mode[p] == MODE_ALL_ACTIVE) active = 1;
    else if (h.rising) active = i < cmp;
    else active = longint'(h.length) - i < cmp;
    if (!active) return 0;
    return h.set.upper[p] ? 1 : -1;
  endfunction

  // next state of a leg from the sequencer table of the PWM page
  function automatic logic [3:0] gate_leg_next(logic [3:0] s, int target, bit [3:0] settled);
    // settled[3] is S1, settled[0] is S4
    case (s)
      4'b1100: return target == 1 ? s : 4'b0100;
      4'b0011: return target == -1 ? s : 4'b0010;
      4'b0110: begin
        if (target == 1) return settled[0] ? 4'b0100 : s;
        if (target == -1) return settled[3] ? 4'b0010 : s;
        return s;
      end
      4'b0100: begin
        if (target == 1) return settled[1] ? 4'b1100 : s;
        return settled[3] ? 4'b0110 : s;
      end
      4'b0010: begin
        if (target == -1) return settled[2] ? 4'b0011 : s;
        return settled[0] ? 4'b0110 : s;
      end
      4'b0000: begin
        if (target == 1) return settled[0] ? 4'b0100 : s;
        if (target == -1) return settled[3] ? 4'b0010 : s;
        return {1'b0, settled[0], settled[3], 1'b0};
      end
      default: return s;
    endcase
  endfunction

  function automatic string gate_level_name(int level);
    return level > 0 ? "P" : (level < 0 ? "N" : "O");
  endfunction

  // judge one clock q of the pins
  function automatic void gate_judge(longint q);
    logic [11:0] now = gate;
    int index;
    int req[3];
    bit req_ok;
    int dt_now;

    // follow the valleys on o_sync and the peaks from the half period
    if (sync_out) begin
      if (gate_halves.size() > 0) begin
        gate_half_t last = gate_halves[gate_halves.size() - 1];
        if (last.rising || q != last.apex + last.length)
          error($sformatf("gate reference: o_sync in clock %0d, %0d clocks after the apex of clock %0d", q,
                          q - last.apex, last.apex));
      end
      gate_halves.push_back(gate_new_half(q, 1, pwm_t_half_at(q)));
      gate_valley = q;
      gate_halves_seen++;
    end else if (gate_halves.size() > 0) begin
      gate_half_t last = gate_halves[gate_halves.size() - 1];
      if (q == last.apex + last.length) begin
        if (!last.rising) error($sformatf("gate reference: no o_sync at the valley of clock %0d", q));
        gate_halves.push_back(gate_new_half(q, !last.rising, pwm_t_half_at(q)));
        gate_halves_seen++;
      end
    end
    if (gate_halves.size() > 6) void'(gate_halves.pop_front());
    if (sync_out || (gate_halves.size() > 0 && gate_halves[gate_halves.size() - 1].apex == q)) begin
      gate_half_t h = gate_halves[gate_halves.size() - 1];
      for (int p = 0; p < 3; p++) begin
        if (h.mode[p] == MODE_ALL_O) gate_dropped_active++;
        if (h.mode[p] == MODE_ALL_ACTIVE) gate_dropped_o++;
        if (h.set.cmp[p] == 0 || (!h.rising && h.set.cmp[p] == 1)) gate_zero_parts++;
      end
      if (gate_load_clock >= q - 3)
        error($sformatf("gate reference: shadow load in clock %0d too near the apex %0d", gate_load_clock, q));
    end

    // take the shadow load after the apex of this clock
    if (u_dut.u_ctrl.o_shadow_req) gate_req_set = u_dut.u_ctrl.o_shadow;
    if (u_dut.u_seq.o_shadow_wr) begin
      gate_loaded = gate_req_set;
      gate_load_clock = q;
      gate_loads++;
    end

    // request and dead time of this clock
    index = gate_half_of(q - 2);
    req_ok = index >= 0;
    if (req_ok) for (int p = 0; p < 3; p++) req[p] = gate_request(index, q - 2, p);
    index = gate_half_of(q - 1);
    dt_now = index >= 0 ? gate_halves[index].dead_time : 0;
    if (gate_prev_valid && gate_dt_prev > 0) begin
      if (gate_dt_prev < gate_dt_lo) gate_dt_lo = gate_dt_prev;
      if (gate_dt_prev > gate_dt_hi) gate_dt_hi = gate_dt_prev;
    end

    // predict this clock from the last one
    if (gate_prev_valid && gate_req_valid && gate_dt_prev > 0 && !gate_hold) begin
      gate_clocks_checked++;
      for (int p = 0; p < 3; p++) if (req_ok && req[p] * gate_req_prev[p] == -1) gate_direct++;
      for (int p = 0; p < 3; p++) begin
        bit [3:0] settled;
        logic [3:0] want;
        for (int k = 0; k < 4; k++) begin
          int g = 4 * p + 3 - k;
          settled[3-k] = !gate_prev[g] && (q - 1) - gate_fall[g] + 1 >= gate_dt_prev;
        end
        want = gate_leg_next(gate_prev[4*p+:4], gate_req_prev[p], settled);
        if (want != now[4*p+:4]) begin
          longint apex = gate_halves[gate_half_of(q - 1)].apex;
          gate_mismatches++;
          if (gate_mismatches <= 12)
            error($sformatf({"gate reference: clock %0d (apex + %0d), phase %0d from %4b towards %s ",
                             "with dead time %0d: expected %4b, pins %4b"}, q, q - apex, p, gate_prev[4*p+:4],
                            gate_level_name(gate_req_prev[p]), gate_dt_prev, want, now[4*p+:4]));
        end
      end
    end

    // measure the dead time of every rise
    for (int g = 0; g < 12; g++) begin
      int comp = (g / 4) * 4 + (g % 4 + 2) % 4;
      if (gate_prev_valid && now[g] && !gate_prev[g] && gate_dt_prev > 0) begin
        int low = int'(q - gate_fall[comp]);
        gate_rises++;
        if (low - gate_dt_prev < gate_slack_min) gate_slack_min = low - gate_dt_prev;
        if (low == gate_dt_prev) gate_dead_exact++;
        if (gate_rise_mark < 0 && gate_first_rise_after >= 0 && q >= gate_first_rise_after &&
            (g % 4 == 3 || g % 4 == 0)) begin
          gate_rise_mark = q;
          gate_rise_mark_phase = g / 4;
          gate_rise_mark_low = low;
        end
      end
      if (gate_prev_valid && !now[g] && gate_prev[g]) gate_fall[g] = q;
    end

    // Keep the monitor on the dead time and minimum pulse in force. It judges
    // the rise of clock q at the next edge, against the dead time of q - 1.
    index = gate_half_of(q - 2);
    if (gate_drive_mon && index >= 0) begin
      int smallest = gate_halves[index].min_pulse;
      u_mon.dead_time = gate_halves[index].dead_time;
      for (int i = 0; i <= index; i++)
        if (index - i <= 2 && gate_halves[i].min_pulse < smallest) smallest = gate_halves[i].min_pulse;
      u_mon.min_pulse = smallest;
    end

    gate_prev = now;
    gate_prev_valid = 1;
    gate_req_valid = req_ok;
    gate_req_prev = req;
    gate_dt_prev = dt_now;
  endfunction

  function automatic int pwm_t_half_at(longint apex);
    return cfg_t_half(pwm_cfg_at(apex - 2).cfg0);
  endfunction

  always @(negedge clk) if (gate_watch) gate_judge(cycle);

  // Dead time and minimum pulse cases

  // wait for an apex of the reference, and return its half
  task automatic gate_wait_half(output gate_half_t h);
    int seen = gate_halves_seen;
    do @(negedge clk); while (gate_halves_seen == seen);
    h = gate_halves[gate_halves.size() - 1];
  endtask

  task automatic gate_wait_halves(int n);
    gate_half_t h;
    repeat (n) gate_wait_half(h);
  endtask

  // wait until the next shadow load, which the coming apex copies
  task automatic gate_wait_load();
    int unsigned loads = gate_loads;
    do @(negedge clk); while (gate_loads == loads);
  endtask

  bit gate_quiet = 0;

  task automatic gate_report(string label, int dead_time);
    glb_stat_t st;
    string rises = gate_rises == 0 ? "no rises" :
        $sformatf("%0d rises, shortest dead time %0d (%0d rises at exactly %0d)", gate_rises,
                  dead_time + gate_slack_min, gate_dead_exact, dead_time);
    $display("  %s: half periods %0d, %s, %0d active parts and %0d O parts dropped, %0d of %0d clocks %s",
             label, gate_halves_seen, rises, gate_dropped_active, gate_dropped_o, gate_mismatches,
             gate_clocks_checked, "mismatched");
    if (gate_dt_lo != dead_time || gate_dt_hi != dead_time)
      error($sformatf("%s: dead time in force %0d to %0d, programmed %0d", label, gate_dt_lo, gate_dt_hi,
                      dead_time));
    if (gate_rises == 0 && !gate_quiet) error($sformatf("%s: no gate rose", label));
    else if (gate_rises > 0 && gate_slack_min != 0)
      error($sformatf("%s: shortest dead time at the pins %0d clocks, programmed %0d", label,
                      dead_time + gate_slack_min, dead_time));
    glb_read_stat(st);
    if (!st.run || st.gates_off || st.tripped)
      error($sformatf("%s: stage not running (GLB_STAT %08x, sequencer %0s)", label, 32'(st), seq_causes()));
  endtask

  // Write both words in one half, away from its apexes, so both are taken at
  // the next apex. T_HALF and the sync fields keep their values.
  task automatic gate_program(int dead_time, int min_pulse);
    pwm_cfg_note_t cfg = pwm_cfg_notes[pwm_cfg_notes.size() - 1];
    gate_setup_at(gate_valley + 2 * t_half + 1000);
    pwm_write(0, make_cfg0(int'(cfg.cfg0[14:0]), dead_time, cfg_sync_limit(cfg.cfg0)));
    pwm_write(1, make_cfg1(min_pulse, cfg_follow(cfg.cfg1)));
  endtask

  task automatic gate_segment(string label, int dead_time, int min_pulse, int halves);
    $display("dead time %0d, minimum pulse %0d", dead_time, min_pulse);
    gate_program(dead_time, min_pulse);
    gate_wait_halves(1);
    repeat (2) @(negedge clk);
    gate_figures_reset();
    gate_wait_halves(halves);
    gate_report(label, dead_time == 0 ? 1 : dead_time);
  endtask

  // Hit the boundaries of the minimum pulse in coming halves. The compare set
  // of the next apex is known from its shadow load, so the minimum can be
  // written against it: one clock below a part (kept), equal (kept) and one
  // above (dropped), and with off set a minimum of 0 (kept). Ticks whose
  // shortest part is longer than longest are passed over.
  task automatic gate_boundary(bit active_part, int halves, int longest, int ticks, bit off = 0);
    int kept = 0, dropped = 0, tried = 0;
    int offsets[3] = '{-1, 0, 1};
    for (int k = 0; k < ticks && tried < halves; k++) begin
      gate_half_t last;
      bit rising, kept_part;
      int best = -1, best_part = 0, min_pulse, length, cmp, b, a, part;
      gate_wait_load();
      last = gate_halves[gate_halves.size() - 1];
      rising = !last.rising;
      length = pwm_t_half_at(last.apex + last.length);
      for (int p = 0; p < 3; p++) begin
        cmp = int'(gate_loaded.cmp[p]);
        b = rising ? cmp : (cmp == 0 ? 0 : cmp - 1);
        a = b < length ? b : length;
        part = active_part ? a : length - a;
        // An O part is only tried where the active part stays above the minimum.
        if (!active_part && a <= part + 1) continue;
        if (part >= 3 && (best < 0 || part < best_part)) begin
          best = p;
          best_part = part;
        end
      end
      if (best < 0 || best_part > longest) continue;
      if (off && tried % 4 == 3) min_pulse = 0;
      else min_pulse = best_part + offsets[tried % (off ? 4 : 3)];
      begin
        pwm_cfg_note_t cfg = pwm_cfg_notes[pwm_cfg_notes.size() - 1];
        if (last.apex + last.length - cycle < 20)
          fail($sformatf("boundary: shadow load %0d clocks before the apex", last.apex + last.length - cycle));
        pwm_write(1, make_cfg1(min_pulse, cfg_follow(cfg.cfg1)));
      end
      gate_wait_halves(1);
      last = gate_halves[gate_halves.size() - 1];
      tried++;
      kept_part = last.mode[best] != (active_part ? MODE_ALL_O : MODE_ALL_ACTIVE);
      if (kept_part) kept++;
      else dropped++;
      $display("  %-7s half at clock %0d: phase %0d has %s part of %0d clocks, minimum %0d, %s",
               rising ? "rising" : "falling", last.apex, best, active_part ? "an active" : "an O", best_part,
               min_pulse, kept_part ? "kept" : "dropped");
      if (kept_part != (best_part >= min_pulse || min_pulse == 0))
        error("boundary: the half was set up for another minimum than the one written");
    end
    gate_wait_halves(2);
    $display("  %0d boundary halves, %0d kept and %0d dropped, %0d mismatches at the pins so far", tried, kept,
             dropped, gate_mismatches);
    if (tried < halves || kept == 0 || dropped == 0)
      error($sformatf("boundary of the %s part: %0d of %0d halves found", active_part ? "active" : "O", tried,
                      halves));
  endtask

  // wait for a falling half whose compare set leaves a phase active for
  // between lo and hi clocks before its valley, and return that valley
  task automatic gate_find_valley(int lo, int hi, output longint valley, output int phase);
    for (int k = 0; k < 600; k++) begin
      gate_half_t last;
      gate_wait_load();
      last = gate_halves[gate_halves.size() - 1];
      if (last.rising) begin
        for (int p = 0; p < 3; p++) begin
          int cmp = int'(gate_loaded.cmp[p]);
          if (cmp - 1 >= lo && cmp - 1 <= hi) begin
            valley = last.apex + last.length + pwm_t_half_at(last.apex + last.length);
            phase = p;
            return;
          end
        end
      end
    end
    fail($sformatf("no falling half with an active part of %0d to %0d clocks in 600 ticks", lo, hi));
  endtask

  // shortest active part of the coming half, of 3 clocks or more
  task automatic gate_shortest_part(output int phase, output int part, output longint apex);
    gate_half_t last = gate_halves[gate_halves.size() - 1];
    bit rising = !last.rising;
    int length;
    apex = last.apex + last.length;
    length = pwm_t_half_at(apex);
    phase = -1;
    for (int p = 0; p < 3; p++) begin
      int cmp = int'(gate_loaded.cmp[p]);
      int b = rising ? cmp : (cmp == 0 ? 0 : cmp - 1);
      int a = b < length ? b : length;
      if (a >= 3 && (phase < 0 || a < part)) begin
        phase = p;
        part = a;
      end
    end
    if (phase < 0) fail($sformatf("no active part of 3 clocks or more in the half of clock %0d", apex));
  endtask

  // The minimum is taken in the apex clock. A write in the clock before an
  // apex that drops a part must drop it at that apex, and a write in the
  // apex clock must leave that half alone.
  task automatic gate_min_moment();
    int phase, part;
    longint apex;
    gate_half_t h;
    $display("minimum pulse written in the clock before an apex and in an apex clock, dead time 37");
    gate_program(37, 0);
    gate_wait_halves(2);

    gate_wait_load();
    gate_shortest_part(phase, part, apex);
    gate_setup_at(apex - 2);
    pwm_write(1, make_cfg1(part + 1, 0));
    gate_wait_halves(1);
    h = gate_halves[gate_halves.size() - 1];
    $display("  minimum %0d written in the clock before the apex of clock %0d: phase %0d part of %0d clocks %s",
             part + 1, apex, phase, part, h.mode[phase] == MODE_ALL_O ? "dropped" : "kept");
    if (h.apex != apex || h.mode[phase] != MODE_ALL_O) error("minimum not taken at the apex after its write");

    gate_wait_load();
    gate_shortest_part(phase, part, apex);
    gate_setup_at(apex - 2);
    pwm_write(1, make_cfg1(0, 0));

    gate_wait_load();
    gate_shortest_part(phase, part, apex);
    gate_setup_at(apex - 1);
    pwm_write(1, make_cfg1(part + 1, 0));
    h = gate_halves[gate_halves.size() - 1];
    $display("  minimum %0d written in the apex clock %0d: phase %0d part of %0d clocks %s", part + 1, apex, phase,
             part, h.mode[phase] == MODE_ALL_O ? "dropped" : "kept");
    if (h.apex != apex || h.min_pulse != 0 || h.mode[phase] != MODE_AS_IS)
      error("minimum written in the apex clock was taken at that apex");
    gate_wait_halves(1);
    h = gate_halves[gate_halves.size() - 1];
    if (h.min_pulse != part + 1) error("minimum written in the apex clock was not taken at the next apex");
    gate_wait_halves(2);
    $display("  %0d mismatches at the pins so far", gate_mismatches);
  endtask

  // Turn the gates off and on with a programmed dead time. The clock in
  // which the gate enable reaches the unit is not given at the pins, so the
  // reference pauses and the monitor alone judges the turn-off and the start
  // from 0000.
  task automatic gate_enable_cycle(int dead_time);
    longint written, off_at = -1;
    $display("gates off and on with dead time %0d", dead_time);
    gate_program(dead_time, 240);
    gate_wait_halves(2);
    gate_hold = 1;
    set_gates(0);
    written = cycle - 1;
    for (int k = 0; k < 2 * t_half && off_at < 0; k++) begin
      @(negedge clk);
      if (gate == 0) off_at = cycle;
    end
    if (off_at < 0) error("gates not off within a tick of the gate enable write");
    gate_wait_halves(1);
    gate_figures_reset();
    set_gates(1);
    gate_wait_halves(2);
    gate_hold = 0;
    gate_wait_halves(2);
    $display("  every gate low %0d clocks after the write, restart with %0d rises, shortest dead time %0d",
             off_at - written, gate_rises, dead_time + gate_slack_min);
    if (gate_rises == 0 || gate_slack_min != 0)
      error($sformatf("restart with dead time %0d: %0d rises, slack %0d", dead_time, gate_rises, gate_slack_min));
    check_running();
  endtask

  // Change the dead time while running. The field is taken in every apex
  // clock and used from the next clock.
  task automatic gate_dead_change();
    longint valley, apex;
    int phase;
    gate_half_t h;

    $display("dead time 255 to 37, written in the clock before a valley");
    gate_program(255, 0);
    gate_wait_halves(2);
    gate_find_valley(60, 200, valley, phase);
    $display("  phase %0d turns active before the valley of clock %0d", phase, valley);
    gate_setup_at(valley - 2);
    gate_first_rise_after = valley + 1;
    gate_rise_mark = -1;
    pwm_write(0, make_cfg0(t_half, 37, cfg_sync_limit(pwm_cfg_notes[pwm_cfg_notes.size() - 1].cfg0)));
    gate_wait_halves(2);
    h = gate_halves[gate_halves.size() - 2];
    if (h.apex != valley || h.dead_time != 37)
      error($sformatf("dead time 37 not taken at the valley of clock %0d", valley));
    $display("  first outer rise after the valley in clock %0d (valley + %0d), phase %0d, complement low %0d clocks",
             gate_rise_mark, gate_rise_mark - valley, gate_rise_mark_phase, gate_rise_mark_low);
    if (gate_rise_mark != valley + 2)
      error($sformatf("outer gate of the waiting phase rose in clock %0d, expected valley + 2 = %0d", gate_rise_mark,
                      valley + 2));
    gate_first_rise_after = -1;
    gate_figures_reset();
    gate_wait_halves(4);
    gate_report("after the change to 37", 37);
    if (h.apex != valley) fail("lost the valley of the change");

    $display("dead time 37 to 255, written in the apex clock");
    gate_wait_halves(1);
    apex = gate_halves[gate_halves.size() - 1].apex + gate_halves[gate_halves.size() - 1].length;
    gate_setup_at(apex - 1);
    pwm_write(0, make_cfg0(t_half, 255, cfg_sync_limit(pwm_cfg_notes[pwm_cfg_notes.size() - 1].cfg0)));
    h = gate_halves[gate_halves.size() - 1];
    if (h.apex != apex || h.dead_time != 37)
      error($sformatf("apex of clock %0d, in which the write was made, took dead time %0d", h.apex, h.dead_time));
    gate_figures_reset();
    gate_wait_halves(1);
    gate_report("half after the write", 37);
    h = gate_halves[gate_halves.size() - 1];
    $display("  dead time 255 taken at the apex of clock %0d, %0d clocks after the write", h.apex, h.apex - apex);
    repeat (2) @(negedge clk);
    gate_figures_reset();
    gate_wait_halves(4);
    gate_report("after the change to 255", 255);

    $display("dead time 255 to 1, written inside a half");
    gate_program(1, 0);
    gate_wait_halves(1);
    repeat (2) @(negedge clk);
    gate_figures_reset();
    gate_wait_halves(4);
    gate_report("after the change to 1", 1);
  endtask

  task automatic case_gate_time();
    new_log();
    bring_up();
    pwm_cfg_start();
    gate_watch = 1;
    gate_drive_mon = 1;
    gate_wait_halves(3);
    gate_figures_reset();
    gate_wait_halves(2);
    gate_report("reset values", PWM_DEAD_TIME_RESET);

    gate_segment("dead time 1", 1, 0, 6);
    gate_segment("dead time 37", 37, 20, 6);
    gate_segment("dead time 255", 255, 1200, 6);
    gate_segment("dead time 37, large minimum", 37, 1200, 6);
    gate_segment("dead time field 0", 0, 0, 4);

    // A minimum above the half period drops every active part. The legs stay
    // in O for two halves, which the plant carries without a trip. A phase
    // without an active part would fall under the rule for the O part
    // instead, so the check of no rise needs every compare above 1.
    gate_quiet = 1;
    gate_segment("minimum above the half period", 37, 6000, 1);
    pwm_write(1, make_cfg1(0, 0));
    gate_quiet = 0;
    if (gate_zero_parts == 0 && gate_rises != 0)
      error($sformatf("%0d gate rises with a minimum above the half period", gate_rises));
    if (gate_zero_parts != 0) $display("  %0d phases without an active part, judged by the rule", gate_zero_parts);

    $display("boundary of the active part, dead time 37");
    gate_program(37, 0);
    gate_wait_halves(2);
    gate_boundary(1, 6, 1 << 16, 6);
    $display("boundary of short active parts, dead time 37");
    gate_boundary(1, 8, 400, 800, 1);
    $display("boundary of the O part, dead time 37");
    gate_boundary(0, 6, 1 << 16, 6);
    gate_min_moment();
    gate_program(37, 240);
    gate_wait_halves(2);

    gate_dead_change();
    gate_enable_cycle(255);
    gate_enable_cycle(1);

    check_running();
    if (seq_stat.overrun_count != 0 || seq_stat.watchdog)
      error($sformatf("sequencer: %0s", seq_causes()));
    $display("gate reference: %0d clocks judged, %0d mismatches, %0d requests straight from one level to the other, monitor edges %0d",
             gate_clocks_checked, gate_mismatches, gate_direct, u_mon.edges);
    if (error_count > 0) fail($sformatf("%0d errors", error_count));
  endtask

  // Carrier sync cases

  // Testbench master: i_sync is high for one clock at each master valley,
  // driven 1 ns after the edge that starts the clock, as o_sync of a master
  // stage would be.
  bit sync_drive = 0;
  longint sync_base = 0;
  longint sync_count = 0;
  int sync_offset = 0;
  int sync_jitter = 0;
  longint sync_next = -1;
  longint sync_master[$];

  function automatic void sync_plan_next();
    int jitter = sync_jitter > 0 ? int'($urandom_range(2 * sync_jitter)) - sync_jitter : 0;
    do begin
      sync_count++;
      sync_next = sync_base + sync_count * 2 * t_half + sync_offset + jitter;
    end while (sync_next <= cycle + 1);
  endfunction

  always @(posedge clk) begin
    #1;
    if (sync_drive && cycle == sync_next) begin
      sync_in = 1'b1;
      sync_master.push_back(cycle);
      if (sync_master.size() > 16) void'(sync_master.pop_front());
      sync_plan_next();
    end else if (sync_in) begin
      sync_in = 1'b0;
    end
  end

  task automatic sync_start(longint base, int offset);
    sync_base = base;
    sync_offset = offset;
    sync_count = -1;
    sync_next = -1;
    sync_plan_next();
    sync_drive = 1;
  endtask

  // Follower reference: the lag and the two corrections of every valley from
  // the PWM page, the expected apexes, and the apexes that the frame strobes
  // give (6R + 16 clocks after their apex).
  typedef struct {
    longint apex;
    int length;
  } sync_half_t;

  bit sync_watch = 0;
  longint sync_valley = -1;
  longint sync_expect_valley = -1;
  longint sync_apexes[$];
  sync_half_t sync_plan[$];
  bit sync_apex_matched = 0;
  bit sync_seen_expect = 0;
  longint sync_last_apex = -1;
  longint sync_last_frame = -1;
  longint sync_load_at = -1;
  int unsigned sync_loads = 0;
  int unsigned sync_valleys = 0;
  int unsigned sync_frames = 0;
  int unsigned sync_corrected = 0;
  int sync_largest = 0;
  int sync_last_lag = 0;
  bit sync_prev_out = 0;

  int sync_shift = 0;
  int sync_first = 0;
  bit sync_period_follow = 0;
  longint sync_peak = -1;

  function automatic void sync_note_correction(int value);
    int size = value < 0 ? -value : value;
    if (value != 0) sync_corrected++;
    if (size > sync_largest) sync_largest = size;
  endfunction

  function automatic int clamp_int(int value, int limit);
    return value > limit ? limit : (value < -limit ? -limit : value);
  endfunction

  function automatic void sync_judge(longint q);
    if (sync_out && sync_prev_out) error($sformatf("o_sync high for more than one clock at clock %0d", q));

    // predict the rising half at a valley, from the lag three clocks before
    if (sync_out && !sync_prev_out) begin
      pwm_cfg_note_t cfg = pwm_cfg_at(q - 2);
      int t = cfg_t_half(pwm_cfg_at(q - 3).cfg0);
      bit follow = cfg_follow(cfg.cfg1);
      longint master = -1;
      longint lag;
      if (sync_expect_valley >= 0 && q != sync_expect_valley)
        error($sformatf("o_sync in clock %0d, valley expected in clock %0d", q, sync_expect_valley));
      foreach (sync_master[i]) if (sync_master[i] <= q - 5) master = sync_master[i];
      lag = master < 0 ? 0 : q - master;
      sync_shift = 0;
      if (master >= 0 && lag < 3 * t) sync_shift = lag <= t ? -int'(lag) : 2 * t - int'(lag);
      sync_seen_expect = follow && master >= 0 && lag < 3 * t;
      sync_period_follow = follow;
      sync_first = follow ? clamp_int(sync_shift, cfg_sync_limit(cfg.cfg0)) : 0;
      sync_note_correction(sync_first);
      sync_last_lag = master < 0 ? 0 : (lag <= t ? int'(lag) : int'(lag) - 2 * t);
      sync_peak = q + cfg_t_half(cfg.cfg0) + sync_first;
      sync_apexes.push_back(q);
      sync_apexes.push_back(sync_peak);
      sync_plan.push_back('{q, int'(sync_peak - q)});
      sync_expect_valley = -1;
      sync_valley = q;
      sync_valleys++;
    end

    // The falling half takes the rest of the shift, limited by the sync
    // limit two clocks before the peak. The mode of the valley holds for the
    // whole period.
    if (q == sync_peak - 2) begin
      pwm_cfg_note_t cfg = pwm_cfg_at(q);
      int second = sync_period_follow ? clamp_int(sync_shift - sync_first, cfg_sync_limit(cfg.cfg0)) : 0;
      sync_note_correction(second);
      sync_expect_valley = sync_peak + cfg_t_half(cfg.cfg0) + second;
      sync_plan.push_back('{sync_peak, int'(sync_expect_valley - sync_peak)});
      if (sync_plan.size() > 8) void'(sync_plan.pop_front());
    end
    sync_prev_out = sync_out;

    // the apex of every frame, and one shadow load before each apex
    if (frame_strobe) begin
      longint apex = q - (6 * frame_osr() + 16);
      int t = cfg_t_half(pwm_cfg_at(apex - 2).cfg0);
      int limit = cfg_sync_limit(pwm_cfg_at(apex - 2).cfg0);
      if (sync_apexes.size() > 0 && (sync_apex_matched || apex >= sync_apexes[0])) begin
        if (apex != sync_apexes[0])
          error($sformatf("frame of clock %0d puts its apex in clock %0d, expected %0d", q, apex, sync_apexes[0]));
        void'(sync_apexes.pop_front());
        sync_apex_matched = 1;
        sync_frames++;
        if (sync_last_apex >= 0 && (apex - sync_last_apex > t + limit || apex - sync_last_apex < t - limit))
          error($sformatf("half period of %0d clocks before the apex of clock %0d, T_HALF %0d, limit %0d",
                          apex - sync_last_apex, apex, t, limit));
        if (sync_last_frame >= 0 && (sync_loads != 1 || sync_load_at >= apex))
          error($sformatf("%0d shadow loads between the frames of clocks %0d and %0d, last in clock %0d, apex %0d",
                          sync_loads, sync_last_frame, q, sync_load_at, apex));
        sync_last_apex = apex;
        sync_last_frame = q;
        sync_loads = 0;
      end
    end
    if (u_dut.u_seq.o_shadow_wr) begin
      sync_loads++;
      sync_load_at = q;
    end
  endfunction

  always @(negedge clk) if (sync_watch) sync_judge(cycle);

  task automatic sync_wait_valleys(int n);
    int unsigned target = sync_valleys + n;
    do @(negedge clk); while (sync_valleys < target);
  endtask

  // read the status words in the middle of a half and check them against
  // the reference
  task automatic sync_read_status(string label);
    logic [31:0] stat0, stat1;
    sync_half_t h;
    longint at;
    sync_wait_valleys(1);
    at = sync_valley + t_half / 2;
    gate_setup_at(at - 1);
    u_apb.read(A_PWM_STAT1, stat1);
    h = sync_plan[sync_plan.size() - 1];
    if (h.apex != sync_valley) fail($sformatf("%s: no prediction for the half of clock %0d", label, at));
    if (int'(stat1[31:16]) != h.length)
      error($sformatf("%s: PWM_STAT1.LENGTH %0d in clock %0d, expected %0d", label, stat1[31:16], at, h.length));
    u_apb.read(A_PWM_STAT0, stat0);
    if (stat0[22] != sync_seen_expect || !stat0[16])
      error($sformatf("%s: PWM_STAT0 %08x, expected SYNC_SEEN %0d in a rising half", label, stat0,
                      sync_seen_expect));
    if (sync_seen_expect)
      $display("  %s: LENGTH %0d, SYNC_SEEN %0d, follower valley %0d clocks after the master valley", label,
               stat1[31:16], stat0[22], sync_last_lag);
    else $display("  %s: LENGTH %0d, SYNC_SEEN %0d", label, stat1[31:16], stat0[22]);
  endtask

  // the last valley is the master valley of the same clock
  task automatic sync_expect_locked(string label);
    if (sync_master.size() == 0 || sync_master[sync_master.size() - 1] != sync_valley)
      error($sformatf("%s: valley in clock %0d, master valley in clock %0d", label, sync_valley,
                      sync_master.size() > 0 ? sync_master[sync_master.size() - 1] : -1));
    else $display("  %s: valley in the clock of the master valley", label);
  endtask

  task automatic sync_phase(string label, int offset, int jitter, int valleys);
    int unsigned corrected = sync_corrected;
    $display("master %s: offset %0d, jitter %0d clocks", label, offset, jitter);
    sync_offset = offset;
    sync_jitter = jitter;
    sync_wait_valleys(valleys);
    $display("  %0d valleys, %0d halves corrected, largest correction %0d clocks, %0d frames on their apex", valleys,
             sync_corrected - corrected, sync_largest, sync_frames);
  endtask

  task automatic sync_check_loop(string label);
    glb_stat_t st;
    logic [31:0] flags;
    glb_read_stat(st);
    u_apb.read(A_SEQ_FLAGS, flags);
    if (!st.run || st.gates_off || st.tripped || flags[15:0] != 0 || flags[17])
      error($sformatf("%s: GLB_STAT %08x, SEQ_FLAGS %08x", label, 32'(st), flags));
  endtask

  task automatic sync_restart(int ahead);
    $display("master restarts %0d clocks before a follower valley", ahead);
    sync_drive = 0;
    sync_wait_valleys(3);
    while (sync_expect_valley < 0) @(negedge clk);
    sync_start(sync_expect_valley - ahead, 0);
    sync_read_status($sformatf("first master valley %0d clocks ahead", ahead));
    if (sync_seen_expect != (ahead >= 5)) error("restart: the reference expects another outcome");
    sync_wait_valleys(4);
    sync_expect_locked($sformatf("restart %0d ahead", ahead));
  endtask

  // put the master valley a given number of clocks after the follower valley
  task automatic sync_away(int away, int direction);
    int base = sync_offset;
    int length;
    $display("master valley %0d clocks after the follower valley", away);
    sync_offset = base + away;
    sync_wait_valleys(2);
    sync_read_status($sformatf("%0d clocks after", away));
    length = sync_plan[sync_plan.size() - 1].length;
    if (direction * (length - t_half) != SYNC_LIMIT_TEST)
      error($sformatf("master %0d clocks after the follower valley: rising half of %0d clocks", away, length));
    sync_offset = base;
    sync_wait_valleys(6);
    sync_expect_locked($sformatf("back from %0d clocks after", away));
  endtask

  localparam int SYNC_LIMIT_TEST = 6;
  longint cycle_written;

  task automatic case_gate_sync();
    new_log();
    bring_up();
    pwm_cfg_start();
    sync_watch = 1;
    sync_wait_valleys(2);

    $display("follower mode, sync limit %0d", SYNC_LIMIT_TEST);
    gate_setup_at(sync_valley + 2 * t_half + 1000);
    pwm_write(0, make_cfg0(t_half, PWM_DEAD_TIME_RESET, SYNC_LIMIT_TEST));
    sync_start(sync_valley + 4 * t_half, 0);
    sync_wait_valleys(2);
    gate_setup_at(sync_valley + 1000);
    pwm_write(1, make_cfg1(PWM_MIN_PULSE_RESET, 1));
    sync_phase("on the nominal period", 0, 0, 4);
    sync_expect_locked("nominal");
    if (sync_corrected != 0) error("corrections with the master on the follower valleys");
    sync_read_status("nominal");

    sync_phase("late by 45", 45, 0, 4);
    sync_read_status("late by 45");
    sync_wait_valleys(4);
    sync_expect_locked("late by 45");
    sync_phase("early by 50", -50, 0, 6);
    sync_read_status("early by 50");
    sync_wait_valleys(6);
    sync_expect_locked("early by 50");
    sync_phase("with jitter", -50, 9, 10);
    sync_phase("half a period away", -50 + t_half / 2 + 123, 0, 4);
    sync_read_status("half a period away");
    sync_phase("back", -50, 0, 8);
    sync_expect_locked("back");

    $display("sync limit 0 turns the correction off");
    gate_setup_at(sync_valley + 2 * t_half + 1000);
    pwm_write(0, make_cfg0(t_half, PWM_DEAD_TIME_RESET, 0));
    sync_wait_valleys(1);
    begin
      int unsigned corrected = sync_corrected;
      sync_phase("37 clocks late", -50 + 37, 0, 4);
      sync_read_status("sync limit 0");
      if (sync_corrected != corrected) error("correction with a sync limit of 0");
    end
    gate_setup_at(sync_valley + 2 * t_half + 1000);
    pwm_write(0, make_cfg0(t_half, PWM_DEAD_TIME_RESET, SYNC_LIMIT_TEST));
    sync_wait_valleys(6);
    sync_expect_locked("sync limit restored");

    // A lag of exactly T_HALF counts as late and one clock more as early, so
    // the follower turns in opposite directions on either side.
    sync_away(t_half, -1);
    sync_away(t_half - 1, 1);
    sync_check_loop("follower");

    $display("master stops");
    sync_drive = 0;
    sync_wait_valleys(3);
    sync_read_status("no master");
    sync_check_loop("no master");

    // The lag is computed three clocks before a valley, and an edge of the
    // synchronized input in that clock counts, so a first master valley five
    // clocks before the follower valley is seen there and one four clocks
    // before is not.
    sync_restart(5);
    sync_restart(4);

    // Clear the follower mode in the rising half of a correction. The mode
    // of the valley holds for the whole period, so the falling half still
    // takes the rest of the correction.
    $display("master mode written in the middle of a correction");
    sync_start(sync_valley + 2 * t_half, 100);
    sync_wait_valleys(3);
    gate_setup_at(sync_valley + 2 * t_half + 1000);
    pwm_write(1, make_cfg1(PWM_MIN_PULSE_RESET, 0));
    cycle_written = cycle - 1;
    begin
      longint peak = sync_peak;
      int expected;
      while (sync_expect_valley < 0) @(negedge clk);
      expected = int'(sync_expect_valley - peak);
      sync_wait_valleys(1);
      $display("  mode written in clock %0d, peak in clock %0d: falling half %0d clocks, expected %0d", cycle_written,
               peak, sync_valley - peak, expected);
      sync_wait_valleys(2);
    end
    sync_drive = 0;

    $display("master mode with pulses on i_sync");
    sync_wait_valleys(1);
    begin
      int unsigned corrected = sync_corrected;
      sync_start(sync_valley + 2 * t_half, 313);
      sync_wait_valleys(5);
      if (sync_corrected != corrected) error("master mode corrected its carrier");
    end
    sync_read_status("master");
    sync_drive = 0;
    sync_check_loop("master");

    $display("carrier sync: %0d valleys, %0d halves corrected, largest correction %0d, %0d frames on their apex",
             sync_valleys, sync_corrected, sync_largest, sync_frames);
    if (sync_largest != SYNC_LIMIT_TEST) error($sformatf("largest correction %0d, limit %0d", sync_largest,
                                                         SYNC_LIMIT_TEST));
    if (error_count > 0) fail($sformatf("%0d errors", error_count));
  endtask
