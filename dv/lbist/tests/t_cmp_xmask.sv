// ============================================================================
// t_cmp_xmask.sv : unknown cells hidden by the pattern's mask
// ============================================================================

module t_cmp_xmask #(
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

  // Chain and cell of the X cell that is shown in some patterns, and of the
  // one that stays masked
  localparam int SHOWN_CHAIN = 37 % NUM_CHAINS;
  localparam int HIDDEN_CHAIN = 90 % NUM_CHAINS;
  localparam int PATTERNS = 4;

  // Pattern p unmasks the shown chain when bit p is set; the first unload
  // carries the state from before the run and stays masked
  localparam logic [PATTERNS:0] SHOWN = 5'b10100;

  function automatic int unknown_bits(int first, int count, int channel);
    int found;
    found = 0;
    for (int n = first; n < first + count; n++) if (!model.known_out[n][channel]) found++;
    return found;
  endfunction

  initial begin
    cist_lbist_tb_run_cfg cfg;
    int                   per_pattern;
    int                   xs;
    int                   shown_cell;
    int                   hidden_cell;

    tb.begin_test("t_cmp_xmask", 64'd41);
    tb.env.power_on();
    tb.env.tester.start();

    cfg                       = stream_cfg(MODE_COMPRESSION, 14, PATTERNS, 4, 2);
    cfg.lengths[SHOWN_CHAIN]  = cfg.chain_len;
    cfg.lengths[HIDDEN_CHAIN] = cfg.chain_len - 3;
    shown_cell                = 5;
    hidden_cell               = 2;
    cfg.add_fault(SHOWN_CHAIN, shown_cell, FAULT_X);
    cfg.add_fault(HIDDEN_CHAIN, hidden_cell, FAULT_X);

    // One capture pulse on every domain, so each X stays in its own cell
    random_headers(cfg, 5);
    for (int p = 0; p <= PATTERNS; p++) begin
      header_train[p] = 1;
      header_dom[p] = cfg.all_domains();
      header_mask[p][HIDDEN_CHAIN] = 1'b1;
      header_mask[p][SHOWN_CHAIN] = !SHOWN[p];
    end

    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    tb.env.tester.set_stalls(15, 15, 3);
    start_run();
    fork
      predict_at_grant(cfg);
      tb.env.tester.run(run_timeout(cfg, 30, 3));
    join
    finish_run(cfg, "run", 0);

    // The model must see the X exactly where the mask lets it through
    per_pattern = model.beats_per_pattern();
    for (int p = 1; p <= PATTERNS; p++) begin
      xs = 0;
      for (int k = 0; k < NUM_CHANNELS; k++) xs += unknown_bits(p * per_pattern, per_pattern, k);
      if (SHOWN[p])
        tb_check(xs == 1 && unknown_bits(p * per_pattern, per_pattern, SHOWN_CHAIN % NUM_CHANNELS
                 ) == 1, $sformatf(
                 "pattern %0d: model predicts %0d unknown output bits, expected one", p, xs));
      else
        tb_check(xs == 0, $sformatf("pattern %0d: %0d unknown output bits behind the mask", p, xs));
    end

    // Known bits were compared above, and unknown ones as X where the
    // simulator has four states
    $display("X cells in chains %0d and %0d, shown in patterns %b, %s", SHOWN_CHAIN, HIDDEN_CHAIN,
             SHOWN,
             tb.env.tester.four_state ? "X compared as X" : "two states, X bits not compared");
    tb_finish();
  end

endmodule
