// Instruction cache tag and data RAMs with their parity.
`include "tk_assert.svh"

module tk_icache_arrays
  import tk_pkg::*;
#(
    localparam int unsigned DATA_ROW_W = IC_SET_W + 1
) (
    input logic clk_i,
    // The assertions also sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // TAGS
    input  logic [ IC_WAYS-1:0]               tag_en_i,
    input  logic                              tag_we_i,
    input  logic [IC_SET_W-1:0]               tag_set_i,
    input  logic [IC_TAG_W-1:0]               tag_wdata_i,
    output logic [ IC_WAYS-1:0][IC_TAG_W-1:0] tag_o,
    output logic [ IC_WAYS-1:0]               tag_parity_ok_o,

    // DATA
    input  logic                   data_clk_en_i,    // clock enable of the data and parity macros
    input  logic [    IC_WAYS-1:0] data_en_i,
    input  logic                   data_we_i,
    input  logic [ DATA_ROW_W-1:0] data_row_i,
    input  logic [WINDOW_BITS-1:0] data_wdata_i,
    output logic [WINDOW_BITS-1:0] data_o,
    output logic                   data_parity_ok_o
);

  localparam int unsigned TAG_WORD_W = IC_TAG_W + 1;  // tag and its parity bit
  localparam int unsigned DATA_PARITY_W = WINDOW_BYTES;  // one bit per byte
  localparam int unsigned DATA_WORD_W = WINDOW_BITS + DATA_PARITY_W;
  localparam int unsigned DATA_ROWS = 2 * IC_SETS;

  function automatic logic [DATA_PARITY_W-1:0] byte_parity(logic [WINDOW_BITS-1:0] bytes);
    logic [DATA_PARITY_W-1:0] parity;
    for (int i = 0; i < DATA_PARITY_W; i++) begin
      parity[i] = ^bytes[8*i+:8];
    end
    return parity;
  endfunction

  // WRITE WORDS
  logic [ TAG_WORD_W-1:0] tag_write_word;
  logic [DATA_WORD_W-1:0] data_write_word;

  assign tag_write_word  = {^tag_wdata_i, tag_wdata_i};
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
  logic [IC_WAYS-1:0][ TAG_WORD_W-1:0] tag_read_word;
  logic [IC_WAYS-1:0][DATA_WORD_W-1:0] data_read_word;

  for (genvar way = 0; way < IC_WAYS; way++) begin : g_way
    tk_ram_1p #(
        .DEPTH(IC_SETS),
        .WIDTH(TAG_WORD_W)
    ) u_tag (
        .clk_i  (clk_i),
        .en_i   (tag_en_i[way]),
        .we_i   (tag_we_i),
        .addr_i (tag_set_i),
        .wdata_i(tag_write_word),
        .rdata_o(tag_read_word[way])
    );

    tk_ram_1p #(
        .DEPTH(DATA_ROWS),
        .WIDTH(DATA_WORD_W)
    ) u_data (
        .clk_i  (data_clk),
        .en_i   (data_en_i[way]),
        .we_i   (data_we_i),
        .addr_i (data_row_i),
        .wdata_i(data_write_word),
        .rdata_o(data_read_word[way])
    );

    assign tag_o[way] = tag_read_word[way][IC_TAG_W-1:0];
    assign tag_parity_ok_o[way] = !(^tag_read_word[way]);
  end

  // DATA WAY SELECT
  // Only one data RAM is read per cycle, so its word is picked by the way of
  // the last read.
  logic [IC_WAYS-1:0] data_read_q;
  logic [DATA_WORD_W-1:0] data_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_read_q <= '0;
    end else begin
      data_read_q <= data_we_i ? '0 : data_en_i;
    end
  end

  always_comb begin
    data_word = '0;
    for (int way = 0; way < IC_WAYS; way++) begin
      data_word |= data_read_q[way] ? data_read_word[way] : '0;
    end
  end

  assign data_o = data_word[WINDOW_BITS-1:0];
  assign data_parity_ok_o = byte_parity(data_o) == data_word[DATA_WORD_W-1:WINDOW_BITS];

  // ASSERTIONS
  `TK_ASSERT(one_data_read, $onehot0(data_en_i))
  `TK_ASSERT(tag_write_one_way, tag_we_i |-> $onehot(tag_en_i))
  `TK_ASSERT(data_access_clocked, |data_en_i |-> data_clk_en_i)

endmodule
