// Synthesized front end with the RTL's ports, for the top-level harness.
module tk_gate_frontend
  import tk_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output logic                            mon_legacy_send_o,
    output seq_t                            mon_legacy_seq_o,
    output logic                            mon_legacy_switch_o,
    output logic                            mon_stream_hit_o,
    output logic                            mon_fetch_o,
    output seq_t                            mon_fetch_seq_o,
    output logic                            mon_fetch_pair_o,
    output logic                            mon_gated_o,
    output logic                            mon_forced_o,
    output logic                            mon_wdog_trip_o,
    output logic                            mon_uoc_data_en_o,
    output logic        [  FETCH_WIDTH-1:0] mon_window_valid_o,
    output seq_t        [  FETCH_WIDTH-1:0] mon_window_seq_o,
    output pa_line_t    [  FETCH_WIDTH-1:0] mon_window_line_o,
    output logic                            mon_build_o,
    output seq_t                            mon_build_seq_o,
    output logic                            mon_evict_o,
    output logic        [     IC_SET_W-1:0] mon_evict_set_o,
    input  logic        [   PRED_WIDTH-1:0] pred_valid_i,
    input  pred_block_t [   PRED_WIDTH-1:0] pred_block_i,
    output logic                            pred_ready_o,
    output logic                            resync_valid_o,
    output va_t                             resync_pc_o,
    output logic                            itlb_req_valid_o,
    input  logic                            itlb_req_ready_i,
    output vpn_t                            itlb_req_vpn_o,
    output asid_t                           itlb_req_asid_o,
    output logic                            itlb_req_xlate_o,
    input  logic                            itlb_resp_valid_i,
    input  ppn_t                            itlb_resp_ppn_i,
    input  fault_e                          itlb_resp_fault_i,
    output logic                            l2_req_valid_o,
    input  logic                            l2_req_ready_i,
    output pa_line_t                        l2_req_line_o,
    input  logic                            l2_fill_valid_i,
    input  logic        [  WINDOW_BITS-1:0] l2_fill_data_i,
    input  logic                            l2_fill_error_i,
    input  logic                            l2_snoop_valid_i,
    output logic                            l2_snoop_ready_o,
    input  pa_line_t                        l2_snoop_line_i,
    output logic                            l2_snoop_ack_valid_o,
    input  logic                            l2_snoop_ack_ready_i,
    output logic        [DELIVER_WIDTH-1:0] uop_valid_o,
    output uop_t        [DELIVER_WIDTH-1:0] uop_o,
    input  logic                            uop_ready_i,
    input  logic                            redirect_valid_i,
    input  va_t                             redirect_pc_i,
    input  asid_t                           redirect_asid_i,
    input  logic                            redirect_xlate_i,
    input  logic                            fencei_valid_i,
    output logic                            fencei_ready_o,
    output logic                            fencei_done_o,
    input  logic                            sfence_valid_i,
    output logic                            sfence_ready_o,
    input  logic                            sfence_all_i,
    input  asid_t                           sfence_asid_i,
    output logic                            sfence_done_o,
    input  logic                            reg_req_valid_i,
    output logic                            reg_req_ready_o,
    input  logic                            reg_req_write_i,
    input  logic        [   REG_ADDR_W-1:0] reg_req_addr_i,
    input  logic        [   REG_DATA_W-1:0] reg_req_wdata_i,
    output logic                            reg_resp_valid_o,
    output logic        [   REG_DATA_W-1:0] reg_resp_rdata_o,
    output logic                            reg_resp_error_o
);

  // MONITOR
  // The monitor ports are simulation only and the netlist has none, so they
  // are held low. Tests that time the wake or count pairs cannot run here.
  assign mon_legacy_send_o = '0;
  assign mon_legacy_seq_o = '0;
  assign mon_legacy_switch_o = '0;
  assign mon_stream_hit_o = '0;
  assign mon_fetch_o = '0;
  assign mon_fetch_seq_o = '0;
  assign mon_fetch_pair_o = '0;
  assign mon_gated_o = '0;
  assign mon_forced_o = '0;
  assign mon_wdog_trip_o = '0;
  assign mon_uoc_data_en_o = '0;
  assign mon_window_valid_o = '0;
  assign mon_window_seq_o = '0;
  assign mon_window_line_o = '0;
  assign mon_build_o = '0;
  assign mon_build_seq_o = '0;
  assign mon_evict_o = '0;
  assign mon_evict_set_o = '0;

  tk_frontend u_netlist (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pred_valid_i        (pred_valid_i),
      .pred_block_i        (pred_block_i),
      .pred_ready_o        (pred_ready_o),
      .resync_valid_o      (resync_valid_o),
      .resync_pc_o         (resync_pc_o),
      .itlb_req_valid_o    (itlb_req_valid_o),
      .itlb_req_ready_i    (itlb_req_ready_i),
      .itlb_req_vpn_o      (itlb_req_vpn_o),
      .itlb_req_asid_o     (itlb_req_asid_o),
      .itlb_req_xlate_o    (itlb_req_xlate_o),
      .itlb_resp_valid_i   (itlb_resp_valid_i),
      .itlb_resp_ppn_i     (itlb_resp_ppn_i),
      .itlb_resp_fault_i   (itlb_resp_fault_i),
      .l2_req_valid_o      (l2_req_valid_o),
      .l2_req_ready_i      (l2_req_ready_i),
      .l2_req_line_o       (l2_req_line_o),
      .l2_fill_valid_i     (l2_fill_valid_i),
      .l2_fill_data_i      (l2_fill_data_i),
      .l2_fill_error_i     (l2_fill_error_i),
      .l2_snoop_valid_i    (l2_snoop_valid_i),
      .l2_snoop_ready_o    (l2_snoop_ready_o),
      .l2_snoop_line_i     (l2_snoop_line_i),
      .l2_snoop_ack_valid_o(l2_snoop_ack_valid_o),
      .l2_snoop_ack_ready_i(l2_snoop_ack_ready_i),
      .uop_valid_o         (uop_valid_o),
      .uop_o               (uop_o),
      .uop_ready_i         (uop_ready_i),
      .redirect_valid_i    (redirect_valid_i),
      .redirect_pc_i       (redirect_pc_i),
      .redirect_asid_i     (redirect_asid_i),
      .redirect_xlate_i    (redirect_xlate_i),
      .fencei_valid_i      (fencei_valid_i),
      .fencei_ready_o      (fencei_ready_o),
      .fencei_done_o       (fencei_done_o),
      .sfence_valid_i      (sfence_valid_i),
      .sfence_ready_o      (sfence_ready_o),
      .sfence_all_i        (sfence_all_i),
      .sfence_asid_i       (sfence_asid_i),
      .sfence_done_o       (sfence_done_o),
      .reg_req_valid_i     (reg_req_valid_i),
      .reg_req_ready_o     (reg_req_ready_o),
      .reg_req_write_i     (reg_req_write_i),
      .reg_req_addr_i      (reg_req_addr_i),
      .reg_req_wdata_i     (reg_req_wdata_i),
      .reg_resp_valid_o    (reg_resp_valid_o),
      .reg_resp_rdata_o    (reg_resp_rdata_o),
      .reg_resp_error_o    (reg_resp_error_o)
  );

endmodule
