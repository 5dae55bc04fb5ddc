// Sigma-delta measurement unit
module imb_sdm
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // reserved configuration bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdm_cfg_t             i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_sd_clk_s,
    input  logic      [N_CH-1:0] i_sd_data_s,
    output logic                 o_sd_clk,
    input  logic                 i_apex,
    input  cnt_t                 i_to_apex,
    output logic                 o_bit_push,
    output logic      [N_CH-1:0] o_bits,
    output logic                 o_frame_valid,
    output frame_t               o_frame,
    input  logic                 i_gates_off,
    input  logic                 i_norm_valid,
    input  q_t        [N_CH-1:0] i_norm,
    output logic                 o_ofs_wr,
    output logic      [     3:0] o_ofs_ch,
    output q_t                   o_ofs_val,
    output logic      [N_CH-1:0] o_sat,
    output logic      [N_CH-1:0] o_stuck,
    output logic                 o_clk_missing,
    output sdm_stat_t            o_stat,
    output sdm_evt_t             o_evt
);

  // F follows the apex by 6R clocks plus this margin for the last bit
  localparam int unsigned F_MARGIN = 16;
  localparam int unsigned FCNT_W = 12;
  localparam int unsigned LEVEL_STEPS = SDM_LEVEL_W;
  localparam int unsigned LC_W = 5;
  localparam logic [LC_W-1:0] LC_CMP_FIRST = LC_W'(LEVEL_STEPS + 1);
  localparam logic [LC_W-1:0] LC_CMP_LAST = LC_W'(LEVEL_STEPS + N_CH);
  localparam int unsigned THR_W = RAW_W + SDM_LEVEL_W;

  // capture to decimator
  logic cap_push;
  logic [N_CH-1:0] cap_bits;
  logic cap_first;
  logic cap_ok;
  norm_t cap_norm;
  logic cap_norm_err;
  logic cap_norm_rej;
  logic clk_missing;

  assign o_bit_push = cap_push;
  assign o_bits = cap_bits;

  // decimator results
  raw_t [N_CH-1:0] dec_acc;
  logic [RAW_W-1:0] dec_cube;
  norm_t dec_win_norm;
  logic dec_start;
  logic dec_done;
  logic dec_lost;
  logic [N_CH-1:0] dec_sat_run;
  logic [N_CH-1:0] dec_stuck;
  logic dec_sat_evt;
  logic dec_stuck_evt;

  // auto offset status
  logic ofs_busy;
  logic ofs_done;
  logic ofs_abort;
  logic [15:0] ofs_samples;
  logic ofs_done_evt;
  logic ofs_abort_evt;

  // frame timing
  logic pend_r;
  logic seen_r;
  logic ready_r;
  logic frun_r;
  logic [FCNT_W-1:0] fcnt_r;
  logic frame_valid_r;
  raw_t [N_CH-1:0] frame_raw_r;
  norm_t frame_norm_r;
  logic [15:0] frame_count_r;
  logic [15:0] drop_count_r;

  // level check
  logic [LC_W-1:0] lc_r;
  logic [SDM_LEVEL_W-1:0] level_lat_r;
  logic [THR_W-1:0] thr_r;
  logic [N_CH-1:0] sat_level_r;

  logic clk_missing_r;
  sdm_evt_t evt_r;

  logic fire;
  logic frame_drop;
  logic [FCNT_W-1:0] fcnt_load;
  logic [3:0] lc_ch;
  logic [SDM_LEVEL_W-1:0] level_bit_mask;
  logic signed [RAW_W:0] cmp_raw;
  logic signed [RAW_W:0] cmp_thr;
  logic level_hit;
  logic level_evt;

  imb_sdm_capture u_capture (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_norm       (i_cfg.norm),
      .i_sd_clk_s   (i_sd_clk_s),
      .i_sd_data_s  (i_sd_data_s),
      .i_apex       (i_apex),
      .i_to_apex    (i_to_apex),
      .o_sd_clk     (o_sd_clk),
      .o_push       (cap_push),
      .o_bits       (cap_bits),
      .o_first      (cap_first),
      .o_ok         (cap_ok),
      .o_norm       (cap_norm),
      .o_norm_err   (cap_norm_err),
      .o_norm_rej   (cap_norm_rej),
      .o_clk_missing(clk_missing)
  );

  imb_sdm_dec u_dec (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (cap_push),
      .i_bits       (cap_bits),
      .i_first      (cap_first),
      .i_ok         (cap_ok),
      .i_norm       (cap_norm),
      .i_abort      (clk_missing),
      .i_sat_run    (i_cfg.sat_run),
      .i_stuck_limit(i_cfg.stuck_limit),
      .o_acc        (dec_acc),
      .o_cube       (dec_cube),
      .o_win_norm   (dec_win_norm),
      .o_start      (dec_start),
      .o_done       (dec_done),
      .o_lost       (dec_lost),
      .o_sat_run    (dec_sat_run),
      .o_stuck      (dec_stuck),
      .o_sat_evt    (dec_sat_evt),
      .o_stuck_evt  (dec_stuck_evt)
  );

  imb_sdm_ofs u_ofs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_cfg.ofs_start),
      .i_ch        (i_cfg.ofs_ch),
      .i_n         (i_cfg.ofs_n),
      .i_gates_off (i_gates_off),
      .i_norm_valid(i_norm_valid),
      .i_norm      (i_norm),
      .o_ofs_wr    (o_ofs_wr),
      .o_ofs_ch    (o_ofs_ch),
      .o_ofs_val   (o_ofs_val),
      .o_busy      (ofs_busy),
      .o_done      (ofs_done),
      .o_abort     (ofs_abort),
      .o_samples   (ofs_samples),
      .o_done_evt  (ofs_done_evt),
      .o_abort_evt (ofs_abort_evt)
  );

  // time the frame strobe from the apex
  assign fcnt_load = (FCNT_W'(dec_win_norm.osr) << 2) + (FCNT_W'(dec_win_norm.osr) << 1) +
      FCNT_W'(F_MARGIN - 2);
  assign fire = frun_r && (fcnt_r == '0);
  assign frame_drop = (i_apex && !pend_r && seen_r) || (fire && !ready_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
      seen_r <= 1'b0;
      ready_r <= 1'b0;
      frun_r <= 1'b0;
      fcnt_r <= '0;
      frame_valid_r <= 1'b0;
    end else begin
      if (i_apex) begin
        pend_r <= 1'b0;
        seen_r <= 1'b1;
      end else if (dec_start) begin
        pend_r <= 1'b1;
      end

      if (dec_start || fire) begin
        ready_r <= 1'b0;
      end else if (dec_done) begin
        ready_r <= 1'b1;
      end

      if (i_apex && pend_r) begin
        frun_r <= 1'b1;
        fcnt_r <= fcnt_load;
      end else if (fire) begin
        frun_r <= 1'b0;
      end else if (frun_r) begin
        fcnt_r <= fcnt_r - 1'b1;
      end

      frame_valid_r <= fire && ready_r;
    end
  end

  // hold the frame for the whole tick
  always_ff @(posedge i_clk) begin
    if (fire && ready_r) begin
      frame_raw_r  <= dec_acc;
      frame_norm_r <= dec_win_norm;
    end
  end

  assign o_frame_valid = frame_valid_r;
  assign o_frame = '{raw: frame_raw_r, norm: frame_norm_r};

  // count frames and drops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_count_r <= '0;
      drop_count_r  <= '0;
    end else begin
      if (frame_valid_r) begin
        frame_count_r <= frame_count_r + 1'b1;
      end
      if (frame_drop) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
    end
  end

  // scale full scale by the level, then compare one channel per clock
  assign lc_ch = 4'(lc_r - LC_CMP_FIRST);
  assign level_bit_mask = SDM_LEVEL_W'(1) << (LC_W'(LEVEL_STEPS) - lc_r);
  assign cmp_raw = (RAW_W + 1)'(frame_raw_r[lc_ch]);
  assign cmp_thr = (RAW_W + 1)'(thr_r[THR_W-1:SDM_LEVEL_W]);
  assign level_hit = (level_lat_r != '0) && ((cmp_raw > cmp_thr) || (cmp_raw < -cmp_thr));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lc_r <= '0;
      level_lat_r <= '0;
      thr_r <= '0;
      sat_level_r <= '0;
    end else if (frame_valid_r) begin
      lc_r <= LC_W'(1);
      level_lat_r <= i_cfg.sat_level;
      thr_r <= '0;
    end else if (lc_r != '0) begin
      lc_r <= (lc_r == LC_CMP_LAST) ? '0 : lc_r + 1'b1;
      if (lc_r < LC_CMP_FIRST) begin
        thr_r <= (thr_r << 1) + (((level_lat_r & level_bit_mask) != '0) ? THR_W'(dec_cube) : '0);
      end else begin
        sat_level_r[lc_ch] <= level_hit;
      end
    end
  end

  assign level_evt = (lc_r >= LC_CMP_FIRST) && level_hit && !sat_level_r[lc_ch];

  // flag outputs
  assign o_sat = dec_sat_run | sat_level_r;
  assign o_stuck = dec_stuck;
  assign o_clk_missing = clk_missing;

  // status events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clk_missing_r <= 1'b0;
      evt_r <= '0;
    end else begin
      clk_missing_r <= clk_missing;
      evt_r <= '{
          norm_err: cap_norm_rej,
          ofs_abort: ofs_abort_evt,
          ofs_done: ofs_done_evt,
          frame_drop: frame_drop,
          clk_missing: clk_missing && !clk_missing_r,
          stuck: dec_stuck_evt,
          sat: dec_sat_evt || level_evt
      };
    end
  end

  assign o_evt = evt_r;

  always_comb begin
    o_stat = '0;
    o_stat.sat = o_sat;
    o_stat.stuck = dec_stuck;
    o_stat.clk_missing = clk_missing;
    o_stat.norm_err = cap_norm_err;
    o_stat.sat_run = dec_sat_run;
    o_stat.sat_level = sat_level_r;
    o_stat.ofs_busy = ofs_busy;
    o_stat.ofs_done = ofs_done;
    o_stat.ofs_abort = ofs_abort;
    o_stat.ofs_ch = o_ofs_ch;
    o_stat.ofs_samples = ofs_samples;
    o_stat.ofs_val = o_ofs_val;
    o_stat.frame_count = frame_count_r;
    o_stat.drop_count = drop_count_r;
  end

`ifndef SYNTHESIS
  // windows never overlap the previous strobe
  property p_apex_after_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) i_apex |-> !frun_r;
  endproperty
  a_apex_after_strobe :
  assert property (p_apex_after_strobe);

  property p_strobe_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_frame_valid |=> !o_frame_valid;
  endproperty
  a_strobe_pulse :
  assert property (p_strobe_pulse);

  // the level check ends before the next strobe
  property p_level_done;
    @(posedge i_clk) disable iff (!i_rst_n) o_frame_valid |-> (lc_r == '0);
  endproperty
  a_level_done :
  assert property (p_level_done);

  property p_frame_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_frame_valid |-> (o_frame.norm.osr >= OSR_W'(SDM_OSR_MIN))
        && (o_frame.norm.osr <= OSR_W'(SDM_OSR_MAX));
  endproperty
  a_frame_range :
  assert property (p_frame_range);

  // count in one clocked block, as the bound cover points do
  // verilator coverage_off
  always @(posedge i_clk) begin
    c_lost : cover (i_rst_n && $sampled(dec_lost));
  end
  // verilator coverage_on
`endif

endmodule
