// Shared iterative CORDIC
module imb_cordic
  import imb_pkg::*;
  import imb_sched_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_start,
    input  logic          i_req,
    input  cordic_owner_e i_owner,
    input  cordic_mode_e  i_mode,
    input  q_t            i_x,
    input  q_t            i_y,
    /* verilator lint_off UNUSEDSIGNAL */
    // Angles wrap at one turn, so only bits 19:0 are used.
    input  q_t            i_z,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          o_valid,
    output cordic_owner_e o_owner,
    output q_t            o_x,
    output q_t            o_y,
    output q_t            o_z
);

  localparam int unsigned N_ITER = 22;
  localparam int unsigned XY_W = 38;
  localparam int unsigned XY_GUARD = 4;
  localparam int unsigned Z_W = 26;
  localparam int unsigned Z_FRAC = 24;
  localparam int unsigned GAIN_FRAC = 24;
  localparam int unsigned GAIN_W = XY_W + GAIN_FRAC;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned SLOT_CLOCK_MAX = (1 << STEP_W) - 1;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam z_t QUARTER_TURN = z_t'(1 << (Z_FRAC - 2));
  localparam q_t Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam q_t Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};

  // List atan(2^-i) in turns, scaled by 2^24
  localparam z_t ATAN[N_ITER] = '{
      26'd2097152,
      26'd1238021,
      26'd654136,
      26'd332050,
      26'd166669,
      26'd83416,
      26'd41718,
      26'd20860,
      26'd10430,
      26'd5215,
      26'd2608,
      26'd1304,
      26'd652,
      26'd326,
      26'd163,
      26'd81,
      26'd41,
      26'd20,
      26'd10,
      26'd5,
      26'd3,
      26'd1
  };

  // Check the slot table against the latency
  function automatic int first_bad_slot();
    for (int s = 1; s < int'(N_SLOTS); s++) begin
      if (int'(CORDIC_SLOTS[s].offset) < int'(CORDIC_SLOTS[s-1].offset) + int'(CORDIC_LAT) + 2) begin
        return s;
      end
    end
    return -1;
  endfunction

  localparam int BAD_SLOT = first_bad_slot();

  if (BAD_SLOT >= 0) begin : g_bad_slot
    $fatal(
        1,
        "imb_cordic: slot %0d starts fewer than CORDIC_LAT + 2 clocks after slot %0d",
        BAD_SLOT,
        BAD_SLOT - 1
    );
  end

  if (CORDIC_LAT != N_ITER + 4) begin : g_bad_latency
    $fatal(1, "imb_cordic: CORDIC_LAT must be %0d", N_ITER + 4);
  end

  // Count clocks after the frame strobe
  step_idx_t slot_clock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_clock_r <= step_idx_t'(SLOT_CLOCK_MAX);
    end else if (i_start) begin
      slot_clock_r <= step_idx_t'(1);
    end else if (slot_clock_r != step_idx_t'(SLOT_CLOCK_MAX)) begin
      slot_clock_r <= slot_clock_r + 1'b1;
    end
  end

  // Accept a request only in a slot of its owner and mode
  logic slot_match;
  logic accept;

  always_comb begin
    slot_match = 1'b0;
    for (int s = 0; s < int'(N_SLOTS); s++) begin
      if (slot_clock_r == CORDIC_SLOTS[s].offset && i_owner == CORDIC_SLOTS[s].owner &&
          i_mode == CORDIC_SLOTS[s].mode && i_owner != OWN_NONE) begin
        slot_match = 1'b1;
      end
    end
    accept = i_req && slot_match;
  end

  // Capture the request
  logic                 cap_valid_r;
  cordic_mode_e         cap_mode_r;
  cordic_owner_e        cap_owner_r;
  q_t                   cap_x_r;
  q_t                   cap_y_r;
  logic signed   [19:0] cap_angle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cap_mode_r <= i_mode;
      cap_owner_r <= i_owner;
      cap_x_r <= i_x;
      cap_y_r <= i_y;
      cap_angle_r <= i_z[19:0];
    end
  end

  // Pre-rotate by quadrant for the circular modes
  xy_t wide_x;
  xy_t wide_y;
  logic signed [19:0] angle;
  xy_t circ_x;
  xy_t circ_y;
  z_t circ_z;

  always_comb begin
    wide_x = xy_t'(cap_x_r) <<< XY_GUARD;
    wide_y = xy_t'(cap_y_r) <<< XY_GUARD;
    angle  = cap_angle_r;
    circ_x = wide_x;
    circ_y = wide_y;
    circ_z = '0;
    if (cap_mode_r == CORDIC_ROT) begin
      circ_z = z_t'(angle) <<< (Z_FRAC - 20);
      if (angle >= 20'sh4_0000) begin
        circ_x = -wide_y;
        circ_y = wide_x;
        circ_z = circ_z - QUARTER_TURN;
      end else if (angle < -20'sh4_0000) begin
        circ_x = wide_y;
        circ_y = -wide_x;
        circ_z = circ_z + QUARTER_TURN;
      end
    end else if (cap_x_r < 0) begin
      if (cap_y_r >= 0) begin
        circ_x = wide_y;
        circ_y = -wide_x;
        circ_z = QUARTER_TURN;
      end else begin
        circ_x = -wide_y;
        circ_y = wide_x;
        circ_z = -QUARTER_TURN;
      end
    end
  end

  // Normalise by the leading bits for the linear mode
  logic   [30:0] y_magnitude;
  int            x_top;
  int            y_top;
  logic   [ 4:0] x_norm_shift;
  logic   [ 4:0] y_norm_shift;
  xy_t           lin_x;
  xy_t           lin_y;
  shift_t        lin_shift;

  always_comb begin
    y_magnitude = cap_y_r[Q_W-1] ? ~cap_y_r[30:0] : cap_y_r[30:0];
    x_top = 0;
    y_top = -1;
    for (int b = 0; b < 31; b++) begin
      if (cap_x_r[b]) x_top = b;
      if (y_magnitude[b]) y_top = b;
    end
    x_norm_shift = 5'(31 - x_top);
    y_norm_shift = 5'(30 - y_top);
    lin_x = xy_t'({1'b0, cap_x_r[30:0]}) <<< x_norm_shift;
    lin_y = xy_t'(cap_y_r) <<< y_norm_shift;
    lin_shift = shift_t'(int'(x_norm_shift) - int'(y_norm_shift) - 4);
  end

  // Iterate
  logic          iter_busy_r;
  count_t        iter_count_r;
  cordic_mode_e  iter_mode_r;
  cordic_owner_e iter_owner_r;
  xy_t           iter_x_r;
  xy_t           iter_y_r;
  z_t            iter_z_r;
  shift_t        iter_shift_r;
  logic          iter_x_pos_r;
  logic          iter_y_zero_r;
  logic          iter_y_neg_r;
  logic          iter_done;
  logic          post_second_r;
  logic          up;
  xy_t           x_step;
  xy_t           y_step;
  z_t            z_step;

  always_comb begin
    if (iter_mode_r == CORDIC_ROT) begin
      up = (iter_z_r >= 0);
    end else begin
      up = (iter_y_r < 0);
    end
    x_step = iter_y_r >>> iter_count_r;
    y_step = iter_x_r >>> iter_count_r;
    if (iter_mode_r == CORDIC_LIN) begin
      x_step = '0;
      z_step = z_t'(1) <<< (Z_FRAC - int'(iter_count_r));
    end else begin
      z_step = ATAN[iter_count_r];
    end
    iter_done = (iter_count_r == count_t'(N_ITER));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iter_busy_r   <= 1'b0;
      iter_count_r  <= '0;
      post_second_r <= 1'b0;
    end else if (cap_valid_r) begin
      iter_busy_r   <= 1'b1;
      iter_count_r  <= '0;
      post_second_r <= 1'b0;
    end else if (iter_busy_r) begin
      if (!iter_done) begin
        iter_count_r <= iter_count_r + 1'b1;
      end else if (!post_second_r) begin
        post_second_r <= 1'b1;
      end else begin
        iter_busy_r   <= 1'b0;
        iter_count_r  <= '0;
        post_second_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_valid_r) begin
      iter_mode_r <= cap_mode_r;
      iter_owner_r <= cap_owner_r;
      iter_x_r <= (cap_mode_r == CORDIC_LIN) ? lin_x : circ_x;
      iter_y_r <= (cap_mode_r == CORDIC_LIN) ? lin_y : circ_y;
      iter_z_r <= (cap_mode_r == CORDIC_LIN) ? '0 : circ_z;
      iter_shift_r <= lin_shift;
      iter_x_pos_r <= (cap_x_r > 0);
      iter_y_zero_r <= (cap_y_r == 0);
      iter_y_neg_r <= cap_y_r[Q_W-1];
    end else if (iter_busy_r && !iter_done) begin
      iter_x_r <= up ? iter_x_r - x_step : iter_x_r + x_step;
      iter_y_r <= up ? iter_y_r + y_step : iter_y_r - y_step;
      iter_z_r <= up ? iter_z_r - z_step : iter_z_r + z_step;
    end
  end

  // Compensate the circular gain with one shared shift-add constant
  xy_t   gain_in;
  gain_t gain_sum;
  q_t    gain_out;

  always_comb begin
    gain_in = post_second_r ? iter_y_r : iter_x_r;
    gain_sum = (gain_t'(gain_in) <<< 23) + (gain_t'(gain_in) <<< 21) - (gain_t'(gain_in) <<< 18)
        - (gain_t'(gain_in) <<< 15) - (gain_t'(gain_in) <<< 12) + (gain_t'(gain_in) <<< 10)
        + (gain_t'(gain_in) <<< 8) - (gain_t'(gain_in) <<< 4) - (gain_t'(gain_in) <<< 1)
        + (gain_t'(1) <<< (GAIN_FRAC + XY_GUARD - 1));
    gain_sum = gain_sum >>> (GAIN_FRAC + XY_GUARD);
    if (&gain_sum[GAIN_W-1:Q_W-1] || !(|gain_sum[GAIN_W-1:Q_W-1])) begin
      gain_out = gain_sum[Q_W-1:0];
    end else begin
      gain_out = gain_sum[GAIN_W-1] ? Q_MIN : Q_MAX;
    end
  end

  // Round the angle to Q12.20 turns and wrap it
  /* verilator lint_off UNUSEDSIGNAL */
  // The wrap to one turn drops the upper bits.
  z_t angle_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  q_t angle_out;

  always_comb begin
    angle_sum = (iter_z_r + z_t'(1 << (Z_FRAC - 20 - 1))) >>> (Z_FRAC - 20);
    angle_out = q_t'(signed'(angle_sum[19:0]));
  end

  // Scale the quotient back by the normalisation shifts
  localparam int unsigned QUOT_W = Z_W + 16;
  typedef logic signed [QUOT_W-1:0] quot_t;

  quot_t quotient_wide;
  q_t    quotient_out;
  logic  [5:0] right_shift;

  always_comb begin
    quotient_wide = '0;
    right_shift   = '0;
    if (iter_shift_r >= 0) begin
      if (iter_shift_r > 16) begin
        quotient_wide = iter_z_r[Z_W-1] ? {1'b1, {(QUOT_W - 1) {1'b0}}} : {1'b0, {(QUOT_W - 1) {1'b1}}};
      end else begin
        quotient_wide = quot_t'(iter_z_r) <<< iter_shift_r;
      end
    end else begin
      right_shift   = (iter_shift_r < -26) ? 6'd26 : 6'(-iter_shift_r);
      quotient_wide = (quot_t'(iter_z_r) + (quot_t'(1) <<< (right_shift - 1'b1))) >>> right_shift;
    end
    if (!iter_x_pos_r) begin
      quotient_out = iter_y_zero_r ? '0 : (iter_y_neg_r ? Q_MIN : Q_MAX);
    end else if (iter_y_zero_r) begin
      quotient_out = '0;
    end else if (&quotient_wide[QUOT_W-1:Q_W-1] || !(|quotient_wide[QUOT_W-1:Q_W-1])) begin
      quotient_out = quotient_wide[Q_W-1:0];
    end else begin
      quotient_out = quotient_wide[QUOT_W-1] ? Q_MIN : Q_MAX;
    end
  end

  // Register the results
  logic          out_valid_r;
  cordic_owner_e out_owner_r;
  q_t            out_x_r;
  q_t            out_y_r;
  q_t            out_z_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_owner_r <= OWN_NONE;
      out_x_r <= '0;
      out_y_r <= '0;
      out_z_r <= '0;
    end else begin
      out_valid_r <= iter_busy_r && post_second_r;
      if (iter_busy_r && iter_done && !post_second_r) begin
        out_owner_r <= iter_owner_r;
        unique case (iter_mode_r)
          CORDIC_ROT: begin
            out_x_r <= gain_out;
            out_z_r <= '0;
          end
          CORDIC_VEC: begin
            out_x_r <= gain_out;
            out_z_r <= angle_out;
          end
          default: begin
            out_x_r <= '0;
            out_z_r <= quotient_out;
          end
        endcase
      end
      if (iter_busy_r && post_second_r) begin
        out_y_r <= (iter_mode_r == CORDIC_ROT) ? gain_out : '0;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_owner = out_owner_r;
  assign o_x = out_x_r;
  assign o_y = out_y_r;
  assign o_z = out_z_r;

`ifndef SYNTHESIS
  // Hold the checks until the first reset, because the state before it is
  // random in simulation and the top releases its reset through a synchronizer.
  /* verilator lint_off PROCASSINIT */
  // The flag lives only in simulation and must start clear before any reset.
  bit checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_clk) begin
    if (!i_rst_n) checks_on <= 1'b1;
  end

  // Check the slots and the latency
  a_request_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_req |-> slot_match)
  else
    $error(
        "imb_cordic: request by owner %0d mode %0d at clock %0d after F is outside its slot",
        i_owner,
        i_mode,
        slot_clock_r
    );

  a_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) accept |-> !cap_valid_r && !iter_busy_r)
  else $error("imb_cordic: request while an operation is running");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) accept |-> ##CORDIC_LAT o_valid)
  else $error("imb_cordic: result not valid CORDIC_LAT clocks after the request");

  a_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_valid |=> !o_valid)
  else $error("imb_cordic: valid longer than one clock");
`endif

endmodule
