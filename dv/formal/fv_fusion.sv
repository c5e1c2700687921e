// Proof harness of the decoder: a fused pair behind an eliminated nop keeps program order.
module fv_fusion
  import tk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // ABSTRACT ALIGNER
    input logic  [ALIGN_WIDTH-1:0] slot_valid_i,
    input slot_t [ALIGN_WIDTH-1:0] slot_i,

    // QUEUE
    input logic uop_ready_i
);

  localparam logic [31:0] ADDI_NOP = 32'h0000_0013;
  localparam logic [6:0] OPCODE_LUI = 7'b0110111;
  localparam logic [6:0] OPCODE_OP_IMM = 7'b0010011;

  // Specimen order along the stream
  typedef enum logic [2:0] {
    SPEC_BEFORE = 3'd0,  // no specimen slot yet
    SPEC_FIRST  = 3'd1,  // the first specimen was the last slot
    SPEC_NOP    = 3'd2,
    SPEC_LUI    = 3'd3,
    SPEC_AFTER  = 3'd4   // the addi has gone
  } spec_e;

  // DESIGN
  logic slot_ready;
  logic [DECODE_WIDTH-1:0] uop_valid;
  uop_t [DECODE_WIDTH-1:0] uop;
  logic [DONE_WIDTH-1:0] done_valid;
  seq_t [DONE_WIDTH-1:0] done_seq;

  tk_decoder u_decoder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .slot_valid_i(slot_valid_i),
      .slot_i      (slot_i),
      .slot_ready_o(slot_ready),
      .uop_valid_o (uop_valid),
      .uop_o       (uop),
      .done_valid_o(done_valid),
      .done_seq_o  (done_seq),
      .uop_ready_i (uop_ready_i)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // SPECIMEN ADDRESSES
  // The first specimen's PC and the pair's register are initial values held
  // for the whole trace. The nop, the lui and the addi follow at +4, +8, +12,
  // in the first half of a 64-byte line, and every other slot lies in the
  // same line. The decoder only passes PCs on, so the line stands for any.
  va_t first_pc_q;
  reg_t pair_rd_q;

  always_ff @(posedge clk_i) begin
    first_pc_q <= first_pc_q;
    pair_rd_q <= pair_rd_q;
  end

  va_t nop_pc;
  va_t lui_pc;
  va_t addi_pc;

  assign nop_pc = first_pc_q + va_t'(4);
  assign lui_pc = first_pc_q + va_t'(8);
  assign addi_pc = first_pc_q + va_t'(12);

  always_comb begin
    assume (first_pc_q[1:0] == 2'b00);
    assume (pair_rd_q != '0);
    assume (first_pc_q[LINE_OFFSET_W-1:4] == 2'b00);
  end

  // ABSTRACT ALIGNER
  // The aligner's own rules: contiguous slots held until taken, blocks in
  // order, a pair whole in one group and one block, the fifth slot only for
  // the second half of a pair.
  logic held_q;
  logic [ALIGN_WIDTH-1:0] held_valid_q;
  slot_t [ALIGN_WIDTH-1:0] held_slot_q;
  logic prev_fuse_q;  // the last slot taken starts a pair
  seq_t prev_seq_q;
  logic prev_last_q;
  logic prev_known_q;
  spec_e spec_q;

  always_comb begin
    assume ((slot_valid_i & (slot_valid_i + 1'b1)) == '0);
    assume (rst_ni || slot_valid_i == '0);
    if (held_q && !flush_i) begin
      assume (slot_valid_i == held_valid_q);
      assume (slot_i == held_slot_q);
    end
    assume (!slot_valid_i[ALIGN_WIDTH-1] || slot_i[ALIGN_WIDTH-2].fuse_next);
    for (int unsigned i = 0; i < ALIGN_WIDTH; i++) begin
      if (slot_valid_i[i]) begin
        assume (slot_i[i].pc[VA_W-1:LINE_OFFSET_W] == first_pc_q[VA_W-1:LINE_OFFSET_W]);
        assume (slot_i[i].compressed == (slot_i[i].bits[1:0] != 2'b11));
        assume (!slot_i[i].compressed || slot_i[i].bits[31:16] == '0);
        if (i > 0) begin
          assume (slot_i[i].seq == slot_i[i-1].seq + seq_t'(slot_i[i-1].last));
        end else if (prev_known_q) begin
          assume (slot_i[i].seq == prev_seq_q + seq_t'(prev_last_q));
        end
        if (i + 1 < ALIGN_WIDTH && slot_i[i].fuse_next) begin
          assume (slot_valid_i[i+1] && !slot_i[i].last);
          assume (slot_i[i].kind == SLOT_INST && slot_i[i+1].kind == SLOT_INST);
          assume (!slot_i[i].bkpt && !slot_i[i+1].bkpt);
          assume (!slot_i[i].straddler && !slot_i[i+1].straddler);
          assume (!slot_i[i+1].fuse_next);
        end
      end
    end
    if (ALIGN_WIDTH > 0) begin
      assume (!slot_valid_i[ALIGN_WIDTH-1] || !slot_i[ALIGN_WIDTH-1].fuse_next);
    end
  end

  // SPECIMEN PROGRAM
  // The four specimen instructions come as consecutive slots of one block,
  // once between flushes. No other slot has their PCs.
  spec_e [ALIGN_WIDTH:0] walk;
  logic [ALIGN_WIDTH-1:0] slot_first;
  logic [ALIGN_WIDTH-1:0] slot_lui;

  // Other instructions are drawn from representatives of what the decoder
  // treats differently for order and count: both canonical nops, a plain
  // ALU operation, an illegal word, and lui and addi for pairs of their own.
  localparam logic [31:0] ADD_X1 = 32'h0010_80b3;  // add x1, x1, x1
  localparam logic [31:0] ILLEGAL_WORD = 32'h0000_0000;
  localparam logic [15:0] C_NOP = 16'h0001;

  function automatic logic representative(input slot_t s, input logic second_half);
    logic ok;
    if (s.compressed) begin
      ok = s.bits == {16'h0000, C_NOP};
    end else if (s.fuse_next) begin
      ok = s.bits[6:0] == OPCODE_LUI && s.bits[11:7] == 5'd5;
    end else if (second_half) begin
      ok = s.bits[6:0] == OPCODE_OP_IMM && s.bits[14:12] == 3'b000 && s.bits[11:7] == 5'd5 &&
          s.bits[19:15] == 5'd5;
    end else begin
      ok = s.bits == ADDI_NOP || s.bits == ADD_X1 || s.bits == ILLEGAL_WORD;
    end
    return ok;
  endfunction

  function automatic logic is_specimen_pc(input va_t pc);
    return pc == first_pc_q || pc == nop_pc || pc == lui_pc || pc == addi_pc;
  endfunction

  always_comb begin
    walk[0] = spec_q;
    for (int unsigned i = 0; i < ALIGN_WIDTH; i++) begin
      logic fuse_before;
      fuse_before = (i == 0) ? prev_fuse_q : slot_i[i-1].fuse_next;
      slot_first[i] = slot_valid_i[i] && slot_i[i].pc == first_pc_q;
      slot_lui[i] = slot_valid_i[i] && slot_i[i].pc == lui_pc;
      walk[i+1] = walk[i];
      if (slot_valid_i[i]) begin
        if (walk[i] == SPEC_BEFORE || walk[i] == SPEC_AFTER) begin
          assume (!is_specimen_pc(slot_i[i].pc) ||
                  (walk[i] == SPEC_BEFORE && slot_i[i].pc == first_pc_q));
          if (slot_i[i].kind == SLOT_INST && slot_i[i].pc != first_pc_q) begin
            assume (representative(slot_i[i], fuse_before));
          end
        end else begin
          assume (slot_i[i].pc == first_pc_q + va_t'(4 * walk[i]));
        end
        if (slot_i[i].pc == first_pc_q && walk[i] == SPEC_BEFORE) begin
          assume (slot_i[i].kind == SLOT_INST && !slot_i[i].compressed && !slot_i[i].straddler);
          assume (slot_i[i].bits != ADDI_NOP && !slot_i[i].fuse_next && !slot_i[i].last);
          assume (!fuse_before);
          walk[i+1] = SPEC_FIRST;
        end else if (walk[i] == SPEC_FIRST) begin
          assume (slot_i[i].kind == SLOT_INST && !slot_i[i].compressed && !slot_i[i].straddler);
          assume (slot_i[i].bits == ADDI_NOP && !slot_i[i].fuse_next && !slot_i[i].last);
          assume (!slot_i[i].bkpt);
          walk[i+1] = SPEC_NOP;
        end else if (walk[i] == SPEC_NOP) begin
          assume (slot_i[i].kind == SLOT_INST && !slot_i[i].compressed && !slot_i[i].straddler);
          assume (slot_i[i].bits[6:0] == OPCODE_LUI && slot_i[i].bits[11:7] == pair_rd_q);
          assume (slot_i[i].fuse_next && !slot_i[i].last && !slot_i[i].bkpt);
          walk[i+1] = SPEC_LUI;
        end else if (walk[i] == SPEC_LUI) begin
          assume (slot_i[i].kind == SLOT_INST && !slot_i[i].compressed && !slot_i[i].straddler);
          assume (slot_i[i].bits[6:0] == OPCODE_OP_IMM && slot_i[i].bits[14:12] == 3'b000);
          assume (slot_i[i].bits[11:7] == pair_rd_q && slot_i[i].bits[19:15] == pair_rd_q);
          assume (!slot_i[i].bkpt);
          walk[i+1] = SPEC_AFTER;
        end
      end
    end
  end

  logic slot_take;

  assign slot_take = slot_valid_i[0] && slot_ready && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_valid_q <= '0;
      held_slot_q <= '0;
      prev_fuse_q <= 1'b0;
      prev_seq_q <= '0;
      prev_last_q <= 1'b0;
      prev_known_q <= 1'b0;
      spec_q <= SPEC_BEFORE;
    end else if (flush_i) begin
      held_q <= 1'b0;
      prev_fuse_q <= 1'b0;
      prev_known_q <= 1'b0;
      spec_q <= SPEC_BEFORE;
    end else begin
      held_q <= slot_valid_i[0] && !slot_ready;
      held_valid_q <= slot_valid_i;
      held_slot_q <= slot_i;
      if (slot_take) begin
        spec_q <= walk[ALIGN_WIDTH];
        prev_known_q <= 1'b1;
        for (int unsigned i = 0; i < ALIGN_WIDTH; i++) begin
          if (slot_valid_i[i]) begin
            prev_fuse_q <= slot_i[i].fuse_next;
            prev_seq_q <= slot_i[i].seq;
            prev_last_q <= slot_i[i].last;
          end
        end
      end
    end
  end

  // OBSERVED MICRO-OPS
  logic [DECODE_WIDTH-1:0] out_first;
  logic [DECODE_WIDTH-1:0] out_pair;
  logic [DECODE_WIDTH-1:0] out_hidden;  // the nop or the addi on its own
  logic [DECODE_WIDTH-1:0] first_before;
  logic [DECODE_WIDTH-1:0] pair_wrong;
  logic first_seen_q;
  logic pair_seen_q;

  always_comb begin
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      out_first[k] = uop_valid[k] && uop_ready_i && uop[k].pc == first_pc_q;
      out_pair[k] = uop_valid[k] && uop_ready_i && uop[k].pc == lui_pc;
      out_hidden[k] = uop_valid[k] && uop_ready_i && (uop[k].pc == nop_pc || uop[k].pc == addi_pc);
      first_before[k] = (out_first & ((DECODE_WIDTH'(1) << k) - 1'b1)) != '0;
      pair_wrong[k] = out_pair[k] &&
          (uop[k].fuse != FUSE_LUI_ADDI || uop[k].op != OP_LI || uop[k].count != COUNT_W'(3) ||
           uop[k].length != LENGTH_W'(8) || uop[k].rd != pair_rd_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q <= 1'b0;
      pair_seen_q <= 1'b0;
    end else if (flush_i) begin
      first_seen_q <= 1'b0;
      pair_seen_q <= 1'b0;
    end else begin
      if (out_first != '0) begin
        first_seen_q <= 1'b1;
      end
      if (out_pair != '0) begin
        pair_seen_q <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && !flush_i) begin
      // The first specimen comes before the fused pair
      fused_order_a : assert ((out_pair & ~first_before) == '0 || first_seen_q);
      // The pair is one LI micro-op that carries the eliminated nop
      fused_count_a : assert (pair_wrong == '0);
      // Neither the nop nor the addi is delivered on its own
      fused_hidden_a : assert (out_hidden == '0);
      // Each is delivered once
      fused_once_a : assert (((out_pair & (out_pair - 1'b1)) == '0) && !(pair_seen_q && out_pair != '0) &&
                             ((out_first & (out_first - 1'b1)) == '0) && !(first_seen_q && out_first != '0));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && !flush_i) begin
      pair_after_first_c : cover (out_pair != '0 && first_seen_q);
      pair_with_first_c : cover ((out_pair & first_before) != '0);
    end
  end

endmodule
