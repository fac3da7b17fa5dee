// Coverage on a fatal stop

#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

void vl_print_warn_error(const char* prefix, const char* filename, int linenum, const char* msg);

// Replace Verilator's vl_fatal (built with -DVL_USER_FATAL) so that a run ended by $fatal, a
// failed assertion or $stop still writes its coverage file. The stock version exits without it.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
    (void)hier;
    VerilatedContext* const contextp = Verilated::threadContextp();
    contextp->gotError(true);
    contextp->gotFinish(true);
    vl_print_warn_error("%Error", filename, linenum, msg);
    Verilated::runFlushCallbacks();

    // Write coverage, then leave as the stock version does
    contextp->coveragep()->write();
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}
