// ============================================================================
// t_axi_lat.sv : randomised library latency, R gaps and network latency
// ============================================================================

module t_axi_lat #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned BIG_INDEX = 250;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string       lib_path;
  int unsigned order    [$];

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_axi_lat", 64'd303, 64'd3_000_000);
    tb.load_library(lib_path);
    snippet_library.add(snippet_library.find(snippet_library.nth(0)).clone(BIG_INDEX, 4096));
    tb.power_on();

    tb.dram.latency_min   = 50;
    tb.dram.latency_max   = 400;
    tb.dram.gap_percent   = 40;
    tb.dram.ready_percent = 60;
    tb.set_job_load_for_runs(40, 20);
    tb.set_network_latency(1, 80, 50, 40);

    tb.configure(5000);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    tb.open_epoch();
    tb.wait_epoch_closed(64'd2_500_000);

    tb_check(tb.dram.max_outstanding == 4, $sformatf(
             "at most %0d library bursts outstanding, four expected under latency",
             tb.dram.max_outstanding
             ));
    tb.set_job_load(0);
    while (!tb.disp.all_idle()) tb.settle(10);
    tb.settle(500);
    tb.expect_all_passed(order);
    tb.check_results();
    tb.finish();
  end

endmodule
