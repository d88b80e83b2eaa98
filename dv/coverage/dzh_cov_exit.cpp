#include "verilated.h"
#include "verilated_cov.h"

// The default vl_stop leaves through vl_fatal and skips the coverage write at the end of the
// generated main, so the data of a test that fails on $fatal or $stop is written here first.
void vl_stop(const char* filename, int linenum, const char* hier) {
    VerilatedContext* const context = Verilated::threadContextp();
    if (context->gotFinish() && !context->executingFinal()) return;
    context->gotError(true);
    context->gotFinish(true);
    context->coveragep()->write();
    vl_fatal(filename, linenum, hier, "Verilog $stop");
}
