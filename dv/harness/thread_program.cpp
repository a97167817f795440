// =============================================================================
// thread_program.cpp : one thread's program, reference model and log
// =============================================================================

#include "thread_program.h"

namespace dsc {

ThreadProgram::ThreadProgram(const std::string &elf, const SpikeOptions *spike) {
  memory_.add_region(ProgramMemoryBase, ProgramMemorySize);
  reference_memory_.add_region(ProgramMemoryBase, ProgramMemorySize);
  image_ = load_elf(elf, memory_);
  load_elf(elf, reference_memory_);
  tohost_ = image_.symbol("tohost");

  reference_ = std::make_unique<Iss>(reference_memory_, image_.entry);
  reference_->set_tohost(tohost_);

  if (spike) {
    SpikeOptions options = *spike;
    options.memory_base = ProgramMemoryBase;
    options.memory_size = ProgramMemorySize;
    spike_.run(options, elf, image_.entry, tohost_);
    has_spike_ = true;
  }
}

}  // namespace dsc
