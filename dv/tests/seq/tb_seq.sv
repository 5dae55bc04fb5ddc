// Sequencer testbench
module tb_seq;
  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;

  localparam int unsigned MAX_CLOCKS = 2_000_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned N_UNITS = 3;
  localparam int unsigned PERIOD = 800;
  localparam int unsigned FRAME_DELAY = 60;
  localparam int NONE = -1;

  typedef struct {
    bit apex;
    bit frame;
    int done_age[N_UNITS];
    int extra_done_age;
    int req_age;
    int req2_age;
    int clear_age;
    int apex_age;
    int period;
  } plan_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  seq_cfg_t cfg;
  logic apex = 1'b0;
  logic frame = 1'b0;
  logic [N_UNITS-1:0] done = '0;
  logic req = 1'b0;
  shadow_t shadow_in = '0;
  logic clear = 1'b0;

  logic shadow_wr;
  shadow_t shadow_out;
  logic [31:0] tick;
  logic [1:0] outer_phase;
  logic overrun_evt;
  logic watchdog_evt;
  logic fault;
  seq_stat_t stat;

  always #5 clk = ~clk;

  imb_seq u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_apex        (apex),
      .i_frame_valid (frame),
      .i_sync_done   (done[0]),
      .i_cc_done     (done[1]),
      .i_mod_done    (done[2]),
      .i_shadow_req  (req),
      .i_shadow      (shadow_in),
      .o_shadow_wr   (shadow_wr),
      .o_shadow      (shadow_out),
      .o_tick        (tick),
      .o_outer_phase (outer_phase),
      .i_clear       (clear),
      .o_overrun_evt (overrun_evt),
      .o_watchdog_evt(watchdog_evt),
      .o_fault       (fault),
      .o_stat        (stat)
  );

  seq_check u_check (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_apex       (apex),
      .i_frame_valid(frame),
      .i_done       (done),
      .i_shadow_req (req),
      .i_shadow_wr  (shadow_wr),
      .i_overrun_evt(overrun_evt)
  );

  // expected state, stepped mid-cycle
  int done_age[N_UNITS];
  bit model_valid = 1'b0;
  int m_age;
  bit m_in_tick;
  bit m_req_seen;
  bit m_tick_ovr;
  bit m_late_seen;
  bit m_apex_at_frame;
  int m_lat_last;
  int m_lat_max;
  int m_count;
  bit m_overrun;
  bit m_watchdog;
  bit m_late;
  bit m_unit[N_UNITS];
  bit m_frame_lost;
  bit m_apex_lost;
  bit m_ovr_evt;
  bit m_wd_evt;
  bit m_shadow_wr;
  shadow_t m_shadow;
  logic [31:0] m_tick;
  int m_apex_age;
  bit m_apex_armed;
  bit m_frame_wait;
  bit m_apex_wait;

  int unsigned errors = 0;
  int unsigned clocks = 0;
  int unsigned loads = 0;
  int unsigned overruns = 0;
  int unsigned watchdogs = 0;

  initial begin
    done_age[0] = SYNC_N_STEPS + 3;
    done_age[1] = CC_N_STEPS + 3;
    done_age[2] = MOD_N_STEPS + 3;
  end

  function automatic void model_reset();
    m_age        = 0;
    m_in_tick    = 1'b0;
    m_req_seen   = 1'b0;
    m_tick_ovr   = 1'b0;
    m_late_seen  = 1'b0;
    m_apex_at_frame = 1'b0;
    m_lat_last   = 0;
    m_lat_max    = 0;
    m_count      = 0;
    m_overrun    = 1'b0;
    m_watchdog   = 1'b0;
    m_late       = 1'b0;
    m_unit       = '{default: 1'b0};
    m_frame_lost = 1'b0;
    m_apex_lost  = 1'b0;
    m_ovr_evt    = 1'b0;
    m_wd_evt     = 1'b0;
    m_shadow_wr  = 1'b0;
    m_shadow     = '0;
    m_tick       = '0;
    m_apex_age   = 0;
    m_apex_armed = 1'b0;
    m_frame_wait = 1'b0;
    m_apex_wait  = 1'b0;
  endfunction

  task automatic report(input string what);
    errors++;
    $display("[seq] ERROR at clock %0d: %s", clocks, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  task automatic check_outputs();
    if (shadow_wr !== (m_shadow_wr && !apex))
      report($sformatf("o_shadow_wr %b, expected %b", shadow_wr, m_shadow_wr && !apex));
    if (shadow_out !== m_shadow) report("o_shadow differs");
    if (tick !== m_tick) report($sformatf("o_tick %0d, expected %0d", tick, m_tick));
    if (outer_phase !== m_tick[1:0]) report("o_outer_phase differs from tick mod 4");
    if (overrun_evt !== m_ovr_evt)
      report($sformatf("o_overrun_evt %b, expected %b", overrun_evt, m_ovr_evt));
    if (watchdog_evt !== m_wd_evt)
      report($sformatf("o_watchdog_evt %b, expected %b", watchdog_evt, m_wd_evt));
    if (fault !== (m_overrun || m_watchdog))
      report($sformatf("o_fault %b, expected %b", fault, m_overrun || m_watchdog));
    if (32'(stat.lat_last) != m_lat_last)
      report($sformatf("last latency %0d, expected %0d", stat.lat_last, m_lat_last));
    if (32'(stat.lat_max) != m_lat_max)
      report($sformatf("maximum latency %0d, expected %0d", stat.lat_max, m_lat_max));
    if (32'(stat.overrun_count) != m_count)
      report($sformatf("overrun count %0d, expected %0d", stat.overrun_count, m_count));
    if (stat.tick !== m_tick || stat.outer_phase !== m_tick[1:0]) report("stat tick differs");
    if (stat.overrun !== m_overrun || stat.watchdog !== m_watchdog || stat.fault !== fault)
      report("stat fault bits differ");
    if (stat.cause_late !== m_late || stat.cause_sync !== m_unit[0] || stat.cause_cc !== m_unit[1] ||
        stat.cause_mod !== m_unit[2])
      report($sformatf(
             "overrun causes %b%b%b%b, expected %b%b%b%b",
             stat.cause_late,
             stat.cause_sync,
             stat.cause_cc,
             stat.cause_mod,
             m_late,
             m_unit[0],
             m_unit[1],
             m_unit[2]
             ));
    if (stat.frame_lost !== m_frame_lost || stat.apex_lost !== m_apex_lost)
      report($sformatf(
             "watchdog causes %b%b, expected %b%b",
             stat.frame_lost,
             stat.apex_lost,
             m_frame_lost,
             m_apex_lost
             ));
  endtask

  always @(negedge clk) begin
    bit due;
    bit first_req;
    bit extra_req;
    bit late;
    bit unit_bad[N_UNITS];
    bit any_unit;
    bit ovr;
    bit load;
    bit frame_lost;
    bit apex_lost;
    int lat;

    clocks++;
    if (clocks > MAX_CLOCKS) begin
      $display("TEST FAILED");
      $fatal(1, "cycle watchdog expired");
    end
    if (!rst_n) begin
      model_reset();
      model_valid = 1'b1;
    end else if (model_valid) begin
      check_outputs();

      // tick checks use the state of the tick that is open in this clock
      any_unit = 1'b0;
      for (int u = 0; u < N_UNITS; u++) begin
        due = m_in_tick && m_age == done_age[u];
        unit_bad[u] = done[u] != due;
      end
      first_req = req && m_in_tick && !m_req_seen;
      extra_req = req && !first_req;
      if (extra_req) unit_bad[2] = 1'b1;
      for (int u = 0; u < N_UNITS; u++) any_unit |= unit_bad[u];
      late = m_in_tick && !m_late_seen && ((m_shadow_wr && apex) || (!m_req_seen &&
          (m_age >= int'(cfg.lat_limit) || frame || apex || m_apex_at_frame)));
      if (m_shadow_wr && !apex) loads++;
      ovr = late || any_unit;
      load = first_req && !ovr && !m_tick_ovr;
      lat = m_age + 1;

      frame_lost = m_frame_wait && cfg.frame_timeout != 0 && (m_apex_age > int'(cfg.frame_timeout) || (apex && !frame));
      apex_lost = m_apex_wait && cfg.apex_timeout != 0 && m_apex_age > int'(cfg.apex_timeout);

      // latency and outputs
      if (first_req) begin
        m_lat_last = lat;
        if (clear || lat > m_lat_max) m_lat_max = lat;
      end else if (clear) begin
        m_lat_max = 0;
      end
      m_shadow_wr = load;
      if (load) m_shadow = shadow_in;
      m_ovr_evt = ovr;
      if (ovr && !m_tick_ovr) begin
        if (m_count < 65535) m_count++;
        overruns++;
      end
      m_wd_evt = frame_lost || apex_lost;
      if (m_wd_evt) watchdogs++;
      m_overrun = ovr || (m_overrun && !clear);
      m_watchdog = m_wd_evt || (m_watchdog && !clear);
      m_late = late || (m_late && !clear);
      for (int u = 0; u < N_UNITS; u++) m_unit[u] = unit_bad[u] || (m_unit[u] && !clear);
      m_frame_lost = frame_lost || (m_frame_lost && !clear);
      m_apex_lost  = apex_lost || (m_apex_lost && !clear);

      // open a new tick at the frame
      if (frame) begin
        m_age = 1;
        m_in_tick = 1'b1;
        m_req_seen = 1'b0;
        m_tick_ovr = 1'b0;
        m_late_seen = 1'b0;
        m_apex_at_frame = apex;
      end else begin
        if (m_age < 65535) m_age++;
        m_req_seen |= first_req;
        m_tick_ovr |= ovr;
        m_late_seen |= late;
        m_apex_at_frame = 1'b0;
      end

      // watchdog timers restart at the apex
      if (apex) begin
        m_apex_age   = 1;
        m_frame_wait = m_apex_armed;
        m_apex_armed = 1'b1;
        m_apex_wait  = 1'b1;
        m_tick++;
      end else begin
        if (m_apex_age < 262143) m_apex_age++;
        if (frame || frame_lost) m_frame_wait = 1'b0;
        if (apex_lost) m_apex_wait = 1'b0;
      end
    end
  end

  // stimulus moves 1 time unit after the rising edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  function automatic plan_t normal_plan(input int req_age);
    plan_t p;
    p.apex  = 1'b1;
    p.frame = 1'b1;
    for (int u = 0; u < N_UNITS; u++) p.done_age[u] = done_age[u];
    p.extra_done_age = NONE;
    p.req_age = req_age;
    p.req2_age = NONE;
    p.clear_age = NONE;
    p.apex_age = NONE;
    p.period = PERIOD;
    return p;
  endfunction

  // Run one tick. Ages count clocks after the frame strobe, as in imb_seq.
  task automatic run_tick(input plan_t p);
    for (int k = 0; k < p.period; k++) begin
      int age;
      age   = k - FRAME_DELAY;
      apex  = (p.apex && k == 0) || (p.frame && age >= 0 && age == p.apex_age);
      frame = p.frame && age == 0;
      for (int u = 0; u < N_UNITS; u++) begin
        done[u] = p.frame && age >= 0 && (age == p.done_age[u] || (u == 2 && age == p.extra_done_age));
      end
      req = p.frame && age >= 0 && (age == p.req_age || age == p.req2_age);
      if (req) shadow_in = shadow_t'({$urandom, $urandom});
      clear = age >= 0 && age == p.clear_age;
      step();
    end
    apex  = 1'b0;
    frame = 1'b0;
    done  = '0;
    req   = 1'b0;
    clear = 1'b0;
  endtask

  task automatic clear_faults();
    clear = 1'b1;
    step();
    clear = 1'b0;
    step();
    if (fault) report("fault still set after the clear");
  endtask

  task automatic expect_true(input bit cond, input string what);
    if (!cond) report(what);
  endtask

  task automatic do_reset(input int unsigned length);
    rst_n = 1'b0;
    repeat (length) step();
    rst_n = 1'b1;
  endtask

  int req_default;

  task automatic case_normal();
    int unsigned loads_before;
    $display("[seq] normal: 40 ticks with the request at random ages up to the limit");
    loads_before = loads;
    for (int t = 0; t < 40; t++) begin
      int age;
      age = $urandom_range(req_default, int'(cfg.lat_limit) - 1);
      run_tick(normal_plan(age));
      expect_true(32'(stat.lat_last) == age + 1, $sformatf(
                  "latency %0d for a request at age %0d", stat.lat_last, age));
    end
    expect_true(loads - loads_before == 40, "a tick without a load");
    expect_true(!fault, "fault in normal ticks");
    $display("[seq] normal: latency last %0d, maximum %0d, tick %0d", stat.lat_last, stat.lat_max,
             tick);
  endtask

  task automatic case_limit();
    int unsigned loads_before;
    int unsigned count_before;
    int limit;
    limit = req_default + 1;

    $display("[seq] limit: load exactly at the limit (latency %0d)", limit);
    cfg.lat_limit = 9'(limit);
    loads_before  = loads;
    run_tick(normal_plan(req_default));
    expect_true(loads == loads_before + 1 && !fault, "load at the limit refused");

    $display("[seq] limit: lowered by one clock gives an overrun");
    cfg.lat_limit = 9'(limit - 1);
    count_before  = stat.overrun_count;
    loads_before  = loads;
    run_tick(normal_plan(req_default));
    expect_true(loads == loads_before, "shadow loaded past the limit");
    expect_true(fault && stat.overrun && stat.cause_late, "late overrun not latched");
    expect_true(32'(stat.overrun_count) == count_before + 1, "overrun not counted once");
    expect_true(32'(stat.lat_last) == limit, "late request not measured");

    $display("[seq] limit: lowered to 100, every tick overruns and is counted");
    cfg.lat_limit = 9'd100;
    for (int t = 0; t < 5; t++) run_tick(normal_plan(req_default));
    expect_true(32'(stat.overrun_count) == count_before + 6, "overruns not counted per tick");
    expect_true(loads == loads_before, "shadow loaded past the limit");

    $display("[seq] limit: restored, the fault stays until the clear");
    cfg.lat_limit = 9'(SEQ_LAT_LIMIT_MAX);
    run_tick(normal_plan(req_default));
    expect_true(fault, "fault dropped without a clear");
    expect_true(loads == loads_before + 1, "load missing after the limit was restored");
    clear_faults();
    expect_true(!stat.cause_late && stat.lat_max == 0, "clear left causes or maximum latency");
  endtask

  task automatic case_units();
    plan_t p;
    int unsigned loads_before;
    string unit_name[N_UNITS] = '{"sync", "cc", "mod"};
    for (int u = 0; u < N_UNITS; u++) begin
      for (int kind = 0; kind < 4; kind++) begin
        p = normal_plan(req_default);
        case (kind)
          0: p.done_age[u] = done_age[u] - 1;
          1: p.done_age[u] = done_age[u] + 1;
          2: p.done_age[u] = NONE;
          default: p.extra_done_age = done_age[u] + 5;
        endcase
        if (kind == 3 && u != 2) continue;
        $display("[seq] units: %s done %s", unit_name[u],
                 kind == 0 ? "early" : kind == 1 ? "late" : kind == 2 ? "missing" : "twice");
        loads_before = loads;
        run_tick(p);
        expect_true(fault && stat.overrun, "unit error not latched");
        if (done_age[u] <= req_default && kind != 3)
          expect_true(loads == loads_before, "shadow loaded after a unit error");
        clear_faults();
        run_tick(normal_plan(req_default));
        expect_true(!fault, "fault after a clean tick");
      end
    end

    $display("[seq] units: request missing, duplicated and before any frame");
    p = normal_plan(NONE);
    run_tick(p);
    expect_true(fault && stat.cause_late, "missing request not flagged");
    clear_faults();
    p = normal_plan(req_default);
    p.req2_age = req_default + 3;
    loads_before = loads;
    run_tick(p);
    expect_true(loads == loads_before + 1 && fault && stat.cause_mod,
                "duplicate request not flagged");
    clear_faults();
    do_reset(2);
    req = 1'b1;
    step();
    req = 1'b0;
    step();
    expect_true(fault && stat.cause_mod && !shadow_wr, "request before any frame not flagged");
    clear_faults();
  endtask

  task automatic case_watchdog();
    plan_t p;
    $display("[seq] watchdog: frames stop, timeout %0d", cfg.frame_timeout);
    run_tick(normal_plan(req_default));
    p = normal_plan(NONE);
    p.frame = 1'b0;
    run_tick(p);
    expect_true(fault && stat.watchdog && stat.frame_lost, "missing frame not caught");
    expect_true(!stat.overrun, "missing frame counted as an overrun");
    run_tick(p);
    clear_faults();
    run_tick(p);
    expect_true(fault && stat.frame_lost, "missing frame not caught after the clear");
    clear_faults();
    run_tick(normal_plan(req_default));
    run_tick(normal_plan(req_default));
    expect_true(!fault, "fault after frames returned");

    $display("[seq] watchdog: frame timeout longer than the tick, caught at the next apex");
    cfg.frame_timeout = 16'(PERIOD + 200);
    run_tick(p);
    run_tick(normal_plan(req_default));
    expect_true(fault && stat.frame_lost, "missing frame not caught at the next apex");
    clear_faults();
    cfg.frame_timeout = 16'(FRAME_DELAY + 20);

    $display("[seq] watchdog: apexes stop, timeout %0d", cfg.apex_timeout);
    run_tick(normal_plan(req_default));
    p = normal_plan(NONE);
    p.apex = 1'b0;
    p.frame = 1'b0;
    p.period = int'(cfg.apex_timeout) + 50;
    run_tick(p);
    expect_true(fault && stat.apex_lost, "missing apex not caught");
    clear_faults();
    run_tick(p);
    expect_true(!fault, "missing apex reported twice");
    run_tick(normal_plan(req_default));
    run_tick(normal_plan(req_default));
    expect_true(!fault, "fault after apexes returned");

    $display("[seq] watchdog: disabled by a zero timeout");
    cfg.frame_timeout = '0;
    cfg.apex_timeout = '0;
    p = normal_plan(NONE);
    p.frame = 1'b0;
    run_tick(p);
    p.apex = 1'b0;
    run_tick(p);
    expect_true(!fault, "disabled watchdog tripped");
    cfg.frame_timeout = 16'(FRAME_DELAY + 20);
    cfg.apex_timeout  = 17'(PERIOD + 10);
    run_tick(normal_plan(req_default));
    run_tick(normal_plan(req_default));
  endtask

  task automatic case_clear();
    plan_t p;
    $display("[seq] clear: a new overrun in the clearing clock is kept");
    cfg.lat_limit = 9'(req_default - 10);
    p = normal_plan(req_default);
    p.clear_age = req_default - 10;
    run_tick(p);
    expect_true(fault && stat.cause_late, "overrun lost to a clear in the same clock");
    cfg.lat_limit = 9'(SEQ_LAT_LIMIT_MAX);
    clear_faults();
    $display("[seq] clear: a clear in the request clock restarts the maximum at that latency");
    p = normal_plan(req_default);
    p.clear_age = req_default;
    run_tick(normal_plan(req_default + 50));
    run_tick(p);
    expect_true(32'(stat.lat_max) == req_default + 1, "maximum latency not restarted by the clear");
  endtask

  task automatic case_reset();
    plan_t p;
    $display("[seq] reset: resets of 1 to 5 clocks at random points of a tick");
    for (int i = 0; i < 20; i++) begin
      fork
        run_tick(normal_plan(req_default));
        begin
          repeat ($urandom_range(PERIOD - 1)) step();
          do_reset($urandom_range(1, 5));
        end
      join
      // the rest of the cut tick may have reported dones without a frame
      clear_faults();
      run_tick(normal_plan(req_default));
      run_tick(normal_plan(req_default));
      expect_true(!fault, "fault after reset and clean ticks");
    end
    $display("[seq] reset: the first partial tick after reset does not trip the watchdog");
    do_reset(3);
    p = normal_plan(NONE);
    p.frame = 1'b0;
    run_tick(p);
    expect_true(!fault, "watchdog tripped on the first apex after reset");
    run_tick(normal_plan(req_default));
  endtask

  // An apex between F and the load, the request clock and the write clock
  // included, is a late overrun and drops the load. One clock later is fine.
  task automatic case_apex();
    plan_t p;
    int unsigned loads_before;
    int offsets[5] = '{-100, -1, 0, 1, 2};
    foreach (offsets[i]) begin
      $display("[seq] apex: apex at clock %0d relative to the request", offsets[i]);
      p = normal_plan(req_default);
      p.apex_age = req_default + offsets[i];
      loads_before = loads;
      run_tick(p);
      if (offsets[i] <= 1) begin
        expect_true(loads == loads_before && fault && stat.overrun && stat.cause_late,
                    "apex before the load not flagged as a late overrun");
      end else begin
        expect_true(loads == loads_before + 1 && !stat.overrun, "load before the apex refused");
      end
      clear_faults();
      run_tick(normal_plan(req_default));
      run_tick(normal_plan(req_default));
      expect_true(!fault, "fault after clean ticks");
    end

    $display("[seq] apex: apex in the clock of F");
    p = normal_plan(req_default);
    p.apex_age = 0;
    loads_before = loads;
    run_tick(p);
    expect_true(loads == loads_before && fault && stat.cause_late,
                "apex in the clock of F not flagged as a late overrun");
    clear_faults();
    run_tick(normal_plan(req_default));
    run_tick(normal_plan(req_default));
    expect_true(!fault, "fault after clean ticks");
  endtask

  task automatic case_random(input int unsigned ticks);
    plan_t p;
    int fault_kind;
    $display("[seq] random: %0d ticks with random faults and clears", ticks);
    for (int t = 0; t < ticks; t++) begin
      p = normal_plan($urandom_range(req_default - 30, req_default + 60));
      fault_kind = $urandom_range(15);
      case (fault_kind)
        0: begin
          int unit;
          unit = $urandom_range(2);
          p.done_age[unit] += ($urandom_range(1) == 0) ? 1 : -1;
        end
        1: p.done_age[$urandom_range(2)] = NONE;
        2: p.extra_done_age = $urandom_range(400);
        3: p.req_age = NONE;
        4: p.req2_age = $urandom_range(400);
        5: p.frame = 1'b0;
        6: p.period = FRAME_DELAY + $urandom_range(20, 300);
        7: cfg.lat_limit = 9'($urandom_range(200, 480));
        8, 9: cfg.lat_limit = 9'(SEQ_LAT_LIMIT_MAX);
        default: ;
      endcase
      if ($urandom_range(3) == 0) p.clear_age = $urandom_range(PERIOD - FRAME_DELAY - 1);
      run_tick(p);
      if (t % 100 == 99)
        $display(
            "[seq] random: %0d ticks, %0d loads, %0d overruns, %0d watchdog events",
            t + 1,
            loads,
            overruns,
            watchdogs
        );
    end
  endtask

  initial begin
    string name;
    int unsigned seed;
    int unsigned count;

    if (!$value$plusargs("case=%s", name)) name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ticks=%d", count)) count = 600;
    void'($urandom(seed));
    $display("[seq] case %s, seed %0d, done ages sync %0d cc %0d mod %0d", name, seed, done_age[0],
             done_age[1], done_age[2]);

    // request after the last unit, as the real schedules place it
    req_default = done_age[0];
    for (int u = 1; u < N_UNITS; u++) if (done_age[u] > req_default) req_default = done_age[u];
    req_default = req_default + 2;
    if (req_default + 60 > int'(SEQ_LAT_LIMIT_MAX)) begin
      $display("TEST FAILED");
      $fatal(1, "schedules leave no room below the latency limit");
    end

    cfg = '0;
    cfg.lat_limit = 9'(SEQ_LAT_LIMIT_MAX);
    cfg.frame_timeout = 16'(FRAME_DELAY + 20);
    cfg.apex_timeout = 17'(PERIOD + 10);
    repeat (3) step();
    rst_n = 1'b1;
    step();
    run_tick(normal_plan(req_default));

    if (name == "normal" || name == "all") case_normal();
    if (name == "limit" || name == "all") case_limit();
    if (name == "units" || name == "all") case_units();
    if (name == "watchdog" || name == "all") case_watchdog();
    if (name == "clear" || name == "all") case_clear();
    if (name == "reset" || name == "all") case_reset();
    if (name == "apex" || name == "all") case_apex();
    if (name == "random" || name == "all") case_random(count);

    $display("[seq] %0d loads, %0d overruns, %0d watchdog events, %0d clocks", loads, overruns,
             watchdogs, clocks);
    if (errors == 0 && loads > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
