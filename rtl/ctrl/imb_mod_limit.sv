// Modulator limit side logic
module imb_mod_limit
  import imb_pkg::*;
  import imb_sched_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  q_t   i_damp_alpha,
    input  q_t   i_damp_beta,
    input  logic i_root,
    input  logic i_divide,
    input  q_t   i_num,
    input  q_t   i_den,
    output q_t   o_damp_bound,
    output q_t   o_result,
    output logic o_busy
);

  localparam int unsigned MAG_W = Q_W - 1;
  localparam int unsigned RESULT_W = MOD_ROOT_CLOCKS;
  localparam int unsigned DIV_W = RESULT_W + 1;
  localparam int unsigned COUNT_W = $clog2(MOD_ROOT_CLOCKS + 1);
  localparam int unsigned SHIFT_W = Q_W + 1;
  localparam int unsigned DIFF_W = Q_W + 2;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;
  localparam logic [DIV_W-1:0] DIV_MAX = '1;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [DIV_W-1:0] div_t;

  // Take a magnitude, saturating the most negative word
  function automatic mag_t magnitude(q_t value);
    logic [Q_W-1:0] negated;
    negated = -value;
    if (!value[Q_W-1]) return value[MAG_W-1:0];
    if (negated[Q_W-1]) return MAG_MAX;
    return negated[MAG_W-1:0];
  endfunction

  // Limit a divide operand to the remainder width, a negative one to zero
  function automatic div_t div_operand(q_t value);
    if (value[Q_W-1]) return '0;
    if (value[Q_W-2:DIV_W] != '0) return DIV_MAX;
    return value[DIV_W-1:0];
  endfunction

  // Bound the damping magnitude by max + min / 2, rounded up
  mag_t             damp_a;
  mag_t             damp_b;
  mag_t             damp_high;
  mag_t             damp_low;
  logic [MAG_W : 0] damp_sum;
  q_t               damp_bound_r;

  always_comb begin
    damp_a = magnitude(i_damp_alpha);
    damp_b = magnitude(i_damp_beta);
    damp_high = (damp_a >= damp_b) ? damp_a : damp_b;
    damp_low = (damp_a >= damp_b) ? damp_b : damp_a;
    damp_sum = {1'b0, damp_high} + ((MAG_W + 1)'(damp_low) + 1'b1 >> 1);
  end

  // Register the bound, because the damping term holds still from its export
  // to the end of the tick.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      damp_bound_r <= '0;
    end else begin
      damp_bound_r <= damp_sum[MAG_W] ? q_t'({1'b0, MAG_MAX}) : q_t'({1'b0, damp_sum[MAG_W-1:0]});
    end
  end

  assign o_damp_bound = damp_bound_r;

  // Form one result bit
  // The root brings down the next bit pair of the radicand followed by 20
  // zero bits and tries 4 root + 1. The divide shifts one remainder bit per
  // clock against the divisor.
  logic [ COUNT_W-1:0] count_r;
  logic                root_r;
  logic [RESULT_W-1:0] result_r;
  logic [     Q_W-1:0] operand_r;
  logic [  RESULT_W:0] rem_r;
  logic [ SHIFT_W-1:0] shifted;
  logic [ SHIFT_W-1:0] trial;
  logic [  DIFF_W-1:0] diff;
  logic                fits;

  always_comb begin
    if (root_r) begin
      shifted = SHIFT_W'({rem_r, operand_r[Q_W-1-:2]});
      trial   = SHIFT_W'({result_r, 2'b01});
    end else begin
      shifted = SHIFT_W'({rem_r, 1'b0});
      trial   = SHIFT_W'(operand_r);
    end
    diff = {1'b0, shifted} - {1'b0, trial};
    fits = !diff[DIFF_W-1];
  end

  // Load an operation or step it
  // A quotient of 1.0 or more is loaded as a remainder of 0 over 1 with a
  // leading one, so the same 16 clocks shift it up to exactly 65536.
  div_t num;
  div_t den;
  logic num_not_below;

  always_comb begin
    num = div_operand(i_num);
    den = div_operand(i_den);
    num_not_below = (num >= den);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      root_r   <= 1'b0;
      result_r <= '0;
    end else if (i_root) begin
      count_r  <= COUNT_W'(MOD_ROOT_CLOCKS);
      root_r   <= 1'b1;
      result_r <= '0;
    end else if (i_divide) begin
      count_r  <= COUNT_W'(MOD_DIV_CLOCKS);
      root_r   <= 1'b0;
      result_r <= RESULT_W'(num_not_below);
    end else if (count_r != '0) begin
      count_r  <= count_r - 1'b1;
      result_r <= {result_r[RESULT_W-2:0], fits};
    end
  end

  // Operand and remainder flops carry no reset because every operation loads them first.
  always_ff @(posedge i_clk) begin
    if (i_root) begin
      operand_r <= i_num[Q_W-1] ? '0 : i_num;
      rem_r     <= '0;
    end else if (i_divide) begin
      operand_r <= num_not_below ? Q_W'(1) : Q_W'(den);
      rem_r     <= num_not_below ? '0 : num;
    end else if (count_r != '0) begin
      rem_r <= fits ? diff[RESULT_W:0] : shifted[RESULT_W:0];
      if (root_r) begin
        operand_r <= {operand_r[Q_W-3:0], 2'b00};
      end
    end
  end

  assign o_result = q_t'(result_r);
  assign o_busy   = (count_r != '0);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_root || i_divide |-> !o_busy)
  else $error("imb_mod_limit: helper started while busy");

  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_root && i_divide))
  else $error("imb_mod_limit: root and divide started in one clock");

  a_remainder_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy |-> (fits ? diff[DIFF_W-2:RESULT_W+1] == '0 : shifted[SHIFT_W-1:RESULT_W+1] == '0))
  else $error("imb_mod_limit: helper remainder overflow");
`endif

endmodule
