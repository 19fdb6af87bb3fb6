// ============================================================================
// cist_cluster_tb.sv : cluster tester unit testbench
// ============================================================================

module cist_cluster_tb;
  import cist_pkg::*;
  import cist_cluster_tb_pkg::*;

  parameter int CLUSTER_ID = 2;
  parameter int WINDOWS = 24;

  localparam int PORTS = 2 * CORES;
  localparam int GNT_LIMIT = PORTS - 1;
  localparam longint QUIET = 8;
  localparam longint TIMEOUT = 100_000;
  localparam string NAME = "cist_cluster_tester";

  typedef enum int {
    PLAN_RANDOM,
    PLAN_PASS,
    PLAN_MISMATCH,
    PLAN_HANG,
    PLAN_ERRANT,
    PLAN_ABORT
  } plan_e;

  typedef enum int {
    A_IDLE,
    A_BIND,
    A_HDR,
    A_READ,
    A_RESULT,
    A_ACK,
    A_UNBIND,
    A_COOL,
    A_STALE
  } agent_e;

  typedef enum int {
    R_OFF,
    R_GAP,
    R_WAIT
  } reader_e;

  typedef struct {
    longint           due;
    logic [ROW_W-1:0] data;
  } read_t;

  // ==========================================================================
  // Clock, resets and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic sys_rst_n;
  logic mgr_rst_n;
  logic dut_rst_n;

  always #5 clk = ~clk;

  assign dut_rst_n = sys_rst_n & mgr_rst_n;

  cist_ring_if ring_in_link ();
  cist_ring_if ring_out_link ();
  cist_run_if run_link[CORES] ();
  cist_bufrd_if ibuf_link[CORES] ();
  cist_bufrd_if dbuf_link[CORES] ();
  cist_clstat_if stat_link ();

  cist_cluster_tester #(
      .CLUSTER_ID(CLUSTER_ID)
  ) u_dut (
      .clk_i     (clk),
      .sys_rst_ni(sys_rst_n),
      .rst_ni    (dut_rst_n),
      .ring_in   (ring_in_link),
      .ring_out  (ring_out_link),
      .run       (run_link),
      .ibuf      (ibuf_link),
      .dbuf      (dbuf_link),
      .stat      (stat_link)
  );

  // ==========================================================================
  // Driven and observed signals
  // ==========================================================================

  flit_t                    ring_drive;
  logic     [    CORES-1:0] bind_drive;
  logic     [    CORES-1:0] unbind_drive;
  logic     [    CORES-1:0] bound_drive;
  logic     [    CORES-1:0] result_drive;
  cause_e                   cause_drive  [CORES];
  logic     [         63:0] sig_drive    [CORES];
  logic     [ RETIRE_W-1:0] retired_drive[CORES];
  logic     [  CYCLE_W-1:0] cycles_drive [CORES];
  logic     [    PORTS-1:0] req_drive;
  logic     [    PORTS-1:0] sel_drive;
  logic     [ROW_IDX_W-1:0] row_drive    [PORTS];
  logic     [    CORES-1:0] claimed_drive = '0;

  logic     [    CORES-1:0] want;
  logic     [    CORES-1:0] ack;
  logic     [    CORES-1:0] quar_run;
  logic     [    CORES-1:0] active_seen;
  run_hdr_t                 hdr_seen     [CORES];
  logic     [    PORTS-1:0] gnt;
  logic     [    PORTS-1:0] rvalid;
  logic     [    ROW_W-1:0] rdata        [PORTS];

  assign ring_in_link.flit = ring_drive;

  for (genvar j = 0; j < CORES; j++) begin : g_link
    assign run_link[j].bind_now       = bind_drive[j];
    assign run_link[j].unbind         = unbind_drive[j];
    assign run_link[j].bound_buf      = bound_drive[j];
    assign run_link[j].result_valid   = result_drive[j];
    assign run_link[j].result_cause   = cause_drive[j];
    assign run_link[j].result_sig     = sig_drive[j];
    assign run_link[j].result_retired = retired_drive[j];
    assign run_link[j].result_cycles  = cycles_drive[j];
    assign run_link[j].claimed        = claimed_drive[j];

    assign want[j]                    = run_link[j].want;
    assign ack[j]                     = run_link[j].result_ack;
    assign quar_run[j]                = run_link[j].quarantined;
    assign active_seen[j]             = run_link[j].active_buf;
    assign hdr_seen[j]                = run_link[j].hdr;

    assign ibuf_link[j].req           = req_drive[j];
    assign ibuf_link[j].buf_sel       = sel_drive[j];
    assign ibuf_link[j].row           = row_drive[j];
    assign dbuf_link[j].req           = req_drive[CORES+j];
    assign dbuf_link[j].buf_sel       = sel_drive[CORES+j];
    assign dbuf_link[j].row           = row_drive[CORES+j];

    assign gnt[j]                     = ibuf_link[j].gnt;
    assign rvalid[j]                  = ibuf_link[j].rvalid;
    assign rdata[j]                   = ibuf_link[j].rdata;
    assign gnt[CORES+j]               = dbuf_link[j].gnt;
    assign rvalid[CORES+j]            = dbuf_link[j].rvalid;
    assign rdata[CORES+j]             = dbuf_link[j].rdata;
  end

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  cluster_model        model;
  int                  errors;
  longint              cyc;
  longint              last_event;
  bit                  reset_now;
  bit                  reset_prev;

  int                  sys_reset_req;
  int                  mgr_reset_req;
  bit                  next_reset;
  bit                  reset_running;

  flit_t               main_queue    [    $];
  bit                  slot_phase;
  int                  slot_requests;
  bit                  auto_slots;
  bit                  ring_gaps;
  flit_t               in_prev;
  bit                  sig_seen;
  logic         [63:0] sig_hold;

  agent_e              astate        [CORES];
  plan_e               plan          [CORES];
  bit                  bind_enable   [CORES];
  bit                  hold          [CORES];
  bit                  stale         [CORES];
  int                  bound         [CORES];
  int                  delay         [CORES];
  int                  ack_wait      [CORES];
  int                  reads_target  [CORES];
  int                  reads_issued  [CORES];
  int                  runs_done     [CORES];

  reader_e             rstate        [PORTS];
  int                  gap           [PORTS];
  int                  waited        [PORTS];
  read_t               port_expect   [PORTS] [$];
  bit                  contend;
  int                  max_wait;
  longint              reads_checked;

  bit                  quiet_req;
  bit                  quiet_done;
  string               quiet_where;

  bit                  probe_on;
  bit                  probe_granted;
  bit                  probe_sent;
  longint              probe_due;

  function automatic void tb_fail(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
  endfunction

  function automatic void note_event(longint when);
    if (when > last_event) last_event = when;
  endfunction

  // ==========================================================================
  // Ring monitor
  // ==========================================================================

  task automatic monitor_ring();
    flit_t out_now;

    out_now = ring_out_link.flit;
    if (reset_prev) begin
      if (out_now.kind != FLIT_IDLE) tb_fail("ring output not IDLE after reset");
      sig_seen = 0;
    end else if (in_prev.kind == FLIT_SLOT0 && out_now.kind == FLIT_VSIG) begin
      sig_seen = 1;
      sig_hold = out_now.data;
    end else if (sig_seen) begin
      if (in_prev.kind != FLIT_SLOT1 || out_now.kind != FLIT_VMETA) begin
        tb_fail(
            $sformatf(
            "VSIG not followed by VMETA (in %s, out %s)", in_prev.kind.name(), out_now.kind.name()
            ));
      end else begin
        model.check_verdict(sig_hold, verdict_meta_t'(out_now.data));
      end
      sig_seen = 0;
    end else begin
      if (out_now !== in_prev) begin
        tb_fail($sformatf(
                "ring flit changed: in %s %h, out %s %h",
                in_prev.kind.name(),
                in_prev.data,
                out_now.kind.name(),
                out_now.data
                ));
      end
      if (in_prev.kind == FLIT_SLOT0 && model.verdict_overdue(cyc - 1)) begin
        tb_fail("SLOT0 passed while a classified verdict was queued");
      end
    end
    in_prev = ring_drive;
  endtask

  // ==========================================================================
  // Read port monitor
  // ==========================================================================

  task automatic monitor_ports();
    for (int p = 0; p < PORTS; p++) begin
      if (rvalid[p]) begin
        if (port_expect[p].size() == 0 || port_expect[p][0].due != cyc) begin
          if (!(probe_on && p == PORTS - 1 && probe_due == cyc)) begin
            tb_fail($sformatf("port %0d read data without a grant the cycle before", p));
          end
        end else begin
          if (rdata[p] !== port_expect[p][0].data) begin
            tb_fail($sformatf(
                    "port %0d row data %h, expected %h", p, rdata[p], port_expect[p][0].data));
          end
          void'(port_expect[p].pop_front());
          reads_checked++;
        end
      end else if (port_expect[p].size() != 0 && port_expect[p][0].due == cyc) begin
        tb_fail($sformatf("port %0d read data missing the cycle after grant", p));
        void'(port_expect[p].pop_front());
      end
    end
  endtask

  // ==========================================================================
  // Readers
  // ==========================================================================

  function automatic bit reader_busy(int j);
    return astate[j] == A_READ && (hold[j] || reads_issued[j] < reads_target[j]);
  endfunction

  task automatic issue_read(int p);
    int j;
    int rows;
    int r;

    j    = p % CORES;
    rows = int'(model.rows(bound[j]));
    if (contend) r = 2 * $urandom_range(0, (rows - 1) / 2);
    else r = $urandom_range(0, rows - 1);
    req_drive[p] <= 1'b1;
    sel_drive[p] <= 1'(bound[j]);
    row_drive[p] <= ROW_IDX_W'(r);
    waited[p] = 0;
    rstate[p] = R_WAIT;
    reads_issued[j]++;
  endtask

  task automatic step_reader(int p);
    int    j;
    read_t entry;

    j = p % CORES;
    case (rstate[p])
      R_OFF: begin
        if (reader_busy(j)) begin
          gap[p]    = contend ? 0 : $urandom_range(0, 3);
          rstate[p] = R_GAP;
        end
      end
      R_GAP: begin
        if (!reader_busy(j)) rstate[p] = R_OFF;
        else if (gap[p] > 0) gap[p]--;
        else issue_read(p);
      end
      R_WAIT: begin
        if (gnt[p]) begin
          if (waited[p] > max_wait) max_wait = waited[p];
          entry.due  = cyc + 1;
          entry.data = model.row(bound[j], int'(row_drive[p]));
          port_expect[p].push_back(entry);
          if (reader_busy(j) && (contend || $urandom_range(0, 2) == 0)) begin
            issue_read(p);
          end else begin
            req_drive[p] <= 1'b0;
            gap[p]    = contend ? 0 : $urandom_range(0, 3);
            rstate[p] = R_GAP;
          end
        end else begin
          waited[p]++;
          if (waited[p] == GNT_LIMIT + 1) begin
            tb_fail($sformatf("port %0d not granted within %0d cycles", p, PORTS));
          end
        end
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Core slice agents
  // ==========================================================================

  function automatic bit agent_quiet(int j);
    return astate[j] == A_IDLE || astate[j] == A_STALE || (astate[j] == A_READ && hold[j]);
  endfunction

  task automatic drive_result(int j);
    plan_e                 choice;
    cause_e                cause;
    logic   [        63:0] sig;
    logic   [RETIRE_W-1:0] retired;
    logic   [ CYCLE_W-1:0] cycles;
    int                    dice;

    choice = plan[j];
    if (choice == PLAN_RANDOM) begin
      dice = $urandom_range(0, 99);
      if (dice < 70) choice = PLAN_PASS;
      else if (dice < 78) choice = PLAN_MISMATCH;
      else if (dice < 84) choice = PLAN_HANG;
      else if (dice < 90) choice = PLAN_ERRANT;
      else choice = PLAN_ABORT;
    end

    if (choice == PLAN_ABORT) begin
      delay[j]  = $urandom_range(0, 3);
      astate[j] = A_UNBIND;
      return;
    end

    sig = model.mem[bound[j]][2];
    case (choice)
      PLAN_PASS: cause = CAUSE_PASS;
      PLAN_MISMATCH: begin
        cause = CAUSE_PASS;
        sig   = sig ^ (64'd1 << $urandom_range(0, 63));
      end
      PLAN_HANG: begin
        cause = CAUSE_HANG;
        sig   = {$urandom, $urandom};
      end
      default: begin
        cause = CAUSE_ERRANT;
        sig   = {$urandom, $urandom};
      end
    endcase

    retired = RETIRE_W'($urandom);
    cycles  = CYCLE_W'($urandom);
    result_drive[j]  <= 1'b1;
    cause_drive[j]   <= cause;
    sig_drive[j]     <= sig;
    retired_drive[j] <= retired;
    cycles_drive[j]  <= cycles;
    model.classify(j, bound[j], cause, sig, retired, cycles);
    ack_wait[j] = 0;
    astate[j]   = A_ACK;
    note_event(cyc + 1);
  endtask

  task automatic step_agent(int j);
    bit took_ack = 0;

    case (astate[j])
      A_IDLE: begin
        if (stale[j] || (bind_enable[j] && want[j] && $urandom_range(0, 2) == 0)) begin
          bind_drive[j] <= 1'b1;
          astate[j] = A_BIND;
          note_event(cyc + 1);
        end
      end
      A_BIND: begin
        bind_drive[j] <= 1'b0;
        bound[j] = int'(active_seen[j]);
        bound_drive[j] <= active_seen[j];
        model.bind_core(j, bound[j]);
        if (stale[j]) begin
          astate[j] = A_STALE;
        end else if (!want[j]) begin
          delay[j]  = 0;
          astate[j] = A_UNBIND;
        end else begin
          astate[j] = A_HDR;
        end
      end
      A_HDR: begin
        if (hdr_seen[j] !== model.header(bound[j])) begin
          tb_fail($sformatf(
                  "slot %0d header %h, expected %h", j, hdr_seen[j], model.header(bound[j])));
        end
        reads_target[j] = $urandom_range(2, 20);
        reads_issued[j] = 0;
        astate[j]       = A_READ;
      end
      A_READ: begin
        if (!reader_busy(
                j
            ) && rstate[j] != R_WAIT && rstate[j+CORES] != R_WAIT && port_expect[j].size() == 0 &&
                port_expect[j+CORES].size() == 0) begin
          delay[j]  = $urandom_range(0, 4);
          astate[j] = A_RESULT;
        end
      end
      A_RESULT: begin
        if (delay[j] > 0) delay[j]--;
        else drive_result(j);
      end
      A_ACK: begin
        result_drive[j] <= 1'b0;
        ack_wait[j]++;
        if (ack[j]) begin
          if (ack_wait[j] == 1) tb_fail($sformatf("slot %0d ack in the result cycle", j));
          if (quar_run[j] !== model.quar[j]) begin
            tb_fail($sformatf(
                    "slot %0d quarantined %b at ack, expected %b", j, quar_run[j], model.quar[j]));
          end
          model.expect_ack[j] = cyc;
          took_ack = 1;
          note_event(cyc);
          delay[j]  = $urandom_range(0, 4);
          astate[j] = A_UNBIND;
        end else if (ack_wait[j] >= 3) begin
          tb_fail($sformatf("slot %0d result not acknowledged within two cycles", j));
          astate[j] = A_UNBIND;
        end
      end
      A_UNBIND: begin
        if (delay[j] > 0) begin
          delay[j]--;
        end else begin
          unbind_drive[j] <= 1'b1;
          model.unbind_core(j, bound[j]);
          note_event(cyc + 1);
          runs_done[j]++;
          delay[j]  = $urandom_range(0, 3);
          astate[j] = A_COOL;
        end
      end
      A_COOL: begin
        unbind_drive[j] <= 1'b0;
        if (delay[j] > 0) delay[j]--;
        else astate[j] = A_IDLE;
      end
      A_STALE: begin
        if (!stale[j]) begin
          delay[j]  = 0;
          astate[j] = A_UNBIND;
        end
      end
      default: ;
    endcase

    if (ack[j] && !took_ack) begin
      tb_fail($sformatf("slot %0d spurious result_ack", j));
    end
  endtask

  // ==========================================================================
  // Ring driver
  // ==========================================================================

  task automatic drive_ring();
    flit_t flit;

    flit = '{kind: FLIT_IDLE, data: '0};
    if (slot_phase) begin
      flit.kind  = FLIT_SLOT1;
      slot_phase = 0;
    end else if ((slot_requests > 0 || (auto_slots && $urandom_range(
            0, 15
        ) == 0)) && $urandom_range(
            0, 1
        ) == 0) begin
      flit.kind  = FLIT_SLOT0;
      slot_phase = 1;
      if (slot_requests > 0) slot_requests--;
    end else if (main_queue.size() != 0 && !(ring_gaps && $urandom_range(0, 7) == 0)) begin
      flit = main_queue.pop_front();
      model.on_flit(flit);
    end
    ring_drive <= flit;
    if (flit.kind != FLIT_IDLE) note_event(cyc + 1);
  endtask

  // ==========================================================================
  // Reset of the testbench side
  // ==========================================================================

  task automatic drive_idle();
    ring_drive   <= '{kind: FLIT_IDLE, data: '0};
    bind_drive   <= '0;
    unbind_drive <= '0;
    bound_drive  <= '0;
    result_drive <= '0;
    req_drive    <= '0;
    sel_drive    <= '0;
    for (int j = 0; j < CORES; j++) cause_drive[j] <= CAUSE_PASS;
    for (int p = 0; p < PORTS; p++) row_drive[p] <= '0;
    for (int j = 0; j < CORES; j++) astate[j] = A_IDLE;
    for (int p = 0; p < PORTS; p++) rstate[p] = R_OFF;
    slot_phase = 0;
    sig_seen   = 0;
  endtask

  // ==========================================================================
  // Quiet check
  // ==========================================================================

  task automatic quiet_compare();
    for (int j = 0; j < CORES; j++) begin
      if (want[j] !== model.want(j)) begin
        tb_fail($sformatf("%s: want[%0d] is %b, expected %b", quiet_where, j, want[j], model.want(j)
                ));
      end
      if (active_seen[j] !== 1'(model.active)) begin
        tb_fail($sformatf(
                "%s: active_buf is %b, expected %0d", quiet_where, active_seen[j], model.active));
      end
    end
    if (stat_link.standby_free !== model.standby_free()) begin
      tb_fail($sformatf(
              "%s: standby_free is %b, expected %b",
              quiet_where,
              stat_link.standby_free,
              model.standby_free()
              ));
    end
    if (stat_link.idle !== model.idle()) begin
      tb_fail($sformatf("%s: idle is %b, expected %b", quiet_where, stat_link.idle, model.idle()));
    end
    if (stat_link.quarantined !== model.quarantined() || quar_run !== model.quarantined()) begin
      tb_fail($sformatf(
              "%s: quarantined is %b/%b, expected %b",
              quiet_where,
              stat_link.quarantined,
              quar_run,
              model.quarantined()
              ));
    end
  endtask

  function automatic bit all_quiet();
    for (int j = 0; j < CORES; j++) if (!agent_quiet(j)) return 0;
    return main_queue.size() == 0 && !slot_phase && (cyc - last_event >= QUIET);
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================

  always @(posedge clk) begin
    cyc++;
    reset_prev = reset_now;
    reset_now  = !dut_rst_n;

    if (quiet_req && !reset_now && all_quiet()) begin
      quiet_compare();
      quiet_req  = 0;
      quiet_done = 1;
    end

    // Flops hold their initial state until the first clock edge
    if (cyc > 1) begin
      monitor_ring();
      monitor_ports();
    end

    // Nothing is accepted in reset. Registered outputs settle after the
    // first reset cycle, and reads granted before it are dropped there.
    if (reset_now && cyc > 1) begin
      if (gnt != '0) tb_fail("read grant during reset");
      if (reset_prev && rvalid != '0) tb_fail("read data during reset");
      if (reset_prev && want != '0) tb_fail("want during reset");
      if (reset_prev && ack != '0) tb_fail("result_ack during reset");
      for (int p = 0; p < PORTS; p++) port_expect[p].delete();
    end

    // Probe request held across a manager reset
    if (probe_on) begin
      if (gnt[PORTS-1] && !probe_granted) begin
        if (reset_now) tb_fail("probe granted in reset");
        probe_granted = 1;
        probe_due     = cyc + 1;
        req_drive[PORTS-1] <= 1'b0;
      end else if (probe_granted && cyc == probe_due) begin
        if (!rvalid[PORTS-1]) tb_fail("probe read data missing");
        probe_on = 0;
      end else if (!probe_granted && !reset_now && probe_sent) begin
        waited[PORTS-1]++;
        if (waited[PORTS-1] > GNT_LIMIT + 1) begin
          tb_fail("probe not granted after reset");
          probe_on = 0;
        end
      end
    end

    // A reset waits until a verdict in a slot pair has left the ring stop,
    // which is a cycle after SLOT1 went in
    next_reset = 0;
    if (!slot_phase && !sig_seen && (sys_reset_req > 0 || mgr_reset_req > 0)) begin
      next_reset = 1;
      if (sys_reset_req > 0) begin
        sys_rst_n <= 1'b0;
        sys_reset_req--;
        model.sys_reset();
      end else begin
        sys_rst_n <= 1'b1;
      end
      if (mgr_reset_req > 0) begin
        mgr_rst_n <= 1'b0;
        mgr_reset_req--;
        model.mgr_reset();
      end else begin
        mgr_rst_n <= 1'b1;
      end
      if (!reset_running) main_queue.delete();
      reset_running = 1;
    end else begin
      sys_rst_n <= 1'b1;
      mgr_rst_n <= 1'b1;
      reset_running = 0;
    end

    if (next_reset) begin
      drive_idle();
      if (probe_on && !probe_granted) begin
        req_drive[PORTS-1] <= 1'b1;
        sel_drive[PORTS-1] <= 1'b1;
        row_drive[PORTS-1] <= ROW_IDX_W'(3);
        waited[PORTS-1] = 0;
        probe_sent = 1;
      end
    end else begin
      for (int j = 0; j < CORES; j++) step_agent(j);
      for (int p = 0; p < PORTS; p++) begin
        if (!(probe_on && p == PORTS - 1)) step_reader(p);
      end
      drive_ring();
    end
    drive_claims();

    if (cyc > TIMEOUT) begin
      tb_fail("timeout");
      finish_test();
    end
  end

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic push_flit(flit_type_e kind, logic [63:0] data);
    main_queue.push_back('{kind: kind, data: data});
  endtask

  task automatic send_cmd(cmd_op_e op, int core = 0, int epoch = 0);
    cmd_t cmd;
    cmd       = '0;
    cmd.op    = op;
    cmd.core  = CORE_ID_W'(core);
    cmd.epoch = EPOCH_W'(epoch);
    push_flit(FLIT_CMD, 64'(cmd));
    wait_drained();
  endtask

  task automatic wait_drained();
    while (main_queue.size() != 0) @(posedge clk);
    wait_cycles(3);
  endtask

  task automatic stream(snippet_image img, bit good = 1);
    img_start_t start;
    logic [63:0] need_mask;

    start = '0;
    start.snippet = img.snippet;
    start.epoch = img.epoch;
    start.length = IMG_LEN_W'(img.length);
    need_mask = '0;
    need_mask[CORES*CLUSTER_ID+:CORES] = img.need;
    need_mask = need_mask | ({$urandom, $urandom} & ~(64'hF << (CORES * CLUSTER_ID)));
    push_flit(FLIT_IMG_START, 64'(start));
    push_flit(FLIT_IMG_NEED, need_mask);
    foreach (img.words[i]) push_flit(FLIT_IMG_DATA, img.words[i]);
    push_flit(FLIT_IMG_END, {63'd0, good});
  endtask

  task automatic wait_standby_free(string where);
    longint start = cyc;
    while (!(model.standby_free() && stat_link.standby_free)) begin
      @(posedge clk);
      if (cyc - start > 20000) begin
        tb_fail($sformatf("%s: standby buffer never freed", where));
        return;
      end
    end
  endtask

  task automatic load(snippet_image img, bit good = 1);
    wait_standby_free($sformatf("snippet %0d", img.snippet));
    stream(img, good);
    wait_drained();
  endtask

  task automatic rotate();
    send_cmd(CMD_ROTATE);
  endtask

  task automatic quiet_check(string where);
    bit saved[CORES];
    longint start = cyc;

    saved       = bind_enable;
    bind_enable = '{default: 0};
    quiet_where = where;
    quiet_done  = 0;
    quiet_req   = 1;
    while (!quiet_done) begin
      @(posedge clk);
      if (cyc - start > 20000) begin
        tb_fail($sformatf("%s: never quiet", where));
        quiet_req = 0;
        break;
      end
    end
    bind_enable = saved;
  endtask

  task automatic wait_agents_idle(string where);
    longint start = cyc;
    bit busy = 1;
    while (busy) begin
      @(posedge clk);
      busy = 0;
      for (int j = 0; j < CORES; j++) if (astate[j] != A_IDLE) busy = 1;
      if (cyc - start > 20000) begin
        tb_fail($sformatf("%s: agents never idle", where));
        return;
      end
    end
  endtask

  task automatic wait_verdict(int j, string where);
    longint start = cyc;
    while (model.last_class[j] < 0) begin
      @(posedge clk);
      if (cyc - start > 20000) begin
        tb_fail($sformatf("%s: no verdict from slot %0d", where, j));
        return;
      end
    end
  endtask

  task automatic drain_verdicts(string where);
    longint start = cyc;
    while (model.verdicts_queued() || sig_seen) begin
      if (slot_requests == 0) slot_requests = 1;
      @(posedge clk);
      if (cyc - start > 20000) begin
        tb_fail($sformatf("%s: verdicts never left", where));
        return;
      end
    end
  endtask

  function automatic snippet_image make_image(int snippet, int epoch, int length = 0,
                                              logic [CORES-1:0] need = '1);
    snippet_image img;
    if (length == 0) length = 16 * $urandom_range(2, 64);
    img = new(8'(snippet), 4'(epoch), length, need);
    return img;
  endfunction

  task automatic run_once(int j, plan_e p, class_e expect_class, string where);
    model.last_class[j] = -1;
    plan[j]             = p;
    bind_enable[j]      = 1;
    wait_verdict(j, where);
    bind_enable[j] = 0;
    wait_agents_idle(where);
    if (model.last_class[j] != int'(expect_class)) begin
      tb_fail($sformatf("%s: class %0d, expected %0d", where, model.last_class[j], expect_class));
    end
  endtask

  task automatic finish_test();
    errors += model.errors;
    if (errors == 0) begin
      $display("cluster %0d, cycles %0d, rows checked %0d, longest grant wait %0d", CLUSTER_ID,
               cyc, reads_checked, max_wait);
      $display("verdicts %0d: PASS %0d, FIRST %0d, TRANSIENT %0d, PERMANENT %0d",
               model.verdicts_sent, model.class_seen[CLASS_PASS], model.class_seen[CLASS_FIRST],
               model.class_seen[CLASS_TRANSIENT], model.class_seen[CLASS_PERMANENT]);
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $display("FAIL %s (%0d errors)", NAME, errors);
      $fatal(1, "FAIL %s", NAME);
    end
  endtask

  `include "cist_cluster_tb_quar.svh"

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    snippet_image img;
    int           tag;
    int           snippet;
    int           runs;

    model         = new(CLUSTER_ID);
    errors        = 0;
    cyc           = 0;
    last_event    = 0;
    reset_now     = 1;
    reset_prev    = 1;
    sys_rst_n     = 1'b0;
    mgr_rst_n     = 1'b0;
    sys_reset_req = 4;
    mgr_reset_req = 0;
    auto_slots    = 1;
    ring_gaps     = 1;
    contend       = 0;
    max_wait      = 0;
    reads_checked = 0;
    slot_requests = 0;
    in_prev       = '{kind: FLIT_IDLE, data: '0};
    for (int j = 0; j < CORES; j++) begin
      plan[j]        = PLAN_PASS;
      bind_enable[j] = 0;
      hold[j]        = 0;
      stale[j]       = 0;
      runs_done[j]   = 0;
    end
    wait_cycles(8);

    quiet_check("after reset");

    // ------------------------------------------------------------------------
    // First window, all four cores pass
    // ------------------------------------------------------------------------

    tag = 1;
    send_cmd(CMD_EPOCH_OPEN, 0, tag);
    img = make_image(10, tag, 1024, 4'b1111);
    load(img);
    quiet_check("image ready");
    rotate();
    quiet_check("first window");
    for (int j = 0; j < CORES; j++) begin
      plan[j]        = PLAN_PASS;
      bind_enable[j] = 1;
    end
    wait_cycles(400);
    wait_agents_idle("first window runs");
    drain_verdicts("first window");
    quiet_check("first window given");
    for (int j = 0; j < CORES; j++) begin
      if (runs_done[j] == 0) tb_fail($sformatf("slot %0d never ran in the first window", j));
    end

    // ------------------------------------------------------------------------
    // Rotate with three cores bound, retiring buffer held until they unbind
    // ------------------------------------------------------------------------

    img = make_image(11, tag, 4096, 4'b1111);
    load(img);
    rotate();
    for (int j = 0; j < 3; j++) begin
      hold[j]        = 1;
      bind_enable[j] = 1;
    end
    while (!(astate[0] == A_READ && astate[1] == A_READ && astate[2] == A_READ)) @(posedge clk);
    for (int j = 0; j < 3; j++) bind_enable[j] = 0;

    img = make_image(12, tag, 16 * $urandom_range(2, 256), 4'b1111);
    load(img);
    rotate();
    quiet_check("rotated with three bound");
    if (stat_link.standby_free) tb_fail("retiring buffer reported free");
    bind_enable[3] = 1;
    plan[3]        = PLAN_PASS;
    wait_cycles(300);
    for (int j = 0; j < 3; j++) begin
      hold[j] = 0;
      while (astate[j] != A_IDLE) @(posedge clk);
      quiet_check($sformatf("slot %0d released", j));
      if ((j < 2) == stat_link.standby_free) begin
        tb_fail($sformatf("standby_free %b after %0d releases", stat_link.standby_free, j + 1));
      end
    end
    drain_verdicts("retiring");
    quiet_check("retired");
    img = make_image(13, tag, 48, 4'b1111);
    load(img);
    rotate();

    // ------------------------------------------------------------------------
    // Full contention on one bank
    // ------------------------------------------------------------------------

    contend = 1;
    for (int j = 0; j < CORES; j++) begin
      hold[j]        = 1;
      bind_enable[j] = 1;
    end
    wait_cycles(600);
    for (int j = 0; j < CORES; j++) begin
      bind_enable[j] = 0;
      hold[j]        = 0;
    end
    wait_agents_idle("contention");
    contend = 0;
    if (max_wait != GNT_LIMIT) begin
      tb_fail($sformatf("longest wait under contention %0d, expected %0d", max_wait, GNT_LIMIT));
    end
    drain_verdicts("contention");

    // ------------------------------------------------------------------------
    // Classification and quarantine of slot 0
    // ------------------------------------------------------------------------

    for (int j = 1; j < CORES; j++) plan[j] = PLAN_PASS;
    load(make_image(20, tag, 0, 4'b0001));
    rotate();
    run_once(0, PLAN_MISMATCH, CLASS_FIRST, "first failure");
    load(make_image(21, tag, 0, 4'b0001));
    rotate();
    run_once(0, PLAN_PASS, CLASS_PASS, "pass of another snippet");
    load(make_image(20, tag, 0, 4'b0001));
    rotate();
    run_once(0, PLAN_PASS, CLASS_TRANSIENT, "transient");

    // Passed snippets are not run again in the epoch, so the failures take new ones
    load(make_image(24, tag, 0, 4'b0001));
    rotate();
    run_once(0, PLAN_HANG, CLASS_FIRST, "hang");
    load(make_image(25, tag, 0, 4'b0001));
    rotate();
    run_once(0, PLAN_ERRANT, CLASS_PERMANENT, "permanent");
    drain_verdicts("permanent");
    quiet_check("quarantined by verdict");
    load(make_image(22, tag, 0, 4'b1111));
    rotate();
    quiet_check("quarantined core not wanted");
    if (want[0]) tb_fail("quarantined slot 0 wanted");

    send_cmd(CMD_QUAR_CLR, CLUSTER_ID * CORES);
    quiet_check("quarantine cleared");
    run_once(0, PLAN_MISMATCH, CLASS_FIRST, "failure after clear");
    send_cmd(CMD_SUSPECT_CLR, CLUSTER_ID * CORES);
    load(make_image(23, tag, 0, 4'b0001));
    rotate();
    run_once(0, PLAN_HANG, CLASS_FIRST, "failure after suspect clear");

    send_cmd(CMD_QUAR_SET, CLUSTER_ID * CORES + 1);
    send_cmd(CMD_QUAR_SET, ((CLUSTER_ID + 1) % 16) * CORES + 2);
    quiet_check("software quarantine");
    if (!stat_link.quarantined[1] || stat_link.quarantined[2]) begin
      tb_fail("QUAR_SET applied to the wrong core");
    end
    send_cmd(CMD_QUAR_CLR, CLUSTER_ID * CORES + 1);
    drain_verdicts("classification");
    quiet_check("classification done");

    // ------------------------------------------------------------------------
    // A queued verdict blocks the next window until it leaves
    // ------------------------------------------------------------------------

    auto_slots = 0;
    load(make_image(30, tag, 0, 4'b0110));
    rotate();
    runs           = runs_done[1];
    plan[1]        = PLAN_PASS;
    bind_enable[1] = 1;
    while (runs_done[1] == runs) @(posedge clk);
    bind_enable[1] = 0;
    wait_agents_idle("queued verdict");
    quiet_check("verdict queued");
    if (stat_link.idle) tb_fail("idle with a verdict queued");
    load(make_image(31, tag, 0, 4'b1110));
    rotate();
    quiet_check("verdict queued over a rotate");
    if (want[1]) tb_fail("slot 1 wanted with its verdict queued");
    if (!want[2] || want[0]) tb_fail("want does not follow the need mask");
    slot_requests = 1;
    wait_cycles(20);
    quiet_check("verdict sent");
    if (!want[1]) tb_fail("slot 1 not wanted after its verdict left");
    auto_slots = 1;

    // ------------------------------------------------------------------------
    // A pass drops the need bit of an image of the same snippet and epoch
    // ------------------------------------------------------------------------

    // Slot 0 is still running snippet 23 when the next image of 23 becomes
    // active, and its TRANSIENT verdict drops its need bit there
    load(make_image(23, tag, 0, 4'b0001));
    rotate();
    model.last_class[0] = -1;
    plan[0]             = PLAN_PASS;
    hold[0]             = 1;
    bind_enable[0]      = 1;
    while (astate[0] != A_READ) @(posedge clk);
    bind_enable[0] = 0;
    load(make_image(23, tag, 0, 4'b0001));
    rotate();
    quiet_check("same snippet rotated in during a run");
    if (!want[0]) tb_fail("slot 0 not wanted before its pass");
    hold[0] = 0;
    wait_verdict(0, "pass during the next window");
    wait_agents_idle("pass during the next window");
    if (model.last_class[0] != int'(CLASS_TRANSIENT)) begin
      tb_fail($sformatf(
              "pass during the next window: class %0d, expected %0d",
              model.last_class[0],
              CLASS_TRANSIENT
              ));
    end
    quiet_check("need dropped by a pass on the other buffer");
    if (want[0]) tb_fail("slot 0 wanted for a snippet it has just passed");

    // Slot 2 passes snippet 71 before the need flit of the next image of 71
    load(make_image(71, tag, 0, 4'b0100));
    rotate();
    run_once(2, PLAN_PASS, CLASS_PASS, "pass before a need flit");
    load(make_image(71, tag, 0, 4'b0100));
    rotate();
    quiet_check("need flit after the pass");
    if (want[2]) tb_fail("slot 2 wanted although it passed before the need flit");

    // A failure keeps the need bit
    load(make_image(72, tag, 0, 4'b1000));
    rotate();
    run_once(3, PLAN_MISMATCH, CLASS_FIRST, "failure before a need flit");
    load(make_image(72, tag, 0, 4'b1000));
    rotate();
    quiet_check("need flit after a failure");
    if (!want[3]) tb_fail("slot 3 not wanted for the retry of its failure");
    run_once(3, PLAN_PASS, CLASS_TRANSIENT, "retry after a kept need bit");

    // An epoch open forgets the passes, here with the tag unchanged as after a wrap
    send_cmd(CMD_EPOCH_OPEN, 0, tag);
    load(make_image(71, tag, 0, 4'b0100));
    rotate();
    quiet_check("need flit after an epoch open");
    if (!want[2]) tb_fail("slot 2 not wanted after an epoch open");
    if (model.needs_dropped < 2) begin
      tb_fail($sformatf("%0d need bits dropped by passes, expected at least 2", model.needs_dropped
              ));
    end

    // ------------------------------------------------------------------------
    // Epoch tags, epoch close and a bad image
    // ------------------------------------------------------------------------

    load(make_image(40, tag + 1, 0, 4'b1111));
    rotate();
    quiet_check("image of another epoch");
    send_cmd(CMD_EPOCH_OPEN, 0, tag + 1);
    quiet_check("epoch reopened with the image tag");
    send_cmd(CMD_EPOCH_CLOSE);
    quiet_check("epoch closed");
    tag = tag + 1;
    send_cmd(CMD_EPOCH_OPEN, 0, tag);
    load(make_image(41, tag, 0, 4'b1111), 0);
    quiet_check("bad image");
    rotate();
    quiet_check("rotate without a ready buffer");

    // ------------------------------------------------------------------------
    // An image left active at a close is not run when the tag comes round
    // ------------------------------------------------------------------------

    // Slot 0 is still bound when the close comes and slot 1 never ran
    load(make_image(45, tag, 0, 4'b0011));
    rotate();
    quiet_check("image active before the close");
    if (want != 4'b0011) tb_fail($sformatf("want %b before the close, expected 0011", want));
    model.last_class[0] = -1;
    plan[0]             = PLAN_PASS;
    hold[0]             = 1;
    bind_enable[0]      = 1;
    while (astate[0] != A_READ) @(posedge clk);
    bind_enable[0] = 0;
    send_cmd(CMD_EPOCH_CLOSE);
    quiet_check("closed with slot 0 bound");
    if (stat_link.idle) tb_fail("idle after the close with slot 0 bound");
    hold[0] = 0;
    wait_verdict(0, "run over the close");
    wait_agents_idle("run over the close");
    drain_verdicts("run over the close");
    quiet_check("run over the close ended");
    if (!stat_link.idle) tb_fail("not idle after the last run of the closed epoch");

    // Fifteen empty epochs, then the tag of the closed epoch again
    for (int e = 0; e < 16; e++) begin
      tag = (tag + 1) % 16;
      send_cmd(CMD_EPOCH_OPEN, 0, tag);
      if (e < 15) send_cmd(CMD_EPOCH_CLOSE);
    end
    quiet_check("tag come round");
    if (want != '0) tb_fail($sformatf("want %b on an image of an earlier epoch", want));
    runs           = runs_done[1];
    plan[1]        = PLAN_PASS;
    bind_enable[1] = 1;
    wait_cycles(300);
    bind_enable[1] = 0;
    wait_agents_idle("tag come round");
    if (runs_done[1] != runs) tb_fail("slot 1 ran an image of an earlier epoch");

    load(make_image(46, tag, 0, 4'b0010));
    rotate();
    run_once(1, PLAN_PASS, CLASS_PASS, "first image after the tag came round");
    drain_verdicts("first image after the tag came round");

    // ------------------------------------------------------------------------
    // Manager reset in mid-traffic
    // ------------------------------------------------------------------------

    load(make_image(50, tag, 0, 4'b1111));
    rotate();
    send_cmd(CMD_QUAR_SET, CLUSTER_ID * CORES + 3);
    plan[0] = PLAN_PASS;
    plan[1] = PLAN_PASS;
    plan[2] = PLAN_MISMATCH;
    run_once(2, PLAN_MISMATCH, CLASS_FIRST, "suspect before reset");
    for (int j = 0; j < 2; j++) bind_enable[j] = 1;
    stream(make_image(51, tag, 4096, 4'b1111));
    wait_cycles(150);
    probe_on      = 1;
    probe_granted = 0;
    probe_sent    = 0;
    mgr_reset_req = 3;
    while (!reset_now) @(posedge clk);
    bind_enable   = '{default: 0};
    auto_slots    = 0;
    ring_gaps     = 0;
    slot_requests = 0;
    stream(make_image(52, tag, 0, 4'b1111));
    while (reset_now) @(posedge clk);
    wait_drained();
    auto_slots = 1;
    ring_gaps  = 1;
    while (probe_on) @(posedge clk);
    quiet_check("after manager reset");

    // A grant that lands after the reset binds slot 1 to the free active slot
    stale[1] = 1;
    while (astate[1] != A_STALE) @(posedge clk);
    send_cmd(CMD_EPOCH_OPEN, 0, tag);
    rotate();
    quiet_check("window after manager reset");
    if (stat_link.standby_free) tb_fail("standby reported free while bound");
    stale[1] = 0;
    while (astate[1] != A_IDLE) @(posedge clk);
    quiet_check("stale binding released");
    run_once(2, PLAN_HANG, CLASS_PERMANENT, "suspect kept over manager reset");
    drain_verdicts("manager reset");
    quiet_check("quarantine kept");

    // ------------------------------------------------------------------------
    // Random windows
    // ------------------------------------------------------------------------

    send_cmd(CMD_QUAR_CLR, CLUSTER_ID * CORES + 2);
    send_cmd(CMD_QUAR_CLR, CLUSTER_ID * CORES + 3);
    for (int j = 0; j < CORES; j++) begin
      plan[j]        = PLAN_RANDOM;
      bind_enable[j] = 1;
    end
    for (int w = 0; w < WINDOWS; w++) begin
      snippet = 60 + $urandom_range(0, 2);
      case ($urandom_range(
          0, 9
      ))
        0: load(make_image(snippet, tag, 0, 4'($urandom)), 0);
        1: load(make_image(snippet, tag - 1, 0, 4'($urandom)));
        2: begin
          send_cmd(CMD_EPOCH_CLOSE);
          tag = (tag + 1) % 16;
          send_cmd(CMD_EPOCH_OPEN, 0, tag);
          load(make_image(snippet, tag, 0, 4'($urandom)));
        end
        3: load(make_image(snippet, tag, 16 * $urandom_range(2, 256), 4'($urandom)));
        default: load(make_image(snippet, tag, 0, 4'($urandom)));
      endcase
      wait_cycles($urandom_range(0, 200));
      rotate();
      wait_cycles($urandom_range(100, 600));
      if (w % 4 == 3) begin
        quiet_check($sformatf("random window %0d", w));
        for (int j = 0; j < CORES; j++) begin
          if (model.quar[j]) send_cmd(CMD_QUAR_CLR, CLUSTER_ID * CORES + j);
        end
      end
    end

    // ------------------------------------------------------------------------
    // System reset clears quarantine
    // ------------------------------------------------------------------------

    bind_enable = '{default: 0};
    wait_agents_idle("end of random windows");
    drain_verdicts("end of random windows");
    quiet_check("end of random windows");
    quar_clear_in_claims(tag);
    for (int j = 1; j < CORES; j++) bind_enable[j] = 1;
    send_cmd(CMD_QUAR_SET, CLUSTER_ID * CORES);
    quiet_check("before system reset");
    if (!stat_link.quarantined[0]) tb_fail("QUAR_SET not applied");
    send_cmd(CMD_EPOCH_CLOSE);
    tag = (tag + 1) % 16;
    send_cmd(CMD_EPOCH_OPEN, 0, tag);
    load(make_image(80, tag, 0, 4'b1111));
    rotate();
    wait_standby_free("before system reset");
    stream(make_image(81, tag, 4096, 4'b1111));
    wait_cycles(100);
    probe_on      = 1;
    probe_granted = 0;
    probe_sent    = 0;
    sys_reset_req = 3;
    while (!reset_now) @(posedge clk);
    bind_enable   = '{default: 0};
    auto_slots    = 0;
    ring_gaps     = 0;
    slot_requests = 0;
    stream(make_image(90, 0, 0, 4'b1111));
    while (reset_now) @(posedge clk);
    wait_drained();
    while (probe_on) @(posedge clk);
    quiet_check("after system reset");
    if (stat_link.quarantined != '0) tb_fail("quarantine survived a system reset");

    for (int c = 0; c < 4; c++) begin
      if (model.class_seen[c] == 0) tb_fail($sformatf("class %0d never seen", c));
    end
    finish_test();
  end

endmodule
