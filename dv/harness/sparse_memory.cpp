// =============================================================================
// sparse_memory.cpp : one thread's paged memory with mapped regions
// =============================================================================

#include "sparse_memory.h"

#include <cstring>

namespace dsc {

void SparseMemory::add_region(uint64_t base, uint64_t size) { regions_.push_back({base, size}); }

bool SparseMemory::mapped(uint64_t address, unsigned size) const {
  for (const Region &r : regions_) {
    if (address >= r.base && address - r.base < r.size && r.size - (address - r.base) >= size) return true;
  }
  return false;
}

uint8_t *SparseMemory::page_for_write(uint64_t address) {
  auto &page = pages_[address >> PageBits];
  if (!page) {
    page = std::make_unique<uint8_t[]>(PageSize);
    std::memset(page.get(), 0, PageSize);
  }
  return page.get();
}

const uint8_t *SparseMemory::page_for_read(uint64_t address) const {
  auto it = pages_.find(address >> PageBits);
  return it == pages_.end() ? nullptr : it->second.get();
}

uint64_t SparseMemory::peek(uint64_t address, unsigned size) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) {
    uint64_t byte_address = address + i;
    const uint8_t *page = page_for_read(byte_address);
    uint64_t byte = page ? page[byte_address & (PageSize - 1)] : 0;
    value |= byte << (8 * i);
  }
  return value;
}

bool SparseMemory::read(uint64_t address, unsigned size, uint64_t &value) const {
  if (!mapped(address, size)) return false;
  value = peek(address, size);
  return true;
}

bool SparseMemory::write(uint64_t address, unsigned size, uint64_t value) {
  if (!mapped(address, size)) return false;
  for (unsigned i = 0; i < size; i++) {
    uint64_t byte_address = address + i;
    page_for_write(byte_address)[byte_address & (PageSize - 1)] = static_cast<uint8_t>(value >> (8 * i));
  }
  return true;
}

bool SparseMemory::write_bytes(uint64_t address, const uint8_t *data, uint64_t length) {
  if (length != 0 && !mapped(address, 1)) return false;
  for (uint64_t i = 0; i < length; i++) {
    uint64_t byte_address = address + i;
    page_for_write(byte_address)[byte_address & (PageSize - 1)] = data[i];
  }
  return true;
}

}  // namespace dsc
