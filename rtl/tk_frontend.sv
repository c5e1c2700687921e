// Instruction-delivery front end: fetch target queue to micro-op queue.
`include "tk_assert.svh"

module tk_frontend
  import tk_pkg::*;
#(
    parameter int unsigned FTQ_ENTRIES = FTQ_DEPTH,
    parameter int unsigned UQ_ENTRIES  = UQ_DEPTH,
    parameter int unsigned UC_SETS_P   = UC_SETS,
    parameter int unsigned UC_WAYS_P   = UC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,

`ifndef SYNTHESIS
    // MONITOR
    // Simulation only, so the testbench can time the wake from U1 to I1.
    output logic mon_legacy_send_o,    // U1 sends a block to the legacy path
    output seq_t mon_legacy_seq_o,
    output logic mon_legacy_switch_o,  // that block follows a block sent to the micro-op cache
    output logic mon_stream_hit_o,     // U1 sends a block to the micro-op cache
    output logic mon_fetch_o,          // the instruction cache takes a block into I1
    output seq_t mon_fetch_seq_o,
    output logic mon_fetch_pair_o,     // it takes the second block of a pair with it
    output logic mon_gated_o,
    output logic mon_forced_o,
    output logic mon_wdog_trip_o,
    output logic mon_uoc_data_en_o,    // the micro-op cache data banks are clocked
    output logic [FETCH_WIDTH-1:0] mon_window_valid_o,  // the instruction cache hands a window to the aligner
    output seq_t [FETCH_WIDTH-1:0] mon_window_seq_o,
    output pa_line_t [FETCH_WIDTH-1:0] mon_window_line_o,
    output logic mon_build_o,  // a micro-op cache entry becomes valid
    output seq_t mon_build_seq_o,  // the block it was built from
    output logic mon_evict_o,  // an eviction notice
    output logic [IC_SET_W-1:0] mon_evict_set_o,
`endif

    // PREDICTOR
    input  logic        [PRED_WIDTH-1:0] pred_valid_i,
    input  pred_block_t [PRED_WIDTH-1:0] pred_block_i,
    output logic                         pred_ready_o,
    output logic                         resync_valid_o,
    output va_t                          resync_pc_o,

    // ITLB
    output logic   itlb_req_valid_o,
    input  logic   itlb_req_ready_i,
    output vpn_t   itlb_req_vpn_o,
    output asid_t  itlb_req_asid_o,
    output logic   itlb_req_xlate_o,
    input  logic   itlb_resp_valid_i,
    input  ppn_t   itlb_resp_ppn_i,
    input  fault_e itlb_resp_fault_i,

    // L2
    output logic                       l2_req_valid_o,
    input  logic                       l2_req_ready_i,
    output pa_line_t                   l2_req_line_o,
    input  logic                       l2_fill_valid_i,
    input  logic     [WINDOW_BITS-1:0] l2_fill_data_i,
    input  logic                       l2_fill_error_i,
    input  logic                       l2_snoop_valid_i,
    output logic                       l2_snoop_ready_o,
    input  pa_line_t                   l2_snoop_line_i,
    output logic                       l2_snoop_ack_valid_o,
    input  logic                       l2_snoop_ack_ready_i,

    // RENAME
    output logic  [DELIVER_WIDTH-1:0] uop_valid_o,
    output uop_t  [DELIVER_WIDTH-1:0] uop_o,
    input  logic                      uop_ready_i,
    input  logic                      redirect_valid_i,
    input  va_t                       redirect_pc_i,
    input  asid_t                     redirect_asid_i,
    input  logic                      redirect_xlate_i,

    // MAINTENANCE
    input  logic  fencei_valid_i,
    output logic  fencei_ready_o,
    output logic  fencei_done_o,
    input  logic  sfence_valid_i,
    output logic  sfence_ready_o,
    input  logic  sfence_all_i,
    input  asid_t sfence_asid_i,
    output logic  sfence_done_o,

    // REGISTERS
    input  logic                  reg_req_valid_i,
    output logic                  reg_req_ready_o,
    input  logic                  reg_req_write_i,
    input  logic [REG_ADDR_W-1:0] reg_req_addr_i,
    input  logic [REG_DATA_W-1:0] reg_req_wdata_i,
    output logic                  reg_resp_valid_o,
    output logic [REG_DATA_W-1:0] reg_resp_rdata_o,
    output logic                  reg_resp_error_o
);


  // FLUSH AND RESYNC
  logic flush;
  logic resync_valid;
  logic resync_req;
  logic fencei_resync_req;
  logic bkpt_resync_req;
  logic wdog_resync_req;

  assign flush = redirect_valid_i | resync_valid;
  assign resync_req = fencei_resync_req | bkpt_resync_req | wdog_resync_req;
  assign resync_valid_o = resync_valid;

  // CONFIGURATION
  config_t config_q;
  bkpt_t [BKPT_COUNT-1:0] bkpt;
  logic bkpt_write;
  logic bkpt_resync_req_q;

  // FTQ TO U1
  logic [1:0] present_valid;
  fetch_t [1:0] present;
  logic [1:0] present_take;
  seq_t ftq_next_seq;

  // U1 TO MICRO-OP CACHE
  logic [1:0] lookup_valid;
  uc_key_t [1:0] lookup_key;
  logic lookup_carry;
  logic lookup_taken;
  logic [1:0] lookup_hit;
  uc_hit_t [1:0] lookup_info;
  logic [1:0] read_valid;
  uc_read_t [1:0] read;
  logic read_ready;
  logic [1:0] legacy_valid;
  fetch_t [1:0] legacy;
  logic [1:0] legacy_stale;

  // U1 TO INSTRUCTION CACHE
  logic [FETCH_WIDTH-1:0] fetch_valid;
  fetch_t [FETCH_WIDTH-1:0] fetch;
  logic [FETCH_WIDTH-1:0] fetch_take;

  // PACKER TO WRITE ORDER
  logic pack_valid;
  logic [DELIVER_WIDTH-1:0] pack_uop_valid;
  uop_t [DELIVER_WIDTH-1:0] pack_uop;
  logic [PACK_DONE_W-1:0] pack_done;
  logic pack_ready;

  // BUILD
  logic [DECODE_WIDTH-1:0] build_valid;
  logic [DONE_WIDTH-1:0] build_done_valid;
  logic slot_req;
  logic slot_grant;
  logic uoc_built;
  logic uoc_aborted;
  logic [1:0] uoc_lines;
  logic [1:0] uoc_bank_reads;
  logic [1:0] uoc_no_cut;

  // PATH STATUS
  logic stream_mode;
  logic [1:0] uoc_lookups;
  logic [1:0] uoc_hits;

  // INSTRUCTION CACHE TO ALIGNER
  logic [FETCH_WIDTH-1:0] window_valid;
  window_t [FETCH_WIDTH-1:0] window;
  logic [FETCH_WIDTH-1:0] window_credit;

  // ALIGNER TO DECODER
  logic [ALIGN_WIDTH-1:0] slot_valid;
  slot_t [ALIGN_WIDTH-1:0] slot;
  logic slot_ready;

  // DECODER TO QUEUE
  logic [DECODE_WIDTH-1:0] dec_valid;
  uop_t [DECODE_WIDTH-1:0] dec_uop;
  logic [DONE_WIDTH-1:0] dec_done_valid;
  seq_t [DONE_WIDTH-1:0] dec_done_seq;
  logic dec_ready;
  logic [DELIVER_WIDTH-1:0] wr_valid;
  uop_t [DELIVER_WIDTH-1:0] wr_uop;
  logic wr_ready;

  // DELIVERY
  logic deliver_valid;
  deliver_t deliver;
  logic [2:0] deliver_uoc;
  logic [2:0] deliver_legacy;
  logic [6:0] deliver_insts;

  // SNOOP CHECK
  logic snoop_check_valid;
  pa_line_t snoop_check_line;
  logic snoop_check_hit;

  // EVICTION NOTICES AND FENCE.I
  logic evict_valid;
  logic [IC_SET_W-1:0] evict_set;
  logic [IC_WAYS-1:0] evict_ways;
  logic fencei_flash;

  // STATUS AND EVENTS
  logic [1:0] ic_data_reads;
  logic parity_error;
  logic snoop_hit;
  errinfo_t errinfo;
  events_t events;
  status_t status;

  // SFENCE.VMA
  logic sfence_take;
  logic sfence_done_q;

  // GATING, WAKE AND WATCHDOG
  localparam int unsigned LEGACY_COUNT_W = $clog2(FTQ_ENTRIES + 1);
  localparam int unsigned SEND_COUNT_W = 2;  // blocks U1 sends to the legacy path, 0 to 2
  localparam int unsigned DONE_COUNT_W = $clog2(DONE_WIDTH + 1);

  typedef logic [LEGACY_COUNT_W-1:0] legacy_count_t;

  logic stream_hit;
  logic legacy_send;
  logic legacy_idle;
  legacy_count_t legacy_count_q;
  legacy_count_t legacy_count_d;
  logic [SEND_COUNT_W-1:0] legacy_sent;
  logic [DONE_COUNT_W-1:0] legacy_done;
  logic miss_open;
  logic fill_write;
  logic ftq_pending;
  logic ic_data_en;
  logic legacy_en;
  logic i1_allow;
  logic wake_first;
  logic gated;
  logic uoc_data_en;
  logic forced;
  logic force_legacy;
  logic wdog_trip;
  logic aligner_clk;
  logic decoder_clk;
  logic [FETCH_WIDTH-1:0] p_block_valid;
  seq_t [FETCH_WIDTH-1:0] p_block_seq;
  logic [FETCH_WIDTH-1:0] p_block_carry;
  logic [FETCH_WIDTH-1:0] p_block_taken;  // P's writes in a cycle its clock runs

  tk_ftq #(
      .ENTRIES(FTQ_ENTRIES)
  ) u_ftq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush),
      .pred_valid_i       (pred_valid_i),
      .pred_block_i       (pred_block_i),
      .pred_ready_o       (pred_ready_o),
      .redirect_valid_i   (redirect_valid_i),
      .redirect_pc_i      (redirect_pc_i),
      .redirect_asid_i    (redirect_asid_i),
      .redirect_xlate_i   (redirect_xlate_i),
      .resync_req_i       (resync_req),
      .resync_valid_o     (resync_valid),
      .resync_pc_o        (resync_pc_o),
      .itlb_req_valid_o   (itlb_req_valid_o),
      .itlb_req_ready_i   (itlb_req_ready_i),
      .itlb_req_vpn_o     (itlb_req_vpn_o),
      .itlb_req_asid_o    (itlb_req_asid_o),
      .itlb_req_xlate_o   (itlb_req_xlate_o),
      .itlb_resp_valid_i  (itlb_resp_valid_i),
      .itlb_resp_ppn_i    (itlb_resp_ppn_i),
      .itlb_resp_fault_i  (itlb_resp_fault_i),
      .sfence_i           (sfence_take),
      .bkpt_i             (bkpt),
      .present_valid_o    (present_valid),
      .present_o          (present),
      .present_take_i     (present_take),
      .next_seq_o         (ftq_next_seq),
      .deliver_valid_i    (deliver_valid),
      .deliver_i          (deliver),
      .pending_o          (ftq_pending),
      .snoop_check_valid_i(snoop_check_valid),
      .snoop_check_line_i (snoop_check_line),
      .snoop_check_hit_o  (snoop_check_hit)
  );

  tk_icache u_icache (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .fetch_valid_i       (fetch_valid),
      .fetch_i             (fetch),
      .fetch_take_o        (fetch_take),
      .wake_first_i        (wake_first),
      .data_clk_en_i       (ic_data_en),
      .window_valid_o      (window_valid),
      .window_o            (window),
      .window_credit_i     (window_credit),
      .l2_req_valid_o      (l2_req_valid_o),
      .l2_req_ready_i      (l2_req_ready_i),
      .l2_req_line_o       (l2_req_line_o),
      .l2_fill_valid_i     (l2_fill_valid_i),
      .l2_fill_data_i      (l2_fill_data_i),
      .l2_fill_error_i     (l2_fill_error_i),
      .l2_snoop_valid_i    (l2_snoop_valid_i),
      .l2_snoop_ready_o    (l2_snoop_ready_o),
      .l2_snoop_line_i     (l2_snoop_line_i),
      .l2_snoop_ack_valid_o(l2_snoop_ack_valid_o),
      .l2_snoop_ack_ready_i(l2_snoop_ack_ready_i),
      .snoop_check_valid_o (snoop_check_valid),
      .snoop_check_line_o  (snoop_check_line),
      .snoop_check_hit_i   (snoop_check_hit),
      .evict_valid_o       (evict_valid),
      .evict_set_o         (evict_set),
      .evict_ways_o        (evict_ways),
      .fencei_valid_i      (fencei_valid_i),
      .fencei_ready_o      (fencei_ready_o),
      .fencei_done_o       (fencei_done_o),
      .fencei_resync_req_o (fencei_resync_req),
      .fencei_flash_o      (fencei_flash),
      .resync_valid_i      (resync_valid),
      .ic_data_reads_o     (ic_data_reads),
      .parity_error_o      (parity_error),
      .snoop_hit_o         (snoop_hit),
      .errinfo_o           (errinfo),
      .miss_open_o         (miss_open),
      .fill_write_o        (fill_write)
  );

  // LEGACY CLOCK GATES
  tk_clock_gate u_aligner_gate (
      .clk_i    (clk_i),
      .en_i     (legacy_en),
      .test_en_i(1'b0),
      .clk_o    (aligner_clk)
  );

  tk_clock_gate u_decoder_gate (
      .clk_i    (clk_i),
      .en_i     (legacy_en),
      .test_en_i(1'b0),
      .clk_o    (decoder_clk)
  );

  tk_aligner u_aligner (
      .clk_i          (aligner_clk),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .window_valid_i (window_valid),
      .window_i       (window),
      .window_credit_o(window_credit),
      .block_valid_o  (p_block_valid),
      .block_seq_o    (p_block_seq),
      .block_carry_o  (p_block_carry),
      .slot_valid_o   (slot_valid),
      .slot_o         (slot),
      .slot_ready_i   (slot_ready)
  );

  assign p_block_taken = p_block_valid & {FETCH_WIDTH{legacy_en}};

  tk_decoder u_decoder (
      .clk_i       (decoder_clk),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .slot_valid_i(slot_valid),
      .slot_i      (slot),
      .slot_ready_o(slot_ready),
      .uop_valid_o (dec_valid),
      .uop_o       (dec_uop),
      .done_valid_o(dec_done_valid),
      .done_seq_o  (dec_done_seq),
      .uop_ready_i (dec_ready)
  );

  tk_path_ctrl #(
      .SETS(UC_SETS_P)
  ) u_path_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .uoc_en_i        (config_q.uoc_en),
      .force_legacy_i  (force_legacy),
      .legacy_single_i (forced),
      .present_valid_i (present_valid),
      .present_i       (present),
      .present_take_o  (present_take),
      .ftq_next_seq_i  (ftq_next_seq),
      .lookup_valid_o  (lookup_valid),
      .lookup_key_o    (lookup_key),
      .lookup_carry_o  (lookup_carry),
      .lookup_taken_o  (lookup_taken),
      .lookup_hit_i    (lookup_hit),
      .lookup_info_i   (lookup_info),
      .read_valid_o    (read_valid),
      .read_o          (read),
      .read_ready_i    (read_ready),
      .legacy_valid_o  (legacy_valid),
      .legacy_o        (legacy),
      .legacy_stale_o  (legacy_stale),
      .evict_valid_i   (evict_valid),
      .evict_set_i     (evict_set),
      .evict_ways_i    (evict_ways),
      .fencei_i        (fencei_flash),
      .sfence_valid_i  (sfence_take),
      .sfence_all_i    (sfence_all_i),
      .sfence_asid_i   (sfence_asid_i),
      .fetch_valid_o   (fetch_valid),
      .fetch_o         (fetch),
      .fetch_take_i    (fetch_take),
      .i1_allow_i      (i1_allow),
      .dec_valid_i     (dec_valid),
      .dec_uop_i       (dec_uop),
      .dec_done_valid_i(dec_done_valid),
      .dec_done_seq_i  (dec_done_seq),
      .dec_ready_o     (dec_ready),
      .pack_valid_i    (pack_valid),
      .pack_uop_valid_i(pack_uop_valid),
      .pack_uop_i      (pack_uop),
      .pack_done_i     (pack_done),
      .pack_ready_o    (pack_ready),
      .wr_valid_o      (wr_valid),
      .wr_uop_o        (wr_uop),
      .wr_ready_i      (wr_ready),
      .slot_req_i      (slot_req),
      .slot_grant_o    (slot_grant),
      .stream_mode_o   (stream_mode),
      .lookups_o       (uoc_lookups),
      .hits_o          (uoc_hits)
  );

  // BUILD INPUT
  // The build sees a decoder group only in the cycle the queue writes it.
  assign build_valid = dec_valid & {DECODE_WIDTH{dec_ready}};
  assign build_done_valid = dec_done_valid & {DONE_WIDTH{dec_ready}};

  // LEGACY BLOCKS IN FLIGHT
  // The decoder reports every block U1 sends to the legacy path done exactly
  // once, an empty or faulting block included, so the count is the number of
  // legacy blocks anywhere from the issue queue to the decoder. Blocks that the instruction cache or the
  // aligner drops after a fault are never reported, which keeps the count
  // above zero until the redirect that must follow. Nothing is sent or
  // reported in a flush cycle, and the flush empties the whole path.
  assign legacy_send = |legacy_valid;
  assign stream_hit = |read_valid;

  always_comb begin
    legacy_sent = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      legacy_sent = legacy_sent + SEND_COUNT_W'(legacy_valid[k]);
    end
    legacy_done = '0;
    for (int unsigned k = 0; k < DONE_WIDTH; k++) begin
      legacy_done = legacy_done + DONE_COUNT_W'(build_done_valid[k]);
    end
    legacy_count_d = legacy_count_q + legacy_count_t'(legacy_sent) - legacy_count_t'(legacy_done);
    if (flush) begin
      legacy_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legacy_count_q <= '0;
    end else begin
      legacy_count_q <= legacy_count_d;
    end
  end

  assign legacy_idle = legacy_count_q == '0;

  tk_path_power u_path_power (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .redirect_i    (redirect_valid_i),
      .resync_valid_i(resync_valid),
      .gate_en_i     (config_q.gate_en),
      .sleep_after_i (config_q.sleep_after),
      .wake_cycles_i (config_q.wake_cycles),
      .wdog_limit_i  (config_q.wdog_limit),
      .wdog_force_i  (config_q.wdog_force),
      .stream_hit_i  (stream_hit),
      .legacy_send_i (legacy_send),
      .legacy_idle_i (legacy_idle),
      .miss_open_i   (miss_open),
      .fill_write_i  (fill_write),
      .stream_mode_i (stream_mode),
      .uoc_allowed_i (config_q.uoc_en && !force_legacy),
      .ic_data_en_o  (ic_data_en),
      .legacy_en_o   (legacy_en),
      .i1_allow_o    (i1_allow),
      .wake_first_o  (wake_first),
      .gated_o       (gated),
      .uoc_data_en_o (uoc_data_en),
      .rename_ready_i(uop_ready_i),
      .ftq_pending_i (ftq_pending),
      .delivered_i   (deliver_valid),
      .wdog_resync_o (wdog_resync_req),
      .forced_o      (forced),
      .wdog_trip_o   (wdog_trip)
  );

  assign force_legacy = config_q.force_legacy | forced;

  tk_uop_cache #(
      .SETS(UC_SETS_P),
      .WAYS(UC_WAYS_P)
  ) u_uop_cache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .redirect_i        (redirect_valid_i),
      .data_clk_en_i     (uoc_data_en),
      .uoc_en_i          (config_q.uoc_en),
      .filter_en_i       (config_q.filter_en),
      .filter_interval_i (config_q.filter_interval),
      .lookup_valid_i    (lookup_valid),
      .lookup_key_i      (lookup_key),
      .lookup_carry_i    (lookup_carry),
      .lookup_taken_i    (lookup_taken),
      .lookup_hit_o      (lookup_hit),
      .lookup_info_o     (lookup_info),
      .read_valid_i      (read_valid),
      .read_i            (read),
      .read_ready_o      (read_ready),
      .legacy_valid_i    (legacy_valid),
      .legacy_i          (legacy),
      .legacy_stale_i    (legacy_stale),
      .window_valid_i    (window_valid),
      .window_i          (window),
      .taken_valid_i     (p_block_taken),
      .taken_seq_i       (p_block_seq),
      .taken_carry_i     (p_block_carry),
      .build_valid_i     (build_valid),
      .build_uop_i       (dec_uop),
      .build_done_valid_i(build_done_valid),
      .build_done_seq_i  (dec_done_seq),
      .pack_valid_o      (pack_valid),
      .pack_uop_valid_o  (pack_uop_valid),
      .pack_uop_o        (pack_uop),
      .pack_done_o       (pack_done),
      .pack_ready_i      (pack_ready),
      .slot_req_o        (slot_req),
      .slot_grant_i      (slot_grant),
      .evict_valid_i     (evict_valid),
      .evict_set_i       (evict_set),
      .evict_ways_i      (evict_ways),
      .fencei_i          (fencei_flash),
      .sfence_valid_i    (sfence_take),
      .sfence_all_i      (sfence_all_i),
      .sfence_asid_i     (sfence_asid_i),
      .bkpt_write_i      (bkpt_write),
      .built_o           (uoc_built),
      .aborted_o         (uoc_aborted),
      .lines_read_o      (uoc_lines),
      .bank_reads_o      (uoc_bank_reads),
      .no_cut_o          (uoc_no_cut)
  );

  tk_uop_queue #(
      .ENTRIES(UQ_ENTRIES)
  ) u_uop_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .resync_i        (resync_valid),
      .wr_valid_i      (wr_valid),
      .wr_uop_i        (wr_uop),
      .wr_ready_o      (wr_ready),
      .uop_valid_o     (uop_valid_o),
      .uop_o           (uop_o),
      .uop_ready_i     (uop_ready_i),
      .deliver_valid_o (deliver_valid),
      .deliver_o       (deliver),
      .deliver_uoc_o   (deliver_uoc),
      .deliver_legacy_o(deliver_legacy),
      .deliver_insts_o (deliver_insts)
  );

  // MAINTENANCE
  // sfence.vma takes one cycle, as the micro-op cache invalidates by ASID in
  // the cycle it is taken.
  assign sfence_ready_o = rst_ni;
  assign sfence_take = sfence_valid_i && sfence_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfence_done_q <= 1'b0;
    end else begin
      sfence_done_q <= sfence_take;
    end
  end

  // BREAKPOINT WRITES
  // The register block raises its resync request in the cycle after a
  // breakpoint write lands, so the rising edge marks the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkpt_resync_req_q <= 1'b0;
    end else begin
      bkpt_resync_req_q <= bkpt_resync_req;
    end
  end

  assign bkpt_write = bkpt_resync_req && !bkpt_resync_req_q;

  assign sfence_done_o = sfence_done_q;

  // EVENTS AND STATUS
  always_comb begin
    events = '0;
    events.uops_uoc = deliver_uoc;
    events.uops_legacy = deliver_legacy;
    events.insts = deliver_insts;
    events.ic_data_read = ic_data_reads;
    events.parity_error = parity_error;
    events.snoop_hit = snoop_hit;
    events.resync = resync_valid;
    events.uoc_lookups = uoc_lookups;
    events.uoc_hits = uoc_hits;
    events.uoc_build = uoc_built;
    events.uoc_abort = uoc_aborted;
    events.uoc_lines = uoc_lines;
    events.uoc_bank_reads = uoc_bank_reads;
    events.uoc_no_cut = uoc_no_cut;
    events.wdog_trip = wdog_trip;
    events.gated = gated;
  end

  always_comb begin
    status = '0;
    status.stream_mode = stream_mode;
    status.gated = gated;
    status.forced = forced;
  end

  tk_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (reg_req_valid_i),
      .req_ready_o      (reg_req_ready_o),
      .req_write_i      (reg_req_write_i),
      .req_addr_i       (reg_req_addr_i),
      .req_wdata_i      (reg_req_wdata_i),
      .resp_valid_o     (reg_resp_valid_o),
      .resp_rdata_o     (reg_resp_rdata_o),
      .resp_error_o     (reg_resp_error_o),
      .config_o         (config_q),
      .bkpt_o           (bkpt),
      .bkpt_resync_req_o(bkpt_resync_req),
      .resync_valid_i   (resync_valid),
      .status_i         (status),
      .errinfo_i        (errinfo),
      .events_i         (events)
  );

  // MONITOR
`ifndef SYNTHESIS
  assign mon_legacy_send_o   = legacy_send;
  assign mon_legacy_seq_o    = legacy[0].seq;
  assign mon_legacy_switch_o = legacy_send && (read_valid[0] || stream_mode);
  assign mon_stream_hit_o    = stream_hit;
  assign mon_fetch_o         = fetch_take[0];
  assign mon_fetch_seq_o     = fetch[0].seq;
  assign mon_fetch_pair_o    = fetch_take[1];
  assign mon_gated_o         = gated;
  assign mon_forced_o        = forced;
  assign mon_wdog_trip_o     = wdog_trip;
  assign mon_uoc_data_en_o   = u_uop_cache.u_data.bank_clk_en;
  assign mon_build_o         = uoc_built;
  assign mon_build_seq_o     = u_uop_cache.u_build.seq_q;
  assign mon_evict_o         = evict_valid;
  assign mon_evict_set_o     = evict_set;

  always_comb begin
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      mon_window_valid_o[k] = window_valid[k];
      mon_window_seq_o[k]   = window[k].fetch.seq;
      mon_window_line_o[k]  = pa_line_t'(window[k].fetch.pa_window >> 1);
    end
  end
`endif

  // ASSERTIONS
  `TK_ASSERT(uop_valid_contiguous_a, (uop_valid_o & (uop_valid_o + 1'b1)) == '0)
  `TK_ASSERT(legacy_count_bound_a, legacy_count_q <= legacy_count_t'(FTQ_ENTRIES))
  `TK_ASSERT(legacy_done_counted_a,
             legacy_count_t'(legacy_done) <= legacy_count_q + legacy_count_t'(legacy_sent))
  `TK_ASSERT(gated_legacy_empty_a, gated |-> legacy_idle && !(|slot_valid) && !(|dec_valid))
  `TK_ASSERT(gated_no_fetch_a, gated |-> fetch_valid == '0)
  `TK_ASSERT_KNOWN(uop_valid_known_a, uop_valid_o)
  `TK_ASSERT_KNOWN(pred_ready_known_a, pred_ready_o)

`ifndef SYNTHESIS
  // INCLUSION
  // A valid micro-op cache way points at valid instruction cache ways: its
  // own line and, for a straddler from another line, that line. Both valid
  // bits clear at the same edge, so the sampled state never breaks this.
  logic inclusion_ok;

  always_comb begin
    inclusion_ok = 1'b1;
    for (int unsigned set = 0; set < UC_SETS_P; set++) begin
      for (int unsigned way = 0; way < UC_WAYS_P; way++) begin
        if (u_uop_cache.u_tags.valid_q[set][way]) begin
          if (!u_icache.u_state.valid_q[u_uop_cache.u_tags.way_q[set][way].ptr.set]
                                       [u_uop_cache.u_tags.way_q[set][way].ptr.way]) begin
            inclusion_ok = 1'b0;
          end
          if (u_uop_cache.u_tags.way_q[set][way].prev_valid &&
              !u_icache.u_state.valid_q[u_uop_cache.u_tags.way_q[set][way].prev_ptr.set]
                                       [u_uop_cache.u_tags.way_q[set][way].prev_ptr.way]) begin
            inclusion_ok = 1'b0;
          end
        end
      end
    end
  end

  `TK_ASSERT(inclusion_a, inclusion_ok)

  // STALE CARRY POINTER
  // A block that takes a cached block's dangling halfword is built pointing
  // at the icache way U1 read with the hit. Once an eviction notice has
  // named that way, the way can hold another line, so no entry may be built
  // for the block. The check follows the notices here, apart from the path
  // controller, and looks at the build's commit.
  ic_ptr_t carry_watch_ptr_q;
  logic carry_watch_evicted_q;
  logic [FTQ_DEPTH-1:0] carry_watch_row_q;  // by FTQ index: sent with an evicted pointer
  logic [1:0] carry_watch_hit;
  logic carry_watch_now;
  logic commit_watch;

  function automatic logic notice_names(input ic_ptr_t ptr);
    return evict_valid && evict_set == ptr.set && evict_ways[ptr.way];
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      carry_watch_hit[k] = read_valid[k] && lookup_info[k].carry_out;
    end
  end

  assign carry_watch_now = carry_watch_evicted_q || notice_names(carry_watch_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_watch_ptr_q <= '0;
      carry_watch_evicted_q <= 1'b0;
      carry_watch_row_q <= '0;
    end else begin
      if (|read_valid) begin
        carry_watch_ptr_q <= read_valid[1] ? lookup_info[1].ptr : lookup_info[0].ptr;
        carry_watch_evicted_q <= read_valid[1] ? notice_names(
            lookup_info[1].ptr
        ) : notice_names(
            lookup_info[0].ptr
        );
      end else begin
        carry_watch_evicted_q <= carry_watch_now;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (legacy_valid[k] && !flush) begin
          carry_watch_row_q[legacy[k].seq[FTQ_INDEX_W-1:0]] <= legacy[k].uoc_carry &&
              !(k == 0 && read_valid[0]) && carry_watch_now;
        end
      end
    end
  end

  assign commit_watch = u_uop_cache.u_build.commit_o && u_uop_cache.u_build.commit_ok_i &&
      u_uop_cache.u_build.prev_valid_q;

  `TK_ASSERT(stale_carry_never_built_a,
             commit_watch |-> !carry_watch_row_q[u_uop_cache.u_build.seq_q[FTQ_INDEX_W-1:0]])
  `TK_COVER(stale_carry_sent_c,
            legacy_valid[0] && legacy[0].uoc_carry && !read_valid[0] && carry_watch_now)
  `TK_COVER(carry_hit_c, |carry_watch_hit)
`endif

endmodule
