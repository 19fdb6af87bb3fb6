// ============================================================================
// cist_line_buf.sv : one-row snippet line buffer and row fetch
// ============================================================================

module cist_line_buf
  import cist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic buf_sel_i,
    input logic invalidate_i,

    // Row fetch
    input  logic                 fetch_i,
    input  logic [ROW_IDX_W-1:0] fetch_row_i,
    output logic                 busy_o,

    // Held row
    output logic                 valid_o,
    output logic [ROW_IDX_W-1:0] row_o,
    output logic [    ROW_W-1:0] data_o,

    // Row arriving this cycle
    output logic                 fill_o,
    output logic [ROW_IDX_W-1:0] fill_row_o,
    output logic [    ROW_W-1:0] fill_data_o,

    cist_bufrd_if.req_port bufrd
);

  // ==========================================================================
  // Request
  // ==========================================================================

  logic                 req_q;
  logic                 pending_q;
  logic                 sel_q;
  logic [ROW_IDX_W-1:0] req_row_q;
  logic                 start;
  logic                 arrive;

  assign busy_o = req_q || pending_q;
  assign start  = fetch_i && !busy_o && !invalidate_i;
  assign arrive = pending_q && bufrd.rvalid;

  // A row asked for before an invalidate is still collected, because the
  // request must be held until its grant, but it is not filled.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_q     <= 1'b0;
      pending_q <= 1'b0;
      sel_q     <= 1'b0;
      req_row_q <= '0;
    end else if (start) begin
      req_q     <= 1'b1;
      sel_q     <= buf_sel_i;
      req_row_q <= fetch_row_i;
    end else if (req_q && bufrd.gnt) begin
      req_q     <= 1'b0;
      pending_q <= 1'b1;
    end else if (arrive) begin
      pending_q <= 1'b0;
    end
  end

  assign bufrd.req     = req_q;
  assign bufrd.buf_sel = sel_q;
  assign bufrd.row     = req_row_q;

  // ==========================================================================
  // Line
  // ==========================================================================

  logic                 valid_q;
  logic [ROW_IDX_W-1:0] row_q;
  logic [    ROW_W-1:0] data_q;

  assign fill_o      = arrive && !invalidate_i;
  assign fill_row_o  = req_row_q;
  assign fill_data_o = bufrd.rdata;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      row_q   <= '0;
    end else if (invalidate_i) begin
      valid_q <= 1'b0;
    end else if (fill_o) begin
      valid_q <= 1'b1;
      row_q   <= req_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_o) begin
      data_q <= bufrd.rdata;
    end
  end

  assign valid_o = valid_q;
  assign row_o   = row_q;
  assign data_o  = data_q;

endmodule
