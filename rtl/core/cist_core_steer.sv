// ============================================================================
// cist_core_steer.sv : local AXI4 target for a core under test
// ============================================================================

module cist_core_steer
  import cist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Run control
    input  logic serve_i,
    input  logic flush_i,
    input  logic init_start_i,
    output logic init_done_o,
    output logic quiet_o,

    // Windows and image
    input logic [   ADDR_W-1:0] test_base_i,
    input logic [   ADDR_W-1:0] scratch_base_i,
    input logic                 bound_buf_i,
    input logic [IMG_LEN_W-1:0] img_len_i,
    input logic [         15:0] tmpl_off_i,
    input logic [         15:0] tmpl_len_i,

    // Core ports, steered
    cist_axi_if.slave loc_i,
    cist_axi_if.slave loc_d,

    // Snippet buffer
    cist_bufrd_if.req_port ibuf,
    cist_bufrd_if.req_port dbuf,

    // Compactor
    output logic                   store_valid_o,
    output logic [     ADDR_W-1:0] store_addr_o,
    output logic [CORE_DATA_W-1:0] store_data_o,
    output logic [CORE_STRB_W-1:0] store_strb_o,
    output logic                   errant_o
);

  // ==========================================================================
  // Line buffers
  // ==========================================================================

  logic                 ilb_fetch;
  logic [ROW_IDX_W-1:0] ilb_fetch_row;
  logic                 ilb_busy;
  logic                 ilb_valid;
  logic [ROW_IDX_W-1:0] ilb_row;
  logic [    ROW_W-1:0] ilb_data;
  logic                 ilb_fill;
  logic [ROW_IDX_W-1:0] ilb_fill_row;
  logic [    ROW_W-1:0] ilb_fill_data;

  logic                 dlb_fetch;
  logic [ROW_IDX_W-1:0] dlb_fetch_row;
  logic                 dlb_busy;
  logic                 dlb_valid;
  logic [ROW_IDX_W-1:0] dlb_row;
  logic [    ROW_W-1:0] dlb_data;
  logic                 dlb_fill;
  logic [ROW_IDX_W-1:0] dlb_fill_row;
  logic [    ROW_W-1:0] dlb_fill_data;

  cist_line_buf u_ilb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .buf_sel_i   (bound_buf_i),
      .invalidate_i(flush_i),
      .fetch_i     (ilb_fetch),
      .fetch_row_i (ilb_fetch_row),
      .busy_o      (ilb_busy),
      .valid_o     (ilb_valid),
      .row_o       (ilb_row),
      .data_o      (ilb_data),
      .fill_o      (ilb_fill),
      .fill_row_o  (ilb_fill_row),
      .fill_data_o (ilb_fill_data),
      .bufrd       (ibuf)
  );

  cist_line_buf u_dlb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .buf_sel_i   (bound_buf_i),
      .invalidate_i(flush_i),
      .fetch_i     (dlb_fetch),
      .fetch_row_i (dlb_fetch_row),
      .busy_o      (dlb_busy),
      .valid_o     (dlb_valid),
      .row_o       (dlb_row),
      .data_o      (dlb_data),
      .fill_o      (dlb_fill),
      .fill_row_o  (dlb_fill_row),
      .fill_data_o (dlb_fill_data),
      .bufrd       (dbuf)
  );

  // ==========================================================================
  // Read engines
  // ==========================================================================

  logic                     i_ram_req;
  logic [SCRATCH_IDX_W-1:0] i_ram_addr;
  logic                     i_ram_gnt;
  logic                     d_ram_req;
  logic [SCRATCH_IDX_W-1:0] d_ram_addr;
  logic                     d_ram_gnt;
  logic [  CORE_DATA_W-1:0] ram_rdata;
  logic                     i_idle;
  logic                     d_idle;

  logic                     drd_fetch;
  logic [    ROW_IDX_W-1:0] drd_fetch_row;
  logic                     init_fetch;
  logic [    ROW_IDX_W-1:0] init_fetch_row;
  logic                     init_busy;

  cist_core_steer_rd u_rd_i (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .serve_i       (serve_i),
      .flush_i       (flush_i),
      .test_base_i   (test_base_i),
      .scratch_base_i(scratch_base_i),
      .img_len_i     (img_len_i),
      .ar_id_i       (loc_i.ar_id),
      .ar_addr_i     (loc_i.ar_addr),
      .ar_len_i      (loc_i.ar_len),
      .ar_size_i     (loc_i.ar_size),
      .ar_burst_i    (loc_i.ar_burst),
      .ar_valid_i    (loc_i.ar_valid),
      .ar_ready_o    (loc_i.ar_ready),
      .r_id_o        (loc_i.r_id),
      .r_data_o      (loc_i.r_data),
      .r_resp_o      (loc_i.r_resp),
      .r_last_o      (loc_i.r_last),
      .r_valid_o     (loc_i.r_valid),
      .r_ready_i     (loc_i.r_ready),
      .lb_fetch_o    (ilb_fetch),
      .lb_fetch_row_o(ilb_fetch_row),
      .lb_busy_i     (ilb_busy),
      .lb_valid_i    (ilb_valid),
      .lb_row_i      (ilb_row),
      .lb_data_i     (ilb_data),
      .lb_fill_i     (ilb_fill),
      .lb_fill_row_i (ilb_fill_row),
      .lb_fill_data_i(ilb_fill_data),
      .ram_req_o     (i_ram_req),
      .ram_addr_o    (i_ram_addr),
      .ram_gnt_i     (i_ram_gnt),
      .ram_rdata_i   (ram_rdata),
      .idle_o        (i_idle)
  );

  cist_core_steer_rd u_rd_d (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .serve_i       (serve_i),
      .flush_i       (flush_i),
      .test_base_i   (test_base_i),
      .scratch_base_i(scratch_base_i),
      .img_len_i     (img_len_i),
      .ar_id_i       (loc_d.ar_id),
      .ar_addr_i     (loc_d.ar_addr),
      .ar_len_i      (loc_d.ar_len),
      .ar_size_i     (loc_d.ar_size),
      .ar_burst_i    (loc_d.ar_burst),
      .ar_valid_i    (loc_d.ar_valid),
      .ar_ready_o    (loc_d.ar_ready),
      .r_id_o        (loc_d.r_id),
      .r_data_o      (loc_d.r_data),
      .r_resp_o      (loc_d.r_resp),
      .r_last_o      (loc_d.r_last),
      .r_valid_o     (loc_d.r_valid),
      .r_ready_i     (loc_d.r_ready),
      .lb_fetch_o    (drd_fetch),
      .lb_fetch_row_o(drd_fetch_row),
      .lb_busy_i     (dlb_busy),
      .lb_valid_i    (dlb_valid),
      .lb_row_i      (dlb_row),
      .lb_data_i     (dlb_data),
      .lb_fill_i     (dlb_fill),
      .lb_fill_row_i (dlb_fill_row),
      .lb_fill_data_i(dlb_fill_data),
      .ram_req_o     (d_ram_req),
      .ram_addr_o    (d_ram_addr),
      .ram_gnt_i     (d_ram_gnt),
      .ram_rdata_i   (ram_rdata),
      .idle_o        (d_idle)
  );

  // The data line buffer serves the initialiser while the core is in reset
  assign dlb_fetch     = init_busy ? init_fetch : drd_fetch;
  assign dlb_fetch_row = init_busy ? init_fetch_row : drd_fetch_row;

  // ==========================================================================
  // Write engine
  // ==========================================================================

  logic                     w_ram_req;
  logic                     w_ram_we;
  logic [SCRATCH_IDX_W-1:0] w_ram_addr;
  logic [  CORE_DATA_W-1:0] w_ram_wdata;
  logic                     w_ram_gnt;
  logic                     w_idle;

  cist_core_steer_wr u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .serve_i       (serve_i),
      .flush_i       (flush_i),
      .test_base_i   (test_base_i),
      .scratch_base_i(scratch_base_i),
      .img_len_i     (img_len_i),
      .aw_id_i       (loc_d.aw_id),
      .aw_addr_i     (loc_d.aw_addr),
      .aw_len_i      (loc_d.aw_len),
      .aw_size_i     (loc_d.aw_size),
      .aw_burst_i    (loc_d.aw_burst),
      .aw_valid_i    (loc_d.aw_valid),
      .aw_ready_o    (loc_d.aw_ready),
      .w_data_i      (loc_d.w_data),
      .w_strb_i      (loc_d.w_strb),
      .w_valid_i     (loc_d.w_valid),
      .w_ready_o     (loc_d.w_ready),
      .b_id_o        (loc_d.b_id),
      .b_resp_o      (loc_d.b_resp),
      .b_valid_o     (loc_d.b_valid),
      .b_ready_i     (loc_d.b_ready),
      .ram_req_o     (w_ram_req),
      .ram_we_o      (w_ram_we),
      .ram_addr_o    (w_ram_addr),
      .ram_wdata_o   (w_ram_wdata),
      .ram_gnt_i     (w_ram_gnt),
      .ram_rdata_i   (ram_rdata),
      .store_valid_o (store_valid_o),
      .store_addr_o  (store_addr_o),
      .store_data_o  (store_data_o),
      .store_strb_o  (store_strb_o),
      .errant_o      (errant_o),
      .idle_o        (w_idle)
  );

  // ==========================================================================
  // Scratch
  // ==========================================================================

  cist_core_scratch u_scratch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .i_req_i       (i_ram_req),
      .i_addr_i      (i_ram_addr),
      .i_gnt_o       (i_ram_gnt),
      .d_req_i       (d_ram_req),
      .d_addr_i      (d_ram_addr),
      .d_gnt_o       (d_ram_gnt),
      .w_req_i       (w_ram_req),
      .w_we_i        (w_ram_we),
      .w_addr_i      (w_ram_addr),
      .w_wdata_i     (w_ram_wdata),
      .w_gnt_o       (w_ram_gnt),
      .rdata_o       (ram_rdata),
      .init_start_i  (init_start_i),
      .tmpl_off_i    (tmpl_off_i),
      .tmpl_len_i    (tmpl_len_i),
      .init_busy_o   (init_busy),
      .init_done_o   (init_done_o),
      .lb_fetch_o    (init_fetch),
      .lb_fetch_row_o(init_fetch_row),
      .lb_busy_i     (dlb_busy),
      .lb_valid_i    (dlb_valid),
      .lb_row_i      (dlb_row),
      .lb_data_i     (dlb_data),
      .lb_fill_i     (dlb_fill),
      .lb_fill_row_i (dlb_fill_row),
      .lb_fill_data_i(dlb_fill_data)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  // Quiet once no row read of the bound buffer is owed and no burst is open
  assign quiet_o        = !ilb_busy && !dlb_busy && !init_busy && i_idle && d_idle && w_idle;

  // The instruction port carries reads only
  assign loc_i.aw_ready = 1'b0;
  assign loc_i.w_ready  = 1'b0;
  assign loc_i.b_id     = '0;
  assign loc_i.b_resp   = AXI_RESP_OKAY;
  assign loc_i.b_valid  = 1'b0;

  logic unused_loc;
  assign unused_loc = ^{loc_i.ar_lock, loc_i.ar_cache, loc_i.ar_prot, loc_i.aw_id,
                        loc_i.aw_addr, loc_i.aw_len, loc_i.aw_size, loc_i.aw_burst,
                        loc_i.aw_lock, loc_i.aw_cache, loc_i.aw_prot, loc_i.aw_valid,
                        loc_i.w_data, loc_i.w_strb, loc_i.w_last, loc_i.w_valid,
                        loc_i.b_ready, loc_d.ar_lock, loc_d.ar_cache, loc_d.ar_prot,
                        loc_d.aw_lock, loc_d.aw_cache, loc_d.aw_prot, loc_d.w_last};

endmodule
