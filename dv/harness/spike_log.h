// =============================================================================
// spike_log.h : commit log of the reference simulator, per thread
// =============================================================================

#ifndef SPIKE_LOG_H
#define SPIKE_LOG_H

#include <cstdint>
#include <istream>
#include <string>
#include <vector>

namespace dsc {

struct CsrWrite {
  uint32_t address;
  uint64_t value;
};

struct CommitRecord {
  uint64_t pc = 0;
  uint32_t insn = 0;
  unsigned privilege = 3;

  bool writes = false;
  bool fp = false;
  uint8_t reg = 0;
  uint64_t value = 0;

  std::vector<CsrWrite> csrs;

  bool load = false;
  bool store = false;
  uint64_t address = 0;
  uint64_t store_value = 0;
};

struct SpikeOptions {
  std::string binary = "spike";
  std::string isa = "rv64gc";
  uint64_t memory_base = 0x80000000ull;
  uint64_t memory_size = 0x400000ull;
};

// One thread's committed stream, cut at the first store to tohost
class SpikeTrace {
 public:
  // Parses a stream in the --log-commits format; lines of other PCs before start_pc are dropped
  void parse(std::istream &in, uint64_t start_pc, uint64_t tohost);

  // Runs the simulator on one program and parses its log
  void run(const SpikeOptions &options, const std::string &elf, uint64_t start_pc, uint64_t tohost);
  static std::string capture(const SpikeOptions &options, const std::string &elf);

  static bool parse_line(const std::string &line, CommitRecord &record);

  const std::vector<CommitRecord> &records() const { return records_; }
  bool finished() const { return finished_; }
  uint64_t exit_value() const { return exit_value_; }

  // Sequential reading for the harness: every record with a register write
  bool next_write(CommitRecord &record);
  size_t position() const { return cursor_; }

 private:
  std::vector<CommitRecord> records_;
  bool finished_ = false;
  uint64_t exit_value_ = 0;
  size_t cursor_ = 0;
};

}  // namespace dsc

#endif
