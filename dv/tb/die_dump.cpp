// ============================================================================
// die_dump.cpp
// Prints threshold-voltage draws of one die state
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <string>

#include "die_model.h"

using namespace tb;

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int mode = 0;
  int state = 0;
  long cells = 20000;
  for (int index = 1; index + 1 < argc; index += 2) {
    const std::string key = argv[index];
    const long value = std::strtol(argv[index + 1], nullptr, 0);
    if (key == "--seed") seed = static_cast<uint64_t>(value);
    else if (key == "--mode") mode = static_cast<int>(value);
    else if (key == "--state") state = static_cast<int>(value);
    else if (key == "--cells") cells = value;
    else {
      std::fprintf(stderr, "unknown option %s\n", key.c_str());
      return 2;
    }
  }

  uint64_t cycle = 0;
  ErrorLog errors;
  DieArray dies(seed, &cycle, &errors);
  Die& die = dies[0];
  die.set_sense_level(level_index(mode, 0));
  const Population& population = die.population(mode);
  if (state < 0 || state >= static_cast<int>(population.states.size())) {
    std::fprintf(stderr, "mode %d has no state %d\n", mode, state);
    return 2;
  }
  const StateDist& dist = population.states[static_cast<size_t>(state)];
  double total = 0.0;
  for (const auto& each : population.states) total += each.weight;

  // Draws of the state across as many pages as it takes
  long drawn = 0, seen = 0;
  std::printf("# mean %.6f sigma %.6f fraction %.9f\n", dist.mean_mv + dist.retention_mv,
              dist.sigma_mv, dist.weight / total);
  for (uint32_t row = 0; drawn < cells; ++row) {
    for (uint32_t cell = 0; cell < static_cast<uint32_t>(kDiePageCells) && drawn < cells; ++cell) {
      ++seen;
      if (die.cell_state(row, cell) != state) continue;
      std::printf("%.4f\n", static_cast<double>(die.cell_vt(row, cell)));
      ++drawn;
    }
  }
  std::printf("# seen %ld drawn %ld\n", seen, drawn);
  return 0;
}
