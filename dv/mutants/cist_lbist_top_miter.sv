// ============================================================================
// cist_lbist_top_miter.sv : subsystem with one mutated unit against the RTL
// ============================================================================

module cist_lbist_top_miter
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS   = 16,
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_DOMAINS  = 1,
    parameter int CHAIN_LEN_W  = 4,
    parameter int SNAP_DEPTH   = 2
) (
    input logic                    clk_i,
    input logic                    sys_rst_ni,
    input logic                    rst_ni,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [             2:0] pprot,
    input logic                    part_gnt,
    input logic [ NUM_DOMAINS-1:0] part_clk_en,
    input logic [  NUM_CHAINS-1:0] scan_out,
    input logic                    sin_valid,
    input logic [NUM_CHANNELS-1:0] sin_data,
    input logic                    sout_ready
);

  typedef struct packed {
    logic                    pready;
    logic [31:0]             prdata;
    logic                    pslverr;
    logic                    irq;
    logic                    part_req;
    logic                    part_iso;
    logic                    part_rst_n;
    logic                    test_point_en;
    logic [NUM_DOMAINS-1:0]  part_clk;
    logic                    scan_en;
    logic [NUM_CHAINS-1:0]   scan_in;
    logic                    sin_ready;
    logic                    sout_valid;
    logic [NUM_CHANNELS-1:0] sout_data;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  // ==========================================================================
  // Both copies
  // ==========================================================================

  cist_lbist_top #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) u_gold (
      .clk_i          (clk_i),
      .sys_rst_ni     (sys_rst_ni),
      .rst_ni         (rst_ni),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (gold.pready),
      .prdata_o       (gold.prdata),
      .pslverr_o      (gold.pslverr),
      .irq_o          (gold.irq),
      .part_req_o     (gold.part_req),
      .part_gnt_i     (part_gnt),
      .part_iso_o     (gold.part_iso),
      .part_rst_no    (gold.part_rst_n),
      .test_point_en_o(gold.test_point_en),
      .part_clk_en_i  (part_clk_en),
      .part_clk_o     (gold.part_clk),
      .scan_en_o      (gold.scan_en),
      .scan_in_o      (gold.scan_in),
      .scan_out_i     (scan_out),
      .sin_valid_i    (sin_valid),
      .sin_ready_o    (gold.sin_ready),
      .sin_data_i     (sin_data),
      .sout_valid_o   (gold.sout_valid),
      .sout_ready_i   (sout_ready),
      .sout_data_o    (gold.sout_data)
  );

  cist_lbist_top_mutant #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) u_mutant (
      .clk_i          (clk_i),
      .sys_rst_ni     (sys_rst_ni),
      .rst_ni         (rst_ni),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (mutant.pready),
      .prdata_o       (mutant.prdata),
      .pslverr_o      (mutant.pslverr),
      .irq_o          (mutant.irq),
      .part_req_o     (mutant.part_req),
      .part_gnt_i     (part_gnt),
      .part_iso_o     (mutant.part_iso),
      .part_rst_no    (mutant.part_rst_n),
      .test_point_en_o(mutant.test_point_en),
      .part_clk_en_i  (part_clk_en),
      .part_clk_o     (mutant.part_clk),
      .scan_en_o      (mutant.scan_en),
      .scan_in_o      (mutant.scan_in),
      .scan_out_i     (scan_out),
      .sin_valid_i    (sin_valid),
      .sin_ready_o    (mutant.sin_ready),
      .sin_data_i     (sin_data),
      .sout_valid_o   (mutant.sout_valid),
      .sout_ready_i   (sout_ready),
      .sout_data_o    (mutant.sout_data)
  );

  // ==========================================================================
  // APB4 requester rules
  // ==========================================================================

  logic started;

  cist_apb_requester_fv #(
      .ADDR_W(APB_ADDR_W)
  ) u_requester (
      .clk_i    (clk_i),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pready   (gold.pready),
      .started_o(started)
  );

  // Both resets are low in the first cycle, and every other input but the
  // APB4 requester's is free in every cycle, both resets included.
  always_comb begin
    if (!started) begin
      assume (!sys_rst_ni && !rst_ni);
    end
  end

  // ==========================================================================
  // Equal outputs
  // ==========================================================================

  always_comb begin
    if (started) begin
      assert (gold == mutant);
    end
  end

endmodule
