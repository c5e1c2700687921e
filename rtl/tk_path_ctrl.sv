// Path controller: path choice at U1, legacy issue queue, write order and build write slot.
`include "tk_assert.svh"

module tk_path_ctrl
  import tk_pkg::*;
#(
    parameter int unsigned SETS = UC_SETS,
    parameter int unsigned LEGACY_DEPTH = 4
) (
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // CONFIGURATION
    input logic uoc_en_i,
    input logic force_legacy_i,
    input logic legacy_single_i,  // at most one block per cycle to the legacy path

    // FTQ PRESENTATION
    input  logic   [1:0] present_valid_i,
    input  fetch_t [1:0] present_i,
    output logic   [1:0] present_take_o,
    input  seq_t         ftq_next_seq_i,

    // U1 LOOKUP
    output logic    [1:0] lookup_valid_o,
    output uc_key_t [1:0] lookup_key_o,
    output logic          lookup_carry_o,
    output logic          lookup_taken_o,
    input  logic    [1:0] lookup_hit_i,
    input  uc_hit_t [1:0] lookup_info_i,

    // READ REQUESTS
    output logic     [1:0] read_valid_o,
    output uc_read_t [1:0] read_o,
    input  logic           read_ready_i,

    // LEGACY BLOCKS
    output logic   [1:0] legacy_valid_o,
    output fetch_t [1:0] legacy_o,
    output logic   [1:0] legacy_stale_o,  // carried halfword's line was invalidated after U1 read it

    // INVALIDATION
    input logic                 evict_valid_i,
    input logic  [IC_SET_W-1:0] evict_set_i,
    input logic  [ IC_WAYS-1:0] evict_ways_i,
    input logic                 fencei_i,
    input logic                 sfence_valid_i,
    input logic                 sfence_all_i,
    input asid_t                sfence_asid_i,

    // INSTRUCTION CACHE ISSUE
    output logic   [FETCH_WIDTH-1:0] fetch_valid_o,
    output fetch_t [FETCH_WIDTH-1:0] fetch_o,
    input  logic   [FETCH_WIDTH-1:0] fetch_take_i,
    input  logic                     i1_allow_i,

    // DECODER GROUPS
    input  logic [DECODE_WIDTH-1:0] dec_valid_i,
    input  uop_t [DECODE_WIDTH-1:0] dec_uop_i,
    input  logic [  DONE_WIDTH-1:0] dec_done_valid_i,
    input  seq_t [  DONE_WIDTH-1:0] dec_done_seq_i,
    output logic                    dec_ready_o,

    // PACKER GROUPS
    input  logic                     pack_valid_i,
    input  logic [DELIVER_WIDTH-1:0] pack_uop_valid_i,
    input  uop_t [DELIVER_WIDTH-1:0] pack_uop_i,
    input  logic [  PACK_DONE_W-1:0] pack_done_i,
    output logic                     pack_ready_o,

    // QUEUE WRITES
    output logic [DELIVER_WIDTH-1:0] wr_valid_o,
    output uop_t [DELIVER_WIDTH-1:0] wr_uop_o,
    input  logic                     wr_ready_i,

    // BUILD WRITE SLOT
    input  logic slot_req_i,
    output logic slot_grant_o,

    // STATUS AND EVENTS
    output logic       stream_mode_o,
    output logic [1:0] lookups_o,
    output logic [1:0] hits_o
);

  localparam int unsigned BLOCKS = 2;
  localparam int unsigned POP_W = $clog2(FETCH_WIDTH + 1);
  localparam int unsigned SET_INDEX_W = $clog2(SETS);
  localparam int unsigned PATH_ENTRIES = FTQ_DEPTH;
  localparam int unsigned PATH_INDEX_W = $clog2(PATH_ENTRIES);
  localparam int unsigned WAIT_W = $clog2(BUILD_WAIT_MAX + 1);
  localparam int unsigned DEC_DONE_W = $clog2(DONE_WIDTH + 1);
  localparam int unsigned DONE_COUNT_W = (PACK_DONE_W > DEC_DONE_W) ? PACK_DONE_W : DEC_DONE_W;
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(BUILD_WAIT_MAX);

  typedef logic [PATH_INDEX_W-1:0] path_index_t;
  typedef logic [DONE_COUNT_W-1:0] done_count_t;
  typedef logic [POP_W-1:0] pop_count_t;

  // PARAMETER CHECKS
  if (SETS < 4 || SETS > (1 << UC_SET_W) || (SETS & (SETS - 1)) != 0) begin : g_sets_check
    $error("SETS must be a power of two from 4 to %0d", 1 << UC_SET_W);
  end

  if (LEGACY_DEPTH < 2 * FETCH_WIDTH) begin : g_depth_check
    $error("LEGACY_DEPTH must be at least %0d to issue a pair per cycle", 2 * FETCH_WIDTH);
  end

  if (FETCH_WIDTH != BLOCKS) begin : g_width_check
    $error("the legacy issue queue offers exactly the two blocks U1 can send");
  end

  // U1 STATE
  // The carry fields belong to the last block U1 took when it went to the
  // micro-op cache (stream_q). Stream mode also ends when UOC_EN clears or
  // legacy mode is forced, but the next sequential block must still take
  // that block's halfword, so the handoff keeps following stream_q.
  logic stream_q;  // the last block U1 took went to the micro-op cache
  logic stream_ended_q;  // UOC_EN cleared or legacy forced since then
  logic stream_mode;
  logic carry_out_q;
  logic [15:0] carry_bits_q;
  ic_ptr_t carry_ptr_q;
  asid_t carry_asid_q;
  logic carry_stale_q;  // not to build: the pointer may name another line now
  logic carry_stale_d;
  logic carry_load;
  ic_ptr_t carry_load_ptr;
  asid_t carry_load_asid;

  // U1 DECISION
  logic [BLOCKS-1:0] eligible;
  logic [BLOCKS-1:0] probe;
  logic [BLOCKS-1:0] hit;
  logic [BLOCKS-1:0] room;
  logic second_legacy_ok;  // block 1 owes no probe behind a legacy block 0
  logic [BLOCKS-1:0] take_raw;  // before the build slot hold
  logic [BLOCKS-1:0] take;
  fetch_t [BLOCKS-1:0] routed;
  logic legacy_room_one;
  logic legacy_room_two;
  logic hold;

  // LEGACY ISSUE QUEUE
  fetch_t [LEGACY_DEPTH-1:0] legacy_entry_q;
  fetch_t [LEGACY_DEPTH-1:0] legacy_entry_d;
  logic [LEGACY_DEPTH-1:0] legacy_valid_q;  // contiguous from entry 0
  logic [LEGACY_DEPTH-1:0] legacy_valid_d;
  logic [LEGACY_DEPTH-1:0] legacy_shifted;
  logic [LEGACY_DEPTH-1:0] legacy_free;  // first empty entry after the pop
  logic [LEGACY_DEPTH-1:0] legacy_free_next;  // the entry after it
  logic [BLOCKS-1:0] legacy_push;  // by U1 block
  logic [BLOCKS-1:0] legacy_in_valid;  // compacted from slot 0
  fetch_t [BLOCKS-1:0] legacy_in;
  pop_count_t pop_count;
  logic pair_ok;

  // BUILD SLOT
  logic [WAIT_W-1:0] wait_q;

  // WRITE ORDER
  logic [PATH_ENTRIES-1:0] path_q;  // path of each block by FTQ index
  seq_t next_seq_q;  // oldest block not yet written
  seq_t next_seq_d;
  path_e owner;
  logic dec_group;
  logic dec_accept;
  logic pack_accept;
  done_count_t dec_done_count;
  done_count_t advance;
  logic [DELIVER_WIDTH-1:0] wr_fault;  // page or access fault micro-op written
  logic fault_stop_q;  // nothing more is written until the flush

  // ELIGIBILITY AND LOOKUP
  for (genvar k = 0; k < BLOCKS; k++) begin : g_block
    assign eligible[k] = uoc_en_i && !force_legacy_i && !present_i[k].legacy_only &&
        present_i[k].fault == FAULT_NONE;

    assign lookup_key_o[k] = '{
            window: present_i[k].va_window,
            asid: present_i[k].asid,
            xlate: present_i[k].xlate,
            start_hw: present_i[k].start_hw,
            end_hw: present_i[k].end_hw,
            taken: present_i[k].taken
        };

    assign read_o[k] = '{
            seq: present_i[k].seq,
            set: uc_set_t'(present_i[k].va_window[SET_INDEX_W-1:0]),
            lines: lookup_info_i[k].lines,
            way: lookup_info_i[k].way,
            end_hw: present_i[k].end_hw
        };
  end

  // Block 0 is matched in stream mode and, in legacy mode, only where no
  // carry can be lost (a taken target or the first block after a flush).
  // Block 1 is matched as if block 0 hit.
  assign probe[0] = present_valid_i[0] && eligible[0] && (stream_mode || !present_i[0].sequential);
  assign probe[1] = probe[0] && present_valid_i[1] && eligible[1];

  assign hit[0] = probe[0] && lookup_hit_i[0];
  assign hit[1] = probe[1] && hit[0] && lookup_hit_i[1];

  assign lookup_valid_o = probe;
  assign lookup_carry_o = stream_q && present_i[0].sequential && carry_out_q;
  assign lookup_taken_o = present_i[0].taken;

  // CARRY HANDOFF
  // A sequential block sent to the legacy path right behind a micro-op cache
  // block takes that block's dangling halfword to the aligner.
  always_comb begin
    routed = present_i;

    routed[0].after_uoc = stream_q && present_i[0].sequential;
    routed[0].uoc_carry = routed[0].after_uoc && carry_out_q;
    routed[0].uoc_carry_bits = routed[0].uoc_carry ? carry_bits_q : '0;
    routed[0].uoc_carry_ptr = routed[0].uoc_carry ? carry_ptr_q : '0;

    routed[1].after_uoc = hit[0] && present_i[1].sequential;
    routed[1].uoc_carry = routed[1].after_uoc && lookup_info_i[0].carry_out;
    routed[1].uoc_carry_bits = routed[1].uoc_carry ? lookup_info_i[0].carry_bits : '0;
    routed[1].uoc_carry_ptr = routed[1].uoc_carry ? lookup_info_i[0].ptr : '0;
  end

  // TAKE
  // Behind a block 0 sent to the legacy path the mode is legacy, so block 1
  // goes with it unless it is a taken target that must be probed first. That
  // target waits a cycle and is probed as block 0. The read queue's ready
  // means room for two requests, and the legacy room is judged on the
  // registered queue, so no I1 take reaches the FTQ in the same cycle.
  assign legacy_room_one = !legacy_valid_q[LEGACY_DEPTH-1];
  assign legacy_room_two = !legacy_valid_q[LEGACY_DEPTH-2];
  assign second_legacy_ok = !eligible[1] || present_i[1].sequential;
  assign room[0] = hit[0] ? read_ready_i : legacy_room_one;
  assign room[1] = hit[1] || (hit[0] ? legacy_room_one : legacy_room_two);
  assign take_raw[0] = present_valid_i[0] && room[0] && !flush_i;
  assign take_raw[1] = take_raw[0] && present_valid_i[1] && room[1] &&
      (hit[0] || (second_legacy_ok && !legacy_single_i));

  assign hold = slot_req_i && wait_q == WAIT_LIMIT;
  assign take = hold ? '0 : take_raw;
  assign present_take_o = take;

  // A build writes in a cycle in which U1 takes nothing: at once when U1 has
  // nothing to take, or by holding U1 after BUILD_WAIT_MAX cycles.
  assign slot_grant_o = slot_req_i && (hold || !take_raw[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!slot_req_i || slot_grant_o) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // READ REQUESTS AND LEGACY BLOCKS
  // Legacy blocks are packed from slot 0, so a block 1 behind a hit goes in
  // slot 0.
  assign read_valid_o = take & hit;
  assign legacy_push = take & ~hit;
  assign legacy_in_valid[0] = |legacy_push;
  assign legacy_in_valid[1] = &legacy_push;
  assign legacy_in[0] = legacy_push[0] ? routed[0] : routed[1];
  assign legacy_in[1] = routed[1];

  assign legacy_valid_o = legacy_in_valid;
  assign legacy_o = legacy_in;

  // U1 STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= 1'b0;
      carry_out_q <= 1'b0;
      carry_bits_q <= '0;
      carry_ptr_q <= '0;
      carry_asid_q <= '0;
    end else if (take[1]) begin
      stream_q <= hit[1];
      if (hit[1]) begin
        carry_out_q  <= lookup_info_i[1].carry_out;
        carry_bits_q <= lookup_info_i[1].carry_bits;
        carry_ptr_q  <= lookup_info_i[1].ptr;
        carry_asid_q <= present_i[1].asid;
      end
    end else if (take[0]) begin
      stream_q <= hit[0];
      if (hit[0]) begin
        carry_out_q  <= lookup_info_i[0].carry_out;
        carry_bits_q <= lookup_info_i[0].carry_bits;
        carry_ptr_q  <= lookup_info_i[0].ptr;
        carry_asid_q <= present_i[0].asid;
      end
    end
  end

  // STALE CARRY
  // The entry that left the halfword can be invalidated, and its icache way
  // refilled with another line, before the next block reaches U1. That block
  // would then be built pointing at a way that no longer holds the
  // halfword's line, so a later snoop of the line would miss the new entry.
  // Every invalidation that could remove the entry marks the carry instead,
  // and the mark travels with the block to its in-flight build row.
  // Invalidations in the cycle the block is sent are seen by the build.
  function automatic logic carry_invalidated(input ic_ptr_t ptr, input asid_t asid);
    return (evict_valid_i && evict_set_i == ptr.set && evict_ways_i[ptr.way]) || fencei_i ||
        (sfence_valid_i && (sfence_all_i || sfence_asid_i == asid));
  endfunction

  assign carry_load = (take[1] && hit[1]) || (take[0] && hit[0] && !take[1]);
  assign carry_load_ptr = (take[1] && hit[1]) ? lookup_info_i[1].ptr : lookup_info_i[0].ptr;
  assign carry_load_asid = (take[1] && hit[1]) ? present_i[1].asid : present_i[0].asid;

  always_comb begin
    if (carry_load) begin
      carry_stale_d = carry_invalidated(carry_load_ptr, carry_load_asid);
    end else begin
      carry_stale_d = carry_stale_q || carry_invalidated(carry_ptr_q, carry_asid_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_stale_q <= 1'b0;
    end else begin
      carry_stale_q <= carry_stale_d;
    end
  end

  // Only block 0 takes the carry register. Block 1 takes block 0's halfword
  // in the cycle of the hit, and a legacy block in slot 1 never has one.
  assign legacy_stale_o[0] = legacy_push[0] && routed[0].uoc_carry && carry_stale_q;
  assign legacy_stale_o[1] = 1'b0;

  // STREAM MODE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_ended_q <= 1'b0;
    end else begin
      stream_ended_q <= !take[0] && (stream_ended_q || !uoc_en_i || force_legacy_i);
    end
  end

  assign stream_mode = stream_q && !stream_ended_q;
  assign stream_mode_o = stream_mode;

  // EVENTS
  always_comb begin
    lookups_o = '0;
    hits_o = '0;
    lookups_o = 2'(take[0] && probe[0]) + 2'(take[1] && probe[1] && hit[0]);
    for (int unsigned k = 0; k < BLOCKS; k++) begin
      hits_o = hits_o + 2'(take[k] && hit[k]);
    end
  end

  // LEGACY ISSUE QUEUE
  // Entries 0 and 1 drive I1 from flops, so the first I1 of a block follows
  // its U1 by one cycle. Entry 1 is offered only as the second block of a
  // pair, whose reads the FTQ found not to collide.
  assign pair_ok = legacy_valid_q[1] && legacy_entry_q[0].pair_next &&
      legacy_entry_q[1].seq == legacy_entry_q[0].seq + seq_t'(1) &&
      legacy_entry_q[0].fault == FAULT_NONE && legacy_entry_q[1].fault == FAULT_NONE;

  assign fetch_valid_o[0] = legacy_valid_q[0] && i1_allow_i;
  assign fetch_valid_o[1] = pair_ok && i1_allow_i;
  assign fetch_o[0] = legacy_entry_q[0];
  assign fetch_o[1] = legacy_entry_q[1];
  assign pop_count = pop_count_t'(fetch_take_i[0]) + pop_count_t'(fetch_take_i[1]);

  always_comb begin
    legacy_shifted = legacy_valid_q;
    legacy_entry_d = legacy_entry_q;
    if (pop_count == pop_count_t'(2)) begin
      legacy_shifted = legacy_valid_q >> 2;
      for (int unsigned i = 0; i + 2 < LEGACY_DEPTH; i++) begin
        legacy_entry_d[i] = legacy_entry_q[i+2];
      end
    end else if (pop_count == pop_count_t'(1)) begin
      legacy_shifted = legacy_valid_q >> 1;
      for (int unsigned i = 0; i + 1 < LEGACY_DEPTH; i++) begin
        legacy_entry_d[i] = legacy_entry_q[i+1];
      end
    end
    legacy_free = ~legacy_shifted & {legacy_shifted[LEGACY_DEPTH-2:0], 1'b1};
    legacy_free_next = {legacy_free[LEGACY_DEPTH-2:0], 1'b0};

    legacy_valid_d = legacy_shifted;
    for (int unsigned i = 0; i < LEGACY_DEPTH; i++) begin
      if (legacy_in_valid[0] && legacy_free[i]) begin
        legacy_valid_d[i] = 1'b1;
        legacy_entry_d[i] = legacy_in[0];
      end
      if (legacy_in_valid[1] && legacy_free_next[i]) begin
        legacy_valid_d[i] = 1'b1;
        legacy_entry_d[i] = legacy_in[1];
      end
    end
    if (flush_i) begin
      legacy_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legacy_valid_q <= '0;
    end else begin
      legacy_valid_q <= legacy_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    legacy_entry_q <= legacy_entry_d;
  end

  // PATH TABLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q <= '0;
    end else begin
      for (int unsigned k = 0; k < BLOCKS; k++) begin
        if (take[k]) begin
          path_q[path_index_t'(present_i[k].seq)] <= hit[k];
        end
      end
    end
  end

  // WRITE ORDER
  // Only the path that owns the oldest unwritten block may write. That
  // path's head group always starts with this block, so the owner can
  // always make progress, and the other path holds its groups meanwhile.
  assign owner = path_e'(path_q[path_index_t'(next_seq_q)]);
  assign dec_group = |dec_valid_i || |dec_done_valid_i;

  assign dec_ready_o = !flush_i && !fault_stop_q && owner == PATH_LEGACY &&
      (!dec_valid_i[0] || wr_ready_i);
  assign pack_ready_o = !flush_i && !fault_stop_q && owner == PATH_UOC &&
      (!pack_uop_valid_i[0] || wr_ready_i);
  assign dec_accept = dec_group && dec_ready_o;
  assign pack_accept = pack_valid_i && pack_ready_o;

  always_comb begin
    wr_valid_o = '0;
    wr_uop_o   = pack_uop_i;
    if (owner == PATH_LEGACY) begin
      for (int unsigned k = 0; k < DELIVER_WIDTH; k++) begin
        wr_uop_o[k]   = k < DECODE_WIDTH ? dec_uop_i[k] : '0;
        wr_valid_o[k] = k < DECODE_WIDTH && dec_accept && dec_valid_i[k];
      end
    end else if (pack_accept) begin
      wr_valid_o = pack_uop_valid_i;
    end
  end

  // Reports are contiguous from slot 0, so the count is a popcount
  always_comb begin
    dec_done_count = '0;
    for (int unsigned k = 0; k < DONE_WIDTH; k++) begin
      dec_done_count = dec_done_count + done_count_t'(dec_done_valid_i[k]);
    end
  end

  always_comb begin
    advance = '0;
    if (dec_accept) begin
      advance = dec_done_count;
    end else if (pack_accept) begin
      advance = done_count_t'(pack_done_i);
    end
    next_seq_d = flush_i ? ftq_next_seq_i : next_seq_q + seq_t'(advance);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
    end else begin
      next_seq_q <= next_seq_d;
    end
  end

  // FAULT STOP
  // Both paths are held from the cycle after a page or access fault
  // micro-op until the flush. A fill error is found only after U1 has sent
  // the younger blocks, and the fault's done report would otherwise hand the
  // queue to their micro-op cache hits.
  for (genvar k = 0; k < DELIVER_WIDTH; k++) begin : g_fault
    assign wr_fault[k] = wr_valid_o[k] &&
        (wr_uop_o[k].exc == EXC_PAGE_FAULT || wr_uop_o[k].exc == EXC_ACCESS_FAULT);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_stop_q <= 1'b0;
    end else begin
      fault_stop_q <= !flush_i && (fault_stop_q || |wr_fault);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  seq_t u1_seq_q;  // next block U1 takes
  logic dec_held;
  logic pack_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_seq_q <= '0;
    end else if (flush_i) begin
      u1_seq_q <= ftq_next_seq_i;
    end else begin
      u1_seq_q <= u1_seq_q + seq_t'(take[0]) + seq_t'(take[1]);
    end
  end

  assign dec_held  = dec_group && !dec_ready_o && !flush_i;
  assign pack_held = pack_valid_i && !pack_ready_o && !flush_i;

  // U1 takes blocks in order. Behind a legacy block 0, block 1 goes only
  // when it owes no probe, so a taken target is never fetched in a pair
  // without having been looked up first.
  `TK_ASSERT(TakeFirstBeforeSecond, present_take_o[1] |-> present_take_o[0])
  `TK_ASSERT(TakeInOrder, take[0] |-> present_i[0].seq == u1_seq_q)
  `TK_ASSERT(TakeConsecutive, take[1] |-> present_i[1].seq == present_i[0].seq + seq_t'(1))
  `TK_ASSERT(SecondProbedOrNotOwed, take[1] && !hit[0] |-> second_legacy_ok)
  `TK_ASSERT(TargetProbedBeforeLegacy,
             legacy_push[0] && eligible[0] && !present_i[0].sequential |-> probe[0])
  `TK_ASSERT(NoTakeInFlush, flush_i |-> take == '0)
  `TK_ASSERT(ReadSecondWithFirst, read_valid_o[1] |-> read_valid_o[0])
  `TK_ASSERT(HandoffBehindHit, legacy_in_valid[0] && legacy_in[0].after_uoc |->
             legacy_in[0].sequential && (legacy_push[0] ? stream_q : hit[0]))
  `TK_ASSERT(NoHandoffInPair, legacy_in_valid[1] |-> !legacy_in[1].after_uoc)
  `TK_ASSERT(StaleOnlyWithCarry, legacy_stale_o[0] |-> legacy_in[0].uoc_carry)
  `TK_ASSERT(StaleFromRegister, legacy_stale_o[0] |-> legacy_push[0] && stream_q)
  `TK_ASSERT(SecondProbeBehindFirst, lookup_valid_o[1] |-> lookup_valid_o[0])

  // A granted slot holds U1 for that cycle, and the grant comes within
  // BUILD_WAIT_MAX + 1 cycles of the request, so the build never starves
  // the lookups and the lookups never starve the build.
  `TK_ASSERT(GrantHoldsU1, slot_grant_o |-> present_take_o == '0)
  `TK_ASSERT(GrantOnlyOnRequest, slot_grant_o |-> slot_req_i)
  `TK_ASSERT(GrantWithinBound, slot_req_i |-> wait_q <= WAIT_LIMIT)
  `TK_ASSERT(GrantAtLimit, slot_req_i && wait_q == WAIT_LIMIT |-> slot_grant_o)

  // Legacy issue queue
  `TK_ASSERT(LegacyContiguous, ((legacy_valid_q + 1'b1) & legacy_valid_q) == '0)
  `TK_ASSERT(LegacyPushRoom, legacy_in_valid[0] |-> legacy_room_one)
  `TK_ASSERT(LegacyPairRoom, legacy_in_valid[1] |-> legacy_room_two)
  `TK_ASSERT(LegacyInContiguous, legacy_in_valid[1] |-> legacy_in_valid[0])
  `TK_ASSERT(LegacyInConsecutive,
             legacy_in_valid[1] |-> legacy_in[1].seq == legacy_in[0].seq + seq_t'(1))
  `TK_ASSERT(LegacyOneFree, $onehot0(legacy_free))
  `TK_ASSERT(LegacyFreeAfterPush, legacy_in_valid[1] |-> |(legacy_free_next & ~legacy_shifted))
  for (genvar i = 1; i < LEGACY_DEPTH; i++) begin : g_legacy_order
    `TK_ASSERT(LegacyInOrder, legacy_valid_q[i] |->
               legacy_entry_q[i].seq - legacy_entry_q[i-1].seq < seq_t'(FTQ_DEPTH) &&
               legacy_entry_q[i].seq != legacy_entry_q[i-1].seq)
  end

  // I1 takes contiguously from slot 0, and slot 1 only as a pair
  `TK_ASSERT(FetchTakeOffered, (fetch_take_i & ~fetch_valid_o) == '0)
  `TK_ASSERT(FetchTakeContiguous, fetch_take_i[1] |-> fetch_take_i[0])
  `TK_ASSERT(FetchSecondIsPair, fetch_valid_o[1] |-> fetch_valid_o[0] &&
             fetch_o[0].pair_next && fetch_o[1].seq == fetch_o[0].seq + seq_t'(1) &&
             fetch_o[0].fault == FAULT_NONE && fetch_o[1].fault == FAULT_NONE)
  `TK_ASSERT(FetchHold, fetch_valid_o[0] && !fetch_take_i[0] && !flush_i |=> fetch_valid_o[0])
  `TK_ASSERT(FetchStable,
             fetch_valid_o[0] && !fetch_take_i[0] && !flush_i |=> $stable(fetch_o[0]))
  `TK_ASSERT(FetchPairHold, fetch_valid_o[1] && !fetch_take_i[0] && !flush_i |=>
             fetch_valid_o[1] && $stable(fetch_o[1]))

  // Write order. The owner's head group belongs to the oldest unwritten
  // block, and that block never passes U1, so the owner is never waiting on
  // the other path and no switch can deadlock.
  `TK_ASSERT(WriteNeverPassesU1, u1_seq_q - next_seq_q <= seq_t'(FTQ_DEPTH))
  `TK_ASSERT(
      LegacyHeadIsNext,
      dec_group && owner == PATH_LEGACY && !flush_i |-> (dec_valid_i[0] && dec_uop_i[0].seq == next_seq_q) || (dec_done_valid_i[0] && dec_done_seq_i[0] == next_seq_q))
  `TK_ASSERT(
      PackHeadIsNext,
      pack_valid_i && owner == PATH_UOC && pack_uop_valid_i[0] && !flush_i |-> pack_uop_i[0].seq == next_seq_q)
  `TK_ASSERT(GroupOwnerOnly, !(dec_accept && pack_accept))
  `TK_ASSERT(EmptyDecodeGroupEnds, dec_group && !dec_valid_i[0] |-> dec_done_valid_i[0])
  `TK_ASSERT(EmptyPackGroupEnds, pack_valid_i && !pack_uop_valid_i[0] |-> pack_done_i != '0)
  for (genvar k = 1; k < DONE_WIDTH; k++) begin : g_done_order
    `TK_ASSERT(DoneInOrder, dec_done_valid_i[k] |-> dec_done_valid_i[k-1] &&
               dec_done_seq_i[k] == dec_done_seq_i[k-1] + seq_t'(1))
  end
  `TK_ASSERT(WritePathMatchesOwner, wr_valid_o[0] |-> wr_uop_o[0].path == owner)
  `TK_ASSERT(WriteContiguous, ((wr_valid_o + 1'b1) & wr_valid_o) == '0)
  `TK_ASSERT(DecodeHold, dec_held |=> dec_group || flush_i)
  `TK_ASSERT(PackHold, pack_held |=> pack_valid_i || flush_i)

  // Nothing written behind a fetch fault until a flush
  `TK_ASSERT(FaultEndsGroup, (wr_fault & (wr_valid_o >> 1)) == '0)
  `TK_ASSERT(NothingAfterFault, |wr_fault |=> (wr_valid_o == '0) until flush_i)

  `TK_ASSERT_KNOWN(TakeKnown, present_take_o)
  `TK_ASSERT_KNOWN(ReadyKnown, {dec_ready_o, pack_ready_o, slot_grant_o})
  `TK_ASSERT_KNOWN(FetchValidKnown, fetch_valid_o)
  `TK_ASSERT_KNOWN(FetchTakeKnown, fetch_take_i)

  `TK_COVER(CoverTakeBoth, take == 2'b11)
  `TK_COVER(CoverHitThenLegacy, take == 2'b11 && hit == 2'b01)
  `TK_COVER(CoverCarryHandoff, legacy_in_valid[0] && legacy_in[0].uoc_carry)
  `TK_COVER(CoverTwoLegacy, legacy_in_valid[1])
  `TK_COVER(CoverStaleCarry, legacy_stale_o[0])
  `TK_COVER(CoverTargetWaits, take_raw[0] && !hit[0] && present_valid_i[1] && !second_legacy_ok)
  `TK_COVER(CoverPairOffered, fetch_valid_o[1])
  `TK_COVER(CoverPairTaken, fetch_take_i[1])
  `TK_COVER(CoverHoldForBuild, hold && take_raw[0])
  `TK_COVER(CoverEmptyPackGroup, pack_accept && !pack_uop_valid_i[0])
  `TK_COVER(CoverOwnerSwitch, (dec_accept || pack_accept) && $past(dec_accept) != dec_accept)
`endif

endmodule
