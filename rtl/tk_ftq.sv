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
  localparam int unsigned LOOKUP_PTR_W = INDEX_W + 1;
  localparam int unsigned XLATE_COUNT_W = $clog2(ITLB_OUTSTANDING + 1);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned VPN_LSB = PAGE_OFFSET_W - WINDOW_OFFSET_W;  // page within a window
  localparam int unsigned LINE_LSB = LINE_OFFSET_W - WINDOW_OFFSET_W;  // line within a window
  localparam seq_t FREE_FOR_READY = seq_t'(ENTRIES - PRED_WIDTH);
  localparam logic [XLATE_COUNT_W-1:0] OUTSTANDING_MAX = XLATE_COUNT_W'(ITLB_OUTSTANDING);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [LOOKUP_PTR_W-1:0] lookup_ptr_t;
  typedef logic [XLATE_COUNT_W-1:0] xlate_count_t;

  typedef struct packed {
    va_window_t window;
    halfword_t  start_hw;
    halfword_t  end_hw;
    logic       taken;
    logic       sequential;
    va_t        target;      // predicted next pc when taken
  } block_t;

  typedef struct packed {
    ppn_t   ppn;
    fault_e fault;
  } xlate_t;

  localparam halfword_t LAST_HALFWORD = halfword_t'(HALFWORDS - 1);

  // BREAKPOINT MASK
  // Bit 0 stands for the straddler start at window base - 2, which lies in the
  // previous window, so it is matched through the window after each address.
  function automatic logic [BKPT_MASK_W-1:0] window_bkpt_mask(
      input va_window_t window, input bkpt_t [BKPT_COUNT-1:0] bkpt,
      input va_window_t [BKPT_COUNT-1:0] next_window);
    logic [BKPT_MASK_W-1:0] mask;
    mask = '0;
    for (int unsigned k = 0; k < BKPT_COUNT; k++) begin
      if (bkpt[k].enable && bkpt[k].addr[VA_W-1:WINDOW_OFFSET_W] == window) begin
        for (int unsigned h = 0; h < HALFWORDS; h++) begin
          if (bkpt[k].addr[WINDOW_OFFSET_W-1:1] == halfword_t'(h)) begin
            mask[h+1] = 1'b1;
          end
        end
      end
      if (bkpt[k].enable && next_window[k] == window &&
          bkpt[k].addr[WINDOW_OFFSET_W-1:1] == LAST_HALFWORD) begin
        mask[0] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Mask bits start_hw .. end_hw + 1, the addresses from block start - 2 to
  // the block's last halfword
  function automatic logic [BKPT_MASK_W-1:0] block_bkpt_range(input halfword_t start_hw,
                                                              input halfword_t end_hw);
    logic [BKPT_MASK_W-1:0] low;
    logic [BKPT_MASK_W-1:0] high;
    low  = {BKPT_MASK_W{1'b1}} << start_hw;
    high = {BKPT_MASK_W{1'b1}} >> (LAST_HALFWORD - end_hw);
    return low & high;
  endfunction

  function automatic logic windows_pair(input pa_window_t older, input pa_window_t younger);
    return older[PA_WINDOW_W-1:LINE_LSB] == younger[PA_WINDOW_W-1:LINE_LSB] ||
        (older[LINE_LSB] != younger[LINE_LSB] && older[0] != younger[0]);
  endfunction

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
  seq_t queued;  // blocks not yet presented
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
  logic [PRED_WIDTH-1:0] enq_reuse;
  logic [PRED_WIDTH-1:0] enq_leader;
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

  // LATEST LOOKUP
  index_t leader_q;
  logic leader_done_q;
  xlate_t leader_xlate_q;
  logic leader_hit;
  logic leader_done;
  xlate_t leader_xlate;

  // ITLB REQUESTS AND RESPONSES
  index_t lookup_index_q[ENTRIES];
  lookup_ptr_t lookup_tail_q;
  lookup_ptr_t lookup_req_q;
  lookup_ptr_t lookup_resp_q;
  lookup_ptr_t lookup_second;
  xlate_count_t outstanding_q;
  xlate_count_t outstanding_d;
  xlate_count_t stale_q;  // responses still owed for requests made before a flush
  xlate_count_t stale_d;
  logic req_fire;
  index_t req_index;
  logic resp_live;
  index_t resp_leader;
  xlate_t resp_xlate;

  // PRESENTATION
  fetch_t slot_q[SLOTS];
  fetch_t slot_d[SLOTS];
  logic [SLOTS-1:0] slot_valid_q;
  logic [SLOTS-1:0] slot_valid_d;
  logic [SLOTS-1:0] read_avail;
  seq_t [SLOTS-1:0] read_seq;
  index_t [SLOTS-1:0] read_index;
  block_t [SLOTS-1:0] read_block;
  xlate_t [SLOTS-1:0] read_xlate;
  logic [SLOTS-1:0] read_faulted;
  fetch_t [SLOTS-1:0] read_fetch;
  logic [SLOTS-1:0][BKPT_MASK_W-1:0] read_bkpt_mask;
  logic [SLOTS-1:0] read_legacy_only;
  va_window_t [BKPT_COUNT-1:0] bkpt_next_window;
  index_t third_index;
  pa_window_t third_pa_window;
  logic third_pairable;
  logic pair_read01;
  logic pair_read12;
  logic pair_slot0_read0;
  logic pair_slot1_read0;
  logic [SLOTS-1:0] take;
  logic stop_q;  // a faulted block was presented
  logic stop_d;

  // REFILL OUTCOMES
  localparam int unsigned OUTCOMES = SLOTS + 1;  // U1 takes none, one or both slots

  logic [OUTCOMES-1:0][SLOTS-1:0] outcome_kept;
  logic [OUTCOMES-1:0][SLOTS-1:0] outcome_read;
  logic [OUTCOMES-1:0][SLOTS-1:0] outcome_valid;
  fetch_t outcome_slot[OUTCOMES][SLOTS];
  seq_t [OUTCOMES-1:0] outcome_present;
  logic [OUTCOMES-1:0] outcome_stop;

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

  // SNOOP CHECK
  logic [ENTRIES-1:0] snoop_match;
  logic snoop_hit_q;
  logic snoop_hit_d;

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

  always_comb begin
    for (int unsigned k = 0; k < PRED_WIDTH; k++) begin
      enq_seq[k]            = tail_q + seq_t'(k);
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
  assign enq_leader = enq_valid & ~enq_reuse;

  // Translation taken at enqueue
  // A block that reuses a lookup still in flight joins its group and is written
  // by the response. A response arriving this cycle is forwarded.
  assign leader_hit = resp_live && resp_leader == leader_q;
  assign leader_done = leader_done_q | leader_hit;
  assign leader_xlate = leader_done_q ? leader_xlate_q : resp_xlate;

  always_comb begin
    enq_translated[0] = 1'b0;
    enq_group[0]      = enq_seq[0][INDEX_W-1:0];
    enq_xlate[0]      = leader_xlate;
    if (enq_reuse[0]) begin
      enq_translated[0] = leader_done;
      enq_group[0]      = leader_q;
    end

    enq_translated[1] = 1'b0;
    enq_group[1]      = enq_seq[1][INDEX_W-1:0];
    enq_xlate[1]      = enq_xlate[0];
    if (enq_reuse[1]) begin
      enq_translated[1] = enq_translated[0];
      enq_group[1]      = enq_group[0];
    end
  end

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

  // Latest lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leader_done_q <= 1'b0;
    end else if (enq_valid[0]) begin
      leader_done_q <= enq_translated[enq_last];
    end else if (leader_hit) begin
      leader_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_valid[0]) begin
      leader_q       <= enq_group[enq_last];
      leader_xlate_q <= enq_xlate[enq_last];
    end else if (leader_hit) begin
      leader_xlate_q <= resp_xlate;
    end
  end

  // POINTERS
  assign tail_d = tail_q + seq_t'(enq_valid[0]) + seq_t'(enq_valid[1]);
  assign occupancy = tail_q - head_q;
  assign queued = tail_q - present_q;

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
        enq_write[k][i] = enq_valid[k] && enq_seq[k][INDEX_W-1:0] == index_t'(i);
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

  // ITLB REQUESTS
  // Each lookup block is queued by ring index. Requests go out in that order,
  // and the in-order responses are matched to the same list.
  assign lookup_second = lookup_tail_q + lookup_ptr_t'(enq_leader[0]);

  always_ff @(posedge clk_i) begin
    if (enq_leader[0]) begin
      lookup_index_q[lookup_tail_q[INDEX_W-1:0]] <= enq_seq[0][INDEX_W-1:0];
    end
    if (enq_leader[1]) begin
      lookup_index_q[lookup_second[INDEX_W-1:0]] <= enq_seq[1][INDEX_W-1:0];
    end
  end

  assign itlb_req_valid_o = lookup_req_q != lookup_tail_q && outstanding_q < OUTSTANDING_MAX;
  assign req_index = lookup_index_q[lookup_req_q[INDEX_W-1:0]];
  assign itlb_req_vpn_o = block_q[req_index].window[VA_WINDOW_W-1:VPN_LSB];
  assign itlb_req_asid_o = context_asid_q;
  assign itlb_req_xlate_o = context_xlate_q;
  assign req_fire = itlb_req_valid_o & itlb_req_ready_i;

  // ITLB RESPONSES
  // Requests accepted before a flush are still answered, so their responses
  // are counted off and dropped.
  assign resp_live = itlb_resp_valid_i && stale_q == '0;
  assign resp_leader = lookup_index_q[lookup_resp_q[INDEX_W-1:0]];
  assign resp_xlate.ppn = itlb_resp_ppn_i;
  assign resp_xlate.fault = itlb_resp_fault_i;

  assign outstanding_d = outstanding_q + xlate_count_t'(req_fire) -
      xlate_count_t'(itlb_resp_valid_i);

  always_comb begin
    stale_d = stale_q;
    if (flush_i) begin
      stale_d = outstanding_d;
    end else if (itlb_resp_valid_i && stale_q != '0) begin
      stale_d = stale_q - xlate_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_tail_q <= '0;
      lookup_req_q  <= '0;
      lookup_resp_q <= '0;
      outstanding_q <= '0;
      stale_q       <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      stale_q       <= stale_d;
      if (flush_i) begin
        lookup_tail_q <= '0;
        lookup_req_q  <= '0;
        lookup_resp_q <= '0;
      end else begin
        lookup_tail_q <= lookup_second + lookup_ptr_t'(enq_leader[1]);
        lookup_req_q  <= lookup_req_q + lookup_ptr_t'(req_fire);
        lookup_resp_q <= lookup_resp_q + lookup_ptr_t'(resp_live);
      end
    end
  end

  // PRESENTATION READ PORTS
  // The two oldest blocks not yet presented are read from the ring. The second
  // is taken only behind the first, and nothing follows a faulted block.
  for (genvar k = 0; k < BKPT_COUNT; k++) begin : g_bkpt_window
    assign bkpt_next_window[k] = bkpt_i[k].addr[VA_W-1:WINDOW_OFFSET_W] + va_window_t'(1);
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_read
    assign read_seq[k] = present_q + seq_t'(k);
    assign read_index[k] = read_seq[k][INDEX_W-1:0];
    assign read_block[k] = block_q[read_index[k]];
    assign read_xlate[k] = entry_xlate_q[read_index[k]];
    assign read_faulted[k] = read_xlate[k].fault != FAULT_NONE;

    assign read_bkpt_mask[k] = window_bkpt_mask(read_block[k].window, bkpt_i, bkpt_next_window);
    assign read_legacy_only[k] = |(read_bkpt_mask[k] & block_bkpt_range(
        read_block[k].start_hw, read_block[k].end_hw
    ));

    always_comb begin
      read_fetch[k].seq            = read_seq[k];
      read_fetch[k].va_window      = read_block[k].window;
      read_fetch[k].pa_window      = {read_xlate[k].ppn, read_block[k].window[VPN_LSB-1:0]};
      read_fetch[k].start_hw       = read_block[k].start_hw;
      read_fetch[k].end_hw         = read_block[k].end_hw;
      read_fetch[k].taken          = read_block[k].taken;
      read_fetch[k].sequential     = read_block[k].sequential;
      read_fetch[k].bkpt_mask      = read_bkpt_mask[k];
      read_fetch[k].fault          = read_xlate[k].fault;
      read_fetch[k].legacy_only    = read_legacy_only[k];
      read_fetch[k].asid           = context_asid_q;
      read_fetch[k].xlate          = context_xlate_q;
      read_fetch[k].pair_next      = 1'b0;
      read_fetch[k].after_uoc      = 1'b0;
      read_fetch[k].uoc_carry      = 1'b0;
      read_fetch[k].uoc_carry_bits = '0;
      read_fetch[k].uoc_carry_ptr  = '0;
    end
  end

  assign read_avail[0] = !stop_q && queued != '0 && translated_q[read_index[0]];
  assign read_avail[1] = read_avail[0] && !read_faulted[0] && queued > seq_t'(1) &&
      translated_q[read_index[1]];

  // PAIR FLAG
  // A block's pair flag is set when it is loaded into a slot, from its own
  // physical window and that of the next block, which is read one port
  // further. Two blocks pair in I1 when they lie in one line, or their lines
  // differ in set parity (PA bit 6) and their windows in data bank (PA bit
  // 5). A block kept in slot 0 is compared again with the block loaded behind
  // it. Its next block may not have been translated when the flag was first
  // formed, and a flag left clear then would lose the pair for good.
  assign third_index = present_q[INDEX_W-1:0] + index_t'(2);
  assign third_pa_window = {
    entry_xlate_q[third_index].ppn, block_q[third_index].window[VPN_LSB-1:0]
  };
  assign third_pairable = queued > seq_t'(2) && translated_q[third_index] &&
      entry_xlate_q[third_index].fault == FAULT_NONE;
  assign pair_read01 = read_avail[1] && !read_faulted[1] && windows_pair(
      read_fetch[0].pa_window, read_fetch[1].pa_window
  );
  assign pair_read12 = read_avail[1] && !read_faulted[1] && third_pairable && windows_pair(
      read_fetch[1].pa_window, third_pa_window
  );
  assign pair_slot0_read0 = read_avail[0] && !read_faulted[0] && slot_q[0].fault == FAULT_NONE &&
      windows_pair(
      slot_q[0].pa_window, read_fetch[0].pa_window
  );
  assign pair_slot1_read0 = read_avail[0] && !read_faulted[0] && slot_q[1].fault == FAULT_NONE &&
      windows_pair(
      slot_q[1].pa_window, read_fetch[0].pa_window
  );

  // PRESENTATION SLOTS
  // Both slots are shown to U1, slot 0 oldest. U1 takes slot 0 or both, and
  // the slots left are refilled in order from the read ports.
  assign present_valid_o = slot_valid_q;
  assign present_o[0] = slot_q[0];
  assign present_o[1] = slot_q[1];
  assign next_seq_o = tail_q;
  assign take = present_take_i & slot_valid_q;

  // Every refill U1 can ask for is formed from flops, and U1's take only
  // selects one of them. Outcome n is the refill after the n oldest slots
  // were taken.
  for (genvar n = 0; n < OUTCOMES; n++) begin : g_outcome
    localparam logic [SLOTS-1:0] TAKEN_MASK = SLOTS'((1 << n) - 1);

    assign outcome_kept[n] = slot_valid_q & ~TAKEN_MASK;

    always_comb begin
      outcome_slot[n]  = slot_q;
      outcome_valid[n] = slot_valid_q;
      outcome_read[n]  = '0;
      if (outcome_kept[n] == 2'b01 || outcome_kept[n] == 2'b10) begin
        outcome_slot[n][0]           = outcome_kept[n][0] ? slot_q[0] : slot_q[1];
        outcome_slot[n][0].pair_next = outcome_kept[n][0] ? pair_slot0_read0 : pair_slot1_read0;
        outcome_valid[n][0]          = 1'b1;
        outcome_slot[n][1]           = read_fetch[0];
        outcome_slot[n][1].pair_next = pair_read01;
        outcome_valid[n][1]          = read_avail[0];
        outcome_read[n]              = {1'b0, read_avail[0]};
      end else if (outcome_kept[n] == 2'b00) begin
        outcome_slot[n][0]           = read_fetch[0];
        outcome_slot[n][0].pair_next = pair_read01;
        outcome_valid[n][0]          = read_avail[0];
        outcome_slot[n][1]           = read_fetch[1];
        outcome_slot[n][1].pair_next = pair_read12;
        outcome_valid[n][1]          = read_avail[1];
        outcome_read[n]              = read_avail;
      end else begin
        outcome_slot[n][1].pair_next = pair_slot1_read0;
      end
    end

    assign outcome_present[n] = present_q + seq_t'(outcome_read[n][0]) + seq_t'(outcome_read[n][1]);
    assign outcome_stop[n] = stop_q | (|(outcome_read[n] & read_faulted));
  end

  // TAKE SELECT
  always_comb begin
    if (take[1]) begin
      slot_d       = outcome_slot[2];
      slot_valid_d = outcome_valid[2];
      present_d    = outcome_present[2];
      stop_d       = outcome_stop[2];
    end else if (take[0]) begin
      slot_d       = outcome_slot[1];
      slot_valid_d = outcome_valid[1];
      present_d    = outcome_present[1];
      stop_d       = outcome_stop[1];
    end else begin
      slot_d       = outcome_slot[0];
      slot_valid_d = outcome_valid[0];
      present_d    = outcome_present[0];
      stop_d       = outcome_stop[0];
    end

    if (flush_i) begin
      slot_valid_d = '0;
      present_d    = tail_q;
      stop_d       = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      stop_q       <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_d;
      stop_q       <= stop_d;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  // DELIVERY
  // The resume pc follows the delivered pointer. Until something is delivered
  // it is the first block's start, or the redirect or resync pc.
  assign deliver_live = deliver_valid_i & ~flush_i;
  assign deliver_window = block_q[deliver_i.seq[INDEX_W-1:0]].window;
  assign deliver_end_hw = block_q[deliver_i.seq[INDEX_W-1:0]].end_hw;
  assign deliver_taken = block_q[deliver_i.seq[INDEX_W-1:0]].taken;
  assign deliver_target = block_q[deliver_i.seq[INDEX_W-1:0]].target;
  assign deliver_inside = deliver_i.next_pc[VA_W-1:WINDOW_OFFSET_W] == deliver_window &&
      deliver_i.next_pc[WINDOW_OFFSET_W-1:1] <= deliver_end_hw;
  assign deliver_successor = deliver_taken ? deliver_target :
      {deliver_window + va_window_t'(1), WINDOW_OFFSET_W'(0)};

  always_comb begin
    resume_pc_d = resume_pc_q;
    if (flush_i) begin
      resume_pc_d = redirect_valid_i ? redirect_pc_i : resume_pc_q;
    end else if (deliver_live) begin
      resume_pc_d = deliver_inside ? deliver_i.next_pc : deliver_successor;
    end else if (!delivered_q && occupancy == '0 && enq_valid[0]) begin
      resume_pc_d = pred_block_i[0].start_pc;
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
  // A block whose translation has not returned may lie on the snooped line,
  // so it counts as a match. Its micro-ops then always come from a fetch after
  // the resync, never from one that straddles the snoop.
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      snoop_match[i] = retained[i] && (!translated_q[i] ||
          (entry_xlate_q[i].fault == FAULT_NONE &&
           {entry_xlate_q[i].ppn, block_q[i].window[VPN_LSB-1:LINE_LSB]} == snoop_check_line_i));
    end
  end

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
  seq_t issue_expect_q;
  logic fault_issued_q;
  seq_t issue_ptr;
  seq_t slots_end;
  logic [PRED_WIDTH-1:0] pred_shape_ok;
  va_t [PRED_WIDTH-1:0] sequential_pc;
  logic [VPN_W+ASID_W:0] itlb_request;
  fetch_t present_held;  // slot 0 without its pair flag, which may rise while it waits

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

  assign issue_ptr = slot_valid_q[0] ? slot_q[0].seq : present_q;
  assign slots_end = slot_q[0].seq + seq_t'(slot_valid_q[0]) + seq_t'(slot_valid_q[1]);
  assign sequential_pc[0] = {prev_window_q + va_window_t'(1), WINDOW_OFFSET_W'(0)};
  assign sequential_pc[1] = {enq_block[0].window + va_window_t'(1), WINDOW_OFFSET_W'(0)};
  assign itlb_request = {itlb_req_vpn_o, itlb_req_asid_o, itlb_req_xlate_o};

  always_comb begin
    present_held = present_o[0];
    present_held.pair_next = 1'b0;
  end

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
  `TK_ASSERT(SlotsInOrder,
             slot_valid_q[1] |-> slot_valid_q[0] && slot_q[1].seq == slot_q[0].seq + seq_t'(1))
  `TK_ASSERT(SlotsBehindPresent, slot_valid_q[0] |-> slots_end == present_q)

  // Presentation
  `TK_ASSERT(TakeOnlyPresented, (present_take_i & ~present_valid_o) == '0)
  `TK_ASSERT(TakeSecondWithFirst, present_take_i[1] |-> present_take_i[0])
  `TK_ASSERT(PresentHold, present_valid_o[0] && !take[0] && !flush_i |=> present_valid_o[0])
  `TK_ASSERT(PresentStable, present_valid_o[0] && !take[0] && !flush_i |=> $stable(present_held))
  `TK_ASSERT(
      PairFlagOnlyRises,
      present_valid_o[0] && !take[0] && !flush_i && present_o[0].pair_next |=> present_o[0].pair_next)
  `TK_ASSERT(TakeInOrder, take[0] |-> present_o[0].seq == issue_expect_q)
  `TK_ASSERT(TakeNoneAfterFault, take[0] |-> !fault_issued_q)
  `TK_ASSERT(SecondNotAfterFault, present_valid_o[1] |-> present_o[0].fault == FAULT_NONE)
  `TK_ASSERT(
      PairFlagMatchesNext,
      present_valid_o == 2'b11 |-> present_o[0].pair_next == (present_o[1].fault == FAULT_NONE && windows_pair(
      present_o[0].pa_window, present_o[1].pa_window)))
  `TK_ASSERT(PairFlagNoFault,
             present_valid_o[0] && present_o[0].pair_next |-> present_o[0].fault == FAULT_NONE)
  `TK_ASSERT_KNOWN(PresentValidKnown, present_valid_o)

  // ITLB
  `TK_ASSERT(ItlbHold, itlb_req_valid_o && !itlb_req_ready_i && !flush_i |=> itlb_req_valid_o)
  `TK_ASSERT(ItlbStable, itlb_req_valid_o && !itlb_req_ready_i && !flush_i |=> $stable(itlb_request
                                                                                          ))
  `TK_ASSERT(ItlbRespRequested, itlb_resp_valid_i |-> outstanding_q != '0)
  `TK_ASSERT(ItlbRespLookup, resp_live |-> lookup_resp_q != lookup_req_q)
  `TK_ASSERT(ItlbOutstandingBound, outstanding_q <= OUTSTANDING_MAX && stale_q <= outstanding_q)
  `TK_ASSERT_KNOWN(ItlbValidKnown, itlb_req_valid_o)

  // Release
  `TK_ASSERT(DeliverNotInFlush, deliver_valid_i |-> !flush_i)
  `TK_ASSERT(DeliverIssued, deliver_live |-> deliver_i.seq - head_q < issue_ptr - head_q)

  // Resync
  `TK_ASSERT(ResyncPulse, resync_valid_o |=> !resync_valid_o)
  `TK_ASSERT_KNOWN(ResyncValidKnown, resync_valid_o)
  `TK_ASSERT_KNOWN(SnoopHitKnown, snoop_check_hit_o)
  `TK_ASSERT_KNOWN(PredReadyKnown, pred_ready_o)

  `TK_COVER(CoverTwoBlocks, enq_valid[1])
  `TK_COVER(CoverReuseInFlight, enq_valid[0] && enq_reuse[0] && !leader_done)
  `TK_COVER(CoverStaleResponse, itlb_resp_valid_i && stale_q != '0)
  `TK_COVER(CoverSnoopHit, snoop_hit_q)
  `TK_COVER(CoverFaultIssued, take[0] && present_o[0].fault != FAULT_NONE)
  `TK_COVER(CoverTakeBoth, take == 2'b11)
`endif

endmodule
