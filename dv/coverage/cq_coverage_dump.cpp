// ============================================================================
// cq_coverage_dump.cpp : writes the coverage counts of one model
// ============================================================================
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// File name: CQ_COVERAGE_PREFIX, process id and model count
extern "C" void cq_coverage_write() {
  static int models = 0;
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->symsp()->_vm_contextp__;
  const char* prefix = std::getenv("CQ_COVERAGE_PREFIX");
  std::string name = std::string(prefix ? prefix : "coverage") + "_" + std::to_string(getpid()) + "_" +
                     std::to_string(models++) + ".dat";
  context->coveragep()->write(name);
}
