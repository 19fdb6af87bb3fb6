// ============================================================================
// seq_fm_fetch.sv : library fetch stand-in for the sequencer testbench
// ============================================================================

module seq_fm_fetch
  import cist_pkg::*;
  import seq_fm_tb_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
          cist_fetch_if.fetch fetch
);

  // ==========================================================================
  // Plan and record
  // ==========================================================================

  desc_status_e status_plan    [LIB_ENTRIES];
  bit           hold_plan      [LIB_ENTRIES];
  int           starts         [LIB_ENTRIES];
  int           abandons;
  int           start_order    [          $];
  longint       start_cycle    [          $];
  int           delay_min = 20;
  int           delay_max = 60;

  function automatic void clear();
    for (int i = 0; i < LIB_ENTRIES; i++) begin
      status_plan[i] = DESC_GOOD;
      hold_plan[i]   = 0;
      starts[i]      = 0;
    end
    abandons = 0;
    start_order.delete();
    start_cycle.delete();
  endfunction

  initial begin
    clear();
  end

  // ==========================================================================
  // Start and done
  // ==========================================================================

  // A held fetch waits for an image that never comes, as a wrapper fetch
  // does, and ends only when the sequencer abandons it.
  bit           busy;
  bit           held;
  int           left;
  desc_status_e result;
  desc_status_e status_in;

  always @(posedge clk_i) begin
    fetch.done_valid     <= 1'b0;
    fetch.done_abandoned <= 1'b0;
    if (!rst_ni) begin
      fetch.start_ready <= 1'b0;
      busy = 0;
    end else begin
      if (fetch.start_valid && fetch.start_ready) begin
        int snippet;
        if (busy) begin
          fail("fetch started while one is in progress");
        end
        snippet = addr_snip(fetch.desc.addr);
        starts[snippet]++;
        start_order.push_back(snippet);
        start_cycle.push_back(cycle);
        result    = status_plan[snippet];
        status_in = fetch.desc.status;
        held      = hold_plan[snippet];
        left      = $urandom_range(delay_min, delay_max);
        busy      = 1;
      end else if (busy && held) begin
        if (fetch.abandon) begin
          fetch.done_valid     <= 1'b1;
          fetch.done_status    <= status_in;
          fetch.done_abandoned <= 1'b1;
          abandons++;
          busy = 0;
        end
      end else if (busy) begin
        left--;
        if (left == 0) begin
          fetch.done_valid  <= 1'b1;
          fetch.done_status <= result;
          busy = 0;
        end
      end
      fetch.start_ready <= !busy && ($urandom_range(0, 1) == 0);
    end
  end

endmodule
