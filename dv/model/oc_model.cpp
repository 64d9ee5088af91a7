// ============================================================================
// oc_model.cpp : run-file reader and expected-result writer
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <iostream>
#include <map>
#include <set>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "oc_fp.h"
#include "oc_sim.h"

using namespace oc;

namespace {

// ==========================================================================
// Run file
// ==========================================================================

struct Kernel {
  std::string name;
  uint64_t base;
  size_t words;
};

struct CheckRegion {
  uint64_t lo, hi;
  bool owned = false;
  uint32_t owner = 0;
};

// One testbench step: a descriptor, or a host action between descriptors
struct Step {
  enum Kind { kDesc, kSync, kWord, kInvalidate, kReads } kind = kDesc;
  std::vector<uint64_t> beats;
  uint64_t addr = 0;
  uint32_t value = 0;
  uint64_t hi = 0;
  uint64_t count = 0;
  bool after_reset = false;
};

struct Kill {
  uint64_t cycle;
  uint32_t tag;
};

struct ForcedFailure {
  uint64_t addr;
  unsigned count;
};

// AXI latency of an address range in the testbench memory
struct LatencyRange {
  uint64_t lo = 0;
  uint64_t hi = 0;
  uint64_t cycles = 0;
};

struct RunFile {
  Config cfg;
  Memory mem;
  std::vector<AxiError> errors;
  std::vector<ForcedFailure> forced;
  std::vector<LatencyRange> latencies;
  std::vector<Step> steps;
  std::vector<Kill> kills;
  bool synced = false;
  bool after_reset = false;
  std::vector<CheckRegion> checks;
  std::vector<Kernel> kernels;
  std::vector<std::string> plusargs;
  std::vector<std::string> warnings;
  std::set<uint32_t> killed;
};

[[noreturn]] void fail(const std::string& where, const std::string& what) {
  throw std::runtime_error(where + ": " + what);
}

uint64_t number(const std::string& text, const std::string& where) {
  try {
    size_t used = 0;
    long long value = std::stoll(text, &used, 0);
    if (used != text.size()) fail(where, "bad number '" + text + "'");
    return uint64_t(value);
  } catch (const std::logic_error&) {
    try {
      size_t used = 0;
      unsigned long long value = std::stoull(text, &used, 0);
      if (used != text.size()) fail(where, "bad number '" + text + "'");
      return value;
    } catch (const std::logic_error&) {
      fail(where, "bad number '" + text + "'");
    }
  }
}

std::vector<std::string> split(const std::string& text, char sep) {
  std::vector<std::string> out;
  std::stringstream in(text);
  std::string part;
  while (std::getline(in, part, sep)) out.push_back(part);
  return out;
}

std::string dir_of(const std::string& path) {
  size_t pos = path.rfind('/');
  return pos == std::string::npos ? "." : path.substr(0, pos);
}

std::string stem_of(const std::string& path) {
  size_t slash = path.rfind('/');
  std::string base = slash == std::string::npos ? path : path.substr(slash + 1);
  size_t dot = base.rfind('.');
  return dot == std::string::npos ? base : base.substr(0, dot);
}

std::vector<uint64_t> read_hex(const std::string& path, const std::string& where) {
  std::ifstream in(path);
  if (!in) fail(where, "cannot open " + path);
  std::vector<uint64_t> words;
  std::string line;
  while (std::getline(in, line)) {
    line = line.substr(0, line.find('#'));
    std::stringstream ss(line);
    std::string token;
    while (ss >> token) words.push_back(std::stoull(token, nullptr, 16));
  }
  return words;
}

// ---- data generators ----
struct Random {
  uint64_t state;
  explicit Random(uint64_t seed) : state(seed * 0x9E3779B97F4A7C15ull + 1) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
};

uint32_t special_f32(Random& r) {
  static const uint32_t kSpecials[] = {0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000,
                                       0x7F800001, 0xFFC00001, 0x00000001, 0x807FFFFF, 0x00800000,
                                       0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x33800000};
  uint64_t pick = r.next();
  switch (pick % 8) {
    case 0: return kSpecials[(pick >> 8) % (sizeof kSpecials / sizeof kSpecials[0])];
    case 1: return uint32_t(r.next()) & 0x807FFFFF;                     // subnormal
    case 2: return (uint32_t(r.next()) & 0x81FFFFFF) | 0x3F000000;      // near one
    default: return uint32_t(r.next());
  }
}

uint32_t special_f16x2(Random& r) {
  static const uint16_t kSpecials[] = {0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x7C01,
                                       0x0001, 0x83FF, 0x0400, 0x7BFF, 0x3C00, 0xBC00};
  uint32_t out = 0;
  for (int half = 0; half < 2; half++) {
    uint64_t pick = r.next();
    uint32_t h;
    switch (pick % 6) {
      case 0: h = kSpecials[(pick >> 8) % (sizeof kSpecials / sizeof kSpecials[0])]; break;
      case 1: h = uint32_t(r.next()) & 0x83FF; break;
      case 2: h = (uint32_t(r.next()) & 0x87FF) | 0x3800; break;
      default: h = uint32_t(r.next()) & 0xFFFF; break;
    }
    out |= h << (16 * half);
  }
  return out;
}

uint64_t special_f64(Random& r) {
  static const uint64_t kSpecials[] = {0, 0x8000000000000000ull, 0x7FF0000000000000ull, 0xFFF0000000000000ull,
                                       0x7FF8000000000000ull, 0x7FF0000000000001ull, 0x0000000000000001ull,
                                       0x000FFFFFFFFFFFFFull, 0x0010000000000000ull, 0x7FEFFFFFFFFFFFFFull,
                                       0x3FF0000000000000ull};
  uint64_t pick = r.next();
  switch (pick % 8) {
    case 0: return kSpecials[(pick >> 8) % (sizeof kSpecials / sizeof kSpecials[0])];
    case 1: return r.next() & 0x800FFFFFFFFFFFFFull;
    case 2: return (r.next() & 0x801FFFFFFFFFFFFFull) | 0x3FE0000000000000ull;
    default: return r.next();
  }
}

void fill(Memory& mem, uint64_t addr, uint64_t count, const std::string& kind, uint64_t arg,
          const std::string& where) {
  Random r(arg);
  for (uint64_t i = 0; i < count; i++) {
    uint64_t a = addr + 4 * i;
    uint32_t v;
    if (kind == "zero") {
      v = 0;
    } else if (kind == "const") {
      v = uint32_t(arg);
    } else if (kind == "index") {
      v = uint32_t(arg + i);
    } else if (kind == "rand") {
      v = uint32_t(r.next() >> 16);
    } else if (kind == "f32") {
      v = special_f32(r);
    } else if (kind == "f16x2") {
      v = special_f16x2(r);
    } else if (kind == "f64") {
      if (i % 2 == 0) {
        uint64_t d = special_f64(r);
        mem.write(a, uint32_t(d));
        if (i + 1 < count) mem.write(a + 4, uint32_t(d >> 32));
      }
      continue;
    } else if (kind == "angle") {
      // binary32 in [-pi, pi]
      double x = (double(r.next() >> 11) / double(uint64_t(1) << 53)) * 2.0 * M_PI - M_PI;
      v = uint32_t(fp_from_double(kF32, x));
    } else if (kind == "positive") {
      // binary32 in [2^-20, 2^20]
      double x = std::exp2((double(r.next() >> 11) / double(uint64_t(1) << 53)) * 40.0 - 20.0);
      v = uint32_t(fp_from_double(kF32, x));
    } else {
      fail(where, "unknown fill kind '" + kind + "'");
    }
    mem.write(a, v);
  }
}

// ---- cta line ----
std::vector<uint64_t> parse_cta(RunFile& run, const std::vector<std::string>& tokens, const std::string& where) {
  Descriptor d;
  d.threads = 32;
  d.nregs = 8;
  d.split = 1;
  long length = 14;
  std::vector<std::pair<unsigned, uint64_t>> pokes;
  for (size_t i = 1; i < tokens.size(); i++) {
    size_t eq = tokens[i].find('=');
    if (eq == std::string::npos) fail(where, "expected key=value, got '" + tokens[i] + "'");
    std::string key = tokens[i].substr(0, eq);
    std::string value = tokens[i].substr(eq + 1);
    std::vector<std::string> parts = split(value, ',');
    if (key == "tag") {
      d.tag = uint32_t(number(value, where));
    } else if (key == "threads") {
      d.threads = unsigned(number(value, where));
    } else if (key == "regs") {
      d.nregs = unsigned(number(value, where));
    } else if (key == "split") {
      d.split = unsigned(number(value, where));
    } else if (key == "ctaid") {
      for (size_t k = 0; k < 3 && k < parts.size(); k++) d.ctaid[k] = unsigned(number(parts[k], where));
    } else if (key == "entry") {
      d.entry_pc = unsigned(number(value, where));
    } else if (key == "smem") {
      d.smem_bytes = uint32_t(number(value, where));
    } else if (key == "stack") {
      d.stack_bytes = uint32_t(number(value, where));
    } else if (key == "stack_base") {
      d.stack_base = number(value, where);
    } else if (key == "code") {
      if (parts.size() == 1) {
        auto it = std::find_if(run.kernels.begin(), run.kernels.end(),
                               [&](const Kernel& k) { return k.name == value; });
        if (it == run.kernels.end()) fail(where, "no kernel named '" + value + "'");
        d.code_base = it->base;
        d.code_bytes = uint32_t(it->words * 8);
      } else if (parts.size() == 2) {
        d.code_base = number(parts[0], where);
        d.code_bytes = uint32_t(number(parts[1], where));
      } else {
        fail(where, "code=NAME or code=BASE,BYTES");
      }
    } else if (key.size() == 2 && key[0] == 'g' && key[1] >= '0' && key[1] <= '3') {
      if (parts.size() != 3) fail(where, key + "=BASE,SIZE,PERM");
      Window& w = d.gwin[key[1] - '0'];
      w.base = number(parts[0], where);
      w.size = uint32_t(number(parts[1], where));
      w.read = parts[2].find('r') != std::string::npos;
      w.write = parts[2].find('w') != std::string::npos;
    } else if (key == "length") {
      length = long(number(value, where));
    } else if (key == "poke") {
      if (parts.size() != 2) fail(where, "poke=BEAT,VALUE");
      pokes.push_back({unsigned(number(parts[0], where)), number(parts[1], where)});
    } else {
      fail(where, "unknown descriptor key '" + key + "'");
    }
  }
  std::vector<uint64_t> beats = pack_descriptor(d);
  for (auto& p : pokes) {
    if (p.first >= beats.size()) fail(where, "poke beyond the descriptor");
    beats[p.first] |= p.second;
  }
  beats.resize(size_t(length), 0);
  return beats;
}

void apply_config(Config& cfg, const std::string& name, const std::string& where) {
  cfg.name = name;
  if (name == "full-compute" || name == "full-inference") {
    cfg.subcores = 4;
    cfg.warp_slots = 16;
    cfg.array_kb = 128;
  } else if (name == "pnr-compute") {
    cfg.subcores = 1;
    cfg.warp_slots = 8;
    cfg.array_kb = 64;
  } else {
    fail(where, "unknown configuration '" + name + "'");
  }
  cfg.inference = name == "full-inference";
}

// Memory statements after the first sync are host writes made at that point
Memory& memory_target(RunFile& run, Memory& staged) { return run.synced ? staged : run.mem; }

void stage_writes(RunFile& run, const Memory& staged) {
  std::vector<std::pair<uint64_t, uint32_t>> words(staged.words().begin(), staged.words().end());
  std::sort(words.begin(), words.end());
  for (auto& w : words) {
    Step step;
    step.kind = Step::kWord;
    step.addr = w.first * 4;
    step.value = w.second;
    step.after_reset = run.after_reset;
    run.steps.push_back(step);
  }
}

void add_step(RunFile& run, Step::Kind kind, std::vector<uint64_t> beats = {}) {
  Step step;
  step.kind = kind;
  step.beats = std::move(beats);
  step.after_reset = run.after_reset;
  run.steps.push_back(step);
}

RunFile read_run(const std::string& path, const std::string& hexdir) {
  RunFile run;
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  std::string rundir = dir_of(path);
  std::string line;
  int number_of_line = 0;
  while (std::getline(in, line)) {
    number_of_line++;
    std::string where = path + ":" + std::to_string(number_of_line);
    line = line.substr(0, line.find('#'));
    std::stringstream ss(line);
    std::vector<std::string> t;
    std::string token;
    while (ss >> token) t.push_back(token);
    if (t.empty()) continue;
    const std::string& cmd = t[0];
    if (cmd == "config" && t.size() == 2) {
      apply_config(run.cfg, t[1], where);
    } else if (cmd == "set" && t.size() == 3) {
      if (t[1] == "stack_entries") {
        run.cfg.stack_entries = unsigned(number(t[2], where));
      } else if (t[1] == "exclusive_monitor") {
        run.cfg.exclusive_monitor = number(t[2], where) != 0;
        if (!run.cfg.exclusive_monitor) run.plusargs.push_back("+no_excl");
      } else if (t[1] == "step_limit") {
        run.cfg.step_limit = number(t[2], where);
      } else if (t[1] == "kill_steps") {
        run.cfg.kill_steps = number(t[2], where);
      } else if (t[1] == "bar_watchdog") {
        run.cfg.bar_watchdog = number(t[2], where) != 0;
        run.plusargs.push_back("+bar_watchdog=" + std::to_string(number(t[2], where)));
      } else if (t[1] == "atom_retry") {
        uint64_t limit = number(t[2], where);
        if (limit > 255) fail(where, "atom_retry is an 8-bit field");
        run.cfg.atom_retry = unsigned(limit);
        run.plusargs.push_back("+atom_retry=" + std::to_string(limit));
      } else if (t[1] == "error_write_keeps") {
        run.cfg.error_write_keeps = number(t[2], where) != 0;
      } else if (t[1] == "steered_lanes") {
        if (t[2] != "exclude") fail(where, "steered_lanes takes only 'exclude'");
        run.cfg.steered_exclude = true;
      } else {
        fail(where, "unknown setting '" + t[1] + "'");
      }
    } else if (cmd == "kernel" && t.size() == 3) {
      std::string file = t[1];
      std::string hex = file;
      if (file.size() > 2 && file.substr(file.size() - 2) == ".s") hex = hexdir + "/" + stem_of(file) + ".hex";
      else if (hex[0] != '/') hex = rundir + "/" + hex;
      std::vector<uint64_t> words = read_hex(hex, where);
      uint64_t base = number(t[2], where);
      Memory staged;
      Memory& mem = memory_target(run, staged);
      for (size_t i = 0; i < words.size(); i++) {
        mem.write(base + 8 * i, uint32_t(words[i]));
        mem.write(base + 8 * i + 4, uint32_t(words[i] >> 32));
      }
      stage_writes(run, staged);
      run.kernels.push_back({stem_of(file), base, words.size()});
    } else if (cmd == "words" && t.size() >= 3) {
      uint64_t base = number(t[1], where);
      Memory staged;
      Memory& mem = memory_target(run, staged);
      for (size_t i = 2; i < t.size(); i++) mem.write(base + 4 * (i - 2), uint32_t(number(t[i], where)));
      stage_writes(run, staged);
    } else if (cmd == "hexwords" && t.size() == 3) {
      uint64_t base = number(t[1], where);
      std::string file = t[2][0] == '/' ? t[2] : rundir + "/" + t[2];
      std::vector<uint64_t> words = read_hex(file, where);
      Memory staged;
      Memory& mem = memory_target(run, staged);
      for (size_t i = 0; i < words.size(); i++) mem.write(base + 4 * i, uint32_t(words[i]));
      stage_writes(run, staged);
    } else if (cmd == "fill" && (t.size() == 4 || t.size() == 5)) {
      Memory staged;
      fill(memory_target(run, staged), number(t[1], where), number(t[2], where), t[3],
           t.size() == 5 ? number(t[4], where) : 0, where);
      stage_writes(run, staged);
    } else if (cmd == "axierr" && t.size() == 5) {
      AxiError e;
      e.on_read = t[1] == "R" || t[1] == "RW";
      e.on_write = t[1] == "W" || t[1] == "RW";
      if (!e.on_read && !e.on_write) fail(where, "axierr R|W|RW SLVERR|DECERR LO HI");
      if (t[2] == "SLVERR") e.cause = kCauseSlverr;
      else if (t[2] == "DECERR") e.cause = kCauseDecerr;
      else fail(where, "axierr response must be SLVERR or DECERR");
      e.lo = number(t[3], where);
      e.hi = number(t[4], where);
      if (e.lo % kLineBytes || e.hi % kLineBytes) run.warnings.push_back(where + ": error range is not line aligned");
      run.errors.push_back(e);
    } else if (cmd == "excl_fail" && t.size() == 3) {
      ForcedFailure f{number(t[1], where), unsigned(number(t[2], where))};
      if (f.count == 0) fail(where, "excl_fail ADDR N with N at least 1");
      run.forced.push_back(f);
    } else if (cmd == "latency" && t.size() == 4) {
      LatencyRange range{number(t[1], where), number(t[2], where), number(t[3], where)};
      if (range.lo >= range.hi) fail(where, "latency LO HI CYCLES with LO below HI");
      run.latencies.push_back(range);
    } else if (cmd == "cta") {
      add_step(run, Step::kDesc, parse_cta(run, t, where));
    } else if (cmd == "desc" && t.size() >= 2) {
      std::vector<uint64_t> beats;
      for (size_t i = 1; i < t.size(); i++) beats.push_back(number(t[i], where));
      add_step(run, Step::kDesc, beats);
    } else if (cmd == "sync" && t.size() == 1) {
      add_step(run, Step::kSync);
      run.synced = true;
    } else if (cmd == "invalidate" && t.size() == 1) {
      add_step(run, Step::kInvalidate);
    } else if (cmd == "wait_reads" && t.size() == 4) {
      add_step(run, Step::kReads);
      run.steps.back().addr = number(t[1], where);
      run.steps.back().hi = number(t[2], where);
      run.steps.back().count = number(t[3], where);
      if (run.steps.back().addr >= run.steps.back().hi || run.steps.back().count == 0)
        fail(where, "wait_reads LO HI N with LO below HI and N at least 1");
    } else if (cmd == "kill" && t.size() == 3) {
      run.kills.push_back({number(t[2], where), uint32_t(number(t[1], where))});
    } else if (cmd == "reset" && t.size() == 2) {
      if (run.after_reset) fail(where, "one reset per run file");
      run.after_reset = true;
      run.synced = true;
      run.plusargs.push_back("+reset_at=" + std::to_string(number(t[1], where)));
    } else if (cmd == "check" && (t.size() == 3 || t.size() == 4)) {
      CheckRegion c;
      c.lo = number(t[1], where);
      c.hi = number(t[2], where);
      if (t.size() == 4) {
        if (t[3].rfind("owner=", 0) != 0) fail(where, "check LO HI [owner=TAG]");
        c.owned = true;
        c.owner = uint32_t(number(t[3].substr(6), where));
      }
      run.checks.push_back(c);
    } else if (cmd == "kill" && t.size() == 2) {
      // The testbench writes the tag to KILL_TAG while the CTA runs
      uint32_t tag = uint32_t(number(t[1], where));
      run.killed.insert(tag);
      char arg[32];
      std::snprintf(arg, sizeof arg, "+kill_tag=%x", tag);
      run.plusargs.push_back(arg);
    } else if (cmd == "tb") {
      for (size_t i = 1; i < t.size(); i++) run.plusargs.push_back(t[i]);
    } else {
      fail(where, "cannot read '" + line + "'");
    }
  }
  return run;
}

// ==========================================================================
// Outputs
// ==========================================================================

const char* kind_name(uint8_t kind, char* buffer) {
  if (kind == kExact) return "e";
  if (kind == kDerived) return "x";
  std::snprintf(buffer, 8, "s%u", unsigned(kind - kSfuBase));
  return buffer;
}

int run_model(const std::string& run_path, const std::string& outdir, const std::string& hexdir) {
  RunFile run = read_run(run_path, hexdir);
  if (run.after_reset && !run.forced.empty()) {
    throw std::runtime_error(run_path + ": forced exclusive failures and a reset in one run file");
  }

  // stimulus for the testbench
  {
    std::ofstream out(outdir + "/mem.txt");
    std::vector<std::pair<uint64_t, uint32_t>> words(run.mem.words().begin(), run.mem.words().end());
    std::sort(words.begin(), words.end());
    char text[64];
    for (auto& w : words) {
      std::snprintf(text, sizeof text, "%012llx %08x\n", (unsigned long long)(w.first * 4), w.second);
      out << text;
    }
  }
  {
    // Descriptors one per line; host actions start with @
    std::ofstream before(outdir + "/desc.txt");
    std::ofstream after;
    if (run.after_reset) after.open(outdir + "/desc_after_reset.txt");
    char text[64];
    for (auto& step : run.steps) {
      std::ofstream& out = step.after_reset ? after : before;
      switch (step.kind) {
        case Step::kDesc:
          for (size_t i = 0; i < step.beats.size(); i++) {
            std::snprintf(text, sizeof text, "%s%016llx", i ? " " : "", (unsigned long long)step.beats[i]);
            out << text;
          }
          out << "\n";
          break;
        case Step::kSync: out << "@sync\n"; break;
        case Step::kInvalidate: out << "@invalidate\n"; break;
        case Step::kReads:
          std::snprintf(text, sizeof text, "@reads %012llx %012llx %llu\n", (unsigned long long)step.addr,
                        (unsigned long long)step.hi, (unsigned long long)step.count);
          out << text;
          break;
        case Step::kWord:
          std::snprintf(text, sizeof text, "@word %012llx %08x\n", (unsigned long long)step.addr, step.value);
          out << text;
          break;
      }
    }
  }
  if (!run.kills.empty()) {
    std::ofstream out(outdir + "/kills.txt");
    for (auto& k : run.kills) out << k.cycle << " " << std::hex << k.tag << std::dec << "\n";
  }
  {
    std::ofstream out(outdir + "/errors.txt");
    char text[96];
    for (auto& e : run.errors) {
      std::snprintf(text, sizeof text, "%s %s %012llx %012llx\n",
                    e.on_read && e.on_write ? "RW" : (e.on_read ? "R" : "W"),
                    e.cause == kCauseDecerr ? "DECERR" : "SLVERR", (unsigned long long)e.lo,
                    (unsigned long long)e.hi);
      out << text;
    }
  }
  // Only a case with forced exclusive failures gets the file, and with it the check that all were used
  const std::string forced_path = outdir + "/excl_fail.txt";
  std::remove(forced_path.c_str());
  if (!run.forced.empty()) {
    std::ofstream out(forced_path);
    char text[64];
    for (auto& f : run.forced) {
      std::snprintf(text, sizeof text, "%012llx %u\n", (unsigned long long)f.addr, f.count);
      out << text;
    }
  }
  // Timing only, so the model itself ignores the ranges
  const std::string latency_path = outdir + "/latency.txt";
  std::remove(latency_path.c_str());
  if (!run.latencies.empty()) {
    std::ofstream out(latency_path);
    char text[80];
    for (auto& range : run.latencies) {
      std::snprintf(text, sizeof text, "%012llx %012llx %llu\n", (unsigned long long)range.lo,
                    (unsigned long long)range.hi, (unsigned long long)range.cycles);
      out << text;
    }
  }
  {
    std::ofstream out(outdir + "/dump.txt");
    char text[64];
    for (auto& c : run.checks) {
      std::snprintf(text, sizeof text, "%012llx %012llx\n", (unsigned long long)c.lo, (unsigned long long)c.hi);
      out << text;
    }
  }
  {
    std::ofstream out(outdir + "/config.txt");
    out << run.cfg.name << "\n";
    std::ofstream args(outdir + "/plusargs.txt");
    for (auto& p : run.plusargs) args << p << "\n";
  }

  // every descriptor and host write, in stream order
  Simulator sim(run.cfg, run.mem, run.errors);
  for (auto& f : run.forced) sim.force_exclusive_failures(f.addr, f.count);
  std::vector<CtaResult> results;
  std::set<uint64_t> undefined_lines;
  bool reset_done = false;
  std::ofstream log(outdir + "/model.log");
  for (size_t index = 0; index <= run.steps.size(); index++) {
    // A reset leaves every line that a CTA before it may have written undefined
    const bool at_end = index == run.steps.size();
    if (run.after_reset && !reset_done && (at_end || run.steps[index].after_reset)) {
      reset_done = true;
      for (auto& r : results) undefined_lines.insert(r.touched_lines.begin(), r.touched_lines.end());
      for (uint64_t line : undefined_lines) {
        for (uint64_t a = line * kLineBytes; a < (line + 1) * kLineBytes; a += 4) {
          run.mem.write(a, run.mem.read(a), kDerived);
        }
      }
      log << "reset: " << undefined_lines.size() << " lines undefined, earlier CTAs not expected\n";
      results.clear();
    }
    if (at_end) break;
    const Step& step = run.steps[index];
    if (step.kind == Step::kWord) run.mem.write(step.addr, step.value);
    if (step.kind != Step::kDesc) continue;
    const std::vector<uint64_t>& beats = step.beats;
    bool killed = false;
    for (auto& k : run.kills) killed |= !beats.empty() && k.tag == uint32_t(beats[0]);
    CtaResult r;
    r.tag = beats.empty() ? 0 : uint32_t(beats[0]);
    Cause reject = check_descriptor(beats, run.cfg);
    if (reject) {
      r.status = kDoneRejected;
      r.reject_cause = reject;
      r.faults.push_back({r.tag, 0, 0, reject, 0});
      log << "cta " << std::hex << r.tag << std::dec << " rejected, cause " << reject << "\n";
    } else {
      const Descriptor desc = unpack_descriptor(beats);

      // The model keeps no spilled entries in its image, so a checked stack region would be wrong
      const uint64_t stack_lo = desc.stack_base;
      const uint64_t stack_hi = stack_lo + uint64_t(desc.stack_bytes) * ((desc.threads + kLanes - 1) / kLanes);
      for (auto& c : run.checks) {
        if (c.lo < stack_hi && stack_lo < c.hi) {
          char text[128];
          std::snprintf(text, sizeof text, "checked region at %012llx overlaps the stack region of CTA %08x",
                        (unsigned long long)c.lo, r.tag);
          throw std::runtime_error(text);
        }
      }
      r = sim.run_cta(desc, killed);
      if (run.killed.count(r.tag) && r.status == kDoneOk) {
        // Warp, PC and lanes of a kill record are not specified
        r.status = kDoneFault;
        r.faults = {{r.tag, 0, 0, kCauseKilled, 0, true, true}};
      }
      log << "cta " << std::hex << r.tag << std::dec << (r.status == kDoneOk ? " ok" : " fault") << ", "
          << r.steps << " warp instructions, stack depth " << r.max_stack << "\n";
      for (auto& f : r.faults) {
        if (f.warp == kAnyWarp) {
          log << "  killed, cause " << f.cause << "\n";
          continue;
        }
        log << "  warp " << f.warp << " pc 0x" << std::hex << f.pc_bytes << " cause " << std::dec << f.cause
            << " lanes 0x" << std::hex << f.lanes << std::dec << "\n";
      }
    }
    results.push_back(r);
  }

  for (auto& w : sim.warnings) run.warnings.push_back(w);

  // The testbench fails a run that leaves forced failures unused, so the model must use them all
  for (uint64_t addr : sim.forced_failures_unused()) {
    char text[96];
    std::snprintf(text, sizeof text, "forced exclusive failures on line %012llx are not all used",
                  (unsigned long long)addr);
    throw std::runtime_error(text);
  }

  // a faulting CTA's stores outside its own checked regions are not reproducible
  std::set<uint32_t> bad_tags;
  for (auto& r : results) {
    if (r.status != kDoneOk) bad_tags.insert(r.tag);
  }
  for (auto& r : results) {
    if (r.status != kDoneFault) continue;
    for (auto& c : run.checks) {
      if (c.owned && c.owner == r.tag) continue;
      for (uint64_t line = c.lo / kLineBytes; line * kLineBytes < c.hi; line++) {
        if (r.written_lines.count(line)) {
          char text[128];
          std::snprintf(text, sizeof text, "faulting CTA %08x wrote line %012llx of a region it does not own",
                        r.tag, (unsigned long long)(line * kLineBytes));
          run.warnings.push_back(text);
          break;
        }
      }
    }
  }

  // expected results
  std::ofstream out(outdir + "/expect.txt");
  char text[160];
  for (auto& r : results) {
    int cause = 0;
    if (r.status == kDoneRejected) {
      cause = int(r.reject_cause);
    } else if (r.status == kDoneFault) {
      cause = int(r.faults[0].cause);
      for (auto& f : r.faults) {
        if (int(f.cause) != cause) cause = -1;
      }
    }
    std::snprintf(text, sizeof text, "DONE %08x %u %d\n", r.tag, unsigned(r.status), cause);
    out << text;
  }
  for (auto& r : results) {
    for (auto& f : r.faults) {
      if (f.any_warp || f.warp == kAnyWarp) {
        std::snprintf(text, sizeof text, "ERR %08x - %u - -\n", f.tag, unsigned(f.cause));
      } else if (f.any_pc) {
        std::snprintf(text, sizeof text, "ERR %08x %u %u - -\n", f.tag, f.warp, unsigned(f.cause));
      } else {
        std::snprintf(text, sizeof text, "ERR %08x %u %u %08x %08x\n", f.tag, f.warp, unsigned(f.cause), f.pc_bytes,
                      f.lanes);
      }
      out << text;
    }
  }
  unsigned steered_left_out = 0;
  for (auto& c : run.checks) {
    bool skip = c.owned && bad_tags.count(c.owner);
    for (uint64_t a = c.lo; a < c.hi; a += 4) {
      char kind[8];
      std::snprintf(text, sizeof text, "MEM %012llx %08x %s\n", (unsigned long long)a, run.mem.read(a),
                    skip ? "x" : kind_name(run.mem.kind(a), kind));
      out << text;
      if (!skip && sim.steered_words.count(a >> 2)) steered_left_out++;
    }
  }
  if (run.cfg.steered_exclude) {
    std::snprintf(text, sizeof text, "steered lanes: %u checked words left out of the comparison", steered_left_out);
    std::cerr << text << "\n";
    log << text << "\n";
  }
  for (auto& w : run.warnings) {
    std::cerr << "warning: " << w << "\n";
    log << "warning: " << w << "\n";
  }
  return 0;
}

// ==========================================================================
// Arithmetic vectors, one operation per line, for the self-tests
// ==========================================================================

int run_vectors() {
  std::string line;
  while (std::getline(std::cin, line)) {
    std::stringstream ss(line);
    std::string op;
    uint64_t a = 0, b = 0, c = 0;
    ss >> op >> std::hex >> a >> b >> c;
    uint64_t r = 0;
    if (op == "f32_add") r = fp_add(kF32, a, b);
    else if (op == "f32_mul") r = fp_mul(kF32, a, b);
    else if (op == "f32_fma") r = fp_fma(kF32, a, b, c);
    else if (op == "f32_min") r = f32_min(uint32_t(a), uint32_t(b));
    else if (op == "f32_max") r = f32_max(uint32_t(a), uint32_t(b));
    else if (op.rfind("f32_cmp", 0) == 0) r = f32_compare(unsigned(op[7] - '0'), uint32_t(a), uint32_t(b));
    else if (op == "f32_to_i32") r = f32_to_int(uint32_t(a), false);
    else if (op == "f32_to_u32") r = f32_to_int(uint32_t(a), true);
    else if (op == "i32_to_f32") r = int_to_f32(uint32_t(a), false);
    else if (op == "u32_to_f32") r = int_to_f32(uint32_t(a), true);
    else if (op == "h2_add") r = h2_add(uint32_t(a), uint32_t(b));
    else if (op == "h2_mul") r = h2_mul(uint32_t(a), uint32_t(b));
    else if (op == "h2_fma") r = h2_fma(uint32_t(a), uint32_t(b), uint32_t(c));
    else if (op == "f64_add") r = fp_add(kF64, a, b);
    else if (op == "f64_mul") r = fp_mul(kF64, a, b);
    else if (op == "f64_fma") r = fp_fma(kF64, a, b, c);
    else if (op.rfind("sfu", 0) == 0) r = sfu_eval(unsigned(op[3] - '0'), uint32_t(a));
    else {
      std::cerr << "unknown operation " << op << "\n";
      return 1;
    }
    std::printf("%llx\n", (unsigned long long)r);
  }
  return 0;
}

void usage() {
  std::cerr << "usage: oc_model RUNFILE OUTDIR [HEXDIR]\n"
               "       oc_model --vectors < operations\n";
}

}  // namespace

int main(int argc, char** argv) {
  try {
    if (argc == 2 && std::strcmp(argv[1], "--vectors") == 0) return run_vectors();
    if (argc != 3 && argc != 4) {
      usage();
      return 2;
    }
    return run_model(argv[1], argv[2], argc == 4 ? argv[3] : argv[2]);
  } catch (const std::exception& e) {
    std::cerr << "oc_model: " << e.what() << "\n";
    return 1;
  }
}
