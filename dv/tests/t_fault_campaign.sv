// ============================================================================
// t_fault_campaign.sv : permanent core faults under job traffic
// ============================================================================

module t_fault_campaign #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned LOAD_PERCENT = 70;
  localparam int unsigned MEAN_IDLE = 8000;
  localparam int unsigned MEAN_JOB = MEAN_IDLE * LOAD_PERCENT / (100 - LOAD_PERCENT);
  localparam int unsigned DRAIN_PERIOD = 2000;
  localparam longint unsigned PROGRESS_PERIOD = 250_000;
  localparam longint unsigned LOG_ORDER_SLACK = 200;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  `include "cist_fault_checks.svh"

  string       lib_path;
  bit          fault_free;
  int unsigned order         [        $];
  bit          faulty        [NUM_CORES];
  cist_tb_rng  draw;
  bit          epoch_running;
  bit          drain_stopped;
  int unsigned caught;

  // ==========================================================================
  // Fault plan
  // ==========================================================================

  // One faulty core per cluster, the kinds rotating over the clusters and the
  // core moving every four clusters. Below four clusters every core is faulty.
  function automatic bit planned_faulty(int unsigned core);
    if (NUM_CLUSTERS < 4) return 1'b1;
    return core % 4 == (core / 16) % 4;
  endfunction

  function automatic int unsigned detecting_snippets(core_fault_t fault);
    int unsigned count = 0;
    foreach (order[i]) begin
      if (cist_ref_pkg::predict_run(
              snippet_trace[order[i]],
              fault,
              sb.model.golden[order[i]],
              snippet_library.snippets[order[i]].cycle_limit
          ).cause != cist_ref_pkg::CAUSE_PASS)
        count++;
    end
    return count;
  endfunction

  // Parameters are drawn until at least half of the library sees the fault
  function automatic core_fault_t draw_fault(cist_ref_pkg::core_fault_e kind);
    core_fault_t fault;
    int unsigned seen;
    do begin
      case (kind)
        cist_ref_pkg::CORE_STUCK_BIT:    fault = make_fault(kind, draw.below(64), draw.chance(50));
        cist_ref_pkg::CORE_WRONG_TARGET: fault = make_fault(kind, draw.below(200));
        cist_ref_pkg::CORE_HANG:         fault = make_fault(kind, draw.below(240));
        default:                         fault = make_fault(kind, draw.below(2));
      endcase
      seen = detecting_snippets(fault);
    end while (2 * seen < order.size());
    return fault;
  endfunction

  task automatic plan_faults();
    cist_ref_pkg::core_fault_e kind;
    core_fault_t               fault;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      faulty[c] = !fault_free && planned_faulty(c);
      if (!faulty[c]) continue;
      kind  = cist_ref_pkg::core_fault_e'(1 + (NUM_CLUSTERS < 4 ? c % 4 : (c / 4) % 4));
      fault = draw_fault(kind);
      plant_fault(c, fault);
      $display("core %0d: %s, bit %0d at %0d, after %0d, store %0d, seen by %0d of %0d snippets",
               c, cist_ref_pkg::fault_name(kind), fault.bit_index, fault.bit_value, fault.after,
               fault.store_index, detecting_snippets(fault), order.size());
    end
  endtask

  // ==========================================================================
  // Log reader, as the interrupt handler would drain it
  // ==========================================================================

  task automatic drain_while_running();
    while (epoch_running) begin
      tb.settle(DRAIN_PERIOD);
      drain_log(LOG_ORDER_SLACK);
      if (cycle % PROGRESS_PERIOD < DRAIN_PERIOD)
        $display(
            "progress: cycle %0d, %0d verdicts, %0d log entries read",
            cycle,
            run_notes.size(),
            log_reads.size()
        );
    end
    drain_stopped = 1'b1;
  endtask

  // ==========================================================================
  // Per-core results
  // ==========================================================================

  // FIRST then PERMANENT, the second in a later window, quarantined at the
  // second verdict within the epoch, no run afterwards
  task automatic check_faulty_core(int unsigned core, output int unsigned first_epoch,
                                   output int unsigned misses);
    run_note_t first;
    run_note_t second;
    int        firsts = 0;
    int        permanents = 0;
    int        after_fence = 0;

    misses = 0;
    foreach (run_notes[i]) begin
      if (run_notes[i].core != core) continue;
      case (run_notes[i].verdict_class)
        cist_ref_pkg::CLASS_FIRST: begin
          first = run_notes[i];
          firsts++;
        end
        cist_ref_pkg::CLASS_PERMANENT: begin
          second = run_notes[i];
          permanents++;
        end
        default: if (permanents == 0 && run_notes[i].faulty) misses++;
      endcase
      if (fence_watch[core] && run_notes[i].boot_at > quarantined_at[core]) after_fence++;
    end
    first_epoch = first.epoch;

    tb_check(firsts == 1 && permanents == 1, $sformatf(
             "core %0d: %0d first and %0d permanent failures", core, firsts, permanents));
    if (firsts != 1 || permanents != 1) return;
    tb_check(first.end_at < second.boot_at && (first.snippet != second.snippet || picked_between(
             first.snippet, first.boot_at, second.boot_at)), $sformatf(
             "core %0d: second failure on snippet %0d not in a later window than the first on %0d",
             core,
             second.snippet,
             first.snippet
             ));
    tb_check(
        fence_watch[core] && quarantined_at[core] > second.boot_at &&
               quarantined_at[core] <= second.end_at && quarantine_epoch[core] == first.epoch,
        $sformatf(
        "core %0d: eligible fell at %0d in epoch %0d, second failure ran %0d to %0d",
        core,
        quarantined_at[core],
        quarantine_epoch[core],
        second.boot_at,
        second.end_at
        ));
    tb_check(after_fence == 0, $sformatf("core %0d: %0d runs after quarantine", core, after_fence));
  endtask

  function automatic string padded(string text, int unsigned width);
    string result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

  task automatic report_campaign(longint unsigned run_time);
    int unsigned first_epoch;
    int unsigned misses;
    int unsigned faults = 0;
    string       kind_name;
    string       line = {72{"-"}};

    $display("campaign: %s", line);
    $display("campaign: %s %5s %12s %17s %10s %7s", padded("fault kind", 14), "core",
             "first epoch", "quarantine epoch", "cycles", "misses");
    $display("campaign: %s", line);
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (!faulty[c]) begin
        tb_check(count_runs(c, -1, cist_ref_pkg::CLASS_FIRST) == 0 && !fence_watch[c], $sformatf(
                 "clean core %0d failed or was fenced", c));
        continue;
      end
      faults++;
      check_faulty_core(c, first_epoch, misses);
      if (fence_watch[c]) caught++;
      kind_name = padded(cist_ref_pkg::fault_name(fault_plan[c].kind), 14);
      $display("campaign: %s %5d %12d %17d %10d %7d", kind_name, c, first_epoch,
               quarantine_epoch[c], fence_watch[c] ? quarantined_at[c] - epoch_opened_at : 0,
               misses);
    end
    $display("campaign: %s", line);
    $display("campaign: %0d clusters, %0d faults, %0d quarantined, epoch of %0d cycles",
             NUM_CLUSTERS, faults, caught, run_time);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    longint unsigned started;

    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    fault_free = $test$plusargs("fault_free");
    tb.begin_test("t_fault_campaign", 64'd1701, 64'd40_000_000);
    tb.load_library(lib_path);
    load_traces(lib_path);
    draw = new(base_seed);
    tb.power_on();
    tb.configure(4000);
    foreach (snippet_library.snippets[i]) begin
      install_snippet(i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    plan_faults();
    tb.set_job_load(LOAD_PERCENT, MEAN_JOB);
    $display("jobs: %0d%% load, mean job %0d cycles, mean idle gap %0d cycles%s", LOAD_PERCENT,
             MEAN_JOB, MEAN_IDLE, fault_free ? ", no faults" : "");

    started       = cycle;
    epoch_running = 1'b1;
    open_epoch_now();
    fork
      drain_while_running();
    join_none
    tb.wait_epoch_closed(64'd30_000_000);
    epoch_running = 1'b0;
    wait (drain_stopped);

    // Every fault caught and fenced, clean cores untouched
    report_campaign(cycle - started);
    if (fault_free)
      tb_check(log_reads.size() == 0 && caught == 0 && sb.model.log_count() == 0, $sformatf(
               "fault-free run logged %0d entries and fenced %0d cores", log_reads.size(), caught));
    tb.expect_all_passed(order);
    check_reruns();
    tb.check_descriptors();
    check_log_drained(LOG_ORDER_SLACK);
    tb.check_bitmaps(1'b1);
    tb.check_quarantine();
    check_interrupts("campaign");
    $display("picks %0d, retries %0d, raced %0d, retry drops %0d", sb.model.picks,
             sb.model.retry_picks, sb.model.raced_picks, sb.model.retry_drops);
    tb.finish();
  end

endmodule
