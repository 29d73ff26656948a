// Coverage restart at the first reset release, called from lmt_coverage_start

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void lmt_coverage_restart(const char* before_reset_file) {
    VerilatedCovContext* coverage = Verilated::threadContextp()->coveragep();

    // counts of the evaluations before the release, when asked for
    if (before_reset_file && *before_reset_file) coverage->write(before_reset_file);

    coverage->zero();
}
