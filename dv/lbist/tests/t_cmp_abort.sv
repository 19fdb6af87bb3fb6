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

  // ==========================================================================
  // Abort with both sides of the port moving
  // ==========================================================================
  // The input is open and an output beat is offered at the abort edge w, and
  // the output is held ready or not ready through t0 = w + 1. STATUS is read
  // on every other edge from w + 2 + read_delay, so two delays cover each edge
  // that a read can see after the write.
  localparam int FLOW_QUEUED = 3;
  localparam int FLOW_AFTER = 12;
  localparam int FLOW_READS = 5;

  // Edges after w from which each port is sampled low, and the last edge at
  // which FLUSHING is sampled high
  localparam int INPUT_CLOSED = 1;
  localparam int OUTPUT_CLOSED = 2;
  localparam int FLUSHING_LAST = 3;
  localparam int FLUSH_BOUND = 4;

  task automatic read_status_burst(int read_delay, ref longint read_edge[$],
                                   ref logic [31:0] read_value[$]);
    repeat (read_delay) @(negedge tb.clk);
    for (int n = 0; n < FLOW_READS; n++) begin
      tb.bus.psel    = 1'b1;
      tb.bus.penable = 1'b0;
      tb.bus.pwrite  = 1'b0;
      tb.bus.paddr   = REG_STATUS;
      tb.bus.pwdata  = '0;
      tb.bus.pstrb   = '0;
      @(negedge tb.clk);
      tb.bus.penable = 1'b1;
      #(tb.env.tester.quarter);
      tb_check(tb.bus.pready === 1'b1 && tb.bus.pslverr === 1'b0, $sformatf(
               "STATUS read at edge %0d: PREADY %b PSLVERR %b",
               tb.bus.edge_count + 1,
               tb.bus.pready,
               tb.bus.pslverr
               ));
      read_edge.push_back(tb.bus.edge_count + 1);
      read_value.push_back(tb.bus.prdata);
      @(negedge tb.clk);
    end
    tb.bus.psel    = 1'b0;
    tb.bus.penable = 1'b0;
  endtask

  task automatic abort_flowing(mode_e mode, bit take_at_t0, int read_delay, string what);
    cist_lbist_tb_run_cfg        cfg;
    logic                 [31:0] status;
    longint                      w;
    longint                      now;
    longint                      read_edge   [$];
    logic                 [31:0] read_value  [$];
    logic                        in_ready    [longint];
    logic                        in_valid    [longint];
    logic                        out_valid   [longint];
    logic                        out_ready   [longint];
    int                          target;
    int                          next;
    int                          taken;
    bit                          abort_now;
    longint                      in_low;
    longint                      out_low;
    longint                      flush_high;
    longint                      flush_low;

    cfg = stream_cfg(mode, 40, 2, mode == MODE_BYPASS ? 0 : 2, 2);
    random_headers(cfg, 10);
    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    target = (mode == MODE_BYPASS ? 0 : model.header_beats + cfg.init_beats) + 12
        + $urandom_range(16);
    tb.env.start();
    predict_at_grant(cfg);

    // Output taken while three beats or more are outstanding
    w = 0;
    next = 0;
    abort_now = 1'b0;
    fork
      begin
        longint limit;
        limit = tb.bus.edge_count + 4000;
        forever begin
          @(negedge tb.clk);
          now = tb.bus.edge_count + 1;
          tb.stream.sin_valid = 1'b1;
          tb.stream.sin_data = tb.env.tester.to_send[next];
          if (abort_now && now >= w - 1) tb.stream.sout_ready = take_at_t0;
          else tb.stream.sout_ready = next - tb.env.tester.received.size() >= FLOW_QUEUED;
          #(tb.env.tester.quarter);
          in_ready[now]  = tb.stream.sin_ready;
          in_valid[now]  = tb.stream.sin_valid;
          out_valid[now] = tb.stream.sout_valid;
          out_ready[now] = tb.stream.sout_ready;
          if (tb.stream.sin_ready === 1'b1) begin
            tb.env.tester.accept_edge.push_back(tb.env.tester.edge_count + 1);
            next++;
          end
          tb.env.tester.take_if_offered();
          if (!abort_now && next >= target && tb.stream.sin_ready === 1'b1
              && tb.stream.sout_valid === 1'b1) begin
            w = now + 2;
            abort_now = 1'b1;
          end
          if (abort_now && now >= w + FLOW_AFTER) break;
          if (now > limit) begin
            tb_error($sformatf("%s: no abort point reached", what));
            break;
          end
        end
      end
      begin
        wait (abort_now);
        tb.env.abort();
        tb_check(tb.env.apb.last_edge == w, $sformatf(
                 "%s: abort completed at edge %0d, planned %0d", what, tb.env.apb.last_edge, w));
        read_status_burst(read_delay, read_edge, read_value);
      end
    join
    tb.env.tester.quiet();

    // The case reached: input open, output offered, output ready as planned
    tb_check(in_ready[w] === 1'b1 && in_valid[w] === 1'b1 && out_valid[w] === 1'b1, $sformatf(
             "%s: at the abort edge ready %b valid %b, output valid %b",
             what, in_ready[w], in_valid[w], out_valid[w]));
    tb_check(out_ready[w] === take_at_t0 && out_ready[w+1] === take_at_t0, $sformatf(
             "%s: output ready %b %b at w and t0", what, out_ready[w], out_ready[w+1]));

    // Edges from which each port stays low through the record
    in_low  = w + FLOW_AFTER + 1;
    out_low = w + FLOW_AFTER + 1;
    for (longint e = w + FLOW_AFTER; e >= w - 4; e--) begin
      if (in_ready[e] === 1'b0 && in_low == e + 1) in_low = e;
      if (out_valid[e] === 1'b0 && out_low == e + 1) out_low = e;
    end
    tb_check(in_low == w + INPUT_CLOSED && out_low == w + OUTPUT_CLOSED, $sformatf(
             "%s: ready low from w + %0d and valid low from w + %0d, expected w + %0d and w + %0d",
             what,
             in_low - w,
             out_low - w,
             INPUT_CLOSED,
             OUTPUT_CLOSED
             ));

    // STATUS.FLUSHING as a read completing at each edge returns it
    flush_high = -1;
    flush_low  = -1;
    foreach (read_edge[n]) begin
      tb_check(read_value[n][ST_FLUSHING] == (read_edge[n] <= w + FLUSHING_LAST)
               && !(read_value[n][ST_FLUSHING] && read_edge[n] > w + 1 + FLUSH_BOUND), $sformatf(
               "%s: STATUS %h read at w + %0d, FLUSHING expected up to w + %0d",
               what,
               read_value[n],
               read_edge[n] - w,
               FLUSHING_LAST
               ));
      if (read_value[n][ST_FLUSHING]) flush_high = read_edge[n] - w;
      else if (flush_low < 0) flush_low = read_edge[n] - w;
    end
    $display("MEASURE abort_edges %s: ready low from w + %0d, valid low from w + %0d, FLUSHING high at w + %0d, low at w + %0d",
             what, in_low - w, out_low - w, flush_high, flush_low);

    tb.env.wait_idle(status);
    tb.env.expect_status(status, (32'h1 << ST_ABORTED) | (32'h1 << ST_PART_FREE), {
                         what, " after the abort"});
    tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
    tb.env.apb.write(REG_IRQ_STATUS, 32'h1);

    // Beats taken up to t0 are the old run's, in order
    taken = tb.env.tester.received.size();
    tb.env.tester.expected = tb.env.tester.expected[0:taken-1];
    tb.env.tester.expected_known = tb.env.tester.expected_known[0:taken-1];
    void'(tb.env.tester.compare());

    cfg = stream_cfg(mode, 8, 2, 0, 1);
    random_headers(cfg, 10);
    stream_run(cfg, {what, ", run after the abort"}, 10, 10, 3);
  endtask

  initial begin
    tb.begin_test("t_cmp_abort", 64'd71);
    tb.env.power_on();
    tb.env.tester.start();
    abort_full(MODE_COMPRESSION, "compression");
    abort_full(MODE_BYPASS, "bypass");
    abort_owed(MODE_COMPRESSION, "compression, beats owed");
    abort_owed(MODE_BYPASS, "bypass, beats owed");
    abort_flowing(MODE_COMPRESSION, 1'b1, 0, "compression, flowing, taken at t0");
    abort_flowing(MODE_COMPRESSION, 1'b1, 1, "compression, flowing, taken at t0, late reads");
    abort_flowing(MODE_COMPRESSION, 1'b0, 0, "compression, flowing, held at t0");
    abort_flowing(MODE_COMPRESSION, 1'b0, 1, "compression, flowing, held at t0, late reads");
    abort_flowing(MODE_BYPASS, 1'b1, 0, "bypass, flowing, taken at t0");
    abort_flowing(MODE_BYPASS, 1'b1, 1, "bypass, flowing, taken at t0, late reads");
    abort_flowing(MODE_BYPASS, 1'b0, 0, "bypass, flowing, held at t0");
    abort_flowing(MODE_BYPASS, 1'b0, 1, "bypass, flowing, held at t0, late reads");
    revoke_midway(MODE_COMPRESSION, 60, "compression, revoke");
    revoke_midway(MODE_BYPASS, 150, "bypass, revoke");
    tb_finish();
  end

endmodule
