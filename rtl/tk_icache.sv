// Instruction cache: 64 KiB, 4 ways, two blocks per cycle, way prediction, parity, L2 fill and snoop.
`include "tk_assert.svh"

module tk_icache
  import tk_pkg::*;
(
    input logic clk_i,
    // Ready outputs are gated by the reset, and the assertions sample it too.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // FETCH REQUESTS
    input logic [FETCH_WIDTH-1:0] fetch_valid_i,
    input fetch_t [FETCH_WIDTH-1:0] fetch_i,
    output logic [FETCH_WIDTH-1:0] fetch_take_o,
    input logic wake_first_i,  // slot 0 is the first fetch after a wake and goes ahead of a snoop
    input logic data_clk_en_i,  // clock enable of the data RAMs

    // WINDOWS TO THE ALIGNER
    output logic    [FETCH_WIDTH-1:0] window_valid_o,
    output window_t [FETCH_WIDTH-1:0] window_o,
    input  logic    [FETCH_WIDTH-1:0] window_credit_i,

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

    // SNOOP CHECK OVER RETAINED BLOCKS
    output logic     snoop_check_valid_o,
    output pa_line_t snoop_check_line_o,
    input  logic     snoop_check_hit_i,

    // EVICTION NOTICES
    output logic                evict_valid_o,
    output logic [IC_SET_W-1:0] evict_set_o,
    output logic [ IC_WAYS-1:0] evict_ways_o,

    // FENCE.I
    input  logic fencei_valid_i,
    output logic fencei_ready_o,
    output logic fencei_done_o,
    output logic fencei_resync_req_o,
    output logic fencei_flash_o,
    input  logic resync_valid_i,

    // STATUS
    output logic     [1:0] ic_data_reads_o,  // data bank reads this cycle, 0 to 2
    output logic           parity_error_o,
    output logic           snoop_hit_o,
    output errinfo_t       errinfo_o,

    // PATH CONTROLLER
    output logic miss_open_o,  // a miss is held or owed beats, a poisoned one included
    output logic fill_write_o  // a fill writes the data RAMs this cycle
);

  localparam int unsigned LANES = FETCH_WIDTH;
  localparam int unsigned BANKS = 2;
  localparam int unsigned CREDIT_W = $clog2(FETCH_BUF_DEPTH + 1);
  localparam int unsigned REDO_COUNT_W = $clog2(2 * FETCH_WIDTH + 1);

  // UNIT SIGNALS
  logic [LANES-1:0][IC_WAY_W-1:0] predict_way;
  logic [LANES-1:0][IC_WAYS-1:0] lookup_valid;
  logic [LANES-1:0][IC_WAY_W-1:0] lookup_lru_way;
  logic [IC_WAYS-1:0] snoop_valid;

  logic [BANKS-1:0][IC_WAYS-1:0] tag_en;
  logic tag_we;
  logic [BANKS-1:0][IC_SET_W-2:0] tag_row;
  logic [BANKS-1:0][IC_WAYS-1:0][IC_TAG_W-1:0] tag_rdata;
  logic [BANKS-1:0][IC_WAYS-1:0] tag_parity_ok;
  logic [BANKS-1:0][IC_WAYS-1:0] data_en;
  logic data_we;
  logic [BANKS-1:0][IC_SET_W-1:0] data_row;
  logic [BANKS-1:0][WINDOW_BITS-1:0] data_rdata;
  logic [BANKS-1:0] data_parity_ok;

  logic miss_start;
  logic miss_start_second;
  logic [IC_WAY_W-1:0] miss_start_victim;
  logic miss_busy;
  logic miss_stall;
  pa_line_t miss_line;
  logic miss_tag_parity;
  logic [IC_SET_W-1:0] miss_set;
  logic [IC_WAY_W-1:0] miss_victim;
  logic miss_snoop_poison;
  logic fence_flash;
  logic fill_write;
  logic fill_write_tag;
  logic fill_write_row;
  logic [WINDOW_BITS-1:0] fill_write_data;
  logic fill_grant;
  logic install;
  logic [LANES-1:0] forward_valid;
  fetch_t [LANES-1:0] forward_fetch;
  logic [LANES-1:0][WINDOW_BITS-1:0] forward_data;
  logic forward_error;
  logic forward_fault;

  logic snoop_request;
  logic snoop_urgent;
  logic snoop_grant;
  pa_line_t snoop_line;
  logic [IC_SET_W-1:0] snoop_set;
  logic snoop_evict_valid;
  logic [IC_WAYS-1:0] snoop_evict_ways;
  logic snoop_hit;
  logic snoop_parity_error;
  logic [IC_WAY_W-1:0] snoop_error_way;

  // PIPELINE STATE
  logic [CREDIT_W-1:0] credits;

  logic redo_valid;
  fetch_t redo_fetch;
  logic redo_wait;
  logic redo_way_valid;
  logic [IC_WAY_W-1:0] redo_way;
  logic [REDO_COUNT_W-1:0] redo_count;
  logic redo_go;

  logic i1_go;
  logic [LANES-1:0] i1_valid;
  logic i1_pass;
  fetch_t [LANES-1:0] i1_fetch;
  logic [LANES-1:0] i1_wait;
  logic [LANES-1:0] i1_way_valid;
  logic [LANES-1:0][IC_WAY_W-1:0] i1_way;
  logic [LANES-1:0][IC_SET_W-1:0] i1_set;

  logic [LANES-1:0] i2_valid;
  fetch_t [LANES-1:0] i2_fetch;
  logic [LANES-1:0][IC_WAY_W-1:0] i2_way;
  logic [LANES-1:0][IC_SET_W-1:0] i2_set;
  logic [LANES-1:0] deliver_hit;
  logic deliver_pass;
  fetch_t act_fetch;
  logic act_tag_parity;
  logic [IC_SET_W-1:0] act_set;
  logic do_replay;
  logic [IC_WAY_W-1:0] act_replay_way;
  logic evict_valid_q;
  logic [IC_SET_W-1:0] evict_set_q;
  logic [IC_WAYS-1:0] evict_ways_q;

  // I1 ISSUE
  // Fill writes come first, then a snoop that has waited its limit, then
  // fetches. A queued block goes first and alone, and slot 1 is offered only
  // as the pair of slot 0.
  assign miss_set  = miss_line[IC_SET_W-1:0];
  assign snoop_set = snoop_line[IC_SET_W-1:0];

  tk_icache_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .fetch_valid_i   (fetch_valid_i),
      .fetch_i         (fetch_i),
      .fetch_take_o    (fetch_take_o),
      .wake_first_i    (wake_first_i),
      .window_credit_i (window_credit_i),
      .redo_valid_i    (redo_valid),
      .redo_fetch_i    (redo_fetch),
      .redo_wait_i     (redo_wait),
      .redo_way_valid_i(redo_way_valid),
      .redo_way_i      (redo_way),
      .redo_go_o       (redo_go),
      .miss_busy_i     (miss_busy),
      .miss_stall_i    (miss_stall),
      .miss_set_i      (miss_set),
      .miss_victim_i   (miss_victim),
      .fill_write_i    (fill_write),
      .fill_write_tag_i(fill_write_tag),
      .fill_write_row_i(fill_write_row),
      .fill_grant_o    (fill_grant),
      .install_o       (install),
      .forward_fault_i (forward_fault),
      .snoop_request_i (snoop_request),
      .snoop_urgent_i  (snoop_urgent),
      .snoop_set_i     (snoop_set),
      .snoop_grant_o   (snoop_grant),
      .predict_way_i   (predict_way),
      .i1_go_o         (i1_go),
      .i1_valid_o      (i1_valid),
      .i1_pass_o       (i1_pass),
      .i1_fetch_o      (i1_fetch),
      .i1_wait_o       (i1_wait),
      .i1_way_valid_o  (i1_way_valid),
      .i1_way_o        (i1_way),
      .i1_set_o        (i1_set),
      .tag_en_o        (tag_en),
      .tag_we_o        (tag_we),
      .tag_row_o       (tag_row),
      .data_en_o       (data_en),
      .data_we_o       (data_we),
      .data_row_o      (data_row),
      .ic_data_reads_o (ic_data_reads_o),
      .credits_o       (credits)
  );

  assign miss_open_o  = miss_busy;
  assign fill_write_o = fill_write;

  tk_icache_arrays u_arrays (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .data_clk_en_i   (data_clk_en_i),
      .tag_en_i        (tag_en),
      .tag_we_i        (tag_we),
      .tag_row_i       (tag_row),
      .tag_wdata_i     (miss_line[PA_LINE_W-1:IC_SET_W]),
      .tag_wparity_i   (miss_tag_parity),
      .tag_o           (tag_rdata),
      .tag_parity_ok_o (tag_parity_ok),
      .data_en_i       (data_en),
      .data_we_i       (data_we),
      .data_row_i      (data_row),
      .data_wdata_i    (fill_write_data),
      .data_o          (data_rdata),
      .data_parity_ok_o(data_parity_ok)
  );

  // I2 OUTCOME AND REDO QUEUE
  // Each block of a pair has its own outcome. The oldest block that fails
  // acts, and every block behind it goes back to the redo queue.
  tk_icache_outcome u_outcome (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush_i),
      .i1_go_i             (i1_go),
      .i1_valid_i          (i1_valid),
      .i1_pass_i           (i1_pass),
      .i1_fetch_i          (i1_fetch),
      .i1_wait_i           (i1_wait),
      .i1_way_valid_i      (i1_way_valid),
      .i1_way_i            (i1_way),
      .tag_rdata_i         (tag_rdata),
      .tag_parity_ok_i     (tag_parity_ok),
      .data_parity_ok_i    (data_parity_ok),
      .lookup_valid_i      (lookup_valid),
      .lookup_lru_way_i    (lookup_lru_way),
      .i2_valid_o          (i2_valid),
      .i2_fetch_o          (i2_fetch),
      .i2_way_o            (i2_way),
      .i2_set_o            (i2_set),
      .deliver_hit_o       (deliver_hit),
      .deliver_pass_o      (deliver_pass),
      .miss_busy_i         (miss_busy),
      .miss_start_o        (miss_start),
      .miss_start_second_o (miss_start_second),
      .miss_start_victim_o (miss_start_victim),
      .act_fetch_o         (act_fetch),
      .act_tag_parity_o    (act_tag_parity),
      .act_set_o           (act_set),
      .do_replay_o         (do_replay),
      .act_replay_way_o    (act_replay_way),
      .snoop_evict_valid_i (snoop_evict_valid),
      .snoop_evict_ways_i  (snoop_evict_ways),
      .snoop_set_i         (snoop_set),
      .snoop_line_i        (snoop_line),
      .snoop_hit_i         (snoop_hit),
      .snoop_parity_error_i(snoop_parity_error),
      .snoop_error_way_i   (snoop_error_way),
      .evict_valid_o       (evict_valid_q),
      .evict_set_o         (evict_set_q),
      .evict_ways_o        (evict_ways_q),
      .parity_error_o      (parity_error_o),
      .snoop_hit_o         (snoop_hit_o),
      .errinfo_o           (errinfo_o),
      .redo_go_i           (redo_go),
      .forward_fault_i     (forward_fault),
      .redo_valid_o        (redo_valid),
      .redo_fetch_o        (redo_fetch),
      .redo_wait_o         (redo_wait),
      .redo_way_valid_o    (redo_way_valid),
      .redo_way_o          (redo_way),
      .redo_count_o        (redo_count)
  );

  assign evict_valid_o = evict_valid_q;
  assign evict_set_o   = evict_set_q;
  assign evict_ways_o  = evict_ways_q;

  // VALID, LRU AND WAY PREDICTION
  tk_icache_state u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .predict_set_i   (i1_set),
      .predict_way_o   (predict_way),
      .lookup_set_i    (i2_set),
      .lookup_valid_o  (lookup_valid),
      .lookup_lru_way_o(lookup_lru_way),
      .snoop_set_i     (snoop_set),
      .snoop_valid_o   (snoop_valid),
      .clear_valid_i   (evict_valid_q),
      .clear_set_i     (evict_set_q),
      .clear_ways_i    (evict_ways_q),
      .flash_clear_i   (fence_flash),
      .install_i       (install),
      .install_set_i   (miss_set),
      .install_way_i   (miss_victim),
      .touch_i         (deliver_hit),
      .touch_set_i     (i2_set),
      .touch_way_i     (i2_way),
      .train_i         (do_replay),
      .train_set_i     (act_set),
      .train_way_i     (act_replay_way)
  );

  // MISS UNIT
  tk_icache_miss u_miss (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush_i),
      .start_i             (miss_start),
      .start_fetch_i       (act_fetch),
      .start_tag_parity_i  (act_tag_parity),
      .start_second_i      (miss_start_second),
      .start_second_fetch_i(i2_fetch[1]),
      .start_victim_i      (miss_start_victim),
      .busy_o              (miss_busy),
      .stall_o             (miss_stall),
      .line_o              (miss_line),
      .tag_parity_o        (miss_tag_parity),
      .victim_o            (miss_victim),
      .snoop_probe_i       (snoop_grant),
      .snoop_line_i        (snoop_line),
      .snoop_poison_o      (miss_snoop_poison),
      .fence_poison_i      (fence_flash),
      .l2_req_valid_o      (l2_req_valid_o),
      .l2_req_ready_i      (l2_req_ready_i),
      .l2_req_line_o       (l2_req_line_o),
      .l2_fill_valid_i     (l2_fill_valid_i),
      .l2_fill_data_i      (l2_fill_data_i),
      .l2_fill_error_i     (l2_fill_error_i),
      .write_valid_o       (fill_write),
      .write_tag_o         (fill_write_tag),
      .write_row_o         (fill_write_row),
      .write_data_o        (fill_write_data),
      .write_grant_i       (fill_grant),
      .forward_valid_o     (forward_valid),
      .forward_fetch_o     (forward_fetch),
      .forward_data_o      (forward_data),
      .forward_error_o     (forward_error)
  );

  assign forward_fault = forward_valid[0] && forward_error;

  // SNOOP UNIT
  // After a snoop's ack no micro-op built from the old bytes can be delivered.
  // The way is invalidated and its notice sent in the cycle of the FTQ check,
  // and lookups already mask the clear in that cycle. A fill of the line open
  // at the tag read is poisoned, so it is neither installed nor forwarded.
  // Every block that read the line earlier is still retained by the FTQ,
  // whose check resyncs it before the ack goes out. The snoop reads the tag
  // bank of its own set only.
  tk_icache_snoop u_snoop (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush_i),
      .l2_snoop_valid_i    (l2_snoop_valid_i),
      .l2_snoop_ready_o    (l2_snoop_ready_o),
      .l2_snoop_line_i     (l2_snoop_line_i),
      .l2_snoop_ack_valid_o(l2_snoop_ack_valid_o),
      .l2_snoop_ack_ready_i(l2_snoop_ack_ready_i),
      .slot_request_o      (snoop_request),
      .slot_urgent_o       (snoop_urgent),
      .slot_grant_i        (snoop_grant),
      .line_o              (snoop_line),
      .poison_i            (miss_snoop_poison),
      .miss_victim_i       (miss_victim),
      .tag_i               (tag_rdata[snoop_set[0]]),
      .tag_parity_ok_i     (tag_parity_ok[snoop_set[0]]),
      .valid_i             (snoop_valid),
      .evict_valid_o       (snoop_evict_valid),
      .evict_ways_o        (snoop_evict_ways),
      .hit_o               (snoop_hit),
      .parity_error_o      (snoop_parity_error),
      .error_way_o         (snoop_error_way),
      .snoop_check_valid_o (snoop_check_valid_o),
      .snoop_check_line_o  (snoop_check_line_o),
      .snoop_check_hit_i   (snoop_check_hit_i)
  );

  // WINDOW OUTPUT
  logic [LANES-1:0][WINDOW_BITS-1:0] i2_data;
  ic_ptr_t [LANES-1:0] i2_ptr;
  ic_ptr_t forward_ptr;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_i2_window
    assign i2_data[lane] = data_rdata[i2_fetch[lane].pa_window[0]];
    assign i2_ptr[lane].set = i2_set[lane];
    assign i2_ptr[lane].way = i2_way[lane];
  end

  assign forward_ptr.set = miss_set;
  assign forward_ptr.way = miss_victim;

  tk_icache_window u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .forward_valid_i(forward_valid),
      .forward_fetch_i(forward_fetch),
      .forward_data_i (forward_data),
      .forward_error_i(forward_error),
      .forward_ptr_i  (forward_ptr),
      .pass_i         (deliver_pass),
      .hit_i          (deliver_hit),
      .fetch_i        (i2_fetch),
      .data_i         (i2_data),
      .ptr_i          (i2_ptr),
      .window_valid_o (window_valid_o),
      .window_o       (window_o)
  );

  // FENCE.I
  tk_icache_fence u_fence (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fencei_valid_i(fencei_valid_i),
      .fencei_ready_o(fencei_ready_o),
      .fencei_done_o (fencei_done_o),
      .resync_req_o  (fencei_resync_req_o),
      .resync_valid_i(resync_valid_i),
      .flash_o       (fence_flash)
  );

  assign fencei_flash_o = fence_flash;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [IC_SETS-1:0][IC_WAYS-1:0][1:0] rows_written_q;
  logic [CREDIT_W:0] blocks_held;

  assign blocks_held = (CREDIT_W + 1)'(redo_count) + (CREDIT_W + 1)'(i2_valid[0]) +
      (CREDIT_W + 1)'(i2_valid[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_written_q <= '0;
    end else begin
      if (evict_valid_q) begin
        for (int way = 0; way < IC_WAYS; way++) begin
          if (evict_ways_q[way]) begin
            rows_written_q[evict_set_q][way] <= '0;
          end
        end
      end
      if (miss_start) begin
        rows_written_q[act_set][miss_start_victim] <= '0;
      end
      if (fill_grant) begin
        rows_written_q[miss_set][miss_victim][fill_write_row] <= 1'b1;
      end
    end
  end

  `TK_ASSERT(valid_after_rows,
             install |-> rows_written_q[miss_set][miss_victim][0] && fill_write_row)
  `TK_ASSERT(blocks_within_credits,
             blocks_held <= (CREDIT_W + 1)'(FETCH_BUF_DEPTH) - (CREDIT_W + 1)'(credits))
  `TK_ASSERT(fill_needs_miss, fill_write |-> miss_busy)
  `TK_ASSERT(miss_request_when_busy, l2_req_valid_o |-> miss_busy)
  `TK_ASSERT_KNOWN(evict_known, evict_valid_o ? {evict_set_o, evict_ways_o} : '0)
  `TK_ASSERT_KNOWN(ready_known, {fetch_take_o, l2_snoop_ready_o, fencei_ready_o})
  `TK_COVER(pair_fill_forwards_both, forward_valid[1])
`endif

endmodule
