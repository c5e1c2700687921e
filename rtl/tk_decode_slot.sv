// One aligned slot to one unfused micro-op.
module tk_decode_slot
  import tk_pkg::*;
  import tk_isa_pkg::*;
(
    // ASSERTION SAMPLING
    input logic clk_i,
    // The reset is sampled only through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic valid_i, // the slot holds an instruction for D1

    // The fusion and block-end flags are consumed by the group logic.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t             slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output uop_t              uop_o,
    output logic              nop_o,          // canonical nop that may be eliminated
    output logic              illegal_o,      // uop_o is decoded as if legal
    output logic  [IMM_W-1:0] illegal_imm_o,  // immediate of the illegal-instruction micro-op
    output logic  [     31:0] inst_o          // expanded form
);

  localparam logic [2:0] RM_RESERVED_5 = 3'd5;
  localparam logic [2:0] RM_RESERVED_6 = 3'd6;
  localparam logic [1:0] FMT_D = 2'b01;
  localparam logic [LENGTH_W-1:0] LENGTH_HALF = LENGTH_W'(2);
  localparam logic [LENGTH_W-1:0] LENGTH_FULL = LENGTH_W'(4);

  expand_t expanded;
  logic [31:0] inst;

  // FIELDS
  logic [6:0] opc;
  logic [2:0] f3;
  logic [6:0] f7;
  logic [4:0] f5;
  logic [1:0] fmt;
  logic double;
  reg_t rd;
  reg_t rs1;
  reg_t rs2;
  reg_t rs3;
  logic [IMM_W-1:0] imm_i;
  logic [IMM_W-1:0] imm_s;
  logic [IMM_W-1:0] imm_b;
  logic [IMM_W-1:0] imm_u;
  logic [IMM_W-1:0] imm_j;
  logic [IMM_W-1:0] shamt64;
  logic [IMM_W-1:0] shamt32;
  logic [IMM_W-1:0] field12;

  // DECODE RESULT
  op_e op;
  unit_e unit;
  logic legal;
  logic rm_used;
  logic rs1_uimm;
  regfile_e rd_file;
  regfile_e rs1_file;
  regfile_e rs2_file;
  regfile_e rs3_file;
  logic [IMM_W-1:0] imm;

  assign expanded = expand(slot_i.bits);
  assign inst = expanded.inst;
  assign inst_o = inst;

  assign opc = inst[6:0];
  assign f3 = inst[14:12];
  assign f7 = inst[31:25];
  assign f5 = inst[31:27];
  assign fmt = inst[26:25];
  assign double = fmt == FMT_D;
  assign rd = inst[11:7];
  assign rs1 = inst[19:15];
  assign rs2 = inst[24:20];
  assign rs3 = inst[31:27];

  assign imm_i = {{20{inst[31]}}, inst[31:20]};
  assign imm_s = {{20{inst[31]}}, inst[31:25], inst[11:7]};
  assign imm_b = {{20{inst[31]}}, inst[7], inst[30:25], inst[11:8], 1'b0};
  assign imm_u = {inst[31:12], 12'h000};
  assign imm_j = {{12{inst[31]}}, inst[19:12], inst[20], inst[30:21], 1'b0};
  assign shamt64 = {26'h0000000, inst[25:20]};
  assign shamt32 = {27'h0000000, inst[24:20]};
  assign field12 = {20'h00000, inst[31:20]};

  // OPERATION AND OPERANDS
  always_comb begin
    op = OP_NONE;
    unit = UNIT_NONE;
    legal = 1'b0;
    rm_used = 1'b0;
    rs1_uimm = 1'b0;
    rd_file = RF_NONE;
    rs1_file = RF_NONE;
    rs2_file = RF_NONE;
    rs3_file = RF_NONE;
    imm = '0;

    case (opc)
      OPC_LUI, OPC_AUIPC: begin
        op = opc == OPC_LUI ? OP_LUI : OP_AUIPC;
        unit = UNIT_ALU;
        legal = 1'b1;
        rd_file = RF_INT;
        imm = imm_u;
      end

      OPC_JAL: begin
        op = OP_JAL;
        unit = UNIT_JUMP;
        legal = 1'b1;
        rd_file = RF_INT;
        imm = imm_j;
      end

      OPC_JALR: begin
        op = OP_JALR;
        unit = UNIT_JUMP;
        legal = f3 == 3'b000;
        rd_file = RF_INT;
        rs1_file = RF_INT;
        imm = imm_i;
      end

      OPC_BRANCH: begin
        unit = UNIT_BRANCH;
        legal = 1'b1;
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        imm = imm_b;
        case (f3)
          3'b000:  op = OP_BEQ;
          3'b001:  op = OP_BNE;
          3'b100:  op = OP_BLT;
          3'b101:  op = OP_BGE;
          3'b110:  op = OP_BLTU;
          3'b111:  op = OP_BGEU;
          default: legal = 1'b0;
        endcase
      end

      OPC_LOAD: begin
        unit = UNIT_LOAD;
        legal = 1'b1;
        rd_file = RF_INT;
        rs1_file = RF_INT;
        imm = imm_i;
        case (f3)
          3'b000:  op = OP_LB;
          3'b001:  op = OP_LH;
          3'b010:  op = OP_LW;
          3'b011:  op = OP_LD;
          3'b100:  op = OP_LBU;
          3'b101:  op = OP_LHU;
          3'b110:  op = OP_LWU;
          default: legal = 1'b0;
        endcase
      end

      OPC_STORE: begin
        unit = UNIT_STORE;
        legal = !f3[2];
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        imm = imm_s;
        case (f3[1:0])
          2'b00:   op = OP_SB;
          2'b01:   op = OP_SH;
          2'b10:   op = OP_SW;
          default: op = OP_SD;
        endcase
      end

      OPC_OP_IMM: begin
        unit = UNIT_ALU;
        legal = 1'b1;
        rd_file = RF_INT;
        rs1_file = RF_INT;
        imm = imm_i;
        case (f3)
          3'b000: op = OP_ADDI;
          3'b010: op = OP_SLTI;
          3'b011: op = OP_SLTIU;
          3'b100: op = OP_XORI;
          3'b110: op = OP_ORI;
          3'b111: op = OP_ANDI;
          3'b001: begin
            op = OP_SLLI;
            legal = inst[31:26] == 6'b000000;
            imm = shamt64;
          end
          default: begin
            op = inst[30] ? OP_SRAI : OP_SRLI;
            legal = {inst[31], inst[29:26]} == 5'b00000;
            imm = shamt64;
          end
        endcase
      end

      OPC_OP_IMM_32: begin
        unit = UNIT_ALU;
        rd_file = RF_INT;
        rs1_file = RF_INT;
        imm = shamt32;
        case (f3)
          3'b000: begin
            op = OP_ADDIW;
            legal = 1'b1;
            imm = imm_i;
          end
          3'b001: begin
            op = OP_SLLIW;
            legal = f7 == 7'b0000000;
          end
          3'b101: begin
            op = inst[30] ? OP_SRAIW : OP_SRLIW;
            legal = {f7[6], f7[4:0]} == 6'b000000;
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_OP: begin
        rd_file = RF_INT;
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        legal = 1'b1;
        unit = UNIT_ALU;
        case (f7)
          7'b0000000: begin
            case (f3)
              3'b000:  op = OP_ADD;
              3'b001:  op = OP_SLL;
              3'b010:  op = OP_SLT;
              3'b011:  op = OP_SLTU;
              3'b100:  op = OP_XOR;
              3'b101:  op = OP_SRL;
              3'b110:  op = OP_OR;
              default: op = OP_AND;
            endcase
          end
          7'b0100000: begin
            case (f3)
              3'b000:  op = OP_SUB;
              3'b101:  op = OP_SRA;
              default: legal = 1'b0;
            endcase
          end
          7'b0000001: begin
            unit = f3[2] ? UNIT_DIV : UNIT_MUL;
            case (f3)
              3'b000:  op = OP_MUL;
              3'b001:  op = OP_MULH;
              3'b010:  op = OP_MULHSU;
              3'b011:  op = OP_MULHU;
              3'b100:  op = OP_DIV;
              3'b101:  op = OP_DIVU;
              3'b110:  op = OP_REM;
              default: op = OP_REMU;
            endcase
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_OP_32: begin
        rd_file = RF_INT;
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        legal = 1'b1;
        unit = UNIT_ALU;
        case (f7)
          7'b0000000: begin
            case (f3)
              3'b000:  op = OP_ADDW;
              3'b001:  op = OP_SLLW;
              3'b101:  op = OP_SRLW;
              default: legal = 1'b0;
            endcase
          end
          7'b0100000: begin
            case (f3)
              3'b000:  op = OP_SUBW;
              3'b101:  op = OP_SRAW;
              default: legal = 1'b0;
            endcase
          end
          7'b0000001: begin
            unit = f3[2] ? UNIT_DIV : UNIT_MUL;
            case (f3)
              3'b000:  op = OP_MULW;
              3'b100:  op = OP_DIVW;
              3'b101:  op = OP_DIVUW;
              3'b110:  op = OP_REMW;
              3'b111:  op = OP_REMUW;
              default: legal = 1'b0;
            endcase
          end
          default: legal = 1'b0;
        endcase
      end

      // The reserved fence fields are ignored, as the base ISA requires.
      OPC_MISC_MEM: begin
        unit = UNIT_SYSTEM;
        case (f3)
          3'b000: begin
            op = OP_FENCE;
            legal = 1'b1;
            imm = field12;
          end
          3'b001: begin
            op = OP_FENCE_I;
            legal = 1'b1;
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_SYSTEM: begin
        if (f3 == 3'b000) begin
          unit  = UNIT_SYSTEM;
          legal = 1'b1;
          if (f7 == 7'b0001001 && rd == REG_ZERO) begin
            op = OP_SFENCE_VMA;
            rs1_file = RF_INT;
            rs2_file = RF_INT;
          end else begin
            case (inst)
              32'h0000_0073: op = OP_ECALL;
              32'h0010_0073: op = OP_EBREAK;
              32'h1020_0073: op = OP_SRET;
              32'h3020_0073: op = OP_MRET;
              32'h1050_0073: op = OP_WFI;
              default: legal = 1'b0;
            endcase
          end
        end else begin
          unit = UNIT_CSR;
          legal = f3 != 3'b100;
          rd_file = RF_INT;
          rs1_file = f3[2] ? RF_NONE : RF_INT;
          rs1_uimm = f3[2];
          imm = field12;
          case (f3[1:0])
            2'b01:   op = f3[2] ? OP_CSRRWI : OP_CSRRW;
            2'b10:   op = f3[2] ? OP_CSRRSI : OP_CSRRS;
            default: op = f3[2] ? OP_CSRRCI : OP_CSRRC;
          endcase
        end
      end

      OPC_AMO: begin
        unit = UNIT_AMO;
        legal = f3[2:1] == 2'b01;
        rd_file = RF_INT;
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        imm = {30'h00000000, inst[26:25]};
        case (f5)
          5'b00010: begin
            op = f3[0] ? OP_LR_D : OP_LR_W;
            rs2_file = RF_NONE;
            legal = legal && rs2 == REG_ZERO;
          end
          5'b00011: op = f3[0] ? OP_SC_D : OP_SC_W;
          5'b00001: op = f3[0] ? OP_AMOSWAP_D : OP_AMOSWAP_W;
          5'b00000: op = f3[0] ? OP_AMOADD_D : OP_AMOADD_W;
          5'b00100: op = f3[0] ? OP_AMOXOR_D : OP_AMOXOR_W;
          5'b01100: op = f3[0] ? OP_AMOAND_D : OP_AMOAND_W;
          5'b01000: op = f3[0] ? OP_AMOOR_D : OP_AMOOR_W;
          5'b10000: op = f3[0] ? OP_AMOMIN_D : OP_AMOMIN_W;
          5'b10100: op = f3[0] ? OP_AMOMAX_D : OP_AMOMAX_W;
          5'b11000: op = f3[0] ? OP_AMOMINU_D : OP_AMOMINU_W;
          5'b11100: op = f3[0] ? OP_AMOMAXU_D : OP_AMOMAXU_W;
          default:  legal = 1'b0;
        endcase
      end

      OPC_LOAD_FP: begin
        op = f3[0] ? OP_FLD : OP_FLW;
        unit = UNIT_LOAD;
        legal = f3[2:1] == 2'b01;
        rd_file = RF_FP;
        rs1_file = RF_INT;
        imm = imm_i;
      end

      OPC_STORE_FP: begin
        op = f3[0] ? OP_FSD : OP_FSW;
        unit = UNIT_STORE;
        legal = f3[2:1] == 2'b01;
        rs1_file = RF_INT;
        rs2_file = RF_FP;
        imm = imm_s;
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        unit = UNIT_FPU;
        legal = !fmt[1];
        rm_used = 1'b1;
        rd_file = RF_FP;
        rs1_file = RF_FP;
        rs2_file = RF_FP;
        rs3_file = RF_FP;
        case (opc[3:2])
          2'b00:   op = double ? OP_FMADD_D : OP_FMADD_S;
          2'b01:   op = double ? OP_FMSUB_D : OP_FMSUB_S;
          2'b10:   op = double ? OP_FNMSUB_D : OP_FNMSUB_S;
          default: op = double ? OP_FNMADD_D : OP_FNMADD_S;
        endcase
      end

      OPC_OP_FP: begin
        unit = UNIT_FPU;
        legal = !fmt[1];
        rd_file = RF_FP;
        rs1_file = RF_FP;
        rs2_file = RF_FP;
        case (f5)
          5'b00000: begin
            op = double ? OP_FADD_D : OP_FADD_S;
            rm_used = 1'b1;
          end
          5'b00001: begin
            op = double ? OP_FSUB_D : OP_FSUB_S;
            rm_used = 1'b1;
          end
          5'b00010: begin
            op = double ? OP_FMUL_D : OP_FMUL_S;
            rm_used = 1'b1;
          end
          5'b00011: begin
            op = double ? OP_FDIV_D : OP_FDIV_S;
            unit = UNIT_FDIV;
            rm_used = 1'b1;
          end
          5'b01011: begin
            op = double ? OP_FSQRT_D : OP_FSQRT_S;
            unit = UNIT_FDIV;
            rm_used = 1'b1;
            rs2_file = RF_NONE;
            legal = legal && rs2 == REG_ZERO;
          end
          5'b00100: begin
            legal = legal && f3 < 3'b011;
            case (f3[1:0])
              2'b00:   op = double ? OP_FSGNJ_D : OP_FSGNJ_S;
              2'b01:   op = double ? OP_FSGNJN_D : OP_FSGNJN_S;
              default: op = double ? OP_FSGNJX_D : OP_FSGNJX_S;
            endcase
          end
          5'b00101: begin
            legal = legal && f3[2:1] == 2'b00;
            op = f3[0] ? (double ? OP_FMAX_D : OP_FMAX_S) : (double ? OP_FMIN_D : OP_FMIN_S);
          end
          5'b01000: begin
            op = double ? OP_FCVT_D_S : OP_FCVT_S_D;
            rm_used = 1'b1;
            rs2_file = RF_NONE;
            legal = legal && rs2 == (double ? 5'd0 : 5'd1);
          end
          5'b10100: begin
            rd_file = RF_INT;
            legal   = legal && f3 < 3'b011;
            case (f3[1:0])
              2'b00:   op = double ? OP_FLE_D : OP_FLE_S;
              2'b01:   op = double ? OP_FLT_D : OP_FLT_S;
              default: op = double ? OP_FEQ_D : OP_FEQ_S;
            endcase
          end
          5'b11000: begin
            rd_file = RF_INT;
            rs2_file = RF_NONE;
            rm_used = 1'b1;
            legal = legal && rs2[4:2] == 3'b000;
            case (rs2[1:0])
              2'b00:   op = double ? OP_FCVT_W_D : OP_FCVT_W_S;
              2'b01:   op = double ? OP_FCVT_WU_D : OP_FCVT_WU_S;
              2'b10:   op = double ? OP_FCVT_L_D : OP_FCVT_L_S;
              default: op = double ? OP_FCVT_LU_D : OP_FCVT_LU_S;
            endcase
          end
          5'b11010: begin
            rs1_file = RF_INT;
            rs2_file = RF_NONE;
            rm_used = 1'b1;
            legal = legal && rs2[4:2] == 3'b000;
            case (rs2[1:0])
              2'b00:   op = double ? OP_FCVT_D_W : OP_FCVT_S_W;
              2'b01:   op = double ? OP_FCVT_D_WU : OP_FCVT_S_WU;
              2'b10:   op = double ? OP_FCVT_D_L : OP_FCVT_S_L;
              default: op = double ? OP_FCVT_D_LU : OP_FCVT_S_LU;
            endcase
          end
          5'b11100: begin
            rd_file = RF_INT;
            rs2_file = RF_NONE;
            legal = legal && rs2 == REG_ZERO && f3[2:1] == 2'b00;
            op = f3[0] ? (double ? OP_FCLASS_D : OP_FCLASS_S) : (double ? OP_FMV_X_D : OP_FMV_X_W);
          end
          5'b11110: begin
            rs1_file = RF_INT;
            rs2_file = RF_NONE;
            legal = legal && rs2 == REG_ZERO && f3 == 3'b000;
            op = double ? OP_FMV_D_X : OP_FMV_W_X;
          end
          default: legal = 1'b0;
        endcase
      end

      default: legal = 1'b0;
    endcase

    // Rounding modes 5 and 6 are reserved. The dynamic mode (7) is checked when
    // the instruction executes.
    if (rm_used) begin
      imm = {29'h00000000, f3};
      if (f3 == RM_RESERVED_5 || f3 == RM_RESERVED_6) begin
        legal = 1'b0;
      end
    end
  end

  // MICRO-OP ASSEMBLY
  // Legality is applied in the decoder's second stage, so the fields never
  // wait for the deepest cone of the decode. The nop test may come first
  // because both canonical nops are legal.
  assign illegal_imm_o = slot_i.compressed ? {16'h0000, slot_i.bits[15:0]} : slot_i.bits;

  always_comb begin
    uop_o = '0;
    uop_o.pc = slot_i.pc;
    uop_o.length = slot_i.compressed ? LENGTH_HALF : LENGTH_FULL;
    uop_o.count = COUNT_W'(1);
    uop_o.seq = slot_i.seq;
    nop_o = 1'b0;
    illegal_o = 1'b0;

    case (slot_i.kind)
      SLOT_INST: begin
        if (slot_i.bkpt) begin
          uop_o.exc = EXC_BREAKPOINT;
        end else if (is_nop(slot_i.bits)) begin
          uop_o.op = OP_NOP;
          uop_o.unit = UNIT_ALU;
          nop_o = !slot_i.straddler;
        end else begin
          illegal_o  = expanded.illegal || !legal;
          uop_o.op   = op;
          uop_o.unit = unit;
          uop_o.imm  = imm;
          if (rd_file == RF_FP || (rd_file == RF_INT && rd != REG_ZERO)) begin
            uop_o.rd = rd;
            uop_o.rd_file = rd_file;
          end
          if (rs1_file != RF_NONE || rs1_uimm) begin
            uop_o.rs1 = rs1;
            uop_o.rs1_file = rs1_file;
          end
          if (rs2_file != RF_NONE) begin
            uop_o.rs2 = rs2;
            uop_o.rs2_file = rs2_file;
          end
          if (rs3_file != RF_NONE) begin
            uop_o.rs3 = rs3;
            uop_o.rs3_file = rs3_file;
          end
        end
      end

      SLOT_FAULT: begin
        uop_o.length = LENGTH_HALF;
        uop_o.exc = slot_i.fault == FAULT_ACCESS ? EXC_ACCESS_FAULT : EXC_PAGE_FAULT;
        uop_o.exc_high = slot_i.fault_high;
      end

      SLOT_PARTIAL: begin
        uop_o.length = LENGTH_FULL;
        uop_o.exc = slot_i.bkpt ? EXC_BREAKPOINT : EXC_PARTIAL;
      end

      SLOT_EMPTY: ;
      default: ;
    endcase
  end

  // ASSERTIONS
  `include "tk_assert.svh"

`ifndef SYNTHESIS
  logic inst_slot;

  assign inst_slot = slot_i.kind == SLOT_INST;

  `TK_ASSERT(outputs_known_a, valid_i |-> !$isunknown({uop_o, nop_o, illegal_o, illegal_imm_o,
                                                       inst_o}))
  `TK_ASSERT(compressed_matches_bits_a,
             valid_i && inst_slot |-> slot_i.compressed == (slot_i.bits[1:0] != 2'b11))
  `TK_ASSERT(compressed_in_low_half_a, valid_i && slot_i.compressed |-> slot_i.bits[31:16] == '0)
  `TK_ASSERT(full_length_unexpanded_a,
             valid_i && inst_slot && !slot_i.compressed |-> inst_o == slot_i.bits)
  `TK_ASSERT(expanded_is_full_a, valid_i && inst_slot && !expanded.illegal |-> inst_o[1:0] == 2'b11)
  `TK_ASSERT(
      length_of_instruction_a,
      valid_i && inst_slot |-> uop_o.length == (slot_i.compressed ? LENGTH_HALF : LENGTH_FULL))
  `TK_ASSERT(length_of_partial_a,
             valid_i && slot_i.kind == SLOT_PARTIAL |-> uop_o.length == LENGTH_FULL)
  `TK_ASSERT(length_of_fault_a,
             valid_i && slot_i.kind == SLOT_FAULT |-> uop_o.length == LENGTH_HALF)
  `TK_ASSERT(one_count_a, valid_i |-> uop_o.count == COUNT_W'(1))
  `TK_ASSERT(nop_only_plain_a,
             valid_i && nop_o |-> inst_slot && !slot_i.bkpt && !slot_i.straddler && !illegal_o)
  `TK_ASSERT(illegal_only_plain_a, valid_i && illegal_o |-> inst_slot && !slot_i.bkpt)
  `TK_ASSERT(exception_without_operation_a,
             valid_i && uop_o.exc != EXC_NONE |-> uop_o.op == OP_NONE && uop_o.rd_file == RF_NONE)
  `TK_ASSERT(no_zero_destination_a, valid_i && uop_o.rd_file == RF_INT |-> uop_o.rd != REG_ZERO)
  `TK_ASSERT(illegal_immediate_width_a,
             valid_i && slot_i.compressed |-> illegal_imm_o[IMM_W-1:16] == '0)

  `TK_COVER(compressed_c, valid_i && inst_slot && slot_i.compressed)
  `TK_COVER(nop_c, valid_i && nop_o)
  `TK_COVER(illegal_c, valid_i && illegal_o)
`endif

endmodule
