// ============================================================================
// t_rotate_bind.sv : grant on the cycle a rotate reaches the cluster
// ============================================================================

// ============================================================================
// Probes
// ============================================================================

package t_rotate_bind_pkg;
  logic            rotate_launch;
  longint unsigned launches     [$];
  longint unsigned rotations    [$];
  longint unsigned binds        [$];
  int unsigned     rotate_binds;
endpackage

// Rotate command taken by the ring head. The flag is read at the falling edge
// before the rising edge that takes the command.
module t_rotate_bind_head_probe
  import cist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid,
    input logic cmd_ready,
    input cmd_t cmd
);

  always_comb t_rotate_bind_pkg::rotate_launch = rst_ni && cmd_valid && cmd_ready &&
                                                 (cmd.op == CMD_ROTATE);

  always @(posedge clk_i)
    if (t_rotate_bind_pkg::rotate_launch) t_rotate_bind_pkg::launches.push_back(cist_tb_pkg::cycle);

endmodule

bind cist_ring_head t_rotate_bind_head_probe u_rotate_bind (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cmd_valid(ctl.cmd_valid),
    .cmd_ready(ctl.cmd_ready),
    .cmd      (ctl.cmd)
);

// Rotations and binds in the cluster, with the events of c_rotate_bind
module t_rotate_bind_sched_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic rotate,
    input logic bind_any
);

  always @(posedge clk_i) begin
    if (rst_ni && rotate) t_rotate_bind_pkg::rotations.push_back(cist_tb_pkg::cycle);
    if (rst_ni && bind_any) t_rotate_bind_pkg::binds.push_back(cist_tb_pkg::cycle);
    if (rst_ni && rotate && bind_any) t_rotate_bind_pkg::rotate_binds++;
  end

endmodule

bind cist_cluster_sched t_rotate_bind_sched_probe u_rotate_bind (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .rotate  (rotate),
    .bind_any(bind_any)
);

// ============================================================================
// Test
// ============================================================================

module t_rotate_bind #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;
  import t_rotate_bind_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;

  // A long run with a template, then a shorter one with another template
  localparam int unsigned OLD = 4;
  localparam int unsigned NEW = 2;

  // Core 0 passes its racing run, core 1 fails it once on a stuck write-back bit
  localparam int unsigned PASSER = 0;
  localparam int unsigned FAILER = 1;

  localparam int unsigned WINDOW = 1500;
  localparam longint unsigned NEVER = 64'd1_000_000_000;
  localparam int unsigned STEP_TIMEOUT = 20_000;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string lib_path;

  // --------------------------------------------------------------------------
  // Claim phases and library reads, seen at the ports
  // --------------------------------------------------------------------------
  longint unsigned                 grant_at  [NUM_CORES];
  longint unsigned                 end_at    [NUM_CORES];
  longint unsigned                 ar_at     [        $];
  logic            [NUM_CORES-1:0] gnt_q;
  logic            [NUM_CORES-1:0] req_q;
  longint unsigned                 edge_cycle;

  always @(posedge tb.clk) begin
    edge_cycle = cycle;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (tb.disp_claim_gnt[c] && !gnt_q[c]) grant_at[c] = cycle;
      if (req_q[c] && !tb.disp_claim_req[c]) end_at[c] = cycle;
    end
    if (tb.lib_ar_valid && tb.lib_ar_ready) ar_at.push_back(cycle);
    gnt_q <= tb.disp_claim_gnt;
    req_q <= tb.disp_claim_req;
  end

  function automatic longint unsigned first_ar_after(longint unsigned start);
    foreach (ar_at[i]) if (ar_at[i] > start) return ar_at[i];
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Grant timed from the rotate command
  // --------------------------------------------------------------------------
  // The command is seen half a cycle before the head takes it. The racers'
  // grant is driven so that the block first samples it at the rotation plus
  // the offset, with the head-to-cluster latency measured on the first
  // rotation of the epoch.
  bit              armed;
  int              arm_offset;
  longint unsigned arm_latency;
  longint unsigned armed_launch;

  always @(negedge tb.clk) begin
    if (armed && rotate_launch) begin
      armed_launch = edge_cycle + 1;
      tb.disp.grant_from[PASSER] = armed_launch + arm_latency + longint'(arm_offset) - 1;
      tb.disp.grant_from[FAILER] = tb.disp.grant_from[PASSER];
      armed = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Verdicts as the core models report them
  // --------------------------------------------------------------------------
  function automatic bit run_of(int unsigned core, int unsigned from, output run_record_t run);
    for (int unsigned i = from; i < sb.runs.size(); i++) begin
      if (sb.runs[i].core == core) begin
        run = sb.runs[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_rotation(int unsigned count, longint unsigned timeout);
    longint unsigned limit = cycle + timeout;
    while (rotations.size() < count && cycle < limit) tb.settle(1);
    tb_check(rotations.size() >= count, $sformatf("rotation %0d not seen in %0d cycles", count,
                                                  timeout));
  endtask

  // --------------------------------------------------------------------------
  // One sweep point: the racers' grant at the rotation plus an offset
  // --------------------------------------------------------------------------
  task automatic race(int offset);
    int unsigned     first_run = sb.runs.size();
    int unsigned     rotations_before = rotations.size();
    int unsigned     hits_before = rotate_binds;
    int unsigned     expected = offset <= 0 ? OLD : NEW;
    int unsigned     other = offset <= 0 ? NEW : OLD;
    longint unsigned opened;
    longint unsigned first_launch;
    longint unsigned first_rotation;
    longint unsigned rotation;
    longint unsigned released;
    longint unsigned refill;
    longint unsigned limit;
    cist_tb_core_cfg failer = core_cfg(FAILER);
    longint unsigned target;
    run_record_t     passed;
    run_record_t     failed;
    int unsigned     rows[2];
    logic            [31:0] low;
    logic            [31:0] high;

    $display("@%0d grant at the rotation %s%0d", cycle, offset < 0 ? "-" : "+",
             offset < 0 ? -offset : offset);
    for (int unsigned c = 0; c < NUM_CORES; c++) tb.disp.grant_from[c] = NEVER;
    failer.fault.kind      = FAULT_STUCK;
    failer.fault.bit_index = 0;
    failer.fault.bit_value = 1'b1;
    failer.fault.runs_left = 1;

    // First window of the epoch, rotated in without the timer
    tb.program_rotation('{OLD, NEW});
    opened = cycle;
    tb.open_epoch();
    wait_rotation(rotations_before + 1, STEP_TIMEOUT);
    first_rotation = rotations[$];
    first_launch   = launches[$];
    arm_latency    = first_rotation - first_launch;
    tb_check(first_launch > opened && arm_latency >= 2, $sformatf(
             "first rotate taken by the head at %0d and seen by the cluster at %0d",
             first_launch,
             first_rotation
             ));

    // Both racers ask for their run of the old window and wait for the grant
    limit = cycle + WINDOW / 2;
    while (!(tb.disp_claim_req[PASSER] && tb.disp_claim_req[FAILER]) && cycle < limit) tb.settle(1);
    tb_check(tb.disp_claim_req[PASSER] && tb.disp_claim_req[FAILER] &&
             rotations.size() == rotations_before + 1, $sformatf(
             "racers' requests %b before the second rotation", tb.disp_claim_req));
    arm_offset = offset;
    armed      = 1'b1;

    // Grant on the rotation plus the offset
    wait_rotation(rotations_before + 2, 2 * WINDOW + STEP_TIMEOUT);
    rotation = rotations[$];
    target   = rotation + longint'(offset);
    limit    = cycle + 10;
    while ((grant_at[PASSER] < target || grant_at[FAILER] < target) && cycle < limit) tb.settle(1);
    tb.disp.grant_from[PASSER] = NEVER;
    tb.disp.grant_from[FAILER] = NEVER;
    tb_check(!armed && armed_launch + arm_latency == rotation, $sformatf(
             "rotate taken at %0d, expected at the cluster %0d cycles later, seen at %0d",
             armed_launch,
             arm_latency,
             rotation
             ));
    tb_check(grant_at[PASSER] == target && grant_at[FAILER] == target, $sformatf(
             "grants first sampled at %0d and %0d, rotation at %0d, offset %0d",
             grant_at[PASSER],
             grant_at[FAILER],
             rotation,
             offset
             ));
    tb_check(binds.size() > 0 && binds[$] == target, $sformatf(
             "last bind at %0d, rotation at %0d, offset %0d",
             binds.size() > 0 ? binds[$] : 0,
             rotation,
             offset
             ));
    tb_check(rotate_binds - hits_before == (offset == 0 ? 1 : 0), $sformatf(
             "%0d binds in a rotate cycle at offset %0d", rotate_binds - hits_before, offset));

    // Both runs end, on the buffer bound at the grant
    limit = cycle + STEP_TIMEOUT;
    while (!(run_of(PASSER, first_run, passed) && run_of(FAILER, first_run, failed)) &&
           cycle < limit)
      tb.settle(10);
    tb_check(run_of(PASSER, first_run, passed) && passed.snippet == expected &&
             passed.cause == CAUSE_PASS &&
             passed.signature == snippet_library.find(expected).golden, $sformatf(
             "core %0d: snippet %0d cause %0d signature %h, expected a pass of snippet %0d",
             PASSER,
             passed.snippet,
             passed.cause,
             passed.signature,
             expected
             ));
    tb_check(run_of(FAILER, first_run, failed) && failed.snippet == expected &&
             failed.cause == CAUSE_MISMATCH, $sformatf(
             "core %0d: snippet %0d cause %0d, expected a mismatch on snippet %0d",
             FAILER,
             failed.snippet,
             failed.cause,
             expected
             ));
    tb_check(sb.runs.size() == first_run + 2, $sformatf(
             "%0d runs reported, expected the two racers only", sb.runs.size() - first_run));

    // A racer bound to the old buffer keeps it from the ring until it is released
    tb.settle(300);
    released = end_at[PASSER] > end_at[FAILER] ? end_at[PASSER] : end_at[FAILER];
    refill   = first_ar_after(rotation);
    $display("@%0d rotation %0d, racers released at %0d and %0d, next library read at %0d",
             cycle, rotation, end_at[PASSER], end_at[FAILER], refill);
    if (offset <= 0)
      tb_check(end_at[PASSER] > rotation && end_at[FAILER] > rotation && refill > released,
               $sformatf(
               "old buffer read again at %0d, racers released at %0d and %0d",
               refill,
               end_at[PASSER],
               end_at[FAILER]
               ));

    // Each racer is recorded once, on the snippet of its bound buffer
    rows = '{expected, other};
    foreach (rows[i]) begin
      automatic int unsigned snippet = rows[i];
      tb.apb.write(REG_PASS_SEL, 32'(snippet));
      tb.apb.read(REG_PASS_LO, low);
      tb.apb.read(REG_PASS_HI, high);
      tb_check({high, low} == sb.model.pass_row(8'(snippet), 1'b0), $sformatf(
               "current pass row of snippet %0d after the race: %h, expected %h",
               snippet,
               {
                 high, low
               },
               sb.model.pass_row(
                   8'(snippet), 1'b0
               )
               ));
    end
    tb_check(sb.model.pass_row(8'(expected), 1'b0) == 64'(1) << PASSER &&
             sb.model.pass_row(8'(other), 1'b0) == 64'd0 && sb.model.log.size() == 1 &&
             sb.model.log[0].core == FAILER && sb.model.log[0].snippet == expected,
             "model state after the race: one pass row bit and one log entry expected");
    tb.check_log();

    // The rest of the epoch runs freely
    for (int unsigned c = 0; c < NUM_CORES; c++) tb.disp.grant_from[c] = 0;
    tb.wait_epoch_closed(64'd400_000);
    tb.expect_all_passed('{OLD, NEW});
    tb.check_results();
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_rotate_bind", 64'd3311, 64'd600_000);
    tb_check(NUM_CLUSTERS == 1, "the probes count the events of one cluster");
    tb.load_library(lib_path);
    if (snippet_library.find(OLD) == null || snippet_library.find(NEW) == null) begin
      tb_error("the library lacks a snippet this test needs");
      tb.finish();
    end
    tb.power_on();
    tb.configure(WINDOW);
    tb.disp.grant_delay_max = 0;
    tb.install(OLD, OLD);
    tb.install(NEW, NEW);

    race(-1);
    race(0);
    race(1);
    $display("binds in a rotate cycle: %0d", rotate_binds);
    tb.finish();
  end

endmodule
