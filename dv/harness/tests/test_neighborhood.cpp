// =============================================================================
// test_neighborhood.cpp : the harness against an in-order stand-in engine
// =============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "engine_double.h"
#include "neighborhood.h"

namespace {

using namespace dsc;

struct Case {
  const char *name;
  const char *t0;
  const char *t1;
  bool trace_ports;
  EngineDouble::Fault fault;
  bool expect_pass;
  void (*tune)(Options &);
};

}  // namespace

int main(int argc, char **argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: test_neighborhood SPIKE PROGRAM_FOLDER [CASE]\n");
    return 2;
  }
  std::string spike = argv[1];
  std::string folder = argv[2];
  std::string only = argc > 3 ? argv[3] : "";

  const std::vector<Case> cases = {
      {"two programs, simulator, wrong paths", "qsort", "sha", true, EngineDouble::Fault::None, true,
       [](Options &o) {
         o.spike = true;
         o.mispredict = 0.06;
         o.stall = 0.1;
       }},
      {"traps and fence.i", "trap", "fencei", true, EngineDouble::Fault::None, true,
       [](Options &o) {
         o.spike = true;
         o.mispredict = 0.02;
       }},
      {"decode only, compressed and FP", "rvc", "fp", true, EngineDouble::Fault::None, true,
       [](Options &o) {
         o.spike = true;
         o.decode_only = true;
         o.stall = 0.2;
       }},
      {"branches held back", "branchy", "loop9", true, EngineDouble::Fault::None, true,
       [](Options &o) {
         o.branchy = true;
         o.mispredict = 0.15;
       }},
      {"rst_n and presetn alone in mid-traffic", "loop13", "qsort", true, EngineDouble::Fault::None, true,
       [](Options &o) {
         o.spike = true;
         o.mispredict = 0.06;
         o.reset_at = 3000;
         o.preset_at = 9000;
       }},
      {"lite build", "sha", "rvc", false, EngineDouble::Fault::None, true,
       [](Options &o) {
         o.spike = true;
         o.mispredict = 0.02;
       }},
      {"planted stale source tag is caught", "qsort", "sha", true, EngineDouble::Fault::StaleSource, false,
       [](Options &) {}},
      {"planted early issue is caught", "qsort", "sha", true, EngineDouble::Fault::EarlyIssue, false,
       [](Options &) {}},
      {"planted foreign destination tag is caught", "qsort", "sha", true, EngineDouble::Fault::WrongTag, false,
       [](Options &) {}},
      {"late wakeups held past the completion", "latemix", "qsort", true, EngineDouble::Fault::None, true,
       [](Options &o) {
         o.spike = true;
         o.mispredict = 0.04;
         o.complete_before_wake = 0.5;
       }},
      {"planted commit before the late wakeup is caught", "latemix", "qsort", true,
       EngineDouble::Fault::CommitBeforeWake, false,
       [](Options &o) {
         o.spike = true;
         o.complete_before_wake = 0.5;
       }},
  };

  int passed = 0;
  int failed = 0;
  for (const Case &c : cases) {
    if (!only.empty() && only != c.name) continue;
    Options o;
    o.elf[0] = folder + "/" + c.t0 + ".elf";
    o.elf[1] = folder + "/" + c.t1 + ".elf";
    o.spike_binary = spike;
    o.quiet = true;
    o.seed = 7;
    o.max_cycles = 3000000;
    o.max_errors = 3;
    c.tune(o);
    std::printf("--- %s\n", c.name);
    std::fflush(stdout);
    EngineDouble engine(c.trace_ports, c.fault);
    Neighborhood neighborhood(engine, o);
    bool run_passed = neighborhood.run() == 0;
    bool ok = run_passed == c.expect_pass;
    std::printf("%s case: %s\n", ok ? "PASS" : "FAIL", c.name);
    (ok ? passed : failed)++;
  }
  std::printf("neighborhood: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
