// Link-layer test cases
#pragma once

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

}  // namespace linktb
