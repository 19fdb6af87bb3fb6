// ============================================================================
// cist_lbist_top.sv : logic BIST and scan-compression subsystem
// ============================================================================

module cist_lbist_top
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12,
    parameter int SNAP_DEPTH   = 8
) (
    input  logic                    clk_i,
    input  logic                    sys_rst_ni,
    input  logic                    rst_ni,

    // APB4 completer
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [            31:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [            31:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // Partition ownership
    output logic                    part_req_o,
    input  logic                    part_gnt_i,
    output logic                    part_iso_o,
    output logic                    part_rst_no,
    output logic                    test_point_en_o,

    // Partition clocks and scan chains
    input  logic [ NUM_DOMAINS-1:0] part_clk_en_i,
    output logic [ NUM_DOMAINS-1:0] part_clk_o,
    output logic                    scan_en_o,
    output logic [  NUM_CHAINS-1:0] scan_in_o,
    input  logic [  NUM_CHAINS-1:0] scan_out_i,

    // Tester stream
    input  logic                    sin_valid_i,
    output logic                    sin_ready_o,
    input  logic [NUM_CHANNELS-1:0] sin_data_i,
    output logic                    sout_valid_o,
    input  logic                    sout_ready_i,
    output logic [NUM_CHANNELS-1:0] sout_data_o
);

  localparam int HDR_BEATS   = header_beats(NUM_CHAINS, NUM_CHANNELS, NUM_DOMAINS);
  localparam int HDR_INDEX_W = (HDR_BEATS > 1) ? $clog2(HDR_BEATS) : 1;

  // ==========================================================================
  // Resets
  // ==========================================================================

  // The subsystem logic also restarts with the chip. The clock controller and
  // the boundary see sys_rst_ni only and take rst_ni as data.
  logic sub_rst_n;

  assign sub_rst_n = rst_ni && sys_rst_ni;

  // ==========================================================================
  // Links
  // ==========================================================================

  cist_apb_if #(.ADDR_W(APB_ADDR_W)) apb ();

  cist_lbist_cfg_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W)
  ) cfg ();

  cist_lbist_stat_if #(.SNAP_DEPTH(SNAP_DEPTH)) stat ();

  cist_lbist_own_if own ();

  cist_lbist_clk_if #(.NUM_DOMAINS(NUM_DOMAINS)) clk_link ();

  cist_lbist_beat_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .HDR_INDEX_W (HDR_INDEX_W)
  ) beat ();

  cist_lbist_resp_if #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS)
  ) resp_link ();

  // APB pins
  assign apb.psel    = psel_i;
  assign apb.penable = penable_i;
  assign apb.pwrite  = pwrite_i;
  assign apb.paddr   = paddr_i;
  assign apb.pwdata  = pwdata_i;
  assign apb.pstrb   = pstrb_i;
  assign apb.pprot   = pprot_i;
  assign pready_o    = apb.pready;
  assign prdata_o    = apb.prdata;
  assign pslverr_o   = apb.pslverr;

  // ==========================================================================
  // Register file
  // ==========================================================================

  cist_lbist_regfile #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) u_regfile (
      .clk_i (clk_i),
      .rst_ni(sub_rst_n),
      .apb   (apb),
      .cfg   (cfg),
      .stat  (stat),
      .irq_o (irq_o)
  );

  // ==========================================================================
  // Controller
  // ==========================================================================

  cist_lbist_ctrl #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .HDR_INDEX_W (HDR_INDEX_W)
  ) u_ctrl (
      .clk_i (clk_i),
      .rst_ni(sub_rst_n),
      .cfg   (cfg),
      .stat  (stat),
      .own   (own),
      .clk   (clk_link),
      .beat  (beat),
      .resp  (resp_link)
  );

  // ==========================================================================
  // Partition domain: clock controller and boundary
  // ==========================================================================

  cist_lbist_occ #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_occ (
      .clk_i          (clk_i),
      .sys_rst_ni     (sys_rst_ni),
      .cfg            (cfg),
      .own            (own),
      .clk            (clk_link),
      .part_clk_en_i  (part_clk_en_i),
      .part_clk_o     (part_clk_o),
      .scan_en_o      (scan_en_o)
  );

  cist_lbist_boundary u_boundary (
      .clk_i          (clk_i),
      .sys_rst_ni     (sys_rst_ni),
      .rst_ni         (rst_ni),
      .cfg            (cfg),
      .own            (own),
      .stat           (stat),
      .part_req_o     (part_req_o),
      .part_gnt_i     (part_gnt_i),
      .part_iso_o     (part_iso_o),
      .part_rst_no    (part_rst_no),
      .test_point_en_o(test_point_en_o)
  );

  // ==========================================================================
  // Datapath
  // ==========================================================================

  cist_lbist_decomp #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_decomp (
      .clk_i    (clk_i),
      .rst_ni   (sub_rst_n),
      .cfg      (cfg),
      .clk      (clk_link),
      .beat     (beat),
      .resp     (resp_link),
      .scan_in_o(scan_in_o)
  );

  cist_lbist_resp #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .SNAP_DEPTH  (SNAP_DEPTH),
      .HDR_INDEX_W (HDR_INDEX_W)
  ) u_resp (
      .clk_i     (clk_i),
      .rst_ni    (sub_rst_n),
      .cfg       (cfg),
      .stat      (stat),
      .clk       (clk_link),
      .beat      (beat),
      .resp      (resp_link),
      .scan_out_i(scan_out_i)
  );

  cist_lbist_stream #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .HDR_INDEX_W (HDR_INDEX_W)
  ) u_stream (
      .clk_i       (clk_i),
      .rst_ni      (sub_rst_n),
      .beat        (beat),
      .resp        (resp_link),
      .stat        (stat),
      .sin_valid_i (sin_valid_i),
      .sin_ready_o (sin_ready_o),
      .sin_data_i  (sin_data_i),
      .sout_valid_o(sout_valid_o),
      .sout_ready_i(sout_ready_i),
      .sout_data_o (sout_data_o)
  );

endmodule
