// APB register file
module imb_regs
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic       [ADDR_W-1:0] i_paddr,
    input  logic       [WORD_W-1:0] i_pwdata,
    input  logic       [       3:0] i_pstrb,
    input  logic       [       2:0] i_pprot,
    output logic                    o_pready,
    output logic       [WORD_W-1:0] o_prdata,
    output logic                    o_pslverr,
    input  logic                    i_apex,
    output glb_cfg_t                o_glb_cfg,
    input  glb_stat_t               i_glb_stat,
    output seq_cfg_t                o_seq_cfg,
    input  seq_stat_t               i_seq_stat,
    output sdm_cfg_t                o_sdm_cfg,
    input  sdm_stat_t               i_sdm_stat,
    output pwm_cfg_t                o_pwm_cfg,
    input  pwm_stat_t               i_pwm_stat,
    output sync_coef_t              o_sync_coef,
    output cc_coef_t                o_cc_coef,
    output mod_coef_t               o_mod_coef,
    output prot_cfg_t               o_prot_cfg,
    input  prot_stat_t              i_prot_stat,
    output outer_cfg_t              o_outer_cfg,
    input  outer_stat_t             i_outer_stat,
    output outer_coef_t             o_outer_coef,
    input  logic                    i_ofs_wr,
    input  logic       [       3:0] i_ofs_ch,
    input  q_t                      i_ofs_val,
    input  evt_t                    i_evt,
    output logic                    o_irq
);

  localparam int unsigned REGION_IDX_W = $clog2(REGION_WORDS);
  localparam int unsigned BANK_IDX_W = $clog2(BANK_WORDS);
  localparam int unsigned REGION_LSB = REGION_IDX_W + 2;
  localparam int unsigned BANK_LSB = BANK_IDX_W + 2;
  localparam logic [ADDR_W-1:0] SYNC_ACTIVE_BASE = SYNC_BANK_BASE + ACTIVE_MIRROR_OFS;
  localparam logic [ADDR_W-1:0] CC_ACTIVE_BASE = CC_BANK_BASE + ACTIVE_MIRROR_OFS;
  localparam logic [ADDR_W-1:0] MOD_ACTIVE_BASE = MOD_BANK_BASE + ACTIVE_MIRROR_OFS;
  localparam logic [ADDR_W-1:0] OUTER_ACTIVE_BASE = OUTER_BANK_BASE + ACTIVE_MIRROR_OFS;

  // check region sizes against the naming convention
  if (SEQ_CFG_WORDS + SEQ_STAT_WORDS > REGION_WORDS) begin : g_seq_size
    $error("seq region holds more than %0d words", REGION_WORDS);
  end
  if (SDM_CFG_WORDS + SDM_STAT_WORDS > REGION_WORDS) begin : g_sdm_size
    $error("sdm region holds more than %0d words", REGION_WORDS);
  end
  if (PWM_CFG_WORDS + PWM_STAT_WORDS > REGION_WORDS) begin : g_pwm_size
    $error("pwm region holds more than %0d words", REGION_WORDS);
  end
  if (GLB_WORDS > REGION_WORDS || GLB_STAT_WORDS != 1 || GLB_STAT_WORD >= GLB_WORDS) begin : g_glb_size
    $error("glb region layout is inconsistent");
  end
  if (SYNC_BANK_WORDS > BANK_WORDS || CC_BANK_WORDS > BANK_WORDS || MOD_BANK_WORDS > BANK_WORDS)
  begin : g_bank_size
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
          sync_coef_t
      ) != 32 * SYNC_BANK_WORDS || $bits(
          cc_coef_t
      ) != 32 * CC_BANK_WORDS || $bits(
          mod_coef_t
      ) != 32 * MOD_BANK_WORDS) begin : g_struct_size
    $error("a register struct is not a whole number of its words");
  end

  logic                                 access;
  logic                                 wr;
  logic                                 rd;
  logic                                 err;
  logic     [         WORD_W-1:0]       rdata;
  logic     [         WORD_W-1:0]       strb_mask;
  logic     [   REGION_IDX_W-1:0]       region_word;
  logic     [     BANK_IDX_W-1:0]       bank_word;

  logic                                 sel_glb;
  logic                                 sel_seq;
  logic                                 sel_sdm;
  logic                                 sel_pwm;
  logic                                 sel_sync;
  logic                                 sel_cc;
  logic                                 sel_mod;
  logic                                 sel_sync_active;
  logic                                 sel_cc_active;
  logic                                 sel_mod_active;
  logic                                 sel_unbuilt;

  logic                                 gate_en_r;
  logic     [               31:0]       pulse_r;
  logic                                 pending_r;
  logic     [               31:0]       status_r;
  logic     [               31:0]       irq_en_r;
  logic                                 irq_r;
  logic                                 commit_req;
  logic                                 copy;
  glb_cfg_t                             ctrl_wdata;
  evt_t                                 evt_in;
  logic     [               31:0]       glb_stat_word;

  logic     [  SEQ_CFG_WORDS-1:0][31:0] seq_cfg_words;
  logic     [ SEQ_STAT_WORDS-1:0][31:0] seq_stat_words;
  logic     [  SEQ_CFG_WORDS-1:0][31:0] seq_merged;
  seq_cfg_t                             seq_clamped;
  logic     [               31:0]       seq_wdata;
  logic     [  SDM_CFG_WORDS-1:0][31:0] sdm_cfg_words;
  logic     [ SDM_STAT_WORDS-1:0][31:0] sdm_stat_words;
  logic     [  PWM_CFG_WORDS-1:0][31:0] pwm_cfg_words;
  logic     [ PWM_STAT_WORDS-1:0][31:0] pwm_stat_words;

  logic     [SYNC_BANK_WORDS-1:0][31:0] sync_pending;
  logic     [SYNC_BANK_WORDS-1:0][31:0] sync_active;
  logic     [  CC_BANK_WORDS-1:0][31:0] cc_pending;
  logic     [  CC_BANK_WORDS-1:0][31:0] cc_active;
  logic     [ MOD_BANK_WORDS-1:0][31:0] mod_pending;
  logic     [ MOD_BANK_WORDS-1:0][31:0] mod_active;

  logic                                 ofs_sync;
  logic                                 ofs_cc;
  logic                                 ofs_mod;
  logic     [     BANK_IDX_W-1:0]       ofs_word;

  // ignore PPROT
  logic                                 unused_pprot;
  assign unused_pprot = ^i_pprot;

  // complete every transfer in its access clock unless in reset
  assign o_pready = i_rst_n;
  assign access = i_psel && i_penable && i_rst_n;
  assign wr = access && i_pwrite && !err;
  assign rd = access && !i_pwrite;

  assign strb_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign region_word = i_paddr[REGION_LSB-1:2];
  assign bank_word = i_paddr[BANK_LSB-1:2];

  // decode regions
  assign sel_glb = i_paddr[ADDR_W-1:REGION_LSB] == GLB_BASE[ADDR_W-1:REGION_LSB];
  assign sel_seq = i_paddr[ADDR_W-1:REGION_LSB] == SEQ_BASE[ADDR_W-1:REGION_LSB];
  assign sel_sdm = i_paddr[ADDR_W-1:REGION_LSB] == SDM_BASE[ADDR_W-1:REGION_LSB];
  assign sel_pwm = i_paddr[ADDR_W-1:REGION_LSB] == PWM_BASE[ADDR_W-1:REGION_LSB];
  assign sel_sync = i_paddr[ADDR_W-1:BANK_LSB] == SYNC_BANK_BASE[ADDR_W-1:BANK_LSB];
  assign sel_cc = i_paddr[ADDR_W-1:BANK_LSB] == CC_BANK_BASE[ADDR_W-1:BANK_LSB];
  assign sel_mod = i_paddr[ADDR_W-1:BANK_LSB] == MOD_BANK_BASE[ADDR_W-1:BANK_LSB];
  assign sel_sync_active = i_paddr[ADDR_W-1:BANK_LSB] == SYNC_ACTIVE_BASE[ADDR_W-1:BANK_LSB];
  assign sel_cc_active = i_paddr[ADDR_W-1:BANK_LSB] == CC_ACTIVE_BASE[ADDR_W-1:BANK_LSB];
  assign sel_mod_active = i_paddr[ADDR_W-1:BANK_LSB] == MOD_ACTIVE_BASE[ADDR_W-1:BANK_LSB];

  // answer prot, outer and recorder with an error until they are built
  assign sel_unbuilt = i_paddr[ADDR_W-1:REGION_LSB] == PROT_BASE[ADDR_W-1:REGION_LSB] ||
      i_paddr[ADDR_W-1:REGION_LSB] == OUTER_CFG_BASE[ADDR_W-1:REGION_LSB] ||
      i_paddr[ADDR_W-1:REGION_LSB] == REC_BASE[ADDR_W-1:REGION_LSB] ||
      i_paddr[ADDR_W-1:BANK_LSB] == OUTER_BANK_BASE[ADDR_W-1:BANK_LSB] ||
      i_paddr[ADDR_W-1:BANK_LSB] == OUTER_ACTIVE_BASE[ADDR_W-1:BANK_LSB];

  assign glb_stat_word = i_glb_stat;
  assign seq_stat_words = i_seq_stat;
  assign sdm_stat_words = i_sdm_stat;
  assign pwm_stat_words = i_pwm_stat;

  // select read data and flag unmapped or refused accesses
  always_comb begin
    rdata = '0;
    err   = 1'b0;
    if (sel_unbuilt) begin
      err = 1'b1;
    end else if (sel_glb) begin
      case (32'(region_word))
        GLB_ID_WORD: rdata = GLB_ID_VALUE;
        GLB_VERSION_WORD: rdata = GLB_VERSION_VALUE;
        GLB_CTRL_WORD:
        rdata = (32'(gate_en_r) & GLB_CFG_WMASK[0]) | (GLB_CFG_RESET[0] & ~GLB_CFG_WMASK[0]);
        GLB_COMMIT_WORD: rdata = 32'(pending_r);
        GLB_STATUS_WORD: rdata = status_r;
        GLB_IRQ_EN_WORD: rdata = irq_en_r;
        GLB_STAT_WORD: rdata = glb_stat_word;
        default: err = 1'b1;
      endcase
    end else if (sel_seq) begin
      err = 32'(region_word) >= SEQ_CFG_WORDS + SEQ_STAT_WORDS;
      for (int w = 0; w < SEQ_CFG_WORDS; w++) begin
        if (32'(region_word) == w) rdata = seq_cfg_words[w];
      end
      for (int w = 0; w < SEQ_STAT_WORDS; w++) begin
        if (32'(region_word) == SEQ_CFG_WORDS + w) rdata = seq_stat_words[w];
      end
    end else if (sel_sdm) begin
      err = 32'(region_word) >= SDM_CFG_WORDS + SDM_STAT_WORDS;
      for (int w = 0; w < SDM_CFG_WORDS; w++) begin
        if (32'(region_word) == w) rdata = sdm_cfg_words[w];
      end
      for (int w = 0; w < SDM_STAT_WORDS; w++) begin
        if (32'(region_word) == SDM_CFG_WORDS + w) rdata = sdm_stat_words[w];
      end
    end else if (sel_pwm) begin
      err = 32'(region_word) >= PWM_CFG_WORDS + PWM_STAT_WORDS;
      for (int w = 0; w < PWM_CFG_WORDS; w++) begin
        if (32'(region_word) == w) rdata = pwm_cfg_words[w];
      end
      for (int w = 0; w < PWM_STAT_WORDS; w++) begin
        if (32'(region_word) == PWM_CFG_WORDS + w) rdata = pwm_stat_words[w];
      end
    end else if (sel_sync || sel_sync_active) begin
      err = 32'(bank_word) >= SYNC_BANK_WORDS || (sel_sync && i_pwrite && pending_r);
      for (int w = 0; w < SYNC_BANK_WORDS; w++) begin
        if (32'(bank_word) == w) rdata = sel_sync ? sync_pending[w] : sync_active[w];
      end
    end else if (sel_cc || sel_cc_active) begin
      err = 32'(bank_word) >= CC_BANK_WORDS || (sel_cc && i_pwrite && pending_r);
      for (int w = 0; w < CC_BANK_WORDS; w++) begin
        if (32'(bank_word) == w) rdata = sel_cc ? cc_pending[w] : cc_active[w];
      end
    end else if (sel_mod || sel_mod_active) begin
      err = 32'(bank_word) >= MOD_BANK_WORDS || (sel_mod && i_pwrite && pending_r);
      for (int w = 0; w < MOD_BANK_WORDS; w++) begin
        if (32'(bank_word) == w) rdata = sel_mod ? mod_pending[w] : mod_active[w];
      end
    end else begin
      err = 1'b1;
    end
  end

  assign o_prdata = (rd && !err) ? rdata : '0;
  assign o_pslverr = access && err;

  // hold the control bits and the commit request
  assign ctrl_wdata = glb_cfg_t'(i_pwdata & strb_mask);
  assign commit_req = wr && sel_glb && 32'(region_word) == GLB_CTRL_WORD && ctrl_wdata.commit;
  assign copy = i_apex && pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_en_r <= GLB_CFG_RESET[0][0];
      pulse_r   <= '0;
      pending_r <= 1'b0;
      irq_en_r  <= GLB_IRQ_EN_RESET;
    end else begin
      pulse_r <= '0;
      if (wr && sel_glb && 32'(region_word) == GLB_CTRL_WORD) begin
        if (i_pstrb[0]) gate_en_r <= ctrl_wdata.gate_en;
        pulse_r <= ctrl_wdata & GLB_CTRL_PULSE;
      end
      if (wr && sel_glb && 32'(region_word) == GLB_IRQ_EN_WORD) begin
        irq_en_r <= (irq_en_r & ~(strb_mask & GLB_IRQ_EN_WMASK)) |
            (i_pwdata & strb_mask & GLB_IRQ_EN_WMASK);
      end

      // A request while one is pending, even in the apex clock that applies
      // it, is merged into the pending one.
      if (pending_r) begin
        pending_r <= !i_apex;
      end else begin
        pending_r <= commit_req;
      end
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
      if (wr && sel_glb && 32'(region_word) == GLB_STATUS_WORD) begin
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
      .i_wr   (wr && sel_seq && 32'(region_word) < SEQ_CFG_WORDS),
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
      .i_wr   (wr && sel_sdm && 32'(region_word) < SDM_CFG_WORDS),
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
      .i_wr   (wr && sel_pwm && 32'(region_word) < PWM_CFG_WORDS),
      .i_word (region_word),
      .i_wdata(i_pwdata),
      .i_wmask(strb_mask),
      .o_cfg  (pwm_cfg_words)
  );

  assign o_seq_cfg = seq_cfg_words;
  assign o_sdm_cfg = sdm_cfg_words;
  assign o_pwm_cfg = pwm_cfg_words;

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
      .i_wr      (wr && sel_sync),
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
      .i_wr      (wr && sel_cc),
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
      .WORDS(MOD_BANK_WORDS),
      .RESET(MOD_BANK_RESET),
      .WMASK(MOD_BANK_WMASK)
  ) u_mod_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr      (wr && sel_mod),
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

  // prot and outer regions hold their reset values until they are built
  assign o_prot_cfg = PROT_CFG_RESET;
  assign o_outer_cfg = OUTER_CFG_RESET;
  assign o_outer_coef = OUTER_BANK_RESET;

  logic unused_unbuilt;
  assign unused_unbuilt = ^{i_prot_stat, i_outer_stat};

  assign o_sync_coef = sync_active;
  assign o_cc_coef   = cc_active;
  assign o_mod_coef  = mod_active;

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
  assert property (o_pslverr |-> access);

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
