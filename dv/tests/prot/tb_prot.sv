// Protection unit testbench
module tb_prot;

  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_tb_pkg::wall_seconds;

  localparam logic [N_GATE-1:0] OUTER = 12'h999;
  localparam int NF = 8;

  logic clk = 0;
  always #5 clk = ~clk;

  // stimulus
  logic rst_n = 0;
  prot_cfg_t cfg;
  prot_cfg_t cfg_next;
  pwm_cfg_t pwm_cfg;
  logic bit_push = 0;
  logic [N_CH-1:0] bits;
  logic [5:0] desat_pin = '0;
  logic ext_trip_n = 1;
  logic loop_en = 0;
  logic gate_en = 0;
  logic sd_clk_missing = 0;
  logic [N_CH-1:0] stuck = '0;
  logic [N_CH-1:0] sat = '0;
  logic tb_interlock = 0;
  logic interlock_req = 0;
  logic shadow_p_req = 0;
  logic [4:0] evt = '0;
  logic clear = 0;
  logic shadow_wr = 0;
  shadow_t shadow = '0;
  real x[NF];

  // unit outputs
  prot_stat_t stat;
  pwm_stat_t pwm_stat;
  logic [N_GATE-1:0] gate;
  logic [5:0] desat_s;
  logic trip_n_pin;
  logic trip_n_s;
  logic run;
  logic interlock;
  logic pwm_interlock;
  logic trip_out;
  logic gate_block;
  logic tripped;
  logic fault_evt;
  logic clear_refused_evt;

  longint cycle = 0;
  int seed = 1;
  int clocks = 200000;
  int spacing_min = 4;
  int spacing_max = 4;
  int loop_delay = 3;

  // the unit leaves reset in the longest settling time
  localparam int RESET_HOLD = 65535;
  string test_case = "random";
  int errors = 0;
  logic compare = 0;
  real wall_start;

  always @(posedge clk) cycle++;

  // stop a run that hangs, so a fault that stalls the case fails in bounded time
  longint max_clocks = 4_000_000;

  always @(posedge clk) begin
    if (cycle == max_clocks) begin
      $display("tb_prot: cycle watchdog after %0d clocks", cycle);
      $display("TEST FAILED");
      $fatal(1, "cycle watchdog");
    end
  end

  // configuration writes land at a clock edge, as from the register block
  always @(posedge clk) cfg <= cfg_next;

  // trip bus: another stage pulls it low through ext_trip_n, and this
  // stage's own o_trip comes back after the board delay when looped
  logic [127:0] trip_delay_r = '0;
  always @(posedge clk) trip_delay_r <= {trip_delay_r[126:0], trip_out};
  assign trip_n_pin = ext_trip_n && !(loop_en && trip_delay_r[loop_delay-1]);

  imb_cdc_sync #(
      .WIDTH(7)
  ) u_pin_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    ({desat_pin, trip_n_pin}),
      .o_q    ({desat_s, trip_n_s})
  );

  // modulators of channels 3 to 10, clocked once after every capture
  logic mod_clk = 0;
  logic push_d = 0;
  logic [NF-1:0] mod_bit;
  always @(posedge clk) push_d <= bit_push;
  always @(negedge clk) mod_clk <= push_d;

  for (genvar c = 0; c < NF; c++) begin : g_mod
    imb_tb_sdm_model u_mod (
        .i_clk_mod(mod_clk),
        .i_x      (x[c]),
        .o_bit    (mod_bit[c])
    );
  end

  logic [2:0] noise = '0;
  always @(posedge clk) noise <= 3'($urandom);
  assign bits = {noise[0], mod_bit[7:4], mod_bit[3:0], noise[2:1], noise[0]};

  // captures with a programmable spacing
  int push_wait = 0;
  always @(posedge clk) begin
    if (push_wait <= 1) begin
      bit_push  <= 1'b1;
      push_wait <= spacing_min + int'($urandom_range(0, spacing_max - spacing_min));
    end else begin
      bit_push  <= 1'b0;
      push_wait <= push_wait - 1;
    end
  end

  assign run = gate_en && !gate_block;
  assign interlock = pwm_interlock || tb_interlock;

  imb_prot u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .o_stat             (stat),
      .i_bit_push         (bit_push),
      .i_bits             (bits),
      .i_gate             (gate),
      .i_desat_s          (desat_s),
      .i_trip_n_s         (trip_n_s),
      .i_run              (run),
      .i_sd_clk_missing   (sd_clk_missing),
      .i_stuck            (stuck),
      .i_sat              (sat),
      .i_interlock        (interlock),
      .i_overrun_evt      (evt[0]),
      .i_watchdog_evt     (evt[1]),
      .i_los_evt          (evt[2]),
      .i_sup_trip_evt     (evt[3]),
      .i_host_trip        (evt[4]),
      .i_clear            (clear),
      .o_trip             (trip_out),
      .o_gate_block       (gate_block),
      .o_tripped          (tripped),
      .o_fault_evt        (fault_evt),
      .o_clear_refused_evt(clear_refused_evt)
  );

  logic pwm_sync;
  logic pwm_apex;
  logic pwm_apex_peak;
  cnt_t pwm_to_apex;
  cnt_t pwm_carrier;
  cnt_t pwm_t_half;
  logic pwm_gates_off;

  imb_pwm u_pwm (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (pwm_cfg),
      .i_gate_en  (gate_en),
      .i_trip     (gate_block),
      .i_clear    (clear),
      .i_shadow_wr(shadow_wr),
      .i_shadow   (shadow),
      .i_sync_s   (1'b0),
      .o_sync     (pwm_sync),
      .o_gate     (gate),
      .o_apex     (pwm_apex),
      .o_apex_peak(pwm_apex_peak),
      .o_to_apex  (pwm_to_apex),
      .o_carrier  (pwm_carrier),
      .o_t_half   (pwm_t_half),
      .o_gates_off(pwm_gates_off),
      .o_interlock(pwm_interlock),
      .o_stat     (pwm_stat)
  );


  prot_ref u_ref (
      .i_clk              (clk),
      .i_enable           (compare),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_bit_push         (bit_push),
      .i_bits             (bits),
      .i_gate             (gate),
      .i_desat_s          (desat_s),
      .i_trip_n_s         (trip_n_s),
      .i_gate_en          (gate_en),
      .i_sd_clk_missing   (sd_clk_missing),
      .i_stuck            (stuck),
      .i_sat              (sat),
      .i_interlock        (interlock),
      .i_overrun_evt      (evt[0]),
      .i_watchdog_evt     (evt[1]),
      .i_los_evt          (evt[2]),
      .i_sup_trip_evt     (evt[3]),
      .i_host_trip        (evt[4]),
      .i_clear            (clear),
      .i_stat             (stat),
      .i_trip             (trip_out),
      .i_gate_block       (gate_block),
      .i_tripped          (tripped),
      .i_fault_evt        (fault_evt),
      .i_clear_refused_evt(clear_refused_evt),
      .i_filt_valid       (u_dut.filt_valid),
      .i_filt_group       (u_dut.filt_group),
      .i_filt_value       (u_dut.filt_value)
  );

  // the interlock error of the gate stage clears with the host clear
  always @(posedge clk) begin
    if (clear) tb_interlock <= 1'b0;
    else if (interlock_req) tb_interlock <= 1'b1;
  end

  // random compare sets while the gates run
  logic shadow_auto = 0;
  int   shadow_period = 300;
  int   shadow_count = 0;
  always @(posedge clk) begin
    shadow_wr <= 1'b0;
    if (shadow_p_req) begin
      shadow_wr <= 1'b1;
      shadow.cmp <= {N_PH{16'hFFFF}};
      shadow.upper <= '1;
    end else if (shadow_auto) begin
      if (shadow_count >= shadow_period) begin
        shadow_count <= 0;
        shadow_wr <= 1'b1;
        for (int p = 0; p < N_PH; p++) begin
          shadow.cmp[p]   <= cnt_t'($urandom_range(0, 600));
          shadow.upper[p] <= 1'($urandom);
        end
      end else begin
        shadow_count <= shadow_count + 1;
      end
    end
  end

  // trip latency from the block to the outer gates
  int   block_latency_max = 0;
  int   block_trips = 0;
  int   block_age = -1;
  logic block_prev = 0;
  always @(negedge clk) begin
    if (!rst_n) begin
      block_age <= -1;
    end else if (gate_block && !block_prev && (gate & OUTER) != '0) begin
      block_age <= 0;
      block_trips++;
    end else if (block_age >= 0) begin
      if ((gate & OUTER) == '0) begin
        if (block_age + 1 > block_latency_max) block_latency_max = block_age + 1;
        block_age <= -1;
      end else begin
        block_age <= block_age + 1;
      end
    end
    block_prev <= gate_block;
  end

  // helpers
  function automatic void error(string msg);
    errors++;
    $display("ERROR %0t clock %0d: %s", $time, cycle, msg);
  endfunction

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic pulse_event(int k);
    @(posedge clk);
    evt[k] <= 1'b1;
    @(posedge clk);
    evt[k] <= 1'b0;
  endtask

  task automatic host_clear();
    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
  endtask

  task automatic do_reset(int n);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_settled();
    while (gate_block && !tripped) @(posedge clk);
    @(posedge clk);
    #1;
  endtask

  task automatic expect_latched(int code, string label);
    @(negedge clk);
    if (!stat.latched[code]) error($sformatf("%s: source %0d not latched", label, code));
  endtask

  task automatic clear_all(string label);
    host_clear();
    @(negedge clk);
    if (tripped) error($sformatf("%s: clear not accepted, latched %h", label, stat.latched));
    wait_settled();
  endtask

  function automatic void default_cfg();
    cfg_next = prot_cfg_t'(PROT_CFG_RESET);
    cfg = cfg_next;
    pwm_cfg = '0;
    pwm_cfg.t_half = 15'd512;
    pwm_cfg.dead_time = 8'd8;
    pwm_cfg.min_pulse = 16'd0;
    pwm_cfg.sync_limit = 8'd0;
  endfunction

  // filters against the independent model across every decimation
  task automatic run_filter();
    int shifts[8] = '{5, 3, 4, 6, 2, 7, 0, 5};
    int block;
    spacing_min = 2;
    spacing_max = 5;
    cfg_next.oc_hi = 16'sd1200;
    cfg_next.oc_lo = -16'sd1500;
    cfg_next.dc_ov = 16'sd2500;
    cfg_next.dc_uv = 16'sd1000;
    cfg_next.hyst = 15'd200;
    block = clocks / 8;
    for (int k = 0; k < 8; k++) begin
      cfg_next.shift = 3'(shifts[k]);
      $display("  shift %0d for %0d clocks", shifts[k], block);
      for (int n = 0; n < block; n += 50) begin
        for (int c = 0; c < NF; c++) begin
          x[c] = 0.8 * $sin(6.2832 * (real'(cycle) / real'(3000 + 700 * c)) + real'(c));
        end
        wait_clocks(50);
        if (tripped && ($urandom_range(0, 99) == 0)) host_clear();
      end
    end
    // values land exactly on the thresholds at R = 8, where every value is a
    // multiple of 64
    $display("  thresholds on the value grid for %0d clocks", block);
    cfg_next.shift = 3'd3;
    cfg_next.oc_hi = 16'sd512;
    cfg_next.oc_lo = -16'sd512;
    cfg_next.dc_ov = 16'sd512;
    cfg_next.dc_uv = 16'sd960;
    cfg_next.hyst  = 15'd64;
    for (int c = 0; c < NF; c++) x[c] = (c % 2 == 0) ? 0.125 : -0.125;
    x[6] = 0.125;
    x[7] = 0.125;
    wait_clocks(block);
    if (u_ref.values_checked < 1000) error("too few filter values compared");
    if (u_ref.restarts < 4) error("filter restarts not exercised");
    if (u_ref.cmp_changes < 20) error("comparators hardly changed");
  endtask

  // every source on its code, refusal, enables and priority
  task automatic run_sources();
    int code;
    cfg_next.desat_glitch = 8'd3;
    cfg_next.trip_glitch = 8'd3;
    cfg_next.settle = 16'd20;
    foreach (x[c]) x[c] = 0.0;
    wait_clocks(200);

    // interlock: a level that never refuses a clear
    @(posedge clk) interlock_req <= 1'b1;
    @(posedge clk) interlock_req <= 1'b0;
    wait_clocks(1);
    expect_latched(FLT_INTERLOCK, "interlock");
    if (stat.first != FLT_INTERLOCK || !trip_out) error("interlock: first or o_trip wrong");
    clear_all("interlock");
    $display("  interlock latched, cleared");

    // desat, refused while held
    @(posedge clk) desat_pin[3] <= 1'b1;
    wait_clocks(8);
    expect_latched(FLT_DESAT, "desat");
    host_clear();
    @(negedge clk);
    if (!stat.clear_refused || !tripped) error("desat: clear not refused");
    @(posedge clk) desat_pin[3] <= 1'b0;
    wait_clocks(4);
    clear_all("desat");
    $display("  desat latched, clear refused while held, cleared");

    // over-current on each current channel
    cfg_next.oc_hi = 16'sd1000;
    cfg_next.oc_lo = -16'sd1000;
    for (int c = 0; c < 6; c++) begin
      x[c] = (c % 2 == 0) ? 0.5 : -0.5;
      wait_clocks(400);
      expect_latched(FLT_OC, $sformatf("over-current channel %0d", c + 3));
      if (!stat.oc[c]) error($sformatf("comparator of channel %0d not set", c + 3));
      host_clear();
      @(negedge clk);
      if (!stat.clear_refused) error("over-current: clear not refused");
      x[c] = 0.0;
      wait_clocks(400);
      clear_all("over-current");
    end
    cfg_next.oc_hi = 16'sh7FFF;
    cfg_next.oc_lo = 16'sh8000;
    $display("  over-current on channels 3 to 8, clear refused while high");

    // over-voltage of each half-link
    cfg_next.dc_ov = 16'sd1500;
    for (int h = 0; h < 2; h++) begin
      x[6+h] = 0.6;
      wait_clocks(400);
      expect_latched(FLT_DC_OV, "over-voltage");
      x[6+h] = 0.0;
      wait_clocks(400);
      clear_all("over-voltage");
    end
    $display("  over-voltage on channels 9 and 10");
    cfg_next.dc_ov = 16'sh7FFF;

    // trip input, never refusing, sampled again after the settling time
    @(posedge clk) ext_trip_n <= 1'b0;
    wait_clocks(8);
    expect_latched(FLT_TRIP_IN, "trip input");
    if (trip_out) error("trip input drives o_trip");
    host_clear();
    @(negedge clk);
    if (tripped) error("trip input refused a clear");
    wait_clocks(int'(cfg_next.settle) + 2);
    if (!stat.latched[FLT_TRIP_IN]) error("held trip input not sampled again");
    @(posedge clk) ext_trip_n <= 1'b1;
    wait_clocks(6);
    clear_all("trip input");
    $display("  trip input: clear accepted, sampled again after the settling time");

    // measurement flags, the spare channel excluded
    @(posedge clk) begin
      stuck[11] <= 1'b1;
      sat[11]   <= 1'b1;
    end
    wait_clocks(5);
    if (tripped) error("spare channel flags tripped the stage");
    @(posedge clk) begin
      stuck[11] <= 1'b0;
      sat[11] <= 1'b0;
      sd_clk_missing <= 1'b1;
    end
    wait_clocks(1);
    expect_latched(FLT_SD_CLK, "modulator clock");
    @(posedge clk) begin
      sd_clk_missing <= 1'b0;
      stuck[4] <= 1'b1;
    end
    wait_clocks(1);
    expect_latched(FLT_STUCK, "stuck");
    @(posedge clk) begin
      stuck[4] <= 1'b0;
      sat[10]  <= 1'b1;
    end
    wait_clocks(1);
    expect_latched(FLT_SAT, "saturation");
    host_clear();
    @(negedge clk);
    if (!stat.clear_refused) error("saturation: clear not refused");
    if (stat.first != FLT_SD_CLK)
      error($sformatf("first is %0d, not the modulator clock", stat.first));
    @(posedge clk) sat[10] <= 1'b0;
    clear_all("measurement flags");
    $display("  modulator clock, stuck and saturation, spare channel ignored");

    // under-voltage counts only while running
    cfg_next.dc_uv = 16'sd1200;
    x[6] = 0.1;
    x[7] = 0.1;
    wait_clocks(400);
    if (tripped) error("under-voltage tripped while stopped");
    if (!stat.uv) error("under-voltage comparator not set");
    @(posedge clk) gate_en <= 1'b1;
    wait_clocks(1);
    expect_latched(FLT_DC_UV, "under-voltage");
    clear_all("under-voltage while stopped by the trip");
    wait_clocks(2);
    if (!stat.latched[FLT_DC_UV])
      error("under-voltage did not latch again after the settling time");
    x[6] = 0.4;
    x[7] = 0.4;
    wait_clocks(400);
    @(posedge clk) gate_en <= 1'b0;
    clear_all("under-voltage");
    $display("  under-voltage only while running");
    cfg_next.dc_uv = 16'sh8000;

    // events
    for (int k = 0; k < 5; k++) begin
      code = int'(FLT_OVERRUN) + k;
      pulse_event(k);
      expect_latched(code, $sformatf("event %0d", code));
      if (stat.first != fault_e'(code)) error($sformatf("first is %0d, not %0d", stat.first, code));
      clear_all("event");
    end
    $display("  five events on their codes");

    // disabled sources neither latch nor show
    cfg_next.en[FLT_HOST]  = 1'b0;
    cfg_next.en[FLT_DESAT] = 1'b0;
    pulse_event(4);
    @(posedge clk) desat_pin[0] <= 1'b1;
    wait_clocks(10);
    @(negedge clk);
    if (tripped || stat.active != '0) error("disabled sources latched or shown");
    host_clear();
    @(negedge clk);
    if (stat.clear_refused) error("disabled desat refused a clear");
    @(posedge clk) desat_pin[0] <= 1'b0;
    wait_clocks(10);
    cfg_next.en = '1;
    wait_clocks(30);

    // several sources in one clock: lowest code first
    @(posedge clk) evt <= 5'b10101;
    @(posedge clk) evt <= '0;
    @(negedge clk);
    if (stat.first != FLT_OVERRUN || stat.latched != 14'h2A00)
      error($sformatf("priority: first %0d latched %h", stat.first, stat.latched));
    clear_all("priority");
    $display("  disabled sources ignored, lowest code first");

    // a clear and a host trip in one write
    @(posedge clk) begin
      clear  <= 1'b1;
      evt[4] <= 1'b1;
    end
    @(posedge clk) begin
      clear  <= 1'b0;
      evt[4] <= 1'b0;
    end
    @(negedge clk);
    if (!tripped || stat.first != FLT_HOST) error("host trip in the clear clock was lost");
    clear_all("clear with host trip");
    $display("  host trip in the clear clock latched");
  endtask

  // looped trip bus and another stage on it
  task automatic run_trip_bus();
    longint t_clear;
    int s;
    cfg_next.desat_glitch = 8'd4;
    cfg_next.trip_glitch = 8'd4;
    cfg_next.settle = 16'd40;
    s = 40;
    loop_en = 1;
    wait_clocks(200);

    // own fault, echo on the bus, release, clear
    @(posedge clk) desat_pin[1] <= 1'b1;
    wait_clocks(30);
    if (!stat.latched[FLT_DESAT] || !stat.latched[FLT_TRIP_IN]) error("loop: echo not seen");
    @(posedge clk) desat_pin[1] <= 1'b0;
    wait_clocks(10);
    host_clear();
    t_clear = cycle;
    @(negedge clk);
    if (tripped || trip_out) error("loop: clear not accepted or o_trip still high");
    for (int k = 1; k <= s + 3; k++) begin
      @(negedge clk);
      if (k < s && !gate_block)
        error($sformatf("loop: gate block low %0d clocks after the clear", k));
      if (k >= s && (tripped || gate_block))
        error($sformatf("loop: still blocked %0d clocks after the clear", k + 1));
    end
    $display("  looped bus: clear accepted, gates released %0d clocks later", s + 1);

    // another stage holds the bus through the clear
    @(posedge clk) ext_trip_n <= 1'b0;
    wait_clocks(20);
    host_clear();
    for (int k = 1; k <= s + 5; k++) begin
      @(negedge clk);
      if (!gate_block) error($sformatf("held bus: gate block gap %0d clocks after the clear", k));
      if (k <= s && tripped) error($sformatf("held bus: latched %0d clocks after the clear", k));
      if (k == s + 1 && !stat.latched[FLT_TRIP_IN])
        error("held bus: no trip after the settling time");
      if (trip_out) error("held bus: o_trip driven by the trip input");
    end
    $display("  held bus: tripped again %0d clocks after the clear, no gap", s + 1);
    @(posedge clk) ext_trip_n <= 1'b1;
    wait_clocks(10);
    clear_all("held bus");

    // a settling time shorter than the loop trips on the echo
    cfg_next.settle = 16'd2;
    pulse_event(4);
    wait_clocks(20);
    host_clear();
    wait_clocks(20);
    if (!stat.latched[FLT_TRIP_IN]) error("short settling: echo did not trip");
    $display("  short settling time: tripped on the echo as specified");
    cfg_next.settle = 16'd40;
    clear_all("short settling");
    loop_en = 0;
  endtask

  // blanking against real gate edges, and hysteresis
  task automatic run_blank();
    int value;
    int held;
    int sets;
    int releases;
    bit was_set;
    bit value_seen;
    bit state_known;
    cfg_next.en[FLT_OC] = 1'b0;
    cfg_next.en[FLT_DESAT] = 1'b0;
    cfg_next.shift = 3'd3;
    cfg_next.oc_hi = 16'sd800;
    cfg_next.oc_lo = -16'sd800;
    cfg_next.hyst = 15'd150;
    cfg_next.desat_glitch = 8'd2;
    shadow_auto = 1;
    shadow_period = 150;
    wait_clocks(300);
    host_clear();
    @(posedge clk) gate_en <= 1'b1;
    for (int n = 0; n < clocks; n += 40) begin
      for (int c = 0; c < 6; c++) begin
        x[c] = 0.3 * $sin(6.2832 * (real'(cycle) / real'(1500 + 300 * c)));
      end
      if ($urandom_range(0, 49) == 0) cfg_next.oc_blank = 10'($urandom_range(0, 300));
      if ($urandom_range(0, 49) == 0) cfg_next.desat_blank = 8'($urandom_range(0, 120));
      desat_pin <= 6'($urandom) & 6'($urandom);
      wait_clocks(40);
    end
    @(posedge clk) gate_en <= 1'b0;
    desat_pin <= '0;
    shadow_auto = 0;
    if (u_ref.values_blanked < 20) error("too few blanked values");
    if (u_ref.desat_ignored < 20) error("too few ignored desat clocks");
    $display("  %0d values blanked, %0d desat clocks ignored", u_ref.values_blanked,
             u_ref.desat_ignored);

    // slow ramp through the window with no edges
    cfg_next.oc_blank = '0;
    cfg_next.shift = 3'd5;
    cfg_next.oc_hi = 16'sd1500;
    cfg_next.hyst = 15'd300;
    held = 0;
    sets = 0;
    releases = 0;
    for (int k = 0; k <= 24000; k++) begin
      x[0] = 0.45 * real'(k <= 12000 ? k : 24000 - k) / 12000.0;
      @(negedge clk);
      if (state_known && value_seen) begin
        if (!was_set && stat.oc[0]) begin
          sets++;
          if (value <= 1500) error($sformatf("hysteresis: set by %0d", value));
        end
        if (was_set && !stat.oc[0]) begin
          releases++;
          if (value > 1200) error($sformatf("hysteresis: released by %0d", value));
        end
        if (was_set && stat.oc[0] && value > 1200 && value <= 1500) held++;
      end
      value_seen = u_dut.filt_valid && !u_dut.filt_group;
      value = int'(signed'(u_dut.filt_value[0]));
      was_set = stat.oc[0];
      state_known = 1;
    end
    if (sets == 0 || releases == 0 || held == 0)
      error($sformatf(
            "hysteresis not exercised: %0d sets, %0d releases, %0d held", sets, releases, held));
    $display(
        "  hysteresis: %0d sets above 1500, %0d releases at or below 1200, %0d values held in the band",
        sets, releases, held);
    x[0] = 0.0;
    cfg_next = prot_cfg_t'(PROT_CFG_RESET);
  endtask

  // deglitch counts from the pins and the pin-to-gate latency
  task automatic run_deglitch();
    int n;
    int latency;
    n = 6;
    cfg_next.desat_glitch = 8'(n);
    cfg_next.trip_glitch = 8'(n);
    cfg_next.settle = 16'd16;
    wait_clocks(200);
    for (int len = 1; len <= n + 3; len++) begin
      @(posedge clk) desat_pin[5] <= 1'b1;
      wait_clocks(len);
      desat_pin[5] <= 1'b0;
      wait_clocks(8);
      @(negedge clk);
      if ((len > n) != stat.latched[FLT_DESAT])
        error($sformatf("desat pulse of %0d clocks: latched %0d", len, stat.latched[FLT_DESAT]));
      if (tripped) clear_all("desat pulse");
      @(posedge clk) ext_trip_n <= 1'b0;
      wait_clocks(len);
      ext_trip_n <= 1'b1;
      wait_clocks(8);
      @(negedge clk);
      if ((len > n) != stat.latched[FLT_TRIP_IN])
        error($sformatf("trip pulse of %0d clocks: latched %0d", len, stat.latched[FLT_TRIP_IN]));
      if (tripped) clear_all("trip pulse");
    end
    $display("  deglitch %0d: pulses up to %0d clocks ignored, %0d clocks latched", n, n, n + 1);

    // every leg in P, then a desat pin
    cfg_next.desat_blank = '0;
    @(posedge clk) shadow_p_req <= 1'b1;
    @(posedge clk) shadow_p_req <= 1'b0;
    gate_en <= 1'b1;
    wait_clocks(3000);
    if ((gate & OUTER) != 12'h888) error($sformatf("legs not in P, gates %h", gate));
    @(posedge clk) desat_pin[2] <= 1'b1;
    latency = 0;
    @(negedge clk);
    while ((gate & OUTER) != '0) begin
      @(negedge clk);
      latency++;
    end
    $display("  desat pin to outer gates low: %0d clocks (deglitch %0d)", latency, n);
    if (latency != n + 5) error($sformatf("pin-to-gate latency %0d, expected %0d", latency, n + 5));
    if (latency > 16) error("pin-to-gate latency above 16");
    @(posedge clk) desat_pin[2] <= 1'b0;
    gate_en <= 1'b0;
    wait_clocks(400);
    clear_all("latency");
  endtask

  // resets in mid-trip and in the settling time
  task automatic run_reset();
    cfg_next.desat_glitch = 8'd3;
    cfg_next.trip_glitch = 8'd3;
    cfg_next.settle = 16'd100;
    wait_clocks(200);

    // held desat across a reset
    @(posedge clk) desat_pin[4] <= 1'b1;
    wait_clocks(12);
    do_reset(3);
    @(negedge clk);
    if (trip_out || tripped || !stat.settling) error("reset: latch or o_trip survived the reset");
    wait_clocks(8);
    if (!stat.latched[FLT_DESAT]) error("reset: held desat did not latch again");
    @(posedge clk) desat_pin[4] <= 1'b0;
    wait_clocks(5);
    clear_all("reset desat");
    $display("  held desat latched again after a reset");

    // reset during the settling time starts the longest settling time
    pulse_event(4);
    wait_clocks(5);
    host_clear();
    wait_clocks(30);
    do_reset(1);
    for (int k = 1; k <= RESET_HOLD + 2; k++) begin
      @(negedge clk);
      if ((k <= RESET_HOLD) != stat.settling)
        error($sformatf("reset in settling: clock %0d settling %0d", k, stat.settling));
    end

    // a bus held across a reset is sampled at the end of the settling time
    @(posedge clk) ext_trip_n <= 1'b0;
    wait_clocks(10);
    do_reset(2);
    for (int k = 1; k <= RESET_HOLD + 2; k++) begin
      @(negedge clk);
      if (k < RESET_HOLD && tripped)
        error($sformatf("reset with held bus: latched %0d clocks after", k));
      if (!gate_block) error("reset with held bus: gate block gap");
    end
    if (!stat.latched[FLT_TRIP_IN]) error("reset with held bus: no trip after the settling time");
    @(posedge clk) ext_trip_n <= 1'b1;
    wait_clocks(10);
    clear_all("reset held bus");
    $display("  settling time of %0d clocks after a reset, held bus sampled at its end",
             RESET_HOLD);

    // Reset while tripped on a bus whose loop takes 80 clocks, with SETTLE
    // at 200. The echo of the released o_trip must not latch.
    cfg_next.settle = 16'd200;
    loop_delay = 80;
    loop_en = 1;
    wait_clocks(200);
    pulse_event(4);
    wait_clocks(120);
    if (!trip_out || !stat.latched[FLT_TRIP_IN]) error("80-clock loop: no echo before the reset");
    do_reset(3);
    for (int k = 1; k <= RESET_HOLD + 2; k++) begin
      @(negedge clk);
      if (tripped) error($sformatf("80-clock loop: latched %0d clocks after the reset", k));
      if (trip_out) error("80-clock loop: o_trip high after the reset");
      if ((k <= RESET_HOLD) != gate_block)
        error($sformatf("80-clock loop: gate block %0d in clock %0d", gate_block, k));
      if (tripped || trip_out) break;
    end
    loop_en = 0;
    loop_delay = 3;
    $display("  80-clock loop: no latch on the echo of the reset o_trip");

    // one-clock resets at random points of a busy run
    for (int k = 0; k < 20; k++) begin
      pulse_event(k % 5);
      wait_clocks($urandom_range(1, 80));
      if ($urandom_range(0, 1)) host_clear();
      wait_clocks($urandom_range(0, 80));
      do_reset($urandom_range(1, 4));
      wait_clocks(70);
    end
  endtask

  // everything at random, in episodes that start released and cleared
  task automatic random_cfg();
    bit active_thresholds;
    active_thresholds = $urandom_range(0, 1);
    cfg_next.en = 14'($urandom) | 14'($urandom) | 14'($urandom);
    cfg_next.oc_hi = active_thresholds ? 16'($urandom_range(1500, 3500)) : 16'sh7FFF;
    cfg_next.oc_lo = active_thresholds ? 16'(-int'($urandom_range(1500, 3500))) : 16'sh8000;
    cfg_next.dc_ov = active_thresholds ? 16'($urandom_range(2000, 3800)) : 16'sh7FFF;
    cfg_next.dc_uv = active_thresholds ? 16'($urandom_range(0, 1500)) : 16'sh8000;
    cfg_next.hyst = 15'($urandom_range(0, 400));
    cfg_next.oc_blank = 10'($urandom);
    cfg_next.desat_blank = 8'($urandom);
    cfg_next.desat_glitch = 8'($urandom_range(0, 12));
    cfg_next.trip_glitch = 8'($urandom_range(0, 12));
    cfg_next.settle = 16'($urandom_range(0, 80));
    cfg_next.shift = 3'($urandom);
    loop_delay = $urandom_range(1, 6);
  endtask

  task automatic run_random();
    int  length;
    real amplitude;
    spacing_min = 2;
    spacing_max = 5;
    shadow_auto = 1;
    shadow_period = 200;
    loop_en = 1;
    while (cycle < longint'(clocks)) begin
      random_cfg();
      amplitude = real'($urandom_range(0, 85)) / 100.0;
      @(posedge clk) begin
        desat_pin <= '0;
        ext_trip_n <= 1'b1;
        sd_clk_missing <= 1'b0;
        stuck <= '0;
        sat <= '0;
        gate_en <= 1'b1;
      end
      wait_clocks(100);
      host_clear();
      length = $urandom_range(500, 4000);
      for (int n = 0; n < length; n++) begin
        @(posedge clk);
        evt <= '0;
        clear <= 1'b0;
        interlock_req <= 1'b0;
        if ($urandom_range(0, 1500) == 0) evt[$urandom_range(0, 4)] <= 1'b1;
        if ($urandom_range(0, 400) == 0) clear <= 1'b1;
        if ($urandom_range(0, 300) == 0) desat_pin[$urandom_range(0, 5)] <= 1'($urandom);
        if ($urandom_range(0, 800) == 0) ext_trip_n <= 1'($urandom_range(0, 3) != 0);
        if ($urandom_range(0, 3000) == 0) sd_clk_missing <= 1'($urandom_range(0, 3) == 0);
        if ($urandom_range(0, 3000) == 0) stuck <= 12'($urandom) & 12'($urandom) & 12'($urandom);
        if ($urandom_range(0, 3000) == 0) sat <= 12'($urandom) & 12'($urandom) & 12'($urandom);
        if ($urandom_range(0, 3000) == 0) interlock_req <= 1'b1;
        if ($urandom_range(0, 2000) == 0) gate_en <= 1'($urandom);
        if ($urandom_range(0, 2000) == 0) random_cfg();
        if ($urandom_range(0, 400000) == 0) do_reset($urandom_range(1, 5));
        if (n % 20 == 0) begin
          for (int c = 0; c < NF; c++) begin
            x[c] = amplitude * $sin(6.2832 * real'(cycle) / real'(2000 + 500 * c) + real'(c));
          end
        end
      end
      @(posedge clk) begin
        evt <= '0;
        clear <= 1'b0;
        interlock_req <= 1'b0;
      end
    end
    shadow_auto = 0;
    loop_en = 0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("clocks=%d", clocks));
    void'($value$plusargs("max_clocks=%d", max_clocks));
    void'($value$plusargs("case=%s", test_case));
    void'($urandom(seed));
    wall_start = wall_seconds();
    $display("tb_prot: case %s, seed %0d", test_case, seed);
    foreach (x[c]) x[c] = 0.0;
    default_cfg();

    do_reset(4);
    compare = 1;
    wait_clocks(RESET_HOLD + 100);

    case (test_case)
      "filter": run_filter();
      "sources": run_sources();
      "trip_bus": run_trip_bus();
      "blank": run_blank();
      "deglitch": run_deglitch();
      "reset": run_reset();
      "random": run_random();
      default: error($sformatf("unknown case %s", test_case));
    endcase
    wait_clocks(50);

    $display("tb_prot: %0d clocks, %0d filter values compared (range %0d to %0d), %0d restarts",
             cycle, u_ref.values_checked, u_ref.value_min, u_ref.value_max, u_ref.restarts);
    $display("tb_prot: %0d latches, %0d clears accepted, %0d refused, %0d comparator changes",
             u_ref.latches, u_ref.clears_accepted, u_ref.clears_refused, u_ref.cmp_changes);
    $display("tb_prot: block to outer gates low at most %0d clocks over %0d trips with a gate high",
             block_latency_max, block_trips);
    if (block_latency_max > 2) error("outer gates low later than two clocks after the block");
    $display("tb_prot: %.1f s wall", wall_seconds() - wall_start);
    if (errors == 0 && u_ref.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d testbench errors, %0d model mismatches", errors, u_ref.errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
