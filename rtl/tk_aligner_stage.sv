// Stage register of the aligner: two marked windows held between the boundary search and the queue write.
module tk_aligner_stage #(
    parameter type entry_t = logic,
    parameter int unsigned WIDTH = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // LOAD FROM STAGE P
    input  logic   [WIDTH-1:0] load_i,
    input  entry_t [WIDTH-1:0] load_entry_i,
    output logic   [WIDTH-1:0] room_o,        // room_o[i] is room for i + 1 windows

    // WRITE INTO THE INSTRUCTION QUEUE
    output logic   [WIDTH-1:0] valid_o,
    output entry_t [WIDTH-1:0] entry_o,
    input  logic   [WIDTH-1:0] write_i
);

  `include "tk_assert.svh"

  localparam int unsigned HELD_W = $clog2(WIDTH + 1);

  typedef logic [HELD_W-1:0] held_t;

  if (WIDTH != 2) begin : g_width_check
    $error("the stage register holds exactly two windows");
  end

  logic   [WIDTH-1:0] valid_q;
  entry_t [WIDTH-1:0] entry_q;

  // WINDOWS KEPT
  // The queue writes from slot 0, so a window left behind a written one moves
  // down to slot 0, and new windows fill the slots above the kept ones.
  logic               shift;
  held_t              kept;

  assign shift = write_i[0] && !write_i[1] && valid_q[1];

  always_comb begin
    if (write_i[1] || (write_i[0] && !valid_q[1])) begin
      kept = '0;
    end else if (write_i[0] || !valid_q[1]) begin
      kept = held_t'(valid_q[0]);
    end else begin
      kept = held_t'(2);
    end
  end

  assign room_o[0] = kept < held_t'(2);
  assign room_o[1] = kept == '0;

  // SLOTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (kept == '0) begin
      valid_q <= load_i;
    end else if (kept == held_t'(1)) begin
      valid_q <= {load_i[0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      entry_q[0] <= entry_q[1];
    end else if (kept == '0 && load_i[0]) begin
      entry_q[0] <= load_entry_i[0];
    end
    if (kept == '0 && load_i[1]) begin
      entry_q[1] <= load_entry_i[1];
    end else if (kept == held_t'(1) && load_i[0]) begin
      entry_q[1] <= load_entry_i[0];
    end
  end

  assign valid_o = valid_q;
  assign entry_o = entry_q;

  // ASSERTIONS
  `TK_ASSERT(stage_valid_in_order, valid_q[1] |-> valid_q[0])
  `TK_ASSERT(stage_write_held, (write_i & ~valid_q) == '0)
  `TK_ASSERT(stage_write_in_order, write_i[1] |-> write_i[0])
  `TK_ASSERT(stage_load_in_order, load_i[1] |-> load_i[0])
  `TK_ASSERT(stage_load_fits, (load_i & ~room_o) == '0)
  `TK_COVER(stage_cover_shift, shift && load_i[0])
  `TK_COVER(stage_cover_both_loaded, load_i == '1)

endmodule
