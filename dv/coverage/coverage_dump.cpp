#include <svdpi.h>
#include <unistd.h>
#include <verilated.h>
#include <verilated_cov.h>

#include <cstdio>
#include <cstdlib>
#include <string>

// A test can build several models in one process, each with its own context, so every
// model writes its own file when its final blocks run.
extern "C" void coverage_dump_write() {
  static int models = 0;
  const char* prefix = std::getenv("CTC_COVERAGE_FILE");
  if (!prefix || !*prefix) {
    std::fprintf(stderr, "coverage_dump: CTC_COVERAGE_FILE is not set, no coverage written\n");
    return;
  }

  std::string path = std::string(prefix) + "-" + std::to_string(getpid()) + "-" + std::to_string(models++) + ".dat";
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  scope->contextp()->coveragep()->write(path);
}
