// ============================================================================
// vlt_stop.cpp
// Verilator runtime whose $stop and $fatal keep coverage data
// ============================================================================

// A run that ends in $stop or $fatal normally exits before main() writes the
// coverage data. This copy of the runtime writes it first, so that a failing
// test still counts its points. It replaces verilated.o at link time.

#define VL_USER_STOP
#define VL_USER_FATAL
#include "verilated.cpp"
#include "verilated_cov.h"

void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) VL_MT_UNSAFE {
    (void)hier;
    Verilated::threadContextp()->gotError(true);
    Verilated::threadContextp()->gotFinish(true);
    vl_print_warn_error("%Error", filename, linenum, msg);
    Verilated::threadContextp()->coveragep()->write();
    Verilated::runFlushCallbacks();
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}

void vl_stop(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    if (Verilated::threadContextp()->gotFinish() && !Verilated::threadContextp()->executingFinal()) {
        return;
    }
    vl_fatal(filename, linenum, hier, "Verilog $stop");
}
