// Outer-loop register region and coefficient bank

localparam int unsigned OUTER_CFG_WORDS = 12;

// Envelope times and the ramp use bits 15:0 of their words
typedef struct packed {
  // words 8 to 11
  logic [3:0][31:0] env_t;
  // words 4 to 7
  logic [3:0][31:0] env_v;
  // word 3
  logic [15:0] reserved_ramp;
  logic [15:0] ramp;
  // word 2
  logic [31:0] sag_exit;
  // word 1
  logic [31:0] sag_enter;
  // word 0
  logic [28:0] reserved_mode;
  logic sup_en;
  logic droop;
  logic host_ref;
} outer_cfg_t;

localparam logic [OUTER_CFG_WORDS-1:0][31:0] OUTER_CFG_RESET = {
  32'd0,
  32'd0,
  32'd4000,
  32'd600,
  32'd0,
  32'd0,
  32'h0007_3333,
  32'h0002_6666,
  32'd200,
  32'h000F_3333,
  32'h000E_6666,
  32'h0000_0004
};
localparam logic [OUTER_CFG_WORDS-1:0][31:0] OUTER_CFG_WMASK = {
  {4{32'h0000_FFFF}}, {4{32'hFFFF_FFFF}}, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_0007
};

localparam int unsigned OUTER_STAT_WORDS = 1;

typedef struct packed {
  logic [15:0] state_ticks;
  logic [13:0] reserved_state;
  sup_state_e  state;
} outer_stat_t;

localparam int unsigned OUTER_BANK_WORDS = 18;

typedef struct packed {
  logic [31:0] ref_step;
  logic [31:0] i_floor;
  logic [31:0] k_neg;
  logic [3:0][31:0] curve_s;
  logic [3:0][31:0] curve_v;
  logic [31:0] imax;
  logic [31:0] v_ref;
  logic [31:0] k_droop;
  logic [31:0] q_ref;
  logic [31:0] ki_ts_dc;
  logic [31:0] kp_dc;
  logic [31:0] vdc_ref;
} outer_coef_t;

localparam logic [OUTER_BANK_WORDS-1:0][31:0] OUTER_BANK_RESET = {
  32'h0001_0000,
  32'h0000_A3D7,
  32'd0,
  32'd0,
  32'd0,
  32'h0000_8000,
  32'h0003_8000,
  32'd0,
  32'd0,
  32'h0006_6666,
  32'h000E_6666,
  32'h0010_0000,
  32'h0010_0000,
  32'h0000_8000,
  32'd0,
  32'h0001_EB85,
  32'h0000_5333,
  32'h0020_0000
};
localparam logic [OUTER_BANK_WORDS-1:0][31:0] OUTER_BANK_WMASK = {
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  {4{32'h0003_FFFF}},
  {4{32'hFFFF_FFFF}},
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF
};
