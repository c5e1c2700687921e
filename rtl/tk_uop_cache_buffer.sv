// Micro-op cache build buffer: the captured micro-ops, and the lines and line ends made from them.
`include "tk_assert.svh"

module tk_uop_cache_buffer
  import tk_pkg::*;
#(
    parameter int unsigned MAX_LINES = UC_MAX_LINES,
    localparam int unsigned BUFFER_COUNT_W = $clog2(MAX_LINES * UC_LINE_UOPS + DECODE_WIDTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // CAPTURE
    input logic [DECODE_WIDTH-1:0] build_valid_i,
    input uop_t [DECODE_WIDTH-1:0] build_uop_i,
    input logic start_i,  // a build starts on a block with micro-ops
    input logic [DECODE_WIDTH-1:0] start_pick_i,  // the slot of its first micro-op
    input seq_t start_seq_i,
    input logic capture_i,  // the build takes its block's micro-ops after the start
    input seq_t seq_i,
    input logic [BUFFER_COUNT_W-1:0] count_i,  // micro-ops held

    // LINES
    input  logic      [UC_LINE_COUNT_W-1:0] line_i,     // line to write
    input  logic      [UC_LINE_COUNT_W-1:0] lines_i,
    output uc_line_t                        line_o,
    output halfword_t [   UC_MAX_LINES-2:0] line_end_o  // 15 from the last line on
);

  localparam int unsigned MAX_UOPS = MAX_LINES * UC_LINE_UOPS;

  typedef logic [BUFFER_COUNT_W-1:0] count_t;
  typedef logic [UC_LINE_COUNT_W-1:0] line_count_t;

  localparam count_t LINE_UOPS_COUNT = count_t'(UC_LINE_UOPS);
  localparam halfword_t LAST_HALFWORD = halfword_t'(HALFWORDS - 1);

  uop_t uop_q[MAX_UOPS];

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
    taken_count = count_i;
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      capture_take[i] = capture_i && build_valid_i[i] && build_uop_i[i].seq == seq_i;
      capture_position[i] = taken_count;
      if (capture_take[i]) begin
        taken_count = taken_count + count_t'(1);
      end
    end

    for (int unsigned s = 0; s < DECODE_WIDTH; s++) begin
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        same_block[s][i] = i >= s && build_valid_i[i] && build_uop_i[i].seq == build_uop_i[s].seq;
      end
    end

    for (int unsigned p = 0; p < MAX_UOPS; p++) begin
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        buffer_write[p][i] = capture_take[i] && capture_position[i] == count_t'(p);
        if (p <= i) begin
          buffer_write[p][i] = buffer_write[p][i] ||
              (start_i && start_pick_i[i-p] && same_block[i-p][i]);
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

  // LINE ENDS
  // The last halfword of the sixth and twelfth micro-ops. A straddler ends
  // at halfword 0, which the sum gives modulo 16.
  always_comb begin
    for (int unsigned k = 0; k + 1 < UC_MAX_LINES; k++) begin
      line_end_o[k] = LAST_HALFWORD;
      if (line_count_t'(k + 1) < lines_i) begin
        line_end_o[k] = uop_q[(k+1)*UC_LINE_UOPS-1].pc[HALFWORD_W:1] +
            halfword_t'(uop_q[(k+1)*UC_LINE_UOPS-1].length[LENGTH_W-1:1]) - halfword_t'(1);
      end
    end
  end

  // LINE WRITES
  count_t line_left;

  always_comb begin
    line_left = count_i;
    for (int unsigned k = 1; k < MAX_LINES; k++) begin
      if (line_i >= line_count_t'(k)) begin
        line_left = line_left - LINE_UOPS_COUNT;
      end
    end
    line_o.count = line_left > LINE_UOPS_COUNT ? UC_UOP_COUNT_W'(UC_LINE_UOPS) :
        UC_UOP_COUNT_W'(line_left);
    line_o.last = line_i == lines_i - line_count_t'(1);
    for (int unsigned j = 0; j < UC_LINE_UOPS; j++) begin
      line_o.uop[j] = '0;
      for (int unsigned k = 0; k < MAX_LINES; k++) begin
        if (line_i == line_count_t'(k) && count_t'(j) < line_left) begin
          line_o.uop[j] = uop_q[k*UC_LINE_UOPS+j];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The buffer writes from the count of the slots taken
  logic [DECODE_WIDTH-1:0] take;
  count_t [DECODE_WIDTH-1:0] position;
  logic [MAX_UOPS-1:0][DECODE_WIDTH-1:0] take_write;

  always_comb begin
    count_t taken_count;
    taken_count = start_i ? '0 : count_i;
    for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
      take[i] = build_valid_i[i] &&
          ((start_i && build_uop_i[i].seq == start_seq_i) || capture_take[i]);
      position[i] = taken_count;
      if (take[i]) begin
        taken_count = taken_count + count_t'(1);
      end
    end
    for (int unsigned p = 0; p < MAX_UOPS; p++) begin
      for (int unsigned i = 0; i < DECODE_WIDTH; i++) begin
        take_write[p][i] = take[i] && position[i] == count_t'(p);
      end
    end
  end

  `TK_ASSERT(BufferWriteAsTake, buffer_write == take_write)
  `TK_ASSERT(StartOneSlot, $onehot0(start_pick_i))
  `TK_ASSERT(StartApartFromCapture, !(start_i && capture_i))
`endif

endmodule
