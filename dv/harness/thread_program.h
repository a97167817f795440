// =============================================================================
// thread_program.h : one thread's program, reference model and log
// =============================================================================

#ifndef THREAD_PROGRAM_H
#define THREAD_PROGRAM_H

#include <cstdint>
#include <memory>
#include <string>

#include "elf_loader.h"
#include "rv_iss.h"
#include "sparse_memory.h"
#include "spike_log.h"

namespace dsc {

// Memory of every test program, as the linker script places it
constexpr uint64_t ProgramMemoryBase = 0x80000000ull;
constexpr uint64_t ProgramMemorySize = 0x400000ull;

// The ISS runs on memory of its own, so that the correct path is known
// whatever the engine's memory model holds.
class ThreadProgram {
 public:
  ThreadProgram(const std::string &elf, const SpikeOptions *spike);
  ThreadProgram(const ThreadProgram &) = delete;
  ThreadProgram &operator=(const ThreadProgram &) = delete;

  const ElfImage &image() const { return image_; }
  uint64_t entry() const { return image_.entry; }
  uint64_t tohost() const { return tohost_; }

  SparseMemory &memory() { return memory_; }
  Iss &reference() { return *reference_; }
  bool has_spike() const { return has_spike_; }
  SpikeTrace &spike() { return spike_; }

 private:
  SparseMemory memory_;
  SparseMemory reference_memory_;
  ElfImage image_;
  uint64_t tohost_ = 0;
  std::unique_ptr<Iss> reference_;
  bool has_spike_ = false;
  SpikeTrace spike_;
};

}  // namespace dsc

#endif
