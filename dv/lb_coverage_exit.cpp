// Coverage data of a test that ends through the DPI exit()
//
// The testbenches end with exit() to return their status, which skips the write at the
// end of Verilator's main. We write the data from an exit handler instead. After a
// normal end the context is gone and main has written it already. A build without
// coverage (a mutant run) links no coverage library, so the handler is left out there.
#if VM_COVERAGE
#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

namespace {

void write_coverage() {
    if (VerilatedContext* context = Verilated::threadContextp()) {
        context->coveragep()->write();
    }
}

const int registered = std::atexit(write_coverage);

}  // namespace

#endif
