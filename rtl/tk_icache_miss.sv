// Instruction cache miss unit: L2 request, fill beats, install and forward.
`include "tk_assert.svh"

module tk_icache_miss
  import tk_pkg::*;
(
    input logic clk_i,
    // The assertions also sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // MISS START AT I2
    input logic start_i,
    input fetch_t start_fetch_i,
    input logic start_tag_parity_i,  // parity of the tag of start_fetch_i
    input logic start_second_i,  // the younger block of a pair in the same line
    input fetch_t start_second_fetch_i,
    input logic [IC_WAY_W-1:0] start_victim_i,
    output logic busy_o,
    output logic stall_o,  // the fetch stream waits on this miss
    output pa_line_t line_o,
    output logic tag_parity_o,
    output logic [IC_WAY_W-1:0] victim_o,

    // POISON
    input  logic     snoop_probe_i,   // snoop tag read this cycle
    input  pa_line_t snoop_line_i,
    output logic     snoop_poison_o,
    input  logic     fence_poison_i,

    // L2
    output logic                       l2_req_valid_o,
    input  logic                       l2_req_ready_i,
    output pa_line_t                   l2_req_line_o,
    input  logic                       l2_fill_valid_i,
    input  logic     [WINDOW_BITS-1:0] l2_fill_data_i,
    input  logic                       l2_fill_error_i,

    // ARRAY WRITES
    output logic                   write_valid_o,
    output logic                   write_tag_o,    // tag and valid go with the last row
    output logic                   write_row_o,
    output logic [WINDOW_BITS-1:0] write_data_o,
    input  logic                   write_grant_i,

    // FORWARD TO THE WAITING BLOCKS
    output logic   [FETCH_WIDTH-1:0]                  forward_valid_o,
    output fetch_t [FETCH_WIDTH-1:0]                  forward_fetch_o,
    output logic   [FETCH_WIDTH-1:0][WINDOW_BITS-1:0] forward_data_o,
    output logic                                      forward_error_o   // the older block faults
);

  localparam int unsigned BEATS = 2;

  // STATE
  logic busy_q;
  logic stall_q;  // set at the start, cleared by a flush
  logic waiting_q;  // the fetch has not had its window yet
  logic request_q;
  logic poison_q;
  logic error_q;
  logic [BEATS-1:0] beat_q;
  logic [BEATS-1:0] written_q;
  fetch_t fetch_q;
  logic tag_parity_q;
  logic second_q;
  fetch_t second_fetch_q;
  logic [IC_WAY_W-1:0] victim_q;
  logic [BEATS-1:0][WINDOW_BITS-1:0] buffer_q;

  pa_line_t line;
  assign line = fetch_q.pa_window[PA_WINDOW_W-1:1];

  // BEATS
  logic beat_valid;
  logic beat_index;
  logic last_beat;

  assign beat_valid = l2_fill_valid_i && busy_q && !request_q;
  assign beat_index = beat_q[0];
  assign last_beat  = beat_valid && beat_index;

  // POISON
  // A snoop poisons a miss to its line that is open at its tag read, or that
  // opens in the same cycle.
  pa_line_t start_line;
  logic poison;

  assign start_line = start_fetch_i.pa_window[PA_WINDOW_W-1:1];
  assign snoop_poison_o = snoop_probe_i &&
      ((busy_q && line == snoop_line_i) || (start_i && start_line == snoop_line_i));
  assign poison = snoop_poison_o || (fence_poison_i && busy_q);

  // INSTALL
  // Rows are written as their beats come in, the tag with the last row. A
  // failed or poisoned fill writes nothing more.
  logic drained;
  logic install;
  logic reissue;
  logic finish;

  assign drained = busy_q && (&beat_q);
  assign write_valid_o = busy_q && !error_q && !poison_q &&
      ((beat_q[0] && !written_q[0]) || (beat_q[1] && !written_q[1]));
  assign write_row_o = written_q[0];
  assign write_tag_o = write_row_o;
  assign write_data_o = buffer_q[write_row_o];
  assign install = write_grant_i && write_tag_o;

  assign reissue = drained && poison_q && waiting_q && !flush_i;
  assign finish = install || (drained && (error_q || poison_q) && !reissue);

  // FORWARD
  // The windows go out with the last beat, once both error flags are known.
  // After an error only the older block gets its fault window, because
  // nothing behind it is delivered.
  assign forward_error_o = error_q || l2_fill_error_i;
  assign forward_valid_o[0] = last_beat && waiting_q && !poison_q && !flush_i;
  assign forward_valid_o[1] = forward_valid_o[0] && second_q && !forward_error_o;
  assign forward_fetch_o[0] = fetch_q;
  assign forward_fetch_o[1] = second_fetch_q;
  assign forward_data_o[0] = fetch_q.pa_window[0] ? l2_fill_data_i : buffer_q[0];
  assign forward_data_o[1] = second_fetch_q.pa_window[0] ? l2_fill_data_i : buffer_q[0];

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      stall_q <= 1'b0;
      waiting_q <= 1'b0;
      request_q <= 1'b0;
      poison_q <= 1'b0;
      error_q <= 1'b0;
      beat_q <= '0;
      written_q <= '0;
      second_q <= 1'b0;
    end else begin
      if (start_i) begin
        second_q <= start_second_i;
        busy_q <= 1'b1;
        stall_q <= 1'b1;
        waiting_q <= 1'b1;
        request_q <= 1'b1;
        poison_q <= poison;
        error_q <= 1'b0;
        beat_q <= '0;
        written_q <= '0;
      end else begin
        if (l2_req_valid_o && l2_req_ready_i) begin
          request_q <= 1'b0;
        end

        if (beat_valid) begin
          beat_q[beat_index] <= 1'b1;
          error_q <= error_q || l2_fill_error_i;
        end

        if (write_grant_i) begin
          written_q[write_row_o] <= 1'b1;
        end

        if (poison) begin
          poison_q <= 1'b1;
        end

        if (forward_valid_o[0]) begin
          waiting_q <= 1'b0;
        end

        if (reissue) begin
          request_q <= 1'b1;
          poison_q <= 1'b0;
          error_q <= 1'b0;
          beat_q <= '0;
          written_q <= '0;
        end

        if (finish) begin
          busy_q <= 1'b0;
          stall_q <= 1'b0;
          waiting_q <= 1'b0;
        end

        if (flush_i) begin
          stall_q   <= 1'b0;
          waiting_q <= 1'b0;
        end
      end
    end
  end

  // REQUEST AND BUFFER
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      fetch_q <= start_fetch_i;
      tag_parity_q <= start_tag_parity_i;
      victim_q <= start_victim_i;
      second_fetch_q <= start_second_fetch_i;
    end
    if (beat_valid) begin
      buffer_q[beat_index] <= l2_fill_data_i;
    end
  end

  assign busy_o = busy_q;
  assign stall_o = busy_q && stall_q;
  assign line_o = line;
  assign tag_parity_o = tag_parity_q;
  assign victim_o = victim_q;
  assign l2_req_valid_o = request_q;
  assign l2_req_line_o = line;

  // ASSERTIONS
  `TK_ASSERT(one_miss_open, start_i |-> !busy_q)
  `TK_ASSERT(request_held, (l2_req_valid_o && !l2_req_ready_i) |=> l2_req_valid_o)
  `TK_ASSERT(request_stable, (l2_req_valid_o && !l2_req_ready_i) |=> $stable(l2_req_line_o))
  `TK_ASSERT(fill_for_open_request, l2_fill_valid_i |-> busy_q && !request_q && !drained)
  `TK_ASSERT(tag_after_rows, install |-> written_q[0] && !error_q && !poison_q && drained)
  `TK_ASSERT(no_poisoned_forward, forward_valid_o[0] |-> !poison_q)
  `TK_ASSERT(second_with_first, start_second_i |-> start_i)
  `TK_ASSERT(
      second_same_line,
      start_second_i |-> start_second_fetch_i.pa_window[PA_WINDOW_W-1:1] == start_line && start_second_fetch_i.seq == start_fetch_i.seq + 1'b1)
  `TK_ASSERT_KNOWN(request_known, l2_req_valid_o)
  `TK_ASSERT_KNOWN(request_line_known, l2_req_valid_o ? l2_req_line_o : '0)

endmodule
