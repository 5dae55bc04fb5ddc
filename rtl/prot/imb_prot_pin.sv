// Desat and trip input qualification
module imb_prot_pin
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [PROT_DESAT_BLANK_W-1:0] i_desat_blank,
    input  logic [     PROT_GLITCH_W-1:0] i_desat_glitch,
    input  logic [     PROT_GLITCH_W-1:0] i_trip_glitch,
    input  logic [            2*N_PH-1:0] i_desat_s,
    input  logic [            2*N_PH-1:0] i_turn_on,
    input  logic                          i_trip_n_s,
    output logic [            2*N_PH-1:0] o_desat,
    output logic                          o_trip_in
);

  localparam int unsigned RUN_W = PROT_GLITCH_W + 1;

  typedef logic signed [RUN_W-1:0] run_t;

  localparam run_t RUN_MAX = run_t'((1 << PROT_GLITCH_W) - 1);

  run_t [2*N_PH-1:0] desat_run_r;
  logic [PROT_GLITCH_W-1:0] trip_run_r;

  logic desat_blank_on;
  run_t desat_blank_start;
  run_t desat_glitch;

  assign desat_blank_on = i_desat_blank != '0;
  assign desat_blank_start = run_t'(1) - run_t'({1'b0, i_desat_blank});
  assign desat_glitch = run_t'({1'b0, i_desat_glitch});

  // A negative count is the rest of the blanking time. Otherwise it is the
  // number of clocks the input has been high, up to the last clock.
  for (genvar j = 0; j < 2 * N_PH; j++) begin : g_desat
    logic blanked;
    logic blank_start;

    assign blank_start = i_turn_on[j] && desat_blank_on;
    assign blanked = blank_start || desat_run_r[j] < 0;
    assign o_desat[j] = i_desat_s[j] && !blanked && desat_run_r[j] >= desat_glitch;


    always_ff @(posedge i_clk) begin
      if (!i_rst_n || (!blanked && !i_desat_s[j])) begin
        desat_run_r[j] <= '0;
      end else if (blank_start) begin
        desat_run_r[j] <= desat_blank_start;
      end else if (desat_run_r[j] != RUN_MAX) begin
        desat_run_r[j] <= desat_run_r[j] + 1'b1;
      end
    end
  end

  // count the clocks the trip bus has been held low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_trip_n_s) begin
      trip_run_r <= '0;
    end else if (trip_run_r != '1) begin
      trip_run_r <= trip_run_r + 1'b1;
    end
  end

  assign o_trip_in = !i_trip_n_s && trip_run_r >= i_trip_glitch;

`ifndef SYNTHESIS
  // with a deglitch count, a source needs its input in the clock before
  for (genvar j = 0; j < 2 * N_PH; j++) begin : g_desat_check
    a_desat_glitch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desat[j] && i_desat_glitch != '0 |-> $past(
        i_desat_s[j]
    ));
  end

  a_trip_glitch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trip_in && i_trip_glitch != '0 |-> !$past(
      i_trip_n_s
  ));
`endif

endmodule
