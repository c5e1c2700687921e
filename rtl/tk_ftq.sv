// Fetch target queue: predicted blocks, translation, breakpoints and retention.
`include "tk_assert.svh"

module tk_ftq
  import tk_pkg::*;
#(
    parameter int unsigned ENTRIES = FTQ_DEPTH
) (
    input logic clk_i,
    // Ready is gated by the reset as well as flopped under it.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // PREDICTOR
    input  logic        [PRED_WIDTH-1:0] pred_valid_i,
    input  pred_block_t [PRED_WIDTH-1:0] pred_block_i,
    output logic                         pred_ready_o,

    // REDIRECT AND RESYNC
    input  logic  redirect_valid_i,
    input  va_t   redirect_pc_i,
    input  asid_t redirect_asid_i,
    input  logic  redirect_xlate_i,
    input  logic  resync_req_i,
    output logic  resync_valid_o,
    output va_t   resync_pc_o,

    // ITLB
    output logic   itlb_req_valid_o,
    input  logic   itlb_req_ready_i,
    output vpn_t   itlb_req_vpn_o,
    output asid_t  itlb_req_asid_o,
    output logic   itlb_req_xlate_o,
    input  logic   itlb_resp_valid_i,
    input  ppn_t   itlb_resp_ppn_i,
    input  fault_e itlb_resp_fault_i,
    input  logic   sfence_i,

    // BREAKPOINTS
    input bkpt_t [BKPT_COUNT-1:0] bkpt_i,

    // PRESENTATION TO U1
    output logic   [1:0] present_valid_o,
    output fetch_t [1:0] present_o,
    input  logic   [1:0] present_take_i,
    output seq_t         next_seq_o,

    // DELIVERY
    input  logic     deliver_valid_i,
    input  deliver_t deliver_i,
    output logic     pending_o,        // a block with no micro-op taken yet, for the watchdog

    // SNOOP CHECK
    input  logic     snoop_check_valid_i,
    input  pa_line_t snoop_check_line_i,
    output logic     snoop_check_hit_o
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned VPN_LSB = PAGE_OFFSET_W - WINDOW_OFFSET_W;  // page within a window
  localparam int unsigned LINE_LSB = LINE_OFFSET_W - WINDOW_OFFSET_W;  // line within a window
  localparam seq_t FREE_FOR_READY = seq_t'(ENTRIES - PRED_WIDTH);

  typedef logic [INDEX_W-1:0] index_t;
  typedef ftq_block_t block_t;
  typedef ftq_xlate_t xlate_t;

  // PARAMETER CHECKS
  if (ENTRIES < 4 || ENTRIES > (1 << (SEQ_W - 1)) || (ENTRIES & (ENTRIES - 1)) != 0)
  begin : g_entries_check
    $error("ENTRIES must be a power of two from 4 to %0d", 1 << (SEQ_W - 1));
  end

  if (PRED_WIDTH != 2) begin : g_pred_width_check
    $error("The enqueue logic takes exactly two blocks per cycle");
  end

  // CONTEXT
  asid_t context_asid_q;
  logic context_xlate_q;

  // POINTERS
  seq_t head_q;  // oldest retained block
  seq_t head_d;
  seq_t tail_q;  // next block to enqueue
  seq_t tail_d;
  seq_t present_q;  // next block for the presentation stage
  seq_t present_d;
  seq_t occupancy;
  logic ready_q;
  logic ready_d;

  // RING
  block_t block_q[ENTRIES];
  xlate_t entry_xlate_q[ENTRIES];
  index_t group_q[ENTRIES];  // block that made the lookup this block uses
  logic [ENTRIES-1:0] translated_q;
  logic [ENTRIES-1:0] retained;
  index_t retained_offset[ENTRIES];
  logic [ENTRIES-1:0] enq_write[PRED_WIDTH];
  logic [ENTRIES-1:0] resp_write;

  // ENQUEUE
  logic enq_accept;
  logic [PRED_WIDTH-1:0] enq_valid;
  logic [PRED_WIDTH-1:0] enq_store;  // written into the ring, in a flush cycle too
  logic [PRED_WIDTH-1:0] enq_reuse;
  logic [PRED_WIDTH-1:0] enq_translated;
  seq_t [PRED_WIDTH-1:0] enq_seq;
  vpn_t [PRED_WIDTH-1:0] enq_vpn;
  block_t [PRED_WIDTH-1:0] enq_block;
  index_t [PRED_WIDTH-1:0] enq_group;
  xlate_t [PRED_WIDTH-1:0] enq_xlate;
  logic enq_last;  // youngest block enqueued this cycle

  // PREVIOUS BLOCK
  logic prev_valid_q;
  logic prev_taken_q;
  va_window_t prev_window_q;
  logic page_valid_q;  // translation of the previous block may be reused

  // TRANSLATION
  index_t [PRED_WIDTH-1:0] enq_index;
  vpn_t [ENTRIES-1:0] ring_vpn;
  logic resp_live;
  index_t resp_leader;
  xlate_t resp_xlate;

  // PRESENTATION READ PORTS
  index_t [SLOTS-1:0] read_index;
  block_t [SLOTS-1:0] read_block;
  xlate_t [SLOTS-1:0] read_xlate;
  logic [SLOTS-1:0] read_translated;
  index_t third_index;
  pa_window_t third_pa_window;

  // DELIVERY AND SNOOP CHECK
  logic deliver_live;
  index_t deliver_index;
  logic [ENTRIES-1:0] snoop_match;

  // CONTEXT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_asid_q  <= '0;
      context_xlate_q <= 1'b0;
    end else if (redirect_valid_i) begin
      context_asid_q  <= redirect_asid_i;
      context_xlate_q <= redirect_xlate_i;
    end
  end

  // ENQUEUE
  // Both offered blocks transfer together. In a flush cycle they are accepted
  // and dropped.
  assign pred_ready_o = ready_q & rst_ni;
  assign enq_accept   = pred_valid_i[0] & pred_ready_o;
  assign enq_valid[0] = enq_accept & ~flush_i;
  assign enq_valid[1] = enq_accept & pred_valid_i[1] & ~flush_i;
  assign enq_last     = enq_valid[1];

  // The ring is written in a flush cycle as well, so that the redirect does
  // not reach its write enables. The tail stays, and the entry is written
  // again before anything reads it.
  assign enq_store[0] = enq_accept;
  assign enq_store[1] = enq_accept & pred_valid_i[1];

  always_comb begin
    for (int unsigned k = 0; k < PRED_WIDTH; k++) begin
      enq_seq[k]            = tail_q + seq_t'(k);
      enq_index[k]          = enq_seq[k][INDEX_W-1:0];
      enq_vpn[k]            = pred_block_i[k].start_pc[VA_W-1:PAGE_OFFSET_W];
      enq_block[k].window   = pred_block_i[k].start_pc[VA_W-1:WINDOW_OFFSET_W];
      enq_block[k].start_hw = pred_block_i[k].start_pc[WINDOW_OFFSET_W-1:1];
      enq_block[k].end_hw   = pred_block_i[k].end_hw;
      enq_block[k].taken    = pred_block_i[k].taken;
      enq_block[k].target   = pred_block_i[k].next_pc;
    end
    enq_block[0].sequential = prev_valid_q & ~prev_taken_q;
    enq_block[1].sequential = ~pred_block_i[0].taken;
  end

  // Reuse check
  // The context only changes with a redirect, which flushes, so a page match
  // with the previous block is enough. Blocks offered with sfence_i look up.
  assign enq_reuse[0] = page_valid_q && !sfence_i &&
      enq_vpn[0] == prev_window_q[VA_WINDOW_W-1:VPN_LSB];
  assign enq_reuse[1] = enq_vpn[1] == enq_vpn[0];

  // Previous block and page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_taken_q <= 1'b0;
      page_valid_q <= 1'b0;
    end else if (flush_i) begin
      prev_valid_q <= 1'b0;
      page_valid_q <= 1'b0;
    end else if (enq_valid[0]) begin
      prev_valid_q <= 1'b1;
      prev_taken_q <= pred_block_i[enq_last].taken;
      page_valid_q <= 1'b1;
    end else if (sfence_i) begin
      page_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_valid[0]) begin
      prev_window_q <= enq_block[enq_last].window;
    end
  end

  // POINTERS
  assign tail_d = tail_q + seq_t'(enq_valid[0]) + seq_t'(enq_valid[1]);
  assign occupancy = tail_q - head_q;

  always_comb begin
    head_d = head_q;
    if (flush_i) begin
      head_d = tail_q;
    end else if (deliver_live) begin
      head_d = deliver_i.seq;
    end
  end

  assign ready_d = (tail_d - head_d) <= FREE_FOR_READY;

  // Ready resets high so that the first block after reset is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      present_q <= '0;
      ready_q   <= 1'b1;
    end else begin
      head_q    <= head_d;
      tail_q    <= tail_d;
      present_q <= present_d;
      ready_q   <= ready_d;
    end
  end

  // RING
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      retained_offset[i] = index_t'(i) - head_q[INDEX_W-1:0];
      retained[i] = seq_t'(retained_offset[i]) < occupancy;
      for (int unsigned k = 0; k < PRED_WIDTH; k++) begin
        enq_write[k][i] = enq_store[k] && enq_seq[k][INDEX_W-1:0] == index_t'(i);
      end
      resp_write[i] = resp_live && retained[i] && !translated_q[i] && group_q[i] == resp_leader;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (enq_write[0][i]) begin
        block_q[i]       <= enq_block[0];
        group_q[i]       <= enq_group[0];
        entry_xlate_q[i] <= enq_xlate[0];
      end else if (enq_write[1][i]) begin
        block_q[i]       <= enq_block[1];
        group_q[i]       <= enq_group[1];
        entry_xlate_q[i] <= enq_xlate[1];
      end else if (resp_write[i]) begin
        entry_xlate_q[i] <= resp_xlate;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      translated_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (enq_write[0][i]) begin
          translated_q[i] <= enq_translated[0];
        end else if (enq_write[1][i]) begin
          translated_q[i] <= enq_translated[1];
        end else if (resp_write[i]) begin
          translated_q[i] <= 1'b1;
        end
      end
    end
  end

  // TRANSLATION
  for (genvar i = 0; i < ENTRIES; i++) begin : g_ring_vpn
    assign ring_vpn[i] = block_q[i].window[VA_WINDOW_W-1:VPN_LSB];
  end

  tk_ftq_xlate #(
      .ENTRIES(ENTRIES)
  ) u_xlate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .enq_valid_i      (enq_valid),
      .enq_reuse_i      (enq_reuse),
      .enq_index_i      (enq_index),
      .enq_translated_o (enq_translated),
      .enq_group_o      (enq_group),
      .enq_xlate_o      (enq_xlate),
      .ring_vpn_i       (ring_vpn),
      .resp_live_o      (resp_live),
      .resp_leader_o    (resp_leader),
      .resp_xlate_o     (resp_xlate),
      .context_asid_i   (context_asid_q),
      .context_xlate_i  (context_xlate_q),
      .itlb_req_valid_o (itlb_req_valid_o),
      .itlb_req_ready_i (itlb_req_ready_i),
      .itlb_req_vpn_o   (itlb_req_vpn_o),
      .itlb_req_asid_o  (itlb_req_asid_o),
      .itlb_req_xlate_o (itlb_req_xlate_o),
      .itlb_resp_valid_i(itlb_resp_valid_i),
      .itlb_resp_ppn_i  (itlb_resp_ppn_i),
      .itlb_resp_fault_i(itlb_resp_fault_i)
  );

  // PRESENTATION READ PORTS
  // The two oldest blocks not yet presented, and the block after them for the
  // second one's pair flag
  for (genvar k = 0; k < SLOTS; k++) begin : g_read
    assign read_index[k] = present_q[INDEX_W-1:0] + index_t'(k);
    assign read_block[k] = block_q[read_index[k]];
    assign read_xlate[k] = entry_xlate_q[read_index[k]];
    assign read_translated[k] = translated_q[read_index[k]];
  end

  assign third_index = present_q[INDEX_W-1:0] + index_t'(2);
  assign third_pa_window = {
    entry_xlate_q[third_index].ppn, block_q[third_index].window[VPN_LSB-1:0]
  };

  // PRESENTATION
  tk_ftq_present u_present (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .tail_i            (tail_q),
      .present_seq_i     (present_q),
      .present_seq_o     (present_d),
      .read_block_i      (read_block),
      .read_xlate_i      (read_xlate),
      .read_translated_i (read_translated),
      .third_pa_window_i (third_pa_window),
      .third_translated_i(translated_q[third_index]),
      .third_fault_i     (entry_xlate_q[third_index].fault),
      .context_asid_i    (context_asid_q),
      .context_xlate_i   (context_xlate_q),
      .bkpt_i            (bkpt_i),
      .present_valid_o   (present_valid_o),
      .present_o         (present_o),
      .present_take_i    (present_take_i)
  );

  assign next_seq_o = tail_q;

  // DELIVERY AND RESYNC
  // A block whose translation has not returned may lie on the snooped line,
  // so it counts as a match. Its micro-ops then always come from a fetch after
  // the resync, never from one that straddles the snoop.
  assign deliver_live = deliver_valid_i & ~flush_i;
  assign deliver_index = deliver_i.seq[INDEX_W-1:0];

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      snoop_match[i] = retained[i] && (!translated_q[i] ||
          (entry_xlate_q[i].fault == FAULT_NONE &&
           {entry_xlate_q[i].ppn, block_q[i].window[VPN_LSB-1:LINE_LSB]} == snoop_check_line_i));
    end
  end

  tk_ftq_resync #(
      .ENTRIES(ENTRIES)
  ) u_resync (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .redirect_valid_i   (redirect_valid_i),
      .redirect_pc_i      (redirect_pc_i),
      .enq_valid_i        (enq_valid[0]),
      .enq_pc_i           (pred_block_i[0].start_pc),
      .occupancy_i        (occupancy),
      .deliver_live_i     (deliver_live),
      .deliver_next_pc_i  (deliver_i.next_pc),
      .deliver_window_i   (block_q[deliver_index].window),
      .deliver_end_hw_i   (block_q[deliver_index].end_hw),
      .deliver_taken_i    (block_q[deliver_index].taken),
      .deliver_target_i   (block_q[deliver_index].target),
      .pending_o          (pending_o),
      .snoop_check_valid_i(snoop_check_valid_i),
      .snoop_match_i      (snoop_match),
      .snoop_check_hit_o  (snoop_check_hit_o),
      .resync_req_i       (resync_req_i),
      .resync_valid_o     (resync_valid_o),
      .resync_pc_o        (resync_pc_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  seq_t issue_expect_q;
  logic fault_issued_q;
  seq_t issue_ptr;
  logic [SLOTS-1:0] take;
  logic [PRED_WIDTH-1:0] pred_shape_ok;
  va_t [PRED_WIDTH-1:0] sequential_pc;

  assign take = present_take_i & present_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_expect_q <= '0;
      fault_issued_q <= 1'b0;
    end else if (flush_i) begin
      issue_expect_q <= tail_q;
      fault_issued_q <= 1'b0;
    end else if (take[0]) begin
      issue_expect_q <= issue_expect_q + seq_t'(take[0]) + seq_t'(take[1]);
      fault_issued_q <= fault_issued_q || present_o[0].fault != FAULT_NONE ||
          (take[1] && present_o[1].fault != FAULT_NONE);
    end
  end

  assign issue_ptr = present_valid_o[0] ? present_o[0].seq : present_q;
  assign sequential_pc[0] = {prev_window_q + va_window_t'(1), WINDOW_OFFSET_W'(0)};
  assign sequential_pc[1] = {enq_block[0].window + va_window_t'(1), WINDOW_OFFSET_W'(0)};

  // Predictor contract
  for (genvar k = 0; k < PRED_WIDTH; k++) begin : g_pred_check
    assign pred_shape_ok[k] = !pred_block_i[k].start_pc[0] &&
        pred_block_i[k].start_pc[WINDOW_OFFSET_W-1:1] <= pred_block_i[k].end_hw;

    `TK_ASSERT(PredInWindow, pred_valid_i[k] |-> pred_shape_ok[k])
    `TK_ASSERT(
        PredSequential,
        enq_valid[k] && enq_block[k].sequential |-> pred_block_i[k].start_pc == sequential_pc[k])
  end

  `TK_ASSERT(PredSecondNeedsFirst, pred_valid_i[1] |-> pred_valid_i[0])
  `TK_ASSERT(PredNoOverflow,
             enq_accept |-> occupancy + seq_t'(1) + seq_t'(pred_valid_i[1]) <= seq_t'(ENTRIES))

  // Flush sources
  `TK_ASSERT(RedirectFlushes, redirect_valid_i |-> flush_i)
  `TK_ASSERT(ResyncFlushes, resync_valid_o |-> flush_i)

  // Queue pointers
  `TK_ASSERT(OccupancyBound, occupancy <= seq_t'(ENTRIES))
  `TK_ASSERT(PresentInQueue, present_q - head_q <= occupancy)

  // Issue order
  `TK_ASSERT(TakeInOrder, take[0] |-> present_o[0].seq == issue_expect_q)
  `TK_ASSERT(TakeNoneAfterFault, take[0] |-> !fault_issued_q)

  // Release
  `TK_ASSERT(DeliverNotInFlush, deliver_valid_i |-> !flush_i)
  `TK_ASSERT(DeliverIssued, deliver_live |-> deliver_i.seq - head_q < issue_ptr - head_q)
  `TK_ASSERT_KNOWN(PredReadyKnown, pred_ready_o)

  `TK_COVER(CoverTwoBlocks, enq_valid[1])
  `TK_COVER(CoverFaultIssued, take[0] && present_o[0].fault != FAULT_NONE)
`endif

endmodule
