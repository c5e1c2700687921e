// Instruction cache fence.i sequence: flash clear, resync, done.
`include "tk_assert.svh"

module tk_icache_fence (
    input logic clk_i,
    // The ready is gated by the reset, and the assertions sample it too.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic fencei_valid_i,
    output logic fencei_ready_o,
    output logic fencei_done_o,
    output logic resync_req_o,
    input logic resync_valid_i,
    output logic flash_o  // valid bits clear and the open miss is poisoned
);

  // The flash clear sends no eviction notice, because a notice names one set.
  // The micro-op cache clears itself on the same fence.i.
  typedef enum logic [1:0] {
    FENCE_IDLE,
    FENCE_FLASH,
    FENCE_RESYNC,  // resync requested
    FENCE_DONE
  } fence_state_e;

  fence_state_e fence_q;
  fence_state_e fence_d;

  always_comb begin
    fence_d = fence_q;
    case (fence_q)
      FENCE_IDLE: begin
        if (fencei_valid_i && fencei_ready_o) begin
          fence_d = FENCE_FLASH;
        end
      end
      FENCE_FLASH, FENCE_RESYNC: begin
        fence_d = resync_valid_i ? FENCE_DONE : FENCE_RESYNC;
      end
      FENCE_DONE: fence_d = FENCE_IDLE;
      default: fence_d = FENCE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= FENCE_IDLE;
    end else begin
      fence_q <= fence_d;
    end
  end

  assign fencei_ready_o = rst_ni && fence_q == FENCE_IDLE;
  assign flash_o = fence_q == FENCE_FLASH;
  assign resync_req_o = fence_q == FENCE_FLASH || fence_q == FENCE_RESYNC;
  assign fencei_done_o = fence_q == FENCE_DONE;

  // ASSERTIONS
  `TK_ASSERT_HOLD(fencei_held, fencei_valid_i, fencei_ready_o)
  `TK_ASSERT_HOLD(resync_request_held, resync_req_o, resync_valid_i)

endmodule
