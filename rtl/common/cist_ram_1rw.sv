// ============================================================================
// cist_ram_1rw.sv : single-port RAM, macro or flops
// ============================================================================

module cist_ram_1rw #(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int MAX_FLOP_BITS = 4096;

  // --------------------------------------------------------------------------
  // Flop array
  // --------------------------------------------------------------------------

  if (WORDS * WIDTH <= MAX_FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] words_q [WORDS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        words_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= words_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

    // --------------------------------------------------------------------------
    // Macros
    // --------------------------------------------------------------------------

  end else if (WORDS == 64 && WIDTH == 256) begin : g_64x256

    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else if (WORDS == 128 && WIDTH == 64) begin : g_128x64

    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else if (WORDS == 256 && WIDTH == 128) begin : g_256x128

    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else if (WORDS == 256 && WIDTH == 64) begin : g_256x64

    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else begin : g_no_macro

    $error("cist_ram_1rw: no macro for %0d x %0d bits", WORDS, WIDTH);

  end

endmodule
