// ============================================================================
// cist_lbist_clk_if.sv : shift and capture requests to the clock controller
// ============================================================================

interface cist_lbist_clk_if #(
  parameter int NUM_DOMAINS = 2
);
  import cist_lbist_pkg::*;

  // Controller to clock controller
  logic                   shift_req;    // one shift pulse wanted, data ready
  logic                   shift_last;   // the requested pulse ends the load
  logic                   capture;      // run a capture after the last pulse
  logic [TRAIN_W-1:0]     train_m1;     // held from the last request until
  logic [NUM_DOMAINS-1:0] domains;      // the capture ends

  // Clock controller to controller and datapath
  logic                   shift_gnt;    // request taken this cycle
  logic                   shift_pulse;  // stages advance at the end of this cycle
  logic                   capturing;    // from the last grant of a load until scan enable rises again

  modport ctrl (
    output shift_req, shift_last, capture, train_m1, domains,
    input  shift_gnt, shift_pulse, capturing
  );

  modport occ (
    input  shift_req, shift_last, capture, train_m1, domains,
    output shift_gnt, shift_pulse, capturing
  );

  modport datapath (input shift_pulse);
endinterface
