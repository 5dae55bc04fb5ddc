// sdm register region

localparam int unsigned SDM_CFG_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} sdm_cfg_t;

localparam logic [SDM_CFG_WORDS-1:0][31:0] SDM_CFG_RESET = '0;
localparam logic [SDM_CFG_WORDS-1:0][31:0] SDM_CFG_WMASK = '0;

localparam int unsigned SDM_STAT_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} sdm_stat_t;
