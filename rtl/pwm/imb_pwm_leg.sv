// NPC leg sequencer
module imb_pwm_leg
  import imb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic       [DT_W-1:0] i_dead_less,
    input  leg_state_e            i_target,
    input  logic       [     3:0] i_gate,
    output logic       [     3:0] o_gate_nxt
);

  // switch positions in the nibble
  localparam int unsigned S1 = 3;
  localparam int unsigned S2 = 2;
  localparam int unsigned S3 = 1;
  localparam int unsigned S4 = 0;

  logic [3:0][DT_W-1:0] low_r;
  logic [3:0] settled;

  // A switch is settled once it has been low for the dead time, counting
  // the current clock, so its complement may rise in the next clock.
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      settled[k] = !i_gate[k] && (low_r[k] >= i_dead_less);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      if (!i_rst_n || i_gate[k]) low_r[k] <= '0;
      else if (low_r[k] != '1) low_r[k] <= low_r[k] + 1'b1;
    end
  end

  // step one switch towards the target
  always_comb begin
    o_gate_nxt = i_gate;
    case (i_gate)
      LEG_P: begin
        if (i_target != LEG_P) o_gate_nxt = LEG_S2;
      end
      LEG_N: begin
        if (i_target != LEG_N) o_gate_nxt = LEG_S3;
      end
      LEG_O: begin
        case (i_target)
          LEG_P:   if (settled[S4]) o_gate_nxt = LEG_S2;
          LEG_N:   if (settled[S1]) o_gate_nxt = LEG_S3;
          LEG_OFF: o_gate_nxt = {1'b0, !settled[S1], !settled[S4], 1'b0};
          default: o_gate_nxt = LEG_O;
        endcase
      end
      LEG_S2: begin
        case (i_target)
          LEG_P:   if (settled[S3]) o_gate_nxt = LEG_P;
          LEG_OFF: if (settled[S1]) o_gate_nxt = LEG_OFF;
          default: if (settled[S1]) o_gate_nxt = LEG_O;
        endcase
      end
      LEG_S3: begin
        case (i_target)
          LEG_N:   if (settled[S2]) o_gate_nxt = LEG_N;
          LEG_OFF: if (settled[S4]) o_gate_nxt = LEG_OFF;
          default: if (settled[S4]) o_gate_nxt = LEG_O;
        endcase
      end
      LEG_OFF: begin
        case (i_target)
          LEG_P:   if (settled[S4]) o_gate_nxt = LEG_S2;
          LEG_N:   if (settled[S1]) o_gate_nxt = LEG_S3;
          LEG_O:   o_gate_nxt = {1'b0, settled[S4], settled[S1], 1'b0};
          default: o_gate_nxt = LEG_OFF;
        endcase
      end
      // drop the outer pair of a state the interlock never lets through
      default: o_gate_nxt = i_gate & 4'b0110;
    endcase
  end

`ifndef SYNTHESIS
  // never step straight between P and N
  a_no_p_to_n :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((i_gate == LEG_P && o_gate_nxt == LEG_N) || (i_gate == LEG_N && o_gate_nxt == LEG_P)));
  a_off_never_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_target == LEG_OFF |-> (o_gate_nxt & ~i_gate) == '0);
`endif

endmodule
