// PWM and gate stage
module imb_pwm
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  pwm_cfg_t               i_cfg,
    input  logic                   i_gate_en,
    input  logic                   i_trip,
    input  logic                   i_clear,
    input  logic                   i_shadow_wr,
    input  shadow_t                i_shadow,
    input  logic                   i_sync_s,
    output logic                   o_sync,
    output logic      [N_GATE-1:0] o_gate,
    output logic                   o_apex,
    output logic                   o_apex_peak,
    output cnt_t                   o_to_apex,
    output cnt_t                   o_carrier,
    output cnt_t                   o_t_half,
    output logic                   o_gates_off,
    output logic                   o_interlock,
    output pwm_stat_t              o_stat
);

  localparam cnt_t HOLD_TO_APEX = cnt_t'(DT_MAX + 3);

  logic unit_rst_n;
  logic hold;
  logic [DT_W-1:0] release_count;
  logic trip_r;
  logic gate_en_r;
  logic [DT_W-1:0] dead_less_r;

  logic apex;
  logic rising;
  cnt_t to_apex;
  cnt_t carrier;
  cnt_t length;
  logic sync_seen;
  leg_state_e [N_PH-1:0] req;
  leg_state_e [N_PH-1:0] target;
  logic [N_GATE-1:0] gate_nxt;
  logic [N_GATE-1:0] gate;
  logic error;
  logic stop;
  logic run;
  logic [DT_W-1:0] dead_time;

  logic unused_cfg;

  assign unused_cfg = ^{i_cfg.reserved_mode, i_cfg.reserved_half};

  // The whole unit stays in reset until the gate stage releases it.
  assign unit_rst_n = i_rst_n && !hold;

  // register the control inputs
  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      trip_r <= 1'b0;
      gate_en_r <= 1'b0;
    end else begin
      trip_r <= i_trip;
      gate_en_r <= i_gate_en;
    end
  end

  // take a new dead time at the apex
  assign dead_time = (i_cfg.dead_time == '0) ? DT_W'(1) : i_cfg.dead_time;

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n || apex) dead_less_r <= dead_time - 1'b1;
  end

  imb_pwm_carrier u_carrier (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n),
      .i_t_half     (i_cfg.t_half),
      .i_sync_limit (i_cfg.sync_limit),
      .i_sync_follow(i_cfg.sync_follow),
      .i_sync_s     (i_sync_s),
      .o_apex       (apex),
      .o_apex_peak  (o_apex_peak),
      .o_rising     (rising),
      .o_to_apex    (to_apex),
      .o_carrier    (carrier),
      .o_length     (length),
      .o_t_half     (o_t_half),
      .o_sync       (o_sync),
      .o_sync_seen  (sync_seen)
  );

  // shadow writes are ignored while the unit is held
  imb_pwm_mod u_mod (
      .i_clk      (i_clk),
      .i_rst_n    (unit_rst_n),
      .i_shadow_wr(i_shadow_wr),
      .i_shadow   (i_shadow),
      .i_apex     (apex),
      .i_rising   (rising),
      .i_length   (length),
      .i_carrier  (carrier),
      .i_min_pulse(i_cfg.min_pulse),
      .o_req      (req)
  );

  // run only while enabled, untripped and free of interlock errors
  assign stop = trip_r || error;
  assign run  = gate_en_r && !stop;

  for (genvar p = 0; p < N_PH; p++) begin : g_leg
    assign target[p] = run ? req[p] : LEG_OFF;

    imb_pwm_leg u_leg (
        .i_clk      (i_clk),
        .i_rst_n    (unit_rst_n),
        .i_dead_less(dead_less_r),
        .i_target   (target[p]),
        .i_gate     (gate[4*p+:4]),
        .o_gate_nxt (gate_nxt[4*p+:4])
    );
  end

  imb_pwm_lock u_lock (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_gate_nxt (gate_nxt),
      .i_stop     (stop),
      .i_clear    (i_clear),
      .o_gate     (gate),
      .o_error    (error),
      .o_hold     (hold),
      .o_release  (release_count),
      .o_gates_off(o_gates_off)
  );

  // outputs
  assign o_gate = gate;
  assign o_apex = apex;
  assign o_carrier = carrier;
  assign o_interlock = error;
  assign o_to_apex = hold ? HOLD_TO_APEX - cnt_t'(release_count) : to_apex;

  always_comb begin
    o_stat = '0;
    o_stat.length = length;
    o_stat.gate = gate;
    o_stat.sync_seen = sync_seen;
    o_stat.hold = hold;
    o_stat.gate_en = gate_en_r;
    o_stat.trip = trip_r;
    o_stat.gates_off = o_gates_off;
    o_stat.interlock = error;
    o_stat.rising = rising;
    o_stat.carrier = carrier;
  end

`ifndef SYNTHESIS
  // trip: outer gates low two clocks after the input, and nothing rises
  a_trip_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trip |-> ##2 ((gate & 12'h999) == '0 && (gate & ~$past(
      gate
  )) == '0));

  // an interlock error stops the unit like a trip
  a_interlock_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error |=> (gate & 12'h999) == '0);

  // the apex arrives when announced
  a_to_apex_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_to_apex == cnt_t'(1) |=> apex);
`endif

`ifdef FORMAL
  logic init_r = 1'b1;
  logic trip_d1_r = 1'b0;
  logic trip_d2_r = 1'b0;
  logic [N_GATE-1:0] gate_d_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    trip_d1_r <= i_trip;
    trip_d2_r <= trip_d1_r;
    gate_d_r <= gate;
  end

  // start from a reset clock
  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // trip bound at the pwm share of two clocks
  f_trip_outer :
  assert property (@(posedge i_clk) !trip_d2_r || (gate & 12'h999) == '0);
  f_trip_no_rise :
  assert property (@(posedge i_clk) !trip_d2_r || (gate & ~gate_d_r) == '0);
`endif

endmodule
