// Double-buffered coefficient bank
module imb_regs_bank #(
    parameter int unsigned WORDS = 1,
    parameter logic [WORDS-1:0][31:0] RESET = '0,
    parameter logic [WORDS-1:0][31:0] WMASK = '0,
    localparam int unsigned IDX_W = 6
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_wr,
    input  logic [IDX_W-1:0]       i_word,
    input  logic [     31:0]       i_wdata,
    input  logic [     31:0]       i_wmask,
    input  logic                   i_lock,
    input  logic                   i_copy,
    input  logic                   i_ofs_wr,
    input  logic [IDX_W-1:0]       i_ofs_word,
    input  logic [     31:0]       i_ofs_val,
    output logic [WORDS-1:0][31:0] o_pending,
    output logic [WORDS-1:0][31:0] o_active
);

  logic [WORDS-1:0][31:0] pending_r;
  logic [WORDS-1:0][31:0] active_r;

  // write the pending copy from the host or the auto offset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= RESET;
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        if (i_wr && i_word == IDX_W'(w)) begin
          pending_r[w] <= (pending_r[w] & ~i_wmask) | (i_wdata & i_wmask);
        end else if (i_ofs_wr && i_ofs_word == IDX_W'(w)) begin
          pending_r[w] <= i_ofs_val;
        end
      end
    end
  end

  // The offset lands in the active copy too, and beats the commit copy of
  // the same word so that both copies end up equal.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= RESET;
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        if (i_ofs_wr && i_ofs_word == IDX_W'(w)) begin
          active_r[w] <= i_ofs_val;
        end else if (i_copy) begin
          active_r[w] <= pending_r[w];
        end
      end
    end
  end

  // keep read-only bits at their reset value
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      o_pending[w] = (pending_r[w] & WMASK[w]) | (RESET[w] & ~WMASK[w]);
      o_active[w]  = (active_r[w] & WMASK[w]) | (RESET[w] & ~WMASK[w]);
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_no_write_while_locked :
  assert property (disable iff (!i_rst_n) !(i_wr && i_lock));

  a_word_in_range :
  assert property (disable iff (!i_rst_n) i_wr |-> 32'(i_word) < WORDS);

  a_pending_frozen :
  assert property (disable iff (!i_rst_n) i_lock && !i_ofs_wr |=> $stable(pending_r));

  a_copy_takes_whole_bank :
  assert property (disable iff (!i_rst_n) i_copy && !i_ofs_wr |=> active_r == $past(pending_r));

  a_active_only_on_copy_or_offset :
  assert property (disable iff (!i_rst_n) !i_copy && !i_ofs_wr |=> $stable(active_r));
`endif

`ifdef FORMAL
  // The flag starts at 0 in the solver only, to skip $past of the first step.
  logic formal_past_r = 1'b0;

  always_ff @(posedge i_clk) begin
    formal_past_r <= 1'b1;
    f_no_write_while_locked : assert (!(i_rst_n && i_wr && i_lock));
    if (formal_past_r && $past(i_rst_n) && !$past(i_copy) && !$past(i_ofs_wr)) begin
      f_active_stable : assert (active_r == $past(active_r));
    end
    if (formal_past_r && $past(i_rst_n) && $past(i_copy) && !$past(i_ofs_wr)) begin
      f_copy_whole : assert (active_r == $past(pending_r));
    end
  end
`endif

endmodule
