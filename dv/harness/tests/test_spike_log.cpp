// =============================================================================
// test_spike_log.cpp : log parser, and lock-step failing on a corrupted log
// =============================================================================

#include <cstdio>
#include <exception>
#include <sstream>
#include <string>

#include "elf_loader.h"
#include "rv_iss.h"
#include "spike_log.h"
#include "thread_program.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const char *what) {
  if (!condition) std::printf("FAIL %s\n", what);
  (condition ? passed : failed)++;
}

void parse_lines() {
  dsc::CommitRecord r;
  check(dsc::SpikeTrace::parse_line(
            "core   0: 3 0x0000000080000000 (0x00001197) x3  0x0000000080001000", r) &&
            r.pc == 0x80000000ull && r.insn == 0x1197 && r.writes && !r.fp && r.reg == 3 &&
            r.value == 0x80001000ull && !r.load && !r.store,
        "integer write");
  check(dsc::SpikeTrace::parse_line(
            "core   0: 3 0x00000000800000ba (0x05a72703) x14 0x0000000000000005 mem 0x0000000080000110", r) &&
            r.writes && r.reg == 14 && r.load && !r.store && r.address == 0x80000110ull,
        "load");
  check(dsc::SpikeTrace::parse_line(
            "core   0: 3 0x00000000800000e2 (0xc19c) mem 0x0000000080000110 0x0000004b", r) &&
            !r.writes && r.store && r.address == 0x80000110ull && r.store_value == 0x4b && r.insn == 0xc19c,
        "store");
  check(dsc::SpikeTrace::parse_line("core   0: 3 0x0000000080000172 (0x1ad7f7d3) c1_fflags 0x0000000000000001 "
                                    "f15 0x409fded23591b245",
                                    r) &&
            r.writes && r.fp && r.reg == 15 && r.value == 0x409fded23591b245ull && r.csrs.size() == 1 &&
            r.csrs[0].address == 1 && r.csrs[0].value == 1,
        "FP write with fflags");
  check(dsc::SpikeTrace::parse_line("core   0: 3 0x0000000080000056 (0x00301073) c1_fflags 0x0000000000000000 "
                                    "c2_frm 0x0000000000000000 c768_mstatus 0x8000000a00006000",
                                    r) &&
            !r.writes && r.csrs.size() == 3 && r.csrs[2].address == 768,
        "CSR writes kept apart");
  check(dsc::SpikeTrace::parse_line("core   0: 3 0x0000000080000098 (0xa001)", r) && !r.writes, "no write");
  check(!dsc::SpikeTrace::parse_line("warning: tohost and fromhost symbols not in ELF", r), "other text");
}

// Runs the model against one log text; true when lock-step passes
bool lockstep_on(const std::string &elf, const std::string &text) {
  dsc::SparseMemory memory;
  memory.add_region(dsc::ProgramMemoryBase, dsc::ProgramMemorySize);
  dsc::ElfImage image = dsc::load_elf(elf, memory);
  dsc::SpikeTrace trace;
  std::istringstream in(text);
  trace.parse(in, image.entry, image.symbol("tohost"));
  dsc::Iss iss(memory, image.entry);
  iss.set_tohost(image.symbol("tohost"));
  return dsc::lockstep(iss, trace, 10000000).passed;
}

// Corrupted logs must fail: a changed value, a dropped commit, a changed register
void corrupted_logs(const std::string &spike, const std::string &elf) {
  dsc::SpikeOptions options;
  options.binary = spike;
  std::string text = dsc::SpikeTrace::capture(options, elf);
  check(lockstep_on(elf, text), "clean log passes");

  size_t middle = text.find("core", text.size() / 3);
  size_t write = text.find(" x1", middle);
  size_t value = text.find("0x", write);
  std::string changed_value = text;
  changed_value[value + 17] = changed_value[value + 17] == '0' ? '1' : '0';
  check(!lockstep_on(elf, changed_value), "changed value fails");

  size_t line_end = text.find('\n', middle);
  std::string dropped = text.substr(0, middle) + text.substr(line_end + 1);
  check(!lockstep_on(elf, dropped), "dropped commit fails");

  std::string changed_register = text;
  changed_register[write + 2] = changed_register[write + 2] == '1' ? '2' : '1';
  check(!lockstep_on(elf, changed_register), "changed register fails");

  std::string truncated = text.substr(0, middle);
  check(!lockstep_on(elf, truncated), "log cut short fails");
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: %s SPIKE PROGRAM.elf\n", argv[0]);
    return 2;
  }
  parse_lines();
  try {
    corrupted_logs(argv[1], argv[2]);
  } catch (const std::exception &e) {
    std::printf("FAIL %s\n", e.what());
    failed++;
  }
  std::printf("spike_log: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
