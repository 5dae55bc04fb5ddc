// sync coefficient bank

localparam int unsigned SYNC_BANK_WORDS = 19;

// word indices
localparam int unsigned SYNC_W_OFS_VA = 0;
localparam int unsigned SYNC_W_GAIN_VA = 1;
localparam int unsigned SYNC_W_OFS_VB = 2;
localparam int unsigned SYNC_W_GAIN_VB = 3;
localparam int unsigned SYNC_W_OFS_VC = 4;
localparam int unsigned SYNC_W_GAIN_VC = 5;
localparam int unsigned SYNC_W_KP = 6;
localparam int unsigned SYNC_W_KI = 7;
localparam int unsigned SYNC_W_FREQ_LO = 8;
localparam int unsigned SYNC_W_FREQ_HI = 9;
localparam int unsigned SYNC_W_DSOGI_K = 10;
localparam int unsigned SYNC_W_THETA_STEP = 11;
localparam int unsigned SYNC_W_W_STEP = 12;
localparam int unsigned SYNC_W_PJ_LIM = 13;
localparam int unsigned SYNC_W_LOCK_ERR = 14;
localparam int unsigned SYNC_W_LOS_ERR = 15;
localparam int unsigned SYNC_W_V_MIN = 16;
localparam int unsigned SYNC_W_LOCK_TICKS = 17;
localparam int unsigned SYNC_W_LOS_TICKS = 18;

typedef struct packed {
  logic [31:0] los_ticks;
  logic [31:0] lock_ticks;
  q_t v_min;
  q_t los_err;
  q_t lock_err;
  q_t pj_lim;
  logic [31:0] w_step;
  logic [31:0] theta_step;
  logic [31:0] dsogi_k;
  q_t freq_hi;
  q_t freq_lo;
  logic [31:0] ki;
  logic [31:0] kp;
  logic [31:0] gain_vc;
  q_t ofs_vc;
  logic [31:0] gain_vb;
  q_t ofs_vb;
  logic [31:0] gain_va;
  q_t ofs_va;
} sync_coef_t;

// Defaults give a 15 Hz, critically damped PLL on a 50 Hz grid at 62.5 us
localparam sync_coef_t SYNC_COEF_DEFAULT = '{
    los_ticks: 32'd1600,
    lock_ticks: 32'd160,
    v_min: 32'sh0001_999A,
    los_err: 32'sh0001_5555,
    lock_err: 32'sh0000_16C1,
    pj_lim: 32'sh0000_71C7,
    w_step: 32'd82355,
    theta_step: 32'd104858,
    dsogi_k: 32'd23170,
    freq_hi: 32'sh0011_999A,
    freq_lo: 32'sh000E_6666,
    ki: 32'd46571,
    kp: 32'd61766,
    gain_vc: 32'h0000_8000,
    ofs_vc: '0,
    gain_vb: 32'h0000_8000,
    ofs_vb: '0,
    gain_va: 32'h0000_8000,
    ofs_va: '0
};

localparam sync_coef_t SYNC_COEF_WMASK = '{
    los_ticks: 32'h0000_FFFF,
    lock_ticks: 32'h0000_FFFF,
    v_min: 32'hFFFF_FFFF,
    los_err: 32'hFFFF_FFFF,
    lock_err: 32'hFFFF_FFFF,
    pj_lim: 32'hFFFF_FFFF,
    w_step: 32'h0003_FFFF,
    theta_step: 32'h0003_FFFF,
    dsogi_k: 32'h0003_FFFF,
    freq_hi: 32'hFFFF_FFFF,
    freq_lo: 32'hFFFF_FFFF,
    ki: 32'h0003_FFFF,
    kp: 32'h0003_FFFF,
    gain_vc: 32'h0003_FFFF,
    ofs_vc: 32'hFFFF_FFFF,
    gain_vb: 32'h0003_FFFF,
    ofs_vb: 32'hFFFF_FFFF,
    gain_va: 32'h0003_FFFF,
    ofs_va: 32'hFFFF_FFFF
};

localparam logic [SYNC_BANK_WORDS-1:0][31:0] SYNC_BANK_RESET = SYNC_COEF_DEFAULT;
localparam logic [SYNC_BANK_WORDS-1:0][31:0] SYNC_BANK_WMASK = SYNC_COEF_WMASK;
