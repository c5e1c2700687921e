// Reuse filter: one bit per hashed block start, cleared after a set number of legacy blocks.
`include "tk_assert.svh"

module tk_uop_cache_filter
  import tk_pkg::*;
#(
    parameter int unsigned ENTRIES = UC_FILTER_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // LEGACY BLOCKS
    input  logic       [1:0] block_valid_i,
    input  asid_t      [1:0] block_asid_i,
    input  va_window_t [1:0] block_window_i,
    input  halfword_t  [1:0] block_start_i,
    output logic       [1:0] block_seen_o,    // the bit was already set

    // CLEAR INTERVAL
    input logic [15:0] interval_i  // legacy blocks between clears, 0 never clears
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned INTERVAL_W = 16;
  localparam int unsigned FOLDS = (VA_WINDOW_W + ASID_W + INDEX_W - 1) / INDEX_W;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [INTERVAL_W-1:0] interval_t;
  typedef logic [FOLDS*INDEX_W-1:0] fold_t;

  // PARAMETER CHECKS
  if (ENTRIES < 16 || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_entries_check
    $error("ENTRIES must be a power of two of at least 16");
  end

  // HASH
  // Window and ASID are folded onto the index with XOR. The start halfword
  // enters at the top so that blocks of one window spread apart.
  function automatic index_t block_hash(input asid_t asid, input va_window_t window,
                                        input halfword_t start_hw);
    fold_t  folded;
    index_t hash;
    folded = fold_t'({asid, window});
    hash   = index_t'({start_hw, {(INDEX_W - HALFWORD_W) {1'b0}}});
    for (int unsigned f = 0; f < FOLDS; f++) begin
      hash = hash ^ folded[f*INDEX_W+:INDEX_W];
    end
    return hash;
  endfunction

  // LOOKUP AND SET
  // U1 knows which blocks go to the legacy path only late in its cycle, so
  // their bits are set a cycle later from registers. A lookup in between
  // finds them through the pending compare, and a clear in the cycle before
  // hides the table but not the pending bits.
  logic [ENTRIES-1:0] seen_q;
  logic [ENTRIES-1:0] seen_d;
  index_t [1:0] index;
  logic [1:0] pending_q;  // blocks of the last cycle, bits not yet set
  index_t [1:0] pending_index_q;
  logic [1:0][1:0] pending_match;
  logic cleared_q;  // the last cycle cleared the filter
  interval_t count_q;
  interval_t count_d;
  interval_t count_sum;
  logic clear;

  for (genvar k = 0; k < 2; k++) begin : g_lookup
    assign index[k] = block_hash(block_asid_i[k], block_window_i[k], block_start_i[k]);
    for (genvar p = 0; p < 2; p++) begin : g_pending
      assign pending_match[k][p] = pending_q[p] && pending_index_q[p] == index[k];
    end
    assign block_seen_o[k] = (!cleared_q && seen_q[index[k]]) || |pending_match[k];
  end

  // CLEAR COUNT
  assign count_sum = count_q + interval_t'(block_valid_i[0]) + interval_t'(block_valid_i[1]);
  assign clear = interval_i != '0 && count_sum >= interval_i;
  assign count_d = clear ? '0 : count_sum;

  // The blocks of the clearing cycle set their bits in the fresh table.
  always_comb begin
    seen_d = cleared_q ? '0 : seen_q;
    for (int unsigned p = 0; p < 2; p++) begin
      if (pending_q[p]) begin
        seen_d[pending_index_q[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q    <= '0;
      pending_q <= '0;
      cleared_q <= 1'b0;
      count_q   <= '0;
    end else begin
      seen_q    <= seen_d;
      pending_q <= block_valid_i;
      cleared_q <= clear;
      count_q   <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (block_valid_i[k]) begin
        pending_index_q[k] <= index[k];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `TK_ASSERT(SecondNeedsFirst, block_valid_i[1] |-> block_valid_i[0])
  `TK_ASSERT(CountBelowInterval, interval_i != '0 && $stable(interval_i) |-> count_q < interval_i)
  `TK_ASSERT_KNOWN(SeenKnown, block_valid_i[0] ? block_seen_o : 2'b00)

  `TK_COVER(CoverClear, clear)
  `TK_COVER(CoverSeen, block_valid_i[0] && block_seen_o[0])
`endif

endmodule
