// ============================================================================
// cist_ring_head_fv_sva.sv : verdict intake loss and order assertions
// ============================================================================

module cist_ring_head_fv_sva
  import cist_pkg::*;
#(
    localparam int COUNT_W = $clog2(INTAKE_DEPTH + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input flit_t                  flit_in,
    input logic                   push,
    input logic     [COUNT_W-1:0] intake_count,
    input logic                   verdict_valid,
    input logic                   verdict_ready,
    input verdict_t               verdict
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Returned verdicts by arrival number
  // ==========================================================================

  localparam int COPY_DEPTH = 2 * INTAKE_DEPTH;

  verdict_t               copy_q      [COPY_DEPTH];
  longint unsigned        arrival_at_q[COPY_DEPTH];
  int unsigned            ahead_q     [COPY_DEPTH];
  longint unsigned        cycle_q;
  int unsigned            stall_run_q;
  int unsigned            stall_max_q;
  logic            [63:0] signature_q;
  logic                   after_sig_q;
  int unsigned            arrived_q;
  int unsigned            taken_q;
  logic                   arrival;
  logic                   take;

  assign arrival = (flit_in.kind == FLIT_VMETA) && after_sig_q;
  assign take    = verdict_valid && verdict_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      after_sig_q <= 1'b0;
      arrived_q   <= 0;
      taken_q     <= 0;
      cycle_q     <= 0;
      stall_run_q <= 0;
      stall_max_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (verdict_valid && !verdict_ready) begin
        stall_run_q <= stall_run_q + 1;
        if (stall_run_q + 1 > stall_max_q) begin
          stall_max_q <= stall_run_q + 1;
        end
      end else begin
        stall_run_q <= 0;
      end
      after_sig_q <= (flit_in.kind == FLIT_VSIG);
      if (flit_in.kind == FLIT_VSIG) begin
        signature_q <= flit_in.data;
      end
      if (arrival) begin
        copy_q[arrived_q%COPY_DEPTH]       <= '{meta: flit_in.data, signature: signature_q};
        arrival_at_q[arrived_q%COPY_DEPTH] <= cycle_q;
        ahead_q[arrived_q%COPY_DEPTH]      <= int'(intake_count) - int'(take);
        arrived_q                          <= arrived_q + 1;
      end
      if (take) begin
        taken_q <= taken_q + 1;
      end
    end
  end

  // ==========================================================================
  // Nothing lost, duplicated or reordered
  // ==========================================================================

  a_pair_pushed :
  assert property (arrival |-> push)
  else $error("returned verdict not taken into the intake");

  a_intake_held :
  assert property (arrived_q - taken_q == 32'(intake_count))
  else
    $error(
        "intake holds %0d verdicts, %0d returned and not taken", intake_count, arrived_q - taken_q
    );

  // Each entry ahead and the verdict itself wait at most the longest stall
  // seen so far, plus the cycle in which they are taken.
  a_take_bound :
  assert property (take |-> cycle_q - arrival_at_q[taken_q%COPY_DEPTH]
                            <= longint'(ahead_q[taken_q%COPY_DEPTH] + 1) * (stall_max_q + 1))
  else
    $error("verdict waited %0d cycles in the intake", cycle_q - arrival_at_q[taken_q%COPY_DEPTH]);

  a_take_order :
  assert property (take |-> verdict == copy_q[taken_q%COPY_DEPTH])
  else $error("verdict taken out of arrival order");

endmodule

bind cist_ring_head cist_ring_head_fv_sva u_fv_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flit_in      (ring_in.flit),
    .push         (push),
    .intake_count (intake_count),
    .verdict_valid(verdict.valid),
    .verdict_ready(verdict.ready),
    .verdict      (verdict.verdict)
);
