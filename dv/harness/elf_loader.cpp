// =============================================================================
// elf_loader.cpp : RV64 ELF image into sparse memory
// =============================================================================

#include "elf_loader.h"

#include <elf.h>

#include <cstring>
#include <fstream>
#include <iterator>
#include <stdexcept>
#include <vector>

namespace dsc {

uint64_t ElfImage::symbol(const std::string &name) const {
  auto it = symbols.find(name);
  if (it == symbols.end()) throw std::runtime_error(path + ": no symbol " + name);
  return it->second;
}

namespace {

template <typename T>
T read_at(const std::vector<uint8_t> &file, uint64_t offset, const std::string &path) {
  if (offset + sizeof(T) > file.size()) throw std::runtime_error(path + ": truncated ELF");
  T value;
  std::memcpy(&value, file.data() + offset, sizeof(T));
  return value;
}

}  // namespace

ElfImage load_elf(const std::string &path, SparseMemory &memory) {
  std::ifstream stream(path, std::ios::binary);
  if (!stream) throw std::runtime_error(path + ": cannot open");
  std::vector<uint8_t> file((std::istreambuf_iterator<char>(stream)), std::istreambuf_iterator<char>());

  auto header = read_at<Elf64_Ehdr>(file, 0, path);
  if (std::memcmp(header.e_ident, ELFMAG, SELFMAG) != 0 || header.e_ident[EI_CLASS] != ELFCLASS64 ||
      header.e_ident[EI_DATA] != ELFDATA2LSB || header.e_machine != EM_RISCV || header.e_type != ET_EXEC) {
    throw std::runtime_error(path + ": not an RV64 little-endian executable");
  }

  ElfImage image;
  image.path = path;
  image.entry = header.e_entry;

  // loadable segments, the tail past the file size zeroed
  for (unsigned i = 0; i < header.e_phnum; i++) {
    auto segment = read_at<Elf64_Phdr>(file, header.e_phoff + uint64_t{i} * header.e_phentsize, path);
    if (segment.p_type != PT_LOAD || segment.p_memsz == 0) continue;
    if (segment.p_offset + segment.p_filesz > file.size()) throw std::runtime_error(path + ": segment past end");
    if (!memory.mapped(segment.p_paddr, 1) || !memory.mapped(segment.p_paddr + segment.p_memsz - 1, 1)) {
      throw std::runtime_error(path + ": segment outside the mapped memory");
    }
    memory.write_bytes(segment.p_paddr, file.data() + segment.p_offset, segment.p_filesz);
    std::vector<uint8_t> zeros(segment.p_memsz - segment.p_filesz, 0);
    memory.write_bytes(segment.p_paddr + segment.p_filesz, zeros.data(), zeros.size());
  }

  // symbol table
  for (unsigned i = 0; i < header.e_shnum; i++) {
    auto section = read_at<Elf64_Shdr>(file, header.e_shoff + uint64_t{i} * header.e_shentsize, path);
    if (section.sh_type != SHT_SYMTAB) continue;
    auto strings = read_at<Elf64_Shdr>(file, header.e_shoff + uint64_t{section.sh_link} * header.e_shentsize, path);
    uint64_t count = section.sh_size / sizeof(Elf64_Sym);
    for (uint64_t k = 0; k < count; k++) {
      auto sym = read_at<Elf64_Sym>(file, section.sh_offset + k * sizeof(Elf64_Sym), path);
      if (sym.st_name == 0 || strings.sh_offset + sym.st_name >= file.size()) continue;
      const char *name = reinterpret_cast<const char *>(file.data() + strings.sh_offset + sym.st_name);
      size_t limit = file.size() - (strings.sh_offset + sym.st_name);
      image.symbols[std::string(name, strnlen(name, limit))] = sym.st_value;
    }
  }
  return image;
}

}  // namespace dsc
