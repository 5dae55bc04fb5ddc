// Coverage dump on $stop and $fatal

#include "verilated.h"
#include "verilated_cov.h"

// Write the coverage data before the run aborts. The generated main writes
// it only after $finish, so a failing test would otherwise leave none.
void vl_stop(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    VerilatedContext* const contextp = Verilated::threadContextp();
    if (contextp->gotFinish() && !contextp->executingFinal()) return;
    contextp->gotError(true);
    contextp->gotFinish(true);
    contextp->coveragep()->write();
    if (contextp->fatalOnError()) {
        vl_fatal(filename, linenum, hier, "Verilog $stop");
    } else {
        VL_PRINTF("%%Error: %s:%d: Verilog $stop\n", filename, linenum);
        Verilated::runFlushCallbacks();
    }
}
