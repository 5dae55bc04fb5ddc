// Protection and gate stage joined as in imb_top
module imb_prot_pair
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  prot_cfg_t              i_prot_cfg,
    input  pwm_cfg_t               i_pwm_cfg,
    input  logic                   i_bit_push,
    input  logic      [  N_CH-1:0] i_bits,
    input  logic      [2*N_PH-1:0] i_desat_s,
    input  logic                   i_trip_n_s,
    input  logic                   i_gate_en,
    input  logic                   i_sd_clk_missing,
    input  logic      [  N_CH-1:0] i_stuck,
    input  logic      [  N_CH-1:0] i_sat,
    input  logic                   i_overrun_evt,
    input  logic                   i_watchdog_evt,
    input  logic                   i_los_evt,
    input  logic                   i_sup_trip_evt,
    input  logic                   i_host_trip,
    input  logic                   i_clear,
    input  logic                   i_shadow_wr,
    input  shadow_t                i_shadow,
    input  logic                   i_sync_s,
    output logic      [N_GATE-1:0] o_gate,
    output logic                   o_trip
);

  logic gate_block;
  logic interlock;
  logic run;

  prot_stat_t prot_stat;
  pwm_stat_t pwm_stat;
  logic tripped;
  logic fault_evt;
  logic clear_refused_evt;
  logic sync;
  logic apex;
  logic apex_peak;
  cnt_t to_apex;
  cnt_t carrier;
  cnt_t t_half;
  logic gates_off;

  logic unused;
  assign unused = ^{prot_stat, pwm_stat, tripped, fault_evt, clear_refused_evt, sync, apex, apex_peak,
                    to_apex, carrier, t_half, gates_off};

  assign run = i_gate_en && !gate_block;

  imb_prot u_prot (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_prot_cfg),
      .o_stat             (prot_stat),
      .i_bit_push         (i_bit_push),
      .i_bits             (i_bits),
      .i_gate             (o_gate),
      .i_desat_s          (i_desat_s),
      .i_trip_n_s         (i_trip_n_s),
      .i_run              (run),
      .i_sd_clk_missing   (i_sd_clk_missing),
      .i_stuck            (i_stuck),
      .i_sat              (i_sat),
      .i_interlock        (interlock),
      .i_overrun_evt      (i_overrun_evt),
      .i_watchdog_evt     (i_watchdog_evt),
      .i_los_evt          (i_los_evt),
      .i_sup_trip_evt     (i_sup_trip_evt),
      .i_host_trip        (i_host_trip),
      .i_clear            (i_clear),
      .o_trip             (o_trip),
      .o_gate_block       (gate_block),
      .o_tripped          (tripped),
      .o_fault_evt        (fault_evt),
      .o_clear_refused_evt(clear_refused_evt)
  );

  imb_pwm u_pwm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_pwm_cfg),
      .i_gate_en  (i_gate_en),
      .i_trip     (gate_block),
      .i_clear    (i_clear),
      .i_shadow_wr(i_shadow_wr),
      .i_shadow   (i_shadow),
      .i_sync_s   (i_sync_s),
      .o_sync     (sync),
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

endmodule
