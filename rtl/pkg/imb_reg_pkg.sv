// Imabari-PCS register map
package imb_reg_pkg;

  import imb_pkg::*;

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned WORD_W = 32;

  // region bases (byte addresses)
  localparam logic [ADDR_W-1:0] GLB_BASE = 12'h000;
  localparam logic [ADDR_W-1:0] SEQ_BASE = 12'h080;
  localparam logic [ADDR_W-1:0] SDM_BASE = 12'h100;
  localparam logic [ADDR_W-1:0] PWM_BASE = 12'h180;
  localparam logic [ADDR_W-1:0] PROT_BASE = 12'h200;
  localparam logic [ADDR_W-1:0] OUTER_CFG_BASE = 12'h280;
  localparam logic [ADDR_W-1:0] REC_BASE = 12'h300;
  localparam logic [ADDR_W-1:0] SYNC_BANK_BASE = 12'h400;
  localparam logic [ADDR_W-1:0] CC_BANK_BASE = 12'h500;
  localparam logic [ADDR_W-1:0] OUTER_BANK_BASE = 12'h600;
  localparam logic [ADDR_W-1:0] MOD_BANK_BASE = 12'h700;
  localparam logic [ADDR_W-1:0] ACTIVE_MIRROR_OFS = 12'h400;
  localparam int unsigned REGION_WORDS = 32;
  localparam int unsigned BANK_WORDS = 64;

  // Region contents. Each region has a word count, a struct whose first
  // field is the highest word, reset values and write masks indexed by word.
  `include "imb_reg_glb.svh"
  `include "imb_reg_seq.svh"
  `include "imb_reg_sdm.svh"
  `include "imb_reg_pwm.svh"
  `include "imb_reg_sync.svh"
  `include "imb_reg_cc.svh"
  `include "imb_reg_mod.svh"
  `include "imb_reg_prot.svh"
  `include "imb_reg_outer.svh"
  `include "imb_reg_rec.svh"

endpackage
