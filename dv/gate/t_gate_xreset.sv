// ============================================================================
// t_gate_xreset.sv : control outputs known after reset from X
// ============================================================================

module t_gate_xreset #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam real WRCK_HALF = 18.5;
  localparam int unsigned WRAPPER_RESET_EDGES = 4;
  localparam int unsigned CHECK_CYCLES = 20_000;
  localparam int unsigned ACCESS_GAP = 997;

  cist_tb_top #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .WRAPPER_EN  (1'b1)
  ) tb ();

  always #(WRCK_HALF) tb.wrck = ~tb.wrck;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  bit              checking = 1'b0;
  longint unsigned first_unknown   [string];
  int unsigned     unknown_cycles  [string];

  function automatic void expect_known(string name, logic [63:0] value);
    tb_check(!$isunknown(value), $sformatf("%s is %b", name, value));
    if ($isunknown(value)) begin
      if (!first_unknown.exists(name)) first_unknown[name] = cycle;
      unknown_cycles[name]++;
    end
  endfunction

  // Sampled between rising edges, so that every cycle is seen once
  always @(negedge tb.clk) begin
    if (checking) begin
      expect_known("disp_claim_req_o", 64'(tb.disp_claim_req));
      expect_known("core_rst_no", 64'(tb.core_rst_n));
      expect_known("core_test_boot_o", 64'(tb.core_test_boot));
      expect_known("disp_eligible_o", 64'(tb.disp_eligible));
      expect_known("apb_pready_o", 64'(tb.apb_pready));
      expect_known("apb_pslverr_o", 64'(tb.apb_pslverr));
      expect_known("irq_o", 64'(tb.irq));
      expect_known("lib_ar_valid_o", 64'(tb.lib_ar_valid));
      expect_known("lib_r_ready_o", 64'(tb.lib_r_ready));
      expect_known("core_i_ar_ready_o", 64'(tb.core_i_ar_ready));
      expect_known("core_i_r_valid_o", 64'(tb.core_i_r_valid));
      expect_known("core_d_ar_ready_o", 64'(tb.core_d_ar_ready));
      expect_known("core_d_r_valid_o", 64'(tb.core_d_r_valid));
      expect_known("core_d_aw_ready_o", 64'(tb.core_d_aw_ready));
      expect_known("core_d_w_ready_o", 64'(tb.core_d_w_ready));
      expect_known("core_d_b_valid_o", 64'(tb.core_d_b_valid));
      expect_known("net_i_ar_valid_o", 64'(tb.net_i_ar_valid));
      expect_known("net_i_r_ready_o", 64'(tb.net_i_r_ready));
      expect_known("net_d_ar_valid_o", 64'(tb.net_d_ar_valid));
      expect_known("net_d_r_ready_o", 64'(tb.net_d_r_ready));
      expect_known("net_d_aw_valid_o", 64'(tb.net_d_aw_valid));
      expect_known("net_d_w_valid_o", 64'(tb.net_d_w_valid));
      expect_known("net_d_b_ready_o", 64'(tb.net_d_b_ready));
    end
  end

  // WSO changes on the falling edge of wrck and is read on the rising edge
  always @(posedge tb.wrck) begin
    if (checking) expect_known("wso_o", 64'(tb.wso));
  end

  // --------------------------------------------------------------------------
  // Reset sequence and idle stretch
  // --------------------------------------------------------------------------
  initial begin
    logic [31:0] value;

    tb.begin_test("t_gate_xreset", 64'd7, 64'(CHECK_CYCLES) + 64'd10_000);

    // All three resets from time zero, the wrapper reset over enough wrck edges
    tb.sys_rst_n = 1'b0;
    tb.mgr_rst_n = 1'b0;
    tb.wrst_n    = 1'b0;
    fork
      tb.settle(8);
      repeat (WRAPPER_RESET_EDGES) @(posedge tb.wrck);
    join
    @(negedge tb.wrck) tb.wrst_n = 1'b1;
    @(posedge tb.clk);
    tb.sys_rst_n <= 1'b1;
    tb.mgr_rst_n <= 1'b1;
    @(posedge tb.clk);
    checking = 1'b1;
    tb.check_reset_outputs();

    // Register accesses now and then, the first in the first cycle after reset
    for (int unsigned done = 0; done < CHECK_CYCLES; done += ACCESS_GAP) begin
      tb.apb.expect_read(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
      tb.apb.read(16'h0038, value, 1'b1);
      tb.apb.write(REG_WINDOW_LEN, 32'(2000 + done));
      tb.apb.expect_read(REG_WINDOW_LEN, 32'(2000 + done), 32'hFFFF_FFFF, "WINDOW_LEN");
      tb.settle(ACCESS_GAP);
    end
    checking = 1'b0;

    foreach (first_unknown[name]) begin
      $display("unknown: %s from cycle %0d, in %0d cycles", name, first_unknown[name],
               unknown_cycles[name]);
    end
    tb_finish();
  end

endmodule
