// PWM carrier and sync
module imb_pwm_carrier
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [14:0] i_t_half,
    input  logic [ 7:0] i_sync_limit,
    input  logic        i_sync_follow,
    input  logic        i_sync_s,
    output logic        o_apex,
    output logic        o_apex_peak,
    output logic        o_rising,
    output cnt_t        o_to_apex,
    output cnt_t        o_carrier,
    output cnt_t        o_length,
    output cnt_t        o_t_half,
    output logic        o_sync,
    output logic        o_sync_seen
);

  localparam int unsigned AGE_W = 17;
  localparam int unsigned ERR_W = 19;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // The master valley lies two clocks before the edge is seen (the o_sync
  // flop and the synchronizer), and the lag is taken three clocks before
  // the follower's own valley.
  localparam int unsigned SYNC_LAG = 5;

  typedef logic signed [ERR_W-1:0] err_t;

  cnt_t to_apex_r;
  cnt_t carrier_r;
  cnt_t length_r;
  cnt_t length_next_r;
  cnt_t t_half_next_r;
  cnt_t t_half_r;
  logic rising_r;
  logic apex_r;
  logic sync_out_r;
  logic sync_d_r;
  logic sync_seen_r;
  logic [AGE_W-1:0] age_r;
  err_t want_r;
  err_t rest_r;

  cnt_t t_eff;
  logic last;
  logic pre;
  logic early;
  logic edge_seen;
  logic [AGE_W-1:0] age_nxt;
  err_t lag;
  err_t t_one;
  err_t t_two;
  err_t t_three;
  err_t want;
  err_t limit;
  err_t step;
  err_t rest_nxt;
  logic seen_nxt;

  // clamp the half period from below
  assign t_eff = (cnt_t'(i_t_half) < cnt_t'(PWM_T_HALF_MIN))
      ? cnt_t'(PWM_T_HALF_MIN) : cnt_t'(i_t_half);

  assign last = (to_apex_r == cnt_t'(1));
  assign pre = (to_apex_r == cnt_t'(2));
  assign early = (to_apex_r == cnt_t'(3));

  // age the last sync edge
  assign edge_seen = i_sync_s && !sync_d_r;
  assign age_nxt = edge_seen ? '0 : (age_r == AGE_MAX ? AGE_MAX : age_r + 1'b1);

  // find the shift that puts the coming valley on the master valley
  always_comb begin
    lag = err_t'(age_nxt) + err_t'(SYNC_LAG);
    t_one = err_t'(t_eff);
    t_two = t_one <<< 1;
    t_three = t_two + t_one;
    seen_nxt = i_sync_follow && (lag < t_three);
    if (!seen_nxt) want = '0;
    else if (lag <= t_one) want = -lag;
    else want = t_two - lag;
  end

  // split the correction over the next two half periods
  always_comb begin
    limit = err_t'(i_sync_limit);
    step  = rising_r ? rest_r : want_r;
    if (step > limit) step = limit;
    else if (step < -limit) step = -limit;
    rest_nxt = rising_r ? '0 : want_r - step;
  end

  // measure the lag three clocks before a valley
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      want_r <= '0;
      sync_seen_r <= 1'b0;
    end else if (early && !rising_r) begin
      want_r <= want;
      sync_seen_r <= seen_nxt;
    end
  end

  // sample length and correction two clocks before the apex
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      length_next_r <= cnt_t'(PWM_T_HALF_RESET);
      t_half_next_r <= cnt_t'(PWM_T_HALF_RESET);
      rest_r <= '0;
    end else if (pre) begin
      length_next_r <= cnt_t'(err_t'(t_eff) + step);
      t_half_next_r <= t_eff;
      rest_r <= rest_nxt;
    end
  end

  // count the half period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      to_apex_r <= cnt_t'(2);
      carrier_r <= cnt_t'(2);
      length_r <= cnt_t'(PWM_T_HALF_RESET);
      t_half_r <= cnt_t'(PWM_T_HALF_RESET);
      rising_r <= 1'b0;
      apex_r <= 1'b0;
      sync_out_r <= 1'b0;
    end else if (last) begin
      to_apex_r <= length_next_r;
      length_r <= length_next_r;
      t_half_r <= t_half_next_r;
      rising_r <= !rising_r;
      carrier_r <= rising_r ? length_next_r : '0;
      apex_r <= 1'b1;
      sync_out_r <= !rising_r;
    end else begin
      to_apex_r <= to_apex_r - 1'b1;
      carrier_r <= rising_r ? carrier_r + 1'b1 : carrier_r - 1'b1;
      apex_r <= 1'b0;
      sync_out_r <= 1'b0;
    end
  end

  // track the sync input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_d_r <= 1'b1;
      age_r <= AGE_MAX;
    end else begin
      sync_d_r <= i_sync_s;
      age_r <= age_nxt;
    end
  end

  assign o_apex = apex_r;
  assign o_apex_peak = apex_r && !rising_r;
  assign o_rising = rising_r;
  assign o_to_apex = to_apex_r;
  assign o_carrier = carrier_r;
  assign o_length = length_r;
  assign o_t_half = t_half_r;
  assign o_sync = sync_out_r;
  assign o_sync_seen = sync_seen_r;

`ifndef SYNTHESIS
  // keep the carrier inside its half period
  a_carrier_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carrier_r <= length_r);
  a_to_apex_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) to_apex_r != '0);
  a_apex_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last |=> apex_r);
  a_length_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (length_r <= t_half_r + 16'd255) && (length_r + 16'd255 >= t_half_r));
`endif

endmodule
