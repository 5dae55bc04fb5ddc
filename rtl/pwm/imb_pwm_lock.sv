// Gate interlock and output stage
module imb_pwm_lock
  import imb_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [N_GATE-1:0] i_gate_nxt,
    input  logic              i_stop,
    input  logic              i_clear,
    output logic [N_GATE-1:0] o_gate,
    output logic              o_error,
    output logic              o_hold,
    output logic [  DT_W-1:0] o_release,
    output logic              o_gates_off
);

  localparam logic [3:0] OUTER = 4'b1001;
  localparam logic [3:0] INNER = 4'b0110;
  localparam logic [DT_W-1:0] COUNT_END = DT_W'(DT_MAX);

  logic [N_GATE-1:0] gate_r;
  logic [DT_W-1:0] reset_len_r;
  logic [DT_W-1:0] release_r;
  logic hold_r;
  logic error_r;
  logic gates_off_r;

  logic [N_GATE-1:0] gate_nxt;
  logic [N_GATE-1:0] want;
  logic [N_GATE-1:0] checked;
  logic [N_PH-1:0] bad;
  logic inner_clear;
  logic forced;

  function automatic logic legal(input logic [3:0] state);
    return state inside {LEG_OFF, LEG_S2, LEG_S3, LEG_O, LEG_P, LEG_N};
  endfunction

  // Reject a state outside the six, a switch rising beside its high
  // complement, an outer switch rising without its inner, and an inner
  // switch falling under its outer.
  function automatic logic forbidden(input logic [3:0] now, input logic [3:0] next);
    logic [3:0] rise;
    logic [2:1] fall;
    logic beside;
    logic order;
    rise = next & ~now;
    fall = now[2:1] & ~next[2:1];
    beside = (rise[3] && now[1]) || (rise[1] && now[3])
        || (rise[2] && now[0]) || (rise[0] && now[2]);
    order = (rise[3] && !now[2]) || (rise[0] && !now[1])
        || (fall[2] && now[3]) || (fall[1] && now[0]);
    return !legal(next) || beside || order;
  endfunction

  // check every leg in front of the output flops
  always_comb begin
    for (int p = 0; p < N_PH; p++) begin
      logic [3:0] now;
      now = gate_r[4*p+:4];
      want[4*p+:4] = i_gate_nxt[4*p+:4];

      // while stopped nothing rises and the outer pair is held low
      if (i_stop) want[4*p+:4] = want[4*p+:4] & now & INNER;

      bad[p] = forbidden(now, want[4*p+:4]);
    end
  end

  // A forced clock raises no gate in any leg. The forbidden leg keeps its
  // previous inner pair and drops the outer pair.
  always_comb begin
    for (int p = 0; p < N_PH; p++) begin
      logic [3:0] now;
      now = gate_r[4*p+:4];
      if (bad[p]) checked[4*p+:4] = now & INNER;
      else if (|bad) checked[4*p+:4] = want[4*p+:4] & now;
      else checked[4*p+:4] = want[4*p+:4];
    end
  end

  // time the reset and the release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (reset_len_r != COUNT_END) reset_len_r <= reset_len_r + 1'b1;
      release_r <= '0;
      hold_r <= 1'b1;
    end else begin
      reset_len_r <= '0;
      if (release_r != COUNT_END) release_r <= release_r + 1'b1;
      if (hold_r && release_r == COUNT_END) hold_r <= 1'b0;
    end
  end

  // Inner gates fall after the maximum dead time of reset, or the maximum
  // dead time after it ends. The reset-length count is unknown in a netlist
  // started from X, so only the release count ends the hold.
  assign inner_clear = hold_r && (reset_len_r == COUNT_END || release_r == COUNT_END);

  always_comb begin
    gate_nxt = checked;
    if (!i_rst_n || hold_r) begin
      for (int p = 0; p < N_PH; p++) begin
        gate_nxt[4*p+:4] = inner_clear ? 4'b0000 : (gate_r[4*p+:4] & INNER);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    gate_r <= gate_nxt;
    gates_off_r <= (gate_nxt == '0);
  end

  // latch a forced clock until the host clears it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || hold_r) error_r <= 1'b0;
    else if (|bad) error_r <= 1'b1;
    else if (i_clear) error_r <= 1'b0;
  end

  assign o_gate = gate_r;
  assign forced = !hold_r && (|bad);
  assign o_error = error_r;
  assign o_hold = hold_r;
  assign o_release = release_r;
  assign o_gates_off = gates_off_r;

`ifndef SYNTHESIS
  // only the six states reach the pins
  for (genvar p = 0; p < N_PH; p++) begin : g_check
    a_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) legal(gate_r[4*p+:4]));
    a_no_bad_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || hold_r) !forbidden(
        gate_r[4*p+:4], gate_nxt[4*p+:4]
    ));
  end

  // a forced clock raises no gate
  a_forced_no_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forced |=> (gate_r & ~$past(
      gate_r
  )) == '0);

  // stopped: outer gates low next clock and nothing rises
  a_stop_outer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |=> (gate_r & {N_PH{OUTER}}) == '0 && (gate_r & ~$past(
      gate_r
  )) == '0);

  // reset clears the outer gates at its first edge
  a_reset_outer :
  assert property (@(posedge i_clk) !i_rst_n |=> (gate_r & {N_PH{OUTER}}) == '0);
  a_hold_no_rise :
  assert property (@(posedge i_clk) (!i_rst_n || hold_r) |=> (gate_r & ~$past(gate_r)) == '0);
  a_gates_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gates_off == (gate_r == '0));
`endif

`ifdef FORMAL_RESET_RUN
  // Count reset clocks from the first one seen, whatever the state before it
  logic [8:0] reset_run_r = '0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) reset_run_r <= '0;
    else if (!reset_run_r[8]) reset_run_r <= reset_run_r + 1'b1;
  end

  // reset-length count keeps up with the run
  f_reset_len_follows :
  assert property (@(posedge i_clk)
    reset_run_r == '0 || reset_run_r[8] || (hold_r && reset_len_r >= reset_run_r[7:0]));

  // inner gates low after 256 reset clocks from any state
  f_reset_inner_any_state :
  assert property (@(posedge i_clk) !reset_run_r[8] || gate_r == '0);
`elsif FORMAL
  logic [N_GATE-1:0] gate_d_r;
  logic forced_d_r = 1'b0;
  logic stop_d_r = 1'b0;
  logic reset_d_r = 1'b0;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    gate_d_r   <= gate_r;
    forced_d_r <= forced;
    stop_d_r   <= i_stop;
    reset_d_r  <= !i_rst_n;
    started_r  <= started_r || !i_rst_n;
  end

  // forced clock never raises a gate
  f_forced_no_rise :
  assert property (@(posedge i_clk) !forced_d_r || (gate_r & ~gate_d_r) == '0);

  // no forbidden state at the pins once reset has been seen
  f_legal_a :
  assert property (@(posedge i_clk) !started_r || legal(gate_r[3:0]));
  f_legal_b :
  assert property (@(posedge i_clk) !started_r || legal(gate_r[7:4]));
  f_legal_c :
  assert property (@(posedge i_clk) !started_r || legal(gate_r[11:8]));

  // stop drives the outer gates low in one clock
  f_stop_outer :
  assert property (@(posedge i_clk) !stop_d_r || (gate_r & {N_PH{OUTER}}) == '0);
  f_reset_outer :
  assert property (@(posedge i_clk) !reset_d_r || (gate_r & {N_PH{OUTER}}) == '0);
`endif

endmodule
