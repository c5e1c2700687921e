// Micro-op cache data banks, read queue and bank read scheduling (U2, U3).
module tk_uop_cache_data
  import tk_pkg::*;
#(
    parameter int unsigned SETS = UC_SETS,
    parameter int unsigned WAYS = UC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic fencei_i,  // flash clear of the tags, which empties the line buffer
    input logic clk_en_i,  // the path controller's bank enable, beside the reads and writes below

    // READ REQUESTS
    input  logic     [1:0] req_valid_i,
    input  uc_read_t [1:0] req_i,
    output logic           req_ready_o,  // room for two requests

    // PINNED REQUESTS (queued requests whose last line is not yet read)
    output logic     [UC_READ_DEPTH-1:0] pin_valid_o,
    output uc_read_t [UC_READ_DEPTH-1:0] pin_o,

    // BUILD LINE WRITES (a write takes its bank ahead of any read)
    input  logic     wr_valid_i,
    input  uc_set_t  wr_set_i,
    input  uc_way_t  wr_way_i,
    input  uc_line_t wr_line_i,
    output logic     wr_ready_o,  // the line is written this cycle

    // LINE READ EVENTS
    output logic [1:0] lines_read_o,  // lines read for requests this cycle
    output logic [1:0] bank_reads_o,  // of those, lines read from a bank

    // PACKER GROUPS (U4), as at tk_uop_cache
    output logic                     pack_valid_o,
    output logic [DELIVER_WIDTH-1:0] pack_uop_valid_o,
    output uop_t [DELIVER_WIDTH-1:0] pack_uop_o,
    output logic [  PACK_DONE_W-1:0] pack_done_o,
    input  logic                     pack_ready_i
);

  `include "tk_assert.svh"

  localparam int unsigned BANKS = 2;
  localparam int unsigned READS = BANKS;  // lines read per cycle
  localparam int unsigned PACKER_ENTRIES = 30;
  localparam int unsigned WAYS_PER_BANK = (WAYS + 1) / 2;
  localparam int unsigned ROWS = SETS * WAYS_PER_BANK;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned WIDE_ROW_W = UC_SET_W + UC_WAY_W;  // any set and way fit
  localparam int unsigned LINE_W = $bits(uc_line_t);
  localparam int unsigned DEPTH = UC_READ_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned BUFFER_LINES = 4;
  localparam int unsigned BUFFER_INDEX_W = $clog2(BUFFER_LINES);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [QUEUE_COUNT_W-1:0] count_t;
  typedef logic [UC_LINE_COUNT_W-1:0] line_index_t;
  typedef logic [BUFFER_LINES-1:0] buffer_mask_t;
  typedef logic [BUFFER_INDEX_W-1:0] buffer_index_t;

  // A set and way name one bank and row.
  typedef struct packed {
    uc_set_t set;
    uc_way_t way;
  } line_tag_t;

  if (DEPTH < 2) begin : gen_depth_check
    $error("tk_uop_cache_data needs a read queue of at least two requests");
  end

  // Bit 0 of the way picks the bank and the bits above it the row.
  function automatic row_t row_of(uc_set_t set, logic [UC_WAY_W-2:0] way_in_bank);
    return row_t'(WIDE_ROW_W'(set) * WIDE_ROW_W'(WAYS_PER_BANK) + WIDE_ROW_W'(way_in_bank));
  endfunction

  function automatic index_t wrap(index_t index, count_t step);
    logic [QUEUE_COUNT_W:0] sum;
    sum = (QUEUE_COUNT_W + 1)'(index) + (QUEUE_COUNT_W + 1)'(step);
    if (sum >= (QUEUE_COUNT_W + 1)'(DEPTH)) begin
      sum = sum - (QUEUE_COUNT_W + 1)'(DEPTH);
    end
    return index_t'(sum);
  endfunction

  // READ QUEUE
  uc_read_t    [DEPTH-1:0] queue_q;
  index_t                  head_q;
  index_t                  head_d;
  index_t                  tail_q;
  index_t                  tail_d;
  count_t                  count_q;
  count_t                  count_d;
  line_index_t             offset_q;  // lines of the head request already read
  line_index_t             offset_d;

  // PUSH
  logic                    accept;
  count_t                  push_count;
  uc_read_t                push_first;

  assign req_ready_o = rst_ni && (count_q <= count_t'(DEPTH - 2));
  assign accept = req_ready_o && !flush_i;
  assign push_count = accept ? count_t'(req_valid_i[0]) + count_t'(req_valid_i[1]) : '0;
  assign push_first = req_valid_i[0] ? req_i[0] : req_i[1];

  // PINS
  always_comb begin
    pin_valid_o = '0;
    for (int unsigned step = 0; step < DEPTH; step++) begin
      if (count_q > count_t'(step)) begin
        pin_valid_o[wrap(head_q, count_t'(step))] = 1'b1;
      end
    end
  end

  assign pin_o = queue_q;

  // CANDIDATE LINES
  // Lines are read in block order, so the first candidate is the head
  // request's next line and the second is the line after it, in the same
  // request or at the start of the next one.
  uc_read_t head_request;
  uc_read_t next_request;
  logic     first_valid;
  uc_way_t  first_way;
  logic     first_last;
  logic     second_valid;
  logic     second_in_head;
  seq_t     second_seq;
  uc_set_t  second_set;
  uc_way_t  second_way;
  logic     second_last;

  assign head_request = queue_q[head_q];
  assign next_request = queue_q[wrap(head_q, count_t'(1))];

  always_comb begin
    first_way  = head_request.way[0];
    second_way = next_request.way[0];
    for (int unsigned line = 1; line < UC_MAX_LINES; line++) begin
      if (offset_q == line_index_t'(line)) begin
        first_way = head_request.way[line];
      end
    end
    first_valid = count_q != '0;
    first_last = offset_q + line_index_t'(1) == head_request.lines;
    second_in_head = !first_last;
    second_seq = next_request.seq;
    second_set = next_request.set;
    second_last = next_request.lines == line_index_t'(1);
    second_valid = count_q >= count_t'(2);
    if (second_in_head) begin
      second_seq   = head_request.seq;
      second_set   = head_request.set;
      second_last  = offset_q + line_index_t'(2) == head_request.lines;
      second_valid = first_valid;
      for (int unsigned line = 0; line + 1 < UC_MAX_LINES; line++) begin
        if (offset_q == line_index_t'(line)) begin
          second_way = head_request.way[line+1];
        end
      end
    end
  end

  // LINE BUFFER LOOKUP
  // Tags are installed when a bank read issues and the line lands one cycle
  // later, at the end of U3. A line that hits here is taken from the buffer
  // in U3, before any later fill of its entry.
  buffer_mask_t                     buffer_valid_q;
  buffer_mask_t                     buffer_valid_d;
  line_tag_t     [BUFFER_LINES-1:0] buffer_tag_q;
  uc_line_t      [BUFFER_LINES-1:0] buffer_line_q;
  buffer_index_t                    fill_q;  // entry the next bank read replaces
  line_tag_t                        first_tag;
  line_tag_t                        second_tag;
  line_tag_t                        write_tag;
  buffer_mask_t                     first_entry_hit;
  buffer_mask_t                     second_entry_hit;
  buffer_mask_t                     write_entry_hit;
  logic                             first_buffered;
  logic                             second_buffered;

  assign first_tag  = '{set: head_request.set, way: first_way};
  assign second_tag = '{set: second_set, way: second_way};
  assign write_tag  = '{set: wr_set_i, way: wr_way_i};

  for (genvar entry = 0; entry < BUFFER_LINES; entry++) begin : gen_buffer_compare
    assign first_entry_hit[entry]  = buffer_valid_q[entry] && buffer_tag_q[entry] == first_tag;
    assign second_entry_hit[entry] = buffer_valid_q[entry] && buffer_tag_q[entry] == second_tag;
    assign write_entry_hit[entry]  = buffer_valid_q[entry] && buffer_tag_q[entry] == write_tag;
  end

  assign first_buffered  = |first_entry_hit;
  assign second_buffered = |second_entry_hit;

  // U2 SCHEDULE
  // A build write owns its bank for the cycle. A line from the buffer needs
  // no bank, so two lines of one bank are read together when one of them is
  // buffered. Reads stop at the first line that cannot be read, and only
  // lines the packer can surely hold are read.
  logic [1:0] room_lines;
  logic       write_valid;
  logic       write_bank;
  logic       first_bank;
  logic       second_bank;
  logic       first_bank_free;
  logic       second_bank_free;
  logic       issue_first;
  logic       issue_second;
  logic       first_from_bank;
  logic       second_from_bank;

  assign wr_ready_o = rst_ni;
  assign write_valid = wr_valid_i && wr_ready_o;
  assign write_bank = wr_way_i[0];
  assign first_bank = first_way[0];
  assign second_bank = second_way[0];

  assign first_bank_free = !(write_valid && write_bank == first_bank);
  assign second_bank_free = !(write_valid && write_bank == second_bank) &&
      (first_buffered || second_bank != first_bank);

  assign issue_first = first_valid && !flush_i && room_lines != 2'd0 &&
      (first_buffered || first_bank_free);
  assign issue_second = issue_first && second_valid && room_lines == 2'd2 &&
      (second_buffered || second_bank_free);
  assign first_from_bank = issue_first && !first_buffered;
  assign second_from_bank = issue_second && !second_buffered;

  // QUEUE UPDATE
  count_t pop_count;

  always_comb begin
    pop_count = count_t'(issue_first && first_last) + count_t'(issue_second && second_last);
    if (issue_first && first_last) begin
      offset_d = (issue_second && !second_last) ? line_index_t'(1) : '0;
    end else if (issue_second) begin
      offset_d = second_last ? '0 : offset_q + line_index_t'(2);
    end else begin
      offset_d = offset_q + line_index_t'(issue_first);
    end
    head_d  = wrap(head_q, pop_count);
    tail_d  = wrap(tail_q, push_count);
    count_d = count_q + push_count - pop_count;
    if (flush_i) begin
      head_d   = '0;
      tail_d   = '0;
      count_d  = '0;
      offset_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      offset_q <= '0;
      queue_q  <= '0;
    end else begin
      head_q   <= head_d;
      tail_q   <= tail_d;
      count_q  <= count_d;
      offset_q <= offset_d;
      if (push_count != '0) begin
        queue_q[tail_q] <= push_first;
      end
      if (push_count == count_t'(2)) begin
        queue_q[wrap(tail_q, count_t'(1))] <= req_i[1];
      end
    end
  end

  // BANK CLOCK GATE
  // A queued read or a build write clocks the banks whatever the path
  // controller asks, so no access ever meets a gated bank. Every term comes
  // from a flop, the build's write state included.
  logic bank_clk_en;
  logic bank_clk;

  assign bank_clk_en = clk_en_i || count_q != '0 || wr_valid_i;

  tk_clock_gate u_bank_gate (
      .clk_i    (clk_i),
      .en_i     (bank_clk_en),
      .test_en_i(1'b0),
      .clk_o    (bank_clk)
  );

  assign lines_read_o = 2'(issue_first) + 2'(issue_second);
  assign bank_reads_o = 2'(first_from_bank) + 2'(second_from_bank);

  // BANK ACCESS
  logic [BANKS-1:0]             bank_write;
  logic [BANKS-1:0]             bank_read_first;
  logic [BANKS-1:0]             bank_read_second;
  logic [BANKS-1:0]             bank_enable;
  row_t [BANKS-1:0]             bank_row;
  logic [BANKS-1:0][LINE_W-1:0] bank_rdata;
  row_t                         write_row;
  row_t                         first_row;
  row_t                         second_row;

  assign write_row  = row_of(wr_set_i, wr_way_i[UC_WAY_W-1:1]);
  assign first_row  = row_of(head_request.set, first_way[UC_WAY_W-1:1]);
  assign second_row = row_of(second_set, second_way[UC_WAY_W-1:1]);

  // The row does not wait for the room check, which only gates the enable.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    assign bank_write[bank] = write_valid && write_bank == 1'(bank);
    assign bank_read_first[bank] = first_from_bank && first_bank == 1'(bank);
    assign bank_read_second[bank] = second_from_bank && second_bank == 1'(bank);
    assign bank_enable[bank] = bank_write[bank] || bank_read_first[bank] || bank_read_second[bank];
    assign bank_row[bank] = bank_write[bank] ? write_row :
        (first_bank == 1'(bank) && !first_buffered) ? first_row : second_row;

    tk_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(LINE_W)
    ) u_bank (
        .clk_i  (bank_clk),
        .en_i   (bank_enable[bank]),
        .we_i   (bank_write[bank]),
        .addr_i (bank_row[bank]),
        .wdata_i(wr_line_i),
        .rdata_o(bank_rdata[bank])
    );
  end

  // LINE BUFFER UPDATE
  // Bank reads replace entries in turn, the older line of a cycle first, so
  // the buffer holds the lines most recently read from the banks. A build
  // write removes its row's copy and fence.i removes every copy. Neither can
  // meet a fill of the same row, because a build never writes a row that a
  // queued read pins.
  buffer_index_t first_fill_entry;
  buffer_index_t second_fill_entry;

  assign first_fill_entry  = fill_q;
  assign second_fill_entry = fill_q + buffer_index_t'(first_from_bank);

  always_comb begin
    buffer_valid_d = buffer_valid_q & ~(write_valid ? write_entry_hit : '0);
    if (first_from_bank) begin
      buffer_valid_d[first_fill_entry] = 1'b1;
    end
    if (second_from_bank) begin
      buffer_valid_d[second_fill_entry] = 1'b1;
    end
    if (fencei_i) begin
      buffer_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
      fill_q <= '0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
      fill_q <= fill_q + buffer_index_t'(first_from_bank) + buffer_index_t'(second_from_bank);
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_from_bank) begin
      buffer_tag_q[first_fill_entry] <= first_tag;
    end
    if (second_from_bank) begin
      buffer_tag_q[second_fill_entry] <= second_tag;
    end
  end

  // U3 READS IN FLIGHT
  // Slot 0 holds the older line of the cycle and slot 1 the younger.
  logic [READS-1:0] read_valid_q;
  logic [READS-1:0] read_valid_d;
  logic [READS-1:0] read_bank_q;
  seq_t [READS-1:0] read_seq_q;
  logic [READS-1:0] read_last_q;
  halfword_t [READS-1:0] read_end_q;
  halfword_t second_end;

  assign second_end = second_in_head ? head_request.end_hw : next_request.end_hw;

  assign read_valid_d = flush_i ? '0 : {issue_second, issue_first};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= read_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_first) begin
      read_bank_q[0] <= first_bank;
      read_seq_q[0]  <= head_request.seq;
      read_last_q[0] <= first_last;
      read_end_q[0]  <= head_request.end_hw;
    end
    if (issue_second) begin
      read_bank_q[1] <= second_bank;
      read_seq_q[1]  <= second_seq;
      read_last_q[1] <= second_last;
      read_end_q[1]  <= second_end;
    end
  end

  // Each slot keeps the entry it reads from the buffer or the entry its bank
  // read fills.
  logic         [READS-1:0] read_buffered_q;
  buffer_mask_t [READS-1:0] read_entry_q;

  always_ff @(posedge clk_i) begin
    if (issue_first) begin
      read_buffered_q[0] <= first_buffered;
      read_entry_q[0] <= first_buffered ? first_entry_hit : buffer_mask_t'(1) << first_fill_entry;
    end
    if (issue_second) begin
      read_buffered_q[1] <= second_buffered;
      read_entry_q[1] <= second_buffered ? second_entry_hit : buffer_mask_t'(1) << second_fill_entry;
    end
  end

  uc_line_t [READS-1:0]             bank_line;
  logic     [READS-1:0][LINE_W-1:0] buffered_line;  // one-hot select of the entries
  uc_line_t [READS-1:0]             read_line;

  always_comb begin
    for (int unsigned slot = 0; slot < READS; slot++) begin
      bank_line[slot] = read_bank_q[slot] ? bank_rdata[1] : bank_rdata[0];
      buffered_line[slot] = '0;
      for (int unsigned entry = 0; entry < BUFFER_LINES; entry++) begin
        buffered_line[slot] |= {LINE_W{read_entry_q[slot][entry]}} & LINE_W'(buffer_line_q[entry]);
      end
      read_line[slot] = read_buffered_q[slot] ? uc_line_t'(buffered_line[slot]) : bank_line[slot];
    end
  end

  // LINE BUFFER FILL
  // The fill does not wait on the flush, because the tag is already in.
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < BUFFER_LINES; entry++) begin
      if (read_valid_q[0] && !read_buffered_q[0] && read_entry_q[0][entry]) begin
        buffer_line_q[entry] <= bank_line[0];
      end else if (read_valid_q[1] && !read_buffered_q[1] && read_entry_q[1][entry]) begin
        buffer_line_q[entry] <= bank_line[1];
      end
    end
  end

  // U4 PACKER
  // Lines land two edges after their read and are counted at six micro-ops
  // until then, so the buffer holds two cycles of reads beside a group.
  tk_uop_cache_packer #(
      .ENTRIES(PACKER_ENTRIES)
  ) u_packer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .line_valid_i    (read_valid_q),
      .line_i          (read_line),
      .line_seq_i      (read_seq_q),
      .line_last_i     (read_last_q),
      .line_end_i      (read_end_q),
      .room_lines_o    (room_lines),
      .pack_valid_o    (pack_valid_o),
      .pack_uop_valid_o(pack_uop_valid_o),
      .pack_uop_o      (pack_uop_o),
      .pack_done_o     (pack_done_o),
      .pack_ready_i    (pack_ready_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [QUEUE_COUNT_W:0] count_next;  // wide enough to show an overflow
  logic                   write_hits_pin;
  logic                   buffer_tags_unique;

  assign count_next = (QUEUE_COUNT_W + 1)'(count_q) + (QUEUE_COUNT_W + 1)'(push_count) -
      (QUEUE_COUNT_W + 1)'(pop_count);

  always_comb begin
    write_hits_pin = 1'b0;
    for (int unsigned step = 0; step < DEPTH; step++) begin
      index_t slot;
      slot = wrap(head_q, count_t'(step));
      for (int unsigned line = 0; line < UC_MAX_LINES; line++) begin
        if (count_q > count_t'(step) && queue_q[slot].lines > line_index_t'(line) &&
            queue_q[slot].set == wr_set_i && queue_q[slot].way[line] == wr_way_i) begin
          write_hits_pin = 1'b1;
        end
      end
    end
  end

  always_comb begin
    buffer_tags_unique = 1'b1;
    for (int unsigned entry = 0; entry < BUFFER_LINES; entry++) begin
      for (int unsigned other = entry + 1; other < BUFFER_LINES; other++) begin
        if (buffer_valid_q[entry] && buffer_valid_q[other] &&
            buffer_tag_q[entry] == buffer_tag_q[other]) begin
          buffer_tags_unique = 1'b0;
        end
      end
    end
  end

  `TK_ASSERT(queue_no_overflow_a, count_next <= (QUEUE_COUNT_W + 1)'(DEPTH))
  `TK_ASSERT(queue_no_underflow_a, pop_count <= count_q)
  `TK_ASSERT(count_bound_a, count_q <= count_t'(DEPTH))
  `TK_ASSERT(offset_in_request_a, count_q != '0 |-> offset_q < head_request.lines)
  `TK_ASSERT(write_not_pinned_a, write_valid |-> !write_hits_pin)
  `TK_ASSERT(first_with_room_a, issue_first |-> room_lines != 2'd0)
  `TK_ASSERT(second_with_room_a, issue_second |-> room_lines == 2'd2)
  `TK_ASSERT(reads_apart_a, first_from_bank && second_from_bank |-> second_bank != first_bank)
  `TK_ASSERT(
      buffered_write_apart_a,
      write_valid |-> !(first_from_bank && first_tag == write_tag) && !(second_from_bank && second_tag == write_tag))
  `TK_ASSERT(no_read_in_flush_a, flush_i |-> !issue_first)
  `TK_ASSERT(read_order_a, read_valid_q[1] |-> read_valid_q[0])
  `TK_ASSERT(
      row_in_range_a,
      write_valid |-> {1'b0, wr_set_i} < (UC_SET_W + 1)'(SETS) && {1'b0, wr_way_i} < (UC_WAY_W + 1)'(WAYS))
  `TK_ASSERT_KNOWN(req_ready_known_a, req_ready_o)
  `TK_ASSERT_KNOWN(wr_ready_known_a, wr_ready_o)
  `TK_ASSERT_KNOWN(pin_known_a, pin_valid_o)
  `TK_ASSERT_KNOWN(bank_enable_known_a, bank_enable)
  `TK_ASSERT_KNOWN(bank_clk_en_known_a, bank_clk_en)
  `TK_ASSERT(bank_access_clocked_a, bank_enable != '0 |-> bank_clk_en)
  `TK_ASSERT(buffer_tags_unique_a, buffer_tags_unique)
  `TK_ASSERT(buffer_empty_after_fencei_a, fencei_i |=> buffer_valid_q == '0)
  `TK_ASSERT(bank_reads_counted_a, bank_reads_o <= lines_read_o)
  `TK_ASSERT_KNOWN(buffer_valid_known_a, buffer_valid_q)
  `TK_ASSERT_KNOWN(lines_read_known_a, lines_read_o)
  `TK_ASSERT_KNOWN(bank_reads_known_a, bank_reads_o)

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_checks
    `TK_ASSERT(write_meets_no_read_a,
               bank_write[bank] |-> !bank_read_first[bank] && !bank_read_second[bank])
  end

  // A fill in U3 lands in the entry whose tag its read installed, which no
  // later read can have replaced yet.
  for (genvar slot = 0; slot < READS; slot++) begin : gen_fill_checks
    line_tag_t fill_tag;

    always_comb begin
      fill_tag = '0;
      for (int unsigned entry = 0; entry < BUFFER_LINES; entry++) begin
        if (read_entry_q[slot][entry]) begin
          fill_tag = buffer_tag_q[entry];
        end
      end
    end

    `TK_ASSERT(
        fill_not_written_a,
        write_valid && read_valid_q[slot] && !read_buffered_q[slot] |-> fill_tag != write_tag)
    `TK_ASSERT(read_entry_one_a, read_valid_q[slot] |-> $onehot(read_entry_q[slot]))
  end

  for (genvar slot = 0; slot < 2; slot++) begin : gen_request_checks
    `TK_ASSERT(request_lines_a,
               req_valid_i[slot] && accept |->
               req_i[slot].lines != '0 &&
               {1'b0, req_i[slot].set} < (UC_SET_W + 1)'(SETS))
  end

  `TK_COVER(two_reads_c, issue_second)
  `TK_COVER(two_requests_done_c, pop_count == count_t'(2))
  `TK_COVER(write_beside_read_c, write_valid && issue_first)
  `TK_COVER(bank_conflict_c,
            issue_first && second_valid && !issue_second && second_bank == first_bank)
  `TK_COVER(one_bank_pair_c, issue_second && second_bank == first_bank)
  `TK_COVER(two_buffered_c, issue_second && first_buffered && second_buffered)
  `TK_COVER(buffered_beside_write_c,
            issue_first && first_buffered && write_valid && write_bank == first_bank)
  `TK_COVER(copy_removed_c, write_valid && write_entry_hit != '0)
  `TK_COVER(fencei_empties_c, fencei_i && buffer_valid_q != '0)
  `TK_COVER(queue_full_c, count_q == count_t'(DEPTH))
  `TK_COVER(write_in_gated_mode_c, write_valid && !clk_en_i)
  `TK_COVER(read_in_gated_mode_c, issue_first && !clk_en_i)
`endif

endmodule
