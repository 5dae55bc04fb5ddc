// sync coefficient bank

localparam int unsigned SYNC_BANK_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} sync_coef_t;

localparam logic [SYNC_BANK_WORDS-1:0][31:0] SYNC_BANK_RESET = '0;
localparam logic [SYNC_BANK_WORDS-1:0][31:0] SYNC_BANK_WMASK = '0;
