// Reset of the synthesized front end from an unknown start.
module tk_gate_reset_tb;
  import tk_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned CONTROL_W = 13 + DELIVER_WIDTH;  // one-bit controls and micro-op valids

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // IDLE INPUTS
  logic [PRED_WIDTH-1:0] pred_valid = '0;
  pred_block_t [PRED_WIDTH-1:0] pred_block = '0;
  logic itlb_req_ready = 1'b0;
  logic itlb_resp_valid = 1'b0;
  ppn_t itlb_resp_ppn = '0;
  fault_e itlb_resp_fault = FAULT_NONE;
  logic l2_req_ready = 1'b0;
  logic l2_fill_valid = 1'b0;
  logic [WINDOW_BITS-1:0] l2_fill_data = '0;
  logic l2_fill_error = 1'b0;
  logic l2_snoop_valid = 1'b0;
  pa_line_t l2_snoop_line = '0;
  logic l2_snoop_ack_ready = 1'b0;
  logic uop_ready = 1'b0;
  logic redirect_valid = 1'b0;
  va_t redirect_pc = '0;
  asid_t redirect_asid = '0;
  logic redirect_xlate = 1'b0;
  logic fencei_valid = 1'b0;
  logic sfence_valid = 1'b0;
  logic sfence_all = 1'b0;
  asid_t sfence_asid = '0;
  logic reg_req_valid = 1'b0;
  logic reg_req_write = 1'b0;
  logic [REG_ADDR_W-1:0] reg_req_addr = '0;
  logic [REG_DATA_W-1:0] reg_req_wdata = '0;

  // CONTROL OUTPUTS
  // The monitor ports are simulation only, so the netlist has none.
  logic pred_ready;
  logic resync_valid;
  va_t resync_pc;
  logic itlb_req_valid;
  vpn_t itlb_req_vpn;
  asid_t itlb_req_asid;
  logic itlb_req_xlate;
  logic l2_req_valid;
  pa_line_t l2_req_line;
  logic l2_snoop_ready;
  logic l2_snoop_ack_valid;
  logic [DELIVER_WIDTH-1:0] uop_valid;
  uop_t [DELIVER_WIDTH-1:0] uop;
  logic fencei_ready;
  logic fencei_done;
  logic sfence_ready;
  logic sfence_done;
  logic reg_req_ready;
  logic reg_resp_valid;
  logic [REG_DATA_W-1:0] reg_resp_rdata;
  logic reg_resp_error;

  tk_frontend u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .pred_valid_i        (pred_valid),
      .pred_block_i        (pred_block),
      .pred_ready_o        (pred_ready),
      .resync_valid_o      (resync_valid),
      .resync_pc_o         (resync_pc),
      .itlb_req_valid_o    (itlb_req_valid),
      .itlb_req_ready_i    (itlb_req_ready),
      .itlb_req_vpn_o      (itlb_req_vpn),
      .itlb_req_asid_o     (itlb_req_asid),
      .itlb_req_xlate_o    (itlb_req_xlate),
      .itlb_resp_valid_i   (itlb_resp_valid),
      .itlb_resp_ppn_i     (itlb_resp_ppn),
      .itlb_resp_fault_i   (itlb_resp_fault),
      .l2_req_valid_o      (l2_req_valid),
      .l2_req_ready_i      (l2_req_ready),
      .l2_req_line_o       (l2_req_line),
      .l2_fill_valid_i     (l2_fill_valid),
      .l2_fill_data_i      (l2_fill_data),
      .l2_fill_error_i     (l2_fill_error),
      .l2_snoop_valid_i    (l2_snoop_valid),
      .l2_snoop_ready_o    (l2_snoop_ready),
      .l2_snoop_line_i     (l2_snoop_line),
      .l2_snoop_ack_valid_o(l2_snoop_ack_valid),
      .l2_snoop_ack_ready_i(l2_snoop_ack_ready),
      .uop_valid_o         (uop_valid),
      .uop_o               (uop),
      .uop_ready_i         (uop_ready),
      .redirect_valid_i    (redirect_valid),
      .redirect_pc_i       (redirect_pc),
      .redirect_asid_i     (redirect_asid),
      .redirect_xlate_i    (redirect_xlate),
      .fencei_valid_i      (fencei_valid),
      .fencei_ready_o      (fencei_ready),
      .fencei_done_o       (fencei_done),
      .sfence_valid_i      (sfence_valid),
      .sfence_ready_o      (sfence_ready),
      .sfence_all_i        (sfence_all),
      .sfence_asid_i       (sfence_asid),
      .sfence_done_o       (sfence_done),
      .reg_req_valid_i     (reg_req_valid),
      .reg_req_ready_o     (reg_req_ready),
      .reg_req_write_i     (reg_req_write),
      .reg_req_addr_i      (reg_req_addr),
      .reg_req_wdata_i     (reg_req_wdata),
      .reg_resp_valid_o    (reg_resp_valid),
      .reg_resp_rdata_o    (reg_resp_rdata),
      .reg_resp_error_o    (reg_resp_error)
  );

  logic [CONTROL_W-1:0] control;

  assign control = {
    pred_ready,
    resync_valid,
    itlb_req_valid,
    l2_req_valid,
    l2_snoop_ready,
    l2_snoop_ack_valid,
    uop_valid,
    fencei_ready,
    fencei_done,
    sfence_ready,
    sfence_done,
    reg_req_ready,
    reg_resp_valid,
    reg_resp_error
  };

  always #1 clk = !clk;

  // RESET FROM UNKNOWN
  // The netlist starts with every flop and RAM row unknown. Reset is held for
  // a few cycles with idle inputs, and every control output must be known
  // from the first edge after the release on.
  initial begin
    automatic int unknown_cycles = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        $error("control outputs unknown after reset: %b", control);
      end
    end
    if (unknown_cycles == 0) begin
      $display("PASS control outputs known for %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
