// Commit and trip cover points
module imb_cov_top (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apex,
    input logic i_commit_req,
    input logic i_copy,
    input logic i_trip_evt,
    input logic i_tripped
);

  logic commit_seen_r;
  logic trip_seen_r;
  logic copied_r;

  // Events in the apex clock belong to the tick that the apex opens.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_seen_r <= 1'b0;
      trip_seen_r   <= 1'b0;
      copied_r      <= 1'b0;
    end else if (i_apex) begin
      commit_seen_r <= i_commit_req;
      trip_seen_r   <= i_trip_evt;
      copied_r      <= i_copy;
    end else begin
      commit_seen_r <= commit_seen_r || i_commit_req;
      trip_seen_r   <= trip_seen_r || i_trip_evt;
    end
  end

  // Count every point of the unit in one clocked block. A cover directive
  // per point costs two assertion-control calls every clock, in the middle
  // of the design's own logic, while the covers of one block share them.
  always @(posedge i_clk) begin
    // commit request and trip in one tick, in either order
    c_commit_trip_tick :
    cover (i_rst_n && $sampled((i_commit_req && (i_trip_evt || (trip_seen_r && !i_apex)))
        || (i_trip_evt && commit_seen_r && !i_apex)));

    // trip in the tick whose apex loaded the new bank
    c_gain_update_trip_tick :
    cover (i_rst_n && $sampled(i_trip_evt && ((i_apex && i_copy) || (!i_apex && copied_r))));

    c_commit_tripped :
    cover (i_rst_n && $sampled(i_copy && i_tripped));
  end

endmodule
