// Micro-op cache tags in flops: lookups, checks, tag write, commit and invalidation.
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

    // BLOCKS TAKEN BY STAGE P
    input  uc_key_t [1:0] check_key_i,
    input  logic    [1:0] check_carry_i,
    output logic    [1:0] check_serve_o,
    output logic    [1:0] check_no_cut_o,  // a longer entry with the key has no cut at the end

    // PINNED WAYS
    input logic     [UC_READ_DEPTH-1:0] pin_valid_i,
    input uc_read_t [UC_READ_DEPTH-1:0] pin_i,
    input logic     [              1:0] read_valid_i,
    input uc_read_t [              1:0] read_i,

    // ALLOCATION
    input logic alloc_valid_i,
    input uc_key_t alloc_key_i,
    input logic [SETS-1:0] alloc_set_select_i,  // one-hot, alloc_key_i's set
    input logic alloc_carry_in_i,
    input logic [UC_LINE_COUNT_W-1:0] alloc_lines_i,
    input logic alloc_carry_out_i,
    input logic [15:0] alloc_carry_bits_i,
    input logic [HALFWORDS-1:0] alloc_cuts_i,
    input halfword_t [UC_MAX_LINES-2:0] alloc_line_end_i,
    input ic_ptr_t alloc_ptr_i,
    input logic alloc_prev_valid_i,
    input ic_ptr_t alloc_prev_ptr_i,
    output logic alloc_ready_o,  // the plan holds for the set as it is
    output logic alloc_drop_o,
    output logic alloc_ok_o,
    output uc_way_t [UC_MAX_LINES-1:0] alloc_way_o,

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
  localparam int unsigned TAG_W = VA_WINDOW_W - SET_W;
  localparam int unsigned MAX_LINES = (WAYS < UC_MAX_LINES) ? WAYS : UC_MAX_LINES;
  localparam int unsigned WAY_COUNT_W = $clog2(WAYS + UC_MAX_LINES + 1);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [WAY_COUNT_W-1:0] way_count_t;
  typedef logic [UC_LINE_COUNT_W-1:0] line_count_t;

  localparam way_count_t MAX_LINES_COUNT = way_count_t'(MAX_LINES);

  // PARAMETER CHECKS
  if (SETS < 4 || SETS > (1 << UC_SET_W) || (SETS & (SETS - 1)) != 0) begin : g_sets_check
    $error("SETS must be a power of two from 4 to %0d", 1 << UC_SET_W);
  end

  if (WAYS < 2 || WAYS > (1 << UC_WAY_W)) begin : g_ways_check
    $error("WAYS must be from 2 to %0d", 1 << UC_WAY_W);
  end

  // HELPERS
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

  function automatic logic pointer_hit(input ic_ptr_t ptr, input logic [IC_SET_W-1:0] set,
                                       input logic [IC_WAYS-1:0] ways);
    return ptr.set == set && ways[ptr.way];
  endfunction

  // Ways of one set that a read request holds
  function automatic way_mask_t read_ways(
      input logic valid, input uc_set_t read_set, input line_count_t lines,
      input uc_way_t [UC_MAX_LINES-1:0] line_way, input set_t set);
    way_mask_t mask;
    mask = '0;
    if (valid && read_set == uc_set_t'(set)) begin
      mask = entry_ways(lines, line_way);
    end
    return mask;
  endfunction

  // STATE
  tag_t tag_q[SETS][WAYS];
  uc_tag_t way_q[SETS][WAYS];
  way_mask_t valid_q[SETS];
  way_mask_t valid_d[SETS];
  way_mask_t pending_q[SETS];  // allocated by the build, waiting for its commit
  way_mask_t pending_d[SETS];
  way_mask_t used_q[SETS];  // entry hit since its set last refused a build
  way_mask_t used_d[SETS];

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
            (sfence_valid_i && (sfence_all_i || way_q[s][w].asid == sfence_asid_i)) ||
            (evict_valid_i && (pointer_hit(way_q[s][w].ptr, evict_set_i, evict_ways_i) ||
            (way_q[s][w].prev_valid &&
             pointer_hit(way_q[s][w].prev_ptr, evict_set_i, evict_ways_i))));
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
  // marks sooner, and the read itself pins its ways from the queue. A read
  // marks every way of its entry, also the lines past the block's end, so
  // that no line of an entry in use looks unused to the plan.
  line_count_t [1:0] lookup_entry_lines;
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
        read_lines_q[b] <= lookup_entry_lines[b];
        read_way_q[b]   <= read_i[b].way;
      end
    end
  end

  // U1 LOOKUP
  // Both blocks read their set and compare every way at once. Block 1 is
  // compared for both carry-in values and chosen by block 0's result.
  set_t [1:0] lookup_set;
  way_mask_t [1:0] lookup_hidden;
  way_mask_t [1:0] lookup_valid_row;
  way_mask_t [1:0] lookup_tag_match;
  uc_tag_t [1:0][WAYS-1:0] lookup_row;
  logic [1:0][1:0][WAYS-1:0] lookup_serve;  // by block and carry-in
  logic [1:0][1:0][WAYS-1:0] lookup_same_key;
  logic [1:0][WAYS-1:0][UC_LINE_COUNT_W-1:0] lookup_lines;
  way_mask_t lookup_match0;
  way_mask_t lookup_match1;
  logic lookup_any0;
  logic carry_in1;
  uc_hit_t lookup_info0;
  uc_hit_t lookup_info1;

  for (genvar b = 0; b < 2; b++) begin : g_lookup
    assign lookup_set[b] = lookup_key_i[b].window[SET_W-1:0];
    assign lookup_hidden[b] = (write_q && write_set_q == lookup_set[b]) ? write_victims_q : '0;
    assign lookup_valid_row[b] = valid_q[lookup_set[b]] & ~lookup_hidden[b];
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign lookup_row[b][w] = way_q[lookup_set[b]][w];
      assign lookup_tag_match[b][w] = tag_q[lookup_set[b]][w] == lookup_key_i[b].window[VA_WINDOW_W-1:SET_W];
    end

    tk_uop_cache_serve #(
        .WAYS(WAYS)
    ) u_serve (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (lookup_valid_row[b]),
        .tag_match_i(lookup_tag_match[b]),
        .way_i      (lookup_row[b]),
        .asid_i     (lookup_key_i[b].asid),
        .xlate_i    (lookup_key_i[b].xlate),
        .start_hw_i (lookup_key_i[b].start_hw),
        .end_hw_i   (lookup_key_i[b].end_hw),
        .taken_i    (lookup_key_i[b].taken),
        .same_key_o (lookup_same_key[b]),
        .serve_o    (lookup_serve[b])
    );
  end

  // Lines the block needs: one, and one more for every line end below its own
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        lookup_lines[b][w] = line_count_t'(1);
        for (int unsigned k = 0; k + 1 < UC_MAX_LINES; k++) begin
          if (lookup_key_i[b].end_hw > lookup_row[b][w].line_end[k]) begin
            lookup_lines[b][w] = lookup_lines[b][w] + line_count_t'(1);
          end
        end
      end
    end
  end

  // Hit fields are an AND-OR of the matching way. The carry-out is given as
  // stored, because only a sequential block takes it, and the block before
  // a sequential one is not taken and so ends at the entry's end.
  function automatic uc_hit_t hit_fields(input way_mask_t match, input uc_tag_t [WAYS-1:0] row,
                                         input logic [WAYS-1:0][UC_LINE_COUNT_W-1:0] lines);
    uc_hit_t info;
    info = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (match[w]) begin
        info.lines      = info.lines | lines[w];
        info.way        = info.way | row[w].line_way;
        info.carry_out  = info.carry_out | row[w].carry_out;
        info.carry_bits = info.carry_bits | row[w].carry_bits;
        info.ptr        = info.ptr | row[w].ptr;
      end
    end
    return info;
  endfunction

  assign lookup_match0 = lookup_carry_i ? lookup_serve[0][1] : lookup_serve[0][0];
  assign lookup_info0 = hit_fields(lookup_match0, lookup_row[0], lookup_lines[0]);
  assign lookup_any0 = |lookup_match0;
  assign carry_in1 = !lookup_taken_i && lookup_any0 && lookup_info0.carry_out;
  assign lookup_match1 = carry_in1 ? lookup_serve[1][1] : lookup_serve[1][0];
  assign lookup_info1 = hit_fields(lookup_match1, lookup_row[1], lookup_lines[1]);

  always_comb begin
    lookup_entry_lines = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (lookup_match0[w]) begin
        lookup_entry_lines[0] = lookup_entry_lines[0] | lookup_row[0][w].lines;
      end
      if (lookup_match1[w]) begin
        lookup_entry_lines[1] = lookup_entry_lines[1] | lookup_row[1][w].lines;
      end
    end
  end

  assign lookup_hit_o[0] = lookup_valid_i[0] && lookup_any0;
  assign lookup_hit_o[1] = lookup_valid_i[1] && |lookup_match1;
  assign lookup_info_o   = {lookup_info1, lookup_info0};

  // STAGE P CHECKS
  // The same rule as the lookups, on the registered valid bits, with the
  // carry-in that stage P found.
  set_t [1:0] check_set;
  way_mask_t [1:0] check_tag_match;
  uc_tag_t [1:0][WAYS-1:0] check_row;
  logic [1:0][1:0][WAYS-1:0] check_serve;
  logic [1:0][1:0][WAYS-1:0] check_same_key;
  way_mask_t [1:0] check_longer;

  for (genvar b = 0; b < 2; b++) begin : g_check
    assign check_set[b] = check_key_i[b].window[SET_W-1:0];
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign check_row[b][w] = way_q[check_set[b]][w];
      assign check_tag_match[b][w] = tag_q[check_set[b]][w] == check_key_i[b].window[VA_WINDOW_W-1:SET_W];
      assign check_longer[b][w] = check_row[b][w].end_hw > check_key_i[b].end_hw;
    end

    tk_uop_cache_serve #(
        .WAYS(WAYS)
    ) u_serve (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (valid_q[check_set[b]]),
        .tag_match_i(check_tag_match[b]),
        .way_i      (check_row[b]),
        .asid_i     (check_key_i[b].asid),
        .xlate_i    (check_key_i[b].xlate),
        .start_hw_i (check_key_i[b].start_hw),
        .end_hw_i   (check_key_i[b].end_hw),
        .taken_i    (check_key_i[b].taken),
        .same_key_o (check_same_key[b]),
        .serve_o    (check_serve[b])
    );

    assign check_serve_o[b] = |check_serve[b][check_carry_i[b]];
    assign check_no_cut_o[b] = |(check_same_key[b][check_carry_i[b]] & ~check_serve[b][check_carry_i[b]] &
                                 check_longer[b]);
  end

  // ALLOCATION PLAN
  set_t alloc_set;
  uc_tag_t [WAYS-1:0] alloc_row;
  tag_t [WAYS-1:0] alloc_tag;
  way_mask_t alloc_valid;
  way_mask_t alloc_used;
  way_mask_t alloc_tag_match;
  way_mask_t alloc_changed;
  way_mask_t pinned;

  assign alloc_set = alloc_key_i.window[SET_W-1:0];

  // The build's set is read through a one-hot select that the build registers
  // with its key, because a decode of the key's set bits to every way of every
  // set led the plan's first stage.
  always_comb begin
    alloc_row = '0;
    alloc_tag = '0;
    alloc_valid = '0;
    alloc_used = '0;
    alloc_changed = '0;
    for (int unsigned s = 0; s < SETS; s++) begin
      if (alloc_set_select_i[s]) begin
        alloc_valid = alloc_valid | valid_q[s];
        alloc_used = alloc_used | used_q[s];
        alloc_changed = alloc_changed | (valid_q[s] & invalidate[s]);
        for (int unsigned w = 0; w < WAYS; w++) begin
          alloc_row[w] = alloc_row[w] | way_q[s][w];
          alloc_tag[w] = alloc_tag[w] | tag_q[s][w];
        end
      end
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_alloc_row
    assign alloc_tag_match[w] = alloc_tag[w] == alloc_key_i.window[VA_WINDOW_W-1:SET_W];
  end

  // Pinned ways of queued reads
  always_comb begin
    pinned = '0;
    for (int unsigned q = 0; q < UC_READ_DEPTH; q++) begin
      pinned = pinned |
          read_ways(pin_valid_i[q], pin_i[q].set, pin_i[q].lines, pin_i[q].way, alloc_set);
    end
  end

  tk_uop_cache_plan #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_plan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_key_i     (alloc_key_i),
      .alloc_carry_in_i(alloc_carry_in_i),
      .alloc_lines_i   (alloc_lines_i),
      .valid_i         (alloc_valid),
      .tag_match_i     (alloc_tag_match),
      .way_i           (alloc_row),
      .changed_i       (alloc_changed),
      .pinned_i        (pinned),
      .used_i          (alloc_used),
      .ready_o         (alloc_ready_o),
      .drop_o          (alloc_drop_o),
      .ok_o            (alloc_ok_o),
      .way_o           (alloc_way_o),
      .write_o         (write_q),
      .refuse_o        (refuse_q),
      .write_set_o     (write_set_q),
      .write_victims_o (write_victims_q),
      .write_chosen_o  (write_chosen_q),
      .write_pick_o    (write_pick_q)
  );

  // TAG WRITE
  // The build holds its key and context while it writes its lines, so they
  // are read from its registers a cycle after the slot.
  uc_tag_t write_way;

  always_comb begin
    write_way.asid     = alloc_key_i.asid;
    write_way.xlate    = alloc_key_i.xlate;
    write_way.start_hw = alloc_key_i.start_hw;
    write_way.carry_in = alloc_carry_in_i;
    write_way.end_hw   = alloc_key_i.end_hw;
    write_way.cuts     = alloc_cuts_i;
    write_way.line_end = alloc_line_end_i;
    write_way.line     = '0;
    write_way.lines    = alloc_lines_i;
    for (int unsigned k = 0; k < UC_MAX_LINES; k++) begin
      write_way.line_way[k] = '0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (write_pick_q[k][w]) begin
          write_way.line_way[k] = write_way.line_way[k] | uc_way_t'(w);
        end
      end
    end
    write_way.carry_out  = alloc_carry_out_i;
    write_way.carry_bits = alloc_carry_bits_i;
    write_way.ptr        = alloc_ptr_i;
    write_way.prev_valid = alloc_prev_valid_i;
    write_way.prev_ptr   = alloc_prev_ptr_i;
  end

  always_ff @(posedge clk_i) begin
    if (write_q) begin
      for (int unsigned k = 0; k < MAX_LINES; k++) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          if (write_pick_q[k][w]) begin
            tag_q[write_set_q][w] <= alloc_key_i.window[VA_WINDOW_W-1:SET_W];
            way_q[write_set_q][w] <= write_way;
            way_q[write_set_q][w].line <= line_count_t'(k);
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
  // Every way a hit reads is marked when the hit is taken. A new entry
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
        used_d[s] = used_d[s] |
            read_ways(read_valid_q[b], read_set_q[b], read_lines_q[b], read_way_q[b], set_t'(s));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        valid_q[s]   <= '0;
        pending_q[s] <= '0;
        used_q[s]    <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < SETS; s++) begin
        valid_q[s]   <= valid_d[s];
        pending_q[s] <= pending_d[s];
        used_q[s]    <= used_d[s];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic shared_key;
  logic split_entry;
  logic window_over;
  logic pending_spread;
  way_count_t window_ways;
  way_mask_t entry_mask;
  int unsigned pending_sets;
  logic hit_lines_legal;

  way_mask_t prefix0;  // ways that end after block 0
  line_count_t lookup_row_lines0;

  always_comb begin
    lookup_row_lines0 = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      prefix0[w] = lookup_row[0][w].end_hw > lookup_key_i[0].end_hw;
      if (lookup_match0[w]) begin
        lookup_row_lines0 = lookup_row_lines0 | lookup_row[0][w].lines;
      end
    end
  end

  assign hit_lines_legal = lookup_info_o[0].lines != '0 &&
      int'(lookup_info_o[0].lines) <= int'(MAX_LINES);

  // Invariants over the whole array
  always_comb begin
    shared_key   = 1'b0;
    split_entry  = 1'b0;
    window_over  = 1'b0;
    pending_sets = 0;
    window_ways  = '0;
    entry_mask   = '0;
    for (int unsigned s = 0; s < SETS; s++) begin
      if (pending_q[s] != '0) begin
        pending_sets = pending_sets + 1;
      end
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (valid_q[s][w]) begin
          window_ways = '0;
          for (int unsigned v = 0; v < WAYS; v++) begin
            if (valid_q[s][v] && tag_q[s][v] == tag_q[s][w]) begin
              window_ways = window_ways + way_count_t'(1);
            end
            if (v > w && valid_q[s][v] && way_q[s][w].line == '0 && way_q[s][v].line == '0 &&
                tag_q[s][v] == tag_q[s][w] && way_q[s][v].asid == way_q[s][w].asid &&
                way_q[s][v].xlate == way_q[s][w].xlate &&
                way_q[s][v].start_hw == way_q[s][w].start_hw &&
                way_q[s][v].carry_in == way_q[s][w].carry_in) begin
              shared_key = 1'b1;
            end
          end
          if (window_ways > MAX_LINES_COUNT) begin
            window_over = 1'b1;
          end
          entry_mask = entry_ways(way_q[s][w].lines, way_q[s][w].line_way);
          if ((entry_mask & ~valid_q[s]) != '0) begin
            split_entry = 1'b1;
          end
        end
      end
    end
  end

  assign pending_spread = pending_sets > 1;

  `TK_ASSERT(NoSharedKey, !shared_key)
  `TK_ASSERT(EntryLinesValidTogether, !split_entry)
  `TK_ASSERT(WindowWayBudget, !window_over)
  `TK_ASSERT(PendingOneBuild, !pending_spread)

  // Lookup
  `TK_ASSERT(LookupOneHit0, $onehot0(lookup_match0))
  `TK_ASSERT(LookupOneHit1, $onehot0(lookup_match1))
  `TK_ASSERT(LookupSecondNeedsFirst, lookup_valid_i[1] |-> lookup_valid_i[0])
  `TK_ASSERT(LookupHitLines, lookup_hit_o[0] |-> hit_lines_legal)
  for (genvar b = 0; b < 2; b++) begin : g_hit_checks
    way_mask_t hit_way;
    assign hit_way = b == 0 ? lookup_match0 : lookup_match1;
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      `TK_ASSERT(HitEndIsCut,
                 lookup_hit_o[b] && hit_way[w] |-> lookup_row[b][w].cuts[lookup_key_i[b].end_hw])
      `TK_ASSERT(HitLinesInEntry,
                 lookup_hit_o[b] && hit_way[w] |-> lookup_lines[b][w] <= lookup_row[b][w].lines)
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_read_checks
    `TK_ASSERT(ReadFromLookup,
               read_valid_i[b] |-> lookup_hit_o[b] &&
               read_i[b].lines == lookup_info_o[b].lines &&
               read_i[b].lines <= lookup_entry_lines[b])
  end

  // Allocation
  `TK_ASSERT(AllocWithoutReads, alloc_valid_i |-> read_valid_i == '0)
  `TK_ASSERT(AllocNoPendingBuild, alloc_valid_i |-> !commit_i && !cancel_i)
  `TK_ASSERT(CommitAndCancelApart, !(commit_i && cancel_i))
  `TK_ASSERT(WriteHeldContext, write_q |-> $stable({alloc_key_i, alloc_carry_in_i, alloc_lines_i})
                               && write_set_q == alloc_set)
  `TK_ASSERT(WriteApartFromCommit, write_q |-> !commit_i)
  `TK_ASSERT(WriteCutsEnd, write_q |-> alloc_cuts_i[alloc_key_i.end_hw])

  `TK_ASSERT_KNOWN(LookupHitKnown, lookup_hit_o)

  `TK_COVER(CoverSecondWithCarry, lookup_hit_o[1] && carry_in1)
  `TK_COVER(CoverPrefixHit, lookup_hit_o[0] && |(lookup_match0 & prefix0))
  `TK_COVER(CoverPrefixLines,
            lookup_hit_o[0] && |(lookup_match0 & prefix0) && lookup_info0.lines < lookup_row_lines0)
  `TK_COVER(CoverKeyWithoutServe,
            lookup_valid_i[0] && !lookup_hit_o[0] && |lookup_same_key[0][lookup_carry_i])
  `TK_COVER(
      CoverSecondKeyWithoutServe,
      lookup_valid_i[1] && lookup_hit_o[0] && !lookup_hit_o[1] && |lookup_same_key[1][carry_in1])
  `TK_COVER(CoverCheckServe, check_serve_o[0])
  `TK_COVER(CoverCheckNoCut, check_no_cut_o != '0)
  `TK_COVER(CoverCommitCancelled, commit_i && !commit_ok_o)
  `TK_COVER(CoverLookupHidden,
            lookup_valid_i[0] && (lookup_hidden[0] & valid_q[lookup_set[0]]) != '0)
`endif

endmodule
