// ============================================================================
// t_lbist_abort.sv : abort and revoke in every phase, causes during a release
// ============================================================================

module t_lbist_abort #(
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

  cist_lbist_tb_run_cfg        cfg;
  cist_lbist_ref_lbist         model;
  longint                      cycles_taken;
  longint                      load_end;
  longint                      run_end;
  longint                      g;
  logic                 [31:0] status;

  // A cause whose t0 is 'after' edges past the last shift pulse of a
  // completed run changes nothing, also before the compare at + 2
  task automatic cause_in_release(cut_e cut, int after, string what);
    longint t0;
    model = new(cfg);
    model.run();
    cfg.golden = model.misr;
    model.pass = 1'b1;
    tb.env.build_partition(cfg);
    tb.env.program_registers(cfg);
    tb.env.system.grant_delay_min = 5;
    tb.env.system.grant_delay_max = 5;
    tb.env.system.revoke_after = (cut == CUT_REVOKE) ? int'(run_end + after - 1) : -1;
    tb.env.start();
    g  = tb.env.start_edge + 4 + 5;
    t0 = g + run_end + after;
    case (cut)
      CUT_ABORT: begin
        tb.env.wait_edge(t0 - 4);
        tb.env.apb.write(REG_CMD, CMD_ABORT);
        tb_check(tb.env.apb.last_edge == t0 - 1, $sformatf(
                 "%s: abort completed at edge %0d, planned %0d", what, tb.env.apb.last_edge, t0 - 1
                 ));
      end
      CUT_RESET: begin
        tb.env.wait_edge(t0 - 1);
        tb.bus.rst_n = 1'b0;
        tb.env.cycles(3);
        tb.bus.rst_n = 1'b1;
      end
      default: ;
    endcase
    tb.env.wait_idle(status);
    if (cut == CUT_REVOKE)
      tb_check(tb.env.system.revoke_edges.size() > 0 && tb.env.system.revoke_edges[$] == t0,
               $sformatf("%s: revoke not at the planned edge %0d", what, t0));
    void'(tb.env.check_release(g + run_end, 1'b1, cfg.settle, cfg.reset_width, what));
    if (cut == CUT_RESET) tb.env.expect_status(status, 32'h200, what);
    else tb.env.expect_status(status, model.final_status(), what);
    tb.env.system.revoke_after = -1;
    tb.env.apb.write(REG_IRQ_STATUS, 32'h1);
  endtask

  initial begin
    tb.begin_test("t_lbist_abort", 64'd61);
    tb.env.power_on();

    cfg             = tb.env.new_cfg();
    cfg.chain_len   = 12;
    cfg.patterns    = 3;
    cfg.settle      = 3;
    cfg.reset_width = 6;
    cfg.train       = 3;
    cfg.test_point  = 1'b1;
    cfg.prpg_seed   = 64'h3141_5926_5358_9793;
    cfg.vary_lengths(tb.env.rng);
    load_end = 2 + cfg.settle + (cfg.chain_len + 1) * cfg.divider();
    run_end  = cfg.last_shift_offset();

    // Abort in every phase
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_WAIT, 0, "abort waiting for grant", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_GRANT, 0, "abort at the grant edge", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_AFTER, 1, "abort in setup", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_AFTER, 2 + cfg.settle - 1,
                         "abort before the first pulse", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_AFTER, 2 + cfg.settle + 4, "abort in the first load",
                         cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_AFTER, load_end + 1, "abort in the capture settle",
                         cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_AFTER, load_end + cfg.settle,
                         "abort at the first capture", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_AFTER, load_end + cfg.settle + 1, "abort mid-train",
                         cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_AFTER, load_end + cfg.pattern_cycles() + 3,
                         "abort in the second load", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_ABORT, CUT_AFTER, run_end - 2, "abort in the unload pass",
                         cycles_taken);

    // Revoke before and after the first pulse
    tb.env.interrupt_run(cfg, CUT_REVOKE, CUT_AFTER, 1, "revoke in setup", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_REVOKE, CUT_AFTER, 2 + cfg.settle + 6, "revoke in the first load",
                         cycles_taken);
    tb.env.interrupt_run(cfg, CUT_REVOKE, CUT_AFTER, load_end + cfg.settle + 1, "revoke mid-train",
                         cycles_taken);
    tb.env.interrupt_run(cfg, CUT_REVOKE, CUT_AFTER, load_end + cfg.settle + 2,
                         "revoke at the last train pulse", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_REVOKE, CUT_AFTER, run_end - 1, "revoke in the unload pass",
                         cycles_taken);

    // Causes after the last shift pulse are ignored
    cause_in_release(CUT_ABORT, 3, "abort during the release");
    cause_in_release(CUT_REVOKE, 3, "revoke during the release");
    cause_in_release(CUT_RESET, 3, "rst_ni during the release");
    cause_in_release(CUT_ABORT, 1, "abort after the last shift pulse, before the compare");
    cause_in_release(CUT_ABORT, 2, "abort at the compare");
    cause_in_release(CUT_REVOKE, 1, "revoke right after the last shift pulse");

    // A full run afterwards
    tb.env.system.grant_delay_min = 1;
    tb.env.system.grant_delay_max = 6;
    tb.env.run_lbist(cfg, "run after the aborts", model);

    tb_finish();
  end

endmodule
