// ============================================================================
// cist_ring_head.sv : distribution ring source and verdict intake
// ============================================================================

module cist_ring_head
  import cist_pkg::*;
#(
    // Unused, because the head never depends on the ring length
    /* verilator lint_off UNUSEDPARAM */
    parameter int NUM_CLUSTERS = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                clk_i,
    input logic                rst_ni,
          cist_ringctl_if.head ctl,
          cist_img_if.dst      img,
          cist_ring_if.tx      ring_out,
          cist_ring_if.rx      ring_in,
          cist_verdict_if.src  verdict
);

  localparam int COUNT_W = $clog2(INTAKE_DEPTH + 1);

  localparam logic [COUNT_W-1:0] INTAKE_ALL = COUNT_W'(INTAKE_DEPTH);

  typedef enum logic [1:0] {
    IMG_IDLE,
    IMG_NEED,
    IMG_DATA
  } img_state_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  img_state_e                 img_state_q;
  logic       [MAX_CORES-1:0] need_q;
  logic                       slot1_due_q;
  flit_t                      flit_q;
  flit_t                      flit_d;

  logic                       img_want;
  logic                       img_go;
  logic                       cmd_go;
  logic                       slot_go;
  logic                       end_go;

  logic       [  COUNT_W-1:0] reserved_q;
  logic                       batch_q;
  logic       [  COUNT_W-1:0] committed;
  logic       [  COUNT_W-1:0] intake_count;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       intake_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       intake_empty;
  logic                       pair_back;
  logic                       sig_seen_q;
  logic       [         63:0] sig_q;
  logic                       push;
  logic                       pop;

  // ==========================================================================
  // Launch choice
  // ==========================================================================

  // Priority: second slot flit, command, image stream, slot pair, IDLE
  assign img_want = ((img_state_q == IMG_IDLE) && ctl.img_valid)
                 || (img_state_q == IMG_NEED)
                 || ((img_state_q == IMG_DATA) && img.valid);

  assign cmd_go = !slot1_due_q && ctl.cmd_valid;
  assign img_go = !slot1_due_q && !ctl.cmd_valid && img_want;
  assign slot_go = !slot1_due_q && !ctl.cmd_valid && !img_want
                && (reserved_q == '0 || batch_q)
                && (committed < INTAKE_ALL);
  assign end_go = img_go && (img_state_q == IMG_DATA) && img.last;

  assign ctl.cmd_ready = cmd_go;
  assign ctl.img_ready = img_go && (img_state_q == IMG_IDLE);
  assign img.ready = img_go && (img_state_q == IMG_DATA);
  assign ctl.img_end_sent = end_go;
  assign ctl.img_end_good = img.good;

  always_comb begin
    flit_d.kind = FLIT_IDLE;
    flit_d.data = '0;
    if (slot1_due_q) begin
      flit_d.kind = FLIT_SLOT1;
    end else if (cmd_go) begin
      flit_d.kind = FLIT_CMD;
      flit_d.data = ctl.cmd;
    end else if (img_go) begin
      unique case (img_state_q)
        IMG_IDLE: begin
          flit_d.kind = FLIT_IMG_START;
          flit_d.data = ctl.img_start;
        end
        IMG_NEED: begin
          flit_d.kind = FLIT_IMG_NEED;
          flit_d.data = need_q;
        end
        default: begin
          if (img.last) begin
            flit_d.kind = FLIT_IMG_END;
            flit_d.data = 64'(img.good);
          end else begin
            flit_d.kind = FLIT_IMG_DATA;
            flit_d.data = img.data;
          end
        end
      endcase
    end else if (slot_go) begin
      flit_d.kind = FLIT_SLOT0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flit_q      <= '{kind: FLIT_IDLE, data: '0};
      slot1_due_q <= 1'b0;
    end else begin
      flit_q      <= flit_d;
      slot1_due_q <= slot_go;
    end
  end

  assign ring_out.flit = flit_q;

  // ==========================================================================
  // Image framing
  // ==========================================================================

  // The need mask is held from START, since the sequencer may move on
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      img_state_q <= IMG_IDLE;
      need_q      <= '0;
    end else if (img_go) begin
      unique case (img_state_q)
        IMG_IDLE: begin
          img_state_q <= IMG_NEED;
          need_q      <= ctl.img_need;
        end
        IMG_NEED: img_state_q <= IMG_DATA;
        default: begin
          if (img.last) begin
            img_state_q <= IMG_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Returning flits
  // ==========================================================================

  assign pair_back    = (ring_in.flit.kind == FLIT_SLOT1);
  assign push         = (ring_in.flit.kind == FLIT_VMETA) && sig_seen_q;
  assign ctl.cmd_back = (ring_in.flit.kind == FLIT_CMD);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sig_seen_q <= 1'b0;
    end else begin
      sig_seen_q <= (ring_in.flit.kind == FLIT_VSIG);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_in.flit.kind == FLIT_VSIG) begin
      sig_q <= ring_in.flit.data;
    end
  end

  // ==========================================================================
  // Slot reservations
  // ==========================================================================

  // Pairs go out in batches. A batch closes when its first pair returns, and
  // the next one opens only once every pair is back. Without the gap no
  // moment with all pairs home would come, and up_idle would never rise.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      batch_q <= 1'b0;
    end else if (pair_back || push) begin
      batch_q <= 1'b0;
    end else if (slot_go) begin
      batch_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + COUNT_W'(slot_go) - COUNT_W'(pair_back) - COUNT_W'(push);
    end
  end

  assign committed   = reserved_q + intake_count;

  assign ctl.up_idle = (reserved_q == '0) && intake_empty;

  // ==========================================================================
  // Verdict intake
  // ==========================================================================

  cist_fifo #(
      .WIDTH($bits(verdict_t)),
      .DEPTH(INTAKE_DEPTH)
  ) u_intake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .wdata_i({ring_in.flit.data, sig_q}),
      .full_o (intake_full),
      .pop_i  (pop),
      .rdata_o(verdict.verdict),
      .empty_o(intake_empty),
      .count_o(intake_count)
  );

  assign verdict.valid = !intake_empty;
  assign pop           = verdict.valid && verdict.ready;

endmodule
