// ============================================================================
// t_epochs.sv : epoch open, close, reopen and pass maps
// ============================================================================

module t_epochs #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;

  // Three copies of one short snippet, so that every window is short
  localparam int unsigned SHORT = 5;
  localparam int unsigned FIRST_COPY = 20;
  localparam int unsigned SECOND_COPY = 21;

  localparam int unsigned WINDOW = 2000;
  localparam int unsigned DEADLINE = 3000;
  localparam int unsigned FAULTY_CORE = 1;

  // A close command reaches every cluster well within this many cycles
  localparam int unsigned CLOSE_SLACK = 50;
  localparam longint unsigned NEVER = 64'd1_000_000_000;

  localparam logic [31:0] DONE_BIT = 32'h1 << IRQ_EPOCH_DONE;
  localparam logic [31:0] MISSED_BIT = 32'h1 << IRQ_EPOCH_MISSED;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                  lib_path;
  int unsigned            order            [$] = '{SHORT, FIRST_COPY, SECOND_COPY};
  logic            [31:0] irq_enables;

  // --------------------------------------------------------------------------
  // Epoch state as the model sees it
  // --------------------------------------------------------------------------
  bit                     auto_reopen;
  bit                     watch_done;
  int unsigned            done_edges;
  longint unsigned        done_at;
  longint unsigned        epoch_begin;
  longint unsigned        opened_at;
  longint unsigned        claims_closed_at;
  logic                   irq_q;

  // An EPOCH_DONE edge is the end of a complete close. Every run of the
  // closed epoch has released its core by then, so the model closes here,
  // and opens again at once when the design reopens by itself.
  always @(posedge tb.clk) begin
    if (watch_done && tb.irq && !irq_q) begin
      done_edges++;
      done_at = cycle;
      sb.close_epoch(cist_ref_pkg::CLOSE_COMPLETE);
      if (auto_reopen) begin
        sb.open_epoch();
        epoch_begin      = cycle;
        claims_closed_at = 0;
      end else begin
        claims_closed_at = cycle;
      end
    end
    irq_q <= tb.irq;
  end

  // --------------------------------------------------------------------------
  // Claims, runs and library fetches
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned     core;
    int unsigned     snippet;
    int unsigned     epoch;
    cause_e          cause;
    longint unsigned boot_at;
    longint unsigned end_at;
  } run_note_t;

  run_note_t                       notes     [        $];
  int unsigned                     runs_seen;
  longint unsigned                 grant_at  [NUM_CORES];
  longint unsigned                 boot_at   [NUM_CORES];
  longint unsigned                 end_at    [NUM_CORES];
  longint unsigned                 fetch_at  [      256] [$];
  logic            [NUM_CORES-1:0] req_q;
  logic            [NUM_CORES-1:0] gnt_q;
  logic            [NUM_CORES-1:0] rst_q;

  function automatic bit fetched_between(int unsigned descriptor, longint unsigned first,
                                         longint unsigned last);
    for (int i = 0; i < fetch_at[descriptor].size(); i++)
    if (fetch_at[descriptor][i] > first && fetch_at[descriptor][i] < last) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge tb.clk) begin
    logic [39:0] offset;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (tb.disp_claim_req[c] && !req_q[c] && claims_closed_at != 0)
        tb_check(cycle <= claims_closed_at + CLOSE_SLACK, $sformatf(
                 "core %0d: claim request at %0d, epoch closed at %0d", c, cycle, claims_closed_at
                 ));
      if (tb.disp_claim_gnt[c] && !gnt_q[c]) grant_at[c] = cycle;
      if (!rst_q[c] && tb.core_rst_n[c] && tb.core_test_boot[c]) begin
        boot_at[c] = cycle;
        if (claims_closed_at != 0)
          tb_check(grant_at[c] <= claims_closed_at + CLOSE_SLACK, $sformatf(
                   "core %0d: run started at %0d on a grant at %0d, epoch closed at %0d",
                   c,
                   cycle,
                   grant_at[c],
                   claims_closed_at
                   ));
      end
      if (req_q[c] && !tb.disp_claim_req[c]) end_at[c] = cycle;
    end
    if (tb.lib_ar_valid && tb.lib_ar_ready) begin
      offset = tb.lib_ar_addr - LIB_BASE;
      if (offset % LIB_STRIDE == 0) fetch_at[offset/LIB_STRIDE].push_back(cycle);
    end
    req_q <= tb.disp_claim_req;
    gnt_q <= tb.disp_claim_gnt;
    rst_q <= tb.core_rst_n;
  end

  // Every run must use an image fetched in its own epoch
  always @(negedge tb.clk) begin
    run_note_t note;
    if (sb != null) begin
      while (runs_seen < sb.runs.size()) begin
        note.core    = sb.runs[runs_seen].core;
        note.snippet = sb.runs[runs_seen].snippet;
        note.epoch   = sb.runs[runs_seen].epoch;
        note.cause   = sb.runs[runs_seen].cause;
        note.boot_at = boot_at[note.core];
        note.end_at  = end_at[note.core];
        notes.push_back(note);
        runs_seen++;
        tb_check(note.boot_at > epoch_begin && fetched_between(
                 note.snippet, epoch_begin, note.boot_at), $sformatf(
                 "core %0d ran snippet %0d at %0d in epoch %0d, begun at %0d, without a fetch since",
                 note.core,
                 note.snippet,
                 note.boot_at,
                 note.epoch,
                 epoch_begin
                 ));
        if ($test$plusargs("show_runs"))
          $display(
              "@%0d core %0d snippet %0d epoch %0d cause %0d, booted at %0d",
              cycle,
              note.core,
              note.snippet,
              note.epoch,
              note.cause,
              note.boot_at
          );
      end
    end
  end

  function automatic int unsigned runs_in(int unsigned epoch);
    int unsigned count = 0;
    foreach (notes[i]) if (notes[i].epoch == epoch) count++;
    return count;
  endfunction

  // A dispatcher job keeps a core away from the tester until a chosen cycle
  longint unsigned hold_until[NUM_CORES];

  always @(negedge tb.clk) begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (hold_until[c] != 0 && tb.job_active[c]) begin
        tb.disp.job_left[c] = hold_until[c] > cycle ? int'(hold_until[c] - cycle) + 1 : 1;
        if (hold_until[c] <= cycle) hold_until[c] = 0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register checks
  // --------------------------------------------------------------------------
  task automatic check_status(bit open, string when);
    logic [31:0] status;
    tb.apb.read(REG_STATUS, status);
    tb_check(
        status[0] == open && status[7:4] == 4'(sb.epoch_tag), $sformatf(
        "%s: STATUS %h, expected epoch %0d %s", when, status, sb.epoch_tag, open ? "open" : "closed"
        ));
    tb.apb.expect_read(REG_EPOCH_COUNT, sb.epochs_opened, 32'hFFFF_FFFF, "EPOCH_COUNT");
  endtask

  // The current map right after an open, before any verdict of the new epoch
  task automatic check_current_clear(string when);
    logic [31:0] low;
    logic [31:0] high;
    int unsigned runs = runs_in(sb.epoch_tag);
    foreach (order[i]) begin
      tb.apb.write(REG_PASS_SEL, order[i]);
      tb.apb.read(REG_PASS_LO, low);
      tb.apb.read(REG_PASS_HI, high);
      tb_check({high, low} == 64'h0, $sformatf(
               "%s: current map of snippet %0d holds %h", when, order[i], {high, low}));
    end
    tb_check(runs_in(sb.epoch_tag) == 0 && runs == 0, $sformatf(
             "%s: a verdict of epoch %0d arrived before the map was read", when, sb.epoch_tag));
  endtask

  // Interrupt causes against the model, irq_o against the enables, then cleared.
  // A retry that ran again stays queued in the model, so RETRY_DROP is left out.
  task automatic check_irq(logic [31:0] expected, string when);
    logic [31:0] status;
    logic [31:0] mask = 32'h3F;
    tb.apb.read(REG_IRQ_STATUS, status);
    tb_check(
        (status & (DONE_BIT | MISSED_BIT)) == expected &&
               (status & mask) == (sb.model.irq_status & mask),
        $sformatf(
        "%s: IRQ_STATUS %h, expected epoch causes %h and model %h",
        when,
        status,
        expected,
        sb.model.irq_status & mask
        ));
    tb_check(tb.irq == |(status & irq_enables), $sformatf(
             "%s: irq_o %0d with IRQ_STATUS %h and IRQ_ENABLE %h", when, tb.irq, status, irq_enables
             ));
    tb.apb.write(REG_IRQ_STATUS, status);
    sb.model.irq_clear(status);
    tb.apb.expect_read(REG_IRQ_STATUS, 32'h0, mask, "IRQ_STATUS after clearing");
    tb.settle(2);
    tb_check(!tb.irq, $sformatf("%s: irq_o still high after clearing", when));
  endtask

  task automatic set_irq_enables(logic [31:0] enables);
    irq_enables = enables;
    tb.apb.write(REG_IRQ_ENABLE, enables);
  endtask

  // --------------------------------------------------------------------------
  // Opening and closing
  // --------------------------------------------------------------------------
  task automatic software_open(bit automatic_epochs);
    epoch_begin      = cycle;
    claims_closed_at = 0;
    auto_reopen      = automatic_epochs;
    tb.apb.write(REG_CTRL,
                 CTRL_TEST_EN | (automatic_epochs ? CTRL_EPOCH_AUTO : 32'h0) | CTRL_EPOCH_OPEN);
    opened_at = tb.apb.last_done;
    sb.open_epoch();
    $display("@%0d epoch %0d opened by software", cycle, sb.epoch_tag);
    check_status(1'b1, "software open");
  endtask

  task automatic wait_done_edge(int unsigned edges, longint unsigned timeout);
    longint unsigned limit = cycle + timeout;
    while (done_edges < edges && cycle < limit) tb.settle(10);
    tb_check(done_edges >= edges, $sformatf(
             "epoch %0d did not close complete within %0d cycles", sb.epoch_tag, timeout));
  endtask

  // Polls STATUS until the epoch shows closed, then waits for every claim to end
  task automatic wait_closed(longint unsigned timeout, output longint unsigned closed);
    logic            [31:0] status;
    longint unsigned        limit = cycle + timeout;
    do begin
      tb.settle(10);
      tb.apb.read(REG_STATUS, status);
    end while (status[0] && cycle < limit);
    closed = tb.apb.last_done;
    while ((tb.disp_claim_req != '0 || tb.disp_claim_gnt != '0) && cycle < limit) tb.settle(1);
    tb_check(!status[0] && tb.disp_claim_req == '0 && tb.disp_claim_gnt == '0, $sformatf(
             "epoch %0d still open or claimed after %0d cycles", sb.epoch_tag, timeout));
  endtask

  // --------------------------------------------------------------------------
  // Fault for the first run of one core in an automatically opened epoch
  // --------------------------------------------------------------------------
  int unsigned stuck_bit;

  // A stuck write-back bit that changes the signature of the short snippet
  task automatic choose_stuck_bit();
    cist_ref_pkg::trace_t      trace;
    cist_ref_pkg::core_fault_t fault = cist_ref_pkg::no_fault();
    cist_tb_snippet            snippet = snippet_library.find(SHORT);
    string                     problem;
    problem = cist_ref_pkg::read_trace({directory_of(lib_path), snippet.name, ".trace"}, trace);
    tb_check(problem == "", problem);
    fault.kind      = cist_ref_pkg::CORE_STUCK_BIT;
    fault.bit_value = 1'b1;
    for (stuck_bit = 0; stuck_bit < 64; stuck_bit++) begin
      fault.bit_index = stuck_bit;
      if (cist_ref_pkg::predict_run(
              trace, fault, snippet.golden, snippet.cycle_limit
          ).cause == cist_ref_pkg::CAUSE_MISMATCH)
        break;
    end
    tb_check(stuck_bit < 64, "no stuck bit changes the short snippet");
  endtask

  function automatic void plant_fault();
    cist_tb_core_cfg settings = core_cfg(FAULTY_CORE);
    settings.fault.kind      = FAULT_STUCK;
    settings.fault.bit_index = stuck_bit;
    settings.fault.bit_value = 1'b1;
    settings.fault.runs_left = 1;
  endfunction

  // --------------------------------------------------------------------------
  // Epoch 1: software open, complete close
  // --------------------------------------------------------------------------
  task automatic complete_epoch();
    set_irq_enables(DONE_BIT);
    watch_done = 1'b1;
    software_open(1'b0);
    check_current_clear("open after reset");
    wait_done_edge(1, 200_000);
    $display("@%0d epoch %0d closed complete", done_at, sb.epoch_tag);
    check_status(1'b0, "complete close");
    tb.expect_all_passed(order);
    tb.check_bitmaps(1'b1);
    check_irq(DONE_BIT, "complete close");
  endtask

  // --------------------------------------------------------------------------
  // Epochs 2 to 4: automatic reopen
  // --------------------------------------------------------------------------
  // At the reopen after the second swap the current map is the one of two
  // epochs back, full of passes, unless the open clears it.
  task automatic reopen_checks(string when);
    tb.settle(300);
    check_status(1'b1, when);
    check_current_clear(when);
    tb.check_bitmaps(1'b1);
    tb.expect_all_passed(order);
    check_irq(DONE_BIT, when);
  endtask

  task automatic automatic_epochs();
    int unsigned failures = 0;
    software_open(1'b1);
    tb.settle(300);
    check_current_clear("open with EPOCH_AUTO");

    wait_done_edge(2, 200_000);
    plant_fault();
    $display("@%0d epoch %0d closed, epoch %0d opened by itself", done_at, sb.epoch_tag - 1,
             sb.epoch_tag);
    reopen_checks("reopen after the second swap");

    wait_done_edge(3, 300_000);
    $display("@%0d epoch %0d closed, epoch %0d opened by itself", done_at, sb.epoch_tag - 1,
             sb.epoch_tag);
    reopen_checks("reopen after the third swap");

    // The last automatic epoch closes without a successor
    auto_reopen = 1'b0;
    tb.apb.write(REG_CTRL, CTRL_TEST_EN);
    wait_done_edge(4, 200_000);
    $display("@%0d epoch %0d closed complete", done_at, sb.epoch_tag);
    tb.settle(300);
    check_status(1'b0, "close with EPOCH_AUTO cleared");
    tb.expect_all_passed(order);
    tb.check_bitmaps(1'b1);
    check_irq(DONE_BIT, "close with EPOCH_AUTO cleared");

    // The faulty run gave a first failure and its retry a transient, both in epoch 3
    foreach (notes[i]) if (notes[i].core == FAULTY_CORE && notes[i].cause != CAUSE_PASS) failures++;
    tb_check(failures == 1 && core_cfg(FAULTY_CORE).fault.runs_left == 0, $sformatf(
             "core %0d: %0d failed runs after one faulty run", FAULTY_CORE, failures));
    tb.check_log();
    watch_done = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Epoch 5: close at the deadline
  // --------------------------------------------------------------------------
  task automatic deadline_epoch();
    longint unsigned opened;
    longint unsigned closed;
    longint unsigned deadline;
    int unsigned     in_flight = 0;
    bit              complete = 1'b1;

    // One core leaves a job 100 cycles after the deadline, with its claim
    // request still high. Its grant must find the epoch closed.
    set_irq_enables(32'h0);
    hold_until[FAULTY_CORE] = NEVER;
    tb.disp.queue[FAULTY_CORE].push_back(cycle);
    tb.apb.write(REG_EPOCH_DEADLINE, DEADLINE);
    software_open(1'b0);
    deadline                = opened_at + DEADLINE;
    claims_closed_at        = deadline;
    hold_until[FAULTY_CORE] = deadline + 100;
    tb.settle(300);
    check_current_clear("open with a deadline");

    wait_closed(100_000, closed);
    sb.close_epoch(cist_ref_pkg::CLOSE_DEADLINE);
    $display("@%0d epoch %0d closed at its deadline, STATUS showed it closed at %0d", cycle,
             sb.epoch_tag, closed);
    tb_check(closed >= deadline, $sformatf(
             "epoch closed at %0d, deadline %0d cycles after %0d", closed, DEADLINE, opened_at));
    foreach (notes[i])
      if (notes[i].epoch == sb.epoch_tag && notes[i].boot_at < deadline && notes[i].end_at > deadline)
        in_flight++;
    foreach (order[i]) complete &= sb.model.pass_row(order[i], 1'b1) == sb.model.core_mask();
    $display("runs in flight at the deadline: %0d", in_flight);
    tb_check(grant_at[FAULTY_CORE] > deadline, $sformatf(
             "core %0d was not granted after the deadline", FAULTY_CORE));
    tb_check(in_flight > 0 && !complete, "the deadline cut no run or the epoch was complete");

    check_status(1'b0, "deadline close");
    tb.check_bitmaps(1'b1);
    tb_check(!tb.irq, "irq_o high with every cause disabled");
    set_irq_enables(MISSED_BIT);
    tb.settle(2);
    check_irq(MISSED_BIT, "deadline close");
    tb.apb.write(REG_EPOCH_DEADLINE, 0);
  endtask

  // --------------------------------------------------------------------------
  // Epochs 6 and 7: closed by EPOCH_CLOSE and by clearing TEST_EN
  // --------------------------------------------------------------------------
  task automatic software_close(bit clear_test_en);
    string           how = clear_test_en ? "TEST_EN cleared" : "EPOCH_CLOSE";
    longint unsigned limit;
    longint unsigned closed;
    int unsigned     in_flight = 0;
    bit              running = 1'b0;

    set_irq_enables(DONE_BIT | MISSED_BIT);
    software_open(1'b0);
    tb.settle(300);
    check_current_clear({"open before ", how});

    limit = cycle + 50_000;
    while (!running && cycle < limit) begin
      tb.settle(1);
      running = |(tb.core_rst_n & tb.core_test_boot);
    end
    tb.settle(50);
    tb.apb.write(REG_CTRL, clear_test_en ? 32'h0 : CTRL_TEST_EN | CTRL_EPOCH_CLOSE);
    claims_closed_at = tb.apb.last_done;

    wait_closed(100_000, closed);
    sb.close_epoch(cist_ref_pkg::CLOSE_SOFTWARE);
    $display("@%0d epoch %0d closed by %s at %0d", cycle, sb.epoch_tag, how, claims_closed_at);
    foreach (notes[i])
      if (notes[i].epoch == sb.epoch_tag && notes[i].end_at > claims_closed_at) in_flight++;
    tb_check(in_flight > 0, $sformatf("%s: no run was in flight at the close", how));

    check_status(1'b0, how);
    tb.check_bitmaps(1'b1);
    check_irq(32'h0, how);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    cist_tb_snippet short_snippet;

    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_epochs", 64'd5501, 64'd1_500_000);
    tb.load_library(lib_path);
    short_snippet = snippet_library.find(SHORT);
    if (short_snippet == null) begin
      tb_error($sformatf("the library has no snippet %0d", SHORT));
      tb.finish();
    end
    snippet_library.add(short_snippet.clone(FIRST_COPY));
    snippet_library.add(short_snippet.clone(SECOND_COPY));
    choose_stuck_bit();
    tb.power_on();
    tb.configure(WINDOW);
    foreach (order[i]) tb.install(order[i], order[i]);
    tb.program_rotation(order);

    // Jobs on every core but the faulty one, so that some runs are aborted
    tb.set_job_load(20, 600, 10);
    tb.disp.load_percent[FAULTY_CORE] = 0;
    tb.disp.restart_arrivals();

    complete_epoch();
    automatic_epochs();
    deadline_epoch();
    software_close(1'b0);
    software_close(1'b1);
    tb.check_descriptors();
    tb.check_quarantine();
    $display("runs per epoch: %0d %0d %0d %0d %0d %0d %0d", runs_in(1), runs_in(2), runs_in(3),
             runs_in(4), runs_in(5), runs_in(6), runs_in(7));
    $display("passes of a snippet already passed in the epoch: %0d", sb.model.duplicate_passes);

    // Every verdict fell inside an epoch the model had open
    tb_check(sb.model.dropped_verdicts == 0, $sformatf(
             "%0d verdicts outside an open epoch", sb.model.dropped_verdicts));
    tb.finish();
  end

endmodule
