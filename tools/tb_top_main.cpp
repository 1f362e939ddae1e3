// =============================================================================
// tb_top_main.cpp
// Simulation loop of the top-level testbench with coverage
// =============================================================================

#include <unistd.h>

#include <cstdlib>
#include <memory>
#include <string>

#include "verilated.h"
#include "Vtb_top.h"

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<Vtb_top> topp{new Vtb_top{contextp.get(), ""}};

    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }
    topp->final();
    contextp->statsPrintSummary();

    // Each run writes its own file, so that tests run side by side do not
    // overwrite one another. Without the folder or the plusarg nothing is
    // written.
    const char* folder = std::getenv("EW_COVERAGE_DIR");
    const bool named = contextp->coverageFilename() != "coverage.dat";
    if (folder != nullptr && *folder != '\0' && !named) {
        contextp->coverageFilename(std::string(folder) + "/" + std::to_string(getpid()) + ".dat");
    }
    if (named || (folder != nullptr && *folder != '\0')) {
        contextp->coveragep()->write();
    }
    return 0;
}
