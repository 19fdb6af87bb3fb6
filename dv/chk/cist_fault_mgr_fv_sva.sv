// ============================================================================
// cist_fault_mgr_fv_sva.sv : pass map recording assertions
// ============================================================================

// The metadata words come whole, and only some of their fields are checked
/* verilator lint_off UNUSEDSIGNAL */
module cist_fault_mgr_fv_sva
  import cist_pkg::*;
#(
    parameter int NUM_CORES = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Verdict intake and epochs
    input logic                        verdict_valid,
    input logic                        verdict_ready,
    input verdict_meta_t               verdict_meta,
    input logic                        epoch_open,
    input logic          [EPOCH_W-1:0] epoch_tag,
    input logic                        accepting,

    // Update stage
    input logic          s1_update,
    input verdict_meta_t s1_meta,
    input logic          row_write
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Bits written in the open epoch
  // ==========================================================================

  logic [MAX_CORES-1:0] written_q   [LIB_ENTRIES];
  logic [  EPOCH_W-1:0] tag_q;
  logic                 take;
  logic                 pass_in;
  logic                 was_written;
  logic                 pass_in_q;

  assign take = verdict_valid && verdict_ready;
  assign pass_in = take && accepting && (verdict_meta.epoch == tag_q)
                   && (32'(verdict_meta.core) < NUM_CORES)
                   && ((verdict_meta.vclass == CLASS_PASS)
                       || (verdict_meta.vclass == CLASS_TRANSIENT));
  assign was_written = written_q[s1_meta.snippet][s1_meta.core];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || epoch_open) begin
      for (int row = 0; row < LIB_ENTRIES; row++) begin
        written_q[row] <= '0;
      end
    end else if (row_write) begin
      written_q[s1_meta.snippet][s1_meta.core] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q     <= '0;
      pass_in_q <= 1'b0;
    end else begin
      pass_in_q <= pass_in;
      if (epoch_open) begin
        tag_q <= epoch_tag;
      end
    end
  end

  // ==========================================================================
  // Recorded exactly once
  // ==========================================================================

  a_update_pass :
  assert property (s1_update == pass_in_q)
  else $error("map update differs from a pass of the open epoch");

  a_set_once :
  assert property (s1_update |-> row_write == !was_written)
  else
    $error(
        "core %0d snippet %0d: bit %s",
        s1_meta.core,
        s1_meta.snippet,
        was_written ? "set twice in one epoch" : "not recorded"
    );

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cist_fault_mgr cist_fault_mgr_fv_sva #(
    .NUM_CORES(NUM_CORES)
) u_fv_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .verdict_valid(verdict.valid),
    .verdict_ready(verdict.ready),
    .verdict_meta (verdict.verdict.meta),
    .epoch_open   (fm.epoch_open),
    .epoch_tag    (fm.epoch_tag),
    .accepting    (fm.accepting),
    .s1_update    (s1_update_q),
    .s1_meta      (s1_verdict_q.meta),
    .row_write    (row_write)
);
