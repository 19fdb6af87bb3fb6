// ============================================================================
// t_byp_stuck.sv : bypass unload locates a stuck cell
// ============================================================================

module t_byp_stuck #(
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

  localparam int GROUP = NUM_CHAINS / NUM_CHANNELS;

  cist_lbist_ref_stream good;
  stream_beat_t         good_out[$];

  // Beat of an unload at which cell i of chain c reaches its channel: the
  // chains behind c in its group come first, each with its SI and SO, then
  // the SO of chain c and its cells from the scan-out end
  function automatic int unload_position(cist_lbist_tb_run_cfg cfg, int chain, int cell_index);
    int position;
    position = 0;
    for (int j = chain / NUM_CHANNELS + 1; j < GROUP; j++)
    position += cfg.lengths[chain%NUM_CHANNELS+j*NUM_CHANNELS] + 2;
    return position + 1 + cfg.lengths[chain] - 1 - cell_index;
  endfunction

  // Both models start from the partition's state at grant, the fault-free
  // one without the fault
  task automatic predict_both(cist_lbist_tb_run_cfg cfg);
    predict_at_grant(cfg);
    good.cells.copy_from(tb.partition.cells);
    good.cells.clear_faults();
    good.predict(beats_in, good_out);
  endtask

  task automatic diagnose(cist_lbist_tb_run_cfg cfg, int chain, int cell_index, fault_e kind);
    int           errors_before;
    int           per_pattern;
    int           expected_at;
    int           found;
    int           elsewhere;
    stream_beat_t seen;

    setup_run(cfg);
    good = new(cfg);
    good.prepare();
    random_headers(cfg, 0);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    tb.env.tester.set_stalls(10, 10, 3);
    errors_before = tb.env.tester.errors;
    start_run();
    fork
      predict_both(cfg);
      tb.env.tester.run(run_timeout(cfg, 20, 3));
    join
    finish_run(cfg, "bypass run", errors_before);

    // Differences from the fault-free unloads, each at the stuck cell's position
    per_pattern = model.beats_per_pattern();
    expected_at = unload_position(cfg, chain, cell_index);
    found       = 0;
    elsewhere   = 0;
    for (int n = per_pattern; n < tb.env.tester.received.size() && n < good_out.size(); n++) begin
      seen = stream_beat_t'(tb.env.tester.received[n]);
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        if (!good.known_out[n][k] || seen[k] === good_out[n][k]) continue;
        if (k == chain % NUM_CHANNELS && n % per_pattern == expected_at) begin
          found++;
          tb_check(seen[k] === (kind == FAULT_SA1), $sformatf(
                   "unload %0d: stuck cell reads %b", n / per_pattern, seen[k]));
        end else begin
          elsewhere++;
          if (elsewhere <= 5)
            tb_error($sformatf(
                     "unload %0d beat %0d channel %0d differs from the fault-free run",
                     n / per_pattern,
                     n % per_pattern,
                     k
                     ));
        end
      end
    end
    tb_check(found > 0, $sformatf("stuck cell %0d of chain %0d never seen", cell_index, chain));
    tb_check(elsewhere == 0, $sformatf("%0d differences away from the stuck cell", elsewhere));
    $display("%s at chain %0d cell %0d: seen in %0d of %0d unloads at beat %0d of channel %0d",
             kind.name(), chain, cell_index, found, cfg.patterns, expected_at,
             chain % NUM_CHANNELS);
  endtask

  initial begin
    cist_lbist_tb_run_cfg cfg;
    int                   chain;
    int                   cell_index;

    tb.begin_test("t_byp_stuck", 64'd61);
    tb.env.power_on();
    tb.env.tester.start();

    for (int r = 0; r < 4; r++) begin
      cfg         = stream_cfg(MODE_BYPASS, 7 + 2 * r, 6, 0, 1 + r);
      cfg.train   = 1;
      cfg.domains = cfg.all_domains();
      chain       = tb.env.rng.below(NUM_CHAINS);
      cell_index  = tb.env.rng.below(cfg.lengths[chain]);
      cfg.add_fault(chain, cell_index, (r % 2) ? FAULT_SA1 : FAULT_SA0);
      diagnose(cfg, chain, cell_index, (r % 2) ? FAULT_SA1 : FAULT_SA0);
    end
    tb_finish();
  end

endmodule
