// Writes the coverage of one harness model to the file named by +verilator+coverage+file+
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// A test that builds several harnesses in turn writes NAME.dat, NAME_1.dat and so on,
// because every model has its own context and counters.
extern "C" void wkl_coverage_write() {
  static int written = 0;
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->contextp();
  std::string file = context->coverageFilename();
  if (written > 0) {
    const std::string suffix = "_" + std::to_string(written);
    const auto dot = file.rfind(".dat");
    file = dot == std::string::npos ? file + suffix : file.insert(dot, suffix);
  }
  ++written;
  context->coveragep()->write(file);
}
