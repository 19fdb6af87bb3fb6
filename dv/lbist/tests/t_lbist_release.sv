// ============================================================================
// t_lbist_release.sv : worst release time over every cause and phase
// ============================================================================

module t_lbist_release #(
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

  localparam int NUM_PHASES = 9;

  cist_lbist_tb_run_cfg cfg;
  longint               cycles_taken;
  longint               worst        [         3];
  longint               load_end;
  longint               offsets      [NUM_PHASES];
  string                names        [NUM_PHASES];
  cut_e                 cut;
  string                cut_names    [         3] = '{"abort", "revoke", "rst_ni"};

  initial begin
    tb.begin_test("t_lbist_release", 64'd83);
    tb.env.power_on();

    for (int sizes = 0; sizes < 2; sizes++) begin
      cfg             = tb.env.new_cfg();
      cfg.chain_len   = 10;
      cfg.patterns    = 2;
      cfg.shift_div   = sizes == 0 ? 0 : 2;
      cfg.settle      = sizes == 0 ? 15 : 1;
      cfg.reset_width = sizes == 0 ? 16 : 4;
      cfg.train       = 4;
      cfg.prpg_seed   = {tb.env.rng.next()};
      cfg.vary_lengths(tb.env.rng);
      load_end = 2 + cfg.settle + (cfg.chain_len + 1) * cfg.divider();
      offsets = '{
          1,
          1 + cfg.settle,
          2 + cfg.settle + 3 * cfg.divider(),
          load_end,
          load_end + cfg.settle - 1,
          load_end + cfg.settle + 2,
          load_end + cfg.settle + 3,
          load_end + cfg.pattern_cycles() + 2,
          cfg.last_shift_offset() - 1
      };
      names = '{
          "setup",
          "before the first pulse",
          "load",
          "last shift of a load",
          "capture settle",
          "mid-train",
          "last train pulse",
          "second load",
          "unload pass"
      };

      for (int c = 0; c < 3; c++) begin
        cut = cut_e'(c);
        if (cut != CUT_REVOKE) begin
          tb.env.interrupt_run(
              cfg, cut, CUT_WAIT, 0, $sformatf(
              "%s waiting for grant, S %0d W %0d", cut_names[c], cfg.settle, cfg.reset_width),
              cycles_taken);
          if (cycles_taken > worst[c]) worst[c] = cycles_taken;
          tb.env.interrupt_run(
              cfg, cut, CUT_GRANT, 0, $sformatf(
              "%s at the grant edge, S %0d W %0d", cut_names[c], cfg.settle, cfg.reset_width),
              cycles_taken);
          if (cycles_taken > worst[c]) worst[c] = cycles_taken;
        end
        for (int p = 0; p < NUM_PHASES; p++) begin
          tb.env.interrupt_run(
              cfg, cut, CUT_AFTER, offsets[p], $sformatf(
              "%s in %s, S %0d W %0d", cut_names[c], names[p], cfg.settle, cfg.reset_width),
              cycles_taken);
          if (cycles_taken > worst[c]) worst[c] = cycles_taken;
        end
      end
    end

    foreach (worst[c]) $display("MEASURE release_worst_%s %0d", cut_names[c], worst[c]);
    $display("MEASURE release_worst %0d", tb.env.release_worst);
    tb_check(tb.env.release_worst <= RELEASE_BOUND, "release bound exceeded");
    tb_finish();
  end

endmodule
