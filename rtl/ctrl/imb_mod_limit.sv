// Modulator limit side logic
module imb_mod_limit
  import imb_pkg::*;
  import imb_sched_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  q_t    i_damp_alpha,
    input  q_t    i_damp_beta,
    input  q_t    i_vref_d,
    input  q_t    i_vref_q,
    input  q_t    i_grid_d,
    input  q_t    i_vlim_pos,
    input  q_t    i_reserve,
    input  q_t    i_floor,
    input  q_t    i_sum,
    input  logic  i_root_start,
    input  q_t    i_radicand,
    output q_t    o_damp_bound,
    output q_t    o_q_res,
    output q_t    o_floor,
    output logic  o_floor_grid,
    output logic  o_floor_reserve,
    output q_t    o_q_mag,
    output q_t    o_d_bound,
    output coef_t o_sum,
    output q_t    o_root,
    output logic  o_root_busy
);

  localparam int unsigned MAG_W = Q_W - 1;
  localparam int unsigned ROOT_W = MOD_ROOT_CLOCKS;
  localparam int unsigned COUNT_W = $clog2(MOD_ROOT_CLOCKS + 1);
  localparam int unsigned SHIFT_W = Q_W + 1;
  localparam int unsigned DIFF_W = Q_W + 2;
  localparam int unsigned SUM_SHIFT = 5;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;
  localparam coef_t COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam coef_t COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};

  typedef logic [MAG_W-1:0] mag_t;

  // Take a magnitude, saturating the most negative word
  function automatic mag_t magnitude(q_t value);
    logic [Q_W-1:0] negated;
    negated = -value;
    if (!value[Q_W-1]) return value[MAG_W-1:0];
    if (negated[Q_W-1]) return MAG_MAX;
    return negated[MAG_W-1:0];
  endfunction

  function automatic mag_t smaller(mag_t a, mag_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic mag_t positive(q_t value);
    return value[Q_W-1] ? '0 : value[MAG_W-1:0];
  endfunction

  // Round a sum down to Q3.15
  function automatic coef_t floor_q15(q_t value);
    q_t shifted;
    shifted = value >>> SUM_SHIFT;
    if (shifted > q_t'(COEF_MAX)) return COEF_MAX;
    if (shifted < q_t'(COEF_MIN)) return COEF_MIN;
    return shifted[COEF_W-1:0];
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

  // Pick the reserved import and the terms of the floor
  mag_t limit_mag;
  mag_t q_mag;
  mag_t q_res;
  mag_t d_pos;
  mag_t grid_pos;

  always_comb begin
    limit_mag = positive(i_vlim_pos);
    q_mag = magnitude(i_vref_q);
    q_res = '0;
    if (i_vref_q[Q_W-1] && !i_reserve[Q_W-1]) begin
      q_res = smaller(smaller(q_mag, i_reserve[MAG_W-1:0]), limit_mag);
    end
    d_pos = positive(i_vref_d);
    grid_pos = positive(i_grid_d);
    o_sum = floor_q15(i_sum);
  end

  // Register them to keep the comparisons out of the path into the engine.
  // Their inputs hold still for many clocks before every read, so the
  // registered value equals the one of the read clock.
  mag_t q_mag_r;
  mag_t q_res_r;
  logic q_res_on_r;
  mag_t floor_low_r;
  logic grid_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_mag_r <= '0;
      q_res_r <= '0;
      q_res_on_r <= 1'b0;
      floor_low_r <= '0;
      grid_low_r <= 1'b0;
    end else begin
      q_mag_r <= q_mag;
      q_res_r <= q_res;
      q_res_on_r <= (q_res != '0);
      floor_low_r <= smaller(d_pos, grid_pos);
      grid_low_r <= (grid_pos < d_pos);
    end
  end

  assign o_q_res = q_t'({1'b0, q_res_r});

  // Take the square root of the radicand followed by 20 zero bits
  // One result bit per clock: bring down the next bit pair and try 4 root + 1.
  logic [COUNT_W-1:0] count_r;
  logic [ ROOT_W-1:0] root_r;
  logic [    Q_W-1:0] operand_r;
  logic [   ROOT_W:0] rem_r;
  logic [SHIFT_W-1:0] shifted;
  logic [SHIFT_W-1:0] trial;
  logic [ DIFF_W-1:0] diff;
  logic               fits;

  always_comb begin
    shifted = SHIFT_W'({rem_r, operand_r[Q_W-1-:2]});
    trial = SHIFT_W'({root_r, 2'b01});
    diff = {1'b0, shifted} - {1'b0, trial};
    fits = !diff[DIFF_W-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      root_r  <= '0;
    end else if (i_root_start) begin
      count_r <= COUNT_W'(MOD_ROOT_CLOCKS);
      root_r  <= '0;
    end else if (count_r != '0) begin
      count_r <= count_r - 1'b1;
      root_r  <= {root_r[ROOT_W-2:0], fits};
    end
  end

  // Operand and remainder flops carry no reset because every root loads them first.
  always_ff @(posedge i_clk) begin
    if (i_root_start) begin
      operand_r <= i_radicand[Q_W-1] ? '0 : i_radicand;
      rem_r     <= '0;
    end else if (count_r != '0) begin
      rem_r     <= fits ? diff[ROOT_W:0] : shifted[ROOT_W:0];
      operand_r <= {operand_r[Q_W-3:0], 2'b00};
    end
  end

  // Keep the root inside the limit, because the rounding of the radicand can
  // carry it a few LSBs above VLIM+ when VLIM+ is small.
  mag_t root_mag;

  assign root_mag = smaller(MAG_W'(root_r), limit_mag);
  assign o_root = q_t'({1'b0, root_mag});
  assign o_root_busy = (count_r != '0);

  // Keep d up to the grid voltage and the reserve bound
  mag_t keep_bound;
  mag_t floor_reg;

  always_comb begin
    keep_bound = q_res_on_r ? root_mag : limit_mag;
    o_floor = q_t'({1'b0, smaller(floor_low_r, keep_bound)});
    o_floor_reserve = q_res_on_r && (keep_bound < floor_low_r);
    o_floor_grid = !o_floor_reserve && grid_low_r;
  end

  // Bound q by the second root and d by the third, never below the floor
  always_comb begin
    floor_reg = positive(i_floor);
    o_q_mag   = q_t'({1'b0, smaller(q_mag_r, root_mag)});
    o_d_bound = q_t'({1'b0, (root_mag > floor_reg) ? root_mag : floor_reg});
  end

`ifndef SYNTHESIS
  a_root_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_root_start |-> !o_root_busy)
  else $error("imb_mod_limit: root started while busy");

  a_remainder_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_root_busy |-> (fits ? diff[DIFF_W-2:ROOT_W+1] == '0 : shifted[SHIFT_W-1:ROOT_W+1] == '0))
  else $error("imb_mod_limit: root remainder overflow");
`endif

endmodule
