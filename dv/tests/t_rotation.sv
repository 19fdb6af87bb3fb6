// ============================================================================
// t_rotation.sv : window rotation, buffer binding and need masks
// ============================================================================

module t_rotation #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;

  // Library entries: a long run with a template, a shorter one with a
  // template, a short one, two copies of the short one and a corrupt copy
  localparam int unsigned LONG = 4;
  localparam int unsigned NEXT = 2;
  localparam int unsigned SHORT = 5;
  localparam int unsigned FIRST_COPY = 20;
  localparam int unsigned SECOND_COPY = 21;
  localparam int unsigned BAD_COPY = 22;

  localparam int unsigned WINDOW = 1500;
  localparam int unsigned SHORT_WINDOW = 300;
  localparam longint unsigned NEVER = 64'd1_000_000_000;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string           lib_path;
  int unsigned     order       [$];
  longint unsigned epoch_start;

  // --------------------------------------------------------------------------
  // Claim phases of every core, seen at the ports
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned     core;
    int unsigned     snippet;
    cause_e          cause;
    logic [63:0]     signature;
    longint unsigned grant_at;
    longint unsigned init_at;
    longint unsigned boot_at;
    longint unsigned end_at;
  } run_note_t;

  run_note_t                       notes     [        $];
  int unsigned                     runs_seen;
  longint unsigned                 grant_at  [NUM_CORES];
  longint unsigned                 init_at   [NUM_CORES];
  longint unsigned                 boot_at   [NUM_CORES];
  longint unsigned                 end_at    [NUM_CORES];
  longint unsigned                 request_at[NUM_CORES];
  logic            [NUM_CORES-1:0] gnt_q;
  logic            [NUM_CORES-1:0] req_q;
  logic            [NUM_CORES-1:0] rst_q;

  // Only the first reset of a claim starts INIT, the later one is END
  bit                              draining  [NUM_CORES];

  always @(posedge tb.clk) begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (tb.disp_claim_req[c] && !req_q[c]) request_at[c] = cycle;
      if (tb.disp_claim_gnt[c] && !gnt_q[c]) begin
        grant_at[c] = cycle;
        draining[c] = 1'b1;
      end
      if (draining[c] && rst_q[c] && !tb.core_rst_n[c]) begin
        init_at[c]  = cycle;
        draining[c] = 1'b0;
      end
      if (!rst_q[c] && tb.core_rst_n[c] && tb.core_test_boot[c]) boot_at[c] = cycle;
      if (req_q[c] && !tb.disp_claim_req[c]) begin
        end_at[c]   = cycle;
        draining[c] = 1'b0;
      end
    end
    gnt_q <= tb.disp_claim_gnt;
    req_q <= tb.disp_claim_req;
    rst_q <= tb.core_rst_n;
  end

  // Verdicts as the core models report them, with the phases of their claim
  always @(negedge tb.clk) begin
    run_note_t note;
    if (sb != null) begin
      while (runs_seen < sb.runs.size()) begin
        note.core      = sb.runs[runs_seen].core;
        note.snippet   = sb.runs[runs_seen].snippet;
        note.cause     = sb.runs[runs_seen].cause;
        note.signature = sb.runs[runs_seen].signature;
        note.grant_at  = grant_at[note.core];
        note.init_at   = init_at[note.core];
        note.boot_at   = boot_at[note.core];
        note.end_at    = end_at[note.core];
        notes.push_back(note);
        runs_seen++;
        if ($test$plusargs("show_runs"))
          $display(
              "@%0d core %0d snippet %0d cause %0d: grant %0d, INIT %0d, boot %0d, end %0d",
              cycle,
              note.core,
              note.snippet,
              note.cause,
              note.grant_at,
              note.init_at,
              note.boot_at,
              note.end_at
          );
      end
    end
  end

  // First run of a core in the current epoch
  function automatic bit first_run(int unsigned core, output run_note_t note);
    foreach (notes[i]) begin
      if (notes[i].core == core && notes[i].boot_at > epoch_start) begin
        note = notes[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned runs_of(int unsigned core, int unsigned snippet);
    int unsigned count = 0;
    foreach (notes[i])
    if (notes[i].core == core && notes[i].snippet == snippet && notes[i].boot_at > epoch_start)
      count++;
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Library fetches, by descriptor
  // --------------------------------------------------------------------------
  longint unsigned fetch_at[256][$];

  always @(posedge tb.clk) begin
    logic [39:0] offset;
    if (tb.lib_ar_valid && tb.lib_ar_ready) begin
      offset = tb.lib_ar_addr - LIB_BASE;
      if (offset % LIB_STRIDE == 0) fetch_at[offset/LIB_STRIDE].push_back(cycle);
    end
  end

  function automatic int unsigned fetches_since(int unsigned descriptor, longint unsigned start);
    int unsigned count = 0;
    for (int i = 0; i < fetch_at[descriptor].size(); i++)
    if (fetch_at[descriptor][i] > start) count++;
    return count;
  endfunction

  function automatic longint unsigned first_fetch_since(int unsigned descriptor,
                                                        longint unsigned start);
    for (int i = 0; i < fetch_at[descriptor].size(); i++)
    if (fetch_at[descriptor][i] > start) return fetch_at[descriptor][i];
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Cores kept busy by a dispatcher job until a chosen cycle
  // --------------------------------------------------------------------------
  longint unsigned hold_until[NUM_CORES];

  always @(negedge tb.clk) begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (hold_until[c] != 0 && tb.job_active[c]) begin
        tb.disp.job_left[c] = hold_until[c] > cycle ? int'(hold_until[c] - cycle) + 1 : 1;
        if (hold_until[c] <= cycle) hold_until[c] = 0;
      end
    end
  end

  // The job starts as soon as the core is not granted to the tester
  task automatic hold(int unsigned core);
    hold_until[core] = NEVER;
    tb.disp.queue[core].push_back(cycle);
  endtask

  function automatic void release_at(int unsigned core, longint unsigned at);
    if (hold_until[core] != 0) hold_until[core] = at;
  endfunction

  function automatic void release_all();
    for (int unsigned c = 0; c < NUM_CORES; c++) release_at(c, cycle + 1);
  endfunction

  // --------------------------------------------------------------------------
  // Active window over APB
  // --------------------------------------------------------------------------
  // Polls STATUS back to back. Returns the last poll that still showed another
  // window and the first that showed this one.
  task automatic wait_active(int unsigned snippet, longint unsigned timeout,
                             output longint unsigned last_old, output longint unsigned first_new);
    logic            [31:0] status;
    longint unsigned        limit = cycle + timeout;
    last_old = cycle;
    forever begin
      tb.apb.read(REG_STATUS, status);
      if (status[16] && status[15:8] == 8'(snippet)) begin
        first_new = tb.apb.last_done;
        return;
      end
      last_old = tb.apb.last_done;
      if (cycle > limit) begin
        tb_error($sformatf("snippet %0d not active within %0d cycles", snippet, timeout));
        first_new = cycle;
        return;
      end
    end
  endtask

  // The active window of the last epoch may still show in STATUS, so the
  // first window of a new one is taken from the first claim request after
  // the open.
  task automatic wait_first_window(int unsigned snippet, output longint unsigned opened);
    logic [31:0] status;
    bit          found = 1'b0;
    while (!found && cycle < epoch_start + 20_000) begin
      tb.settle(1);
      for (int unsigned c = 0; c < NUM_CORES; c++) found |= request_at[c] > epoch_start;
    end
    opened = cycle;
    tb.apb.read(REG_STATUS, status);
    tb_check(
        found && status[16] && status[15:8] == 8'(snippet), $sformatf(
        "first window of the epoch: STATUS %h at %0d, expected snippet %0d", status, cycle, snippet
        ));
  endtask

  // --------------------------------------------------------------------------
  // Epoch steps
  // --------------------------------------------------------------------------
  task automatic start_epoch(string name, int unsigned rotation[$], int unsigned window);
    $display("@%0d %s", cycle, name);
    order = rotation;
    tb.program_rotation(order);
    tb.apb.write(REG_WINDOW_LEN, window);
    epoch_start = cycle;
    tb.open_epoch();
  endtask

  task automatic end_epoch(int unsigned expected_passes[$]);
    tb.wait_epoch_closed(64'd600_000);
    tb.expect_all_passed(expected_passes);
    tb.check_results();
  endtask

  // A pass with the golden signature of the given snippet
  function automatic void expect_run(run_note_t note, int unsigned snippet, string what);
    tb_check(
        note.snippet == snippet && note.cause == CAUSE_PASS &&
          note.signature == snippet_library.find(
        snippet).golden, $sformatf(
        "core %0d %s: snippet %0d cause %0d signature %h, expected a pass of snippet %0d",
        note.core,
        what,
        note.snippet,
        note.cause,
        note.signature,
        snippet
        ));
  endfunction

  // --------------------------------------------------------------------------
  // Three cores of every cluster mid-snippet at the rotation
  // --------------------------------------------------------------------------
  task automatic rotate_mid_run();
    longint unsigned opened;
    longint unsigned last_old;
    longint unsigned first_new;
    run_note_t       note;

    for (int unsigned k = 0; k < NUM_CLUSTERS; k++) hold(4 * k + 3);
    start_epoch("rotation with three cores mid-snippet", '{LONG, NEXT, SHORT}, WINDOW);
    wait_first_window(LONG, opened);
    for (int unsigned k = 0; k < NUM_CLUSTERS; k++) release_at(4 * k + 3, opened + WINDOW + 300);
    wait_active(NEXT, WINDOW + 4000, last_old, first_new);
    $display("@%0d window of snippet %0d from %0d, snippet %0d from %0d to %0d", cycle, LONG,
             opened, NEXT, last_old, first_new);
    end_epoch(order);

    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (!first_run(c, note)) begin
        tb_error($sformatf("core %0d gave no verdict", c));
      end else if (c % 4 != 3) begin
        expect_run(note, LONG, "mid-snippet at the rotation");
        tb_check(note.boot_at < last_old && note.end_at > first_new, $sformatf(
                 "core %0d ran from %0d to %0d, not across the rotation at %0d to %0d",
                 c,
                 note.boot_at,
                 note.end_at,
                 last_old,
                 first_new
                 ));
      end else begin
        expect_run(note, NEXT, "released after the rotation");
        tb_check(note.boot_at > first_new, $sformatf(
                 "core %0d booted at %0d, before the rotation at %0d", c, note.boot_at, first_new));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // One core draining and one in INIT at the rotation
  // --------------------------------------------------------------------------
  // Core 0 of a cluster has its own traffic stalled in the network until after
  // the rotation, so its drain spans it. Core 1 leaves a job 70 cycles before
  // the rotation, so the rotation falls inside its scratch initialisation.
  function automatic void stall_network(int unsigned core, longint unsigned stop);
    cist_tb_net_cfg sink;
    for (int port = 0; port < 2; port++) begin
      sink             = net_cfg(core, port[0]);
      sink.stall_until = stop;
    end
  endfunction

  task automatic rotate_in_drain_and_init();
    cist_tb_core_cfg settings;
    longint unsigned opened;
    longint unsigned last_old;
    longint unsigned first_new;
    run_note_t       note;

    tb.apb.write(REG_DRAIN_LIMIT, 8000);
    for (int unsigned k = 0; k < NUM_CLUSTERS; k++) begin
      settings              = core_cfg(4 * k);
      settings.idle_percent = 60;
      stall_network(4 * k, NEVER);
      hold(4 * k + 1);
      hold(4 * k + 3);
    end
    tb.settle(200);
    start_epoch("rotation during a drain and during INIT", '{LONG, NEXT, SHORT}, WINDOW);
    wait_first_window(LONG, opened);
    for (int unsigned k = 0; k < NUM_CLUSTERS; k++) begin
      stall_network(4 * k, opened + WINDOW + 150);
      release_at(4 * k + 1, opened + WINDOW - 70);
      release_at(4 * k + 3, opened + WINDOW + 300);
    end

    // Idle traffic stops once the drain has started
    for (int unsigned k = 0; k < NUM_CLUSTERS; k++) begin
      while (grant_at[4*k] <= epoch_start && cycle < opened + WINDOW) tb.settle(1);
      settings = core_cfg(4 * k);
      tb_check(settings.busy_at_grant > 0, $sformatf(
               "core %0d had no traffic in flight at its grant", 4 * k));
      settings.idle_percent = 0;
    end
    wait_active(NEXT, WINDOW + 4000, last_old, first_new);
    $display("@%0d window of snippet %0d from %0d, snippet %0d from %0d to %0d", cycle, LONG,
             opened, NEXT, last_old, first_new);
    end_epoch(order);

    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (!first_run(c, note)) begin
        tb_error($sformatf("core %0d gave no verdict", c));
        continue;
      end
      case (c % 4)
        0: begin
          expect_run(note, LONG, "draining at the rotation");
          tb_check(note.grant_at < last_old && note.init_at > first_new, $sformatf(
                   "core %0d: grant at %0d, INIT at %0d, rotation at %0d to %0d",
                   c,
                   note.grant_at,
                   note.init_at,
                   last_old,
                   first_new
                   ));
        end
        1: begin
          expect_run(note, LONG, "in INIT at the rotation");
          tb_check(note.init_at < last_old && note.boot_at > first_new, $sformatf(
                   "core %0d: INIT at %0d, boot at %0d, rotation at %0d to %0d",
                   c,
                   note.init_at,
                   note.boot_at,
                   last_old,
                   first_new
                   ));
        end
        2: expect_run(note, LONG, "running at the rotation");
        default: expect_run(note, NEXT, "released after the rotation");
      endcase
    end

    tb.apb.write(REG_DRAIN_LIMIT, 1024);
    for (int unsigned k = 0; k < NUM_CLUSTERS; k++) stall_network(4 * k, 0);
  endtask

  // --------------------------------------------------------------------------
  // One core alone across back-to-back short windows
  // --------------------------------------------------------------------------
  // The next image must wait until the runner has released its buffer, also
  // when the runner sits in the last cluster of the ring.
  task automatic single_run_across(int unsigned runner, string name);
    longint unsigned opened;
    longint unsigned last_old;
    longint unsigned first_new;
    longint unsigned next_old;
    longint unsigned next_new;
    longint unsigned released;
    run_note_t       note;

    for (int unsigned c = 0; c < NUM_CORES; c++) if (c != runner) hold(c);
    start_epoch(name, '{LONG, FIRST_COPY, SECOND_COPY}, SHORT_WINDOW);
    wait_first_window(LONG, opened);
    wait_active(FIRST_COPY, 20_000, last_old, first_new);
    wait_active(SECOND_COPY, 60_000, next_old, next_new);
    $display("@%0d windows of snippets %0d, %0d and %0d from %0d, %0d and %0d", cycle, LONG,
             FIRST_COPY, SECOND_COPY, opened, first_new, next_new);

    released = cycle;
    release_all();
    $display("snippet %0d first fetched at %0d", SECOND_COPY, first_fetch_since(SECOND_COPY,
                                                                                epoch_start));
    end_epoch(order);

    if (!first_run(runner, note)) begin
      tb_error($sformatf("core %0d gave no verdict", runner));
    end else begin
      expect_run(note, LONG, "alone across the rotation");
      tb_check(note.boot_at < last_old && note.end_at > first_new, $sformatf(
               "core %0d ran from %0d to %0d, not across the rotation at %0d to %0d",
               runner,
               note.boot_at,
               note.end_at,
               last_old,
               first_new
               ));
      tb_check(next_old >= note.end_at, $sformatf(
               "snippet %0d active by %0d, before core %0d released its buffer at %0d",
               SECOND_COPY,
               next_new,
               runner,
               note.end_at
               ));
    end
    foreach (notes[i])
      if (notes[i].core != runner && notes[i].boot_at > epoch_start)
        tb_check(notes[i].boot_at > released, $sformatf(
                 "core %0d ran at %0d while held by a job", notes[i].core, notes[i].boot_at));
  endtask

  // --------------------------------------------------------------------------
  // Need masks: a snippet every core has passed is never streamed again
  // --------------------------------------------------------------------------
  task automatic need_mask_skip();
    longint unsigned opened;
    longint unsigned last_old;
    longint unsigned first_new;
    longint unsigned limit;

    start_epoch("need masks", '{SHORT, FIRST_COPY, SECOND_COPY}, WINDOW);
    wait_first_window(SHORT, opened);

    // Core 3 of every cluster misses the first windows of the other two
    limit = cycle + WINDOW;
    for (int unsigned k = 0; k < NUM_CLUSTERS; k++) begin
      while (runs_of(4 * k + 3, SHORT) == 0 && cycle < limit) tb.settle(10);
      tb_check(runs_of(4 * k + 3, SHORT) == 1, $sformatf(
               "core %0d: no run of snippet %0d in its first window", 4 * k + 3, SHORT));
      hold(4 * k + 3);
    end
    wait_active(FIRST_COPY, 3 * WINDOW, last_old, first_new);
    wait_active(SECOND_COPY, 3 * WINDOW, last_old, first_new);
    wait_active(FIRST_COPY, 3 * WINDOW, last_old, first_new);
    release_all();
    end_epoch(order);

    $display("fetches of snippets %0d, %0d and %0d: %0d, %0d and %0d", SHORT, FIRST_COPY,
             SECOND_COPY, fetches_since(SHORT, epoch_start), fetches_since(FIRST_COPY, epoch_start
             ), fetches_since(SECOND_COPY, epoch_start));
    tb_check(fetches_since(SHORT, epoch_start) == 1, $sformatf(
             "snippet %0d fetched %0d times after every core passed it",
             SHORT,
             fetches_since(
                 SHORT, epoch_start
             )
             ));
    tb_check(fetches_since(FIRST_COPY, epoch_start) >= 2 && fetches_since(SECOND_COPY, epoch_start
             ) >= 2, "snippets still needed by a core were not streamed again");
    for (int unsigned c = 0; c < NUM_CORES; c++)
      tb_check(runs_of(c, SHORT) == 1 && runs_of(c, FIRST_COPY) == 1, $sformatf(
               "core %0d ran snippet %0d %0d times and snippet %0d %0d times",
               c,
               SHORT,
               runs_of(
                   c, SHORT
               ),
               FIRST_COPY,
               runs_of(
                   c, FIRST_COPY
               )
               ));
  endtask

  // --------------------------------------------------------------------------
  // A bad image while a core runs from the active buffer
  // --------------------------------------------------------------------------
  // A long library latency makes the corrupt image end well inside the run.
  task automatic bad_image_refill();
    cist_tb_region   bad = region_of(BAD_COPY);
    longint unsigned opened;
    longint unsigned last_old;
    longint unsigned first_new;
    longint unsigned next_fetch;
    run_note_t       note;

    for (int unsigned c = 1; c < NUM_CORES; c++) hold(c);
    tb.dram.latency_min = 600;
    tb.dram.latency_max = 600;
    start_epoch("bad image while a core runs", '{LONG, BAD_COPY, NEXT}, WINDOW);
    wait_first_window(LONG, opened);
    wait_active(NEXT, 20_000, last_old, first_new);
    while (!first_run(0, note) && cycle < first_new + 100_000) tb.settle(10);
    next_fetch = first_fetch_since(NEXT, epoch_start);
    tb.dram.latency_min = 50;
    tb.dram.latency_max = 50;
    release_all();
    end_epoch('{LONG, NEXT});

    if (!first_run(0, note)) begin
      tb_error("core 0 gave no verdict");
    end else begin
      expect_run(note, LONG, "running while a bad image arrived");
      tb_check(
          note.boot_at < bad.last_r_cycle && next_fetch > bad.last_r_cycle &&
                 first_new < note.end_at,
          $sformatf(
          "core 0 ran from %0d to %0d, bad image ended at %0d, next fetched at %0d and active at %0d",
          note.boot_at,
          note.end_at,
          bad.last_r_cycle,
          next_fetch,
          first_new
          ));
    end
    foreach (notes[i])
      tb_check(notes[i].snippet != BAD_COPY, $sformatf(
               "core %0d ran the corrupt image", notes[i].core));
    tb.desc_used[BAD_COPY] = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    cist_tb_snippet short_snippet;
    cist_tb_snippet next_snippet;

    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_rotation", 64'd3301, 64'd1_500_000);
    tb.load_library(lib_path);
    short_snippet = snippet_library.find(SHORT);
    next_snippet  = snippet_library.find(NEXT);
    if (short_snippet == null || next_snippet == null || snippet_library.find(LONG) == null) begin
      tb_error("the library lacks a snippet this test needs");
      tb.finish();
    end
    snippet_library.add(short_snippet.clone(FIRST_COPY));
    snippet_library.add(short_snippet.clone(SECOND_COPY));
    snippet_library.add(next_snippet.clone(BAD_COPY));
    tb.power_on();
    tb.configure(WINDOW);

    // Descriptors are written once, so each keeps the status of its last fetch
    foreach (snippet_library.snippets[i]) tb.install(i, i);
    tb.dram.corrupt(BAD_COPY, 40);
    tb.desc_expected[BAD_COPY] = DESC_CRC_ERR;

    rotate_mid_run();
    rotate_in_drain_and_init();
    single_run_across(0, "one core of the first cluster across short windows");
    single_run_across(4 * (NUM_CLUSTERS - 1), "one core of the last cluster across short windows");
    need_mask_skip();
    bad_image_refill();
    tb.finish();
  end

endmodule
