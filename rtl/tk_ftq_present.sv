// Presentation stage of the FTQ: two slot registers shown to U1, breakpoint masks and pair flags.
`include "tk_assert.svh"

module tk_ftq_present
  import tk_pkg::*;
#(
    localparam int unsigned SLOTS = 2
) (
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // RING READ PORTS
    // Ports 0 and 1 are the two oldest blocks not yet presented, and the
    // third block is read for the pair flag of port 1 only.
    input  seq_t                   tail_i,
    input  seq_t                   present_seq_i,       // next block for the presentation stage
    output seq_t                   present_seq_o,       // after U1's take or a flush
    input  ftq_block_t [SLOTS-1:0] read_block_i,
    input  ftq_xlate_t [SLOTS-1:0] read_xlate_i,
    input  logic       [SLOTS-1:0] read_translated_i,
    input  pa_window_t             third_pa_window_i,
    input  logic                   third_translated_i,
    input  fault_e                 third_fault_i,

    // CONTEXT AND BREAKPOINTS
    input asid_t                  context_asid_i,
    input logic                   context_xlate_i,
    input bkpt_t [BKPT_COUNT-1:0] bkpt_i,

    // PRESENTATION TO U1
    output logic   [SLOTS-1:0] present_valid_o,
    output fetch_t [SLOTS-1:0] present_o,
    input  logic   [SLOTS-1:0] present_take_i
);

  localparam int unsigned LINE_LSB = LINE_OFFSET_W - WINDOW_OFFSET_W;  // line within a window
  localparam int unsigned VPN_LSB = PAGE_OFFSET_W - WINDOW_OFFSET_W;  // page within a window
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

  // PRESENTATION
  seq_t tail_q;  // the FTQ's tail register
  seq_t present_q;
  seq_t present_d;
  seq_t queued;  // blocks not yet presented
  fetch_t slot_q[SLOTS];
  fetch_t slot_d[SLOTS];
  logic [SLOTS-1:0] slot_valid_q;
  logic [SLOTS-1:0] slot_valid_d;
  logic [SLOTS-1:0] read_avail;
  seq_t [SLOTS-1:0] read_seq;
  ftq_block_t [SLOTS-1:0] read_block;
  ftq_xlate_t [SLOTS-1:0] read_xlate;
  logic [SLOTS-1:0] read_faulted;
  fetch_t [SLOTS-1:0] read_fetch;
  logic [SLOTS-1:0][BKPT_MASK_W-1:0] read_bkpt_mask;
  logic [SLOTS-1:0] read_legacy_only;
  va_window_t [BKPT_COUNT-1:0] bkpt_next_window;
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

  assign tail_q = tail_i;
  assign present_q = present_seq_i;
  assign queued = tail_q - present_q;
  assign present_seq_o = present_d;

  // PRESENTATION READ PORTS
  // The two oldest blocks not yet presented are read from the ring. The second
  // is taken only behind the first, and nothing follows a faulted block.
  for (genvar k = 0; k < BKPT_COUNT; k++) begin : g_bkpt_window
    assign bkpt_next_window[k] = bkpt_i[k].addr[VA_W-1:WINDOW_OFFSET_W] + va_window_t'(1);
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_read
    assign read_seq[k] = present_q + seq_t'(k);
    assign read_block[k] = read_block_i[k];
    assign read_xlate[k] = read_xlate_i[k];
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
      read_fetch[k].asid           = context_asid_i;
      read_fetch[k].xlate          = context_xlate_i;
      read_fetch[k].pair_next      = 1'b0;
      read_fetch[k].after_uoc      = 1'b0;
      read_fetch[k].uoc_carry      = 1'b0;
      read_fetch[k].uoc_carry_bits = '0;
      read_fetch[k].uoc_carry_ptr  = '0;
    end
  end

  assign read_avail[0] = !stop_q && queued != '0 && read_translated_i[0];
  assign read_avail[1] = read_avail[0] && !read_faulted[0] && queued > seq_t'(1) &&
      read_translated_i[1];

  // PAIR FLAG
  // A block's pair flag is set when it is loaded into a slot, from its own
  // physical window and that of the next block, which is read one port
  // further. Two blocks pair in I1 when they lie in one line, or their lines
  // differ in set parity (PA bit 6) and their windows in data bank (PA bit
  // 5). A block kept in slot 0 is compared again with the block loaded behind
  // it. Its next block may not have been translated when the flag was first
  // formed, and a flag left clear then would lose the pair for good.
  assign third_pa_window = third_pa_window_i;
  assign third_pairable = queued > seq_t'(2) && third_translated_i && third_fault_i == FAULT_NONE;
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

  // ASSERTIONS
`ifndef SYNTHESIS
  seq_t   slots_end;
  fetch_t present_held;  // slot 0 without its pair flag, which may rise while it waits

  assign slots_end = slot_q[0].seq + seq_t'(slot_valid_q[0]) + seq_t'(slot_valid_q[1]);

  always_comb begin
    present_held = present_o[0];
    present_held.pair_next = 1'b0;
  end

  `TK_ASSERT(SlotsInOrder,
             slot_valid_q[1] |-> slot_valid_q[0] && slot_q[1].seq == slot_q[0].seq + seq_t'(1))
  `TK_ASSERT(SlotsBehindPresent, slot_valid_q[0] |-> slots_end == present_q)
  `TK_ASSERT(TakeOnlyPresented, (present_take_i & ~present_valid_o) == '0)
  `TK_ASSERT(TakeSecondWithFirst, present_take_i[1] |-> present_take_i[0])
  `TK_ASSERT(PresentHold, present_valid_o[0] && !take[0] && !flush_i |=> present_valid_o[0])
  `TK_ASSERT(PresentStable, present_valid_o[0] && !take[0] && !flush_i |=> $stable(present_held))
  `TK_ASSERT(
      PairFlagOnlyRises,
      present_valid_o[0] && !take[0] && !flush_i && present_o[0].pair_next |=> present_o[0].pair_next)
  `TK_ASSERT(SecondNotAfterFault, present_valid_o[1] |-> present_o[0].fault == FAULT_NONE)
  `TK_ASSERT(
      PairFlagMatchesNext,
      present_valid_o == 2'b11 |-> present_o[0].pair_next == (present_o[1].fault == FAULT_NONE && windows_pair(
      present_o[0].pa_window, present_o[1].pa_window)))
  `TK_ASSERT(PairFlagNoFault,
             present_valid_o[0] && present_o[0].pair_next |-> present_o[0].fault == FAULT_NONE)
  `TK_ASSERT_KNOWN(PresentValidKnown, present_valid_o)

  `TK_COVER(CoverTakeBoth, take == 2'b11)
`endif

endmodule
