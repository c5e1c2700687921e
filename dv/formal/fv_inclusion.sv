// Proof harness of the micro-op cache: a valid entry's instruction cache line is present.
module fv_inclusion
  import tk_pkg::*;
#(
    parameter int unsigned UC_SETS_P = 4,
    parameter int unsigned UC_WAYS_P = 2,
    parameter int unsigned FTQ_ENTRIES = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic redirect_i,
    input logic data_clk_en_i,
    input seq_t next_seq_i,  // first block after a flush

    // CONFIGURATION
    input logic        uoc_en_i,
    input logic        filter_en_i,
    input logic [15:0] filter_interval_i,

    // ABSTRACT U1
    input logic    [1:0] lookup_valid_i,
    input uc_key_t [1:0] lookup_key_i,
    input logic          lookup_carry_i,
    input logic          lookup_taken_i,
    input logic    [1:0] read_valid_i,
    input logic    [1:0] legacy_valid_i,
    input fetch_t  [1:0] legacy_i,
    input logic    [1:0] legacy_stale_i,
    input logic          slot_grant_i,

    // ABSTRACT ALIGNER
    input logic [FETCH_WIDTH-1:0] taken_valid_i,
    input logic [FETCH_WIDTH-1:0] taken_carry_i,

    // ABSTRACT INSTRUCTION CACHE
    input logic    [FETCH_WIDTH-1:0] window_valid_i,
    input window_t [FETCH_WIDTH-1:0] window_i,
    input logic                      evict_valid_i,
    input logic    [   IC_SET_W-1:0] evict_set_i,
    input logic    [    IC_WAYS-1:0] evict_ways_i,
    input logic                      fill_i,  // the tracked way is written with a new line

    // ABSTRACT DECODER
    input logic [DECODE_WIDTH-1:0] build_valid_i,
    input uop_t [DECODE_WIDTH-1:0] build_uop_i,
    input logic                    build_done_i,

    // PACKER AND MAINTENANCE
    input logic  pack_ready_i,
    input logic  fencei_i,
    input logic  sfence_valid_i,
    input logic  sfence_all_i,
    input asid_t sfence_asid_i,
    input logic  bkpt_write_i
);

  localparam int unsigned FIFO_W = $clog2(FTQ_ENTRIES + 1);
  localparam int unsigned WINDOW_DELAY = 3;  // U1 to the window, through the issue queue, I1 and I2
  localparam int unsigned DECODE_DELAY = 3;  // stage P to the decoder's group
  localparam int unsigned SET_INDEX_W = $clog2(UC_SETS_P);

  typedef logic [1:0] age_t;

  // DESIGN
  logic [1:0] lookup_hit;
  uc_hit_t [1:0] lookup_info;
  uc_read_t [1:0] read;
  logic read_ready;
  logic [DONE_WIDTH-1:0] build_done_valid;
  seq_t [DONE_WIDTH-1:0] build_done_seq;
  uop_t [DECODE_WIDTH-1:0] build_uop;
  logic pack_valid;
  logic [DELIVER_WIDTH-1:0] pack_uop_valid;
  uop_t [DELIVER_WIDTH-1:0] pack_uop;
  logic [PACK_DONE_W-1:0] pack_done;
  logic slot_req;
  logic built;
  logic aborted;
  logic [1:0] lines_read;
  logic [1:0] bank_reads;
  logic [1:0] no_cut;
  fetch_t [1:0] legacy;
  window_t [FETCH_WIDTH-1:0] window;
  seq_t [FETCH_WIDTH-1:0] taken_seq;

  tk_uop_cache #(
      .SETS(UC_SETS_P),
      .WAYS(UC_WAYS_P)
  ) u_uop_cache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .redirect_i        (redirect_i),
      .data_clk_en_i     (data_clk_en_i),
      .uoc_en_i          (uoc_en_i),
      .filter_en_i       (filter_en_i),
      .filter_interval_i (filter_interval_i),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_key_i      (lookup_key_i),
      .lookup_carry_i    (lookup_carry_i),
      .lookup_taken_i    (lookup_taken_i),
      .lookup_hit_o      (lookup_hit),
      .lookup_info_o     (lookup_info),
      .read_valid_i      (read_valid_i),
      .read_i            (read),
      .read_ready_o      (read_ready),
      .legacy_valid_i    (legacy_valid_i),
      .legacy_i          (legacy),
      .legacy_stale_i    (legacy_stale_i),
      .taken_valid_i     (taken_valid_i),
      .taken_seq_i       (taken_seq),
      .taken_carry_i     (taken_carry_i),
      .window_valid_i    (window_valid_i),
      .window_i          (window),
      .build_valid_i     (build_valid_i),
      .build_uop_i       (build_uop),
      .build_done_valid_i(build_done_valid),
      .build_done_seq_i  (build_done_seq),
      .pack_valid_o      (pack_valid),
      .pack_uop_valid_o  (pack_uop_valid),
      .pack_uop_o        (pack_uop),
      .pack_done_o       (pack_done),
      .pack_ready_i      (pack_ready_i),
      .slot_req_o        (slot_req),
      .slot_grant_i      (slot_grant_i),
      .evict_valid_i     (evict_valid_i),
      .evict_set_i       (evict_set_i),
      .evict_ways_i      (evict_ways_i),
      .fencei_i          (fencei_i),
      .sfence_valid_i    (sfence_valid_i),
      .sfence_all_i      (sfence_all_i),
      .sfence_asid_i     (sfence_asid_i),
      .bkpt_write_i      (bkpt_write_i),
      .built_o           (built),
      .aborted_o         (aborted),
      .lines_read_o      (lines_read),
      .bank_reads_o      (bank_reads),
      .no_cut_o          (no_cut)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // TRACKED INSTRUCTION CACHE WAY
  // The tracked way and whether it holds a line at the start are initial
  // values. A notice or fence.i empties it, and a fill writes a new line
  // only into the emptied way.
  ic_ptr_t tracked_q;
  logic present_q;
  logic present_before_q;

  always_ff @(posedge clk_i) begin
    tracked_q <= tracked_q;
  end

  logic tracked_notice;

  assign tracked_notice = (evict_valid_i && evict_set_i == tracked_q.set &&
                           evict_ways_i[tracked_q.way]) || fencei_i;

  always_ff @(posedge clk_i) begin
    present_before_q <= present_q;
    if (tracked_notice) begin
      present_q <= 1'b0;
    end else if (fill_i) begin
      present_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!fill_i || !present_q);
    assume (!evict_valid_i || evict_ways_i != '0);
  end

  // SMALL KEYS
  // Keys, ASIDs and line pointers are only ever compared for equality, so a
  // few values of each stand for all: 16 windows over the 4 sets, 2 ASIDs and
  // 4 instruction cache sets.
  localparam int unsigned KEY_WINDOW_W = 4;
  localparam int unsigned POINTER_SET_W = 2;

  function automatic logic small_key(input uc_key_t key);
    return key.window[VA_WINDOW_W-1:KEY_WINDOW_W] == '0 && key.asid[ASID_W-1:1] == '0;
  endfunction

  function automatic logic small_pointer(input ic_ptr_t ptr);
    return ptr.set[IC_SET_W-1:POINTER_SET_W] == '0;
  endfunction

  always_comb begin
    assume (small_pointer(tracked_q));
    assume (sfence_asid_i[ASID_W-1:1] == '0);
    assume (!evict_valid_i || evict_set_i[IC_SET_W-1:POINTER_SET_W] == '0);
    for (int unsigned k = 0; k < 2; k++) begin
      assume (small_key(lookup_key_i[k]));
      assume (legacy_i[k].va_window[VA_WINDOW_W-1:KEY_WINDOW_W] == '0);
      assume (legacy_i[k].asid[ASID_W-1:1] == '0);
      assume (small_pointer(legacy_i[k].uoc_carry_ptr));
    end
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      assume (small_pointer(window_i[k].ptr) && small_pointer(window_i[k].prev_ptr));
    end
  end

  // ABSTRACT U1
  // Blocks leave U1 in order, hits ahead of legacy blocks, and never more
  // than FTQ_ENTRIES ahead of the oldest legacy block not yet decoded.
  seq_t u1_seq_q;
  logic [1:0] read_count;
  logic [1:0] legacy_count;

  assign read_count = 2'(read_valid_i[0]) + 2'(read_valid_i[1]);
  assign legacy_count = 2'(legacy_valid_i[0]) + 2'(legacy_valid_i[1]);

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      read[k] = '{
          seq: u1_seq_q + seq_t'(k),
          set: uc_set_t'(lookup_key_i[k].window[SET_INDEX_W-1:0]),
          lines: lookup_info[k].lines,
          way: lookup_info[k].way,
          end_hw: lookup_key_i[k].end_hw
      };
      legacy[k] = legacy_i[k];
      legacy[k].seq = u1_seq_q + seq_t'(read_count) + seq_t'(k);
    end
  end

  // DECODED BLOCKS
  // The legacy blocks in flight, oldest first, with the cycles since U1 and
  // since stage P took them.
  seq_t [FTQ_ENTRIES-1:0] fifo_seq_q;
  age_t [FTQ_ENTRIES-1:0] fifo_age_q;
  logic [FTQ_ENTRIES-1:0] fifo_window_q;
  logic [FTQ_ENTRIES-1:0] fifo_taken_q;
  age_t [FTQ_ENTRIES-1:0] fifo_taken_age_q;
  logic [FIFO_W-1:0] fifo_count_q;

  always_comb begin
    assume (rst_ni || (lookup_valid_i == '0 && read_valid_i == '0 && legacy_valid_i == '0));
    assume (!redirect_i || flush_i);
    assume (!lookup_valid_i[1] || lookup_valid_i[0]);
    assume (!read_valid_i[1] || read_valid_i[0]);
    assume (!legacy_valid_i[1] || legacy_valid_i[0]);
    assume (read_count + legacy_count <= 2'd2);
    for (int unsigned k = 0; k < 2; k++) begin
      if (read_valid_i[k]) begin
        assume (lookup_valid_i[k] && lookup_hit[k] && read_ready);
      end
    end
    if (flush_i) begin
      assume (read_valid_i == '0 && legacy_valid_i == '0);
      assume (seq_t'(next_seq_i - u1_seq_q) <= seq_t'(FTQ_ENTRIES));
    end
    if (slot_grant_i) begin
      assume (slot_req && read_valid_i == '0 && legacy_valid_i == '0);
    end
    assume (fifo_count_q + FIFO_W'(legacy_count) <= FIFO_W'(FTQ_ENTRIES));
    if (fifo_count_q != '0 && (read_valid_i != '0 || legacy_valid_i != '0)) begin
      assume (seq_t'(u1_seq_q + seq_t'(read_count) + seq_t'(legacy_count) - fifo_seq_q[0]) <=
              seq_t'(FTQ_ENTRIES));
    end
  end

  // WINDOWS
  // Up to two windows, for the oldest legacy blocks without one, in order.
  // A window that names the tracked way was read while the way held its
  // line, or arrives with the fill that writes it.
  logic [FIFO_W-1:0] window_next;  // oldest block without a window

  always_comb begin
    window_next = fifo_count_q;
    for (int i = FTQ_ENTRIES - 1; i >= 0; i--) begin
      if (FIFO_W'(i) < fifo_count_q && !fifo_window_q[i]) begin
        window_next = FIFO_W'(i);
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      window[k] = window_i[k];
      window[k].fetch.seq = '0;
      for (int unsigned i = 0; i < FTQ_ENTRIES; i++) begin
        if (FIFO_W'(i) == window_next + FIFO_W'(k)) begin
          window[k].fetch.seq = fifo_seq_q[i];
        end
      end
    end
  end

  always_comb begin
    assume (!window_valid_i[1] || window_valid_i[0]);
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      if (window_valid_i[k]) begin
        assume (window_next + FIFO_W'(k) < fifo_count_q);
        for (int unsigned i = 0; i < FTQ_ENTRIES; i++) begin
          if (FIFO_W'(i) == window_next + FIFO_W'(k)) begin
            assume (fifo_age_q[i] == age_t'(WINDOW_DELAY));
          end
        end
        if (window_i[k].ptr == tracked_q) begin
          assume (present_q || present_before_q || fill_i);
        end
      end
    end
  end

  // STAGE P
  // Up to two blocks, the oldest not yet taken, in order. P takes a block no
  // earlier than the cycle its window leaves the cache. The carry-in that P
  // found is free, because the check only keeps blocks from the build.
  logic [FIFO_W-1:0] taken_next;  // oldest block not taken
  logic [FIFO_W-1:0] window_count;  // blocks with a window, this cycle's included

  always_comb begin
    taken_next = fifo_count_q;
    for (int i = FTQ_ENTRIES - 1; i >= 0; i--) begin
      if (FIFO_W'(i) < fifo_count_q && !fifo_taken_q[i]) begin
        taken_next = FIFO_W'(i);
      end
    end
    window_count = window_next + FIFO_W'(window_valid_i[0]) + FIFO_W'(window_valid_i[1]);
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      taken_seq[k] = '0;
      for (int unsigned i = 0; i < FTQ_ENTRIES; i++) begin
        if (FIFO_W'(i) == taken_next + FIFO_W'(k)) begin
          taken_seq[k] = fifo_seq_q[i];
        end
      end
    end
  end

  always_comb begin
    assume (!taken_valid_i[1] || taken_valid_i[0]);
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      if (taken_valid_i[k]) begin
        assume (!flush_i && taken_next + FIFO_W'(k) < window_count);
      end
    end
  end

  // DECODER GROUPS
  // A group holds micro-ops of the oldest legacy block only, and can end it.
  always_comb begin
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      build_uop[k] = build_uop_i[k];
      build_uop[k].seq = fifo_seq_q[0];
      build_uop[k].path = PATH_LEGACY;
    end
    build_done_valid = '0;
    build_done_seq = '0;
    build_done_valid[0] = build_done_i;
    build_done_seq[0] = fifo_seq_q[0];
  end

  always_comb begin
    assume ((build_valid_i & (build_valid_i + 1'b1)) == '0);
    if (build_valid_i != '0 || build_done_i) begin
      assume (!flush_i && fifo_count_q != '0 && fifo_taken_q[0]);
      assume (fifo_taken_age_q[0] == age_t'(DECODE_DELAY));
    end
  end

  // ENVIRONMENT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_seq_q <= '0;
      fifo_seq_q <= '0;
      fifo_age_q <= '0;
      fifo_window_q <= '0;
      fifo_taken_q <= '0;
      fifo_taken_age_q <= '0;
      fifo_count_q <= '0;
    end else if (flush_i) begin
      u1_seq_q <= next_seq_i;
      fifo_count_q <= '0;
      fifo_window_q <= '0;
      fifo_taken_q <= '0;
    end else begin
      seq_t [FTQ_ENTRIES-1:0] seqs;
      age_t [FTQ_ENTRIES-1:0] ages;
      logic [FTQ_ENTRIES-1:0] windows;
      logic [FTQ_ENTRIES-1:0] takes;
      age_t [FTQ_ENTRIES-1:0] take_ages;
      logic [FIFO_W-1:0] count;

      u1_seq_q <= u1_seq_q + seq_t'(read_count) + seq_t'(legacy_count);

      seqs = fifo_seq_q;
      ages = fifo_age_q;
      windows = fifo_window_q;
      takes = fifo_taken_q;
      take_ages = fifo_taken_age_q;
      count = fifo_count_q;
      for (int unsigned i = 0; i < FTQ_ENTRIES; i++) begin
        if (ages[i] != age_t'(WINDOW_DELAY)) begin
          ages[i] = ages[i] + 1'b1;
        end
        if (takes[i] && take_ages[i] != age_t'(DECODE_DELAY)) begin
          take_ages[i] = take_ages[i] + 1'b1;
        end
        for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
          if (window_valid_i[k] && FIFO_W'(i) == window_next + FIFO_W'(k)) begin
            windows[i] = 1'b1;
          end
          if (taken_valid_i[k] && FIFO_W'(i) == taken_next + FIFO_W'(k)) begin
            takes[i] = 1'b1;
            take_ages[i] = '0;
          end
        end
      end
      if (build_done_i) begin
        for (int unsigned i = 0; i + 1 < FTQ_ENTRIES; i++) begin
          seqs[i] = seqs[i+1];
          ages[i] = ages[i+1];
          windows[i] = windows[i+1];
          takes[i] = takes[i+1];
          take_ages[i] = take_ages[i+1];
        end
        windows[FTQ_ENTRIES-1] = 1'b0;
        takes[FTQ_ENTRIES-1] = 1'b0;
        count = count - 1'b1;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (legacy_valid_i[k]) begin
          for (int unsigned i = 0; i < FTQ_ENTRIES; i++) begin
            if (FIFO_W'(i) == count) begin
              seqs[i] = legacy[k].seq;
              ages[i] = '0;
              windows[i] = 1'b0;
              takes[i] = 1'b0;
            end
          end
          count = count + 1'b1;
        end
      end
      fifo_seq_q <= seqs;
      fifo_age_q <= ages;
      fifo_window_q <= windows;
      fifo_taken_q <= takes;
      fifo_taken_age_q <= take_ages;
      fifo_count_q <= count;
    end
  end

  // PROPERTIES
  // Inclusion as a lookup sees it, and on every way of the tags.
  logic [1:0] hit_on_tracked;
  logic [UC_SETS_P-1:0][UC_WAYS_P-1:0] way_on_tracked;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      hit_on_tracked[k] = lookup_valid_i[k] && lookup_hit[k] && lookup_info[k].ptr == tracked_q;
    end
    for (int unsigned s = 0; s < UC_SETS_P; s++) begin
      for (int unsigned w = 0; w < UC_WAYS_P; w++) begin
        way_on_tracked[s][w] = u_uop_cache.u_tags.valid_q[s][w] &&
            u_uop_cache.u_tags.way_q[s][w].ptr == tracked_q;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      inclusion_hit_a : assert (hit_on_tracked == '0 || present_q);
      inclusion_tags_a : assert (way_on_tracked == '0 || present_q);
    end
  end

  // REACHABILITY
  // An entry on the tracked way is built and the way is evicted under it.
  always_comb begin
    if (rst_ni) begin
      evicted_under_entry_c : cover (way_on_tracked != '0 && tracked_notice);
    end
  end

endmodule
