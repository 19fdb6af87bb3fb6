// ============================================================================
// t_cmp_late_revoke.sv : grant falling around the last shift pulse
// ============================================================================

module t_cmp_late_revoke #(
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

  localparam int OWED = 4;
  localparam mode_e MODES[2] = '{MODE_COMPRESSION, MODE_BYPASS};
  localparam string NAMES[2] = '{"compression", "bypass"};
  localparam logic [31:0] STATUS_REVOKED = (32'h1 << ST_REVOKED) | (32'h1 << ST_PART_FREE);

  longint last_accept;
  longint last_pulse;
  int     errors_before;

  // Everything but the last input beat goes in, and the output stops after
  // all but OWED beats, so the last shift pulse comes when the test sends
  // the last beat
  task automatic stream_all_but_last(cist_lbist_tb_run_cfg cfg);
    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    tb.env.tester.set_stalls(10, 10, 3);
    tb.env.tester.take_limit = beats_in.size() - OWED;
    tb.env.tester.send_limit = beats_in.size() - 1;
    errors_before = tb.env.tester.errors;
    start_run();
    fork
      predict_at_grant(cfg);
      tb.env.tester.run(run_timeout(cfg, 20, 3));
    join
    tb.env.tester.take_limit = -1;
    tb.env.tester.send_limit = -1;
    tb.env.cycles(cfg.divider() + 2);
  endtask

  // The last beat is accepted at the first try, because no capture gap and
  // no full reservation holds it, and its pulse comes two edges later. The
  // grant is dropped so that it is first sampled low 'offset' edges after
  // that pulse.
  task automatic send_last(int offset, string what);
    @(negedge tb.clk);
    tb.stream.sin_valid = 1'b1;
    tb.stream.sin_data  = tb.env.tester.to_send[$];
    #(tb.env.tester.quarter);
    tb_check(tb.stream.sin_ready === 1'b1, $sformatf("%s: last input beat not ready", what));
    last_accept = tb.bus.edge_count + 1;
    last_pulse  = last_accept + 2;
    tb.env.tester.accept_edge.push_back(tb.env.tester.edge_count + 1);
    tb.env.system.revoke_edge = last_pulse + offset;
    @(negedge tb.clk);
    tb.stream.sin_valid = 1'b0;
  endtask

  // Grant sampled low 'offset' edges after the last shift pulse: the owed
  // beats still come out in order and the run ends DONE
  task automatic grant_after_last(mode_e mode, int offset_kind, string what);
    cist_lbist_tb_run_cfg cfg;
    longint               revoke_at;
    longint               back;
    int                   offset;
    int                   taken_before;

    if (mode == MODE_BYPASS) cfg = stream_cfg(mode, 5, 2, 0, 2);
    else cfg = stream_cfg(mode, 9, 2, 1, 2);
    random_headers(cfg, 10);
    case (offset_kind)
      0:       offset = 1;
      1:       offset = cfg.settle + cfg.reset_width / 2;
      default: offset = cfg.settle + cfg.reset_width;
    endcase

    stream_all_but_last(cfg);
    taken_before = tb.env.tester.received.size();
    send_last(offset, what);
    revoke_at = last_pulse + offset;

    // Output held until the grant has fallen
    tb.env.wait_edge(revoke_at + 2);
    tb_check(tb.env.tester.received.size() == taken_before, $sformatf(
             "%s: output beats taken while the output was held", what));
    tb_check(tb.stream.sout_valid === 1'b1, $sformatf(
             "%s: no owed beat offered after the grant fell", what));
    tb.env.tester.drain(40);
    tb.env.tester.idle_watch(16);
    finish_run(cfg, what, errors_before);

    tb_check(tb.env.system.revoke_edges.size() > 0 && tb.env.system.revoke_edges[$] == revoke_at,
             $sformatf("%s: grant not sampled low at the planned edge %0d", what, revoke_at));
    tb.env.expect_at(last_pulse, {what, ": last shift pulse"}, tb.env.trace.at(last_pulse
                     ).pulses != 0 && tb.env.trace.at(last_pulse).scan_en, 1'b1);
    tb.env.expect_at(revoke_at + 1, {what, ": irq_o after the grant fell"}, tb.env.trace.at(
                     revoke_at + 1).irq, 1'b0);
    tb.env.grant_edge = tb.env.trace.find_grant(tb.env.start_edge + 1);
    back = tb.env.check_release(last_pulse, 1'b1, cfg.settle, cfg.reset_width, what);
    $display(
        "%s: %s mode %0d, last shift pulse at edge %0d, grant low from edge %0d (pulse + %0d), %0d beats, hand-back at edge %0d",
        what, cfg.describe(), cfg.mode, last_pulse, revoke_at, offset, beats_in.size(), back);
  endtask

  // Grant sampled low at the edge before the last shift pulse: a revoke,
  // the pulse never comes, the owed beats are flushed and the run ends
  // REVOKED
  task automatic grant_before_last(mode_e mode, string what);
    cist_lbist_tb_run_cfg        cfg;
    logic                 [31:0] status;
    longint                      t0;
    longint                      back;
    int                          taken_before;

    if (mode == MODE_BYPASS) cfg = stream_cfg(mode, 5, 2, 0, 2);
    else cfg = stream_cfg(mode, 9, 2, 1, 2);
    random_headers(cfg, 10);
    stream_all_but_last(cfg);
    taken_before = tb.env.tester.received.size();
    send_last(-1, what);
    t0 = last_pulse - 1;

    // Quiet from the edge after the revoke until the partition is free
    tb.env.wait_edge(t0);
    while (tb.part_req === 1'b1 || tb.part_iso === 1'b1) begin
      #(tb.env.tester.quarter);
      tb_check(tb.stream.sin_ready === 1'b0 && tb.stream.sout_valid === 1'b0, $sformatf(
               "%s: stream ready %b valid %b at edge %0d after the revoke",
               what,
               tb.stream.sin_ready,
               tb.stream.sout_valid,
               tb.bus.edge_count + 1
               ));
      @(negedge tb.clk);
    end
    tb.env.tester.drain(20);
    tb_check(tb.env.tester.received.size() == taken_before, $sformatf(
             "%s: %0d owed beats delivered after a revoke",
             what,
             tb.env.tester.received.size() - taken_before
             ));
    tb.env.wait_idle(status);
    tb.env.expect_status(status, STATUS_REVOKED, {what, " after the revoke"});
    tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
    tb_check(tb.bus.irq === 1'b1, $sformatf("%s: irq_o low after a revoke", what));
    tb.env.apb.write(REG_IRQ_STATUS, 32'h1);

    tb_check(tb.env.system.revoke_edges.size() > 0 && tb.env.system.revoke_edges[$] == t0,
             $sformatf("%s: grant not sampled low at the planned edge %0d", what, t0));
    tb.env.grant_edge = tb.env.trace.find_grant(tb.env.start_edge + 1);
    back = tb.env.check_release(t0, 1'b1, cfg.settle, cfg.reset_width, what);

    // The beats taken before the revoke are still the model's
    tb.env.tester.expected = tb.env.tester.expected[0:taken_before-1];
    tb.env.tester.expected_known = tb.env.tester.expected_known[0:taken_before-1];
    void'(tb.env.tester.compare());
    $display(
        "%s: %s mode %0d, grant low from edge %0d, one before the last shift pulse, %0d of %0d beats out",
        what, cfg.describe(), cfg.mode, t0, taken_before, beats_in.size());

    // The next run starts aligned
    cfg = stream_cfg(mode, 7, 2, 0, 1);
    random_headers(cfg, 10);
    stream_run(cfg, {what, ", run after the revoke"}, 10, 10, 3);
  endtask

  initial begin
    tb.begin_test("t_cmp_late_revoke", 64'd97);
    tb.env.power_on();
    tb.env.tester.start();
    foreach (MODES[m]) begin
      grant_after_last(MODES[m], 0, $sformatf("%s, grant low right after the last pulse", NAMES[m]
                       ));
      grant_after_last(MODES[m], 1, $sformatf("%s, grant low mid-release", NAMES[m]));
      grant_after_last(MODES[m], 2, $sformatf("%s, grant low as the request falls", NAMES[m]));
      grant_before_last(MODES[m], $sformatf("%s, grant low before the last pulse", NAMES[m]));
    end
    tb_finish();
  end

endmodule
