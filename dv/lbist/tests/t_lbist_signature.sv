// ============================================================================
// t_lbist_signature.sv : signatures and pattern timing over LBIST settings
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

  // Settings of each run: L, P, SHIFT_DIV, S, N, domains, test points,
  // percentage of masked chains
  localparam int NUM_SETTINGS = 12;
  localparam int SETTINGS[NUM_SETTINGS][8] = '{
      '{12, 3, 0, 2, 1, 3, 0, 0},
      '{20, 4, 2, 3, 2, 1, 0, 10},
      '{7, 3, 15, 1, 4, 2, 1, 0},
      '{1, 2, 0, 1, 2, 3, 0, 0},
      '{15, 5, 0, 15, 3, 3, 1, 50},
      '{16, 4, 2, 5, 1, 3, 0, 20},
      '{2, 6, 0, 1, 1, 1, 1, 0},
      '{9, 12, 0, 3, 2, 2, 0, 5},
      '{5, 3, 2, 1, 3, 3, 1, 0},
      '{14, 2, 15, 15, 2, 3, 0, 0},
      '{100, 2, 0, 4, 2, 3, 0, 10},
      '{255, 1, 2, 2, 1, 3, 1, 0}
  };

  cist_lbist_tb_run_cfg cfg;
  cist_lbist_ref_lbist  model;
  cist_lbist_tb_rng     rng;

  // Pattern time on the ports: first shift pulse of load 2 minus that of load 1
  function automatic longint measured_pattern(cist_lbist_tb_run_cfg cfg);
    longint g, first, e;
    int shifts;
    g      = tb.env.trace.find_grant(tb.env.start_edge + 1);
    first  = -1;
    shifts = 0;
    for (e = g + 1; e <= tb.env.trace.last_edge(); e++) begin
      if (tb.env.trace.at(e).pulses == 0 || !tb.env.trace.at(e).scan_en) continue;
      if (first < 0) first = e;
      shifts++;
      if (shifts == cfg.chain_len + 3) return e - first;
    end
    return -1;
  endfunction

  initial begin
    longint period_seen;

    tb.begin_test("t_lbist_signature", 64'd11);
    tb.env.power_on();
    rng = tb.env.rng;

    for (int s = 0; s < NUM_SETTINGS; s++) begin
      cfg           = tb.env.new_cfg();
      cfg.chain_len = SETTINGS[s][0] < cfg.max_len ? SETTINGS[s][0] : cfg.max_len;
      cfg.patterns  = SETTINGS[s][1];
      cfg.shift_div = SETTINGS[s][2];
      cfg.settle    = SETTINGS[s][3];
      cfg.train     = SETTINGS[s][4];
      cfg.domains   = domain_vec_t'(SETTINGS[s][5]) & cfg.all_domains();
      if (cfg.domains == 0) cfg.domains = cfg.all_domains();
      cfg.test_point  = SETTINGS[s][6] != 0;
      cfg.reset_width = rng.range(4, 16);
      cfg.prpg_seed   = {rng.next()};
      cfg.misr_seed   = {rng.next()};
      cfg.vary_lengths(rng);
      for (int c = 0; c < NUM_CHAINS; c++) cfg.chain_mask[c] = rng.chance(SETTINGS[s][7]);
      tb.env.run_lbist(cfg, $sformatf("setting %0d", s), model);

      period_seen = measured_pattern(cfg);
      tb_check(
          period_seen == cfg.pattern_cycles(), $sformatf(
          "setting %0d: pattern took %0d cycles, expected %0d", s, period_seen, cfg.pattern_cycles()
          ));
      $display("MEASURE pattern_cycles D %0d L %0d S %0d N %0d: %0d, specified %0d", cfg.divider(),
               cfg.chain_len, cfg.settle, cfg.train, period_seen, cfg.pattern_cycles());
    end

    // Back-to-back runs with one setting give the same signature
    cfg = tb.env.new_cfg();
    cfg.chain_len = 10 < cfg.max_len ? 10 : cfg.max_len;
    cfg.patterns = 4;
    cfg.prpg_seed = 64'hFEED_0000_0000_0001;
    cfg.vary_lengths(rng);
    tb.env.run_lbist(cfg, "repeat 1", model);
    tb.env.run_lbist(cfg, "repeat 2", model);

    tb_finish();
  end

endmodule
