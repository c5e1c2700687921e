// Micro-op cache testbench top: pins the packed layouts the C++ side reads.
module tb_uop_cache
  import tk_pkg::*;
#(
    parameter int unsigned SETS = UC_SETS,
    parameter int unsigned WAYS = UC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic redirect_i,

    input logic        uoc_en_i,
    input logic        filter_en_i,
    input logic [15:0] filter_interval_i,

    input  logic    [1:0] lookup_valid_i,
    input  uc_key_t [1:0] lookup_key_i,
    input  logic          lookup_carry_i,
    input  logic          lookup_taken_i,
    output logic    [1:0] lookup_hit_o,
    output uc_hit_t [1:0] lookup_info_o,

    input  logic     [1:0] read_valid_i,
    input  uc_read_t [1:0] read_i,
    output logic           read_ready_o,

    input logic   [1:0] legacy_valid_i,
    input fetch_t [1:0] legacy_i,

    input logic    window_valid_i,
    input window_t window_i,

    input logic taken_valid_i,
    input seq_t taken_seq_i,
    input logic taken_carry_i,

    input logic [DECODE_WIDTH-1:0] build_valid_i,
    input uop_t [DECODE_WIDTH-1:0] build_uop_i,
    input logic [             1:0] build_done_valid_i,
    input seq_t [             1:0] build_done_seq_i,

    output logic                     pack_valid_o,
    output logic [DELIVER_WIDTH-1:0] pack_uop_valid_o,
    output uop_t [DELIVER_WIDTH-1:0] pack_uop_o,
    output logic [  PACK_DONE_W-1:0] pack_done_o,
    input  logic                     pack_ready_i,

    output logic slot_req_o,
    input  logic slot_grant_i,

    input logic                evict_valid_i,
    input logic [IC_SET_W-1:0] evict_set_i,
    input logic [ IC_WAYS-1:0] evict_ways_i,
    input logic                fencei_i,
    input logic                sfence_valid_i,
    input logic                sfence_all_i,
    input asid_t               sfence_asid_i,
    input logic                bkpt_write_i,

    output logic       built_o,
    output logic       aborted_o,
    output logic [1:0] lines_read_o,
    output logic [1:0] bank_reads_o,
    output logic [1:0] no_cut_o
);

  // LAYOUT PINS
  // The C++ side packs and unpacks these structs by bit position.
  localparam int unsigned UOP_BITS = 134;
  localparam int unsigned KEY_BITS = 60;
  localparam int unsigned HIT_BITS = 38;
  localparam int unsigned READ_BITS = 27;
  localparam int unsigned FETCH_BITS = 155;
  localparam int unsigned WINDOW_T_BITS = 434;

  if ($bits(uop_t) != UOP_BITS) begin : g_uop_layout
    $error("uop_t is %0d bits, the testbench expects %0d", $bits(uop_t), UOP_BITS);
  end
  if ($bits(uc_key_t) != KEY_BITS) begin : g_key_layout
    $error("uc_key_t is %0d bits, the testbench expects %0d", $bits(uc_key_t), KEY_BITS);
  end
  if ($bits(uc_hit_t) != HIT_BITS) begin : g_hit_layout
    $error("uc_hit_t is %0d bits, the testbench expects %0d", $bits(uc_hit_t), HIT_BITS);
  end
  if ($bits(uc_read_t) != READ_BITS) begin : g_read_layout
    $error("uc_read_t is %0d bits, the testbench expects %0d", $bits(uc_read_t), READ_BITS);
  end
  if ($bits(fetch_t) != FETCH_BITS) begin : g_fetch_layout
    $error("fetch_t is %0d bits, the testbench expects %0d", $bits(fetch_t), FETCH_BITS);
  end
  if ($bits(window_t) != WINDOW_T_BITS) begin : g_window_layout
    $error("window_t is %0d bits, the testbench expects %0d", $bits(window_t), WINDOW_T_BITS);
  end

  // WIDENED INPUTS
  // The testbench drives one window and two done reports per cycle, the
  // first slots of the wider ports.
  logic    [FETCH_WIDTH-1:0] window_valid;
  window_t [FETCH_WIDTH-1:0] window;
  logic    [ DONE_WIDTH-1:0] build_done_valid;
  seq_t    [ DONE_WIDTH-1:0] build_done_seq;
  logic    [FETCH_WIDTH-1:0] taken_valid;
  seq_t    [FETCH_WIDTH-1:0] taken_seq;
  logic    [FETCH_WIDTH-1:0] taken_carry;

  always_comb begin
    window_valid = '0;
    window = '0;
    window_valid[0] = window_valid_i;
    window[0] = window_i;
    build_done_valid = '0;
    build_done_seq = '0;
    build_done_valid[1:0] = build_done_valid_i;
    build_done_seq[1:0] = build_done_seq_i;
    taken_valid = '0;
    taken_seq = '0;
    taken_carry = '0;
    taken_valid[0] = taken_valid_i;
    taken_seq[0] = taken_seq_i;
    taken_carry[0] = taken_carry_i;
  end

  tk_uop_cache #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_uop_cache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .redirect_i        (redirect_i),
      .uoc_en_i          (uoc_en_i),
      .filter_en_i       (filter_en_i),
      .filter_interval_i (filter_interval_i),
      .data_clk_en_i     (1'b0),  // only queued reads and build writes clock the banks
      .lookup_valid_i    (lookup_valid_i),
      .lookup_key_i      (lookup_key_i),
      .lookup_carry_i    (lookup_carry_i),
      .lookup_taken_i    (lookup_taken_i),
      .lookup_hit_o      (lookup_hit_o),
      .lookup_info_o     (lookup_info_o),
      .read_valid_i      (read_valid_i),
      .read_i            (read_i),
      .read_ready_o      (read_ready_o),
      .legacy_valid_i    (legacy_valid_i),
      .legacy_i          (legacy_i),
      .legacy_stale_i    (2'b00),
      .window_valid_i    (window_valid),
      .window_i          (window),
      .taken_valid_i     (taken_valid),
      .taken_seq_i       (taken_seq),
      .taken_carry_i     (taken_carry),
      .build_valid_i     (build_valid_i),
      .build_uop_i       (build_uop_i),
      .build_done_valid_i(build_done_valid),
      .build_done_seq_i  (build_done_seq),
      .pack_valid_o      (pack_valid_o),
      .pack_uop_valid_o  (pack_uop_valid_o),
      .pack_uop_o        (pack_uop_o),
      .pack_done_o       (pack_done_o),
      .pack_ready_i      (pack_ready_i),
      .slot_req_o        (slot_req_o),
      .slot_grant_i      (slot_grant_i),
      .evict_valid_i     (evict_valid_i),
      .evict_set_i       (evict_set_i),
      .evict_ways_i      (evict_ways_i),
      .fencei_i          (fencei_i),
      .sfence_valid_i    (sfence_valid_i),
      .sfence_all_i      (sfence_all_i),
      .sfence_asid_i     (sfence_asid_i),
      .bkpt_write_i      (bkpt_write_i),
      .built_o           (built_o),
      .aborted_o         (aborted_o),
      .lines_read_o      (lines_read_o),
      .bank_reads_o      (bank_reads_o),
      .no_cut_o          (no_cut_o)
  );

endmodule
