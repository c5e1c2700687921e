// Micro-op cache: tags, data banks and packer, build buffer and reuse filter.
`include "tk_assert.svh"

module tk_uop_cache
  import tk_pkg::*;
#(
    parameter int unsigned SETS = UC_SETS,
    parameter int unsigned WAYS = UC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic redirect_i,
    input logic data_clk_en_i, // clock enable of the data banks from the path controller

    // CONFIGURATION
    input logic        uoc_en_i,
    input logic        filter_en_i,
    input logic [15:0] filter_interval_i,

    // U1 LOOKUP
    input  logic    [1:0] lookup_valid_i,
    input  uc_key_t [1:0] lookup_key_i,
    input  logic          lookup_carry_i,
    input  logic          lookup_taken_i,
    output logic    [1:0] lookup_hit_o,
    output uc_hit_t [1:0] lookup_info_o,

    // READ REQUESTS
    input  logic     [1:0] read_valid_i,
    input  uc_read_t [1:0] read_i,
    output logic           read_ready_o,

    // LEGACY BLOCKS
    input logic   [1:0] legacy_valid_i,
    input fetch_t [1:0] legacy_i,
    input logic   [1:0] legacy_stale_i,

    // BLOCKS TAKEN BY STAGE P
    input logic [FETCH_WIDTH-1:0] taken_valid_i,
    input seq_t [FETCH_WIDTH-1:0] taken_seq_i,
    input logic [FETCH_WIDTH-1:0] taken_carry_i,  // carry-in found by P

    // WINDOWS LEAVING THE INSTRUCTION CACHE
    input logic    [FETCH_WIDTH-1:0] window_valid_i,
    input window_t [FETCH_WIDTH-1:0] window_i,

    // LEGACY MICRO-OPS ACCEPTED BY THE QUEUE
    input logic [DECODE_WIDTH-1:0] build_valid_i,
    input uop_t [DECODE_WIDTH-1:0] build_uop_i,
    input logic [  DONE_WIDTH-1:0] build_done_valid_i,
    input seq_t [  DONE_WIDTH-1:0] build_done_seq_i,

    // PACKER GROUPS
    output logic                     pack_valid_o,
    output logic [DELIVER_WIDTH-1:0] pack_uop_valid_o,
    output uop_t [DELIVER_WIDTH-1:0] pack_uop_o,
    output logic [  PACK_DONE_W-1:0] pack_done_o,
    input  logic                     pack_ready_i,

    // BUILD WRITE SLOT
    output logic slot_req_o,
    input  logic slot_grant_i,

    // INVALIDATION
    input logic                 evict_valid_i,
    input logic  [IC_SET_W-1:0] evict_set_i,
    input logic  [ IC_WAYS-1:0] evict_ways_i,
    input logic                 fencei_i,
    input logic                 sfence_valid_i,
    input logic                 sfence_all_i,
    input asid_t                sfence_asid_i,
    input logic                 bkpt_write_i,

    // EVENTS
    output logic built_o,
    output logic aborted_o,
    output logic [1:0] lines_read_o,  // lines read for served blocks
    output logic [1:0] bank_reads_o,  // of those, lines read from a bank
    output logic [1:0] no_cut_o  // legacy blocks kept from the build by a longer entry
);

  // PINNED READS
  logic [UC_READ_DEPTH-1:0] pin_valid;
  uc_read_t [UC_READ_DEPTH-1:0] pin;

  // REUSE FILTER
  logic [1:0] filter_valid;
  asid_t [1:0] filter_asid;
  va_window_t [1:0] filter_window;
  halfword_t [1:0] filter_start;
  logic [1:0] filter_seen;

  // ALLOCATION
  logic alloc_valid;
  uc_key_t alloc_key;
  logic [SETS-1:0] alloc_set_select;
  logic alloc_carry_in;
  logic [UC_LINE_COUNT_W-1:0] alloc_lines;
  logic alloc_carry_out;
  logic [15:0] alloc_carry_bits;
  logic [HALFWORDS-1:0] alloc_cuts;
  halfword_t [UC_MAX_LINES-2:0] alloc_line_end;
  ic_ptr_t alloc_ptr;
  logic alloc_prev_valid;
  ic_ptr_t alloc_prev_ptr;
  logic alloc_ready;
  logic alloc_drop;
  logic alloc_ok;
  uc_way_t [UC_MAX_LINES-1:0] alloc_way;

  // CHECK AT STAGE P
  uc_key_t [FETCH_WIDTH-1:0] check_key;
  logic [FETCH_WIDTH-1:0] check_carry;
  logic [FETCH_WIDTH-1:0] check_serve;
  logic [FETCH_WIDTH-1:0] check_no_cut;

  // TAG COMMIT
  logic commit;
  logic cancel;
  logic commit_ok;

  // LINE WRITES
  logic wr_valid;
  uc_set_t wr_set;
  uc_way_t wr_way;
  uc_line_t wr_line;
  logic wr_ready;

  // TAGS
  tk_uop_cache_tags #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_tags (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_key_i      (lookup_key_i),
      .lookup_carry_i    (lookup_carry_i),
      .lookup_taken_i    (lookup_taken_i),
      .lookup_hit_o      (lookup_hit_o),
      .lookup_info_o     (lookup_info_o),
      .check_key_i       (check_key),
      .check_carry_i     (check_carry),
      .check_serve_o     (check_serve),
      .check_no_cut_o    (check_no_cut),
      .pin_valid_i       (pin_valid),
      .pin_i             (pin),
      .read_valid_i      (read_valid_i),
      .read_i            (read_i),
      .alloc_valid_i     (alloc_valid),
      .alloc_key_i       (alloc_key),
      .alloc_set_select_i(alloc_set_select),
      .alloc_carry_in_i  (alloc_carry_in),
      .alloc_lines_i     (alloc_lines),
      .alloc_carry_out_i (alloc_carry_out),
      .alloc_carry_bits_i(alloc_carry_bits),
      .alloc_cuts_i      (alloc_cuts),
      .alloc_line_end_i  (alloc_line_end),
      .alloc_ptr_i       (alloc_ptr),
      .alloc_prev_valid_i(alloc_prev_valid),
      .alloc_prev_ptr_i  (alloc_prev_ptr),
      .alloc_ready_o     (alloc_ready),
      .alloc_drop_o      (alloc_drop),
      .alloc_ok_o        (alloc_ok),
      .alloc_way_o       (alloc_way),
      .commit_i          (commit),
      .cancel_i          (cancel),
      .commit_ok_o       (commit_ok),
      .evict_valid_i     (evict_valid_i),
      .evict_set_i       (evict_set_i),
      .evict_ways_i      (evict_ways_i),
      .fencei_i          (fencei_i),
      .sfence_valid_i    (sfence_valid_i),
      .sfence_all_i      (sfence_all_i),
      .sfence_asid_i     (sfence_asid_i)
  );

  // REUSE FILTER
  for (genvar k = 0; k < 2; k++) begin : g_filter
    assign filter_valid[k]  = legacy_valid_i[k] && !flush_i;
    assign filter_asid[k]   = legacy_i[k].asid;
    assign filter_window[k] = legacy_i[k].va_window;
    assign filter_start[k]  = legacy_i[k].start_hw;
  end

  tk_uop_cache_filter u_filter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .block_valid_i (filter_valid),
      .block_asid_i  (filter_asid),
      .block_window_i(filter_window),
      .block_start_i (filter_start),
      .block_seen_o  (filter_seen),
      .interval_i    (filter_interval_i)
  );

  // BUILD
  tk_uop_cache_build #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_build (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .redirect_i        (redirect_i),
      .uoc_en_i          (uoc_en_i),
      .filter_en_i       (filter_en_i),
      .legacy_valid_i    (legacy_valid_i),
      .legacy_i          (legacy_i),
      .legacy_stale_i    (legacy_stale_i),
      .filter_hit_i      (filter_seen),
      .window_valid_i    (window_valid_i),
      .window_i          (window_i),
      .taken_valid_i     (taken_valid_i),
      .taken_seq_i       (taken_seq_i),
      .taken_carry_i     (taken_carry_i),
      .check_key_o       (check_key),
      .check_carry_o     (check_carry),
      .check_serve_i     (check_serve),
      .check_no_cut_i    (check_no_cut),
      .build_valid_i     (build_valid_i),
      .build_uop_i       (build_uop_i),
      .build_done_valid_i(build_done_valid_i),
      .build_done_seq_i  (build_done_seq_i),
      .evict_valid_i     (evict_valid_i),
      .evict_set_i       (evict_set_i),
      .evict_ways_i      (evict_ways_i),
      .fencei_i          (fencei_i),
      .sfence_valid_i    (sfence_valid_i),
      .sfence_all_i      (sfence_all_i),
      .sfence_asid_i     (sfence_asid_i),
      .bkpt_write_i      (bkpt_write_i),
      .slot_req_o        (slot_req_o),
      .slot_grant_i      (slot_grant_i),
      .alloc_valid_o     (alloc_valid),
      .alloc_key_o       (alloc_key),
      .alloc_set_select_o(alloc_set_select),
      .alloc_carry_in_o  (alloc_carry_in),
      .alloc_lines_o     (alloc_lines),
      .alloc_carry_out_o (alloc_carry_out),
      .alloc_carry_bits_o(alloc_carry_bits),
      .alloc_cuts_o      (alloc_cuts),
      .alloc_line_end_o  (alloc_line_end),
      .alloc_ptr_o       (alloc_ptr),
      .alloc_prev_valid_o(alloc_prev_valid),
      .alloc_prev_ptr_o  (alloc_prev_ptr),
      .alloc_ready_i     (alloc_ready),
      .alloc_drop_i      (alloc_drop),
      .alloc_ok_i        (alloc_ok),
      .alloc_way_i       (alloc_way),
      .wr_valid_o        (wr_valid),
      .wr_set_o          (wr_set),
      .wr_way_o          (wr_way),
      .wr_line_o         (wr_line),
      .wr_ready_i        (wr_ready),
      .commit_o          (commit),
      .cancel_o          (cancel),
      .commit_ok_i       (commit_ok),
      .built_o           (built_o),
      .aborted_o         (aborted_o),
      .no_cut_o          (no_cut_o)
  );

  // DATA BANKS AND PACKER
  tk_uop_cache_data #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_data (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .fencei_i        (fencei_i),
      .clk_en_i        (data_clk_en_i),
      .req_valid_i     (read_valid_i),
      .req_i           (read_i),
      .req_ready_o     (read_ready_o),
      .pin_valid_o     (pin_valid),
      .pin_o           (pin),
      .wr_valid_i      (wr_valid),
      .wr_set_i        (wr_set),
      .wr_way_i        (wr_way),
      .wr_line_i       (wr_line),
      .wr_ready_o      (wr_ready),
      .lines_read_o    (lines_read_o),
      .bank_reads_o    (bank_reads_o),
      .pack_valid_o    (pack_valid_o),
      .pack_uop_valid_o(pack_uop_valid_o),
      .pack_uop_o      (pack_uop_o),
      .pack_done_o     (pack_done_o),
      .pack_ready_i    (pack_ready_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  `TK_ASSERT(ReadSecondNeedsFirst, read_valid_i[1] |-> read_valid_i[0])
  `TK_ASSERT(ReadOnlyWithRoom, read_valid_i[0] |-> read_ready_o)
  `TK_ASSERT(GrantWithoutBlocks, slot_grant_i |-> read_valid_i == '0 && legacy_valid_i == '0)
  `TK_ASSERT(LookupHitOnlyAsked, (lookup_hit_o & ~lookup_valid_i) == '0)
  `TK_ASSERT(BuiltAndAbortedApart, !(built_o && aborted_o))
  `TK_ASSERT_KNOWN(ReadReadyKnown, read_ready_o)
  `TK_ASSERT_KNOWN(SlotReqKnown, slot_req_o)
  `TK_ASSERT_KNOWN(LookupHitKnown, lookup_hit_o)

  `TK_COVER(CoverGrant, slot_grant_i && slot_req_o)
  `TK_COVER(CoverTwoHits, lookup_hit_o == 2'b11)
`endif

endmodule
