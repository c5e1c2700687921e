// Fetch buffer of the aligner: a shifting FIFO whose head bypasses to stage P when empty.
module tk_aligner_fetch_buffer #(
    parameter type entry_t = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // ENQUEUE
    input logic   push_i,
    input entry_t push_entry_i,

    // HEAD
    output logic   head_valid_o,
    output entry_t head_o,
    input  logic   pop_i,

    output logic [COUNT_W-1:0] count_o
);

  `include "tk_assert.svh"

  entry_t [  DEPTH-1:0] entry_q;
  logic   [COUNT_W-1:0] count_q;
  logic   [COUNT_W-1:0] count_d;
  logic                 empty_q;  // count_q is zero
  logic                 empty;
  logic                 shift;
  logic                 store;
  logic   [COUNT_W-1:0] store_index;

  // HEAD AND BYPASS
  // The empty flag is a flop of its own, because it selects the bypass for
  // the whole window and a compare on the count would sit ahead of that.
  assign empty = empty_q;
  assign head_valid_o = !empty || push_i;
  assign head_o = empty ? push_entry_i : entry_q[0];

  // OCCUPANCY
  // An entry popped through the bypass is never written.
  assign shift = pop_i && !empty;
  assign store = push_i && !(pop_i && empty);
  assign store_index = count_q - COUNT_W'(shift);

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else begin
      count_d = count_q + COUNT_W'(store) - COUNT_W'(shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      empty_q <= 1'b1;
    end else begin
      count_q <= count_d;
      empty_q <= count_d == '0;
    end
  end

  // ENTRIES
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    entry_t above;

    if (i + 1 < DEPTH) begin : g_above
      assign above = entry_q[i+1];
    end else begin : g_top
      assign above = entry_q[i];
    end

    always_ff @(posedge clk_i) begin
      if (store && store_index == COUNT_W'(i)) begin
        entry_q[i] <= push_entry_i;
      end else if (shift) begin
        entry_q[i] <= above;
      end
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
  `TK_ASSERT(fetch_buffer_within_depth, count_q <= COUNT_W'(DEPTH))
  `TK_ASSERT(fetch_buffer_no_overflow, push_i |-> count_q < COUNT_W'(DEPTH))
  `TK_ASSERT(fetch_buffer_pop_valid, pop_i |-> head_valid_o)
  `TK_ASSERT(fetch_buffer_empty_copy, empty_q == (count_q == '0))

endmodule
