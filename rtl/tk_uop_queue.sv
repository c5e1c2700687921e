// Micro-op queue: 6 written and 6 delivered per cycle.
module tk_uop_queue
  import tk_pkg::*;
#(
    parameter int unsigned ENTRIES = UQ_DEPTH
) (
    input logic clk_i,
    // The reset also gates wr_ready_o, so no write is accepted during reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic flush_i,
    input logic resync_i,

    // WRITES
    input  logic [DELIVER_WIDTH-1:0] wr_valid_i,
    input  uop_t [DELIVER_WIDTH-1:0] wr_uop_i,
    output logic                     wr_ready_o,

    // RENAME
    output logic [DELIVER_WIDTH-1:0] uop_valid_o,
    output uop_t [DELIVER_WIDTH-1:0] uop_o,
    input  logic                     uop_ready_i,

    // DELIVERY REPORT
    output logic           deliver_valid_o,
    output deliver_t       deliver_o,
    output logic     [2:0] deliver_uoc_o,
    output logic     [2:0] deliver_legacy_o,
    output logic     [6:0] deliver_insts_o
);

  `include "tk_assert.svh"

  localparam int unsigned OCCUPANCY_W = $clog2(ENTRIES + 1);
  localparam int unsigned SLOTS_W = $clog2(DELIVER_WIDTH + 1);
  localparam int unsigned PATH_COUNT_W = $bits(deliver_uoc_o);
  localparam int unsigned INSTS_W = $bits(deliver_insts_o);

  typedef logic [ENTRIES-1:0] position_t;  // one-hot entry
  typedef logic [OCCUPANCY_W-1:0] occupancy_t;
  typedef logic [SLOTS_W-1:0] slots_t;

  localparam slots_t FULL_GROUP = slots_t'(DELIVER_WIDTH);

  // The ahead window reads entries head+6 to head+11, so the depth must
  // cover two windows.
  if (ENTRIES < 2 * DELIVER_WIDTH) begin : gen_depth_check
    $error("tk_uop_queue needs at least %0d entries", 2 * DELIVER_WIDTH);
  end

  function automatic position_t rotate_up(position_t position, int unsigned amount);
    return (position << amount) | (position >> (ENTRIES - amount));
  endfunction

  function automatic position_t advance(position_t position, slots_t amount);
    position_t result;
    result = position;
    for (int unsigned step = 1; step <= DELIVER_WIDTH; step++) begin
      if (amount == slots_t'(step)) begin
        result = rotate_up(position, step);
      end
    end
    return result;
  endfunction

  // ENTRIES
  uop_t       [      ENTRIES-1:0] entry_q;

  // POINTERS AND OCCUPANCY
  position_t                      head_q;
  position_t                      head_d;
  position_t                      tail_q;
  position_t                      tail_d;
  occupancy_t                     occupancy_q;
  occupancy_t                     occupancy_d;
  logic                           space_q;  // room for a full write group
  logic                           space_d;

  // WINDOW PRESENTED TO RENAME
  logic       [DELIVER_WIDTH-1:0] present_q;  // slots holding a micro-op
  logic       [DELIVER_WIDTH-1:0] present_d;
  uop_t       [DELIVER_WIDTH-1:0] window_q;  // copy of the entries at head..head+5
  uop_t       [DELIVER_WIDTH-1:0] window_d;

  // WRITES
  uop_t       [      ENTRIES-1:0] entry_wdata;
  logic       [      ENTRIES-1:0] entry_write;
  slots_t                         write_count;

  assign wr_ready_o = space_q & rst_ni;

  always_comb begin
    write_count = '0;
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      write_count = write_count + slots_t'(wr_valid_i[slot]);
    end
    if (!space_q) begin
      write_count = '0;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      entry_write[entry] = 1'b0;
      entry_wdata[entry] = '0;
    end
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      position_t target;
      target = rotate_up(tail_q, slot);
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (target[entry] && wr_valid_i[slot] && space_q) begin
          entry_write[entry] = 1'b1;
          entry_wdata[entry] = entry_wdata[entry] | wr_uop_i[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (entry_write[entry]) begin
        entry_q[entry] <= entry_wdata[entry];
      end
    end
  end

  // TAKE
  logic   take;
  slots_t presented;  // micro-ops in the window
  slots_t beyond;  // entries past the window, up to a full window
  slots_t taken;

  always_comb begin
    presented = FULL_GROUP;
    if (occupancy_q < occupancy_t'(DELIVER_WIDTH)) begin
      presented = slots_t'(occupancy_q);
    end
    beyond = '0;
    if (occupancy_q >= occupancy_t'(2 * DELIVER_WIDTH)) begin
      beyond = FULL_GROUP;
    end else if (occupancy_q > occupancy_t'(DELIVER_WIDTH)) begin
      beyond = slots_t'(occupancy_q - occupancy_t'(DELIVER_WIDTH));
    end
  end

  assign uop_valid_o = present_q & {DELIVER_WIDTH{~resync_i}};
  assign uop_o = window_q;
  assign take = uop_ready_i & ~flush_i & uop_valid_o[0];
  assign taken = take ? presented : '0;

  // AHEAD WINDOW
  // Entries head+6..head+11 are read from flops only, so the late rename
  // ready does no more than pick between two finished windows.
  uop_t [DELIVER_WIDTH-1:0] ahead_uop;

  always_comb begin
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      position_t source;
      source = rotate_up(head_q, DELIVER_WIDTH + slot);
      ahead_uop[slot] = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (source[entry]) begin
          ahead_uop[slot] = ahead_uop[slot] | entry_q[entry];
        end
      end
    end
  end

  // NEXT WINDOW
  // Each slot holds its micro-op or takes write slot (slot - offset), where
  // the offset is the number of older micro-ops left after this cycle.
  uop_t [DELIVER_WIDTH-1:0] hold_uop;
  uop_t [DELIVER_WIDTH-1:0] shift_uop;

  always_comb begin
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      hold_uop[slot]  = window_q[slot];
      shift_uop[slot] = ahead_uop[slot];
      for (int unsigned source = 0; source <= slot; source++) begin
        if (presented == slots_t'(slot - source)) begin
          hold_uop[slot] = wr_uop_i[source];
        end
        if (beyond == slots_t'(slot - source)) begin
          shift_uop[slot] = wr_uop_i[source];
        end
      end
    end
  end

  assign window_d = take ? shift_uop : hold_uop;

  // OCCUPANCY AND POINTERS
  always_comb begin
    occupancy_d = occupancy_q - occupancy_t'(taken) + occupancy_t'(write_count);
    head_d = advance(head_q, taken);
    tail_d = advance(tail_q, write_count);
    if (flush_i) begin
      occupancy_d = '0;
      head_d = position_t'(1);
      tail_d = position_t'(1);
    end
    space_d = occupancy_d <= occupancy_t'(ENTRIES - DELIVER_WIDTH);
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      present_d[slot] = occupancy_d > occupancy_t'(slot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= position_t'(1);
      tail_q      <= position_t'(1);
      occupancy_q <= '0;
      space_q     <= 1'b1;
      present_q   <= '0;
    end else begin
      head_q      <= head_d;
      tail_q      <= tail_d;
      occupancy_q <= occupancy_d;
      space_q     <= space_d;
      present_q   <= present_d;
    end
  end

  always_ff @(posedge clk_i) begin
    window_q <= window_d;
  end

  // DELIVERY REPORT
  uop_t                    youngest_uop;
  logic [PATH_COUNT_W-1:0] uoc_count;
  logic [PATH_COUNT_W-1:0] legacy_count;
  logic [     INSTS_W-1:0] insts_count;

  always_comb begin
    youngest_uop = '0;
    uoc_count    = '0;
    legacy_count = '0;
    insts_count  = '0;
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      if (present_q[slot] && (slot == DELIVER_WIDTH - 1 || !present_q[slot+1])) begin
        youngest_uop = youngest_uop | window_q[slot];
      end
      if (present_q[slot]) begin
        if (window_q[slot].path == PATH_UOC) begin
          uoc_count = uoc_count + PATH_COUNT_W'(1'b1);
        end else begin
          legacy_count = legacy_count + PATH_COUNT_W'(1'b1);
        end
        insts_count = insts_count + INSTS_W'(window_q[slot].count);
      end
    end
  end

  assign deliver_valid_o   = take;
  assign deliver_o.seq     = youngest_uop.seq;
  assign deliver_o.next_pc = youngest_uop.pc + va_t'(youngest_uop.length);
  assign deliver_uoc_o     = take ? uoc_count : '0;
  assign deliver_legacy_o  = take ? legacy_count : '0;
  assign deliver_insts_o   = take ? insts_count : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic contiguous(logic [DELIVER_WIDTH-1:0] valid);
    return (valid & (valid + DELIVER_WIDTH'(1'b1))) == '0;
  endfunction

  function automatic logic [DELIVER_WIDTH-1:0] thermometer(occupancy_t occupancy);
    logic [DELIVER_WIDTH-1:0] result;
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      result[slot] = occupancy > occupancy_t'(slot);
    end
    return result;
  endfunction

  logic      [    OCCUPANCY_W:0] occupancy_sum;  // one bit wider to catch overflow
  position_t                     tail_expected;
  uop_t      [DELIVER_WIDTH-1:0] head_uop;

  assign occupancy_sum = {1'b0, occupancy_q} + (OCCUPANCY_W + 1)'(write_count);

  always_comb begin
    tail_expected = head_q;
    for (int unsigned step = 1; step <= ENTRIES; step++) begin
      if (occupancy_q == occupancy_t'(step)) begin
        tail_expected = rotate_up(head_q, step);
      end
    end
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      position_t source;
      source = rotate_up(head_q, slot);
      head_uop[slot] = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (source[entry]) begin
          head_uop[slot] = head_uop[slot] | entry_q[entry];
        end
      end
    end
  end

  `TK_ASSERT(write_contiguous_a, contiguous(wr_valid_i))
  `TK_ASSERT(valid_contiguous_a, contiguous(uop_valid_o))
  `TK_ASSERT(no_overflow_a,
             occupancy_sum - (OCCUPANCY_W + 1)'(taken) <= (OCCUPANCY_W + 1)'(ENTRIES))
  `TK_ASSERT(no_underflow_a, taken <= presented && occupancy_t'(presented) <= occupancy_q)
  `TK_ASSERT(occupancy_bound_a, occupancy_q <= occupancy_t'(ENTRIES))
  `TK_ASSERT(window_matches_occupancy_a, present_q == thermometer(occupancy_q))
  `TK_ASSERT(resync_flushes_a, resync_i |-> flush_i)
  `TK_ASSERT(no_take_in_resync_a, resync_i |-> !deliver_valid_o)
  `TK_ASSERT(no_take_in_flush_a, flush_i |-> !deliver_valid_o)
  `TK_ASSERT(head_one_hot_a, $onehot(head_q))
  `TK_ASSERT(tail_one_hot_a, $onehot(tail_q))
  `TK_ASSERT(tail_follows_head_a, tail_q == tail_expected)
  `TK_ASSERT(ready_matches_space_a,
             space_q == (occupancy_q <= occupancy_t'(ENTRIES - DELIVER_WIDTH)))
  `TK_ASSERT_KNOWN(valid_known_a, uop_valid_o)
  `TK_ASSERT_KNOWN(ready_known_a, wr_ready_o)
  `TK_ASSERT_KNOWN(deliver_known_a, deliver_valid_o)

  // Six counts of at most 16 keep deliver_insts_o from wrapping
  for (genvar slot = 0; slot < DELIVER_WIDTH; slot++) begin : gen_slot_checks
    `TK_ASSERT(count_in_range_a,
               wr_valid_i[slot] && wr_ready_o |-> wr_uop_i[slot].count <= COUNT_W'(HALFWORDS))
    `TK_ASSERT(window_mirrors_entries_a, present_q[slot] |-> window_q[slot] == head_uop[slot])
    `TK_ASSERT_STABLE(stalled_uop_stable_a, uop_valid_o[slot], uop_ready_i || flush_i, uop_o[slot])
    `TK_ASSERT(stalled_uop_held_a,
               uop_valid_o[slot] && !uop_ready_i && !flush_i |=> uop_valid_o[slot] || resync_i)
  end

  `TK_COVER(queue_full_c, occupancy_q == occupancy_t'(ENTRIES))
  `TK_COVER(full_rate_c, taken == FULL_GROUP && write_count == FULL_GROUP)
  `TK_COVER(flush_nonempty_c, flush_i && occupancy_q > occupancy_t'(DELIVER_WIDTH))
`endif

endmodule
