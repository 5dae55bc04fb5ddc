// Automatic offset measurement
module imb_sdm_ofs
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic [   SDM_CH_W-1:0] i_ch,
    input  logic [SDM_OFS_N_W-1:0] i_n,
    input  logic                   i_gates_off,
    input  logic                   i_norm_valid,
    input  q_t   [       N_CH-1:0] i_norm,
    output logic                   o_ofs_wr,
    output logic [   SDM_CH_W-1:0] o_ofs_ch,
    output q_t                     o_ofs_val,
    output logic                   o_busy,
    output logic                   o_done,
    output logic                   o_abort,
    output logic [           15:0] o_samples,
    output logic                   o_done_evt,
    output logic                   o_abort_evt
);

  localparam int unsigned N_MAX = (1 << SDM_OFS_N_W) - 1;
  localparam int unsigned SUM_W = Q_W + N_MAX;
  localparam int unsigned COUNT_W = N_MAX + 1;
  localparam logic [SDM_CH_W-1:0] CH_LAST = SDM_CH_W'(CH_VN);

  typedef enum logic [1:0] {
    OFS_IDLE,
    OFS_SUM,
    OFS_SHIFT,
    OFS_WRITE
  } ofs_state_e;

  ofs_state_e state_r;
  logic start_prev_r;
  logic [SDM_CH_W-1:0] ch_r;
  logic [SDM_OFS_N_W-1:0] n_r;
  logic [SDM_OFS_N_W-1:0] shift_r;
  logic [COUNT_W-1:0] count_r;
  logic signed [SUM_W-1:0] sum_r;
  logic done_r;
  logic abort_r;

  logic start_edge;
  logic start_bad;
  logic keep;
  logic last_sample;
  logic [COUNT_W-1:0] count_last;
  logic signed [SUM_W-1:0] bias;
  q_t sample;

  // run conditions
  assign start_edge = i_start && !start_prev_r;
  assign start_bad = !i_gates_off || (i_ch > CH_LAST);
  assign keep = i_start && i_gates_off && (i_ch == ch_r) && (i_n == n_r);

  // 2^N samples, with half an LSB of the mean preloaded for rounding
  assign count_last = (COUNT_W'(1) << n_r) - 1'b1;
  assign last_sample = (count_r == count_last);
  assign bias = (i_n == '0) ? '0 : (SUM_W'(1) << (i_n - 1'b1));
  assign sample = i_norm[ch_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_prev_r <= 1'b0;
    end else begin
      start_prev_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= OFS_IDLE;
      ch_r <= '0;
      n_r <= '0;
      shift_r <= '0;
      count_r <= '0;
      done_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      case (state_r)
        OFS_IDLE: begin
          if (start_edge) begin
            ch_r <= i_ch;
            n_r <= i_n;
            count_r <= '0;
            done_r <= 1'b0;
            abort_r <= start_bad;
            state_r <= start_bad ? OFS_IDLE : OFS_SUM;
          end
        end
        OFS_SUM: begin
          if (!keep) begin
            abort_r <= 1'b1;
            state_r <= OFS_IDLE;
          end else if (i_norm_valid) begin
            count_r <= count_r + 1'b1;
            if (last_sample) begin
              shift_r <= n_r;
              state_r <= OFS_SHIFT;
            end
          end
        end
        OFS_SHIFT: begin
          if (shift_r == '0) begin
            done_r  <= 1'b1;
            state_r <= OFS_WRITE;
          end else begin
            shift_r <= shift_r - 1'b1;
          end
        end
        default: begin
          state_r <= OFS_IDLE;
        end
      endcase
    end
  end

  // accumulate, then divide by 2^N one bit per clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else if (state_r == OFS_IDLE && start_edge) begin
      sum_r <= bias;
    end else if (state_r == OFS_SUM && keep && i_norm_valid) begin
      sum_r <= sum_r + SUM_W'(sample);
    end else if (state_r == OFS_SHIFT && shift_r != '0) begin
      sum_r <= sum_r >>> 1;
    end
  end

  // outputs
  assign o_ofs_wr = (state_r == OFS_WRITE);
  assign o_ofs_ch = ch_r;
  assign o_ofs_val = q_t'(sum_r[Q_W-1:0]);
  assign o_busy = (state_r != OFS_IDLE);
  assign o_done = done_r;
  assign o_abort = abort_r;
  assign o_samples = 16'(count_r);
  assign o_done_evt = o_ofs_wr;
  assign o_abort_evt = (state_r == OFS_IDLE && start_edge && start_bad)
      || (state_r == OFS_SUM && !keep);

`ifndef SYNTHESIS
  // one write per run, from a finished sum
  property p_write_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_ofs_wr |=> !o_ofs_wr;
  endproperty
  a_write_once :
  assert property (p_write_once);

  property p_write_channel;
    @(posedge i_clk) disable iff (!i_rst_n) o_ofs_wr |-> (o_ofs_ch <= CH_LAST);
  endproperty
  a_write_channel :
  assert property (p_write_channel);

  // the mean of 32-bit samples fits 32 bits
  property p_mean_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_ofs_wr |-> (sum_r[SUM_W-1:Q_W-1] == '0 || sum_r[SUM_W-1:Q_W-1] == '1);
  endproperty
  a_mean_range :
  assert property (p_mean_range);
`endif

endmodule
