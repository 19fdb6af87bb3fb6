// ============================================================================
// cist_lbist_tb_pop_steps.svh : snapshot pops timed against pushes
// ============================================================================
// Included inside a test module that names its harness 'tb'.

typedef enum int {
  POP_BEFORE,
  POP_WITH,
  POP_AFTER
} pop_order_e;

localparam string ORDER_NAMES[3] = '{
    "pop one edge before a push",
    "pop with a push",
    "pop one edge after a push"
};

longint push_delay;

// Edge of the last shift pulse of a load, counted from 1, in a run granted
// at edge g
function automatic longint load_end(cist_lbist_tb_run_cfg cfg, longint g, int load);
  return g + cfg.first_shift_offset() + longint'(load - 1) * cfg.pattern_cycles() +
        longint'(cfg.chain_len + 1) * cfg.divider();
endfunction

// FIFO after every push, with one pop taking effect before, with or after
// push number 'met'. A pop with a push removes the oldest entry and keeps
// the push, and has no effect on an empty FIFO.
function automatic void expected_fifo(input logic [63:0] pushes[$], input int met,
                                      input pop_order_e order, output logic [63:0] fifo[$],
                                      output bit overflow);
  fifo.delete();
  overflow = 1'b0;
  foreach (pushes[n]) begin
    if (n == met && order != POP_AFTER && fifo.size() > 0) void'(fifo.pop_front());
    if (fifo.size() < SNAP_DEPTH) fifo.push_back(pushes[n]);
    else overflow = 1'b1;
    if (n == met && order == POP_AFTER && fifo.size() > 0) void'(fifo.pop_front());
  end
endfunction

task automatic start_snapshot_run(cist_lbist_tb_run_cfg cfg, output longint g);
  tb.env.build_partition(cfg);
  tb.env.program_registers(cfg);
  tb.env.start();
  while (tb.part_iso !== 1'b1) @(negedge tb.clk);
  tb.env.cycles(1);
  g = tb.env.trace.find_grant(tb.env.start_edge + 1);
endtask

// The push edge after a load is measured once from SNAP_COUNT and checked
// against the specification: a read that completes at edge e shows the FIFO
// as it was after edge e - 1.
task automatic measure_push_delay(cist_lbist_tb_run_cfg cfg);
  logic   [31:0] status;
  longint        g;
  longint        at;
  int            first_seen;
  first_seen = -1;
  for (int delay = 0; delay <= 8; delay++) begin
    start_snapshot_run(cfg, g);
    at = load_end(cfg, g, 2) + delay;
    tb.env.wait_edge(at - 3);
    tb.env.apb.read(REG_STATUS, status);
    tb_check(tb.env.apb.last_edge == at, $sformatf(
             "STATUS read completed at edge %0d, planned %0d", tb.env.apb.last_edge, at));
    if (status[19:16] != 0 && first_seen < 0) first_seen = delay;
    tb_check(first_seen < 0 || status[19:16] == 1, $sformatf(
             "SNAP_COUNT %0d at load 2 + %0d after the first push was seen at + %0d",
             status[19:16],
             delay,
             first_seen
             ));
    tb.env.wait_idle(status);
  end
  tb_check(first_seen > 0, $sformatf("no push seen within 8 edges of load 2 (%0d)", first_seen));
  push_delay = first_seen - 1;
  $display("push after load 2 at its last shift pulse + %0d", push_delay);
  tb_check(push_delay == 1, $sformatf(
           "push after load 2 at its last shift pulse + %0d, expected + 1", push_delay));
endtask

// One run with a pop taking effect at the edge of push 'met' plus 'offset'.
// A SNAP_POP write takes effect one edge after it completes, so the write is
// placed to complete one edge earlier.
task automatic pop_meets_push(int patterns, int met, int offset, string what);
  cist_lbist_tb_run_cfg        run_cfg;
  cist_lbist_tb_run_cfg        deep;
  cist_lbist_ref_lbist         pushes;
  logic                 [31:0] status;
  logic                 [63:0] value;
  logic                 [63:0] expected [$];
  bit                          overflow;
  longint                      g;
  longint                      push_at;
  longint                      write_at;
  pop_order_e                  order;

  run_cfg               = tb.env.new_cfg();
  run_cfg.chain_len     = 6;
  run_cfg.patterns      = patterns;
  run_cfg.snap_en       = 1'b1;
  run_cfg.snap_interval = 0;
  run_cfg.prpg_seed     = {tb.env.rng.next()};
  run_cfg.misr_seed     = {tb.env.rng.next()};
  run_cfg.vary_lengths(tb.env.rng);
  deep = run_cfg.copy();
  deep.snap_depth = 64;
  pushes = new(deep);
  pushes.run();
  run_cfg.golden = pushes.misr;
  order = offset < 0 ? POP_BEFORE : offset == 0 ? POP_WITH : POP_AFTER;
  expected_fifo(pushes.snapshots, met, order, expected, overflow);

  start_snapshot_run(run_cfg, g);
  push_at  = load_end(run_cfg, g, met + 2) + push_delay;
  write_at = push_at + offset - 1;
  tb.env.wait_edge(write_at - 3);
  tb.env.apb.write(REG_SNAP_POP, 32'h1);
  tb_check(tb.env.apb.last_edge == write_at, $sformatf(
           "%s: SNAP_POP write at edge %0d, planned %0d", what, tb.env.apb.last_edge, write_at));
  tb.env.wait_idle(status);
  tb_check(
      status[ST_PASS] && status[19:16] == 4'(expected.size()) && status[ST_SNAP_OVF] == overflow,
      $sformatf(
      "%s: STATUS %h, expected PASS, %0d entries and overflow %b",
      what,
      status,
      expected.size(),
      overflow
      ));
  foreach (expected[n]) begin
    tb.env.apb.read64(REG_SNAP_LO, value);
    tb_check(value === expected[n], $sformatf(
             "%s: entry %0d %h, expected %h", what, n, value, expected[n]));
    tb.env.apb.write(REG_SNAP_POP, 32'h1);
  end
  tb.env.apb.expect_read(REG_STATUS, 32'(overflow) << ST_SNAP_OVF, 32'h001F_0000, {
                         what, ": STATUS after popping"});
  $display("%s: push %0d of %0d at edge %0d, write at %0d, %0d entries and overflow %b", what,
           met + 1, pushes.snapshots.size(), push_at, write_at, expected.size(), overflow);
endtask
