// ============================================================================
// t_abort.sv : job requests at every point of a claim, two reset pulses
// ============================================================================

module t_abort #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                  lib_path;
  int unsigned            order      [$];
  int unsigned            pulses     [2] = '{16, 32};
  int unsigned            drains;
  int unsigned            busy;
  int unsigned            last_core;
  int unsigned            last_count;
  int unsigned            earlier    [4];
  logic            [31:0] row;
  cist_tb_core_cfg        settings;
  cist_tb_net_cfg         sink;

  // One plan per core of every cluster, rotated between the two epochs
  task automatic plan(int unsigned round);
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      settings              = core_cfg(c);
      settings.idle_percent = 0;
      case ((c + round) % 4)
        0: begin
          tb.disp.abort_plan[c]  = ABORT_GRANT;
          tb.disp.abort_delay[c] = 0;
        end
        1: begin
          // Reads and writes into a slow network while idle, so that the drain has work
          tb.disp.abort_plan[c]  = ABORT_DRAIN;
          tb.disp.abort_delay[c] = 2;
          settings.idle_percent  = 20;
          for (int port = 0; port < 2; port++) begin
            sink               = net_cfg(c, port[0]);
            sink.latency_min   = 30;
            sink.latency_max   = 45;
            sink.ready_percent = 40;
          end
        end
        2: begin
          tb.disp.abort_plan[c]  = ABORT_INIT;
          tb.disp.abort_delay[c] = round == 0 ? 40 : 0;
        end
        default: begin
          tb.disp.abort_plan[c]  = ABORT_RUN;
          tb.disp.abort_delay[c] = round == 0 ? 25 : 0;
        end
      endcase
      tb.disp.abort_repeat[c] = 1;
    end
    last_core = (2 + round) % 4;
    settings = core_cfg(last_core);
    settings.abort_last_retire = 1'b1;
    tb.disp.restart_arrivals();
  endtask

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_abort", 64'd707, 64'd2_000_000);
    tb.load_library(lib_path);
    tb.power_on();

    foreach (pulses[round]) begin
      foreach (tb.disp.aborts_by_stage[s]) earlier[s] = tb.disp.aborts_by_stage[s];
      tb.configure(4000, pulses[round]);
      order.delete();
      foreach (snippet_library.snippets[i]) begin
        tb.install(i, i);
        order.push_back(i);
      end
      tb.program_rotation(order);
      plan(round);
      last_count = core_cfg(last_core).last_retire_aborts;
      tb.open_epoch();

      // A job in the last RUN cycle leaves no verdict behind
      settings = core_cfg(last_core);
      while (settings.last_retire_aborts == last_count && cycle < 900_000 * (round + 1))
      tb.settle(10);
      tb_check(settings.last_retire_aborts > last_count, "no job request met the last RUN cycle");
      tb.settle(60);
      tb.apb.write(REG_PASS_SEL, settings.last_retire_snippet);
      tb.apb.read(REG_PASS_LO, row);
      tb_check(!row[last_core], $sformatf(
               "core %0d: verdict recorded for a run aborted in its last cycle", last_core));

      tb.wait_epoch_closed(64'd900_000);
      tb.expect_all_passed(order);
      tb.check_results();

      $display("RST_PULSE %0d: aborts in grant or drain %0d, INIT %0d, RUN %0d, END %0d",
               pulses[round], tb.disp.aborts_by_stage[0] - earlier[0],
               tb.disp.aborts_by_stage[1] - earlier[1], tb.disp.aborts_by_stage[2] - earlier[2],
               tb.disp.aborts_by_stage[3] - earlier[3]);
      tb_check(
          tb.disp.aborts_by_stage[0] - earlier[0] >= 2 * NUM_CLUSTERS &&
               tb.disp.aborts_by_stage[1] - earlier[1] >= NUM_CLUSTERS &&
               tb.disp.aborts_by_stage[2] - earlier[2] >= NUM_CLUSTERS + 1,
          "not every planned abort happened");
    end

    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      busy += core_cfg(c).busy_at_grant;
      for (int port = 0; port < 2; port++) drains += net_cfg(c, port[0]).drain_requests;
    end
    $display("grants with traffic in flight %0d, requests presented in a grant cycle %0d", busy,
             drains);
    tb_check(busy > 0 && drains > 0, "no traffic was in flight when a grant rose");
    tb.disp.report();
    tb_check(tb.disp.worst_abort <= ABORT_LIMIT, $sformatf(
             "worst abort %0d cycles", tb.disp.worst_abort));
    tb.finish();
  end

endmodule
