// Fast sinc2 filters
module imb_prot_sinc2
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [PROT_SHIFT_W-1:0]                 i_shift,
    input  logic                                    i_bit_push,
    input  logic [ PROT_N_FILT-1:0]                 i_bits,
    output logic                                    o_valid,
    output logic                                    o_group,
    output logic [ PROT_N_LANE-1:0][PROT_THR_W-1:0] o_value
);

  localparam int unsigned K_W = PROT_SHIFT_MAX;
  localparam int unsigned W_W = K_W + 1;
  localparam int unsigned ACC_W = 2 * PROT_SHIFT_MAX + 2;
  localparam logic [PROT_SHIFT_W-1:0] SHIFT_RESET = PROT_SHIFT_W'(PROT_CFG_RESET[7]);

  typedef logic signed [ACC_W-1:0] acc_t;

  logic [PROT_SHIFT_W-1:0] shift_r;
  logic [K_W-1:0] k_r;
  logic half_r;
  logic warm_r;
  logic step1_r;
  logic restart_r;
  logic [PROT_N_LANE-1:0] bits1_r;
  acc_t [PROT_N_FILT-1:0] acc0_r;
  acc_t [PROT_N_FILT-1:0] acc1_r;

  logic [PROT_SHIFT_W-1:0] shift_cfg;
  logic step;
  logic restart;
  logic last;
  logic [K_W-1:0] k_last;
  logic [W_W-1:0] w_first;
  logic [W_W-1:0] w_second;
  logic [PROT_N_LANE-1:0] lane_bit;
  acc_t [PROT_N_LANE-1:0] sum_first;
  acc_t [PROT_N_LANE-1:0] sum_second;

  // clamp the decimation to the supported range
  always_comb begin
    if (i_shift < PROT_SHIFT_W'(PROT_SHIFT_MIN)) shift_cfg = PROT_SHIFT_W'(PROT_SHIFT_MIN);
    else if (i_shift > PROT_SHIFT_W'(PROT_SHIFT_MAX)) shift_cfg = PROT_SHIFT_W'(PROT_SHIFT_MAX);
    else shift_cfg = i_shift;
  end

  // Channels 3 to 6 step in the push clock and channels 7 to 10 in the clock
  // after it. The shared count moves with the second group, and a restart
  // decided in the push clock is carried to the second group.
  assign step = i_bit_push || step1_r;
  assign restart = step1_r ? restart_r : (shift_cfg != shift_r);
  assign k_last = K_W'((1 << shift_r) - 1);
  assign last = k_r == k_last;

  // Bit k of a block weighs k in the filter that starts there and R - k in
  // the filter that ends there, giving the triangle 1 .. R .. 1.
  assign w_first = W_W'(k_r);
  assign w_second = W_W'(1 << shift_r) - W_W'(k_r);

  assign lane_bit = step1_r ? bits1_r : i_bits[PROT_N_LANE-1:0];

  for (genvar l = 0; l < PROT_N_LANE; l++) begin : g_lane
    acc_t first_acc;
    acc_t second_acc;
    acc_t w_first_s;
    acc_t w_second_s;

    // pick the two accumulators of this lane's channel
    always_comb begin
      if (step1_r) begin
        first_acc  = half_r ? acc1_r[l+PROT_N_LANE] : acc0_r[l+PROT_N_LANE];
        second_acc = half_r ? acc0_r[l+PROT_N_LANE] : acc1_r[l+PROT_N_LANE];
      end else begin
        first_acc  = half_r ? acc1_r[l] : acc0_r[l];
        second_acc = half_r ? acc0_r[l] : acc1_r[l];
      end
    end

    assign w_first_s = acc_t'(w_first);
    assign w_second_s = acc_t'(w_second);
    assign sum_first[l] = lane_bit[l] ? first_acc + w_first_s : first_acc - w_first_s;
    assign sum_second[l] = lane_bit[l] ? second_acc + w_second_s : second_acc - w_second_s;

    // scale to a full scale of 4096 for every decimation
    assign o_value[l] = PROT_THR_W'(sum_second[l] <<< (2 * (PROT_SHIFT_MAX - 32'(shift_r))));
  end

  // accumulate the group of this clock
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < int'(PROT_N_FILT); c++) begin
      if (!i_rst_n) begin
        acc0_r[c] <= '0;
        acc1_r[c] <= '0;
      end else if (step && (step1_r == (c >= int'(PROT_N_LANE)))) begin
        if (restart) begin
          acc0_r[c] <= '0;
          acc1_r[c] <= '0;
        end else if (half_r) begin
          acc1_r[c] <= sum_first[c%PROT_N_LANE];
          acc0_r[c] <= last ? '0 : sum_second[c%PROT_N_LANE];
        end else begin
          acc0_r[c] <= sum_first[c%PROT_N_LANE];
          acc1_r[c] <= last ? '0 : sum_second[c%PROT_N_LANE];
        end
      end
    end
  end

  // hold the second group's bits and the restart decision for one clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step1_r   <= 1'b0;
      restart_r <= 1'b0;
      bits1_r   <= '0;
      shift_r   <= SHIFT_RESET;
    end else begin
      step1_r <= i_bit_push;
      if (i_bit_push) begin
        restart_r <= restart;
        bits1_r   <= i_bits[PROT_N_FILT-1:PROT_N_LANE];
        if (restart) shift_r <= shift_cfg;
      end
    end
  end

  // advance the bit count after the second group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_r <= '0;
      half_r <= 1'b0;
      warm_r <= 1'b0;
    end else if (step1_r) begin
      if (restart_r) begin
        k_r <= '0;
        half_r <= 1'b0;
        warm_r <= 1'b0;
      end else if (last) begin
        k_r <= '0;
        half_r <= !half_r;
        warm_r <= 1'b1;
      end else begin
        k_r <= k_r + 1'b1;
      end
    end
  end

  // a value leaves at the last bit of a block once both halves are filled
  assign o_valid = step && last && warm_r && !restart;
  assign o_group = step1_r;

`ifndef SYNTHESIS
  // the second group needs a free clock after every push
  a_push_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bit_push |=> !i_bit_push);
`endif

endmodule
