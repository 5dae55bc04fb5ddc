// Second-order modulators behind isolators
`timescale 1ns / 1ps

module tb_sdm_modulator
  import imb_pkg::*;
(
    input  logic            i_mclk,
    output logic            o_sd_clk,
    output logic [N_CH-1:0] o_sd_data
);

  localparam real TWO_PI = 6.283185307179586;
  localparam real STATE_CLIP = 16.0;

  // analog inputs, as fractions of modulator full scale
  real dc[N_CH];
  real amp[N_CH];
  real phase[N_CH];
  real freq_hz;

  // isolator timing in ns
  real fwd_delay;
  real ret_delay;
  real data_skew;
  real jitter;

  // faults
  bit stopped;
  bit free_run;
  real free_period;
  logic [N_CH-1:0] stuck_mask;
  logic [N_CH-1:0] stuck_value;

  real err1[N_CH];
  real err2[N_CH];
  logic [N_CH-1:0] bits;
  longint edges;

  initial begin
    o_sd_clk = 1'b0;
    o_sd_data = '0;
    freq_hz = 50.0;
    fwd_delay = 10.0;
    ret_delay = 15.0;
    data_skew = 4.0;
    jitter = 0.3;
    stopped = 1'b0;
    free_run = 1'b0;
    free_period = 37.5;
    glitch_req = 1'b0;
    glitch_width = 13.0;
    glitch_level = 1'b0;
    glitch_active = 1'b0;
    clk_want = 1'b0;
    stuck_mask = '0;
    stuck_value = '0;
    edges = 0;
    for (int ch = 0; ch < N_CH; ch++) begin
      dc[ch] = 0.0;
      amp[ch] = 0.0;
      phase[ch] = 0.0;
      err1[ch] = 0.0;
      err2[ch] = 0.0;
    end
    bits = '0;
  end

  // input of one channel at a time in ns
  function automatic real x_at(int ch, real t_ns);
    return dc[ch] + amp[ch] * $sin(TWO_PI * freq_hz * t_ns * 1.0e-9 + phase[ch]);
  endfunction

  function automatic real jitter_sample();
    return jitter * ((real'($urandom % 20001) / 10000.0) - 1.0);
  endfunction

  // one modulator clock: error feedback with NTF (1 - z^-1)^2
  task automatic step_modulators(real t_ns);
    real x;
    real v;
    real y;
    for (int ch = 0; ch < N_CH; ch++) begin
      x = x_at(ch, t_ns);
      v = x - 2.0 * err1[ch] + err2[ch];
      y = (v >= 0.0) ? 1.0 : -1.0;
      err2[ch] = err1[ch];
      err1[ch] = y - v;
      if (err1[ch] > STATE_CLIP) err1[ch] = STATE_CLIP;
      if (err1[ch] < -STATE_CLIP) err1[ch] = -STATE_CLIP;
      bits[ch] = (y > 0.0);
    end
    bits = (bits & ~stuck_mask) | (stuck_value & stuck_mask);
  endtask

  // return the clock and the new data through the isolators
  always @(i_mclk) begin
    if (!stopped && !free_run) begin
      edges++;
      fork
        begin
          automatic logic level = i_mclk;
          automatic real  delay = fwd_delay + ret_delay + jitter_sample();
          if (level) begin
            step_modulators($realtime + fwd_delay);
            fork
              begin
                automatic logic [N_CH-1:0] word = bits;
                automatic real data_delay = delay + data_skew;
                #(data_delay) o_sd_data = word;
              end
            join_none
          end
          #(delay) clk_want = level;
          if (!glitch_active) o_sd_clk = level;
        end
      join_none
    end
  end

  // a return clock that runs on its own, faster than o_sd_clk
  always begin
    wait (free_run);
    while (free_run) begin
      #(free_period / 2.0) o_sd_clk = ~o_sd_clk;
    end
  end

  // hold the returned clock at one level for a short time
  bit   glitch_req;
  logic glitch_level;
  real  glitch_width;

  bit   glitch_active;
  logic clk_want;

  always @(posedge glitch_req) begin
    glitch_active = 1'b1;
    o_sd_clk = glitch_level;
    #(glitch_width) o_sd_clk = clk_want;
    glitch_active = 1'b0;
    glitch_req = 1'b0;
  end

endmodule
