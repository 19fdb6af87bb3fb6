// ============================================================================
// cist_lbist_regfile_miter.sv : register file mutant against the RTL
// ============================================================================

module cist_lbist_regfile_miter
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS   = 16,
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_DOMAINS  = 1,
    parameter int CHAIN_LEN_W  = 4,
    parameter int SNAP_DEPTH   = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  ctrl_busy,
    input phase_e                phase,
    input logic                  end_valid,
    input end_e                  end_kind,
    input logic                  part_free,
    input logic                  flushing,
    input logic [    MISR_W-1:0] signature,
    input logic [           3:0] snap_count,
    input logic                  snap_overflow,
    input logic [    MISR_W-1:0] snap_head
);

  localparam int SNAP_COUNT_W = $clog2(SNAP_DEPTH + 1);

  cist_apb_if #(.ADDR_W(APB_ADDR_W)) apb_gold ();
  cist_apb_if #(.ADDR_W(APB_ADDR_W)) apb_mutant ();

  cist_lbist_cfg_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W)
  ) cfg_gold ();

  cist_lbist_cfg_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W)
  ) cfg_mutant ();

  cist_lbist_stat_if #(.SNAP_DEPTH(SNAP_DEPTH)) stat_gold ();
  cist_lbist_stat_if #(.SNAP_DEPTH(SNAP_DEPTH)) stat_mutant ();

  logic irq_gold;
  logic irq_mutant;

  // ==========================================================================
  // Shared inputs
  // ==========================================================================

  assign apb_gold.psel          = psel;
  assign apb_gold.penable       = penable;
  assign apb_gold.pwrite        = pwrite;
  assign apb_gold.paddr         = paddr;
  assign apb_gold.pwdata        = pwdata;
  assign apb_gold.pstrb         = pstrb;
  assign apb_gold.pprot         = pprot;
  assign apb_mutant.psel        = psel;
  assign apb_mutant.penable     = penable;
  assign apb_mutant.pwrite      = pwrite;
  assign apb_mutant.paddr       = paddr;
  assign apb_mutant.pwdata      = pwdata;
  assign apb_mutant.pstrb       = pstrb;
  assign apb_mutant.pprot       = pprot;

  assign stat_gold.ctrl_busy        = ctrl_busy;
  assign stat_gold.phase            = phase;
  assign stat_gold.end_valid        = end_valid;
  assign stat_gold.end_kind         = end_kind;
  assign stat_gold.part_free        = part_free;
  assign stat_gold.flushing         = flushing;
  assign stat_gold.signature        = signature;
  assign stat_gold.snap_count       = SNAP_COUNT_W'(snap_count);
  assign stat_gold.snap_overflow    = snap_overflow;
  assign stat_gold.snap_head        = snap_head;
  assign stat_mutant.ctrl_busy      = ctrl_busy;
  assign stat_mutant.phase          = phase;
  assign stat_mutant.end_valid      = end_valid;
  assign stat_mutant.end_kind       = end_kind;
  assign stat_mutant.part_free      = part_free;
  assign stat_mutant.flushing       = flushing;
  assign stat_mutant.signature      = signature;
  assign stat_mutant.snap_count     = SNAP_COUNT_W'(snap_count);
  assign stat_mutant.snap_overflow  = snap_overflow;
  assign stat_mutant.snap_head      = snap_head;

  // ==========================================================================
  // Both copies
  // ==========================================================================

  cist_lbist_regfile #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) u_gold (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .apb   (apb_gold),
      .cfg   (cfg_gold),
      .stat  (stat_gold),
      .irq_o (irq_gold)
  );

  cist_lbist_regfile_mutant #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) u_mutant (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .apb   (apb_mutant),
      .cfg   (cfg_mutant),
      .stat  (stat_mutant),
      .irq_o (irq_mutant)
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
      .pready   (apb_gold.pready),
      .started_o(started)
  );

  // The reset is low in the first cycle.
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // ==========================================================================
  // Equal outputs
  // ==========================================================================

  always_comb begin
    if (started) begin
      assert (apb_gold.pready == apb_mutant.pready);
      assert (apb_gold.prdata == apb_mutant.prdata);
      assert (apb_gold.pslverr == apb_mutant.pslverr);
      assert (irq_gold == irq_mutant);
      assert (stat_gold.snap_pop == stat_mutant.snap_pop);
      assert (cfg_gold.start == cfg_mutant.start && cfg_gold.abort == cfg_mutant.abort);
      assert (cfg_gold.mode == cfg_mutant.mode && cfg_gold.chain_len == cfg_mutant.chain_len);
      assert (cfg_gold.pattern_count == cfg_mutant.pattern_count);
      assert (cfg_gold.shift_div_m1 == cfg_mutant.shift_div_m1 && cfg_gold.settle == cfg_mutant.settle);
      assert (cfg_gold.reset_width == cfg_mutant.reset_width && cfg_gold.train_m1 == cfg_mutant.train_m1);
      assert (cfg_gold.domains == cfg_mutant.domains && cfg_gold.init_beats == cfg_mutant.init_beats);
      assert (cfg_gold.test_point_en == cfg_mutant.test_point_en);
      assert (cfg_gold.prpg_seed == cfg_mutant.prpg_seed && cfg_gold.misr_seed == cfg_mutant.misr_seed);
      assert (cfg_gold.golden == cfg_mutant.golden && cfg_gold.chain_mask == cfg_mutant.chain_mask);
      assert (cfg_gold.snap_en == cfg_mutant.snap_en && cfg_gold.snap_interval == cfg_mutant.snap_interval);
    end
  end

endmodule
