// Coverage snapshot at the first reset

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include <string>

// Move the counts so far into reset/ beside the coverage file and restart
// them, so that the random initial state counts as no port toggle.
extern "C" void fol_tb_reset_snapshot() {
#if VM_COVERAGE
  VerilatedContext* context = Verilated::threadContextp();
  const std::string name = context->coverageFilename();
  const std::string::size_type slash = name.rfind('/');
  const std::string folder = (slash == std::string::npos) ? "" : name.substr(0, slash + 1);
  const std::string file = (slash == std::string::npos) ? name : name.substr(slash + 1);
  VL_PRINTF("harness: coverage up to the first reset goes to %sreset/%s\n", folder.c_str(), file.c_str());
  context->coveragep()->write(folder + "reset/" + file);
  context->coveragep()->zero();
#endif
}
