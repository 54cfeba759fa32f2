// Link-layer tests, one per name on the command line
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>

#include "link_bench.h"
#include "link_tests.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test;
  std::string seed;
  for (int i = 1; i + 1 < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--test") test = argv[i + 1];
    if (arg == "--seed") seed = argv[i + 1];
    if (arg == "--latency") linktb::run_options().latency = std::atoi(argv[i + 1]);
    if (arg == "--cycles") linktb::run_options().cycles = std::strtoull(argv[i + 1], nullptr, 10);
  }
  const std::map<std::string, linktb::TestCase>& tests = linktb::all_tests();
  auto it = tests.find(test);
  if (it == tests.end()) {
    printf("FAIL %s: unknown test name\n", test.c_str());
    printf("tests:");
    for (const auto& entry : tests) printf(" %s", entry.first.c_str());
    printf("\n");
    return 2;
  }
  if (seed.empty()) seed = it->second.seed;
  printf("test %s, seed %s\n", test.c_str(), seed.c_str());
  linktb::Result result = it->second.run(seed);
  if (result.pass) {
    printf("PASS %s\n", test.c_str());
    return 0;
  }
  printf("FAIL %s: %s\n", test.c_str(), result.reason.c_str());
  return 1;
}
