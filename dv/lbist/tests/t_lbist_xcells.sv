// ============================================================================
// t_lbist_xcells.sv : unknown capture values, masked and unmasked
// ============================================================================

module t_lbist_xcells #(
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

  cist_lbist_tb_run_cfg        base;
  cist_lbist_tb_run_cfg        with_x;
  cist_lbist_ref_lbist         model;
  cist_lbist_ref_lbist         clean;
  logic                 [31:0] status;
  logic                 [63:0] signature;
  int                          chain;

  initial begin
    tb.begin_test("t_lbist_xcells", 64'd37);
    tb.env.power_on();

    base           = tb.env.new_cfg();
    base.chain_len = 8 < base.max_len ? 8 : base.max_len;
    base.patterns  = 16;
    base.settle    = 2;
    base.train     = 1;
    base.prpg_seed = 64'h0F0F_1234_8765_A5A5;
    base.misr_seed = 64'h1;
    base.vary_lengths(tb.env.rng);
    clean = new(base);
    clean.run();

    // Masked X cells in every domain: exact signature and a pass
    with_x = base.copy();
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      chain = domain + NUM_DOMAINS * (1 + domain);
      with_x.add_fault(chain, with_x.lengths[chain] - 1, FAULT_X);
      with_x.add_fault(chain + NUM_DOMAINS, 0, FAULT_X);
      with_x.chain_mask[chain] = 1'b1;
      with_x.chain_mask[chain+NUM_DOMAINS] = 1'b1;
    end
    tb.env.run_lbist(with_x, "masked X cells", model);
    tb_check(model.signature_known() && model.pass, "masked X cells expected to give a known pass");

    // One unmasked X cell: the signature is lost and the run must not pass
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      with_x = base.copy();
      chain  = domain + NUM_DOMAINS * 3;
      with_x.add_fault(chain, 0, FAULT_X);
      with_x.golden = clean.misr;
      model = new(with_x);
      model.run();
      tb_check(!model.signature_known(), "model expected to lose the signature to the X cell");

      tb.env.build_partition(with_x);
      tb.env.program_registers(with_x);
      tb.env.start();
      tb.env.wait_idle(status);
      tb.env.apb.read64(REG_SIG_LO, signature);
      tb_check(status[ST_DONE] === 1'b1 && status[ST_PASS] !== 1'b1, $sformatf(
               "unmasked X in domain %0d: STATUS %h, expected DONE without PASS", domain, status));
      tb_check(signature !== clean.misr, $sformatf(
               "unmasked X in domain %0d: signature %h equals the X-free one", domain, signature));
      $display("unmasked X at chain %0d cell 0: STATUS %h signature %h, X-free %h", chain, status,
               signature, clean.misr);
      tb.env.apb.write(REG_IRQ_STATUS, 32'h1);
    end

    // An X cell in a domain left out of the capture never captures
    if (NUM_DOMAINS > 1) begin
      with_x = base.copy();
      with_x.add_fault(1 + NUM_DOMAINS, 0, FAULT_X);
      with_x.domains = 1;
      tb.env.run_lbist(with_x, "X cell in an uncaptured domain", model);
      tb_check(model.signature_known(), "X cell of an uncaptured domain expected to stay out");
    end

    tb_finish();
  end

endmodule
