// Two stages on one trip bus
module imb_tb_dual;

  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;
  import imb_tb_pkg::*;

  localparam int unsigned N_STAGE = 2;
  localparam int unsigned TRIP_BOUND = 16;
  localparam int unsigned SETTLE_RESET = 64;
  localparam int unsigned RESET_HOLD = 65535;
  localparam int unsigned GLITCH_RESET = 8;

  // drive the clock
  logic clk = 1'b0;
  always #6.25 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle++;

  // Number the clocks for the trackers. The counter moves at the end of
  // the time step, so every block at an edge reads the clock that ends.
  longint tb_clock = 0;
  always @(posedge clk) tb_clock <= tb_clock + 1;

  // pins of both stages
  logic [N_STAGE-1:0] rst_n = '0;
  logic [N_STAGE-1:0] trip;
  logic [N_STAGE-1:0][2*N_PH-1:0] desat = '0;
  logic [N_STAGE-1:0][N_GATE-1:0] gate;
  logic [N_STAGE-1:0] frame_strobe;
  prot_stat_t prot_stat[N_STAGE];
  glb_stat_t glb_stat_tap[N_STAGE];

  // The bus is open drain: every stage with o_trip high, or a third stage
  // that the case holds, pulls it low.
  logic hold_bus = 1'b0;
  logic trip_bus_n;
  assign trip_bus_n = !(|trip) && !hold_bus;

  // The sync case chains o_sync of stage 0 to i_sync of stage 1. Every other
  // case leaves i_sync low on both stages.
  bit sync_chain = 0;
  logic [N_STAGE-1:0] sync_pin;

  // follow the pins and sources of every stage
  longint outer_high_clock[N_STAGE];
  longint gate_high_clock[N_STAGE];
  longint rise_clock[N_STAGE];
  longint active_clock[N_STAGE][N_FLT];
  longint latched_clock[N_STAGE][N_FLT];
  longint clear_clock[N_STAGE];
  longint trip_rise_clock[N_STAGE];
  longint trip_fall_clock[N_STAGE];
  longint release_clock[N_STAGE];

  initial begin
    for (int s = 0; s < N_STAGE; s++) begin
      outer_high_clock[s] = -1;
      gate_high_clock[s] = -1;
      rise_clock[s] = -1;
      clear_clock[s] = -1;
      trip_rise_clock[s] = -1;
      trip_fall_clock[s] = -1;
      release_clock[s] = -1;
      for (int k = 0; k < N_FLT; k++) begin
        active_clock[s][k] = -1;
        latched_clock[s][k] = -1;
      end
    end
  end

  for (genvar s = 0; s < N_STAGE; s++) begin : g_stage
    logic psel, penable, pwrite, pready, pslverr, irq;
    logic [11:0] paddr;
    logic [31:0] pwdata, prdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
    logic sd_clk_out, sd_clk_ret, sync_out;
    logic [N_CH-1:0] sd_data;
    real plant_x[N_CH];

    imb_top u_dut (
        .i_clk    (clk),
        .i_rst_n  (rst_n[s]),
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
        .o_gate   (gate[s]),
        .i_desat  (desat[s]),
        .i_trip_n (trip_bus_n),
        .o_trip   (trip[s]),
        .i_sync   (s == 1 && sync_chain && sync_pin[0]),
        .o_sync   (sync_out)
    );
    assign sync_pin[s] = sync_out;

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

    imb_tb_sdm_bank u_sdm (
        .i_clk    (clk),
        .i_sd_clk (sd_clk_out),
        .i_x      (plant_x),
        .o_sd_clk (sd_clk_ret),
        .o_sd_data(sd_data)
    );

    imb_tb_plant u_plant (
        .i_clk (clk),
        .i_gate(gate[s]),
        .o_x   (plant_x)
    );

    imb_tb_gate_mon u_mon (
        .i_clk  (clk),
        .i_rst_n(rst_n[s]),
        .i_gate (gate[s])
    );

    assign frame_strobe[s] = u_dut.u_ctrl.i_start;
    assign prot_stat[s] = u_dut.u_prot.o_stat;

    logic [N_GATE-1:0] gate_r = '0;
    logic [N_FLT-1:0] active_r = '0;
    logic [N_FLT-1:0] latched_r = '0;
    logic trip_r = 1'b0;
    logic rst_r = 1'b0;

    // Follow the valleys on o_sync and the apexes that the frames give, 6R + 16
    // clocks after their apex. Clocks are numbered at the falling edge.
    longint valley_at = -1;
    int unsigned valleys = 0;
    longint apex_at = -1;
    int half_min = 1 << 30;
    int half_max = 0;
    int unsigned valley_frames = 0;
    int unsigned valley_misses = 0;

    always @(negedge clk) begin
      if (!rst_n[s]) begin
        valley_at = -1;
        apex_at = -1;
      end else begin
        if (sync_out) begin
          valley_at = cycle;
          valleys++;
        end
        if (frame_strobe[s]) begin
          frame_t f;
          longint apex;
          f = u_dut.u_ctrl.i_frame;
          apex = cycle - (6 * longint'(f.norm.osr) + 16);
          if (apex_at >= 0) begin
            if (apex - apex_at < half_min) half_min = int'(apex - apex_at);
            if (apex - apex_at > half_max) half_max = int'(apex - apex_at);
          end
          if (valley_at >= 0 && apex - valley_at < PWM_T_HALF_RESET / 2 &&
              valley_at - apex < PWM_T_HALF_RESET / 2) begin
            valley_frames++;
            if (apex != valley_at) valley_misses++;
          end
          apex_at = apex;
        end
      end
    end

    always @(posedge clk) begin
      if ((gate[s] & 12'h999) != 0) outer_high_clock[s] = tb_clock;
      if (gate[s] != 0) gate_high_clock[s] = tb_clock;
      if ((gate[s] & ~gate_r) != 0) rise_clock[s] = tb_clock;
      for (int k = 1; k < N_FLT; k++) begin
        if (prot_stat[s].active[k] && !active_r[k]) active_clock[s][k] = tb_clock;
        if (prot_stat[s].latched[k] && !latched_r[k]) latched_clock[s][k] = tb_clock;
      end
      if (u_dut.u_prot.i_clear) clear_clock[s] = tb_clock;
      if (trip[s] && !trip_r) trip_rise_clock[s] = tb_clock;
      if (!trip[s] && trip_r) trip_fall_clock[s] = tb_clock;
      if (rst_n[s] && !rst_r) release_clock[s] = tb_clock;
      gate_r = gate[s];
      active_r = {prot_stat[s].active, 1'b0};
      latched_r = {prot_stat[s].latched, 1'b0};
      trip_r = trip[s];
      rst_r = rst_n[s];
    end
  end

  // reach the host of a stage
  task automatic apb_write(int s, logic [11:0] addr, logic [31:0] data);
    if (s == 0) g_stage[0].u_apb.write(addr, data);
    else g_stage[1].u_apb.write(addr, data);
  endtask

  task automatic apb_read(int s, logic [11:0] addr, output logic [31:0] data);
    if (s == 0) g_stage[0].u_apb.read(addr, data);
    else g_stage[1].u_apb.read(addr, data);
  endtask

  function automatic logic [11:0] glb_addr(int word);
    return GLB_BASE + 12'(4 * word);
  endfunction

  function automatic logic [11:0] prot_addr(int word);
    return PROT_BASE + 12'(4 * word);
  endfunction

  function automatic int unsigned edges_of(int s);
    return s == 0 ? int'(g_stage[0].u_mon.edges) : int'(g_stage[1].u_mon.edges);
  endfunction

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_frames(int s, int n);
    repeat (n) @(posedge clk iff frame_strobe[s]);
  endtask

  task automatic read_stat(int s, output glb_stat_t st);
    logic [31:0] data;
    apb_read(s, glb_addr(GLB_STAT_WORD), data);
    st = glb_stat_t'(data);
  endtask

  // gate enable of each stage, as last written
  bit gate_en[N_STAGE] = '{default: 0};

  task automatic ctrl_write(int s, logic [31:0] pulses);
    apb_write(s, glb_addr(GLB_CTRL_WORD), {31'h0, gate_en[s]} | pulses);
  endtask

  task automatic check_running(int s, string label);
    glb_stat_t st;
    int unsigned edges;
    edges = edges_of(s);
    wait_frames(s, 3);
    read_stat(s, st);
    if (!st.run || st.gates_off || st.tripped)
      fail($sformatf("%s: stage %0d not running (GLB_STAT %08x)", label, s, 32'(st)));
    if (edges_of(s) == edges) fail($sformatf("%s: stage %0d has no gate edge", label, s));
  endtask

  task automatic check_tripped(int s, fault_e first, bit drives_bus, string label);
    logic [31:0] data;
    apb_read(s, prot_addr(PROT_CFG_WORDS), data);
    if (data[4:0] != 5'(first) || !data[8])
      fail($sformatf("%s: stage %0d PROT_FAULT %08x, expected FIRST %0d", label, s, data, first));
    if (trip[s] !== drives_bus)
      fail($sformatf("%s: stage %0d o_trip %b, expected %b", label, s, trip[s], drives_bus));
    if (rise_clock[s] >= active_clock[s][first] + 3)
      fail($sformatf("%s: stage %0d gate rose after the trip", label, s));
  endtask

  // wait until an outer gate of a stage is high, so the trip stops something
  task automatic wait_outer_high(int s);
    for (int k = 0; k < 2 * PWM_T_HALF_RESET; k++) begin
      if ((gate[s] & 12'h999) != 0) return;
      @(posedge clk);
    end
    $display("  stage %0d: no outer gate high within a tick", s);
  endtask

  // wait for a source to latch and check the turn-off against the bound
  task automatic wait_latched(int s, fault_e code, string label);
    longint start = cycle;
    longint outer_low, all_low;
    while (!prot_stat[s].latched[code]) begin
      @(posedge clk);
      if (cycle - start > 4 * PWM_T_HALF_RESET)
        fail($sformatf("%s: stage %0d never latched %0d", label, s, code));
    end
    wait_clocks(TRIP_BOUND + DT_MAX + 8);
    outer_low = outer_high_clock[s] + 1 - active_clock[s][code];
    all_low = gate_high_clock[s] + 1 - active_clock[s][code];
    if (outer_low < 0) outer_low = 0;
    if (all_low < 0) all_low = 0;
    $display("  %s: stage %0d latched %0d, outer gates low %0d and every gate low %0d clocks after the source",
             label, s, code, outer_low, all_low);
    if (outer_low > TRIP_BOUND)
      fail($sformatf("%s: stage %0d outer gates low after %0d clocks", label, s, outer_low));
    if (all_low > TRIP_BOUND + PWM_DEAD_TIME_RESET)
      fail($sformatf("%s: stage %0d gates low after %0d clocks", label, s, all_low));
  endtask

  // Clear stages in the same clock and return the clock of the pulse. A
  // clear that is refused fails the case, because the trip input never
  // refuses one.
  task automatic clear_stages(bit [N_STAGE-1:0] which, output longint at);
    logic [31:0] data;
    @(posedge clk);
    #1;
    at = cycle + 2;
    fork
      if (which[0]) ctrl_write(0, 32'h4);
      if (which[1]) ctrl_write(1, 32'h4);
    join
    wait_clocks(4);
    for (int s = 0; s < N_STAGE; s++) begin
      if (!which[s]) continue;
      if (clear_clock[s] != at) fail($sformatf("stage %0d clear in clock %0d, expected %0d", s,
                                               clear_clock[s], at));
      apb_read(s, prot_addr(PROT_CFG_WORDS), data);
      if (data[9]) fail($sformatf("stage %0d clear refused (PROT_FAULT %08x)", s, data));
      if (trip[s]) fail($sformatf("stage %0d o_trip high after the clear", s));
    end
  endtask

  task automatic pulse_reset(int s, int n);
    @(posedge clk);
    #1 rst_n[s] = 1'b0;
    repeat (n) @(posedge clk);
    #1 rst_n[s] = 1'b1;
    gate_en[s] = 0;
  endtask

  // reset both stages, answer the first access and enable the gates
  task automatic bring_up();
    glb_stat_t st;
    @(posedge clk);
    #1 rst_n = '0;
    wait_clocks(20);
    #1 rst_n = '1;
    fork
      g_stage[0].u_apb.read_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
      g_stage[1].u_apb.read_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);
    join
    begin
      logic [31:0] data;
      logic err;
      g_stage[0].u_apb.transfer(1'b0, prot_addr(0), 32'h0, 4'h0, data, err);
      if (err) fail("protection region answers PSLVERR (imb_prot not built)");
    end
    // turn the grid to the angle the PLL starts from
    wait_frames(0, 1);
    g_stage[0].u_plant.set_grid_angle(2.0 * PI * 50.0 * (6.0 * 128.0 + 16.0) * T_CLK_NS * 1.0e-9);
    g_stage[1].u_plant.set_grid_angle(2.0 * PI * 50.0 * (6.0 * 128.0 + 16.0) * T_CLK_NS * 1.0e-9);
    wait_frames(0, 2);

    // wait out the settling time that imb_prot starts at a reset
    wait_clocks(RESET_HOLD);

    // Desat blanking is turned off, so the source clock follows the pin.
    for (int s = 0; s < N_STAGE; s++) begin
      apb_write(s, prot_addr(4), 32'h0000_0040);
      apb_write(s, CC_BANK_BASE + 12'(4 * CC_K_ID_REF), 32'h0004_CCCD);
      ctrl_write(s, 32'h8);
      ctrl_write(s, 32'h4);
      gate_en[s] = 1;
      ctrl_write(s, 32'h0);
    end
    for (int s = 0; s < N_STAGE; s++) check_running(s, "bring-up");
    $display("  both stages running");
  endtask

  // Stage a trips on desat, stage b follows on the bus. b is cleared while
  // a holds the bus, then a and b are released and restarted.
  task automatic case_follow();
    longint at, t;
    int a = 0, b = 1;

    $display("desat on stage 0, stage 1 trips on the bus");
    wait_outer_high(a);
    @(posedge clk);
    #1 desat[a][0] = 1'b1;
    at = cycle;
    wait_latched(a, FLT_DESAT, "local desat");
    wait_latched(b, FLT_TRIP_IN, "bus");
    if (active_clock[a][FLT_DESAT] != at + 2 + GLITCH_RESET)
      fail($sformatf("stage 0 desat active in clock %0d, pin in %0d", active_clock[a][FLT_DESAT], at));
    if (active_clock[b][FLT_TRIP_IN] != trip_rise_clock[a] + 2 + GLITCH_RESET)
      fail($sformatf("stage 1 trip input active in clock %0d, stage 0 o_trip rose in %0d",
                     active_clock[b][FLT_TRIP_IN], trip_rise_clock[a]));
    check_tripped(a, FLT_DESAT, 1, "local desat");
    check_tripped(b, FLT_TRIP_IN, 0, "bus");
    $display("  stage 0 o_trip %0d clocks after its source, stage 1 source %0d clocks after that",
             trip_rise_clock[a] - active_clock[a][FLT_DESAT],
             active_clock[b][FLT_TRIP_IN] - trip_rise_clock[a]);

    $display("clear stage 1 while stage 0 holds the bus");
    clear_stages(2'b10, t);
    wait_clocks(SETTLE_RESET + 8);
    if (latched_clock[b][FLT_TRIP_IN] != t + SETTLE_RESET + 1)
      fail($sformatf("stage 1 latched again in clock %0d, clear %0d", latched_clock[b][FLT_TRIP_IN], t));
    if (rise_clock[b] > t) fail("stage 1 gate rose while the bus was held");
    $display("  stage 1 tripped again in the last clock of the settling time");

    $display("release stage 0 and clear both in turn");
    #1 desat[a][0] = 1'b0;
    wait_clocks(8);
    clear_stages(2'b01, t);
    wait_clocks(SETTLE_RESET + 8);
    if (prot_stat[a].latched != 0) fail("stage 0 tripped again on an idle bus");
    check_running(a, "stage 0 after its clear");
    clear_stages(2'b10, t);
    wait_clocks(SETTLE_RESET + 8);
    check_running(b, "stage 1 after its clear");
    $display("  both stages restarted");
  endtask

  // both stages trip on local faults and are released
  task automatic trip_both(string label);
    wait_outer_high(0);
    @(posedge clk);
    #1;
    desat[0][1] = 1'b1;
    desat[1][4] = 1'b1;
    wait_latched(0, FLT_DESAT, label);
    wait_latched(1, FLT_DESAT, label);
    check_tripped(0, FLT_DESAT, 1, label);
    check_tripped(1, FLT_DESAT, 1, label);
    if (trip_bus_n) fail("bus idle with both stages tripped");
    #1;
    desat[0][1] = 1'b0;
    desat[1][4] = 1'b0;
    wait_clocks(8);
  endtask

  task automatic case_both();
    longint t;

    $display("local faults on both stages, cleared in one clock");
    trip_both("both, joint clear");
    clear_stages(2'b11, t);
    wait_clocks(SETTLE_RESET + 8);
    if (prot_stat[0].latched != 0 || prot_stat[1].latched != 0)
      fail("a stage tripped again after the joint clear");
    check_running(0, "joint clear");
    check_running(1, "joint clear");
    $display("  both clears accepted, both stages restarted");

    $display("local faults on both stages, cleared one after the other");
    trip_both("both, clears in turn");
    clear_stages(2'b01, t);
    wait_clocks(SETTLE_RESET + 8);
    if (latched_clock[0][FLT_TRIP_IN] != t + SETTLE_RESET + 1)
      fail($sformatf("stage 0 latched the held bus in clock %0d, clear %0d",
                     latched_clock[0][FLT_TRIP_IN], t));
    if (trip[0]) fail("stage 0 drives the bus on a trip-input fault");
    clear_stages(2'b10, t);
    wait_clocks(SETTLE_RESET + 8);
    if (prot_stat[1].latched != 0) fail("stage 1 tripped again after its clear");
    check_running(1, "stage 1 after its clear");
    clear_stages(2'b01, t);
    wait_clocks(SETTLE_RESET + 8);
    check_running(0, "stage 0 after its second clear");
    $display("  stage 0 tripped again on the bus, both restarted after the second clear");
  endtask

  // reset stage 0 while stage 1 holds the bus
  task automatic case_reset_held();
    longint t;
    $display("reset of stage 0 while stage 1 holds the bus");
    wait_outer_high(1);
    @(posedge clk);
    #1 desat[1][2] = 1'b1;
    wait_latched(1, FLT_DESAT, "stage 1 desat");
    wait_latched(0, FLT_TRIP_IN, "bus");
    pulse_reset(0, 20);
    wait_clocks(RESET_HOLD + 32);
    if (!prot_stat[0].latched[FLT_TRIP_IN]) fail("stage 0 did not latch the held bus after the reset");
    $display("  stage 0 latched the held bus %0d clocks after the reset pin rose",
             latched_clock[0][FLT_TRIP_IN] - release_clock[0]);
    if (latched_clock[0][FLT_TRIP_IN] - release_clock[0] < RESET_HOLD)
      fail("stage 0 latched the bus inside the settling time after the reset");
    if (trip[0]) fail("stage 0 drives the bus after the reset");
    #1 desat[1][2] = 1'b0;
    wait_clocks(8);
    clear_stages(2'b10, t);
    wait_clocks(SETTLE_RESET + 8);
    check_running(1, "stage 1 after the reset of stage 0");
    clear_stages(2'b01, t);
    gate_en[0] = 1;
    ctrl_write(0, 32'h0);
    wait_clocks(SETTLE_RESET + 8);
    check_running(0, "stage 0 after its reset");
    $display("  both stages restarted");
  endtask

  // Stage 1 follows o_sync of stage 0. Stage 0 is first moved behind stage 1
  // by one long half period, so the follower starts with a lag.
  localparam int SYNC_SHIFT = 100;
  localparam int SYNC_LIMIT = 8;

  function automatic longint valley_of(int s);
    return s == 0 ? g_stage[0].valley_at : g_stage[1].valley_at;
  endfunction

  task automatic wait_valley(int s);
    longint last = valley_of(s);
    do @(negedge clk); while (valley_of(s) == last);
  endtask

  task automatic set_halves(int s, int t_half_value, bit follow);
    logic [31:0] cfg0, cfg1;
    apb_read(s, PWM_BASE, cfg0);
    apb_read(s, PWM_BASE + 12'h4, cfg1);
    apb_write(s, PWM_BASE, {cfg0[31:15], 15'(t_half_value)});
    apb_write(s, PWM_BASE + 12'h4, {cfg1[31:17], follow, cfg1[15:0]});
  endtask

  task automatic case_sync();
    longint lag;
    int periods, bound, frames0, frames1;
    glb_stat_t st;

    $display("stage 0 moved %0d clocks behind stage 1 by one long half", SYNC_SHIFT);
    sync_chain = 1;
    wait_valley(0);
    wait_clocks(1000);
    set_halves(0, PWM_T_HALF_RESET + SYNC_SHIFT, 0);
    wait_clocks(PWM_T_HALF_RESET);
    set_halves(0, PWM_T_HALF_RESET, 0);
    wait_valley(0);
    wait_valley(1);
    wait_valley(0);
    lag = valley_of(0) - valley_of(1);
    $display("  stage 1 valley %0d clocks before the valley of stage 0", lag);
    if (lag != SYNC_SHIFT) fail($sformatf("stage 0 moved by %0d clocks, expected %0d", lag, SYNC_SHIFT));

    $display("stage 1 follows with a sync limit of %0d", SYNC_LIMIT);
    g_stage[1].half_min = 1 << 30;
    g_stage[1].half_max = 0;
    set_halves(1, PWM_T_HALF_RESET, 1);
    bound = SYNC_SHIFT / (2 * SYNC_LIMIT) + 3;
    periods = 0;
    do begin
      wait_valley(0);
      wait_clocks(SYNC_SHIFT + 1);
      periods++;
      if (periods > bound) fail($sformatf("stage 1 not locked after %0d periods, %0d clocks away", periods,
                                          valley_of(0) - valley_of(1)));
    end while (valley_of(1) != valley_of(0));
    $display("  locked after %0d periods (bound %0d)", periods, bound);

    frames0 = g_stage[0].valley_frames;
    frames1 = g_stage[1].valley_frames;
    for (int k = 0; k < 4; k++) begin
      wait_valley(0);
      wait_clocks(2);
      if (valley_of(1) != valley_of(0))
        fail($sformatf("stage 1 valley in clock %0d, stage 0 in clock %0d", valley_of(1), valley_of(0)));
    end
    wait_clocks(1000);
    $display("  four more valleys in the clock of the master valley");
    $display("  stage 1 half periods %0d to %0d clocks, T_HALF %0d, limit %0d", g_stage[1].half_min,
             g_stage[1].half_max, PWM_T_HALF_RESET, SYNC_LIMIT);
    if (g_stage[1].half_min < PWM_T_HALF_RESET - SYNC_LIMIT || g_stage[1].half_max > PWM_T_HALF_RESET + SYNC_LIMIT)
      fail("stage 1 changed a half period by more than the sync limit");
    if (g_stage[1].half_max != PWM_T_HALF_RESET + SYNC_LIMIT)
      fail("stage 1 never corrected by the full sync limit");
    for (int s = 0; s < N_STAGE; s++) begin
      int unsigned seen = s == 0 ? g_stage[0].valley_frames - frames0 : g_stage[1].valley_frames - frames1;
      int unsigned misses = s == 0 ? g_stage[0].valley_misses : g_stage[1].valley_misses;
      $display("  stage %0d: %0d valley frames since the lock, %0d with o_sync off the valley apex", s, seen, misses);
      if (seen < 4 || misses != 0) fail($sformatf("stage %0d: o_sync not at the valley apex", s));
      read_stat(s, st);
      if (!st.run || st.gates_off || st.tripped)
        fail($sformatf("stage %0d not running (GLB_STAT %08x)", s, 32'(st)));
    end
  endtask

  // stop a hung run
  always @(posedge clk) if (cycle > 4_000_000) fail($sformatf("watchdog: %0d clocks", cycle));

  // Assertions wait until the first reset has reached every unit.
  initial begin
    $assertoff;
    @(posedge clk iff rst_n == '0);
    repeat (4) @(posedge clk);
    $asserton;
  end

  initial begin
    string test_case;
    int unsigned seed = 1;
    real wall_start;
    if (!$value$plusargs("case=%s", test_case)) test_case = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    wall_start = wall_seconds();
    $display("dual: case %s, seed %0d", test_case, seed);
    g_stage[0].u_mon.dead_time = PWM_DEAD_TIME_RESET;
    g_stage[0].u_mon.min_pulse = PWM_MIN_PULSE_RESET;
    g_stage[1].u_mon.dead_time = PWM_DEAD_TIME_RESET;
    g_stage[1].u_mon.min_pulse = PWM_MIN_PULSE_RESET;
    g_stage[0].u_plant.dc_stiff = 1;
    g_stage[1].u_plant.dc_stiff = 1;

    bring_up();
    if (test_case == "follow" || test_case == "all") case_follow();
    if (test_case == "both" || test_case == "all") case_both();
    if (test_case == "reset" || test_case == "all") case_reset_held();
    if (test_case == "sync") case_sync();

    $display("simulated %0d clocks in %0.1f s", cycle, wall_seconds() - wall_start);
    $display("TEST PASSED");
    $finish;
  end

endmodule
