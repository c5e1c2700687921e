// Concurrent forms of the proof properties, bound into the front end for the simulator.
module fv_frontend_props
  import tk_pkg::*;
#(
    parameter int unsigned STALL_BOUND = 4096  // cycles rename waits with a block pending
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush,

    // RENAME
    input logic [DELIVER_WIDTH-1:0] uop_valid_o,
    input uop_t [DELIVER_WIDTH-1:0] uop_o,
    input logic                     uop_ready_i,
    input logic                     ftq_pending,

    // U1
    input logic                    [1:0] read_valid,
    input fetch_t                  [1:0] present,
    input uc_hit_t                 [1:0] lookup_info,
    input logic [IC_SETS-1:0][IC_WAYS-1:0] ic_valid,
    input bkpt_t          [BKPT_COUNT-1:0] bkpt,

    // DECODER
    input logic  [ALIGN_WIDTH-1:0] slot_valid,
    input slot_t [ALIGN_WIDTH-1:0] slot,
    input logic                    slot_ready,
    input logic [DECODE_WIDTH-1:0] dec_valid,
    input uop_t [DECODE_WIDTH-1:0] dec_uop,
    input logic                    dec_ready,

    // WRITE ORDER
    input logic                     pack_valid,
    input logic [DELIVER_WIDTH-1:0] pack_uop_valid,
    input uop_t [DELIVER_WIDTH-1:0] pack_uop,
    input logic                     pack_ready,
    input logic [DELIVER_WIDTH-1:0] wr_valid,
    input uop_t [DELIVER_WIDTH-1:0] wr_uop
);

  // ORDERING OF TWO ADDRESSES
  // Every pair of micro-ops taken one after the other since the last flush
  // stands for two specimens: a younger block, or a later PC in one block.
  logic take;
  logic last_valid_q;
  seq_t last_seq_q;
  va_t last_pc_q;
  uop_t youngest;

  function automatic logic in_order(input seq_t before_seq, input va_t before_pc, input uop_t after);
    seq_t distance;
    distance = after.seq - before_seq;
    return (distance == '0) ? after.pc > before_pc :
        distance <= seq_t'(FTQ_DEPTH);
  endfunction

  assign take = uop_ready_i && !flush && uop_valid_o[0];

  always_comb begin
    youngest = uop_o[0];
    for (int unsigned k = 1; k < DELIVER_WIDTH; k++) begin
      if (uop_valid_o[k]) begin
        youngest = uop_o[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_seq_q <= '0;
      last_pc_q <= '0;
    end else if (flush) begin
      last_valid_q <= 1'b0;
    end else if (take) begin
      last_valid_q <= 1'b1;
      last_seq_q <= youngest.seq;
      last_pc_q <= youngest.pc;
    end
  end

  ordering_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && last_valid_q |-> in_order(last_seq_q, last_pc_q, uop_o[0]));

  for (genvar k = 1; k < DELIVER_WIDTH; k++) begin : g_order
    ordering_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     take && uop_valid_o[k] |-> in_order(uop_o[k-1].seq, uop_o[k-1].pc, uop_o[k]));
  end

  // ORDERING ACROSS A FUSED PAIR WITH AN ELIMINATED NOP
  // The first pair that follows a run of eliminated nops in its block is
  // recorded as the decoder takes it, with the instruction before the run.
  // The pair must leave the decoder after that instruction, as one micro-op
  // whose count carries the run.
  localparam logic [31:0] ADDI_NOP = 32'h0000_0013;
  localparam logic [15:0] C_NOP = 16'h0001;

  logic slot_take;
  logic [COUNT_W-1:0] run_q;  // eliminated nops just taken in this block
  logic before_valid_q;  // an instruction of the block precedes the run
  va_t before_pc_q;
  logic record_q;
  va_t record_pc_q;
  logic [COUNT_W-1:0] record_count_q;
  logic record_before_q;
  va_t record_before_pc_q;
  logic record_before_seen_q;

  logic [COUNT_W-1:0] run_d;
  logic before_valid_d;
  va_t before_pc_d;
  logic record_d;
  va_t record_pc_d;
  logic [COUNT_W-1:0] record_count_d;
  logic record_before_d;
  va_t record_before_pc_d;

  function automatic logic is_nop(input slot_t s);
    return s.kind == SLOT_INST && !s.bkpt && !s.straddler &&
        (s.compressed ? s.bits[15:0] == C_NOP : s.bits == ADDI_NOP);
  endfunction

  assign slot_take = slot_valid[0] && slot_ready && !flush;

  always_comb begin
    run_d = run_q;
    before_valid_d = before_valid_q;
    before_pc_d = before_pc_q;
    record_d = record_q;
    record_pc_d = record_pc_q;
    record_count_d = record_count_q;
    record_before_d = record_before_q;
    record_before_pc_d = record_before_pc_q;
    for (int unsigned i = 0; i < ALIGN_WIDTH; i++) begin
      if (slot_valid[i] && !(i > 0 && slot[i-1].fuse_next)) begin
        if (is_nop(slot[i]) && !slot[i].last) begin
          run_d = run_d + 1'b1;
        end else begin
          if (slot[i].fuse_next && run_d != '0 && !record_d) begin
            record_d = 1'b1;
            record_pc_d = slot[i].pc;
            record_count_d = run_d + COUNT_W'(2);
            record_before_d = before_valid_d;
            record_before_pc_d = before_pc_d;
          end
          run_d = '0;
          before_valid_d = !slot[i].last;
          before_pc_d = slot[i].pc;
        end
      end
    end
  end

  logic [DECODE_WIDTH-1:0] out_pair;
  logic [DECODE_WIDTH-1:0] out_before;
  logic [DECODE_WIDTH-1:0] before_earlier;

  always_comb begin
    for (int unsigned k = 0; k < DECODE_WIDTH; k++) begin
      out_pair[k] = record_q && dec_valid[k] && dec_ready && dec_uop[k].pc == record_pc_q;
      out_before[k] = record_q && dec_valid[k] && dec_ready && dec_uop[k].pc == record_before_pc_q;
      before_earlier[k] = (out_before & ((DECODE_WIDTH'(1) << k) - 1'b1)) != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      before_valid_q <= 1'b0;
      before_pc_q <= '0;
      record_q <= 1'b0;
      record_pc_q <= '0;
      record_count_q <= '0;
      record_before_q <= 1'b0;
      record_before_pc_q <= '0;
      record_before_seen_q <= 1'b0;
    end else if (flush) begin
      run_q <= '0;
      before_valid_q <= 1'b0;
      record_q <= 1'b0;
      record_before_seen_q <= 1'b0;
    end else begin
      if (out_pair != '0) begin
        record_q <= 1'b0;
        record_before_seen_q <= 1'b0;
      end else if (record_q && out_before != '0) begin
        record_before_seen_q <= 1'b1;
      end
      if (slot_take) begin
        run_q <= run_d;
        before_valid_q <= before_valid_d;
        before_pc_q <= before_pc_d;
        if (!record_q) begin
          record_q <= record_d;
          record_pc_q <= record_pc_d;
          record_count_q <= record_count_d;
          record_before_q <= record_before_d;
          record_before_pc_q <= record_before_pc_d;
        end
      end
    end
  end

  for (genvar k = 0; k < DECODE_WIDTH; k++) begin : g_fused
    fused_count_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_pair[k] && !flush |-> dec_uop[k].fuse != FUSE_NONE &&
                     dec_uop[k].count == record_count_q);
    fused_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_pair[k] && !flush && record_before_q |->
                     record_before_seen_q || before_earlier[k]);
  end

  // BREAKPOINT PAIR
  // A block with an armed address is never sent to the micro-op cache, and
  // no micro-op of an armed PC comes from it while the setting holds since
  // the last flush.
  logic bkpt_settled_q;
  bkpt_t [BKPT_COUNT-1:0] bkpt_q;

  function automatic logic armed(input va_t pc);
    logic hit;
    hit = 1'b0;
    for (int unsigned b = 0; b < BKPT_COUNT; b++) begin
      hit = hit || (bkpt[b].enable && bkpt[b].addr[VA_W-1:1] == pc[VA_W-1:1]);
    end
    return hit;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkpt_settled_q <= 1'b1;
      bkpt_q <= '0;
    end else begin
      bkpt_q <= bkpt;
      if (flush) begin
        bkpt_settled_q <= 1'b1;
      end else if (bkpt != bkpt_q) begin
        bkpt_settled_q <= 1'b0;
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_bkpt_u1
    bkpt_block_legacy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     read_valid[k] |-> !present[k].legacy_only);
  end

  for (genvar k = 0; k < DELIVER_WIDTH; k++) begin : g_bkpt_taken
    bkpt_never_cached_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     take && uop_valid_o[k] && uop_o[k].path == PATH_UOC && bkpt_settled_q &&
                     bkpt == bkpt_q |-> !armed(uop_o[k].pc) && uop_o[k].exc != EXC_BREAKPOINT);
  end

  // DELIVERY WITHIN A BOUND
  // Rename never waits more than STALL_BOUND ready cycles in a row with a
  // block pending and nothing taken.
  logic [$clog2(STALL_BOUND+1)-1:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (flush || take || !ftq_pending || !uop_ready_i) begin
      stall_q <= '0;
    end else if (stall_q != STALL_BOUND) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  delivery_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall_q < STALL_BOUND);

  // NOTHING LOST OR DUPLICATED
  // A group the write order accepts is written whole, and rename's order
  // above never repeats a micro-op.
  for (genvar k = 0; k < DECODE_WIDTH; k++) begin : g_dec_written
    decoder_written_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dec_valid[k] && dec_ready |-> wr_valid[k] && wr_uop[k] == dec_uop[k]);
  end

  for (genvar k = 0; k < DELIVER_WIDTH; k++) begin : g_pack_written
    packer_written_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pack_valid && pack_ready && pack_uop_valid[k] |->
                     wr_valid[k] && wr_uop[k] == pack_uop[k]);
  end

  // INCLUSION
  // A hit's own instruction cache line is present when U1 reads it.
  for (genvar k = 0; k < 2; k++) begin : g_inclusion
    inclusion_hit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     read_valid[k] |-> ic_valid[lookup_info[k].ptr.set][lookup_info[k].ptr.way]);
  end

endmodule

bind tk_frontend fv_frontend_props u_fv_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush         (flush),
    .uop_valid_o   (uop_valid_o),
    .uop_o         (uop_o),
    .uop_ready_i   (uop_ready_i),
    .ftq_pending   (ftq_pending),
    .read_valid    (read_valid),
    .present       (present),
    .lookup_info   (lookup_info),
    .ic_valid      (u_icache.u_state.valid_q),
    .bkpt          (bkpt),
    .slot_valid    (slot_valid),
    .slot          (slot),
    .slot_ready    (slot_ready),
    .dec_valid     (dec_valid),
    .dec_uop       (dec_uop),
    .dec_ready     (dec_ready),
    .pack_valid    (pack_valid),
    .pack_uop_valid(pack_uop_valid),
    .pack_uop      (pack_uop),
    .pack_ready    (pack_ready),
    .wr_valid      (wr_valid),
    .wr_uop        (wr_uop)
);
