// Reset synchronizer
module imb_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic [STAGES-1:0] stage_r;

  // The pin is sampled like data, so assertion and release are both seen
  // STAGES clocks late. Every flop behind it uses a synchronous reset.
  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], i_rst_n};
  end

  assign o_rst_n = stage_r[STAGES-1];

endmodule
