// Switched NPC power stage, LCL filter and grid
module imb_tb_plant (
    input  logic        i_clk,
    input  logic [11:0] i_gate,
    output real         o_x   [12]
);

  import imb_pkg::*;
  import imb_tb_pkg::*;

  localparam real TWO_PI_3 = 2.0 * PI / 3.0;

  // a diode current below this is rounding noise and is taken as off
  localparam real I_FLOOR = 1.0e-6;

  // set the filter and grid, per unit
  real l1_pu = 0.10;
  real cf_pu = 0.05;
  real l2_pu = 0.04;
  real r1_pu = 0.005;
  real r2_pu = 0.005;
  real scr = 6.0;
  real x_over_r = 10.0;
  real grid_freq = 50.0;
  real grid_pu = 1.0;
  bit breaker_closed = 1;

  // set the sag (retained voltage per phase, jump in degrees)
  bit sag_enable = 0;
  real sag_start = 0.0;
  real sag_duration = 0.0;
  real sag_retained[3] = '{1.0, 1.0, 1.0};
  real sag_jump_deg = 0.0;

  // set the DC link sources
  real c_half = 10.0e-3;
  bit dc_stiff = 0;
  real vp_set = 600.0;
  real vn_set = 600.0;
  real pv_isc = 100.0;
  real pv_voc = 1200.0;
  real pv_vk = 20.0;
  real r_load = 0.0;
  real i_load = 0.0;

  // add sensor offsets in full scale
  real offset[12] = '{default: 0.0};
  real spare = 0.0;

  // hold the state in volts, amperes and seconds
  real t = 0.0;
  real theta = 0.0;
  real i1[3] = '{default: 0.0};
  real i2[3] = '{default: 0.0};
  real vc[3] = '{default: 0.0};
  real e[3] = '{default: 0.0};
  real vleg[3] = '{default: 0.0};
  real vp = 600.0;
  real vn = 600.0;
  real i_pv = 0.0;
  longint unsigned steps = 0;
  bit in_sag = 0;

  // track peaks and the link range between meter resets
  real i2_peak = 0.0;
  real i1_peak = 0.0;
  real vdc_min = 1.0e9;
  real vdc_max = 0.0;

  logic [1:0] sub = '0;
  logic [11:0] gate_hist[CLK_PER_BIT];
  real l1, l2, r1, r2, cf, lg, rg;

  // derive the circuit values
  function automatic void update_circuit();
    real zg;
    l1 = l1_pu * L_BASE;
    l2 = l2_pu * L_BASE;
    cf = cf_pu * C_BASE;
    r1 = r1_pu * Z_BASE;
    r2 = r2_pu * Z_BASE;
    if (scr > 0.0) begin
      zg = Z_BASE / scr;
      rg = zg / $sqrt(1.0 + x_over_r * x_over_r);
      lg = rg * x_over_r / W_BASE;
    end else begin
      rg = 0.0;
      lg = 0.0;
    end
  endfunction

  // Restart the grid at a given angle with the filter in its no-load steady
  // state. Only valid while the gates are off.
  task automatic set_grid_angle(real angle);
    theta = angle;
    for (int p = 0; p < 3; p++) begin
      i1[p] = 0.0;
      vc[p] = grid_pu * V_BASE * $cos(angle - TWO_PI_3 * p);
      e[p] = vc[p];
      i2[p] = breaker_closed ? W_BASE * cf * grid_pu * V_BASE * $sin(angle - TWO_PI_3 * p) : 0.0;
    end
    update_outputs();
  endtask

  // start a sag now, per phase retained voltage in pu
  task automatic start_sag(real retained[3], real jump_deg, real duration);
    sag_enable = 1;
    sag_start = t;
    sag_duration = duration;
    sag_retained = retained;
    sag_jump_deg = jump_deg;
  endtask

  task automatic reset_meters();
    i2_peak = 0.0;
    i1_peak = 0.0;
    vdc_min = vp + vn;
    vdc_max = vp + vn;
  endtask

  // open the breaker with the filter discharged
  task automatic open_breaker();
    breaker_closed = 0;
    for (int p = 0; p < 3; p++) begin
      i2[p] = 0.0;
      vc[p] = 0.0;
    end
  endtask

  // start from the grid voltage with only the capacitor current
  task automatic init_state(real v_half = 600.0);
    update_circuit();
    t = 0.0;
    theta = 0.0;
    vp = v_half;
    vn = v_half;
    vp_set = v_half;
    vn_set = v_half;
    for (int p = 0; p < 3; p++) begin
      i1[p] = 0.0;
      vc[p] = grid_pu * V_BASE * $cos(-TWO_PI_3 * p);
      e[p] = vc[p];
      i2[p] = W_BASE * cf * grid_pu * V_BASE * $sin(-TWO_PI_3 * p);
    end
    update_outputs();
  endtask

  initial begin
    init_state();
    for (int k = 0; k < CLK_PER_BIT; k++) gate_hist[k] = '0;
  end

  // Leg connection of one gate state: +1 upper rail, 0 neutral point,
  // -1 lower rail. A transitional state lets the diodes pick the rail from
  // the current direction: positive current (out of the leg) takes lo,
  // negative current takes hi.
  function automatic void leg_range(logic [3:0] s, output int lo, output int hi);
    case (s)
      4'b1100: begin
        lo = 1;
        hi = 1;
      end
      4'b0110: begin
        lo = 0;
        hi = 0;
      end
      4'b0011: begin
        lo = -1;
        hi = -1;
      end
      4'b0100: begin
        lo = 0;
        hi = 1;
      end
      4'b0010: begin
        lo = -1;
        hi = 0;
      end
      default: begin
        lo = -1;
        hi = 1;
      end
    endcase
  endfunction

  function automatic real rail(int conn);
    return conn > 0 ? vp : (conn < 0 ? -vn : 0.0);
  endfunction

  // apply the sag to the grid source
  function automatic void update_grid();
    real jump;
    real mag[3];
    in_sag = sag_enable && t >= sag_start && t < sag_start + sag_duration;
    jump = in_sag ? sag_jump_deg * PI / 180.0 : 0.0;
    for (int p = 0; p < 3; p++) begin
      mag[p] = grid_pu * V_BASE * (in_sag ? sag_retained[p] : 1.0);
      e[p] = mag[p] * $cos(theta + jump - TWO_PI_3 * p);
    end
  endfunction

  // scale the modulator inputs
  function automatic void update_outputs();
    for (int p = 0; p < 3; p++) begin
      o_x[CH_VA+p] = vc[p] / (FS_V * V_BASE) + offset[CH_VA+p];
      o_x[CH_IGA+p] = i2[p] / (FS_I * I_BASE) + offset[CH_IGA+p];
      o_x[CH_ICA+p] = i1[p] / (FS_I * I_BASE) + offset[CH_ICA+p];
    end
    o_x[CH_VP] = vp / (FS_DC * V_BASE) + offset[CH_VP];
    o_x[CH_VN] = vn / (FS_DC * V_BASE) + offset[CH_VN];
    o_x[CH_SPARE] = spare + offset[CH_SPARE];
  endfunction

  // advance the plant by one step
  task automatic step();
    int lo[3], hi[3], conn[3];
    real v, vcm, vc_cm, e_cm, ic_cm, dt, shift, shift_lo, shift_hi;
    int floating;
    real from_p, from_n;
    real i_old[3];
    bit switching[3];
    dt = T_STEP;
    update_circuit();
    update_grid();
    from_p = 0.0;
    from_n = 0.0;

    // average each leg over the clocks of the step
    for (int p = 0; p < 3; p++) begin
      vleg[p] = 0.0;
      switching[p] = 0;
    end
    for (int k = 0; k < CLK_PER_BIT; k++) begin
      shift_lo = -1.0e9;
      shift_hi = 1.0e9;
      floating = 0;
      for (int p = 0; p < 3; p++) begin
        leg_range(gate_hist[k][4*p+:4], lo[p], hi[p]);
        if (lo[p] != hi[p]) switching[p] = 1;
        if (i1[p] > 0.0) conn[p] = lo[p];
        else if (i1[p] < 0.0) conn[p] = hi[p];
        else begin
          conn[p] = 2;
          floating++;
          shift_lo = rail(lo[p]) - vc[p] > shift_lo ? rail(lo[p]) - vc[p] : shift_lo;
          shift_hi = rail(hi[p]) - vc[p] < shift_hi ? rail(hi[p]) - vc[p] : shift_hi;
        end
      end

      // A leg with no current and no path floats at the voltage that keeps its
      // current at zero. The filter star point is not tied to the neutral
      // point, so that voltage is its capacitor voltage plus the common mode
      // of the legs. Only a leg pushed past a rail starts to conduct.
      if (floating == 3) begin
        shift = shift_lo > shift_hi ? (shift_lo + shift_hi) / 2.0 : clip(0.0, shift_lo, shift_hi);
      end else begin
        shift = 0.0;
        for (int p = 0; p < 3; p++) shift += conn[p] == 2 ? vc[p] : rail(conn[p]);
        shift /= real'(3 - floating);
      end
      for (int p = 0; p < 3; p++) begin
        if (conn[p] == 2) v = clip(vc[p] + shift, rail(lo[p]), rail(hi[p]));
        else v = rail(conn[p]);
        if (conn[p] == 1) from_p += i1[p] / CLK_PER_BIT;
        if (conn[p] == -1) from_n += i1[p] / CLK_PER_BIT;
        vleg[p] += v / CLK_PER_BIT;
      end
    end

    // remove the common mode
    // The leg neutral, the capacitor star and the grid neutral are three
    // separate nodes of a three-wire system, so the zero sequence of the legs,
    // of the capacitor voltages and of the grid source drives no current.
    vcm = (vleg[0] + vleg[1] + vleg[2]) / 3.0;
    vc_cm = (vc[0] + vc[1] + vc[2]) / 3.0;
    e_cm = (e[0] + e[1] + e[2]) / 3.0;

    // integrate the LCL filter and grid, semi-implicit Euler
    for (int p = 0; p < 3; p++) begin
      i_old[p] = i1[p];
      i1[p] += dt / l1 * (vleg[p] - vcm - (vc[p] - vc_cm) - r1 * i1[p]);
      if (breaker_closed) i2[p] += dt / (l2 + lg) * (vc[p] - vc_cm - (e[p] - e_cm) - (r2 + rg) * i2[p]);
      else i2[p] = 0.0;
    end
    // The floating star carries no current. A leg current cut to zero at a
    // diode turn-off leaves the other two unbalanced for one step, so only
    // the differential part of the capacitor currents charges the capacitors.
    ic_cm = (i1[0] - i2[0] + i1[1] - i2[1] + i1[2] - i2[2]) / 3.0;
    for (int p = 0; p < 3; p++) begin
      vc[p] += dt / cf * (i1[p] - i2[p] - ic_cm);
      if (switching[p] && (i_old[p] > 0.0 && i1[p] < 0.0 || i_old[p] < 0.0 && i1[p] > 0.0 ||
                           abs_real(i1[p]) < I_FLOOR))
        i1[p] = 0.0;
    end

    // integrate the DC link
    if (dc_stiff) begin
      vp = vp_set;
      vn = vn_set;
      i_pv = 0.0;
    end else begin
      i_pv = pv_isc * (1.0 - $exp((vp + vn - pv_voc) / pv_vk));
      if (i_pv < 0.0) i_pv = 0.0;
      i_load = r_load > 0.0 ? (vp + vn) / r_load : 0.0;
      vp += dt / c_half * (i_pv - i_load - from_p);
      vn += dt / c_half * (i_pv - i_load + from_n);
    end

    // update the meters
    for (int p = 0; p < 3; p++) begin
      if (abs_real(i2[p]) > i2_peak) i2_peak = abs_real(i2[p]);
      if (abs_real(i1[p]) > i1_peak) i1_peak = abs_real(i1[p]);
    end
    if (vp + vn < vdc_min) vdc_min = vp + vn;
    if (vp + vn > vdc_max) vdc_max = vp + vn;

    t += dt;
    theta += 2.0 * PI * grid_freq * dt;
    if (theta > PI) theta -= 2.0 * PI;
    steps++;
    update_outputs();
  endtask

  // Gates are sampled every clock, so an edge inside a step is applied for
  // its exact number of clocks.
  always @(posedge i_clk) begin
    gate_hist[sub] = i_gate;
    sub <= sub + 1'b1;
    if (sub == 2'(CLK_PER_BIT - 1)) step();
  end

endmodule
