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

uint64_t total_of(const std::map<std::string, Histogram> &events, const std::string &name) {
  auto found = events.find(name);
  return found == events.end() ? 0 : total(found->second);
}

// Checks of thread select's room for a repair's first uop, by bit of the
// checker's mask
const char *const RoomChecks[] = {"integer tags", "FP tags",      "bank 0",       "bank 1",
                                  "banks 0 and 1", "bank 2",      "bank 3",       "load credits",
                                  "store credits", "ROB rows",    "scheduler cap"};

std::string room_text(int mask) {
  std::string text;
  for (unsigned bit = 0; bit < sizeof(RoomChecks) / sizeof(RoomChecks[0]); bit++) {
    if (!(mask >> bit & 1)) continue;
    if (!text.empty()) text += " + ";
    text += RoomChecks[bit];
  }
  return text.empty() ? "none" : text;
}

// Misses of the repair bound by kind of repair and cause. A rob-cap miss is a
// back-end stall on the rows of the thread's older uops and a stall one on
// another check; every other cause is a defect, which the checker's
// assertions also fail.
void report_repair_misses(const std::map<std::string, Histogram> &events) {
  struct Kind {
    const char *name;
    const char *checked;
    const char *missed;
    const char *prefix;
  };
  const Kind kinds[] = {
      {"single", "repair-bound", "repair-bound-missed", "repair-miss-"},
      {"first of a pair", "repair-bound-first-of-two", "repair-bound-first-missed", "pair-first-miss-"},
      {"second of a pair", "repair-bound-second-of-two", "repair-bound-second-missed", "pair-second-miss-"},
  };
  const char *const causes[] = {"rob-cap", "stall", "wrong-path", "rob-rows", "walk-hold", "no-line", "other-thread",
                                "other"};
  const int widths[] = {8, 8, 10, 8, 9, 8, 12, 8};
  const unsigned stall_causes = 2;
  std::printf("Repair-bound misses by cause\n");
  uint64_t seen = 0;
  for (const Kind &kind : kinds) seen += total_of(events, kind.checked) + total_of(events, kind.missed);
  if (seen == 0) {
    std::printf("  no repair checked\n");
    return;
  }
  std::printf("  %-18s %8s %8s %8s %8s %10s %8s %9s %8s %12s %8s\n", "repair", "checked", "missed", "rob-cap", "stall",
              "wrong-path", "rob-rows", "walk-hold", "no-line", "other-thread", "other");
  std::string summary;
  for (const Kind &kind : kinds) {
    uint64_t checked = total_of(events, kind.checked);
    uint64_t missed = total_of(events, kind.missed);
    std::printf("  %-18s %8" PRIu64 " %8" PRIu64, kind.name, checked, missed);
    uint64_t stalls = 0;
    for (unsigned i = 0; i < sizeof(causes) / sizeof(causes[0]); i++) {
      uint64_t n = total_of(events, std::string(kind.prefix) + causes[i]);
      if (i < stall_causes) stalls += n;
      std::printf(" %*" PRIu64, widths[i], n);
    }
    std::printf("\n");
    auto found = events.find(std::string(kind.prefix) + "rob-cap");
    if (found != events.end()) {
      for (const auto &[value, count] : found->second) {
        std::printf("    %-16s %8" PRIu64 "   %d rows of older uops and 1 new row against a cap of %d\n", "rob-cap", count,
                    value % 64, value / 64);
      }
    }
    for (const char *cause : {"stall", "wrong-path", "rob-rows"}) {
      found = events.find(std::string(kind.prefix) + cause);
      if (found == events.end()) continue;
      for (const auto &[mask, count] : found->second) {
        std::printf("    %-16s %8" PRIu64 "   short of %s\n", cause, count, room_text(mask).c_str());
      }
    }
    char part[160];
    std::snprintf(part, sizeof(part), "%s%s %" PRIu64 " of %" PRIu64 " (%" PRIu64 " stalls)", summary.empty() ? "" : "; ",
                  kind.name, missed, checked, stalls);
    summary += part;
  }
  std::printf("  repair-bound misses: %s\n", summary.c_str());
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
  report_repair_misses(events);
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
