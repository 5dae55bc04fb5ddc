// Testbench model self-test
module imb_tb_selftest;

  import imb_pkg::*;
  import imb_tb_pkg::*;

  localparam int unsigned T_HALF = 5000;

  logic clk = 1'b0;
  always #6.25 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle++;

  string test_case;
  int unsigned seed = 1;
  real wall_start;

  // divide the modulator clock
  logic [1:0] div = '0;
  logic sd_clk;
  logic sd_clk_ret;
  logic [N_CH-1:0] sd_data;
  real sd_x[N_CH];
  real plant_x[N_CH];
  bit sdm_from_plant = 0;
  real drive_x[N_CH] = '{default: 0.0};

  always @(posedge clk) div <= div + 1'b1;
  assign sd_clk = div[1];

  always_comb begin
    for (int ch = 0; ch < N_CH; ch++) sd_x[ch] = sdm_from_plant ? plant_x[ch] : drive_x[ch];
  end

  imb_tb_sdm_bank u_sdm (
      .i_clk    (clk),
      .i_sd_clk (sd_clk),
      .i_x      (sd_x),
      .o_sd_clk (sd_clk_ret),
      .o_sd_data(sd_data)
  );

  // capture at the returned falling edge
  logic sample_clk;
  assign sample_clk = !sd_clk_ret;

  imb_tb_sinc3 u_sinc3 (
      .i_sample(sample_clk),
      .i_bits  (sd_data)
  );

  // keep the modulator input history
  real x_hist[N_CH][3*256];
  int unsigned x_head = 0;
  always @(posedge u_sdm.clk_mod) begin
    x_head = (x_head + 1) % (3 * 256);
    for (int ch = 0; ch < N_CH; ch++) x_hist[ch][x_head] = sd_x[ch];
  end

  // drive the plant from a reference modulator
  logic [11:0] pwm_gate;
  imb_tb_plant u_plant (
      .i_clk (clk),
      .i_gate(pwm_gate),
      .o_x   (plant_x)
  );

  imb_tb_gate_mon u_mon (
      .i_clk  (clk),
      .i_rst_n(1'b1),
      .i_gate (pwm_gate)
  );

  // feed hand-made streams to a second monitor
  logic [11:0] hand_gate = '0;
  logic hand_rst_n = 1'b1;
  imb_tb_gate_mon u_mon_hand (
      .i_clk  (clk),
      .i_rst_n(hand_rst_n),
      .i_gate (hand_gate)
  );

  // connect the APB host to a small slave
  logic psel, penable, pwrite, pready, pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic slave_rst_n = 1'b1;

  imb_tb_apb_host u_apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  logic [31:0] slave_mem[16];
  logic slave_wait;

  // The slave holds odd words for one wait state and rejects addresses
  // above its 16 words.
  always @(posedge clk) begin
    if (!slave_rst_n) slave_wait <= 1'b0;
    else if (psel && !penable) slave_wait <= paddr[2];
    else slave_wait <= 1'b0;
    if (slave_rst_n && psel && penable && pready && pwrite && paddr < 12'h040)
      for (int b = 0; b < 4; b++)
        if (pstrb[b]) slave_mem[paddr[5:2]][8*b+:8] <= pwdata[8*b+:8];
  end

  assign pready = slave_rst_n && psel && penable && !slave_wait;
  assign pslverr = pready && paddr >= 12'h040;
  assign prdata = pready && paddr < 12'h040 ? slave_mem[paddr[5:2]] : 32'h0;

  // model an NPC modulator with dead time
  int unsigned carrier = 0;
  bit count_up = 1;
  bit pwm_run = 0;
  bit pwm_off = 0;
  real pwm_mag = 0.0;
  real pwm_phase = 0.0;
  int unsigned pwm_dead = 40;
  logic [N_PH-1:0] upper;
  int unsigned cmp[N_PH];
  logic [3:0] leg[N_PH];
  longint off_at[N_PH][4];

  function automatic logic [3:0] target(int p);
    if (upper[p]) return carrier < cmp[p] ? LEG_P : LEG_O;
    return carrier < cmp[p] ? LEG_N : LEG_O;
  endfunction

  // A switch may turn on once its complement has been off for the dead time.
  function automatic bit may_on(int p, int k);
    return cycle - off_at[p][(k+2)%4] >= pwm_dead;
  endfunction

  function automatic logic [3:0] next_leg(int p, logic [3:0] s, logic [3:0] d);
    if (s == d) return s;
    case (s)
      LEG_P: return LEG_S2;
      LEG_S2: begin
        if (d == LEG_P) return may_on(p, 0) ? LEG_P : s;
        return may_on(p, 2) ? LEG_O : s;
      end
      LEG_O: return d == LEG_P ? LEG_S2 : LEG_S3;
      LEG_S3: begin
        if (d == LEG_N) return may_on(p, 3) ? LEG_N : s;
        return may_on(p, 1) ? LEG_O : s;
      end
      LEG_N: return LEG_S3;
      default: return may_on(p, 1) && may_on(p, 2) ? LEG_O : s;
    endcase
  endfunction

  always @(posedge clk) begin
    real ref_value;
    logic [3:0] s;
    if (count_up) begin
      carrier++;
      if (carrier == T_HALF) count_up = 0;
    end else begin
      carrier--;
      if (carrier == 0) count_up = 1;
    end

    // sample the reference half a tick ahead to cancel the update delay
    if (carrier == 0 || carrier == T_HALF) begin
      for (int p = 0; p < N_PH; p++) begin
        ref_value = pwm_mag * $cos(u_plant.theta + pwm_phase - 2.0 * PI * p / 3.0 +
                                   2.0 * PI * u_plant.grid_freq * T_HALF * T_CLK_NS * 0.5e-9);
        upper[p] = ref_value >= 0.0;
        cmp[p] = int'(abs_real(ref_value) * T_HALF);
      end
    end

    for (int p = 0; p < N_PH; p++) begin
      s = next_leg(p, leg[p], pwm_run ? target(p) : LEG_O);
      for (int k = 0; k < 4; k++) if (leg[p][3-k] && !s[3-k]) off_at[p][k] = cycle;
      leg[p] = s;
      pwm_gate[4*p+:4] <= pwm_off ? LEG_OFF : s;
    end
  end

  initial begin
    for (int p = 0; p < N_PH; p++) begin
      leg[p] = LEG_O;
      upper[p] = 1'b1;
      cmp[p] = 0;
      for (int k = 0; k < 4; k++) off_at[p][k] = -1000;
    end
    pwm_gate = {LEG_O, LEG_O, LEG_O};
  end

  // add complex helpers
  typedef struct {
    real re;
    real im;
  } cpx_t;

  function automatic cpx_t cx(real re, real im);
    cpx_t z;
    z.re = re;
    z.im = im;
    return z;
  endfunction

  function automatic cpx_t cadd(cpx_t a, cpx_t b);
    return cx(a.re + b.re, a.im + b.im);
  endfunction

  function automatic cpx_t csub(cpx_t a, cpx_t b);
    return cx(a.re - b.re, a.im - b.im);
  endfunction

  function automatic cpx_t cmul(cpx_t a, cpx_t b);
    return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
  endfunction

  function automatic cpx_t cdiv(cpx_t a, cpx_t b);
    real d = b.re * b.re + b.im * b.im;
    return cx((a.re * b.re + a.im * b.im) / d, (a.im * b.re - a.re * b.im) / d);
  endfunction

  function automatic real cabs(cpx_t a);
    return $sqrt(a.re * a.re + a.im * a.im);
  endfunction

  function automatic real carg(cpx_t a);
    return $atan2(a.im, a.re);
  endfunction

  function automatic real at_phase(cpx_t a, int p);
    return cabs(a) * $cos(carg(a) - 2.0 * PI * p / 3.0);
  endfunction

  // check the modulators against a float sinc3
  task automatic case_sdm();
    int r_list[3] = '{32, 64, 256};
    real levels[5] = '{0.0, 0.5, -0.5, 0.85, -0.85};
    real got, want, tol, worst;
    int edges;

    for (int j = 0; j < 2; j++) begin
      u_sdm.jitter = j ? 5.0 : 0.0;
      u_sdm.delay_fwd = j ? 22.0 : 15.0;
      foreach (levels[i]) begin
        for (int ch = 0; ch < N_CH; ch++) drive_x[ch] = levels[i] * (ch % 2 ? -1.0 : 1.0);
        repeat (4 * 3 * 256 + 400) @(posedge clk);
        foreach (r_list[ri]) begin
          for (int ch = 0; ch < N_CH; ch++) begin
            got = real'(u_sinc3.word(ch, r_list[ri])) / real'(r_list[ri]) ** 3;
            want = drive_x[ch];
            tol = 4.0 / real'(r_list[ri]) ** 2;
            if (abs_real(got - want) > tol)
              fail($sformatf("sdm ch %0d R %0d: %f, expected %f", ch, r_list[ri], got, want));
          end
        end
      end
      $display("  dc levels within 4/R^2 at R 32, 64, 256, jitter %0.1f ns", u_sdm.jitter);
    end

    // apply a 50 Hz sine to every channel
    worst = 0.0;
    u_sdm.jitter = 3.0;
    for (int n = 0; n < 200; n++) begin
      for (int step = 0; step < 500; step++) begin
        @(posedge u_sdm.clk_mod);
        for (int ch = 0; ch < N_CH; ch++)
          drive_x[ch] = 0.8 * $sin(2.0 * PI * 50.0 * $realtime * 1.0e-9 + ch * 0.5);
      end
      repeat (20) @(posedge clk);

      // The newest decimated bit belongs to the second or third newest input,
      // depending on where the isolator edges fall against the clock, so
      // the closer of the two alignments is taken.
      for (int ch = 0; ch < N_CH; ch++) begin
        real error_min = 1.0e9;
        got = real'(u_sinc3.word(ch, 256)) / 256.0 ** 3;
        for (int lag = 1; lag <= 2; lag++) begin
          want = 0.0;
          for (int k = 0; k < 3 * 256 - 2; k++)
            want += real'(u_sinc3.weight(k, 256)) * x_hist[ch][(x_head + 3 * 256 - lag - k) % (3 * 256)];
          want /= 256.0 ** 3;
          if (abs_real(got - want) < error_min) error_min = abs_real(got - want);
        end
        if (error_min > worst) worst = error_min;
      end
    end
    $display("  50 Hz sine at R 256: worst error %e of full scale", worst);
    if (worst > 2.0e-4) fail("sine error above 2e-4");

    // stop the modulator clock
    u_sdm.stop_clock = 1;
    repeat (40) @(posedge clk);
    edges = 0;
    fork
      begin
        repeat (200) @(posedge clk);
      end
      forever begin
        @(sd_clk_ret);
        edges++;
      end
    join_any
    disable fork;
    if (edges != 0) fail("returned clock still toggles with the modulator clock stopped");
    u_sdm.stop_clock = 0;
    repeat (40) @(posedge clk);
    if (sd_clk_ret === 1'bx) fail("returned clock unknown");
    $display("  stopped modulator clock holds the return clock");
  endtask

  // check the steady state against the phasor solution
  task automatic case_plant_phasor();
    cpx_t z1, z2, zc, e, vconv, vleg, vcap, i1, i2, acc;
    real vdead, w, got_mag, got_arg, err_mag, err_arg;
    int n_steps, n;

    u_plant.scr = 6.0;
    u_plant.dc_stiff = 1;
    u_plant.init_state(600.0);
    w = W_BASE;
    z1 = cx(u_plant.r1, w * u_plant.l1);
    z2 = cx(u_plant.r2 + u_plant.rg, w * (u_plant.l2 + u_plant.lg));
    zc = cx(0.0, -1.0 / (w * u_plant.cf));
    e = cx(V_BASE, 0.0);
    pwm_mag = 0.9;
    pwm_phase = 8.0 * PI / 180.0;
    vconv = cx(540.0 * $cos(pwm_phase), 540.0 * $sin(pwm_phase));
    vdead = 0.0;
    vleg = vconv;

    // The dead time opposes the converter current: over each carrier period
    // a leg loses or gains pwm_dead clocks of its rail voltage.
    for (int iter = 0; iter < 4; iter++) begin
      vcap = cdiv(cadd(cdiv(vleg, z1), cdiv(e, z2)),
                  cadd(cadd(cdiv(cx(1, 0), z1), cdiv(cx(1, 0), z2)), cdiv(cx(1, 0), zc)));
      i1 = cdiv(csub(vleg, vcap), z1);
      i2 = cdiv(csub(vcap, e), z2);
      vdead = 4.0 / PI * 600.0 * pwm_dead / (2.0 * T_HALF);
      vleg = csub(vconv, cx(vdead * $cos(carg(i1)), vdead * $sin(carg(i1))));
    end
    $display("  expected grid current %0.1f A at %0.2f deg", cabs(i2), carg(i2) * 180.0 / PI);

    // start on the steady state
    @(posedge clk);
    for (int p = 0; p < 3; p++) begin
      u_plant.i1[p] = at_phase(i1, p);
      u_plant.i2[p] = at_phase(i2, p);
      u_plant.vc[p] = at_phase(vcap, p);
    end
    pwm_run = 1;

    // settle one cycle, then take the fundamental over the next
    n_steps = int'(1.0 / (50.0 * T_STEP));
    repeat (n_steps * CLK_PER_BIT) @(posedge clk);
    acc = cx(0.0, 0.0);
    for (n = 0; n < n_steps; n++) begin
      repeat (CLK_PER_BIT) @(posedge clk);
      acc = cadd(acc, cx(u_plant.i2[0] * $cos(u_plant.theta), -u_plant.i2[0] * $sin(u_plant.theta)));
    end
    got_mag = 2.0 * cabs(acc) / n_steps;
    got_arg = carg(acc) * 180.0 / PI;
    err_mag = (got_mag - cabs(i2)) / cabs(i2);
    err_arg = got_arg - carg(i2) * 180.0 / PI;
    $display("  measured grid current %0.1f A at %0.2f deg (%0.2f %%, %0.2f deg)", got_mag,
             got_arg, 100.0 * err_mag, err_arg);
    if (abs_real(err_mag) > 0.03 || abs_real(err_arg) > 2.0)
      fail("grid current differs from the phasor solution");
    pwm_run = 0;
  endtask

  // check PV charging and diode rectification
  task automatic case_plant_dc();
    real v0, v_expect, v_line_peak;
    // bring the legs to O before the gates go off
    pwm_run = 0;
    repeat (200) @(posedge clk);
    pwm_off = 1;
    u_plant.dc_stiff = 0;
    u_plant.pv_isc = 100.0;
    u_plant.pv_voc = 1400.0;
    u_plant.init_state(550.0);
    repeat (2) @(posedge clk);
    v0 = u_plant.vp;
    repeat (20000 * CLK_PER_BIT) @(posedge clk);
    v_expect = v0 + u_plant.pv_isc * (1.0 - $exp((1100.0 - 1400.0) / 20.0)) * 20000 * T_STEP /
               u_plant.c_half;
    $display("  PV charge: Vp %0.3f V, Vn %0.3f V, expected %0.3f V", u_plant.vp, u_plant.vn,
             v_expect);
    if (abs_real(u_plant.vp - v_expect) > 0.05 || abs_real(u_plant.vn - v_expect) > 0.05)
      fail("PV charge off");

    // drop the link below the line peak
    u_plant.pv_isc = 0.0;
    u_plant.init_state(450.0);
    repeat (int'(0.06 / T_STEP) * CLK_PER_BIT) @(posedge clk);
    v_line_peak = $sqrt(3.0) * V_BASE;
    $display("  rectified link %0.1f V (Vp %0.1f, Vn %0.1f), line peak %0.1f V",
             u_plant.vp + u_plant.vn, u_plant.vp, u_plant.vn, v_line_peak);
    if (u_plant.vp + u_plant.vn < 0.97 * v_line_peak || u_plant.vp + u_plant.vn > 1.15 * v_line_peak)
      fail("rectified link voltage off");
    if (abs_real(u_plant.vp - u_plant.vn) > 0.02 * u_plant.vp) fail("rectified halves unequal");

    // raise the link above the line peak
    u_plant.init_state(600.0);
    repeat (int'(0.02 / T_STEP) * CLK_PER_BIT) @(posedge clk);
    for (int p = 0; p < 3; p++)
      if (abs_real(u_plant.i1[p]) > 1.0) fail("current flows with gates off above the line peak");
    $display("  no conduction above the line peak");
    pwm_off = 0;
  endtask

  // drive one leg of the second monitor
  task automatic drive(logic [3:0] s, int hold);
    hand_gate[3:0] <= s;
    repeat (hold) @(posedge clk);
  endtask

  task automatic case_monitor();
    int unsigned prior[E_KINDS];
    int kind;
    u_mon_hand.strict = 0;
    u_mon_hand.dead_time = 10;
    u_mon_hand.min_pulse = 20;
    u_mon_hand.reset_lat = 3;

    // send a legal cycle and a stop
    drive(LEG_O, 30);
    drive(LEG_S2, 10);
    drive(LEG_P, 30);
    drive(LEG_S2, 10);
    drive(LEG_O, 30);
    drive(LEG_S3, 10);
    drive(LEG_N, 30);
    drive(LEG_S3, 10);
    drive(LEG_O, 30);
    drive(LEG_S2, 5);
    drive(LEG_OFF, 30);
    drive(LEG_S3, 30);
    drive(LEG_O, 30);
    if (u_mon_hand.total_errors() != 0) fail("monitor flagged a legal stream");
    $display("  legal stream passes");

    // inject each fault once
    for (int c = 0; c < 8; c++) begin
      prior = u_mon_hand.errors;
      drive(LEG_O, 40);
      case (c)
        0: begin
          drive(4'b1110, 1);
          kind = E_STATE;
        end
        1: begin
          drive(LEG_S2, 10);
          drive(LEG_P, 30);
          drive(LEG_OFF, 30);
          kind = E_ORDER;
        end
        2: begin
          drive(LEG_S2, 9);
          drive(LEG_P, 30);
          drive(LEG_S2, 10);
          kind = E_DEAD;
        end
        3: begin
          drive(LEG_S3, 10);
          drive(LEG_N, 30);
          drive(LEG_S3, 4);
          drive(LEG_O, 30);
          kind = E_DEAD;
        end
        4: begin
          drive(LEG_S2, 10);
          drive(LEG_P, 30);
          drive(LEG_S2, 20);
          drive(LEG_S3, 20);
          drive(LEG_N, 30);
          drive(LEG_S3, 10);
          kind = E_LEVEL;
        end
        5: begin
          drive(LEG_S2, 10);
          drive(LEG_P, 5);
          drive(LEG_S2, 10);
          kind = E_PULSE;
        end
        6: begin
          drive(LEG_S2, 10);
          drive(LEG_P, 30);
          drive(LEG_S2, 10);
          hand_rst_n <= 1'b0;
          drive(LEG_S2, 5);
          drive(LEG_P, 1);
          drive(LEG_S2, 1);
          hand_rst_n <= 1'b1;
          kind = E_RESET;
        end
        default: begin
          drive(LEG_OFF, 20);
          drive(LEG_P, 30);
          drive(LEG_S2, 10);
          kind = E_ORDER;
        end
      endcase
      drive(LEG_O, 40);
      if (u_mon_hand.errors[kind] == prior[kind])
        fail($sformatf("monitor case %0d: no error of kind %0d", c, kind));
      $display("  fault case %0d caught as kind %0d", c, kind);
    end
  endtask

  // check the host tasks
  task automatic case_apb();
    logic [31:0] data;
    @(posedge clk);
    for (int i = 0; i < 16; i++) u_apb.write(12'(4 * i), 32'h1000_0000 + i);
    for (int i = 0; i < 16; i++) u_apb.read_expect(12'(4 * i), 32'h1000_0000 + i);
    u_apb.write_strb(12'h008, 32'hAABB_CCDD, 4'b0101);
    u_apb.read_expect(12'h008, 32'h10BB_00DD);
    u_apb.write(12'h080, 32'h1, 1);
    u_apb.read(12'h0FC, data, 1);
    $display("  %0d transfers with wait states and PSLVERR", u_apb.transfers);

    // access in the first clock after reset
    slave_rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    slave_rst_n <= 1'b1;
    u_apb.read_expect(12'h004, 32'h1000_0001);
    $display("  access right after reset completes");
  endtask

  // stop a hung run
  longint max_cycles = 20_000_000;
  always @(posedge clk)
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d clocks", cycle));

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    wall_start = wall_seconds();
    $display("tb_selftest: case %s, seed %0d", test_case, seed);
    repeat (10) @(posedge clk);

    if (test_case == "sdm" || test_case == "all") begin
      $display("modulator bank");
      case_sdm();
    end
    if (test_case == "plant" || test_case == "all") begin
      $display("plant, steady state at SCR 6");
      case_plant_phasor();
      $display("plant, DC link");
      case_plant_dc();
    end
    if (test_case == "monitor" || test_case == "all") begin
      $display("gate monitor");
      case_monitor();
    end
    if (test_case == "apb" || test_case == "all") begin
      $display("APB host");
      case_apb();
    end

    if (u_mon.total_errors() != 0) fail("reference modulator broke a gate rule");
    $display("simulated %0d clocks in %0.1f s", cycle, wall_seconds() - wall_start);
    $display("TEST PASSED");
    $finish;
  end

endmodule
