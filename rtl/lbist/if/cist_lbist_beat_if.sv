// ============================================================================
// cist_lbist_beat_if.sv : stream beats between port, controller and datapath
// ============================================================================

interface cist_lbist_beat_if #(
  parameter int NUM_CHANNELS = 8,
  parameter int HDR_INDEX_W  = 5
);
  import cist_lbist_pkg::*;

  // Input stage to controller
  logic                    in_accept;    // an input beat is accepted this cycle
  logic                    held;         // the input stage holds a beat

  // Controller to stream port
  logic                    accept_en;    // input beats are due in this phase
  logic                    take;         // the held beat moves on this cycle
  beat_e                   take_kind;
  logic [HDR_INDEX_W-1:0]  take_index;   // header beat number
  logic                    flush;        // drop every beat in flight

  // Step stage to datapath, one cycle per beat
  logic                    step_valid;
  beat_e                   step_kind;
  logic [HDR_INDEX_W-1:0]  step_index;
  logic [NUM_CHANNELS-1:0] step_data;

  // Output side to controller
  logic                    out_accept;   // an output beat is taken by the tester
  logic                    out_idle;     // no beat in flight and the FIFO is empty

  modport ctrl (
    input  in_accept, held, out_accept, out_idle,
    output accept_en, take, take_kind, take_index, flush
  );

  modport stream (
    output in_accept, held, out_accept, out_idle,
    input  accept_en, take, take_kind, take_index, flush,
    output step_valid, step_kind, step_index, step_data
  );

  modport datapath (input step_valid, step_kind, step_index, step_data);
endinterface
