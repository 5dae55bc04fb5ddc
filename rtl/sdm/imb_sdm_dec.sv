// Time-multiplexed sinc3 decimator
module imb_sdm_dec
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_push,
    input  logic  [       N_CH-1:0] i_bits,
    input  logic                    i_first,
    input  logic                    i_ok,
    input  norm_t                   i_norm,
    input  logic                    i_abort,
    input  logic  [  SDM_RUN_W-1:0] i_sat_run,
    input  logic  [SDM_STUCK_W-1:0] i_stuck_limit,
    output raw_t  [       N_CH-1:0] o_acc,
    output logic  [      RAW_W-1:0] o_cube,
    output norm_t                   o_win_norm,
    output logic                    o_start,
    output logic                    o_done,
    output logic                    o_lost,
    output logic  [       N_CH-1:0] o_sat_run,
    output logic  [       N_CH-1:0] o_stuck,
    output logic                    o_sat_evt,
    output logic                    o_stuck_evt
);

  localparam int unsigned N_GRP = 4;
  localparam int unsigned GRP_CH = 3;
  localparam int unsigned SEG_W = 2;
  localparam int unsigned D2_W = 3;
  localparam int unsigned D1_W = OSR_W + 1;
  localparam int unsigned WEIGHT_W = 17;
  localparam int unsigned RUN_W = SDM_STUCK_W + 1;

  typedef struct packed {
    logic ok;
    logic first;
    logic [N_CH-1:0] bits;
  } entry_t;

  // bit queue
  entry_t [1:0] queue_r;
  logic wr_ptr_r;
  logic rd_ptr_r;
  logic [1:0] count_r;

  // channel rotation and the bit in work
  logic [1:0] rot_r;
  logic cur_valid_r;
  logic cur_win_r;
  logic cur_first_r;
  logic cur_last_r;
  logic [N_GRP-1:0][GRP_CH-1:0] cur_bits_r;

  // sinc3 weight generator
  logic active_r;
  norm_t win_norm_r;
  logic [SEG_W-1:0] seg_r;
  logic [OSR_W-1:0] pos_r;
  logic signed [D2_W-1:0] d2_r;
  logic signed [D1_W-1:0] d1_r;
  logic [WEIGHT_W-1:0] weight_r;
  logic [RAW_W-1:0] cube_r;

  // per-channel sums and run lengths
  raw_t [N_GRP-1:0][GRP_CH-1:0] acc_r;
  logic [N_GRP-1:0][GRP_CH-1:0][RUN_W-1:0] run_r;
  logic [N_GRP-1:0][GRP_CH-1:0] prev_bit_r;
  logic [N_GRP-1:0][GRP_CH-1:0] sat_run_r;
  logic [N_GRP-1:0][GRP_CH-1:0] stuck_r;

  entry_t head;
  logic pop;
  logic start;
  logic drop;
  logic advance;

  logic pos_wrap;
  logic [OSR_W-1:0] pos_nxt;
  logic [SEG_W-1:0] seg_nxt;
  logic signed [D2_W-1:0] impulse;
  logic signed [D2_W-1:0] d2_nxt;
  logic signed [D1_W-1:0] d1_nxt;
  logic [WEIGHT_W-1:0] weight_nxt;
  logic last_nxt;

  raw_t [GRP_CH-1:0] acc_nxt;
  logic [GRP_CH-1:0][RUN_W-1:0] run_nxt;
  logic [GRP_CH-1:0] sat_run_nxt;
  logic [GRP_CH-1:0] stuck_nxt;

  // queue the captured bits
  assign head = queue_r[rd_ptr_r];
  assign pop = (rot_r == 2'd3) && (count_r != 2'd0);
  assign o_lost = i_push && (count_r == 2'd2) && !pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
      count_r  <= '0;
    end else begin
      if (pop) begin
        rd_ptr_r <= !rd_ptr_r;
      end
      if (i_push && !o_lost) begin
        wr_ptr_r <= !wr_ptr_r;
      end
      count_r <= count_r + 2'((i_push && !o_lost) ? 1 : 0) - 2'(pop ? 1 : 0);
    end
  end

  // A bit that finds the queue full is dropped, and the newest entry is
  // marked bad so that the window around the gap is aborted.
  always_ff @(posedge i_clk) begin
    if (o_lost) begin
      queue_r[!wr_ptr_r].ok <= 1'b0;
    end else if (i_push) begin
      queue_r[wr_ptr_r] <= '{ok: i_ok, first: i_first, bits: i_bits};
    end
  end

  // turn the channel groups over every four clocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_r <= '0;
    end else begin
      rot_r <= rot_r + 2'd1;
    end
  end

  // decode the popped bit
  assign start = pop && head.first && head.ok;
  assign drop = pop && !head.ok;
  assign advance = pop && head.ok && !head.first && active_r;

  // step the weight to the next bit
  assign pos_wrap = (pos_r == win_norm_r.osr - 1'b1);
  assign pos_nxt = pos_wrap ? '0 : pos_r + 1'b1;
  assign seg_nxt = seg_r + SEG_W'(pos_wrap);

  always_comb begin
    impulse = '0;
    if (pos_nxt == OSR_W'(1)) begin
      case (seg_nxt)
        2'd0: impulse = 3'sd1;
        2'd1: impulse = -3'sd3;
        default: impulse = 3'sd3;
      endcase
    end
  end

  assign d2_nxt = d2_r + impulse;
  assign d1_nxt = d1_r + D1_W'(d2_nxt);
  assign weight_nxt = weight_r + WEIGHT_W'(d1_nxt);
  assign last_nxt = (seg_nxt == 2'd2) && (pos_nxt == win_norm_r.osr - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      win_norm_r <= SDM_NORM_RESET;
      seg_r <= '0;
      pos_r <= '0;
      d2_r <= '0;
      d1_r <= '0;
      weight_r <= '0;
      cube_r <= '0;
    end else if (i_abort || drop) begin
      active_r <= 1'b0;
    end else if (start) begin
      active_r <= 1'b1;
      win_norm_r <= i_norm;
      seg_r <= '0;
      pos_r <= '0;
      d2_r <= '0;
      d1_r <= '0;
      weight_r <= '0;
      cube_r <= '0;
    end else if (advance) begin
      active_r <= !last_nxt;
      seg_r <= seg_nxt;
      pos_r <= pos_nxt;
      d2_r <= d2_nxt;
      d1_r <= d1_nxt;
      weight_r <= weight_nxt;
      cube_r <= cube_r + RAW_W'(weight_nxt);
    end
  end

  // load the next bit at the end of a rotation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_win_r   <= 1'b0;
      cur_first_r <= 1'b0;
      cur_last_r  <= 1'b0;
    end else if (rot_r == 2'd3) begin
      cur_valid_r <= pop;
      cur_win_r   <= !i_abort && (start || advance);
      cur_first_r <= start;
      cur_last_r  <= advance && last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      cur_bits_r <= head.bits;
    end
  end

  // add or subtract the weight for three channels
  always_comb begin
    for (int j = 0; j < GRP_CH; j++) begin
      if (cur_first_r) begin
        acc_nxt[j] = '0;
      end else if (cur_bits_r[rot_r][j]) begin
        acc_nxt[j] = acc_r[rot_r][j] + RAW_W'(weight_r);
      end else begin
        acc_nxt[j] = acc_r[rot_r][j] - RAW_W'(weight_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cur_valid_r && cur_win_r) begin
      acc_r[rot_r] <= acc_nxt;
    end
  end

  // measure runs of identical bits
  always_comb begin
    for (int j = 0; j < GRP_CH; j++) begin
      if (cur_bits_r[rot_r][j] != prev_bit_r[rot_r][j]) begin
        run_nxt[j] = RUN_W'(1);
      end else if (run_r[rot_r][j] != '1) begin
        run_nxt[j] = run_r[rot_r][j] + 1'b1;
      end else begin
        run_nxt[j] = run_r[rot_r][j];
      end
      sat_run_nxt[j] = (i_sat_run != '0) && (run_nxt[j] > RUN_W'(i_sat_run));
      stuck_nxt[j]   = (i_stuck_limit != '0) && (run_nxt[j] > RUN_W'(i_stuck_limit));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
      prev_bit_r <= '0;
      sat_run_r <= '0;
      stuck_r <= '0;
    end else if (cur_valid_r) begin
      run_r[rot_r] <= run_nxt;
      prev_bit_r[rot_r] <= cur_bits_r[rot_r];
      sat_run_r[rot_r] <= sat_run_nxt;
      stuck_r[rot_r] <= stuck_nxt;
    end
  end

  assign o_sat_evt = cur_valid_r && ((sat_run_nxt & ~sat_run_r[rot_r]) != '0);
  assign o_stuck_evt = cur_valid_r && ((stuck_nxt & ~stuck_r[rot_r]) != '0);

  // outputs
  assign o_acc = acc_r;
  assign o_cube = cube_r;
  assign o_win_norm = win_norm_r;
  assign o_start = start && !i_abort;
  assign o_done = (rot_r == 2'd3) && cur_valid_r && cur_win_r && cur_last_r;
  assign o_sat_run = sat_run_r;
  assign o_stuck = stuck_r;

`ifndef SYNTHESIS
  // queue bounds
  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'd2;
  endproperty
  a_count_range :
  assert property (p_count_range);

  property p_pop_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != 2'd0);
  endproperty
  a_pop_nonempty :
  assert property (p_pop_nonempty);

  // a complete window weighs exactly R^3 and ends on a zero weight
  property p_cube;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> (int'(cube_r) == int'(win_norm_r.osr) ** 3) && (weight_r == '0);
  endproperty
  a_cube :
  assert property (p_cube);

  // count in one clocked block, as the bound cover points do
  // verilator coverage_off
  always @(posedge i_clk) begin
    c_lost : cover (i_rst_n && $sampled(o_lost));
    c_backlog : cover (i_rst_n && $sampled(count_r == 2'd2));
  end
  // verilator coverage_on
`endif

endmodule
