// Protection and fault latch
module imb_prot
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  prot_cfg_t               i_cfg,
    output prot_stat_t              o_stat,
    input  logic                    i_bit_push,
    input  logic       [  N_CH-1:0] i_bits,
    input  logic       [N_GATE-1:0] i_gate,
    input  logic       [2*N_PH-1:0] i_desat_s,
    input  logic                    i_trip_n_s,
    input  logic                    i_run,
    input  logic                    i_sd_clk_missing,
    input  logic       [  N_CH-1:0] i_stuck,
    input  logic       [  N_CH-1:0] i_sat,
    input  logic                    i_interlock,
    input  logic                    i_overrun_evt,
    input  logic                    i_watchdog_evt,
    input  logic                    i_los_evt,
    input  logic                    i_sup_trip_evt,
    input  logic                    i_host_trip,
    input  logic                    i_clear,
    output logic                    o_trip,
    output logic                    o_gate_block,
    output logic                    o_tripped,
    output logic                    o_fault_evt,
    output logic                    o_clear_refused_evt
);

  localparam logic [N_GATE-1:0] OUTER_GATES = 12'h999;

  // sources that hold a clear back, and levels that a clear must not relatch
  localparam flt_vec_t REFUSE = flt_vec_t'((1 << FLT_DESAT) | (1 << FLT_OC) | (1 << FLT_DC_OV) |
      (1 << FLT_SD_CLK) | (1 << FLT_STUCK) | (1 << FLT_SAT) | (1 << FLT_DC_UV));
  localparam flt_vec_t PASS_LEVEL = flt_vec_t'((1 << FLT_INTERLOCK) | (1 << FLT_TRIP_IN));
  localparam flt_vec_t TRIP_IN = flt_vec_t'(1 << FLT_TRIP_IN);
  localparam flt_vec_t LOCAL = ~(TRIP_IN | flt_vec_t'(1));

  logic [N_GATE-1:0] gate_prev_r;
  flt_vec_t latched_r;
  fault_e first_r;
  logic [PROT_SETTLE_W-1:0] settle_r;
  logic trip_r;
  logic clear_refused_r;

  logic [N_PH-1:0] phase_edge;
  logic [2*N_PH-1:0] turn_on;
  logic filt_valid;
  logic filt_group;
  logic [PROT_N_LANE-1:0][PROT_THR_W-1:0] filt_value;
  logic [PROT_N_OC-1:0] oc;
  logic [1:0] ov;
  logic uv;
  logic [2*N_PH-1:0] desat;
  logic trip_in;

  flt_vec_t source;
  flt_vec_t active;
  flt_vec_t take;
  flt_vec_t keep;
  flt_vec_t latched_nxt;
  fault_e take_first;
  logic refuse;
  logic clear_ok;
  logic trip_in_held;
  logic tripped;
  logic [PROT_SETTLE_W-1:0] settle_load;

  logic unused;
  assign unused = ^{
    i_stuck[N_CH-1],
    i_sat[N_CH-1],
    i_bits[N_CH-1:CH_VN+1],
    i_bits[PROT_CH_FIRST-1:0],
    i_cfg.reserved_filt,
    i_cfg.reserved_settle,
    i_cfg.reserved_glitch,
    i_cfg.reserved_desat_blank,
    i_cfg.reserved_oc_blank,
    i_cfg.reserved_hyst,
    i_cfg.reserved_en,
    i_cfg.reserved_en0
  };

  // find switching edges and turn-ons on the gate pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gate_prev_r <= '0;
    else gate_prev_r <= i_gate;
  end

  always_comb begin
    for (int p = 0; p < int'(N_PH); p++) begin
      phase_edge[p]  = i_gate[4*p+:4] != gate_prev_r[4*p+:4];
      turn_on[2*p]   = |(i_gate[4*p+2+:2] & ~gate_prev_r[4*p+2+:2]);
      turn_on[2*p+1] = |(i_gate[4*p+:2] & ~gate_prev_r[4*p+:2]);
    end
  end

  imb_prot_sinc2 u_sinc2 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_shift   (i_cfg.shift),
      .i_bit_push(i_bit_push),
      .i_bits    (i_bits[CH_VN:PROT_CH_FIRST]),
      .o_valid   (filt_valid),
      .o_group   (filt_group),
      .o_value   (filt_value)
  );

  imb_prot_cmp u_cmp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_oc_hi(i_cfg.oc_hi),
      .i_oc_lo(i_cfg.oc_lo),
      .i_dc_ov(i_cfg.dc_ov),
      .i_dc_uv(i_cfg.dc_uv),
      .i_hyst(i_cfg.hyst),
      .i_oc_blank(i_cfg.oc_blank),
      .i_valid(filt_valid),
      .i_group(filt_group),
      .i_value(filt_value),
      .i_edge (phase_edge),
      .o_oc   (oc),
      .o_ov   (ov),
      .o_uv   (uv)
  );

  imb_prot_pin u_pin (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desat_blank (i_cfg.desat_blank),
      .i_desat_glitch(i_cfg.desat_glitch),
      .i_trip_glitch (i_cfg.trip_glitch),
      .i_desat_s     (i_desat_s),
      .i_turn_on     (turn_on),
      .i_trip_n_s    (i_trip_n_s),
      .o_desat       (desat),
      .o_trip_in     (trip_in)
  );

  // gather the sources in fault_e order, highest code first
  assign source = {
    i_host_trip,
    i_sup_trip_evt,
    i_los_evt,
    i_watchdog_evt,
    i_overrun_evt,
    uv && i_run,
    |i_sat[CH_VN:0],
    |i_stuck[CH_VN:0],
    i_sd_clk_missing,
    trip_in,
    |ov,
    |oc,
    |desat,
    i_interlock,
    1'b0
  };

  assign active = source & {i_cfg.en, 1'b0};

  // decide the clear
  assign tripped = latched_r != '0;
  assign refuse = (active & REFUSE) != '0;
  assign clear_ok = i_clear && !refuse;

  // The trip input waits until the last clock of the settling time, where it
  // is sampled so that a held bus keeps the gates blocked without a gap.
  assign trip_in_held = settle_r > PROT_SETTLE_W'(1);

  always_comb begin
    take = active;
    if (clear_ok) take &= ~PASS_LEVEL;
    if (trip_in_held) take &= ~TRIP_IN;
  end

  assign keep = clear_ok ? '0 : latched_r;
  assign latched_nxt = keep | take;

  // lowest code first
  always_comb begin
    take_first = FLT_NONE;
    for (int n = N_FLT - 1; n > 0; n--) begin
      if (take[n]) take_first = fault_e'(n);
    end
  end

  // latch the sources and record the first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latched_r <= '0;
      first_r <= FLT_NONE;
      trip_r <= 1'b0;
    end else begin
      latched_r <= latched_nxt;
      trip_r <= (latched_nxt & LOCAL) != '0;
      if (keep == '0) first_r <= take_first;
    end
  end

  // start the settling time when a clear releases a trip
  assign settle_load = (i_cfg.settle == '0) ? PROT_SETTLE_W'(1) : i_cfg.settle;

  // A reset forgets the SETTLE that the host chose for its bus, so the unit
  // leaves reset in the longest settling time to avoid latching the echo of
  // the o_trip that the reset released.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '1;
    end else if (clear_ok && tripped) begin
      settle_r <= settle_load;
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  // keep the outcome of the last clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_refused_r <= 1'b0;
    else if (i_clear) clear_refused_r <= refuse;
  end

  // outputs
  assign o_trip = trip_r;
  assign o_tripped = tripped;
  assign o_gate_block = tripped || settle_r != '0;
  assign o_fault_evt = (take & ~keep) != '0;
  assign o_clear_refused_evt = i_clear && refuse;

  always_comb begin
    o_stat = '0;
    o_stat.first = first_r;
    o_stat.tripped = tripped;
    o_stat.clear_refused = clear_refused_r;
    o_stat.settling = settle_r != '0;
    o_stat.latched = latched_r[N_FLT-1:1];
    o_stat.active = active[N_FLT-1:1];
    o_stat.oc = oc;
    o_stat.ov = ov;
    o_stat.uv = uv;
    o_stat.desat = desat;
    o_stat.trip_in = trip_in;
  end

`ifndef SYNTHESIS
  // a latched source blocks the gates from the next clock
  a_take_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take != '0 |=> o_tripped && o_gate_block);

  // trip bound, where i_gate comes from the gate stage that o_gate_block stops
  a_trip_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take != '0 |-> ##3 (i_gate & OUTER_GATES) == '0);

  a_block_no_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gate_block |-> ##2 ((i_gate & OUTER_GATES) == '0 && (i_gate & ~$past(
      i_gate
  )) == '0));

  // only local faults drive the trip bus
  a_trip_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trip == ((latched_r & LOCAL) != '0));

  // the latch holds until an accepted clear
  a_latch_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_ok |=> (latched_r & $past(
      latched_r
  )) == $past(
      latched_r
  ));

  a_refused_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear_refused_evt |=> o_tripped);
`endif

`ifdef FORMAL
  logic init_r = 1'b1;
  logic take_d1_r = 1'b0;
  logic take_d2_r = 1'b0;
  logic take_d3_r = 1'b0;
  logic block_d1_r = 1'b0;
  logic block_d2_r = 1'b0;
  logic [N_GATE-1:0] gate_d_r;

  always_ff @(posedge i_clk) begin
    init_r   <= 1'b0;
    gate_d_r <= i_gate;
    if (!i_rst_n) begin
      take_d1_r  <= 1'b0;
      take_d2_r  <= 1'b0;
      take_d3_r  <= 1'b0;
      block_d1_r <= 1'b0;
      block_d2_r <= 1'b0;
    end else begin
      take_d1_r  <= take != '0;
      take_d2_r  <= take_d1_r;
      take_d3_r  <= take_d2_r;
      block_d1_r <= o_gate_block;
      block_d2_r <= block_d1_r;
    end
  end

  // start from a reset clock
  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  f_take_blocks :
  assert property (@(posedge i_clk) !take_d1_r || (o_tripped && o_gate_block));
  f_trip_bound :
  assert property (@(posedge i_clk) !take_d3_r || (i_gate & OUTER_GATES) == '0);
  f_block_outer :
  assert property (@(posedge i_clk) !block_d2_r || (i_gate & OUTER_GATES) == '0);
  f_block_no_rise :
  assert property (@(posedge i_clk) !block_d2_r || (i_gate & ~gate_d_r) == '0);
  f_trip_local :
  assert property (@(posedge i_clk) !i_rst_n || o_trip == ((latched_r & LOCAL) != '0));
`endif

endmodule
