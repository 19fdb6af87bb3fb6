// ============================================================================
// t_cmp_abort.sv : abort with the output FIFO full, then an aligned run
// ============================================================================

module t_cmp_abort #(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12,
    parameter int SNAP_DEPTH   = 8
);
  import cist_lbist_ref_pkg::*;
  import cist_lbist_tb_pkg::*;

  cist_lbist_tb_top #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) tb ();

  `include "cist_lbist_stream_steps.svh"

  // Port quiet from the edge after the abort until the partition is free
  task automatic watch_quiet(longint from_edge, string what);
    int busy;
    busy = 0;
    tb.env.wait_edge(from_edge);
    while (tb.part_req === 1'b1 || tb.part_iso === 1'b1) begin
      tb_check(tb.stream.sin_ready === 1'b0 && tb.stream.sout_valid === 1'b0, $sformatf(
               "%s: stream ready %b valid %b at edge %0d after the abort",
               what,
               tb.stream.sin_ready,
               tb.stream.sout_valid,
               tb.bus.edge_count + 1
               ));
      @(negedge tb.clk);
      if (++busy > 2000) break;
    end
  endtask

  task automatic abort_full(mode_e mode, string what);
    cist_lbist_tb_run_cfg        cfg;
    logic                 [31:0] status;
    longint                      abort_edge;

    // Six beats go in, the seventh waits behind the full output FIFO
    cfg = stream_cfg(mode, 18, 3, 3, 2);
    random_headers(cfg, 10);
    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    tb.env.start();
    while (tb.part_iso !== 1'b1) @(negedge tb.clk);
    tb.env.tester.fill(60);
    tb_check(tb.env.tester.accept_edge.size() == STREAM_FIFO_DEPTH, $sformatf(
             "%s: %0d beats accepted with the output held, expected %0d",
             what,
             tb.env.tester.accept_edge.size(),
             STREAM_FIFO_DEPTH
             ));
    tb_check(tb.stream.sout_valid === 1'b1, $sformatf("%s: no output beat offered", what));

    // Abort with the tester still offering beats
    fork
      tb.env.tester.fill(40);
      begin
        tb.env.abort();
        abort_edge = tb.env.apb.last_edge;
        watch_quiet(abort_edge + 1, what);
      end
    join
    tb.env.tester.quiet();
    tb_check(tb.env.tester.accept_edge.size() == STREAM_FIFO_DEPTH, $sformatf(
             "%s: %0d beats accepted in all", what, tb.env.tester.accept_edge.size()));
    tb.env.wait_idle(status);
    tb.env.expect_status(status, (32'h1 << ST_ABORTED) | (32'h1 << ST_PART_FREE), {
                         what, " after the abort"});
    tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
    tb.env.apb.write(REG_IRQ_STATUS, 32'h1);

    // The next run starts with its own first beats
    cfg = stream_cfg(mode, 11, 3, 2, 2);
    random_headers(cfg, 10);
    stream_run(cfg, {what, ", run after the abort"}, 10, 10, 3);
  endtask

  // Every input beat sent and the last shift pulse given, four output beats
  // still owed: the abort flushes them and the run ends ABORTED, not DONE
  task automatic abort_owed(mode_e mode, string what);
    cist_lbist_tb_run_cfg        cfg;
    logic                 [31:0] status;
    longint                      abort_edge;
    int                          owed;

    cfg = stream_cfg(mode, 10, 2, 1, 2);
    random_headers(cfg, 10);
    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    tb.env.tester.set_stalls(10, 10, 3);
    owed = 4;
    tb.env.tester.take_limit = beats_in.size() - owed;
    tb.env.start();
    fork
      predict_at_grant(cfg);
      tb.env.tester.run(run_timeout(cfg, 20, 3));
    join
    tb.env.tester.take_limit = -1;
    tb_check(
        tb.env.tester.accept_edge.size() == beats_in.size(), $sformatf(
        "%s: %0d of %0d beats accepted", what, tb.env.tester.accept_edge.size(), beats_in.size()));

    // Release under way from the last shift pulse, beats still in the FIFO
    while (tb.scan_en !== 1'b0) @(negedge tb.clk);
    tb.env.cycles(3);
    tb_check(tb.stream.sout_valid === 1'b1, $sformatf("%s: no owed beat offered", what));
    tb.env.abort();
    abort_edge = tb.env.apb.last_edge;
    fork
      watch_quiet(abort_edge + 1, what);
      begin
        tb.stream.sout_ready = 1'b1;
        repeat (30) begin
          @(negedge tb.clk);
          #(tb.env.tester.quarter);
          tb.env.tester.take_if_offered();
        end
        tb.stream.sout_ready = 1'b0;
      end
    join
    tb_check(tb.env.tester.received.size() == beats_in.size() - owed, $sformatf(
             "%s: %0d output beats taken after the abort",
             what,
             tb.env.tester.received.size() - (beats_in.size() - owed)
             ));
    tb.env.wait_idle(status);
    tb.env.expect_status(status, (32'h1 << ST_ABORTED) | (32'h1 << ST_PART_FREE), {
                         what, " after an abort with beats owed"});
    tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
    tb.env.apb.write(REG_IRQ_STATUS, 32'h1);

    // The beats taken before the abort are still the model's
    tb.env.tester.expected = tb.env.tester.expected[0:beats_in.size()-owed-1];
    tb.env.tester.expected_known = tb.env.tester.expected_known[0:beats_in.size()-owed-1];
    void'(tb.env.tester.compare());

    cfg = stream_cfg(mode, 8, 2, 0, 1);
    random_headers(cfg, 10);
    stream_run(cfg, {what, ", run after the abort"}, 10, 10, 3);
  endtask

  // The system drops grant mid-stream: the stream is flushed and quiet, the
  // run ends REVOKED, and the next run starts aligned
  task automatic revoke_midway(mode_e mode, int after, string what);
    cist_lbist_tb_run_cfg        cfg;
    logic                 [31:0] status;
    int                          revokes;

    cfg = stream_cfg(mode, 14, 3, 2, 2);
    random_headers(cfg, 10);
    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    tb.env.tester.set_stalls(20, 20, 3);
    revokes = tb.env.system.revoke_edges.size();
    tb.env.system.revoke_after = after;
    tb.env.start();
    fork
      predict_at_grant(cfg);
      tb.env.tester.run(run_timeout(cfg, 40, 3));
      begin
        while (tb.env.system.revoke_edges.size() == revokes) @(negedge tb.clk);
        watch_quiet(tb.env.system.revoke_edges[$] + 1, what);
        tb.env.tester.stop = 1'b1;
      end
    join
    tb.env.tester.quiet();
    tb_check(tb.env.tester.accept_edge.size() < beats_in.size(), $sformatf(
             "%s: every beat went in before the revoke", what));
    tb.env.wait_idle(status);
    tb.env.expect_status(status, (32'h1 << ST_REVOKED) | (32'h1 << ST_PART_FREE), {
                         what, " after the revoke"});
    tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
    tb.env.apb.write(REG_IRQ_STATUS, 32'h1);

    // The beats taken before the revoke are still the model's
    if (tb.env.tester.received.size() > 0) begin
      tb.env.tester.expected = tb.env.tester.expected[0:tb.env.tester.received.size()-1];
      tb.env.tester.expected_known = tb.env.tester.expected_known[0:tb.env.tester.received.size()-1];
    end
    void'(tb.env.tester.compare());
    $display("%s: revoked %0d cycles after grant, %0d of %0d beats in, %0d out", what, after,
             tb.env.tester.accept_edge.size(), beats_in.size(), tb.env.tester.received.size());

    cfg = stream_cfg(mode, 8, 2, 0, 1);
    random_headers(cfg, 10);
    stream_run(cfg, {what, ", run after the revoke"}, 10, 10, 3);
  endtask

  initial begin
    tb.begin_test("t_cmp_abort", 64'd71);
    tb.env.power_on();
    tb.env.tester.start();
    abort_full(MODE_COMPRESSION, "compression");
    abort_full(MODE_BYPASS, "bypass");
    abort_owed(MODE_COMPRESSION, "compression, beats owed");
    abort_owed(MODE_BYPASS, "bypass, beats owed");
    revoke_midway(MODE_COMPRESSION, 60, "compression, revoke");
    revoke_midway(MODE_BYPASS, 150, "bypass, revoke");
    tb_finish();
  end

endmodule
