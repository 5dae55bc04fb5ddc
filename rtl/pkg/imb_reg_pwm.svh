// pwm register region

localparam int unsigned PWM_CFG_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} pwm_cfg_t;

localparam logic [PWM_CFG_WORDS-1:0][31:0] PWM_CFG_RESET = '0;
localparam logic [PWM_CFG_WORDS-1:0][31:0] PWM_CFG_WMASK = '0;

localparam int unsigned PWM_STAT_WORDS = 1;

typedef struct packed {
  logic [31:0] reserved;
} pwm_stat_t;
