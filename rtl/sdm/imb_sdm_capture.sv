// Modulator clock and bit capture
module imb_sdm_capture
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  norm_t            i_norm,
    input  logic             i_sd_clk_s,
    input  logic  [N_CH-1:0] i_sd_data_s,
    input  logic             i_apex,
    input  cnt_t             i_to_apex,
    output logic             o_sd_clk,
    output logic             o_push,
    output logic  [N_CH-1:0] o_bits,
    output logic             o_first,
    output logic             o_ok,
    output norm_t            o_norm,
    output logic             o_norm_err,
    output logic             o_norm_rej,
    output logic             o_clk_missing
);

  localparam int unsigned GAP_W = 5;
  localparam int unsigned SPACE_W = 3;
  localparam int unsigned LEAD_W = OSR_W + 3;
  localparam logic [SPACE_W-1:0] SPACE_MIN = 3'd3;
  localparam logic [SPACE_W-1:0] SPACE_MAX = 3'd5;

  logic [1:0] div_r;
  logic sd_clk_prev_r;
  logic [GAP_W-1:0] gap_r;
  logic [SPACE_W-1:0] space_r;
  norm_t norm_r;
  logic norm_err_r;
  logic arm_r;
  logic want_r;

  logic rise;
  logic fall;
  logic osr_ok;
  logic [LEAD_W-1:0] lead;
  logic reached;

  // divide the system clock by four
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_r <= '0;
    end else begin
      div_r <= div_r + 2'd1;
    end
  end

  assign o_sd_clk = div_r[1];

  // find return-clock edges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sd_clk_prev_r <= 1'b0;
    end else begin
      sd_clk_prev_r <= i_sd_clk_s;
    end
  end

  assign rise = i_sd_clk_s & ~sd_clk_prev_r;
  assign fall = ~i_sd_clk_s & sd_clk_prev_r;

  // count clocks since the last edge of either polarity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (rise || fall) begin
      gap_r <= '0;
    end else if (!gap_r[GAP_W-1]) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  assign o_clk_missing = gap_r[GAP_W-1];

  // count clocks between capture edges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      space_r <= '1;
    end else if (fall) begin
      space_r <= 3'd1;
    end else if (space_r != '1) begin
      space_r <= space_r + 1'b1;
    end
  end

  // latch the norm word at every apex
  assign osr_ok = (i_norm.osr >= OSR_W'(SDM_OSR_MIN)) && (i_norm.osr <= OSR_W'(SDM_OSR_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_r <= SDM_NORM_RESET;
      norm_err_r <= 1'b0;
    end else if (i_apex) begin
      norm_err_r <= !osr_ok;
      if (osr_ok) begin
        norm_r <= i_norm;
      end
    end
  end

  assign o_norm = norm_r;
  assign o_norm_err = norm_err_r;
  assign o_norm_rej = i_apex && !osr_ok;

  // arm at the apex, start the window 6R clocks before the next one
  assign lead = (LEAD_W'(norm_r.osr) << 2) + (LEAD_W'(norm_r.osr) << 1);
  assign reached = want_r || (arm_r && (i_to_apex <= CNT_W'(lead)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_r  <= 1'b0;
      want_r <= 1'b0;
    end else if (i_apex) begin
      arm_r  <= 1'b1;
      want_r <= 1'b0;
    end else if (reached) begin
      arm_r  <= 1'b0;
      want_r <= !fall;
    end
  end

  // hand every captured bit to the decimator
  assign o_push = fall;
  assign o_bits = i_sd_data_s;
  assign o_first = reached && !i_apex;
  assign o_ok = (space_r >= SPACE_MIN) && (space_r <= SPACE_MAX);

`ifndef SYNTHESIS
  // the apex countdown is steady between apexes
  property p_to_apex_steady;
    @(posedge i_clk) disable iff (!i_rst_n) (arm_r && !i_apex && i_to_apex == CNT_W'(1)) |=> i_apex;
  endproperty
  a_to_apex_steady :
  assert property (p_to_apex_steady);

  property p_divider;
    @(posedge i_clk) disable iff (!i_rst_n) (div_r == 2'd3) |=> (div_r == 2'd0);
  endproperty
  a_divider :
  assert property (p_divider);
`endif

endmodule
