// ============================================================================
// cist_fifo_sva_tb.sv : random traffic for the flop FIFO assertions
// ============================================================================

module cist_fifo_sva_tb;

  localparam int WIDTH = 8;
  localparam int DEPTH = 3;
  localparam int CYCLES = 20000;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               clk;
  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] wdata;
  logic               full;
  logic               pop;
  logic [  WIDTH-1:0] rdata;
  logic               empty;
  logic [COUNT_W-1:0] count;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  cist_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push),
      .wdata_i(wdata),
      .full_o (full),
      .pop_i  (pop),
      .rdata_o(rdata),
      .empty_o(empty),
      .count_o(count)
  );

  // ==========================================================================
  // Stimulus and scoreboard
  // ==========================================================================

  logic        [WIDTH-1:0] expected    [$];
  int unsigned             errors;
  int unsigned             pops;
  int unsigned             full_cycles;

  initial begin
    void'($urandom(7));
    errors      = 0;
    pops        = 0;
    full_cycles = 0;
    rst_n       = 1'b0;
    push        = 1'b0;
    pop         = 1'b0;
    wdata       = '0;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Reset in mid-traffic once
      rst_n <= !(cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2);

      @(negedge clk);
      if (!rst_n) begin
        expected.delete();
        push = 1'b0;
        pop  = 1'b0;
      end else begin
        push  = !full && ($urandom % 100 < 55);
        pop   = !empty && ($urandom % 100 < 50);
        wdata = WIDTH'($urandom);
        if (full) full_cycles++;
        if (count != COUNT_W'(expected.size())) begin
          errors++;
          $error("count %0d, expected %0d", count, expected.size());
        end
        if (pop) begin
          pops++;
          if (expected.size() == 0 || rdata != expected[0]) begin
            errors++;
            $error("pop %0d: got %h", pops, rdata);
          end
          if (expected.size() != 0) void'(expected.pop_front());
        end
        if (push) expected.push_back(wdata);
      end

      @(posedge clk);
    end

    if (pops < CYCLES / 4 || full_cycles == 0) begin
      errors++;
      $error("too little traffic: %0d pops, %0d full cycles", pops, full_cycles);
    end

    if (errors == 0) begin
      $display("PASS fifo_sva");
    end else begin
      $display("FAIL fifo_sva");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
