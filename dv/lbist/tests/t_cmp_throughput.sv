// ============================================================================
// t_cmp_throughput.sv : beats per cycle on the stream ports
// ============================================================================

module t_cmp_throughput #(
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

  // Tester always valid and ready at SHIFT_DIV 1: the beats of each load
  // must move one per cycle in and out, three cycles apart
  function automatic real measured(cist_lbist_tb_run_cfg cfg, string what);
    real rate;
    rate = tb.env.tester.throughput(model.beats_per_pattern());
    tb.env.tester.check_latency(1'b1);
    tb_check(rate >= 1.0, $sformatf("%s: %0.3f beats per cycle within a load", what, rate));
    $display("%s: %0d beats per load, %0.3f beats per cycle in and out", what,
             model.beats_per_pattern(), rate);
    return rate;
  endfunction

  initial begin
    cist_lbist_tb_run_cfg cfg;
    real                  worst;
    real                  rate;

    tb.begin_test("t_cmp_throughput", 64'd111);
    tb.env.power_on();
    tb.env.tester.start();

    cfg           = stream_cfg(MODE_COMPRESSION, 64, 3, 4, 2);
    cfg.shift_div = 0;
    random_headers(cfg, 10);
    stream_run(cfg, "compression", 0, 0, 1);
    worst         = measured(cfg, "compression");

    cfg           = stream_cfg(MODE_BYPASS, 12, 2, 0, 2);
    cfg.shift_div = 0;
    random_headers(cfg, 0);
    stream_run(cfg, "bypass", 0, 0, 1);
    rate = measured(cfg, "bypass");
    if (rate < worst) worst = rate;

    $display("MEASURE throughput %0.3f", worst);
    tb_finish();
  end

endmodule
