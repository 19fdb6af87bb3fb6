// ============================================================================
// cist_wrapper.sv : IEEE 1500-style test-access wrapper
// ============================================================================

module cist_wrapper
  import cist_pkg::*;
(
    // Wrapper serial port
    input  logic wrck_i,
    input  logic wrst_ni,
    input  logic wsi_i,
    output logic wso_o,
    input  logic select_wir_i,
    input  logic capture_wr_i,
    input  logic shift_wr_i,
    input  logic update_wr_i,

    // Manager side
    input logic              clk_i,
    input logic              rst_ni,
          cist_apb_if.master reg_apb,
          cist_wimg_if.src   img
);

  localparam int FIFO_DEPTH = 4;

  logic                  acc_start;
  logic                  acc_write;
  logic [APB_ADDR_W-1:0] acc_addr;
  logic [          31:0] acc_wdata;
  logic                  acc_busy;
  logic                  acc_done;
  logic                  acc_error;
  logic [          31:0] acc_rdata;
  logic                  push;
  logic                  push_sof;
  logic [          63:0] push_data;
  logic                  fifo_full;
  logic                  fifo_drained;
  logic                  link_up;
  logic                  mgr_up;
  logic                  mgr_down;

  // ==========================================================================
  // Instruction and data registers
  // ==========================================================================

  cist_wrapper_tap u_tap (
      .wrck_i        (wrck_i),
      .wrst_ni       (wrst_ni),
      .wsi_i         (wsi_i),
      .wso_o         (wso_o),
      .select_wir_i  (select_wir_i),
      .capture_wr_i  (capture_wr_i),
      .shift_wr_i    (shift_wr_i),
      .update_wr_i   (update_wr_i),
      .acc_start_o   (acc_start),
      .acc_write_o   (acc_write),
      .acc_addr_o    (acc_addr),
      .acc_wdata_o   (acc_wdata),
      .acc_busy_i    (acc_busy),
      .acc_done_i    (acc_done),
      .acc_error_i   (acc_error),
      .acc_rdata_i   (acc_rdata),
      .push_o        (push),
      .push_sof_o    (push_sof),
      .push_data_o   (push_data),
      .fifo_full_i   (fifo_full),
      .fifo_drained_i(fifo_drained),
      .link_up_i     (link_up),
      .mgr_up_i      (mgr_up),
      .mgr_down_i    (mgr_down)
  );

  // ==========================================================================
  // Crossing to the manager clock
  // ==========================================================================

  cist_wrapper_cdc #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_cdc (
      .wrck_i        (wrck_i),
      .wrst_ni       (wrst_ni),
      .acc_start_i   (acc_start),
      .acc_write_i   (acc_write),
      .acc_addr_i    (acc_addr),
      .acc_wdata_i   (acc_wdata),
      .acc_busy_o    (acc_busy),
      .acc_done_o    (acc_done),
      .acc_error_o   (acc_error),
      .acc_rdata_o   (acc_rdata),
      .push_i        (push),
      .push_sof_i    (push_sof),
      .push_data_i   (push_data),
      .fifo_full_o   (fifo_full),
      .fifo_drained_o(fifo_drained),
      .link_up_o     (link_up),
      .mgr_up_o      (mgr_up),
      .mgr_down_o    (mgr_down),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_apb       (reg_apb),
      .img           (img)
  );

endmodule
