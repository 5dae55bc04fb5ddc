// cc schedule

localparam int unsigned CC_N_STEPS = 1;
localparam step_t CC_TABLE[CC_N_STEPS] = '{STEP_NOP};
localparam logic [63:0][31:0] CC_REG_RESET = '0;
