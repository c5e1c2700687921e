// Instruction queue of the aligner: stage P's compressed write and stage X's decode groups.
module tk_aligner_inst_queue
  import tk_pkg::*;
#(
    localparam int unsigned POSITIONS = HALFWORDS + 1,
    localparam int unsigned SLOT_COUNT_W = HALFWORD_W + 1,
    localparam int unsigned SPACE_W = $clog2(INST_QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    // The assertions also sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // STAGE P WRITE
    // Position 0 of a window is its carried halfword and position i+1 is
    // halfword i. A marked position goes to the entry its rank names.
    input  logic  [FETCH_WIDTH-1:0]                                   write_i,
    input  logic  [FETCH_WIDTH-1:0][SLOT_COUNT_W-1:0]                 write_count_i,
    input  logic  [FETCH_WIDTH-1:0][   POSITIONS-1:0]                 write_mask_i,
    input  logic  [FETCH_WIDTH-1:0][   POSITIONS-1:0][HALFWORD_W-1:0] write_rank_i,
    input  slot_t [FETCH_WIDTH-1:0][   POSITIONS-1:0]                 write_slot_i,
    output logic  [    SPACE_W-1:0]                                   free_o,
    output logic  [  ALIGN_WIDTH:0]                                   take_o,

    // STAGE X GROUP
    output logic  [ALIGN_WIDTH-1:0] slot_valid_o,
    output slot_t [ALIGN_WIDTH-1:0] slot_o,
    input  logic                    slot_ready_i
);

  `include "tk_assert.svh"

  localparam int unsigned DEPTH = INST_QUEUE_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned GROUP_W = $clog2(ALIGN_WIDTH + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SPACE_W-1:0] space_t;
  typedef logic [$bits(slot_t)-1:0] slot_bits_t;

  if (DEPTH != (1 << INDEX_W)) begin : g_depth_check
    $error("the instruction queue depth must be a power of two");
  end

  if (FETCH_WIDTH != 2) begin : g_width_check
    $error("the instruction queue takes exactly two windows per cycle");
  end

  if (DEPTH < HALFWORDS) begin : g_window_check
    $error("the instruction queue must hold one full window");
  end

  slot_t  [      DEPTH-1:0] entry_q;
  index_t                   head;
  index_t                   tail;
  space_t                   count;

  // STAGE X READ
  slot_t  [ALIGN_WIDTH-1:0] head_slot;
  logic   [ALIGN_WIDTH-1:0] available;
  logic   [ALIGN_WIDTH-1:0] block_gap;  // a block that does not follow its predecessor
  logic   [ALIGN_WIDTH-1:0] group_valid;
  logic   [    GROUP_W-1:0] group_size;
  logic   [ALIGN_WIDTH-1:0] slot_valid_q;
  slot_t  [ALIGN_WIDTH-1:0] slot_q;
  logic                     group_ready;
  logic                     advance;
  space_t                   take;

  for (genvar k = 0; k < ALIGN_WIDTH; k++) begin : g_head
    assign head_slot[k] = entry_q[head+index_t'(k)];
    assign available[k] = count > space_t'(k);
    if (k == 0) begin : g_first
      assign block_gap[k] = 1'b0;
    end else begin : g_next
      assign block_gap[k] = head_slot[k-1].last && head_slot[k].seq != head_slot[k-1].seq + 1'b1;
    end
  end

  // GROUP
  // A group takes entries from the head whatever blocks they belong to, but
  // stops at a gap in the sequence numbers, because the block in the gap went
  // to the micro-op cache and the write order must see it between the two.
  logic [DECODE_WIDTH-1:0] decode_valid;

  always_comb begin
    logic cut;
    cut = 1'b0;
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      cut = cut || block_gap[k];
      decode_valid[k] = available[k] && !cut;
    end
  end

  // The fusion slot only takes the partner of a pair that starts in the last
  // decode slot, so no group has more than DECODE_WIDTH units.
  assign group_valid = {
    decode_valid[DECODE_WIDTH-1] && head_slot[DECODE_WIDTH-1].fuse_next, decode_valid
  };

  always_comb begin
    group_size = '0;
    for (int unsigned k = 0; k < ALIGN_WIDTH; k++) begin
      group_size = group_size + GROUP_W'(group_valid[k]);
    end
  end

  assign group_ready = slot_valid_q == '0 || slot_ready_i;
  assign advance = group_ready && group_valid[0] && !flush_i;
  assign take = advance ? space_t'(group_size) : '0;

  // Room for stage P is the free entries plus those that stage X takes in
  // the same cycle. The take goes out one-hot, straight from the group, so
  // that P compares its counts with every take beside stage X.
  assign free_o = space_t'(DEPTH) - count;
  assign take_o[0] = !advance;

  for (genvar k = 1; k <= ALIGN_WIDTH; k++) begin : g_take
    if (k < ALIGN_WIDTH) begin : g_inner
      assign take_o[k] = advance && group_valid[k-1] && !group_valid[k];
    end else begin : g_full
      assign take_o[k] = advance && group_valid[k-1];
    end
  end

  // STAGE P WRITE
  space_t     [FETCH_WIDTH-1:0] written;
  space_t                       total;
  space_t                       pair_end;  // offset past the second window's slots
  logic       [      DEPTH-1:0] entry_write;
  slot_bits_t [      DEPTH-1:0] entry_data;

  for (genvar w = 0; w < FETCH_WIDTH; w++) begin : g_written
    assign written[w] = write_i[w] ? space_t'(write_count_i[w]) : '0;
  end

  assign total = written[0] + written[1];
  assign pair_end = space_t'(write_count_i[0]) + space_t'(write_count_i[1]);

  // Entry e is the offset-th written this cycle. Offsets below the first
  // window's count take that window's slot of equal rank, the others the
  // second window's slot whose rank is the offset less that count. The
  // offsets are compared with both windows' counts before the writes are
  // known, so the writes only gate the compares.
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry_write
    index_t offset;
    index_t second_offset;
    logic first_window;
    slot_bits_t first_data;
    slot_bits_t second_data;

    assign offset = index_t'(e) - tail;
    assign second_offset = offset - index_t'(write_count_i[0]);
    assign first_window = space_t'(offset) < space_t'(write_count_i[0]);
    assign entry_write[e] = (write_i[0] && first_window) || (write_i[1] && space_t'(offset) < pair_end);

    always_comb begin
      first_data  = '0;
      second_data = '0;
      for (int unsigned q = 0; q < POSITIONS; q++) begin
        if (write_mask_i[0][q] && write_rank_i[0][q] == offset) begin
          first_data = first_data | slot_bits_t'(write_slot_i[0][q]);
        end
        if (write_mask_i[1][q] && write_rank_i[1][q] == second_offset) begin
          second_data = second_data | slot_bits_t'(write_slot_i[1][q]);
        end
      end
    end

    assign entry_data[e] = first_window ? first_data : second_data;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (entry_write[e]) begin
        entry_q[e] <= slot_t'(entry_data[e]);
      end
    end
  end

  // POINTERS
  tk_aligner_ring #(
      .DEPTH   (DEPTH),
      .STEP_MAX(DEPTH)
  ) u_ring (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .add_i   (total),
      .remove_i(take),
      .read_o  (head),
      .write_o (tail),
      .count_o (count)
  );

  // SLOT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else if (flush_i) begin
      slot_valid_q <= '0;
    end else if (group_ready) begin
      slot_valid_q <= group_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      slot_q <= head_slot;
    end
  end

  assign slot_valid_o = slot_valid_q;
  assign slot_o = slot_q;

  // ASSERTIONS
  logic stalled;

  // A flush clears the slots at the edge that ends it, so a stall in a flush
  // cycle need not hold.
  assign stalled = |slot_valid_o && !slot_ready_i && !flush_i;

  `TK_ASSERT(inst_queue_write_fits, flush_i || total <= free_o + take)
  `TK_ASSERT(inst_queue_take_held, take <= count)
  `TK_ASSERT(inst_queue_take_one_hot, take_o == (ALIGN_WIDTH + 1)'(1) << take)
  `TK_ASSERT(inst_queue_write_in_order, write_i[1] |-> write_i[0])
  `TK_ASSERT(group_contiguous, ((group_valid + 1'b1) & group_valid) == '0)
  `TK_ASSERT(fusion_partner_present, group_valid[DECODE_WIDTH] |-> available[DECODE_WIDTH])
  `TK_ASSERT(slot_hold, stalled |=> |slot_valid_o)
  `TK_ASSERT(slot_stable, stalled |=> $stable({slot_valid_o, slot_o}))

  for (genvar w = 0; w < FETCH_WIDTH; w++) begin : g_write_check
    `TK_ASSERT(inst_queue_count_nonzero, write_i[w] |-> write_count_i[w] != '0)
  end

  for (genvar k = 0; k < ALIGN_WIDTH; k++) begin : g_slot_known
    `TK_ASSERT(valid_slot_known, slot_valid_o[k] |-> !$isunknown(slot_o[k]))
  end

  for (genvar k = 0; k < ALIGN_WIDTH - 1; k++) begin : g_pair_check
    `TK_ASSERT(fused_pair_in_group,
               group_valid[k] && head_slot[k].fuse_next |-> available[k+1] &&
               !head_slot[k].last && head_slot[k+1].seq == head_slot[k].seq)
  end

  `TK_COVER(cover_gap_cut, available[1] && block_gap[1])
  `TK_COVER(cover_queue_full, count == space_t'(DEPTH))
  `TK_COVER(cover_two_windows_written, write_i == '1 && !flush_i)

endmodule
