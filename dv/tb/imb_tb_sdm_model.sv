// Second-order sigma-delta modulator
module imb_tb_sdm_model (
    input  logic i_clk_mod,
    input  real  i_x,
    output logic o_bit
);

  import imb_tb_pkg::*;

  // The loop is stable for |x| up to 0.9 of full scale. Inputs beyond 0.95
  // are clipped there and counted so a test can see that it drove the
  // modulator out of range.
  localparam real X_STABLE = 0.9;
  localparam real X_CLIP = 0.95;

  real integ1 = 0.0;
  real integ2 = 0.0;
  int unsigned clipped = 0;
  real x;
  real feedback;

  initial o_bit = 1'b0;

  always @(posedge i_clk_mod) begin
    x = i_x;
    if (abs_real(x) > X_CLIP) begin
      clipped++;
      x = clip(x, -X_CLIP, X_CLIP);
    end
    feedback = integ2 >= 0.0 ? 1.0 : -1.0;
    o_bit <= integ2 >= 0.0;
    integ1 = integ1 + x - feedback;
    integ2 = integ2 + integ1 - feedback;
  end

endmodule
