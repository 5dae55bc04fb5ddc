// Isolated modulator bank
module imb_tb_sdm_bank #(
    parameter int unsigned N = 12
) (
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
  logic [N-1:0] bits;

  initial begin
    clk_mod = 1'b0;
    o_sd_clk = 1'b0;
    o_sd_data = '0;
  end

  function automatic real edge_delay(real base);
    if (jitter <= 0.0) return base;
    return base + jitter * real'($urandom_range(999)) / 1000.0;
  endfunction

  // gate the forward clock
  assign clk_gated = i_sd_clk & !stop_clock;

  task automatic forward_edge(logic level, real delay);
    #(delay);
    clk_mod = level;
  endtask

  task automatic return_clock(logic level, real delay);
    #(delay);
    o_sd_clk = level;
  endtask

  // sample the new bits 1 ps after the modulator edge, once they settled
  task automatic return_data(real delay);
    logic [N-1:0] value;
    #0.001;
    value = bits;
    #(delay - 0.001);
    o_sd_data = value;
  endtask

  // Each edge gets its own delayed process, because an intra-assignment
  // delay holds the block and would drop edges once the delay passes half a
  // modulator period.
  always @(posedge clk_gated or negedge clk_gated) begin
    fork
      forward_edge(clk_gated, edge_delay(delay_fwd));
    join_none
  end

  // instantiate the modulators
  for (genvar ch = 0; ch < N; ch++) begin : g_ch
    imb_tb_sdm_model u_mod (
        .i_clk_mod(clk_mod),
        .i_x      (i_x[ch]),
        .o_bit    (bits[ch])
    );
  end

  // delay the return path
  always @(posedge clk_mod or negedge clk_mod) begin
    fork
      return_clock(clk_mod, delay_ret);
    join_none
  end

  // The data lines add the modulator clock-to-output time, so a bit changes
  // just after the returned rising edge and is stable at the falling edge.
  always @(posedge clk_mod) begin
    fork
      return_data(delay_ret + delay_data);
    join_none
  end

endmodule
