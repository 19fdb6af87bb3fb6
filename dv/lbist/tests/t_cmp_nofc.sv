// ============================================================================
// t_cmp_nofc.sv : compression tester without flow control
// ============================================================================

module t_cmp_nofc #(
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

  // The first header beat is accepted at g + 3; each pattern is followed by
  // S + N + 1 idle cycles, N from its own header
  task automatic fixed_schedule(cist_lbist_tb_run_cfg cfg);
    int idle[];
    idle = new[cfg.patterns + 1];
    foreach (idle[p]) idle[p] = cfg.settle + header_train[p] + 1;
    while (tb.part_iso !== 1'b1) @(negedge tb.clk);
    tb.env.tester.run_fixed(tb.env.tester.edge_count + 3, model.beats_per_pattern(), idle);
  endtask

  task automatic fixed_run(int chain_len, int patterns, int init_beats, int settle, string what);
    cist_lbist_tb_run_cfg cfg;
    int                   errors_before;

    cfg = stream_cfg(MODE_COMPRESSION, chain_len, patterns, init_beats, settle);
    cfg.shift_div = 0;
    random_headers(cfg, 10);
    setup_run(cfg);
    tb_check(model.header_beats + cfg.init_beats + 3 >= cfg.settle, $sformatf(
             "%s: H + I + 3 below S, the schedule does not apply", what));
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    errors_before = tb.env.tester.errors;

    start_run();
    fork
      predict_at_grant(cfg);
      fixed_schedule(cfg);
    join
    finish_run(cfg, what, errors_before);
    $display("%s: H %0d I %0d L %0d S %0d, %0d beats on the fixed schedule, trains %p", what,
             model.header_beats, cfg.init_beats, cfg.chain_len, cfg.settle, beats_in.size(),
             header_train);
  endtask

  initial begin
    int header_beats;

    tb.begin_test("t_cmp_nofc", 64'd101);
    tb.env.power_on();
    tb.env.tester.start();
    header_beats = stream_header_beats(NUM_CHAINS, NUM_CHANNELS, NUM_DOMAINS);

    fixed_run(12, 4, 2, 2, "S 2");
    fixed_run(20, 3, 0, 1, "S 1");

    // Largest settle time, at the H + I + 3 = S limit where the size allows
    fixed_run(9, 5, header_beats >= 12 ? 0 : 12 - header_beats, 15, "S 15");
    tb_finish();
  end

endmodule
