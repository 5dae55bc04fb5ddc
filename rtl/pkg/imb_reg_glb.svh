// Global register region

// word indices inside the region
localparam int unsigned GLB_ID_WORD = 0;
localparam int unsigned GLB_VERSION_WORD = 1;
localparam int unsigned GLB_CTRL_WORD = 2;
localparam int unsigned GLB_COMMIT_WORD = 3;
localparam int unsigned GLB_STATUS_WORD = 4;
localparam int unsigned GLB_IRQ_EN_WORD = 5;
localparam int unsigned GLB_STAT_WORD = 6;
localparam int unsigned GLB_WORDS = 7;

localparam logic [31:0] GLB_ID_VALUE = 32'h494D_4250;
localparam logic [31:0] GLB_VERSION_VALUE = 32'h0001_0000;

// CTRL is the one configuration word that other units read
localparam int unsigned GLB_CFG_WORDS = 1;

typedef struct packed {
  logic [27:0] reserved;
  logic commit;
  logic clear;
  logic host_trip;
  logic gate_en;
} glb_cfg_t;

localparam logic [GLB_CFG_WORDS-1:0][31:0] GLB_CFG_RESET = '0;
localparam logic [GLB_CFG_WORDS-1:0][31:0] GLB_CFG_WMASK = 32'h0000_0001;

// CTRL bits that read as zero and pulse for one clock when written with 1
localparam logic [31:0] GLB_CTRL_PULSE = 32'h0000_000E;

// commit state
typedef struct packed {
  logic [30:0] reserved;
  logic pending;
} glb_commit_t;

// status events, one clock each; STATUS and IRQ_EN use the same bits
typedef struct packed {
  logic [8:0] spare;
  logic cut_ilim;
  logic cut;
  logic rec_done;
  logic rec_trigger;
  logic sup_trip;
  logic sup_change;
  logic clear_refused;
  logic fault;
  logic norm_err;
  logic offset_abort;
  logic frame_drop;
  logic commit_applied;
  logic trip;
  logic loss_of_sync;
  logic phase_jump;
  logic watchdog;
  logic overrun;
  logic cmp_sat;
  logic interlock;
  logic offset_done;
  logic sd_clk_missing;
  logic sdm_stuck;
  logic sdm_sat;
} evt_t;

localparam logic [31:0] GLB_STATUS_RESET = '0;
localparam logic [31:0] GLB_IRQ_EN_RESET = '0;
localparam logic [31:0] GLB_IRQ_EN_WMASK = 32'hFFFF_FFFF;

// chip state gathered in the top
localparam int unsigned GLB_STAT_WORDS = 1;

typedef struct packed {
  logic [15:0] reserved;
  logic cut_ilim;
  logic cut;
  logic [1:0] sup_state;
  logic locked;
  logic run;
  logic gates_off;
  logic tripped;
  logic [2:0] reserved_fault;
  fault_e first_fault;
} glb_stat_t;
