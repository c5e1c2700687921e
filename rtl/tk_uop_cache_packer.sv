// Micro-op cache packer (U4): bank lines in, groups of up to six micro-ops out.
module tk_uop_cache_packer
  import tk_pkg::*;
#(
    parameter int unsigned ENTRIES = UC_MAX_LINES * UC_LINE_UOPS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // LINES FROM THE BANKS (U3, slot 0 is the older line)
    input  logic      [1:0] line_valid_i,
    input  uc_line_t  [1:0] line_i,
    input  seq_t      [1:0] line_seq_i,
    input  logic      [1:0] line_last_i,   // last line of its block
    input  halfword_t [1:0] line_end_i,    // the block's end halfword
    output logic      [1:0] room_lines_o,  // lines that may be read this cycle, 0 to 2

    // GROUPS
    output logic                     pack_valid_o,
    output logic [DELIVER_WIDTH-1:0] pack_uop_valid_o,
    output uop_t [DELIVER_WIDTH-1:0] pack_uop_o,
    output logic [  PACK_DONE_W-1:0] pack_done_o,
    input  logic                     pack_ready_i
);

  `include "tk_assert.svh"

  localparam int unsigned LINES_IN = 2;
  localparam int unsigned INCOMING = LINES_IN * UC_LINE_UOPS;
  localparam int unsigned OCCUPANCY_W = $clog2(ENTRIES + 1);
  localparam int unsigned SPACE_W = OCCUPANCY_W + 1;  // holds the sum of space and a group
  localparam int unsigned LINE_SLOTS_W = $clog2(UC_LINE_UOPS + 1);
  localparam int unsigned INCOMING_W = $clog2(INCOMING + 1);
  localparam int unsigned GROUP_W = $clog2(DELIVER_WIDTH + 1);

  typedef logic [ENTRIES-1:0] position_t;  // one-hot entry
  typedef logic [OCCUPANCY_W-1:0] occupancy_t;
  typedef logic [SPACE_W-1:0] space_t;
  typedef logic [LINE_SLOTS_W-1:0] line_slots_t;
  typedef logic [INCOMING_W-1:0] incoming_t;
  typedef logic [GROUP_W-1:0] group_count_t;

  typedef struct packed {
    uop_t uop;
    logic empty;  // stands for an empty block, carries no micro-op
    logic block_end;  // last micro-op of its block
    logic split;  // a group never runs on into this entry
  } entry_t;

  if (ENTRIES < INCOMING || ENTRIES < DELIVER_WIDTH) begin : gen_entries_check
    $error("tk_uop_cache_packer needs at least %0d entries", INCOMING);
  end

  function automatic position_t rotate_up(position_t position, int unsigned amount);
    return (position << amount) | (position >> (ENTRIES - amount));
  endfunction

  function automatic position_t advance(position_t position, incoming_t amount);
    position_t result;
    result = position;
    for (int unsigned step = 1; step <= INCOMING; step++) begin
      if (amount == incoming_t'(step)) begin
        result = rotate_up(position, step);
      end
    end
    return result;
  endfunction

  // Blocks of one group must carry the same or the next sequence number.
  function automatic logic follows(seq_t previous, seq_t next);
    return (next == previous) || (next == previous + seq_t'(1));
  endfunction

  // The space left after reading some lines is formed from flops, so only a
  // short compare waits for the line sizes coming out of the banks.
  function automatic logic fits(space_t space, incoming_t arriving, int unsigned lines);
    return space >= space_t'(lines * UC_LINE_UOPS) &&
        space_t'(arriving) <= space - space_t'(lines * UC_LINE_UOPS);
  endfunction

  function automatic logic [1:0] lines_for(space_t space, incoming_t arriving);
    logic [1:0] lines;
    lines = 2'd0;
    if (fits(space, arriving, LINES_IN)) begin
      lines = 2'd2;
    end else if (fits(space, arriving, 1)) begin
      lines = 2'd1;
    end
    return lines;
  endfunction

  // BUFFER
  entry_t      [      ENTRIES-1:0] entry_q;
  position_t                       head_q;
  position_t                       head_d;
  position_t                       tail_q;
  position_t                       tail_d;
  occupancy_t                      occupancy_q;
  occupancy_t                      occupancy_d;
  seq_t                            last_seq_q;  // block of the entry written last
  seq_t                            last_seq_d;

  // HELD GROUP
  logic                            held_q;
  logic                            held_d;
  logic        [DELIVER_WIDTH-1:0] held_mask_q;

  // MICRO-OPS KEPT
  // A block served by a longer entry takes the micro-ops that end at or
  // before its own end. Their last halfwords rise through the line, so they
  // are a prefix of it. A straddler ends at halfword 0, which the sum gives
  // modulo 16.
  line_slots_t [     LINES_IN-1:0] line_kept;

  always_comb begin
    for (int unsigned line = 0; line < LINES_IN; line++) begin
      line_kept[line] = '0;
      for (int unsigned slot = 0; slot < UC_LINE_UOPS; slot++) begin
        halfword_t uop_end;
        uop_end = line_i[line].uop[slot].pc[HALFWORD_W:1] +
            halfword_t'(line_i[line].uop[slot].length[LENGTH_W-1:1]) - halfword_t'(1);
        if (UC_UOP_COUNT_W'(slot) < line_i[line].count && uop_end <= line_end_i[line]) begin
          line_kept[line] = line_kept[line] + line_slots_t'(1);
        end
      end
    end
  end

  // LINE SIZES
  // An empty block's line still takes one entry, which holds its marker.
  // The room for the next reads counts the lines whole, which keeps the
  // micro-op end compares off the path from the banks to the bank enables.
  line_slots_t [LINES_IN-1:0] line_entries;
  line_slots_t [LINES_IN-1:0] line_entries_whole;
  incoming_t                  incoming_count;
  incoming_t                  incoming_whole;

  always_comb begin
    for (int unsigned line = 0; line < LINES_IN; line++) begin
      line_entries[line] = '0;
      line_entries_whole[line] = '0;
      if (line_valid_i[line]) begin
        line_entries[line] = (line_i[line].count == '0) ? line_slots_t'(1) : line_kept[line];
        line_entries_whole[line] = (line_i[line].count == '0) ? line_slots_t'(1) :
            line_slots_t'(line_i[line].count);
      end
    end
    incoming_count = incoming_t'(line_entries[0]) + incoming_t'(line_entries[1]);
    incoming_whole = incoming_t'(line_entries_whole[0]) + incoming_t'(line_entries_whole[1]);
  end

  // LINE ENTRIES
  entry_t [LINES_IN-1:0][UC_LINE_UOPS-1:0] line_entry;
  seq_t   [LINES_IN-1:0]                   previous_seq;

  assign previous_seq[0] = last_seq_q;
  assign previous_seq[1] = line_seq_i[0];

  always_comb begin
    for (int unsigned line = 0; line < LINES_IN; line++) begin
      logic empty;
      empty = line_i[line].count == '0;
      for (int unsigned slot = 0; slot < UC_LINE_UOPS; slot++) begin
        line_entry[line][slot].uop = line_i[line].uop[slot];
        line_entry[line][slot].uop.seq = line_seq_i[line];
        line_entry[line][slot].uop.path = PATH_UOC;
        line_entry[line][slot].empty = empty;
        line_entry[line][slot].block_end = line_last_i[line] &&
            (empty ? (slot == 0) : (line_kept[line] == line_slots_t'(slot + 1)));
        line_entry[line][slot].split = (slot == 0) &&
            (empty || !follows(previous_seq[line], line_seq_i[line]));
      end
    end
  end

  // COMPACTION
  // Position k takes the older line's slot k below its size, and the younger
  // line's slot k - size above it.
  entry_t [INCOMING-1:0] incoming;

  always_comb begin
    for (int unsigned position = 0; position < INCOMING; position++) begin
      incoming[position] = '0;
      if (position < UC_LINE_UOPS) begin
        incoming[position] = line_entry[0][position];
      end
      for (int unsigned size = 0; size <= UC_LINE_UOPS; size++) begin
        if (line_entries[0] == line_slots_t'(size) && position >= size &&
            position - size < UC_LINE_UOPS) begin
          incoming[position] = line_entry[1][position-size];
        end
      end
    end
  end

  // WRITES
  entry_t [ENTRIES-1:0] entry_wdata;
  logic   [ENTRIES-1:0] entry_write;

  always_comb begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      entry_write[index] = 1'b0;
      entry_wdata[index] = '0;
    end
    for (int unsigned position = 0; position < INCOMING; position++) begin
      position_t target;
      target = rotate_up(tail_q, position);
      for (int unsigned index = 0; index < ENTRIES; index++) begin
        if (target[index] && incoming_count > incoming_t'(position)) begin
          entry_write[index] = 1'b1;
          entry_wdata[index] = entry_wdata[index] | incoming[position];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (entry_write[index]) begin
        entry_q[index] <= entry_wdata[index];
      end
    end
  end

  // HEAD WINDOW
  entry_t [DELIVER_WIDTH-1:0] head_entry;
  logic   [DELIVER_WIDTH-1:0] filled;

  always_comb begin
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      position_t source;
      source = rotate_up(head_q, slot);
      head_entry[slot] = '0;
      for (int unsigned index = 0; index < ENTRIES; index++) begin
        if (source[index]) begin
          head_entry[slot] = head_entry[slot] | entry_q[index];
        end
      end
      filled[slot] = occupancy_q > occupancy_t'(slot);
    end
  end

  // GROUP
  // Once offered, a group keeps its mask, so that lines written behind it
  // cannot lengthen it before it is taken.
  logic         [DELIVER_WIDTH-1:0] fresh_mask;
  logic         [DELIVER_WIDTH-1:0] mask;
  logic                             head_empty;
  group_count_t                     group_entries;
  group_count_t                     group_done;
  group_count_t                     popped;
  logic                             take;

  always_comb begin
    logic running;
    running = filled[0] && !head_entry[0].empty;
    fresh_mask[0] = running;
    for (int unsigned slot = 1; slot < DELIVER_WIDTH; slot++) begin
      running = running && filled[slot] && !head_entry[slot].split;
      fresh_mask[slot] = running;
    end
  end

  assign mask = held_q ? held_mask_q : fresh_mask;
  assign head_empty = filled[0] && head_entry[0].empty;

  always_comb begin
    group_entries = '0;
    group_done = '0;
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      group_entries = group_entries + group_count_t'(mask[slot]);
      group_done = group_done + group_count_t'(mask[slot] && head_entry[slot].block_end);
    end
    if (head_empty) begin
      group_entries = group_count_t'(1);
      group_done = group_count_t'(1);
    end
  end

  assign pack_valid_o = filled[0];
  assign pack_uop_valid_o = mask;
  assign pack_done_o = PACK_DONE_W'(group_done);
  assign take = pack_valid_o && pack_ready_i;
  assign popped = take ? group_entries : '0;

  for (genvar slot = 0; slot < DELIVER_WIDTH; slot++) begin : gen_slot
    assign pack_uop_o[slot] = head_entry[slot].uop;
  end

  // ROOM
  // A read issued now lands two edges later, so the space counts this
  // cycle's group and the lines now leaving the banks, and six entries for
  // every line read. Both answers are formed before the late ready picks one.
  space_t space_held;
  space_t space_taken;

  assign space_held = space_t'(ENTRIES) - space_t'(occupancy_q);
  assign space_taken = space_held + space_t'(group_entries);
  assign room_lines_o = take ? lines_for(
      space_taken, incoming_whole
  ) : lines_for(
      space_held, incoming_whole
  );

  // POINTERS AND OCCUPANCY
  always_comb begin
    head_d = advance(head_q, incoming_t'(popped));
    tail_d = advance(tail_q, incoming_count);
    occupancy_d = occupancy_q - occupancy_t'(popped) + occupancy_t'(incoming_count);
    held_d = pack_valid_o && !pack_ready_i;
    last_seq_d = last_seq_q;
    if (line_valid_i[1]) begin
      last_seq_d = line_seq_i[1];
    end else if (line_valid_i[0]) begin
      last_seq_d = line_seq_i[0];
    end
    if (flush_i) begin
      head_d = position_t'(1);
      tail_d = position_t'(1);
      occupancy_d = '0;
      held_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= position_t'(1);
      tail_q      <= position_t'(1);
      occupancy_q <= '0;
      last_seq_q  <= '0;
      held_q      <= 1'b0;
      held_mask_q <= '0;
    end else begin
      head_q      <= head_d;
      tail_q      <= tail_d;
      occupancy_q <= occupancy_d;
      last_seq_q  <= last_seq_d;
      held_q      <= held_d;
      held_mask_q <= mask;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic contiguous(logic [DELIVER_WIDTH-1:0] valid);
    return (valid & (valid + DELIVER_WIDTH'(1'b1))) == '0;
  endfunction

  logic [SPACE_W:0] occupancy_next;  // wide enough to show an overflow

  assign occupancy_next = (SPACE_W + 1)'(occupancy_q) + (SPACE_W + 1)'(incoming_count) -
      (SPACE_W + 1)'(popped);

  `TK_ASSERT(line_order_a, line_valid_i[1] |-> line_valid_i[0])
  `TK_ASSERT(no_overflow_a, occupancy_next <= (SPACE_W + 1)'(ENTRIES))
  `TK_ASSERT(occupancy_bound_a, occupancy_q <= occupancy_t'(ENTRIES))
  `TK_ASSERT(head_one_hot_a, $onehot(head_q))
  `TK_ASSERT(tail_one_hot_a, $onehot(tail_q))
  `TK_ASSERT(valid_contiguous_a, contiguous(pack_uop_valid_o))
  `TK_ASSERT(group_not_blank_a, pack_valid_o && !head_empty |-> pack_uop_valid_o[0])
  `TK_ASSERT(empty_group_alone_a,
             head_empty |-> pack_uop_valid_o == '0 && pack_done_o == PACK_DONE_W'(1))
  `TK_ASSERT(done_bounded_a, !head_empty |-> group_done <= group_entries)
  `TK_ASSERT(valid_needs_group_a, !pack_valid_o |-> pack_uop_valid_o == '0)
  `TK_ASSERT_HOLD(group_held_a, pack_valid_o, pack_ready_i || flush_i)
  `TK_ASSERT_STABLE(group_stable_a, pack_valid_o, pack_ready_i || flush_i, {pack_uop_valid_o,
                                                                            pack_done_o})
  `TK_ASSERT_KNOWN(valid_known_a, pack_valid_o)
  `TK_ASSERT_KNOWN(room_known_a, room_lines_o)
  `TK_ASSERT_KNOWN(mask_known_a, pack_uop_valid_o)

  for (genvar line = 0; line < LINES_IN; line++) begin : gen_line_checks
    `TK_ASSERT(count_in_range_a,
               line_valid_i[line] |-> line_i[line].count <= UC_UOP_COUNT_W'(UC_LINE_UOPS))
    `TK_ASSERT(kept_on_last_line_a,
               line_valid_i[line] && !line_last_i[line] |->
               line_kept[line] == line_slots_t'(line_i[line].count))
    `TK_ASSERT(kept_some_a,
               line_valid_i[line] && line_i[line].count != '0 |-> line_kept[line] != '0)
  end

  for (genvar slot = 0; slot < DELIVER_WIDTH; slot++) begin : gen_slot_checks
    `TK_ASSERT_STABLE(uop_stable_a, pack_uop_valid_o[slot], pack_ready_i || flush_i,
                      pack_uop_o[slot])
    if (slot > 0) begin : gen_order
      `TK_ASSERT(seq_order_a,
                 pack_uop_valid_o[slot] |-> follows(pack_uop_o[slot-1].seq, pack_uop_o[slot].seq))
    end
  end

  `TK_COVER(full_group_c, take && pack_uop_valid_o == '1)
  `TK_COVER(
      two_blocks_c,
      take && pack_uop_valid_o == '1 && pack_done_o != '0 && pack_uop_o[0].seq != pack_uop_o[DELIVER_WIDTH-1].seq)
  `TK_COVER(empty_group_c, take && head_empty)
  `TK_COVER(buffer_full_c, occupancy_q == occupancy_t'(ENTRIES))
  `TK_COVER(held_group_c, held_q && !pack_ready_i)
`endif

endmodule
