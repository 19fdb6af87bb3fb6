// ============================================================================
// t_cmp_abort_phases.sv : abort in every phase of a compression run
// ============================================================================

module t_cmp_abort_phases #(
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

  typedef enum int {
    PHASE_OWNED,
    PHASE_HEADER_FIRST,
    PHASE_HEADER,
    PHASE_INIT,
    PHASE_SHIFT,
    PHASE_TRAIN,
    PHASE_UNLOAD
  } stream_phase_e;

  localparam logic [31:0] STATUS_ABORTED = (32'h1 << ST_ABORTED) | (32'h1 << ST_PART_FREE);
  localparam logic [31:0] STATUS_REVOKED = (32'h1 << ST_REVOKED) | (32'h1 << ST_PART_FREE);

  longint cause_edge;
  longint t0;

  // Stream quiet from the edge after t0 until the partition is free
  task automatic watch_quiet(longint from_edge, string what);
    int busy;
    busy = 0;
    tb.env.wait_edge(from_edge);
    while (tb.part_req === 1'b1 || tb.part_iso === 1'b1) begin
      #(tb.env.tester.quarter);
      tb_check(tb.stream.sin_ready === 1'b0 && tb.stream.sout_valid === 1'b0, $sformatf(
               "%s: stream ready %b valid %b at edge %0d after t0 %0d",
               what,
               tb.stream.sin_ready,
               tb.stream.sout_valid,
               tb.bus.edge_count + 1,
               t0
               ));
      @(negedge tb.clk);
      if (++busy > 2000) break;
    end
  endtask

  function automatic bit pulsed_by(longint g, longint last);
    for (longint e = g + 1; e <= last; e++) if (tb.env.trace.at(e).pulses != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Status, interrupt, release and the beats taken before the cut, then a
  // new run that must start aligned
  task automatic check_cut(cist_lbist_tb_run_cfg cfg, logic [31:0] expected_status,
                           bit expect_pulsed, string what);
    logic   [31:0] status;
    longint        g;
    longint        back;
    longint        taken;
    bit            pulsed;

    tb.env.wait_idle(status);
    tb.env.expect_status(status, expected_status, what);
    tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
    tb_check(tb.bus.irq === 1'b1, $sformatf("%s: irq_o low with RUN_END set and enabled", what));
    tb.env.apb.write(REG_IRQ_STATUS, 32'h1);

    g = tb.env.trace.find_grant(tb.env.start_edge + 1);
    tb.env.grant_edge = g;
    pulsed = pulsed_by(g, t0);
    tb_check(pulsed == expect_pulsed, $sformatf(
             "%s: %s test pulse by t0, expected %s",
             what,
             pulsed ? "a" : "no",
             expect_pulsed ? "one" : "none"
             ));
    back = tb.env.check_release(t0, pulsed, cfg.settle, cfg.reset_width, what);
    tb_check(tb.env.release_time(cause_edge
             ) == (pulsed ? cfg.settle + cfg.reset_width : 0) + (cause_edge < t0), $sformatf(
             "%s: request fell %0d cycles after the cause", what, tb.env.release_time(cause_edge)));

    taken = tb.env.tester.received.size();
    if (taken > 0) begin
      tb.env.tester.expected = tb.env.tester.expected[0:taken-1];
      tb.env.tester.expected_known = tb.env.tester.expected_known[0:taken-1];
    end else begin
      tb.env.tester.expected.delete();
      tb.env.tester.expected_known.delete();
    end
    void'(tb.env.tester.compare());
    $display(
        "%s: %s I %0d, t0 at grant + %0d, %0d of %0d beats in, %0d out, %s, hand-back at edge %0d",
        what, cfg.describe(), cfg.init_beats, t0 - g, tb.env.tester.accept_edge.size(),
        beats_in.size(), taken, pulsed ? "after a pulse" : "before any pulse", back);

    cfg = stream_cfg(cfg.mode, 7, 2, 1, 2);
    random_headers(cfg, 10);
    stream_run(cfg, {what, ", run after"}, 10, 10, 3);
  endtask

  // Input beats stop at the phase's last beat, the abort follows at once, or
  // within the train once scan enable has fallen
  task automatic abort_in(mode_e mode, stream_phase_e phase, string what);
    cist_lbist_tb_run_cfg cfg;
    int                   per_pattern;
    int                   header;
    int                   limit;

    cfg = stream_cfg(mode, 8, 2, mode == MODE_BYPASS ? 0 : 4, 3);
    random_headers(cfg, 10);
    header_train[0] = 4;
    header_dom[0]   = cfg.all_domains();
    if (mode == MODE_BYPASS) begin
      cfg.train   = 4;
      cfg.domains = cfg.all_domains();
    end
    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    per_pattern = model.beats_per_pattern();
    header      = mode == MODE_BYPASS ? 0 : model.header_beats;
    case (phase)
      PHASE_OWNED:        limit = 0;
      PHASE_HEADER_FIRST: limit = header - 1;
      PHASE_HEADER:       limit = per_pattern + header / 2;
      PHASE_INIT:         limit = per_pattern + header + cfg.init_beats / 2;
      PHASE_SHIFT:        limit = per_pattern + header + cfg.init_beats + cfg.chain_len / 2;
      PHASE_TRAIN:        limit = per_pattern;
      default:            limit = cfg.patterns * per_pattern + header + cfg.init_beats + 3;
    endcase
    tb.env.tester.load(beats_in, beats_out);
    tb.env.tester.set_stalls(10, 10, 3);
    tb.env.tester.send_limit = limit;
    start_run();
    fork
      predict_at_grant(cfg);
      tb.env.tester.run(run_timeout(cfg, 20, 3));
      begin
        while (tb.part_iso !== 1'b1 || tb.env.tester.accept_edge.size() < limit) @(negedge tb.clk);
        if (phase == PHASE_TRAIN) while (tb.scan_en !== 1'b0) @(negedge tb.clk);
        tb.env.abort();
        cause_edge = tb.env.apb.last_edge;
        t0 = cause_edge + 1;
        tb.env.tester.stop = 1'b1;
        watch_quiet(t0, what);
      end
    join
    tb.env.tester.send_limit = -1;
    tb.env.tester.quiet();
    if (phase == PHASE_TRAIN) begin
      longint g;
      int     captures;
      g = tb.env.trace.find_grant(tb.env.start_edge + 1);
      captures = 0;
      for (longint e = g + 1; e <= t0; e++)
      if (tb.env.trace.at(e).pulses != 0 && !tb.env.trace.at(e).scan_en) captures++;
      tb_check(captures > 0 && captures < header_train[0], $sformatf(
               "%s: %0d capture pulses by t0, expected a train cut short", what, captures));
    end
    check_cut(cfg, STATUS_ABORTED, phase != PHASE_OWNED && phase != PHASE_HEADER_FIRST, what);
  endtask

  // A revoke mid-shift, then an abort whose t0 falls in the flush: the
  // release of the revoke goes on and the run ends REVOKED only
  task automatic abort_in_flush(mode_e mode, string what);
    cist_lbist_tb_run_cfg cfg;
    int                   per_pattern;
    int                   header;
    int                   limit;
    longint               revoke_at;

    cfg = stream_cfg(mode, 8, 2, mode == MODE_BYPASS ? 0 : 2, 2);
    random_headers(cfg, 10);
    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    per_pattern = model.beats_per_pattern();
    header      = mode == MODE_BYPASS ? 0 : model.header_beats;
    limit       = per_pattern + header + cfg.init_beats + cfg.chain_len / 2;
    tb.env.tester.load(beats_in, beats_out);
    tb.env.tester.set_stalls(10, 10, 3);
    tb.env.tester.send_limit = limit;
    start_run();
    fork
      predict_at_grant(cfg);
      tb.env.tester.run(run_timeout(cfg, 20, 3));
      begin
        while (tb.env.tester.accept_edge.size() < limit) @(negedge tb.clk);
        revoke_at = tb.bus.edge_count + 3;
        tb.env.system.revoke_edge = revoke_at;
        tb.env.abort();
        tb_check(tb.env.apb.last_edge == revoke_at, $sformatf(
                 "%s: abort completed at edge %0d, grant low from %0d",
                 what,
                 tb.env.apb.last_edge,
                 revoke_at
                 ));
        tb.env.tester.stop = 1'b1;
        t0 = revoke_at;
        cause_edge = revoke_at;
        watch_quiet(t0, what);
      end
    join
    tb.env.tester.send_limit = -1;
    tb.env.tester.quiet();
    tb_check(tb.env.system.revoke_edges.size() > 0 && tb.env.system.revoke_edges[$] == revoke_at,
             $sformatf("%s: grant not sampled low at the planned edge %0d", what, revoke_at));
    check_cut(cfg, STATUS_REVOKED, 1'b1, what);
  endtask

  // The system raises grant in the cycle in which request falls after an
  // abort, and holds it: the grant is ignored, nothing is isolated, and the
  // subsystem stays busy and does not ask again until grant is low
  task automatic grant_as_request_falls(mode_e mode, string what);
    cist_lbist_tb_run_cfg        cfg;
    logic                 [31:0] status;
    longint                      grant_at;
    longint                      from;

    cfg = stream_cfg(mode, 8, 2, 1, 2);
    random_headers(cfg, 10);
    setup_run(cfg);
    tb.env.system.grant_delay_min    = 40;
    tb.env.system.grant_delay_max    = 40;
    tb.env.system.grant_as_req_falls = 1'b1;
    tb.env.system.hold_grant         = 1'b1;
    start_run();
    from = tb.env.start_edge;
    tb.env.wait_edge(from + 4);
    tb.env.abort();
    cause_edge = tb.env.apb.last_edge;
    t0 = cause_edge + 1;
    tb.env.wait_edge(t0 + 12);

    tb_check(
        tb.env.system.grant_edges.size() > 0 && tb.env.system.grant_edges[$] == t0 + 1, $sformatf(
        "%s: grant raised for edge %0d, request fell at %0d", what, tb.env.system.grant_edges[$], t0
        ));
    tb.env.expect_at(t0, {what, ": part_req_o"}, tb.env.trace.at(t0).req, 1'b1);
    tb.env.expect_at(t0 + 1, {what, ": part_req_o"}, tb.env.trace.at(t0 + 1).req, 1'b0);
    for (longint e = from + 1; e <= tb.env.trace.last_edge(); e++)
      tb_check(!tb.env.trace.at(e).iso && tb.env.trace.at(e).part_rst_n && !tb.env.trace.at(e
               ).scan_en, $sformatf("%s: partition touched at edge %0d", what, e));
    apb_status_busy(what);
    tb.env.apb.write(REG_CMD, CMD_START, 1'b1);
    tb.env.cycles(8);
    for (longint e = t0 + 1; e <= tb.env.trace.last_edge(); e++)
      tb_check(!tb.env.trace.at(e).req, $sformatf("%s: request at edge %0d with grant high", what, e
               ));

    tb.env.system.hold_grant         = 1'b0;
    tb.env.system.grant_as_req_falls = 1'b0;
    tb.env.wait_idle(status);
    tb.env.expect_status(status, STATUS_ABORTED, what);
    tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
    tb.env.apb.write(REG_IRQ_STATUS, 32'h1);
    tb.env.system.grant_delay_min = 1;
    tb.env.system.grant_delay_max = 6;
    $display("%s: request fell at edge %0d, grant sampled high at %0d and ignored", what, t0,
             t0 + 1);

    cfg = stream_cfg(mode, 7, 2, 1, 2);
    random_headers(cfg, 10);
    stream_run(cfg, {what, ", run after"}, 10, 10, 3);
  endtask

  task automatic apb_status_busy(string what);
    logic [31:0] status;
    tb.env.apb.read(REG_STATUS, status);
    tb_check(status[ST_BUSY] && !status[ST_PART_FREE] && status[3:1] == 0, $sformatf(
             "%s: STATUS %h with the ignored grant still high", what, status));
  endtask

  initial begin
    cist_lbist_tb_run_cfg cfg;
    longint               cycles_taken;

    tb.begin_test("t_cmp_abort_phases", 64'd89);
    tb.env.power_on();
    tb.env.tester.start();

    // Before any beat: waiting for grant, at the grant edge, owned
    cfg = stream_cfg(MODE_COMPRESSION, 8, 2, 2, 3);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_WAIT, 0, "compression, abort waiting for grant",
                         cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_GRANT, 0, "compression, abort at the grant edge",
                         cycles_taken);
    tb.env.system.grant_delay_min = 1;
    tb.env.system.grant_delay_max = 6;
    grant_as_request_falls(MODE_COMPRESSION, "compression, grant raised as request falls");
    grant_as_request_falls(MODE_BYPASS, "bypass, grant raised as request falls");

    // Every phase of the stream
    abort_in(MODE_COMPRESSION, PHASE_OWNED, "compression, abort owned before any beat");
    abort_in(MODE_COMPRESSION, PHASE_HEADER_FIRST, "compression, abort in the first header");
    abort_in(MODE_COMPRESSION, PHASE_HEADER, "compression, abort in a header");
    abort_in(MODE_COMPRESSION, PHASE_INIT, "compression, abort in the initialisation beats");
    abort_in(MODE_COMPRESSION, PHASE_SHIFT, "compression, abort in the shift beats");
    abort_in(MODE_COMPRESSION, PHASE_TRAIN, "compression, abort in a capture train");
    abort_in(MODE_COMPRESSION, PHASE_UNLOAD, "compression, abort in the unload pass");
    abort_in(MODE_BYPASS, PHASE_OWNED, "bypass, abort owned before any beat");
    abort_in(MODE_BYPASS, PHASE_SHIFT, "bypass, abort in the shift beats");
    abort_in(MODE_BYPASS, PHASE_TRAIN, "bypass, abort in a capture train");
    abort_in(MODE_BYPASS, PHASE_UNLOAD, "bypass, abort in the unload pass");

    // A cause during the flush of another
    abort_in_flush(MODE_COMPRESSION, "compression, abort in the flush of a revoke");
    abort_in_flush(MODE_BYPASS, "bypass, abort in the flush of a revoke");
    tb_finish();
  end

endmodule
