// RISC-V encodings, compressed expansion and fusion pairing shared by aligner and decoder.
package tk_isa_pkg;

  import tk_pkg::*;

  // MAJOR OPCODES
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  localparam logic [31:0] INST_NOP = 32'h0000_0013;  // addi x0, x0, 0
  localparam logic [15:0] C_NOP = 16'h0001;
  localparam logic [31:0] INST_EBREAK = 32'h0010_0073;
  localparam logic [11:0] SHAMT_32 = 12'h020;  // funct6 000000, shamt 32

  localparam reg_t REG_ZERO = 5'd0;
  localparam reg_t REG_RA = 5'd1;
  localparam reg_t REG_SP = 5'd2;

  typedef struct packed {
    logic illegal;
    logic [31:0] inst;
  } expand_t;

  // Canonical nops are addi x0, x0, 0 and c.nop, matched on the raw bits.
  // c.li x0, 0 expands to the same word but is a hint, so it decodes as addi.
  function automatic logic is_nop(input logic [31:0] raw);
    return raw[1:0] == 2'b11 ? raw == INST_NOP : raw[15:0] == C_NOP;
  endfunction

  // 32-BIT ENCODERS
  function automatic logic [31:0] enc_r(input logic [6:0] f7, input reg_t rs2, input reg_t rs1,
                                        input logic [2:0] f3, input reg_t rd,
                                        input logic [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] enc_i(input logic [11:0] imm, input reg_t rs1,
                                        input logic [2:0] f3, input reg_t rd,
                                        input logic [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] enc_s(input logic [11:0] imm, input reg_t rs2, input reg_t rs1,
                                        input logic [2:0] f3, input logic [6:0] opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  function automatic logic [31:0] enc_b(input logic [12:1] imm, input reg_t rs1,
                                        input logic [2:0] f3);
    return {imm[12], imm[10:5], REG_ZERO, rs1, f3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(input logic [20:1] imm, input reg_t rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // COMPRESSED EXPANSION
  // Reserved and RV32-only encodings come back illegal with the halfword
  // zero-extended, so the expanded form never looks like a 32-bit instruction.
  function automatic expand_t expand(input logic [31:0] raw);
    expand_t result;
    reg_t rd;
    reg_t rs2;
    reg_t rd_short;
    reg_t rs1_short;
    logic [11:0] imm6;
    logic [5:0] shamt;
    logic [20:1] jump_offset;
    logic [12:1] branch_offset;

    rd = raw[11:7];
    rs2 = raw[6:2];
    rd_short = {2'b01, raw[4:2]};
    rs1_short = {2'b01, raw[9:7]};
    imm6 = {{7{raw[12]}}, raw[6:2]};
    shamt = {raw[12], raw[6:2]};
    jump_offset = {{10{raw[12]}}, raw[8], raw[10:9], raw[6], raw[7], raw[2], raw[11], raw[5:3]};
    branch_offset = {{5{raw[12]}}, raw[6:5], raw[2], raw[11:10], raw[4:3]};

    result.illegal = 1'b0;
    result.inst = raw;

    if (raw[1:0] != 2'b11) begin
      result.inst = {16'h0000, raw[15:0]};
      case ({
        raw[15:13], raw[1:0]
      })
        // Quadrant 0
        5'b000_00: begin
          result.inst = enc_i(
              {
                2'b00, raw[10:7], raw[12:11], raw[5], raw[6], 2'b00
              },
              REG_SP,
              3'b000,
              rd_short,
              OPC_OP_IMM
          );
          result.illegal = raw[12:5] == 8'h00;
        end
        5'b001_00:
        result.inst =
            enc_i({4'h0, raw[6:5], raw[12:10], 3'b000}, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
        5'b010_00:
        result.inst = enc_i({5'h00, raw[5], raw[12:10], raw[6], 2'b00}, rs1_short, 3'b010, rd_short,
                            OPC_LOAD);
        5'b011_00:
        result.inst =
            enc_i({4'h0, raw[6:5], raw[12:10], 3'b000}, rs1_short, 3'b011, rd_short, OPC_LOAD);
        5'b100_00: result.illegal = 1'b1;
        5'b101_00:
        result.inst =
            enc_s({4'h0, raw[6:5], raw[12:10], 3'b000}, rd_short, rs1_short, 3'b011, OPC_STORE_FP);
        5'b110_00:
        result.inst = enc_s({5'h00, raw[5], raw[12:10], raw[6], 2'b00}, rd_short, rs1_short, 3'b010,
                            OPC_STORE);
        5'b111_00:
        result.inst =
            enc_s({4'h0, raw[6:5], raw[12:10], 3'b000}, rd_short, rs1_short, 3'b011, OPC_STORE);

        // Quadrant 1
        5'b000_01: result.inst = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM);
        5'b001_01: begin
          result.inst = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM_32);
          result.illegal = rd == REG_ZERO;
        end
        5'b010_01: result.inst = enc_i(imm6, REG_ZERO, 3'b000, rd, OPC_OP_IMM);
        5'b011_01: begin
          if (rd == REG_SP) begin
            result.inst = enc_i(
                {
                  {3{raw[12]}}, raw[4:3], raw[5], raw[2], raw[6], 4'h0
                },
                REG_SP,
                3'b000,
                REG_SP,
                OPC_OP_IMM
            );
          end else begin
            result.inst = {{15{raw[12]}}, raw[6:2], rd, OPC_LUI};
          end
          result.illegal = shamt == 6'd0;
        end
        5'b100_01: begin
          case (raw[11:10])
            2'b00:
            result.inst = enc_i({6'b000000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
            2'b01:
            result.inst = enc_i({6'b010000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
            2'b10: result.inst = enc_i(imm6, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
            default: begin
              case ({
                raw[12], raw[6:5]
              })
                3'b000:
                result.inst = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP);
                3'b001:
                result.inst = enc_r(7'b0000000, rd_short, rs1_short, 3'b100, rs1_short, OPC_OP);
                3'b010:
                result.inst = enc_r(7'b0000000, rd_short, rs1_short, 3'b110, rs1_short, OPC_OP);
                3'b011:
                result.inst = enc_r(7'b0000000, rd_short, rs1_short, 3'b111, rs1_short, OPC_OP);
                3'b100:
                result.inst = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                3'b101:
                result.inst = enc_r(7'b0000000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                default: result.illegal = 1'b1;
              endcase
            end
          endcase
        end
        5'b101_01: result.inst = enc_j(jump_offset, REG_ZERO);
        5'b110_01: result.inst = enc_b(branch_offset, rs1_short, 3'b000);
        5'b111_01: result.inst = enc_b(branch_offset, rs1_short, 3'b001);

        // Quadrant 2
        5'b000_10: result.inst = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);
        5'b001_10:
        result.inst =
            enc_i({3'b000, raw[4:2], raw[12], raw[6:5], 3'b000}, REG_SP, 3'b011, rd, OPC_LOAD_FP);
        5'b010_10: begin
          result.inst =
              enc_i({4'h0, raw[3:2], raw[12], raw[6:4], 2'b00}, REG_SP, 3'b010, rd, OPC_LOAD);
          result.illegal = rd == REG_ZERO;
        end
        5'b011_10: begin
          result.inst =
              enc_i({3'b000, raw[4:2], raw[12], raw[6:5], 3'b000}, REG_SP, 3'b011, rd, OPC_LOAD);
          result.illegal = rd == REG_ZERO;
        end
        5'b100_10: begin
          if (rs2 == REG_ZERO) begin
            if (!raw[12]) begin
              result.inst = enc_i(12'h000, rd, 3'b000, REG_ZERO, OPC_JALR);
              result.illegal = rd == REG_ZERO;
            end else if (rd == REG_ZERO) begin
              result.inst = INST_EBREAK;
            end else begin
              result.inst = enc_i(12'h000, rd, 3'b000, REG_RA, OPC_JALR);
            end
          end else begin
            result.inst = enc_r(7'b0000000, rs2, raw[12] ? rd : REG_ZERO, 3'b000, rd, OPC_OP);
          end
        end
        5'b101_10:
        result.inst =
            enc_s({3'b000, raw[9:7], raw[12:10], 3'b000}, rs2, REG_SP, 3'b011, OPC_STORE_FP);
        5'b110_10:
        result.inst = enc_s({4'h0, raw[8:7], raw[12:9], 2'b00}, rs2, REG_SP, 3'b010, OPC_STORE);
        5'b111_10:
        result.inst = enc_s({3'b000, raw[9:7], raw[12:10], 3'b000}, rs2, REG_SP, 3'b011, OPC_STORE);
        default: result.illegal = 1'b1;
      endcase

      if (result.illegal) begin
        result.inst = {16'h0000, raw[15:0]};
      end
    end
    return result;
  endfunction

  // FUSION PAIRING
  // Both arguments are expanded forms, and the caller applies the block,
  // window and exception rules. The first instruction's rs1 is never compared
  // (lui and auipc have none, and slli may shift any source), so it is waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fuse_e fuse_kind(input logic [31:0] first, input logic [31:0] second);
    fuse_e kind;
    reg_t  rd;
    logic  rd_nonzero;
    logic  addi_on_rd;
    logic  jalr_on_rd;
    logic  srli_on_rd;

    rd = first[11:7];
    rd_nonzero = rd != REG_ZERO;
    addi_on_rd = second[6:0] == OPC_OP_IMM && second[14:12] == 3'b000 &&
        second[11:7] == rd && second[19:15] == rd;
    jalr_on_rd = second[6:0] == OPC_JALR && second[14:12] == 3'b000 && second[19:15] == rd &&
        (second[11:7] == rd || second[11:7] == REG_ZERO);
    srli_on_rd = second[6:0] == OPC_OP_IMM && second[14:12] == 3'b101 &&
        second[31:20] == SHAMT_32 && second[11:7] == rd && second[19:15] == rd;

    kind = FUSE_NONE;
    if (rd_nonzero) begin
      if (first[6:0] == OPC_LUI && addi_on_rd) begin
        kind = FUSE_LUI_ADDI;
      end else if (first[6:0] == OPC_AUIPC && addi_on_rd) begin
        kind = FUSE_AUIPC_ADDI;
      end else if (first[6:0] == OPC_AUIPC && jalr_on_rd) begin
        kind = FUSE_AUIPC_JALR;
      end else if (first[6:0] == OPC_OP_IMM && first[14:12] == 3'b001 &&
                   first[31:20] == SHAMT_32 && srli_on_rd) begin
        kind = FUSE_ZEXT;
      end
    end
    return kind;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
