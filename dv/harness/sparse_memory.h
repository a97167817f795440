// =============================================================================
// sparse_memory.h : one thread's paged memory with mapped regions
// =============================================================================

#ifndef SPARSE_MEMORY_H
#define SPARSE_MEMORY_H

#include <cstdint>
#include <memory>
#include <unordered_map>
#include <vector>

namespace dsc {

class SparseMemory {
 public:
  static constexpr unsigned PageBits = 12;
  static constexpr uint64_t PageSize = 1ull << PageBits;

  // An access outside every region fails, as a bus access fault would
  void add_region(uint64_t base, uint64_t size);
  bool mapped(uint64_t address, unsigned size) const;

  bool read(uint64_t address, unsigned size, uint64_t &value) const;
  bool write(uint64_t address, unsigned size, uint64_t value);
  bool write_bytes(uint64_t address, const uint8_t *data, uint64_t length);

  // wrong-path reads: unmapped bytes read as zero
  uint64_t peek(uint64_t address, unsigned size) const;

  uint64_t pages_touched() const { return pages_.size(); }

 private:
  struct Region {
    uint64_t base;
    uint64_t size;
  };

  uint8_t *page_for_write(uint64_t address);
  const uint8_t *page_for_read(uint64_t address) const;

  std::vector<Region> regions_;
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
};

}  // namespace dsc

#endif
