// seq register region

localparam int unsigned SEQ_CFG_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} seq_cfg_t;

localparam logic [SEQ_CFG_WORDS-1:0][31:0] SEQ_CFG_RESET = '0;
localparam logic [SEQ_CFG_WORDS-1:0][31:0] SEQ_CFG_WMASK = '0;

localparam int unsigned SEQ_STAT_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} seq_stat_t;
