// trig_round of imb_sync on its own
module trig_round_wrap
  import imb_pkg::*;
(
    input  q_t    i_value,
    output coef_t o_result
);

`include "trig_round.svh"

  assign o_result = trig_round(i_value);

endmodule
