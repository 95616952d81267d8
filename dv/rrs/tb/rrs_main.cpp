// ============================================================================
// rrs_main.cpp
// Top-level test runner of the sequencer
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <exception>
#include <memory>
#include <string>

#include "rrs_bench.h"
#include "rrs_env.h"
#include "verilated.h"

using namespace tb;
using namespace tb::rrs;

namespace {

int usage() {
  std::printf("usage: ryg_rrs_tb --test NAME --seed N [--cases DIR] [--list] [+verilator+...]\n");
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  std::string cases = "dv/tests/cases";
  bool list = false;
  bool trace = false;

  // Arguments
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg == "+rrs+trace") trace = true;
    if (arg[0] == '+') continue;
    if (arg == "--list") {
      list = true;
    } else if (index + 1 < argc && arg == "--test") {
      name = argv[++index];
    } else if (index + 1 < argc && arg == "--seed") {
      char* end = nullptr;
      seed = std::strtoull(argv[++index], &end, 0);
      if (*end != '\0') return usage();
    } else if (index + 1 < argc && arg == "--cases") {
      cases = argv[++index];
    } else {
      return usage();
    }
  }
  if (list) {
    for (const auto& entry : test_registry()) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  auto found = test_registry().find(name);
  if (found == test_registry().end()) {
    std::printf("RESULT %s seed %llu FAIL unknown test\n", name.c_str(),
                static_cast<unsigned long long>(seed));
    return 1;
  }

  // Environment
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  std::string reason;
  uint64_t cycles = 0;
  size_t errors = 0;
  {
    RrsBench bench(context.get(), seed);
    RrsEnv env(bench, seed, cases);
    bench.trace = trace;
    try {
      found->second(env);
      bench.finish();
    } catch (const TestAbort& abort) {
      reason = abort.what();
    } catch (const std::exception& exception) {
      reason = std::string("exception: ") + exception.what();
    }

    bench.errors.stop_throwing();
    bench.print_figures();
    if (bench.phy.stall_cycles != 0)
      bench.errors.add("figure", "phy_data_ready low while a beat was presented");
    if (bench.apb.max_wait_states != 0)
      bench.errors.add("apb", format("an access took %llu wait states, the block has none",
                                     static_cast<unsigned long long>(bench.apb.max_wait_states)));
    cycles = bench.cycle;
    errors = bench.errors.count();
    if (reason.empty() && errors) reason = bench.errors.first();
  }

  const bool pass = reason.empty() && errors == 0;
  std::printf("RESULT %s seed %llu %s cycles %llu errors %zu%s%s\n", name.c_str(),
              static_cast<unsigned long long>(seed), pass ? "PASS" : "FAIL",
              static_cast<unsigned long long>(cycles), errors, pass ? "" : " : ",
              reason.c_str());
  return pass ? 0 : 1;
}
