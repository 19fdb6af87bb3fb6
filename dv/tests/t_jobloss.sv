// ============================================================================
// t_jobloss.sv : completed jobs at 70% load, testing off and on
// ============================================================================

module t_jobloss #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;

  // Arrivals every 8000 cycles and jobs of 5600 on average give 70% load
  localparam int unsigned MEAN_ARRIVAL = 8000;
  localparam int unsigned MEAN_JOB = 5600;
  localparam int unsigned JOB_TRAFFIC = 10;
  localparam int unsigned WINDOW = 8000;
  localparam longint unsigned TRACE_SEED = 64'h10B_7ACE;
  localparam real LOSS_LIMIT = 0.01;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                  lib_path;
  int unsigned            order            [        $];
  longint unsigned        span;
  logic            [31:0] status;

  // --------------------------------------------------------------------------
  // Seeded job trace
  // --------------------------------------------------------------------------
  // The dispatcher draws arrivals and job lengths from one generator in
  // dispatch order, so any delay changes every later job. The trace keeps two
  // generators per core instead, pushes arrivals into the dispatcher queue
  // and overwrites the length of each job in the cycle after it starts.
  cist_tb_rng             arrival_rng      [NUM_CORES];
  cist_tb_rng             length_rng       [NUM_CORES];
  longint unsigned        next_arrival     [NUM_CORES];
  bit                     trace_on;
  longint unsigned        elapsed;
  int unsigned            trace_arrivals;
  int unsigned            completed_at_end;
  longint unsigned        completed_base;

  function automatic void start_trace();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      arrival_rng[c]  = new(TRACE_SEED ^ (64'(c) << 20) ^ 64'h1);
      length_rng[c]   = new(TRACE_SEED ^ (64'(c) << 20) ^ 64'h2);
      next_arrival[c] = 1 + longint'(arrival_rng[c].exponential(real'(MEAN_ARRIVAL)));
    end
    elapsed          = 0;
    trace_arrivals   = 0;
    completed_at_end = 0;
    completed_base   = tb.disp.completed;
    trace_on         = 1'b1;
  endfunction

  always @(negedge tb.clk) begin
    if (trace_on) begin
      elapsed++;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (elapsed >= next_arrival[c]) begin
          tb.disp.queue[c].push_back(cycle);
          tb.disp.arrivals++;
          trace_arrivals++;
          next_arrival[c] += 1 + longint'(arrival_rng[c].exponential(real'(MEAN_ARRIVAL)));
        end
      end
      if (elapsed == span) begin
        completed_at_end = int'(longint'(tb.disp.completed) - completed_base);
        trace_on = 1'b0;
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_length
    logic active_q;

    always @(negedge tb.clk) begin
      if (trace_on && tb.job_active[c] && !active_q)
        tb.disp.job_left[c] = 1 + length_rng[c].exponential(real'(MEAN_JOB));
      active_q = tb.job_active[c];
    end
  end

  // --------------------------------------------------------------------------
  // One pass over the trace
  // --------------------------------------------------------------------------
  task automatic run_trace(bit testing, output int unsigned completed, output int unsigned arrivals,
                           output longint unsigned waited, output int unsigned started);
    longint unsigned wait_base;
    int unsigned     started_base;
    cist_tb_core_cfg settings;

    tb.power_on();
    tb.configure(WINDOW);
    foreach (order[i]) tb.install(order[i], order[i]);
    tb.program_rotation(order);
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      settings                 = core_cfg(c);
      settings.traffic_percent = JOB_TRAFFIC;
    end

    if (testing) tb.open_epoch();
    wait_base    = tb.disp.wait_total;
    started_base = tb.disp.started;
    start_trace();

    // Testing stays on for the whole span, so an epoch that completes is reopened
    while (trace_on) begin
      tb.settle(1000);
      if (testing && trace_on) begin
        tb.apb.read(REG_STATUS, status);
        if (!status[0]) begin
          sb.close_epoch(cist_ref_pkg::CLOSE_COMPLETE);
          $display("jobloss: epoch %0d complete after %0d cycles of the trace", sb.epoch_tag,
                   elapsed);
          tb.check_results();
          tb.open_epoch();
        end
      end
    end
    completed = completed_at_end;
    arrivals  = trace_arrivals;
    waited    = tb.disp.wait_total - wait_base;
    started   = tb.disp.started - started_base;

    if (testing) begin
      tb.apb.write(REG_CTRL, CTRL_TEST_EN | CTRL_EPOCH_CLOSE);
      do begin
        tb.settle(200);
        tb.apb.read(REG_STATUS, status);
      end while (status[0] && elapsed < span + 200_000);
      tb_check(!status[0], "epoch still open 200000 cycles after the close request");
      sb.close_epoch(cist_ref_pkg::CLOSE_SOFTWARE);
      tb.check_results();
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    int unsigned     completed   [2];
    int unsigned     arrivals    [2];
    longint unsigned waited      [2];
    int unsigned     started     [2];
    int unsigned     claims_base;
    real             loss;

    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "build/images/coverage.lst";
    if (!$value$plusargs("span=%d", span)) span = 1_000_000;
    tb.begin_test("t_jobloss", 64'd1414, 2 * span + 600_000);
    tb.load_library(lib_path);
    foreach (snippet_library.snippets[i]) order.push_back(i);

    run_trace(1'b0, completed[0], arrivals[0], waited[0], started[0]);
    tb_check(tb.disp.claims == 0, $sformatf("%0d claims with testing off", tb.disp.claims));
    claims_base = tb.disp.claims;
    run_trace(1'b1, completed[1], arrivals[1], waited[1], started[1]);

    loss = real'(longint'(completed[0]) - longint'(completed[1])) / real'(completed[0]);
    $display("jobloss: %0d cores, %0d cycles, mean arrival gap %0d, mean job %0d", NUM_CORES, span,
             MEAN_ARRIVAL, MEAN_JOB);
    $display("jobloss: testing off  %6d arrived  %6d completed  mean wait %.1f cycles",
             arrivals[0], completed[0], real'(waited[0]) / real'(started[0]));
    $display("jobloss: testing on   %6d arrived  %6d completed  mean wait %.1f cycles",
             arrivals[1], completed[1], real'(waited[1]) / real'(started[1]));
    $display("jobloss: %0d claims, %0d aborts, worst abort %0d cycles",
             tb.disp.claims - claims_base, tb.disp.aborts, tb.disp.worst_abort);
    $display("jobloss: loss %.4f%%, limit %.1f%%", 100.0 * loss, 100.0 * LOSS_LIMIT);

    // Testing only delays jobs, so it can never complete more of the same trace
    tb_check(arrivals[0] == arrivals[1], "the two passes saw different arrivals");
    tb_check(completed[0] > 0, "no job completed");
    tb_check(completed[1] <= completed[0], "more jobs completed with testing on");
    tb_check(tb.disp.claims > claims_base, "no claim with testing on");
    tb_check(tb.disp.dropped == 0, $sformatf("%0d jobs dropped", tb.disp.dropped));
    tb_check(loss < LOSS_LIMIT, $sformatf("%.4f%% of completed jobs lost", 100.0 * loss));
    tb.finish();
  end

endmodule
