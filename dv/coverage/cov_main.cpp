// =============================================================================
// cov_main.cpp : coverage run of one Verilator testbench
// =============================================================================

#include "verilated.h"
#include "verilated_cov.h"
#include "Vtop.h"

#include <cstdio>
#include <memory>

int main(int argc, char** argv) {
    // Line buffering keeps the log whole when a run is stopped by a time-out
    std::setvbuf(stdout, nullptr, _IOLBF, 0);

    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // A failed $fatal, $stop or assertion ends the loop instead of the
    // process, so the counts of a failing bench are still written.
    context->fatalOnError(false);

    const std::unique_ptr<Vtop> top{new Vtop{context.get(), ""}};

    // Event loop
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }

    const bool ended = context->gotFinish();
    top->final();

    context->coveragep()->write();

    if (context->gotError()) return 1;
    if (!ended) {
        VL_PRINTF("%%Error: no events left before $finish\n");
        return 1;
    }
    return 0;
}
