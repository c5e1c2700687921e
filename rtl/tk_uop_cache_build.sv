// Micro-op cache build: in-flight table, build buffer, line writes and commit.
`include "tk_assert.svh"

module tk_uop_cache_build
  import tk_pkg::*;
#(
    parameter int unsigned SETS = UC_SETS,
    parameter int unsigned WAYS = UC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic redirect_i,

    // CONFIGURATION
    input logic uoc_en_i,
    input logic filter_en_i,

    // LEGACY BLOCKS
    input logic   [1:0] legacy_valid_i,
    input fetch_t [1:0] legacy_i,
    input logic   [1:0] legacy_stale_i,
    input logic   [1:0] filter_hit_i,

    // WINDOWS
    input logic    [FETCH_WIDTH-1:0] window_valid_i,
    input window_t [FETCH_WIDTH-1:0] window_i,

    // BLOCKS TAKEN BY STAGE P
    input logic [FETCH_WIDTH-1:0] taken_valid_i,
    input seq_t [FETCH_WIDTH-1:0] taken_seq_i,
    input logic [FETCH_WIDTH-1:0] taken_carry_i,

    // CHECK ON THE TAGS
    output uc_key_t [FETCH_WIDTH-1:0] check_key_o,
    output logic    [FETCH_WIDTH-1:0] check_carry_o,
    input  logic    [FETCH_WIDTH-1:0] check_serve_i,
    input  logic    [FETCH_WIDTH-1:0] check_no_cut_i,

    // LEGACY MICRO-OPS
    input logic [DECODE_WIDTH-1:0] build_valid_i,
    input uop_t [DECODE_WIDTH-1:0] build_uop_i,
    input logic [  DONE_WIDTH-1:0] build_done_valid_i,
    input seq_t [  DONE_WIDTH-1:0] build_done_seq_i,

    // INVALIDATION
    input logic                 evict_valid_i,
    input logic  [IC_SET_W-1:0] evict_set_i,
    input logic  [ IC_WAYS-1:0] evict_ways_i,
    input logic                 fencei_i,
    input logic                 sfence_valid_i,
    input logic                 sfence_all_i,
    input asid_t                sfence_asid_i,
    input logic                 bkpt_write_i,

    // WRITE SLOT
    output logic slot_req_o,
    input  logic slot_grant_i,

    // ALLOCATION
    output logic                            alloc_valid_o,
    output uc_key_t                         alloc_key_o,
    output logic      [           SETS-1:0] alloc_set_select_o,  // one-hot set of the key
    output logic                            alloc_carry_in_o,
    output logic      [UC_LINE_COUNT_W-1:0] alloc_lines_o,
    output logic                            alloc_carry_out_o,
    output logic      [               15:0] alloc_carry_bits_o,
    output logic      [      HALFWORDS-1:0] alloc_cuts_o,
    output halfword_t [   UC_MAX_LINES-2:0] alloc_line_end_o,
    output ic_ptr_t                         alloc_ptr_o,
    output logic                            alloc_prev_valid_o,
    output ic_ptr_t                         alloc_prev_ptr_o,
    input  logic                            alloc_ready_i,
    input  logic                            alloc_drop_i,
    input  logic                            alloc_ok_i,
    input  uc_way_t   [   UC_MAX_LINES-1:0] alloc_way_i,

    // LINE WRITES
    output logic     wr_valid_o,
    output uc_set_t  wr_set_o,
    output uc_way_t  wr_way_o,
    output uc_line_t wr_line_o,
    input  logic     wr_ready_i,

    // TAG COMMIT
    output logic commit_o,
    output logic cancel_o,
    input  logic commit_ok_i,

    // EVENTS
    output logic built_o,
    output logic aborted_o,
    output logic [1:0] no_cut_o
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROWS = FTQ_DEPTH;
  localparam int unsigned INDEX_W = FTQ_INDEX_W;
  localparam int unsigned MAX_LINES = (WAYS < UC_MAX_LINES) ? WAYS : UC_MAX_LINES;
  localparam int unsigned MAX_UOPS = MAX_LINES * UC_LINE_UOPS;
  localparam int unsigned BUFFER_COUNT_W = $clog2(MAX_UOPS + DECODE_WIDTH + 1);
  localparam int unsigned END_W = WINDOW_OFFSET_W + 1;  // window offset plus one carry bit

  typedef logic [BUFFER_COUNT_W-1:0] count_t;
  typedef logic [UC_LINE_COUNT_W-1:0] line_count_t;
  typedef logic [SETS-1:0] set_mask_t;

  localparam count_t MAX_UOPS_COUNT = count_t'(MAX_UOPS);
  localparam logic [END_W-1:0] DANGLING_END = END_W'(WINDOW_BYTES - 2);
  localparam halfword_t LAST_HALFWORD = halfword_t'(HALFWORDS - 1);

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_CAPTURE,  // collecting the block's micro-ops
    BUILD_PLAN,     // complete, the tags plan its ways
    BUILD_WAIT,     // waiting for the plan and the write slot
    BUILD_WRITE,    // one line per cycle
    BUILD_COMMIT    // tags become valid
  } build_state_e;

  // Last halfword of a micro-op in its block's window. A straddler starts
  // at halfword 15 of the window before and ends at 0.
  function automatic halfword_t uop_end(input halfword_t first, input logic [LENGTH_W-2:0] halves);
    return first + halfword_t'(halves) - halfword_t'(1);
  endfunction

  function automatic logic pointer_hit(input ic_ptr_t ptr, input logic [IC_SET_W-1:0] set,
                                       input logic [IC_WAYS-1:0] ways);
    return ptr.set == set && ways[ptr.way];
  endfunction

  // STOP AFTER SFENCE.VMA
  logic stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (sfence_valid_i) begin
      stop_q <= 1'b1;
    end else if (redirect_i) begin
      stop_q <= 1'b0;
    end
  end

  // IN-FLIGHT TABLE
  uc_flight_t [ROWS-1:0] row_q;
  seq_t [ROWS-1:0] row_seq_q;
  logic [ROWS-1:0] row_ready;
  logic [ROWS-1:0] row_live;
  logic [ROWS-1:0] row_hit;

  tk_uop_cache_inflight u_inflight (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .uoc_en_i      (uoc_en_i),
      .filter_en_i   (filter_en_i),
      .stop_i        (stop_q),
      .legacy_valid_i(legacy_valid_i),
      .legacy_i      (legacy_i),
      .legacy_stale_i(legacy_stale_i),
      .filter_hit_i  (filter_hit_i),
      .window_valid_i(window_valid_i),
      .window_i      (window_i),
      .taken_valid_i (taken_valid_i),
      .taken_seq_i   (taken_seq_i),
      .taken_carry_i (taken_carry_i),
      .check_key_o   (check_key_o),
      .check_carry_o (check_carry_o),
      .check_serve_i (check_serve_i),
      .check_no_cut_i(check_no_cut_i),
      .evict_valid_i (evict_valid_i),
      .evict_set_i   (evict_set_i),
      .evict_ways_i  (evict_ways_i),
      .fencei_i      (fencei_i),
      .sfence_valid_i(sfence_valid_i),
      .sfence_all_i  (sfence_all_i),
      .sfence_asid_i (sfence_asid_i),
      .bkpt_write_i  (bkpt_write_i),
      .row_o         (row_q),
      .row_seq_o     (row_seq_q),
      .row_ready_o   (row_ready),
      .row_live_o    (row_live),
      .row_hit_o     (row_hit),
      .no_cut_o      (no_cut_o)
  );

  // BUILD BUFFER STATE
  build_state_e state_q;
  build_state_e state_d;
  seq_t seq_q;
  uc_key_t key_q;
  set_mask_t set_select_q;
  logic carry_in_q;
  logic carry_out_q;
  ic_ptr_t ptr_q;
  logic prev_valid_q;
  ic_ptr_t prev_ptr_q;
  logic [15:0] last_halfword_q;
  count_t count_q;
  logic end_dangling_q;  // the last micro-op so far ends at window base + 30
  logic [HALFWORDS-1:0] uop_ends_q;  // last halfwords of the micro-ops so far
  line_count_t lines_q;
  line_count_t line_q;  // next line to write
  uc_way_t [UC_MAX_LINES-1:0] way_q;

  // CAPTURE START
  // A group can end several blocks and begin another. Only the oldest
  // eligible block that begins in it is taken, and every other block of the
  // group goes unbuilt.
  logic start_allowed;
  logic start_found;
  logic start;
  logic start_empty;
  logic start_uops;  // the start takes micro-ops into the buffer
  logic capture_more;  // micro-ops of the block after its start cycle
  logic [DECODE_WIDTH-1:0] start_pick;
  seq_t start_seq;
  // The handoff flag only decides the mark, which the start module forms.
  /* verilator lint_off UNUSEDSIGNAL */
  uc_flight_t start_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start_carry_in;
  logic start_marked;
  logic start_done;
  logic start_exception;

  assign start_allowed = state_q == BUILD_IDLE && uoc_en_i && !stop_q && !flush_i && !fencei_i &&
      !sfence_valid_i && !bkpt_write_i;

  tk_uop_cache_start u_start (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .build_valid_i     (build_valid_i),
      .build_uop_i       (build_uop_i),
      .build_done_valid_i(build_done_valid_i),
      .build_done_seq_i  (build_done_seq_i),
      .row_i             (row_q),
      .row_seq_i         (row_seq_q),
      .row_ready_i       (row_ready),
      .row_live_i        (row_live),
      .row_hit_i         (row_hit),
      .found_o           (start_found),
      .empty_o           (start_empty),
      .pick_o            (start_pick),
      .seq_o             (start_seq),
      .row_o             (start_row),
      .carry_in_o        (start_carry_in),
      .marked_o          (start_marked),
      .done_o            (start_done),
      .exception_o       (start_exception)
  );

  assign start = start_found && start_allowed;
  assign start_uops = start && !start_empty;
  assign capture_more = state_q == BUILD_CAPTURE;

  // MICRO-OP CAPTURE
  // The next state never waits for the start's pick to reach a sequence
  // compare. In the start cycle the block's own slots come from compares
  // between slots, its done report and exceptions come from the start, and
  // it cannot overflow because a group is smaller than the buffer. Later
  // cycles compare with the held sequence number alone.
  logic capturing;
  logic [DECODE_WIDTH-1:0][DECODE_WIDTH-1:0] same_block;  // slot, then the slot it matches
  logic [DECODE_WIDTH-1:0] start_take;
  logic [DECODE_WIDTH-1:0] held_take;
  logic [DECODE_WIDTH-1:0] take;
  logic [DECODE_WIDTH-1:0] ends_dangling;
  logic [HALFWORDS-1:0] uop_ends_next;
  count_t count_base;
  count_t count_next;
  count_t held_count;
  logic end_dangling_next;
  logic held_exception;
  logic held_done;
  logic too_many;
  line_count_t lines_next;
  logic carry_out_next;

  if (MAX_UOPS < DECODE_WIDTH) begin : g_group_check
    $error("a decode group must fit in the build buffer");
  end

  assign capturing  = start || state_q == BUILD_CAPTURE;
  assign count_base = start ? '0 : count_q;

  always_comb begin
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      for (int unsigned s = 0; s < DECODE_WIDTH; s++) begin
        same_block[i][s] = build_uop_i[i].seq == build_uop_i[s].seq;
      end
      start_take[i] = build_valid_i[i] && !start_empty && |(start_pick & same_block[i]);
      held_take[i]  = build_valid_i[i] && build_uop_i[i].seq == seq_q;
      take[i]       = start ? start_take[i] : capture_more && held_take[i];
    end
  end

  always_comb begin
    count_next = count_base;
    held_count = count_q;
    end_dangling_next = start ? 1'b0 : end_dangling_q;
    uop_ends_next = start ? '0 : uop_ends_q;
    held_exception = 1'b0;
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      ends_dangling[i] = {1'b0, build_uop_i[i].pc[WINDOW_OFFSET_W-1:0]} +
          END_W'(build_uop_i[i].length) == DANGLING_END;
      if (take[i]) begin
        count_next = count_next + count_t'(1);
        end_dangling_next = ends_dangling[i];
        uop_ends_next[
            uop_end(build_uop_i[i].pc[HALFWORD_W:1], build_uop_i[i].length[LENGTH_W-1:1])] = 1'b1;
      end
      if (held_take[i]) begin
        held_count = held_count + count_t'(1);
        if (build_uop_i[i].exc != EXC_NONE) begin
          held_exception = 1'b1;
        end
      end
    end
    held_done = 1'b0;
    for (int unsigned j = 0; j < DONE_WIDTH; j++) begin
      if (build_done_valid_i[j] && build_done_seq_i[j] == seq_q) begin
        held_done = 1'b1;
      end
    end
    too_many = capture_more && held_count > MAX_UOPS_COUNT;
  end

  // Lines of six, and at least one for a block with no micro-op
  always_comb begin
    lines_next = line_count_t'(1);
    for (int unsigned k = 1; k < MAX_LINES; k++) begin
      if (count_next > count_t'(k * UC_LINE_UOPS)) begin
        lines_next = line_count_t'(k + 1);
      end
    end
  end

  // A block that is not taken leaves its last halfword dangling when its
  // micro-ops stop at halfword 14, or when it has none.
  always_comb begin
    if (start) begin
      carry_out_next = !start_row.key.taken &&
          (count_next != '0 ? end_dangling_next : start_row.key.end_hw == LAST_HALFWORD);
    end else begin
      carry_out_next = !key_q.taken &&
          (count_next != '0 ? end_dangling_next : key_q.end_hw == LAST_HALFWORD);
    end
  end

  // ABORTS
  // A taken block whose last micro-op does not end at the block's end was
  // predicted inside an instruction, and is never built.
  logic end_inside;
  logic own_ptr_hit;
  logic own_prev_hit;
  logic own_hit;
  logic hard_abort;
  logic write_abort;
  logic abort;

  assign end_inside = key_q.taken && !uop_ends_q[key_q.end_hw];
  assign own_ptr_hit = pointer_hit(ptr_q, evict_set_i, evict_ways_i);
  assign own_prev_hit = pointer_hit(prev_ptr_q, evict_set_i, evict_ways_i);
  assign own_hit = evict_valid_i && (own_ptr_hit || (prev_valid_q && own_prev_hit));
  assign hard_abort = fencei_i || sfence_valid_i || bkpt_write_i;
  assign write_abort = hard_abort || own_hit;

  always_comb begin
    case (state_q)
      BUILD_IDLE: abort = start && (start_marked || start_exception);
      BUILD_CAPTURE: abort = hard_abort || own_hit || flush_i || too_many || held_exception;
      BUILD_PLAN: abort = hard_abort || own_hit || stop_q || end_inside;
      BUILD_WAIT: abort = hard_abort || own_hit || stop_q;
      BUILD_WRITE: abort = write_abort;
      BUILD_COMMIT: abort = write_abort;
      default: abort = 1'b1;
    endcase
  end

  // STATE MACHINE
  logic last_line;

  assign last_line = line_q == lines_q - line_count_t'(1);

  always_comb begin
    state_d = state_q;
    alloc_valid_o = 1'b0;
    commit_o = 1'b0;
    cancel_o = 1'b0;
    built_o = 1'b0;
    aborted_o = 1'b0;
    case (state_q)
      BUILD_IDLE: begin
        if (start) begin
          if (abort) begin
            aborted_o = 1'b1;
          end else begin
            state_d = start_done ? BUILD_PLAN : BUILD_CAPTURE;
          end
        end
      end
      BUILD_CAPTURE: begin
        if (abort) begin
          state_d   = BUILD_IDLE;
          aborted_o = 1'b1;
        end else if (held_done) begin
          state_d = BUILD_PLAN;
        end
      end
      BUILD_PLAN: begin
        if (abort) begin
          state_d   = BUILD_IDLE;
          aborted_o = 1'b1;
        end else begin
          state_d = BUILD_WAIT;
        end
      end
      BUILD_WAIT: begin
        if (abort) begin
          state_d   = BUILD_IDLE;
          aborted_o = 1'b1;
        end else if (slot_grant_i) begin
          alloc_valid_o = 1'b1;
          if (alloc_ok_i) begin
            state_d = BUILD_WRITE;
          end else begin
            state_d   = BUILD_IDLE;
            aborted_o = 1'b1;
          end
        end
      end
      BUILD_WRITE: begin
        if (write_abort) begin
          state_d   = BUILD_IDLE;
          cancel_o  = 1'b1;
          aborted_o = 1'b1;
        end else if (wr_ready_i && last_line) begin
          state_d = BUILD_COMMIT;
        end
      end
      BUILD_COMMIT: begin
        state_d = BUILD_IDLE;
        if (write_abort) begin
          cancel_o  = 1'b1;
          aborted_o = 1'b1;
        end else begin
          commit_o  = 1'b1;
          built_o   = commit_ok_i;
          aborted_o = !commit_ok_i;
        end
      end
      default: state_d = BUILD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BUILD_IDLE;
      count_q <= '0;
      end_dangling_q <= 1'b0;
      uop_ends_q <= '0;
      lines_q <= line_count_t'(1);
      line_q <= '0;
    end else begin
      state_q <= state_d;
      if (capturing && !too_many) begin
        count_q <= count_next;
        end_dangling_q <= end_dangling_next;
        uop_ends_q <= uop_ends_next;
        lines_q <= lines_next;
      end
      if (alloc_valid_o) begin
        line_q <= '0;
      end else if (state_q == BUILD_WRITE && wr_ready_i) begin
        line_q <= line_q + line_count_t'(1);
      end
    end
  end

  // Block context, copied at the start so that the build keeps comparing it
  // after the block has left the table. It is copied in every idle cycle and
  // the ways in every waiting cycle, which keeps the late start and grant off
  // the enables of these registers.
  always_ff @(posedge clk_i) begin
    if (state_q == BUILD_IDLE) begin
      seq_q <= start_seq;
      key_q <= start_row.key;
      set_select_q <= set_mask_t'(1) << start_row.key.window[SET_W-1:0];
      carry_in_q <= start_carry_in;
      ptr_q <= start_row.ptr;
      prev_valid_q <= start_carry_in && start_row.prev_valid;
      prev_ptr_q <= start_row.prev_ptr;
      last_halfword_q <= start_row.last_halfword;
    end
    if (capturing) begin
      carry_out_q <= carry_out_next;
    end
    if (state_q == BUILD_WAIT) begin
      way_q <= alloc_way_i;
    end
  end

  // WRITE SLOT AND ALLOCATION
  // The tags plan in two registered stages on the key and line count held
  // here. The key is held from the first capture cycle and the count from
  // BUILD_PLAN, so the plan is ready one cycle after a BUILD_PLAN or
  // BUILD_WAIT cycle that followed a cycle with the key held. A block taken
  // whole in its start cycle therefore waits one extra cycle.
  logic keyed_q;
  logic planned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keyed_q   <= 1'b0;
      planned_q <= 1'b0;
    end else begin
      keyed_q   <= state_q == BUILD_CAPTURE || state_q == BUILD_PLAN || state_q == BUILD_WAIT;
      planned_q <= keyed_q && (state_q == BUILD_PLAN || state_q == BUILD_WAIT);
    end
  end

  assign slot_req_o = state_q == BUILD_WAIT && planned_q && alloc_ready_i;
  assign alloc_key_o = key_q;
  assign alloc_set_select_o = set_select_q;
  assign alloc_carry_in_o = carry_in_q;
  assign alloc_lines_o = lines_q;
  assign alloc_carry_out_o = carry_out_q;
  assign alloc_carry_bits_o = carry_out_q ? last_halfword_q : '0;

  // Cuts and line ends
  always_comb begin
    alloc_cuts_o = uop_ends_q;
    alloc_cuts_o[key_q.end_hw] = 1'b1;
  end

  assign alloc_ptr_o = ptr_q;
  assign alloc_prev_valid_o = prev_valid_q;
  assign alloc_prev_ptr_o = prev_ptr_q;

  // LINE WRITES
  assign wr_valid_o = state_q == BUILD_WRITE;
  assign wr_set_o   = uc_set_t'(key_q.window[SET_W-1:0]);

  // Line numbers reach 3 while three ways are kept, so the way is selected by
  // compare rather than indexed.
  always_comb begin
    wr_way_o = way_q[0];
    for (int unsigned k = 1; k < UC_MAX_LINES; k++) begin
      if (line_q == line_count_t'(k)) begin
        wr_way_o = way_q[k];
      end
    end
  end

  tk_uop_cache_buffer #(
      .MAX_LINES(MAX_LINES)
  ) u_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .build_valid_i(build_valid_i),
      .build_uop_i  (build_uop_i),
      .start_i      (start_uops),
      .start_pick_i (start_pick),
      .start_seq_i  (start_seq),
      .capture_i    (capture_more),
      .seq_i        (seq_q),
      .count_i      (count_q),
      .line_i       (line_q),
      .lines_i      (lines_q),
      .line_o       (wr_line_o),
      .line_end_o   (alloc_line_end_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  `TK_ASSERT(StartNeverServed, start |-> row_ready[start_seq[INDEX_W-1:0]])
  `TK_ASSERT(BuildValidContiguous, (build_valid_i & (build_valid_i + 1'b1)) == '0)
  `TK_ASSERT(BufferBound, count_q <= MAX_UOPS_COUNT)
  `TK_ASSERT(LinesBound, lines_q != '0 && int'(lines_q) <= int'(MAX_LINES))
  `TK_ASSERT(WriteHold, wr_valid_o && !wr_ready_i && !abort |=> wr_valid_o)
  `TK_ASSERT(WriteStable, wr_valid_o && !wr_ready_i && !abort |=> $stable({wr_set_o, wr_way_o,
                                                                           wr_line_o}))
  `TK_ASSERT(CommitAfterWrites, commit_o |-> line_q == lines_q)
  `TK_ASSERT(CommitAfterWriteCycle, commit_o |-> $past(wr_valid_o && wr_ready_i))
  `TK_ASSERT(AllocOnlyWaiting, alloc_valid_o |-> state_q == BUILD_WAIT && slot_grant_i)
  `TK_ASSERT(GrantOnlyRequested, slot_grant_i |-> slot_req_o)
  `TK_ASSERT(BuiltOrAborted, !(built_o && aborted_o))
  `TK_ASSERT(NoBuildWhileStopped, stop_q |-> !start)
  `TK_ASSERT(SetSelectAsKey,
             state_q != BUILD_IDLE |-> set_select_q == set_mask_t'(1) << key_q.window[SET_W-1:0])
  `TK_ASSERT_KNOWN(SlotReqKnown, slot_req_o)
  `TK_ASSERT_KNOWN(WriteValidKnown, wr_valid_o)
  `TK_ASSERT_KNOWN(EventsKnown, {built_o, aborted_o})

  `TK_COVER(CoverEmptyBlockBuild, start && start_empty)
  `TK_COVER(CoverCarryInBuild, start && start_carry_in)
  `TK_COVER(CoverThreeLines, alloc_valid_o && lines_q == line_count_t'(MAX_LINES))
  `TK_COVER(CoverWriteStall, wr_valid_o && !wr_ready_i)
  `TK_COVER(CoverDrop, alloc_valid_o && alloc_drop_i)
  `TK_COVER(CoverEndInside, state_q == BUILD_PLAN && end_inside)
  `TK_COVER(CoverSurviveFlush, flush_i && state_q == BUILD_WAIT)
`endif

endmodule
