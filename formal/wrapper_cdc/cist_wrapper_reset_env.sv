// ============================================================================
// cist_wrapper_reset_env.sv : clock edges and reset rules of the wrapper
// ============================================================================

// Read with the formal flow's own Verilog reader, which has a global clock.
// Either wrapper clock may rise, fall or hold in every step.

module cist_wrapper_reset_env (
    input  wire       clk_i,
    input  wire       wrck_i,
    input  wire       rst_ni,
    input  wire       wrst_ni,
    output wire       clk_rise,
    output wire       wrck_rise,
    output wire       wrst_release,
    output wire       both_reset,
    output reg        started,
    output wire [2:0] wrst_wrcks,
    output wire [2:0] wrst_clks
);

  // ==========================================================================
  // Clock edges
  // ==========================================================================

  reg clk_prev;
  reg wrck_prev;
  reg rst_prev;
  reg wrst_prev;

  always @($global_clock) begin
    clk_prev  <= clk_i;
    wrck_prev <= wrck_i;
    rst_prev  <= rst_ni;
    wrst_prev <= wrst_ni;
  end

  assign clk_rise     = !clk_prev && clk_i;
  assign wrck_rise    = !wrck_prev && wrck_i;
  assign wrst_release = wrst_ni && !wrst_prev;

  // ==========================================================================
  // Reset rules
  // ==========================================================================

  // Rising edges seen with each reset low, and whether both sides have been
  // reset since power-up. The initial values mark the first step for the
  // solver.
  reg [2:0] wrst_low_edges = 3'd0;
  reg [2:0] wrst_low_clks  = 3'd0;
  reg       rst_low_edge   = 1'b0;
  reg       rst_seen       = 1'b0;

  initial started = 1'b0;

  always @(posedge wrck_i) begin
    if (wrst_ni) begin
      wrst_low_edges <= 3'd0;
    end else if (wrst_low_edges != 3'd4) begin
      wrst_low_edges <= wrst_low_edges + 3'd1;
    end
  end

  always @(posedge clk_i) begin
    if (wrst_ni) begin
      wrst_low_clks <= 3'd0;
    end else if (wrst_low_clks != 3'd4) begin
      wrst_low_clks <= wrst_low_clks + 3'd1;
    end
  end

  always @(posedge clk_i) begin
    rst_low_edge <= !rst_ni;
    if (!rst_ni) begin
      rst_seen <= 1'b1;
    end
  end

  // Edge counts for the invariants of the crossing proof
  assign wrst_wrcks = wrst_low_edges;
  assign wrst_clks  = wrst_low_clks;

  assign both_reset = rst_seen && (wrst_low_edges == 3'd4);

  always @($global_clock) begin
    if (both_reset) begin
      started <= 1'b1;
    end
  end

  // Both sides start in reset and stay there until each clock has seen its
  // own reset. From then on a reset may be asserted at any step. It is
  // released only on a rising edge of its own clock, the wrapper reset after
  // four rising edges of wrck_i and four of clk_i with it low, and the manager
  // reset after one of clk_i.
  always @* begin
    if (!started && !both_reset) begin
      assume (!rst_ni && !wrst_ni);
    end
    if (wrst_release) begin
      assume (wrck_rise && wrst_low_edges == 3'd4 && wrst_low_clks == 3'd4);
    end
    if (rst_ni && !rst_prev) begin
      assume (clk_rise && rst_low_edge);
    end
  end

endmodule
