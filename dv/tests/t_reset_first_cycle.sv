// ============================================================================
// t_reset_first_cycle.sv : each reset alone in mid-traffic, first-cycle access
// ============================================================================

module t_reset_first_cycle #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned BIG_INDEX = 250;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                           lib_path;
  int unsigned                     order    [$];
  int unsigned                     fenced;
  logic            [         31:0] value;
  cist_tb_core_cfg                 settings;

  // --------------------------------------------------------------------------
  // Port rules while the manager is in reset
  // --------------------------------------------------------------------------
  logic                            mgr_q;
  logic                            sys_q;
  logic            [NUM_CORES-1:0] req_q;

  always @(posedge tb.clk) begin
    if ((!tb.mgr_rst_n || !tb.sys_rst_n) && tb.apb_pready)
      tb_error("PREADY high while the manager was in reset");
    if (!mgr_q && sys_q && (tb.disp_claim_req & ~req_q) != '0)
      tb_error($sformatf("claim request raised during the manager reset: %h", tb.disp_claim_req));
    mgr_q <= tb.mgr_rst_n;
    sys_q <= tb.sys_rst_n;
    req_q <= tb.disp_claim_req;
  end

  task automatic start_epoch();
    order.delete();
    tb.configure(4000);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    tb.open_epoch();
  endtask

  // Claims in flight, with a library fetch as well when one comes within a while
  task automatic wait_busy();
    longint unsigned start = cycle;
    bit              fetching;
    do begin
      tb.settle(1);
      fetching = tb.dram.outstanding() > 0;
      if (cycle - start > 400_000) begin
        tb_error("no moment with claims in flight");
        break;
      end
    end while (!((tb.disp_claim_gnt & ~1) != '0 && !tb.disp_claim_gnt[0] &&
                 (fetching || cycle - start > 50_000)));
    $display("reset with claims %b, library fetch %0s", tb.disp_claim_gnt,
             fetching ? "in flight" : "idle");
  endtask

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_reset_first_cycle", 64'd505, 64'd3_000_000);
    tb.load_library(lib_path);
    snippet_library.add(snippet_library.find(snippet_library.nth(0)).clone(BIG_INDEX, 4096));
    tb.power_on();
    tb.dram.latency_min = 50;
    tb.dram.latency_max = 90;

    // Core 0 is kept busy without bus traffic so that it is free for the first-cycle read
    tb.set_job_load_for_runs(30, 20);
    tb.disp.load_percent[0] = 90;
    settings = core_cfg(0);
    settings.traffic_percent = 0;
    tb.disp.restart_arrivals();

    // System reset alone
    start_epoch();
    wait_busy();
    tb.reset_pulse(1'b0, 6, 0);
    tb.apb.expect_read(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after the system reset");
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'h0, 32'hFFFF_FFFF, "EPOCH_COUNT after the system reset");
    tb.disp.restart_arrivals();
    start_epoch();
    tb.disp.load_percent[0] = 30;
    tb.wait_epoch_closed(64'd1_000_000);
    tb.expect_all_passed(order);
    tb.check_results();

    // Manager reset alone, with one core fenced by software
    fenced = NUM_CORES - 1;
    tb.quarantine_set(fenced);
    tb.disp.load_percent[0] = 90;
    start_epoch();
    wait_busy();
    tb.reset_pulse(1'b1, 12, 0, 1'b1);
    tb.apb.expect_read(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after the manager reset");
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'h0, 32'hFFFF_FFFF,
                       "EPOCH_COUNT after the manager reset");
    tb.apb.expect_read(REG_LOG_STATUS, 32'h0, 32'hFFFF_FFFF, "LOG_STATUS after the manager reset");
    tb.check_quarantine();

    tb.disp.load_percent[0] = 30;
    start_epoch();
    tb.wait_epoch_closed(64'd1_000_000);
    tb.expect_all_passed(order);
    tb.check_results();
    tb.disp.report();
    tb_check(tb.disp.aborts > 0, "the manager reset aborted no claimed core");
    tb.finish();
  end

endmodule
