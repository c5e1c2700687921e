// Instruction cache redo queue: blocks read again after a replay or miss, in order.
`include "tk_assert.svh"

module tk_icache_redo
  import tk_pkg::*;
#(
    // New blocks wait while the queue holds any, so it never holds more than
    // the blocks at I1 and I2 together.
    localparam int unsigned DEPTH = 2 * FETCH_WIDTH,
    localparam int unsigned PUSH = 2 * FETCH_WIDTH,  // blocks at I2, then blocks at I1
    localparam int unsigned ENTRY_COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,
    input logic clear_i,  // a fill error drops every block behind it

    // HEAD TO I1
    output logic                  head_valid_o,
    output fetch_t                head_fetch_o,
    output logic                  head_wait_o,       // a miss that waits for the miss unit
    output logic                  head_way_valid_o,  // read this way, not the predicted one
    output logic   [IC_WAY_W-1:0] head_way_o,
    input  logic                  pop_i,

    // PUSH AHEAD OF THE QUEUE
    // Pushed blocks are older than every queued one and listed oldest first.
    // push_valid_i names the blocks that go back when push_i is high.
    input logic                            push_i,
    input logic   [PUSH-1:0]               push_valid_i,
    input fetch_t [PUSH-1:0]               push_fetch_i,
    input logic   [PUSH-1:0]               push_wait_i,
    input logic   [PUSH-1:0]               push_way_valid_i,
    input logic   [PUSH-1:0][IC_WAY_W-1:0] push_way_i,

    output logic [ENTRY_COUNT_W-1:0] count_o
);

  localparam int unsigned CANDIDATES = PUSH + DEPTH;
  localparam int unsigned LATE = FETCH_WIDTH;  // the blocks at I2
  localparam int unsigned CHOICES = 2 ** LATE;
  localparam int unsigned KEEP = CHOICES;  // nothing pushed

  typedef struct packed {
    fetch_t fetch;
    logic wait_miss;
    logic way_valid;
    logic [IC_WAY_W-1:0] way;
  } entry_t;

  entry_t [DEPTH-1:0] entry_q;
  entry_t [DEPTH-1:0] entry_d;
  logic [ENTRY_COUNT_W-1:0] count_q;
  logic [ENTRY_COUNT_W-1:0] count_d;

  // CANDIDATES
  // The pushed blocks, then the queue less its popped head.
  entry_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;

  always_comb begin
    for (int unsigned k = 0; k < PUSH; k++) begin
      candidate[k].fetch = push_fetch_i[k];
      candidate[k].wait_miss = push_wait_i[k];
      candidate[k].way_valid = push_way_valid_i[k];
      candidate[k].way = push_way_i[k];
      candidate_valid[k] = push_valid_i[k];
    end
    for (int unsigned k = 0; k < DEPTH; k++) begin
      if (pop_i) begin
        candidate[PUSH+k] = (k + 1 < DEPTH) ? entry_q[(k+1)%DEPTH] : '0;
        candidate_valid[PUSH+k] = ENTRY_COUNT_W'(k + 1) < count_q;
      end else begin
        candidate[PUSH+k] = entry_q[k];
        candidate_valid[PUSH+k] = ENTRY_COUNT_W'(k) < count_q;
      end
    end
  end

  // COMPACTION
  // Whether the blocks at I2 go back is known only late in the cycle, so the
  // queue is compacted for every choice of them, and for no push at all,
  // and the choice is made last.
  entry_t [KEEP:0][DEPTH-1:0] choice_entry;
  logic [KEEP:0][ENTRY_COUNT_W-1:0] choice_count;

  always_comb begin
    int unsigned fill;
    logic taken;
    for (int unsigned choice = 0; choice <= KEEP; choice++) begin
      fill = 0;
      choice_entry[choice] = entry_q;
      for (int unsigned k = 0; k < CANDIDATES; k++) begin
        if (k < LATE) begin
          taken = choice != KEEP && choice[k];
        end else if (k < PUSH) begin
          taken = choice != KEEP && candidate_valid[k];
        end else begin
          taken = candidate_valid[k];
        end
        if (taken) begin
          if (fill < DEPTH) begin
            choice_entry[choice][fill] = candidate[k];
          end
          fill++;
        end
      end
      choice_count[choice] = (fill > DEPTH) ? ENTRY_COUNT_W'(DEPTH) : ENTRY_COUNT_W'(fill);
    end
  end

  always_comb begin
    entry_d = choice_entry[KEEP];
    count_d = choice_count[KEEP];
    if (push_i) begin
      entry_d = choice_entry[push_valid_i[LATE-1:0]];
      count_d = choice_count[push_valid_i[LATE-1:0]];
    end
    if (flush_i || clear_i) begin
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign head_valid_o = count_q != '0;
  assign head_fetch_o = entry_q[0].fetch;
  assign head_wait_o = entry_q[0].wait_miss;
  assign head_way_valid_o = entry_q[0].way_valid;
  assign head_way_o = entry_q[0].way;
  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned total;

  always_comb begin
    total = 0;
    for (int unsigned k = 0; k < CANDIDATES; k++) begin
      if (candidate_valid[k] && (push_i || k >= PUSH)) begin
        total++;
      end
    end
  end

  `TK_ASSERT(redo_no_overflow, total <= DEPTH)
`endif
  `TK_ASSERT(redo_pop_head, pop_i |-> head_valid_o)
  `TK_ASSERT(redo_flags_at_head,
             count_q > ENTRY_COUNT_W'(1) |-> !entry_q[1].wait_miss && !entry_q[1].way_valid)
  `TK_ASSERT_KNOWN(redo_count_known, count_q)

endmodule
