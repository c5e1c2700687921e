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
  localparam int unsigned PUSH = 2 * LANES;

  // PA WINDOW FIELDS
  localparam int unsigned SET_LSB = 1;  // bit 0 is the half line
  localparam int unsigned TAG_LSB = SET_LSB + IC_SET_W;

  if (LANES != 2) begin : g_lanes_check
    $error("The pair rules assume exactly two fetch slots");
  end

  function automatic logic [IC_WAYS-1:0] way_onehot(logic [IC_WAY_W-1:0] way);
    return IC_WAYS'(1'b1) << way;
  endfunction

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
  logic snoop_yield;  // an urgent snoop waits one cycle for the first fetch after a wake
  logic snoop_first;
  logic snoop_grant;
  pa_line_t snoop_line;
  logic [IC_SET_W-1:0] snoop_set;
  logic snoop_evict_valid;
  logic [IC_WAYS-1:0] snoop_evict_ways;
  logic snoop_hit;
  logic snoop_parity_error;
  logic [IC_WAY_W-1:0] snoop_error_way;

  // PIPELINE STATE
  logic [CREDIT_W-1:0] credits_q;
  logic drop_q;  // after a fault window, until the next flush

  logic redo_valid;
  fetch_t redo_fetch;
  logic redo_wait;
  logic redo_way_valid;
  logic [IC_WAY_W-1:0] redo_way;
  logic [REDO_COUNT_W-1:0] redo_count;

  logic [LANES-1:0] i2_valid_q;
  logic i2_pass_q;  // translation fault, no array access
  logic [LANES-1:0][IC_WAY_W-1:0] i2_way_q;
  fetch_t [LANES-1:0] i2_fetch_q;
  logic [LANES-1:0] i2_wait_q;
  logic [LANES-1:0] i2_way_valid_q;

  // SLOT ARBITRATION
  // Fill writes come first, then a snoop that has waited its limit, then
  // fetches. A younger snoop takes a slot with no fetch and no tag write.
  // The first fetch after a wake goes ahead of an urgent snoop, so that the
  // wake bound holds. No fill is open then, because the path sleeps only
  // with no miss open, and the snoop takes the next slot. A fill or snoop
  // takes the slot of both blocks.
  logic fetch_slot;
  logic redo_ready;
  logic redo_go;
  logic [LANES-1:0] take;
  logic [LANES-1:0] new_go;
  logic i1_go;
  logic [LANES-1:0] i1_valid;
  logic i1_pass;
  logic [LANES-1:0] i1_read;
  fetch_t [LANES-1:0] i1_fetch;
  logic [LANES-1:0] i1_wait;
  logic [LANES-1:0] i1_way_valid;
  logic [LANES-1:0][IC_WAY_W-1:0] i1_way;
  logic [LANES-1:0][IC_SET_W-1:0] i1_set;
  pa_line_t [LANES-1:0] i1_line;
  logic [LANES-1:0] i1_bank;

  assign snoop_yield = snoop_urgent && wake_first_i && fetch_valid_i[0];
  assign snoop_first = snoop_urgent && !snoop_yield;
  assign fetch_slot = !fill_write && !snoop_first;

  // A queued block goes first and alone. New blocks need the queue empty and
  // a credit each, and slot 1 is offered only as the pair of slot 0.
  assign redo_ready = redo_valid && !miss_stall && !(redo_wait && miss_busy);
  assign redo_go = fetch_slot && redo_ready;

  always_comb begin
    take = '0;
    if (drop_q) begin
      take = fetch_valid_i;
    end else if (fetch_slot && !redo_valid && !miss_stall && credits_q != '0) begin
      take[0] = fetch_valid_i[0];
      take[1] = fetch_valid_i[0] && fetch_valid_i[1] && credits_q > CREDIT_W'(1);
    end
  end

  assign fetch_take_o = rst_ni ? take : '0;
  assign new_go = drop_q ? '0 : take;
  assign i1_go = redo_go || new_go[0];

  always_comb begin
    i1_fetch = fetch_i;
    i1_valid = new_go;
    i1_wait = '0;
    i1_way_valid = '0;
    i1_way = predict_way;
    if (redo_go) begin
      i1_fetch[0] = redo_fetch;
      i1_valid = 2'b01;
      i1_wait[0] = redo_wait;
      i1_way_valid[0] = redo_way_valid;
      if (redo_way_valid) begin
        i1_way[0] = redo_way;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_i1
    assign i1_set[lane]  = i1_fetch[lane].pa_window[TAG_LSB-1:SET_LSB];
    assign i1_line[lane] = i1_fetch[lane].pa_window[PA_WINDOW_W-1:SET_LSB];
    assign i1_bank[lane] = i1_fetch[lane].pa_window[0];
    assign i1_read[lane] = i1_valid[lane] && !i1_pass;
  end

  assign i1_pass = i1_fetch[0].fault != FAULT_NONE;

  assign fill_grant = fill_write && !(fill_write_tag && snoop_first);
  assign install = fill_grant && fill_write_tag;
  assign snoop_grant = snoop_request &&
      (snoop_first || (!i1_go && !(fill_write && fill_write_tag)));

  // ARRAY PORTS
  // Both blocks of a pair lie in one line, or in lines of opposite set
  // parity with windows in opposite data banks, so no bank is asked for two
  // rows. A pair in one window reads one data row.
  assign miss_set = miss_line[IC_SET_W-1:0];
  assign snoop_set = snoop_line[IC_SET_W-1:0];

  always_comb begin
    tag_en = '0;
    tag_we = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      tag_row[bank] = i1_set[0][IC_SET_W-1:1];
    end
    if (install) begin
      tag_we = 1'b1;
      tag_en[miss_set[0]] = way_onehot(miss_victim);
      tag_row[miss_set[0]] = miss_set[IC_SET_W-1:1];
    end else if (snoop_grant) begin
      tag_en[snoop_set[0]]  = '1;
      tag_row[snoop_set[0]] = snoop_set[IC_SET_W-1:1];
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i1_read[lane]) begin
          tag_en[i1_set[lane][0]]  = '1;
          tag_row[i1_set[lane][0]] = i1_set[lane][IC_SET_W-1:1];
        end
      end
    end
  end

  always_comb begin
    data_en = '0;
    data_we = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      data_row[bank] = i1_set[0];
    end
    if (fill_grant) begin
      data_we = 1'b1;
      data_en[fill_write_row] = way_onehot(miss_victim);
      data_row[fill_write_row] = miss_set;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i1_read[lane]) begin
          data_en[i1_bank[lane]]  = way_onehot(i1_way[lane]);
          data_row[i1_bank[lane]] = i1_set[lane];
        end
      end
    end
  end

  // Read count
  // Counted from the lanes and banks rather than from the way enables, so
  // the predicted and redo ways stay off the counter's path.
  logic [BANKS-1:0] bank_read;

  always_comb begin
    bank_read = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i1_read[lane]) begin
        bank_read[i1_bank[lane]] = 1'b1;
      end
    end
  end

  assign ic_data_reads_o = fill_grant ? 2'd0 : 2'(bank_read[0]) + 2'(bank_read[1]);
  assign miss_open_o = miss_busy;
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

  // I2 LOOKUP
  // Each block of a pair has its own outcome. The oldest block that fails
  // acts, and every block behind it goes back to the redo queue: a pair
  // whose older block fails is read again whole, and a pair whose younger
  // block alone fails delivers the older one.
  logic [LANES-1:0][IC_SET_W-1:0] i2_set;
  pa_line_t [LANES-1:0] i2_line;
  logic [LANES-1:0] i2_lookup;
  // The parity of a missing line's tag is taken from the I2 registers and
  // kept by the miss unit, so the tag write needs no parity tree of its own.
  logic [LANES-1:0] i2_tag_parity;
  logic [LANES-1:0] lane_ok;
  logic [LANES-1:0] lane_replay;
  logic [LANES-1:0][IC_WAY_W-1:0] lane_replay_way;
  logic [LANES-1:0][IC_WAYS-1:0] lane_error_ways;
  logic [LANES-1:0][IC_WAYS-1:0] lane_tag_error_ways;
  logic i2_live;
  logic i2_same_line;

  assign i2_live = i2_valid_q[0] && !flush_i;
  assign i2_same_line = i2_line[0] == i2_line[1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lookup
    logic tag_bank;
    logic data_bank;

    assign i2_set[lane] = i2_fetch_q[lane].pa_window[TAG_LSB-1:SET_LSB];
    assign i2_line[lane] = i2_fetch_q[lane].pa_window[PA_WINDOW_W-1:SET_LSB];
    assign i2_lookup[lane] = i2_valid_q[lane] && !i2_pass_q;
    assign i2_tag_parity[lane] = ^i2_fetch_q[lane].pa_window[PA_WINDOW_W-1:TAG_LSB];
    assign tag_bank = i2_set[lane][0];
    assign data_bank = i2_fetch_q[lane].pa_window[0];

    tk_icache_lookup u_lookup (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .lookup_i        (i2_lookup[lane]),
        .tag_i           (i2_fetch_q[lane].pa_window[PA_WINDOW_W-1:TAG_LSB]),
        .way_i           (i2_way_q[lane]),
        .valid_i         (lookup_valid[lane]),
        .tag_rdata_i     (tag_rdata[tag_bank]),
        .tag_parity_ok_i (tag_parity_ok[tag_bank]),
        .data_parity_ok_i(data_parity_ok[data_bank]),
        .ok_o            (lane_ok[lane]),
        .replay_o        (lane_replay[lane]),
        .replay_way_o    (lane_replay_way[lane]),
        .error_ways_o    (lane_error_ways[lane]),
        .tag_error_ways_o(lane_tag_error_ways[lane])
    );
  end

  // Acting block
  logic act;
  logic act_lane;
  logic [IC_SET_W-1:0] act_set;
  fetch_t act_fetch;
  logic [IC_WAY_W-1:0] act_way;
  logic [IC_WAYS-1:0] act_valid;
  logic [IC_WAY_W-1:0] act_lru_way;
  logic [IC_WAYS-1:0] act_error_ways;
  logic [IC_WAYS-1:0] act_tag_error_ways;
  logic act_replay;
  logic [IC_WAY_W-1:0] act_replay_way;
  logic [LANES-1:0] deliver_hit;
  logic deliver_pass;
  logic do_replay;
  logic do_miss;
  logic miss_wait;
  logic i2_redo;

  assign act_lane = i2_lookup[0] && lane_ok[0];
  assign act = i2_live && i2_lookup[act_lane] && !lane_ok[act_lane];
  assign act_set = i2_set[act_lane];
  assign act_fetch = i2_fetch_q[act_lane];
  assign act_way = i2_way_q[act_lane];
  assign act_valid = lookup_valid[act_lane];
  assign act_lru_way = lookup_lru_way[act_lane];
  assign act_error_ways = lane_error_ways[act_lane];
  assign act_tag_error_ways = lane_tag_error_ways[act_lane];
  assign act_replay = lane_replay[act_lane];
  assign act_replay_way = lane_replay_way[act_lane];

  assign deliver_hit[0] = i2_live && i2_lookup[0] && lane_ok[0];
  assign deliver_hit[1] = deliver_hit[0] && i2_lookup[1] && lane_ok[1];
  assign deliver_pass = i2_live && i2_pass_q;
  assign do_replay = act && act_replay;
  assign do_miss = act && !act_replay;
  assign miss_start = do_miss && !miss_busy;
  assign miss_wait = do_miss && miss_busy;
  assign i2_redo = act;

  // The younger block of a pair in the missing line rides on the fill.
  assign miss_start_second = miss_start && !act_lane && i2_valid_q[1] && i2_same_line;

  // VICTIM
  logic [IC_WAYS-1:0] free_ways;
  logic victim_valid;

  assign free_ways = ~(act_valid & ~act_error_ways);
  assign miss_start_victim = |free_ways ? ic_lowest_way(free_ways) : act_lru_way;
  assign victim_valid = !free_ways[miss_start_victim];

  // EVICTION NOTICES
  // Parity failures and the victim of a new miss come from the acting block
  // at I2, snoop hits from the snoop compare. A snoop's tag read holds off
  // I1 for a cycle, so the two never meet. The valid bits clear in the
  // notice cycle.
  logic [IC_WAYS-1:0] victim_evict;
  logic [IC_WAYS-1:0] i2_evict_ways;
  logic i2_parity_error;
  logic evict_valid_q;
  logic [IC_SET_W-1:0] evict_set_q;
  logic [IC_WAYS-1:0] evict_ways_q;
  logic parity_error_q;
  logic snoop_hit_q;
  errinfo_t errinfo_q;

  assign i2_parity_error = act && |act_error_ways;
  assign victim_evict = (miss_start && victim_valid) ? way_onehot(miss_start_victim) : '0;
  assign i2_evict_ways = (act ? act_error_ways : '0) | victim_evict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q <= 1'b0;
      evict_set_q <= '0;
      evict_ways_q <= '0;
      parity_error_q <= 1'b0;
      snoop_hit_q <= 1'b0;
      errinfo_q <= '0;
    end else begin
      evict_valid_q <= |i2_evict_ways || snoop_evict_valid;
      if (|i2_evict_ways) begin
        evict_set_q  <= act_set;
        evict_ways_q <= i2_evict_ways;
      end else if (snoop_evict_valid) begin
        evict_set_q  <= snoop_set;
        evict_ways_q <= snoop_evict_ways;
      end
      parity_error_q <= i2_parity_error || snoop_parity_error;
      snoop_hit_q <= snoop_hit;
      if (i2_parity_error) begin
        errinfo_q.valid <= 1'b1;
        errinfo_q.data  <= !(|act_tag_error_ways);
        errinfo_q.way   <= |act_tag_error_ways ? ic_lowest_way(act_tag_error_ways) : act_way;
        errinfo_q.line  <= i2_line[act_lane];
      end else if (snoop_parity_error) begin
        errinfo_q.valid <= 1'b1;
        errinfo_q.data  <= 1'b0;
        errinfo_q.way   <= snoop_error_way;
        errinfo_q.line  <= snoop_line;
      end
    end
  end

  assign evict_valid_o = evict_valid_q;
  assign evict_set_o = evict_set_q;
  assign evict_ways_o = evict_ways_q;
  assign parity_error_o = parity_error_q;
  assign snoop_hit_o = snoop_hit_q;
  assign errinfo_o = errinfo_q;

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
      .touch_way_i     (i2_way_q),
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
      .start_tag_parity_i  (i2_tag_parity[act_lane]),
      .start_second_i      (miss_start_second),
      .start_second_fetch_i(i2_fetch_q[1]),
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

  // REDO QUEUE
  // A replay or miss at I2 pushes the acting block, and the blocks behind it
  // at I2 and I1, ahead of the queued ones, so blocks still leave in order.
  // The acting block keeps its replay way or its wait for the miss unit.
  // push_valid is worked out whether or not a block acts, and i2_redo
  // decides late whether it is used.
  logic [PUSH-1:0] push_valid;
  fetch_t [PUSH-1:0] push_fetch;
  logic [PUSH-1:0] push_wait;
  logic [PUSH-1:0] push_way_valid;
  logic [PUSH-1:0][IC_WAY_W-1:0] push_way;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      push_fetch[lane] = i2_fetch_q[lane];
      push_wait[lane] = i2_wait_q[lane];
      push_way_valid[lane] = i2_way_valid_q[lane];
      push_way[lane] = i2_way_q[lane];
      push_fetch[LANES+lane] = i1_fetch[lane];
      push_wait[LANES+lane] = i1_wait[lane];
      push_way_valid[LANES+lane] = i1_way_valid[lane];
      push_way[LANES+lane] = i1_way[lane];
    end
    push_valid = '0;
    if (act_lane) begin
      push_valid[1] = !miss_start;
    end else begin
      push_valid[0] = !miss_start;
      push_valid[1] = i2_valid_q[1] && !miss_start_second;
    end
    push_valid[LANES+:LANES] = i1_valid;
    push_wait[{1'b0, act_lane}] = miss_wait;
    push_way_valid[{1'b0, act_lane}] = do_replay;
    push_way[{1'b0, act_lane}] = act_replay_way;
  end

  tk_icache_redo u_redo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .clear_i         (forward_fault),
      .head_valid_o    (redo_valid),
      .head_fetch_o    (redo_fetch),
      .head_wait_o     (redo_wait),
      .head_way_valid_o(redo_way_valid),
      .head_way_o      (redo_way),
      .pop_i           (redo_go),
      .push_i          (i2_redo),
      .push_valid_i    (push_valid),
      .push_fetch_i    (push_fetch),
      .push_wait_i     (push_wait),
      .push_way_valid_i(push_way_valid),
      .push_way_i      (push_way),
      .count_o         (redo_count)
  );

  // I2 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i2_valid_q <= '0;
      i2_pass_q  <= 1'b0;
    end else begin
      i2_valid_q <= (flush_i || i2_redo) ? '0 : i1_valid;
      i2_pass_q  <= i1_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (i1_go) begin
      i2_fetch_q <= i1_fetch;
      i2_way_q <= i1_way;
      i2_wait_q <= i1_wait;
      i2_way_valid_q <= i1_way_valid;
    end
  end

  // WINDOW OUTPUT
  logic [LANES-1:0][WINDOW_BITS-1:0] i2_data;
  ic_ptr_t [LANES-1:0] i2_ptr;
  ic_ptr_t forward_ptr;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_i2_window
    assign i2_data[lane] = data_rdata[i2_fetch_q[lane].pa_window[0]];
    assign i2_ptr[lane].set = i2_set[lane];
    assign i2_ptr[lane].way = i2_way_q[lane];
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
      .fetch_i        (i2_fetch_q),
      .data_i         (i2_data),
      .ptr_i          (i2_ptr),
      .window_valid_o (window_valid_o),
      .window_o       (window_o)
  );

  // CREDITS AND FAULT DROP
  // A flush refills the credits because the aligner empties at the same edge.
  logic [CREDIT_W-1:0] credits_taken;
  logic [CREDIT_W-1:0] credits_returned;

  assign credits_taken = CREDIT_W'(new_go[0]) + CREDIT_W'(new_go[1]);
  assign credits_returned = CREDIT_W'(window_credit_i[0]) + CREDIT_W'(window_credit_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(FETCH_BUF_DEPTH);
      drop_q <= 1'b0;
    end else if (flush_i) begin
      credits_q <= CREDIT_W'(FETCH_BUF_DEPTH);
      drop_q <= 1'b0;
    end else begin
      credits_q <= credits_q - credits_taken + credits_returned;
      if ((new_go[0] && fetch_i[0].fault != FAULT_NONE) || forward_fault) begin
        drop_q <= 1'b1;
      end
    end
  end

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
  logic fetch_stalled;
  logic pair_in_i1;
  logic pair_fits;
  logic [CREDIT_W:0] blocks_held;

  assign fetch_stalled = fetch_valid_i[0] && !fetch_take_o[0] && !flush_i;
  assign pair_in_i1 = i1_valid[1];
  assign pair_fits = i1_line[0] == i1_line[1] ||
      (i1_set[0][0] != i1_set[1][0] && i1_bank[0] != i1_bank[1]);
  assign blocks_held = (CREDIT_W + 1)'(redo_count) + (CREDIT_W + 1)'(i2_valid_q[0]) +
      (CREDIT_W + 1)'(i2_valid_q[1]);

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
  `TK_ASSERT(credits_in_range, credits_q <= CREDIT_W'(FETCH_BUF_DEPTH))
  `TK_ASSERT(credit_taken_when_held, credits_taken <= credits_q)
  `TK_ASSERT(
      credit_return_room,
      !flush_i |-> credits_q - credits_taken + credits_returned <= CREDIT_W'(FETCH_BUF_DEPTH))
  `TK_ASSERT(blocks_within_credits,
             blocks_held <= (CREDIT_W + 1)'(FETCH_BUF_DEPTH) - (CREDIT_W + 1)'(credits_q))
  `TK_ASSERT(one_notice_source, !(|i2_evict_ways && snoop_evict_valid))
  `TK_ASSERT(replay_not_redone, !(redo_go && (redo_wait || redo_way_valid) && i2_redo))
  `TK_ASSERT(slot_shared_safely, !(i1_go && (fill_grant || snoop_grant)))
  `TK_ASSERT(first_fetch_no_fill, wake_first_i && fetch_valid_i[0] |-> !fill_write)
  `TK_ASSERT(fill_needs_miss, fill_write |-> miss_busy)
  `TK_ASSERT(miss_request_when_busy, l2_req_valid_o |-> miss_busy)
  `TK_ASSERT(fetch_held, fetch_stalled |=> (fetch_valid_i[0] || flush_i))
  `TK_ASSERT(fetch_stable, fetch_stalled |=> ($stable(fetch_i[0]) || flush_i))
  `TK_ASSERT(take_contiguous, fetch_take_o[1] |-> fetch_take_o[0])
  `TK_ASSERT(take_offered, (fetch_take_o & ~fetch_valid_i) == '0)
  `TK_ASSERT(
      second_only_as_pair,
      fetch_valid_i[1] |-> fetch_valid_i[0] && fetch_i[0].pair_next && fetch_i[1].seq == fetch_i[0].seq + 1'b1 && fetch_i[0].fault == FAULT_NONE && fetch_i[1].fault == FAULT_NONE)
  `TK_ASSERT(pair_reads_apart, pair_in_i1 |-> pair_fits)
  `TK_ASSERT(pair_from_new_blocks, pair_in_i1 |-> !redo_go && !i1_pass)
  `TK_ASSERT(younger_behind_older, i2_valid_q[1] |-> i2_valid_q[0])
  `TK_ASSERT_KNOWN(evict_known, evict_valid_o ? {evict_set_o, evict_ways_o} : '0)
  `TK_ASSERT_KNOWN(ready_known, {fetch_take_o, l2_snoop_ready_o, fencei_ready_o})
  `TK_COVER(first_fetch_beats_snoop, snoop_yield && i1_go)
  `TK_COVER(pair_taken, fetch_take_o[1])
  `TK_COVER(pair_one_window, pair_in_i1 && i1_fetch[0].pa_window == i1_fetch[1].pa_window)
  `TK_COVER(pair_two_lines, pair_in_i1 && i1_line[0] != i1_line[1])
  `TK_COVER(pair_older_delivered_alone, deliver_hit[0] && i2_valid_q[1] && !deliver_hit[1])
  `TK_COVER(pair_fill_forwards_both, forward_valid[1])
`endif

endmodule
