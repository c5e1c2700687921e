#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

// MICRO-OP FORMAT
enum ModelExc : unsigned {
  kExcNone = 0,
  kExcPageFault = 1,
  kExcAccessFault = 2,
  kExcIllegal = 3,
  kExcBreakpoint = 4,
  kExcPartial = 5
};

enum ModelFault : unsigned { kFaultNone = 0, kFaultPage = 1, kFaultAccess = 2 };

enum ModelFuse : unsigned {
  kFuseNone = 0,
  kFuseLuiAddi = 1,
  kFuseAuipcAddi = 2,
  kFuseAuipcJalr = 3,
  kFuseZext = 4
};

enum ModelFile : unsigned { kFileNone = 0, kFileInt = 1, kFileFp = 2 };

enum ModelUnit : unsigned {
  kUnitNone = 0,
  kUnitAlu = 1,
  kUnitBranch = 2,
  kUnitJump = 3,
  kUnitMul = 4,
  kUnitDiv = 5,
  kUnitLoad = 6,
  kUnitStore = 7,
  kUnitAmo = 8,
  kUnitFpu = 9,
  kUnitFdiv = 10,
  kUnitCsr = 11,
  kUnitSystem = 12
};

// Operation codes in the order of the micro-op format.
enum ModelOp : unsigned {
  kOpNone, kOpLui, kOpAuipc, kOpJal, kOpJalr,
  kOpBeq, kOpBne, kOpBlt, kOpBge, kOpBltu, kOpBgeu,
  kOpLb, kOpLh, kOpLw, kOpLd, kOpLbu, kOpLhu, kOpLwu,
  kOpSb, kOpSh, kOpSw, kOpSd,
  kOpAddi, kOpSlti, kOpSltiu, kOpXori, kOpOri, kOpAndi, kOpSlli, kOpSrli, kOpSrai,
  kOpAdd, kOpSub, kOpSll, kOpSlt, kOpSltu, kOpXor, kOpSrl, kOpSra, kOpOr, kOpAnd,
  kOpAddiw, kOpSlliw, kOpSrliw, kOpSraiw,
  kOpAddw, kOpSubw, kOpSllw, kOpSrlw, kOpSraw,
  kOpFence, kOpFenceI, kOpEcall, kOpEbreak,
  kOpCsrrw, kOpCsrrs, kOpCsrrc, kOpCsrrwi, kOpCsrrsi, kOpCsrrci,
  kOpMul, kOpMulh, kOpMulhsu, kOpMulhu, kOpDiv, kOpDivu, kOpRem, kOpRemu,
  kOpMulw, kOpDivw, kOpDivuw, kOpRemw, kOpRemuw,
  kOpLrW, kOpScW, kOpAmoswapW, kOpAmoaddW, kOpAmoxorW, kOpAmoandW,
  kOpAmoorW, kOpAmominW, kOpAmomaxW, kOpAmominuW, kOpAmomaxuW,
  kOpLrD, kOpScD, kOpAmoswapD, kOpAmoaddD, kOpAmoxorD, kOpAmoandD,
  kOpAmoorD, kOpAmominD, kOpAmomaxD, kOpAmominuD, kOpAmomaxuD,
  kOpFlw, kOpFsw, kOpFmaddS, kOpFmsubS, kOpFnmsubS, kOpFnmaddS,
  kOpFaddS, kOpFsubS, kOpFmulS, kOpFdivS, kOpFsqrtS,
  kOpFsgnjS, kOpFsgnjnS, kOpFsgnjxS, kOpFminS, kOpFmaxS,
  kOpFcvtWS, kOpFcvtWuS, kOpFmvXW, kOpFeqS, kOpFltS, kOpFleS, kOpFclassS,
  kOpFcvtSW, kOpFcvtSWu, kOpFmvWX,
  kOpFcvtLS, kOpFcvtLuS, kOpFcvtSL, kOpFcvtSLu,
  kOpFld, kOpFsd, kOpFmaddD, kOpFmsubD, kOpFnmsubD, kOpFnmaddD,
  kOpFaddD, kOpFsubD, kOpFmulD, kOpFdivD, kOpFsqrtD,
  kOpFsgnjD, kOpFsgnjnD, kOpFsgnjxD, kOpFminD, kOpFmaxD,
  kOpFcvtSD, kOpFcvtDS, kOpFeqD, kOpFltD, kOpFleD, kOpFclassD,
  kOpFcvtWD, kOpFcvtWuD, kOpFcvtDW, kOpFcvtDWu,
  kOpFcvtLD, kOpFcvtLuD, kOpFcvtDL, kOpFcvtDLu, kOpFmvXD, kOpFmvDX,
  kOpSret, kOpMret, kOpWfi, kOpSfenceVma,
  kOpNop, kOpLi, kOpLa, kOpCallFar, kOpJumpFar, kOpZextW,
  kOpCount
};

const char* model_op_name(unsigned op);  // upper case, "FCVT_W_S"
unsigned model_op_unit(unsigned op);

struct ModelUop {
  uint64_t pc = 0;
  unsigned length = 0, count = 0, fuse = 0, unit = 0, op = 0, rd = 0, rs1 = 0, rs2 = 0, rs3 = 0,
           rd_file = 0, rs1_file = 0, rs2_file = 0, rs3_file = 0;
  uint32_t imm = 0;
  unsigned exc = 0;
  bool exc_high = false;
  unsigned seq = 0;

  std::string str() const;
  bool operator==(const ModelUop&) const;
  bool operator!=(const ModelUop& other) const { return !(*this == other); }
};

struct ModelBlock {
  uint64_t start_pc = 0;
  unsigned end_hw = 15;
  bool taken = false;
  uint64_t next_pc = 0;
  unsigned seq = 0;
  unsigned fault = kFaultNone;  // translation fault: 0 none 1 page 2 access
  bool fill_error = false;      // the demand fill returned an error beat
};

// ALIGNER VIEW
enum ModelSlotKind : unsigned { kSlotInst = 0, kSlotFault = 1, kSlotPartial = 2, kSlotEmpty = 3 };

struct ModelSlot {
  unsigned kind = kSlotInst;
  uint64_t pc = 0;
  uint32_t bits = 0;  // raw, a compressed instruction in [15:0]
  bool compressed = false;
  bool straddler = false;
  bool bkpt = false;
  unsigned fault = kFaultNone;
  bool fault_high = false;
  bool fuse_next = false;
  bool last = false;
  unsigned seq = 0;

  std::string str() const;
};

class Model {
 public:
  using Fetch = std::function<uint16_t(uint64_t va)>;

  static constexpr unsigned kBreakpoints = 4;
  static constexpr uint64_t kVaMask = (uint64_t(1) << 39) - 1;

  void set_breakpoint(int index, bool enable, uint64_t address);
  bool breakpoint_at(uint64_t pc) const;

  // Drops the carry and the stopped state, as a redirect or resync does.
  void reset_stream();

  // Micro-ops of one block, in order. Blocks are passed in FTQ order.
  std::vector<ModelUop> block(const ModelBlock& block, const Fetch& fetch);

  // Aligner slots of one block. Advances the stream state like block().
  std::vector<ModelSlot> split(const ModelBlock& block, const Fetch& fetch);

  // Micro-ops built from the slots of one block.
  static std::vector<ModelUop> build(const std::vector<ModelSlot>& slots);

  // One instruction on its own: no fusion, no breakpoint, count 1, seq 0.
  static ModelUop decode_one(uint32_t raw, uint64_t pc);

  // Empty when the predictor rules were broken by the last block.
  const std::string& error() const { return error_; }

 private:
  struct Breakpoint {
    bool enable = false;
    uint64_t address = 0;
  };
  std::array<Breakpoint, kBreakpoints> breakpoints_{};
  bool has_previous_ = false;
  bool previous_taken_ = false;
  uint64_t previous_window_ = 0;
  bool carry_valid_ = false;
  uint16_t carry_ = 0;
  bool stopped_ = false;
  std::string error_;
};

// INSTRUCTION HELPERS
unsigned model_length(uint32_t first_halfword);         // 2 or 4
bool model_expand(uint16_t compressed, uint32_t& out);   // false for an illegal encoding
bool model_canonical_nop(uint32_t raw, unsigned length);
unsigned model_fuse_kind(uint32_t first, uint32_t second);  // raw forms, kFuseNone if no pair

// COMMIT TRACES
struct TraceBlock {
  ModelBlock block;
  size_t first_commit = 0;  // index of the first commit the block delivers
  bool restart = false;     // a redirect comes before the block
};

// Correct-path blocks of a commit trace. A block ends where the next commit
// is not the sequential PC, at a window end, and after every commit listed in
// redirect_after (the core redirects after a fence.i). The last block ends
// taken at the last commit.
std::vector<TraceBlock> blocks_from_trace(const std::vector<uint64_t>& commits,
                                          const Model::Fetch& fetch,
                                          const std::vector<size_t>& redirect_after = {});

struct CommitCheck {
  bool ok = true;
  size_t uops = 0;     // micro-ops matched
  size_t commits = 0;  // commit entries covered
  std::string error;
};

// Maps each micro-op onto consecutive commits: its eliminated nops first, then
// its own instruction or pair. With require_all, the stream must cover the
// whole trace.
CommitCheck check_commits(const std::vector<ModelUop>& uops, const std::vector<uint64_t>& commits,
                          const Model::Fetch& fetch, bool require_all = true,
                          size_t first_commit = 0);

// PACKED FORMS
// Bit fields of uop_t and slot_t, read from little-endian 32-bit words as
// Verilator stores wide signals. offset is the bit position of the struct.
ModelUop model_unpack_uop(const uint32_t* words, unsigned offset);
ModelSlot model_unpack_slot(const uint32_t* words, unsigned offset);

constexpr unsigned kUopBits = 134;
constexpr unsigned kSlotBits = 87;
