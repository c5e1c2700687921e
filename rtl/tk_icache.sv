// Instruction cache: 64 KiB, 4 ways, way prediction, parity, L2 fill and snoop.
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
    input  logic   fetch_valid_i,
    output logic   fetch_ready_o,
    input  fetch_t fetch_i,
    input  logic   wake_first_i,   // this fetch is the first after a wake and goes ahead of a snoop
    input  logic   data_clk_en_i,  // clock enable of the data RAMs

    // WINDOWS TO THE ALIGNER
    output logic    window_valid_o,
    output window_t window_o,
    input  logic    window_credit_i,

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
    output logic     ic_data_read_o,
    output logic     parity_error_o,
    output logic     snoop_hit_o,
    output errinfo_t errinfo_o,

    // PATH CONTROLLER
    output logic miss_open_o,  // a miss is held or owed beats, a poisoned one included
    output logic fill_write_o  // a fill writes the data RAMs this cycle
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned CREDIT_W = $clog2(FETCH_BUF_DEPTH + 1);

  // PA WINDOW FIELDS
  localparam int unsigned SET_LSB = 1;  // bit 0 is the half line
  localparam int unsigned TAG_LSB = SET_LSB + IC_SET_W;

  function automatic logic [IC_WAYS-1:0] way_onehot(logic [IC_WAY_W-1:0] way);
    return IC_WAYS'(1'b1) << way;
  endfunction

  function automatic logic [IC_WAY_W-1:0] lowest_way(logic [IC_WAYS-1:0] ways);
    logic [IC_WAY_W-1:0] way = '0;
    for (int i = IC_WAYS - 1; i >= 0; i--) begin
      if (ways[i]) begin
        way = IC_WAY_W'(unsigned'(i));
      end
    end
    return way;
  endfunction

  // UNIT SIGNALS
  logic [IC_WAY_W-1:0] predict_way;
  logic [IC_WAYS-1:0] lookup_valid;
  logic [IC_WAY_W-1:0] lookup_lru_way;
  logic [IC_WAYS-1:0] snoop_valid;

  logic [BANKS-1:0][IC_WAYS-1:0] tag_en;
  logic tag_we;
  logic [IC_SET_W-1:0] tag_set;
  logic [BANKS-1:0][IC_WAYS-1:0][IC_TAG_W-1:0] tag_bank_rdata;
  logic [BANKS-1:0][IC_WAYS-1:0] tag_bank_parity_ok;
  logic [IC_WAYS-1:0][IC_TAG_W-1:0] tag_rdata;
  logic [IC_WAYS-1:0] tag_parity_ok;
  logic [IC_WAYS-1:0][IC_TAG_W-1:0] snoop_tag_rdata;
  logic [IC_WAYS-1:0] snoop_tag_parity_ok;
  logic [BANKS-1:0][IC_WAYS-1:0] data_en;
  logic data_we;
  logic [IC_SET_W-1:0] data_set;
  logic [BANKS-1:0][IC_SET_W-2:0] tag_row;
  logic [BANKS-1:0][IC_SET_W-1:0] data_row;
  logic data_bank;
  logic [BANKS-1:0][WINDOW_BITS-1:0] data_bank_rdata;
  logic [BANKS-1:0] data_bank_parity_ok;
  logic [WINDOW_BITS-1:0] data_rdata;
  logic data_parity_ok;

  logic miss_start;
  logic [IC_WAY_W-1:0] miss_start_victim;
  logic miss_busy;
  logic miss_stall;
  pa_line_t miss_line;
  logic [IC_WAY_W-1:0] miss_victim;
  logic miss_snoop_poison;
  logic fence_flash;
  logic fill_write;
  logic fill_write_tag;
  logic fill_write_row;
  logic [WINDOW_BITS-1:0] fill_write_data;
  logic fill_grant;
  logic install;
  logic forward_valid;
  fetch_t forward_fetch;
  logic [WINDOW_BITS-1:0] forward_data;
  logic forward_error;

  logic snoop_request;
  logic snoop_urgent;
  logic snoop_yield;  // an urgent snoop waits one cycle for the first fetch after a wake
  logic snoop_first;
  logic snoop_grant;
  pa_line_t snoop_line;
  logic snoop_evict_valid;
  logic [IC_WAYS-1:0] snoop_evict_ways;
  logic snoop_hit;
  logic snoop_parity_error;
  logic [IC_WAY_W-1:0] snoop_error_way;

  // PIPELINE STATE
  logic [CREDIT_W-1:0] credits_q;
  logic drop_q;  // after a fault window, until the next flush

  logic replay_valid_q;
  logic replay_wait_q;  // a miss that waits for the miss unit to free up
  logic [IC_WAY_W-1:0] replay_way_q;
  fetch_t replay_fetch_q;

  logic held_valid_q;  // younger block squashed at I1 behind a replay or miss
  fetch_t held_fetch_q;

  logic i2_valid_q;
  logic i2_pass_q;  // translation fault, no array access
  logic [IC_WAY_W-1:0] i2_way_q;
  fetch_t i2_fetch_q;

  // SLOT ARBITRATION
  // Fill writes come first, then a snoop that has waited its limit, then
  // fetches. A younger snoop takes a slot with no fetch and no tag write.
  // The first fetch after a wake goes ahead of an urgent snoop, so that the
  // wake bound holds. No fill is open then, because the path sleeps only
  // with no miss open, and the snoop takes the next slot.
  logic fetch_slot;
  logic fetch_accept;
  logic new_go;
  logic replay_ready;
  logic held_ready;
  logic i1_go;
  logic i1_read;
  logic i1_pass;
  fetch_t i1_fetch;
  logic [IC_WAY_W-1:0] i1_way;
  logic [IC_SET_W-1:0] i1_set;

  assign snoop_yield = snoop_urgent && wake_first_i && fetch_valid_i;
  assign snoop_first = snoop_urgent && !snoop_yield;
  assign fetch_slot = !fill_write && !snoop_first;
  assign fetch_ready_o = rst_ni && (drop_q || (credits_q != '0 && !replay_valid_q &&
      !held_valid_q && !miss_stall && fetch_slot));
  assign fetch_accept = fetch_valid_i && fetch_ready_o;
  assign new_go = fetch_accept && !drop_q;
  assign replay_ready = replay_valid_q && !(replay_wait_q && miss_busy);
  assign held_ready = held_valid_q && !replay_valid_q && !miss_stall;
  assign i1_go = fetch_slot && (replay_ready || held_ready || new_go);

  always_comb begin
    if (replay_ready) begin
      i1_fetch = replay_fetch_q;
    end else if (held_ready) begin
      i1_fetch = held_fetch_q;
    end else begin
      i1_fetch = fetch_i;
    end
  end

  assign i1_set = i1_fetch.pa_window[TAG_LSB-1:SET_LSB];
  assign i1_way = (replay_ready && !replay_wait_q) ? replay_way_q : predict_way;
  assign i1_pass = i1_fetch.fault != FAULT_NONE;
  assign i1_read = i1_go && !i1_pass;

  assign fill_grant = fill_write && !(fill_write_tag && snoop_first);
  assign install = fill_grant && fill_write_tag;
  assign snoop_grant = snoop_request &&
      (snoop_first || (!i1_go && !(fill_write && fill_write_tag)));

  // ARRAY PORTS
  logic [IC_SET_W-1:0] miss_set;

  assign miss_set = miss_line[IC_SET_W-1:0];

  always_comb begin
    tag_en  = '0;
    tag_we  = 1'b0;
    tag_set = i1_set;
    if (install) begin
      tag_we = 1'b1;
      tag_set = miss_set;
      tag_en[tag_set[0]] = way_onehot(miss_victim);
    end else if (snoop_grant) begin
      tag_set = snoop_line[IC_SET_W-1:0];
      tag_en[tag_set[0]] = '1;
    end else if (i1_read) begin
      tag_en[tag_set[0]] = '1;
    end
  end

  always_comb begin
    data_en   = '0;
    data_we   = 1'b0;
    data_set  = i1_set;
    data_bank = i1_fetch.pa_window[0];
    if (fill_grant) begin
      data_set = miss_set;
      data_bank = fill_write_row;
      data_we = 1'b1;
      data_en[data_bank] = way_onehot(miss_victim);
    end else if (i1_read) begin
      data_en[data_bank] = way_onehot(i1_way);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_row
    assign tag_row[bank]  = tag_set[IC_SET_W-1:1];
    assign data_row[bank] = data_set;
  end

  assign ic_data_read_o = i1_read;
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
      .tag_o           (tag_bank_rdata),
      .tag_parity_ok_o (tag_bank_parity_ok),
      .data_en_i       (data_en),
      .data_we_i       (data_we),
      .data_row_i      (data_row),
      .data_wdata_i    (fill_write_data),
      .data_o          (data_bank_rdata),
      .data_parity_ok_o(data_bank_parity_ok)
  );

  // I2 LOOKUP
  logic [IC_SET_W-1:0] i2_set;
  logic [IC_TAG_W-1:0] i2_tag;
  pa_line_t i2_line;
  logic [IC_WAYS-1:0] i2_way_onehot;
  logic [IC_WAYS-1:0] match_ways;
  logic [IC_WAYS-1:0] good_ways;
  logic [IC_WAYS-1:0] tag_error_ways;
  logic [IC_WAYS-1:0] error_ways;
  logic [IC_WAYS-1:0] other_ways;
  logic i2_lookup;
  logic i2_live;
  logic predicted_good;
  logic data_error;
  logic hit;
  logic deliver_hit;
  logic deliver_pass;
  logic do_replay;
  logic do_miss;
  logic miss_wait;
  logic i2_redo;

  assign i2_set = i2_fetch_q.pa_window[TAG_LSB-1:SET_LSB];
  assign i2_tag = i2_fetch_q.pa_window[PA_WINDOW_W-1:TAG_LSB];
  assign i2_line = i2_fetch_q.pa_window[PA_WINDOW_W-1:SET_LSB];
  assign i2_way_onehot = way_onehot(i2_way_q);

  assign tag_rdata = tag_bank_rdata[i2_set[0]];
  assign tag_parity_ok = tag_bank_parity_ok[i2_set[0]];
  assign snoop_tag_rdata = tag_bank_rdata[snoop_line[0]];
  assign snoop_tag_parity_ok = tag_bank_parity_ok[snoop_line[0]];
  assign data_rdata = data_bank_rdata[i2_fetch_q.pa_window[0]];
  assign data_parity_ok = data_bank_parity_ok[i2_fetch_q.pa_window[0]];

  always_comb begin
    for (int way = 0; way < IC_WAYS; way++) begin
      match_ways[way] = lookup_valid[way] && tag_rdata[way] == i2_tag;
    end
  end

  // Every valid way with bad tag parity, and the predicted way's row with bad
  // data parity, is invalidated. An upset can make a tag miss its own line,
  // so a failing way is dropped whether it matches or not. The lookup then
  // misses unless another way holds the line with good parity.
  assign good_ways = match_ways & tag_parity_ok;
  assign tag_error_ways = lookup_valid & ~tag_parity_ok;
  assign predicted_good = |(good_ways & i2_way_onehot);
  assign data_error = predicted_good && !data_parity_ok;
  assign error_ways = tag_error_ways | (data_error ? i2_way_onehot : '0);
  assign other_ways = good_ways & ~i2_way_onehot;
  assign hit = predicted_good && !data_error;

  assign i2_lookup = i2_valid_q && !i2_pass_q;
  assign i2_live = i2_valid_q && !flush_i;
  assign deliver_hit = i2_live && !i2_pass_q && hit;
  assign deliver_pass = i2_live && i2_pass_q;
  assign do_replay = i2_live && !i2_pass_q && !hit && |other_ways;
  assign do_miss = i2_live && !i2_pass_q && !hit && !(|other_ways);
  assign miss_start = do_miss && !miss_busy;
  assign miss_wait = do_miss && miss_busy;
  assign i2_redo = do_replay || do_miss;

  // VICTIM
  logic [IC_WAYS-1:0] free_ways;
  logic victim_valid;

  assign free_ways = ~(lookup_valid & ~error_ways);
  assign miss_start_victim = |free_ways ? lowest_way(free_ways) : lookup_lru_way;
  assign victim_valid = !free_ways[miss_start_victim];

  // EVICTION NOTICES
  // Parity failures and the victim of a new miss come from I2, snoop hits
  // from the snoop compare. A snoop's tag read holds off I1 for a cycle, so
  // the two never meet. The valid bits clear in the notice cycle.
  logic [IC_WAYS-1:0] victim_evict;
  logic [IC_WAYS-1:0] i2_evict_ways;
  logic i2_parity_error;
  logic evict_valid_q;
  logic [IC_SET_W-1:0] evict_set_q;
  logic [IC_WAYS-1:0] evict_ways_q;
  logic parity_error_q;
  logic snoop_hit_q;
  errinfo_t errinfo_q;

  assign i2_parity_error = i2_lookup && |error_ways;
  assign victim_evict = (miss_start && victim_valid) ? way_onehot(miss_start_victim) : '0;
  assign i2_evict_ways = (i2_lookup ? error_ways : '0) | victim_evict;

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
        evict_set_q  <= i2_set;
        evict_ways_q <= i2_evict_ways;
      end else if (snoop_evict_valid) begin
        evict_set_q  <= snoop_line[IC_SET_W-1:0];
        evict_ways_q <= snoop_evict_ways;
      end
      parity_error_q <= i2_parity_error || snoop_parity_error;
      snoop_hit_q <= snoop_hit;
      if (i2_parity_error) begin
        errinfo_q.valid <= 1'b1;
        errinfo_q.data  <= !(|tag_error_ways);
        errinfo_q.way   <= |tag_error_ways ? lowest_way(tag_error_ways) : i2_way_q;
        errinfo_q.line  <= i2_line;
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
      .snoop_set_i     (snoop_line[IC_SET_W-1:0]),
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
      .train_set_i     (i2_set),
      .train_way_i     (lowest_way(other_ways))
  );

  // MISS UNIT
  tk_icache_miss u_miss (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (miss_start),
      .start_fetch_i  (i2_fetch_q),
      .start_victim_i (miss_start_victim),
      .busy_o         (miss_busy),
      .stall_o        (miss_stall),
      .line_o         (miss_line),
      .victim_o       (miss_victim),
      .snoop_probe_i  (snoop_grant),
      .snoop_line_i   (snoop_line),
      .snoop_poison_o (miss_snoop_poison),
      .fence_poison_i (fence_flash),
      .l2_req_valid_o (l2_req_valid_o),
      .l2_req_ready_i (l2_req_ready_i),
      .l2_req_line_o  (l2_req_line_o),
      .l2_fill_valid_i(l2_fill_valid_i),
      .l2_fill_data_i (l2_fill_data_i),
      .l2_fill_error_i(l2_fill_error_i),
      .write_valid_o  (fill_write),
      .write_tag_o    (fill_write_tag),
      .write_row_o    (fill_write_row),
      .write_data_o   (fill_write_data),
      .write_grant_i  (fill_grant),
      .forward_valid_o(forward_valid),
      .forward_fetch_o(forward_fetch),
      .forward_data_o (forward_data),
      .forward_error_o(forward_error)
  );

  // SNOOP UNIT
  // After a snoop's ack no micro-op built from the old bytes can be delivered.
  // The way is invalidated and its notice sent in the cycle of the FTQ check,
  // and lookups already mask the clear in that cycle. A fill of the line open
  // at the tag read is poisoned, so it is neither installed nor forwarded.
  // Every block that read the line earlier is still retained by the FTQ,
  // whose check resyncs it before the ack goes out.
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
      .tag_i               (snoop_tag_rdata),
      .tag_parity_ok_i     (snoop_tag_parity_ok),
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

  // REPLAY AND HELD BLOCKS
  // A replay or miss at I2 pushes the block at I1 into the held register, so
  // blocks still leave in order. Neither register takes new fetches while full.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
      replay_wait_q  <= 1'b0;
      held_valid_q   <= 1'b0;
    end else if (flush_i) begin
      replay_valid_q <= 1'b0;
      replay_wait_q  <= 1'b0;
      held_valid_q   <= 1'b0;
    end else begin
      if (do_replay || miss_wait) begin
        replay_valid_q <= 1'b1;
        replay_wait_q  <= miss_wait;
      end else if (i1_go && replay_ready) begin
        replay_valid_q <= 1'b0;
        replay_wait_q  <= 1'b0;
      end

      if (forward_valid && forward_error) begin
        held_valid_q <= 1'b0;
      end else if (i2_redo && i1_go) begin
        held_valid_q <= 1'b1;
      end else if (i1_go && held_ready) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_replay || miss_wait) begin
      replay_fetch_q <= i2_fetch_q;
      replay_way_q   <= lowest_way(other_ways);
    end
    if (i2_redo && i1_go) begin
      held_fetch_q <= i1_fetch;
    end
  end

  // I2 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i2_valid_q <= 1'b0;
      i2_pass_q  <= 1'b0;
    end else begin
      i2_valid_q <= i1_go && !flush_i && !i2_redo;
      i2_pass_q  <= i1_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (i1_go) begin
      i2_fetch_q <= i1_fetch;
      i2_way_q   <= i1_way;
    end
  end

  // WINDOW OUTPUT
  logic window_valid_q;
  window_t window_q;
  window_t window_d;
  logic last_valid_q;  // a window since the last flush
  pa_line_t last_line_q;
  ic_ptr_t last_ptr_q;
  pa_line_t window_line_d;

  always_comb begin
    window_d = window_q;
    if (forward_valid) begin
      window_d.fetch = forward_fetch;
      window_d.data = forward_data;
      window_d.fault = forward_error ? FAULT_ACCESS : FAULT_NONE;
      window_d.ptr.set = miss_set;
      window_d.ptr.way = miss_victim;
    end else if (deliver_pass) begin
      window_d.fetch = i2_fetch_q;
      window_d.data  = '0;
      window_d.fault = i2_fetch_q.fault;
      window_d.ptr   = '0;
    end else begin
      window_d.fetch = i2_fetch_q;
      window_d.data = data_rdata;
      window_d.fault = FAULT_NONE;
      window_d.ptr.set = i2_set;
      window_d.ptr.way = i2_way_q;
    end
    window_line_d = window_d.fetch.pa_window[PA_WINDOW_W-1:SET_LSB];
    window_d.prev_valid = last_valid_q && window_d.fault == FAULT_NONE &&
        last_line_q != window_line_d;
    window_d.prev_ptr = window_d.prev_valid ? last_ptr_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
      last_valid_q   <= 1'b0;
    end else begin
      window_valid_q <= forward_valid || deliver_hit || deliver_pass;
      if (flush_i) begin
        last_valid_q <= 1'b0;
      end else if (forward_valid || deliver_hit || deliver_pass) begin
        last_valid_q <= window_d.fault == FAULT_NONE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (forward_valid || deliver_hit || deliver_pass) begin
      window_q <= window_d;
      last_line_q <= window_line_d;
      last_ptr_q <= window_d.ptr;
    end
  end

  assign window_valid_o = window_valid_q;
  assign window_o = window_q;

  // CREDITS AND FAULT DROP
  // A flush refills the credits because the aligner empties at the same edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(FETCH_BUF_DEPTH);
      drop_q <= 1'b0;
    end else if (flush_i) begin
      credits_q <= CREDIT_W'(FETCH_BUF_DEPTH);
      drop_q <= 1'b0;
    end else begin
      credits_q <= credits_q - CREDIT_W'(new_go) + CREDIT_W'(window_credit_i);
      if ((new_go && fetch_i.fault != FAULT_NONE) || (forward_valid && forward_error)) begin
        drop_q <= 1'b1;
      end
    end
  end

  // FENCE.I
  // The flash clear sends no eviction notice, because a notice names one set.
  // The micro-op cache clears itself on the same fence.i.
  typedef enum logic [1:0] {
    FENCE_IDLE,
    FENCE_FLASH,   // valid bits clear, the open miss is poisoned
    FENCE_RESYNC,  // resync requested
    FENCE_DONE
  } fence_state_e;

  fence_state_e fence_q;
  fence_state_e fence_d;

  always_comb begin
    fence_d = fence_q;
    case (fence_q)
      FENCE_IDLE: begin
        if (fencei_valid_i && fencei_ready_o) begin
          fence_d = FENCE_FLASH;
        end
      end
      FENCE_FLASH, FENCE_RESYNC: begin
        fence_d = resync_valid_i ? FENCE_DONE : FENCE_RESYNC;
      end
      FENCE_DONE: fence_d = FENCE_IDLE;
      default: fence_d = FENCE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= FENCE_IDLE;
    end else begin
      fence_q <= fence_d;
    end
  end

  assign fencei_ready_o = rst_ni && fence_q == FENCE_IDLE;
  assign fence_flash = fence_q == FENCE_FLASH;
  assign fencei_flash_o = fence_flash;
  assign fencei_resync_req_o = fence_q == FENCE_FLASH || fence_q == FENCE_RESYNC;
  assign fencei_done_o = fence_q == FENCE_DONE;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [IC_SETS-1:0][IC_WAYS-1:0][1:0] rows_written_q;
  logic fetch_stalled;

  assign fetch_stalled = fetch_valid_i && !fetch_ready_o && !flush_i;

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
        rows_written_q[i2_set][miss_start_victim] <= '0;
      end
      if (fill_grant) begin
        rows_written_q[miss_set][miss_victim][fill_write_row] <= 1'b1;
      end
    end
  end

  `TK_ASSERT(valid_after_rows,
             install |-> rows_written_q[miss_set][miss_victim][0] && fill_write_row)
  `TK_ASSERT(credits_in_range, credits_q <= CREDIT_W'(FETCH_BUF_DEPTH))
  `TK_ASSERT(credit_taken_when_held, new_go |-> credits_q != '0)
  `TK_ASSERT(credit_return_room,
             (window_credit_i && !flush_i && !new_go) |-> credits_q < CREDIT_W'(FETCH_BUF_DEPTH))
  `TK_ASSERT(one_notice_source, !(|i2_evict_ways && snoop_evict_valid))
  `TK_ASSERT(one_window_source, !(forward_valid && (deliver_hit || deliver_pass)))
  `TK_ASSERT(replay_not_redone, !(i1_go && replay_ready && i2_redo))
  `TK_ASSERT(one_good_way, $onehot0(good_ways) || !i2_lookup)
  `TK_ASSERT(slot_shared_safely, !(i1_go && (fill_grant || snoop_grant)))
  `TK_ASSERT(first_fetch_no_fill, wake_first_i && fetch_valid_i |-> !fill_write)
  `TK_ASSERT(fill_needs_miss, fill_write |-> miss_busy)
  `TK_ASSERT(miss_request_when_busy, l2_req_valid_o |-> miss_busy)
  `TK_ASSERT(fetch_held, fetch_stalled |=> (fetch_valid_i || flush_i))
  `TK_ASSERT(fetch_stable, fetch_stalled |=> ($stable(fetch_i) || flush_i))
  `TK_ASSERT_HOLD(fencei_held, fencei_valid_i, fencei_ready_o)
  `TK_ASSERT_HOLD(resync_request_held, fencei_resync_req_o, resync_valid_i)
  `TK_ASSERT_KNOWN(window_valid_known, window_valid_o)
  `TK_ASSERT_KNOWN(window_known, window_valid_o ? window_o : '0)
  `TK_ASSERT_KNOWN(evict_known, evict_valid_o ? {evict_set_o, evict_ways_o} : '0)
  `TK_ASSERT_KNOWN(ready_known, {fetch_ready_o, l2_snoop_ready_o, fencei_ready_o})
  `TK_COVER(first_fetch_beats_snoop, snoop_yield && i1_go)
`endif

endmodule
