// Host port collision cover points
module imb_cov_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_access,
    input logic i_bank_locked,
    input logic i_bank_locked_apex,
    input logic i_commit_merged,
    input logic i_commit_merged_apex,
    input logic i_norm_write_apex,
    input logic i_status_event_clear,
    input logic i_status_read_event,
    input logic i_rec_read_wait,
    input logic i_lat_limit_clamp
);

  logic rst_n_r;

  // The reset row needs the clock before the reset, so this flop and its
  // cover point run without a reset.
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    c_apb_reset_in_access :
    cover ($sampled(i_access && rst_n_r && !i_rst_n));
    c_apb_bank_locked :
    cover (i_rst_n && $sampled(i_bank_locked));
    c_apb_bank_locked_apex :
    cover (i_rst_n && $sampled(i_bank_locked_apex));
    c_apb_commit_merged :
    cover (i_rst_n && $sampled(i_commit_merged));
    c_apb_commit_merged_apex :
    cover (i_rst_n && $sampled(i_commit_merged_apex));
    c_apb_norm_write_apex :
    cover (i_rst_n && $sampled(i_norm_write_apex));
    c_apb_status_event_clear :
    cover (i_rst_n && $sampled(i_status_event_clear));
    c_apb_status_read_event :
    cover (i_rst_n && $sampled(i_status_read_event));
    c_apb_rec_read_wait :
    cover (i_rst_n && $sampled(i_rec_read_wait));
    c_apb_lat_limit_clamp :
    cover (i_rst_n && $sampled(i_lat_limit_clamp));
  end

endmodule
