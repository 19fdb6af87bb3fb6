// ============================================================================
// cist_buf_bank.sv : snippet buffer bank with round-robin arbiter
// ============================================================================

module cist_buf_bank
  import cist_pkg::*;
  import cist_cluster_pkg::*;
#(
    parameter int BUFFER = 0,
    parameter int BANK   = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Read ports of the cluster
    input  logic [RD_PORTS-1:0]                req_i,
    input  logic [RD_PORTS-1:0]                buf_sel_i,
    input  logic [RD_PORTS-1:0][ROW_IDX_W-1:0] row_i,
    output logic [RD_PORTS-1:0]                gnt_o,
    output logic [   ROW_W-1:0]                rdata_o,

    // Ring writes
    input logic                 row_we_i,
    input logic                 fill_buf_i,
    input logic [ROW_IDX_W-1:0] row_idx_i,
    input logic [    ROW_W-1:0] row_data_i
);

  localparam logic BUF_SEL = 1'(BUFFER);
  localparam logic BANK_SEL = 1'(BANK);
  localparam int PORT_W = $clog2(RD_PORTS);

  logic [  RD_PORTS-1:0] bank_req;
  logic [  RD_PORTS-1:0] read_req;
  logic [    PORT_W-1:0] gnt_idx;
  logic                  bank_we;
  logic                  ram_req;
  logic [BANK_ROW_W-1:0] ram_addr;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      bank_req[p] = req_i[p] && (buf_sel_i[p] == BUF_SEL) && (row_i[p][0] == BANK_SEL);
    end
  end

  assign bank_we  = row_we_i && (fill_buf_i == BUF_SEL) && (row_idx_i[0] == BANK_SEL);

  // A ring write takes the cycle and holds every read back. Reset gates the
  // grants and the RAM enable so that no read is taken in any reset cycle.
  assign read_req = (rst_ni && !bank_we) ? bank_req : '0;

  cist_rr_arb #(
      .N(RD_PORTS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (read_req),
      .take_i   (read_req != '0),
      .gnt_o    (gnt_o),
      .gnt_idx_o(gnt_idx)
  );

  // ==========================================================================
  // RAM
  // ==========================================================================

  assign ram_req  = rst_ni && (bank_we || (read_req != '0));
  assign ram_addr = bank_we ? row_idx_i[ROW_IDX_W-1:1] : row_i[gnt_idx][ROW_IDX_W-1:1];

  cist_ram_1rw #(
      .WORDS(BANK_ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (bank_we),
      .addr_i (ram_addr),
      .wdata_i(row_data_i),
      .rdata_o(rdata_o)
  );

endmodule
