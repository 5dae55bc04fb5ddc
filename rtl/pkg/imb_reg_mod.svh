// mod coefficient bank

localparam int unsigned MOD_BANK_WORDS = 6;

// word indices
localparam int unsigned MOD_W_OFS_VP = 0;
localparam int unsigned MOD_W_GAIN_VP = 1;
localparam int unsigned MOD_W_OFS_VN = 2;
localparam int unsigned MOD_W_GAIN_VN = 3;
localparam int unsigned MOD_W_K_LIM = 4;
localparam int unsigned MOD_W_K_NP = 5;

typedef struct packed {
  logic [31:0] k_np;
  logic [31:0] k_lim;
  logic [31:0] gain_vn;
  logic [31:0] ofs_vn;
  logic [31:0] gain_vp;
  logic [31:0] ofs_vp;
} mod_coef_t;

// Reset values, word 0 last: gains 2.0 in Q3.14, K_LIM 1/sqrt(3) in Q0.17, K_NP 1.0 in Q3.14
localparam logic [MOD_BANK_WORDS-1:0][31:0] MOD_BANK_RESET = {
  32'h0000_4000, 32'h0001_279A, 32'h0000_8000, 32'h0000_0000, 32'h0000_8000, 32'h0000_0000
};

// Write masks, word 0 last
localparam logic [MOD_BANK_WORDS-1:0][31:0] MOD_BANK_WMASK = {
  32'h0003_FFFF, 32'h0003_FFFF, 32'h0003_FFFF, 32'hFFFF_FFFF, 32'h0003_FFFF, 32'hFFFF_FFFF
};
