// glb register region

localparam int unsigned GLB_CFG_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} glb_cfg_t;

localparam logic [GLB_CFG_WORDS-1:0][31:0] GLB_CFG_RESET = '0;
localparam logic [GLB_CFG_WORDS-1:0][31:0] GLB_CFG_WMASK = '0;

localparam int unsigned GLB_STAT_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} glb_stat_t;
