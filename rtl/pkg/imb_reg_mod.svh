// mod coefficient bank

localparam int unsigned MOD_BANK_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} mod_coef_t;

localparam logic [MOD_BANK_WORDS-1:0][31:0] MOD_BANK_RESET = '0;
localparam logic [MOD_BANK_WORDS-1:0][31:0] MOD_BANK_WMASK = '0;
