// ============================================================================
// t_passthru.sv : job traffic through pass-through while testing runs
// ============================================================================

module t_passthru #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;

  // Epoch wait and job drain limits
  //
  // The time to the last pair has a long tail, because a core can stay busy
  // with queued jobs for millions of cycles. At full size the wait is the
  // stochastic coverage model's 99.9th percentile of that time at 64 cores,
  // 17.47 M cycles over 10,000 runs with this test's library, window and load
  // (make stoch-passthru), plus 10% and rounded up. The drain allows for the
  // largest job backlog of 64 cores at 70% load, exceeded with a probability
  // of 0.1%, which is (87,560 / 0.3) x ln(64 x 0.7 / 0.001) cycles rounded up.
  // One cluster keeps its earlier limits.
  localparam longint unsigned EPOCH_WAIT = (NUM_CLUSTERS == 1) ? 64'd2_500_000 : 64'd19_300_000;
  localparam longint unsigned DRAIN_WAIT = (NUM_CLUSTERS == 1) ? 64'd500_000 : 64'd3_200_000;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string           lib_path;
  int unsigned     order    [$];
  int unsigned     reads;
  int unsigned     writes;
  int unsigned     strays;
  int unsigned     drains;
  cist_tb_core_cfg settings;
  cist_tb_net_cfg  sink;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_passthru", 64'd202, EPOCH_WAIT + DRAIN_WAIT);
    tb.load_library(lib_path);
    tb.power_on();

    // Jobs at 70% load with bursts on both ports, stray responses during runs
    tb.set_job_load_for_runs(70, 25);
    tb.set_network_latency(1, 30, 70, 25);
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      settings              = core_cfg(c);
      settings.tail_percent = 50;
      settings.late_percent = 2;
      sink                  = net_cfg(c, c % 2);
      sink.stray_requests   = 2;
    end

    tb.configure(4000);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    tb.open_epoch();
    tb.wait_epoch_closed(EPOCH_WAIT);

    // Let the jobs finish and the network go quiet
    tb.set_job_load(0);
    while (!tb.disp.all_idle()) tb.settle(10);
    tb.settle(500);

    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      settings = core_cfg(c);
      reads += settings.job_reads;
      writes += settings.job_writes;
      for (int port = 0; port < 2; port++) begin
        sink = net_cfg(c, port[0]);
        strays += sink.strays_sent;
        drains += sink.drain_requests;
      end
      tb_check(settings.outstanding == 0, $sformatf(
               "core %0d: %0d job transfers never completed", c, settings.outstanding));
    end
    $display("pass-through: %0d job reads, %0d job writes, %0d drain requests, %0d stray beats",
             reads, writes, drains, strays);
    tb_check(reads > 100 * NUM_CORES && writes > 50 * NUM_CORES,
             "too little job traffic to mean anything");
    tb_check(strays > 0, "no stray response reached a core under test");
    tb.expect_all_passed(order);
    tb.check_results();
    tb.finish();
  end

endmodule
