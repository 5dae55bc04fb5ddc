// Isolated modulator bank
module imb_tb_sdm_bank #(
    parameter int unsigned N = 12
) (
    input  logic         i_clk,
    input  logic         i_sd_clk,
    input  real          i_x     [N],
    output logic         o_sd_clk,
    output logic [N-1:0] o_sd_data
);

  import imb_tb_pkg::*;

  // set the isolator delays in ns (jitter uniform in [0, jitter) per edge)
  real delay_fwd = 15.0;
  real delay_ret = 15.0;
  real jitter = 0.0;
  real delay_data = 2.0;
  bit stop_clock = 0;

  logic clk_mod;
  logic clk_gated;
  logic clk_gated_r;
  logic [N-1:0] bits;

  // hold the edges in flight, oldest first
  real fwd_time[$];
  logic fwd_level[$];
  real ret_time[$];
  logic ret_level[$];
  real data_time[$];
  logic [N-1:0] data_value[$];
  real capture_time[$];

  initial begin
    clk_mod = 1'b0;
    clk_gated_r = 1'b0;
    o_sd_clk = 1'b0;
    o_sd_data = '0;
  end

  function automatic real edge_delay(real base);
    if (jitter <= 0.0) return base;
    return base + jitter * real'($urandom_range(999)) / 1000.0;
  endfunction

  // gate the forward clock
  assign clk_gated = i_sd_clk & !stop_clock;

  // instantiate the modulators
  for (genvar ch = 0; ch < N; ch++) begin : g_ch
    imb_tb_sdm_model u_mod (
        .i_clk_mod(clk_mod),
        .i_x      (i_x[ch]),
        .o_bit    (bits[ch])
    );
  end

  // The isolator edges are kept as timed events and applied at the falling
  // edge of the system clock that precedes them. The chip samples only at
  // rising edges, so it sees every edge at the same clock as with a true
  // delay, and no process or time step is spent per edge. The plant changes
  // its outputs at rising edges only, so a modulator edge reads the same
  // input here as at its own time. A data delay must exceed one clock,
  // because the new bits are read at the falling edge after the modulator
  // edge.
  always @(negedge i_clk) begin
    real now, horizon, at;
    now = $realtime - T_CLK_NS / 2.0;
    horizon = $realtime + T_CLK_NS / 2.0;
    if (delay_ret + delay_data < T_CLK_NS) fail("modulator data delay below one clock");

    // send the edge of the last rising clock edge
    if (clk_gated != clk_gated_r) begin
      fwd_time.push_back(now + edge_delay(delay_fwd));
      fwd_level.push_back(clk_gated);
      clk_gated_r = clk_gated;
    end

    // read the bits of the modulator edges of the previous clock
    while (capture_time.size() > 0) begin
      data_time.push_back(capture_time.pop_front() + delay_ret + delay_data);
      data_value.push_back(bits);
    end

    // clock the modulators
    while (fwd_time.size() > 0 && fwd_time[0] < horizon) begin
      at = fwd_time.pop_front();
      clk_mod = fwd_level.pop_front();
      ret_time.push_back(at + edge_delay(delay_ret));
      ret_level.push_back(clk_mod);
      if (clk_mod) capture_time.push_back(at);
    end

    // return the clock and data
    while (ret_time.size() > 0 && ret_time[0] < horizon) begin
      void'(ret_time.pop_front());
      o_sd_clk = ret_level.pop_front();
    end
    while (data_time.size() > 0 && data_time[0] < horizon) begin
      void'(data_time.pop_front());
      o_sd_data = data_value.pop_front();
    end
  end

endmodule
