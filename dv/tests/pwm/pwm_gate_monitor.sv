// Gate-stage monitor
module pwm_gate_monitor
  import imb_pkg::*;
#(
    parameter string NAME = "pwm"
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] gate,
    input logic        gates_off,
    input logic        interlock,
    input logic        trip,
    input logic        apex,
    input logic [ 7:0] cfg_dead_time,
    input logic [15:0] cfg_min_pulse,
    input logic [ 3:0] req       [3]
);

  localparam longint NEVER = -1_000_000_000;

  int errors = 0;
  bit armed = 0;
  longint cycle = 0;

  // reset and hold as the specification times them
  int low_run = 0;
  int high_run = 0;
  bit hold = 1;

  // previous clock
  logic [11:0] gate_q = '0;
  logic rst_q = 0;
  logic hold_q = 1;
  int low_q = 0;
  int high_q = 0;
  logic interlock_q = 0;
  logic [2:0] trip_hist = '0;
  int dt = 160;
  int dt_q = 160;

  // edge times per switch, bit order as in o_gate
  longint fall_at[12];
  int level[3];

  // trip episodes
  longint trip_start = NEVER;
  int trip_dt_max = 0;
  bit outer_seen = 0;
  bit off_seen = 0;
  int outer_lat_max = 0;
  int off_lat_max = 0;
  int off_lat_excess_max = -1000;
  int trips = 0;

  // set by the testbench while it holds the sequencer output stuck
  bit stuck = 0;

  // request runs for the minimum pulse
  logic [3:0] run_val[3];
  longint run_start[3];
  bit run_valid[3];
  logic [3:0] prev_val[3];
  int run_min[3];
  int min_force = 0;
  int min_pipe[2] = '{0, 0};
  bit apex_pipe[2] = '{0, 0};
  int min_checked = 0;

  initial begin
    for (int k = 0; k < 12; k++) fall_at[k] = NEVER;
    for (int p = 0; p < 3; p++) begin
      level[p] = 0;
      run_valid[p] = 0;
      run_val[p] = LEG_O;
      prev_val[p] = LEG_O;
      run_start[p] = 0;
      run_min[p] = 0;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 10) $display("[%s] monitor error at clock %0d: %s", NAME, cycle, msg);
  endfunction

  function automatic bit legal(input logic [3:0] s);
    return s inside {LEG_OFF, LEG_S2, LEG_S3, LEG_O, LEG_P, LEG_N};
  endfunction

  // complement of bit k within its nibble: S1 with S3, S2 with S4
  function automatic int comp(input int k);
    return (k & ~3) | ((k & 3) ^ 2);
  endfunction

  always @(posedge clk) begin
    logic [11:0] rise;
    logic [11:0] fall;
    bit was_hold;
    bit inner_clear;

    cycle++;
    rise = gate & ~gate_q;
    fall = gate_q & ~gate;

    // the clear and release of the previous clock
    was_hold = hold_q || !rst_q;
    inner_clear = hold_q && (low_q >= 255 || high_q >= 255);

    if (armed) begin
      for (int p = 0; p < 3; p++) begin
        logic [3:0] now;
        logic [3:0] old;
        now = gate[4*p+:4];
        old = gate_q[4*p+:4];

        // six states and legal steps
        if (!legal(now)) fail($sformatf("leg %0d in forbidden state %4b", p, now));
        if (now[3] && !old[3] && (old[1] || !old[2])) fail($sformatf("leg %0d S1 rose badly", p));
        if (now[0] && !old[0] && (old[2] || !old[1])) fail($sformatf("leg %0d S4 rose badly", p));
        if (now[2] && !old[2] && old[0]) fail($sformatf("leg %0d S2 rose beside S4", p));
        if (now[1] && !old[1] && old[3]) fail($sformatf("leg %0d S3 rose beside S1", p));
        if (!now[2] && old[2] && old[3]) fail($sformatf("leg %0d S2 fell under S1", p));
        if (!now[1] && old[1] && old[0]) fail($sformatf("leg %0d S3 fell under S4", p));

        // P and N only through O
        if (now == LEG_P || now == LEG_N || now == LEG_O) begin
          int lv;
          lv = now == LEG_P ? 1 : (now == LEG_N ? -1 : 0);
          if (lv * level[p] == -1) fail($sformatf("leg %0d changed level without O", p));
          level[p] = lv;
        end
        if (now == LEG_OFF) level[p] = 0;
      end

      for (int k = 0; k < 12; k++) begin
        // dead time before a complement rises
        if (rise[k] && cycle - fall_at[comp(k)] < dt_q)
          fail($sformatf("gate %0d rose %0d clocks after gate %0d fell, dead time %0d", k,
                         cycle - fall_at[comp(k)], comp(k), dt_q));
        // inner falls only after its outer has been low for the dead time
        if (fall[k] && (k % 4 == 2 || k % 4 == 1)) begin
          int outer;
          outer = (k % 4 == 2) ? k + 1 : k - 1;
          if (cycle - fall_at[outer] < (was_hold ? 255 : dt_q))
            fail($sformatf("inner gate %0d fell %0d clocks after its outer", k,
                           cycle - fall_at[outer]));
        end
      end

      // reset order
      if (!rst_q && (gate & 12'h999) != 0) fail("outer gate high after a reset clock");
      if (was_hold && rise != 0) fail("gate rose during reset hold");
      if (was_hold) begin
        if (inner_clear && gate != 0) fail("inner gates not cleared on time");
        if (!inner_clear && (fall & 12'h666) != 0) fail("inner gate fell early in reset hold");
      end

      // trip and interlock stop
      if (trip_hist[1] && (gate & 12'h999) != 0) fail("outer gate high two clocks after trip");
      if (trip_hist[1] && rise != 0) fail("gate rose during trip");
      if (interlock_q && (gate & 12'h999) != 0) fail("outer gate high after interlock error");

      if (gates_off != (gate == 0)) fail("o_gates_off disagrees with the gates");
    end

    // trip latency, counted from the first clock of i_trip
    if (trip_hist[0] && !trip_hist[1]) begin
      trip_start = cycle - 1;
      trip_dt_max = dt;
      outer_seen = 0;
      off_seen = 0;
      trips++;
    end
    if (was_hold) trip_start = NEVER;
    if (trip_hist[0] && trip_start != NEVER) begin
      if (dt > trip_dt_max) trip_dt_max = dt;
      if (!outer_seen && (gate & 12'h999) == 0) begin
        outer_seen = 1;
        if (cycle - trip_start > outer_lat_max) outer_lat_max = int'(cycle - trip_start);
      end
      if (stuck) off_seen = 1;
      if (!off_seen && gate == 0) begin
        off_seen = 1;
        if (cycle - trip_start > off_lat_max) off_lat_max = int'(cycle - trip_start);
        if (int'(cycle - trip_start) - trip_dt_max > off_lat_excess_max)
          off_lat_excess_max = int'(cycle - trip_start) - trip_dt_max;
      end
      if (armed && !off_seen && cycle - trip_start >= trip_dt_max + 2 && rst_n)
        fail($sformatf("gates not all low %0d clocks after trip", cycle - trip_start));
    end else begin
      trip_start = NEVER;
    end

    // minimum pulse on the requested level, which lags the carrier by two clocks
    if (apex_pipe[1]) min_force = min_pipe[1];
    apex_pipe[1] = apex_pipe[0];
    min_pipe[1] = min_pipe[0];
    apex_pipe[0] = apex;
    min_pipe[0] = int'(cfg_min_pulse);
    for (int p = 0; p < 3; p++) begin
      if (was_hold) begin
        run_valid[p] = 0;
        run_val[p] = req[p];
        prev_val[p] = LEG_OFF;
      end else if (req[p] != run_val[p]) begin
        int len;
        len = int'(cycle - run_start[p]);
        if (run_valid[p] && armed) begin
          bit active;
          active = run_val[p] != LEG_O;
          if ((active || prev_val[p] != LEG_O && prev_val[p] != LEG_OFF) && len < run_min[p])
            fail($sformatf("leg %0d request %4b lasted %0d clocks, minimum %0d", p, run_val[p],
                           len, run_min[p]));
          min_checked++;
        end
        run_valid[p] = 1;
        prev_val[p] = run_val[p];
        run_val[p] = req[p];
        run_start[p] = cycle;
        run_min[p] = min_force;
      end
      if (min_force < run_min[p]) run_min[p] = min_force;
    end

    // edge times
    for (int k = 0; k < 12; k++) if (fall[k]) fall_at[k] = cycle;

    // dead time in force
    dt_q = dt;
    if (!rst_n || hold || apex) dt = (cfg_dead_time == 0) ? 1 : int'(cfg_dead_time);

    // reset runs
    hold_q = hold;
    low_q = low_run;
    high_q = high_run;
    if (!rst_n) hold = 1;
    else if (hold && high_run >= 255) hold = 0;
    if (!rst_n) begin
      low_run++;
      high_run = 0;
    end else begin
      high_run++;
      low_run = 0;
    end

    // arm after the first full release, when every gate is known
    if (!armed && !was_hold && gate == 0 && cycle > 300) armed = 1;

    gate_q = gate;
    rst_q = rst_n;
    interlock_q = interlock;
    trip_hist = {trip_hist[1:0], trip};
  end

endmodule
