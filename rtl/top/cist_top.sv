// ============================================================================
// cist_top.sv : in-system self-test manager top level
// ============================================================================

module cist_top
  import cist_pkg::*;
#(
  parameter int NUM_CLUSTERS = 16,
  parameter bit WRAPPER_EN   = 1'b1,
  localparam int NUM_CORES   = NUM_CLUSTERS * CORES_PER_CLUSTER,
  localparam int CID_W       = CORE_ID_AXI_W,
  localparam int CDW         = CORE_DATA_W,
  localparam int CSW         = CORE_STRB_W
) (
  input  logic                              clk_i,
  input  logic                              sys_rst_ni,
  input  logic                              mgr_rst_ni,

  // --------------------------------------------------------------------------
  // APB4 completer
  // --------------------------------------------------------------------------
  input  logic                              apb_psel_i,
  input  logic                              apb_penable_i,
  input  logic                              apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0]             apb_paddr_i,
  input  logic [31:0]                       apb_pwdata_i,
  input  logic [3:0]                        apb_pstrb_i,
  input  logic [2:0]                        apb_pprot_i,
  output logic                              apb_pready_o,
  output logic [31:0]                       apb_prdata_o,
  output logic                              apb_pslverr_o,
  output logic                              irq_o,

  // --------------------------------------------------------------------------
  // Library fetch, AXI4 read manager
  // --------------------------------------------------------------------------
  output logic [LIB_ID_W-1:0]               lib_ar_id_o,
  output logic [ADDR_W-1:0]                 lib_ar_addr_o,
  output logic [7:0]                        lib_ar_len_o,
  output logic [2:0]                        lib_ar_size_o,
  output logic [1:0]                        lib_ar_burst_o,
  output logic                              lib_ar_lock_o,
  output logic [3:0]                        lib_ar_cache_o,
  output logic [2:0]                        lib_ar_prot_o,
  output logic                              lib_ar_valid_o,
  input  logic                              lib_ar_ready_i,
  input  logic [LIB_ID_W-1:0]               lib_r_id_i,
  input  logic [LIB_DATA_W-1:0]             lib_r_data_i,
  input  logic [1:0]                        lib_r_resp_i,
  input  logic                              lib_r_last_i,
  input  logic                              lib_r_valid_i,
  output logic                              lib_r_ready_o,

  // --------------------------------------------------------------------------
  // Job dispatcher
  // --------------------------------------------------------------------------
  output logic [NUM_CORES-1:0]              disp_claim_req_o,
  input  logic [NUM_CORES-1:0]              disp_claim_gnt_i,
  input  logic [NUM_CORES-1:0]              disp_job_req_i,
  output logic [NUM_CORES-1:0]              disp_eligible_o,

  // --------------------------------------------------------------------------
  // Core control and retire trace
  // --------------------------------------------------------------------------
  output logic [NUM_CORES-1:0]              core_rst_no,
  output logic [NUM_CORES-1:0]              core_test_boot_o,
  output logic [NUM_CORES-1:0][ADDR_W-1:0]  core_boot_addr_o,
  input  logic [NUM_CORES-1:0][1:0]         core_ret_valid_i,
  input  logic [NUM_CORES-1:0][1:0][63:0]   core_ret_pc_i,
  input  logic [NUM_CORES-1:0][1:0][4:0]    core_ret_rd_i,
  input  logic [NUM_CORES-1:0][1:0]         core_ret_wen_i,
  input  logic [NUM_CORES-1:0][1:0][63:0]   core_ret_data_i,

  // --------------------------------------------------------------------------
  // Core instruction ports, core side
  // --------------------------------------------------------------------------
  input  logic [NUM_CORES-1:0][CID_W-1:0]   core_i_ar_id_i,
  input  logic [NUM_CORES-1:0][ADDR_W-1:0]  core_i_ar_addr_i,
  input  logic [NUM_CORES-1:0][7:0]         core_i_ar_len_i,
  input  logic [NUM_CORES-1:0][2:0]         core_i_ar_size_i,
  input  logic [NUM_CORES-1:0][1:0]         core_i_ar_burst_i,
  input  logic [NUM_CORES-1:0]              core_i_ar_lock_i,
  input  logic [NUM_CORES-1:0][3:0]         core_i_ar_cache_i,
  input  logic [NUM_CORES-1:0][2:0]         core_i_ar_prot_i,
  input  logic [NUM_CORES-1:0]              core_i_ar_valid_i,
  output logic [NUM_CORES-1:0]              core_i_ar_ready_o,
  output logic [NUM_CORES-1:0][CID_W-1:0]   core_i_r_id_o,
  output logic [NUM_CORES-1:0][CDW-1:0]     core_i_r_data_o,
  output logic [NUM_CORES-1:0][1:0]         core_i_r_resp_o,
  output logic [NUM_CORES-1:0]              core_i_r_last_o,
  output logic [NUM_CORES-1:0]              core_i_r_valid_o,
  input  logic [NUM_CORES-1:0]              core_i_r_ready_i,

  // --------------------------------------------------------------------------
  // Core instruction ports, network side
  // --------------------------------------------------------------------------
  output logic [NUM_CORES-1:0][CID_W-1:0]   net_i_ar_id_o,
  output logic [NUM_CORES-1:0][ADDR_W-1:0]  net_i_ar_addr_o,
  output logic [NUM_CORES-1:0][7:0]         net_i_ar_len_o,
  output logic [NUM_CORES-1:0][2:0]         net_i_ar_size_o,
  output logic [NUM_CORES-1:0][1:0]         net_i_ar_burst_o,
  output logic [NUM_CORES-1:0]              net_i_ar_lock_o,
  output logic [NUM_CORES-1:0][3:0]         net_i_ar_cache_o,
  output logic [NUM_CORES-1:0][2:0]         net_i_ar_prot_o,
  output logic [NUM_CORES-1:0]              net_i_ar_valid_o,
  input  logic [NUM_CORES-1:0]              net_i_ar_ready_i,
  input  logic [NUM_CORES-1:0][CID_W-1:0]   net_i_r_id_i,
  input  logic [NUM_CORES-1:0][CDW-1:0]     net_i_r_data_i,
  input  logic [NUM_CORES-1:0][1:0]         net_i_r_resp_i,
  input  logic [NUM_CORES-1:0]              net_i_r_last_i,
  input  logic [NUM_CORES-1:0]              net_i_r_valid_i,
  output logic [NUM_CORES-1:0]              net_i_r_ready_o,

  // --------------------------------------------------------------------------
  // Core data ports, core side
  // --------------------------------------------------------------------------
  input  logic [NUM_CORES-1:0][CID_W-1:0]   core_d_ar_id_i,
  input  logic [NUM_CORES-1:0][ADDR_W-1:0]  core_d_ar_addr_i,
  input  logic [NUM_CORES-1:0][7:0]         core_d_ar_len_i,
  input  logic [NUM_CORES-1:0][2:0]         core_d_ar_size_i,
  input  logic [NUM_CORES-1:0][1:0]         core_d_ar_burst_i,
  input  logic [NUM_CORES-1:0]              core_d_ar_lock_i,
  input  logic [NUM_CORES-1:0][3:0]         core_d_ar_cache_i,
  input  logic [NUM_CORES-1:0][2:0]         core_d_ar_prot_i,
  input  logic [NUM_CORES-1:0]              core_d_ar_valid_i,
  output logic [NUM_CORES-1:0]              core_d_ar_ready_o,
  output logic [NUM_CORES-1:0][CID_W-1:0]   core_d_r_id_o,
  output logic [NUM_CORES-1:0][CDW-1:0]     core_d_r_data_o,
  output logic [NUM_CORES-1:0][1:0]         core_d_r_resp_o,
  output logic [NUM_CORES-1:0]              core_d_r_last_o,
  output logic [NUM_CORES-1:0]              core_d_r_valid_o,
  input  logic [NUM_CORES-1:0]              core_d_r_ready_i,
  input  logic [NUM_CORES-1:0][CID_W-1:0]   core_d_aw_id_i,
  input  logic [NUM_CORES-1:0][ADDR_W-1:0]  core_d_aw_addr_i,
  input  logic [NUM_CORES-1:0][7:0]         core_d_aw_len_i,
  input  logic [NUM_CORES-1:0][2:0]         core_d_aw_size_i,
  input  logic [NUM_CORES-1:0][1:0]         core_d_aw_burst_i,
  input  logic [NUM_CORES-1:0]              core_d_aw_lock_i,
  input  logic [NUM_CORES-1:0][3:0]         core_d_aw_cache_i,
  input  logic [NUM_CORES-1:0][2:0]         core_d_aw_prot_i,
  input  logic [NUM_CORES-1:0]              core_d_aw_valid_i,
  output logic [NUM_CORES-1:0]              core_d_aw_ready_o,
  input  logic [NUM_CORES-1:0][CDW-1:0]     core_d_w_data_i,
  input  logic [NUM_CORES-1:0][CSW-1:0]     core_d_w_strb_i,
  input  logic [NUM_CORES-1:0]              core_d_w_last_i,
  input  logic [NUM_CORES-1:0]              core_d_w_valid_i,
  output logic [NUM_CORES-1:0]              core_d_w_ready_o,
  output logic [NUM_CORES-1:0][CID_W-1:0]   core_d_b_id_o,
  output logic [NUM_CORES-1:0][1:0]         core_d_b_resp_o,
  output logic [NUM_CORES-1:0]              core_d_b_valid_o,
  input  logic [NUM_CORES-1:0]              core_d_b_ready_i,

  // --------------------------------------------------------------------------
  // Core data ports, network side
  // --------------------------------------------------------------------------
  output logic [NUM_CORES-1:0][CID_W-1:0]   net_d_ar_id_o,
  output logic [NUM_CORES-1:0][ADDR_W-1:0]  net_d_ar_addr_o,
  output logic [NUM_CORES-1:0][7:0]         net_d_ar_len_o,
  output logic [NUM_CORES-1:0][2:0]         net_d_ar_size_o,
  output logic [NUM_CORES-1:0][1:0]         net_d_ar_burst_o,
  output logic [NUM_CORES-1:0]              net_d_ar_lock_o,
  output logic [NUM_CORES-1:0][3:0]         net_d_ar_cache_o,
  output logic [NUM_CORES-1:0][2:0]         net_d_ar_prot_o,
  output logic [NUM_CORES-1:0]              net_d_ar_valid_o,
  input  logic [NUM_CORES-1:0]              net_d_ar_ready_i,
  input  logic [NUM_CORES-1:0][CID_W-1:0]   net_d_r_id_i,
  input  logic [NUM_CORES-1:0][CDW-1:0]     net_d_r_data_i,
  input  logic [NUM_CORES-1:0][1:0]         net_d_r_resp_i,
  input  logic [NUM_CORES-1:0]              net_d_r_last_i,
  input  logic [NUM_CORES-1:0]              net_d_r_valid_i,
  output logic [NUM_CORES-1:0]              net_d_r_ready_o,
  output logic [NUM_CORES-1:0][CID_W-1:0]   net_d_aw_id_o,
  output logic [NUM_CORES-1:0][ADDR_W-1:0]  net_d_aw_addr_o,
  output logic [NUM_CORES-1:0][7:0]         net_d_aw_len_o,
  output logic [NUM_CORES-1:0][2:0]         net_d_aw_size_o,
  output logic [NUM_CORES-1:0][1:0]         net_d_aw_burst_o,
  output logic [NUM_CORES-1:0]              net_d_aw_lock_o,
  output logic [NUM_CORES-1:0][3:0]         net_d_aw_cache_o,
  output logic [NUM_CORES-1:0][2:0]         net_d_aw_prot_o,
  output logic [NUM_CORES-1:0]              net_d_aw_valid_o,
  input  logic [NUM_CORES-1:0]              net_d_aw_ready_i,
  output logic [NUM_CORES-1:0][CDW-1:0]     net_d_w_data_o,
  output logic [NUM_CORES-1:0][CSW-1:0]     net_d_w_strb_o,
  output logic [NUM_CORES-1:0]              net_d_w_last_o,
  output logic [NUM_CORES-1:0]              net_d_w_valid_o,
  input  logic [NUM_CORES-1:0]              net_d_w_ready_i,
  input  logic [NUM_CORES-1:0][CID_W-1:0]   net_d_b_id_i,
  input  logic [NUM_CORES-1:0][1:0]         net_d_b_resp_i,
  input  logic [NUM_CORES-1:0]              net_d_b_valid_i,
  output logic [NUM_CORES-1:0]              net_d_b_ready_o,

  // --------------------------------------------------------------------------
  // Test-access wrapper
  // --------------------------------------------------------------------------
  input  logic                              wrck_i,
  input  logic                              wrst_ni,
  input  logic                              wsi_i,
  output logic                              wso_o,
  input  logic                              wr_select_wir_i,
  input  logic                              wr_capture_i,
  input  logic                              wr_shift_i,
  input  logic                              wr_update_i
);

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Both resets are synchronous to clk, so the manager domain takes their AND.
  logic mgr_rst_n;

  assign mgr_rst_n = sys_rst_ni & mgr_rst_ni;

  // ==========================================================================
  // Global links
  // ==========================================================================

  cist_apb_if                                               apb_host ();
  cist_apb_if                                               apb_wrap ();
  cist_axi_if #(.DATA_W(LIB_DATA_W), .ID_W(LIB_ID_W))       lib_axi ();
  cist_desc_if                                              desc_link ();
  cist_ctl_if                                               ctl_link ();
  cist_log_if                                               log_link ();
  cist_fetch_if                                             fetch_link ();
  cist_img_if                                               img_link ();
  cist_ringctl_if                                           ringctl_link ();
  cist_verdict_if                                           verdict_link ();
  cist_fm_if                                                fm_link ();
  cist_clstat_if                                            clstat [NUM_CLUSTERS] ();
  cist_ring_if                                              ring [NUM_CLUSTERS+1] ();

  run_cfg_t                                                 run_cfg;
  logic [NUM_CORES-1:0]                                     quarantined;

  // ==========================================================================
  // APB
  // ==========================================================================

  assign apb_host.psel    = apb_psel_i;
  assign apb_host.penable = apb_penable_i;
  assign apb_host.pwrite  = apb_pwrite_i;
  assign apb_host.paddr   = apb_paddr_i;
  assign apb_host.pwdata  = apb_pwdata_i;
  assign apb_host.pstrb   = apb_pstrb_i;
  assign apb_host.pprot   = apb_pprot_i;
  assign apb_pready_o     = apb_host.pready;
  assign apb_prdata_o     = apb_host.prdata;
  assign apb_pslverr_o    = apb_host.pslverr;

  // ==========================================================================
  // Test-access wrapper
  // ==========================================================================

  cist_wimg_if wimg_link ();

  if (WRAPPER_EN) begin : g_wrapper
    cist_wrapper u_wrapper (
        .wrck_i      (wrck_i),
        .wrst_ni     (wrst_ni),
        .wsi_i       (wsi_i),
        .wso_o       (wso_o),
        .select_wir_i(wr_select_wir_i),
        .capture_wr_i(wr_capture_i),
        .shift_wr_i  (wr_shift_i),
        .update_wr_i (wr_update_i),
        .clk_i       (clk_i),
        .rst_ni      (mgr_rst_n),
        .reg_apb     (apb_wrap),
        .img         (wimg_link)
    );
  end else begin : g_no_wrapper
    assign apb_wrap.psel    = 1'b0;
    assign apb_wrap.penable = 1'b0;
    assign apb_wrap.pwrite  = 1'b0;
    assign apb_wrap.paddr   = '0;
    assign apb_wrap.pwdata  = '0;
    assign apb_wrap.pstrb   = '0;
    assign apb_wrap.pprot   = '0;
    assign wimg_link.valid  = 1'b0;
    assign wimg_link.sof    = 1'b0;
    assign wimg_link.cut    = 1'b0;
    assign wimg_link.data   = '0;
    assign wso_o            = 1'b0;

    logic unused_wrapper;
    assign unused_wrapper = ^{wrck_i, wrst_ni, wsi_i, wr_select_wir_i, wr_capture_i, wr_shift_i,
                              wr_update_i, apb_wrap.pready, apb_wrap.prdata, apb_wrap.pslverr,
                              wimg_link.ready};
  end

  // ==========================================================================
  // Library AXI
  // ==========================================================================

  assign lib_ar_id_o        = lib_axi.ar_id;
  assign lib_ar_addr_o      = lib_axi.ar_addr;
  assign lib_ar_len_o       = lib_axi.ar_len;
  assign lib_ar_size_o      = lib_axi.ar_size;
  assign lib_ar_burst_o     = lib_axi.ar_burst;
  assign lib_ar_lock_o      = lib_axi.ar_lock;
  assign lib_ar_cache_o     = lib_axi.ar_cache;
  assign lib_ar_prot_o      = lib_axi.ar_prot;
  assign lib_ar_valid_o     = lib_axi.ar_valid;
  assign lib_axi.ar_ready   = lib_ar_ready_i;
  assign lib_axi.r_id       = lib_r_id_i;
  assign lib_axi.r_data     = lib_r_data_i;
  assign lib_axi.r_resp     = lib_r_resp_i;
  assign lib_axi.r_last     = lib_r_last_i;
  assign lib_axi.r_valid    = lib_r_valid_i;
  assign lib_r_ready_o      = lib_axi.r_ready;
  assign lib_axi.aw_ready   = 1'b0;
  assign lib_axi.w_ready    = 1'b0;
  assign lib_axi.b_id       = '0;
  assign lib_axi.b_resp     = '0;
  assign lib_axi.b_valid    = 1'b0;

  logic unused_lib_write;
  assign unused_lib_write = ^{lib_axi.aw_id, lib_axi.aw_addr, lib_axi.aw_len, lib_axi.aw_size,
                              lib_axi.aw_burst, lib_axi.aw_lock, lib_axi.aw_cache,
                              lib_axi.aw_prot, lib_axi.aw_valid, lib_axi.w_data,
                              lib_axi.w_strb, lib_axi.w_last, lib_axi.w_valid, lib_axi.b_ready};

  // ==========================================================================
  // Global units
  // ==========================================================================

  cist_regfile #(
    .NUM_CLUSTERS (NUM_CLUSTERS),
    .WRAPPER_EN   (WRAPPER_EN)
  ) u_regfile (
    .clk_i         (clk_i),
    .rst_ni        (mgr_rst_n),
    .apb           (apb_host),
    .wrap_apb      (apb_wrap),
    .desc          (desc_link),
    .ctl           (ctl_link),
    .log           (log_link),
    .quarantined_i (quarantined),
    .run_cfg_o     (run_cfg),
    .irq_o         (irq_o)
  );

  cist_sequencer #(
    .NUM_CLUSTERS (NUM_CLUSTERS)
  ) u_sequencer (
    .clk_i  (clk_i),
    .rst_ni (mgr_rst_n),
    .ctl    (ctl_link),
    .desc   (desc_link),
    .fetch  (fetch_link),
    .ring   (ringctl_link),
    .fm     (fm_link),
    .clstat (clstat)
  );

  cist_lib_fetch u_lib_fetch (
    .clk_i      (clk_i),
    .sys_rst_ni (sys_rst_ni),
    .rst_ni     (mgr_rst_n),
    .fetch      (fetch_link),
    .axi        (lib_axi),
    .wimg       (wimg_link),
    .img        (img_link)
  );

  cist_ring_head #(
    .NUM_CLUSTERS (NUM_CLUSTERS)
  ) u_ring_head (
    .clk_i    (clk_i),
    .rst_ni   (mgr_rst_n),
    .ctl      (ringctl_link),
    .img      (img_link),
    .ring_out (ring[0]),
    .ring_in  (ring[NUM_CLUSTERS]),
    .verdict  (verdict_link)
  );

  cist_fault_mgr #(
    .NUM_CLUSTERS (NUM_CLUSTERS)
  ) u_fault_mgr (
    .clk_i   (clk_i),
    .rst_ni  (mgr_rst_n),
    .verdict (verdict_link),
    .fm      (fm_link),
    .log     (log_link)
  );

  // ==========================================================================
  // Clusters
  // ==========================================================================

  for (genvar k = 0; k < NUM_CLUSTERS; k++) begin : g_cluster
    cist_run_if   run_link [CORES_PER_CLUSTER] ();
    cist_bufrd_if ibuf_link [CORES_PER_CLUSTER] ();
    cist_bufrd_if dbuf_link [CORES_PER_CLUSTER] ();

    cist_cluster_tester #(
      .CLUSTER_ID (k)
    ) u_tester (
      .clk_i      (clk_i),
      .sys_rst_ni (sys_rst_ni),
      .rst_ni     (mgr_rst_n),
      .ring_in    (ring[k]),
      .ring_out   (ring[k+1]),
      .run        (run_link),
      .ibuf       (ibuf_link),
      .dbuf       (dbuf_link),
      .stat       (clstat[k])
    );

    assign quarantined[k*CORES_PER_CLUSTER +: CORES_PER_CLUSTER] = clstat[k].quarantined;

    for (genvar j = 0; j < CORES_PER_CLUSTER; j++) begin : g_core
      localparam int C = k * CORES_PER_CLUSTER + j;

      cist_axi_if    core_i ();
      cist_axi_if    core_d ();
      cist_axi_if    net_i ();
      cist_axi_if    net_d ();
      cist_retire_if retire ();

      // Instruction port, core side
      assign core_i.ar_id       = core_i_ar_id_i[C];
      assign core_i.ar_addr     = core_i_ar_addr_i[C];
      assign core_i.ar_len      = core_i_ar_len_i[C];
      assign core_i.ar_size     = core_i_ar_size_i[C];
      assign core_i.ar_burst    = core_i_ar_burst_i[C];
      assign core_i.ar_lock     = core_i_ar_lock_i[C];
      assign core_i.ar_cache    = core_i_ar_cache_i[C];
      assign core_i.ar_prot     = core_i_ar_prot_i[C];
      assign core_i.ar_valid    = core_i_ar_valid_i[C];
      assign core_i_ar_ready_o[C] = core_i.ar_ready;
      assign core_i_r_id_o[C]   = core_i.r_id;
      assign core_i_r_data_o[C] = core_i.r_data;
      assign core_i_r_resp_o[C] = core_i.r_resp;
      assign core_i_r_last_o[C] = core_i.r_last;
      assign core_i_r_valid_o[C] = core_i.r_valid;
      assign core_i.r_ready     = core_i_r_ready_i[C];
      assign core_i.aw_id       = '0;
      assign core_i.aw_addr     = '0;
      assign core_i.aw_len      = '0;
      assign core_i.aw_size     = '0;
      assign core_i.aw_burst    = '0;
      assign core_i.aw_lock     = 1'b0;
      assign core_i.aw_cache    = '0;
      assign core_i.aw_prot     = '0;
      assign core_i.aw_valid    = 1'b0;
      assign core_i.w_data      = '0;
      assign core_i.w_strb      = '0;
      assign core_i.w_last      = 1'b0;
      assign core_i.w_valid     = 1'b0;
      assign core_i.b_ready     = 1'b1;

      // Instruction port, network side
      assign net_i_ar_id_o[C]    = net_i.ar_id;
      assign net_i_ar_addr_o[C]  = net_i.ar_addr;
      assign net_i_ar_len_o[C]   = net_i.ar_len;
      assign net_i_ar_size_o[C]  = net_i.ar_size;
      assign net_i_ar_burst_o[C] = net_i.ar_burst;
      assign net_i_ar_lock_o[C]  = net_i.ar_lock;
      assign net_i_ar_cache_o[C] = net_i.ar_cache;
      assign net_i_ar_prot_o[C]  = net_i.ar_prot;
      assign net_i_ar_valid_o[C] = net_i.ar_valid;
      assign net_i.ar_ready      = net_i_ar_ready_i[C];
      assign net_i.r_id          = net_i_r_id_i[C];
      assign net_i.r_data        = net_i_r_data_i[C];
      assign net_i.r_resp        = net_i_r_resp_i[C];
      assign net_i.r_last        = net_i_r_last_i[C];
      assign net_i.r_valid       = net_i_r_valid_i[C];
      assign net_i_r_ready_o[C]  = net_i.r_ready;
      assign net_i.aw_ready      = 1'b0;
      assign net_i.w_ready       = 1'b0;
      assign net_i.b_id          = '0;
      assign net_i.b_resp        = '0;
      assign net_i.b_valid       = 1'b0;

      // Data port, core side
      assign core_d.ar_id        = core_d_ar_id_i[C];
      assign core_d.ar_addr      = core_d_ar_addr_i[C];
      assign core_d.ar_len       = core_d_ar_len_i[C];
      assign core_d.ar_size      = core_d_ar_size_i[C];
      assign core_d.ar_burst     = core_d_ar_burst_i[C];
      assign core_d.ar_lock      = core_d_ar_lock_i[C];
      assign core_d.ar_cache     = core_d_ar_cache_i[C];
      assign core_d.ar_prot      = core_d_ar_prot_i[C];
      assign core_d.ar_valid     = core_d_ar_valid_i[C];
      assign core_d_ar_ready_o[C] = core_d.ar_ready;
      assign core_d_r_id_o[C]    = core_d.r_id;
      assign core_d_r_data_o[C]  = core_d.r_data;
      assign core_d_r_resp_o[C]  = core_d.r_resp;
      assign core_d_r_last_o[C]  = core_d.r_last;
      assign core_d_r_valid_o[C] = core_d.r_valid;
      assign core_d.r_ready      = core_d_r_ready_i[C];
      assign core_d.aw_id        = core_d_aw_id_i[C];
      assign core_d.aw_addr      = core_d_aw_addr_i[C];
      assign core_d.aw_len       = core_d_aw_len_i[C];
      assign core_d.aw_size      = core_d_aw_size_i[C];
      assign core_d.aw_burst     = core_d_aw_burst_i[C];
      assign core_d.aw_lock      = core_d_aw_lock_i[C];
      assign core_d.aw_cache     = core_d_aw_cache_i[C];
      assign core_d.aw_prot      = core_d_aw_prot_i[C];
      assign core_d.aw_valid     = core_d_aw_valid_i[C];
      assign core_d_aw_ready_o[C] = core_d.aw_ready;
      assign core_d.w_data       = core_d_w_data_i[C];
      assign core_d.w_strb       = core_d_w_strb_i[C];
      assign core_d.w_last       = core_d_w_last_i[C];
      assign core_d.w_valid      = core_d_w_valid_i[C];
      assign core_d_w_ready_o[C] = core_d.w_ready;
      assign core_d_b_id_o[C]    = core_d.b_id;
      assign core_d_b_resp_o[C]  = core_d.b_resp;
      assign core_d_b_valid_o[C] = core_d.b_valid;
      assign core_d.b_ready      = core_d_b_ready_i[C];

      // Data port, network side
      assign net_d_ar_id_o[C]    = net_d.ar_id;
      assign net_d_ar_addr_o[C]  = net_d.ar_addr;
      assign net_d_ar_len_o[C]   = net_d.ar_len;
      assign net_d_ar_size_o[C]  = net_d.ar_size;
      assign net_d_ar_burst_o[C] = net_d.ar_burst;
      assign net_d_ar_lock_o[C]  = net_d.ar_lock;
      assign net_d_ar_cache_o[C] = net_d.ar_cache;
      assign net_d_ar_prot_o[C]  = net_d.ar_prot;
      assign net_d_ar_valid_o[C] = net_d.ar_valid;
      assign net_d.ar_ready      = net_d_ar_ready_i[C];
      assign net_d.r_id          = net_d_r_id_i[C];
      assign net_d.r_data        = net_d_r_data_i[C];
      assign net_d.r_resp        = net_d_r_resp_i[C];
      assign net_d.r_last        = net_d_r_last_i[C];
      assign net_d.r_valid       = net_d_r_valid_i[C];
      assign net_d_r_ready_o[C]  = net_d.r_ready;
      assign net_d_aw_id_o[C]    = net_d.aw_id;
      assign net_d_aw_addr_o[C]  = net_d.aw_addr;
      assign net_d_aw_len_o[C]   = net_d.aw_len;
      assign net_d_aw_size_o[C]  = net_d.aw_size;
      assign net_d_aw_burst_o[C] = net_d.aw_burst;
      assign net_d_aw_lock_o[C]  = net_d.aw_lock;
      assign net_d_aw_cache_o[C] = net_d.aw_cache;
      assign net_d_aw_prot_o[C]  = net_d.aw_prot;
      assign net_d_aw_valid_o[C] = net_d.aw_valid;
      assign net_d.aw_ready      = net_d_aw_ready_i[C];
      assign net_d_w_data_o[C]   = net_d.w_data;
      assign net_d_w_strb_o[C]   = net_d.w_strb;
      assign net_d_w_last_o[C]   = net_d.w_last;
      assign net_d_w_valid_o[C]  = net_d.w_valid;
      assign net_d.w_ready       = net_d_w_ready_i[C];
      assign net_d.b_id          = net_d_b_id_i[C];
      assign net_d.b_resp        = net_d_b_resp_i[C];
      assign net_d.b_valid       = net_d_b_valid_i[C];
      assign net_d_b_ready_o[C]  = net_d.b_ready;

      // Retire trace
      assign retire.valid = core_ret_valid_i[C];
      assign retire.pc    = core_ret_pc_i[C];
      assign retire.rd    = core_ret_rd_i[C];
      assign retire.wen   = core_ret_wen_i[C];
      assign retire.data  = core_ret_data_i[C];

      cist_core_slice #(
        .CORE_ID (C)
      ) u_slice (
        .clk_i            (clk_i),
        .sys_rst_ni       (sys_rst_ni),
        .rst_ni           (mgr_rst_n),
        .run_cfg_i        (run_cfg),
        .core_i           (core_i),
        .core_d           (core_d),
        .net_i            (net_i),
        .net_d            (net_d),
        .retire           (retire),
        .core_rst_no      (core_rst_no[C]),
        .core_test_boot_o (core_test_boot_o[C]),
        .core_boot_addr_o (core_boot_addr_o[C]),
        .claim_req_o      (disp_claim_req_o[C]),
        .claim_gnt_i      (disp_claim_gnt_i[C]),
        .job_req_i        (disp_job_req_i[C]),
        .run              (run_link[j]),
        .ibuf             (ibuf_link[j]),
        .dbuf             (dbuf_link[j])
      );
    end
  end

  assign disp_eligible_o = ~quarantined;

endmodule
