// ============================================================================
// cist_misr_chk.sv : compactor assertions
// ============================================================================

module cist_misr_chk
  import cist_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic                  run_i,
    input logic   [RETIRE_W-1:0] expected_i,
    input logic   [ CYCLE_W-1:0] limit_i,
    input logic   [         1:0] retire_valid,
    input logic                  store_valid_i,
    input logic                  done_o,
    input cause_e                cause_o,
    input logic   [        63:0] signature_o,
    input logic   [RETIRE_W-1:0] retired_o,
    input logic   [ CYCLE_W-1:0] cycles_o
);

  // ==========================================================================
  // Inputs
  // ==========================================================================

  a_no_clear_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(clear_i && run_i))
  else $error("compactor cleared during a run");

  // ==========================================================================
  // Outcome
  // ==========================================================================

  a_done_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && done_o && !clear_i |=> done_o && $stable(
      cause_o
  ) && $stable(
      signature_o
  ) && $stable(
      retired_o
  ) && $stable(
      cycles_o
  ))
  else $error("outcome changed after the run ended");

  // After a run ends or is aborted the count holds while the header of the
  // next binding may already be in place, so the bound holds only in a run.
  a_retired_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_i && !done_o |-> retired_o <= expected_i)
  else $error("more retires counted than expected");

  a_pass_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      done_o
  ) && (cause_o == CAUSE_PASS) |-> retired_o == expected_i)
  else $error("PASS below the expected retire count");

  a_hang_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      done_o
  ) && (cause_o == CAUSE_HANG) |-> (cycles_o >= limit_i))
  else $error("HANG before the cycle limit");

  a_never_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> cause_o != CAUSE_MISMATCH)
  else $error("compactor reported MISMATCH");

  a_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && clear_i |=> !done_o && (signature_o == '0) && (retired_o == '0) && (cycles_o == '0))
  else $error("clear left state behind");

  logic unused_inputs;
  assign unused_inputs = ^{store_valid_i, retire_valid};

endmodule

bind cist_misr cist_misr_chk u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .run_i        (run_i),
    .expected_i   (expected_i),
    .limit_i      (limit_i),
    .retire_valid (retire.valid),
    .store_valid_i(store_valid_i),
    .done_o       (done_o),
    .cause_o      (cause_o),
    .signature_o  (signature_o),
    .retired_o    (retired_o),
    .cycles_o     (cycles_o)
);
