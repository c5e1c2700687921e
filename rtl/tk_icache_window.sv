// Instruction cache window output register toward the aligner.
`include "tk_assert.svh"

module tk_icache_window
  import tk_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // FILL FORWARD
    input logic    [FETCH_WIDTH-1:0]                  forward_valid_i,
    input fetch_t  [FETCH_WIDTH-1:0]                  forward_fetch_i,
    input logic    [FETCH_WIDTH-1:0][WINDOW_BITS-1:0] forward_data_i,
    input logic                                       forward_error_i,  // the older block faults
    input ic_ptr_t                                    forward_ptr_i,

    // I2 DELIVERY
    input logic                                       pass_i,   // slot 0 faulted in translation
    input logic    [FETCH_WIDTH-1:0]                  hit_i,
    input fetch_t  [FETCH_WIDTH-1:0]                  fetch_i,
    input logic    [FETCH_WIDTH-1:0][WINDOW_BITS-1:0] data_i,
    input ic_ptr_t [FETCH_WIDTH-1:0]                  ptr_i,

    output logic    [FETCH_WIDTH-1:0] window_valid_o,
    output window_t [FETCH_WIDTH-1:0] window_o
);

  localparam int unsigned LANES = FETCH_WIDTH;

  // Windows leave one cycle after I2 or with the last fill beat, oldest in
  // slot 0. A window's previous pointer names the line of the window before
  // it, which for slot 1 is slot 0 of the same cycle.
  logic [LANES-1:0] window_valid_q;
  window_t [LANES-1:0] window_q;
  window_t [LANES-1:0] window_d;
  logic [LANES-1:0] window_valid_d;
  logic last_valid_q;  // a good window since the last flush
  pa_line_t last_line_q;
  ic_ptr_t last_ptr_q;
  logic [LANES-1:0] before_valid;
  pa_line_t [LANES-1:0] before_line;
  ic_ptr_t [LANES-1:0] before_ptr;
  pa_line_t [LANES-1:0] window_line;

  // SOURCES
  always_comb begin
    window_d = window_q;
    window_valid_d = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (|forward_valid_i) begin
        window_valid_d[lane] = forward_valid_i[lane];
        window_d[lane].fetch = forward_fetch_i[lane];
        window_d[lane].data  = forward_data_i[lane];
        window_d[lane].fault = (lane == 0 && forward_error_i) ? FAULT_ACCESS : FAULT_NONE;
        window_d[lane].ptr   = forward_ptr_i;
      end else if (pass_i) begin
        window_valid_d[lane] = lane == 0;
        window_d[lane].fetch = fetch_i[lane];
        window_d[lane].data  = '0;
        window_d[lane].fault = fetch_i[lane].fault;
        window_d[lane].ptr   = '0;
      end else begin
        window_valid_d[lane] = hit_i[lane];
        window_d[lane].fetch = fetch_i[lane];
        window_d[lane].data  = data_i[lane];
        window_d[lane].fault = FAULT_NONE;
        window_d[lane].ptr   = ptr_i[lane];
      end
    end

    // Previous line
    before_valid[0] = last_valid_q;
    before_line[0]  = last_line_q;
    before_ptr[0]   = last_ptr_q;
    before_valid[1] = window_d[0].fault == FAULT_NONE;
    before_line[1]  = window_d[0].fetch.pa_window[PA_WINDOW_W-1:1];
    before_ptr[1]   = window_d[0].ptr;
    for (int lane = 0; lane < LANES; lane++) begin
      window_line[lane] = window_d[lane].fetch.pa_window[PA_WINDOW_W-1:1];
      window_d[lane].prev_valid = before_valid[lane] && window_d[lane].fault == FAULT_NONE &&
          before_line[lane] != window_line[lane];
      window_d[lane].prev_ptr = window_d[lane].prev_valid ? before_ptr[lane] : '0;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
      last_valid_q   <= 1'b0;
    end else begin
      window_valid_q <= window_valid_d;
      if (flush_i) begin
        last_valid_q <= 1'b0;
      end else if (window_valid_d[1]) begin
        last_valid_q <= window_d[1].fault == FAULT_NONE;
      end else if (window_valid_d[0]) begin
        last_valid_q <= window_d[0].fault == FAULT_NONE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (window_valid_d[lane]) begin
        window_q[lane] <= window_d[lane];
      end
    end
    if (window_valid_d[1]) begin
      last_line_q <= window_line[1];
      last_ptr_q  <= window_d[1].ptr;
    end else if (window_valid_d[0]) begin
      last_line_q <= window_line[0];
      last_ptr_q  <= window_d[0].ptr;
    end
  end

  assign window_valid_o = window_valid_q;
  assign window_o = window_q;

  // ASSERTIONS
  `TK_ASSERT(one_window_source, !(|forward_valid_i && (|hit_i || pass_i)))
  `TK_ASSERT(windows_contiguous, window_valid_o[1] |-> window_valid_o[0])
  `TK_ASSERT(windows_in_order,
             window_valid_o[1] |-> window_o[1].fetch.seq == window_o[0].fetch.seq + 1'b1)
  `TK_ASSERT_KNOWN(window_valid_known, window_valid_o)
  `TK_ASSERT_KNOWN(window_known, window_valid_o[0] ? window_o[0] : '0)
  `TK_ASSERT_KNOWN(window_second_known, window_valid_o[1] ? window_o[1] : '0)

endmodule
