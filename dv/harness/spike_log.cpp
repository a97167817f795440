// =============================================================================
// spike_log.cpp : commit log of the reference simulator, per thread
// =============================================================================

#include "spike_log.h"

#include <cstdio>
#include <cstdlib>
#include <sstream>
#include <stdexcept>

#include <sys/wait.h>

namespace dsc {

namespace {

bool parse_hex(const std::string &token, uint64_t &value) {
  if (token.size() < 3 || token[0] != '0' || token[1] != 'x') return false;
  char *end = nullptr;
  value = std::strtoull(token.c_str() + 2, &end, 16);
  return end && *end == '\0';
}

bool parse_register(const std::string &token, char kind, uint8_t &number) {
  if (token.size() < 2 || token.size() > 3 || token[0] != kind) return false;
  int n = 0;
  for (size_t i = 1; i < token.size(); i++) {
    if (token[i] < '0' || token[i] > '9') return false;
    n = n * 10 + (token[i] - '0');
  }
  if (n > 31) return false;
  number = static_cast<uint8_t>(n);
  return true;
}

}  // namespace

// core   0: 3 0x0000000080000000 (0x00001197) x3  0x0000000080001000 mem 0x... [0x...]
bool SpikeTrace::parse_line(const std::string &line, CommitRecord &record) {
  std::istringstream in(line);
  std::string word;
  std::string core_id;
  if (!(in >> word) || word != "core") return false;
  if (!(in >> core_id)) return false;

  std::vector<std::string> tokens;
  while (in >> word) tokens.push_back(word);
  if (tokens.size() < 3) return false;

  record = CommitRecord{};
  record.privilege = static_cast<unsigned>(std::strtoul(tokens[0].c_str(), nullptr, 10));
  if (!parse_hex(tokens[1], record.pc)) return false;
  const std::string &bits = tokens[2];
  if (bits.size() < 4 || bits.front() != '(' || bits.back() != ')') return false;
  uint64_t insn = 0;
  if (!parse_hex(bits.substr(1, bits.size() - 2), insn)) return false;
  record.insn = static_cast<uint32_t>(insn);

  for (size_t i = 3; i < tokens.size(); i++) {
    const std::string &t = tokens[i];
    uint8_t number = 0;
    uint64_t value = 0;
    bool is_x = parse_register(t, 'x', number);
    bool is_f = !is_x && parse_register(t, 'f', number);
    if (is_x || is_f) {
      if (i + 1 >= tokens.size() || !parse_hex(tokens[i + 1], value)) return false;
      record.writes = true;
      record.fp = is_f;
      record.reg = number;
      record.value = value;
      i++;
    } else if (t == "mem") {
      if (i + 1 >= tokens.size() || !parse_hex(tokens[i + 1], value)) return false;
      record.address = value;
      i++;
      uint64_t data = 0;
      if (i + 1 < tokens.size() && parse_hex(tokens[i + 1], data)) {
        record.store = true;
        record.store_value = data;
        i++;
      } else {
        record.load = true;
      }
    } else if (t.size() > 1 && t[0] == 'c' && t[1] >= '0' && t[1] <= '9') {
      if (i + 1 >= tokens.size() || !parse_hex(tokens[i + 1], value)) return false;
      record.csrs.push_back({static_cast<uint32_t>(std::strtoul(t.c_str() + 1, nullptr, 10)), value});
      i++;
    }
  }
  return true;
}

void SpikeTrace::parse(std::istream &in, uint64_t start_pc, uint64_t tohost) {
  records_.clear();
  finished_ = false;
  cursor_ = 0;
  bool started = false;
  std::string line;
  while (std::getline(in, line)) {
    CommitRecord record;
    if (!parse_line(line, record)) continue;
    if (!started) {
      if (record.pc != start_pc) continue;
      started = true;
    }
    records_.push_back(record);
    if (record.store && record.address == tohost) {
      finished_ = true;
      exit_value_ = record.store_value;
      break;
    }
  }
}

std::string SpikeTrace::capture(const SpikeOptions &options, const std::string &elf) {
  char memory[64];
  std::snprintf(memory, sizeof(memory), "-m0x%llx:0x%llx", static_cast<unsigned long long>(options.memory_base),
                static_cast<unsigned long long>(options.memory_size));
  std::string command = options.binary + " --isa=" + options.isa + " " + memory + " --log-commits '" + elf +
                        "' 2>&1 >/dev/null";
  FILE *pipe = popen(command.c_str(), "r");
  if (!pipe) throw std::runtime_error("cannot start " + options.binary);

  std::string text;
  char buffer[1 << 16];
  size_t n;
  while ((n = fread(buffer, 1, sizeof(buffer), pipe)) > 0) text.append(buffer, n);
  int status = pclose(pipe);
  bool not_run = status == -1 || (WIFEXITED(status) && (WEXITSTATUS(status) == 126 || WEXITSTATUS(status) == 127));
  if (not_run || text.find("core") == std::string::npos) {
    throw std::runtime_error("no commit log from " + options.binary + " for " + elf);
  }
  return text;
}

void SpikeTrace::run(const SpikeOptions &options, const std::string &elf, uint64_t start_pc, uint64_t tohost) {
  std::istringstream in(capture(options, elf));
  parse(in, start_pc, tohost);
  if (!finished_) throw std::runtime_error(elf + ": simulator log ends before the tohost store");
}

bool SpikeTrace::next_write(CommitRecord &record) {
  while (cursor_ < records_.size()) {
    const CommitRecord &r = records_[cursor_++];
    if (r.writes) {
      record = r;
      return true;
    }
  }
  return false;
}

}  // namespace dsc
