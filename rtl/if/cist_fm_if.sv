// ============================================================================
// cist_fm_if.sv : sequencer to fault manager
// ============================================================================

interface cist_fm_if;
  import cist_pkg::*;

  // Epoch control
  logic                  epoch_open;       // pulse: clear the new current map
  logic [EPOCH_W-1:0]    epoch_tag;
  logic                  open_done;        // pulse: clear finished
  logic                  epoch_close;      // pulse: swap maps after intake drained
  logic                  close_done;       // pulse
  logic                  accepting;        // epoch open, verdicts taken

  // Need mask read: passed cores of a snippet in the current map
  logic                  need_req;
  logic [SNIP_W-1:0]     need_snippet;
  logic                  need_gnt;
  logic                  need_rvalid;
  logic [MAX_CORES-1:0]  need_passed;

  // Retry queue
  logic                  retry_valid;
  logic [SNIP_W-1:0]     retry_snippet;
  logic                  retry_pop;        // pulse: taken for a window
  logic                  retry_drop;       // pulse with pop: dropped, logged

  logic                  idle;             // nothing queued or in progress

  modport seq (
    output epoch_open, epoch_tag, epoch_close, need_req, need_snippet, retry_pop, retry_drop,
    input  open_done, close_done, accepting, need_gnt, need_rvalid, need_passed,
    input  retry_valid, retry_snippet, idle
  );

  modport fm (
    input  epoch_open, epoch_tag, epoch_close, need_req, need_snippet, retry_pop, retry_drop,
    output open_done, close_done, accepting, need_gnt, need_rvalid, need_passed,
    output retry_valid, retry_snippet, idle
  );
endinterface
