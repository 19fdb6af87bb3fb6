// ============================================================================
// cist_verdict.sv : per-core verdict classification and quarantine
// ============================================================================

module cist_verdict
  import cist_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic rst_ni,

    // Run result of the core slice
    input  logic                  result_valid_i,
    input  cause_e                result_cause_i,
    input  logic   [        63:0] result_sig_i,
    input  logic   [RETIRE_W-1:0] result_retired_i,
    input  logic   [ CYCLE_W-1:0] result_cycles_i,
    input  logic   [        63:0] golden_i,
    input  logic   [  SNIP_W-1:0] snippet_i,
    input  logic   [ EPOCH_W-1:0] epoch_i,
    output logic                  result_ack_o,

    // Ring commands
    input logic                    cmd_i,
    input cmd_op_e                 cmd_op_i,
    input logic    [CORE_ID_W-1:0] cmd_core_i,

    // Claim of the core
    input logic claimed_i,

    // Classified verdict
    output logic     fill_o,
    output verdict_t fill_verdict_o,
    output logic     busy_o,

    // Core domain state
    output logic quarantined_o,
    output logic quarantined_next_o
);

  localparam logic [CORE_ID_W-1:0] CORE = CORE_ID_W'(CORE_ID);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                  check_valid_q;
  logic                  check_match_q;
  cause_e                check_cause_q;
  logic   [        63:0] check_sig_q;
  logic   [RETIRE_W-1:0] check_retired_q;
  logic   [ CYCLE_W-1:0] check_cycles_q;
  logic   [  SNIP_W-1:0] check_snippet_q;
  logic   [ EPOCH_W-1:0] check_epoch_q;
  logic                  ack_q;

  logic                  passed;
  cause_e                cause;
  class_e                vclass;
  logic                  suspect_hit;

  logic                  cmd_here;
  logic                  quar_q;
  logic                  quar_d;
  logic                  clear_pending_q;
  logic                  clear_pending_d;
  logic                  suspect_valid_q;
  logic                  suspect_valid_d;
  logic   [  SNIP_W-1:0] suspect_snippet_q;
  logic   [  SNIP_W-1:0] suspect_snippet_d;

  // ==========================================================================
  // Signature check stage
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      ack_q         <= 1'b0;
    end else begin
      check_valid_q <= result_valid_i;
      ack_q         <= check_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      check_match_q   <= result_sig_i == golden_i;
      check_cause_q   <= result_cause_i;
      check_sig_q     <= result_sig_i;
      check_retired_q <= result_retired_i;
      check_cycles_q  <= result_cycles_i;
      check_snippet_q <= snippet_i;
      check_epoch_q   <= epoch_i;
    end
  end

  // ==========================================================================
  // Classification
  // ==========================================================================

  assign passed = (check_cause_q == CAUSE_PASS) && check_match_q;
  assign cause = ((check_cause_q == CAUSE_PASS) && !check_match_q) ? CAUSE_MISMATCH : check_cause_q;
  assign suspect_hit = suspect_valid_q && (suspect_snippet_q == check_snippet_q);

  always_comb begin
    if (passed) begin
      vclass = suspect_hit ? CLASS_TRANSIENT : CLASS_PASS;
    end else begin
      vclass = suspect_valid_q ? CLASS_PERMANENT : CLASS_FIRST;
    end
  end

  assign fill_o                      = check_valid_q;
  assign fill_verdict_o.signature    = check_sig_q;
  assign fill_verdict_o.meta.cycles  = check_cycles_q;
  assign fill_verdict_o.meta.retired = check_retired_q;
  assign fill_verdict_o.meta.vclass  = vclass;
  assign fill_verdict_o.meta.cause   = cause;
  assign fill_verdict_o.meta.epoch   = check_epoch_q;
  assign fill_verdict_o.meta.snippet = check_snippet_q;
  assign fill_verdict_o.meta.core    = CORE;

  assign busy_o                      = result_valid_i || check_valid_q;
  assign result_ack_o                = ack_q;

  // ==========================================================================
  // Suspect and quarantine
  // ==========================================================================

  assign cmd_here                    = cmd_i && (cmd_core_i == CORE);

  // A QUAR_CLR for a claimed core is held until the release, so eligibility
  // never rises under grant and a failure in the claim still counts the old
  // state. A later QUAR_SET cancels it. A verdict in the same cycle as a
  // command for this core is classified on the state before the command, and
  // its update is applied after the command's.
  always_comb begin
    quar_d            = quar_q;
    suspect_valid_d   = suspect_valid_q;
    suspect_snippet_d = suspect_snippet_q;
    clear_pending_d   = clear_pending_q;

    if (clear_pending_q && !claimed_i) begin
      quar_d          = 1'b0;
      suspect_valid_d = 1'b0;
      clear_pending_d = 1'b0;
    end

    if (cmd_here) begin
      unique case (cmd_op_i)
        CMD_QUAR_SET: begin
          quar_d          = 1'b1;
          clear_pending_d = 1'b0;
        end
        CMD_QUAR_CLR: begin
          if (claimed_i) begin
            clear_pending_d = 1'b1;
          end else begin
            quar_d          = 1'b0;
            suspect_valid_d = 1'b0;
          end
        end
        CMD_SUSPECT_CLR: begin
          suspect_valid_d = 1'b0;
        end
        default: begin
        end
      endcase
    end

    if (check_valid_q) begin
      unique case (vclass)
        CLASS_TRANSIENT: begin
          suspect_valid_d = 1'b0;
        end
        CLASS_FIRST: begin
          suspect_valid_d   = 1'b1;
          suspect_snippet_d = check_snippet_q;
        end
        CLASS_PERMANENT: begin
          quar_d = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      quar_q            <= 1'b0;
      suspect_valid_q   <= 1'b0;
      suspect_snippet_q <= '0;
      clear_pending_q   <= 1'b0;
    end else begin
      quar_q            <= quar_d;
      suspect_valid_q   <= suspect_valid_d;
      suspect_snippet_q <= suspect_snippet_d;
      clear_pending_q   <= clear_pending_d;
    end
  end

  assign quarantined_o      = quar_q;
  assign quarantined_next_o = quar_d;

endmodule
