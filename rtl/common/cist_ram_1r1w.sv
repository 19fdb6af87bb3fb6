// ============================================================================
// cist_ram_1r1w.sv : one-read one-write RAM, macro or flops
// ============================================================================

module cist_ram_1r1w #(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 128,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int MAX_FLOP_BITS = 4096;
  localparam int FILE_WIDTH = 64;

  // --------------------------------------------------------------------------
  // Flop array
  // --------------------------------------------------------------------------

  if (WORDS * WIDTH <= MAX_FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] words_q [WORDS];
    logic [WIDTH-1:0] rdata_q;

    // A read of the word being written returns the old contents
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        words_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= words_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

    // --------------------------------------------------------------------------
    // Register-file macros, 64 bits per macro
    // --------------------------------------------------------------------------

  end else if ((WORDS == 64 || WORDS == 128) && (WIDTH % FILE_WIDTH == 0)) begin : g_regfile

    localparam int SLICES = WIDTH / FILE_WIDTH;

    for (genvar s = 0; s < SLICES; s++) begin : g_slice

      if (WORDS == 64) begin : g_64x64

        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (raddr_i),
            .rdata_out(rdata_o[s*FILE_WIDTH+:FILE_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (we_i),
            .waddr_in (waddr_i),
            .wdata_in (wdata_i[s*FILE_WIDTH+:FILE_WIDTH]),
            .wmask_in ({FILE_WIDTH{1'b1}})
        );

      end else begin : g_128x64

        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (raddr_i),
            .rdata_out(rdata_o[s*FILE_WIDTH+:FILE_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (we_i),
            .waddr_in (waddr_i),
            .wdata_in (wdata_i[s*FILE_WIDTH+:FILE_WIDTH]),
            .wmask_in ({FILE_WIDTH{1'b1}})
        );

      end

    end

  end else begin : g_no_macro

    $error("cist_ram_1r1w: no macro for %0d x %0d bits", WORDS, WIDTH);

  end

endmodule
