// ============================================================================
// cist_core_burst.sv : AXI beat address sequencer and window decode
// ============================================================================

module cist_core_burst
  import cist_pkg::*;
#(
    localparam int PAGE_W = ADDR_W - 12,
    localparam int OFFS_W = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Burst start
    input logic              start_i,
    input logic [ADDR_W-1:0] addr_i,
    input logic [       7:0] len_i,
    input logic [       2:0] size_i,
    input logic [       1:0] burst_i,

    // Windows
    input  logic [ADDR_W-1:0]    test_base_i,
    input  logic [ADDR_W-1:0]    scratch_base_i,
    input  logic [IMG_LEN_W-1:0] img_len_i,

    // Current beat
    input  logic              advance_i,
    output logic              active_o,
    output logic [ADDR_W-1:0] addr_o,
    output logic              last_o,
    output logic              scratch_o,
    output logic              image_o,
    output logic              incr_o,
    output logic              dword_o,
    output logic [       7:0] left_o
);

  // ==========================================================================
  // Burst registers
  // ==========================================================================

  logic              active_q;
  logic [PAGE_W-1:0] page_q;
  logic [OFFS_W-1:0] offs_q;
  logic [       7:0] left_q;
  logic [       1:0] burst_q;
  logic [       1:0] size_q;
  logic [       6:0] wrap_mask_q;
  logic              page_test_q;
  logic              page_scratch_q;

  logic [       1:0] size_clamped;
  logic [       6:0] size_mask;
  logic [       6:0] wrap_mask;

  // Wider beats than the 64-bit port are taken as 8-byte beats
  assign size_clamped = (size_i > 3'd3) ? 2'd3 : size_i[1:0];
  assign size_mask    = 7'((8'd1 << size_clamped) - 8'd1);
  assign wrap_mask    = 7'({3'b0, len_i[3:0]} << size_clamped) | size_mask;

  // ==========================================================================
  // Next beat
  // ==========================================================================

  logic [OFFS_W-1:0] step;
  logic [OFFS_W-1:0] aligned;
  logic [OFFS_W-1:0] incremented;
  logic [OFFS_W-1:0] offs_next;

  // Addresses advance inside the 4 KiB page only, as AXI forbids a burst to
  // cross it.
  assign step        = OFFS_W'(12'd1 << size_q);
  assign aligned     = offs_q & ~OFFS_W'((12'd1 << size_q) - 12'd1);
  assign incremented = aligned + step;

  always_comb begin
    unique case (burst_q)
      AXI_BURST_FIXED: offs_next = offs_q;
      AXI_BURST_WRAP: begin
        offs_next = (offs_q & ~OFFS_W'(wrap_mask_q)) | (incremented & OFFS_W'(wrap_mask_q));
      end
      default:         offs_next = incremented;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (advance_i && (left_q == 8'd0)) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      page_q         <= '0;
      offs_q         <= '0;
      left_q         <= '0;
      burst_q        <= AXI_BURST_INCR;
      size_q         <= '0;
      wrap_mask_q    <= '0;
      page_test_q    <= 1'b0;
      page_scratch_q <= 1'b0;
    end else if (start_i) begin
      page_q         <= addr_i[ADDR_W-1:12];
      offs_q         <= addr_i[11:0];
      left_q         <= len_i;
      burst_q        <= burst_i;
      size_q         <= size_clamped;
      wrap_mask_q    <= wrap_mask;
      page_test_q    <= (addr_i[ADDR_W-1:12] == test_base_i[ADDR_W-1:12]);
      page_scratch_q <= (addr_i[ADDR_W-1:12] == scratch_base_i[ADDR_W-1:12]);
    end else if (advance_i) begin
      offs_q <= offs_next;
      left_q <= left_q - 8'd1;
    end
  end

  // ==========================================================================
  // Window of the current beat
  // ==========================================================================

  // The scratch window wins where software makes the two windows overlap
  assign scratch_o = page_scratch_q && (offs_q[11:10] == scratch_base_i[11:10]);
  assign image_o   = page_test_q && ({1'b0, offs_q} < img_len_i) && !scratch_o;

  assign active_o  = active_q;
  assign addr_o    = {page_q, offs_q};
  assign last_o    = (left_q == 8'd0);
  assign incr_o    = (burst_q == AXI_BURST_INCR);
  assign dword_o   = (size_q == 2'd3);
  assign left_o    = left_q;

  // Both bases are aligned to their window size
  logic unused_base;
  assign unused_base = ^{test_base_i[11:0], scratch_base_i[9:0]};

endmodule
