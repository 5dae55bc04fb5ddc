// Outer-loop divide and square root
module imb_outer_divsqrt
  import imb_pkg::*;
  import imb_sched_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_root,
    input  logic [         Q_W-1:0] i_num,
    input  logic [         Q_W-1:0] i_den,
    output logic [OUTER_HELP_W-1:0] o_result,
    output logic                    o_root,
    output logic                    o_busy
);

  localparam int unsigned RESULT_W = OUTER_HELP_W;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned SHIFT_W = Q_W + 1;
  localparam int unsigned DIFF_W = Q_W + 2;

  typedef logic [COUNT_W-1:0] count_t;

  // Iteration state
  count_t                count_r;
  logic                  root_r;
  logic   [     Q_W-1:0] operand_r;
  logic   [     Q_W-1:0] rem_r;
  logic   [RESULT_W-1:0] result_r;

  // Form one result bit
  // The divide shifts one remainder bit per clock against the divisor. The
  // root brings down the next bit pair of the radicand and tries 4 root + 1.
  logic   [ SHIFT_W-1:0] shifted;
  logic   [ SHIFT_W-1:0] trial;
  logic   [  DIFF_W-1:0] diff;
  logic                  fits;

  always_comb begin
    if (root_r) begin
      shifted = SHIFT_W'({rem_r[RESULT_W:0], operand_r[Q_W-1-:2]});
      trial   = SHIFT_W'({result_r, 2'b01});
    end else begin
      shifted = {rem_r, 1'b0};
      trial   = {1'b0, operand_r};
    end
    diff = {1'b0, shifted} - {1'b0, trial};
    fits = !diff[DIFF_W-1];
  end

  // Load an operation or step it
  // A quotient of 1.0 or more is loaded as a remainder of 0 over 1 with a
  // leading one, so the same 16 clocks shift it up to exactly 65536.
  logic num_not_below;
  logic radicand_negative;

  assign num_not_below = (i_num >= i_den);
  assign radicand_negative = i_num[Q_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      root_r   <= 1'b0;
      result_r <= '0;
    end else if (i_start) begin
      root_r <= i_root;
      if (i_root) begin
        count_r  <= count_t'(OUTER_ROOT_CLOCKS);
        result_r <= '0;
      end else begin
        count_r  <= count_t'(OUTER_DIV_CLOCKS);
        result_r <= RESULT_W'(num_not_below);
      end
    end else if (count_r != '0) begin
      count_r  <= count_r - 1'b1;
      result_r <= {result_r[RESULT_W-2:0], fits};
    end
  end

  // Operand and remainder flops carry no reset because every operation loads them first.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      if (i_root) begin
        operand_r <= radicand_negative ? '0 : i_num;
        rem_r     <= '0;
      end else if (num_not_below) begin
        operand_r <= Q_W'(1);
        rem_r     <= '0;
      end else begin
        operand_r <= i_den;
        rem_r     <= i_num;
      end
    end else if (count_r != '0) begin
      rem_r <= fits ? diff[Q_W-1:0] : shifted[Q_W-1:0];
      if (root_r) begin
        operand_r <= {operand_r[Q_W-3:0], 2'b00};
      end
    end
  end

  assign o_result = result_r;
  assign o_root   = root_r;
  assign o_busy   = (count_r != '0);

`ifndef SYNTHESIS
  // One operation at a time
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("imb_outer_divsqrt: start while busy");

  // A remainder always fits its register
  a_remainder_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy |-> (fits ? diff[DIFF_W-2:Q_W] == '0 : shifted[SHIFT_W-1] == 1'b0))
  else $error("imb_outer_divsqrt: remainder overflow");
`endif

endmodule
