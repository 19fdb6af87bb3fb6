// ============================================================================
// t_stretch.sv : run-time stretch under snippet buffer contention
// ============================================================================

module t_stretch #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned ALONE = 0;
  localparam int unsigned SHARED = 1;

  // Starts of the four runs of one snippet in a cluster must overlap by this much
  localparam int unsigned START_SPREAD = 64;

  // Cycle limit rule of the image builder
  localparam int unsigned CYCLES_PER_RETIRE = 8;
  localparam int unsigned CYCLE_MARGIN = 4000;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string           lib_path;
  int unsigned     order       [           $];
  int unsigned     phase;

  // --------------------------------------------------------------------------
  // Run lengths as seen at the core ports
  // --------------------------------------------------------------------------
  longint unsigned run_total   [           2] [      256];
  int unsigned     run_count   [           2] [      256];
  int unsigned     run_longest [           2] [      256];
  int unsigned     run_shortest[           2] [      256];
  longint unsigned first_start [NUM_CLUSTERS] [      256];
  longint unsigned last_start  [NUM_CLUSTERS] [      256];
  bit              seen        [           2] [NUM_CORES] [256];
  int unsigned     extra_runs  [           2];
  int unsigned     over_limit;

  function automatic void record_run(int unsigned core, int unsigned snippet,
                                     longint unsigned start, int unsigned cycles);
    cist_tb_snippet entry = snippet_library.find(snippet);
    int unsigned    cluster = core / 4;
    if (entry != null && cycles >= entry.cycle_limit) over_limit++;

    // A window streamed before the pass was recorded can run a snippet again
    if (seen[phase][core][snippet]) begin
      extra_runs[phase]++;
      return;
    end
    seen[phase][core][snippet] = 1'b1;
    run_total[phase][snippet] += cycles;
    run_count[phase][snippet]++;
    if (cycles > run_longest[phase][snippet]) run_longest[phase][snippet] = cycles;
    if (run_shortest[phase][snippet] == 0 || cycles < run_shortest[phase][snippet])
      run_shortest[phase][snippet] = cycles;
    if (phase == SHARED) begin
      if (first_start[cluster][snippet] == 0 || start < first_start[cluster][snippet])
        first_start[cluster][snippet] = start;
      if (start > last_start[cluster][snippet]) last_start[cluster][snippet] = start;
    end
  endfunction

  // Claim time outside RUN, from request rise to request fall
  longint unsigned overhead_total;
  int unsigned     overhead_count;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_watch
    logic            running_q;
    logic            request_q;
    int unsigned     length;
    int unsigned     claim_run;
    longint unsigned start;
    longint unsigned requested;

    always @(posedge tb.clk) begin
      automatic logic running = tb.sys_rst_n && tb.core_rst_n[c] && tb.core_test_boot[c];
      if (tb.disp_claim_req[c] && !request_q) begin
        requested = cycle;
        claim_run = 0;
      end
      if (!tb.disp_claim_req[c] && request_q && claim_run != 0) begin
        overhead_total += cycle - requested - claim_run;
        overhead_count++;
      end

      if (running) begin
        if (!running_q) start = cycle;
        length++;
      end else if (running_q) begin
        if (tb.g_core[c].core.snippet == null)
          tb_error($sformatf("core %0d: run of %0d cycles with no snippet", c, length));
        else record_run(c, tb.g_core[c].core.snippet.index, start, length);
        claim_run = length;
        length    = 0;
      end
      running_q <= running;
      request_q <= tb.disp_claim_req[c];
    end
  end

  function automatic real mean(int unsigned which, int unsigned snippet);
    if (run_count[which][snippet] == 0) return 0.0;
    return real'(run_total[which][snippet]) / real'(run_count[which][snippet]);
  endfunction

  // --------------------------------------------------------------------------
  // Report
  // --------------------------------------------------------------------------
  function automatic string padded(string name);
    string text = name;
    while (text.len() < 18) text = {text, " "};
    return text;
  endfunction

  task automatic report();
    real            alone_sum = 0.0;
    real            shared_sum = 0.0;
    real            worst_stretch = 0.0;
    real            worst_per_retire = 0.0;
    real            ratio;
    string          lengths = "";
    cist_tb_snippet entry;

    $display("stretch: snippet            retires  alone  shared  longest  limit  stretch");
    foreach (order[i]) begin
      entry = snippet_library.find(order[i]);
      ratio = mean(SHARED, order[i]) / mean(ALONE, order[i]);
      alone_sum += mean(ALONE, order[i]);
      shared_sum += mean(SHARED, order[i]);
      if (ratio > worst_stretch) worst_stretch = ratio;
      if (real'(run_longest[SHARED][order[i]]) / real'(entry.retire_count) > worst_per_retire)
        worst_per_retire = real'(run_longest[SHARED][order[i]]) / real'(entry.retire_count);
      lengths = {lengths, i == 0 ? "" : ",", $sformatf("%0d", int'(mean(ALONE, order[i])))};
      $display("stretch: %s %7d %6.0f %7.0f %8d %6d %8.3f", padded(entry.name), entry.retire_count,
               mean(ALONE, order[i]), mean(SHARED, order[i]), run_longest[SHARED][order[i]],
               entry.cycle_limit, ratio);
    end
    $display(
        "stretch: %0d clusters, %0d runs alone and %0d shared per snippet, %0d and %0d repeats left out",
        NUM_CLUSTERS, NUM_CLUSTERS, NUM_CORES, extra_runs[ALONE], extra_runs[SHARED]);
    $display("stretch: overall %.3f (total of the means), worst snippet %.3f",
             shared_sum / alone_sum, worst_stretch);
    $display("stretch: worst shared run %.2f cycles per retire, limit rule %0d per retire + %0d",
             worst_per_retire, CYCLES_PER_RETIRE, CYCLE_MARGIN);
    $display("stretch: overhead %.0f cycles per claim outside RUN, over %0d claims",
             real'(overhead_total) / real'(overhead_count), overhead_count);
    $display("stretch: alone lengths %s", lengths);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "build/images/coverage.lst";
    tb.begin_test("t_stretch", 64'd1212, 64'd1_200_000);
    tb.load_library(lib_path);
    tb.power_on();

    // One window per snippet, long enough for the longest shared run
    tb.configure(12000);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);

    // Alone: one core of each cluster left in service
    phase = ALONE;
    for (int unsigned c = 0; c < NUM_CORES; c++) if (c % 4 != 0) tb.quarantine_set(c);
    tb.settle(200);
    tb.check_quarantine();
    tb.open_epoch();
    tb.wait_epoch_closed(64'd500_000);
    tb.expect_all_passed(order);
    tb.check_results();

    // Shared: all four cores of every cluster claimed together
    for (int unsigned c = 0; c < NUM_CORES; c++) if (c % 4 != 0) tb.quarantine_clear(c);
    tb.settle(200);
    tb.check_quarantine();
    phase = SHARED;
    tb.open_epoch();
    tb.wait_epoch_closed(64'd500_000);
    tb.expect_all_passed(order);
    tb.check_results();

    // Every core ran every snippet once, and the four runs of a cluster overlapped
    foreach (order[i]) begin
      tb_check(run_count[ALONE][order[i]] == NUM_CLUSTERS, $sformatf(
               "snippet %0d ran %0d times alone, expected %0d",
               order[i],
               run_count[ALONE][order[i]],
               NUM_CLUSTERS
               ));
      tb_check(run_count[SHARED][order[i]] == NUM_CORES, $sformatf(
               "snippet %0d ran %0d times shared, expected %0d",
               order[i],
               run_count[SHARED][order[i]],
               NUM_CORES
               ));
      for (int unsigned k = 0; k < NUM_CLUSTERS; k++)
      tb_check(last_start[k][order[i]] - first_start[k][order[i]] <= START_SPREAD, $sformatf(
               "cluster %0d: shared runs of snippet %0d started %0d cycles apart",
               k,
               order[i],
               last_start[k][order[i]] - first_start[k][order[i]]
               ));
    end
    tb_check(over_limit == 0, $sformatf("%0d runs reached their cycle limit", over_limit));
    tb_check(tb.disp.aborts == 0, "a run was aborted without job traffic");
    report();
    tb.finish();
  end

endmodule
