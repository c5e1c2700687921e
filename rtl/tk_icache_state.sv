// Instruction cache valid bits, pseudo-LRU trees and way predictor in flops.
`include "tk_assert.svh"

module tk_icache_state
  import tk_pkg::*;
(
    input logic clk_i,
    // The assertions also sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // WAY PREDICTION AT I1
    input  logic [FETCH_WIDTH-1:0][IC_SET_W-1:0] predict_set_i,
    output logic [FETCH_WIDTH-1:0][IC_WAY_W-1:0] predict_way_o,

    // LOOKUP AT I2 AND SNOOP COMPARE
    input  logic [FETCH_WIDTH-1:0][IC_SET_W-1:0] lookup_set_i,
    output logic [FETCH_WIDTH-1:0][ IC_WAYS-1:0] lookup_valid_o,
    output logic [FETCH_WIDTH-1:0][IC_WAY_W-1:0] lookup_lru_way_o,
    input  logic [   IC_SET_W-1:0]               snoop_set_i,
    output logic [    IC_WAYS-1:0]               snoop_valid_o,

    // INVALIDATION
    input logic                clear_valid_i,
    input logic [IC_SET_W-1:0] clear_set_i,
    input logic [ IC_WAYS-1:0] clear_ways_i,
    input logic                flash_clear_i,

    // FILL INSTALL
    input logic                install_i,
    input logic [IC_SET_W-1:0] install_set_i,
    input logic [IC_WAY_W-1:0] install_way_i,

    // HIT AND REPLAY UPDATES
    // Hits of both blocks are applied in block order.
    input logic [FETCH_WIDTH-1:0]               touch_i,
    input logic [FETCH_WIDTH-1:0][IC_SET_W-1:0] touch_set_i,
    input logic [FETCH_WIDTH-1:0][IC_WAY_W-1:0] touch_way_i,
    input logic                                 train_i,
    input logic [   IC_SET_W-1:0]               train_set_i,
    input logic [   IC_WAY_W-1:0]               train_way_i
);

  localparam int unsigned PLRU_W = IC_WAYS - 1;

  typedef logic [PLRU_W-1:0] plru_t;

  logic  [IC_SETS-1:0][ IC_WAYS-1:0] valid_q;
  logic  [IC_SETS-1:0][ IC_WAYS-1:0] valid_d;
  plru_t [IC_SETS-1:0]               plru_q;
  plru_t [IC_SETS-1:0]               plru_d;
  logic  [IC_SETS-1:0][IC_WAY_W-1:0] predict_q;
  logic  [IC_SETS-1:0][IC_WAY_W-1:0] predict_d;

  // Tree bit 0 points at the older half, bits 1 and 2 at the older way of
  // ways 0-1 and 2-3.
  function automatic plru_t plru_touch(plru_t tree, logic [IC_WAY_W-1:0] way);
    plru_t next = tree;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  function automatic logic [IC_WAY_W-1:0] plru_victim(plru_t tree);
    return tree[0] ? {1'b1, tree[2]} : {1'b0, tree[1]};
  endfunction

  // LATE TREE AND PREDICTOR UPDATES
  // Hits and replays are known only at the end of I2, so their updates, and
  // the install of the same cycle behind them, are registered and written a
  // cycle later. The reads apply the registered updates on the way out, so
  // every lookup and prediction sees the same state as with a direct write.
  logic [FETCH_WIDTH-1:0] touch_q;
  logic [FETCH_WIDTH-1:0][IC_SET_W-1:0] touch_set_q;
  logic [FETCH_WIDTH-1:0][IC_WAY_W-1:0] touch_way_q;
  logic train_q;
  logic [IC_SET_W-1:0] train_set_q;
  logic [IC_WAY_W-1:0] train_way_q;
  logic install_q;
  logic [IC_SET_W-1:0] install_set_q;
  logic [IC_WAY_W-1:0] install_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_q   <= '0;
      train_q   <= 1'b0;
      install_q <= 1'b0;
    end else begin
      touch_q   <= touch_i;
      train_q   <= train_i;
      install_q <= install_i;
    end
  end

  always_ff @(posedge clk_i) begin
    touch_set_q   <= touch_set_i;
    touch_way_q   <= touch_way_i;
    train_set_q   <= train_set_i;
    train_way_q   <= train_way_i;
    install_set_q <= install_set_i;
    install_way_q <= install_way_i;
  end

  // READ PORTS
  // Clears being applied this cycle are hidden from both compares, so no
  // window or snoop hit can use a way in the cycle its notice goes out.
  logic [IC_WAYS-1:0] snoop_clear;

  for (genvar lane = 0; lane < FETCH_WIDTH; lane++) begin : g_lane
    logic [IC_WAYS-1:0] lookup_clear;
    plru_t lookup_tree;
    logic [IC_WAY_W-1:0] predict_way;

    assign lookup_clear = (clear_valid_i && clear_set_i == lookup_set_i[lane]) ? clear_ways_i : '0;
    assign lookup_valid_o[lane] = flash_clear_i ? '0 : valid_q[lookup_set_i[lane]] & ~lookup_clear;

    always_comb begin
      lookup_tree = plru_q[lookup_set_i[lane]];
      for (int pending = 0; pending < FETCH_WIDTH; pending++) begin
        if (touch_q[pending] && touch_set_q[pending] == lookup_set_i[lane]) begin
          lookup_tree = plru_touch(lookup_tree, touch_way_q[pending]);
        end
      end
      if (install_q && install_set_q == lookup_set_i[lane]) begin
        lookup_tree = plru_touch(lookup_tree, install_way_q);
      end
    end

    always_comb begin
      predict_way = predict_q[predict_set_i[lane]];
      if (train_q && train_set_q == predict_set_i[lane]) begin
        predict_way = train_way_q;
      end
      if (install_q && install_set_q == predict_set_i[lane]) begin
        predict_way = install_way_q;
      end
    end

    assign lookup_lru_way_o[lane] = plru_victim(lookup_tree);
    assign predict_way_o[lane] = predict_way;
  end

  assign snoop_clear   = (clear_valid_i && clear_set_i == snoop_set_i) ? clear_ways_i : '0;
  assign snoop_valid_o = flash_clear_i ? '0 : valid_q[snoop_set_i] & ~snoop_clear;

  // UPDATES
  // The registered updates go in their original order: hits in block order,
  // then the install. Each set is updated from its own bits with a compare
  // per update, so an update never reads its set back through a mux of every
  // set, and a second update of the same set does not wait for the first.
  always_comb begin
    predict_d = predict_q;

    for (int unsigned set = 0; set < IC_SETS; set++) begin
      valid_d[set] = valid_q[set];
      plru_d[set]  = plru_q[set];

      if (clear_valid_i && clear_set_i == IC_SET_W'(set)) begin
        valid_d[set] = valid_d[set] & ~clear_ways_i;
      end
      if (install_i && install_set_i == IC_SET_W'(set)) begin
        valid_d[set][install_way_i] = 1'b1;
      end

      for (int lane = 0; lane < FETCH_WIDTH; lane++) begin
        if (touch_q[lane] && touch_set_q[lane] == IC_SET_W'(set)) begin
          plru_d[set] = plru_touch(plru_d[set], touch_way_q[lane]);
        end
      end
      if (install_q && install_set_q == IC_SET_W'(set)) begin
        plru_d[set] = plru_touch(plru_d[set], install_way_q);
      end
    end

    if (flash_clear_i) begin
      valid_d = '0;
    end

    if (train_q) begin
      predict_d[train_set_q] = train_way_q;
    end
    if (install_q) begin
      predict_d[install_set_q] = install_way_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q <= '0;
      predict_q <= '0;
    end else begin
      valid_q <= valid_d;
      plru_q <= plru_d;
      predict_q <= predict_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [IC_SETS-1:0][IC_WAYS-1:0] unnoticed_clear;

  always_comb begin
    unnoticed_clear = valid_q & ~valid_d;
    if (clear_valid_i) begin
      unnoticed_clear[clear_set_i] = unnoticed_clear[clear_set_i] & ~clear_ways_i;
    end
    if (flash_clear_i) begin
      unnoticed_clear = '0;
    end
  end

  `TK_ASSERT(clear_with_notice, unnoticed_clear == '0)
`endif
  `TK_ASSERT(install_into_invalid_way,
             install_i |-> !valid_q[install_set_i][install_way_i] || flash_clear_i)
  `TK_ASSERT(
      install_not_cleared,
      (install_i && clear_valid_i && clear_set_i == install_set_i) |-> !clear_ways_i[install_way_i])

endmodule
