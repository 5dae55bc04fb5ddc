// PWM compare sets and level requests
module imb_pwm_mod
  import imb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_shadow_wr,
    input  shadow_t               i_shadow,
    input  logic                  i_apex,
    input  logic                  i_rising,
    input  cnt_t                  i_length,
    input  cnt_t                  i_carrier,
    input  cnt_t                  i_min_pulse,
    output leg_state_e [N_PH-1:0] o_req
);

  typedef enum logic [1:0] {
    HALF_NORMAL = 2'd0,
    HALF_ALL_O = 2'd1,
    HALF_ALL_ACTIVE = 2'd2
  } half_e;

  shadow_t shadow_r;
  shadow_t active_r;
  half_e [N_PH-1:0] half_r;
  cnt_t carrier_d_r;
  leg_state_e [N_PH-1:0] req_r;

  half_e [N_PH-1:0] half_nxt;
  leg_state_e [N_PH-1:0] req_nxt;

  // pick the minimum-pulse outcome of the coming half period
  always_comb begin
    for (int p = 0; p < N_PH; p++) begin
      cnt_t below;
      cnt_t active_len;
      cnt_t o_len;
      logic drop_active;
      logic drop_o;

      // count carrier values below the compare
      if (i_rising || shadow_r.cmp[p] == '0) below = shadow_r.cmp[p];
      else below = shadow_r.cmp[p] - 1'b1;
      active_len = (below < i_length) ? below : i_length;
      o_len = i_length - active_len;

      drop_active = (active_len != '0) && (active_len < i_min_pulse);
      drop_o = (o_len != '0) && (o_len < i_min_pulse);
      if (drop_active) half_nxt[p] = HALF_ALL_O;
      else if (drop_o) half_nxt[p] = HALF_ALL_ACTIVE;
      else half_nxt[p] = HALF_NORMAL;
    end
  end

  // hold shadow and active sets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      active_r <= '0;
      half_r   <= {N_PH{HALF_NORMAL}};
    end else begin
      if (i_shadow_wr) shadow_r <= i_shadow;
      if (i_apex) begin
        active_r <= shadow_r;
        half_r   <= half_nxt;
      end
    end
  end

  // compare against the carrier of the previous clock
  always_comb begin
    for (int p = 0; p < N_PH; p++) begin
      logic active;
      case (half_r[p])
        HALF_ALL_O: active = 1'b0;
        HALF_ALL_ACTIVE: active = 1'b1;
        default: active = carrier_d_r < active_r.cmp[p];
      endcase
      if (!active) req_nxt[p] = LEG_O;
      else if (active_r.upper[p]) req_nxt[p] = LEG_P;
      else req_nxt[p] = LEG_N;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carrier_d_r <= '0;
      req_r <= {N_PH{LEG_O}};
    end else begin
      carrier_d_r <= i_carrier;
      req_r <= req_nxt;
    end
  end

  assign o_req = req_r;

`ifndef SYNTHESIS
  // active set changes only as a whole copy of the shadow at an apex
  a_active_only_at_apex :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apex |=> $stable(active_r));
  a_active_is_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apex |=> active_r == $past(shadow_r));
  a_shadow_whole_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shadow_wr |=> shadow_r == $past(
      i_shadow
  ));
`endif

`ifdef FORMAL
  logic apex_d_r = 1'b0;
  logic reset_d_r = 1'b1;
  shadow_t active_d_r;
  shadow_t shadow_d_r;

  always_ff @(posedge i_clk) begin
    apex_d_r   <= i_apex;
    reset_d_r  <= !i_rst_n;
    active_d_r <= active_r;
    shadow_d_r <= shadow_r;
  end

  // shadow atomicity
  f_active_at_apex :
  assert property (@(posedge i_clk) reset_d_r || apex_d_r || active_r == active_d_r);
  f_active_copy :
  assert property (@(posedge i_clk) reset_d_r || !apex_d_r || active_r == shadow_d_r);
`endif

endmodule
