// ============================================================================
// t_quar_clr_claimed.sv : QUAR_CLR of a claimed core waits for its release
// ============================================================================

module t_quar_clr_claimed #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned FAULTY_CORE = 2;
  localparam int unsigned FIRST_SNIPPET = 0;
  localparam int unsigned SECOND_SNIPPET = 1;
  localparam int unsigned WINDOW = 8000;

  // A command reaches the cluster and eligibility follows well within this
  localparam longint unsigned COMMAND_BOUND = 500;
  // Network stall that keeps the fence claim in DRAIN, below DRAIN_LIMIT
  localparam longint unsigned DRAIN_STALL = 600;
  localparam longint unsigned NEVER = 64'd1_000_000_000;
  // QUAR_CLR reaches the cluster within NUM_CLUSTERS + 8 cycles of its write
  localparam int unsigned COMMAND_DELAY = NUM_CLUSTERS + 8;
  // The long reset outlasts the abort and the release, the short one ends first
  localparam int unsigned LONG_RESET = 200;
  localparam int unsigned SHORT_RESET = 4;
  localparam logic [NUM_CORES-1:0] OTHER_CORES = ~(NUM_CORES'(1) << FAULTY_CORE);

  localparam logic [31:0] QUARANTINE_BIT = 32'h1 << IRQ_QUARANTINE;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                  lib_path;
  int unsigned            order          [$] = '{FIRST_SNIPPET, SECOND_SNIPPET};
  cist_tb_core_cfg        faulty;
  cist_tb_net_cfg         sink;
  logic            [31:0] value;
  logic            [31:0] meta;
  longint unsigned        start;
  longint unsigned        released_at;
  longint unsigned        rose_at;
  int unsigned            reset_lengths  [$] = '{LONG_RESET, SHORT_RESET};

  // --------------------------------------------------------------------------
  // Eligibility of the faulty core while it is granted
  // --------------------------------------------------------------------------
  bit                     watch_eligible;
  int unsigned            granted_eligible;

  always @(posedge tb.clk) begin
    if (watch_eligible && tb.disp_claim_gnt[FAULTY_CORE] && tb.disp_eligible[FAULTY_CORE]) begin
      granted_eligible++;
      if (granted_eligible == 1)
        tb_error($sformatf("core %0d: eligible while its grant is high", FAULTY_CORE));
    end
  end

  // --------------------------------------------------------------------------
  // Eligibility of the other cores through a manager reset
  // --------------------------------------------------------------------------
  logic                   manager_q = 1'b1;
  logic [NUM_CORES-1:0]   eligible_at_reset;
  longint unsigned        reset_at;
  int unsigned            others_changed;

  always @(posedge tb.clk) begin
    if (manager_q && !tb.mgr_rst_n) begin
      reset_at          = cycle;
      eligible_at_reset = tb.disp_eligible;
    end
    if (!tb.mgr_rst_n && ((tb.disp_eligible ^ eligible_at_reset) & OTHER_CORES) != '0) begin
      others_changed++;
      if (others_changed == 1)
        tb_error($sformatf(
                 "eligible %h in the manager reset, %h in its first cycle",
                 tb.disp_eligible,
                 eligible_at_reset
                 ));
    end
    manager_q <= tb.mgr_rst_n;
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic bit in_run();
    return tb.disp_claim_gnt[FAULTY_CORE] && tb.disp_claim_req[FAULTY_CORE] &&
        tb.core_rst_n[FAULTY_CORE] && tb.core_test_boot[FAULTY_CORE];
  endfunction

  task automatic wait_until_boots(int unsigned boots);
    start = cycle;
    while (faulty.boots < boots && cycle - start < 4 * WINDOW) tb.settle(1);
    tb_check(faulty.boots >= boots, $sformatf(
             "core %0d: %0d boots after %0d cycles, expected %0d",
             FAULTY_CORE,
             faulty.boots,
             4 * WINDOW,
             boots
             ));
  endtask

  task automatic wait_eligible(bit level, string what);
    start = cycle;
    while (tb.disp_eligible[FAULTY_CORE] != level && cycle - start < COMMAND_BOUND) tb.settle(1);
    tb_check(tb.disp_eligible[FAULTY_CORE] == level, $sformatf(
             "core %0d: eligible %0d %0d cycles after %s",
             FAULTY_CORE,
             tb.disp_eligible[FAULTY_CORE],
             COMMAND_BOUND,
             what
             ));
  endtask

  // Waits for request and then grant to fall, and returns the release cycle
  task automatic wait_release(output longint unsigned at);
    start = cycle;
    while (tb.disp_claim_req[FAULTY_CORE] && cycle - start < 4 * WINDOW) tb.settle(1);
    while (tb.disp_claim_gnt[FAULTY_CORE] && cycle - start < 4 * WINDOW) tb.settle(1);
    tb_check(!tb.disp_claim_gnt[FAULTY_CORE], $sformatf(
             "core %0d: still granted %0d cycles later", FAULTY_CORE, 4 * WINDOW));
    at = cycle;
  endtask

  // Eligibility rises after grant has fallen, and not before
  task automatic expect_rise_after_release(longint unsigned release_cycle, string what);
    wait_eligible(1'b1, what);
    rose_at = cycle;
    // Once the clear has taken effect the core may be claimed again for a run
    watch_eligible = 1'b0;
    tb_check(rose_at >= release_cycle && !tb.disp_claim_gnt[FAULTY_CORE], $sformatf(
             "core %0d: eligible rose at %0d, grant fell at %0d (%s)",
             FAULTY_CORE,
             rose_at,
             release_cycle,
             what
             ));
    tb.settle(2);
    tb_check(tb.core_rst_n[FAULTY_CORE] && !tb.core_test_boot[FAULTY_CORE], $sformatf(
             "core %0d: reset %0b test boot %0b after %s",
             FAULTY_CORE,
             tb.core_rst_n[FAULTY_CORE],
             tb.core_test_boot[FAULTY_CORE],
             what
             ));
  endtask

  // The next failure of the core is classified FIRST
  task automatic expect_first_failure(string what);
    wait_until_boots(faulty.boots + 1);
    wait_release(released_at);
    tb.settle(int'(COMMAND_BOUND));
    tb.apb.read(REG_LOG_STATUS, value);
    tb.apb.read(REG_LOG_META, meta);
    tb_check(value[7:0] == 8'd1 && meta[5:0] == 6'(FAULTY_CORE) &&
                 meta[21:20] == cist_ref_pkg::CLASS_FIRST, $sformatf(
             "%s: LOG_STATUS %h, LOG_META %h, expected a FIRST failure of core %0d",
             what,
             value,
             meta,
             FAULTY_CORE
             ));
  endtask

  // Quarantines the core in its next run and writes QUAR_CLR, which the claim holds
  task automatic hold_clear_in_run();
    wait_until_boots(faulty.boots + 1);
    tb.settle(20);
    tb_check(in_run(), $sformatf("core %0d: not in RUN after its boot", FAULTY_CORE));
    tb.quarantine_set(FAULTY_CORE);
    wait_eligible(1'b0, "QUAR_SET");
    watch_eligible = 1'b1;
    tb.apb.write(REG_QUAR_CLR, FAULTY_CORE);
    tb.settle(COMMAND_DELAY);
    tb.apb.read(REG_QUAR_LO, value);
    tb_check(value[FAULTY_CORE] && !tb.disp_eligible[FAULTY_CORE] && in_run(), $sformatf(
             "core %0d: QUAR_LO %h, eligible %0d, in RUN %0d with QUAR_CLR held",
             FAULTY_CORE,
             value,
             tb.disp_eligible[FAULTY_CORE],
             in_run()
             ));
  endtask

  // The reset aborts the claim, and the held clear acts as the claim ends
  task automatic reset_with_clear_held(int unsigned length);
    int unsigned     aborted_runs = faulty.aborted_runs;
    longint unsigned request_fell_at;
    longint unsigned reset_end;
    string           what = $sformatf("a manager reset of %0d cycles", length);

    tb.mgr_rst_n <= 1'b0;
    fork
      begin
        tb.settle(length);
        tb.mgr_rst_n <= 1'b1;
      end
      begin
        start = cycle;
        while (tb.disp_claim_req[FAULTY_CORE] && cycle - start < 4 * ABORT_LIMIT) tb.settle(1);
        request_fell_at = cycle;
        wait_release(released_at);
        expect_rise_after_release(released_at, what);
      end
    join
    reset_end = reset_at + length;
    $display("%s from %0d: request fell at %0d, grant at %0d, eligible rose at %0d", what,
             reset_at, request_fell_at, released_at, rose_at);
    sb.manager_reset();
    sb.model.quarantine_clear(FAULTY_CORE);

    tb_check(request_fell_at - reset_at <= ABORT_LIMIT, $sformatf(
             "core %0d: request fell %0d cycles after the manager reset began",
             FAULTY_CORE,
             request_fell_at - reset_at
             ));
    tb_check(faulty.aborted_runs == aborted_runs + 1, $sformatf(
             "core %0d: run not aborted by %s", FAULTY_CORE, what));
    tb_check(rose_at > released_at, $sformatf(
             "core %0d: eligible at %0d, before grant was sampled low at %0d",
             FAULTY_CORE,
             rose_at,
             released_at
             ));
    if (length == LONG_RESET)
      tb_check(released_at < reset_end && rose_at <= reset_end, $sformatf(
               "core %0d: grant low at %0d, eligible at %0d, reset ended at %0d",
               FAULTY_CORE,
               released_at,
               rose_at,
               reset_end
               ));
    else
      tb_check(released_at > reset_end, $sformatf(
               "core %0d: grant low at %0d, before the reset ended at %0d",
               FAULTY_CORE,
               released_at,
               reset_end
               ));
    tb.check_quarantine();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_quar_clr_claimed", 64'd1107, 64'd3_000_000);
    tb.load_library(lib_path);
    tb.power_on();
    tb.configure(WINDOW);
    foreach (order[i]) tb.install(order[i], order[i]);
    tb.program_rotation(order);

    // Stuck write-back bit: every run of the faulty core fails
    faulty                 = core_cfg(FAULTY_CORE);
    faulty.fault.kind      = FAULT_STUCK;
    faulty.fault.bit_index = 62;
    faulty.fault.bit_value = 1'b1;

    // ------------------------------------------------------------------------
    // Clear during RUN
    // ------------------------------------------------------------------------
    tb.open_epoch();

    // First failure on the first window's snippet, so the core is suspect
    wait_until_boots(1);
    wait_release(released_at);
    tb.settle(int'(COMMAND_BOUND));
    tb.apb.read(REG_LOG_STATUS, value);
    tb.apb.read(REG_LOG_META, meta);
    tb_check(value[7:0] == 8'd1 && meta[5:0] == 6'(FAULTY_CORE) &&
                 meta[13:6] == 8'(FIRST_SNIPPET) && meta[21:20] == cist_ref_pkg::CLASS_FIRST,
             $sformatf("after the first failure: LOG_STATUS %h, LOG_META %h", value, meta));

    // Second run, on the next window's snippet
    wait_until_boots(2);
    tb.settle(20);
    tb_check(in_run(), $sformatf("core %0d: not in RUN after its second boot", FAULTY_CORE));
    tb.quarantine_set(FAULTY_CORE);
    wait_eligible(1'b0, "QUAR_SET");
    watch_eligible = 1'b1;
    tb_check(in_run(), $sformatf("core %0d: run ended before QUAR_CLR was written", FAULTY_CORE));

    // The model is told of the clear at the release, where it takes effect
    tb.apb.write(REG_QUAR_CLR, FAULTY_CORE);
    tb_check(in_run(), $sformatf("core %0d: run ended while QUAR_CLR was written", FAULTY_CORE));
    tb.settle(int'(COMMAND_BOUND));
    tb_check(!tb.disp_eligible[FAULTY_CORE], $sformatf(
             "core %0d: eligible again %0d cycles after QUAR_CLR, still claimed",
             FAULTY_CORE,
             COMMAND_BOUND
             ));
    tb.apb.read(REG_QUAR_LO, value);
    tb_check(value[FAULTY_CORE], $sformatf(
             "QUAR_LO %h %0d cycles after QUAR_CLR, core %0d still claimed",
             value,
             COMMAND_BOUND,
             FAULTY_CORE
             ));

    // The failing run is classified with quarantine and suspect still set
    wait_release(released_at);
    sb.model.quarantine_clear(FAULTY_CORE);
    fork
      expect_rise_after_release(released_at, "the release of the run");
      tb.settle(int'(COMMAND_BOUND));
    join
    tb.apb.read(REG_IRQ_STATUS, value);
    tb_check((value & QUARANTINE_BIT) != 0, $sformatf(
             "IRQ_STATUS %h after the failure of a suspect core, expected QUARANTINE", value));
    tb.apb.read(REG_LOG_STATUS, value);
    tb_check(value[7:0] == 8'd2, $sformatf("LOG_STATUS %h after the second failure", value));
    tb.apb.write(REG_LOG_POP, 32'h1);
    tb.apb.read(REG_LOG_META, meta);
    tb_check(meta[5:0] == 6'(FAULTY_CORE) && meta[13:6] == 8'(SECOND_SNIPPET) &&
                 meta[19:18] == cist_ref_pkg::CAUSE_MISMATCH &&
                 meta[21:20] == cist_ref_pkg::CLASS_PERMANENT, $sformatf(
             "LOG_META %h of the second failure, expected core %0d snippet %0d MISMATCH PERMANENT",
             meta,
             FAULTY_CORE,
             SECOND_SNIPPET
             ));
    tb.apb.write(REG_LOG_POP, 32'h1);
    void'(sb.model.log.pop_front());
    void'(sb.model.log.pop_front());

    // Both are cleared at the release, and the core is back in pass-through
    tb.apb.read(REG_QUAR_LO, value);
    tb_check(!value[FAULTY_CORE], $sformatf("QUAR_LO %h after the release", value));
    watch_eligible = 1'b0;

    // The next failure finds the core not suspect; the model predicts the rest
    tb.wait_epoch_closed(64'd1_500_000);
    tb.check_results();

    // ------------------------------------------------------------------------
    // Clear during the drain of a fence claim
    // ------------------------------------------------------------------------
    // Starts from a core in pass-through, whatever the first case left
    faulty.fault.kind = FAULT_NONE;
    tb.quarantine_clear(FAULTY_CORE);
    wait_eligible(1'b1, "QUAR_CLR of a core that is not claimed");
    tb.check_quarantine();

    // Reads are held by the network, so the fence claim cannot leave DRAIN
    sink                = net_cfg(FAULTY_CORE, 1'b1);
    sink.stall_until    = NEVER;
    faulty.idle_percent = 100;
    tb.settle(50);
    tb_check(faulty.outstanding > 0, "no read outstanding before the fence");

    watch_eligible = 1'b1;
    tb.quarantine_set(FAULTY_CORE);
    start = cycle;
    while (!tb.disp_claim_gnt[FAULTY_CORE] && cycle - start < COMMAND_BOUND) tb.settle(1);
    tb_check(tb.disp_claim_gnt[FAULTY_CORE], "fence claim not granted");
    faulty.idle_percent = 0;
    tb.settle(20);
    tb_check(tb.disp_claim_gnt[FAULTY_CORE] && tb.core_rst_n[FAULTY_CORE] &&
                 !tb.core_test_boot[FAULTY_CORE], $sformatf(
             "core %0d: not in the drain of its fence claim", FAULTY_CORE));
    tb.apb.write(REG_QUAR_CLR, FAULTY_CORE);
    tb_check(tb.disp_claim_gnt[FAULTY_CORE] && tb.core_rst_n[FAULTY_CORE], $sformatf(
             "core %0d: drain ended while QUAR_CLR was written", FAULTY_CORE));
    tb.settle(int'(COMMAND_BOUND));
    tb_check(!tb.disp_eligible[FAULTY_CORE], $sformatf(
             "core %0d: eligible %0d cycles after QUAR_CLR in the drain of its fence claim",
             FAULTY_CORE,
             COMMAND_BOUND
             ));

    // The drain ends, the fence claim ends, and then the clear takes effect
    sink.stall_until = cycle + DRAIN_STALL - COMMAND_BOUND;
    wait_release(released_at);
    sb.model.quarantine_clear(FAULTY_CORE);
    expect_rise_after_release(released_at, "the release of the fence claim");
    watch_eligible = 1'b0;
    tb.check_quarantine();

    // ------------------------------------------------------------------------
    // Manager reset while the clear is held
    // ------------------------------------------------------------------------
    // A first failure makes the core suspect, and its next run holds the
    // clear. The next epoch starts after the reset and shows suspect cleared.
    faulty.fault.kind = FAULT_STUCK;
    tb.open_epoch();
    expect_first_failure("before the manager resets");
    foreach (reset_lengths[i]) begin
      hold_clear_in_run();
      reset_with_clear_held(reset_lengths[i]);
      tb.configure(WINDOW);
      foreach (order[j]) tb.install(order[j], order[j]);
      tb.program_rotation(order);
      tb.open_epoch();
      expect_first_failure($sformatf("after a manager reset of %0d cycles", reset_lengths[i]));
    end
    tb.wait_epoch_closed(64'd1_500_000);
    tb.check_results();
    tb_check(granted_eligible == 0 && others_changed == 0, $sformatf(
             "core %0d eligible in %0d granted cycles, other cores changed in %0d reset cycles",
             FAULTY_CORE,
             granted_eligible,
             others_changed
             ));
    tb.finish();
  end

endmodule
