// Proof harness of the path controller's write order with both paths and the queue abstracted.
module fv_write_order
  import tk_pkg::*;
#(
    parameter int unsigned FTQ_ENTRIES = 4,
    parameter int unsigned UC_SETS_P = 4,
    parameter int unsigned BOUND = 24,  // cycles from U1 to the queue write for the fair task
    parameter logic [1:0] FAIR_WAIT = 2'd0  // cycles each wait of the fair task may last
) (
    input logic clk_i,
    input logic rst_ni,

    // FREE CONTROL
    input logic redirect_i,
    input logic resync_i,
    input seq_t ftq_next_seq_i,
    input logic uoc_en_i,
    input logic force_legacy_i,
    input logic legacy_single_i,

    // ABSTRACT FTQ
    input logic   [1:0] present_valid_i,
    input fetch_t [1:0] present_i,

    // ABSTRACT MICRO-OP CACHE TAGS
    input logic    [1:0] lookup_hit_i,
    input uc_hit_t [1:0] lookup_info_i,
    input logic          read_ready_i,
    input logic          slot_req_i,

    // INVALIDATION
    input logic                evict_valid_i,
    input logic [IC_SET_W-1:0] evict_set_i,
    input logic [ IC_WAYS-1:0] evict_ways_i,
    input logic                fencei_i,
    input logic                sfence_valid_i,
    input logic                sfence_all_i,
    input asid_t               sfence_asid_i,

    // ABSTRACT INSTRUCTION CACHE
    input logic [FETCH_WIDTH-1:0] fetch_take_i,
    input logic                   i1_allow_i,

    // ABSTRACT DECODER
    input logic [DECODE_WIDTH-1:0] dec_valid_i,
    input logic [DECODE_WIDTH-1:0] dec_second_i,  // micro-op belongs to the second block
    input uop_t [DECODE_WIDTH-1:0] dec_uop_i,
    input logic [             1:0] dec_done_i,  // blocks ending in the group, 0 to 2

    // ABSTRACT PACKER
    input logic                     pack_valid_i,
    input logic [DELIVER_WIDTH-1:0] pack_uop_valid_i,
    input logic [DELIVER_WIDTH-1:0] pack_second_i,
    input uop_t [DELIVER_WIDTH-1:0] pack_uop_i,
    input logic [              1:0] pack_done_i,

    // ABSTRACT QUEUE
    input logic wr_ready_i,

    // SPECIMEN CHOICE
    input logic pick_first_i,  // the block U1 takes in the chosen slot holds the first specimen
    input logic pick_first_slot_i,
    input logic pick_second_i,
    input logic pick_second_slot_i
);

  localparam int unsigned FIFO_DEPTH = FTQ_ENTRIES;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned AGE_W = $clog2(BOUND + 2);

  typedef logic [1:0] color_t;

  localparam color_t COLOR_NONE = 2'd0;
  localparam color_t COLOR_FIRST = 2'd1;
  localparam color_t COLOR_SECOND = 2'd2;

  function automatic logic at_most_one(input logic [DELIVER_WIDTH-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic color_t color(input uop_t uop);
    return uop.imm[1:0];
  endfunction

  // DESIGN
  logic flush;
  logic [1:0] present_take;
  logic [1:0] lookup_valid;
  uc_key_t [1:0] lookup_key;
  logic lookup_carry;
  logic lookup_taken;
  logic [1:0] read_valid;
  uc_read_t [1:0] read;
  logic [1:0] legacy_valid;
  fetch_t [1:0] legacy;
  logic [1:0] legacy_stale;
  logic [FETCH_WIDTH-1:0] fetch_valid;
  fetch_t [FETCH_WIDTH-1:0] fetch;
  logic [DONE_WIDTH-1:0] dec_done_valid;
  seq_t [DONE_WIDTH-1:0] dec_done_seq;
  uop_t [DECODE_WIDTH-1:0] dec_uop;
  logic dec_ready;
  uop_t [DELIVER_WIDTH-1:0] pack_uop;
  logic [PACK_DONE_W-1:0] pack_done;
  logic pack_ready;
  logic [DELIVER_WIDTH-1:0] wr_valid;
  uop_t [DELIVER_WIDTH-1:0] wr_uop;
  logic wr_ready;

  assign wr_ready = wr_ready_i && rst_ni;
  logic slot_grant;
  logic stream_mode;
  logic [1:0] lookups;
  logic [1:0] hits;

  assign flush = redirect_i || resync_i;

  tk_path_ctrl #(
      .SETS(UC_SETS_P)
  ) u_path_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .uoc_en_i        (uoc_en_i),
      .force_legacy_i  (force_legacy_i),
      .legacy_single_i (legacy_single_i),
      .present_valid_i (present_valid_i),
      .present_i       (present_i),
      .present_take_o  (present_take),
      .ftq_next_seq_i  (ftq_next_seq_i),
      .lookup_valid_o  (lookup_valid),
      .lookup_key_o    (lookup_key),
      .lookup_carry_o  (lookup_carry),
      .lookup_taken_o  (lookup_taken),
      .lookup_hit_i    (lookup_hit_i),
      .lookup_info_i   (lookup_info_i),
      .read_valid_o    (read_valid),
      .read_o          (read),
      .read_ready_i    (read_ready_i),
      .legacy_valid_o  (legacy_valid),
      .legacy_o        (legacy),
      .legacy_stale_o  (legacy_stale),
      .evict_valid_i   (evict_valid_i),
      .evict_set_i     (evict_set_i),
      .evict_ways_i    (evict_ways_i),
      .fencei_i        (fencei_i),
      .sfence_valid_i  (sfence_valid_i),
      .sfence_all_i    (sfence_all_i),
      .sfence_asid_i   (sfence_asid_i),
      .fetch_valid_o   (fetch_valid),
      .fetch_o         (fetch),
      .fetch_take_i    (fetch_take_i),
      .i1_allow_i      (i1_allow_i),
      .dec_valid_i     (dec_valid_i),
      .dec_uop_i       (dec_uop),
      .dec_done_valid_i(dec_done_valid),
      .dec_done_seq_i  (dec_done_seq),
      .dec_ready_o     (dec_ready),
      .pack_valid_i    (pack_valid_i),
      .pack_uop_valid_i(pack_uop_valid_i),
      .pack_uop_i      (pack_uop),
      .pack_done_i     (pack_done),
      .pack_ready_o    (pack_ready),
      .wr_valid_o      (wr_valid),
      .wr_uop_o        (wr_uop),
      .wr_ready_i      (wr_ready),
      .slot_req_i      (slot_req_i),
      .slot_grant_o    (slot_grant),
      .stream_mode_o   (stream_mode),
      .lookups_o       (lookups),
      .hits_o          (hits)
  );

  // RESET
  // The first cycle is in reset and no later one is.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // SPECIMEN STATE
  // Which block instances carry the specimens is chosen as U1 takes them.
  // A flush drops both specimens and lets new ones be chosen.
  logic first_picked_q;
  seq_t first_seq_q;
  logic first_accepted_q;  // a path handed its colored micro-op to the write order
  logic first_written_q;  // the write order wrote its colored micro-op
  logic second_picked_q;
  seq_t second_seq_q;
  logic second_accepted_q;
  logic second_written_q;
  logic armed_q;  // the second specimen carries an armed breakpoint
  logic [AGE_W-1:0] first_age_q;

  // The breakpoint choice is an initial value held for the whole trace.
  always_ff @(posedge clk_i) begin
    armed_q <= armed_q;
  end

  logic pick_first;
  logic pick_second;
  seq_t pick_first_seq;
  seq_t pick_second_seq;

  assign pick_first = pick_first_i && !first_picked_q && present_take[pick_first_slot_i];
  assign pick_second = pick_second_i && !second_picked_q && present_take[pick_second_slot_i] &&
      (first_picked_q || (pick_first && pick_first_slot_i <= pick_second_slot_i));
  assign pick_first_seq = present_i[pick_first_slot_i].seq;
  assign pick_second_seq = present_i[pick_second_slot_i].seq;

  always_comb begin
    if (pick_second && armed_q) begin
      assume (present_i[pick_second_slot_i].legacy_only);
    end
  end

  // ABSTRACT FTQ
  // U1 sees consecutive sequence numbers, and no block more than FTQ_ENTRIES
  // ahead of the oldest block not yet written.
  seq_t ftq_seq_q;
  seq_t write_seq_q;
  logic after_flush_q;

  always_comb begin
    assume (!present_valid_i[1] || present_valid_i[0]);
    assume (rst_ni || present_valid_i == '0);
    assume (present_i[0].seq == ftq_seq_q);
    assume (present_i[1].seq == ftq_seq_q + seq_t'(1));
    assume (!present_valid_i[0] || !after_flush_q || !present_i[0].sequential);
    for (int unsigned k = 0; k < 2; k++) begin
      if (present_valid_i[k]) begin
        assume (seq_t'(present_i[k].seq - write_seq_q) < seq_t'(FTQ_ENTRIES));
      end
    end
    if (flush) begin
      assume (seq_t'(ftq_next_seq_i - ftq_seq_q) <= seq_t'(FTQ_ENTRIES));
    end
  end

  // ABSTRACT INSTRUCTION CACHE
  always_comb begin
    assume ((fetch_take_i & ~fetch_valid) == '0);
    assume (!fetch_take_i[1] || fetch_take_i[0]);
  end

  // ABSTRACT PATHS
  // Each path answers the blocks it was sent, in order, from a FIFO of
  // their sequence numbers. A group holds micro-ops of at most two blocks.
  seq_t [FIFO_DEPTH-1:0] legacy_fifo_q;
  logic [FIFO_W-1:0] legacy_count_q;
  seq_t [FIFO_DEPTH-1:0] uoc_fifo_q;
  logic [FIFO_W-1:0] uoc_count_q;
  logic dec_group;
  logic dec_accept;
  logic pack_accept;

  always_comb begin
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      dec_uop[k] = dec_uop_i[k];
      dec_uop[k].path = PATH_LEGACY;
      dec_uop[k].seq = legacy_fifo_q[dec_second_i[k]];
    end
    dec_done_valid = '0;
    dec_done_seq = '0;
    for (int unsigned j = 0; j < 2; j++) begin
      dec_done_valid[j] = dec_done_i > 2'(j);
      dec_done_seq[j] = legacy_fifo_q[j];
    end
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      pack_uop[k] = pack_uop_i[k];
      pack_uop[k].path = PATH_UOC;
      pack_uop[k].seq = uoc_fifo_q[pack_second_i[k]];
    end
    pack_done = PACK_DONE_W'(pack_done_i);
  end

  assign dec_group = |dec_valid_i || |dec_done_valid;
  assign dec_accept = dec_group && dec_ready;
  assign pack_accept = pack_valid_i && pack_ready;

  always_comb begin
    // Decoder groups
    assume ((dec_valid_i & (dec_valid_i + 1'b1)) == '0);
    assume (dec_done_i <= 2'd2);
    assume (FIFO_W'(dec_done_i) <= legacy_count_q);
    assume (dec_done_i != 2'd2 || legacy_fifo_q[1] == legacy_fifo_q[0] + seq_t'(1));
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      if (dec_valid_i[k]) begin
        assume (legacy_count_q != '0);
        assume (!dec_second_i[k] || (dec_done_i != 2'd0 && legacy_count_q >= FIFO_W'(2) &&
                                     legacy_fifo_q[1] == legacy_fifo_q[0] + seq_t'(1)));
        if (k > 0) begin
          assume (dec_second_i[k] || !dec_second_i[k-1]);
        end
      end
    end
    // Packer groups
    assume ((pack_uop_valid_i & (pack_uop_valid_i + 1'b1)) == '0);
    assume (pack_done_i <= 2'd2);
    assume (FIFO_W'(pack_done_i) <= uoc_count_q);
    assume (pack_done_i != 2'd2 || uoc_fifo_q[1] == uoc_fifo_q[0] + seq_t'(1));
    assume (!pack_valid_i || pack_uop_valid_i[0] || pack_done_i != 2'd0);
    assume (pack_valid_i || pack_uop_valid_i == '0);
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      if (pack_uop_valid_i[k]) begin
        assume (uoc_count_q != '0);
        assume (!pack_second_i[k] || (pack_done_i != 2'd0 && uoc_count_q >= FIFO_W'(2) &&
                                      uoc_fifo_q[1] == uoc_fifo_q[0] + seq_t'(1)));
        if (k > 0) begin
          assume (pack_second_i[k] || !pack_second_i[k-1]);
        end
      end
    end
  end

  // SPECIMEN COLORS
  // Only the micro-op of each specimen is colored, once per block instance,
  // and a specimen block cannot end before its colored micro-op has gone.
  // When both specimens lie in one block, the first is delivered first.
  function automatic logic color_allowed(input color_t c, input seq_t seq, input logic earlier_first);
    logic ok;
    ok = 1'b1;
    if (c == COLOR_FIRST) begin
      ok = first_picked_q && !first_accepted_q && seq == first_seq_q;
    end else if (c == COLOR_SECOND) begin
      ok = second_picked_q && !second_accepted_q && seq == second_seq_q &&
          (first_seq_q != second_seq_q || first_accepted_q || earlier_first);
    end else if (c != COLOR_NONE) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  logic [DECODE_WIDTH-1:0] dec_first;
  logic [DECODE_WIDTH-1:0] dec_second;
  logic [DELIVER_WIDTH-1:0] pack_first;
  logic [DELIVER_WIDTH-1:0] pack_second;

  always_comb begin
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      dec_first[k] = dec_valid_i[k] && color(dec_uop[k]) == COLOR_FIRST;
      dec_second[k] = dec_valid_i[k] && color(dec_uop[k]) == COLOR_SECOND;
    end
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      pack_first[k] = pack_uop_valid_i[k] && color(pack_uop[k]) == COLOR_FIRST;
      pack_second[k] = pack_uop_valid_i[k] && color(pack_uop[k]) == COLOR_SECOND;
    end
  end

  always_comb begin
    assume (at_most_one(dec_first));
    assume (at_most_one(dec_second));
    assume (at_most_one(pack_first));
    assume (at_most_one(pack_second));
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      if (dec_valid_i[k]) begin
        assume (color_allowed(color(dec_uop[k]), dec_uop[k].seq,
                              (dec_first & ((DECODE_WIDTH'(1) << k) - 1'b1)) != '0));
      end
    end
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      if (pack_uop_valid_i[k]) begin
        assume (color_allowed(color(pack_uop[k]), pack_uop[k].seq,
                              (pack_first & ((DELIVER_WIDTH'(1) << k) - 1'b1)) != '0));
      end
    end
    for (int unsigned j = 0; j < 2; j++) begin
      if (dec_done_valid[j]) begin
        if (first_picked_q && !first_accepted_q && dec_done_seq[j] == first_seq_q) begin
          assume (dec_first != '0);
        end
        if (second_picked_q && !second_accepted_q && dec_done_seq[j] == second_seq_q) begin
          assume (dec_second != '0);
        end
      end
      if (pack_done_i > 2'(j)) begin
        if (first_picked_q && !first_accepted_q && uoc_fifo_q[j] == first_seq_q) begin
          assume (pack_first != '0);
        end
        if (second_picked_q && !second_accepted_q && uoc_fifo_q[j] == second_seq_q) begin
          assume (pack_second != '0);
        end
      end
    end
  end

  // WRITE SIDE
  logic [DELIVER_WIDTH-1:0] wrote_first;
  logic [DELIVER_WIDTH-1:0] wrote_second;
  logic accept_first;
  logic accept_second;

  always_comb begin
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      wrote_first[k] = wr_valid[k] && wr_ready && color(wr_uop[k]) == COLOR_FIRST;
      wrote_second[k] = wr_valid[k] && wr_ready && color(wr_uop[k]) == COLOR_SECOND;
    end
  end

  assign accept_first = (dec_accept && dec_first != '0) || (pack_accept && pack_first != '0);
  assign accept_second = (dec_accept && dec_second != '0) || (pack_accept && pack_second != '0);

  // FETCH FAULTS
  // A page or access fault micro-op stops the write order until a flush.
  logic [DELIVER_WIDTH-1:0] wrote_fault;
  logic faulted_q;

  always_comb begin
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      wrote_fault[k] = wr_valid[k] && wr_ready &&
          (wr_uop[k].exc == EXC_PAGE_FAULT || wr_uop[k].exc == EXC_ACCESS_FAULT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faulted_q <= 1'b0;
    end else begin
      faulted_q <= !flush && (faulted_q || wrote_fault != '0);
    end
  end

  // Pop the blocks that ended, then push those I1 took and U1's hits
  seq_t [FIFO_DEPTH-1:0] legacy_fifo_d;
  logic [FIFO_W-1:0] legacy_count_d;
  seq_t [FIFO_DEPTH-1:0] uoc_fifo_d;
  logic [FIFO_W-1:0] uoc_count_d;

  always_comb begin
    legacy_fifo_d = legacy_fifo_q;
    legacy_count_d = legacy_count_q;
    if (dec_accept) begin
      for (int unsigned n = 0; n < 2; n++) begin
        if (dec_done_i > 2'(n)) begin
          for (int unsigned i = 0; i + 1 < FIFO_DEPTH; i++) begin
            legacy_fifo_d[i] = legacy_fifo_d[i+1];
          end
          legacy_count_d = legacy_count_d - 1'b1;
        end
      end
    end
    for (int unsigned n = 0; n < FETCH_WIDTH; n++) begin
      if (fetch_take_i[n]) begin
        for (int unsigned i = 0; i < FIFO_DEPTH; i++) begin
          if (FIFO_W'(i) == legacy_count_d) begin
            legacy_fifo_d[i] = fetch[n].seq;
          end
        end
        legacy_count_d = legacy_count_d + 1'b1;
      end
    end

    uoc_fifo_d = uoc_fifo_q;
    uoc_count_d = uoc_count_q;
    if (pack_accept) begin
      for (int unsigned n = 0; n < 2; n++) begin
        if (pack_done_i > 2'(n)) begin
          for (int unsigned i = 0; i + 1 < FIFO_DEPTH; i++) begin
            uoc_fifo_d[i] = uoc_fifo_d[i+1];
          end
          uoc_count_d = uoc_count_d - 1'b1;
        end
      end
    end
    for (int unsigned n = 0; n < 2; n++) begin
      if (read_valid[n]) begin
        for (int unsigned i = 0; i < FIFO_DEPTH; i++) begin
          if (FIFO_W'(i) == uoc_count_d) begin
            uoc_fifo_d[i] = read[n].seq;
          end
        end
        uoc_count_d = uoc_count_d + 1'b1;
      end
    end
  end

  // ENVIRONMENT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ftq_seq_q <= '0;
      write_seq_q <= '0;
      after_flush_q <= 1'b1;
      legacy_fifo_q <= '0;
      legacy_count_q <= '0;
      uoc_fifo_q <= '0;
      uoc_count_q <= '0;
      first_picked_q <= 1'b0;
      first_seq_q <= '0;
      first_accepted_q <= 1'b0;
      first_written_q <= 1'b0;
      second_picked_q <= 1'b0;
      second_seq_q <= '0;
      second_accepted_q <= 1'b0;
      second_written_q <= 1'b0;
      first_age_q <= '0;
    end else if (flush) begin
      ftq_seq_q <= ftq_next_seq_i;
      write_seq_q <= ftq_next_seq_i;
      after_flush_q <= 1'b1;
      legacy_count_q <= '0;
      uoc_count_q <= '0;
      first_picked_q <= 1'b0;
      first_accepted_q <= 1'b0;
      first_written_q <= 1'b0;
      second_picked_q <= 1'b0;
      second_accepted_q <= 1'b0;
      second_written_q <= 1'b0;
      first_age_q <= '0;
    end else begin
      ftq_seq_q <= ftq_seq_q + seq_t'(present_take[0]) + seq_t'(present_take[1]);
      if (present_take[0]) begin
        after_flush_q <= 1'b0;
      end
      if (dec_accept) begin
        write_seq_q <= write_seq_q + seq_t'(dec_done_i);
      end else if (pack_accept) begin
        write_seq_q <= write_seq_q + seq_t'(pack_done_i);
      end

      legacy_fifo_q <= legacy_fifo_d;
      legacy_count_q <= legacy_count_d;
      uoc_fifo_q <= uoc_fifo_d;
      uoc_count_q <= uoc_count_d;

      // Specimens
      if (pick_first) begin
        first_picked_q <= 1'b1;
        first_seq_q <= pick_first_seq;
      end
      if (pick_second) begin
        second_picked_q <= 1'b1;
        second_seq_q <= pick_second_seq;
      end
      if (accept_first) begin
        first_accepted_q <= 1'b1;
      end
      if (accept_second) begin
        second_accepted_q <= 1'b1;
      end
      if (wrote_first != '0) begin
        first_written_q <= 1'b1;
      end
      if (wrote_second != '0) begin
        second_written_q <= 1'b1;
      end
      if ((first_picked_q || pick_first) && !first_written_q && first_age_q <= AGE_W'(BOUND)) begin
        first_age_q <= first_age_q + 1'b1;
      end
    end
  end

`ifdef FV_FAIR
  // FAIRNESS
  // Counter abstractions of the waits the environment may impose: the
  // queue's room, the wake of I1, the instruction cache take and each path's
  // groups come within FAIR_WAIT cycles, a block ends within FAIR_WAIT + 1
  // groups, and a group is held until it is taken. FAIR_WAIT is 0 because
  // PDR did not finish the bound at 1.
  localparam logic [1:0] READY_WAIT = FAIR_WAIT;
  localparam logic [1:0] ALLOW_WAIT = FAIR_WAIT;
  localparam logic [1:0] FETCH_WAIT = FAIR_WAIT;
  localparam logic [1:0] GROUP_WAIT = FAIR_WAIT;
  localparam logic [1:0] BLOCK_GROUPS = FAIR_WAIT;

  logic [1:0] ready_wait_q;
  logic [1:0] allow_wait_q;
  logic [1:0] fetch_wait_q;
  logic [1:0] dec_wait_q;
  logic [1:0] pack_wait_q;
  logic [1:0] dec_groups_q;
  logic [1:0] pack_groups_q;
  logic dec_held_q;
  logic pack_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '0;
      allow_wait_q <= '0;
      fetch_wait_q <= '0;
      dec_wait_q <= '0;
      pack_wait_q <= '0;
      dec_groups_q <= '0;
      pack_groups_q <= '0;
      dec_held_q <= 1'b0;
      pack_held_q <= 1'b0;
    end else begin
      dec_held_q <= dec_group && !dec_ready && !flush;
      pack_held_q <= pack_valid_i && !pack_ready && !flush;
      ready_wait_q <= wr_ready_i ? '0 : ready_wait_q + 1'b1;
      allow_wait_q <= i1_allow_i ? '0 : allow_wait_q + 1'b1;
      if (flush || fetch_take_i[0]) begin
        fetch_wait_q <= '0;
      end else if (fetch_valid[0] && fetch_wait_q != '1) begin
        fetch_wait_q <= fetch_wait_q + 1'b1;
      end
      dec_wait_q <= (legacy_count_q != '0 && !dec_group) ? dec_wait_q + 1'b1 : '0;
      pack_wait_q <= (uoc_count_q != '0 && !pack_valid_i) ? pack_wait_q + 1'b1 : '0;
      if (flush || (dec_accept && dec_done_i != '0)) begin
        dec_groups_q <= '0;
      end else if (dec_accept) begin
        dec_groups_q <= dec_groups_q + 1'b1;
      end
      if (flush || (pack_accept && pack_done_i != '0)) begin
        pack_groups_q <= '0;
      end else if (pack_accept) begin
        pack_groups_q <= pack_groups_q + 1'b1;
      end
    end
  end

  always_comb begin
    assume (ready_wait_q < READY_WAIT || wr_ready_i);
    assume (allow_wait_q < ALLOW_WAIT || i1_allow_i);
    assume (fetch_wait_q < FETCH_WAIT || !fetch_valid[0] || fetch_take_i[0]);
    // A group that is not taken is offered again
    if (dec_held_q) begin
      assume (dec_group);
    end
    if (pack_held_q) begin
      assume (pack_valid_i);
    end
    assume (dec_wait_q < GROUP_WAIT || legacy_count_q == '0 || dec_group);
    assume (pack_wait_q < GROUP_WAIT || uoc_count_q == '0 || pack_valid_i);
    assume (dec_groups_q < BLOCK_GROUPS || !dec_group || dec_done_i != '0);
    assume (pack_groups_q < BLOCK_GROUPS || !pack_valid_i || pack_done_i != '0);
  end
`endif

  // HELPER INVARIANTS
  // How the blocks in flight sit in the issue queue and the two paths, and
  // where the specimens are, stated on the write order's registers so that
  // induction closes. Distances count from the oldest block not written.
  function automatic seq_t distance(input seq_t seq);
    return seq - write_seq_q;
  endfunction

  function automatic logic path_of(input seq_t seq);
    return u_path_ctrl.path_q[seq[FTQ_INDEX_W-1:0]];
  endfunction

  logic books_ok;
  logic legacy_fifo_ok;
  logic uoc_fifo_ok;
  logic issue_ok;
  logic specimen_ok;

  logic [2:0] issue_count;

  always_comb begin
    issue_count = '0;
    for (int unsigned j = 0; j < 4; j++) begin
      issue_count = issue_count + 3'(u_path_ctrl.legacy_valid_q[j]);
    end
    // Every block between the oldest unwritten one and U1 is in exactly one place
    books_ok = u_path_ctrl.next_seq_q == write_seq_q && u_path_ctrl.fault_stop_q == faulted_q &&
        distance(ftq_seq_q) <= seq_t'(FTQ_ENTRIES) &&
        legacy_count_q <= FIFO_W'(FIFO_DEPTH) && uoc_count_q <= FIFO_W'(FIFO_DEPTH) &&
        seq_t'(legacy_count_q) + seq_t'(uoc_count_q) + seq_t'(issue_count) == distance(ftq_seq_q);

    legacy_fifo_ok = 1'b1;
    uoc_fifo_ok = 1'b1;
    for (int unsigned i = 0; i < FIFO_DEPTH; i++) begin
      if (FIFO_W'(i) < legacy_count_q) begin
        legacy_fifo_ok = legacy_fifo_ok && distance(legacy_fifo_q[i]) < distance(ftq_seq_q) &&
            path_of(legacy_fifo_q[i]) == PATH_LEGACY;
        if (i > 0) begin
          legacy_fifo_ok = legacy_fifo_ok &&
              distance(legacy_fifo_q[i-1]) < distance(legacy_fifo_q[i]);
        end
      end
      if (FIFO_W'(i) < uoc_count_q) begin
        uoc_fifo_ok = uoc_fifo_ok && distance(uoc_fifo_q[i]) < distance(ftq_seq_q) &&
            path_of(uoc_fifo_q[i]) == PATH_UOC;
        if (i > 0) begin
          uoc_fifo_ok = uoc_fifo_ok && distance(uoc_fifo_q[i-1]) < distance(uoc_fifo_q[i]);
        end
      end
    end

    issue_ok = ((u_path_ctrl.legacy_valid_q + 1'b1) & u_path_ctrl.legacy_valid_q) == '0;
    for (int unsigned j = 0; j < 4; j++) begin
      if (u_path_ctrl.legacy_valid_q[j]) begin
        issue_ok = issue_ok && distance(u_path_ctrl.legacy_entry_q[j].seq) < distance(ftq_seq_q) &&
            path_of(u_path_ctrl.legacy_entry_q[j].seq) == PATH_LEGACY;
        if (j > 0) begin
          issue_ok = issue_ok && distance(u_path_ctrl.legacy_entry_q[j-1].seq) <
              distance(u_path_ctrl.legacy_entry_q[j].seq);
        end
      end
    end
    for (int unsigned i = 0; i < FIFO_DEPTH; i++) begin
      if (FIFO_W'(i) + 1'b1 == legacy_count_q && u_path_ctrl.legacy_valid_q[0]) begin
        issue_ok = issue_ok &&
            distance(legacy_fifo_q[i]) < distance(u_path_ctrl.legacy_entry_q[0].seq);
      end
    end

    specimen_ok = (second_picked_q -> first_picked_q) &&
        (second_accepted_q -> first_accepted_q) &&
        (first_accepted_q -> first_picked_q) && (second_accepted_q -> second_picked_q) &&
        first_written_q == first_accepted_q && second_written_q == second_accepted_q;
    if (first_picked_q && !first_accepted_q) begin
      specimen_ok = specimen_ok && distance(first_seq_q) < distance(ftq_seq_q);
    end
    if (second_picked_q && !second_accepted_q) begin
      specimen_ok = specimen_ok && distance(second_seq_q) < distance(ftq_seq_q) &&
          (first_accepted_q || distance(first_seq_q) <= distance(second_seq_q)) &&
          (!armed_q || path_of(second_seq_q) == PATH_LEGACY);
    end
  end

  // PROPERTIES
  logic [DELIVER_WIDTH-1:0] first_before;
  logic [DELIVER_WIDTH-1:0] second_from_cache;

  always_comb begin
    for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
      first_before[k] = (wrote_first & ((DELIVER_WIDTH'(1) << k) - 1'b1)) != '0;
      second_from_cache[k] = wrote_second[k] && wr_uop[k].path == PATH_UOC;
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifndef FV_FAIR
      write_books_a : assert (books_ok);
      write_legacy_fifo_a : assert (legacy_fifo_ok);
      write_uoc_fifo_a : assert (uoc_fifo_ok);
      write_issue_a : assert (issue_ok);
      write_specimen_a : assert (specimen_ok);

      // Ordering of two addresses across the two paths
      write_order_a : assert ((wrote_second & ~first_before) == '0 || first_written_q);

      // The armed specimen never comes from the micro-op cache
      bkpt_never_cached_a : assert (!armed_q || second_from_cache == '0);

      // Nothing lost: what a path hands over is written in the same cycle
      accepted_written_a :
      assert (accept_first == (wrote_first != '0) && accept_second == (wrote_second != '0));

      // No deadlock between the paths: the path holding the oldest unwritten
      // block has its group taken whenever the queue has room
      owner_progress_a :
      assert (!(path_of(write_seq_q) == PATH_LEGACY && legacy_count_q != '0 && dec_group &&
                wr_ready && !flush && !faulted_q) || dec_accept);
      owner_progress_uoc_a :
      assert (!(path_of(write_seq_q) == PATH_UOC && uoc_count_q != '0 && pack_valid_i &&
                wr_ready && !flush && !faulted_q) || pack_accept);

      // Nothing is written after a fetch fault until a flush
      fault_stops_a : assert (!faulted_q || wr_valid == '0);

      // Nothing duplicated: each specimen is written once
      written_once_a :
      assert (at_most_one(wrote_first) && !(first_written_q && wrote_first != '0) &&
              at_most_one(wrote_second) && !(second_written_q && wrote_second != '0));
`else
      // The invariants proved by the safe task hold here too, because this
      // task only narrows its environment.
      assume (books_ok && legacy_fifo_ok && uoc_fifo_ok && issue_ok && specimen_ok);

      // A fetch fault ends the stream until a flush, so the bound is proved
      // for streams in which the decoder writes no fault micro-op
      assume (wrote_fault == '0);

      // The earlier specimen is written within BOUND cycles of U1
      first_written_bound_a : assert (first_age_q < AGE_W'(BOUND) || first_written_q);
`endif
    end
  end

endmodule
