// Translation part of the FTQ: page reuse at enqueue, the lookup list and the ITLB port.
`include "tk_assert.svh"

module tk_ftq_xlate
  import tk_pkg::*;
#(
    parameter  int unsigned ENTRIES = FTQ_DEPTH,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    // The assertions sample the reset through disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // ENQUEUE
    input logic [PRED_WIDTH-1:0] enq_valid_i,
    input logic [PRED_WIDTH-1:0] enq_reuse_i,  // same page as the block before
    input logic [PRED_WIDTH-1:0][INDEX_W-1:0] enq_index_i,
    output logic [PRED_WIDTH-1:0] enq_translated_o,
    output logic [PRED_WIDTH-1:0][INDEX_W-1:0] enq_group_o,  // block whose lookup is used
    output ftq_xlate_t [PRED_WIDTH-1:0] enq_xlate_o,

    // RING
    input vpn_t [ENTRIES-1:0] ring_vpn_i,

    // RESPONSE TO THE RING
    output logic                     resp_live_o,
    output logic       [INDEX_W-1:0] resp_leader_o,
    output ftq_xlate_t               resp_xlate_o,

    // ITLB
    input  asid_t  context_asid_i,
    input  logic   context_xlate_i,
    output logic   itlb_req_valid_o,
    input  logic   itlb_req_ready_i,
    output vpn_t   itlb_req_vpn_o,
    output asid_t  itlb_req_asid_o,
    output logic   itlb_req_xlate_o,
    input  logic   itlb_resp_valid_i,
    input  ppn_t   itlb_resp_ppn_i,
    input  fault_e itlb_resp_fault_i
);

  localparam int unsigned LOOKUP_PTR_W = INDEX_W + 1;
  localparam int unsigned XLATE_COUNT_W = $clog2(ITLB_OUTSTANDING + 1);
  localparam logic [XLATE_COUNT_W-1:0] OUTSTANDING_MAX = XLATE_COUNT_W'(ITLB_OUTSTANDING);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [LOOKUP_PTR_W-1:0] lookup_ptr_t;
  typedef logic [XLATE_COUNT_W-1:0] xlate_count_t;

  // ENQUEUE
  logic [PRED_WIDTH-1:0] enq_valid;
  logic [PRED_WIDTH-1:0] enq_reuse;
  logic [PRED_WIDTH-1:0] enq_leader;
  logic [PRED_WIDTH-1:0] enq_translated;
  index_t [PRED_WIDTH-1:0] enq_group;
  ftq_xlate_t [PRED_WIDTH-1:0] enq_xlate;
  logic enq_last;  // youngest block enqueued this cycle

  // LATEST LOOKUP
  index_t leader_q;
  logic leader_done_q;
  ftq_xlate_t leader_xlate_q;
  logic leader_hit;
  logic leader_done;
  ftq_xlate_t leader_xlate;

  // ITLB REQUESTS AND RESPONSES
  index_t lookup_index_q[ENTRIES];
  lookup_ptr_t lookup_tail_q;
  lookup_ptr_t lookup_req_q;
  lookup_ptr_t lookup_resp_q;
  lookup_ptr_t lookup_second;
  xlate_count_t outstanding_q;
  xlate_count_t outstanding_d;
  xlate_count_t stale_q;  // responses still owed for requests made before a flush
  xlate_count_t stale_d;
  logic req_fire;
  index_t req_index;
  logic resp_live;
  index_t resp_leader;
  ftq_xlate_t resp_xlate;

  assign enq_valid = enq_valid_i;
  assign enq_reuse = enq_reuse_i;
  assign enq_leader = enq_valid & ~enq_reuse;
  assign enq_last = enq_valid[1];

  // Translation taken at enqueue
  // A block that reuses a lookup still in flight joins its group and is written
  // by the response. A response arriving this cycle is forwarded.
  assign leader_hit = resp_live && resp_leader == leader_q;
  assign leader_done = leader_done_q | leader_hit;
  assign leader_xlate = leader_done_q ? leader_xlate_q : resp_xlate;

  always_comb begin
    enq_translated[0] = 1'b0;
    enq_group[0]      = enq_index_i[0];
    enq_xlate[0]      = leader_xlate;
    if (enq_reuse[0]) begin
      enq_translated[0] = leader_done;
      enq_group[0]      = leader_q;
    end

    enq_translated[1] = 1'b0;
    enq_group[1]      = enq_index_i[1];
    enq_xlate[1]      = enq_xlate[0];
    if (enq_reuse[1]) begin
      enq_translated[1] = enq_translated[0];
      enq_group[1]      = enq_group[0];
    end
  end

  assign enq_translated_o = enq_translated;
  assign enq_group_o = enq_group;
  assign enq_xlate_o = enq_xlate;

  // Latest lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leader_done_q <= 1'b0;
    end else if (enq_valid[0]) begin
      leader_done_q <= enq_translated[enq_last];
    end else if (leader_hit) begin
      leader_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_valid[0]) begin
      leader_q       <= enq_group[enq_last];
      leader_xlate_q <= enq_xlate[enq_last];
    end else if (leader_hit) begin
      leader_xlate_q <= resp_xlate;
    end
  end

  // ITLB REQUESTS
  // Each lookup block is queued by ring index. Requests go out in that order,
  // and the in-order responses are matched to the same list.
  assign lookup_second = lookup_tail_q + lookup_ptr_t'(enq_leader[0]);

  always_ff @(posedge clk_i) begin
    if (enq_leader[0]) begin
      lookup_index_q[lookup_tail_q[INDEX_W-1:0]] <= enq_index_i[0];
    end
    if (enq_leader[1]) begin
      lookup_index_q[lookup_second[INDEX_W-1:0]] <= enq_index_i[1];
    end
  end

  assign itlb_req_valid_o = lookup_req_q != lookup_tail_q && outstanding_q < OUTSTANDING_MAX;
  assign req_index = lookup_index_q[lookup_req_q[INDEX_W-1:0]];
  assign itlb_req_vpn_o = ring_vpn_i[req_index];
  assign itlb_req_asid_o = context_asid_i;
  assign itlb_req_xlate_o = context_xlate_i;
  assign req_fire = itlb_req_valid_o & itlb_req_ready_i;

  // ITLB RESPONSES
  // Requests accepted before a flush are still answered, so their responses
  // are counted off and dropped.
  assign resp_live = itlb_resp_valid_i && stale_q == '0;
  assign resp_leader = lookup_index_q[lookup_resp_q[INDEX_W-1:0]];
  assign resp_xlate.ppn = itlb_resp_ppn_i;
  assign resp_xlate.fault = itlb_resp_fault_i;

  assign resp_live_o = resp_live;
  assign resp_leader_o = resp_leader;
  assign resp_xlate_o = resp_xlate;

  assign outstanding_d = outstanding_q + xlate_count_t'(req_fire) -
      xlate_count_t'(itlb_resp_valid_i);

  always_comb begin
    stale_d = stale_q;
    if (flush_i) begin
      stale_d = outstanding_d;
    end else if (itlb_resp_valid_i && stale_q != '0) begin
      stale_d = stale_q - xlate_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_tail_q <= '0;
      lookup_req_q  <= '0;
      lookup_resp_q <= '0;
      outstanding_q <= '0;
      stale_q       <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      stale_q       <= stale_d;
      if (flush_i) begin
        lookup_tail_q <= '0;
        lookup_req_q  <= '0;
        lookup_resp_q <= '0;
      end else begin
        lookup_tail_q <= lookup_second + lookup_ptr_t'(enq_leader[1]);
        lookup_req_q  <= lookup_req_q + lookup_ptr_t'(req_fire);
        lookup_resp_q <= lookup_resp_q + lookup_ptr_t'(resp_live);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [VPN_W+ASID_W:0] itlb_request;

  assign itlb_request = {itlb_req_vpn_o, itlb_req_asid_o, itlb_req_xlate_o};

  `TK_ASSERT(ItlbHold, itlb_req_valid_o && !itlb_req_ready_i && !flush_i |=> itlb_req_valid_o)
  `TK_ASSERT(ItlbStable, itlb_req_valid_o && !itlb_req_ready_i && !flush_i |=> $stable(itlb_request
                                                                                          ))
  `TK_ASSERT(ItlbRespRequested, itlb_resp_valid_i |-> outstanding_q != '0)
  `TK_ASSERT(ItlbRespLookup, resp_live |-> lookup_resp_q != lookup_req_q)
  `TK_ASSERT(ItlbOutstandingBound, outstanding_q <= OUTSTANDING_MAX && stale_q <= outstanding_q)
  `TK_ASSERT_KNOWN(ItlbValidKnown, itlb_req_valid_o)

  `TK_COVER(CoverReuseInFlight, enq_valid[0] && enq_reuse[0] && !leader_done)
  `TK_COVER(CoverStaleResponse, itlb_resp_valid_i && stale_q != '0)
`endif

endmodule
