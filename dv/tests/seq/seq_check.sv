// Sequencer overrun properties
module seq_check
  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input seq_cfg_t       i_cfg,
    input logic           i_apex,
    input logic           i_frame_valid,
    input logic     [2:0] i_done,
    input logic           i_shadow_req,
    input logic           i_shadow_wr,
    input logic           i_overrun_evt
);

  localparam int unsigned AGE_W = 16;

  localparam logic [2:0][AGE_W-1:0] DONE_AGE = {
    AGE_W'(MOD_N_STEPS + 3), AGE_W'(CC_N_STEPS + 3), AGE_W'(SYNC_N_STEPS + 3)
  };

  // Tick as seen from the ports, clock 0 being the clock of F
  logic             open_r;
  logic [AGE_W-1:0] age_r;
  logic             req_r;
  logic             loaded_r;
  logic             failed_r;
  logic             apex_at_frame_r;
  logic             write_ok_r;
  logic             first_fail_r;

  logic       [2:0] due;
  logic             unit_fail;
  logic             late_now;
  logic             fail_now;
  logic             first_req;

  // Mark the unit clocks
  always_comb begin
    for (int u = 0; u < 3; u++) begin
      due[u] = open_r && (age_r == DONE_AGE[u]);
    end
  end

  // Name the causes of an overrun
  // A unit misses its clock, the latency limit passes without a request, or
  // an apex or the next F comes before the load.
  assign unit_fail = (i_done != due);
  assign late_now = open_r && !loaded_r && (i_apex || apex_at_frame_r ||
      (i_frame_valid && !i_shadow_wr) || (!req_r && 32'(age_r) >= 32'(i_cfg.lat_limit)));
  assign fail_now = unit_fail || late_now;
  assign first_req = i_shadow_req && open_r && !req_r;

  // Follow the tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r          <= 1'b0;
      age_r           <= '0;
      req_r           <= 1'b0;
      loaded_r        <= 1'b0;
      failed_r        <= 1'b0;
      apex_at_frame_r <= 1'b0;
      write_ok_r      <= 1'b0;
      first_fail_r    <= 1'b0;
    end else begin
      write_ok_r   <= first_req && !failed_r && !fail_now;
      first_fail_r <= fail_now && !failed_r;
      if (i_frame_valid) begin
        open_r          <= 1'b1;
        age_r           <= AGE_W'(1);
        req_r           <= 1'b0;
        loaded_r        <= 1'b0;
        failed_r        <= 1'b0;
        apex_at_frame_r <= i_apex;
      end else begin
        if (age_r != '1) age_r <= age_r + 1'b1;
        req_r           <= req_r || first_req;
        loaded_r        <= loaded_r || i_shadow_wr;
        failed_r        <= failed_r || fail_now;
        apex_at_frame_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Start from a reset clock
  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // A load follows an in-time request of a tick that has not failed
  f_load_in_time :
  assert property (@(posedge i_clk) init_r || !i_shadow_wr || (write_ok_r && !i_apex));

  // The first cause of every failed tick raises the event
  f_overrun_raised :
  assert property (@(posedge i_clk) init_r || !first_fail_r || i_overrun_evt);
`else
  // Same properties for simulation
  a_load_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_shadow_wr |-> write_ok_r && !i_apex)
  else $error("imb_seq: shadow load of a late or failed tick");

  a_overrun_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fail_now && !failed_r |=> i_overrun_evt)
  else $error("imb_seq: a tick failed without an overrun event");
`endif

endmodule
