// Decoder: expansion, RV64GC decode, fusion and nop elimination.
`include "tk_assert.svh"

module tk_decoder
  import tk_pkg::*;
  import tk_isa_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // SLOTS FROM THE ALIGNER
    input  logic  [ALIGN_WIDTH-1:0] slot_valid_i,
    input  slot_t [ALIGN_WIDTH-1:0] slot_i,
    output logic                    slot_ready_o,

    // MICRO-OPS TO THE QUEUE
    output logic [DECODE_WIDTH-1:0] uop_valid_o,
    output uop_t [DECODE_WIDTH-1:0] uop_o,
    output logic [  DONE_WIDTH-1:0] done_valid_o,
    output seq_t [  DONE_WIDTH-1:0] done_seq_o,
    input  logic                    uop_ready_i
);

  localparam int unsigned DONE_INDEX_W = $clog2(DONE_WIDTH);
  localparam int unsigned POSITION_W = $clog2(ALIGN_WIDTH + 1);
  localparam logic [COUNT_W-1:0] PENDING_MAX = COUNT_W'(HALFWORDS - 1);
  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_TWO = COUNT_W'(2);

  typedef struct packed {
    uop_t             uop;
    logic             illegal;      // uop holds the fields decoded as if legal
    logic [IMM_W-1:0] illegal_imm;
    logic             nop;          // eliminable unless it ends its block
    logic             empty;        // block with no instruction
    logic             fault;
    logic             last;
    logic             fuse_next;
    fuse_e            fuse;         // kind of the pair this slot starts
  } decoded_t;

  // HANDSHAKE
  logic [ALIGN_WIDTH-1:0] d1_valid_q;
  logic [DECODE_WIDTH-1:0] out_valid_q;
  logic [DONE_WIDTH-1:0] done_valid_q;
  logic out_busy;
  logic out_ready;
  logic d1_ready;
  logic slot_take;
  logic d1_take;

  assign out_busy = |out_valid_q || |done_valid_q;
  assign out_ready = !out_busy || uop_ready_i;
  assign d1_ready = !d1_valid_q[0] || out_ready;
  assign slot_ready_o = d1_ready;
  assign slot_take = slot_valid_i[0] && d1_ready;
  assign d1_take = d1_valid_q[0] && out_ready;

  // D1 DECODE
  uop_t [ALIGN_WIDTH-1:0] slot_uop;
  logic [ALIGN_WIDTH-1:0] slot_nop;
  logic [ALIGN_WIDTH-1:0] slot_illegal;
  logic [ALIGN_WIDTH-1:0][IMM_W-1:0] slot_illegal_imm;
  logic [ALIGN_WIDTH-1:0][31:0] slot_inst;
  decoded_t [ALIGN_WIDTH-1:0] decoded;

  for (genvar i = 0; i < ALIGN_WIDTH; i++) begin : g_slot
    tk_decode_slot u_decode_slot (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (slot_valid_i[i]),
        .slot_i       (slot_i[i]),
        .uop_o        (slot_uop[i]),
        .nop_o        (slot_nop[i]),
        .illegal_o    (slot_illegal[i]),
        .illegal_imm_o(slot_illegal_imm[i]),
        .inst_o       (slot_inst[i])
    );
  end

  always_comb begin
    for (int unsigned i = 0; i < ALIGN_WIDTH; i++) begin
      decoded[i].uop = slot_uop[i];
      decoded[i].illegal = slot_illegal[i];
      decoded[i].illegal_imm = slot_illegal_imm[i];
      decoded[i].nop = slot_nop[i];
      decoded[i].empty = slot_i[i].kind == SLOT_EMPTY;
      decoded[i].fault = slot_i[i].kind == SLOT_FAULT;
      decoded[i].last = slot_i[i].last;
      decoded[i].fuse_next = 1'b0;
      decoded[i].fuse = FUSE_NONE;
    end
    for (int unsigned i = 0; i < ALIGN_WIDTH - 1; i++) begin
      decoded[i].fuse_next = slot_i[i].fuse_next;
      if (slot_i[i].fuse_next) begin
        decoded[i].fuse = fuse_kind(slot_inst[i], slot_inst[i+1]);
      end
    end
  end

  // D1 REGISTER
  decoded_t [ALIGN_WIDTH-1:0] d1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= '0;
    end else if (flush_i) begin
      d1_valid_q <= '0;
    end else if (d1_ready) begin
      d1_valid_q <= slot_valid_i[0] ? slot_valid_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_take) begin
      d1_q <= decoded;
    end
  end

  // D2 ILLEGAL INSTRUCTIONS
  uop_t [ALIGN_WIDTH-1:0] checked;

  always_comb begin
    for (int unsigned i = 0; i < ALIGN_WIDTH; i++) begin
      checked[i] = d1_q[i].uop;
      if (d1_q[i].illegal) begin
        checked[i].op = OP_NONE;
        checked[i].unit = UNIT_NONE;
        checked[i].rd = '0;
        checked[i].rs1 = '0;
        checked[i].rs2 = '0;
        checked[i].rs3 = '0;
        checked[i].rd_file = RF_NONE;
        checked[i].rs1_file = RF_NONE;
        checked[i].rs2_file = RF_NONE;
        checked[i].rs3_file = RF_NONE;
        checked[i].imm = d1_q[i].illegal_imm;
        checked[i].exc = EXC_ILLEGAL;
      end
    end
  end

  // D2 CLASSIFY AND COUNT
  // A running count of eliminated nops walks the group in order. It starts
  // from the count carried in from the previous group, rides on the next
  // micro-op and clears at every block end.
  logic [COUNT_W-1:0] pending_q;
  logic [COUNT_W-1:0] pending_d;
  logic [ALIGN_WIDTH-1:0] second;
  logic [ALIGN_WIDTH-1:0] eliminate;
  logic [ALIGN_WIDTH-1:0] emit;
  logic [ALIGN_WIDTH-1:0][COUNT_W-1:0] carried;
  logic [ALIGN_WIDTH-1:0][POSITION_W-1:0] position;

  always_comb begin
    logic [COUNT_W-1:0] running;
    logic [POSITION_W-1:0] emitted;
    second[0] = 1'b0;
    for (int unsigned i = 1; i < ALIGN_WIDTH; i++) begin
      second[i] = d1_valid_q[i-1] && d1_q[i-1].fuse_next;
    end

    running = pending_q;
    emitted = '0;
    for (int unsigned i = 0; i < ALIGN_WIDTH; i++) begin
      eliminate[i] = d1_valid_q[i] && d1_q[i].nop && !d1_q[i].last;
      emit[i] = d1_valid_q[i] && !second[i] && !eliminate[i] && !d1_q[i].empty;
      carried[i] = running;
      position[i] = emitted;
      if (eliminate[i]) begin
        running = running + COUNT_ONE;
      end else if (d1_valid_q[i]) begin
        running = '0;
      end
      emitted = emitted + POSITION_W'(emit[i]);
    end
    pending_d = running;
  end

  // D2 FUSE
  function automatic uop_t fuse_pair(input uop_t first, input logic [LENGTH_W-1:0] second_length,
                                     input logic [11:0] second_imm, input logic second_writes,
                                     input fuse_e kind);
    uop_t fused;
    fused = first;
    fused.fuse = kind;
    fused.length = first.length + second_length;
    fused.imm = {first.imm[IMM_W-1:12], second_imm};
    fused.unit = UNIT_ALU;
    fused.rs1 = '0;
    fused.rs1_file = RF_NONE;
    fused.rs2 = '0;
    fused.rs2_file = RF_NONE;
    fused.rs3 = '0;
    fused.rs3_file = RF_NONE;
    case (kind)
      FUSE_LUI_ADDI: fused.op = OP_LI;
      FUSE_AUIPC_ADDI: fused.op = OP_LA;
      FUSE_AUIPC_JALR: begin
        fused.op   = second_writes ? OP_CALL_FAR : OP_JUMP_FAR;
        fused.unit = UNIT_JUMP;
      end
      FUSE_ZEXT: begin
        fused.op = OP_ZEXT_W;
        fused.imm = '0;
        fused.rs1 = first.rs1;
        fused.rs1_file = first.rs1_file;
      end
      FUSE_NONE: ;
      default: ;
    endcase
    return fused;
  endfunction

  uop_t [DECODE_WIDTH-1:0] merged;

  always_comb begin
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      merged[i] = checked[i];
      merged[i].count = carried[i] + COUNT_ONE;
      if (d1_q[i].fuse_next) begin
        merged[i] = fuse_pair(
          checked[i],
          checked[i+1].length,
          checked[i+1].imm[11:0],
          checked[i+1].rd_file != RF_NONE,
          d1_q[i].fuse
        );
        merged[i].count = carried[i] + COUNT_TWO;
      end
    end
  end

  // D2 PACK
  // The fifth slot only ever completes a pair, so outputs draw from slots 0 to 3.
  logic [DECODE_WIDTH-1:0] out_valid_d;
  uop_t [DECODE_WIDTH-1:0] out_uop_d;
  logic [  DONE_WIDTH-1:0] done_valid_d;
  seq_t [  DONE_WIDTH-1:0] done_seq_d;

  always_comb begin
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      out_valid_d[k] = 1'b0;
      out_uop_d[k]   = '0;
      for (int unsigned i = k; i < DECODE_WIDTH; i++) begin
        if (emit[i] && position[i] == POSITION_W'(k)) begin
          out_valid_d[k] = 1'b1;
          out_uop_d[k]   = merged[i];
        end
      end
    end
  end

  // DONE REPORTS
  // Each block end goes to the report after the ends before it, so the
  // reports stay contiguous and oldest first.
  logic [ALIGN_WIDTH-1:0] block_end;
  logic [ALIGN_WIDTH-1:0][DONE_INDEX_W-1:0] done_index;

  always_comb begin
    logic [DONE_INDEX_W-1:0] ends_before;
    ends_before = '0;
    for (int unsigned i = 0; i < ALIGN_WIDTH; i++) begin
      block_end[i]  = d1_valid_q[i] && d1_q[i].last;
      done_index[i] = ends_before;
      ends_before   = ends_before + DONE_INDEX_W'(block_end[i]);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < DONE_WIDTH; k++) begin
      done_valid_d[k] = 1'b0;
      done_seq_d[k]   = '0;
      for (int unsigned i = k; i < ALIGN_WIDTH; i++) begin
        if (block_end[i] && done_index[i] == DONE_INDEX_W'(k)) begin
          done_valid_d[k] = 1'b1;
          done_seq_d[k]   = d1_q[i].uop.seq;
        end
      end
    end
  end

  // OUTPUT REGISTER
  uop_t [DECODE_WIDTH-1:0] out_uop_q;
  seq_t [  DONE_WIDTH-1:0] done_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      done_valid_q <= '0;
      pending_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= '0;
      done_valid_q <= '0;
      pending_q <= '0;
    end else begin
      if (out_ready) begin
        out_valid_q  <= d1_take ? out_valid_d : '0;
        done_valid_q <= d1_take ? done_valid_d : '0;
      end
      if (d1_take) begin
        pending_q <= pending_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d1_take) begin
      out_uop_q  <= out_uop_d;
      done_seq_q <= done_seq_d;
    end
  end

  assign uop_valid_o = out_valid_q;
  assign uop_o = out_uop_q;
  assign done_valid_o = done_valid_q;
  assign done_seq_o = done_seq_q;

  // ASSERTIONS
  logic out_held;

  assign out_held = out_busy && !uop_ready_i && !flush_i;

  `TK_ASSERT_KNOWN(a_slot_ready_known, slot_ready_o)
  `TK_ASSERT_KNOWN(a_uop_valid_known, uop_valid_o)
  `TK_ASSERT_KNOWN(a_done_valid_known, done_valid_o)
  `TK_ASSERT(a_pending_bound, pending_q <= PENDING_MAX)
  `TK_ASSERT(a_emit_bound, d1_valid_q[0] |-> $countones(emit) <= int'(DECODE_WIDTH))
  `TK_ASSERT(a_fifth_completes_pair, d1_valid_q[ALIGN_WIDTH-1] |-> second[ALIGN_WIDTH-1])
  `TK_ASSERT(a_uop_contiguous,
             (uop_valid_o[DECODE_WIDTH-1:1] & ~uop_valid_o[DECODE_WIDTH-2:0]) == '0)
  `TK_ASSERT(a_done_contiguous,
             (done_valid_o[DONE_WIDTH-1:1] & ~done_valid_o[DONE_WIDTH-2:0]) == '0)
  `TK_ASSERT(a_slot_contiguous,
             (slot_valid_i[ALIGN_WIDTH-1:1] & ~slot_valid_i[ALIGN_WIDTH-2:0]) == '0)
  `TK_ASSERT(a_uop_valid_stable, out_held |=> $stable(uop_valid_o))
  `TK_ASSERT(a_uop_stable, out_held |=> $stable(uop_o))
  `TK_ASSERT(a_done_stable, out_held |=> $stable(done_valid_o) && $stable(done_seq_o))

  for (genvar i = 0; i < ALIGN_WIDTH; i++) begin : g_slot_assert
    `TK_ASSERT(
        a_slot_stable,
        slot_valid_i[i] && !slot_ready_o && !flush_i |=> slot_valid_i[i] && $stable(slot_i[i]))
    `TK_ASSERT(a_fault_alone, d1_valid_q[i] && d1_q[i].fault |-> carried[i] == '0)
    if (i > 0) begin : g_block
      `TK_ASSERT(a_block_order,
                 slot_valid_i[i] && slot_i[i].seq != slot_i[i-1].seq |-> slot_i[i-1].last)
      `TK_ASSERT(a_block_consecutive,
                 slot_valid_i[i] && slot_i[i-1].last |-> slot_i[i].seq == slot_i[i-1].seq + 1'b1)
    end
    if (i < ALIGN_WIDTH - 1) begin : g_pair
      `TK_ASSERT(a_pair_in_block,
                 slot_valid_i[i] && slot_i[i].fuse_next |-> slot_valid_i[i+1] &&
                 !slot_i[i].last && slot_i[i+1].seq == slot_i[i].seq)
      `TK_ASSERT(a_pair_clean,
                 slot_valid_i[i] && slot_i[i].fuse_next |-> slot_i[i].kind == SLOT_INST &&
                 slot_i[i+1].kind == SLOT_INST && !slot_i[i].bkpt && !slot_i[i+1].bkpt &&
                 !slot_i[i].straddler && !slot_i[i+1].straddler && !slot_i[i+1].fuse_next &&
                 decoded[i].fuse != FUSE_NONE && decoded[i].uop.exc == EXC_NONE &&
                 decoded[i+1].uop.exc == EXC_NONE && !decoded[i].illegal &&
                 !decoded[i+1].illegal)
    end
  end

  `TK_COVER(c_four_uops, uop_valid_o == '1 && uop_ready_i)
  `TK_COVER(c_fused_fifth, d1_take && d1_valid_q[ALIGN_WIDTH-1])
  `TK_COVER(c_two_blocks_done, done_valid_o[1] && uop_ready_i)
  `TK_COVER(c_three_blocks_done, done_valid_o[2] && uop_ready_i)
  `TK_COVER(c_nop_carried, d1_take && pending_q != '0)

endmodule
