// ============================================================================
// t_img_delivery.sv : 4 KiB image from the library port to every cluster
// ============================================================================

module t_img_delivery #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned BIG_INDEX = 250;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                           lib_path;
  int unsigned                     order        [           $];
  longint unsigned                 first_beat;
  longint unsigned                 first_request[NUM_CLUSTERS];
  longint unsigned                 last_cluster;
  int unsigned                     delivery;

  // First claim request of every cluster once the image has started to arrive
  logic            [NUM_CORES-1:0] req_q;

  always @(posedge tb.clk) begin
    if (first_beat == 0 && region_of(BIG_INDEX) != null)
      first_beat = region_of(BIG_INDEX).first_r_cycle;
    if (first_beat != 0)
      for (int unsigned c = 0; c < NUM_CORES; c++)
      if (tb.disp_claim_req[c] && !req_q[c] && first_request[c/4] == 0) first_request[c/4] = cycle;
    req_q <= tb.disp_claim_req;
  end

  function automatic bit all_requested();
    foreach (first_request[k]) if (first_request[k] == 0) return 0;
    return 1;
  endfunction

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_img_delivery", 64'd606, 64'd1_000_000);
    tb.load_library(lib_path);
    snippet_library.add(snippet_library.find(snippet_library.nth(0)).clone(BIG_INDEX, 4096));
    tb.power_on();
    foreach (first_request[k]) first_request[k] = 0;

    // The epoch opens on the 4 KiB image alone, with every core idle
    tb.configure(4000);
    tb.install(BIG_INDEX, BIG_INDEX);
    order = '{BIG_INDEX};
    tb.program_rotation(order);
    tb.open_epoch();
    while (!all_requested() && cycle < 200_000) tb.settle(10);

    last_cluster = 0;
    foreach (first_request[k]) begin
      tb_check(first_request[k] != 0, $sformatf("cluster %0d never asked for a core", k));
      if (first_request[k] > last_cluster) last_cluster = first_request[k];
    end
    delivery = int'(last_cluster - first_beat);
    $display("delivery: from the first library R beat of the 4096-byte image to the first claim");
    $display("delivery: request of the last of %0d clusters: %0d cycles", NUM_CLUSTERS, delivery);
    $display(
        "delivery: architecture figure %0d cycles, first image flit to the last cluster holding it",
        DELIVERY_BUDGET);

    tb.wait_epoch_closed(64'd500_000);
    tb.expect_all_passed(order);
    tb.check_results();
    tb.finish();
  end

endmodule
