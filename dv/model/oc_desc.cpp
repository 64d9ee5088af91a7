// ============================================================================
// oc_desc.cpp : CTA descriptor packing and admission checks
// ============================================================================

#include "oc_sim.h"

namespace oc {

namespace {

uint64_t bits(uint64_t value, int lo, int width) {
  uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (value & mask) << lo;
}

uint64_t field(uint64_t beat, int lo, int width) {
  uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (beat >> lo) & mask;
}

constexpr int kBeats = 14;
constexpr uint64_t kAddrMask = (uint64_t(1) << 48) - 1;
constexpr uint32_t kMaxCodeBytes = 524280;  // 65,535 instructions

// Bits that carry a field, per beat
const uint64_t kFieldMask[kBeats] = {
    (uint64_t(1) << 52) - 1,  // tag, threads, registers, split
    ~uint64_t(0),             // ctaid, entry PC
    0x0000FFFF0001FFFFull,    // shared bytes, stack bytes
    kAddrMask,                // code base
    0xFFFFFull,               // code bytes
    (uint64_t(1) << 50) - 1,  0xFFFFFFFFull,
    (uint64_t(1) << 50) - 1,  0xFFFFFFFFull,
    (uint64_t(1) << 50) - 1,  0xFFFFFFFFull,
    (uint64_t(1) << 50) - 1,  0xFFFFFFFFull,
    kAddrMask,                // stack base
};

}  // namespace

std::vector<uint64_t> pack_descriptor(const Descriptor& d) {
  std::vector<uint64_t> beat(kBeats, 0);
  beat[0] = bits(d.tag, 0, 32) | bits(d.threads, 32, 11) | bits(d.nregs, 43, 7) | bits(d.split, 50, 2);
  beat[1] = bits(d.ctaid[0], 0, 16) | bits(d.ctaid[1], 16, 16) | bits(d.ctaid[2], 32, 16) |
            bits(d.entry_pc, 48, 16);
  beat[2] = bits(d.smem_bytes, 0, 17) | bits(d.stack_bytes, 32, 16);
  beat[3] = bits(d.code_base, 0, 48);
  beat[4] = bits(d.code_bytes, 0, 20);
  for (int i = 0; i < 4; i++) {
    beat[5 + 2 * i] = bits(d.gwin[i].base, 0, 48) | bits(d.gwin[i].read, 48, 1) | bits(d.gwin[i].write, 49, 1);
    beat[6 + 2 * i] = bits(d.gwin[i].size, 0, 32);
  }
  beat[13] = bits(d.stack_base, 0, 48);
  return beat;
}

Descriptor unpack_descriptor(const std::vector<uint64_t>& beat) {
  Descriptor d;
  std::vector<uint64_t> b(beat);
  b.resize(kBeats, 0);
  d.tag = uint32_t(field(b[0], 0, 32));
  d.threads = unsigned(field(b[0], 32, 11));
  d.nregs = unsigned(field(b[0], 43, 7));
  d.split = unsigned(field(b[0], 50, 2));
  d.ctaid[0] = unsigned(field(b[1], 0, 16));
  d.ctaid[1] = unsigned(field(b[1], 16, 16));
  d.ctaid[2] = unsigned(field(b[1], 32, 16));
  d.entry_pc = unsigned(field(b[1], 48, 16));
  d.smem_bytes = uint32_t(field(b[2], 0, 17));
  d.stack_bytes = uint32_t(field(b[2], 32, 16));
  d.code_base = field(b[3], 0, 48);
  d.code_bytes = uint32_t(field(b[4], 0, 20));
  for (int i = 0; i < 4; i++) {
    d.gwin[i].base = field(b[5 + 2 * i], 0, 48);
    d.gwin[i].read = field(b[5 + 2 * i], 48, 1);
    d.gwin[i].write = field(b[5 + 2 * i], 49, 1);
    d.gwin[i].size = uint32_t(field(b[6 + 2 * i], 0, 32));
  }
  d.stack_base = field(b[13], 0, 48);
  return d;
}

// Admission checks in the order the interface specification applies them
Cause check_descriptor(const std::vector<uint64_t>& beat, const Config& cfg) {
  if (beat.size() != kBeats) return kCauseRejLength;

  for (int i = 0; i < kBeats; i++) {
    if (beat[i] & ~kFieldMask[i]) return kCauseRejField;
  }
  Descriptor d = unpack_descriptor(beat);
  if (d.threads == 0 || d.threads > 1024) return kCauseRejField;
  if (d.nregs == 0 || d.nregs > 64) return kCauseRejField;
  if (d.split == 0) return kCauseRejField;
  if (d.code_bytes == 0 || d.code_bytes % 8 || d.code_bytes > kMaxCodeBytes) return kCauseRejField;
  if (d.entry_pc >= d.code_bytes / 8) return kCauseRejField;
  if (d.code_base % kLineBytes || d.stack_base % kLineBytes) return kCauseRejField;
  for (const Window& w : d.gwin) {
    if (w.base % kLineBytes) return kCauseRejField;
    if (w.base + w.size > (uint64_t(1) << 48)) return kCauseRejField;
  }
  if (d.stack_bytes % 32) return kCauseRejField;

  unsigned warps = (d.threads + kLanes - 1) / kLanes;
  if (warps > cfg.subcores * cfg.warp_slots) return kCauseRejCapacity;
  unsigned granules = (d.nregs + 7) / 8;
  unsigned warps_per_subcore = (warps + cfg.subcores - 1) / cfg.subcores;
  if (granules * warps_per_subcore > 64) return kCauseRejCapacity;
  if (d.smem_bytes > d.split * cfg.array_kb * 1024 / 4) return kCauseRejCapacity;
  return kCauseNone;
}

}  // namespace oc
