// ============================================================================
// seq_fm_harness.svh : clock, links and units of the sequencer benches
// ============================================================================
// Included inside a bench module that imports seq_fm_tb_pkg and sets
// NUM_CLUSTERS.

// ============================================================================
// Clock, reset and links
// ============================================================================

logic clk = 1'b0;
logic rst_n = 1'b0;

always #1.5 clk = !clk;

always @(negedge clk) begin
  cycle++;
end

cist_ctl_if ctl_link ();
cist_desc_if desc_link ();
cist_fetch_if fetch_link ();
cist_ringctl_if ring_link ();
cist_fm_if fm_link ();
cist_verdict_if verdict_link ();
cist_log_if log_link ();
cist_clstat_if clstat[NUM_CLUSTERS] ();

// ============================================================================
// Units under test and register stand-in
// ============================================================================

cist_sequencer #(
    .NUM_CLUSTERS(NUM_CLUSTERS)
) u_sequencer (
    .clk_i (clk),
    .rst_ni(rst_n),
    .ctl   (ctl_link),
    .desc  (desc_link),
    .fetch (fetch_link),
    .ring  (ring_link),
    .fm    (fm_link),
    .clstat(clstat)
);

cist_fault_mgr #(
    .NUM_CLUSTERS(NUM_CLUSTERS)
) u_fault_mgr (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .verdict(verdict_link),
    .fm     (fm_link),
    .log    (log_link)
);

seq_fm_regs u_regs (
    .clk_i (clk),
    .rst_ni(rst_n),
    .ctl   (ctl_link),
    .desc  (desc_link),
    .log   (log_link)
);

// ============================================================================
// Run control
// ============================================================================

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

// Polls a count once a cycle, failing after limit cycles
task automatic wait_for(ref int count, input int target, input int limit, input string what,
                        input string missing = "not seen");
  int waited = 0;
  while ((count < target) && (waited < limit)) begin
    @(posedge clk);
    waited++;
  end
  if (count < target) begin
    fail($sformatf("%s: %s within %0d cycles", what, missing, limit));
  end
endtask

task automatic finish_run(string name);
  if (errors == 0) begin
    $display("PASS %s", name);
    $finish;
  end else begin
    $display("%0d errors", errors);
    $display("FAIL %s", name);
    $fatal(1, "FAIL %s", name);
  end
endtask
