// Verilator main of every bench
#include <memory>

#include "verilated.h"

#define BB_STRING(text) #text
#define BB_HEADER(top) BB_STRING(top.h)
#include BB_HEADER(BB_VLT_TOP)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<BB_VLT_TOP> topp{new BB_VLT_TOP{contextp.get(), ""}};

    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    // A hierarchy block frees its coverage counters in its final process, so
    // the coverage is written first.
#if VM_COVERAGE
    contextp->coveragep()->write();
#endif
    topp->final();
    contextp->statsPrintSummary();
    return 0;
}
