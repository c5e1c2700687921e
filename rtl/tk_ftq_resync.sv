// Resync part of the FTQ: the resume pc of the oldest undelivered instruction, snoop hits and the resync pulse.
`include "tk_assert.svh"

module tk_ftq_resync
  import tk_pkg::*;
#(
    parameter int unsigned ENTRIES = FTQ_DEPTH
) (
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // REDIRECT AND ENQUEUE
    input logic redirect_valid_i,
    input va_t  redirect_pc_i,
    input logic enq_valid_i,       // a block is enqueued this cycle
    input va_t  enq_pc_i,          // its start pc
    input seq_t occupancy_i,       // retained blocks

    // DELIVERY
    input  logic       deliver_live_i,
    input  va_t        deliver_next_pc_i,
    input  va_window_t deliver_window_i,   // the delivered block, read from the ring
    input  halfword_t  deliver_end_hw_i,
    input  logic       deliver_taken_i,
    input  va_t        deliver_target_i,
    output logic       pending_o,

    // SNOOP CHECK AND RESYNC
    input  logic               snoop_check_valid_i,
    input  logic [ENTRIES-1:0] snoop_match_i,
    output logic               snoop_check_hit_o,
    input  logic               resync_req_i,
    output logic               resync_valid_o,
    output va_t                resync_pc_o
);

  // DELIVERY AND RESYNC
  logic deliver_live;
  va_window_t deliver_window;
  halfword_t deliver_end_hw;
  logic deliver_taken;
  va_t deliver_target;
  logic deliver_inside;
  va_t deliver_successor;
  logic delivered_q;
  va_t resume_pc_q;  // oldest instruction not yet delivered
  va_t resume_pc_d;
  logic resync_valid_q;
  logic resync_valid_d;
  seq_t occupancy;

  // SNOOP CHECK
  logic [ENTRIES-1:0] snoop_match;
  logic snoop_hit_q;
  logic snoop_hit_d;

  assign occupancy = occupancy_i;
  assign snoop_match = snoop_match_i;

  // DELIVERY
  // The resume pc follows the delivered pointer. Until something is delivered
  // it is the first block's start, or the redirect or resync pc.
  assign deliver_live = deliver_live_i;
  assign deliver_window = deliver_window_i;
  assign deliver_end_hw = deliver_end_hw_i;
  assign deliver_taken = deliver_taken_i;
  assign deliver_target = deliver_target_i;
  assign deliver_inside = deliver_next_pc_i[VA_W-1:WINDOW_OFFSET_W] == deliver_window &&
      deliver_next_pc_i[WINDOW_OFFSET_W-1:1] <= deliver_end_hw;
  assign deliver_successor = deliver_taken ? deliver_target :
      {deliver_window + va_window_t'(1), WINDOW_OFFSET_W'(0)};

  always_comb begin
    resume_pc_d = resume_pc_q;
    if (flush_i) begin
      resume_pc_d = redirect_valid_i ? redirect_pc_i : resume_pc_q;
    end else if (deliver_live) begin
      resume_pc_d = deliver_inside ? deliver_next_pc_i : deliver_successor;
    end else if (!delivered_q && occupancy == '0 && enq_valid_i) begin
      resume_pc_d = enq_pc_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q <= 1'b0;
      resume_pc_q <= '0;
    end else begin
      delivered_q <= !flush_i && (delivered_q || deliver_live);
      resume_pc_q <= resume_pc_d;
    end
  end

  // SNOOP CHECK
  // A flush in the compare cycle empties the queue, so its hit is dropped.
  assign snoop_hit_d = snoop_check_valid_i && !flush_i && |snoop_match;

  // RESYNC
  // Requesters hold their level until they see the pulse, so a request is not
  // taken again in the pulse cycle.
  assign resync_valid_d = (resync_req_i | snoop_hit_d) & ~resync_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_hit_q    <= 1'b0;
      resync_valid_q <= 1'b0;
    end else begin
      snoop_hit_q    <= snoop_hit_d;
      resync_valid_q <= resync_valid_d;
    end
  end

  // PENDING BLOCKS
  // The head is the block of the last micro-op taken, so every younger
  // retained block has had nothing taken. Before the first micro-op taken
  // since a flush, every retained block counts. The head's own remaining
  // micro-ops are not counted, because the head stays retained after its
  // last one is taken until a younger block delivers.
  assign pending_o = delivered_q ? occupancy > seq_t'(1) : occupancy != '0;

  assign snoop_check_hit_o = snoop_hit_q;
  assign resync_valid_o = resync_valid_q;
  assign resync_pc_o = resume_pc_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `TK_ASSERT(ResyncPulse, resync_valid_o |=> !resync_valid_o)
  `TK_ASSERT(DeliverOutsideFlush, deliver_live |-> !flush_i)
  `TK_ASSERT_KNOWN(ResyncValidKnown, resync_valid_o)
  `TK_ASSERT_KNOWN(SnoopHitKnown, snoop_check_hit_o)

  `TK_COVER(CoverSnoopHit, snoop_hit_q)
`endif

endmodule
