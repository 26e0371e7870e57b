#include <cstdio>
#include <string>

#include "cases.h"

// Model and memory self-tests, built without the design.
int main(int argc, char** argv) {
  std::vector<Case> cases;
  std::string only;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--only" && i + 1 < argc) {
      only = argv[++i];
    } else {
      std::string error;
      std::vector<Case> more = read_cases(arg, &error);
      if (!error.empty()) {
        printf("ERROR: %s\n", error.c_str());
        return 1;
      }
      for (const Case& c : more) {
        if (c.test.rfind("model_", 0) == 0 || c.test == "memory_selftest")
          cases.push_back(c);
      }
    }
  }
  register_model_tests();
  return run_cases(cases, only, false);
}
