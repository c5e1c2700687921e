// Aligner and predecoder: two windows per cycle into an instruction queue, decode groups from its head.
module tk_aligner
  import tk_pkg::*;
(
    input logic clk_i,
    // The assertions also sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // WINDOWS FROM THE INSTRUCTION CACHE
    // The icache pointers, ASID and translation fields of a window are not
    // needed to align it, so those bits are left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [FETCH_WIDTH-1:0] window_valid_i,
    input  window_t [FETCH_WIDTH-1:0] window_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [FETCH_WIDTH-1:0] window_credit_o,

    // BLOCKS WRITTEN TO THE INSTRUCTION QUEUE, with the carry-in found for each
    output logic [FETCH_WIDTH-1:0] block_valid_o,
    output seq_t [FETCH_WIDTH-1:0] block_seq_o,
    output logic [FETCH_WIDTH-1:0] block_carry_o,

    // SLOTS TO THE DECODER
    output logic  [ALIGN_WIDTH-1:0] slot_valid_o,
    output slot_t [ALIGN_WIDTH-1:0] slot_o,
    input  logic                    slot_ready_i
);

  `include "tk_assert.svh"

  localparam int unsigned POSITIONS = HALFWORDS + 1;
  localparam int unsigned SLOT_COUNT_W = HALFWORD_W + 1;
  localparam int unsigned SPACE_W = $clog2(INST_QUEUE_DEPTH + 1);
  localparam int unsigned BUFFER_COUNT_W = $clog2(FETCH_BUF_DEPTH + 1);
  localparam int unsigned CREDIT_COUNT_W = $clog2(FETCH_WIDTH + 1);
  localparam int unsigned BOUNDARIES = FETCH_WIDTH + 1;
  localparam halfword_t LAST_HALFWORD = HALFWORD_W'(HALFWORDS - 1);

  typedef logic [POSITIONS-1:0][15:0] halfwords_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [SPACE_W-1:0] space_t;
  typedef logic [SPACE_W:0] room_t;  // two full windows overflow space_t

  if (ALIGN_WIDTH != DECODE_WIDTH + 1) begin : g_width_check
    $error("the aligner adds exactly one fusion slot to the decode width");
  end

  if (FETCH_WIDTH != 2) begin : g_fetch_check
    $error("stage P takes exactly two windows per cycle");
  end

  // FETCHED WINDOW
  typedef struct packed {
    logic [WINDOW_BITS-1:0] data;
    va_window_t             va_window;
    seq_t                   seq;
    halfword_t              start_hw;
    halfword_t              end_hw;
    logic                   taken;
    logic                   sequential;
    logic [BKPT_MASK_W-1:0] bkpt_mask;
    fault_e                 fault;
    logic                   after_uoc;
    logic                   uoc_carry;
    logic [15:0]            uoc_carry_bits;
  } fetched_t;

  // MARKED WINDOW
  typedef struct packed {
    logic [POSITIONS-1:0]                 slot_mask;
    logic [POSITIONS-1:0][HALFWORD_W-1:0] slot_rank;
    logic [POSITIONS-1:0]                 fuse;
    logic [POSITIONS-1:0]                 bkpt;
    halfword_t                            last_rank;
    slot_kind_e                           tail_kind;
    logic                                 fault_high;
  } marked_t;

  // STAGED WINDOW
  typedef struct packed {
    halfwords_t halfword;
    va_window_t va_window;
    fault_e     fault;
    seq_t       seq;
    logic       carry;      // carry-in found at the boundary search
    marked_t    marked;
  } staged_t;

  // FETCH BUFFER
  fetched_t [   FETCH_WIDTH-1:0] incoming;
  fetched_t [   FETCH_WIDTH-1:0] head;
  logic     [   FETCH_WIDTH-1:0] head_valid;
  logic     [   FETCH_WIDTH-1:0] push;
  logic     [   FETCH_WIDTH-1:0] pop;
  logic     [BUFFER_COUNT_W-1:0] buffer_count;

  for (genvar w = 0; w < FETCH_WIDTH; w++) begin : g_incoming
    assign incoming[w] = '{
            data: window_i[w].data,
            va_window: window_i[w].fetch.va_window,
            seq: window_i[w].fetch.seq,
            start_hw: window_i[w].fetch.start_hw,
            end_hw: window_i[w].fetch.end_hw,
            taken: window_i[w].fetch.taken,
            sequential: window_i[w].fetch.sequential,
            bkpt_mask: window_i[w].fetch.bkpt_mask,
            fault: window_i[w].fault,
            after_uoc: window_i[w].fetch.after_uoc,
            uoc_carry: window_i[w].fetch.uoc_carry,
            uoc_carry_bits: window_i[w].fetch.uoc_carry_bits
        };
    assign push[w] = window_valid_i[w] && !flush_i;
  end

  tk_aligner_fetch_buffer #(
      .entry_t(fetched_t),
      .DEPTH  (FETCH_BUF_DEPTH),
      .WIDTH  (FETCH_WIDTH)
  ) u_fetch_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_i      (push),
      .push_entry_i(incoming),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (pop),
      .count_o     (buffer_count)
  );

  // CARRY SOURCES
  // The first window carries the halfword left by the last window written,
  // or the one the micro-op cache hands over after its own block. The second
  // window carries the first window's dangling halfword. A taken block never
  // dangles, so its target never sees a carry.
  logic                      carry_valid_q;
  logic    [           15:0] carry_halfword_q;
  logic                      faulted_q;  // fault slot written, windows dropped until flush
  logic                      first_carry;
  logic    [           15:0] first_carry_halfword;
  logic                      second_carry;
  logic    [           15:0] second_carry_halfword;
  logic    [ BOUNDARIES-1:0] boundary_carry;
  marked_t [ BOUNDARIES-1:0] boundary;
  logic    [ BOUNDARIES-1:0] boundary_dangling;
  marked_t [FETCH_WIDTH-1:0] marked;
  logic    [FETCH_WIDTH-1:0] dangling;

  always_comb begin
    if (head[0].after_uoc) begin
      first_carry = head[0].uoc_carry;
      first_carry_halfword = head[0].uoc_carry_bits;
    end else begin
      first_carry = carry_valid_q;
      first_carry_halfword = carry_halfword_q;
    end
  end

  // BOUNDARIES
  // The second window's boundaries are found for both carry values beside
  // the first window's, and the first window's dangling flag picks one.
  // Boundary 0 is the first window, 1 and 2 the second without and with a
  // carry.
  assign boundary_carry = {1'b1, 1'b0, first_carry};

  for (genvar b = 0; b < BOUNDARIES; b++) begin : g_boundary
    localparam int unsigned Window = b == 0 ? 0 : 1;

    tk_aligner_boundary u_boundary (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (head_valid[Window]),
        .data_i       (head[Window].data),
        .start_hw_i   (head[Window].start_hw),
        .end_hw_i     (head[Window].end_hw),
        .taken_i      (head[Window].taken),
        .sequential_i (head[Window].sequential),
        .bkpt_mask_i  (head[Window].bkpt_mask),
        .fault_i      (head[Window].fault),
        .carry_valid_i(boundary_carry[b]),
        .slot_mask_o  (boundary[b].slot_mask),
        .slot_rank_o  (boundary[b].slot_rank),
        .last_rank_o  (boundary[b].last_rank),
        .fuse_o       (boundary[b].fuse),
        .bkpt_o       (boundary[b].bkpt),
        .tail_kind_o  (boundary[b].tail_kind),
        .fault_high_o (boundary[b].fault_high),
        .dangling_o   (boundary_dangling[b])
    );
  end

  // A second window that follows a micro-op cache block (its sequence number
  // is not the first window's plus one) takes the handed-over halfword.
  always_comb begin
    if (head[1].after_uoc) begin
      second_carry = head[1].uoc_carry;
      second_carry_halfword = head[1].uoc_carry_bits;
    end else begin
      second_carry = boundary_dangling[0];
      second_carry_halfword = head[0].data[WINDOW_BITS-1-:16];
    end
  end

  assign marked[0]   = boundary[0];
  assign marked[1]   = second_carry ? boundary[2] : boundary[1];
  assign dangling[0] = boundary_dangling[0];
  assign dangling[1] = second_carry ? boundary_dangling[2] : boundary_dangling[1];

  // STAGE P LOAD
  // The marked windows go into the stage register as its slots free up, and
  // leave the fetch buffer then. The second only follows the first in the
  // same cycle. Windows are dropped without a load after a fault window until
  // the flush, and still return their credits. The carry follows the last
  // window loaded, which is the last one the queue will be written with.
  halfwords_t [FETCH_WIDTH-1:0] halfword;
  logic       [FETCH_WIDTH-1:0] load;
  logic       [FETCH_WIDTH-1:0] room;
  logic       [FETCH_WIDTH-1:0] fault;
  staged_t    [FETCH_WIDTH-1:0] load_entry;

  assign halfword[0] = halfwords_t'({head[0].data, first_carry_halfword});
  assign halfword[1] = halfwords_t'({head[1].data, second_carry_halfword});

  for (genvar w = 0; w < FETCH_WIDTH; w++) begin : g_load
    assign fault[w] = head[w].fault != FAULT_NONE;
    assign load_entry[w] = '{
            halfword: halfword[w],
            va_window: head[w].va_window,
            fault: head[w].fault,
            seq: head[w].seq,
            carry: w == 0 ? first_carry : second_carry,
            marked: marked[w]
        };
  end

  assign load[0] = head_valid[0] && !faulted_q && !flush_i && room[0];
  assign load[1] = head_valid[1] && load[0] && !fault[0] && room[1];
  assign pop[0]  = head_valid[0] && !flush_i && (faulted_q || load[0]);
  assign pop[1]  = head_valid[1] && !flush_i && (faulted_q || load[1] || (load[0] && fault[0]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= 1'b0;
      faulted_q <= 1'b0;
    end else if (flush_i) begin
      carry_valid_q <= 1'b0;
      faulted_q <= 1'b0;
    end else if (load[1]) begin
      carry_valid_q <= dangling[1];
      faulted_q <= fault[1];
    end else if (load[0]) begin
      carry_valid_q <= dangling[0];
      faulted_q <= fault[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[1] && dangling[1]) begin
      carry_halfword_q <= head[1].data[WINDOW_BITS-1-:16];
    end else if (!load[1] && load[0] && dangling[0]) begin
      carry_halfword_q <= head[0].data[WINDOW_BITS-1-:16];
    end
  end

  // STAGE REGISTER
  // The queue is written a cycle after the boundary search, from registers,
  // so the search and the room compare sit in different cycles.
  logic    [FETCH_WIDTH-1:0] staged_valid;
  staged_t [FETCH_WIDTH-1:0] staged;
  logic    [FETCH_WIDTH-1:0] write;

  tk_aligner_stage #(
      .entry_t(staged_t),
      .WIDTH  (FETCH_WIDTH)
  ) u_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .load_i      (load),
      .load_entry_i(load_entry),
      .room_o      (room),
      .valid_o     (staged_valid),
      .entry_o     (staged),
      .write_i     (write)
  );

  // MARKED SLOTS
  function automatic slot_t mark(halfwords_t window_halfword, va_window_t va_window,
                                 fault_e window_fault, seq_t seq, logic last, slot_kind_e tail_kind,
                                 logic bkpt, logic fault_high, logic fuse, int unsigned position);
    logic [15:0] low;
    logic [15:0] high;
    slot_t slot;

    low = window_halfword[position];
    high = position + 1 < POSITIONS ? window_halfword[position+1] : 16'h0000;

    slot.last = last;
    slot.kind = last ? tail_kind : SLOT_INST;
    slot.compressed = slot.kind == SLOT_INST && low[1:0] != 2'b11;
    slot.bits = '0;
    if (slot.kind == SLOT_INST) begin
      slot.bits = slot.compressed ? {16'h0000, low} : {high, low};
    end else if (slot.kind == SLOT_PARTIAL) begin
      slot.bits = {16'h0000, low};
    end
    if (position == 0) begin
      slot.pc = {va_window - va_window_t'(1), LAST_HALFWORD, 1'b0};
    end else begin
      slot.pc = {va_window, HALFWORD_W'(position - 1), 1'b0};
    end
    slot.straddler = position == 0 && slot.kind == SLOT_INST;
    slot.bkpt = bkpt;
    slot.fault = window_fault;
    slot.fault_high = fault_high;
    slot.fuse_next = fuse;
    slot.seq = seq;
    return slot;
  endfunction

  logic        [FETCH_WIDTH-1:0][POSITIONS-1:0]                 write_mask;
  logic        [FETCH_WIDTH-1:0][POSITIONS-1:0][HALFWORD_W-1:0] write_rank;
  slot_t       [FETCH_WIDTH-1:0][POSITIONS-1:0]                 write_slot;
  slot_count_t [FETCH_WIDTH-1:0]                                write_count;

  for (genvar w = 0; w < FETCH_WIDTH; w++) begin : g_write
    assign write_mask[w]  = staged[w].marked.slot_mask;
    assign write_rank[w]  = staged[w].marked.slot_rank;
    assign write_count[w] = slot_count_t'(staged[w].marked.last_rank) + 1'b1;

    for (genvar q = 0; q < POSITIONS; q++) begin : g_mark
      assign write_slot[w][q] = mark(
          staged[w].halfword,
          staged[w].va_window,
          staged[w].fault,
          staged[w].seq,
          staged[w].marked.slot_rank[q] == staged[w].marked.last_rank,
          staged[w].marked.tail_kind,
          staged[w].marked.bkpt[q],
          staged[w].marked.fault_high,
          staged[w].marked.fuse[q],
          q
      );
    end
  end

  // STAGE W
  // A staged window is written whole when the queue has room for its slots
  // after stage X's take. The second only follows the first in the same
  // cycle. The room is compared for every take, and stage X's one-hot take
  // picks the result, so the compare does not wait for the group.
  space_t                 free;
  logic   [ALIGN_WIDTH:0] take;
  logic   [ALIGN_WIDTH:0] first_fits;
  logic   [ALIGN_WIDTH:0] pair_fits;
  room_t                  pair_count;

  assign pair_count = room_t'(write_count[0]) + room_t'(write_count[1]);

  for (genvar t = 0; t <= ALIGN_WIDTH; t++) begin : g_fits
    assign first_fits[t] = room_t'(write_count[0]) <= room_t'(free) + room_t'(t);
    assign pair_fits[t]  = pair_count <= room_t'(free) + room_t'(t);
  end

  assign write[0] = staged_valid[0] && !flush_i && |(first_fits & take);
  assign write[1] = staged_valid[1] && write[0] && |(pair_fits & take);

  // INSTRUCTION QUEUE AND STAGE X
  tk_aligner_inst_queue u_inst_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .write_i      (write),
      .write_count_i(write_count),
      .write_mask_i (write_mask),
      .write_rank_i (write_rank),
      .write_slot_i (write_slot),
      .free_o       (free),
      .take_o       (take),
      .slot_valid_o (slot_valid_o),
      .slot_o       (slot_o),
      .slot_ready_i (slot_ready_i)
  );

  // CREDITS
  // One credit per window retired, returned in the next cycle. The icache
  // restores every credit at a flush, so none is returned then.
  logic [FETCH_WIDTH-1:0] credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= pop;
    end
  end

  assign window_credit_o = flush_i ? '0 : credit_q;

  // BLOCKS WRITTEN
  assign block_valid_o = write;
  assign block_seq_o = {staged[1].seq, staged[0].seq};
  assign block_carry_o = {staged[1].carry, staged[0].carry};

  // ASSERTIONS
  logic [CREDIT_COUNT_W-1:0] credits_held;
  logic [FETCH_WIDTH-1:0] straddler_next;

  assign credits_held = CREDIT_COUNT_W'(credit_q[0]) + CREDIT_COUNT_W'(credit_q[1]);
  assign straddler_next[0] = head_valid[0] && !faulted_q && first_carry && head[0].sequential;
  assign straddler_next[1] = head_valid[1] && !faulted_q && second_carry && head[1].sequential;

  for (genvar k = 0; k < ALIGN_WIDTH; k++) begin : g_slot_check
    if (k + 1 < ALIGN_WIDTH) begin : g_next
      `TK_ASSERT(same_block_until_last,
                 slot_valid_o[k+1] && !slot_o[k].last |-> slot_o[k+1].seq == slot_o[k].seq)
      `TK_ASSERT(
          next_block_consecutive,
          slot_valid_o[k+1] && slot_o[k].last |-> slot_o[k+1].seq == slot_o[k].seq + seq_t'(1))
      `TK_ASSERT(fused_pair_clean,
                 slot_valid_o[k] && slot_o[k].fuse_next |->
                 slot_valid_o[k+1] && !slot_o[k+1].fuse_next && !slot_o[k].last &&
                 slot_o[k+1].kind == SLOT_INST && slot_o[k].kind == SLOT_INST)
    end
  end

  for (genvar w = 0; w < FETCH_WIDTH; w++) begin : g_window_check
    `TK_ASSERT(after_uoc_sequential, head_valid[w] && head[w].after_uoc |-> head[w].sequential)
    `TK_ASSERT(straddler_block_at_zero, straddler_next[w] |-> head[w].start_hw == '0)
    `TK_ASSERT(not_taken_block_to_window_end,
               head_valid[w] && !head[w].taken |-> head[w].end_hw == LAST_HALFWORD)
    `TK_ASSERT(block_start_before_end, head_valid[w] |-> head[w].start_hw <= head[w].end_hw)
  end

  `TK_ASSERT_KNOWN(slot_valid_known, slot_valid_o)
  `TK_ASSERT_KNOWN(window_credit_known, window_credit_o)
  `TK_ASSERT(slot_valid_contiguous, ((slot_valid_o + 1'b1) & slot_valid_o) == '0)
  `TK_ASSERT(fusion_slot_only_for_pair,
             slot_valid_o[DECODE_WIDTH] |-> slot_o[DECODE_WIDTH-1].fuse_next)
  `TK_ASSERT(last_slot_not_fused, slot_valid_o[ALIGN_WIDTH-1] |-> !slot_o[ALIGN_WIDTH-1].fuse_next)
  `TK_ASSERT(window_valid_contiguous, window_valid_i[1] |-> window_valid_i[0])
  `TK_ASSERT(window_pair_consecutive,
             window_valid_i[1] |-> window_i[1].fetch.seq == window_i[0].fetch.seq + seq_t'(1))
  `TK_ASSERT(windows_held_within_depth,
             buffer_count + BUFFER_COUNT_W'(credits_held) <= BUFFER_COUNT_W'(FETCH_BUF_DEPTH))
  `TK_ASSERT(credit_after_retire, pop != '0 |=> window_credit_o != '0 || flush_i)
  `TK_ASSERT(credit_only_after_retire, pop == '0 |=> window_credit_o == '0)
  `TK_ASSERT(credit_contiguous, window_credit_o[1] |-> window_credit_o[0])
  `TK_ASSERT(pop_in_order, pop[1] |-> pop[0])
  `TK_ASSERT(staged_after_fault_alone, staged_valid[1] |-> staged[0].fault == FAULT_NONE)
  `TK_ASSERT(
      second_follows_first,
      head_valid[1] && head[1].sequential && !head[1].after_uoc |-> head[1].seq == head[0].seq + seq_t'(1))

  `TK_COVER(cover_two_windows, write == '1)
  `TK_COVER(cover_second_straddler, load[1] && second_carry && !head[1].after_uoc)
  `TK_COVER(cover_fusion_slot, slot_valid_o[DECODE_WIDTH] && slot_ready_i)
  `TK_COVER(cover_three_blocks, slot_valid_o[2] && slot_o[0].last && slot_o[1].last && slot_ready_i)
  `TK_COVER(cover_straddler, slot_valid_o[0] && slot_o[0].straddler)
  `TK_COVER(cover_partial, slot_valid_o[0] && slot_o[0].kind == SLOT_PARTIAL)
  `TK_COVER(cover_empty, slot_valid_o[0] && slot_o[0].kind == SLOT_EMPTY)
  `TK_COVER(cover_fault, slot_valid_o[0] && slot_o[0].kind == SLOT_FAULT)

endmodule
