// Protection, trip bus and recorder cases

  // name the protection and recorder words
  localparam int unsigned PROT_EN_WORD = 0;
  localparam int unsigned PROT_OC_WORD = 1;
  localparam int unsigned PROT_DC_WORD = 3;
  localparam int unsigned PROT_BLANK_WORD = 4;
  localparam int unsigned PROT_SETTLE_WORD = 6;
  localparam int unsigned PROT_FAULT_WORD = PROT_CFG_WORDS;
  localparam int unsigned PROT_LATCHED_WORD = PROT_CFG_WORDS + 1;
  localparam int unsigned PROT_ACTIVE_WORD = PROT_CFG_WORDS + 2;
  localparam int unsigned PROT_CMP_WORD = PROT_CFG_WORDS + 3;
  localparam int unsigned REC_SELECT_WORD = 1;
  localparam int unsigned REC_PRE_WORD = 2;

  // Filter units: modulator full scale reads 4,096.
  localparam real FILT_FS = 4096.0;
  localparam int unsigned TRIP_BOUND = 16;
  localparam int unsigned SETTLE_RESET = 64;
  localparam int unsigned RESET_HOLD = 65535;

  function automatic logic [11:0] prot_addr(int word);
    return PROT_BASE + 12'(4 * word);
  endfunction

  function automatic logic [11:0] rec_addr(int word);
    return REC_BASE + 12'(4 * word);
  endfunction

  function automatic logic [31:0] evt_bit(string name);
    evt_t e = '0;
    case (name)
      "sd_clk_missing": e.sd_clk_missing = 1'b1;
      "trip": e.trip = 1'b1;
      "fault": e.fault = 1'b1;
      "clear_refused": e.clear_refused = 1'b1;
      "rec_trigger": e.rec_trigger = 1'b1;
      "rec_done": e.rec_done = 1'b1;
      default: fail($sformatf("no status bit %s", name));
    endcase
    return 32'(e);
  endfunction

  // tap the protection unit
  prot_stat_t prot_stat;
  assign prot_stat = u_dut.u_prot.o_stat;

  // configuration that the predictions follow
  int desat_glitch = 8;
  int trip_glitch = 8;
  int desat_blank = 80;
  int settle_time = SETTLE_RESET;

  // Follow the sources, the pins and the clear clock by clock. Values
  // belong to clock prot_clock, numbered like mon_clock.
  longint prot_clock = 0;
  longint active_clock[N_FLT];
  longint latched_clock[N_FLT];
  longint clear_clock = -1;
  longint trip_fall_clock = -1;
  longint push_clock = -1;
  longint capture_gap[N_FLT];
  longint turn_on_clock[2*N_PH];
  longint desat_predict[2*N_PH];
  longint trip_predict = -1;
  longint evt_clock[string];
  int desat_run[2*N_PH];
  bit desat_idle = 0;
  int trip_run = 0;
  logic [N_FLT-1:0] active_r = '0;
  logic [N_FLT-1:0] latched_r = '0;
  logic [2*N_PH-1:0] desat_pin[2];
  logic [1:0] trip_pin = 2'b11;
  logic [N_GATE-1:0] prot_gate_r = '0;
  logic trip_out_r = 1'b0;
  logic missing_r = 1'b0;
  logic los_r = 1'b0;
  logic [N_CH-1:0] stuck_r = '0;
  logic [N_CH-1:0] sat_r = '0;

  initial begin
    for (int k = 0; k < N_FLT; k++) begin
      active_clock[k] = -1;
      latched_clock[k] = -1;
    end
    for (int k = 0; k < 2 * N_PH; k++) begin
      turn_on_clock[k] = -1_000_000;
      desat_predict[k] = -1;
      desat_run[k] = 0;
    end
    desat_pin[0] = '0;
    desat_pin[1] = '0;
  end

  // map desat input k to the gate bits of its switch pair
  function automatic logic [N_GATE-1:0] pair_mask(int k);
    int p = k / 2;
    return k % 2 == 0 ? N_GATE'(4'b1100) << (4 * p) : N_GATE'(4'b0011) << (4 * p);
  endfunction

  always @(posedge clk) begin
    logic desat_s, trip_s, ignored;
    logic [N_GATE-1:0] rising;

    // record the first clock of every source activity
    for (int k = 1; k < N_FLT; k++) begin
      if (prot_stat.active[k] && !active_r[k]) begin
        active_clock[k] = prot_clock;
        capture_gap[k] = prot_clock - push_clock;
      end
      if (prot_stat.latched[k] && !latched_r[k]) latched_clock[k] = prot_clock;
    end
    active_r = {prot_stat.active, 1'b0};
    latched_r = {prot_stat.latched, 1'b0};
    if (u_dut.u_prot.i_clear) clear_clock = prot_clock;
    if (!trip && trip_out_r) trip_fall_clock = prot_clock;
    trip_out_r = trip;
    if (u_dut.u_prot.i_bit_push) push_clock = prot_clock;

    // record the unit events that feed the protection
    if (u_dut.u_seq.o_overrun_evt) evt_clock["overrun"] = prot_clock;
    if (u_dut.u_seq.o_watchdog_evt) evt_clock["watchdog"] = prot_clock;
    if (u_dut.u_sdm.o_clk_missing && !missing_r) evt_clock["sd_clk"] = prot_clock;
    if ((u_dut.u_sdm.o_stuck & ~stuck_r) != 0) evt_clock["stuck"] = prot_clock;
    if ((u_dut.u_sdm.o_sat & ~sat_r) != 0) evt_clock["sat"] = prot_clock;
    if (sync_flags.loss_of_sync && !los_r) evt_clock["los"] = prot_clock;
    missing_r = u_dut.u_sdm.o_clk_missing;
    stuck_r = u_dut.u_sdm.o_stuck;
    sat_r = u_dut.u_sdm.o_sat;
    los_r = sync_flags.loss_of_sync;

    // Predict the desat sources from the pins: two synchronizer clocks,
    // the blanking after a turn-on of the pair and the deglitch count.
    // Skip the pairs while no pin is high, no count is running and no gate
    // rises, because the loop would then only clear the counts again.
    rising = gate & ~prot_gate_r;
    if (rising != '0 || desat_pin[1] != '0 || !desat_idle || desat_glitch == -1) begin
      for (int k = 0; k < 2 * N_PH; k++) begin
        if ((rising & pair_mask(k)) != 0) turn_on_clock[k] = prot_clock;
        desat_s = desat_pin[1][k];
        ignored = desat_blank > 0 && prot_clock - turn_on_clock[k] < desat_blank;
        desat_run[k] = desat_s && !ignored ? desat_run[k] + 1 : 0;
        if (desat_run[k] == desat_glitch + 1) desat_predict[k] = prot_clock;
      end
      desat_idle = desat_pin[1] == '0;
    end
    trip_s = trip_pin[1];
    trip_run = !trip_s ? trip_run + 1 : 0;
    if (trip_run == trip_glitch + 1) trip_predict = prot_clock;
    desat_pin[1] = desat_pin[0];
    desat_pin[0] = desat;
    trip_pin = {trip_pin[0], trip_bus_n};
    prot_gate_r = gate;
    prot_clock <= prot_clock + 1;
  end

  // worst trip latency of each source
  int src_trips[N_FLT];
  int src_outer[N_FLT];
  int src_all[N_FLT];
  int src_pin[N_FLT];
  int src_skipped[N_FLT];

  initial begin
    for (int k = 0; k < N_FLT; k++) begin
      src_trips[k] = 0;
      src_outer[k] = -1;
      src_all[k] = -1;
      src_pin[k] = -1;
      src_skipped[k] = 0;
    end
  end

  // Every host access of these cases goes through one call of the APB
  // host, because the simulator expands a task body at each call.
  bit host_req = 0;
  bit host_write = 0;
  logic [11:0] host_addr = '0;
  logic [31:0] host_wdata = '0;
  logic [31:0] host_rdata;
  logic host_err;
  bit host_check = 1;
  bit host_expect_err = 0;

  initial
    forever begin
      while (!host_req) @(handshake);
      u_apb.transfer(host_write, host_addr, host_wdata, 4'hf, host_rdata, host_err);
      if (host_check && host_err !== host_expect_err)
        fail($sformatf("APB %s 0x%03x: PSLVERR %b, expected %b", host_write ? "write" : "read",
                       host_addr, host_err, host_expect_err));
      host_req = 0;
      handshake++;
    end

  task automatic host_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                             output logic [31:0] rdata, input bit expect_err = 0,
                             input bit check = 1);
    host_write = write;
    host_addr = addr;
    host_wdata = wdata;
    host_expect_err = expect_err;
    host_check = check;
    host_req = 1;
    handshake++;
    while (host_req) @(handshake);
    rdata = host_rdata;
  endtask

  task automatic host_try(bit write, logic [11:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err);
    host_access(write, addr, wdata, rdata, 0, 0);
    err = host_err;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
    logic [31:0] unused;
    host_access(1'b1, addr, data, unused, expect_err);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    host_access(1'b0, addr, 32'h0, data, expect_err);
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    if (data != expected) fail($sformatf("APB read 0x%03x: %08x, expected %08x", addr, data, expected));
  endtask

  task automatic read_glb_stat(output glb_stat_t st);
    logic [31:0] data;
    apb_read(glb_addr(GLB_STAT_WORD), data);
    st = glb_stat_t'(data);
  endtask

  task automatic write_gates(bit enable);
    glb_ctrl[0] = enable;
    apb_write(glb_addr(GLB_CTRL_WORD), glb_ctrl);
  endtask

  task automatic expect_running(string label);
    glb_stat_t st;
    read_glb_stat(st);
    if (!st.run || st.gates_off)
      fail($sformatf("%s: gates not running (GLB_STAT %08x, sequencer %0s)", label, 32'(st),
                     seq_causes()));
  endtask

  // commit and wait until the apex has applied it
  task automatic commit_banks();
    logic [31:0] data;
    int n = 0;
    apb_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h8);
    do begin
      apb_read(glb_addr(GLB_COMMIT_WORD), data);
      if (++n > 4 * t_half) fail("commit still pending after four ticks");
    end while (data[0]);
  endtask

  task automatic set_reference(real id_ref, real iq_ref);
    apb_write(cc_addr(CC_K_ID_REF), q_of(id_ref));
    apb_write(cc_addr(CC_K_IQ_REF), q_of(iq_ref));
    commit_banks();
  endtask

  task automatic status_clear(logic [31:0] bits);
    apb_write(glb_addr(GLB_STATUS_WORD), bits);
  endtask

  task automatic prot_write(int word, logic [31:0] data);
    apb_write(prot_addr(word), data);
  endtask

  task automatic prot_read(int word, output logic [31:0] data);
    apb_read(prot_addr(word), data);
  endtask

  task automatic set_blank(int oc_blank, int blank_desat);
    desat_blank = blank_desat;
    prot_write(PROT_BLANK_WORD, {8'h0, 8'(blank_desat), 6'h0, 10'(oc_blank)});
  endtask

  task automatic set_settle(int clocks);
    settle_time = clocks == 0 ? 1 : clocks;
    prot_write(PROT_SETTLE_WORD, 32'(clocks));
  endtask

  function automatic int filt_units(real full_scale);
    return int'(full_scale * FILT_FS);
  endfunction

  task automatic set_oc_window(int high, int low);
    prot_write(PROT_OC_WORD, {16'(low), 16'(high)});
  endtask

  task automatic set_dc_limits(int over, int under);
    prot_write(PROT_DC_WORD, {16'(under), 16'(over)});
  endtask

  // Check that the region is built, so that a missing unit fails the case
  // at once instead of timing out.
  task automatic require_prot();
    logic [31:0] data;
    logic err;
    host_try(1'b0, prot_addr(PROT_EN_WORD), 32'h0, data, err);
    if (err) fail("protection region answers PSLVERR (imb_prot not built)");
    if (data != PROT_CFG_RESET[PROT_EN_WORD])
      fail($sformatf("PROT_EN reads %08x after reset, expected %08x", data,
                     PROT_CFG_RESET[PROT_EN_WORD]));
  endtask

  // wait until an outer gate is high, so the trip has something to stop
  task automatic wait_outer_high();
    for (int k = 0; k < 2 * t_half; k++) begin
      if ((gate & 12'h999) != 0) return;
      @(posedge clk);
    end
    $display("  no outer gate high within a tick");
  endtask

  // drive the pins 1 ns into a clock and return that clock
  task automatic drive_desat(int k, logic level, output longint at);
    @(posedge clk);
    #1 desat[k] = level;
    at = cycle;
  endtask

  task automatic drive_trip_n(logic level, output longint at);
    @(posedge clk);
    #1 trip_n = level;
    at = cycle;
  endtask

  // pulse a GLB_CTRL bit and return the clock of the unit pulse
  task automatic glb_pulse(logic [31:0] bits, output longint at);
    longint start;
    @(posedge clk);
    #1;
    start = cycle;
    apb_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | bits);
    at = start + 2;
  endtask

  // Wait for a source to latch, let the turn-off finish and check the
  // latency, the first fault, the sticky bits and o_trip.
  // The expected source clock is given directly, or taken after the trip
  // from the desat or trip-input prediction or from a unit event.
  fault_e trip_code;
  string trip_label;
  longint trip_predicted;
  longint trip_pin_clock;
  fault_e trip_first;
  int trip_from_desat;
  bit trip_from_trip;
  string trip_from_event;
  bit trip_req = 0;

  task automatic expect_trip(fault_e code, string label, longint predicted = -1,
                             longint pin_clock = -1, fault_e first = FLT_NONE,
                             int from_desat = -1, bit from_trip = 0, string from_event = "");
    trip_code = code;
    trip_label = label;
    trip_predicted = predicted;
    trip_pin_clock = pin_clock;
    trip_first = first;
    trip_from_desat = from_desat;
    trip_from_trip = from_trip;
    trip_from_event = from_event;
    trip_req = 1;
    handshake++;
    while (trip_req) @(handshake);
  endtask

  initial
    forever begin
      while (!trip_req) @(handshake);
      expect_trip_run();
      trip_req = 0;
      handshake++;
    end

  task automatic expect_trip_run();
    fault_e code = trip_code;
    string label = trip_label;
    longint predicted = trip_predicted;
    longint pin_clock = trip_pin_clock;
    fault_e first = trip_first;
    int from_desat = trip_from_desat;
    bit from_trip = trip_from_trip;
    string from_event = trip_from_event;
    longint start, s, outer_low, all_low;
    logic [31:0] data;
    glb_stat_t st;
    bit local_fault;
    start = cycle;
    while (!prot_stat.latched[code]) begin
      @(posedge clk);
      if (cycle - start > 8 * t_half) fail($sformatf("%s: %0s never latched", label, code.name()));
    end
    wait_clocks(TRIP_BOUND + DT_MAX + 8);
    #1;
    if (first == FLT_NONE) first = code;
    if (from_desat >= 0) predicted = desat_predict[from_desat];
    if (from_trip) predicted = trip_predict;
    if (from_event != "") predicted = evt_clock.exists(from_event) ? evt_clock[from_event] : -2;
    if (predicted == -2 || (predicted >= 0 && predicted < start - 2 * TRIP_BOUND))
      error($sformatf("%s: no source predicted from the %0s", label,
                      from_event != "" ? from_event : "pins"));

    // measure from the first clock the source was active
    s = active_clock[code];
    if (s < start - 8 * t_half)
      fail($sformatf("%s: %0s latched but not active since clock %0d", label, code.name(), start));
    if (predicted >= 0 && s != predicted)
      error($sformatf("%s: source active in clock %0d, expected %0d", label, s, predicted));
    outer_low = outer_high_clock + 1 - s;
    all_low = gate_high_clock + 1 - s;
    if (outer_low < 0) outer_low = 0;
    if (all_low < 0) all_low = 0;
    src_trips[code]++;
    if (outer_high_clock < s - 1) src_skipped[code]++;
    if (outer_low > src_outer[code]) src_outer[code] = int'(outer_low);
    if (all_low > src_all[code]) src_all[code] = int'(all_low);

    // Count the pin path only for trips that stopped an outer gate and met
    // no blanking, so that the figure is synchronizer, deglitch and trip path.
    if (pin_clock >= 0 && outer_high_clock >= s - 1 &&
        s - pin_clock == 2 + (code == FLT_TRIP_IN ? trip_glitch : desat_glitch) &&
        int'(outer_low + s - pin_clock) > src_pin[code])
      src_pin[code] = int'(outer_low + s - pin_clock);
    $display("  %s: %0s active in clock %0d%0s, outer gates low %0d and every gate low %0d clocks later",
             label, code.name(), s,
             pin_clock >= 0 ? $sformatf(" (pin + %0d)", s - pin_clock) : "", outer_low, all_low);
    if (outer_low > TRIP_BOUND)
      fail($sformatf("%s: outer gates low %0d clocks after the source, bound %0d", label, outer_low,
                     TRIP_BOUND));
    if (all_low > TRIP_BOUND + PWM_DEAD_TIME_RESET)
      fail($sformatf("%s: every gate low %0d clocks after the source, bound %0d", label, all_low,
                     TRIP_BOUND + PWM_DEAD_TIME_RESET));
    if (rise_clock >= s + 3)
      fail($sformatf("%s: a gate rose %0d clocks after the source", label, rise_clock - s));

    // check the fault registers
    prot_read(PROT_FAULT_WORD, data);
    if (data[4:0] != 5'(first) || !data[8])
      fail($sformatf("%s: PROT_FAULT %08x, expected FIRST %0d and TRIPPED", label, data, first));
    prot_read(PROT_LATCHED_WORD, data);
    if (!data[code]) fail($sformatf("%s: PROT_LATCHED %08x without bit %0d", label, data, code));
    read_glb_stat(st);
    if (!st.tripped || st.run || !st.gates_off || st.first_fault != first)
      fail($sformatf("%s: GLB_STAT %08x after the trip", label, 32'(st)));
    apb_read(glb_addr(GLB_STATUS_WORD), data);
    if ((data & evt_bit("fault")) == 0) fail($sformatf("%s: GLB_STATUS.FAULT not set", label));
    if ((data & evt_bit("trip")) == 0) fail($sformatf("%s: GLB_STATUS.TRIP not set", label));

    // The trip input is the one source that does not drive the bus.
    prot_read(PROT_LATCHED_WORD, data);
    local_fault = (data & ~(32'h1 << FLT_TRIP_IN)) != 0;
    if (trip !== local_fault)
      fail($sformatf("%s: o_trip %b with latched sources %08x", label, trip, data));
  endtask

  // Clear and check the outcome. An accepted clear releases o_trip in the
  // next clock and keeps the gates off for the settling time.
  bit clear_accept;
  string clear_label;
  bit clear_req = 0;

  task automatic prot_clear(bit accept, string label);
    clear_accept = accept;
    clear_label = label;
    clear_req = 1;
    handshake++;
    while (clear_req) @(handshake);
  endtask

  initial
    forever begin
      while (!clear_req) @(handshake);
      prot_clear_run();
      clear_req = 0;
      handshake++;
    end

  task automatic prot_clear_run();
    bit accept = clear_accept;
    string label = clear_label;
    longint at;
    logic [31:0] data, status;
    logic [31:0] latched_before;
    prot_read(PROT_LATCHED_WORD, latched_before);
    status_clear(evt_bit("clear_refused"));
    glb_pulse(32'h4, at);
    wait_clocks(4);
    #1;
    if (clear_clock != at) fail($sformatf("%s: clear in clock %0d, expected %0d", label, clear_clock, at));
    prot_read(PROT_FAULT_WORD, data);
    apb_read(glb_addr(GLB_STATUS_WORD), status);
    if (accept) begin
      if (data[9]) fail($sformatf("%s: clear refused (PROT_FAULT %08x)", label, data));
      if (trip) fail($sformatf("%s: o_trip still high after the clear", label));
      if ((latched_before & ~(32'h1 << FLT_TRIP_IN)) != 0 && trip_fall_clock != at + 1)
        fail($sformatf("%s: o_trip fell in clock %0d, clear in %0d", label, trip_fall_clock, at));
      if (settle_time > 8 && prot_stat.latched != 0)
        fail($sformatf("%s: latch %04x after an accepted clear", label, prot_stat.latched));
      $display("  %s: clear accepted in clock %0d", label, at);
    end else begin
      if (!data[9] || !data[8])
        fail($sformatf("%s: clear accepted with an active source (PROT_FAULT %08x)", label, data));
      if ((status & evt_bit("clear_refused")) == 0)
        fail($sformatf("%s: GLB_STATUS.CLEAR_REFUSED not set", label));
      prot_read(PROT_LATCHED_WORD, data);
      if (data != latched_before)
        fail($sformatf("%s: refused clear changed the latch from %08x to %08x", label,
                       latched_before, data));
      $display("  %s: clear refused while the source is active", label);
    end
  endtask

  // clear, wait out the settling time and check that the gates run again
  string restart_label;
  bit restart_req = 0;

  task automatic clear_and_restart(string label);
    restart_label = label;
    restart_req = 1;
    handshake++;
    while (restart_req) @(handshake);
  endtask

  initial
    forever begin
      while (!restart_req) @(handshake);
      clear_and_restart_run();
      restart_req = 0;
      handshake++;
    end

  task automatic clear_and_restart_run();
    string label = restart_label;
    glb_stat_t st;
    prot_clear(1, label);
    wait_clocks(settle_time + 8);
    read_glb_stat(st);
    if (st.tripped) fail($sformatf("%s: tripped again after the clear (stat %08x)", label, 32'(st)));
    status_clear(32'hFFFF_FFFF);
    wait_frames(3);
    expect_running("running");
  endtask

  // A comparator source follows the capture of the last bit of its value
  // by one clock (channels 3 to 6) or two (channels 7 to 10).
  task automatic check_capture(fault_e code, int expected, string label);
    longint outer_low;
    outer_low = outer_high_clock + 1 - active_clock[code];
    if (outer_low < 0) outer_low = 0;
    $display("  %s: source %0d clocks after the capture, outer gates low %0d clocks after it", label,
             capture_gap[code], outer_low + capture_gap[code]);
    if (capture_gap[code] != expected)
      error($sformatf("%s: source %0d clocks after the capture, expected %0d", label,
                      capture_gap[code], expected));
    if (outer_low + capture_gap[code] > 3 + expected)
      error($sformatf("%s: outer gates low %0d clocks after the capture", label,
                      outer_low + capture_gap[code]));
  endtask

  // print the latency of every source against the bound
  task automatic report_latency();
    string pin;
    fault_e code;
    $display("trip latency per source (clocks from the source to the pins, bound %0d, every gate %0d)",
             TRIP_BOUND, TRIP_BOUND + PWM_DEAD_TIME_RESET);
    for (int k = 1; k < N_FLT; k++) begin
      if (src_trips[k] == 0) continue;
      pin = src_pin[k] >= 0 ? $sformatf(", outer gates low %0d after the pin", src_pin[k]) : "";
      code = fault_e'(k);
      $display("  %-15s %2d trips (%0d with every outer gate already low), %0s %0d, %0s %0d%0s",
               code.name(), src_trips[k], src_skipped[k], "outer gates low", src_outer[k],
               "every gate low", src_all[k], pin);
    end
  endtask

  // trip a running stage from every source reachable at the pins
  task automatic case_prot_sources();
    longint at, host_at, start;
    logic [31:0] data;
    int ch;
    sdm_cfg_t sdm_cfg;

    set_reference(0.3, 0.0);
    wait_frames(4);

    $display("desat inputs");
    for (int k = 0; k < 2 * N_PH; k++) begin
      wait_outer_high();
      drive_desat(k, 1'b1, at);
      wait_clocks(desat_glitch + 4);
      expect_trip(FLT_DESAT, $sformatf("desat %0d", k), -1, at, FLT_NONE, k);
      prot_clear(0, $sformatf("desat %0d held", k));
      drive_desat(k, 1'b0, at);
      clear_and_restart($sformatf("desat %0d released", k));
    end

    $display("desat deglitch, pulses of N and N + 1 clocks");
    set_blank(64, 0);
    drive_desat(2, 1'b1, at);
    wait_clocks(desat_glitch);
    #1 desat[2] = 1'b0;
    wait_clocks(20);
    if (prot_stat.latched != 0) fail("desat pulse of N clocks latched");
    drive_desat(2, 1'b1, at);
    wait_clocks(desat_glitch + 1);
    #1 desat[2] = 1'b0;
    expect_trip(FLT_DESAT, "desat pulse of N + 1 clocks", at + 2 + desat_glitch, at);
    clear_and_restart("desat pulse");
    set_blank(64, 80);

    $display("trip input");
    wait_outer_high();
    drive_trip_n(1'b0, at);
    expect_trip(FLT_TRIP_IN, "trip input", -1, at, FLT_NONE, -1, 1);

    // The trip input never refuses a clear, and counts again after S.
    prot_clear(1, "trip input held");
    wait_clocks(settle_time + 4);
    #1;
    if (latched_clock[FLT_TRIP_IN] != clear_clock + settle_time + 1)
      fail($sformatf("trip input latched again in clock %0d, clear %0d, settling %0d",
                     latched_clock[FLT_TRIP_IN], clear_clock, settle_time));
    if (rise_clock > clear_clock) fail("a gate rose while the bus was held");
    $display("  trip input held: latched again in the last clock of the settling time");
    drive_trip_n(1'b1, at);
    clear_and_restart("trip input released");

    drive_trip_n(1'b0, at);
    wait_clocks(trip_glitch);
    #1 trip_n = 1'b1;
    wait_clocks(20);
    if (prot_stat.latched != 0) fail("trip input pulse of N clocks latched");
    $display("  trip input pulse of N clocks ignored");

    $display("same-clock priority");
    set_blank(64, 0);
    wait_outer_high();
    @(posedge clk);
    #1;
    desat[1] = 1'b1;
    trip_n = 1'b0;
    at = cycle;
    expect_trip(FLT_DESAT, "desat and trip input in one clock", at + 2 + desat_glitch, at);
    prot_read(PROT_LATCHED_WORD, data);
    if (!data[FLT_TRIP_IN]) fail("trip input not latched beside the desat");
    desat[1] = 1'b0;
    trip_n = 1'b1;
    clear_and_restart("desat and trip input released");

    // The first fault in time wins over a higher priority that follows.
    wait_outer_high();
    glb_pulse(32'h2, host_at);
    drive_desat(3, 1'b1, at);
    expect_trip(FLT_HOST, "host trip, desat later", host_at, -1, FLT_HOST);
    if (!prot_stat.latched[FLT_DESAT]) fail("desat after the host trip not latched");
    drive_desat(3, 1'b0, at);
    clear_and_restart("host trip and desat");

    // Time the desat pin so that it asserts with the host trip pulse.
    wait_outer_high();
    @(posedge clk);
    #1;
    desat[4] = 1'b1;
    at = cycle;
    wait_clocks(desat_glitch);
    #1;
    apb_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h2);
    host_at = at + desat_glitch + 2;
    expect_trip(FLT_DESAT, "desat and host trip in one clock", at + 2 + desat_glitch, at);
    if (active_clock[FLT_HOST] != host_at)
      fail($sformatf("host trip active in clock %0d, desat in %0d", active_clock[FLT_HOST],
                     active_clock[FLT_DESAT]));
    desat[4] = 1'b0;
    clear_and_restart("desat and host trip");
    set_blank(64, 80);

    $display("host trip and interrupt");
    status_clear(32'hFFFF_FFFF);
    apb_write(glb_addr(GLB_IRQ_EN_WORD), evt_bit("fault"));
    wait_outer_high();
    glb_pulse(32'h2, at);
    expect_trip(FLT_HOST, "host trip", at);
    if (irq !== 1'b1) fail("o_irq low with FAULT set and enabled");
    status_clear(evt_bit("fault"));
    wait_clocks(4);
    if (irq !== 1'b0) fail("o_irq high after FAULT was cleared");
    apb_write(glb_addr(GLB_IRQ_EN_WORD), 32'h0);
    $display("  o_irq follows GLB_STATUS.FAULT");
    clear_and_restart("host trip");

    // A clear and a host trip in one write: the trip latches after it.
    glb_pulse(32'h6, at);
    expect_trip(FLT_HOST, "clear and host trip in one write", at);
    clear_and_restart("clear and host trip");

    $display("over-current comparators");
    set_oc_window(filt_units(1.0 / FS_I), -filt_units(1.0 / FS_I));
    for (int i = 0; i < 12; i++) begin
      real step;
      ch = CH_IGA + i % 6;
      step = i < 6 ? 0.6 : -0.6;
      wait_outer_high();
      u_plant.offset[ch] = step;
      expect_trip(FLT_OC, $sformatf("channel %0d %0s", ch, i < 6 ? "high" : "low"));
      check_capture(FLT_OC, ch <= CH_IGC + 1 ? 1 : 2, $sformatf("channel %0d", ch));
      prot_clear(0, $sformatf("channel %0d held", ch));
      u_plant.offset[ch] = 0.0;
      wait_clocks(6 * 64 * CLK_PER_BIT);
      clear_and_restart($sformatf("channel %0d released", ch));
    end

    // lower the window below the phase current of the running stage
    $display("over-current from the plant current");
    wait_outer_high();
    set_oc_window(filt_units(0.15 / FS_I), -filt_units(0.15 / FS_I));
    expect_trip(FLT_OC, "window of 0.15 pu at 0.3 pu");
    prot_clear(0, "window of 0.15 pu");
    set_oc_window(filt_units(1.0 / FS_I), -filt_units(1.0 / FS_I));
    wait_clocks(6 * 64 * CLK_PER_BIT);
    clear_and_restart("window of 1 pu again");
    set_oc_window(32'sh7FFF, -32'sh8000);

    $display("DC over-voltage");
    set_dc_limits(filt_units(0.7), -32'sh8000);
    for (int i = 0; i < 2; i++) begin
      ch = CH_VP + i;
      u_plant.offset[ch] = 0.3;
      expect_trip(FLT_DC_OV, $sformatf("channel %0d over-voltage", ch));
      check_capture(FLT_DC_OV, 2, $sformatf("channel %0d", ch));
      prot_clear(0, $sformatf("channel %0d over-voltage held", ch));
      u_plant.offset[ch] = 0.0;
      wait_clocks(6 * 64 * CLK_PER_BIT);
      clear_and_restart($sformatf("channel %0d over-voltage released", ch));
    end

    $display("DC under-voltage, only while running");
    set_dc_limits(32'sh7FFF, filt_units(0.85));
    write_gates(0);
    wait_clocks(2 * DT_MAX);
    u_plant.offset[CH_VP] = -0.3;
    wait_clocks(6 * 64 * CLK_PER_BIT);
    prot_read(PROT_CMP_WORD, data);
    if (!data[8]) fail("under-voltage comparator not asserted");
    if (prot_stat.latched != 0) fail("under-voltage latched with the gates off");
    $display("  comparator asserted with the gates off, nothing latched");
    write_gates(1);
    expect_trip(FLT_DC_UV, "under-voltage at gate enable");
    u_plant.offset[CH_VP] = 0.0;
    wait_clocks(6 * 64 * CLK_PER_BIT);
    prot_clear(1, "under-voltage");
    wait_clocks(settle_time + 8);
    wait_frames(3);
    expect_running("running");
    wait_outer_high();
    u_plant.offset[CH_VP] = -0.3;
    expect_trip(FLT_DC_UV, "under-voltage while running");
    check_capture(FLT_DC_UV, 2, "under-voltage");

    // A stopped stage has no under-voltage source, so the clear is
    // accepted and the stage trips again once the gates run.
    prot_clear(1, "under-voltage held");
    wait_clocks(settle_time + 40);
    #1;
    if (!prot_stat.latched[FLT_DC_UV]) fail("under-voltage did not trip again after the settling time");
    $display("  tripped again %0d clocks after the clear", latched_clock[FLT_DC_UV] - clear_clock);
    u_plant.offset[CH_VP] = 0.0;
    wait_clocks(6 * 64 * CLK_PER_BIT);
    clear_and_restart("under-voltage released");
    set_dc_limits(32'sh7FFF, -32'sh8000);

    $display("stopped modulator clock");
    wait_outer_high();
    expect_frames = 0;
    u_sdm.stop_clock = 1;
    expect_trip(FLT_SD_CLK, "modulator clock stopped", -1, -1, FLT_NONE, -1, 0, "sd_clk");
    apb_read(glb_addr(GLB_STATUS_WORD), data);
    if ((data & evt_bit("sd_clk_missing")) == 0) fail("GLB_STATUS.SD_CLK_MISSING not set");
    wait_frames_or_clocks(2 * t_half);
    prot_read(PROT_LATCHED_WORD, data);
    $display("  latched after two ticks without a clock: %04x", data[15:0]);
    prot_clear(0, "modulator clock missing");
    u_sdm.stop_clock = 0;
    wait_frames(2);
    expect_frames = 1;
    clear_and_restart("modulator clock back");

    $display("stuck channel");
    prot_write(PROT_EN_WORD, PROT_CFG_RESET[PROT_EN_WORD] & ~(32'h1 << FLT_SAT));
    wait_outer_high();
    force sd_data[CH_VA] = 1'b1;
    expect_trip(FLT_STUCK, "channel 0 stuck high", -1, -1, FLT_NONE, -1, 0, "stuck");
    prot_clear(0, "channel 0 stuck");
    release sd_data[CH_VA];
    wait_frames(3);
    clear_and_restart("channel 0 released");
    prot_write(PROT_EN_WORD, PROT_CFG_RESET[PROT_EN_WORD]);

    // An offset of 1.5 keeps the modulator input clipped through the whole
    // grid cycle. A smaller one saturates only half of it, and the clear
    // can then meet an inactive source.
    $display("modulator saturation");
    wait_outer_high();
    u_plant.offset[CH_VB] = 1.5;
    expect_trip(FLT_SAT, "channel 1 saturated", -1, -1, FLT_NONE, -1, 0, "sat");

    // The first trip comes from the run length, which falls again once the
    // modulator settles. The level flag holds from the next frame on.
    wait_frames(2);
    prot_clear(0, "channel 1 saturated");
    u_plant.offset[CH_VB] = 0.0;
    wait_frames(3);
    clear_and_restart("channel 1 released");

    $display("sequencer overrun");
    wait_frames(1);
    wait_clocks(400);
    apb_write(SEQ_BASE, 100);
    expect_trip(FLT_OVERRUN, "overrun", -1, -1, FLT_NONE, -1, 0, "overrun");
    apb_write(SEQ_BASE, SEQ_LAT_LIMIT_MAX);
    clear_and_restart("overrun");

    // Write the frame timeout in a falling half, so the watchdog fires after
    // a valley, where the legs are in P or N.
    $display("watchdog");
    do @(posedge clk); while (!sync_out);
    wait_clocks(t_half + t_half / 2);
    apb_write(SEQ_BASE + 12'h4, 100);
    expect_trip(FLT_WATCHDOG, "frame watchdog", -1, -1, FLT_NONE, -1, 0, "watchdog");
    apb_write(SEQ_BASE + 12'h4, SEQ_CFG_RESET[1]);
    clear_and_restart("watchdog");

    $display("disabled sources");
    prot_write(PROT_EN_WORD, PROT_CFG_RESET[PROT_EN_WORD] & ~(32'h1 << FLT_DESAT | 32'h1 << FLT_HOST));
    drive_desat(0, 1'b1, at);
    glb_pulse(32'h2, at);
    wait_clocks(40);
    prot_read(PROT_ACTIVE_WORD, data);
    if (prot_stat.latched != 0 || data != 0)
      fail($sformatf("disabled source latched or shown active (active %08x)", data));
    drive_desat(0, 1'b0, at);
    prot_write(PROT_EN_WORD, PROT_CFG_RESET[PROT_EN_WORD]);
    expect_running("running");
    $display("  a disabled desat and host trip neither latch nor show");

    // Commit in a rising half: the bank applies at a peak, and the second
    // bad tick, which flags the loss, follows a valley.
    $display("loss of sync while running");
    apb_write(SYNC_BANK_BASE + 12'(4 * SYNC_W_V_MIN), q_of(2.0));
    apb_write(SYNC_BANK_BASE + 12'(4 * SYNC_W_LOS_TICKS), 2);
    do @(posedge clk); while (!sync_out);
    wait_clocks(200);
    commit_banks();
    expect_trip(FLT_LOS, "loss of sync");
    $display("  loss-of-sync flag rose in clock %0d", evt_clock["los"]);
    apb_write(SYNC_BANK_BASE + 12'(4 * SYNC_W_V_MIN), SYNC_BANK_RESET[SYNC_W_V_MIN]);
    apb_write(SYNC_BANK_BASE + 12'(4 * SYNC_W_LOS_TICKS), SYNC_BANK_RESET[SYNC_W_LOS_TICKS]);
    commit_banks();
    report_latency();
    clear_and_restart("loss of sync");

    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // wait for a frame or a number of clocks, whichever comes first
  task automatic wait_frames_or_clocks(int clocks);
    for (int k = 0; k < clocks && !frame_strobe; k++) @(posedge clk);
  endtask

  // Commit and trip in one tick: a desat trip at fixed offsets from the
  // apex that applies the commit, and an over-current trip before it.
  task automatic case_prot_commit();
    int offsets[4] = '{-1500, -1, 0, 1};
    int rounds = $size(offsets) + 1;
    logic [31:0] kp_old, id_ref_old, kp, id_ref;
    longint apex_before, apex, at, s;
    glb_commit_t commit_state;
    string label;

    notes_fd = $fopen("commits.txt", "w");
    set_blank(64, 0);
    set_reference(0.2, 0.0);
    wait_frames(10);
    kp_old = CC_BANK_RESET[CC_K_KP];
    id_ref_old = q_of(0.2);
    set_oc_window(filt_units(1.0 / FS_I), -filt_units(1.0 / FS_I));

    for (int round = 0; round < rounds; round++) begin
      bit by_desat = round < $size(offsets);
      kp = 32'h3400 + 32'h0400 * round;
      id_ref = q_of(0.12 + 0.04 * round);
      label = by_desat ? $sformatf("desat at apex %0s%0d", offsets[round] < 0 ? "-" : "+",
                                   offsets[round] < 0 ? -offsets[round] : offsets[round])
                       : "over-current before the apex";
      $display("%s", label);

      // load the pending bank and request the commit after an apex
      expect_running("running");
      apb_write(cc_addr(CC_K_KP), kp);
      apb_write(cc_addr(CC_K_ID_REF), id_ref);
      status_clear(32'h800);
      wait_apex(apex_before);
      wait_clocks(8);
      apex = apex_before + t_half;
      apb_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h8);
      apb_read(glb_addr(GLB_COMMIT_WORD), commit_state);
      if (!commit_state.pending) fail($sformatf("%s: PENDING not set by the commit", label));

      if (by_desat) begin
        // the desat source asserts N + 2 clocks after the pin
        s = apex + offsets[round];
        wait_until(s - 2 - desat_glitch);
        #1 desat[round] = 1'b1;
        at = cycle;
        expect_trip(FLT_DESAT, label, s, at);
      end else begin
        wait_until(apex - 2500);
        u_plant.offset[CH_ICA] = 0.6;
        expect_trip(FLT_OC, label);
        if (active_clock[FLT_OC] >= apex) fail($sformatf("%s: trip after the apex", label));
      end
      wait_past(apex + 1200);
      check_commit_applied(apex, kp, id_ref, kp_old, id_ref_old, label);

      // release the source and restart on the new bank
      if (by_desat) desat[round] = 1'b0;
      else u_plant.offset[CH_ICA] = 0.0;
      wait_clocks(6 * 64 * CLK_PER_BIT);
      restart_after_trip(kp, id_ref, label);
      kp_old = kp;
      id_ref_old = id_ref;
    end
    $fclose(notes_fd);
    report_latency();
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // o_trip looped to i_trip_n: local fault, release, clear, echo, a bus
  // held elsewhere, and resets under a trip and in the settling time
  task automatic case_prot_loop();
    longint at, released;
    logic [31:0] data;
    glb_stat_t st;
    if (!trip_loop) fail("the loop case needs +trip_loop");
    set_reference(0.3, 0.0);
    wait_frames(3);

    $display("local desat fault on the looped bus");
    wait_outer_high();
    drive_desat(0, 1'b1, at);
    expect_trip(FLT_DESAT, "desat, looped", -1, at, FLT_NONE, 0);
    wait_clocks(trip_glitch + 8);
    if (!prot_stat.latched[FLT_TRIP_IN]) fail("own o_trip did not reach the trip input");
    prot_clear(0, "desat held");
    drive_desat(0, 1'b0, at);
    prot_clear(1, "desat released");
    prot_read(PROT_FAULT_WORD, data);
    if (!data[10] || data[8]) fail($sformatf("PROT_FAULT %08x in the settling time", data));
    wait_clocks(settle_time + 8);
    #1;
    if (prot_stat.latched != 0)
      fail($sformatf("stage tripped again after the settling time (latched %04x)",
                     prot_stat.latched));
    if (rise_clock <= clear_clock + settle_time)
      fail($sformatf("a gate rose %0d clocks after the clear, settling time %0d",
                     rise_clock - clear_clock, settle_time));
    wait_frames(3);
    expect_running("running");
    $display("  bus idle after the settling time, stage running");

    $display("echo of the own o_trip with a short settling time");
    for (int settle = 2; settle <= 3; settle++) begin
      set_settle(settle);
      drive_desat(1, 1'b1, at);
      expect_trip(FLT_DESAT, $sformatf("desat, settling %0d", settle), -1, at, FLT_NONE, 1);
      drive_desat(1, 1'b0, at);
      prot_clear(1, $sformatf("settling %0d", settle));
      wait_clocks(40);
      #1;
      if (settle == 2) begin
        if (latched_clock[FLT_TRIP_IN] != clear_clock + 3)
          fail($sformatf("no echo latched in clock %0d (latched in %0d)", clear_clock + 3,
                         latched_clock[FLT_TRIP_IN]));
        if (trip) fail("echo trip drives o_trip");
        $display("  settling 2: the echo latched the trip input in the last clock, o_trip low");
        clear_and_restart("after the echo");
      end else begin
        if (prot_stat.latched != 0) fail("echo trip with a settling time of 3");
        $display("  settling 3: no echo");
        wait_frames(3);
        expect_running("running");
      end
    end
    set_settle(SETTLE_RESET);

    $display("clear while another stage holds the bus");
    drive_trip_n(1'b0, at);
    expect_trip(FLT_TRIP_IN, "bus held elsewhere", -1, at, FLT_NONE, -1, 1);
    if (trip) fail("o_trip high on a trip-input fault");
    prot_clear(1, "bus held");
    wait_clocks(settle_time + 8);
    #1;
    if (latched_clock[FLT_TRIP_IN] != clear_clock + settle_time + 1)
      fail($sformatf("trip input latched again in clock %0d, clear %0d", latched_clock[FLT_TRIP_IN],
                     clear_clock));
    if (rise_clock > clear_clock) fail("a gate rose while the bus was held");
    $display("  tripped again in the last clock of the settling time");
    drive_trip_n(1'b1, at);
    clear_and_restart("bus released");

    $display("reset under a trip");
    drive_desat(2, 1'b1, at);
    expect_trip(FLT_DESAT, "desat before the reset", -1, at, FLT_NONE, 2);
    drive_desat(2, 1'b0, at);
    pulse_reset(20);
    released = cycle;
    apb_read(prot_addr(PROT_FAULT_WORD), data);
    if (data != 32'h400) fail($sformatf("PROT_FAULT %08x in the first clock after the reset", data));
    if (trip) fail("o_trip high after the reset");
    wait_clocks(RESET_HOLD + 8);
    #1;
    if (prot_stat.latched != 0) fail("echo of the released o_trip latched after the reset");
    $display("  the reset released the trip, no echo of the own o_trip");

    // The gates stay off from here on and start once at the end.

    drive_desat(3, 1'b1, at);
    expect_trip(FLT_DESAT, "desat held through a reset", -1, at, FLT_NONE, 3);
    pulse_reset(20);
    released = cycle;
    wait_clocks(4 + desat_glitch + 8);
    #1;
    if (!prot_stat.latched[FLT_DESAT] || !trip) fail("held desat did not latch again after the reset");
    $display("  held desat latched again %0d clocks after the reset pin rose",
             latched_clock[FLT_DESAT] - released);
    drive_desat(3, 1'b0, at);
    prot_clear(1, "desat released after the reset");

    $display("reset during the settling time");
    set_settle(3000);
    glb_pulse(32'h2, at);
    expect_trip(FLT_HOST, "host trip before the settling time", at);
    prot_clear(1, "long settling time");
    wait_clocks(1000);
    pulse_reset(10);
    released = cycle;
    settle_time = SETTLE_RESET;
    apb_read(prot_addr(PROT_FAULT_WORD), data);
    if (data != 32'h400) fail($sformatf("PROT_FAULT %08x in the first clock after the reset", data));
    wait_clocks(RESET_HOLD + 8);
    prot_read(PROT_FAULT_WORD, data);
    if (data != 0) fail($sformatf("PROT_FAULT %08x after the settling time", data));
    $display("  reset started a settling time of %0d clocks afresh", RESET_HOLD);

    // The bus is held through the reset: the trip input latches once the
    // settling time after the reset has run out.
    drive_trip_n(1'b0, at);
    expect_trip(FLT_TRIP_IN, "bus held before the reset", -1, at, FLT_NONE, -1, 1);
    pulse_reset(10);
    released = cycle;
    wait_clocks(RESET_HOLD + 16);
    #1;
    if (!prot_stat.latched[FLT_TRIP_IN]) fail("held bus not latched after the reset");
    $display("  held bus latched %0d clocks after the reset pin rose",
             latched_clock[FLT_TRIP_IN] - released);
    if (latched_clock[FLT_TRIP_IN] - released < RESET_HOLD)
      fail("trip input latched inside the settling time after the reset");

    // turn the grid to the PLL again, as the bring-up does after a reset
    wait_frames(1);
    u_plant.set_grid_angle(2.0 * PI * u_plant.grid_freq * (6.0 * frame_osr() + 16.0) * T_CLK_NS *
                           1.0e-9);
    drive_trip_n(1'b1, at);
    report_latency();
    clear_and_restart_gates("bus released after the reset");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // clear after a reset, which also cleared the gate enable
  task automatic clear_and_restart_gates(string label);
    prot_clear(1, label);
    wait_clocks(settle_time + 8);
    write_gates(1);
    wait_frames(3);
    expect_running("running");
    $display("  %s: cleared and restarted", label);
  endtask

  // Recorder model: the observation words of every apex clock, the compare
  // set each apex loads, and the trip state of the chip.
  typedef struct {
    longint clock;
    obs_t obs;
    shadow_t shadow;
    logic [1:0] sup_state;
  } apex_note_t;
  apex_note_t apex_log[$];
  shadow_t shadow_req_value = '0;
  shadow_t shadow_loaded = '0;
  longint rec_trip_from = -1;
  longint rec_trip_until = -1;
  fault_e rec_first = FLT_NONE;
  logic [31:0] rec_select = REC_CFG_RESET[1];

  always @(posedge clk) begin
    apex_note_t note;
    if (u_dut.u_pwm.o_apex) begin
      note.clock = prot_clock;
      note.obs = u_dut.u_ctrl.o_obs;
      note.shadow = shadow_loaded;
      note.sup_state = u_dut.u_ctrl.o_outer_stat.state;
      apex_log.push_back(note);
    end
    if (u_dut.u_ctrl.o_shadow_req) shadow_req_value = u_dut.u_ctrl.o_shadow;
    if (u_dut.u_seq.o_shadow_wr) shadow_loaded = shadow_req_value;
    if (!rst_n) shadow_loaded = '0;
  end

  // expected slot of one logged apex
  function automatic logic [15:0] rec_slot(apex_note_t note, int code);
    logic [15:0] word;
    if (code >= int'(N_OBS)) return '0;
    if (code >= OBS_CMP_A && code <= OBS_CMP_C) return note.shadow.cmp[code-OBS_CMP_A];
    if (code == OBS_STATE) begin
      word = '0;
      word[1:0] = note.sup_state;
      word[15:13] = note.obs[OBS_STATE][27:25];
      if (rec_trip_from >= 0 && note.clock > rec_trip_from &&
          (rec_trip_until < 0 || note.clock < rec_trip_until)) begin
        word[8:4] = 5'(rec_first);
        word[12] = 1'b1;
      end
      return word;
    end
    return note.obs[code][27:12];
  endfunction

  // read every record and compare it with the apex log
  task automatic rec_check_ring(int oldest, logic [31:0] select, string label);
    logic [31:0] lo, hi;
    logic [63:0] got, want;
    int mismatches = 0;
    apb_write(rec_addr(REC_INDEX_WORD), 0);
    for (int k = 0; k < REC_DEPTH; k++) begin
      apb_read(rec_addr(REC_DATA_LO_WORD), lo);
      apb_read(rec_addr(REC_DATA_HI_WORD), hi);
      got = {hi, lo};
      for (int slot = 0; slot < REC_SLOTS; slot++)
        want[16*slot+:16] = rec_slot(apex_log[oldest+k], int'(select[8*slot+:8]));
      if (got != want) begin
        mismatches++;
        if (mismatches <= 5)
          error($sformatf("%s: record %0d (apex clock %0d) %016x, expected %016x", label, k,
                          apex_log[oldest+k].clock, got, want));
      end
    end
    apb_expect(rec_addr(REC_INDEX_WORD), 0);
    if (mismatches > 0) fail($sformatf("%s: %0d of %0d records differ", label, mismatches, REC_DEPTH));
    $display("  %s: all %0d records match the apex log", label, REC_DEPTH);
  endtask

  task automatic rec_status(output rec_stat_t st);
    logic [31:0] data;
    wait_clocks(4);
    apb_read(rec_addr(REC_STATUS_WORD), data);
    st = rec_stat_t'(data);
  endtask

  // wait in mid-tick, away from the apex that writes a record
  task automatic wait_mid_tick();
    longint clock;
    wait_apex(clock);
    wait_clocks(200);
    #1;
  endtask

  // Record until a trigger and read the ring back. Returns the index of the
  // first record in the apex log.
  task automatic rec_run(logic [31:0] select, int pre, int ticks_before, bit by_fault,
                         string label);
    rec_stat_t st;
    int first, trigger, oldest, trig_index;
    logic [31:0] status;
    longint at;
    apb_write(rec_addr(REC_SELECT_WORD), select);
    rec_select = select;
    apb_write(rec_addr(REC_PRE_WORD), pre);
    status_clear(evt_bit("rec_trigger") | evt_bit("rec_done"));

    // arm in mid-tick, so the next apex writes the first record
    wait_mid_tick();
    first = apex_log.size();
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0501);
    rec_status(st);
    if (st.state != REC_ARMED || st.next != 0 || st.wrapped)
      fail($sformatf("%s: REC_STATUS %08x after arming", label, 32'(st)));
    while (apex_log.size() - first < ticks_before) wait_frames(1);

    // trigger by the host or by a fault
    wait_mid_tick();
    trigger = apex_log.size();
    if (by_fault) begin
      glb_pulse(32'h2, at);
      rec_trip_from = at;
      rec_trip_until = -1;
      rec_first = FLT_HOST;
    end else begin
      apb_write(rec_addr(REC_CTRL_WORD), 32'h0503);
    end
    trig_index = trigger - first >= REC_DEPTH ? pre : (trigger - first < pre ? trigger - first : pre);
    oldest = trigger - trig_index;
    $display("  %s: armed at apex %0d, trigger record at apex %0d, %0d records before it", label,
             first, trigger, trig_index);

    // check the state while the ring fills
    wait_frames(2);
    rec_status(st);
    if (st.state != REC_TRIGGERED || st.trig_index != REC_IDX_W'(trig_index))
      fail($sformatf("%s: REC_STATUS %08x after the trigger, expected TRIGGERED, index %0d", label,
                     32'(st), trig_index));
    apb_read(glb_addr(GLB_STATUS_WORD), status);
    if ((status & evt_bit("rec_trigger")) == 0) fail($sformatf("%s: REC_TRIGGER not set", label));
    if (by_fault) clear_and_restart(label);
    if (by_fault) rec_trip_until = clear_clock;
    while (apex_log.size() < oldest + REC_DEPTH) wait_frames(1);
    wait_clocks(100);
    rec_status(st);
    if (st.state != REC_DONE) fail($sformatf("%s: REC_STATUS %08x after the ring filled", label, 32'(st)));
    apb_read(glb_addr(GLB_STATUS_WORD), status);
    if ((status & evt_bit("rec_done")) == 0) fail($sformatf("%s: REC_DONE not set", label));

    // no record after DONE
    wait_frames(3);
    rec_check_ring(oldest, select, label);
  endtask

  // fault recorder at the top level
  task automatic case_rec();
    logic [31:0] data;
    rec_stat_t st;
    longint clock, start;
    int waited;
    set_reference(0.3, 0.1);
    wait_frames(2);

    $display("recorder registers after reset");
    begin
      logic err;
      host_try(1'b0, rec_addr(REC_CTRL_WORD), 32'h0, data, err);
      if (err) fail("recorder region answers PSLVERR (recorder not built)");
    end
    apb_expect(rec_addr(REC_SELECT_WORD), REC_CFG_RESET[1]);
    apb_expect(rec_addr(REC_PRE_WORD), REC_CFG_RESET[2]);
    rec_status(st);
    if (st.state != REC_IDLE) fail($sformatf("REC_STATUS %08x after reset", 32'(st)));
    apb_read(rec_addr(7), data, 1);

    // a trigger written together with ARM from IDLE is ignored
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0403);
    wait_frames(3);
    rec_status(st);
    if (st.state != REC_ARMED) fail($sformatf("REC_STATUS %08x after ARM with TRIGGER", 32'(st)));
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0);
    rec_status(st);
    if (st.state != REC_IDLE) fail($sformatf("REC_STATUS %08x after ARM = 0", 32'(st)));
    $display("  trigger with ARM from IDLE ignored, ARM = 0 returns to IDLE");

    $display("host trigger after the ring wrapped");
    rec_run(REC_CFG_RESET[1], 100, 600, 0, "host trigger");

    $display("fault trigger before PRE records");
    rec_run(32'h1C0C_0916, 200, 60, 1, "fault trigger");

    // A read whose setup clock is a record write waits two clocks and sees
    // the new record.
    $display("read in the apex clock");
    apb_write(rec_addr(REC_PRE_WORD), 10);
    wait_mid_tick();
    apb_write(rec_addr(REC_CTRL_WORD), 32'h0501);
    wait_frames(3);
    wait_mid_tick();
    rec_status(st);
    apb_write(rec_addr(REC_INDEX_WORD), 32'(st.next));
    clock = apex_log[apex_log.size()-1].clock + t_half;
    wait_until(clock);
    start = cycle;
    apb_read(rec_addr(REC_DATA_LO_WORD), data);
    waited = int'(cycle - start) - 2;
    wait_clocks(4);
    #1;
    if (apex_log[apex_log.size()-1].clock != clock)
      fail($sformatf("apex in clock %0d, expected %0d", apex_log[apex_log.size()-1].clock, clock));
    if (waited != 2) fail($sformatf("read in the apex clock took %0d wait states", waited));
    if (data != {rec_slot(apex_log[apex_log.size()-1], int'(rec_select[15:8])),
                 rec_slot(apex_log[apex_log.size()-1], int'(rec_select[7:0]))})
      fail($sformatf("read in the apex clock returned %08x, not the new record", data));
    $display("  two wait states, new record returned");

    // A reset stops the recording and the first access after it sees IDLE.
    $display("reset while recording");
    wait_mid_tick();
    pulse_reset(5);
    apb_read(rec_addr(REC_STATUS_WORD), data);
    if (data != 0) fail($sformatf("REC_STATUS %08x in the first clock after the reset", data));
    apb_expect(rec_addr(REC_CTRL_WORD), 32'h0);
    apb_expect(rec_addr(REC_SELECT_WORD), REC_CFG_RESET[1]);
    apb_expect(rec_addr(REC_INDEX_WORD), 32'h0);
    wait_frames(3);
    rec_status(st);
    if (st.state != REC_IDLE || st.next != 0) fail($sformatf("REC_STATUS %08x after the reset", 32'(st)));
    $display("  recording stopped, registers at their reset values");
  endtask

  // Loss of sync with the gates off and on. Once v_min lies above the grid
  // every tick is bad, so loss of sync rises los_ticks ticks after the
  // commit, and FLT_LOS is an event source that must act whatever the host
  // has enabled (Protection page, Ports and Fault sources).
  localparam int LOS_TICKS_SHORT = 10;
  localparam int LOS_BOUND_TICKS = 20;
  localparam logic [31:0] LOS_V_MIN_HIGH = 32'h0018_0000;
  localparam int LOS_STATUS_BIT = 9;

  // reset, wait out the settling time and enable the gates if asked
  task automatic los_reset(bit gates, string label);
    logic [31:0] data;
    logic err;
    $display("%s", label);
    pulse_reset(20);
    apb_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
    wait_frames(1);
    u_plant.set_grid_angle(2.0 * PI * u_plant.grid_freq * (6.0 * frame_osr() + 16.0) * T_CLK_NS *
                           1.0e-9);
    host_try(1'b1, OUTER_CFG_BASE, 32'h1, data, err);
    wait_reset_hold();
    prot_read(PROT_LATCHED_WORD, data);
    if (data != 0) fail($sformatf("%s: PROT_LATCHED %08x after the settling time", label, data));
    status_clear(32'hFFFF_FFFF);
    if (gates) begin
      write_gates(1);
      wait_frames(2);
      expect_running(label);
    end
  endtask

  // write los_ticks and v_min, commit, and follow the next ticks
  task automatic los_expect_trip(bit gates, string label);
    logic [31:0] status, latched;
    glb_stat_t st;
    int seen_status, seen_latch, seen_first, seen_trip, n;
    apb_write(SYNC_BANK_BASE + 12'(4 * SYNC_W_LOS_TICKS), LOS_TICKS_SHORT);
    apb_write(SYNC_BANK_BASE + 12'(4 * SYNC_W_V_MIN), LOS_V_MIN_HIGH);
    commit_banks();
    $display("  los_ticks %0d and v_min %08x committed with GATE_EN %0d", LOS_TICKS_SHORT, LOS_V_MIN_HIGH, gates);
    seen_status = -1;
    seen_latch = -1;
    seen_first = -1;
    seen_trip = -1;

    // the first frame after the commit starts tick 1
    wait_frames(1);
    for (n = 1; n <= LOS_BOUND_TICKS; n++) begin
      wait_frames(1);
      apb_read(glb_addr(GLB_STATUS_WORD), status);
      prot_read(PROT_LATCHED_WORD, latched);
      read_glb_stat(st);
      if (seen_status < 0 && status[LOS_STATUS_BIT]) seen_status = n;
      if (seen_latch < 0 && latched == 32'h1 << FLT_LOS) seen_latch = n;
      if (seen_first < 0 && st.tripped && st.first_fault == FLT_LOS) seen_first = n;
      if (seen_trip < 0 && trip === 1'b1) seen_trip = n;
      if (seen_status > 0 && seen_latch > 0 && seen_first > 0 && seen_trip > 0) break;
    end
    $display("  after tick %0d: GLB_STATUS %08x, PROT_LATCHED %08x, GLB_STAT %08x, o_trip %b", n > LOS_BOUND_TICKS ?
             LOS_BOUND_TICKS : n, status, latched, 32'(st), trip);
    $display("  first seen in tick: LOSS_OF_SYNC %0d, PROT_LATCHED 0x1000 %0d, FIRST_FAULT 12 %0d, o_trip %0d",
             seen_status, seen_latch, seen_first, seen_trip);
    if (seen_status < 0) error($sformatf("%s: GLB_STATUS.LOSS_OF_SYNC not set within %0d ticks", label, LOS_BOUND_TICKS));
    if (seen_latch < 0)
      error($sformatf("%s: PROT_LATCHED %08x, not %08x, within %0d ticks", label, latched, 32'h1 << FLT_LOS,
                      LOS_BOUND_TICKS));
    if (seen_first < 0)
      error($sformatf("%s: GLB_STAT %08x, not TRIPPED with FIRST_FAULT %0d, within %0d ticks", label, 32'(st), FLT_LOS,
                      LOS_BOUND_TICKS));
    if (seen_trip < 0) error($sformatf("%s: o_trip low for %0d ticks", label, LOS_BOUND_TICKS));
    if (seen_first > 0) begin
      wait_clocks(TRIP_BOUND + DT_MAX + 8);
      read_glb_stat(st);
      if (st.run || !st.gates_off || gate != '0)
        error($sformatf("%s: GLB_STAT %08x and gates %03x after the trip", label, 32'(st), gate));
    end
  endtask

  // report the state after a host action while loss of sync holds
  task automatic los_state(string label, output bit tripped);
    logic [31:0] status, latched;
    glb_stat_t st;
    apb_read(glb_addr(GLB_STATUS_WORD), status);
    prot_read(PROT_LATCHED_WORD, latched);
    read_glb_stat(st);
    tripped = st.tripped;
    $display("  %s: loss_of_sync %b, GLB_STATUS %08x, PROT_LATCHED %08x, GLB_STAT %08x, o_trip %b, gates %03x", label,
             sync_flags.loss_of_sync, status, latched, 32'(st), trip, gate);
    if (st.tripped && (latched == 0 || st.run || trip !== 1'b1))
      error($sformatf("%s: tripped with PROT_LATCHED %08x, RUN %b and o_trip %b", label, latched, st.run, trip));
    if (!st.tripped && (latched != 0 || trip !== 1'b0))
      error($sformatf("%s: not tripped with PROT_LATCHED %08x and o_trip %b", label, latched, trip));
  endtask

  task automatic case_prot_los();
    bit tripped;
    int edges;

    los_reset(0, "loss of sync with GATE_EN 0");
    los_expect_trip(0, "GATE_EN 0");

    // FLT_LOS is an event and never refuses a clear
    $display("host clear and GATE_EN while loss of sync holds");
    if (!sync_flags.loss_of_sync) error("loss_of_sync not set before the clear");
    prot_clear(1, "host clear with loss of sync set");
    wait_clocks(settle_time + 8);
    wait_frames(2);
    los_state("two ticks after the clear, GATE_EN 0", tripped);
    edges = u_mon.edges;
    write_gates(1);
    wait_frames(4);
    los_state("four ticks after GATE_EN", tripped);
    if (!tripped) begin
      if (u_mon.edges == edges) error("not tripped after GATE_EN, yet no gate edge");
      $display("  the stage runs with loss_of_sync set and nothing latched (%0d gate edges)", u_mon.edges - edges);
    end else begin
      $display("  FLT_LOS latched again after GATE_EN");
    end

    los_reset(1, "loss of sync with GATE_EN 1");
    los_expect_trip(1, "GATE_EN 1");
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Bring the stage up once and run one case. Each case runs in its own
  // process, which keeps the simulator from expanding it into the caller.
  int prot_case_id = 0;

  initial
    forever begin
      while (prot_case_id != 1) @(handshake);
      case_prot_sources();
      prot_case_id = 0;
      handshake++;
    end

  initial
    forever begin
      while (prot_case_id != 2) @(handshake);
      case_prot_commit();
      prot_case_id = 0;
      handshake++;
    end

  initial
    forever begin
      while (prot_case_id != 3) @(handshake);
      case_prot_loop();
      prot_case_id = 0;
      handshake++;
    end

  initial
    forever begin
      while (prot_case_id != 4) @(handshake);
      case_rec();
      prot_case_id = 0;
      handshake++;
    end

  initial
    forever begin
      while (prot_case_id != 5) @(handshake);
      case_prot_los();
      prot_case_id = 0;
      handshake++;
    end

  // Reset, answer the first access, turn the grid to the angle the PLL
  // starts from and enable the gates without waiting for lock.
  task automatic prot_bring_up();
    logic [31:0] data;
    logic err;
    pulse_reset(20);
    apb_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
    wait_frames(1);
    u_plant.set_grid_angle(2.0 * PI * u_plant.grid_freq * (6.0 * frame_osr() + 16.0) * T_CLK_NS *
                           1.0e-9);

    // take the current references from the cc bank where imb_outer exists
    host_try(1'b1, OUTER_CFG_BASE, 32'h1, data, err);
    apb_write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h4);
    wait_reset_hold();
    write_gates(1);
    wait_frames(2);
    expect_running("bring-up");
  endtask

  task automatic case_prot(string name);
    u_plant.dc_stiff = 1;
    if (name == "prot_los") begin
      prot_case_id = 5;
      handshake++;
      while (prot_case_id != 0) @(handshake);
      return;
    end
    prot_bring_up();
    if (name != "rec") require_prot();
    case (name)
      "prot_sources": prot_case_id = 1;
      "prot_commit": prot_case_id = 2;
      "prot_loop": prot_case_id = 3;
      "rec": prot_case_id = 4;
      default: fail($sformatf("unknown case %s", name));
    endcase
    handshake++;
    while (prot_case_id != 0) @(handshake);
  endtask
