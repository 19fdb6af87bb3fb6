// ============================================================================
// t_coverage.sv : core-snippet pair coverage at 70% job load
// ============================================================================

module t_coverage #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;

  // Idle gaps of mean 8000 cycles and 30% idle time: arrivals every 8000
  // cycles on average and jobs of 5600, so that the load is 70%.
  localparam int unsigned LOAD_PERCENT = 70;
  localparam int unsigned MEAN_JOB = 5600;
  localparam int unsigned JOB_TRAFFIC = 10;
  localparam int unsigned WINDOW = 8000;

  localparam longint unsigned HORIZON = 3_000_000;
  localparam real TARGET = 0.99;
  localparam int unsigned SAMPLE = 256;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                  lib_path;
  int unsigned            order             [        $];
  longint unsigned        warm_up;
  longint unsigned        opened;
  longint unsigned        pass_time         [NUM_CORES] [256];
  int unsigned            pairs;
  int unsigned            passed;
  int unsigned            passed_by_horizon;
  int unsigned            recorded;
  longint unsigned        target_time;
  bit                     sampling;
  longint unsigned        point;
  int unsigned            count;
  logic            [31:0] status;

  // --------------------------------------------------------------------------
  // Pass times from the reference model, sampled while the epoch is open
  // --------------------------------------------------------------------------
  always @(posedge tb.clk) begin
    logic [63:0] row;
    if (sampling && cycle % SAMPLE == 0) begin
      foreach (order[i]) begin
        row = sb.model.pass_row(8'(order[i]), 1'b0);
        for (int unsigned c = 0; c < NUM_CORES; c++) begin
          if (row[c] && pass_time[c][order[i]] == 0) begin
            pass_time[c][order[i]] = cycle - opened;
            passed++;
            if (cycle - opened <= HORIZON) passed_by_horizon++;
            if (target_time == 0 && real'(passed) >= TARGET * real'(pairs))
              target_time = cycle - opened;
          end
        end
      end
    end
  end

  // Pairs passed by a point in time, for the report
  function automatic int unsigned passed_at(longint unsigned point);
    int unsigned count = 0;
    foreach (order[i])
    for (int unsigned c = 0; c < NUM_CORES; c++)
    if (pass_time[c][order[i]] != 0 && pass_time[c][order[i]] <= point) count++;
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "build/images/coverage.lst";
    if (!$value$plusargs("warm_up=%d", warm_up)) warm_up = 200_000;
    tb.begin_test("t_coverage", 64'd1313, warm_up + HORIZON + 400_000);
    tb.load_library(lib_path);
    tb.power_on();

    tb.configure(WINDOW);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    pairs = NUM_CORES * order.size();

    // Jobs run for a while first, so that the epoch opens on settled queues
    tb.set_job_load(LOAD_PERCENT, MEAN_JOB, JOB_TRAFFIC);
    $display("jobs: %0d%% load, mean job %0d cycles, mean gap between arrivals %0d cycles",
             LOAD_PERCENT, MEAN_JOB, MEAN_JOB * 100 / LOAD_PERCENT);
    tb.settle(int'(warm_up));

    tb.open_epoch();
    opened   = cycle;
    sampling = 1'b1;

    // Until every pair has passed or the horizon is reached
    do begin
      tb.settle(2000);
      tb.apb.read(REG_STATUS, status);
    end while (status[0] && cycle - opened <= HORIZON);
    tb.settle(SAMPLE);

    if (!status[0]) begin
      sb.close_epoch(cist_ref_pkg::CLOSE_COMPLETE);
      $display("coverage: epoch %0d complete after %0d cycles", sb.epoch_tag, cycle - opened);
    end else begin
      tb.apb.write(REG_CTRL, CTRL_TEST_EN | CTRL_EPOCH_CLOSE);
      do begin
        tb.settle(200);
        tb.apb.read(REG_STATUS, status);
      end while (status[0] && cycle - opened <= HORIZON + 200_000);
      tb_check(!status[0], "epoch still open 200000 cycles after the close request");
      sb.close_epoch(cist_ref_pkg::CLOSE_SOFTWARE);
      $display("coverage: epoch %0d closed by software after %0d cycles", sb.epoch_tag,
               cycle - opened);
    end
    sampling = 1'b0;
    tb.check_results();

    // The sampled pass times cover every pass of the closed epoch
    foreach (order[i]) recorded += $countones(sb.model.pass_row(8'(order[i]), 1'b1));
    tb_check(passed == recorded, $sformatf(
             "%0d pass times sampled, %0d passes recorded", passed, recorded));
    for (int unsigned c = 0; c < NUM_CORES; c++)
    tb_check(!sb.model.quarantined(c), $sformatf("core %0d quarantined in a fault-free run", c));

    $display("coverage: %0d cores, %0d snippets, window %0d cycles", NUM_CORES, order.size(),
             WINDOW);
    for (int step = 1; step <= 6; step++) begin
      point = step * HORIZON / 6;
      count = passed_at(point);
      $display("coverage: %8d cycles  %5d of %0d pairs passed (%.4f)", point, count, pairs,
               real'(count) / real'(pairs));
    end
    $display("coverage: passed within %0d cycles: %.4f, target %.2f", HORIZON,
             real'(passed_by_horizon) / real'(pairs), TARGET);
    if (target_time != 0)
      $display("coverage: %.0f%% of pairs passed after %0d cycles", 100 * TARGET, target_time);
    else $display("coverage: %.0f%% of pairs never passed", 100 * TARGET);
    tb_check(real'(passed_by_horizon) >= TARGET * real'(pairs), $sformatf(
             "%0d of %0d pairs passed within %0d cycles", passed_by_horizon, pairs, HORIZON));
    tb.finish();
  end

endmodule
