// =============================================================================
// rv_iss.cpp : RV64GC machine-mode instruction-set model
// =============================================================================

#include "rv_iss.h"

#include <cstdio>

namespace dsc {

namespace {

// ---------------------------------------------------------------------------
// mstatus fields
// ---------------------------------------------------------------------------

constexpr uint64_t StatusMie     = 1ull << 3;
constexpr uint64_t StatusMpie    = 1ull << 7;
constexpr uint64_t StatusMpp     = 3ull << 11;
constexpr uint64_t StatusFs      = 3ull << 13;
constexpr uint64_t StatusMprv    = 1ull << 17;
constexpr uint64_t StatusSd      = 1ull << 63;
constexpr uint64_t StatusXlens   = 0xaull << 32;
constexpr uint64_t StatusWritable = 0x7e79aaull | StatusFs | StatusMpp;

// rv64gc with supervisor and user modes
constexpr uint64_t MisaValue = (2ull << 62) | 0x14112dull;

uint64_t status_fs(uint64_t status) { return (status & StatusFs) >> 13; }

}  // namespace

Iss::Iss(SparseMemory &memory, uint64_t entry) : memory_(memory), pc_(entry), mstatus_(StatusXlens) {}

uint64_t Iss::mstatus() const {
  uint64_t status = mstatus_;
  if (status_fs(status) == 3) status |= StatusSd;
  return status;
}

bool Iss::fetch(uint64_t pc, uint32_t &bits) const {
  uint64_t low = 0;
  if (!memory_.read(pc, 2, low)) return false;
  if (is_compressed(static_cast<uint32_t>(low))) {
    bits = static_cast<uint32_t>(low);
    return true;
  }
  uint64_t high = 0;
  if (!memory_.read(pc + 2, 2, high)) return false;
  bits = static_cast<uint32_t>(low | (high << 16));
  return true;
}

ExecInput Iss::operands(const Uop &uop, uint32_t raw) const {
  ExecInput in;
  for (int i = 0; i < NumSrcs; i++) {
    const AregRef &s = uop.src[i];
    if (!s.valid) continue;
    in.src[i] = s.fp ? f_[s.num] : x(s.num);
  }
  in.frm = frm_;
  in.raw = raw;
  return in;
}

// ---------------------------------------------------------------------------
// CSRs
// ---------------------------------------------------------------------------

bool Iss::csr_read(uint32_t address, uint64_t &value) const {
  bool fp_enabled = status_fs(mstatus_) != 0;
  switch (address) {
    case CsrFflags: value = fflags_; return fp_enabled;
    case CsrFrm: value = frm_; return fp_enabled;
    case CsrFcsr: value = (frm_ << 5) | fflags_; return fp_enabled;
    case CsrMstatus: value = mstatus(); return true;
    case CsrMisa: value = MisaValue; return true;
    case CsrMedeleg: value = medeleg_; return true;
    case CsrMideleg: value = mideleg_; return true;
    case CsrMie: value = mie_; return true;
    case CsrMtvec: value = mtvec_; return true;
    case CsrMscratch: value = mscratch_; return true;
    case CsrMepc: value = mepc_; return true;
    case CsrMcause: value = mcause_; return true;
    case CsrMtval: value = mtval_; return true;
    case CsrMip: value = 0; return true;
    case CsrMcycle:
    case CsrMinstret:
    case CsrCycle:
    case CsrInstret: value = instret_; return true;
    case CsrMhartid: value = 0; return true;
    default: return false;
  }
}

bool Iss::csr_write(uint32_t address, uint64_t value) {
  if ((address >> 10) == 3) return false;
  bool fp_enabled = status_fs(mstatus_) != 0;
  switch (address) {
    case CsrFflags:
    case CsrFrm:
    case CsrFcsr:
      if (!fp_enabled) return false;
      if (address == CsrFflags) fflags_ = value & 0x1f;
      if (address == CsrFrm) frm_ = value & 7;
      if (address == CsrFcsr) {
        fflags_ = value & 0x1f;
        frm_ = (value >> 5) & 7;
      }
      mstatus_ |= StatusFs;
      return true;
    case CsrMstatus: {
      uint64_t next = (mstatus_ & ~StatusWritable) | (value & StatusWritable);
      if (((next & StatusMpp) >> 11) == 2) next &= ~StatusMpp;
      mstatus_ = next;
      return true;
    }
    case CsrMisa: return true;
    case CsrMedeleg: medeleg_ = value & 0xb3ff; return true;
    case CsrMideleg: mideleg_ = value & 0x222; return true;
    case CsrMie: mie_ = value & 0xaaa; return true;
    case CsrMtvec: mtvec_ = (value & 3) >= 2 ? (value & ~3ull) : value; return true;
    case CsrMscratch: mscratch_ = value; return true;
    case CsrMepc: mepc_ = value & ~1ull; return true;
    case CsrMcause: mcause_ = value; return true;
    case CsrMtval: mtval_ = value; return true;
    case CsrMip: return true;
    case CsrMcycle:
    case CsrMinstret: instret_ = value - 1; return true;
    default: return false;
  }
}

void Iss::take_trap(IssStep &s, unsigned cause, uint64_t tval) {
  s.trapped = true;
  s.cause = cause;
  s.tval = tval;
  s.writes = false;
  s.load = false;
  s.store = false;
  mepc_ = s.pc;
  mcause_ = cause;
  mtval_ = tval;
  uint64_t mie = (mstatus_ & StatusMie) ? StatusMpie : 0;
  mstatus_ = (mstatus_ & ~(StatusMie | StatusMpie)) | mie | StatusMpp;
  pc_ = mtvec_ & ~3ull;
  s.next_pc = pc_;
}

void Iss::do_mret() {
  uint64_t mpie = (mstatus_ & StatusMpie) ? StatusMie : 0;
  mstatus_ = (mstatus_ & ~(StatusMie | StatusMpp | StatusMprv)) | mpie | StatusMpie;
  pc_ = mepc_;
}

// ---------------------------------------------------------------------------
// One instruction
// ---------------------------------------------------------------------------

IssStep Iss::step() {
  IssStep s;
  s.pc = pc_;
  uint32_t bits = 0;
  if (!fetch(pc_, bits)) {
    take_trap(s, CauseFetchFault, pc_);
    return s;
  }
  s.decoded = decode(pc_, bits);
  const Uop &u = s.decoded.uop;
  ExecInput in = operands(u, s.decoded.raw);

  // every F and D instruction needs the FP unit on
  bool touches_fp = u.fu == Fu::Fpu || u.fu == Fu::Fdiv || (u.dst.valid && u.dst.fp);
  for (const AregRef &source : u.src) touches_fp |= source.valid && source.fp;
  if (touches_fp && status_fs(mstatus_) == 0) {
    take_trap(s, CauseIllegal, s.decoded.raw);
    return s;
  }

  s.exec = execute(u, in);
  ExecResult &r = s.exec;
  if (r.exception) {
    take_trap(s, r.cause, r.tval);
    return s;
  }

  uint64_t result = r.value;
  bool writes = r.writes;
  uint64_t next_pc = r.next_pc;

  switch (u.fu) {
    case Fu::Load: {
      uint64_t data = 0;
      if (!memory_.read(r.address, r.size, data)) {
        take_trap(s, CauseLoadFault, r.address);
        return s;
      }
      result = load_value(u, data);
      writes = true;
      s.load = true;
      s.address = r.address;
      break;
    }

    case Fu::Store:
      if (!memory_.write(r.address, r.size, r.store_data)) {
        take_trap(s, CauseStoreFault, r.address);
        return s;
      }
      s.store = true;
      s.address = r.address;
      s.store_value = r.store_data;
      break;

    case Fu::Amo: {
      unsigned function = amo_function(u);
      uint64_t old_value = 0;
      if (function == AmoSc) {
        bool success = reservation_valid_ && reservation_ == r.address;
        reservation_valid_ = false;
        if (success) {
          if (!memory_.write(r.address, r.size, r.store_data)) {
            take_trap(s, CauseStoreFault, r.address);
            return s;
          }
          s.store = true;
          s.address = r.address;
          s.store_value = r.size == 8 ? r.store_data : (r.store_data & 0xffffffffull);
        }
        result = success ? 0 : 1;
        writes = true;
        break;
      }
      if (!memory_.read(r.address, r.size, old_value)) {
        take_trap(s, function == AmoLr ? CauseLoadFault : CauseStoreFault, r.address);
        return s;
      }
      s.load = true;
      s.address = r.address;
      if (function == AmoLr) {
        reservation_valid_ = true;
        reservation_ = r.address;
      } else {
        uint64_t stored = amo_store_value(u, old_value, r.store_data);
        if (!memory_.write(r.address, r.size, stored)) {
          take_trap(s, CauseStoreFault, r.address);
          return s;
        }
        s.store = true;
        s.store_value = stored;
      }
      result = amo_result(u, old_value);
      writes = true;
      break;
    }

    case Fu::Csr: {
      uint32_t address = csr_address(u);
      uint64_t old_value = 0;
      if (!csr_read(address, old_value)) {
        take_trap(s, CauseIllegal, s.decoded.raw);
        return s;
      }
      CsrUpdate update = csr_update(u, old_value, in.src[0]);
      if (update.write && !csr_write(address, update.value)) {
        take_trap(s, CauseIllegal, s.decoded.raw);
        return s;
      }
      result = old_value;
      writes = true;
      break;
    }

    case Fu::Sys:
      if (u.op == SysMret) {
        do_mret();
        next_pc = pc_;
      }
      break;

    case Fu::Fpu:
    case Fu::Fdiv:
      if (r.fflags != 0) s.fflags_changed = true;
      fflags_ |= r.fflags;
      if (r.fflags != 0 || u.dst.fp) mstatus_ |= StatusFs;
      break;

    default:
      break;
  }

  // FP loads and moves into f registers also dirty the FP state
  if (writes && u.dst.valid && u.dst.fp) mstatus_ |= StatusFs;

  if (writes && u.dst.valid) {
    if (u.dst.fp) {
      f_[u.dst.num] = result;
      s.writes = true;
    } else if (u.dst.num != 0) {
      x_[u.dst.num] = result;
      s.writes = true;
    }
    s.fp = u.dst.fp;
    s.reg = u.dst.num;
    s.value = result;
  }

  instret_ += 1;
  pc_ = next_pc;
  s.next_pc = next_pc;
  if (s.store && s.address == tohost_) {
    halted_ = true;
    exit_value_ = s.store_value;
  }
  return s;
}

// ---------------------------------------------------------------------------
// Lock-step check
// ---------------------------------------------------------------------------

LockstepReport lockstep(Iss &iss, const SpikeTrace &trace, uint64_t step_limit) {
  LockstepReport report;
  char text[512];
  const auto &records = trace.records();
  size_t index = 0;
  uint64_t steps = 0;

  while (!iss.halted() && steps < step_limit) {
    IssStep s = iss.step();
    steps++;
    if (s.trapped) {
      report.traps++;
      continue;
    }
    report.instructions++;
    if (index >= records.size()) {
      std::snprintf(text, sizeof(text), "model commits pc %llx past the end of the log",
                    static_cast<unsigned long long>(s.pc));
      report.first_mismatch = text;
      return report;
    }
    const CommitRecord &c = records[index++];
    bool same = c.pc == s.pc && c.insn == s.decoded.raw && c.writes == s.writes;
    if (same && c.writes) same = c.fp == s.fp && c.reg == s.reg && c.value == s.value;
    if (same && c.store) same = s.store && c.address == s.address && c.store_value == s.store_value;
    if (same) {
      for (const CsrWrite &w : c.csrs) {
        if (w.address == CsrFflags) {
          report.fflags_checks++;
          if (w.value != iss.fflags()) same = false;
        }
      }
    }
    if (!same) {
      std::snprintf(text, sizeof(text),
                    "commit %zu: log pc %llx insn %08x %c%u=%016llx | model pc %llx insn %08x %c%u=%016llx "
                    "fflags %x (%s)",
                    index - 1, static_cast<unsigned long long>(c.pc), c.insn, c.writes ? (c.fp ? 'f' : 'x') : '-',
                    c.reg, static_cast<unsigned long long>(c.value), static_cast<unsigned long long>(s.pc),
                    s.decoded.raw, s.writes ? (s.fp ? 'f' : 'x') : '-', s.reg,
                    static_cast<unsigned long long>(s.value), iss.fflags(), describe(s.decoded.uop).c_str());
      report.first_mismatch = text;
      return report;
    }
    if (c.writes) report.register_writes++;
  }

  if (!iss.halted()) {
    report.first_mismatch = "model did not reach tohost within the step limit";
    return report;
  }
  if (index != records.size()) {
    std::snprintf(text, sizeof(text), "model halted after %zu commits, log has %zu", index, records.size());
    report.first_mismatch = text;
    return report;
  }
  report.passed = true;
  return report;
}

}  // namespace dsc
