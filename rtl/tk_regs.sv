// Register block: configuration, breakpoints, status and event counters.
module tk_regs
  import tk_pkg::*;
(
    input logic clk_i,
    // The reset also gates req_ready_o, so no request is accepted during reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // REQUESTS
    input  logic                  req_valid_i,
    output logic                  req_ready_o,
    input  logic                  req_write_i,
    input  logic [REG_ADDR_W-1:0] req_addr_i,
    input  logic [REG_DATA_W-1:0] req_wdata_i,
    output logic                  resp_valid_o,
    output logic [REG_DATA_W-1:0] resp_rdata_o,
    output logic                  resp_error_o,

    // CONFIGURATION
    output config_t                  config_o,
    output bkpt_t   [BKPT_COUNT-1:0] bkpt_o,
    output logic                     bkpt_resync_req_o,
    input  logic                     resync_valid_i,

    // STATUS AND EVENTS
    input status_t  status_i,
    input errinfo_t errinfo_i,
    input events_t  events_i
);

  `include "tk_assert.svh"

  // FIELD POSITIONS
  localparam int unsigned CTRL_UOC_EN = 0;
  localparam int unsigned CTRL_GATE_EN = 1;
  localparam int unsigned CTRL_FILTER_EN = 2;
  localparam int unsigned CTRL_FORCE_LEGACY = 3;
  localparam int unsigned POWER_SLEEP_AFTER = 0;
  localparam int unsigned POWER_WAKE_CYCLES = 8;
  localparam int unsigned FILTER_INTERVAL = 0;
  localparam int unsigned WDOG_LIMIT = 0;
  localparam int unsigned WDOG_FORCE = 16;
  localparam int unsigned BKPT_ADDR = 1;
  localparam int unsigned BKPT_ENABLE = 63;
  localparam int unsigned STATUS_STREAM = 0;
  localparam int unsigned STATUS_GATED = 1;
  localparam int unsigned STATUS_FORCED = 2;
  localparam int unsigned ERRINFO_VALID = 0;
  localparam int unsigned ERRINFO_DATA = 1;
  localparam int unsigned ERRINFO_WAY = 2;
  localparam int unsigned ERRINFO_LINE = 6;

  // FIELD WIDTHS
  localparam int unsigned SLEEP_AFTER_W = $bits(config_o.sleep_after);
  localparam int unsigned WAKE_CYCLES_W = $bits(config_o.wake_cycles);
  localparam int unsigned FILTER_INTERVAL_W = $bits(config_o.filter_interval);
  localparam int unsigned WDOG_LIMIT_W = $bits(config_o.wdog_limit);
  localparam int unsigned WDOG_FORCE_W = $bits(config_o.wdog_force);
  localparam int unsigned BKPT_ADDR_W = VA_W - 1;  // bit 0 is not stored
  localparam int unsigned INCREMENT_W = $bits(events_i.insts);

  typedef logic [REG_DATA_W-1:0] data_t;
  typedef logic [REG_ADDR_W-1:0] addr_t;
  typedef logic [INCREMENT_W-1:0] increment_t;

  localparam config_t CONFIG_DEFAULT = '{
      uoc_en: 1'b1,
      gate_en: 1'b1,
      filter_en: 1'b1,
      force_legacy: 1'b0,
      sleep_after: SLEEP_AFTER_DEFAULT,
      wake_cycles: WAKE_CYCLES_DEFAULT,
      filter_interval: FILTER_INTERVAL_DEFAULT,
      wdog_limit: WDOG_LIMIT_DEFAULT,
      wdog_force: WDOG_FORCE_DEFAULT
  };

  localparam addr_t BKPT_REG[BKPT_COUNT] = '{REG_BKPT0, REG_BKPT1, REG_BKPT2, REG_BKPT3};

  // COUNTERS
  typedef enum logic [4:0] {
    CNT_UOPS_UOC,
    CNT_UOPS_LEGACY,
    CNT_INSTS,
    CNT_IC_DATA_READS,
    CNT_UOC_LOOKUPS,
    CNT_UOC_HITS,
    CNT_UOC_BUILDS,
    CNT_UOC_ABORTS,
    CNT_PARITY_ERRORS,
    CNT_SNOOP_HITS,
    CNT_RESYNCS,
    CNT_WDOG_TRIPS,
    CNT_GATED_CYCLES,
    CNT_CYCLES,
    CNT_UOC_LINES,
    CNT_UOC_BANK_READS,
    CNT_UOC_NO_CUT
  } counter_e;

  localparam int unsigned COUNTERS = int'(CNT_UOC_NO_CUT) + 1;

  localparam addr_t COUNTER_REG[COUNTERS] = '{
      REG_CNT_UOPS_UOC,
      REG_CNT_UOPS_LEGACY,
      REG_CNT_INSTS,
      REG_CNT_IC_DATA_READS,
      REG_CNT_UOC_LOOKUPS,
      REG_CNT_UOC_HITS,
      REG_CNT_UOC_BUILDS,
      REG_CNT_UOC_ABORTS,
      REG_CNT_PARITY_ERRORS,
      REG_CNT_SNOOP_HITS,
      REG_CNT_RESYNCS,
      REG_CNT_WDOG_TRIPS,
      REG_CNT_GATED_CYCLES,
      REG_CNT_CYCLES,
      REG_CNT_UOC_LINES,
      REG_CNT_UOC_BANK_READS,
      REG_CNT_UOC_NO_CUT
  };

  data_t      counter_q[COUNTERS];
  increment_t increment[COUNTERS];

  // The events arrive late from every unit, so they are registered before the
  // 64-bit adders. A counter shows an event one cycle after it happened.
  events_t    events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  always_comb begin
    increment[CNT_UOPS_UOC]       = increment_t'(events_q.uops_uoc);
    increment[CNT_UOPS_LEGACY]    = increment_t'(events_q.uops_legacy);
    increment[CNT_INSTS]          = events_q.insts;
    increment[CNT_IC_DATA_READS]  = increment_t'(events_q.ic_data_read);
    increment[CNT_UOC_LOOKUPS]    = increment_t'(events_q.uoc_lookups);
    increment[CNT_UOC_HITS]       = increment_t'(events_q.uoc_hits);
    increment[CNT_UOC_BUILDS]     = increment_t'(events_q.uoc_build);
    increment[CNT_UOC_ABORTS]     = increment_t'(events_q.uoc_abort);
    increment[CNT_PARITY_ERRORS]  = increment_t'(events_q.parity_error);
    increment[CNT_SNOOP_HITS]     = increment_t'(events_q.snoop_hit);
    increment[CNT_RESYNCS]        = increment_t'(events_q.resync);
    increment[CNT_WDOG_TRIPS]     = increment_t'(events_q.wdog_trip);
    increment[CNT_GATED_CYCLES]   = increment_t'(events_q.gated);
    increment[CNT_CYCLES]         = increment_t'(1'b1);
    increment[CNT_UOC_LINES]      = increment_t'(events_q.uoc_lines);
    increment[CNT_UOC_BANK_READS] = increment_t'(events_q.uoc_bank_reads);
    increment[CNT_UOC_NO_CUT]     = increment_t'(events_q.uoc_no_cut);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        counter_q[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        counter_q[index] <= counter_q[index] + data_t'(increment[index]);
      end
    end
  end

  // CONFIGURATION STATE
  config_t                  config_q;
  bkpt_t   [BKPT_COUNT-1:0] bkpt_q;

  assign config_o = config_q;
  assign bkpt_o   = bkpt_q;

  // DECODE AND READ
  logic  mapped;
  logic  writable;
  logic  is_bkpt;
  data_t read_data;

  always_comb begin
    mapped    = 1'b1;
    writable  = 1'b0;
    is_bkpt   = 1'b0;
    read_data = '0;
    case (req_addr_i)
      REG_CTRL: begin
        writable                     = 1'b1;
        read_data[CTRL_UOC_EN]       = config_q.uoc_en;
        read_data[CTRL_GATE_EN]      = config_q.gate_en;
        read_data[CTRL_FILTER_EN]    = config_q.filter_en;
        read_data[CTRL_FORCE_LEGACY] = config_q.force_legacy;
      end
      REG_POWER: begin
        writable = 1'b1;
        read_data[POWER_SLEEP_AFTER+:SLEEP_AFTER_W] = config_q.sleep_after;
        read_data[POWER_WAKE_CYCLES+:WAKE_CYCLES_W] = config_q.wake_cycles;
      end
      REG_FILTER: begin
        writable = 1'b1;
        read_data[FILTER_INTERVAL+:FILTER_INTERVAL_W] = config_q.filter_interval;
      end
      REG_WDOG: begin
        writable = 1'b1;
        read_data[WDOG_LIMIT+:WDOG_LIMIT_W] = config_q.wdog_limit;
        read_data[WDOG_FORCE+:WDOG_FORCE_W] = config_q.wdog_force;
      end
      REG_STATUS: begin
        read_data[STATUS_STREAM] = status_i.stream_mode;
        read_data[STATUS_GATED]  = status_i.gated;
        read_data[STATUS_FORCED] = status_i.forced;
      end
      REG_ERRINFO: begin
        read_data[ERRINFO_VALID]           = errinfo_i.valid;
        read_data[ERRINFO_DATA]            = errinfo_i.data;
        read_data[ERRINFO_WAY+:IC_WAY_W]   = errinfo_i.way;
        read_data[ERRINFO_LINE+:PA_LINE_W] = errinfo_i.line;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase

    for (int unsigned index = 0; index < BKPT_COUNT; index++) begin
      if (req_addr_i == BKPT_REG[index]) begin
        mapped                            = 1'b1;
        writable                          = 1'b1;
        is_bkpt                           = 1'b1;
        read_data[BKPT_ADDR+:BKPT_ADDR_W] = bkpt_q[index].addr[VA_W-1:1];
        read_data[BKPT_ENABLE]            = bkpt_q[index].enable;
      end
    end

    for (int unsigned index = 0; index < COUNTERS; index++) begin
      if (req_addr_i == COUNTER_REG[index]) begin
        mapped    = 1'b1;
        read_data = counter_q[index];
      end
    end
  end

  // REQUEST AND RESPONSE
  logic  accept;
  logic  write_ok;
  logic  bkpt_write;
  logic  error;
  logic  wait_q;  // breakpoint write waiting for its resync
  logic  wait_d;
  logic  resp_valid_q;
  logic  resp_valid_d;
  logic  resp_error_q;
  logic  resp_error_d;
  data_t resp_rdata_q;
  data_t resp_rdata_d;

  assign req_ready_o = rst_ni & ~resp_valid_q & ~wait_q;
  assign accept = req_valid_i & req_ready_o;
  assign error = ~mapped | (req_write_i & ~writable);
  assign write_ok = accept & req_write_i & ~error;
  assign bkpt_write = write_ok & is_bkpt;

  // A breakpoint write answers only after the next resync, so every block
  // fetched after the response was compared with the new setting.
  always_comb begin
    wait_d       = wait_q;
    resp_valid_d = 1'b0;
    resp_error_d = resp_error_q;
    if (wait_q && resync_valid_i) begin
      wait_d       = 1'b0;
      resp_valid_d = 1'b1;
      resp_error_d = 1'b0;
    end else if (bkpt_write) begin
      wait_d = 1'b1;
    end else if (accept) begin
      resp_valid_d = 1'b1;
      resp_error_d = error;
    end
  end

  // Read data leaves the address decode's error terms out, because an
  // unmapped address already reads as zero. A breakpoint write clears it at
  // once rather than at its late response.
  always_comb begin
    resp_rdata_d = resp_rdata_q;
    if (accept) begin
      resp_rdata_d = req_write_i ? '0 : read_data;
    end else if (wait_q && resync_valid_i) begin
      resp_rdata_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= 1'b0;
      resp_valid_q <= 1'b0;
      resp_error_q <= 1'b0;
      resp_rdata_q <= '0;
    end else begin
      wait_q       <= wait_d;
      resp_valid_q <= resp_valid_d;
      resp_error_q <= resp_error_d;
      resp_rdata_q <= resp_rdata_d;
    end
  end

  assign resp_valid_o      = resp_valid_q;
  assign resp_error_o      = resp_error_q;
  assign resp_rdata_o      = resp_rdata_q;
  assign bkpt_resync_req_o = wait_q;

  // REGISTER WRITES
  config_t                  config_d;
  bkpt_t   [BKPT_COUNT-1:0] bkpt_d;

  always_comb begin
    config_d = config_q;
    bkpt_d   = bkpt_q;
    if (write_ok) begin
      case (req_addr_i)
        REG_CTRL: begin
          config_d.uoc_en       = req_wdata_i[CTRL_UOC_EN];
          config_d.gate_en      = req_wdata_i[CTRL_GATE_EN];
          config_d.filter_en    = req_wdata_i[CTRL_FILTER_EN];
          config_d.force_legacy = req_wdata_i[CTRL_FORCE_LEGACY];
        end
        REG_POWER: begin
          config_d.sleep_after = req_wdata_i[POWER_SLEEP_AFTER+:SLEEP_AFTER_W];
          config_d.wake_cycles = req_wdata_i[POWER_WAKE_CYCLES+:WAKE_CYCLES_W];
        end
        REG_FILTER: begin
          config_d.filter_interval = req_wdata_i[FILTER_INTERVAL+:FILTER_INTERVAL_W];
        end
        REG_WDOG: begin
          config_d.wdog_limit = req_wdata_i[WDOG_LIMIT+:WDOG_LIMIT_W];
          config_d.wdog_force = req_wdata_i[WDOG_FORCE+:WDOG_FORCE_W];
        end
        default: begin
        end
      endcase
      for (int unsigned index = 0; index < BKPT_COUNT; index++) begin
        if (req_addr_i == BKPT_REG[index]) begin
          bkpt_d[index].addr   = {req_wdata_i[BKPT_ADDR+:BKPT_ADDR_W], 1'b0};
          bkpt_d[index].enable = req_wdata_i[BKPT_ENABLE];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q <= CONFIG_DEFAULT;
      bkpt_q   <= '0;
    end else begin
      config_q <= config_d;
      bkpt_q   <= bkpt_d;
    end
  end

  // ASSERTIONS
  `TK_ASSERT(one_outstanding_a, accept |-> !resp_valid_q && !wait_q)
  `TK_ASSERT(response_pulse_a, resp_valid_o |=> !resp_valid_o)
  `TK_ASSERT(error_reads_zero_a, resp_valid_o && resp_error_o |-> resp_rdata_o == '0)
  `TK_ASSERT(response_follows_request_a, accept && !bkpt_write |=> resp_valid_o)
  `TK_ASSERT(response_after_request_a, resp_valid_o && !$past(wait_q) |-> $past(accept))
  `TK_ASSERT(response_after_resync_a, resp_valid_o && $past(wait_q) |-> $past(resync_valid_i))
  `TK_ASSERT(resync_only_for_bkpt_a, $rose(bkpt_resync_req_o) |-> $past(bkpt_write))
  `TK_ASSERT(resync_request_held_a, bkpt_resync_req_o && !resync_valid_i |=> bkpt_resync_req_o)
  `TK_ASSERT(resync_answered_a,
             bkpt_resync_req_o && resync_valid_i |=> resp_valid_o && !bkpt_resync_req_o)
  `TK_ASSERT_HOLD(request_held_a, req_valid_i, req_ready_o)
  `TK_ASSERT_STABLE(request_write_stable_a, req_valid_i, req_ready_o, req_write_i)
  `TK_ASSERT_STABLE(request_addr_stable_a, req_valid_i, req_ready_o, req_addr_i)
  `TK_ASSERT_STABLE(request_wdata_stable_a, req_valid_i, req_ready_o, req_wdata_i)
  `TK_ASSERT_KNOWN(ready_known_a, req_ready_o)
  `TK_ASSERT_KNOWN(response_known_a, resp_valid_o)
  `TK_ASSERT_KNOWN(resync_request_known_a, bkpt_resync_req_o)

  `TK_COVER(bkpt_write_c, bkpt_write)
  `TK_COVER(error_c, accept && error)

endmodule
