// Micro-op cache allocation plan: two registered stages and the write slot's decision.
`include "tk_assert.svh"

module tk_uop_cache_plan
  import tk_pkg::*;
#(
    parameter int unsigned SETS = UC_SETS,
    parameter int unsigned WAYS = UC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,

    // BUILD
    input logic                          alloc_valid_i,     // the build's write slot
    input uc_key_t                       alloc_key_i,
    input logic                          alloc_carry_in_i,
    input logic    [UC_LINE_COUNT_W-1:0] alloc_lines_i,

    // THE BUILD'S SET
    input logic    [WAYS-1:0] valid_i,
    input logic    [WAYS-1:0] tag_match_i,
    input uc_tag_t [WAYS-1:0] way_i,
    input logic    [WAYS-1:0] changed_i,  // removed by this cycle's invalidation
    input logic    [WAYS-1:0] pinned_i,
    input logic    [WAYS-1:0] used_i,

    // DECISION
    output logic ready_o,  // the plan holds for the set as it is
    output logic drop_o,  // an entry serves the block or has no cut at its end
    output logic ok_o,
    output uc_way_t [UC_MAX_LINES-1:0] way_o,

    // REGISTERED WRITE
    output logic                              write_o,
    output logic                              refuse_o,
    output logic [$clog2(SETS)-1:0]           write_set_o,
    output logic [        WAYS-1:0]           write_victims_o,
    output logic [        WAYS-1:0]           write_chosen_o,
    output logic [UC_MAX_LINES-1:0][WAYS-1:0] write_pick_o
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned MAX_LINES = (WAYS < UC_MAX_LINES) ? WAYS : UC_MAX_LINES;
  localparam int unsigned WAY_COUNT_W = $clog2(WAYS + UC_MAX_LINES + 1);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_index_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [WAY_COUNT_W-1:0] way_count_t;
  typedef logic [UC_LINE_COUNT_W-1:0] line_count_t;
  typedef logic [MAX_LINES-1:0] line_flags_t;

  localparam way_count_t MAX_LINES_COUNT = way_count_t'(MAX_LINES);

  if (UC_MAX_LINES > 3) begin : g_lines_check
    $error("the window budget counts up to three lines an entry");
  end

  // HELPERS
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

  // SERVE COMPARE
  // An entry with the build's key that ends at or after the build's end
  // serves it or has no cut there, and the build is dropped. One that ends
  // earlier is replaced, and its ways look free to the plan.
  logic [1:0][WAYS-1:0] same_key_by_carry;
  logic [1:0][WAYS-1:0] serve_by_carry;
  way_mask_t same_key;
  way_mask_t shorter;
  way_mask_t replace;
  way_mask_t [WAYS-1:0] entry_mask;

  tk_uop_cache_serve #(
      .WAYS(WAYS)
  ) u_serve (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .tag_match_i(tag_match_i),
      .way_i      (way_i),
      .asid_i     (alloc_key_i.asid),
      .xlate_i    (alloc_key_i.xlate),
      .start_hw_i (alloc_key_i.start_hw),
      .end_hw_i   (alloc_key_i.end_hw),
      .taken_i    (alloc_key_i.taken),
      .same_key_o (same_key_by_carry),
      .serve_o    (serve_by_carry)
  );

  assign same_key = alloc_carry_in_i ? same_key_by_carry[1] : same_key_by_carry[0];

  always_comb begin
    replace = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      shorter[w] = way_i[w].end_hw < alloc_key_i.end_hw;
      entry_mask[w] = entry_ways(way_i[w].lines, way_i[w].line_way);
      if (same_key[w] && shorter[w]) begin
        replace = replace | entry_mask[w];
      end
    end
  end

  // FIRST STAGE
  // A way that this cycle's invalidation frees is still valid for the plan,
  // and the plan is marked stale instead. A stale plan would evict an entry
  // while a way is free, or drop the build on an entry that has gone.
  set_t alloc_set;
  way_mask_t plan_valid;  // valid ways less the replaced entry
  way_mask_t own;  // valid ways of the build's window
  way_mask_t head;
  way_mask_t evictable;
  way_mask_t evict_below;
  line_flags_t [WAYS-1:0] own_left;  // own ways not evicted below this way
  line_flags_t own_after;
  way_mask_t [MAX_LINES-1:0] own_evict;  // by line count less one
  logic [MAX_LINES-1:0] window_fit;
  way_mask_t upper;
  way_index_t victim_start_q;

  assign alloc_set  = alloc_key_i.window[SET_W-1:0];
  assign plan_valid = valid_i & ~replace;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      own[w]   = plan_valid[w] && tag_match_i[w];
      head[w]  = way_i[w].line == '0;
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
    evictable   = own & head & ~pinned_i & ~used_i;
    evict_below = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      own_left[w] = ways_over(own & ~evict_below);
      if (evictable[w]) begin
        evict_below = evict_below | entry_mask[w];
      end
    end
    own_after = ways_over(own & ~evict_below);
    for (int unsigned l = 0; l < MAX_LINES; l++) begin
      own_evict[l]  = '0;
      window_fit[l] = !own_after[MAX_LINES-1-l];
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (evictable[w] && own_left[w][MAX_LINES-1-l]) begin
          own_evict[l] = own_evict[l] | entry_mask[w];
        end
      end
    end
  end

  way_mask_t row_valid_q;
  way_mask_t row_pinned_q;
  way_mask_t row_used_q;
  way_mask_t row_own_q;
  way_mask_t row_upper_q;
  way_mask_t row_replace_q;
  way_mask_t [WAYS-1:0] row_entry_ways_q;
  way_mask_t [MAX_LINES-1:0] row_evict_q;
  logic [MAX_LINES-1:0] row_fit_q;
  logic row_drop_q;
  logic row_stale_q;
  logic row_odd_q;  // set parity, the first line's preferred bank

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q      <= '0;
      row_pinned_q     <= '0;
      row_used_q       <= '0;
      row_own_q        <= '0;
      row_upper_q      <= '0;
      row_replace_q    <= '0;
      row_entry_ways_q <= '0;
      row_evict_q      <= '0;
      row_fit_q        <= '0;
      row_drop_q       <= 1'b0;
      row_stale_q      <= 1'b0;
      row_odd_q        <= 1'b0;
    end else begin
      row_valid_q      <= plan_valid;
      row_pinned_q     <= pinned_i;
      row_used_q       <= used_i;
      row_own_q        <= own;
      row_upper_q      <= upper;
      row_replace_q    <= replace;
      row_entry_ways_q <= entry_mask;
      row_evict_q      <= own_evict;
      row_fit_q        <= window_fit;
      row_drop_q       <= |(same_key & ~shorter);
      row_stale_q      <= |changed_i;
      row_odd_q        <= alloc_set[0];
    end
  end

  // SECOND STAGE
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

  logic plan_found_q;
  logic plan_drop_q;
  logic plan_stale_q;
  way_mask_t plan_used_q;  // marks the plan saw
  way_mask_t plan_victims_q;  // evicted entries, the replaced one apart
  way_mask_t plan_replace_q;
  way_mask_t plan_chosen_q;
  way_mask_t [UC_MAX_LINES-1:0] plan_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_found_q   <= 1'b0;
      plan_drop_q    <= 1'b0;
      plan_stale_q   <= 1'b0;
      plan_used_q    <= '0;
      plan_victims_q <= '0;
      plan_replace_q <= '0;
      plan_chosen_q  <= '0;
      plan_pick_q    <= '0;
    end else begin
      plan_found_q   <= ways_found;
      plan_drop_q    <= row_drop_q;
      plan_stale_q   <= row_stale_q || |changed_i;
      plan_used_q    <= row_used_q;
      plan_victims_q <= plan_victims;
      plan_replace_q <= row_replace_q;
      plan_chosen_q  <= plan_chosen;
      plan_pick_q    <= plan_pick;
    end
  end

  // WRITE SLOT
  // In the slot U1 takes no block, so the queue holds every read that may
  // still meet the chosen ways. An invalidation in the slot itself is not
  // seen by the plan, as it was not before the plan was pipelined.
  // An entry that was hit since the plan's first stage is not evicted
  // either, because the plan would have kept it. Such a hit is still queued
  // or has marked the entry used by now. The replaced entry leaves whatever
  // reads it, and only its chosen ways must be free of pins.
  logic alloc_fire;
  logic refuse;
  way_mask_t plan_taken;
  way_mask_t kept;

  assign plan_taken = plan_chosen_q | plan_victims_q;
  assign kept = pinned_i | (used_i & ~plan_used_q & ~plan_replace_q);
  assign ready_o = !plan_stale_q && (plan_taken & kept) == '0;
  assign drop_o = plan_drop_q;
  assign ok_o = plan_found_q && !plan_drop_q;
  assign alloc_fire = alloc_valid_i && ok_o;
  assign refuse = alloc_valid_i && !plan_drop_q && !plan_found_q;

  for (genvar k = 0; k < UC_MAX_LINES; k++) begin : g_alloc_way
    assign way_o[k] = way_number(plan_pick_q[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_o         <= 1'b0;
      refuse_o        <= 1'b0;
      write_set_o     <= '0;
      write_victims_o <= '0;
      write_chosen_o  <= '0;
      write_pick_o    <= '0;
      victim_start_q  <= '0;
    end else begin
      write_o         <= alloc_fire;
      refuse_o        <= refuse;
      write_set_o     <= alloc_set;
      write_victims_o <= plan_victims_q | plan_replace_q;
      write_chosen_o  <= plan_chosen_q;
      write_pick_o    <= plan_pick_q;
      if (write_o) begin
        victim_start_q <= way_after(way_index_t'(1), victim_start_q);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic way_count_t count_ways(input way_mask_t mask);
    way_count_t count;
    count = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      count = count + way_count_t'(mask[w]);
    end
    return count;
  endfunction

  logic window_fit_now;

  assign window_fit_now = count_ways(
      valid_i & tag_match_i & ~plan_victims_q & ~plan_replace_q
  ) + way_count_t'(alloc_lines_i) <= MAX_LINES_COUNT;

  `TK_ASSERT(AllocOnlyReady, alloc_valid_i |-> ready_o)
  `TK_ASSERT(AllocNotPinned, alloc_fire |-> (plan_chosen_q & pinned_i) == '0)
  `TK_ASSERT(ReplacedNotWrittenPinned,
             alloc_fire |-> (plan_chosen_q & plan_replace_q & pinned_i) == '0)
  `TK_ASSERT(AllocChosenFree,
             alloc_fire |-> (plan_chosen_q & valid_i & ~plan_victims_q & ~plan_replace_q) == '0)
  `TK_ASSERT(AllocLines,
             alloc_valid_i |-> alloc_lines_i != '0 && int'(alloc_lines_i) <= int'(MAX_LINES))
  `TK_ASSERT(AllocWindowBudget, alloc_fire |-> window_fit_now)
  `TK_ASSERT(ReplaceOneEntry, $onehot0(same_key & shorter))
  `TK_ASSERT(ServedNeverReplaced, (serve_by_carry[alloc_carry_in_i] & shorter) == '0)
  `TK_ASSERT(PlanNoOwnVictimUsed, (plan_victims & row_own_q & row_used_q) == '0)
  `TK_ASSERT(PlanChosenOnePerLine, (plan_pick[0] & plan_pick[1]) == '0)
  `TK_ASSERT_KNOWN(AllocResultKnown, alloc_valid_i ? {drop_o, ok_o} : 2'b00)

  `TK_COVER(CoverOwnEviction, alloc_fire && (plan_victims_q & valid_i & tag_match_i) != '0)
  `TK_COVER(CoverVictim, alloc_fire && (plan_victims_q & valid_i & ~tag_match_i) != '0)
  `TK_COVER(CoverReplace, alloc_fire && plan_replace_q != '0)
  `TK_COVER(CoverReplacePinned, alloc_fire && (plan_replace_q & pinned_i) != '0)
  `TK_COVER(CoverDrop, alloc_valid_i && plan_drop_q)
  `TK_COVER(CoverPinnedRefusal, refuse)
  `TK_COVER(CoverUsedRefusal, refuse && used_i != '0)
  `TK_COVER(CoverPlanPinnedLate, (plan_chosen_q & pinned_i) != '0 && plan_found_q)
  `TK_COVER(CoverPlanUsedLate, (plan_taken & kept & ~pinned_i) != '0 && plan_found_q)
  `TK_COVER(CoverPlanStale, plan_stale_q && plan_found_q)
`endif

endmodule
