// Micro-op cache build start: block boundaries in the decoder's groups and the block a build takes.
`include "tk_assert.svh"

module tk_uop_cache_start
  import tk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // LEGACY MICRO-OPS
    input logic [DECODE_WIDTH-1:0] build_valid_i,
    input uop_t [DECODE_WIDTH-1:0] build_uop_i,
    input logic [  DONE_WIDTH-1:0] build_done_valid_i,
    input seq_t [  DONE_WIDTH-1:0] build_done_seq_i,

    // IN-FLIGHT ROWS
    input uc_flight_t [FTQ_DEPTH-1:0] row_i,
    input seq_t       [FTQ_DEPTH-1:0] row_seq_i,
    input logic       [FTQ_DEPTH-1:0] row_ready_i,
    input logic       [FTQ_DEPTH-1:0] row_live_i,
    input logic       [FTQ_DEPTH-1:0] row_hit_i,

    // OLDEST ELIGIBLE BLOCK BEGINNING IN THE GROUP
    output logic                          found_o,
    output logic                          empty_o,     // it has no micro-op
    output logic       [DECODE_WIDTH-1:0] pick_o,      // slot of its first micro-op
    output seq_t                          seq_o,
    output uc_flight_t                    row_o,
    output logic                          carry_in_o,
    output logic                          marked_o,    // not to be built
    output logic                          done_o,      // its done report is in the group
    output logic                          exception_o  // one of its micro-ops has an exception
);

  localparam int unsigned INDEX_W = FTQ_INDEX_W;

  typedef logic [INDEX_W-1:0] index_t;

  // BLOCK BOUNDARIES IN THE MICRO-OP STREAM
  // The block that was open at the end of the last group continues into this
  // one, so a block is captured only from its first micro-op.
  logic open_q;
  seq_t open_seq_q;
  logic [DECODE_WIDTH-1:0] first_uop;
  logic [DONE_WIDTH-1:0] empty_block;
  index_t [DECODE_WIDTH-1:0] uop_index;
  index_t [DONE_WIDTH-1:0] done_index;
  logic [DECODE_WIDTH-1:0] uop_eligible;
  logic [DONE_WIDTH-1:0] empty_eligible;
  seq_t last_seq;
  logic any_uop;
  logic last_done;
  logic open_done;

  always_comb begin
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      if (i == 0) begin
        first_uop[i] = build_valid_i[i] && !(open_q && build_uop_i[i].seq == open_seq_q);
      end else begin
        first_uop[i] = build_valid_i[i] && build_uop_i[i].seq != build_uop_i[i-1].seq;
      end
      uop_index[i] = build_uop_i[i].seq[INDEX_W-1:0];
      uop_eligible[i] = first_uop[i] && row_ready_i[uop_index[i]] &&
          row_seq_i[uop_index[i]] == build_uop_i[i].seq;
    end

    for (int unsigned j = 0; j < DONE_WIDTH; j++) begin
      empty_block[j] = build_done_valid_i[j] && !(open_q && build_done_seq_i[j] == open_seq_q);
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        if (build_valid_i[i] && build_uop_i[i].seq == build_done_seq_i[j]) begin
          empty_block[j] = 1'b0;
        end
      end
      done_index[j] = build_done_seq_i[j][INDEX_W-1:0];
      empty_eligible[j] = empty_block[j] && row_ready_i[done_index[j]] &&
          row_seq_i[done_index[j]] == build_done_seq_i[j];
    end

    any_uop  = build_valid_i[0];
    last_seq = build_uop_i[0].seq;
    for (int unsigned i = 1; i < DECODE_WIDTH; i++) begin
      if (build_valid_i[i]) begin
        last_seq = build_uop_i[i].seq;
      end
    end
    last_done = 1'b0;
    open_done = 1'b0;
    for (int unsigned j = 0; j < DONE_WIDTH; j++) begin
      if (build_done_valid_i[j] && build_done_seq_i[j] == last_seq) begin
        last_done = 1'b1;
      end
      if (build_done_valid_i[j] && build_done_seq_i[j] == open_seq_q) begin
        open_done = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      open_seq_q <= '0;
    end else if (flush_i) begin
      open_q <= 1'b0;
    end else if (any_uop) begin
      open_q     <= !last_done;
      open_seq_q <= last_seq;
    end else if (open_q && open_done) begin
      open_q <= 1'b0;
    end
  end

  // PICK
  // A group can end several blocks and begin another. Only the oldest
  // eligible block that begins in it is taken, and every other block of the
  // group goes unbuilt.
  logic start_found;
  logic empty_found;
  logic start_empty;
  logic [DECODE_WIDTH-1:0] start_pick;  // first eligible block by slot
  logic [DONE_WIDTH-1:0] empty_pick;  // first eligible block with no micro-op
  seq_t start_uop_seq;
  seq_t empty_seq;
  seq_t [DECODE_WIDTH-1:0][DONE_WIDTH-1:0] pair_age;
  logic [DECODE_WIDTH-1:0][DONE_WIDTH-1:0] pair_empty_older;
  logic empty_older;
  seq_t start_seq;
  index_t start_index;


  // First eligible block by slot, and first eligible block with no micro-op
  always_comb begin
    start_pick = '0;
    start_uop_seq = build_uop_i[0].seq;
    for (int unsigned i = DECODE_WIDTH; i > 0; i--) begin
      if (uop_eligible[i-1]) begin
        start_pick = '0;
        start_pick[i-1] = 1'b1;
        start_uop_seq = build_uop_i[i-1].seq;
      end
    end
    empty_pick = '0;
    empty_seq  = build_done_seq_i[0];
    for (int unsigned j = DONE_WIDTH; j > 0; j--) begin
      if (empty_eligible[j-1]) begin
        empty_pick = '0;
        empty_pick[j-1] = 1'b1;
        empty_seq = build_done_seq_i[j-1];
      end
    end
  end

  assign start_found = |start_pick;
  assign empty_found = |empty_pick;
  // A straddling block often ends in the group that carries the next block's
  // first micro-ops. It is taken when it is the older of the two, because the
  // block after it is sequential and not looked up in legacy mode, so leaving
  // it unbuilt would keep both on the legacy path. The ages are compared for
  // every pair of slot and done report, and the picks select one.
  always_comb begin
    empty_older = 1'b0;
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      for (int unsigned j = 0; j < DONE_WIDTH; j++) begin
        pair_age[i][j] = build_uop_i[i].seq - build_done_seq_i[j];
        pair_empty_older[i][j] = !pair_age[i][j][SEQ_W-1];
        if (start_pick[i] && empty_pick[j] && pair_empty_older[i][j]) begin
          empty_older = 1'b1;
        end
      end
    end
  end
  assign start_empty = empty_found && (!start_found || empty_older);
  assign start_seq   = start_empty ? empty_seq : start_uop_seq;
  assign start_index = start_seq[INDEX_W-1:0];

  // START MARKS
  // A straddler lies in the previous window, so carry-in shows in the first
  // micro-op's PC. Its first halfword came from the block before, whose mark
  // is inherited unless that block was cached. The marks are found for every
  // slot beside the pick, which only selects one, because the abort decides
  // the next state.
  uc_flight_t [DECODE_WIDTH-1:0] slot_row;
  index_t [DECODE_WIDTH-1:0] slot_pred_index;
  logic [DECODE_WIDTH-1:0] slot_carry_in;
  logic [DECODE_WIDTH-1:0] slot_pred_marked;
  logic [DECODE_WIDTH-1:0] slot_marked;
  logic [DONE_WIDTH-1:0] empty_marked;

  for (genvar i = 0; i < DECODE_WIDTH; i++) begin : g_slot_mark
    assign slot_row[i] = row_i[uop_index[i]];
    assign slot_pred_index[i] = uop_index[i] - index_t'(1);
    assign slot_carry_in[i] = build_uop_i[i].pc[VA_W-1:WINDOW_OFFSET_W] != slot_row[i].key.window;
    assign slot_pred_marked[i] = !row_live_i[slot_pred_index[i]] ||
        row_seq_i[slot_pred_index[i]] != build_uop_i[i].seq - seq_t'(1);
    assign slot_marked[i] = row_hit_i[uop_index[i]] ||
        (slot_carry_in[i] && !slot_row[i].after_uoc && slot_pred_marked[i]);
  end

  for (genvar j = 0; j < DONE_WIDTH; j++) begin : g_empty_mark
    assign empty_marked[j] = row_hit_i[done_index[j]];
  end

  // START BLOCK BY SLOT
  // Whether a slot's block is done in this group and whether any of its
  // micro-ops has an exception are found for every slot, so the build's next
  // state only selects them. A block with no micro-op is done and has none.
  logic [DECODE_WIDTH-1:0] slot_done;
  logic [DECODE_WIDTH-1:0] slot_exception;

  always_comb begin
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      slot_done[i] = 1'b0;
      slot_exception[i] = 1'b0;
      for (int unsigned j = 0; j < DONE_WIDTH; j++) begin
        if (build_done_valid_i[j] && build_done_seq_i[j] == build_uop_i[i].seq) begin
          slot_done[i] = 1'b1;
        end
      end
      for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
        if (build_valid_i[k] && build_uop_i[k].seq == build_uop_i[i].seq &&
            build_uop_i[k].exc != EXC_NONE) begin
          slot_exception[i] = 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  assign found_o = start_found || start_empty;
  assign empty_o = start_empty;
  assign pick_o = start_pick;
  assign seq_o = start_seq;
  assign row_o = row_i[start_index];
  assign carry_in_o = !start_empty && |(start_pick & slot_carry_in);
  assign marked_o = start_empty ? |(empty_pick & empty_marked) : |(start_pick & slot_marked);
  assign done_o = start_empty || |(start_pick & slot_done);
  assign exception_o = !start_empty && |(start_pick & slot_exception);

  // ASSERTIONS
`ifndef SYNTHESIS
  // The start's mark from its own row, as the slot marks must give it
  index_t start_pred_index;
  logic   start_pred_marked;
  logic   start_marked_row;

  assign start_pred_index = start_index - index_t'(1);
  assign start_pred_marked = !row_live_i[start_pred_index] ||
      row_seq_i[start_pred_index] != start_seq - seq_t'(1);
  assign start_marked_row = row_hit_i[start_index] ||
      (carry_in_o && !row_o.after_uoc && start_pred_marked);

  `TK_ASSERT(MarkedAsRow, found_o |-> marked_o == start_marked_row)
  `TK_ASSERT(FoundOnlyReady,
             found_o |-> row_ready_i[start_index] && row_seq_i[start_index] == seq_o)
  `TK_ASSERT(PickOneSlot, $onehot0(pick_o))

  `TK_COVER(CoverEmptyBlockStart, found_o && empty_o)
  `TK_COVER(CoverEmptyBeforeUopBlock, found_o && empty_o && start_found)
  `TK_COVER(CoverCarryInStart, found_o && carry_in_o)
`endif

endmodule
