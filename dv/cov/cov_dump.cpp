#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Each model writes its own file, because the top-level bench builds a new
// context for every case. OZP_COV_DIR names the folder, and without it the
// run writes nothing, so the report finds no file and fails.
extern "C" void ozp_cov_write(const char* name) {
  static unsigned count = 0;
  const char* dir = getenv("OZP_COV_DIR");
  if (!dir || !*dir) {
    fprintf(stderr, "%%Error: ozp_cov_write: OZP_COV_DIR is not set, no coverage written\n");
    return;
  }
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope ? scope->symsp()->_vm_contextp__ : Verilated::threadContextp();
  char file[512];
  snprintf(file, sizeof file, "%s/%s_%d_%u.dat", dir, name, int(getpid()), count++);
  // Keep instances apart, so that every instance of a generated cover point is judged.
  context->coveragep()->forcePerInstance(true);
  context->coveragep()->write(file);
}
