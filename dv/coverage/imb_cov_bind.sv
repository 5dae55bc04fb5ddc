// Cover point binds

bind imb_outer_sup imb_cov_sup u_cov_sup (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_normal_to_sag     (i_eval && state_r == SUP_NORMAL && state_nxt == SUP_SAG),
    .i_sag_to_recovery   (i_eval && state_r == SUP_SAG && state_nxt == SUP_RECOVERY),
    .i_recovery_to_normal(i_eval && state_r == SUP_RECOVERY && state_nxt == SUP_NORMAL),
    .i_recovery_to_sag   (i_eval && state_r == SUP_RECOVERY && state_nxt == SUP_SAG),
    .i_to_trip           (i_eval && state_r != SUP_TRIP && state_nxt == SUP_TRIP),
    .i_trip_to_normal    (i_eval && state_r == SUP_TRIP && state_nxt == SUP_NORMAL)
);

bind imb_prot imb_cov_prot u_cov_prot (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_first_interlock    (keep == '0 && take_first == FLT_INTERLOCK),
    .i_first_desat        (keep == '0 && take_first == FLT_DESAT),
    .i_first_oc           (keep == '0 && take_first == FLT_OC),
    .i_first_dc_ov        (keep == '0 && take_first == FLT_DC_OV),
    .i_first_trip_in      (keep == '0 && take_first == FLT_TRIP_IN),
    .i_first_sd_clk       (keep == '0 && take_first == FLT_SD_CLK),
    .i_first_stuck        (keep == '0 && take_first == FLT_STUCK),
    .i_first_sat          (keep == '0 && take_first == FLT_SAT),
    .i_first_dc_uv        (keep == '0 && take_first == FLT_DC_UV),
    .i_first_overrun      (keep == '0 && take_first == FLT_OVERRUN),
    .i_first_watchdog     (keep == '0 && take_first == FLT_WATCHDOG),
    .i_first_los          (keep == '0 && take_first == FLT_LOS),
    .i_first_supervisor   (keep == '0 && take_first == FLT_SUPERVISOR),
    .i_first_host         (keep == '0 && take_first == FLT_HOST),
    .i_clear_refused      (i_clear && refuse),
    .i_clear_and_event    (clear_ok && (active & ~(REFUSE | PASS_LEVEL)) != '0),
    .i_clear_and_host_trip(i_clear && i_host_trip),
    .i_clear_pass_level   (clear_ok && (active & PASS_LEVEL) != '0)
);

bind imb_sdm imb_cov_sdm #(
    .OSR_W  ($bits(o_frame.norm.osr)),
    .OSR_MIN(SDM_OSR_MIN),
    .OSR_MAX(SDM_OSR_MAX)
) u_cov_sdm (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_frame_valid(o_frame_valid),
    .i_osr        (o_frame.norm.osr)
);

bind imb_regs imb_cov_regs u_cov_regs (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_access            (i_psel && i_penable),
    .i_bank_locked       (u_apb.sample && !i_penable && i_pwrite && bank >= SYNC_BANK
        && !u_apb.active && pending_nxt),
    .i_bank_locked_apex  (complete && i_pwrite && u_apb.err_r && bank >= SYNC_BANK
        && !u_apb.active && copy),
    .i_commit_merged     (u_status.commit_req && pending && !i_apex),
    .i_commit_merged_apex(u_status.commit_req && copy),
    .i_norm_write_apex   (wr && region == SDM_REGION && 32'(region_word) == SDM_NORM_WORD && i_apex),
    .i_status_event_clear(status_wr && (i_pwdata & strb_mask & status & u_status.evt_in) != '0),
    .i_status_read_event (complete && !i_pwrite && region == GLB_REGION
        && 32'(region_word) == GLB_STATUS_WORD && (u_status.evt_in & ~status) != '0),
    .i_rec_read_wait     (u_apb.rec_req && i_rec_busy),
    .i_lat_limit_clamp   (wr && region == SEQ_REGION && 32'(region_word) < SEQ_CFG_WORDS
        && seq_clamped != seq_cfg_t'(seq_merged))
);

bind imb_regs_bank imb_cov_bank u_cov_bank (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ofs_host_word(i_wr && i_ofs_wr && i_word == i_ofs_word),
    .i_ofs_copy     (i_ofs_wr && i_copy)
);

bind imb_rec imb_cov_rec u_cov_rec (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_idle           (state_r == REC_IDLE),
    .i_armed          (state_r == REC_ARMED),
    .i_triggered      (state_r == REC_TRIGGERED),
    .i_done           (state_r == REC_DONE),
    .i_start          (i_cfg.arm && i_start && state_r == REC_IDLE),
    .i_restart        (i_cfg.arm && i_start && state_r == REC_DONE),
    .i_trigger        (trig_record),
    .i_last           (last_record),
    .i_disarm         (!i_cfg.arm && recording),
    .i_trig_fault     (state_r == REC_ARMED && i_cfg.trig_fault && i_fault_evt),
    .i_trig_supervisor(state_r == REC_ARMED && i_cfg.trig_supervisor && leave_normal),
    .i_trig_host      (state_r == REC_ARMED && i_cfg.trig_host && i_cfg.trigger),
    .i_trig_on_write  (trig_now && write),
    .i_trig_early     (trig_record && !wrapped_r && next_r < i_cfg.pre),
    .i_trig_wrapped   (trig_record && wrapped_r),
    .i_trig_disarm    (!i_cfg.arm && (trig_now || trig_seen_r) && write),
    .i_start_busy     (i_start && recording),
    .i_trigger_idle   (i_cfg.trigger && state_r == REC_IDLE)
);

bind imb_pwm imb_cov_pwm u_cov_pwm (
    .i_clk            (i_clk),
    .i_rst_n          (unit_rst_n),
    .i_shadow_wr      (i_shadow_wr),
    .i_apex           (apex),
    .i_clear_forbidden(i_clear && u_lock.bad != '0)
);

bind imb_top imb_cov_top u_cov_top (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_apex      (apex),
    .i_commit_req(u_regs.u_status.commit_req),
    .i_copy      (u_regs.copy),
    .i_trip_evt  (evt.trip),
    .i_tripped   (tripped)
);

bind imb_ctrl imb_cov_ctrl u_cov_ctrl (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_apex      (i_apex),
    .i_start     (i_start),
    .i_cc_done   (o_cc_done),
    .i_mod_done  (o_mod_done),
    .i_outer_done(o_outer_done),
    .i_cc_bank   (i_cc_coef),
    .i_outer_coef(i_outer_coef),
    .i_cc_exp    (o_cc_exp),
    .i_mod_exp   (o_mod_exp),
    .i_outer_exp (o_outer_exp)
);
