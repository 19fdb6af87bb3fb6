// ============================================================================
// cist_core_iso_fv.sv : claim and isolation proof harness
// ============================================================================

module cist_core_iso_fv
  import cist_pkg::*;
#(
    parameter int RST_PULSE   = 3,
    parameter int DRAIN_LIMIT = 4,
    parameter int MAX_OUT     = 2,
    parameter int ACK_LATENCY = 2
) (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic mgr_rst_ni,

    // Dispatcher and cluster
    input logic claim_gnt_i,
    input logic job_req_i,
    input logic want_i,
    input logic quarantined_i,
    input logic active_buf_i,
    input logic result_ack_i,
    input logic init_done_i,
    input logic quiet_i,
    input logic run_done_i,

    // Core requests and response readiness
    input logic ci_ar_valid_i,
    input logic cd_ar_valid_i,
    input logic cd_aw_valid_i,
    input logic cd_w_valid_i,
    input logic cd_w_last_i,
    input logic ci_r_ready_i,
    input logic cd_r_ready_i,
    input logic cd_b_ready_i,

    // Network
    input logic ni_ar_ready_i,
    input logic ni_r_valid_i,
    input logic ni_r_last_i,
    input logic nd_ar_ready_i,
    input logic nd_r_valid_i,
    input logic nd_r_last_i,
    input logic nd_aw_ready_i,
    input logic nd_w_ready_i,
    input logic nd_b_valid_i,

    // Local targets
    input logic li_ar_ready_i,
    input logic li_r_valid_i,
    input logic li_r_last_i,
    input logic ld_ar_ready_i,
    input logic ld_r_valid_i,
    input logic ld_r_last_i,
    input logic ld_aw_ready_i,
    input logic ld_w_ready_i,
    input logic ld_b_valid_i
);

  localparam int OUT_W = $clog2(MAX_OUT + 1);
  localparam int AGE_W = $clog2(RST_PULSE + 3);

  localparam logic [OUT_W-1:0] OUT_MAX = OUT_W'(MAX_OUT);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  cist_axi_if core_i ();
  cist_axi_if core_d ();
  cist_axi_if net_i ();
  cist_axi_if net_d ();
  cist_axi_if loc_i ();
  cist_axi_if loc_d ();

  logic rst_ni;
  logic claim_req;
  logic core_rst_n;
  logic test_boot;
  logic result_valid;

  assign rst_ni = sys_rst_ni && mgr_rst_ni;

  // Binding, local target and compactor outputs play no part in the proof
  /* verilator lint_off PINCONNECTEMPTY */
  cist_core_iso u_iso (
      .clk_i           (clk_i),
      .sys_rst_ni      (sys_rst_ni),
      .rst_ni          (rst_ni),
      .rst_pulse_i     (PULSE_W'(RST_PULSE)),
      .drain_limit_i   (DRAIN_W'(DRAIN_LIMIT)),
      .core_i          (core_i),
      .core_d          (core_d),
      .net_i           (net_i),
      .net_d           (net_d),
      .loc_i           (loc_i),
      .loc_d           (loc_d),
      .claim_req_o     (claim_req),
      .claim_gnt_i     (claim_gnt_i),
      .job_req_i       (job_req_i),
      .core_rst_no     (core_rst_n),
      .core_test_boot_o(test_boot),
      .want_i          (want_i),
      .quarantined_i   (quarantined_i),
      .active_buf_i    (active_buf_i),
      .bind_o          (),
      .unbind_o        (),
      .bound_buf_o     (),
      .result_valid_o  (result_valid),
      .result_ack_i    (result_ack_i),
      .serve_o         (),
      .flush_o         (),
      .init_start_o    (),
      .init_done_i     (init_done_i),
      .quiet_i         (quiet_i),
      .misr_clear_o    (),
      .misr_run_o      (),
      .run_done_i      (run_done_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Port wiring
  // ==========================================================================

  // Payloads are constant because the unit only passes them through. The
  // last flags are the exception, since the counters follow them.

  // Core I port
  assign core_i.ar_id    = '0;
  assign core_i.ar_addr  = '0;
  assign core_i.ar_len   = '0;
  assign core_i.ar_size  = 3'd3;
  assign core_i.ar_burst = AXI_BURST_INCR;
  assign core_i.ar_lock  = 1'b0;
  assign core_i.ar_cache = '0;
  assign core_i.ar_prot  = '0;
  assign core_i.ar_valid = ci_ar_valid_i;
  assign core_i.r_ready  = ci_r_ready_i;
  assign core_i.aw_id    = '0;
  assign core_i.aw_addr  = '0;
  assign core_i.aw_len   = '0;
  assign core_i.aw_size  = '0;
  assign core_i.aw_burst = AXI_BURST_INCR;
  assign core_i.aw_lock  = 1'b0;
  assign core_i.aw_cache = '0;
  assign core_i.aw_prot  = '0;
  assign core_i.aw_valid = 1'b0;
  assign core_i.w_data   = '0;
  assign core_i.w_strb   = '0;
  assign core_i.w_last   = 1'b0;
  assign core_i.w_valid  = 1'b0;
  assign core_i.b_ready  = 1'b1;

  // Core D port
  assign core_d.ar_id    = '0;
  assign core_d.ar_addr  = '0;
  assign core_d.ar_len   = '0;
  assign core_d.ar_size  = 3'd3;
  assign core_d.ar_burst = AXI_BURST_INCR;
  assign core_d.ar_lock  = 1'b0;
  assign core_d.ar_cache = '0;
  assign core_d.ar_prot  = '0;
  assign core_d.ar_valid = cd_ar_valid_i;
  assign core_d.r_ready  = cd_r_ready_i;
  assign core_d.aw_id    = '0;
  assign core_d.aw_addr  = '0;
  assign core_d.aw_len   = '0;
  assign core_d.aw_size  = 3'd3;
  assign core_d.aw_burst = AXI_BURST_INCR;
  assign core_d.aw_lock  = 1'b0;
  assign core_d.aw_cache = '0;
  assign core_d.aw_prot  = '0;
  assign core_d.aw_valid = cd_aw_valid_i;
  assign core_d.w_data   = '0;
  assign core_d.w_strb   = '1;
  assign core_d.w_last   = cd_w_last_i;
  assign core_d.w_valid  = cd_w_valid_i;
  assign core_d.b_ready  = cd_b_ready_i;

  // Network I port
  assign net_i.ar_ready  = ni_ar_ready_i;
  assign net_i.r_id      = '0;
  assign net_i.r_data    = '0;
  assign net_i.r_resp    = AXI_RESP_OKAY;
  assign net_i.r_last    = ni_r_last_i;
  assign net_i.r_valid   = ni_r_valid_i;
  assign net_i.aw_ready  = 1'b0;
  assign net_i.w_ready   = 1'b0;
  assign net_i.b_id      = '0;
  assign net_i.b_resp    = AXI_RESP_OKAY;
  assign net_i.b_valid   = 1'b0;

  // Network D port
  assign net_d.ar_ready  = nd_ar_ready_i;
  assign net_d.r_id      = '0;
  assign net_d.r_data    = '0;
  assign net_d.r_resp    = AXI_RESP_OKAY;
  assign net_d.r_last    = nd_r_last_i;
  assign net_d.r_valid   = nd_r_valid_i;
  assign net_d.aw_ready  = nd_aw_ready_i;
  assign net_d.w_ready   = nd_w_ready_i;
  assign net_d.b_id      = '0;
  assign net_d.b_resp    = AXI_RESP_OKAY;
  assign net_d.b_valid   = nd_b_valid_i;

  // Local I target
  assign loc_i.ar_ready  = li_ar_ready_i;
  assign loc_i.r_id      = '0;
  assign loc_i.r_data    = '0;
  assign loc_i.r_resp    = AXI_RESP_OKAY;
  assign loc_i.r_last    = li_r_last_i;
  assign loc_i.r_valid   = li_r_valid_i;
  assign loc_i.aw_ready  = 1'b0;
  assign loc_i.w_ready   = 1'b0;
  assign loc_i.b_id      = '0;
  assign loc_i.b_resp    = AXI_RESP_OKAY;
  assign loc_i.b_valid   = 1'b0;

  // Local D target
  assign loc_d.ar_ready  = ld_ar_ready_i;
  assign loc_d.r_id      = '0;
  assign loc_d.r_data    = '0;
  assign loc_d.r_resp    = AXI_RESP_OKAY;
  assign loc_d.r_last    = ld_r_last_i;
  assign loc_d.r_valid   = ld_r_valid_i;
  assign loc_d.aw_ready  = ld_aw_ready_i;
  assign loc_d.w_ready   = ld_w_ready_i;
  assign loc_d.b_id      = '0;
  assign loc_d.b_resp    = AXI_RESP_OKAY;
  assign loc_d.b_valid   = ld_b_valid_i;

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  // The proof starts in reset. The initial value exists for the solver only,
  // which has no other way to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic sys_rst_nq;
  logic rst_nq;
  logic gnt_q;
  logic req_q;
  logic core_rst_nq;
  logic ci_ar_stall_q;
  logic cd_ar_stall_q;
  logic cd_aw_stall_q;
  logic cd_w_stall_q;
  logic cd_w_last_q;
  logic ni_ar_stall_q;
  logic nd_ar_stall_q;
  logic nd_aw_stall_q;
  logic nd_w_stall_q;
  logic nd_w_last_q;
  logic ni_r_stall_q;
  logic ni_r_last_q;
  logic nd_r_stall_q;
  logic nd_r_last_q;
  logic nd_b_stall_q;

  always_ff @(posedge clk_i) begin
    first_q       <= 1'b0;
    sys_rst_nq    <= sys_rst_ni;
    rst_nq        <= rst_ni;
    gnt_q         <= claim_gnt_i;
    req_q         <= claim_req;
    core_rst_nq   <= core_rst_n;
    ci_ar_stall_q <= core_i.ar_valid && !core_i.ar_ready;
    cd_ar_stall_q <= core_d.ar_valid && !core_d.ar_ready;
    cd_aw_stall_q <= core_d.aw_valid && !core_d.aw_ready;
    cd_w_stall_q  <= core_d.w_valid && !core_d.w_ready;
    cd_w_last_q   <= core_d.w_last;
    ni_ar_stall_q <= net_i.ar_valid && !net_i.ar_ready;
    nd_ar_stall_q <= net_d.ar_valid && !net_d.ar_ready;
    nd_aw_stall_q <= net_d.aw_valid && !net_d.aw_ready;
    nd_w_stall_q  <= net_d.w_valid && !net_d.w_ready;
    nd_w_last_q   <= net_d.w_last;
    ni_r_stall_q  <= net_i.r_valid && !net_i.r_ready;
    ni_r_last_q   <= net_i.r_last;
    nd_r_stall_q  <= net_d.r_valid && !net_d.r_ready;
    nd_r_last_q   <= net_d.r_last;
    nd_b_stall_q  <= net_d.b_valid && !net_d.b_ready;
  end

  // A cycle whose previous cycle is known and out of chip reset
  logic settled;

  assign settled = !first_q && sys_rst_nq && sys_rst_ni;

  // ==========================================================================
  // Network transactions
  // ==========================================================================

  logic ni_ar_take;
  logic ni_r_end;
  logic nd_ar_take;
  logic nd_r_end;
  logic nd_aw_take;
  logic nd_w_take;
  logic nd_w_end;
  logic nd_b_take;

  assign ni_ar_take = net_i.ar_valid && net_i.ar_ready;
  assign ni_r_end   = net_i.r_valid && net_i.r_ready && net_i.r_last;
  assign nd_ar_take = net_d.ar_valid && net_d.ar_ready;
  assign nd_r_end   = net_d.r_valid && net_d.r_ready && net_d.r_last;
  assign nd_aw_take = net_d.aw_valid && net_d.aw_ready;
  assign nd_w_take  = net_d.w_valid && net_d.w_ready;
  assign nd_w_end   = nd_w_take && net_d.w_last;
  assign nd_b_take  = net_d.b_valid && net_d.b_ready;

  // Reads owed per port, AW and last W beats awaiting B, W burst under way
  logic [OUT_W-1:0] ni_reads_q;
  logic [OUT_W-1:0] nd_reads_q;
  logic [OUT_W-1:0] aw_open_q;
  logic [OUT_W-1:0] w_open_q;
  logic             w_mid_q;

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      ni_reads_q <= '0;
      nd_reads_q <= '0;
      aw_open_q  <= '0;
      w_open_q   <= '0;
      w_mid_q    <= 1'b0;
    end else begin
      ni_reads_q <= ni_reads_q + OUT_W'(ni_ar_take) - OUT_W'(ni_r_end);
      nd_reads_q <= nd_reads_q + OUT_W'(nd_ar_take) - OUT_W'(nd_r_end);
      aw_open_q  <= aw_open_q + OUT_W'(nd_aw_take) - OUT_W'(nd_b_take);
      w_open_q   <= w_open_q + OUT_W'(nd_w_end) - OUT_W'(nd_b_take);
      if (nd_w_take) begin
        w_mid_q <= !net_d.w_last;
      end
    end
  end

  logic net_quiet;
  logic aw_owed;
  logic w_owed;

  assign net_quiet = (ni_reads_q == '0) && (nd_reads_q == '0) && (aw_open_q == '0)
                     && (w_open_q == '0) && !w_mid_q;

  // ==========================================================================
  // Drain traffic
  // ==========================================================================

  // Recorded per channel in the grant cycle and kept until its handshake
  logic grant_cycle;
  logic granted;
  logic drain_ni_ar_q;
  logic drain_nd_ar_q;
  logic drain_aw_q;
  logic drain_w_q;

  assign grant_cycle = claim_gnt_i && !gnt_q;
  assign granted     = claim_gnt_i && gnt_q;

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      drain_ni_ar_q <= 1'b0;
      drain_nd_ar_q <= 1'b0;
      drain_aw_q    <= 1'b0;
      drain_w_q     <= 1'b0;
    end else if (grant_cycle) begin
      drain_ni_ar_q <= net_i.ar_valid && !net_i.ar_ready;
      drain_nd_ar_q <= net_d.ar_valid && !net_d.ar_ready;
      drain_aw_q    <= net_d.aw_valid && !net_d.aw_ready;
      drain_w_q     <= net_d.w_valid && !net_d.w_ready;
    end else begin
      if (ni_ar_take) drain_ni_ar_q <= 1'b0;
      if (nd_ar_take) drain_nd_ar_q <= 1'b0;
      if (nd_aw_take) drain_aw_q <= 1'b0;
      if (nd_w_take) drain_w_q <= 1'b0;
    end
  end

  // An AW is owed once the network holds W beats beyond the AWs it took, and
  // W beats are owed to an AW the network took or that is being drained.
  assign aw_owed = (w_open_q > aw_open_q) || (w_mid_q && (w_open_q == aw_open_q));
  assign w_owed  = w_mid_q || (aw_open_q > w_open_q) || (drain_aw_q && (aw_open_q == w_open_q));

  // ==========================================================================
  // Abort tracking
  // ==========================================================================

  logic             abort_open_q;
  logic             abort_late_q;
  logic             abort_verdict_q;
  logic             ack_wait_q;
  logic [AGE_W-1:0] ack_age_q;
  logic [AGE_W-1:0] abort_age_q;
  logic             abort_now;

  assign abort_now = claim_req && claim_gnt_i && (job_req_i || !rst_ni) && !abort_open_q;

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      abort_open_q    <= 1'b0;
      abort_late_q    <= 1'b0;
      abort_verdict_q <= 1'b0;
      abort_age_q     <= '0;
    end else if (abort_now) begin
      abort_open_q    <= 1'b1;
      abort_late_q    <= test_boot;
      abort_verdict_q <= ack_wait_q || result_valid;
      abort_age_q  <= AGE_W'(1);
    end else if (abort_open_q) begin
      if (!claim_req) begin
        abort_open_q <= 1'b0;
      end else if (abort_age_q != '1) begin
        abort_age_q <= abort_age_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Verdict acknowledge
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_wait_q <= 1'b0;
      ack_age_q  <= '0;
    end else if (result_valid) begin
      ack_wait_q <= 1'b1;
      ack_age_q  <= AGE_W'(1);
    end else if (result_ack_i) begin
      ack_wait_q <= 1'b0;
    end else if (ack_wait_q) begin
      ack_age_q <= ack_age_q + 1'b1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_q) begin
      assume (!sys_rst_ni);
    end

    // Four-phase dispatcher, reset with the chip
    if (!first_q && !sys_rst_nq) begin
      assume (!claim_gnt_i);
    end
    if (!first_q && claim_gnt_i && !gnt_q) begin
      assume (req_q);
    end
    if (!first_q && !claim_gnt_i && gnt_q) begin
      assume (!req_q);
    end

    // Verdict acknowledged within ACK_LATENCY
    if (result_ack_i) begin
      assume (ack_wait_q && rst_ni);
    end
    if (ack_wait_q && rst_ni && (ack_age_q >= AGE_W'(ACK_LATENCY))) begin
      assume (result_ack_i);
    end

    // Core requests held, cleared by core reset
    if (first_q || !sys_rst_nq || !core_rst_nq) begin
      assume (!ci_ar_valid_i && !cd_ar_valid_i && !cd_aw_valid_i && !cd_w_valid_i);
    end
    if (!first_q && core_rst_nq && core_rst_n) begin
      if (ci_ar_stall_q) assume (ci_ar_valid_i);
      if (cd_ar_stall_q) assume (cd_ar_valid_i);
      if (cd_aw_stall_q) assume (cd_aw_valid_i);
      if (cd_w_stall_q) assume (cd_w_valid_i && (cd_w_last_i == cd_w_last_q));
    end

    // Network limits and owed responses
    if (ni_reads_q == OUT_MAX) assume (!ni_ar_ready_i);
    if (nd_reads_q == OUT_MAX) assume (!nd_ar_ready_i);
    if (aw_open_q == OUT_MAX) assume (!nd_aw_ready_i);
    if (w_open_q == OUT_MAX) assume (!nd_w_ready_i);
    if (ni_reads_q == '0) assume (!ni_r_valid_i);
    if (nd_reads_q == '0) assume (!nd_r_valid_i);
    if ((aw_open_q == '0) || (w_open_q == '0)) assume (!nd_b_valid_i);
    if (settled && ni_r_stall_q) assume (ni_r_valid_i && (ni_r_last_i == ni_r_last_q));
    if (settled && nd_r_stall_q) assume (nd_r_valid_i && (nd_r_last_i == nd_r_last_q));
    if (settled && nd_b_stall_q) assume (nd_b_valid_i);
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================

  // After the grant cycle the core never sees the network directly
  a_owner_local :
  assert property (@(posedge clk_i) !(settled && granted) || (u_iso.mode_q != 2'd0));

  a_run_owned :
  assert property (@(posedge clk_i) !(settled && core_rst_n && test_boot) || (claim_gnt_i && claim_req));

  a_leave_reset :
  assert property (@(posedge clk_i) !(settled && core_rst_n && !core_rst_nq && !test_boot) || !gnt_q);

  a_req_rise :
  assert property (@(posedge clk_i) !(settled && claim_req && !req_q) || (!gnt_q && rst_nq));

  a_req_fall :
  assert property (@(posedge clk_i) !(settled && !claim_req && req_q) || gnt_q);

  // ==========================================================================
  // No leak while granted
  // ==========================================================================

  a_leak_ni_ar :
  assert property (@(posedge clk_i) !(settled && granted && net_i.ar_valid) || drain_ni_ar_q);

  a_leak_nd_ar :
  assert property (@(posedge clk_i) !(settled && granted && net_d.ar_valid) || drain_nd_ar_q);

  a_leak_aw :
  assert property (@(posedge clk_i) !(settled && granted && net_d.aw_valid) || drain_aw_q || aw_owed);

  a_leak_w :
  assert property (@(posedge clk_i) !(settled && granted && net_d.w_valid) || drain_w_q || w_owed);

  // ==========================================================================
  // Presented requests are held
  // ==========================================================================

  a_hold_ni_ar :
  assert property (@(posedge clk_i) !(settled && ni_ar_stall_q) || net_i.ar_valid);

  a_hold_nd_ar :
  assert property (@(posedge clk_i) !(settled && nd_ar_stall_q) || net_d.ar_valid);

  a_hold_aw :
  assert property (@(posedge clk_i) !(settled && nd_aw_stall_q) || net_d.aw_valid);

  a_hold_w :
  assert property (@(posedge clk_i)
    !(settled && nd_w_stall_q) || (net_d.w_valid && (net_d.w_last == nd_w_last_q)));

  // ==========================================================================
  // Core reset and abort bound
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk_i) !(settled && !core_rst_n) || net_quiet);

  // Request falls one cycle after an abort in the grant cycle or in DRAIN,
  // RST_PULSE + 1 cycles after one in INIT or RUN, and with a verdict being
  // classified in END at most max(RST_PULSE, 2) + 1 cycles after.
  localparam int END_BOUND = ((RST_PULSE > 2) ? RST_PULSE : 2) + 1;

  a_abort_bound :
  assert property (@(posedge clk_i)
    !(settled && abort_open_q && claim_req)
    || (abort_late_q && !abort_verdict_q && (abort_age_q < AGE_W'(RST_PULSE + 1)))
    || (abort_late_q && abort_verdict_q && (abort_age_q < AGE_W'(END_BOUND))));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_abort_late :
  cover property (@(posedge clk_i) settled && abort_open_q && abort_late_q && !claim_req);

  c_drain_w :
  cover property (@(posedge clk_i) settled && granted && net_d.w_valid && w_owed && !drain_w_q);

  c_drain_aw :
  cover property (@(posedge clk_i) settled && granted && net_d.aw_valid && aw_owed);

  c_fence :
  cover property (@(posedge clk_i) settled && !claim_gnt_i && !core_rst_n && !test_boot);

  c_run_end :
  cover property (@(posedge clk_i) settled && result_ack_i && claim_req);

endmodule
