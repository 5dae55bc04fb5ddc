// sync schedule

localparam int unsigned SYNC_N_STEPS = 1;
localparam step_t SYNC_TABLE[SYNC_N_STEPS] = '{STEP_NOP};
localparam logic [63:0][31:0] SYNC_REG_RESET = '0;
