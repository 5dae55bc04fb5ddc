// Sequencer register region

localparam int unsigned SEQ_LAT_LIMIT_MAX = 480;

localparam int unsigned SEQ_CFG_WORDS = 3;

typedef struct packed {
  logic [14:0] reserved_apex;
  logic [16:0] apex_timeout;
  logic [15:0] reserved_frame;
  logic [15:0] frame_timeout;
  logic [22:0] reserved_limit;
  logic [8:0]  lat_limit;
} seq_cfg_t;

localparam logic [SEQ_CFG_WORDS-1:0][31:0] SEQ_CFG_RESET = {
  32'd10000, 32'd2000, 32'(SEQ_LAT_LIMIT_MAX)
};
localparam logic [SEQ_CFG_WORDS-1:0][31:0] SEQ_CFG_WMASK = {
  32'h0001_FFFF, 32'h0000_FFFF, 32'h0000_01FF
};

localparam int unsigned SEQ_STAT_WORDS = 3;

typedef struct packed {
  logic [1:0] reserved_top;
  logic [1:0] outer_phase;
  logic [1:0] reserved_mid;
  logic apex_lost;
  logic frame_lost;
  logic cause_mod;
  logic cause_cc;
  logic cause_sync;
  logic cause_late;
  logic reserved_flag;
  logic fault;
  logic watchdog;
  logic overrun;
  logic [15:0] overrun_count;
  logic [31:0] tick;
  logic [15:0] lat_max;
  logic [15:0] lat_last;
} seq_stat_t;
