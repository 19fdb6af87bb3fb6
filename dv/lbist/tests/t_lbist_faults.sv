// ============================================================================
// t_lbist_faults.sv : stuck-at and transition faults in every domain
// ============================================================================

module t_lbist_faults #(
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

  cist_lbist_tb_run_cfg base;
  cist_lbist_tb_run_cfg faulty;
  cist_lbist_ref_lbist  model;
  cist_lbist_ref_lbist  clean;
  fault_e               kinds  [4] = '{FAULT_SA0, FAULT_SA1, FAULT_STR, FAULT_STF};

  // A fault in the given domain that the model sees in the signature
  function automatic cist_lbist_tb_run_cfg detected_fault(cist_lbist_tb_run_cfg from, int domain,
                                                          fault_e kind);
    cist_lbist_tb_run_cfg candidate;
    cist_lbist_ref_lbist  trial;
    int                   chain;
    for (int attempt = 0; attempt < 40; attempt++) begin
      candidate = from.copy();
      chain     = domain + NUM_DOMAINS * tb.env.rng.below(NUM_CHAINS / NUM_DOMAINS);
      candidate.faults.delete();
      candidate.add_fault(chain, tb.env.rng.below(candidate.lengths[chain]), kind);
      trial = new(candidate);
      trial.run();
      if (trial.misr != clean.misr) return candidate;
    end
    tb_error($sformatf("no detectable %s fault found in domain %0d", kind.name(), domain));
    return from.copy();
  endfunction

  function automatic string fault_name(cist_lbist_tb_run_cfg cfg);
    return $sformatf(
        "%s at chain %0d cell %0d",
        cfg.faults[0].kind.name(),
        cfg.faults[0].chain,
        cfg.faults[0].position
    );
  endfunction

  initial begin
    tb.begin_test("t_lbist_faults", 64'd23);
    tb.env.power_on();

    base           = tb.env.new_cfg();
    base.chain_len = 10 < base.max_len ? 10 : base.max_len;
    base.patterns  = 8;
    base.settle    = 2;
    base.train     = 2;
    base.prpg_seed = 64'h9C3B_1E07_44D2_A5F1;
    base.misr_seed = 64'h0000_0000_0BAD_F00D;
    base.vary_lengths(tb.env.rng);
    clean = new(base);
    clean.run();

    // Every kind in every domain fails a two-pulse train
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      foreach (kinds[k]) begin
        faulty = detected_fault(base, domain, kinds[k]);
        tb.env.run_lbist(faulty, $sformatf("domain %0d %s", domain, fault_name(faulty)), model,
                         1'b1, base);
        tb_check(!model.pass, "faulty run expected to fail");
      end
    end

    // Transition faults pass with one pulse when the capture is not at speed
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      for (int k = 2; k < 4; k++) begin
        faulty       = detected_fault(base, domain, kinds[k]);
        faulty.train = 1;
        base.train   = 1;
        tb.env.run_lbist(faulty, $sformatf("one pulse, domain %0d %s", domain, fault_name(faulty)),
                         model, 1'b1, base);
        tb_check(model.pass, "transition fault on a one-pulse train expected to pass");
        base.train = 2;
      end
    end

    // A domain left out of the capture does not see its faults
    if (NUM_DOMAINS > 1) begin
      faulty         = detected_fault(base, 1, FAULT_SA1);
      faulty.domains = 1;
      base.domains   = 1;
      tb.env.run_lbist(faulty, {"domain 1 not captured, ", fault_name(faulty)}, model, 1'b1, base);
      tb_check(model.pass, "fault in an uncaptured domain expected to pass");
      base.domains = base.all_domains();
    end

    tb_finish();
  end

endmodule
