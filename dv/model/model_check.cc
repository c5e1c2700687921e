#include <algorithm>
#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "tk_model.h"
#include "tk_program.h"

namespace {

int failures = 0;

void fail(const std::string& text) {
  ++failures;
  if (failures <= 200) std::printf("FAIL %s\n", text.c_str());
}

// ENCODERS
uint32_t r_type(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, unsigned rs2,
                unsigned funct7) {
  return funct7 << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}
uint32_t i_type(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, int imm) {
  return (uint32_t(imm) & 0xfff) << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}
uint32_t lui(unsigned rd, uint32_t upper) { return upper << 12 | rd << 7 | 0x37; }
uint32_t auipc(unsigned rd, uint32_t upper) { return upper << 12 | rd << 7 | 0x17; }
uint32_t addi(unsigned rd, unsigned rs1, int imm) { return i_type(0x13, rd, 0, rs1, imm); }
uint32_t jalr(unsigned rd, unsigned rs1, int imm) { return i_type(0x67, rd, 0, rs1, imm); }
uint32_t slli(unsigned rd, unsigned rs1, unsigned shamt) { return i_type(0x13, rd, 1, rs1, shamt); }
uint32_t srli(unsigned rd, unsigned rs1, unsigned shamt) { return i_type(0x13, rd, 5, rs1, shamt); }
uint32_t add(unsigned rd, unsigned rs1, unsigned rs2) { return r_type(0x33, rd, 0, rs1, rs2, 0); }
uint32_t lw(unsigned rd, unsigned rs1, int imm) { return i_type(0x03, rd, 2, rs1, imm); }

constexpr uint32_t kNop = 0x00000013;
constexpr uint32_t kCNop = 0x0001;
constexpr uint32_t kFiller = 0x0485;  // c.addi x9, 1

uint32_t c_ci(unsigned funct3, unsigned rd, unsigned imm6, unsigned quadrant) {
  return funct3 << 13 | ((imm6 >> 5) & 1) << 12 | rd << 7 | (imm6 & 31) << 2 | quadrant;
}
uint32_t c_addi(unsigned rd, int imm) { return c_ci(0, rd, unsigned(imm) & 63, 1); }
uint32_t c_li(unsigned rd, int imm) { return c_ci(2, rd, unsigned(imm) & 63, 1); }
uint32_t c_lui(unsigned rd, int imm) { return c_ci(3, rd, unsigned(imm) & 63, 1); }
uint32_t c_slli(unsigned rd, unsigned shamt) { return c_ci(0, rd, shamt, 2); }
uint32_t c_srli(unsigned rd, unsigned shamt) {
  return 4u << 13 | ((shamt >> 5) & 1) << 12 | (rd - 8) << 7 | (shamt & 31) << 2 | 1;
}
uint32_t c_jr(unsigned rs1) { return 4u << 13 | rs1 << 7 | 2; }
uint32_t c_jalr(unsigned rs1) { return 4u << 13 | 1u << 12 | rs1 << 7 | 2; }

// MEMORY
struct Memory {
  std::map<uint64_t, uint16_t> halfwords;

  void put(uint64_t address, uint32_t raw) {
    halfwords[address] = uint16_t(raw);
    if ((raw & 3) == 3) halfwords[address + 2] = uint16_t(raw >> 16);
  }
  // Places instructions one after another from address
  uint64_t code(uint64_t address, std::initializer_list<uint32_t> program) {
    for (uint32_t raw : program) {
      put(address, raw);
      address += (raw & 3) == 3 ? 4 : 2;
    }
    return address;
  }
  void fill(uint64_t from, uint64_t to) {
    for (uint64_t at = from; at < to; at += 2) halfwords[at] = kFiller;
  }
  Model::Fetch fetch() const {
    return [this](uint64_t va) {
      auto found = halfwords.find(va);
      return found == halfwords.end() ? uint16_t(0) : found->second;
    };
  }
};

// EXPECTATIONS
struct Want {
  uint64_t pc;
  unsigned length, count, fuse, op, exc;
  bool high;
  unsigned seq;
};

ModelBlock block_at(uint64_t start, unsigned end_hw, bool taken, unsigned seq,
                    unsigned fault = kFaultNone) {
  ModelBlock block;
  block.start_pc = start;
  block.end_hw = end_hw;
  block.taken = taken;
  block.next_pc = taken ? 0x40000 : 0;
  block.seq = seq;
  block.fault = fault;
  return block;
}

std::string describe(const Want& want) {
  char text[160];
  std::snprintf(text, sizeof text, "pc=%llx len=%u cnt=%u fuse=%u op=%s exc=%u%s seq=%u",
                (unsigned long long)want.pc, want.length, want.count, want.fuse,
                model_op_name(want.op), want.exc, want.high ? " high" : "", want.seq);
  return text;
}

void expect(const std::string& name, const std::vector<ModelUop>& got,
            const std::vector<Want>& want) {
  bool good = got.size() == want.size();
  for (size_t i = 0; good && i < want.size(); ++i) {
    const ModelUop& u = got[i];
    const Want& w = want[i];
    good = u.pc == w.pc && u.length == w.length && u.count == w.count && u.fuse == w.fuse &&
           u.op == w.op && u.exc == w.exc && u.exc_high == w.high && u.seq == w.seq;
    if (good && u.exc != kExcNone && u.exc != kExcIllegal)
      good = u.op == kOpNone && u.unit == kUnitNone && u.rd_file == kFileNone &&
             u.rs1_file == kFileNone && u.rs2_file == kFileNone && u.rs3_file == kFileNone &&
             u.imm == 0;
  }
  if (good) return;
  std::string text = name + ":\n";
  for (const Want& w : want) text += "    want " + describe(w) + "\n";
  for (const ModelUop& u : got) text += "    got  " + u.str() + "\n";
  fail(text);
}

void expect_uop(const std::string& name, const ModelUop& got, const ModelUop& want) {
  if (got == want) return;
  fail(name + ":\n    want " + want.str() + "\n    got  " + got.str());
}

ModelUop fused(uint64_t pc, unsigned length, unsigned count, unsigned fuse, unsigned op,
               unsigned unit, unsigned rd, uint32_t imm, unsigned seq) {
  ModelUop uop;
  uop.pc = pc;
  uop.length = length;
  uop.count = count;
  uop.fuse = fuse;
  uop.op = op;
  uop.unit = unit;
  uop.rd = rd;
  uop.rd_file = kFileInt;
  uop.imm = imm;
  uop.seq = seq;
  return uop;
}

// Runs blocks through a fresh model and concatenates their micro-ops.
std::vector<ModelUop> run(Model& model, const Memory& memory,
                          const std::vector<ModelBlock>& blocks) {
  std::vector<ModelUop> uops;
  for (const ModelBlock& block : blocks) {
    std::vector<ModelUop> more = model.block(block, memory.fetch());
    if (!model.error().empty()) fail("model rejected a directed block: " + model.error());
    uops.insert(uops.end(), more.begin(), more.end());
  }
  return uops;
}

// FUSION CASES
void fusion_cases() {
  const uint64_t w = 0x10000;

  struct Pair {
    const char* name;
    uint32_t first, second;
    ModelUop want;  // at pc w, seq 3
  };
  const std::vector<Pair> pairs = {
      {"lui/addi", lui(5, 0x12345), addi(5, 5, 0x678),
       fused(w, 8, 2, kFuseLuiAddi, kOpLi, kUnitAlu, 5, 0x12345678, 3)},
      {"lui/addi negative", lui(5, 0x80000), addi(5, 5, -1),
       fused(w, 8, 2, kFuseLuiAddi, kOpLi, kUnitAlu, 5, 0x80000fff, 3)},
      {"c.lui/c.addi", c_lui(5, 1), c_addi(5, 3),
       fused(w, 4, 2, kFuseLuiAddi, kOpLi, kUnitAlu, 5, 0x00001003, 3)},
      {"c.lui negative/c.addi", c_lui(5, -1), c_addi(5, -2),
       fused(w, 4, 2, kFuseLuiAddi, kOpLi, kUnitAlu, 5, 0xfffffffe, 3)},
      {"lui/c.addi", lui(12, 0xabcde), c_addi(12, 31),
       fused(w, 6, 2, kFuseLuiAddi, kOpLi, kUnitAlu, 12, 0xabcde01f, 3)},
      {"c.lui/addi", c_lui(12, 31), addi(12, 12, 0x7ff),
       fused(w, 6, 2, kFuseLuiAddi, kOpLi, kUnitAlu, 12, 0x0001f7ff, 3)},
      {"auipc/addi", auipc(6, 0x10), addi(6, 6, 0x20),
       fused(w, 8, 2, kFuseAuipcAddi, kOpLa, kUnitAlu, 6, 0x00010020, 3)},
      {"auipc/c.addi", auipc(6, 0xfffff), c_addi(6, -32),
       fused(w, 6, 2, kFuseAuipcAddi, kOpLa, kUnitAlu, 6, 0xfffffFE0, 3)},
      {"auipc/jalr call", auipc(1, 0x1), jalr(1, 1, 0x10),
       fused(w, 8, 2, kFuseAuipcJalr, kOpCallFar, kUnitJump, 1, 0x00001010, 3)},
      {"auipc/c.jalr call", auipc(1, 0x2), c_jalr(1),
       fused(w, 6, 2, kFuseAuipcJalr, kOpCallFar, kUnitJump, 1, 0x00002000, 3)},
      {"auipc/jalr jump", auipc(7, 0x2), jalr(0, 7, -8),
       fused(w, 8, 2, kFuseAuipcJalr, kOpJumpFar, kUnitJump, 7, 0x00002ff8, 3)},
      {"auipc/c.jr jump", auipc(7, 0x3), c_jr(7),
       fused(w, 6, 2, kFuseAuipcJalr, kOpJumpFar, kUnitJump, 7, 0x00003000, 3)},
  };

  for (const Pair& pair : pairs) {
    Memory memory;
    uint64_t end = memory.code(w, {pair.first, pair.second, add(1, 2, 3)});
    memory.fill(end, w + 32);
    Model model;
    std::vector<ModelUop> uops = run(model, memory, {block_at(w, unsigned((end - w) / 2 - 1), true, 3)});
    if (uops.size() != 2) {
      fail(std::string(pair.name) + ": expected the pair and one add, got " +
           std::to_string(uops.size()) + " micro-ops");
      continue;
    }
    expect_uop(pair.name, uops[0], pair.want);
  }

  // Zero extension keeps its source
  struct Zext {
    const char* name;
    uint32_t first, second;
    unsigned length, rd, rs;
  };
  const std::vector<Zext> zexts = {
      {"slli/srli", slli(10, 11, 32), srli(10, 10, 32), 8, 10, 11},
      {"c.slli/c.srli", c_slli(10, 32), c_srli(10, 32), 4, 10, 10},
      {"slli/c.srli", slli(9, 0, 32), c_srli(9, 32), 6, 9, 0},
      {"c.slli/srli", c_slli(20, 32), srli(20, 20, 32), 6, 20, 20},
  };
  for (const Zext& zext : zexts) {
    Memory memory;
    uint64_t end = memory.code(w, {zext.first, zext.second, add(1, 2, 3)});
    memory.fill(end, w + 32);
    Model model;
    std::vector<ModelUop> uops = run(model, memory, {block_at(w, 15, false, 3)});
    ModelUop want = fused(w, zext.length, 2, kFuseZext, kOpZextW, kUnitAlu, zext.rd, 0, 3);
    want.rs1 = zext.rs;
    want.rs1_file = kFileInt;
    if (uops.empty()) fail(std::string(zext.name) + ": no micro-op");
    else expect_uop(zext.name, uops[0], want);
  }

  // Look-alikes that must not fuse
  struct Apart {
    const char* name;
    uint32_t first, second;
    unsigned first_op, second_op, first_exc;
  };
  const std::vector<Apart> aparts = {
      {"lui/addi other rd", lui(5, 1), addi(6, 5, 1), kOpLui, kOpAddi, kExcNone},
      {"lui/addi other rs1", lui(5, 1), addi(5, 6, 1), kOpLui, kOpAddi, kExcNone},
      {"lui x0/addi x0", lui(0, 1), addi(0, 0, 1), kOpLui, kOpAddi, kExcNone},
      {"lui/c.li", lui(5, 1), c_li(5, 3), kOpLui, kOpAddi, kExcNone},
      {"lui/addiw", lui(5, 1), i_type(0x1b, 5, 0, 5, 1), kOpLui, kOpAddiw, kExcNone},
      {"auipc/jalr other rd", auipc(5, 1), jalr(1, 5, 0), kOpAuipc, kOpJalr, kExcNone},
      {"auipc/jalr other rs1", auipc(5, 1), jalr(5, 6, 0), kOpAuipc, kOpJalr, kExcNone},
      {"slli 31/srli 32", slli(10, 10, 31), srli(10, 10, 32), kOpSlli, kOpSrli, kExcNone},
      {"slli 32/srli 31", slli(10, 10, 32), srli(10, 10, 31), kOpSlli, kOpSrli, kExcNone},
      {"slli/srli other rd", slli(10, 11, 32), srli(12, 10, 32), kOpSlli, kOpSrli, kExcNone},
      {"slli x0/srli x0", slli(0, 11, 32), srli(0, 0, 32), kOpSlli, kOpSrli, kExcNone},
      {"slli/srai", slli(10, 11, 32), i_type(0x13, 10, 5, 10, 0x400 | 32), kOpSlli, kOpSrai,
       kExcNone},
      {"illegal c.lui 0/addi", c_lui(5, 0), addi(5, 5, 1), kOpNone, kOpAddi, kExcIllegal},
  };
  for (const Apart& apart : aparts) {
    Memory memory;
    uint64_t end = memory.code(w, {apart.first, apart.second});
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w, unsigned((end - w) / 2 - 1), true, 0)});
    unsigned first_length = (apart.first & 3) == 3 ? 4 : 2;
    unsigned second_length = (apart.second & 3) == 3 ? 4 : 2;
    expect(apart.name, uops,
           {{w, first_length, 1, 0, apart.first_op, apart.first_exc, false, 0},
            {w + first_length, second_length, 1, 0, apart.second_op, kExcNone, false, 0}});
  }

  // Pair split by the block end, by a window and by a nop
  {
    Memory memory;
    memory.code(w, {lui(5, 1), addi(5, 5, 1)});
    Model model;
    expect("first of a pair ends a taken block", run(model, memory, {block_at(w, 1, true, 0)}),
           {{w, 4, 1, 0, kOpLui, 0, false, 0}});
    model.reset_stream();
    expect("second of a pair is partial", run(model, memory, {block_at(w, 2, true, 1)}),
           {{w, 4, 1, 0, kOpLui, 0, false, 1}, {w + 4, 4, 1, 0, kOpNone, kExcPartial, false, 1}});
  }
  {
    Memory memory;
    memory.fill(w, w + 28);
    memory.code(w + 28, {lui(5, 1), addi(5, 5, 1), kFiller});
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w + 28, 15, false, 0), block_at(w + 32, 2, true, 1)});
    expect("pair across a window", uops,
           {{w + 28, 4, 1, 0, kOpLui, 0, false, 0},
            {w + 32, 4, 1, 0, kOpAddi, 0, false, 1},
            {w + 36, 2, 1, 0, kOpAddi, 0, false, 1}});
  }
  {
    Memory memory;
    memory.code(w, {lui(5, 1), kCNop, addi(5, 5, 1)});
    Model model;
    expect("nop between a pair", run(model, memory, {block_at(w, 4, true, 0)}),
           {{w, 4, 1, 0, kOpLui, 0, false, 0}, {w + 6, 4, 2, 0, kOpAddi, 0, false, 0}});
  }
  {
    // A straddling lui never fuses with the addi after it
    Memory memory;
    memory.fill(w, w + 30);
    memory.code(w + 30, {lui(5, 7), addi(5, 5, 9)});
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w, 15, false, 4), block_at(w + 32, 2, true, 5)});
    std::vector<Want> want;
    for (unsigned i = 0; i < 15; ++i) want.push_back({w + 2 * i, 2, 1, 0, kOpAddi, 0, false, 4});
    want.push_back({w + 30, 4, 1, 0, kOpLui, 0, false, 5});
    want.push_back({w + 34, 4, 1, 0, kOpAddi, 0, false, 5});
    expect("straddling lui then addi", uops, want);
  }
  {
    // Pairing runs in program order: lui, addi, addi fuses the first two
    Memory memory;
    memory.code(w, {lui(5, 1), addi(5, 5, 1), addi(5, 5, 2)});
    Model model;
    expect("pairing in program order", run(model, memory, {block_at(w, 5, true, 0)}),
           {{w, 8, 2, kFuseLuiAddi, kOpLi, 0, false, 0}, {w + 8, 4, 1, 0, kOpAddi, 0, false, 0}});
  }
}

// NOP CASES
void nop_cases() {
  const uint64_t w = 0x20000;
  {
    // Nops before an add, before a pair and at the end of the block
    Memory memory;
    memory.code(w, {kCNop, kCNop, add(1, 2, 3), kNop, kCNop, lui(5, 1), addi(5, 5, 1), kCNop,
                    kCNop, kNop, kCNop});
    Model model;
    expect("nop runs", run(model, memory, {block_at(w, 15, false, 2)}),
           {{w + 4, 4, 3, 0, kOpAdd, 0, false, 2},
            {w + 14, 8, 4, kFuseLuiAddi, kOpLi, 0, false, 2},
            {w + 30, 2, 4, 0, kOpNop, 0, false, 2}});
  }
  {
    // Sixteen c.nop fill a window into one NOP of count 16
    Memory memory;
    for (unsigned i = 0; i < 16; ++i) memory.put(w + 2 * i, kCNop);
    Model model;
    std::vector<ModelUop> uops = run(model, memory, {block_at(w, 15, false, 0)});
    expect("full window of c.nop", uops, {{w + 30, 2, 16, 0, kOpNop, 0, false, 0}});
    if (uops.size() == 1) {
      ModelUop want;
      want.pc = w + 30;
      want.length = 2;
      want.count = 16;
      want.op = kOpNop;
      want.unit = kUnitAlu;
      expect_uop("NOP fields", uops[0], want);
    }
  }
  {
    // Nops before a dangling halfword end their own block
    Memory memory;
    memory.fill(w, w + 26);
    memory.code(w + 26, {kCNop, kCNop, lw(10, 11, 8), kFiller});
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w, 15, false, 0), block_at(w + 32, 1, true, 1)});
    std::vector<Want> want;
    for (unsigned i = 0; i < 13; ++i) want.push_back({w + 2 * i, 2, 1, 0, kOpAddi, 0, false, 0});
    want.push_back({w + 28, 2, 2, 0, kOpNop, 0, false, 0});
    want.push_back({w + 30, 4, 1, 0, kOpLw, 0, false, 1});
    want.push_back({w + 34, 2, 1, 0, kOpAddi, 0, false, 1});
    expect("nops before a straddler", uops, want);
  }
  {
    // A straddling nop is never eliminated
    Memory memory;
    memory.fill(w, w + 30);
    memory.code(w + 30, {kNop, add(1, 2, 3)});
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w, 15, false, 0), block_at(w + 32, 2, true, 1)});
    if (uops.size() != 17) {
      fail("straddling nop: expected 17 micro-ops, got " + std::to_string(uops.size()));
    } else {
      expect("straddling nop", {uops[15], uops[16]},
             {{w + 30, 4, 1, 0, kOpNop, 0, false, 1}, {w + 34, 4, 1, 0, kOpAdd, 0, false, 1}});
    }
  }
  {
    // Nops do not ride across blocks: a run before a taken end is its own NOP
    Memory memory;
    memory.code(w, {add(1, 2, 3), kCNop, kNop});
    memory.code(w + 64, {kCNop, add(4, 5, 6)});
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w, 4, true, 0), block_at(w + 64, 2, true, 1)});
    expect("nops at a taken end", uops,
           {{w, 4, 1, 0, kOpAdd, 0, false, 0},
            {w + 6, 4, 2, 0, kOpNop, 0, false, 0},
            {w + 66, 4, 2, 0, kOpAdd, 0, false, 1}});
  }
  {
    // Hints are not canonical nops
    Memory memory;
    memory.code(w, {addi(0, 0, 5), 0x0005, addi(0, 1, 0), c_li(0, 0), kCNop, 0x4505});
    Model model;
    std::vector<ModelUop> uops = run(model, memory, {block_at(w, 7, true, 0)});
    expect("hints", uops,
           {{w, 4, 1, 0, kOpAddi, 0, false, 0},
            {w + 4, 2, 1, 0, kOpAddi, 0, false, 0},
            {w + 6, 4, 1, 0, kOpAddi, 0, false, 0},
            {w + 10, 2, 1, 0, kOpAddi, 0, false, 0},
            {w + 14, 2, 2, 0, kOpAddi, 0, false, 0}});
    if (uops.size() == 5) {
      ModelUop hint;
      hint.pc = w;
      hint.length = 4;
      hint.count = 1;
      hint.op = kOpAddi;
      hint.unit = kUnitAlu;
      hint.rs1_file = kFileInt;
      hint.imm = 5;
      expect_uop("addi x0, x0, 5", uops[0], hint);
    }
  }
  {
    // Nops ride on exception micro-ops
    Memory memory;
    memory.code(w, {kCNop, kNop, 0x0000, kCNop, lw(1, 2, 0)});
    Model model;
    expect("nops before an illegal and a partial", run(model, memory, {block_at(w, 5, true, 0)}),
           {{w + 6, 2, 3, 0, kOpNone, kExcIllegal, false, 0},
            {w + 10, 4, 2, 0, kOpNone, kExcPartial, false, 0}});
  }
}

// BLOCK SHAPE CASES
void block_cases() {
  const uint64_t w = 0x30000;
  {
    // Straddler between two sequential blocks
    Memory memory;
    memory.fill(w, w + 30);
    memory.code(w + 30, {lw(10, 11, 8), kFiller, kFiller});
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w + 20, 15, false, 7), block_at(w + 32, 2, true, 8)});
    std::vector<Want> want;
    for (unsigned i = 10; i < 15; ++i) want.push_back({w + 2 * i, 2, 1, 0, kOpAddi, 0, false, 7});
    want.push_back({w + 30, 4, 1, 0, kOpLw, 0, false, 8});
    want.push_back({w + 34, 2, 1, 0, kOpAddi, 0, false, 8});
    want.push_back({w + 36, 2, 1, 0, kOpAddi, 0, false, 8});
    expect("straddler", uops, want);
  }
  {
    // Empty block [15..15] then its straddler
    Memory memory;
    memory.code(w + 30, {lw(10, 11, 8), kFiller});
    Model model;
    std::vector<ModelUop> uops = run(model, memory, {block_at(w + 30, 15, false, 1)});
    expect("empty block", uops, {});
    uops = run(model, memory, {block_at(w + 32, 1, true, 2)});
    expect("block after the empty block", uops,
           {{w + 30, 4, 1, 0, kOpLw, 0, false, 2}, {w + 34, 2, 1, 0, kOpAddi, 0, false, 2}});
  }
  {
    // A redirect drops the dangling halfword
    Memory memory;
    memory.code(w + 30, {lw(10, 11, 8), kFiller, kFiller});
    Model model;
    run(model, memory, {block_at(w + 30, 15, false, 1)});
    model.reset_stream();
    // The upper half of the lw (0x0085, rd 0 imm 1) decodes as c.addi x1, 1
    std::vector<ModelUop> uops = run(model, memory, {block_at(w + 32, 2, true, 2)});
    expect("carry dropped by a redirect", uops,
           {{w + 32, 2, 1, 0, kOpAddi, 0, false, 2},
            {w + 34, 2, 1, 0, kOpAddi, 0, false, 2},
            {w + 36, 2, 1, 0, kOpAddi, 0, false, 2}});
  }
  {
    // A taken block ends inside a 32-bit instruction
    Memory memory;
    memory.code(w, {kFiller, kFiller, lw(1, 2, 3)});
    memory.code(w + 30, {lw(4, 5, 6)});
    Model model;
    expect("partial in the middle", run(model, memory, {block_at(w, 2, true, 3)}),
           {{w, 2, 1, 0, kOpAddi, 0, false, 3}, {w + 2, 2, 1, 0, kOpAddi, 0, false, 3},
            {w + 4, 4, 1, 0, kOpNone, kExcPartial, false, 3}});
    model.reset_stream();
    expect("partial at halfword 15", run(model, memory, {block_at(w + 30, 15, true, 4)}),
           {{w + 30, 4, 1, 0, kOpNone, kExcPartial, false, 4}});
  }
  {
    // A taken block that ends exactly on a straddler's last halfword
    Memory memory;
    memory.fill(w, w + 30);
    memory.code(w + 30, {add(1, 2, 3)});
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w + 28, 15, false, 0), block_at(w + 32, 0, true, 1)});
    expect("straddler fills a one-halfword block", uops,
           {{w + 28, 2, 1, 0, kOpAddi, 0, false, 0}, {w + 30, 4, 1, 0, kOpAdd, 0, false, 1}});
  }
}

// FAULT CASES
void fault_cases() {
  const uint64_t w = 0x40000;
  Memory memory;
  memory.fill(w, w + 30);
  memory.code(w + 30, {lw(1, 2, 3), kFiller});
  memory.fill(w + 36, w + 96);
  {
    Model model;
    std::vector<ModelUop> uops = run(model, memory,
                                     {block_at(w + 6, 15, false, 1, kFaultPage),
                                      block_at(w + 32, 15, false, 2)});
    expect("page fault without carry", uops, {{w + 6, 2, 1, 0, kOpNone, kExcPageFault, false, 1}});
    model.reset_stream();
    uops = run(model, memory, {block_at(w + 64, 1, true, 3)});
    expect("delivery after a redirect", uops,
           {{w + 64, 2, 1, 0, kOpAddi, 0, false, 3}, {w + 66, 2, 1, 0, kOpAddi, 0, false, 3}});
  }
  {
    Model model;
    std::vector<ModelUop> uops =
        run(model, memory, {block_at(w + 28, 15, false, 1), block_at(w + 32, 15, false, 2, kFaultAccess)});
    expect("access fault with carry", uops,
           {{w + 28, 2, 1, 0, kOpAddi, 0, false, 1},
            {w + 30, 2, 1, 0, kOpNone, kExcAccessFault, true, 2}});
  }
  {
    Model model;
    ModelBlock second = block_at(w + 32, 4, true, 2);
    second.fill_error = true;
    std::vector<ModelUop> uops = run(model, memory, {block_at(w + 28, 15, false, 1), second});
    expect("fill error with carry", uops,
           {{w + 28, 2, 1, 0, kOpAddi, 0, false, 1},
            {w + 30, 2, 1, 0, kOpNone, kExcAccessFault, true, 2}});
  }
  {
    Model model;
    std::vector<ModelUop> uops = run(model, memory, {block_at(w + 30, 15, false, 5, kFaultPage)});
    expect("page fault on [15..15]", uops, {{w + 30, 2, 1, 0, kOpNone, kExcPageFault, false, 5}});
  }
  {
    // A taken block before the fault leaves no carry
    Model model;
    std::vector<ModelUop> uops = run(model, memory,
                                     {block_at(w + 28, 15, true, 1), block_at(w + 32, 3, true, 2, kFaultPage)});
    expect("fault after a taken block", uops,
           {{w + 28, 2, 1, 0, kOpAddi, 0, false, 1}, {w + 30, 4, 1, 0, kOpNone, kExcPartial, false, 1},
            {w + 32, 2, 1, 0, kOpNone, kExcPageFault, false, 2}});
  }
}

// BREAKPOINT CASES
void breakpoint_cases() {
  const uint64_t w = 0x50000;
  Memory memory;
  memory.code(w, {lui(5, 1), addi(5, 5, 2), kCNop, kCNop, add(1, 2, 3)});
  memory.fill(w + 16, w + 30);
  memory.code(w + 30, {lw(1, 2, 3), kFiller});
  memory.fill(w + 36, w + 64);

  auto with = [&](std::vector<std::pair<int, uint64_t>> armed, std::vector<ModelBlock> blocks) {
    Model model;
    for (auto& [index, address] : armed) model.set_breakpoint(index, true, address);
    return run(model, memory, blocks);
  };

  expect("breakpoint on the first of a pair", with({{0, w}}, {block_at(w, 3, true, 0)}),
         {{w, 4, 1, 0, kOpNone, kExcBreakpoint, false, 0},
          {w + 4, 4, 1, 0, kOpAddi, 0, false, 0}});
  expect("breakpoint on the second of a pair", with({{3, w + 4}}, {block_at(w, 3, true, 0)}),
         {{w, 4, 1, 0, kOpLui, 0, false, 0},
          {w + 4, 4, 1, 0, kOpNone, kExcBreakpoint, false, 0}});
  expect("breakpoint inside the first instruction", with({{1, w + 2}}, {block_at(w, 3, true, 0)}),
         {{w, 8, 2, kFuseLuiAddi, kOpLi, 0, false, 0}});
  expect("two breakpoints on one address", with({{0, w + 4}, {2, w + 4}}, {block_at(w, 3, true, 0)}),
         {{w, 4, 1, 0, kOpLui, 0, false, 0},
          {w + 4, 4, 1, 0, kOpNone, kExcBreakpoint, false, 0}});
  expect("breakpoint on a nop", with({{0, w + 10}}, {block_at(w, 7, true, 0)}),
         {{w, 8, 2, kFuseLuiAddi, kOpLi, 0, false, 0},
          {w + 10, 2, 2, 0, kOpNone, kExcBreakpoint, false, 0},
          {w + 12, 4, 1, 0, kOpAdd, 0, false, 0}});
  expect("breakpoint with bit 0 set", with({{0, w + 5}}, {block_at(w, 3, true, 0)}),
         {{w, 4, 1, 0, kOpLui, 0, false, 0},
          {w + 4, 4, 1, 0, kOpNone, kExcBreakpoint, false, 0}});
  {
    std::vector<ModelUop> uops =
        with({{1, w + 30}}, {block_at(w + 28, 15, false, 0), block_at(w + 32, 1, true, 1)});
    expect("breakpoint on a straddler", uops,
           {{w + 28, 2, 1, 0, kOpAddi, 0, false, 0},
            {w + 30, 4, 1, 0, kOpNone, kExcBreakpoint, false, 1},
            {w + 34, 2, 1, 0, kOpAddi, 0, false, 1}});
  }
  {
    Model model;
    model.set_breakpoint(0, true, w);
    model.set_breakpoint(0, false, w);
    expect("disarmed breakpoint", run(model, memory, {block_at(w, 3, true, 0)}),
           {{w, 8, 2, kFuseLuiAddi, kOpLi, 0, false, 0}});
  }
}

// ILLEGAL AND DECODE CASES
void decode_cases() {
  struct Case {
    const char* name;
    uint32_t raw;
    unsigned op, exc;
  };
  const std::vector<Case> cases = {
      {"all-zero halfword", 0x0000, kOpNone, kExcIllegal},
      {"c.addi16sp 0", 0x6101, kOpNone, kExcIllegal},
      {"c.lui 0", 0x6281, kOpNone, kExcIllegal},
      {"c.lwsp x0", 0x4002, kOpNone, kExcIllegal},
      {"c.ldsp x0", 0x6002, kOpNone, kExcIllegal},
      {"c.jr x0", 0x8002, kOpNone, kExcIllegal},
      {"c.addiw x0", 0x2001, kOpNone, kExcIllegal},
      {"quadrant 0 funct3 4", 0x8000, kOpNone, kExcIllegal},
      {"c.subw reserved", 0x9c41, kOpNone, kExcIllegal},
      {"slliw shamt[5]", 0x0201109b, kOpNone, kExcIllegal},
      {"srliw shamt[5]", 0x0201509b, kOpNone, kExcIllegal},
      {"fadd.s rm 5", 0x003150d3, kOpNone, kExcIllegal},
      {"fadd.s rm 6", 0x003160d3, kOpNone, kExcIllegal},
      {"fmadd.d rm 5", 0x2231d0c3, kOpNone, kExcIllegal},
      {"all ones", 0xffffffff, kOpNone, kExcIllegal},
      {"fadd.h", 0x043170d3, kOpNone, kExcIllegal},
      {"lr.w rs2", 0x1421a0af, kOpNone, kExcIllegal},
      {"uret", 0x00200073, kOpNone, kExcIllegal},
      {"slli shamt 63", 0x03f11093, kOpSlli, kExcNone},
      {"c.srli 0 hint", 0x8001, kOpSrli, kExcNone},
      {"fadd.s dyn", 0x003170d3, kOpFaddS, kExcNone},
      {"c.slli x0 hint", 0x1002, kOpSlli, kExcNone},
      {"c.mv x0 hint", 0x800a, kOpAdd, kExcNone},
  };
  for (const Case& c : cases) {
    ModelUop uop = Model::decode_one(c.raw, 0x1000);
    unsigned length = (c.raw & 3) == 3 ? 4 : 2;
    bool good = uop.op == c.op && uop.exc == c.exc && uop.length == length && uop.count == 1;
    if (good && c.exc == kExcIllegal) good = uop.imm == c.raw && uop.unit == kUnitNone;
    if (!good) fail(std::string(c.name) + ": got " + uop.str());
  }

  // One instruction of every unit class and every operand rule
  auto full = [](uint32_t raw, unsigned op, unsigned unit, unsigned rd, unsigned rd_file,
                 unsigned rs1, unsigned rs1_file, unsigned rs2, unsigned rs2_file, unsigned rs3,
                 unsigned rs3_file, uint32_t imm) {
    ModelUop uop;
    uop.pc = 0x2000;
    uop.length = (raw & 3) == 3 ? 4 : 2;
    uop.count = 1;
    uop.op = op;
    uop.unit = unit;
    uop.rd = rd;
    uop.rd_file = rd_file;
    uop.rs1 = rs1;
    uop.rs1_file = rs1_file;
    uop.rs2 = rs2;
    uop.rs2_file = rs2_file;
    uop.rs3 = rs3;
    uop.rs3_file = rs3_file;
    uop.imm = imm;
    expect_uop(std::string("decode ") + model_op_name(op), Model::decode_one(raw, 0x2000), uop);
  };
  const unsigned N = kFileNone, X = kFileInt, F = kFileFp;
  full(add(1, 0, 3), kOpAdd, kUnitAlu, 1, X, 0, X, 3, X, 0, N, 0);
  full(add(0, 4, 5), kOpAdd, kUnitAlu, 0, N, 4, X, 5, X, 0, N, 0);
  full(0xfe208ce3, kOpBeq, kUnitBranch, 0, N, 1, X, 2, X, 0, N, 0xfffffff8);
  full(0x010000ef, kOpJal, kUnitJump, 1, X, 0, N, 0, N, 0, N, 16);
  full(0x02c5c533, kOpDiv, kUnitDiv, 10, X, 11, X, 12, X, 0, N, 0);
  full(0x02c58533, kOpMul, kUnitMul, 10, X, 11, X, 12, X, 0, N, 0);
  full(0xff813083, kOpLd, kUnitLoad, 1, X, 2, X, 0, N, 0, N, 0xfffffff8);
  full(0x00113823, kOpSd, kUnitStore, 0, N, 2, X, 1, X, 0, N, 16);
  full(0x0e21a0af, kOpAmoswapW, kUnitAmo, 1, X, 3, X, 2, X, 0, N, 3);
  full(0x1401b0af, kOpLrD, kUnitAmo, 1, X, 3, X, 0, N, 0, N, 2);
  full(0x223140c3, kOpFmaddD, kUnitFpu, 1, F, 2, F, 3, F, 4, F, 4);
  full(0x1a3170d3, kOpFdivD, kUnitFdiv, 1, F, 2, F, 3, F, 0, N, 7);
  full(0x00813087, kOpFld, kUnitLoad, 1, F, 2, X, 0, N, 0, N, 8);
  full(0x00f12427, kOpFsw, kUnitStore, 0, N, 2, X, 15, F, 0, N, 8);
  full(0xc0011053, kOpFcvtWS, kUnitFpu, 0, N, 2, F, 0, N, 0, N, 1);
  full(0x801110f3, kOpCsrrw, kUnitCsr, 1, X, 2, X, 0, N, 0, N, 0x801);
  full(0x3402e0f3, kOpCsrrsi, kUnitCsr, 1, X, 5, N, 0, N, 0, N, 0x340);
  full(0x0f50000f, kOpFence, kUnitSystem, 0, N, 0, N, 0, N, 0, N, 0x0f5);
  full(0x8330000f, kOpFence, kUnitSystem, 0, N, 0, N, 0, N, 0, N, 0x833);
  full(0x0000100f, kOpFenceI, kUnitSystem, 0, N, 0, N, 0, N, 0, N, 0);
  full(0x12208073, kOpSfenceVma, kUnitSystem, 0, N, 1, X, 2, X, 0, N, 0);
  full(0x00000073, kOpEcall, kUnitSystem, 0, N, 0, N, 0, N, 0, N, 0);
  full(0x03f11093, kOpSlli, kUnitAlu, 1, X, 2, X, 0, N, 0, N, 63);
  full(0x4070d093, kOpSrai, kUnitAlu, 1, X, 1, X, 0, N, 0, N, 7);
  full(0xfffff0b7, kOpLui, kUnitAlu, 1, X, 0, N, 0, N, 0, N, 0xfffff000);
  full(0xe0010053, kOpFmvXW, kUnitFpu, 0, N, 2, F, 0, N, 0, N, 0);
  full(0xf0010053, kOpFmvWX, kUnitFpu, 0, F, 2, X, 0, N, 0, N, 0);
  // Compressed forms after expansion
  full(0x1000, kOpAddi, kUnitAlu, 8, X, 2, X, 0, N, 0, N, 32);        // c.addi4spn
  full(0x8082, kOpJalr, kUnitJump, 0, N, 1, X, 0, N, 0, N, 0);        // c.jr ra
  full(0x9282, kOpJalr, kUnitJump, 1, X, 5, X, 0, N, 0, N, 0);        // c.jalr t0
  full(0x852e, kOpAdd, kUnitAlu, 10, X, 0, X, 11, X, 0, N, 0);        // c.mv a0, a1
  full(0xdc75, kOpBeq, kUnitBranch, 0, N, 8, X, 0, X, 0, N, 0xfffffffc);  // c.beqz
  full(0xa822, kOpFsd, kUnitStore, 0, N, 2, X, 8, F, 0, N, 16);       // c.fsdsp
  full(0x9002, kOpEbreak, kUnitSystem, 0, N, 0, N, 0, N, 0, N, 0);    // c.ebreak
  full(0x7139, kOpAddi, kUnitAlu, 2, X, 2, X, 0, N, 0, N, 0xffffffc0);  // c.addi16sp -64
}

// DECODE SWEEP AGAINST THE DISASSEMBLER
struct Tools {
  std::string as = "riscv64-unknown-elf-as";
  std::string objdump = "riscv64-unknown-elf-objdump";
  std::string work = "build/model";
};

bool run_command(const std::string& command) {
  int status = std::system(command.c_str());
  if (status != 0) {
    fail("command failed: " + command);
    return false;
  }
  return true;
}

struct Line {
  uint64_t address;
  uint32_t raw;
  std::string mnemonic;
  std::vector<std::string> operands;
};

std::vector<Line> disassemble(const Tools& tools, const std::string& name,
                              const std::string& source) {
  std::vector<Line> lines;
  std::string stem = tools.work + "/" + name;
  {
    std::ofstream file(stem + ".S");
    file << source;
  }
  if (!run_command(tools.as + " -march=rv64gc -o " + stem + ".o " + stem + ".S")) return lines;
  if (!run_command(tools.objdump + " -d -M no-aliases,numeric " + stem + ".o > " + stem + ".dis"))
    return lines;

  std::ifstream dis(stem + ".dis");
  std::string text;
  while (std::getline(dis, text)) {
    unsigned long long address = 0;
    char hex[32] = {};
    int used = 0;
    if (std::sscanf(text.c_str(), " %llx: %31s %n", &address, hex, &used) != 2) continue;
    if (text.find(':') == std::string::npos || text.find('<') < text.find(':')) continue;
    Line line;
    line.address = address;
    line.raw = uint32_t(std::strtoul(hex, nullptr, 16));
    std::istringstream rest(text.substr(used));
    rest >> line.mnemonic;
    std::string operands;
    std::getline(rest, operands);
    // Drop the symbol after a branch target
    size_t symbol = operands.find('<');
    if (symbol != std::string::npos) operands.erase(symbol);
    std::string token;
    std::istringstream split(operands);
    while (std::getline(split, token, ',')) {
      token.erase(std::remove_if(token.begin(), token.end(), ::isspace), token.end());
      if (!token.empty()) line.operands.push_back(token);
    }
    if (!line.mnemonic.empty()) lines.push_back(line);
  }
  return lines;
}

// Operand parsing
bool register_of(const std::string& text, unsigned& number, unsigned& file) {
  if (text.size() < 2 || (text[0] != 'x' && text[0] != 'f') || !std::isdigit(text[1]))
    return false;
  number = unsigned(std::stoul(text.substr(1)));
  file = text[0] == 'x' ? kFileInt : kFileFp;
  return true;
}

int64_t number_of(const std::string& text) { return std::stoll(text, nullptr, 0); }

// "imm(xN)" or "(xN)"
void memory_of(const std::string& text, int64_t& offset, unsigned& base) {
  size_t open = text.find('(');
  offset = open == 0 ? 0 : number_of(text.substr(0, open));
  unsigned file = 0;
  register_of(text.substr(open + 1, text.size() - open - 2), base, file);
}

unsigned rounding_of(const std::string& text) {
  static const char* const names[8] = {"rne", "rtz", "rdn", "rup", "rmm", "", "", "dyn"};
  for (unsigned i = 0; i < 8; ++i)
    if (text == names[i]) return i;
  return 5;  // "unknown"
}

unsigned fence_set(const std::string& text) {
  unsigned set = 0;
  if (text == "unknown" || text == "0") return 0;
  for (char c : text) {
    if (c == 'i') set |= 8;
    if (c == 'o') set |= 4;
    if (c == 'r') set |= 2;
    if (c == 'w') set |= 1;
  }
  return set;
}

struct Expected {
  bool illegal = false;
  ModelUop uop;
};

std::string upper_name(std::string mnemonic) {
  for (char& c : mnemonic) c = c == '.' ? '_' : char(std::toupper(c));
  return mnemonic;
}

unsigned op_by_name(const std::string& name) {
  for (unsigned op = 0; op < kOpCount; ++op)
    if (name == model_op_name(op)) return op;
  return kOpCount;
}

// Fills the operands of a 32-bit form from the disassembly.
bool operands_32(const Line& line, unsigned op, ModelUop& uop, std::string& why) {
  const std::vector<std::string>& o = line.operands;
  auto reg = [&](size_t index, unsigned& number, unsigned& file) {
    if (index >= o.size() || !register_of(o[index], number, file)) {
      why = "register operand expected";
      return false;
    }
    return true;
  };
  auto dest = [&](size_t index) {
    if (!reg(index, uop.rd, uop.rd_file)) return false;
    if (uop.rd_file == kFileInt && uop.rd == 0) uop.rd_file = kFileNone;
    return true;
  };
  auto target = [&](size_t index) {
    uint64_t address = std::stoull(o.at(index), nullptr, 16);
    return uint32_t(address - line.address);
  };
  std::string name = model_op_name(op);
  bool has_rounding = false;
  uint32_t default_rounding = 7;

  if (op == kOpLui || op == kOpAuipc) {
    if (!dest(0)) return false;
    uop.imm = uint32_t(number_of(o.at(1))) << 12;
  } else if (op == kOpJal) {
    if (!dest(0)) return false;
    uop.imm = target(1);
  } else if (op == kOpJalr || (op >= kOpLb && op <= kOpLwu) || op == kOpFlw || op == kOpFld) {
    if (!dest(0)) return false;
    int64_t offset = 0;
    memory_of(o.at(1), offset, uop.rs1);
    uop.rs1_file = kFileInt;
    uop.imm = uint32_t(offset);
  } else if (op >= kOpBeq && op <= kOpBgeu) {
    if (!reg(0, uop.rs1, uop.rs1_file) || !reg(1, uop.rs2, uop.rs2_file)) return false;
    uop.imm = target(2);
  } else if ((op >= kOpSb && op <= kOpSd) || op == kOpFsw || op == kOpFsd) {
    if (!reg(0, uop.rs2, uop.rs2_file)) return false;
    int64_t offset = 0;
    memory_of(o.at(1), offset, uop.rs1);
    uop.rs1_file = kFileInt;
    uop.imm = uint32_t(offset);
  } else if ((op >= kOpAddi && op <= kOpSrai) || (op >= kOpAddiw && op <= kOpSraiw)) {
    if (!dest(0) || !reg(1, uop.rs1, uop.rs1_file)) return false;
    uop.imm = uint32_t(number_of(o.at(2)));
  } else if ((op >= kOpAdd && op <= kOpAnd) || (op >= kOpAddw && op <= kOpSraw) ||
             (op >= kOpMul && op <= kOpRemuw)) {
    if (!dest(0) || !reg(1, uop.rs1, uop.rs1_file) || !reg(2, uop.rs2, uop.rs2_file))
      return false;
  } else if (op == kOpFence) {
    if (line.mnemonic == "fence.tso") {
      uop.imm = 0x833;
    } else {
      uop.imm = fence_set(o.at(0)) << 4 | fence_set(o.at(1));
    }
  } else if (op >= kOpCsrrw && op <= kOpCsrrci) {
    if (!dest(0)) return false;
    // A named CSR is taken from the encoding; the disassembler has the map
    const std::string& csr = o.at(1);
    uop.imm = std::isdigit(csr[0]) ? uint32_t(number_of(csr)) : line.raw >> 20;
    if (op >= kOpCsrrwi) {
      uop.rs1 = unsigned(number_of(o.at(2)));
      uop.rs1_file = kFileNone;
    } else if (!reg(2, uop.rs1, uop.rs1_file)) {
      return false;
    }
  } else if (op >= kOpLrW && op <= kOpAmomaxuD) {
    if (!dest(0)) return false;
    int64_t offset = 0;
    if (op == kOpLrW || op == kOpLrD) {
      memory_of(o.at(1), offset, uop.rs1);
    } else {
      if (!reg(1, uop.rs2, uop.rs2_file)) return false;
      memory_of(o.at(2), offset, uop.rs1);
    }
    uop.rs1_file = kFileInt;
    unsigned ordering = 0;
    if (line.mnemonic.find(".aq") != std::string::npos) ordering |= 2;
    if (line.mnemonic.find("rl") != std::string::npos) ordering |= 1;
    uop.imm = ordering;
  } else if (op == kOpSfenceVma) {
    uop.rs1_file = uop.rs2_file = kFileInt;
    if (o.size() > 0 && !reg(0, uop.rs1, uop.rs1_file)) return false;
    if (o.size() > 1 && !reg(1, uop.rs2, uop.rs2_file)) return false;
  } else if (op >= kOpFmaddS && op <= kOpFmvDX) {
    // Floating point: registers in order, then an optional rounding mode
    size_t registers = 0;
    unsigned* numbers[4] = {&uop.rd, &uop.rs1, &uop.rs2, &uop.rs3};
    unsigned* files[4] = {&uop.rd_file, &uop.rs1_file, &uop.rs2_file, &uop.rs3_file};
    while (registers < o.size() && registers < 4 &&
           register_of(o[registers], *numbers[registers], *files[registers]))
      ++registers;
    if (uop.rd_file == kFileInt && uop.rd == 0) uop.rd_file = kFileNone;
    has_rounding = name.find("FMADD") == 0 || name.find("FMSUB") == 0 ||
                   name.find("FNM") == 0 || name.find("FADD") == 0 || name.find("FSUB") == 0 ||
                   name.find("FMUL") == 0 || name.find("FDIV") == 0 ||
                   name.find("FSQRT") == 0 || name.find("FCVT") == 0;
    // These three are decoded by the disassembler only with rm 0
    if (op == kOpFcvtDS || op == kOpFcvtDW || op == kOpFcvtDWu) default_rounding = 0;
    if (has_rounding) {
      uop.imm = registers < o.size() ? rounding_of(o[registers]) : default_rounding;
      if (uop.imm == 5) {
        why = "reserved rounding mode";
        return false;
      }
    }
  } else if (op == kOpEcall || op == kOpEbreak || op == kOpSret || op == kOpMret ||
             op == kOpWfi || op == kOpFenceI) {
    // no operands
  } else {
    why = "no operand rule";
    return false;
  }
  return true;
}

// Compressed forms, expanded by hand from the operands the disassembler prints.
bool operands_16(const Line& line, unsigned& op, ModelUop& uop, std::string& why) {
  const std::string& m = line.mnemonic;
  const std::vector<std::string>& o = line.operands;
  unsigned file = 0;
  auto reg = [&](size_t index, unsigned& number, unsigned& which) {
    return index < o.size() && register_of(o[index], number, which);
  };
  auto int_dest = [&](unsigned number) {
    uop.rd = number;
    uop.rd_file = number == 0 ? kFileNone : kFileInt;
  };
  auto source1 = [&](unsigned number) {
    uop.rs1 = number;
    uop.rs1_file = kFileInt;
  };
  auto source2 = [&](unsigned number) {
    uop.rs2 = number;
    uop.rs2_file = kFileInt;
  };
  unsigned a = 0, b = 0;
  int64_t offset = 0;

  static const std::map<std::string, unsigned> loads = {
      {"c.lw", kOpLw}, {"c.ld", kOpLd}, {"c.fld", kOpFld}, {"c.lwsp", kOpLw},
      {"c.ldsp", kOpLd}, {"c.fldsp", kOpFld}};
  static const std::map<std::string, unsigned> stores = {
      {"c.sw", kOpSw}, {"c.sd", kOpSd}, {"c.fsd", kOpFsd}, {"c.swsp", kOpSw},
      {"c.sdsp", kOpSd}, {"c.fsdsp", kOpFsd}};
  static const std::map<std::string, unsigned> register_ops = {
      {"c.sub", kOpSub}, {"c.xor", kOpXor}, {"c.or", kOpOr},
      {"c.and", kOpAnd}, {"c.subw", kOpSubw}, {"c.addw", kOpAddw}};

  if (loads.count(m)) {
    op = loads.at(m);
    reg(0, uop.rd, uop.rd_file);
    if (uop.rd_file == kFileInt && uop.rd == 0) uop.rd_file = kFileNone;
    memory_of(o.at(1), offset, a);
    source1(a);
    uop.imm = uint32_t(offset);
  } else if (stores.count(m)) {
    op = stores.at(m);
    reg(0, uop.rs2, uop.rs2_file);
    memory_of(o.at(1), offset, a);
    source1(a);
    uop.imm = uint32_t(offset);
  } else if (register_ops.count(m)) {
    op = register_ops.at(m);
    reg(0, a, file);
    reg(1, b, file);
    int_dest(a);
    source1(a);
    source2(b);
  } else if (m == "c.addi4spn") {
    op = kOpAddi;
    reg(0, a, file);
    int_dest(a);
    source1(2);
    uop.imm = uint32_t(number_of(o.at(2)));
  } else if (m == "c.nop") {
    op = kOpAddi;
    source1(0);
    uop.imm = o.empty() ? 0 : uint32_t(number_of(o.at(0)));
  } else if (m == "c.addi" || m == "c.addiw" || m == "c.andi" || m == "c.addi16sp") {
    op = m == "c.addiw" ? kOpAddiw : m == "c.andi" ? kOpAndi : kOpAddi;
    reg(0, a, file);
    int_dest(a);
    source1(a);
    uop.imm = uint32_t(number_of(o.at(1)));
  } else if (m == "c.li") {
    op = kOpAddi;
    reg(0, a, file);
    int_dest(a);
    source1(0);
    uop.imm = uint32_t(number_of(o.at(1)));
  } else if (m == "c.lui") {
    op = kOpLui;
    reg(0, a, file);
    int_dest(a);
    uop.imm = uint32_t(number_of(o.at(1))) << 12;
  } else if (m == "c.srli" || m == "c.srai" || m == "c.slli" || m == "c.srli64" ||
             m == "c.srai64" || m == "c.slli64") {
    op = m.find("srl") != std::string::npos ? kOpSrli
         : m.find("sra") != std::string::npos ? kOpSrai
                                              : kOpSlli;
    reg(0, a, file);
    int_dest(a);
    source1(a);
    uop.imm = o.size() > 1 ? uint32_t(number_of(o.at(1))) : 0;
  } else if (m == "c.j") {
    op = kOpJal;
    uop.imm = uint32_t(std::stoull(o.at(0), nullptr, 16) - line.address);
  } else if (m == "c.beqz" || m == "c.bnez") {
    op = m == "c.beqz" ? kOpBeq : kOpBne;
    reg(0, a, file);
    source1(a);
    source2(0);
    uop.imm = uint32_t(std::stoull(o.at(1), nullptr, 16) - line.address);
  } else if (m == "c.jr" || m == "c.jalr") {
    op = kOpJalr;
    reg(0, a, file);
    int_dest(m == "c.jalr" ? 1 : 0);
    source1(a);
  } else if (m == "c.mv" || m == "c.add") {
    op = kOpAdd;
    reg(0, a, file);
    reg(1, b, file);
    int_dest(a);
    source1(m == "c.mv" ? 0 : a);
    source2(b);
  } else if (m == "c.ebreak") {
    op = kOpEbreak;
  } else {
    why = "unknown compressed form " + m;
    return false;
  }
  return true;
}

// Encodings that the disassembler reads differently from the model, each with
// the reason the model's reading stands.
const char* known_difference(const Line& line, bool disassembler_illegal, bool model_illegal) {
  const std::string& m = line.mnemonic;
  uint32_t raw = line.raw;
  if (!disassembler_illegal && model_illegal) {
    if (m == "uret") return "uret is not in the privileged architecture";
    if (m == "dret") return "dret belongs to debug mode, not RV64GC";
    if (m == "c.addi16sp" && (raw & 0x107c) == 0) return "c.addi16sp with zero is reserved";
    if (m == "c.lui" && (raw & 0x107c) == 0) return "c.lui with zero is reserved";
    return nullptr;
  }
  if (disassembler_illegal && !model_illegal) {
    unsigned opcode = raw & 0x7f;
    unsigned funct3 = (raw >> 12) & 7;
    unsigned funct7 = raw >> 25;
    if (opcode == 0x0f && funct3 == 1) return "fence.i ignores its reserved fields";
    if (opcode == 0x0f && funct3 == 0) return "fence ignores its reserved fields and fm values";
    if (opcode == 0x53 && (funct7 == 0x21 || funct7 == 0x69) && funct3 != 0)
      return "fcvt.d.s and fcvt.d.w[u] carry a rounding mode field";
  }
  return nullptr;
}

struct SweepStats {
  size_t checked = 0, illegal = 0;
  std::map<std::string, size_t> differences;
  std::set<unsigned> ops;
};

void compare(const Line& line, SweepStats& stats) {
  unsigned length = (line.raw & 3) == 3 ? 4 : 2;
  ModelUop got = Model::decode_one(line.raw, line.address);
  bool model_illegal = got.exc == kExcIllegal;
  bool disassembler_illegal = line.mnemonic == ".insn" || line.mnemonic == "c.unimp" ||
                              line.mnemonic == ".word" || line.mnemonic == ".short";

  ModelUop want;
  want.pc = line.address;
  want.length = length;
  want.count = 1;
  std::string why;
  unsigned op = kOpCount;

  if (!disassembler_illegal) {
    if (line.mnemonic == "unimp") {
      // csrrw x0, cycle, x0 is printed under its alias
      op = kOpCsrrw;
      want.rs1_file = kFileInt;
      want.imm = 0xc00;
    } else if (length == 2) {
      if (!operands_16(line, op, want, why)) op = kOpCount;
    } else {
      std::string name = line.mnemonic;
      if (name.compare(0, 2, "lr") == 0 || name.compare(0, 2, "sc") == 0 ||
          name.compare(0, 3, "amo") == 0) {
        size_t suffix = name.find(".aq");
        if (suffix == std::string::npos) suffix = name.find(".rl");
        if (suffix != std::string::npos) name.erase(suffix);
      }
      if (name == "fence.tso") name = "fence";
      op = op_by_name(upper_name(name));
      if (op != kOpCount && !operands_32(line, op, want, why)) {
        if (why == "reserved rounding mode") disassembler_illegal = true;
        else op = kOpCount;
      }
    }
    if (!disassembler_illegal && op == kOpCount) {
      char text[200];
      std::snprintf(text, sizeof text, "sweep cannot read %08x '%s': %s", line.raw,
                    line.mnemonic.c_str(), why.c_str());
      fail(text);
      return;
    }
  }

  ++stats.checked;
  if (disassembler_illegal != model_illegal) {
    const char* reason = known_difference(line, disassembler_illegal, model_illegal);
    if (reason) {
      ++stats.differences[reason];
      return;
    }
    char text[200];
    std::snprintf(text, sizeof text, "sweep %08x '%s': disassembler %s, model %s", line.raw,
                  line.mnemonic.c_str(), disassembler_illegal ? "illegal" : "legal",
                  got.str().c_str());
    fail(text);
    return;
  }
  if (model_illegal) {
    ++stats.illegal;
    if (got.imm != line.raw || got.length != length)
      fail("sweep illegal " + got.str() + " does not hold its raw bits");
    return;
  }
  want.op = op;
  want.unit = model_op_unit(op);
  stats.ops.insert(op);
  if (got != want) {
    char text[400];
    std::snprintf(text, sizeof text, "sweep %08x '%s':\n    want %s\n    got  %s", line.raw,
                  line.mnemonic.c_str(), want.str().c_str(), got.str().c_str());
    fail(text);
  }
}

// Assembler templates: R any x, N nonzero x, P x8-x15, F any f, Q f8-f15, I simm12,
// H shamt6, W shamt5, U imm20, C csr, K uimm5, M rounding suffix, A ordering suffix,
// B branch offset, J jal offset.
const char* const kForms32[] = {
    "lui R,U", "auipc R,U", "jal R,.+J", "jalr R,I(R)",
    "beq R,R,.+B", "bne R,R,.+B", "blt R,R,.+B", "bge R,R,.+B", "bltu R,R,.+B", "bgeu R,R,.+B",
    "lb R,I(R)", "lh R,I(R)", "lw R,I(R)", "ld R,I(R)", "lbu R,I(R)", "lhu R,I(R)", "lwu R,I(R)",
    "sb R,I(R)", "sh R,I(R)", "sw R,I(R)", "sd R,I(R)",
    "addi R,R,I", "slti R,R,I", "sltiu R,R,I", "xori R,R,I", "ori R,R,I", "andi R,R,I",
    "slli R,R,H", "srli R,R,H", "srai R,R,H",
    "add R,R,R", "sub R,R,R", "sll R,R,R", "slt R,R,R", "sltu R,R,R", "xor R,R,R",
    "srl R,R,R", "sra R,R,R", "or R,R,R", "and R,R,R",
    "addiw R,R,I", "slliw R,R,W", "srliw R,R,W", "sraiw R,R,W",
    "addw R,R,R", "subw R,R,R", "sllw R,R,R", "srlw R,R,R", "sraw R,R,R",
    "fence iorw,iorw", "fence r,rw", "fence ow,i", "fence.tso", "fence.i", "ecall", "ebreak",
    "csrrw R,C,R", "csrrs R,C,R", "csrrc R,C,R", "csrrwi R,C,K", "csrrsi R,C,K", "csrrci R,C,K",
    "mul R,R,R", "mulh R,R,R", "mulhsu R,R,R", "mulhu R,R,R", "div R,R,R", "divu R,R,R",
    "rem R,R,R", "remu R,R,R", "mulw R,R,R", "divw R,R,R", "divuw R,R,R", "remw R,R,R",
    "remuw R,R,R",
    "lr.wA R,(R)", "sc.wA R,R,(R)", "amoswap.wA R,R,(R)", "amoadd.wA R,R,(R)",
    "amoxor.wA R,R,(R)", "amoand.wA R,R,(R)", "amoor.wA R,R,(R)", "amomin.wA R,R,(R)",
    "amomax.wA R,R,(R)", "amominu.wA R,R,(R)", "amomaxu.wA R,R,(R)",
    "lr.dA R,(R)", "sc.dA R,R,(R)", "amoswap.dA R,R,(R)", "amoadd.dA R,R,(R)",
    "amoxor.dA R,R,(R)", "amoand.dA R,R,(R)", "amoor.dA R,R,(R)", "amomin.dA R,R,(R)",
    "amomax.dA R,R,(R)", "amominu.dA R,R,(R)", "amomaxu.dA R,R,(R)",
    "flw F,I(R)", "fsw F,I(R)", "fmadd.s F,F,F,FM", "fmsub.s F,F,F,FM", "fnmsub.s F,F,F,FM",
    "fnmadd.s F,F,F,FM", "fadd.s F,F,FM", "fsub.s F,F,FM", "fmul.s F,F,FM", "fdiv.s F,F,FM",
    "fsqrt.s F,FM", "fsgnj.s F,F,F", "fsgnjn.s F,F,F", "fsgnjx.s F,F,F", "fmin.s F,F,F",
    "fmax.s F,F,F", "fcvt.w.s R,FM", "fcvt.wu.s R,FM", "fmv.x.w R,F", "feq.s R,F,F",
    "flt.s R,F,F", "fle.s R,F,F", "fclass.s R,F", "fcvt.s.w F,RM", "fcvt.s.wu F,RM",
    "fmv.w.x F,R", "fcvt.l.s R,FM", "fcvt.lu.s R,FM", "fcvt.s.l F,RM", "fcvt.s.lu F,RM",
    "fld F,I(R)", "fsd F,I(R)", "fmadd.d F,F,F,FM", "fmsub.d F,F,F,FM", "fnmsub.d F,F,F,FM",
    "fnmadd.d F,F,F,FM", "fadd.d F,F,FM", "fsub.d F,F,FM", "fmul.d F,F,FM", "fdiv.d F,F,FM",
    "fsqrt.d F,FM", "fsgnj.d F,F,F", "fsgnjn.d F,F,F", "fsgnjx.d F,F,F", "fmin.d F,F,F",
    "fmax.d F,F,F", "fcvt.s.d F,FM", "fcvt.d.s F,F", "feq.d R,F,F", "flt.d R,F,F",
    "fle.d R,F,F", "fclass.d R,F", "fcvt.w.d R,FM", "fcvt.wu.d R,FM", "fcvt.d.w F,R",
    "fcvt.d.wu F,R", "fcvt.l.d R,FM", "fcvt.lu.d R,FM", "fcvt.d.l F,RM", "fcvt.d.lu F,RM",
    "fmv.x.d R,F", "fmv.d.x F,R",
    "sret", "mret", "wfi", "sfence.vma R,R",
};

// Compressed templates: Z nonzero simm6, S nonzero shamt6, 4 addi4spn, 16 addi16sp,
// L c.lui value, D/E/G/V offsets of c.ld, c.lw, c.ldsp, c.lwsp.
const char* const kForms16[] = {
    "c.addi4spn P,x2,4", "c.fld Q,D(P)", "c.lw P,E(P)", "c.ld P,D(P)", "c.fsd Q,D(P)",
    "c.sw P,E(P)", "c.sd P,D(P)", "c.nop", "c.addi N,Z", "c.addiw N,Z", "c.li R,Z",
    "c.addi16sp x2,16", "c.lui T,L", "c.srli P,S", "c.srai P,S", "c.andi P,Z", "c.sub P,P",
    "c.xor P,P", "c.or P,P", "c.and P,P", "c.subw P,P", "c.addw P,P", "c.j .+B", "c.beqz P,.+B",
    "c.bnez P,.+B", "c.slli N,S", "c.fldsp F,G(x2)", "c.lwsp N,V(x2)", "c.ldsp N,G(x2)",
    "c.jr N", "c.mv N,N", "c.ebreak", "c.jalr N", "c.add N,N", "c.fsdsp F,G(x2)",
    "c.swsp R,V(x2)", "c.sdsp R,G(x2)",
};

std::string instantiate(const char* form, std::mt19937& random, bool compressed) {
  auto pick = [&](int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(random);
  };
  std::string out;
  for (const char* c = form; *c; ++c) {
    char t = *c;
    // Digits and suffix letters of mnemonics pass through
    bool in_mnemonic = out.find(' ') == std::string::npos && !(t == 'A' || t == 'M');
    if (in_mnemonic && !(t == ' ')) {
      out += t;
      continue;
    }
    switch (t) {
      case 'R': out += "x" + std::to_string(pick(0, 31)); break;
      case 'N': out += "x" + std::to_string(pick(1, 31)); break;
      case 'T': {
        int reg = pick(1, 30);
        out += "x" + std::to_string(reg == 2 ? 31 : reg);
        break;
      }
      case 'P': out += "x" + std::to_string(pick(8, 15)); break;
      case 'F': out += "f" + std::to_string(pick(0, 31)); break;
      case 'Q': out += "f" + std::to_string(pick(8, 15)); break;
      case 'I': out += std::to_string(pick(-2048, 2047)); break;
      case 'H': out += std::to_string(pick(0, 63)); break;
      case 'W': out += std::to_string(pick(0, 31)); break;
      case 'U': out += std::to_string(pick(0, 0xfffff)); break;
      case 'C': out += std::to_string(pick(0, 4095)); break;
      case 'K': out += std::to_string(pick(0, 31)); break;
      case 'M': {
        static const char* const modes[6] = {"", ",rne", ",rtz", ",rdn", ",rup", ",rmm"};
        out += modes[pick(0, 5)];
        break;
      }
      case 'A': {
        static const char* const orders[4] = {"", ".aq", ".rl", ".aqrl"};
        out += orders[pick(0, 3)];
        break;
      }
      case 'B': out += std::to_string(compressed ? 2 * pick(-100, 100) : 2 * pick(-1000, 1000)); break;
      case 'J': out += std::to_string(2 * pick(-100000, 100000)); break;
      case 'Z': {
        int value = pick(-32, 30);
        out += std::to_string(value >= 0 ? value + 1 : value);
        break;
      }
      case 'S': out += std::to_string(pick(1, 63)); break;
      case 'L': {
        int value = pick(1, 62);
        out += std::to_string(value < 32 ? value : 0xfffe0 + value - 32 + 1);
        break;
      }
      case 'D': out += std::to_string(8 * pick(0, 31)); break;
      case 'E': out += std::to_string(4 * pick(0, 31)); break;
      case 'G': out += std::to_string(8 * pick(0, 63)); break;
      case 'V': out += std::to_string(4 * pick(0, 63)); break;
      case '4': out += std::to_string(4 * pick(1, 255)); break;
      case '1':
        if (c[1] == '6') {
          int value = 16 * pick(-32, 30);
          out += std::to_string(value >= 0 ? value + 16 : value);
          ++c;
          break;
        }
        out += t;
        break;
      default: out += t;
    }
  }
  return out;
}

// Random words on every major opcode, with funct fields biased to legal values.
uint32_t random_word(std::mt19937& random) {
  static const unsigned majors[] = {0x03, 0x07, 0x0b, 0x0f, 0x13, 0x17, 0x1b, 0x23, 0x27, 0x2b,
                                    0x2f, 0x33, 0x37, 0x3b, 0x43, 0x47, 0x4b, 0x4f, 0x53, 0x57,
                                    0x5b, 0x63, 0x67, 0x6b, 0x6f, 0x73, 0x77, 0x7b};
  static const unsigned op_funct7[] = {0x00, 0x20, 0x01};
  static const unsigned fp_funct7[] = {0x00, 0x04, 0x08, 0x0c, 0x2c, 0x10, 0x14, 0x20,
                                       0x50, 0x60, 0x68, 0x70, 0x78, 0x01, 0x05, 0x09,
                                       0x0d, 0x2d, 0x11, 0x15, 0x21, 0x51, 0x61, 0x69,
                                       0x71, 0x79};
  static const unsigned amo_funct5[] = {0x02, 0x03, 0x01, 0x00, 0x04, 0x0c,
                                        0x08, 0x10, 0x14, 0x18, 0x1c};
  uint32_t word = random();
  unsigned opcode = majors[random() % (sizeof majors / sizeof majors[0])];
  word = (word & ~0x7fu) | opcode;
  bool bias = random() % 4 != 0;
  if (!bias) return word;
  switch (opcode) {
    case 0x33:
    case 0x3b:
      word = (word & 0x01ffffff) | op_funct7[random() % 3] << 25;
      break;
    case 0x13:
    case 0x1b:
      if (((word >> 12) & 3) == 1) word = (word & 0x03ffffff) | (random() % 2 ? 0x40000000 : 0);
      break;
    case 0x53:
      word = (word & 0x01ffffff) | fp_funct7[random() % (sizeof fp_funct7 / sizeof fp_funct7[0])] << 25;
      if (random() % 2) word &= ~(0x1fu << 20) | (random() % 4) << 20;
      break;
    case 0x2f:
      word = (word & 0x07ffffff) | amo_funct5[random() % 11] << 27;
      word = (word & ~0x7000u) | (2 + random() % 2) << 12;
      if (random() % 2) word &= ~(0x1fu << 20);
      break;
    case 0x73:
      if (random() % 2) {
        static const uint32_t exact[] = {0x00000073, 0x00100073, 0x10200073, 0x30200073,
                                         0x10500073, 0x12000073};
        word = exact[random() % 6] | (random() % 3 == 0 ? (word & 0x01ff8000) : 0);
      }
      break;
    default:
      break;
  }
  return word;
}

void decode_sweep(const Tools& tools, unsigned seed) {
  std::mt19937 random(seed);
  SweepStats stats;

  // Every form through the assembler
  std::ostringstream forms;
  forms << ".option norelax\n.option norvc\n";
  for (const char* form : kForms32)
    for (int copy = 0; copy < 12; ++copy) forms << "  " << instantiate(form, random, false) << "\n";
  forms << ".option rvc\n";
  for (const char* form : kForms16)
    for (int copy = 0; copy < 12; ++copy) forms << "  " << instantiate(form, random, true) << "\n";
  std::vector<Line> lines = disassemble(tools, "forms", forms.str());
  size_t expected = (sizeof kForms32 / sizeof kForms32[0] + sizeof kForms16 / sizeof kForms16[0]) * 12;
  if (lines.size() != expected)
    fail("forms: " + std::to_string(lines.size()) + " lines disassembled, " +
         std::to_string(expected) + " assembled");
  for (const Line& line : lines) compare(line, stats);
  size_t form_ops = stats.ops.size();

  // Every compressed encoding
  std::ostringstream halfwords;
  for (uint32_t value = 0; value < 0x10000; ++value)
    if ((value & 3) != 3) {
      char text[32];
      std::snprintf(text, sizeof text, ".insn 2, 0x%04x\n", value);
      halfwords << text;
    }
  lines = disassemble(tools, "compressed", halfwords.str());
  if (lines.size() != 0xc000) fail("compressed sweep: " + std::to_string(lines.size()) + " lines");
  for (const Line& line : lines) compare(line, stats);

  // Random words
  std::ostringstream words;
  for (int i = 0; i < 60000; ++i) {
    char text[32];
    std::snprintf(text, sizeof text, ".insn 4, 0x%08x\n", random_word(random));
    words << text;
  }
  lines = disassemble(tools, "words", words.str());
  if (lines.size() != 60000) fail("word sweep: " + std::to_string(lines.size()) + " lines");
  for (const Line& line : lines) compare(line, stats);

  std::printf("decode sweep: %zu encodings, %zu illegal, %zu operations from the forms, %zu in all\n",
              stats.checked, stats.illegal, form_ops, stats.ops.size());
  for (auto& [reason, count] : stats.differences)
    std::printf("  disassembler differs, model kept (%zu): %s\n", count, reason.c_str());
  // Every operation but the fused and special ones must have been seen
  for (unsigned op = 1; op < kOpNop; ++op)
    if (!stats.ops.count(op)) fail(std::string("decode sweep never saw ") + model_op_name(op));
}

// KERNELS
void kernel_check(const std::string& elf, const std::string& commits) {
  tk::Program program;
  std::string error;
  if (!tk::load_program(elf, commits, program, error)) {
    fail(error);
    return;
  }
  Model::Fetch fetch = [&program](uint64_t va) { return program.halfword(va); };

  // The core redirects after every fence.i, so each stretch between them is
  // its own stream and sees the patches retired before it.
  std::vector<size_t> fences;
  for (size_t i = 0; i < program.commits.size(); ++i) {
    ModelUop uop = Model::decode_one(program.instruction(program.commits[i]), 0);
    if (uop.op == kOpFenceI) fences.push_back(i);
  }

  size_t patch = 0;
  size_t uops_total = 0, fused = 0, nops = 0, straddlers = 0, blocks_total = 0;
  size_t start = 0;
  Model model;
  for (size_t stretch = 0; stretch <= fences.size(); ++stretch) {
    size_t end = stretch < fences.size() ? fences[stretch] + 1 : program.commits.size();
    while (patch < program.patches.size() && program.patches[patch].commit < start) {
      program.write(program.patches[patch].address, program.patches[patch].bytes);
      ++patch;
    }
    std::vector<uint64_t> trace(program.commits.begin() + start, program.commits.begin() + end);
    std::vector<TraceBlock> blocks = blocks_from_trace(trace, fetch);
    model.reset_stream();
    std::vector<ModelUop> uops;
    for (const TraceBlock& block : blocks) {
      std::vector<ModelUop> more = model.block(block.block, fetch);
      if (!model.error().empty()) {
        fail(elf + ": block breaks the predictor rules: " + model.error());
        return;
      }
      uops.insert(uops.end(), more.begin(), more.end());
    }
    CommitCheck check = check_commits(uops, trace, fetch);
    if (!check.ok) {
      fail(elf + ": commit " + std::to_string(start) + " onward: " + check.error);
      return;
    }
    for (const ModelUop& uop : uops) {
      if (uop.fuse != kFuseNone) ++fused;
      nops += uop.count - (uop.fuse != kFuseNone ? 2 : 1);
      if ((uop.pc & 31) == 30 && uop.length >= 4 && uop.fuse == kFuseNone) ++straddlers;
    }
    uops_total += uops.size();
    blocks_total += blocks.size();
    start = end;
  }
  std::printf("kernel %-24s %7zu commits %6zu blocks %7zu micro-ops %5zu fused %5zu nops "
              "eliminated %4zu straddlers\n",
              elf.c_str(), program.commits.size(), blocks_total, uops_total, fused, nops,
              straddlers);
}

}  // namespace

int main(int argc, char** argv) {
  Tools tools;
  unsigned seed = 11;
  std::vector<std::pair<std::string, std::string>> kernels;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--work" && i + 1 < argc) tools.work = argv[++i];
    else if (arg == "--seed" && i + 1 < argc) seed = unsigned(std::stoul(argv[++i]));
    else if (arg == "--as" && i + 1 < argc) tools.as = argv[++i];
    else if (arg == "--objdump" && i + 1 < argc) tools.objdump = argv[++i];
    else if (arg == "--kernel" && i + 2 < argc) {
      kernels.emplace_back(argv[i + 1], argv[i + 2]);
      i += 2;
    } else {
      std::fprintf(stderr, "usage: %s [--work DIR] [--seed N] [--as AS] [--objdump OBJDUMP] "
                   "[--kernel ELF COMMITS]...\n", argv[0]);
      return 2;
    }
  }

  fusion_cases();
  nop_cases();
  block_cases();
  fault_cases();
  breakpoint_cases();
  decode_cases();
  std::printf("directed cases: %d failures\n", failures);

  int before = failures;
  decode_sweep(tools, seed);
  std::printf("decode sweep: %d failures\n", failures - before);

  if (kernels.empty()) fail("no kernel given, so the commit check cannot run");
  for (auto& [elf, commits] : kernels) kernel_check(elf, commits);

  std::printf("model-check: %s (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
