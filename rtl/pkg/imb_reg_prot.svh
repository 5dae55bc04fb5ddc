// Protection register region

localparam int unsigned PROT_CFG_WORDS = 6;

typedef struct packed {
  // word 5
  logic [15:0] reserved_settle;
  logic [15:0] settle;
  // word 4
  logic [15:0] dc_uv;
  logic [15:0] dc_ov;
  // word 3
  logic [7:0] reserved_timing;
  logic [7:0] trip_glitch;
  logic [7:0] desat_glitch;
  logic [7:0] blank;
  // word 2
  logic [15:0] reserved_hyst;
  logic [15:0] oc_hyst;
  // word 1
  logic [15:0] oc_lo;
  logic [15:0] oc_hi;
  // word 0
  logic [16:0] reserved_en;
  logic [N_FLT-1:1] en;
  logic reserved_en0;
} prot_cfg_t;

localparam logic [PROT_CFG_WORDS-1:0][31:0] PROT_CFG_RESET = {
  32'd64, 32'h0000_7FFF, 32'h0010_1010, 32'h0000_0000, 32'h8000_7FFF, 32'h0000_7FFE
};
localparam logic [PROT_CFG_WORDS-1:0][31:0] PROT_CFG_WMASK = {
  32'h0000_FFFF, 32'hFFFF_FFFF, 32'h00FF_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_7FFE
};

localparam int unsigned PROT_STAT_WORDS = 3;

typedef struct packed {
  // word 2
  logic [16:0] reserved_active;
  logic [N_FLT-1:1] active;
  logic reserved_active0;
  // word 1
  logic [16:0] reserved_latched;
  logic [N_FLT-1:1] latched;
  logic reserved_latched0;
  // word 0
  logic [21:0] reserved_fault;
  logic clear_refused;
  logic tripped;
  logic [2:0] reserved_first;
  fault_e first;
} prot_stat_t;
