// cc coefficient bank

localparam int unsigned CC_BANK_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} cc_coef_t;

localparam logic [CC_BANK_WORDS-1:0][31:0] CC_BANK_RESET = '0;
localparam logic [CC_BANK_WORDS-1:0][31:0] CC_BANK_WMASK = '0;
