// APB register file
module imb_regs
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic        [    ADDR_W-1:0] i_paddr,
    input  logic        [    WORD_W-1:0] i_pwdata,
    input  logic        [           3:0] i_pstrb,
    input  logic        [           2:0] i_pprot,
    output logic                         o_pready,
    output logic        [    WORD_W-1:0] o_prdata,
    output logic                         o_pslverr,
    input  logic                         i_apex,
    output glb_cfg_t                     o_glb_cfg,
    input  glb_stat_t                    i_glb_stat,
    output seq_cfg_t                     o_seq_cfg,
    input  seq_stat_t                    i_seq_stat,
    output sdm_cfg_t                     o_sdm_cfg,
    input  sdm_stat_t                    i_sdm_stat,
    output pwm_cfg_t                     o_pwm_cfg,
    input  pwm_stat_t                    i_pwm_stat,
    output sync_coef_t                   o_sync_coef,
    output cc_coef_t                     o_cc_coef,
    output mod_coef_t                    o_mod_coef,
    output prot_cfg_t                    o_prot_cfg,
    input  prot_stat_t                   i_prot_stat,
    output outer_cfg_t                   o_outer_cfg,
    input  outer_stat_t                  i_outer_stat,
    output outer_coef_t                  o_outer_coef,
    output rec_cfg_t                     o_rec_cfg,
    output logic                         o_rec_start,
    output logic                         o_rec_stop,
    input  rec_stat_t                    i_rec_stat,
    output logic                         o_rec_rd,
    output logic        [ REC_IDX_W-1:0] o_rec_index,
    input  logic                         i_rec_busy,
    input  logic        [REC_DATA_W-1:0] i_rec_data,
    input  logic                         i_ofs_wr,
    input  logic        [           3:0] i_ofs_ch,
    input  q_t                           i_ofs_val,
    input  evt_t                         i_evt,
    output logic                         o_irq
);

  localparam int unsigned REGION_IDX_W = $clog2(REGION_WORDS);
  localparam int unsigned BANK_IDX_W = $clog2(BANK_WORDS);
  localparam int unsigned REGION_LSB = REGION_IDX_W + 2;
  localparam int unsigned BANK_LSB = BANK_IDX_W + 2;
  localparam int unsigned REGION_SEL_W = ADDR_W - REGION_LSB;
  localparam int unsigned BANK_SEL_W = ADDR_W - BANK_LSB;
  localparam logic [BANK_SEL_W-1:0] ACTIVE_SEL = BANK_SEL_W'(ACTIVE_MIRROR_OFS >> BANK_LSB);

  typedef logic [REGION_WORDS-1:0][31:0] region_t;

  // region numbers of the address map
  localparam logic [REGION_SEL_W-1:0] GLB_REGION = GLB_BASE[ADDR_W-1:REGION_LSB];
  localparam logic [REGION_SEL_W-1:0] SEQ_REGION = SEQ_BASE[ADDR_W-1:REGION_LSB];
  localparam logic [REGION_SEL_W-1:0] SDM_REGION = SDM_BASE[ADDR_W-1:REGION_LSB];
  localparam logic [REGION_SEL_W-1:0] PWM_REGION = PWM_BASE[ADDR_W-1:REGION_LSB];
  localparam logic [REGION_SEL_W-1:0] PROT_REGION = PROT_BASE[ADDR_W-1:REGION_LSB];
  localparam logic [REGION_SEL_W-1:0] OUTER_REGION = OUTER_CFG_BASE[ADDR_W-1:REGION_LSB];
  localparam logic [REGION_SEL_W-1:0] REC_REGION = REC_BASE[ADDR_W-1:REGION_LSB];
  localparam logic [BANK_SEL_W-1:0] SYNC_BANK = SYNC_BANK_BASE[ADDR_W-1:BANK_LSB];
  localparam logic [BANK_SEL_W-1:0] CC_BANK = CC_BANK_BASE[ADDR_W-1:BANK_LSB];
  localparam logic [BANK_SEL_W-1:0] OUTER_BANK = OUTER_BANK_BASE[ADDR_W-1:BANK_LSB];
  localparam logic [BANK_SEL_W-1:0] MOD_BANK = MOD_BANK_BASE[ADDR_W-1:BANK_LSB];

  // check region sizes against the naming convention
  if (SEQ_CFG_WORDS + SEQ_STAT_WORDS > REGION_WORDS || SDM_CFG_WORDS + SDM_STAT_WORDS > REGION_WORDS ||
      PWM_CFG_WORDS + PWM_STAT_WORDS > REGION_WORDS ||
      PROT_CFG_WORDS + PROT_STAT_WORDS > REGION_WORDS ||
      OUTER_CFG_WORDS + OUTER_STAT_WORDS > REGION_WORDS || REC_WORDS > REGION_WORDS)
  begin : g_region_size
    $error("a register region holds more than %0d words", REGION_WORDS);
  end
  if (GLB_WORDS > REGION_WORDS || GLB_STAT_WORDS != 1 || GLB_STAT_WORD >= GLB_WORDS) begin : g_glb_size
    $error("glb region layout is inconsistent");
  end
  if (REC_CFG_WORDS != REC_STATUS_WORD || REC_STAT_WORDS != 1 || REC_DATA_W != 64)
  begin : g_rec_size
    $error("rec region layout is inconsistent");
  end
  if (SYNC_BANK_WORDS > BANK_WORDS || CC_BANK_WORDS > BANK_WORDS || MOD_BANK_WORDS > BANK_WORDS ||
      OUTER_BANK_WORDS > BANK_WORDS) begin : g_bank_size
    $error("a coefficient bank holds more than %0d words", BANK_WORDS);
  end
  if ($bits(
          glb_cfg_t
      ) != 32 * GLB_CFG_WORDS || $bits(
          glb_stat_t
      ) != 32 * GLB_STAT_WORDS || $bits(
          seq_cfg_t
      ) != 32 * SEQ_CFG_WORDS || $bits(
          seq_stat_t
      ) != 32 * SEQ_STAT_WORDS || $bits(
          sdm_cfg_t
      ) != 32 * SDM_CFG_WORDS || $bits(
          sdm_stat_t
      ) != 32 * SDM_STAT_WORDS || $bits(
          pwm_cfg_t
      ) != 32 * PWM_CFG_WORDS || $bits(
          pwm_stat_t
      ) != 32 * PWM_STAT_WORDS || $bits(
          prot_cfg_t
      ) != 32 * PROT_CFG_WORDS || $bits(
          prot_stat_t
      ) != 32 * PROT_STAT_WORDS || $bits(
          outer_cfg_t
      ) != 32 * OUTER_CFG_WORDS || $bits(
          outer_stat_t
      ) != 32 * OUTER_STAT_WORDS || $bits(
          rec_cfg_t
      ) != 32 * REC_CFG_WORDS || $bits(
          rec_stat_t
      ) != 32 * REC_STAT_WORDS || $bits(
          sync_coef_t
      ) != 32 * SYNC_BANK_WORDS || $bits(
          cc_coef_t
      ) != 32 * CC_BANK_WORDS || $bits(
          mod_coef_t
      ) != 32 * MOD_BANK_WORDS || $bits(
          outer_coef_t
      ) != 32 * OUTER_BANK_WORDS) begin : g_struct_size
    $error("a register struct is not a whole number of its words");
  end

  logic                                  sample;
  logic                                  complete;
  logic                                  wr;
  logic                                  bank_wr;
  logic                                  err;
  logic                                  own;
  logic                                  rec_data;
  logic     [          WORD_W-1:0]       rdata;
  logic     [          WORD_W-1:0]       rdata_reset;
  logic     [          WORD_W-1:0]       strb_mask;
  logic     [    REGION_SEL_W-1:0]       region;
  logic     [      BANK_SEL_W-1:0]       bank;
  logic     [    REGION_IDX_W-1:0]       region_word;
  logic     [      BANK_IDX_W-1:0]       bank_word;
  logic                                  active;

  logic     [          WORD_W-1:0]       prdata_r;
  logic                                  err_r;
  logic                                  wait_r;
  logic                                  rec_rd_r;
  logic                                  rec_hi_r;

  logic                                  gate_en_r;
  logic     [                31:0]       pulse_r;
  logic                                  pending_r;
  logic                                  pending_nxt;
  logic     [                31:0]       status_r;
  logic     [                31:0]       irq_en_r;
  logic                                  irq_r;
  logic                                  commit_req;
  logic                                  copy;
  glb_cfg_t                              ctrl_wdata;
  evt_t                                  evt_in;

  logic                                  rec_start_r;
  logic                                  rec_stop_r;
  logic                                  rec_arm_r;
  logic                                  rec_ctrl_wr;
  logic                                  rec_trigger_r;
  logic     [       REC_IDX_W-1:0]       rec_index_r;
  logic                                  rec_index_wr;
  logic                                  rec_advance;

  region_t                               seq_words;
  region_t                               sdm_words;
  region_t                               pwm_words;
  region_t                               prot_words;
  region_t                               outer_words;
  region_t                               seq_reset;
  region_t                               sdm_reset;
  region_t                               pwm_reset;
  region_t                               prot_reset;
  region_t                               outer_reset;

  logic     [   SEQ_CFG_WORDS-1:0][31:0] seq_cfg_words;
  logic     [   SEQ_CFG_WORDS-1:0][31:0] seq_merged;
  seq_cfg_t                              seq_clamped;
  logic     [                31:0]       seq_wdata;
  logic     [   SDM_CFG_WORDS-1:0][31:0] sdm_cfg_words;
  logic     [   PWM_CFG_WORDS-1:0][31:0] pwm_cfg_words;
  logic     [  PROT_CFG_WORDS-1:0][31:0] prot_cfg_words;
  logic     [ OUTER_CFG_WORDS-1:0][31:0] outer_cfg_words;
  logic     [   REC_CFG_WORDS-1:0][31:0] rec_cfg_words;
  logic     [   REC_CFG_WORDS-1:0][31:0] rec_view;

  logic     [ SYNC_BANK_WORDS-1:0][31:0] sync_pending;
  logic     [ SYNC_BANK_WORDS-1:0][31:0] sync_active;
  logic     [   CC_BANK_WORDS-1:0][31:0] cc_pending;
  logic     [   CC_BANK_WORDS-1:0][31:0] cc_active;
  logic     [  MOD_BANK_WORDS-1:0][31:0] mod_pending;
  logic     [  MOD_BANK_WORDS-1:0][31:0] mod_active;
  logic     [OUTER_BANK_WORDS-1:0][31:0] outer_pending;
  logic     [OUTER_BANK_WORDS-1:0][31:0] outer_active;

  logic                                  ofs_sync;
  logic                                  ofs_cc;
  logic                                  ofs_mod;
  logic     [      BANK_IDX_W-1:0]       ofs_word;

  // ignore PPROT
  logic                                  unused_pprot;
  assign unused_pprot = ^i_pprot;

  // Read data and the error are sampled in every clock of a transfer that
  // does not complete, so the access clock drives them from flops.
  assign o_pready = i_rst_n && !wait_r;
  assign sample = i_psel && !(i_penable && o_pready);
  assign complete = i_psel && i_penable && o_pready;
  assign wr = complete && i_pwrite && !err_r;

  // A well-formed write to a locked bank was refused in its setup clock
  // already. The lock is applied again here so that a transfer without a
  // setup phase cannot reach a locked bank either.
  assign bank_wr = wr && !pending_r;

  assign strb_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign region = i_paddr[ADDR_W-1:REGION_LSB];
  assign bank = i_paddr[ADDR_W-1:BANK_LSB];
  assign region_word = i_paddr[REGION_LSB-1:2];
  assign bank_word = i_paddr[BANK_LSB-1:2];
  assign active = bank[BANK_SEL_W-1] != SYNC_BANK[BANK_SEL_W-1];

  // lay out the configuration regions, configuration words first
  always_comb begin
    seq_words = '0;
    sdm_words = '0;
    pwm_words = '0;
    prot_words = '0;
    outer_words = '0;
    seq_words[SEQ_CFG_WORDS+SEQ_STAT_WORDS-1:0] = {i_seq_stat, seq_cfg_words};
    sdm_words[SDM_CFG_WORDS+SDM_STAT_WORDS-1:0] = {i_sdm_stat, sdm_cfg_words};
    pwm_words[PWM_CFG_WORDS+PWM_STAT_WORDS-1:0] = {i_pwm_stat, pwm_cfg_words};
    prot_words[PROT_CFG_WORDS+PROT_STAT_WORDS-1:0] = {i_prot_stat, prot_cfg_words};
    outer_words[OUTER_CFG_WORDS+OUTER_STAT_WORDS-1:0] = {i_outer_stat, outer_cfg_words};
    seq_reset = '0;
    sdm_reset = '0;
    pwm_reset = '0;
    prot_reset = '0;
    outer_reset = '0;
    seq_reset[SEQ_CFG_WORDS-1:0] = SEQ_CFG_RESET;
    sdm_reset[SDM_CFG_WORDS-1:0] = SDM_CFG_RESET;
    pwm_reset[PWM_CFG_WORDS-1:0] = PWM_CFG_RESET;
    prot_reset[PROT_CFG_WORDS-1:0] = PROT_CFG_RESET;
    outer_reset[OUTER_CFG_WORDS-1:0] = OUTER_CFG_RESET;
  end

  // The lock is the pending bit of the next clock, which is the access
  // clock, so the refusal follows the commit state of that clock.
  always_comb begin
    if (!i_rst_n) begin
      pending_nxt = 1'b0;
    end else if (pending_r) begin
      pending_nxt = !i_apex;
    end else begin
      pending_nxt = commit_req;
    end
  end

  // select read data and flag unmapped or refused accesses
  always_comb begin
    rdata = '0;
    rdata_reset = '0;
    own = 1'b0;
    err = 1'b0;
    rec_data = 1'b0;
    if (bank >= SYNC_BANK) begin
      own = 1'b1;
      case (active ? bank - ACTIVE_SEL : bank)
        SYNC_BANK: begin
          err = 32'(bank_word) >= SYNC_BANK_WORDS || (!active && i_pwrite && pending_nxt);
          for (int w = 0; w < SYNC_BANK_WORDS; w++) begin
            if (32'(bank_word) == w) begin
              rdata = active ? sync_active[w] : sync_pending[w];
              rdata_reset = SYNC_BANK_RESET[w];
            end
          end
        end
        CC_BANK: begin
          err = 32'(bank_word) >= CC_BANK_WORDS || (!active && i_pwrite && pending_nxt);
          for (int w = 0; w < CC_BANK_WORDS; w++) begin
            if (32'(bank_word) == w) begin
              rdata = active ? cc_active[w] : cc_pending[w];
              rdata_reset = CC_BANK_RESET[w];
            end
          end
        end
        OUTER_BANK: begin
          err = 32'(bank_word) >= OUTER_BANK_WORDS || (!active && i_pwrite && pending_nxt);
          for (int w = 0; w < OUTER_BANK_WORDS; w++) begin
            if (32'(bank_word) == w) begin
              rdata = active ? outer_active[w] : outer_pending[w];
              rdata_reset = OUTER_BANK_RESET[w];
            end
          end
        end
        MOD_BANK: begin
          err = 32'(bank_word) >= MOD_BANK_WORDS || (!active && i_pwrite && pending_nxt);
          for (int w = 0; w < MOD_BANK_WORDS; w++) begin
            if (32'(bank_word) == w) begin
              rdata = active ? mod_active[w] : mod_pending[w];
              rdata_reset = MOD_BANK_RESET[w];
            end
          end
        end
        default: err = 1'b1;
      endcase
    end else begin
      case (region)
        GLB_REGION: begin
          own = 32'(region_word) != GLB_STAT_WORD;
          case (32'(region_word))
            GLB_ID_WORD: begin
              rdata = GLB_ID_VALUE;
              rdata_reset = GLB_ID_VALUE;
            end
            GLB_VERSION_WORD: begin
              rdata = GLB_VERSION_VALUE;
              rdata_reset = GLB_VERSION_VALUE;
            end
            GLB_CTRL_WORD: begin
              rdata = (32'(gate_en_r) & GLB_CFG_WMASK[0]) | (GLB_CFG_RESET[0] & ~GLB_CFG_WMASK[0]);
              rdata_reset = GLB_CFG_RESET[0];
            end
            GLB_COMMIT_WORD: rdata = 32'(pending_r);
            GLB_STATUS_WORD: begin
              rdata = status_r;
              rdata_reset = GLB_STATUS_RESET;
            end
            GLB_IRQ_EN_WORD: begin
              rdata = irq_en_r;
              rdata_reset = GLB_IRQ_EN_RESET;
            end
            GLB_STAT_WORD: rdata = i_glb_stat;
            default: err = 1'b1;
          endcase
        end
        SEQ_REGION: begin
          own = 32'(region_word) < SEQ_CFG_WORDS;
          err = 32'(region_word) >= SEQ_CFG_WORDS + SEQ_STAT_WORDS;
          rdata = seq_words[region_word];
          rdata_reset = seq_reset[region_word];
        end
        SDM_REGION: begin
          own = 32'(region_word) < SDM_CFG_WORDS;
          err = 32'(region_word) >= SDM_CFG_WORDS + SDM_STAT_WORDS;
          rdata = sdm_words[region_word];
          rdata_reset = sdm_reset[region_word];
        end
        PWM_REGION: begin
          own = 32'(region_word) < PWM_CFG_WORDS;
          err = 32'(region_word) >= PWM_CFG_WORDS + PWM_STAT_WORDS;
          rdata = pwm_words[region_word];
          rdata_reset = pwm_reset[region_word];
        end
        PROT_REGION: begin
          own = 32'(region_word) < PROT_CFG_WORDS;
          err = 32'(region_word) >= PROT_CFG_WORDS + PROT_STAT_WORDS;
          rdata = prot_words[region_word];
          rdata_reset = prot_reset[region_word];
        end
        OUTER_REGION: begin
          own = 32'(region_word) < OUTER_CFG_WORDS;
          err = 32'(region_word) >= OUTER_CFG_WORDS + OUTER_STAT_WORDS;
          rdata = outer_words[region_word];
          rdata_reset = outer_reset[region_word];
        end
        REC_REGION: begin
          own = 32'(region_word) != REC_STATUS_WORD;
          for (int w = 0; w < REC_CFG_WORDS; w++) begin
            if (32'(region_word) == w) begin
              rdata = rec_view[w];
              rdata_reset = REC_CFG_RESET[w];
            end
          end
          if (32'(region_word) >= REC_CFG_WORDS) begin
            case (32'(region_word))
              REC_STATUS_WORD: rdata = i_rec_stat;
              REC_INDEX_WORD: rdata = 32'(rec_index_r);
              REC_DATA_LO_WORD, REC_DATA_HI_WORD: rec_data = 1'b1;
              default: err = 1'b1;
            endcase
          end
        end
        default: err = 1'b1;
      endcase
    end
  end

  // The response flops have no reset and keep sampling while it is
  // asserted, because a transfer held over the reset completes from them in
  // the first clock after it.
  always_ff @(posedge i_clk) begin
    if (sample && !i_pwrite && !err && !rec_data) begin
      prdata_r <= (!i_rst_n && own) ? rdata_reset : rdata;
    end else begin
      prdata_r <= '0;
    end
    err_r    <= sample && err;
    rec_rd_r <= o_rec_rd;
    rec_hi_r <= 32'(region_word) == REC_DATA_HI_WORD;
  end

  // A recorder read in the clock of a record write waits one clock,
  // because the macro has one port and the write goes first.
  assign o_rec_rd = sample && !i_pwrite && rec_data && !i_rec_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else begin
      wait_r <= sample && !i_pwrite && rec_data && i_rec_busy;
    end
  end

  assign o_prdata = rec_rd_r ? (rec_hi_r ? i_rec_data[63:32] : i_rec_data[31:0]) : prdata_r;
  assign o_pslverr = err_r;

  // hold the control bits and the commit request
  assign ctrl_wdata = glb_cfg_t'(i_pwdata & strb_mask);
  assign commit_req = wr && region == GLB_REGION && 32'(region_word) == GLB_CTRL_WORD &&
      ctrl_wdata.commit;
  assign copy = i_apex && pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_en_r <= GLB_CFG_RESET[0][0];
      pulse_r   <= '0;
      pending_r <= 1'b0;
      irq_en_r  <= GLB_IRQ_EN_RESET;
    end else begin
      pulse_r <= '0;
      if (wr && region == GLB_REGION && 32'(region_word) == GLB_CTRL_WORD) begin
        if (i_pstrb[0]) gate_en_r <= ctrl_wdata.gate_en;
        pulse_r <= ctrl_wdata & GLB_CTRL_PULSE;
      end
      if (wr && region == GLB_REGION && 32'(region_word) == GLB_IRQ_EN_WORD) begin
        irq_en_r <= (irq_en_r & ~(strb_mask & GLB_IRQ_EN_WMASK)) |
            (i_pwdata & strb_mask & GLB_IRQ_EN_WMASK);
      end

      // A request while one is pending, even in the apex clock that applies
      // it, is merged into the pending one.
      pending_r <= pending_nxt;
    end
  end

  always_comb begin
    o_glb_cfg = glb_cfg_t'(pulse_r);
    o_glb_cfg.gate_en = gate_en_r;
  end

  // keep sticky status, a new event beats a clear in the same clock
  always_comb begin
    evt_in = i_evt;
    evt_in.commit_applied = i_evt.commit_applied || copy;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= GLB_STATUS_RESET;
      irq_r    <= 1'b0;
    end else begin
      if (wr && region == GLB_REGION && 32'(region_word) == GLB_STATUS_WORD) begin
        status_r <= (status_r & ~(i_pwdata & strb_mask)) | evt_in;
      end else begin
        status_r <= status_r | evt_in;
      end
      irq_r <= |(status_r & irq_en_r);
    end
  end

  assign o_irq = irq_r;

  // clamp the latency limit after the byte merge
  always_comb begin
    seq_merged = seq_cfg_words;
    for (int w = 0; w < SEQ_CFG_WORDS; w++) begin
      if (32'(region_word) == w) begin
        seq_merged[w] = (seq_cfg_words[w] & ~strb_mask) | (i_pwdata & strb_mask);
      end
    end
    seq_clamped = seq_cfg_t'(seq_merged);
    if (32'(seq_clamped.lat_limit) > SEQ_LAT_LIMIT_MAX) begin
      seq_clamped.lat_limit = $bits(seq_clamped.lat_limit)'(SEQ_LAT_LIMIT_MAX);
    end
    seq_wdata = '0;
    for (int w = 0; w < SEQ_CFG_WORDS; w++) begin
      if (32'(region_word) == w) seq_wdata = seq_clamped[32*w+:32];
    end
  end

  imb_regs_cfg #(
      .WORDS(SEQ_CFG_WORDS),
      .RESET(SEQ_CFG_RESET),
      .WMASK(SEQ_CFG_WMASK),
      .IDX_W(REGION_IDX_W)
  ) u_seq_cfg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr   (wr && region == SEQ_REGION && 32'(region_word) < SEQ_CFG_WORDS),
      .i_word (region_word),
      .i_wdata(seq_wdata),
      .i_wmask('1),
      .o_cfg  (seq_cfg_words)
  );

  imb_regs_cfg #(
      .WORDS(SDM_CFG_WORDS),
      .RESET(SDM_CFG_RESET),
      .WMASK(SDM_CFG_WMASK),
      .IDX_W(REGION_IDX_W)
  ) u_sdm_cfg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr   (wr && region == SDM_REGION && 32'(region_word) < SDM_CFG_WORDS),
      .i_word (region_word),
      .i_wdata(i_pwdata),
      .i_wmask(strb_mask),
      .o_cfg  (sdm_cfg_words)
  );

  imb_regs_cfg #(
      .WORDS(PWM_CFG_WORDS),
      .RESET(PWM_CFG_RESET),
      .WMASK(PWM_CFG_WMASK),
      .IDX_W(REGION_IDX_W)
  ) u_pwm_cfg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr   (wr && region == PWM_REGION && 32'(region_word) < PWM_CFG_WORDS),
      .i_word (region_word),
      .i_wdata(i_pwdata),
      .i_wmask(strb_mask),
      .o_cfg  (pwm_cfg_words)
  );

  imb_regs_cfg #(
      .WORDS(PROT_CFG_WORDS),
      .RESET(PROT_CFG_RESET),
      .WMASK(PROT_CFG_WMASK),
      .IDX_W(REGION_IDX_W)
  ) u_prot_cfg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr   (wr && region == PROT_REGION && 32'(region_word) < PROT_CFG_WORDS),
      .i_word (region_word),
      .i_wdata(i_pwdata),
      .i_wmask(strb_mask),
      .o_cfg  (prot_cfg_words)
  );

  imb_regs_cfg #(
      .WORDS(OUTER_CFG_WORDS),
      .RESET(OUTER_CFG_RESET),
      .WMASK(OUTER_CFG_WMASK),
      .IDX_W(REGION_IDX_W)
  ) u_outer_cfg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr   (wr && region == OUTER_REGION && 32'(region_word) < OUTER_CFG_WORDS),
      .i_word (region_word),
      .i_wdata(i_pwdata),
      .i_wmask(strb_mask),
      .o_cfg  (outer_cfg_words)
  );

  imb_regs_cfg #(
      .WORDS(REC_CFG_WORDS),
      .RESET(REC_CFG_RESET),
      .WMASK(REC_CFG_WMASK),
      .IDX_W(REGION_IDX_W)
  ) u_rec_cfg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr   (wr && region == REC_REGION && 32'(region_word) < REC_CFG_WORDS),
      .i_word (region_word),
      .i_wdata(i_pwdata),
      .i_wmask(strb_mask),
      .o_cfg  (rec_cfg_words)
  );

  assign o_seq_cfg   = seq_cfg_words;
  assign o_sdm_cfg   = sdm_cfg_words;
  assign o_pwm_cfg   = pwm_cfg_words;
  assign o_prot_cfg  = prot_cfg_words;
  assign o_outer_cfg = outer_cfg_words;

  // ARM clears itself when the recorder enters DONE. A write of REC_CTRL
  // byte 0 in that clock is applied after the clear, so it can arm again.
  assign rec_ctrl_wr = wr && region == REC_REGION && 32'(region_word) == REC_CTRL_WORD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_arm_r <= 1'b0;
    end else if (rec_ctrl_wr && i_pstrb[0]) begin
      rec_arm_r <= i_pwdata[0];
    end else if (i_evt.rec_done) begin
      rec_arm_r <= 1'b0;
    end
  end

  always_comb begin
    rec_view = rec_cfg_words;
    rec_view[REC_CTRL_WORD][0] = rec_arm_r;
  end

  // arm, trigger and step through the recorder
  assign rec_index_wr = wr && region == REC_REGION && 32'(region_word) == REC_INDEX_WORD;
  assign rec_advance = complete && !i_pwrite && region == REC_REGION &&
      32'(region_word) == REC_DATA_HI_WORD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_start_r   <= 1'b0;
      rec_stop_r    <= 1'b0;
      rec_trigger_r <= 1'b0;
      rec_index_r   <= '0;
    end else begin
      rec_start_r <= rec_ctrl_wr && i_pstrb[0] && i_pwdata[0];
      rec_stop_r <= rec_ctrl_wr && i_pstrb[0] && !i_pwdata[0];
      rec_trigger_r <= rec_ctrl_wr && |(i_pwdata & strb_mask & REC_CTRL_PULSE);
      if (rec_index_wr) begin
        rec_index_r <= (rec_index_r & ~strb_mask[REC_IDX_W-1:0]) |
            (i_pwdata[REC_IDX_W-1:0] & strb_mask[REC_IDX_W-1:0]);
      end else if (rec_advance) begin
        rec_index_r <= rec_index_r + 1'b1;
      end
    end
  end

  always_comb begin
    o_rec_cfg = rec_view;
    o_rec_cfg.trigger = rec_trigger_r;
  end

  assign o_rec_start = rec_start_r;
  assign o_rec_stop  = rec_stop_r;
  assign o_rec_index = rec_index_r;

  // route an auto-offset result to the offset word of its channel
  always_comb begin
    ofs_sync = 1'b0;
    ofs_cc   = 1'b0;
    ofs_mod  = 1'b0;
    ofs_word = '0;
    if (32'(i_ofs_ch) <= CH_VC) begin
      ofs_sync = i_ofs_wr;
      ofs_word = BANK_IDX_W'(2 * (32'(i_ofs_ch) - CH_VA));
    end else if (32'(i_ofs_ch) <= CH_ICC) begin
      ofs_cc   = i_ofs_wr;
      ofs_word = BANK_IDX_W'(2 * (32'(i_ofs_ch) - CH_IGA));
    end else if (32'(i_ofs_ch) <= CH_VN) begin
      ofs_mod  = i_ofs_wr;
      ofs_word = BANK_IDX_W'(2 * (32'(i_ofs_ch) - CH_VP));
    end
  end

  imb_regs_bank #(
      .WORDS(SYNC_BANK_WORDS),
      .RESET(SYNC_BANK_RESET),
      .WMASK(SYNC_BANK_WMASK)
  ) u_sync_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr      (bank_wr && bank == SYNC_BANK),
      .i_word    (bank_word),
      .i_wdata   (i_pwdata),
      .i_wmask   (strb_mask),
      .i_lock    (pending_r),
      .i_copy    (copy),
      .i_ofs_wr  (ofs_sync),
      .i_ofs_word(ofs_word),
      .i_ofs_val (i_ofs_val),
      .o_pending (sync_pending),
      .o_active  (sync_active)
  );

  imb_regs_bank #(
      .WORDS(CC_BANK_WORDS),
      .RESET(CC_BANK_RESET),
      .WMASK(CC_BANK_WMASK)
  ) u_cc_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr      (bank_wr && bank == CC_BANK),
      .i_word    (bank_word),
      .i_wdata   (i_pwdata),
      .i_wmask   (strb_mask),
      .i_lock    (pending_r),
      .i_copy    (copy),
      .i_ofs_wr  (ofs_cc),
      .i_ofs_word(ofs_word),
      .i_ofs_val (i_ofs_val),
      .o_pending (cc_pending),
      .o_active  (cc_active)
  );

  imb_regs_bank #(
      .WORDS(OUTER_BANK_WORDS),
      .RESET(OUTER_BANK_RESET),
      .WMASK(OUTER_BANK_WMASK)
  ) u_outer_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr      (bank_wr && bank == OUTER_BANK),
      .i_word    (bank_word),
      .i_wdata   (i_pwdata),
      .i_wmask   (strb_mask),
      .i_lock    (pending_r),
      .i_copy    (copy),
      .i_ofs_wr  (1'b0),
      .i_ofs_word('0),
      .i_ofs_val ('0),
      .o_pending (outer_pending),
      .o_active  (outer_active)
  );

  imb_regs_bank #(
      .WORDS(MOD_BANK_WORDS),
      .RESET(MOD_BANK_RESET),
      .WMASK(MOD_BANK_WMASK)
  ) u_mod_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr      (bank_wr && bank == MOD_BANK),
      .i_word    (bank_word),
      .i_wdata   (i_pwdata),
      .i_wmask   (strb_mask),
      .i_lock    (pending_r),
      .i_copy    (copy),
      .i_ofs_wr  (ofs_mod),
      .i_ofs_word(ofs_word),
      .i_ofs_val (i_ofs_val),
      .o_pending (mod_pending),
      .o_active  (mod_active)
  );

  assign o_sync_coef  = sync_active;
  assign o_cc_coef    = cc_active;
  assign o_mod_coef   = mod_active;
  assign o_outer_coef = outer_active;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  logic access_cont;
  logic irq_cause;
  assign access_cont = i_psel && i_penable && $past(i_psel && i_rst_n);
  assign irq_cause   = |(status_r & irq_en_r);

  a_enable_needs_select :
  assert property (disable iff (!i_rst_n) i_penable |-> i_psel);

  a_access_follows_setup :
  assert property (disable iff (!i_rst_n) i_psel && !i_penable |=> i_penable || !i_rst_n);

  a_request_stable_in_access :
  assert property (disable iff (!i_rst_n) access_cont |-> $stable({i_paddr, i_pwrite}));

  a_not_ready_in_reset :
  assert property (!i_rst_n |-> !o_pready);

  a_error_only_in_access :
  assert property (disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable);

  a_data_only_in_access :
  assert property (disable iff (!i_rst_n) o_prdata != '0 |-> i_psel && i_penable && !i_pwrite);

  a_wait_only_for_recorder :
  assert property (disable iff (!i_rst_n) !o_pready |-> $past(i_rec_busy));

  a_one_wait_at_most :
  assert property (disable iff (!i_rst_n) wait_r |=> !wait_r);

  a_recorder_read_free :
  assert property (disable iff (!i_rst_n) o_rec_rd |-> !i_rec_busy);

  a_copy_only_at_apex :
  assert property (disable iff (!i_rst_n) copy |-> i_apex && pending_r);

  a_pending_clears_at_apex :
  assert property (disable iff (!i_rst_n) copy |=> !pending_r);

  a_irq_follows_status :
  assert property (disable iff (!i_rst_n) $past(i_rst_n) |-> o_irq == $past(irq_cause));

  a_seq_limit_in_range :
  assert property (disable iff (!i_rst_n) 32'(o_seq_cfg.lat_limit) <= SEQ_LAT_LIMIT_MAX);
`endif

endmodule
