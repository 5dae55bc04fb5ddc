// Fault recorder register region

localparam int unsigned REC_DEPTH = 512;
localparam int unsigned REC_IDX_W = 9;
localparam int unsigned REC_SLOTS = 4;
localparam int unsigned REC_SEL_W = 8;

localparam int unsigned REC_CFG_WORDS = 3;

typedef struct packed {
  // word 2
  logic [22:0] reserved_pre;
  logic [REC_IDX_W-1:0] pre;
  // word 1
  logic [REC_SLOTS-1:0][REC_SEL_W-1:0] select;
  // word 0
  logic [20:0] reserved_trig;
  logic trig_host;
  logic trig_supervisor;
  logic trig_fault;
  logic [5:0] reserved_ctrl;
  logic trigger;
  logic arm;
} rec_cfg_t;

localparam logic [REC_CFG_WORDS-1:0][31:0] REC_CFG_RESET = {32'd128, 32'h1B0D_0F0E, 32'd0};
localparam logic [REC_CFG_WORDS-1:0][31:0] REC_CFG_WMASK = {
  32'h0000_01FF, 32'hFFFF_FFFF, 32'h0000_0701
};

// REC_CTRL bits that read as zero and pulse for one clock when written with 1
localparam logic [31:0] REC_CTRL_PULSE = 32'h0000_0002;

// word indices after the configuration words
localparam int unsigned REC_CTRL_WORD = 0;
localparam int unsigned REC_STATUS_WORD = 3;
localparam int unsigned REC_INDEX_WORD = 4;
localparam int unsigned REC_DATA_LO_WORD = 5;
localparam int unsigned REC_DATA_HI_WORD = 6;
localparam int unsigned REC_WORDS = 7;

typedef enum logic [1:0] {
  REC_IDLE = 2'd0,
  REC_ARMED = 2'd1,
  REC_TRIGGERED = 2'd2,
  REC_DONE = 2'd3
} rec_state_e;

localparam int unsigned REC_STAT_WORDS = 1;

typedef struct packed {
  logic [6:0] reserved_index;
  logic [REC_IDX_W-1:0] trig_index;
  logic [2:0] reserved_next;
  logic [REC_IDX_W-1:0] next;
  logic reserved_wrapped;
  logic wrapped;
  rec_state_e state;
} rec_stat_t;

typedef struct packed {
  logic [31-REC_IDX_W:0] reserved_index;
  logic [REC_IDX_W-1:0]  index;
} rec_index_t;

localparam int unsigned REC_SLOT_W = 16;
localparam int unsigned REC_SLOT_LSB = 12;
localparam int unsigned REC_DATA_W = REC_SLOTS * REC_SLOT_W;
