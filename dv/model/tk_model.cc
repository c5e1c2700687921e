#include "tk_model.h"

#include <cstdio>
#include <sstream>

namespace {

// BIT HELPERS
uint32_t field(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((uint32_t(1) << (high - low + 1)) - 1);
}

uint32_t bit(uint32_t value, unsigned position) { return (value >> position) & 1; }

uint32_t sign_extend(uint32_t value, unsigned width) {
  uint32_t sign = uint32_t(1) << (width - 1);
  value &= (sign << 1) - 1;
  return (value ^ sign) - sign;
}

// 32-BIT ENCODERS
// Used only to write the expansion of a compressed instruction.
uint32_t encode_r(uint32_t opcode, unsigned rd, unsigned funct3, unsigned rs1, unsigned rs2,
                  unsigned funct7) {
  return funct7 << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}

uint32_t encode_i(uint32_t opcode, unsigned rd, unsigned funct3, unsigned rs1, uint32_t imm) {
  return (imm & 0xfff) << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}

uint32_t encode_s(uint32_t opcode, unsigned funct3, unsigned rs1, unsigned rs2, uint32_t imm) {
  return field(imm, 11, 5) << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | field(imm, 4, 0) << 7 |
         opcode;
}

uint32_t encode_b(unsigned funct3, unsigned rs1, unsigned rs2, uint32_t imm) {
  return bit(imm, 12) << 31 | field(imm, 10, 5) << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 |
         field(imm, 4, 1) << 8 | bit(imm, 11) << 7 | 0x63;
}

uint32_t encode_j(unsigned rd, uint32_t imm) {
  return bit(imm, 20) << 31 | field(imm, 10, 1) << 21 | bit(imm, 11) << 20 |
         field(imm, 19, 12) << 12 | rd << 7 | 0x6f;
}

// MAJOR OPCODES
constexpr uint32_t kLoad = 0x03;
constexpr uint32_t kLoadFp = 0x07;
constexpr uint32_t kMiscMem = 0x0f;
constexpr uint32_t kOpImm = 0x13;
constexpr uint32_t kAuipc = 0x17;
constexpr uint32_t kOpImm32 = 0x1b;
constexpr uint32_t kStore = 0x23;
constexpr uint32_t kStoreFp = 0x27;
constexpr uint32_t kAmo = 0x2f;
constexpr uint32_t kOp = 0x33;
constexpr uint32_t kLui = 0x37;
constexpr uint32_t kOp32 = 0x3b;
constexpr uint32_t kMadd = 0x43;
constexpr uint32_t kMsub = 0x47;
constexpr uint32_t kNmsub = 0x4b;
constexpr uint32_t kNmadd = 0x4f;
constexpr uint32_t kOpFp = 0x53;
constexpr uint32_t kBranch = 0x63;
constexpr uint32_t kJalr = 0x67;
constexpr uint32_t kJal = 0x6f;
constexpr uint32_t kSystem = 0x73;

const char* const kOpNames[kOpCount] = {
    "NONE", "LUI", "AUIPC", "JAL", "JALR",
    "BEQ", "BNE", "BLT", "BGE", "BLTU", "BGEU",
    "LB", "LH", "LW", "LD", "LBU", "LHU", "LWU",
    "SB", "SH", "SW", "SD",
    "ADDI", "SLTI", "SLTIU", "XORI", "ORI", "ANDI", "SLLI", "SRLI", "SRAI",
    "ADD", "SUB", "SLL", "SLT", "SLTU", "XOR", "SRL", "SRA", "OR", "AND",
    "ADDIW", "SLLIW", "SRLIW", "SRAIW",
    "ADDW", "SUBW", "SLLW", "SRLW", "SRAW",
    "FENCE", "FENCE_I", "ECALL", "EBREAK",
    "CSRRW", "CSRRS", "CSRRC", "CSRRWI", "CSRRSI", "CSRRCI",
    "MUL", "MULH", "MULHSU", "MULHU", "DIV", "DIVU", "REM", "REMU",
    "MULW", "DIVW", "DIVUW", "REMW", "REMUW",
    "LR_W", "SC_W", "AMOSWAP_W", "AMOADD_W", "AMOXOR_W", "AMOAND_W",
    "AMOOR_W", "AMOMIN_W", "AMOMAX_W", "AMOMINU_W", "AMOMAXU_W",
    "LR_D", "SC_D", "AMOSWAP_D", "AMOADD_D", "AMOXOR_D", "AMOAND_D",
    "AMOOR_D", "AMOMIN_D", "AMOMAX_D", "AMOMINU_D", "AMOMAXU_D",
    "FLW", "FSW", "FMADD_S", "FMSUB_S", "FNMSUB_S", "FNMADD_S",
    "FADD_S", "FSUB_S", "FMUL_S", "FDIV_S", "FSQRT_S",
    "FSGNJ_S", "FSGNJN_S", "FSGNJX_S", "FMIN_S", "FMAX_S",
    "FCVT_W_S", "FCVT_WU_S", "FMV_X_W", "FEQ_S", "FLT_S", "FLE_S", "FCLASS_S",
    "FCVT_S_W", "FCVT_S_WU", "FMV_W_X",
    "FCVT_L_S", "FCVT_LU_S", "FCVT_S_L", "FCVT_S_LU",
    "FLD", "FSD", "FMADD_D", "FMSUB_D", "FNMSUB_D", "FNMADD_D",
    "FADD_D", "FSUB_D", "FMUL_D", "FDIV_D", "FSQRT_D",
    "FSGNJ_D", "FSGNJN_D", "FSGNJX_D", "FMIN_D", "FMAX_D",
    "FCVT_S_D", "FCVT_D_S", "FEQ_D", "FLT_D", "FLE_D", "FCLASS_D",
    "FCVT_W_D", "FCVT_WU_D", "FCVT_D_W", "FCVT_D_WU",
    "FCVT_L_D", "FCVT_LU_D", "FCVT_D_L", "FCVT_D_LU", "FMV_X_D", "FMV_D_X",
    "SRET", "MRET", "WFI", "SFENCE_VMA",
    "NOP", "LI", "LA", "CALL_FAR", "JUMP_FAR", "ZEXT_W"};

// DECODED OPERANDS
struct Operands {
  unsigned op = kOpNone;
  unsigned rd = 0, rs1 = 0, rs2 = 0, rs3 = 0;
  unsigned rd_file = kFileNone, rs1_file = kFileNone, rs2_file = kFileNone, rs3_file = kFileNone;
  uint32_t imm = 0;
  bool legal = false;

  void set(unsigned code) {
    op = code;
    legal = true;
  }
  void dest(unsigned reg, unsigned file) {
    // x0 is no destination, f0 is
    if (file == kFileInt && reg == 0) return;
    rd = reg;
    rd_file = file;
  }
  void source1(unsigned reg, unsigned file) {
    rs1 = reg;
    rs1_file = file;
  }
  void source2(unsigned reg, unsigned file) {
    rs2 = reg;
    rs2_file = file;
  }
  void source3(unsigned reg, unsigned file) {
    rs3 = reg;
    rs3_file = file;
  }
};

bool valid_rounding(unsigned rm) { return rm != 5 && rm != 6; }

// FLOATING POINT
void decode_op_fp(uint32_t raw, Operands& result) {
  unsigned rd = field(raw, 11, 7);
  unsigned rs1 = field(raw, 19, 15);
  unsigned rs2 = field(raw, 24, 20);
  unsigned funct3 = field(raw, 14, 12);
  unsigned funct7 = field(raw, 31, 25);
  bool is_double = funct7 & 1;
  unsigned rm = funct3;
  auto pick = [is_double](unsigned single, unsigned dbl) { return is_double ? dbl : single; };

  // Arithmetic with a rounding mode
  auto arith = [&](unsigned op) {
    if (!valid_rounding(rm)) return;
    result.set(op);
    result.dest(rd, kFileFp);
    result.source1(rs1, kFileFp);
    result.source2(rs2, kFileFp);
    result.imm = rm;
  };

  switch (funct7 & ~1u) {
    case 0x00: arith(pick(kOpFaddS, kOpFaddD)); return;
    case 0x04: arith(pick(kOpFsubS, kOpFsubD)); return;
    case 0x08: arith(pick(kOpFmulS, kOpFmulD)); return;
    case 0x0c: arith(pick(kOpFdivS, kOpFdivD)); return;
    case 0x2c:
      if (rs2 != 0 || !valid_rounding(rm)) return;
      result.set(pick(kOpFsqrtS, kOpFsqrtD));
      result.dest(rd, kFileFp);
      result.source1(rs1, kFileFp);
      result.imm = rm;
      return;
    case 0x10: {
      static const unsigned single[3] = {kOpFsgnjS, kOpFsgnjnS, kOpFsgnjxS};
      static const unsigned dbl[3] = {kOpFsgnjD, kOpFsgnjnD, kOpFsgnjxD};
      if (funct3 > 2) return;
      result.set(is_double ? dbl[funct3] : single[funct3]);
      result.dest(rd, kFileFp);
      result.source1(rs1, kFileFp);
      result.source2(rs2, kFileFp);
      return;
    }
    case 0x14:
      if (funct3 > 1) return;
      result.set(funct3 == 0 ? pick(kOpFminS, kOpFminD) : pick(kOpFmaxS, kOpFmaxD));
      result.dest(rd, kFileFp);
      result.source1(rs1, kFileFp);
      result.source2(rs2, kFileFp);
      return;
    case 0x20:
      // fcvt.s.d (funct7 0x20, rs2 1) and fcvt.d.s (funct7 0x21, rs2 0)
      if (rs2 != (is_double ? 0u : 1u) || !valid_rounding(rm)) return;
      result.set(pick(kOpFcvtSD, kOpFcvtDS));
      result.dest(rd, kFileFp);
      result.source1(rs1, kFileFp);
      result.imm = rm;
      return;
    case 0x50: {
      static const unsigned single[3] = {kOpFleS, kOpFltS, kOpFeqS};
      static const unsigned dbl[3] = {kOpFleD, kOpFltD, kOpFeqD};
      if (funct3 > 2) return;
      result.set(is_double ? dbl[funct3] : single[funct3]);
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileFp);
      result.source2(rs2, kFileFp);
      return;
    }
    case 0x60: {
      static const unsigned single[4] = {kOpFcvtWS, kOpFcvtWuS, kOpFcvtLS, kOpFcvtLuS};
      static const unsigned dbl[4] = {kOpFcvtWD, kOpFcvtWuD, kOpFcvtLD, kOpFcvtLuD};
      if (rs2 > 3 || !valid_rounding(rm)) return;
      result.set(is_double ? dbl[rs2] : single[rs2]);
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileFp);
      result.imm = rm;
      return;
    }
    case 0x68: {
      static const unsigned single[4] = {kOpFcvtSW, kOpFcvtSWu, kOpFcvtSL, kOpFcvtSLu};
      static const unsigned dbl[4] = {kOpFcvtDW, kOpFcvtDWu, kOpFcvtDL, kOpFcvtDLu};
      if (rs2 > 3 || !valid_rounding(rm)) return;
      result.set(is_double ? dbl[rs2] : single[rs2]);
      result.dest(rd, kFileFp);
      result.source1(rs1, kFileInt);
      result.imm = rm;
      return;
    }
    case 0x70:
      if (rs2 != 0 || funct3 > 1) return;
      result.set(funct3 == 0 ? pick(kOpFmvXW, kOpFmvXD) : pick(kOpFclassS, kOpFclassD));
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileFp);
      return;
    case 0x78:
      if (rs2 != 0 || funct3 != 0) return;
      result.set(pick(kOpFmvWX, kOpFmvDX));
      result.dest(rd, kFileFp);
      result.source1(rs1, kFileInt);
      return;
    default:
      return;
  }
}

// 32-BIT DECODE
Operands decode32(uint32_t raw) {
  Operands result;
  unsigned opcode = field(raw, 6, 0);
  unsigned rd = field(raw, 11, 7);
  unsigned funct3 = field(raw, 14, 12);
  unsigned rs1 = field(raw, 19, 15);
  unsigned rs2 = field(raw, 24, 20);
  unsigned funct7 = field(raw, 31, 25);
  uint32_t imm_i = sign_extend(field(raw, 31, 20), 12);
  uint32_t imm_s = sign_extend(field(raw, 31, 25) << 5 | field(raw, 11, 7), 12);
  uint32_t imm_b = sign_extend(bit(raw, 31) << 12 | bit(raw, 7) << 11 | field(raw, 30, 25) << 5 |
                                   field(raw, 11, 8) << 1,
                               13);
  uint32_t imm_u = raw & 0xfffff000u;
  uint32_t imm_j = sign_extend(bit(raw, 31) << 20 | field(raw, 19, 12) << 12 | bit(raw, 20) << 11 |
                                   field(raw, 30, 21) << 1,
                               21);

  switch (opcode) {
    case kLui:
    case kAuipc:
      result.set(opcode == kLui ? kOpLui : kOpAuipc);
      result.dest(rd, kFileInt);
      result.imm = imm_u;
      break;

    case kJal:
      result.set(kOpJal);
      result.dest(rd, kFileInt);
      result.imm = imm_j;
      break;

    case kJalr:
      if (funct3 != 0) break;
      result.set(kOpJalr);
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileInt);
      result.imm = imm_i;
      break;

    case kBranch: {
      static const unsigned ops[8] = {kOpBeq, kOpBne, kOpNone, kOpNone,
                                      kOpBlt, kOpBge, kOpBltu, kOpBgeu};
      if (ops[funct3] == kOpNone) break;
      result.set(ops[funct3]);
      result.source1(rs1, kFileInt);
      result.source2(rs2, kFileInt);
      result.imm = imm_b;
      break;
    }

    case kLoad: {
      static const unsigned ops[8] = {kOpLb, kOpLh, kOpLw, kOpLd, kOpLbu, kOpLhu, kOpLwu, kOpNone};
      if (ops[funct3] == kOpNone) break;
      result.set(ops[funct3]);
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileInt);
      result.imm = imm_i;
      break;
    }

    case kStore: {
      static const unsigned ops[4] = {kOpSb, kOpSh, kOpSw, kOpSd};
      if (funct3 > 3) break;
      result.set(ops[funct3]);
      result.source1(rs1, kFileInt);
      result.source2(rs2, kFileInt);
      result.imm = imm_s;
      break;
    }

    case kOpImm: {
      unsigned funct6 = field(raw, 31, 26);
      unsigned shamt = field(raw, 25, 20);
      switch (funct3) {
        case 0: result.set(kOpAddi); result.imm = imm_i; break;
        case 2: result.set(kOpSlti); result.imm = imm_i; break;
        case 3: result.set(kOpSltiu); result.imm = imm_i; break;
        case 4: result.set(kOpXori); result.imm = imm_i; break;
        case 6: result.set(kOpOri); result.imm = imm_i; break;
        case 7: result.set(kOpAndi); result.imm = imm_i; break;
        case 1:
          if (funct6 == 0) result.set(kOpSlli);
          result.imm = shamt;
          break;
        case 5:
          if (funct6 == 0x00) result.set(kOpSrli);
          if (funct6 == 0x10) result.set(kOpSrai);
          result.imm = shamt;
          break;
      }
      if (!result.legal) break;
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileInt);
      break;
    }

    case kOpImm32: {
      unsigned shamt = field(raw, 24, 20);
      if (funct3 == 0) {
        result.set(kOpAddiw);
        result.imm = imm_i;
      } else if (funct3 == 1 && funct7 == 0x00) {
        result.set(kOpSlliw);
        result.imm = shamt;
      } else if (funct3 == 5 && funct7 == 0x00) {
        result.set(kOpSrliw);
        result.imm = shamt;
      } else if (funct3 == 5 && funct7 == 0x20) {
        result.set(kOpSraiw);
        result.imm = shamt;
      }
      if (!result.legal) break;
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileInt);
      break;
    }

    case kOp: {
      static const unsigned base[8] = {kOpAdd, kOpSll, kOpSlt, kOpSltu,
                                       kOpXor, kOpSrl, kOpOr, kOpAnd};
      static const unsigned multiply[8] = {kOpMul, kOpMulh, kOpMulhsu, kOpMulhu,
                                           kOpDiv, kOpDivu, kOpRem, kOpRemu};
      if (funct7 == 0x00) result.set(base[funct3]);
      if (funct7 == 0x01) result.set(multiply[funct3]);
      if (funct7 == 0x20 && funct3 == 0) result.set(kOpSub);
      if (funct7 == 0x20 && funct3 == 5) result.set(kOpSra);
      if (!result.legal) break;
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileInt);
      result.source2(rs2, kFileInt);
      break;
    }

    case kOp32: {
      static const unsigned base[8] = {kOpAddw, kOpSllw, kOpNone, kOpNone,
                                       kOpNone, kOpSrlw, kOpNone, kOpNone};
      static const unsigned multiply[8] = {kOpMulw, kOpNone, kOpNone, kOpNone,
                                           kOpDivw, kOpDivuw, kOpRemw, kOpRemuw};
      unsigned op = kOpNone;
      if (funct7 == 0x00) op = base[funct3];
      if (funct7 == 0x01) op = multiply[funct3];
      if (funct7 == 0x20 && funct3 == 0) op = kOpSubw;
      if (funct7 == 0x20 && funct3 == 5) op = kOpSraw;
      if (op == kOpNone) break;
      result.set(op);
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileInt);
      result.source2(rs2, kFileInt);
      break;
    }

    case kMiscMem:
      // The reserved fields of fence and fence.i are ignored, so they read nothing.
      if (funct3 == 0) {
        result.set(kOpFence);
        result.imm = field(raw, 31, 20);
      } else if (funct3 == 1) {
        result.set(kOpFenceI);
      }
      break;

    case kSystem:
      if (funct3 == 0) {
        switch (raw) {
          case 0x00000073: result.set(kOpEcall); break;
          case 0x00100073: result.set(kOpEbreak); break;
          case 0x10200073: result.set(kOpSret); break;
          case 0x30200073: result.set(kOpMret); break;
          case 0x10500073: result.set(kOpWfi); break;
          default:
            if (funct7 == 0x09 && rd == 0) {
              result.set(kOpSfenceVma);
              result.source1(rs1, kFileInt);
              result.source2(rs2, kFileInt);
            }
        }
      } else if (funct3 != 4) {
        static const unsigned ops[8] = {kOpNone, kOpCsrrw, kOpCsrrs, kOpCsrrc,
                                        kOpNone, kOpCsrrwi, kOpCsrrsi, kOpCsrrci};
        result.set(ops[funct3]);
        result.dest(rd, kFileInt);
        result.source1(rs1, funct3 < 4 ? kFileInt : kFileNone);
        result.imm = field(raw, 31, 20);
      }
      break;

    case kAmo: {
      if (funct3 != 2 && funct3 != 3) break;
      bool is_double = funct3 == 3;
      unsigned funct5 = field(raw, 31, 27);
      unsigned op = kOpNone;
      switch (funct5) {
        case 0x02: op = rs2 == 0 ? (is_double ? kOpLrD : kOpLrW) : kOpNone; break;
        case 0x03: op = is_double ? kOpScD : kOpScW; break;
        case 0x01: op = is_double ? kOpAmoswapD : kOpAmoswapW; break;
        case 0x00: op = is_double ? kOpAmoaddD : kOpAmoaddW; break;
        case 0x04: op = is_double ? kOpAmoxorD : kOpAmoxorW; break;
        case 0x0c: op = is_double ? kOpAmoandD : kOpAmoandW; break;
        case 0x08: op = is_double ? kOpAmoorD : kOpAmoorW; break;
        case 0x10: op = is_double ? kOpAmominD : kOpAmominW; break;
        case 0x14: op = is_double ? kOpAmomaxD : kOpAmomaxW; break;
        case 0x18: op = is_double ? kOpAmominuD : kOpAmominuW; break;
        case 0x1c: op = is_double ? kOpAmomaxuD : kOpAmomaxuW; break;
      }
      if (op == kOpNone) break;
      result.set(op);
      result.dest(rd, kFileInt);
      result.source1(rs1, kFileInt);
      if (funct5 != 0x02) result.source2(rs2, kFileInt);
      result.imm = field(raw, 26, 25);
      break;
    }

    case kLoadFp:
      if (funct3 != 2 && funct3 != 3) break;
      result.set(funct3 == 2 ? kOpFlw : kOpFld);
      result.dest(rd, kFileFp);
      result.source1(rs1, kFileInt);
      result.imm = imm_i;
      break;

    case kStoreFp:
      if (funct3 != 2 && funct3 != 3) break;
      result.set(funct3 == 2 ? kOpFsw : kOpFsd);
      result.source1(rs1, kFileInt);
      result.source2(rs2, kFileFp);
      result.imm = imm_s;
      break;

    case kMadd:
    case kMsub:
    case kNmsub:
    case kNmadd: {
      unsigned format = field(raw, 26, 25);
      if (format > 1 || !valid_rounding(funct3)) break;
      static const unsigned single[4] = {kOpFmaddS, kOpFmsubS, kOpFnmsubS, kOpFnmaddS};
      static const unsigned dbl[4] = {kOpFmaddD, kOpFmsubD, kOpFnmsubD, kOpFnmaddD};
      unsigned index = (opcode - kMadd) >> 2;
      result.set(format ? dbl[index] : single[index]);
      result.dest(rd, kFileFp);
      result.source1(rs1, kFileFp);
      result.source2(rs2, kFileFp);
      result.source3(field(raw, 31, 27), kFileFp);
      result.imm = funct3;
      break;
    }

    case kOpFp:
      decode_op_fp(raw, result);
      break;

    default:
      break;
  }
  if (!result.legal) result = Operands();
  return result;
}

}  // namespace

// INSTRUCTION HELPERS

const char* model_op_name(unsigned op) { return op < kOpCount ? kOpNames[op] : "?"; }

unsigned model_op_unit(unsigned op) {
  if (op == kOpNone) return kUnitNone;
  if (op >= kOpBeq && op <= kOpBgeu) return kUnitBranch;
  if (op == kOpJal || op == kOpJalr || op == kOpCallFar || op == kOpJumpFar) return kUnitJump;
  if ((op >= kOpLb && op <= kOpLwu) || op == kOpFlw || op == kOpFld) return kUnitLoad;
  if ((op >= kOpSb && op <= kOpSd) || op == kOpFsw || op == kOpFsd) return kUnitStore;
  if (op >= kOpFence && op <= kOpEbreak) return kUnitSystem;
  if (op >= kOpSret && op <= kOpSfenceVma) return kUnitSystem;
  if (op >= kOpCsrrw && op <= kOpCsrrci) return kUnitCsr;
  if ((op >= kOpMul && op <= kOpMulhu) || op == kOpMulw) return kUnitMul;
  if ((op >= kOpDiv && op <= kOpRemu) || (op >= kOpDivw && op <= kOpRemuw)) return kUnitDiv;
  if (op >= kOpLrW && op <= kOpAmomaxuD) return kUnitAmo;
  if (op == kOpFdivS || op == kOpFsqrtS || op == kOpFdivD || op == kOpFsqrtD) return kUnitFdiv;
  if (op >= kOpFmaddS && op <= kOpFmvDX) return kUnitFpu;
  return kUnitAlu;
}

unsigned model_length(uint32_t first_halfword) { return (first_halfword & 3) == 3 ? 4 : 2; }

bool model_canonical_nop(uint32_t raw, unsigned length) {
  return length == 4 ? raw == 0x00000013u : (raw & 0xffff) == 0x0001u;
}

bool model_expand(uint16_t compressed, uint32_t& out) {
  uint32_t c = compressed;
  unsigned quadrant = field(c, 1, 0);
  unsigned funct3 = field(c, 15, 13);
  unsigned rd = field(c, 11, 7);
  unsigned rs2 = field(c, 6, 2);
  unsigned rd_short = 8 + field(c, 4, 2);
  unsigned rs1_short = 8 + field(c, 9, 7);
  uint32_t imm6 = sign_extend(bit(c, 12) << 5 | field(c, 6, 2), 6);
  unsigned shamt = bit(c, 12) << 5 | field(c, 6, 2);
  // Offsets of the doubleword and word forms
  uint32_t offset_d = field(c, 12, 10) << 3 | field(c, 6, 5) << 6;
  uint32_t offset_w = field(c, 12, 10) << 3 | bit(c, 6) << 2 | bit(c, 5) << 6;
  uint32_t offset_dsp = bit(c, 12) << 5 | field(c, 6, 5) << 3 | field(c, 4, 2) << 6;
  uint32_t offset_wsp = bit(c, 12) << 5 | field(c, 6, 4) << 2 | field(c, 3, 2) << 6;
  uint32_t offset_sdsp = field(c, 12, 10) << 3 | field(c, 9, 7) << 6;
  uint32_t offset_swsp = field(c, 12, 9) << 2 | field(c, 8, 7) << 6;
  uint32_t offset_j = sign_extend(bit(c, 12) << 11 | bit(c, 11) << 4 | field(c, 10, 9) << 8 |
                                      bit(c, 8) << 10 | bit(c, 7) << 6 | bit(c, 6) << 7 |
                                      field(c, 5, 3) << 1 | bit(c, 2) << 5,
                                  12);
  uint32_t offset_b = sign_extend(bit(c, 12) << 8 | field(c, 11, 10) << 3 | field(c, 6, 5) << 6 |
                                      field(c, 4, 3) << 1 | bit(c, 2) << 5,
                                  9);

  switch (quadrant << 3 | funct3) {
    // QUADRANT 0
    case 000: {
      uint32_t imm = field(c, 12, 11) << 4 | field(c, 10, 7) << 6 | bit(c, 6) << 2 | bit(c, 5) << 3;
      if (imm == 0) return false;
      out = encode_i(kOpImm, rd_short, 0, 2, imm);
      return true;
    }
    case 001: out = encode_i(kLoadFp, rd_short, 3, rs1_short, offset_d); return true;
    case 002: out = encode_i(kLoad, rd_short, 2, rs1_short, offset_w); return true;
    case 003: out = encode_i(kLoad, rd_short, 3, rs1_short, offset_d); return true;
    case 005: out = encode_s(kStoreFp, 3, rs1_short, rd_short, offset_d); return true;
    case 006: out = encode_s(kStore, 2, rs1_short, rd_short, offset_w); return true;
    case 007: out = encode_s(kStore, 3, rs1_short, rd_short, offset_d); return true;

    // QUADRANT 1
    case 010: out = encode_i(kOpImm, rd, 0, rd, imm6); return true;
    case 011:
      if (rd == 0) return false;
      out = encode_i(kOpImm32, rd, 0, rd, imm6);
      return true;
    case 012: out = encode_i(kOpImm, rd, 0, 0, imm6); return true;
    case 013:
      if (rd == 2) {
        uint32_t imm = sign_extend(bit(c, 12) << 9 | bit(c, 6) << 4 | bit(c, 5) << 6 |
                                       field(c, 4, 3) << 7 | bit(c, 2) << 5,
                                   10);
        if (imm == 0) return false;
        out = encode_i(kOpImm, 2, 0, 2, imm);
        return true;
      }
      if (imm6 == 0) return false;
      out = (imm6 << 12) | rd << 7 | kLui;
      return true;
    case 014: {
      unsigned rd_alu = rs1_short;
      switch (field(c, 11, 10)) {
        case 0: out = encode_i(kOpImm, rd_alu, 5, rd_alu, shamt); return true;
        case 1: out = encode_i(kOpImm, rd_alu, 5, rd_alu, 0x400 | shamt); return true;
        case 2: out = encode_i(kOpImm, rd_alu, 7, rd_alu, imm6); return true;
        default: {
          unsigned rs2_short = rd_short;
          unsigned select = field(c, 6, 5);
          if (bit(c, 12) == 0) {
            static const unsigned funct3s[4] = {0, 4, 6, 7};
            out = encode_r(kOp, rd_alu, funct3s[select], rd_alu, rs2_short, select == 0 ? 0x20 : 0);
            return true;
          }
          if (select > 1) return false;
          out = encode_r(kOp32, rd_alu, 0, rd_alu, rs2_short, select == 0 ? 0x20 : 0);
          return true;
        }
      }
    }
    case 015: out = encode_j(0, offset_j); return true;
    case 016: out = encode_b(0, rs1_short, 0, offset_b); return true;
    case 017: out = encode_b(1, rs1_short, 0, offset_b); return true;

    // QUADRANT 2
    case 020: out = encode_i(kOpImm, rd, 1, rd, shamt); return true;
    case 021: out = encode_i(kLoadFp, rd, 3, 2, offset_dsp); return true;
    case 022:
      if (rd == 0) return false;
      out = encode_i(kLoad, rd, 2, 2, offset_wsp);
      return true;
    case 023:
      if (rd == 0) return false;
      out = encode_i(kLoad, rd, 3, 2, offset_dsp);
      return true;
    case 024:
      if (bit(c, 12) == 0) {
        if (rs2 == 0) {
          if (rd == 0) return false;
          out = encode_i(kJalr, 0, 0, rd, 0);
        } else {
          out = encode_r(kOp, rd, 0, 0, rs2, 0);
        }
        return true;
      }
      if (rd == 0 && rs2 == 0) {
        out = 0x00100073;
      } else if (rs2 == 0) {
        out = encode_i(kJalr, 1, 0, rd, 0);
      } else {
        out = encode_r(kOp, rd, 0, rd, rs2, 0);
      }
      return true;
    case 025: out = encode_s(kStoreFp, 3, 2, rs2, offset_sdsp); return true;
    case 026: out = encode_s(kStore, 2, 2, rs2, offset_swsp); return true;
    case 027: out = encode_s(kStore, 3, 2, rs2, offset_sdsp); return true;

    default:
      return false;
  }
}

namespace {

// Expanded form, or false for an illegal instruction.
bool expanded_form(uint32_t raw, unsigned length, uint32_t& out) {
  if (length == 2) return model_expand(uint16_t(raw), out);
  out = raw;
  return decode32(raw).legal;
}

}  // namespace

unsigned model_fuse_kind(uint32_t first, uint32_t second) {
  uint32_t a = 0, b = 0;
  if (!expanded_form(first, model_length(first), a)) return kFuseNone;
  if (!expanded_form(second, model_length(second), b)) return kFuseNone;

  unsigned rd = field(a, 11, 7);
  if (rd == 0) return kFuseNone;
  unsigned opcode_a = field(a, 6, 0);
  unsigned opcode_b = field(b, 6, 0);
  unsigned rd_b = field(b, 11, 7);
  unsigned rs1_b = field(b, 19, 15);
  unsigned funct3_b = field(b, 14, 12);
  bool addi_rd_rd = opcode_b == kOpImm && funct3_b == 0 && rd_b == rd && rs1_b == rd;

  if (opcode_a == kLui && addi_rd_rd) return kFuseLuiAddi;
  if (opcode_a == kAuipc && addi_rd_rd) return kFuseAuipcAddi;
  if (opcode_a == kAuipc && opcode_b == kJalr && funct3_b == 0 && rs1_b == rd &&
      (rd_b == rd || rd_b == 0))
    return kFuseAuipcJalr;

  // slli rd, rs, 32 then srli rd, rd, 32
  bool slli_32 = opcode_a == kOpImm && field(a, 14, 12) == 1 && field(a, 31, 20) == 32;
  bool srli_32 = opcode_b == kOpImm && funct3_b == 5 && field(b, 31, 20) == 32 && rd_b == rd &&
                 rs1_b == rd;
  if (slli_32 && srli_32) return kFuseZext;
  return kFuseNone;
}

// DECODE

ModelUop Model::decode_one(uint32_t raw, uint64_t pc) {
  ModelUop uop;
  uop.pc = pc & kVaMask;
  uop.length = model_length(raw);
  uop.count = 1;
  if (uop.length == 2) raw &= 0xffff;

  uint32_t expanded = 0;
  bool legal = expanded_form(raw, uop.length, expanded);
  if (!legal) {
    uop.exc = kExcIllegal;
    uop.imm = raw;
    return uop;
  }
  Operands operands = decode32(expanded);
  uop.op = operands.op;
  uop.unit = model_op_unit(operands.op);
  uop.rd = operands.rd;
  uop.rs1 = operands.rs1;
  uop.rs2 = operands.rs2;
  uop.rs3 = operands.rs3;
  uop.rd_file = operands.rd_file;
  uop.rs1_file = operands.rs1_file;
  uop.rs2_file = operands.rs2_file;
  uop.rs3_file = operands.rs3_file;
  uop.imm = operands.imm;
  return uop;
}

// BREAKPOINTS

void Model::set_breakpoint(int index, bool enable, uint64_t address) {
  if (index < 0 || index >= int(kBreakpoints)) return;
  breakpoints_[index].enable = enable;
  breakpoints_[index].address = address & kVaMask & ~uint64_t(1);
}

bool Model::breakpoint_at(uint64_t pc) const {
  for (const Breakpoint& breakpoint : breakpoints_)
    if (breakpoint.enable && breakpoint.address == (pc & kVaMask & ~uint64_t(1))) return true;
  return false;
}

void Model::reset_stream() {
  has_previous_ = false;
  previous_taken_ = false;
  carry_valid_ = false;
  stopped_ = false;
}

// INSTRUCTION SPLIT

std::vector<ModelSlot> Model::split(const ModelBlock& block, const Fetch& fetch) {
  std::vector<ModelSlot> slots;
  error_.clear();
  if (stopped_) return slots;

  uint64_t start = block.start_pc & kVaMask;
  uint64_t window = start & ~uint64_t(31);
  unsigned start_hw = (start >> 1) & 15;
  unsigned end_hw = block.end_hw & 15;
  bool sequential = has_previous_ && !previous_taken_;
  bool carry_in = sequential && carry_valid_;

  // Predictor rules
  if (end_hw < start_hw) error_ = "end halfword below the start halfword";
  if (!block.taken && end_hw != 15) error_ = "a block that is not taken ends before halfword 15";
  if (sequential && (start_hw != 0 || window != ((previous_window_ + 32) & kVaMask)))
    error_ = "the block after a not-taken block does not start the next window";

  has_previous_ = true;
  previous_taken_ = block.taken;
  previous_window_ = window;
  uint16_t carried = carry_;
  carry_valid_ = false;

  // Fetch fault
  unsigned fault = block.fault != kFaultNone ? block.fault
                   : block.fill_error        ? unsigned(kFaultAccess)
                                             : unsigned(kFaultNone);
  if (fault != kFaultNone) {
    ModelSlot slot;
    slot.kind = kSlotFault;
    slot.pc = carry_in ? (window - 2) & kVaMask : start;
    slot.bkpt = breakpoint_at(slot.pc);
    slot.fault = fault;
    slot.fault_high = carry_in;
    slot.last = true;
    slot.seq = block.seq;
    slots.push_back(slot);
    stopped_ = true;
    return slots;
  }

  // Boundary walk
  int position = carry_in ? -1 : int(start_hw);
  while (position <= int(end_hw)) {
    uint64_t pc = (window + 2 * int64_t(position)) & kVaMask;
    uint16_t low = position < 0 ? carried : fetch(pc);
    ModelSlot slot;
    slot.pc = pc;
    slot.seq = block.seq;
    slot.bkpt = breakpoint_at(pc);
    if (model_length(low) == 2) {
      slot.bits = low;
      slot.compressed = true;
      slots.push_back(slot);
      position += 1;
      continue;
    }
    if (position == int(end_hw)) {
      if (!block.taken) {
        carry_valid_ = true;
        carry_ = low;
      } else {
        slot.kind = kSlotPartial;
        slot.bits = low;
        slots.push_back(slot);
      }
      break;
    }
    slot.bits = low | uint32_t(fetch((pc + 2) & kVaMask)) << 16;
    slot.straddler = position < 0;
    slots.push_back(slot);
    position += 2;
  }

  if (slots.empty()) {
    ModelSlot slot;
    slot.kind = kSlotEmpty;
    slot.pc = start;
    slot.seq = block.seq;
    slots.push_back(slot);
  }
  slots.back().last = true;

  // Fusion pairing
  for (size_t i = 0; i + 1 < slots.size(); ++i) {
    const ModelSlot& first = slots[i];
    const ModelSlot& second = slots[i + 1];
    if (first.kind != kSlotInst || second.kind != kSlotInst) continue;
    if (first.straddler || second.straddler || first.bkpt || second.bkpt) continue;
    if (model_fuse_kind(first.bits, second.bits) == kFuseNone) continue;
    slots[i].fuse_next = true;
    ++i;
  }
  return slots;
}

// MICRO-OPS

std::vector<ModelUop> Model::build(const std::vector<ModelSlot>& slots) {
  std::vector<ModelUop> uops;
  unsigned eliminated = 0;
  const ModelSlot* last_nop = nullptr;

  auto marker = [&](const ModelSlot& slot, unsigned exc, unsigned length) {
    ModelUop uop;
    uop.pc = slot.pc;
    uop.length = length;
    uop.count = 1 + eliminated;
    uop.exc = exc;
    uop.seq = slot.seq;
    eliminated = 0;
    return uop;
  };

  for (size_t i = 0; i < slots.size(); ++i) {
    const ModelSlot& slot = slots[i];
    unsigned length = slot.compressed ? 2 : 4;
    switch (slot.kind) {
      case kSlotEmpty:
        continue;
      case kSlotFault: {
        ModelUop uop = marker(slot, slot.fault, 2);
        uop.exc_high = slot.fault_high;
        uops.push_back(uop);
        continue;
      }
      case kSlotPartial:
        uops.push_back(marker(slot, slot.bkpt ? kExcBreakpoint : kExcPartial, 4));
        continue;
      default:
        break;
    }

    if (slot.bkpt) {
      uops.push_back(marker(slot, kExcBreakpoint, length));
      continue;
    }

    if (model_canonical_nop(slot.bits, length)) {
      if (!slot.straddler) {
        ++eliminated;
        last_nop = &slot;
        continue;
      }
      ModelUop uop;
      uop.pc = slot.pc;
      uop.length = length;
      uop.count = 1 + eliminated;
      uop.op = kOpNop;
      uop.unit = kUnitAlu;
      uop.seq = slot.seq;
      eliminated = 0;
      uops.push_back(uop);
      continue;
    }

    if (slot.fuse_next && i + 1 < slots.size()) {
      const ModelSlot& second = slots[i + 1];
      unsigned kind = model_fuse_kind(slot.bits, second.bits);
      uint32_t a = 0, b = 0;
      expanded_form(slot.bits, length, a);
      expanded_form(second.bits, second.compressed ? 2 : 4, b);
      ModelUop uop;
      uop.pc = slot.pc;
      uop.length = length + (second.compressed ? 2 : 4);
      uop.count = 2 + eliminated;
      uop.fuse = kind;
      uop.rd = field(a, 11, 7);
      uop.rd_file = kFileInt;
      switch (kind) {
        case kFuseLuiAddi: uop.op = kOpLi; break;
        case kFuseAuipcAddi: uop.op = kOpLa; break;
        case kFuseAuipcJalr: uop.op = field(b, 11, 7) == 0 ? kOpJumpFar : kOpCallFar; break;
        default: uop.op = kOpZextW; break;
      }
      if (kind == kFuseZext) {
        uop.rs1 = field(a, 19, 15);
        uop.rs1_file = kFileInt;
      } else {
        uop.imm = (a & 0xfffff000u) | field(b, 31, 20);
      }
      uop.unit = model_op_unit(uop.op);
      uop.seq = slot.seq;
      eliminated = 0;
      uops.push_back(uop);
      ++i;
      continue;
    }

    ModelUop uop = decode_one(slot.bits, slot.pc);
    uop.count = 1 + eliminated;
    uop.seq = slot.seq;
    eliminated = 0;
    uops.push_back(uop);
  }

  // Trailing nop run
  if (eliminated > 0) {
    ModelUop uop;
    uop.pc = last_nop->pc;
    uop.length = last_nop->compressed ? 2 : 4;
    uop.count = eliminated;
    uop.op = kOpNop;
    uop.unit = kUnitAlu;
    uop.seq = last_nop->seq;
    uops.push_back(uop);
  }
  return uops;
}

std::vector<ModelUop> Model::block(const ModelBlock& block, const Fetch& fetch) {
  return build(split(block, fetch));
}

// PRINTING

std::string ModelUop::str() const {
  static const char* const files = "-xf?";
  char text[256];
  std::snprintf(text, sizeof text,
                "pc=%llx len=%u cnt=%u fuse=%u unit=%u op=%s rd=%c%u rs1=%c%u rs2=%c%u rs3=%c%u "
                "imm=%08x exc=%u%s seq=%u",
                (unsigned long long)pc, length, count, fuse, unit, model_op_name(op),
                files[rd_file & 3], rd, files[rs1_file & 3], rs1, files[rs2_file & 3], rs2,
                files[rs3_file & 3], rs3, imm, exc, exc_high ? " high" : "", seq);
  return text;
}

bool ModelUop::operator==(const ModelUop& other) const {
  return pc == other.pc && length == other.length && count == other.count &&
         fuse == other.fuse && unit == other.unit && op == other.op && rd == other.rd &&
         rs1 == other.rs1 && rs2 == other.rs2 && rs3 == other.rs3 && rd_file == other.rd_file &&
         rs1_file == other.rs1_file && rs2_file == other.rs2_file &&
         rs3_file == other.rs3_file && imm == other.imm && exc == other.exc &&
         exc_high == other.exc_high && seq == other.seq;
}

std::string ModelSlot::str() const {
  static const char* const kinds[4] = {"inst", "fault", "partial", "empty"};
  char text[200];
  std::snprintf(text, sizeof text, "%s pc=%llx bits=%08x%s%s%s fault=%u%s%s%s seq=%u",
                kinds[kind & 3], (unsigned long long)pc, bits, compressed ? " c" : "",
                straddler ? " straddler" : "", bkpt ? " bkpt" : "", fault,
                fault_high ? " high" : "", fuse_next ? " fuse_next" : "", last ? " last" : "",
                seq);
  return text;
}

// COMMIT TRACES

std::vector<TraceBlock> blocks_from_trace(const std::vector<uint64_t>& commits,
                                          const Model::Fetch& fetch,
                                          const std::vector<size_t>& redirect_after) {
  std::vector<TraceBlock> blocks;
  if (commits.empty()) return blocks;
  std::vector<bool> redirect(commits.size(), false);
  for (size_t index : redirect_after)
    if (index < commits.size()) redirect[index] = true;

  TraceBlock current;
  current.block.start_pc = commits[0];
  current.restart = true;
  unsigned seq = 0;
  bool restart_next = false;

  auto close = [&](unsigned end_hw, bool taken, uint64_t next_pc, size_t next_commit,
                   uint64_t next_start) {
    current.block.end_hw = end_hw;
    current.block.taken = taken;
    current.block.next_pc = taken ? next_pc : 0;
    current.block.seq = seq;
    seq = (seq + 1) % 64;
    blocks.push_back(current);
    current = TraceBlock();
    current.block.start_pc = next_start;
    current.first_commit = next_commit;
    current.restart = restart_next;
    restart_next = false;
  };

  for (size_t i = 0; i < commits.size(); ++i) {
    uint64_t pc = commits[i];
    unsigned length = model_length(fetch(pc));
    uint64_t last_halfword = pc + length - 2;
    uint64_t sequential_pc = pc + length;
    bool final = i + 1 == commits.size();
    uint64_t next = final ? sequential_pc : commits[i + 1];

    // A straddler closes the block of its first halfword
    if ((last_halfword >> 5) != (pc >> 5)) close(15, false, 0, i, last_halfword & ~uint64_t(31));

    unsigned end_hw = (last_halfword >> 1) & 15;
    if (final || redirect[i] || next != sequential_pc) {
      restart_next = redirect[i];
      close(end_hw, true, next, i + 1, next);
    } else if ((next >> 5) != (last_halfword >> 5)) {
      close(15, false, 0, i + 1, next);
    }
  }
  return blocks;
}

CommitCheck check_commits(const std::vector<ModelUop>& uops, const std::vector<uint64_t>& commits,
                          const Model::Fetch& fetch, bool require_all, size_t first_commit) {
  CommitCheck check;
  size_t at = first_commit;
  auto fail = [&](size_t index, const std::string& what) {
    std::ostringstream text;
    text << "micro-op " << index << " (" << uops[index].str() << ") at commit " << at << ": "
         << what;
    check.ok = false;
    check.error = text.str();
  };

  for (size_t index = 0; index < uops.size(); ++index) {
    const ModelUop& uop = uops[index];
    if (uop.exc != kExcNone) {
      fail(index, "exception micro-op on the correct path");
      break;
    }
    unsigned own = uop.fuse != kFuseNone ? 2 : 1;
    if (uop.count < own) {
      fail(index, "count below the instructions it holds");
      break;
    }
    if (at + uop.count > commits.size()) {
      fail(index, "runs past the end of the trace");
      break;
    }
    bool good = true;
    for (unsigned nop = 0; nop < uop.count - own && good; ++nop) {
      uint64_t pc = commits[at + nop];
      uint16_t low = fetch(pc);
      unsigned length = model_length(low);
      uint32_t raw = length == 2 ? low : low | uint32_t(fetch(pc + 2)) << 16;
      if (!model_canonical_nop(raw, length)) {
        fail(index, "eliminated commit is not a canonical nop");
        good = false;
      }
    }
    if (!good) break;
    size_t own_commit = at + uop.count - own;
    if (commits[own_commit] != uop.pc) {
      std::ostringstream text;
      text << "commit pc " << std::hex << commits[own_commit] << " expected";
      fail(index, text.str());
      break;
    }
    if (own == 2) {
      unsigned first_length = model_length(fetch(uop.pc));
      if (commits[own_commit + 1] != uop.pc + first_length) {
        fail(index, "second instruction of the pair is not the next commit");
        break;
      }
    }
    at += uop.count;
    ++check.uops;
  }
  check.commits = at - first_commit;
  if (check.ok && require_all && at != commits.size()) {
    std::ostringstream text;
    text << "stream ends at commit " << at << " of " << commits.size();
    check.ok = false;
    check.error = text.str();
  }
  return check;
}

// PACKED FORMS

namespace {

uint64_t read_bits(const uint32_t* words, unsigned position, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned at = position + i;
    value |= uint64_t((words[at / 32] >> (at % 32)) & 1) << i;
  }
  return value;
}

}  // namespace

ModelUop model_unpack_uop(const uint32_t* words, unsigned offset) {
  ModelUop uop;
  auto get = [&](unsigned high, unsigned low) {
    return read_bits(words, offset + low, high - low + 1);
  };
  uop.pc = get(133, 95);
  uop.length = unsigned(get(94, 91));
  uop.count = unsigned(get(90, 86));
  uop.fuse = unsigned(get(85, 83));
  uop.unit = unsigned(get(82, 79));
  uop.op = unsigned(get(78, 71));
  uop.rd = unsigned(get(70, 66));
  uop.rs1 = unsigned(get(65, 61));
  uop.rs2 = unsigned(get(60, 56));
  uop.rs3 = unsigned(get(55, 51));
  uop.rd_file = unsigned(get(50, 49));
  uop.rs1_file = unsigned(get(48, 47));
  uop.rs2_file = unsigned(get(46, 45));
  uop.rs3_file = unsigned(get(44, 43));
  uop.imm = uint32_t(get(42, 11));
  uop.exc = unsigned(get(10, 8));
  uop.exc_high = get(7, 7);
  uop.seq = unsigned(get(5, 0));
  return uop;
}

ModelSlot model_unpack_slot(const uint32_t* words, unsigned offset) {
  ModelSlot slot;
  auto get = [&](unsigned high, unsigned low) {
    return read_bits(words, offset + low, high - low + 1);
  };
  slot.kind = unsigned(get(86, 85));
  slot.pc = get(84, 46);
  slot.bits = uint32_t(get(45, 14));
  slot.compressed = get(13, 13);
  slot.straddler = get(12, 12);
  slot.bkpt = get(11, 11);
  slot.fault = unsigned(get(10, 9));
  slot.fault_high = get(8, 8);
  slot.fuse_next = get(7, 7);
  slot.last = get(6, 6);
  slot.seq = unsigned(get(5, 0));
  return slot;
}
