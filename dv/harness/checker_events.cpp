// =============================================================================
// checker_events.cpp : events counted by the bound checkers
// =============================================================================

#include <cinttypes>
#include <cstdio>
#include <map>
#include <string>

#include "neighborhood.h"

namespace dsc {

namespace {

// Each event keeps its count by value (a latency, a port or a lane)
using Histogram = std::map<int, uint64_t>;

std::map<std::string, Histogram> &checker_events() {
  static std::map<std::string, Histogram> events;
  return events;
}

uint64_t total(const Histogram &histogram) {
  uint64_t n = 0;
  for (const auto &bin : histogram) n += bin.second;
  return n;
}

}  // namespace

// ---------------------------------------------------------------------------
// Report
// ---------------------------------------------------------------------------

void Neighborhood::report_checker_events() {
  const auto &events = checker_events();
  std::printf("Checker events\n");
  if (events.empty()) std::printf("  none\n");
  for (const auto &[name, histogram] : events) {
    std::printf("  %-34s %10" PRIu64 "  by value:", name.c_str(), total(histogram));
    for (const auto &[value, count] : histogram) std::printf(" %d:%" PRIu64, value, count);
    std::printf("\n");
  }
  auto count = [&events](const std::string &name) {
    auto found = events.find(name);
    return found == events.end() ? 0 : total(found->second);
  };
  for (const std::string &name : options_.expect_events) {
    Check &c = check("event " + name);
    if (count(name) == 0) {
      c.failed = true;
      fail(NoCheck, "checker event %s never occurred", name.c_str());
    }
  }
  for (const std::string &name : options_.fail_on_events) {
    Check &c = check("no event " + name);
    if (count(name) != 0) {
      c.failed = true;
      fail(NoCheck, "checker event %s occurred %" PRIu64 " times", name.c_str(), count(name));
    }
  }
}

}  // namespace dsc

// Called by the checkers through DPI-C
extern "C" void dsc_chk_event(const char *name, int value) { dsc::checker_events()[name][value]++; }
