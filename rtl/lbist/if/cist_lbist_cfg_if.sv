// ============================================================================
// cist_lbist_cfg_if.sv : run configuration and commands
// ============================================================================

interface cist_lbist_cfg_if #(
  parameter int NUM_CHAINS  = 128,
  parameter int NUM_DOMAINS = 2,
  parameter int CHAIN_LEN_W = 12
);
  import cist_lbist_pkg::*;

  // Configuration, stable while the subsystem is busy
  mode_e                       mode;
  logic [CHAIN_LEN_W-1:0]      chain_len;
  logic [PATTERN_W-1:0]        pattern_count;
  logic [SHIFT_DIV_W-1:0]      shift_div_m1;
  logic [SETTLE_W-1:0]         settle;
  logic [RESET_WIDTH_W-1:0]    reset_width;
  logic [TRAIN_W-1:0]          train_m1;
  logic [NUM_DOMAINS-1:0]      domains;
  logic [INIT_BEATS_W-1:0]     init_beats;
  logic                        test_point_en;
  logic [RING_W-1:0]           prpg_seed;
  logic [MISR_W-1:0]           misr_seed;
  logic [MISR_W-1:0]           golden;
  logic [NUM_CHAINS-1:0]       chain_mask;
  logic                        snap_en;
  logic [SNAP_INTERVAL_W-1:0]  snap_interval;

  // Commands, one-cycle pulses. Start is issued only once accepted.
  logic                        start;
  logic                        abort;

  modport regfile (
    output mode, chain_len, pattern_count, shift_div_m1, settle, reset_width, train_m1, domains,
    output init_beats, test_point_en, prpg_seed, misr_seed, golden, chain_mask, snap_en,
    output snap_interval, start, abort
  );

  modport unit (
    input mode, chain_len, pattern_count, shift_div_m1, settle, reset_width, train_m1, domains,
    input init_beats, test_point_en, prpg_seed, misr_seed, golden, chain_mask, snap_en,
    input snap_interval, start, abort
  );
endinterface
