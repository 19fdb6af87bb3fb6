// ============================================================================
// t_log_full.sv : syndrome log overflow, oldest entries kept in order
// ============================================================================

module t_log_full #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned EPOCHS = 3;
  localparam longint unsigned LOG_ORDER_SLACK = 100;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  `include "cist_fault_checks.svh"

  string              lib_path;
  int unsigned        order            [$] = '{1, 4};
  int unsigned        stores           [4] = '{0, 80, 160, 240};
  logic        [31:0] status;
  int unsigned        expected_entries;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_log_full", 64'd1505, 64'd3_000_000);
    tb.load_library(lib_path);
    load_traces(lib_path);
    tb.power_on();
    tb.configure(4000);
    foreach (snippet_library.snippets[i]) install_snippet(i);
    tb.program_rotation(order);

    // Errant stores far enough apart that the four failures of a window end in order
    for (int unsigned c = 0; c < 4; c++)
    plant_fault(c, make_fault(cist_ref_pkg::CORE_ERRANT_STORE, stores[c]));

    // Each epoch logs a FIRST and a PERMANENT entry per core and fences all four
    for (int epoch = 1; epoch <= EPOCHS; epoch++) begin
      open_epoch_now();
      tb.wait_epoch_closed(64'd1_000_000);
      for (int unsigned c = 0; c < 4; c++)
      tb_check(tb.disp_eligible[c] == 1'b0 && fence_watch[c], $sformatf(
               "epoch %0d: core %0d not fenced", epoch, c));
      tb.check_quarantine();
      tb.check_descriptors();
      check_reruns();

      expected_entries = 8 * epoch > 16 ? 16 : 8 * epoch;
      tb.apb.read(REG_LOG_STATUS, status);
      tb_check(
          status == sb.model.reg_log_status() && status[7:0] == expected_entries &&
                 status[31:16] == 16'(8 * epoch - expected_entries),
          $sformatf("epoch %0d: LOG_STATUS %h, model %h", epoch, status, sb.model.reg_log_status()
          ));
      check_interrupts($sformatf("epoch %0d", epoch));
      tb.check_bitmaps(1'b1);
      for (int unsigned c = 0; c < 4; c++) release_fenced(c);
      tb.settle(100);
      tb.check_quarantine();
    end

    // A write of zero pops nothing, then the sixteen oldest come out in order
    tb.apb.write(REG_LOG_POP, 32'h0);
    tb.apb.expect_read(REG_LOG_STATUS, sb.model.reg_log_status(), 32'hFFFF_FFFF,
                       "LOG_STATUS after writing zero to LOG_POP");
    check_log_drained(LOG_ORDER_SLACK);
    foreach (log_reads[i])
    tb_check(log_reads[i].meta[17:14] == 4'(i / 8 + 1), $sformatf(
             "entry %0d of the log from epoch %0d", i, log_reads[i].meta[17:14]));
    tb_check(log_reads.size() == 16 && sb.model.log_lost == 8, $sformatf(
             "%0d entries read, %0d lost in the model", log_reads.size(), sb.model.log_lost));
    $display("picks %0d, retries %0d, raced %0d, retry drops %0d", sb.model.picks,
             sb.model.retry_picks, sb.model.raced_picks, sb.model.retry_drops);
    tb.finish();
  end

endmodule
