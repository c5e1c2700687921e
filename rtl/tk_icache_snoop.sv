// Instruction cache snoop unit: tag read, invalidation, FTQ check and ack.
`include "tk_assert.svh"

module tk_icache_snoop
  import tk_pkg::*;
(
    input logic clk_i,
    // The reset gates the snoop ready, and the assertions sample it too.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // L2 SNOOP
    input  logic     l2_snoop_valid_i,
    output logic     l2_snoop_ready_o,
    input  pa_line_t l2_snoop_line_i,
    output logic     l2_snoop_ack_valid_o,
    input  logic     l2_snoop_ack_ready_i,

    // TAG READ SLOT
    output logic     slot_request_o,
    output logic     slot_urgent_o,
    input  logic     slot_grant_i,
    output pa_line_t line_o,

    // MISS POISON
    input logic                poison_i,
    input logic [IC_WAY_W-1:0] miss_victim_i,

    // TAG COMPARE
    input  logic [ IC_WAYS-1:0][IC_TAG_W-1:0] tag_i,
    input  logic [ IC_WAYS-1:0]               tag_parity_ok_i,
    input  logic [ IC_WAYS-1:0]               valid_i,
    output logic                              evict_valid_o,
    output logic [ IC_WAYS-1:0]               evict_ways_o,
    output logic                              hit_o,
    output logic                              parity_error_o,
    output logic [IC_WAY_W-1:0]               error_way_o,

    // FTQ CHECK
    output logic     snoop_check_valid_o,
    output pa_line_t snoop_check_line_o,
    input  logic     snoop_check_hit_i
);

  // The tag read waits at most this many cycles for a slot, then takes the
  // next one ahead of fetches and fill tag writes.
  localparam int unsigned WAIT_MAX = 3;
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 1);

  typedef enum logic [2:0] {
    SNOOP_IDLE,
    SNOOP_WAIT,     // waiting for a tag read slot
    SNOOP_COMPARE,  // tags out of the RAMs
    SNOOP_NOTICE,   // eviction notices and the FTQ check go out together
    SNOOP_ANSWER,   // FTQ answers and resyncs on a hit
    SNOOP_ACK
  } snoop_state_e;

  snoop_state_e state_q;
  snoop_state_e state_d;
  pa_line_t line_q;
  logic [WAIT_W-1:0] wait_q;
  logic poisoned_q;

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    case (state_q)
      SNOOP_IDLE: begin
        if (l2_snoop_valid_i && l2_snoop_ready_o) begin
          state_d = SNOOP_WAIT;
        end
      end
      SNOOP_WAIT: begin
        if (slot_grant_i) begin
          state_d = SNOOP_COMPARE;
        end
      end
      SNOOP_COMPARE: state_d = SNOOP_NOTICE;
      SNOOP_NOTICE: state_d = SNOOP_ANSWER;
      SNOOP_ANSWER: state_d = SNOOP_ACK;
      SNOOP_ACK: begin
        if (l2_snoop_ack_ready_i) begin
          state_d = SNOOP_IDLE;
        end
      end
      default: state_d = SNOOP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SNOOP_IDLE;
      wait_q <= '0;
      poisoned_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == SNOOP_IDLE) begin
        wait_q <= '0;
      end else if (state_q == SNOOP_WAIT && !slot_urgent_o) begin
        wait_q <= wait_q + 1'b1;
      end
      if (state_q == SNOOP_WAIT) begin
        poisoned_q <= slot_grant_i && poison_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (l2_snoop_valid_i && l2_snoop_ready_o) begin
      line_q <= l2_snoop_line_i;
    end
  end

  assign l2_snoop_ready_o = rst_ni && state_q == SNOOP_IDLE;
  assign l2_snoop_ack_valid_o = state_q == SNOOP_ACK;
  assign slot_request_o = state_q == SNOOP_WAIT;
  assign slot_urgent_o = slot_request_o && wait_q == WAIT_W'(WAIT_MAX);
  assign line_o = line_q;

  // TAG COMPARE
  // Every valid way whose tag fails parity may have held the line, so it is
  // invalidated as well. A poisoned miss has already taken its victim way,
  // which gets a notice too in case its window was forwarded.
  logic compare;
  logic [IC_TAG_W-1:0] snoop_tag;
  logic [IC_WAYS-1:0] hit_ways;
  logic [IC_WAYS-1:0] error_ways;
  logic [IC_WAYS-1:0] victim_way;

  assign compare   = state_q == SNOOP_COMPARE;
  assign snoop_tag = line_q[PA_LINE_W-1:IC_SET_W];

  always_comb begin
    error_way_o = '0;
    for (int way = IC_WAYS - 1; way >= 0; way--) begin
      hit_ways[way]   = valid_i[way] && tag_parity_ok_i[way] && tag_i[way] == snoop_tag;
      error_ways[way] = valid_i[way] && !tag_parity_ok_i[way];
      victim_way[way] = poisoned_q && miss_victim_i == IC_WAY_W'(way);
      if (error_ways[way]) begin
        error_way_o = IC_WAY_W'(unsigned'(way));
      end
    end
  end

  assign evict_ways_o = hit_ways | error_ways | victim_way;
  assign evict_valid_o = compare && |evict_ways_o;
  assign hit_o = compare && |(hit_ways | error_ways);
  assign parity_error_o = compare && |error_ways;

  // FTQ CHECK
  // The check waits for the notice cycle, so every block issued after it
  // finds the line gone from both caches.
  assign snoop_check_valid_o = state_q == SNOOP_NOTICE;
  assign snoop_check_line_o = line_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic checked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
    end else if (state_q == SNOOP_IDLE) begin
      checked_q <= 1'b0;
    end else if (state_q == SNOOP_ANSWER) begin
      checked_q <= 1'b1;
    end
  end

  `TK_ASSERT(ack_after_check, l2_snoop_ack_valid_o |-> checked_q)
  `TK_ASSERT(urgent_granted, slot_urgent_o |-> slot_grant_i)
  `TK_ASSERT(grant_requested, slot_grant_i |-> slot_request_o)
  `TK_ASSERT(check_hit_resyncs, (state_q == SNOOP_ANSWER && snoop_check_hit_i) |-> flush_i)
  `TK_ASSERT(one_hit_way, $onehot0(hit_ways) || !compare)
  `TK_ASSERT_HOLD(ack_held, l2_snoop_ack_valid_o, l2_snoop_ack_ready_i)
  `TK_ASSERT_HOLD(snoop_held, l2_snoop_valid_i, l2_snoop_ready_o)
  `TK_ASSERT_STABLE(snoop_stable, l2_snoop_valid_i, l2_snoop_ready_o, l2_snoop_line_i)
`endif

endmodule
