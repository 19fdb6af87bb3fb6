// ============================================================================
// cist_ringctl_if.sv : sequencer to ring head
// ============================================================================

interface cist_ringctl_if;
  import cist_pkg::*;

  // Commands
  logic                  cmd_valid;
  logic                  cmd_ready;
  cmd_t                  cmd;
  logic                  cmd_back;         // pulse: a command flit came back to the head

  // Image framing
  logic                  img_valid;
  logic                  img_ready;
  img_start_t            img_start;
  logic [MAX_CORES-1:0]  img_need;
  logic                  img_end_sent;     // pulse: the end flit left the head
  logic                  img_end_good;

  // Upstream
  logic                  up_idle;          // no slot pair out, intake empty

  modport seq (
    output cmd_valid, cmd, img_valid, img_start, img_need,
    input  cmd_ready, cmd_back, img_ready, img_end_sent, img_end_good, up_idle
  );

  modport head (
    input  cmd_valid, cmd, img_valid, img_start, img_need,
    output cmd_ready, cmd_back, img_ready, img_end_sent, img_end_good, up_idle
  );
endinterface
