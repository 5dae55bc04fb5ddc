// Control datapath
module imb_ctrl
  import imb_pkg::*;
  import imb_sched_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  frame_t                 i_frame,
    input  logic                   i_run,
    input  logic                   i_apex,
    input  logic                   i_tripped,
    input  logic        [     1:0] i_outer_phase,
    input  cnt_t                   i_t_half,
    input  sync_coef_t             i_sync_coef,
    input  cc_coef_t               i_cc_coef,
    input  mod_coef_t              i_mod_coef,
    input  outer_cfg_t             i_outer_cfg,
    input  outer_coef_t            i_outer_coef,
    output logic                   o_shadow_req,
    output shadow_t                o_shadow,
    output logic                   o_sync_done,
    output logic                   o_cc_done,
    output logic                   o_mod_done,
    output logic                   o_outer_done,
    output outer_stat_t            o_outer_stat,
    output logic                   o_sup_trip_evt,
    output logic                   o_sup_change_evt,
    output obs_t                   o_obs,
    output logic                   o_norm_valid,
    output q_t          [N_CH-1:0] o_norm,
    output sync_flags_t            o_sync_flags,
    output logic                   o_cmp_sat,
    output sync_exp_t              o_sync_exp,
    output cc_exp_t                o_cc_exp,
    output mod_exp_t               o_mod_exp,
    output dc_exp_t                o_dc_exp,
    output outer_exp_t             o_outer_exp
);

  // CORDIC clients
  logic                sync_cordic_req;
  cordic_mode_e        sync_cordic_mode;
  q_t                  sync_cordic_x;
  q_t                  sync_cordic_y;
  q_t                  sync_cordic_z;
  logic                mod_cordic_req;
  cordic_mode_e        mod_cordic_mode;
  q_t                  mod_cordic_x;
  q_t                  mod_cordic_y;
  q_t                  mod_cordic_z;

  // CORDIC results
  logic                cordic_valid;
  cordic_owner_e       cordic_owner;
  q_t                  cordic_x;
  q_t                  cordic_y;
  q_t                  cordic_z;

  q_t                  sync_theta;

  // Linear range of this tick for the cut of imb_cc
  q_t                  mod_vlim;
  logic                mod_vlim_valid;

  // Normalised channels per unit
  q_t            [2:0] norm_from_sync;
  q_t                  norm_spare_from_sync;
  q_t            [5:0] norm_from_cc;
  q_t            [1:0] norm_from_mod;

  // Units
  imb_sync u_sync (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_frame       (i_frame),
      .i_run         (i_run),
      .i_coef        (i_sync_coef),
      .o_cordic_req  (sync_cordic_req),
      .o_cordic_mode (sync_cordic_mode),
      .o_cordic_x    (sync_cordic_x),
      .o_cordic_y    (sync_cordic_y),
      .o_cordic_z    (sync_cordic_z),
      .i_cordic_valid(cordic_valid && cordic_owner == OWN_SYNC),
      .i_cordic_owner(cordic_owner),
      .i_cordic_x    (cordic_x),
      .i_cordic_y    (cordic_y),
      .i_cordic_z    (cordic_z),
      .o_exp         (o_sync_exp),
      .o_flags       (o_sync_flags),
      .o_norm        (norm_from_sync),
      .o_norm_spare  (norm_spare_from_sync),
      .o_theta       (sync_theta),
      .o_done        (o_sync_done)
  );

  imb_cc u_cc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_apex      (i_apex),
      .i_frame     (i_frame),
      .i_run       (i_run),
      .i_coef      (i_cc_coef),
      .i_sync_exp  (o_sync_exp),
      .i_mod_exp   (o_mod_exp),
      .i_outer_exp (o_outer_exp),
      .i_host_ref  (i_outer_cfg.host_ref),
      .i_vlim      (mod_vlim),
      .i_vlim_valid(mod_vlim_valid),
      .i_imax      (i_outer_coef.imax),
      .o_exp       (o_cc_exp),
      .o_norm      (norm_from_cc),
      .o_done      (o_cc_done)
  );

  imb_mod u_mod (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_frame       (i_frame),
      .i_run         (i_run),
      .i_t_half      (i_t_half),
      .i_coef        (i_mod_coef),
      .i_sync_exp    (o_sync_exp),
      .i_cc_exp      (o_cc_exp),
      .o_cordic_req  (mod_cordic_req),
      .o_cordic_mode (mod_cordic_mode),
      .o_cordic_x    (mod_cordic_x),
      .o_cordic_y    (mod_cordic_y),
      .o_cordic_z    (mod_cordic_z),
      .i_cordic_valid(cordic_valid && cordic_owner == OWN_MOD),
      .i_cordic_owner(cordic_owner),
      .i_cordic_x    (cordic_x),
      .i_cordic_y    (cordic_y),
      .i_cordic_z    (cordic_z),
      .o_exp         (o_mod_exp),
      .o_dc_exp      (o_dc_exp),
      .o_vlim        (mod_vlim),
      .o_vlim_valid  (mod_vlim_valid),
      .o_shadow_req  (o_shadow_req),
      .o_shadow      (o_shadow),
      .o_cmp_sat     (o_cmp_sat),
      .o_norm        (norm_from_mod),
      .o_done        (o_mod_done)
  );

  imb_outer u_outer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_apex          (i_apex),
      .i_outer_phase   (i_outer_phase),
      .i_run           (i_run),
      .i_tripped       (i_tripped),
      .i_cfg           (i_outer_cfg),
      .i_coef          (i_outer_coef),
      .i_sync_exp      (o_sync_exp),
      .i_cc_exp        (o_cc_exp),
      .i_dc_exp        (o_dc_exp),
      .i_cc_done       (o_cc_done),
      .o_exp           (o_outer_exp),
      .o_stat          (o_outer_stat),
      .o_sup_trip_evt  (o_sup_trip_evt),
      .o_sup_change_evt(o_sup_change_evt),
      .o_done          (o_outer_done)
  );

  // Merge the two CORDIC clients
  // Only the owner of the current slot raises a request, so the operands
  // follow whichever client is asking.
  logic          cordic_req;
  cordic_owner_e cordic_req_owner;
  cordic_mode_e  cordic_mode;
  q_t            cordic_in_x;
  q_t            cordic_in_y;
  q_t            cordic_in_z;

  always_comb begin
    cordic_req = sync_cordic_req || mod_cordic_req;
    if (sync_cordic_req) begin
      cordic_req_owner = OWN_SYNC;
      cordic_mode = sync_cordic_mode;
      cordic_in_x = sync_cordic_x;
      cordic_in_y = sync_cordic_y;
      cordic_in_z = sync_cordic_z;
    end else begin
      cordic_req_owner = mod_cordic_req ? OWN_MOD : OWN_NONE;
      cordic_mode = mod_cordic_mode;
      cordic_in_x = mod_cordic_x;
      cordic_in_y = mod_cordic_y;
      cordic_in_z = mod_cordic_z;
    end
  end

  imb_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_req  (cordic_req),
      .i_owner(cordic_req_owner),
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

  // Collect normalised channels
  always_comb begin
    o_norm[CH_VC:CH_VA] = norm_from_sync;
    o_norm[CH_ICC:CH_IGA] = norm_from_cc;
    o_norm[CH_VN:CH_VP] = norm_from_mod;
    o_norm[CH_SPARE] = norm_spare_from_sync;
  end

  // Gather the recorder observation points
  // Compare values are placed so that recorder bits 27:12 hold the count.
  always_comb begin
    o_obs = '0;
    for (int ch = 0; ch < int'(N_CH); ch++) begin
      o_obs[OBS_CH_FIRST+ch] = o_norm[ch];
    end
    o_obs[OBS_OMEGA] = o_sync_exp.omega_cur;
    o_obs[OBS_VP_MAG] = o_sync_exp.vp_mag;
    o_obs[OBS_VN_MAG] = o_sync_exp.vn_mag;
    o_obs[OBS_ID_P] = o_cc_exp.id_p;
    o_obs[OBS_IQ_P] = o_cc_exp.iq_p;
    o_obs[OBS_ID_N] = o_cc_exp.id_n;
    o_obs[OBS_IQ_N] = o_cc_exp.iq_n;
    o_obs[OBS_VREF_PD] = o_cc_exp.vref_pd;
    o_obs[OBS_VREF_PQ] = o_cc_exp.vref_pq;
    o_obs[OBS_VREF_ND] = o_cc_exp.vref_nd;
    o_obs[OBS_VREF_NQ] = o_cc_exp.vref_nq;
    o_obs[OBS_CMP_A] = {4'd0, o_shadow.cmp[0], 12'd0};
    o_obs[OBS_CMP_B] = {4'd0, o_shadow.cmp[1], 12'd0};
    o_obs[OBS_CMP_C] = {4'd0, o_shadow.cmp[2], 12'd0};
    o_obs[OBS_THETA] = sync_theta;
    o_obs[OBS_STATE] = {
      4'd0,
      o_cc_exp.cut_ilim,
      o_cc_exp.cut_q_act,
      o_cc_exp.cut_d_act,
      11'd0,
      o_outer_stat.state,
      12'd0
    };
    o_obs[OBS_CUT_D] = o_cc_exp.cut_d;
    o_obs[OBS_CUT_Q] = o_cc_exp.cut_q;
  end

  // Mark the tick once all three units are done
  // Every unit has written its normalised channels by then, and nothing
  // overwrites them before the next frame strobe.
  logic [2:0] done_seen_r;
  logic [2:0] done_seen;
  logic       norm_valid_r;

  always_comb begin
    done_seen = done_seen_r | {o_mod_done, o_cc_done, o_sync_done};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_seen_r  <= '0;
      norm_valid_r <= 1'b0;
    end else if (i_start) begin
      done_seen_r  <= '0;
      norm_valid_r <= 1'b0;
    end else begin
      done_seen_r  <= done_seen;
      norm_valid_r <= (&done_seen) && !(&done_seen_r);
    end
  end

  assign o_norm_valid = norm_valid_r;

`ifndef SYNTHESIS
  // One CORDIC client at a time
  a_one_cordic_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sync_cordic_req && mod_cordic_req))
  else $error("imb_ctrl: sync and mod request the CORDIC in the same clock");

  // Results return to the unit that asked
  a_cordic_result_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cordic_valid |-> cordic_owner == OWN_SYNC || cordic_owner == OWN_MOD)
  else $error("imb_ctrl: CORDIC result without an owner");

  // Each unit finishes once per tick
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(|(done_seen_r & {o_mod_done, o_cc_done, o_sync_done})))
  else $error("imb_ctrl: a unit finished twice in one tick");

  // Count clocks from the frame strobe
  step_idx_t since_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_start_r <= '1;
    end else if (i_start) begin
      since_start_r <= step_idx_t'(1);
    end else if (since_start_r != '1) begin
      since_start_r <= since_start_r + 1'b1;
    end
  end

  // imb_sync keeps another value in the register of the spare channel until
  // its step SYNC_STEP_NORM_SPARE, so an apex before that write would not
  // record channel 11 of the frame.
  a_apex_after_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apex |-> since_start_r > step_idx_t'(SYNC_STEP_NORM_SPARE + 3))
  else $error("imb_ctrl: apex before imb_sync normalised the spare channel of the frame");
`endif

endmodule
