// ============================================================================
// cist_core_iso_fv_sva.sv : core reset and abort bound assertions
// ============================================================================

module cist_core_iso_fv_sva
  import cist_pkg::*;
(
    input logic               clk_i,
    input logic               sys_rst_ni,
    input logic               rst_ni,
    input logic [PULSE_W-1:0] rst_pulse_i,

    // Claim
    input logic claim_req_o,
    input logic claim_gnt_i,
    input logic job_req_i,
    input logic core_rst_no,
    input logic core_test_boot_o,
    input logic result_valid_o,
    input logic result_ack_i,

    // Network handshakes
    input logic ni_ar_valid,
    input logic ni_ar_ready,
    input logic ni_r_valid,
    input logic ni_r_ready,
    input logic ni_r_last,
    input logic nd_ar_valid,
    input logic nd_ar_ready,
    input logic nd_r_valid,
    input logic nd_r_ready,
    input logic nd_r_last,
    input logic nd_aw_valid,
    input logic nd_aw_ready,
    input logic nd_w_valid,
    input logic nd_w_ready,
    input logic nd_w_last,
    input logic nd_b_valid,
    input logic nd_b_ready
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!sys_rst_ni);

  // ==========================================================================
  // Traffic owed at the network
  // ==========================================================================

  int   i_reads_q;
  int   d_reads_q;
  int   aw_open_q;
  int   w_open_q;
  logic w_mid_q;
  logic net_quiet;

  // Stray responses that the network sends to a core steered locally are
  // dropped by the block, so the counts stop at zero as the block's own do.
  function automatic int owed(int value, logic up, logic down);
    int result = value + int'(up) - int'(down);
    return (result < 0) ? 0 : result;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      i_reads_q <= 0;
      d_reads_q <= 0;
      aw_open_q <= 0;
      w_open_q  <= 0;
      w_mid_q   <= 1'b0;
    end else begin
      i_reads_q <= owed(i_reads_q, ni_ar_valid && ni_ar_ready, ni_r_valid && ni_r_ready && ni_r_last);
      d_reads_q <= owed(d_reads_q, nd_ar_valid && nd_ar_ready, nd_r_valid && nd_r_ready && nd_r_last);
      aw_open_q <= owed(aw_open_q, nd_aw_valid && nd_aw_ready, nd_b_valid && nd_b_ready);
      w_open_q  <= owed(w_open_q, nd_w_valid && nd_w_ready && nd_w_last, nd_b_valid && nd_b_ready);
      if (nd_w_valid && nd_w_ready) begin
        w_mid_q <= !nd_w_last;
      end
    end
  end

  assign net_quiet = (i_reads_q == 0) && (d_reads_q == 0) && (aw_open_q == 0) && (w_open_q == 0)
                     && !w_mid_q;

  a_reset_quiet :
  assert property (!core_rst_no |-> net_quiet)
  else $error("core reset asserted while the network owes it traffic");

  // ==========================================================================
  // Abort bound
  // ==========================================================================

  // The limit is taken in the abort cycle. It is one cycle before the core
  // has been reset for INIT and RST_PULSE + 1 cycles after. With a verdict
  // still being classified the request waits for its acknowledge too, which
  // comes at most two cycles after the verdict.
  logic abort_open_q;
  logic ack_wait_q;
  int   abort_age_q;
  int   abort_limit_q;
  int   pulse_len;

  assign pulse_len = (rst_pulse_i == '0) ? 1 : int'(rst_pulse_i);

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni || result_ack_i) begin
      ack_wait_q <= 1'b0;
    end else if (result_valid_o) begin
      ack_wait_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      abort_open_q  <= 1'b0;
      abort_age_q   <= 0;
      abort_limit_q <= 0;
    end else if (abort_open_q) begin
      if (!claim_req_o) begin
        abort_open_q <= 1'b0;
      end else begin
        abort_age_q <= abort_age_q + 1;
      end
    end else if (claim_req_o && claim_gnt_i && (job_req_i || !rst_ni)) begin
      abort_open_q  <= 1'b1;
      abort_age_q   <= 1;
      abort_limit_q <= !core_test_boot_o ? 1
                     : (ack_wait_q || result_valid_o) ? ((pulse_len > 2) ? pulse_len : 2) + 1
                     : pulse_len + 1;
    end
  end

  a_abort_pulse :
  assert property (abort_open_q && claim_req_o |-> abort_age_q < abort_limit_q)
  else
    $error("request still high %0d cycles after an abort, limit %0d", abort_age_q, abort_limit_q);

endmodule

bind cist_core_iso cist_core_iso_fv_sva u_fv_sva (
    .clk_i           (clk_i),
    .sys_rst_ni      (sys_rst_ni),
    .rst_ni          (rst_ni),
    .rst_pulse_i     (rst_pulse_i),
    .claim_req_o     (claim_req_o),
    .claim_gnt_i     (claim_gnt_i),
    .job_req_i       (job_req_i),
    .core_rst_no     (core_rst_no),
    .core_test_boot_o(core_test_boot_o),
    .result_valid_o  (result_valid_o),
    .result_ack_i    (result_ack_i),
    .ni_ar_valid     (net_i.ar_valid),
    .ni_ar_ready     (net_i.ar_ready),
    .ni_r_valid      (net_i.r_valid),
    .ni_r_ready      (net_i.r_ready),
    .ni_r_last       (net_i.r_last),
    .nd_ar_valid     (net_d.ar_valid),
    .nd_ar_ready     (net_d.ar_ready),
    .nd_r_valid      (net_d.r_valid),
    .nd_r_ready      (net_d.r_ready),
    .nd_r_last       (net_d.r_last),
    .nd_aw_valid     (net_d.aw_valid),
    .nd_aw_ready     (net_d.aw_ready),
    .nd_w_valid      (net_d.w_valid),
    .nd_w_ready      (net_d.w_ready),
    .nd_w_last       (net_d.w_last),
    .nd_b_valid      (net_d.b_valid),
    .nd_b_ready      (net_d.b_ready)
);
