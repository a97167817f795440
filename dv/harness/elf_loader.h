// =============================================================================
// elf_loader.h : RV64 ELF image into sparse memory
// =============================================================================

#ifndef ELF_LOADER_H
#define ELF_LOADER_H

#include <cstdint>
#include <map>
#include <string>

#include "sparse_memory.h"

namespace dsc {

struct ElfImage {
  std::string path;
  uint64_t entry = 0;
  std::map<std::string, uint64_t> symbols;

  bool has_symbol(const std::string &name) const { return symbols.count(name) != 0; }
  uint64_t symbol(const std::string &name) const;
};

// Throws std::runtime_error on a file that is not a little-endian RV64 executable
ElfImage load_elf(const std::string &path, SparseMemory &memory);

}  // namespace dsc

#endif
