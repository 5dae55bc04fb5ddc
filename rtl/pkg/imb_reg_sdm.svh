// sdm register region

// configuration words
localparam int unsigned SDM_NORM_WORD = 0;
localparam int unsigned SDM_LIMIT_WORD = 1;
localparam int unsigned SDM_OFS_WORD = 2;
localparam int unsigned SDM_CFG_WORDS = 3;

localparam int unsigned SDM_RUN_W = 8;
localparam int unsigned SDM_LEVEL_W = 8;
localparam int unsigned SDM_STUCK_W = 10;
localparam int unsigned SDM_OFS_N_W = 4;
localparam int unsigned SDM_CH_W = 4;
localparam int unsigned SDM_OSR_MIN = 32;
localparam int unsigned SDM_OSR_MAX = 256;

typedef struct packed {
  logic [19:0] ofs_reserved;
  logic [SDM_OFS_N_W-1:0] ofs_n;
  logic [SDM_CH_W-1:0] ofs_ch;
  logic [2:0] ofs_spare;
  logic ofs_start;
  logic [5:0] limit_reserved;
  logic [SDM_STUCK_W-1:0] stuck_limit;
  logic [SDM_LEVEL_W-1:0] sat_level;
  logic [SDM_RUN_W-1:0] sat_run;
  norm_t norm;
} sdm_cfg_t;

// OSR 128: mant 2^16, shift 17, so mant / 2^shift = 2^20 / 128^3
localparam norm_t SDM_NORM_RESET = '{shift: 5'd17, mant: 18'd65536, osr: 9'd128};

localparam logic [SDM_CFG_WORDS-1:0][31:0] SDM_CFG_RESET = {
  32'h0000_0000, 32'h0200_F028, 32'(SDM_NORM_RESET)
};
localparam logic [SDM_CFG_WORDS-1:0][31:0] SDM_CFG_WMASK = {
  32'h0000_0FF1, 32'h03FF_FFFF, 32'hFFFF_FFFF
};

// status words
localparam int unsigned SDM_FLAG_WORD = 0;
localparam int unsigned SDM_SAT_WORD = 1;
localparam int unsigned SDM_OFS_STAT_WORD = 2;
localparam int unsigned SDM_OFS_VAL_WORD = 3;
localparam int unsigned SDM_COUNT_WORD = 4;
localparam int unsigned SDM_STAT_WORDS = 5;

typedef struct packed {
  logic [15:0] drop_count;
  logic [15:0] frame_count;
  q_t ofs_val;
  logic [15:0] ofs_samples;
  logic [7:0] ofs_stat_reserved;
  logic [SDM_CH_W-1:0] ofs_ch;
  logic ofs_stat_spare;
  logic ofs_abort;
  logic ofs_done;
  logic ofs_busy;
  logic [7:0] sat_reserved;
  logic [N_CH-1:0] sat_level;
  logic [N_CH-1:0] sat_run;
  logic [5:0] flag_reserved;
  logic norm_err;
  logic clk_missing;
  logic [N_CH-1:0] stuck;
  logic [N_CH-1:0] sat;
} sdm_stat_t;

// status events, one clock each
typedef struct packed {
  logic norm_err;
  logic ofs_abort;
  logic ofs_done;
  logic frame_drop;
  logic clk_missing;
  logic stuck;
  logic sat;
} sdm_evt_t;
