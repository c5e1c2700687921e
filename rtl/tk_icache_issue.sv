// I1 issue of the instruction cache: slot arbitration, the pair rule, array ports and fetch-buffer credits.
`include "tk_assert.svh"

module tk_icache_issue
  import tk_pkg::*;
#(
    localparam int unsigned LANES = FETCH_WIDTH,
    localparam int unsigned BANKS = 2
) (
    input logic clk_i,
    // Ready outputs are gated by the reset, and the assertions sample it too.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // FETCH REQUESTS
    input  logic   [LANES-1:0] fetch_valid_i,
    input  fetch_t [LANES-1:0] fetch_i,
    output logic   [LANES-1:0] fetch_take_o,
    input  logic               wake_first_i,
    input  logic   [LANES-1:0] window_credit_i,

    // REDO QUEUE HEAD
    input  logic                  redo_valid_i,
    input  fetch_t                redo_fetch_i,
    input  logic                  redo_wait_i,
    input  logic                  redo_way_valid_i,
    input  logic   [IC_WAY_W-1:0] redo_way_i,
    output logic                  redo_go_o,

    // MISS, FILL AND SNOOP
    input  logic                miss_busy_i,
    input  logic                miss_stall_i,
    input  logic [IC_SET_W-1:0] miss_set_i,
    input  logic [IC_WAY_W-1:0] miss_victim_i,
    input  logic                fill_write_i,
    input  logic                fill_write_tag_i,
    input  logic                fill_write_row_i,
    output logic                fill_grant_o,
    output logic                install_o,
    input  logic                forward_fault_i,
    input  logic                snoop_request_i,
    input  logic                snoop_urgent_i,
    input  logic [IC_SET_W-1:0] snoop_set_i,
    output logic                snoop_grant_o,

    // I1
    input  logic   [LANES-1:0][IC_WAY_W-1:0] predict_way_i,
    output logic                             i1_go_o,
    output logic   [LANES-1:0]               i1_valid_o,
    output logic                             i1_pass_o,       // translation fault, no array access
    output fetch_t [LANES-1:0]               i1_fetch_o,
    output logic   [LANES-1:0]               i1_wait_o,
    output logic   [LANES-1:0]               i1_way_valid_o,
    output logic   [LANES-1:0][IC_WAY_W-1:0] i1_way_o,
    output logic   [LANES-1:0][IC_SET_W-1:0] i1_set_o,

    // ARRAY PORTS
    output logic [BANKS-1:0][ IC_WAYS-1:0] tag_en_o,
    output logic                           tag_we_o,
    output logic [BANKS-1:0][IC_SET_W-2:0] tag_row_o,
    output logic [BANKS-1:0][ IC_WAYS-1:0] data_en_o,
    output logic                           data_we_o,
    output logic [BANKS-1:0][IC_SET_W-1:0] data_row_o,
    output logic [      1:0]               ic_data_reads_o, // data bank reads this cycle, 0 to 2

    output logic [$clog2(FETCH_BUF_DEPTH + 1)-1:0] credits_o
);

  localparam int unsigned CREDIT_W = $clog2(FETCH_BUF_DEPTH + 1);

  // PA WINDOW FIELDS
  localparam int unsigned SET_LSB = 1;  // bit 0 is the half line
  localparam int unsigned TAG_LSB = SET_LSB + IC_SET_W;

  if (LANES != 2) begin : g_lanes_check
    $error("The pair rules assume exactly two fetch slots");
  end

  function automatic logic [IC_WAYS-1:0] way_onehot(logic [IC_WAY_W-1:0] way);
    return IC_WAYS'(1'b1) << way;
  endfunction

  // ARRAY PORTS AND GRANTS
  logic [BANKS-1:0][IC_WAYS-1:0] tag_en;
  logic tag_we;
  logic [BANKS-1:0][IC_SET_W-2:0] tag_row;
  logic [BANKS-1:0][IC_WAYS-1:0] data_en;
  logic data_we;
  logic [BANKS-1:0][IC_SET_W-1:0] data_row;
  logic fill_grant;
  logic install;
  logic snoop_yield;  // an urgent snoop waits one cycle for the first fetch after a wake
  logic snoop_first;
  logic snoop_grant;

  // PIPELINE STATE
  logic [CREDIT_W-1:0] credits_q;
  logic drop_q;  // after a fault window, until the next flush

  // SLOT ARBITRATION
  // Fill writes come first, then a snoop that has waited its limit, then
  // fetches. A younger snoop takes a slot with no fetch and no tag write.
  // The first fetch after a wake goes ahead of an urgent snoop, so that the
  // wake bound holds. No fill is open then, because the path sleeps only
  // with no miss open, and the snoop takes the next slot. A fill or snoop
  // takes the slot of both blocks.
  logic fetch_slot;
  logic redo_ready;
  logic redo_go;
  logic [LANES-1:0] take;
  logic [LANES-1:0] new_go;
  logic i1_go;
  logic [LANES-1:0] i1_valid;
  logic i1_pass;
  logic [LANES-1:0] i1_read;
  fetch_t [LANES-1:0] i1_fetch;
  logic [LANES-1:0] i1_wait;
  logic [LANES-1:0] i1_way_valid;
  logic [LANES-1:0][IC_WAY_W-1:0] i1_way;
  logic [LANES-1:0][IC_SET_W-1:0] i1_set;
  pa_line_t [LANES-1:0] i1_line;
  logic [LANES-1:0] i1_bank;

  assign snoop_yield = snoop_urgent_i && wake_first_i && fetch_valid_i[0];
  assign snoop_first = snoop_urgent_i && !snoop_yield;
  assign fetch_slot = !fill_write_i && !snoop_first;

  // A queued block goes first and alone. New blocks need the queue empty and
  // a credit each, and slot 1 is offered only as the pair of slot 0.
  assign redo_ready = redo_valid_i && !miss_stall_i && !(redo_wait_i && miss_busy_i);
  assign redo_go = fetch_slot && redo_ready;

  always_comb begin
    take = '0;
    if (drop_q) begin
      take = fetch_valid_i;
    end else if (fetch_slot && !redo_valid_i && !miss_stall_i && credits_q != '0) begin
      take[0] = fetch_valid_i[0];
      take[1] = fetch_valid_i[0] && fetch_valid_i[1] && credits_q > CREDIT_W'(1);
    end
  end

  assign fetch_take_o = rst_ni ? take : '0;
  assign new_go = drop_q ? '0 : take;
  assign i1_go = redo_go || new_go[0];

  always_comb begin
    i1_fetch = fetch_i;
    i1_valid = new_go;
    i1_wait = '0;
    i1_way_valid = '0;
    i1_way = predict_way_i;
    if (redo_go) begin
      i1_fetch[0] = redo_fetch_i;
      i1_valid = 2'b01;
      i1_wait[0] = redo_wait_i;
      i1_way_valid[0] = redo_way_valid_i;
      if (redo_way_valid_i) begin
        i1_way[0] = redo_way_i;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_i1
    assign i1_set[lane]  = i1_fetch[lane].pa_window[TAG_LSB-1:SET_LSB];
    assign i1_line[lane] = i1_fetch[lane].pa_window[PA_WINDOW_W-1:SET_LSB];
    assign i1_bank[lane] = i1_fetch[lane].pa_window[0];
    assign i1_read[lane] = i1_valid[lane] && !i1_pass;
  end

  assign i1_pass = i1_fetch[0].fault != FAULT_NONE;

  assign fill_grant = fill_write_i && !(fill_write_tag_i && snoop_first);
  assign install = fill_grant && fill_write_tag_i;
  assign snoop_grant = snoop_request_i &&
      (snoop_first || (!i1_go && !(fill_write_i && fill_write_tag_i)));

  // ARRAY PORTS
  // Both blocks of a pair lie in one line, or in lines of opposite set
  // parity with windows in opposite data banks, so no bank is asked for two
  // rows. A pair in one window reads one data row.

  always_comb begin
    tag_en = '0;
    tag_we = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      tag_row[bank] = i1_set[0][IC_SET_W-1:1];
    end
    if (install) begin
      tag_we = 1'b1;
      tag_en[miss_set_i[0]] = way_onehot(miss_victim_i);
      tag_row[miss_set_i[0]] = miss_set_i[IC_SET_W-1:1];
    end else if (snoop_grant) begin
      tag_en[snoop_set_i[0]]  = '1;
      tag_row[snoop_set_i[0]] = snoop_set_i[IC_SET_W-1:1];
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i1_read[lane]) begin
          tag_en[i1_set[lane][0]]  = '1;
          tag_row[i1_set[lane][0]] = i1_set[lane][IC_SET_W-1:1];
        end
      end
    end
  end

  always_comb begin
    data_en = '0;
    data_we = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      data_row[bank] = i1_set[0];
    end
    if (fill_grant) begin
      data_we = 1'b1;
      data_en[fill_write_row_i] = way_onehot(miss_victim_i);
      data_row[fill_write_row_i] = miss_set_i;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i1_read[lane]) begin
          data_en[i1_bank[lane]]  = way_onehot(i1_way[lane]);
          data_row[i1_bank[lane]] = i1_set[lane];
        end
      end
    end
  end

  // Read count
  // Counted from the lanes and banks rather than from the way enables, so
  // the predicted and redo ways stay off the counter's path.
  logic [BANKS-1:0] bank_read;

  always_comb begin
    bank_read = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i1_read[lane]) begin
        bank_read[i1_bank[lane]] = 1'b1;
      end
    end
  end

  assign ic_data_reads_o = fill_grant ? 2'd0 : 2'(bank_read[0]) + 2'(bank_read[1]);

  assign redo_go_o = redo_go;
  assign fill_grant_o = fill_grant;
  assign install_o = install;
  assign snoop_grant_o = snoop_grant;
  assign i1_go_o = i1_go;
  assign i1_valid_o = i1_valid;
  assign i1_pass_o = i1_pass;
  assign i1_fetch_o = i1_fetch;
  assign i1_wait_o = i1_wait;
  assign i1_way_valid_o = i1_way_valid;
  assign i1_way_o = i1_way;
  assign i1_set_o = i1_set;
  assign tag_en_o = tag_en;
  assign tag_we_o = tag_we;
  assign tag_row_o = tag_row;
  assign data_en_o = data_en;
  assign data_we_o = data_we;
  assign data_row_o = data_row;
  assign credits_o = credits_q;

  // CREDITS AND FAULT DROP
  // A flush refills the credits because the aligner empties at the same edge.
  logic [CREDIT_W-1:0] credits_taken;
  logic [CREDIT_W-1:0] credits_returned;

  assign credits_taken = CREDIT_W'(new_go[0]) + CREDIT_W'(new_go[1]);
  assign credits_returned = CREDIT_W'(window_credit_i[0]) + CREDIT_W'(window_credit_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(FETCH_BUF_DEPTH);
      drop_q <= 1'b0;
    end else if (flush_i) begin
      credits_q <= CREDIT_W'(FETCH_BUF_DEPTH);
      drop_q <= 1'b0;
    end else begin
      credits_q <= credits_q - credits_taken + credits_returned;
      if ((new_go[0] && fetch_i[0].fault != FAULT_NONE) || forward_fault_i) begin
        drop_q <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic fetch_stalled;
  logic pair_in_i1;
  logic pair_fits;

  assign fetch_stalled = fetch_valid_i[0] && !fetch_take_o[0] && !flush_i;
  assign pair_in_i1 = i1_valid[1];
  assign pair_fits = i1_line[0] == i1_line[1] ||
      (i1_set[0][0] != i1_set[1][0] && i1_bank[0] != i1_bank[1]);

  `TK_ASSERT(credits_in_range, credits_q <= CREDIT_W'(FETCH_BUF_DEPTH))
  `TK_ASSERT(credit_taken_when_held, credits_taken <= credits_q)
  `TK_ASSERT(
      credit_return_room,
      !flush_i |-> credits_q - credits_taken + credits_returned <= CREDIT_W'(FETCH_BUF_DEPTH))
  `TK_ASSERT(slot_shared_safely, !(i1_go && (fill_grant || snoop_grant)))
  `TK_ASSERT(first_fetch_no_fill, wake_first_i && fetch_valid_i[0] |-> !fill_write_i)
  `TK_ASSERT(fetch_held, fetch_stalled |=> (fetch_valid_i[0] || flush_i))
  `TK_ASSERT(fetch_stable, fetch_stalled |=> ($stable(fetch_i[0]) || flush_i))
  `TK_ASSERT(take_contiguous, fetch_take_o[1] |-> fetch_take_o[0])
  `TK_ASSERT(take_offered, (fetch_take_o & ~fetch_valid_i) == '0)
  `TK_ASSERT(
      second_only_as_pair,
      fetch_valid_i[1] |-> fetch_valid_i[0] && fetch_i[0].pair_next && fetch_i[1].seq == fetch_i[0].seq + 1'b1 && fetch_i[0].fault == FAULT_NONE && fetch_i[1].fault == FAULT_NONE)
  `TK_ASSERT(pair_reads_apart, pair_in_i1 |-> pair_fits)
  `TK_ASSERT(pair_from_new_blocks, pair_in_i1 |-> !redo_go && !i1_pass)
  `TK_ASSERT_KNOWN(take_known, fetch_take_o)
  `TK_COVER(first_fetch_beats_snoop, snoop_yield && i1_go)
  `TK_COVER(pair_taken, fetch_take_o[1])
  `TK_COVER(pair_one_window, pair_in_i1 && i1_fetch[0].pa_window == i1_fetch[1].pa_window)
  `TK_COVER(pair_two_lines, pair_in_i1 && i1_line[0] != i1_line[1])
`endif

endmodule
