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

  typedef logic [$bits(entry_t)-1:0] entry_bits_t;

  entry_t      [  DEPTH-1:0] entry_q;
  index_t                    read;
  index_t                    write;
  logic        [COUNT_W-1:0] count;

  // HEAD SELECTS
  // The selects sit in front of the whole window, so they come from flops of
  // their own rather than from the pointer and the count: one-hot picks of
  // the stored entries, and the empty and one-entry flags for the bypass.
  logic                      empty_q;  // count is 0
  logic                      single_q;  // count is 1
  logic        [  DEPTH-1:0] first_pick_q;  // entry at read, when one is held
  logic        [  DEPTH-1:0] second_pick_q;  // entry after read, when two are held

  // HEAD VIEW
  // The heads are the stored windows in order, then the windows arriving in
  // this cycle.
  entry_bits_t [  WIDTH-1:0] head_bits;
  take_t                     push_count;
  take_t                     pop_count;

  assign push_count = push_i[1] ? take_t'(2) : take_t'(push_i[0]);
  assign pop_count  = pop_i[1] ? take_t'(2) : take_t'(pop_i[0]);

  always_comb begin
    head_valid_o = '1;
    if (empty_q) begin
      head_valid_o = push_i;
    end else if (single_q) begin
      head_valid_o[1] = push_i[0];
    end

    head_bits[0] = empty_q ? entry_bits_t'(push_entry_i[0]) : '0;
    head_bits[1] = '0;
    if (empty_q) begin
      head_bits[1] = entry_bits_t'(push_entry_i[1]);
    end else if (single_q) begin
      head_bits[1] = entry_bits_t'(push_entry_i[0]);
    end
    for (int unsigned k = 0; k < DEPTH; k++) begin
      if (first_pick_q[k]) begin
        head_bits[0] = head_bits[0] | entry_bits_t'(entry_q[k]);
      end
      if (second_pick_q[k]) begin
        head_bits[1] = head_bits[1] | entry_bits_t'(entry_q[k]);
      end
    end
  end

  for (genvar w = 0; w < WIDTH; w++) begin : g_head
    assign head_o[w] = entry_t'(head_bits[w]);
  end

  // STORE
  // Every arriving window is written behind the stored ones and counted, and
  // a window that P takes through the bypass in the same cycle is counted
  // out again by the pops. The write then waits on no pop, since the pops
  // follow stage W's write, and the credits keep both written slots free.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (push_i[i]) begin
        entry_q[write+index_t'(i)] <= push_entry_i[i];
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
      .add_i   (push_count),
      .remove_i(pop_count),
      .read_o  (read),
      .write_o (write),
      .count_o (count)
  );

  // NEXT SELECTS
  // The pops come at the end of stage P, so the next flags and picks are
  // found beforehand for every pop count from the pointer, the count and the
  // pushes, and the pops only choose one. After p pops the buffer holds the
  // count plus the pushes less p, from the read pointer plus p.
  logic [COUNT_W:0]            occupancy;
  logic [  WIDTH:0]            empty_after;
  logic [  WIDTH:0]            single_after;
  logic [  WIDTH:0][DEPTH-1:0] first_after;
  logic [  WIDTH:0][DEPTH-1:0] second_after;
  logic                        empty_d;
  logic                        single_d;
  logic [DEPTH-1:0]            first_pick_d;
  logic [DEPTH-1:0]            second_pick_d;

  assign occupancy = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(push_count);

  for (genvar p = 0; p <= WIDTH; p++) begin : g_after
    index_t next_read;

    assign next_read = read + index_t'(p);
    assign empty_after[p] = occupancy == (COUNT_W + 1)'(p);
    assign single_after[p] = occupancy == (COUNT_W + 1)'(p + 1);

    for (genvar k = 0; k < DEPTH; k++) begin : g_pick
      assign first_after[p][k] = !empty_after[p] && next_read == index_t'(k);
      assign second_after[p][k] = !empty_after[p] && !single_after[p] &&
          next_read + index_t'(1) == index_t'(k);
    end
  end

  always_comb begin
    empty_d = empty_after[0];
    single_d = single_after[0];
    first_pick_d = first_after[0];
    second_pick_d = second_after[0];
    for (int p = 1; p <= WIDTH; p++) begin
      if (pop_count == take_t'(p)) begin
        empty_d = empty_after[p];
        single_d = single_after[p];
        first_pick_d = first_after[p];
        second_pick_d = second_after[p];
      end
    end
    if (flush_i) begin
      empty_d = 1'b1;
      single_d = 1'b0;
      first_pick_d = '0;
      second_pick_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
      single_q <= 1'b0;
      first_pick_q <= '0;
      second_pick_q <= '0;
    end else begin
      empty_q <= empty_d;
      single_q <= single_d;
      first_pick_q <= first_pick_d;
      second_pick_q <= second_pick_d;
    end
  end

  assign count_o = count;

  // ASSERTIONS
  `TK_ASSERT(fetch_buffer_no_overflow, !flush_i |-> count + COUNT_W'(push_count) <= COUNT_W'(DEPTH))
  `TK_ASSERT(fetch_buffer_pop_valid, (pop_i & ~head_valid_o) == '0)
  `TK_ASSERT(fetch_buffer_pop_in_order, pop_i[1] |-> pop_i[0])
  `TK_ASSERT(fetch_buffer_push_in_order, push_i[1] |-> push_i[0])
  `TK_ASSERT(fetch_buffer_empty_copy, empty_q == (count == '0))
  `TK_ASSERT(fetch_buffer_single_copy, single_q == (count == COUNT_W'(1)))
  `TK_ASSERT(fetch_buffer_first_pick_copy, first_pick_q == (empty_q ? '0 : DEPTH'(1) << read))
  `TK_ASSERT(fetch_buffer_second_pick_copy,
             second_pick_q == (empty_q || single_q ? '0 : DEPTH'(1) << (read + index_t'(1))))

endmodule
