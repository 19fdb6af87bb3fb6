// ============================================================================
// cist_core_slice.sv : isolation, steering and compactor of one core
// ============================================================================

module cist_core_slice
  import cist_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic     clk_i,
    input logic     sys_rst_ni,
    input logic     rst_ni,
    input run_cfg_t run_cfg_i,

    // Core and network ports
    cist_axi_if.slave   core_i,
    cist_axi_if.slave   core_d,
    cist_axi_if.master  net_i,
    cist_axi_if.master  net_d,
    cist_retire_if.sink retire,

    // Core control
    output logic              core_rst_no,
    output logic              core_test_boot_o,
    output logic [ADDR_W-1:0] core_boot_addr_o,

    // Dispatcher
    output logic claim_req_o,
    input  logic claim_gnt_i,
    input  logic job_req_i,

    // Cluster tester
    cist_run_if.core       run,
    cist_bufrd_if.req_port ibuf,
    cist_bufrd_if.req_port dbuf
);

  cist_axi_if loc_i ();
  cist_axi_if loc_d ();

  logic                   serve;
  logic                   flush;
  logic                   init_start;
  logic                   init_done;
  logic                   quiet;
  logic                   misr_clear;
  logic                   misr_run;
  logic                   run_done;
  logic                   bound_buf;

  logic                   store_valid;
  logic [     ADDR_W-1:0] store_addr;
  logic [CORE_DATA_W-1:0] store_data;
  logic [CORE_STRB_W-1:0] store_strb;
  logic                   errant;

  // ==========================================================================
  // Isolation and claim
  // ==========================================================================

  cist_core_iso u_iso (
      .clk_i           (clk_i),
      .sys_rst_ni      (sys_rst_ni),
      .rst_ni          (rst_ni),
      .rst_pulse_i     (run_cfg_i.rst_pulse),
      .drain_limit_i   (run_cfg_i.drain_limit),
      .core_i          (core_i),
      .core_d          (core_d),
      .net_i           (net_i),
      .net_d           (net_d),
      .loc_i           (loc_i),
      .loc_d           (loc_d),
      .claim_req_o     (claim_req_o),
      .claim_gnt_i     (claim_gnt_i),
      .job_req_i       (job_req_i),
      .core_rst_no     (core_rst_no),
      .core_test_boot_o(core_test_boot_o),
      .want_i          (run.want),
      .quarantined_i   (run.quarantined),
      .active_buf_i    (run.active_buf),
      .bind_o          (run.bind_now),
      .unbind_o        (run.unbind),
      .bound_buf_o     (bound_buf),
      .result_valid_o  (run.result_valid),
      .result_ack_i    (run.result_ack),
      .claimed_o       (run.claimed),
      .serve_o         (serve),
      .flush_o         (flush),
      .init_start_o    (init_start),
      .init_done_i     (init_done),
      .quiet_i         (quiet),
      .misr_clear_o    (misr_clear),
      .misr_run_o      (misr_run),
      .run_done_i      (run_done)
  );

  assign run.bound_buf = bound_buf;

  // ==========================================================================
  // Bound header
  // ==========================================================================

  // The header is registered because it comes through the cluster's buffer
  // select, which fans out over every header bit, and then feeds the window
  // compare, the template copy and the boot address. The copy is valid two
  // cycles after the bind, and scratch initialisation first reads it a cycle
  // later at the earliest.
  run_hdr_t hdr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hdr_q <= '0;
    end else begin
      hdr_q <= run.hdr;
    end
  end

  // ==========================================================================
  // Local target
  // ==========================================================================

  cist_core_steer u_steer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .serve_i       (serve),
      .flush_i       (flush),
      .init_start_i  (init_start),
      .init_done_o   (init_done),
      .quiet_o       (quiet),
      .test_base_i   (run_cfg_i.test_base),
      .scratch_base_i(run_cfg_i.scratch_base),
      .bound_buf_i   (bound_buf),
      .img_len_i     (hdr_q.img_len),
      .tmpl_off_i    (hdr_q.tmpl_off),
      .tmpl_len_i    (hdr_q.tmpl_len),
      .loc_i         (loc_i),
      .loc_d         (loc_d),
      .ibuf          (ibuf),
      .dbuf          (dbuf),
      .store_valid_o (store_valid),
      .store_addr_o  (store_addr),
      .store_data_o  (store_data),
      .store_strb_o  (store_strb),
      .errant_o      (errant)
  );

  // ==========================================================================
  // Compactor
  // ==========================================================================

  cist_misr u_misr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (misr_clear),
      .run_i        (misr_run),
      .expected_i   (hdr_q.retire_count),
      .limit_i      (hdr_q.cycle_limit),
      .retire       (retire),
      .store_valid_i(store_valid),
      .store_addr_i (store_addr),
      .store_data_i (store_data),
      .store_strb_i (store_strb),
      .errant_i     (errant),
      .done_o       (run_done),
      .cause_o      (run.result_cause),
      .signature_o  (run.result_sig),
      .retired_o    (run.result_retired),
      .cycles_o     (run.result_cycles)
  );

  // ==========================================================================
  // Boot address
  // ==========================================================================

  logic [ADDR_W-1:0] boot_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boot_addr_q <= '0;
    end else begin
      boot_addr_q <= run_cfg_i.test_base + ADDR_W'(hdr_q.entry_off);
    end
  end

  assign core_boot_addr_o = boot_addr_q;

  logic unused_hdr;
  assign unused_hdr = ^{hdr_q.golden, hdr_q.snippet, hdr_q.epoch, CORE_ID};

endmodule
