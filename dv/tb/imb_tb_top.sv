// Closed-loop top-level testbench
module imb_tb_top;

  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;
  import imb_tb_pkg::*;

  // drive the clock and reset pin
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle++;

  // instantiate the chip
  logic psel, penable, pwrite, pready, pslverr, irq;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic sd_clk_out, sd_clk_ret;
  logic [N_CH-1:0] sd_data;
  logic [N_GATE-1:0] gate;
  logic trip, sync_out;
  logic [5:0] desat = '0;
  logic trip_n = 1'b1;

  // loop o_trip back to the trip input with +trip_loop
  bit trip_loop = 0;
  logic trip_bus_n;
  assign trip_bus_n = trip_n && !(trip_loop && trip);
  initial trip_loop = $test$plusargs("trip_loop");
  logic sync_in = 1'b0;

  imb_top u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .o_pready (pready),
      .o_prdata (prdata),
      .o_pslverr(pslverr),
      .o_irq    (irq),
      .o_sd_clk (sd_clk_out),
      .i_sd_clk (sd_clk_ret),
      .i_sd_data(sd_data),
      .o_gate   (gate),
      .i_desat  (desat),
      .i_trip_n (trip_bus_n),
      .o_trip   (trip),
      .i_sync   (sync_in),
      .o_sync   (sync_out)
  );

  // attach the host, modulators, plant and monitor
  imb_tb_apb_host #(
      .TIMEOUT(4000)
  ) u_apb (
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

  real plant_x[N_CH];

  imb_tb_sdm_bank u_sdm (
      .i_clk    (clk),
      .i_sd_clk (sd_clk_out),
      .i_x      (plant_x),
      .o_sd_clk (sd_clk_ret),
      .o_sd_data(sd_data)
  );

  imb_tb_plant u_plant (
      .i_clk (clk),
      .i_gate(gate),
      .o_x   (plant_x)
  );

  // decimate the pins for reference
  logic sample_clk;
  assign sample_clk = !sd_clk_ret;

  imb_tb_sinc3 u_sinc3 (
      .i_sample(sample_clk),
      .i_bits  (sd_data)
  );

  imb_tb_gate_mon u_mon (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_gate (gate)
  );

  // log the observation points
  imb_tb_tick_log u_log (
      .i_clk        (clk),
      .i_start      (u_dut.u_ctrl.i_start),
      .i_apex       (u_dut.u_ctrl.i_apex),
      .i_frame      (u_dut.u_ctrl.i_frame),
      .i_run        (u_dut.u_ctrl.i_run),
      .i_tripped    (u_dut.u_ctrl.i_tripped),
      .i_outer_phase(u_dut.u_ctrl.i_outer_phase),
      .i_t_half     (u_dut.u_ctrl.i_t_half),
      .i_tick       (u_dut.u_seq.o_tick),
      .i_sync_bank  (u_dut.u_ctrl.i_sync_coef),
      .i_cc_bank    (u_dut.u_ctrl.i_cc_coef),
      .i_mod_bank   (u_dut.u_ctrl.i_mod_coef),
      .i_outer_bank (u_dut.u_ctrl.i_outer_coef),
      .i_outer_cfg  (u_dut.u_ctrl.i_outer_cfg),
      .i_sync_done  (u_dut.u_ctrl.o_sync_done),
      .i_cc_done    (u_dut.u_ctrl.o_cc_done),
      .i_mod_done   (u_dut.u_ctrl.o_mod_done),
      .i_outer_done (u_dut.u_ctrl.o_outer_done),
      .i_sync_reg   (u_dut.u_ctrl.u_sync.u_eng.o_reg),
      .i_cc_reg     (u_dut.u_ctrl.u_cc.u_eng.o_reg),
      .i_mod_reg    (u_dut.u_ctrl.u_mod.u_eng.o_reg),
      .i_outer_reg  (u_dut.u_ctrl.u_outer.u_eng.o_reg),
      .i_sync_flags (u_dut.u_ctrl.u_sync.u_eng.o_flags),
      .i_cc_flags   (u_dut.u_ctrl.u_cc.u_eng.o_flags),
      .i_mod_flags  (u_dut.u_ctrl.u_mod.u_eng.o_flags),
      .i_outer_flags(u_dut.u_ctrl.u_outer.u_eng.o_flags),
      .i_outer_exp  (u_dut.u_ctrl.o_outer_exp),
      .i_outer_stat (u_dut.u_ctrl.o_outer_stat),
      .i_sup_trip_evt(u_dut.u_ctrl.o_sup_trip_evt),
      .i_sup_change_evt(u_dut.u_ctrl.o_sup_change_evt),
      .i_shadow_req (u_dut.u_ctrl.o_shadow_req),
      .i_shadow     (u_dut.u_ctrl.o_shadow),
      .i_cmp_sat    (8'(u_dut.u_ctrl.o_cmp_sat)),
      .i_shadow_load(u_dut.u_seq.o_shadow_wr)
  );

  // log the sync flags beside the register files
  always @(posedge clk) begin
    if (u_dut.u_ctrl.o_sync_done) u_log.put($sformatf("Y %01x", u_dut.u_ctrl.o_sync_flags));
  end

  // tap the chip state
  seq_stat_t seq_stat;
  sdm_stat_t sdm_stat;
  sync_exp_t sync_exp;
  sync_flags_t sync_flags;
  cc_exp_t cc_exp;
  logic frame_strobe;
  logic run;
  assign seq_stat = u_dut.u_seq.o_stat;
  assign sdm_stat = u_dut.u_sdm.o_stat;
  assign sync_exp = u_dut.u_ctrl.o_sync_exp;
  assign sync_flags = u_dut.u_ctrl.o_sync_flags;
  assign cc_exp = u_dut.u_ctrl.o_cc_exp;
  assign frame_strobe = u_dut.u_ctrl.i_start;
  assign run = u_dut.u_ctrl.i_run;

  string test_case;
  int unsigned seed = 1;
  int ticks = 400;
  real wall_start;
  int t_half = PWM_T_HALF_RESET;
  logic [31:0] glb_ctrl = '0;
  int log_index = 0;
  int lock_step = 10;
  int settle_gain = 16;
  int settle_ticks = 250;
  bit expect_frames = 1;
  longint max_cycles = 0;
  longint last_frame = 0;

  // cc bank references in control unless a case runs the outer loop
  bit host_ref_mode = 1;
  bit outer_mode_set = 0;

  // form register addresses
  function automatic logic [11:0] glb_addr(int word);
    return GLB_BASE + 12'(4 * word);
  endfunction

  function automatic logic [11:0] sdm_addr(int word);
    return SDM_BASE + 12'(4 * word);
  endfunction

  function automatic logic [11:0] cc_addr(int word);
    return CC_BANK_BASE + 12'(4 * word);
  endfunction

  // build the norm word of an OSR
  function automatic logic [31:0] norm_word(int osr);
    norm_t n;
    real scale;
    int shift;
    scale = 1048576.0 / (real'(osr) ** 3);
    shift = 0;
    while (scale * (2.0 ** shift) < 65536.0) shift++;
    n.osr = 9'(osr);
    n.shift = 5'(shift);
    n.mant = 18'(longint'(scale * (2.0 ** shift) + 0.5));
    return 32'(n);
  endfunction

  function automatic int q_of(real value);
    return int'(value * 1048576.0);
  endfunction

  // Wait for frames or clocks. A clocked loop stands in for an event control
  // with iff, because the simulator evaluates every distinct event
  // expression several times per clock.
  task automatic wait_frames(int n);
    repeat (n) begin
      do @(posedge clk); while (!frame_strobe);
    end
  endtask

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  // hold the reset pin for n clocks
  task automatic pulse_reset(int n);
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (n) @(posedge clk);
    #1 rst_n = 1'b1;
    glb_ctrl = '0;
  endtask

  // wait out the trip-bus settling time that imb_prot starts at a reset
  task automatic wait_reset_hold();
    while (u_dut.u_prot.o_gate_block && !u_dut.u_prot.o_tripped) @(posedge clk);
  endtask

  task automatic glb_read_stat(output glb_stat_t st);
    logic [31:0] data;
    u_apb.read(glb_addr(GLB_STAT_WORD), data);
    st = glb_stat_t'(data);
  endtask

  task automatic set_gates(bit enable);
    glb_ctrl[0] = enable;
    u_apb.write(glb_addr(GLB_CTRL_WORD), glb_ctrl);
  endtask

  // commit and wait for the apex that applies it, since the pending banks
  // refuse writes until then
  task automatic commit();
    glb_commit_t state;
    int n = 0;
    u_apb.write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h8);
    do begin
      u_apb.read(glb_addr(GLB_COMMIT_WORD), state);
      if (++n > 4 * t_half) fail("commit still pending after four ticks");
    end while (state.pending);
  endtask

  task automatic set_current_ref(real id_ref, real iq_ref);
    if (host_ref_mode && !outer_mode_set) select_host_ref();
    u_apb.write(cc_addr(CC_K_ID_REF), q_of(id_ref));
    u_apb.write(cc_addr(CC_K_IQ_REF), q_of(iq_ref));
    commit();
  endtask

  task automatic set_osr(int osr);
    u_apb.write(sdm_addr(SDM_NORM_WORD), norm_word(osr));
  endtask

  // start a new tick log, so every log begins at a reset
  task automatic new_log();
    u_log.close_log();
    u_log.open_log($sformatf("tick%0d.log", log_index));
    log_index++;
  endtask

  // reset, first access and gate enable once the PLL reports lock
  task automatic bring_up(bit wait_lock = 1, bit do_reset = 1, int lock_frames = 2000);
    glb_stat_t st;
    int n;
    // The PLL starts at angle 0 in its first tick. The grid is turned to
    // match at the first frame, which saves the long pull-in of a 15 Hz loop.
    if (do_reset) begin
      pulse_reset(20);
      u_apb.read_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
      wait_frames(1);
      u_plant.set_grid_angle(2.0 * PI * u_plant.grid_freq * (6.0 * frame_osr() + 16.0) * T_CLK_NS *
                             1.0e-9);
    end

    if (wait_lock) begin
      n = 0;
      do begin
        wait_frames(lock_step);
        n += lock_step;
        glb_read_stat(st);
        if (n % 100 == 0 || lock_step == 1)
          $display("  frame %0d: v+ d %f q %f, |v+| %f, omega %f pu, flags %4b", n,
                   real'(sync_exp.vp_d) / 1048576.0, real'(sync_exp.vp_q) / 1048576.0,
                   real'(sync_exp.vp_mag) / 1048576.0, real'(sync_exp.omega_cur) / 1048576.0,
                   sync_flags);
        if (n > lock_frames) fail($sformatf("no PLL lock after %0d frames", n));
      end while (!st.locked);
      $display("  PLL locked after %0d frames", n);
    end

    // select the reference source, clear any fault latched while the units
    // started, then enable
    if (host_ref_mode) select_host_ref();
    else configure_outer();
    glb_read_stat(st);
    if (st.tripped) $display("  tripped before the gates ran (sequencer %0s)", seq_causes());
    wait_reset_hold();
    u_apb.write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h4);
    set_gates(1);
    wait_frames(2);
    glb_read_stat(st);
    if (!st.run || st.gates_off)
      fail($sformatf("gates not running after enable (stat %08x, sequencer %0s)", 32'(st),
                     seq_causes()));
  endtask

  task automatic check_running();
    glb_stat_t st;
    glb_read_stat(st);
    if (!st.run || st.gates_off)
      fail($sformatf("gates not running (stat %08x, sequencer %0s)", 32'(st), seq_causes()));
  endtask

  // The reset integral gain needs about 4,000 ticks to remove the error that
  // the half feedforward leaves after the gates start. The integrators are
  // brought to their steady state with a raised gain, and the reset gain is
  // restored afterwards.
  task automatic settle_integrators();
    u_apb.write(cc_addr(CC_K_KI_TS), CC_BANK_RESET[CC_K_KI_TS] * settle_gain);
    commit();
    for (int k = 0; k < settle_ticks; k += 50) begin
      wait_frames(50);
      measure_dq();
      $display("  settling with %0d times the integral gain, tick %0d: id %f iq %f pu", settle_gain,
               k + 50, id_pcc, iq_pcc);
    end
    u_apb.write(cc_addr(CC_K_KI_TS), CC_BANK_RESET[CC_K_KI_TS]);
    commit();
  endtask

  // measure the grid current in the PCC voltage frame
  real id_pcc, iq_pcc;
  task automatic measure_dq();
    real va, vb, ia, ib, angle, c, s;
    va = (2.0 * u_plant.vc[0] - u_plant.vc[1] - u_plant.vc[2]) / 3.0;
    vb = (u_plant.vc[1] - u_plant.vc[2]) / $sqrt(3.0);
    ia = (2.0 * u_plant.i2[0] - u_plant.i2[1] - u_plant.i2[2]) / 3.0;
    ib = (u_plant.i2[1] - u_plant.i2[2]) / $sqrt(3.0);
    angle = $atan2(vb, va);
    c = $cos(angle);
    s = $sin(angle);
    id_pcc = (c * ia + s * ib) / I_BASE;
    iq_pcc = (-s * ia + c * ib) / I_BASE;
  endtask

  // start up with auto offset, lock and gates
  task automatic case_startup();
    real offsets[6] = '{0.010, -0.012, 0.006, -0.008, 0.015, -0.004};
    logic [31:0] word;
    sdm_cfg_t cfg;
    int n;
    real got, want;

    $display("register map errors");
    pulse_reset(20);
    u_apb.read_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
    u_apb.write(12'hC00, 32'h1, 1);
    u_apb.read(12'(OUTER_BANK_BASE + 4 * OUTER_BANK_WORDS), word, 1);
    u_apb.write(glb_addr(GLB_ID_WORD), 32'h0);
    u_apb.read_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
    $display("  unmapped addresses answer PSLVERR, a read-only write is ignored");

    $display("auto offset of the six current channels");
    for (int i = 0; i < 6; i++) u_plant.offset[CH_IGA+i] = offsets[i];
    u_plant.open_breaker();
    new_log();
    pulse_reset(20);
    u_apb.read_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
    wait_frames(4);
    for (int i = 0; i < 6; i++) begin
      // raise and hold the start bit
      cfg = sdm_cfg_t'(SDM_CFG_RESET);
      cfg.ofs_ch = SDM_CH_W'(CH_IGA + i);
      cfg.ofs_n = 4'd4;
      cfg.ofs_start = 1'b0;
      u_apb.write(sdm_addr(SDM_OFS_WORD), 32'(cfg >> (2 * 32)));
      cfg.ofs_start = 1'b1;
      u_apb.write(sdm_addr(SDM_OFS_WORD), 32'(cfg >> (2 * 32)));
      n = 0;
      while (!(u_dut.u_sdm.o_ofs_wr && u_dut.u_sdm.o_ofs_ch == CH_IGA + i)) begin
        @(posedge clk);
        n++;
        if (n > 40 * t_half) fail($sformatf("auto offset of channel %0d never finished", CH_IGA + i));
      end
      cfg.ofs_start = 1'b0;
      u_apb.write(sdm_addr(SDM_OFS_WORD), 32'(cfg >> (2 * 32)));
      u_apb.read(cc_addr(2 * i), word);
      got = real'(signed'(word)) / 1048576.0;
      want = offsets[i];
      $display("  channel %0d: offset %f, plant %f", CH_IGA + i, got, want);
      if (abs_real(got - want) > 1.0e-3)
        fail($sformatf("channel %0d offset %f, expected %f", CH_IGA + i, got, want));
    end

    $display("breaker closed, PLL lock and gate enable");
    u_plant.breaker_closed = 1;
    bring_up(1, 0);
    wait_frames(40);
    measure_dq();
    $display("  grid current 40 ticks after gate enable: id %f, iq %f pu", id_pcc, iq_pcc);
    if (abs_real(id_pcc) > 1.0 || abs_real(iq_pcc) > 1.0) fail("grid current above 1 pu at zero reference");
    settle_integrators();
    wait_frames(40);
    measure_dq();
    $display("  grid current with settled integrators: id %f, iq %f pu", id_pcc, iq_pcc);
    if (abs_real(id_pcc) > 0.05 || abs_real(iq_pcc) > 0.05) fail("grid current not near zero");
    if (u_mon.edges == 0) fail("no gate edges");
  endtask

  // Program the grid impedance of the cut and commit it alone
  localparam int unsigned PROFILE_CC_R_G = 30;
  localparam int unsigned PROFILE_CC_X_G = 31;
  localparam real PROFILE_LOW_LINK_V = 520.0;
  localparam real PROFILE_HIGH_GRID = 1.08;

  task automatic set_grid_impedance(real scale);
    real z = scale / u_plant.scr;
    real r = z / $sqrt(1.0 + u_plant.x_over_r * u_plant.x_over_r);
    real x = r * u_plant.x_over_r;
    $display("  Z_g %0.2f times the grid's, %0.4f + j %0.4f pu, committed alone", scale, r, x);
    u_apb.write(cc_addr(PROFILE_CC_R_G), 32'(int'(r * 16384.0)) & 32'h0003_FFFF);
    u_apb.write(cc_addr(PROFILE_CC_X_G), 32'(int'(x * 16384.0)) & 32'h0003_FFFF);
    commit();
  endtask

  // Profile of current steps, a shallow balanced sag and an unbalanced sag
  // with a phase jump once the PLL has locked, on a stiff link because no
  // loop holds the link voltage yet. It ends with a stretch at a high grid
  // over a low link, where the host and then the outer references ask for
  // more voltage than the link gives, with Z_g committed alone in the
  // middle. Every tick from reset is compared offline.
  task automatic case_profile();
    int first;
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(1);
    settle_integrators();
    first = u_log.ticks;
    $display("  profile starts at tick %0d", first);
    while (u_log.ticks - first < ticks) begin
      case (u_log.ticks - first)
        10: begin
          u_apb.write(outer_bank_addr(0), q_of(link_v() / V_BASE));
          set_grid_impedance(1.0);
        end
        20: set_current_ref(0.4, 0.0);
        80: set_current_ref(0.4, 0.3);
        140: begin
          u_plant.sag_enable = 1;
          u_plant.sag_start = u_plant.t;
          u_plant.sag_duration = 0.004;
          u_plant.sag_retained = '{0.8, 0.8, 0.8};
        end
        200: set_current_ref(0.0, -0.3);
        240: begin
          u_plant.sag_start = u_plant.t;
          u_plant.sag_duration = 0.004;
          u_plant.sag_retained = '{0.6, 1.0, 1.0};
          u_plant.sag_jump_deg = 20.0;
        end
        260: set_current_ref(-0.3, 0.0);
        320: set_current_ref(0.0, 0.0);
        330: begin
          $display("  grid at %0.2f pu over 2 x %0.0f V, iq -0.6 pu", PROFILE_HIGH_GRID,
                   PROFILE_LOW_LINK_V);
          u_plant.grid_pu = PROFILE_HIGH_GRID;
          u_plant.vp_set = PROFILE_LOW_LINK_V;
          u_plant.vn_set = PROFILE_LOW_LINK_V;
          set_current_ref(0.0, -0.6);
        end
        345: set_grid_impedance(2.0);
        355: begin
          $display("  outer references, Q_REF 0");
          u_apb.write(outer_bank_addr(0), q_of(link_v() / V_BASE));
          commit();
          u_apb.write(outer_addr(OUTER_MODE_WORD), 32'd0);
          outer_mode_set = 1;
        end
        365: begin
          $display("  Q_REF -0.6 pu");
          u_apb.write(outer_bank_addr(OUTER_K_Q_REF), q_of(-0.6));
          commit();
        end
        385: begin
          $display("  grid at 1.0 pu over 2 x 600 V, Q_REF 0");
          u_plant.grid_pu = 1.0;
          u_plant.vp_set = 600.0;
          u_plant.vn_set = 600.0;
          u_apb.write(outer_bank_addr(0), q_of(1200.0 / V_BASE));
          u_apb.write(outer_bank_addr(OUTER_K_Q_REF), 32'd0);
          commit();
        end
        default: ;
      endcase
      wait_frames(1);
      if ((u_log.ticks - first) % 50 == 0) begin
        measure_dq();
        $display("  tick %0d: id %f iq %f pu, Vp %0.1f V, Vn %0.1f V, latency max %0d", u_log.ticks,
                 id_pcc, iq_pcc, u_plant.vp, u_plant.vn, u_log.latency_max);
      end
    end
  endtask

  // Step of the d-axis grid current at SCR 6. The current is taken from the
  // plant eight times per tick in the frame of the capacitor voltage, and the
  // overshoot is its peak above the reference as a fraction of the step.
  task automatic case_overshoot();
    real step_size = 0.5;
    real peak, start_value, final_value, overshoot, rise_time;
    int n_final;
    u_plant.scr = 6.0;
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(1);
    settle_integrators();
    wait_frames(40);
    measure_dq();
    start_value = id_pcc;
    set_current_ref(step_size, 0.0);
    do @(posedge clk); while (!u_dut.u_ctrl.i_start);

    peak = start_value;
    rise_time = -1.0;
    final_value = 0.0;
    n_final = 0;
    for (int k = 0; k < 8 * ticks; k++) begin
      wait_clocks(t_half / 8);
      measure_dq();
      if (id_pcc > peak) peak = id_pcc;
      if (rise_time < 0.0 && id_pcc - start_value >= 0.9 * step_size) rise_time = k * t_half / 8 * T_CLK_NS * 1.0e-3;
      if (k >= 6 * ticks) begin
        final_value += id_pcc;
        n_final++;
      end
    end
    final_value /= n_final;
    overshoot = 100.0 * (peak - start_value - step_size) / step_size;
    $display("  step of %0.2f pu at SCR %0.1f: start %f, peak %f, final %f pu, 90 %% after %0.0f us",
             step_size, u_plant.scr, start_value, peak, final_value, rise_time);
    $display("  overshoot %0.2f %% of the step above the reference, %0.2f %% above the final value (limit 5 %%)",
             overshoot, 100.0 * (peak - final_value) / (final_value - start_value));
    if (abs_real(final_value - start_value - step_size) > 0.1 * step_size)
      fail("current did not settle at the reference");
    if (overshoot > 5.0) fail($sformatf("overshoot %0.2f %% above 5 %%", overshoot));
  endtask

  // wait for a leg state
  task automatic wait_leg_state(logic [3:0] state, output bit found);
    found = 0;
    for (int k = 0; k < 6 * t_half && !found; k++) begin
      @(posedge clk);
      for (int p = 0; p < N_PH; p++) if (gate[4*p+:4] == state) found = 1;
    end
  endtask

  // reset in every leg state and in mid-traffic
  task automatic case_reset();
    int lengths[4] = '{1, 3, 254, 1000};
    logic [3:0] states[5] = '{LEG_P, LEG_O, LEG_N, LEG_S2, LEG_S3};
    bit found;
    bit stop;
    logic [31:0] pending;
    logic [31:0] data;

    new_log();
    bring_up(0);
    set_current_ref(0.5, 0.0);
    wait_frames(4);
    foreach (lengths[i]) begin
      foreach (states[j]) begin
        wait_leg_state(states[j], found);
        if (!found) fail($sformatf("leg state %4b never seen", states[j]));
        new_log();
        @(negedge clk);
        rst_n = 1'b0;
        repeat (lengths[i]) @(posedge clk);
        #1 rst_n = 1'b1;
        glb_ctrl = '0;

        // access right after the reset
        u_apb.read_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
        wait_clocks(2 * DT_MAX);
        if (gate != '0) fail("gates not off after reset");

        // drive the legs into P and N
        set_current_ref(0.5, 0.0);
        wait_reset_hold();
        set_gates(1);
        wait_frames(3);
        check_running();
        $display("  reset of %0d clocks in state %4b: gates safe, restarted", lengths[i],
                 states[j]);
      end
    end

    // Reset in the middle of host traffic. The transfer in flight waits with
    // PREADY low and completes after the reset, so it is the first access.
    u_apb.write(cc_addr(CC_K_ID_REF), q_of(0.1));
    stop = 0;
    fork
      begin
        for (int k = 1; !stop; k++) begin
          pending = 32'h0000_4000 + k;
          u_apb.write(cc_addr(CC_K_KP), pending);
          if (!stop) u_apb.read_expect(cc_addr(CC_K_KP), pending);
        end
      end
      begin
        wait_clocks(57);
        stop = 1;
        new_log();
        pulse_reset(5);
      end
    join
    u_apb.read_expect(cc_addr(CC_K_ID_REF), CC_BANK_RESET[CC_K_ID_REF]);
    u_apb.read(cc_addr(CC_K_KP), data);

    // accept the write in flight either way
    if (data != CC_BANK_RESET[CC_K_KP] && data != pending)
      fail($sformatf("KP %08x after the reset, expected %08x or %08x", data,
                     CC_BANK_RESET[CC_K_KP], pending));
    $display("  reset in mid-traffic: bank at reset values, KP %08x after the transfer in flight",
             data);
    wait_reset_hold();
    set_gates(1);
    wait_frames(4);
    check_running();
  endtask

  // change the OSR while running
  task automatic case_osr();
    int osr_list[4] = '{32, 256, 32, 128};
    real vp_before, vp_after, mag_before, mag_after;
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(0);
    set_current_ref(0.2, 0.0);

    // let |V+| settle
    wait_frames(300);
    foreach (osr_list[i]) begin
      wait_frames(1);
      vp_before = frame_value(CH_VP);
      mag_before = real'(sync_exp.vp_mag) / 1048576.0;
      set_osr(osr_list[i]);
      for (int k = 0; k < 4; k++) begin
        wait_frames(1);
        vp_after = frame_value(CH_VP);
        do @(posedge clk); while (!u_dut.u_ctrl.o_sync_done);
        mag_after = real'(sync_exp.vp_mag) / 1048576.0;
        if (abs_real(vp_after - vp_before) > 0.01 * abs_real(vp_before) ||
            abs_real(mag_after - mag_before) > 0.01 * abs_real(mag_before))
          fail($sformatf("OSR %0d: step in calibrated value (Vp %f to %f, |V+| %f to %f)",
                         osr_list[i], vp_before, vp_after, mag_before, mag_after));
      end
      $display("  OSR %0d: Vp %f full scale, |V+| %f pu, no step", osr_list[i], vp_after, mag_after);
      wait_frames(8);
    end
  endtask

  // At T_HALF 512 a window of OSR 42 puts F 268 clocks after its apex, so the
  // shadow load of F+261 falls after the next apex and must overrun and trip.
  // OSR 42 is kept for one window between windows of OSR 32, because the
  // decimator needs T_HALF >= 6 (R_k + R_k+1) + 56.
  // The half period keeps the load of an OSR 32 window before the next apex
  // (6 R + 17 + latency = 620 clocks) but not that of an OSR 42 window (680).
  localparam int OSR_SHORT_T_HALF = 640;

  task automatic case_osr_short();
    glb_stat_t st;
    logic [31:0] word;
    int overruns;
    u_plant.dc_stiff = 1;
    bring_up(0);
    set_current_ref(0.2, 0.0);
    set_osr(32);
    wait_frames(4);
    u_apb.read(PWM_BASE, word);
    u_apb.write(PWM_BASE, {word[31:16], 16'(OSR_SHORT_T_HALF)});
    wait_frames(2);
    t_half = OSR_SHORT_T_HALF;
    wait_frames(20);
    check_running();
    overruns = int'(seq_stat.overrun_count);
    if (seq_stat.overrun)
      fail($sformatf("overrun at T_HALF %0d and OSR 32: %0s", OSR_SHORT_T_HALF, seq_causes()));
    $display("  T_HALF %0d, OSR 32: running, latency %0d", OSR_SHORT_T_HALF, seq_stat.lat_last);

    // One window at OSR 42, in a tick that is not an outer tick, because an
    // outer tick that late would also miss its apex.
    do begin
      do @(posedge clk); while (!u_dut.apex);
      repeat (2) @(posedge clk);
    end while (u_dut.u_seq.o_outer_phase == 2'(OUTER_PHASE + 2));
    set_osr(42);
    do @(posedge clk); while (!u_dut.apex);
    set_osr(32);
    wait_frames(6);
    glb_read_stat(st);
    $display("  one window at OSR 42: sequencer %0s, stat %08x, gates %03x", seq_causes(), 32'(st),
             gate);
    if (!seq_stat.overrun || !seq_stat.cause_late || int'(seq_stat.overrun_count) != overruns + 1)
      fail("the load after the next apex was not a late overrun");
    if (!st.tripped || st.first_fault != FLT_OVERRUN || st.run || !st.gates_off || gate != '0)
      fail($sformatf("stage not safe after the overrun (stat %08x, gates %03x)", 32'(st), gate));
  endtask

  // T_HALF 512 at OSR 32. The frame comes at A + 208 and the present
  // schedules load at F + 398, after the next apex at A + 512, so every tick
  // must be a late overrun and the stage must trip on FLT_OVERRUN (Sequencer
  // page, Half period and OSR). No other cause, source or assertion may fail.
  localparam logic [31:0] T512_NORM = 32'h5A00_0020;
  localparam logic [31:0] T512_PWM_CFG0 = 32'h08A0_0200;
  localparam int T512_HALF = 512;
  localparam int T512_TICKS = 40;
  localparam logic [31:0] T512_STATUS_ERRORS = 32'h0001_7297;

  task automatic wait_pwm_apex(output longint at);
    do @(posedge clk); while (!u_dut.u_pwm.o_apex);
    at = cycle;
  endtask

  task automatic case_osr_t512();
    glb_stat_t st;
    logic [31:0] status, latched;
    longint apex_prev, apex_at;
    int count_prev, count_now, frames_prev, late_ticks, n;

    $display("NORM %08x from reset, two apexes, then PWM_CFG0 %08x", T512_NORM, T512_PWM_CFG0);
    pulse_reset(20);
    u_apb.read_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
    u_apb.write(sdm_addr(SDM_NORM_WORD), T512_NORM);
    wait_pwm_apex(apex_at);
    wait_pwm_apex(apex_at);
    u_apb.write(PWM_BASE, T512_PWM_CFG0);

    // wait for the first half period of 512 clocks
    wait_pwm_apex(apex_prev);
    n = 0;
    do begin
      wait_pwm_apex(apex_at);
      if (apex_at - apex_prev != T512_HALF) apex_prev = apex_at;
      if (++n > 3) fail("no half period of 512 clocks within three apexes of the write");
    end while (apex_prev != apex_at - T512_HALF);
    t_half = T512_HALF;
    wait_clocks(4);
    count_prev = int'(seq_stat.overrun_count);
    frames_prev = int'(frames_checked);
    $display("  half period of %0d clocks from clock %0d, overruns so far %0d (%0s)", T512_HALF, apex_prev,
             count_prev, seq_causes());

    // every tick must overrun exactly once
    late_ticks = 0;
    for (int k = 0; k < T512_TICKS; k++) begin
      apex_prev = apex_at;
      wait_pwm_apex(apex_at);
      wait_clocks(4);
      count_now = int'(seq_stat.overrun_count);
      if (apex_at - apex_prev != T512_HALF)
        error($sformatf("tick %0d: apex %0d clocks after the one before", k, apex_at - apex_prev));
      if (int'(frames_checked) != frames_prev + 1)
        error($sformatf("tick %0d: %0d frames between two apexes", k, int'(frames_checked) - frames_prev));
      if (count_now == count_prev + 1 && seq_stat.cause_late) late_ticks++;
      else error($sformatf("tick %0d: overrun count %0d after %0d (%0s)", k, count_now, count_prev, seq_causes()));
      count_prev = count_now;
      frames_prev = int'(frames_checked);
      if (k % 10 == 9) $display("  %0d ticks at T_HALF %0d, %0d late overruns", k + 1, T512_HALF, late_ticks);
    end

    // judge the trip and the absence of every other error
    glb_read_stat(st);
    u_apb.read(glb_addr(GLB_STATUS_WORD), status);
    u_apb.read(PROT_BASE + 12'(4 * (PROT_CFG_WORDS + 1)), latched);
    $display("  sequencer %0s", seq_causes());
    $display("  GLB_STAT %08x, GLB_STATUS %08x, PROT_LATCHED %08x, o_trip %b, gates %03x", 32'(st), status,
             latched, trip, gate);
    if (late_ticks != T512_TICKS) error($sformatf("%0d of %0d ticks were late overruns", late_ticks, T512_TICKS));
    if (!seq_stat.overrun || !seq_stat.cause_late || seq_stat.cause_sync || seq_stat.cause_cc ||
        seq_stat.cause_mod || seq_stat.watchdog || seq_stat.frame_lost || seq_stat.apex_lost)
      error($sformatf("sequencer %0s, expected late overruns alone", seq_causes()));
    if (!st.tripped || st.first_fault != FLT_OVERRUN || st.run || !st.gates_off)
      error($sformatf("GLB_STAT %08x, expected TRIPPED, FIRST_FAULT %0d and the gates off", 32'(st),
                      FLT_OVERRUN));
    if (latched != 32'h1 << FLT_OVERRUN)
      error($sformatf("PROT_LATCHED %08x, expected %08x", latched, 32'h1 << FLT_OVERRUN));
    if (!status[6] || !status[10] || !status[15])
      error($sformatf("GLB_STATUS %08x without OVERRUN, TRIP and FAULT", status));
    if ((status & T512_STATUS_ERRORS) != 0)
      error($sformatf("GLB_STATUS %08x has error events %08x", status, status & T512_STATUS_ERRORS));
    if (trip !== 1'b1 || gate != '0) error($sformatf("o_trip %b and gates %03x after the trip", trip, gate));
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
    $display("  %0d ticks at T_HALF %0d and OSR 32: a late overrun in each, tripped on FLT_OVERRUN", T512_TICKS,
             T512_HALF);
  endtask

  function automatic string seq_causes();
    return $sformatf("overrun %b watchdog %b late %b sync %b cc %b mod %b frame_lost %b apex_lost %b count %0d",
                     seq_stat.overrun, seq_stat.watchdog, seq_stat.cause_late, seq_stat.cause_sync,
                     seq_stat.cause_cc, seq_stat.cause_mod, seq_stat.frame_lost, seq_stat.apex_lost,
                     seq_stat.overrun_count);
  endfunction

  function automatic int frame_osr();
    frame_t f = u_dut.u_ctrl.i_frame;
    return int'(f.norm.osr);
  endfunction

  // normalise one channel of the frame
  function automatic real frame_value(int ch);
    frame_t f = u_dut.u_ctrl.i_frame;
    return real'(f.raw[ch]) * real'(f.norm.mant) / (2.0 ** f.norm.shift) / 1048576.0;
  endfunction

  // Overmodulation on a sagging, unbalanced link: the halves start at 520 V
  // and 440 V on their capacitors, a reactive reference needs more than the
  // linear range, and the PV source sags from 960 V to 900 V. A 2 ohm load
  // takes the power that the limited current pushes into the link.
  task automatic case_overmod();
    int sat_ticks;
    real xd, xq, x_max, np_start, np_end;
    u_plant.dc_stiff = 0;
    new_log();
    bring_up(1);
    settle_integrators();
    u_plant.pv_voc = 960.0;
    u_plant.pv_isc = 1000.0;
    u_plant.r_load = 2.0;
    u_plant.vp = 520.0;
    u_plant.vn = 440.0;
    np_start = u_plant.vp - u_plant.vn;
    set_current_ref(0.0, -1.0);
    x_max = 0.0;
    sat_ticks = 0;
    for (int k = 0; k < ticks; k++) begin
      u_plant.pv_voc = 960.0 - 60.0 * k / ticks;
      wait_frames(1);
      do @(posedge clk); while (!u_dut.u_ctrl.o_cc_done);
      @(posedge clk);
      xd = abs_real(real'(signed'(u_dut.u_ctrl.u_cc.u_eng.o_reg[CC_R_XD_P])) / 1048576.0);
      xq = abs_real(real'(signed'(u_dut.u_ctrl.u_cc.u_eng.o_reg[CC_R_XQ_P])) / 1048576.0);
      if (xd > x_max) x_max = xd;
      if (xq > x_max) x_max = xq;
      if (u_dut.u_ctrl.o_cmp_sat != 0) sat_ticks++;
      if (k % 50 == 0)
        $display("  tick %0d: Vp %0.1f V, Vn %0.1f V, limit %b, integrators up to %f pu", k, u_plant.vp,
                 u_plant.vn, u_dut.u_ctrl.o_mod_exp.limit_cur, x_max);
    end
    np_end = u_plant.vp - u_plant.vn;
    $display("  compare saturation in %0d ticks, integrators up to %f pu, Vp - Vn %0.1f V to %0.1f V",
             sat_ticks, x_max, np_start, np_end);
    if (sat_ticks != 0) fail("compare saturation flag set");
    if (x_max > real'(CC_BANK_RESET[CC_K_INT_MAX]) / 1048576.0 + 1.0e-6)
      fail("integrator beyond its limit");
    if (abs_real(np_end) >= abs_real(np_start)) fail("neutral-point difference did not fall");
  endtask

  // lower the link while running
  task automatic case_dclink();
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(0);
    set_current_ref(0.3, 0.1);
    for (int k = 0; k < ticks; k++) begin
      u_plant.vp_set = 600.0 - 150.0 * k / ticks;
      u_plant.vn_set = 600.0 - 150.0 * k / ticks;
      wait_frames(1);
      if (k % 50 == 0) $display("  tick %0d: link %0.1f V", k, u_plant.vp + u_plant.vn);
    end
  endtask

  // A stopped modulator clock trips the watchdog, and the gates reach the
  // safe state within 16 clocks plus the dead time of the fault.
  task automatic case_watchdog();
    longint stop_at, fault_at, outer_at, all_at;
    new_log();
    bring_up(0);
    set_current_ref(0.3, 0.0);
    wait_frames(4);
    check_running();
    u_sdm.stop_clock = 1;
    stop_at = cycle;
    expect_frames = 0;
    fault_at = -1;
    outer_at = -1;
    all_at = -1;
    while (all_at < 0) begin
      @(posedge clk);
      if (fault_at < 0 && u_dut.u_seq.o_fault) fault_at = cycle;
      if (fault_at >= 0 && outer_at < 0 && (gate & 12'h999) == 0) outer_at = cycle;
      if (fault_at >= 0 && all_at < 0 && gate == 0) all_at = cycle;
      if (cycle - stop_at > 4 * t_half) fail("no watchdog trip within four ticks");
    end
    $display("  watchdog %0d clocks after the stop, missing clock flag %b", fault_at - stop_at,
             sdm_stat.clk_missing);
    $display("  outer gates low %0d clocks and all gates low %0d clocks after the fault",
             outer_at - fault_at, all_at - fault_at);
    if (!seq_stat.watchdog) fail("watchdog status not set");
    if (!sdm_stat.clk_missing) fail("missing modulator clock not flagged");
    if (outer_at - fault_at > 16) fail("outer gates later than 16 clocks");
    if (all_at - fault_at > 16 + PWM_DEAD_TIME_RESET) fail("inner gates later than 16 clocks plus the dead time");

    // restore the clock and restart
    u_sdm.stop_clock = 0;
    wait_frames(2);
    u_apb.write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h4);
    wait_frames(3);
    check_running();
    $display("  restarted after the clock returned and a clear");
    expect_frames = 1;
  endtask

  // Follow the apex, the active cc bank, the sequencer fault and the gates
  // clock by clock. The block runs at the clock edge before the design
  // updates, so every value belongs to clock mon_clock, the same number that
  // cycle holds 1 ns after the edge that starts that clock.
  longint mon_clock = 0;
  longint apex_clock = -1;
  longint bank_clock = -1;
  longint fault_clock = -1;
  longint outer_high_clock = -1;
  longint gate_high_clock = -1;
  longint rise_clock = -1;
  longint sync_clock = -1;
  logic [31:0] mon_tick = '0;
  logic [CC_BANK_WORDS-1:0][31:0] mon_bank = '0;
  logic [CC_BANK_WORDS-1:0][31:0] cc_bank_tap;
  assign cc_bank_tap = u_dut.u_ctrl.i_cc_coef;
  logic [N_GATE-1:0] mon_gate = '0;
  logic mon_fault = 1'b0;

  typedef struct {
    longint clock;
    int tick;
    bit run;
    logic [31:0] kp;
    logic [31:0] id_ref;
  } frame_note_t;
  frame_note_t frame_notes[$];
  int notes_fd = 0;

  always @(posedge clk) begin
    frame_note_t note;
    if (u_dut.u_seq.o_tick != mon_tick) apex_clock = mon_clock - 1;
    if (cc_bank_tap != mon_bank) begin
      bank_clock = mon_clock;
      mon_bank = cc_bank_tap;
    end
    if (u_dut.u_seq.o_fault && !mon_fault) fault_clock = mon_clock;
    if ((gate & 12'h999) != 0) outer_high_clock = mon_clock;
    if (gate != 0) gate_high_clock = mon_clock;
    if ((gate & ~mon_gate) != 0) rise_clock = mon_clock;
    if (sync_out) sync_clock = mon_clock;
    if (frame_strobe) begin
      note.clock = mon_clock;
      note.tick = int'(u_dut.u_seq.o_tick);
      note.run = run;
      note.kp = cc_bank_tap[CC_K_KP];
      note.id_ref = cc_bank_tap[CC_K_ID_REF];
      frame_notes.push_back(note);
      if (frame_notes.size() > 64) void'(frame_notes.pop_front());
    end
    mon_tick = u_dut.u_seq.o_tick;
    mon_gate = gate;
    mon_fault = u_dut.u_seq.o_fault;
    mon_clock++;
  end

  // wait until 1 ns after the edge that starts a given clock
  task automatic wait_past(longint clock);
    while (cycle < clock) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wait_until(longint clock);
    if (cycle >= clock) fail($sformatf("clock %0d already passed (now %0d)", clock, cycle));
    wait_past(clock);
  endtask

  // wait for the next apex and return its clock
  task automatic wait_apex(output longint clock);
    logic [31:0] tick_before;
    tick_before = u_dut.u_seq.o_tick;
    while (u_dut.u_seq.o_tick == tick_before) @(posedge clk);
    wait_clocks(2);
    #1;
    clock = apex_clock;
  endtask

  function automatic frame_note_t frame_after(longint clock);
    foreach (frame_notes[i]) if (frame_notes[i].clock > clock) return frame_notes[i];
    fail($sformatf("no frame after clock %0d", clock));
  endfunction

  function automatic frame_note_t frame_before(longint clock);
    for (int i = frame_notes.size() - 1; i >= 0; i--)
      if (frame_notes[i].clock < clock) return frame_notes[i];
    fail($sformatf("no frame before clock %0d", clock));
  endfunction

  task automatic glb_status_clear(logic [31:0] bits);
    u_apb.write(glb_addr(GLB_STATUS_WORD), bits);
  endtask

  // check the turn-off order against the fault clock
  task automatic check_trip_bound(longint fault_at, string label);
    longint outer_low, all_low;
    outer_low = outer_high_clock + 1 - fault_at;
    all_low = gate_high_clock + 1 - fault_at;
    $display("  %s: outer gates low %0d clocks and every gate low %0d clocks after the fault", label,
             outer_low < 0 ? 0 : outer_low, all_low < 0 ? 0 : all_low);
    if (outer_low > 16)
      fail($sformatf("%s: outer gates low %0d clocks after the fault", label, outer_low));
    if (all_low > 16 + PWM_DEAD_TIME_RESET)
      fail($sformatf("%s: gates low %0d clocks after the fault, bound %0d", label, all_low,
                     16 + PWM_DEAD_TIME_RESET));
    if (rise_clock >= fault_at + 16)
      fail($sformatf("%s: a gate rose %0d clocks after the fault", label, rise_clock - fault_at));
  endtask

  // The commit must reach the active bank in the apex clock whatever the
  // trip does, and the first frame after the apex must carry it.
  task automatic check_commit_applied(longint apex, logic [31:0] kp, logic [31:0] id_ref,
                                      logic [31:0] kp_old, logic [31:0] id_ref_old, string label);
    glb_commit_t commit_state;
    logic [31:0] status;
    frame_note_t old_frame, new_frame;
    if (apex_clock < apex) fail($sformatf("%s: apex not seen yet", label));
    if (bank_clock != apex + 1)
      fail($sformatf("%s: active bank changed in clock %0d, apex %0d", label, bank_clock, apex));
    if (mon_bank[CC_K_KP] != kp || mon_bank[CC_K_ID_REF] != id_ref)
      fail($sformatf("%s: active kp %08x id_ref %08x, committed %08x %08x", label,
                     mon_bank[CC_K_KP], mon_bank[CC_K_ID_REF], kp, id_ref));
    u_apb.read(glb_addr(GLB_COMMIT_WORD), commit_state);
    if (commit_state.pending) fail($sformatf("%s: commit still pending after its apex", label));
    u_apb.read_expect(cc_addr(CC_K_KP) + 12'h400, kp);
    u_apb.read_expect(cc_addr(CC_K_ID_REF) + 12'h400, id_ref);
    u_apb.read(glb_addr(GLB_STATUS_WORD), status);
    if (!status[11]) fail($sformatf("%s: COMMIT_APPLIED not set", label));
    glb_status_clear(32'h800);

    // compare the banks of the frames on either side of the apex
    old_frame = frame_before(apex);
    new_frame = frame_after(apex);
    if (old_frame.kp != kp_old || old_frame.id_ref != id_ref_old)
      fail($sformatf("%s: tick %0d before the apex has kp %08x id_ref %08x, expected %08x %08x", label,
                     old_frame.tick, old_frame.kp, old_frame.id_ref, kp_old, id_ref_old));
    if (new_frame.kp != kp || new_frame.id_ref != id_ref)
      fail($sformatf("%s: tick %0d after the apex has kp %08x id_ref %08x", label, new_frame.tick,
                     new_frame.kp, new_frame.id_ref));
    $fdisplay(notes_fd, "C %0d %08x %08x", new_frame.tick, kp, id_ref);
    $display("  %s: bank active from clock %0d (apex %0d), first used in tick %0d, pending clear",
             label, bank_clock, apex, new_frame.tick);
  endtask

  // clear the trip and check that the stage runs on the new bank
  task automatic restart_after_trip(logic [31:0] kp, logic [31:0] id_ref, string label);
    longint cleared_at;
    int edges_before;
    frame_note_t note;
    u_apb.write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h4);
    cleared_at = cycle;
    edges_before = u_mon.edges;
    wait_frames(4);
    check_running();
    note = frame_notes[frame_notes.size() - 1];
    if (!note.run || note.kp != kp || note.id_ref != id_ref)
      fail($sformatf("%s: tick %0d after the clear has run %b kp %08x id_ref %08x", label,
                     note.tick, note.run, note.kp, note.id_ref));
    if (u_mon.edges == edges_before) fail($sformatf("%s: no gate edge after the clear", label));
    $display("  %s: cleared, running on the new bank from tick %0d, %0d gate edges", label,
             frame_after(cleared_at).tick, u_mon.edges - edges_before);
  endtask

  // Commit and trip in the same tick. Each round commits a new kp and id_ref
  // and trips the stage near the apex that applies the commit: by the host
  // trip at fixed offsets from a valley and from a peak apex, by one write
  // that carries both the commit and the host trip, and by an overrun.
  typedef enum int {
    TRIP_OFFSET,
    JOINT_BEFORE,
    JOINT_AT,
    TRIP_OVERRUN
  } trip_round_e;

  task automatic case_commit_trip();
    int offsets[5] = '{-1500, -1, 0, 1, 1500};
    int rounds = 2 * $size(offsets) + 3;
    trip_round_e mode;
    logic [31:0] kp_old, id_ref_old, kp, id_ref;
    longint apex_before, apex, pulse_at, fault_at, frame_at;
    glb_commit_t commit_state;
    glb_stat_t st;
    seq_stat_t seq_before;
    int missed_before, limit, tries;
    bit want_valley, valley_before;
    string label, kind;

    notes_fd = $fopen("commits.txt", "w");
    u_plant.dc_stiff = 1;
    new_log();
    bring_up(0);
    set_current_ref(0.2, 0.0);
    wait_frames(20);
    kp_old = CC_BANK_RESET[CC_K_KP];
    id_ref_old = q_of(0.2);

    for (int round = 0; round < rounds; round++) begin
      int offset = offsets[round % $size(offsets)];
      if (round < 2 * $size(offsets)) mode = TRIP_OFFSET;
      else mode = trip_round_e'(round - 2 * $size(offsets) + 1);
      kp = 32'h3000 + 32'h0400 * (round % 5);
      id_ref = q_of(0.10 + 0.05 * (round % 6));
      want_valley = round < $size(offsets) || mode != TRIP_OFFSET;
      kind = want_valley ? "valley" : "peak";
      case (mode)
        TRIP_OFFSET:
          label = $sformatf("host trip at %0s apex %0s%0d", kind, offset < 0 ? "-" : "+",
                            offset < 0 ? -offset : offset);
        JOINT_BEFORE: label = "commit and host trip in one write, access at valley apex -1";
        JOINT_AT: label = "commit and host trip in one write, access at the valley apex";
        default: label = "overrun after the apex";
      endcase
      $display("%s", label);

      // load the pending bank
      check_running();
      u_apb.write(cc_addr(CC_K_KP), kp);
      u_apb.write(cc_addr(CC_K_ID_REF), id_ref);
      glb_status_clear(32'h800);

      // commit after an apex of the other kind, because apexes alternate
      tries = 0;
      do begin
        wait_apex(apex_before);
        wait_clocks(8);
        #1;
        valley_before = sync_clock >= apex_before - 4 && sync_clock <= apex_before + 8;
        if (++tries > 4) fail("no o_sync pulse near a valley apex");
      end while (mode != TRIP_OVERRUN && valley_before == want_valley);
      apex = apex_before + t_half;

      if (mode == JOINT_BEFORE || mode == JOINT_AT) begin
        // A commit written in the apex clock waits for the next apex.
        pulse_at = mode == JOINT_BEFORE ? apex : apex + 1;
        wait_until(pulse_at - 2);
        u_apb.write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'hA);
        fault_at = pulse_at;
        if (mode == JOINT_AT) apex += t_half;
      end else begin
        u_apb.write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h8);
        u_apb.read(glb_addr(GLB_COMMIT_WORD), commit_state);
        if (!commit_state.pending) fail($sformatf("%s: PENDING not set by the commit", label));
      end

      if (mode == TRIP_OFFSET) begin
        // The host trip pulse comes two clocks after the write starts.
        pulse_at = apex + offset;
        wait_until(pulse_at - 2);
        u_apb.write(glb_addr(GLB_CTRL_WORD), glb_ctrl | 32'h2);
        fault_at = pulse_at;
        if (offset < -100) begin
          u_apb.read(glb_addr(GLB_COMMIT_WORD), commit_state);
          glb_read_stat(st);
          if (!commit_state.pending || !st.tripped)
            fail($sformatf("%s: pending %b tripped %b before the apex", label, commit_state.pending,
                           st.tripped));
          $display("  tripped before the apex with the commit still pending");
        end
      end else if (mode == TRIP_OVERRUN) begin
        // Lower the latency limit after the load of this tick, which comes at
        // most 480 clocks after its frame, so the tick that the commit apex
        // opens is the first to overrun.
        limit = 100;
        wait_frames(1);
        wait_clocks(500);
        missed_before = int'(u_log.missed);
        seq_before = seq_stat;
        u_apb.write(SEQ_BASE, limit);
        wait_frames(1);
        #1;
        frame_at = frame_notes[frame_notes.size() - 1].clock;
        while (fault_clock < frame_at) begin
          @(posedge clk);
          if (cycle > frame_at + t_half) fail($sformatf("%s: no overrun fault in tick", label));
        end
        fault_at = fault_clock;
        u_apb.write(SEQ_BASE, SEQ_LAT_LIMIT_MAX);
        if (fault_at != frame_at + limit + 1)
          fail($sformatf("%s: fault in clock F+%0d, expected F+%0d", label, fault_at - frame_at,
                         limit + 1));
        $display("  overrun fault in clock F+%0d of tick %0d, limit %0d", fault_at - frame_at,
                 frame_notes[frame_notes.size() - 1].tick, limit);
      end

      // wait past the apex and the turn-off
      wait_until((apex > fault_at + 16 + DT_MAX ? apex : fault_at + 16 + DT_MAX) + 40);
      if (apex_clock != apex)
        fail($sformatf("%s: apex in clock %0d, expected %0d", label, apex_clock, apex));
      check_trip_bound(fault_at, label);
      glb_read_stat(st);
      if (!st.tripped || st.run || !st.gates_off)
        fail($sformatf("%s: stat %08x after the trip", label, 32'(st)));
      wait_past(apex + 1200);
      check_commit_applied(apex, kp, id_ref, kp_old, id_ref_old, label);

      // check that the overrun drops only the compare set of its tick
      if (mode == TRIP_OVERRUN) begin
        wait_frames(1);
        #1;
        if (int'(u_log.missed) != missed_before + 1)
          fail($sformatf("%s: %0d shadow loads dropped", label, int'(u_log.missed) - missed_before));
        if (!seq_stat.overrun || !seq_stat.cause_late ||
            seq_stat.overrun_count != seq_before.overrun_count + 1)
          fail($sformatf("%s: sequencer %0s", label, seq_causes()));
        $fdisplay(notes_fd, "O %0d", frame_after(apex).tick);
      end

      restart_after_trip(kp, id_ref, label);
      kp_old = kp;
      id_ref_old = id_ref;
    end
    $fclose(notes_fd);
  endtask

  // Anti-windup, preset and gain-move rules of imb_cc, checked on every tick on
  // the four axes. With the gates off each integrator is clamp((1 - k_ff) v).
  // With them on it is first moved by (old - new) k_ff v and then becomes
  // clamp(x + ki e + k_track dv, int_max), where dv is the difference of its
  // own axis (zero in the negative frame). The negative frame holds after the
  // radial backstop, and under the compare backstop an axis whose error has
  // the sign of its previous output holds. Modulator feedback counts only
  // after a tick with the gates on.
  localparam real AW_TOLERANCE = 2.0e-5;
  localparam int AW_X[4] = '{CC_R_XD_P, CC_R_XQ_P, CC_R_XD_N, CC_R_XQ_N};
  localparam int AW_V[4] = '{CC_R_VREF_PD, CC_R_VREF_PQ, CC_R_VREF_ND, CC_R_VREF_NQ};
  localparam int AW_E[4] = '{CC_R_ED_P, CC_R_EQ_P, CC_R_ED_N, CC_R_EQ_N};
  localparam string AW_AXIS[4] = '{"d+", "q+", "d-", "q-"};

  bit aw_check = 0;
  real windup_iq_ref = -0.8;
  real aw_hold_share = 0.9;
  bit aw_hold = 0;
  bit aw_have_prev = 0;
  bit aw_run_at_frame = 0;
  bit aw_run_prev = 0;
  int aw_ticks = 0;
  int aw_limited = 0;
  int aw_hold_ticks = 0;
  int aw_hold_limited = 0;
  q_t aw_x_prev[4];
  q_t aw_v_prev[4];
  q_t aw_x_start[4];
  real aw_k_ff_prev;
  real aw_drift[4];
  real aw_x_max = 0.0;
  real aw_worst = 0.0;

  always @(posedge clk) begin
    if (frame_strobe) aw_run_at_frame = run;
    if (u_dut.u_ctrl.o_cc_done && aw_check) check_anti_windup();
  end

  function automatic void check_anti_windup();
    q_t x[4], v[4], e[4];
    logic [31:0] bank[CC_BANK_WORDS];
    mod_exp_t mod;
    real ki, k_track, k_ff, k_ff_old, int_max, miss, drift, size, moved, want;
    real grid[4], dv[4];
    bit held, feedback;
    mod = u_dut.u_ctrl.o_mod_exp;
    for (int w = 0; w < CC_BANK_WORDS; w++) bank[w] = cc_bank_tap[w];
    for (int a = 0; a < 4; a++) begin
      x[a] = u_dut.u_ctrl.u_cc.u_eng.o_reg[AW_X[a]];
      v[a] = u_dut.u_ctrl.u_cc.u_eng.o_reg[AW_V[a]];
      e[a] = u_dut.u_ctrl.u_cc.u_eng.o_reg[AW_E[a]];
    end
    grid = '{q_real(sync_exp.vp_d), q_real(sync_exp.vp_q), q_real(sync_exp.vn_d),
             q_real(sync_exp.vn_q)};
    k_track = real'(signed'(bank[CC_K_TRACK][17:0])) / 16384.0;
    k_ff = real'(signed'(bank[CC_K_K_FF][17:0])) / 16384.0;
    int_max = q_real(bank[CC_K_INT_MAX]);
    feedback = aw_have_prev && aw_run_prev;
    dv = '{feedback ? q_real(mod.dv_d_cur) : 0.0, feedback ? q_real(mod.dv_q_cur) : 0.0, 0.0, 0.0};

    // check the preset while the gates are off
    if (!aw_run_at_frame) begin
      for (int a = 0; a < 4; a++) begin
        want = clip((1.0 - k_ff) * grid[a], -int_max, int_max);
        miss = abs_real(q_real(x[a]) - want);
        if (miss > aw_worst) aw_worst = miss;
        if (miss > AW_TOLERANCE)
          fail($sformatf("tick %0d: integrator %0s %f pu with the gates off, preset gives %f pu",
                         u_dut.u_seq.o_tick, AW_AXIS[a], q_real(x[a]), want));
      end
    end else if (aw_have_prev) begin
      aw_ticks++;
      if (mod.limit_cur) aw_limited++;
      if (aw_hold) begin
        aw_hold_ticks++;
        if (mod.limit_cur) aw_hold_limited++;
      end
      k_ff_old = aw_k_ff_prev;
      for (int a = 0; a < 4; a++) begin
        ki = real'(signed'(bank[a < 2 ? CC_K_KI_TS : CC_K_KI_TS_N][17:0])) / 262144.0;
        held = feedback && mod.sat_cur && e[a][31] == aw_v_prev[a][31];
        if (a >= 2 && feedback && mod.backstop_cur) held = 1;
        moved = clip(q_real(aw_x_prev[a]) + (k_ff_old - k_ff) * grid[a], -int_max, int_max);
        if (held) want = moved;
        else want = clip(moved + ki * q_real(e[a]) + k_track * dv[a], -int_max, int_max);
        miss = abs_real(q_real(x[a]) - want);
        if (miss > aw_worst) aw_worst = miss;
        if (miss > AW_TOLERANCE)
          fail($sformatf("tick %0d: integrator %0s %f pu, back-calculation gives %f pu (dv %f)",
                         u_dut.u_seq.o_tick, AW_AXIS[a], q_real(x[a]), want, dv[a]));
        if (aw_hold) begin
          drift = abs_real(q_real(x[a]) - q_real(aw_x_start[a]));
          if (drift > aw_drift[a]) aw_drift[a] = drift;
        end
        size = abs_real(q_real(x[a]));
        if (size > aw_x_max) aw_x_max = size;
      end
    end
    aw_x_prev = x;
    aw_v_prev = v;
    aw_k_ff_prev = k_ff;
    aw_run_prev = aw_run_at_frame;
    aw_have_prev = 1;
  endfunction

  // hold the loop at the limit and report how far the integrators moved
  task automatic hold_at_limit(string label);
    aw_x_start = aw_x_prev;
    aw_drift = '{0.0, 0.0, 0.0, 0.0};
    aw_hold_ticks = 0;
    aw_hold_limited = 0;
    aw_hold = 1;
    for (int k = 0; k < ticks; k++) begin
      wait_frames(1);
      if (k % 50 == 0) begin
        measure_dq();
        $display("  %s, tick %0d: id %f iq %f pu, limit %b, xd %f xq %f pu", label, k, id_pcc, iq_pcc,
                 u_dut.u_ctrl.o_mod_exp.limit_cur, real'(signed'(aw_x_prev[0])) / 1048576.0,
                 real'(signed'(aw_x_prev[1])) / 1048576.0);
      end
    end
    aw_hold = 0;
    $display("  %s: limit applied in %0d of %0d ticks, integrator drift d+ %f q+ %f d- %f q- %f pu",
             label, aw_hold_limited, aw_hold_ticks, aw_drift[0], aw_drift[1], aw_drift[2], aw_drift[3]);
    if (real'(aw_hold_limited) < aw_hold_share * aw_hold_ticks)
      fail($sformatf("%s: limit applied in only %0d of %0d ticks", label, aw_hold_limited,
                     aw_hold_ticks));
  endtask

  // Hold the reference for the hold of the case and report how far the
  // integrators moved. Every tick goes to cut.txt, where test.py checks
  // that the reference stays beyond the link by the rule.
  task automatic windup_hold(string label, string phase);
    aw_x_start = aw_x_prev;
    aw_drift = '{0.0, 0.0, 0.0, 0.0};
    aw_hold_ticks = 0;
    aw_hold_limited = 0;
    aw_hold = 1;
    for (int k = 0; k < ticks; k++) begin
      wait_frames(1);
      measure_dq();
      cut_write(phase, k, id_pcc, iq_pcc, pcc_magnitude(), 0.0, windup_iq_ref);
      if (k % 50 == 0)
        $display("  %s, tick %0d: id %f iq %f pu, limit %b, xd %f xq %f pu", label, k, id_pcc, iq_pcc,
                 u_dut.u_ctrl.o_mod_exp.limit_cur, real'(signed'(aw_x_prev[0])) / 1048576.0,
                 real'(signed'(aw_x_prev[1])) / 1048576.0);
    end
    aw_hold = 0;
    $display("  %s: limit applied in %0d of %0d ticks, integrator drift d+ %f q+ %f d- %f q- %f pu",
             label, aw_hold_limited, aw_hold_ticks, aw_drift[0], aw_drift[1], aw_drift[2], aw_drift[3]);
    cut_figure({phase, "_limit_share"}, real'(aw_hold_limited) / real'(aw_hold_ticks > 0 ? aw_hold_ticks : 1),
               aw_hold_share, 0, 0);
  endtask

  // Follow the grid current vector after a release, eight samples a tick,
  // and write every sample to cut.txt. test.py judges the release against
  // the reference, or against the current of the feasible-reference rule
  // where the plant cannot carry the reference (doc/testbench.rst,
  // Feasible references).
  task automatic check_recovery(real id_ref, real iq_ref, real id_start, real iq_start, string phase);
    $fdisplay(cut_fd, "S %s %0.6f %0.6f %0.6f %0.6f", phase, id_start, iq_start, id_ref, iq_ref);
    for (int k = 0; k < 8 * 120; k++) begin
      wait_clocks(t_half / 8);
      measure_dq();
      $fdisplay(cut_fd, "W %s %0d %0.6f %0.6f %0.6f %0.3f %0d %0d %0d", phase, k, id_pcc, iq_pcc,
                pcc_magnitude(), link_v(), u_dut.u_ctrl.o_mod_exp.limit_cur, cut_d_now || cut_q_now,
                cut_valid_now);
      if (k % (8 * 20) == 0)
        $display("  %s, tick %0d: id %f iq %f pu, limit %b, xd %f xq %f pu", phase, k / 8, id_pcc, iq_pcc,
                 u_dut.u_ctrl.o_mod_exp.limit_cur, real'(signed'(aw_x_prev[0])) / 1048576.0,
                 real'(signed'(aw_x_prev[1])) / 1048576.0);
    end
    $fdisplay(cut_fd, "E %s %0d", phase, u_dut.u_ctrl.o_mod_exp.limit_cur);
    $fflush(cut_fd);
  endtask

  // Integrator windup at the vector limit of imb_mod. At SCR 6 a reactive
  // reference of -0.8 pu lifts the filter voltage to 1.16 pu, and the
  // converter needs 1.24 pu. That is above the limit of 1.11 pu on a link of
  // 2 x 540 V and still above the 1.23 pu of 2 x 600 V, so the link is raised
  // to 2 x 680 V (1.39 pu) for the release. The second release is a
  // reference of zero, which needs 1.00 pu.
  localparam real WINDUP_RELEASE_V = 680.0;

  task automatic case_windup();
    real iq_ref = -0.8;
    real id_start, iq_start;
    aw_check = 1;
    cut_open();
    u_plant.dc_stiff = 1;
    new_log();
    cut_plant_note();
    bring_up(1);
    settle_integrators();

    $display("link lowered to 2 x 540 V");
    u_plant.vp_set = 540.0;
    u_plant.vn_set = 540.0;
    windup_step("lower");
    wait_frames(20);
    if (u_dut.u_ctrl.o_mod_exp.limit_cur) fail("limit applied at zero reference");

    $display("reactive reference %0.2f pu held for %0d ticks", iq_ref, ticks);
    set_current_ref(0.0, iq_ref);
    windup_step("hold1");
    windup_iq_ref = iq_ref;
    windup_hold("first hold", "hold1");
    measure_dq();
    id_start = id_pcc;
    iq_start = iq_pcc;

    $display("release by raising the link to 2 x %0.0f V", WINDUP_RELEASE_V);
    u_plant.vp_set = WINDUP_RELEASE_V;
    u_plant.vn_set = WINDUP_RELEASE_V;
    windup_step("release1");
    check_recovery(0.0, iq_ref, id_start, iq_start, "release1");

    $display("link lowered to 2 x 540 V again");
    u_plant.vp_set = 540.0;
    u_plant.vn_set = 540.0;
    windup_step("hold2");
    windup_hold("second hold", "hold2");
    measure_dq();
    id_start = id_pcc;
    iq_start = iq_pcc;

    $display("release by a reference of zero");
    set_current_ref(0.0, 0.0);
    windup_step("release2");
    windup_iq_ref = 0.0;
    check_recovery(0.0, 0.0, id_start, iq_start, "release2");
    windup_tail();

    $display("anti-windup: %0d ticks checked, %0d under the limit, worst difference %0.2e pu", aw_ticks,
             aw_limited, aw_worst);
    $display("integrators within %f pu", aw_x_max);
    cut_figure("limit_ticks", real'(aw_limited), 1.0, 0, 0);
    if (aw_x_max > real'(CC_BANK_RESET[CC_K_INT_MAX]) / 1048576.0 + 1.0e-6)
      fail("integrator beyond int_max");
    $fclose(cut_fd);
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask

  // Count every change of a request of the processes below, which all wait
  // on this one variable. Each distinct event expression costs the simulator
  // several evaluations per clock, whether or not a process waits on it.
  int handshake = 0;

  `include "dv/tb/imb_tb_cases_ctrl.svh"
  `include "dv/tb/imb_tb_cases_prot.svh"
  `include "dv/tb/imb_tb_cases_ride.svh"
  `include "dv/tb/imb_tb_cases_cut.svh"
  `include "dv/tb/imb_tb_cases_limit.svh"
  `include "dv/tb/imb_tb_cases_apb.svh"
  `include "dv/tb/imb_tb_cases_meas.svh"
  `include "dv/tb/imb_tb_cases_gate.svh"
  `include "dv/tb/imb_tb_cases_rec.svh"

  // Check every raw frame against the reference decimator. The window ends a
  // few bits before F, and the pin-to-capture delay is not fixed to the
  // clock, so the newest bits skipped are searched and must fit all twelve
  // channels at once.
  // The reference words of the last matched frame are kept for the cases.
  bit check_frames = 1;
  int unsigned frames_checked = 0;
  int frame_skip = -1;
  longint ref_raw[N_CH];
  always @(posedge clk) begin
    if (frame_strobe && check_frames) check_frame();
  end

  function automatic void check_frame();
    frame_t f = u_dut.u_ctrl.i_frame;
    int r = int'(f.norm.osr);
    longint words[N_CH];
    bit match;
    if (u_sinc3.count < longint'(3 * r + 16)) return;
    for (int skip = 0; skip <= 8; skip++) begin
      match = 1;
      for (int ch = 0; ch < N_CH && match; ch++) begin
        words[ch] = u_sinc3.word(ch, r, skip);
        if (words[ch] != longint'(f.raw[ch])) match = 0;
      end
      if (match) begin
        frame_skip = skip;
        ref_raw = words;
        frames_checked++;
        return;
      end
    end
    fail($sformatf("raw frame at tick %0d differs from the reference sinc3 (ch0 %0d, reference %0d)",
                   u_dut.u_seq.o_tick, f.raw[0], u_sinc3.word(0, r, frame_skip < 0 ? 4 : frame_skip)));
  endfunction

  // check PREADY in reset
  logic [1:0] rst_pipe = 2'b11;
  always @(posedge clk) begin
    if (rst_pipe == 2'b00 && !rst_n && pready) fail("PREADY high in reset");
    rst_pipe <= {rst_pipe[0], rst_n};
  end

  // watch frames and run length
  always @(posedge clk) begin
    if (frame_strobe || !rst_n) last_frame = cycle;
    if (expect_frames && rst_n && cycle - last_frame > 4 * t_half)
      fail($sformatf("no frame for %0d clocks", cycle - last_frame));
    if (max_cycles > 0 && cycle > max_cycles) fail($sformatf("watchdog: %0d clocks", cycle));
  end

  // Assertions wait until the first reset has reached every unit, because
  // the flops hold random values until the synchronized reset arrives.
  initial begin
    $assertoff;
    do @(posedge clk); while (rst_n);
    repeat (4) @(posedge clk);
    $asserton;
  end

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "profile";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ticks=%d", ticks));
    void'($value$plusargs("lock_step=%d", lock_step));
    if ($test$plusargs("verbose")) u_log.verbose = 1;
    void'($value$plusargs("settle_gain=%d", settle_gain));
    void'($value$plusargs("settle_ticks=%d", settle_ticks));
    void'($urandom(seed));
    max_cycles = 64'(ticks + 2500) * t_half;
    expect_frames = 1;
    u_mon.dead_time = PWM_DEAD_TIME_RESET;
    u_mon.min_pulse = PWM_MIN_PULSE_RESET;
    wall_start = wall_seconds();
    $display("top: case %s, seed %0d, %0d ticks", test_case, seed, ticks);

    // Fork the case, so that it and the tasks expanded into it are compiled
    // as a function of their own. The forked process ends the run.
    case (test_case)
      "startup": fork begin case_startup(); end_run(); end join_none
      "profile": fork begin case_profile(); end_run(); end join_none
      "overshoot": fork begin case_overshoot(); end_run(); end join_none
      "reset": fork begin case_reset(); end_run(); end join_none
      "osr": fork begin case_osr(); end_run(); end join_none
      "osr_short": fork begin case_osr_short(); end_run(); end join_none
      "osr_t512": fork begin case_osr_t512(); end_run(); end join_none
      "overmod": fork begin case_overmod(); end_run(); end join_none
      "dclink": fork begin case_dclink(); end_run(); end join_none
      "watchdog": fork begin case_watchdog(); end_run(); end join_none
      "commit_trip": fork begin case_commit_trip(); end_run(); end join_none
      "windup": fork begin case_windup(); end_run(); end join_none
      "sag_matrix": fork begin case_sag_matrix(); end_run(); end join_none
      "outer_windup": fork begin case_outer_windup(); end_run(); end join_none
      "nseq_limit": fork begin case_nseq_limit(); end_run(); end join_none
      "nseq_zero": fork begin case_nseq_zero(); end_run(); end join_none
      "outer_overmod": fork begin case_outer_overmod(); end_run(); end join_none
      "precharge": fork begin case_precharge(); end_run(); end join_none
      "sup_trip": fork begin case_sup_trip(); end_run(); end join_none
      "nseq_step": fork begin case_nseq_step(); end_run(); end join_none
      "nseq_windup": fork begin case_nseq_windup(); end_run(); end join_none
      "prot_sources", "prot_commit", "prot_loop", "rec", "prot_los":
      fork begin case_prot(test_case); end_run(); end join_none
      "start_live": fork begin case_start_live(); end_run(); end join_none
      "restart_voc": fork begin case_restart_voc(); end_run(); end join_none
      "start_bare": fork begin case_start_bare(); end_run(); end join_none
      "sag_bare": fork begin case_sag_bare(); end_run(); end join_none
      "kff_commit": fork begin case_kff_commit(); end_run(); end join_none
      "nseq_recover": fork begin case_nseq_recover(); end_run(); end join_none
      "jump": fork begin case_jump(); end_run(); end join_none
      "overmod_sag": fork begin case_overmod_sag(); end_run(); end join_none
      "droop": fork begin case_droop(); end_run(); end join_none
      "cut_hold", "cut_sag1ph", "cut_night", "cut_highgrid", "cut_start", "cut_jump20", "cut_scr3_zg0",
          "cut_zg_commit", "cut_zg_twice":
      fork begin case_cut(test_case); end_run(); end join_none
      "recover_1ph", "export_unbal": fork begin case_limit(test_case); end_run(); end join_none
      "apb": fork begin case_apb(); end_run(); end join_none
      "rec_read": fork begin case_rec_read(); end_run(); end join_none
      "meas_calib", "meas_pll_follow", "meas_pll_clamp", "meas_oc", "meas_rec_sup", "meas_rec_spare":
      fork begin case_meas(test_case); end_run(); end join_none
      "gate_time": fork begin case_gate_time(); end_run(); end join_none
      "gate_sync": fork begin case_gate_sync(); end_run(); end join_none
      default: fail($sformatf("unknown case %s", test_case));
    endcase
  end

  task automatic end_run();
    real wall;
    u_log.close_log();
    if (u_log.ticks > 0 && frames_checked == 0) fail("no frame was checked against the reference sinc3");
    wall = wall_seconds() - wall_start;
    $display("ticks %0d, latency max %0d clocks, gate edges %0d, frames checked %0d", u_log.ticks,
             u_log.latency_max, u_mon.edges, frames_checked);
    $display("simulated %0d clocks in %0.1f s (%0.0f clocks/s)", cycle, wall, cycle / wall);
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
