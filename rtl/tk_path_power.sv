// Legacy path gating, wake timing and forward-progress watchdog.
module tk_path_power
  import tk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,        // redirect or resync
    input logic redirect_i,     // redirect_valid_i; it cancels the watchdog's request
    input logic resync_valid_i, // the FTQ's resync pulse; it takes the watchdog's request

    // CONFIGURATION
    input logic        gate_en_i,
    input logic [ 7:0] sleep_after_i,
    input logic [ 1:0] wake_cycles_i,
    input logic [15:0] wdog_limit_i,
    input logic [15:0] wdog_force_i,

    // U1 EVENTS (combinational from U1 in the cycle it decides)
    input logic stream_hit_i,  // U1 sent a block to the micro-op cache in stream mode
    input logic legacy_send_i,  // U1 sent a block to the legacy path
    input logic legacy_idle_i,   // nothing in the legacy issue queue, icache pipeline, fetch buffer, aligner or decoder
    input logic miss_open_i,  // an icache miss is open, a poisoned one included
    input logic fill_write_i,  // a fill writes the icache data RAMs this cycle
    input logic stream_mode_i,  // the path controller is in stream mode
    input logic uoc_allowed_i,  // UOC_EN set and legacy mode not forced

    // ENABLES
    output logic ic_data_en_o,  // clock enable of the icache data RAMs
    output logic legacy_en_o,   // clock enable of the aligner and decoder
    output logic i1_allow_o,    // the legacy issue queue may start I1 this cycle
    output logic wake_first_o,  // first cycle I1 is allowed again, ahead of a snoop
    output logic gated_o,       // the legacy path is gated this cycle (STATUS and CNT_GATED_CYCLES)
    output logic uoc_data_en_o, // clock enable of the micro-op cache data banks

    // WATCHDOG
    input  logic rename_ready_i,
    input  logic ftq_pending_i,   // the FTQ holds a block not yet delivered
    input  logic delivered_i,     // rename took a micro-op this cycle
    output logic wdog_resync_o,   // resync request, held until resync_valid_i or a redirect
    output logic forced_o,        // legacy mode forced by the watchdog (STATUS)
    output logic wdog_trip_o      // one-cycle pulse per trip
);

  `include "tk_assert.svh"

  localparam int unsigned STREAK_W = $bits(SLEEP_AFTER_DEFAULT);
  localparam int unsigned WAKE_W = $bits(WAKE_CYCLES_DEFAULT);
  localparam int unsigned STALL_W = $bits(WDOG_LIMIT_DEFAULT);
  localparam int unsigned FORCE_W = $bits(WDOG_FORCE_DEFAULT);
  localparam int unsigned WAKE_BOUND = 4;  // cycles from U1 to the first I1 of a woken path

  typedef logic [STREAK_W-1:0] streak_t;
  typedef logic [WAKE_W-1:0] wake_t;
  typedef logic [STALL_W-1:0] stall_t;
  typedef logic [FORCE_W-1:0] force_t;

  typedef enum logic [1:0] {
    POWER_AWAKE  = 2'd0,  // clocks on, I1 allowed
    POWER_ASLEEP = 2'd1,  // clocks off
    POWER_WAKING = 2'd2   // clocks on, RAMs settling, I1 held
  } power_state_e;

  localparam streak_t STREAK_MAX = '1;
  localparam stall_t STALL_MAX = '1;

  // The registered send plus the longest wake must fit the bound.
  if ((1 << WAKE_W) > WAKE_BOUND) begin : gen_wake_check
    $error("tk_path_power: WAKE_CYCLES range exceeds the wake bound");
  end

  // HIT STREAK
  // The streak saturates rather than wrapping, so a hit run longer than its
  // range stays asleep and still wakes on the next legacy send. A flush restarts it, because the blocks at a redirect target are
  // often cold and the first of them would pay the wake delay.
  streak_t streak_q;
  streak_t streak_d;

  always_comb begin
    streak_d = streak_q;
    if (legacy_send_i || flush_i) begin
      streak_d = '0;
    end else if (stream_hit_i && streak_q != STREAK_MAX) begin
      streak_d = streak_q + streak_t'(1);
    end
  end

  // POWER STATE
  // A SLEEP_AFTER of 0 gates the path whenever it is idle with no miss open.
  power_state_e state_q;
  power_state_e state_d;
  wake_t        wake_left_q;  // WAKING cycles still to go after this one
  wake_t        wake_left_d;
  logic         sleep;
  logic         wake;

  assign sleep = (state_q == POWER_AWAKE)
      && gate_en_i
      && (streak_q >= sleep_after_i)
      && legacy_idle_i
      && !legacy_send_i
      && !miss_open_i
      && !fill_write_i
      && !flush_i;

  // Clearing GATE_EN wakes the path through the same settle time as a send.
  assign wake = (state_q == POWER_ASLEEP) && (legacy_send_i || !gate_en_i);

  always_comb begin
    state_d     = state_q;
    wake_left_d = wake_left_q;
    case (state_q)
      POWER_AWAKE: begin
        if (sleep) begin
          state_d = POWER_ASLEEP;
        end
      end
      POWER_ASLEEP: begin
        if (wake && wake_cycles_i == '0) begin
          state_d = POWER_AWAKE;
        end else if (wake) begin
          state_d     = POWER_WAKING;
          wake_left_d = wake_cycles_i - wake_t'(1);
        end
      end
      POWER_WAKING: begin
        if (wake_left_q == '0) begin
          state_d = POWER_AWAKE;
        end else begin
          wake_left_d = wake_left_q - wake_t'(1);
        end
      end
      default: begin
        state_d = POWER_AWAKE;
      end
    endcase
  end

  // ENABLE FLOPS
  // Each enable comes straight from a flop so that U1's late decision never
  // reaches a clock gate in its own cycle. The data RAM and legacy enables
  // are separate flops to sit beside their own gates.
  logic data_en_q;
  logic legacy_en_q;
  logic i1_allow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= POWER_AWAKE;
      wake_left_q <= '0;
      streak_q    <= '0;
      data_en_q   <= 1'b1;
      legacy_en_q <= 1'b1;
      i1_allow_q  <= 1'b1;
    end else begin
      state_q     <= state_d;
      wake_left_q <= wake_left_d;
      streak_q    <= streak_d;
      data_en_q   <= state_d != POWER_ASLEEP;
      legacy_en_q <= state_d != POWER_ASLEEP;
      i1_allow_q  <= state_d == POWER_AWAKE;
    end
  end

  // A fill write comes from the fill beat register, early in the cycle, and a
  // fill must never meet a gated RAM.
  assign ic_data_en_o = data_en_q || fill_write_i;

  // A flush clocks the aligner and decoder even while asleep. They hold no
  // block then, but a flush also clears state that outlives a block (the
  // aligner's carry and its drop after a fault), and a missed flush edge
  // would leave it stale for the next block.
  assign legacy_en_o  = legacy_en_q || flush_i;
  assign i1_allow_o   = i1_allow_q;
  assign gated_o      = !legacy_en_q;

  // MICRO-OP CACHE DATA BANKS
  // The banks run in stream mode and in the cycle after U1 sends a block to
  // the micro-op cache, which is the cycle of that block's first bank read.
  // In legacy mode only the data banks' own queued reads and build writes
  // clock them, so the switch back adds no cycle and needs no settle time.
  // Stream mode ends in the cycle after a legacy send, or after UOC_EN
  // clears or legacy mode is forced, so the flop drops on the same terms to
  // fall together with the mode.
  logic uoc_data_en_q;
  logic uoc_data_en_d;

  assign uoc_data_en_d = !gate_en_i || stream_hit_i ||
      (stream_mode_i && !legacy_send_i && uoc_allowed_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uoc_data_en_q <= 1'b0;
    end else begin
      uoc_data_en_q <= uoc_data_en_d;
    end
  end

  assign uoc_data_en_o = uoc_data_en_q;

  // FIRST I1 AFTER A WAKE
  logic allow_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allow_last_q <= 1'b1;
    end else begin
      allow_last_q <= i1_allow_q;
    end
  end

  assign wake_first_o = i1_allow_q && !allow_last_q;

  // WATCHDOG
  // A LIMIT of 0 turns the watchdog off. A FORCE of 0 makes a trip resync
  // without forcing legacy mode. Sends made while the resync request waits
  // are flushed by it, so only later sends count against FORCE.
  //
  // A redirect in the trip cycle or while the request waits cancels the
  // request, and the FTQ never sees it in the redirect cycle. The trip stays
  // counted and its forced blocks follow the redirect instead, because the
  // redirect flushes exactly as the resync would have.
  //
  // FORCE counts a registered copy of the send, because the send is U1's
  // late decision. A send in a trip cycle is left out of the copy. The last
  // counted send ends the forced mode in the cycle after it was made, from
  // flops, so that exactly FORCE blocks are forced.
  logic   watch_en;
  logic   force_send_q;
  logic   force_last_q;  // one block left to force
  logic   stalled;
  logic   trip;
  stall_t stall_q;
  stall_t stall_d;
  logic   resync_q;
  logic   resync_d;
  force_t force_left_q;
  force_t force_left_d;
  logic   forced_q;

  assign watch_en = wdog_limit_i != '0;
  assign stalled  = rename_ready_i && ftq_pending_i && !delivered_i;
  assign trip     = watch_en && !resync_q && (stall_q >= wdog_limit_i);

  always_comb begin
    stall_d = stall_q;
    if (delivered_i || trip || resync_q || !watch_en) begin
      stall_d = '0;
    end else if (stalled && stall_q != STALL_MAX) begin
      stall_d = stall_q + stall_t'(1);
    end
  end

  assign resync_d = (trip || (resync_q && !resync_valid_i)) && !redirect_i;

  always_comb begin
    force_left_d = force_left_q;
    if (trip) begin
      force_left_d = wdog_force_i;
    end else if (force_send_q && force_left_q != '0) begin
      force_left_d = force_left_q - force_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q      <= '0;
      resync_q     <= 1'b0;
      force_send_q <= 1'b0;
      force_last_q <= 1'b0;
      force_left_q <= '0;
      forced_q     <= 1'b0;
    end else begin
      stall_q      <= stall_d;
      resync_q     <= resync_d;
      force_send_q <= legacy_send_i && !resync_q && !trip;
      force_last_q <= force_left_d == force_t'(1);
      force_left_q <= force_left_d;
      forced_q     <= force_left_d != '0;
    end
  end

  assign wdog_resync_o = resync_q && !redirect_i;
  assign forced_o      = forced_q && !(force_send_q && force_last_q);
  assign wdog_trip_o   = trip;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Wake bound
  `TK_ASSERT(wake_bound_a, legacy_send_i |-> ##[1:WAKE_BOUND] i1_allow_o)
  `TK_ASSERT(allow_needs_clock_a, i1_allow_o |-> legacy_en_q && data_en_q)
  `TK_ASSERT(awake_allows_a, (state_q == POWER_AWAKE) |-> i1_allow_o)
  `TK_ASSERT(waking_bound_a, (state_q == POWER_WAKING) |-> wake_left_q < wake_t'(WAKE_BOUND - 1))

  // Gating entry and fills
  logic gate_allowed;

  assign gate_allowed = gate_en_i && legacy_idle_i && !miss_open_i && !fill_write_i;

  `TK_ASSERT(gated_without_miss_a, gated_o |-> !miss_open_i)
  `TK_ASSERT(sleep_entry_a, $rose(gated_o) |-> $past(gate_allowed))
  `TK_ASSERT(fill_write_enabled_a, fill_write_i |-> ic_data_en_o)

  // Enables from flops
  `TK_ASSERT(data_enable_only_fill_a, (ic_data_en_o != legacy_en_q) |-> fill_write_i)
  `TK_ASSERT(enable_edge_only_a, $changed(legacy_en_q) |-> $past(sleep || wake))
  `TK_ASSERT(flush_clocks_legacy_a, flush_i |-> legacy_en_o)
  `TK_ASSERT(first_allow_after_wake_a, wake_first_o |-> $past(state_q != POWER_AWAKE))
  `TK_ASSERT(gated_matches_state_a, gated_o == (state_q == POWER_ASLEEP))

  // Micro-op cache data banks
  `TK_ASSERT(uoc_data_after_hit_a, stream_hit_i |=> uoc_data_en_o)
  `TK_ASSERT(uoc_data_in_stream_a, stream_mode_i |-> uoc_data_en_o)
  `TK_ASSERT(uoc_data_ungated_a, !gate_en_i |=> uoc_data_en_o)
  `TK_ASSERT(uoc_data_off_in_legacy_a, $past(gate_en_i && !stream_hit_i)
                                       && gate_en_i && !stream_mode_i |-> !uoc_data_en_o)
  `TK_ASSERT(uoc_data_off_when_disallowed_a, $past(gate_en_i && !uoc_allowed_i) |-> !uoc_data_en_o)

  // Watchdog request and trips
  `TK_ASSERT_HOLD(resync_held_a, resync_q, resync_valid_i || redirect_i)
  `TK_ASSERT(resync_is_flush_a, resync_valid_i |-> flush_i)
  `TK_ASSERT(redirect_is_flush_a, redirect_i |-> flush_i)
  `TK_ASSERT(trip_requests_a, wdog_trip_o && !redirect_i |=> resync_q)
  `TK_ASSERT(redirect_cancels_a, redirect_i |-> !wdog_resync_o ##1 !resync_q)
  `TK_ASSERT(trip_pulse_a, wdog_trip_o |=> !wdog_trip_o)
  `TK_ASSERT(no_trip_when_off_a, (wdog_limit_i == '0) |-> !wdog_trip_o)
  `TK_ASSERT(forced_matches_count_a, forced_q == (force_left_q != '0))
  `TK_ASSERT(force_last_matches_count_a, force_last_q == (force_left_q == force_t'(1)))
  `TK_ASSERT(force_counts_send_a,
             force_send_q && force_left_q != '0 && !trip |=> force_left_q == $past(force_left_q)
             - force_t'(1))

  `TK_ASSERT_KNOWN(enables_known_a, {ic_data_en_o, legacy_en_o, i1_allow_o, wake_first_o, gated_o,
                                     uoc_data_en_o})
  `TK_ASSERT_KNOWN(watchdog_known_a, {wdog_resync_o, forced_o, wdog_trip_o})

  `TK_COVER(wake_from_saturated_c, gated_o && legacy_send_i && streak_q == STREAK_MAX)
  `TK_COVER(wake_longest_c, (state_q == POWER_WAKING) && wake_left_q == wake_t'(WAKE_BOUND - 2))
  `TK_COVER(trip_in_forced_c, wdog_trip_o && forced_o)
  `TK_COVER(trip_with_redirect_c, wdog_trip_o && redirect_i)
  `TK_COVER(request_with_redirect_c, resync_q && redirect_i)
  `TK_COVER(force_ends_c, $fell(forced_o))
`endif

endmodule
