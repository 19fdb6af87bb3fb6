// ============================================================================
// t_short_resets.sv : chip and manager resets of one cycle in mid-claim or mid-transfer
// ============================================================================

module t_short_resets #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned STATE_TIMEOUT = 200_000;
  localparam int unsigned MANAGER_RESETS = 3;
  localparam logic [31:0] DROPPED_WINDOW = 32'd1234;
  localparam logic [31:0] LATER_WINDOW = 32'd5000;

  typedef enum int {
    AT_INIT,
    AT_RUN
  } target_e;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string       lib_path;
  int unsigned order          [        $];
  int unsigned chip_resets;
  int unsigned manager_resets;

  // ==========================================================================
  // Claim history, sampled between clock edges
  // ==========================================================================
  bit          ran            [NUM_CORES];

  always @(negedge tb.clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (tb.disp_claim_req[c] && tb.disp_claim_gnt[c] && tb.core_rst_n[c] && tb.core_test_boot[c])
        ran[c] = 1'b1;
      if (!tb.disp_claim_req[c] && !tb.disp_claim_gnt[c]) ran[c] = 1'b0;
    end
  end

  function automatic bit in_target(target_e target, int unsigned c);
    bit claimed = tb.disp_claim_req[c] && tb.disp_claim_gnt[c];
    if (target == AT_INIT) return claimed && !tb.core_rst_n[c] && tb.core_test_boot[c] && !ran[c];
    return claimed && tb.core_rst_n[c] && tb.core_test_boot[c];
  endfunction

  function automatic int unsigned count_in(target_e target);
    int unsigned count = 0;
    for (int unsigned c = 0; c < NUM_CORES; c++) if (in_target(target, c)) count++;
    return count;
  endfunction

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic start_epoch();
    order.delete();
    tb.configure(3000);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    tb.open_epoch();
  endtask

  // Sampled at rising edges; returns with at least 'cores' cores in the target
  task automatic wait_target(target_e target, int unsigned cores, int unsigned cycles);
    longint unsigned start = cycle;
    int unsigned     count = 0;
    while (count < cycles && cycle - start < STATE_TIMEOUT) begin
      @(posedge tb.clk);
      count = count_in(target) >= cores ? count + 1 : 0;
    end
    tb_check(count >= cycles, $sformatf(
             "%0d cores never stayed in %s for %0d cycles", cores, target.name(), cycles));
  endtask

  // Every claim and request left from before a reset ends
  task automatic wait_claims_ended();
    longint unsigned start = cycle;
    while ((tb.disp_claim_gnt != '0 || tb.disp_claim_req != '0) && cycle - start < 2000)
      tb.settle(1);
    tb_check(tb.disp_claim_gnt == '0 && tb.disp_claim_req == '0, $sformatf(
             "claims %b, requests %b left after the reset", tb.disp_claim_gnt, tb.disp_claim_req));
  endtask

  task automatic check_manager_registers(string what);
    tb.apb.expect_read(REG_CTRL, 32'h0, 32'hFFFF_FFFF, {"CTRL after ", what});
    tb.apb.expect_read(REG_STATUS, 32'h0, 32'hFFFF_FFFF, {"STATUS after ", what});
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'h0, 32'hFFFF_FFFF, {"EPOCH_COUNT after ", what});
    tb.apb.expect_read(REG_LOG_STATUS, 32'h0, 32'hFFFF_FFFF, {"LOG_STATUS after ", what});
    tb.apb.expect_read(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, {"IRQ_STATUS after ", what});
    tb.apb.expect_read(REG_WINDOW_LEN, 32'd8000, 32'hFFFF_FFFF, {"WINDOW_LEN after ", what});
    tb.apb.expect_read(REG_RST_PULSE, 32'd16, 32'hFFFF_FFFF, {"RST_PULSE after ", what});
    tb.apb.expect_read(REG_DRAIN_LIMIT, 32'd1024, 32'hFFFF_FFFF, {"DRAIN_LIMIT after ", what});
  endtask

  // --------------------------------------------------------------------------
  // Chip reset of one cycle
  // --------------------------------------------------------------------------
  // The dispatcher is reset with the chip. With early_drop its grants are
  // already low in the reset cycle, otherwise they fall at the reset edge.
  task automatic chip_reset(target_e target, bit early_drop);
    start_epoch();
    wait_target(target, 1, target == AT_RUN ? 50 : 3);
    $display("%0d: chip reset of one cycle, claims %b, requests %b, grant dropped %s", cycle,
             tb.disp_claim_gnt, tb.disp_claim_req,
             early_drop ? "in the reset cycle" : "at its edge");

    @(posedge tb.clk);
    tb.sys_rst_n <= 1'b0;
    @(negedge tb.clk);
    if (early_drop) force tb.disp_claim_gnt = '0;
    @(posedge tb.clk);
    tb.sys_rst_n <= 1'b1;
    @(negedge tb.clk);
    release tb.disp_claim_gnt;
    after_chip_reset("a chip reset of one cycle");
  endtask

  task automatic after_chip_reset(string what);
    tb.check_reset_outputs();
    chip_resets++;

    foreach (tb.desc_used[i]) tb.desc_used[i] = 1'b0;
    sb.system_reset();
    tb.disp.restart_arrivals();
    check_manager_registers(what);
    tb.check_quarantine();
    wait_claims_ended();
  endtask

  // --------------------------------------------------------------------------
  // Chip reset of one cycle under an APB write
  // --------------------------------------------------------------------------
  // Here the host is reset with the chip, so it drops the write at the edge
  // that samples the reset. The write must not land, and the next transfers
  // must be answered as usual.
  task automatic chip_reset_apb(bit access_phase);
    string       phase = access_phase ? "access" : "setup";
    logic [31:0] data;
    bit          slverr;

    tb.apb.drop_on_reset = 1'b1;
    @(posedge tb.clk);
    fork
      tb.apb.transfer(1'b1, REG_WINDOW_LEN, DROPPED_WINDOW, 4'hF, data, slverr);
      begin
        // Setup phase in the cycle after the next edge
        @(posedge tb.clk);
        if (access_phase) @(posedge tb.clk);
        tb.sys_rst_n <= 1'b0;
        @(negedge tb.clk);
        $display("%0d: chip reset of one cycle under an APB write in its %s phase", cycle, phase);
        tb_check(tb.apb_psel && tb.apb_penable == access_phase && !tb.apb_pready, $sformatf(
                 "APB PSEL %b, PENABLE %b, PREADY %b in the reset cycle, expected the %s phase",
                 tb.apb_psel, tb.apb_penable, tb.apb_pready, phase));
        @(posedge tb.clk);
        tb.sys_rst_n <= 1'b1;
        @(negedge tb.clk);
        tb_check(!tb.apb_psel, "APB write still selected after the reset");
      end
    join
    tb_check(tb.apb.last_dropped, {"APB write in its ", phase, " phase not dropped by the reset"});
    tb.apb.drop_on_reset = 1'b0;

    after_chip_reset({"a chip reset under an APB write in its ", phase, " phase"});
    tb.apb.expect_read(REG_VERSION, VERSION_VALUE, 32'hFFFF_FFFF, "after the dropped write");
    tb.apb.write(REG_WINDOW_LEN, LATER_WINDOW);
    tb.apb.expect_read(REG_WINDOW_LEN, LATER_WINDOW, 32'hFFFF_FFFF, "after the dropped write");
  endtask

  // --------------------------------------------------------------------------
  // Manager reset of one cycle
  // --------------------------------------------------------------------------
  // The reset starts in a cycle in which a core copies its scratch template
  // and a snippet buffer read port of its cluster waits for a grant. The port
  // state is looked up inside the cluster testers, because no pin shows it.
  logic [NUM_CLUSTERS-1:0] port_waiting;

  for (genvar k = 0; k < NUM_CLUSTERS; k++) begin : g_port_probe
    assign port_waiting[k] = |(tb.dut.g_cluster[k].u_tester.port_req
                               & ~tb.dut.g_cluster[k].u_tester.port_gnt);
  end

  task automatic manager_reset();
    longint unsigned start;
    start_epoch();
    start = cycle;
    do
      @(negedge tb.clk);
    while (!(port_waiting != '0 && count_in(
        AT_INIT
    ) > 0) && cycle - start < STATE_TIMEOUT);
    tb_check(port_waiting != '0 && count_in(AT_INIT) > 0, "no read port waiting during INIT");
    $display("%0d: manager reset of one cycle, %0d cores in INIT, ports waiting in clusters %b",
             cycle, count_in(AT_INIT), port_waiting);

    tb.mgr_rst_n = 1'b0;
    @(posedge tb.clk);
    tb.mgr_rst_n <= 1'b1;
    manager_resets++;

    sb.manager_reset();
    check_manager_registers("a manager reset of one cycle");
    tb.check_quarantine();
    wait_claims_ended();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_short_resets", 64'd1313, 64'd4_000_000);
    tb.load_library(lib_path);
    tb.power_on();
    tb.set_network_latency(4, 20, 70, 10);

    chip_reset(AT_RUN, 1'b1);
    chip_reset(AT_RUN, 1'b0);
    chip_reset(AT_INIT, 1'b1);
    chip_reset(AT_INIT, 1'b0);
    chip_reset_apb(1'b0);
    chip_reset_apb(1'b1);
    repeat (MANAGER_RESETS) manager_reset();

    // A full epoch after them
    start_epoch();
    tb.wait_epoch_closed(64'd1_000_000);
    tb.expect_all_passed(order);
    tb.check_results();

    $display("short resets: %0d chip, %0d manager", chip_resets, manager_resets);
    tb.finish();
  end

endmodule
