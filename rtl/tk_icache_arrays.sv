// Instruction cache tag and data RAMs in banks, with their parity.
`include "tk_assert.svh"

module tk_icache_arrays
  import tk_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned TAG_ROW_W = IC_SET_W - 1,
    localparam int unsigned DATA_ROW_W = IC_SET_W
) (
    input logic clk_i,
    // The assertions also sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // TAGS
    // Bank b holds the sets whose bit 0 is b, at row set / 2.
    input  logic [   BANKS-1:0][  IC_WAYS-1:0]               tag_en_i,
    input  logic                                             tag_we_i,
    input  logic [   BANKS-1:0][TAG_ROW_W-1:0]               tag_row_i,
    input  logic [IC_TAG_W-1:0]                              tag_wdata_i,
    input  logic                                             tag_wparity_i,
    output logic [   BANKS-1:0][  IC_WAYS-1:0][IC_TAG_W-1:0] tag_o,
    output logic [   BANKS-1:0][  IC_WAYS-1:0]               tag_parity_ok_o,

    // DATA
    // Bank b holds the windows whose PA bit 5 is b, at row set.
    input  logic                                    data_clk_en_i,    // data and parity macros
    input  logic [      BANKS-1:0][    IC_WAYS-1:0] data_en_i,
    input  logic                                    data_we_i,
    input  logic [      BANKS-1:0][ DATA_ROW_W-1:0] data_row_i,
    input  logic [WINDOW_BITS-1:0]                  data_wdata_i,
    output logic [      BANKS-1:0][WINDOW_BITS-1:0] data_o,
    output logic [      BANKS-1:0]                  data_parity_ok_o
);

  localparam int unsigned TAG_WORD_W = IC_TAG_W + 1;  // tag and its parity bit
  localparam int unsigned TAG_ROWS = IC_SETS / BANKS;
  // The tag banks fall under the wrapper's flop limit, so each word is padded
  // to the macro width to keep them in 128x64 macros. Flops would cost far
  // more area than the macros.
  localparam int unsigned TAG_MACRO_W = 64;
  localparam int unsigned DATA_PARITY_W = WINDOW_BYTES;  // one bit per byte
  localparam int unsigned DATA_WORD_W = WINDOW_BITS + DATA_PARITY_W;
  localparam int unsigned DATA_ROWS = IC_SETS;

  function automatic logic [DATA_PARITY_W-1:0] byte_parity(logic [WINDOW_BITS-1:0] bytes);
    logic [DATA_PARITY_W-1:0] parity;
    for (int i = 0; i < DATA_PARITY_W; i++) begin
      parity[i] = ^bytes[8*i+:8];
    end
    return parity;
  endfunction

  // WRITE WORDS
  logic [TAG_MACRO_W-1:0] tag_write_word;
  logic [DATA_WORD_W-1:0] data_write_word;

  assign tag_write_word  = TAG_MACRO_W'({tag_wparity_i, tag_wdata_i});
  assign data_write_word = {byte_parity(data_wdata_i), data_wdata_i};

  // DATA CLOCK GATE
  // The tags stay on the free clock for snoops and fills.
  logic data_clk;

  tk_clock_gate u_data_gate (
      .clk_i    (clk_i),
      .en_i     (data_clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (data_clk)
  );

  // RAMS
  logic [IC_WAYS-1:0][BANKS-1:0][TAG_MACRO_W-1:0] tag_read_word;
  logic [IC_WAYS-1:0][BANKS-1:0][DATA_WORD_W-1:0] data_read_word;

  for (genvar way = 0; way < IC_WAYS; way++) begin : g_way
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      tk_ram_1p #(
          .DEPTH(TAG_ROWS),
          .WIDTH(TAG_MACRO_W)
      ) u_tag (
          .clk_i  (clk_i),
          .en_i   (tag_en_i[bank][way]),
          .we_i   (tag_we_i),
          .addr_i (tag_row_i[bank]),
          .wdata_i(tag_write_word),
          .rdata_o(tag_read_word[way][bank])
      );

      tk_ram_1p #(
          .DEPTH(DATA_ROWS),
          .WIDTH(DATA_WORD_W)
      ) u_data (
          .clk_i  (data_clk),
          .en_i   (data_en_i[bank][way]),
          .we_i   (data_we_i),
          .addr_i (data_row_i[bank]),
          .wdata_i(data_write_word),
          .rdata_o(data_read_word[way][bank])
      );

      assign tag_o[bank][way] = tag_read_word[way][bank][IC_TAG_W-1:0];
      assign tag_parity_ok_o[bank][way] = !(^tag_read_word[way][bank][TAG_WORD_W-1:0]);
    end
  end

  // Padding bits are written as zeros and never checked.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic unused_tag_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    unused_tag_pad = 1'b0;
    for (int way = 0; way < IC_WAYS; way++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        unused_tag_pad |= |tag_read_word[way][bank][TAG_MACRO_W-1:TAG_WORD_W];
      end
    end
  end

  // DATA WAY SELECT
  // Each data bank is read in at most one way per cycle, so its word is
  // picked by the way of its last read.
  logic [BANKS-1:0][IC_WAYS-1:0] data_read_q;
  logic [BANKS-1:0][DATA_WORD_W-1:0] data_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_read_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        data_read_q[bank] <= data_we_i ? '0 : data_en_i[bank];
      end
    end
  end

  always_comb begin
    data_word = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int way = 0; way < IC_WAYS; way++) begin
        data_word[bank] |= data_read_q[bank][way] ? data_read_word[way][bank] : '0;
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_data_out
    assign data_o[bank] = data_word[bank][WINDOW_BITS-1:0];
    assign data_parity_ok_o[bank] = byte_parity(
        data_o[bank]
    ) == data_word[bank][DATA_WORD_W-1:WINDOW_BITS];

    `TK_ASSERT(one_data_read, $onehot0(data_en_i[bank]))
  end

  // ASSERTIONS
  `TK_ASSERT(tag_write_one_way, tag_we_i |-> $onehot(tag_en_i))
  `TK_ASSERT(tag_write_parity, tag_we_i |-> tag_wparity_i == ^tag_wdata_i)
  `TK_ASSERT(data_write_one_way, data_we_i |-> $onehot(data_en_i))
  `TK_ASSERT(data_access_clocked, |data_en_i |-> data_clk_en_i)

endmodule
