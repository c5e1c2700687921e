// Aligner and predecoder: instruction boundaries, straddlers and fusion pairing.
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
    input  logic    window_valid_i,
    input  window_t window_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    window_credit_o,

    // SLOTS TO THE DECODER
    output logic  [ALIGN_WIDTH-1:0] slot_valid_o,
    output slot_t [ALIGN_WIDTH-1:0] slot_o,
    input  logic                    slot_ready_i
);

  `include "tk_assert.svh"

  localparam int unsigned POSITIONS = HALFWORDS + 1;
  localparam int unsigned LEFT_W = HALFWORD_W + 1;
  localparam int unsigned FOLLOWING_SLOTS = ALIGN_WIDTH - 1;
  localparam int unsigned GROUP_W = $clog2(ALIGN_WIDTH + 1);
  localparam int unsigned BUFFER_COUNT_W = $clog2(FETCH_BUF_DEPTH + 1);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_SHIFT_W = $clog2(QUEUE_DEPTH + 1);
  localparam halfword_t LAST_HALFWORD = HALFWORD_W'(HALFWORDS - 1);

  typedef logic [POSITIONS-1:0][15:0] halfwords_t;
  typedef logic [LEFT_W-1:0] left_t;
  typedef logic [QUEUE_SHIFT_W-1:0] shift_t;

  if (ALIGN_WIDTH != DECODE_WIDTH + 1) begin : g_width_check
    $error("the aligner adds exactly one fusion slot to the decode width");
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

  // PREDECODED BLOCK
  typedef struct packed {
    halfwords_t                           halfword;      // carried halfword, then the window
    logic [POSITIONS-1:0]                 slot_mask;
    logic [POSITIONS-1:0][HALFWORD_W-1:0] slot_rank;
    logic [POSITIONS-1:0]                 fuse;
    logic [POSITIONS-1:0]                 bkpt;
    halfword_t                            last_rank;
    slot_kind_e                           tail_kind;
    fault_e                               fault;
    logic                                 fault_high;
    va_window_t                           va_window;
    va_window_t                           carry_window;
    seq_t                                 seq;
  } block_t;

  // FETCH BUFFER
  fetched_t                      incoming;
  fetched_t                      fetch_head;
  logic                          fetch_head_valid;
  logic                          pop;
  logic     [BUFFER_COUNT_W-1:0] buffer_count;

  assign incoming = '{
          data: window_i.data,
          va_window: window_i.fetch.va_window,
          seq: window_i.fetch.seq,
          start_hw: window_i.fetch.start_hw,
          end_hw: window_i.fetch.end_hw,
          taken: window_i.fetch.taken,
          sequential: window_i.fetch.sequential,
          bkpt_mask: window_i.fetch.bkpt_mask,
          fault: window_i.fault,
          after_uoc: window_i.fetch.after_uoc,
          uoc_carry: window_i.fetch.uoc_carry,
          uoc_carry_bits: window_i.fetch.uoc_carry_bits
      };

  tk_aligner_fetch_buffer #(
      .entry_t(fetched_t),
      .DEPTH  (FETCH_BUF_DEPTH)
  ) u_fetch_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_i      (window_valid_i && !flush_i),
      .push_entry_i(incoming),
      .head_valid_o(fetch_head_valid),
      .head_o      (fetch_head),
      .pop_i       (pop),
      .count_o     (buffer_count)
  );

  // STAGE P
  logic carry_valid_q;
  logic [15:0] carry_halfword_q;
  va_window_t carry_window_q;
  logic faulted_q;  // fault slot sent, windows dropped until flush
  logic block_ready;
  logic block_write;
  block_t fetched_block;
  logic [POSITIONS-1:0] slot_mask;
  logic [POSITIONS-1:0][HALFWORD_W-1:0] slot_rank;
  logic [POSITIONS-1:0] fuse;
  logic [POSITIONS-1:0] bkpt;
  halfword_t last_rank;
  slot_kind_e tail_kind;
  logic fault_high;
  logic dangling;
  logic carry_valid;
  logic [15:0] carry_halfword;
  va_window_t carry_window;

  // CARRY SOURCE
  // A block that follows a micro-op cache block takes that block's dangling
  // halfword, and its own carry is stale.
  always_comb begin
    if (fetch_head.after_uoc) begin
      carry_valid    = fetch_head.uoc_carry;
      carry_halfword = fetch_head.uoc_carry_bits;
      carry_window   = fetch_head.va_window - va_window_t'(1);
    end else begin
      carry_valid    = carry_valid_q;
      carry_halfword = carry_halfword_q;
      carry_window   = carry_window_q;
    end
  end

  tk_aligner_boundary u_boundary (
      .data_i       (fetch_head.data),
      .start_hw_i   (fetch_head.start_hw),
      .end_hw_i     (fetch_head.end_hw),
      .taken_i      (fetch_head.taken),
      .sequential_i (fetch_head.sequential),
      .bkpt_mask_i  (fetch_head.bkpt_mask),
      .fault_i      (fetch_head.fault),
      .carry_valid_i(carry_valid),
      .slot_mask_o  (slot_mask),
      .slot_rank_o  (slot_rank),
      .last_rank_o  (last_rank),
      .fuse_o       (fuse),
      .bkpt_o       (bkpt),
      .tail_kind_o  (tail_kind),
      .fault_high_o (fault_high),
      .dangling_o   (dangling)
  );

  assign fetched_block = '{
          halfword: halfwords_t'({fetch_head.data, carry_halfword}),
          slot_mask: slot_mask,
          slot_rank: slot_rank,
          fuse: fuse,
          bkpt: bkpt,
          last_rank: last_rank,
          tail_kind: tail_kind,
          fault: fetch_head.fault,
          fault_high: fault_high,
          va_window: fetch_head.va_window,
          carry_window: carry_window,
          seq: fetch_head.seq
      };

  // A window leaves the buffer when stage X has room for its block, or at
  // once while windows are being dropped after a fault.
  assign pop = fetch_head_valid && !flush_i && (faulted_q || block_ready);
  assign block_write = pop && !faulted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= 1'b0;
      faulted_q <= 1'b0;
    end else if (flush_i) begin
      carry_valid_q <= 1'b0;
      faulted_q <= 1'b0;
    end else if (block_write) begin
      carry_valid_q <= dangling;
      faulted_q <= fetch_head.fault != FAULT_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_write && dangling) begin
      carry_halfword_q <= fetch_head.data[WINDOW_BITS-1-:16];
      carry_window_q   <= fetch_head.va_window;
    end
  end

  // CREDITS
  logic credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= pop;
    end
  end

  // The icache restores every credit at a flush, so none is returned then.
  assign window_credit_o = credit_q && !flush_i;

  // SLOT EXTRACTION
  function automatic slot_t extract(block_t block, halfword_t target);
    logic [POSITIONS-1:0] select;
    logic [15:0] low;
    logic [15:0] high;
    halfword_t position;
    slot_t slot;

    for (int unsigned q = 0; q < POSITIONS; q++) begin
      select[q] = block.slot_mask[q] && block.slot_rank[q] == target;
    end

    low = '0;
    high = '0;
    position = '0;
    for (int unsigned q = 0; q < POSITIONS; q++) begin
      low = low | (block.halfword[q] & {16{select[q]}});
    end
    for (int unsigned q = 0; q + 1 < POSITIONS; q++) begin
      high = high | (block.halfword[q+1] & {16{select[q]}});
    end
    for (int unsigned q = 1; q < POSITIONS; q++) begin
      position = position | (HALFWORD_W'(q - 1) & {HALFWORD_W{select[q]}});
    end

    slot.last = target == block.last_rank;
    slot.kind = slot.last ? block.tail_kind : SLOT_INST;
    slot.compressed = slot.kind == SLOT_INST && low[1:0] != 2'b11;
    slot.bits = '0;
    if (slot.kind == SLOT_INST) begin
      slot.bits = slot.compressed ? {16'h0000, low} : {high, low};
    end else if (slot.kind == SLOT_PARTIAL) begin
      slot.bits = {16'h0000, low};
    end
    slot.pc = select[0] ? {block.carry_window, LAST_HALFWORD, 1'b0} :
        {block.va_window, position, 1'b0};
    slot.straddler = select[0] && slot.kind == SLOT_INST;
    slot.bkpt = |(select & block.bkpt);
    slot.fault = block.fault;
    slot.fault_high = block.fault_high;
    slot.fuse_next = |(select & block.fuse);
    slot.seq = block.seq;
    return slot;
  endfunction

  // STAGE X
  // Blocks wait in a short queue. A group takes slots from the head block
  // and then from the block after it, never from a third. The third entry
  // keeps two blocks ready after a group that finishes both.
  logic      [    QUEUE_DEPTH-1:0] queue_valid_q;
  block_t    [    QUEUE_DEPTH-1:0] queue_block_q;
  logic      [    QUEUE_DEPTH-1:0] queue_valid_d;
  block_t    [    QUEUE_DEPTH-1:0] queue_block_d;
  logic      [    QUEUE_DEPTH-1:0] queue_write;
  shift_t                          retire;
  shift_t                          write_index;
  halfword_t                       current_sent_q;
  left_t                           current_left_q;
  halfword_t                       current_sent_d;
  left_t                           current_left_d;
  logic                            current_valid;
  block_t                          current_block;
  logic                            following_valid;
  logic                            following_next;  // next block in FTQ order
  block_t                          following_block;
  slot_t     [    ALIGN_WIDTH-1:0] current_slot;
  slot_t     [FOLLOWING_SLOTS-1:0] following_slot;
  slot_t     [    ALIGN_WIDTH-1:0] group_slot;
  logic      [    ALIGN_WIDTH-1:0] available;
  logic      [    ALIGN_WIDTH-1:0] group_valid;
  logic      [        GROUP_W-1:0] group_size;
  logic                            group_ready;
  logic                            advance;
  logic                            current_done;
  left_t                           following_used;
  logic                            following_done;
  logic      [    ALIGN_WIDTH-1:0] slot_valid_q;
  slot_t     [    ALIGN_WIDTH-1:0] slot_q;

  assign current_valid   = queue_valid_q[0];
  assign current_block   = queue_block_q[0];
  assign following_valid = queue_valid_q[1];
  assign following_block = queue_block_q[1];
  assign following_next  = following_block.seq == current_block.seq + seq_t'(1);

  for (genvar k = 0; k < ALIGN_WIDTH; k++) begin : g_current_slot
    assign current_slot[k] = extract(current_block, current_sent_q + halfword_t'(k));
  end

  for (genvar j = 0; j < FOLLOWING_SLOTS; j++) begin : g_following_slot
    assign following_slot[j] = extract(following_block, halfword_t'(j));
  end

  // GROUP
  // A group never joins blocks with a gap in their sequence numbers, because
  // the block between them comes from the micro-op cache.
  always_comb begin
    for (int unsigned k = 0; k < ALIGN_WIDTH; k++) begin
      group_slot[k] = current_slot[k];
      available[k]  = current_valid && current_left_q > left_t'(k);
      for (int unsigned j = 0; j < k; j++) begin
        if (current_left_q == left_t'(k - j)) begin
          group_slot[k] = following_slot[j];
          available[k] = current_valid && following_valid && following_next &&
              halfword_t'(j) <= following_block.last_rank;
        end
      end
    end
  end

  // The fusion slot only takes the partner of a pair that starts in the last
  // decode slot, so no group has more than DECODE_WIDTH units.
  assign group_valid[DECODE_WIDTH-1:0] = available[DECODE_WIDTH-1:0];
  assign group_valid[DECODE_WIDTH] = available[DECODE_WIDTH-1] &&
      group_slot[DECODE_WIDTH-1].fuse_next;

  always_comb begin
    group_size = '0;
    for (int unsigned k = 0; k < ALIGN_WIDTH; k++) begin
      group_size = group_size + GROUP_W'(group_valid[k]);
    end
  end

  assign group_ready = slot_valid_q == '0 || slot_ready_i;
  assign advance = group_ready && current_valid && !flush_i;
  assign current_done = left_t'(group_size) >= current_left_q;
  assign following_used = left_t'(group_size) - current_left_q;
  assign following_done = following_used > left_t'(following_block.last_rank);

  always_comb begin
    retire = '0;
    if (advance && current_done) begin
      retire = following_valid && following_done ? shift_t'(2) : shift_t'(1);
    end
  end

  assign block_ready = !queue_valid_q[QUEUE_DEPTH-1] || retire != '0;

  // BLOCK QUEUE
  always_comb begin
    queue_valid_d = queue_valid_q >> retire;
    write_index   = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      write_index = write_index + shift_t'(queue_valid_d[i]);
    end

    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      queue_write[i]   = block_write && write_index == shift_t'(i);
      queue_block_d[i] = queue_block_q[i];
      for (int unsigned shift = 1; i + shift < QUEUE_DEPTH; shift++) begin
        if (retire == shift_t'(shift)) begin
          queue_block_d[i] = queue_block_q[i+shift];
        end
      end
      if (queue_write[i]) begin
        queue_block_d[i] = fetched_block;
      end
    end

    queue_valid_d = queue_valid_d | queue_write;
    if (flush_i) begin
      queue_valid_d = '0;
    end
  end

  // HEAD BLOCK PROGRESS
  // A block that moves to the head keeps the slots the last group took from it.
  always_comb begin
    current_sent_d = current_sent_q;
    current_left_d = current_left_q;
    if (advance && !current_done) begin
      current_sent_d = current_sent_q + HALFWORD_W'(group_size);
      current_left_d = current_left_q - left_t'(group_size);
    end else if (retire == shift_t'(1)) begin
      current_sent_d = HALFWORD_W'(following_used);
      current_left_d = left_t'(following_block.last_rank) + 1'b1 - following_used;
    end else if (retire != '0) begin
      current_sent_d = '0;
      current_left_d = left_t'(queue_block_q[QUEUE_DEPTH-1].last_rank) + 1'b1;
    end

    if (queue_write[0]) begin
      current_sent_d = '0;
      current_left_d = left_t'(fetched_block.last_rank) + 1'b1;
    end

    if (!queue_valid_d[0]) begin
      current_sent_d = '0;
      current_left_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q  <= '0;
      current_sent_q <= '0;
      current_left_q <= '0;
    end else begin
      queue_valid_q  <= queue_valid_d;
      current_sent_q <= current_sent_d;
      current_left_q <= current_left_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_block_q <= queue_block_d;
  end

  // SLOT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else if (flush_i) begin
      slot_valid_q <= '0;
    end else if (group_ready) begin
      slot_valid_q <= group_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      slot_q <= group_slot;
    end
  end

  assign slot_valid_o = slot_valid_q;
  assign slot_o = slot_q;

  // ASSERTIONS
  logic  [ALIGN_WIDTH-1:0] slot_last;
  logic  [ALIGN_WIDTH-1:0] inner_end;  // slot ends its block and another slot follows
  logic                    straddler_next;
  left_t                   current_count;
  left_t                   current_total;
  logic                    stalled;

  for (genvar k = 0; k < ALIGN_WIDTH; k++) begin : g_slot_last
    assign slot_last[k] = slot_o[k].last;

    `TK_ASSERT(valid_slot_known, slot_valid_o[k] |-> !$isunknown(slot_o[k]))
  end

  assign straddler_next = fetch_head_valid && !faulted_q && carry_valid && fetch_head.sequential;
  assign current_count = left_t'(current_block.last_rank) + 1'b1;
  assign current_total = left_t'(current_sent_q) + current_left_q;

  assign inner_end = slot_valid_o & {1'b0, slot_valid_o[ALIGN_WIDTH-1:1]} & slot_last;

  // A flush clears the slots at the edge that ends it, so a stall in a flush
  // cycle need not hold.
  assign stalled = |slot_valid_o && !slot_ready_i && !flush_i;

  `TK_ASSERT_KNOWN(slot_valid_known, slot_valid_o)
  `TK_ASSERT_KNOWN(window_credit_known, window_credit_o)
  `TK_ASSERT(slot_valid_contiguous, ((slot_valid_o + 1'b1) & slot_valid_o) == '0)
  `TK_ASSERT(fusion_slot_only_for_pair,
             slot_valid_o[DECODE_WIDTH] |-> slot_o[DECODE_WIDTH-1].fuse_next)
  `TK_ASSERT(last_slot_not_fused, slot_valid_o[ALIGN_WIDTH-1] |-> !slot_o[ALIGN_WIDTH-1].fuse_next)
  `TK_ASSERT(slot_hold, stalled |=> |slot_valid_o)
  `TK_ASSERT(slot_stable, stalled |=> $stable({slot_valid_o, slot_o}))

  for (genvar k = 0; k < ALIGN_WIDTH - 1; k++) begin : g_slot_check
    `TK_ASSERT(fused_pair_in_group,
               slot_valid_o[k] && slot_o[k].fuse_next |->
               slot_valid_o[k+1] && !slot_o[k+1].fuse_next && !slot_o[k].last &&
               slot_o[k+1].kind == SLOT_INST && slot_o[k+1].seq == slot_o[k].seq)
    `TK_ASSERT(same_block_until_last,
               slot_valid_o[k+1] && !slot_o[k].last |-> slot_o[k+1].seq == slot_o[k].seq)
    `TK_ASSERT(next_block_consecutive,
               slot_valid_o[k+1] && slot_o[k].last |-> slot_o[k+1].seq == slot_o[k].seq + seq_t'(1))
  end

  `TK_ASSERT(at_most_two_blocks, $countones(inner_end) <= 1)
  `TK_ASSERT(after_uoc_sequential,
             fetch_head_valid && fetch_head.after_uoc |-> fetch_head.sequential)
  `TK_ASSERT(windows_held_within_depth,
             buffer_count + BUFFER_COUNT_W'(credit_q) <= BUFFER_COUNT_W'(FETCH_BUF_DEPTH))
  `TK_ASSERT(credit_after_retire, pop |=> window_credit_o || flush_i)
  `TK_ASSERT(credit_only_after_retire, !pop |=> !window_credit_o)
  `TK_ASSERT(straddler_block_at_zero, straddler_next |-> fetch_head.start_hw == '0)
  `TK_ASSERT(not_taken_block_to_window_end,
             fetch_head_valid && !fetch_head.taken |-> fetch_head.end_hw == LAST_HALFWORD)
  `TK_ASSERT(block_start_before_end, fetch_head_valid |-> fetch_head.start_hw <= fetch_head.end_hw)
  `TK_ASSERT(block_queue_contiguous, ((queue_valid_q + 1'b1) & queue_valid_q) == '0)
  `TK_ASSERT(current_slots_left,
             current_valid |-> current_left_q != '0 && current_total == current_count)
  `TK_ASSERT(fusion_partner_present, group_valid[DECODE_WIDTH] |-> available[DECODE_WIDTH])

  `TK_COVER(cover_fusion_slot, slot_valid_o[DECODE_WIDTH] && slot_ready_i)
  `TK_COVER(cover_two_blocks, |inner_end && slot_ready_i)
  `TK_COVER(cover_straddler, slot_valid_o[0] && slot_o[0].straddler)
  `TK_COVER(cover_partial, slot_valid_o[0] && slot_o[0].kind == SLOT_PARTIAL)
  `TK_COVER(cover_empty, slot_valid_o[0] && slot_o[0].kind == SLOT_EMPTY)
  `TK_COVER(cover_fault, slot_valid_o[0] && slot_o[0].kind == SLOT_FAULT)

endmodule
