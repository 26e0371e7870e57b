#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

// One line of a case list: name, test, seed name and key=value arguments
struct Case {
  std::string name;
  std::string test;
  std::string seed_name;
  std::map<std::string, std::string> args;

  uint64_t seed() const;
  long get(const std::string& key, long fallback) const;
  std::string text(const std::string& key, const std::string& fallback) const;
  std::vector<long> list(const std::string& key, const std::vector<long>& fallback) const;
};

std::vector<Case> read_cases(const std::string& path, std::string* error);

// A test returns the number of errors it found.
typedef std::function<unsigned(const Case&)> TestFn;
std::map<std::string, TestFn>& test_registry();
void register_model_tests();
void register_top_tests();

// Case names of the top-level suite in a known-failure list ("top <list> <case> reason")
std::vector<std::string> read_known(const std::string& path, std::string* error);

// A listed case that fails is reported apart and neither stops the run nor fails it.
int run_cases(const std::vector<Case>& cases, const std::string& only, bool stop_on_failure,
              const std::vector<std::string>& known = {});
