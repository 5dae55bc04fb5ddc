// pwm register region

localparam int unsigned PWM_CFG_WORDS = 2;

localparam int unsigned PWM_T_HALF_MIN = 512;
localparam int unsigned PWM_T_HALF_RESET = 5000;
localparam int unsigned PWM_DEAD_TIME_RESET = 160;
localparam int unsigned PWM_MIN_PULSE_RESET = 240;
localparam int unsigned PWM_SYNC_LIMIT_RESET = 8;

typedef struct packed {
  // word 1
  logic [14:0] reserved_mode;
  logic sync_follow;
  logic [15:0] min_pulse;
  // word 0
  logic [7:0] sync_limit;
  logic [7:0] dead_time;
  logic reserved_half;
  logic [14:0] t_half;
} pwm_cfg_t;

localparam logic [PWM_CFG_WORDS-1:0][31:0] PWM_CFG_RESET = {
  32'(PWM_MIN_PULSE_RESET),
  {8'(PWM_SYNC_LIMIT_RESET), 8'(PWM_DEAD_TIME_RESET), 16'(PWM_T_HALF_RESET)}
};
localparam logic [PWM_CFG_WORDS-1:0][31:0] PWM_CFG_WMASK = {32'h0001_FFFF, 32'hFFFF_7FFF};

localparam int unsigned PWM_STAT_WORDS = 2;

typedef struct packed {
  // word 1
  logic [15:0] length;
  logic [3:0] reserved_gate;
  logic [11:0] gate;
  // word 0
  logic [8:0] reserved_flag;
  logic sync_seen;
  logic hold;
  logic gate_en;
  logic trip;
  logic gates_off;
  logic interlock;
  logic rising;
  logic [15:0] carrier;
} pwm_stat_t;
