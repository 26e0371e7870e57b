#include <cstdio>
#include <string>

#include "cases.h"
#include "verilated.h"

void register_fault_tests();
void register_alu_fault_tests();
void register_table_fault_tests();
void register_ring_fault_tests();
void register_fm_fault_tests();
void register_reset_tests();
void register_wdog_tests();
void register_wdog_retry_tests();
void register_wdog_read_tests();

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<Case> cases;
  std::string only;
  bool stop_on_failure = false;
  std::vector<std::string> known;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--only" && i + 1 < argc) {
      only = argv[++i];
    } else if (arg == "--stop-on-failure") {
      stop_on_failure = true;
    } else if (arg == "--known" && i + 1 < argc) {
      std::string error;
      known = read_known(argv[++i], &error);
      if (!error.empty()) {
        printf("ERROR: %s\n", error.c_str());
        printf("top: 0 passed, 1 failed\n");
        return 1;
      }
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else {
      std::string error;
      std::vector<Case> more = read_cases(arg, &error);
      if (!error.empty()) {
        printf("ERROR: %s\n", error.c_str());
        printf("top: 0 passed, 1 failed\n");
        return 1;
      }
      cases.insert(cases.end(), more.begin(), more.end());
    }
  }
  register_model_tests();
  register_top_tests();
  register_fault_tests();
  register_alu_fault_tests();
  register_table_fault_tests();
  register_ring_fault_tests();
  register_fm_fault_tests();
  register_reset_tests();
  register_wdog_tests();
  register_wdog_retry_tests();
  register_wdog_read_tests();
  return run_cases(cases, only, stop_on_failure, known);
}
