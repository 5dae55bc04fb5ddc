// Control datapath random harness
module tb_ctrl_random;
  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;
  import imb_tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned TICK_JITTER = 8;
  localparam int unsigned APEX_TO_FRAME = 208;
  localparam int unsigned DONE_TIMEOUT = 480;
  localparam int unsigned T_HALF_DEFAULT = 5000;
  localparam int unsigned N_OSR = 6;
  localparam int OSR_LIST[N_OSR] = '{32, 64, 100, 128, 200, 256};
  localparam int unsigned CC_WORD_X_DEC = 14;
  localparam int unsigned CC_WORD_K_LPF = 25;
  localparam int unsigned CC_WORD_R_SS = 29;
  localparam int unsigned CC_WORD_R_G = 30;
  localparam int unsigned CC_WORD_X_G = 31;

  // The latency limit keeps the 5 % margin under the 480 clocks of the
  // chip. The tick leaves room for a shadow load at the limit and the done
  // of imb_mod after it, because an apex before the load is an overrun.
  localparam int unsigned LATENCY_LIMIT = 456;
  localparam int unsigned TICK_CLOCKS = APEX_TO_FRAME + LATENCY_LIMIT + 16;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  // imb_ctrl inputs
  logic start;
  frame_t frame;
  logic run;
  cnt_t t_half;
  logic apex;
  logic [SYNC_BANK_WORDS-1:0][31:0] sync_bank;
  logic [CC_BANK_WORDS-1:0][31:0] cc_bank;
  logic [MOD_BANK_WORDS-1:0][31:0] mod_bank;
  logic [OUTER_BANK_WORDS-1:0][31:0] outer_bank;
  logic [OUTER_CFG_WORDS-1:0][31:0] outer_cfg;
  logic tripped;

  // imb_ctrl outputs
  logic shadow_req;
  shadow_t shadow;
  logic sync_done;
  logic cc_done;
  logic mod_done;
  logic outer_done;
  outer_stat_t outer_stat;
  logic sup_trip_evt;
  logic sup_change_evt;
  obs_t obs;
  logic norm_valid;
  q_t [N_CH-1:0] norm;
  sync_flags_t sync_flags;
  logic cmp_sat;
  sync_exp_t sync_exp;
  cc_exp_t cc_exp;
  mod_exp_t mod_exp;
  dc_exp_t dc_exp;
  outer_exp_t outer_exp;

  // imb_seq outputs
  logic shadow_wr;
  shadow_t shadow_pwm;
  logic [31:0] seq_tick;
  logic [1:0] outer_phase;
  logic overrun_evt;
  logic watchdog_evt;
  logic seq_fault;
  seq_stat_t seq_stat;

  imb_ctrl u_ctrl (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_frame(frame),
      .i_run(run),
      .i_apex(apex),
      .i_tripped(tripped),
      .i_outer_phase(outer_phase),
      .i_t_half(t_half),
      .i_sync_coef(sync_coef_t'(sync_bank)),
      .i_cc_coef(cc_coef_t'(cc_bank)),
      .i_mod_coef(mod_coef_t'(mod_bank)),
      .i_outer_cfg(outer_cfg_t'(outer_cfg)),
      .i_outer_coef(outer_coef_t'(outer_bank)),
      .o_shadow_req(shadow_req),
      .o_shadow(shadow),
      .o_sync_done(sync_done),
      .o_cc_done(cc_done),
      .o_mod_done(mod_done),
      .o_outer_done(outer_done),
      .o_outer_stat(outer_stat),
      .o_sup_trip_evt(sup_trip_evt),
      .o_sup_change_evt(sup_change_evt),
      .o_obs(obs),
      .o_norm_valid(norm_valid),
      .o_norm(norm),
      .o_sync_flags(sync_flags),
      .o_cmp_sat(cmp_sat),
      .o_sync_exp(sync_exp),
      .o_cc_exp(cc_exp),
      .o_mod_exp(mod_exp),
      .o_dc_exp(dc_exp),
      .o_outer_exp(outer_exp)
  );

  imb_seq u_seq (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cfg(seq_cfg_t'(SEQ_CFG_RESET)),
      .i_apex(apex),
      .i_frame_valid(start),
      .i_sync_done(sync_done),
      .i_cc_done(cc_done),
      .i_mod_done(mod_done),
      .i_shadow_req(shadow_req),
      .i_shadow(shadow),
      .o_shadow_wr(shadow_wr),
      .o_shadow(shadow_pwm),
      .o_tick(seq_tick),
      .o_outer_phase(outer_phase),
      .i_clear(1'b0),
      .o_overrun_evt(overrun_evt),
      .o_watchdog_evt(watchdog_evt),
      .o_fault(seq_fault),
      .o_stat(seq_stat)
  );

  logic [31:0] tick_count;

  imb_tb_tick_log #(
      .LATENCY_MAX(LATENCY_LIMIT)
  ) u_log (
      .i_clk(clk),
      .i_start(start),
      .i_apex(apex),
      .i_frame(frame),
      .i_run(run),
      .i_tripped(tripped),
      .i_outer_phase(outer_phase),
      .i_t_half(t_half),
      .i_tick(tick_count),
      .i_sync_bank(sync_bank),
      .i_cc_bank(cc_bank),
      .i_mod_bank(mod_bank),
      .i_outer_bank(outer_bank),
      .i_outer_cfg(outer_cfg),
      .i_sync_done(sync_done),
      .i_cc_done(cc_done),
      .i_mod_done(mod_done),
      .i_outer_done(outer_done),
      .i_sync_reg(u_ctrl.u_sync.u_eng.o_reg),
      .i_cc_reg(u_ctrl.u_cc.u_eng.o_reg),
      .i_mod_reg(u_ctrl.u_mod.u_eng.o_reg),
      .i_outer_reg(u_ctrl.u_outer.u_eng.o_reg),
      .i_sync_flags(u_ctrl.u_sync.u_eng.o_flags),
      .i_cc_flags(u_ctrl.u_cc.u_eng.o_flags),
      .i_mod_flags(u_ctrl.u_mod.u_eng.o_flags),
      .i_outer_flags(u_ctrl.u_outer.u_eng.o_flags),
      .i_outer_exp(outer_exp),
      .i_outer_stat(outer_stat),
      .i_sup_trip_evt(sup_trip_evt),
      .i_sup_change_evt(sup_change_evt),
      .i_shadow_req(shadow_req),
      .i_shadow(shadow),
      .i_cmp_sat(8'(cmp_sat)),
      .i_shadow_load(shadow_wr)
  );

  // Log the sync flags beside the register file. The shared logger has no
  // record for them, so this harness adds a Y record to the same file.
  always @(posedge clk) begin
    if (sync_done) u_log.put($sformatf("Y %01x", sync_flags));
  end

  // plausible grid state
  real theta;
  real freq;
  real v_pos;
  real v_neg;
  real neg_phase;
  real i_mag;
  real i_angle;
  real i_neg;
  real vp_dc;
  real vn_dc;
  real ofs_noise [N_CH];
  int  osr;
  bit  sagging;
  real sag_end;
  int  redip;

  function automatic real uniform(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic bit chance(real probability);
    return uniform(0.0, 1.0) < probability;
  endfunction

  // disturbances scale with the activity of the run
  real activity;

  function automatic bit disturb(real probability);
    return chance(probability * activity);
  endfunction

  function automatic norm_t make_norm(int r);
    norm_t word;
    real cube = real'(r) * real'(r) * real'(r);
    real mant = 0.0;
    int shift = 0;

    // pick the shift that puts the mantissa in [2^16, 2^17)
    for (int s = 0; s < 32; s++) begin
      mant  = (2.0 ** (20 + s)) / cube;
      shift = s;
      if (mant >= 65536.0) break;
    end
    if ($rtoi(mant + 0.5) >= 131072) begin
      shift = shift - 1;
      mant  = mant / 2.0;
    end
    word.shift = NORM_SHIFT_W'(shift);
    word.mant  = NORM_MANT_W'($rtoi(mant + 0.5));
    word.osr   = OSR_W'(r);
    return word;
  endfunction

  function automatic raw_t to_raw(real pu, real full_scale, int r);
    real cube = real'(r) * real'(r) * real'(r);
    real value = clip(pu / full_scale + uniform(-0.002, 0.002), -1.0, 1.0) * cube;
    return raw_t'($rtoi(value + (value < 0.0 ? -0.5 : 0.5)));
  endfunction

  function automatic raw_t random_raw();
    return raw_t'($urandom);
  endfunction

  // Link sags for the vector limit of imb_mod. Every 250 frames the link
  // drops for 24 frames to one of three levels, so that VLIM falls below
  // the grid voltage that imb_cc feeds forward. The levels take no random
  // draw, so the other random streams of a run stay as they were.
  localparam int unsigned LIMIT_PERIOD = 250;
  localparam int unsigned LIMIT_LENGTH = 24;
  localparam real LIMIT_LINK[3] = '{0.45, 0.75, 0.95};

  int unsigned limit_frames;

  function automatic real limit_link(real link);
    if (limit_frames % LIMIT_PERIOD < LIMIT_PERIOD - LIMIT_LENGTH) return link;
    return LIMIT_LINK[(limit_frames / LIMIT_PERIOD) % 3];
  endfunction

  // Advance the grid by one tick and build the frame. The grid keeps the
  // 62.5 us step when T_HALF changes, because the PLL bank is scaled for it.
  function automatic frame_t next_frame();
    frame_t f;
    real dt = real'(T_HALF_DEFAULT) * T_CLK_NS * 1.0e-9;
    real v[3];
    real ig[3];
    real ic[3];
    real angle;
    real grid_pos;
    outer_cfg_t cfg = outer_cfg_t'(outer_cfg);

    // move the operating point
    freq = clip(freq + uniform(-0.02, 0.02), 45.0, 55.0);
    if (disturb(0.001)) freq = clip(freq + uniform(-3.0, 3.0), 45.0, 55.0);
    theta = theta + freq * dt;
    if (disturb(0.001)) theta = theta + uniform(-0.25, 0.25);
    theta = theta - $floor(theta);

    // Start sags at a rate that does not fall with the activity, so every
    // supervisor transition is reached in the quiet run too. Sags last 100
    // or 200 ticks on average, because |V+| of imb_sync follows the grid
    // with a time constant of about 100 ticks. A third of the sags return
    // for a second dip while the supervisor ramps.
    if (redip > 0) redip--;
    if (!in_episode) begin
      if (!sagging && (redip == 1 || chance(0.004 + 0.001 * activity))) begin
        sagging = 1;
        v_pos = chance(0.3) ? uniform(0.02, 0.5) : uniform(0.5, 0.85);
        v_neg = chance(0.5) ? uniform(0.0, 0.05) : uniform(0.05, 0.4);
        neg_phase = uniform(0.0, 1.0);
        sag_end = chance(0.5) ? 0.01 : 0.005;
      end else if (sagging && chance(sag_end)) begin
        sagging = 0;
        v_neg   = uniform(0.0, 0.02);
        v_pos   = uniform(0.96, 1.1);
        if (chance(0.4)) v_pos = q_value(cfg.sag_exit) + uniform(0.005, 0.04);
        if (chance(0.35)) redip = $urandom_range(40, 150);
      end else if (sagging && chance(0.02)) begin
        // move inside the sag, now and then into the hysteresis band
        v_pos = chance(0.3) ? uniform(0.88, 0.97) : clip(v_pos + uniform(-0.2, 0.2), 0.02, 0.92);
        v_neg = clip(v_neg + uniform(-0.1, 0.1), 0.0, 0.4);
      end
    end
    i_mag = clip(i_mag + uniform(-0.05, 0.05), 0.0, 1.2);
    if (chance(0.01)) i_mag = uniform(0.0, 1.2);
    i_angle = i_angle + uniform(-0.01, 0.01);
    i_neg   = clip(i_neg + uniform(-0.01, 0.01), 0.0, 0.2);
    vp_dc   = clip(vp_dc + uniform(-0.01, 0.01), 0.6, 1.4);
    vn_dc   = clip(vn_dc + uniform(-0.01, 0.01), 0.6, 1.4);
    if (disturb(0.002)) begin
      vp_dc = uniform(0.5, 1.3);
      vn_dc = clip(vp_dc + uniform(-0.2, 0.2), 0.5, 1.4);
    end
    if (chance(0.01)) osr = OSR_LIST[$urandom_range(N_OSR-1)];

    // three-phase voltages and currents
    grid_pos = stretch_on ? stretch_grid : v_pos;
    for (int p = 0; p < 3; p++) begin
      angle = 2.0 * PI * (theta - real'(p) / 3.0);
      v[p]  = grid_pos * $cos(angle) + v_neg * $cos(-angle + 2.0 * PI * neg_phase);
      ig[p] = i_mag * $cos(angle + 2.0 * PI * i_angle) + i_neg * $cos(-angle);
      ic[p] = ig[p] - 0.05 * grid_pos * $sin(angle) + uniform(-0.02, 0.02);
    end

    for (int p = 0; p < 3; p++) begin
      f.raw[CH_VA+p]  = to_raw(v[p] + ofs_noise[CH_VA+p], FS_V, osr);
      f.raw[CH_IGA+p] = to_raw(ig[p] + ofs_noise[CH_IGA+p], FS_I, osr);
      f.raw[CH_ICA+p] = to_raw(ic[p] + ofs_noise[CH_ICA+p], FS_I, osr);
    end
    f.raw[CH_VP] = to_raw(stretch_on ? stretch_link : limit_link(vp_dc), FS_DC, osr);
    f.raw[CH_VN] = to_raw(stretch_on ? stretch_link : limit_link(vn_dc), FS_DC, osr);
    limit_frames++;
    f.raw[CH_SPARE] = to_raw(uniform(-0.5, 0.5), 1.0, osr);
    f.norm = make_norm(osr);

    // fully random words now and then
    if (disturb(0.004)) f.raw[$urandom_range(N_CH-1)] = random_raw();
    if (disturb(0.0005)) for (int ch = 0; ch < N_CH; ch++) f.raw[ch] = random_raw();
    return f;
  endfunction

  // Move a bank word around its reset value, inside its write mask. Most
  // changes stay within 5 % so that the loops keep working, and a few are
  // wide or fully random. The PLL gains, limits and tick constants only get
  // the small changes, so the PLL can lock within a run.
  function automatic logic [31:0] perturb(logic [31:0] reset, logic [31:0] mask, bit wide = 1);
    real value;
    real spread;
    if (wide && chance(0.05)) return $urandom & mask;
    spread = wide && chance(0.1) ? 0.5 : 0.05;
    if (mask == 32'h0003_FFFF) value = real'(signed'(18'(reset)));
    else value = real'(signed'(reset));
    if (value == 0.0) value = uniform(-10000.0, 10000.0);
    return 32'($rtoi(value * uniform(1.0 - spread, 1.0 + spread))) & mask;
  endfunction

  // Shorten the lock and loss-of-sync counts so that a run of 1,500 ticks
  // can reach both flags.
  task automatic shorten_sync_counts();
    sync_coef_t sync = sync_coef_t'(sync_bank);
    sync.lock_ticks = 32'd40;
    sync.los_ticks = 32'd200;
    sync_bank = sync;
  endtask

  // keep the bank inside the ranges that the unit specifications allow
  task automatic legalize_banks();
    cc_coef_t cc;
    sync_coef_t sync;
    sync_coef_t sync_reset;
    real product;

    cc = cc_coef_t'(cc_bank);
    cc.int_max[31] = 1'b0;
    cc.out_max[31] = 1'b0;
    if (cc.k_lpf[17] || cc.k_lpf == 32'd0) cc.k_lpf = CC_BANK_RESET[CC_WORD_K_LPF];
    cc.k_lpf_keep = 32'(18'd131072 - cc.k_lpf[17:0]);
    cc_bank = cc;

    // R and X of Z_f + Z_g must stay inside [-8, 8)
    if (!impedance_sum_legal(cc_bank[CC_WORD_R_SS], cc_bank[CC_WORD_R_G]))
      cc_bank[CC_WORD_R_G] = 32'd0;
    if (!impedance_sum_legal(cc_bank[CC_WORD_X_DEC], cc_bank[CC_WORD_X_G]))
      cc_bank[CC_WORD_X_G] = 32'd0;

    sync = sync_coef_t'(sync_bank);
    sync_reset = sync_coef_t'(SYNC_BANK_RESET);
    sync.ki[17] = 1'b0;
    sync.theta_step[17] = 1'b0;
    sync.w_step[17] = 1'b0;
    if (sync.freq_lo >= 32'sh0080_0000 || sync.freq_lo <= -32'sh0080_0000)
      sync.freq_lo = sync_reset.freq_lo;
    if (sync.freq_hi >= 32'sh0080_0000 || sync.freq_hi <= -32'sh0080_0000)
      sync.freq_hi = sync_reset.freq_hi;
    product = real'(sync.w_step[17:0]) * real'(sync.freq_hi) / 1048576.0;
    if (product >= 131072.0 || product <= -131072.0) begin
      sync.w_step  = sync_reset.w_step;
      sync.freq_hi = sync_reset.freq_hi;
    end
    sync_bank = sync;
  endtask

  task automatic change_banks();
    int unit = $urandom_range(2);
    bit restore = chance(0.2);
    case (unit)
      0: begin
        for (int i = 0; i < SYNC_BANK_WORDS; i++)
        if (restore) sync_bank[i] = SYNC_BANK_RESET[i];
        else if (chance(0.3))
          sync_bank[i] = perturb(
              SYNC_BANK_RESET[i], SYNC_BANK_WMASK[i], i < SYNC_W_KP || i > SYNC_W_W_STEP
          );
        shorten_sync_counts();
      end
      1:
      for (int i = 0; i < CC_BANK_WORDS; i++)
        if (restore) cc_bank[i] = CC_BANK_RESET[i];
        else if (chance(0.3)) cc_bank[i] = perturb(CC_BANK_RESET[i], CC_BANK_WMASK[i]);
      default:
      for (int i = 0; i < MOD_BANK_WORDS; i++)
        if (restore) mod_bank[i] = MOD_BANK_RESET[i];
        else if (chance(0.3)) mod_bank[i] = perturb(MOD_BANK_RESET[i], MOD_BANK_WMASK[i]);
    endcase
    legalize_banks();
  endtask

  // imb_cc: draw host references, often beyond what the link or IMAX allows,
  // so that the cut acts on both limits. The draws come from their own seed,
  // so the other random streams of a run stay as they were.
  localparam int unsigned CC_WORD_ID_REF = 19;
  localparam int unsigned CC_WORD_IQ_REF = 20;
  localparam int unsigned CC_WORD_ID_N_REF = 23;
  localparam int unsigned CC_WORD_IQ_N_REF = 24;

  int ref_seed;

  function automatic logic [31:0] ref_word(int limit_milli);
    return 32'(($dist_uniform(ref_seed, -limit_milli, limit_milli) * 1048576) / 1000);
  endfunction

  task automatic change_host_refs();
    cc_bank[CC_WORD_ID_REF] = ref_word(1600);
    cc_bank[CC_WORD_IQ_REF] = ref_word(1600);
    cc_bank[CC_WORD_ID_N_REF] = ($dist_uniform(ref_seed, 0, 1) == 0) ? 32'd0 : ref_word(400);
    cc_bank[CC_WORD_IQ_N_REF] = ($dist_uniform(ref_seed, 0, 1) == 0) ? 32'd0 : ref_word(400);
  endtask

  // imb_cc: commit a new feedforward gain now and then, with the gates on or off
  int k_ff_commits = 0;

  task automatic commit_k_ff();
    cc_coef_t cc = cc_coef_t'(cc_bank);
    cc.k_ff = 32'($urandom_range(16384, 4096));
    cc_bank = cc;
    k_ff_commits++;
  endtask

  // Draws of the grid impedance, the infeasible stretches and the reference
  // steps come from a seed of their own, so the other streams of a run stay
  // as they were.
  int cut_seed;

  function automatic real cut_uniform(real low, real high);
    return low + (high - low) * real'($dist_uniform(cut_seed, 0, 999999)) / 1.0e6;
  endfunction

  function automatic bit cut_chance(real probability);
    return cut_uniform(0.0, 1.0) < probability;
  endfunction

  // X/R of the drawn grids
  localparam real GRID_X_OVER_R = 10.0;

  int unsigned impedance_alone;
  bit impedance_due;

  function automatic bit impedance_sum_legal(logic [31:0] filter, logic [31:0] grid);
    int sum = int'(signed'(filter[17:0])) + int'(signed'(grid[17:0]));
    return sum >= -131072 && sum < 131072;
  endfunction

  function automatic logic [31:0] impedance_word(real pu);
    return 32'($rtoi(clip(pu, -8.0, 7.9999) * 16384.0)) & 32'h0003_FFFF;
  endfunction

  // Draw R_g and X_g: none, the grid's at SCR 3 to 12 (X/R 10), twice the
  // grid's, or a wild pair. The wild pairs include a negative Z_g that
  // nearly cancels the filter, which gives the admittance divide its
  // largest quotients. A wild pair can hold the cut for as long as it
  // stays, and a held cut holds the ramp of RECOVERY, so a sensible pair
  // replaces it 20 to 40 ticks later.
  int unsigned impedance_return;

  task automatic draw_impedance(output logic [31:0] r_word, output logic [31:0] x_word,
                                input bit allow_wild);
    cc_coef_t cc = cc_coef_t'(cc_bank);
    real pick = cut_uniform(0.0, allow_wild ? 1.0 : 0.85);
    real size = 1.0 / cut_uniform(3.0, 12.0);
    real x = size * GRID_X_OVER_R / $sqrt(1.0 + GRID_X_OVER_R * GRID_X_OVER_R);
    real r = x / GRID_X_OVER_R;
    real x_filter = real'(signed'(cc.x_dec[17:0])) / 16384.0;
    real r_filter = real'(signed'(cc.r_ss[17:0])) / 16384.0;

    if (pick < 0.2) begin
      r = 0.0;
      x = 0.0;
    end else if (pick >= 0.65 && pick < 0.85) begin
      r = 2.0 * r;
      x = 2.0 * x;
    end else if (pick >= 0.85) begin
      impedance_return = $dist_uniform(cut_seed, 20, 40);
      case ($dist_uniform(cut_seed, 0, 4))
        0: begin
          r = cut_uniform(-1.0, 0.0);
          x = cut_uniform(-1.0, 0.0);
        end
        1: begin
          r = cut_uniform(0.0, 0.5);
          x = cut_uniform(2.0, 7.9);
        end
        2: begin
          r = -r_filter * cut_uniform(0.5, 1.0);
          x = -x_filter * cut_uniform(0.7, 1.3);
        end
        3: begin
          r = cut_uniform(2.0, 7.9);
          x = 0.0;
        end
        default: begin
          r = cut_uniform(-8.0, 7.9);
          x = cut_uniform(-8.0, 7.9);
        end
      endcase
    end

    // keep R and X of Z_f + Z_g inside [-8, 8)
    r_word = impedance_word(clip(r, -8.0 - r_filter, 7.999 - r_filter));
    x_word = impedance_word(clip(x, -8.0 - x_filter, 7.999 - x_filter));
  endtask

  // Commit Z_g alone: only when nothing else of any bank changed in this
  // apex, otherwise the commit waits for the next apex.
  task automatic commit_impedance(bit others_changed);
    logic [31:0] r_word;
    logic [31:0] x_word;
    if (impedance_return > 0 && --impedance_return == 0) impedance_due = 1;
    if (!impedance_due || others_changed) return;
    draw_impedance(r_word, x_word, !in_episode && impedance_return == 0);
    cc_bank[CC_WORD_R_G] = r_word;
    cc_bank[CC_WORD_X_G] = x_word;
    impedance_due = 0;
    impedance_alone++;
    $display("tick %0d: Z_g %0.4f + j %0.4f pu committed alone", tick_count,
             real'(signed'(r_word[17:0])) / 16384.0, real'(signed'(x_word[17:0])) / 16384.0);
  endtask

  // REF_STEP of the run, kept through every change of the outer bank
  real ref_step;

  task automatic write_ref_step();
    outer_coef_t coef = outer_coef_t'(outer_bank);
    coef.ref_step = q_word(ref_step);
    outer_bank = coef;
  endtask

  // Steps of Iq+, |I-| and IMAX, from 0.3 to 0.8 or from 1.5 to 4 times
  // REF_STEP. Iq+ moves through Q_REF, or V_REF under droop, and |I-|
  // through K_NEG in SAG and RECOVERY, where the negative-sequence
  // reference is live. Every second step takes the one before back, so
  // the words do not wander off over a run.
  typedef enum int {
    STEP_Q_REF,
    STEP_V_REF,
    STEP_K_NEG,
    STEP_IMAX
  } ref_step_e;

  int unsigned steps_above;
  int unsigned steps_below;
  bit step_back_due;
  ref_step_e step_back_kind;
  real step_back_change;
  bit step_back_above;

  task automatic step_reference();
    outer_coef_t coef = outer_coef_t'(outer_bank);
    outer_cfg_t cfg = outer_cfg_t'(outer_cfg);
    bit above;
    real size;
    real gain;
    real change;
    ref_step_e kind;

    // take the last step back, or draw a new one
    if (step_back_due) begin
      kind = step_back_kind;
      change = -step_back_change;
      above = step_back_above;
    end else begin
      above = cut_chance(0.5);
      size = ref_step * (above ? cut_uniform(1.5, 4.0) : cut_uniform(0.3, 0.8));
      if (cut_chance(0.5)) size = -size;
      case ($dist_uniform(cut_seed, 0, 2))
        0: begin
          gain = real'(signed'(coef.k_droop[17:0])) / 16384.0;
          kind = STEP_Q_REF;
          change = size;
          if (cfg.droop && (gain > 0.1 || gain < -0.1)) begin
            kind = STEP_V_REF;
            change = -size / gain;
          end
        end
        1: begin
          kind = STEP_IMAX;
          change = size;
        end
        default: begin
          kind = STEP_IMAX;
          change = size;
          if ((outer_stat.state == SUP_SAG || outer_stat.state == SUP_RECOVERY) && v_neg > 0.05) begin
            kind = STEP_K_NEG;
            change = size / v_neg;
          end
        end
      endcase
    end
    step_back_due = !step_back_due;
    step_back_kind = kind;
    step_back_change = change;
    step_back_above = above;

    case (kind)
      STEP_Q_REF: coef.q_ref = q_word(clip(q_value(coef.q_ref) + change, -1.5, 1.5));
      STEP_V_REF: coef.v_ref = q_word(clip(q_value(coef.v_ref) + change, 0.8, 1.2));
      STEP_K_NEG:
      coef.k_neg = coef_word(clip(real'(signed'(coef.k_neg[17:0])) / 16384.0 + change, -7.9, 7.9),
                             16384.0);
      default: coef.imax = q_word(clip(q_value(coef.imax) + change, 0.0, 1.9));
    endcase
    outer_bank = coef;
    if (above) steps_above++;
    else steps_below++;
  endtask

  // Infeasible stretches. From tick 100, every 300 ticks, the grid rises
  // to 1.08 to 1.15 pu for 40 ticks over a link of 0.55 to 0.95 pu per
  // half, so that a capacitive reference needs more voltage than VLIM
  // gives. The stretches take the host references and the outer references
  // in turn, and in the middle of each, Z_g is committed alone while the
  // cut acts. A stretch that falls due during an episode waits for its end.
  localparam int unsigned STRETCH_FIRST = 100;
  localparam int unsigned STRETCH_PERIOD = 300;
  localparam int unsigned STRETCH_LENGTH = 40;
  localparam int unsigned STRETCH_COMMIT = 20;

  bit stretch_due;
  bit stretch_on;
  bit stretch_host;
  int unsigned stretch_ticks;
  real stretch_grid;
  real stretch_link;
  real stretch_id;
  real stretch_iq;
  real stretch_imax;
  int unsigned stretches_host;
  int unsigned stretches_outer;
  logic saved_host_ref;
  logic saved_droop;
  logic [31:0] saved_q_ref;
  logic [31:0] saved_imax;

  task automatic step_stretch(int k);
    outer_cfg_t cfg = outer_cfg_t'(outer_cfg);
    outer_coef_t coef = outer_coef_t'(outer_bank);

    if (k >= int'(STRETCH_FIRST) && (k - int'(STRETCH_FIRST)) % int'(STRETCH_PERIOD) == 0)
      stretch_due = 1;

    // start, with the source of the references in turn
    if (stretch_due && !in_episode) begin
      stretch_due = 0;
      stretch_on = 1;
      stretch_ticks = 0;
      stretch_host = (stretches_host + stretches_outer) % 2 == 0;
      stretch_grid = cut_uniform(1.08, 1.15);
      stretch_link = cut_uniform(0.55, 0.95);
      stretch_id = cut_uniform(-0.5, 0.5);
      stretch_iq = cut_uniform(-1.2, -0.6);
      stretch_imax = cut_uniform(1.0, 1.5);
      saved_host_ref = cfg.host_ref;
      saved_droop = cfg.droop;
      saved_q_ref = coef.q_ref;
      saved_imax = coef.imax;
      if (stretch_host) stretches_host++;
      else stretches_outer++;
    end
    if (!stretch_on) return;

    // end, with the reference source and the outer words put back
    if (stretch_ticks == STRETCH_LENGTH) begin
      stretch_on = 0;
      cfg.host_ref = saved_host_ref;
      cfg.droop = saved_droop;
      coef.q_ref = saved_q_ref;
      coef.imax = saved_imax;
      outer_cfg = cfg;
      outer_bank = coef;
      return;
    end

    // hold the references of the stretch against the other draws
    cfg.host_ref = stretch_host;
    cfg.droop = 1'b0;
    if (stretch_host) begin
      cc_bank[CC_WORD_ID_REF] = q_word(stretch_id);
      cc_bank[CC_WORD_IQ_REF] = q_word(stretch_iq);
      cc_bank[CC_WORD_ID_N_REF] = 32'd0;
      cc_bank[CC_WORD_IQ_N_REF] = 32'd0;
    end else begin
      coef.q_ref = q_word(stretch_iq);
      coef.imax = q_word(stretch_imax);
    end
    outer_cfg = cfg;
    outer_bank = coef;
    if (stretch_ticks == STRETCH_COMMIT) impedance_due = 1;
    stretch_ticks++;
  endtask

  function automatic real q_value(logic [31:0] word);
    return real'(signed'(word)) / 1048576.0;
  endfunction

  function automatic logic [31:0] q_word(real pu);
    return 32'($rtoi(pu * 1048576.0));
  endfunction

  function automatic logic [31:0] coef_word(real value, real scale);
    return 32'($rtoi(value * scale)) & 32'h0003_FFFF;
  endfunction

  // Draw a supervisor configuration. The ramp is short enough that a sag of
  // a few dozen ticks reaches every state, the envelope is strict in some
  // draws and lenient in the others, and now and then a breakpoint sits
  // above the SAG exit so that the envelope can also run out in NORMAL and
  // RECOVERY.
  task automatic change_outer_cfg();
    outer_cfg_t cfg = outer_cfg_t'(OUTER_CFG_RESET);
    real enter = uniform(0.8, 0.92);
    real leave = enter + uniform(0.02, 0.08);
    bit strict = chance(0.4);

    cfg.host_ref = chance(0.25);
    cfg.droop = chance(0.5);
    cfg.sup_en = !chance(0.1);
    cfg.sag_enter = q_word(enter);
    cfg.sag_exit = q_word(leave);
    cfg.ramp = chance(0.1) ? 16'($urandom_range(0, 1)) : 16'($urandom_range(2, 40));
    for (int i = 0; i < 4; i++) begin
      cfg.env_v[i] = q_word(uniform(0.05, 0.8));
      if (chance(0.2)) cfg.env_t[i] = 32'd0;
      else if (strict) cfg.env_t[i] = 32'($urandom_range(1, 40));
      else cfg.env_t[i] = 32'($urandom_range(60, 400));
    end
    if (chance(0.3)) begin
      cfg.env_v[3] = q_word(leave + uniform(0.04, 0.1));
      cfg.env_t[3] = 32'($urandom_range(1, 60));
    end
    outer_cfg = cfg;
  endtask

  // Draw an outer bank inside the ranges of its page (IMAX up to 1.9 pu)
  task automatic change_outer_bank();
    outer_coef_t coef = outer_coef_t'(OUTER_BANK_RESET);
    outer_coef_t reset = outer_coef_t'(OUTER_BANK_RESET);

    if (chance(0.2)) begin
      outer_bank = OUTER_BANK_RESET;
      return;
    end
    coef.vdc_ref = q_word(uniform(1.6, 2.4));
    coef.kp_dc = perturb(reset.kp_dc, 32'h0003_FFFF);
    coef.ki_ts_dc = perturb(reset.ki_ts_dc, 32'h0003_FFFF);
    coef.q_ref = q_word(uniform(-0.6, 0.6));
    coef.k_droop = perturb(reset.k_droop, 32'h0003_FFFF);
    coef.v_ref = q_word(uniform(0.95, 1.05));
    coef.imax = q_word(chance(0.05) ? 0.0 : uniform(0.2, 1.9));
    for (int i = 0; i < 4; i++) begin
      coef.curve_v[i] = q_word(uniform(0.0, 1.0));
      coef.curve_s[i] = coef_word(uniform(-4.0, 4.0), 16384.0);
    end
    coef.k_neg = chance(0.3) ? 32'd0 : coef_word(uniform(-2.0, 2.0), 16384.0);
    outer_bank = coef;
  endtask

  // Ride-through episodes. Between the random sags the harness runs one
  // episode at a time, each aimed at supervisor transitions that random
  // sags reach only rarely, because |V+| of imb_sync follows a sag over
  // about a hundred ticks. An episode watches the supervisor state and
  // moves the grid or rewrites the configuration, as a host would, when
  // the state it waits for has come.
  typedef enum int {
    EP_RIDE,
    EP_REDIP,
    EP_TRIP_SAG,
    EP_TRIP_RECOVERY,
    EP_TRIP_NORMAL,
    EP_KINDS
  } episode_e;

  localparam int unsigned EPISODE_TIMEOUT = 700;

  bit in_episode;
  episode_e episode;
  int unsigned episode_stage;
  int unsigned episode_ticks;
  int unsigned episodes[EP_KINDS];
  int unsigned episode_timeouts;
  int unsigned episode_next;

  function automatic string episode_name(episode_e kind);
    case (kind)
      EP_RIDE: return "ride-through";
      EP_REDIP: return "second dip in RECOVERY";
      EP_TRIP_SAG: return "envelope out in SAG";
      EP_TRIP_RECOVERY: return "envelope out in RECOVERY";
      default: return "envelope out in NORMAL";
    endcase
  endfunction

  task automatic sag_grid();
    sagging = 1;
    v_pos = uniform(0.4, 0.7);
    v_neg = uniform(0.0, 0.3);
    neg_phase = uniform(0.0, 1.0);
  endtask

  task automatic clear_grid();
    sagging = 0;
    v_pos   = uniform(0.98, 1.08);
    v_neg   = uniform(0.0, 0.02);
  endtask

  // arm a breakpoint above any grid voltage, so the envelope runs out soon
  task automatic arm_envelope();
    outer_cfg_t cfg = outer_cfg_t'(outer_cfg);
    cfg.env_v[3] = q_word(1.5);
    cfg.env_t[3] = 32'($urandom_range(1, 4));
    outer_cfg = cfg;
  endtask

  task automatic start_episode(episode_e kind);
    outer_cfg_t cfg = outer_cfg_t'(outer_cfg);
    in_episode = 1;
    episode = kind;
    episode_stage = 0;
    episode_ticks = 0;
    cfg.sup_en = 1'b1;
    cfg.sag_enter = q_word(uniform(0.85, 0.9));
    cfg.sag_exit = q_word(q_value(cfg.sag_enter) + uniform(0.03, 0.05));
    cfg.ramp = 16'($urandom_range(30, 45));
    for (int i = 0; i < 4; i++) cfg.env_t[i] = 32'd0;
    if (kind == EP_TRIP_SAG) begin
      cfg.env_v[0] = q_word(0.8);
      cfg.env_t[0] = 32'($urandom_range(3, 10));
    end
    outer_cfg = cfg;
    if (kind != EP_TRIP_NORMAL) sag_grid();
  endtask

  task automatic end_episode();
    if (episode_ticks > EPISODE_TIMEOUT) episode_timeouts++;
    else episodes[episode]++;
    in_episode = 0;
    clear_grid();
    change_outer_cfg();
  endtask

  // Step the episode once per tick, at the apex
  task automatic step_episode();
    sup_state_e state = outer_stat.state;
    episode_ticks++;
    case (episode_stage)
      0: begin
        // wait for SAG, or arm the envelope in NORMAL
        if (episode == EP_TRIP_NORMAL) begin
          arm_envelope();
          episode_stage = 3;
        end else if (state == SUP_SAG) begin
          if (episode == EP_TRIP_SAG) episode_stage = 3;
          else begin
            clear_grid();
            episode_stage = 1;
          end
        end
      end
      1: begin
        // wait for RECOVERY
        if (state == SUP_RECOVERY) begin
          if (episode == EP_REDIP) sag_grid();
          if (episode == EP_TRIP_RECOVERY) arm_envelope();
          episode_stage = episode == EP_RIDE ? 2 : (episode == EP_REDIP ? 4 : 3);
        end
      end
      2: if (state == SUP_NORMAL) end_episode();
      3: if (state == SUP_TRIP) end_episode();
      default: if (state == SUP_SAG) end_episode();
    endcase
    if (in_episode && episode_ticks > EPISODE_TIMEOUT) end_episode();
  endtask

  // imb_prot stand-in. The supervisor trip event trips the stage at the
  // next apex, other faults come at random, and a host clear follows after
  // a random number of ticks.
  bit trip_pending;
  int unsigned trip_left;
  int unsigned trip_count;

  always @(posedge clk) begin
    if (!rst_n) trip_pending <= 1'b0;
    else if (sup_trip_evt) trip_pending <= 1'b1;
    else if (apex && trip_pending) trip_pending <= 1'b0;
  end

  task automatic step_prot();
    if (!tripped && (trip_pending || (!in_episode && disturb(0.001)))) begin
      tripped <= 1'b1;
      trip_left = $urandom_range(8, 60);
      trip_count++;
    end else if (tripped) begin
      if (trip_left == 0) tripped <= 1'b0;
      else trip_left--;
    end
  endtask

  // Host clears and outer configuration writes between F and the supervisor
  // clock of outer ticks. imb_outer latches both at F, so the model replays
  // the values logged at F. A seed of its own keeps the main stimulus as it was.
  int host_seed = 7;
  int unsigned host_writes;

  function automatic real host_uniform(real low, real high);
    return low + (high - low) * (real'($unsigned($random(host_seed)) % 65536) / 65536.0);
  endfunction

  always @(posedge clk) begin
    if (rst_n && start && outer_phase == OUTER_PHASE && !in_episode && host_uniform(0, 1) < 0.15) begin
      outer_cfg_t cfg = outer_cfg_t'(outer_cfg);
      repeat (1 + $unsigned($random(host_seed)) % OUTER_STEP_SUP) @(posedge clk);
      if (tripped) begin
        tripped <= 1'b0;
      end else begin
        cfg.sag_enter = q_word(host_uniform(0.5, 0.9));
        cfg.sag_exit = q_word(q_value(cfg.sag_enter) + host_uniform(0.02, 0.05));
        outer_cfg <= cfg;
      end
      host_writes++;
    end
  end

  // count supervisor transitions and outer runs per phase
  int unsigned transitions[4] [4];
  int unsigned outer_runs [4];
  sup_state_e  state_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_last <= SUP_NORMAL;
    end else begin
      if (outer_stat.state != state_last) transitions[state_last][outer_stat.state]++;
      state_last <= outer_stat.state;
      if (outer_done) outer_runs[outer_phase]++;
    end
  end

  function automatic string transition_counts();
    string text = "";
    for (int old_state = 0; old_state < 4; old_state++) begin
      for (int new_state = 0; new_state < 4; new_state++) begin
        string name = {state_name(old_state), ">", state_name(new_state)};
        if (old_state == new_state) continue;
        text = {text, $sformatf(" %s %0d", name, transitions[old_state][new_state])};
      end
    end
    return text;
  endfunction

  function automatic string state_name(int state);
    case (state)
      0: return "NORMAL";
      1: return "SAG";
      2: return "RECOVERY";
      default: return "TRIP";
    endcase
  endfunction

  // Check that imb_seq passes the compare set of the request to imb_pwm and
  // counts one tick per apex.
  shadow_t shadow_requested;
  int unsigned apexes;

  always @(posedge clk) begin
    if (!rst_n) begin
      apexes <= 0;
    end else begin
      if (apex) apexes <= apexes + 1;
      if (shadow_req) shadow_requested <= shadow;
      if (shadow_wr && shadow_pwm != shadow_requested)
        error($sformatf(
              "tick %0d: imb_seq loaded %h, requested %h", tick_count, shadow_pwm, shadow_requested
              ));
      if (start && (seq_tick != 32'(apexes) || outer_phase != seq_tick[1:0]))
        error($sformatf(
              "tick %0d: imb_seq tick %0d phase %0d after %0d apexes",
              tick_count,
              seq_tick,
              outer_phase,
              apexes
              ));
    end
  end

  // completion bookkeeping and watchdogs
  longint unsigned clocks;
  longint unsigned clock_limit;
  int unsigned since_start;
  int unsigned seen_sync;
  int unsigned seen_cc;
  int unsigned seen_mod;
  int unsigned seen_req;
  bit tick_open;

  // print the events of each tick with +verbose
  bit verbose;

  always @(posedge clk) begin
    if (verbose && rst_n && (start || apex || sync_done || cc_done || mod_done || shadow_req || shadow_wr
        || overrun_evt || watchdog_evt))
      $display(
          "F+%0d: start %b apex %b done %b%b%b req %b wr %b overrun %b watchdog %b",
          start ? 0 : since_start + 1,
          start,
          apex,
          sync_done,
          cc_done,
          mod_done,
          shadow_req,
          shadow_wr,
          overrun_evt,
          watchdog_evt
      );
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clock_limit != 0 && clocks > clock_limit) fail("cycle watchdog expired");
    // count sequencer events and go on, so the tick log stays complete
    if (rst_n && tick_open) begin
      if (overrun_evt) error($sformatf("imb_seq overrun in tick %0d", tick_count));
      if (watchdog_evt) error($sformatf("imb_seq watchdog in tick %0d", tick_count));
    end
    if (start) begin
      if (tick_open && (seen_sync != 1 || seen_cc != 1 || seen_mod != 1 || seen_req != 1))
        fail($sformatf(
             "tick %0d ended with done %0d %0d %0d, shadow requests %0d",
             tick_count,
             seen_sync,
             seen_cc,
             seen_mod,
             seen_req
             ));
      tick_open <= 1'b1;
      since_start <= 0;
      seen_sync <= 0;
      seen_cc <= 0;
      seen_mod <= 0;
      seen_req <= 0;
    end else if (tick_open) begin
      since_start <= since_start + 1;
      seen_sync <= seen_sync + int'(sync_done);
      seen_cc <= seen_cc + int'(cc_done);
      seen_mod <= seen_mod + int'(mod_done);
      seen_req <= seen_req + int'(shadow_req);
      if (since_start > DONE_TIMEOUT && (seen_sync == 0 || seen_cc == 0 || seen_mod == 0))
        fail($sformatf("tick %0d: a unit did not finish within %0d clocks", tick_count, DONE_TIMEOUT
             ));
    end
  end

  initial begin
    int seed;
    int ticks;
    int percent;
    int length;
    bit gates_on;
    string line;
    real wall_start;
    real wall;
    logic [31:0] r_word;
    logic [31:0] x_word;
    logic [SYNC_BANK_WORDS-1:0][31:0] sync_before;
    logic [CC_BANK_WORDS-1:0][31:0] cc_before;
    logic [MOD_BANK_WORDS-1:0][31:0] mod_before;
    logic [OUTER_BANK_WORDS-1:0][31:0] outer_before;
    logic [OUTER_CFG_WORDS-1:0][31:0] cfg_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 1500;
    if (!$value$plusargs("activity=%d", percent)) percent = 100;
    activity = real'(percent) / 100.0;
    verbose  = $test$plusargs("verbose");
    void'($urandom(seed));
    $display("ctrl_random: seed %0d, %0d ticks, activity %0d %%", seed, ticks, percent);

    // start state
    theta = uniform(-0.05, 0.05);
    freq = 50.0;
    v_pos = 1.0;
    v_neg = 0.0;
    neg_phase = 0.0;
    i_mag = 0.3;
    i_angle = 0.0;
    i_neg = 0.0;
    vp_dc = 1.05;
    vn_dc = 1.05;
    sagging = 0;
    osr = 256;
    for (int ch = 0; ch < N_CH; ch++) ofs_noise[ch] = uniform(-0.01, 0.01);
    sync_bank = SYNC_BANK_RESET;
    shorten_sync_counts();
    cc_bank = CC_BANK_RESET;
    ref_seed = seed;

    // start with a drawn Z_g and REF_STEP
    cut_seed = 1000 + seed;
    impedance_return = 0;
    draw_impedance(r_word, x_word, 0);
    cc_bank[CC_WORD_R_G] = r_word;
    cc_bank[CC_WORD_X_G] = x_word;
    ref_step = cut_uniform(0.02, 0.2);
    impedance_due = 0;
    impedance_alone = 0;
    stretch_due = 0;
    stretch_on = 0;
    stretches_host = 0;
    stretches_outer = 0;
    steps_above = 0;
    steps_below = 0;
    step_back_due = 0;
    mod_bank = MOD_BANK_RESET;
    outer_bank = OUTER_BANK_RESET;
    change_outer_cfg();
    tripped = 1'b0;
    trip_left = 0;
    trip_count = 0;
    in_episode = 0;
    episode_timeouts = 0;
    episode_next = $urandom_range(EP_KINDS - 1);
    redip = 0;
    gates_on = 1'b0;
    t_half = cnt_t'(T_HALF_DEFAULT);
    run = 1'b0;
    start = 1'b0;
    apex = 1'b0;
    tick_count = '0;
    clocks = 0;
    clock_limit = (longint'(ticks) + 64'd8) * (longint'(TICK_CLOCKS) + longint'(TICK_JITTER));
    tick_open = 1'b0;
    limit_frames = 0;
    frame = next_frame();

    // reset
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    u_log.open_log("tick.log");
    wall_start = wall_seconds();

    for (int k = 0; k < ticks; k++) begin
      // apex: banks and half period change here, as at a commit
      apex <= 1'b1;
      sync_before = sync_bank;
      cc_before = cc_bank;
      mod_before = mod_bank;
      outer_before = outer_bank;
      cfg_before = outer_cfg;
      if (k > 0 && disturb(0.01)) change_banks();
      if (k > 8 && chance(0.02)) commit_k_ff();
      if (k > 0 && $dist_uniform(ref_seed, 0, 99) == 0) change_host_refs();
      if (k > 0 && (chance(0.005) || disturb(0.003))) change_outer_bank();
      if (k > 0 && !in_episode && (chance(0.002) || disturb(0.002))) change_outer_cfg();
      if (in_episode) step_episode();
      else if (k > 40 && !tripped && run && outer_stat.state == SUP_NORMAL && chance(0.04)
               && !stretch_on)
        start_episode(episode_e'(episode_next++ % EP_KINDS));
      if (disturb(0.005)) t_half <= cnt_t'($urandom_range(6000, 3200));
      step_prot();

      // infeasible stretches, reference steps and Z_g alone
      step_stretch(k);
      write_ref_step();
      if (k > 40 && !stretch_on && $dist_uniform(cut_seed, 0, 29) == 0) step_reference();
      if (k > 0 && !stretch_on && $dist_uniform(cut_seed, 0, 99) == 0) impedance_due = 1;
      commit_impedance(sync_bank != sync_before || cc_bank != cc_before || mod_bank != mod_before
                       || outer_bank != outer_before || outer_cfg != cfg_before);
      @(posedge clk);
      apex <= 1'b0;
      repeat (APEX_TO_FRAME - 1) @(posedge clk);

      // frame strobe with the run state of this tick
      start <= 1'b1;
      frame <= next_frame();
      // keep the gates off for short spells, so the supervisor runs most of the time
      if (in_episode) gates_on = 1'b1;
      else if (k == 8 || (k > 8 && (gates_on ? disturb(0.005) : chance(0.03))))
        gates_on = ~gates_on;
      if (stretch_on) gates_on = 1'b1;
      run <= gates_on && !tripped;
      tick_count <= 32'(k);
      @(posedge clk);
      start <= 1'b0;
      if (k % 250 == 0) $display("tick %0d of %0d", k, ticks);

      length = TICK_CLOCKS + $urandom_range(TICK_JITTER) - TICK_JITTER / 2;
      repeat (length - APEX_TO_FRAME - 1) @(posedge clk);
    end

    // let the last tick finish
    repeat (TICK_CLOCKS) @(posedge clk);
    if (seen_sync != 1 || seen_cc != 1 || seen_mod != 1 || seen_req != 1)
      fail("last tick did not finish");
    u_log.close_log();

    wall = wall_seconds() - wall_start;
    $display("ticks %0d, shadow loads %0d, latency last %0d max %0d, seq lat_max %0d", u_log.ticks,
             u_log.loads, u_log.latency_last, u_log.latency_max, seq_stat.lat_max);
    $display(
        "imb_seq: overruns %0d, causes late %b sync %b cc %b mod %b, frame lost %b, apex lost %b",
        seq_stat.overrun_count, seq_stat.cause_late, seq_stat.cause_sync, seq_stat.cause_cc,
        seq_stat.cause_mod, seq_stat.frame_lost, seq_stat.apex_lost);
    $display("outer runs per phase: %0d %0d %0d %0d, stage trips %0d", outer_runs[0],
             outer_runs[1], outer_runs[2], outer_runs[3], trip_count);
    $display("k_ff commits %0d", k_ff_commits);
    $display("Z_g commits alone %0d, infeasible stretches on host references %0d, on outer references %0d",
             impedance_alone, stretches_host, stretches_outer);
    $display("ref_step %08x, reference steps above it %0d, below it %0d", q_word(ref_step),
             steps_above, steps_below);
    if (impedance_alone == 0) error("no commit of Z_g alone");
    if (stretches_host == 0 || stretches_outer == 0) error("an infeasible stretch is missing");
    if (steps_above == 0 || steps_below == 0) error("a reference step is missing");
    if (u_log.latency_max > int'(LATENCY_LIMIT))
      error($sformatf("latency %0d clocks, limit %0d", u_log.latency_max, LATENCY_LIMIT));
    $display("host clears and configuration writes inside outer ticks: %0d", host_writes);
    if (host_writes == 0) error("no host write inside an outer tick");
    line = "episodes completed:";
    for (int i = 0; i < EP_KINDS; i++)
    line = {line, $sformatf(" %s %0d,", episode_name(episode_e'(i)), episodes[i])};
    $display("%s timed out %0d", line, episode_timeouts);
    $display("supervisor transitions:%s", transition_counts());
    if (seq_fault) error("imb_seq fault set at the end of the run");
    if (u_log.loads != u_log.ticks)
      error($sformatf("%0d of %0d ticks had no shadow load", u_log.ticks - u_log.loads, u_log.ticks
            ));
    $display("simulated %0d clocks in %.2f s wall, %.0f clocks/s", clocks, wall,
             real'(clocks) / (wall > 0.0 ? wall : 1.0e-9));
    if (error_count != 0) fail($sformatf("%0d errors", error_count));
    $display("TEST PASSED");
    $finish;
  end

endmodule
