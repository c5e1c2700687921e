// Aligner testbench top: builds each of the two windows from flat fields.
module tb_aligner
  import tk_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          flush_i,
    input  logic       [FETCH_WIDTH-1:0]                  window_valid_i,
    input  seq_t       [FETCH_WIDTH-1:0]                  seq_i,
    input  va_window_t [FETCH_WIDTH-1:0]                  va_window_i,
    input  halfword_t  [FETCH_WIDTH-1:0]                  start_hw_i,
    input  halfword_t  [FETCH_WIDTH-1:0]                  end_hw_i,
    input  logic       [FETCH_WIDTH-1:0]                  taken_i,
    input  logic       [FETCH_WIDTH-1:0]                  sequential_i,
    input  logic       [FETCH_WIDTH-1:0][BKPT_MASK_W-1:0] bkpt_mask_i,
    input  fault_e     [FETCH_WIDTH-1:0]                  fetch_fault_i,
    input  fault_e     [FETCH_WIDTH-1:0]                  window_fault_i,
    input  logic       [FETCH_WIDTH-1:0]                  legacy_only_i,
    input  logic       [FETCH_WIDTH-1:0]                  after_uoc_i,
    input  logic       [FETCH_WIDTH-1:0]                  uoc_carry_i,
    input  logic       [FETCH_WIDTH-1:0][           15:0] uoc_carry_bits_i,
    input  logic       [FETCH_WIDTH-1:0][WINDOW_BITS-1:0] data_i,
    output logic       [FETCH_WIDTH-1:0]                  window_credit_o,
    output logic       [            7:0]                  buffer_depth_o,
    output logic                                          mon_pair_written_o,
    output logic                                          mon_pair_straddler_o,
    output logic       [ALIGN_WIDTH-1:0]                  slot_valid_o,
    output slot_t      [ALIGN_WIDTH-1:0]                  slot_o,
    input  logic                                          slot_ready_i
);

  // The C++ side unpacks slot_t by bit position, so its width is pinned here
  localparam int unsigned SLOT_BITS = 87;
  if ($bits(slot_t) != SLOT_BITS) begin : g_slot_layout
    $error("slot_t is %0d bits, the testbench expects %0d", $bits(slot_t), SLOT_BITS);
  end

  if (FETCH_WIDTH != 2) begin : g_fetch_width
    $error("the testbench drives exactly two windows");
  end

  window_t [FETCH_WIDTH-1:0] window;

  always_comb begin
    for (int unsigned w = 0; w < FETCH_WIDTH; w++) begin
      window[w] = '0;
      window[w].fetch.seq = seq_i[w];
      window[w].fetch.va_window = va_window_i[w];
      window[w].fetch.pa_window = pa_window_t'(va_window_i[w]);
      window[w].fetch.start_hw = start_hw_i[w];
      window[w].fetch.end_hw = end_hw_i[w];
      window[w].fetch.taken = taken_i[w];
      window[w].fetch.sequential = sequential_i[w];
      window[w].fetch.bkpt_mask = bkpt_mask_i[w];
      window[w].fetch.fault = fetch_fault_i[w];
      window[w].fetch.legacy_only = legacy_only_i[w];
      window[w].fetch.after_uoc = after_uoc_i[w];
      window[w].fetch.uoc_carry = uoc_carry_i[w];
      window[w].fetch.uoc_carry_bits = uoc_carry_bits_i[w];
      window[w].data = data_i[w];
      window[w].fault = window_fault_i[w];
    end
  end

  assign buffer_depth_o = 8'(FETCH_BUF_DEPTH);

  // Stage P writes both windows in one cycle, and the second carries the
  // first window's dangling halfword
  assign mon_pair_written_o = &u_aligner.write;
  assign mon_pair_straddler_o = mon_pair_written_o && u_aligner.second_carry &&
      !u_aligner.head[1].after_uoc && u_aligner.head[1].sequential;

  tk_aligner u_aligner (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .window_valid_i (window_valid_i),
      .window_i       (window),
      .window_credit_o(window_credit_o),
      .slot_valid_o   (slot_valid_o),
      .slot_o         (slot_o),
      .slot_ready_i   (slot_ready_i)
  );

endmodule
