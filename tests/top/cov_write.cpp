// Coverage builds of the top-level tests only: writes the model's coverage
// counters when the test exits (the harness ends every test with exit()), to
// the file named by +verilator+coverage+file+.
#include "verilated.h"
#include "verilated_cov.h"

namespace {

// A static object's destructor runs inside exit(), after the test's own exit
// call, while the harness's context (never destroyed on exit) is still alive.
struct CoverageWriter {
  ~CoverageWriter() {
    VerilatedContext* const context = Verilated::threadContextp();
    context->coveragep()->write(context->coverageFilename());
  }
};

CoverageWriter coverage_writer;

}  // namespace
