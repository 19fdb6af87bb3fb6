// ============================================================================
// cist_wrapper_eqv.sv : flat-port wrapper for equivalence proofs
// ============================================================================

module cist_wrapper_eqv
  import cist_pkg::*;
(
    input  logic                  wrck_i,
    input  logic                  wrst_ni,
    input  logic                  wsi_i,
    output logic                  wso_o,
    input  logic                  select_wir_i,
    input  logic                  capture_wr_i,
    input  logic                  shift_wr_i,
    input  logic                  update_wr_i,
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [          31:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic                  pready,
    input  logic [          31:0] prdata,
    input  logic                  pslverr,
    output logic                  img_valid,
    output logic                  img_sof,
    output logic                  img_cut,
    output logic [          63:0] img_data,
    input  logic                  img_ready,

    // Flops for induction proofs
    output logic [          1023:0] state_o,
    output logic [             1:0] drained_sync_o,
    output logic [             1:0] down_sync_o,
    output logic [             1:0] wrst_sync_o,
    output logic                    seen_o,
    output logic [             3:0] wir_o,
    output logic [            65:0] shift_o
);

  cist_apb_if apb ();
  cist_wimg_if img ();

  // Register port
  assign psel        = apb.psel;
  assign penable     = apb.penable;
  assign pwrite      = apb.pwrite;
  assign paddr       = apb.paddr;
  assign pwdata      = apb.pwdata;
  assign pstrb       = apb.pstrb;
  assign pprot       = apb.pprot;
  assign apb.pready  = pready;
  assign apb.prdata  = prdata;
  assign apb.pslverr = pslverr;

  // Image tokens
  assign img_valid   = img.valid;
  assign img_sof     = img.sof;
  assign img_cut     = img.cut;
  assign img_data    = img.data;
  assign img.ready   = img_ready;

  // Every flop but the drained flag and wrapper-down synchronisers, which
  // are given alone
  assign state_o = 1024'({
      u_wrapper.u_tap.wir_q,
      u_wrapper.u_tap.shift_q,
      u_wrapper.u_tap.push_refused_q,
      u_wrapper.u_tap.acc_refused_q,
      u_wrapper.u_tap.push_accepted_q,
      u_wrapper.u_tap.mgr_reset_q,
      u_wrapper.u_tap.mgr_down_prev_q,
      u_wrapper.u_tap.last_addr_q,
      u_wrapper.u_cdc.wrap_down_q,
      u_wrapper.u_cdc.wrap_hold_q,
      u_wrapper.u_cdc.pending_q,
      u_wrapper.u_cdc.req_q,
      u_wrapper.u_cdc.done_q,
      u_wrapper.u_cdc.error_q,
      u_wrapper.u_cdc.write_q,
      u_wrapper.u_cdc.addr_q,
      u_wrapper.u_cdc.wdata_q,
      u_wrapper.u_cdc.rdata_q,
      u_wrapper.u_cdc.mgr_up_q,
      u_wrapper.u_cdc.mgr_down_q,
      u_wrapper.u_cdc.mgr_hold_q,
      u_wrapper.u_cdc.mgr_echo_q,
      u_wrapper.u_cdc.mgr_armed_q,
      u_wrapper.u_cdc.mgr_seen_q,
      u_wrapper.u_cdc.state_q,
      u_wrapper.u_cdc.ack_q,
      u_wrapper.u_cdc.apb_write_q,
      u_wrapper.u_cdc.apb_addr_q,
      u_wrapper.u_cdc.apb_wdata_q,
      u_wrapper.u_cdc.result_rdata_q,
      u_wrapper.u_cdc.result_error_q,
      u_wrapper.u_cdc.open_q,
      u_wrapper.u_cdc.cut_pending_q,
      u_wrapper.u_cdc.out_valid_q,
      u_wrapper.u_cdc.out_sof_q,
      u_wrapper.u_cdc.out_cut_q,
      u_wrapper.u_cdc.out_data_q,
      u_wrapper.u_cdc.drained_q,
      u_wrapper.u_cdc.u_mgr_down_sync.meta_q,
      u_wrapper.u_cdc.u_mgr_down_sync.sync_q,
      u_wrapper.u_cdc.u_mgr_state_sync.meta_q,
      u_wrapper.u_cdc.u_mgr_state_sync.sync_q,
      u_wrapper.u_cdc.u_wrap_state_sync.meta_q,
      u_wrapper.u_cdc.u_wrap_state_sync.sync_q,
      u_wrapper.u_cdc.u_wrst_read_sync.meta_q,
      u_wrapper.u_cdc.u_wrst_read_sync.sync_q,
      u_wrapper.u_cdc.u_fifo.slots_q[0],
      u_wrapper.u_cdc.u_fifo.slots_q[1],
      u_wrapper.u_cdc.u_fifo.slots_q[2],
      u_wrapper.u_cdc.u_fifo.slots_q[3],
      u_wrapper.u_cdc.u_fifo.wr_bin_q,
      u_wrapper.u_cdc.u_fifo.wr_gray_q,
      u_wrapper.u_cdc.u_fifo.rd_bin_q,
      u_wrapper.u_cdc.u_fifo.rd_gray_q,
      u_wrapper.u_cdc.u_fifo.u_rd_ptr_sync.meta_q,
      u_wrapper.u_cdc.u_fifo.u_rd_ptr_sync.sync_q,
      u_wrapper.u_cdc.u_fifo.u_wr_ptr_sync.meta_q,
      u_wrapper.u_cdc.u_fifo.u_wr_ptr_sync.sync_q
  });

  assign drained_sync_o = {u_wrapper.u_cdc.u_drained_sync.meta_q, u_wrapper.u_cdc.u_drained_sync.sync_q};
  assign down_sync_o    = {u_wrapper.u_cdc.u_wrap_down_sync.meta_q, u_wrapper.u_cdc.u_wrap_down_sync.sync_q};
  assign wrst_sync_o    = {u_wrapper.u_cdc.u_wrap_state_sync.meta_q[1], u_wrapper.u_cdc.u_wrap_state_sync.sync_q[1]};
  assign seen_o         = u_wrapper.u_cdc.mgr_seen_q;
  assign wir_o          = u_wrapper.u_tap.wir_q;
  assign shift_o        = u_wrapper.u_tap.shift_q;

  cist_wrapper u_wrapper (
      .wrck_i      (wrck_i),
      .wrst_ni     (wrst_ni),
      .wsi_i       (wsi_i),
      .wso_o       (wso_o),
      .select_wir_i(select_wir_i),
      .capture_wr_i(capture_wr_i),
      .shift_wr_i  (shift_wr_i),
      .update_wr_i (update_wr_i),
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_apb     (apb),
      .img         (img)
  );

endmodule
