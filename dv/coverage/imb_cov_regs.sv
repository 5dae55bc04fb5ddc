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

  default clocking @(posedge i_clk);
  endclocking

  c_apb_reset_in_access :
  cover property (disable iff (1'b0) i_access && rst_n_r && !i_rst_n);

  default disable iff (!i_rst_n);

  c_apb_bank_locked :
  cover property (i_bank_locked);
  c_apb_bank_locked_apex :
  cover property (i_bank_locked_apex);
  c_apb_commit_merged :
  cover property (i_commit_merged);
  c_apb_commit_merged_apex :
  cover property (i_commit_merged_apex);
  c_apb_norm_write_apex :
  cover property (i_norm_write_apex);
  c_apb_status_event_clear :
  cover property (i_status_event_clear);
  c_apb_status_read_event :
  cover property (i_status_read_event);
  c_apb_rec_read_wait :
  cover property (i_rec_read_wait);
  c_apb_lat_limit_clamp :
  cover property (i_lat_limit_clamp);

endmodule
