// ============================================================================
// t_retry_bad.sv : a queued retry whose image goes bad is dropped
// ============================================================================

module t_retry_bad #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam longint unsigned LOG_ORDER_SLACK = 100;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  `include "cist_fault_checks.svh"

  string                  lib_path;
  int unsigned            order      [$] = '{2, 4, 3};
  int unsigned            spoiled;
  longint unsigned        spoiled_at;
  logic            [31:0] word3;

  // Waits for the first failure of a core and returns its snippet
  task automatic wait_first_failure(int unsigned core, output int unsigned snippet);
    while (count_runs(
        core, -1, cist_ref_pkg::CLASS_FIRST
    ) == 0 && cycle < 2_000_000)
      @(negedge tb.clk);
    foreach (run_notes[i])
      if (run_notes[i].core == core && run_notes[i].verdict_class == cist_ref_pkg::CLASS_FIRST)
        snippet = run_notes[i].snippet;
  endtask

  // Nothing ran or was fetched for the spoiled snippet after it went bad,
  // nobody was blamed and the rotation went on
  task automatic expect_dropped(bit fetched_again);
    int unsigned fetches = 0;
    int unsigned later = 0;
    foreach (pick_notes[i]) begin
      if (pick_notes[i].at <= spoiled_at) continue;
      if (pick_notes[i].snippet == spoiled) fetches++;
      else later++;
    end
    tb_check(fetches == (fetched_again ? 1 : 0), $sformatf(
             "snippet %0d read %0d times after it went bad", spoiled, fetches));
    tb_check(later > 0, "no other image picked after the bad retry");
    foreach (run_notes[i])
      tb_check(!(run_notes[i].snippet == spoiled && run_notes[i].boot_at > spoiled_at), $sformatf(
               "core %0d ran snippet %0d at %0d after it went bad at %0d",
               run_notes[i].core,
               spoiled,
               run_notes[i].boot_at,
               spoiled_at
               ));
    tb_check(count_runs(-1, -1, cist_ref_pkg::CLASS_PERMANENT) == 0, "a core was blamed");
    tb_check(sb.model.retry_drops == 1 && sb.model.retry_count() == 0, $sformatf(
             "model: %0d retries dropped, %0d queued", sb.model.retry_drops, sb.model.retry_count()
             ));
  endtask

  task automatic check_epoch(string when);
    tb.check_descriptors();
    check_reruns();
    check_log_drained(LOG_ORDER_SLACK);
    tb.check_bitmaps(1'b1);
    tb.check_quarantine();
    check_interrupts(when);
  endtask

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_retry_bad", 64'd1402, 64'd2_000_000);
    tb.load_library(lib_path);
    load_traces(lib_path);
    tb.power_on();
    tb.configure(4000);
    foreach (snippet_library.snippets[i]) install_snippet(i);
    tb.program_rotation(order);

    // CRC error: the image is corrupted in DRAM as soon as the first failure is seen
    plant_fault(0, make_fault(cist_ref_pkg::CORE_ERRANT_STORE, 1), 1);
    open_epoch_now();
    wait_first_failure(0, spoiled);
    spoiled_at = cycle;
    tb.dram.corrupt(spoiled, 40);
    next_status[spoiled] = DESC_CRC_ERR;
    $display("snippet %0d corrupted at %0d", spoiled, spoiled_at);
    tb.wait_epoch_closed(64'd1_000_000);
    expect_dropped(1'b1);
    tb_check(pick_notes[pick_notes.size()-1].at > spoiled_at && sb.model.suspect_valid[0],
             "core 0 left without suspect state");
    check_epoch("CRC error");

    // Disabled descriptor: the retry is dropped without a read
    run_notes.delete();
    pick_notes.delete();
    sb.model.retry_drops = 0;
    install_snippet(spoiled);
    clear_faults();
    plant_fault(1, make_fault(cist_ref_pkg::CORE_ERRANT_STORE, 1), 1);
    open_epoch_now();
    wait_first_failure(1, spoiled);
    spoiled_at = cycle;
    sb.model.descriptor_write(8'(spoiled), 1'b0);
    tb.apb.write(REG_DESC + 16'(16 * spoiled) + 16'd12, 32'h0);
    tb.apb.read(REG_DESC + 16'(16 * spoiled) + 16'd12, word3);
    tb_check(word3[6:4] == DESC_NEW && !word3[0], $sformatf(
             "descriptor %0d word 3 %h after disabling", spoiled, word3));
    tb.desc_expected[spoiled] = DESC_NEW;
    $display("snippet %0d disabled at %0d", spoiled, spoiled_at);
    tb.wait_epoch_closed(64'd1_000_000);
    expect_dropped(1'b0);
    tb_check(sb.model.suspect_valid[1], "core 1 left without suspect state");
    check_epoch("disabled descriptor");
    $display("picks %0d, retries %0d, raced %0d", sb.model.picks, sb.model.retry_picks,
             sb.model.raced_picks);
    tb.finish();
  end

endmodule
