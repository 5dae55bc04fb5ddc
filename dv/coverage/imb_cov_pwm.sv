// Shadow and interlock cover points
module imb_cov_pwm (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_shadow_wr,
    input logic i_apex,
    input logic i_clear_forbidden
);

  logic wr_r;
  logic written_r;

  // track the shadow writes of the tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r      <= 1'b0;
      written_r <= 1'b0;
    end else begin
      wr_r <= i_shadow_wr;
      if (i_apex) written_r <= i_shadow_wr;
      else if (i_shadow_wr) written_r <= 1'b1;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  c_shadow_wr_apex :
  cover property (i_shadow_wr && i_apex);
  c_shadow_wr_before_apex :
  cover property (wr_r && i_apex);
  c_shadow_two_writes :
  cover property (i_shadow_wr && written_r && !i_apex);
  c_clear_forbidden :
  cover property (i_clear_forbidden);

endmodule
