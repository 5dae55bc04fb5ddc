// Imabari-PCS engine schedules and CORDIC slots
package imb_sched_pkg;

  import imb_pkg::*;

  // engine step format
  localparam int unsigned STEP_W = 9;
  localparam int unsigned IDX_W = 6;
  localparam int unsigned LIM_W = 4;
  localparam int unsigned N_FLAGS = 8;
  localparam int unsigned N_COND = 8;
  localparam int unsigned ACC_W = 36;
  localparam int unsigned B_REG_SHIFT = 14;

  typedef logic [STEP_W-1:0] step_idx_t;

  typedef enum logic [1:0] {
    A_REG = 2'd0,
    A_EXT = 2'd1,
    A_COEF = 2'd2,
    A_ONE = 2'd3
  } a_src_e;

  typedef enum logic [1:0] {
    B_IMM = 2'd0,
    B_COEF = 2'd1,
    B_REG = 2'd2,
    B_EXT = 2'd3
  } b_src_e;

  typedef enum logic [1:0] {
    FL_NONE = 2'd0,
    FL_CLAMP = 2'd1,
    FL_SIGN = 2'd2
  } flag_mode_e;

  typedef struct packed {
    logic mac;
    logic start;
    a_src_e a_src;
    logic [IDX_W-1:0] a_idx;
    b_src_e b_src;
    logic [IDX_W-1:0] b_idx;
    coef_t b_imm;
    logic shift_ext;
    logic [4:0] shift;
    logic wb;
    logic [IDX_W-1:0] wb_idx;
    logic [LIM_W-1:0] lim;
    logic pred_en;
    logic pred_pol;
    logic [3:0] pred_idx;
    flag_mode_e flag_mode;
    logic [2:0] flag_idx;
  } step_t;

  localparam step_t STEP_NOP = '0;

  // CORDIC operations and slot owners
  typedef enum logic [1:0] {
    CORDIC_ROT = 2'd0,
    CORDIC_VEC = 2'd1,
    CORDIC_LIN = 2'd2
  } cordic_mode_e;

  typedef enum logic [1:0] {
    OWN_NONE = 2'd0,
    OWN_SYNC = 2'd1,
    OWN_MOD = 2'd2
  } cordic_owner_e;

  localparam int unsigned CORDIC_LAT = 26;

  typedef struct packed {
    step_idx_t offset;
    cordic_owner_e owner;
    cordic_mode_e mode;
  } slot_t;

  // slot start offsets are clocks after the frame strobe
  localparam int unsigned N_SLOTS = 9;
  localparam slot_t CORDIC_SLOTS[N_SLOTS] = '{
    '{offset: 9'd10, owner: OWN_MOD, mode: CORDIC_LIN},
    '{offset: 9'd38, owner: OWN_MOD, mode: CORDIC_LIN},
    '{offset: 9'd100, owner: OWN_SYNC, mode: CORDIC_VEC},
    '{offset: 9'd128, owner: OWN_SYNC, mode: CORDIC_VEC},
    '{offset: 9'd156, owner: OWN_MOD, mode: CORDIC_VEC},
    '{offset: 9'd236, owner: OWN_SYNC, mode: CORDIC_ROT},
    '{offset: 9'd264, owner: OWN_SYNC, mode: CORDIC_ROT},
    '{offset: 9'd292, owner: OWN_MOD, mode: CORDIC_VEC},
    '{offset: 9'd320, owner: OWN_MOD, mode: CORDIC_ROT}
  };

  // per-unit schedule tables
  `include "imb_sched_sync.svh"
  `include "imb_sched_cc.svh"
  `include "imb_sched_mod.svh"
  `include "imb_sched_outer.svh"

endpackage
