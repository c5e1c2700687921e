// Micro-op cache tags in flops: lookup, allocation, commit and invalidation.
`include "tk_assert.svh"

module tk_uop_cache_tags
  import tk_pkg::*;
#(
    parameter int unsigned SETS = UC_SETS,
    parameter int unsigned WAYS = UC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,

    // U1 LOOKUP
    input  logic    [1:0] lookup_valid_i,
    input  uc_key_t [1:0] lookup_key_i,
    input  logic          lookup_carry_i,
    input  logic          lookup_taken_i,
    output logic    [1:0] lookup_hit_o,
    output uc_hit_t [1:0] lookup_info_o,

    // PINNED WAYS
    input logic     [UC_READ_DEPTH-1:0] pin_valid_i,
    input uc_read_t [UC_READ_DEPTH-1:0] pin_i,
    input logic     [              1:0] read_valid_i,
    input uc_read_t [              1:0] read_i,

    // ALLOCATION
    input  logic                          alloc_valid_i,
    input  uc_key_t                       alloc_key_i,
    input  logic                          alloc_carry_in_i,
    input  logic    [UC_LINE_COUNT_W-1:0] alloc_lines_i,
    input  logic                          alloc_carry_out_i,
    input  logic    [               15:0] alloc_carry_bits_i,
    input  ic_ptr_t                       alloc_ptr_i,
    input  logic                          alloc_prev_valid_i,
    input  ic_ptr_t                       alloc_prev_ptr_i,
    output logic                          alloc_ready_o,      // the plan holds for the set as it is
    output logic                          alloc_duplicate_o,
    output logic                          alloc_ok_o,
    output uc_way_t [   UC_MAX_LINES-1:0] alloc_way_o,

    // TAG COMMIT
    input  logic commit_i,
    input  logic cancel_i,
    output logic commit_ok_o,

    // INVALIDATION
    input logic                 evict_valid_i,
    input logic  [IC_SET_W-1:0] evict_set_i,
    input logic  [ IC_WAYS-1:0] evict_ways_i,
    input logic                 fencei_i,
    input logic                 sfence_valid_i,
    input logic                 sfence_all_i,
    input asid_t                sfence_asid_i
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned TAG_W = VA_WINDOW_W - SET_W;
  localparam int unsigned MAX_LINES = (WAYS < UC_MAX_LINES) ? WAYS : UC_MAX_LINES;
  localparam int unsigned WAY_COUNT_W = $clog2(WAYS + UC_MAX_LINES + 1);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_index_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [WAY_COUNT_W-1:0] way_count_t;
  typedef logic [UC_LINE_COUNT_W-1:0] line_count_t;
  typedef logic [MAX_LINES-1:0] line_flags_t;

  // One way. Every way of an entry holds the whole key and both pointers, so
  // an invalidation by pointer or ASID removes whole entries by itself.
  typedef struct packed {
    tag_t tag;
    asid_t asid;
    logic xlate;
    halfword_t start_hw;
    halfword_t end_hw;
  } way_key_t;

  typedef struct packed {
    line_count_t line;  // position in its entry, 0 for the head
    line_count_t lines;
    uc_way_t [UC_MAX_LINES-1:0] line_way;
  } way_layout_t;

  typedef struct packed {
    way_key_t key;
    logic carry_in;
    way_layout_t layout;
    logic carry_out;
    logic [15:0] carry_bits;
    ic_ptr_t ptr;
    logic prev_valid;
    ic_ptr_t prev_ptr;
  } way_entry_t;

  localparam way_count_t MAX_LINES_COUNT = way_count_t'(MAX_LINES);

  // PARAMETER CHECKS
  if (SETS < 4 || SETS > (1 << UC_SET_W) || (SETS & (SETS - 1)) != 0) begin : g_sets_check
    $error("SETS must be a power of two from 4 to %0d", 1 << UC_SET_W);
  end

  if (WAYS < 2 || WAYS > (1 << UC_WAY_W)) begin : g_ways_check
    $error("WAYS must be from 2 to %0d", 1 << UC_WAY_W);
  end

  if (UC_MAX_LINES > 3) begin : g_lines_check
    $error("the window budget counts up to three lines an entry");
  end

  // HELPERS
  function automatic way_count_t count_ways(input way_mask_t mask);
    way_count_t count;
    count = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      count = count + way_count_t'(mask[w]);
    end
    return count;
  endfunction

  // Bit n is set when more than n ways of the mask are set
  function automatic line_flags_t ways_over(input way_mask_t mask);
    line_flags_t over;
    over = '0;
    for (int unsigned a = 0; a < WAYS; a++) begin
      over[0] = over[0] | mask[a];
      for (int unsigned b = a + 1; b < WAYS; b++) begin
        over[1] = over[1] | (mask[a] & mask[b]);
        for (int unsigned c = b + 1; c < WAYS; c++) begin
          if (MAX_LINES > 2) begin
            over[MAX_LINES-1] = over[MAX_LINES-1] | (mask[a] & mask[b] & mask[c]);
          end
        end
      end
    end
    return over;
  endfunction

  function automatic way_mask_t lowest_way(input way_mask_t mask);
    way_mask_t first;
    logic found;
    first = '0;
    found = 1'b0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (mask[w] && !found) begin
        first[w] = 1'b1;
        found = 1'b1;
      end
    end
    return first;
  endfunction

  // Lowest set way at or above the rotating start, wrapping around. The
  // start is given as the mask of the ways at or above it.
  function automatic way_mask_t rotated_way(input way_mask_t mask, input way_mask_t start_up);
    if (|(mask & start_up)) begin
      return lowest_way(mask & start_up);
    end
    return lowest_way(mask);
  endfunction

  // Ways are counted from start and wrap at WAYS, which need not be a power
  // of two.
  function automatic way_index_t way_after(input way_index_t offset, input way_index_t start);
    logic [WAY_W:0] sum;
    sum = (WAY_W + 1)'(offset) + (WAY_W + 1)'(start);
    if (sum >= (WAY_W + 1)'(WAYS)) begin
      sum = sum - (WAY_W + 1)'(WAYS);
    end
    return way_index_t'(sum);
  endfunction

  function automatic uc_way_t way_number(input way_mask_t onehot);
    uc_way_t number;
    number = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (onehot[w]) begin
        number = number | uc_way_t'(w);
      end
    end
    return number;
  endfunction

  function automatic way_mask_t entry_ways(input line_count_t lines,
                                           input uc_way_t [UC_MAX_LINES-1:0] line_way);
    way_mask_t mask;
    mask = '0;
    for (int unsigned k = 0; k < MAX_LINES; k++) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (line_count_t'(k) < lines && line_way[k] == uc_way_t'(w)) begin
          mask[w] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  function automatic logic lines_valid(input way_mask_t valid_row, input line_count_t lines,
                                       input uc_way_t [UC_MAX_LINES-1:0] line_way);
    logic all_valid;
    all_valid = 1'b1;
    for (int unsigned k = 1; k < MAX_LINES; k++) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (line_count_t'(k) < lines && line_way[k] == uc_way_t'(w) && !valid_row[w]) begin
          all_valid = 1'b0;
        end
      end
    end
    return all_valid;
  endfunction

  // Head way with the key, carry-in left to the caller. The taken flag is not
  // stored, because a block gives the same micro-ops taken or not unless it
  // ends on a dangling halfword, and then its taken form is never built. So a
  // taken block only has to miss entries with carry-out.
  function automatic logic key_match(input way_key_t way_key, input line_count_t line,
                                     input logic carry_out, input uc_key_t key);
    return line == '0 && !(key.taken && carry_out) &&
        way_key.tag == key.window[VA_WINDOW_W-1:SET_W] &&
        way_key.asid == key.asid && way_key.xlate == key.xlate &&
        way_key.start_hw == key.start_hw && way_key.end_hw == key.end_hw;
  endfunction

  function automatic logic pointer_hit(input ic_ptr_t ptr, input logic [IC_SET_W-1:0] set,
                                       input logic [IC_WAYS-1:0] ways);
    return ptr.set == set && ways[ptr.way];
  endfunction

  // Ways of one set that a read request holds
  function automatic way_mask_t read_ways(input logic valid, input uc_set_t read_set,
                                          input line_count_t lines,
                                          input uc_way_t [UC_MAX_LINES-1:0] line_way,
                                          input set_t set);
    way_mask_t mask;
    mask = '0;
    if (valid && read_set == uc_set_t'(set)) begin
      mask = entry_ways(lines, line_way);
    end
    return mask;
  endfunction

  // STATE
  way_entry_t entry_q[SETS][WAYS];
  way_mask_t valid_q[SETS];
  way_mask_t valid_d[SETS];
  way_mask_t pending_q[SETS];  // allocated by the build, waiting for its commit
  way_mask_t pending_d[SETS];
  way_mask_t used_q[SETS];  // entry hit since its set last refused a build
  way_mask_t used_d[SETS];
  way_index_t victim_start_q;

  // INVALIDATION
  // Every way compares the notice with both of its pointers and the sfence
  // with its ASID. The ways of an entry hold the same values, so an entry
  // always leaves whole. The result only clears valid and pending bits, and
  // the plan reads the registered bits, which keeps the compare off it.
  way_mask_t invalidate[SETS];

  always_comb begin
    for (int unsigned s = 0; s < SETS; s++) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        invalidate[s][w] = fencei_i ||
            (sfence_valid_i && (sfence_all_i || entry_q[s][w].key.asid == sfence_asid_i)) ||
            (evict_valid_i && (pointer_hit(entry_q[s][w].ptr, evict_set_i, evict_ways_i) ||
            (entry_q[s][w].prev_valid &&
             pointer_hit(entry_q[s][w].prev_ptr, evict_set_i, evict_ways_i))));
      end
    end
  end

  // REGISTERED WRITE
  // The slot only registers its decision. The tag write, the victims'
  // invalidation and the pending bits follow in the next cycle, in which the
  // victims are hidden from lookups.
  logic write_q;
  logic refuse_q;
  set_t write_set_q;
  way_mask_t write_victims_q;
  way_mask_t write_chosen_q;
  way_mask_t [UC_MAX_LINES-1:0] write_pick_q;

  // REGISTERED READS
  // Reads mark their ways used one cycle late. The plan does not need the
  // marks sooner, and the read itself pins its ways from the queue.
  logic [1:0] read_valid_q;
  uc_set_t [1:0] read_set_q;
  line_count_t [1:0] read_lines_q;
  uc_way_t [1:0][UC_MAX_LINES-1:0] read_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_set_q   <= '0;
      read_lines_q <= '0;
      read_way_q   <= '0;
    end else begin
      read_valid_q <= read_valid_i;
      for (int unsigned b = 0; b < 2; b++) begin
        read_set_q[b]   <= read_i[b].set;
        read_lines_q[b] <= read_i[b].lines;
        read_way_q[b]   <= read_i[b].way;
      end
    end
  end

  // U1 LOOKUP
  // Both blocks read their set and compare every way at once. Block 1 is
  // compared for both carry-in values and chosen by block 0's result.
  set_t [1:0] lookup_set;
  way_entry_t lookup_row[2][WAYS];
  way_mask_t [1:0] lookup_hidden;
  way_mask_t [1:0] lookup_valid_row;
  way_mask_t [1:0] lookup_key_match;
  way_mask_t [1:0] lookup_lines_valid;
  way_mask_t lookup_match0;
  way_mask_t [1:0] lookup_match1;  // by carry-in
  way_mask_t lookup_match1_chosen;
  logic lookup_any0;
  logic carry_in1;
  uc_hit_t lookup_info0;
  uc_hit_t lookup_info1;

  for (genvar b = 0; b < 2; b++) begin : g_lookup_row
    assign lookup_set[b] = lookup_key_i[b].window[SET_W-1:0];
    assign lookup_hidden[b] = (write_q && write_set_q == lookup_set[b]) ? write_victims_q : '0;
    assign lookup_valid_row[b] = valid_q[lookup_set[b]] & ~lookup_hidden[b];
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign lookup_row[b][w] = entry_q[lookup_set[b]][w];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        lookup_key_match[b][w] = lookup_valid_row[b][w] && key_match(
          lookup_row[b][w].key,
          lookup_row[b][w].layout.line,
          lookup_row[b][w].carry_out,
          lookup_key_i[b]
        );
        lookup_lines_valid[b][w] = lines_valid(lookup_valid_row[b], lookup_row[b][w].layout.lines,
                                               lookup_row[b][w].layout.line_way);
      end
    end
  end

  // The carry bit is matched apart from the key, so one key compare serves
  // both carry-in values of block 1.
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      lookup_match0[w] = lookup_key_match[0][w] && lookup_lines_valid[0][w] &&
          lookup_row[0][w].carry_in == lookup_carry_i;
      for (int unsigned c = 0; c < 2; c++) begin
        lookup_match1[c][w] = lookup_key_match[1][w] && lookup_lines_valid[1][w] &&
            lookup_row[1][w].carry_in == 1'(c);
      end
    end
  end

  // Hit fields are an AND-OR of the matching way
  function automatic uc_hit_t hit_fields(input way_mask_t match, input way_entry_t row[WAYS]);
    uc_hit_t info;
    info = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (match[w]) begin
        info.lines      = info.lines | row[w].layout.lines;
        info.way        = info.way | row[w].layout.line_way;
        info.carry_out  = info.carry_out | row[w].carry_out;
        info.carry_bits = info.carry_bits | row[w].carry_bits;
        info.ptr        = info.ptr | row[w].ptr;
      end
    end
    return info;
  endfunction

  assign lookup_info0 = hit_fields(lookup_match0, lookup_row[0]);
  assign lookup_any0 = |lookup_match0;
  assign carry_in1 = !lookup_taken_i && lookup_any0 && lookup_info0.carry_out;
  assign lookup_match1_chosen = carry_in1 ? lookup_match1[1] : lookup_match1[0];
  assign lookup_info1 = hit_fields(lookup_match1_chosen, lookup_row[1]);

  assign lookup_hit_o[0] = lookup_valid_i[0] && lookup_any0;
  assign lookup_hit_o[1] = lookup_valid_i[1] && |lookup_match1_chosen;
  assign lookup_info_o = {lookup_info1, lookup_info0};

  // ALLOCATION
  // The ways are planned in two registered stages that run every cycle on
  // the build's key, and the build asks for its slot once its key has passed
  // both. The first stage reads the set and settles the window budget, the
  // second chooses a way for every line. Between the first stage and the
  // slot the set can only lose entries, because no other build commits, so
  // the plan stays legal. The slot is not asked for while an invalidation
  // since the first stage has changed the set, or while a read that entered
  // since then pins a planned way.
  set_t alloc_set;
  tag_t alloc_tag;
  way_entry_t alloc_row[WAYS];
  way_mask_t alloc_valid_row;
  logic set_changed;
  way_mask_t pinned;
  way_mask_t own;  // valid ways of the build's window
  way_mask_t head;
  way_mask_t duplicate;
  way_mask_t evictable;
  way_mask_t [WAYS-1:0] alloc_entry_ways;
  way_mask_t evict_below;
  line_flags_t [WAYS-1:0] own_left;  // own ways not evicted below this way
  line_flags_t own_after;
  way_mask_t [MAX_LINES-1:0] own_evict;  // by line count less one
  logic [MAX_LINES-1:0] window_fit;
  way_mask_t upper;

  assign alloc_set = alloc_key_i.window[SET_W-1:0];
  assign alloc_tag = alloc_key_i.window[VA_WINDOW_W-1:SET_W];

  for (genvar w = 0; w < WAYS; w++) begin : g_alloc_row
    assign alloc_row[w] = entry_q[alloc_set][w];
  end

  // A way that this cycle's invalidation frees is still valid for the plan,
  // and the plan is marked stale instead. A stale plan would evict an entry
  // while a way is free, or drop the build on a duplicate that has gone.
  assign alloc_valid_row = valid_q[alloc_set];
  assign set_changed = |(valid_q[alloc_set] & invalidate[alloc_set]);

  // Pinned ways of queued reads
  always_comb begin
    pinned = '0;
    for (int unsigned q = 0; q < UC_READ_DEPTH; q++) begin
      pinned = pinned | read_ways(
          pin_valid_i[q], pin_i[q].set, pin_i[q].lines, pin_i[q].way, alloc_set
      );
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      own[w] = alloc_valid_row[w] && alloc_row[w].key.tag == alloc_tag;
      head[w] = alloc_row[w].layout.line == '0;
      duplicate[w] = alloc_valid_row[w] && alloc_row[w].carry_in == alloc_carry_in_i && key_match(
          alloc_row[w].key, alloc_row[w].layout.line, alloc_row[w].carry_out, alloc_key_i);
      alloc_entry_ways[w] = entry_ways(alloc_row[w].layout.lines, alloc_row[w].layout.line_way);
      upper[w] = way_index_t'(w) >= victim_start_q;
    end
  end

  // Window budget
  // The window's own entries that have not hit lately are evicted in way
  // order until the new entry fits. A pinned or used entry stays, and then
  // the build does not fit and is dropped. A block fetched rarely, such as a
  // loop exit or a wrong-path block, would otherwise push the loop body of
  // its window out every time it is built, because three ways hold only one
  // two-line entry. The line count is settled only in the second stage, so
  // the eviction is worked out here for every count.
  // Entries leave whole, so the lines of the evictable entries below a way
  // are the own ways they cover, and every sum becomes a count of ways
  // compared with a constant.
  always_comb begin
    evictable = own & head & ~pinned & ~used_q[alloc_set];
    evict_below = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      own_left[w] = ways_over(own & ~evict_below);
      if (evictable[w]) begin
        evict_below = evict_below | alloc_entry_ways[w];
      end
    end
    own_after = ways_over(own & ~evict_below);
    for (int unsigned l = 0; l < MAX_LINES; l++) begin
      own_evict[l]  = '0;
      window_fit[l] = !own_after[MAX_LINES-1-l];
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (evictable[w] && own_left[w][MAX_LINES-1-l]) begin
          own_evict[l] = own_evict[l] | alloc_entry_ways[w];
        end
      end
    end
  end

  // First stage registers
  way_mask_t row_valid_q;
  way_mask_t row_pinned_q;
  way_mask_t row_used_q;
  way_mask_t row_own_q;
  way_mask_t row_upper_q;
  way_mask_t [WAYS-1:0] row_entry_ways_q;
  way_mask_t [MAX_LINES-1:0] row_evict_q;
  logic [MAX_LINES-1:0] row_fit_q;
  logic row_duplicate_q;
  logic row_stale_q;
  logic row_odd_q;  // set parity, the first line's preferred bank

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q      <= '0;
      row_pinned_q     <= '0;
      row_used_q       <= '0;
      row_own_q        <= '0;
      row_upper_q      <= '0;
      row_entry_ways_q <= '0;
      row_evict_q      <= '0;
      row_fit_q        <= '0;
      row_duplicate_q  <= 1'b0;
      row_stale_q      <= 1'b0;
      row_odd_q        <= 1'b0;
    end else begin
      row_valid_q      <= alloc_valid_row;
      row_pinned_q     <= pinned;
      row_used_q       <= used_q[alloc_set];
      row_own_q        <= own;
      row_upper_q      <= upper;
      row_entry_ways_q <= alloc_entry_ways;
      row_evict_q      <= own_evict;
      row_fit_q        <= window_fit;
      row_duplicate_q  <= |duplicate;
      row_stale_q      <= set_changed;
      row_odd_q        <= alloc_set[0];
    end
  end

  // Way choice
  // Line k prefers bank set[0] ^ k[0]. Free ways come first, then entries
  // of other windows from a rotating start, unused ones before used ones,
  // then the window's own unused entries. A victim's other ways become free
  // for the following lines.
  // Each line count has a chain of its own, and the count only selects a
  // result at the end, so it stays off the chain from line to line.
  way_mask_t victims;
  way_mask_t available;
  way_mask_t others;
  way_mask_t unused;
  way_mask_t chosen;
  way_mask_t bank_mask;
  way_mask_t free_ways;
  way_mask_t other_ways;
  way_mask_t pick;
  way_mask_t [MAX_LINES-1:0][UC_MAX_LINES-1:0] count_pick;  // by line count less one
  way_mask_t [MAX_LINES-1:0] count_victims;
  way_mask_t [MAX_LINES-1:0] count_chosen;
  logic [MAX_LINES-1:0] count_found;
  way_mask_t [UC_MAX_LINES-1:0] plan_pick;
  way_mask_t plan_victims;
  way_mask_t plan_chosen;
  logic ways_found;

  always_comb begin
    others = row_valid_q & ~row_pinned_q & ~row_own_q;
    unused = row_valid_q & ~row_pinned_q & ~row_used_q;
    victims = '0;
    available = '0;
    chosen = '0;
    bank_mask = '0;
    free_ways = '0;
    other_ways = '0;
    pick = '0;
    count_pick = '0;
    for (int unsigned l = 0; l < MAX_LINES; l++) begin
      victims = row_evict_q[l];
      available = ~row_pinned_q & (~row_valid_q | row_evict_q[l]);
      chosen = '0;
      count_found[l] = row_fit_q[l];
      for (int unsigned k = 0; k <= l; k++) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          bank_mask[w] = 1'(w) == (row_odd_q ^ k[0]);
        end
        free_ways  = available & ~chosen;
        other_ways = others & ~victims & ~chosen;
        if (|(free_ways & bank_mask)) begin
          pick = lowest_way(free_ways & bank_mask);
        end else if (|free_ways) begin
          pick = lowest_way(free_ways);
        end else begin
          if (|(other_ways & ~row_used_q & bank_mask)) begin
            pick = rotated_way(other_ways & ~row_used_q & bank_mask, row_upper_q);
          end else if (|(other_ways & ~row_used_q)) begin
            pick = rotated_way(other_ways & ~row_used_q, row_upper_q);
          end else if (|(other_ways & bank_mask)) begin
            pick = rotated_way(other_ways & bank_mask, row_upper_q);
          end else if (|other_ways) begin
            pick = rotated_way(other_ways, row_upper_q);
          end else begin
            pick = rotated_way(unused & ~victims & ~chosen, row_upper_q);
          end
          for (int unsigned w = 0; w < WAYS; w++) begin
            if (pick[w]) begin
              victims   = victims | row_entry_ways_q[w];
              available = available | (row_entry_ways_q[w] & ~row_pinned_q);
            end
          end
        end
        count_pick[l][k] = pick;
        chosen = chosen | pick;
        if (pick == '0) begin
          count_found[l] = 1'b0;
        end
      end
      count_victims[l] = victims;
      count_chosen[l]  = chosen;
    end
  end

  always_comb begin
    ways_found   = count_found[0];
    plan_victims = count_victims[0];
    plan_chosen  = count_chosen[0];
    plan_pick    = count_pick[0];
    for (int unsigned l = 1; l < MAX_LINES; l++) begin
      if (alloc_lines_i == line_count_t'(l + 1)) begin
        ways_found   = count_found[l];
        plan_victims = count_victims[l];
        plan_chosen  = count_chosen[l];
        plan_pick    = count_pick[l];
      end
    end
  end

  // Second stage registers
  logic plan_found_q;
  logic plan_duplicate_q;
  logic plan_stale_q;
  way_mask_t plan_used_q;  // marks the plan saw
  way_mask_t plan_victims_q;
  way_mask_t plan_chosen_q;
  way_mask_t [UC_MAX_LINES-1:0] plan_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_found_q     <= 1'b0;
      plan_duplicate_q <= 1'b0;
      plan_stale_q     <= 1'b0;
      plan_used_q      <= '0;
      plan_victims_q   <= '0;
      plan_chosen_q    <= '0;
      plan_pick_q      <= '0;
    end else begin
      plan_found_q     <= ways_found;
      plan_duplicate_q <= row_duplicate_q;
      plan_stale_q     <= row_stale_q || set_changed;
      plan_used_q      <= row_used_q;
      plan_victims_q   <= plan_victims;
      plan_chosen_q    <= plan_chosen;
      plan_pick_q      <= plan_pick;
    end
  end

  // WRITE SLOT
  // In the slot U1 takes no block, so the queue holds every read that may
  // still meet the chosen ways. An invalidation in the slot itself is not
  // seen by the plan, as it was not before the plan was pipelined.
  // An entry that was hit since the plan's first stage is not evicted
  // either, because the plan would have kept it. Such a hit is still queued
  // or has marked the entry used by now.
  logic alloc_fire;
  logic refuse;
  way_mask_t plan_taken;
  way_mask_t kept;

  assign plan_taken = plan_chosen_q | plan_victims_q;
  assign kept = pinned | (used_q[alloc_set] & ~plan_used_q);
  assign alloc_ready_o = !plan_stale_q && (plan_taken & kept) == '0;
  assign alloc_duplicate_o = plan_duplicate_q;
  assign alloc_ok_o = plan_found_q && !plan_duplicate_q;
  assign alloc_fire = alloc_valid_i && alloc_ok_o;
  assign refuse = alloc_valid_i && !plan_duplicate_q && !plan_found_q;

  for (genvar k = 0; k < UC_MAX_LINES; k++) begin : g_alloc_way
    assign alloc_way_o[k] = way_number(plan_pick_q[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q         <= 1'b0;
      refuse_q        <= 1'b0;
      write_set_q     <= '0;
      write_victims_q <= '0;
      write_chosen_q  <= '0;
      write_pick_q    <= '0;
    end else begin
      write_q         <= alloc_fire;
      refuse_q        <= refuse;
      write_set_q     <= alloc_set;
      write_victims_q <= plan_victims_q;
      write_chosen_q  <= plan_chosen_q;
      write_pick_q    <= plan_pick_q;
    end
  end

  // TAG WRITE
  // The build holds its key and context while it writes its lines, so they
  // are read from its registers a cycle after the slot.
  way_entry_t write_entry;

  always_comb begin
    write_entry.key.tag      = alloc_tag;
    write_entry.key.asid     = alloc_key_i.asid;
    write_entry.key.xlate    = alloc_key_i.xlate;
    write_entry.key.start_hw = alloc_key_i.start_hw;
    write_entry.key.end_hw   = alloc_key_i.end_hw;
    write_entry.carry_in     = alloc_carry_in_i;
    write_entry.layout.line  = '0;
    write_entry.layout.lines = alloc_lines_i;
    for (int unsigned k = 0; k < UC_MAX_LINES; k++) begin
      write_entry.layout.line_way[k] = way_number(write_pick_q[k]);
    end
    write_entry.carry_out  = alloc_carry_out_i;
    write_entry.carry_bits = alloc_carry_bits_i;
    write_entry.ptr        = alloc_ptr_i;
    write_entry.prev_valid = alloc_prev_valid_i;
    write_entry.prev_ptr   = alloc_prev_ptr_i;
  end

  always_ff @(posedge clk_i) begin
    if (write_q) begin
      for (int unsigned k = 0; k < MAX_LINES; k++) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          if (write_pick_q[k][w]) begin
            entry_q[write_set_q][w] <= write_entry;
            entry_q[write_set_q][w].layout.line <= line_count_t'(k);
          end
        end
      end
    end
  end

  // VALID AND PENDING BITS
  // The allocated ways stay pending until the commit after the last data
  // write. Invalidations clear pending ways like valid ones, which cancels the
  // commit of a build whose pointers or ASID they hit.
  always_comb begin
    commit_ok_o = 1'b0;
    for (int unsigned s = 0; s < SETS; s++) begin
      valid_d[s]   = valid_q[s];
      pending_d[s] = pending_q[s];
      if (commit_i) begin
        valid_d[s] = valid_d[s] | pending_q[s];
      end
      if (commit_i || cancel_i) begin
        pending_d[s] = '0;
      end
      if (write_q && write_set_q == set_t'(s)) begin
        valid_d[s] = valid_d[s] & ~write_victims_q;
      end
      valid_d[s]   = valid_d[s] & ~invalidate[s];
      pending_d[s] = pending_d[s] & ~invalidate[s];
      if (write_q && !cancel_i && write_set_q == set_t'(s)) begin
        pending_d[s] = pending_d[s] | write_chosen_q;
      end
      commit_ok_o = commit_ok_o | (commit_i && |(pending_q[s] & ~invalidate[s]));
    end
  end

  // RECENT USE
  // Every way of an entry is marked when a hit on it is taken. A new entry
  // starts unmarked. A refused build clears its set's marks, so an entry
  // that stops hitting is a victim at the next build of its window.
  always_comb begin
    for (int unsigned s = 0; s < SETS; s++) begin
      used_d[s] = used_q[s];
      if (refuse_q && write_set_q == set_t'(s)) begin
        used_d[s] = '0;
      end
      if (write_q && write_set_q == set_t'(s)) begin
        used_d[s] = used_d[s] & ~write_chosen_q;
      end
      for (int unsigned b = 0; b < 2; b++) begin
        used_d[s] = used_d[s] | read_ways(
            read_valid_q[b], read_set_q[b], read_lines_q[b], read_way_q[b], set_t'(s)
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        used_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < SETS; s++) begin
        used_q[s] <= used_d[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        valid_q[s]   <= '0;
        pending_q[s] <= '0;
      end
      victim_start_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SETS; s++) begin
        valid_q[s]   <= valid_d[s];
        pending_q[s] <= pending_d[s];
      end
      if (write_q) begin
        victim_start_q <= way_after(way_index_t'(1), victim_start_q);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic duplicate_entry;
  logic split_entry;
  logic window_over;
  logic pending_spread;
  way_count_t window_ways;
  way_mask_t entry_mask;
  int unsigned pending_sets;
  logic hit_lines_legal;
  logic window_fit_now;

  assign window_fit_now = count_ways(
      own & ~plan_victims_q
  ) + way_count_t'(alloc_lines_i) <= MAX_LINES_COUNT;

  assign hit_lines_legal = lookup_info_o[0].lines != '0 &&
      int'(lookup_info_o[0].lines) <= int'(MAX_LINES);

  // Invariants over the whole array
  always_comb begin
    duplicate_entry = 1'b0;
    split_entry = 1'b0;
    window_over = 1'b0;
    pending_sets = 0;
    window_ways = '0;
    entry_mask = '0;
    for (int unsigned s = 0; s < SETS; s++) begin
      if (pending_q[s] != '0) begin
        pending_sets = pending_sets + 1;
      end
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (valid_q[s][w]) begin
          window_ways = '0;
          for (int unsigned v = 0; v < WAYS; v++) begin
            if (valid_q[s][v] && entry_q[s][v].key.tag == entry_q[s][w].key.tag) begin
              window_ways = window_ways + way_count_t'(1);
            end
            if (v > w && valid_q[s][v] && entry_q[s][w].layout.line == '0 &&
                entry_q[s][v].layout.line == '0 && entry_q[s][v].key == entry_q[s][w].key &&
                entry_q[s][v].carry_in == entry_q[s][w].carry_in) begin
              duplicate_entry = 1'b1;
            end
          end
          if (window_ways > MAX_LINES_COUNT) begin
            window_over = 1'b1;
          end
          entry_mask = entry_ways(entry_q[s][w].layout.lines, entry_q[s][w].layout.line_way);
          if ((entry_mask & ~valid_q[s]) != '0) begin
            split_entry = 1'b1;
          end
        end
      end
    end
  end

  assign pending_spread = pending_sets > 1;

  `TK_ASSERT(NoDuplicateEntry, !duplicate_entry)
  `TK_ASSERT(EntryLinesValidTogether, !split_entry)
  `TK_ASSERT(WindowWayBudget, !window_over)
  `TK_ASSERT(PendingOneBuild, !pending_spread)

  // Lookup
  `TK_ASSERT(LookupOneHit0, $onehot0(lookup_match0))
  `TK_ASSERT(LookupOneHit1, $onehot0(lookup_match1_chosen))
  `TK_ASSERT(LookupSecondNeedsFirst, lookup_valid_i[1] |-> lookup_valid_i[0])
  `TK_ASSERT(LookupHitLines, lookup_hit_o[0] |-> hit_lines_legal)

  // Allocation
  `TK_ASSERT(AllocOnlyClear, alloc_valid_i |-> alloc_ready_o && read_valid_i == '0)
  `TK_ASSERT(AllocNotPinned, alloc_fire |-> (plan_chosen_q & pinned) == '0)
  `TK_ASSERT(AllocChosenFree,
             alloc_fire |-> (plan_chosen_q & valid_q[alloc_set] & ~plan_victims_q) == '0)
  `TK_ASSERT(AllocLines,
             alloc_valid_i |-> alloc_lines_i != '0 && int'(alloc_lines_i) <= int'(MAX_LINES))
  `TK_ASSERT(AllocNoPendingBuild, alloc_valid_i |-> !commit_i && !cancel_i)
  `TK_ASSERT(AllocWindowBudget, alloc_fire |-> window_fit_now)
  `TK_ASSERT(CommitAndCancelApart, !(commit_i && cancel_i))
  `TK_ASSERT(PlanNoOwnVictimUsed, (plan_victims & row_own_q & row_used_q) == '0)
  `TK_ASSERT(PlanChosenOnePerLine, (plan_pick[0] & plan_pick[1]) == '0)
  `TK_ASSERT(WriteHeldContext, write_q |-> $stable({alloc_key_i, alloc_carry_in_i, alloc_lines_i})
                                       && write_set_q == alloc_set)
  `TK_ASSERT(WriteApartFromCommit, write_q |-> !commit_i)

  `TK_ASSERT_KNOWN(LookupHitKnown, lookup_hit_o)
  `TK_ASSERT_KNOWN(AllocResultKnown, alloc_valid_i ? {alloc_duplicate_o, alloc_ok_o} : 2'b00)

  `TK_COVER(CoverSecondWithCarry, lookup_hit_o[1] && carry_in1)
  `TK_COVER(CoverOwnEviction, alloc_fire && (plan_victims_q & own) != '0)
  `TK_COVER(CoverVictim, alloc_fire && (plan_victims_q & ~own) != '0)
  `TK_COVER(CoverPinnedRefusal, refuse)
  `TK_COVER(CoverUsedRefusal, refuse && used_q[alloc_set] != '0)
  `TK_COVER(CoverCommitCancelled, commit_i && !commit_ok_o)
  `TK_COVER(CoverPlanPinnedLate, (plan_chosen_q & pinned) != '0 && plan_found_q)
  `TK_COVER(CoverPlanUsedLate, (plan_taken & kept & ~pinned) != '0 && plan_found_q)
  `TK_COVER(CoverPlanStale, plan_stale_q && plan_found_q)
  `TK_COVER(CoverLookupHidden, lookup_valid_i[0] && (lookup_hidden[0] & valid_q[lookup_set[0]]) != '0)
`endif

endmodule
