// ============================================================================
// t_transient.sv : a fault on one run passes on retry as TRANSIENT
// ============================================================================

module t_transient #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam longint unsigned LOG_ORDER_SLACK = 100;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  `include "cist_fault_checks.svh"

  string              lib_path;
  int unsigned        order         [$] = '{2, 4, 3};
  int unsigned        first_snippet;
  logic        [31:0] low;
  logic        [31:0] high;
  core_fault_t        fault;

  // Row of the pass bitmap against the model, while the epoch runs
  task automatic expect_row(int unsigned snippet, string when);
    tb.apb.write(REG_PASS_SEL, snippet);
    tb.apb.read(REG_PASS_LO, low);
    tb.apb.read(REG_PASS_HI, high);
    tb_check({high, low} == sb.model.pass_row(8'(snippet), 1'b0), $sformatf(
             "%s: pass row of snippet %0d %h, expected %h",
             when,
             snippet,
             {
               high, low
             },
             sb.model.pass_row(
                 8'(snippet), 1'b0
             )
             ));
  endtask

  task automatic wait_runs(int verdict_class, int count, longint unsigned limit);
    while (count_runs(-1, -1, verdict_class) < count && cycle < limit) tb.settle(20);
    tb_check(count_runs(-1, -1, verdict_class) == count, $sformatf(
             "%0d runs of class %0d by cycle %0d, expected %0d",
             count_runs(
                 -1, -1, verdict_class
             ),
             verdict_class,
             cycle,
             count
             ));
  endtask

  // One FIRST then one TRANSIENT of one snippet, in a later window, no quarantine
  task automatic expect_transient(int unsigned core);
    run_note_t first;
    run_note_t second;
    int        failures = 0;
    int        transients = 0;
    foreach (run_notes[i]) begin
      if (run_notes[i].core != core) continue;
      if (run_notes[i].verdict_class == cist_ref_pkg::CLASS_FIRST) begin
        first = run_notes[i];
        failures++;
      end
      if (run_notes[i].verdict_class == cist_ref_pkg::CLASS_TRANSIENT) begin
        second = run_notes[i];
        transients++;
      end
    end
    tb_check(
        failures == 1 && transients == 1 && first.snippet == second.snippet &&
               first.end_at < second.boot_at,
        $sformatf("core %0d: %0d first failures and %0d transients", core, failures, transients));
    tb_check(
        picked_between(first.snippet, first.boot_at, second.boot_at), $sformatf(
        "core %0d: retry of snippet %0d ran in the window of its first failure", core, first.snippet
        ));
    tb_check(!sb.model.quarantined(core) && !sb.model.suspect_valid[core], $sformatf(
             "core %0d: quarantine or suspect state left by a transient", core));
  endtask

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_transient", 64'd1301, 64'd1_500_000);
    tb.load_library(lib_path);
    load_traces(lib_path);
    tb.power_on();
    tb.configure(4000);
    foreach (snippet_library.snippets[i]) install_snippet(i);
    tb.program_rotation(order);

    // One kind of fault for the first run of each core of cluster 0
    for (int unsigned c = 0; c < 4; c++) begin
      case (c)
        0:       fault = make_fault(cist_ref_pkg::CORE_STUCK_BIT, 0);
        1:       fault = make_fault(cist_ref_pkg::CORE_HANG, 100);
        2:       fault = make_fault(cist_ref_pkg::CORE_ERRANT_STORE, 1);
        default: fault = make_fault(cist_ref_pkg::CORE_WRONG_TARGET, 50);
      endcase
      plant_fault(c, fault, 1);
      foreach (order[i])
      tb_check(cist_ref_pkg::predict_run(
               snippet_trace[order[i]],
               fault,
               sb.model.golden[order[i]],
               snippet_library.snippets[order[i]].cycle_limit
               ).cause != cist_ref_pkg::CAUSE_PASS, $sformatf(
               "core %0d: the fault does not change snippet %0d", c, order[i]));
    end

    // First failures leave their bits clear, the retry passes set them
    open_epoch_now();
    wait_runs(cist_ref_pkg::CLASS_FIRST, 4, 400_000);
    first_snippet = run_notes[0].snippet;
    tb_check(count_runs(-1, first_snippet, cist_ref_pkg::CLASS_FIRST) == 4, $sformatf(
             "first failures spread over snippets, %0d on snippet %0d",
             count_runs(
                 -1, first_snippet, cist_ref_pkg::CLASS_FIRST
             ),
             first_snippet
             ));
    tb.settle(300);
    expect_row(first_snippet, "after the first failures");
    wait_runs(cist_ref_pkg::CLASS_TRANSIENT, 4, 800_000);
    tb.settle(300);
    expect_row(first_snippet, "after the retries");
    tb.wait_epoch_closed(64'd800_000);

    for (int unsigned c = 0; c < 4; c++) expect_transient(c);
    check_reruns();
    tb.expect_all_passed(order);
    tb.check_descriptors();
    check_log_drained(LOG_ORDER_SLACK);
    foreach (log_reads[i])
    if (log_reads[i].meta[21:20] == 2'(cist_ref_pkg::CLASS_TRANSIENT))
      tb_check(
          log_reads[i].meta[19:18] == 2'(CAUSE_PASS) &&
            log_reads[i].signature == sb.model.golden[log_reads[i].meta[13:6]],
          $sformatf(
          "transient entry of core %0d without the golden signature", log_reads[i].meta[5:0]));
    tb.check_bitmaps(1'b1);
    tb.check_quarantine();
    check_interrupts("first epoch");

    // Suspect state was cleared, so a second transient is FIRST again
    run_notes.delete();
    clear_faults();
    plant_fault(0, make_fault(cist_ref_pkg::CORE_STUCK_BIT, 0), 1);
    open_epoch_now();
    tb.wait_epoch_closed(64'd800_000);
    expect_transient(0);
    check_reruns();
    tb_check(count_runs(-1, -1, cist_ref_pkg::CLASS_PERMANENT) == 0, "permanent class in epoch 2");
    tb.expect_all_passed(order);
    tb.check_descriptors();
    check_log_drained(LOG_ORDER_SLACK);
    tb.check_bitmaps(1'b1);
    tb.check_quarantine();
    check_interrupts("second epoch");
    $display("picks %0d, retries %0d, raced %0d, retry drops %0d", sb.model.picks,
             sb.model.retry_picks, sb.model.raced_picks, sb.model.retry_drops);
    tb.finish();
  end

endmodule
