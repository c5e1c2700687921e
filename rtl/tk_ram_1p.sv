// Single-port RAM wrapper with a registered read port.
module tk_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // MACRO SHAPE
  // Depths in multiples of 256 use 256x256 macros with 256x32 ones beside
  // them, 128-row arrays use 128x64 and 64-row arrays 64x256. Each is the
  // smallest tiling in area for its depth. Other depths are padded to a
  // multiple of 64 rows, whose extra rows are never addressed.
  localparam int unsigned MACRO_DEPTH = (DEPTH % 256 == 0) ? 256 : (DEPTH % 128 == 0) ? 128 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned WIDE_W = (MACRO_DEPTH == 128) ? 64 : 256;
  localparam int unsigned NARROW_W = 32;
  localparam int unsigned NARROW_MAX = 7;  // seven 256x32 are smaller than one 256x256
  localparam int unsigned REMAINDER_W = WIDTH % WIDE_W;
  localparam bit USE_NARROW = (MACRO_DEPTH == 256) && (REMAINDER_W != 0) &&
      (REMAINDER_W <= NARROW_MAX * NARROW_W);
  localparam int unsigned WIDE_COLS = WIDTH / WIDE_W +
      (((REMAINDER_W != 0) && !USE_NARROW) ? 1 : 0);
  localparam int unsigned NARROW_COLS = USE_NARROW ? (REMAINDER_W + NARROW_W - 1) / NARROW_W : 0;
  localparam int unsigned TILED_W = WIDE_COLS * WIDE_W + NARROW_COLS * NARROW_W;
  localparam int unsigned ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

`ifndef SYNTHESIS
  import "DPI-C" function int tk_ram_upset(
    input string name,
    input int    row,
    input int    width
  );
`endif

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

`ifndef SYNTHESIS
    string name;
    initial name = $sformatf("%m");
`endif

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else if (en_i) begin
`ifndef SYNTHESIS
        // The testbench may flip one bit of the row for good before the read.
        automatic int upset = tk_ram_upset(name, int'(addr_i), int'(WIDTH));
        automatic logic [WIDTH-1:0] flip = '0;
        if (upset >= 0 && upset < int'(WIDTH)) begin
          flip[upset] = 1'b1;
          mem_q[addr_i] <= mem_q[addr_i] ^ flip;
        end
        rdata_q <= mem_q[addr_i] ^ flip;
`else
        rdata_q <= mem_q[addr_i];
`endif
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // MACRO TILES
    logic [TILED_W-1:0] wdata_tiled;
    logic [ROW_TILES-1:0][TILED_W-1:0] rdata_tiles;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_SEL_W-1:0] row_sel;

    assign wdata_tiled = TILED_W'(wdata_i);
    assign macro_addr  = MACRO_ADDR_W'(addr_i);

    if (ROW_TILES > 1) begin : g_row_sel
      assign row_sel = ROW_SEL_W'(addr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      logic row_en;
      assign row_en = en_i && (row_sel == ROW_SEL_W'(row));

      for (genvar col = 0; col < WIDE_COLS; col++) begin : g_wide
        localparam int unsigned LSB = col * WIDE_W;
        if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_tiled[LSB+:WIDE_W]),
              .rd_out (rdata_tiles[row][LSB+:WIDE_W])
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_tiled[LSB+:WIDE_W]),
              .rd_out (rdata_tiles[row][LSB+:WIDE_W])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_tiled[LSB+:WIDE_W]),
              .rd_out (rdata_tiles[row][LSB+:WIDE_W])
          );
        end
      end

      for (genvar col = 0; col < NARROW_COLS; col++) begin : g_narrow
        localparam int unsigned LSB = WIDE_COLS * WIDE_W + col * NARROW_W;
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (row_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_tiled[LSB+:NARROW_W]),
            .rd_out (rdata_tiles[row][LSB+:NARROW_W])
        );
      end
    end

    // READ ROW SELECT
    // The macros register their own output, so only the row tile of the last
    // read needs a flop here.
    logic [TILED_W-1:0] read_tile;

    if (ROW_TILES > 1) begin : g_read_rows
      logic [ROW_SEL_W-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          read_row_q <= row_sel;
        end
      end

      assign read_tile = rdata_tiles[read_row_q];
    end else begin : g_read_one
      assign read_tile = rdata_tiles[0];
    end

    if (TILED_W > WIDTH) begin : g_pad
      // Padding columns of the last tile are written with zeros and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      (* unused *) logic [TILED_W-WIDTH-1:0] unused_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_pad = read_tile[TILED_W-1:WIDTH];
    end

    assign rdata_o = read_tile[WIDTH-1:0];

  end

  // ASSERTIONS
  // The wrapper has no reset, and its callers hold the enable low in reset,
  // so the checks run from the first edge of the clock it is given.
  `include "tk_assert.svh"

`ifndef SYNTHESIS
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  `TK_ASSERT_KNOWN(enable_known_a, en_i, clk_i, 1'b1)
  `TK_ASSERT(access_known_a, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    `TK_ASSERT(row_in_range_a, en_i |-> {1'b0, addr_i} < (ADDR_W + 1)'(DEPTH), clk_i, 1'b1)
  end

  `TK_COVER(read_c, en_i && !we_i, clk_i, 1'b1)
  `TK_COVER(write_c, en_i && we_i, clk_i, 1'b1)
`endif

endmodule
