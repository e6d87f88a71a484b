#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// One file per process, since a unit target runs its bench once per seed.
extern "C" void atw_coverage_write() {
  const char* folder = std::getenv("ATW_COVERAGE_DATA");
  std::string file = std::string(folder ? folder : ".") + "/unit-" + std::to_string(getpid()) + ".dat";
  Verilated::threadContextp()->coveragep()->write(file.c_str());
}
