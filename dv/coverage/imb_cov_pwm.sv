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

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    c_shadow_wr_apex :
    cover (i_rst_n && $sampled(i_shadow_wr && i_apex));
    c_shadow_wr_before_apex :
    cover (i_rst_n && $sampled(wr_r && i_apex));
    c_shadow_two_writes :
    cover (i_rst_n && $sampled(i_shadow_wr && written_r && !i_apex));
    c_clear_forbidden :
    cover (i_rst_n && $sampled(i_clear_forbidden));
  end

endmodule
