// ============================================================================
// cist_fault_checks.svh : fault plan, run and fetch monitors, log checks
// ============================================================================
// Included in the body of a test module that instantiates cist_tb_top as tb
// and declares NUM_CORES.

  // --------------------------------------------------------------------------
  // Fault plan
  // --------------------------------------------------------------------------
  typedef cist_ref_pkg::core_fault_t core_fault_t;

  core_fault_t          fault_plan   [NUM_CORES];
  int                   fault_runs   [NUM_CORES];
  int unsigned          fault_boot   [NUM_CORES];
  cist_ref_pkg::trace_t snippet_trace[int unsigned];

  // Faults to inject are given in the model's terms and copied to the core model
  function automatic void plant_fault(int unsigned core, core_fault_t fault, int runs = -1);
    cist_tb_core_cfg settings = core_cfg(core);
    fault_plan[core]           = fault;
    fault_runs[core]           = runs;
    fault_boot[core]           = settings.boots;
    settings.fault.bit_index   = fault.bit_index;
    settings.fault.bit_value   = fault.bit_value;
    settings.fault.after       = fault.after;
    settings.fault.store_index = fault.store_index;
    settings.fault.pc_skew     = fault.pc_skew;
    settings.fault.runs_left   = runs;
    case (fault.kind)
      cist_ref_pkg::CORE_STUCK_BIT:    settings.fault.kind = FAULT_STUCK;
      cist_ref_pkg::CORE_WRONG_TARGET: settings.fault.kind = FAULT_BRANCH;
      cist_ref_pkg::CORE_HANG:         settings.fault.kind = FAULT_HANG;
      cist_ref_pkg::CORE_ERRANT_STORE: settings.fault.kind = FAULT_ERRANT;
      default:                         settings.fault.kind = FAULT_NONE;
    endcase
  endfunction

  function automatic void clear_faults();
    for (int unsigned c = 0; c < NUM_CORES; c++) plant_fault(c, cist_ref_pkg::no_fault());
  endfunction

  function automatic core_fault_t make_fault(cist_ref_pkg::core_fault_e kind, int unsigned value,
                                             bit level = 1'b1);
    core_fault_t fault = cist_ref_pkg::no_fault();
    fault.kind = kind;
    case (kind)
      cist_ref_pkg::CORE_STUCK_BIT: begin
        fault.bit_index = value % 64;
        fault.bit_value = level;
      end
      cist_ref_pkg::CORE_ERRANT_STORE: fault.store_index = value;
      default:                         fault.after = value;
    endcase
    return fault;
  endfunction

  function automatic bit fault_active(int unsigned core, int unsigned boot);
    if (fault_plan[core].kind == cist_ref_pkg::CORE_OK) return 1'b0;
    return fault_runs[core] < 0 || int'(boot - fault_boot[core]) < fault_runs[core];
  endfunction

  // Traces are read again by the reference model, apart from the core model
  task automatic load_traces(string lib_path);
    string                problem;
    cist_ref_pkg::trace_t trace;
    foreach (snippet_library.snippets[i]) begin
      problem = cist_ref_pkg::read_trace({directory_of(lib_path), snippet_library.snippets[i].name,
                                          ".trace"}, trace);
      tb_check(problem == "", problem);
      snippet_trace[i] = trace;
      sb.model.set_cycle_limit(8'(i), snippet_library.snippets[i].cycle_limit);
    end
    clear_faults();
  endtask

  // --------------------------------------------------------------------------
  // Run monitor
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned          core;
    int unsigned          snippet;
    int unsigned          epoch;
    cist_ref_pkg::cause_e cause;
    cist_ref_pkg::class_e verdict_class;
    bit                   faulty;
    longint unsigned      boot_at;
    longint unsigned      end_at;
  } run_note_t;

  run_note_t                                   run_notes  [        $];
  int unsigned                                 runs_seen;
  longint unsigned                             boot_at    [NUM_CORES];
  cist_ref_pkg::cist_ref_model                 classifier;
  logic                        [NUM_CORES-1:0] rst_q;

  // Classes are predicted by a second model fed with the outcomes predicted
  // here, so the core model's own prediction is checked as well
  function automatic void note_run(run_record_t record);
    cist_ref_pkg::run_outcome_t expected;
    run_note_t                  note;
    int unsigned                boot = core_cfg(record.core).boots - 1;
    bit                         faulty = fault_active(record.core, boot);

    if (!snippet_trace.exists(record.snippet)) begin
      tb_error($sformatf("core %0d: no trace for snippet %0d", record.core, record.snippet));
      return;
    end
    expected = cist_ref_pkg::predict_run(
        snippet_trace[record.snippet],
        faulty ? fault_plan[record.core] : cist_ref_pkg::no_fault(),
        sb.model.golden[record.snippet],
        snippet_library.snippets[record.snippet].cycle_limit
    );
    tb_check(
        record.cause == cause_e'(expected.cause) && record.retired == expected.retired &&
          record.signature == expected.signature,
        $sformatf(
        "core %0d snippet %0d: run gave cause %0d, %0d retired, signature %h; model predicts %0d, %0d, %h",
        record.core,
        record.snippet,
        record.cause,
        record.retired,
        record.signature,
        expected.cause,
        expected.retired,
        expected.signature
        ));
    if (expected.cycles != 0)
      tb_check(
          record.cycles_known && record.cycles == expected.cycles, $sformatf(
          "core %0d: hang after %0d cycles, limit %0d", record.core, record.cycles, expected.cycles
          ));

    note.core = record.core;
    note.snippet = record.snippet;
    note.epoch = record.epoch;
    note.cause = expected.cause;
    note.faulty = faulty;
    note.boot_at = boot_at[record.core];
    note.end_at = cycle;
    note.verdict_class = classifier.verdict(record.core, record.snippet, record.epoch,
                                            expected.cause, record.signature);
    run_notes.push_back(note);
    if ($test$plusargs("show_runs"))
      $display(
          "@%0d core %0d snippet %0d epoch %0d: cause %0d class %0d%s, booted at %0d",
          cycle,
          note.core,
          note.snippet,
          note.epoch,
          note.cause,
          note.verdict_class,
          faulty ? ", faulty" : "",
          note.boot_at
      );
    tb_check(classifier.quarantined(record.core) == sb.model.quarantined(record.core), $sformatf(
             "core %0d: the two models disagree on quarantine", record.core));
  endfunction

  always @(negedge tb.clk) begin
    if (sb != null) begin
      sb.model.now = cycle;
      if (classifier == null) classifier = new(NUM_CORES);
      classifier.now = cycle;
      if (sb.runs.size() < runs_seen) runs_seen = 0;
      while (runs_seen < sb.runs.size()) begin
        note_run(sb.runs[runs_seen]);
        runs_seen++;
      end
    end
  end

  always @(posedge tb.clk) begin
    for (int unsigned c = 0; c < NUM_CORES; c++)
    if (!rst_q[c] && tb.core_rst_n[c] && tb.core_test_boot[c]) boot_at[c] = cycle;
    rst_q <= tb.core_rst_n;
  end

  // Software release, told to both models
  task automatic release_core(int unsigned core);
    tb.quarantine_clear(core);
    classifier.quarantine_clear(core);
  endtask

  function automatic int count_runs(int core, int snippet = -1, int verdict_class = -1);
    int count = 0;
    foreach (run_notes[i]) begin
      if (core >= 0 && run_notes[i].core != core) continue;
      if (snippet >= 0 && run_notes[i].snippet != snippet) continue;
      if (verdict_class >= 0 && run_notes[i].verdict_class != verdict_class) continue;
      count++;
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Fetch monitor
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned     snippet;
    longint unsigned at;
  } pick_note_t;

  pick_note_t        pick_notes   [  $];
  logic        [2:0] next_status  [256];
  int unsigned       fetch_pending[  $];
  logic        [2:0] fetch_status [  $];

  initial foreach (next_status[i]) next_status[i] = DESC_GOOD;

  // Installs a snippet under its own index and tells the model
  task automatic install_snippet(int unsigned index, bit enable = 1'b1);
    tb.install(index, index, enable);
    next_status[index] = DESC_GOOD;
    sb.model.descriptor_write(8'(index), enable);
  endtask

  function automatic bit fetch_finished(int unsigned snippet, logic [2:0] status);
    cist_tb_region region = region_of(snippet);
    if (region == null) return 1'b1;
    if (status == DESC_AXI_ERR) return region.error_sent && tb.dram.outstanding() == 0;
    return region.beats_sent == region.length / 16;
  endfunction

  always @(posedge tb.clk) begin
    logic        [39:0] offset;
    int unsigned        snippet;
    string              problem;

    if (sb != null && fetch_pending.size() != 0 && fetch_finished(
            fetch_pending[0], fetch_status[0]
        )) begin
      sb.model.image_result(8'(fetch_pending[0]), fetch_status[0]);
      tb.desc_expected[fetch_pending[0]] = fetch_status[0];
      void'(fetch_pending.pop_front());
      void'(fetch_status.pop_front());
    end

    if (sb != null && tb.lib_ar_valid && tb.lib_ar_ready) begin
      offset = tb.lib_ar_addr - LIB_BASE;
      if (offset % LIB_STRIDE == 0) begin
        snippet = int'(offset / LIB_STRIDE);
        problem = sb.model.image_pick(8'(snippet));
        tb_check(problem == "", problem);
        pick_notes.push_back('{snippet: snippet, at: cycle});
        if ($test$plusargs("show_runs"))
          $display(
              "@%0d pick of snippet %0d%s",
              cycle,
              snippet,
              sb.model.last_pick_retry ? ", retry" : ""
          );
        fetch_pending.push_back(snippet);
        fetch_status.push_back(next_status[snippet]);
      end
    end
  end

  // A run of the snippet started between two boots of one core
  function automatic bit picked_between(int unsigned snippet, longint unsigned first,
                                        longint unsigned last);
    foreach (pick_notes[i])
    if (pick_notes[i].snippet == snippet && pick_notes[i].at > first && pick_notes[i].at < last)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint unsigned last_pick_before(int unsigned snippet, longint unsigned at);
    longint unsigned found = 0;
    foreach (pick_notes[i])
    if (pick_notes[i].snippet == snippet && pick_notes[i].at < at) found = pick_notes[i].at;
    return found;
  endfunction

  // A core that passed a snippet has its need bit clear in every image picked
  // afterwards, so it can run the snippet again in that epoch only when the
  // image was picked before its pass could reach the fault manager. The
  // allowance covers the verdict queue and one trip round the ring.
  localparam longint unsigned RERUN_SLACK = 100 + 16 * NUM_CLUSTERS;

  task automatic check_reruns();
    longint unsigned picked;
    foreach (run_notes[later]) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        if (run_notes[earlier].core != run_notes[later].core ||
            run_notes[earlier].snippet != run_notes[later].snippet ||
            run_notes[earlier].epoch != run_notes[later].epoch ||
            run_notes[earlier].cause != cist_ref_pkg::CAUSE_PASS)
          continue;
        picked = last_pick_before(run_notes[later].snippet, run_notes[later].boot_at);
        tb_check(picked < run_notes[earlier].end_at + RERUN_SLACK, $sformatf(
                 "core %0d ran snippet %0d again at %0d after passing it at %0d; image picked at %0d",
                 run_notes[later].core,
                 run_notes[later].snippet,
                 run_notes[later].boot_at,
                 run_notes[earlier].end_at,
                 picked
                 ));
        break;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Epochs
  // --------------------------------------------------------------------------
  longint unsigned epoch_opened_at;

  // The model opens before the register write, so that a pick right after it
  // finds the new epoch
  task automatic open_epoch_now();
    logic [31:0] status;
    sb.open_epoch();
    epoch_opened_at = cycle;
    tb.apb.write(REG_CTRL, CTRL_TEST_EN | CTRL_EPOCH_OPEN);
    tb.apb.read(REG_STATUS, status);
    tb_check(status[0] && status[7:4] == 4'(sb.epoch_tag), $sformatf(
             "STATUS %h after the open, expected epoch %0d open", status, sb.epoch_tag));
  endtask

  // --------------------------------------------------------------------------
  // Syndrome log, interrupts and quarantine over APB
  // --------------------------------------------------------------------------
  typedef struct {
    logic [31:0]     meta;
    logic [31:0]     counts;
    logic [63:0]     signature;
    logic [31:0]     cycles;
    longint unsigned at;
  } log_read_t;

  log_read_t log_reads[$];

  task automatic pop_log_entry(longint unsigned tolerance);
    log_read_t        entry;
    logic      [31:0] low;
    logic      [31:0] high;
    int               tries = 0;
    string            problem;

    tb.apb.read(REG_LOG_META, entry.meta);
    tb.apb.read(REG_LOG_COUNTS, entry.counts);
    tb.apb.read(REG_LOG_SIG_LO, low);
    tb.apb.read(REG_LOG_SIG_HI, high);
    tb.apb.read(REG_LOG_CYCLES, entry.cycles);
    entry.signature = {high, low};
    entry.at        = cycle;

    // The log can see a verdict a few cycles before the core model reports it
    while (sb.model.log_find(
        entry.meta, entry.counts, entry.signature, entry.cycles
    ) < 0 && tries < 8) begin
      tb.settle(50);
      tries++;
    end
    tb.apb.write(REG_LOG_POP, 32'h1);
    log_reads.push_back(entry);
    problem = sb.model.log_take(entry.meta, entry.counts, entry.signature, entry.cycles, tolerance);
    tb_check(problem == "", problem);
  endtask

  // Reads and pops every entry the log holds now
  task automatic drain_log(longint unsigned tolerance);
    logic [31:0] status;
    tb.apb.read(REG_LOG_STATUS, status);
    repeat (status[7:0]) pop_log_entry(tolerance);
  endtask

  // The whole log against the model, then the model must be empty too
  task automatic check_log_drained(longint unsigned tolerance);
    logic [31:0] status;
    tb.apb.read(REG_LOG_STATUS, status);
    tb_check(status == sb.model.reg_log_status(), $sformatf(
             "LOG_STATUS %h, expected %h", status, sb.model.reg_log_status()));
    repeat (status[7:0]) pop_log_entry(tolerance);
    tb_check(sb.model.log_count() == 0, $sformatf(
             "%0d predicted log entries never appeared", sb.model.log_count()));
    foreach (sb.model.log[i])
      tb_error($sformatf(
               "predicted log entry core %0d snippet %0d class %0d missing",
               sb.model.log[i].core,
               sb.model.log[i].snippet,
               sb.model.log[i].cls
               ));
    tb.apb.expect_read(REG_LOG_STATUS, {16'(sb.model.log_lost), 16'h0}, 32'hFFFF_FFFF,
                       "LOG_STATUS after draining");
    tb.apb.expect_read(REG_LOG_META, 32'h0, 32'hFFFF_FFFF, "LOG_META of an empty log");
  endtask

  // Every cause, RETRY_DROP included, then cleared in both
  task automatic check_interrupts(string when);
    logic [31:0] status;
    tb.apb.read(REG_IRQ_STATUS, status);
    tb_check(status == (sb.model.irq_status & 32'h7F), $sformatf(
             "%s: IRQ_STATUS %h, expected %h", when, status, sb.model.irq_status & 32'h7F));
    tb_check(tb.irq == |(status & tb.irq_enable), $sformatf(
             "%s: irq_o %0d with IRQ_STATUS %h", when, tb.irq, status));
    tb.apb.write(REG_IRQ_STATUS, status);
    tb.apb.expect_read(REG_IRQ_STATUS, 32'h0, 32'h7F, "IRQ_STATUS after clearing");
    sb.model.irq_clear(status);
  endtask

  // --------------------------------------------------------------------------
  // Fence watch
  // --------------------------------------------------------------------------
  // From the cycle eligible falls, a core quarantined by a verdict stays in
  // reset, raises no claim and gets no job until software releases it.
  bit                              fence_watch     [NUM_CORES];
  longint unsigned                 quarantined_at  [NUM_CORES];
  int unsigned                     quarantine_epoch[NUM_CORES];
  logic            [NUM_CORES-1:0] eligible_q;
  logic            [NUM_CORES-1:0] request_q;

  always @(posedge tb.clk) begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (tb.sys_rst_n && eligible_q[c] && !tb.disp_eligible[c] && tb.disp_claim_gnt[c]) begin
        fence_watch[c]      = 1'b1;
        quarantined_at[c]   = cycle;
        quarantine_epoch[c] = sb.epoch_tag;
      end
      if (fence_watch[c]) begin
        if (tb.core_rst_n[c] || tb.job_active[c] || tb.disp_eligible[c] ||
            (tb.disp_claim_req[c] && !request_q[c])) begin
          tb_error($sformatf(
                   "core %0d quarantined at %0d: reset %0d, job %0d, eligible %0d, request %0d",
                   c,
                   quarantined_at[c],
                   !tb.core_rst_n[c],
                   tb.job_active[c],
                   tb.disp_eligible[c],
                   tb.disp_claim_req[c]
                   ));
          fence_watch[c] = 1'b0;
        end
      end
    end
    eligible_q <= tb.disp_eligible;
    request_q  <= tb.disp_claim_req;
  end

  task automatic release_fenced(int unsigned core);
    fence_watch[core] = 1'b0;
    release_core(core);
  endtask
