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
    // Only the key, context, carry handoff and build eligibility fields are
    // kept, the rest of each block travels with the legacy path.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   [1:0] legacy_valid_i,
    input fetch_t [1:0] legacy_i,
    input logic   [1:0] legacy_stale_i,  // carried halfword's line invalidated before U1 sent it
    input logic   [1:0] filter_hit_i,

    // WINDOWS
    // Only the pointers, the fault and the last halfword are kept.
    input logic    [FETCH_WIDTH-1:0] window_valid_i,
    input window_t [FETCH_WIDTH-1:0] window_i,

    /* verilator lint_on UNUSEDSIGNAL */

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
    output logic                          alloc_valid_o,
    output uc_key_t                       alloc_key_o,
    output logic                          alloc_carry_in_o,
    output logic    [UC_LINE_COUNT_W-1:0] alloc_lines_o,
    output logic                          alloc_carry_out_o,
    output logic    [               15:0] alloc_carry_bits_o,
    output ic_ptr_t                       alloc_ptr_o,
    output logic                          alloc_prev_valid_o,
    output ic_ptr_t                       alloc_prev_ptr_o,
    input  logic                          alloc_ready_i,
    input  logic                          alloc_duplicate_i,
    input  logic                          alloc_ok_i,
    input  uc_way_t [   UC_MAX_LINES-1:0] alloc_way_i,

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
    output logic aborted_o
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROWS = FTQ_DEPTH;
  localparam int unsigned INDEX_W = FTQ_INDEX_W;
  localparam int unsigned MAX_LINES = (WAYS < UC_MAX_LINES) ? WAYS : UC_MAX_LINES;
  localparam int unsigned MAX_UOPS = MAX_LINES * UC_LINE_UOPS;
  localparam int unsigned BUFFER_COUNT_W = $clog2(MAX_UOPS + DECODE_WIDTH + 1);
  localparam int unsigned END_W = WINDOW_OFFSET_W + 1;  // window offset plus one carry bit
  localparam int unsigned LAST_HALFWORD_LSB = WINDOW_BITS - 16;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BUFFER_COUNT_W-1:0] count_t;
  typedef logic [UC_LINE_COUNT_W-1:0] line_count_t;

  localparam count_t MAX_UOPS_COUNT = count_t'(MAX_UOPS);
  localparam count_t LINE_UOPS_COUNT = count_t'(UC_LINE_UOPS);
  localparam logic [END_W-1:0] DANGLING_END = END_W'(WINDOW_BYTES - 2);
  localparam halfword_t LAST_HALFWORD = halfword_t'(HALFWORDS - 1);

  // One block sent to the legacy path
  typedef struct packed {
    uc_key_t key;
    logic after_uoc;
    ic_ptr_t ptr;
    logic prev_valid;
    ic_ptr_t prev_ptr;
    logic [15:0] last_halfword;
  } row_t;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_CAPTURE,  // collecting the block's micro-ops
    BUILD_PLAN,     // complete, the tags plan its ways
    BUILD_WAIT,     // waiting for the plan and the write slot
    BUILD_WRITE,    // one line per cycle
    BUILD_COMMIT    // tags become valid
  } build_state_e;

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

  // PREVIOUS NOTICE
  // A window leaves the cache one cycle after its I2, so it also meets the
  // notice of the cycle before.
  logic evict_prev_valid_q;
  logic [IC_SET_W-1:0] evict_prev_set_q;
  logic [IC_WAYS-1:0] evict_prev_ways_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_prev_valid_q <= 1'b0;
      evict_prev_set_q   <= '0;
      evict_prev_ways_q  <= '0;
    end else begin
      evict_prev_valid_q <= evict_valid_i;
      evict_prev_set_q   <= evict_set_i;
      evict_prev_ways_q  <= evict_ways_i;
    end
  end

  // LEGACY BLOCK REGISTER
  // U1's path decision arrives late in the cycle, so a block is registered
  // here and written to its row one cycle later. Invalidations of both
  // cycles are applied to the row as it is written.
  typedef struct packed {
    seq_t seq;
    uc_key_t key;
    logic after_uoc;
    logic prev_valid;
    ic_ptr_t prev_ptr;
    logic eligible;  // not legacy-only and no fault
    logic filter_hit;
    logic stale;
  } legacy_row_t;

  logic [1:0] legacy_valid_q;
  legacy_row_t [1:0] legacy_q;
  logic legacy_allow_q;  // micro-op cache on, no stop and no sfence.vma
  logic filter_en_q;
  logic fencei_q;
  logic bkpt_write_q;
  logic sfence_valid_q;
  logic sfence_all_q;
  asid_t sfence_asid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legacy_valid_q <= '0;
      legacy_allow_q <= 1'b0;
      filter_en_q    <= 1'b0;
      fencei_q       <= 1'b0;
      bkpt_write_q   <= 1'b0;
      sfence_valid_q <= 1'b0;
      sfence_all_q   <= 1'b0;
      sfence_asid_q  <= '0;
    end else begin
      legacy_valid_q <= legacy_valid_i & {2{!flush_i}};
      legacy_allow_q <= uoc_en_i && !stop_q && !sfence_valid_i;
      filter_en_q    <= filter_en_i;
      fencei_q       <= fencei_i;
      bkpt_write_q   <= bkpt_write_i;
      sfence_valid_q <= sfence_valid_i;
      sfence_all_q   <= sfence_all_i;
      sfence_asid_q  <= sfence_asid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (legacy_valid_i[k]) begin
        legacy_q[k].seq <= legacy_i[k].seq;
        legacy_q[k].key.window <= legacy_i[k].va_window;
        legacy_q[k].key.asid <= legacy_i[k].asid;
        legacy_q[k].key.xlate <= legacy_i[k].xlate;
        legacy_q[k].key.start_hw <= legacy_i[k].start_hw;
        legacy_q[k].key.end_hw <= legacy_i[k].end_hw;
        legacy_q[k].key.taken <= legacy_i[k].taken;
        legacy_q[k].after_uoc <= legacy_i[k].after_uoc;
        legacy_q[k].prev_valid <= legacy_i[k].after_uoc && legacy_i[k].uoc_carry;
        legacy_q[k].prev_ptr <= legacy_i[k].uoc_carry_ptr;
        legacy_q[k].eligible <= !legacy_i[k].legacy_only && legacy_i[k].fault == FAULT_NONE;
        legacy_q[k].filter_hit <= filter_hit_i[k];
        legacy_q[k].stale <= legacy_stale_i[k];
      end
    end
  end

  // IN-FLIGHT TABLE
  row_t row_q[ROWS];
  seq_t row_seq_q[ROWS];
  logic [ROWS-1:0] row_valid_q;
  logic [ROWS-1:0] row_seen_q;  // the window has left the cache
  logic [ROWS-1:0] row_candidate_q;
  logic [ROWS-1:0] row_mark_q;  // not to be built
  logic [ROWS-1:0] row_evict_hit;
  logic [ROWS-1:0] row_hit;  // invalidation meets the row this cycle
  logic [ROWS-1:0] row_pending;  // written from the legacy register this cycle
  index_t [1:0] legacy_index;
  logic [1:0] legacy_write;
  logic [1:0] legacy_candidate;
  logic [1:0] legacy_prev_now;
  logic [1:0] legacy_prev_before;
  logic [1:0] legacy_hit_now;
  logic [1:0] legacy_hit_before;
  logic [1:0] legacy_mark;
  index_t [FETCH_WIDTH-1:0] window_index;
  logic [FETCH_WIDTH-1:0] window_write;
  logic [FETCH_WIDTH-1:0] window_ptr_now;
  logic [FETCH_WIDTH-1:0] window_prev_now;
  logic [FETCH_WIDTH-1:0] window_ptr_before;
  logic [FETCH_WIDTH-1:0] window_prev_before;
  logic [FETCH_WIDTH-1:0] window_hit_now;
  logic [FETCH_WIDTH-1:0] window_hit_before;
  logic [FETCH_WIDTH-1:0] window_mark;
  logic [FETCH_WIDTH-1:0] window_prev_valid;
  ic_ptr_t [FETCH_WIDTH-1:0] window_prev_ptr;

  always_comb begin
    for (int unsigned i = 0; i < ROWS; i++) begin
      row_evict_hit[i] = evict_valid_i &&
          ((row_seen_q[i] && pointer_hit(row_q[i].ptr, evict_set_i, evict_ways_i)) ||
           (row_q[i].prev_valid && pointer_hit(row_q[i].prev_ptr, evict_set_i, evict_ways_i)));
      row_hit[i] = fencei_i || bkpt_write_i || row_evict_hit[i] ||
          (sfence_valid_i && (sfence_all_i || row_q[i].key.asid == sfence_asid_i));
    end
  end

  // Blocks from U1
  // A block that follows a cached block carries that entry's pointer when it
  // took its dangling halfword, and is compared from the cycle it was sent.
  for (genvar k = 0; k < 2; k++) begin : g_legacy
    assign legacy_index[k] = legacy_q[k].seq[INDEX_W-1:0];
    assign legacy_write[k] = legacy_valid_q[k] && !flush_i;
    assign legacy_candidate[k] = legacy_allow_q && legacy_q[k].eligible &&
        (legacy_q[k].filter_hit || !filter_en_q);
    assign legacy_prev_now[k] = pointer_hit(legacy_q[k].prev_ptr, evict_set_i, evict_ways_i);
    assign legacy_prev_before[k] = pointer_hit(legacy_q[k].prev_ptr, evict_prev_set_q,
                                               evict_prev_ways_q);
    assign legacy_hit_now[k] = fencei_i || bkpt_write_i ||
        (evict_valid_i && legacy_q[k].prev_valid && legacy_prev_now[k]) ||
        (sfence_valid_i && (sfence_all_i || legacy_q[k].key.asid == sfence_asid_i));
    assign legacy_hit_before[k] = fencei_q || bkpt_write_q ||
        (evict_prev_valid_q && legacy_q[k].prev_valid && legacy_prev_before[k]) ||
        (sfence_valid_q && (sfence_all_q || legacy_q[k].key.asid == sfence_asid_q));
    assign legacy_mark[k] = legacy_q[k].stale || legacy_hit_now[k] || legacy_hit_before[k];
  end

  always_comb begin
    row_pending = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (legacy_valid_q[k]) begin
        row_pending[legacy_index[k]] = 1'b1;
      end
    end
  end

  // Windows from the instruction cache
  // The two windows of a pair belong to two blocks, so they fill two rows. A
  // row being written from the legacy register already belongs to a younger
  // block, so a window for it is dropped.
  for (genvar k = 0; k < FETCH_WIDTH; k++) begin : g_window
    assign window_index[k] = window_i[k].fetch.seq[INDEX_W-1:0];
    assign window_write[k] = window_valid_i[k] && !flush_i && row_valid_q[window_index[k]] &&
        !row_pending[window_index[k]] && row_seq_q[window_index[k]] == window_i[k].fetch.seq;
    assign window_prev_valid[k] = row_q[window_index[k]].after_uoc ?
        row_q[window_index[k]].prev_valid : window_i[k].prev_valid;
    assign window_prev_ptr[k] = row_q[window_index[k]].after_uoc ?
        row_q[window_index[k]].prev_ptr : window_i[k].prev_ptr;
    assign window_ptr_now[k] = pointer_hit(window_i[k].ptr, evict_set_i, evict_ways_i);
    assign window_prev_now[k] = pointer_hit(window_prev_ptr[k], evict_set_i, evict_ways_i);
    assign window_ptr_before[k] = pointer_hit(window_i[k].ptr, evict_prev_set_q,
                                              evict_prev_ways_q);
    assign window_prev_before[k] = pointer_hit(window_prev_ptr[k], evict_prev_set_q,
                                               evict_prev_ways_q);
    assign window_hit_now[k] = evict_valid_i &&
        (window_ptr_now[k] || (window_prev_valid[k] && window_prev_now[k]));
    assign window_hit_before[k] = evict_prev_valid_q &&
        (window_ptr_before[k] || (window_prev_valid[k] && window_prev_before[k]));
    assign window_mark[k] = window_hit_now[k] || window_hit_before[k];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (legacy_write[k]) begin
        row_seq_q[legacy_index[k]] <= legacy_q[k].seq;
        row_q[legacy_index[k]].key <= legacy_q[k].key;
        row_q[legacy_index[k]].after_uoc <= legacy_q[k].after_uoc;
        row_q[legacy_index[k]].ptr <= '0;
        row_q[legacy_index[k]].prev_valid <= legacy_q[k].prev_valid;
        row_q[legacy_index[k]].prev_ptr <= legacy_q[k].prev_ptr;
        row_q[legacy_index[k]].last_halfword <= '0;
      end
    end
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      if (window_write[k]) begin
        row_q[window_index[k]].ptr <= window_i[k].ptr;
        row_q[window_index[k]].prev_valid <= window_prev_valid[k];
        row_q[window_index[k]].prev_ptr <= window_prev_ptr[k];
        row_q[window_index[k]].last_halfword <= window_i[k].data[LAST_HALFWORD_LSB+:16];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q     <= '0;
      row_seen_q      <= '0;
      row_candidate_q <= '0;
      row_mark_q      <= '0;
    end else begin
      row_mark_q <= row_mark_q | row_hit;
      if (flush_i) begin
        row_valid_q <= '0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (legacy_write[k]) begin
          row_valid_q[legacy_index[k]]     <= 1'b1;
          row_seen_q[legacy_index[k]]      <= 1'b0;
          row_candidate_q[legacy_index[k]] <= legacy_candidate[k];
          row_mark_q[legacy_index[k]]      <= legacy_mark[k];
        end
      end
      for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
        if (window_write[k]) begin
          row_seen_q[window_index[k]] <= 1'b1;
          if (window_i[k].fault != FAULT_NONE) begin
            row_candidate_q[window_index[k]] <= 1'b0;
          end
          if (window_mark[k] || row_hit[window_index[k]]) begin
            row_mark_q[window_index[k]] <= 1'b1;
          end
        end
      end
    end
  end

  // BLOCK BOUNDARIES IN THE MICRO-OP STREAM
  // The block that was open at the end of the last group continues into this
  // one, so a block is captured only from its first micro-op.
  logic open_q;
  seq_t open_seq_q;
  logic [DECODE_WIDTH-1:0] first_uop;
  logic [DONE_WIDTH-1:0] empty_block;
  logic [ROWS-1:0] row_ready;
  index_t [DECODE_WIDTH-1:0] uop_index;
  index_t [DONE_WIDTH-1:0] done_index;
  logic [DECODE_WIDTH-1:0] uop_eligible;
  logic [DONE_WIDTH-1:0] empty_eligible;
  seq_t last_seq;
  logic any_uop;
  logic last_done;
  logic open_done;

  // Rows whose block may start a build
  assign row_ready = row_valid_q & row_seen_q & row_candidate_q & ~row_mark_q & ~row_pending;

  always_comb begin
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      if (i == 0) begin
        first_uop[i] = build_valid_i[i] && !(open_q && build_uop_i[i].seq == open_seq_q);
      end else begin
        first_uop[i] = build_valid_i[i] && build_uop_i[i].seq != build_uop_i[i-1].seq;
      end
      uop_index[i] = build_uop_i[i].seq[INDEX_W-1:0];
      uop_eligible[i] = first_uop[i] && row_ready[uop_index[i]] &&
          row_seq_q[uop_index[i]] == build_uop_i[i].seq;
    end

    for (int unsigned j = 0; j < DONE_WIDTH; j++) begin
      empty_block[j] = build_done_valid_i[j] && !(open_q && build_done_seq_i[j] == open_seq_q);
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        if (build_valid_i[i] && build_uop_i[i].seq == build_done_seq_i[j]) begin
          empty_block[j] = 1'b0;
        end
      end
      done_index[j] = build_done_seq_i[j][INDEX_W-1:0];
      empty_eligible[j] = empty_block[j] && row_ready[done_index[j]] &&
          row_seq_q[done_index[j]] == build_done_seq_i[j];
    end

    any_uop  = build_valid_i[0];
    last_seq = build_uop_i[0].seq;
    for (int unsigned i = 1; i < DECODE_WIDTH; i++) begin
      if (build_valid_i[i]) begin
        last_seq = build_uop_i[i].seq;
      end
    end
    last_done = 1'b0;
    open_done = 1'b0;
    for (int unsigned j = 0; j < DONE_WIDTH; j++) begin
      if (build_done_valid_i[j] && build_done_seq_i[j] == last_seq) begin
        last_done = 1'b1;
      end
      if (build_done_valid_i[j] && build_done_seq_i[j] == open_seq_q) begin
        open_done = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      open_seq_q <= '0;
    end else if (flush_i) begin
      open_q <= 1'b0;
    end else if (any_uop) begin
      open_q     <= !last_done;
      open_seq_q <= last_seq;
    end else if (open_q && open_done) begin
      open_q <= 1'b0;
    end
  end

  // BUILD BUFFER STATE
  build_state_e state_q;
  build_state_e state_d;
  seq_t seq_q;
  uc_key_t key_q;
  logic carry_in_q;
  logic carry_out_q;
  ic_ptr_t ptr_q;
  logic prev_valid_q;
  ic_ptr_t prev_ptr_q;
  logic [15:0] last_halfword_q;
  count_t count_q;
  logic end_dangling_q;  // the last micro-op so far ends at window base + 30
  line_count_t lines_q;
  line_count_t line_q;  // next line to write
  uc_way_t [UC_MAX_LINES-1:0] way_q;
  uop_t uop_q[MAX_UOPS];

  // CAPTURE START
  // A group can end several blocks and begin another. Only the oldest
  // eligible block that begins in it is taken, and every other block of the
  // group goes unbuilt.
  logic start_allowed;
  logic start;
  logic start_found;
  logic empty_found;
  logic start_empty;
  logic [DECODE_WIDTH-1:0] start_pick;  // first eligible block by slot
  logic [DONE_WIDTH-1:0] empty_pick;  // first eligible block with no micro-op
  seq_t start_uop_seq;
  seq_t empty_seq;
  seq_t empty_age;
  logic empty_older;
  seq_t start_seq;
  index_t start_index;
  row_t start_row;
  logic start_carry_in;
  logic start_marked;

  assign start_allowed = state_q == BUILD_IDLE && uoc_en_i && !stop_q && !flush_i && !fencei_i &&
      !sfence_valid_i && !bkpt_write_i;

  // First eligible block by slot, and first eligible block with no micro-op
  always_comb begin
    start_pick = '0;
    start_uop_seq = build_uop_i[0].seq;
    for (int unsigned i = DECODE_WIDTH; i > 0; i--) begin
      if (uop_eligible[i-1]) begin
        start_pick = '0;
        start_pick[i-1] = 1'b1;
        start_uop_seq = build_uop_i[i-1].seq;
      end
    end
    empty_pick = '0;
    empty_seq  = build_done_seq_i[0];
    for (int unsigned j = DONE_WIDTH; j > 0; j--) begin
      if (empty_eligible[j-1]) begin
        empty_pick = '0;
        empty_pick[j-1] = 1'b1;
        empty_seq = build_done_seq_i[j-1];
      end
    end
  end

  assign start_found = |start_pick;
  assign empty_found = |empty_pick;
  // A straddling block often ends in the group that carries the next block's
  // first micro-ops. It is taken when it is the older of the two, because the
  // block after it is sequential and not looked up in legacy mode, so leaving
  // it unbuilt would keep both on the legacy path.
  assign empty_age = start_uop_seq - empty_seq;
  assign empty_older = !empty_age[SEQ_W-1];
  assign start_empty = empty_found && (!start_found || empty_older);
  assign start = (start_found || start_empty) && start_allowed;
  assign start_seq = start_empty ? empty_seq : start_uop_seq;

  assign start_index = start_seq[INDEX_W-1:0];
  assign start_row = row_q[start_index];

  // START MARKS
  // A straddler lies in the previous window, so carry-in shows in the first
  // micro-op's PC. Its first halfword came from the block before, whose mark
  // is inherited unless that block was cached. The marks are found for every
  // slot beside the pick, which only selects one, because the abort decides
  // the next state.
  row_t [DECODE_WIDTH-1:0] slot_row;
  index_t [DECODE_WIDTH-1:0] slot_pred_index;
  logic [DECODE_WIDTH-1:0] slot_carry_in;
  logic [DECODE_WIDTH-1:0] slot_pred_marked;
  logic [DECODE_WIDTH-1:0] slot_marked;
  logic [DONE_WIDTH-1:0] empty_marked;

  for (genvar i = 0; i < DECODE_WIDTH; i++) begin : g_slot_mark
    assign slot_row[i] = row_q[uop_index[i]];
    assign slot_pred_index[i] = uop_index[i] - index_t'(1);
    assign slot_carry_in[i] =
        build_uop_i[i].pc[VA_W-1:WINDOW_OFFSET_W] != slot_row[i].key.window;
    assign slot_pred_marked[i] = !row_valid_q[slot_pred_index[i]] ||
        row_seq_q[slot_pred_index[i]] != build_uop_i[i].seq - seq_t'(1) ||
        row_mark_q[slot_pred_index[i]] || row_hit[slot_pred_index[i]] ||
        row_pending[slot_pred_index[i]];
    assign slot_marked[i] = row_hit[uop_index[i]] ||
        (slot_carry_in[i] && !slot_row[i].after_uoc && slot_pred_marked[i]);
  end

  for (genvar j = 0; j < DONE_WIDTH; j++) begin : g_empty_mark
    assign empty_marked[j] = row_hit[done_index[j]];
  end

  assign start_carry_in = !start_empty && |(start_pick & slot_carry_in);
  assign start_marked = start_empty ? |(empty_pick & empty_marked) : |(start_pick & slot_marked);

  // MICRO-OP CAPTURE
  logic capturing;
  seq_t capture_seq;
  logic [DECODE_WIDTH-1:0] take;
  count_t [DECODE_WIDTH-1:0] position;
  logic [DECODE_WIDTH-1:0] ends_dangling;
  count_t count_base;
  count_t count_next;
  logic end_dangling_next;
  logic exception_seen;
  logic complete;
  logic too_many;
  logic capture_done;
  line_count_t lines_next;
  logic carry_out_next;

  assign capturing   = start || state_q == BUILD_CAPTURE;
  assign capture_seq = start ? start_seq : seq_q;
  assign count_base  = start ? '0 : count_q;

  always_comb begin
    count_next = count_base;
    end_dangling_next = start ? 1'b0 : end_dangling_q;
    exception_seen = 1'b0;
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      take[i] = capturing && build_valid_i[i] && build_uop_i[i].seq == capture_seq;
      position[i] = count_next;
      ends_dangling[i] = {1'b0, build_uop_i[i].pc[WINDOW_OFFSET_W-1:0]} +
          END_W'(build_uop_i[i].length) == DANGLING_END;
      if (take[i]) begin
        count_next = count_next + count_t'(1);
        end_dangling_next = ends_dangling[i];
        if (build_uop_i[i].exc != EXC_NONE) begin
          exception_seen = 1'b1;
        end
      end
    end
    capture_done = 1'b0;
    for (int unsigned j = 0; j < DONE_WIDTH; j++) begin
      if (build_done_valid_i[j] && build_done_seq_i[j] == capture_seq) begin
        capture_done = 1'b1;
      end
    end
    complete = capturing && capture_done;
    too_many = count_next > MAX_UOPS_COUNT;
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
  logic own_ptr_hit;
  logic own_prev_hit;
  logic own_hit;
  logic hard_abort;
  logic write_abort;
  logic abort;

  assign own_ptr_hit = pointer_hit(ptr_q, evict_set_i, evict_ways_i);
  assign own_prev_hit = pointer_hit(prev_ptr_q, evict_set_i, evict_ways_i);
  assign own_hit = evict_valid_i && (own_ptr_hit || (prev_valid_q && own_prev_hit));
  assign hard_abort = fencei_i || sfence_valid_i || bkpt_write_i;
  assign write_abort = hard_abort || own_hit;

  always_comb begin
    case (state_q)
      BUILD_IDLE: abort = start && (start_marked || too_many || exception_seen);
      BUILD_CAPTURE: abort = hard_abort || own_hit || flush_i || too_many || exception_seen;
      BUILD_PLAN: abort = hard_abort || own_hit || stop_q;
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
            state_d = complete ? BUILD_PLAN : BUILD_CAPTURE;
          end
        end
      end
      BUILD_CAPTURE: begin
        if (abort) begin
          state_d   = BUILD_IDLE;
          aborted_o = 1'b1;
        end else if (complete) begin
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
      lines_q <= line_count_t'(1);
      line_q <= '0;
    end else begin
      state_q <= state_d;
      if (capturing && !too_many) begin
        count_q <= count_next;
        end_dangling_q <= end_dangling_next;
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
  // after the block has left the table
  always_ff @(posedge clk_i) begin
    if (start) begin
      seq_q <= start_seq;
      key_q <= start_row.key;
      carry_in_q <= start_carry_in;
      ptr_q <= start_row.ptr;
      prev_valid_q <= start_carry_in && start_row.prev_valid;
      prev_ptr_q <= start_row.prev_ptr;
      last_halfword_q <= start_row.last_halfword;
    end
    if (capturing) begin
      carry_out_q <= carry_out_next;
    end
    if (alloc_valid_o) begin
      way_q <= alloc_way_i;
    end
  end

  // BUFFER WRITES
  // Micro-ops are stored in block order. A block's micro-ops sit in adjacent
  // slots, so in the start cycle slot i goes to position i less the start
  // slot, and the write does not wait for the count of the slots taken.
  logic [DECODE_WIDTH-1:0] capture_take;
  count_t [DECODE_WIDTH-1:0] capture_position;
  logic [DECODE_WIDTH-1:0][DECODE_WIDTH-1:0] same_block;  // slot i holds slot s's block
  logic [MAX_UOPS-1:0][DECODE_WIDTH-1:0] buffer_write;

  always_comb begin
    count_t taken_count;
    taken_count = count_q;
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      capture_take[i] = state_q == BUILD_CAPTURE && build_valid_i[i] &&
          build_uop_i[i].seq == seq_q;
      capture_position[i] = taken_count;
      if (capture_take[i]) begin
        taken_count = taken_count + count_t'(1);
      end
    end

    for (int unsigned s = 0; s < DECODE_WIDTH; s++) begin
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        same_block[s][i] = i >= s && build_valid_i[i] &&
            build_uop_i[i].seq == build_uop_i[s].seq;
      end
    end

    for (int unsigned p = 0; p < MAX_UOPS; p++) begin
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        buffer_write[p][i] = capture_take[i] && capture_position[i] == count_t'(p);
        if (p <= i) begin
          buffer_write[p][i] = buffer_write[p][i] ||
              (start && !start_empty && start_pick[i-p] && same_block[i-p][i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < MAX_UOPS; p++) begin
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        if (buffer_write[p][i]) begin
          uop_q[p] <= build_uop_i[i];
        end
      end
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
      keyed_q <= state_q == BUILD_CAPTURE || state_q == BUILD_PLAN || state_q == BUILD_WAIT;
      planned_q <= keyed_q && (state_q == BUILD_PLAN || state_q == BUILD_WAIT);
    end
  end

  assign slot_req_o = state_q == BUILD_WAIT && planned_q && alloc_ready_i;
  assign alloc_key_o = key_q;
  assign alloc_carry_in_o = carry_in_q;
  assign alloc_lines_o = lines_q;
  assign alloc_carry_out_o = carry_out_q;
  assign alloc_carry_bits_o = carry_out_q ? last_halfword_q : '0;
  assign alloc_ptr_o = ptr_q;
  assign alloc_prev_valid_o = prev_valid_q;
  assign alloc_prev_ptr_o = prev_ptr_q;

  // LINE WRITES
  count_t line_left;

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

  always_comb begin
    line_left = count_q;
    for (int unsigned k = 1; k < MAX_LINES; k++) begin
      if (line_q >= line_count_t'(k)) begin
        line_left = line_left - LINE_UOPS_COUNT;
      end
    end
    wr_line_o.count = line_left > LINE_UOPS_COUNT ? UC_UOP_COUNT_W'(UC_LINE_UOPS) :
        UC_UOP_COUNT_W'(line_left);
    wr_line_o.last = last_line;
    for (int unsigned j = 0; j < UC_LINE_UOPS; j++) begin
      wr_line_o.uop[j] = '0;
      for (int unsigned k = 0; k < MAX_LINES; k++) begin
        if (line_q == line_count_t'(k) && count_t'(j) < line_left) begin
          wr_line_o.uop[j] = uop_q[k*UC_LINE_UOPS+j];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The start's mark from its own row, as the slot marks must give it
  index_t start_pred_index;
  logic start_pred_marked;
  logic start_marked_row;

  assign start_pred_index = start_index - index_t'(1);
  assign start_pred_marked = !row_valid_q[start_pred_index] ||
      row_seq_q[start_pred_index] != start_seq - seq_t'(1) || row_mark_q[start_pred_index] ||
      row_hit[start_pred_index] || row_pending[start_pred_index];
  assign start_marked_row = row_hit[start_index] ||
      (start_carry_in && !start_row.after_uoc && start_pred_marked);

  // The buffer writes from the count of the slots taken
  logic [MAX_UOPS-1:0][DECODE_WIDTH-1:0] take_write;

  always_comb begin
    for (int unsigned p = 0; p < MAX_UOPS; p++) begin
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        take_write[p][i] = take[i] && position[i] == count_t'(p);
      end
    end
  end

  // A window leaves the cache at least two cycles after U1 sent its block.
  logic [FETCH_WIDTH-1:0] window_early;

  always_comb begin
    window_early = '0;
    for (int unsigned k = 0; k < FETCH_WIDTH; k++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        if (window_valid_i[k] && legacy_valid_q[j] && window_i[k].fetch.seq == legacy_q[j].seq) begin
          window_early[k] = 1'b1;
        end
      end
    end
  end

  `TK_ASSERT(LegacySecondNeedsFirst, legacy_valid_i[1] |-> legacy_valid_i[0])
  `TK_ASSERT(StaleNeedsCarry, legacy_valid_i[0] && legacy_stale_i[0] |-> legacy_i[0].uoc_carry)
  `TK_ASSERT(WindowAfterRow, window_early == '0)
  `TK_ASSERT(StartMarkedAsRow, start |-> start_marked == start_marked_row)
  `TK_ASSERT(BufferWriteAsTake, buffer_write == take_write)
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
  `TK_ASSERT_KNOWN(SlotReqKnown, slot_req_o)
  `TK_ASSERT_KNOWN(WriteValidKnown, wr_valid_o)
  `TK_ASSERT_KNOWN(EventsKnown, {built_o, aborted_o})

  `TK_COVER(CoverEmptyBlockBuild, start && start_empty)
  `TK_COVER(CoverEmptyBeforeUopBlock, start && start_empty && start_found)
  `TK_COVER(CoverCarryInBuild, start && start_carry_in)
  `TK_COVER(CoverThreeLines, alloc_valid_o && lines_q == line_count_t'(MAX_LINES))
  `TK_COVER(CoverWriteStall, wr_valid_o && !wr_ready_i)
  `TK_COVER(CoverDuplicateDrop, alloc_valid_o && alloc_duplicate_i)
  `TK_COVER(CoverSurviveFlush, flush_i && state_q == BUILD_WAIT)
`endif

endmodule
