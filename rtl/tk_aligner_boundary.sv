// Stage P of the aligner: instruction starts, slot ranks and fusion pairs of one fetch block.
module tk_aligner_boundary
  import tk_pkg::*;
(
    // ASSERTION SAMPLING
    input logic clk_i,
    // The reset is sampled only through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic valid_i, // a block is held at stage P

    // FETCH BLOCK
    input logic      [WINDOW_BITS-1:0] data_i,
    input halfword_t                   start_hw_i,
    input halfword_t                   end_hw_i,
    input logic                        taken_i,
    input logic                        sequential_i,
    input logic      [BKPT_MASK_W-1:0] bkpt_mask_i,
    input fault_e                      fault_i,
    input logic                        carry_valid_i,

    // SLOT POSITIONS
    // Position 0 is the carried halfword and position i+1 is halfword i.
    output logic       [HALFWORDS:0]                 slot_mask_o,
    output logic       [HALFWORDS:0][HALFWORD_W-1:0] slot_rank_o,
    output halfword_t                                last_rank_o,
    output logic       [HALFWORDS:0]                 fuse_o,
    output logic       [HALFWORDS:0]                 bkpt_o,
    output slot_kind_e                               tail_kind_o,
    output logic                                     fault_high_o,
    output logic                                     dangling_o
);

  localparam int unsigned POSITIONS = HALFWORDS + 1;
  localparam int unsigned START_LEVELS = HALFWORD_W;
  localparam int unsigned RANK_LEVELS = $clog2(POSITIONS);
  localparam int unsigned TOTAL_W = HALFWORD_W + 1;
  localparam int unsigned PAD = 2;  // halfwords past the window seen by a pair

  typedef logic [HALFWORDS-1:0][15:0] window_halfwords_t;

  // HALFWORDS
  window_halfwords_t                 halfword;
  logic              [HALFWORDS-1:0] compressed;
  logic              [HALFWORDS-1:0] compressed_before;
  logic              [HALFWORDS-1:0] in_block;
  logic              [HALFWORDS-1:0] from_first;
  logic              [HALFWORDS-1:0] is_first;
  logic              [HALFWORDS-1:0] is_end;
  logic                              carry_in;
  logic                              fault;
  halfword_t                         first;

  assign halfword = window_halfwords_t'(data_i);
  assign carry_in = carry_valid_i && sequential_i;
  assign fault = fault_i != FAULT_NONE;
  assign first = carry_in ? HALFWORD_W'(1) : start_hw_i;

  for (genvar i = 0; i < HALFWORDS; i++) begin : g_halfword
    assign compressed[i] = halfword[i][1:0] != 2'b11;
    assign is_first[i] = HALFWORD_W'(i) == first;
    assign is_end[i] = HALFWORD_W'(i) == end_hw_i;
    assign in_block[i] = |is_end[HALFWORDS-1:i];
    assign from_first[i] = |is_first[i:0];
  end

  assign compressed_before = {compressed[HALFWORDS-2:0], 1'b0};

  // START PREFIX
  // Each halfword maps "the halfword before me starts an instruction" to
  // "I start one". The maps are composed as a Kogge-Stone prefix, and as the
  // map at the first halfword is constant, every composed map is constant too.
  logic [  START_LEVELS:0][HALFWORDS-1:0] start_if_clear;
  logic [START_LEVELS-1:0][HALFWORDS-1:0] start_if_set;
  logic [   HALFWORDS-1:0]                start;

  assign start_if_clear[0] = from_first;
  assign start_if_set[0]   = from_first & (is_first | compressed_before);

  for (genvar level = 0; level < START_LEVELS; level++) begin : g_start_level
    for (genvar i = 0; i < HALFWORDS; i++) begin : g_position
      if (i >= (1 << level)) begin : g_compose
        localparam int unsigned Below = i - (1 << level);

        assign start_if_clear[level+1][i] = start_if_clear[level][Below] ?
            start_if_set[level][i] : start_if_clear[level][i];
        if (level + 1 < START_LEVELS) begin : g_set
          assign start_if_set[level+1][i] = start_if_set[level][Below] ?
              start_if_set[level][i] : start_if_clear[level][i];
        end
      end else begin : g_pass
        assign start_if_clear[level+1][i] = start_if_clear[level][i];
        if (level + 1 < START_LEVELS) begin : g_set
          assign start_if_set[level+1][i] = start_if_set[level][i];
        end
      end
    end
  end

  assign start = start_if_clear[START_LEVELS];

  // OWNED INSTRUCTIONS
  logic [HALFWORDS-1:0] whole;  // starts an instruction that ends in the block
  logic [POSITIONS-1:0] inst_mask;
  logic [POSITIONS-1:0] normal_mask;
  logic [POSITIONS-1:0] first_mask;
  logic                 open;
  logic                 partial;
  logic                 empty;

  assign whole = start & in_block & (compressed | {1'b0, in_block[HALFWORDS-1:1]});
  assign open = |(start & ~compressed & is_end);
  assign partial = open && taken_i;
  assign inst_mask = {whole, carry_in};
  assign normal_mask = inst_mask | ({is_end, 1'b0} & {POSITIONS{partial}});
  assign empty = normal_mask == '0;
  assign first_mask = carry_in ? POSITIONS'(1) : {is_first, 1'b0};

  always_comb begin
    if (fault) begin
      slot_mask_o = first_mask;
      tail_kind_o = SLOT_FAULT;
    end else if (empty) begin
      slot_mask_o = {is_first, 1'b0};
      tail_kind_o = SLOT_EMPTY;
    end else begin
      slot_mask_o = normal_mask;
      tail_kind_o = partial ? SLOT_PARTIAL : SLOT_INST;
    end
  end

  assign fault_high_o = fault && carry_in;
  assign dangling_o = open && !taken_i && !fault;
  assign bkpt_o = empty && !fault ? '0 : bkpt_mask_i;

  // SLOT RANKS
  // A fault or empty slot is the only slot of its block and sits where no
  // normal slot lies before it, so the ranks of the normal slots serve it.
  logic [RANK_LEVELS:0][POSITIONS-1:0][TOTAL_W-1:0] count;
  logic [POSITIONS-1:0][  TOTAL_W-1:0]              inclusive;

  for (genvar q = 0; q < POSITIONS; q++) begin : g_count_base
    assign count[0][q] = TOTAL_W'(normal_mask[q]);
  end

  for (genvar level = 0; level < RANK_LEVELS; level++) begin : g_count_level
    for (genvar q = 0; q < POSITIONS; q++) begin : g_position
      if (q >= (1 << level)) begin : g_add
        assign count[level+1][q] = count[level][q] + count[level][q-(1<<level)];
      end else begin : g_pass
        assign count[level+1][q] = count[level][q];
      end
    end
  end

  assign inclusive = count[RANK_LEVELS];
  assign slot_rank_o[0] = '0;

  for (genvar q = 1; q < POSITIONS; q++) begin : g_rank
    assign slot_rank_o[q] = inclusive[q-1][HALFWORD_W-1:0];
  end

  always_comb begin
    last_rank_o = '0;
    if (!fault && !empty) begin
      last_rank_o = HALFWORD_W'(inclusive[POSITIONS-1] - 1'b1);
    end
  end

  // FUSION PAIRS
  // Every halfword is expanded as if it started an instruction, so the pair
  // test runs beside the start prefix and only the final AND waits for it.
  tk_isa_pkg::expand_t [HALFWORDS+PAD-1:0] expanded;
  logic                [    HALFWORDS-1:0] whole_next;
  logic                [    HALFWORDS-1:0] whole_skip;
  logic                [    HALFWORDS-1:0] bkpt_here;
  logic                [    HALFWORDS-1:0] bkpt_next;
  logic                [    HALFWORDS-1:0] bkpt_skip;

  for (genvar i = 0; i < HALFWORDS; i++) begin : g_expand
    logic [31:0] raw;

    if (i + 1 < HALFWORDS) begin : g_inside
      assign raw = {halfword[i+1], halfword[i]};
    end else begin : g_last
      assign raw = {16'h0000, halfword[i]};
    end

    assign expanded[i] = tk_isa_pkg::expand(raw);
  end

  for (genvar i = HALFWORDS; i < HALFWORDS + PAD; i++) begin : g_expand_pad
    assign expanded[i] = '{illegal: 1'b1, inst: 32'h0000_0000};
  end

  assign whole_next = {1'b0, whole[HALFWORDS-1:1]};
  assign whole_skip = {2'b00, whole[HALFWORDS-1:2]};
  assign bkpt_here  = bkpt_mask_i[HALFWORDS:1];
  assign bkpt_next  = {1'b0, bkpt_here[HALFWORDS-1:1]};
  assign bkpt_skip  = {2'b00, bkpt_here[HALFWORDS-1:2]};
  assign fuse_o[0]  = 1'b0;

  for (genvar i = 0; i < HALFWORDS; i++) begin : g_pair
    tk_isa_pkg::expand_t second;
    logic                second_whole;
    logic                second_bkpt;
    logic                kind_match;

    assign second = compressed[i] ? expanded[i+1] : expanded[i+2];
    assign second_whole = compressed[i] ? whole_next[i] : whole_skip[i];
    assign second_bkpt = compressed[i] ? bkpt_next[i] : bkpt_skip[i];
    assign kind_match = tk_isa_pkg::fuse_kind(expanded[i].inst, second.inst) != FUSE_NONE;
    assign fuse_o[i+1] = kind_match && !expanded[i].illegal && !second.illegal && whole[i] &&
        second_whole && !bkpt_here[i] && !second_bkpt && !fault;
  end

  // ASSERTIONS
  `include "tk_assert.svh"

`ifndef SYNTHESIS
  logic one_slot;
  logic normal_slots;
  logic [HALFWORD_W:0] slot_count;

  assign one_slot = tail_kind_o == SLOT_FAULT || tail_kind_o == SLOT_EMPTY;
  assign normal_slots = tail_kind_o == SLOT_INST || tail_kind_o == SLOT_PARTIAL;
  assign slot_count = (HALFWORD_W + 1)'($unsigned($countones(slot_mask_o)));

  `TK_ASSERT(outputs_known_a, valid_i |-> !$isunknown({slot_mask_o, slot_rank_o, last_rank_o,
                                                       fuse_o, bkpt_o, tail_kind_o, fault_high_o,
                                                       dangling_o}))
  `TK_ASSERT(some_slot_a, valid_i |-> slot_mask_o != '0)
  `TK_ASSERT(single_slot_a, valid_i && one_slot |-> $onehot(slot_mask_o))
  `TK_ASSERT(last_rank_counts_a,
             valid_i && normal_slots |-> last_rank_o == HALFWORD_W'(slot_count - 1'b1))
  `TK_ASSERT(slots_in_block_a,
             valid_i && tail_kind_o != SLOT_FAULT |-> (slot_mask_o[HALFWORDS:1] & ~in_block) == '0)
  `TK_ASSERT(carry_slot_a, valid_i && slot_mask_o[0] |-> carry_in)
  `TK_ASSERT(fuse_on_slots_a, valid_i |-> (fuse_o & ~slot_mask_o) == '0 && !fuse_o[0])
  `TK_ASSERT(fuse_in_normal_block_a, valid_i && !normal_slots |-> fuse_o == '0)
  `TK_ASSERT(partial_when_taken_a, valid_i && tail_kind_o == SLOT_PARTIAL |-> taken_i && !fault)
  `TK_ASSERT(dangling_when_not_taken_a, valid_i && dangling_o |-> !taken_i && !fault)
  `TK_ASSERT(fault_high_on_carry_a,
             valid_i && fault_high_o |-> tail_kind_o == SLOT_FAULT && slot_mask_o == POSITIONS'(1))
  `TK_ASSERT(empty_without_breakpoint_a, valid_i && tail_kind_o == SLOT_EMPTY |-> bkpt_o == '0)

  `TK_COVER(partial_c, valid_i && tail_kind_o == SLOT_PARTIAL)
  `TK_COVER(empty_c, valid_i && tail_kind_o == SLOT_EMPTY)
  `TK_COVER(dangling_c, valid_i && dangling_o)
  `TK_COVER(fused_c, valid_i && fuse_o != '0)
`endif

endmodule
