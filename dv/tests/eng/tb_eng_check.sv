// Table hazard check harness
module tb_eng_check;

  import imb_sched_pkg::*;

  parameter bit CASE_ILLEGAL = 1'b0;

  // Build a table whose step 3 reads r5, written by step 0 or step 1
  function automatic step_t write_step(logic [IDX_W-1:0] index);
    step_t s;
    s = STEP_NOP;
    s.mac = 1'b1;
    s.start = 1'b1;
    s.a_src = A_ONE;
    s.b_src = B_IMM;
    s.wb = 1'b1;
    s.wb_idx = index;
    return s;
  endfunction

  function automatic step_t read_step(logic [IDX_W-1:0] index);
    step_t s;
    s = STEP_NOP;
    s.mac = 1'b1;
    s.a_src = A_ONE;
    s.b_src = B_REG;
    s.b_idx = index;
    return s;
  endfunction

  localparam step_t TABLE[4] = '{
      CASE_ILLEGAL ? STEP_NOP : write_step(6'd5),
      CASE_ILLEGAL ? write_step(6'd5) : STEP_NOP,
      STEP_NOP,
      read_step(6'd5)
  };

  imb_eng_check #(
      .N_STEPS(4),
      .TABLE  (TABLE)
  ) u_check ();

endmodule
