// ============================================================================
// cist_ring_head_fv.sv : ring head slot and intake proof harness
// ============================================================================

module cist_ring_head_fv
  import cist_pkg::*;
#(
    parameter  int RING_HOPS = 3,
    parameter  int READY_GAP = 0,
    parameter  bit HELPERS   = 1'b1,
    localparam int KEY_W     = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Sequencer
    input logic                       cmd_valid_i,
    input cmd_t                       cmd_i,
    input logic                       img_ctl_valid_i,
    input img_start_t                 img_start_i,
    input logic       [MAX_CORES-1:0] img_need_i,

    // Image words
    input logic        img_valid_i,
    input logic        img_last_i,
    input logic        img_good_i,
    input logic [63:0] img_data_i,

    // Stops on the ring
    input logic        take_slot_i,
    input logic [63:0] sig_i,
    input logic [63:0] meta_i,

    // Fault manager
    input logic verdict_ready_i,

    // Key of the marked verdict, held constant
    input logic [KEY_W-1:0] mark_i
);

  localparam int AGE_LIMIT = RING_HOPS + 2 + INTAKE_DEPTH * (READY_GAP + 1);
  localparam int AGE_W = $clog2(AGE_LIMIT + 2);
  localparam int GAP_W = $clog2(READY_GAP + 2);
  localparam int HOP_W = (RING_HOPS > 1) ? $clog2(RING_HOPS) : 1;
  localparam int COUNT_W = $clog2(INTAKE_DEPTH + 1);
  localparam int SLOT_W = $clog2(INTAKE_DEPTH);

  localparam logic [HOP_W-1:0] LAST_HOP = HOP_W'(RING_HOPS - 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  cist_ringctl_if ctl ();
  cist_img_if img ();
  cist_ring_if ring_out ();
  cist_ring_if ring_in ();
  cist_verdict_if intake ();

  cist_ring_head u_head (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ctl     (ctl),
      .img     (img),
      .ring_out(ring_out),
      .ring_in (ring_in),
      .verdict (intake)
  );

  assign ctl.cmd_valid = cmd_valid_i;
  assign ctl.cmd       = cmd_i;
  assign ctl.img_valid = img_ctl_valid_i;
  assign ctl.img_start = img_start_i;
  assign ctl.img_need  = img_need_i;
  assign img.valid     = img_valid_i;
  assign img.last      = img_last_i;
  assign img.good      = img_good_i;
  assign img.data      = img_data_i;
  assign intake.ready  = verdict_ready_i;

  // Head outputs that no property reads
  logic unused_outputs;

  assign unused_outputs = ^{ctl.cmd_ready, ctl.cmd_back, ctl.img_ready, ctl.img_end_sent,
                            ctl.img_end_good, ctl.up_idle, img.ready};

  // ==========================================================================
  // Ring model
  // ==========================================================================

  // One stop converts slot pairs, and the other hops only delay. Any set of
  // stops gives the head the same flit order, only later.
  flit_t [RING_HOPS-1:0] hop_q;
  logic                  meta_due_q;
  logic  [         63:0] sig_held_q;
  flit_t                 stop_out;
  logic                  send_sig;
  logic                  send_meta;

  assign send_sig  = (ring_out.flit.kind == FLIT_SLOT0) && take_slot_i && !meta_due_q;
  assign send_meta = (ring_out.flit.kind == FLIT_SLOT1) && meta_due_q;

  always_comb begin
    stop_out = ring_out.flit;
    if (send_sig) begin
      stop_out.kind = FLIT_VSIG;
      stop_out.data = sig_i;
    end else if (send_meta) begin
      stop_out.kind = FLIT_VMETA;
      stop_out.data = meta_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meta_due_q <= 1'b0;
      hop_q      <= '0;
    end else begin
      if (send_sig) begin
        meta_due_q <= 1'b1;
      end else if (send_meta) begin
        meta_due_q <= 1'b0;
      end
      hop_q <= {hop_q[RING_HOPS-2:0], stop_out};
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_sig) begin
      sig_held_q <= sig_i;
    end
  end

  assign ring_in.flit = hop_q[RING_HOPS-1];

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  // The proof starts in reset. The initial value exists for the solver only,
  // which has no other way to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic                   first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic                   rst_nq;
  flit_type_e             out_kind_q;
  logic       [KEY_W-1:0] mark_q;
  logic       [GAP_W-1:0] ready_gap_q;

  always_ff @(posedge clk_i) begin
    first_q    <= 1'b0;
    rst_nq     <= rst_ni;
    out_kind_q <= ring_out.flit.kind;
    mark_q     <= mark_i;
    if (!rst_ni || !intake.valid || intake.ready) begin
      ready_gap_q <= '0;
    end else if (ready_gap_q != '1) begin
      ready_gap_q <= ready_gap_q + 1'b1;
    end
  end

  logic settled;

  assign settled = !first_q && rst_nq && rst_ni;

  // ==========================================================================
  // Marked verdict
  // ==========================================================================

  // Verdicts are told apart by the end bits of both words. The head never
  // looks at the data, and the narrow key keeps the stored words out of the
  // proof.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KEY_W-1:0] key(input logic [63:0] meta, input logic [63:0] signature);
    return {meta[63], meta[0], signature[63], signature[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic inject;
  logic take;

  assign inject = send_meta && rst_ni && (key(meta_i, sig_held_q) == mark_i);
  assign take   = intake.valid && intake.ready;

  // The mark is followed from the hop that holds its VMETA into the intake,
  // where the entries ahead of it are counted.
  logic               a_ring_q;
  logic [  HOP_W-1:0] a_hop_q;
  logic               a_held_q;
  logic [COUNT_W-1:0] a_ahead_q;
  logic               a_gone_q;
  logic [  AGE_W-1:0] a_age_q;
  logic               a_arrive;
  logic               a_out;

  assign a_arrive = a_ring_q && (a_hop_q == LAST_HOP);
  assign a_out    = take && (key(intake.verdict.meta, intake.verdict.signature) == mark_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_ring_q  <= 1'b0;
      a_hop_q   <= '0;
      a_held_q  <= 1'b0;
      a_ahead_q <= '0;
      a_gone_q  <= 1'b0;
      a_age_q   <= '0;
    end else begin
      if (inject) begin
        a_ring_q <= 1'b1;
        a_hop_q  <= '0;
      end else if (a_arrive) begin
        a_ring_q  <= 1'b0;
        a_held_q  <= 1'b1;
        a_ahead_q <= u_head.intake_count - COUNT_W'(take);
      end else if (a_ring_q) begin
        a_hop_q <= a_hop_q + 1'b1;
      end

      if (a_held_q && take) begin
        if (a_ahead_q == '0) begin
          a_held_q <= 1'b0;
          a_gone_q <= 1'b1;
        end else begin
          a_ahead_q <= a_ahead_q - 1'b1;
        end
      end

      if ((a_ring_q || a_held_q) && (a_age_q != '1)) begin
        a_age_q <= a_age_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!first_q) begin
      assume (mark_i == mark_q);
    end

    // The marked verdict is sent once
    if (a_ring_q || a_held_q || a_gone_q) begin
      assume (!inject);
    end
  end

  // With READY_GAP set, the fault manager stalls at most that many cycles in a
  // row and the mark must come out within AGE_LIMIT cycles. Without it the
  // fault manager may stall for ever, which lets the intake fill.
  if (READY_GAP > 0) begin : g_fair
    always_comb begin
      if (intake.valid && (ready_gap_q >= GAP_W'(READY_GAP))) begin
        assume (verdict_ready_i);
      end
    end

    a_progress :
    assert property (@(posedge clk_i) !settled || (a_age_q <= AGE_W'(AGE_LIMIT)));
  end

  // ==========================================================================
  // Slot accounting
  // ==========================================================================

  a_reserve_bound :
  assert property (@(posedge clk_i)
    !settled || (32'(u_head.reserved_q) + 32'(u_head.intake_count) <= INTAKE_DEPTH));

  a_no_overflow :
  assert property (@(posedge clk_i) !(settled && u_head.push) || !u_head.intake_full);

  a_slot1_follows :
  assert property (@(posedge clk_i)
    !(settled && (out_kind_q == FLIT_SLOT0)) || (ring_out.flit.kind == FLIT_SLOT1));

  a_slot1_paired :
  assert property (@(posedge clk_i)
    !(settled && (ring_out.flit.kind == FLIT_SLOT1)) || (out_kind_q == FLIT_SLOT0));

  // ==========================================================================
  // Nothing lost, duplicated or reordered
  // ==========================================================================

  a_pushed :
  assert property (@(posedge clk_i) !(settled && a_arrive) || u_head.push);

  a_inside :
  assert property (@(posedge clk_i) !(settled && a_held_q) || (a_ahead_q < u_head.intake_count));

  a_at_head :
  assert property (@(posedge clk_i)
    !(settled && a_held_q && (a_ahead_q == '0))
    || (intake.valid && (key(
      intake.verdict.meta, intake.verdict.signature
  ) == mark_i)));

  a_once :
  assert property (@(posedge clk_i) !(settled && a_out) || (a_held_q && (a_ahead_q == '0)));

  // ==========================================================================
  // Invariants for the induction step
  // ==========================================================================

  if (HELPERS) begin : g_helpers
    logic [SLOT_W-1:0] a_slot;
    int                pairs_out;

    assign a_slot = u_head.u_intake.rd_ptr_q + SLOT_W'(a_ahead_q);

    // Slot pairs out on the ring, counted by their second flit
    always_comb begin
      pairs_out = int'(u_head.slot1_due_q) + int'(ring_out.flit.kind == FLIT_SLOT1);
      for (int hop = 0; hop < RING_HOPS; hop++) begin
        pairs_out += int'((hop_q[hop].kind == FLIT_SLOT1) || (hop_q[hop].kind == FLIT_VMETA));
      end
    end

    always_comb begin
      if (settled) begin
        // The head launches no verdict flit, and a pending VMETA sits right
        // behind its VSIG
        a_inv_launch :
        assert ((ring_out.flit.kind != FLIT_VSIG)
                               && (ring_out.flit.kind != FLIT_VMETA)
                               && (u_head.slot1_due_q == (ring_out.flit.kind == FLIT_SLOT0)));
        a_inv_meta_due : assert (meta_due_q == (hop_q[0].kind == FLIT_VSIG));
        a_inv_sig_seen : assert (!(ring_in.flit.kind == FLIT_VMETA) || u_head.sig_seen_q);
        a_inv_reserved : assert (int'(u_head.reserved_q) == pairs_out);
        a_inv_intake :
        assert (u_head.u_intake.wr_ptr_q
                               == u_head.u_intake.rd_ptr_q + SLOT_W'(u_head.intake_count));
        a_inv_count : assert (u_head.intake_count <= COUNT_W'(INTAKE_DEPTH));
        a_inv_track : assert (32'(a_ring_q) + 32'(a_held_q) + 32'(a_gone_q) <= 1);
        if (a_held_q) begin
          a_inv_slot :
          assert (key(
              u_head.u_intake.slots_q[a_slot][127:64], u_head.u_intake.slots_q[a_slot][63:0]
          ) == mark_i);
        end
        if (a_ring_q) begin
          a_inv_hop : assert ((a_hop_q <= LAST_HOP) && (hop_q[a_hop_q].kind == FLIT_VMETA));
          if (a_hop_q == LAST_HOP) begin
            a_inv_sig_head : assert (key(hop_q[a_hop_q].data, u_head.sig_q) == mark_i);
          end else begin
            a_inv_sig_ring : assert (key(hop_q[a_hop_q].data, hop_q[a_hop_q+1].data) == mark_i);
          end
        end
      end
    end

    // Every VMETA on the ring follows its VSIG
    for (genvar hop = 0; hop < RING_HOPS - 1; hop++) begin : g_pair
      always_comb begin
        if (settled && (hop_q[hop].kind == FLIT_VMETA)) begin
          a_inv_pair : assert (hop_q[hop+1].kind == FLIT_VSIG);
        end
      end
    end

    // Every held entry other than the mark's own slot has another key
    for (genvar slot = 0; slot < INTAKE_DEPTH; slot++) begin : g_slot
      logic [SLOT_W-1:0] place;

      assign place = SLOT_W'(slot) - u_head.u_intake.rd_ptr_q;

      always_comb begin
        if (settled && (COUNT_W'(place) < u_head.intake_count)
            && !(a_held_q && (SLOT_W'(slot) == a_slot))) begin
          a_inv_once :
          assert (key(
              u_head.u_intake.slots_q[slot][127:64], u_head.u_intake.slots_q[slot][63:0]
          ) != mark_i);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_mark_taken :
  cover property (@(posedge clk_i) settled && a_out && (u_head.intake_count > 2));

  c_intake_full :
  cover property (@(posedge clk_i) settled && u_head.intake_full);

  c_slot_back :
  cover property (@(posedge clk_i) settled && u_head.pair_back && (u_head.intake_count != '0));

endmodule
