// Coverage file at exit

#include "verilated.h"
#include "verilated_cov.h"

namespace {

bool hook_added = false;

void write_coverage(void*) {
    Verilated::threadContextp()->coveragep()->write();
}

}  // namespace

// Add the hook once, however many cover modules ask for it
extern "C" void bgt_cover_write_at_exit() {
    if (hook_added) return;
    hook_added = true;
    Verilated::addExitCb(write_coverage, nullptr);
}
