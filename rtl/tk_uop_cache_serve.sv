// Serve rule of the micro-op cache over the ways of one set, for both carry-in values.
`include "tk_assert.svh"

module tk_uop_cache_serve
  import tk_pkg::*;
#(
    parameter int unsigned WAYS = UC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,

    // SET
    input logic    [WAYS-1:0] valid_i,
    input logic    [WAYS-1:0] tag_match_i,
    input uc_tag_t [WAYS-1:0] way_i,

    // BLOCK
    input asid_t     asid_i,
    input logic      xlate_i,
    input halfword_t start_hw_i,
    input halfword_t end_hw_i,
    input logic      taken_i,

    // RESULT BY CARRY-IN
    output logic [1:0][WAYS-1:0] same_key_o,  // head ways with the key, any end
    output logic [1:0][WAYS-1:0] serve_o
);

  localparam int unsigned MAX_LINES = (WAYS < UC_MAX_LINES) ? WAYS : UC_MAX_LINES;

  typedef logic [UC_LINE_COUNT_W-1:0] line_count_t;

  // PER WAY
  logic [WAYS-1:0] key_match;
  logic [WAYS-1:0] lines_valid;
  logic [WAYS-1:0] cut;
  logic [WAYS-1:0] partial_end;  // a taken block at the end of an entry that carries out

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      key_match[w] = valid_i[w] && tag_match_i[w] && way_i[w].line == '0 &&
          way_i[w].asid == asid_i && way_i[w].xlate == xlate_i &&
          way_i[w].start_hw == start_hw_i;

      lines_valid[w] = 1'b1;
      for (int unsigned k = 1; k < MAX_LINES; k++) begin
        for (int unsigned v = 0; v < WAYS; v++) begin
          if (line_count_t'(k) < way_i[w].lines && way_i[w].line_way[k] == uc_way_t'(v) &&
              !valid_i[v]) begin
            lines_valid[w] = 1'b0;
          end
        end
      end

      cut[w] = way_i[w].cuts[end_hw_i];
      partial_end[w] = taken_i && way_i[w].carry_out && end_hw_i == way_i[w].end_hw;

    end
  end

  // CARRY-IN
  for (genvar c = 0; c < 2; c++) begin : g_carry
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign same_key_o[c][w] = key_match[w] && way_i[w].carry_in == 1'(c);
      assign serve_o[c][w] = same_key_o[c][w] && lines_valid[w] && cut[w] && !partial_end[w];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < 2; c++) begin : g_carry_checks
    `TK_ASSERT(OneEntryPerKey, $onehot0(same_key_o[c]))
    `TK_ASSERT(ServeHasKey, (serve_o[c] & ~same_key_o[c]) == '0)
    `TK_ASSERT(ServeEndIsCut, (serve_o[c] & ~cut) == '0)
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way_checks
    `TK_ASSERT(EntryEndIsCut, valid_i[w] && way_i[w].line == '0 |-> way_i[w].cuts[way_i[w].end_hw])
    `TK_ASSERT(
        NoCutPastEnd,
        valid_i[w] && way_i[w].line == '0 |-> (way_i[w].cuts >> way_i[w].end_hw) == HALFWORDS'(1))
  end
`endif

endmodule
