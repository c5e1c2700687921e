// Instruction cache I2 tag compare and parity check of one block.
`include "tk_assert.svh"

module tk_icache_lookup
  import tk_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                              lookup_i,         // the block read the arrays at I1
    input logic [IC_TAG_W-1:0]               tag_i,
    input logic [IC_WAY_W-1:0]               way_i,            // way whose data was read
    input logic [ IC_WAYS-1:0]               valid_i,
    input logic [ IC_WAYS-1:0][IC_TAG_W-1:0] tag_rdata_i,
    input logic [ IC_WAYS-1:0]               tag_parity_ok_i,
    input logic                              data_parity_ok_i,

    output logic ok_o,  // hit with no parity error in the ways read
    output logic replay_o,  // the line is held with good parity, read it again
    output logic [IC_WAY_W-1:0] replay_way_o,
    output logic [IC_WAYS-1:0] error_ways_o,  // ways to invalidate
    output logic [IC_WAYS-1:0] tag_error_ways_o
);

  logic [IC_WAYS-1:0] way_onehot;
  logic [IC_WAYS-1:0] match_ways;
  logic [IC_WAYS-1:0] good_ways;
  logic [IC_WAYS-1:0] other_ways;
  logic predicted_good;
  logic data_error;
  logic hit;

  assign way_onehot = IC_WAYS'(1'b1) << way_i;

  always_comb begin
    for (int way = 0; way < IC_WAYS; way++) begin
      match_ways[way] = valid_i[way] && tag_rdata_i[way] == tag_i;
    end
  end

  // Every valid way with bad tag parity, and the read way with bad data
  // parity, is invalidated. An upset can make a tag miss its own line, so a
  // failing way is dropped whether it matches or not. A block that found an
  // error is not delivered in that cycle: it is read again from a good way,
  // or it misses.
  assign good_ways = match_ways & tag_parity_ok_i;
  assign tag_error_ways_o = valid_i & ~tag_parity_ok_i;
  assign predicted_good = |(good_ways & way_onehot);
  assign data_error = predicted_good && !data_parity_ok_i;
  assign error_ways_o = tag_error_ways_o | (data_error ? way_onehot : '0);
  assign other_ways = good_ways & ~way_onehot;
  assign hit = predicted_good && !data_error;

  assign ok_o = hit && error_ways_o == '0;
  assign replay_o = !ok_o && (hit || |other_ways);
  assign replay_way_o = hit ? way_i : ic_lowest_way(other_ways);

  // ASSERTIONS
  `TK_ASSERT(one_good_way, $onehot0(good_ways) || !lookup_i)

endmodule
