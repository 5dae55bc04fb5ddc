// Imabari-PCS converter control fast path
module imb_top
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [ADDR_W-1:0] i_paddr,
    input  logic [      31:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    input  logic [       2:0] i_pprot,
    output logic              o_pready,
    output logic [      31:0] o_prdata,
    output logic              o_pslverr,
    output logic              o_irq,
    output logic              o_sd_clk,
    input  logic              i_sd_clk,
    input  logic [  N_CH-1:0] i_sd_data,
    output logic [N_GATE-1:0] o_gate,
    input  logic [2*N_PH-1:0] i_desat,
    input  logic              i_trip_n,
    output logic              o_trip,
    input  logic              i_sync,
    output logic              o_sync
);

  logic rst_n;

  logic sd_clk_s;
  logic [N_CH-1:0] sd_data_s;
  logic sync_s;
  logic [2*N_PH-1:0] desat_s;
  logic trip_n_s;

  glb_cfg_t glb_cfg;
  glb_stat_t glb_stat;
  seq_cfg_t seq_cfg;
  seq_stat_t seq_stat;
  sdm_cfg_t sdm_cfg;
  sdm_stat_t sdm_stat;
  pwm_cfg_t pwm_cfg;
  pwm_stat_t pwm_stat;
  sync_coef_t sync_coef;
  cc_coef_t cc_coef;
  mod_coef_t mod_coef;
  prot_cfg_t prot_cfg;
  prot_stat_t prot_stat;
  outer_cfg_t outer_cfg;
  outer_stat_t outer_stat;
  outer_coef_t outer_coef;
  evt_t evt;
  rec_cfg_t rec_cfg;
  rec_stat_t rec_stat;
  logic rec_start;
  logic rec_stop;
  logic rec_rd;
  logic [REC_IDX_W-1:0] rec_index;
  logic rec_busy;
  logic [REC_DATA_W-1:0] rec_data;
  logic rec_trigger_evt;
  logic rec_done_evt;
  obs_t rec_obs;

  logic apex;
  logic apex_peak;
  cnt_t to_apex;
  cnt_t carrier;
  cnt_t t_half;
  logic gates_off;
  logic interlock;

  logic bit_push;
  logic [N_CH-1:0] bits;
  logic frame_valid;
  frame_t frame;
  logic [N_CH-1:0] sat;
  logic [N_CH-1:0] stuck;
  logic clk_missing;
  logic ofs_wr;
  logic [3:0] ofs_ch;
  q_t ofs_val;
  sdm_evt_t sdm_evt;

  logic shadow_req;
  shadow_t shadow_ctrl;
  logic shadow_wr;
  shadow_t shadow;
  logic sync_done;
  logic cc_done;
  logic mod_done;
  logic norm_valid;
  q_t [N_CH-1:0] norm;
  sync_flags_t sync_flags;
  logic cmp_sat;
  sync_exp_t sync_exp;
  cc_exp_t cc_exp;
  mod_exp_t mod_exp;
  dc_exp_t dc_exp;
  outer_exp_t outer_exp;
  logic outer_done;
  logic sup_trip_evt;
  logic sup_change_evt;
  obs_t obs;

  logic [31:0] tick;
  logic [1:0] outer_phase;
  logic overrun_evt;
  logic watchdog_evt;
  logic seq_fault;

  logic trip;
  logic gate_block;
  logic tripped;
  logic fault_evt;
  logic clear_refused_evt;
  logic los_evt;
  logic run;

  logic cmp_sat_r;
  logic phase_jump_r;
  logic loss_of_sync_r;
  logic trip_r;
  logic interlock_r;
  logic cut_evt;
  logic cut_ilim_evt;
  logic cut;
  logic cut_ilim;

  // synchronize reset and pins
  imb_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  imb_cdc_sync #(
      .WIDTH(N_CH + 2 + 2 * N_PH + 1)
  ) u_pin_sync (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_d    ({i_sd_data, i_sd_clk, i_sync, i_desat, i_trip_n}),
      .o_q    ({sd_data_s, sd_clk_s, sync_s, desat_s, trip_n_s})
  );

  // registers and host port
  imb_regs u_regs (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_pready   (o_pready),
      .o_prdata   (o_prdata),
      .o_pslverr  (o_pslverr),
      .i_apex     (apex),
      .o_glb_cfg  (glb_cfg),
      .i_glb_stat (glb_stat),
      .o_seq_cfg  (seq_cfg),
      .i_seq_stat (seq_stat),
      .o_sdm_cfg  (sdm_cfg),
      .i_sdm_stat (sdm_stat),
      .o_pwm_cfg  (pwm_cfg),
      .i_pwm_stat (pwm_stat),
      .o_sync_coef(sync_coef),
      .o_cc_coef  (cc_coef),
      .o_mod_coef (mod_coef),
      .o_prot_cfg (prot_cfg),
      .i_prot_stat(prot_stat),
      .o_outer_cfg(outer_cfg),
      .i_outer_stat(outer_stat),
      .o_outer_coef(outer_coef),
      .o_rec_cfg  (rec_cfg),
      .o_rec_start(rec_start),
      .o_rec_stop (rec_stop),
      .i_rec_stat (rec_stat),
      .o_rec_rd   (rec_rd),
      .o_rec_index(rec_index),
      .i_rec_busy (rec_busy),
      .i_rec_data (rec_data),
      .i_ofs_wr   (ofs_wr),
      .i_ofs_ch   (ofs_ch),
      .i_ofs_val  (ofs_val),
      .i_evt      (evt),
      .o_irq      (o_irq)
  );

  // measurement
  imb_sdm u_sdm (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cfg        (sdm_cfg),
      .i_sd_clk_s   (sd_clk_s),
      .i_sd_data_s  (sd_data_s),
      .o_sd_clk     (o_sd_clk),
      .o_bit_push   (bit_push),
      .o_bits       (bits),
      .i_apex       (apex),
      .i_to_apex    (to_apex),
      .o_frame_valid(frame_valid),
      .o_frame      (frame),
      .i_gates_off  (gates_off),
      .i_norm_valid (norm_valid),
      .i_norm       (norm),
      .o_ofs_wr     (ofs_wr),
      .o_ofs_ch     (ofs_ch),
      .o_ofs_val    (ofs_val),
      .o_sat        (sat),
      .o_stuck      (stuck),
      .o_clk_missing(clk_missing),
      .o_stat       (sdm_stat),
      .o_evt        (sdm_evt)
  );

  // tick sequencing
  imb_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_cfg         (seq_cfg),
      .i_apex        (apex),
      .i_frame_valid (frame_valid),
      .i_sync_done   (sync_done),
      .i_cc_done     (cc_done),
      .i_mod_done    (mod_done),
      .i_shadow_req  (shadow_req),
      .i_shadow      (shadow_ctrl),
      .o_shadow_wr   (shadow_wr),
      .o_shadow      (shadow),
      .o_tick        (tick),
      .o_outer_phase (outer_phase),
      .i_clear       (glb_cfg.clear),
      .o_overrun_evt (overrun_evt),
      .o_watchdog_evt(watchdog_evt),
      .o_fault       (seq_fault),
      .o_stat        (seq_stat)
  );

  // control datapath
  imb_ctrl u_ctrl (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_start      (frame_valid),
      .i_frame      (frame),
      .i_run        (run),
      .i_apex       (apex),
      .i_tripped    (tripped),
      .i_outer_phase(outer_phase),
      .i_t_half     (t_half),
      .i_sync_coef  (sync_coef),
      .i_cc_coef    (cc_coef),
      .i_mod_coef   (mod_coef),
      .i_outer_cfg  (outer_cfg),
      .i_outer_coef (outer_coef),
      .o_shadow_req (shadow_req),
      .o_shadow     (shadow_ctrl),
      .o_sync_done  (sync_done),
      .o_cc_done    (cc_done),
      .o_mod_done   (mod_done),
      .o_outer_done (outer_done),
      .o_outer_stat (outer_stat),
      .o_sup_trip_evt(sup_trip_evt),
      .o_sup_change_evt(sup_change_evt),
      .o_obs        (obs),
      .o_norm_valid (norm_valid),
      .o_norm       (norm),
      .o_sync_flags (sync_flags),
      .o_cmp_sat    (cmp_sat),
      .o_sync_exp   (sync_exp),
      .o_cc_exp     (cc_exp),
      .o_mod_exp    (mod_exp),
      .o_dc_exp     (dc_exp),
      .o_outer_exp  (outer_exp)
  );

  // PWM and gate stage
  imb_pwm u_pwm (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_cfg      (pwm_cfg),
      .i_gate_en  (glb_cfg.gate_en),
      .i_trip     (gate_block),
      .i_clear    (glb_cfg.clear),
      .i_shadow_wr(shadow_wr),
      .i_shadow   (shadow),
      .i_sync_s   (sync_s),
      .o_sync     (o_sync),
      .o_gate     (o_gate),
      .o_apex     (apex),
      .o_apex_peak(apex_peak),
      .o_to_apex  (to_apex),
      .o_carrier  (carrier),
      .o_t_half   (t_half),
      .o_gates_off(gates_off),
      .o_interlock(interlock),
      .o_stat     (pwm_stat)
  );

  // raise loss of sync as a fault whether or not the gates run
  assign los_evt = sync_flags.loss_of_sync && !loss_of_sync_r;

  // protection and fault latch
  imb_prot u_prot (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_cfg              (prot_cfg),
      .o_stat             (prot_stat),
      .i_bit_push         (bit_push),
      .i_bits             (bits),
      .i_gate             (o_gate),
      .i_desat_s          (desat_s),
      .i_trip_n_s         (trip_n_s),
      .i_run              (run),
      .i_sd_clk_missing   (clk_missing),
      .i_stuck            (stuck),
      .i_sat              (sat),
      .i_interlock        (interlock),
      .i_overrun_evt      (overrun_evt),
      .i_watchdog_evt     (watchdog_evt),
      .i_los_evt          (los_evt),
      .i_sup_trip_evt     (sup_trip_evt),
      .i_host_trip        (glb_cfg.host_trip),
      .i_clear            (glb_cfg.clear),
      .o_trip             (o_trip),
      .o_gate_block       (gate_block),
      .o_tripped          (tripped),
      .o_fault_evt        (fault_evt),
      .o_clear_refused_evt(clear_refused_evt)
  );

  assign trip = tripped;
  assign run = glb_cfg.gate_en && !gate_block;

  // turn level flags into status events
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cmp_sat_r <= 1'b0;
      phase_jump_r <= 1'b0;
      loss_of_sync_r <= 1'b0;
      trip_r <= 1'b0;
      interlock_r <= 1'b0;
    end else begin
      cmp_sat_r <= cmp_sat;
      phase_jump_r <= sync_flags.phase_jump;
      loss_of_sync_r <= sync_flags.loss_of_sync;
      trip_r <= trip;
      interlock_r <= interlock;
    end
  end

  // turn the cut of the feasible reference into status
  imb_regs_cut u_cut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_cut_valid   (cc_exp.cut_valid),
      .i_cut_d_act   (cc_exp.cut_d_act),
      .i_cut_q_act   (cc_exp.cut_q_act),
      .i_cut_ilim    (cc_exp.cut_ilim),
      .o_cut_evt     (cut_evt),
      .o_cut_ilim_evt(cut_ilim_evt),
      .o_cut         (cut),
      .o_cut_ilim    (cut_ilim)
  );

  always_comb begin
    evt = '0;
    evt.sdm_sat = sdm_evt.sat;
    evt.sdm_stuck = sdm_evt.stuck;
    evt.sd_clk_missing = sdm_evt.clk_missing;
    evt.offset_done = sdm_evt.ofs_done;
    evt.frame_drop = sdm_evt.frame_drop;
    evt.offset_abort = sdm_evt.ofs_abort;
    evt.norm_err = sdm_evt.norm_err;
    evt.interlock = interlock && !interlock_r;
    evt.cmp_sat = cmp_sat && !cmp_sat_r;
    evt.overrun = overrun_evt;
    evt.watchdog = watchdog_evt;
    evt.phase_jump = sync_flags.phase_jump && !phase_jump_r;
    evt.loss_of_sync = sync_flags.loss_of_sync && !loss_of_sync_r;
    evt.trip = trip && !trip_r;
    evt.fault = fault_evt;
    evt.clear_refused = clear_refused_evt;
    evt.sup_trip = sup_trip_evt;
    evt.sup_change = sup_change_evt;
    evt.rec_trigger = rec_trigger_evt;
    evt.rec_done = rec_done_evt;
    evt.cut = cut_evt;
    evt.cut_ilim = cut_ilim_evt;
  end

  // add the fault state to the recorded state word
  always_comb begin
    rec_obs = obs;
    rec_obs[OBS_STATE][16+:$bits(fault_e)] = prot_stat.first;
    rec_obs[OBS_STATE][24] = trip;
  end

  // fault recorder
  imb_rec u_rec (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cfg        (rec_cfg),
      .i_start      (rec_start),
      .i_stop       (rec_stop),
      .i_apex       (apex),
      .i_fault_evt  (fault_evt),
      .i_sup_state  (outer_stat.state),
      .i_obs        (rec_obs),
      .i_rd         (rec_rd),
      .i_rd_index   (rec_index),
      .o_busy       (rec_busy),
      .o_rd_data    (rec_data),
      .o_stat       (rec_stat),
      .o_trigger_evt(rec_trigger_evt),
      .o_done_evt   (rec_done_evt)
  );

  // gather chip state
  always_comb begin
    glb_stat = '0;
    glb_stat.locked = sync_flags.locked;
    glb_stat.run = run;
    glb_stat.gates_off = gates_off;
    glb_stat.tripped = trip;
    glb_stat.first_fault = prot_stat.first;
    glb_stat.sup_state = outer_stat.state;
    glb_stat.cut = cut;
    glb_stat.cut_ilim = cut_ilim;
  end

  // Fault pins and flags wait for imb_prot, the rest are observation only
  logic unused;
  assign unused = ^{
    seq_fault,
    apex_peak,
    outer_done,
    outer_exp,
    dc_exp,
    carrier,
    tick,
    sync_exp,
    cc_exp,
    mod_exp,
    sync_flags.freq_clamp,
    glb_cfg.commit,
    glb_cfg.reserved
  };

endmodule
