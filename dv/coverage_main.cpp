// Coverage run of a testbench

#include <csignal>
#include <memory>

#include "verilated.h"
#include "verilated_cov.h"
#include "Vcov.h"

static volatile std::sig_atomic_t stop_requested = 0;

static void request_stop(int) { stop_requested = 1; }

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->commandArgs(argc, argv);

    // Keep running after $fatal or a failed assertion so that a failing case
    // still writes its coverage; the exit status reports the failure.
    contextp->fatalOnError(false);

    // Stop cleanly on a time-out from the caller, again to keep the coverage
    std::signal(SIGTERM, request_stop);
    std::signal(SIGINT, request_stop);

    const std::unique_ptr<Vcov> topp{new Vcov{contextp.get(), ""}};

    // Simulate until $finish, $fatal or a stop request
    while (!contextp->gotFinish() && !stop_requested) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    // Count $error and failed assertions that the error limit let pass
    bool failed = contextp->gotError() || contextp->errorCount() > 0;
    if (stop_requested) {
        VL_PRINTF("COVERAGE-RUN stopped by signal at time %llu\n",
                  static_cast<unsigned long long>(contextp->time()));
        failed = true;
    } else if (!contextp->gotFinish()) {
        VL_PRINTF("COVERAGE-RUN ended without $finish\n");
        failed = true;
    }

    // Run final blocks only after a normal end
    if (!stop_requested) topp->final();

    contextp->coveragep()->write();
    return failed ? 1 : 0;
}
