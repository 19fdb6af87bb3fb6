// ============================================================================
// cist_async_fifo_sva_tb.sv : random traffic for the dual-clock FIFO assertions
// ============================================================================

module cist_async_fifo_sva_tb;

  localparam int WIDTH = 8;
  localparam int DEPTH = 4;
  localparam int PUSHES = 6000;
  localparam int RESET_AT = PUSHES / 2;

  logic             wclk;
  logic             rclk;
  logic             rst_n;
  logic             push;
  logic [WIDTH-1:0] wdata;
  logic             full;
  logic             pop;
  logic [WIDTH-1:0] rdata;
  logic             empty;

  // Unrelated periods, so the pointers cross at every phase
  initial begin
    wclk = 1'b0;
    forever #1.5 wclk = ~wclk;
  end

  initial begin
    rclk = 1'b0;
    forever #2.3 rclk = ~rclk;
  end

  cist_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wclk_i (wclk),
      .wrst_ni(rst_n),
      .push_i (push),
      .wdata_i(wdata),
      .full_o (full),
      .rclk_i (rclk),
      .rrst_ni(rst_n),
      .pop_i  (pop),
      .rdata_o(rdata),
      .empty_o(empty)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  logic        [WIDTH-1:0] expected  [$];
  int unsigned             errors;
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             full_seen;
  bit                      resetting;

  // ==========================================================================
  // Write side
  // ==========================================================================

  initial begin
    void'($urandom(11));
    errors    = 0;
    pushes    = 0;
    full_seen = 0;
    resetting = 1'b1;
    rst_n     = 1'b0;
    push      = 1'b0;
    wdata     = '0;
    repeat (4) @(posedge rclk);
    @(negedge wclk);
    rst_n     = 1'b1;
    resetting = 1'b0;

    while (pushes < PUSHES) begin
      @(negedge wclk);
      if (full) full_seen++;
      push  = !full && ($urandom % 100 < 60);
      wdata = WIDTH'($urandom);
      @(posedge wclk);
      if (push) begin
        expected.push_back(wdata);
        pushes++;
      end

      // Both sides are reset together in mid-traffic, held over both clocks
      if (pushes == RESET_AT) begin
        @(negedge wclk);
        push      = 1'b0;
        resetting = 1'b1;
        rst_n     = 1'b0;
        repeat (3) @(posedge rclk);
        expected.delete();
        @(negedge wclk);
        rst_n     = 1'b1;
        resetting = 1'b0;
        pushes++;
      end
    end
    @(negedge wclk);
    push = 1'b0;
  end

  // ==========================================================================
  // Read side
  // ==========================================================================

  initial begin
    pops = 0;
    pop  = 1'b0;
    forever begin
      @(negedge rclk);
      pop = !resetting && !empty && ($urandom % 100 < 45);
      if (pop) begin
        pops++;
        if (expected.size() == 0 || rdata != expected[0]) begin
          errors++;
          $error("pop %0d: got %h", pops, rdata);
        end
        if (expected.size() != 0) void'(expected.pop_front());
      end
    end
  end

  // ==========================================================================
  // End
  // ==========================================================================

  initial begin
    wait (pushes >= PUSHES);
    repeat (50) @(posedge rclk);

    if (expected.size() != 0 || !empty) begin
      errors++;
      $error("%0d entries never came out", expected.size());
    end
    if (full_seen == 0 || pops < PUSHES / 2) begin
      errors++;
      $error("too little traffic: %0d pops, %0d full cycles", pops, full_seen);
    end

    if (errors == 0) begin
      $display("PASS async_fifo_sva");
    end else begin
      $display("FAIL async_fifo_sva");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
