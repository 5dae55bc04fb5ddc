// Tick sequencer
module imb_seq
  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  seq_cfg_t         i_cfg,
    input  logic             i_apex,
    input  logic             i_frame_valid,
    input  logic             i_sync_done,
    input  logic             i_cc_done,
    input  logic             i_mod_done,
    input  logic             i_shadow_req,
    input  shadow_t          i_shadow,
    output logic             o_shadow_wr,
    output shadow_t          o_shadow,
    output logic      [31:0] o_tick,
    output logic      [ 1:0] o_outer_phase,
    input  logic             i_clear,
    output logic             o_overrun_evt,
    output logic             o_watchdog_evt,
    output logic             o_fault,
    output seq_stat_t        o_stat
);

  localparam int unsigned AGE_W = 16;
  localparam int unsigned APEX_AGE_W = 18;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned N_UNITS = 3;
  localparam int unsigned UNIT_SYNC = 0;
  localparam int unsigned UNIT_CC = 1;
  localparam int unsigned UNIT_MOD = 2;

  // an engine raises done three clocks after its last step is read
  localparam logic [N_UNITS-1:0][AGE_W-1:0] DONE_AGE = {
    AGE_W'(MOD_N_STEPS + 3), AGE_W'(CC_N_STEPS + 3), AGE_W'(SYNC_N_STEPS + 3)
  };

  logic    [     AGE_W-1:0] age_r;
  logic                     in_tick_r;
  logic                     req_seen_r;
  logic                     tick_overrun_r;
  logic                     late_seen_r;
  logic                     apex_at_frame_r;
  logic    [     AGE_W-1:0] lat_last_r;
  logic    [     AGE_W-1:0] lat_max_r;
  logic    [   COUNT_W-1:0] overrun_count_r;
  logic                     overrun_r;
  logic                     watchdog_r;
  logic                     cause_late_r;
  logic    [   N_UNITS-1:0] cause_unit_r;
  logic                     frame_lost_r;
  logic                     apex_lost_r;
  logic                     overrun_evt_r;
  logic                     watchdog_evt_r;
  logic                     shadow_wr_r;
  shadow_t                  shadow_r;
  logic    [          31:0] tick_r;

  logic    [APEX_AGE_W-1:0] apex_age_r;
  logic                     apex_armed_r;
  logic                     frame_wait_r;
  logic                     apex_wait_r;

  logic    [   N_UNITS-1:0] done;
  logic    [   N_UNITS-1:0] due;
  logic    [   N_UNITS-1:0] unit_bad;
  logic    [   N_UNITS-1:0] unit_cause;
  logic                     unused_cfg;
  logic                     first_req;
  logic                     extra_req;
  logic                     late;
  logic                     apex_at_load;
  logic                     overrun_now;
  logic                     new_overrun;
  logic                     load;
  logic    [     AGE_W-1:0] lat;
  logic                     frame_lost_now;
  logic                     apex_lost_now;
  logic                     watchdog_now;

  assign done = {i_mod_done, i_cc_done, i_sync_done};
  assign unused_cfg = ^{i_cfg.reserved_apex, i_cfg.reserved_frame, i_cfg.reserved_limit};

  // Check each unit against its fixed completion clock. A unit due before
  // the request that has not reported has already overrun the tick, so the
  // request itself needs no second check.
  always_comb begin
    for (int u = 0; u < N_UNITS; u++) begin
      due[u] = in_tick_r && age_r == DONE_AGE[u];
      unit_bad[u] = done[u] != due[u];
    end
  end

  // take the first request of a tick, later ones are errors
  assign first_req = i_shadow_req && in_tick_r && !req_seen_r;
  assign extra_req = i_shadow_req && !first_req;
  assign lat = (age_r == '1) ? age_r : age_r + 1'b1;

  // The tick is late once a load could no longer meet the limit, when the
  // next frame or an apex arrives before the request, and when an apex
  // meets the load itself. Any of them is reported once.
  // imb_pwm takes a shadow write in an apex clock into the following tick,
  // so that load is dropped here.
  assign apex_at_load = shadow_wr_r && i_apex;
  assign late = in_tick_r && !late_seen_r && (apex_at_load || (!req_seen_r &&
      (32'(age_r) >= 32'(i_cfg.lat_limit) || i_frame_valid || i_apex || apex_at_frame_r)));

  // charge a stray request to imb_mod, which raises it
  always_comb begin
    unit_cause = unit_bad;
    unit_cause[UNIT_MOD] = unit_cause[UNIT_MOD] || extra_req;
  end

  assign overrun_now = late || |unit_cause;
  assign new_overrun = overrun_now && !tick_overrun_r;
  assign load = first_req && !overrun_now && !tick_overrun_r;

  // track the open tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r           <= '0;
      in_tick_r       <= 1'b0;
      req_seen_r      <= 1'b0;
      tick_overrun_r  <= 1'b0;
      late_seen_r     <= 1'b0;
      apex_at_frame_r <= 1'b0;
    end else if (i_frame_valid) begin
      age_r           <= AGE_W'(1);
      in_tick_r       <= 1'b1;
      req_seen_r      <= 1'b0;
      tick_overrun_r  <= 1'b0;
      late_seen_r     <= 1'b0;
      apex_at_frame_r <= i_apex;
    end else begin
      if (age_r != '1) age_r <= age_r + 1'b1;
      req_seen_r      <= req_seen_r || first_req;
      tick_overrun_r  <= tick_overrun_r || overrun_now;
      late_seen_r     <= late_seen_r || late;
      apex_at_frame_r <= 1'b0;
    end
  end

  // pass the compare set on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_wr_r <= 1'b0;
      shadow_r    <= '0;
    end else begin
      shadow_wr_r <= load;
      if (load) shadow_r <= i_shadow;
    end
  end

  // measure latency, the clear restarts the maximum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_last_r <= '0;
      lat_max_r  <= '0;
    end else if (first_req) begin
      lat_last_r <= lat;
      if (i_clear || lat > lat_max_r) lat_max_r <= lat;
    end else if (i_clear) begin
      lat_max_r <= '0;
    end
  end

  // watch frames and apexes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apex_age_r   <= '0;
      apex_armed_r <= 1'b0;
      frame_wait_r <= 1'b0;
      apex_wait_r  <= 1'b0;
    end else if (i_apex) begin
      apex_age_r   <= APEX_AGE_W'(1);
      apex_armed_r <= 1'b1;
      frame_wait_r <= apex_armed_r;
      apex_wait_r  <= 1'b1;
    end else begin
      if (apex_age_r != '1) apex_age_r <= apex_age_r + 1'b1;
      if (i_frame_valid || frame_lost_now) frame_wait_r <= 1'b0;
      if (apex_lost_now) apex_wait_r <= 1'b0;
    end
  end

  // The first apex after reset only arms the frame check, because the
  // decimator may drop the partial window that reset cut.
  assign frame_lost_now = frame_wait_r && i_cfg.frame_timeout != '0 &&
      (32'(apex_age_r) > 32'(i_cfg.frame_timeout) || (i_apex && !i_frame_valid));
  assign apex_lost_now = apex_wait_r && i_cfg.apex_timeout != '0 &&
      32'(apex_age_r) > 32'(i_cfg.apex_timeout);
  assign watchdog_now = frame_lost_now || apex_lost_now;

  // Latch faults until the host clears them, a new one beats the clear.
  // Every cause raises an event, but a tick is counted once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_count_r <= '0;
      overrun_r       <= 1'b0;
      watchdog_r      <= 1'b0;
      cause_late_r    <= 1'b0;
      cause_unit_r    <= '0;
      frame_lost_r    <= 1'b0;
      apex_lost_r     <= 1'b0;
      overrun_evt_r   <= 1'b0;
      watchdog_evt_r  <= 1'b0;
    end else begin
      if (new_overrun && overrun_count_r != '1) overrun_count_r <= overrun_count_r + 1'b1;
      overrun_r      <= overrun_now || (overrun_r && !i_clear);
      watchdog_r     <= watchdog_now || (watchdog_r && !i_clear);
      cause_late_r   <= late || (cause_late_r && !i_clear);
      cause_unit_r   <= unit_cause | (cause_unit_r & {N_UNITS{!i_clear}});
      frame_lost_r   <= frame_lost_now || (frame_lost_r && !i_clear);
      apex_lost_r    <= apex_lost_now || (apex_lost_r && !i_clear);
      overrun_evt_r  <= overrun_now;
      watchdog_evt_r <= watchdog_now;
    end
  end

  // count ticks at the apex
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
    end else if (i_apex) begin
      tick_r <= tick_r + 1'b1;
    end
  end

  assign o_shadow_wr = shadow_wr_r && !i_apex;
  assign o_shadow = shadow_r;
  assign o_tick = tick_r;
  assign o_outer_phase = tick_r[1:0];
  assign o_overrun_evt = overrun_evt_r;
  assign o_watchdog_evt = watchdog_evt_r;
  assign o_fault = overrun_r || watchdog_r;

  always_comb begin
    o_stat               = '0;
    o_stat.lat_last      = lat_last_r;
    o_stat.lat_max       = lat_max_r;
    o_stat.tick          = tick_r;
    o_stat.overrun_count = overrun_count_r;
    o_stat.overrun       = overrun_r;
    o_stat.watchdog      = watchdog_r;
    o_stat.fault         = o_fault;
    o_stat.cause_late    = cause_late_r;
    o_stat.cause_sync    = cause_unit_r[UNIT_SYNC];
    o_stat.cause_cc      = cause_unit_r[UNIT_CC];
    o_stat.cause_mod     = cause_unit_r[UNIT_MOD];
    o_stat.frame_lost    = frame_lost_r;
    o_stat.apex_lost     = apex_lost_r;
    o_stat.outer_phase   = tick_r[1:0];
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_load_after_request :
  assert property (disable iff (!i_rst_n) o_shadow_wr |-> $past(i_shadow_req));

  a_no_load_at_apex :
  assert property (disable iff (!i_rst_n) i_apex |-> !o_shadow_wr);

  a_load_within_limit :
  assert property (disable iff (!i_rst_n) load |-> 32'(lat) <= 32'(i_cfg.lat_limit));

  a_no_load_after_overrun :
  assert property (disable iff (!i_rst_n) load |-> !tick_overrun_r && !overrun_now);

  a_one_load_per_tick :
  assert property (disable iff (!i_rst_n) load |-> !req_seen_r);

  a_overrun_raises_fault :
  assert property (disable iff (!i_rst_n) o_overrun_evt |-> o_fault);

  a_watchdog_raises_fault :
  assert property (disable iff (!i_rst_n) o_watchdog_evt |-> o_fault);

  logic any_cause;
  assign any_cause = cause_late_r || |cause_unit_r;

  a_overrun_never_silent :
  assert property (disable iff (!i_rst_n) overrun_now |=> overrun_r && any_cause);
`endif

endmodule
