// ============================================================================
// t_cmp_modes.sv : mode changes between runs
// ============================================================================

module t_cmp_modes #(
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

  // An LBIST run against its own model, the stream idle throughout
  task automatic lbist_run(string what, bit golden_right);
    cist_lbist_tb_run_cfg cfg;
    cist_lbist_tb_run_cfg other;
    cist_lbist_ref_lbist  lbist_model;
    int                   accepted;

    cfg           = tb.env.new_cfg();
    cfg.mode      = MODE_LBIST;
    cfg.chain_len = 10;
    cfg.patterns  = 3;
    cfg.settle    = 2;
    cfg.train     = 2;
    cfg.prpg_seed = {tb.env.rng.next()};
    cfg.misr_seed = {tb.env.rng.next()};
    cfg.vary_lengths(tb.env.rng);
    other = cfg.copy();
    other.prpg_seed = ~cfg.prpg_seed;

    // The tester offers beats all along; none may be taken in LBIST mode
    beats_in.delete();
    repeat (8) beats_in.push_back($urandom);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    fork
      tb.env.run_lbist(cfg, what, lbist_model, 1'b1, golden_right ? null : other);
      tb.env.tester.fill(400);
    join
    tb.env.tester.quiet();
    accepted = tb.env.tester.accept_edge.size();
    tb_check(accepted == 0, $sformatf("%s: %0d stream beats accepted in LBIST mode", what, accepted
             ));
    tb_check(lbist_model.pass == golden_right, $sformatf(
             "%s: model outcome %b", what, lbist_model.pass));
  endtask

  initial begin
    cist_lbist_tb_run_cfg cfg;

    tb.begin_test("t_cmp_modes", 64'd91);
    tb.env.power_on();
    tb.env.tester.start();

    lbist_run("LBIST first", 1'b1);

    cfg = stream_cfg(MODE_COMPRESSION, 13, 3, 3, 2);
    random_headers(cfg, 10);
    stream_run(cfg, "compression", 20, 20, 4);

    cfg = stream_cfg(MODE_BYPASS, 5, 2, 0, 1);
    random_headers(cfg, 0);
    stream_run(cfg, "bypass", 20, 20, 4);

    cfg = stream_cfg(MODE_COMPRESSION, 6, 2, 0, 1);
    random_headers(cfg, 30);
    stream_run(cfg, "compression again", 0, 0, 1);

    lbist_run("LBIST last, wrong golden", 1'b0);
    lbist_run("LBIST last", 1'b1);
    tb_finish();
  end

endmodule
