// APB decode and read path
module imb_regs_apb
  import imb_reg_pkg::*;
#(
    localparam int unsigned REGION_IDX_W = $clog2(REGION_WORDS),
    localparam int unsigned BANK_IDX_W   = $clog2(BANK_WORDS),
    localparam int unsigned REGION_SEL_W = ADDR_W - REGION_IDX_W - 2,
    localparam int unsigned BANK_SEL_W   = ADDR_W - BANK_IDX_W - 2
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_psel,
    input  logic                                     i_penable,
    input  logic                                     i_pwrite,
    input  logic        [          ADDR_W-1:0]       i_paddr,
    input  logic        [                 3:0]       i_pstrb,
    input  logic        [                 2:0]       i_pprot,
    output logic                                     o_pready,
    output logic        [          WORD_W-1:0]       o_prdata,
    output logic                                     o_pslverr,
    output logic                                     o_complete,
    output logic                                     o_wr,
    output logic        [          WORD_W-1:0]       o_wmask,
    output logic        [    REGION_SEL_W-1:0]       o_region,
    output logic        [      BANK_SEL_W-1:0]       o_bank,
    output logic        [    REGION_IDX_W-1:0]       o_region_word,
    output logic        [      BANK_IDX_W-1:0]       o_bank_word,
    input  logic                                     i_gate_en,
    input  logic                                     i_pending,
    input  logic                                     i_pending_nxt,
    input  logic        [                31:0]       i_status,
    input  logic        [                31:0]       i_irq_en,
    input  glb_stat_t                                i_glb_stat,
    input  logic        [   SEQ_CFG_WORDS-1:0][31:0] i_seq_cfg,
    input  seq_stat_t                                i_seq_stat,
    input  logic        [   SDM_CFG_WORDS-1:0][31:0] i_sdm_cfg,
    input  sdm_stat_t                                i_sdm_stat,
    input  logic        [   PWM_CFG_WORDS-1:0][31:0] i_pwm_cfg,
    input  pwm_stat_t                                i_pwm_stat,
    input  logic        [  PROT_CFG_WORDS-1:0][31:0] i_prot_cfg,
    input  prot_stat_t                               i_prot_stat,
    input  logic        [ OUTER_CFG_WORDS-1:0][31:0] i_outer_cfg,
    input  outer_stat_t                              i_outer_stat,
    input  logic        [   REC_CFG_WORDS-1:0][31:0] i_rec_view,
    input  rec_stat_t                                i_rec_stat,
    input  logic        [       REC_IDX_W-1:0]       i_rec_index,
    input  logic        [ SYNC_BANK_WORDS-1:0][31:0] i_sync_pending,
    input  logic        [ SYNC_BANK_WORDS-1:0][31:0] i_sync_active,
    input  logic        [   CC_BANK_WORDS-1:0][31:0] i_cc_pending,
    input  logic        [   CC_BANK_WORDS-1:0][31:0] i_cc_active,
    input  logic        [OUTER_BANK_WORDS-1:0][31:0] i_outer_pending,
    input  logic        [OUTER_BANK_WORDS-1:0][31:0] i_outer_active,
    input  logic        [  MOD_BANK_WORDS-1:0][31:0] i_mod_pending,
    input  logic        [  MOD_BANK_WORDS-1:0][31:0] i_mod_active,
    output logic                                     o_rec_rd,
    input  logic                                     i_rec_busy,
    input  logic        [      REC_DATA_W-1:0]       i_rec_data
);

  localparam int unsigned REGION_LSB = REGION_IDX_W + 2;
  localparam int unsigned BANK_LSB = BANK_IDX_W + 2;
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

  logic                       sample;
  logic                       complete;
  logic                       wr;
  logic                       err;
  logic                       rec_data;
  logic                       rec_req;
  logic    [REGION_SEL_W-1:0] region;
  logic    [  BANK_SEL_W-1:0] bank;
  logic    [REGION_IDX_W-1:0] region_word;
  logic    [  BANK_IDX_W-1:0] bank_word;
  logic                       active;

  logic    [      ADDR_W-3:0] read_addr_r;
  logic    [REGION_SEL_W-1:0] read_region;
  logic    [  BANK_SEL_W-1:0] read_bank;
  logic    [REGION_IDX_W-1:0] read_region_word;
  logic    [  BANK_IDX_W-1:0] read_bank_word;
  logic                       read_active;
  logic                       read_load;
  logic                       own;
  logic    [      WORD_W-1:0] rdata;
  logic    [      WORD_W-1:0] rdata_reset;

  logic    [      WORD_W-1:0] prdata_r;
  logic                       err_r;
  logic                       wait_r;
  logic                       read_wait_r;
  logic                       read_open_r;
  logic                       rec_rd_r;
  logic                       rec_hi_r;

  region_t                    seq_words;
  region_t                    sdm_words;
  region_t                    pwm_words;
  region_t                    prot_words;
  region_t                    outer_words;
  region_t                    seq_reset;
  region_t                    sdm_reset;
  region_t                    pwm_reset;
  region_t                    prot_reset;
  region_t                    outer_reset;

  // ignore PPROT
  logic                       unused_pprot;
  assign unused_pprot = ^i_pprot;

  // The error is sampled in every clock of a transfer that does not
  // complete, so the access clock drives it from a flop.
  assign o_pready = i_rst_n && !wait_r && !read_wait_r && !rec_rd_r;
  assign sample = i_psel && !(i_penable && o_pready);
  assign complete = i_psel && i_penable && o_pready;
  assign wr = complete && i_pwrite && !err_r;

  assign region = i_paddr[ADDR_W-1:REGION_LSB];
  assign bank = i_paddr[ADDR_W-1:BANK_LSB];
  assign region_word = i_paddr[REGION_LSB-1:2];
  assign bank_word = i_paddr[BANK_LSB-1:2];
  assign active = bank[BANK_SEL_W-1] != SYNC_BANK[BANK_SEL_W-1];

  // pass the decoded request to the register owners
  assign o_complete = complete;
  assign o_wr = wr;
  assign o_wmask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign o_region = region;
  assign o_bank = bank;
  assign o_region_word = region_word;
  assign o_bank_word = bank_word;

  // flag unmapped or refused accesses
  always_comb begin
    err = 1'b0;
    rec_data = 1'b0;
    if (bank >= SYNC_BANK) begin
      case (active ? bank - ACTIVE_SEL : bank)
        SYNC_BANK: err = 32'(bank_word) >= SYNC_BANK_WORDS;
        CC_BANK: err = 32'(bank_word) >= CC_BANK_WORDS;
        OUTER_BANK: err = 32'(bank_word) >= OUTER_BANK_WORDS;
        MOD_BANK: err = 32'(bank_word) >= MOD_BANK_WORDS;
        default: err = 1'b1;
      endcase
      if (!active && i_pwrite && i_pending_nxt) err = 1'b1;
    end else begin
      case (region)
        GLB_REGION: err = 32'(region_word) >= GLB_WORDS;
        SEQ_REGION: err = 32'(region_word) >= SEQ_CFG_WORDS + SEQ_STAT_WORDS;
        SDM_REGION: err = 32'(region_word) >= SDM_CFG_WORDS + SDM_STAT_WORDS;
        PWM_REGION: err = 32'(region_word) >= PWM_CFG_WORDS + PWM_STAT_WORDS;
        PROT_REGION: err = 32'(region_word) >= PROT_CFG_WORDS + PROT_STAT_WORDS;
        OUTER_REGION: err = 32'(region_word) >= OUTER_CFG_WORDS + OUTER_STAT_WORDS;
        REC_REGION: begin
          err = 32'(region_word) >= REC_WORDS;
          rec_data = 32'(region_word) == REC_DATA_LO_WORD || 32'(region_word) == REC_DATA_HI_WORD;
        end
        default: err = 1'b1;
      endcase
    end
  end

  // The address is registered in every clock, so the read multiplexer sees
  // only flops. APB holds PADDR from the setup clock to the end of the
  // transfer, so in every access clock the registered address is that of
  // the transfer.
  always_ff @(posedge i_clk) begin
    read_addr_r <= i_paddr[ADDR_W-1:2];
  end

  assign read_region = read_addr_r[ADDR_W-3:REGION_LSB-2];
  assign read_bank = read_addr_r[ADDR_W-3:BANK_LSB-2];
  assign read_region_word = read_addr_r[REGION_LSB-3:0];
  assign read_bank_word = read_addr_r[BANK_LSB-3:0];
  assign read_active = read_bank[BANK_SEL_W-1] != SYNC_BANK[BANK_SEL_W-1];

  // lay out the configuration regions, configuration words first
  always_comb begin
    seq_words = '0;
    sdm_words = '0;
    pwm_words = '0;
    prot_words = '0;
    outer_words = '0;
    seq_words[SEQ_CFG_WORDS+SEQ_STAT_WORDS-1:0] = {i_seq_stat, i_seq_cfg};
    sdm_words[SDM_CFG_WORDS+SDM_STAT_WORDS-1:0] = {i_sdm_stat, i_sdm_cfg};
    pwm_words[PWM_CFG_WORDS+PWM_STAT_WORDS-1:0] = {i_pwm_stat, i_pwm_cfg};
    prot_words[PROT_CFG_WORDS+PROT_STAT_WORDS-1:0] = {i_prot_stat, i_prot_cfg};
    outer_words[OUTER_CFG_WORDS+OUTER_STAT_WORDS-1:0] = {i_outer_stat, i_outer_cfg};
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

  // Select read data from the registered address. Unmapped words and the
  // recorder data words select 0.
  always_comb begin
    rdata = '0;
    rdata_reset = '0;
    own = 1'b0;
    if (read_bank >= SYNC_BANK) begin
      own = 1'b1;
      case (read_active ? read_bank - ACTIVE_SEL : read_bank)
        SYNC_BANK: begin
          for (int w = 0; w < SYNC_BANK_WORDS; w++) begin
            if (32'(read_bank_word) == w) begin
              rdata = read_active ? i_sync_active[w] : i_sync_pending[w];
              rdata_reset = SYNC_BANK_RESET[w];
            end
          end
        end
        CC_BANK: begin
          for (int w = 0; w < CC_BANK_WORDS; w++) begin
            if (32'(read_bank_word) == w) begin
              rdata = read_active ? i_cc_active[w] : i_cc_pending[w];
              rdata_reset = CC_BANK_RESET[w];
            end
          end
        end
        OUTER_BANK: begin
          for (int w = 0; w < OUTER_BANK_WORDS; w++) begin
            if (32'(read_bank_word) == w) begin
              rdata = read_active ? i_outer_active[w] : i_outer_pending[w];
              rdata_reset = OUTER_BANK_RESET[w];
            end
          end
        end
        MOD_BANK: begin
          for (int w = 0; w < MOD_BANK_WORDS; w++) begin
            if (32'(read_bank_word) == w) begin
              rdata = read_active ? i_mod_active[w] : i_mod_pending[w];
              rdata_reset = MOD_BANK_RESET[w];
            end
          end
        end
        default: ;
      endcase
    end else begin
      case (read_region)
        GLB_REGION: begin
          own = 32'(read_region_word) != GLB_STAT_WORD;
          case (32'(read_region_word))
            GLB_ID_WORD: begin
              rdata = GLB_ID_VALUE;
              rdata_reset = GLB_ID_VALUE;
            end
            GLB_VERSION_WORD: begin
              rdata = GLB_VERSION_VALUE;
              rdata_reset = GLB_VERSION_VALUE;
            end
            GLB_CTRL_WORD: begin
              rdata = (32'(i_gate_en) & GLB_CFG_WMASK[0]) | (GLB_CFG_RESET[0] & ~GLB_CFG_WMASK[0]);
              rdata_reset = GLB_CFG_RESET[0];
            end
            GLB_COMMIT_WORD: rdata = 32'(i_pending);
            GLB_STATUS_WORD: begin
              rdata = i_status;
              rdata_reset = GLB_STATUS_RESET;
            end
            GLB_IRQ_EN_WORD: begin
              rdata = i_irq_en;
              rdata_reset = GLB_IRQ_EN_RESET;
            end
            GLB_STAT_WORD: rdata = i_glb_stat;
            default: ;
          endcase
        end
        SEQ_REGION: begin
          own = 32'(read_region_word) < SEQ_CFG_WORDS;
          rdata = seq_words[read_region_word];
          rdata_reset = seq_reset[read_region_word];
        end
        SDM_REGION: begin
          own = 32'(read_region_word) < SDM_CFG_WORDS;
          rdata = sdm_words[read_region_word];
          rdata_reset = sdm_reset[read_region_word];
        end
        PWM_REGION: begin
          own = 32'(read_region_word) < PWM_CFG_WORDS;
          rdata = pwm_words[read_region_word];
          rdata_reset = pwm_reset[read_region_word];
        end
        PROT_REGION: begin
          own = 32'(read_region_word) < PROT_CFG_WORDS;
          rdata = prot_words[read_region_word];
          rdata_reset = prot_reset[read_region_word];
        end
        OUTER_REGION: begin
          own = 32'(read_region_word) < OUTER_CFG_WORDS;
          rdata = outer_words[read_region_word];
          rdata_reset = outer_reset[read_region_word];
        end
        REC_REGION: begin
          own = 32'(read_region_word) != REC_STATUS_WORD;
          for (int w = 0; w < REC_CFG_WORDS; w++) begin
            if (32'(read_region_word) == w) begin
              rdata = i_rec_view[w];
              rdata_reset = REC_CFG_RESET[w];
            end
          end
          case (32'(read_region_word))
            REC_STATUS_WORD: rdata = i_rec_stat;
            REC_INDEX_WORD: rdata = 32'(i_rec_index);
            default: ;
          endcase
        end
        default: ;
      endcase
    end
  end

  // A register read waits one clock, in which the read data is taken from
  // the registered address. The two flags and the response flops have no
  // reset and keep sampling while it is asserted, so a read whose setup
  // clock falls in the reset still gets its wait clock, and a transfer held
  // over the reset completes from them in the first clock after it.
  always_ff @(posedge i_clk) begin
    read_wait_r <= i_psel && !i_penable && !i_pwrite && !rec_data;
    read_open_r <= i_psel && !i_pwrite && !rec_data && !complete;
  end

  assign read_load = read_open_r && !o_pready;

  // A recorder read waits one clock, in which the word that the macro
  // returns is taken into the response flops. The macro settles too late in
  // the clock to reach the pins of the chip.
  always_ff @(posedge i_clk) begin
    if (read_load) begin
      prdata_r <= (!i_rst_n && own) ? rdata_reset : rdata;
    end else if (rec_rd_r && i_rst_n) begin
      prdata_r <= rec_hi_r ? i_rec_data[63:32] : i_rec_data[31:0];
    end else begin
      prdata_r <= '0;
    end
    err_r    <= sample && err;
    rec_rd_r <= o_rec_rd;
    rec_hi_r <= 32'(region_word) == REC_DATA_HI_WORD;
  end

  // A recorder read in the clock of a record write waits one more clock,
  // because the macro has one port and the write goes first. A read held
  // over the reset reads again in every reset clock, so that its word is
  // read at the reset position.
  assign rec_req  = sample && !i_pwrite && rec_data && !(rec_rd_r && i_rst_n);
  assign o_rec_rd = rec_req && !i_rec_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else begin
      wait_r <= rec_req && i_rec_busy;
    end
  end

  assign o_prdata  = prdata_r;
  assign o_pslverr = err_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  logic access_cont;
  assign access_cont = i_psel && i_penable && $past(i_psel && i_rst_n);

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

  a_no_data_with_error :
  assert property (disable iff (!i_rst_n) o_pslverr |-> o_prdata == '0);

  a_read_waits_once :
  assert property (disable iff (!i_rst_n) i_psel && !i_penable && !i_pwrite && !rec_data
      |=> !o_pready || !i_rst_n);

  a_write_without_wait :
  assert property (disable iff (!i_rst_n) i_psel && !i_penable && i_pwrite |=> o_pready || !i_rst_n);

  a_wait_only_for_read :
  assert property (disable iff (!i_rst_n) !o_pready |-> read_wait_r || rec_rd_r || $past(i_rec_busy));

  a_one_wait_at_most :
  assert property (disable iff (!i_rst_n) i_psel && i_penable && !o_pready && !wait_r
      |=> o_pready || !i_rst_n);

  a_recorder_read_after_wait :
  assert property (disable iff (!i_rst_n) wait_r |-> o_rec_rd);

  a_recorder_read_free :
  assert property (disable iff (!i_rst_n) o_rec_rd |-> !i_rec_busy);
`endif

endmodule
