// Register file testbench
module tb_regs;
  import imb_pkg::*;
  import imb_reg_pkg::*;

  localparam int unsigned MAX_CLOCKS = 400_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned N_CFG = 6;
  localparam int unsigned N_BANKS = 4;
  localparam int unsigned REC = 5;
  localparam int unsigned OUTER = 3;
  localparam int unsigned CTRL_GATE_EN = 0;
  localparam int unsigned CTRL_COMMIT = 3;
  localparam int unsigned STATUS_COMMIT = 11;
  localparam int unsigned STATUS_CUT = 21;
  localparam int unsigned STATUS_CUT_ILIM = 22;
  localparam int unsigned STAT_CUT = 14;
  localparam int unsigned STAT_CUT_ILIM = 15;
  localparam int unsigned LAT_LIMIT_MAX = 480;

  typedef enum int {
    K_NONE,
    K_GLB,
    K_CFG,
    K_STAT,
    K_PEND,
    K_ACT,
    K_REC_INDEX,
    K_REC_DATA
  } kind_e;

  // clock, reset and stimulus
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic apex_drv = 1'b0;
  logic apex_on_access = 1'b0;
  logic ofs_on_access = 1'b0;
  logic ofs_drv = 1'b0;
  logic [3:0] ofs_ch = '0;
  logic [31:0] ofs_val = '0;
  logic [31:0] evt_w = '0;
  evt_t evt_view;
  logic [31:0] glb_stat_w = '0;
  logic cut_valid = 1'b0;
  logic cut_d_act = 1'b0;
  logic cut_q_act = 1'b0;
  logic cut_ilim = 1'b0;
  logic cut_evt;
  logic cut_ilim_evt;
  logic cut_flag;
  logic cut_ilim_flag;
  evt_t evt_in;
  glb_stat_t glb_stat_in;
  logic [SEQ_STAT_WORDS-1:0][31:0] seq_stat_w = '0;
  logic [SDM_STAT_WORDS-1:0][31:0] sdm_stat_w = '0;
  logic [PWM_STAT_WORDS-1:0][31:0] pwm_stat_w = '0;
  logic [PROT_STAT_WORDS-1:0][31:0] prot_stat_w = '0;
  logic [OUTER_STAT_WORDS-1:0][31:0] outer_stat_w = '0;
  logic [31:0] rec_stat_w = '0;
  logic rec_busy;
  logic rec_busy_drv = 1'b0;
  logic rec_rd;
  logic [REC_IDX_W-1:0] rec_index;
  logic [63:0] rec_data = '0;
  int unsigned rec_epoch = 0;
  logic apex;
  logic ofs_wr;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  glb_cfg_t glb_cfg;
  seq_cfg_t seq_cfg;
  sdm_cfg_t sdm_cfg;
  pwm_cfg_t pwm_cfg;
  sync_coef_t sync_coef;
  cc_coef_t cc_coef;
  mod_coef_t mod_coef;
  prot_cfg_t prot_cfg;
  outer_cfg_t outer_cfg;
  outer_coef_t outer_coef;
  rec_cfg_t rec_cfg;
  logic rec_start;
  logic irq;

  logic [31:0] glb_cfg_w;
  logic [SEQ_CFG_WORDS-1:0][31:0] seq_cfg_w;
  logic [SDM_CFG_WORDS-1:0][31:0] sdm_cfg_w;
  logic [PWM_CFG_WORDS-1:0][31:0] pwm_cfg_w;
  logic [SYNC_BANK_WORDS-1:0][31:0] sync_coef_w;
  logic [CC_BANK_WORDS-1:0][31:0] cc_coef_w;
  logic [MOD_BANK_WORDS-1:0][31:0] mod_coef_w;
  logic [PROT_CFG_WORDS-1:0][31:0] prot_cfg_w;
  logic [OUTER_CFG_WORDS-1:0][31:0] outer_cfg_w;
  logic [OUTER_BANK_WORDS-1:0][31:0] outer_coef_w;
  logic [REC_CFG_WORDS-1:0][31:0] rec_cfg_w;

  always #5 clk = ~clk;

  assign apex   = apex_drv || (apex_on_access && psel && penable);
  assign ofs_wr = ofs_drv || (ofs_on_access && psel && penable);

  regs_apb_host u_host (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  imb_regs u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .i_apex      (apex),
      .o_glb_cfg   (glb_cfg),
      .i_glb_stat  (glb_stat_in),
      .o_seq_cfg   (seq_cfg),
      .i_seq_stat  (seq_stat_t'(seq_stat_w)),
      .o_sdm_cfg   (sdm_cfg),
      .i_sdm_stat  (sdm_stat_t'(sdm_stat_w)),
      .o_pwm_cfg   (pwm_cfg),
      .i_pwm_stat  (pwm_stat_t'(pwm_stat_w)),
      .o_sync_coef (sync_coef),
      .o_cc_coef   (cc_coef),
      .o_mod_coef  (mod_coef),
      .o_prot_cfg  (prot_cfg),
      .i_prot_stat (prot_stat_t'(prot_stat_w)),
      .o_outer_cfg (outer_cfg),
      .i_outer_stat(outer_stat_t'(outer_stat_w)),
      .o_outer_coef(outer_coef),
      .o_rec_cfg   (rec_cfg),
      .o_rec_start (rec_start),
      .i_rec_stat  (rec_stat_t'(rec_stat_w)),
      .o_rec_rd    (rec_rd),
      .o_rec_index (rec_index),
      .i_rec_busy  (rec_busy),
      .i_rec_data  (rec_data),
      .i_ofs_wr    (ofs_wr),
      .i_ofs_ch    (ofs_ch),
      .i_ofs_val   (ofs_val),
      .i_evt       (evt_in),
      .o_irq       (irq)
  );

  assign glb_cfg_w = glb_cfg;
  assign seq_cfg_w = seq_cfg;
  assign sdm_cfg_w = sdm_cfg;
  assign pwm_cfg_w = pwm_cfg;
  assign sync_coef_w = sync_coef;
  assign cc_coef_w = cc_coef;
  assign mod_coef_w = mod_coef;
  assign prot_cfg_w = prot_cfg;
  assign outer_cfg_w = outer_cfg;
  assign outer_coef_w = outer_coef;
  assign rec_cfg_w = rec_cfg;
  assign evt_view = evt_t'(evt_w);

  // The cut flags reach the status as in imb_top. Both words are ORed with
  // the driven words, so every other case sees them unchanged.
  imb_regs_cut u_cut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cut_valid   (cut_valid),
      .i_cut_d_act   (cut_d_act),
      .i_cut_q_act   (cut_q_act),
      .i_cut_ilim    (cut_ilim),
      .o_cut_evt     (cut_evt),
      .o_cut_ilim_evt(cut_ilim_evt),
      .o_cut         (cut_flag),
      .o_cut_ilim    (cut_ilim_flag)
  );

  always_comb begin
    evt_in = evt_t'(evt_w);
    evt_in.cut = evt_in.cut || cut_evt;
    evt_in.cut_ilim = evt_in.cut_ilim || cut_ilim_evt;
    glb_stat_in = glb_stat_t'(glb_stat_w);
    glb_stat_in.cut = glb_stat_in.cut || cut_flag;
    glb_stat_in.cut_ilim = glb_stat_in.cut_ilim || cut_ilim_flag;
  end

  // The recorder macro is stood in for by a pattern of the index and of the
  // number of record writes so far. The recorder forces position 0 in reset.
  assign rec_busy = rst_n && rec_busy_drv;

  function automatic logic [63:0] rec_pattern(input int index, input int unsigned epoch);
    return {32'hC0DE_0000 | 32'(index), 32'h5EED_0000 | 32'(index)} ^ {2{32'(epoch) << 20}};
  endfunction

  always @(posedge clk) begin
    if (rec_busy) rec_epoch <= rec_epoch + 1;
    if (rec_rd) rec_data <= rec_pattern(rst_n ? int'(rec_index) : 0, rec_epoch);
  end

  // register map from the package
  int cfg_base[N_CFG];
  int cfg_words[N_CFG];
  int stat_words[N_CFG];
  logic [31:0] cfg_reset[N_CFG][32];
  logic [31:0] cfg_wmask[N_CFG][32];
  int bank_base[N_BANKS];
  int bank_words[N_BANKS];
  int bank_first_ch[N_BANKS];
  logic [31:0] bank_reset[N_BANKS][64];
  logic [31:0] bank_wmask[N_BANKS][64];
  string bank_name[N_BANKS] = '{"sync", "cc", "mod", "outer"};

  initial begin
    cfg_base = '{
        int'(SEQ_BASE),
        int'(SDM_BASE),
        int'(PWM_BASE),
        int'(PROT_BASE),
        int'(OUTER_CFG_BASE),
        int'(REC_BASE)
    };
    cfg_words = '{
        SEQ_CFG_WORDS,
        SDM_CFG_WORDS,
        PWM_CFG_WORDS,
        PROT_CFG_WORDS,
        OUTER_CFG_WORDS,
        REC_CFG_WORDS
    };
    stat_words = '{
        SEQ_STAT_WORDS,
        SDM_STAT_WORDS,
        PWM_STAT_WORDS,
        PROT_STAT_WORDS,
        OUTER_STAT_WORDS,
        REC_STAT_WORDS
    };
    for (int r = 0; r < N_CFG; r++) begin
      for (int w = 0; w < 32; w++) begin
        cfg_reset[r][w] = '0;
        cfg_wmask[r][w] = '0;
      end
    end
    for (int w = 0; w < SEQ_CFG_WORDS; w++) begin
      cfg_reset[0][w] = SEQ_CFG_RESET[w];
      cfg_wmask[0][w] = SEQ_CFG_WMASK[w];
    end
    for (int w = 0; w < SDM_CFG_WORDS; w++) begin
      cfg_reset[1][w] = SDM_CFG_RESET[w];
      cfg_wmask[1][w] = SDM_CFG_WMASK[w];
    end
    for (int w = 0; w < PWM_CFG_WORDS; w++) begin
      cfg_reset[2][w] = PWM_CFG_RESET[w];
      cfg_wmask[2][w] = PWM_CFG_WMASK[w];
    end
    for (int w = 0; w < PROT_CFG_WORDS; w++) begin
      cfg_reset[3][w] = PROT_CFG_RESET[w];
      cfg_wmask[3][w] = PROT_CFG_WMASK[w];
    end
    for (int w = 0; w < OUTER_CFG_WORDS; w++) begin
      cfg_reset[4][w] = OUTER_CFG_RESET[w];
      cfg_wmask[4][w] = OUTER_CFG_WMASK[w];
    end
    for (int w = 0; w < REC_CFG_WORDS; w++) begin
      cfg_reset[REC][w] = REC_CFG_RESET[w];
      cfg_wmask[REC][w] = REC_CFG_WMASK[w];
    end

    bank_base = '{
        int'(SYNC_BANK_BASE),
        int'(CC_BANK_BASE),
        int'(MOD_BANK_BASE),
        int'(OUTER_BANK_BASE)
    };
    bank_words = '{SYNC_BANK_WORDS, CC_BANK_WORDS, MOD_BANK_WORDS, OUTER_BANK_WORDS};
    bank_first_ch = '{CH_VA, CH_IGA, CH_VP, -1};
    for (int b = 0; b < N_BANKS; b++) begin
      for (int w = 0; w < 64; w++) begin
        bank_reset[b][w] = '0;
        bank_wmask[b][w] = '0;
      end
    end
    for (int w = 0; w < SYNC_BANK_WORDS; w++) begin
      bank_reset[0][w] = SYNC_BANK_RESET[w];
      bank_wmask[0][w] = SYNC_BANK_WMASK[w];
    end
    for (int w = 0; w < CC_BANK_WORDS; w++) begin
      bank_reset[1][w] = CC_BANK_RESET[w];
      bank_wmask[1][w] = CC_BANK_WMASK[w];
    end
    for (int w = 0; w < MOD_BANK_WORDS; w++) begin
      bank_reset[2][w] = MOD_BANK_RESET[w];
      bank_wmask[2][w] = MOD_BANK_WMASK[w];
    end
    for (int w = 0; w < OUTER_BANK_WORDS; w++) begin
      bank_reset[OUTER][w] = OUTER_BANK_RESET[w];
      bank_wmask[OUTER][w] = OUTER_BANK_WMASK[w];
    end
  end

  // map an address the way the register guide describes it
  function automatic void decode(input logic [11:0] addr, output kind_e kind, output int unit,
                                 output int word);
    int a;
    a    = int'(addr) & 'hFFC;
    kind = K_NONE;
    unit = 0;
    word = 0;
    if (a >= int'(GLB_BASE) && a < int'(GLB_BASE) + 4 * REGION_WORDS) begin
      word = (a - int'(GLB_BASE)) / 4;
      if (word < GLB_WORDS) kind = K_GLB;
    end
    for (int r = 0; r < N_CFG; r++) begin
      if (a >= cfg_base[r] && a < cfg_base[r] + 4 * REGION_WORDS) begin
        unit = r;
        word = (a - cfg_base[r]) / 4;
        if (word < cfg_words[r]) begin
          kind = K_CFG;
        end else if (word < cfg_words[r] + stat_words[r]) begin
          kind = K_STAT;
          word = word - cfg_words[r];
        end else if (r == REC && word == REC_INDEX_WORD) begin
          kind = K_REC_INDEX;
        end else if (r == REC && (word == REC_DATA_LO_WORD || word == REC_DATA_HI_WORD)) begin
          kind = K_REC_DATA;
        end
      end
    end
    for (int b = 0; b < N_BANKS; b++) begin
      if (a >= bank_base[b] && a < bank_base[b] + 4 * BANK_WORDS) begin
        unit = b;
        word = (a - bank_base[b]) / 4;
        if (word < bank_words[b]) kind = K_PEND;
      end
      if (a >= bank_base[b] + int'(ACTIVE_MIRROR_OFS) &&
          a < bank_base[b] + int'(ACTIVE_MIRROR_OFS) + 4 * BANK_WORDS) begin
        unit = b;
        word = (a - bank_base[b] - int'(ACTIVE_MIRROR_OFS)) / 4;
        if (word < bank_words[b]) kind = K_ACT;
      end
    end
  endfunction

  // expected state
  bit model_valid = 1'b0;
  bit m_gate_en;
  logic [31:0] m_pulse;
  bit m_pending;
  logic [31:0] m_status;
  logic [31:0] m_irq_en;
  bit m_irq;
  logic [31:0] m_cfg[N_CFG][32];
  logic [31:0] m_pend[N_BANKS][64];
  logic [31:0] m_act[N_BANKS][64];
  int m_rec_index;
  bit m_rec_start;
  bit m_rec_trigger;
  bit m_wait;
  bit m_rec_hold;
  bit m_cut_valid;
  bit m_cut;
  bit m_cut_ilim;
  int unsigned errors = 0;
  int unsigned checked_reads = 0;
  int unsigned clocks = 0;
  int unsigned commits_applied = 0;
  int unsigned rec_waits = 0;
  int unsigned read_waits = 0;

  // response sampled for the transfer in flight
  bit t_valid;
  bit t_err;
  logic [31:0] t_data;

  function automatic logic [31:0] stat_word(input int unit, input int word);
    case (unit)
      0: return seq_stat_w[word];
      1: return sdm_stat_w[word];
      2: return pwm_stat_w[word];
      3: return prot_stat_w[word];
      4: return outer_stat_w[word];
      default: return rec_stat_w;
    endcase
  endfunction

  function automatic void model_read(input logic [11:0] addr, output logic [31:0] data,
                                     output bit err);
    kind_e kind;
    int unit;
    int word;
    decode(addr, kind, unit, word);
    data = '0;
    err  = 1'b0;
    case (kind)
      K_GLB: begin
        case (word)
          GLB_ID_WORD: data = GLB_ID_VALUE;
          GLB_VERSION_WORD: data = GLB_VERSION_VALUE;
          GLB_CTRL_WORD: data = 32'(m_gate_en);
          GLB_COMMIT_WORD: data = 32'(m_pending);
          GLB_STATUS_WORD: data = m_status;
          GLB_IRQ_EN_WORD: data = m_irq_en;
          default: begin
            data = glb_stat_w;
            data[STAT_CUT] = data[STAT_CUT] || m_cut;
            data[STAT_CUT_ILIM] = data[STAT_CUT_ILIM] || m_cut_ilim;
          end
        endcase
      end
      K_CFG: data = m_cfg[unit][word];
      K_STAT: data = stat_word(unit, word);
      K_PEND: data = m_pend[unit][word];
      K_ACT: data = m_act[unit][word];
      K_REC_INDEX: data = 32'(m_rec_index);
      K_REC_DATA: begin
        logic [63:0] record;
        record = rec_pattern(rst_n ? m_rec_index : 0, rec_epoch);
        data   = (word == REC_DATA_HI_WORD) ? record[63:32] : record[31:0];
      end
      default: err = 1'b1;
    endcase
  endfunction

  function automatic void model_reset();
    m_gate_en     = 1'b0;
    m_pulse       = '0;
    m_pending     = 1'b0;
    m_status      = '0;
    m_irq_en      = '0;
    m_irq         = 1'b0;
    m_rec_index   = 0;
    m_rec_start   = 1'b0;
    m_rec_trigger = 1'b0;
    m_wait        = 1'b0;
    m_cut_valid   = 1'b0;
    m_cut         = 1'b0;
    m_cut_ilim    = 1'b0;
    for (int r = 0; r < N_CFG; r++) begin
      for (int w = 0; w < 32; w++) m_cfg[r][w] = cfg_reset[r][w];
    end
    for (int b = 0; b < N_BANKS; b++) begin
      for (int w = 0; w < 64; w++) begin
        m_pend[b][w] = bank_reset[b][w];
        m_act[b][w]  = bank_reset[b][w];
      end
    end
  endfunction

  task automatic report(input string what);
    errors++;
    $display("[regs] ERROR at clock %0d: %s", clocks, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  // compare every output with the expected state
  task automatic check_outputs();
    logic [31:0] exp_ctrl;
    logic [REC_CFG_WORDS-1:0][31:0] exp_rec;
    exp_ctrl = (m_pulse & 32'hE) | 32'(m_gate_en);
    if (glb_cfg_w !== exp_ctrl) report($sformatf("o_glb_cfg %h, expected %h", glb_cfg_w, exp_ctrl));
    if (irq !== m_irq) report($sformatf("o_irq %b, expected %b", irq, m_irq));
    for (int w = 0; w < SEQ_CFG_WORDS; w++) begin
      if (seq_cfg_w[w] !== m_cfg[0][w])
        report($sformatf("o_seq_cfg word %0d %h, expected %h", w, seq_cfg_w[w], m_cfg[0][w]));
    end
    for (int w = 0; w < SDM_CFG_WORDS; w++) begin
      if (sdm_cfg_w[w] !== m_cfg[1][w])
        report($sformatf("o_sdm_cfg word %0d %h, expected %h", w, sdm_cfg_w[w], m_cfg[1][w]));
    end
    for (int w = 0; w < PWM_CFG_WORDS; w++) begin
      if (pwm_cfg_w[w] !== m_cfg[2][w])
        report($sformatf("o_pwm_cfg word %0d %h, expected %h", w, pwm_cfg_w[w], m_cfg[2][w]));
    end
    for (int w = 0; w < PROT_CFG_WORDS; w++) begin
      if (prot_cfg_w[w] !== m_cfg[3][w])
        report($sformatf("o_prot_cfg word %0d %h, expected %h", w, prot_cfg_w[w], m_cfg[3][w]));
    end
    for (int w = 0; w < OUTER_CFG_WORDS; w++) begin
      if (outer_cfg_w[w] !== m_cfg[4][w])
        report($sformatf("o_outer_cfg word %0d %h, expected %h", w, outer_cfg_w[w], m_cfg[4][w]));
    end
    for (int w = 0; w < REC_CFG_WORDS; w++) exp_rec[w] = m_cfg[REC][w];
    exp_rec[0][1] = m_rec_trigger;
    if (rec_cfg_w !== exp_rec) report($sformatf("o_rec_cfg %h, expected %h", rec_cfg_w, exp_rec));
    if (rec_start !== m_rec_start)
      report($sformatf("o_rec_start %b, expected %b", rec_start, m_rec_start));
    if (int'(rec_index) != m_rec_index)
      report($sformatf("o_rec_index %0d, expected %0d", rec_index, m_rec_index));
    for (int w = 0; w < SYNC_BANK_WORDS; w++) begin
      if (sync_coef_w[w] !== m_act[0][w])
        report($sformatf("o_sync_coef word %0d %h, expected %h", w, sync_coef_w[w], m_act[0][w]));
    end
    for (int w = 0; w < CC_BANK_WORDS; w++) begin
      if (cc_coef_w[w] !== m_act[1][w])
        report($sformatf("o_cc_coef word %0d %h, expected %h", w, cc_coef_w[w], m_act[1][w]));
    end
    for (int w = 0; w < MOD_BANK_WORDS; w++) begin
      if (mod_coef_w[w] !== m_act[2][w])
        report($sformatf("o_mod_coef word %0d %h, expected %h", w, mod_coef_w[w], m_act[2][w]));
    end
    for (int w = 0; w < OUTER_BANK_WORDS; w++) begin
      if (outer_coef_w[w] !== m_act[OUTER][w])
        report($sformatf(
               "o_outer_coef word %0d %h, expected %h", w, outer_coef_w[w], m_act[OUTER][w]));
    end
  endtask

  // Step the expected state on every clock, sampled mid-cycle. Read data and
  // the error are taken in every clock of a transfer that does not complete,
  // from the state of that clock, and compared when the transfer completes.
  always @(negedge clk) begin
    kind_e kind;
    int unit;
    int word;
    logic [31:0] exp_data;
    bit exp_err;
    logic [31:0] mask;
    logic [31:0] merged;
    logic [31:0] events;
    logic [31:0] w1c;
    bit commit_wr;
    bit complete;
    bit sample;
    bit exp_pready;
    bit n_pending;
    bit n_irq;
    logic [31:0] n_status;
    logic [31:0] n_pend[N_BANKS][64];
    logic [31:0] n_act[N_BANKS][64];

    clocks++;
    if (clocks > MAX_CLOCKS) begin
      $display("TEST FAILED");
      $fatal(1, "cycle watchdog expired");
    end

    exp_pready = rst_n && !m_wait;
    if (model_valid && pready !== exp_pready)
      report($sformatf("o_pready %b, expected %b (reset %b)", pready, exp_pready, rst_n));
    complete = psel && penable && pready;
    sample   = psel && !complete;
    decode(paddr, kind, unit, word);

    if (!rst_n) begin
      model_reset();
      model_valid = 1'b1;
    end
    if (model_valid) begin
      if (rst_n) check_outputs();

      // compare the response of a completing transfer
      if (complete) begin
        checked_reads++;
        if (!t_valid) report($sformatf("%h completed without a sampling clock", paddr));
        if (pslverr !== t_err)
          report($sformatf(
                 "%s %h: PSLVERR %b, expected %b", pwrite ? "write" : "read", paddr, pslverr, t_err
                 ));
        if (!pwrite && prdata !== t_data)
          report($sformatf("read %h: %h, expected %h", paddr, prdata, t_data));
        t_valid = 1'b0;
      end

      // sample the response, the lock is the commit state of the next clock
      // a recorder read takes the word of the macro in the clock after its
      // read and does not sample again there
      m_wait = 1'b0;
      if (sample && m_rec_hold && rst_n) begin
        m_rec_hold = 1'b0;
      end else if (sample) begin
        model_read(paddr, exp_data, exp_err);
        if (pwrite && kind == K_PEND && rst_n && m_pending && !apex) exp_err = 1'b1;
        t_valid = 1'b1;
        t_err   = exp_err;
        t_data  = (pwrite || exp_err) ? '0 : exp_data;

        // a register read waits one clock and takes its data there
        if (!pwrite && kind != K_REC_DATA && !penable) begin
          t_valid = 1'b0;
          m_wait  = 1'b1;
          read_waits++;
        end
        if (!pwrite && kind == K_REC_DATA) begin
          m_wait = 1'b1;
          m_rec_hold = !rec_busy;
          if (rec_busy) rec_waits++;
        end
      end
    end
    if (rst_n && model_valid) begin
      n_pend = m_pend;
      n_act = m_act;
      w1c = '0;
      commit_wr = 1'b0;
      mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

      // commit copy, then the auto offset into both copies
      if (apex && m_pending) begin
        for (int b = 0; b < N_BANKS; b++) begin
          for (int w = 0; w < bank_words[b]; w++) n_act[b][w] = m_pend[b][w];
        end
        commits_applied++;
      end
      if (ofs_wr && ofs_ch <= 10) begin
        int b;
        int w;
        b = (ofs_ch < 3) ? 0 : (ofs_ch < 9) ? 1 : 2;
        w = 2 * (int'(ofs_ch) - bank_first_ch[b]);
        if (w < bank_words[b]) begin
          n_act[b][w]  = (ofs_val & bank_wmask[b][w]) | (bank_reset[b][w] & ~bank_wmask[b][w]);
          n_pend[b][w] = n_act[b][w];
        end
      end

      // ARM clears itself when the recorder enters DONE, a write of the clock wins
      if (evt_view.rec_done) m_cfg[REC][REC_CTRL_WORD][0] = 1'b0;

      // host write
      n_irq = |(m_status & m_irq_en);
      m_pulse = '0;
      m_rec_start = 1'b0;
      m_rec_trigger = 1'b0;
      if (complete && pwrite && !t_err) begin
        case (kind)
          K_GLB: begin
            if (word == GLB_CTRL_WORD) begin
              if (pstrb[0]) m_gate_en = pwdata[CTRL_GATE_EN];
              m_pulse   = pwdata & mask & 32'hE;
              commit_wr = pstrb[0] && pwdata[CTRL_COMMIT];
            end else if (word == GLB_STATUS_WORD) begin
              w1c = pwdata & mask;
            end else if (word == GLB_IRQ_EN_WORD) begin
              m_irq_en = (m_irq_en & ~mask) | (pwdata & mask);
            end
          end
          K_CFG: begin
            merged = (m_cfg[unit][word] & ~mask) | (pwdata & mask);
            if (unit == 0 && word == 0 && merged[8:0] > 9'(LAT_LIMIT_MAX))
              merged[8:0] = 9'(LAT_LIMIT_MAX);
            m_cfg[unit][word] = (m_cfg[unit][word] & ~cfg_wmask[unit][word]) | (merged & cfg_wmask[unit][word]);
            if (unit == REC && word == REC_CTRL_WORD && pstrb[0]) begin
              m_rec_start   = pwdata[0];
              m_rec_trigger = pwdata[1];
            end
          end
          K_PEND: begin
            n_pend[unit][word] = (m_pend[unit][word] & ~(mask & bank_wmask[unit][word])) |
                (pwdata & mask & bank_wmask[unit][word]);
          end
          K_REC_INDEX: begin
            m_rec_index = ((m_rec_index & ~int'(mask[8:0])) | int'(pwdata[8:0] & mask[8:0]));
          end
          default: ;
        endcase
      end
      if (complete && !pwrite && kind == K_REC_DATA && word == REC_DATA_HI_WORD)
        m_rec_index = (m_rec_index + 1) % REC_DEPTH;

      // status, interrupt and commit state
      events = evt_w;
      if (apex && m_pending) events[STATUS_COMMIT] = 1'b1;

      // the cut of a tick counts once, in the clock its valid bit rises
      if (cut_valid && !m_cut_valid) begin
        if (cut_d_act || cut_q_act) events[STATUS_CUT] = 1'b1;
        if (cut_ilim) events[STATUS_CUT_ILIM] = 1'b1;
        m_cut      = cut_d_act || cut_q_act;
        m_cut_ilim = cut_ilim;
      end
      m_cut_valid = cut_valid;
      n_status = (m_status & ~w1c) | events;
      n_pending = m_pending ? !apex : commit_wr;
      m_status = n_status;
      m_irq = n_irq;
      m_pending = n_pending;
      m_pend = n_pend;
      m_act = n_act;
    end
  end

  // directed-check helpers
  // Stimulus changes 1 time unit after the rising edge, away from both the
  // sampling edge and the mid-cycle model step.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic expect_true(input bit cond, input string what);
    if (!cond) report(what);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    bit err;
    u_host.write(addr, data, err, strb);
    if (err != exp_err) report($sformatf("write %h: error %b, expected %b", addr, err, exp_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    u_host.read(addr, data, err);
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expected) report($sformatf("read %h: %h, expected %h", addr, data, expected));
  endtask

  task automatic pulse_apex();
    apex_drv = 1'b1;
    step();
    apex_drv = 1'b0;
  endtask

  function automatic logic [11:0] glb_addr(input int word);
    return 12'(int'(GLB_BASE) + 4 * word);
  endfunction

  function automatic logic [11:0] bank_addr(input int b, input int w, input bit active = 1'b0);
    return 12'(bank_base[b] + 4 * w + (active ? int'(ACTIVE_MIRROR_OFS) : 0));
  endfunction

  function automatic logic [31:0] active_out(input int b, input int w);
    case (b)
      0: return sync_coef_w[w];
      1: return cc_coef_w[w];
      2: return mod_coef_w[w];
      default: return outer_coef_w[w];
    endcase
  endfunction

  function automatic int writable_word(input int b, input int nth);
    int found = 0;
    for (int w = 0; w < bank_words[b]; w++) begin
      if (bank_wmask[b][w] != '0) begin
        if (found == nth) return w;
        found++;
      end
    end
    return -1;
  endfunction

  function automatic logic [31:0] bank_value(input int b, input int w, input logic [31:0] data);
    return (data & bank_wmask[b][w]) | (bank_reset[b][w] & ~bank_wmask[b][w]);
  endfunction

  task automatic do_reset(input int unsigned length);
    rst_n = 1'b0;
    repeat (length) step();
    rst_n = 1'b1;
  endtask

  task automatic commit();
    wr(glb_addr(GLB_CTRL_WORD), 32'(1) << CTRL_COMMIT);
  endtask

  // every address: reset value, access type and error response
  task automatic case_map();
    logic [31:0] data;
    bit err;
    int mapped = 0;
    int unmapped = 0;
    int read_only = 0;
    kind_e kind;
    int unit;
    int word;
    logic [11:0] order[1024];

    $display("[regs] map: reading every address after reset");
    for (int a = 0; a < 4096; a += 4) begin
      u_host.read(12'(a), data, err);
      decode(12'(a), kind, unit, word);
      if (kind == K_NONE) unmapped++;
      else mapped++;
      if (kind == K_STAT || kind == K_ACT || (kind == K_GLB && word != GLB_CTRL_WORD &&
          word != GLB_STATUS_WORD && word != GLB_IRQ_EN_WORD))
        read_only++;
    end
    $display("[regs] map: %0d mapped words (%0d read-only), %0d unmapped", mapped, read_only,
             unmapped);

    for (int a = 0; a < 1024; a++) order[a] = 12'(4 * a);
    for (int pass = 0; pass < 4; pass++) begin
      logic [31:0] pattern;
      pattern = (pass == 0) ? '1 : (pass == 1) ? '0 : 32'($urandom);
      $display("[regs] map: write pass %0d (pattern %h, random strobes %0d)", pass, pattern,
               pass >= 2);
      order.shuffle();
      for (int i = 0; i < 1024; i++) begin
        if (order[i] == glb_addr(GLB_CTRL_WORD)) continue;
        u_host.write(order[i], (pass == 3) ? 32'($urandom) : pattern, err,
                     (pass >= 2) ? 4'($urandom) : 4'hF);
        u_host.read(order[i], data, err);
      end
    end

    $display("[regs] map: unaligned addresses ignore bits 1:0");
    for (int i = 0; i < 200; i++) begin
      logic [11:0] a;
      a = 12'($urandom);
      if ((a & 12'hFFC) == glb_addr(GLB_CTRL_WORD)) continue;
      u_host.write(a, $urandom, err, 4'($urandom));
      u_host.read(a, data, err);
    end

    $display("[regs] map: read data is taken in the wait clock");
    glb_stat_w = 32'h1111_1111;
    step();
    fork
      rd_expect(glb_addr(GLB_STAT_WORD), 32'h2222_2222);
      begin
        step();
        glb_stat_w = 32'h2222_2222;
      end
    join
    fork
      rd_expect(glb_addr(GLB_STAT_WORD), 32'h2222_2222);
      begin
        repeat (2) step();
        glb_stat_w = 32'h3333_3333;
      end
    join
    rd_expect(glb_addr(GLB_STAT_WORD), 32'h3333_3333);

    $display("[regs] map: control pulses and gate enable");
    wr(glb_addr(GLB_CTRL_WORD), 32'h0000_0001);
    rd_expect(glb_addr(GLB_CTRL_WORD), 32'h1);
    wr(glb_addr(GLB_CTRL_WORD), 32'hFFFF_FFF7);
    rd_expect(glb_addr(GLB_CTRL_WORD), 32'h1);
    wr(glb_addr(GLB_CTRL_WORD), 32'h0000_0006, 1'b0, 4'h2);
    rd_expect(glb_addr(GLB_CTRL_WORD), 32'h1);
    wr(glb_addr(GLB_CTRL_WORD), 32'h0000_0000);
    rd_expect(glb_addr(GLB_CTRL_WORD), 32'h0);

    $display("[regs] map: latency limit is stored as at most %0d", LAT_LIMIT_MAX);
    wr(SEQ_BASE, 32'd481);
    rd_expect(SEQ_BASE, 32'd480);
    wr(SEQ_BASE, 32'd100);
    rd_expect(SEQ_BASE, 32'd100);
    wr(SEQ_BASE, 32'h0000_0100, 1'b0, 4'h2);
    rd_expect(SEQ_BASE, 32'd356);
    wr(SEQ_BASE, 32'h0000_01FF);
    rd_expect(SEQ_BASE, 32'd480);
  endtask

  // sticky status, interrupt enable and event collisions
  task automatic case_status();
    logic [31:0] data;
    $display("[regs] status: events set sticky bits");
    wr(glb_addr(GLB_IRQ_EN_WORD), '0);
    wr(glb_addr(GLB_STATUS_WORD), '1);
    rd_expect(glb_addr(GLB_STATUS_WORD), '0);
    for (int b = 0; b < 32; b++) begin
      evt_w = 32'(1) << b;
      step();
      evt_w = '0;
    end
    u_host.idle(1);
    rd_expect(glb_addr(GLB_STATUS_WORD), '1);
    expect_true(!irq, "interrupt raised with every enable clear");

    $display("[regs] status: enable and clear one bit at a time");
    for (int b = 0; b < 32; b++) begin
      wr(glb_addr(GLB_IRQ_EN_WORD), 32'(1) << b);
      u_host.idle(1);
      expect_true(irq, $sformatf("interrupt missing for status bit %0d", b));
      wr(glb_addr(GLB_STATUS_WORD), 32'(1) << b);
      u_host.idle(1);
      expect_true(!irq, $sformatf("interrupt stuck after clearing bit %0d", b));
    end

    $display("[regs] status: an event in the clearing clock is kept");
    wr(glb_addr(GLB_STATUS_WORD), '1);
    wr(glb_addr(GLB_IRQ_EN_WORD), '1);
    evt_w = 32'h0000_0040;
    step();
    evt_w = '0;
    u_host.idle(2);
    expect_true(irq, "interrupt missing for the overrun event");
    fork
      wr(glb_addr(GLB_STATUS_WORD), 32'h0000_0040);
      begin
        step();
        evt_w = 32'h0000_0040;
        step();
        evt_w = '0;
      end
    join
    rd_expect(glb_addr(GLB_STATUS_WORD), 32'h0000_0040);
    wr(glb_addr(GLB_STATUS_WORD), 32'h0000_0040);
    rd(glb_addr(GLB_STATUS_WORD), data);
    expect_true(data == '0, "status not cleared");
    wr(glb_addr(GLB_IRQ_EN_WORD), '0);
  endtask

  // commit atomicity and every collision on the banks
  task automatic case_commit();
    int b;
    int kp;
    int ki;
    int other;
    logic [31:0] val_a;
    logic [31:0] val_b;
    logic [31:0] previous[N_BANKS][64];
    logic [31:0] data;
    bit err;

    $display("[regs] commit: all banks swap in the apex clock");
    for (int bk = 0; bk < N_BANKS; bk++) begin
      for (int w = 0; w < bank_words[bk]; w++) begin
        wr(bank_addr(bk, w), $urandom);
        previous[bk][w] = active_out(bk, w);
      end
    end
    commit();
    rd_expect(glb_addr(GLB_COMMIT_WORD), 32'h1);
    u_host.idle(5);
    for (int bk = 0; bk < N_BANKS; bk++) begin
      for (int w = 0; w < bank_words[bk]; w++) begin
        expect_true(active_out(bk, w) == previous[bk][w], "active bank changed before the apex");
      end
    end
    apex_drv = 1'b1;
    step();
    apex_drv = 1'b0;
    for (int bk = 0; bk < N_BANKS; bk++) begin
      for (int w = 0; w < bank_words[bk]; w++) begin
        expect_true(active_out(bk, w) == m_pend[bk][w], "active bank not copied in the apex clock");
      end
    end
    rd_expect(glb_addr(GLB_COMMIT_WORD), 32'h0);
    rd(glb_addr(GLB_STATUS_WORD), data);
    expect_true(data[STATUS_COMMIT], "commit-applied status bit missing");
    wr(glb_addr(GLB_STATUS_WORD), '1);

    // pick a coefficient pair in one bank
    b  = -1;
    kp = -1;
    ki = -1;
    for (int bk = N_BANKS - 1; bk >= 0; bk--) begin
      if (writable_word(bk, 1) >= 0) begin
        b  = bk;
        kp = writable_word(bk, 0);
        ki = writable_word(bk, 1);
      end
    end
    if (b < 0) begin
      report("no bank has two writable words, so the pair cases cannot run");
      return;
    end
    $display("[regs] commit: pair cases use %s bank words %0d and %0d", bank_name[b], kp, ki);

    $display("[regs] commit: a write between request and apex is refused");
    val_a = 32'h0001_1111;
    val_b = 32'h0002_2222;
    wr(bank_addr(b, kp), val_a);
    wr(bank_addr(b, ki), val_a);
    pulse_apex();
    commit();
    wr(bank_addr(b, kp), val_b, 1'b1);
    rd_expect(bank_addr(b, kp), bank_value(b, kp, val_a));
    rd_expect(glb_addr(GLB_COMMIT_WORD), 32'h1);
    pulse_apex();
    expect_true(active_out(b, kp) == bank_value(b, kp, val_a),
                "uncommitted value reached the active bank");
    expect_true(active_out(b, ki) == bank_value(b, ki, val_a), "committed pair incomplete");
    rd_expect(bank_addr(b, kp, 1'b1), bank_value(b, kp, val_a));
    rd_expect(bank_addr(b, ki, 1'b1), bank_value(b, ki, val_a));
    wr(bank_addr(b, kp), val_b);
    rd_expect(bank_addr(b, kp), bank_value(b, kp, val_b));
    expect_true(active_out(b, kp) == bank_value(b, kp, val_a),
                "write without commit reached the active bank");

    $display("[regs] commit: a write in the apex clock of a commit is refused");
    commit();
    apex_on_access = 1'b1;
    wr(bank_addr(b, ki), 32'h0003_3333, 1'b1);
    apex_on_access = 1'b0;
    expect_true(active_out(b, kp) == bank_value(b, kp, val_b),
                "commit not applied in the apex clock");
    expect_true(active_out(b, ki) == bank_value(b, ki, val_a),
                "refused write changed the active bank");
    rd_expect(bank_addr(b, ki), bank_value(b, ki, val_a));
    rd_expect(glb_addr(GLB_COMMIT_WORD), 32'h0);

    $display("[regs] commit: a second request before the apex is merged");
    wr(glb_addr(GLB_STATUS_WORD), '1);
    wr(bank_addr(b, kp), 32'h0004_4444);
    commit();
    commit();
    pulse_apex();
    rd_expect(glb_addr(GLB_COMMIT_WORD), 32'h0);
    expect_true(active_out(b, kp) == bank_value(b, kp, 32'h0004_4444), "merged commit not applied");
    wr(bank_addr(b, kp), 32'h0005_5555);
    pulse_apex();
    expect_true(active_out(b, kp) == bank_value(b, kp, 32'h0004_4444),
                "merged commit applied twice");

    $display("[regs] commit: a request in the apex clock of a pending commit is merged");
    commit();
    apex_on_access = 1'b1;
    commit();
    apex_on_access = 1'b0;
    rd_expect(glb_addr(GLB_COMMIT_WORD), 32'h0);
    expect_true(active_out(b, kp) == bank_value(b, kp, 32'h0005_5555), "commit not applied");

    $display("[regs] commit: a request in a plain apex clock waits for the next apex");
    wr(bank_addr(b, kp), 32'h0006_6666);
    apex_on_access = 1'b1;
    commit();
    apex_on_access = 1'b0;
    rd_expect(glb_addr(GLB_COMMIT_WORD), 32'h1);
    expect_true(active_out(b, kp) == bank_value(b, kp, 32'h0005_5555),
                "commit applied in its own request clock");
    pulse_apex();
    expect_true(active_out(b, kp) == bank_value(b, kp, 32'h0006_6666),
                "commit not applied at the next apex");

    $display("[regs] commit: a commit during a trip is applied");
    wr(bank_addr(b, kp), 32'h0007_7777);
    wr(glb_addr(GLB_CTRL_WORD), 32'h0000_0002);
    glb_stat_w = 32'h0000_0100;
    evt_w = 32'h0000_0400;
    step();
    evt_w = '0;
    commit();
    pulse_apex();
    expect_true(active_out(b, kp) == bank_value(b, kp, 32'h0007_7777),
                "commit during a trip not applied");
    glb_stat_w = '0;

    $display("[regs] commit: auto offset against host writes");
    for (int ch = 0; ch < 11; ch++) begin
      int ob;
      int ow;
      ob = (ch < 3) ? 0 : (ch < 9) ? 1 : 2;
      ow = 2 * (ch - bank_first_ch[ob]);
      if (ow >= bank_words[ob]) continue;
      // same word, same clock: host wins in the pending copy
      ofs_ch = 4'(ch);
      ofs_val = 32'h00AB_0000 + 32'(ch);
      ofs_on_access = 1'b1;
      wr(bank_addr(ob, ow), 32'h00CD_0000 + 32'(ch));
      ofs_on_access = 1'b0;
      expect_true(active_out(ob, ow) == bank_value(ob, ow, 32'h00AB_0000 + 32'(ch)), $sformatf(
                  "offset of channel %0d missing in the active copy", ch));
      rd_expect(bank_addr(ob, ow), bank_value(ob, ow, 32'h00CD_0000 + 32'(ch)));
      // alone: both copies
      ofs_drv = 1'b1;
      ofs_val = 32'h00EF_0000 + 32'(ch);
      step();
      ofs_drv = 1'b0;
      rd_expect(bank_addr(ob, ow), bank_value(ob, ow, 32'h00EF_0000 + 32'(ch)));
      rd_expect(bank_addr(ob, ow, 1'b1), bank_value(ob, ow, 32'h00EF_0000 + 32'(ch)));
    end
    ofs_ch  = 4'd11;
    ofs_val = '1;
    ofs_drv = 1'b1;
    step();
    ofs_drv = 1'b0;

    $display("[regs] commit: auto offset in the apex clock of a commit");
    if (bank_words[0] > 0 && bank_wmask[0][0] != '0) begin
      wr(bank_addr(0, 0), 32'h0101_0101);
      commit();
      ofs_ch   = 4'(CH_VA);
      ofs_val  = 32'h0202_0202;
      ofs_drv  = 1'b1;
      apex_drv = 1'b1;
      step();
      ofs_drv  = 1'b0;
      apex_drv = 1'b0;
      rd_expect(bank_addr(0, 0), bank_value(0, 0, 32'h0202_0202));
      rd_expect(bank_addr(0, 0, 1'b1), bank_value(0, 0, 32'h0202_0202));
    end else begin
      report("sync word 0 is not writable, so the offset-at-apex case cannot run");
    end
  endtask

  // reset in mid-traffic and an access right after it
  task automatic case_reset();
    logic [31:0] data;
    bit err;
    kind_e kind;
    int unit;
    int word;
    int target;

    $display("[regs] reset: fill registers");
    for (int i = 0; i < 300; i++) begin
      logic [11:0] a;
      a = 12'($urandom) & 12'hFFC;
      if (a == glb_addr(GLB_CTRL_WORD)) continue;
      u_host.write(a, $urandom, err);
    end
    wr(glb_addr(GLB_IRQ_EN_WORD), '1);
    wr(glb_addr(GLB_CTRL_WORD), 32'h1);
    commit();

    $display("[regs] reset: one-clock reset during an access phase");
    fork
      wr(SEQ_BASE, 32'd123);
      begin
        step();
        rst_n = 1'b0;
        step();
        rst_n = 1'b1;
      end
    join
    rd_expect(SEQ_BASE, 32'd123);
    rd_expect(glb_addr(GLB_COMMIT_WORD), 32'h0);
    rd_expect(glb_addr(GLB_CTRL_WORD), 32'h0);

    $display("[regs] reset: long reset across a setup phase, access in the first clock after");
    fork
      rd_expect(glb_addr(GLB_IRQ_EN_WORD), '0);
      begin
        rst_n = 1'b0;
        repeat (6) step();
        rst_n = 1'b1;
      end
    join

    $display("[regs] reset: setup in the last reset clock, access in the first clock after");
    wr(glb_addr(GLB_IRQ_EN_WORD), 32'h55);
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    rd_expect(glb_addr(GLB_IRQ_EN_WORD), '0);

    $display("[regs] reset: one-clock reset in the setup clock of a read");
    for (int i = 0; i < 5; i++) begin
      logic [11:0] a;
      case (i)
        0: a = glb_addr(GLB_IRQ_EN_WORD);
        1: a = SDM_BASE;
        2: a = bank_addr(1, writable_word(1, 0));
        3: a = 12'(int'(REC_BASE) + 4 * REC_INDEX_WORD);
        default: a = 12'(int'(PROT_BASE) + 4);
      endcase
      wr(a, 32'h0000_0155);
      fork
        u_host.read(a, data, err);
        begin
          rst_n = 1'b0;
          step();
          rst_n = 1'b1;
        end
      join
    end

    $display("[regs] reset: setup in the first clock after reset");
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    step();
    rd_expect(glb_addr(GLB_ID_WORD), GLB_ID_VALUE);

    $display("[regs] reset: every register back at its reset value");
    for (int i = 0; i < 200; i++) begin
      logic [11:0] a;
      a = 12'($urandom) & 12'hFFC;
      if (a == glb_addr(GLB_CTRL_WORD)) continue;
      u_host.write(a, $urandom, err);
    end
    commit();
    ofs_drv = 1'b1;
    ofs_ch  = 4'd0;
    ofs_val = $urandom;
    evt_w   = '1;
    rst_n   = 1'b0;
    step();
    ofs_drv = 1'b0;
    evt_w   = '0;
    step();
    rst_n = 1'b1;
    for (int a = 0; a < 4096; a += 4) begin
      u_host.read(12'(a), data, err);
    end
    expect_true(!irq, "interrupt set after reset");

    $display("[regs] reset: resets of 1 to 4 clocks at random points in traffic");
    for (int i = 0; i < 40; i++) begin
      fork
        begin
          for (int j = 0; j < 6; j++) begin
            logic [11:0] a;
            a = 12'($urandom) & 12'hFFC;
            if (a == glb_addr(GLB_CTRL_WORD)) continue;
            if ($urandom_range(1)) u_host.write(a, $urandom, err);
            else u_host.read(a, data, err);
          end
        end
        begin
          repeat ($urandom_range(12)) step();
          do_reset($urandom_range(1, 4));
        end
      join
    end
  endtask

  // random traffic against every event source
  task automatic case_random(input int unsigned transfers);
    logic [31:0] data;
    bit err;
    bit done = 1'b0;

    $display("[regs] random: %0d transfers with apexes, offsets and events", transfers);
    fork
      begin
        for (int i = 0; i < transfers; i++) begin
          logic [11:0] a;
          int pick;
          pick = $urandom_range(99);
          if (pick < 10) begin
            a = glb_addr($urandom_range(GLB_WORDS));
          end else if (pick < 25) begin
            int r;
            r = $urandom_range(N_CFG - 1);
            a = 12'(cfg_base[r] + 4 * $urandom_range(cfg_words[r] + stat_words[r]));
          end else if (pick < 80) begin
            int bk;
            bk = $urandom_range(N_BANKS - 1);
            a  = bank_addr(bk, $urandom_range(bank_words[bk]), $urandom_range(3) == 0);
          end else if (pick < 88) begin
            a = 12'(int'(REC_BASE) + 4 * $urandom_range(REC_WORDS));
          end else a = 12'($urandom);
          if (a == glb_addr(GLB_CTRL_WORD)) begin
            u_host.write(a, 32'($urandom) & 32'hFFFF_FFFD, err, 4'($urandom));
          end else if ($urandom_range(1)) begin
            u_host.write(a, $urandom, err, ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF);
          end else begin
            u_host.read(a, data, err);
          end
          if ($urandom_range(9) == 0) u_host.idle($urandom_range(3));
          if (i % 2000 == 1999)
            $display(
                "[regs] random: %0d transfers done, %0d commits applied", i + 1, commits_applied
            );
        end
        done = 1'b1;
      end
      begin
        while (!done) begin
          step();
          apex_drv = ($urandom_range(15) == 0);
          ofs_drv  = ($urandom_range(20) == 0);
          ofs_ch   = 4'($urandom);
          ofs_val  = $urandom;
          evt_w    = ($urandom_range(7) == 0) ? (32'(1) << $urandom_range(31)) : '0;
          rec_busy_drv = !rec_busy_drv && $urandom_range(7) == 0;
          if ($urandom_range(50) == 0) begin
            glb_stat_w = $urandom;
            for (int w = 0; w < SEQ_STAT_WORDS; w++) seq_stat_w[w] = $urandom;
            for (int w = 0; w < SDM_STAT_WORDS; w++) sdm_stat_w[w] = $urandom;
            for (int w = 0; w < PWM_STAT_WORDS; w++) pwm_stat_w[w] = $urandom;
            for (int w = 0; w < PROT_STAT_WORDS; w++) prot_stat_w[w] = $urandom;
            for (int w = 0; w < OUTER_STAT_WORDS; w++) outer_stat_w[w] = $urandom;
            rec_stat_w = $urandom;
          end
        end
        rec_busy_drv = 1'b0;
        apex_drv = 1'b0;
        ofs_drv  = 1'b0;
        evt_w    = '0;
      end
    join
  endtask

  // one tick of the cut: flags and valid bit together, then a frame clears the valid bit
  task automatic cut_tick(input bit d_act, input bit q_act, input bit ilim,
                          input int unsigned hold = 6);
    cut_d_act = d_act;
    cut_q_act = q_act;
    cut_ilim  = ilim;
    cut_valid = 1'b1;
    repeat (hold) step();
    cut_valid = 1'b0;
    step();
  endtask

  function automatic logic [31:0] cut_status(input bit cut, input bit ilim);
    return (32'(cut) << STATUS_CUT) | (32'(ilim) << STATUS_CUT_ILIM);
  endfunction

  function automatic logic [31:0] cut_stat(input bit cut, input bit ilim);
    return (32'(cut) << STAT_CUT) | (32'(ilim) << STAT_CUT_ILIM);
  endfunction

  // cut status bits, their interrupt and the flags of the last tick
  task automatic case_cut(input int unsigned ticks);
    logic [31:0] data;
    bit err;

    $display("[regs] cut: flags of the last tick in GLB_STAT, sticky bits in GLB_STATUS");
    glb_stat_w = '0;
    wr(glb_addr(GLB_IRQ_EN_WORD), '0);
    wr(glb_addr(GLB_STATUS_WORD), '1);
    rd_expect(glb_addr(GLB_STAT_WORD), '0);
    cut_tick(1'b1, 1'b0, 1'b0);
    rd_expect(glb_addr(GLB_STATUS_WORD), cut_status(1'b1, 1'b0));
    rd_expect(glb_addr(GLB_STAT_WORD), cut_stat(1'b1, 1'b0));
    cut_tick(1'b0, 1'b1, 1'b1);
    rd_expect(glb_addr(GLB_STATUS_WORD), cut_status(1'b1, 1'b1));
    rd_expect(glb_addr(GLB_STAT_WORD), cut_stat(1'b1, 1'b1));
    cut_tick(1'b0, 1'b0, 1'b1);
    rd_expect(glb_addr(GLB_STAT_WORD), cut_stat(1'b0, 1'b1));
    cut_tick(1'b0, 1'b0, 1'b0);
    rd_expect(glb_addr(GLB_STAT_WORD), '0);
    rd_expect(glb_addr(GLB_STATUS_WORD), cut_status(1'b1, 1'b1));

    $display("[regs] cut: a tick without a cut sets nothing");
    wr(glb_addr(GLB_STATUS_WORD), '1);
    cut_tick(1'b0, 1'b0, 1'b0);
    rd_expect(glb_addr(GLB_STATUS_WORD), '0);

    $display("[regs] cut: a bit cleared while the valid bit is high stays clear");
    cut_d_act = 1'b1;
    cut_ilim  = 1'b1;
    cut_valid = 1'b1;
    step();
    wr(glb_addr(GLB_STATUS_WORD), cut_status(1'b1, 1'b1));
    u_host.idle(3);
    rd_expect(glb_addr(GLB_STATUS_WORD), '0);
    rd_expect(glb_addr(GLB_STAT_WORD), cut_stat(1'b1, 1'b1));
    cut_valid = 1'b0;
    cut_d_act = 1'b0;
    cut_ilim  = 1'b0;
    step();
    rd_expect(glb_addr(GLB_STAT_WORD), cut_stat(1'b1, 1'b1));

    $display("[regs] cut: interrupt enables of both bits");
    for (int b = 0; b < 2; b++) begin
      wr(glb_addr(GLB_IRQ_EN_WORD), 32'(1) << (b == 0 ? STATUS_CUT : STATUS_CUT_ILIM));
      cut_tick(b == 1, 1'b0, b == 0);
      expect_true(!irq, $sformatf("interrupt from the other cut bit (%0d)", b));
      cut_tick(b == 0, b == 0, b == 1);
      u_host.idle(1);
      expect_true(irq, $sformatf("interrupt missing for cut bit %0d", b));
      wr(glb_addr(GLB_STATUS_WORD), '1);
      u_host.idle(1);
      expect_true(!irq, $sformatf("interrupt stuck after clearing cut bit %0d", b));
    end
    wr(glb_addr(GLB_IRQ_EN_WORD), '0);

    $display("[regs] cut: a cut in the access clock of its clear is kept");
    fork
      wr(glb_addr(GLB_STATUS_WORD), cut_status(1'b1, 1'b1));
      begin
        step();
        cut_tick(1'b1, 1'b1, 1'b1);
      end
    join
    rd_expect(glb_addr(GLB_STATUS_WORD), cut_status(1'b1, 1'b1));
    wr(glb_addr(GLB_STATUS_WORD), '1);

    $display("[regs] cut: reset clears the flags of the last tick");
    cut_tick(1'b1, 1'b0, 1'b1);
    do_reset(2);
    rd_expect(glb_addr(GLB_STAT_WORD), '0);
    rd_expect(glb_addr(GLB_STATUS_WORD), '0);

    $display("[regs] cut: %0d random ticks against status reads, clears and enables", ticks);
    fork
      begin
        int hold;
        for (int t = 0; t < ticks; t++) begin
          cut_d_act = $urandom_range(3) == 0;
          cut_q_act = $urandom_range(3) == 0;
          cut_ilim  = $urandom_range(3) == 0;
          repeat ($urandom_range(2)) step();
          cut_valid = 1'b1;
          hold = $urandom_range(1, 12);
          repeat (hold) begin
            step();
            // flags that change while valid is high belong to no tick
            if ($urandom_range(7) == 0) cut_d_act = !cut_d_act;
          end
          cut_valid = 1'b0;
          repeat ($urandom_range(1, 6)) step();
        end
      end
      begin
        int pick;
        for (int i = 0; i < ticks; i++) begin
          pick = $urandom_range(3);
          case (pick)
            0: u_host.read(glb_addr(GLB_STATUS_WORD), data, err);
            1: u_host.read(glb_addr(GLB_STAT_WORD), data, err);
            2: u_host.write(glb_addr(GLB_STATUS_WORD), $urandom, err, 4'($urandom));
            default: u_host.write(glb_addr(GLB_IRQ_EN_WORD), $urandom, err, 4'($urandom));
          endcase
          if ($urandom_range(3) == 0) u_host.idle($urandom_range(4));
        end
      end
    join
    cut_d_act = 1'b0;
    cut_q_act = 1'b0;
    cut_ilim  = 1'b0;
    u_host.idle(2);
  endtask

  initial begin
    string name;
    int unsigned seed;
    int unsigned count;
    longint start_time;

    if (!$value$plusargs("case=%s", name)) name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("transfers=%d", count)) count = 6000;
    void'($urandom(seed));
    $display("[regs] case %s, seed %0d", name, seed);

    // random stat inputs, then reset
    glb_stat_w = $urandom;
    for (int w = 0; w < SEQ_STAT_WORDS; w++) seq_stat_w[w] = $urandom;
    for (int w = 0; w < SDM_STAT_WORDS; w++) sdm_stat_w[w] = $urandom;
    for (int w = 0; w < PWM_STAT_WORDS; w++) pwm_stat_w[w] = $urandom;
    for (int w = 0; w < PROT_STAT_WORDS; w++) prot_stat_w[w] = $urandom;
    for (int w = 0; w < OUTER_STAT_WORDS; w++) outer_stat_w[w] = $urandom;
    rec_stat_w = $urandom;
    repeat (3) step();
    rst_n = 1'b1;
    step();

    if (name == "map" || name == "all") case_map();
    if (name == "status" || name == "all") case_status();
    if (name == "commit" || name == "all") case_commit();
    if (name == "reset" || name == "all") case_reset();
    if (name == "random" || name == "all") case_random(count);
    if (name == "cut" || name == "all") case_cut(count / 3);
    u_host.idle(4);

    $display(
        "[regs] %0d transfers (%0d errors answered), %0d accesses checked, %0d commits, %0d read waits, %0d recorder waits, %0d clocks",
        u_host.transfers, u_host.errors, checked_reads, commits_applied, read_waits, rec_waits,
        clocks);
    if (errors == 0 && checked_reads > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
