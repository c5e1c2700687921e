// Proof harness of the micro-op queue: colored specimens leave in write order, once, within a bound.
module fv_queue
  import tk_pkg::*;
#(
    parameter int unsigned UQ_ENTRIES = 12,
    parameter int unsigned BOUND = 5  // cycles from the write to rename for the fair task
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     redirect_i,
    input logic                     resync_i,
    input logic [DELIVER_WIDTH-1:0] wr_valid_i,
    input uop_t [DELIVER_WIDTH-1:0] wr_uop_i,
    input logic                     uop_ready_i
);

  localparam int unsigned AGE_W = $clog2(BOUND + 2);

  typedef logic [1:0] color_t;
  typedef logic [DELIVER_WIDTH-1:0] slots_t;

  localparam color_t COLOR_NONE = 2'd0;
  localparam color_t COLOR_FIRST = 2'd1;
  localparam color_t COLOR_SECOND = 2'd2;

  function automatic color_t color(input uop_t uop);
    return uop.imm[1:0];
  endfunction

  function automatic logic at_most_one(input slots_t bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic slots_t below(input slots_t bits, input int unsigned k);
    return bits & ((slots_t'(1) << k) - 1'b1);
  endfunction

  // DESIGN
  logic flush;
  logic wr_ready;
  logic [DELIVER_WIDTH-1:0] uop_valid;
  uop_t [DELIVER_WIDTH-1:0] uop;
  logic deliver_valid;
  deliver_t deliver;
  logic [2:0] deliver_uoc;
  logic [2:0] deliver_legacy;
  logic [6:0] deliver_insts;

  assign flush = redirect_i || resync_i;

  tk_uop_queue #(
      .ENTRIES(UQ_ENTRIES)
  ) u_uop_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .resync_i        (resync_i),
      .wr_valid_i      (wr_valid_i),
      .wr_uop_i        (wr_uop_i),
      .wr_ready_o      (wr_ready),
      .uop_valid_o     (uop_valid),
      .uop_o           (uop),
      .uop_ready_i     (uop_ready_i),
      .deliver_valid_o (deliver_valid),
      .deliver_o       (deliver),
      .deliver_uoc_o   (deliver_uoc),
      .deliver_legacy_o(deliver_legacy),
      .deliver_insts_o (deliver_insts)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // WRITES
  // Contiguous from slot 0, and each specimen written once between flushes,
  // the first no later than the second.
  slots_t write_first;
  slots_t write_second;
  slots_t taken_first;
  slots_t taken_second;
  logic take;
  logic first_written_q;
  logic second_written_q;
  logic first_taken_q;
  logic second_taken_q;
  logic [AGE_W-1:0] age_q;  // cycles since the first specimen was written

  assign take = uop_ready_i && !flush && uop_valid[0];

  always_comb begin
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      write_first[k] = wr_valid_i[k] && wr_ready && color(wr_uop_i[k]) == COLOR_FIRST;
      write_second[k] = wr_valid_i[k] && wr_ready && color(wr_uop_i[k]) == COLOR_SECOND;
      taken_first[k] = take && uop_valid[k] && color(uop[k]) == COLOR_FIRST;
      taken_second[k] = take && uop_valid[k] && color(uop[k]) == COLOR_SECOND;
    end
  end

  always_comb begin
    assume ((wr_valid_i & (wr_valid_i + 1'b1)) == '0);
    assume (rst_ni || wr_valid_i == '0);
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      assume (color(wr_uop_i[k]) != 2'd3);
      if (wr_valid_i[k] && color(wr_uop_i[k]) == COLOR_SECOND) begin
        assume (first_written_q || below(write_first, k) != '0);
      end
    end
    assume (at_most_one(write_first) && !(first_written_q && write_first != '0));
    assume (at_most_one(write_second) && !(second_written_q && write_second != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_written_q <= 1'b0;
      second_written_q <= 1'b0;
      first_taken_q <= 1'b0;
      second_taken_q <= 1'b0;
      age_q <= '0;
    end else if (flush) begin
      first_written_q <= 1'b0;
      second_written_q <= 1'b0;
      first_taken_q <= 1'b0;
      second_taken_q <= 1'b0;
      age_q <= '0;
    end else begin
      if (write_first != '0) begin
        first_written_q <= 1'b1;
      end
      if (write_second != '0) begin
        second_written_q <= 1'b1;
      end
      if (taken_first != '0) begin
        first_taken_q <= 1'b1;
      end
      if (taken_second != '0) begin
        second_taken_q <= 1'b1;
      end
      if ((first_written_q || write_first != '0) && !first_taken_q && taken_first == '0 &&
          age_q <= AGE_W'(BOUND)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

`ifdef FV_FAIR
  // FAIRNESS
  // Rename is ready in every cycle.
  always_comb begin
    assume (uop_ready_i);
  end
`endif

  // HELPER INVARIANTS
  // The queue's own bookkeeping and where the specimens sit, stated on its
  // registers so that induction closes. Offsets count from the head.
  localparam int unsigned INDEX_W = $clog2(UQ_ENTRIES);
  localparam int unsigned OCC_W = $clog2(UQ_ENTRIES + 1);

  typedef logic [INDEX_W-1:0] index_t;

  index_t head_index;
  index_t tail_index;
  logic [UQ_ENTRIES-1:0] in_region;
  logic [UQ_ENTRIES-1:0] holds_first;
  logic [UQ_ENTRIES-1:0] holds_second;
  logic [UQ_ENTRIES-1:0][OCC_W-1:0] offset;
  logic pointers_ok;
  logic window_ok;
  logic first_ok;
  logic second_ok;
  logic order_ok;
  logic age_ok;

  function automatic index_t index_of(input logic [UQ_ENTRIES-1:0] onehot);
    index_t index;
    index = '0;
    for (int unsigned e = 0; e < UQ_ENTRIES; e++) begin
      if (onehot[e]) begin
        index = index_t'(e);
      end
    end
    return index;
  endfunction

  function automatic logic one_hot(input logic [UQ_ENTRIES-1:0] bits);
    return bits != '0 && (bits & (bits - 1'b1)) == '0;
  endfunction

  always_comb begin
    logic [OCC_W-1:0] occupancy;
    occupancy = u_uop_queue.occupancy_q;
    head_index = index_of(u_uop_queue.head_q);
    tail_index = index_of(u_uop_queue.tail_q);
    pointers_ok = one_hot(u_uop_queue.head_q) && one_hot(u_uop_queue.tail_q) &&
        occupancy <= OCC_W'(UQ_ENTRIES) &&
        OCC_W'((tail_index + UQ_ENTRIES - head_index) % UQ_ENTRIES) ==
        OCC_W'(occupancy % UQ_ENTRIES) &&
        u_uop_queue.space_q == (occupancy <= OCC_W'(UQ_ENTRIES - DELIVER_WIDTH));
    window_ok = 1'b1;
    for (int unsigned slot = 0; slot < DELIVER_WIDTH; slot++) begin
      pointers_ok = pointers_ok && u_uop_queue.present_q[slot] == (occupancy > OCC_W'(slot));
    end
    for (int unsigned e = 0; e < UQ_ENTRIES; e++) begin
      offset[e] = OCC_W'((e + UQ_ENTRIES - head_index) % UQ_ENTRIES);
      in_region[e] = offset[e] < occupancy;
      holds_first[e] = in_region[e] && color(u_uop_queue.entry_q[e]) == COLOR_FIRST;
      holds_second[e] = in_region[e] && color(u_uop_queue.entry_q[e]) == COLOR_SECOND;
      if (in_region[e] && offset[e] < OCC_W'(DELIVER_WIDTH)) begin
        window_ok = window_ok &&
            color(u_uop_queue.window_q[offset[e]]) == color(u_uop_queue.entry_q[e]);
      end
    end
    first_ok = (first_written_q && !first_taken_q) ? one_hot(holds_first) : holds_first == '0;
    second_ok = (second_written_q && !second_taken_q) ? one_hot(holds_second) :
        holds_second == '0;
    first_ok = first_ok && (first_written_q || !first_taken_q);
    second_ok = second_ok && (second_written_q || !second_taken_q);
    order_ok = first_written_q || !second_written_q;
    age_ok = 1'b1;
    for (int unsigned e = 0; e < UQ_ENTRIES; e++) begin
      if (holds_second[e] && !first_taken_q) begin
        logic ahead;
        ahead = 1'b0;
        for (int unsigned f = 0; f < UQ_ENTRIES; f++) begin
          ahead = ahead || (holds_first[f] && offset[f] < offset[e]);
        end
        order_ok = order_ok && ahead;
      end
      if (holds_first[e]) begin
        age_ok = age_ok && (age_q <= AGE_W'(1) ||
                            (age_q == AGE_W'(2) && offset[e] < OCC_W'(DELIVER_WIDTH)));
      end
    end
    if (first_written_q && !first_taken_q) begin
      age_ok = age_ok && age_q != '0;
    end
    if (!first_written_q) begin
      age_ok = age_ok && age_q == '0;
    end
  end

  // PROPERTIES
  logic [DELIVER_WIDTH-1:0] first_before;

  always_comb begin
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      first_before[k] = below(taken_first, k) != '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      queue_pointers_a : assert (pointers_ok);
      queue_window_a : assert (window_ok);
      queue_first_held_a : assert (first_ok);
      queue_second_held_a : assert (second_ok);
      queue_order_held_a : assert (order_ok);
`ifndef FV_FAIR
      queue_order_a : assert ((taken_second & ~first_before) == '0 || first_taken_q);
      queue_once_a :
      assert (at_most_one(taken_first) && at_most_one(taken_second) &&
              !(first_taken_q && taken_first != '0) && !(second_taken_q && taken_second != '0));
      queue_written_a :
      assert ((taken_first == '0 || first_written_q) && (taken_second == '0 || second_written_q));
`else
      queue_age_a : assert (age_ok);
      queue_bound_a : assert (age_q < AGE_W'(BOUND) || first_taken_q);
`endif
    end
  end

endmodule
