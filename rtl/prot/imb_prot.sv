// Protection and fault latch
module imb_prot
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  prot_cfg_t              i_cfg,
    output prot_stat_t             o_stat,
    input  logic                   i_bit_push,
    input  logic      [  N_CH-1:0] i_bits,
    input  logic      [N_GATE-1:0] i_gate,
    input  logic      [2*N_PH-1:0] i_desat_s,
    input  logic                   i_trip_n_s,
    input  logic                   i_gate_en,
    input  logic                   i_run,
    input  logic                   i_sd_clk_missing,
    input  logic      [  N_CH-1:0] i_stuck,
    input  logic      [  N_CH-1:0] i_sat,
    input  logic                   i_interlock,
    input  logic                   i_overrun_evt,
    input  logic                   i_watchdog_evt,
    input  logic                   i_los_evt,
    input  logic                   i_sup_trip_evt,
    input  logic                   i_host_trip,
    input  logic                   i_clear,
    output logic                   o_trip,
    output logic                   o_gate_block,
    output logic                   o_tripped,
    output logic                   o_fault_evt,
    output logic                   o_clear_refused_evt
);

  // placeholder until the unit is built: sequencer, interlock and host trips only
  logic tripped_r;
  logic unused;
  assign unused = ^{i_cfg, i_bit_push, i_bits, i_gate, i_desat_s, i_trip_n_s, i_gate_en, i_run,
                    i_sd_clk_missing, i_stuck, i_sat, i_los_evt, i_sup_trip_evt};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tripped_r <= 1'b0;
    end else if (i_overrun_evt || i_watchdog_evt || i_interlock || i_host_trip) begin
      tripped_r <= 1'b1;
    end else if (i_clear) begin
      tripped_r <= 1'b0;
    end
  end

  always_comb begin
    o_stat = '0;
    o_stat.tripped = tripped_r;
  end

  assign o_trip = tripped_r;
  assign o_gate_block = tripped_r;
  assign o_tripped = tripped_r;
  assign o_fault_evt = 1'b0;
  assign o_clear_refused_evt = 1'b0;

endmodule
