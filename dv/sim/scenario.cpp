#include "scenario.h"

namespace aln {

int Scenario::parse(int, char**, int) { return 0; }

const char* Scenario::usage() { return ""; }

void Scenario::apply(FabricIf&) {}

void Scenario::tick(uint64_t, FabricIf&) {}

std::vector<uint64_t> Scenario::disruption_cycles() const { return disruptions_; }

std::string Scenario::check(const FabricIf&) const { return {}; }

std::string Scenario::report(const FabricIf&) const { return {}; }

}  // namespace aln
