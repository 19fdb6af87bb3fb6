// ============================================================================
// cist_lbist_resp_if.sv : response path links
// ============================================================================

interface cist_lbist_resp_if #(
  parameter int NUM_CHAINS   = 128,
  parameter int NUM_CHANNELS = 8,
  parameter int NUM_DOMAINS  = 2
);
  import cist_lbist_pkg::*;

  // Controller to datapath
  logic                    run_start;    // clear boundary registers, load seeds
  logic                    misr_en;      // compact on this shift pulse
  logic                    snap_take;    // push the signature as a snapshot

  // Response path to controller
  logic [MISR_W-1:0]       signature;
  logic [TRAIN_W-1:0]      hdr_train_m1;
  logic [NUM_DOMAINS-1:0]  hdr_domains;

  // Response path to stream port, one output beat per step
  logic                    out_valid;
  logic [NUM_CHANNELS-1:0] out_data;

  // Scan-out registers to the bypass chain
  logic [NUM_CHAINS-1:0]   chain_out;

  modport ctrl (
    output run_start, misr_en, snap_take,
    input  signature, hdr_train_m1, hdr_domains
  );

  modport resp (
    input  run_start, misr_en, snap_take,
    output signature, hdr_train_m1, hdr_domains, out_valid, out_data, chain_out
  );

  modport stream (input out_valid, out_data);

  modport decomp (input run_start, chain_out);
endinterface
