// Read and write pointers and occupancy of a ring that takes and gives several entries per cycle.
module tk_aligner_ring #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned STEP_MAX = 2,  // most entries added or removed in one cycle
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned STEP_W = $clog2(STEP_MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [STEP_W-1:0] add_i,
    input logic [STEP_W-1:0] remove_i,

    output logic [INDEX_W-1:0] read_o,
    output logic [INDEX_W-1:0] write_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "tk_assert.svh"

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [COUNT_W:0] sum_t;

  if (DEPTH != (1 << INDEX_W)) begin : g_depth_check
    $error("the ring depth must be a power of two");
  end

  if (STEP_MAX > DEPTH) begin : g_step_check
    $error("the ring cannot move by more than its depth in one cycle");
  end

  index_t read_q;
  index_t write_q;
  count_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      read_q  <= read_q + index_t'(remove_i);
      write_q <= write_q + index_t'(add_i);
      count_q <= count_q + count_t'(add_i) - count_t'(remove_i);
    end
  end

  assign read_o  = read_q;
  assign write_o = write_q;
  assign count_o = count_q;

  // ASSERTIONS
  `TK_ASSERT(ring_within_depth, count_q <= count_t'(DEPTH))
  `TK_ASSERT(ring_remove_held, sum_t'(remove_i) <= sum_t'(count_q) + sum_t'(add_i))
  `TK_ASSERT(ring_add_fits,
             flush_i || sum_t'(count_q) + sum_t'(add_i) <= sum_t'(DEPTH) + sum_t'(remove_i))
  `TK_ASSERT(ring_pointers, write_q == read_q + index_t'(count_q))

endmodule
