// Coverage data of a test run

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Write the coverage data to the named file and drop every point. Verilator
// 5.052 deletes each hierarchical block's model in its final block and only
// then writes the data, through the deleted counters, so the bench writes it
// before the final blocks and leaves nothing for the later write.
extern "C" void tb_coverage_save(const char* filename) {
#if VM_COVERAGE
  VerilatedCovContext* coverage = Verilated::threadContextp()->coveragep();
  coverage->write(filename);
  coverage->clear();
#else
  (void)filename;
#endif
}
