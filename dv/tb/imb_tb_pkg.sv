// Testbench constants and helpers
package imb_tb_pkg;

  // define the per-unit bases (1 MVA, 690 V, 50 Hz)
  localparam real PI = 3.14159265358979323846;
  localparam real V_BASE = 563.3826;
  localparam real I_BASE = 1183.3;
  localparam real Z_BASE = V_BASE / I_BASE;
  localparam real F_BASE = 50.0;
  localparam real W_BASE = 2.0 * PI * F_BASE;
  localparam real L_BASE = Z_BASE / W_BASE;
  localparam real C_BASE = 1.0 / (W_BASE * Z_BASE);

  // give the modulator full scale in per unit
  localparam real FS_V = 2.0;
  localparam real FS_I = 3.0;
  localparam real FS_DC = 2.0;

  // set the clock and plant step
  localparam real T_CLK_NS = 12.5;
  localparam int unsigned CLK_PER_BIT = 4;
  localparam real T_STEP = 50.0e-9;

  // name the gate monitor rule classes
  typedef enum int {
    E_STATE,
    E_ORDER,
    E_DEAD,
    E_LEVEL,
    E_PULSE,
    E_RESET,
    E_KINDS
  } mon_err_e;

  int unsigned error_count = 0;

  import "DPI-C" function real wall_seconds();

  // report a failed check and stop
  function automatic void fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    $display("TEST FAILED");
    $fatal(1, msg);
  endfunction

  // report a recoverable check failure
  function automatic void error(string msg);
    error_count++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic real clip(real x, real lo, real hi);
    return x < lo ? lo : (x > hi ? hi : x);
  endfunction

  // read a Q12.20 word
  function automatic real q_real(logic [31:0] word);
    return real'(signed'(word)) / 1048576.0;
  endfunction

  function automatic real abs_real(real x);
    return x < 0.0 ? -x : x;
  endfunction

endpackage
