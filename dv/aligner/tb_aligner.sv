// Aligner testbench top: builds each window from flat fields.
module tb_aligner
  import tk_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               flush_i,
  input  logic                               window_valid_i,
  input  seq_t                               seq_i,
  input  va_window_t                         va_window_i,
  input  halfword_t                          start_hw_i,
  input  halfword_t                          end_hw_i,
  input  logic                               taken_i,
  input  logic                               sequential_i,
  input  logic             [BKPT_MASK_W-1:0] bkpt_mask_i,
  input  fault_e                             fetch_fault_i,
  input  fault_e                             window_fault_i,
  input  logic                               legacy_only_i,
  input  logic                               after_uoc_i,
  input  logic                               uoc_carry_i,
  input  logic             [           15:0] uoc_carry_bits_i,
  input  logic             [WINDOW_BITS-1:0] data_i,
  output logic                               window_credit_o,
  output logic             [ALIGN_WIDTH-1:0] slot_valid_o,
  output slot_t            [ALIGN_WIDTH-1:0] slot_o,
  input  logic                               slot_ready_i
);

  // The C++ side unpacks slot_t by bit position, so its width is pinned here
  localparam int unsigned SLOT_BITS = 87;
  if ($bits(slot_t) != SLOT_BITS) begin : g_slot_layout
    $error("slot_t is %0d bits, the testbench expects %0d", $bits(slot_t), SLOT_BITS);
  end

  window_t window;

  always_comb begin
    window = '0;
    window.fetch.seq = seq_i;
    window.fetch.va_window = va_window_i;
    window.fetch.pa_window = pa_window_t'(va_window_i);
    window.fetch.start_hw = start_hw_i;
    window.fetch.end_hw = end_hw_i;
    window.fetch.taken = taken_i;
    window.fetch.sequential = sequential_i;
    window.fetch.bkpt_mask = bkpt_mask_i;
    window.fetch.fault = fetch_fault_i;
    window.fetch.legacy_only = legacy_only_i;
    window.fetch.after_uoc = after_uoc_i;
    window.fetch.uoc_carry = uoc_carry_i;
    window.fetch.uoc_carry_bits = uoc_carry_bits_i;
    window.data = data_i;
    window.fault = window_fault_i;
  end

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
