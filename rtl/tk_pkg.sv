// Shared parameters, types and micro-op format of the Tinker-UOC front end.
package tk_pkg;

  // ADDRESSES
  localparam int unsigned VA_W = 39;
  localparam int unsigned PA_W = 44;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned VPN_W = VA_W - PAGE_OFFSET_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFFSET_W;

  // WINDOWS AND LINES
  localparam int unsigned WINDOW_BYTES = 32;
  localparam int unsigned WINDOW_OFFSET_W = 5;
  localparam int unsigned HALFWORDS = 16;
  localparam int unsigned HALFWORD_W = 4;
  localparam int unsigned VA_WINDOW_W = VA_W - WINDOW_OFFSET_W;
  localparam int unsigned PA_WINDOW_W = PA_W - WINDOW_OFFSET_W;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned PA_LINE_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned WINDOW_BITS = WINDOW_BYTES * 8;
  localparam int unsigned BKPT_MASK_W = HALFWORDS + 1;  // halfword -1 (straddler start) and 0..15

  // FETCH TARGET QUEUE
  localparam int unsigned FTQ_DEPTH = 32;
  localparam int unsigned FTQ_INDEX_W = $clog2(FTQ_DEPTH);
  localparam int unsigned SEQ_W = FTQ_INDEX_W + 1;  // index plus wrap bit
  localparam int unsigned PRED_WIDTH = 2;
  localparam int unsigned BKPT_COUNT = 4;
  localparam int unsigned FETCH_BUF_DEPTH = 8;  // windows, enough for two a cycle over the credit loop
  localparam int unsigned ITLB_OUTSTANDING = 4;
  localparam int unsigned FETCH_WIDTH = 2;  // blocks per cycle into I1, windows per cycle to the aligner

  // INSTRUCTION CACHE
  localparam int unsigned IC_WAYS = 4;
  localparam int unsigned IC_WAY_W = $clog2(IC_WAYS);
  localparam int unsigned IC_SETS = 256;
  localparam int unsigned IC_SET_W = $clog2(IC_SETS);
  localparam int unsigned IC_TAG_W = PA_W - LINE_OFFSET_W - IC_SET_W;

  // DECODE AND DELIVERY
  localparam int unsigned ALIGN_WIDTH = 5;
  localparam int unsigned DECODE_WIDTH = 4;
  localparam int unsigned DELIVER_WIDTH = 6;
  localparam int unsigned DONE_WIDTH = ALIGN_WIDTH;  // blocks ending in one decode group
  localparam int unsigned INST_QUEUE_DEPTH = 16;  // marked instructions between P and X
  localparam int unsigned UQ_DEPTH = 48;
  localparam int unsigned COUNT_W = 5;  // instructions per micro-op, up to 16
  localparam int unsigned LENGTH_W = 4;  // bytes per micro-op, 2 to 8
  localparam int unsigned IMM_W = 32;
  localparam int unsigned REG_W = 5;

  // MICRO-OP CACHE
  // Set and way fields are sized for the largest build (64 sets, 8 ways).
  // Smaller builds leave their upper bits zero.
  localparam int unsigned UC_SETS = 32;
  localparam int unsigned UC_WAYS = 8;
  localparam int unsigned UC_SET_W = 6;
  localparam int unsigned UC_WAY_W = 3;
  localparam int unsigned UC_LINE_UOPS = 6;
  localparam int unsigned UC_MAX_LINES = 3;
  localparam int unsigned UC_LINE_COUNT_W = 2;  // lines of an entry, 1 to 3
  localparam int unsigned UC_UOP_COUNT_W = 3;  // micro-ops of a line, 0 to 6
  localparam int unsigned UC_FILTER_ENTRIES = 512;
  localparam int unsigned UC_READ_DEPTH = 4;  // read requests queued behind U1
  localparam int unsigned PACK_DONE_W = 3;  // blocks ending in one packer group, 0 to 6
  localparam int unsigned BUILD_WAIT_MAX = 4;  // cycles a build waits before U1 is held

  // REGISTER BLOCK
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 64;

  typedef logic [VA_W-1:0] va_t;
  typedef logic [PA_W-1:0] pa_t;
  typedef logic [ASID_W-1:0] asid_t;
  typedef logic [VPN_W-1:0] vpn_t;
  typedef logic [PPN_W-1:0] ppn_t;
  typedef logic [VA_WINDOW_W-1:0] va_window_t;
  typedef logic [PA_WINDOW_W-1:0] pa_window_t;
  typedef logic [PA_LINE_W-1:0] pa_line_t;
  typedef logic [HALFWORD_W-1:0] halfword_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [REG_W-1:0] reg_t;

  // EXCEPTIONS AND MARKERS
  typedef enum logic [2:0] {
    EXC_NONE         = 3'd0,
    EXC_PAGE_FAULT   = 3'd1,
    EXC_ACCESS_FAULT = 3'd2,
    EXC_ILLEGAL      = 3'd3,
    EXC_BREAKPOINT   = 3'd4,
    EXC_PARTIAL      = 3'd5   // predicted taken inside an instruction
  } exc_e;

  typedef enum logic [1:0] {
    FAULT_NONE   = 2'd0,
    FAULT_PAGE   = 2'd1,
    FAULT_ACCESS = 2'd2
  } fault_e;

  typedef enum logic [2:0] {
    FUSE_NONE       = 3'd0,
    FUSE_LUI_ADDI   = 3'd1,
    FUSE_AUIPC_ADDI = 3'd2,
    FUSE_AUIPC_JALR = 3'd3,
    FUSE_ZEXT       = 3'd4
  } fuse_e;

  typedef enum logic [1:0] {
    RF_NONE = 2'd0,
    RF_INT  = 2'd1,
    RF_FP   = 2'd2
  } regfile_e;

  typedef enum logic {
    PATH_LEGACY = 1'b0,
    PATH_UOC    = 1'b1
  } path_e;

  typedef enum logic [3:0] {
    UNIT_NONE   = 4'd0,
    UNIT_ALU    = 4'd1,
    UNIT_BRANCH = 4'd2,
    UNIT_JUMP   = 4'd3,
    UNIT_MUL    = 4'd4,
    UNIT_DIV    = 4'd5,
    UNIT_LOAD   = 4'd6,
    UNIT_STORE  = 4'd7,
    UNIT_AMO    = 4'd8,
    UNIT_FPU    = 4'd9,
    UNIT_FDIV   = 4'd10,
    UNIT_CSR    = 4'd11,
    UNIT_SYSTEM = 4'd12
  } unit_e;

  // OPERATIONS
  // One code per RV64GC instruction, then the fused and special micro-ops.
  // The numbering is part of the micro-op format and is listed in the
  // interface document in the same order.
  typedef enum logic [7:0] {
    OP_NONE,
    // RV64I
    OP_LUI,
    OP_AUIPC,
    OP_JAL,
    OP_JALR,
    OP_BEQ,
    OP_BNE,
    OP_BLT,
    OP_BGE,
    OP_BLTU,
    OP_BGEU,
    OP_LB,
    OP_LH,
    OP_LW,
    OP_LD,
    OP_LBU,
    OP_LHU,
    OP_LWU,
    OP_SB,
    OP_SH,
    OP_SW,
    OP_SD,
    OP_ADDI,
    OP_SLTI,
    OP_SLTIU,
    OP_XORI,
    OP_ORI,
    OP_ANDI,
    OP_SLLI,
    OP_SRLI,
    OP_SRAI,
    OP_ADD,
    OP_SUB,
    OP_SLL,
    OP_SLT,
    OP_SLTU,
    OP_XOR,
    OP_SRL,
    OP_SRA,
    OP_OR,
    OP_AND,
    OP_ADDIW,
    OP_SLLIW,
    OP_SRLIW,
    OP_SRAIW,
    OP_ADDW,
    OP_SUBW,
    OP_SLLW,
    OP_SRLW,
    OP_SRAW,
    OP_FENCE,
    OP_FENCE_I,
    OP_ECALL,
    OP_EBREAK,
    // Zicsr
    OP_CSRRW,
    OP_CSRRS,
    OP_CSRRC,
    OP_CSRRWI,
    OP_CSRRSI,
    OP_CSRRCI,
    // M
    OP_MUL,
    OP_MULH,
    OP_MULHSU,
    OP_MULHU,
    OP_DIV,
    OP_DIVU,
    OP_REM,
    OP_REMU,
    OP_MULW,
    OP_DIVW,
    OP_DIVUW,
    OP_REMW,
    OP_REMUW,
    // A
    OP_LR_W,
    OP_SC_W,
    OP_AMOSWAP_W,
    OP_AMOADD_W,
    OP_AMOXOR_W,
    OP_AMOAND_W,
    OP_AMOOR_W,
    OP_AMOMIN_W,
    OP_AMOMAX_W,
    OP_AMOMINU_W,
    OP_AMOMAXU_W,
    OP_LR_D,
    OP_SC_D,
    OP_AMOSWAP_D,
    OP_AMOADD_D,
    OP_AMOXOR_D,
    OP_AMOAND_D,
    OP_AMOOR_D,
    OP_AMOMIN_D,
    OP_AMOMAX_D,
    OP_AMOMINU_D,
    OP_AMOMAXU_D,
    // F
    OP_FLW,
    OP_FSW,
    OP_FMADD_S,
    OP_FMSUB_S,
    OP_FNMSUB_S,
    OP_FNMADD_S,
    OP_FADD_S,
    OP_FSUB_S,
    OP_FMUL_S,
    OP_FDIV_S,
    OP_FSQRT_S,
    OP_FSGNJ_S,
    OP_FSGNJN_S,
    OP_FSGNJX_S,
    OP_FMIN_S,
    OP_FMAX_S,
    OP_FCVT_W_S,
    OP_FCVT_WU_S,
    OP_FMV_X_W,
    OP_FEQ_S,
    OP_FLT_S,
    OP_FLE_S,
    OP_FCLASS_S,
    OP_FCVT_S_W,
    OP_FCVT_S_WU,
    OP_FMV_W_X,
    OP_FCVT_L_S,
    OP_FCVT_LU_S,
    OP_FCVT_S_L,
    OP_FCVT_S_LU,
    // D
    OP_FLD,
    OP_FSD,
    OP_FMADD_D,
    OP_FMSUB_D,
    OP_FNMSUB_D,
    OP_FNMADD_D,
    OP_FADD_D,
    OP_FSUB_D,
    OP_FMUL_D,
    OP_FDIV_D,
    OP_FSQRT_D,
    OP_FSGNJ_D,
    OP_FSGNJN_D,
    OP_FSGNJX_D,
    OP_FMIN_D,
    OP_FMAX_D,
    OP_FCVT_S_D,
    OP_FCVT_D_S,
    OP_FEQ_D,
    OP_FLT_D,
    OP_FLE_D,
    OP_FCLASS_D,
    OP_FCVT_W_D,
    OP_FCVT_WU_D,
    OP_FCVT_D_W,
    OP_FCVT_D_WU,
    OP_FCVT_L_D,
    OP_FCVT_LU_D,
    OP_FCVT_D_L,
    OP_FCVT_D_LU,
    OP_FMV_X_D,
    OP_FMV_D_X,
    // Privileged
    OP_SRET,
    OP_MRET,
    OP_WFI,
    OP_SFENCE_VMA,
    // Fused and special
    OP_NOP,         // canonical nop not eliminated
    OP_LI,          // lui + addi
    OP_LA,          // auipc + addi
    OP_CALL_FAR,    // auipc + jalr, jalr rd equal to auipc rd
    OP_JUMP_FAR,    // auipc + jalr, jalr rd is x0
    OP_ZEXT_W       // slli 32 + srli 32
  } op_e;

  // MICRO-OP
  typedef struct packed {
    va_t pc;
    logic [LENGTH_W-1:0] length;
    logic [COUNT_W-1:0] count;
    fuse_e fuse;
    unit_e unit;
    op_e op;
    reg_t rd;
    reg_t rs1;
    reg_t rs2;
    reg_t rs3;
    regfile_e rd_file;
    regfile_e rs1_file;
    regfile_e rs2_file;
    regfile_e rs3_file;
    logic [IMM_W-1:0] imm;
    exc_e exc;
    logic exc_high;  // fault belongs to the second halfword of a straddler
    path_e path;
    seq_t seq;
  } uop_t;

  // PREDICTOR BLOCK
  typedef struct packed {
    va_t start_pc;  // halfword aligned, window = start_pc[VA_W-1:5]
    halfword_t end_hw;
    logic taken;
    va_t next_pc;  // predicted target when taken
  } pred_block_t;

  // FTQ ENTRY
  typedef struct packed {
    va_window_t window;
    halfword_t start_hw;
    halfword_t end_hw;
    logic taken;
    logic sequential;
    va_t target;  // predicted next pc when taken
  } ftq_block_t;

  typedef struct packed {
    ppn_t   ppn;
    fault_e fault;
  } ftq_xlate_t;

  // INSTRUCTION CACHE POINTER
  typedef struct packed {
    logic [IC_SET_W-1:0] set;
    logic [IC_WAY_W-1:0] way;
  } ic_ptr_t;

  // Lowest set way of an instruction cache way mask, 0 for none
  function automatic logic [IC_WAY_W-1:0] ic_lowest_way(logic [IC_WAYS-1:0] ways);
    logic [IC_WAY_W-1:0] way = '0;
    for (int i = IC_WAYS - 1; i >= 0; i--) begin
      if (ways[i]) begin
        way = IC_WAY_W'(unsigned'(i));
      end
    end
    return way;
  endfunction

  // FETCH REQUEST (FTQ to U1, U1 to instruction cache)
  typedef struct packed {
    seq_t seq;
    va_window_t va_window;
    pa_window_t pa_window;
    halfword_t start_hw;
    halfword_t end_hw;
    logic taken;
    logic sequential;  // follows a not-taken block with no redirect between
    logic [BKPT_MASK_W-1:0] bkpt_mask;  // bit 0 is halfword -1, bit i+1 is halfword i
    fault_e fault;
    logic legacy_only;
    asid_t asid;
    logic xlate;
    // The reads of this block and the next block in FTQ order do not collide
    // in I1. Set by the FTQ when it fills its presentation registers.
    logic pair_next;
    // Set by U1 on a sequential block sent to the legacy path right behind a
    // block sent to the micro-op cache, whose dangling halfword it carries.
    logic after_uoc;
    logic uoc_carry;  // that block left a dangling first halfword
    logic [15:0] uoc_carry_bits;
    ic_ptr_t uoc_carry_ptr;  // icache line the halfword was built from
  } fetch_t;

  // FETCHED WINDOW (instruction cache to aligner)
  typedef struct packed {
    fetch_t fetch;
    logic [WINDOW_BITS-1:0] data;
    fault_e fault;  // translation fault or fill error
    ic_ptr_t ptr;
    logic prev_valid;  // previous block came from another line
    ic_ptr_t prev_ptr;
  } window_t;

  // ALIGNED INSTRUCTION SLOT (aligner to decoder)
  typedef enum logic [1:0] {
    SLOT_INST    = 2'd0,
    SLOT_FAULT   = 2'd1,  // fetch fault micro-op for the block
    SLOT_PARTIAL = 2'd2,  // block ends taken inside this instruction
    SLOT_EMPTY   = 2'd3   // block with no instruction of its own
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e kind;
    va_t pc;
    logic [31:0] bits;  // raw, compressed instructions in [15:0]
    logic compressed;
    logic straddler;
    logic bkpt;  // armed breakpoint at exactly this pc
    fault_e fault;
    logic fault_high;
    logic fuse_next;  // fuses with the next slot
    logic last;  // last slot of its block
    seq_t seq;
  } slot_t;

  // MICRO-OP CACHE BLOCK
  // An entry is keyed by window, ASID, translation enable, start halfword and
  // carry-in, which is matched beside these fields. The end and the taken
  // flag only decide whether the entry serves the block.
  typedef struct packed {
    va_window_t window;
    asid_t asid;
    logic xlate;
    halfword_t start_hw;
    halfword_t end_hw;
    // A taken block ending at halfword 15 on the first half of a 32-bit
    // instruction gives a partial marker, the same block not taken gives none.
    logic taken;
  } uc_key_t;

  typedef logic [UC_SET_W-1:0] uc_set_t;
  typedef logic [UC_WAY_W-1:0] uc_way_t;

  // TAG WAY
  // Everything a way holds except the tag, whose width depends on the sets.
  // Every way of an entry holds the same values but its line number.
  typedef struct packed {
    asid_t asid;
    logic xlate;
    halfword_t start_hw;
    logic carry_in;
    halfword_t end_hw;
    logic [HALFWORDS-1:0] cuts;  // halfwords where a micro-op or the entry ends
    halfword_t [UC_MAX_LINES-2:0] line_end;  // last halfword of each line, 15 from the last line on
    logic [UC_LINE_COUNT_W-1:0] line;  // position in its entry, 0 for the head
    logic [UC_LINE_COUNT_W-1:0] lines;
    uc_way_t [UC_MAX_LINES-1:0] line_way;
    logic carry_out;
    logic [15:0] carry_bits;
    ic_ptr_t ptr;
    logic prev_valid;
    ic_ptr_t prev_ptr;
  } uc_tag_t;

  // IN-FLIGHT BLOCK (a legacy block on its way to the build)
  typedef struct packed {
    uc_key_t key;
    logic after_uoc;
    ic_ptr_t ptr;
    logic prev_valid;
    ic_ptr_t prev_ptr;
    logic [15:0] last_halfword;
  } uc_flight_t;

  // U1 HIT (tags to path controller)
  typedef struct packed {
    logic [UC_LINE_COUNT_W-1:0] lines;  // 1 to 3, those the block needs
    uc_way_t [UC_MAX_LINES-1:0] way;  // line 0 in the lowest field
    logic carry_out;  // the block ends on the entry's dangling first halfword
    logic [15:0] carry_bits;
    ic_ptr_t ptr;  // icache line of the block's window
  } uc_hit_t;

  // READ REQUEST (U1 to the data banks)
  typedef struct packed {
    seq_t seq;
    uc_set_t set;
    logic [UC_LINE_COUNT_W-1:0] lines;  // lines the block needs
    uc_way_t [UC_MAX_LINES-1:0] way;
    halfword_t end_hw;  // micro-ops ending past it are dropped
  } uc_read_t;

  // DATA LINE (one row of a data bank)
  typedef struct packed {
    logic [UC_UOP_COUNT_W-1:0] count;  // 0 only for the line of an empty block
    logic last;  // last line of its entry
    uop_t [UC_LINE_UOPS-1:0] uop;  // slot 0 first, seq and path rewritten on delivery
  } uc_line_t;

  // QUEUE DELIVERY REPORT (queue to FTQ)
  typedef struct packed {
    seq_t seq;  // block of the youngest micro-op taken by rename this cycle
    va_t next_pc;  // pc plus length of that micro-op
  } deliver_t;

  // REGISTER MAP (byte addresses)
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_POWER = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_FILTER = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_WDOG = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_BKPT0 = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_BKPT1 = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_BKPT2 = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_BKPT3 = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_ERRINFO = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOPS_UOC = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOPS_LEGACY = 12'h088;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_INSTS = 12'h090;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_IC_DATA_READS = 12'h098;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOC_LOOKUPS = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOC_HITS = 12'h0A8;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOC_BUILDS = 12'h0B0;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOC_ABORTS = 12'h0B8;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_PARITY_ERRORS = 12'h0C0;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_SNOOP_HITS = 12'h0C8;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_RESYNCS = 12'h0D0;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_WDOG_TRIPS = 12'h0D8;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_GATED_CYCLES = 12'h0E0;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_CYCLES = 12'h0E8;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOC_LINES = 12'h0F0;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOC_BANK_READS = 12'h0F8;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_UOC_NO_CUT = 12'h100;

  // Register defaults
  localparam logic [7:0] SLEEP_AFTER_DEFAULT = 8'd16;
  localparam logic [1:0] WAKE_CYCLES_DEFAULT = 2'd1;
  localparam logic [15:0] FILTER_INTERVAL_DEFAULT = 16'd4096;
  localparam logic [15:0] WDOG_LIMIT_DEFAULT = 16'd1024;
  localparam logic [15:0] WDOG_FORCE_DEFAULT = 16'd64;

  // CONTROL REGISTER FIELDS
  typedef struct packed {
    logic uoc_en;
    logic gate_en;
    logic filter_en;
    logic force_legacy;
    logic [7:0] sleep_after;
    logic [1:0] wake_cycles;
    logic [15:0] filter_interval;
    logic [15:0] wdog_limit;
    logic [15:0] wdog_force;
  } config_t;

  typedef struct packed {
    logic enable;
    va_t  addr;    // bit 0 is ignored
  } bkpt_t;

  // Event counters (one pulse count per cycle each)
  typedef struct packed {
    logic [2:0] uops_uoc;
    logic [2:0] uops_legacy;
    logic [6:0] insts;  // instructions carried by micro-ops taken this cycle
    logic [1:0] ic_data_read;  // data bank reads, 0 to 2
    logic [1:0] uoc_lookups;
    logic [1:0] uoc_hits;
    logic uoc_build;
    logic uoc_abort;
    logic [1:0] uoc_lines;  // lines read for served blocks, 0 to 2
    logic [1:0] uoc_bank_reads;  // of those, lines read from a bank
    logic [1:0] uoc_no_cut;  // legacy blocks kept from the build by a longer entry
    logic parity_error;
    logic snoop_hit;
    logic resync;
    logic wdog_trip;
    logic gated;
  } events_t;

  typedef struct packed {
    logic stream_mode;
    logic gated;
    logic forced;
  } status_t;

  typedef struct packed {
    logic valid;
    logic data;  // 1 data array, 0 tag array
    logic [IC_WAY_W-1:0] way;
    pa_line_t line;
  } errinfo_t;

endpackage
