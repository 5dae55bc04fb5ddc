// Clock-by-clock reference of the protection unit
module prot_ref
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_enable,
    input logic                          i_rst_n,
    input prot_cfg_t                     i_cfg,
    input logic                          i_bit_push,
    input logic       [  N_CH-1:0]       i_bits,
    input logic       [N_GATE-1:0]       i_gate,
    input logic       [2*N_PH-1:0]       i_desat_s,
    input logic                          i_trip_n_s,
    input logic                          i_gate_en,
    input logic                          i_sd_clk_missing,
    input logic       [  N_CH-1:0]       i_stuck,
    input logic       [  N_CH-1:0]       i_sat,
    input logic                          i_interlock,
    input logic                          i_overrun_evt,
    input logic                          i_watchdog_evt,
    input logic                          i_los_evt,
    input logic                          i_sup_trip_evt,
    input logic                          i_host_trip,
    input logic                          i_clear,
    // unit outputs and the filter tap under check
    input prot_stat_t                    i_stat,
    input logic                          i_trip,
    input logic                          i_gate_block,
    input logic                          i_tripped,
    input logic                          i_fault_evt,
    input logic                          i_clear_refused_evt,
    input logic                          i_filt_valid,
    input logic                          i_filt_group,
    input logic       [       3:0][15:0] i_filt_value
);

  localparam int NF = 8;
  localparam int FIRST_CH = 3;

  // statistics read by the testbench
  int unsigned errors = 0;
  int unsigned values_checked = 0;
  int unsigned values_blanked = 0;
  int unsigned cmp_changes = 0;
  int unsigned desat_ignored = 0;
  int unsigned restarts = 0;
  int unsigned clears_refused = 0;
  int unsigned clears_accepted = 0;
  int unsigned latches = 0;
  int value_min = 0;
  int value_max = 0;

  // model state
  longint t = 0;
  bit [14:0] latched;
  int first;
  int settle;
  bit trip_q;
  bit clear_refused;
  bit [11:0] gate_prev;
  longint oc_until[3];
  longint desat_until[6];
  int desat_run[6];
  int trip_run;
  int shift_m;
  int nbits;
  longint int1[NF];
  longint int2[NF];
  longint hist1[NF];
  longint hist2[NF];
  bit oc[6];
  bit ov[2];
  bit uv;
  bit pend;
  int pend_value[4];

  // expected outputs of the present clock
  bit [14:0] exp_active;
  bit [5:0] exp_desat;
  bit exp_trip_in;
  bit model_block;

  function automatic int clamp_shift(int s);
    if (s < 3) return 3;
    if (s > 6) return 6;
    return s;
  endfunction

  function automatic bit window(int v, int hi, int lo);
    return v > hi || v < lo;
  endfunction

  function automatic bit inside_release(int v, int hi, int lo, int h);
    return v <= hi - h && v >= lo + h;
  endfunction

  task automatic reset_state();
    latched = '0;
    first = 0;
    settle = 65535;
    trip_q = 0;
    clear_refused = 0;
    gate_prev = '0;
    foreach (oc_until[p]) oc_until[p] = -1;
    foreach (desat_until[j]) desat_until[j] = -1;
    foreach (desat_run[j]) desat_run[j] = 0;
    trip_run = 0;
    shift_m = 5;
    nbits = 0;
    for (int c = 0; c < NF; c++) begin
      int1[c]  = 0;
      int2[c]  = 0;
      hist1[c] = 0;
      hist2[c] = 0;
    end
    foreach (oc[i]) oc[i] = 0;
    ov   = '{0, 0};
    uv   = 0;
    pend = 0;
  endtask

  function automatic void mismatch(string what, longint got, longint want);
    errors++;
    if (errors <= 20) $display("ERROR clock %0d: %s is %0h, expected %0h", t, what, got, want);
  endfunction

  function automatic void check(string what, longint got, longint want);
    if (got != want) mismatch(what, got, want);
  endfunction

  // apply one comparator value as the page describes
  function automatic void apply_oc(int i, int v);
    bit next;
    int hi = int'(signed'(i_cfg.oc_hi));
    int lo = int'(signed'(i_cfg.oc_lo));
    int h = int'(i_cfg.hyst);
    next = oc[i] ? !inside_release(v, hi, lo, h) : window(v, hi, lo);
    if (next != oc[i]) cmp_changes++;
    oc[i] = next;
  endfunction

  function automatic void apply_dc(int v9, int v10);
    int ovt = int'(signed'(i_cfg.dc_ov));
    int uvt = int'(signed'(i_cfg.dc_uv));
    int h = int'(i_cfg.hyst);
    int v[2];
    bit next;
    v[0] = v9;
    v[1] = v10;
    for (int k = 0; k < 2; k++) begin
      next = ov[k] ? !(v[k] <= ovt - h) : v[k] > ovt;
      if (next != ov[k]) cmp_changes++;
      ov[k] = next;
    end
    next = uv ? !(v9 + v10 >= uvt + h) : v9 + v10 < uvt;
    if (next != uv) cmp_changes++;
    uv = next;
  endfunction

  always @(negedge i_clk) begin
    bit [14:0] source;
    bit [14:0] en;
    bit [14:0] take;
    bit [14:0] keep;
    bit [14:0] next_latched;
    bit refuse;
    bit clear_ok;
    bit tripped;
    bit [2:0] edge_p;
    bit [5:0] turn_on;
    bit desat_any;
    bit value_now;
    bit pend_now;
    bit oc_now[6];
    bit ov_now[2];
    bit uv_now;
    int values[NF];
    int take_first;
    int scale;
    bit [11:0] rise;
    bit [14:0] local_mask;

    t++;
    local_mask = 15'h7FDE;

    // comparator states seen in this clock; new values show from the next
    oc_now = oc;
    ov_now = ov;
    uv_now = uv;

    // gate edges and turn-ons of this clock
    rise = i_gate & ~gate_prev;
    for (int p = 0; p < 3; p++) begin
      edge_p[p] = i_gate[4*p+:4] != gate_prev[4*p+:4];
      turn_on[2*p] = rise[4*p+3] || rise[4*p+2];
      turn_on[2*p+1] = rise[4*p+1] || rise[4*p];
      if (edge_p[p] && i_cfg.oc_blank != 0) oc_until[p] = t + longint'(i_cfg.oc_blank) - 1;
    end
    for (int j = 0; j < 6; j++) begin
      if (turn_on[j] && i_cfg.desat_blank != 0)
        desat_until[j] = t + longint'(i_cfg.desat_blank) - 1;
    end

    // second group of the previous push
    pend_now = pend;
    if (pend) begin
      if (i_enable && i_rst_n) begin
        if (!i_filt_valid || !i_filt_group) mismatch("filter strobe, group 1", i_filt_valid, 1);
        for (int l = 0; l < 4; l++) begin
          check($sformatf("value of channel %0d", FIRST_CH + 4 + l),
                longint'(signed'(i_filt_value[l])), pend_value[l]);
        end
        values_checked += 4;
      end
      for (int l = 0; l < 2; l++) begin
        if (t <= oc_until[(4+l)%3]) values_blanked++;
        else apply_oc(4 + l, pend_value[l]);
      end
      apply_dc(pend_value[2], pend_value[3]);
      pend = 0;
    end

    // filters in integrator and comb form
    value_now = 0;
    if (i_bit_push) begin
      if (clamp_shift(int'(i_cfg.shift)) != shift_m) begin
        shift_m = clamp_shift(int'(i_cfg.shift));
        nbits   = 0;
        restarts++;
        for (int c = 0; c < NF; c++) begin
          int1[c]  = 0;
          int2[c]  = 0;
          hist1[c] = 0;
          hist2[c] = 0;
        end
      end else begin
        nbits++;
        scale = 1 << (12 - 2 * shift_m);
        for (int c = 0; c < NF; c++) begin
          int1[c] += i_bits[FIRST_CH+c] ? 1 : -1;
          int2[c] += int1[c];
        end
        if (nbits % (1 << shift_m) == 0) begin
          for (int c = 0; c < NF; c++) begin
            values[c] = int'(int2[c] - 2 * hist1[c] + hist2[c]) * scale;
            hist2[c]  = hist1[c];
            hist1[c]  = int2[c];
          end
          value_now = nbits >= 2 * (1 << shift_m);
        end
      end
    end

    if (value_now) begin
      if (i_enable && i_rst_n) begin
        if (!i_filt_valid || i_filt_group) mismatch("filter strobe, group 0", i_filt_valid, 1);
        for (int l = 0; l < 4; l++) begin
          check($sformatf("value of channel %0d", FIRST_CH + l), longint'(signed'(i_filt_value[l])),
                values[l]);
        end
        values_checked += 4;
      end
      for (int c = 0; c < NF; c++) begin
        if (values[c] < value_min) value_min = values[c];
        if (values[c] > value_max) value_max = values[c];
      end
      for (int l = 0; l < 4; l++) begin
        if (t <= oc_until[l%3]) values_blanked++;
        else apply_oc(l, values[l]);
      end
      pend = 1;
      for (int l = 0; l < 4; l++) pend_value[l] = values[4+l];
    end else if (!pend_now && i_enable && i_rst_n && i_filt_valid) begin
      mismatch("filter strobe without a value", 1, 0);
    end

    // desat inputs and the trip input
    for (int j = 0; j < 6; j++) begin
      if (t <= desat_until[j]) begin
        if (i_desat_s[j]) desat_ignored++;
        desat_run[j] = 0;
        exp_desat[j] = 0;
      end else begin
        exp_desat[j] = i_desat_s[j] && desat_run[j] >= int'(i_cfg.desat_glitch);
        desat_run[j] = i_desat_s[j] ? desat_run[j] + 1 : 0;
      end
    end
    exp_trip_in = !i_trip_n_s && trip_run >= int'(i_cfg.trip_glitch);
    trip_run = i_trip_n_s ? 0 : trip_run + 1;

    // sources in fault_e order
    tripped = latched != 0;
    model_block = tripped || settle != 0;
    desat_any = |exp_desat;
    source = '0;
    source[1] = i_interlock;
    source[2] = desat_any;
    source[3] = oc_now[0] | oc_now[1] | oc_now[2] | oc_now[3] | oc_now[4] | oc_now[5];
    source[4] = ov_now[0] | ov_now[1];
    source[5] = exp_trip_in;
    source[6] = i_sd_clk_missing;
    source[7] = |i_stuck[10:0];
    source[8] = |i_sat[10:0];
    source[9] = uv_now && i_gate_en && !model_block;
    source[10] = i_overrun_evt;
    source[11] = i_watchdog_evt;
    source[12] = i_los_evt;
    source[13] = i_sup_trip_evt;
    source[14] = i_host_trip;
    en = {i_cfg.en, 1'b0};
    exp_active = source & en;

    refuse = (exp_active & 15'b000_0011_1101_1100) != 0;
    clear_ok = i_clear && !refuse;
    take = exp_active;
    if (clear_ok) take[1] = 0;
    if (clear_ok) take[5] = 0;
    if (settle > 1) take[5] = 0;
    keep = clear_ok ? '0 : latched;
    next_latched = keep | take;

    // compare the outputs of this clock
    if (i_enable) begin
      check("PROT_FAULT.FIRST", i_stat.first, first);
      check("PROT_FAULT.TRIPPED", i_stat.tripped, tripped);
      check("PROT_FAULT.CLEAR_REFUSED", i_stat.clear_refused, clear_refused);
      check("PROT_FAULT.SETTLING", i_stat.settling, settle != 0);
      check("PROT_LATCHED", i_stat.latched, latched[14:1]);
      check("PROT_ACTIVE", i_stat.active, exp_active[14:1]);
      check("PROT_CMP.OC", i_stat.oc, {
            oc_now[5], oc_now[4], oc_now[3], oc_now[2], oc_now[1], oc_now[0]});
      check("PROT_CMP.OV", i_stat.ov, {ov_now[1], ov_now[0]});
      check("PROT_CMP.UV", i_stat.uv, uv_now);
      check("PROT_CMP.DESAT", i_stat.desat, exp_desat);
      check("PROT_CMP.TRIP_IN", i_stat.trip_in, exp_trip_in);
      check("reserved status bits", {
            i_stat.reserved_fault,
            i_stat.reserved_first,
            i_stat.reserved_latched,
            i_stat.reserved_latched0,
            i_stat.reserved_active,
            i_stat.reserved_active0,
            i_stat.reserved_dc,
            i_stat.reserved_desat,
            i_stat.reserved_trip_in
            }, 0);
      check("o_trip", i_trip, trip_q);
      check("o_gate_block", i_gate_block, model_block);
      check("o_tripped", i_tripped, tripped);
      check("o_fault_evt", i_fault_evt, (take & ~keep) != 0);
      check("o_clear_refused_evt", i_clear_refused_evt, i_clear && refuse);
    end

    // next state
    take_first = 0;
    for (int n = 14; n >= 1; n--) if (take[n]) take_first = n;
    if (i_clear) begin
      clear_refused = refuse;
      if (refuse) clears_refused++;
      else clears_accepted++;
    end
    if ((take & ~keep) != 0) latches++;
    if (keep == 0) first = take_first;
    if (clear_ok && tripped) settle = i_cfg.settle == 0 ? 1 : int'(i_cfg.settle);
    else if (settle != 0) settle--;
    latched = next_latched;
    trip_q = (next_latched & local_mask) != 0;
    gate_prev = i_gate;

    if (!i_rst_n) reset_state();
  end

  initial reset_state();

endmodule
