#include "cases.h"

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <fstream>
#include <sstream>

// Seeds are named; the number is the FNV-1a hash of the name.
uint64_t Case::seed() const {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (char c : seed_name) {
    hash ^= uint8_t(c);
    hash *= 0x100000001b3ull;
  }
  return hash;
}

long Case::get(const std::string& key, long fallback) const {
  auto it = args.find(key);
  return it == args.end() ? fallback : std::stol(it->second, nullptr, 0);
}

std::string Case::text(const std::string& key, const std::string& fallback) const {
  auto it = args.find(key);
  return it == args.end() ? fallback : it->second;
}

// "1,2,4" or "1..5"
std::vector<long> Case::list(const std::string& key, const std::vector<long>& fallback) const {
  auto it = args.find(key);
  if (it == args.end()) return fallback;
  std::vector<long> values;
  std::string value = it->second;
  size_t range = value.find("..");
  if (range != std::string::npos) {
    long low = std::stol(value.substr(0, range)), high = std::stol(value.substr(range + 2));
    for (long v = low; v <= high; v++) values.push_back(v);
    return values;
  }
  std::stringstream stream(value);
  std::string item;
  while (std::getline(stream, item, ',')) values.push_back(std::stol(item, nullptr, 0));
  return values;
}

std::vector<Case> read_cases(const std::string& path, std::string* error) {
  std::vector<Case> cases;
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open " + path;
    return cases;
  }
  std::string line;
  while (std::getline(file, line)) {
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::stringstream stream(line);
    Case c;
    if (!(stream >> c.name)) continue;
    if (!(stream >> c.test >> c.seed_name)) {
      *error = path + ": incomplete line for " + c.name;
      return cases;
    }
    std::string pair;
    while (stream >> pair) {
      size_t equals = pair.find('=');
      if (equals == std::string::npos) {
        *error = path + ": bad argument " + pair;
        return cases;
      }
      c.args[pair.substr(0, equals)] = pair.substr(equals + 1);
    }
    cases.push_back(c);
  }
  return cases;
}

std::map<std::string, TestFn>& test_registry() {
  static std::map<std::string, TestFn> registry;
  return registry;
}

std::vector<std::string> read_known(const std::string& path, std::string* error) {
  std::vector<std::string> names;
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open " + path;
    return names;
  }
  std::string line;
  while (std::getline(file, line)) {
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::stringstream stream(line);
    std::string suite, list, name;
    if (stream >> suite >> list >> name && suite == "top") names.push_back(name);
  }
  return names;
}

int run_cases(const std::vector<Case>& cases, const std::string& only, bool stop_on_failure,
              const std::vector<std::string>& known) {
  unsigned passed = 0, failed = 0, known_failed = 0;
  std::vector<std::string> now_passing;
  for (const Case& c : cases) {
    if (!only.empty() && c.name != only) continue;
    auto it = test_registry().find(c.test);
    auto start = std::chrono::steady_clock::now();
    unsigned errors = 0;
    printf("RUN  %s (%s, seed %s)\n", c.name.c_str(), c.test.c_str(), c.seed_name.c_str());
    fflush(stdout);
    if (it == test_registry().end()) {
      printf("    ERROR: no test named %s in this build\n", c.test.c_str());
      errors = 1;
    } else {
      try {
        errors = it->second(c);
      } catch (const std::exception& e) {
        printf("    ERROR: exception: %s\n", e.what());
        errors++;
      }
    }
    const bool listed = std::find(known.begin(), known.end(), c.name) != known.end();
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    printf("%s %s (%u errors, %.1f s)\n", errors ? (listed ? "KNOWN" : "FAIL") : "PASS", c.name.c_str(), errors,
           seconds);
    fflush(stdout);
    if (!errors) {
      passed++;
      if (listed) now_passing.push_back(c.name);
    } else if (listed) {
      known_failed++;
    } else {
      failed++;
      if (stop_on_failure) break;
    }
  }
  for (const std::string& name : now_passing) printf("known issue %s now passes\n", name.c_str());
  if (known_failed) printf("top: %u listed known failures\n", known_failed);
  printf("top: %u passed, %u failed\n", passed, failed);
  return (failed || !(passed + known_failed)) ? 1 : 0;
}
