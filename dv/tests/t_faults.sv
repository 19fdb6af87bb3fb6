// ============================================================================
// t_faults.sv : permanent and transient core faults end in their verdicts
// ============================================================================

module t_faults #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string           lib_path;
  int unsigned     order    [        $];
  bit              faulty   [NUM_CORES];
  cist_tb_core_cfg settings;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_faults", 64'd808, 64'd3_000_000);
    tb.load_library(lib_path);
    tb.power_on();
    tb.configure(4000);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);

    // One permanent fault of each kind per cluster; larger builds keep every other cluster clean
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      settings  = core_cfg(c);
      faulty[c] = NUM_CLUSTERS == 1 || (c / 4) % 2 == 0;
      if (!faulty[c]) continue;
      case (c % 4)
        0: begin
          settings.fault.kind      = FAULT_STUCK;
          settings.fault.bit_index = c % 64;
          settings.fault.bit_value = 1'b1;
        end
        1: begin
          settings.fault.kind  = FAULT_BRANCH;
          settings.fault.after = 3 + c;
        end
        2: begin
          settings.fault.kind  = FAULT_HANG;
          settings.fault.after = 5 + c;
        end
        default: begin
          settings.fault.kind        = FAULT_ERRANT;
          settings.fault.store_index = 0;
        end
      endcase
      $display("core %0d: %s", c, settings.fault.describe());
    end

    tb.open_epoch();
    tb.wait_epoch_closed(64'd1_500_000);
    for (int unsigned c = 0; c < NUM_CORES; c++)
    tb_check(sb.model.quarantined(c) == faulty[c], $sformatf(
             "core %0d: quarantine %0d, fault injected %0d", c, sb.model.quarantined(c), faulty[c]
             ));
    tb.expect_all_passed(order);
    tb.check_results();

    // Release every core; one fault that strikes once passes on its retry
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      settings            = core_cfg(c);
      settings.fault.kind = FAULT_NONE;
      if (faulty[c]) tb.quarantine_clear(c);
    end
    settings                 = core_cfg(0);
    settings.fault.kind      = FAULT_STUCK;
    settings.fault.bit_index = 0;
    settings.fault.bit_value = 1'b1;
    settings.fault.runs_left = 1;
    tb.settle(200);
    tb.check_quarantine();

    tb.open_epoch();
    tb.wait_epoch_closed(64'd1_500_000);
    tb.expect_all_passed(order);
    tb.check_results();
    tb.finish();
  end

endmodule
