// ============================================================================
// t_cmp_reset.sv : subsystem reset alone in the middle of the stream
// ============================================================================

module t_cmp_reset #(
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

  // rst_ni low for a few cycles once 'after' input beats have gone in; the
  // stream must stay quiet from the edge that samples it until a new run
  task automatic reset_midway(mode_e mode, int after, string what);
    cist_lbist_tb_run_cfg        cfg;
    logic                 [31:0] status;
    int                          width;

    cfg = stream_cfg(mode, 16, 4, 2, 3);
    random_headers(cfg, 10);
    setup_run(cfg);
    model.random_run(header_mask, header_train, header_dom, beats_in);
    beats_out.delete();
    tb.env.tester.load(beats_in, beats_out);
    tb.env.tester.set_stalls(20, 20, 3);
    tb.env.start();
    fork
      tb.env.tester.run(run_timeout(cfg, 40, 3));
      begin
        while (tb.env.tester.accept_edge.size() < after) @(negedge tb.clk);
        tb.bus.rst_n = 1'b0;
        width = tb.env.rng.range(1, 5);
        repeat (width) begin
          @(negedge tb.clk);
          tb_check(tb.stream.sin_ready === 1'b0 && tb.stream.sout_valid === 1'b0, $sformatf(
                   "%s: stream ready %b valid %b in reset",
                   what,
                   tb.stream.sin_ready,
                   tb.stream.sout_valid
                   ));
        end
        tb.bus.rst_n = 1'b1;
        repeat (20) begin
          @(negedge tb.clk);
          tb_check(tb.stream.sin_ready === 1'b0 && tb.stream.sout_valid === 1'b0, $sformatf(
                   "%s: stream ready %b valid %b after reset",
                   what,
                   tb.stream.sin_ready,
                   tb.stream.sout_valid
                   ));
        end
        tb.env.tester.stop = 1'b1;
      end
    join
    tb.env.tester.quiet();

    // Registers and status are lost, the partition comes back after the release
    tb.env.wait_idle(status);
    tb.env.expect_status(status, 32'h1 << ST_PART_FREE, {what, " after rst_ni"});
    tb.env.apb.expect_read(REG_MODE, 32'h0, 32'hFFFF_FFFF, {what, ": MODE after rst_ni"});
    tb.env.apb.expect_read(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, {what, ": IRQ_STATUS after rst_ni"
                           });
    $display("%s: rst_ni low for %0d cycles after %0d of %0d beats", what, width, after,
             beats_in.size());

    // A new run from the first beat of its pattern set
    cfg = stream_cfg(mode, 9, 3, 1, 2);
    random_headers(cfg, 10);
    stream_run(cfg, {what, ", run after rst_ni"}, 20, 20, 3);
  endtask

  initial begin
    tb.begin_test("t_cmp_reset", 64'd81);
    tb.env.power_on();
    tb.env.tester.start();
    reset_midway(MODE_COMPRESSION, 40, "compression");
    reset_midway(MODE_BYPASS, 150, "bypass");
    tb_finish();
  end

endmodule
