// ============================================================================
// cist_wrapper_cdc_ports.sv : wrapper crossing with flat ports
// ============================================================================

module cist_wrapper_cdc_ports
  import cist_pkg::*;
(
    input  logic        wrck_i,
    input  logic        wrst_ni,
    input  logic        acc_start_i,
    output logic        acc_busy_o,
    output logic        acc_done_o,
    input  logic        push_i,
    input  logic        push_sof_i,
    input  logic [63:0] push_data_i,
    output logic        fifo_full_o,
    output logic        link_up_o,
    output logic        mgr_up_o,
    output logic        mgr_down_o,

    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel,
    output logic        penable,
    input  logic        pready,
    input  logic        pslverr,
    output logic        img_valid,
    output logic        img_sof,
    output logic        img_cut,
    output logic [63:0] img_data,
    input  logic        img_ready,

    // Read pointer reset and pointers, for the pointer rule
    output logic        read_hold,
    output logic [ 1:0] write_count,
    output logic [ 1:0] read_count,

    // Crossing state, for the invariants
    output logic [ 1:0] write_gray,
    output logic [ 1:0] read_gray,
    output logic [ 1:0] write_at_read_meta,
    output logic [ 1:0] write_at_read,
    output logic [ 1:0] read_at_write_meta,
    output logic [ 1:0] read_at_write,
    output logic [ 1:0] slot0_token,
    output logic [ 1:0] slot1_token,
    output logic        wrst_read_meta,
    output logic        wrst_read,
    output logic        mgr_down_meta,
    output logic        mgr_down_at_wrap,
    output logic [ 2:0] mgr_state_meta,
    output logic [ 2:0] mgr_state_at_wrap,
    output logic        wrap_down,
    output logic        wrap_hold,
    output logic        pending,
    output logic        request,
    output logic        manager_hold,
    output logic        manager_echo,
    output logic        image_open,
    output logic        cut_pending
);

  assign read_hold   = !u_cdc.fifo_rrst_n;
  assign write_count = u_cdc.u_fifo.wr_bin_q;
  assign read_count  = u_cdc.u_fifo.rd_bin_q;

  // Crossing state, tokens as start flag and data bit 0
  assign write_gray         = u_cdc.u_fifo.wr_gray_q;
  assign read_gray          = u_cdc.u_fifo.rd_gray_q;
  assign write_at_read_meta = u_cdc.u_fifo.u_wr_ptr_sync.meta_q;
  assign write_at_read      = u_cdc.u_fifo.u_wr_ptr_sync.sync_q;
  assign read_at_write_meta = u_cdc.u_fifo.u_rd_ptr_sync.meta_q;
  assign read_at_write      = u_cdc.u_fifo.u_rd_ptr_sync.sync_q;
  assign slot0_token        = {u_cdc.u_fifo.slots_q[0][64], u_cdc.u_fifo.slots_q[0][0]};
  assign slot1_token        = {u_cdc.u_fifo.slots_q[1][64], u_cdc.u_fifo.slots_q[1][0]};
  assign wrst_read_meta     = u_cdc.u_wrst_read_sync.meta_q;
  assign wrst_read          = u_cdc.u_wrst_read_sync.sync_q;
  assign mgr_down_meta      = u_cdc.u_mgr_down_sync.meta_q;
  assign mgr_down_at_wrap   = u_cdc.u_mgr_down_sync.sync_q;
  assign mgr_state_meta     = u_cdc.u_mgr_state_sync.meta_q;
  assign mgr_state_at_wrap  = u_cdc.u_mgr_state_sync.sync_q;
  assign wrap_down          = u_cdc.wrap_down_q;
  assign wrap_hold          = u_cdc.wrap_hold_q;
  assign pending            = u_cdc.pending_q;
  assign request            = u_cdc.req_q;
  assign manager_hold       = u_cdc.mgr_hold_q;
  assign manager_echo       = u_cdc.mgr_echo_q;
  assign image_open         = u_cdc.open_q;
  assign cut_pending        = u_cdc.cut_pending_q;

  cist_apb_if apb ();
  cist_wimg_if img ();

  logic        acc_error;
  logic [31:0] acc_rdata;
  logic        fifo_drained;

  // Register port, data tied off
  assign psel        = apb.psel;
  assign penable     = apb.penable;
  assign apb.pready  = pready;
  assign apb.prdata  = '0;
  assign apb.pslverr = pslverr;

  // Image tokens
  assign img_valid   = img.valid;
  assign img_sof     = img.sof;
  assign img_cut     = img.cut;
  assign img_data    = img.data;
  assign img.ready   = img_ready;

  cist_wrapper_cdc #(
      .FIFO_DEPTH(2)
  ) u_cdc (
      .wrck_i        (wrck_i),
      .wrst_ni       (wrst_ni),
      .acc_start_i   (acc_start_i),
      .acc_write_i   (1'b0),
      .acc_addr_i    ('0),
      .acc_wdata_i   ('0),
      .acc_busy_o    (acc_busy_o),
      .acc_done_o    (acc_done_o),
      .acc_error_o   (acc_error),
      .acc_rdata_o   (acc_rdata),
      .push_i        (push_i),
      .push_sof_i    (push_sof_i),
      .push_data_i   (push_data_i),
      .fifo_full_o   (fifo_full_o),
      .fifo_drained_o(fifo_drained),
      .link_up_o     (link_up_o),
      .mgr_up_o      (mgr_up_o),
      .mgr_down_o    (mgr_down_o),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_apb       (apb),
      .img           (img)
  );

endmodule
