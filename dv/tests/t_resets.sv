// ============================================================================
// t_resets.sv : manager reset in every claim state, system reset
// ============================================================================

module t_resets #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned FENCED = 3;
  localparam int unsigned MGR_RESET_CYCLES = 12;
  localparam int unsigned STATE_TIMEOUT = 200_000;

  typedef enum int {
    AT_REQUEST,
    AT_DRAIN,
    AT_INIT,
    AT_RUN,
    AT_END,
    AT_RELEASE
  } target_e;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string lib_path;
  int unsigned order[$];

  // ==========================================================================
  // Claim history, sampled between clock edges
  // ==========================================================================
  bit ran[NUM_CORES];
  int release_hold[NUM_CORES];

  always @(negedge tb.clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (tb.disp_claim_req[c] && tb.disp_claim_gnt[c] && tb.core_rst_n[c] && tb.core_test_boot[c])
        ran[c] = 1'b1;
      if (!tb.disp_claim_req[c] && !tb.disp_claim_gnt[c]) ran[c] = 1'b0;

      // Grant held after the run, so that RELEASE lasts
      if (release_hold[c] > 0 && tb.disp_claim_req[c] && tb.disp_claim_gnt[c] &&
          tb.core_rst_n[c] && tb.core_test_boot[c]) begin
        tb.disp.release_wait[c] = release_hold[c];
        release_hold[c] = 0;
      end
    end
  end

  // ==========================================================================
  // Manager reset rules at the ports
  // ==========================================================================
  logic                            mgr_q = 1'b1;
  logic            [NUM_CORES-1:0] req_q;
  logic            [NUM_CORES-1:0] eligible_at_reset;
  longint unsigned                 reset_at;
  int unsigned                     after_reset = 64;
  bit                              reset_claimed     [NUM_CORES];
  bit                              reset_early       [NUM_CORES];
  int unsigned                     reset_aborts;
  int unsigned                     worst_reset_abort;
  bit                              fence_settled;

  always @(posedge tb.clk) begin
    int unsigned length;
    int unsigned expected;
    if (!tb.sys_rst_n) begin
      foreach (reset_claimed[c]) reset_claimed[c] = 1'b0;
    end else begin
      if (!tb.mgr_rst_n && tb.apb_pready) tb_error("PREADY high while the manager was in reset");

      // First cycle of the reset: every claimed core is aborted
      if (mgr_q && !tb.mgr_rst_n) begin
        reset_at          = cycle;
        eligible_at_reset = tb.disp_eligible;
        after_reset       = 0;
        for (int c = 0; c < NUM_CORES; c++) begin
          reset_claimed[c] = tb.disp_claim_req[c] && tb.disp_claim_gnt[c];
          reset_early[c]   = tb.core_rst_n[c] && !tb.core_test_boot[c];
        end
      end

      if (!tb.mgr_rst_n && (tb.disp_claim_req & ~req_q) != '0)
        tb_error(
            $sformatf(
            "claim request raised during the manager reset: %h, before %h", tb.disp_claim_req, req_q
            ));

      // Eligible holds through the reset and for a while after it
      if (!tb.mgr_rst_n || after_reset < 64) begin
        tb_check(
            tb.disp_eligible == eligible_at_reset, $sformatf(
            "eligible %h across the manager reset, %h before", tb.disp_eligible, eligible_at_reset
            ));
        if (tb.mgr_rst_n) after_reset++;
      end

      for (int c = 0; c < NUM_CORES; c++) begin
        if (reset_claimed[c] && !tb.disp_claim_req[c]) begin
          length           = int'(cycle - reset_at);
          expected         = reset_early[c] ? 1 : rst_pulse + 1;
          reset_claimed[c] = 1'b0;
          reset_aborts++;
          if (length > worst_reset_abort) worst_reset_abort = length;
          tb_check(length <= ABORT_LIMIT && length == expected, $sformatf(
                   "core %0d: request fell %0d cycles after the manager reset began, expected %0d",
                   c,
                   length,
                   expected
                   ));
        end
      end

      if (fence_settled)
        tb_check(!tb.core_rst_n[FENCED] && !tb.disp_eligible[FENCED] && !tb.disp_claim_req[FENCED],
                 $sformatf(
                 "fenced core %0d: reset %0d, eligible %0d, request %0d",
                 FENCED,
                 tb.core_rst_n[FENCED],
                 tb.disp_eligible[FENCED],
                 tb.disp_claim_req[FENCED]
                 ));
    end
    mgr_q <= tb.mgr_rst_n;
    req_q <= tb.disp_claim_req;
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic start_epoch(int unsigned window);
    order.delete();
    tb.configure(window);
    foreach (snippet_library.snippets[i]) begin
      tb.install(i, i);
      order.push_back(i);
    end
    tb.program_rotation(order);
    tb.open_epoch();
  endtask

  // A long job keeps the dispatcher from granting the core
  task automatic hold_core(int unsigned c);
    cist_tb_core_cfg settings = core_cfg(c);
    longint unsigned start = cycle;
    settings.traffic_percent = 0;
    do @(negedge tb.clk); while (tb.disp_claim_gnt[c] && cycle - start < STATE_TIMEOUT);
    tb.disp.mean_job[c] = 50_000_000;
    tb.disp.queue[c].push_back(cycle);
    while (!tb.job_active[c] && cycle - start < STATE_TIMEOUT) tb.settle(1);
    tb_check(tb.job_active[c], $sformatf("core %0d: holding job not dispatched", c));
    tb.disp.mean_job[c] = 400;
  endtask

  task automatic end_hold(int unsigned c);
    @(negedge tb.clk);
    if (tb.job_active[c]) tb.disp.job_left[c] = 1;
  endtask

  function automatic bit in_target(target_e target, int unsigned c);
    bit claimed = tb.disp_claim_req[c] && tb.disp_claim_gnt[c];
    case (target)
      AT_REQUEST: return tb.disp_claim_req[c] && !tb.disp_claim_gnt[c];
      AT_DRAIN: return claimed && tb.core_rst_n[c] && !tb.core_test_boot[c];
      AT_INIT: return claimed && !tb.core_rst_n[c] && tb.core_test_boot[c] && !ran[c];
      AT_RUN: return claimed && tb.core_rst_n[c] && tb.core_test_boot[c];
      AT_END: return claimed && !tb.core_rst_n[c] && ran[c];
      default: return !tb.disp_claim_req[c] && tb.disp_claim_gnt[c] && !tb.core_rst_n[c] && ran[c];
    endcase
  endfunction

  // Cycles spent in the target state before the reset, END taken at once
  function automatic int unsigned settle_cycles(target_e target);
    case (target)
      AT_REQUEST: return 4;
      AT_DRAIN:   return 3;
      AT_INIT:    return 20;
      AT_RUN:     return 100;
      AT_END:     return 1;
      default:    return 3;
    endcase
  endfunction

  // Sampled at rising edges, so that the reset starts in the next cycle
  task automatic wait_target(target_e target, int unsigned c);
    longint unsigned start = cycle;
    int unsigned     count = 0;
    while (count < settle_cycles(
        target
    ) && cycle - start < STATE_TIMEOUT) begin
      @(posedge tb.clk);
      count = in_target(target, c) ? count + 1 : 0;
    end
    tb_check(count >= settle_cycles(target), $sformatf(
             "core %0d never stayed in %s", c, target.name()));
  endtask

  task automatic check_manager_registers();
    logic [31:0] low;
    logic [31:0] high;
    tb.apb.expect_read(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after the manager reset");
    tb.apb.expect_read(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after the manager reset");
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'h0, 32'hFFFF_FFFF,
                       "EPOCH_COUNT after the manager reset");
    tb.apb.expect_read(REG_LOG_STATUS, 32'h0, 32'hFFFF_FFFF, "LOG_STATUS after the manager reset");
    tb.apb.expect_read(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after the manager reset");
    tb.apb.expect_read(REG_WINDOW_LEN, 32'd8000, 32'hFFFF_FFFF,
                       "WINDOW_LEN after the manager reset");
    tb.apb.expect_read(REG_RST_PULSE, 32'd16, 32'hFFFF_FFFF, "RST_PULSE after the manager reset");
    tb.apb.expect_read(REG_DRAIN_LIMIT, 32'd1024, 32'hFFFF_FFFF,
                       "DRAIN_LIMIT after the manager reset");
    foreach (order[i]) begin
      for (int map = 0; map < 2; map++) begin
        tb.apb.write(REG_PASS_SEL, {23'd0, map[0], 8'(order[i])});
        tb.apb.read(REG_PASS_LO, low);
        tb.apb.read(REG_PASS_HI, high);
        tb_check({high, low} == '0, $sformatf(
                 "pass map %0d of snippet %0d holds %h after the manager reset",
                 map,
                 order[i],
                 {
                   high, low
                 }
                 ));
      end
    end
    tb.check_quarantine();
  endtask

  // --------------------------------------------------------------------------
  // Manager reset with core 1 (core 0 for REQUEST) in the target state
  // --------------------------------------------------------------------------
  // Core 0 runs a long job, so that it stays in pass-through for the
  // first-cycle transfer after the reset.
  task automatic manager_reset_at(target_e target, bit apb_across);
    int unsigned     core = target == AT_REQUEST ? 0 : 1;
    cist_tb_core_cfg settings = core_cfg(core);
    cist_tb_net_cfg  sink_i = net_cfg(core, 1'b0);
    cist_tb_net_cfg  sink_d = net_cfg(core, 1'b1);
    longint unsigned start;

    start_epoch(3000);
    hold_core(0);
    if (target == AT_DRAIN) begin
      settings.idle_percent = 100;
      sink_i.stall_until    = '1;
      sink_d.stall_until    = '1;
    end
    if (target == AT_RELEASE) release_hold[core] = 40;

    wait_target(target, core);
    $display("manager reset with core %0d in %s, claims %b, requests %b", core, target.name(),
             tb.disp_claim_gnt, tb.disp_claim_req);
    tb.reset_pulse(1'b1, MGR_RESET_CYCLES, 0, apb_across);

    case (target)
      AT_REQUEST: begin
        // The request stays until granted, and the grant finds nothing to run
        tb_check(tb.disp_claim_req[core] && !tb.disp_claim_gnt[core], $sformatf(
                 "core %0d: request %0d, grant %0d after the manager reset",
                 core,
                 tb.disp_claim_req[core],
                 tb.disp_claim_gnt[core]
                 ));
        end_hold(core);
        start = cycle;
        while (!tb.disp_claim_gnt[core] && cycle - start < 100) tb.settle(1);
        tb_check(tb.disp_claim_gnt[core], $sformatf("core %0d: no grant after its job", core));
        start = cycle;
        while ((tb.disp_claim_req[core] || tb.disp_claim_gnt[core]) && cycle - start < 100) begin
          tb_check(tb.core_rst_n[core] && !tb.core_test_boot[core], $sformatf(
                   "core %0d: touched by a claim with nothing to run", core));
          if (tb.disp_claim_req[core])
            tb_check(cycle - start <= 2, $sformatf(
                     "core %0d: request still high %0d cycles after a grant with nothing to run",
                     core,
                     cycle - start
                     ));
          tb.settle(1);
        end
      end
      AT_DRAIN: begin
        sink_i.stall_until    = cycle;
        sink_d.stall_until    = cycle;
        settings.idle_percent = 20;
      end
      AT_RELEASE: begin
        start = cycle;
        while (tb.disp_claim_gnt[core] && cycle - start < 200) begin
          tb_check(!tb.core_rst_n[core], $sformatf(
                   "core %0d: out of reset with grant high after the manager reset", core));
          tb.settle(1);
        end
      end
      default: ;
    endcase

    // No epoch is open, so every claim and request left from before the reset ends
    check_manager_registers();
    end_hold(0);
    tb.settle(10);
    start = cycle;
    while ((tb.disp_claim_gnt != '0 || (tb.disp_claim_req & ~(1 << FENCED)) != '0) &&
           cycle - start < 2000)
      tb.settle(1);
    tb_check(
        tb.disp_claim_gnt == '0 && (tb.disp_claim_req & ~(1 << FENCED)) == '0, $sformatf(
        "claims %b, requests %b left after the manager reset", tb.disp_claim_gnt, tb.disp_claim_req
        ));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    cist_tb_core_cfg settings;
    longint unsigned start;

    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_resets", 64'd909, 64'd3_000_000);
    tb.load_library(lib_path);
    tb.power_on();
    tb.set_network_latency(4, 20, 70, 10);
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      settings              = core_cfg(c);
      settings.idle_percent = 20;
      settings.late_percent = 20;
    end

    // One core fenced by software for every manager reset
    tb.quarantine_set(FENCED);
    start = cycle;
    while ((tb.core_rst_n[FENCED] || tb.disp_claim_gnt[FENCED] || tb.disp_claim_req[FENCED]) &&
           cycle - start < 2000)
    tb.settle(1);
    tb.settle(2);
    fence_settled = 1'b1;

    for (int target = AT_REQUEST; target <= AT_RELEASE; target++)
    manager_reset_at(target_e'(target), target[0]);
    tb_check(reset_aborts >= 4, $sformatf("manager resets aborted %0d claims", reset_aborts));

    // System reset under jobs, traffic and a library fetch
    tb.set_job_load_for_runs(30, 20);
    start_epoch(3000);
    start = cycle;
    while (!(tb.disp_claim_gnt != '0 && (tb.dram.outstanding() > 0 || cycle - start > 50_000)) &&
           cycle - start < STATE_TIMEOUT)
    tb.settle(1);
    $display("system reset with claims %b, %0d library bursts outstanding", tb.disp_claim_gnt,
             tb.dram.outstanding());
    tb_check(tb.disp_claim_gnt != '0, "no claim in flight for the system reset");
    fence_settled = 1'b0;
    tb.reset_pulse(1'b0, 6, 0);
    tb.apb.expect_read(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after the system reset");
    tb.apb.expect_read(REG_EPOCH_COUNT, 32'h0, 32'hFFFF_FFFF, "EPOCH_COUNT after the system reset");
    tb.check_quarantine();

    // A full epoch after it
    tb.disp.restart_arrivals();
    start_epoch(3000);
    tb.wait_epoch_closed(64'd1_000_000);
    tb.expect_all_passed(order);
    tb.check_results();

    $display("manager resets: %0d claims released, worst %0d cycles", reset_aborts,
             worst_reset_abort);
    tb.finish();
  end

endmodule
