// Fetch buffer of the aligner: a ring of windows whose two heads bypass to stage P when it runs low.
module tk_aligner_fetch_buffer #(
    parameter type entry_t = logic,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned TAKE_W = $clog2(WIDTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // ENQUEUE
    input logic   [WIDTH-1:0] push_i,
    input entry_t [WIDTH-1:0] push_entry_i,

    // HEADS
    output logic   [WIDTH-1:0] head_valid_o,
    output entry_t [WIDTH-1:0] head_o,
    input  logic   [WIDTH-1:0] pop_i,

    output logic [COUNT_W-1:0] count_o
);

  `include "tk_assert.svh"

  localparam int unsigned INDEX_W = $clog2(DEPTH);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TAKE_W-1:0] take_t;

  if (WIDTH != 2) begin : g_width_check
    $error("the fetch buffer presents exactly two heads");
  end

  if (DEPTH != (1 << INDEX_W)) begin : g_depth_check
    $error("the fetch buffer depth must be a power of two");
  end

  entry_t [  DEPTH-1:0] entry_q;
  index_t               read;
  index_t               write;
  logic   [COUNT_W-1:0] count;

  // OCCUPANCY FLAGS
  // The bypass selects sit in front of the whole window, so they come from
  // flops of their own rather than from a compare on the count.
  logic                 empty_q;  // count is 0
  logic                 single_q;  // count is 1

  // HEAD VIEW
  // The heads are the stored windows in order, then the windows arriving in
  // this cycle.
  entry_t               stored_first;
  entry_t               stored_second;
  take_t                push_count;
  take_t                pop_count;
  take_t                pop_stored;
  take_t                pop_arrived;

  assign stored_first = entry_q[read];
  assign stored_second = entry_q[read+index_t'(1)];
  assign push_count = push_i[1] ? take_t'(2) : take_t'(push_i[0]);
  assign pop_count = pop_i[1] ? take_t'(2) : take_t'(pop_i[0]);

  always_comb begin
    if (empty_q) begin
      head_valid_o = push_i;
      head_o = push_entry_i;
    end else if (single_q) begin
      head_valid_o = {push_i[0], 1'b1};
      head_o = {push_entry_i[0], stored_first};
    end else begin
      head_valid_o = '1;
      head_o = {stored_second, stored_first};
    end
  end

  // Windows that arrive and leave in the same cycle are never stored.
  always_comb begin
    if (empty_q) begin
      pop_stored = '0;
    end else if (single_q) begin
      pop_stored = take_t'(pop_i[0]);
    end else begin
      pop_stored = pop_count;
    end
    pop_arrived = pop_count - pop_stored;
  end

  // STORE
  logic   [WIDTH-1:0] store;
  entry_t [WIDTH-1:0] store_entry;
  take_t              store_count;

  always_comb begin
    store_count = push_count - pop_arrived;
    store = '0;
    store_entry = push_entry_i;
    if (pop_arrived == take_t'(1)) begin
      store_entry[0] = push_entry_i[1];
    end
    for (int unsigned i = 0; i < WIDTH; i++) begin
      store[i] = !flush_i && store_count > take_t'(i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (store[i]) begin
        entry_q[write+index_t'(i)] <= store_entry[i];
      end
    end
  end

  // POINTERS
  tk_aligner_ring #(
      .DEPTH   (DEPTH),
      .STEP_MAX(WIDTH)
  ) u_ring (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .add_i   (store_count),
      .remove_i(pop_stored),
      .read_o  (read),
      .write_o (write),
      .count_o (count)
  );

  // FLAG UPDATE
  // The pops come at the end of stage P, so the next flags are found for
  // every pop count from the count and the pushes, and the pops only pick
  // one. The count after a cycle is the count plus pushes less pops.
  logic [COUNT_W:0] occupancy;
  logic [  WIDTH:0] empty_after;
  logic [  WIDTH:0] single_after;
  logic             empty_d;
  logic             single_d;

  assign occupancy = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(push_count);

  for (genvar p = 0; p <= WIDTH; p++) begin : g_after
    assign empty_after[p]  = occupancy == (COUNT_W + 1)'(p);
    assign single_after[p] = occupancy == (COUNT_W + 1)'(p + 1);
  end

  always_comb begin
    empty_d  = empty_after[pop_count];
    single_d = single_after[pop_count];
    if (flush_i) begin
      empty_d  = 1'b1;
      single_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q  <= 1'b1;
      single_q <= 1'b0;
    end else begin
      empty_q  <= empty_d;
      single_q <= single_d;
    end
  end

  assign count_o = count;

  // ASSERTIONS
  `TK_ASSERT(fetch_buffer_no_overflow,
             !flush_i |-> count + COUNT_W'(store_count) <= COUNT_W'(DEPTH))
  `TK_ASSERT(fetch_buffer_pop_valid, (pop_i & ~head_valid_o) == '0)
  `TK_ASSERT(fetch_buffer_pop_in_order, pop_i[1] |-> pop_i[0])
  `TK_ASSERT(fetch_buffer_push_in_order, push_i[1] |-> push_i[0])
  `TK_ASSERT(fetch_buffer_empty_copy, empty_q == (count == '0))
  `TK_ASSERT(fetch_buffer_single_copy, single_q == (count == COUNT_W'(1)))

endmodule
