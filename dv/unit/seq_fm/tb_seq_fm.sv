// ============================================================================
// tb_seq_fm.sv : sequencer and fault manager unit testbench
// ============================================================================

module tb_seq_fm;
  import cist_pkg::*;
  import seq_fm_tb_pkg::*;

  parameter int NUM_CLUSTERS = 4;
  localparam int NUM_CORES = NUM_CLUSTERS * CORES_PER_CLUSTER;

  localparam logic [MAX_CORES-1:0] PRESENT = (NUM_CORES == MAX_CORES) ? '1 :
                                             ((MAX_CORES'(1) << NUM_CORES) - 1);

  // Snippets used by the phases
  localparam int SN_A = 3;
  localparam int SN_B = 5;
  localparam int SN_C = 7;
  localparam int SN_E = 11;
  localparam int SN_F = 13;
  localparam int SN_G = 15;
  localparam int SN_H = 17;
  localparam int SN_X = 20;
  localparam int SN_Z = 21;

  // First of the snippets that fill the retry queue, and of the two refused
  localparam int SN_FILL = 100;
  localparam int SN_OVER = SN_FILL + cist_ref_pkg::RetryDepth;

  `include "seq_fm_harness.svh"

  // ==========================================================================
  // Fetch and ring stand-ins
  // ==========================================================================

  seq_fm_fetch u_fetch (
      .clk_i (clk),
      .rst_ni(rst_n),
      .fetch (fetch_link)
  );

  seq_fm_ring #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_ring (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .ring     (ring_link),
      .fetch_mon(fetch_link),
      .verdict  (verdict_link),
      .clstat   (clstat)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // Expected maps are built from the verdicts alone. Kept verdicts set bits in
  // the current map, a close swaps the maps and an open clears the current.
  logic     [MAX_CORES-1:0] exp_cur           [LIB_ENTRIES];
  logic     [MAX_CORES-1:0] exp_prev          [LIB_ENTRIES];
  verdict_t                 exp_log           [          $];
  int                       exp_overflow;
  bit                       tb_open;
  int                       tb_epochs;
  int                       opens_done;
  int                       closes_done;
  longint                   close_pulse_cycle;
  bit                       never_window      [LIB_ENTRIES];
  int                       class_count       [          4];
  int                       retry_popped      [          $];
  int                       retry_dropped;
  int                       late_lag = 5;

  function automatic void clear_scoreboard();
    for (int i = 0; i < LIB_ENTRIES; i++) begin
      exp_cur[i]      = '0;
      exp_prev[i]     = '0;
      never_window[i] = 0;
    end
    for (int i = 0; i < 4; i++) begin
      class_count[i] = 0;
    end
    exp_log.delete();
    retry_popped.delete();
    retry_dropped = 0;
    exp_overflow  = 0;
    tb_open       = 0;
    tb_epochs     = 0;
    opens_done    = 0;
    closes_done   = 0;
  endfunction

  function automatic int expected_tag();
    return tb_epochs % (1 << EPOCH_W);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (fm_link.epoch_open) begin
        tb_epochs++;
        expect_eq("epoch tag at open", fm_link.epoch_tag, expected_tag());
      end
      if (fm_link.open_done) begin
        for (int i = 0; i < LIB_ENTRIES; i++) begin
          exp_cur[i] = '0;
        end
        tb_open = 1;
        opens_done++;
      end

      if (verdict_link.valid && verdict_link.ready) begin
        verdict_t v;
        v = verdict_link.verdict;
        if (tb_open && (int'(v.meta.epoch) == expected_tag())) begin
          class_count[v.meta.vclass]++;
          if ((v.meta.vclass inside {CLASS_PASS, CLASS_TRANSIENT}) && (int'(v.meta.core) < NUM_CORES)) begin
            exp_cur[v.meta.snippet][v.meta.core] = 1'b1;
          end
          if (v.meta.vclass != CLASS_PASS) begin
            if (exp_log.size() < LOG_DEPTH) begin
              exp_log.push_back(v);
            end else begin
              exp_overflow++;
            end
          end
        end
      end

      if (fm_link.retry_pop) begin
        retry_popped.push_back(int'(fm_link.retry_snippet));
        retry_dropped += fm_link.retry_drop;
      end

      if (fm_link.epoch_close) begin
        tb_open           = 0;
        close_pulse_cycle = cycle;
        if (!u_ring.all_idle()) begin
          fail("maps swapped while a cluster, the ring or the intake was busy");
        end
      end
      if (fm_link.close_done) begin
        for (int i = 0; i < LIB_ENTRIES; i++) begin
          logic [MAX_CORES-1:0] row;
          row         = exp_cur[i];
          exp_cur[i]  = exp_prev[i];
          exp_prev[i] = row;
        end
        closes_done++;
      end

      if (ctl_link.cur_valid && never_window[ctl_link.cur_snippet]) begin
        fail($sformatf("snippet %0d became the active window", ctl_link.cur_snippet));
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic reset_all();
    rst_n <= 1'b0;
    ctl_link.test_en    = 1'b0;
    ctl_link.epoch_auto = 1'b0;
    ctl_link.epoch_deadline = '0;
    wait_cycles(4);
    u_ring.clear();
    u_fetch.clear();
    u_regs.clear_tables();
    u_regs.clear_irqs();
    clear_scoreboard();
    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      u_ring.lag[k] = 1;
    end
    u_ring.lag[NUM_CLUSTERS-1] = late_lag;
    u_ring.run_enable          = 1;
    u_ring.start_div           = 4;
    u_ring.run_min             = 10;
    u_ring.run_max             = 40;
    u_ring.last_run_min        = 10;
    u_ring.last_run_max        = 40;
    wait_cycles(2);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic set_rotation(int snippets[$]);
    foreach (snippets[i]) begin
      u_regs.rot_table[i] = SNIP_W'(snippets[i]);
    end
    ctl_link.rot_len = 9'(snippets.size());
  endtask

  task automatic wait_closes(int n, int timeout, string what);
    wait_for(closes_done, n, timeout, what, "epoch did not close");
    @(posedge clk);
  endtask

  task automatic wait_opens(int n, int timeout, string what);
    wait_for(opens_done, n, timeout, what, "epoch did not open");
  endtask

  task automatic wait_intake_empty(int timeout);
    int waited = 0;
    while ((u_ring.intake.size() != 0) && (waited < timeout)) begin
      @(posedge clk);
      waited++;
    end
    if (u_ring.intake.size() != 0) begin
      fail("verdict intake did not drain");
    end
    wait_cycles(4);
  endtask

  // Compare every row of one map with the expected map
  task automatic check_map(bit prev, string what);
    int bad = 0;
    for (int s = 0; s < LIB_ENTRIES; s++) begin
      logic [MAX_CORES-1:0] row;
      logic [MAX_CORES-1:0] want;
      u_regs.pass_read(s, prev, row);
      want = prev ? exp_prev[s] : exp_cur[s];
      if (row !== want) begin
        if (bad < 4) begin
          fail($sformatf(
               "%s: %s map row %0d is %h, expected %h",
               what,
               prev ? "previous" : "current",
               s,
               row,
               want
               ));
        end
        bad++;
      end
    end
    if (bad > 4) begin
      fail($sformatf("%s: %0d rows differ in all", what, bad));
    end
  endtask

  // Pop the whole log and compare it with the expected entries in order
  task automatic drain_log(string what);
    int n = 0;
    expect_eq({what, ": log count"}, log_link.count, exp_log.size());
    while (exp_log.size() != 0) begin
      verdict_t head;
      verdict_t want;
      bit       valid;
      u_regs.log_pop(head, valid);
      want = exp_log.pop_front();
      if (!valid || (head !== want)) begin
        fail($sformatf(
             "%s: log entry %0d is %h (valid %0d), expected %h", what, n, head, valid, want));
      end
      n++;
    end
    wait_cycles(2);
    expect_eq({what, ": log count after drain"}, log_link.count, 0);
    expect_eq({what, ": log head valid after drain"}, log_link.head_valid, 0);
  endtask

  function automatic verdict_t make_verdict(int core, int snippet, int tag, class_e vclass);
    verdict_t v;
    v              = '0;
    v.meta.core    = CORE_ID_W'(core);
    v.meta.snippet = SNIP_W'(snippet);
    v.meta.epoch   = EPOCH_W'(tag);
    v.meta.vclass  = vclass;
    v.meta.cause   = (vclass inside {CLASS_PASS, CLASS_TRANSIENT}) ? CAUSE_PASS : CAUSE_HANG;
    v.meta.retired = RETIRE_W'(core * 1000 + snippet);
    v.meta.cycles  = CYCLE_W'(snippet * 77 + core);
    v.signature    = {32'(core), 32'(snippet)} ^ 64'hA5A5_0000_5A5A_0000;
    return v;
  endfunction

  // Verdict whose class the reference model gives, fields as make_verdict
  function automatic verdict_t model_verdict(cist_ref_pkg::cist_ref_model model, int core,
                                             int snippet, int tag, cause_e cause);
    verdict_t             v;
    cist_ref_pkg::class_e model_class;
    v             = make_verdict(core, snippet, tag, CLASS_PASS);
    v.meta.cause  = cause;
    model_class   = model.verdict(core, snippet, tag, cause, v.signature, v.meta.retired,
                                  v.meta.cycles);
    v.meta.vclass = class_e'(model_class);
    return v;
  endfunction

  function automatic verdict_t model_entry(cist_ref_pkg::log_entry_t entry);
    verdict_t v;
    v              = '0;
    v.meta.core    = CORE_ID_W'(entry.core);
    v.meta.snippet = SNIP_W'(entry.snippet);
    v.meta.epoch   = EPOCH_W'(entry.epoch);
    v.meta.cause   = cause_e'(entry.cause);
    v.meta.vclass  = class_e'(entry.cls);
    v.meta.retired = RETIRE_W'(entry.retired);
    v.meta.cycles  = CYCLE_W'(entry.cycles);
    v.signature    = entry.signature;
    return v;
  endfunction

  // Pop the whole log and compare it with the reference model's entries
  task automatic drain_log_model(cist_ref_pkg::cist_ref_model model, string what);
    int n = 0;
    expect_eq({what, ": log count"}, log_link.count, model.log_count());
    expect_eq({what, ": log entries lost"}, log_link.overflow, model.log_lost);
    while (model.log_count() != 0) begin
      cist_ref_pkg::log_entry_t entry;
      verdict_t                 head;
      verdict_t                 want;
      bit                       valid;
      void'(model.log_head(entry));
      want = model_entry(entry);
      u_regs.log_pop(head, valid);
      if (!valid || (head !== want)) begin
        fail($sformatf(
             "%s: log entry %0d is %h (valid %0d), expected %h", what, n, head, valid, want));
      end
      model.log_pop();
      if (exp_log.size() != 0) begin
        void'(exp_log.pop_front());
      end
      n++;
    end
    wait_cycles(2);
    expect_eq({what, ": log count after drain"}, log_link.count, 0);
  endtask

  // Interrupt pulses since the last clear against the model's status bits
  task automatic check_irqs(cist_ref_pkg::cist_ref_model model, string what);
    for (int i = 0; i < IRQ_W; i++) begin
      expect_eq($sformatf("%s: interrupt %0d raised", what, i), u_regs.irq_count[i] != 0,
                model.irq_status[i]);
    end
  endtask

  function automatic int ones(logic [MAX_CORES-1:0] row);
    return $countones(row);
  endfunction

  // ==========================================================================
  // Phase 1: one epoch, skips, bad image, complete close
  // ==========================================================================

  task automatic phase_basic();
    $display("[%0d] phase basic", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 128);
    u_regs.set_desc(SN_B, 0, DESC_NEW, 128);
    u_regs.set_desc(SN_C, 1, DESC_CRC_ERR, 128);
    u_regs.set_desc(SN_E, 1, DESC_NEW, 256);
    u_regs.set_desc(SN_F, 1, DESC_NEW, 64);
    u_fetch.status_plan[SN_F] = DESC_CRC_ERR;
    never_window[SN_B] = 1;
    never_window[SN_C] = 1;
    never_window[SN_F] = 1;
    set_rotation('{SN_A, SN_B, SN_C, SN_E, SN_F});
    ctl_link.window_len = 150;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();
    wait_closes(1, 60000, "basic");

    expect_eq("basic: EPOCH_DONE", u_regs.irq_count[IRQ_EPOCH_DONE], 1);
    expect_eq("basic: EPOCH_MISSED", u_regs.irq_count[IRQ_EPOCH_MISSED], 0);
    expect_eq("basic: IMAGE_BAD", u_regs.irq_count[IRQ_IMAGE_BAD], 1);
    expect_eq("basic: disabled snippet fetched", u_fetch.starts[SN_B], 0);
    expect_eq("basic: bad-status snippet fetched", u_fetch.starts[SN_C], 0);
    expect_eq("basic: failing image fetched", u_fetch.starts[SN_F], 1);
    expect_eq("basic: status writes A", u_regs.status_writes[SN_A], 1);
    expect_eq("basic: status writes E", u_regs.status_writes[SN_E], 1);
    expect_eq("basic: status writes F", u_regs.status_writes[SN_F], 1);
    expect_eq("basic: status writes C", u_regs.status_writes[SN_C], 0);
    expect_eq("basic: status A", u_regs.desc_mem[SN_A].status, DESC_GOOD);
    expect_eq("basic: status E", u_regs.desc_mem[SN_E].status, DESC_GOOD);
    expect_eq("basic: status F", u_regs.desc_mem[SN_F].status, DESC_CRC_ERR);
    expect_eq("basic: status B", u_regs.desc_mem[SN_B].status, DESC_NEW);
    expect_eq("basic: epoch count", ctl_link.epoch_count, 1);
    expect_eq("basic: epoch open", ctl_link.epoch_is_open, 0);
    expect_eq("basic: busy", ctl_link.busy, 0);
    expect_eq("basic: window valid", ctl_link.cur_valid, 0);
    expect_eq("basic: row A passes", exp_prev[SN_A], PRESENT);
    expect_eq("basic: row E passes", exp_prev[SN_E], PRESENT);
    if (u_fetch.starts[SN_A] < 1 || u_fetch.starts[SN_E] < 1) begin
      fail("basic: a good snippet was never fetched");
    end
    check_map(1, "basic");
    check_map(0, "basic");
    expect_eq("basic: log count", log_link.count, 0);
  endtask

  // ==========================================================================
  // Phase 2: automatic epochs, clear at open, need of the first image
  // ==========================================================================

  task automatic phase_auto();
    int first_need;
    $display("[%0d] phase auto", cycle);
    u_regs.clear_irqs();
    ctl_link.epoch_auto = 1'b1;
    wait_closes(2, 60000, "auto epoch 2");
    u_ring.run_enable = 0;
    wait_opens(3, 2000, "auto epoch 3");
    expect_eq("auto: EPOCH_DONE", u_regs.irq_count[IRQ_EPOCH_DONE], 1);
    if (ones(exp_prev[SN_A]) != NUM_CORES) begin
      fail("auto: epoch 2 did not record every core on A");
    end

    // The current map held epoch 1's passes before this open
    check_map(0, "auto open clear");
    check_map(1, "auto previous");

    first_need = -1;
    for (int i = 0; i < u_ring.events.size(); i++) begin
      if ((u_ring.events[i].kind == EV_IMG_START) && (u_ring.events[i].tag == expected_tag())) begin
        expect_eq("auto: need of the first image", u_ring.events[i].need, PRESENT);
        first_need = i;
        break;
      end
    end
    if (first_need < 0) begin
      fail("auto: no image of epoch 3 was streamed");
    end

    ctl_link.epoch_auto = 1'b0;
    u_regs.clear_irqs();
    u_regs.pulse_close();
    wait_closes(3, 5000, "auto software close");
    wait_cycles(20);
    expect_eq("auto: epoch count", ctl_link.epoch_count, 3);
    expect_eq("auto: no reopen", ctl_link.epoch_is_open, 0);
    expect_eq("auto: EPOCH_DONE on software close", u_regs.irq_count[IRQ_EPOCH_DONE], 0);
    expect_eq("auto: EPOCH_MISSED on software close", u_regs.irq_count[IRQ_EPOCH_MISSED], 0);
    ctl_link.test_en = 1'b0;
  endtask

  // ==========================================================================
  // Phase 3: retry order, deduplication and drop
  // ==========================================================================

  task automatic phase_retry();
    int n0;
    int waited;
    $display("[%0d] phase retry", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 128);
    u_regs.set_desc(SN_E, 1, DESC_NEW, 128);
    u_regs.set_desc(SN_X, 1, DESC_GOOD, 128);
    u_regs.set_desc(SN_Z, 0, DESC_GOOD, 128);
    never_window[SN_Z] = 1;
    set_rotation('{SN_A, SN_E});
    ctl_link.window_len = 600;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();

    // Wait until the second image has been framed, so that nothing is
    // selected before the next rotation
    waited = 0;
    while (((u_fetch.start_order.size() < 2) || u_ring.img_open || u_fetch.busy) && (waited < 20000)) begin
      @(posedge clk);
      waited++;
    end
    n0 = u_fetch.start_order.size();
    u_ring.inject(make_verdict(2, SN_Z, expected_tag(), CLASS_FIRST));
    u_ring.inject(make_verdict(2, SN_X, expected_tag(), CLASS_FIRST));
    u_ring.inject(make_verdict(6, SN_X, expected_tag(), CLASS_FIRST));
    u_ring.inject(make_verdict(2, SN_X, expected_tag(), CLASS_FIRST));
    wait_closes(1, 60000, "retry");

    if (u_fetch.start_order.size() <= n0) begin
      fail("retry: nothing fetched after the injection");
    end else begin
      expect_eq("retry: first fetch after injection", u_fetch.start_order[n0], SN_X);
    end
    expect_eq("retry: dropped snippet fetched", u_fetch.starts[SN_Z], 0);
    expect_eq("retry: retried snippet fetches", u_fetch.starts[SN_X], 1);
    expect_eq("retry: RETRY_DROP", u_regs.irq_count[IRQ_RETRY_DROP], 1);
    expect_eq("retry: LOG", u_regs.irq_count[IRQ_LOG], 4);
    expect_eq("retry: EPOCH_DONE", u_regs.irq_count[IRQ_EPOCH_DONE], 1);
    expect_eq("retry: retry queue empty", fm_link.retry_valid, 0);
    check_map(1, "retry");
    drain_log("retry");
    ctl_link.test_en = 1'b0;
  endtask

  // ==========================================================================
  // Phase 4: transient and permanent faults through the clusters
  // ==========================================================================

  task automatic phase_faults();
    $display("[%0d] phase faults", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 128);
    set_rotation('{SN_A});
    u_ring.fail_plan[9 * 256 + SN_A]  = 1;
    u_ring.fail_plan[13 * 256 + SN_A] = 2;
    ctl_link.window_len = 120;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();
    wait_closes(1, 60000, "faults");

    expect_eq("faults: QUARANTINE", u_regs.irq_count[IRQ_QUARANTINE], 1);
    expect_eq("faults: EPOCH_DONE", u_regs.irq_count[IRQ_EPOCH_DONE], 1);
    expect_eq("faults: FIRST verdicts", class_count[CLASS_FIRST], 2);
    expect_eq("faults: TRANSIENT verdicts", class_count[CLASS_TRANSIENT], 1);
    expect_eq("faults: PERMANENT verdicts", class_count[CLASS_PERMANENT], 1);
    expect_eq("faults: core 13 quarantined", u_ring.quar[13], 1);
    expect_eq("faults: row A", exp_prev[SN_A], PRESENT & ~(MAX_CORES'(1) << 13));
    check_map(1, "faults");
    drain_log("faults");
    ctl_link.test_en = 1'b0;
  endtask

  // ==========================================================================
  // Phase 5: stale free reports after a rotation
  // ==========================================================================

  task automatic phase_stale();
    $display("[%0d] phase stale", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_E, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_G, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_H, 1, DESC_NEW, 64);
    set_rotation('{SN_A, SN_E, SN_G, SN_H});
    u_ring.run_min      = 4;
    u_ring.run_max      = 12;
    u_ring.last_run_min = 150;
    u_ring.last_run_max = 300;
    u_ring.start_div    = 2;
    u_fetch.delay_min   = 6;
    u_fetch.delay_max   = 12;
    ctl_link.window_len = 40;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();
    wait_closes(1, 100000, "stale");
    u_fetch.delay_min = 20;
    u_fetch.delay_max = 60;

    $display("[%0d] stale: %0d rotations with only the late cluster busy", cycle,
             u_ring.stale_cases);
    if (u_ring.stale_cases == 0) begin
      fail("stale: the late report case never occurred");
    end
    check_map(1, "stale");

    // Status is written once, on the first good fetch of each snippet
    begin
      int refetched = 0;
      foreach (u_regs.rot_table[i]) begin
        int sn;
        if (i >= 4) begin
          break;
        end
        sn = int'(u_regs.rot_table[i]);
        expect_eq($sformatf("stale: status writes of %0d", sn), u_regs.status_writes[sn], 1);
        refetched += (u_fetch.starts[sn] > 1);
      end
      if (refetched == 0) begin
        fail("stale: no snippet was fetched twice, unchanged status writes not covered");
      end
    end
    ctl_link.test_en = 1'b0;
  endtask

  // ==========================================================================
  // Phase 6: deadline close waits for runs in flight
  // ==========================================================================

  task automatic phase_deadline();
    longint open_at;
    bit     open_cmd_seen;
    longint close_at;
    int     busy_at_close;
    int     longest_left;
    int     waited;
    $display("[%0d] phase deadline", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_E, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_G, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_H, 1, DESC_NEW, 64);
    set_rotation('{SN_A, SN_E, SN_G, SN_H});
    u_ring.run_min          = 1200;
    u_ring.run_max          = 1600;
    u_ring.last_run_min     = 1200;
    u_ring.last_run_max     = 1600;
    u_ring.start_div        = 2;
    ctl_link.window_len     = 100;
    ctl_link.epoch_deadline = 3000;
    ctl_link.test_en        = 1'b1;
    u_regs.pulse_open();

    // The deadline counts from the open request, before the map clear
    open_at  = cycle;
    open_cmd_seen = 1'b0;
    close_at = -1;
    waited   = 0;
    while ((close_at < 0) && (waited < 20000)) begin
      @(posedge clk);
      waited++;
      if (ring_link.cmd_valid && ring_link.cmd_ready) begin
        if (ring_link.cmd.op == CMD_EPOCH_OPEN) begin
          open_cmd_seen = 1'b1;
        end else if (ring_link.cmd.op == CMD_EPOCH_CLOSE) begin
          close_at      = cycle;
          busy_at_close = u_ring.busy_cores();
          longest_left  = u_ring.longest_run_left();
        end
      end
    end
    wait_closes(1, 5000, "deadline");

    if (!open_cmd_seen || (close_at < 0)) begin
      fail("deadline: open or close command not seen");
    end else if ((close_at - open_at < 3000) || (close_at - open_at > 3200)) begin
      fail($sformatf("deadline: close sent %0d cycles after the open", close_at - open_at));
    end
    if (busy_at_close == 0) begin
      fail("deadline: no run was in flight at the close, the case is not covered");
    end
    if (close_pulse_cycle < close_at + longest_left) begin
      fail("deadline: maps swapped before the runs in flight could finish");
    end
    expect_eq("deadline: EPOCH_MISSED", u_regs.irq_count[IRQ_EPOCH_MISSED], 1);
    expect_eq("deadline: EPOCH_DONE", u_regs.irq_count[IRQ_EPOCH_DONE], 0);
    if (u_ring.verdicts_made == 0) begin
      fail("deadline: no verdicts were produced");
    end
    check_map(1, "deadline");
    ctl_link.epoch_deadline = 0;
    ctl_link.test_en        = 1'b0;
  endtask

  // ==========================================================================
  // Phase 7: exactly-once recording, duplicates and stale tags
  // ==========================================================================

  task automatic phase_once();
    int tag;
    $display("[%0d] phase once", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_X, 0, DESC_GOOD, 64);
    set_rotation('{SN_A});
    u_ring.run_enable = 0;
    ctl_link.test_en  = 1'b1;
    u_regs.pulse_open();
    wait_opens(1, 2000, "once");
    tag = expected_tag();

    u_ring.inject(make_verdict(1, SN_X, tag, CLASS_PASS));
    u_ring.inject(make_verdict(2, SN_X, tag, CLASS_PASS));
    u_ring.inject(make_verdict(1, SN_X, tag, CLASS_PASS));
    u_ring.inject(make_verdict(3, SN_X, tag, CLASS_TRANSIENT));
    u_ring.inject(make_verdict(4, SN_X, tag + 1, CLASS_PASS));
    u_ring.inject(make_verdict(5, 21, tag, CLASS_PASS));
    u_ring.inject(make_verdict(5, 21, tag, CLASS_PASS));
    u_ring.inject(make_verdict(6, SN_X, tag, CLASS_FIRST));
    u_ring.inject(make_verdict(2, SN_X, tag, CLASS_PASS));
    if (NUM_CORES < MAX_CORES) begin
      u_ring.inject(make_verdict(NUM_CORES, 21, tag, CLASS_PASS));
    end
    wait_intake_empty(2000);

    expect_eq("once: row X", exp_cur[SN_X], MAX_CORES'(64'b1110));
    expect_eq("once: row 21", exp_cur[21], MAX_CORES'(64'b10_0000));
    check_map(0, "once current");
    u_regs.pulse_close();
    wait_closes(1, 5000, "once");
    check_map(1, "once previous");
    expect_eq("once: RETRY_DROP", u_regs.irq_count[IRQ_RETRY_DROP], 1);
    drain_log("once");
    ctl_link.test_en = 1'b0;
  endtask

  // ==========================================================================
  // Phase 8: log overflow
  // ==========================================================================

  task automatic phase_log();
    int tag;
    $display("[%0d] phase log", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    set_rotation('{SN_A});
    u_ring.run_enable = 0;
    ctl_link.test_en  = 1'b1;
    u_regs.pulse_open();
    wait_opens(1, 2000, "log");
    tag = expected_tag();

    for (int i = 0; i < LOG_DEPTH + 4; i++) begin
      u_ring.inject(make_verdict(i % NUM_CORES, 40 + i, tag, CLASS_TRANSIENT));
    end
    wait_intake_empty(2000);

    expect_eq("log: count", log_link.count, LOG_DEPTH);
    expect_eq("log: overflow", log_link.overflow, 4);
    expect_eq("log: expected overflow", exp_overflow, 4);
    expect_eq("log: LOG", u_regs.irq_count[IRQ_LOG], LOG_DEPTH);
    expect_eq("log: LOG_OVERFLOW", u_regs.irq_count[IRQ_LOG_OVERFLOW], 4);
    drain_log("log");
    expect_eq("log: overflow kept", log_link.overflow, 4);

    u_ring.inject(make_verdict(7, 60, tag, CLASS_PERMANENT));
    wait_intake_empty(2000);
    expect_eq("log: QUARANTINE", u_regs.irq_count[IRQ_QUARANTINE], 1);
    drain_log("log after drain");
    check_map(0, "log");
    ctl_link.test_en = 1'b0;
    wait_closes(1, 5000, "log");
  endtask

  // ==========================================================================
  // Phase 9: software quarantine commands, test enable cleared
  // ==========================================================================

  task automatic phase_commands();
    int     seen;
    longint quar_at;
    $display("[%0d] phase commands", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_E, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_G, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_H, 1, DESC_NEW, 64);
    set_rotation('{SN_A, SN_E, SN_G, SN_H});
    ctl_link.window_len = 100;
    u_ring.run_min      = 400;
    u_ring.run_max      = 600;
    u_ring.last_run_min = 400;
    u_ring.last_run_max = 600;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();
    wait_cycles(300);

    u_regs.command(CMD_QUAR_SET, 3);
    @(posedge clk);
    if (!ctl_link.cmd_busy) begin
      fail("commands: busy low right after the pulse");
    end
    while (ctl_link.cmd_busy) begin
      @(posedge clk);
    end
    wait_cycles(NUM_CLUSTERS + 4);
    quar_at = cycle;
    expect_eq("commands: core 3 quarantined", clstat[0].quarantined[3], 1);
    u_regs.command(CMD_SUSPECT_CLR, 5);
    u_regs.command(CMD_QUAR_CLR, 9);
    wait_cycles(600);

    seen = 0;
    foreach (u_ring.cmd_log[i]) begin
      cmd_t c;
      c = u_ring.cmd_log[i];
      if (c.op inside {CMD_QUAR_SET, CMD_QUAR_CLR, CMD_SUSPECT_CLR}) begin
        case (seen)
          0: begin
            expect_eq("commands: first op", c.op, CMD_QUAR_SET);
            expect_eq("commands: first core", c.core, 3);
          end
          1: begin
            expect_eq("commands: second op", c.op, CMD_SUSPECT_CLR);
            expect_eq("commands: second core", c.core, 5);
          end
          2: begin
            expect_eq("commands: third op", c.op, CMD_QUAR_CLR);
            expect_eq("commands: third core", c.core, 9);
          end
          default: fail("commands: extra software command");
        endcase
        seen++;
      end
    end
    expect_eq("commands: software commands sent", seen, 3);

    foreach (u_ring.events[i]) begin
      if ((u_ring.events[i].kind == EV_IMG_START) && (u_ring.events[i].t > quar_at + 4) &&
          u_ring.events[i].need[3]) begin
        fail("commands: a quarantined core is in a need mask");
      end
    end

    ctl_link.test_en = 1'b0;
    wait_closes(1, 5000, "commands");
    wait_cycles(20);
    expect_eq("commands: open after test enable cleared", ctl_link.epoch_is_open, 0);
    expect_eq("commands: EPOCH_DONE", u_regs.irq_count[IRQ_EPOCH_DONE], 0);
    expect_eq("commands: EPOCH_MISSED", u_regs.irq_count[IRQ_EPOCH_MISSED], 0);
    check_map(1, "commands");
  endtask

  // ==========================================================================
  // Phase 10: first image of an epoch, window timer
  // ==========================================================================

  task automatic phase_first();
    longint open_at;
    longint rotate_at[$];
    int     waited;
    $display("[%0d] phase first", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_E, 1, DESC_NEW, 64);
    set_rotation('{SN_A, SN_E});
    u_ring.run_enable   = 0;
    ctl_link.window_len = 3000;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();

    // Close while the window timer still runs, then open again
    waited = 0;
    while ((u_ring.rotates < 1) && (waited < 5000)) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(400);
    u_regs.pulse_close();
    wait_closes(1, 5000, "first");
    open_at = cycle;
    u_regs.pulse_open();

    waited = 0;
    while ((rotate_at.size() < 2) && (waited < 8000)) begin
      @(posedge clk);
      waited++;
      if (ring_link.cmd_valid && ring_link.cmd_ready && (ring_link.cmd.op == CMD_ROTATE)) begin
        rotate_at.push_back(cycle);
      end
    end
    if (rotate_at.size() < 2) begin
      fail("first: fewer than two rotations in the second epoch");
    end else begin
      if (rotate_at[0] - open_at > 800) begin
        fail($sformatf("first: first rotation %0d cycles after the open", rotate_at[0] - open_at));
      end
      if (rotate_at[1] - rotate_at[0] < 3000) begin
        fail($sformatf(
             "first: second rotation after %0d cycles, window is 3000", rotate_at[1] - rotate_at[0]
             ));
      end
    end
    ctl_link.test_en = 1'b0;
    wait_closes(2, 5000, "first");
  endtask

  // ==========================================================================
  // Phase 11: manager reset in mid-epoch
  // ==========================================================================

  task automatic phase_reset();
    logic   [MAX_CORES-1:0] row;
    longint                 start;
    $display("[%0d] phase reset", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_E, 1, DESC_NEW, 64);
    set_rotation('{SN_A, SN_E});
    ctl_link.window_len = 80;
    u_ring.run_min      = 200;
    u_ring.run_max      = 400;
    u_ring.last_run_min = 200;
    u_ring.last_run_max = 400;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();
    wait_cycles(1500);
    if (class_count[CLASS_PASS] == 0) begin
      fail("reset: no pass recorded before the reset");
    end
    u_ring.inject(make_verdict(1, 50, expected_tag(), CLASS_FIRST));
    wait_cycles(50);

    // Reset in mid-traffic, then read a row in the first cycle after it
    rst_n <= 1'b0;
    ctl_link.test_en = 1'b0;
    wait_cycles(3);
    u_ring.clear();
    u_fetch.clear();
    clear_scoreboard();
    @(posedge clk);
    rst_n <= 1'b1;
    start = cycle;
    u_regs.pass_read(SN_A, 0, row, 1'b0);
    if (cycle - start < LIB_ENTRIES) begin
      fail($sformatf(
           "reset: row read served %0d cycles after reset, before the maps were cleared",
           cycle - start
           ));
    end
    expect_eq("reset: row A after reset", row, 0);
    check_map(0, "reset current");
    check_map(1, "reset previous");
    expect_eq("reset: log count", log_link.count, 0);
    expect_eq("reset: retry queue", fm_link.retry_valid, 0);
    expect_eq("reset: epoch open", ctl_link.epoch_is_open, 0);
    expect_eq("reset: busy", ctl_link.busy, 0);
    expect_eq("reset: epoch count", ctl_link.epoch_count, 0);
    expect_eq("reset: commands", ring_link.cmd_valid, 0);

    // The units work again after the reset
    ctl_link.test_en = 1'b1;
    u_regs.pulse_open();
    wait_cycles(2000);
    if (class_count[CLASS_PASS] == 0) begin
      fail("reset: no pass recorded after the reset");
    end
    ctl_link.test_en = 1'b0;
    wait_closes(1, 5000, "reset");
  endtask

  // ==========================================================================
  // Phase 12: first failures beyond a full retry queue
  // ==========================================================================

  task automatic phase_retry_full();
    cist_ref_pkg::cist_ref_model                 model;
    int                                          depth;
    int                                          tag;
    int                                          n0;
    int                                          waited;
    int                                          queued    [$];
    int                                          want_order[$];
    int                                          got_order [$];
    logic                        [MAX_CORES-1:0] row;
    bit                                          over_seen;
    $display("[%0d] phase retry full", cycle);
    reset_all();
    depth = cist_ref_pkg::RetryDepth;
    model = new(NUM_CORES);
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_E, 1, DESC_NEW, 64);
    for (int i = 0; i < depth + 2; i++) begin
      u_regs.set_desc(SN_FILL + i, 1, DESC_GOOD, 64);
    end
    set_rotation('{SN_A, SN_E, SN_OVER, SN_OVER + 1});
    u_ring.run_enable   = 0;
    ctl_link.window_len = 2000;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();
    wait_opens(1, 2000, "retry full");
    tag = expected_tag();
    model.epoch_open(tag);

    // Both buffers hold an image, so nothing is selected before the rotation
    waited = 0;
    while (((u_fetch.start_order.size() < 2) || u_ring.img_open || u_fetch.busy) && (waited < 20000)) begin
      @(posedge clk);
      waited++;
    end
    n0 = u_fetch.start_order.size();
    expect_eq("retry full: images before the fill", n0, 2);

    // Sixteen first failures on sixteen snippets fill the queue
    for (int c = 0; c < depth; c++) begin
      u_ring.inject(model_verdict(model, c, SN_FILL + c, tag, CAUSE_MISMATCH));
    end
    wait_intake_empty(2000);
    expect_eq("retry full: classes of the fill", class_count[CLASS_FIRST], depth);
    expect_eq("retry full: model queue", model.retry_count(), depth);
    expect_eq("retry full: queue head", fm_link.retry_valid, 1);
    expect_eq("retry full: queue head snippet", fm_link.retry_snippet, model.retry_head());
    expect_eq("retry full: LOG after the fill", u_regs.irq_count[IRQ_LOG], depth);
    check_irqs(model, "retry full: fill");
    drain_log_model(model, "retry full: fill");

    // With sixteen cores, two more first failures need two cores that software
    // has cleared
    u_regs.command(CMD_SUSPECT_CLR, 0);
    model.suspect_clear(0);
    u_regs.command(CMD_SUSPECT_CLR, 1);
    model.suspect_clear(1);
    u_regs.clear_irqs();
    model.irq_clear('1);
    u_ring.inject(model_verdict(model, 0, SN_OVER, tag, CAUSE_HANG));
    u_ring.inject(model_verdict(model, 1, SN_OVER + 1, tag, CAUSE_ERRANT));
    wait_intake_empty(2000);

    expect_eq("retry full: pops before the checks", retry_popped.size(), 0);
    expect_eq("retry full: refused by the model", model.retry_refused, 2);
    expect_eq("retry full: refused classes", class_count[CLASS_FIRST], depth + 2);
    expect_eq("retry full: queue head after the refusals", fm_link.retry_snippet,
              model.retry_head());
    expect_eq("retry full: LOG after the refusals", u_regs.irq_count[IRQ_LOG], 2);
    check_irqs(model, "retry full: refused");
    for (int i = 0; i < 2; i++) begin
      u_regs.pass_read(SN_OVER + i, 0, row);
      expect_eq($sformatf("retry full: row %0d", SN_OVER + i), row,
                model.pass_row(8'(SN_OVER + i), 1'b0));
    end
    drain_log_model(model, "retry full: refused");

    // Sixteen retries in order, then the rotation table where it left off
    foreach (model.retry_queue[i]) begin
      queued.push_back(int'(model.retry_queue[i].snippet));
    end
    want_order = queued;
    want_order.push_back(SN_OVER);
    want_order.push_back(SN_OVER + 1);
    want_order.push_back(SN_A);
    ctl_link.window_len = 150;
    waited              = 0;
    over_seen           = 0;
    while ((u_fetch.start_order.size() < n0 + want_order.size()) && (waited < 40000)) begin
      @(posedge clk);
      waited++;
      if (ring_link.img_valid && ring_link.img_ready && !over_seen &&
          (int'(ring_link.img_start.snippet) == SN_OVER)) begin
        over_seen = 1;
        expect_eq("retry full: retry queue when the refused snippet is picked",
                  fm_link.retry_valid, 0);
        expect_eq("retry full: need of the refused snippet", ring_link.img_need,
                  model.need_mask(8'(SN_OVER)));
      end
    end
    for (int i = n0; i < u_fetch.start_order.size(); i++) begin
      got_order.push_back(u_fetch.start_order[i]);
    end
    $display("[%0d] retry full: images after the fill %p", cycle, got_order);
    if (got_order.size() < want_order.size()) begin
      fail($sformatf("retry full: %0d images after the fill, expected %0d", got_order.size(),
                     want_order.size()));
    end
    foreach (want_order[i]) begin
      if (i < got_order.size()) begin
        expect_eq($sformatf("retry full: image %0d after the fill", i), got_order[i],
                  want_order[i]);
      end
    end
    expect_eq("retry full: retries popped", retry_popped.size(), depth);
    foreach (retry_popped[i]) begin
      if (i < queued.size()) begin
        expect_eq($sformatf("retry full: retry %0d", i), retry_popped[i], queued[i]);
      end
      void'(model.retry_pop());
    end
    expect_eq("retry full: retries dropped", retry_dropped, 0);
    expect_eq("retry full: queue empty", fm_link.retry_valid, 0);

    // Later runs of the refused snippets on their cores
    u_regs.clear_irqs();
    model.irq_clear('1);
    u_ring.inject(model_verdict(model, 0, SN_OVER, tag, CAUSE_PASS));
    u_ring.inject(model_verdict(model, 1, SN_OVER + 1, tag, CAUSE_MISMATCH));
    wait_intake_empty(2000);
    expect_eq("retry full: later pass", class_count[CLASS_TRANSIENT], 1);
    expect_eq("retry full: later failure", class_count[CLASS_PERMANENT], 1);
    check_irqs(model, "retry full: later");
    for (int i = 0; i < 2; i++) begin
      u_regs.pass_read(SN_OVER + i, 0, row);
      expect_eq($sformatf("retry full: later row %0d", SN_OVER + i), row,
                model.pass_row(8'(SN_OVER + i), 1'b0));
    end
    drain_log_model(model, "retry full: later");
    expect_eq("retry full: queue after the later runs", fm_link.retry_valid, 0);

    ctl_link.test_en = 1'b0;
    wait_closes(1, 5000, "retry full");
    expect_eq("retry full: RETRY_DROP", u_regs.irq_count[IRQ_RETRY_DROP], 0);
    check_map(1, "retry full");
  endtask

  // ==========================================================================
  // Phase 13: close while a retried image is awaited
  // ==========================================================================

  task automatic phase_abandon();
    int waited;
    int n0;
    $display("[%0d] phase abandon", cycle);
    reset_all();
    u_regs.set_desc(SN_A, 1, DESC_NEW, 64);
    u_regs.set_desc(SN_X, 1, DESC_GOOD, 64);
    u_fetch.hold_plan[SN_X] = 1;
    set_rotation('{SN_A});
    u_ring.run_enable   = 0;
    ctl_link.window_len = 2000;
    ctl_link.test_en    = 1'b1;
    u_regs.pulse_open();

    // Queue a retry once both buffers hold A, so that it is the next image
    waited = 0;
    while (((u_fetch.start_order.size() < 2) || u_ring.img_open || u_fetch.busy) && (waited < 20000)) begin
      @(posedge clk);
      waited++;
    end
    n0 = u_fetch.start_order.size();
    u_ring.inject(make_verdict(2, SN_X, expected_tag(), CLASS_FIRST));
    waited = 0;
    while ((u_fetch.start_order.size() == n0) && (waited < 20000)) begin
      @(posedge clk);
      waited++;
    end
    if (u_fetch.start_order.size() == n0) begin
      fail("abandon: the retry was never fetched");
    end else begin
      expect_eq("abandon: fetch after the injection", u_fetch.start_order[n0], SN_X);
    end
    wait_cycles(300);
    expect_eq("abandon: fetch waiting", u_fetch.busy, 1);
    expect_eq("abandon: open while waiting", ctl_link.epoch_is_open, 1);

    u_regs.clear_irqs();
    u_regs.pulse_close();
    wait_closes(1, 3000, "abandon");
    expect_eq("abandon: fetches abandoned", u_fetch.abandons, 1);
    expect_eq("abandon: IMAGE_BAD", u_regs.irq_count[IRQ_IMAGE_BAD], 0);
    expect_eq("abandon: RETRY_DROP", u_regs.irq_count[IRQ_RETRY_DROP], 0);
    expect_eq("abandon: status writes X", u_regs.status_writes[SN_X], 0);
    expect_eq("abandon: status X", u_regs.desc_mem[SN_X].status, DESC_GOOD);
    expect_eq("abandon: retry kept", fm_link.retry_valid, 1);
    expect_eq("abandon: retry snippet", fm_link.retry_snippet, SN_X);
    expect_eq("abandon: epoch open", ctl_link.epoch_is_open, 0);
    check_map(1, "abandon");

    // The next epoch starts with the kept retry
    u_fetch.hold_plan[SN_X] = 0;
    n0 = u_fetch.start_order.size();
    u_regs.pulse_open();
    waited = 0;
    while (((u_fetch.start_order.size() == n0) || fm_link.retry_valid) && (waited < 20000)) begin
      @(posedge clk);
      waited++;
    end
    if (u_fetch.start_order.size() == n0) begin
      fail("abandon: nothing fetched in the next epoch");
    end else begin
      expect_eq("abandon: first fetch of the next epoch", u_fetch.start_order[n0], SN_X);
    end
    expect_eq("abandon: retry taken", fm_link.retry_valid, 0);
    expect_eq("abandon: retries dropped", retry_dropped, 0);
    ctl_link.test_en = 1'b0;
    wait_closes(2, 5000, "abandon next");
    expect_eq("abandon: IMAGE_BAD in the next epoch", u_regs.irq_count[IRQ_IMAGE_BAD], 0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string only;
    clear_scoreboard();
    if ($value$plusargs("late=%d", late_lag)) begin
      $display("late cluster reports %0d cycles behind", late_lag);
    end
    if (!$value$plusargs("phase=%s", only)) begin
      only = "all";
    end
    if (only inside {"all", "basic"}) begin
      phase_basic();
      phase_auto();
    end
    if (only inside {"all", "retry"}) phase_retry();
    if (only inside {"all", "faults"}) phase_faults();
    if (only inside {"all", "stale"}) phase_stale();
    if (only inside {"all", "deadline"}) phase_deadline();
    if (only inside {"all", "once"}) phase_once();
    if (only inside {"all", "log"}) phase_log();
    if (only inside {"all", "commands"}) phase_commands();
    if (only inside {"all", "first"}) phase_first();
    if (only inside {"all", "reset"}) phase_reset();
    if (only inside {"all", "retry_full"}) phase_retry_full();
    if (only inside {"all", "abandon"}) phase_abandon();

    finish_run("seq_fm");
  end

  initial begin
    #(4_500_000);
    $display("FAIL seq_fm");
    $fatal(1, "FAIL seq_fm: time limit");
  end

endmodule
