// PWM and gate stage testbench
module tb_pwm;

  import imb_pkg::*;
  import imb_reg_pkg::*;

  import "DPI-C" function real wall_seconds();

  localparam int N = 2;

  logic clk = 0;
  always #5 clk = ~clk;

  // stimulus per instance; instance 1 follows instance 0 when configured
  logic rst_n[N];
  pwm_cfg_t cfg[N];
  logic gate_en[N];
  logic trip[N];
  logic clear[N];
  logic shadow_wr[N];
  shadow_t shadow[N];
  logic inject_en[N];
  logic [11:0] inject[N];
  logic sync_ext;
  logic sync_s[N];

  // outputs
  logic [11:0] gate[N];
  logic apex[N];
  logic apex_peak[N];
  cnt_t to_apex[N];
  cnt_t carrier[N];
  cnt_t t_half[N];
  logic sync_out[N];
  logic gates_off[N];
  logic interlock[N];
  pwm_stat_t stat[N];
  logic [3:0] req[N][3];
  shadow_t active[N];
  logic [11:0] gate_nxt[N];

  longint cycle = 0;
  int seed = 1;
  int clocks = 200000;
  string test_case = "random";
  int errors = 0;
  real wall_start;

  always @(posedge clk) cycle++;

  // stage the master pulse like the top does
  imb_cdc_sync u_sync_in (
      .i_clk  (clk),
      .i_rst_n(rst_n[1]),
      .i_d    (sync_out[0]),
      .o_q    (sync_s[1])
  );
  assign sync_s[0] = sync_ext;

  for (genvar i = 0; i < N; i++) begin : g_unit
    imb_pwm u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n[i]),
        .i_cfg      (cfg[i]),
        .i_gate_en  (gate_en[i]),
        .i_trip     (trip[i]),
        .i_clear    (clear[i]),
        .i_shadow_wr(shadow_wr[i]),
        .i_shadow   (shadow[i]),
        .i_sync_s   (sync_s[i]),
        .o_sync     (sync_out[i]),
        .o_gate     (gate[i]),
        .o_apex     (apex[i]),
        .o_apex_peak(apex_peak[i]),
        .o_to_apex  (to_apex[i]),
        .o_carrier  (carrier[i]),
        .o_t_half   (t_half[i]),
        .o_gates_off(gates_off[i]),
        .o_interlock(interlock[i]),
        .o_stat     (stat[i])
    );

    pwm_ref u_ref (
        .clk      (clk),
        .rst_n    (rst_n[i]),
        .cfg      (cfg[i]),
        .gate_en  (gate_en[i]),
        .trip     (trip[i]),
        .clear    (clear[i]),
        .shadow_wr(shadow_wr[i]),
        .shadow_in(shadow[i]),
        .sync_s   (sync_s[i]),
        .inject_en(inject_en[i]),
        .inject   (inject[i])
    );

    pwm_gate_monitor #(
        .NAME(i == 0 ? "pwm0" : "pwm1")
    ) u_mon (
        .clk          (clk),
        .rst_n        (rst_n[i]),
        .gate         (gate[i]),
        .gates_off    (gates_off[i]),
        .interlock    (interlock[i]),
        .trip         (trip[i]),
        .apex         (apex[i]),
        .cfg_dead_time(cfg[i].dead_time),
        .cfg_min_pulse(cfg[i].min_pulse),
        .req          (req[i])
    );

    // internal taps
    always_comb begin
      for (int p = 0; p < 3; p++) req[i][p] = u_dut.u_mod.req_r[p];
      active[i] = u_dut.u_mod.active_r;
      gate_nxt[i] = u_dut.gate_nxt;
    end

    // compare every output with the model once both are known
    int mism = 0;
    bit compare = 0;
    always @(negedge clk) begin
      string what;
      what = "";
      if (!compare && cycle > 300 && !u_ref.hold && rst_n[i]) compare = 1;
      if (compare) begin
        if (gate[i] !== u_ref.gate) what = {what, $sformatf(" gate %3h/%3h", gate[i], u_ref.gate)};
        if (apex[i] !== u_ref.apex) what = {what, " apex"};
        if (apex_peak[i] !== (u_ref.apex && !u_ref.rising)) what = {what, " apex_peak"};
        if (int'(to_apex[i]) != u_ref.to_apex_out)
          what = {what, $sformatf(" to_apex %0d/%0d", to_apex[i], u_ref.to_apex_out)};
        if (int'(carrier[i]) != u_ref.carrier_out)
          what = {what, $sformatf(" carrier %0d/%0d", carrier[i], u_ref.carrier_out)};
        if (int'(t_half[i]) != u_ref.t_half_out) what = {what, " t_half"};
        if (sync_out[i] !== u_ref.sync_out) what = {what, " sync"};
        if (gates_off[i] !== u_ref.gates_off) what = {what, " gates_off"};
        if (interlock[i] !== u_ref.interlock) what = {what, " interlock"};
        if (active[i] !== u_ref.active) what = {what, " active"};
        for (int p = 0; p < 3; p++)
          if (req[i][p] !== u_ref.req[p])
            what = {what, $sformatf(" req%0d %4b/%4b", p, req[i][p], u_ref.req[p])};
        if (what != "") begin
          mism++;
          if (mism <= 10) $display("[pwm%0d] mismatch at clock %0d:%s", i, cycle, what);
        end
      end
    end
  end

  function automatic int total_errors();
    return errors + g_unit[0].mism + g_unit[1].mism + g_unit[0].u_mon.errors
        + g_unit[1].u_mon.errors;
  endfunction

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR at clock %0d: %s", cycle, msg);
  endfunction

  function automatic int urange(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int t_of(input int i);
    return int'(cfg[i].t_half) < PWM_T_HALF_MIN ? PWM_T_HALF_MIN : int'(cfg[i].t_half);
  endfunction

  // random compare value with weight on the edges of the half period
  function automatic cnt_t pick_cmp(input int i);
    int t;
    int m;
    int r;
    t = t_of(i);
    m = int'(cfg[i].min_pulse);
    r = urange(0, 99);
    if (r < 10) return '0;
    if (r < 20) return cnt_t'(urange(1, m + 10));
    if (r < 30) return cnt_t'(urange(t - m - 10 < 0 ? 0 : t - m - 10, t + 10));
    if (r < 35) return cnt_t'(t);
    if (r < 38) return 16'hFFFF;
    // exactly on the minimum-pulse boundaries of either half
    if (r < 48) begin
      int edge_cmp[8];
      edge_cmp = '{m - 1, m, m + 1, m + 2, t - m - 1, t - m, t - m + 1, t - m + 2};
      r = edge_cmp[urange(0, 7)];
      return cnt_t'(r < 0 ? 0 : r);
    end
    return cnt_t'(urange(0, t + 5));
  endfunction

  function automatic shadow_t pick_shadow(input int i);
    shadow_t s;
    for (int p = 0; p < 3; p++) s.cmp[p] = pick_cmp(i);
    s.upper = 3'($urandom);
    return s;
  endfunction

  function automatic void pick_cfg(input int i, input bit follow);
    cfg[i].t_half = 15'(urange(0, 9) == 0 ? urange(0, 520) : urange(520, 1400));
    cfg[i].dead_time = 8'(urange(0, 3) == 0 ? urange(0, 255) : urange(1, 60));
    cfg[i].min_pulse = 16'(urange(0, 3) == 0 ? 0 : urange(1, 300));
    cfg[i].sync_limit = 8'(urange(0, 40));
    cfg[i].sync_follow = follow;
  endfunction

  // drive idle inputs
  task automatic idle(input int i);
    gate_en[i] = 1;
    trip[i] = 0;
    clear[i] = 0;
    shadow_wr[i] = 0;
    inject_en[i] = 0;
  endtask

  task automatic do_reset(input int i, input int len);
    rst_n[i] = 0;
    repeat (len) @(negedge clk);
    rst_n[i] = 1;
  endtask

  // wait for the end of the internal reset and write in its first clock
  task automatic wait_release(input int i);
    int guard;
    guard = 0;
    while (stat[i].hold || !rst_n[i]) begin
      @(negedge clk);
      guard++;
      if (guard > 2000) begin
        fail("internal reset did not end");
        return;
      end
    end
    shadow_wr[i] = 1;
    shadow[i] = pick_shadow(i);
    @(negedge clk);
    shadow_wr[i] = 0;
  endtask

  // random traffic on one instance
  task automatic run_random(input int i, input int n, input int trip_rate, input int reset_rate,
                            input bit follow_random);
    int trip_left;
    int off_left;
    trip_left = 0;
    off_left = 0;
    for (int c = 0; c < n; c++) begin
      @(negedge clk);
      idle(i);
      if (i == 0 && c > 0 && c % 500000 == 0) $display("phase: %0d random clocks done", c);

      // shadow writes, most of them in and around the apex clock
      if ((int'(to_apex[i]) <= 2 || apex[i]) ? urange(0, 2) == 0 : urange(0, 499) == 0) begin
        shadow_wr[i] = 1;
        shadow[i] = pick_shadow(i);
      end

      // trips and gate enable
      if (trip_left == 0 && urange(1, trip_rate) == 1) trip_left = urange(1, 3000);
      if (trip_left > 0) begin
        trip[i] = 1;
        trip_left--;
      end
      if (off_left == 0 && urange(1, 40000) == 1) off_left = urange(1, 2000);
      if (off_left > 0) begin
        gate_en[i] = 0;
        off_left--;
      end
      if (urange(1, 5000) == 1) clear[i] = 1;

      // configuration changes
      if (urange(1, 30000) == 1) pick_cfg(i, follow_random ? 1'($urandom) : cfg[i].sync_follow);

      // resets of assorted lengths
      if (urange(1, reset_rate) == 1) begin
        int lens[8] = '{1, 2, 3, 254, 255, 256, 1000, 0};
        int len;
        len = lens[urange(0, 7)];
        if (len == 0) len = urange(1, 600);
        do_reset(i, len);
        c += len;
      end
    end
    idle(i);
  endtask

  // external sync pulses with jitter for instance 0 in follower mode
  initial begin
    sync_ext = 0;
    forever begin
      repeat (urange(900, 3000)) @(negedge clk);
      sync_ext = 1;
      repeat (urange(1, 5)) @(negedge clk);
      sync_ext = 0;
    end
  end

  // leg state of one phase
  function automatic logic [3:0] leg(input int i, input int p);
    return gate[i][4*p+:4];
  endfunction

  task automatic wait_leg(input int i, input int p, input logic [3:0] state, input int limit);
    int guard;
    guard = 0;
    while (leg(i, p) != state) begin
      @(negedge clk);
      guard++;
      if (guard > limit) begin
        fail($sformatf("leg %0d never reached %4b (at %4b)", p, state, leg(i, p)));
        return;
      end
    end
  endtask

  task automatic write_leg(input int i, input int p, input cnt_t cmp, input bit upper);
    shadow_t s;
    s = active[i];
    s.cmp[p] = cmp;
    s.upper[p] = upper;
    shadow[i] = s;
    shadow_wr[i] = 1;
    @(negedge clk);
    shadow_wr[i] = 0;
  endtask

  // resets of 1, 3, 254 and 1000 clocks in every state of a leg
  task automatic case_reset();
    int lens[4] = '{1, 3, 254, 1000};
    logic [3:0] states[6] = '{LEG_OFF, LEG_S2, LEG_S3, LEG_O, LEG_P, LEG_N};
    int count;
    int limit;
    count = 0;
    cfg[0].t_half = 15'd600;
    cfg[0].dead_time = 8'd60;
    cfg[0].min_pulse = 16'd0;
    cfg[0].sync_follow = 1'b0;
    limit = 6000;
    for (int l = 0; l < 4; l++) begin
      for (int s = 0; s < 6; s++) begin
        for (int p = 0; p < 3; p++) begin
          @(negedge clk);
          idle(0);
          // steer the leg into the state
          case (states[s])
            LEG_OFF: begin
              write_leg(0, p, 16'hFFFF, 1'b1);
              gate_en[0] = 0;
              wait_leg(0, p, LEG_OFF, limit);
            end
            LEG_P: begin
              write_leg(0, p, 16'hFFFF, 1'b1);
              wait_leg(0, p, LEG_P, limit);
            end
            LEG_N: begin
              write_leg(0, p, 16'hFFFF, 1'b0);
              wait_leg(0, p, LEG_N, limit);
            end
            LEG_O: begin
              write_leg(0, p, 16'd0, 1'b1);
              wait_leg(0, p, LEG_O, limit);
            end
            LEG_S2: begin
              write_leg(0, p, 16'd0, 1'b1);
              wait_leg(0, p, LEG_O, limit);
              write_leg(0, p, 16'hFFFF, 1'b1);
              wait_leg(0, p, LEG_S2, limit);
            end
            default: begin
              write_leg(0, p, 16'd0, 1'b0);
              wait_leg(0, p, LEG_O, limit);
              write_leg(0, p, 16'hFFFF, 1'b0);
              wait_leg(0, p, LEG_S3, limit);
            end
          endcase
          repeat (urange(0, 20)) @(negedge clk);
          if (states[s] == LEG_S2 || states[s] == LEG_S3) wait_leg(0, p, states[s], limit);
          do_reset(0, lens[l]);
          gate_en[0] = 1;
          wait_release(0);
          count++;
        end
      end
      $display("[pwm0] resets of %0d clocks done in every leg state (%0d so far)", lens[l], count);
    end
  endtask

  // writes in and around the apex clock
  task automatic case_shadow(input int n);
    int hits;
    hits = 0;
    cfg[0].t_half = 15'd520;
    cfg[0].min_pulse = 16'd0;
    for (int k = 0; k < n; k++) begin
      shadow_t early_set;
      shadow_t at_apex;
      int offset;
      offset = urange(-3, 3);
      // wait for the chosen clock relative to an apex
      while (!(offset <= 0 ? int'(to_apex[0]) == 1 - offset : apex[0])) @(negedge clk);
      if (offset > 0) repeat (offset) @(negedge clk);
      idle(0);
      early_set = pick_shadow(0);
      shadow[0] = early_set;
      shadow_wr[0] = 1;
      @(negedge clk);
      shadow_wr[0] = 0;
      if (offset == 0) begin
        // a write one clock before the apex lands at this apex
        if (!apex[0]) fail("apex not where expected");
        at_apex = pick_shadow(0);
        shadow[0] = at_apex;
        shadow_wr[0] = 1;
        @(negedge clk);
        shadow_wr[0] = 0;
        if (active[0] !== early_set) fail("write before the apex did not land at the apex");
        while (!apex[0]) @(negedge clk);
        @(negedge clk);
        if (active[0] !== at_apex) fail("write in the apex clock did not land at the next apex");
        hits++;
      end
    end
    $display("[pwm0] %0d shadow writes around apexes, %0d apex-clock pairs checked", n, hits);
  endtask

  // master and follower lock
  task automatic case_sync();
    int t;
    int limit;
    int start_err;
    int need;
    longint m_valley;
    longint f_valley;
    int periods;
    int locked_at;
    int lens_bad;
    t = 700;
    limit = urange(5, 40);
    for (int i = 0; i < N; i++) begin
      cfg[i].t_half = 15'(t);
      cfg[i].dead_time = 8'd20;
      cfg[i].min_pulse = 16'd30;
      cfg[i].sync_limit = 8'(limit);
      cfg[i].sync_follow = 1'(i);
    end

    // start the follower at a random phase
    fork
      do_reset(0, 300);
      do_reset(1, 300 + urange(1, 2 * t - 1));
    join
    m_valley = -1;
    f_valley = -1;
    start_err = -1;
    locked_at = -1;
    periods = 0;
    lens_bad = 0;
    while (periods < 200) begin
      @(negedge clk);
      if (sync_out[0]) begin
        m_valley = cycle;
        periods++;
      end
      if (sync_out[1]) begin
        f_valley = cycle;
        if (m_valley >= 0) begin
          int err;
          err = int'(f_valley - m_valley);
          if (err > t) err -= 2 * t;
          if (start_err < 0) start_err = err < 0 ? -err : err;
          if (err == 0 && locked_at < 0) locked_at = periods;
          if (err != 0 && locked_at >= 0) fail($sformatf("follower lost lock by %0d", err));
        end
      end
      if (apex[1] && (int'(to_apex[1]) > t + limit || int'(to_apex[1]) < t - limit)) lens_bad++;
    end
    need = start_err / (2 * limit) + 3;
    $display("[sync] T_HALF %0d, limit %0d, start error %0d clocks, locked after %0d periods (bound %0d)",
             t, limit, start_err, locked_at, need);
    if (locked_at < 0 || locked_at > need) fail("follower did not lock in time");
    if (lens_bad != 0) fail("half period changed by more than the limit");
  endtask

  // forbidden combinations bound into the sequencer output
  task automatic case_fault(input int n);
    logic [3:0] bad_list[12] = '{
        4'b1110,
        4'b0111,
        4'b1111,
        4'b1000,
        4'b0001,
        4'b1010,
        4'b0101,
        4'b1001,
        4'b1011,
        4'b1101,
        4'b0011,
        4'b1100
    };
    int caught;
    int stuck;
    int clear_first;
    int clear_again;
    caught = 0;
    stuck = 0;
    clear_first = 0;
    clear_again = 0;
    cfg[0].t_half = 15'd520;
    cfg[0].dead_time = 8'd10;
    cfg[0].min_pulse = 16'd0;
    for (int k = 0; k < n; k++) begin
      int p;
      logic [3:0] want;
      logic [11:0] value;
      p = urange(0, 2);
      run_random(0, urange(200, 1500), 1 << 30, 1 << 30, 0);
      @(negedge clk);
      #1;
      want = bad_list[urange(0, 11)];
      // a legal state is forbidden only as a step from some states
      if (want == LEG_N && leg(0, p) != LEG_P && leg(0, p) != LEG_O) want = 4'b1110;
      if (want == LEG_P && leg(0, p) != LEG_N && leg(0, p) != LEG_O && leg(0, p) != LEG_OFF)
        want = 4'b0111;
      value = gate_nxt[0];
      value[4*p+:4] = want;
      inject[0] = value;
      inject_en[0] = 1;
      force g_unit[0].u_dut.gate_nxt = value;

      // a clear in the forced clock must leave the error set
      if (k % 4 == 1) begin
        clear[0] = 1;
        clear_first++;
      end
      @(negedge clk);
      release g_unit[0].u_dut.gate_nxt;
      inject_en[0] = 0;
      clear[0] = 0;
      if (interlock[0]) caught++;
      else fail($sformatf("forbidden %4b from %4b not caught", want, leg(0, p)));

      // Clear the set error in the clock of a second forced clock. Under the
      // stop only a leg still in P or N can be forbidden, by dropping its
      // inner switch while the outer one is high.
      if (k % 2 == 0) begin
        int q;
        q = -1;
        for (int l = 0; l < 3; l++) if (leg(0, l) == LEG_P || leg(0, l) == LEG_N) q = l;
        if (q >= 0) begin
          #1;
          value = gate_nxt[0];
          value[4*q+:4] = 4'b0000;
          inject[0] = value;
          inject_en[0] = 1;
          force g_unit[0].u_dut.gate_nxt = value;
          clear[0] = 1;
          @(negedge clk);
          release g_unit[0].u_dut.gate_nxt;
          inject_en[0] = 0;
          clear[0] = 0;
          if (!interlock[0]) fail($sformatf("clear with a forced leg %0d removed the error", q));
          clear_again++;
        end
      end
      repeat (urange(300, 600)) @(negedge clk);
      if (gate[0] != 0) fail("gates not off after the interlock error");
      clear[0] = 1;
      @(negedge clk);
      clear[0] = 0;

      // trip while the sequencer output is stuck at the present gates
      run_random(0, urange(200, 1500), 1 << 30, 1 << 30, 0);
      @(negedge clk);
      trip[0] = 1;
      g_unit[0].u_mon.stuck = 1;
      for (int c = 0; c < 40; c++) begin
        #1;
        inject[0] = gate[0];
        inject_en[0] = 1;
        force g_unit[0].u_dut.gate_nxt = gate[0];
        @(negedge clk);
      end
      release g_unit[0].u_dut.gate_nxt;
      inject_en[0] = 0;
      stuck++;
      repeat (urange(300, 600)) @(negedge clk);
      trip[0] = 0;
      @(negedge clk);
      g_unit[0].u_mon.stuck = 0;
    end
    $display("[pwm0] %0d forbidden combinations injected, %0d caught", n, caught);
    $display("[pwm0] clear in the forced clock: %0d with no error set, %0d with the error set",
             clear_first, clear_again);
    if (clear_first == 0 || clear_again == 0) fail("no clear met a forced clock in one case");
    $display("[pwm0] %0d trips with the sequencer output stuck", stuck);
  endtask

  function automatic void report_monitor(input int i, input int trips, input int outer,
                                         input int excess, input int pulses);
    if (trips > 0) $display("[pwm%0d] %0d trips: outer gates low within %0d clocks", i, trips, outer);
    if (excess > -1000)
      $display("[pwm%0d] all gates low within dead time + %0d clocks of a trip", i, excess);
    $display("[pwm%0d] %0d request pulses checked against the minimum", i, pulses);
  endfunction

  initial begin
    bit ok;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("clocks=%d", clocks));
    void'($value$plusargs("case=%s", test_case));
    process::self().srandom(seed);
    wall_start = wall_seconds();
    $display("tb_pwm: case %s, seed %0d", test_case, seed);

    for (int i = 0; i < N; i++) begin
      cfg[i] = pwm_cfg_t'(PWM_CFG_RESET);
      rst_n[i] = 0;
      shadow[i] = '0;
      inject[i] = '0;
      idle(i);
    end
    cfg[1].sync_follow = 1;

    // power-up reset
    repeat (400) @(negedge clk);
    rst_n[0] = 1;
    rst_n[1] = 1;
    wait_release(0);
    $display("phase: out of power-up reset at clock %0d", cycle);

    case (test_case)
      "random": begin
        pick_cfg(0, 0);
        pick_cfg(1, 1);
        fork
          run_random(0, clocks, 20000, 60000, 1);
          run_random(1, clocks, 25000, 80000, 0);
        join
      end
      "trip": begin
        pick_cfg(0, 0);
        pick_cfg(1, 1);
        fork
          run_random(0, clocks, 1500, 1 << 30, 0);
          run_random(1, clocks, 2000, 1 << 30, 0);
        join
      end
      "reset": begin
        fork
          case_reset();
          begin
            pick_cfg(1, 1);
            run_random(1, 1, 1 << 30, 1 << 30, 0);
            while (1) run_random(1, 1000, 20000, 5000, 0);
          end
        join_any
        disable fork;
      end
      "shadow": case_shadow(clocks / 1000);
      "sync": case_sync();
      "fault": case_fault(clocks / 1000);
      default: fail({"unknown case ", test_case});
    endcase
    repeat (300) @(negedge clk);

    report_monitor(0, g_unit[0].u_mon.trips, g_unit[0].u_mon.outer_lat_max,
                   g_unit[0].u_mon.off_lat_excess_max, g_unit[0].u_mon.min_checked);
    report_monitor(1, g_unit[1].u_mon.trips, g_unit[1].u_mon.outer_lat_max,
                   g_unit[1].u_mon.off_lat_excess_max, g_unit[1].u_mon.min_checked);
    if (g_unit[0].u_mon.outer_lat_max > 2 || g_unit[1].u_mon.outer_lat_max > 2)
      fail("trip latency above two clocks");
    if (g_unit[0].u_mon.off_lat_excess_max > 2 || g_unit[1].u_mon.off_lat_excess_max > 2)
      fail("all-off latency above dead time plus two clocks");
    if (!g_unit[0].compare) fail("model comparison never started");
    $display("tb_pwm: %0d clocks simulated, %.1f s wall", cycle, wall_seconds() - wall_start);
    ok = total_errors() == 0;
    if (ok) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", total_errors());
      $fatal(1);
    end
  end

  // cycle watchdog
  initial begin
    int limit;
    limit = 4_000_000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle > longint'(limit));
    $display("TEST FAILED: watchdog at clock %0d", cycle);
    $fatal(1);
  end

endmodule
