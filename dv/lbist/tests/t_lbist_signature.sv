// ============================================================================
// t_lbist_signature.sv : signatures over a matrix of LBIST settings
// ============================================================================

module t_lbist_signature #(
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

  cist_lbist_tb_run_cfg cfg;
  cist_lbist_ref_lbist  model;

  initial begin
    tb.begin_test("t_lbist_signature", 64'd11);
    tb.env.power_on();

    cfg = tb.env.new_cfg();
    cfg.chain_len = 12;
    cfg.patterns = 3;
    cfg.prpg_seed = 64'h0123_4567_89AB_CDEF;
    cfg.misr_seed = 64'h5555_0000_AAAA_FFFF;
    cfg.vary_lengths(tb.env.rng);
    tb.env.run_lbist(cfg, "first", model);

    tb_finish();
  end

endmodule
