// Current and DC-link comparators
module imb_prot_cmp
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic [     PROT_THR_W-1:0]                 i_oc_hi,
    input  logic [     PROT_THR_W-1:0]                 i_oc_lo,
    input  logic [     PROT_THR_W-1:0]                 i_dc_ov,
    input  logic [     PROT_THR_W-1:0]                 i_dc_uv,
    input  logic [    PROT_HYST_W-1:0]                 i_hyst,
    input  logic [PROT_OC_BLANK_W-1:0]                 i_oc_blank,
    input  logic                                       i_valid,
    input  logic                                       i_group,
    input  logic [    PROT_N_LANE-1:0][PROT_THR_W-1:0] i_value,
    input  logic [           N_PH-1:0]                 i_edge,
    output logic [      PROT_N_OC-1:0]                 o_oc,
    output logic [                1:0]                 o_ov,
    output logic                                       o_uv
);

  localparam int unsigned CMP_W = PROT_THR_W + 2;
  localparam int unsigned DC_LANE = 2;

  typedef logic signed [CMP_W-1:0] cmp_t;

  logic [N_PH-1:0][PROT_OC_BLANK_W-1:0] blank_r;
  logic [PROT_N_OC-1:0] oc_r;
  logic [1:0] ov_r;
  logic uv_r;

  logic [N_PH-1:0] blanked;
  cmp_t hyst;
  cmp_t oc_hi;
  cmp_t oc_lo;
  cmp_t oc_hi_release;
  cmp_t oc_lo_release;
  cmp_t dc_ov;
  cmp_t dc_ov_release;
  cmp_t dc_uv;
  cmp_t dc_uv_release;
  cmp_t total;
  cmp_t [PROT_N_LANE-1:0] value;
  logic [PROT_N_LANE-1:0] lane_set;
  logic [PROT_N_LANE-1:0] lane_release;
  logic [PROT_N_OC-1:0] oc_take;
  logic [PROT_N_OC-1:0] oc_blanked;

  // blank each phase after a switching edge
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < int'(N_PH); p++) begin
      if (!i_rst_n) begin
        blank_r[p] <= '0;
      end else if (i_edge[p] && i_oc_blank != '0) begin
        blank_r[p] <= i_oc_blank - 1'b1;
      end else if (blank_r[p] != '0) begin
        blank_r[p] <= blank_r[p] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < int'(N_PH); p++) begin
      blanked[p] = (i_edge[p] && i_oc_blank != '0) || blank_r[p] != '0;
    end
  end

  // thresholds and release points
  assign hyst = cmp_t'({1'b0, i_hyst});
  assign oc_hi = cmp_t'($signed(i_oc_hi));
  assign oc_lo = cmp_t'($signed(i_oc_lo));
  assign dc_ov = cmp_t'($signed(i_dc_ov));
  assign dc_uv = cmp_t'($signed(i_dc_uv));
  assign oc_hi_release = oc_hi - hyst;
  assign oc_lo_release = oc_lo + hyst;
  assign dc_ov_release = dc_ov - hyst;
  assign dc_uv_release = dc_uv + hyst;

  // Lanes 2 and 3 carry the half-links in the second group, so they compare
  // against the over-voltage limit there and never against the low bound.
  always_comb begin
    for (int l = 0; l < int'(PROT_N_LANE); l++) begin
      value[l] = cmp_t'($signed(i_value[l]));
      if (i_group && l >= int'(DC_LANE)) begin
        lane_set[l] = value[l] > dc_ov;
        lane_release[l] = value[l] <= dc_ov_release;
      end else begin
        lane_set[l] = value[l] > oc_hi || value[l] < oc_lo;
        lane_release[l] = value[l] <= oc_hi_release && value[l] >= oc_lo_release;
      end
    end
  end

  assign total = value[DC_LANE] + value[DC_LANE+1];

  // channels 3 and 6 are phase a, 4 and 7 phase b, 5 and 8 phase c
  always_comb begin
    for (int i = 0; i < int'(PROT_N_OC); i++) begin
      oc_blanked[i] = blanked[i%N_PH];
      oc_take[i] = i_valid && !oc_blanked[i] && (i_group == (i >= int'(PROT_N_LANE)));
    end
  end

  // update each comparator when its value arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oc_r <= '0;
      ov_r <= '0;
      uv_r <= 1'b0;
    end else begin
      for (int i = 0; i < int'(PROT_N_OC); i++) begin
        if (oc_take[i]) begin
          oc_r[i] <= oc_r[i] ? !lane_release[i%PROT_N_LANE] : lane_set[i%PROT_N_LANE];
        end
      end
      if (i_valid && i_group) begin
        for (int h = 0; h < 2; h++) begin
          ov_r[h] <= ov_r[h] ? !lane_release[DC_LANE+h] : lane_set[DC_LANE+h];
        end
        uv_r <= uv_r ? !(total >= dc_uv_release) : total < dc_uv;
      end
    end
  end

  assign o_oc = oc_r;
  assign o_ov = ov_r;
  assign o_uv = uv_r;

`ifndef SYNTHESIS
  // comparators move only when a value of their group arrives
  a_dc_on_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_group) |=> $stable(
      ov_r
  ) && $stable(
      uv_r
  ));

  a_oc_on_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |=> $stable(oc_r));
`endif

endmodule
