// Modulator unit testbench
module tb_mod;

  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 400_000;
  localparam int unsigned TICK_CLOCKS = 440;
  localparam real TWO_PI = 6.283185307179586;

  logic clk;
  logic rst_n;
  logic start;
  frame_t frame;
  logic run;
  cnt_t t_half;
  mod_coef_t coef;
  sync_exp_t sync_exp;
  cc_exp_t cc_exp;
  logic cordic_req;
  cordic_mode_e cordic_mode;
  q_t cordic_in_x;
  q_t cordic_in_y;
  q_t cordic_in_z;
  logic cordic_valid;
  cordic_owner_e cordic_owner;
  q_t cordic_x;
  q_t cordic_y;
  q_t cordic_z;
  mod_exp_t mod_exp;
  logic shadow_req;
  shadow_t shadow;
  logic cmp_sat;
  q_t [1:0] norm;
  logic done;

  imb_mod u_mod (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_frame       (frame),
      .i_run         (run),
      .i_t_half      (t_half),
      .i_coef        (coef),
      .i_sync_exp    (sync_exp),
      .i_cc_exp      (cc_exp),
      .o_cordic_req  (cordic_req),
      .o_cordic_mode (cordic_mode),
      .o_cordic_x    (cordic_in_x),
      .o_cordic_y    (cordic_in_y),
      .o_cordic_z    (cordic_in_z),
      .i_cordic_valid(cordic_valid && cordic_owner == OWN_MOD),
      .i_cordic_owner(cordic_owner),
      .i_cordic_x    (cordic_x),
      .i_cordic_y    (cordic_y),
      .i_cordic_z    (cordic_z),
      .o_exp         (mod_exp),
      .o_shadow_req  (shadow_req),
      .o_shadow      (shadow),
      .o_cmp_sat     (cmp_sat),
      .o_norm        (norm),
      .o_done        (done)
  );

  imb_cordic u_cordic (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_req  (cordic_req),
      .i_owner(cordic_req ? OWN_MOD : OWN_NONE),
      .i_mode (cordic_mode),
      .i_x    (cordic_in_x),
      .i_y    (cordic_in_y),
      .i_z    (cordic_in_z),
      .o_valid(cordic_valid),
      .o_owner(cordic_owner),
      .o_x    (cordic_x),
      .o_y    (cordic_y),
      .o_z    (cordic_z)
  );

  // Run the clock and the watchdog
  longint unsigned clocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
  end

  // Describe one directed vector in float
  typedef struct {
    string name;
    real   vp;
    real   vn;
    real   vpd;
    real   vpq;
    real   vnd;
    real   vnq;
    real   vbd;
    real   vbq;
    real   vad;
    real   vaq;
    real   damp_alpha;
    real   damp_beta;
    real   theta;
    real   ia;
    real   ib;
    real   ic;
    real   k_np;
    real   k_lim;
  } case_t;

  case_t cases[$];

  function automatic q_t to_q(real value);
    return q_t'($rtoi(value * 1048576.0 + (value >= 0.0 ? 0.5 : -0.5)));
  endfunction

  function automatic coef_t to_coef(real value, int frac);
    return coef_t'($rtoi(value * (2.0 ** frac) + (value >= 0.0 ? 0.5 : -0.5)));
  endfunction

  // Build the directed vectors
  // The base vector of the negative sequence is set apart from its reference
  // in every class that has one, and every vector sets its own anchor.
  task automatic add_cases();
    real angle;
    // Cross the sector boundaries on a balanced link, every 30 degrees and just beside
    for (int k = 0; k < 12; k++) begin
      for (int side = -1; side <= 1; side++) begin
        angle = k / 12.0 + side * 0.0005;
        cases.push_back('{name: $sformatf("sector_%0d_%0d", k, side + 1), vp: 1.0, vn: 1.0,
                        vpd: 0.9, vpq: 0.0, vnd: 0.0, vnq: 0.0, vbd: 0.0, vbq: 0.0,
                        vad: 0.85, vaq: 0.05, damp_alpha: 0.0, damp_beta: 0.0, theta: angle,
                        ia: 0.5, ib: -0.2, ic: -0.3, k_np: 1.0, k_lim: 75674.0 / 131072.0});
      end
    end

    // Overmodulate on a sagging, unbalanced link
    for (int k = 0; k < 18; k++) begin
      angle = k / 18.0 + 0.013;
      cases.push_back(
          '{name: $sformatf("overmod_%0d", k), vp: 0.80, vn: 0.70, vpd: 0.95, vpq: 0.25,
          vnd: 0.05, vnq: -0.03, vbd: 0.03, vbq: -0.01, vad: 0.72, vaq: 0.12,
          damp_alpha: 0.01, damp_beta: -0.02, theta: angle, ia: 0.8 * $cos(TWO_PI * angle),
          ib: 0.8 * $cos(TWO_PI * (angle - 1.0 / 3.0)),
          ic: 0.8 * $cos(TWO_PI * (angle + 1.0 / 3.0)), k_np: 1.0, k_lim: 75674.0 / 131072.0});
    end

    // Clamp the offset on every tick inside the linear range
    for (int k = 0; k < 12; k++) begin
      angle = k / 12.0 + 0.021;
      cases.push_back('{name: $sformatf("zero_clamp_%0d", k), vp: 1.05, vn: 0.95, vpd: 1.0,
                      vpq: 0.0, vnd: 0.0, vnq: 0.0, vbd: 0.0, vbq: 0.0, vad: 0.95, vaq: 0.04,
                      damp_alpha: 0.0, damp_beta: 0.0, theta: angle,
                      ia: 0.6 * $cos(TWO_PI * angle + 0.4),
                      ib: 0.6 * $cos(TWO_PI * (angle - 1.0 / 3.0) + 0.4),
                      ic: 0.6 * $cos(TWO_PI * (angle + 1.0 / 3.0) + 0.4), k_np: 3.5,
                      k_lim: 75674.0 / 131072.0});
    end

    // Add the negative sequence and damping inside the range
    for (int k = 0; k < 6; k++) begin
      angle = k / 6.0 + 0.05;
      cases.push_back('{name: $sformatf("sequences_%0d", k), vp: 0.95, vn: 1.02, vpd: 0.6,
                      vpq: -0.2, vnd: 0.15, vnq: 0.1, vbd: 0.1, vbq: 0.12, vad: 0.62,
                      vaq: -0.15, damp_alpha: 0.03, damp_beta: -0.04, theta: angle, ia: -0.3,
                      ib: 0.4, ic: -0.1, k_np: 0.5, k_lim: 75674.0 / 131072.0});
    end

    // Set the limit above the linear range, so the carrier is the backstop
    for (int k = 0; k < 4; k++) begin
      angle = k / 4.0 + 0.03;
      cases.push_back('{name: $sformatf("backstop_%0d", k), vp: 0.9, vn: 0.9, vpd: 1.2,
                      vpq: 0.0, vnd: 0.0, vnq: 0.0, vbd: 0.0, vbq: 0.0, vad: 1.1, vaq: 0.0,
                      damp_alpha: 0.0, damp_beta: 0.0, theta: angle, ia: 0.1, ib: 0.1,
                      ic: -0.2, k_np: 0.0, k_lim: 0.75});
    end
  endtask

  // Add one limit vector on a balanced link of 2 pu
  task automatic add_limit(string name, real vpd, real vpq, real vad, real vaq, real theta,
                           real vnd = 0.0, real vnq = 0.0, real vbd = 0.0, real vbq = 0.0,
                           real damp_alpha = 0.0, real damp_beta = 0.0);
    cases.push_back('{name: name, vp: 1.0, vn: 1.0, vpd: vpd, vpq: vpq, vnd: vnd, vnq: vnq,
                    vbd: vbd, vbq: vbq, vad: vad, vaq: vaq, damp_alpha: damp_alpha,
                    damp_beta: damp_beta, theta: theta, ia: 0.3, ib: -0.1, ic: -0.2,
                    k_np: 0.2, k_lim: 75674.0 / 131072.0});
  endtask

  // Build the vectors of the limit
  // VLIM is 1.1547 pu on this link, so VLIM+ is 1.1547 pu when neither the
  // base vector nor the damping term takes a share.
  task automatic add_limit_cases();
    real angle;
    // Move an exporting and an importing request towards an anchor inside, with the total at every 30 degrees
    for (int k = 0; k < 12; k++) begin
      angle = k / 12.0 + 0.004;
      add_limit($sformatf("segment_%0d", k), 1.1, 0.7 - 1.4 * (k % 2), 1.0, 0.15 - 0.3 * (k % 2),
                angle);
    end

    // Cut requests in every quadrant of the plane towards one anchor
    add_limit("segment_12", 1.4, 0.2, 0.95, 0.1, 0.12);
    add_limit("segment_13", 0.2, 1.4, 0.95, 0.1, 0.37);
    add_limit("segment_14", -1.3, 0.05, 0.95, 0.1, 0.7);
    add_limit("segment_15", -0.9, -1.3, 0.95, 0.1, 0.45);
    add_limit("segment_16", 0.4, -1.5, 0.95, 0.1, 0.9);
    add_limit("segment_17", 1.16, 0.0, 0.9, 0.0, 0.2);

    // Take the anchor of an importing and of an exporting reference, and an anchor in the third quadrant
    add_limit("segment_18", 1.3, -0.9, 1.05, -0.35, 0.27);
    add_limit("segment_19", 1.25, 0.95, 1.02, 0.4, 0.63);
    add_limit("segment_20", 0.5, -1.6, -0.3, -0.8, 0.81);

    // Limit radially with a zero anchor
    add_limit("radial_0", 1.2, 0.9, 0.0, 0.0, 0.15);
    add_limit("radial_1", -0.5, -1.5, 0.0, 0.0, 0.55);

    // Scale an anchor outside VLIM+, with the request beyond it, beside it and inside
    add_limit("scaled_0", 1.5, 0.5, 1.3, 0.3, 0.05);
    add_limit("scaled_1", 0.3, 1.4, 1.3, 0.3, 0.3);
    add_limit("scaled_2", -1.2, 0.6, 1.3, 0.3, 0.55);
    add_limit("scaled_3", 1.4, -0.6, 1.3, 0.3, 0.8);
    add_limit("scaled_4", 1.0, 1.0, 3.0, -2.0, 0.95);
    add_limit("scaled_inside_0", 0.5, 0.2, 1.3, 0.3, 0.4);
    add_limit("scaled_inside_1", -0.8, 0.6, 1.3, 0.3, 0.65);

    // Keep requests inside VLIM+, at its edge and equal to the anchor
    add_limit("inside_0", 0.9, 0.3, 0.95, 0.1, 0.1);
    add_limit("inside_1", 1.1546, 0.0, 0.95, 0.1, 0.6);
    add_limit("inside_2", -1.1546, 0.0, 0.95, 0.1, 0.35);
    add_limit("inside_3", 0.95, 0.1, 0.95, 0.1, 0.75);

    // Put the anchor on either side of VLIM+ with the request on the far side, and keep the
    // total inside VLIM by a negative sequence of 0.05 pu
    add_limit("edge_0", -0.9, 1.0, 1.10467, 0.0, 0.24, 0.05, 0.0, 0.05, 0.0);
    add_limit("edge_1", -0.9, 1.0, 1.10471, 0.0, 0.24, 0.05, 0.0, 0.05, 0.0);
    add_limit("edge_2", 0.2, -1.4, 0.55234, 0.95668, 0.51, 0.05, 0.0, 0.05, 0.0);
    add_limit("edge_3", 0.2, -1.4, 0.55236, 0.95671, 0.51, 0.05, 0.0, 0.05, 0.0);

    // Leave a VLIM+ of about 0.02 pu, with a zero anchor and an anchor inside it
    add_limit("small_0", 0.6, 0.3, 0.0, 0.0, 0.18, 1.1347, 0.0, 1.1347, 0.0);
    add_limit("small_1", -0.2, 0.9, 0.01, 0.005, 0.66, 0.0, -1.1347, 0.0, -1.1347);

    // Serve both sequences and the damping term before the positive sequence
    for (int k = 0; k < 6; k++) begin
      angle = k / 6.0 + 0.02;
      add_limit($sformatf("both_%0d", k), 1.0, 0.4 - 0.8 * (k % 2), 0.8, 0.1 - 0.2 * (k % 2), angle,
                0.3, 0.2, 0.2, 0.1, 0.05, -0.03);
    end

    // Leave no share for the positive sequence, so the radial backstop acts
    for (int k = 0; k < 4; k++) begin
      angle = k / 4.0 + 0.01;
      add_limit($sformatf("zero_%0d", k), 0.5, 0.2, 0.9, 0.1, angle, 0.9, 0.8, 0.9, 0.8, 0.02,
                0.01);
    end

    // Take a base vector well below the reference, so the proportional part can reach the backstop
    for (int k = 0; k < 6; k++) begin
      angle = k / 6.0 + 0.07;
      add_limit($sformatf("backstop_neg_%0d", k), 0.2, -0.1, 0.15, 0.0, angle, 1.0, 0.0, 0.6, 0.0,
                0.2, 0.0);
    end
  endtask

  // Drive one vector on the unit inputs
  task automatic apply_case(case_t c);
    logic [MOD_BANK_WORDS-1:0][31:0] words;
    frame = '0;
    frame.norm.mant = 18'h1_0000;
    frame.norm.shift = 5'd20;
    frame.norm.osr = 9'd256;
    frame.raw[CH_VP] = raw_t'($rtoi(c.vp / 2.0 * 16777216.0));
    frame.raw[CH_VN] = raw_t'($rtoi(c.vn / 2.0 * 16777216.0));
    frame.raw[CH_ICA] = raw_t'($rtoi(c.ia * 4194304.0));
    frame.raw[CH_ICB] = raw_t'($rtoi(c.ib * 4194304.0));
    frame.raw[CH_ICC] = raw_t'($rtoi(c.ic * 4194304.0));
    words = MOD_BANK_RESET;
    words[MOD_W_K_NP] = 32'(to_coef(c.k_np, 14));
    words[MOD_W_K_LIM] = 32'(to_coef(c.k_lim, 17));
    coef = mod_coef_t'(words);
    sync_exp = '0;
    sync_exp.sin_mod_cur = to_coef($sin(TWO_PI * c.theta), 16);
    sync_exp.cos_mod_cur = to_coef($cos(TWO_PI * c.theta), 16);
    sync_exp.trig_mod_cur_valid = 1'b1;
    cc_exp.vref_pd = to_q(c.vpd);
    cc_exp.vref_pq = to_q(c.vpq);
    cc_exp.vref_nd = to_q(c.vnd);
    cc_exp.vref_nq = to_q(c.vnq);
    cc_exp.vbase_nd = to_q(c.vbd);
    cc_exp.vbase_nq = to_q(c.vbq);
    cc_exp.anchor_d = to_q(c.vad);
    cc_exp.anchor_q = to_q(c.vaq);
    cc_exp.anchor_valid = 1'b1;
    cc_exp.damp_alpha = to_q(c.damp_alpha);
    cc_exp.damp_beta = to_q(c.damp_beta);
    cc_exp.vref_p_valid = 1'b1;
    cc_exp.vref_n_valid = 1'b1;
    cc_exp.damp_valid = 1'b1;
  endtask

  function automatic logic [31:0] trig_word(coef_t value);
    return 32'(value) & 32'h0003_ffff;
  endfunction

  function automatic logic [31:0] coef_words(int word);
    logic [MOD_BANK_WORDS-1:0][31:0] words;
    words = coef;
    return words[word];
  endfunction

  // Run one tick and check its timing
  int errors;
  int log_fd;
  shadow_t seen_shadow;
  logic seen_sat;
  logic [N_FLAGS-1:0] seen_flags;
  q_t [63:0] seen_regs;
  logic [N_FLAGS-1:0] done_flags;
  q_t [63:0] done_regs;

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("  error: %s", what);
  endfunction

  // Keep the shares of the last tick, which hold until this tick writes them
  q_t last_shares[3];

  function automatic void check_shares(string when, q_t vn_share, q_t damp_share, q_t vlim_pos);
    if (mod_exp.vn_share != vn_share || mod_exp.damp_share != damp_share
        || mod_exp.vlim_pos != vlim_pos)
      fail($sformatf("shares %s differ from %08h %08h %08h", when, vn_share, damp_share, vlim_pos));
  endfunction

  task automatic run_tick();
    int requests;
    int shadow_clock;
    int done_clock;
    requests = 0;
    shadow_clock = -1;
    done_clock = -1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    for (int clock = 1; clock < int'(TICK_CLOCKS); clock++) begin
      if (clock == int'(MOD_STEP_VLIM_POS) + 3)
        check_shares("before the write", last_shares[0], last_shares[1], last_shares[2]);
      if (shadow_req) begin
        requests++;
        shadow_clock = clock;
        seen_shadow = shadow;
        seen_sat = cmp_sat;
        seen_flags = u_mod.flags;
        seen_regs = u_mod.regs;
      end
      if (done) begin
        done_clock = clock;
        done_flags = u_mod.flags;
        done_regs  = u_mod.regs;
      end
      @(negedge clk);
    end
    if (requests != 1 || shadow_clock != int'(MOD_STEP_SHADOW) + 3) begin
      fail($sformatf("%0d shadow requests, last at clock %0d after F", requests, shadow_clock));
    end
    if (done_clock != int'(MOD_N_STEPS) + 3)
      fail($sformatf("done at clock %0d after F", done_clock));
    check_shares("at the end of the tick", u_mod.regs[MOD_R_VN_SHARE], u_mod.regs[MOD_R_DAMP_SHARE],
                 u_mod.regs[MOD_R_VLIM_POS]);
    last_shares = '{mod_exp.vn_share, mod_exp.damp_share, mod_exp.vlim_pos};
  endtask

  // Run the vectors
  string test_case;

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "directed";
    $display("mod: case %s", test_case);
    $fflush();
    $system("date +'mod: wall clock at start %T'");
    log_fd = $fopen("mod.log", "w");
    clocks = 0;
    errors = 0;
    start = 1'b0;
    run = 1'b1;
    t_half = cnt_t'(5000);
    frame = '0;
    coef = mod_coef_t'(MOD_BANK_RESET);
    sync_exp = '0;
    cc_exp = '0;
    last_shares = '{'0, '0, '0};
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Check that the first tick after reset reads an open, valid limit
    if (mod_exp.limit_cur || mod_exp.sat_cur || mod_exp.backstop_cur || mod_exp.dv_d_cur != '0
        || mod_exp.dv_q_cur != '0 || !mod_exp.limit_cur_valid)
      fail("limit after reset is not open and valid");

    add_cases();
    add_limit_cases();
    $fdisplay(log_fd, "T %0d", t_half);
    foreach (cases[n]) begin
      apply_case(cases[n]);
      if (test_case == "reset" && n % 7 == 3) begin
        // Reset in the middle of a tick and start in the first clock after it
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        repeat (40 + 30 * (n % 5)) @(negedge clk);
        rst_n = 1'b0;
        repeat (1 + n % 3) @(negedge clk);
        rst_n = 1'b1;
        if (mod_exp.limit_cur || mod_exp.sat_cur || mod_exp.backstop_cur
            || mod_exp.dv_d_cur != '0 || mod_exp.dv_q_cur != '0 || !mod_exp.limit_cur_valid)
          fail("limit after reset is not open and valid");
        if (u_mod.regs != '0 || u_mod.flags != '0) fail("engine state not cleared by reset");
        last_shares = '{'0, '0, '0};
      end
      run_tick();
      run_tick();
      if (!mod_exp.limit_cur_valid) fail("applied limit not valid");
      $fdisplay(log_fd, "V %s %f %f %f %f %f %f %f %f %f %f %f %f %f %f %f %f %f %f",
                cases[n].name, cases[n].vp, cases[n].vn, cases[n].vpd, cases[n].vpq, cases[n].vnd,
                cases[n].vnq, cases[n].damp_alpha, cases[n].damp_beta, cases[n].theta, cases[n].ia,
                cases[n].ib, cases[n].ic, cases[n].k_np, cases[n].k_lim, cases[n].vbd,
                cases[n].vbq, cases[n].vad, cases[n].vaq);
      $fdisplay(log_fd, "S %0d %0d %0d %0d %0d %0d %0d %02h %08h %08h %0d %0d %08h %08h %08h",
                seen_shadow.cmp[0], seen_shadow.cmp[1], seen_shadow.cmp[2], seen_shadow.upper,
                seen_sat, mod_exp.limit_cur, seen_flags[MOD_FL_ZERO_CLAMP], seen_flags,
                mod_exp.dv_d_cur, mod_exp.dv_q_cur, mod_exp.backstop_cur, mod_exp.sat_cur,
                mod_exp.vn_share, mod_exp.damp_share, mod_exp.vlim_pos);
      $fwrite(log_fd, "I %08h %08h %08h %08h %08h %05h %02h %08h %08h", 32'(frame.raw[CH_VP]),
              32'(frame.raw[CH_VN]), 32'(frame.raw[CH_ICA]), 32'(frame.raw[CH_ICB]),
              32'(frame.raw[CH_ICC]), frame.norm.mant, frame.norm.shift, trig_word(
              sync_exp.sin_mod_cur), trig_word(sync_exp.cos_mod_cur));
      $fwrite(log_fd, " %08h %08h %08h %08h %08h %08h %08h %08h %08h %08h", cc_exp.vref_pd,
              cc_exp.vref_pq, cc_exp.vref_nd, cc_exp.vref_nq, cc_exp.damp_alpha, cc_exp.damp_beta,
              cc_exp.vbase_nd, cc_exp.vbase_nq, cc_exp.anchor_d, cc_exp.anchor_q);
      $fwrite(log_fd, " %0d", t_half);
      for (int w = 0; w < int'(MOD_BANK_WORDS); w++) $fwrite(log_fd, " %08h", coef_words(w));
      $fwrite(log_fd, "\nR %02h", seen_flags);
      for (int r = 0; r < 64; r++) $fwrite(log_fd, " %08h", seen_regs[r]);
      $fwrite(log_fd, "\nD %02h", done_flags);
      for (int r = 0; r < 64; r++) $fwrite(log_fd, " %08h", done_regs[r]);
      $fwrite(log_fd, "\n");
      if (n % 10 == 0) $display("mod: vector %0d of %0d (%s)", n, cases.size(), cases[n].name);
    end
    $fclose(log_fd);

    $display("mod: %0d vectors, %0d clocks simulated", cases.size(), clocks);
    $fflush();
    $system("date +'mod: wall clock at end %T'");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
