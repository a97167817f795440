// =============================================================================
// test_iss_spike.cpp : instruction-set model against the simulator log
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <exception>
#include <string>
#include <vector>

#include "rv_iss.h"
#include "spike_log.h"
#include "thread_program.h"

namespace {

constexpr uint64_t StepLimit = 20000000;

bool check_program(const dsc::SpikeOptions &options, const std::string &elf) {
  dsc::ThreadProgram program(elf, &options);
  dsc::SpikeTrace &trace = program.spike();
  dsc::Iss &iss = program.reference();
  dsc::LockstepReport report = dsc::lockstep(iss, trace, StepLimit);

  bool passed = report.passed && trace.exit_value() == 1 && iss.exit_value() == 1;
  std::printf("%-4s %-28s commits %8llu  writes %8llu  traps %5llu  fflags %6llu  exit %llu/%llu\n",
              passed ? "PASS" : "FAIL", elf.c_str(), static_cast<unsigned long long>(report.instructions),
              static_cast<unsigned long long>(report.register_writes),
              static_cast<unsigned long long>(report.traps),
              static_cast<unsigned long long>(report.fflags_checks),
              static_cast<unsigned long long>(trace.exit_value()),
              static_cast<unsigned long long>(iss.exit_value()));
  if (!report.passed) std::printf("     %s\n", report.first_mismatch.c_str());
  return passed;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s SPIKE PROGRAM.elf...\n", argv[0]);
    return 2;
  }
  dsc::SpikeOptions options;
  options.binary = argv[1];

  int passed = 0;
  int failed = 0;
  for (int i = 2; i < argc; i++) {
    bool ok = false;
    try {
      ok = check_program(options, argv[i]);
    } catch (const std::exception &e) {
      std::printf("FAIL %-28s %s\n", argv[i], e.what());
    }
    (ok ? passed : failed)++;
  }
  std::printf("iss_spike: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
