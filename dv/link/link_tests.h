// Link-layer test cases
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>

namespace linktb {

struct Result {
  bool pass = true;
  std::string reason;
};

struct TestCase {
  std::string seed;
  std::function<Result(const std::string& seed)> run;
};

const std::map<std::string, TestCase>& all_tests();

// Command-line overrides for random runs, 0 keeps the test's own value
struct RunOptions {
  int latency = 0;
  uint64_t cycles = 0;
};
RunOptions& run_options();

}  // namespace linktb
