// Multiply-accumulate engine
module imb_eng
  import imb_pkg::*;
  import imb_sched_pkg::*;
#(
    parameter int unsigned N_STEPS = 1,
    parameter int unsigned N_A_EXT = 1,
    parameter int unsigned N_B_EXT = 1,
    parameter int unsigned N_COEF = 1,
    parameter int unsigned N_REGS = 64,
    parameter logic [N_REGS-1:0][31:0] REG_RESET = '0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    output step_idx_t               o_pc,
    output step_idx_t               o_pc_nxt,
    input  step_t                   i_step,
    input  q_t        [N_A_EXT-1:0] i_a_ext,
    input  coef_t     [N_B_EXT-1:0] i_b_ext,
    input  logic      [        4:0] i_shift_ext,
    input  q_t        [ N_COEF-1:0] i_coef,
    input  q_t        [       15:0] i_lim_lo,
    input  q_t        [       15:0] i_lim_hi,
    input  logic      [ N_COND-1:0] i_cond,
    output q_t        [ N_REGS-1:0] o_reg,
    output logic      [N_FLAGS-1:0] o_flags,
    output logic                    o_wb,
    output logic      [  IDX_W-1:0] o_wb_idx,
    output q_t                      o_wb_data,
    output logic                    o_busy,
    output logic                    o_done
);

  localparam int unsigned N_IDX = 1 << IDX_W;
  localparam int unsigned PROD_W = Q_W + COEF_W;
  localparam int unsigned SUM_W = ACC_W + 1;
  localparam int unsigned CMP_W = ACC_W + 2;
  localparam step_idx_t LAST_STEP = step_idx_t'(N_STEPS - 1);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [CMP_W-1:0] cmp_t;

  localparam acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam q_t Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam q_t Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};
  localparam coef_t COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};

  // Carry the control fields to write-back
  typedef struct packed {
    logic mac;
    logic start;
    logic last;
    logic wb;
    logic [IDX_W-1:0] wb_idx;
    logic [LIM_W-1:0] lim;
    logic pred_en;
    logic pred_pol;
    logic [3:0] pred_idx;
    flag_mode_e flag_mode;
    logic [2:0] flag_idx;
  } ctl_t;

  // Count the steps
  logic      read_valid_r;
  step_idx_t pc_r;
  step_idx_t pc_nxt;

  always_comb begin
    if (i_start || !read_valid_r || pc_r == LAST_STEP) begin
      pc_nxt = '0;
    end else begin
      pc_nxt = pc_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      pc_r <= '0;
    end else begin
      read_valid_r <= i_start || (read_valid_r && pc_r != LAST_STEP);
      pc_r <= pc_nxt;
    end
  end

  assign o_pc = pc_r;
  assign o_pc_nxt = pc_nxt;

  // Register the step that the unit looked up one clock ahead, so the table
  // ROM and the operand muxes sit in separate clocks. While a schedule runs,
  // step_r holds the table entry at pc_r.
  step_t step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_NOP;
    end else begin
      step_r <= i_step;
    end
  end

  // Hold the register file, sized to the schedule; indices above it read zero
  q_t [N_REGS-1:0] reg_r;
  q_t [ N_IDX-1:0] reg_pad;

  always_comb begin
    reg_pad = '0;
    reg_pad[N_REGS-1:0] = reg_r;
  end

  // Pad the unit inputs so that an index past the count reads zero
  q_t    [N_IDX-1:0] a_ext_pad;
  coef_t [N_IDX-1:0] b_ext_pad;
  q_t    [N_IDX-1:0] coef_pad;

  always_comb begin
    a_ext_pad = '0;
    b_ext_pad = '0;
    coef_pad = '0;
    a_ext_pad[N_A_EXT-1:0] = i_a_ext;
    b_ext_pad[N_B_EXT-1:0] = i_b_ext;
    coef_pad[N_COEF-1:0] = i_coef;
  end

  // Select the A operand
  q_t a_operand;

  always_comb begin
    unique case (step_r.a_src)
      A_REG:   a_operand = reg_pad[step_r.a_idx];
      A_EXT:   a_operand = a_ext_pad[step_r.a_idx];
      A_COEF:  a_operand = coef_pad[step_r.a_idx];
      default: a_operand = Q_ONE;
    endcase
  end

  // Round a register for B_REG
  q_t    b_reg_word;
  coef_t b_reg_operand;

  always_comb begin
    b_reg_word = reg_pad[step_r.b_idx];
    if (b_reg_word[Q_W-1:B_REG_SHIFT] == COEF_MAX && b_reg_word[B_REG_SHIFT-1]) begin
      b_reg_operand = COEF_MAX;
    end else begin
      b_reg_operand = b_reg_word[Q_W-1:B_REG_SHIFT] + coef_t'(b_reg_word[B_REG_SHIFT-1]);
    end
  end

  // Select the B operand
  coef_t b_operand;

  always_comb begin
    unique case (step_r.b_src)
      B_IMM:   b_operand = step_r.b_imm;
      B_COEF:  b_operand = coef_pad[step_r.b_idx][COEF_W-1:0];
      B_REG:   b_operand = b_reg_operand;
      default: b_operand = b_ext_pad[step_r.b_idx];
    endcase
  end

  // Register operands for the multiply stage
  logic        mul_valid_r;
  q_t          mul_a_r;
  coef_t       mul_b_r;
  logic  [4:0] mul_shift_r;
  ctl_t        mul_ctl_r;
  ctl_t        read_ctl;

  always_comb begin
    read_ctl.mac = step_r.mac;
    read_ctl.start = step_r.start;
    read_ctl.last = (pc_r == LAST_STEP);
    read_ctl.wb = step_r.wb;
    read_ctl.wb_idx = step_r.wb_idx;
    read_ctl.lim = step_r.lim;
    read_ctl.pred_en = step_r.pred_en;
    read_ctl.pred_pol = step_r.pred_pol;
    read_ctl.pred_idx = step_r.pred_idx;
    read_ctl.flag_mode = step_r.flag_mode;
    read_ctl.flag_idx = step_r.flag_idx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
      mul_ctl_r   <= '0;
    end else begin
      mul_valid_r <= read_valid_r;
      mul_ctl_r   <= read_valid_r ? read_ctl : '0;
    end
  end

  // Operand flops carry no reset because nothing reads them without a valid step.
  always_ff @(posedge i_clk) begin
    if (read_valid_r && step_r.mac) begin
      mul_a_r <= a_operand;
      mul_b_r <= b_operand;
      mul_shift_r <= step_r.shift_ext ? i_shift_ext : step_r.shift;
    end
  end

  // Multiply and shift
  prod_t product;
  prod_t product_shifted;
  logic  round_bit;

  always_comb begin
    product = prod_t'(mul_a_r) * prod_t'(mul_b_r);
    product_shifted = product >>> mul_shift_r;
    round_bit = (mul_shift_r != '0) && product[{1'b0, mul_shift_r}-1'b1];
  end

  // Saturate the shifted product and keep the round bit for the adder
  // The round bit is added as the carry of the write-back adder. It is
  // dropped when the product saturates or already sits at the maximum, which
  // gives the same result as rounding before the saturation.
  acc_t product_sat;
  logic product_carry;

  always_comb begin
    if (&product_shifted[PROD_W-1:ACC_W-1] || !(|product_shifted[PROD_W-1:ACC_W-1])) begin
      product_sat   = product_shifted[ACC_W-1:0];
      product_carry = round_bit && (product_shifted[ACC_W-1:0] != ACC_MAX);
    end else begin
      product_sat   = product_shifted[PROD_W-1] ? ACC_MIN : ACC_MAX;
      product_carry = 1'b0;
    end
  end

  // Register the product for write-back
  logic wr_valid_r;
  acc_t wr_prod_r;
  logic wr_carry_r;
  ctl_t wr_ctl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_ctl_r   <= '0;
    end else begin
      wr_valid_r <= mul_valid_r;
      wr_ctl_r   <= mul_ctl_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid_r && mul_ctl_r.mac) begin
      wr_prod_r  <= product_sat;
      wr_carry_r <= product_carry;
    end
  end

  // Accumulate
  acc_t acc_r;
  acc_t acc_base;
  sum_t sum;
  acc_t sum_sat;
  q_t   word_sat;

  always_comb begin
    acc_base = wr_ctl_r.start ? '0 : acc_r;
    sum = sum_t'(acc_base) + sum_t'(wr_prod_r) + sum_t'(wr_carry_r);
    if (sum[SUM_W-1] == sum[ACC_W-1]) begin
      sum_sat = sum[ACC_W-1:0];
    end else begin
      sum_sat = sum[SUM_W-1] ? ACC_MIN : ACC_MAX;
    end
    if (&sum[SUM_W-1:Q_W-1] || !(|sum[SUM_W-1:Q_W-1])) begin
      word_sat = sum[Q_W-1:0];
    end else begin
      word_sat = sum[SUM_W-1] ? Q_MIN : Q_MAX;
    end
  end

  // Compare against the limits beside the add
  q_t   lim_lo;
  q_t   lim_hi;
  cmp_t margin_hi;
  cmp_t margin_lo;
  logic above_hi;
  logic below_lo;

  // A limit at the end of the word range can never be crossed by the 32-bit
  // result, so it is excluded to keep the flag equal to V != W.
  always_comb begin
    lim_lo = i_lim_lo[wr_ctl_r.lim];
    lim_hi = i_lim_hi[wr_ctl_r.lim];
    margin_hi = cmp_t'(lim_hi) - cmp_t'(acc_base) - cmp_t'(wr_prod_r) - cmp_t'(wr_carry_r);
    margin_lo = cmp_t'(acc_base) + cmp_t'(wr_prod_r) + cmp_t'(wr_carry_r) - cmp_t'(lim_lo);
    above_hi = (wr_ctl_r.lim != '0) && margin_hi[CMP_W-1] && (lim_hi != Q_MAX);
    below_lo = (wr_ctl_r.lim != '0) && margin_lo[CMP_W-1] && (lim_lo != Q_MIN);
  end

  // Clamp and predicate
  q_t                  result;
  logic                clamp_hit;
  logic [2*N_COND-1:0] conditions;
  logic                pred_ok;
  logic                step_live;
  logic                write_en;
  logic [ N_FLAGS-1:0] flags_r;

  always_comb begin
    if (above_hi) begin
      result = lim_hi;
    end else if (below_lo) begin
      result = lim_lo;
    end else begin
      result = word_sat;
    end
    clamp_hit = above_hi || below_lo;
    conditions = {i_cond, flags_r};
    pred_ok = !wr_ctl_r.pred_en || (conditions[wr_ctl_r.pred_idx] == wr_ctl_r.pred_pol);
    step_live = wr_valid_r && wr_ctl_r.mac;
    write_en = step_live && wr_ctl_r.wb && pred_ok;
  end

  // Update accumulator and flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      flags_r <= '0;
    end else if (step_live) begin
      acc_r <= sum_sat;
      unique case (wr_ctl_r.flag_mode)
        FL_CLAMP: flags_r[wr_ctl_r.flag_idx] <= clamp_hit;
        FL_SIGN:  flags_r[wr_ctl_r.flag_idx] <= result[Q_W-1];
        default:  ;
      endcase
    end
  end

  // Write back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_r <= REG_RESET;
    end else if (write_en && 32'(wr_ctl_r.wb_idx) < N_REGS) begin
      reg_r[wr_ctl_r.wb_idx[$clog2(N_REGS)-1:0]] <= result;
    end
  end

  // Signal completion
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= wr_valid_r && wr_ctl_r.last;
    end
  end

  assign o_reg = reg_r;
  assign o_flags = flags_r;
  assign o_wb = write_en;
  assign o_wb_idx = wr_ctl_r.wb_idx;
  assign o_wb_data = result;
  assign o_busy = read_valid_r || mul_valid_r || wr_valid_r;
  assign o_done = done_r;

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

  // Check the table and the operands
  initial begin
    assert (N_STEPS >= 1 && N_STEPS <= (1 << STEP_W))
    else $error("imb_eng: N_STEPS %0d out of range", N_STEPS);
    assert (N_REGS >= 2 && N_REGS <= N_IDX)
    else $error("imb_eng: N_REGS %0d out of range", N_REGS);
  end

  a_restart_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_start |-> !o_busy)
  else $error("imb_eng: start while busy");

  a_a_ext_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    read_valid_r && step_r.mac && step_r.a_src == A_EXT |-> 32'(step_r.a_idx) < N_A_EXT)
  else $error("imb_eng: step %0d reads A_EXT %0d", pc_r, step_r.a_idx);

  a_b_ext_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    read_valid_r && step_r.mac && step_r.b_src == B_EXT |-> 32'(step_r.b_idx) < N_B_EXT)
  else $error("imb_eng: step %0d reads B_EXT %0d", pc_r, step_r.b_idx);

  a_coef_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    read_valid_r && step_r.mac && (step_r.a_src == A_COEF) |-> 32'(step_r.a_idx) < N_COEF)
  else $error("imb_eng: step %0d reads bank word %0d", pc_r, step_r.a_idx);

  a_coef_b_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    read_valid_r && step_r.mac && (step_r.b_src == B_COEF) |-> 32'(step_r.b_idx) < N_COEF)
  else $error("imb_eng: step %0d reads bank word %0d", pc_r, step_r.b_idx);

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_done |-> !o_busy)
  else $error("imb_eng: done while busy");

  a_pc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !read_valid_r |-> pc_r == '0)
  else $error("imb_eng: step counter moved while idle");
`endif

endmodule
