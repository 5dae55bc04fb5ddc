// cc coefficient bank

localparam int unsigned CC_BANK_WORDS = 36;

typedef struct packed {
  logic [31:0] k_cut_lag;
  logic [31:0] k_vn_lpf;
  logic [31:0] k_damp_lpf;
  logic [31:0] v_margin;
  logic [31:0] x_g;
  logic [31:0] r_g;
  logic [31:0] r_ss;
  logic [31:0] c_f;
  logic [31:0] k_track;
  logic [31:0] k_lpf_keep;
  logic [31:0] k_lpf;
  logic [31:0] iq_n_ref;
  logic [31:0] id_n_ref;
  logic [31:0] ki_ts_n;
  logic [31:0] kp_n;
  logic [31:0] iq_ref;
  logic [31:0] id_ref;
  logic [31:0] out_max;
  logic [31:0] int_max;
  logic [31:0] k_d;
  logic [31:0] k_ff;
  logic [31:0] x_dec;
  logic [31:0] ki_ts;
  logic [31:0] kp;
  logic [31:0] gain_icc;
  logic [31:0] ofs_icc;
  logic [31:0] gain_icb;
  logic [31:0] ofs_icb;
  logic [31:0] gain_ica;
  logic [31:0] ofs_ica;
  logic [31:0] gain_igc;
  logic [31:0] ofs_igc;
  logic [31:0] gain_igb;
  logic [31:0] ofs_igb;
  logic [31:0] gain_iga;
  logic [31:0] ofs_iga;
} cc_coef_t;

// Reset values, word 0 last
localparam logic [CC_BANK_WORDS-1:0][31:0] CC_BANK_RESET = {
  32'h0000_0800,
  32'h0000_0200,
  32'h0000_1000,
  32'h0000_3958,
  32'h0000_0000,
  32'h0000_0000,
  32'h0000_0052,
  32'h0000_3333,
  32'h0000_0010,
  32'h0001_F8F1,
  32'h0000_070F,
  32'h0000_0000,
  32'h0000_0000,
  32'h0000_0100,
  32'h0000_4000,
  32'h0000_0000,
  32'h0000_0000,
  32'h0020_0000,
  32'h0018_0000,
  32'h0000_8000,
  32'h0000_2000,
  32'h0000_08F6,
  32'h0000_0100,
  32'h0000_4000,
  32'h0000_C000,
  32'h0000_0000,
  32'h0000_C000,
  32'h0000_0000,
  32'h0000_C000,
  32'h0000_0000,
  32'h0000_C000,
  32'h0000_0000,
  32'h0000_C000,
  32'h0000_0000,
  32'h0000_C000,
  32'h0000_0000
};

// Write masks, word 0 last
localparam logic [CC_BANK_WORDS-1:0][31:0] CC_BANK_WMASK = {
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF,
  32'h0003_FFFF,
  32'hFFFF_FFFF
};
