// PWM reference model
module pwm_ref
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input pwm_cfg_t         cfg,
    input logic             gate_en,
    input logic             trip,
    input logic             clear,
    input logic             shadow_wr,
    input shadow_t          shadow_in,
    input logic             sync_s,
    input logic             inject_en,
    input logic      [11:0] inject
);

  localparam int NEVER = -1_000_000_000;

  // state of the current clock, as seen at the pins
  logic [11:0] gate = '0;
  logic apex = 0;
  logic sync_out = 0;
  logic gates_off = 1;
  logic interlock = 0;
  logic hold = 1;
  int to_apex_out;
  int carrier_out;
  int t_half_out = PWM_T_HALF_RESET;
  logic [3:0] req[3];
  shadow_t active = '0;
  int dead_time = PWM_DEAD_TIME_RESET;
  logic rising = 0;

  // internal state
  longint cycle = 0;
  int low_run = 0;
  int high_run = 0;
  logic trip_q = 0;
  logic en_q = 0;
  int half_len = PWM_T_HALF_RESET;
  int pos = PWM_T_HALF_RESET - 2;
  int next_len = PWM_T_HALF_RESET;
  int t_next = PWM_T_HALF_RESET;
  int rest = 0;
  int want_q = 0;
  longint last_edge = NEVER;
  logic sync_prev = 1;
  shadow_t shadow = '0;
  int half_mode[3] = '{0, 0, 0};
  int carrier_d = 0;
  longint low_since[12];

  initial begin
    for (int p = 0; p < 3; p++) req[p] = LEG_O;
    for (int k = 0; k < 12; k++) low_since[k] = 0;
  end

  function automatic int t_eff(input pwm_cfg_t c);
    return (int'(c.t_half) < PWM_T_HALF_MIN) ? PWM_T_HALF_MIN : int'(c.t_half);
  endfunction

  function automatic int clamp(input int v, input int lim);
    return v > lim ? lim : (v < -lim ? -lim : v);
  endfunction

  function automatic bit legal(input logic [3:0] s);
    return s inside {LEG_OFF, LEG_S2, LEG_S3, LEG_O, LEG_P, LEG_N};
  endfunction

  function automatic bit forbidden(input logic [3:0] now, input logic [3:0] want);
    logic [3:0] up;
    logic [3:0] down;
    up = want & ~now;
    down = now & ~want;
    if (!legal(want)) return 1;
    if (up[3] && now[1] || up[1] && now[3] || up[2] && now[0] || up[0] && now[2]) return 1;
    if (up[3] && !now[2] || up[0] && !now[1]) return 1;
    if (down[2] && now[3] || down[1] && now[0]) return 1;
    return 0;
  endfunction

  // one sequencer step; ok[k] says switch k (3 = S1 .. 0 = S4) is settled
  function automatic logic [3:0] step(input logic [3:0] s, input logic [3:0] tgt,
                                      input logic [3:0] ok);
    case (s)
      LEG_P: return tgt == LEG_P ? LEG_P : LEG_S2;
      LEG_N: return tgt == LEG_N ? LEG_N : LEG_S3;
      LEG_O:
      case (tgt)
        LEG_P: return ok[0] ? LEG_S2 : LEG_O;
        LEG_N: return ok[3] ? LEG_S3 : LEG_O;
        LEG_OFF: return {1'b0, !ok[3], !ok[0], 1'b0};
        default: return LEG_O;
      endcase
      LEG_S2:
      case (tgt)
        LEG_P: return ok[1] ? LEG_P : LEG_S2;
        LEG_OFF: return ok[3] ? LEG_OFF : LEG_S2;
        default: return ok[3] ? LEG_O : LEG_S2;
      endcase
      LEG_S3:
      case (tgt)
        LEG_N: return ok[2] ? LEG_N : LEG_S3;
        LEG_OFF: return ok[0] ? LEG_OFF : LEG_S3;
        default: return ok[0] ? LEG_O : LEG_S3;
      endcase
      LEG_OFF:
      case (tgt)
        LEG_P: return ok[0] ? LEG_S2 : LEG_OFF;
        LEG_N: return ok[3] ? LEG_S3 : LEG_OFF;
        LEG_O: return {1'b0, ok[0], ok[3], 1'b0};
        default: return LEG_OFF;
      endcase
      default: return s & 4'b0110;
    endcase
  endfunction

  // minimum-pulse outcome of a half period: 0 normal, 1 all O, 2 all active
  function automatic int half_rule(input int cmp, input int len, input bit up, input int min);
    int below;
    int act;
    int gap;
    below = up ? cmp : (cmp > 0 ? cmp - 1 : 0);
    act = below < len ? below : len;
    gap = len - act;
    if (act > 0 && act < min) return 1;
    if (gap > 0 && gap < min) return 2;
    return 0;
  endfunction

  always_comb begin
    to_apex_out = hold ? 258 - (high_run > 255 ? 255 : high_run) : half_len - pos;
    carrier_out = rising ? pos : half_len - pos;
  end

  always @(posedge clk) begin
    bit unit_rst;
    bit inner_clear;
    bit run;
    bit stop;
    bit bad;
    logic [11:0] gate_n;
    int to_apex;

    unit_rst = !rst_n || hold;
    inner_clear = hold && (low_run >= 255 || high_run >= 255);
    run = en_q && !trip_q && !interlock;
    stop = trip_q || interlock;
    bad = 0;
    to_apex = half_len - pos;

    // gates
    if (unit_rst) begin
      gate_n = inner_clear ? '0 : gate & 12'h666;
    end else begin
      bit bad_leg[3];
      for (int p = 0; p < 3; p++) begin
        logic [3:0] now;
        logic [3:0] want;
        logic [3:0] ok;
        now = gate[4*p+:4];
        for (int k = 0; k < 4; k++)
          ok[k] = !now[k] && (cycle - low_since[4*p+k] + 1 >= dead_time);
        want = step(now, run ? req[p] : LEG_OFF, ok);
        if (inject_en) want = inject[4*p+:4];
        if (stop) want = want & now & 4'b0110;
        bad_leg[p] = forbidden(now, want);
        if (bad_leg[p]) bad = 1;
        gate_n[4*p+:4] = want;
      end
      // a forced clock raises nothing anywhere
      for (int p = 0; p < 3; p++) begin
        if (bad_leg[p]) gate_n[4*p+:4] = gate[4*p+:4] & 4'b0110;
        else if (bad) gate_n[4*p+:4] = gate_n[4*p+:4] & gate[4*p+:4];
      end
    end
    for (int k = 0; k < 12; k++) begin
      if (unit_rst || (gate[k] && !gate_n[k])) low_since[k] = cycle + 1;
    end

    if (unit_rst) interlock <= 0;
    else if (bad) interlock <= 1;
    else if (clear) interlock <= 0;

    // dead time and control inputs
    if (unit_rst || apex) dead_time <= cfg.dead_time == 0 ? 1 : int'(cfg.dead_time);
    trip_q <= unit_rst ? 0 : trip;
    en_q <= unit_rst ? 0 : gate_en;

    // modulator
    if (unit_rst) begin
      shadow <= '0;
      active <= '0;
      half_mode <= '{0, 0, 0};
      carrier_d <= 0;
      for (int p = 0; p < 3; p++) req[p] <= LEG_O;
    end else begin
      if (shadow_wr) shadow <= shadow_in;
      if (apex) begin
        active <= shadow;
        for (int p = 0; p < 3; p++)
          half_mode[p] <= half_rule(int'(shadow.cmp[p]), half_len, rising, int'(cfg.min_pulse));
      end
      carrier_d <= carrier_out;
      for (int p = 0; p < 3; p++) begin
        bit act;
        act = half_mode[p] == 2 || (half_mode[p] == 0 && carrier_d < int'(active.cmp[p]));
        req[p] <= !act ? LEG_O : (active.upper[p] ? LEG_P : LEG_N);
      end
    end

    // carrier and sync
    if (unit_rst) begin
      half_len = PWM_T_HALF_RESET;
      pos = PWM_T_HALF_RESET - 2;
      rising = 0;
      apex <= 0;
      sync_out <= 0;
      next_len = PWM_T_HALF_RESET;
      t_next = PWM_T_HALF_RESET;
      t_half_out <= PWM_T_HALF_RESET;
      rest = 0;
      want_q = 0;
      last_edge = NEVER;
      sync_prev = 1;
    end else begin
      if (sync_s && !sync_prev) last_edge = cycle;
      sync_prev = sync_s;
      if (to_apex == 3 && !rising) begin
        int t;
        int lag;
        t = t_eff(cfg);
        // the master valley is taken two clocks before its pulse is seen
        lag = int'((cycle + 3) - (last_edge - 2));
        if (last_edge == NEVER || !cfg.sync_follow || lag >= 3 * t) want_q = 0;
        else if (lag <= t) want_q = -lag;
        else want_q = 2 * t - lag;
      end
      if (to_apex == 2) begin
        int t;
        int s;
        t = t_eff(cfg);
        if (rising) begin
          s = clamp(rest, int'(cfg.sync_limit));
          rest = 0;
        end else begin
          s = clamp(want_q, int'(cfg.sync_limit));
          rest = want_q - s;
        end
        next_len = t + s;
        t_next = t;
      end
      if (to_apex == 1) begin
        rising = !rising;
        half_len = next_len;
        pos = 0;
        t_half_out <= t_next;
        apex <= 1;
        sync_out <= rising;
      end else begin
        pos = pos + 1;
        apex <= 0;
        sync_out <= 0;
      end
    end

    // reset runs and hold
    if (!rst_n) hold <= 1;
    else if (hold && high_run >= 255) hold <= 0;
    if (!rst_n) begin
      low_run = low_run + 1;
      high_run = 0;
    end else begin
      high_run = high_run + 1;
      low_run = 0;
    end

    gate <= gate_n;
    gates_off <= gate_n == '0;
    cycle++;
  end

endmodule
