// Fabric scenarios of a top-level run: link kills and returns, flaps, error bursts, control-cell drops
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fabric_if.h"

namespace aln {

class Scenario {
 public:
  // Takes the option at argv[i] (and its value); returns how many arguments it used, 0 if none.
  int parse(int argc, char** argv, int i);

  // Option lines for the usage text
  static const char* usage();

  // Once, right after the fabric is made
  void apply(FabricIf& fabric);

  // Once per cycle, before FabricIf::drive
  void tick(uint64_t cycle, FabricIf& fabric);

  // Cycles at which a link left service, for the recovery measure
  std::vector<uint64_t> disruption_cycles() const;

  // End of run: empty when every scenario check holds, otherwise the reason
  std::string check(const FabricIf& fabric) const;

  // Lines for the run summary
  std::string report(const FabricIf& fabric) const;

 private:
  std::vector<uint64_t> disruptions_;
};

}  // namespace aln
