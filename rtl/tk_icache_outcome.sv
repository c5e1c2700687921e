// I2 outcome of the instruction cache: hit, replay or miss per block, eviction notices and the redo queue.
`include "tk_assert.svh"

module tk_icache_outcome
  import tk_pkg::*;
#(
    localparam int unsigned LANES = FETCH_WIDTH,
    localparam int unsigned BANKS = 2,
    localparam int unsigned REDO_COUNT_W = $clog2(2 * FETCH_WIDTH + 1)
) (
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // I1
    input logic                             i1_go_i,
    input logic   [LANES-1:0]               i1_valid_i,
    input logic                             i1_pass_i,
    input fetch_t [LANES-1:0]               i1_fetch_i,
    input logic   [LANES-1:0]               i1_wait_i,
    input logic   [LANES-1:0]               i1_way_valid_i,
    input logic   [LANES-1:0][IC_WAY_W-1:0] i1_way_i,

    // ARRAYS AND STATE
    input logic [BANKS-1:0][ IC_WAYS-1:0][IC_TAG_W-1:0] tag_rdata_i,
    input logic [BANKS-1:0][ IC_WAYS-1:0]               tag_parity_ok_i,
    input logic [BANKS-1:0]                             data_parity_ok_i,
    input logic [LANES-1:0][ IC_WAYS-1:0]               lookup_valid_i,
    input logic [LANES-1:0][IC_WAY_W-1:0]               lookup_lru_way_i,

    // I2
    output logic   [LANES-1:0]               i2_valid_o,
    output fetch_t [LANES-1:0]               i2_fetch_o,
    output logic   [LANES-1:0][IC_WAY_W-1:0] i2_way_o,
    output logic   [LANES-1:0][IC_SET_W-1:0] i2_set_o,
    output logic   [LANES-1:0]               deliver_hit_o,
    output logic                             deliver_pass_o,

    // ACTING BLOCK
    input  logic                  miss_busy_i,
    output logic                  miss_start_o,
    output logic                  miss_start_second_o,  // the younger block rides on the fill
    output logic   [IC_WAY_W-1:0] miss_start_victim_o,
    output fetch_t                act_fetch_o,
    output logic                  act_tag_parity_o,
    output logic   [IC_SET_W-1:0] act_set_o,
    output logic                  do_replay_o,
    output logic   [IC_WAY_W-1:0] act_replay_way_o,

    // SNOOP
    input logic                    snoop_evict_valid_i,
    input logic     [ IC_WAYS-1:0] snoop_evict_ways_i,
    input logic     [IC_SET_W-1:0] snoop_set_i,
    input pa_line_t                snoop_line_i,
    input logic                    snoop_hit_i,
    input logic                    snoop_parity_error_i,
    input logic     [IC_WAY_W-1:0] snoop_error_way_i,

    // NOTICES AND STATUS
    output logic                    evict_valid_o,
    output logic     [IC_SET_W-1:0] evict_set_o,
    output logic     [ IC_WAYS-1:0] evict_ways_o,
    output logic                    parity_error_o,
    output logic                    snoop_hit_o,
    output errinfo_t                errinfo_o,

    // REDO QUEUE HEAD
    input  logic                      redo_go_i,
    input  logic                      forward_fault_i,
    output logic                      redo_valid_o,
    output fetch_t                    redo_fetch_o,
    output logic                      redo_wait_o,
    output logic                      redo_way_valid_o,
    output logic   [    IC_WAY_W-1:0] redo_way_o,
    output logic   [REDO_COUNT_W-1:0] redo_count_o
);

  localparam int unsigned PUSH = 2 * LANES;

  // PA WINDOW FIELDS
  localparam int unsigned SET_LSB = 1;  // bit 0 is the half line
  localparam int unsigned TAG_LSB = SET_LSB + IC_SET_W;

  function automatic logic [IC_WAYS-1:0] way_onehot(logic [IC_WAY_W-1:0] way);
    return IC_WAYS'(1'b1) << way;
  endfunction

  // PIPELINE STATE
  logic redo_wait;
  logic redo_way_valid;
  logic miss_start;
  logic miss_start_second;
  logic [IC_WAY_W-1:0] miss_start_victim;

  logic [LANES-1:0] i2_valid_q;
  logic i2_pass_q;  // translation fault, no array access
  logic [LANES-1:0][IC_WAY_W-1:0] i2_way_q;
  fetch_t [LANES-1:0] i2_fetch_q;
  logic [LANES-1:0] i2_wait_q;
  logic [LANES-1:0] i2_way_valid_q;

  // I2 LOOKUP
  // Each block of a pair has its own outcome. The oldest block that fails
  // acts, and every block behind it goes back to the redo queue: a pair
  // whose older block fails is read again whole, and a pair whose younger
  // block alone fails delivers the older one.
  logic [LANES-1:0][IC_SET_W-1:0] i2_set;
  pa_line_t [LANES-1:0] i2_line;
  logic [LANES-1:0] i2_lookup;
  // The parity of a missing line's tag is taken from the I2 registers and
  // kept by the miss unit, so the tag write needs no parity tree of its own.
  logic [LANES-1:0] i2_tag_parity;
  logic [LANES-1:0] lane_ok;
  logic [LANES-1:0] lane_replay;
  logic [LANES-1:0][IC_WAY_W-1:0] lane_replay_way;
  logic [LANES-1:0][IC_WAYS-1:0] lane_error_ways;
  logic [LANES-1:0][IC_WAYS-1:0] lane_tag_error_ways;
  logic i2_live;
  logic i2_same_line;

  assign i2_live = i2_valid_q[0] && !flush_i;
  assign i2_same_line = i2_line[0] == i2_line[1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lookup
    logic tag_bank;
    logic data_bank;

    assign i2_set[lane] = i2_fetch_q[lane].pa_window[TAG_LSB-1:SET_LSB];
    assign i2_line[lane] = i2_fetch_q[lane].pa_window[PA_WINDOW_W-1:SET_LSB];
    assign i2_lookup[lane] = i2_valid_q[lane] && !i2_pass_q;
    assign i2_tag_parity[lane] = ^i2_fetch_q[lane].pa_window[PA_WINDOW_W-1:TAG_LSB];
    assign tag_bank = i2_set[lane][0];
    assign data_bank = i2_fetch_q[lane].pa_window[0];

    tk_icache_lookup u_lookup (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .lookup_i        (i2_lookup[lane]),
        .tag_i           (i2_fetch_q[lane].pa_window[PA_WINDOW_W-1:TAG_LSB]),
        .way_i           (i2_way_q[lane]),
        .valid_i         (lookup_valid_i[lane]),
        .tag_rdata_i     (tag_rdata_i[tag_bank]),
        .tag_parity_ok_i (tag_parity_ok_i[tag_bank]),
        .data_parity_ok_i(data_parity_ok_i[data_bank]),
        .ok_o            (lane_ok[lane]),
        .replay_o        (lane_replay[lane]),
        .replay_way_o    (lane_replay_way[lane]),
        .error_ways_o    (lane_error_ways[lane]),
        .tag_error_ways_o(lane_tag_error_ways[lane])
    );
  end

  // Acting block
  logic act;
  logic act_lane;
  logic [IC_SET_W-1:0] act_set;
  fetch_t act_fetch;
  logic [IC_WAY_W-1:0] act_way;
  logic [IC_WAYS-1:0] act_valid;
  logic [IC_WAY_W-1:0] act_lru_way;
  logic [IC_WAYS-1:0] act_error_ways;
  logic [IC_WAYS-1:0] act_tag_error_ways;
  logic act_replay;
  logic [IC_WAY_W-1:0] act_replay_way;
  logic [LANES-1:0] deliver_hit;
  logic deliver_pass;
  logic do_replay;
  logic do_miss;
  logic miss_wait;
  logic i2_redo;

  assign act_lane = i2_lookup[0] && lane_ok[0];
  assign act = i2_live && i2_lookup[act_lane] && !lane_ok[act_lane];
  assign act_set = i2_set[act_lane];
  assign act_fetch = i2_fetch_q[act_lane];
  assign act_way = i2_way_q[act_lane];
  assign act_valid = lookup_valid_i[act_lane];
  assign act_lru_way = lookup_lru_way_i[act_lane];
  assign act_error_ways = lane_error_ways[act_lane];
  assign act_tag_error_ways = lane_tag_error_ways[act_lane];
  assign act_replay = lane_replay[act_lane];
  assign act_replay_way = lane_replay_way[act_lane];

  assign deliver_hit[0] = i2_live && i2_lookup[0] && lane_ok[0];
  assign deliver_hit[1] = deliver_hit[0] && i2_lookup[1] && lane_ok[1];
  assign deliver_pass = i2_live && i2_pass_q;
  assign do_replay = act && act_replay;
  assign do_miss = act && !act_replay;
  assign miss_start = do_miss && !miss_busy_i;
  assign miss_wait = do_miss && miss_busy_i;
  assign i2_redo = act;

  // The younger block of a pair in the missing line rides on the fill.
  assign miss_start_second = miss_start && !act_lane && i2_valid_q[1] && i2_same_line;

  // VICTIM
  logic [IC_WAYS-1:0] free_ways;
  logic victim_valid;

  assign free_ways = ~(act_valid & ~act_error_ways);
  assign miss_start_victim = |free_ways ? ic_lowest_way(free_ways) : act_lru_way;
  assign victim_valid = !free_ways[miss_start_victim];

  // EVICTION NOTICES
  // Parity failures and the victim of a new miss come from the acting block
  // at I2, snoop hits from the snoop compare. A snoop's tag read holds off
  // I1 for a cycle, so the two never meet. The valid bits clear in the
  // notice cycle. The set is loaded every cycle and read only with the valid
  // bit, so it waits on the acting lane but not on the late eviction ways.
  logic [IC_WAYS-1:0] victim_evict;
  logic [IC_WAYS-1:0] i2_evict_ways;
  logic i2_parity_error;
  logic evict_valid_q;
  logic [IC_SET_W-1:0] evict_set_q;
  logic [IC_WAYS-1:0] evict_ways_q;
  logic parity_error_q;
  logic snoop_hit_q;
  errinfo_t errinfo_q;

  assign i2_parity_error = act && |act_error_ways;
  assign victim_evict = (miss_start && victim_valid) ? way_onehot(miss_start_victim) : '0;
  assign i2_evict_ways = (act ? act_error_ways : '0) | victim_evict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q <= 1'b0;
      evict_set_q <= '0;
      evict_ways_q <= '0;
      parity_error_q <= 1'b0;
      snoop_hit_q <= 1'b0;
      errinfo_q <= '0;
    end else begin
      evict_valid_q <= |i2_evict_ways || snoop_evict_valid_i;
      evict_set_q   <= snoop_evict_valid_i ? snoop_set_i : act_set;
      if (|i2_evict_ways) begin
        evict_ways_q <= i2_evict_ways;
      end else if (snoop_evict_valid_i) begin
        evict_ways_q <= snoop_evict_ways_i;
      end
      parity_error_q <= i2_parity_error || snoop_parity_error_i;
      snoop_hit_q <= snoop_hit_i;
      if (i2_parity_error) begin
        errinfo_q.valid <= 1'b1;
        errinfo_q.data  <= !(|act_tag_error_ways);
        errinfo_q.way   <= |act_tag_error_ways ? ic_lowest_way(act_tag_error_ways) : act_way;
        errinfo_q.line  <= i2_line[act_lane];
      end else if (snoop_parity_error_i) begin
        errinfo_q.valid <= 1'b1;
        errinfo_q.data  <= 1'b0;
        errinfo_q.way   <= snoop_error_way_i;
        errinfo_q.line  <= snoop_line_i;
      end
    end
  end

  assign evict_valid_o = evict_valid_q;
  assign evict_set_o = evict_set_q;
  assign evict_ways_o = evict_ways_q;
  assign parity_error_o = parity_error_q;
  assign snoop_hit_o = snoop_hit_q;
  assign errinfo_o = errinfo_q;

  // REDO QUEUE
  // A replay or miss at I2 pushes the acting block, and the blocks behind it
  // at I2 and I1, ahead of the queued ones, so blocks still leave in order.
  // The acting block keeps its replay way or its wait for the miss unit.
  // push_valid is worked out whether or not a block acts, and i2_redo
  // decides late whether it is used.
  logic [PUSH-1:0] push_valid;
  fetch_t [PUSH-1:0] push_fetch;
  logic [PUSH-1:0] push_wait;
  logic [PUSH-1:0] push_way_valid;
  logic [PUSH-1:0][IC_WAY_W-1:0] push_way;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      push_fetch[lane] = i2_fetch_q[lane];
      push_wait[lane] = i2_wait_q[lane];
      push_way_valid[lane] = i2_way_valid_q[lane];
      push_way[lane] = i2_way_q[lane];
      push_fetch[LANES+lane] = i1_fetch_i[lane];
      push_wait[LANES+lane] = i1_wait_i[lane];
      push_way_valid[LANES+lane] = i1_way_valid_i[lane];
      push_way[LANES+lane] = i1_way_i[lane];
    end
    push_valid = '0;
    if (act_lane) begin
      push_valid[1] = !miss_start;
    end else begin
      push_valid[0] = !miss_start;
      push_valid[1] = i2_valid_q[1] && !miss_start_second;
    end
    push_valid[LANES+:LANES] = i1_valid_i;
    push_wait[{1'b0, act_lane}] = miss_wait;
    push_way_valid[{1'b0, act_lane}] = do_replay;
    push_way[{1'b0, act_lane}] = act_replay_way;
  end

  tk_icache_redo u_redo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .clear_i         (forward_fault_i),
      .head_valid_o    (redo_valid_o),
      .head_fetch_o    (redo_fetch_o),
      .head_wait_o     (redo_wait),
      .head_way_valid_o(redo_way_valid),
      .head_way_o      (redo_way_o),
      .pop_i           (redo_go_i),
      .push_i          (i2_redo),
      .push_valid_i    (push_valid),
      .push_fetch_i    (push_fetch),
      .push_wait_i     (push_wait),
      .push_way_valid_i(push_way_valid),
      .push_way_i      (push_way),
      .count_o         (redo_count_o)
  );

  // I2 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i2_valid_q <= '0;
      i2_pass_q  <= 1'b0;
    end else begin
      i2_valid_q <= (flush_i || i2_redo) ? '0 : i1_valid_i;
      i2_pass_q  <= i1_pass_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (i1_go_i) begin
      i2_fetch_q <= i1_fetch_i;
      i2_way_q <= i1_way_i;
      i2_wait_q <= i1_wait_i;
      i2_way_valid_q <= i1_way_valid_i;
    end
  end

  // OUTPUTS
  assign i2_valid_o = i2_valid_q;
  assign i2_fetch_o = i2_fetch_q;
  assign i2_way_o = i2_way_q;
  assign i2_set_o = i2_set;
  assign deliver_hit_o = deliver_hit;
  assign deliver_pass_o = deliver_pass;
  assign miss_start_o = miss_start;
  assign miss_start_second_o = miss_start_second;
  assign miss_start_victim_o = miss_start_victim;
  assign act_fetch_o = act_fetch;
  assign act_tag_parity_o = i2_tag_parity[act_lane];
  assign act_set_o = act_set;
  assign do_replay_o = do_replay;
  assign act_replay_way_o = act_replay_way;
  assign redo_wait_o = redo_wait;
  assign redo_way_valid_o = redo_way_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  `TK_ASSERT(one_notice_source, !(|i2_evict_ways && snoop_evict_valid_i))
  `TK_ASSERT(replay_not_redone, !(redo_go_i && (redo_wait || redo_way_valid) && i2_redo))
  `TK_ASSERT(younger_behind_older, i2_valid_q[1] |-> i2_valid_q[0])
  `TK_COVER(pair_older_delivered_alone, deliver_hit[0] && i2_valid_q[1] && !deliver_hit[1])
`endif

endmodule
