// Protection register region

localparam int unsigned PROT_CFG_WORDS = 8;

localparam int unsigned PROT_THR_W = 16;
localparam int unsigned PROT_HYST_W = 15;
localparam int unsigned PROT_OC_BLANK_W = 10;
localparam int unsigned PROT_DESAT_BLANK_W = 8;
localparam int unsigned PROT_GLITCH_W = 8;
localparam int unsigned PROT_SETTLE_W = 16;
localparam int unsigned PROT_SHIFT_W = 3;
localparam int unsigned PROT_SHIFT_MIN = 3;
localparam int unsigned PROT_SHIFT_MAX = 6;
localparam int unsigned PROT_SETTLE_RESET = 64;

// fast filters run on channels 3 to 10, four at a time
localparam int unsigned PROT_CH_FIRST = CH_IGA;
localparam int unsigned PROT_N_FILT = 8;
localparam int unsigned PROT_N_LANE = 4;
localparam int unsigned PROT_N_OC = 6;

typedef struct packed {
  // word 7
  logic [28:0] reserved_filt;
  logic [PROT_SHIFT_W-1:0] shift;
  // word 6
  logic [15:0] reserved_settle;
  logic [PROT_SETTLE_W-1:0] settle;
  // word 5
  logic [15:0] reserved_glitch;
  logic [PROT_GLITCH_W-1:0] trip_glitch;
  logic [PROT_GLITCH_W-1:0] desat_glitch;
  // word 4
  logic [7:0] reserved_desat_blank;
  logic [PROT_DESAT_BLANK_W-1:0] desat_blank;
  logic [5:0] reserved_oc_blank;
  logic [PROT_OC_BLANK_W-1:0] oc_blank;
  // word 3
  logic signed [PROT_THR_W-1:0] dc_uv;
  logic signed [PROT_THR_W-1:0] dc_ov;
  // word 2
  logic [16:0] reserved_hyst;
  logic [PROT_HYST_W-1:0] hyst;
  // word 1
  logic signed [PROT_THR_W-1:0] oc_lo;
  logic signed [PROT_THR_W-1:0] oc_hi;
  // word 0
  logic [16:0] reserved_en;
  logic [N_FLT-1:1] en;
  logic reserved_en0;
} prot_cfg_t;

localparam logic [PROT_CFG_WORDS-1:0][31:0] PROT_CFG_RESET = {
  32'h0000_0005,
  32'(PROT_SETTLE_RESET),
  32'h0000_0808,
  32'h0050_0040,
  32'h8000_7FFF,
  32'h0000_0000,
  32'h8000_7FFF,
  32'h0000_7FFE
};
localparam logic [PROT_CFG_WORDS-1:0][31:0] PROT_CFG_WMASK = {
  32'h0000_0007,
  32'h0000_FFFF,
  32'h0000_FFFF,
  32'h00FF_03FF,
  32'hFFFF_FFFF,
  32'h0000_7FFF,
  32'hFFFF_FFFF,
  32'h0000_7FFE
};

localparam int unsigned PROT_STAT_WORDS = 4;

typedef struct packed {
  // word 3
  logic [6:0] reserved_trip_in;
  logic trip_in;
  logic [1:0] reserved_desat;
  logic [2*N_PH-1:0] desat;
  logic [6:0] reserved_dc;
  logic uv;
  logic [1:0] ov;
  logic [2*N_PH-1:0] oc;
  // word 2
  logic [16:0] reserved_active;
  logic [N_FLT-1:1] active;
  logic reserved_active0;
  // word 1
  logic [16:0] reserved_latched;
  logic [N_FLT-1:1] latched;
  logic reserved_latched0;
  // word 0
  logic [20:0] reserved_fault;
  logic settling;
  logic clear_refused;
  logic tripped;
  logic [2:0] reserved_first;
  fault_e first;
} prot_stat_t;
