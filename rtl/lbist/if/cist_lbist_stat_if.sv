// ============================================================================
// cist_lbist_stat_if.sv : status, signature and snapshot readout
// ============================================================================

interface cist_lbist_stat_if #(
  parameter int SNAP_DEPTH = 8
);
  import cist_lbist_pkg::*;

  localparam int SNAP_COUNT_W = $clog2(SNAP_DEPTH + 1);

  // Controller
  logic                    ctrl_busy;
  phase_e                  phase;
  logic                    end_valid;
  end_e                    end_kind;

  // Partition boundary
  logic                    part_free;

  // Stream port
  logic                    flushing;

  // Response path
  logic [MISR_W-1:0]       signature;
  logic [SNAP_COUNT_W-1:0] snap_count;
  logic                    snap_overflow;
  logic [MISR_W-1:0]       snap_head;
  logic                    snap_pop;

  modport regfile (
    input  ctrl_busy, phase, end_valid, end_kind, part_free, flushing, signature, snap_count,
    input  snap_overflow, snap_head,
    output snap_pop
  );

  modport ctrl (output ctrl_busy, phase, end_valid, end_kind);

  modport boundary (output part_free);

  modport stream (output flushing);

  modport resp (
    output signature, snap_count, snap_overflow, snap_head,
    input  snap_pop
  );
endinterface
