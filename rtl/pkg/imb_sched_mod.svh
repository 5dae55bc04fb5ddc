// mod schedule

localparam int unsigned MOD_N_STEPS = 1;
localparam step_t MOD_TABLE[MOD_N_STEPS] = '{STEP_NOP};
localparam logic [63:0][31:0] MOD_REG_RESET = '0;
