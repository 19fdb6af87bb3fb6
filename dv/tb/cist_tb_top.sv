// ============================================================================
// cist_tb_top.sv : top-level testbench around cist_top
// ============================================================================

module cist_tb_top
  import cist_tb_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 1,
    parameter bit          WRAPPER_EN   = 1'b0
) ();

  localparam int unsigned NUM_CORES = CORES_PER_CLUSTER * NUM_CLUSTERS;
  localparam int unsigned LIB_ID_W = 8;

  // --------------------------------------------------------------------------
  // Clock, resets and global ports
  // --------------------------------------------------------------------------
  logic                             clk;
  logic                             sys_rst_n;
  logic                             mgr_rst_n;

  logic                             apb_psel;
  logic                             apb_penable;
  logic                             apb_pwrite;
  logic [         15:0]             apb_paddr;
  logic [         31:0]             apb_pwdata;
  logic [          3:0]             apb_pstrb;
  logic [          2:0]             apb_pprot;
  logic                             apb_pready;
  logic [         31:0]             apb_prdata;
  logic                             apb_pslverr;
  logic                             irq;

  logic [ LIB_ID_W-1:0]             lib_ar_id;
  logic [         39:0]             lib_ar_addr;
  logic [          7:0]             lib_ar_len;
  logic [          2:0]             lib_ar_size;
  logic [          1:0]             lib_ar_burst;
  logic                             lib_ar_lock;
  logic [          3:0]             lib_ar_cache;
  logic [          2:0]             lib_ar_prot;
  logic                             lib_ar_valid;
  logic                             lib_ar_ready;
  logic [ LIB_ID_W-1:0]             lib_r_id;
  logic [        127:0]             lib_r_data;
  logic [          1:0]             lib_r_resp;
  logic                             lib_r_last;
  logic                             lib_r_valid;
  logic                             lib_r_ready;

  logic [NUM_CORES-1:0]             disp_claim_req;
  logic [NUM_CORES-1:0]             disp_claim_gnt;
  logic [NUM_CORES-1:0]             disp_job_req;
  logic [NUM_CORES-1:0]             disp_eligible;
  logic [NUM_CORES-1:0]             dispatcher_job_req;
  logic [NUM_CORES-1:0]             job_active;
  wire  [NUM_CORES-1:0]             last_retire;
  wire  [NUM_CORES-1:0]             under_test;

  logic [NUM_CORES-1:0]             core_rst_n;
  logic [NUM_CORES-1:0]             core_test_boot;
  logic [NUM_CORES-1:0][39:0]       core_boot_addr;
  wire  [NUM_CORES-1:0][ 1:0]       core_ret_valid;
  wire  [NUM_CORES-1:0][ 1:0][63:0] core_ret_pc;
  wire  [NUM_CORES-1:0][ 1:0][ 4:0] core_ret_rd;
  wire  [NUM_CORES-1:0][ 1:0]       core_ret_wen;
  wire  [NUM_CORES-1:0][ 1:0][63:0] core_ret_data;

  // --------------------------------------------------------------------------
  // Wrapper pins, idle with the wrapper in reset
  // --------------------------------------------------------------------------
  logic                             wrck = 1'b0;
  logic                             wrst_n = 1'b0;
  logic                             wsi = 1'b0;
  logic                             wr_select_wir = 1'b0;
  logic                             wr_capture = 1'b0;
  logic                             wr_shift = 1'b0;
  logic                             wr_update = 1'b0;
  wire                              wso;

  // Claim requests are kept from the dispatcher while set
  bit                               claims_held = 1'b0;

  // --------------------------------------------------------------------------
  // Core AXI ports, both sides
  // --------------------------------------------------------------------------
  wire  [NUM_CORES-1:0][ 3:0]       core_i_ar_id;
  wire  [NUM_CORES-1:0][39:0]       core_i_ar_addr;
  wire  [NUM_CORES-1:0][ 7:0]       core_i_ar_len;
  wire  [NUM_CORES-1:0][ 2:0]       core_i_ar_size;
  wire  [NUM_CORES-1:0][ 1:0]       core_i_ar_burst;
  wire  [NUM_CORES-1:0]             core_i_ar_lock;
  wire  [NUM_CORES-1:0][ 3:0]       core_i_ar_cache;
  wire  [NUM_CORES-1:0][ 2:0]       core_i_ar_prot;
  wire  [NUM_CORES-1:0]             core_i_ar_valid;
  wire  [NUM_CORES-1:0]             core_i_ar_ready;
  wire  [NUM_CORES-1:0][ 3:0]       core_i_r_id;
  wire  [NUM_CORES-1:0][63:0]       core_i_r_data;
  wire  [NUM_CORES-1:0][ 1:0]       core_i_r_resp;
  wire  [NUM_CORES-1:0]             core_i_r_last;
  wire  [NUM_CORES-1:0]             core_i_r_valid;
  wire  [NUM_CORES-1:0]             core_i_r_ready;
  wire  [NUM_CORES-1:0][ 3:0]       core_d_ar_id;
  wire  [NUM_CORES-1:0][39:0]       core_d_ar_addr;
  wire  [NUM_CORES-1:0][ 7:0]       core_d_ar_len;
  wire  [NUM_CORES-1:0][ 2:0]       core_d_ar_size;
  wire  [NUM_CORES-1:0][ 1:0]       core_d_ar_burst;
  wire  [NUM_CORES-1:0]             core_d_ar_lock;
  wire  [NUM_CORES-1:0][ 3:0]       core_d_ar_cache;
  wire  [NUM_CORES-1:0][ 2:0]       core_d_ar_prot;
  wire  [NUM_CORES-1:0]             core_d_ar_valid;
  wire  [NUM_CORES-1:0]             core_d_ar_ready;
  wire  [NUM_CORES-1:0][ 3:0]       core_d_r_id;
  wire  [NUM_CORES-1:0][63:0]       core_d_r_data;
  wire  [NUM_CORES-1:0][ 1:0]       core_d_r_resp;
  wire  [NUM_CORES-1:0]             core_d_r_last;
  wire  [NUM_CORES-1:0]             core_d_r_valid;
  wire  [NUM_CORES-1:0]             core_d_r_ready;
  wire  [NUM_CORES-1:0][ 3:0]       core_d_aw_id;
  wire  [NUM_CORES-1:0][39:0]       core_d_aw_addr;
  wire  [NUM_CORES-1:0][ 7:0]       core_d_aw_len;
  wire  [NUM_CORES-1:0][ 2:0]       core_d_aw_size;
  wire  [NUM_CORES-1:0][ 1:0]       core_d_aw_burst;
  wire  [NUM_CORES-1:0]             core_d_aw_lock;
  wire  [NUM_CORES-1:0][ 3:0]       core_d_aw_cache;
  wire  [NUM_CORES-1:0][ 2:0]       core_d_aw_prot;
  wire  [NUM_CORES-1:0]             core_d_aw_valid;
  wire  [NUM_CORES-1:0]             core_d_aw_ready;
  wire  [NUM_CORES-1:0][63:0]       core_d_w_data;
  wire  [NUM_CORES-1:0][ 7:0]       core_d_w_strb;
  wire  [NUM_CORES-1:0]             core_d_w_last;
  wire  [NUM_CORES-1:0]             core_d_w_valid;
  wire  [NUM_CORES-1:0]             core_d_w_ready;
  wire  [NUM_CORES-1:0][ 3:0]       core_d_b_id;
  wire  [NUM_CORES-1:0][ 1:0]       core_d_b_resp;
  wire  [NUM_CORES-1:0]             core_d_b_valid;
  wire  [NUM_CORES-1:0]             core_d_b_ready;
  wire  [NUM_CORES-1:0][ 3:0]       net_i_ar_id;
  wire  [NUM_CORES-1:0][39:0]       net_i_ar_addr;
  wire  [NUM_CORES-1:0][ 7:0]       net_i_ar_len;
  wire  [NUM_CORES-1:0][ 2:0]       net_i_ar_size;
  wire  [NUM_CORES-1:0][ 1:0]       net_i_ar_burst;
  wire  [NUM_CORES-1:0]             net_i_ar_lock;
  wire  [NUM_CORES-1:0][ 3:0]       net_i_ar_cache;
  wire  [NUM_CORES-1:0][ 2:0]       net_i_ar_prot;
  wire  [NUM_CORES-1:0]             net_i_ar_valid;
  wire  [NUM_CORES-1:0]             net_i_ar_ready;
  wire  [NUM_CORES-1:0][ 3:0]       net_i_r_id;
  wire  [NUM_CORES-1:0][63:0]       net_i_r_data;
  wire  [NUM_CORES-1:0][ 1:0]       net_i_r_resp;
  wire  [NUM_CORES-1:0]             net_i_r_last;
  wire  [NUM_CORES-1:0]             net_i_r_valid;
  wire  [NUM_CORES-1:0]             net_i_r_ready;
  wire  [NUM_CORES-1:0][ 3:0]       net_d_ar_id;
  wire  [NUM_CORES-1:0][39:0]       net_d_ar_addr;
  wire  [NUM_CORES-1:0][ 7:0]       net_d_ar_len;
  wire  [NUM_CORES-1:0][ 2:0]       net_d_ar_size;
  wire  [NUM_CORES-1:0][ 1:0]       net_d_ar_burst;
  wire  [NUM_CORES-1:0]             net_d_ar_lock;
  wire  [NUM_CORES-1:0][ 3:0]       net_d_ar_cache;
  wire  [NUM_CORES-1:0][ 2:0]       net_d_ar_prot;
  wire  [NUM_CORES-1:0]             net_d_ar_valid;
  wire  [NUM_CORES-1:0]             net_d_ar_ready;
  wire  [NUM_CORES-1:0][ 3:0]       net_d_r_id;
  wire  [NUM_CORES-1:0][63:0]       net_d_r_data;
  wire  [NUM_CORES-1:0][ 1:0]       net_d_r_resp;
  wire  [NUM_CORES-1:0]             net_d_r_last;
  wire  [NUM_CORES-1:0]             net_d_r_valid;
  wire  [NUM_CORES-1:0]             net_d_r_ready;
  wire  [NUM_CORES-1:0][ 3:0]       net_d_aw_id;
  wire  [NUM_CORES-1:0][39:0]       net_d_aw_addr;
  wire  [NUM_CORES-1:0][ 7:0]       net_d_aw_len;
  wire  [NUM_CORES-1:0][ 2:0]       net_d_aw_size;
  wire  [NUM_CORES-1:0][ 1:0]       net_d_aw_burst;
  wire  [NUM_CORES-1:0]             net_d_aw_lock;
  wire  [NUM_CORES-1:0][ 3:0]       net_d_aw_cache;
  wire  [NUM_CORES-1:0][ 2:0]       net_d_aw_prot;
  wire  [NUM_CORES-1:0]             net_d_aw_valid;
  wire  [NUM_CORES-1:0]             net_d_aw_ready;
  wire  [NUM_CORES-1:0][63:0]       net_d_w_data;
  wire  [NUM_CORES-1:0][ 7:0]       net_d_w_strb;
  wire  [NUM_CORES-1:0]             net_d_w_last;
  wire  [NUM_CORES-1:0]             net_d_w_valid;
  wire  [NUM_CORES-1:0]             net_d_w_ready;
  wire  [NUM_CORES-1:0][ 3:0]       net_d_b_id;
  wire  [NUM_CORES-1:0][ 1:0]       net_d_b_resp;
  wire  [NUM_CORES-1:0]             net_d_b_valid;
  wire  [NUM_CORES-1:0]             net_d_b_ready;

  initial begin
    clk       = 1'b0;
    sys_rst_n = 1'b0;
    mgr_rst_n = 1'b0;
  end

  always #1 clk = ~clk;

  // Counted on the falling edge so that every model sees one value per rising edge
  always @(negedge clk) cycle++;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  // The library ID width is not fixed at the ports, so the testbench keeps a
  // wider bus and expects zero in the unused bits.
  //
  // The synthesized netlist has no parameters, so CIST_NETLIST builds it
  // without them.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  cist_top #(
`ifndef CIST_NETLIST
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .WRAPPER_EN  (WRAPPER_EN)
`endif
  ) dut (
      .clk_i(clk),
      .sys_rst_ni(sys_rst_n),
      .mgr_rst_ni(mgr_rst_n),
      .apb_psel_i(apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i(apb_pwrite),
      .apb_paddr_i(apb_paddr),
      .apb_pwdata_i(apb_pwdata),
      .apb_pstrb_i(apb_pstrb),
      .apb_pprot_i(apb_pprot),
      .apb_pready_o(apb_pready),
      .apb_prdata_o(apb_prdata),
      .apb_pslverr_o(apb_pslverr),
      .irq_o(irq),
      .lib_ar_id_o(lib_ar_id),
      .lib_ar_addr_o(lib_ar_addr),
      .lib_ar_len_o(lib_ar_len),
      .lib_ar_size_o(lib_ar_size),
      .lib_ar_burst_o(lib_ar_burst),
      .lib_ar_lock_o(lib_ar_lock),
      .lib_ar_cache_o(lib_ar_cache),
      .lib_ar_prot_o(lib_ar_prot),
      .lib_ar_valid_o(lib_ar_valid),
      .lib_ar_ready_i(lib_ar_ready),
      .lib_r_id_i(lib_r_id),
      .lib_r_data_i(lib_r_data),
      .lib_r_resp_i(lib_r_resp),
      .lib_r_last_i(lib_r_last),
      .lib_r_valid_i(lib_r_valid),
      .lib_r_ready_o(lib_r_ready),
      .disp_claim_req_o(disp_claim_req),
      .disp_claim_gnt_i(disp_claim_gnt),
      .disp_job_req_i(disp_job_req),
      .disp_eligible_o(disp_eligible),
      .core_rst_no(core_rst_n),
      .core_test_boot_o(core_test_boot),
      .core_boot_addr_o(core_boot_addr),
      .core_ret_valid_i(core_ret_valid),
      .core_ret_pc_i(core_ret_pc),
      .core_ret_rd_i(core_ret_rd),
      .core_ret_wen_i(core_ret_wen),
      .core_ret_data_i(core_ret_data),
      .core_i_ar_id_i(core_i_ar_id),
      .core_i_ar_addr_i(core_i_ar_addr),
      .core_i_ar_len_i(core_i_ar_len),
      .core_i_ar_size_i(core_i_ar_size),
      .core_i_ar_burst_i(core_i_ar_burst),
      .core_i_ar_lock_i(core_i_ar_lock),
      .core_i_ar_cache_i(core_i_ar_cache),
      .core_i_ar_prot_i(core_i_ar_prot),
      .core_i_ar_valid_i(core_i_ar_valid),
      .core_i_ar_ready_o(core_i_ar_ready),
      .core_i_r_id_o(core_i_r_id),
      .core_i_r_data_o(core_i_r_data),
      .core_i_r_resp_o(core_i_r_resp),
      .core_i_r_last_o(core_i_r_last),
      .core_i_r_valid_o(core_i_r_valid),
      .core_i_r_ready_i(core_i_r_ready),
      .core_d_ar_id_i(core_d_ar_id),
      .core_d_ar_addr_i(core_d_ar_addr),
      .core_d_ar_len_i(core_d_ar_len),
      .core_d_ar_size_i(core_d_ar_size),
      .core_d_ar_burst_i(core_d_ar_burst),
      .core_d_ar_lock_i(core_d_ar_lock),
      .core_d_ar_cache_i(core_d_ar_cache),
      .core_d_ar_prot_i(core_d_ar_prot),
      .core_d_ar_valid_i(core_d_ar_valid),
      .core_d_ar_ready_o(core_d_ar_ready),
      .core_d_r_id_o(core_d_r_id),
      .core_d_r_data_o(core_d_r_data),
      .core_d_r_resp_o(core_d_r_resp),
      .core_d_r_last_o(core_d_r_last),
      .core_d_r_valid_o(core_d_r_valid),
      .core_d_r_ready_i(core_d_r_ready),
      .core_d_aw_id_i(core_d_aw_id),
      .core_d_aw_addr_i(core_d_aw_addr),
      .core_d_aw_len_i(core_d_aw_len),
      .core_d_aw_size_i(core_d_aw_size),
      .core_d_aw_burst_i(core_d_aw_burst),
      .core_d_aw_lock_i(core_d_aw_lock),
      .core_d_aw_cache_i(core_d_aw_cache),
      .core_d_aw_prot_i(core_d_aw_prot),
      .core_d_aw_valid_i(core_d_aw_valid),
      .core_d_aw_ready_o(core_d_aw_ready),
      .core_d_w_data_i(core_d_w_data),
      .core_d_w_strb_i(core_d_w_strb),
      .core_d_w_last_i(core_d_w_last),
      .core_d_w_valid_i(core_d_w_valid),
      .core_d_w_ready_o(core_d_w_ready),
      .core_d_b_id_o(core_d_b_id),
      .core_d_b_resp_o(core_d_b_resp),
      .core_d_b_valid_o(core_d_b_valid),
      .core_d_b_ready_i(core_d_b_ready),
      .net_i_ar_id_o(net_i_ar_id),
      .net_i_ar_addr_o(net_i_ar_addr),
      .net_i_ar_len_o(net_i_ar_len),
      .net_i_ar_size_o(net_i_ar_size),
      .net_i_ar_burst_o(net_i_ar_burst),
      .net_i_ar_lock_o(net_i_ar_lock),
      .net_i_ar_cache_o(net_i_ar_cache),
      .net_i_ar_prot_o(net_i_ar_prot),
      .net_i_ar_valid_o(net_i_ar_valid),
      .net_i_ar_ready_i(net_i_ar_ready),
      .net_i_r_id_i(net_i_r_id),
      .net_i_r_data_i(net_i_r_data),
      .net_i_r_resp_i(net_i_r_resp),
      .net_i_r_last_i(net_i_r_last),
      .net_i_r_valid_i(net_i_r_valid),
      .net_i_r_ready_o(net_i_r_ready),
      .net_d_ar_id_o(net_d_ar_id),
      .net_d_ar_addr_o(net_d_ar_addr),
      .net_d_ar_len_o(net_d_ar_len),
      .net_d_ar_size_o(net_d_ar_size),
      .net_d_ar_burst_o(net_d_ar_burst),
      .net_d_ar_lock_o(net_d_ar_lock),
      .net_d_ar_cache_o(net_d_ar_cache),
      .net_d_ar_prot_o(net_d_ar_prot),
      .net_d_ar_valid_o(net_d_ar_valid),
      .net_d_ar_ready_i(net_d_ar_ready),
      .net_d_r_id_i(net_d_r_id),
      .net_d_r_data_i(net_d_r_data),
      .net_d_r_resp_i(net_d_r_resp),
      .net_d_r_last_i(net_d_r_last),
      .net_d_r_valid_i(net_d_r_valid),
      .net_d_r_ready_o(net_d_r_ready),
      .net_d_aw_id_o(net_d_aw_id),
      .net_d_aw_addr_o(net_d_aw_addr),
      .net_d_aw_len_o(net_d_aw_len),
      .net_d_aw_size_o(net_d_aw_size),
      .net_d_aw_burst_o(net_d_aw_burst),
      .net_d_aw_lock_o(net_d_aw_lock),
      .net_d_aw_cache_o(net_d_aw_cache),
      .net_d_aw_prot_o(net_d_aw_prot),
      .net_d_aw_valid_o(net_d_aw_valid),
      .net_d_aw_ready_i(net_d_aw_ready),
      .net_d_w_data_o(net_d_w_data),
      .net_d_w_strb_o(net_d_w_strb),
      .net_d_w_last_o(net_d_w_last),
      .net_d_w_valid_o(net_d_w_valid),
      .net_d_w_ready_i(net_d_w_ready),
      .net_d_b_id_i(net_d_b_id),
      .net_d_b_resp_i(net_d_b_resp),
      .net_d_b_valid_i(net_d_b_valid),
      .net_d_b_ready_o(net_d_b_ready),
      .wrck_i(wrck),
      .wrst_ni(wrst_n),
      .wsi_i(wsi),
      .wso_o(wso),
      .wr_select_wir_i(wr_select_wir),
      .wr_capture_i(wr_capture),
      .wr_shift_i(wr_shift),
      .wr_update_i(wr_update)
  );
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

  // --------------------------------------------------------------------------
  // Models outside the block
  // --------------------------------------------------------------------------
  cist_tb_apb apb (
      .clk_i(clk),
      .rst_ni(sys_rst_n),
      .psel_o(apb_psel),
      .penable_o(apb_penable),
      .pwrite_o(apb_pwrite),
      .paddr_o(apb_paddr),
      .pwdata_o(apb_pwdata),
      .pstrb_o(apb_pstrb),
      .pprot_o(apb_pprot),
      .pready_i(apb_pready),
      .prdata_i(apb_prdata),
      .pslverr_i(apb_pslverr)
  );

  cist_tb_dram #(
      .ID_W(LIB_ID_W)
  ) dram (
      .clk_i(clk),
      .sys_rst_ni(sys_rst_n),
      .mgr_rst_ni(mgr_rst_n),
      .ar_id_i(lib_ar_id),
      .ar_addr_i(lib_ar_addr),
      .ar_len_i(lib_ar_len),
      .ar_size_i(lib_ar_size),
      .ar_burst_i(lib_ar_burst),
      .ar_valid_i(lib_ar_valid),
      .ar_ready_o(lib_ar_ready),
      .r_id_o(lib_r_id),
      .r_data_o(lib_r_data),
      .r_resp_o(lib_r_resp),
      .r_last_o(lib_r_last),
      .r_valid_o(lib_r_valid),
      .r_ready_i(lib_r_ready)
  );

  assign disp_job_req = dispatcher_job_req | last_retire;

  cist_tb_dispatcher #(
      .NUM_CORES(NUM_CORES)
  ) disp (
      .clk_i(clk),
      .sys_rst_ni(sys_rst_n),
      .mgr_rst_ni(mgr_rst_n),
      .claim_req_i(disp_claim_req & ~{NUM_CORES{claims_held}}),
      .eligible_i(disp_eligible),
      .core_rst_ni(core_rst_n),
      .test_boot_i(core_test_boot),
      .inject_i(last_retire),
      .job_req_i(disp_job_req),
      .claim_gnt_o(disp_claim_gnt),
      .job_req_o(dispatcher_job_req),
      .job_active_o(job_active)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    cist_tb_axi_if core_i ();
    cist_tb_axi_if core_d ();
    cist_tb_axi_if net_i ();
    cist_tb_axi_if net_d ();

    // Instruction port, core side
    assign core_i_ar_id[c] = core_i.ar_id;
    assign core_i_ar_addr[c] = core_i.ar_addr;
    assign core_i_ar_len[c] = core_i.ar_len;
    assign core_i_ar_size[c] = core_i.ar_size;
    assign core_i_ar_burst[c] = core_i.ar_burst;
    assign core_i_ar_lock[c] = core_i.ar_lock;
    assign core_i_ar_cache[c] = core_i.ar_cache;
    assign core_i_ar_prot[c] = core_i.ar_prot;
    assign core_i_ar_valid[c] = core_i.ar_valid;
    assign core_i.ar_ready = core_i_ar_ready[c];
    assign core_i.r_id = core_i_r_id[c];
    assign core_i.r_data = core_i_r_data[c];
    assign core_i.r_resp = core_i_r_resp[c];
    assign core_i.r_last = core_i_r_last[c];
    assign core_i.r_valid = core_i_r_valid[c];
    assign core_i_r_ready[c] = core_i.r_ready;

    // Data port, core side
    assign core_d_ar_id[c] = core_d.ar_id;
    assign core_d_ar_addr[c] = core_d.ar_addr;
    assign core_d_ar_len[c] = core_d.ar_len;
    assign core_d_ar_size[c] = core_d.ar_size;
    assign core_d_ar_burst[c] = core_d.ar_burst;
    assign core_d_ar_lock[c] = core_d.ar_lock;
    assign core_d_ar_cache[c] = core_d.ar_cache;
    assign core_d_ar_prot[c] = core_d.ar_prot;
    assign core_d_ar_valid[c] = core_d.ar_valid;
    assign core_d.ar_ready = core_d_ar_ready[c];
    assign core_d.r_id = core_d_r_id[c];
    assign core_d.r_data = core_d_r_data[c];
    assign core_d.r_resp = core_d_r_resp[c];
    assign core_d.r_last = core_d_r_last[c];
    assign core_d.r_valid = core_d_r_valid[c];
    assign core_d_r_ready[c] = core_d.r_ready;
    assign core_d_aw_id[c] = core_d.aw_id;
    assign core_d_aw_addr[c] = core_d.aw_addr;
    assign core_d_aw_len[c] = core_d.aw_len;
    assign core_d_aw_size[c] = core_d.aw_size;
    assign core_d_aw_burst[c] = core_d.aw_burst;
    assign core_d_aw_lock[c] = core_d.aw_lock;
    assign core_d_aw_cache[c] = core_d.aw_cache;
    assign core_d_aw_prot[c] = core_d.aw_prot;
    assign core_d_aw_valid[c] = core_d.aw_valid;
    assign core_d.aw_ready = core_d_aw_ready[c];
    assign core_d_w_data[c] = core_d.w_data;
    assign core_d_w_strb[c] = core_d.w_strb;
    assign core_d_w_last[c] = core_d.w_last;
    assign core_d_w_valid[c] = core_d.w_valid;
    assign core_d.w_ready = core_d_w_ready[c];
    assign core_d.b_id = core_d_b_id[c];
    assign core_d.b_resp = core_d_b_resp[c];
    assign core_d.b_valid = core_d_b_valid[c];
    assign core_d_b_ready[c] = core_d.b_ready;

    // Instruction port, network side
    assign net_i.ar_id = net_i_ar_id[c];
    assign net_i.ar_addr = net_i_ar_addr[c];
    assign net_i.ar_len = net_i_ar_len[c];
    assign net_i.ar_size = net_i_ar_size[c];
    assign net_i.ar_burst = net_i_ar_burst[c];
    assign net_i.ar_lock = net_i_ar_lock[c];
    assign net_i.ar_cache = net_i_ar_cache[c];
    assign net_i.ar_prot = net_i_ar_prot[c];
    assign net_i.ar_valid = net_i_ar_valid[c];
    assign net_i_ar_ready[c] = net_i.ar_ready;
    assign net_i_r_id[c] = net_i.r_id;
    assign net_i_r_data[c] = net_i.r_data;
    assign net_i_r_resp[c] = net_i.r_resp;
    assign net_i_r_last[c] = net_i.r_last;
    assign net_i_r_valid[c] = net_i.r_valid;
    assign net_i.r_ready = net_i_r_ready[c];

    // Data port, network side
    assign net_d.ar_id = net_d_ar_id[c];
    assign net_d.ar_addr = net_d_ar_addr[c];
    assign net_d.ar_len = net_d_ar_len[c];
    assign net_d.ar_size = net_d_ar_size[c];
    assign net_d.ar_burst = net_d_ar_burst[c];
    assign net_d.ar_lock = net_d_ar_lock[c];
    assign net_d.ar_cache = net_d_ar_cache[c];
    assign net_d.ar_prot = net_d_ar_prot[c];
    assign net_d.ar_valid = net_d_ar_valid[c];
    assign net_d_ar_ready[c] = net_d.ar_ready;
    assign net_d_r_id[c] = net_d.r_id;
    assign net_d_r_data[c] = net_d.r_data;
    assign net_d_r_resp[c] = net_d.r_resp;
    assign net_d_r_last[c] = net_d.r_last;
    assign net_d_r_valid[c] = net_d.r_valid;
    assign net_d.r_ready = net_d_r_ready[c];
    assign net_d.aw_id = net_d_aw_id[c];
    assign net_d.aw_addr = net_d_aw_addr[c];
    assign net_d.aw_len = net_d_aw_len[c];
    assign net_d.aw_size = net_d_aw_size[c];
    assign net_d.aw_burst = net_d_aw_burst[c];
    assign net_d.aw_lock = net_d_aw_lock[c];
    assign net_d.aw_cache = net_d_aw_cache[c];
    assign net_d.aw_prot = net_d_aw_prot[c];
    assign net_d.aw_valid = net_d_aw_valid[c];
    assign net_d_aw_ready[c] = net_d.aw_ready;
    assign net_d.w_data = net_d_w_data[c];
    assign net_d.w_strb = net_d_w_strb[c];
    assign net_d.w_last = net_d_w_last[c];
    assign net_d.w_valid = net_d_w_valid[c];
    assign net_d_w_ready[c] = net_d.w_ready;
    assign net_d_b_id[c] = net_d.b_id;
    assign net_d_b_resp[c] = net_d.b_resp;
    assign net_d_b_valid[c] = net_d.b_valid;
    assign net_d.b_ready = net_d_b_ready[c];

    cist_tb_core #(
        .CORE(c)
    ) core (
        .clk_i(clk),
        .sys_rst_ni(sys_rst_n),
        .mgr_rst_ni(mgr_rst_n),
        .rst_ni(core_rst_n[c]),
        .test_boot_i(core_test_boot[c]),
        .boot_addr_i(core_boot_addr[c]),
        .ret_valid_o(core_ret_valid[c]),
        .ret_pc_o(core_ret_pc[c]),
        .ret_rd_o(core_ret_rd[c]),
        .ret_wen_o(core_ret_wen[c]),
        .ret_data_o(core_ret_data[c]),
        .claim_req_i(disp_claim_req[c]),
        .claim_gnt_i(disp_claim_gnt[c]),
        .job_req_i(disp_job_req[c]),
        .eligible_i(disp_eligible[c]),
        .job_active_i(job_active[c]),
        .last_retire_o(last_retire[c]),
        .under_test_o(under_test[c]),
        .ibus(core_i),
        .dbus(core_d)
    );

    cist_tb_net #(
        .CORE     (c),
        .DATA_PORT(1'b0)
    ) sink_i (
        .clk_i(clk),
        .sys_rst_ni(sys_rst_n),
        .grant_i(disp_claim_gnt[c]),
        .eligible_i(disp_eligible[c]),
        .core_rst_ni(core_rst_n[c]),
        .under_test_i(under_test[c]),
        .core(core_i),
        .net(net_i)
    );

    cist_tb_net #(
        .CORE     (c),
        .DATA_PORT(1'b1)
    ) sink_d (
        .clk_i(clk),
        .sys_rst_ni(sys_rst_n),
        .grant_i(disp_claim_gnt[c]),
        .eligible_i(disp_eligible[c]),
        .core_rst_ni(core_rst_n[c]),
        .under_test_i(under_test[c]),
        .core(core_d),
        .net(net_d)
    );
  end

  // --------------------------------------------------------------------------
  // Expected state kept by the test steps
  // --------------------------------------------------------------------------
  logic        [ 2:0] desc_expected       [256];
  bit                 desc_used           [256];
  int unsigned        desc_snippet        [256];
  logic        [31:0] irq_enable = 32'h7F;

  // --------------------------------------------------------------------------
  // Start, reset and finish
  // --------------------------------------------------------------------------
  task automatic begin_test(string name, longint unsigned seed_value, longint unsigned limit);
    test_name = name;
    base_seed = seed_value;
    fork
      begin
        while (cycle < limit) settle(1000);
        tb_error($sformatf("watchdog: %0d cycles", limit));
        finish();
      end
    join_none
  endtask

  task automatic settle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Both resets for a few cycles, then the state every output must show
  task automatic power_on();
    sys_rst_n <= 1'b0;
    mgr_rst_n <= 1'b0;
    settle(8);
    sys_rst_n <= 1'b1;
    mgr_rst_n <= 1'b1;
    settle(1);
    check_reset_outputs();
    foreach (desc_used[i]) begin
      desc_used[i]     = 1'b0;
      desc_expected[i] = DESC_NEW;
    end
    if (sb != null) sb.system_reset();
  endtask

  // Holds one reset low in mid-traffic and releases it together with a
  // data-port read of one core. The APB read either starts in the first cycle
  // after the reset or is already waiting in its access phase.
  task automatic reset_pulse(bit manager_only, int unsigned cycles, int unsigned kick_core,
                             bit apb_across = 1'b0);
    cist_tb_core_cfg        settings = core_cfg(kick_core);
    cist_tb_net_cfg         sink = net_cfg(kick_core, 1'b1);
    int unsigned            ready = sink.ready_percent;
    longint unsigned        release_cycle;
    logic            [31:0] data;
    bit                     slverr;

    sink.ready_percent = 100;
    if (manager_only) mgr_rst_n <= 1'b0;
    else sys_rst_n <= 1'b0;
    release_cycle       = cycle + longint'(cycles);
    settings.kick_cycle = release_cycle;
    fork
      begin
        settle(cycles);
        if (manager_only) mgr_rst_n <= 1'b1;
        else sys_rst_n <= 1'b1;
      end
      begin
        if (apb_across) begin
          settle(2);
          apb.transfer(1'b0, REG_CTRL, 32'h0, 4'h0, data, slverr);
          tb_check(
              data == 32'h0 && !slverr && apb.last_done > release_cycle &&
                   apb.last_done <= release_cycle + 2,
              $sformatf(
              "CTRL read across the reset: %h, PSLVERR %0d, done at %0d, released at %0d",
              data,
              slverr,
              apb.last_done,
              release_cycle
              ));
        end else begin
          // Queued one cycle early, so that its setup phase is the first cycle out of reset
          settle(cycles - 1);
          apb.read(REG_ID, data);
          tb_check(data == ID_VALUE && apb.last_waits == 0 && apb.last_done == release_cycle + 2,
                   $sformatf(
                   "first-cycle read of ID: %h, %0d wait states, done at %0d, released at %0d",
                   data,
                   apb.last_waits,
                   apb.last_done,
                   release_cycle
                   ));
        end
      end
    join
    tb_check(settings.kick_taken_cycle == release_cycle + 1, $sformatf(
             "core %0d: first-cycle AR taken at %0d, released at %0d",
             kick_core,
             settings.kick_taken_cycle,
             release_cycle
             ));
    sink.ready_percent = ready;
    if (!manager_only) begin
      check_reset_outputs();
      foreach (desc_used[i]) desc_used[i] = 1'b0;
      sb.system_reset();
    end else begin
      sb.manager_reset();
    end
  endtask

  task automatic check_reset_outputs();
    tb_check(disp_claim_req == '0, $sformatf("claim request %h after reset", disp_claim_req));
    tb_check(disp_eligible == '1, $sformatf("eligible %h after reset", disp_eligible));
    tb_check(core_rst_n == '1, $sformatf("core reset %h after reset", core_rst_n));
    tb_check(core_test_boot == '0, $sformatf("test boot %h after reset", core_test_boot));
    tb_check(!lib_ar_valid && !irq && !wso, "library AR, interrupt or WSO set after reset");
  endtask

  task automatic finish();
    logic [31:0] value;
    disp.report();
    $display("verdicts: %0d pass, %0d mismatch, %0d hang, %0d errant",
             sb.verdicts_by_cause[CAUSE_PASS], sb.verdicts_by_cause[CAUSE_MISMATCH],
             sb.verdicts_by_cause[CAUSE_HANG], sb.verdicts_by_cause[CAUSE_ERRANT]);
    $display("library: %0d ARs, %0d beats, at most %0d bursts outstanding", dram.total_ars,
             dram.total_beats, dram.max_outstanding);
    tb_check(
        sb.model.signature_errors == 0, $sformatf(
        "reference model saw %0d signatures that contradict their cause", sb.model.signature_errors
        ));
    tb_finish();
  endtask

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  task automatic load_library(string path);
    snippet_library = new();
    if (!snippet_library.load(path)) begin
      tb_error("library did not load");
      tb_finish();
    end
    sb = new(NUM_CORES);
    foreach (snippet_library.snippets[i])
      sb.model.set_golden(8'(i), snippet_library.snippets[i].golden);
  endtask

  task automatic configure(int unsigned window_len, int unsigned pulse = 16);
    apb.write(REG_TEST_BASE_LO, TEST_BASE[31:0]);
    apb.write(REG_TEST_BASE_HI, 32'(TEST_BASE[39:32]));
    apb.write(REG_SCR_BASE_LO, SCR_BASE[31:0]);
    apb.write(REG_SCR_BASE_HI, 32'(SCR_BASE[39:32]));
    apb.write(REG_WINDOW_LEN, window_len);
    apb.write(REG_RST_PULSE, pulse);
    apb.write(REG_IRQ_ENABLE, irq_enable);
    rst_pulse = pulse;
    apb.expect_read(REG_TEST_BASE_LO, TEST_BASE[31:0], 32'hFFFF_FFFF, "TEST_BASE_LO");
    apb.expect_read(REG_SCR_BASE_LO, SCR_BASE[31:0], 32'hFFFF_FFFF, "SCR_BASE_LO");
    apb.expect_read(REG_WINDOW_LEN, window_len, 32'hFFFF_FFFF, "WINDOW_LEN");
    apb.expect_read(REG_RST_PULSE, pulse, 32'hFFFF_FFFF, "RST_PULSE");
  endtask

  // Places a snippet in DRAM and writes its descriptor
  task automatic install(int unsigned descriptor, int unsigned snippet_index, bit enable = 1'b1,
                         bit illegal = 1'b0);
    cist_tb_snippet snippet = snippet_library.find(snippet_index);
    logic [39:0]    addr    = image_addr(descriptor);
    if (snippet == null) begin
      tb_error($sformatf("no snippet %0d in the library", snippet_index));
      return;
    end
    if (illegal) addr = addr + 40'h40;
    else dram.add_image(descriptor, addr, snippet);
    write_descriptor(descriptor, addr, snippet.length, snippet.crc, enable);
    desc_used[descriptor]    = 1'b1;
    desc_snippet[descriptor] = snippet_index;
    sb.model.set_golden(8'(snippet_index), snippet.golden);
    desc_expected[descriptor] = illegal ? DESC_BAD_DESC : DESC_GOOD;
  endtask

  task automatic write_descriptor(int unsigned descriptor, logic [39:0] addr, int unsigned length,
                                  logic [31:0] crc, bit enable);
    logic [15:0] base = REG_DESC + 16'(16 * descriptor);
    apb.write(base, addr[31:0]);
    apb.write(base + 16'd4, {3'b000, 13'(length), 8'h00, addr[39:32]});
    apb.write(base + 16'd8, crc);
    apb.write(base + 16'd12, 32'(enable));
    apb.expect_read(base, addr[31:0], 32'hFFFF_FFFF, "descriptor word 0");
    apb.expect_read(base + 16'd4, {3'b000, 13'(length), 8'h00, addr[39:32]}, 32'h1FFF_00FF,
                    "descriptor word 1");
    apb.expect_read(base + 16'd8, crc, 32'hFFFF_FFFF, "descriptor word 2");
    apb.expect_read(base + 16'd12, {25'd0, DESC_NEW, 3'b000, enable}, 32'h0000_0071,
                    "descriptor word 3");
  endtask

  task automatic program_rotation(int unsigned order[$]);
    foreach (order[i]) apb.write(REG_ROT_TABLE + 16'(4 * i), order[i]);
    apb.write(REG_ROT_LEN, order.size());
  endtask

  // --------------------------------------------------------------------------
  // Epochs
  // --------------------------------------------------------------------------
  task automatic open_epoch(bit automatic_epochs = 1'b0);
    logic [31:0] status;
    apb.write(REG_CTRL,
              CTRL_TEST_EN | (automatic_epochs ? CTRL_EPOCH_AUTO : 32'h0) | CTRL_EPOCH_OPEN);
    sb.open_epoch();
    apb.read(REG_STATUS, status);
    tb_check(status[0] && status[7:4] == 4'(sb.epoch_tag), $sformatf(
             "STATUS %h after the open, expected epoch %0d open", status, sb.epoch_tag));
  endtask

  // Polls STATUS until the epoch has closed and its bitmaps have been swapped
  task automatic wait_epoch_closed(longint unsigned timeout, bit expect_complete = 1'b1);
    logic            [31:0] status;
    logic            [31:0] pending;
    longint unsigned        start = cycle;
    do begin
      settle(200);
      apb.read(REG_STATUS, status);
      if (cycle - start > timeout) begin
        tb_error($sformatf("epoch %0d still open after %0d cycles", sb.epoch_tag, timeout));
        return;
      end
    end while (status[0]);
    sb.close_epoch(expect_complete ? cist_ref_pkg::CLOSE_COMPLETE : cist_ref_pkg::CLOSE_DEADLINE);
    $display("epoch %0d closed after %0d cycles", sb.epoch_tag, cycle - start);
  endtask

  // --------------------------------------------------------------------------
  // Results read over APB against the reference model
  // --------------------------------------------------------------------------
  task automatic check_log();
    logic [31:0] status;
    logic [31:0] meta;
    logic [31:0] counts;
    logic [31:0] sig_lo;
    logic [31:0] sig_hi;
    logic [31:0] cycles;
    int unsigned entries;
    cist_ref_pkg::log_entry_t expected[$];
    run_record_t run;
    bit found;

    expected = sb.model.log;
    apb.read(REG_LOG_STATUS, status);
    entries = status[7:0];
    tb_check(entries == expected.size() && status[31:16] == 16'(sb.model.log_lost), $sformatf(
             "LOG_STATUS %h, expected %0d entries and %0d lost",
             status,
             expected.size(),
             sb.model.log_lost
             ));
    for (int unsigned i = 0; i < entries; i++) begin
      apb.read(REG_LOG_META, meta);
      apb.read(REG_LOG_COUNTS, counts);
      apb.read(REG_LOG_SIG_LO, sig_lo);
      apb.read(REG_LOG_SIG_HI, sig_hi);
      apb.read(REG_LOG_CYCLES, cycles);
      apb.write(REG_LOG_POP, 32'h1);
      found = 1'b0;
      foreach (expected[j]) begin
        if (expected[j].core == meta[5:0] && expected[j].snippet == meta[13:6] &&
            expected[j].epoch == meta[17:14] && expected[j].cause == meta[19:18] &&
            expected[j].cls == meta[21:20] && expected[j].signature == {sig_hi, sig_lo}) begin
          found = 1'b1;
          expected.delete(j);
          break;
        end
      end
      tb_check(found, $sformatf(
               "log entry core %0d snippet %0d epoch %0d cause %0d class %0d sig %h not predicted",
               meta[5:0],
               meta[13:6],
               meta[17:14],
               meta[19:18],
               meta[21:20],
               {
                 sig_hi, sig_lo
               }
               ));
      if (found && sb.find_run(
              meta[5:0], meta[13:6], meta[17:14], cause_e'(meta[19:18]), {sig_hi, sig_lo}, run
          )) begin
        tb_check(
            counts[19:0] == run.retired[19:0], $sformatf(
            "log entry of core %0d: %0d retired, expected %0d", run.core, counts[19:0], run.retired
            ));
        if (run.cycles_known)
          tb_check(
              cycles[21:0] == run.cycles[21:0], $sformatf(
              "log entry of core %0d: %0d cycles, expected %0d", run.core, cycles[21:0], run.cycles
              ));
        else
          tb_check(cycles[21:0] != 0 && cycles[21:0] <= run.cycle_limit[21:0], $sformatf(
                   "log entry of core %0d: %0d cycles, limit %0d",
                   run.core,
                   cycles[21:0],
                   run.cycle_limit
                   ));
      end
    end
    foreach (expected[j])
      tb_error($sformatf(
               "predicted log entry core %0d snippet %0d cause %0d class %0d missing",
               expected[j].core,
               expected[j].snippet,
               expected[j].cause,
               expected[j].cls
               ));
    sb.model.log.delete();
    apb.expect_read(REG_LOG_STATUS, 32'h0, 32'h0000_00FF, "LOG_STATUS after draining");
    if (sb.model.log_lost == 0) apb.expect_read(REG_LOG_META, 32'h0, 32'hFFFF_FFFF, "LOG_META");
  endtask

  task automatic check_bitmaps(bit previous);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] expected;
    for (int unsigned d = 0; d < 256; d++) begin
      if (!desc_used[d]) continue;
      apb.write(REG_PASS_SEL, {23'd0, previous, 8'(d)});
      apb.read(REG_PASS_LO, low);
      apb.read(REG_PASS_HI, high);
      expected = sb.model.pass_row(d, previous);
      tb_check({high, low} == expected, $sformatf(
               "%s pass bitmap of snippet %0d: %h, expected %h",
               previous ? "previous" : "current",
               d,
               {
                 high, low
               },
               expected
               ));
    end
  endtask

  task automatic quarantine_set(int unsigned core);
    apb.write(REG_QUAR_SET, core);
    sb.model.quarantine_set(core);
  endtask

  task automatic quarantine_clear(int unsigned core);
    apb.write(REG_QUAR_CLR, core);
    sb.model.quarantine_clear(core);
  endtask

  task automatic check_quarantine();
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] expected = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) expected[c] = sb.model.quarantined(c);
    apb.read(REG_QUAR_LO, low);
    apb.read(REG_QUAR_HI, high);
    tb_check({high, low} == expected, $sformatf("quarantine %h, expected %h", {high, low}, expected
             ));
    tb_check(disp_eligible == ~expected[NUM_CORES-1:0], $sformatf(
             "eligible %h with quarantine %h", disp_eligible, expected));
  endtask

  task automatic check_descriptors();
    logic          [31:0] word;
    logic          [ 2:0] expected;
    cist_tb_region        region;
    for (int unsigned d = 0; d < 256; d++) begin
      if (!desc_used[d]) continue;
      apb.read(REG_DESC + 16'(16 * d) + 16'd12, word);
      // An image the rotation never reached keeps its NEW status
      expected = desc_expected[d];
      region   = region_of(d);
      if (region != null && region.fetches == 0) expected = DESC_NEW;
      tb_check(word[6:4] == expected, $sformatf(
               "descriptor %0d status %0d, expected %0d", d, word[6:4], expected));
      if (expected != DESC_GOOD && expected != DESC_NEW) sb.model.image_bad();
    end
  endtask

  // Interrupt causes against the model, then cleared in both. A dropped retry
  // cannot be seen at the ports, so RETRY_DROP is left out.
  task automatic check_irq();
    logic [31:0] status;
    logic [31:0] mask = 32'h3F;
    apb.read(REG_IRQ_STATUS, status);
    tb_check((status & mask) == (sb.model.irq_status & mask), $sformatf(
             "IRQ_STATUS %h, expected %h under mask %h", status, sb.model.irq_status, mask));
    tb_check(irq == |(status & irq_enable), $sformatf("irq_o %0d with IRQ_STATUS %h", irq, status));
    apb.write(REG_IRQ_STATUS, status);
    apb.expect_read(REG_IRQ_STATUS, 32'h0, 32'h7F, "IRQ_STATUS after clearing");
    sb.model.irq_clear(status);
  endtask

  task automatic check_results(bit previous = 1'b1);
    check_descriptors();
    check_log();
    check_bitmaps(previous);
    check_quarantine();
    check_irq();
  endtask

  // --------------------------------------------------------------------------
  // Traffic settings
  // --------------------------------------------------------------------------
  task automatic set_job_load(int unsigned percent, int unsigned mean_job = 400,
                              int unsigned traffic = 10);
    cist_tb_core_cfg settings;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      settings                 = core_cfg(c);
      disp.load_percent[c]     = percent;
      disp.mean_job[c]         = mean_job;
      settings.traffic_percent = traffic;
    end
    disp.restart_arrivals();
  endtask

  // Idle gap between jobs that leaves room for twice the longest run of the library
  function automatic int unsigned idle_gap();
    int unsigned longest = 0;
    foreach (snippet_library.snippets[i])
    if (snippet_library.snippets[i].retire_count > longest)
      longest = snippet_library.snippets[i].retire_count;
    return 2 * (3 * longest + 400);
  endfunction

  task automatic set_job_load_for_runs(int unsigned percent, int unsigned traffic = 10);
    int unsigned mean_job = idle_gap() * percent / (100 - percent);
    set_job_load(percent, mean_job, traffic);
    $display("jobs: %0d%% load, mean job %0d cycles", percent, mean_job);
  endtask

  task automatic set_network_latency(int unsigned low, int unsigned high, int unsigned ready,
                                     int unsigned gaps);
    cist_tb_net_cfg settings;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int port = 0; port < 2; port++) begin
        settings               = net_cfg(c, port[0]);
        settings.latency_min   = low;
        settings.latency_max   = high;
        settings.ready_percent = ready;
        settings.gap_percent   = gaps;
      end
    end
  endtask

  // Every core left in service passed every snippet; fenced cores may have passed some
  task automatic expect_all_passed(int unsigned descriptors[$]);
    logic [63:0] all = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) all[c] = !sb.model.quarantined(c);
    foreach (descriptors[i])
      tb_check((sb.model.pass_row(descriptors[i], 1'b1) & all) == all, $sformatf(
               "reference model: snippet %0d passed on %h only",
               descriptors[i],
               sb.model.pass_row(
                   descriptors[i], 1'b1
               )
               ));
  endtask
endmodule
