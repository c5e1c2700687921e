// Micro-op cache in-flight table: legacy blocks from U1 to the build, and their check at stage P.
`include "tk_assert.svh"

module tk_uop_cache_inflight
  import tk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // CONFIGURATION
    input logic uoc_en_i,
    input logic filter_en_i,
    input logic stop_i,  // builds stopped by sfence.vma

    // LEGACY BLOCKS
    // Only the key, context, carry handoff and build eligibility fields are
    // kept, the rest of each block travels with the legacy path.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   [1:0] legacy_valid_i,
    input fetch_t [1:0] legacy_i,
    input logic   [1:0] legacy_stale_i,  // carried halfword's line invalidated before U1 sent it
    input logic   [1:0] filter_hit_i,

    // WINDOWS
    // Only the pointers, the fault and the last halfword are kept.
    input logic    [FETCH_WIDTH-1:0] window_valid_i,
    input window_t [FETCH_WIDTH-1:0] window_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // BLOCKS TAKEN BY STAGE P
    input logic [FETCH_WIDTH-1:0] taken_valid_i,
    input seq_t [FETCH_WIDTH-1:0] taken_seq_i,
    input logic [FETCH_WIDTH-1:0] taken_carry_i,

    // CHECK ON THE TAGS
    output uc_key_t [FETCH_WIDTH-1:0] check_key_o,
    output logic    [FETCH_WIDTH-1:0] check_carry_o,
    input  logic    [FETCH_WIDTH-1:0] check_serve_i,
    input  logic    [FETCH_WIDTH-1:0] check_no_cut_i,

    // INVALIDATION
    input logic                 evict_valid_i,
    input logic  [IC_SET_W-1:0] evict_set_i,
    input logic  [ IC_WAYS-1:0] evict_ways_i,
    input logic                 fencei_i,
    input logic                 sfence_valid_i,
    input logic                 sfence_all_i,
    input asid_t                sfence_asid_i,
    input logic                 bkpt_write_i,

    // ROWS
    output uc_flight_t [FTQ_DEPTH-1:0] row_o,
    output seq_t       [FTQ_DEPTH-1:0] row_seq_o,
    output logic       [FTQ_DEPTH-1:0] row_ready_o,  // may start a build
    output logic       [FTQ_DEPTH-1:0] row_live_o,   // valid, not marked and not being rewritten
    output logic       [FTQ_DEPTH-1:0] row_hit_o,    // an invalidation meets the row this cycle

    // EVENTS
    output logic [1:0] no_cut_o
);

  localparam int unsigned ROWS = FTQ_DEPTH;
  localparam int unsigned INDEX_W = FTQ_INDEX_W;
  localparam int unsigned LAST_HALFWORD_LSB = WINDOW_BITS - 16;

  typedef logic [INDEX_W-1:0] index_t;

  if (FETCH_WIDTH != 2) begin : g_width_check
    $error("the in-flight table takes two blocks and two windows per cycle");
  end

  function automatic logic pointer_hit(input ic_ptr_t ptr, input logic [IC_SET_W-1:0] set,
                                       input logic [IC_WAYS-1:0] ways);
    return ptr.set == set && ways[ptr.way];
  endfunction

  // PREVIOUS NOTICE
  // A window leaves the cache one cycle after its I2, so it also meets the
  // notice of the cycle before.
  logic evict_prev_valid_q;
  logic [IC_SET_W-1:0] evict_prev_set_q;
  logic [IC_WAYS-1:0] evict_prev_ways_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_prev_valid_q <= 1'b0;
      evict_prev_set_q   <= '0;
      evict_prev_ways_q  <= '0;
    end else begin
      evict_prev_valid_q <= evict_valid_i;
      evict_prev_set_q   <= evict_set_i;
      evict_prev_ways_q  <= evict_ways_i;
    end
  end

  // LEGACY BLOCK REGISTER
  // U1's path decision arrives late in the cycle, so a block is registered
  // here and written to its row one cycle later. Invalidations of both
  // cycles are applied to the row as it is written.
  typedef struct packed {
    seq_t seq;
    uc_key_t key;
    logic after_uoc;
    logic prev_valid;
    ic_ptr_t prev_ptr;
    logic eligible;  // not legacy-only and no fault
    logic filter_hit;
    logic stale;
  } legacy_row_t;

  logic [1:0] legacy_valid_q;
  legacy_row_t [1:0] legacy_q;
  logic legacy_allow_q;  // micro-op cache on, no stop and no sfence.vma
  logic filter_en_q;
  logic fencei_q;
  logic bkpt_write_q;
  logic sfence_valid_q;
  logic sfence_all_q;
  asid_t sfence_asid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legacy_valid_q <= '0;
      legacy_allow_q <= 1'b0;
      filter_en_q    <= 1'b0;
      fencei_q       <= 1'b0;
      bkpt_write_q   <= 1'b0;
      sfence_valid_q <= 1'b0;
      sfence_all_q   <= 1'b0;
      sfence_asid_q  <= '0;
    end else begin
      legacy_valid_q <= legacy_valid_i & {2{!flush_i}};
      legacy_allow_q <= uoc_en_i && !stop_i && !sfence_valid_i;
      filter_en_q    <= filter_en_i;
      fencei_q       <= fencei_i;
      bkpt_write_q   <= bkpt_write_i;
      sfence_valid_q <= sfence_valid_i;
      sfence_all_q   <= sfence_all_i;
      sfence_asid_q  <= sfence_asid_i;
    end
  end

  // The fields are taken every cycle, so that U1's late decision only
  // reaches the valid bits.
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      legacy_q[k].seq <= legacy_i[k].seq;
      legacy_q[k].key.window <= legacy_i[k].va_window;
      legacy_q[k].key.asid <= legacy_i[k].asid;
      legacy_q[k].key.xlate <= legacy_i[k].xlate;
      legacy_q[k].key.start_hw <= legacy_i[k].start_hw;
      legacy_q[k].key.end_hw <= legacy_i[k].end_hw;
      legacy_q[k].key.taken <= legacy_i[k].taken;
      legacy_q[k].after_uoc <= legacy_i[k].after_uoc;
      legacy_q[k].prev_valid <= legacy_i[k].after_uoc && legacy_i[k].uoc_carry;
      legacy_q[k].prev_ptr <= legacy_i[k].uoc_carry_ptr;
      legacy_q[k].eligible <= !legacy_i[k].legacy_only && legacy_i[k].fault == FAULT_NONE;
      legacy_q[k].filter_hit <= filter_hit_i[k];
      legacy_q[k].stale <= legacy_stale_i[k];
    end
  end

  // IN-FLIGHT TABLE
  // Results of the check at stage P, written to the rows
  logic [1:0] result_valid_q;
  seq_t [1:0] result_seq_q;
  logic [1:0] result_served_q;
  logic [1:0] result_no_cut_q;
  index_t [1:0] result_index;
  logic [1:0] result_write;

  uc_flight_t [ROWS-1:0] row_q;
  seq_t [ROWS-1:0] row_seq_q;
  logic [ROWS-1:0] row_valid_q;
  logic [ROWS-1:0] row_seen_q;  // the window has left the cache
  logic [ROWS-1:0] row_candidate_q;
  logic [ROWS-1:0] row_mark_q;  // not to be built
  logic [ROWS-1:0] row_checked_q;  // stage P's check has reached the row
  logic [ROWS-1:0] row_served_q;  // the check found an entry that serves the block, or no cut
  logic [ROWS-1:0] row_evict_hit;
  logic [ROWS-1:0] row_hit;  // invalidation meets the row this cycle
  logic [ROWS-1:0] row_pending_q;  // written from the legacy register this cycle
  logic [ROWS-1:0] row_pending_d;
  index_t [1:0] legacy_index;
  logic [1:0] legacy_write;
  logic [1:0] legacy_candidate;
  logic [1:0] legacy_prev_now;
  logic [1:0] legacy_prev_before;
  logic [1:0] legacy_hit_now;
  logic [1:0] legacy_hit_before;
  logic [1:0] legacy_mark;
  index_t [FETCH_WIDTH-1:0] window_index;
  logic [FETCH_WIDTH-1:0] window_write;
  logic [FETCH_WIDTH-1:0] window_ptr_now;
  logic [FETCH_WIDTH-1:0] window_prev_now;
  logic [FETCH_WIDTH-1:0] window_ptr_before;
  logic [FETCH_WIDTH-1:0] window_prev_before;
  logic [FETCH_WIDTH-1:0] window_hit_now;
  logic [FETCH_WIDTH-1:0] window_hit_before;
  logic [FETCH_WIDTH-1:0] window_mark;
  logic [FETCH_WIDTH-1:0] window_prev_valid;
  ic_ptr_t [FETCH_WIDTH-1:0] window_prev_ptr;

  always_comb begin
    for (int unsigned i = 0; i < ROWS; i++) begin
      row_evict_hit[i] = evict_valid_i &&
          ((row_seen_q[i] && pointer_hit(row_q[i].ptr, evict_set_i, evict_ways_i)) ||
           (row_q[i].prev_valid && pointer_hit(row_q[i].prev_ptr, evict_set_i, evict_ways_i)));
      row_hit[i] = fencei_i || bkpt_write_i || row_evict_hit[i] ||
          (sfence_valid_i && (sfence_all_i || row_q[i].key.asid == sfence_asid_i));
    end
  end

  // Blocks from U1
  // A block that follows a cached block carries that entry's pointer when it
  // took its dangling halfword, and is compared from the cycle it was sent.
  for (genvar k = 0; k < 2; k++) begin : g_legacy
    assign legacy_index[k] = legacy_q[k].seq[INDEX_W-1:0];
    assign legacy_write[k] = legacy_valid_q[k] && !flush_i;
    assign legacy_candidate[k] = legacy_allow_q && legacy_q[k].eligible &&
        (legacy_q[k].filter_hit || !filter_en_q);
    assign legacy_prev_now[k] = pointer_hit(legacy_q[k].prev_ptr, evict_set_i, evict_ways_i);
    assign legacy_prev_before[k] = pointer_hit(
        legacy_q[k].prev_ptr, evict_prev_set_q, evict_prev_ways_q
    );
    assign legacy_hit_now[k] = fencei_i || bkpt_write_i ||
        (evict_valid_i && legacy_q[k].prev_valid && legacy_prev_now[k]) ||
        (sfence_valid_i && (sfence_all_i || legacy_q[k].key.asid == sfence_asid_i));
    assign legacy_hit_before[k] = fencei_q || bkpt_write_q ||
        (evict_prev_valid_q && legacy_q[k].prev_valid && legacy_prev_before[k]) ||
        (sfence_valid_q && (sfence_all_q || legacy_q[k].key.asid == sfence_asid_q));
    assign legacy_mark[k] = legacy_q[k].stale || legacy_hit_now[k] || legacy_hit_before[k];
  end

  // Rows written next cycle
  // The row decode is registered beside the legacy block, because the row
  // index of a registered block fans out to every row and its decode sat at
  // the head of the build's start path. A flush is left out of it to keep
  // the flush off this decode. After a flush every row is invalid, and each
  // use of the pending bit also needs the row valid.
  always_comb begin
    row_pending_d = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (legacy_valid_i[k]) begin
        row_pending_d[legacy_i[k].seq[INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pending_q <= '0;
    end else begin
      row_pending_q <= row_pending_d;
    end
  end

  // Windows from the instruction cache
  // The two windows of a pair belong to two blocks, so they fill two rows. A
  // row being written from the legacy register already belongs to a younger
  // block, so a window for it is dropped.
  for (genvar k = 0; k < FETCH_WIDTH; k++) begin : g_window
    assign window_index[k] = window_i[k].fetch.seq[INDEX_W-1:0];
    assign window_write[k] = window_valid_i[k] && !flush_i && row_valid_q[window_index[k]] &&
        !row_pending_q[window_index[k]] && row_seq_q[window_index[k]] == window_i[k].fetch.seq;
    assign window_prev_valid[k] = row_q[window_index[k]].after_uoc ?
        row_q[window_index[k]].prev_valid : window_i[k].prev_valid;
    assign window_prev_ptr[k] = row_q[window_index[k]].after_uoc ?
        row_q[window_index[k]].prev_ptr : window_i[k].prev_ptr;
    assign window_ptr_now[k] = pointer_hit(window_i[k].ptr, evict_set_i, evict_ways_i);
    assign window_prev_now[k] = pointer_hit(window_prev_ptr[k], evict_set_i, evict_ways_i);
    assign window_ptr_before[k] = pointer_hit(window_i[k].ptr, evict_prev_set_q, evict_prev_ways_q);
    assign window_prev_before[k] = pointer_hit(
        window_prev_ptr[k], evict_prev_set_q, evict_prev_ways_q
    );
    assign window_hit_now[k] = evict_valid_i &&
        (window_ptr_now[k] || (window_prev_valid[k] && window_prev_now[k]));
    assign window_hit_before[k] = evict_prev_valid_q &&
        (window_ptr_before[k] || (window_prev_valid[k] && window_prev_before[k]));
    assign window_mark[k] = window_hit_now[k] || window_hit_before[k];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (legacy_write[k]) begin
        row_seq_q[legacy_index[k]] <= legacy_q[k].seq;
        row_q[legacy_index[k]].key <= legacy_q[k].key;
        row_q[legacy_index[k]].after_uoc <= legacy_q[k].after_uoc;
        row_q[legacy_index[k]].ptr <= '0;
        row_q[legacy_index[k]].prev_valid <= legacy_q[k].prev_valid;
        row_q[legacy_index[k]].prev_ptr <= legacy_q[k].prev_ptr;
        row_q[legacy_index[k]].last_halfword <= '0;
      end
    end
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      if (window_write[k]) begin
        row_q[window_index[k]].ptr <= window_i[k].ptr;
        row_q[window_index[k]].prev_valid <= window_prev_valid[k];
        row_q[window_index[k]].prev_ptr <= window_prev_ptr[k];
        row_q[window_index[k]].last_halfword <= window_i[k].data[LAST_HALFWORD_LSB+:16];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q     <= '0;
      row_seen_q      <= '0;
      row_candidate_q <= '0;
      row_mark_q      <= '0;
      row_checked_q   <= '0;
      row_served_q    <= '0;
    end else begin
      row_mark_q <= row_mark_q | row_hit;
      if (flush_i) begin
        row_valid_q <= '0;
      end
      for (int unsigned b = 0; b < 2; b++) begin
        if (result_write[b]) begin
          row_checked_q[result_index[b]] <= 1'b1;
          row_served_q[result_index[b]]  <= result_served_q[b];
        end
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (legacy_write[k]) begin
          row_valid_q[legacy_index[k]]     <= 1'b1;
          row_seen_q[legacy_index[k]]      <= 1'b0;
          row_candidate_q[legacy_index[k]] <= legacy_candidate[k];
          row_mark_q[legacy_index[k]]      <= legacy_mark[k];
          row_checked_q[legacy_index[k]]   <= 1'b0;
          row_served_q[legacy_index[k]]    <= 1'b0;
        end
      end
      for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
        if (window_write[k]) begin
          row_seen_q[window_index[k]] <= 1'b1;
          if (window_i[k].fault != FAULT_NONE) begin
            row_candidate_q[window_index[k]] <= 1'b0;
          end
          if (window_mark[k] || row_hit[window_index[k]]) begin
            row_mark_q[window_index[k]] <= 1'b1;
          end
        end
      end
    end
  end

  // CHECK AT STAGE P
  // The blocks P took are registered, their keys read from their rows and
  // compared with the tags, and the result is registered again before it
  // reaches the row. A block's first micro-op reaches the build at least
  // three cycles after P, so the row holds the result by then.
  logic   [1:0] taken_valid_q;
  seq_t   [1:0] taken_seq_q;
  logic   [1:0] taken_carry_q;
  index_t [1:0] taken_index;
  logic   [1:0] taken_row;

  for (genvar b = 0; b < 2; b++) begin : g_check
    assign taken_index[b] = taken_seq_q[b][INDEX_W-1:0];
    assign taken_row[b] = taken_valid_q[b] && row_valid_q[taken_index[b]] &&
        row_seq_q[taken_index[b]] == taken_seq_q[b];
    assign check_key_o[b] = row_q[taken_index[b]].key;
    assign check_carry_o[b] = taken_carry_q[b];

    assign result_index[b] = result_seq_q[b][INDEX_W-1:0];
    assign result_write[b] = result_valid_q[b] && !flush_i && row_valid_q[result_index[b]] &&
        row_seq_q[result_index[b]] == result_seq_q[b] && !row_pending_q[result_index[b]];
    assign no_cut_o[b] = result_write[b] && result_no_cut_q[b] && row_candidate_q[result_index[b]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_valid_q  <= '0;
      result_valid_q <= '0;
    end else begin
      taken_valid_q  <= taken_valid_i & {2{!flush_i}};
      result_valid_q <= taken_row & {2{!flush_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    taken_seq_q     <= taken_seq_i;
    taken_carry_q   <= taken_carry_i;
    result_seq_q    <= taken_seq_q;
    result_served_q <= check_serve_i | check_no_cut_i;
    result_no_cut_q <= check_no_cut_i;
  end

  // ROWS
  assign row_o = row_q;
  assign row_seq_o = row_seq_q;
  assign row_ready_o = row_valid_q & row_seen_q & row_candidate_q & ~row_mark_q & ~row_pending_q &
      row_checked_q & ~row_served_q;
  assign row_live_o = row_valid_q & ~row_mark_q & ~row_hit & ~row_pending_q;
  assign row_hit_o = row_hit;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A window leaves the cache at least two cycles after U1 sent its block.
  logic [FETCH_WIDTH-1:0] window_early;

  always_comb begin
    window_early = '0;
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        if (window_valid_i[k] && legacy_valid_q[j] && window_i[k].fetch.seq == legacy_q[j].seq) begin
          window_early[k] = 1'b1;
        end
      end
    end
  end

  logic [ROWS-1:0] row_pending_check;

  always_comb begin
    row_pending_check = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (legacy_valid_q[k]) begin
        row_pending_check[legacy_index[k]] = 1'b1;
      end
    end
  end

  `TK_ASSERT(PendingAsRegister, ((row_pending_q ^ row_pending_check) & row_valid_q) == '0)
  `TK_ASSERT(LegacySecondNeedsFirst, legacy_valid_i[1] |-> legacy_valid_i[0])
  `TK_ASSERT(StaleNeedsCarry, legacy_valid_i[0] && legacy_stale_i[0] |-> legacy_i[0].uoc_carry)
  `TK_ASSERT(WindowAfterRow, window_early == '0)
  `TK_ASSERT(TakenSecondNeedsFirst, taken_valid_i[1] |-> taken_valid_i[0])
  `TK_ASSERT(ReadyOnlyChecked, (row_ready_o & ~row_checked_q) == '0)
  `TK_ASSERT(ReadyNeverServed, (row_ready_o & row_served_q) == '0)
  for (genvar b = 0; b < 2; b++) begin : g_check_checks
    `TK_ASSERT(TakenHasRow, taken_valid_q[b] && !flush_i |-> taken_row[b])
    `TK_ASSERT(CheckedBeforeWindowLeaves, result_write[b] |-> row_seen_q[result_index[b]])
  end

  `TK_COVER(CoverServedLegacyBlock, result_write[0] && result_served_q[0])
  `TK_COVER(CoverNoCut, no_cut_o != '0)
  `TK_COVER(CoverTwoChecks, result_write == 2'b11)
`endif

endmodule
